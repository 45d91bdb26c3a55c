module mdk_csr_ring (
    clk,
    rst_n,
    csr_wr_strobe,
    csr_wr_offset,
    csr_w_data,
    csr_cpl_base,
    csr_cpl_log2,
    csr_cpl_cons,
    csr_cpl_restart,
    csr_evt_base,
    csr_evt_log2,
    csr_evt_cons,
    csr_evt_restart,
    csr_free_base,
    csr_free_log2,
    csr_free_prod
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"

  `include "mdk_csr_map.vh"

  input wire clk;
  input wire rst_n;

  // accepted writes
  input wire [WR_W-1:0] csr_wr_strobe;
  input wire [WORD_OFF_W-1:0] csr_wr_offset;
  input wire [DATA_W-1:0] csr_w_data;

  // ring geometry and host pointers
  output wire [MDK_ADDR_W-1:0] csr_cpl_base;
  output wire [MDK_RING_LOG2_W-1:0] csr_cpl_log2;
  output wire [MDK_RING_IDX_W-1:0] csr_cpl_cons;
  output wire csr_cpl_restart;
  output wire [MDK_ADDR_W-1:0] csr_evt_base;
  output wire [MDK_RING_LOG2_W-1:0] csr_evt_log2;
  output wire [MDK_RING_IDX_W-1:0] csr_evt_cons;
  output wire csr_evt_restart;
  output wire [MDK_ADDR_W-1:0] csr_free_base;
  output wire [MDK_RING_LOG2_W-1:0] csr_free_log2;
  output wire [MDK_RING_IDX_W-1:0] csr_free_prod;

  wire [1:0] ring_sel;
  wire [RING_REG_W-1:0] ring_reg;
  wire [RINGS*MDK_ADDR_W-1:0] ring_base;
  wire [RINGS*MDK_RING_LOG2_W-1:0] ring_log2;
  wire [RINGS*MDK_RING_IDX_W-1:0] ring_host_ptr;
  reg [MDK_RING_EVT:0] ring_restart;

  assign ring_sel = csr_wr_offset[3+:2];
  assign ring_reg = csr_wr_offset[0+:RING_REG_W];

  genvar ring;
  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_ring
      // the host writes the free ring's producer index and the consumer
      // index of the other two
      localparam integer ALIGN_W = (ring == MDK_RING_FREE) ? FREE_ALIGN_W : CPL_ALIGN_W;
      localparam [RING_REG_W-1:0] HOST_PTR = (ring == MDK_RING_FREE) ? RING_PROD : RING_CONS;

      wire ring_hit = csr_wr_strobe[WR_RING] && ring_sel == ring[1:0];
      wire ring_setup = ring_hit && ring != MDK_RING_FREE &&
          (ring_reg == RING_BASE_LO || ring_reg == RING_BASE_HI || ring_reg == RING_SIZE);
      wire [LO_W-ALIGN_W-1:0] base_lo_q;
      wire [HI_W-1:0] base_hi_q;

      mdk_greg #(
          .WIDTH(LO_W - ALIGN_W)
      ) u_base_lo (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(ring_hit && ring_reg == RING_BASE_LO),
          .reg_d (csr_w_data[LO_W-1:ALIGN_W]),
          .reg_q (base_lo_q)
      );

      mdk_greg #(
          .WIDTH(HI_W)
      ) u_base_hi (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(ring_hit && ring_reg == RING_BASE_HI),
          .reg_d (csr_w_data[HI_W-1:0]),
          .reg_q (base_hi_q)
      );

      mdk_greg #(
          .WIDTH(MDK_RING_LOG2_W)
      ) u_size (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(ring_hit && ring_reg == RING_SIZE),
          .reg_d (csr_w_data[MDK_RING_LOG2_W-1:0]),
          .reg_q (ring_log2[MDK_RING_LOG2_W*ring+:MDK_RING_LOG2_W])
      );

      // a set-up of the completion or event ring starts both of its indices
      // at 0. the restart pulse reaches the ring unit in the cycle in which
      // the new geometry and the cleared consumer index appear
      mdk_greg #(
          .WIDTH(MDK_RING_IDX_W)
      ) u_host_ptr (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(ring_setup || (ring_hit && ring_reg == HOST_PTR)),
          .reg_d (ring_setup ? {MDK_RING_IDX_W{1'b0}} : csr_w_data[MDK_RING_IDX_W-1:0]),
          .reg_q (ring_host_ptr[MDK_RING_IDX_W*ring+:MDK_RING_IDX_W])
      );

      if (ring != MDK_RING_FREE) begin : g_restart
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) ring_restart[ring] <= 1'b0;
          else ring_restart[ring] <= ring_setup;
        end
      end

      assign ring_base[MDK_ADDR_W*ring+:MDK_ADDR_W] = {base_hi_q, base_lo_q, {ALIGN_W{1'b0}}};
    end
  endgenerate

  assign csr_cpl_base = ring_base[MDK_ADDR_W*MDK_RING_CPL+:MDK_ADDR_W];
  assign csr_cpl_log2 = ring_log2[MDK_RING_LOG2_W*MDK_RING_CPL+:MDK_RING_LOG2_W];
  assign csr_cpl_cons = ring_host_ptr[MDK_RING_IDX_W*MDK_RING_CPL+:MDK_RING_IDX_W];
  assign csr_evt_base = ring_base[MDK_ADDR_W*MDK_RING_EVT+:MDK_ADDR_W];
  assign csr_evt_log2 = ring_log2[MDK_RING_LOG2_W*MDK_RING_EVT+:MDK_RING_LOG2_W];
  assign csr_evt_cons = ring_host_ptr[MDK_RING_IDX_W*MDK_RING_EVT+:MDK_RING_IDX_W];
  assign csr_free_base = ring_base[MDK_ADDR_W*MDK_RING_FREE+:MDK_ADDR_W];
  assign csr_free_log2 = ring_log2[MDK_RING_LOG2_W*MDK_RING_FREE+:MDK_RING_LOG2_W];
  assign csr_free_prod = ring_host_ptr[MDK_RING_IDX_W*MDK_RING_FREE+:MDK_RING_IDX_W];
  assign csr_cpl_restart = ring_restart[MDK_RING_CPL];
  assign csr_evt_restart = ring_restart[MDK_RING_EVT];

endmodule
