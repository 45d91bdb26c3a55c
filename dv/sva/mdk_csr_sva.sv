module mdk_csr_sva (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    csr_run,
    csr_idle,
    csr_quiet,
    csr_rs_count,
    csr_rs_type,
    csr_rs_len,
    csr_adp_bases,
    csr_adp_len,
    csr_adp_sel,
    csr_prof_k,
    csr_chunk_size,
    csr_cpl_base,
    csr_cpl_log2,
    csr_cpl_cons,
    csr_cpl_restart,
    csr_evt_base,
    csr_evt_log2,
    csr_evt_cons,
    csr_evt_restart,
    csr_cmd_flush,
    csr_log_count,
    csr_log_pop
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"

  localparam integer RS_TYPE_W = MDK_SEGS * MDK_SEG_TYPE_W;
  localparam integer RS_LEN_W = MDK_SEGS * MDK_SEG_LEN_W;
  localparam integer ADP_BASES_W = MDK_ADP_MAX * MDK_BASE_W;
  localparam integer LOG_CNT_W = $clog2(MDK_ERRLOG_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire s_axil_awvalid;
  input wire s_axil_awready;
  input wire s_axil_wvalid;
  input wire s_axil_wready;
  input wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  input wire s_axil_arready;
  input wire s_axil_rvalid;
  input wire s_axil_rready;
  input wire [MDK_CSR_DATA_W-1:0] s_axil_rdata;
  input wire [1:0] s_axil_rresp;
  input wire csr_run;
  input wire csr_idle;
  input wire csr_quiet;
  input wire [3:0] csr_rs_count;
  input wire [RS_TYPE_W-1:0] csr_rs_type;
  input wire [RS_LEN_W-1:0] csr_rs_len;
  input wire [MDK_ADAPTERS*ADP_BASES_W-1:0] csr_adp_bases;
  input wire [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_len;
  input wire [MDK_ADAPTERS-1:0] csr_adp_sel;
  input wire [MDK_PROFILES*MDK_K_W-1:0] csr_prof_k;
  input wire [MDK_CHUNK_SIZE_W-1:0] csr_chunk_size;
  input wire [MDK_ADDR_W-1:0] csr_cpl_base;
  input wire [MDK_RING_LOG2_W-1:0] csr_cpl_log2;
  input wire [MDK_RING_IDX_W-1:0] csr_cpl_cons;
  input wire csr_cpl_restart;
  input wire [MDK_ADDR_W-1:0] csr_evt_base;
  input wire [MDK_RING_LOG2_W-1:0] csr_evt_log2;
  input wire [MDK_RING_IDX_W-1:0] csr_evt_cons;
  input wire csr_evt_restart;
  input wire csr_cmd_flush;
  input wire [LOG_CNT_W-1:0] csr_log_count;
  input wire csr_log_pop;

  // no ready while in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  // responses hold until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10);

  // record-path configuration changes only while idle
  a_rs_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {csr_rs_count, csr_rs_type, csr_rs_len}
  ) |-> $past(
      csr_idle
  ));
  a_adp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {csr_adp_bases, csr_adp_len, csr_adp_sel, csr_prof_k}
  ) |-> $past(
      csr_idle
  ));
  a_geometry_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {csr_chunk_size, csr_cpl_base}
  ) |-> $past(
      csr_quiet
  ));
  // a completion or event ring set-up comes with a restart of its indices,
  // taken only while quiescent, and the consumer index is 0 in that cycle
  a_cpl_setup_restart :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {csr_cpl_base, csr_cpl_log2}
  ) |-> csr_cpl_restart);
  a_evt_setup_restart :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {csr_evt_base, csr_evt_log2}
  ) |-> csr_evt_restart);
  a_restart_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cpl_restart || csr_evt_restart |-> $past(
      csr_quiet
  ));
  a_cpl_restart_cons :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cpl_restart |-> csr_cpl_cons == '0);
  a_evt_restart_cons :
  assert property (@(posedge clk) disable iff (!rst_n) csr_evt_restart |-> csr_evt_cons == '0);
  a_flush_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cmd_flush |-> !csr_run);

  // error log
  a_log_bound :
  assert property (@(posedge clk) disable iff (!rst_n) csr_log_count <= MDK_ERRLOG_DEPTH);
  a_log_pop :
  assert property (@(posedge clk) disable iff (!rst_n) csr_log_pop |-> csr_log_count != 0);

endmodule

bind mdk_csr mdk_csr_sva u_sva (.*);

module mdk_csr_window_sva (
    clk,
    rst_n,
    csr_tbl_req,
    csr_tbl_we,
    csr_tbl_sel_q,
    csr_tbl_index_q,
    csr_tbl_data,
    csr_tbl_busy,
    window_ack_sel
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_regs.vh"

  localparam integer TBL_DATA_W = MDK_TBL_WORDS * MDK_CSR_DATA_W;
  localparam integer TBL_INDEX_W = 10;

  input wire clk;
  input wire rst_n;
  input wire csr_tbl_req;
  input wire csr_tbl_we;
  input wire [MDK_TBL_SEL_W-1:0] csr_tbl_sel_q;
  input wire [TBL_INDEX_W-1:0] csr_tbl_index_q;
  input wire [TBL_DATA_W-1:0] csr_tbl_data;
  input wire csr_tbl_busy;
  input wire window_ack_sel;

  // one-cycle request, held until the acknowledge
  a_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_tbl_req |=> !csr_tbl_req);
  a_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n) csr_tbl_req |-> csr_tbl_busy);
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) csr_tbl_busy && !window_ack_sel |=> $stable(
      {csr_tbl_we, csr_tbl_sel_q, csr_tbl_index_q, csr_tbl_data}
  ));

endmodule

bind mdk_csr_window mdk_csr_window_sva u_sva (.*);

module mdk_csr_errlog_sva #(
    parameter integer SOURCES = 10
) (
    clk,
    rst_n,
    log_count,
    log_staged,
    log_push,
    log_full,
    log_drain,
    log_accept,
    log_slot_valid,
    log_rep_valid,
    log_used
);

  `include "mdk_build.vh"
  `include "mdk_ring.vh"

  localparam integer LOG_CNT_W = $clog2(MDK_ERRLOG_DEPTH + 1);
  localparam integer SLOT_CNT_W = $clog2(SOURCES + 1);

  input wire clk;
  input wire rst_n;
  input wire [LOG_CNT_W-1:0] log_count;
  input wire [SLOT_CNT_W-1:0] log_staged;
  input wire log_push;
  input wire log_full;
  input wire [SOURCES-1:0] log_drain;
  input wire [SOURCES-1:0] log_accept;
  input wire [SOURCES-1:0] log_slot_valid;
  input wire [SOURCES-1:0] log_rep_valid;
  input wire [LOG_CNT_W-1:0] log_used;

  // staged and logged entries never pass the depth
  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, log_count} + {{LOG_CNT_W + 1 - SLOT_CNT_W{1'b0}}, log_staged} <= MDK_ERRLOG_DEPTH);
  a_staged :
  assert property (@(posedge clk) disable iff (!rst_n) log_staged == SLOT_CNT_W'($countones(
      log_slot_valid
  )));
  a_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, log_used} == {1'b0, log_count} + {{LOG_CNT_W + 1 - SLOT_CNT_W{1'b0}}, log_staged});
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) log_push |-> !log_full);
  a_one_drain :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(log_drain));
  a_staged_drain :
  assert property (@(posedge clk) disable iff (!rst_n) log_slot_valid != 0 |-> log_push);
  a_drain_staged :
  assert property (@(posedge clk) disable iff (!rst_n) (log_drain & ~log_slot_valid) == 0);
  a_accept_reported :
  assert property (@(posedge clk) disable iff (!rst_n) (log_accept & ~log_rep_valid) == 0);

endmodule

bind mdk_csr_errlog mdk_csr_errlog_sva #(.SOURCES(SOURCES)) u_sva (.*);
