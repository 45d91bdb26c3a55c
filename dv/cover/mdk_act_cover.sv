module mdk_act_cover (
    clk,
    rst_n,
    csr_prof_mask,
    pair_res_valid,
    pair_res_profile,
    pair_res_route,
    pair_res_one_mm,
    pair_res_seq,
    act_cmt_valid,
    ctx_cmt_ready,
    act_cmt_ctx,
    act_cmt_outcome,
    act_cmt_inc_trim,
    act_cmt_seq,
    decision_queue_full,
    adapter_queue_full
);
  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_iface.vh"
  `include "mdk_ring.vh"
  `include "mdk_table.vh"

  localparam integer SLOTS_W = 6;
  localparam integer OUTCOME_BYTE_W = 8;

  input wire clk;
  input wire rst_n;
  input wire [MDK_PROFILES-1:0] csr_prof_mask;
  input wire pair_res_valid;
  input wire [MDK_PROFILE_W-1:0] pair_res_profile;
  input wire [MDK_ROUTE_W-1:0] pair_res_route;
  input wire pair_res_one_mm;
  input wire [MDK_SEQ_W-1:0] pair_res_seq;
  input wire act_cmt_valid;
  input wire ctx_cmt_ready;
  input wire [MDK_CTX_W-1:0] act_cmt_ctx;
  input wire [OUTCOME_BYTE_W-1:0] act_cmt_outcome;
  input wire act_cmt_inc_trim;
  input wire [MDK_SEQ_W-1:0] act_cmt_seq;
  input wire decision_queue_full;
  input wire adapter_queue_full;

  // records in flight stay far below 64, so the low sequence bits name a record
  reg [MDK_PROFILE_W-1:0] profile_of[2**SLOTS_W];

  always @(posedge clk) begin
    if (pair_res_valid) profile_of[pair_res_seq[SLOTS_W-1:0]] <= pair_res_profile;
  end

  wire commit = act_cmt_valid && ctx_cmt_ready;
  wire commit_masks = csr_prof_mask[profile_of[act_cmt_seq[SLOTS_W-1:0]]];
  wire [MDK_OUTCOME_W-1:0] outcome = act_cmt_outcome[MDK_OUTCOME_W-1:0];
  wire [MDK_ROUTE_W-1:0] route = act_cmt_outcome[MDK_OUTB_ROUTE+:MDK_ROUTE_W];

  // routes
  c_route_sample_one_mismatch : cover property (@(posedge clk) disable iff (!rst_n)
      pair_res_valid && pair_res_route == MDK_ROUTE_SAMPLE && pair_res_one_mm);
  c_route_no_match : cover property (@(posedge clk) disable iff (!rst_n)
      pair_res_valid && pair_res_route == MDK_ROUTE_NO_MATCH);
  c_route_ambiguous : cover property (@(posedge clk) disable iff (!rst_n)
      pair_res_valid && pair_res_route == MDK_ROUTE_AMBIGUOUS);
  c_route_unknown_pair : cover property (@(posedge clk) disable iff (!rst_n)
      pair_res_valid && pair_res_route == MDK_ROUTE_UNKNOWN_PAIR);

  // outcomes and fail actions
  c_delivered : cover property (@(posedge clk) disable iff (!rst_n)
      commit && outcome == MDK_OUT_DELIVERED);
  c_flagged : cover property (@(posedge clk) disable iff (!rst_n)
      commit && outcome == MDK_OUT_FLAGGED);
  c_dropped : cover property (@(posedge clk) disable iff (!rst_n)
      commit && outcome == MDK_OUT_DROPPED);
  c_failed_to_undetermined : cover property (@(posedge clk) disable iff (!rst_n)
      commit && route == MDK_ROUTE_FAILED && act_cmt_ctx == MDK_CTX_W'(MDK_CTX_UNDET));
  c_quarantined : cover property (@(posedge clk) disable iff (!rst_n)
      commit && outcome == MDK_OUT_QUARANTINED);

  // trim modes
  c_trim_cut : cover property (@(posedge clk) disable iff (!rst_n)
      commit && act_cmt_inc_trim && outcome != MDK_OUT_DROPPED && !commit_masks);
  c_trim_mask : cover property (@(posedge clk) disable iff (!rst_n)
      commit && act_cmt_inc_trim && outcome != MDK_OUT_DROPPED && commit_masks);

  // result queues
  c_decision_queue_full : cover property (@(posedge clk) disable iff (!rst_n) decision_queue_full);
  c_adapter_queue_full : cover property (@(posedge clk) disable iff (!rst_n) adapter_queue_full);
endmodule
