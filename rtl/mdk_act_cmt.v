module mdk_act_cmt (
    clk,
    rst_n,
    act_cmt_ready,
    act_cmt_pre,
    act_cmt_ctx_in,
    act_cmt_to_undet,
    act_cmt_route_in,
    act_cmt_out_perr,
    act_cmt_key_perr,
    act_cmt_bytes,
    act_cmt_row_in,
    act_cmt_q30_in,
    act_cmt_yield_in,
    act_cmt_seq_in,
    act_cmt_load,
    act_cmt_valid,
    ctx_cmt_ready,
    act_cmt_ctx,
    act_cmt_outcome,
    act_cmt_beats,
    act_cmt_row,
    act_cmt_inc_pass,
    act_cmt_inc_fail,
    act_cmt_inc_one_mm,
    act_cmt_inc_trim,
    act_cmt_q30,
    act_cmt_yield,
    act_cmt_ss_valid,
    act_cmt_seq
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"

  localparam integer OUTB_W = 8;
  localparam integer ROW_SHIFT = 5;
  localparam integer ROWS_W = MDK_POS_W - ROW_SHIFT;
  localparam [MDK_CTX_W-1:0] CTX_QUAR = MDK_CTX_QUAR[MDK_CTX_W-1:0];
  localparam [MDK_CTX_W-1:0] CTX_UNDET = MDK_CTX_UNDET[MDK_CTX_W-1:0];

  input wire clk;
  input wire rst_n;

  // oldest checked record
  input wire act_cmt_ready;
  input wire [OUTB_W-1:0] act_cmt_pre;
  input wire [MDK_CTX_W-1:0] act_cmt_ctx_in;
  input wire act_cmt_to_undet;
  input wire [MDK_ROUTE_W-1:0] act_cmt_route_in;
  input wire act_cmt_out_perr;
  input wire act_cmt_key_perr;
  input wire [MDK_POS_W-1:0] act_cmt_bytes;
  input wire [MDK_WB_ROW_W-1:0] act_cmt_row_in;
  input wire [MDK_POS_W-1:0] act_cmt_q30_in;
  input wire [MDK_POS_W-1:0] act_cmt_yield_in;
  input wire [MDK_SEQ_W-1:0] act_cmt_seq_in;
  output wire act_cmt_load;

  // commit request
  output reg act_cmt_valid;
  input wire ctx_cmt_ready;
  output wire [MDK_CTX_W-1:0] act_cmt_ctx;
  output wire [OUTB_W-1:0] act_cmt_outcome;
  output wire [MDK_BEATS_W-1:0] act_cmt_beats;
  output wire [MDK_WB_ROW_W-1:0] act_cmt_row;
  output wire act_cmt_inc_pass;
  output wire act_cmt_inc_fail;
  output wire act_cmt_inc_one_mm;
  output wire act_cmt_inc_trim;
  output wire [MDK_POS_W-1:0] act_cmt_q30;
  output wire [MDK_POS_W-1:0] act_cmt_yield;
  output wire act_cmt_ss_valid;
  output wire [MDK_SEQ_W-1:0] act_cmt_seq;

  // final outcome
  wire                   quar;
  wire                   delivered;
  wire [     OUTB_W-1:0] outcome;
  wire [MDK_ROUTE_W-1:0] route;
  wire                   dropped;
  wire [     ROWS_W-1:0] rows;

  // a parity error at the rewrite output or in the key overrides the outcome
  // in the header
  assign quar = (act_cmt_pre[MDK_OUTCOME_W-1:0] == MDK_OUT_QUARANTINED) || act_cmt_out_perr ||
      act_cmt_key_perr;
  assign delivered = act_cmt_pre[MDK_OUTCOME_W-1:0] == MDK_OUT_DELIVERED;
  assign outcome = quar ? {1'b1, act_cmt_pre[MDK_OUTB_TRIMMED], act_cmt_pre[MDK_OUTB_ONE_MISMATCH],
      act_cmt_route_in, MDK_OUT_QUARANTINED} : act_cmt_pre;
  assign route = outcome[MDK_OUTB_ROUTE+:MDK_ROUTE_W];
  assign dropped = outcome[MDK_OUTCOME_W-1:0] == MDK_OUT_DROPPED;
  assign rows = act_cmt_bytes[MDK_POS_W-1:ROW_SHIFT] +
      {{(ROWS_W - 1) {1'b0}}, |act_cmt_bytes[ROW_SHIFT-1:0]};

  assign act_cmt_load = act_cmt_ready && (!act_cmt_valid || ctx_cmt_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_cmt_valid <= 1'b0;
    end else if (act_cmt_load) begin
      act_cmt_valid <= 1'b1;
    end else if (ctx_cmt_ready) begin
      act_cmt_valid <= 1'b0;
    end
  end

  localparam integer REQUEST_W = MDK_CTX_W + OUTB_W + MDK_BEATS_W + MDK_WB_ROW_W + 4 +
      2 * MDK_POS_W + 1 + MDK_SEQ_W;

  wire [MDK_CTX_W-1:0] ctx;
  wire                 ss_valid;
  wire [REQUEST_W-1:0] request;

  assign ctx = quar ? CTX_QUAR : act_cmt_to_undet ? CTX_UNDET : act_cmt_ctx_in;
  assign ss_valid = !quar && ((route == MDK_ROUTE_NO_MATCH) || (route == MDK_ROUTE_AMBIGUOUS) ||
      (route == MDK_ROUTE_UNKNOWN_PAIR));
  assign request = {
    ctx,
    outcome,
    {1'b0, rows} + 1'b1,
    act_cmt_row_in,
    quar || delivered,
    !quar && !delivered,
    outcome[MDK_OUTB_ONE_MISMATCH],
    outcome[MDK_OUTB_TRIMMED],
    dropped ? {MDK_POS_W{1'b0}} : act_cmt_q30_in,
    dropped ? {MDK_POS_W{1'b0}} : act_cmt_yield_in,
    ss_valid,
    act_cmt_seq_in
  };

  mdk_greg #(
      .WIDTH(REQUEST_W),
      .RESET(0)
  ) u_request (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(act_cmt_load),
      .reg_d(request),
      .reg_q({
        act_cmt_ctx,
        act_cmt_outcome,
        act_cmt_beats,
        act_cmt_row,
        act_cmt_inc_pass,
        act_cmt_inc_fail,
        act_cmt_inc_one_mm,
        act_cmt_inc_trim,
        act_cmt_q30,
        act_cmt_yield,
        act_cmt_ss_valid,
        act_cmt_seq
      })
  );

endmodule
