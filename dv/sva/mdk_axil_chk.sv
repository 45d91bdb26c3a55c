module mdk_axil_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [15:0] s_axil_awaddr,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [15:0] s_axil_araddr,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp
);

  default clocking cb @(posedge clk);
  endclocking

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  // requests not yet answered
  reg [3:0] addresses_open;
  reg [3:0] data_open;
  reg [3:0] reads_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addresses_open <= '0;
      data_open <= '0;
      reads_open <= '0;
    end else begin
      addresses_open <= addresses_open + {3'd0, aw_fire} - {3'd0, b_fire};
      data_open <= data_open + {3'd0, w_fire} - {3'd0, b_fire};
      reads_open <= reads_open + {3'd0, ar_fire} - {3'd0, r_fire};
    end
  end

  // reset
  a_quiet_in_reset :
  assert property (!rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_bvalid &&
                   !s_axil_arready && !s_axil_rvalid)
  else $error("%m: ready or valid asserted during reset");

  a_quiet_after_release :
  assert property (!rst_n ##1 rst_n |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_bvalid && !s_axil_arready && !s_axil_rvalid)
  else $error("%m: ready or valid asserted in the first cycle after reset");

  // handshakes
  a_aw_held :
  assert property (disable iff (!rst_n) s_axil_awvalid && !s_axil_awready |=>
      s_axil_awvalid && $stable(s_axil_awaddr))
  else $error("%m: write address changed or dropped before awready");

  a_w_held :
  assert property (disable iff (!rst_n) s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(s_axil_wdata) && $stable(s_axil_wstrb))
  else $error("%m: write data changed or dropped before wready");

  a_ar_held :
  assert property (disable iff (!rst_n) s_axil_arvalid && !s_axil_arready |=>
      s_axil_arvalid && $stable(s_axil_araddr))
  else $error("%m: read address changed or dropped before arready");

  a_b_held :
  assert property (disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=>
      s_axil_bvalid && $stable(s_axil_bresp))
  else $error("%m: write response changed or dropped before bready");

  a_r_held :
  assert property (disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp))
  else $error("%m: read data changed or dropped before rready");

  // one response per request
  a_b_requested :
  assert property (disable iff (!rst_n) s_axil_bvalid |->
      addresses_open != 4'd0 && data_open != 4'd0)
  else $error("%m: write response without an accepted address and data");

  a_r_requested :
  assert property (disable iff (!rst_n) s_axil_rvalid |-> reads_open != 4'd0)
  else $error("%m: read data without an accepted read address");

  a_b_once :
  assert property (disable iff (!rst_n) b_fire |=>
      !s_axil_bvalid || (addresses_open != 4'd0 && data_open != 4'd0))
  else $error("%m: second write response for one request");

  a_r_once :
  assert property (disable iff (!rst_n) r_fire |=> !s_axil_rvalid || reads_open != 4'd0)
  else $error("%m: second read response for one request");

endmodule

bind mdk_top mdk_axil_chk u_axil_chk (.*);
