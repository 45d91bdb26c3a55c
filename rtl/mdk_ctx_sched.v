module mdk_ctx_sched (
    clk,
    rst_n,
    csr_scrub_tick,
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
    act_cmt_ss_key,
    act_cmt_seq,
    ctx_cnt_inc_pass,
    ctx_cnt_inc_fail,
    ctx_cnt_inc_one_mm,
    ctx_cnt_inc_trim,
    ctx_cnt_q30,
    ctx_cnt_yield,
    ctx_cnt_ss_valid,
    ctx_cnt_ss_key,
    cnt_ctx_stall,
    cnt_sweep_done,
    ctx_flush_busy,
    ctx_flush_admit,
    ctx_cmd_full,
    ctx_open,
    ctx_head_valid,
    ctx_corrupt_s3,
    ctx_close_s4,
    ctx_scrub_s4,
    ctx_full_s4,
    ctx_ram_write_s4,
    ctx_forward_context,
    ctx_context_s1,
    ctx_entry_bad_s1,
    ctx_scrub_s2,
    ctx_context_s0,
    ctx_outcome_s0,
    ctx_beats_s0,
    ctx_row_s0,
    ctx_seq_s0,
    ctx_valid_s0,
    ctx_valid_s1,
    ctx_valid_s2,
    ctx_valid_s3,
    ctx_valid_s4,
    ctx_valid_s5,
    ctx_valid_s6,
    ctx_phase,
    ctx_hold,
    ctx_advance,
    ctx_accept,
    ctx_start,
    ctx_sweep_idx,
    ctx_sweep_done,
    ctx_scrub_phase,
    ctx_scrub_read,
    ctx_scrub_check,
    ctx_scrub_go
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"

  localparam integer HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam integer OUTB_W = 8;

  localparam [MDK_SAMPLE_W-1:0] LAST_SAMPLE = {MDK_SAMPLE_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire csr_scrub_tick;

  // commit request
  input wire act_cmt_valid;
  output wire ctx_cmt_ready;
  input wire [MDK_CTX_W-1:0] act_cmt_ctx;
  input wire [OUTB_W-1:0] act_cmt_outcome;
  input wire [MDK_BEATS_W-1:0] act_cmt_beats;
  input wire [MDK_WB_ROW_W-1:0] act_cmt_row;
  input wire act_cmt_inc_pass;
  input wire act_cmt_inc_fail;
  input wire act_cmt_inc_one_mm;
  input wire act_cmt_inc_trim;
  input wire [MDK_POS_W-1:0] act_cmt_q30;
  input wire [MDK_POS_W-1:0] act_cmt_yield;
  input wire act_cmt_ss_valid;
  input wire [HALVES_W-1:0] act_cmt_ss_key;
  input wire [MDK_SEQ_W-1:0] act_cmt_seq;

  // counter fields of the request
  output wire ctx_cnt_inc_pass;
  output wire ctx_cnt_inc_fail;
  output wire ctx_cnt_inc_one_mm;
  output wire ctx_cnt_inc_trim;
  output wire [MDK_POS_W-1:0] ctx_cnt_q30;
  output wire [MDK_POS_W-1:0] ctx_cnt_yield;
  output wire ctx_cnt_ss_valid;
  output wire [HALVES_W-1:0] ctx_cnt_ss_key;
  input wire cnt_ctx_stall;
  input wire cnt_sweep_done;

  // stage, flush and queue state
  input wire ctx_flush_busy;
  input wire ctx_flush_admit;
  input wire ctx_cmd_full;
  input wire ctx_open;
  input wire ctx_head_valid;
  input wire ctx_corrupt_s3;
  input wire ctx_close_s4;
  input wire ctx_scrub_s4;
  input wire ctx_full_s4;
  input wire ctx_ram_write_s4;
  input wire [MDK_SAMPLE_W-1:0] ctx_forward_context;
  input wire [MDK_CTX_W-1:0] ctx_context_s1;
  input wire ctx_entry_bad_s1;
  input wire ctx_scrub_s2;

  // request register
  output wire [MDK_CTX_W-1:0] ctx_context_s0;
  output wire [OUTB_W-1:0] ctx_outcome_s0;
  output wire [MDK_BEATS_W-1:0] ctx_beats_s0;
  output wire [MDK_WB_ROW_W-1:0] ctx_row_s0;
  output wire [MDK_SEQ_W-1:0] ctx_seq_s0;

  // schedule
  output reg ctx_valid_s0;
  output reg ctx_valid_s1;
  output reg ctx_valid_s2;
  output reg ctx_valid_s3;
  output reg ctx_valid_s4;
  output reg ctx_valid_s5;
  output reg ctx_valid_s6;
  output reg [1:0] ctx_phase;
  output wire ctx_hold;
  output wire ctx_advance;
  output wire ctx_accept;
  output wire ctx_start;

  // reset sweep and patrol scrub
  output reg [MDK_SAMPLE_W-1:0] ctx_sweep_idx;
  output reg ctx_sweep_done;
  output wire ctx_scrub_phase;
  output wire ctx_scrub_read;
  output reg ctx_scrub_check;
  output wire ctx_scrub_go;

  wire ctx_take;
  wire ctx_slot_free;
  reg  ctx_cnt_swept;
  reg  ctx_cnt_stall_registered;
  reg  ctx_scrub_step;
  reg  ctx_scrub_found;
  wire ctx_scrub_slot;
  wire ctx_scrub_pending;
  wire ctx_scrub_skip;
  wire ctx_scrub_bad;

  // records start only in phase 0 of a four-cycle slot. the context read takes
  // phase 0 and the write-back of the record decided just before takes phase
  // 2, so a stall anywhere freezes the whole schedule and keeps that order.
  // only the record one slot ahead can still owe its write-back when a read
  // starts, and only its entry is forwarded. older entries come from the RAM
  // so that an upset there is always seen
  assign ctx_advance = !ctx_hold;
  assign ctx_slot_free = ctx_sweep_done && ctx_cnt_swept && (ctx_phase == 2'd0) &&
      !(ctx_valid_s4 && ctx_close_s4 && ctx_cmd_full);
  assign ctx_accept = ctx_valid_s0 && ctx_slot_free && !ctx_scrub_found && ctx_flush_admit;
  assign ctx_start = ctx_accept || ctx_scrub_go;

  // the request waits in its own register, so no port of the counter unit or
  // of the commit handshake follows an input through logic. a request taken
  // before a chunk flush starts is still committed ahead of it
  assign ctx_cmt_ready = ctx_sweep_done && ctx_cnt_swept && !ctx_flush_busy &&
      (!ctx_valid_s0 || ctx_accept);
  assign ctx_take = act_cmt_valid && ctx_cmt_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_s0 <= 1'b0;
      ctx_cnt_swept <= 1'b0;
      ctx_cnt_stall_registered <= 1'b1;
    end else begin
      if (ctx_take) ctx_valid_s0 <= 1'b1;
      else if (ctx_accept) ctx_valid_s0 <= 1'b0;
      ctx_cnt_swept <= cnt_sweep_done;
      ctx_cnt_stall_registered <= cnt_ctx_stall;
    end
  end

  mdk_greg #(
      .WIDTH(MDK_CTX_W + OUTB_W + MDK_BEATS_W + MDK_WB_ROW_W + 4 + 2 * MDK_POS_W + 1 + HALVES_W +
             MDK_SEQ_W),
      .RESET(0)
  ) u_stage0 (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(ctx_take),
      .reg_d({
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
        act_cmt_ss_key,
        act_cmt_seq
      }),
      .reg_q({
        ctx_context_s0,
        ctx_outcome_s0,
        ctx_beats_s0,
        ctx_row_s0,
        ctx_cnt_inc_pass,
        ctx_cnt_inc_fail,
        ctx_cnt_inc_one_mm,
        ctx_cnt_inc_trim,
        ctx_cnt_q30,
        ctx_cnt_yield,
        ctx_cnt_ss_valid,
        ctx_cnt_ss_key,
        ctx_seq_s0
      })
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_phase <= 2'd0;
      ctx_valid_s1 <= 1'b0;
      ctx_valid_s2 <= 1'b0;
      ctx_valid_s3 <= 1'b0;
      ctx_valid_s4 <= 1'b0;
      ctx_valid_s5 <= 1'b0;
      ctx_valid_s6 <= 1'b0;
    end else if (ctx_advance) begin
      ctx_phase <= ctx_phase + 1'b1;
      ctx_valid_s1 <= ctx_start;
      ctx_valid_s2 <= ctx_valid_s1;
      ctx_valid_s3 <= ctx_valid_s2;
      ctx_valid_s4 <= ctx_valid_s3;
      ctx_valid_s5 <= ctx_valid_s4;
      ctx_valid_s6 <= ctx_valid_s5;
    end
  end

  // reset sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_sweep_idx  <= {MDK_SAMPLE_W{1'b0}};
      ctx_sweep_done <= 1'b0;
    end else if (!ctx_sweep_done) begin
      ctx_sweep_idx  <= ctx_sweep_idx + 1'b1;
      ctx_sweep_done <= ctx_sweep_idx == LAST_SAMPLE;
    end else if (ctx_scrub_skip || (ctx_scrub_check && !ctx_scrub_bad) || ctx_scrub_go) begin
      ctx_sweep_idx <= ctx_sweep_idx + 1'b1;
    end
  end

  // patrol scrub
  // the sweep index goes on as the scrub index. a step reads its entry in phase
  // 1, when the RAM is free and no record waits for its read data. an entry
  // that the record one slot ahead or the record in stage 1 is still to write
  // back is skipped, because its stored copy is about to be replaced
  assign ctx_scrub_phase = ctx_sweep_done && ctx_scrub_step && !ctx_scrub_check &&
      !ctx_scrub_found && !ctx_flush_busy && (ctx_phase == 2'd1);
  assign ctx_scrub_slot = ctx_scrub_phase && (ctx_advance || !ctx_valid_s1);
  assign ctx_scrub_pending = (ctx_valid_s5 && ctx_ram_write_s4 &&
      ctx_forward_context == ctx_sweep_idx) ||
      (ctx_valid_s1 && !ctx_context_s1[MDK_SAMPLE_W] &&
          ctx_context_s1[MDK_SAMPLE_W-1:0] == ctx_sweep_idx);
  assign ctx_scrub_read = ctx_scrub_slot && !ctx_scrub_pending;
  assign ctx_scrub_skip = ctx_scrub_slot && ctx_scrub_pending;
  assign ctx_scrub_bad = ctx_entry_bad_s1;

  // a bad entry takes the next commit slot as a read of that context, so it
  // is closed and logged in order with the records around it
  assign ctx_scrub_go = ctx_scrub_found && ctx_slot_free && !ctx_flush_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_scrub_step  <= 1'b0;
      ctx_scrub_check <= 1'b0;
      ctx_scrub_found <= 1'b0;
    end else begin
      if (csr_scrub_tick) ctx_scrub_step <= 1'b1;
      else if (ctx_scrub_slot) ctx_scrub_step <= 1'b0;
      ctx_scrub_check <= ctx_scrub_read;
      if (ctx_flush_busy || ctx_scrub_go) ctx_scrub_found <= 1'b0;
      else if (ctx_scrub_check && ctx_scrub_bad) ctx_scrub_found <= 1'b1;
    end
  end

  // schedule hold
  assign ctx_hold = (ctx_valid_s3 &&
      ((ctx_open && !ctx_head_valid) || (ctx_cnt_stall_registered && !ctx_scrub_s2) ||
      (ctx_corrupt_s3 && ctx_cmd_full))) ||
      (ctx_valid_s4 && ctx_close_s4 && ctx_cmd_full) ||
      (ctx_valid_s5 && !ctx_scrub_s4 && ctx_cmd_full) ||
      (ctx_valid_s6 && ctx_full_s4 && ctx_cmd_full);

endmodule
