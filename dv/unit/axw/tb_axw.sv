module tb_axw;

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_iface.vh"

  localparam int LINE_BYTES = 32;
  localparam int ENTRY_BYTES = 16;
  localparam int WATCHDOG_IDLE = 40000;
  localparam longint CHUNK_REGION = 48'h5a00_0000_0000;
  localparam longint READ_REGION = 48'h0000_7000_0000;
  localparam int TRK_CPL_KIND = 1;
  localparam int TRK_BYTES_BIT = 88;
  localparam int TRK_ADDR_BIT = 31;
  localparam int TRK_CHUNK_BIT = 60;
  localparam int TRK_KIND_A_BIT = 0;
  localparam int TRK_KIND_B_BIT = 113;

  // clock, reset and test knobs

  logic clk = 1'b0;
  // reset starts high and falls at once, so the asynchronous reset sees an
  // edge before the first clock
  logic rst_n = 1'b1;
  initial #1 rst_n <= 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  longint last_progress = 0;
  always @(posedge clk) cycle <= cycle + 1;

  string                        test_name;
  int                           cfg_records;
  int                           cfg_contexts;
  int                           cfg_min_beats;
  int                           cfg_max_beats;
  int                           cfg_p_release;
  int                           cfg_p_parity;
  int                           cfg_p_aw;
  int                           cfg_p_w;
  int                           cfg_p_ar;
  int                           cfg_p_r;
  int                           cfg_lat_min;
  int                           cfg_lat_max;
  int                           cfg_p_berr;
  int                           cfg_p_ring_berr;
  int                           cfg_p_rerr;
  int                           cfg_cmd_gap;
  int                           cfg_events;
  int                           cfg_event_gap;
  int                           cfg_reads;
  int                           cfg_cons_pause;
  int                           cfg_reset_at;
  int                           cfg_cpl_log2;
  int                           cfg_evt_log2;
  int                           cfg_trk_flips;
  int                           cfg_wq_flips;
  int                           cfg_wq_row_hits;
  int                           cfg_trk_addr_bit;
  bit                           cfg_trk_kind_double;
  bit                           cfg_flip_parity_bursts;
  int                           cfg_flag_flips;
  int                           cfg_ring_q_flips;
  int                           cfg_ring_q_row_hits;
  int                           cfg_p_close;
  int                           cfg_cpl_err_first;
  int                           cfg_cpl_err_count;
  bit                           cfg_land_failed;
  bit                           cfg_measure;
  bit                           cfg_lenient_flags;
  bit                           cfg_flush;
  bit                           cfg_scrub;
  bit                           hold_b;

  // device under test

  logic                         m_axi_awvalid;
  logic                         m_axi_awready;
  logic  [      MDK_ADDR_W-1:0] m_axi_awaddr;
  logic  [                 7:0] m_axi_awlen;
  logic  [                 2:0] m_axi_awsize;
  logic  [                 1:0] m_axi_awburst;
  logic  [                 3:0] m_axi_awcache;
  logic  [                 2:0] m_axi_awprot;
  logic                         m_axi_wvalid;
  logic                         m_axi_wready;
  logic  [      MDK_DATA_W-1:0] m_axi_wdata;
  logic  [      MDK_KEEP_W-1:0] m_axi_wstrb;
  logic  [      MDK_KEEP_W-1:0] m_axi_wuser;
  logic                         m_axi_wlast;
  logic                         m_axi_bvalid;
  logic                         m_axi_bready;
  logic  [                 1:0] m_axi_bresp;
  logic                         m_axi_arvalid;
  logic                         m_axi_arready;
  logic  [      MDK_ADDR_W-1:0] m_axi_araddr;
  logic  [                 7:0] m_axi_arlen;
  logic  [                 2:0] m_axi_arsize;
  logic  [                 1:0] m_axi_arburst;
  logic  [                 3:0] m_axi_arcache;
  logic  [                 2:0] m_axi_arprot;
  logic                         m_axi_rvalid;
  logic                         m_axi_rready;
  logic  [      MDK_DATA_W-1:0] m_axi_rdata;
  logic  [                 1:0] m_axi_rresp;
  logic                         m_axi_rlast;
  logic                         csr_cmd_resume;
  logic                         scrub_tick;
  logic                         act_wb_we;
  logic  [    MDK_WB_ROW_W-1:0] act_wb_addr;
  logic  [      MDK_BEAT_W-1:0] act_wb_data;
  logic  [      MDK_WB_ROW_W:0] axw_wb_rptr;
  logic                         ctx_cmd_valid;
  logic                         axw_cmd_ready;
  logic  [                 1:0] ctx_cmd_kind;
  logic  [      MDK_ADDR_W-1:0] ctx_cmd_addr;
  logic  [     MDK_BEATS_W-1:0] ctx_cmd_beats;
  logic  [    MDK_WB_ROW_W-1:0] ctx_cmd_row;
  logic  [                15:0] ctx_cmd_ctx;
  logic  [                 7:0] ctx_cmd_outcome;
  logic  [      MDK_RECS_W-1:0] ctx_cmd_records;
  logic  [ MDK_CPL_BYTES_W-1:0] ctx_cmd_bytes;
  logic  [  MDK_CPL_FLAG_W-1:0] ctx_cmd_flags;
  logic  [       MDK_SEQ_W-1:0] ctx_cmd_seq;
  logic                         ctx_rd_valid;
  logic                         axw_rd_ready;
  logic  [      MDK_ADDR_W-1:0] ctx_rd_addr;
  logic  [                 7:0] ctx_rd_len;
  logic                         axw_rdat_valid;
  logic  [      MDK_DATA_W-1:0] axw_rdat_data;
  logic                         axw_rdat_last;
  logic                         axw_rdat_err;
  logic                         rng_wr_valid;
  logic                         axw_rwr_ready;
  logic                         rng_wr_ring;
  logic  [      MDK_ADDR_W-1:0] rng_wr_addr;
  logic  [      MDK_DATA_W-1:0] rng_wr_data;
  logic  [      MDK_KEEP_W-1:0] rng_wr_strb;
  logic                         axw_rwr_done;
  logic                         axw_rwr_done_ring;
  logic                         axw_rwr_done_err;
  logic                         axw_ring_busy;
  logic                         axw_cpl_valid;
  logic                         rng_cpl_ready;
  logic  [                15:0] axw_cpl_ctx;
  logic  [      MDK_ADDR_W-1:0] axw_cpl_addr;
  logic  [      MDK_RECS_W-1:0] axw_cpl_records;
  logic  [ MDK_CPL_BYTES_W-1:0] axw_cpl_bytes;
  logic  [  MDK_CPL_FLAG_W-1:0] axw_cpl_flags;
  logic                         axw_evt_valid;
  logic                         rng_axw_evt_ready;
  logic  [MDK_RING_ENTRY_W-1:0] axw_evt_entry;
  logic                         axw_stopped;
  logic                         axw_write_error;
  logic                         axw_read_error;
  logic  [      MDK_ADDR_W-1:0] axw_werr_addr;
  logic                         axw_err_valid;
  logic  [   MDK_ERR_SRC_W-1:0] axw_err_src;
  logic  [ MDK_ERR_INDEX_W-1:0] axw_err_index;
  logic  [       MDK_SEQ_W-1:0] axw_err_seq;
  logic  [                 2:0] axw_err_lost;
  logic                         axw_idle;
  logic  [      MDK_ADDR_W-1:0] csr_cpl_base;
  logic  [ MDK_RING_LOG2_W-1:0] csr_cpl_log2;
  logic  [  MDK_RING_IDX_W-1:0] csr_cpl_cons;
  logic  [      MDK_ADDR_W-1:0] csr_evt_base;
  logic  [ MDK_RING_LOG2_W-1:0] csr_evt_log2;
  logic  [  MDK_RING_IDX_W-1:0] csr_evt_cons;
  logic  [       MDK_IRQ_W-1:0] csr_irq_enable;
  logic  [       MDK_IRQ_W-1:0] csr_irq_clear;
  logic  [                15:0] csr_irq_count;
  logic  [                15:0] csr_irq_timeout;
  logic                         csr_errlog_pending;
  logic                         ing_rec_malformed;
  logic                         cnt_evt_valid;
  logic                         rng_cnt_evt_ready;
  logic  [MDK_RING_ENTRY_W-1:0] cnt_evt_entry;
  logic                         ctx_evt_valid;
  logic                         rng_ctx_evt_ready;
  logic  [MDK_RING_ENTRY_W-1:0] ctx_evt_entry;
  logic  [  MDK_RING_IDX_W-1:0] rng_cpl_prod;
  logic  [  MDK_RING_IDX_W-1:0] rng_evt_prod;
  logic  [       MDK_IRQ_W-1:0] rng_irq_status;
  logic                         rng_idle;
  logic                         irq;

  mdk_axw u_axw (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wuser      (m_axi_wuser),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .csr_cmd_resume   (csr_cmd_resume),
      .csr_scrub_tick   (scrub_tick),
      .csr_cpl_base     (csr_cpl_base),
      .csr_evt_base     (csr_evt_base),
      .act_wb_we        (act_wb_we),
      .act_wb_addr      (act_wb_addr),
      .act_wb_data      (act_wb_data),
      .axw_wb_rptr      (axw_wb_rptr),
      .ctx_cmd_valid    (ctx_cmd_valid),
      .axw_cmd_ready    (axw_cmd_ready),
      .ctx_cmd_kind     (ctx_cmd_kind),
      .ctx_cmd_addr     (ctx_cmd_addr),
      .ctx_cmd_beats    (ctx_cmd_beats),
      .ctx_cmd_row      (ctx_cmd_row),
      .ctx_cmd_ctx      (ctx_cmd_ctx),
      .ctx_cmd_outcome  (ctx_cmd_outcome),
      .ctx_cmd_records  (ctx_cmd_records),
      .ctx_cmd_bytes    (ctx_cmd_bytes),
      .ctx_cmd_flags    (ctx_cmd_flags),
      .ctx_cmd_seq      (ctx_cmd_seq),
      .ctx_rd_valid     (ctx_rd_valid),
      .axw_rd_ready     (axw_rd_ready),
      .ctx_rd_addr      (ctx_rd_addr),
      .ctx_rd_len       (ctx_rd_len),
      .axw_rdat_valid   (axw_rdat_valid),
      .axw_rdat_data    (axw_rdat_data),
      .axw_rdat_last    (axw_rdat_last),
      .axw_rdat_err     (axw_rdat_err),
      .rng_wr_valid     (rng_wr_valid),
      .axw_rwr_ready    (axw_rwr_ready),
      .rng_wr_ring      (rng_wr_ring),
      .rng_wr_addr      (rng_wr_addr),
      .rng_wr_data      (rng_wr_data),
      .rng_wr_strb      (rng_wr_strb),
      .axw_rwr_done     (axw_rwr_done),
      .axw_rwr_done_ring(axw_rwr_done_ring),
      .axw_rwr_done_err (axw_rwr_done_err),
      .axw_ring_busy    (axw_ring_busy),
      .axw_cpl_valid    (axw_cpl_valid),
      .rng_cpl_ready    (rng_cpl_ready),
      .axw_cpl_ctx      (axw_cpl_ctx),
      .axw_cpl_addr     (axw_cpl_addr),
      .axw_cpl_records  (axw_cpl_records),
      .axw_cpl_bytes    (axw_cpl_bytes),
      .axw_cpl_flags    (axw_cpl_flags),
      .axw_evt_valid    (axw_evt_valid),
      .rng_axw_evt_ready(rng_axw_evt_ready),
      .axw_evt_entry    (axw_evt_entry),
      .axw_stopped      (axw_stopped),
      .axw_write_error  (axw_write_error),
      .axw_read_error   (axw_read_error),
      .axw_werr_addr    (axw_werr_addr),
      .axw_err_valid    (axw_err_valid),
      .axw_err_src      (axw_err_src),
      .axw_err_index    (axw_err_index),
      .axw_err_seq      (axw_err_seq),
      .axw_err_lost     (axw_err_lost),
      .axw_idle         (axw_idle)
  );

  mdk_rng u_rng (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_cpl_base      (csr_cpl_base),
      .csr_cpl_log2      (csr_cpl_log2),
      .csr_cpl_cons      (csr_cpl_cons),
      .csr_evt_base      (csr_evt_base),
      .csr_evt_log2      (csr_evt_log2),
      .csr_evt_cons      (csr_evt_cons),
      .csr_irq_enable    (csr_irq_enable),
      .csr_irq_clear     (csr_irq_clear),
      .csr_irq_count     (csr_irq_count),
      .csr_irq_timeout   (csr_irq_timeout),
      .csr_errlog_pending(csr_errlog_pending),
      .ing_rec_malformed (ing_rec_malformed),
      .axw_write_error   (axw_write_error),
      .axw_read_error    (axw_read_error),
      .axw_cpl_valid     (axw_cpl_valid),
      .rng_cpl_ready     (rng_cpl_ready),
      .axw_cpl_ctx       (axw_cpl_ctx),
      .axw_cpl_addr      (axw_cpl_addr),
      .axw_cpl_records   (axw_cpl_records),
      .axw_cpl_bytes     (axw_cpl_bytes),
      .axw_cpl_flags     (axw_cpl_flags),
      .cnt_evt_valid     (cnt_evt_valid),
      .rng_cnt_evt_ready (rng_cnt_evt_ready),
      .cnt_evt_entry     (cnt_evt_entry),
      .ctx_evt_valid     (ctx_evt_valid),
      .rng_ctx_evt_ready (rng_ctx_evt_ready),
      .ctx_evt_entry     (ctx_evt_entry),
      .axw_evt_valid     (axw_evt_valid),
      .rng_axw_evt_ready (rng_axw_evt_ready),
      .axw_evt_entry     (axw_evt_entry),
      .rng_wr_valid      (rng_wr_valid),
      .axw_rwr_ready     (axw_rwr_ready),
      .rng_wr_ring       (rng_wr_ring),
      .rng_wr_addr       (rng_wr_addr),
      .rng_wr_data       (rng_wr_data),
      .rng_wr_strb       (rng_wr_strb),
      .axw_rwr_done      (axw_rwr_done),
      .axw_rwr_done_ring (axw_rwr_done_ring),
      .axw_rwr_done_err  (axw_rwr_done_err),
      .axw_ring_busy     (axw_ring_busy),
      .rng_cpl_prod      (rng_cpl_prod),
      .rng_evt_prod      (rng_evt_prod),
      .rng_irq_status    (rng_irq_status),
      .rng_idle          (rng_idle),
      .irq               (irq)
  );

  // helpers

  `include "mdk_tb_random.svh"

  mdk_tb_random main_random = new("main");
  mdk_tb_random responder_random = new("responder");
  mdk_tb_random alloc_random = new("alloc");
  mdk_tb_random consumer_random = new("consumer");
  mdk_tb_random resume_random = new("resume");
  mdk_tb_random csr_random = new("csr");
  mdk_tb_random writer_random = new("writer");
  mdk_tb_random sender_random = new("sender");
  mdk_tb_random reader_random = new("reader");
  mdk_tb_random wq_random = new("write queue");
  mdk_tb_random flag_random = new("flag store");
  mdk_tb_random ring_q_random = new("ring queue");

  function automatic bit chance(mdk_tb_random stream, int percent);
    return (stream.next() % 100) < percent;
  endfunction

  function automatic int range(mdk_tb_random stream, int low, int high);
    return low + int'(stream.next() % (high - low + 1));
  endfunction

  function automatic bit odd_parity(logic [7:0] value);
    return ~^value;
  endfunction

  function automatic bit [255:0] read_pattern(longint addr);
    bit [255:0] line;
    for (int word = 0; word < 8; word++) begin
      line[word*32+:32] = 32'(addr * 32'h9e37_79b9) ^ 32'(word * 32'h85eb_ca6b) ^ 32'h1357_2468;
    end
    return line;
  endfunction

  function automatic longint ring_slot_addr(longint base, int log2, int index);
    return base + longint'(ENTRY_BYTES) * longint'(index & ((1 << log2) - 1));
  endfunction

  // drivers change inputs one time unit after the edge and look at ready in
  // the middle of the cycle. a valid is never dropped and raised again in one
  // time step, because Verilator 5.052 can lose the second of two such updates
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic fail(string message);
    $display("[%0d] FAIL %s: %s", cycle, test_name, message);
    $fatal(1, "%s", message);
  endtask

  // reference state of the block

  typedef struct {
    longint addr;
    int beats;
    int ctx;
    int chunk;
    int record;
    bit parity;
    bit responded;
    bit failed;
    bit trk_flip;
    bit wq_flip;
    bit resp_flag_flip;
    bit force_error;
    longint b_time;
  } burst_t;

  typedef struct {
    longint addr;
    int beats;
    int ctx;
    int first_burst;
    int bursts;
    int bursts_ok;
    bit failed;
    bit [7:0] bytes[];
    bit parity_bits[];
  } record_t;

  typedef struct {
    int ctx;
    longint base;
    int size;
    int fill;
    int records;
    bit failed;
    bit parity;
  } chunk_t;

  typedef struct {
    int ctx;
    longint addr;
    int records;
    int bytes;
    int flags;
    int chunk;
    int bursts_before;
    longint accept_time;
    bit tracker_flip;
    int exact_flags;
  } cpl_t;

  typedef struct {
    bit [127:0] entry;
    longint accept_time;
    bit issued;
  } axw_evt_t;

  burst_t bursts[$];
  record_t records[$];
  chunk_t chunks[$];
  cpl_t cpls[$];
  int open_chunk[int];
  int next_chunk_page;

  // write buffer contents as written
  bit [MDK_BEAT_W-1:0] wb_rows[MDK_WB_ROWS];
  bit [31:0] wb_flipped[MDK_WB_ROWS];
  int wb_wptr;

  // commands waiting for the sender
  typedef struct {
    int kind;
    longint addr;
    int beats;
    int row;
    int ctx;
    int outcome;
    int records;
    int bytes;
    int flags;
    int cpl;
    int seq;
  } cmd_t;
  cmd_t cmd_q[$];

  // expected events per source, and write-error events from the manager
  bit [127:0] exp_cnt_evt[$];
  bit [127:0] exp_ctx_evt[$];
  // write error events by burst, whose fields are read as the event is checked
  int exp_axw_evt[$];
  int both_errors_seen;
  axw_evt_t axw_evt_seen[$];

  // expected error reports
  int exp_wbuf_reports[int];
  int exp_wbuf_total;
  int exp_resp_reports;
  typedef struct {
    int seq;
    longint addr;
  } fail_t;
  fail_t exp_rec_fail[$];

  // register file upsets: expected reports by index
  int exp_rf_reports[int];
  int exp_rf_total;
  int got_rf_total;
  longint exp_ring_fail[$];
  int read_errors_sent;
  int exp_tracker_reports;
  int got_wbuf_total;
  int got_resp_reports;
  int read_error_pulses;
  int got_tracker_reports;
  int lost_reports;

  // progress counters
  int records_queued;
  int cpl_consumed;
  int evt_consumed;
  int cpl_handshakes;
  int cpl_allocs;
  int rec_allocs;
  int rec_flips_left;
  int rec_aw_ptr;
  int rec_b_ptr;
  int reads_pending;
  bit sources_done;
  bit writer_done;
  bit reader_done;
  longint w_first;
  longint w_last;
  longint w_beats;
  longint w_busy;

  // host memory: 32-byte lines with per-byte parity bits

  bit [255:0] mem_data[longint];
  bit [31:0] mem_par[longint];

  function automatic bit [7:0] mem_byte(longint addr);
    longint line = addr >> 5;
    if (!mem_data.exists(line)) return 8'h00;
    return mem_data[line][(addr&31)*8+:8];
  endfunction

  function automatic bit mem_parity(longint addr);
    longint line = addr >> 5;
    if (!mem_par.exists(line)) return 1'b0;
    return mem_par[line][addr&31];
  endfunction

  function automatic bit [127:0] mem_entry(longint addr);
    bit [127:0] entry;
    for (int i = 0; i < ENTRY_BYTES; i++) entry[i*8+:8] = mem_byte(addr + i);
    return entry;
  endfunction

  task automatic mem_write(longint addr, bit [255:0] data, bit [31:0] strb, bit [31:0] user);
    longint line = addr >> 5;
    bit [255:0] old_data;
    bit [31:0] old_par;
    old_data = mem_data.exists(line) ? mem_data[line] : '0;
    old_par  = mem_par.exists(line) ? mem_par[line] : '0;
    for (int i = 0; i < LINE_BYTES; i++) begin
      if (strb[i]) begin
        old_data[i*8+:8] = data[i*8+:8];
        old_par[i] = user[i];
      end
    end
    mem_data[line] = old_data;
    mem_par[line]  = old_par;
  endtask

  // test selection

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    cfg_records = 1200;
    cfg_contexts = 8;
    cfg_min_beats = 1;
    cfg_max_beats = 32;
    cfg_p_release = 10;
    cfg_p_parity = 0;
    cfg_p_aw = 70;
    cfg_p_w = 80;
    cfg_p_ar = 60;
    cfg_p_r = 70;
    cfg_lat_min = 0;
    cfg_lat_max = 768;
    cfg_p_berr = 0;
    cfg_p_ring_berr = 0;
    cfg_p_rerr = 0;
    cfg_cmd_gap = 3;
    cfg_events = 60;
    cfg_event_gap = 60;
    cfg_reads = 60;
    cfg_cons_pause = 30;
    cfg_reset_at = 0;
    cfg_cpl_log2 = 3;
    cfg_evt_log2 = 2;
    cfg_trk_flips = 0;
    cfg_wq_flips = 0;
    cfg_wq_row_hits = 0;
    cfg_trk_addr_bit = TRK_ADDR_BIT;
    cfg_trk_kind_double = 0;
    cfg_flip_parity_bursts = 0;
    cfg_flag_flips = 0;
    cfg_ring_q_flips = 0;
    cfg_ring_q_row_hits = 0;
    cfg_p_close = 5;
    cfg_cpl_err_first = -1;
    cfg_cpl_err_count = 0;
    cfg_land_failed = 0;
    rec_flips_left = 0;
    cfg_measure = 0;
    cfg_lenient_flags = 0;
    cfg_flush = 0;
    cfg_scrub = 0;
    hold_b = 0;
    case (test_name)
      "random": ;
      "throughput": begin
        cfg_records = 600;
        cfg_min_beats = 12;
        cfg_max_beats = 12;
        cfg_p_release = 0;
        cfg_p_aw = 100;
        cfg_p_w = 100;
        cfg_lat_min = 200;
        cfg_cmd_gap = 0;
        cfg_events = 0;
        cfg_reads = 0;
        cfg_cons_pause = 0;
        cfg_cpl_log2 = 6;
        cfg_measure = 1;
      end
      "small": begin
        cfg_records = 1500;
        cfg_min_beats = 1;
        cfg_max_beats = 2;
        cfg_p_aw = 100;
        cfg_p_w = 100;
        cfg_lat_min = 600;
        cfg_cmd_gap = 0;
        cfg_cons_pause = 5;
      end
      "errors": begin
        cfg_records = 900;
        cfg_p_berr = 2;
        cfg_p_ring_berr = 5;
        cfg_p_rerr = 5;
        cfg_p_parity = 3;
      end
      "tracker": begin
        cfg_records = 300;
        cfg_lat_min = 500;
        cfg_trk_flips = 6;
        rec_flips_left = 6;
      end
      "reset": begin
        cfg_records  = 500;
        cfg_reset_at = 3000;
        cfg_p_berr   = 1;
      end
      "rings": begin
        cfg_records = 500;
        cfg_events = 400;
        cfg_cpl_log2 = 1;
        cfg_evt_log2 = 1;
        cfg_cons_pause = 80;
        cfg_p_ring_berr = 4;
        cfg_max_beats = 4;
      end
      // both event sources offer an event in every cycle beside completions
      // and write errors, with short responses so that the queue drains
      "events": begin
        cfg_records = 400;
        cfg_events = 600;
        cfg_event_gap = 0;
        cfg_lat_max = 40;
        cfg_cons_pause = 0;
        cfg_cpl_log2 = 4;
        cfg_evt_log2 = 5;
        cfg_p_close = 30;
        cfg_p_berr = 1;
        cfg_p_ring_berr = 2;
      end
      // the host takes each entry of a 2-entry completion ring as it lands,
      // and the third completion-ring write lands but gets SLVERR
      "ring_taken": begin
        cfg_records = 200;
        cfg_lat_min = 300;
        cfg_lat_max = 768;
        cfg_cons_pause = 0;
        cfg_cpl_log2 = 1;
        cfg_p_close = 30;
        cfg_events = 20;
        cfg_cpl_err_first = 2;
        cfg_cpl_err_count = 1;
        cfg_land_failed = 1;
      end
      // the third completion-ring write and its rewrite get SLVERR
      "ring_retry": begin
        cfg_records = 200;
        cfg_lat_min = 50;
        cfg_lat_max = 200;
        cfg_cpl_log2 = 2;
        cfg_p_close = 30;
        cfg_events = 20;
        cfg_cpl_err_first = 2;
        cfg_cpl_err_count = 2;
      end
      // more failed contexts than table slots, with flushes that end the
      // overflow
      "overflow": begin
        cfg_records = 700;
        cfg_contexts = 40;
        cfg_p_berr = 20;
        cfg_lenient_flags = 1;
        cfg_flush = 1;
      end

      // every row carries a bad lane and W runs back to back, so a write buffer
      // report meets its waiting one whenever a response error is logged
      "storm": begin
        cfg_records = 400;
        cfg_contexts = 4;
        cfg_p_release = 0;
        cfg_p_parity = 100;
        cfg_p_berr = 10;
        cfg_p_aw = 100;
        cfg_p_w = 100;
        cfg_lat_min = 50;
        cfg_lat_max = 200;
        cfg_cmd_gap = 0;
      end
      // a burst with a bad write buffer lane also takes an upset in a chunk
      // bit of its tracker address, and its event must still name its chunk
      "tracker_parity": begin
        cfg_records = 400;
        cfg_lat_min = 500;
        cfg_p_parity = 10;
        rec_flips_left = 6;
        cfg_trk_addr_bit = TRK_CHUNK_BIT;
        cfg_flip_parity_bursts = 1;
      end
      // both kind copies of a record burst's entry fail, so the kind comes
      // from the first copy as the check byte restores it
      "tracker_kind": begin
        cfg_records = 400;
        cfg_lat_min = 500;
        rec_flips_left = 6;
        cfg_trk_kind_double = 1;
      end
      // many bursts get both an error response and a bad write buffer lane
      "error_parity": begin
        cfg_records = 400;
        cfg_contexts = 4;
        cfg_p_berr = 12;
        cfg_p_parity = 30;
        cfg_max_beats = 8;
      end
      // W runs slowly, so that the write queue holds entries behind its head
      "wq_upset": begin
        cfg_records = 600;
        cfg_p_w = 30;
        cfg_p_berr = 2;
        cfg_wq_flips = 12;
      end
      // record entries take two or three upsets, two of them in the same bit
      // of different bytes, and W must still carry the length that AW
      // announced
      "wq_double": begin
        cfg_records = 200;
        cfg_p_w = 30;
        cfg_wq_flips = 1;
        cfg_wq_row_hits = 2;
      end
      "wq_triple": begin
        cfg_records = 300;
        cfg_p_w = 30;
        cfg_wq_flips = 3;
        cfg_wq_row_hits = 3;
      end
      // the host leaves a small completion ring full for long stretches, so
      // retirement lags the responses by more than a flag row
      "flag_upset": begin
        cfg_records = 900;
        cfg_lat_min = 300;
        cfg_cons_pause = 97;
        cfg_cpl_log2 = 1;
        cfg_p_close = 10;
        cfg_p_berr = 2;
        cfg_flag_flips = 8;
      end
      "ring_q_upset": begin
        cfg_records = 500;
        cfg_events = 300;
        cfg_event_gap = 4;
        cfg_lat_min = 200;
        cfg_p_close = 20;
        cfg_ring_q_flips = 10;
      end
      // rows take two or three upsets, two of them in the same bit of
      // different groups, and every ring write must still be answered by its
      // own response
      "ring_q_double": begin
        cfg_records = 500;
        cfg_events = 300;
        cfg_event_gap = 4;
        cfg_lat_min = 200;
        cfg_p_close = 20;
        cfg_ring_q_flips = 6;
        cfg_ring_q_row_hits = 2;
      end
      "ring_q_triple": begin
        cfg_records = 500;
        cfg_events = 300;
        cfg_event_gap = 4;
        cfg_lat_min = 200;
        cfg_p_close = 20;
        cfg_ring_q_flips = 6;
        cfg_ring_q_row_hits = 3;
      end
      "scrub": begin
        cfg_records = 40;
        cfg_lat_min = 300;
        cfg_scrub   = 1;
        cfg_p_close = 20;
      end
      "resume_meet": begin
        cfg_records = 300;
        cfg_lat_min = 20;
        cfg_lat_max = 60;
        cfg_events  = 0;
      end
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
  end

  // host memory responder

  typedef struct {
    longint addr;
    int len;
    int ring;
    int burst;
    longint t_aw;
    bit [255:0] data;
    bit [31:0] strb;
  } aw_t;

  typedef struct {
    bit [255:0] data;
    bit [31:0] strb;
    bit [31:0] user;
    bit last;
  } w_t;

  typedef struct {
    longint due;
    bit [1:0] resp;
    aw_t aw;
  } b_t;

  typedef struct {
    longint addr;
    int len;
    longint due;
  } ar_t;

  aw_t aw_q[$];
  w_t w_q[$];
  b_t b_q[$];
  ar_t ar_q[$];
  ar_t r_exp_q[$];
  bit r_err_exp[$];
  longint last_b_due;
  longint last_r_due;
  int r_beat;
  int ring_fail_count;

  // ring writes unanswered per beat, and failed ring writes waiting for their
  // rewrite. a beat holds one write of its ring at a time, so a failed entry
  // is rewritten before anything else reaches its slot
  typedef struct {
    bit [255:0] data;
    bit [31:0] strb;
    bit resumed;
    longint failed_at;
  } failed_ring_t;
  int ring_beat_busy[longint];
  failed_ring_t failed_ring[longint];
  int cpl_ring_writes;
  int cpl_failures;
  longint cpl_err_addr;
  int stops_seen;
  bit taken_early_seen;

  // ring of an address, or -1 for record data
  function automatic int ring_of(longint addr);
    longint cpl_end = csr_cpl_base + (longint'(ENTRY_BYTES) << csr_cpl_log2);
    longint evt_end = csr_evt_base + (longint'(ENTRY_BYTES) << csr_evt_log2);
    if (addr + LINE_BYTES > csr_cpl_base && addr < cpl_end) return MDK_RING_CPL;
    if (addr + LINE_BYTES > csr_evt_base && addr < evt_end) return MDK_RING_EVT;
    return -1;
  endfunction

  // write address
  task automatic take_aw();
    aw_t aw;
    aw.addr  = m_axi_awaddr;
    aw.len   = m_axi_awlen;
    aw.t_aw  = cycle;
    aw.ring  = ring_of(aw.addr);
    aw.burst = -1;
    if (m_axi_awsize != MDK_AXI_SIZE_32B || m_axi_awburst != MDK_AXI_BURST_INCR
        || m_axi_awcache != 4'b0011 || m_axi_awprot != 3'b000) begin
      fail("write address attributes");
    end
    if (aw.addr[4:0] != 0) fail($sformatf("write address %h not 32-byte aligned", aw.addr));
    if ((aw.addr & 4095) + (aw.len + 1) * LINE_BYTES > 4096) begin
      fail($sformatf("burst at %h length %0d crosses 4 KiB", aw.addr, aw.len + 1));
    end
    if (aw.ring < 0) begin
      if (rec_aw_ptr >= bursts.size()) fail($sformatf("unexpected burst at %h", aw.addr));
      if (bursts[rec_aw_ptr].addr != aw.addr || bursts[rec_aw_ptr].beats != aw.len + 1) begin
        fail($sformatf(
             "burst %0d at %h len %0d, expected %h len %0d",
             rec_aw_ptr,
             aw.addr,
             aw.len + 1,
             bursts[rec_aw_ptr].addr,
             bursts[rec_aw_ptr].beats
             ));
      end
      aw.burst = rec_aw_ptr;
      rec_aw_ptr++;
    end else if (aw.len != 0) begin
      fail("ring write longer than one beat");
    end
    aw_q.push_back(aw);
    last_progress = cycle;
  endtask

  // pair addresses with data and schedule the response
  task automatic complete_bursts();
    while (aw_q.size() > 0 && w_q.size() > aw_q[0].len) begin
      aw_t aw = aw_q.pop_front();
      b_t  b;
      bit  error = aw.ring < 0 ? chance(responder_random, cfg_p_berr) :
                                 chance(responder_random, cfg_p_ring_berr);
      if (aw.ring < 0 && bursts[aw.burst].force_error) error = 1;
      if (aw.ring == MDK_RING_CPL) begin
        if (cpl_ring_writes == cfg_cpl_err_first || (cpl_failures > 0
            && cpl_failures < cfg_cpl_err_count && aw.addr == cpl_err_addr)) begin
          error = 1;
          cpl_err_addr = aw.addr;
          cpl_failures++;
        end
        cpl_ring_writes++;
      end
      for (int beat = 0; beat <= aw.len; beat++) begin
        w_t w = w_q.pop_front();
        if (w.last != (beat == aw.len))
          fail($sformatf("wlast wrong on beat %0d of %0d", beat, aw.len + 1));
        if (aw.ring < 0 && w.strb != (bursts[aw.burst].wq_flip ? '0 : '1)) begin
          fail($sformatf("record burst %0d beat strobes %h", aw.burst, w.strb));
        end
        if (aw.ring >= 0 && w.strb != '1 && w.strb != 32'hffff_0000 && w.strb != 32'h0000_ffff) begin
          fail($sformatf("ring write strobes %h", w.strb));
        end
        for (int i = 0; i < LINE_BYTES; i++) begin
          if (aw.ring >= 0 && w.user[i] != odd_parity(w.data[i*8+:8]))
            fail("ring write user parity");
        end
        if (!error || (aw.ring >= 0 && cfg_land_failed))
          mem_write(aw.addr + beat * LINE_BYTES, w.data, w.strb, w.user);
        if (aw.ring >= 0) begin
          aw.data = w.data;
          aw.strb = w.strb;
          if (failed_ring.exists(aw.addr) && aw.t_aw > failed_ring[aw.addr].failed_at) begin
            for (int half = 0; half < 2; half++) begin
              if (failed_ring[aw.addr].strb[half*16] && (!w.strb[half*16]
                  || w.data[half*128+:128] != failed_ring[aw.addr].data[half*128+:128])) begin
                fail($sformatf(
                     "ring write at %h does not repeat the failed entry in half %0d", aw.addr, half
                     ));
              end
            end
            failed_ring.delete(aw.addr);
          end
        end
        b.resp = error ? MDK_AXI_RESP_SLVERR : MDK_AXI_RESP_OKAY;
      end
      if (aw.ring < 0) begin
        w_last = cycle;
        w_busy = w_beats;
      end
      b.aw  = aw;
      b.due = cycle + range(responder_random, cfg_lat_min, cfg_lat_max);
      if (b.due <= last_b_due) b.due = last_b_due + 1;
      last_b_due = b.due;
      b_q.push_back(b);
    end
  endtask

  // a write response as it is accepted
  task automatic take_b(b_t b);
    if (b.aw.ring < 0) begin
      int id = b.aw.burst;
      int rec = bursts[id].record;
      if (id != rec_b_ptr) fail("write responses out of order");
      rec_b_ptr++;
      bursts[id].responded = 1;
      bursts[id].b_time = cycle;
      if (b.resp != MDK_AXI_RESP_OKAY) begin
        bursts[id].failed = 1;
        records[rec].failed = 1;
        expect_burst_failure(id);
      end else begin
        if (bursts[id].resp_flag_flip) expect_burst_failure(id);
        else if (bursts[id].parity || bursts[id].trk_flip) expect_parity_event(id);
      end
      if (b.resp == MDK_AXI_RESP_OKAY) records[rec].bursts_ok++;
      if (records[rec].bursts_ok == records[rec].bursts) check_record(rec);
    end else if (b.resp != MDK_AXI_RESP_OKAY) begin
      exp_resp_reports++;
      exp_ring_fail.push_back(b.aw.addr);
      ring_fail_count++;
      failed_ring[b.aw.addr] = '{b.aw.data, b.aw.strb, 1'b0, cycle};
      if (b.aw.ring == MDK_RING_CPL && csr_cpl_cons != rng_cpl_prod) taken_early_seen = 1;
    end
    if (b.aw.ring >= 0) ring_beat_busy[b.aw.addr]--;
    last_progress = cycle;
  endtask

  // events and logged failures are kept in burst order, because a flag store
  // upset can add one for a burst that has already been answered
  task automatic push_axw_event(int id);
    int at = exp_axw_evt.size();
    while (at > 0 && exp_axw_evt[at-1] > id) at--;
    exp_axw_evt.insert(at, id);
  endtask

  task automatic expect_burst_failure(int id);
    int rec = bursts[id].record;
    int at = exp_rec_fail.size();
    chunks[bursts[id].chunk].failed = 1;
    exp_resp_reports++;
    while (at > 0 && exp_rec_fail[at-1].seq > rec + 1) at--;
    exp_rec_fail.insert(at, '{rec + 1, event_addr(id)});
    push_axw_event(id);
  endtask

  task automatic expect_parity_event(int id);
    push_axw_event(id);
  endtask

  // a single upset in the address bytes of a tracker entry is restored, so an
  // event always names the burst's own address
  function automatic longint event_addr(int id);
    return bursts[id].addr;
  endfunction

  // bit 16 of word 2 marks a data parity error, with or without a failed
  // response. a failed tracker entry counts as one
  function automatic bit [127:0] write_error_event(int id);
    bit [127:0] entry = '0;
    longint addr = event_addr(id);
    entry[7:0] = MDK_EVT_WRITE_ERROR;
    entry[23:8] = 16'(bursts[id].ctx);
    entry[63:32] = addr[31:0];
    entry[79:64] = addr[47:32];
    entry[80] = bursts[id].parity || bursts[id].trk_flip;
    return entry;
  endfunction

  // record image in host memory
  task automatic check_record(int rec);
    int first_beats = bursts[records[rec].first_burst].beats;
    for (int i = 0; i < records[rec].beats * LINE_BYTES; i++) begin
      longint addr = records[rec].addr + i;
      int id = records[rec].first_burst + (i / LINE_BYTES >= first_beats ? 1 : 0);
      // host memory starts as zero with zero parity bits
      if (bursts[id].wq_flip) begin
        if (mem_byte(addr) != 8'h00 || mem_parity(addr) != 1'b0)
          fail($sformatf("record %0d byte %0d written by a burst without strobes", rec, i));
        continue;
      end
      if (mem_byte(
              addr
          ) != records[rec].bytes[i] || mem_parity(
              addr
          ) != records[rec].parity_bits[i]) begin
        fail($sformatf(
             "record %0d byte %0d at %h: got %h/%0d expected %h/%0d",
             rec,
             i,
             addr,
             mem_byte(
                 addr
             ),
             mem_parity(
                 addr
             ),
             records[rec].bytes[i],
             records[rec].parity_bits[i]
             ));
      end
    end
  endtask

  b_t   b_cur;
  bit   b_busy;
  logic aw_held;
  logic stopped_d1;
  ar_t  r_cur;
  bit   r_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_bresp   <= 2'b00;
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_rlast   <= 1'b0;
      m_axi_rresp   <= 2'b00;
      m_axi_rdata   <= '0;
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      ar_q.delete();
      b_busy     = 0;
      r_busy     = 0;
      aw_held    = 0;
      stopped_d1 = 0;
      r_beat     = 0;
      last_b_due = 0;
      last_r_due = 0;
      ring_beat_busy.delete();
      failed_ring.delete();
      cpl_ring_writes = 0;
      cpl_failures = 0;
      stops_seen = 0;
      taken_early_seen = 0;
    end else begin
      // no new burst or ring write starts once delivery has stopped
      if (m_axi_awvalid && !aw_held && stopped_d1) begin
        automatic
        bit
        second = ring_of(
            m_axi_awaddr
        ) < 0 && rec_aw_ptr > 0 && rec_aw_ptr < bursts.size() &&
            bursts[rec_aw_ptr].record == bursts[rec_aw_ptr-1].record;
        if (!second) fail($sformatf("burst at %h started after delivery stopped", m_axi_awaddr));
      end
      if (m_axi_awvalid && !aw_held && ring_of(m_axi_awaddr) >= 0) begin
        if (ring_beat_busy.exists(m_axi_awaddr) && ring_beat_busy[m_axi_awaddr] != 0)
          fail($sformatf("ring write to %h with that beat unanswered", m_axi_awaddr));
        if (failed_ring.exists(m_axi_awaddr) && !failed_ring[m_axi_awaddr].resumed)
          fail($sformatf("failed ring write at %h repeated before the resume", m_axi_awaddr));
        if (ring_beat_busy.exists(m_axi_awaddr)) ring_beat_busy[m_axi_awaddr]++;
        else ring_beat_busy[m_axi_awaddr] = 1;
      end
      if (csr_cmd_resume) begin
        foreach (failed_ring[addr]) failed_ring[addr].resumed = 1;
      end
      if (axw_stopped && !stopped_d1) stops_seen++;
      aw_held = m_axi_awvalid && !m_axi_awready;
      stopped_d1 = axw_stopped;

      // handshakes of the cycle that ends here
      if (m_axi_awvalid && m_axi_awready) take_aw();
      if (m_axi_wvalid && m_axi_wready) begin
        w_t w;
        w.data = m_axi_wdata;
        w.strb = m_axi_wstrb;
        w.user = m_axi_wuser;
        w.last = m_axi_wlast;
        w_q.push_back(w);
        if (w_first == 0) w_first = cycle;
        w_beats++;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        take_b(b_cur);
        b_busy = 0;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        ar_t ar;
        ar.addr = m_axi_araddr;
        ar.len  = m_axi_arlen;
        ar.due  = cycle + range(responder_random, cfg_lat_min / 4, cfg_lat_max);
        if (ar.due <= last_r_due) ar.due = last_r_due + 1;
        last_r_due = ar.due;
        if (m_axi_arsize != MDK_AXI_SIZE_32B || m_axi_arburst != MDK_AXI_BURST_INCR
            || m_axi_arcache != 4'b0011 || m_axi_arprot != 3'b000) begin
          fail("read address attributes");
        end
        if (r_exp_q.size() == 0 || r_exp_q[0].addr != ar.addr || r_exp_q[0].len != ar.len) begin
          fail($sformatf("unexpected read at %h", ar.addr));
        end
        void'(r_exp_q.pop_front());
        ar_q.push_back(ar);
      end
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rlast) begin
          r_busy = 0;
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      complete_bursts();

      // next cycle
      m_axi_awready <= chance(responder_random, cfg_p_aw);
      m_axi_wready  <= chance(responder_random, cfg_p_w);
      m_axi_arready <= chance(responder_random, cfg_p_ar);
      if (!b_busy && !hold_b && b_q.size() > 0 && b_q[0].due <= cycle) begin
        b_cur  = b_q.pop_front();
        b_busy = 1;
      end
      m_axi_bvalid <= b_busy;
      m_axi_bresp  <= b_cur.resp;
      if (!r_busy && ar_q.size() > 0 && ar_q[0].due <= cycle) begin
        r_cur  = ar_q.pop_front();
        r_busy = 1;
        r_beat = 0;
      end
      if (m_axi_rvalid && !m_axi_rready) begin
        // hold
      end else if (r_busy && chance(responder_random, cfg_p_r)) begin
        automatic bit error = chance(responder_random, cfg_p_rerr);
        automatic longint addr = r_cur.addr + r_beat * LINE_BYTES;
        m_axi_rvalid <= 1'b1;
        m_axi_rdata  <= read_pattern(addr);
        m_axi_rlast  <= r_beat == r_cur.len;
        m_axi_rresp  <= error ? MDK_AXI_RESP_SLVERR : MDK_AXI_RESP_OKAY;
        r_err_exp.push_back(error);
        if (error) read_errors_sent++;
      end else begin
        m_axi_rvalid <= 1'b0;
      end
    end
  end

  // record writer and commit stand-in

  function automatic int wb_used();
    return (wb_wptr - int'(axw_wb_rptr)) & (2 * MDK_WB_ROWS - 1);
  endfunction

  task automatic new_chunk(int ctx);
    chunk_t chunk;
    int sizes[3] = '{4096, 16384, 65536};
    chunk.ctx  = ctx;
    chunk.size = sizes[writer_random.next()%3];
    next_chunk_page += 16;
    chunk.base = CHUNK_REGION + longint'(next_chunk_page) * 65536 + (longint'(ctx & 3) << 40);
    chunk.base = chunk.base - (chunk.base % chunk.size);
    chunk.fill = 0;
    chunk.records = 0;
    chunk.failed = 0;
    chunk.parity = 0;
    chunks.push_back(chunk);
    open_chunk[ctx] = chunks.size() - 1;
  endtask

  task automatic close_chunk(int ctx);
    cmd_t cmd;
    cpl_t cpl;
    int   id = open_chunk[ctx];
    cpl.ctx = ctx;
    cpl.addr = chunks[id].base;
    cpl.records = chunks[id].records;
    cpl.bytes = chunks[id].fill;
    cpl.flags = (chance(writer_random, 20) ? (1 << MDK_CPLF_CORRUPT) : 0) |
        (chance(writer_random, 20) && !cfg_flush ? (1 << MDK_CPLF_RETURNED) : 0);
    cpl.chunk = id;
    cpl.bursts_before = bursts.size();
    cpl.accept_time = 0;
    cpl.tracker_flip = 0;
    cpl.exact_flags = -1;
    cpls.push_back(cpl);
    cmd.kind = MDK_CMD_CPL;
    cmd.addr = cpl.addr;
    cmd.beats = 0;
    cmd.row = 0;
    cmd.ctx = ctx;
    cmd.outcome = 0;
    cmd.records = cpl.records;
    cmd.bytes = cpl.bytes;
    cmd.flags = cpl.flags;
    cmd.cpl = cpls.size() - 1;
    cmd_q.push_back(cmd);
    open_chunk.delete(ctx);
  endtask

  task automatic queue_record(int ctx, int beats, bit release_only);
    int   row0 = wb_wptr & (MDK_WB_ROWS - 1);
    int   outcome = writer_random.next() & 8'hff;
    cmd_t cmd;
    while (wb_used() > MDK_WB_ROWS - beats) begin
      act_wb_we <= 1'b0;
      tick();
    end
    for (int b = 0; b < beats; b++) begin
      bit [MDK_BEAT_W-1:0] row;
      int r = (row0 + b) & (MDK_WB_ROWS - 1);
      wb_flipped[r] = 0;
      for (int lane = 0; lane < MDK_LANES; lane++) begin
        bit [7:0] value = writer_random.next();
        row[lane*9+:9] = {odd_parity(value), value};
      end
      if (chance(writer_random, cfg_p_parity)) begin
        int lane = writer_random.next() % MDK_LANES;
        row[lane*9+8] = ~row[lane*9+8];
        wb_flipped[r][lane] = 1'b1;
      end
      if (force_parity_next && b == 0 && !wb_flipped[r][0]) begin
        row[8] = ~row[8];
        wb_flipped[r][0] = 1'b1;
      end
      wb_rows[r] = row;
      act_wb_we   <= 1'b1;
      act_wb_addr <= r[MDK_WB_ROW_W-1:0];
      act_wb_data <= row;
      tick();
      wb_wptr = (wb_wptr + 1) & (2 * MDK_WB_ROWS - 1);
    end

    cmd.row = row0;
    cmd.beats = beats;
    cmd.ctx = ctx;
    cmd.outcome = outcome;
    cmd.records = 0;
    cmd.bytes = 0;
    cmd.flags = 0;
    cmd.cpl = -1;
    if (release_only) begin
      cmd.kind = MDK_CMD_RELEASE;
      cmd.addr = 0;
      cmd_q.push_back(cmd);
      return;
    end

    if (open_chunk.exists(
            ctx
        ) && chunks[open_chunk[ctx]].fill + beats * LINE_BYTES > chunks[open_chunk[ctx]].size) begin
      close_chunk(ctx);
    end
    if (!open_chunk.exists(ctx)) new_chunk(ctx);
    begin
      int id = open_chunk[ctx];
      record_t rec;
      longint addr = chunks[id].base + chunks[id].fill;
      int offset = int'((addr >> 5) & 127);
      int first = (128 - offset < beats) ? 128 - offset : beats;
      rec.addr = addr;
      rec.beats = beats;
      rec.ctx = ctx;
      rec.first_burst = bursts.size();
      rec.bursts = (first < beats) ? 2 : 1;
      rec.bursts_ok = 0;
      rec.failed = 0;
      rec.bytes = new[beats * LINE_BYTES];
      rec.parity_bits = new[beats * LINE_BYTES];
      for (int b = 0; b < beats; b++) begin
        int r = (row0 + b) & (MDK_WB_ROWS - 1);
        for (int lane = 0; lane < MDK_LANES; lane++) begin
          rec.bytes[b*LINE_BYTES+lane] = wb_rows[r][lane*9+:8];
          rec.parity_bits[b*LINE_BYTES+lane] = wb_rows[r][lane*9+8];
        end
      end
      rec.bytes[MDK_HDR_CTX] = 8'(ctx);
      rec.bytes[MDK_HDR_CTX+1] = 8'(ctx >> 8);
      rec.bytes[MDK_HDR_OUTCOME] = 8'(outcome);
      for (int i = MDK_HDR_CTX; i <= MDK_HDR_OUTCOME; i++) begin
        rec.parity_bits[i] = odd_parity(rec.bytes[i]);
      end
      records.push_back(rec);
      for (int part = 0; part < rec.bursts; part++) begin
        burst_t burst;
        int first_row = part == 0 ? 0 : first;
        int count = part == 0 ? first : beats - first;
        burst.addr = part == 0 ? addr : ((addr >> 12) + 1) << 12;
        burst.beats = count;
        burst.ctx = ctx;
        burst.chunk = id;
        burst.record = records.size() - 1;
        burst.parity = 0;
        burst.responded = 0;
        burst.failed = 0;
        burst.trk_flip = 0;
        burst.wq_flip = 0;
        burst.resp_flag_flip = 0;
        burst.force_error = force_error_next;
        burst.b_time = 0;
        for (int b = first_row; b < first_row + count; b++) begin
          int r = (row0 + b) & (MDK_WB_ROWS - 1);
          bit [31:0] mask = wb_flipped[r];
          if (b == 0) mask = mask & ~32'h0000_7000;
          if (mask != 0) begin
            burst.parity = 1;
            chunks[id].parity = 1;
            exp_wbuf_reports[r]++;
            exp_wbuf_total++;
          end
        end
        bursts.push_back(burst);
      end
      chunks[id].fill += beats * LINE_BYTES;
      chunks[id].records++;
      cmd.kind = MDK_CMD_WRITE;
      cmd.addr = addr;
      cmd.seq  = records.size();
      cmd_q.push_back(cmd);
      if (chunks[id].fill == chunks[id].size || chance(writer_random, cfg_p_close))
        close_chunk(ctx);
    end
  endtask

  task automatic run_writer();
    records_queued = 0;
    if (test_name == "errors" || test_name == "overflow") failed_directed();
    for (int i = 0; i < cfg_records; i++) begin
      int ctx = writer_random.next() % cfg_contexts;
      int beats;
      if (chance(writer_random, 15)) beats = cfg_max_beats;
      else if (chance(writer_random, 15)) beats = cfg_min_beats;
      else beats = range(writer_random, cfg_min_beats, cfg_max_beats);
      queue_record(ctx, beats, chance(writer_random, cfg_p_release));
      records_queued++;
      if (cfg_flush && chance(writer_random, 3)) flush_chunks(range(writer_random, 1, 2));
    end
    act_wb_we <= 1'b0;
    foreach (open_chunk[ctx]) close_chunk(ctx);
    writer_done = 1;
  endtask

  // a chunk flush closes every open chunk in context order and then returns
  // prefetched chunks in completions of zero records with the returned flag
  task automatic flush_chunks(int returned);
    int open[$];
    foreach (open_chunk[ctx]) open.push_back(ctx);
    foreach (open[i]) close_chunk(open[i]);
    repeat (returned) begin
      new_chunk(0);
      close_chunk(0);
      cpls[cpls.size()-1].flags = 1 << MDK_CPLF_RETURNED;
      cmd_q[cmd_q.size()-1].flags = 1 << MDK_CPLF_RETURNED;
    end
  endtask

  // failed bursts that retire while their chunk is open

  bit force_error_next;
  bit force_parity_next;

  // one record of two beats, failed as asked
  task automatic directed_record(int ctx, bit error, bit parity);
    force_error_next  = error;
    force_parity_next = parity;
    queue_record(ctx, 2, 0);
    force_error_next  = 0;
    force_parity_next = 0;
    records_queued++;
  endtask

  // every command sent, every burst answered and retired, every write error
  // event taken. the write port is released first, because the row that it
  // holds is read while the test waits
  task automatic settle();
    act_wb_we <= 1'b0;
    while (cmd_q.size() != 0 || rec_b_ptr != bursts.size() || exp_axw_evt.size() != 0) tick();
    repeat (30) tick();
  endtask

  // close a chunk and state the write error and data parity flags that its
  // completion must carry
  task automatic close_expecting(int ctx, bit write_error, bit data_parity);
    close_chunk(ctx);
    cpls[cpls.size()-1].exact_flags = (write_error << MDK_CPLF_WRITE_ERROR)
        | (data_parity << MDK_CPLF_DATA_PARITY);
  endtask

  // short responses and no random failure or close, so that each failed
  // burst retires while its chunk is still open. the random traffic of the
  // test follows
  task automatic failed_directed();
    int saved[7] = '{cfg_p_berr, cfg_p_ring_berr, cfg_p_parity, cfg_p_close, cfg_lat_min,
                     cfg_lat_max, cfg_flush};
    cfg_p_berr = 0;
    cfg_p_ring_berr = 0;
    cfg_p_parity = 0;
    cfg_p_close = 0;
    cfg_lat_min = 2;
    cfg_lat_max = 4;
    cfg_flush = 1;
    if (test_name == "errors") failed_open();
    else failed_overflow();
    cfg_p_berr = saved[0];
    cfg_p_ring_berr = saved[1];
    cfg_p_parity = saved[2];
    cfg_p_close = saved[3];
    cfg_lat_min = saved[4];
    cfg_lat_max = saved[5];
    cfg_flush = saved[6] != 0;
  endtask

  task automatic failed_open();
    // a write error response and a data parity error, each in a chunk that
    // stays open until after the failed burst retired, with a completion of
    // another context in between
    directed_record(1, 1, 0);
    directed_record(3, 0, 1);
    settle();
    directed_record(2, 0, 0);
    close_expecting(2, 0, 0);
    settle();
    directed_record(1, 0, 0);
    close_expecting(1, 1, 0);
    directed_record(3, 0, 0);
    close_expecting(3, 0, 1);
    settle();

    // two failures of one context, one retired before the other was sent
    directed_record(4, 1, 0);
    settle();
    directed_record(4, 0, 1);
    directed_record(4, 0, 0);
    settle();
    close_expecting(4, 1, 1);

    // a completion queued behind its failed burst, and the next chunk of
    // the same context clean again
    directed_record(5, 1, 0);
    close_expecting(5, 1, 0);
    settle();
    directed_record(5, 0, 0);
    close_expecting(5, 0, 0);
    settle();
  endtask

  task automatic failed_overflow();
    // ten failed contexts for eight slots, every chunk still open
    for (int ctx = 0; ctx < 10; ctx++) directed_record(ctx + 1, 1, ctx == 9);
    settle();

    // while overflowed every completion is flagged, whatever its context
    directed_record(20, 0, 0);
    close_expecting(20, 1, 1);
    settle();
    for (int ctx = 0; ctx < 10; ctx++) begin
      directed_record(ctx + 1, 0, 0);
      close_expecting(ctx + 1, 1, 1);
    end
    settle();
    directed_record(21, 0, 0);
    close_expecting(21, 1, 1);
    settle();

    // a flush ends the overflow with its first returned chunk
    directed_record(22, 0, 0);
    flush_chunks(2);
    cpls[cpls.size()-3].exact_flags = (1 << MDK_CPLF_WRITE_ERROR) | (1 << MDK_CPLF_DATA_PARITY);
    cpls[cpls.size()-2].exact_flags = (1 << MDK_CPLF_WRITE_ERROR) | (1 << MDK_CPLF_DATA_PARITY);
    cpls[cpls.size()-1].exact_flags = 0;
    settle();
    directed_record(23, 0, 0);
    close_expecting(23, 0, 0);
    settle();
  endtask

  // command sender
  task automatic run_sender();
    while (!writer_done || cmd_q.size() > 0) begin
      cmd_t cmd;
      int   gap;
      if (cmd_q.size() == 0) begin
        ctx_cmd_valid <= 1'b0;
        while (cmd_q.size() == 0 && !writer_done) tick();
      end
      if (cmd_q.size() == 0) break;
      cmd = cmd_q.pop_front();
      gap = cfg_cmd_gap == 0 ? 0 : (sender_random.next() % (cfg_cmd_gap + 1));
      if (gap != 0) begin
        ctx_cmd_valid <= 1'b0;
        repeat (gap) tick();
      end
      ctx_cmd_valid <= 1'b1;
      ctx_cmd_kind <= 2'(cmd.kind);
      ctx_cmd_addr <= cmd.addr;
      ctx_cmd_beats <= MDK_BEATS_W'(cmd.beats);
      ctx_cmd_row <= MDK_WB_ROW_W'(cmd.row);
      ctx_cmd_ctx <= 16'(cmd.ctx);
      ctx_cmd_outcome <= 8'(cmd.outcome);
      ctx_cmd_records <= MDK_RECS_W'(cmd.records);
      ctx_cmd_bytes <= MDK_CPL_BYTES_W'(cmd.bytes);
      ctx_cmd_flags <= 8'(cmd.flags);
      ctx_cmd_seq <= 16'(cmd.seq);
      do @(negedge clk); while (!axw_cmd_ready);
      tick();
      if (cmd.cpl >= 0) cpls[cmd.cpl].accept_time = cycle;
      last_progress = cycle;
    end
    ctx_cmd_valid <= 1'b0;
  endtask

  // owner of each tracker entry, for upsets placed by entry
  int trk_owner_kind [MDK_TRK_ENTRIES];
  int trk_owner_which[MDK_TRK_ENTRIES];
  bit overflow_seen;

  // tracker allocation of completions, observed to tell whether a completion
  // was queued behind a failed burst
  always @(posedge clk) begin
    if (rst_n && u_axw.u_trk.overflow_valid) overflow_seen = 1;
    if (rst_n && u_axw.u_trk.trk_alloc) begin
      automatic int index = int'(u_axw.u_trk.alloc_count[MDK_TRK_W-1:0]);
      trk_owner_kind[index] = int'(u_axw.u_trk.trk_alloc_kind);
      trk_owner_which[index] = (u_axw.u_trk.trk_alloc_kind == TRK_CPL_KIND) ? cpl_allocs : rec_allocs;
      if (index == m_trk_last) m_trk_last = -1;
    end
    if (rst_n && u_axw.u_trk.trk_alloc && u_axw.u_trk.trk_alloc_kind == TRK_CPL_KIND) begin
      automatic int index = int'(u_axw.u_trk.alloc_count[MDK_TRK_W-1:0]);
      if (cfg_trk_flips > 0 && chance(alloc_random, 30) &&
          u_axw.u_trk.alloc_count - u_axw.u_trk.retire_count > 3) begin
        // flip a bit of the byte count once the entry is written
        automatic int which = cpl_allocs;
        automatic int entry = index;
        fork
          begin
            @(negedge clk);
            u_axw.u_trk.u_trk_ram.flip_bit(entry, TRK_BYTES_BIT);
            cpls[which].tracker_flip = 1;
            cpls[which].bytes = cpls[which].bytes ^ 8;
            exp_tracker_reports++;
          end
        join_none
        cfg_trk_flips--;
      end
      cpl_allocs++;
    end
    if (rst_n && u_axw.u_trk.trk_alloc && u_axw.u_trk.trk_alloc_kind != TRK_CPL_KIND) begin
      automatic int index = int'(u_axw.u_trk.alloc_count[MDK_TRK_W-1:0]);
      if (rec_flips_left > 0 && chance(alloc_random, cfg_flip_parity_bursts ? 100 : 10)
          && (!cfg_flip_parity_bursts || bursts[rec_allocs].parity)
          && u_axw.u_trk.alloc_count - u_axw.u_trk.retire_count > 3) begin
        // flip an address bit of a record burst, which its event must not show
        automatic int which = rec_allocs;
        automatic int entry = index;
        fork
          begin
            @(negedge clk);
            if (cfg_trk_kind_double) begin
              u_axw.u_trk.u_trk_ram.flip_bit(entry, TRK_KIND_A_BIT);
              u_axw.u_trk.u_trk_ram.flip_bit(entry, TRK_KIND_B_BIT);
            end else begin
              u_axw.u_trk.u_trk_ram.flip_bit(entry, cfg_trk_addr_bit);
            end
            bursts[which].trk_flip = 1;
            exp_tracker_reports++;
          end
        join_none
        rec_flips_left--;
      end
      rec_allocs++;
    end
  end

  // register file upsets. each is placed at a falling edge in a row that will
  // be read from the register file, never from a bypass copy
  localparam int WQ_ROW_BITS = 36;
  localparam int RING_Q_ROW_BITS = 17;
  localparam int FLAG_ROW_BITS = 18;
  localparam int FLAG_SLOTS = 16;
  localparam int FLAG_LAP = 512;

  int rf_upsets;
  int wq_owner[8];
  int wq_record_pushes;
  int flag_watch_end;

  function automatic int rf_key(int source, int index);
    return source * 65536 + index;
  endfunction

  task automatic expect_rf_report(int source, int index);
    automatic int key = rf_key(source, index);
    if (exp_rf_reports.exists(key)) exp_rf_reports[key]++;
    else exp_rf_reports[key] = 1;
    exp_rf_total++;
    rf_upsets++;
  endtask

  // write queue: the owner of each row, and an upset in an entry with another
  // entry ahead of it
  always @(posedge clk) begin
    if (!rst_n) begin
      wq_record_pushes = 0;
    end else if (u_axw.u_wr.wq_push) begin
      automatic int row = int'(u_axw.u_wr.wq_wr_ptr[2:0]);
      wq_owner[row] = -1;
      if (u_axw.u_wr.wq_kind == 2'd0) begin
        wq_owner[row] = wq_record_pushes;
        wq_record_pushes++;
      end
      if (cfg_wq_flips > 0 && chance(wq_random, 15) &&
          (cfg_wq_row_hits == 0 || u_axw.u_wr.wq_kind == 2'd0)) begin
        automatic int flip = int'(wq_random.next() % WQ_ROW_BITS);
        fork
          begin
            @(negedge clk);
            if (4'(u_axw.u_wr.wq_wr_ptr - u_axw.u_wr.wq_rd_ptr) >= 4'd2 && cfg_wq_flips > 0) begin
              automatic int id = wq_owner[row];
              // bit 0 of the outcome and context bytes, and with three also
              // the lowest bit of the buffer row, so that the row points at
              // another record
              case (cfg_wq_row_hits)
                2: begin
                  u_axw.u_wr.u_wq_ram.flip_bit(row, 0);
                  u_axw.u_wr.u_wq_ram.flip_bit(row, 9);
                end
                3: begin
                  u_axw.u_wr.u_wq_ram.flip_bit(row, 0);
                  u_axw.u_wr.u_wq_ram.flip_bit(row, 9);
                  u_axw.u_wr.u_wq_ram.flip_bit(row, 28);
                end
                default: u_axw.u_wr.u_wq_ram.flip_bit(row, flip);
              endcase
              expect_rf_report(MDK_ERR_WRITE_QUEUE, row);
              if (id >= 0) begin
                bursts[id].wq_flip = 1;
                bursts[id].parity = 1;
                chunks[bursts[id].chunk].parity = 1;
              end
              cfg_wq_flips--;
            end
          end
        join_none
      end
    end
  end

  // flag stores: a byte of a written row that the reader has not reached
  always @(negedge clk) begin
    if (!rst_n) begin
      flag_watch_end = -1;
    end else if (cfg_flag_flips > 0 && flag_watch_end < 0 && chance(flag_random, 2)) begin
      automatic bit parity_store = flag_random.next() % 2;
      automatic int writer = parity_store ? int'(u_axw.u_trk.record_w_count)
          : int'(u_axw.u_trk.record_response_count);
      automatic int reader = int'(u_axw.u_trk.record_retire_count);
      automatic int first = ((reader >> 3) + 1) << 3;
      automatic int row_end = ((first >> 4) + 1) * FLAG_SLOTS;
      // distances from the reader, one lap of the pointers
      if ((row_end - reader) % FLAG_LAP <= (writer - reader + FLAG_LAP) % FLAG_LAP) begin
        automatic int byte_index = (first >> 3) & 1;
        automatic int row = (first >> 4) % (FLAG_LAP / FLAG_SLOTS / 2);
        automatic int flip = chance(flag_random, 20) ? FLAG_SLOTS + byte_index
            : byte_index * 8 + int'(flag_random.next() % 8);
        automatic int base = rec_b_ptr - ((rec_b_ptr - reader) % FLAG_LAP);
        automatic int start = base + (first - reader + FLAG_LAP) % FLAG_LAP;
        if (parity_store) u_axw.u_trk.u_parity_flags.u_flag_ram.flip_bit(row, flip);
        else u_axw.u_trk.u_resp_flags.u_flag_ram.flip_bit(row, flip);
        expect_rf_report(MDK_ERR_BURST_FLAGS, (parity_store ? 32 : 16) + row);
        for (int id = start; id < start + 8; id++) begin
          if (parity_store) begin
            if (!bursts[id].parity) begin
              bursts[id].parity = 1;
              if (bursts[id].responded && !bursts[id].failed && !bursts[id].resp_flag_flip
                  && !bursts[id].trk_flip) begin
                expect_parity_event(id);
              end
            end
            chunks[bursts[id].chunk].parity = 1;
          end else if (!bursts[id].resp_flag_flip) begin
            bursts[id].resp_flag_flip = 1;
            if (bursts[id].responded && !bursts[id].failed) begin
              drop_parity_event(id);
              expect_burst_failure(id);
            end
          end
        end
        flag_watch_end = start + 8;
        cfg_flag_flips--;
      end
    end else if (flag_watch_end >= 0 && rec_b_ptr >= flag_watch_end
        && int'(u_axw.u_trk.record_retire_count) == flag_watch_end % FLAG_LAP) begin
      flag_watch_end = -1;
    end
  end

  // a write error replaces the parity event of the same burst
  task automatic drop_parity_event(int id);
    foreach (exp_axw_evt[i]) begin
      if (exp_axw_evt[i] == id) begin
        exp_axw_evt.delete(i);
        break;
      end
    end
  endtask

  // ring write queue: any entry, since its response comes long after the push
  always @(posedge clk) begin
    if (rst_n && u_axw.u_trk.trk_ring_issue && cfg_ring_q_flips > 0 && chance(ring_q_random, 10)) begin
      automatic int row = int'(u_axw.u_trk.ring_q_wr);
      automatic int flip = int'(ring_q_random.next() % RING_Q_ROW_BITS);
      fork
        begin
          @(negedge clk);
          // bit 0 of both address groups, and with three also bit 1 of the
          // low group, whose parity then passes
          case (cfg_ring_q_row_hits)
            2: begin
              u_axw.u_trk.u_ring_ram.flip_bit(row, 0);
              u_axw.u_trk.u_ring_ram.flip_bit(row, 9);
            end
            3: begin
              u_axw.u_trk.u_ring_ram.flip_bit(row, 0);
              u_axw.u_trk.u_ring_ram.flip_bit(row, 1);
              u_axw.u_trk.u_ring_ram.flip_bit(row, 9);
            end
            default: u_axw.u_trk.u_ring_ram.flip_bit(row, flip);
          endcase
          expect_rf_report(MDK_ERR_RING_QUEUE, row);
        end
      join_none
      cfg_ring_q_flips--;
    end
  end

  // completion port between the manager and the ring unit

  always @(posedge clk) begin
    if (rst_n && axw_cpl_valid && rng_cpl_ready) begin
      automatic cpl_t cpl = cpls[cpl_handshakes];
      if (rec_b_ptr < cpl.bursts_before) begin
        fail($sformatf(
             "completion %0d released with %0d of %0d bursts answered",
             cpl_handshakes,
             rec_b_ptr,
             cpl.bursts_before
             ));
      end
      cpl_handshakes++;
    end
    if (rst_n && axw_evt_valid && rng_axw_evt_ready) begin
      axw_evt_t seen;
      seen.entry = axw_evt_entry;
      seen.accept_time = cycle;
      seen.issued = 0;
      axw_evt_seen.push_back(seen);
    end
  end

  // completion entries released after a write-error event must be written
  // after it
  longint cpl_accept[longint];
  always @(posedge clk) begin
    if (rst_n && axw_cpl_valid && rng_cpl_ready) cpl_accept[axw_cpl_addr] = cycle;
    if (rst_n && rng_wr_valid && axw_rwr_ready) begin
      for (int half = 0; half < 2; half++) begin
        automatic bit [127:0] entry = rng_wr_data[half*128+:128];
        if (rng_wr_strb[half*16] == 1'b0) continue;
        if (rng_wr_ring == MDK_RING_EVT[0]) begin
          foreach (axw_evt_seen[i]) begin
            automatic bit [127:0] a = axw_evt_seen[i].entry;
            automatic bit [127:0] b = entry;
            a[31] = 0;
            b[31] = 0;
            if (a == b) axw_evt_seen[i].issued = 1;
          end
        end else begin
          automatic longint addr = {entry[79:64], entry[63:32]};
          automatic longint accepted = cpl_accept.exists(addr) ? cpl_accept[addr] : 0;
          foreach (axw_evt_seen[i]) begin
            if (!axw_evt_seen[i].issued && axw_evt_seen[i].accept_time < accepted) begin
              fail("completion written ahead of an earlier write-error event");
            end
          end
        end
      end
    end
  end

  // event sources

  task automatic send_events(int source);
    mdk_tb_random events_random = new($sformatf("events %0d", source));
    for (int i = 0; i < cfg_events; i++) begin
      bit [127:0] entry;
      int         gap;
      // word 0 bits 31:24 and word 3 bits 31:16 stay clear, as in every source
      entry = {16'h0, 16'(events_random.next()), events_random.next(), events_random.next(), 32'h0};
      entry[7:0] = source == 0 ? MDK_EVT_COUNTERS : MDK_EVT_FREE_BAD;
      entry[23:8] = 16'(i);
      gap = i > 0 && cfg_event_gap > 0 ? events_random.next() % cfg_event_gap : 0;
      if (gap != 0) begin
        if (source == 0) cnt_evt_valid <= 1'b0;
        else ctx_evt_valid <= 1'b0;
        repeat (gap) tick();
      end
      if (source == 0) begin
        exp_cnt_evt.push_back(entry);
        cnt_evt_valid <= 1'b1;
        cnt_evt_entry <= entry;
        do @(negedge clk); while (!rng_cnt_evt_ready);
        tick();
      end else begin
        exp_ctx_evt.push_back(entry);
        ctx_evt_valid <= 1'b1;
        ctx_evt_entry <= entry;
        do @(negedge clk); while (!rng_ctx_evt_ready);
        tick();
      end
    end
    if (source == 0) cnt_evt_valid <= 1'b0;
    else ctx_evt_valid <= 1'b0;
  endtask


  // free-ring reads

  task automatic run_reader();
    for (int i = 0; i < cfg_reads; i++) begin
      ar_t ar;
      int  gap;
      ar.addr = READ_REGION + longint'(reader_random.next() % 4096) * LINE_BYTES;
      ar.len  = reader_random.next() % 4;
      if ((ar.addr & 4095) + (ar.len + 1) * LINE_BYTES > 4096) ar.len = 0;
      gap = reader_random.next() % 80;
      if (gap != 0) begin
        ctx_rd_valid <= 1'b0;
        repeat (gap) tick();
      end
      r_exp_q.push_back(ar);
      rdat_exp_q.push_back(ar);
      ctx_rd_valid <= 1'b1;
      ctx_rd_addr  <= ar.addr;
      ctx_rd_len   <= 8'(ar.len);
      do @(negedge clk); while (!axw_rd_ready);
      tick();
    end
    ctx_rd_valid <= 1'b0;
  endtask

  ar_t rdat_exp_q[$];
  int  rdat_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      rdat_beat = 0;
    end else if (axw_rdat_valid) begin
      ar_t ar;
      bit  error;
      if (rdat_exp_q.size() == 0) fail("read data with no read outstanding");
      if (r_err_exp.size() == 0) fail("read data the host did not send");
      ar = rdat_exp_q[0];
      error = r_err_exp.pop_front();
      if (axw_rdat_data != read_pattern(ar.addr + rdat_beat * LINE_BYTES)) fail("read data");
      if (axw_rdat_err != error) fail("read error flag");
      if (axw_rdat_last != (rdat_beat == ar.len)) fail("read last flag");
      if (axw_rdat_last) begin
        void'(rdat_exp_q.pop_front());
        rdat_beat = 0;
      end else begin
        rdat_beat++;
      end
      last_progress = cycle;
    end
  end

  // host software: ring consumers and resume

  function automatic bit expect_phase(int index, int log2);
    return ~index[log2];
  endfunction

  task automatic check_completion(bit [127:0] entry);
    cpl_t cpl;
    chunk_t chunk;
    int flags;
    if (cpl_consumed >= cpls.size()) fail("completion with none expected");
    cpl   = cpls[cpl_consumed];
    chunk = chunks[cpl.chunk];
    flags = entry[23:16];
    if (entry[15:0] != 16'(cpl.ctx) || entry[30:24] != 0 || entry[63:32] != cpl.addr[31:0]
        || entry[79:64] != cpl.addr[47:32] || entry[95:80] != 16'(cpl.records)) begin
      fail($sformatf(
           "completion %0d fields: %h, expected ctx %0d addr %h records %0d",
           cpl_consumed,
           entry,
           cpl.ctx,
           cpl.addr,
           cpl.records
           ));
    end
    if (entry[127:96] != 32'(cpl.bytes)) begin
      fail($sformatf("completion %0d bytes %0d expected %0d", cpl_consumed, entry[127:96], cpl.bytes
           ));
    end
    if ((flags & ~32'h0a) != cpl.flags)
      fail($sformatf("completion %0d flags %h", cpl_consumed, flags));
    if (flags[MDK_CPLF_WRITE_ERROR] && !chunk.failed && !cfg_lenient_flags && cpl.exact_flags < 0)
    begin
      fail($sformatf("completion %0d flags a write error on a good chunk", cpl_consumed));
    end
    if (!flags[MDK_CPLF_WRITE_ERROR] && chunk.failed) begin
      fail($sformatf("completion %0d of a chunk with a failed burst lacks the write error flag",
                     cpl_consumed));
    end
    if (flags[MDK_CPLF_DATA_PARITY] && !chunk.parity && !cpl.tracker_flip &&
        !(cfg_lenient_flags && cfg_p_parity != 0) && cpl.exact_flags < 0) begin
      fail($sformatf("completion %0d flags parity on a clean chunk", cpl_consumed));
    end
    if (!flags[MDK_CPLF_DATA_PARITY] && (cpl.tracker_flip || chunk.parity)) begin
      fail($sformatf("completion %0d lacks the parity flag", cpl_consumed));
    end
    if (cpl.exact_flags >= 0 && (flags & 32'h0a) != cpl.exact_flags) begin
      fail($sformatf("completion %0d of context %0d flags %h, expected %h", cpl_consumed, cpl.ctx,
                     flags & 32'h0a, cpl.exact_flags));
    end
    if (flags[MDK_CPLF_WRITE_ERROR]) flagged_write++;
    if (flags[MDK_CPLF_DATA_PARITY]) flagged_parity++;
    cpl_consumed++;
  endtask

  task automatic check_event(bit [127:0] entry);
    bit [127:0] want;
    entry[31] = 1'b0;
    case (entry[7:0])
      MDK_EVT_COUNTERS: begin
        if (exp_cnt_evt.size() == 0) fail("counter event with none expected");
        want = exp_cnt_evt.pop_front();
      end
      MDK_EVT_FREE_BAD: begin
        if (exp_ctx_evt.size() == 0) fail("context event with none expected");
        want = exp_ctx_evt.pop_front();
      end
      MDK_EVT_WRITE_ERROR: begin
        int id;
        if (exp_axw_evt.size() == 0)
          fail($sformatf("write error event %h with none expected", entry));
        id   = exp_axw_evt.pop_front();
        want = write_error_event(id);
        if (want[80] && (bursts[id].failed || bursts[id].resp_flag_flip)) both_errors_seen++;
      end
      default: fail($sformatf("event of unknown type %h", entry));
    endcase
    if (entry != want) fail($sformatf("event %h expected %h", entry, want));
    evt_consumed++;
  endtask

  int cpl_cons;
  int evt_cons;
  int flagged_write;
  int flagged_parity;

  always @(posedge clk) begin
    if (!rst_n) begin
      csr_cpl_cons <= '0;
      csr_evt_cons <= '0;
      cpl_cons = 0;
      evt_cons = 0;
    end else begin
      longint addr;
      bit [127:0] entry;
      if (!chance(consumer_random, cfg_cons_pause)) begin
        addr  = ring_slot_addr(csr_cpl_base, csr_cpl_log2, cpl_cons);
        entry = mem_entry(addr);
        if (entry[MDK_RING_PHASE] == expect_phase(cpl_cons, csr_cpl_log2)) begin
          check_completion(entry);
          cpl_cons++;
          csr_cpl_cons <= 16'(cpl_cons);
          last_progress = cycle;
        end
      end
      if (!chance(consumer_random, cfg_cons_pause)) begin
        addr  = ring_slot_addr(csr_evt_base, csr_evt_log2, evt_cons);
        entry = mem_entry(addr);
        if (entry[MDK_RING_PHASE] == expect_phase(evt_cons, csr_evt_log2)) begin
          check_event(entry);
          evt_cons++;
          csr_evt_cons <= 16'(evt_cons);
          last_progress = cycle;
        end
      end
    end
  end

  // the producer index never runs ahead of the entries in memory
  int cpl_prod_seen;
  int evt_prod_seen;
  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_prod_seen = 0;
      evt_prod_seen = 0;
    end else begin
      // an entry that the host has taken may already be overwritten
      while (cpl_prod_seen != int'(rng_cpl_prod)) begin
        automatic
        bit [127:0]
        entry = mem_entry(
            ring_slot_addr(csr_cpl_base, csr_cpl_log2, cpl_prod_seen)
        );
        if ($signed(
                16'(cpl_prod_seen - cpl_cons)
            ) >= 0 && entry[MDK_RING_PHASE] != expect_phase(
                cpl_prod_seen, csr_cpl_log2
            )) begin
          fail($sformatf(
               "completion producer index passed entry %0d before it landed", cpl_prod_seen));
        end
        cpl_prod_seen = (cpl_prod_seen + 1) & 16'hffff;
      end
      while (evt_prod_seen != int'(rng_evt_prod)) begin
        automatic
        bit [127:0]
        entry = mem_entry(
            ring_slot_addr(csr_evt_base, csr_evt_log2, evt_prod_seen)
        );
        if ($signed(
                16'(evt_prod_seen - evt_cons)
            ) >= 0 && entry[MDK_RING_PHASE] != expect_phase(
                evt_prod_seen, csr_evt_log2
            )) begin
          fail($sformatf("event producer index passed entry %0d before it landed", evt_prod_seen));
        end
        evt_prod_seen = (evt_prod_seen + 1) & 16'hffff;
      end
      if ($signed(16'(rng_cpl_prod - csr_cpl_cons)) > $signed(17'(1) << csr_cpl_log2))
        fail("completion ring overfilled");
      if ($signed(16'(rng_evt_prod - csr_evt_cons)) > $signed(17'(1) << csr_evt_log2))
        fail("event ring overfilled");
    end
  end

  // resume some time after delivery stops
  bit resume_directed = 1'b0;

  initial begin
    csr_cmd_resume <= 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && axw_stopped && !resume_directed) begin
        repeat (range(resume_random, 20, 400)) @(posedge clk);
        csr_cmd_resume <= 1'b1;
        @(posedge clk);
        csr_cmd_resume <= 1'b0;
      end
    end
  end

  // error reports

  always @(posedge clk) begin
    if (rst_n) lost_reports += int'(axw_err_lost);
  end

  always @(posedge clk) begin
    if (rst_n && axw_err_valid) begin
      case (axw_err_src)
        MDK_ERR_WRITE_BUF: begin
          if (!exp_wbuf_reports.exists(
                  int'(axw_err_index)
              ) || exp_wbuf_reports[int'(axw_err_index)] == 0) begin
            fail($sformatf("write buffer error on row %0d", axw_err_index));
          end
          exp_wbuf_reports[int'(axw_err_index)]--;
          got_wbuf_total++;
        end
        MDK_ERR_WRITE_RESP: begin
          fail_t want;
          // a record burst is logged with its record's sequence, a ring write
          // with 0, and the failed address register holds the address unless a
          // later failure has replaced it
          if (exp_rec_fail.size() != 0 && int'(axw_err_seq) == (exp_rec_fail[0].seq & 32'hffff)) begin
            want = exp_rec_fail.pop_front();
          end else begin
            if (exp_ring_fail.size() == 0 || axw_err_seq != 16'd0) begin
              fail($sformatf(
                   "write response error with sequence %0d, expected %0d",
                   axw_err_seq,
                   exp_rec_fail.size() != 0 ? exp_rec_fail[0].seq : 0
                   ));
            end
            want = '{0, exp_ring_fail.pop_front()};
          end
          if (axw_werr_addr !== 48'(want.addr) && exp_rec_fail.size() == 0 &&
              exp_ring_fail.size() == 0) begin
            fail($sformatf("write error address %h, expected %h", axw_werr_addr, want.addr));
          end
          got_resp_reports++;
        end
        MDK_ERR_READ_RESP: fail($sformatf("read response error logged on %0d", axw_err_index));
        MDK_ERR_TRACKER: begin
          got_tracker_reports++;
          trk_report_index.push_back(int'(axw_err_index));
        end
        MDK_ERR_WRITE_QUEUE, MDK_ERR_BURST_FLAGS, MDK_ERR_RING_QUEUE: begin
          automatic int key = rf_key(int'(axw_err_src), int'(axw_err_index));
          if (!exp_rf_reports.exists(key) || exp_rf_reports[key] == 0) begin
            fail($sformatf("register file report source %0d index %h", axw_err_src, axw_err_index));
          end
          exp_rf_reports[key]--;
          got_rf_total++;
        end
        default: fail($sformatf("error source %0d", axw_err_src));
      endcase
    end
  end

  // free-ring read errors raise the interrupt cause once per beat
  always @(posedge clk) begin
    if (rst_n && axw_read_error) read_error_pulses++;
  end

  // interrupt reference

  int irq_count[2];
  int irq_timer[2];
  logic [MDK_IRQ_W-1:0] irq_status_exp;
  logic [MDK_RING_IDX_W-1:0] prod_prev[2];
  logic [MDK_IRQ_W-1:0] clear_prev;
  logic [MDK_IRQ_W-1:0] enable_prev;
  logic [MDK_IRQ_W-1:0] set_prev;
  logic [MDK_IRQ_W-1:0] status_prev;
  int irq_fires;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_count = '{0, 0};
      irq_timer = '{0, 0};
      irq_status_exp = '0;
      prod_prev[0] = '0;
      prod_prev[1] = '0;
      clear_prev = '0;
      set_prev = '0;
      enable_prev = '0;
      status_prev = '0;
    end else begin
      logic [MDK_IRQ_W-1:0] fire;
      logic [MDK_RING_IDX_W-1:0] prod_now[2];
      automatic int threshold = csr_irq_count == 0 ? 1 : int'(csr_irq_count);
      prod_now[0] = rng_cpl_prod;
      prod_now[1] = rng_evt_prod;
      fire = '0;
      // the entries written in the cycle before show up as a producer step
      for (int ring = 0; ring < 2; ring++) begin
        automatic int written = int'(16'(prod_now[ring] - prod_prev[ring]));
        automatic bit hit = 0;
        if (written > 0 && irq_count[ring] + written >= threshold) hit = 1;
        if (irq_count[ring] > 0 && csr_irq_timeout != 0 && irq_timer[ring] + 1 >= int'(csr_irq_timeout))
          hit = 1;
        if (hit) begin
          irq_count[ring] = 0;
          irq_timer[ring] = 0;
        end else begin
          if (irq_count[ring] > 0 && irq_timer[ring] < 65535) irq_timer[ring]++;
          irq_count[ring] += written;
        end
        fire[ring==0?MDK_IRQ_CPL : MDK_IRQ_EVT] = hit;
        if (hit) irq_fires++;
      end
      fire = fire | set_prev;
      irq_status_exp = (irq_status_exp & ~clear_prev) | fire;
      if (rng_irq_status != irq_status_exp) begin
        fail($sformatf("interrupt status %b expected %b", rng_irq_status, irq_status_exp));
      end
      if (irq != |(status_prev & enable_prev)) fail("irq level");
      prod_prev   = prod_now;
      status_prev = rng_irq_status;
      enable_prev = csr_irq_enable;
      clear_prev  = csr_irq_clear;
      set_prev    = '0;
      set_prev[MDK_IRQ_ERRLOG] = csr_errlog_pending;
      set_prev[MDK_IRQ_WRITE_ERROR] = axw_write_error;
      set_prev[MDK_IRQ_READ_ERROR] = axw_read_error;
      set_prev[MDK_IRQ_MALFORMED] = ing_rec_malformed;
    end
  end

  // register-side stimulus of the interrupt logic
  always @(posedge clk) begin
    if (!rst_n) begin
      csr_irq_clear <= '0;
      ing_rec_malformed <= 1'b0;
      csr_errlog_pending <= 1'b0;
    end else begin
      csr_irq_clear <= chance(csr_random, 3) ? 6'(csr_random.next()) : '0;
      ing_rec_malformed <= chance(csr_random, 1);
      if (chance(csr_random, 2)) csr_errlog_pending <= ~csr_errlog_pending;
      if (chance(csr_random, 1)) csr_irq_enable <= 6'(csr_random.next());
    end
  end

  // watchdog

  always @(posedge clk) begin
    if (cycle - last_progress > WATCHDOG_IDLE) fail("no progress");
  end

  // reset, configuration and the end of the test

  task automatic configure();
    // bases just below a 1 MiB boundary, so that small rings cross it
    csr_cpl_base <= 48'h0000_800F_FFC0 + 48'(((main_random.next() % 8) * 16));
    csr_evt_base <= 48'h0000_900F_FFC0 + 48'(((main_random.next() % 8) * 16));
    csr_cpl_log2 <= MDK_RING_LOG2_W'(cfg_cpl_log2);
    csr_evt_log2 <= MDK_RING_LOG2_W'(cfg_evt_log2);
    csr_irq_count <= 16'(chance(main_random, 50) ? main_random.next() % 5 :
                                                   range(main_random, 10, 100));
    csr_irq_timeout <= 16'(chance(main_random, 30) ? 0 :
                           (chance(main_random, 20) ? 1 : range(main_random, 2, 300)));
    csr_irq_enable <= 6'(main_random.next());
  endtask

  task automatic forget_traffic();
    // everything in flight at a reset is abandoned with the host port
    foreach (records[i]) records[i].failed = 1;
    bursts.delete();
    records.delete();
    chunks.delete();
    cpls.delete();
    cmd_q.delete();
    open_chunk.delete();
    exp_axw_evt.delete();
    exp_cnt_evt.delete();
    exp_ctx_evt.delete();
    axw_evt_seen.delete();
    r_exp_q.delete();
    rdat_exp_q.delete();
    r_err_exp.delete();
    exp_wbuf_reports.delete();
    exp_rec_fail.delete();
    exp_ring_fail.delete();
    exp_rf_reports.delete();
    exp_rf_total = 0;
    got_rf_total = 0;
    mem_data.delete();
    mem_par.delete();
    cpl_accept.delete();
    exp_wbuf_total = 0;
    exp_resp_reports = 0;
    read_errors_sent = 0;
    exp_tracker_reports = 0;
    got_wbuf_total = 0;
    got_resp_reports = 0;
    read_error_pulses = 0;
    got_tracker_reports = 0;
    lost_reports = 0;
    cpl_consumed = 0;
    evt_consumed = 0;
    cpl_handshakes = 0;
    cpl_allocs = 0;
    rec_allocs = 0;
    rec_aw_ptr = 0;
    rec_b_ptr = 0;
    wb_wptr = 0;
  endtask

  task automatic quiet_inputs();
    act_wb_we <= 1'b0;
    ctx_cmd_valid <= 1'b0;
    cnt_evt_valid <= 1'b0;
    ctx_evt_valid <= 1'b0;
    ctx_rd_valid <= 1'b0;
  endtask

  // patrol scrub of the tracker, with the write responses held so that every
  // entry stays outstanding. a step checks entry (step mod 256)
  int m_trk_last = -1;
  int trk_report_index[$];

  task automatic scrub_steps(int steps);
    repeat (steps) begin
      @(negedge clk);
      scrub_tick <= 1'b1;
      @(negedge clk);
      scrub_tick <= 1'b0;
      repeat (2) @(negedge clk);
    end
  endtask

  task automatic flip_entry(int entry);
    int which = trk_owner_which[entry];
    if (trk_owner_kind[entry] == TRK_CPL_KIND) begin
      u_axw.u_trk.u_trk_ram.flip_bit(entry, TRK_BYTES_BIT);
      cpls[which].tracker_flip = 1;
      cpls[which].bytes = cpls[which].bytes ^ 8;
    end else begin
      u_axw.u_trk.u_trk_ram.flip_bit(entry, TRK_ADDR_BIT);
      bursts[which].trk_flip = 1;
    end
    exp_tracker_reports++;
  endtask

  task automatic scrub_pass(int bad[$]);
    int want[$];
    for (int entry = 0; entry < MDK_TRK_ENTRIES; entry++) begin
      foreach (bad[index]) begin
        if (bad[index] == entry && entry != m_trk_last) begin
          want.push_back(entry);
          m_trk_last = entry;
        end
      end
    end
    trk_report_index.delete();
    scrub_steps(MDK_TRK_ENTRIES);
    repeat (20) tick();
    if (trk_report_index != want) begin
      fail($sformatf("tracker scrub reported %p, expected %p", trk_report_index, want));
    end
    exp_tracker_reports += want.size();
  endtask

  task automatic scrub_directed();
    int used;
    int base;
    int bad  [$];
    hold_b = 1;
    wait (writer_done && cmd_q.size() == 0);
    repeat (600) tick();
    used = int'(u_axw.u_trk.alloc_count - u_axw.u_trk.retire_count);
    base = int'(u_axw.u_trk.retire_count);
    if (used < 8) fail($sformatf("only %0d tracker entries outstanding", used));
    scrub_pass(bad);
    bad.push_back((base + 2) % MDK_TRK_ENTRIES);
    flip_entry(bad[0]);
    scrub_pass(bad);
    scrub_pass(bad);
    bad.push_back((base + used - 2) % MDK_TRK_ENTRIES);
    flip_entry(bad[1]);
    scrub_pass(bad);
    scrub_pass(bad);
    $display("scrub: %0d entries outstanding, upsets at %0d and %0d", used, bad[0], bad[1]);
    hold_b = 0;
  endtask

  // resume and a write error response at offsets around their meeting, with
  // the responses held so that each one is released at a chosen edge. every
  // trial starts with delivery stopped. an error taken before the resume
  // takes effect is covered by it, one taken in the same cycle leaves the
  // port stopped, and a later one stops it again
  localparam int RESUME_WINDOW = 64;
  localparam int RESUME_AT = 8;
  logic resume_trace[RESUME_WINDOW];
  int resume_meetings = 0;

  task automatic release_error_at(int window_index, int at);
    if (window_index == at - 1) begin
      if (b_q.size() == 0 || b_q[0].due > cycle) fail("no held write response to release");
      if (b_q[0].aw.ring >= 0) fail("held write response is a ring write");
      b_q[0].resp = MDK_AXI_RESP_SLVERR;
      hold_b = 0;
    end else begin
      hold_b = 1;
    end
  endtask

  // ring writes at the head are answered first, so that every error of the
  // test falls on a record burst
  task automatic answer_ring_writes();
    while (b_q.size() > 0 && b_q[0].aw.ring >= 0) begin
      @(negedge clk);
      hold_b = 0;
      @(negedge clk);
      hold_b = 1;
      repeat (2) @(negedge clk);
    end
  endtask

  task automatic stop_delivery();
    int waited;
    answer_ring_writes();
    @(negedge clk);
    release_error_at(0, 1);
    @(negedge clk);
    hold_b = 1;
    for (waited = 0; !axw_stopped; waited++) begin
      if (waited > 200) fail("write error response did not stop delivery");
      @(negedge clk);
    end
  endtask

  // outcomes in the order that later errors give them
  function automatic int outcome_rank(int kind);
    return (kind == 1) ? 0 : ((kind == 0) ? 1 : 2);
  endfunction

  task automatic resume_meet();
    int kind[$];
    int meetings;
    hold_b = 1;
    resume_directed = 1;
    wait (b_q.size() >= 24);
    repeat (20) @(negedge clk);
    for (int offset = -4; offset <= 8; offset++) begin
      int fell;
      int rose;
      if (!axw_stopped) stop_delivery();
      answer_ring_writes();
      repeat (4) @(negedge clk);
      for (int t = 0; t < RESUME_WINDOW; t++) begin
        @(negedge clk);
        resume_trace[t] = axw_stopped;
        csr_cmd_resume <= (t == RESUME_AT);
        release_error_at(t, RESUME_AT + offset);
      end
      @(negedge clk);
      csr_cmd_resume <= 1'b0;
      hold_b = 1;
      fell   = -1;
      rose   = -1;
      for (int t = 0; t < RESUME_WINDOW; t++) begin
        if (fell < 0 && !resume_trace[t]) fell = t;
        if (fell >= 0 && rose < 0 && resume_trace[t]) rose = t;
      end
      if (!resume_trace[0]) fail("trial did not start with delivery stopped");
      // 0 stayed stopped, 1 resumed, 2 resumed and stopped again
      kind.push_back(fell < 0 ? 0 : (rose < 0 ? 1 : 2));
      $display("resume at %0d, error response at %0d: %s", RESUME_AT, RESUME_AT + offset,
               fell < 0 ? "stayed stopped" : (rose < 0 ? $sformatf("resumed at %0d", fell)
               : $sformatf("resumed at %0d, stopped at %0d", fell, rose)));
      if (axw_stopped != (kind[kind.size()-1] != 1))
        fail("stopped output changed after the window");
    end

    // resumed for the early errors, exactly one meeting, stopped again after
    meetings = 0;
    foreach (kind[index]) begin
      if (kind[index] == 0) meetings++;
      if (index > 0 && outcome_rank(kind[index]) < outcome_rank(kind[index-1]))
        fail($sformatf("outcome at offset %0d out of order: %p", index - 4, kind));
    end
    if (kind[0] != 1) fail("an error taken well before the resume was not covered by it");
    if (kind[kind.size()-1] != 2)
      fail("an error taken well after the resume did not stop the port");
    if (meetings != 1)
      fail($sformatf(
           "%0d error responses left the port stopped at the resume, expected 1: %p", meetings, kind
           ));
    resume_meetings = meetings;
    if (axw_stopped) begin
      @(negedge clk);
      csr_cmd_resume <= 1'b1;
      @(negedge clk);
      csr_cmd_resume <= 1'b0;
    end
    resume_directed = 0;
    hold_b = 0;
  endtask

  task automatic run_traffic();
    writer_done = 0;
    fork
      run_writer();
      run_sender();
      send_events(0);
      send_events(1);
      run_reader();
    join
  endtask

  initial begin
    csr_irq_enable <= '0;
    csr_cpl_base <= '0;
    csr_evt_base <= '0;
    csr_cpl_log2 <= 4'd2;
    csr_evt_log2 <= 4'd2;
    csr_irq_count <= '0;
    csr_irq_timeout <= '0;
    act_wb_we <= 1'b0;
    act_wb_addr <= '0;
    act_wb_data <= '0;
    ctx_cmd_valid <= 1'b0;
    ctx_cmd_kind <= '0;
    ctx_cmd_addr <= '0;
    ctx_cmd_beats <= '0;
    ctx_cmd_row <= '0;
    ctx_cmd_ctx <= '0;
    ctx_cmd_outcome <= '0;
    ctx_cmd_records <= '0;
    ctx_cmd_bytes <= '0;
    ctx_cmd_flags <= '0;
    ctx_cmd_seq <= '0;
    scrub_tick <= 1'b0;
    cnt_evt_valid <= 1'b0;
    cnt_evt_entry <= '0;
    ctx_evt_valid <= 1'b0;
    ctx_evt_entry <= '0;
    ctx_rd_valid <= 1'b0;
    ctx_rd_addr <= '0;
    ctx_rd_len <= '0;
    wb_wptr = 0;
    next_chunk_page = 0;
    #2;
    configure();
    repeat (5) tick();
    rst_n <= 1'b1;
    if (cfg_reset_at > 0) begin
      fork
        run_traffic();
        repeat (cfg_reset_at) tick();
      join_any
      disable fork;
      $display("[%0d] reset in mid-traffic", cycle);
      rst_n <= 1'b0;
      quiet_inputs();
      tick();
      forget_traffic();
      repeat (3) tick();
      configure();
      rst_n <= 1'b1;
    end
    if (cfg_scrub) begin
      fork
        scrub_directed();
      join_none
    end
    if (test_name == "resume_meet") begin
      fork
        resume_meet();
      join_none
    end
    run_traffic();

    wait (cpl_consumed == cpls.size() && exp_cnt_evt.size() == 0 && exp_ctx_evt.size() == 0
          && exp_axw_evt.size() == 0 && rdat_exp_q.size() == 0);
    for (int i = 0; i < 2000 && !(axw_idle && rng_idle); i++) tick();
    if (!axw_idle || !rng_idle) begin
      fail($sformatf(
           "not idle at the end: iss %0d wr %0d trk %0d rd %0d rng %0d",
           u_axw.issue_idle,
           u_axw.wr_idle,
           u_axw.trk_idle,
           u_axw.rd_idle,
           rng_idle
           ));
    end
    foreach (records[i]) begin
      if (!records[i].failed && records[i].bursts_ok != records[i].bursts) begin
        fail($sformatf("record %0d not answered", i));
      end
    end
    // every report is logged or counted as lost
    if (got_wbuf_total > exp_wbuf_total) begin
      fail($sformatf("%0d write buffer reports, expected %0d", got_wbuf_total, exp_wbuf_total));
    end
    if (got_resp_reports > exp_resp_reports) begin
      fail($sformatf("%0d write response reports, expected %0d", got_resp_reports, exp_resp_reports
           ));
    end
    if (got_tracker_reports > exp_tracker_reports) begin
      fail($sformatf("%0d tracker reports, expected %0d", got_tracker_reports, exp_tracker_reports
           ));
    end
    if (got_rf_total > exp_rf_total) begin
      fail($sformatf("%0d register file reports, expected %0d", got_rf_total, exp_rf_total));
    end
    if (exp_wbuf_total + exp_resp_reports + exp_tracker_reports + exp_rf_total - got_wbuf_total
        - got_resp_reports - got_tracker_reports - got_rf_total != lost_reports) begin
      fail($sformatf(
           "%0d reports missing, %0d counted as lost",
           exp_wbuf_total + exp_resp_reports + exp_tracker_reports + exp_rf_total - got_wbuf_total
                     - got_resp_reports - got_tracker_reports - got_rf_total,
           lost_reports
           ));
    end
    if (cfg_flip_parity_bursts && rec_flips_left != 0) begin
      fail($sformatf("%0d tracker upsets on bursts with a bad lane never placed", rec_flips_left));
    end
    if (cfg_wq_flips + cfg_flag_flips + cfg_ring_q_flips != 0) begin
      fail($sformatf("%0d, %0d and %0d register file upsets never placed", cfg_wq_flips,
                     cfg_flag_flips, cfg_ring_q_flips));
    end
    if (test_name == "error_parity" && both_errors_seen == 0) begin
      fail("no event for a burst with both a failed response and a data parity error");
    end
    if (test_name == "storm" && lost_reports == 0) begin
      fail("no report met a waiting one");
    end
    if (read_error_pulses != read_errors_sent) begin
      fail($sformatf("%0d read error pulses, expected %0d", read_error_pulses, read_errors_sent));
    end
    if (test_name == "overflow" && !overflow_seen) begin
      fail("the failed-context table never overflowed");
    end
    if (int'(rng_cpl_prod) != (cpls.size() & 16'hffff))
      fail("completion producer index at the end");
    if (failed_ring.size() != 0)
      fail($sformatf("%0d failed ring writes never repeated", failed_ring.size()));
    if (cfg_cpl_err_count > 0) begin
      if (cpl_failures != cfg_cpl_err_count)
        fail($sformatf("%0d of %0d ring writes failed", cpl_failures, cfg_cpl_err_count));
      if (stops_seen != cpl_failures)
        fail($sformatf("%0d stops for %0d failed ring writes", stops_seen, cpl_failures));
    end
    if (cfg_land_failed && !taken_early_seen) fail("no failed entry was taken before its response");
    if (cfg_measure) begin
      automatic real util = real'(w_busy) / real'(w_last - w_first + 1);
      $display("W utilization %0.4f over %0d beats", util, w_busy);
      if (util < 0.97) fail("W channel left idle between bursts");
    end
    $display(
        "%s: %0d records, %0d bursts, %0d completions, %0d events, %0d ring write errors, %0d interrupts",
        test_name, records.size(), bursts.size(), cpls.size(), evt_consumed, ring_fail_count,
        irq_fires);
    $display(
        "%s: %0d burst errors, %0d parity beats, %0d tracker upsets, %0d read errors, %0d and %0d completions flagged, %0d reports lost",
        test_name, exp_resp_reports - ring_fail_count, exp_wbuf_total, exp_tracker_reports,
        read_errors_sent, flagged_write, flagged_parity, lost_reports);
    if (both_errors_seen != 0) begin
      $display("%s: %0d events with a failed response and a data parity error", test_name,
               both_errors_seen);
    end
    if (exp_rf_total != 0) begin
      $display("%s: %0d register file upsets, %0d reports", test_name, rf_upsets, got_rf_total);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
