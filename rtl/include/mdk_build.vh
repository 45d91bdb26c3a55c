// build sizes
// there is no include guard, because every module body includes the file once
// and a guard would hide the localparams from every module after the first
`ifdef MDK_REDUCED
localparam integer MDK_SAMPLES = 256;
localparam integer MDK_SAMPLE_W = 8;
localparam integer MDK_BC_PER_INDEX = 128;
localparam integer MDK_BC_ID_W = 7;
localparam integer MDK_BC_BUCKETS = 64;
localparam integer MDK_BC_BKT_W = 6;
localparam integer MDK_PAIR_BUCKETS = 64;
localparam integer MDK_PAIR_BKT_W = 6;
localparam integer MDK_RBUF_ROWS = 64;
localparam integer MDK_RBUF_ROW_W = 6;
`else
localparam integer MDK_SAMPLES = 4096;
localparam integer MDK_SAMPLE_W = 12;
localparam integer MDK_BC_PER_INDEX = 2048;
localparam integer MDK_BC_ID_W = 11;
localparam integer MDK_BC_BUCKETS = 1024;
localparam integer MDK_BC_BKT_W = 10;
localparam integer MDK_PAIR_BUCKETS = 1024;
localparam integer MDK_PAIR_BKT_W = 10;
localparam integer MDK_RBUF_ROWS = 256;
localparam integer MDK_RBUF_ROW_W = 8;
`endif

// contexts: samples, then undetermined, then quarantine
localparam integer MDK_CTX_COUNT = MDK_SAMPLES + 2;
localparam integer MDK_CTX_W = MDK_SAMPLE_W + 1;
localparam integer MDK_CTX_UNDET = MDK_SAMPLES;
localparam integer MDK_CTX_QUAR = MDK_SAMPLES + 1;

// record path
localparam integer MDK_LANES = 32;
localparam integer MDK_LANE_W = 9;
localparam integer MDK_BEAT_W = MDK_LANES * MDK_LANE_W;
localparam integer MDK_DATA_W = 256;
localparam integer MDK_KEEP_W = 32;
localparam integer MDK_BEAT_NUM_W = 5;
localparam integer MDK_BEATS_W = 6;
localparam integer MDK_REC_MIN_BEATS = 4;
localparam integer MDK_REC_MAX_BEATS = 32;
localparam integer MDK_SEQ_W = 16;
localparam integer MDK_INFLIGHT = 16;
localparam integer MDK_INFLIGHT_W = 5;

// write buffer
localparam integer MDK_WB_ROWS = 128;
localparam integer MDK_WB_ROW_W = 7;

// burst tracker and prefetch
// the proofs read the manager with a small tracker
`ifdef MDK_FORMAL
localparam integer MDK_TRK_ENTRIES = 4;
localparam integer MDK_TRK_W = 2;
localparam integer MDK_TRK_CPL_RESERVE = 2;
localparam integer MDK_PF_ENTRIES = 8;
localparam integer MDK_PF_W = 3;
`else
localparam integer MDK_TRK_ENTRIES = 256;
localparam integer MDK_TRK_W = 8;
localparam integer MDK_TRK_CPL_RESERVE = 4;
localparam integer MDK_PF_ENTRIES = 256;
localparam integer MDK_PF_W = 8;
`endif

// host addresses
localparam integer MDK_ADDR_W = 48;
localparam integer MDK_RING_IDX_W = 16;
