module mdk_cnt_ss (
    clk,
    rst_n,
    ss_sweep,
    ss_clear,
    ss_key_load,
    ss_key_in,
    ss_decide,
    ss_update,
    ss_seq,
    csr_tbl_req,
    csr_tbl_we,
    csr_tbl_sel,
    csr_tbl_index,
    cnt_tbl_ack,
    cnt_tbl_rdata,
    cnt_tbl_perr,
    ss_err_pend,
    ss_err_index,
    ss_err_seq,
    ss_err_take
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"

  localparam integer ENTRIES = 64;
  localparam integer ENTRY_W = 6;
  localparam integer GROUP_W = 8;
  localparam integer GROUPS = ENTRIES / GROUP_W;
  localparam integer KEY_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam integer KEY_HALF_W = KEY_W / 2;
  localparam integer COUNT_W = 16;
  localparam integer COUNT_HALF_W = COUNT_W / 2;
  localparam integer WORD_W = 32;
  localparam integer TBL_DATA_W = MDK_TBL_WORDS * WORD_W;

  // One half of an entry: half 0 holds the low key, count and error bytes,
  // half 1 the high ones, each byte group followed by its parity bits.
  localparam integer H_KEY = 0;
  localparam integer H_KEY_PAR = H_KEY + KEY_HALF_W;
  localparam integer KEY_PAR_W = KEY_HALF_W / 8;
  localparam integer H_COUNT = H_KEY_PAR + KEY_PAR_W;
  localparam integer H_COUNT_PAR = H_COUNT + COUNT_HALF_W;
  localparam integer H_ERROR = H_COUNT_PAR + 1;
  localparam integer H_ERROR_PAR = H_ERROR + COUNT_HALF_W;
  localparam integer HALF_W = H_ERROR_PAR + 1;

  localparam [HALF_W-1:0] HALF_ZERO = {
    1'b1, {COUNT_HALF_W{1'b0}}, 1'b1, {COUNT_HALF_W{1'b0}}, {KEY_PAR_W{1'b1}}, {KEY_HALF_W{1'b0}}
  };
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  // table control
  input wire ss_sweep;
  input wire ss_clear;
  input wire ss_key_load;
  input wire [KEY_W-1:0] ss_key_in;
  input wire ss_decide;
  input wire ss_update;
  input wire [MDK_SEQ_W-1:0] ss_seq;

  // window
  input wire csr_tbl_req;
  input wire csr_tbl_we;
  input wire [MDK_TBL_SEL_W-1:0] csr_tbl_sel;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MDK_BC_BKT_W-1:0] csr_tbl_index;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire cnt_tbl_ack;
  output wire [TBL_DATA_W-1:0] cnt_tbl_rdata;
  output wire cnt_tbl_perr;

  // parity reports
  output reg ss_err_pend;
  output reg [ENTRY_W-1:0] ss_err_index;
  output reg [MDK_SEQ_W-1:0] ss_err_seq;
  input wire ss_err_take;

  // odd parity of each byte
  function [KEY_W/8-1:0] key_parity(input [KEY_W-1:0] data);
    integer byte_index;
    begin
      key_parity = {(KEY_W / 8) {1'b1}};
      for (byte_index = 0; byte_index < KEY_W / 8; byte_index = byte_index + 1) begin
        key_parity[byte_index] = ~^data[byte_index*8+:8];
      end
    end
  endfunction

  function [1:0] count_parity(input [COUNT_W-1:0] data);
    begin
      count_parity = {~^data[15:8], ~^data[7:0]};
    end
  endfunction

  // lowest set bit, by groups of eight
  function [ENTRIES-1:0] first_one(input [ENTRIES-1:0] bits);
    integer group;
    integer index;
    reg     earlier;
    reg     local_seen;
    begin
      first_one = {ENTRIES{1'b0}};
      earlier   = 1'b0;
      for (group = 0; group < GROUPS; group = group + 1) begin
        local_seen = 1'b0;
        for (index = 0; index < GROUP_W; index = index + 1) begin
          first_one[group*GROUP_W+index] = bits[group*GROUP_W+index] && !local_seen && !earlier;
          local_seen = local_seen || bits[group*GROUP_W+index];
        end
        earlier = earlier || (|bits[group*GROUP_W+:GROUP_W]);
      end
    end
  endfunction

  function [ENTRY_W-1:0] entry_number(input [ENTRIES-1:0] one_hot);
    integer number;
    begin
      entry_number = {ENTRY_W{1'b0}};
      for (number = 0; number < ENTRIES; number = number + 1) begin
        if (one_hot[number]) entry_number = entry_number | number[ENTRY_W-1:0];
      end
    end
  endfunction

  // entries
  reg     [ENTRIES*HALF_W-1:0] ss_front;
  reg     [ENTRIES*HALF_W-1:0] ss_back;
  reg     [       ENTRIES-1:0] ss_valid;
  reg     [       ENTRIES-1:0] ss_valid_par;
  reg     [       ENTRIES-1:0] ss_key_seen;
  reg     [       ENTRIES-1:0] ss_min_seen;
  wire    [       ENTRIES-1:0] ss_key_equal;
  wire    [       ENTRIES-1:0] ss_min_equal;
  wire    [       ENTRIES-1:0] ss_load;
  wire    [       ENTRIES-1:0] ss_hit;
  wire    [       ENTRIES-1:0] ss_low;
  reg                          ss_rot;
  reg     [         KEY_W-1:0] ss_key;
  wire    [    KEY_HALF_W-1:0] ss_key_half;
  wire    [  COUNT_HALF_W-1:0] ss_next_min_half;

  // minimum and mask
  reg     [       COUNT_W-1:0] ss_min;
  reg     [       COUNT_W-1:0] ss_next_min;
  reg                          ss_min_step;
  reg     [       ENTRIES-1:0] ss_mask;
  wire    [       ENTRIES-1:0] ss_mask_left;
  wire                         ss_mask_empty;
  wire    [       ENTRIES-1:0] ss_reload;

  // update stages
  wire                         ss_hit_any;
  wire    [       ENTRIES-1:0] ss_pick;
  reg                          ss_s1;
  reg                          ss_hit_s1;
  reg                          ss_s2;
  reg     [       ENTRIES-1:0] ss_sel;
  wire                         ss_write;
  wire                         ss_clear_now;
  reg                          ss_clear_pend;
  wire                         ss_clear_apply;

  // read port
  wire    [       ENTRIES-1:0] ss_read_sel;
  reg     [        HALF_W-1:0] ss_read_front;
  reg                          ss_read_valid;
  reg                          ss_read_valid_par;
  reg     [        HALF_W-1:0] ss_first_half;
  wire    [        HALF_W-1:0] ss_half0;
  wire    [        HALF_W-1:0] ss_half1;
  wire    [         KEY_W-1:0] ss_read_key;
  wire    [       KEY_W/8-1:0] ss_read_key_par;
  wire    [       COUNT_W-1:0] ss_read_count;
  wire    [               1:0] ss_read_count_par;
  wire    [       COUNT_W-1:0] ss_read_error;
  wire    [               1:0] ss_read_error_par;
  wire                         ss_read_bad;

  // new entry
  wire    [       COUNT_W-1:0] ss_inc_in;
  wire    [       COUNT_W-1:0] ss_inc_out;
  wire    [         KEY_W-1:0] ss_new_key;
  wire    [       KEY_W/8-1:0] ss_new_key_par;
  wire    [       COUNT_W-1:0] ss_new_count;
  wire    [               1:0] ss_new_count_par;
  wire    [       COUNT_W-1:0] ss_new_error;
  wire    [               1:0] ss_new_error_par;
  wire    [        HALF_W-1:0] ss_new_half0;
  wire    [        HALF_W-1:0] ss_new_half1;
  wire    [        HALF_W-1:0] ss_wr_front;
  reg     [        HALF_W-1:0] ss_wr_second;
  reg                          ss_write_d1;
  reg                          ss_clear_d1;
  wire                         ss_clear_load;

  // window
  reg                          ss_win_pend;
  wire                         ss_win_start;
  reg                          ss_win_s1;
  wire    [       ENTRIES-1:0] ss_win_sel;
  wire    [       ENTRY_W-1:0] ss_win_index;

  integer                      read_entry;
  integer                      store_entry;

  // The two halves of every entry swap places each cycle, so the compares
  // and the read port see one half at a time. A key or minimum compare takes
  // two cycles and a read takes the two halves in consecutive cycles.
  //
  // Only the front place is ever read, and the back place is a plain delay
  // that holds the other half inverted, to suit flops with inverted outputs.
  // An entry is written by loading the front place in two consecutive cycles,
  // and it shows its new contents from the cycle after the first load.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ss_rot <= 1'b0;
    else ss_rot <= !ss_rot;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ss_key <= {KEY_W{1'b0}};
    else if (ss_key_load) ss_key <= ss_key_in;
  end

  assign ss_key_half = ss_rot ? ss_key[KEY_W-1:KEY_HALF_W] : ss_key[KEY_HALF_W-1:0];
  assign ss_next_min_half = ss_rot ? ss_next_min[COUNT_W-1:COUNT_HALF_W] :
      ss_next_min[COUNT_HALF_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_front     <= {ENTRIES{HALF_ZERO}};
      ss_back      <= ~{ENTRIES{HALF_ZERO}};
      ss_valid     <= {ENTRIES{1'b0}};
      ss_valid_par <= {ENTRIES{1'b1}};
    end else begin
      for (store_entry = 0; store_entry < ENTRIES; store_entry = store_entry + 1) begin
        if (ss_load[store_entry]) begin
          ss_front[store_entry*HALF_W+:HALF_W] <= ss_wr_front;
          ss_valid[store_entry]                <= !ss_clear_load;
          ss_valid_par[store_entry]            <= ss_clear_load;
        end else begin
          ss_front[store_entry*HALF_W+:HALF_W] <= ~ss_back[store_entry*HALF_W+:HALF_W];
        end
        ss_back[store_entry*HALF_W+:HALF_W] <= ~ss_front[store_entry*HALF_W+:HALF_W];
      end
    end
  end

  // each compare covers one half per cycle and the last two cycles together
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_key_seen <= {ENTRIES{1'b0}};
      ss_min_seen <= {ENTRIES{1'b0}};
    end else begin
      ss_key_seen <= ss_key_equal & {ENTRIES{!ss_clear_now}};
      ss_min_seen <= ss_min_equal;
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam [ENTRY_W-1:0] NUMBER = entry;

      assign ss_key_equal[entry] = ss_front[entry*HALF_W+H_KEY+:KEY_HALF_W] == ss_key_half;
      assign ss_min_equal[entry] = ss_front[entry*HALF_W+H_COUNT+:COUNT_HALF_W] == ss_next_min_half;
      assign ss_load[entry] = ss_clear_load || ((ss_write || ss_write_d1) && ss_sel[entry]);
      assign ss_win_sel[entry] = ss_win_index == NUMBER;
    end
  endgenerate

  assign ss_hit = ss_valid & ss_key_equal & ss_key_seen;
  assign ss_low = ss_min_equal & ss_min_seen;

  // update decision: the hit entry, else the lowest masked one
  assign ss_hit_any = |ss_hit;
  assign ss_pick = first_one(ss_hit_any ? ss_hit : ss_mask);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_s1     <= 1'b0;
      ss_hit_s1 <= 1'b0;
      ss_s2     <= 1'b0;
      ss_sel    <= {ENTRIES{1'b0}};
    end else begin
      ss_s1 <= ss_update;
      ss_s2 <= ss_s1 && ss_hit_s1;
      if (ss_update) begin
        ss_hit_s1 <= ss_hit_any;
        ss_sel    <= ss_pick;
      end
    end
  end

  // A miss is written in the cycle after the decision. A hit reads its entry
  // in two cycles and is written in the second.
  assign ss_write = (ss_s1 && !ss_hit_s1) || ss_s2;

  // read port
  assign ss_read_sel = (ss_s1 || ss_s2) ? ss_sel : ss_win_sel;

  always @* begin
    ss_read_front = {HALF_W{1'b0}};
    ss_read_valid = 1'b0;
    ss_read_valid_par = 1'b0;
    for (read_entry = 0; read_entry < ENTRIES; read_entry = read_entry + 1) begin
      ss_read_front = ss_read_front |
          (ss_front[read_entry*HALF_W+:HALF_W] & {HALF_W{ss_read_sel[read_entry]}});
      ss_read_valid = ss_read_valid | (ss_valid[read_entry] & ss_read_sel[read_entry]);
      ss_read_valid_par = ss_read_valid_par | (ss_valid_par[read_entry] & ss_read_sel[read_entry]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ss_first_half <= HALF_ZERO;
    else ss_first_half <= ss_read_front;
  end

  assign ss_half0 = ss_rot ? ss_first_half : ss_read_front;
  assign ss_half1 = ss_rot ? ss_read_front : ss_first_half;

  assign ss_read_key = {ss_half1[H_KEY+:KEY_HALF_W], ss_half0[H_KEY+:KEY_HALF_W]};
  assign ss_read_key_par = {ss_half1[H_KEY_PAR+:KEY_PAR_W], ss_half0[H_KEY_PAR+:KEY_PAR_W]};
  assign ss_read_count = {ss_half1[H_COUNT+:COUNT_HALF_W], ss_half0[H_COUNT+:COUNT_HALF_W]};
  assign ss_read_count_par = {ss_half1[H_COUNT_PAR], ss_half0[H_COUNT_PAR]};
  assign ss_read_error = {ss_half1[H_ERROR+:COUNT_HALF_W], ss_half0[H_ERROR+:COUNT_HALF_W]};
  assign ss_read_error_par = {ss_half1[H_ERROR_PAR], ss_half0[H_ERROR_PAR]};

  // new entry: a miss takes the key, M + 1 and M, a hit its own fields
  assign ss_inc_in = ss_s2 ? ss_read_count : ss_next_min;
  assign ss_inc_out = (&ss_inc_in) ? ss_inc_in : ss_inc_in + COUNT_ONE;

  assign ss_new_key = ss_s1 ? ss_key : ss_read_key;
  assign ss_new_count = ss_s1 ? ss_next_min : ss_inc_out;
  assign ss_new_error = ss_s1 ? ss_min : ss_read_error;
  assign ss_new_key_par = key_parity(ss_new_key);
  assign ss_new_count_par = count_parity(ss_new_count);
  assign ss_new_error_par = count_parity(ss_new_error);

  // The key and error parity of a read entry are recomputed by the same
  // trees that give the new parity, because a hit keeps those fields.
  assign ss_read_bad = (ss_new_key_par != ss_read_key_par) ||
      (ss_new_error_par != ss_read_error_par) ||
      (count_parity(
      ss_read_count
  ) != ss_read_count_par) || (ss_read_valid == ss_read_valid_par);

  assign ss_new_half0 = {
    ss_new_error_par[0],
    ss_new_error[COUNT_HALF_W-1:0],
    ss_new_count_par[0],
    ss_new_count[COUNT_HALF_W-1:0],
    ss_new_key_par[KEY_PAR_W-1:0],
    ss_new_key[KEY_HALF_W-1:0]
  };
  assign ss_new_half1 = {
    ss_new_error_par[1],
    ss_new_error[COUNT_W-1:COUNT_HALF_W],
    ss_new_count_par[1],
    ss_new_count[COUNT_W-1:COUNT_HALF_W],
    ss_new_key_par[KEY_W/8-1:KEY_PAR_W],
    ss_new_key[KEY_W-1:KEY_HALF_W]
  };

  // the front place takes the half of the next cycle, and one cycle later the
  // other half
  assign ss_clear_load = ss_clear_now || ss_clear_d1;
  assign ss_wr_front = ss_clear_load ? HALF_ZERO : !ss_write ? ss_wr_second :
      ss_rot ? ss_new_half0 : ss_new_half1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_wr_second <= HALF_ZERO;
      ss_write_d1  <= 1'b0;
      ss_clear_d1  <= 1'b0;
    end else begin
      ss_wr_second <= ss_rot ? ss_new_half1 : ss_new_half0;
      ss_write_d1  <= ss_write;
      ss_clear_d1  <= ss_clear_apply;
    end
  end

  // minimum and mask
  assign ss_mask_left = ss_mask & ~ss_sel;
  assign ss_mask_empty = ss_mask_left == {ENTRIES{1'b0}};
  assign ss_reload = (ss_low & ~ss_sel) | (ss_sel & {ENTRIES{ss_new_count == ss_next_min}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_min      <= {COUNT_W{1'b0}};
      ss_next_min <= COUNT_ONE;
      ss_min_step <= 1'b0;
      ss_mask     <= {ENTRIES{1'b1}};
    end else if (ss_clear_now) begin
      ss_min      <= {COUNT_W{1'b0}};
      ss_next_min <= COUNT_ONE;
      ss_min_step <= 1'b0;
      ss_mask     <= {ENTRIES{1'b1}};
    end else begin
      if (ss_write) begin
        ss_mask <= ss_mask_empty ? ss_reload : ss_mask_left;
        if (ss_mask_empty) ss_min <= ss_next_min;
      end

      // M + 1 follows one cycle later on the shared incrementer
      ss_min_step <= ss_write && ss_mask_empty;
      if (ss_min_step) ss_next_min <= ss_inc_out;
    end
  end

  // The clear and the window wait for a cycle between two updates.
  assign ss_clear_apply = ss_clear_pend && !ss_s1 && !ss_s2 && !ss_decide;
  assign ss_clear_now = ss_sweep || ss_clear_apply;
  assign ss_win_start = ss_win_pend && !ss_s1 && !ss_s2 && !ss_decide && !ss_clear_apply &&
      !ss_err_pend;
  assign ss_win_index = csr_tbl_index[ENTRY_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_clear_pend <= 1'b0;
      ss_win_pend   <= 1'b0;
      ss_win_s1     <= 1'b0;
    end else begin
      if (ss_clear) ss_clear_pend <= 1'b1;
      else if (ss_clear_apply) ss_clear_pend <= 1'b0;
      if (csr_tbl_req && !csr_tbl_we && csr_tbl_sel == MDK_TBL_SPACE_SAVING) ss_win_pend <= 1'b1;
      else if (ss_win_start) ss_win_pend <= 1'b0;
      ss_win_s1 <= ss_win_start;
    end
  end

  assign cnt_tbl_ack = ss_win_s1;
  assign cnt_tbl_perr = ss_read_bad;
  assign cnt_tbl_rdata = {
    {(TBL_DATA_W - 3 * WORD_W) {1'b0}},
    ss_read_error,
    ss_read_count,
    ss_read_valid,
    {(WORD_W - 1 - (KEY_W - WORD_W)) {1'b0}},
    ss_read_key[KEY_W-1:WORD_W],
    ss_read_key[WORD_W-1:0]
  };

  // parity reports, a hit with its record's sequence and a window read with 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_err_pend  <= 1'b0;
      ss_err_index <= {ENTRY_W{1'b0}};
      ss_err_seq   <= {MDK_SEQ_W{1'b0}};
    end else if ((ss_s2 || ss_win_s1) && ss_read_bad) begin
      ss_err_pend  <= 1'b1;
      ss_err_index <= ss_s2 ? entry_number(ss_sel) : ss_win_index;
      ss_err_seq   <= ss_s2 ? ss_seq : {MDK_SEQ_W{1'b0}};
    end else if (ss_err_take) begin
      ss_err_pend <= 1'b0;
    end
  end

endmodule
