module mdk_ctx_cmd (
    clk,
    rst_n,
    ctx_advance,
    ctx_valid_s3,
    ctx_valid_s4,
    ctx_valid_s5,
    ctx_valid_s6,
    ctx_scrub_s4,
    ctx_corrupt_s3,
    ctx_context_s2,
    ctx_entry_s2,
    ctx_beats_s2,
    ctx_row_s2,
    ctx_seq_s2,
    ctx_close_s4,
    ctx_close_bad_s4,
    ctx_close_base_s4,
    ctx_close_fill_s4,
    ctx_close_records_s4,
    ctx_write_s4,
    ctx_final_context_s4,
    ctx_outcome_s4,
    ctx_full_s4,
    ctx_base_s4,
    ctx_records_s4,
    ctx_full_fill_s4,
    ctx_write_addr_s5,
    ctx_flush_push_close,
    ctx_flush_return,
    ctx_entry_bad_s2,
    ctx_head_base,
    ctx_cmd_push,
    ctx_cmd_full,
    ctx_cmd_empty,
    ctx_cmd_valid,
    axw_cmd_ready,
    ctx_cmd_kind,
    ctx_cmd_addr,
    ctx_cmd_beats,
    ctx_cmd_row,
    ctx_cmd_ctx,
    ctx_cmd_outcome,
    ctx_cmd_records,
    ctx_cmd_bytes,
    ctx_cmd_flags,
    ctx_cmd_seq
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"
  `include "mdk_iface.vh"

  localparam integer OUTB_W = 8;
  localparam integer CTX16_W = 16;
  localparam integer UNITS_W = MDK_FILL_W + 1;
  localparam integer WRITE_DETAIL_W = MDK_SEQ_W + MDK_BEATS_W + MDK_WB_ROW_W + OUTB_W;
  localparam integer COMPLETION_DETAIL_W = MDK_RECS_W + UNITS_W + MDK_CPL_FLAG_W;
  localparam integer DETAIL_W = (WRITE_DETAIL_W > COMPLETION_DETAIL_W) ? WRITE_DETAIL_W :
      COMPLETION_DETAIL_W;
  localparam integer CMD_W = MDK_CMD_KIND_W + MDK_CTX_W + MDK_ADDR_W + DETAIL_W;
  localparam integer CMD_DEPTH = 2;
  localparam integer CMD_CNT_W = 2;
  localparam integer CHUNK_OFFSET_W = 12;
  localparam integer UNIT_SHIFT = 5;

  localparam [MDK_CPL_FLAG_W-1:0] FLAG_CORRUPT = 1 << MDK_CPLF_CORRUPT;
  localparam [MDK_CPL_FLAG_W-1:0] FLAG_RETURNED = 1 << MDK_CPLF_RETURNED;

  input wire clk;
  input wire rst_n;

  // schedule
  input wire ctx_advance;
  input wire ctx_valid_s3;
  input wire ctx_valid_s4;
  input wire ctx_valid_s5;
  input wire ctx_valid_s6;
  input wire ctx_scrub_s4;

  // record and its chunk decision
  input wire ctx_corrupt_s3;
  input wire [MDK_CTX_W-1:0] ctx_context_s2;
  input wire [MDK_CE_OPEN-1:0] ctx_entry_s2;
  input wire [MDK_BEATS_W-1:0] ctx_beats_s2;
  input wire [MDK_WB_ROW_W-1:0] ctx_row_s2;
  input wire [MDK_SEQ_W-1:0] ctx_seq_s2;
  input wire ctx_close_s4;
  input wire ctx_close_bad_s4;
  input wire [MDK_CHUNK_BASE_W-1:0] ctx_close_base_s4;
  input wire [MDK_FILL_W-1:0] ctx_close_fill_s4;
  input wire [MDK_RECS_W-1:0] ctx_close_records_s4;
  input wire ctx_write_s4;
  input wire [MDK_CTX_W-1:0] ctx_final_context_s4;
  input wire [OUTB_W-1:0] ctx_outcome_s4;
  input wire ctx_full_s4;
  input wire [MDK_CHUNK_BASE_W-1:0] ctx_base_s4;
  input wire [MDK_RECS_W-1:0] ctx_records_s4;
  input wire [UNITS_W-1:0] ctx_full_fill_s4;
  input wire [MDK_ADDR_W-1:0] ctx_write_addr_s5;

  // chunk flush
  input wire ctx_flush_push_close;
  input wire ctx_flush_return;
  input wire ctx_entry_bad_s2;
  input wire [MDK_CHUNK_BASE_W-1:0] ctx_head_base;

  // queue state
  output wire ctx_cmd_push;
  output wire ctx_cmd_full;
  output wire ctx_cmd_empty;

  // write commands and completions
  output wire ctx_cmd_valid;
  input wire axw_cmd_ready;
  output wire [MDK_CMD_KIND_W-1:0] ctx_cmd_kind;
  output wire [MDK_ADDR_W-1:0] ctx_cmd_addr;
  output wire [MDK_BEATS_W-1:0] ctx_cmd_beats;
  output wire [MDK_WB_ROW_W-1:0] ctx_cmd_row;
  output wire [CTX16_W-1:0] ctx_cmd_ctx;
  output wire [OUTB_W-1:0] ctx_cmd_outcome;
  output wire [MDK_RECS_W-1:0] ctx_cmd_records;
  output wire [MDK_CPL_BYTES_W-1:0] ctx_cmd_bytes;
  output wire [MDK_CPL_FLAG_W-1:0] ctx_cmd_flags;
  output wire [MDK_SEQ_W-1:0] ctx_cmd_seq;

  wire ctx_select_entry;
  wire ctx_select_close;
  wire ctx_select_write;
  wire ctx_select_full;
  wire ctx_select_addr;
  wire [MDK_CHUNK_BASE_W-1:0] ctx_completion_base;
  wire [MDK_RECS_W-1:0] ctx_completion_records;
  wire [UNITS_W-1:0] ctx_completion_units;
  wire [MDK_CPL_FLAG_W-1:0] ctx_completion_flags;
  wire [CMD_W-1:0] ctx_cmd_write_data;
  wire [CMD_W-1:0] ctx_cmd_read_data;
  // the command queue's fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CMD_CNT_W-1:0] ctx_cmd_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MDK_CTX_W-1:0] ctx_cmd_context_short;
  wire [UNITS_W-1:0] ctx_cmd_units;
  wire [DETAIL_W-1:0] ctx_cmd_detail;
  wire ctx_cmd_is_completion;

  // stages 3 to 6 each own one phase of the slot and the flush runs only on an
  // empty schedule, so at most one source is selected in a cycle and the
  // fields are merged without priority
  assign ctx_select_entry = (ctx_valid_s3 && ctx_corrupt_s3) || ctx_flush_push_close;
  assign ctx_select_close = ctx_valid_s4 && ctx_close_s4;
  assign ctx_select_write = ctx_valid_s5 && !ctx_scrub_s4;
  assign ctx_select_full = ctx_valid_s6 && ctx_full_s4;
  assign ctx_select_addr = ctx_select_write && ctx_write_s4;

  assign ctx_cmd_push = ((ctx_valid_s3 && ctx_corrupt_s3) || ctx_select_close || ctx_select_write ||
      ctx_select_full) ? ctx_advance : ctx_flush_push_close || ctx_flush_return;

  // chunk of a completion
  assign ctx_completion_base =
      ({MDK_CHUNK_BASE_W{ctx_select_entry}} & ctx_entry_s2[MDK_CE_BASE+:MDK_CHUNK_BASE_W]) |
      ({MDK_CHUNK_BASE_W{ctx_select_close}} & ctx_close_base_s4) |
      ({MDK_CHUNK_BASE_W{ctx_select_full}} & ctx_base_s4) |
      ({MDK_CHUNK_BASE_W{ctx_flush_return}} & ctx_head_base);
  assign ctx_completion_records = ({MDK_RECS_W{ctx_select_entry}} &
      ctx_entry_s2[MDK_CE_RECS+:MDK_RECS_W]) |
      ({MDK_RECS_W{ctx_select_close}} & ctx_close_records_s4) |
      ({MDK_RECS_W{ctx_select_full}} & ctx_records_s4);
  assign ctx_completion_units = ({UNITS_W{ctx_select_entry}} &
      {1'b0, ctx_entry_s2[MDK_CE_FILL+:MDK_FILL_W]}) |
      ({UNITS_W{ctx_select_close}} & {1'b0, ctx_close_fill_s4}) |
      ({UNITS_W{ctx_select_full}} & ctx_full_fill_s4);
  assign ctx_completion_flags = ({MDK_CPL_FLAG_W{(ctx_select_entry && ctx_entry_bad_s2) ||
      (ctx_select_close && ctx_close_bad_s4)}} & FLAG_CORRUPT) |
      ({MDK_CPL_FLAG_W{ctx_flush_return}} & FLAG_RETURNED);

  // command word
  assign ctx_cmd_write_data = {
    ctx_select_write ? (ctx_write_s4 ? MDK_CMD_WRITE : MDK_CMD_RELEASE) : MDK_CMD_CPL,
    ({MDK_CTX_W{ctx_select_entry}} & ctx_context_s2) |
        ({MDK_CTX_W{ctx_select_close || ctx_select_write || ctx_select_full}} &
            ctx_final_context_s4),
    ({MDK_ADDR_W{ctx_select_addr}} & ctx_write_addr_s5) |
        {ctx_completion_base, {CHUNK_OFFSET_W{1'b0}}},
    ctx_select_write ? {{(DETAIL_W - WRITE_DETAIL_W) {1'b0}}, ctx_seq_s2, ctx_beats_s2, ctx_row_s2,
        ctx_outcome_s4} :
            {{(DETAIL_W -
            COMPLETION_DETAIL_W) {1'b0}}, ctx_completion_records, ctx_completion_units,
        ctx_completion_flags}
  };

  mdk_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH),
      .CNT_W(CMD_CNT_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (ctx_cmd_push),
      .fifo_wdata(ctx_cmd_write_data),
      .fifo_full (ctx_cmd_full),
      .fifo_pop  (axw_cmd_ready && !ctx_cmd_empty),
      .fifo_rdata(ctx_cmd_read_data),
      .fifo_empty(ctx_cmd_empty),
      .fifo_count(ctx_cmd_count)
  );

  assign ctx_cmd_valid = !ctx_cmd_empty;
  assign {ctx_cmd_kind, ctx_cmd_context_short, ctx_cmd_addr, ctx_cmd_detail} = ctx_cmd_read_data;
  assign ctx_cmd_is_completion = ctx_cmd_kind == MDK_CMD_CPL;
  assign {ctx_cmd_seq, ctx_cmd_beats, ctx_cmd_row, ctx_cmd_outcome} = ctx_cmd_is_completion ?
      {WRITE_DETAIL_W{1'b0}} : ctx_cmd_detail[WRITE_DETAIL_W-1:0];
  assign {ctx_cmd_records, ctx_cmd_units, ctx_cmd_flags} = ctx_cmd_is_completion ?
      ctx_cmd_detail[COMPLETION_DETAIL_W-1:0] : {COMPLETION_DETAIL_W{1'b0}};
  assign ctx_cmd_ctx = {{(CTX16_W - MDK_CTX_W) {1'b0}}, ctx_cmd_context_short};
  assign ctx_cmd_bytes = {ctx_cmd_units, {UNIT_SHIFT{1'b0}}};

endmodule
