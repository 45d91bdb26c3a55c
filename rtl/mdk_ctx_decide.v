module mdk_ctx_decide (
    clk,
    rst_n,
    ctx_advance,
    ctx_valid_s2,
    ctx_decide,
    ctx_scrub_s2,
    ctx_context_s2,
    ctx_entry_s2,
    ctx_entry_bad_s2,
    ctx_entry_open_s2,
    ctx_beats_s2,
    ctx_outcome_s2,
    ctx_units,
    cnt_ctx_perr,
    ctx_quarantine_entry,
    ctx_head_base,
    ctx_head_parity,
    ctx_entry_bad_s3,
    ctx_corrupt_s3,
    ctx_quarantine,
    ctx_final_quarantine,
    ctx_release,
    ctx_write,
    ctx_close,
    ctx_open,
    ctx_full,
    ctx_final_fits,
    ctx_fit_entry,
    ctx_final_entry_new,
    ctx_entry_new,
    ctx_close_s4,
    ctx_quarantine_error_s4,
    ctx_write_s4,
    ctx_full_s4,
    ctx_ram_write_s4,
    ctx_scrub_s4,
    ctx_close_bad_s4,
    ctx_close_base_s4,
    ctx_close_fill_s4,
    ctx_close_records_s4,
    ctx_full_fill_s4,
    ctx_offset_s4,
    ctx_final_context_s4,
    ctx_outcome_s4,
    ctx_base_s4,
    ctx_records_s4
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_iface.vh"

  localparam integer OUTB_W = 8;
  localparam integer UNITS_W = MDK_FILL_W + 1;
  localparam integer BASE_PARITY_W = (MDK_CHUNK_BASE_W + 7) / 8;
  localparam integer ENTRY_W = MDK_CE_W + 1;

  localparam [MDK_CTX_W-1:0] CTX_UNDET = MDK_CTX_UNDET[MDK_CTX_W-1:0];
  localparam [MDK_CTX_W-1:0] CTX_QUAR = MDK_CTX_QUAR[MDK_CTX_W-1:0];
  localparam [ENTRY_W-1:0] ENTRY_CLOSED = {1'b0, {MDK_CE_PAR_W{1'b1}}, {MDK_CE_DATA_W{1'b0}}};

  input wire clk;
  input wire rst_n;

  // schedule
  input wire ctx_advance;
  input wire ctx_valid_s2;
  input wire ctx_decide;

  // stage 2 record and entry
  input wire ctx_scrub_s2;
  input wire [MDK_CTX_W-1:0] ctx_context_s2;
  input wire [ENTRY_W-1:0] ctx_entry_s2;
  input wire ctx_entry_bad_s2;
  input wire ctx_entry_open_s2;
  input wire [MDK_BEATS_W-1:0] ctx_beats_s2;
  input wire [OUTB_W-1:0] ctx_outcome_s2;
  input wire [UNITS_W-1:0] ctx_units;
  input wire cnt_ctx_perr;
  input wire [ENTRY_W-1:0] ctx_quarantine_entry;
  input wire [MDK_CHUNK_BASE_W-1:0] ctx_head_base;
  input wire [BASE_PARITY_W-1:0] ctx_head_parity;

  // decision in stage 3
  output reg ctx_entry_bad_s3;
  output reg ctx_corrupt_s3;
  output reg ctx_quarantine;
  output reg ctx_final_quarantine;
  output reg ctx_release;
  output reg ctx_write;
  output reg ctx_close;
  output reg ctx_open;
  output reg ctx_full;
  output reg ctx_final_fits;
  output wire [ENTRY_W-1:0] ctx_fit_entry;
  output wire [ENTRY_W-1:0] ctx_final_entry_new;
  output wire [ENTRY_W-1:0] ctx_entry_new;

  // actions for stages 4 to 6
  output reg ctx_close_s4;
  output reg ctx_quarantine_error_s4;
  output reg ctx_write_s4;
  output reg ctx_full_s4;
  output reg ctx_ram_write_s4;
  output reg ctx_scrub_s4;
  output wire ctx_close_bad_s4;
  output wire [MDK_CHUNK_BASE_W-1:0] ctx_close_base_s4;
  output wire [MDK_FILL_W-1:0] ctx_close_fill_s4;
  output wire [MDK_RECS_W-1:0] ctx_close_records_s4;
  output wire [UNITS_W-1:0] ctx_full_fill_s4;
  output wire [MDK_FILL_W-1:0] ctx_offset_s4;
  output wire [MDK_CTX_W-1:0] ctx_final_context_s4;
  output wire [OUTB_W-1:0] ctx_outcome_s4;
  output wire [MDK_CHUNK_BASE_W-1:0] ctx_base_s4;
  output wire [MDK_RECS_W-1:0] ctx_records_s4;

  `include "mdk_ctx_parity.vh"

  // decision in stage 2
  wire                        ctx_sample_s2;
  wire                        ctx_undetermined_s2;
  wire                        ctx_quarantine_context_s2;
  wire                        ctx_quarantine_s2;
  wire                        ctx_use_quarantine_s2;
  wire                        ctx_final_bad_s2;
  wire                        ctx_final_open_s2;
  wire                        ctx_final_fits_s2;
  wire                        ctx_final_full_s2;
  wire                        ctx_final_last_s2;
  wire [         UNITS_W-1:0] ctx_final_total_s2;
  wire [    MDK_CE_PAR_W-1:0] ctx_final_parity_s2;
  wire                        ctx_release_s2;
  wire                        ctx_write_s2;

  // stage 3
  reg                         ctx_final_bad;
  reg                         ctx_quarantine_error_s3;
  wire [         UNITS_W-1:0] ctx_final_total;
  wire [    MDK_CE_PAR_W-1:0] ctx_final_parity;
  wire [         ENTRY_W-1:0] ctx_final_entry;
  wire [MDK_CHUNK_BASE_W-1:0] ctx_final_base;
  wire [      MDK_FILL_W-1:0] ctx_final_fill;
  wire [      MDK_RECS_W-1:0] ctx_final_records;
  wire [   MDK_CE_DATA_W-1:0] ctx_open_data;
  wire [         ENTRY_W-1:0] ctx_open_entry;
  wire [       MDK_CTX_W-1:0] ctx_final_context;
  wire [          OUTB_W-1:0] ctx_outcome_final;

  // the chunk decision is made in stage 2, where the counter unit's check of
  // the record's row is already registered, and stage 3 holds it. stage 3
  // then drives the hold and the counter port from registers alone
  assign ctx_sample_s2 = !ctx_context_s2[MDK_SAMPLE_W];
  assign ctx_undetermined_s2 = ctx_context_s2 == CTX_UNDET;
  assign ctx_quarantine_context_s2 = !ctx_sample_s2 && !ctx_undetermined_s2;
  assign ctx_quarantine_s2 = !ctx_scrub_s2 && (ctx_entry_bad_s2 || cnt_ctx_perr);
  assign ctx_use_quarantine_s2 = ctx_quarantine_s2 && !ctx_quarantine_context_s2;

  // the entry that takes the record is chosen before its fit. the choice
  // rests only on registers and on the counter unit's check, which holds
  // through stage 3, so the same selection serves the new entries there
  assign ctx_final_entry = ctx_use_quarantine_s2 ? ctx_quarantine_entry : ctx_entry_s2;

  mdk_ctx_fit u_fit (
      .fit_entry(ctx_final_entry),
      .fit_beats(ctx_beats_s2),
      .fit_units(ctx_units),
      .fit_bad(ctx_final_bad_s2),
      .fit_total(ctx_final_total_s2),
      .fit_fits(ctx_final_fits_s2),
      .fit_full(ctx_final_full_s2),
      .fit_last(ctx_final_last_s2),
      .fit_parity(ctx_final_parity_s2),
      .fit_open(ctx_final_open_s2)
  );

  assign ctx_release_s2 = !ctx_scrub_s2 && !ctx_quarantine_s2 &&
      (ctx_outcome_s2[MDK_OUTCOME_W-1:0] == MDK_OUT_DROPPED);
  assign ctx_write_s2 = !ctx_scrub_s2 && !ctx_release_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_entry_bad_s3        <= 1'b0;
      ctx_corrupt_s3          <= 1'b0;
      ctx_quarantine          <= 1'b0;
      ctx_final_quarantine    <= 1'b0;
      ctx_final_bad           <= 1'b0;
      ctx_final_fits          <= 1'b0;
      ctx_quarantine_error_s3 <= 1'b0;
      ctx_release             <= 1'b0;
      ctx_write               <= 1'b0;
      ctx_close               <= 1'b0;
      ctx_open                <= 1'b0;
      ctx_full                <= 1'b0;
    end else if (ctx_advance && ctx_valid_s2) begin
      ctx_entry_bad_s3 <= ctx_entry_bad_s2;
      ctx_corrupt_s3 <= ctx_entry_bad_s2 && (ctx_sample_s2 || ctx_undetermined_s2) &&
          ctx_entry_open_s2;
      ctx_quarantine <= ctx_quarantine_s2;
      ctx_final_quarantine <= ctx_quarantine_s2 || ctx_quarantine_context_s2;
      ctx_final_bad <= ctx_final_bad_s2;
      ctx_final_fits <= ctx_final_fits_s2;
      ctx_quarantine_error_s3 <= ctx_use_quarantine_s2 && ctx_final_bad_s2;
      ctx_release <= ctx_release_s2;
      ctx_write <= ctx_write_s2;
      ctx_close <= ctx_write_s2 && ctx_final_open_s2 && (ctx_final_bad_s2 || !ctx_final_fits_s2);
      ctx_open <= ctx_write_s2 && !ctx_final_fits_s2;
      // a chunk whose record count reaches the limit closes as a full one
      ctx_full <= ctx_write_s2 && (ctx_final_fits_s2 ? ctx_final_full_s2 || ctx_final_last_s2 :
          ({{(UNITS_W - MDK_BEATS_W) {1'b0}}, ctx_beats_s2} == ctx_units));
    end
  end

  mdk_greg #(
      .WIDTH(UNITS_W + MDK_CE_PAR_W),
      .RESET(0)
  ) u_stage3 (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(ctx_advance && ctx_valid_s2),
      .reg_d({ctx_final_total_s2, ctx_final_parity_s2}),
      .reg_q({ctx_final_total, ctx_final_parity})
  );

  // stage 3 context and entries
  assign ctx_final_base = ctx_final_entry[MDK_CE_BASE+:MDK_CHUNK_BASE_W];
  assign ctx_final_fill = ctx_final_entry[MDK_CE_FILL+:MDK_FILL_W];
  assign ctx_final_records = ctx_final_entry[MDK_CE_RECS+:MDK_RECS_W];

  assign ctx_fit_entry = {
    1'b1,
    ctx_final_parity,
    ctx_final_entry[MDK_CE_ERROR],
    1'b1,
    ctx_final_records + 1'b1,
    ctx_final_total[MDK_FILL_W-1:0],
    ctx_final_base
  };

  // the base sits in the low bytes of the entry, so its parity bits come
  // straight from the prefetch row and only the other fields get new parity
  assign ctx_open_data = {
    1'b0,
    1'b1,
    {{(MDK_RECS_W - 1) {1'b0}}, 1'b1},
    {{(MDK_FILL_W - MDK_BEATS_W) {1'b0}}, ctx_beats_s2},
    {MDK_CHUNK_BASE_W{1'b0}}
  };
  assign ctx_open_entry = {
    1'b1,
    entry_parity(ctx_open_data) ^ {{(MDK_CE_PAR_W - BASE_PARITY_W) {1'b0}}, ~ctx_head_parity},
    ctx_open_data[MDK_CE_DATA_W-1:MDK_CHUNK_BASE_W],
    ctx_head_base
  };

  assign ctx_final_entry_new = !ctx_write ? ctx_final_entry : ctx_full ? ENTRY_CLOSED :
      ctx_final_fits ? ctx_fit_entry : ctx_open_entry;
  assign ctx_entry_new = ctx_entry_bad_s3 ? ENTRY_CLOSED : !ctx_final_quarantine ?
      ctx_final_entry_new : ctx_entry_s2;

  assign ctx_final_context = ctx_final_quarantine ? CTX_QUAR : ctx_context_s2;
  assign ctx_outcome_final = ctx_quarantine ?
      {1'b1, ctx_outcome_s2[OUTB_W-2:MDK_OUTCOME_W], MDK_OUT_QUARANTINED} : ctx_outcome_s2;

  // actions for stages 4 to 6
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_close_s4 <= 1'b0;
      ctx_quarantine_error_s4 <= 1'b0;
      ctx_write_s4 <= 1'b0;
      ctx_full_s4 <= 1'b0;
      ctx_ram_write_s4 <= 1'b0;
      ctx_scrub_s4 <= 1'b0;
    end else if (ctx_decide) begin
      ctx_close_s4 <= ctx_close;
      ctx_quarantine_error_s4 <= ctx_quarantine_error_s3;
      ctx_write_s4 <= ctx_write;
      ctx_full_s4 <= ctx_full;
      ctx_ram_write_s4 <= ctx_sample_s2;
      ctx_scrub_s4 <= ctx_scrub_s2;
    end
  end

  mdk_greg #(
      .WIDTH(1 + 2 * MDK_CHUNK_BASE_W + 2 * MDK_FILL_W + 2 * MDK_RECS_W + UNITS_W + MDK_CTX_W +
             OUTB_W),
      .RESET(0)
  ) u_stage4 (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(ctx_decide),
      .reg_d({
        ctx_final_bad,
        ctx_final_base,
        ctx_final_fill,
        ctx_final_records,
        ctx_final_fits ? ctx_final_total : {{(UNITS_W - MDK_BEATS_W) {1'b0}}, ctx_beats_s2},
        ctx_final_fits ? ctx_final_fill : {MDK_FILL_W{1'b0}},
        ctx_final_context,
        ctx_outcome_final,
        ctx_final_fits ? ctx_final_base : ctx_head_base,
        ctx_final_fits ? ctx_final_records + 1'b1 : {{(MDK_RECS_W - 1) {1'b0}}, 1'b1}
      }),
      .reg_q({
        ctx_close_bad_s4,
        ctx_close_base_s4,
        ctx_close_fill_s4,
        ctx_close_records_s4,
        ctx_full_fill_s4,
        ctx_offset_s4,
        ctx_final_context_s4,
        ctx_outcome_s4,
        ctx_base_s4,
        ctx_records_s4
      })
  );

endmodule
