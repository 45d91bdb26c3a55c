module mdk_greg_sva #(
    parameter integer WIDTH = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire             reg_en,
    input wire [WIDTH-1:0] reg_d,
    input wire [WIDTH-1:0] reg_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_hold :
  assert property (!reg_en |=> $stable(reg_q))
  else $error("%m: gated register changed after a cycle with its enable low");

  a_load :
  assert property (reg_en |=> reg_q == $past(reg_d))
  else $error("%m: gated register missed a load");

endmodule

bind mdk_greg mdk_greg_sva #(
    .WIDTH(WIDTH)
) u_mdk_greg_sva (
    .clk   (clk),
    .rst_n (rst_n),
    .reg_en(reg_en),
    .reg_d (reg_d),
    .reg_q (reg_q)
);
