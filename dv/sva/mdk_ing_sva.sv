module mdk_ing_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         s_axis_tvalid,
    input wire         s_axis_tready,
    input wire [255:0] s_axis_tdata,
    input wire [ 31:0] s_axis_tkeep,
    input wire         s_axis_tlast,
    input wire         csr_run,
    input wire         csr_sweeps_done,
    input wire         rbuf_in_ready,
    input wire         ing_beat_valid,
    input wire [287:0] ing_beat_data,
    input wire         ing_beat_sop,
    input wire         ing_beat_eop,
    input wire [  4:0] ing_beat_num,
    input wire         ing_rec_abort,
    input wire [ 15:0] ing_rec_seq,
    input wire         ing_rec_in,
    input wire         ing_rec_malformed,
    input wire         ing_idle,
    input wire         ing_open,
    input wire         ing_discard
);

  localparam int LANES = 32;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic bit lanes_odd(input logic [287:0] beat);
    for (int lane = 0; lane < LANES; lane++) begin
      if (^beat[9*lane+:9] !== 1'b1) return 1'b0;
    end
    return 1'b1;
  endfunction

  // record framing seen at the beat port
  logic       rec_live;
  logic [4:0] rec_last_num;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_live     <= 1'b0;
      rec_last_num <= '0;
    end else if (ing_rec_abort) begin
      rec_live <= 1'b0;
    end else if (ing_beat_valid) begin
      rec_live     <= !ing_beat_eop;
      rec_last_num <= ing_beat_num;
    end
  end

  // stream port
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  a_ready_after_sweeps :
  assert property (s_axis_tready |-> $past(csr_sweeps_done));

  a_ready_needs_store :
  assert property (s_axis_tready |-> $past(rbuf_in_ready));

  a_ready_run_or_record :
  assert property (s_axis_tready && !$past(csr_run) |-> ing_open || ing_discard);

  a_source_holds :
  assert property (s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tkeep
  ) && $stable(
      s_axis_tlast
  ));

  // beat port
  a_beat_needs_ready :
  assert property (ing_beat_valid |-> $past(rbuf_in_ready, 2));

  // the top-level bench inverts one bit of a beat here to reach the parity
  // checks of the parser and the adapter finder, and sets this flag for that
  // beat alone, because $assertoff does not reach a bound checker in Verilator
  bit beat_upset = 1'b0;

  a_beat_parity :
  assert property (ing_beat_valid && !beat_upset |-> lanes_odd(ing_beat_data));

  a_sop_first :
  assert property (ing_beat_valid && ing_beat_sop |-> ing_beat_num == 5'd0 && !rec_live);

  a_beat_in_record :
  assert property (ing_beat_valid && !ing_beat_sop |-> rec_live &&
                   ing_beat_num == rec_last_num + 5'd1);

  a_abort_alone :
  assert property (ing_rec_abort |-> !ing_beat_valid && rec_live);

  a_eop_counts :
  assert property (ing_beat_valid && ing_beat_eop |-> ing_rec_in && !ing_rec_malformed);

  a_malformed_counts :
  assert property (ing_rec_malformed |-> ing_rec_in && !ing_beat_valid);

  a_record_per_last :
  assert property (ing_rec_in == $past(s_axis_tvalid && s_axis_tready && s_axis_tlast));

  a_seq_step :
  assert property (ing_beat_valid && ing_beat_eop |=> ing_rec_seq == $past(ing_rec_seq) + 16'd1);

  a_seq_hold :
  assert property (!(ing_beat_valid && ing_beat_eop) |=> $stable(ing_rec_seq));

  a_idle_quiet :
  assert property (ing_idle |-> !ing_beat_valid && !ing_rec_abort && !rec_live && !s_axis_tready);

  c_abort_and_end :
  cover property (ing_rec_abort && ing_rec_malformed);
  c_stall_in_record :
  cover property (ing_open && !s_axis_tready);

endmodule

bind mdk_ing mdk_ing_sva u_sva (.*);
