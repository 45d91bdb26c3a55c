module mdk_bcm_sva (
    clk,
    rst_n,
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
    bcm_idle,
    bcm_sweep_done,
    bcm_valid_s2,
    bcm_valid_s3,
    bcm_valid_s5,
    bcm_table_perr_s5,
    bcm_report_pending,
    bcm_window_pending,
    bcm_window_go,
    bcm_sweep_go,
    bcm_scrub_go
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"

  localparam integer HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam integer TBL_DATA_W = MDK_TBL_WORDS * MDK_CSR_DATA_W;
  localparam integer LATENCY = 6;
  localparam integer SWEEP_LIMIT = 2 * MDK_BC_BUCKETS + 16;
  localparam integer FINDINGS = 2 * MDK_BC_TABLES;

  input wire clk;
  input wire rst_n;
  input wire csr_scrub_tick;
  input wire csr_tbl_req;
  input wire csr_tbl_we;
  input wire [MDK_TBL_SEL_W-1:0] csr_tbl_sel;
  input wire [MDK_BC_BKT_W-1:0] csr_tbl_index;
  input wire [TBL_DATA_W-1:0] csr_tbl_wdata;
  input wire bcm_tbl_ack;
  input wire [TBL_DATA_W-1:0] bcm_tbl_rdata;
  input wire bcm_tbl_perr;
  input wire prs_idx_valid;
  input wire [HALVES_W-1:0] prs_idx_half;
  input wire [MDK_SEQ_W-1:0] prs_idx_seq;
  input wire prs_idx_perr;
  input wire bcm_res_valid;
  input wire [2*MDK_MATCH_W-1:0] bcm_res_match;
  input wire [2*MDK_BC_ID_W-1:0] bcm_res_id;
  input wire [1:0] bcm_res_one_mm;
  input wire bcm_res_perr;
  input wire [MDK_SEQ_W-1:0] bcm_res_seq;
  input wire [HALVES_W-1:0] bcm_res_key;
  input wire bcm_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] bcm_err_src;
  input wire [MDK_ERR_INDEX_W-1:0] bcm_err_index;
  input wire [MDK_SEQ_W-1:0] bcm_err_seq;
  input wire bcm_idle;
  input wire bcm_sweep_done;
  input wire bcm_valid_s2;
  input wire bcm_valid_s3;
  input wire bcm_valid_s5;
  input wire bcm_table_perr_s5;
  input wire [FINDINGS-1:0] bcm_report_pending;
  input wire bcm_window_pending;
  input wire bcm_window_go;
  input wire bcm_sweep_go;
  input wire bcm_scrub_go;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire  window_req = csr_tbl_req && (csr_tbl_sel <= MDK_TBL_BC2B);
  logic window_open;
  logic window_read;
  int   since_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open <= 1'b0;
      window_read <= 1'b0;
      since_reset <= 0;
    end else begin
      if (window_req) begin
        window_open <= 1'b1;
        window_read <= !csr_tbl_we;
      end else if (bcm_tbl_ack) begin
        window_open <= 1'b0;
      end
      if (since_reset < SWEEP_LIMIT + 1) since_reset <= since_reset + 1;
    end
  end

  // record input
  a_idx_spacing :
  assert property (prs_idx_valid |=> !prs_idx_valid ##1 !prs_idx_valid ##1 !prs_idx_valid)
  else $error("%m: index halves closer than 4 cycles");
  a_idx_after_sweep :
  assert property (prs_idx_valid |-> bcm_sweep_done)
  else $error("%m: record before the sweep finished");
  a_idx_known :
  assert property (prs_idx_valid |-> !$isunknown({prs_idx_half, prs_idx_seq, prs_idx_perr}));

  // one result per record at a fixed latency
  a_res_latency :
  assert property (prs_idx_valid |-> ##LATENCY bcm_res_valid);
  a_res_has_record :
  assert property (bcm_res_valid |-> $past(prs_idx_valid, LATENCY));
  a_res_passthrough :
  assert property (bcm_res_valid |-> bcm_res_seq == $past(
      prs_idx_seq, LATENCY
  ) && bcm_res_key == $past(
      prs_idx_half, LATENCY
  ));
  a_res_idx_perr :
  assert property (bcm_res_valid && $past(prs_idx_perr, LATENCY) |-> bcm_res_perr);
  a_res_known :
  assert property (bcm_res_valid |-> !$isunknown(
      {bcm_res_match, bcm_res_id, bcm_res_one_mm, bcm_res_perr, bcm_err_valid}
  ));

  // an ID and a mismatch flag only with a single match
  genvar read;
  generate
    for (read = 0; read < 2; read = read + 1) begin : gen_read
      a_id_only_with_match :
      assert property (bcm_res_valid &&
          bcm_res_match[read*MDK_MATCH_W+:MDK_MATCH_W] != MDK_MATCH_ONE |->
          bcm_res_id[read*MDK_BC_ID_W+:MDK_BC_ID_W] == '0 && !bcm_res_one_mm[read]);
      c_one_mismatch :
      cover property (bcm_res_valid && bcm_res_one_mm[read]);
      c_ambiguous :
      cover property (bcm_res_valid &&
          bcm_res_match[read*MDK_MATCH_W+:MDK_MATCH_W] == MDK_MATCH_AMBIGUOUS);
    end
  endgenerate

  // error reports
  a_err_location :
  assert property (bcm_err_valid |->
      bcm_err_src == MDK_ERR_BC_TABLE && bcm_err_index[MDK_ERR_INDEX_W-1:12] == '0 &&
      int'(bcm_err_index[9:0]) < MDK_BC_BUCKETS);
  a_err_known :
  assert property (bcm_err_valid |-> !$isunknown({bcm_err_index, bcm_err_seq}));

  // RAM frame: record reads own their cycles, spare slots take the rest
  a_frame_exclusive :
  assert property ((bcm_valid_s2 || bcm_valid_s3) |->
      !bcm_window_go && !bcm_sweep_go && !bcm_scrub_go);
  a_window_before_sweep :
  assert property (!(bcm_window_go && bcm_sweep_go));
  a_scrub_last :
  assert property (bcm_scrub_go |-> !bcm_window_go && !bcm_sweep_go && bcm_sweep_done);
  a_scrub_after_sweep :
  assert property (csr_scrub_tick |-> bcm_sweep_done);

  // sweep
  a_sweep_sticky :
  assert property (bcm_sweep_done |=> bcm_sweep_done);
  a_sweep_bounded :
  assert property (since_reset > SWEEP_LIMIT |-> bcm_sweep_done);

  // table window
  a_window_single :
  assert property (window_req |-> !window_open && !bcm_window_pending)
  else $error("%m: window request before the previous ack");
  a_window_write_idle :
  assert property (window_req && csr_tbl_we |-> bcm_idle && bcm_sweep_done);
  a_window_ack_bound :
  assert property (window_req |-> ##[2:4] bcm_tbl_ack);
  a_window_inputs_held :
  assert property (window_open |-> $stable({csr_tbl_sel, csr_tbl_index, csr_tbl_we, csr_tbl_wdata}))
  else $error("%m: window request changed before its ack");
  a_window_ack_pulse :
  assert property (bcm_tbl_ack |=> !bcm_tbl_ack);
  a_window_ack_requested :
  assert property (bcm_tbl_ack |-> window_open);
  a_window_rdata_known :
  assert property (bcm_tbl_ack && window_read |-> !$isunknown({bcm_tbl_rdata, bcm_tbl_perr}));

  // idle
  a_busy_after_record :
  assert property (prs_idx_valid |=> !bcm_idle);
  a_idle_quiet :
  assert property (bcm_idle |-> !bcm_res_valid && bcm_report_pending == '0);

  c_back_to_back :
  cover property (prs_idx_valid ##4 prs_idx_valid);
  c_window_in_traffic :
  cover property (bcm_window_pending && (bcm_valid_s2 || bcm_valid_s3));
  c_table_error :
  cover property (bcm_err_valid && bcm_err_seq != '0);
  c_scrub_error :
  cover property (bcm_err_valid && bcm_err_seq == '0);
  c_two_reports :
  cover property (bcm_err_valid ##1 bcm_err_valid);
  c_scrub_in_traffic :
  cover property (bcm_scrub_go && !bcm_idle);
  c_reports_replaced :
  cover property (bcm_valid_s5 && bcm_table_perr_s5 && $countones(bcm_report_pending) > 1);

endmodule

bind mdk_bcm mdk_bcm_sva u_sva (.*);
