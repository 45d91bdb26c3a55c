// write command kinds
localparam integer MDK_CMD_KIND_W = 2;
localparam [1:0] MDK_CMD_WRITE = 2'd0;
localparam [1:0] MDK_CMD_RELEASE = 2'd1;
localparam [1:0] MDK_CMD_CPL = 2'd2;

// AXI encodings
localparam [1:0] MDK_AXI_RESP_OKAY = 2'b00;
localparam [1:0] MDK_AXI_RESP_SLVERR = 2'b10;
localparam [1:0] MDK_AXI_RESP_DECERR = 2'b11;
localparam [1:0] MDK_AXI_BURST_INCR = 2'b01;
localparam [2:0] MDK_AXI_SIZE_32B = 3'd5;
localparam integer MDK_AXI_4K = 4096;
