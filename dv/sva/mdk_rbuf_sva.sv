module mdk_rbuf_sva #(
    parameter int ROWS = 256,
    parameter int PTR_W = 9,
    parameter int INFLIGHT = 16,
    parameter int QUEUE_COUNT_W = 5
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     ing_beat_valid,
    input wire                     ing_beat_sop,
    input wire                     ing_rec_abort,
    input wire                     rbuf_in_ready,
    input wire                     act_rd_start,
    input wire                     rbuf_hd_valid,
    input wire [              5:0] rbuf_hd_beats,
    input wire                     rbuf_rd_valid,
    input wire                     rbuf_rd_sop,
    input wire                     rbuf_rd_eop,
    input wire [              4:0] rbuf_rd_num,
    input wire                     rbuf_err_valid,
    input wire                     rbuf_idle,
    input wire [        PTR_W-1:0] rbuf_wr_tentative,
    input wire [        PTR_W-1:0] rbuf_wr_commit,
    input wire [        PTR_W-1:0] rbuf_rd_ptr,
    input wire                     rbuf_rd_active,
    input wire                     rbuf_rd_last,
    input wire                     rbuf_queue_push,
    input wire                     rbuf_queue_full,
    input wire [QUEUE_COUNT_W-1:0] rbuf_queue_count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [PTR_W-1:0] used;
  logic [PTR_W-1:0] held;
  logic             rec_reading;

  assign used = rbuf_wr_tentative - rbuf_rd_ptr;
  assign held = PTR_W'(rbuf_queue_count) + PTR_W'(rbuf_wr_tentative != rbuf_wr_commit);

  // read pass framing at the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_reading <= 1'b0;
    else if (rbuf_rd_valid) rec_reading <= !rbuf_rd_eop;
  end

  // ingress
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rbuf_in_ready);

  a_ring_bound :
  assert property (int'(used) <= ROWS);

  a_write_has_room :
  assert property (ing_beat_valid |-> int'(used) < ROWS);

  a_commit_behind_tentative :
  assert property (PTR_W'(rbuf_wr_commit - rbuf_rd_ptr) <= used);

  a_sop_at_commit :
  assert property (ing_beat_valid && ing_beat_sop |-> rbuf_wr_tentative == rbuf_wr_commit);

  a_no_beat_with_abort :
  assert property (ing_rec_abort |-> !ing_beat_valid);

  // record queue
  a_queue_no_overflow :
  assert property (rbuf_queue_push |-> !rbuf_queue_full || act_rd_start);

  a_inflight_limit :
  assert property (int'(held) <= INFLIGHT);

  a_head_stable :
  assert property (rbuf_hd_valid && !act_rd_start |=> rbuf_hd_valid && $stable(rbuf_hd_beats));

  a_head_length :
  assert property (rbuf_hd_valid |-> rbuf_hd_beats >= 6'd4 && rbuf_hd_beats <= 6'd32);

  // read pass
  a_start_has_head :
  assert property (act_rd_start |-> rbuf_hd_valid);

  a_start_between_records :
  assert property (act_rd_start |-> !rbuf_rd_active || rbuf_rd_last);

  a_start_latency :
  assert property (act_rd_start |-> ##2 rbuf_rd_valid && rbuf_rd_sop);

  a_read_gapless :
  assert property (rbuf_rd_valid && !rbuf_rd_eop |=> rbuf_rd_valid && !rbuf_rd_sop &&
                   rbuf_rd_num == $past(
      rbuf_rd_num
  ) + 5'd1);

  a_read_sop_first :
  assert property (rbuf_rd_valid && rbuf_rd_sop |-> rbuf_rd_num == 5'd0 && !rec_reading);

  a_read_rows_committed :
  assert property (rbuf_rd_active |-> rbuf_rd_ptr != rbuf_wr_commit);

  a_error_after_read :
  assert property (rbuf_err_valid |-> $past(rbuf_rd_valid));

  a_idle_quiet :
  assert property (rbuf_idle |-> !rbuf_hd_valid && !rbuf_rd_valid && used == '0);

  c_queue_full :
  cover property (rbuf_queue_full);
  c_seamless :
  cover property (rbuf_rd_valid && rbuf_rd_eop ##1 rbuf_rd_valid && rbuf_rd_sop);
  c_ring_nearly_full :
  cover property (int'(used) >= ROWS - 4);

endmodule

bind mdk_rbuf mdk_rbuf_sva #(
    .ROWS         (MDK_RBUF_ROWS),
    .PTR_W        (PTR_W),
    .INFLIGHT     (MDK_INFLIGHT),
    .QUEUE_COUNT_W(QUEUE_COUNT_W)
) u_sva (.*);
