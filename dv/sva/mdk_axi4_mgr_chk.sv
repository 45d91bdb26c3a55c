module mdk_axi4_mgr_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [ 47:0] m_axi_awaddr,
    input wire [  7:0] m_axi_awlen,
    input wire [  2:0] m_axi_awsize,
    input wire [  1:0] m_axi_awburst,
    input wire [  3:0] m_axi_awcache,
    input wire [  2:0] m_axi_awprot,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire [255:0] m_axi_wdata,
    input wire [ 31:0] m_axi_wstrb,
    input wire [ 31:0] m_axi_wuser,
    input wire         m_axi_wlast,
    input wire         m_axi_bvalid,
    input wire         m_axi_bready,
    input wire [  1:0] m_axi_bresp,
    input wire         m_axi_arvalid,
    input wire         m_axi_arready,
    input wire [ 47:0] m_axi_araddr,
    input wire [  7:0] m_axi_arlen,
    input wire [  2:0] m_axi_arsize,
    input wire [  1:0] m_axi_arburst,
    input wire [  3:0] m_axi_arcache,
    input wire [  2:0] m_axi_arprot,
    input wire         m_axi_rvalid,
    input wire         m_axi_rready,
    input wire [255:0] m_axi_rdata,
    input wire [  1:0] m_axi_rresp,
    input wire         m_axi_rlast
);

  localparam [9:0] MAX_WRITES = 10'd256;
  localparam integer QUEUE_DEPTH = 512;
  localparam integer QUEUE_W = 9;

  default clocking cb @(posedge clk);
  endclocking

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;

  // burst bookkeeping
  // data may run ahead of its address, so the beat count of every finished
  // data burst and the length of every address wait in their own queues and
  // are compared when both are present
  reg [7:0] aw_len_queue[0:QUEUE_DEPTH-1];
  reg [QUEUE_W:0] aw_len_head;
  reg [QUEUE_W:0] aw_len_tail;
  reg [8:0] w_len_queue[0:QUEUE_DEPTH-1];
  reg [QUEUE_W:0] w_len_head;
  reg [QUEUE_W:0] w_len_tail;
  reg [8:0] w_beats;
  reg [9:0] writes_addressed;
  reg [9:0] writes_answered;
  reg [9:0] writes_finished;
  reg [9:0] reads_open;
  reg len_mismatch;
  reg [7:0] len_expected;
  reg [8:0] len_seen;

  wire [QUEUE_W:0] aw_len_next_tail = aw_len_tail + {{QUEUE_W{1'b0}}, aw_fire};
  wire [QUEUE_W:0] w_len_next_tail = w_len_tail + {{QUEUE_W{1'b0}}, w_fire && m_axi_wlast};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_len_head <= '0;
      aw_len_tail <= '0;
      w_len_head <= '0;
      w_len_tail <= '0;
      w_beats <= '0;
      writes_addressed <= '0;
      writes_answered <= '0;
      writes_finished <= '0;
      reads_open <= '0;
      len_mismatch <= 1'b0;
      len_expected <= '0;
      len_seen <= '0;
    end else begin
      if (aw_fire) aw_len_queue[aw_len_tail[QUEUE_W-1:0]] <= m_axi_awlen;
      aw_len_tail <= aw_len_next_tail;

      if (w_fire) begin
        if (m_axi_wlast) begin
          w_len_queue[w_len_tail[QUEUE_W-1:0]] <= w_beats + 9'd1;
          w_beats <= '0;
        end else begin
          w_beats <= w_beats + 9'd1;
        end
      end
      w_len_tail <= w_len_next_tail;

      len_mismatch <= 1'b0;
      if (aw_len_head != aw_len_tail && w_len_head != w_len_tail) begin
        len_expected <= aw_len_queue[aw_len_head[QUEUE_W-1:0]];
        len_seen <= w_len_queue[w_len_head[QUEUE_W-1:0]];
        len_mismatch <= w_len_queue[w_len_head[QUEUE_W-1:0]] !=
            {1'b0, aw_len_queue[aw_len_head[QUEUE_W-1:0]]} + 9'd1;
        aw_len_head <= aw_len_head + 1'b1;
        w_len_head <= w_len_head + 1'b1;
      end

      writes_addressed <= writes_addressed + {9'd0, aw_fire} - {9'd0, b_fire};
      writes_finished <= writes_finished + {9'd0, w_fire && m_axi_wlast} - {9'd0, b_fire};
      writes_answered <= writes_answered + {9'd0, b_fire};
      reads_open <= reads_open + {9'd0, ar_fire} - {9'd0, r_fire && m_axi_rlast};
    end
  end

  // per-byte odd parity on the data
  wire [31:0] w_parity_ok;

  genvar lane;
  generate
    for (lane = 0; lane < 32; lane = lane + 1) begin : g_parity
      assign w_parity_ok[lane] = ^{m_axi_wdata[8*lane+:8], m_axi_wuser[lane]};
    end
  endgenerate

  // reset
  a_quiet_in_reset :
  assert property (!rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid &&
                   !m_axi_bready && !m_axi_rready)
  else $error("%m: valid or ready asserted during reset");

  a_quiet_after_release :
  assert property (!rst_n ##1 rst_n |-> !m_axi_awvalid && !m_axi_wvalid &&
                   !m_axi_arvalid && !m_axi_bready && !m_axi_rready)
  else $error("%m: valid or ready asserted in the first cycle after reset");

  // handshakes
  a_aw_held :
  assert property (disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awlen) && $stable(m_axi_awsize) &&
      $stable(m_axi_awburst) && $stable(m_axi_awcache) && $stable(m_axi_awprot))
  else $error("%m: write address changed or dropped before awready");

  a_w_held :
  assert property (disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wstrb) && $stable(m_axi_wuser) &&
      $stable(m_axi_wlast))
  else $error("%m: write data changed or dropped before wready");

  a_ar_held :
  assert property (disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(m_axi_araddr) && $stable(m_axi_arlen) && $stable(m_axi_arsize) &&
      $stable(m_axi_arburst) && $stable(m_axi_arcache) && $stable(m_axi_arprot))
  else $error("%m: read address changed or dropped before arready");

  // burst form
  a_aw_form :
  assert property (disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 && m_axi_awcache == 4'b0011 &&
      m_axi_awprot == 3'b000)
  else $error("%m: write burst with size %0d burst %0d cache %b prot %b", m_axi_awsize,
              m_axi_awburst, m_axi_awcache, m_axi_awprot);

  a_ar_form :
  assert property (disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 && m_axi_arcache == 4'b0011 &&
      m_axi_arprot == 3'b000)
  else $error("%m: read burst with size %0d burst %0d cache %b prot %b", m_axi_arsize,
              m_axi_arburst, m_axi_arcache, m_axi_arprot);

  a_aw_4k :
  assert property (disable iff (!rst_n) m_axi_awvalid |->
      {1'b0, m_axi_awaddr[11:5]} + {1'b0, m_axi_awlen} < 9'd128)
  else $error("%m: write burst at %012h of %0d beats crosses 4 KiB", m_axi_awaddr,
              m_axi_awlen + 1);

  a_ar_4k :
  assert property (disable iff (!rst_n) m_axi_arvalid |->
      {1'b0, m_axi_araddr[11:5]} + {1'b0, m_axi_arlen} < 9'd128)
  else $error("%m: read burst at %012h of %0d beats crosses 4 KiB", m_axi_araddr,
              m_axi_arlen + 1);

  a_w_beats :
  assert property (disable iff (!rst_n) !len_mismatch)
  else $error("%m: write burst of awlen %0d carried %0d data beats", len_expected, len_seen);

  a_w_overrun :
  assert property (disable iff (!rst_n)
      w_fire && !m_axi_wlast && aw_len_head != aw_len_tail && w_len_head == w_len_tail |->
      w_beats < {1'b0, aw_len_queue[aw_len_head[QUEUE_W-1:0]]})
  else $error("%m: write burst ran past awlen without wlast");

  a_w_parity :
  assert property (disable iff (!rst_n) m_axi_wvalid |-> &w_parity_ok)
  else $error("%m: wuser is not the odd parity of wdata, bytes %b", ~w_parity_ok);

  // responses and limits
  a_bready_high :
  assert property (disable iff (!rst_n) m_axi_bvalid |-> m_axi_bready)
  else $error("%m: write response not taken at once");

  a_b_outstanding :
  assert property (disable iff (!rst_n) m_axi_bvalid |->
      writes_addressed != 10'd0 && writes_finished != 10'd0)
  else $error("%m: write response with no finished burst outstanding");

  a_r_outstanding :
  assert property (disable iff (!rst_n) m_axi_rvalid |-> reads_open != 10'd0)
  else $error("%m: read data with no read outstanding");

  a_write_limit :
  assert property (disable iff (!rst_n) writes_addressed <= MAX_WRITES)
  else $error("%m: %0d write bursts outstanding", writes_addressed);

endmodule

bind mdk_top mdk_axi4_mgr_chk u_axi4_mgr_chk (.*);
