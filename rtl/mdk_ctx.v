module mdk_ctx (
    clk,
    rst_n,
    csr_run,
    csr_chunk_size,
    csr_free_base,
    csr_free_log2,
    csr_free_prod,
    csr_cmd_flush,
    csr_cmd_resume,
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
    ctx_cnt_valid,
    ctx_cnt_ctx,
    ctx_cnt_inc_pass,
    ctx_cnt_inc_fail,
    ctx_cnt_inc_one_mm,
    ctx_cnt_inc_trim,
    ctx_cnt_q30,
    ctx_cnt_yield,
    ctx_cnt_ss_valid,
    ctx_cnt_ss_key,
    ctx_cnt_seq,
    ctx_cnt_hold,
    ctx_cnt_quar,
    cnt_ctx_perr,
    cnt_ctx_stall,
    cnt_sweep_done,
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
    ctx_cmd_seq,
    ctx_rd_valid,
    axw_rd_ready,
    ctx_rd_addr,
    ctx_rd_len,
    axw_rdat_valid,
    axw_rdat_data,
    axw_rdat_last,
    axw_rdat_err,
    ctx_evt_valid,
    rng_ctx_evt_ready,
    ctx_evt_entry,
    ctx_free_cons,
    ctx_flush_busy,
    ctx_pf_stopped,
    ctx_rec_delivered,
    ctx_rec_dropped,
    ctx_rec_quarantined,
    ctx_err_valid,
    ctx_err_src,
    ctx_err_index,
    ctx_err_seq,
    ctx_idle,
    ctx_quiet,
    ctx_sweep_done
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"
  `include "mdk_iface.vh"

  localparam integer HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam integer OUTB_W = 8;
  localparam integer CTX16_W = 16;
  localparam integer UNITS_W = MDK_FILL_W + 1;
  localparam integer BASE_PAR_W = (MDK_CHUNK_BASE_W + 7) / 8;
  localparam integer OPEN_CNT_W = MDK_CTX_W + 1;
  localparam integer CHUNK_OFFSET_W = 12;
  localparam integer UNIT_SHIFT = 5;
  localparam integer ENTRY_W = MDK_CE_W + 1;

  localparam [MDK_CTX_W-1:0] CTX_UNDET = MDK_CTX_UNDET[MDK_CTX_W-1:0];
  localparam [MDK_CTX_W-1:0] CTX_QUAR = MDK_CTX_QUAR[MDK_CTX_W-1:0];
  localparam [MDK_SAMPLE_W-1:0] LAST_SAMPLE = {MDK_SAMPLE_W{1'b1}};
  localparam [ENTRY_W-1:0] ENTRY_CLOSED = {1'b0, {MDK_CE_PAR_W{1'b1}}, {MDK_CE_DATA_W{1'b0}}};

  // The 68-bit entry fills two 34-bit columns exactly, so the context RAM
  // takes narrow macros in both builds at the cost of a wider row select.
  localparam [8*24-1:0] CTX_MACRO = "fakeram7_256x34";

  input wire clk;
  input wire rst_n;

  // configuration and commands
  input wire csr_run;
  input wire [MDK_CHUNK_SIZE_W-1:0] csr_chunk_size;
  input wire [MDK_ADDR_W-1:0] csr_free_base;
  input wire [MDK_RING_LOG2_W-1:0] csr_free_log2;
  input wire [MDK_RING_IDX_W-1:0] csr_free_prod;
  input wire csr_cmd_flush;
  input wire csr_cmd_resume;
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

  // shared schedule with the counters
  output wire ctx_cnt_valid;
  output wire [MDK_CTX_W-1:0] ctx_cnt_ctx;
  output wire ctx_cnt_inc_pass;
  output wire ctx_cnt_inc_fail;
  output wire ctx_cnt_inc_one_mm;
  output wire ctx_cnt_inc_trim;
  output wire [MDK_POS_W-1:0] ctx_cnt_q30;
  output wire [MDK_POS_W-1:0] ctx_cnt_yield;
  output wire ctx_cnt_ss_valid;
  output wire [HALVES_W-1:0] ctx_cnt_ss_key;
  output wire [MDK_SEQ_W-1:0] ctx_cnt_seq;
  output wire ctx_cnt_hold;
  output wire ctx_cnt_quar;
  input wire cnt_ctx_perr;
  input wire cnt_ctx_stall;
  input wire cnt_sweep_done;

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

  // free ring reads
  output wire ctx_rd_valid;
  input wire axw_rd_ready;
  output wire [MDK_ADDR_W-1:0] ctx_rd_addr;
  output wire [7:0] ctx_rd_len;
  input wire axw_rdat_valid;
  input wire [MDK_DATA_W-1:0] axw_rdat_data;
  input wire axw_rdat_last;
  input wire axw_rdat_err;

  // events
  output wire ctx_evt_valid;
  input wire rng_ctx_evt_ready;
  output wire [MDK_RING_ENTRY_W-1:0] ctx_evt_entry;

  // status and errors
  output wire [MDK_RING_IDX_W-1:0] ctx_free_cons;
  output wire ctx_flush_busy;
  output wire ctx_pf_stopped;
  output reg ctx_rec_delivered;
  output reg ctx_rec_dropped;
  output reg ctx_rec_quarantined;
  output reg ctx_err_valid;
  output reg [MDK_ERR_SRC_W-1:0] ctx_err_src;
  output reg [MDK_ERR_INDEX_W-1:0] ctx_err_index;
  output reg [MDK_SEQ_W-1:0] ctx_err_seq;
  output wire ctx_idle;
  output wire ctx_quiet;
  output reg ctx_sweep_done;

  // commit request register
  reg                         ctx_v0;
  wire                        ctx_take;
  wire [       MDK_CTX_W-1:0] ctx_c_s0;
  wire [          OUTB_W-1:0] ctx_outcome_s0;
  wire [     MDK_BEATS_W-1:0] ctx_beats_s0;
  wire [    MDK_WB_ROW_W-1:0] ctx_row_s0;
  wire [       MDK_SEQ_W-1:0] ctx_seq_s0;
  wire                        ctx_sample_s0;

  // counter unit state, registered at the port
  reg                         ctx_cnt_swept;
  reg                         ctx_cnt_stall_q;

  // schedule
  reg  [                 1:0] ctx_ph;
  wire                        ctx_hold;
  wire                        ctx_adv;
  wire                        ctx_accept;
  wire                        ctx_slot_free;
  wire                        ctx_start;
  reg                         ctx_v1;
  reg                         ctx_v2;
  reg                         ctx_v3;
  reg                         ctx_v4;
  reg                         ctx_v5;
  reg                         ctx_v6;
  reg  [    MDK_SAMPLE_W-1:0] ctx_sweep_idx;

  // patrol scrub
  reg                         ctx_scrub_step;
  reg                         ctx_scrub_chk;
  reg                         ctx_scrub_found;
  wire                        ctx_scrub_phase;
  wire                        ctx_scrub_slot;
  wire                        ctx_scrub_pending;
  wire                        ctx_scrub_read;
  wire                        ctx_scrub_skip;
  wire                        ctx_scrub_bad;
  wire                        ctx_scrub_go;
  reg                         ctx_scrub_s1;
  reg                         ctx_scrub_s2;
  wire                        ctx_scrub_s4;
  wire [         UNITS_W-1:0] ctx_units;

  // record through the read stages
  wire [       MDK_CTX_W-1:0] ctx_c_s1;
  wire [          OUTB_W-1:0] ctx_outcome_s1;
  wire [     MDK_BEATS_W-1:0] ctx_beats_s1;
  wire [    MDK_WB_ROW_W-1:0] ctx_row_s1;
  wire [       MDK_SEQ_W-1:0] ctx_seq_s1;
  wire                        ctx_fwd_hit_s1;
  wire [       MDK_CTX_W-1:0] ctx_c_s2;
  wire [          OUTB_W-1:0] ctx_outcome_s2;
  wire [     MDK_BEATS_W-1:0] ctx_beats_s2;
  wire [    MDK_WB_ROW_W-1:0] ctx_row_s2;
  wire [       MDK_SEQ_W-1:0] ctx_seq_s2;
  wire [         ENTRY_W-1:0] ctx_entry_c_s2;
  wire [         ENTRY_W-1:0] ctx_ram_rdata;
  wire                        ctx_sample_s1;
  wire                        ctx_undet_s1;
  wire [         ENTRY_W-1:0] ctx_entry_c_s1;
  wire                        ctx_bad_c_s1;
  wire                        ctx_open_c_s1;
  wire                        ctx_bad_c_s2;
  wire                        ctx_open_c_s2;

  // chunk decision
  wire                        ctx_sample_s2;
  wire                        ctx_undet_s2;
  wire                        ctx_bad_c_s3;
  wire                        ctx_corrupt_s3;
  wire                        ctx_quarantine;
  wire                        ctx_final_q;
  wire                        ctx_release;
  wire                        ctx_write;
  wire                        ctx_close;
  wire                        ctx_open;
  wire                        ctx_full;
  // the fit is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        ctx_f_fits;
  wire [         ENTRY_W-1:0] ctx_fit_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         ENTRY_W-1:0] ctx_f_new;
  wire [         ENTRY_W-1:0] ctx_c_new;
  wire [      MDK_ADDR_W-1:0] ctx_wr_addr_s5;
  wire                        ctx_decide;

  // pending write-back and forwarding
  wire [    MDK_SAMPLE_W-1:0] ctx_fwd_ctx;
  wire [         ENTRY_W-1:0] ctx_fwd_entry;
  wire [         ENTRY_W-1:0] ctx_undet_entry;
  wire [         ENTRY_W-1:0] ctx_quar_entry;

  // commands after the decision
  wire                        ctx_close_s4;
  wire                        ctx_close_bad_s4;
  wire                        ctx_q_err_s4;
  wire                        ctx_write_s4;
  wire [      MDK_FILL_W-1:0] ctx_offset_s4;
  wire [       MDK_CTX_W-1:0] ctx_final_s4;
  wire [          OUTB_W-1:0] ctx_outcome_s4;
  wire                        ctx_full_s4;
  wire [MDK_CHUNK_BASE_W-1:0] ctx_base_s4;
  wire [      MDK_RECS_W-1:0] ctx_recs_s4;
  wire                        ctx_ram_wr_s4;
  wire [MDK_CHUNK_BASE_W-1:0] ctx_close_base_s4;
  wire [      MDK_FILL_W-1:0] ctx_close_fill_s4;
  wire [      MDK_RECS_W-1:0] ctx_close_recs_s4;
  // the push strobe is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        ctx_cmd_push;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        ctx_cmd_full;
  wire                        ctx_cmd_empty;
  wire                        ctx_ram_write;

  // open chunks
  reg  [      OPEN_CNT_W-1:0] ctx_open_count;
  wire [      OPEN_CNT_W-1:0] ctx_open_up;
  wire [      OPEN_CNT_W-1:0] ctx_open_down;

  // errors
  wire                        ctx_cm_err;
  wire                        ctx_fl_err;
  wire [ MDK_ERR_INDEX_W-1:0] ctx_cm_err_index;

  // chunk flush
  wire                        ctx_fl_admit;
  wire [       MDK_CTX_W-1:0] ctx_fl_idx;
  wire                        ctx_fl_read;
  wire                        ctx_fl_hold;
  wire                        ctx_fl_bad;
  wire                        ctx_fl_open;
  wire                        ctx_fl_ram_read;
  wire                        ctx_fl_ram_write;
  wire                        ctx_fl_close;
  wire                        ctx_fl_push_close;
  wire                        ctx_fl_return;

  // prefetch
  wire                        ctx_pf_need;
  wire                        ctx_head_valid;
  wire [MDK_CHUNK_BASE_W-1:0] ctx_head_base;
  wire [      BASE_PAR_W-1:0] ctx_head_par;
  wire                        ctx_head_pop;
  wire                        ctx_pf_err_valid;
  wire                        ctx_pf_err_taken;
  wire [   MDK_ERR_SRC_W-1:0] ctx_pf_err_src;
  wire [ MDK_ERR_INDEX_W-1:0] ctx_pf_err_index;
  wire                        ctx_pf_empty;
  wire                        ctx_pf_reads_idle;

  assign ctx_units = (csr_chunk_size == MDK_CHUNK_4K) ? 12'd128 :
      (csr_chunk_size == MDK_CHUNK_16K) ? 12'd512 : 12'd2048;

  // Records start only in phase 0 of a four-cycle slot. The context read takes
  // phase 0 and the write-back of the record decided just before takes phase
  // 2, so a stall anywhere freezes the whole schedule and keeps that order.
  // Only the record one slot ahead can still owe its write-back when a read
  // starts, and only its entry is forwarded. Older entries come from the RAM
  // so that an upset there is always seen.
  assign ctx_adv = !ctx_hold;
  assign ctx_slot_free = ctx_sweep_done && ctx_cnt_swept && (ctx_ph == 2'd0) &&
      !(ctx_v4 && ctx_close_s4 && ctx_cmd_full);
  assign ctx_accept = ctx_v0 && ctx_slot_free && !ctx_scrub_found && ctx_fl_admit;
  assign ctx_start = ctx_accept || ctx_scrub_go;

  // The request waits in its own register, so no port of the counter unit or
  // of the commit handshake follows an input through logic. A request taken
  // before a chunk flush starts is still committed ahead of it.
  assign ctx_cmt_ready = ctx_sweep_done && ctx_cnt_swept && !ctx_flush_busy &&
      (!ctx_v0 || ctx_accept);
  assign ctx_take = act_cmt_valid && ctx_cmt_ready;
  assign ctx_sample_s0 = !ctx_c_s0[MDK_SAMPLE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_v0 <= 1'b0;
      ctx_cnt_swept <= 1'b0;
      ctx_cnt_stall_q <= 1'b1;
    end else begin
      if (ctx_take) ctx_v0 <= 1'b1;
      else if (ctx_accept) ctx_v0 <= 1'b0;
      ctx_cnt_swept   <= cnt_sweep_done;
      ctx_cnt_stall_q <= cnt_ctx_stall;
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
        ctx_c_s0,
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
      ctx_ph <= 2'd0;
      ctx_v1 <= 1'b0;
      ctx_v2 <= 1'b0;
      ctx_v3 <= 1'b0;
      ctx_v4 <= 1'b0;
      ctx_v5 <= 1'b0;
      ctx_v6 <= 1'b0;
    end else if (ctx_adv) begin
      ctx_ph <= ctx_ph + 1'b1;
      ctx_v1 <= ctx_start;
      ctx_v2 <= ctx_v1;
      ctx_v3 <= ctx_v2;
      ctx_v4 <= ctx_v3;
      ctx_v5 <= ctx_v4;
      ctx_v6 <= ctx_v5;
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
    end else if (ctx_scrub_skip || (ctx_scrub_chk && !ctx_scrub_bad) || ctx_scrub_go) begin
      ctx_sweep_idx <= ctx_sweep_idx + 1'b1;
    end
  end

  // Patrol scrub. The sweep index goes on as the scrub index. A step reads
  // its entry in phase 1, when the RAM is free and no record waits for its
  // read data. An entry that the record one slot ahead or the record in
  // stage 1 is still to write back is skipped, because its stored copy is
  // about to be replaced.
  assign ctx_scrub_phase = ctx_sweep_done && ctx_scrub_step && !ctx_scrub_chk &&
      !ctx_scrub_found && !ctx_flush_busy && (ctx_ph == 2'd1);
  assign ctx_scrub_slot = ctx_scrub_phase && (ctx_adv || !ctx_v1);
  assign ctx_scrub_pending = (ctx_v5 && ctx_ram_wr_s4 && ctx_fwd_ctx == ctx_sweep_idx) ||
      (ctx_v1 && ctx_sample_s1 && ctx_c_s1[MDK_SAMPLE_W-1:0] == ctx_sweep_idx);
  assign ctx_scrub_read = ctx_scrub_slot && !ctx_scrub_pending;
  assign ctx_scrub_skip = ctx_scrub_slot && ctx_scrub_pending;
  assign ctx_scrub_bad = ctx_bad_c_s1;

  // A bad entry takes the next commit slot as a read of that context, so it
  // is closed and logged in order with the records around it.
  assign ctx_scrub_go = ctx_scrub_found && ctx_slot_free && !ctx_flush_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_scrub_step  <= 1'b0;
      ctx_scrub_chk   <= 1'b0;
      ctx_scrub_found <= 1'b0;
    end else begin
      if (csr_scrub_tick) ctx_scrub_step <= 1'b1;
      else if (ctx_scrub_slot) ctx_scrub_step <= 1'b0;
      ctx_scrub_chk <= ctx_scrub_read;
      if (ctx_flush_busy || ctx_scrub_go) ctx_scrub_found <= 1'b0;
      else if (ctx_scrub_chk && ctx_scrub_bad) ctx_scrub_found <= 1'b1;
    end
  end

  // Context RAM. The address fans out to every macro of the tiling, so the
  // hold is kept off it. The write-back does not wait for the hold, because
  // phase 2 belongs to it alone and its entry stays put until the next
  // decision, so a held slot writes the same entry again. The scrub address
  // is driven through phase 1 and only its enable waits for the hold.
  assign ctx_ram_write = ctx_v6 && ctx_ram_wr_s4;

  mdk_ram_sp #(
      .WIDTH (ENTRY_W),
      .DEPTH (MDK_SAMPLES),
      .ADDR_W(MDK_SAMPLE_W),
      .MACRO (CTX_MACRO)
  ) u_entries (
      .clk(clk),
      .ram_ce(!ctx_sweep_done || (ctx_accept && ctx_sample_s0) || ctx_scrub_go ||
              ctx_scrub_read || ctx_ram_write || ctx_fl_ram_read || ctx_fl_ram_write),
      .ram_we(!ctx_sweep_done || ctx_ram_write || ctx_fl_ram_write),
      .ram_addr (!ctx_sweep_done ? ctx_sweep_idx : ctx_ram_write ? ctx_fwd_ctx :
          (ctx_fl_ram_read || ctx_fl_ram_write) ? ctx_fl_idx[MDK_SAMPLE_W-1:0] :
          (ctx_scrub_go || ctx_scrub_phase) ? ctx_sweep_idx : ctx_c_s0[MDK_SAMPLE_W-1:0]),
      .ram_wdata((!ctx_sweep_done || ctx_fl_ram_write) ? ENTRY_CLOSED : ctx_fwd_entry),
      .ram_rdata(ctx_ram_rdata)
  );

  // Stage 1: read issued. The stage registers below hold data that is used
  // only under the stage's valid bit, so they have no reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctx_scrub_s1 <= 1'b0;
    else if (ctx_start) ctx_scrub_s1 <= ctx_scrub_go;
  end

  // A scrub finding or a flush step takes the slot as a read of its context
  // and leaves the record fields as they were.
  mdk_greg #(
      .WIDTH(MDK_CTX_W + MDK_SEQ_W + 1),
      .RESET(0)
  ) u_stage1_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(ctx_start || ctx_fl_read),
      .reg_d (ctx_fl_read ? {1'b0, {MDK_SEQ_W{1'b0}}, ctx_fl_idx} : ctx_scrub_go ? {
        ctx_v4 && ctx_ram_wr_s4 && (ctx_fwd_ctx == ctx_sweep_idx),
        {MDK_SEQ_W{1'b0}},
        1'b0,
        ctx_sweep_idx
      } : {
        ctx_v4 && ctx_ram_wr_s4 && (ctx_fwd_ctx == ctx_c_s0[MDK_SAMPLE_W-1:0]),
        ctx_seq_s0,
        ctx_c_s0
      }),
      .reg_q({ctx_fwd_hit_s1, ctx_seq_s1, ctx_c_s1})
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
  assign ctx_sample_s1 = !ctx_c_s1[MDK_SAMPLE_W];
  assign ctx_undet_s1  = ctx_c_s1 == CTX_UNDET;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctx_scrub_s2 <= 1'b0;
    else if (ctx_adv && ctx_v1) ctx_scrub_s2 <= ctx_scrub_s1;
  end

  // A scrub step checks its entry a cycle after the read, when stage 1 never
  // holds a record, so the scrub and the record's own entry share one check.
  assign ctx_entry_c_s1 = (ctx_scrub_chk || (ctx_sample_s1 && !ctx_fwd_hit_s1)) ? ctx_ram_rdata :
      ctx_sample_s1 ? ctx_fwd_entry : ctx_undet_s1 ? ctx_undet_entry : ctx_quar_entry;

  mdk_ctx_check u_check (
      .check_entry(ctx_entry_c_s1),
      .check_bad  (ctx_bad_c_s1),
      .check_open (ctx_open_c_s1)
  );

  mdk_greg #(
      .WIDTH(2 + ENTRY_W + MDK_CTX_W + OUTB_W + MDK_BEATS_W + MDK_WB_ROW_W + MDK_SEQ_W),
      .RESET(0)
  ) u_stage2 (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en((ctx_adv && ctx_v1) || ctx_fl_hold),
      .reg_d({
        ctx_bad_c_s1,
        ctx_open_c_s1,
        ctx_entry_c_s1,
        ctx_seq_s1,
        ctx_row_s1,
        ctx_beats_s1,
        ctx_outcome_s1,
        ctx_c_s1
      }),
      .reg_q({
        ctx_bad_c_s2,
        ctx_open_c_s2,
        ctx_entry_c_s2,
        ctx_seq_s2,
        ctx_row_s2,
        ctx_beats_s2,
        ctx_outcome_s2,
        ctx_c_s2
      })
  );

  // parity, room and the chunk decision
  assign ctx_sample_s2 = !ctx_c_s2[MDK_SAMPLE_W];
  assign ctx_undet_s2  = ctx_c_s2 == CTX_UNDET;

  mdk_ctx_decide u_decide (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_adv          (ctx_adv),
      .ctx_v2           (ctx_v2),
      .ctx_decide       (ctx_decide),
      .ctx_scrub_s2     (ctx_scrub_s2),
      .ctx_c_s2         (ctx_c_s2),
      .ctx_entry_c_s2   (ctx_entry_c_s2),
      .ctx_bad_c_s2     (ctx_bad_c_s2),
      .ctx_open_c_s2    (ctx_open_c_s2),
      .ctx_beats_s2     (ctx_beats_s2),
      .ctx_outcome_s2   (ctx_outcome_s2),
      .ctx_units        (ctx_units),
      .cnt_ctx_perr     (cnt_ctx_perr),
      .ctx_quar_entry   (ctx_quar_entry),
      .ctx_head_base    (ctx_head_base),
      .ctx_head_par     (ctx_head_par),
      .ctx_bad_c_s3     (ctx_bad_c_s3),
      .ctx_corrupt_s3   (ctx_corrupt_s3),
      .ctx_quarantine   (ctx_quarantine),
      .ctx_final_q      (ctx_final_q),
      .ctx_release      (ctx_release),
      .ctx_write        (ctx_write),
      .ctx_close        (ctx_close),
      .ctx_open         (ctx_open),
      .ctx_full         (ctx_full),
      .ctx_f_fits       (ctx_f_fits),
      .ctx_fit_entry    (ctx_fit_entry),
      .ctx_f_new        (ctx_f_new),
      .ctx_c_new        (ctx_c_new),
      .ctx_close_s4     (ctx_close_s4),
      .ctx_q_err_s4     (ctx_q_err_s4),
      .ctx_write_s4     (ctx_write_s4),
      .ctx_full_s4      (ctx_full_s4),
      .ctx_ram_wr_s4    (ctx_ram_wr_s4),
      .ctx_scrub_s4     (ctx_scrub_s4),
      .ctx_close_bad_s4 (ctx_close_bad_s4),
      .ctx_close_base_s4(ctx_close_base_s4),
      .ctx_close_fill_s4(ctx_close_fill_s4),
      .ctx_close_recs_s4(ctx_close_recs_s4),
      .ctx_offset_s4    (ctx_offset_s4),
      .ctx_final_s4     (ctx_final_s4),
      .ctx_outcome_s4   (ctx_outcome_s4),
      .ctx_base_s4      (ctx_base_s4),
      .ctx_recs_s4      (ctx_recs_s4)
  );

  assign ctx_decide = ctx_v3 && ctx_adv;
  assign ctx_head_pop = (ctx_decide && ctx_open) || ctx_fl_return;
  assign ctx_pf_need = ctx_v3 && ctx_open;

  // The stage that owns the cycle stalls the whole schedule when it lacks a
  // chunk, event room or command room.
  assign ctx_hold = (ctx_v3 && ((ctx_open && !ctx_head_valid) || (ctx_cnt_stall_q && !ctx_scrub_s2) ||
      (ctx_corrupt_s3 && ctx_cmd_full))) || (ctx_v4 && ctx_close_s4 && ctx_cmd_full) ||
      (ctx_v5 && !ctx_scrub_s4 && ctx_cmd_full) || (ctx_v6 && ctx_full_s4 && ctx_cmd_full);

  assign ctx_cnt_hold = ctx_hold;
  assign ctx_cnt_quar = ctx_quarantine;

  // entry updates and forwarding
  mdk_greg #(
      .WIDTH(MDK_SAMPLE_W + ENTRY_W),
      .RESET(0)
  ) u_fwd (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(ctx_decide && ctx_sample_s2),
      .reg_d ({ctx_c_new, ctx_c_s2[MDK_SAMPLE_W-1:0]}),
      .reg_q ({ctx_fwd_entry, ctx_fwd_ctx})
  );

  // The undetermined and quarantine entries are reset whole, parity and open
  // copy included, because no sweep passes over them.
  mdk_greg #(
      .WIDTH(ENTRY_W),
      .RESET(1),
      .RESET_VALUE(ENTRY_CLOSED)
  ) u_undet_entry (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en((ctx_decide && ctx_undet_s2) || (!ctx_decide && ctx_fl_close && ctx_fl_idx == CTX_UNDET)),
      .reg_d(ctx_decide ? ctx_c_new : ENTRY_CLOSED),
      .reg_q(ctx_undet_entry)
  );

  mdk_greg #(
      .WIDTH(ENTRY_W),
      .RESET(1),
      .RESET_VALUE(ENTRY_CLOSED)
  ) u_quar_entry (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en((ctx_decide && ctx_final_q) || (!ctx_decide && ctx_fl_close && ctx_fl_idx == CTX_QUAR)),
      .reg_d(ctx_decide ? ctx_f_new : ENTRY_CLOSED),
      .reg_q(ctx_quar_entry)
  );

  // commands, at most one per cycle
  assign ctx_wr_addr_s5 = {ctx_base_s4, {CHUNK_OFFSET_W{1'b0}}} |
      {{(MDK_ADDR_W - MDK_FILL_W - UNIT_SHIFT) {1'b0}}, ctx_offset_s4, {UNIT_SHIFT{1'b0}}};

  mdk_ctx_cmd u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_adv(ctx_adv),
      .ctx_v3(ctx_v3),
      .ctx_v4(ctx_v4),
      .ctx_v5(ctx_v5),
      .ctx_v6(ctx_v6),
      .ctx_scrub_s4(ctx_scrub_s4),
      .ctx_corrupt_s3(ctx_corrupt_s3),
      .ctx_c_s2(ctx_c_s2),
      .ctx_entry_c_s2(ctx_entry_c_s2[MDK_CE_OPEN-1:0]),
      .ctx_beats_s2(ctx_beats_s2),
      .ctx_row_s2(ctx_row_s2),
      .ctx_seq_s2(ctx_seq_s2),
      .ctx_close_s4(ctx_close_s4),
      .ctx_close_bad_s4(ctx_close_bad_s4),
      .ctx_close_base_s4(ctx_close_base_s4),
      .ctx_close_fill_s4(ctx_close_fill_s4),
      .ctx_close_recs_s4(ctx_close_recs_s4),
      .ctx_write_s4(ctx_write_s4),
      .ctx_final_s4(ctx_final_s4),
      .ctx_outcome_s4(ctx_outcome_s4),
      .ctx_full_s4(ctx_full_s4),
      .ctx_base_s4(ctx_base_s4),
      .ctx_recs_s4(ctx_recs_s4),
      .ctx_wr_addr_s5(ctx_wr_addr_s5),
      .ctx_units(ctx_units),
      .ctx_fl_push_close(ctx_fl_push_close),
      .ctx_fl_return(ctx_fl_return),
      .ctx_bad_c_s2(ctx_bad_c_s2),
      .ctx_head_base(ctx_head_base),
      .ctx_cmd_push(ctx_cmd_push),
      .ctx_cmd_full(ctx_cmd_full),
      .ctx_cmd_empty(ctx_cmd_empty),
      .ctx_cmd_valid(ctx_cmd_valid),
      .axw_cmd_ready(axw_cmd_ready),
      .ctx_cmd_kind(ctx_cmd_kind),
      .ctx_cmd_addr(ctx_cmd_addr),
      .ctx_cmd_beats(ctx_cmd_beats),
      .ctx_cmd_row(ctx_cmd_row),
      .ctx_cmd_ctx(ctx_cmd_ctx),
      .ctx_cmd_outcome(ctx_cmd_outcome),
      .ctx_cmd_records(ctx_cmd_records),
      .ctx_cmd_bytes(ctx_cmd_bytes),
      .ctx_cmd_flags(ctx_cmd_flags),
      .ctx_cmd_seq(ctx_cmd_seq)
  );

  // open chunk count
  assign ctx_open_up = {{(OPEN_CNT_W - 1) {1'b0}}, ctx_open};
  assign ctx_open_down = {
    {(OPEN_CNT_W - 2) {1'b0}}, {1'b0, ctx_corrupt_s3} + {1'b0, ctx_close} + {1'b0, ctx_full}
  };

  // An upset of two bits can still mislead the open bit and its copy, so the
  // count stops at zero rather than wrap.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_open_count <= {OPEN_CNT_W{1'b0}};
    end else if (ctx_decide) begin
      ctx_open_count <= (ctx_open_count + ctx_open_up < ctx_open_down) ? {OPEN_CNT_W{1'b0}} :
          ctx_open_count + ctx_open_up - ctx_open_down;
    end else if (ctx_fl_close && ctx_fl_open && ctx_open_count != {OPEN_CNT_W{1'b0}}) begin
      ctx_open_count <= ctx_open_count - 1'b1;
    end
  end

  // record outcomes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_rec_delivered   <= 1'b0;
      ctx_rec_dropped     <= 1'b0;
      ctx_rec_quarantined <= 1'b0;
    end else begin
      ctx_rec_delivered   <= ctx_decide && ctx_write && !ctx_final_q;
      ctx_rec_dropped     <= ctx_decide && ctx_release;
      ctx_rec_quarantined <= ctx_decide && ctx_write && ctx_final_q;
    end
  end

  // Errors, commit first. Records still in commit when a flush starts are
  // decided while it waits, so only the flush's own close takes its index.
  assign ctx_fl_err = ctx_fl_close && ctx_fl_bad;
  assign ctx_cm_err = (ctx_decide && ctx_bad_c_s3) || (ctx_v4 && ctx_adv && ctx_q_err_s4) ||
      ctx_fl_err;
  assign ctx_cm_err_index = {
    {(MDK_ERR_INDEX_W - MDK_CTX_W) {1'b0}}, ctx_fl_err ? ctx_fl_idx : ctx_v4 ? CTX_QUAR : ctx_c_s2
  };
  assign ctx_pf_err_taken = ctx_pf_err_valid && !ctx_cm_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_err_valid <= 1'b0;
      ctx_err_src   <= {MDK_ERR_SRC_W{1'b0}};
      ctx_err_index <= {MDK_ERR_INDEX_W{1'b0}};
      ctx_err_seq   <= {MDK_SEQ_W{1'b0}};
    end else begin
      ctx_err_valid <= ctx_cm_err || ctx_pf_err_valid;
      if (ctx_cm_err) begin
        ctx_err_src   <= MDK_ERR_CONTEXT;
        ctx_err_index <= ctx_cm_err_index;
        ctx_err_seq   <= ctx_fl_err ? {MDK_SEQ_W{1'b0}} : ctx_seq_s2;
      end else if (ctx_pf_err_valid) begin
        ctx_err_src   <= ctx_pf_err_src;
        ctx_err_index <= ctx_pf_err_index;
        ctx_err_seq   <= {MDK_SEQ_W{1'b0}};
      end
    end
  end

  // free-chunk prefetch
  mdk_ctx_prefetch u_prefetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_run       (csr_run),
      .csr_chunk_size(csr_chunk_size),
      .csr_free_base (csr_free_base),
      .csr_free_log2 (csr_free_log2),
      .csr_free_prod (csr_free_prod),
      .csr_cmd_resume(csr_cmd_resume),
      .pf_need       (ctx_pf_need),
      .pf_stop       (ctx_flush_busy),
      .pf_scrub_tick (csr_scrub_tick),
      .ctx_rd_valid  (ctx_rd_valid),
      .axw_rd_ready  (axw_rd_ready),
      .ctx_rd_addr   (ctx_rd_addr),
      .ctx_rd_len    (ctx_rd_len),
      .axw_rdat_valid(axw_rdat_valid),
      .axw_rdat_data (axw_rdat_data),
      .axw_rdat_last (axw_rdat_last),
      .axw_rdat_err  (axw_rdat_err),
      .pf_head_valid (ctx_head_valid),
      .pf_head_base  (ctx_head_base),
      .pf_head_par   (ctx_head_par),
      .pf_head_pop   (ctx_head_pop),
      .pf_evt_valid  (ctx_evt_valid),
      .pf_evt_ready  (rng_ctx_evt_ready),
      .pf_evt_entry  (ctx_evt_entry),
      .pf_err_valid  (ctx_pf_err_valid),
      .pf_err_taken  (ctx_pf_err_taken),
      .pf_err_src    (ctx_pf_err_src),
      .pf_err_index  (ctx_pf_err_index),
      .ctx_free_cons (ctx_free_cons),
      .ctx_pf_stopped(ctx_pf_stopped),
      .pf_empty      (ctx_pf_empty),
      .pf_reads_idle (ctx_pf_reads_idle)
  );

  // counter side of the schedule
  assign ctx_cnt_valid = ctx_accept;
  assign ctx_cnt_ctx   = ctx_c_s0;
  assign ctx_cnt_seq   = ctx_seq_s0;

  // chunk flush, its entry in stage 2
  assign ctx_fl_bad  = ctx_bad_c_s2;
  assign ctx_fl_open = ctx_open_c_s2;

  mdk_ctx_flush u_flush (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_cmd_flush    (csr_cmd_flush),
      .ctx_sweep_done   (ctx_sweep_done),
      .ctx_busy         (ctx_v0 || ctx_v1 || ctx_v2 || ctx_v3 || ctx_v4 || ctx_v5 || ctx_v6),
      .ctx_cmd_full     (ctx_cmd_full),
      .ctx_fl_open      (ctx_fl_open),
      .pf_head_valid    (ctx_head_valid),
      .pf_empty         (ctx_pf_empty),
      .pf_reads_idle    (ctx_pf_reads_idle),
      .ctx_flush_busy   (ctx_flush_busy),
      .ctx_fl_admit     (ctx_fl_admit),
      .ctx_fl_idx       (ctx_fl_idx),
      .ctx_fl_read      (ctx_fl_read),
      .ctx_fl_hold      (ctx_fl_hold),
      .ctx_fl_ram_read  (ctx_fl_ram_read),
      .ctx_fl_ram_write (ctx_fl_ram_write),
      .ctx_fl_close     (ctx_fl_close),
      .ctx_fl_push_close(ctx_fl_push_close),
      .ctx_fl_return    (ctx_fl_return)
  );

  // status
  assign ctx_idle = !(ctx_v0 || ctx_v1 || ctx_v2 || ctx_v3 || ctx_v4 || ctx_v5 || ctx_v6) &&
      ctx_cmd_empty;
  assign ctx_quiet = (ctx_open_count == {OPEN_CNT_W{1'b0}}) && ctx_pf_empty && ctx_pf_reads_idle;

endmodule
