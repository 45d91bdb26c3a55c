module mdk_bcm (
    clk,
    rst_n,
    csr_rs_count,
    csr_rs_type,
    csr_scrub_tick,
    csr_tbl_req,
    csr_tbl_we,
    csr_tbl_sel,
    csr_tbl_index,
    csr_tbl_wdata,
    bcm_tbl_ack,
    bcm_tbl_rdata,
    bcm_tbl_perr,
    prs_idx_valid,
    prs_idx_half,
    prs_idx_no_call,
    prs_idx_seq,
    prs_idx_perr,
    bcm_res_valid,
    bcm_res_match,
    bcm_res_id,
    bcm_res_one_mm,
    bcm_res_perr,
    bcm_res_seq,
    bcm_res_key,
    bcm_err_valid,
    bcm_err_src,
    bcm_err_index,
    bcm_err_seq,
    bcm_err_dropped,
    bcm_idle,
    bcm_sweep_done
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"

  localparam integer RS_TYPE_W = MDK_SEGS * MDK_SEG_TYPE_W;
  localparam integer HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam integer HALVES_NO_CALL_W = MDK_BC_TABLES * MDK_HALF_MAX;
  localparam integer TBL_DATA_W = MDK_TBL_WORDS * MDK_CSR_DATA_W;
  localparam integer ROW_DATA_W = MDK_BC_SLOTS * MDK_BCS_DATA_W;
  localparam integer INDEX_READS = 2;
  localparam integer TABLE_W = 2;
  localparam integer ERR_TABLE_LSB = 10;
  localparam integer LAST_BUCKET = MDK_BC_BUCKETS - 1;
  localparam integer FINDINGS = 2 * MDK_BC_TABLES;
  localparam integer DROP_W = $clog2(FINDINGS);

  input wire clk;
  input wire rst_n;

  // configuration
  input wire [3:0] csr_rs_count;
  input wire [RS_TYPE_W-1:0] csr_rs_type;
  input wire csr_scrub_tick;

  // table window
  input wire csr_tbl_req;
  input wire csr_tbl_we;
  input wire [MDK_TBL_SEL_W-1:0] csr_tbl_sel;
  input wire [MDK_BC_BKT_W-1:0] csr_tbl_index;
  input wire [TBL_DATA_W-1:0] csr_tbl_wdata;
  output reg bcm_tbl_ack;
  output wire [TBL_DATA_W-1:0] bcm_tbl_rdata;
  output wire bcm_tbl_perr;

  // index halves
  input wire prs_idx_valid;
  input wire [HALVES_W-1:0] prs_idx_half;
  input wire [HALVES_NO_CALL_W-1:0] prs_idx_no_call;
  input wire [MDK_SEQ_W-1:0] prs_idx_seq;
  input wire prs_idx_perr;

  // results
  output reg bcm_res_valid;
  output reg [INDEX_READS*MDK_MATCH_W-1:0] bcm_res_match;
  output reg [INDEX_READS*MDK_BC_ID_W-1:0] bcm_res_id;
  output reg [INDEX_READS-1:0] bcm_res_one_mm;
  output reg bcm_res_perr;
  output wire [MDK_SEQ_W-1:0] bcm_res_seq;
  output wire [HALVES_W-1:0] bcm_res_key;

  // errors and status
  output reg bcm_err_valid;
  output wire [MDK_ERR_SRC_W-1:0] bcm_err_src;
  output reg [MDK_ERR_INDEX_W-1:0] bcm_err_index;
  output reg [MDK_SEQ_W-1:0] bcm_err_seq;
  output reg [DROP_W-1:0] bcm_err_dropped;
  output wire bcm_idle;
  output reg bcm_sweep_done;

  // index reads present
  reg     [               INDEX_READS-1:0] bcm_present;
  reg     [               INDEX_READS-1:0] bcm_present_next;
  integer                                  seg;
  integer                                  index_count;

  // record stages
  reg                                      bcm_valid_s1;
  reg                                      bcm_valid_s2;
  reg                                      bcm_valid_s3;
  reg                                      bcm_valid_s4;
  reg                                      bcm_valid_s5;
  wire    [                  HALVES_W-1:0] bcm_half_s1;
  wire    [          HALVES_NO_CALL_W-1:0] bcm_no_call_s1;
  wire    [             MDK_BC_TABLES-1:0] bcm_lookup_s1;
  wire    [               INDEX_READS-1:0] bcm_present_s1;
  wire    [                 MDK_SEQ_W-1:0] bcm_seq_s1;
  wire                                     bcm_perr_s1;
  wire    [                  HALVES_W-1:0] bcm_half_s5;
  wire    [               INDEX_READS-1:0] bcm_present_s5;
  wire    [                 MDK_SEQ_W-1:0] bcm_seq_s5;
  wire                                     bcm_perr_s5;
  wire    [             MDK_BC_TABLES-1:0] bcm_lookup_in;

  // window, sweep and scrub
  reg                                      bcm_window_pending;
  reg     [             MDK_BC_TABLES-1:0] bcm_window_table;
  wire    [              MDK_BC_BKT_W-1:0] bcm_sweep_row;
  reg     [                           1:0] bcm_scrub_steps;
  reg                                      bcm_scrub_rd_s1;
  wire    [              MDK_BC_BKT_W-1:0] bcm_scrub_row;
  reg     [             MDK_BC_TABLES-1:0] bcm_scrub_found;
  reg     [             MDK_BC_TABLES-1:0] bcm_scrub_seen;
  wire    [MDK_BC_TABLES*MDK_BC_BKT_W-1:0] bcm_scrub_last;
  reg     [             MDK_BC_TABLES-1:0] bcm_scrub_new;
  wire                                     bcm_window_select;
  wire                                     bcm_frame_busy;
  wire                                     bcm_window_go;
  wire                                     bcm_sweep_go;
  wire                                     bcm_scrub_go;
  wire                                     bcm_spare_we;
  wire    [              MDK_BC_BKT_W-1:0] bcm_spare_addr;
  reg     [              MDK_BC_ROW_W-1:0] bcm_spare_wdata;
  wire    [             MDK_BC_TABLES-1:0] bcm_spare_ce;
  reg     [                ROW_DATA_W-1:0] bcm_window_rdata;

  // per-table results
  wire    [  MDK_BC_TABLES*ROW_DATA_W-1:0] bcm_row_data;
  wire    [             MDK_BC_TABLES-1:0] bcm_row_perr;
  wire    [MDK_BC_TABLES*MDK_BC_BKT_W-1:0] bcm_bucket0_s2;
  wire    [MDK_BC_TABLES*MDK_BC_BKT_W-1:0] bcm_bucket1_s2;
  wire    [             MDK_BC_TABLES-1:0] bcm_any0_s4;
  wire    [             MDK_BC_TABLES-1:0] bcm_many0_s4;
  wire    [             MDK_BC_TABLES-1:0] bcm_one_mismatch0_s4;
  wire    [             MDK_BC_TABLES-1:0] bcm_perr0_s4;
  wire    [ MDK_BC_TABLES*MDK_BC_ID_W-1:0] bcm_id0_s4;
  wire    [             MDK_BC_TABLES-1:0] bcm_any1_s5;
  wire    [             MDK_BC_TABLES-1:0] bcm_many1_s5;
  wire    [             MDK_BC_TABLES-1:0] bcm_one_mismatch1_s5;
  wire    [             MDK_BC_TABLES-1:0] bcm_perr1_s5;
  wire    [ MDK_BC_TABLES*MDK_BC_ID_W-1:0] bcm_id1_s5;

  // combine
  reg     [   INDEX_READS*MDK_MATCH_W-1:0] bcm_match_s5;
  reg     [   INDEX_READS*MDK_BC_ID_W-1:0] bcm_id_s5;
  reg     [               INDEX_READS-1:0] bcm_one_mismatch_s5;
  reg                                      bcm_table_perr_s5;
  integer                                  read;
  integer                                  bucket_read;
  integer                                  half;
  integer                                  half_table;
  integer                                  table_id;
  integer                                  wr_slot;
  reg     [                           3:0] hits;
  reg     [                           3:0] several;
  reg     [                           3:0] mismatch;
  reg     [               MDK_BC_ID_W-1:0] ids                  [0:3];
  reg                                      any_hit;
  reg                                      many_hits;
  reg                                      one_mismatch;
  reg     [               MDK_BC_ID_W-1:0] hit_id;

  // error reports
  wire    [                  FINDINGS-1:0] bcm_findings_s5;
  reg     [                  FINDINGS-1:0] bcm_report_pending;
  reg     [     FINDINGS*MDK_BC_BKT_W-1:0] bcm_report_bucket_in;
  wire    [     FINDINGS*MDK_BC_BKT_W-1:0] bcm_report_bucket;
  wire    [                 MDK_SEQ_W-1:0] bcm_report_seq;
  wire                                     bcm_report_load;
  reg     [                  FINDINGS-1:0] bcm_report_pick;
  reg     [             MDK_BC_TABLES-1:0] bcm_scrub_pick;
  reg     [           MDK_ERR_INDEX_W-1:0] bcm_report_index;
  reg                                      bcm_report_taken;
  reg     [                    DROP_W-1:0] bcm_report_left;
  integer                                  finding;
  integer                                  pending;
  integer                                  scrub_table;
  integer                                  scrub_check;
  integer                                  scrub_clear;
  integer                                  frame_table;

  function [MDK_BCS_PAR_W-1:0] slot_parity;
    input [MDK_BCS_DATA_W-1:0] data;
    integer group;
    integer bit_index;
    begin
      slot_parity = {MDK_BCS_PAR_W{1'b1}};
      for (group = 0; group < MDK_BCS_PAR_W; group = group + 1) begin
        for (bit_index = 8 * group; bit_index < 8 * group + 8; bit_index = bit_index + 1) begin
          if (bit_index < MDK_BCS_DATA_W) slot_parity[group] = slot_parity[group] ^ data[bit_index];
        end
      end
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
    bcm_present_next = {(index_count >= 2), (index_count >= 1)};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bcm_present <= {INDEX_READS{1'b0}};
    else bcm_present <= bcm_present_next;
  end

  // lookup enables
  genvar tbl;
  generate
    for (tbl = 0; tbl < MDK_BC_TABLES; tbl = tbl + 1) begin : gen_lookup
      assign bcm_lookup_in[tbl] = bcm_present[tbl/2] &&
          (prs_idx_no_call[tbl*MDK_HALF_MAX+:MDK_HALF_MAX] == {MDK_HALF_MAX{1'b0}});
    end
  endgenerate

  // stage valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcm_valid_s1  <= 1'b0;
      bcm_valid_s2  <= 1'b0;
      bcm_valid_s3  <= 1'b0;
      bcm_valid_s4  <= 1'b0;
      bcm_valid_s5  <= 1'b0;
      bcm_res_valid <= 1'b0;
    end else begin
      bcm_valid_s1  <= prs_idx_valid;
      bcm_valid_s2  <= bcm_valid_s1;
      bcm_valid_s3  <= bcm_valid_s2;
      bcm_valid_s4  <= bcm_valid_s3;
      bcm_valid_s5  <= bcm_valid_s4;
      bcm_res_valid <= bcm_valid_s5;
    end
  end

  // the s1 copy is held until the next record, at least four cycles, which
  // covers both bucket checks in s3 and s4
  mdk_greg #(
      .WIDTH(HALVES_W + HALVES_NO_CALL_W + MDK_BC_TABLES + INDEX_READS + MDK_SEQ_W + 1),
      .RESET(0)
  ) u_copy_s1 (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(prs_idx_valid),
      .reg_d({
        prs_idx_half, prs_idx_no_call, bcm_lookup_in, bcm_present, prs_idx_seq, prs_idx_perr
      }),
      .reg_q({bcm_half_s1, bcm_no_call_s1, bcm_lookup_s1, bcm_present_s1, bcm_seq_s1, bcm_perr_s1})
  );

  mdk_greg #(
      .WIDTH(HALVES_W + INDEX_READS + MDK_SEQ_W + 1),
      .RESET(0)
  ) u_copy_s5 (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(bcm_valid_s4),
      .reg_d ({bcm_half_s1, bcm_present_s1, bcm_seq_s1, bcm_perr_s1}),
      .reg_q ({bcm_half_s5, bcm_present_s5, bcm_seq_s5, bcm_perr_s5})
  );

  // tables
  generate
    for (tbl = 0; tbl < MDK_BC_TABLES; tbl = tbl + 1) begin : gen_table
      mdk_bcm_table #(
          .HALF_A(((tbl % 2) == 0) ? 1 : 0)
      ) u_table (
          .clk                 (clk),
          .rst_n               (rst_n),
          .bcm_valid_s2        (bcm_valid_s2),
          .bcm_valid_s3        (bcm_valid_s3),
          .bcm_valid_s4        (bcm_valid_s4),
          .bcm_key_s1          (bcm_half_s1[tbl*MDK_HALF_KEY_W+:MDK_HALF_KEY_W]),
          .bcm_other_s1        (bcm_half_s1[(tbl^1)*MDK_HALF_KEY_W+:MDK_HALF_KEY_W]),
          .bcm_other_no_call_s1(bcm_no_call_s1[(tbl^1)*MDK_HALF_MAX+:MDK_HALF_MAX]),
          .bcm_lookup_s1       (bcm_lookup_s1[tbl]),
          .bcm_spare_ce        (bcm_spare_ce[tbl]),
          .bcm_spare_we        (bcm_spare_we),
          .bcm_spare_addr      (bcm_spare_addr),
          .bcm_spare_wdata     (bcm_spare_wdata),
          .bcm_row_data        (bcm_row_data[tbl*ROW_DATA_W+:ROW_DATA_W]),
          .bcm_row_perr        (bcm_row_perr[tbl]),
          .bcm_bucket0_s2      (bcm_bucket0_s2[tbl*MDK_BC_BKT_W+:MDK_BC_BKT_W]),
          .bcm_bucket1_s2      (bcm_bucket1_s2[tbl*MDK_BC_BKT_W+:MDK_BC_BKT_W]),
          .bcm_any0_s4         (bcm_any0_s4[tbl]),
          .bcm_many0_s4        (bcm_many0_s4[tbl]),
          .bcm_one_mismatch0_s4(bcm_one_mismatch0_s4[tbl]),
          .bcm_perr0_s4        (bcm_perr0_s4[tbl]),
          .bcm_id0_s4          (bcm_id0_s4[tbl*MDK_BC_ID_W+:MDK_BC_ID_W]),
          .bcm_any1_s5         (bcm_any1_s5[tbl]),
          .bcm_many1_s5        (bcm_many1_s5[tbl]),
          .bcm_one_mismatch1_s5(bcm_one_mismatch1_s5[tbl]),
          .bcm_perr1_s5        (bcm_perr1_s5[tbl]),
          .bcm_id1_s5          (bcm_id1_s5[tbl*MDK_BC_ID_W+:MDK_BC_ID_W])
      );
    end
  endgenerate

  // select, index, write flag and data of the register block stay put from
  // the request to the ack, so only the request is kept here
  assign bcm_window_select = (csr_tbl_sel == MDK_TBL_BC1A) || (csr_tbl_sel == MDK_TBL_BC1B) ||
      (csr_tbl_sel == MDK_TBL_BC2A) || (csr_tbl_sel == MDK_TBL_BC2B);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcm_window_pending <= 1'b0;
    end else if (csr_tbl_req && bcm_window_select) begin
      bcm_window_pending <= 1'b1;
    end else if (bcm_window_go) begin
      bcm_window_pending <= 1'b0;
    end
  end

  generate
    for (tbl = 0; tbl < MDK_BC_TABLES; tbl = tbl + 1) begin : gen_window_table
      always @(*) bcm_window_table[tbl] = (csr_tbl_sel[TABLE_W-1:0] == tbl);
    end
  endgenerate

  // each record owns the RAM cycles of its s2 and s3 reads. every other cycle
  // is a spare slot, which goes to the window, then the sweep, then the scrub
  assign bcm_frame_busy = bcm_valid_s2 || bcm_valid_s3;
  assign bcm_window_go = bcm_window_pending && !bcm_frame_busy;
  assign bcm_sweep_go = !bcm_sweep_done && !bcm_frame_busy && !bcm_window_go;
  assign bcm_scrub_go = bcm_sweep_done && (bcm_scrub_steps != 2'd0) && !bcm_frame_busy &&
      !bcm_window_go && !bcm_scrub_rd_s1 && (bcm_scrub_found == {MDK_BC_TABLES{1'b0}});

  generate
    for (tbl = 0; tbl < MDK_BC_TABLES; tbl = tbl + 1) begin : gen_spare
      assign bcm_spare_ce[tbl] = bcm_sweep_go || bcm_scrub_go ||
          (bcm_window_go && bcm_window_table[tbl]);
    end
  endgenerate

  assign bcm_spare_we = bcm_window_go ? csr_tbl_we : !bcm_scrub_go;
  assign bcm_spare_addr = bcm_window_go ? csr_tbl_index : bcm_sweep_done ? bcm_scrub_row :
      bcm_sweep_row;

  // the sweep writes data zero, whose parity bits are all ones
  always @(*) begin
    for (wr_slot = 0; wr_slot < MDK_BC_SLOTS; wr_slot = wr_slot + 1) begin
      bcm_spare_wdata[wr_slot*MDK_BCS_W+:MDK_BCS_W] = bcm_window_go ?
          {slot_parity(csr_tbl_wdata[wr_slot*MDK_CSR_DATA_W+:MDK_BCS_DATA_W]),
           csr_tbl_wdata[wr_slot*MDK_CSR_DATA_W+:MDK_BCS_DATA_W]} : {{MDK_BCS_PAR_W{1'b1}},
                                                                     {MDK_BCS_DATA_W{1'b0}}};
    end
  end

  // reset sweep
  mdk_greg #(
      .WIDTH(MDK_BC_BKT_W)
  ) u_sweep_row (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(bcm_sweep_go),
      .reg_d (bcm_sweep_row + 1'b1),
      .reg_q (bcm_sweep_row)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcm_sweep_done <= 1'b0;
    end else if (bcm_sweep_go && bcm_sweep_row == LAST_BUCKET[MDK_BC_BKT_W-1:0]) begin
      bcm_sweep_done <= 1'b1;
    end
  end

  // the window answers in the cycle after its access, while the RAM output
  // still holds the bucket read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bcm_tbl_ack <= 1'b0;
    else bcm_tbl_ack <= bcm_window_go;
  end

  always @(*) begin
    bcm_window_rdata = {ROW_DATA_W{1'b0}};
    for (table_id = 0; table_id < MDK_BC_TABLES; table_id = table_id + 1) begin
      bcm_window_rdata = bcm_window_rdata | (bcm_row_data[table_id*ROW_DATA_W+:ROW_DATA_W] &
          {ROW_DATA_W{bcm_window_table[table_id]}});
    end
  end

  assign bcm_tbl_perr = |(bcm_row_perr & bcm_window_table);

  generate
    for (tbl = 0; tbl < MDK_TBL_WORDS; tbl = tbl + 1) begin : gen_rdata
      if (tbl < MDK_BC_SLOTS) begin : gen_slot
        assign bcm_tbl_rdata[tbl*MDK_CSR_DATA_W+:MDK_CSR_DATA_W] = {
          {(MDK_CSR_DATA_W - MDK_BCS_DATA_W) {1'b0}},
          bcm_window_rdata[tbl*MDK_BCS_DATA_W+:MDK_BCS_DATA_W]
        };
      end else begin : gen_zero
        assign bcm_tbl_rdata[tbl*MDK_CSR_DATA_W+:MDK_CSR_DATA_W] = {MDK_CSR_DATA_W{1'b0}};
      end
    end
  endgenerate

  // scrub steps are counted, so a step held back by waiting findings is made
  // up later. every table checks the same bucket in one spare slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcm_scrub_steps <= 2'd0;
      bcm_scrub_rd_s1 <= 1'b0;
    end else begin
      if (csr_scrub_tick && !bcm_scrub_go && bcm_scrub_steps != 2'd3) begin
        bcm_scrub_steps <= bcm_scrub_steps + 2'd1;
      end else if (!csr_scrub_tick && bcm_scrub_go) begin
        bcm_scrub_steps <= bcm_scrub_steps - 2'd1;
      end
      bcm_scrub_rd_s1 <= bcm_scrub_go;
    end
  end

  mdk_greg #(
      .WIDTH(MDK_BC_BKT_W)
  ) u_scrub_row (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(bcm_scrub_rd_s1),
      .reg_d (bcm_scrub_row + 1'b1),
      .reg_q (bcm_scrub_row)
  );

  // a finding is logged unless it repeats the table's last one. a window
  // write to that bucket makes it new again, and wins over a finding in the
  // same cycle because the write comes after the scrub read
  always @(*) begin
    for (scrub_check = 0; scrub_check < MDK_BC_TABLES; scrub_check = scrub_check + 1) begin
      bcm_scrub_new[scrub_check] = bcm_scrub_rd_s1 && bcm_row_perr[scrub_check] &&
          !(bcm_scrub_seen[scrub_check] &&
            bcm_scrub_last[scrub_check*MDK_BC_BKT_W+:MDK_BC_BKT_W] == bcm_scrub_row);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcm_scrub_found <= {MDK_BC_TABLES{1'b0}};
      bcm_scrub_seen  <= {MDK_BC_TABLES{1'b0}};
    end else begin
      bcm_scrub_found <= (bcm_scrub_found & ~bcm_scrub_pick) | bcm_scrub_new;
      for (scrub_clear = 0; scrub_clear < MDK_BC_TABLES; scrub_clear = scrub_clear + 1) begin
        if (bcm_scrub_new[scrub_clear]) begin
          bcm_scrub_seen[scrub_clear] <= !(bcm_window_go && csr_tbl_we &&
              bcm_window_table[scrub_clear] && csr_tbl_index == bcm_scrub_row);
        end else if (bcm_window_go && csr_tbl_we && bcm_window_table[scrub_clear] &&
                     csr_tbl_index == bcm_scrub_last[scrub_clear*MDK_BC_BKT_W+:MDK_BC_BKT_W]) begin
          bcm_scrub_seen[scrub_clear] <= 1'b0;
        end
      end
    end
  end

  generate
    for (tbl = 0; tbl < MDK_BC_TABLES; tbl = tbl + 1) begin : gen_scrub_last
      mdk_greg #(
          .WIDTH(MDK_BC_BKT_W),
          .RESET(0)
      ) u_last (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(bcm_scrub_new[tbl]),
          .reg_d (bcm_scrub_row),
          .reg_q (bcm_scrub_last[tbl*MDK_BC_BKT_W+:MDK_BC_BKT_W])
      );
    end
  endgenerate

  // the candidates of an index read are the table A hits within distance one
  // and the table B hits at distance one. a bucket row reports none, one or
  // several of them
  always @(*) begin
    for (read = 0; read < INDEX_READS; read = read + 1) begin
      for (half = 0; half < 2; half = half + 1) begin
        half_table         = 2 * read + half;
        hits[2*half]       = bcm_any0_s4[half_table];
        several[2*half]    = bcm_many0_s4[half_table];
        mismatch[2*half]   = bcm_one_mismatch0_s4[half_table];
        ids[2*half]        = bcm_id0_s4[half_table*MDK_BC_ID_W+:MDK_BC_ID_W];
        hits[2*half+1]     = bcm_any1_s5[half_table];
        several[2*half+1]  = bcm_many1_s5[half_table];
        mismatch[2*half+1] = bcm_one_mismatch1_s5[half_table];
        ids[2*half+1]      = bcm_id1_s5[half_table*MDK_BC_ID_W+:MDK_BC_ID_W];
      end

      any_hit   = 1'b0;
      many_hits = 1'b0;
      one_mismatch    = 1'b0;
      hit_id    = {MDK_BC_ID_W{1'b0}};
      for (bucket_read = 0; bucket_read < 4; bucket_read = bucket_read + 1) begin
        many_hits = many_hits || several[bucket_read] || (any_hit && hits[bucket_read]);
        any_hit   = any_hit || hits[bucket_read];
        if (hits[bucket_read]) begin
          one_mismatch = one_mismatch || mismatch[bucket_read];
          hit_id = hit_id | ids[bucket_read];
        end
      end

      if (!bcm_present_s5[read]) begin
        bcm_match_s5[read*MDK_MATCH_W+:MDK_MATCH_W] = MDK_MATCH_UNUSED;
      end else if (many_hits) begin
        bcm_match_s5[read*MDK_MATCH_W+:MDK_MATCH_W] = MDK_MATCH_AMBIGUOUS;
      end else if (any_hit) begin
        bcm_match_s5[read*MDK_MATCH_W+:MDK_MATCH_W] = MDK_MATCH_ONE;
      end else begin
        bcm_match_s5[read*MDK_MATCH_W+:MDK_MATCH_W] = MDK_MATCH_NONE;
      end
      bcm_one_mismatch_s5[read] = bcm_present_s5[read] && any_hit && !many_hits && one_mismatch;
      bcm_id_s5[read*MDK_BC_ID_W+:MDK_BC_ID_W] =
          (bcm_present_s5[read] && any_hit && !many_hits) ? hit_id : {MDK_BC_ID_W{1'b0}};
    end
  end

  // bucket checks of the record, 1A choice 0 first
  generate
    for (tbl = 0; tbl < MDK_BC_TABLES; tbl = tbl + 1) begin : gen_findings
      assign bcm_findings_s5[2*tbl]   = bcm_perr0_s4[tbl];
      assign bcm_findings_s5[2*tbl+1] = bcm_perr1_s5[tbl];
    end
  endgenerate

  always @(*) bcm_table_perr_s5 = |bcm_findings_s5;

  // one report leaves per cycle: the record's findings in order, then the
  // scrub's. a record whose findings arrive while more than four of the
  // previous record's still wait replaces them
  always @(*) begin
    bcm_report_pick  = {FINDINGS{1'b0}};
    bcm_scrub_pick   = {MDK_BC_TABLES{1'b0}};
    bcm_report_index = {MDK_ERR_INDEX_W{1'b0}};
    bcm_report_taken = 1'b0;
    for (finding = 0; finding < FINDINGS; finding = finding + 1) begin
      if (!bcm_report_taken && bcm_report_pending[finding]) begin
        bcm_report_taken = 1'b1;
        bcm_report_pick[finding] = 1'b1;
        bcm_report_index[ERR_TABLE_LSB+:TABLE_W] = finding[TABLE_W:1];
        bcm_report_index[MDK_BC_BKT_W-1:0] = bcm_report_bucket[finding*MDK_BC_BKT_W+:MDK_BC_BKT_W];
      end
    end
    for (scrub_table = 0; scrub_table < MDK_BC_TABLES; scrub_table = scrub_table + 1) begin
      if (!bcm_report_taken && bcm_scrub_found[scrub_table]) begin
        bcm_report_taken = 1'b1;
        bcm_scrub_pick[scrub_table] = 1'b1;
        bcm_report_index[ERR_TABLE_LSB+:TABLE_W] = scrub_table[TABLE_W-1:0];
        bcm_report_index[MDK_BC_BKT_W-1:0] = bcm_scrub_last[scrub_table*MDK_BC_BKT_W+:MDK_BC_BKT_W];
      end
    end
  end

  // findings that a new record replaces are counted out on bcm_err_dropped
  // in the cycle that the last one sent is reported, so the error log can add
  // them to its overflow count
  always @(*) begin
    bcm_report_left = {DROP_W{1'b0}};
    for (pending = 0; pending < FINDINGS; pending = pending + 1) begin
      if (bcm_report_pending[pending] && !bcm_report_pick[pending])
        bcm_report_left = bcm_report_left + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcm_report_pending    <= {FINDINGS{1'b0}};
      bcm_err_valid   <= 1'b0;
      bcm_err_dropped <= {DROP_W{1'b0}};
    end else begin
      if (bcm_report_load) bcm_report_pending <= bcm_findings_s5;
      else bcm_report_pending <= bcm_report_pending & ~bcm_report_pick;
      bcm_err_valid   <= bcm_report_taken;
      bcm_err_dropped <= bcm_report_load ? bcm_report_left : {DROP_W{1'b0}};
    end
  end

  // record buckets in finding order
  always @(*) begin
    for (frame_table = 0; frame_table < MDK_BC_TABLES; frame_table = frame_table + 1) begin
      bcm_report_bucket_in[2*frame_table*MDK_BC_BKT_W+:MDK_BC_BKT_W] =
          bcm_bucket0_s2[frame_table*MDK_BC_BKT_W+:MDK_BC_BKT_W];
      bcm_report_bucket_in[(2*frame_table+1)*MDK_BC_BKT_W+:MDK_BC_BKT_W] =
          bcm_bucket1_s2[frame_table*MDK_BC_BKT_W+:MDK_BC_BKT_W];
    end
  end

  assign bcm_report_load = bcm_valid_s5 && bcm_table_perr_s5;

  mdk_greg #(
      .WIDTH(FINDINGS * MDK_BC_BKT_W + MDK_SEQ_W),
      .RESET(0)
  ) u_report (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(bcm_report_load),
      .reg_d ({bcm_report_bucket_in, bcm_seq_s5}),
      .reg_q ({bcm_report_bucket, bcm_report_seq})
  );

  always @(posedge clk) begin
    bcm_err_index <= bcm_report_index;
    bcm_err_seq   <= (bcm_report_pending != {FINDINGS{1'b0}}) ? bcm_report_seq : {MDK_SEQ_W{1'b0}};
  end

  // result registers
  always @(posedge clk) begin
    bcm_res_match  <= bcm_match_s5;
    bcm_res_id     <= bcm_id_s5;
    bcm_res_one_mm <= bcm_one_mismatch_s5;
    bcm_res_perr   <= bcm_perr_s5 || bcm_table_perr_s5;
  end

  assign bcm_err_src = MDK_ERR_BC_TABLE;
  // the s5 copy holds until the next record reaches s4, past the result
  assign bcm_res_seq = bcm_seq_s5;
  assign bcm_res_key = bcm_half_s5;
  assign bcm_idle = !(bcm_valid_s1 || bcm_valid_s2 || bcm_valid_s3 || bcm_valid_s4 ||
                      bcm_valid_s5 || bcm_res_valid || (bcm_report_pending != {FINDINGS{1'b0}}));

endmodule
