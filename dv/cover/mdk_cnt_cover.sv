module mdk_cnt_cover (
    clk,
    rst_n,
    cnt_evt_valid,
    rng_cnt_evt_ready,
    cnt_drain_busy
);
  input wire clk;
  input wire rst_n;
  input wire cnt_evt_valid;
  input wire rng_cnt_evt_ready;
  input wire cnt_drain_busy;

  c_event_ring_full_at_drain : cover property (@(posedge clk) disable iff (!rst_n)
      cnt_drain_busy && cnt_evt_valid && !rng_cnt_evt_ready);
endmodule
