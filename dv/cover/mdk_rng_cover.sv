module mdk_rng_cover (
    clk,
    rst_n,
    csr_cpl_log2,
    csr_cpl_cons,
    csr_evt_log2,
    csr_evt_cons,
    rng_cpl_prod,
    rng_evt_prod,
    axw_cpl_valid
);
  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_iface.vh"
  `include "mdk_ring.vh"
  `include "mdk_table.vh"

  input wire clk;
  input wire rst_n;
  input wire [MDK_RING_LOG2_W-1:0] csr_cpl_log2;
  input wire [MDK_RING_IDX_W-1:0] csr_cpl_cons;
  input wire [MDK_RING_LOG2_W-1:0] csr_evt_log2;
  input wire [MDK_RING_IDX_W-1:0] csr_evt_cons;
  input wire [MDK_RING_IDX_W-1:0] rng_cpl_prod;
  input wire [MDK_RING_IDX_W-1:0] rng_evt_prod;
  input wire axw_cpl_valid;

  wire [MDK_RING_IDX_W-1:0] cpl_used = rng_cpl_prod - csr_cpl_cons;
  wire [MDK_RING_IDX_W-1:0] evt_used = rng_evt_prod - csr_evt_cons;

  c_completion_ring_full : cover property (@(posedge clk) disable iff (!rst_n)
      cpl_used == MDK_RING_IDX_W'(1) << csr_cpl_log2 && axw_cpl_valid);
  c_event_ring_full : cover property (@(posedge clk) disable iff (!rst_n)
      evt_used == MDK_RING_IDX_W'(1) << csr_evt_log2);
endmodule
