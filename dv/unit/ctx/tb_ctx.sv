module tb_ctx;

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"
  `include "mdk_iface.vh"

  localparam int HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam int CTXS = MDK_CTX_COUNT;
  localparam int QUAR = MDK_CTX_QUAR;
  localparam int UNDET = MDK_CTX_UNDET;
  localparam int MAX_CYCLES = 4_000_000;
  localparam int STALL_LIMIT = 30_000;

  // a chunk closes once it holds this many records, full or not
  localparam int CHUNK_RECORDS_MAX = 1023;

  // free ring reads in flight, one descriptor each
  localparam int PREFETCH_DESCRIPTORS = 16;

  // stored context entries keep a copy of the open bit above the parity bits
  localparam int ENTRY_W = MDK_CE_W + 1;
  localparam int ENTRY_COPY = MDK_CE_W;

  // contexts opened before their open bits are upset
  localparam int OPEN_BIT_TARGETS[5] = '{3, 12, 13, 14, 15};

  // counter fields in row order
  localparam int F_PASS = 0;
  localparam int F_FAIL = 1;
  localparam int F_ONE_MM = 2;
  localparam int F_TRIM = 3;
  localparam int F_Q30 = 4;
  localparam int F_YIELD = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // configuration
  logic                        csr_run;
  logic [MDK_CHUNK_SIZE_W-1:0] csr_chunk_size;
  logic [      MDK_ADDR_W-1:0] csr_free_base;
  logic [ MDK_RING_LOG2_W-1:0] csr_free_log2;
  logic [  MDK_RING_IDX_W-1:0] csr_free_prod;
  logic                        csr_cmd_flush;
  logic                        csr_cmd_resume;
  logic                        scrub_tick;
  logic                        csr_cmd_drain;
  logic                        csr_cmd_ss_clear;
  logic                        csr_tbl_req;
  logic                        csr_tbl_we;
  logic [   MDK_TBL_SEL_W-1:0] csr_tbl_sel;
  logic [    MDK_BC_BKT_W-1:0] csr_tbl_index;

  // commit request
  logic                        act_cmt_valid;
  wire                         ctx_cmt_ready;
  logic [       MDK_CTX_W-1:0] act_cmt_ctx;
  logic [                 7:0] act_cmt_outcome;
  logic [     MDK_BEATS_W-1:0] act_cmt_beats;
  logic [    MDK_WB_ROW_W-1:0] act_cmt_row;
  logic                        act_cmt_inc_pass;
  logic                        act_cmt_inc_fail;
  logic                        act_cmt_inc_one_mm;
  logic                        act_cmt_inc_trim;
  logic [       MDK_POS_W-1:0] act_cmt_q30;
  logic [       MDK_POS_W-1:0] act_cmt_yield;
  logic                        act_cmt_ss_valid;
  logic [        HALVES_W-1:0] act_cmt_ss_key;
  logic [       MDK_SEQ_W-1:0] act_cmt_seq;

  // between the two units
  wire                         ctx_cnt_valid;
  wire  [       MDK_CTX_W-1:0] ctx_cnt_ctx;
  wire                         ctx_cnt_inc_pass;
  wire                         ctx_cnt_inc_fail;
  wire                         ctx_cnt_inc_one_mm;
  wire                         ctx_cnt_inc_trim;
  wire  [       MDK_POS_W-1:0] ctx_cnt_q30;
  wire  [       MDK_POS_W-1:0] ctx_cnt_yield;
  wire                         ctx_cnt_ss_valid;
  wire  [        HALVES_W-1:0] ctx_cnt_ss_key;
  wire  [       MDK_SEQ_W-1:0] ctx_cnt_seq;
  wire                         ctx_cnt_hold;
  wire                         ctx_cnt_quar;
  wire                         cnt_ctx_perr;
  wire                         cnt_ctx_stall;

  // commands
  wire                         ctx_cmd_valid;
  logic                        axw_cmd_ready;
  wire  [  MDK_CMD_KIND_W-1:0] ctx_cmd_kind;
  wire  [      MDK_ADDR_W-1:0] ctx_cmd_addr;
  wire  [     MDK_BEATS_W-1:0] ctx_cmd_beats;
  wire  [    MDK_WB_ROW_W-1:0] ctx_cmd_row;
  wire  [                15:0] ctx_cmd_ctx;
  wire  [                 7:0] ctx_cmd_outcome;
  wire  [      MDK_RECS_W-1:0] ctx_cmd_records;
  wire  [ MDK_CPL_BYTES_W-1:0] ctx_cmd_bytes;
  wire  [  MDK_CPL_FLAG_W-1:0] ctx_cmd_flags;
  wire  [       MDK_SEQ_W-1:0] ctx_cmd_seq;

  // free ring reads
  wire                         ctx_rd_valid;
  logic                        axw_rd_ready;
  wire  [      MDK_ADDR_W-1:0] ctx_rd_addr;
  wire  [                 7:0] ctx_rd_len;
  logic                        axw_rdat_valid;
  logic [      MDK_DATA_W-1:0] axw_rdat_data;
  logic                        axw_rdat_last;
  logic                        axw_rdat_err;

  // events, status, errors
  wire                         ctx_evt_valid;
  logic                        rng_ctx_evt_ready;
  wire  [MDK_RING_ENTRY_W-1:0] ctx_evt_entry;
  wire                         cnt_evt_valid;
  logic                        rng_cnt_evt_ready;
  wire  [MDK_RING_ENTRY_W-1:0] cnt_evt_entry;
  wire  [  MDK_RING_IDX_W-1:0] ctx_free_cons;
  wire                         ctx_flush_busy;
  wire                         ctx_pf_stopped;
  wire                         ctx_rec_delivered;
  wire                         ctx_rec_dropped;
  wire                         ctx_rec_quarantined;
  wire                         ctx_err_valid;
  wire  [   MDK_ERR_SRC_W-1:0] ctx_err_src;
  wire  [ MDK_ERR_INDEX_W-1:0] ctx_err_index;
  wire  [       MDK_SEQ_W-1:0] ctx_err_seq;
  wire                         ctx_idle;
  wire                         ctx_quiet;
  wire                         ctx_sweep_done;
  wire                         cnt_tbl_ack;
  wire  [MDK_TBL_WORDS*32-1:0] cnt_tbl_rdata;
  wire                         cnt_tbl_perr;
  wire                         cnt_drain_busy;
  wire                         cnt_err_valid;
  wire  [   MDK_ERR_SRC_W-1:0] cnt_err_src;
  wire  [ MDK_ERR_INDEX_W-1:0] cnt_err_index;
  wire  [       MDK_SEQ_W-1:0] cnt_err_seq;
  wire                         cnt_idle;
  wire                         cnt_sweep_done;

  mdk_ctx u_ctx (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_run            (csr_run),
      .csr_chunk_size     (csr_chunk_size),
      .csr_free_base      (csr_free_base),
      .csr_free_log2      (csr_free_log2),
      .csr_free_prod      (csr_free_prod),
      .csr_cmd_flush      (csr_cmd_flush),
      .csr_cmd_resume     (csr_cmd_resume),
      .csr_scrub_tick     (scrub_tick),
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
      .ctx_cnt_valid      (ctx_cnt_valid),
      .ctx_cnt_ctx        (ctx_cnt_ctx),
      .ctx_cnt_inc_pass   (ctx_cnt_inc_pass),
      .ctx_cnt_inc_fail   (ctx_cnt_inc_fail),
      .ctx_cnt_inc_one_mm (ctx_cnt_inc_one_mm),
      .ctx_cnt_inc_trim   (ctx_cnt_inc_trim),
      .ctx_cnt_q30        (ctx_cnt_q30),
      .ctx_cnt_yield      (ctx_cnt_yield),
      .ctx_cnt_ss_valid   (ctx_cnt_ss_valid),
      .ctx_cnt_ss_key     (ctx_cnt_ss_key),
      .ctx_cnt_seq        (ctx_cnt_seq),
      .ctx_cnt_hold       (ctx_cnt_hold),
      .ctx_cnt_quar       (ctx_cnt_quar),
      .cnt_ctx_perr       (cnt_ctx_perr),
      .cnt_ctx_stall      (cnt_ctx_stall),
      .cnt_sweep_done     (cnt_sweep_done),
      .ctx_cmd_valid      (ctx_cmd_valid),
      .axw_cmd_ready      (axw_cmd_ready),
      .ctx_cmd_kind       (ctx_cmd_kind),
      .ctx_cmd_addr       (ctx_cmd_addr),
      .ctx_cmd_beats      (ctx_cmd_beats),
      .ctx_cmd_row        (ctx_cmd_row),
      .ctx_cmd_ctx        (ctx_cmd_ctx),
      .ctx_cmd_outcome    (ctx_cmd_outcome),
      .ctx_cmd_records    (ctx_cmd_records),
      .ctx_cmd_bytes      (ctx_cmd_bytes),
      .ctx_cmd_flags      (ctx_cmd_flags),
      .ctx_cmd_seq        (ctx_cmd_seq),
      .ctx_rd_valid       (ctx_rd_valid),
      .axw_rd_ready       (axw_rd_ready),
      .ctx_rd_addr        (ctx_rd_addr),
      .ctx_rd_len         (ctx_rd_len),
      .axw_rdat_valid     (axw_rdat_valid),
      .axw_rdat_data      (axw_rdat_data),
      .axw_rdat_last      (axw_rdat_last),
      .axw_rdat_err       (axw_rdat_err),
      .ctx_evt_valid      (ctx_evt_valid),
      .rng_ctx_evt_ready  (rng_ctx_evt_ready),
      .ctx_evt_entry      (ctx_evt_entry),
      .ctx_free_cons      (ctx_free_cons),
      .ctx_flush_busy     (ctx_flush_busy),
      .ctx_pf_stopped     (ctx_pf_stopped),
      .ctx_rec_delivered  (ctx_rec_delivered),
      .ctx_rec_dropped    (ctx_rec_dropped),
      .ctx_rec_quarantined(ctx_rec_quarantined),
      .ctx_err_valid      (ctx_err_valid),
      .ctx_err_src        (ctx_err_src),
      .ctx_err_index      (ctx_err_index),
      .ctx_err_seq        (ctx_err_seq),
      .ctx_idle           (ctx_idle),
      .ctx_quiet          (ctx_quiet),
      .ctx_sweep_done     (ctx_sweep_done)
  );

  mdk_cnt u_cnt (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_cmd_drain     (csr_cmd_drain),
      .csr_cmd_ss_clear  (csr_cmd_ss_clear),
      .csr_scrub_tick    (1'b0),
      .csr_tbl_req       (csr_tbl_req),
      .csr_tbl_we        (csr_tbl_we),
      .csr_tbl_sel       (csr_tbl_sel),
      .csr_tbl_index     (csr_tbl_index),
      .cnt_tbl_ack       (cnt_tbl_ack),
      .cnt_tbl_rdata     (cnt_tbl_rdata),
      .cnt_tbl_perr      (cnt_tbl_perr),
      .ctx_cnt_valid     (ctx_cnt_valid),
      .ctx_cnt_ctx       (ctx_cnt_ctx),
      .ctx_cnt_inc_pass  (ctx_cnt_inc_pass),
      .ctx_cnt_inc_fail  (ctx_cnt_inc_fail),
      .ctx_cnt_inc_one_mm(ctx_cnt_inc_one_mm),
      .ctx_cnt_inc_trim  (ctx_cnt_inc_trim),
      .ctx_cnt_q30       (ctx_cnt_q30),
      .ctx_cnt_yield     (ctx_cnt_yield),
      .ctx_cnt_ss_valid  (ctx_cnt_ss_valid),
      .ctx_cnt_ss_key    (ctx_cnt_ss_key),
      .ctx_cnt_seq       (ctx_cnt_seq),
      .ctx_cnt_hold      (ctx_cnt_hold),
      .ctx_cnt_quar      (ctx_cnt_quar),
      .cnt_ctx_perr      (cnt_ctx_perr),
      .cnt_ctx_stall     (cnt_ctx_stall),
      .cnt_evt_valid     (cnt_evt_valid),
      .rng_cnt_evt_ready (rng_cnt_evt_ready),
      .cnt_evt_entry     (cnt_evt_entry),
      .cnt_drain_busy    (cnt_drain_busy),
      .cnt_err_valid     (cnt_err_valid),
      .cnt_err_src       (cnt_err_src),
      .cnt_err_index     (cnt_err_index),
      .cnt_err_seq       (cnt_err_seq),
      .cnt_idle          (cnt_idle),
      .cnt_sweep_done    (cnt_sweep_done)
  );

  // random numbers from a fixed seed
  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic int unsigned rnd();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return int'((rng_state * 64'h2545_f491_4f6c_dd1d) >> 32);
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + rnd() % (high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  // commit reference model

  typedef struct {
    int ctx;
    logic [7:0] outcome;
    int beats;
    int row;
    bit inc_pass;
    bit inc_fail;
    bit inc_one_mm;
    bit inc_trim;
    int q30;
    int yield_bases;
    int seq;
  } rec_t;

  typedef struct {
    logic [1:0] kind;
    logic [47:0] addr;
    logic [5:0] beats;
    logic [MDK_WB_ROW_W-1:0] row;
    logic [15:0] ctx;
    logic [7:0] outcome;
    logic [9:0] records;
    logic [16:0] bytes;
    logic [7:0] flags;
  } cmd_t;

  typedef struct {
    logic [127:0] entry;
    int ring;
  } ring_evt_t;

  typedef struct {
    logic [3:0] src;
    logic [15:0] index;
    logic [15:0] seq;
    int ring;
  } err_t;

  typedef struct {
    int ring;
    logic [35:0] base;
  } chunk_t;

  typedef struct {
    logic [63:0] value;
    bit good;
  } free_t;

  // context and counter state
  bit m_open[CTXS];
  logic [35:0] m_base[CTXS];
  int m_fill[CTXS];
  int m_recs[CTXS];
  bit m_ctx_bad[CTXS];
  logic [ENTRY_W-1:0] m_ctx_raw[CTXS];
  int m_cnt[CTXS][6];
  longint m_total[CTXS][6];
  longint posted[CTXS][6];
  bit cnt_loose;
  bit flush_mode;
  int n_returned;
  int n_drain_done;
  bit m_cnt_bad[CTXS];
  logic [MDK_CR_W-1:0] m_cnt_raw[CTXS];

  // expected traffic
  cmd_t exp_cmd[$];
  logic [127:0] exp_cnt_evt[$];
  ring_evt_t exp_ctx_evt[$];
  err_t exp_ctx_err_cm[$];
  err_t exp_ctx_err_pf[$];
  err_t exp_ctx_err_rd[$];
  err_t exp_cnt_err[$];
  int exp_pulse[$];

  // record sequence of every write and release, in command order
  int exp_seq[$];

  // patrol scrub findings, which may fall between records
  cmd_t exp_scrub_cmd[$];
  err_t exp_scrub_err[$];
  err_t exp_pf_scrub_err[$];
  int m_scrub_idx;
  int m_pf_scrub_pos;
  int m_pf_scrub_last;
  bit m_pf_bad_pos[int];

  // free ring as the host sees it
  free_t gen_list[$];
  free_t produced[int];
  bit pf_flipped[int];
  chunk_t supply[$];
  int gen_ring;
  int prod_ring;
  int popped_ring;
  logic [35:0] next_base;
  logic [63:0] ring_mem[int];
  int seen_cons;
  bit host_starve;
  int host_one_every;
  int bad_entry_pct;

  // stimulus knobs
  int cmd_ready_pct;
  int rd_ready_pct;
  int ctx_evt_ready_pct;
  int cnt_evt_ready_pct;
  int read_err_per_mille;
  int read_lat_max;
  bit read_hold;
  int act_gap_max;

  // statistics
  int n_records;
  int n_cmds;
  int n_cpl;
  int n_full_cpl;
  int n_limit_cpl;
  int n_corrupt_cpl;
  int n_release;
  int n_cnt_evts;
  int n_ctx_evts;
  int n_read_errs;
  int n_stall_chunk;
  int n_evt_stall;
  int n_hazard;
  int n_drain_meet;
  int n_drain_fwd;
  int n_drain_quar;
  int n_flush_wait_decide;
  int n_chunks_taken;
  int n_descriptor_full;
  int cycle;
  bit trace;
  int first_accept;
  int last_accept;
  int last_progress;
  int last_ctx_done;

  function automatic int chunk_units();
    return (csr_chunk_size == MDK_CHUNK_4K) ? 128 : (csr_chunk_size == MDK_CHUNK_16K) ? 512 : 2048;
  endfunction

  function automatic logic [MDK_CE_PAR_W-1:0] ce_par(input logic [MDK_CE_DATA_W-1:0] data);
    logic [MDK_CE_PAR_W-1:0] parity;
    for (int byte_index = 0; byte_index < MDK_CE_PAR_W; byte_index++) begin
      parity[byte_index] = 1'b1;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (byte_index * 8 + bit_index < MDK_CE_DATA_W)
          parity[byte_index] ^= data[byte_index*8+bit_index];
      end
    end
    return parity;
  endfunction

  function automatic logic [MDK_CR_PAR_W-1:0] cr_par(input logic [MDK_CR_DATA_W-1:0] data);
    logic [MDK_CR_PAR_W-1:0] parity;
    for (int byte_index = 0; byte_index < MDK_CR_PAR_W; byte_index++) begin
      parity[byte_index] = 1'b1;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (byte_index * 8 + bit_index < MDK_CR_DATA_W)
          parity[byte_index] ^= data[byte_index*8+bit_index];
      end
    end
    return parity;
  endfunction

  function automatic logic [ENTRY_W-1:0] enc_entry(int ctx);
    logic [MDK_CE_DATA_W-1:0] data;
    data = '0;
    if (m_open[ctx]) begin
      data[MDK_CE_BASE+:MDK_CHUNK_BASE_W] = m_base[ctx];
      data[MDK_CE_FILL+:MDK_FILL_W] = MDK_FILL_W'(m_fill[ctx]);
      data[MDK_CE_RECS+:MDK_RECS_W] = MDK_RECS_W'(m_recs[ctx]);
      data[MDK_CE_OPEN] = 1'b1;
    end
    return {m_open[ctx], ce_par(data), data};
  endfunction

  function automatic logic [MDK_CR_DATA_W-1:0] cnt_data(int ctx);
    logic [MDK_CR_DATA_W-1:0] data;
    data = '0;
    data[MDK_CR_PASS+:10] = 10'(m_cnt[ctx][F_PASS]);
    data[MDK_CR_FAIL+:10] = 10'(m_cnt[ctx][F_FAIL]);
    data[MDK_CR_ONE_MM+:10] = 10'(m_cnt[ctx][F_ONE_MM]);
    data[MDK_CR_TRIM+:10] = 10'(m_cnt[ctx][F_TRIM]);
    data[MDK_CR_Q30+:14] = 14'(m_cnt[ctx][F_Q30]);
    data[MDK_CR_YIELD+:14] = 14'(m_cnt[ctx][F_YIELD]);
    return data;
  endfunction

  function automatic logic [MDK_CR_W-1:0] enc_row(int ctx);
    logic [MDK_CR_DATA_W-1:0] data;
    data = cnt_data(ctx);
    return {cr_par(data), data};
  endfunction

  function automatic logic [127:0] evt_word0(logic [7:0] kind, int ctx);
    return {96'd0, 8'h00, 16'(ctx), kind};
  endfunction

  function automatic void push_cpl(int ctx, logic [35:0] base, int fill, int recs,
                                   logic [7:0] flags);
    cmd_t cmd;
    cmd.kind = MDK_CMD_CPL;
    cmd.addr = {base, 12'd0};
    cmd.beats = '0;
    cmd.row = '0;
    cmd.ctx = 16'(ctx);
    cmd.outcome = '0;
    cmd.records = 10'(recs);
    cmd.bytes = 17'(fill * 32);
    cmd.flags = flags;
    exp_cmd.push_back(cmd);
  endfunction

  // free ring entries, generated ahead of the host and of the model
  function automatic void gen_next();
    free_t entry;
    logic [63:0] value;
    int step;
    step = chunk_units() / 128;
    if (chance(bad_entry_pct)) begin
      value = {16'd0, next_base, 12'd0};
      case (rnd() % 3)
        0: value[63:48] = 16'(urange(1, 65535));
        1: value[11:0] = 12'(urange(1, 4095));
        default: begin
          if (step > 1) value[12+:4] = 4'(urange(1, step - 1));
          else value[63] = 1'b1;
        end
      endcase
      entry.value = value;
      entry.good  = 1'b0;
      exp_ctx_evt.push_back('{evt_word0(MDK_EVT_FREE_BAD, 0) | {32'd0, value, 32'd0}, gen_ring});
      exp_ctx_err_pf.push_back('{MDK_ERR_FREE_ENTRY, 16'(gen_ring % (1 << csr_free_log2)), 16'd0,
                               gen_ring});
    end else begin
      entry.value = {16'd0, next_base, 12'd0};
      entry.good  = 1'b1;
      supply.push_back('{gen_ring, next_base});
      next_base = next_base + 36'(step * urange(1, 3));
    end
    gen_list.push_back(entry);
    gen_ring++;
  endfunction

  function automatic logic [35:0] next_chunk();
    chunk_t chunk;
    while (supply.size() == 0) gen_next();
    chunk = supply.pop_front();
    popped_ring = chunk.ring;
    n_chunks_taken++;
    return chunk.base;
  endfunction

  // one record through commit
  function automatic void model_commit(rec_t r);
    int c;
    int f;
    int units_now;
    bit cbad;
    bit rbad;
    bit quar;
    bit release_only;
    bit use_q;
    logic [ENTRY_W-1:0] raw;
    logic [47:0] addr;
    cmd_t cmd;
    int add[6];
    bit half;

    c = r.ctx;
    units_now = chunk_units();
    if (trace) begin
      $display(
          "%0d: model seq %0d ctx %0d beats %0d outcome %h ctx_bad %0b cnt_bad %0b q_ctx_bad %0b q_cnt_bad %0b",
          cycle, r.seq, c, r.beats, r.outcome, m_ctx_bad[c], m_cnt_bad[c], m_ctx_bad[QUAR],
          m_cnt_bad[QUAR]);
    end
    cbad = m_ctx_bad[c];
    rbad = m_cnt_bad[c];
    quar = cbad || rbad;
    f = (quar || c == QUAR) ? QUAR : c;
    use_q = quar && c != QUAR;
    n_records++;

    // an open chunk behind a corrupt entry is closed with the fields as read,
    // whatever the upset did to the stored open bit
    if (cbad) begin
      exp_ctx_err_cm.push_back('{MDK_ERR_CONTEXT, 16'(c), 16'(r.seq), 0});
      if (c != QUAR) begin
        raw = m_ctx_raw[c];
        if (m_open[c]) begin
          push_cpl(c, raw[MDK_CE_BASE+:36], int'(raw[MDK_CE_FILL+:11]), int'(raw[MDK_CE_RECS+:10]),
                   8'(1 << MDK_CPLF_CORRUPT));
          n_corrupt_cpl++;
        end
        m_open[c] = 1'b0;
        m_ctx_bad[c] = 1'b0;
      end
    end
    if (use_q && m_ctx_bad[QUAR])
      exp_ctx_err_cm.push_back('{MDK_ERR_CONTEXT, 16'(QUAR), 16'(r.seq), 0});

    release_only = (r.outcome[1:0] == MDK_OUT_DROPPED) && !quar;
    if (release_only) begin
      cmd.kind = MDK_CMD_RELEASE;
      cmd.addr = '0;
      cmd.beats = 6'(r.beats);
      cmd.row = MDK_WB_ROW_W'(r.row);
      cmd.ctx = 16'(c);
      cmd.outcome = r.outcome;
      cmd.records = '0;
      cmd.bytes = '0;
      cmd.flags = '0;
      exp_cmd.push_back(cmd);
      exp_seq.push_back(r.seq);
      exp_pulse.push_back(1);
      n_release++;
    end else begin
      if (f == QUAR && m_ctx_bad[QUAR]) begin
        raw = m_ctx_raw[QUAR];
        if (m_open[QUAR]) begin
          push_cpl(QUAR, raw[MDK_CE_BASE+:36], int'(raw[MDK_CE_FILL+:11]),
                   int'(raw[MDK_CE_RECS+:10]), 8'(1 << MDK_CPLF_CORRUPT));
          n_corrupt_cpl++;
        end
        m_open[QUAR] = 1'b0;
        m_ctx_bad[QUAR] = 1'b0;
      end
      if (m_open[f] && m_fill[f] + r.beats <= units_now) begin
        addr = {m_base[f], 12'd0} + 48'(m_fill[f] * 32);
        m_fill[f] += r.beats;
        m_recs[f]++;
      end else begin
        if (m_open[f]) begin
          push_cpl(f, m_base[f], m_fill[f], m_recs[f], 8'd0);
          n_cpl++;
        end
        m_base[f] = next_chunk();
        m_open[f] = 1'b1;
        m_fill[f] = r.beats;
        m_recs[f] = 1;
        addr = {m_base[f], 12'd0};
      end
      cmd.kind = MDK_CMD_WRITE;
      cmd.addr = addr;
      cmd.beats = 6'(r.beats);
      cmd.row = MDK_WB_ROW_W'(r.row);
      cmd.ctx = 16'(f);
      cmd.outcome = quar ? {1'b1, r.outcome[6:2], MDK_OUT_QUARANTINED} : r.outcome;
      cmd.records = '0;
      cmd.bytes = '0;
      cmd.flags = '0;
      exp_cmd.push_back(cmd);
      exp_seq.push_back(r.seq);
      if (m_fill[f] == units_now || m_recs[f] == CHUNK_RECORDS_MAX) begin
        push_cpl(f, m_base[f], m_fill[f], m_recs[f], 8'd0);
        m_open[f] = 1'b0;
        n_full_cpl++;
        if (m_recs[f] == CHUNK_RECORDS_MAX) n_limit_cpl++;
      end
      exp_pulse.push_back((f == QUAR) ? 2 : 0);
    end

    // counters
    if (rbad) begin
      exp_cnt_evt.push_back(evt_word0(MDK_EVT_COUNTERS_SUSPECT, c) | {19'd0, m_cnt_raw[c], 32'd0});
      exp_cnt_err.push_back('{MDK_ERR_COUNTER, 16'(c), 16'(r.seq), 0});
      for (int field = 0; field < 6; field++) begin
        m_total[c][field] -= longint'(m_cnt[c][field]);
        m_cnt[c][field] = 0;
      end
      m_cnt_bad[c] = 1'b0;
    end
    if (use_q && m_cnt_bad[QUAR]) begin
      exp_cnt_evt.push_back(evt_word0(MDK_EVT_COUNTERS_SUSPECT, QUAR
                            ) | {19'd0, m_cnt_raw[QUAR], 32'd0});
      exp_cnt_err.push_back('{MDK_ERR_COUNTER, 16'(QUAR), 16'(r.seq), 0});
      for (int field = 0; field < 6; field++) begin
        m_total[QUAR][field] -= longint'(m_cnt[QUAR][field]);
        m_cnt[QUAR][field] = 0;
      end
      m_cnt_bad[QUAR] = 1'b0;
    end
    add[F_PASS] = quar ? 1 : int'(r.inc_pass);
    add[F_FAIL] = quar ? 0 : int'(r.inc_fail);
    add[F_ONE_MM] = int'(r.inc_one_mm);
    add[F_TRIM] = int'(r.inc_trim);
    add[F_Q30] = r.q30;
    add[F_YIELD] = r.yield_bases;
    half = 1'b0;
    for (int field = 0; field < 6; field++) begin
      m_total[f][field] += longint'(add[field]);
      m_cnt[f][field] += add[field];
      if (m_cnt[f][field] >= ((field >= F_Q30) ? 8192 : 512)) half = 1'b1;
    end
    if (half && !cnt_loose) begin
      exp_cnt_evt.push_back(evt_word0(MDK_EVT_COUNTERS, f
                            ) | {18'd0, 14'(m_cnt[f][F_YIELD]), 8'd0, 14'(m_cnt[f][F_Q30]),
                                 10'(m_cnt[f][F_TRIM]), 2'd0, 10'(m_cnt[f][F_ONE_MM]),
                                 10'(m_cnt[f][F_FAIL]), 10'(m_cnt[f][F_PASS]), 32'd0});
    end
    if (half) begin
      for (int field = 0; field < 6; field++) m_cnt[f][field] = 0;
    end
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < CTXS; c++) begin
      m_open[c] = 1'b0;
      m_base[c] = '0;
      m_fill[c] = 0;
      m_recs[c] = 0;
      m_ctx_bad[c] = 1'b0;
      m_cnt_bad[c] = 1'b0;
      for (int field = 0; field < 6; field++) begin
        m_cnt[c][field]   = 0;
        m_total[c][field] = 0;
        posted[c][field]  = 0;
      end
    end
    exp_cmd.delete();
    exp_cnt_evt.delete();
    exp_ctx_evt.delete();
    exp_ctx_err_cm.delete();
    exp_ctx_err_pf.delete();
    exp_ctx_err_rd.delete();
    read_draining = 1'b0;
    exp_cnt_err.delete();
    exp_pulse.delete();
    exp_seq.delete();
    exp_scrub_cmd.delete();
    exp_scrub_err.delete();
    exp_pf_scrub_err.delete();
    m_scrub_idx = 0;
    m_pf_scrub_pos = 0;
    m_pf_scrub_last = -1;
    m_pf_bad_pos.delete();
    gen_list.delete();
    produced.delete();
    pf_flipped.delete();
    supply.delete();
    ring_mem.delete();
    gen_ring = 0;
    prod_ring = 0;
    popped_ring = -1;
    seen_cons = 0;
  endfunction

  // drivers

  rec_t act_q[$];
  rec_t act_cur;
  bit act_taken;
  int act_gap;
  int seq_next;
  int row_next;
  bit act_pause;

  typedef struct {
    logic [47:0] addr;
    int beats;
    int due;
  } rreq_t;

  rreq_t rd_q[$];
  int rd_beat;
  bit read_draining;
  int resume_delay;

  function automatic logic [63:0] ring_word(logic [47:0] addr);
    longint unsigned offset;
    int slot;
    offset = longint'(addr) - longint'(csr_free_base);
    if (addr < csr_free_base || offset >= (64'd8 << csr_free_log2)) return 64'hffff_dead_0000_0001;
    slot = int'(offset >> 3);
    if (!ring_mem.exists(slot)) return {16'hbad0, 16'(slot), 32'h0000_0001};
    return ring_mem[slot];
  endfunction

  // stimulus changes on the falling edge
  bit act_valid_n;
  bit rdat_last_n;

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      act_valid_n = act_cmt_valid;

      // commit request
      if (act_taken) begin
        act_cmt_valid <= 1'b0;
        act_valid_n = 1'b0;
        act_taken = 1'b0;
        act_gap = (act_gap_max == 0) ? 0 : (chance(60) ? 0 : urange(0, act_gap_max));
      end
      if (!act_valid_n && !act_pause && act_q.size() != 0) begin
        if (act_gap != 0) begin
          act_gap--;
        end else begin
          act_cur = act_q.pop_front();
          act_cmt_valid <= 1'b1;
          act_valid_n = 1'b1;
          act_cmt_ctx <= MDK_CTX_W'(act_cur.ctx);
          act_cmt_outcome <= act_cur.outcome;
          act_cmt_beats <= 6'(act_cur.beats);
          act_cmt_row <= MDK_WB_ROW_W'(act_cur.row);
          act_cmt_inc_pass <= act_cur.inc_pass;
          act_cmt_inc_fail <= act_cur.inc_fail;
          act_cmt_inc_one_mm <= act_cur.inc_one_mm;
          act_cmt_inc_trim <= act_cur.inc_trim;
          act_cmt_q30 <= 10'(act_cur.q30);
          act_cmt_yield <= 10'(act_cur.yield_bases);
          act_cmt_seq <= 16'(act_cur.seq);
          act_cmt_ss_valid <= act_cur.ctx == UNDET;
          act_cmt_ss_key <= {16'(rnd()), 32'(rnd())};
        end
      end

      // sinks
      axw_cmd_ready <= chance(cmd_ready_pct);
      axw_rd_ready <= chance(rd_ready_pct);
      rng_ctx_evt_ready <= chance(ctx_evt_ready_pct);
      rng_cnt_evt_ready <= chance(cnt_evt_ready_pct);

      // consumed ring slots are poisoned again
      while (seen_cons != int'(ctx_free_cons)) begin
        ring_mem[seen_cons%(1<<csr_free_log2)] = {16'hdead, 16'(seen_cons), 32'h0000_0001};
        seen_cons = (seen_cons + 1) % 65536;
      end

      // host fills the free ring, in bursts or one entry at a time
      if (!host_starve && host_one_every != 0) begin
        if (cycle % host_one_every == 0 &&
            ((prod_ring - int'(ctx_free_cons)) & 32'hffff) < (1 << csr_free_log2)) begin
          if (gen_list.size() == 0) gen_next();
          produced[prod_ring] = gen_list[0];
          ring_mem[(prod_ring&32'hffff)%(1<<csr_free_log2)] = gen_list.pop_front().value;
          prod_ring++;
          csr_free_prod <= 16'(prod_ring);
        end
      end else if (!host_starve && chance(40)) begin
        for (int burst = urange(1, 6); burst > 0; burst--) begin
          if (((prod_ring - int'(ctx_free_cons)) & 32'hffff) < (1 << csr_free_log2)) begin
            if (gen_list.size() == 0) gen_next();
            produced[prod_ring] = gen_list[0];
            ring_mem[(prod_ring&32'hffff)%(1<<csr_free_log2)] = gen_list.pop_front().value;
            prod_ring++;
          end
        end
        csr_free_prod <= 16'(prod_ring);
      end

      // read data, in order, after a random latency
      axw_rdat_valid <= 1'b0;
      axw_rdat_last  <= 1'b0;
      axw_rdat_err   <= 1'b0;
      axw_rdat_data  <= '0;
      if (!read_hold && rd_q.size() != 0 && cycle >= rd_q[0].due && chance(80)) begin
        for (int lane = 0; lane < 4; lane++) begin
          axw_rdat_data[64*lane+:64] <= ring_word(rd_q[0].addr + 48'(32 * rd_beat + 8 * lane));
        end
        axw_rdat_valid <= 1'b1;
        rdat_last_n = rd_beat == rd_q[0].beats - 1;
        axw_rdat_last <= rdat_last_n;
        // one error per failed batch, so that every error is logged
        if (read_err_per_mille != 0 && !read_draining && !ctx_pf_stopped &&
            (rnd() % 1000) < read_err_per_mille) begin
          read_draining = 1'b1;
          axw_rdat_err  <= 1'b1;
          axw_rdat_data <= {8{32'hbad0_bad0}};
          n_read_errs++;
        end
        if (rdat_last_n) begin
          void'(rd_q.pop_front());
          rd_beat = 0;
        end else begin
          rd_beat++;
        end
      end

      // software resumes prefetch some time after it stops
      csr_cmd_resume <= 1'b0;
      if (ctx_pf_stopped) begin
        if (resume_delay == 0) resume_delay = urange(5, 200);
        else if (--resume_delay == 0) csr_cmd_resume <= 1'b1;
      end
    end
  end

  // monitors, sampled on the rising edge

  function automatic string cmd_text(cmd_t cmd);
    return $sformatf(
        "kind %0d addr %h beats %0d row %0d ctx %0d outcome %h records %0d bytes %0d flags %h",
        cmd.kind,
        cmd.addr,
        cmd.beats,
        cmd.row,
        cmd.ctx,
        cmd.outcome,
        cmd.records,
        cmd.bytes,
        cmd.flags
    );
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cmd_t got;
      cmd_t want;
      err_t err_want;

      // commit handshake feeds the model
      if (act_cmt_valid && ctx_cmt_ready) begin
        if (first_accept < 0) first_accept = cycle;
        last_accept = cycle;
        model_commit(act_cur);
        act_taken = 1'b1;
        last_progress = cycle;
      end
      if (u_ctx.ctx_valid_s3 && u_ctx.ctx_open && !u_ctx.ctx_head_valid) n_stall_chunk++;
      if (u_ctx.ctx_valid_s3 && u_ctx.cnt_ctx_stall) n_evt_stall++;
      if (u_ctx.ctx_decide && u_ctx.ctx_flush_busy) n_flush_wait_decide++;
      if (u_ctx.u_prefetch.prefetch_descriptor_full) n_descriptor_full++;
      if (u_cnt.cnt_drain_issue && u_cnt.cnt_valid_s1 && u_cnt.cnt_drain_idx == u_cnt.cnt_ctx_s1) n_drain_meet++;
      if (u_cnt.cnt_decide && u_cnt.cnt_use_q && u_cnt.cnt_q_drained_s3) n_drain_quar++;
      if (u_cnt.cnt_drain_issue && u_cnt.cnt_drain_sample && u_cnt.cnt_write_s5 && u_cnt.cnt_ram_write_s4 &&
          u_cnt.cnt_fwd_ctx == u_cnt.cnt_drain_idx[MDK_SAMPLE_W-1:0]) begin
        n_drain_fwd++;
      end
      if (u_ctx.ctx_accept && u_ctx.ctx_valid_s4 && u_ctx.ctx_ram_write_s4 &&
          u_ctx.ctx_forward_context == u_ctx.ctx_context_s0[MDK_SAMPLE_W-1:0] &&
          !u_ctx.ctx_context_s0[MDK_SAMPLE_W]) begin
        n_hazard++;
      end

      // commands in commit order
      if (ctx_cmd_valid && axw_cmd_ready) begin
        got = '{
            ctx_cmd_kind,
            ctx_cmd_addr,
            ctx_cmd_beats,
            ctx_cmd_row,
            ctx_cmd_ctx,
            ctx_cmd_outcome,
            ctx_cmd_records,
            ctx_cmd_bytes,
            ctx_cmd_flags
        };
        // after the closes, a flush returns prefetched chunks in ring order
        if (exp_cmd.size() == 0 && flush_mode && supply.size() != 0) begin
          chunk_t chunk;
          chunk = supply.pop_front();
          exp_cmd.push_back('{MDK_CMD_CPL, {chunk.base, 12'd0}, 6'd0, '0, 16'd0, 8'd0, 10'd0, 17'd0,
                            8'(1 << MDK_CPLF_RETURNED)});
          popped_ring = chunk.ring;
          n_returned++;
        end
        if (exp_scrub_cmd.size() != 0 && got === exp_scrub_cmd[0]) begin
          want = exp_scrub_cmd.pop_front();
        end else begin
          if (exp_cmd.size() == 0) $fatal(1, "unexpected command: %s", cmd_text(got));
          want = exp_cmd.pop_front();
        end
        if (got !== want) begin
          $fatal(1, "command mismatch at cycle %0d\n  got  %s\n  want %s", cycle, cmd_text(got),
                 cmd_text(want));
        end
        if (got.kind != MDK_CMD_CPL) begin
          if (exp_seq.size() == 0 || int'(ctx_cmd_seq) != (exp_seq[0] & 32'hffff)) begin
            $fatal(1, "command sequence %0d, want %0d", ctx_cmd_seq, exp_seq[0]);
          end
          void'(exp_seq.pop_front());
        end else if (ctx_cmd_seq !== '0) begin
          $fatal(1, "completion with sequence %0d", ctx_cmd_seq);
        end
        n_cmds++;
        last_progress = cycle;
      end

      // counter events in commit order, checked only by their sums while drains
      // run under traffic
      if (cnt_evt_valid && rng_cnt_evt_ready) begin
        if (cnt_evt_entry[7:0] == MDK_EVT_COUNTERS) begin
          int owner;
          owner = int'(cnt_evt_entry[23:8]);
          posted[owner][F_PASS] += longint'(cnt_evt_entry[32+:10]);
          posted[owner][F_FAIL] += longint'(cnt_evt_entry[42+:10]);
          posted[owner][F_ONE_MM] += longint'(cnt_evt_entry[52+:10]);
          posted[owner][F_TRIM] += longint'(cnt_evt_entry[64+:10]);
          posted[owner][F_Q30] += longint'(cnt_evt_entry[74+:14]);
          posted[owner][F_YIELD] += longint'(cnt_evt_entry[96+:14]);
        end
        if (cnt_evt_entry[7:0] == MDK_EVT_DRAIN_DONE) n_drain_done++;
        if (!cnt_loose) begin
          if (exp_cnt_evt.size() == 0) $fatal(1, "unexpected counter event %h", cnt_evt_entry);
          if (cnt_evt_entry !== exp_cnt_evt[0]) begin
            $fatal(1, "counter event mismatch\n  got  %h\n  want %h", cnt_evt_entry,
                   exp_cnt_evt[0]);
          end
          void'(exp_cnt_evt.pop_front());
        end else if (cnt_evt_entry[7:0] == MDK_EVT_COUNTERS_SUSPECT) begin
          $fatal(1, "counter row suspect without an upset: %h", cnt_evt_entry);
        end
        n_cnt_evts++;
      end

      // free ring events in ring order
      if (ctx_evt_valid && rng_ctx_evt_ready) begin
        if (exp_ctx_evt.size() == 0) $fatal(1, "unexpected context event %h", ctx_evt_entry);
        if (ctx_evt_entry !== exp_ctx_evt[0].entry) begin
          for (int index = 0; index < exp_ctx_evt.size() && index < 6; index++) begin
            $display("  expected %h ring %0d", exp_ctx_evt[index].entry, exp_ctx_evt[index].ring);
          end
          $fatal(1, "context event mismatch\n  got  %h\n  want %h (ring %0d)", ctx_evt_entry,
                 exp_ctx_evt[0].entry, exp_ctx_evt[0].ring);
        end
        last_ctx_done = exp_ctx_evt[0].ring;
        void'(exp_ctx_evt.pop_front());
        n_ctx_evts++;
      end

      // errors, per source
      if (ctx_err_valid) begin
        if (ctx_err_src == MDK_ERR_CONTEXT && exp_scrub_err.size() != 0 &&
            ctx_err_index === exp_scrub_err[0].index && ctx_err_seq === 16'd0) begin
          err_want = exp_scrub_err.pop_front();
        end else if (ctx_err_src == MDK_ERR_PREFETCH && exp_pf_scrub_err.size() != 0 &&
                     ctx_err_index === exp_pf_scrub_err[0].index) begin
          err_want = exp_pf_scrub_err.pop_front();
        end else if (ctx_err_src == MDK_ERR_CONTEXT) begin
          if (exp_ctx_err_cm.size() == 0) $fatal(1, "unexpected context error %0d", ctx_err_index);
          err_want = exp_ctx_err_cm.pop_front();
        end else if (ctx_err_src == MDK_ERR_READ_RESP) begin
          if (exp_ctx_err_rd.size() == 0) $fatal(1, "unexpected read error %0d", ctx_err_index);
          err_want = exp_ctx_err_rd.pop_front();
        end else begin
          if (exp_ctx_err_pf.size() == 0) begin
            $fatal(1, "unexpected prefetch error src %0d index %0d", ctx_err_src, ctx_err_index);
          end
          err_want = exp_ctx_err_pf.pop_front();
        end
        if (ctx_err_src !== err_want.src || ctx_err_index !== err_want.index ||
            ctx_err_seq !== err_want.seq) begin
          $fatal(1, "context error mismatch: got src %0d index %0d seq %0d, want %0d %0d %0d",
                 ctx_err_src, ctx_err_index, ctx_err_seq, err_want.src, err_want.index,
                 err_want.seq);
        end
      end
      if (cnt_err_valid) begin
        if (exp_cnt_err.size() == 0) $fatal(1, "unexpected counter error %0d", cnt_err_index);
        err_want = exp_cnt_err.pop_front();
        if (cnt_err_src !== err_want.src || cnt_err_index !== err_want.index ||
            cnt_err_seq !== err_want.seq) begin
          $fatal(1, "counter error mismatch: got src %0d index %0d seq %0d, want %0d %0d %0d",
                 cnt_err_src, cnt_err_index, cnt_err_seq, err_want.src, err_want.index,
                 err_want.seq);
        end
      end

      // one outcome pulse per record
      if (ctx_rec_delivered || ctx_rec_dropped || ctx_rec_quarantined) begin
        int kind;
        kind = ctx_rec_delivered ? 0 : ctx_rec_dropped ? 1 : 2;
        if (exp_pulse.size() == 0) $fatal(1, "unexpected outcome pulse");
        if (kind != exp_pulse[0]) $fatal(1, "outcome pulse %0d, want %0d", kind, exp_pulse[0]);
        void'(exp_pulse.pop_front());
      end

      // a failed beat is logged with the slot of the first entry not taken,
      // and the batch in flight drains before reads start again
      if (axw_rdat_valid && axw_rdat_err) begin
        exp_ctx_err_rd.push_back('{MDK_ERR_READ_RESP,
                                 16'(int'(ctx_free_cons) % (1 << csr_free_log2)), 16'd0, 0});
      end
      if (read_draining && rd_q.size() == 0 && !ctx_rd_valid && !axw_rdat_valid)
        read_draining = 1'b0;

      // free ring reads stay inside the ring and a page
      if (ctx_rd_valid && axw_rd_ready) begin
        rreq_t req;
        longint unsigned ring_end;
        ring_end = longint'(csr_free_base) + (64'd8 << csr_free_log2);
        if (ctx_rd_addr[4:0] != 0) $fatal(1, "free ring read %h not beat aligned", ctx_rd_addr);
        if (int'(ctx_rd_addr[11:0]) + (int'(ctx_rd_len) + 1) * 32 > 4096) begin
          $fatal(1, "free ring read %h len %0d crosses 4 KiB", ctx_rd_addr, ctx_rd_len);
        end
        if (longint'(ctx_rd_addr) + 32 <= longint'(csr_free_base) ||
            longint'(ctx_rd_addr) + 32 * (longint'(ctx_rd_len)) >= ring_end) begin
          $fatal(1, "free ring read %h len %0d outside the ring", ctx_rd_addr, ctx_rd_len);
        end
        req.addr  = ctx_rd_addr;
        req.beats = int'(ctx_rd_len) + 1;
        req.due   = cycle + int'(urange(1, read_lat_max));
        if (rd_q.size() != 0 && req.due < rd_q[rd_q.size()-1].due)
          req.due = rd_q[rd_q.size()-1].due;
        rd_q.push_back(req);
      end

      if (exp_cmd.size() == 0 && act_q.size() == 0 && !act_cmt_valid) last_progress = cycle;
      if ((cycle - last_progress) > STALL_LIMIT) begin
        $display("  gap %0d pause %0b taken %0b", act_gap, act_pause, act_taken);
        $display(
            "  ready %0b valid %0b v3 %0b open %0b head %0b cnt_stall %0b hold %0b ph %0d cons %0d prod %0d stopped %0b draining %0b iss %0d ram %0d",
            ctx_cmt_ready, act_cmt_valid, u_ctx.ctx_valid_s3, u_ctx.ctx_open, u_ctx.ctx_head_valid,
            cnt_ctx_stall, u_ctx.ctx_hold, u_ctx.ctx_phase, ctx_free_cons, csr_free_prod,
            ctx_pf_stopped, u_ctx.u_prefetch.prefetch_draining,
            u_ctx.u_prefetch.prefetch_issue_state, u_ctx.u_prefetch.prefetch_ram_count);
        $fatal(1, "no progress for %0d cycles, %0d commands and %0d records waiting", STALL_LIMIT,
               exp_cmd.size(), act_q.size());
      end
      if (u_ctx.ctx_phase != u_cnt.cnt_phase)
        $fatal(1, "counter phase %0d, context phase %0d", u_cnt.cnt_phase, u_ctx.ctx_phase);
      if (cycle > MAX_CYCLES) $fatal(1, "watchdog: test ran past %0d cycles", MAX_CYCLES);
    end
  end

  // test steps

  function automatic rec_t make_record(int ctx, int beats);
    rec_t r;
    int   kind;
    r.ctx = ctx;
    r.beats = beats;
    r.row = row_next;
    row_next = (row_next + beats) % MDK_WB_ROWS;
    r.seq = seq_next;
    seq_next = (seq_next + 1) % 65536;
    kind = int'(rnd() % 100);
    r.outcome = 8'(rnd()) & 8'h7c;
    if (ctx == QUAR) r.outcome[1:0] = MDK_OUT_QUARANTINED;
    else if (kind < 15) r.outcome[1:0] = MDK_OUT_DROPPED;
    else if (kind < 25) r.outcome[1:0] = MDK_OUT_FLAGGED;
    else r.outcome[1:0] = MDK_OUT_DELIVERED;
    r.inc_pass = r.outcome[1:0] == MDK_OUT_DELIVERED || r.outcome[1:0] == MDK_OUT_QUARANTINED;
    r.inc_fail = !r.inc_pass;
    r.inc_one_mm = chance(20);
    r.inc_trim = chance(30);
    r.yield_bases = chance(10) ? int'(urange(900, 1023)) : int'(urange(0, 400));
    r.q30 = chance(10) ? int'(urange(0, 1023)) : int'(urange(0, r.yield_bases));
    return r;
  endfunction

  function automatic int pick_ctx(int hot_pct);
    int roll;
    roll = int'(rnd() % 100);
    if (roll < hot_pct) return int'(urange(0, 2));
    if (roll < hot_pct + 5) return UNDET;
    if (roll < hot_pct + 10) return QUAR;
    return int'(urange(0, MDK_SAMPLES - 1));
  endfunction

  function automatic int pick_beats();
    int roll;
    roll = int'(rnd() % 100);
    if (roll < 40) return int'(urange(1, 4));
    if (roll < 70) return 12;
    return int'(urange(1, 32));
  endfunction

  task automatic queue_random(int count, int hot_pct);
    for (int index = 0; index < count; index++)
      act_q.push_back(make_record(pick_ctx(hot_pct), pick_beats()));
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // wait until every record is committed and every expected output seen
  task automatic drain();
    int waited;
    waited = 0;
    while (act_q.size() != 0 || act_cmt_valid || !ctx_idle || !cnt_idle || exp_cmd.size() != 0 ||
           exp_cnt_evt.size() != 0 || exp_pulse.size() != 0 || exp_ctx_err_cm.size() != 0 ||
           exp_cnt_err.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 2 * STALL_LIMIT) begin
        $fatal(1, "drain stuck: %0d records, %0d commands, %0d counter events, ctx_idle %0b",
               act_q.size(), exp_cmd.size(), exp_cnt_evt.size(), ctx_idle);
      end
    end
    wait_cycles(8);
  endtask

  task automatic apply_reset(logic [1:0] chunk_size, int ring_log2, logic [47:0] ring_base,
                             bit first_access);
    @(negedge clk);
    rst_n <= 1'b0;
    act_cmt_valid <= 1'b0;
    act_taken = 1'b0;
    rd_q.delete();
    rd_beat = 0;
    axw_rdat_valid <= 1'b0;
    axw_rdat_last  <= 1'b0;
    axw_rdat_err   <= 1'b0;
    csr_cmd_resume <= 1'b0;
    resume_delay = 0;
    model_reset();
    csr_chunk_size <= chunk_size;
    csr_free_log2  <= 4'(ring_log2);
    csr_free_base  <= ring_base;
    csr_free_prod  <= '0;
    next_base = 36'h00100 + 36'(urange(0, 255) * 16);
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    if (!first_access) return;
    act_cur = make_record(5, 4);
    act_cmt_valid <= 1'b1;
    act_cmt_ctx <= MDK_CTX_W'(act_cur.ctx);
    act_cmt_outcome <= act_cur.outcome;
    act_cmt_beats <= 6'(act_cur.beats);
    act_cmt_row <= MDK_WB_ROW_W'(act_cur.row);
    act_cmt_inc_pass <= act_cur.inc_pass;
    act_cmt_inc_fail <= act_cur.inc_fail;
    act_cmt_inc_one_mm <= act_cur.inc_one_mm;
    act_cmt_inc_trim <= act_cur.inc_trim;
    act_cmt_q30 <= 10'(act_cur.q30);
    act_cmt_yield <= 10'(act_cur.yield_bases);
    act_cmt_seq <= 16'(act_cur.seq);
    act_cmt_ss_valid <= 1'b0;
  endtask

  // an access arrives in the first cycle after reset, and the port must stay
  // closed until both sweeps end
  task automatic check_first_cycle();
    @(posedge clk);
    if (ctx_cmt_ready) $fatal(1, "commit ready in the first cycle after reset");
    while (!(ctx_sweep_done && cnt_sweep_done)) begin
      if (ctx_cmt_ready) $fatal(1, "commit ready before the sweeps ended");
      @(posedge clk);
    end
  endtask

  // upsets in stored state, applied while commit is idle

  // a record in commit that will still write the context's entry
  function automatic bit ctx_write_pending(int ctx);
    return (act_cmt_valid && ctx_cmt_ready && int'(act_cmt_ctx) == ctx) ||
        (u_ctx.ctx_valid_s0 && int'(u_ctx.ctx_context_s0) == ctx) ||
        (u_ctx.ctx_valid_s1 && int'(u_ctx.ctx_context_s1) == ctx) ||
        ((u_ctx.ctx_valid_s2 || u_ctx.ctx_valid_s3) && int'(u_ctx.ctx_context_s2) == ctx) ||
        ((u_ctx.ctx_valid_s4 || u_ctx.ctx_valid_s5 || u_ctx.ctx_valid_s6) &&
         u_ctx.ctx_ram_write_s4 && int'(u_ctx.ctx_forward_context) == ctx);
  endfunction

  // an upset changes a gated register with its enable low, which the
  // register checker would report, so checks are off across the next edge
  task automatic register_upset_begin();
    $assertoff;
  endtask

  task automatic register_upset_end();
    @(posedge clk);
    @(negedge clk);
    $asserton;
  endtask

  task automatic flip_ctx(int ctx, int bit_index);
    logic [ENTRY_W-1:0] stored;
    if (trace) $display("%0d: flip context %0d bit %0d", cycle, ctx, bit_index);
    stored = enc_entry(ctx);
    if (m_ctx_bad[ctx]) stored = m_ctx_raw[ctx];
    if (ctx < MDK_SAMPLES) begin
      u_ctx.u_entries.flip_bit(ctx, bit_index);
    end else begin
      register_upset_begin();
      if (ctx == UNDET)
        u_ctx.u_undetermined_entry.reg_value[bit_index] =
            ~u_ctx.u_undetermined_entry.reg_value[bit_index];
      else
        u_ctx.u_quarantine_entry.reg_value[bit_index] =
            ~u_ctx.u_quarantine_entry.reg_value[bit_index];
      register_upset_end();
    end
    m_ctx_raw[ctx] = stored ^ (ENTRY_W'(1) << bit_index);
    m_ctx_bad[ctx] = 1'b1;
  endtask

  task automatic flip_cnt(int ctx, int bit_index);
    logic [MDK_CR_W-1:0] stored;
    if (trace) $display("%0d: flip counters %0d bit %0d", cycle, ctx, bit_index);
    stored = enc_row(ctx);
    if (m_cnt_bad[ctx]) stored = m_cnt_raw[ctx];
    if (ctx < MDK_SAMPLES) begin
      u_cnt.u_rows.flip_bit(ctx, bit_index);
    end else begin
      register_upset_begin();
      if (ctx == UNDET)
        u_cnt.u_undet_row.reg_value[bit_index] = ~u_cnt.u_undet_row.reg_value[bit_index];
      else u_cnt.u_quar_row.reg_value[bit_index] = ~u_cnt.u_quar_row.reg_value[bit_index];
      register_upset_end();
    end
    m_cnt_raw[ctx] = stored ^ (MDK_CR_W'(1) << bit_index);
    m_cnt_bad[ctx] = 1'b1;
  endtask

  // upset in a prefetch row that is still in its bank
  task automatic flip_prefetch(int depth_max = 0);
    int rows;
    int position;
    int ring;
    int bit_index;
    int bank;
    int bank_row;
    int mark_row;
    int mark_column;
    bit in_mark;
    logic [63:0] row;
    rows = int'(9'(u_ctx.u_prefetch.prefetch_write_ptr - u_ctx.u_prefetch.prefetch_read_ptr));
    if (rows < 2) return;
    if (depth_max != 0 && rows > depth_max) rows = depth_max;
    position = (int'(u_ctx.u_prefetch.prefetch_read_ptr) + int'(urange(1, rows - 1))) & 32'h1ff;
    ring = int'(u_ctx.u_prefetch.prefetch_out_idx) +
        ((position - int'(u_ctx.u_prefetch.prefetch_read_ptr)) & 32'h1ff);
    if (!produced.exists(ring)) $fatal(1, "prefetch row for ring %0d was never produced", ring);
    if (pf_flipped.exists(ring)) return;
    pf_flipped[ring] = 1'b1;
    if (produced[ring].good) m_pf_bad_pos[position%256] = 1'b1;
    bit_index = produced[ring].good ? int'(urange(7, 47)) : int'(urange(0, 63));
    // entries sit in the bank of their lane in the ring's beats
    if (csr_free_log2 == 1) begin
      bank = (int'(csr_free_base[4:3]) + position % 2) % 4;
      bank_row = (position % 128) / 2;
      mark_row = (position % (MDK_PF_ENTRIES / 2)) / 4;
      mark_column = ((position % (MDK_PF_ENTRIES / 2)) / 2 % 2) * 4 + bank;
    end else begin
      bank = (int'(csr_free_base[4:3]) + position % 4) % 4;
      bank_row = (position % 256) / 4;
      mark_row = ((position + int'(csr_free_base[4:3])) % MDK_PF_ENTRIES) / 8;
      mark_column = (position + int'(csr_free_base[4:3])) % 8;
    end
    // a good row's mark or its parity bit, which makes the row corrupt as read
    in_mark = produced[ring].good && rnd() % 4 == 0;
    if (in_mark) begin
      u_ctx.u_prefetch.u_marks.u_marks.flip_bit(mark_row, mark_column + 8 * int'(rnd() % 2));
    end else begin
      case (bank)
        0: u_ctx.u_prefetch.gen_bank[0].u_bank.flip_bit(bank_row, bit_index);
        1: u_ctx.u_prefetch.gen_bank[1].u_bank.flip_bit(bank_row, bit_index);
        2: u_ctx.u_prefetch.gen_bank[2].u_bank.flip_bit(bank_row, bit_index);
        default: u_ctx.u_prefetch.gen_bank[3].u_bank.flip_bit(bank_row, bit_index);
      endcase
    end
    $display(
        "tb_ctx: upset in prefetch row %0d, ring %0d, bit %0d, mark %0b, good %0b, rp %0d wp %0d out %0d",
        position, ring, bit_index, in_mark, produced[ring].good, u_ctx.u_prefetch.prefetch_read_ptr,
        u_ctx.u_prefetch.prefetch_write_ptr, u_ctx.u_prefetch.prefetch_out_idx);
    if (produced[ring].good) begin
      logic [35:0] base;
      logic [ 4:0] parity;
      base = produced[ring].value[47:12];
      for (int byte_index = 0; byte_index < 5; byte_index++) begin
        parity[byte_index] = 1'b1;
        for (int bit_pos = 0; bit_pos < 8 && byte_index * 8 + bit_pos < 36; bit_pos++) begin
          parity[byte_index] ^= base[byte_index*8+bit_pos];
        end
      end
      row = {16'd0, base, parity, 7'd0} ^ (in_mark ? 64'd0 : 64'd1 << bit_index);
      for (int index = 0; index < supply.size(); index++) begin
        if (supply[index].ring == ring) begin
          supply.delete(index);
          break;
        end
      end
      for (int index = 0; index <= exp_ctx_evt.size(); index++) begin
        if (index == exp_ctx_evt.size() || exp_ctx_evt[index].ring > ring) begin
          exp_ctx_evt.insert(index,
                             '{evt_word0(MDK_EVT_FREE_CORRUPT, 0) | {32'd0, row, 32'd0}, ring});
          break;
        end
      end
      for (int index = 0; index <= exp_ctx_err_pf.size(); index++) begin
        if (index == exp_ctx_err_pf.size() || exp_ctx_err_pf[index].ring > ring) begin
          exp_ctx_err_pf.insert(index, '{MDK_ERR_PREFETCH, 16'(position % 256), 16'd0, ring});
          break;
        end
      end
    end else begin
      for (int index = 0; index < exp_ctx_evt.size(); index++) begin
        if (exp_ctx_evt[index].ring == ring) exp_ctx_evt[index].entry[32+bit_index] ^= 1'b1;
      end
    end
  endtask

  // patrol scrub, one step per tick
  function automatic void model_scrub_context(int c);
    logic [ENTRY_W-1:0] raw;
    cmd_t cmd;
    if (!m_ctx_bad[c]) return;
    exp_scrub_err.push_back('{MDK_ERR_CONTEXT, 16'(c), 16'd0, 0});
    raw = m_ctx_raw[c];
    if (m_open[c]) begin
      cmd = '{
          MDK_CMD_CPL,
          {raw[MDK_CE_BASE+:36], 12'd0},
          '0,
          '0,
          16'(c),
          '0,
          raw[MDK_CE_RECS+:10],
          17'(int'(raw[MDK_CE_FILL+:11]) * 32),
          8'(1 << MDK_CPLF_CORRUPT)
      };
      exp_scrub_cmd.push_back(cmd);
      n_corrupt_cpl++;
    end
    m_open[c] = 1'b0;
    m_ctx_bad[c] = 1'b0;
  endfunction

  function automatic void model_scrub_step();
    model_scrub_context(m_scrub_idx);
    m_scrub_idx = (m_scrub_idx + 1) % MDK_SAMPLES;
    if (m_pf_bad_pos.exists(m_pf_scrub_pos) && m_pf_scrub_pos != m_pf_scrub_last) begin
      exp_pf_scrub_err.push_back('{MDK_ERR_PREFETCH, 16'(m_pf_scrub_pos), 16'd0, 0});
      m_pf_scrub_last = m_pf_scrub_pos;
    end
    m_pf_scrub_pos = (m_pf_scrub_pos + 1) % MDK_PF_ENTRIES;
  endfunction

  // ticks at the fastest pace, four cycles per step
  task automatic scrub_ticks(int steps, bit exact);
    repeat (steps) begin
      if (exact) model_scrub_step();
      @(negedge clk);
      scrub_tick <= 1'b1;
      @(negedge clk);
      scrub_tick <= 1'b0;
      wait_cycles(3);
    end
  endtask

  task automatic scrub_settle();
    int waited;
    waited = 0;
    while (exp_scrub_cmd.size() != 0 || exp_scrub_err.size() != 0 ||
           exp_pf_scrub_err.size() != 0) begin
      @(posedge clk);
      if (++waited > 200) begin
        foreach (exp_scrub_err[index]) begin
          $display("  missing context %0d", exp_scrub_err[index].index);
        end
        $fatal(1, "scrub findings missing: %0d completions, %0d context, %0d prefetch",
               exp_scrub_cmd.size(), exp_scrub_err.size(), exp_pf_scrub_err.size());
      end
    end
  endtask

  // stored state against the model, read once commit is idle
  task automatic check_state();
    logic [ENTRY_W-1:0] entry;
    logic [MDK_CR_W-1:0] row;
    int open_chunks;
    open_chunks = 0;
    for (int c = 0; c < CTXS; c++) open_chunks += int'(m_open[c]);
    if (int'(u_ctx.ctx_open_count) != open_chunks)
      $fatal(1, "open chunk count %0d, want %0d", u_ctx.ctx_open_count, open_chunks);
    for (int c = 0; c < CTXS; c++) begin
      if (c < MDK_SAMPLES) entry = u_ctx.u_entries.peek(c);
      else if (c == UNDET) entry = u_ctx.ctx_undetermined_entry;
      else entry = u_ctx.ctx_quarantine_entry;
      if (m_ctx_bad[c]) begin
        if (entry !== m_ctx_raw[c])
          $fatal(1, "context %0d holds %h, want upset %h", c, entry, m_ctx_raw[c]);
      end else if (entry !== enc_entry(c)) begin
        $fatal(1, "context %0d holds %h, want %h", c, entry, enc_entry(c));
      end
      if (c < MDK_SAMPLES) row = u_cnt.u_rows.peek(c);
      else if (c == UNDET) row = u_cnt.cnt_undet_row;
      else row = u_cnt.cnt_quar_row;
      if (m_cnt_bad[c]) begin
        if (row !== m_cnt_raw[c])
          $fatal(1, "counter row %0d holds %h, want upset %h", c, row, m_cnt_raw[c]);
      end else if (row !== enc_row(c)) begin
        $fatal(1, "counter row %0d holds %h, want %h", c, row, enc_row(c));
      end
    end
  endtask

  // every free ring event up to the last chunk taken has been posted
  task automatic check_ring_events();
    wait_cycles(400);
    if (exp_ctx_evt.size() != 0 && exp_ctx_evt[0].ring < popped_ring) begin
      $fatal(1, "free ring event for ring %0d never posted", exp_ctx_evt[0].ring);
    end
    if (exp_ctx_err_pf.size() != 0 && exp_ctx_err_pf[0].ring < popped_ring) begin
      $fatal(1, "prefetch error for ring %0d never logged", exp_ctx_err_pf[0].ring);
    end
  endtask

  // drain while commit is idle: every non-zero row in context order, then
  // the drain-done event
  task automatic drain_idle(int ring_full_cycles);
    int waited;
    int keep_pct;
    drain();
    for (int c = 0; c < CTXS; c++) begin
      bit nonzero;
      nonzero = 1'b0;
      for (int field = 0; field < 6; field++) if (m_cnt[c][field] != 0) nonzero = 1'b1;
      if (m_cnt_bad[c]) begin
        exp_cnt_evt.push_back(evt_word0(MDK_EVT_COUNTERS_SUSPECT, c
                              ) | {19'd0, m_cnt_raw[c], 32'd0});
        exp_cnt_err.push_back('{MDK_ERR_COUNTER, 16'(c), 16'd0, 0});
        for (int field = 0; field < 6; field++) m_total[c][field] -= longint'(m_cnt[c][field]);
        m_cnt_bad[c] = 1'b0;
      end else if (nonzero) begin
        exp_cnt_evt.push_back(evt_word0(MDK_EVT_COUNTERS, c
                              ) | {18'd0, 14'(m_cnt[c][F_YIELD]), 8'd0, 14'(m_cnt[c][F_Q30]),
                                   10'(m_cnt[c][F_TRIM]), 2'd0, 10'(m_cnt[c][F_ONE_MM]),
                                   10'(m_cnt[c][F_FAIL]), 10'(m_cnt[c][F_PASS]), 32'd0});
      end
      for (int field = 0; field < 6; field++) m_cnt[c][field] = 0;
    end
    exp_cnt_evt.push_back(evt_word0(MDK_EVT_DRAIN_DONE, 0));
    keep_pct = cnt_evt_ready_pct;
    cnt_evt_ready_pct = 0;
    @(negedge clk);
    csr_cmd_drain <= 1'b1;
    @(negedge clk);
    csr_cmd_drain <= 1'b0;
    wait_cycles(ring_full_cycles);
    cnt_evt_ready_pct = keep_pct;
    waited = 0;
    while (cnt_drain_busy || exp_cnt_evt.size() != 0 || exp_cnt_err.size() != 0) begin
      @(posedge clk);
      if (++waited > 40 * CTXS)
        $fatal(
            1,
            "drain did not finish, %0d events and %0d error reports left",
            exp_cnt_evt.size(),
            exp_cnt_err.size()
        );
    end
  endtask

  // every count reached a context's row or an event
  task automatic check_conservation();
    logic [MDK_CR_W-1:0] row;
    int stored[6];
    for (int c = 0; c < CTXS; c++) begin
      if (c < MDK_SAMPLES) row = u_cnt.u_rows.peek(c);
      else if (c == UNDET) row = u_cnt.cnt_undet_row;
      else row = u_cnt.cnt_quar_row;
      stored[F_PASS] = int'(row[MDK_CR_PASS+:10]);
      stored[F_FAIL] = int'(row[MDK_CR_FAIL+:10]);
      stored[F_ONE_MM] = int'(row[MDK_CR_ONE_MM+:10]);
      stored[F_TRIM] = int'(row[MDK_CR_TRIM+:10]);
      stored[F_Q30] = int'(row[MDK_CR_Q30+:14]);
      stored[F_YIELD] = int'(row[MDK_CR_YIELD+:14]);
      for (int field = 0; field < 6; field++) begin
        if (m_total[c][field] != posted[c][field] + longint'(stored[field])) begin
          $fatal(1, "context %0d counter %0d: %0d counted, %0d posted and %0d stored", c, field,
                 m_total[c][field], posted[c][field], stored[field]);
        end
        m_cnt[c][field] = stored[field];
      end
    end
  endtask

  // chunk flush with the run bit clear: every open chunk closes in context
  // order, then every prefetched chunk comes back. with records in flight the
  // command goes in while they are still in commit
  function automatic void model_flush();
    logic [ENTRY_W-1:0] raw;
    for (int c = 0; c < CTXS; c++) begin
      if (m_ctx_bad[c]) begin
        raw = m_ctx_raw[c];
        exp_ctx_err_cm.push_back('{MDK_ERR_CONTEXT, 16'(c), 16'd0, 0});
        if (m_open[c]) begin
          push_cpl(c, raw[MDK_CE_BASE+:36], int'(raw[MDK_CE_FILL+:11]), int'(raw[MDK_CE_RECS+:10]),
                   8'(1 << MDK_CPLF_CORRUPT));
        end
        m_ctx_bad[c] = 1'b0;
      end else if (m_open[c]) begin
        push_cpl(c, m_base[c], m_fill[c], m_recs[c], 8'd0);
      end
      m_open[c] = 1'b0;
    end
    flush_mode = 1'b1;
  endfunction

  task automatic flush_finish();
    int waited;
    waited = 0;
    while (ctx_flush_busy || exp_cmd.size() != 0 || exp_ctx_err_cm.size() != 0) begin
      @(posedge clk);
      if (++waited > 20 * CTXS)
        $fatal(1, "flush did not finish, %0d commands left", exp_cmd.size());
    end
    wait_cycles(50);
    flush_mode = 1'b0;
    if (supply.size() != 0 && supply[0].ring < int'(ctx_free_cons)) begin
      $fatal(1, "prefetched chunk of ring %0d never returned", supply[0].ring);
    end
    if (!ctx_quiet) $fatal(1, "not quiet after a flush");
  endtask

  task automatic flush_chunks(bit in_flight = 1'b0);
    if (!in_flight) drain();
    model_flush();
    @(negedge clk);
    csr_cmd_flush <= 1'b1;
    @(negedge clk);
    csr_cmd_flush <= 1'b0;
    if (!ctx_flush_busy) $fatal(1, "flush did not start");
    flush_finish();
  endtask

  // flush commands sampled while the flush busy output is high, and the edge
  // at which it falls
  int flush_rises = 0;
  int flush_cmd_busy = 0;
  int flush_cmd_last = 0;
  bit flush_cmd_edge = 1'b0;
  bit flush_busy_edge = 1'b0;

  always @(posedge clk) begin
    flush_cmd_edge  <= csr_cmd_flush && ctx_flush_busy;
    flush_busy_edge <= ctx_flush_busy;
    if (rst_n && csr_cmd_flush && ctx_flush_busy) flush_cmd_busy++;
  end

  always @(negedge clk) begin
    if (rst_n && ctx_flush_busy && !flush_busy_edge) flush_rises++;
    if (rst_n && flush_busy_edge && !ctx_flush_busy && flush_cmd_edge) flush_cmd_last++;
  end

  // a further flush command in every cycle of a running flush, its last one
  // included, once the first command has been dropped
  task automatic flush_commands_while_busy();
    while (!ctx_flush_busy) @(negedge clk);
    @(negedge clk);
    while (ctx_flush_busy) begin
      csr_cmd_flush <= 1'b1;
      @(negedge clk);
    end
    csr_cmd_flush <= 1'b0;
  endtask

  // no second flush starts, so the completions are those of one flush and
  // the busy output rises once
  task automatic flush_meet();
    int rises_before;
    int last_before;
    int busy_before;
    rises_before = flush_rises;
    last_before  = flush_cmd_last;
    busy_before  = flush_cmd_busy;
    fork
      flush_chunks();
      flush_commands_while_busy();
    join
    wait_cycles(4 * CTXS);
    if (flush_cmd_busy - busy_before < 2) $fatal(1, "no flush command met a running flush");
    if (flush_cmd_last != last_before + 1)
      $fatal(1, "no flush command met the last busy cycle of a flush");
    if (flush_rises != rises_before + 1)
      $fatal(1, "%0d flushes ran for commands while a flush ran", flush_rises - rises_before);
    if (!ctx_quiet) $fatal(1, "not quiet after a flush with commands while it ran");
    $display("tb_ctx: %0d flush commands while a flush ran, one flush",
             flush_cmd_busy - busy_before);
  endtask

  // a context write-back seen at the RAM port in this cycle
  function automatic bit ctx_ram_writes(int ctx);
    return u_ctx.u_entries.ram_ce && u_ctx.u_entries.ram_we &&
        int'(u_ctx.u_entries.ram_addr) == ctx;
  endfunction

  // scrub step at a context whose write-back is owed from stage 1 or stage 5.
  // the stored copy is upset after the record's read, so a step that read it
  // would log a finding
  task automatic scrub_meets_pending_write(int stage);
    int   target;
    int   accept_cycle;
    int   meet_cycle;
    int   waited;
    int   keep_cmd_ready;
    int   keep_evt_ready;
    int   keep_gap;
    bit   owed;
    rec_t r;
    keep_cmd_ready = cmd_ready_pct;
    keep_evt_ready = cnt_evt_ready_pct;
    keep_gap = act_gap_max;
    cmd_ready_pct = 100;
    cnt_evt_ready_pct = 100;
    act_gap_max = 0;
    drain();
    target = int'(u_ctx.ctx_sweep_idx);
    m_scrub_idx = target;

    // an open chunk with room, so the record only appends
    r = make_record(target, 4);
    r.outcome[1:0] = MDK_OUT_DELIVERED;
    act_q.push_back(r);
    drain();
    r = make_record(target, 4);
    r.outcome[1:0] = MDK_OUT_DELIVERED;
    act_q.push_back(r);

    // the record's read slot
    waited = 0;
    do begin
      @(negedge clk);
      if (ctx_ram_writes(target))
        $fatal(1, "context %0d written before its record started", target);
      if (++waited > 200) $fatal(1, "record to context %0d never started", target);
    end while (!(u_ctx.ctx_accept && int'(u_ctx.ctx_context_s0) == target));
    accept_cycle = cycle;
    if (stage == 1) scrub_tick <= 1'b1;

    // upset of the stored copy after the record's read, then the step
    for (int offset = 1; offset < stage; offset++) begin
      @(negedge clk);
      scrub_tick <= 1'b0;
      if (u_ctx.ctx_hold) $fatal(1, "schedule held while a scrub meeting was timed");
      if (ctx_ram_writes(target)) $fatal(1, "context %0d written back before the step", target);
      if (offset == 1) u_ctx.u_entries.flip_bit(target, int'(urange(0, ENTRY_W - 1)));
      if (offset == stage - 2) scrub_tick <= 1'b1;
    end
    @(negedge clk);
    scrub_tick <= 1'b0;
    if (stage == 1) u_ctx.u_entries.flip_bit(target, int'(urange(0, ENTRY_W - 1)));
    meet_cycle = cycle;

    // the meeting: the step takes its slot at the record's context while the
    // record, started in this slot or the one before, still owes its write-back
    owed = (stage == 1) ? u_ctx.ctx_valid_s1 && int'(u_ctx.ctx_context_s1) == target :
        u_ctx.ctx_valid_s5 && int'(u_ctx.ctx_forward_context) == target;
    if (u_ctx.ctx_phase != 2'd1 || !u_ctx.u_sched.ctx_scrub_step || u_ctx.ctx_hold ||
        int'(u_ctx.ctx_sweep_idx) != target || ctx_ram_writes(target) || !owed) begin
      $fatal(1, "scrub step and stage %0d write-back of context %0d did not meet in cycle %0d",
             stage, target, meet_cycle);
    end
    if (u_ctx.u_entries.ram_ce && !u_ctx.u_entries.ram_we &&
        int'(u_ctx.u_entries.ram_addr) == target) begin
      $fatal(1, "scrub step read context %0d with its write-back pending", target);
    end
    @(negedge clk);
    if (int'(u_ctx.ctx_sweep_idx) != (target + 1) % MDK_SAMPLES) begin
      $fatal(1, "scrub index %0d after the step that met context %0d", u_ctx.ctx_sweep_idx, target);
    end
    m_scrub_idx = (target + 1) % MDK_SAMPLES;

    // the write-back follows the meeting and replaces the upset
    waited = 0;
    while (!ctx_ram_writes(target)) begin
      @(negedge clk);
      if (++waited > 8) $fatal(1, "context %0d never written back after the meeting", target);
    end
    drain();
    cmd_ready_pct = keep_cmd_ready;
    cnt_evt_ready_pct = keep_evt_ready;
    act_gap_max = keep_gap;
    check_state();
    $display("tb_ctx: scrub step met the stage %0d write-back of context %0d, %0d cycles in",
             stage, target, meet_cycle - accept_cycle);
  endtask

  // skipped entries checked on the next pass
  task automatic scrub_next_pass(int first, int second);
    int start;
    drain();
    flip_ctx(first, int'(urange(0, ENTRY_W - 1)));
    flip_ctx(second, int'(urange(0, ENTRY_W - 1)));
    start = m_scrub_idx;
    for (int step = 0; step < MDK_SAMPLES; step++)
      model_scrub_context((start + step) % MDK_SAMPLES);
    scrub_ticks(MDK_SAMPLES, 1'b0);
    scrub_settle();
    drain();
    check_state();
    if (int'(u_ctx.ctx_sweep_idx) != start)
      $fatal(1, "scrub index %0d after a full pass from %0d", u_ctx.ctx_sweep_idx, start);
    $display("tb_ctx: next scrub pass found contexts %0d and %0d", first, second);
  endtask

  // chunk flush starting while a scrub finding waits for its commit slot
  task automatic flush_meets_scrub_finding();
    int   target;
    int   waited;
    int   after;
    rec_t r;
    drain();
    target = int'(u_ctx.ctx_sweep_idx);
    r = make_record(target, 12);
    r.outcome[1:0] = MDK_OUT_DELIVERED;
    act_q.push_back(r);
    drain();
    csr_run <= 1'b0;
    wait_cycles(4);
    flip_ctx(target, int'(urange(0, ENTRY_W - 1)));
    model_flush();

    // one step, and the flush command in the cycle in which it checks the entry
    @(negedge clk);
    scrub_tick <= 1'b1;
    @(negedge clk);
    scrub_tick <= 1'b0;
    waited = 0;
    while (!u_ctx.u_sched.ctx_scrub_check) begin
      @(negedge clk);
      if (++waited > 8) $fatal(1, "scrub step never checked context %0d", target);
    end
    if (int'(u_ctx.ctx_sweep_idx) != target)
      $fatal(1, "scrub checked %0d, not %0d", u_ctx.ctx_sweep_idx, target);
    csr_cmd_flush <= 1'b1;
    @(negedge clk);
    csr_cmd_flush <= 1'b0;

    // the meeting: the finding waits for its slot in the flush's first cycle
    if (!ctx_flush_busy || !u_ctx.u_sched.ctx_scrub_found || u_ctx.u_sched.ctx_scrub_go) begin
      $fatal(1, "flush and scrub finding of context %0d did not meet: busy %0b found %0b go %0b",
             target, ctx_flush_busy, u_ctx.u_sched.ctx_scrub_found, u_ctx.u_sched.ctx_scrub_go);
    end
    flush_finish();

    // the scrub may check the entry again or move past it, so both indices pass
    after = int'(u_ctx.ctx_sweep_idx);
    if (after != target && after != (target + 1) % MDK_SAMPLES)
      $fatal(1, "scrub index %0d after a flush took the finding of context %0d", after, target);
    m_scrub_idx = after;
    check_state();
    csr_run <= 1'b1;
    $display("tb_ctx: flush took the scrub finding of context %0d, scrub index %0d after it",
             target, after);
  endtask

  // scrub ticks throughout a chunk flush
  task automatic flush_meets_scrub_steps();
    int paused;
    int ticks_in_flush;
    bit step_at_end;
    drain();
    csr_run <= 1'b0;
    wait_cycles(4);
    paused = int'(u_ctx.ctx_sweep_idx);
    model_flush();
    @(negedge clk);
    csr_cmd_flush <= 1'b1;
    @(negedge clk);
    csr_cmd_flush <= 1'b0;
    if (!ctx_flush_busy) $fatal(1, "flush did not start");
    ticks_in_flush = 0;
    step_at_end = 1'b0;
    fork
      flush_finish();
      begin
        while (ctx_flush_busy) begin
          if (int'(u_ctx.ctx_sweep_idx) != paused || u_ctx.u_sched.ctx_scrub_read) begin
            $fatal(1, "context scrub moved during a flush: index %0d, paused at %0d",
                   u_ctx.ctx_sweep_idx, paused);
          end
          step_at_end = u_ctx.u_sched.ctx_scrub_step;
          scrub_tick <= (cycle % 4) == 0;
          if ((cycle % 4) == 0) ticks_in_flush++;
          @(negedge clk);
        end
        scrub_tick <= 1'b0;
        // the first step after the flush finds this upset
        flip_ctx(paused, int'(urange(0, ENTRY_W - 1)));
        model_scrub_context(paused);
      end
    join
    if (ticks_in_flush == 0 || !step_at_end)
      $fatal(1, "no scrub step waited in the last cycle of the flush");
    scrub_settle();
    wait_cycles(50);
    if (int'(u_ctx.ctx_sweep_idx) != (paused + 1) % MDK_SAMPLES) begin
      $fatal(1, "scrub index %0d after %0d steps counted in a flush, paused at %0d",
             u_ctx.ctx_sweep_idx, ticks_in_flush, paused);
    end
    m_scrub_idx = (paused + 1) % MDK_SAMPLES;
    check_state();
    csr_run <= 1'b1;
    $display("tb_ctx: %0d scrub steps counted in a flush, one step after it at context %0d",
             ticks_in_flush, paused);
  endtask

  // free ring reads of one entry each, held back until the descriptor FIFO is full
  task automatic prefetch_descriptors_full();
    int waited;
    int taken_before;
    int returned_before;
    int keep_bad_pct;
    int keep_rd_ready;
    act_q.delete();
    keep_bad_pct  = bad_entry_pct;
    keep_rd_ready = rd_ready_pct;
    host_starve   = 1'b1;
    bad_entry_pct = 0;
    apply_reset(MDK_CHUNK_4K, 9, 48'h0000_0040_0000, 1'b0);
    while (!(ctx_sweep_done && cnt_sweep_done)) @(posedge clk);
    taken_before = n_chunks_taken;
    returned_before = n_returned;
    read_hold = 1'b1;
    rd_ready_pct = 100;
    host_one_every = 8;
    host_starve = 1'b0;
    waited = 0;
    while (!u_ctx.u_prefetch.prefetch_descriptor_full) begin
      @(negedge clk);
      if (++waited > 4000)
        $fatal(1, "descriptor FIFO never filled, %0d reads waiting", rd_q.size());
    end
    if (rd_q.size() != PREFETCH_DESCRIPTORS) begin
      $fatal(1, "descriptor FIFO full with %0d reads waiting, want %0d", rd_q.size(),
             PREFETCH_DESCRIPTORS);
    end

    // the full FIFO holds back further reads while the ring has entries
    repeat (200) begin
      @(negedge clk);
      if (ctx_rd_valid && axw_rd_ready)
        $fatal(1, "free ring read issued with the descriptor FIFO full");
      if (!u_ctx.u_prefetch.prefetch_descriptor_full)
        $fatal(1, "descriptor FIFO left full without a response");
    end
    if (((prod_ring - int'(ctx_free_cons)) & 32'hffff) <= PREFETCH_DESCRIPTORS)
      $fatal(1, "no free ring entry waited behind the full descriptor FIFO");
    $display("tb_ctx: descriptor FIFO full, %0d reads of one entry waiting, %0d ring entries",
             rd_q.size(), (prod_ring - int'(ctx_free_cons)) & 32'hffff);

    // release, take chunks with records and return the rest with a flush
    read_hold = 1'b0;
    wait_cycles(600);
    host_one_every = 0;
    for (int index = 0; index < 200; index++) begin
      rec_t r;
      r = make_record(int'(urange(0, 3)), 32);
      r.outcome[1:0] = MDK_OUT_DELIVERED;
      act_q.push_back(r);
    end
    drain();
    csr_run <= 1'b0;
    flush_chunks();
    check_state();
    if ((n_chunks_taken - taken_before) + (n_returned - returned_before) !=
        int'(ctx_free_cons)) begin
      $fatal(1, "%0d chunks taken and %0d returned, %0d read from the ring",
             n_chunks_taken - taken_before, n_returned - returned_before, ctx_free_cons);
    end
    csr_run <= 1'b1;
    bad_entry_pct = keep_bad_pct;
    rd_ready_pct  = keep_rd_ready;
    $display("tb_ctx: descriptor FIFO full done, %0d chunks taken and %0d returned in ring order",
             n_chunks_taken - taken_before, n_returned - returned_before);
  endtask

  // records written to one context, none dropped
  task automatic queue_written(int ctx, int count, int beats);
    for (int index = 0; index < count; index++) begin
      rec_t r;
      r = make_record(ctx, beats);
      if (ctx != QUAR) r.outcome[1:0] = MDK_OUT_DELIVERED;
      act_q.push_back(r);
    end
  endtask

  // brings the open chunk of a context to the record limit with the given
  // units left free, no earlier record filling it, then opens the next chunk
  // with one more record
  task automatic close_at_limit(int ctx, int units_free);
    int count;
    int units;
    int limit_before;
    limit_before = n_limit_cpl;
    count = CHUNK_RECORDS_MAX - m_recs[ctx];
    units = chunk_units() - units_free - m_fill[ctx];
    if (!m_open[ctx] || units < count || units > 32 * count)
      $fatal(1, "context %0d cannot reach the record limit with %0d units", ctx, units);
    for (int index = 0; index < count; index++) begin
      queue_written(ctx, 1, units / count + int'(index < units % count));
    end
    queue_written(ctx, 1, 1);
    drain();
    if (n_limit_cpl != limit_before + 1 || !m_open[ctx] || m_recs[ctx] != 1) begin
      $fatal(1, "context %0d: %0d record limit closes and %0d records open, want 1 and 1",
             ctx, n_limit_cpl - limit_before, m_recs[ctx]);
    end
  endtask

  // 64 KiB chunks take up to 2,048 header-only records, so the record limit
  // closes them first. a closed context takes 1,030 such records, then its
  // chunk reaches the limit as it becomes exactly full, and then one unit short
  task automatic records_limit(int ctx);
    int limit_before;
    limit_before = n_limit_cpl;
    if (m_open[ctx]) $fatal(1, "context %0d open before the record limit case", ctx);
    queue_written(ctx, CHUNK_RECORDS_MAX + 7, 1);
    drain();
    if (n_limit_cpl != limit_before + 1 || m_recs[ctx] != 7) begin
      $fatal(1, "context %0d: %0d record limit closes and %0d records open, want 1 and 7",
             ctx, n_limit_cpl - limit_before, m_recs[ctx]);
    end
    close_at_limit(ctx, 0);
    close_at_limit(ctx, 1);
    check_state();
    $display("tb_ctx: record limit of context %0d done", ctx);
  endtask

  task automatic knobs_default();
    cmd_ready_pct = 85;
    rd_ready_pct = 70;
    ctx_evt_ready_pct = 80;
    cnt_evt_ready_pct = 80;
    read_err_per_mille = 0;
    read_lat_max = 60;
    act_gap_max = 3;
    bad_entry_pct = 3;
    host_starve = 1'b0;
    host_one_every = 0;
    read_hold = 1'b0;
  endtask

  // test sequence

  initial begin
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    rng_state = rng_state ^ (64'(seed) * 64'h1000_0000_01b3);
    void'(rnd());

    csr_run <= 1'b1;
    csr_cmd_flush <= 1'b0;
    flush_mode = 1'b0;
    csr_cmd_resume <= 1'b0;
    scrub_tick <= 1'b0;
    csr_cmd_drain <= 1'b0;
    csr_cmd_ss_clear <= 1'b0;
    csr_tbl_req <= 1'b0;
    csr_tbl_we <= 1'b0;
    csr_tbl_sel <= '0;
    csr_tbl_index <= '0;
    act_cmt_valid <= 1'b0;
    act_cmt_ctx <= '0;
    act_cmt_outcome <= '0;
    act_cmt_beats <= 6'd1;
    act_cmt_row <= '0;
    act_cmt_inc_pass <= 1'b0;
    act_cmt_inc_fail <= 1'b0;
    act_cmt_inc_one_mm <= 1'b0;
    act_cmt_inc_trim <= 1'b0;
    act_cmt_q30 <= '0;
    act_cmt_yield <= '0;
    act_cmt_ss_valid <= 1'b0;
    act_cmt_ss_key <= '0;
    act_cmt_seq <= '0;
    axw_cmd_ready <= 1'b0;
    axw_rd_ready <= 1'b0;
    rng_ctx_evt_ready <= 1'b0;
    rng_cnt_evt_ready <= 1'b0;
    axw_rdat_valid <= 1'b0;
    axw_rdat_data <= '0;
    axw_rdat_last <= 1'b0;
    axw_rdat_err <= 1'b0;
    act_pause = 1'b0;
    knobs_default();

    // 4 KiB chunks, a ring whose base sits one entry into a beat and whose
    // slots cross a 4 KiB page
    apply_reset(MDK_CHUNK_4K, 6, 48'h0012_3456_7e08, 1'b1);
    check_first_cycle();

    // upsets of the stored open bit, set and cleared, read by a record, the
    // scrub and the flush. only chunks that are really open are closed, with
    // the corrupt flag, and the open chunk count follows them
    foreach (OPEN_BIT_TARGETS[index]) begin
      rec_t r;
      r = make_record(OPEN_BIT_TARGETS[index], 12);
      r.outcome[1:0] = MDK_OUT_DELIVERED;
      act_q.push_back(r);
    end
    drain();
    flip_ctx(12, MDK_CE_OPEN);
    flip_ctx(7, MDK_CE_OPEN);
    act_q.push_back(make_record(12, 12));
    act_q.push_back(make_record(7, 12));
    drain();
    flip_ctx(15, ENTRY_COPY);
    act_q.push_back(make_record(15, 12));
    drain();
    check_state();
    flip_ctx(13, MDK_CE_OPEN);
    flip_ctx(8, MDK_CE_OPEN);
    scrub_ticks(32, 1'b1);
    scrub_settle();
    check_state();
    flip_ctx(14, MDK_CE_OPEN);
    flip_ctx(9, MDK_CE_OPEN);
    csr_run <= 1'b0;
    flush_chunks();
    check_state();
    csr_run <= 1'b1;
    $display("tb_ctx: open bit upsets done, %0d corrupt completions", n_corrupt_cpl);

    // context errors decided while a flush waits for commit to empty carry
    // the record's context and sequence
    act_q.push_back(make_record(40, 12));
    drain();
    wait_cycles(400);
    csr_run <= 1'b0;
    flip_ctx(40, MDK_CE_FILL + 2);
    flip_ctx(QUAR, MDK_CE_BASE + 5);
    begin
      int records_before;
      records_before = n_records;
      act_q.push_back(make_record(40, 12));
      while (n_records == records_before) @(negedge clk);
    end
    flush_chunks(1'b1);
    if (n_flush_wait_decide == 0) $fatal(1, "no record was decided while the flush waited");
    check_state();
    csr_run <= 1'b1;
    $display("tb_ctx: errors during a flush wait done");

    // one sample filled to exactly full, then a record that does not fit
    for (int index = 0; index < 10; index++) act_q.push_back(make_record(7, 12));
    act_q.push_back(make_record(7, 8));
    for (int index = 0; index < 3; index++) act_q.push_back(make_record(7, 32));
    act_q.push_back(make_record(7, 32));
    drain();
    $display("tb_ctx: directed fill and close done, %0d commands", n_cmds);

    // back-to-back records to one sample at full rate, no backpressure
    act_gap_max = 0;
    cmd_ready_pct = 100;
    cnt_evt_ready_pct = 100;
    wait_cycles(300);
    for (int index = 0; index < 400; index++)
    act_q.push_back(make_record(int'(urange(0, 1)), int'(urange(1, 6))));
    first_accept = -1;
    drain();
    knobs_default();
    if (last_accept - first_accept > 4 * 399) begin
      $fatal(1, "400 back-to-back records took %0d cycles, want %0d", last_accept - first_accept,
             4 * 399);
    end
    $display("tb_ctx: back-to-back done, %0d records, %0d forwarded reads", n_records, n_hazard);

    // empty free ring during a burst to one sample: the burst uses up every
    // prefetched chunk and then waits for the host
    host_starve = 1'b1;
    act_gap_max = 0;
    for (int index = 0; index < 1600; index++) begin
      rec_t r;
      r = make_record(9, 32);
      r.outcome[1:0] = MDK_OUT_DELIVERED;
      act_q.push_back(r);
    end
    begin
      int waited;
      int stalled_from;
      waited = 0;
      stalled_from = n_stall_chunk;
      while (n_stall_chunk - stalled_from < 1000) begin
        @(posedge clk);
        if (++waited > 40000) begin
          $fatal(
              1,
              "burst to one sample never waited for a chunk: %0d records left, %0d stall cycles, prod %0d cons %0d",
              act_q.size(), n_stall_chunk - stalled_from, csr_free_prod, ctx_free_cons);
        end
      end
    end
    if (act_q.size() == 0) $fatal(1, "commit went on with the free ring empty");
    host_starve = 1'b0;
    drain();
    knobs_default();
    if (n_stall_chunk == 0) $fatal(1, "empty free ring never stalled commit");
    $display("tb_ctx: empty free ring done, %0d stall cycles", n_stall_chunk);

    // full event ring while counters flush
    cnt_evt_ready_pct = 0;
    for (int index = 0; index < 300; index++) begin
      rec_t r;
      r = make_record(int'(urange(10, 11)), 12);
      r.yield_bases = 1000;
      r.q30 = 900;
      act_q.push_back(r);
    end
    wait_cycles(2000);
    if (exp_cnt_evt.size() == 0) $fatal(1, "no counter event waiting with the event ring full");
    cnt_evt_ready_pct = 30;
    drain();
    knobs_default();
    if (n_evt_stall == 0) $fatal(1, "full event ring never stalled commit");
    $display("tb_ctx: full event ring done, %0d counter events", n_cnt_evts);

    // parity upsets in context entries and counter rows
    act_q.push_back(make_record(20, 12));
    act_q.push_back(make_record(21, 12));
    act_q.push_back(make_record(22, 12));
    act_q.push_back(make_record(UNDET, 12));
    act_q.push_back(make_record(QUAR, 12));
    drain();
    flip_ctx(20, int'(urange(0, ENTRY_W - 1)));
    flip_cnt(21, int'(urange(0, MDK_CR_W - 1)));
    flip_ctx(22, MDK_CE_OPEN);
    flip_cnt(22, 3);
    act_q.push_back(make_record(20, 12));
    act_q.push_back(make_record(21, 12));
    act_q.push_back(make_record(22, 12));
    act_q.push_back(make_record(20, 12));
    drain();
    flip_ctx(UNDET, int'(urange(0, MDK_CE_DATA_W - 1)));
    flip_ctx(QUAR, int'(urange(0, MDK_CE_DATA_W - 1)));
    flip_cnt(QUAR, int'(urange(0, MDK_CR_W - 1)));
    act_q.push_back(make_record(UNDET, 12));
    act_q.push_back(make_record(QUAR, 12));
    drain();
    flip_ctx(30, int'(urange(0, ENTRY_W - 1)));
    flip_ctx(QUAR, int'(urange(0, ENTRY_W - 1)));
    flip_cnt(QUAR, int'(urange(0, MDK_CR_W - 1)));
    flip_cnt(30, int'(urange(0, MDK_CR_W - 1)));
    act_q.push_back(make_record(30, 12));
    act_q.push_back(make_record(30, 12));
    drain();
    for (int index = 0; index < 6; index++) begin
      act_q.push_back(make_record(31, 12));
      drain();
      flip_prefetch();
    end
    for (int round = 0; round < 40; round++) begin
      int target;
      queue_random(int'(urange(5, 30)), 40);
      drain();
      target = pick_ctx(40);
      case (rnd() % 3)
        0: flip_ctx(target, int'(urange(0, ENTRY_W - 1)));
        1: flip_cnt(target, int'(urange(0, MDK_CR_W - 1)));
        default: flip_prefetch();
      endcase
      act_q.push_back(make_record(target, pick_beats()));
    end
    drain();
    check_state();
    $display("tb_ctx: parity upsets done, %0d corrupt completions", n_corrupt_cpl);

    // read errors on the free ring
    read_err_per_mille = 20;
    read_lat_max = 200;
    queue_random(1500, 20);
    drain();

    // the reduced build reads the free ring seldom, so traffic goes on until
    // an error has been drawn
    for (int extra = 0; extra < 8 && n_read_errs == 0; extra++) begin
      queue_random(500, 20);
      drain();
    end
    knobs_default();
    wait_cycles(300);
    if (exp_ctx_err_rd.size() != 0)
      $fatal(1, "%0d read errors never logged", exp_ctx_err_rd.size());
    if (n_read_errs == 0) $fatal(1, "no read error was injected");
    $display("tb_ctx: read errors done, %0d injected", n_read_errs);

    // drain with nothing in flight, the event ring full at first, over
    // counter rows upset after their last record
    flip_cnt(int'(urange(50, 60)), int'(urange(0, MDK_CR_W - 1)));
    flip_cnt(UNDET, int'(urange(0, MDK_CR_W - 1)));
    drain_idle(3000);
    check_state();
    $display("tb_ctx: drain done, %0d counter events", n_cnt_evts);

    // random traffic with backpressure everywhere, and drains that meet
    // records on the same rows
    begin
      int drains_before;
      bit victims_sent;
      drains_before = n_drain_done;
      cnt_loose = 1'b1;
      queue_random(3000, 30);
      for (int round = 0; round < 3; round++) begin
        wait_cycles(int'(urange(300, 2500)));
        @(negedge clk);
        csr_cmd_drain <= 1'b1;
        @(negedge clk);
        csr_cmd_drain <= 1'b0;
        // keep records on the rows the drain is about to read, and send
        // quarantined records while it takes the quarantine row
        victims_sent = 1'b0;
        while (cnt_drain_busy) begin
          @(posedge clk);
          if (int'(u_cnt.cnt_drain_idx) == QUAR - 3 && !victims_sent) begin
            victims_sent = 1'b1;
            act_gap_max  = 0;
            for (int victim = 40 + 8 * round; victim < 48 + 8 * round; victim++) begin
              // a write-back still owed to the entry would replace the upset
              while (ctx_write_pending(victim)) @(posedge clk);
              flip_ctx(victim, int'(urange(0, ENTRY_W - 1)));
              act_q.push_front(make_record(victim, pick_beats()));
            end
          end else if (act_q.size() < 3) begin
            int target;
            target = int'(u_cnt.cnt_drain_idx) + int'(urange(0, 3));
            if (target >= CTXS) target = CTXS - 1 - int'(urange(0, 1));
            act_q.push_back(make_record(target, pick_beats()));
          end
        end
      end
      drain();
      knobs_default();
      wait_cycles(100);
      if (n_drain_done != drains_before + 3) begin
        $fatal(1, "%0d drain-done events, want 3", n_drain_done - drains_before);
      end
      check_conservation();
      cnt_loose = 1'b0;
      $display(
          "tb_ctx: drains under traffic done, %0d same-row meetings, %0d forwarded, %0d quarantined",
          n_drain_meet, n_drain_fwd, n_drain_quar);
    end
    check_state();
    check_ring_events();

    $display("tb_ctx: random traffic done, %0d records", n_records);

    // reset in mid-traffic, then 16 KiB chunks and a small ring
    queue_random(400, 30);
    wait_cycles(700);
    apply_reset(MDK_CHUNK_16K, 1, 48'h0000_8000_0ff8, 1'b1);
    check_first_cycle();
    read_lat_max = 30;
    queue_random(1500, 50);
    drain();
    check_state();
    check_ring_events();
    $display("tb_ctx: reset and 16 KiB chunks done, %0d records", n_records);

    // 64 KiB chunks, a large ring, long free ring latency
    act_q.delete();
    apply_reset(MDK_CHUNK_64K, 9, 48'h0001_0000_0000, 1'b1);
    check_first_cycle();
    records_limit(6);
    records_limit(UNDET);
    records_limit(QUAR);
    read_lat_max  = 768;
    bad_entry_pct = 1;
    for (int index = 0; index < 200; index++) act_q.push_back(make_record(3, 32));
    queue_random(3000, 60);
    drain();
    check_state();
    check_ring_events();
    $display("tb_ctx: 64 KiB chunks done, %0d records", n_records);

    // flush with the run bit clear, one entry upset, then a second run
    csr_run <= 1'b0;
    act_q.push_back(make_record(3, 12));
    drain();
    flip_ctx(3, int'(urange(0, ENTRY_W - 1)));
    flush_chunks();
    check_state();
    $display("tb_ctx: flush done, %0d chunks returned", n_returned);
    csr_run <= 1'b1;
    queue_random(500, 30);
    drain();
    check_state();
    check_ring_events();

    // nothing open and nothing prefetched can only be seen after a reset
    act_q.delete();
    apply_reset(MDK_CHUNK_4K, 4, 48'h0000_0000_1000, 1'b0);
    csr_run <= 1'b0;
    wait_cycles(5000);
    if (!ctx_quiet) $fatal(1, "not quiet after reset with the run bit clear");
    csr_run <= 1'b1;
    queue_random(200, 30);
    drain();
    check_state();
    if (ctx_quiet) $fatal(1, "quiet with chunks open");

    // patrol scrub with commit idle: every step checks one context entry and
    // one prefetch row, so one pass over the contexts finds every upset
    bad_entry_pct = 0;
    act_q.push_back(make_record(100, 12));
    act_q.push_back(make_record(101, 12));
    act_q.push_back(make_record(4095 % MDK_SAMPLES, 7));
    drain();
    flip_ctx(100, int'(urange(0, ENTRY_W - 1)));
    flip_ctx(101, MDK_CE_OPEN);
    flip_ctx(4095 % MDK_SAMPLES, int'(urange(0, ENTRY_W - 1)));
    flip_ctx(2000 % MDK_SAMPLES, int'(urange(0, ENTRY_W - 1)));
    flip_prefetch(24);
    scrub_ticks(MDK_SAMPLES, 1'b1);
    scrub_settle();
    wait_cycles(100);
    check_state();
    $display("tb_ctx: scrub pass done, %0d corrupt completions", n_corrupt_cpl);

    // a second pass finds nothing new, and a row still bad is not logged again
    scrub_ticks(2 * MDK_PF_ENTRIES, 1'b1);
    scrub_settle();
    flip_prefetch(24);
    flip_prefetch(24);
    scrub_ticks(2 * MDK_PF_ENTRIES, 1'b1);
    scrub_settle();
    act_q.push_back(make_record(100, 12));
    act_q.push_back(make_record(101, 12));
    queue_random(60, 30);
    drain();
    check_state();
    check_ring_events();

    // scrub under traffic: upsets away from the records' contexts are found
    // in index order, between records
    for (int index = 0; index < 6; index++) begin
      int target;
      target = 16 + int'(urange(0, MDK_SAMPLES - 17));
      act_q.push_back(make_record(target, 12));
    end
    drain();
    begin
      int upset  [$];
      int start;
      int waited;
      for (int c = 16; c < MDK_SAMPLES; c++) begin
        if (m_open[c] || chance(1)) upset.push_back(c);
      end
      foreach (upset[index]) flip_ctx(upset[index], int'(urange(0, ENTRY_W - 1)));
      start = m_scrub_idx;
      for (int step = 0; step < MDK_SAMPLES; step++) begin
        model_scrub_context((start + step) % MDK_SAMPLES);
      end
      queue_random(1500, 100);
      waited = 0;
      while (exp_scrub_err.size() != 0 && waited < 3 * MDK_SAMPLES) begin
        scrub_ticks(1, 1'b0);
        waited++;
      end
      drain();
      scrub_settle();
      check_state();
      $display("tb_ctx: scrub under traffic done, %0d upsets found in %0d steps", upset.size(),
               waited);
    end

    // flush commands while a flush runs
    csr_run <= 1'b0;
    flush_meet();
    check_state();
    csr_run <= 1'b1;

    // a scrub step meets a context write-back still owed, in each stage that
    // can owe one in the scrub's phase, and the next pass checks both entries
    wait_cycles(400);
    begin
      int first;
      scrub_meets_pending_write(1);
      first = (m_scrub_idx + MDK_SAMPLES - 1) % MDK_SAMPLES;
      scrub_meets_pending_write(5);
      scrub_next_pass(first, (m_scrub_idx + MDK_SAMPLES - 1) % MDK_SAMPLES);
    end

    // a chunk flush meets a scrub finding and scrub steps
    flush_meets_scrub_finding();
    flush_meets_scrub_steps();

    // every free ring read that the descriptor FIFO holds in flight at once
    $display("tb_ctx: descriptor FIFO full in %0d cycles before its own case", n_descriptor_full);
    prefetch_descriptors_full();

    $display(
        "tb_ctx: %0d records, %0d commands, %0d completions (%0d full, %0d of them at the record limit, %0d corrupt), %0d releases",
        n_records, n_cmds, n_cpl + n_full_cpl + n_corrupt_cpl, n_full_cpl, n_limit_cpl,
        n_corrupt_cpl, n_release);
    $display(
        "tb_ctx: %0d counter events, %0d free ring events, %0d read errors, %0d forwarded reads",
        n_cnt_evts, n_ctx_evts, n_read_errs, n_hazard);
    wait_cycles(100);
    if (exp_ctx_err_cm.size() != 0 || exp_ctx_err_pf.size() != 0 || exp_ctx_err_rd.size() != 0 ||
        exp_cnt_err.size() != 0) begin
      $fatal(1, "error reports never logged: %0d context, %0d prefetch, %0d read, %0d counter",
             exp_ctx_err_cm.size(), exp_ctx_err_pf.size(), exp_ctx_err_rd.size(),
             exp_cnt_err.size());
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
