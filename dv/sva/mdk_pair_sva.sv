module mdk_pair_sva (
    clk,
    rst_n,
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
    pair_sweep_done,
    pair_valid_s3,
    pair_valid_s4,
    pair_window_pending,
    pair_window_go,
    pair_sweep_go,
    pair_scrub_go
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"

  localparam integer HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam integer TBL_DATA_W = MDK_TBL_WORDS * MDK_CSR_DATA_W;
  localparam integer LATENCY = 7;
  localparam integer SWEEP_LIMIT = 2 * MDK_PAIR_BUCKETS + 16;

  input wire clk;
  input wire rst_n;
  input wire [MDK_PROFILE_W-1:0] csr_undet_profile;
  input wire csr_scrub_tick;
  input wire csr_tbl_req;
  input wire csr_tbl_we;
  input wire [MDK_TBL_SEL_W-1:0] csr_tbl_sel;
  input wire [MDK_BC_BKT_W-1:0] csr_tbl_index;
  input wire [TBL_DATA_W-1:0] csr_tbl_wdata;
  input wire pair_tbl_ack;
  input wire [TBL_DATA_W-1:0] pair_tbl_rdata;
  input wire pair_tbl_perr;
  input wire bcm_res_valid;
  input wire [2*MDK_MATCH_W-1:0] bcm_res_match;
  input wire [1:0] bcm_res_one_mm;
  input wire bcm_res_perr;
  input wire [MDK_SEQ_W-1:0] bcm_res_seq;
  input wire [HALVES_W-1:0] bcm_res_key;
  input wire pair_res_valid;
  input wire [MDK_CTX_W-1:0] pair_res_ctx;
  input wire [MDK_PROFILE_W-1:0] pair_res_profile;
  input wire [MDK_ROUTE_W-1:0] pair_res_route;
  input wire pair_res_one_mm;
  input wire pair_res_perr;
  input wire [MDK_SEQ_W-1:0] pair_res_seq;
  input wire [HALVES_W-1:0] pair_res_key;
  input wire pair_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] pair_err_src;
  input wire [MDK_ERR_INDEX_W-1:0] pair_err_index;
  input wire [MDK_SEQ_W-1:0] pair_err_seq;
  input wire pair_idle;
  input wire pair_sweep_done;
  input wire pair_valid_s3;
  input wire pair_valid_s4;
  input wire pair_window_pending;
  input wire pair_window_go;
  input wire pair_sweep_go;
  input wire pair_scrub_go;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire  window_req = csr_tbl_req && (csr_tbl_sel == MDK_TBL_PAIR);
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
      end else if (pair_tbl_ack) begin
        window_open <= 1'b0;
      end
      if (since_reset < SWEEP_LIMIT + 1) since_reset <= since_reset + 1;
    end
  end

  // record input
  a_in_spacing :
  assert property (bcm_res_valid |=> !bcm_res_valid ##1 !bcm_res_valid ##1 !bcm_res_valid)
  else $error("%m: barcode results closer than 4 cycles");
  a_in_after_sweep :
  assert property (bcm_res_valid |-> pair_sweep_done)
  else $error("%m: record before the sweep finished");

  // one result per record at a fixed latency
  a_res_latency :
  assert property (bcm_res_valid |-> ##LATENCY pair_res_valid);
  a_res_has_record :
  assert property (pair_res_valid |-> $past(bcm_res_valid, LATENCY));
  a_res_passthrough :
  assert property (pair_res_valid |-> pair_res_seq == $past(
      bcm_res_seq, LATENCY
  ) && pair_res_key == $past(
      bcm_res_key, LATENCY
  ));
  a_res_known :
  assert property (pair_res_valid |-> !$isunknown(
      {pair_res_ctx, pair_res_profile, pair_res_route, pair_res_one_mm, pair_res_perr}
  ));

  // routing invariants
  a_perr_quarantine :
  assert property (pair_res_valid |-> pair_res_perr == (int'(pair_res_ctx) == MDK_CTX_QUAR));
  a_barcode_perr :
  assert property (pair_res_valid && $past(bcm_res_perr, LATENCY) |-> pair_res_perr);
  a_sample_route :
  assert property (pair_res_valid && !pair_res_perr |->
      (pair_res_route == MDK_ROUTE_SAMPLE) == (int'(pair_res_ctx) < MDK_SAMPLES));
  a_undet_ctx :
  assert property (pair_res_valid && !pair_res_perr && pair_res_route != MDK_ROUTE_SAMPLE |->
      int'(pair_res_ctx) == MDK_CTX_UNDET && pair_res_profile == csr_undet_profile);
  a_quar_profile :
  assert property (pair_res_valid && pair_res_perr |-> pair_res_profile == csr_undet_profile);
  a_sample_needs_matches :
  assert property (pair_res_valid && pair_res_route == MDK_ROUTE_SAMPLE |-> $past(
      bcm_res_match[0+:MDK_MATCH_W], LATENCY
  ) != MDK_MATCH_NONE && $past(
      bcm_res_match[0+:MDK_MATCH_W], LATENCY
  ) != MDK_MATCH_AMBIGUOUS && $past(
      bcm_res_match[MDK_MATCH_W+:MDK_MATCH_W], LATENCY
  ) != MDK_MATCH_NONE && $past(
      bcm_res_match[MDK_MATCH_W+:MDK_MATCH_W], LATENCY
  ) != MDK_MATCH_AMBIGUOUS);
  a_one_mm_route :
  assert property (pair_res_valid && pair_res_one_mm |->
      pair_res_route == MDK_ROUTE_SAMPLE && $past(
      |bcm_res_one_mm, LATENCY
  ));

  // error reports
  a_err_location :
  assert property (pair_err_valid |->
      pair_err_src == MDK_ERR_PAIR_TABLE && int'(pair_err_index) < MDK_PAIR_BUCKETS);
  a_err_known :
  assert property (pair_err_valid |-> !$isunknown({pair_err_index, pair_err_seq}));
  a_err_quarantines :
  assert property (pair_err_valid && pair_err_seq != '0 && pair_res_valid |->
      pair_res_perr && pair_res_seq == pair_err_seq);
  a_err_before_result :
  assert property (pair_err_valid && pair_err_seq != '0 && !pair_res_valid |=>
      pair_res_valid && pair_res_perr && pair_res_seq == $past(
      pair_err_seq
  ));

  // RAM frame: record reads own their cycles, spare slots take the rest
  a_frame_exclusive :
  assert property ((pair_valid_s3 || pair_valid_s4) |->
      !pair_window_go && !pair_sweep_go && !pair_scrub_go);
  a_window_before_sweep :
  assert property (!(pair_window_go && pair_sweep_go));
  a_scrub_last :
  assert property (pair_scrub_go |-> !pair_window_go && !pair_sweep_go && pair_sweep_done);
  a_scrub_after_sweep :
  assert property (csr_scrub_tick |-> pair_sweep_done);

  // sweep
  a_sweep_sticky :
  assert property (pair_sweep_done |=> pair_sweep_done);
  a_sweep_bounded :
  assert property (since_reset > SWEEP_LIMIT |-> pair_sweep_done);

  // table window
  a_window_single :
  assert property (window_req |-> !window_open && !pair_window_pending)
  else $error("%m: window request before the previous ack");
  a_window_write_idle :
  assert property (window_req && csr_tbl_we |-> pair_idle && pair_sweep_done);
  a_window_ack_bound :
  assert property (window_req |-> ##[2:4] pair_tbl_ack);
  a_window_inputs_held :
  assert property (window_open |-> $stable({csr_tbl_sel, csr_tbl_index, csr_tbl_we, csr_tbl_wdata}))
  else $error("%m: window request changed before its ack");
  a_window_ack_pulse :
  assert property (pair_tbl_ack |=> !pair_tbl_ack);
  a_window_ack_requested :
  assert property (pair_tbl_ack |-> window_open);
  a_window_rdata_known :
  assert property (pair_tbl_ack && window_read |-> !$isunknown({pair_tbl_rdata, pair_tbl_perr}));

  // idle
  a_busy_after_record :
  assert property (bcm_res_valid |=> !pair_idle);
  a_idle_quiet :
  assert property (pair_idle |-> !pair_res_valid && (!pair_err_valid || pair_err_seq == '0));

  c_back_to_back :
  cover property (bcm_res_valid ##4 bcm_res_valid);
  c_window_in_traffic :
  cover property (pair_window_pending && (pair_valid_s3 || pair_valid_s4));
  c_unknown_pair :
  cover property (pair_res_valid && pair_res_route == MDK_ROUTE_UNKNOWN_PAIR);
  c_table_error :
  cover property (pair_err_valid && pair_err_seq != '0);
  c_scrub_error :
  cover property (pair_err_valid && pair_err_seq == '0);
  c_two_reports :
  cover property (pair_err_valid && pair_err_seq != '0 ##1 pair_err_valid && pair_err_seq != '0);

endmodule

bind mdk_pair mdk_pair_sva u_sva (.*);
