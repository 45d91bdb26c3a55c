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
    rd_idle
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_iface.vh"

  localparam integer LEN_W = 8;
  localparam integer READ_LIMIT = 8;
  localparam integer READ_COUNT_W = 4;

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
  output wire [MDK_ADDR_W-1:0] m_axi_araddr;
  output wire [LEN_W-1:0] m_axi_arlen;
  input wire m_axi_rvalid;
  output reg m_axi_rready;
  input wire [MDK_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;

  // read data to the prefetcher
  output reg axw_rdat_valid;
  output wire [MDK_DATA_W-1:0] axw_rdat_data;
  output reg axw_rdat_last;
  output reg axw_rdat_err;
  output reg axw_read_error;
  output wire rd_idle;

  reg  [READ_COUNT_W-1:0] reads_in_flight;
  wire                    ar_take;
  wire                    r_fire;
  wire                    r_done;
  wire                    r_error;

  // one read request in the address register at a time
  assign ar_take = ctx_rd_valid && axw_rd_ready;
  assign axw_rd_ready = m_axi_rready && !m_axi_arvalid
      && reads_in_flight != READ_LIMIT[READ_COUNT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_axi_arvalid <= 1'b0;
    else if (ar_take) m_axi_arvalid <= 1'b1;
    else if (m_axi_arready) m_axi_arvalid <= 1'b0;
  end

  mdk_greg #(
      .WIDTH(MDK_ADDR_W + LEN_W),
      .RESET(0)
  ) u_ar (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(ar_take),
      .reg_d ({ctx_rd_addr, ctx_rd_len}),
      .reg_q ({m_axi_araddr, m_axi_arlen})
  );

  // reads in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reads_in_flight <= {READ_COUNT_W{1'b0}};
    else if (ar_take && !r_done) reads_in_flight <= reads_in_flight + 1'b1;
    else if (r_done && !ar_take) reads_in_flight <= reads_in_flight - 1'b1;
  end

  // read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_axi_rready <= 1'b0;
    else m_axi_rready <= 1'b1;
  end

  assign r_fire  = m_axi_rvalid && m_axi_rready;
  assign r_done  = r_fire && m_axi_rlast;
  assign r_error = m_axi_rresp != MDK_AXI_RESP_OKAY;

  // read data is registered before it goes on, because no input may reach an
  // output of the unit without a flop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axw_rdat_valid <= 1'b0;
      axw_rdat_last  <= 1'b0;
      axw_rdat_err   <= 1'b0;
    end else begin
      axw_rdat_valid <= r_fire;
      axw_rdat_last  <= m_axi_rlast;
      axw_rdat_err   <= r_error;
    end
  end

  mdk_greg #(
      .WIDTH(MDK_DATA_W),
      .RESET(0)
  ) u_read_data (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(r_fire),
      .reg_d (m_axi_rdata),
      .reg_q (axw_rdat_data)
  );

  // only the interrupt cause is raised here. the prefetcher logs the error
  // because it knows the ring slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) axw_read_error <= 1'b0;
    else axw_read_error <= r_fire && r_error;
  end

  assign rd_idle = !m_axi_arvalid && reads_in_flight == {READ_COUNT_W{1'b0}} && !axw_rdat_valid;

endmodule
