// header bytes
localparam [7:0] MDK_MAGIC = 8'h4d;
localparam [7:0] MDK_VERSION = 8'h01;
localparam integer MDK_HDR_BYTES = 32;
localparam integer MDK_HDR_MAGIC = 0;
localparam integer MDK_HDR_VERSION = 1;
localparam integer MDK_HDR_BASES = 2;
localparam integer MDK_HDR_READ_ID = 4;
localparam integer MDK_HDR_READ_ID_BYTES = 8;
localparam integer MDK_HDR_CTX = 12;
localparam integer MDK_HDR_OUTCOME = 14;
localparam integer MDK_HDR_PROFILE = 15;
localparam integer MDK_HDR_LEN0 = 16;
localparam integer MDK_HDR_LEN1 = 18;
localparam integer MDK_HDR_UMI = 20;
localparam integer MDK_UMI_MAX = 12;

// base call byte
localparam integer MDK_BASE_W = 2;
localparam integer MDK_QUAL_W = 6;
localparam [7:0] MDK_NOCALL_BYTE = 8'h00;
localparam integer MDK_Q30 = 30;

// read structure
localparam integer MDK_SEGS = 8;
localparam integer MDK_SEG_IDX_W = 3;
localparam integer MDK_SEG_LEN_W = 10;
localparam integer MDK_SEG_TYPE_W = 2;
localparam [1:0] MDK_SEG_TEMPLATE = 2'd0;
localparam [1:0] MDK_SEG_INDEX = 2'd1;
localparam [1:0] MDK_SEG_UMI = 2'd2;
localparam [1:0] MDK_SEG_SKIP = 2'd3;
localparam integer MDK_MAX_BASES = 992;
localparam integer MDK_INDEX_MIN = 6;
localparam integer MDK_INDEX_MAX = 12;
localparam integer MDK_HALF_MAX = 6;
localparam integer MDK_HALF_KEY_W = 12;

// lane tags on the read pass
localparam integer MDK_TAG_W = 3;
localparam [2:0] MDK_TAG_TEMPLATE0 = 3'd0;
localparam [2:0] MDK_TAG_TEMPLATE1 = 3'd1;
localparam [2:0] MDK_TAG_INDEX = 3'd2;
localparam [2:0] MDK_TAG_UMI = 3'd3;
localparam [2:0] MDK_TAG_SKIP = 3'd4;
localparam [2:0] MDK_TAG_HEADER = 3'd5;
localparam [2:0] MDK_TAG_PAD = 3'd6;
localparam integer MDK_POS_W = 10;

// outcome byte: [1:0] outcome, [4:2] route, [5] one mismatch, [6] trimmed, [7] parity error
localparam integer MDK_OUTCOME_W = 2;
localparam [1:0] MDK_OUT_DELIVERED = 2'd0;
localparam [1:0] MDK_OUT_FLAGGED = 2'd1;
localparam [1:0] MDK_OUT_DROPPED = 2'd2;
localparam [1:0] MDK_OUT_QUARANTINED = 2'd3;
localparam integer MDK_ROUTE_W = 3;
localparam [2:0] MDK_ROUTE_SAMPLE = 3'd0;
localparam [2:0] MDK_ROUTE_NO_MATCH = 3'd1;
localparam [2:0] MDK_ROUTE_AMBIGUOUS = 3'd2;
localparam [2:0] MDK_ROUTE_UNKNOWN_PAIR = 3'd3;
localparam [2:0] MDK_ROUTE_FAILED = 3'd4;
localparam integer MDK_OUTB_ROUTE = 2;
localparam integer MDK_OUTB_ONE_MISMATCH = 5;
localparam integer MDK_OUTB_TRIMMED = 6;
localparam integer MDK_OUTB_PARITY = 7;

// profile byte: [3:0] profile, [4] quality fail, [5] no-call fail, [6] length fail
localparam integer MDK_PROFILES = 16;
localparam integer MDK_PROFILE_W = 4;
localparam integer MDK_PROFB_QUAL_FAIL = 4;
localparam integer MDK_PROFB_NOCALL_FAIL = 5;
localparam integer MDK_PROFB_LEN_FAIL = 6;

// profile fields
localparam integer MDK_K_W = 7;
localparam integer MDK_K_MAX = 64;
localparam integer MDK_QSUM_W = 12;
localparam integer MDK_NOCALL_W = 7;
localparam integer MDK_ACTION_W = 2;
localparam [1:0] MDK_ACT_DROP = 2'd0;
localparam [1:0] MDK_ACT_FLAG = 2'd1;
localparam [1:0] MDK_ACT_UNDET = 2'd2;

// adapters
localparam integer MDK_ADAPTERS = 2;
localparam integer MDK_ADP_MAX = 24;
localparam integer MDK_ADP_LEN_W = 5;
localparam integer MDK_ADP_RATE_W = 8;
localparam integer MDK_ADP_CARRY = 23;
