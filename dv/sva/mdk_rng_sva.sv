module mdk_rng_sva (
    input wire         clk,
    input wire         rst_n,
    input wire [  3:0] csr_cpl_log2,
    input wire [ 15:0] csr_cpl_cons,
    input wire         csr_cpl_restart,
    input wire [  3:0] csr_evt_log2,
    input wire [ 15:0] csr_evt_cons,
    input wire         csr_evt_restart,
    input wire [  5:0] csr_irq_enable,
    input wire         axw_cpl_valid,
    input wire         rng_cpl_ready,
    input wire         cnt_evt_valid,
    input wire         rng_cnt_evt_ready,
    input wire         ctx_evt_valid,
    input wire         rng_ctx_evt_ready,
    input wire         axw_evt_valid,
    input wire         rng_axw_evt_ready,
    input wire         rng_wr_valid,
    input wire         wr_fetch,
    input wire         axw_rwr_ready,
    input wire         rng_wr_ring,
    input wire [ 47:0] rng_wr_addr,
    input wire [255:0] rng_wr_data,
    input wire [ 31:0] rng_wr_strb,
    input wire         axw_rwr_done,
    input wire         axw_rwr_done_ring,
    input wire         axw_rwr_done_err,
    input wire         axw_ring_busy,
    input wire [ 15:0] rng_cpl_prod,
    input wire [ 15:0] rng_evt_prod,
    input wire [  5:0] rng_irq_status,
    input wire         rng_idle,
    input wire         irq,
    input wire         pick_cpl,
    input wire         evt_tag_waiting,
    input wire         stage_full,
    input wire         evt_room,
    input wire         evt_push,
    input wire [  2:0] src_valid,
    input wire [  2:0] src_ready,
    input wire [ 15:0] axw_cpl_ctx,
    input wire [ 47:0] axw_cpl_addr,
    input wire [  7:0] axw_cpl_flags,
    input wire [127:0] evt_push_entry,
    input wire         store_wen,
    input wire [  4:0] store_waddr,
    input wire [125:0] store_wdata,
    input wire [125:0] store_rdata,
    input wire         check_valid,
    input wire [  4:0] check_row,
    input wire         row_perr,
    input wire         row_flag,
    input wire [103:0] row_data,
    input wire         rng_err_valid,
    input wire [  4:0] rng_err_row
);

  `include "mdk_build.vh"
  `include "mdk_ring.vh"

  localparam logic [31:0] STRB_LOW = 32'h0000_ffff;
  localparam logic [31:0] STRB_HIGH = 32'hffff_0000;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // quiet in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !rng_wr_valid && !rng_cpl_ready
      && !rng_cnt_evt_ready && !rng_ctx_evt_ready && !rng_axw_evt_ready && !irq);

  // ring writes
  a_write_stable :
  assert property (rng_wr_valid && !axw_rwr_ready |=> rng_wr_valid && $stable(
      {rng_wr_ring, rng_wr_addr, rng_wr_data, rng_wr_strb}
  ));
  a_write_shape :
  assert property (rng_wr_valid |-> rng_wr_addr[4:0] == 5'd0
      && (rng_wr_strb == '1 || rng_wr_strb == STRB_LOW || rng_wr_strb == STRB_HIGH));
  // the manager reads a granted beat from here until it reaches W
  a_beat_held :
  assert property (axw_ring_busy |-> !rng_wr_valid && $stable({rng_wr_data, rng_wr_strb}));
  a_single_in_both_halves :
  assert property (rng_wr_valid && rng_wr_strb != '1 |-> rng_wr_data[255:128] == rng_wr_data[127:0]);

  // every response belongs to a write of that ring
  a_done_expected :
  assert property (axw_rwr_done |-> (axw_rwr_done_ring ? !u_evt_queue.done_empty
      : !u_cpl_queue.done_empty));

  // event sources
  a_one_event_grant :
  assert property ($onehot0({rng_cnt_evt_ready, rng_ctx_evt_ready, rng_axw_evt_ready}));
  a_grant_has_room :
  assert property (|src_ready |-> !u_evt_queue.q_full && !stage_full);
  a_one_store_write :
  assert property (!(stage_full && evt_push));

  // a source valid since the last cycle is taken in any cycle with room
  a_no_dead_cycle :
  assert property (evt_room && |(src_valid & $past(src_valid)) |-> evt_push);

  // waiting source served within three cycles with room
  logic [2:0] src_wait[3];
  always_ff @(posedge clk or negedge rst_n) begin
    for (int source = 0; source < 3; source++) begin
      if (!rst_n || !src_valid[source] || src_ready[source]) src_wait[source] <= '0;
      else if (evt_room) src_wait[source] <= src_wait[source] + 1'b1;
    end
  end
  a_source_served :
  assert property (src_wait[0] <= 3'd2 && src_wait[1] <= 3'd2 && src_wait[2] <= 3'd2);

  // write-error events ahead of completions
  a_event_before_completion :
  assert property (!(pick_cpl && evt_tag_waiting));

  // producer indices move by at most a pair and never pass the host. in the
  // cycle of a ring set-up the size and the consumer index are already the new
  // ones, and the producer index in effect is 0, which it reads from the next
  // cycle on
  logic [15:0] cpl_prod_live;
  logic [15:0] evt_prod_live;

  assign cpl_prod_live = csr_cpl_restart ? 16'd0 : rng_cpl_prod;
  assign evt_prod_live = csr_evt_restart ? 16'd0 : rng_evt_prod;

  a_cpl_prod_step :
  assert property (16'(rng_cpl_prod - $past(cpl_prod_live)) <= 16'd2);
  a_evt_prod_step :
  assert property (16'(rng_evt_prod - $past(evt_prod_live)) <= 16'd2);
  a_cpl_ring_not_overfilled :
  assert property ($signed(
      17'($signed(16'(cpl_prod_live - csr_cpl_cons)))
  ) <= $signed(
      17'(1) << csr_cpl_log2
  ));
  a_evt_ring_not_overfilled :
  assert property ($signed(
      17'($signed(16'(evt_prod_live - csr_evt_cons)))
  ) <= $signed(
      17'(1) << csr_evt_log2
  ));

  // a set-up meets no entry of its ring that has been picked for a write, so
  // no response can move the cleared index. entries still waiting go to the
  // new ring from slot 0
  logic cpl_picked;
  logic evt_picked;

  always_comb begin
    cpl_picked = !u_cpl_queue.done_empty || ((rng_wr_valid || wr_fetch) && !rng_wr_ring);
    evt_picked = !u_evt_queue.done_empty || ((rng_wr_valid || wr_fetch) && rng_wr_ring);
    for (int entry = 0; entry < 16; entry++) begin
      if (u_cpl_queue.q_state[entry] > 2'd1) cpl_picked = 1'b1;
    end
    for (int entry = 0; entry < 4; entry++) begin
      if (u_evt_queue.q_state[entry] > 2'd1) evt_picked = 1'b1;
    end
  end

  a_cpl_restart_unpicked :
  assert property (csr_cpl_restart |-> !cpl_picked);
  a_evt_restart_unpicked :
  assert property (csr_evt_restart |-> !evt_picked);
  a_cpl_restart_clears :
  assert property (csr_cpl_restart |=> rng_cpl_prod == '0);
  a_evt_restart_clears :
  assert property (csr_evt_restart |=> rng_evt_prod == '0);

  // queues
  a_cpl_queue_bounded :
  assert property (int'(u_cpl_queue.q_count) <= 16);
  a_evt_queue_bounded :
  assert property (int'(u_evt_queue.q_count) <= 4);
  a_idle_empty :
  assert property (rng_idle |-> !rng_wr_valid && u_cpl_queue.done_empty && u_evt_queue.done_empty);

  // interrupt output is registered from status and enable
  a_irq_registered :
  assert property (irq == $past(|(rng_irq_status & csr_irq_enable)));

  // bits left out of the store are clear. a tracker entry that failed its
  // parity check may carry any bits there, and its completion is flagged
  a_cpl_unkept_clear :
  assert property (axw_cpl_valid && rng_cpl_ready && !axw_cpl_flags[MDK_CPLF_DATA_PARITY]
      |-> axw_cpl_ctx[15:MDK_CTX_W] == '0
      && axw_cpl_addr[11:0] == '0 && axw_cpl_flags[7:4] == '0);
  a_evt_unkept_clear :
  assert property (evt_push |-> evt_push_entry[31:24] == '0 && evt_push_entry[127:112] == '0);

  // row check against a written copy
  // a change that fails one byte group (data byte with its parity bit, or
  // check byte with its own) is restored, and two or more failed groups flag
  // the entry
  logic [125:0] row_written[32];
  logic [ 31:0] row_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_known <= '0;
    end else if (store_wen) begin
      row_written[store_waddr] <= store_wdata;
      row_known[store_waddr]   <= 1'b1;
    end
  end

  a_row_read_written :
  assert property (check_valid |-> row_known[check_row]);
  a_row_clean_passes :
  assert property (check_valid && store_rdata == row_written[check_row] |-> !row_perr);
  a_row_upset_fails :
  assert property (check_valid && $countones(
      store_rdata ^ row_written[check_row]
  ) == 1 |-> row_perr);

  function automatic int failed_groups(input logic [125:0] change);
    int failed;
    failed = int'(^change[125:117]);
    for (int group = 0; group < 13; group++) begin
      failed += int'(^{change[104+group], change[8*group+:8]});
    end
    return failed;
  endfunction

  function automatic int touched_groups(input logic [125:0] change);
    int touched;
    touched = int'(|change[125:117]);
    for (int group = 0; group < 13; group++) begin
      touched += int'(|{change[104+group], change[8*group+:8]});
    end
    return touched;
  endfunction

  a_row_one_failure_restored :
  assert property (check_valid && failed_groups(
      store_rdata ^ row_written[check_row]
  ) == 1 && touched_groups(
      store_rdata ^ row_written[check_row]
  ) == 1 |-> !row_flag && row_data == row_written[check_row][103:0]);
  a_row_flag_on_two_failures :
  assert property (check_valid |-> row_flag == (failed_groups(
      store_rdata ^ row_written[check_row]
  ) >= 2));

  // one report for every failed read, with its row
  a_report_failed_read :
  assert property (check_valid && row_perr |=> rng_err_valid && rng_err_row == $past(check_row));
  a_report_only_failed :
  assert property (rng_err_valid |-> $past(check_valid && row_perr));

  c_pair_write :
  cover property (rng_wr_valid && rng_wr_strb == '1);
  c_cpl_full :
  cover property (axw_cpl_valid && !rng_cpl_ready);
  c_rewrite :
  cover property (axw_rwr_done && axw_rwr_done_err);
  c_event_stream :
  cover property (evt_push && $past(evt_push) && $past(evt_push, 2));
  c_completion_beside_event :
  cover property (stage_full && $past(evt_push));
  c_row_failed :
  cover property (check_valid && row_perr);
  c_row_flagged :
  cover property (check_valid && row_flag);
  c_cpl_restart_in_use :
  cover property (csr_cpl_restart && rng_cpl_prod != '0);
  c_evt_restart_waiting :
  cover property (csr_evt_restart && !u_evt_queue.q_idle);

endmodule

bind mdk_rng mdk_rng_sva u_mdk_rng_sva (.*);
