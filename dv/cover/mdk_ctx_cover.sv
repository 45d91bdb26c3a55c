module mdk_ctx_cover (
    clk,
    rst_n,
    csr_free_prod,
    ctx_free_cons,
    act_cmt_valid,
    ctx_cmt_ready,
    act_cmt_ctx,
    act_cmt_outcome,
    prefetch_ram_count
);
  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_iface.vh"
  `include "mdk_ring.vh"
  `include "mdk_table.vh"

  input wire clk;
  input wire rst_n;
  input wire [MDK_RING_IDX_W-1:0] csr_free_prod;
  input wire [MDK_RING_IDX_W-1:0] ctx_free_cons;
  input wire act_cmt_valid;
  input wire ctx_cmt_ready;
  input wire [MDK_CTX_W-1:0] act_cmt_ctx;
  input wire [7:0] act_cmt_outcome;
  input wire [MDK_PF_W:0] prefetch_ram_count;

  reg [MDK_CTX_W-1:0] last_ctx;
  reg last_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ctx <= '0;
      last_valid <= 1'b0;
    end else if (act_cmt_valid && ctx_cmt_ready && act_cmt_outcome[MDK_OUTCOME_W-1:0] != MDK_OUT_DROPPED) begin
      last_ctx <= act_cmt_ctx;
      last_valid <= 1'b1;
    end
  end

  c_free_ring_empty_burst : cover property (@(posedge clk) disable iff (!rst_n)
      act_cmt_valid && !ctx_cmt_ready && csr_free_prod == ctx_free_cons &&
      last_valid && act_cmt_ctx == last_ctx);

  c_prefetch_full : cover property (@(posedge clk) disable iff (!rst_n)
      prefetch_ram_count == (MDK_PF_W + 1)'(MDK_PF_ENTRIES));
endmodule
