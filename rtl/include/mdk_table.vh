// barcode tables: index 1 half A, index 1 half B, index 2 half A, index 2 half B
localparam integer MDK_BC_TABLES = 4;
localparam integer MDK_BC_SLOTS = 4;
localparam integer MDK_BC_QUOT_W = MDK_HALF_KEY_W - MDK_BC_BKT_W;

// barcode slot, low bit first
localparam integer MDK_BCS_VALID = 0;
localparam integer MDK_BCS_CHOICE = 1;
localparam integer MDK_BCS_QUOT = 2;
localparam integer MDK_BCS_OTHER = MDK_BCS_QUOT + MDK_BC_QUOT_W;
localparam integer MDK_BCS_ID = MDK_BCS_OTHER + MDK_HALF_KEY_W;
localparam integer MDK_BCS_DATA_W = MDK_BCS_ID + MDK_BC_ID_W;
localparam integer MDK_BCS_PAR_W = (MDK_BCS_DATA_W + 7) / 8;
localparam integer MDK_BCS_W = MDK_BCS_DATA_W + MDK_BCS_PAR_W;
localparam integer MDK_BC_ROW_W = MDK_BC_SLOTS * MDK_BCS_W;

// half-key mixes: x = key * mult mod 2^12, then x ^= x >> 6
localparam [11:0] MDK_BC_MULT0 = 12'h9e3;
localparam [11:0] MDK_BC_MULT1 = 12'h5a7;
localparam integer MDK_BC_SHIFT = 6;

// match status per index read
localparam integer MDK_MATCH_W = 2;
localparam [1:0] MDK_MATCH_NONE = 2'd0;
localparam [1:0] MDK_MATCH_ONE = 2'd1;
localparam [1:0] MDK_MATCH_AMBIGUOUS = 2'd2;
localparam [1:0] MDK_MATCH_UNUSED = 2'd3;

// pair table
localparam integer MDK_PAIR_SLOTS = 7;
localparam integer MDK_PAIR_KEY_W = 2 * MDK_BC_ID_W;
localparam integer MDK_PAIR_QUOT_W = MDK_PAIR_KEY_W - MDK_PAIR_BKT_W;
localparam integer MDK_PS_VALID = 0;
localparam integer MDK_PS_CHOICE = 1;
localparam integer MDK_PS_QUOT = 2;
localparam integer MDK_PS_SAMPLE = MDK_PS_QUOT + MDK_PAIR_QUOT_W;
localparam integer MDK_PS_PROFILE = MDK_PS_SAMPLE + MDK_SAMPLE_W;
localparam integer MDK_PS_DATA_W = MDK_PS_PROFILE + MDK_PROFILE_W;
localparam integer MDK_PS_PAR_W = (MDK_PS_DATA_W + 7) / 8;
localparam integer MDK_PS_W = MDK_PS_DATA_W + MDK_PS_PAR_W;
localparam integer MDK_PAIR_ROW_W = MDK_PAIR_SLOTS * MDK_PS_W;

// pair mixes: x = key * mult mod 2^KEY_W, then x ^= x >> (KEY_W / 2)
localparam [21:0] MDK_PAIR_MULT0 = 22'h2c9277;
localparam [21:0] MDK_PAIR_MULT1 = 22'h1a3e5b;
localparam integer MDK_PAIR_SHIFT = MDK_PAIR_KEY_W / 2;

// table window selects
localparam integer MDK_TBL_SEL_W = 3;
localparam [2:0] MDK_TBL_BC1A = 3'd0;
localparam [2:0] MDK_TBL_BC1B = 3'd1;
localparam [2:0] MDK_TBL_BC2A = 3'd2;
localparam [2:0] MDK_TBL_BC2B = 3'd3;
localparam [2:0] MDK_TBL_PAIR = 3'd4;
localparam [2:0] MDK_TBL_SPACE_SAVING = 3'd5;
localparam integer MDK_TBL_WORDS = 8;

// context entry, low bit first
localparam integer MDK_CHUNK_BASE_W = 36;
localparam integer MDK_FILL_W = 11;
localparam integer MDK_RECS_W = 10;
// a chunk closes once its record count reaches this, so the count never wraps
localparam integer MDK_RECS_MAX = (1 << MDK_RECS_W) - 1;
localparam integer MDK_CE_BASE = 0;
localparam integer MDK_CE_FILL = MDK_CE_BASE + MDK_CHUNK_BASE_W;
localparam integer MDK_CE_RECS = MDK_CE_FILL + MDK_FILL_W;
localparam integer MDK_CE_OPEN = MDK_CE_RECS + MDK_RECS_W;
localparam integer MDK_CE_ERROR = MDK_CE_OPEN + 1;
localparam integer MDK_CE_DATA_W = MDK_CE_ERROR + 1;
localparam integer MDK_CE_PAR_W = (MDK_CE_DATA_W + 7) / 8;
localparam integer MDK_CE_W = MDK_CE_DATA_W + MDK_CE_PAR_W;

// counter row, low bit first
localparam integer MDK_CNT_NARROW_W = 10;
localparam integer MDK_CNT_WIDE_W = 14;
localparam integer MDK_CR_PASS = 0;
localparam integer MDK_CR_FAIL = 10;
localparam integer MDK_CR_ONE_MM = 20;
localparam integer MDK_CR_TRIM = 30;
localparam integer MDK_CR_Q30 = 40;
localparam integer MDK_CR_YIELD = 54;
localparam integer MDK_CR_DATA_W = 68;
localparam integer MDK_CR_PAR_W = (MDK_CR_DATA_W + 7) / 8;
localparam integer MDK_CR_W = MDK_CR_DATA_W + MDK_CR_PAR_W;

// chunk sizes
localparam integer MDK_CHUNK_SIZE_W = 2;
localparam [1:0] MDK_CHUNK_4K = 2'd0;
localparam [1:0] MDK_CHUNK_16K = 2'd1;
localparam [1:0] MDK_CHUNK_64K = 2'd2;
