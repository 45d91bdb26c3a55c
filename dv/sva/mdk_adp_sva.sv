module mdk_adp_sva (
    clk,
    rst_n,
    prs_adp_valid,
    prs_adp_sop,
    prs_adp_eop,
    prs_adp_abort,
    adp_res_valid,
    adp_res_len,
    adp_res_trimmed,
    adp_cfg_len,
    adp_err_valid,
    adp_err_src,
    adp_idle,
    adp_open,
    adp_evaluate_carry_s0,
    adp_evaluate_last_s0,
    adp_evaluate_s0,
    adp_slot1,
    adp_start_s0,
    adp_read0_s0
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_ring.vh"

  localparam integer READS = 2;

  input wire clk;
  input wire rst_n;
  input wire prs_adp_valid;
  input wire prs_adp_sop;
  input wire prs_adp_eop;
  input wire prs_adp_abort;
  input wire adp_res_valid;
  input wire [READS*MDK_POS_W-1:0] adp_res_len;
  input wire [READS-1:0] adp_res_trimmed;
  input wire [READS*MDK_POS_W-1:0] adp_cfg_len;
  input wire adp_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] adp_err_src;
  input wire adp_idle;
  input wire adp_open;
  input wire adp_evaluate_carry_s0;
  input wire adp_evaluate_last_s0;
  input wire adp_evaluate_s0;
  input wire adp_slot1;
  input wire [MDK_LANES-1:0] adp_start_s0;
  input wire [MDK_LANES-1:0] adp_read0_s0;

  localparam integer LATENCY = 5;
  localparam integer COUNT_W = 4;

  // records between their last beat and their result
  reg [COUNT_W-1:0] sva_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_pending <= {COUNT_W{1'b0}};
    else
      sva_pending <= sva_pending + {{COUNT_W - 1{1'b0}}, prs_adp_valid && prs_adp_eop} -
          {{COUNT_W - 1{1'b0}}, adp_res_valid};
  end

  // input protocol
  a_sop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) prs_adp_sop |-> prs_adp_valid);
  a_eop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) prs_adp_eop |-> prs_adp_valid);
  a_abort_alone :
  assert property (@(posedge clk) disable iff (!rst_n) prs_adp_abort |-> !prs_adp_valid);
  a_beat_in_record :
  assert property (@(posedge clk) disable iff (!rst_n) prs_adp_valid && !prs_adp_sop |-> adp_open);
  a_sop_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) prs_adp_valid && prs_adp_sop |-> !adp_open);

  // one beat scored per cycle
  a_one_eval :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(adp_evaluate_carry_s0 && adp_evaluate_last_s0));

  // read 1 takes the scoring slot only when the held beat has no read 0 start
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      adp_slot1 && adp_evaluate_s0 |-> (adp_start_s0 & adp_read0_s0) == {MDK_LANES{1'b0}});

  // one result per good record, at a fixed latency
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_adp_valid && prs_adp_eop |-> ##LATENCY adp_res_valid);
  a_result_cause :
  assert property (@(posedge clk) disable iff (!rst_n) adp_res_valid |-> $past(
      prs_adp_valid && prs_adp_eop, LATENCY
  ));
  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sva_pending <= LATENCY);

  // result fields
  genvar read;
  generate
    for (read = 0; read < READS; read = read + 1) begin : g_read
      a_len_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          adp_res_valid |-> adp_res_len[MDK_POS_W*read+:MDK_POS_W] <=
          adp_cfg_len[MDK_POS_W*read+:MDK_POS_W] && adp_res_trimmed[read] ==
          (adp_res_len[MDK_POS_W*read+:MDK_POS_W] < adp_cfg_len[MDK_POS_W*read+:MDK_POS_W]));
    end
  endgenerate

  // errors and status
  a_err_src :
  assert property (@(posedge clk) disable iff (!rst_n) adp_err_valid |-> adp_err_src == MDK_ERR_ADP);
  a_err_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) adp_err_valid |-> $past(prs_adp_valid));
  a_busy_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) prs_adp_valid |=> !adp_idle);
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) adp_idle |-> sva_pending == 0);

endmodule

bind mdk_adp mdk_adp_sva u_sva (.*);
