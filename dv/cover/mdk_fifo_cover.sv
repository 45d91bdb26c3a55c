module mdk_fifo_cover #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4
) (
    clk,
    rst_n,
    fifo_full
);
  input wire clk;
  input wire rst_n;
  input wire fifo_full;

  c_fifo_full : cover property (@(posedge clk) disable iff (!rst_n) fifo_full);
endmodule
