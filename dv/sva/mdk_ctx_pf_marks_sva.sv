module mdk_ctx_pf_marks_sva (
    clk,
    rst_n,
    prefetch_mark_write_enable,
    prefetch_mark_write_addr,
    prefetch_mark_read_enable,
    prefetch_mark_read_addr
);

  `include "mdk_build.vh"

  localparam integer MARK_ADDR_W = (MDK_PF_W > 4) ? MDK_PF_W - 3 : 1;

  input wire clk;
  input wire rst_n;
  input wire prefetch_mark_write_enable;
  input wire [MARK_ADDR_W-1:0] prefetch_mark_write_addr;
  input wire prefetch_mark_read_enable;
  input wire [MARK_ADDR_W-1:0] prefetch_mark_read_addr;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the mark RAM never reads the row written in the same cycle
  a_no_same_row :
  assert property (!(prefetch_mark_write_enable && prefetch_mark_read_enable &&
      prefetch_mark_write_addr == prefetch_mark_read_addr));

endmodule

bind mdk_ctx_pf_marks mdk_ctx_pf_marks_sva u_mdk_ctx_pf_marks_sva (.*);
