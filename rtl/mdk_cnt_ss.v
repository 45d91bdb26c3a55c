module mdk_cnt_ss (
    clk,
    rst_n,
    ss_sweep,
    ss_clear,
    ss_key_load,
    ss_key_in,
    ss_due,
    ss_update,
    ss_seq,
    ss_stall,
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
  localparam integer SIG_W = MDK_HALF_KEY_W;
  localparam integer COUNT_W = 16;
  localparam integer WORD_W = 32;
  localparam integer TBL_DATA_W = MDK_TBL_WORDS * WORD_W;

  // register file row, low bit first
  localparam integer E_KEY = 0;
  localparam integer E_KEY_PAR = E_KEY + KEY_W;
  localparam integer E_COUNT = E_KEY_PAR + KEY_PAR_W;
  localparam integer E_COUNT_PAR = E_COUNT + COUNT_W;
  localparam integer E_ERROR = E_COUNT_PAR + 2;
  localparam integer E_ERROR_PAR = E_ERROR + COUNT_W;
  localparam integer COPY_BITS = E_ERROR_PAR + 2;

  // the fields that an update computes before it writes
  localparam integer FIELDS_W = 2 * (COUNT_W + 2);

  // compare copy in flops, low bit first
  localparam integer F_SIG = 0;
  localparam integer F_COUNT = F_SIG + SIG_W;
  localparam integer F_VALID = F_COUNT + COUNT_W;
  localparam integer F_VALID_PAR = F_VALID + 1;
  localparam integer FLOP_BITS = F_VALID_PAR + 1;
  localparam [FLOP_BITS-1:0] FLOP_ZERO = {1'b1, 1'b0, {COUNT_W{1'b0}}, {SIG_W{1'b0}}};

  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [ENTRIES-1:0] FIRST_ENTRY = {{(ENTRIES - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  // table control
  input wire ss_sweep;
  input wire ss_clear;
  input wire ss_key_load;
  input wire [KEY_W-1:0] ss_key_in;
  input wire ss_due;
  input wire ss_update;
  input wire [MDK_SEQ_W-1:0] ss_seq;
  output wire ss_stall;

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
  function [KEY_PAR_W-1:0] key_parity(input [KEY_W-1:0] data);
    integer byte_index;
    begin
      key_parity = {KEY_PAR_W{1'b1}};
      for (byte_index = 0; byte_index < KEY_PAR_W; byte_index = byte_index + 1) begin
        key_parity[byte_index] = ~^data[byte_index*8+:8];
      end
    end
  endfunction

  function [1:0] count_parity(input [COUNT_W-1:0] data);
    begin
      count_parity = {~^data[15:8], ~^data[7:0]};
    end
  endfunction

  // The signature folds the four half keys, each rotated by its own amount,
  // so that keys that differ by the same bases in two halves still differ.
  function [SIG_W-1:0] signature(input [KEY_W-1:0] key);
    reg [SIG_W-1:0] half_1a;
    reg [SIG_W-1:0] half_1b;
    reg [SIG_W-1:0] half_2a;
    reg [SIG_W-1:0] half_2b;
    begin
      half_1a   = key[0+:SIG_W];
      half_1b   = key[SIG_W+:SIG_W];
      half_2a   = key[2*SIG_W+:SIG_W];
      half_2b   = key[3*SIG_W+:SIG_W];
      signature = half_1a ^ {half_1b[SIG_W-4:0], half_1b[SIG_W-1-:3]} ^
          {half_2a[SIG_W-6:0], half_2a[SIG_W-1-:5]} ^ {half_2b[SIG_W-10:0], half_2b[SIG_W-1-:9]};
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

  // compare copy
  wire    [ ENTRIES*FLOP_BITS-1:0] ss_flops;
  wire    [           ENTRIES-1:0] ss_entry_en;
  wire    [         FLOP_BITS-1:0] ss_flop_d;
  wire    [           ENTRIES-1:0] ss_valid;
  wire    [           ENTRIES-1:0] ss_valid_par;
  wire    [           ENTRIES-1:0] ss_sig_equal;
  wire    [           ENTRIES-1:0] ss_count_equal;
  reg     [             KEY_W-1:0] ss_key;
  wire    [         KEY_PAR_W-1:0] ss_key_par;
  wire    [             SIG_W-1:0] ss_key_sig;
  wire    [             SIG_W-1:0] ss_sig_ref;
  wire    [           COUNT_W-1:0] ss_count_ref;

  // full copy
  wire    [         COPY_BITS-1:0] ss_new_entry;
  wire                             ss_copy_ren;
  wire    [           ENTRY_W-1:0] ss_copy_raddr;
  wire    [         COPY_BITS-1:0] ss_copy;
  wire    [             KEY_W-1:0] ss_row_key;
  wire    [           COUNT_W-1:0] ss_row_count;
  wire    [           COUNT_W-1:0] ss_row_error;
  wire                             ss_row_bad;
  wire                             ss_row_match;

  // search for the record's entry
  reg                              ss_loaded;
  reg                              ss_near;
  reg     [           ENTRIES-1:0] ss_tried;
  reg                              ss_probe_s1;
  reg                              ss_more_s1;
  reg                              ss_check_s1;
  reg                              ss_done;
  reg                              ss_done_hit;
  reg                              ss_reported;
  reg     [           ENTRIES-1:0] ss_pick;
  wire    [           ENTRY_W-1:0] ss_pick_index;
  wire                             ss_searching;
  wire                             ss_verify_hit;
  wire    [           ENTRIES-1:0] ss_candidates;
  wire    [           ENTRIES-1:0] ss_probe;
  wire                             ss_probe_more;
  wire    [           ENTRIES-1:0] ss_victim;
  wire                             ss_step;
  wire                             ss_issue_probe;
  wire                             ss_issue_check;
  wire                             ss_hit_now;

  // checks of the entries read
  wire                             ss_pick_valid;
  wire                             ss_pick_valid_par;
  wire                             ss_pick_empty;
  wire                             ss_probe_bad;
  wire                             ss_check_bad;
  wire                             ss_found_bad;

  // minimum and mask
  reg     [           COUNT_W-1:0] ss_min;
  reg     [           COUNT_W-1:0] ss_next_min;
  reg                              ss_min_step;
  reg     [           ENTRIES-1:0] ss_mask;
  wire    [           ENTRIES-1:0] ss_mask_left;
  wire                             ss_mask_empty;
  wire    [           ENTRIES-1:0] ss_reload;

  // update stages
  reg                              ss_s1;
  wire                             ss_write;
  wire                             ss_clear_now;
  reg                              ss_clear_pend;
  wire                             ss_clear_apply;

  // new fields
  wire    [           COUNT_W-1:0] ss_inc_in;
  wire    [           COUNT_W-1:0] ss_inc_out;
  wire    [           COUNT_W-1:0] ss_new_count;
  wire    [           COUNT_W-1:0] ss_new_error;
  wire    [          FIELDS_W-1:0] ss_fields_d;
  wire    [          FIELDS_W-1:0] ss_fields;
  wire    [           COUNT_W-1:0] ss_fields_count;

  // window
  reg                              ss_win_pend;
  wire                             ss_win_start;
  reg                              ss_win_s1;
  reg     [           ENTRY_W-1:0] ss_win_index;
  wire    [           ENTRIES-1:0] ss_win_sel;
  wire                             ss_win_valid;
  wire                             ss_win_valid_par;
  wire                             ss_win_empty;
  wire                             ss_win_bad;
  reg                              ss_win_s2;
  reg                              ss_win_valid_s2;
  reg                              ss_win_empty_s2;
  reg                              ss_win_bad_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ss_key <= {KEY_W{1'b0}};
    else if (ss_key_load) ss_key <= ss_key_in;
  end

  assign ss_key_par = key_parity(ss_key);
  assign ss_key_sig = signature(ss_key);

  // entry writes
  assign ss_write = ss_s1;
  assign ss_new_entry = {ss_fields, ss_key_par, ss_key};
  assign ss_flop_d = ss_clear_now ? FLOP_ZERO : {1'b0, 1'b1, ss_fields_count, ss_key_sig};

  // The two compare banks serve more than one purpose. The signature bank
  // looks for the record's key while a search runs and checks the signature
  // of a replaced entry in the cycle after its row is read. The count bank
  // finds the counts at M + 1 in a write cycle and checks the count of a
  // probed entry in every other cycle.
  assign ss_sig_ref = ss_check_s1 ? signature(ss_row_key) : ss_key_sig;
  assign ss_count_ref = ss_write ? ss_next_min : ss_row_count;

  // The flops have no reset of their own. The sweep that follows every reset
  // empties them before any update or window read.
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam [ENTRY_W-1:0] NUMBER = entry;

      assign ss_entry_en[entry] = ss_clear_now || (ss_write && ss_pick[entry]);

      mdk_greg #(
          .WIDTH(FLOP_BITS),
          .RESET(0)
      ) u_entry (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(ss_entry_en[entry]),
          .reg_d (ss_flop_d),
          .reg_q (ss_flops[entry*FLOP_BITS+:FLOP_BITS])
      );

      assign ss_valid[entry] = ss_flops[entry*FLOP_BITS+F_VALID];
      assign ss_valid_par[entry] = ss_flops[entry*FLOP_BITS+F_VALID_PAR];
      assign ss_sig_equal[entry] = ss_flops[entry*FLOP_BITS+F_SIG+:SIG_W] == ss_sig_ref;
      assign ss_count_equal[entry] = ss_flops[entry*FLOP_BITS+F_COUNT+:COUNT_W] == ss_count_ref;
      assign ss_win_sel[entry] = ss_win_index == NUMBER;
    end
  endgenerate

  // A clear or the sweep empties the flops in one cycle and leaves the
  // register file as it was. A row is read from the register file only while
  // its flops say that an update has written it since.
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
  assign ss_row_match = ss_row_key == ss_key;

  assign ss_row_bad = (key_parity(
      ss_row_key
  ) != ss_copy[E_KEY_PAR+:KEY_PAR_W]) || (count_parity(
      ss_row_count
  ) != ss_copy[E_COUNT_PAR+:2]) || (count_parity(
      ss_row_error
  ) != ss_copy[E_ERROR_PAR+:2]);

  // search, from the cycle after the key load until the entry is known
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_loaded <= 1'b0;
      ss_near   <= 1'b0;
    end else begin
      ss_loaded <= ss_key_load;
      if (ss_loaded) ss_near <= 1'b1;
      else if (ss_due) ss_near <= 1'b0;
    end
  end

  // Entries whose flop signature matches are probed one per cycle in entry
  // order, and a probe hits when the full key in its row matches. When no
  // candidate is left, the lowest masked entry is read instead, so that the
  // entry a miss replaces is checked too.
  assign ss_searching = (ss_loaded || ss_near || ss_due) && !ss_done && !ss_clear_now;
  assign ss_verify_hit = ss_probe_s1 && ss_row_match;
  assign ss_candidates = ss_valid & ss_sig_equal & ~ss_tried;
  assign ss_probe = first_one(ss_candidates);
  assign ss_probe_more = |(ss_candidates & ~ss_probe);
  assign ss_victim = first_one(ss_mask);

  assign ss_step = ss_searching && !ss_verify_hit;
  assign ss_issue_probe = ss_step && (|ss_candidates);
  assign ss_issue_check = ss_step && !(|ss_candidates);
  assign ss_hit_now = ss_done ? ss_done_hit : ss_verify_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_tried    <= {ENTRIES{1'b0}};
      ss_probe_s1 <= 1'b0;
      ss_more_s1  <= 1'b0;
      ss_check_s1 <= 1'b0;
      ss_done     <= 1'b0;
      ss_done_hit <= 1'b0;
      ss_pick     <= FIRST_ENTRY;
    end else begin
      ss_probe_s1 <= ss_issue_probe;
      ss_more_s1  <= ss_issue_probe && ss_probe_more;
      ss_check_s1 <= ss_issue_check;
      if (ss_key_load) begin
        ss_tried    <= {ENTRIES{1'b0}};
        ss_done     <= 1'b0;
        ss_done_hit <= 1'b0;
      end else if (ss_clear_now) begin
        ss_done     <= 1'b1;
        ss_done_hit <= 1'b0;
      end else if (ss_searching) begin
        if (ss_issue_probe) ss_tried <= ss_tried | ss_probe;
        ss_done     <= !ss_issue_probe;
        ss_done_hit <= ss_verify_hit;
      end

      // a clear leaves entry 0 as the one a miss replaces
      if (ss_clear_now) ss_pick <= FIRST_ENTRY;
      else if (ss_issue_probe) ss_pick <= ss_probe;
      else if (ss_issue_check) ss_pick <= ss_victim;
    end
  end

  assign ss_pick_index = entry_number(ss_pick);

  // A probe that leaves other candidates behind may need another cycle, so
  // the decision waits for it. This comes from registers alone.
  assign ss_stall = ss_due && ss_probe_s1 && ss_more_s1 && !ss_done;

  assign ss_copy_ren = ss_win_start || ss_issue_probe || ss_issue_check;
  assign ss_copy_raddr = ss_win_start ? csr_tbl_index[ENTRY_W-1:0] :
      entry_number(ss_issue_probe ? ss_probe : ss_victim);

  // checks of the entries read
  assign ss_pick_valid = |(ss_valid & ss_pick);
  assign ss_pick_valid_par = |(ss_valid_par & ss_pick);
  assign ss_pick_empty = !ss_pick_valid && ss_pick_valid_par;

  // A probe whose key differs must still share the signature, or one of the
  // two copies is upset. A hit entry's flop count must equal its row count.
  assign ss_probe_bad = ss_probe_s1 && !ss_done &&
      ((ss_pick_valid == ss_pick_valid_par) || ss_row_bad ||
       (ss_row_match ? !(|(ss_count_equal & ss_pick)) : (signature(ss_row_key) != ss_key_sig)));

  // The replaced entry was masked, so its count must be M, and its flop
  // signature must be that of its row key.
  assign ss_check_bad = ss_check_s1 && !ss_pick_empty &&
      ((ss_pick_valid == ss_pick_valid_par) || ss_row_bad || (ss_row_count != ss_min) ||
       !(|(ss_sig_equal & ss_pick)));

  assign ss_found_bad = (ss_probe_bad || ss_check_bad) && !ss_reported;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ss_reported <= 1'b0;
    else if (ss_key_load) ss_reported <= 1'b0;
    else if (ss_found_bad) ss_reported <= 1'b1;
  end

  // A hit keeps its error and takes count + 1. A miss takes M as error and
  // M + 1 as count. The key needs no read, because a hit entry holds the key.
  assign ss_inc_in = ss_min_step ? ss_next_min : ss_row_count;
  assign ss_inc_out = (&ss_inc_in) ? ss_inc_in : ss_inc_in + COUNT_ONE;

  assign ss_new_count = ss_hit_now ? ss_inc_out : ss_next_min;
  assign ss_new_error = ss_hit_now ? ss_row_error : ss_min;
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
    if (!rst_n) ss_s1 <= 1'b0;
    else ss_s1 <= ss_update;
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

  // The clear waits for a cycle in which no record waits to decide. The
  // window read also stays off the register file while a search may read it
  // or still needs its row at the decision. Except for the key load, both
  // are known from registers alone.
  assign ss_clear_apply = ss_clear_pend && !ss_s1 && !ss_due && !ss_win_s1;
  assign ss_clear_now = ss_sweep || ss_clear_apply;
  assign ss_win_start = ss_win_pend && !ss_s1 && !ss_due && !ss_near && !ss_loaded &&
      !ss_key_load && !ss_clear_now && !ss_err_pend;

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

  // Window check, one cycle after the read. No entry is written in the
  // cycle of the read, so the flops still show the table as it was read.
  assign ss_win_valid = |(ss_valid & ss_win_sel);
  assign ss_win_valid_par = |(ss_valid_par & ss_win_sel);
  assign ss_win_empty = !ss_win_valid && ss_win_valid_par;
  assign ss_win_bad = !ss_win_empty && (ss_row_bad || (ss_win_valid == ss_win_valid_par));

  // The answer leaves a cycle after the check, so the check stays off the
  // port paths. The register file is not read in the check cycle, so its
  // output still holds the row.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_win_s2       <= 1'b0;
      ss_win_valid_s2 <= 1'b0;
      ss_win_empty_s2 <= 1'b0;
      ss_win_bad_s2   <= 1'b0;
    end else begin
      ss_win_s2 <= ss_win_s1;
      if (ss_win_s1) begin
        ss_win_valid_s2 <= ss_win_valid;
        ss_win_empty_s2 <= ss_win_empty;
        ss_win_bad_s2   <= ss_win_bad;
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

  // parity reports, a search with its record's sequence and a window read
  // with 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_err_pend  <= 1'b0;
      ss_err_index <= {ENTRY_W{1'b0}};
      ss_err_seq   <= {MDK_SEQ_W{1'b0}};
    end else if (ss_found_bad || (ss_win_s2 && ss_win_bad_s2)) begin
      ss_err_pend  <= 1'b1;
      ss_err_index <= ss_found_bad ? ss_pick_index : ss_win_index;
      ss_err_seq   <= ss_found_bad ? ss_seq : {MDK_SEQ_W{1'b0}};
    end else if (ss_err_take) begin
      ss_err_pend <= 1'b0;
    end
  end

endmodule
