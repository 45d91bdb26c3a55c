module mdk_axw_trk_cover (
    clk,
    rst_n,
    ring_q_full
);
  input wire clk;
  input wire rst_n;
  input wire ring_q_full;

  c_ring_queue_full : cover property (@(posedge clk) disable iff (!rst_n) ring_q_full);
endmodule
