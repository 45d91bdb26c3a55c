// register block map shapes
/* verilator lint_off UNUSEDPARAM */
localparam integer ADDR_W = MDK_CSR_ADDR_W;
localparam integer DATA_W = MDK_CSR_DATA_W;
localparam integer RS_TYPE_W = MDK_SEGS * MDK_SEG_TYPE_W;
localparam integer RS_LEN_W = MDK_SEGS * MDK_SEG_LEN_W;
localparam integer RS_COUNT_W = 4;
localparam integer ADP_BASES_W = MDK_ADP_MAX * MDK_BASE_W;
localparam integer TBL_DATA_W = MDK_TBL_WORDS * DATA_W;
localparam integer TBL_INDEX_W = 10;
localparam integer TBL_WORD_W = $clog2(MDK_TBL_WORDS);
localparam integer RINGS = 3;
localparam integer RING_REG_W = 3;
localparam integer LO_W = 32;
localparam integer HI_W = MDK_ADDR_W - LO_W;
localparam integer ENTRY_W = MDK_ERR_SRC_W + MDK_ERR_INDEX_W + MDK_SEQ_W;
localparam integer LOG_CNT_W = $clog2(MDK_ERRLOG_DEPTH + 1);
localparam integer OVF_W = 16;
localparam integer COUNTERS = 5;
localparam integer IRQ_REG_W = 16;
localparam integer PROF_IDX_W = $clog2(MDK_PROFILES);
localparam integer SEG_IDX_W = $clog2(MDK_SEGS);
localparam integer ADP_IDX_W = 1;
localparam integer ADP_WORD_W = 2;
localparam integer ADP_WORD1_W = ADP_BASES_W - DATA_W;
localparam integer ST_W = 8;
localparam [RING_REG_W-1:0] RING_BASE_LO = 3'd0;
localparam [RING_REG_W-1:0] RING_BASE_HI = 3'd1;
localparam [RING_REG_W-1:0] RING_SIZE = 3'd2;
localparam [RING_REG_W-1:0] RING_PROD = 3'd3;
localparam [RING_REG_W-1:0] RING_CONS = 3'd4;
localparam integer RS_SEG_SPAN = 4 * MDK_SEGS;
localparam integer PROFILE_SPAN = MDK_REG_PROFILE_STRIDE * MDK_PROFILES;
localparam integer ADAPTER_SPAN = MDK_REG_ADAPTER_STRIDE * MDK_ADAPTERS;
localparam integer RING_SPAN = MDK_REG_RING_STRIDE * RINGS;
localparam integer TBL_DATA_SPAN = 4 * MDK_TBL_WORDS;
localparam [ADDR_W-1:0] RS_SEG_END = MDK_REG_RS_SEG0 + RS_SEG_SPAN[ADDR_W-1:0];
localparam [ADDR_W-1:0] PROFILE_END = MDK_REG_PROFILE0 + PROFILE_SPAN[ADDR_W-1:0];
localparam [ADDR_W-1:0] ADAPTER_END = MDK_REG_ADAPTER0 + ADAPTER_SPAN[ADDR_W-1:0];
localparam [ADDR_W-1:0] RING_END = MDK_REG_RING0 + RING_SPAN[ADDR_W-1:0];
localparam [ADDR_W-1:0] TBL_DATA_END = MDK_REG_TBL_DATA0 + TBL_DATA_SPAN[ADDR_W-1:0];
localparam integer WORD_OFF_W = 5;
localparam integer WORD_LSB = 2;
localparam integer WORD_MSB = WORD_LSB + WORD_OFF_W - 1;
localparam [1:0] RING_CPL_IDX = MDK_RING_CPL[1:0];
localparam integer PROF_W0_W = MDK_K_W + MDK_QUAL_W + MDK_NOCALL_W;
localparam integer PROF_W1_W = MDK_POS_W + 1 + MDK_ACTION_W;
localparam integer ADP_W2_W = 2 * MDK_ADP_LEN_W + MDK_ADP_RATE_W;
localparam integer SEG_W = MDK_SEG_LEN_W + MDK_SEG_TYPE_W;
localparam integer SCRUB_W = MDK_SCRUB_INTERVAL_W + 1;

// ring bases keep only the bits above their alignment
localparam integer CPL_ALIGN_W = 4;
localparam integer FREE_ALIGN_W = 3;

// write groups, one strobe each
localparam integer WR_CTRL = 0;
localparam integer WR_CMD = 1;
localparam integer WR_CHUNK = 2;
localparam integer WR_UNDET = 3;
localparam integer WR_ADP_SEL = 4;
localparam integer WR_IRQ_STATUS = 5;
localparam integer WR_IRQ_ENABLE = 6;
localparam integer WR_IRQ_COUNT = 7;
localparam integer WR_IRQ_TIMEOUT = 8;
localparam integer WR_SCRUB = 9;
localparam integer WR_RS_COUNT = 10;
localparam integer WR_RS_SEG = 11;
localparam integer WR_PROFILE = 12;
localparam integer WR_ADAPTER = 13;
localparam integer WR_RING = 14;
localparam integer WR_LOG_POP = 15;
localparam integer WR_TBL_SEL = 16;
localparam integer WR_TBL_INDEX = 17;
localparam integer WR_TBL_CMD = 18;
localparam integer WR_TBL_DATA = 19;
localparam integer WR_W = 20;
/* verilator lint_on UNUSEDPARAM */
