module mdk_pair (
    clk,
    rst_n,
    csr_rs_count,
    csr_rs_type,
    csr_undet_profile,
    csr_scrub_tick,
    csr_tbl_req,
    csr_tbl_we,
    csr_tbl_sel,
    csr_tbl_index,
    csr_tbl_wdata,
    pair_tbl_ack,
    pair_tbl_rdata,
    pair_tbl_perr,
    bcm_res_valid,
    bcm_res_match,
    bcm_res_id,
    bcm_res_one_mm,
    bcm_res_perr,
    bcm_res_seq,
    bcm_res_key,
    pair_res_valid,
    pair_res_ctx,
    pair_res_profile,
    pair_res_route,
    pair_res_one_mm,
    pair_res_perr,
    pair_res_seq,
    pair_res_key,
    pair_err_valid,
    pair_err_src,
    pair_err_index,
    pair_err_seq,
    pair_idle,
    pair_sweep_done
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"

  localparam integer RS_TYPE_W = MDK_SEGS * MDK_SEG_TYPE_W;
  localparam integer HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam integer TBL_DATA_W = MDK_TBL_WORDS * MDK_CSR_DATA_W;
  localparam integer ROW_DATA_W = MDK_PAIR_SLOTS * MDK_PS_DATA_W;
  localparam integer INDEX_READS = 2;
  localparam integer HIGH_W = MDK_PAIR_KEY_W - MDK_PAIR_SHIFT;
  localparam integer CLASS_W = 3 + MDK_SAMPLE_W + MDK_PROFILE_W;
  localparam integer LAST_BUCKET = MDK_PAIR_BUCKETS - 1;
  localparam [MDK_PAIR_KEY_W-1:0] MULT0 = MDK_PAIR_MULT0[MDK_PAIR_KEY_W-1:0];
  localparam [MDK_PAIR_KEY_W-1:0] MULT1 = MDK_PAIR_MULT1[MDK_PAIR_KEY_W-1:0];
  localparam [MDK_PAIR_SHIFT-1:0] MULT0_LOW = MULT0[MDK_PAIR_SHIFT-1:0];
  localparam [MDK_PAIR_SHIFT-1:0] MULT1_LOW = MULT1[MDK_PAIR_SHIFT-1:0];
  localparam [HIGH_W-1:0] MULT0_HIGH = MULT0[MDK_PAIR_KEY_W-1:MDK_PAIR_SHIFT];
  localparam [HIGH_W-1:0] MULT1_HIGH = MULT1[MDK_PAIR_KEY_W-1:MDK_PAIR_SHIFT];
  localparam integer DIGITS_W = MDK_PAIR_SHIFT + 1;
  localparam integer LOW_PAD_W = MDK_PAIR_KEY_W - DIGITS_W;
`ifdef MDK_REDUCED
  localparam [8*24-1:0] MACRO = "fakeram7_64x256";
`else
  localparam [8*24-1:0] MACRO = "fakeram7_256x256";
`endif

  input wire clk;
  input wire rst_n;

  // configuration
  input wire [3:0] csr_rs_count;
  input wire [RS_TYPE_W-1:0] csr_rs_type;
  input wire [MDK_PROFILE_W-1:0] csr_undet_profile;
  input wire csr_scrub_tick;

  // table window
  input wire csr_tbl_req;
  input wire csr_tbl_we;
  input wire [MDK_TBL_SEL_W-1:0] csr_tbl_sel;
  input wire [MDK_BC_BKT_W-1:0] csr_tbl_index;
  input wire [TBL_DATA_W-1:0] csr_tbl_wdata;
  output reg pair_tbl_ack;
  output wire [TBL_DATA_W-1:0] pair_tbl_rdata;
  output wire pair_tbl_perr;

  // barcode results
  input wire bcm_res_valid;
  input wire [INDEX_READS*MDK_MATCH_W-1:0] bcm_res_match;
  input wire [INDEX_READS*MDK_BC_ID_W-1:0] bcm_res_id;
  input wire [INDEX_READS-1:0] bcm_res_one_mm;
  input wire bcm_res_perr;
  input wire [MDK_SEQ_W-1:0] bcm_res_seq;
  input wire [HALVES_W-1:0] bcm_res_key;

  // results
  output reg pair_res_valid;
  output reg [MDK_CTX_W-1:0] pair_res_ctx;
  output reg [MDK_PROFILE_W-1:0] pair_res_profile;
  output reg [MDK_ROUTE_W-1:0] pair_res_route;
  output reg pair_res_one_mm;
  output reg pair_res_perr;
  output wire [MDK_SEQ_W-1:0] pair_res_seq;
  output wire [HALVES_W-1:0] pair_res_key;

  // errors and status
  output reg pair_err_valid;
  output wire [MDK_ERR_SRC_W-1:0] pair_err_src;
  output reg [MDK_ERR_INDEX_W-1:0] pair_err_index;
  output reg [MDK_SEQ_W-1:0] pair_err_seq;
  output wire pair_idle;
  output reg pair_sweep_done;

  // index reads present
  reg                           pair_two_reads;
  reg                           pair_two_reads_next;
  integer                       seg;
  integer                       index_count;

  // record stages
  reg                           pair_valid_s1;
  reg                           pair_valid_s2;
  reg                           pair_valid_s3;
  reg                           pair_valid_s4;
  reg                           pair_valid_s5;
  reg                           pair_valid_s6;
  wire    [    MDK_MATCH_W-1:0] pair_match1_in;
  wire    [    MDK_MATCH_W-1:0] pair_match2_in;
  wire    [ MDK_PAIR_KEY_W-1:0] pair_key_in;
  wire                          pair_ambiguous_in;
  wire                          pair_none_in;
  wire    [ MDK_PAIR_KEY_W-1:0] pair_key_s1;
  wire                          pair_barcode_perr_s1;
  wire                          pair_ambiguous_s1;
  wire                          pair_none_s1;
  wire                          pair_one_mismatch_s1;
  wire    [      MDK_SEQ_W-1:0] pair_seq_s1;
  wire    [       HALVES_W-1:0] pair_half_s1;
  wire                          pair_barcode_perr_s4;
  wire                          pair_ambiguous_s4;
  wire                          pair_none_s4;
  wire                          pair_one_mismatch_s4;
  wire    [      MDK_SEQ_W-1:0] pair_seq_s4;
  wire    [       HALVES_W-1:0] pair_half_s4;

  // mixes
  reg     [ MDK_PAIR_KEY_W-1:0] pair_low0_s2;
  reg     [ MDK_PAIR_KEY_W-1:0] pair_low1_s2;
  reg     [         HIGH_W-1:0] pair_high0_s2;
  reg     [         HIGH_W-1:0] pair_high1_s2;
  wire    [ MDK_PAIR_KEY_W-1:0] pair_mix0_s2;
  wire    [ MDK_PAIR_KEY_W-1:0] pair_mix1_s2;
  reg     [ MDK_PAIR_BKT_W-1:0] pair_bucket0_s3;
  reg     [ MDK_PAIR_BKT_W-1:0] pair_bucket1_s3;
  reg     [MDK_PAIR_QUOT_W-1:0] pair_quotient0_s3;
  reg     [MDK_PAIR_QUOT_W-1:0] pair_quotient1_s3;

  // RAM
  wire                          pair_ram_ce;
  wire                          pair_ram_we;
  wire    [ MDK_PAIR_BKT_W-1:0] pair_ram_addr;
  reg     [ MDK_PAIR_ROW_W-1:0] pair_ram_wdata;
  wire    [ MDK_PAIR_ROW_W-1:0] pair_ram_rdata;
  wire    [MDK_PAIR_QUOT_W-1:0] pair_quotient_read;
  wire    [        CLASS_W-1:0] pair_class_read;
  reg     [     ROW_DATA_W-1:0] pair_row_data;
  integer                       rd_slot;
  integer                       wr_slot;

  // bucket results
  wire                          pair_any0_s5;
  wire                          pair_many0_s5;
  wire                          pair_perr0_s5;
  wire    [   MDK_SAMPLE_W-1:0] pair_sample0_s5;
  wire    [  MDK_PROFILE_W-1:0] pair_profile0_s5;
  wire                          pair_any1_s6;
  wire                          pair_many1_s6;
  wire                          pair_perr1_s6;
  wire    [   MDK_SAMPLE_W-1:0] pair_sample1_s6;
  wire    [  MDK_PROFILE_W-1:0] pair_profile1_s6;

  // routing
  wire                          pair_one_s6;
  wire                          pair_perr_s6;
  wire                          pair_lookup_perr_s6;
  reg     [    MDK_ROUTE_W-1:0] pair_route_s6;
  wire    [   MDK_SAMPLE_W-1:0] pair_sample_s6;
  wire    [  MDK_PROFILE_W-1:0] pair_profile_s6;

  // window, sweep and scrub
  reg                           pair_window_pending;
  wire    [ MDK_PAIR_BKT_W-1:0] pair_sweep_row;
  reg     [                1:0] pair_scrub_steps;
  reg                           pair_scrub_rd_s1;
  wire    [ MDK_PAIR_BKT_W-1:0] pair_scrub_row;
  reg                           pair_scrub_found;
  reg                           pair_scrub_seen;
  wire    [ MDK_PAIR_BKT_W-1:0] pair_scrub_last;
  wire                          pair_scrub_new;
  wire                          pair_frame_busy;
  wire                          pair_window_go;
  wire                          pair_sweep_go;
  wire                          pair_scrub_go;

  // error reports
  wire                          pair_report0_s5;
  wire                          pair_report1_s6;
  wire                          pair_report_scrub;
  reg     [ MDK_PAIR_BKT_W-1:0] pair_report_bucket;

  // each multiplier constant is split into signed digits with no two
  // neighbours nonzero, {minus, plus}, which needs fewer partial products
  // than its binary form
  localparam integer SIGNED_DIGITS_W = DIGITS_W;

  `include "mdk_signed_digits.vh"

  localparam [2*DIGITS_W-1:0] MULT0_LOW_DIGITS = signed_digits({1'b0, MULT0_LOW});
  localparam [2*DIGITS_W-1:0] MULT1_LOW_DIGITS = signed_digits({1'b0, MULT1_LOW});
  localparam [2*DIGITS_W-1:0] MULT0_HIGH_DIGITS = signed_digits({1'b0, MULT0_HIGH});
  localparam [2*DIGITS_W-1:0] MULT1_HIGH_DIGITS = signed_digits({1'b0, MULT1_HIGH});
  localparam [MDK_PAIR_KEY_W-1:0] MULT0_LOW_PLUS = {
    {LOW_PAD_W{1'b0}}, MULT0_LOW_DIGITS[DIGITS_W-1:0]
  };
  localparam [MDK_PAIR_KEY_W-1:0] MULT0_LOW_MINUS = {
    {LOW_PAD_W{1'b0}}, MULT0_LOW_DIGITS[2*DIGITS_W-1:DIGITS_W]
  };
  localparam [MDK_PAIR_KEY_W-1:0] MULT1_LOW_PLUS = {
    {LOW_PAD_W{1'b0}}, MULT1_LOW_DIGITS[DIGITS_W-1:0]
  };
  localparam [MDK_PAIR_KEY_W-1:0] MULT1_LOW_MINUS = {
    {LOW_PAD_W{1'b0}}, MULT1_LOW_DIGITS[2*DIGITS_W-1:DIGITS_W]
  };
  // digits above the high product's width drop out modulo its width
  localparam [HIGH_W-1:0] MULT0_HIGH_PLUS = MULT0_HIGH_DIGITS[HIGH_W-1:0];
  localparam [HIGH_W-1:0] MULT0_HIGH_MINUS = MULT0_HIGH_DIGITS[DIGITS_W+HIGH_W-1:DIGITS_W];
  localparam [HIGH_W-1:0] MULT1_HIGH_PLUS = MULT1_HIGH_DIGITS[HIGH_W-1:0];
  localparam [HIGH_W-1:0] MULT1_HIGH_MINUS = MULT1_HIGH_DIGITS[DIGITS_W+HIGH_W-1:DIGITS_W];

  function [MDK_PS_PAR_W-1:0] slot_parity;
    input [MDK_PS_DATA_W-1:0] data;
    integer group;
    integer bit_index;
    begin
      slot_parity = {MDK_PS_PAR_W{1'b1}};
      for (group = 0; group < MDK_PS_PAR_W; group = group + 1) begin
        for (bit_index = 8 * group; bit_index < 8 * group + 8; bit_index = bit_index + 1) begin
          if (bit_index < MDK_PS_DATA_W) slot_parity[group] = slot_parity[group] ^ data[bit_index];
        end
      end
    end
  endfunction

  // bucket row check, {any, many, parity error, sample, profile}
  function [CLASS_W-1:0] classify;
    input [MDK_PAIR_ROW_W-1:0] row;
    input choice;
    input [MDK_PAIR_QUOT_W-1:0] quotient;
    integer slot;
    reg [MDK_PS_W-1:0] entry;
    reg hit;
    reg any;
    reg many;
    reg perr;
    reg [MDK_SAMPLE_W-1:0] sample;
    reg [MDK_PROFILE_W-1:0] profile;
    begin
      any = 1'b0;
      many = 1'b0;
      perr = 1'b0;
      sample = {MDK_SAMPLE_W{1'b0}};
      profile = {MDK_PROFILE_W{1'b0}};
      for (slot = 0; slot < MDK_PAIR_SLOTS; slot = slot + 1) begin
        entry = row[slot*MDK_PS_W+:MDK_PS_W];
        hit = entry[MDK_PS_VALID] && (entry[MDK_PS_CHOICE] == choice) &&
            (entry[MDK_PS_QUOT+:MDK_PAIR_QUOT_W] == quotient);
        many = many || (any && hit);
        any = any || hit;
        if (hit) begin
          sample  = sample | entry[MDK_PS_SAMPLE+:MDK_SAMPLE_W];
          profile = profile | entry[MDK_PS_PROFILE+:MDK_PROFILE_W];
        end
        if (slot_parity(entry[MDK_PS_DATA_W-1:0]) != entry[MDK_PS_W-1:MDK_PS_DATA_W]) begin
          perr = 1'b1;
        end
      end
      classify = {any, many, perr, sample, profile};
    end
  endfunction

  // index reads of the run
  always @(*) begin
    index_count = 0;
    for (seg = 0; seg < MDK_SEGS; seg = seg + 1) begin
      if (seg < csr_rs_count && csr_rs_type[seg*MDK_SEG_TYPE_W+:MDK_SEG_TYPE_W] == MDK_SEG_INDEX) begin
        index_count = index_count + 1;
      end
    end
    pair_two_reads_next = (index_count >= 2);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pair_two_reads <= 1'b0;
    else pair_two_reads <= pair_two_reads_next;
  end

  // stage valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_s1  <= 1'b0;
      pair_valid_s2  <= 1'b0;
      pair_valid_s3  <= 1'b0;
      pair_valid_s4  <= 1'b0;
      pair_valid_s5  <= 1'b0;
      pair_valid_s6  <= 1'b0;
      pair_res_valid <= 1'b0;
    end else begin
      pair_valid_s1  <= bcm_res_valid;
      pair_valid_s2  <= pair_valid_s1;
      pair_valid_s3  <= pair_valid_s2;
      pair_valid_s4  <= pair_valid_s3;
      pair_valid_s5  <= pair_valid_s4;
      pair_valid_s6  <= pair_valid_s5;
      pair_res_valid <= pair_valid_s6;
    end
  end

  // pair key and barcode summary
  assign pair_match1_in = bcm_res_match[0+:MDK_MATCH_W];
  assign pair_match2_in = bcm_res_match[MDK_MATCH_W+:MDK_MATCH_W];
  assign pair_key_in = {
    bcm_res_id[0+:MDK_BC_ID_W],
    pair_two_reads ? bcm_res_id[MDK_BC_ID_W+:MDK_BC_ID_W] : {MDK_BC_ID_W{1'b0}}
  };

  assign pair_ambiguous_in = (pair_match1_in == MDK_MATCH_AMBIGUOUS) ||
      (pair_match2_in == MDK_MATCH_AMBIGUOUS);
  assign pair_none_in = (pair_match1_in == MDK_MATCH_NONE) || (pair_match2_in == MDK_MATCH_NONE) ||
      ((pair_match1_in == MDK_MATCH_UNUSED) && (pair_match2_in == MDK_MATCH_UNUSED));

  // the s1 copy is held until the next record, at least four cycles, and is
  // moved to s4 before it can be overwritten
  mdk_greg #(
      .WIDTH(MDK_PAIR_KEY_W + 4 + MDK_SEQ_W + HALVES_W),
      .RESET(0)
  ) u_copy_s1 (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(bcm_res_valid),
      .reg_d({
        pair_key_in,
        bcm_res_perr,
        pair_ambiguous_in,
        pair_none_in,
        |bcm_res_one_mm,
        bcm_res_seq,
        bcm_res_key
      }),
      .reg_q({
        pair_key_s1,
        pair_barcode_perr_s1,
        pair_ambiguous_s1,
        pair_none_s1,
        pair_one_mismatch_s1,
        pair_seq_s1,
        pair_half_s1
      })
  );

  mdk_greg #(
      .WIDTH(4 + MDK_SEQ_W + HALVES_W),
      .RESET(0)
  ) u_copy_s4 (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(pair_valid_s3),
      .reg_d({
        pair_barcode_perr_s1,
        pair_ambiguous_s1,
        pair_none_s1,
        pair_one_mismatch_s1,
        pair_seq_s1,
        pair_half_s1
      }),
      .reg_q({
        pair_barcode_perr_s4,
        pair_ambiguous_s4,
        pair_none_s4,
        pair_one_mismatch_s4,
        pair_seq_s4,
        pair_half_s4
      })
  );

  // each mix is split at the shift point into two partial products, whose sum
  // is formed in the next stage. the key in s1 holds until the next record, so
  // the mix registers need no enable and keep a record's buckets through s6
  always @(posedge clk) begin
    pair_low0_s2 <= pair_key_s1 * MULT0_LOW_PLUS - pair_key_s1 * MULT0_LOW_MINUS;
    pair_low1_s2 <= pair_key_s1 * MULT1_LOW_PLUS - pair_key_s1 * MULT1_LOW_MINUS;
    pair_high0_s2 <= pair_key_s1[HIGH_W-1:0] * MULT0_HIGH_PLUS -
        pair_key_s1[HIGH_W-1:0] * MULT0_HIGH_MINUS;
    pair_high1_s2 <= pair_key_s1[HIGH_W-1:0] * MULT1_HIGH_PLUS -
        pair_key_s1[HIGH_W-1:0] * MULT1_HIGH_MINUS;
  end

  assign pair_mix0_s2 = pair_low0_s2 + {pair_high0_s2, {MDK_PAIR_SHIFT{1'b0}}};
  assign pair_mix1_s2 = pair_low1_s2 + {pair_high1_s2, {MDK_PAIR_SHIFT{1'b0}}};

  always @(posedge clk) begin
    {pair_quotient0_s3, pair_bucket0_s3} <= pair_mix0_s2 ^ (pair_mix0_s2 >> MDK_PAIR_SHIFT);
    {pair_quotient1_s3, pair_bucket1_s3} <= pair_mix1_s2 ^ (pair_mix1_s2 >> MDK_PAIR_SHIFT);
  end

  // select, index, write flag and data of the register block stay put from
  // the request to the ack, so only the request is kept here
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_window_pending <= 1'b0;
    end else if (csr_tbl_req && csr_tbl_sel == MDK_TBL_PAIR) begin
      pair_window_pending <= 1'b1;
    end else if (pair_window_go) begin
      pair_window_pending <= 1'b0;
    end
  end

  // each record owns the RAM cycles of its s3 and s4 reads. every other cycle
  // is a spare slot, which goes to the window, then the sweep, then the scrub
  assign pair_frame_busy = pair_valid_s3 || pair_valid_s4;
  assign pair_window_go = pair_window_pending && !pair_frame_busy;
  assign pair_sweep_go = !pair_sweep_done && !pair_frame_busy && !pair_window_go;
  assign pair_scrub_go = pair_sweep_done && (pair_scrub_steps != 2'd0) && !pair_frame_busy &&
      !pair_window_go && !pair_scrub_rd_s1 && !pair_scrub_found;

  assign pair_ram_ce = pair_frame_busy || pair_window_go || pair_sweep_go || pair_scrub_go;
  assign pair_ram_we = pair_window_go ? csr_tbl_we : pair_sweep_go;
  assign pair_ram_addr = pair_valid_s3 ? pair_bucket0_s3 : pair_valid_s4 ? pair_bucket1_s3 :
      pair_window_go ? csr_tbl_index[MDK_PAIR_BKT_W-1:0] : pair_sweep_done ? pair_scrub_row :
      pair_sweep_row;

  // the sweep writes data zero, whose parity bits are all ones
  always @(*) begin
    for (wr_slot = 0; wr_slot < MDK_PAIR_SLOTS; wr_slot = wr_slot + 1) begin
      pair_ram_wdata[wr_slot*MDK_PS_W+:MDK_PS_W] = pair_window_go ?
          {slot_parity(csr_tbl_wdata[wr_slot*MDK_CSR_DATA_W+:MDK_PS_DATA_W]), csr_tbl_wdata[
           wr_slot*MDK_CSR_DATA_W+:MDK_PS_DATA_W]} : {{MDK_PS_PAR_W{1'b1}}, {MDK_PS_DATA_W{1'b0}}};
    end
  end

  mdk_ram_sp #(
      .WIDTH (MDK_PAIR_ROW_W),
      .DEPTH (MDK_PAIR_BUCKETS),
      .ADDR_W(MDK_PAIR_BKT_W),
      .MACRO (MACRO)
  ) u_ram (
      .clk      (clk),
      .ram_ce   (pair_ram_ce),
      .ram_we   (pair_ram_we),
      .ram_addr (pair_ram_addr),
      .ram_wdata(pair_ram_wdata),
      .ram_rdata(pair_ram_rdata)
  );

  // reset sweep
  mdk_greg #(
      .WIDTH(MDK_PAIR_BKT_W)
  ) u_sweep_row (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pair_sweep_go),
      .reg_d (pair_sweep_row + 1'b1),
      .reg_q (pair_sweep_row)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_sweep_done <= 1'b0;
    end else if (pair_sweep_go && pair_sweep_row == LAST_BUCKET[MDK_PAIR_BKT_W-1:0]) begin
      pair_sweep_done <= 1'b1;
    end
  end

  // row check, choice 1 in s5
  assign pair_quotient_read = pair_valid_s5 ? pair_quotient1_s3 : pair_quotient0_s3;
  assign pair_class_read = classify(pair_ram_rdata, pair_valid_s5, pair_quotient_read);

  mdk_greg #(
      .WIDTH(CLASS_W),
      .RESET(0)
  ) u_choice0 (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pair_valid_s4),
      .reg_d (pair_class_read),
      .reg_q ({pair_any0_s5, pair_many0_s5, pair_perr0_s5, pair_sample0_s5, pair_profile0_s5})
  );

  mdk_greg #(
      .WIDTH(CLASS_W),
      .RESET(0)
  ) u_choice1 (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pair_valid_s5),
      .reg_d (pair_class_read),
      .reg_q ({pair_any1_s6, pair_many1_s6, pair_perr1_s6, pair_sample1_s6, pair_profile1_s6})
  );

  // routing
  assign pair_one_s6 = (pair_any0_s5 ^ pair_any1_s6) && !pair_many0_s5 && !pair_many1_s6;
  // pair buckets matter only when both index reads matched, so the key-0 lookup
  // of an unmatched record can never quarantine it
  assign pair_lookup_perr_s6 = !pair_ambiguous_s4 && !pair_none_s4 &&
      (pair_perr0_s5 || pair_perr1_s6);
  assign pair_perr_s6 = pair_barcode_perr_s4 || pair_lookup_perr_s6;
  assign pair_sample_s6 = pair_any0_s5 ? pair_sample0_s5 : pair_sample1_s6;
  assign pair_profile_s6 = pair_any0_s5 ? pair_profile0_s5 : pair_profile1_s6;

  always @(*) begin
    if (pair_ambiguous_s4) pair_route_s6 = MDK_ROUTE_AMBIGUOUS;
    else if (pair_none_s4) pair_route_s6 = MDK_ROUTE_NO_MATCH;
    else if (pair_one_s6) pair_route_s6 = MDK_ROUTE_SAMPLE;
    else pair_route_s6 = MDK_ROUTE_UNKNOWN_PAIR;
  end

  // result registers
  always @(posedge clk) begin
    if (pair_perr_s6) begin
      pair_res_ctx     <= MDK_CTX_QUAR[MDK_CTX_W-1:0];
      pair_res_profile <= csr_undet_profile;
    end else if (pair_route_s6 == MDK_ROUTE_SAMPLE) begin
      pair_res_ctx     <= {1'b0, pair_sample_s6};
      pair_res_profile <= pair_profile_s6;
    end else begin
      pair_res_ctx     <= MDK_CTX_UNDET[MDK_CTX_W-1:0];
      pair_res_profile <= csr_undet_profile;
    end
    pair_res_route <= pair_route_s6;
    pair_res_one_mm <= (pair_route_s6 == MDK_ROUTE_SAMPLE) && pair_one_mismatch_s4 && !pair_perr_s6;
    pair_res_perr <= pair_perr_s6;
  end

  // the window answers in the cycle after its access, while the RAM output
  // still holds the bucket read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pair_tbl_ack <= 1'b0;
    else pair_tbl_ack <= pair_window_go;
  end

  always @(*) begin
    for (rd_slot = 0; rd_slot < MDK_PAIR_SLOTS; rd_slot = rd_slot + 1) begin
      pair_row_data[rd_slot*MDK_PS_DATA_W+:MDK_PS_DATA_W] =
          pair_ram_rdata[rd_slot*MDK_PS_W+:MDK_PS_DATA_W];
    end
  end

  assign pair_tbl_perr = pair_class_read[CLASS_W-3];

  genvar word;
  generate
    for (word = 0; word < MDK_TBL_WORDS; word = word + 1) begin : gen_rdata
      if (word < MDK_PAIR_SLOTS) begin : gen_slot
        assign pair_tbl_rdata[word*MDK_CSR_DATA_W+:MDK_CSR_DATA_W] = {
          {(MDK_CSR_DATA_W - MDK_PS_DATA_W) {1'b0}},
          pair_row_data[word*MDK_PS_DATA_W+:MDK_PS_DATA_W]
        };
      end else begin : gen_zero
        assign pair_tbl_rdata[word*MDK_CSR_DATA_W+:MDK_CSR_DATA_W] = {MDK_CSR_DATA_W{1'b0}};
      end
    end
  endgenerate

  // scrub steps are counted, so a step held back by a waiting finding is made
  // up later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_scrub_steps <= 2'd0;
      pair_scrub_rd_s1 <= 1'b0;
    end else begin
      if (csr_scrub_tick && !pair_scrub_go && pair_scrub_steps != 2'd3) begin
        pair_scrub_steps <= pair_scrub_steps + 2'd1;
      end else if (!csr_scrub_tick && pair_scrub_go) begin
        pair_scrub_steps <= pair_scrub_steps - 2'd1;
      end
      pair_scrub_rd_s1 <= pair_scrub_go;
    end
  end

  mdk_greg #(
      .WIDTH(MDK_PAIR_BKT_W)
  ) u_scrub_row (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pair_scrub_rd_s1),
      .reg_d (pair_scrub_row + 1'b1),
      .reg_q (pair_scrub_row)
  );

  // a finding is logged unless it repeats the last one. a window write to
  // that bucket makes it new again, and wins over a finding in the same
  // cycle because the write comes after the scrub read
  assign pair_scrub_new = pair_scrub_rd_s1 && pair_class_read[CLASS_W-3] &&
      !(pair_scrub_seen && pair_scrub_last == pair_scrub_row);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_scrub_found <= 1'b0;
      pair_scrub_seen  <= 1'b0;
    end else begin
      pair_scrub_found <= (pair_scrub_found && !pair_report_scrub) || pair_scrub_new;
      if (pair_scrub_new) begin
        pair_scrub_seen <= !(pair_window_go && csr_tbl_we &&
            csr_tbl_index[MDK_PAIR_BKT_W-1:0] == pair_scrub_row);
      end else if (pair_window_go && csr_tbl_we &&
                   csr_tbl_index[MDK_PAIR_BKT_W-1:0] == pair_scrub_last) begin
        pair_scrub_seen <= 1'b0;
      end
    end
  end

  mdk_greg #(
      .WIDTH(MDK_PAIR_BKT_W),
      .RESET(0)
  ) u_scrub_last (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pair_scrub_new),
      .reg_d (pair_scrub_row),
      .reg_q (pair_scrub_last)
  );

  // choice 0 is reported from s5 and choice 1 from s6, so a record's two
  // reports never meet another record's. a scrub finding takes a free cycle
  assign pair_report0_s5   = pair_valid_s5 && !pair_ambiguous_s4 && !pair_none_s4 && pair_perr0_s5;
  assign pair_report1_s6   = pair_valid_s6 && !pair_ambiguous_s4 && !pair_none_s4 && pair_perr1_s6;
  assign pair_report_scrub = pair_scrub_found && !pair_report0_s5 && !pair_report1_s6;

  always @(*) begin
    if (pair_report0_s5) pair_report_bucket = pair_bucket0_s3;
    else if (pair_report1_s6) pair_report_bucket = pair_bucket1_s3;
    else pair_report_bucket = pair_scrub_last;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pair_err_valid <= 1'b0;
    else pair_err_valid <= pair_report0_s5 || pair_report1_s6 || pair_report_scrub;
  end

  always @(posedge clk) begin
    pair_err_index <= {{(MDK_ERR_INDEX_W - MDK_PAIR_BKT_W) {1'b0}}, pair_report_bucket};
    pair_err_seq   <= (pair_report0_s5 || pair_report1_s6) ? pair_seq_s4 : {MDK_SEQ_W{1'b0}};
  end

  assign pair_err_src = MDK_ERR_PAIR_TABLE;
  // the s4 copy holds until the next record reaches s3, past the result
  assign pair_res_seq = pair_seq_s4;
  assign pair_res_key = pair_half_s4;
  assign pair_idle = !(pair_valid_s1 || pair_valid_s2 || pair_valid_s3 || pair_valid_s4 ||
      pair_valid_s5 || pair_valid_s6 || pair_res_valid);

endmodule
