module mdk_act_room #(
    parameter integer OCC_W   = 9,
    parameter integer COUNT_W = 6
) (
    clk,
    rst_n,
    start,
    rbuf_hd_beats,
    acc_close,
    close_beats,
    acc_wptr,
    axw_wb_rptr,
    acc_open_rows,
    room_ok
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"

  localparam [OCC_W-1:0] WB_ROWS = MDK_WB_ROWS[OCC_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [MDK_BEATS_W-1:0] rbuf_hd_beats;
  input wire acc_close;
  input wire [MDK_BEATS_W-1:0] close_beats;
  input wire [MDK_WB_ROW_W:0] acc_wptr;
  input wire [MDK_WB_ROW_W:0] axw_wb_rptr;
  input wire [COUNT_W-1:0] acc_open_rows;
  output wire room_ok;

  reg  [MDK_BEATS_W-1:0] rd_left;
  reg  [      OCC_W-1:0] occupied;
  reg  [      OCC_W-1:0] reserved;
  wire [      OCC_W-1:0] room_need;

  assign room_need = occupied + {{(OCC_W - MDK_BEATS_W) {1'b0}}, rbuf_hd_beats};
  assign room_ok   = (rd_left == {MDK_BEATS_W{1'b0}}) && (room_need <= WB_ROWS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_left  <= {MDK_BEATS_W{1'b0}};
      reserved <= {OCC_W{1'b0}};
      occupied <= {OCC_W{1'b0}};
    end else begin
      // the next record may start in the cycle its predecessor's last row is read
      if (start) rd_left <= rbuf_hd_beats - 1'b1;
      else if (rd_left != {MDK_BEATS_W{1'b0}}) rd_left <= rd_left - 1'b1;

      reserved <= reserved + (start ? {{(OCC_W - MDK_BEATS_W) {1'b0}}, rbuf_hd_beats} :
          {OCC_W{1'b0}}) - (acc_close ? {{(OCC_W - MDK_BEATS_W) {1'b0}}, close_beats} :
          {OCC_W{1'b0}});

      // the room figure lags by a cycle, which is safe because starts are at
      // least four cycles apart and every other change only frees rows
      occupied <= {{(OCC_W - MDK_WB_ROW_W - 1) {1'b0}}, acc_wptr - axw_wb_rptr} + reserved -
          {{(OCC_W - COUNT_W) {1'b0}}, acc_open_rows};
    end
  end

endmodule
