module mdk_cnt_ss (
    clk,
    rst_n,
    ss_sweep,
    ss_clear,
    ss_key_load,
    ss_key_in,
    ss_seq_in,
    ss_due,
    ss_update,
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
  localparam integer KEY_PAR_W = KEY_W / 8;
  localparam integer COUNT_W = 16;
  localparam integer COUNT_PAR_W = COUNT_W / 8;
  localparam integer WORD_W = 32;
  localparam integer TBL_DATA_W = MDK_TBL_WORDS * WORD_W;

  // register file row, low bit first
  localparam integer E_KEY = 0;
  localparam integer E_KEY_PAR = E_KEY + KEY_W;
  localparam integer E_COUNT = E_KEY_PAR + KEY_PAR_W;
  localparam integer E_COUNT_PAR = E_COUNT + COUNT_W;
  localparam integer E_ERROR = E_COUNT_PAR + COUNT_PAR_W;
  localparam integer E_ERROR_PAR = E_ERROR + COUNT_W;
  localparam integer COPY_BITS = E_ERROR_PAR + COUNT_PAR_W;

  // update fields
  localparam integer FIELDS_W = 2 * (COUNT_W + COUNT_PAR_W);

  // the flop copy holds the row up to the error field, then the valid pair
  localparam integer F_VALID = E_ERROR;
  localparam integer F_VALID_PAR = F_VALID + 1;
  localparam integer FLOP_BITS = F_VALID_PAR + 1;
  localparam [FLOP_BITS-1:0] FLOP_ZERO = {
    1'b1, 1'b0, {COUNT_PAR_W{1'b1}}, {COUNT_W{1'b0}}, {KEY_PAR_W{1'b1}}, {KEY_W{1'b0}}
  };

  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [ENTRIES-1:0] FIRST_ENTRY = {{(ENTRIES - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  // table control
  input wire ss_sweep;
  input wire ss_clear;
  input wire ss_key_load;
  input wire [KEY_W-1:0] ss_key_in;
  input wire [MDK_SEQ_W-1:0] ss_seq_in;
  input wire ss_due;
  input wire ss_update;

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
  output wire [ENTRY_W-1:0] ss_err_index;
  output wire [MDK_SEQ_W-1:0] ss_err_seq;
  input wire ss_err_take;

  // odd parity of each byte
  function [KEY_PAR_W-1:0] key_parity(input [KEY_W-1:0] data);
    integer byte_index;
    begin
      key_parity = {KEY_PAR_W{1'b1}};
      for (byte_index = 0; byte_index < KEY_PAR_W; byte_index = byte_index + 1) begin
        key_parity[byte_index] = ~^data[byte_index*8+:8];
      end
    end
  endfunction

  function [COUNT_PAR_W-1:0] count_parity(input [COUNT_W-1:0] data);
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

  // both copies
  wire [  ENTRIES-1:0] ss_entry_en;
  wire [FLOP_BITS-1:0] ss_flop_d;
  wire [COPY_BITS-1:0] ss_new_entry;
  wire                 ss_copy_ren;
  wire [  ENTRY_W-1:0] ss_copy_raddr;
  wire [COPY_BITS-1:0] ss_copy;
  wire [    KEY_W-1:0] ss_row_key;
  wire [  COUNT_W-1:0] ss_row_count;
  wire [  COUNT_W-1:0] ss_row_error;
  wire                 ss_row_bad;

  // parallel compares
  wire [    KEY_W-1:0] ss_key;
  wire [MDK_SEQ_W-1:0] ss_key_seq;
  wire [KEY_PAR_W-1:0] ss_key_par;
  wire [    KEY_W-1:0] ss_key_ref;
  wire [  COUNT_W-1:0] ss_count_ref;
  wire [  ENTRIES-1:0] ss_valid;
  wire [  ENTRIES-1:0] ss_valid_par;
  wire [  ENTRIES-1:0] ss_key_equal;
  wire [  ENTRIES-1:0] ss_count_equal;
  wire [  ENTRIES-1:0] ss_key_bad;
  wire [  ENTRIES-1:0] ss_count_bad;
  wire [  ENTRIES-1:0] ss_pair_bad;

  // search
  reg                  ss_loaded;
  wire                 ss_search;
  wire [  ENTRIES-1:0] ss_hits;
  wire                 ss_hit_now;
  wire [  ENTRIES-1:0] ss_pick_now;
  wire [  ENTRIES-1:0] ss_flop_bad;
  wire [  ENTRY_W-1:0] ss_flop_bad_first;
  reg                  ss_hit;
  reg  [  ENTRIES-1:0] ss_pick;
  wire [  ENTRY_W-1:0] ss_pick_index;
  reg                  ss_read_s1;
  reg                  ss_flop_bad_s1;
  wire [  ENTRY_W-1:0] ss_flop_bad_index;

  // checks of the entry read
  wire [  ENTRIES-1:0] ss_check_sel;
  wire                 ss_sel_valid;
  wire                 ss_sel_empty;
  wire                 ss_sel_bad;
  wire                 ss_read_bad;
  wire                 ss_found_bad;
  wire [  ENTRY_W-1:0] ss_found_index;
  wire [  ENTRIES-1:0] ss_reload_check;
  wire                 ss_reload_bad;
  wire [  ENTRY_W-1:0] ss_reload_index;

  // minimum and mask
  reg  [  COUNT_W-1:0] ss_min;
  reg  [  COUNT_W-1:0] ss_next_min;
  reg                  ss_min_step;
  reg  [  ENTRIES-1:0] ss_mask;
  wire [  ENTRIES-1:0] ss_mask_left;
  wire                 ss_mask_empty;
  wire [  ENTRIES-1:0] ss_reload;

  // update stages
  reg                  ss_update_s1;
  wire                 ss_write;
  wire                 ss_clear_now;
  reg                  ss_clear_pend;
  wire                 ss_clear_apply;

  // new fields
  wire [  COUNT_W-1:0] ss_inc_in;
  wire [  COUNT_W-1:0] ss_inc_out;
  wire [  COUNT_W-1:0] ss_new_count;
  wire [  COUNT_W-1:0] ss_new_error;
  wire [ FIELDS_W-1:0] ss_fields_d;
  wire [ FIELDS_W-1:0] ss_fields;
  wire [  COUNT_W-1:0] ss_fields_count;
  wire [  COUNT_W-1:0] ss_row_count_s2;
  wire [  COUNT_W-1:0] ss_row_error_s2;

  // window
  reg                  ss_win_pend;
  wire                 ss_win_start;
  reg                  ss_win_s1;
  reg  [  ENTRY_W-1:0] ss_win_index;
  wire [  ENTRIES-1:0] ss_win_sel;
  reg                  ss_win_s2;
  reg                  ss_win_valid_s2;
  reg                  ss_win_empty_s2;
  reg                  ss_win_bad_s2;
  wire                 ss_win_found;
  wire                 ss_win_post;
  reg                  ss_win_owed;

  // parity reports
  wire                 ss_err_new;

  mdk_greg #(
      .WIDTH(KEY_W + MDK_SEQ_W),
      .RESET(0)
  ) u_key (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(ss_key_load),
      .reg_d ({ss_seq_in, ss_key_in}),
      .reg_q ({ss_key_seq, ss_key})
  );

  assign ss_key_par = key_parity(ss_key);

  // entry writes
  assign ss_write = ss_update_s1;
  assign ss_new_entry = {ss_fields, ss_key_par, ss_key};
  assign ss_flop_d = ss_clear_now ? FLOP_ZERO : {1'b0, 1'b1, ss_new_entry[F_VALID-1:0]};

  // the key bank compares with the record's key in the search cycle and with
  // the row key when a row is checked. the count bank compares with M + 1 in
  // a write cycle, for the mask reload, and with the row count otherwise
  assign ss_key_ref = ss_loaded ? ss_key : ss_row_key;
  assign ss_count_ref = ss_write ? ss_next_min : ss_row_count;

  // the flops have no reset of their own. the sweep that follows every reset
  // empties them before any update or window read
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam [ENTRY_W-1:0] NUMBER = entry;

      wire [FLOP_BITS-1:0] flop_entry;

      assign ss_entry_en[entry] = ss_clear_now || (ss_write && ss_pick[entry]);

      mdk_greg #(
          .WIDTH(FLOP_BITS),
          .RESET(0)
      ) u_entry (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(ss_entry_en[entry]),
          .reg_d (ss_flop_d),
          .reg_q (flop_entry)
      );

      assign ss_valid[entry] = flop_entry[F_VALID];
      assign ss_valid_par[entry] = flop_entry[F_VALID_PAR];
      assign ss_pair_bad[entry] = flop_entry[F_VALID] == flop_entry[F_VALID_PAR];

      assign ss_key_equal[entry] = flop_entry[E_KEY+:KEY_W] == ss_key_ref;
      assign ss_count_equal[entry] = flop_entry[E_COUNT+:COUNT_W] == ss_count_ref;
      assign ss_key_bad[entry] = flop_entry[E_KEY_PAR+:KEY_PAR_W] != key_parity(
          flop_entry[E_KEY+:KEY_W]
      );
      assign ss_count_bad[entry] = flop_entry[E_COUNT_PAR+:COUNT_PAR_W] != count_parity(
          flop_entry[E_COUNT+:COUNT_W]
      );

      assign ss_win_sel[entry] = ss_win_index == NUMBER;
    end
  endgenerate

  // a clear or the sweep empties the flops in one cycle and leaves the
  // register file as it was. a row is read from the register file only while
  // its flops say that an update has written it since
  mdk_ram_1r1w #(
      .WIDTH (COPY_BITS),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W),
      .MACRO ("fakeregfile_64x64")
  ) u_copy (
      .clk      (clk),
      .ram_wen  (ss_write),
      .ram_waddr(ss_pick_index),
      .ram_wdata(ss_new_entry),
      .ram_ren  (ss_copy_ren),
      .ram_raddr(ss_copy_raddr),
      .ram_rdata(ss_copy)
  );

  assign ss_row_key = ss_copy[E_KEY+:KEY_W];
  assign ss_row_count = ss_copy[E_COUNT+:COUNT_W];
  assign ss_row_error = ss_copy[E_ERROR+:COUNT_W];

  assign ss_row_bad = (key_parity(
      ss_row_key
  ) != ss_copy[E_KEY_PAR+:KEY_PAR_W]) || (count_parity(
      ss_row_count
  ) != ss_copy[E_COUNT_PAR+:COUNT_PAR_W]) || (count_parity(
      ss_row_error
  ) != ss_copy[E_ERROR_PAR+:COUNT_PAR_W]);

  // search, in the cycle after the key load
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ss_loaded <= 1'b0;
    else ss_loaded <= ss_key_load;
  end

  assign ss_search = ss_loaded && !ss_clear_now;
  assign ss_hits = ss_valid & ss_key_equal;
  assign ss_hit_now = |ss_hits;
  assign ss_pick_now = ss_hit_now ? first_one(ss_hits) : first_one(ss_mask);
  assign ss_flop_bad = ss_key_bad | ss_pair_bad;
  assign ss_flop_bad_first = entry_number(first_one(ss_flop_bad));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_hit     <= 1'b0;
      ss_pick    <= FIRST_ENTRY;
      ss_read_s1 <= 1'b0;
    end else begin
      ss_read_s1 <= ss_search;

      // a clear leaves entry 0 as the one a miss replaces
      if (ss_clear_now) begin
        ss_hit  <= 1'b0;
        ss_pick <= FIRST_ENTRY;
      end else if (ss_search) begin
        ss_hit  <= ss_hit_now;
        ss_pick <= ss_pick_now;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ss_flop_bad_s1 <= 1'b0;
    else if (ss_search) ss_flop_bad_s1 <= |ss_flop_bad;
  end

  mdk_greg #(
      .WIDTH(ENTRY_W),
      .RESET(0)
  ) u_flop_bad_index (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(ss_search),
      .reg_d (ss_flop_bad_first),
      .reg_q (ss_flop_bad_index)
  );

  assign ss_pick_index = entry_number(ss_pick);

  assign ss_copy_ren = ss_win_start || ss_search;
  assign ss_copy_raddr = ss_win_start ? csr_tbl_index[ENTRY_W-1:0] : entry_number(ss_pick_now);

  // an entry that is read is checked in both copies in the next cycle. both
  // banks then compare with its row, so a differing key or count shows there
  assign ss_check_sel = ss_win_s1 ? ss_win_sel : ss_pick;
  assign ss_sel_valid = |(ss_valid & ss_check_sel);
  assign ss_sel_empty = !ss_sel_valid && (|(ss_valid_par & ss_check_sel));
  assign ss_sel_bad = ss_row_bad ||
      (|(ss_check_sel & (ss_key_bad | ss_count_bad | ss_pair_bad | ~ss_key_equal |
                         ~ss_count_equal)));

  // a masked entry was written at M, so the replaced row must hold M
  assign ss_read_bad = !ss_sel_empty && (ss_sel_bad || (!ss_hit && ss_row_count != ss_min));
  assign ss_found_bad = ss_read_s1 && !ss_clear_now && (ss_flop_bad_s1 || ss_read_bad);
  assign ss_found_index = ss_flop_bad_s1 ? ss_flop_bad_index : ss_pick_index;

  // the flop counts decide the mask reload, so their parity is checked there.
  // the written entry is left out, because its new count is used instead
  assign ss_reload_check = ss_count_bad & ~ss_pick;
  assign ss_reload_bad = ss_write && ss_mask_empty && (|ss_reload_check);
  assign ss_reload_index = entry_number(first_one(ss_reload_check));

  // the row's count and error are held from the check to the decision, so
  // a window read can take the register file port in between
  mdk_greg #(
      .WIDTH(2 * COUNT_W),
      .RESET(0)
  ) u_row_s2 (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(ss_read_s1),
      .reg_d ({ss_row_error, ss_row_count}),
      .reg_q ({ss_row_error_s2, ss_row_count_s2})
  );

  // a hit keeps its error and takes count + 1. a miss takes M as error and
  // M + 1 as count. both write the record's key, which also rewrites an
  // upset row key on a hit
  assign ss_inc_in = ss_min_step ? ss_next_min : ss_row_count_s2;
  assign ss_inc_out = (&ss_inc_in) ? ss_inc_in : ss_inc_in + COUNT_ONE;

  assign ss_new_count = ss_hit ? ss_inc_out : ss_next_min;
  assign ss_new_error = ss_hit ? ss_row_error_s2 : ss_min;
  assign ss_fields_d = {
    count_parity(ss_new_error), ss_new_error, count_parity(ss_new_count), ss_new_count
  };

  mdk_greg #(
      .WIDTH(FIELDS_W),
      .RESET(0)
  ) u_fields (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(ss_update),
      .reg_d (ss_fields_d),
      .reg_q (ss_fields)
  );

  assign ss_fields_count = ss_fields[COUNT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ss_update_s1 <= 1'b0;
    else ss_update_s1 <= ss_update;
  end

  // minimum and mask
  assign ss_mask_left = ss_mask & ~ss_pick;
  assign ss_mask_empty = ss_mask_left == {ENTRIES{1'b0}};
  assign ss_reload = (ss_count_equal & ~ss_pick) |
      (ss_pick & {ENTRIES{ss_fields_count == ss_next_min}});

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

  // the clear waits for a cycle in which no record waits to decide. the
  // window reads the register file at its start, compares both banks with
  // the row in the next cycle and answers from the row in the one after, so
  // it starts neither in a key load or search cycle nor while a decision or
  // its write is due. with a record in every slot that leaves the record's
  // check cycle. except for the key load, both are known from registers
  assign ss_clear_apply = ss_clear_pend && !ss_update_s1 && !ss_due && !ss_win_s1;
  assign ss_clear_now = ss_sweep || ss_clear_apply;
  assign ss_win_start = ss_win_pend && !ss_update_s1 && !ss_due && !ss_loaded && !ss_key_load &&
      !ss_clear_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_clear_pend <= 1'b0;
      ss_win_pend   <= 1'b0;
      ss_win_s1     <= 1'b0;
      ss_win_index  <= {ENTRY_W{1'b0}};
    end else begin
      if (ss_clear) ss_clear_pend <= 1'b1;
      else if (ss_clear_apply) ss_clear_pend <= 1'b0;
      if (csr_tbl_req && !csr_tbl_we && csr_tbl_sel == MDK_TBL_SPACE_SAVING) ss_win_pend <= 1'b1;
      else if (ss_win_start) ss_win_pend <= 1'b0;
      ss_win_s1 <= ss_win_start;
      if (ss_win_start) ss_win_index <= csr_tbl_index[ENTRY_W-1:0];
    end
  end

  // the answer leaves a cycle after the check, so the check stays off the
  // port paths. the register file is not read in the check cycle, so its
  // output still holds the row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_win_s2       <= 1'b0;
      ss_win_valid_s2 <= 1'b0;
      ss_win_empty_s2 <= 1'b0;
      ss_win_bad_s2   <= 1'b0;
    end else begin
      ss_win_s2 <= ss_win_s1;
      if (ss_win_s1) begin
        ss_win_valid_s2 <= ss_sel_valid;
        ss_win_empty_s2 <= ss_sel_empty;
        ss_win_bad_s2   <= !ss_sel_empty && ss_sel_bad;
      end
    end
  end

  assign cnt_tbl_ack = ss_win_s2;
  assign cnt_tbl_perr = ss_win_bad_s2;
  assign cnt_tbl_rdata = {
    {(TBL_DATA_W - 3 * WORD_W) {1'b0}},
    ss_copy[E_ERROR+:COUNT_W] & {COUNT_W{!ss_win_empty_s2}},
    ss_copy[E_COUNT+:COUNT_W] & {COUNT_W{!ss_win_empty_s2}},
    ss_win_valid_s2,
    {(WORD_W - 1 - (KEY_W - WORD_W)) {1'b0}},
    ss_copy[E_KEY+WORD_W+:KEY_W-WORD_W] & {(KEY_W - WORD_W) {!ss_win_empty_s2}},
    ss_copy[E_KEY+:WORD_W] & {WORD_W{!ss_win_empty_s2}}
  };

  // a window finding can meet the reload finding of the write that follows
  // its check, so it waits a cycle behind any update finding
  assign ss_win_found = (ss_win_s2 && ss_win_bad_s2) || ss_win_owed;
  assign ss_win_post = ss_win_found && !ss_found_bad && !ss_reload_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ss_win_owed <= 1'b0;
    else ss_win_owed <= ss_win_found && !ss_win_post;
  end

  // parity reports
  // a window read reports sequence 0
  assign ss_err_new = ss_found_bad || ss_reload_bad || ss_win_post;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ss_err_pend <= 1'b0;
    else if (ss_err_new) ss_err_pend <= 1'b1;
    else if (ss_err_take) ss_err_pend <= 1'b0;
  end

  mdk_greg #(
      .WIDTH(ENTRY_W + MDK_SEQ_W),
      .RESET(0)
  ) u_err (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(ss_err_new),
      .reg_d({
        (ss_found_bad || ss_reload_bad) ? ss_key_seq : {MDK_SEQ_W{1'b0}},
        ss_found_bad ? ss_found_index : ss_reload_bad ? ss_reload_index : ss_win_index
      }),
      .reg_q({ss_err_seq, ss_err_index})
  );

endmodule
