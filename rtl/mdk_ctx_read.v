module mdk_ctx_read (
    clk,
    rst_n,
    ctx_advance,
    ctx_start,
    ctx_accept,
    ctx_valid_s1,
    ctx_valid_s4,
    ctx_scrub_go,
    ctx_scrub_check,
    ctx_sweep_idx,
    ctx_flush_read,
    ctx_flush_hold,
    ctx_flush_idx,
    ctx_context_s0,
    ctx_outcome_s0,
    ctx_beats_s0,
    ctx_row_s0,
    ctx_seq_s0,
    ctx_ram_write_s4,
    ctx_forward_context,
    ctx_ram_read_data,
    ctx_forward_entry,
    ctx_undetermined_entry,
    ctx_quarantine_entry,
    ctx_context_s1,
    ctx_entry_bad_s1,
    ctx_scrub_s2,
    ctx_context_s2,
    ctx_outcome_s2,
    ctx_beats_s2,
    ctx_row_s2,
    ctx_seq_s2,
    ctx_entry_s2,
    ctx_entry_bad_s2,
    ctx_entry_open_s2
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"

  localparam integer OUTB_W = 8;
  localparam integer ENTRY_W = MDK_CE_W + 1;

  localparam [MDK_CTX_W-1:0] CTX_UNDET = MDK_CTX_UNDET[MDK_CTX_W-1:0];

  input wire clk;
  input wire rst_n;

  // schedule, scrub and flush
  input wire ctx_advance;
  input wire ctx_start;
  input wire ctx_accept;
  input wire ctx_valid_s1;
  input wire ctx_valid_s4;
  input wire ctx_scrub_go;
  input wire ctx_scrub_check;
  input wire [MDK_SAMPLE_W-1:0] ctx_sweep_idx;
  input wire ctx_flush_read;
  input wire ctx_flush_hold;
  input wire [MDK_CTX_W-1:0] ctx_flush_idx;

  // request register
  input wire [MDK_CTX_W-1:0] ctx_context_s0;
  input wire [OUTB_W-1:0] ctx_outcome_s0;
  input wire [MDK_BEATS_W-1:0] ctx_beats_s0;
  input wire [MDK_WB_ROW_W-1:0] ctx_row_s0;
  input wire [MDK_SEQ_W-1:0] ctx_seq_s0;

  // entry sources
  input wire ctx_ram_write_s4;
  input wire [MDK_SAMPLE_W-1:0] ctx_forward_context;
  input wire [ENTRY_W-1:0] ctx_ram_read_data;
  input wire [ENTRY_W-1:0] ctx_forward_entry;
  input wire [ENTRY_W-1:0] ctx_undetermined_entry;
  input wire [ENTRY_W-1:0] ctx_quarantine_entry;

  // stage 1
  output wire [MDK_CTX_W-1:0] ctx_context_s1;
  output wire ctx_entry_bad_s1;

  // stage 2
  output reg ctx_scrub_s2;
  output wire [MDK_CTX_W-1:0] ctx_context_s2;
  output wire [OUTB_W-1:0] ctx_outcome_s2;
  output wire [MDK_BEATS_W-1:0] ctx_beats_s2;
  output wire [MDK_WB_ROW_W-1:0] ctx_row_s2;
  output wire [MDK_SEQ_W-1:0] ctx_seq_s2;
  output wire [ENTRY_W-1:0] ctx_entry_s2;
  output wire ctx_entry_bad_s2;
  output wire ctx_entry_open_s2;

  reg                     ctx_scrub_s1;
  wire                    ctx_forward_hit_s1;
  wire [      OUTB_W-1:0] ctx_outcome_s1;
  wire [ MDK_BEATS_W-1:0] ctx_beats_s1;
  wire [MDK_WB_ROW_W-1:0] ctx_row_s1;
  wire [   MDK_SEQ_W-1:0] ctx_seq_s1;
  wire                    ctx_sample_s1;
  wire                    ctx_undetermined_s1;
  wire [     ENTRY_W-1:0] ctx_entry_s1;
  wire                    ctx_entry_open_s1;

  // stage 1: read issued
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctx_scrub_s1 <= 1'b0;
    else if (ctx_start) ctx_scrub_s1 <= ctx_scrub_go;
  end

  // a scrub finding or a flush step takes the slot as a read of its context
  // and leaves the record fields as they were
  mdk_greg #(
      .WIDTH(MDK_CTX_W + MDK_SEQ_W + 1),
      .RESET(0)
  ) u_stage1_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(ctx_start || ctx_flush_read),
      .reg_d (ctx_flush_read ? {1'b0, {MDK_SEQ_W{1'b0}}, ctx_flush_idx} : ctx_scrub_go ? {
        ctx_valid_s4 && ctx_ram_write_s4 && (ctx_forward_context == ctx_sweep_idx),
        {MDK_SEQ_W{1'b0}},
        1'b0,
        ctx_sweep_idx
      } : {
        ctx_valid_s4 && ctx_ram_write_s4 &&
            (ctx_forward_context == ctx_context_s0[MDK_SAMPLE_W-1:0]),
        ctx_seq_s0,
        ctx_context_s0
      }),
      .reg_q({ctx_forward_hit_s1, ctx_seq_s1, ctx_context_s1})
  );

  mdk_greg #(
      .WIDTH(OUTB_W + MDK_BEATS_W + MDK_WB_ROW_W),
      .RESET(0)
  ) u_stage1_rec (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(ctx_accept),
      .reg_d ({ctx_row_s0, ctx_beats_s0, ctx_outcome_s0}),
      .reg_q ({ctx_row_s1, ctx_beats_s1, ctx_outcome_s1})
  );

  // stage 2: entry as read, or as last written by the record ahead
  assign ctx_sample_s1 = !ctx_context_s1[MDK_SAMPLE_W];
  assign ctx_undetermined_s1 = ctx_context_s1 == CTX_UNDET;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctx_scrub_s2 <= 1'b0;
    else if (ctx_advance && ctx_valid_s1) ctx_scrub_s2 <= ctx_scrub_s1;
  end

  // a scrub step checks its entry a cycle after the read, when stage 1 never
  // holds a record, so the scrub and the record's own entry share one check
  assign ctx_entry_s1 = (ctx_scrub_check || (ctx_sample_s1 && !ctx_forward_hit_s1)) ?
      ctx_ram_read_data :
      ctx_sample_s1 ? ctx_forward_entry : ctx_undetermined_s1 ? ctx_undetermined_entry :
          ctx_quarantine_entry;

  mdk_ctx_check u_check (
      .check_entry(ctx_entry_s1),
      .check_bad  (ctx_entry_bad_s1),
      .check_open (ctx_entry_open_s1)
  );

  mdk_greg #(
      .WIDTH(2 + ENTRY_W + MDK_CTX_W + OUTB_W + MDK_BEATS_W + MDK_WB_ROW_W + MDK_SEQ_W),
      .RESET(0)
  ) u_stage2 (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en((ctx_advance && ctx_valid_s1) || ctx_flush_hold),
      .reg_d({
        ctx_entry_bad_s1,
        ctx_entry_open_s1,
        ctx_entry_s1,
        ctx_seq_s1,
        ctx_row_s1,
        ctx_beats_s1,
        ctx_outcome_s1,
        ctx_context_s1
      }),
      .reg_q({
        ctx_entry_bad_s2,
        ctx_entry_open_s2,
        ctx_entry_s2,
        ctx_seq_s2,
        ctx_row_s2,
        ctx_beats_s2,
        ctx_outcome_s2,
        ctx_context_s2
      })
  );

endmodule
