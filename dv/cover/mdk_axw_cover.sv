module mdk_axw_cover (
    clk,
    rst_n,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_bvalid,
    m_axi_bready,
    ctx_cmd_valid,
    axw_cmd_ready,
    ctx_cmd_kind,
    ctx_cmd_ctx,
    write_queue_full
);
  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_iface.vh"
  `include "mdk_ring.vh"
  `include "mdk_table.vh"

  localparam integer CTX16_W = 16;
  localparam integer OUTSTANDING_W = 10;
  localparam integer WINDOW = 8;

  input wire clk;
  input wire rst_n;
  input wire m_axi_awvalid;
  input wire m_axi_awready;
  input wire m_axi_bvalid;
  input wire m_axi_bready;
  input wire ctx_cmd_valid;
  input wire axw_cmd_ready;
  input wire [MDK_CMD_KIND_W-1:0] ctx_cmd_kind;
  input wire [CTX16_W-1:0] ctx_cmd_ctx;
  input wire write_queue_full;

  reg [OUTSTANDING_W-1:0] outstanding;
  reg [CTX16_W-1:0] closed_ctx;
  reg [3:0] since_close;

  wire command = ctx_cmd_valid && axw_cmd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      closed_ctx <= '0;
      since_close <= 4'(WINDOW);
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(m_axi_awvalid && m_axi_awready) -
          OUTSTANDING_W'(m_axi_bvalid && m_axi_bready);
      if (command && ctx_cmd_kind == MDK_CMD_CPL && outstanding != 0) begin
        closed_ctx <= ctx_cmd_ctx;
        since_close <= '0;
      end else if (since_close != 4'(WINDOW)) begin
        since_close <= since_close + 4'd1;
      end
    end
  end

  c_close_with_writes_outstanding : cover property (@(posedge clk) disable iff (!rst_n)
      command && ctx_cmd_kind == MDK_CMD_WRITE && since_close != 4'(WINDOW) &&
      ctx_cmd_ctx == closed_ctx);

  c_write_queue_full : cover property (@(posedge clk) disable iff (!rst_n) write_queue_full);
endmodule
