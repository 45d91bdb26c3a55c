// register byte addresses
localparam integer MDK_CSR_ADDR_W = 16;
localparam integer MDK_CSR_DATA_W = 32;
localparam [23:0] MDK_ID_NAME = 24'h4d444b;
localparam [3:0] MDK_ID_MAJOR = 4'd1;
localparam [3:0] MDK_ID_MINOR = 4'd0;
localparam [31:0] MDK_ID_VALUE = {MDK_ID_NAME, MDK_ID_MAJOR, MDK_ID_MINOR};

// identification and control
localparam [15:0] MDK_REG_ID = 16'h0000;
localparam [15:0] MDK_REG_BUILD = 16'h0004;
localparam [15:0] MDK_REG_CTRL = 16'h0008;
localparam [15:0] MDK_REG_STATUS = 16'h000c;
localparam [15:0] MDK_REG_CMD = 16'h0010;
localparam [15:0] MDK_REG_CHUNK_SIZE = 16'h0014;
localparam [15:0] MDK_REG_UNDET_PROFILE = 16'h0018;
localparam [15:0] MDK_REG_ADAPTER_SEL = 16'h001c;
localparam [15:0] MDK_REG_IRQ_STATUS = 16'h0020;
localparam [15:0] MDK_REG_IRQ_ENABLE = 16'h0024;
localparam [15:0] MDK_REG_IRQ_COUNT = 16'h0028;
localparam [15:0] MDK_REG_IRQ_TIMEOUT = 16'h002c;
localparam [15:0] MDK_REG_SCRUB_CTRL = 16'h0030;

// read structure: count, then one word per segment
localparam [15:0] MDK_REG_RS_COUNT = 16'h0040;
localparam [15:0] MDK_REG_RS_SEG0 = 16'h0044;

// profiles: two words each from PROFILE0, 8 bytes apart
localparam [15:0] MDK_REG_PROFILE0 = 16'h0080;
localparam integer MDK_REG_PROFILE_STRIDE = 8;

// adapters: three words each from ADAPTER0, 16 bytes apart
localparam [15:0] MDK_REG_ADAPTER0 = 16'h0100;
localparam integer MDK_REG_ADAPTER_STRIDE = 16;

// rings: five words each from RING0, 32 bytes apart (completion, event, free)
localparam [15:0] MDK_REG_RING0 = 16'h0140;
localparam integer MDK_REG_RING_STRIDE = 32;
localparam [15:0] MDK_REG_RING_BASE_LO = 16'h0000;
localparam [15:0] MDK_REG_RING_BASE_HI = 16'h0004;
localparam [15:0] MDK_REG_RING_SIZE = 16'h0008;
localparam [15:0] MDK_REG_RING_PROD = 16'h000c;
localparam [15:0] MDK_REG_RING_CONS = 16'h0010;
localparam integer MDK_RING_FREE = 2;

// global counters
localparam [15:0] MDK_REG_RECORDS_IN = 16'h01a0;
localparam [15:0] MDK_REG_MALFORMED = 16'h01a4;
localparam [15:0] MDK_REG_DELIVERED = 16'h01a8;
localparam [15:0] MDK_REG_DROPPED = 16'h01ac;
localparam [15:0] MDK_REG_QUARANTINED = 16'h01b0;

// error log
localparam [15:0] MDK_REG_ERRLOG_STATUS = 16'h01c0;
localparam [15:0] MDK_REG_ERRLOG_ENTRY = 16'h01c4;
localparam [15:0] MDK_REG_ERRLOG_SEQ = 16'h01c8;
localparam [15:0] MDK_REG_ERRLOG_POP = 16'h01cc;
localparam [15:0] MDK_REG_WRITE_ERROR_ADDR_LO = 16'h01d0;
localparam [15:0] MDK_REG_WRITE_ERROR_ADDR_HI = 16'h01d4;

// table window
localparam [15:0] MDK_REG_TBL_SEL = 16'h0200;
localparam [15:0] MDK_REG_TBL_INDEX = 16'h0204;
localparam [15:0] MDK_REG_TBL_CMD = 16'h0208;
localparam [15:0] MDK_REG_TBL_STATUS = 16'h020c;
localparam [15:0] MDK_REG_TBL_DATA0 = 16'h0220;

// CTRL bits
localparam integer MDK_CTRL_RUN = 0;

// patrol scrub: enable and step interval
localparam integer MDK_SCRUB_ENABLE = 0;
localparam integer MDK_SCRUB_INTERVAL_LSB = 16;
localparam integer MDK_SCRUB_INTERVAL_W = 16;

// STATUS bits
localparam integer MDK_ST_SWEEP_DONE = 0;
localparam integer MDK_ST_IDLE = 1;
localparam integer MDK_ST_QUIESCENT = 2;
localparam integer MDK_ST_DELIVERY_STOPPED = 3;
localparam integer MDK_ST_PREFETCH_STOPPED = 4;
localparam integer MDK_ST_DRAIN_BUSY = 5;
localparam integer MDK_ST_FLUSH_BUSY = 6;
localparam integer MDK_ST_TBL_BUSY = 7;

// CMD bits, write 1 to start
localparam integer MDK_CMD_DRAIN = 0;
localparam integer MDK_CMD_FLUSH = 1;
localparam integer MDK_CMD_RESUME = 2;
localparam integer MDK_CMD_SS_CLEAR = 3;
localparam integer MDK_CMD_W = 4;

// TBL_CMD values
localparam [1:0] MDK_TBL_CMD_READ = 2'd1;
localparam [1:0] MDK_TBL_CMD_WRITE = 2'd2;

// segment word: [9:0] length, [13:12] type
localparam integer MDK_RSF_LEN = 0;
localparam integer MDK_RSF_TYPE = 12;

// profile word 0: [6:0] K, [13:8] mean quality, [22:16] no-call limit
// profile word 1: [9:0] minimum length, [16] mask trimmed bases, [25:24] fail action
localparam integer MDK_PF0_K = 0;
localparam integer MDK_PF0_QMEAN = 8;
localparam integer MDK_PF0_NOCALL = 16;
localparam integer MDK_PF1_MINLEN = 0;
localparam integer MDK_PF1_MASK = 16;
localparam integer MDK_PF1_ACTION = 24;

// adapter words 0 and 1: bases 0 to 15 and 16 to 23, two bits each, first base low
// adapter word 2: [4:0] length, [12:8] minimum overlap, [23:16] mismatch rate per 256 bases
localparam integer MDK_AD2_LEN = 0;
localparam integer MDK_AD2_MINOV = 8;
localparam integer MDK_AD2_RATE = 16;
