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
  localparam integer BASE_PARITY_W = (MDK_CHUNK_BASE_W + 7) / 8;
  localparam integer OPEN_COUNT_W = MDK_CTX_W + 1;
  localparam integer CHUNK_OFFSET_W = 12;
  localparam integer UNIT_SHIFT = 5;
  localparam integer ENTRY_W = MDK_CE_W + 1;

  localparam [MDK_CTX_W-1:0] CTX_UNDET = MDK_CTX_UNDET[MDK_CTX_W-1:0];
  localparam [MDK_CTX_W-1:0] CTX_QUAR = MDK_CTX_QUAR[MDK_CTX_W-1:0];
  localparam [ENTRY_W-1:0] ENTRY_CLOSED = {1'b0, {MDK_CE_PAR_W{1'b1}}, {MDK_CE_DATA_W{1'b0}}};

  // the 68-bit entry fills two 34-bit columns exactly, so the context RAM
  // takes narrow macros in both builds at the cost of a wider row select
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
  output wire ctx_rec_delivered;
  output wire ctx_rec_dropped;
  output wire ctx_rec_quarantined;
  output wire ctx_err_valid;
  output wire [MDK_ERR_SRC_W-1:0] ctx_err_src;
  output wire [MDK_ERR_INDEX_W-1:0] ctx_err_index;
  output wire [MDK_SEQ_W-1:0] ctx_err_seq;
  output wire ctx_idle;
  output wire ctx_quiet;
  output wire ctx_sweep_done;

  // request register and schedule
  wire [       MDK_CTX_W-1:0] ctx_context_s0;
  wire [          OUTB_W-1:0] ctx_outcome_s0;
  wire [     MDK_BEATS_W-1:0] ctx_beats_s0;
  wire [    MDK_WB_ROW_W-1:0] ctx_row_s0;
  wire [       MDK_SEQ_W-1:0] ctx_seq_s0;
  wire                        ctx_sample_s0;
  wire                        ctx_valid_s0;
  wire                        ctx_valid_s1;
  wire                        ctx_valid_s2;
  wire                        ctx_valid_s3;
  wire                        ctx_valid_s4;
  wire                        ctx_valid_s5;
  wire                        ctx_valid_s6;
  // the phase is read only by the bound checker and the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 1:0] ctx_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        ctx_hold;
  wire                        ctx_advance;
  wire                        ctx_accept;
  wire                        ctx_start;

  // reset sweep and patrol scrub
  wire [    MDK_SAMPLE_W-1:0] ctx_sweep_idx;
  wire                        ctx_scrub_phase;
  wire                        ctx_scrub_read;
  wire                        ctx_scrub_check;
  wire                        ctx_scrub_go;
  wire                        ctx_scrub_s2;
  wire                        ctx_scrub_s4;
  wire [         UNITS_W-1:0] ctx_units;

  // stages 1 and 2
  wire [       MDK_CTX_W-1:0] ctx_context_s1;
  wire                        ctx_entry_bad_s1;
  wire [       MDK_CTX_W-1:0] ctx_context_s2;
  wire [          OUTB_W-1:0] ctx_outcome_s2;
  wire [     MDK_BEATS_W-1:0] ctx_beats_s2;
  wire [    MDK_WB_ROW_W-1:0] ctx_row_s2;
  wire [       MDK_SEQ_W-1:0] ctx_seq_s2;
  wire [         ENTRY_W-1:0] ctx_entry_s2;
  wire                        ctx_entry_bad_s2;
  wire                        ctx_entry_open_s2;
  wire [         ENTRY_W-1:0] ctx_ram_read_data;

  // chunk decision
  wire                        ctx_sample_s2;
  wire                        ctx_undetermined_s2;
  wire                        ctx_entry_bad_s3;
  wire                        ctx_corrupt_s3;
  wire                        ctx_quarantine;
  wire                        ctx_final_quarantine;
  wire                        ctx_release;
  wire                        ctx_write;
  wire                        ctx_close;
  wire                        ctx_open;
  wire                        ctx_full;
  // the fit is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        ctx_final_fits;
  wire [         ENTRY_W-1:0] ctx_fit_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         ENTRY_W-1:0] ctx_final_entry_new;
  wire [         ENTRY_W-1:0] ctx_entry_new;
  wire [      MDK_ADDR_W-1:0] ctx_write_addr_s5;
  wire                        ctx_decide;

  // pending write-back and forwarding
  wire [    MDK_SAMPLE_W-1:0] ctx_forward_context;
  wire [         ENTRY_W-1:0] ctx_forward_entry;
  wire [         ENTRY_W-1:0] ctx_undetermined_entry;
  wire [         ENTRY_W-1:0] ctx_quarantine_entry;

  // commands after the decision
  wire                        ctx_close_s4;
  wire                        ctx_close_bad_s4;
  wire                        ctx_quarantine_error_s4;
  wire                        ctx_write_s4;
  wire [      MDK_FILL_W-1:0] ctx_offset_s4;
  wire [       MDK_CTX_W-1:0] ctx_final_context_s4;
  wire [          OUTB_W-1:0] ctx_outcome_s4;
  wire                        ctx_full_s4;
  wire [MDK_CHUNK_BASE_W-1:0] ctx_base_s4;
  wire [      MDK_RECS_W-1:0] ctx_records_s4;
  wire                        ctx_ram_write_s4;
  wire [MDK_CHUNK_BASE_W-1:0] ctx_close_base_s4;
  wire [      MDK_FILL_W-1:0] ctx_close_fill_s4;
  wire [      MDK_RECS_W-1:0] ctx_close_records_s4;
  wire [         UNITS_W-1:0] ctx_full_fill_s4;
  // the push strobe is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        ctx_cmd_push;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        ctx_cmd_full;
  wire                        ctx_cmd_empty;
  wire                        ctx_ram_write;

  // open chunks
  wire [    OPEN_COUNT_W-1:0] ctx_open_count;

  // chunk flush
  wire                        ctx_flush_admit;
  wire [       MDK_CTX_W-1:0] ctx_flush_idx;
  wire                        ctx_flush_read;
  wire                        ctx_flush_hold;
  wire                        ctx_flush_bad;
  wire                        ctx_flush_open;
  wire                        ctx_flush_ram_read;
  wire                        ctx_flush_ram_write;
  wire                        ctx_flush_close;
  wire                        ctx_flush_push_close;
  wire                        ctx_flush_return;

  // prefetch
  wire                        ctx_prefetch_need;
  wire                        ctx_head_valid;
  wire [MDK_CHUNK_BASE_W-1:0] ctx_head_base;
  wire [   BASE_PARITY_W-1:0] ctx_head_parity;
  wire                        ctx_head_pop;
  wire                        ctx_prefetch_error_valid;
  wire                        ctx_prefetch_error_taken;
  wire [   MDK_ERR_SRC_W-1:0] ctx_prefetch_error_source;
  wire [ MDK_ERR_INDEX_W-1:0] ctx_prefetch_error_index;
  wire                        ctx_prefetch_empty;
  wire                        ctx_prefetch_reads_idle;

  assign ctx_units = (csr_chunk_size == MDK_CHUNK_4K) ? 12'd128 :
      (csr_chunk_size == MDK_CHUNK_16K) ? 12'd512 : 12'd2048;

  // schedule, sweep and scrub
  mdk_ctx_sched u_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_scrub_tick     (csr_scrub_tick),
      .act_cmt_valid      (act_cmt_valid),
      .ctx_cmt_ready      (ctx_cmt_ready),
      .act_cmt_ctx        (act_cmt_ctx),
      .act_cmt_outcome    (act_cmt_outcome),
      .act_cmt_beats      (act_cmt_beats),
      .act_cmt_row        (act_cmt_row),
      .act_cmt_inc_pass   (act_cmt_inc_pass),
      .act_cmt_inc_fail   (act_cmt_inc_fail),
      .act_cmt_inc_one_mm (act_cmt_inc_one_mm),
      .act_cmt_inc_trim   (act_cmt_inc_trim),
      .act_cmt_q30        (act_cmt_q30),
      .act_cmt_yield      (act_cmt_yield),
      .act_cmt_ss_valid   (act_cmt_ss_valid),
      .act_cmt_ss_key     (act_cmt_ss_key),
      .act_cmt_seq        (act_cmt_seq),
      .ctx_cnt_inc_pass   (ctx_cnt_inc_pass),
      .ctx_cnt_inc_fail   (ctx_cnt_inc_fail),
      .ctx_cnt_inc_one_mm (ctx_cnt_inc_one_mm),
      .ctx_cnt_inc_trim   (ctx_cnt_inc_trim),
      .ctx_cnt_q30        (ctx_cnt_q30),
      .ctx_cnt_yield      (ctx_cnt_yield),
      .ctx_cnt_ss_valid   (ctx_cnt_ss_valid),
      .ctx_cnt_ss_key     (ctx_cnt_ss_key),
      .cnt_ctx_stall      (cnt_ctx_stall),
      .cnt_sweep_done     (cnt_sweep_done),
      .ctx_flush_busy     (ctx_flush_busy),
      .ctx_flush_admit    (ctx_flush_admit),
      .ctx_cmd_full       (ctx_cmd_full),
      .ctx_open           (ctx_open),
      .ctx_head_valid     (ctx_head_valid),
      .ctx_corrupt_s3     (ctx_corrupt_s3),
      .ctx_close_s4       (ctx_close_s4),
      .ctx_scrub_s4       (ctx_scrub_s4),
      .ctx_full_s4        (ctx_full_s4),
      .ctx_ram_write_s4   (ctx_ram_write_s4),
      .ctx_forward_context(ctx_forward_context),
      .ctx_context_s1     (ctx_context_s1),
      .ctx_entry_bad_s1   (ctx_entry_bad_s1),
      .ctx_scrub_s2       (ctx_scrub_s2),
      .ctx_context_s0     (ctx_context_s0),
      .ctx_outcome_s0     (ctx_outcome_s0),
      .ctx_beats_s0       (ctx_beats_s0),
      .ctx_row_s0         (ctx_row_s0),
      .ctx_seq_s0         (ctx_seq_s0),
      .ctx_valid_s0       (ctx_valid_s0),
      .ctx_valid_s1       (ctx_valid_s1),
      .ctx_valid_s2       (ctx_valid_s2),
      .ctx_valid_s3       (ctx_valid_s3),
      .ctx_valid_s4       (ctx_valid_s4),
      .ctx_valid_s5       (ctx_valid_s5),
      .ctx_valid_s6       (ctx_valid_s6),
      .ctx_phase          (ctx_phase),
      .ctx_hold           (ctx_hold),
      .ctx_advance        (ctx_advance),
      .ctx_accept         (ctx_accept),
      .ctx_start          (ctx_start),
      .ctx_sweep_idx      (ctx_sweep_idx),
      .ctx_sweep_done     (ctx_sweep_done),
      .ctx_scrub_phase    (ctx_scrub_phase),
      .ctx_scrub_read     (ctx_scrub_read),
      .ctx_scrub_check    (ctx_scrub_check),
      .ctx_scrub_go       (ctx_scrub_go)
  );

  assign ctx_sample_s0 = !ctx_context_s0[MDK_SAMPLE_W];

  // context RAM
  // the address fans out to every macro of the tiling, so the hold is kept off
  // it. the write-back does not wait for the hold, because phase 2 belongs to
  // it alone and its entry stays put until the next decision, so a held slot
  // writes the same entry again. the scrub address is driven through phase 1
  // and only its enable waits for the hold
  assign ctx_ram_write = ctx_valid_s6 && ctx_ram_write_s4;

  mdk_ram_sp #(
      .WIDTH (ENTRY_W),
      .DEPTH (MDK_SAMPLES),
      .ADDR_W(MDK_SAMPLE_W),
      .MACRO (CTX_MACRO)
  ) u_entries (
      .clk(clk),
      .ram_ce(!ctx_sweep_done || (ctx_accept && ctx_sample_s0) || ctx_scrub_go ||
              ctx_scrub_read || ctx_ram_write || ctx_flush_ram_read || ctx_flush_ram_write),
      .ram_we(!ctx_sweep_done || ctx_ram_write || ctx_flush_ram_write),
      .ram_addr (!ctx_sweep_done ? ctx_sweep_idx : ctx_ram_write ? ctx_forward_context :
          (ctx_flush_ram_read || ctx_flush_ram_write) ? ctx_flush_idx[MDK_SAMPLE_W-1:0] :
          (ctx_scrub_go || ctx_scrub_phase) ? ctx_sweep_idx : ctx_context_s0[MDK_SAMPLE_W-1:0]),
      .ram_wdata((!ctx_sweep_done || ctx_flush_ram_write) ? ENTRY_CLOSED : ctx_forward_entry),
      .ram_rdata(ctx_ram_read_data)
  );

  // stages 1 and 2
  mdk_ctx_read u_read (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctx_advance           (ctx_advance),
      .ctx_start             (ctx_start),
      .ctx_accept            (ctx_accept),
      .ctx_valid_s1          (ctx_valid_s1),
      .ctx_valid_s4          (ctx_valid_s4),
      .ctx_scrub_go          (ctx_scrub_go),
      .ctx_scrub_check       (ctx_scrub_check),
      .ctx_sweep_idx         (ctx_sweep_idx),
      .ctx_flush_read        (ctx_flush_read),
      .ctx_flush_hold        (ctx_flush_hold),
      .ctx_flush_idx         (ctx_flush_idx),
      .ctx_context_s0        (ctx_context_s0),
      .ctx_outcome_s0        (ctx_outcome_s0),
      .ctx_beats_s0          (ctx_beats_s0),
      .ctx_row_s0            (ctx_row_s0),
      .ctx_seq_s0            (ctx_seq_s0),
      .ctx_ram_write_s4      (ctx_ram_write_s4),
      .ctx_forward_context   (ctx_forward_context),
      .ctx_ram_read_data     (ctx_ram_read_data),
      .ctx_forward_entry     (ctx_forward_entry),
      .ctx_undetermined_entry(ctx_undetermined_entry),
      .ctx_quarantine_entry  (ctx_quarantine_entry),
      .ctx_context_s1        (ctx_context_s1),
      .ctx_entry_bad_s1      (ctx_entry_bad_s1),
      .ctx_scrub_s2          (ctx_scrub_s2),
      .ctx_context_s2        (ctx_context_s2),
      .ctx_outcome_s2        (ctx_outcome_s2),
      .ctx_beats_s2          (ctx_beats_s2),
      .ctx_row_s2            (ctx_row_s2),
      .ctx_seq_s2            (ctx_seq_s2),
      .ctx_entry_s2          (ctx_entry_s2),
      .ctx_entry_bad_s2      (ctx_entry_bad_s2),
      .ctx_entry_open_s2     (ctx_entry_open_s2)
  );

  // parity, room and the chunk decision
  assign ctx_sample_s2 = !ctx_context_s2[MDK_SAMPLE_W];
  assign ctx_undetermined_s2 = ctx_context_s2 == CTX_UNDET;

  mdk_ctx_decide u_decide (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctx_advance            (ctx_advance),
      .ctx_valid_s2           (ctx_valid_s2),
      .ctx_decide             (ctx_decide),
      .ctx_scrub_s2           (ctx_scrub_s2),
      .ctx_context_s2         (ctx_context_s2),
      .ctx_entry_s2           (ctx_entry_s2),
      .ctx_entry_bad_s2       (ctx_entry_bad_s2),
      .ctx_entry_open_s2      (ctx_entry_open_s2),
      .ctx_beats_s2           (ctx_beats_s2),
      .ctx_outcome_s2         (ctx_outcome_s2),
      .ctx_units              (ctx_units),
      .cnt_ctx_perr           (cnt_ctx_perr),
      .ctx_quarantine_entry   (ctx_quarantine_entry),
      .ctx_head_base          (ctx_head_base),
      .ctx_head_parity        (ctx_head_parity),
      .ctx_entry_bad_s3       (ctx_entry_bad_s3),
      .ctx_corrupt_s3         (ctx_corrupt_s3),
      .ctx_quarantine         (ctx_quarantine),
      .ctx_final_quarantine   (ctx_final_quarantine),
      .ctx_release            (ctx_release),
      .ctx_write              (ctx_write),
      .ctx_close              (ctx_close),
      .ctx_open               (ctx_open),
      .ctx_full               (ctx_full),
      .ctx_final_fits         (ctx_final_fits),
      .ctx_fit_entry          (ctx_fit_entry),
      .ctx_final_entry_new    (ctx_final_entry_new),
      .ctx_entry_new          (ctx_entry_new),
      .ctx_close_s4           (ctx_close_s4),
      .ctx_quarantine_error_s4(ctx_quarantine_error_s4),
      .ctx_write_s4           (ctx_write_s4),
      .ctx_full_s4            (ctx_full_s4),
      .ctx_ram_write_s4       (ctx_ram_write_s4),
      .ctx_scrub_s4           (ctx_scrub_s4),
      .ctx_close_bad_s4       (ctx_close_bad_s4),
      .ctx_close_base_s4      (ctx_close_base_s4),
      .ctx_close_fill_s4      (ctx_close_fill_s4),
      .ctx_close_records_s4   (ctx_close_records_s4),
      .ctx_full_fill_s4       (ctx_full_fill_s4),
      .ctx_offset_s4          (ctx_offset_s4),
      .ctx_final_context_s4   (ctx_final_context_s4),
      .ctx_outcome_s4         (ctx_outcome_s4),
      .ctx_base_s4            (ctx_base_s4),
      .ctx_records_s4         (ctx_records_s4)
  );

  assign ctx_decide = ctx_valid_s3 && ctx_advance;
  assign ctx_head_pop = (ctx_decide && ctx_open) || ctx_flush_return;
  assign ctx_prefetch_need = ctx_valid_s3 && ctx_open;

  assign ctx_cnt_hold = ctx_hold;
  assign ctx_cnt_quar = ctx_quarantine;

  // entry updates and forwarding
  mdk_greg #(
      .WIDTH(MDK_SAMPLE_W + ENTRY_W),
      .RESET(0)
  ) u_forward (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(ctx_decide && ctx_sample_s2),
      .reg_d ({ctx_entry_new, ctx_context_s2[MDK_SAMPLE_W-1:0]}),
      .reg_q ({ctx_forward_entry, ctx_forward_context})
  );

  // the undetermined and quarantine entries are reset whole, parity and open
  // copy included, because no sweep passes over them
  mdk_greg #(
      .WIDTH(ENTRY_W),
      .RESET(1),
      .RESET_VALUE(ENTRY_CLOSED)
  ) u_undetermined_entry (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en((ctx_decide && ctx_undetermined_s2) ||
          (!ctx_decide && ctx_flush_close && ctx_flush_idx == CTX_UNDET)),
      .reg_d(ctx_decide ? ctx_entry_new : ENTRY_CLOSED),
      .reg_q(ctx_undetermined_entry)
  );

  mdk_greg #(
      .WIDTH(ENTRY_W),
      .RESET(1),
      .RESET_VALUE(ENTRY_CLOSED)
  ) u_quarantine_entry (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en((ctx_decide && ctx_final_quarantine) ||
          (!ctx_decide && ctx_flush_close && ctx_flush_idx == CTX_QUAR)),
      .reg_d(ctx_decide ? ctx_final_entry_new : ENTRY_CLOSED),
      .reg_q(ctx_quarantine_entry)
  );

  // commands, at most one per cycle
  assign ctx_write_addr_s5 = {ctx_base_s4, {CHUNK_OFFSET_W{1'b0}}} |
      {{(MDK_ADDR_W - MDK_FILL_W - UNIT_SHIFT) {1'b0}}, ctx_offset_s4, {UNIT_SHIFT{1'b0}}};

  mdk_ctx_cmd u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_advance(ctx_advance),
      .ctx_valid_s3(ctx_valid_s3),
      .ctx_valid_s4(ctx_valid_s4),
      .ctx_valid_s5(ctx_valid_s5),
      .ctx_valid_s6(ctx_valid_s6),
      .ctx_scrub_s4(ctx_scrub_s4),
      .ctx_corrupt_s3(ctx_corrupt_s3),
      .ctx_context_s2(ctx_context_s2),
      .ctx_entry_s2(ctx_entry_s2[MDK_CE_OPEN-1:0]),
      .ctx_beats_s2(ctx_beats_s2),
      .ctx_row_s2(ctx_row_s2),
      .ctx_seq_s2(ctx_seq_s2),
      .ctx_close_s4(ctx_close_s4),
      .ctx_close_bad_s4(ctx_close_bad_s4),
      .ctx_close_base_s4(ctx_close_base_s4),
      .ctx_close_fill_s4(ctx_close_fill_s4),
      .ctx_close_records_s4(ctx_close_records_s4),
      .ctx_write_s4(ctx_write_s4),
      .ctx_final_context_s4(ctx_final_context_s4),
      .ctx_outcome_s4(ctx_outcome_s4),
      .ctx_full_s4(ctx_full_s4),
      .ctx_base_s4(ctx_base_s4),
      .ctx_records_s4(ctx_records_s4),
      .ctx_full_fill_s4(ctx_full_fill_s4),
      .ctx_write_addr_s5(ctx_write_addr_s5),
      .ctx_flush_push_close(ctx_flush_push_close),
      .ctx_flush_return(ctx_flush_return),
      .ctx_entry_bad_s2(ctx_entry_bad_s2),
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

  // open chunks, outcomes and errors
  mdk_ctx_status u_status (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctx_advance              (ctx_advance),
      .ctx_valid_s4             (ctx_valid_s4),
      .ctx_decide               (ctx_decide),
      .ctx_context_s2           (ctx_context_s2),
      .ctx_seq_s2               (ctx_seq_s2),
      .ctx_entry_bad_s3         (ctx_entry_bad_s3),
      .ctx_corrupt_s3           (ctx_corrupt_s3),
      .ctx_final_quarantine     (ctx_final_quarantine),
      .ctx_release              (ctx_release),
      .ctx_write                (ctx_write),
      .ctx_close                (ctx_close),
      .ctx_open                 (ctx_open),
      .ctx_full                 (ctx_full),
      .ctx_quarantine_error_s4  (ctx_quarantine_error_s4),
      .ctx_flush_idx            (ctx_flush_idx),
      .ctx_flush_close          (ctx_flush_close),
      .ctx_flush_bad            (ctx_flush_bad),
      .ctx_flush_open           (ctx_flush_open),
      .ctx_prefetch_error_valid (ctx_prefetch_error_valid),
      .ctx_prefetch_error_taken (ctx_prefetch_error_taken),
      .ctx_prefetch_error_source(ctx_prefetch_error_source),
      .ctx_prefetch_error_index (ctx_prefetch_error_index),
      .ctx_open_count           (ctx_open_count),
      .ctx_rec_delivered        (ctx_rec_delivered),
      .ctx_rec_dropped          (ctx_rec_dropped),
      .ctx_rec_quarantined      (ctx_rec_quarantined),
      .ctx_err_valid            (ctx_err_valid),
      .ctx_err_src              (ctx_err_src),
      .ctx_err_index            (ctx_err_index),
      .ctx_err_seq              (ctx_err_seq)
  );

  // free-chunk prefetch
  mdk_ctx_prefetch u_prefetch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .csr_run              (csr_run),
      .csr_chunk_size       (csr_chunk_size),
      .csr_free_base        (csr_free_base),
      .csr_free_log2        (csr_free_log2),
      .csr_free_prod        (csr_free_prod),
      .csr_cmd_resume       (csr_cmd_resume),
      .prefetch_need        (ctx_prefetch_need),
      .prefetch_stop        (ctx_flush_busy),
      .prefetch_scrub_tick  (csr_scrub_tick),
      .ctx_rd_valid         (ctx_rd_valid),
      .axw_rd_ready         (axw_rd_ready),
      .ctx_rd_addr          (ctx_rd_addr),
      .ctx_rd_len           (ctx_rd_len),
      .axw_rdat_valid       (axw_rdat_valid),
      .axw_rdat_data        (axw_rdat_data),
      .axw_rdat_last        (axw_rdat_last),
      .axw_rdat_err         (axw_rdat_err),
      .prefetch_head_valid  (ctx_head_valid),
      .prefetch_head_base   (ctx_head_base),
      .prefetch_head_parity (ctx_head_parity),
      .prefetch_head_pop    (ctx_head_pop),
      .prefetch_event_valid (ctx_evt_valid),
      .prefetch_event_ready (rng_ctx_evt_ready),
      .prefetch_event_entry (ctx_evt_entry),
      .prefetch_error_valid (ctx_prefetch_error_valid),
      .prefetch_error_taken (ctx_prefetch_error_taken),
      .prefetch_error_source(ctx_prefetch_error_source),
      .prefetch_error_index (ctx_prefetch_error_index),
      .ctx_free_cons        (ctx_free_cons),
      .ctx_pf_stopped       (ctx_pf_stopped),
      .prefetch_empty       (ctx_prefetch_empty),
      .prefetch_reads_idle  (ctx_prefetch_reads_idle)
  );

  // counter side of the schedule
  assign ctx_cnt_valid = ctx_accept;
  assign ctx_cnt_ctx = ctx_context_s0;
  assign ctx_cnt_seq = ctx_seq_s0;

  // chunk flush entry
  assign ctx_flush_bad = ctx_entry_bad_s2;
  assign ctx_flush_open = ctx_entry_open_s2;

  mdk_ctx_flush u_flush (
      .clk(clk),
      .rst_n(rst_n),
      .csr_cmd_flush(csr_cmd_flush),
      .ctx_sweep_done(ctx_sweep_done),
      .ctx_busy            (ctx_valid_s0 || ctx_valid_s1 || ctx_valid_s2 || ctx_valid_s3 ||
          ctx_valid_s4 || ctx_valid_s5 || ctx_valid_s6),
      .ctx_cmd_full(ctx_cmd_full),
      .ctx_flush_open(ctx_flush_open),
      .prefetch_head_valid(ctx_head_valid),
      .prefetch_empty(ctx_prefetch_empty),
      .prefetch_reads_idle(ctx_prefetch_reads_idle),
      .ctx_flush_busy(ctx_flush_busy),
      .ctx_flush_admit(ctx_flush_admit),
      .ctx_flush_idx(ctx_flush_idx),
      .ctx_flush_read(ctx_flush_read),
      .ctx_flush_hold(ctx_flush_hold),
      .ctx_flush_ram_read(ctx_flush_ram_read),
      .ctx_flush_ram_write(ctx_flush_ram_write),
      .ctx_flush_close(ctx_flush_close),
      .ctx_flush_push_close(ctx_flush_push_close),
      .ctx_flush_return(ctx_flush_return)
  );

  // status
  assign ctx_idle = !(ctx_valid_s0 || ctx_valid_s1 || ctx_valid_s2 || ctx_valid_s3 ||
      ctx_valid_s4 || ctx_valid_s5 || ctx_valid_s6) &&
      ctx_cmd_empty;
  assign ctx_quiet = (ctx_open_count == {OPEN_COUNT_W{1'b0}}) && ctx_prefetch_empty &&
      ctx_prefetch_reads_idle;

endmodule
