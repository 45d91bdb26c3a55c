module mdk_ctx_pf_marks_sva (
    clk,
    rst_n,
    pf_mark_wen,
    pf_mark_waddr,
    pf_mark_ren,
    pf_mark_raddr
);

  `include "mdk_build.vh"

  localparam integer MARK_ADDR_W = (MDK_PF_W > 4) ? MDK_PF_W - 3 : 1;

  input wire clk;
  input wire rst_n;
  input wire pf_mark_wen;
  input wire [MARK_ADDR_W-1:0] pf_mark_waddr;
  input wire pf_mark_ren;
  input wire [MARK_ADDR_W-1:0] pf_mark_raddr;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the mark RAM never reads the row written in the same cycle
  a_no_same_row :
  assert property (!(pf_mark_wen && pf_mark_ren && pf_mark_waddr == pf_mark_raddr));

endmodule

bind mdk_ctx_pf_marks mdk_ctx_pf_marks_sva u_mdk_ctx_pf_marks_sva (.*);
