`timescale 1ns / 1ps

module tb_gls_reset;

  localparam integer RESET_CYCLES = 16;
  localparam integer CHECK_CYCLES = 200;
  localparam integer PRINT_LIMIT = 20;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  // inputs held idle, responders ready
  reg s_axis_tvalid = 1'b0;
  reg [255:0] s_axis_tdata = 256'd0;
  reg [31:0] s_axis_tkeep = 32'd0;
  reg s_axis_tlast = 1'b0;
  reg m_axi_awready = 1'b1;
  reg m_axi_wready = 1'b1;
  reg m_axi_bvalid = 1'b0;
  reg [1:0] m_axi_bresp = 2'd0;
  reg m_axi_arready = 1'b1;
  reg m_axi_rvalid = 1'b0;
  reg [255:0] m_axi_rdata = 256'd0;
  reg [1:0] m_axi_rresp = 2'd0;
  reg m_axi_rlast = 1'b0;
  reg s_axil_awvalid = 1'b0;
  reg [15:0] s_axil_awaddr = 16'd0;
  reg s_axil_wvalid = 1'b0;
  reg [31:0] s_axil_wdata = 32'd0;
  reg [3:0] s_axil_wstrb = 4'd0;
  reg s_axil_bready = 1'b1;
  reg s_axil_arvalid = 1'b0;
  reg [15:0] s_axil_araddr = 16'd0;
  reg s_axil_rready = 1'b1;

  wire s_axis_tready;
  wire m_axi_awvalid;
  wire [47:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_wvalid;
  wire [255:0] m_axi_wdata;
  wire [31:0] m_axi_wstrb;
  wire [31:0] m_axi_wuser;
  wire m_axi_wlast;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire [47:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_rready;
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire [1:0] s_axil_bresp;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire irq;

  mdk_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wuser   (m_axi_wuser),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  // control outputs
  wire [11:0] controls = {
    s_axis_tready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq
  };

  integer cycle;
  integer faults = 0;

  // every bit is checked on its own, because a reduction hides an X behind a
  // controlling value of another bit
  task check_known;
    integer position;
    begin
      for (position = 0; position < 12; position = position + 1) begin
        if (controls[position] !== 1'b0 && controls[position] !== 1'b1) begin
          faults = faults + 1;
          if (faults <= PRINT_LIMIT) begin
            $display("ERROR: cycle %0d after reset, %s is %b", cycle, control_name(position),
                     controls[position]);
          end
        end
      end
    end
  endtask

  function [8*16-1:0] control_name(input integer position);
    case (position)
      11: control_name = "s_axis_tready";
      10: control_name = "m_axi_awvalid";
      9: control_name = "m_axi_wvalid";
      8: control_name = "m_axi_bready";
      7: control_name = "m_axi_arvalid";
      6: control_name = "m_axi_rready";
      5: control_name = "s_axil_awready";
      4: control_name = "s_axil_wready";
      3: control_name = "s_axil_bvalid";
      2: control_name = "s_axil_arready";
      1: control_name = "s_axil_rvalid";
      default: control_name = "irq";
    endcase
  endfunction

  // flops, latches and macro outputs start unknown, as Icarus leaves them
  initial begin
    cycle = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #1;
      check_known;
    end

    if (faults == 0) begin
      $display("tb_gls_reset: PASS, %0d control outputs known for %0d cycles after reset", 12,
               CHECK_CYCLES);
    end else begin
      $display("tb_gls_reset: FAIL, %0d unknown control outputs", faults);
    end
    $finish;
  end

endmodule
