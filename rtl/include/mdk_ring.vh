// ring entries are 16 bytes, four 32-bit words, phase in bit 31 of word 0
localparam integer MDK_RING_ENTRY_W = 128;
localparam integer MDK_RING_PHASE = 31;
localparam integer MDK_FREE_ENTRY_W = 64;
localparam integer MDK_RING_LOG2_W = 4;
localparam integer MDK_RING_LOG2_MIN = 1;
localparam integer MDK_RING_LOG2_MAX = 15;

// completion entry
// word 0: [15:0] context, [23:16] flags
// word 1: chunk address [31:0]
// word 2: [15:0] chunk address [47:32], [31:16] records
// word 3: [16:0] bytes
localparam integer MDK_CPL_FLAG_W = 8;
localparam integer MDK_CPLF_CORRUPT = 0;
localparam integer MDK_CPLF_WRITE_ERROR = 1;
localparam integer MDK_CPLF_RETURNED = 2;
localparam integer MDK_CPLF_DATA_PARITY = 3;
localparam integer MDK_CPLF_ENTRY_PARITY = 4;
localparam integer MDK_CPL_BYTES_W = 17;

// event entry
// word 0: [7:0] type, [23:8] context, [24] entry parity
// words 1 to 3 depend on the type
localparam integer MDK_EVT_TYPE_W = 8;
localparam integer MDK_EVT_ENTRY_PARITY = 24;
localparam [7:0] MDK_EVT_COUNTERS = 8'h01;
localparam [7:0] MDK_EVT_COUNTERS_SUSPECT = 8'h02;
localparam [7:0] MDK_EVT_DRAIN_DONE = 8'h03;
localparam [7:0] MDK_EVT_WRITE_ERROR = 8'h04;
localparam [7:0] MDK_EVT_FREE_CORRUPT = 8'h05;
localparam [7:0] MDK_EVT_FREE_BAD = 8'h06;

// ring select inside the block
localparam integer MDK_RING_CPL = 0;
localparam integer MDK_RING_EVT = 1;

// error log sources
localparam integer MDK_ERR_SRC_W = 5;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_RBUF = 5'd1;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_PRS = 5'd2;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_ADP = 5'd3;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_BC_TABLE = 5'd4;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_PAIR_TABLE = 5'd5;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_ACT = 5'd6;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_CONTEXT = 5'd7;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_COUNTER = 5'd8;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_WRITE_BUF = 5'd9;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_TRACKER = 5'd10;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_PREFETCH = 5'd11;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_FREE_ENTRY = 5'd12;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_WRITE_RESP = 5'd13;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_READ_RESP = 5'd14;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_SPACE_SAVING = 5'd15;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_RING_ENTRY = 5'd16;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_KEY_QUEUE = 5'd17;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_WRITE_QUEUE = 5'd18;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_BURST_FLAGS = 5'd19;
localparam [MDK_ERR_SRC_W-1:0] MDK_ERR_RING_QUEUE = 5'd20;
localparam integer MDK_ERR_INDEX_W = 16;
localparam integer MDK_ERRLOG_DEPTH = 16;

// interrupt causes
localparam integer MDK_IRQ_W = 6;
localparam integer MDK_IRQ_CPL = 0;
localparam integer MDK_IRQ_EVT = 1;
localparam integer MDK_IRQ_ERRLOG = 2;
localparam integer MDK_IRQ_WRITE_ERROR = 3;
localparam integer MDK_IRQ_READ_ERROR = 4;
localparam integer MDK_IRQ_MALFORMED = 5;
