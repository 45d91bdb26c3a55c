module mdk_top_cover (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bresp,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rresp,
    s_axil_awvalid,
    s_axil_arvalid,
    irq
);
  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_iface.vh"
  `include "mdk_ring.vh"
  `include "mdk_table.vh"

  localparam integer OUTSTANDING_W = 10;
  localparam integer TRACKER_SHARED = 252;
  localparam integer TRACKER_ENTRIES = 256;

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  input wire s_axis_tready;
  input wire m_axi_awvalid;
  input wire m_axi_awready;
  input wire m_axi_bvalid;
  input wire m_axi_bready;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_rvalid;
  input wire m_axi_rready;
  input wire [1:0] m_axi_rresp;
  input wire s_axil_awvalid;
  input wire s_axil_arvalid;
  input wire irq;

  // bursts outstanding
  reg [OUTSTANDING_W-1:0] outstanding;
  wire aw_taken = m_axi_awvalid && m_axi_awready;
  wire b_taken = m_axi_bvalid && m_axi_bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + OUTSTANDING_W'(aw_taken) - OUTSTANDING_W'(b_taken);
  end

  // cycles since reset release
  reg [2:0] since_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != 3'd7) since_reset <= since_reset + 3'd1;
  end

  // these flags are kept through reset on purpose, to see a reset arrive
  // under traffic and the first access after that reset
  reg traffic_before_reset = 1'b0;
  reg traffic_reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n) traffic_before_reset <= outstanding != 0;
    else if (traffic_before_reset) traffic_reset_seen <= 1'b1;
  end

  // ports under load
  c_stream_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready);
  c_shared_tracker_full :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding >= OUTSTANDING_W'(TRACKER_SHARED));
  c_bursts_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == OUTSTANDING_W'(TRACKER_ENTRIES));

  // error responses
  c_write_error_response :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_taken && m_axi_bresp == MDK_AXI_RESP_SLVERR);
  c_read_error_response :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && m_axi_rresp == MDK_AXI_RESP_SLVERR);

  // reset and the first access after it
  c_reset_mid_traffic : cover property (@(posedge clk) !rst_n && traffic_before_reset);
  c_access_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      traffic_reset_seen && since_reset == 3'd0 && (s_axil_awvalid || s_axil_arvalid));

  c_interrupt : cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));
endmodule
