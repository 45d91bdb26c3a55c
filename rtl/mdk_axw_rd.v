module mdk_axw_rd (
    clk,
    rst_n,
    ctx_rd_valid,
    axw_rd_ready,
    ctx_rd_addr,
    ctx_rd_len,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    axw_rdat_valid,
    axw_rdat_data,
    axw_rdat_last,
    axw_rdat_err,
    axw_read_error,
    rd_err_index,
    rd_idle
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_iface.vh"

  localparam integer LEN_W = 8;
  localparam integer SLOT_SHIFT = 3;
  localparam integer SLOTS_PER_BEAT = 4;
  localparam integer RQ_DEPTH = 8;
  localparam integer RQ_CNT_W = 4;

  input wire clk;
  input wire rst_n;

  // free-ring reads
  input wire ctx_rd_valid;
  output wire axw_rd_ready;
  input wire [MDK_ADDR_W-1:0] ctx_rd_addr;
  input wire [LEN_W-1:0] ctx_rd_len;

  // read channels
  output reg m_axi_arvalid;
  input wire m_axi_arready;
  output reg [MDK_ADDR_W-1:0] m_axi_araddr;
  output reg [LEN_W-1:0] m_axi_arlen;
  input wire m_axi_rvalid;
  output reg m_axi_rready;
  input wire [MDK_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;

  // read data to the prefetcher
  output wire axw_rdat_valid;
  output wire [MDK_DATA_W-1:0] axw_rdat_data;
  output wire axw_rdat_last;
  output wire axw_rdat_err;
  output reg axw_read_error;
  output reg [MDK_ERR_INDEX_W-1:0] rd_err_index;
  output wire rd_idle;

  // slot of the first entry of every read in flight
  wire                       rq_full;
  wire                       rq_empty;
  wire [MDK_ERR_INDEX_W-1:0] rq_slot;
  // occupancy is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       RQ_CNT_W-1:0] rq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [MDK_ERR_INDEX_W-1:0] beat_slot;
  wire                       r_fire;
  wire                       r_error;
  wire [MDK_ERR_INDEX_W-1:0] r_slot;

  // one read request in the address register at a time
  assign axw_rd_ready = m_axi_rready && !m_axi_arvalid && !rq_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      m_axi_araddr  <= {MDK_ADDR_W{1'b0}};
      m_axi_arlen   <= {LEN_W{1'b0}};
    end else if (ctx_rd_valid && axw_rd_ready) begin
      m_axi_arvalid <= 1'b1;
      m_axi_araddr  <= ctx_rd_addr;
      m_axi_arlen   <= ctx_rd_len;
    end else if (m_axi_arready) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  mdk_fifo #(
      .WIDTH(MDK_ERR_INDEX_W),
      .DEPTH(RQ_DEPTH),
      .CNT_W(RQ_CNT_W)
  ) u_rq_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (ctx_rd_valid && axw_rd_ready),
      .fifo_wdata(ctx_rd_addr[SLOT_SHIFT+:MDK_ERR_INDEX_W]),
      .fifo_full (rq_full),
      .fifo_pop  (r_fire && m_axi_rlast),
      .fifo_rdata(rq_slot),
      .fifo_empty(rq_empty),
      .fifo_count(rq_count)
  );

  // read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_axi_rready <= 1'b0;
    else m_axi_rready <= 1'b1;
  end

  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign r_error = r_fire && m_axi_rresp != MDK_AXI_RESP_OKAY;
  assign axw_rdat_valid = r_fire;
  assign axw_rdat_data = m_axi_rdata;
  assign axw_rdat_last = m_axi_rlast;
  assign axw_rdat_err = m_axi_rresp != MDK_AXI_RESP_OKAY;

  // The log index is the slot of the beat's first entry, taken from the
  // address bits, which equals the ring slot while the ring base is aligned
  // to the ring size.
  assign r_slot = rq_slot + beat_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_slot <= {MDK_ERR_INDEX_W{1'b0}};
    else if (r_fire && m_axi_rlast) beat_slot <= {MDK_ERR_INDEX_W{1'b0}};
    else if (r_fire) beat_slot <= beat_slot + SLOTS_PER_BEAT[MDK_ERR_INDEX_W-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axw_read_error <= 1'b0;
      rd_err_index   <= {MDK_ERR_INDEX_W{1'b0}};
    end else begin
      axw_read_error <= r_error;
      if (r_error) rd_err_index <= r_slot;
    end
  end

  assign rd_idle = !m_axi_arvalid && rq_empty;

endmodule
