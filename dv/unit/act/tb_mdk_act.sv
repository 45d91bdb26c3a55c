`timescale 1ns / 1ps

module tb_mdk_act;

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"

  localparam int HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam int MAX_PHASES = 64;
  localparam int MAX_RECS = 8192;
  localparam int MAX_BEATS = 65536;
  localparam int MAX_ROWS = 65536;
  localparam int WATCHDOG = 20000;
  localparam int RESET_CYCLES = 3;
  localparam int MIN_UTIL_PERMILLE = 990;
  localparam int SPEC_ST_LAT = 2;

  typedef struct packed {
    logic [3:0]   rs_count;
    logic [15:0]  rs_type;
    logic [79:0]  rs_len;
    logic [111:0] prof_k;
    logic [95:0]  prof_qmean;
    logic [111:0] prof_nocall;
    logic [159:0] prof_minlen;
    logic [15:0]  prof_mask;
    logic [31:0]  prof_action;
    logic [15:0]  first_rec;
    logic [15:0]  num_recs;
    logic [7:0]   ready_pct;
    logic [7:0]   store_pct;
    logic [7:0]   result_pct;
    logic [7:0]   release_pct;
    logic [7:0]   release_wait;
    logic         cmt_spacing;
    logic [15:0]  reset_at;
    logic [1:0]   measure;
  } phase_t;

  typedef struct packed {
    logic [5:0]   nbeats;
    logic [19:0]  beat_base;
    logic [12:0]  ctx;
    logic [3:0]   profile;
    logic [2:0]   route;
    logic         one_mm;
    logic         pair_perr;
    logic [15:0]  seq;
    logic [47:0]  key;
    logic [19:0]  adp_len;
    logic [1:0]   adp_trimmed;
    logic         adp_perr;
    logic [23:0]  qsum;
    logic [13:0]  nocall;
    logic [107:0] umi;
    logic         st_perr;
    logic [6:0]   exp_k;
    logic [12:0]  exp_ctx;
    logic [7:0]   exp_outcome;
    logic [5:0]   exp_beats;
    logic         exp_pass;
    logic         exp_fail;
    logic         exp_one_mm;
    logic         exp_trim;
    logic [9:0]   exp_q30;
    logic [9:0]   exp_yield;
    logic         exp_ss;
    logic [19:0]  row_base;
    logic [31:0]  err_mask;
    logic         key_upset;
    logic [5:0]   key_bit;
  } rec_t;

  typedef struct packed {
    logic [95:0]  tag;
    logic [287:0] data;
  } beat_t;

  // stimulus and expected results from the reference model
  phase_t         phases       [MAX_PHASES];
  rec_t           recs         [  MAX_RECS];
  beat_t          beats        [ MAX_BEATS];
  logic   [287:0] rows         [  MAX_ROWS];
  logic   [ 31:0] phase_count  [         1];

  // clock and reset
  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  longint         cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // design ports
  logic [  3:0] csr_rs_count;
  logic [ 15:0] csr_rs_type;
  logic [ 79:0] csr_rs_len;
  logic [111:0] csr_prof_k;
  logic [ 95:0] csr_prof_qmean;
  logic [111:0] csr_prof_nocall;
  logic [159:0] csr_prof_minlen;
  logic [ 15:0] csr_prof_mask;
  logic [ 31:0] csr_prof_action;
  logic         pair_res_valid;
  logic [ 12:0] pair_res_ctx;
  logic [  3:0] pair_res_profile;
  logic [  2:0] pair_res_route;
  logic         pair_res_one_mm;
  logic         pair_res_perr;
  logic [ 15:0] pair_res_seq;
  logic [ 47:0] pair_res_key;
  logic         adp_res_valid;
  logic [ 19:0] adp_res_len;
  logic [  1:0] adp_res_trimmed;
  logic         adp_res_perr;
  logic         rbuf_hd_valid;
  logic [  5:0] rbuf_hd_beats;
  wire          act_rd_start;
  wire  [  6:0] act_prs_k;
  logic         prs_rp_valid;
  logic [287:0] prs_rp_data;
  logic         prs_rp_sop;
  logic         prs_rp_eop;
  logic [ 95:0] prs_rp_tag;
  logic         prs_st_valid;
  logic [ 23:0] prs_st_qsum;
  logic [ 13:0] prs_st_nocall;
  logic [107:0] prs_st_umi;
  logic         prs_st_perr;
  wire          act_wb_we;
  wire  [MDK_WB_ROW_W-1:0] act_wb_addr;
  wire  [287:0] act_wb_data;
  logic [  MDK_WB_ROW_W:0] axw_wb_rptr;
  wire          act_cmt_valid;
  logic         ctx_cmt_ready;
  wire  [ 12:0] act_cmt_ctx;
  wire  [  7:0] act_cmt_outcome;
  wire  [  5:0] act_cmt_beats;
  wire  [MDK_WB_ROW_W-1:0] act_cmt_row;
  wire          act_cmt_inc_pass;
  wire          act_cmt_inc_fail;
  wire          act_cmt_inc_one_mm;
  wire          act_cmt_inc_trim;
  wire  [  9:0] act_cmt_q30;
  wire  [  9:0] act_cmt_yield;
  wire          act_cmt_ss_valid;
  wire  [ 47:0] act_cmt_ss_key;
  wire  [ 15:0] act_cmt_seq;
  wire          act_err_valid;
  wire  [  4:0] act_err_src;
  wire  [ 15:0] act_err_index;
  wire  [ 15:0] act_err_seq;
  wire          act_idle;

  mdk_act dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_rs_count      (csr_rs_count),
      .csr_rs_type       (csr_rs_type),
      .csr_rs_len        (csr_rs_len),
      .csr_prof_k        (csr_prof_k),
      .csr_prof_qmean    (csr_prof_qmean),
      .csr_prof_nocall   (csr_prof_nocall),
      .csr_prof_minlen   (csr_prof_minlen),
      .csr_prof_mask     (csr_prof_mask),
      .csr_prof_action   (csr_prof_action),
      .pair_res_valid    (pair_res_valid),
      .pair_res_ctx      (pair_res_ctx),
      .pair_res_profile  (pair_res_profile),
      .pair_res_route    (pair_res_route),
      .pair_res_one_mm   (pair_res_one_mm),
      .pair_res_perr     (pair_res_perr),
      .pair_res_seq      (pair_res_seq),
      .pair_res_key      (pair_res_key),
      .adp_res_valid     (adp_res_valid),
      .adp_res_len       (adp_res_len),
      .adp_res_trimmed   (adp_res_trimmed),
      .adp_res_perr      (adp_res_perr),
      .rbuf_hd_valid     (rbuf_hd_valid),
      .rbuf_hd_beats     (rbuf_hd_beats),
      .act_rd_start      (act_rd_start),
      .act_prs_k         (act_prs_k),
      .prs_rp_valid      (prs_rp_valid),
      .prs_rp_data       (prs_rp_data),
      .prs_rp_sop        (prs_rp_sop),
      .prs_rp_eop        (prs_rp_eop),
      .prs_rp_tag        (prs_rp_tag),
      .prs_st_valid      (prs_st_valid),
      .prs_st_qsum       (prs_st_qsum),
      .prs_st_nocall     (prs_st_nocall),
      .prs_st_umi        (prs_st_umi),
      .prs_st_perr       (prs_st_perr),
      .act_wb_we         (act_wb_we),
      .act_wb_addr       (act_wb_addr),
      .act_wb_data       (act_wb_data),
      .axw_wb_rptr       (axw_wb_rptr),
      .act_cmt_valid     (act_cmt_valid),
      .ctx_cmt_ready     (ctx_cmt_ready),
      .act_cmt_ctx       (act_cmt_ctx),
      .act_cmt_outcome   (act_cmt_outcome),
      .act_cmt_beats     (act_cmt_beats),
      .act_cmt_row       (act_cmt_row),
      .act_cmt_inc_pass  (act_cmt_inc_pass),
      .act_cmt_inc_fail  (act_cmt_inc_fail),
      .act_cmt_inc_one_mm(act_cmt_inc_one_mm),
      .act_cmt_inc_trim  (act_cmt_inc_trim),
      .act_cmt_q30       (act_cmt_q30),
      .act_cmt_yield     (act_cmt_yield),
      .act_cmt_ss_valid  (act_cmt_ss_valid),
      .act_cmt_ss_key    (act_cmt_ss_key),
      .act_cmt_seq       (act_cmt_seq),
      .act_err_valid     (act_err_valid),
      .act_err_src       (act_err_src),
      .act_err_index     (act_err_index),
      .act_err_seq       (act_err_seq),
      .act_idle          (act_idle)
  );

  // bench settings
  int             rp_lat = 3;
  int             st_lat = 4;

  // traffic state
  phase_t         ph;
  bit             running = 1'b0;
  bit             reset_pending = 1'b0;
  int             ph_end = 0;
  int             st_next = 0;
  int             pr_next = 0;
  int             ad_next = 0;
  int             started = 0;
  int             cmt_next = 0;
  int             lost = 0;
  int             committed_total = 0;
  int             err_total = 0;
  longint         last_progress = 0;

  int             hd_queue              [ $];
  int             rp_due_queue          [ $];
  int             rp_rec_queue          [ $];
  int             st_due_queue          [ $];
  int             st_rec_queue          [ $];
  int             rel_queue             [ $];
  int             err_rows              [int][$];

  // key queue upsets, made in the stored row after its write
  typedef struct {
    longint due;
    int     row;
    int     bit_index;
  } key_flip_t;
  typedef struct {
    int seq;
    int row;
  } key_report_t;
  int             key_pushes = 0;
  int             key_reports = 0;
  key_flip_t      key_flip_queue        [ $];
  key_report_t    key_report_queue      [ $];

  // read-pass replay
  int             rp_cur = -1;
  int             rp_beat = 0;
  longint         last_start_cycle = -1;
  int             last_start_beats = 0;

  // write buffer and release
  logic   [287:0] wb_mem                [MDK_WB_ROWS];
  bit             wb_busy               [MDK_WB_ROWS];
  bit             rp_seen = 1'b0;
  int             exp_first_row = 0;
  longint         rel_due_queue         [ $];
  int             cmt_hold = 0;

  // throughput measurement
  longint         meas_first = -1;
  longint         meas_last = -1;
  longint         meas_beats = 0;
  int             meas_last_beats = 0;

  `include "mdk_tb_random.svh"

  mdk_tb_random feed_random = new("feed");
  mdk_tb_random reset_random = new("reset");
  mdk_tb_random parse_random = new("parse");
  mdk_tb_random commit_random = new("commit");

  function automatic bit coin(mdk_tb_random stream, int pct);
    return (stream.range(99) < pct);
  endfunction

  task automatic fail(string msg);
    $fatal(1, "tb_mdk_act: cycle %0d: %s", cycle, msg);
  endtask

  // clear the bench side of every interface after a reset
  task automatic clear_traffic();
    int resume;
    resume = st_next;
    if (pr_next > resume) resume = pr_next;
    if (ad_next > resume) resume = ad_next;
    lost += resume - cmt_next;
    st_next  = resume;
    pr_next  = resume;
    ad_next  = resume;
    started  = resume;
    cmt_next = resume;
    hd_queue.delete();
    rp_due_queue.delete();
    rp_rec_queue.delete();
    st_due_queue.delete();
    st_rec_queue.delete();
    rel_queue.delete();
    err_rows.delete();
    key_pushes = 0;
    key_flip_queue.delete();
    key_report_queue.delete();
    rp_cur = -1;
    last_start_cycle = -1;
    exp_first_row = 0;
    rel_due_queue.delete();
    cmt_hold = 0;
    for (int row = 0; row < MDK_WB_ROWS; row++) wb_busy[row] = 1'b0;
  endtask

  // decisions, adapter results and resets
  int reset_delay = 0;
  int reset_count = 0;

  task automatic feed(bit force_all);
    bit store_go;
    bit pair_go;
    bit adp_go;
    store_go = force_all || coin(feed_random, int'(ph.store_pct));
    pair_go  = force_all || coin(feed_random, int'(ph.result_pct));
    adp_go   = force_all || coin(feed_random, int'(ph.result_pct));
    if (store_go && st_next < ph_end && (st_next - started) < MDK_INFLIGHT) begin
      hd_queue.push_back(st_next);
      st_next++;
    end
    if (pair_go && pr_next < st_next && (pr_next - started) < MDK_INFLIGHT) begin
      pair_res_valid   <= 1'b1;
      pair_res_ctx     <= recs[pr_next].ctx;
      pair_res_profile <= recs[pr_next].profile;
      pair_res_route   <= recs[pr_next].route;
      pair_res_one_mm  <= recs[pr_next].one_mm;
      pair_res_perr    <= recs[pr_next].pair_perr;
      pair_res_seq     <= recs[pr_next].seq;
      pair_res_key     <= recs[pr_next].key;
      if (recs[pr_next].key_upset) begin
        key_flip_queue.push_back('{cycle + 2, key_pushes % 64, int'(recs[pr_next].key_bit)});
        key_report_queue.push_back('{int'(recs[pr_next].seq), key_pushes % 64});
      end
      key_pushes++;
      pr_next++;
    end
    if (adp_go && ad_next < st_next && (ad_next - started) < MDK_INFLIGHT) begin
      adp_res_valid   <= 1'b1;
      adp_res_len     <= recs[ad_next].adp_len;
      adp_res_trimmed <= recs[ad_next].adp_trimmed;
      adp_res_perr    <= recs[ad_next].adp_perr;
      ad_next++;
    end
  endtask

  // the bench side is cleared one cycle into reset, after the last outputs
  // of the block were taken, and the first cycle after reset carries a push
  always @(posedge clk) begin
    pair_res_valid <= 1'b0;
    adp_res_valid  <= 1'b0;
    if (reset_count > 0) begin
      reset_count--;
      if (reset_count == RESET_CYCLES) clear_traffic();
      if (reset_count == 0) begin
        rst_n <= 1'b1;
        last_progress = cycle;
        $display("tb_mdk_act: reset ends at cycle %0d, %0d records lost so far", cycle, lost);
        if (running) feed(1'b1);
      end
    end else if (reset_pending && rst_n) begin
      if (reset_delay > 0) begin
        reset_delay--;
        if (running) feed(1'b0);
      end else begin
        reset_pending = 1'b0;
        rst_n <= 1'b0;
        reset_count = RESET_CYCLES + 1;
      end
    end else if (rst_n && running) begin
      feed(1'b0);
    end
  end

  // the row is written on the edge after the push and read ahead at the
  // earliest on the edge after that, so the upset goes in between
  always @(negedge clk) begin
    while (key_flip_queue.size() > 0 && key_flip_queue[0].due <= cycle) begin
      dut.u_queue.u_key_ram.flip_bit(key_flip_queue[0].row, key_flip_queue[0].bit_index);
      void'(key_flip_queue.pop_front());
    end
  end

  // record store: start checks and read-pass timing
  always @(posedge clk) begin
    if (rst_n && act_rd_start) begin
      int rec;
      if (!rbuf_hd_valid || hd_queue.size() == 0) fail("start without a stored record");
      if (pr_next <= started || ad_next <= started) fail("start without results");
      rec = hd_queue.pop_front();
      if (last_start_cycle >= 0 && cycle - last_start_cycle < last_start_beats) begin
        fail($sformatf(
             "start %0d cycles after a %0d-beat record", cycle - last_start_cycle, last_start_beats
             ));
      end
      if (act_prs_k !== recs[rec].exp_k) begin
        fail($sformatf("record %0d: K %0d, expected %0d", rec, act_prs_k, recs[rec].exp_k));
      end
      if (ph.measure != 0) begin
        if (meas_first < 0) meas_first = cycle;
        else meas_beats += meas_last_beats;
        meas_last = cycle;
        meas_last_beats = recs[rec].nbeats;
      end
      last_start_cycle = cycle;
      last_start_beats = recs[rec].nbeats;
      started++;
      rp_due_queue.push_back(int'(cycle) + rp_lat);
      rp_rec_queue.push_back(rec);
      if (ph.reset_at != 16'hffff && rec == int'(ph.reset_at)) begin
        reset_pending = 1'b1;
        reset_delay   = reset_random.range(12);
      end
    end
    rbuf_hd_valid <= rst_n && hd_queue.size() > 0;
    rbuf_hd_beats <= (hd_queue.size() > 0) ? recs[hd_queue[0]].nbeats : 6'd0;
  end

  // tagged read pass and statistics from the parser
  always @(posedge clk) begin
    prs_rp_valid <= 1'b0;
    prs_rp_sop   <= 1'b0;
    prs_rp_eop   <= 1'b0;
    prs_st_valid <= 1'b0;
    if (rst_n) begin
      if (rp_due_queue.size() > 0 && rp_due_queue[0] <= int'(cycle)) begin
        if (rp_cur >= 0 || rp_due_queue[0] < int'(cycle)) fail("read passes overlap");
        rp_cur  = rp_rec_queue.pop_front();
        rp_beat = 0;
        void'(rp_due_queue.pop_front());
      end
      if (rp_cur >= 0) begin
        beat_t beat;
        beat = beats[recs[rp_cur].beat_base+rp_beat];
        prs_rp_valid <= 1'b1;
        prs_rp_sop   <= (rp_beat == 0);
        prs_rp_eop   <= (rp_beat == recs[rp_cur].nbeats - 1);
        prs_rp_data  <= beat.data;
        prs_rp_tag   <= beat.tag;
        if (rp_beat == recs[rp_cur].nbeats - 1) begin
          st_due_queue.push_back(int'(cycle) + st_lat);
          st_rec_queue.push_back(rp_cur);
          rp_cur = -1;
        end else begin
          rp_beat++;
        end
      end
      if (st_due_queue.size() > 0 && st_due_queue[0] <= int'(cycle)) begin
        int rec;
        rec = st_rec_queue.pop_front();
        void'(st_due_queue.pop_front());
        prs_st_valid  <= 1'b1;
        prs_st_qsum   <= recs[rec].qsum;
        prs_st_nocall <= recs[rec].nocall;
        prs_st_umi    <= recs[rec].umi;
        prs_st_perr   <= recs[rec].st_perr;
      end
    end else if (reset_count > 1) begin
      // random beats and statistics are offered while the block is in reset and
      // stop before it ends. none of them may be taken
      bit [287:0] noise;
      for (int word = 0; word < 9; word++) noise[32*word+:32] = parse_random.next();
      prs_rp_valid  <= 1'b1;
      prs_rp_data   <= noise;
      prs_rp_tag    <= {parse_random.next(), parse_random.next(), parse_random.next()};
      prs_st_valid  <= 1'b1;
      prs_st_qsum   <= 24'(parse_random.next());
      prs_st_nocall <= 14'(parse_random.next());
      prs_st_umi    <= 108'({parse_random.next(), parse_random.next(), parse_random.next(),
                             parse_random.next()});
      prs_st_perr   <= 1'b0;
    end
  end

  // write buffer, commit checks and row release
  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_cmt_ready <= 1'b0;
      axw_wb_rptr   <= '0;
      // the first edge applies the power-on reset, which has no falling edge
      if (cycle > 0 && (act_cmt_valid || act_wb_we || act_rd_start || act_err_valid)) begin
        fail("valid output during reset");
      end
      rp_seen = 1'b0;
    end else begin
      // until a read-pass beat has been presented there is nothing to write or commit
      if (!rp_seen && (act_wb_we || act_cmt_valid || act_err_valid)) begin
        fail("write, commit or error report after reset before any read-pass beat");
      end
      if (prs_rp_valid && rst_n) rp_seen = 1'b1;

      if (act_wb_we) begin
        if (wb_busy[act_wb_addr]) fail($sformatf("write to unreleased row %0d", act_wb_addr));
        wb_mem[act_wb_addr]  = act_wb_data;
        wb_busy[act_wb_addr] = 1'b1;
      end

      if (act_err_valid && act_err_src == MDK_ERR_KEY_QUEUE) begin
        if (key_report_queue.size() == 0) begin
          fail($sformatf("key queue report for row %0d unexpected", act_err_index));
        end
        if (int'(act_err_seq) != key_report_queue[0].seq ||
            int'(act_err_index) != key_report_queue[0].row) begin
          fail($sformatf(
               "key queue report seq %h row %0d, expected seq %h row %0d",
               act_err_seq,
               act_err_index,
               key_report_queue[0].seq,
               key_report_queue[0].row
               ));
        end
        void'(key_report_queue.pop_front());
        key_reports++;
      end else if (act_err_valid) begin
        if (act_err_src != MDK_ERR_ACT) fail("error source");
        err_rows[int'(act_err_seq)].push_back(int'(act_err_index));
        err_total++;
      end

      if (act_cmt_valid && ctx_cmt_ready) begin
        check_commit();
        cmt_hold = ph.cmt_spacing ? 3 : 0;
      end

      if (cmt_hold > 0) begin
        ctx_cmt_ready <= 1'b0;
        cmt_hold--;
      end else begin
        ctx_cmt_ready <= coin(commit_random, int'(ph.ready_pct));
      end

      // rows leave one per cycle, each record some cycles after its commit
      if (rel_queue.size() > 0 && rel_due_queue[0] <= cycle &&
          coin(commit_random, int'(ph.release_pct))) begin
        wb_busy[axw_wb_rptr[MDK_WB_ROW_W-1:0]] = 1'b0;
        axw_wb_rptr <= axw_wb_rptr + 1'b1;
        rel_queue[0]--;
        if (rel_queue[0] == 0) begin
          void'(rel_queue.pop_front());
          void'(rel_due_queue.pop_front());
        end
      end
    end
  end

  task automatic check_commit();
    rec_t r;
    int   row;
    r = recs[cmt_next];
    // an upset data bit of the key shows in the request as read
    if (r.key_upset && r.key_bit < HALVES_W) r.key[r.key_bit] = ~r.key[r.key_bit];
    if (cmt_next >= ph_end) fail("commit beyond the phase");
    if (act_cmt_seq !== r.seq) begin
      fail($sformatf("record %0d: commit seq %h, expected %h", cmt_next, act_cmt_seq, r.seq));
    end
    if (act_cmt_ctx !== r.exp_ctx || act_cmt_outcome !== r.exp_outcome ||
        act_cmt_beats !== r.exp_beats || act_cmt_inc_pass !== r.exp_pass ||
        act_cmt_inc_fail !== r.exp_fail || act_cmt_inc_one_mm !== r.exp_one_mm ||
        act_cmt_inc_trim !== r.exp_trim || act_cmt_q30 !== r.exp_q30 ||
        act_cmt_yield !== r.exp_yield || act_cmt_ss_valid !== r.exp_ss ||
        act_cmt_ss_key !== r.key) begin
      fail($sformatf(
           {
             "record %0d: commit ctx %0d outcome %h beats %0d pass %b fail %b mm %b ",
             "trim %b q30 %0d yield %0d ss %b; expected ctx %0d outcome %h beats %0d ",
             "pass %b fail %b mm %b trim %b q30 %0d yield %0d ss %b"
           },
           cmt_next,
           act_cmt_ctx,
           act_cmt_outcome,
           act_cmt_beats,
           act_cmt_inc_pass,
           act_cmt_inc_fail,
           act_cmt_inc_one_mm,
           act_cmt_inc_trim,
           act_cmt_q30,
           act_cmt_yield,
           act_cmt_ss_valid,
           r.exp_ctx,
           r.exp_outcome,
           r.exp_beats,
           r.exp_pass,
           r.exp_fail,
           r.exp_one_mm,
           r.exp_trim,
           r.exp_q30,
           r.exp_yield,
           r.exp_ss
           ));
    end
    if (int'(act_cmt_row) != exp_first_row) begin
      fail($sformatf("record %0d: first row %0d, expected %0d", cmt_next, act_cmt_row, exp_first_row
           ));
    end
    for (int i = 0; i < r.exp_beats; i++) begin
      row = (exp_first_row + i) % MDK_WB_ROWS;
      if (!wb_busy[row]) fail($sformatf("record %0d: row %0d not written", cmt_next, row));
      if (wb_mem[row] !== rows[r.row_base+i]) begin
        fail($sformatf(
             "record %0d: row %0d (beat %0d)\n  got %h\n  exp %h",
             cmt_next,
             row,
             i,
             wb_mem[row],
             rows[r.row_base+i]
             ));
      end
    end

    // parity reports name exactly the bad rows of this record. they come in
    // write order, so the header row's report may follow later records' rows
    for (int i = 0; i < r.exp_beats; i++) begin
      int found;
      found = 0;
      if (err_rows.exists(int'(r.seq))) begin
        foreach (err_rows[int'(r.seq)][j]) begin
          if (err_rows[int'(r.seq)][j] == (exp_first_row + i) % MDK_WB_ROWS) found++;
        end
      end
      if (found != int'(r.err_mask[i])) begin
        fail($sformatf(
             "record %0d: %0d parity reports for beat %0d, expected %0d",
             cmt_next,
             found,
             i,
             r.err_mask[i]
             ));
      end
    end
    if (err_rows.exists(int'(r.seq))) begin
      if (err_rows[int'(r.seq)].size() != $countones(r.err_mask)) begin
        fail($sformatf("record %0d: parity report outside its rows", cmt_next));
      end
      err_rows.delete(int'(r.seq));
    end

    rel_queue.push_back(r.exp_beats);
    rel_due_queue.push_back(cycle + ((ph.release_wait != 0) ?
                                     commit_random.range(int'(ph.release_wait)) : 0));
    exp_first_row = (exp_first_row + r.exp_beats) % MDK_WB_ROWS;
    cmt_next++;
    committed_total++;
    last_progress = cycle;
  endtask

  task automatic apply_phase(int index);
    ph = phases[index];
    csr_rs_count    <= ph.rs_count;
    csr_rs_type     <= ph.rs_type;
    csr_rs_len      <= ph.rs_len;
    csr_prof_k      <= ph.prof_k;
    csr_prof_qmean  <= ph.prof_qmean;
    csr_prof_nocall <= ph.prof_nocall;
    csr_prof_minlen <= ph.prof_minlen;
    csr_prof_mask   <= ph.prof_mask;
    csr_prof_action <= ph.prof_action;
    meas_first = -1;
    meas_beats = 0;
    ph_end = int'(ph.first_rec) + int'(ph.num_recs);
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_idle();
    int settle;
    settle = 0;
    while (settle < 8) begin
      @(posedge clk);
      if (act_idle && rel_queue.size() == 0 && hd_queue.size() == 0 && rp_cur < 0 &&
          st_due_queue.size() == 0 && !act_wb_we)
        settle++;
      else settle = 0;
      if (cycle - last_progress > WATCHDOG) fail("block never went idle");
    end
  endtask

  initial begin
    string data_dir;
    if (!$value$plusargs("data=%s", data_dir)) data_dir = ".";
    void'($value$plusargs("rp_lat=%d", rp_lat));
    void'($value$plusargs("st_lat=%d", st_lat));
    $readmemh({data_dir, "/count.hex"}, phase_count);
    $readmemh({data_dir, "/phase.hex"}, phases);
    $readmemh({data_dir, "/rec.hex"}, recs);
    $readmemh({data_dir, "/beat.hex"}, beats);
    $readmemh({data_dir, "/row.hex"}, rows);

    pair_res_valid <= 1'b0;
    adp_res_valid  <= 1'b0;
    rbuf_hd_valid  <= 1'b0;
    prs_rp_valid   <= 1'b0;
    prs_st_valid   <= 1'b0;
    ctx_cmt_ready  <= 1'b0;
    axw_wb_rptr    <= '0;
    // power-on reset lasts two clock edges, the least that the block's reset
    // synchronizer gives, so stale pipeline contents from the random initial
    // state are still in place when it ends
    ph = phases[0];
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    apply_phase(0);

    for (int index = 0; index < int'(phase_count[0]); index++) begin
      apply_phase(index);
      st_next = int'(ph.first_rec);
      pr_next = st_next;
      ad_next = st_next;
      started = st_next;
      cmt_next = st_next;
      last_progress = cycle;
      running = 1'b1;
      while (cmt_next < ph_end) begin
        @(posedge clk);
        if (cycle - last_progress > WATCHDOG) begin
          fail($sformatf("phase %0d hung waiting for record %0d", index, cmt_next));
        end
      end
      running = 1'b0;
      wait_idle();
      if (key_report_queue.size() != 0) begin
        fail($sformatf("phase %0d: %0d key queue reports missing", index, key_report_queue.size()));
      end
      if (ph.measure != 0) begin
        int permille;
        permille = int'((meas_beats * 1000) / (meas_last - meas_first));
        $display("tb_mdk_act: phase %0d read pass busy %0d.%0d%% over %0d cycles", index,
                 permille / 10, permille % 10, meas_last - meas_first);
        // the block keeps the read pass full only with statistics at the
        // parser's own latency. later statistics are checked for results only
        if (ph.measure == 2 && st_lat <= SPEC_ST_LAT && permille < MIN_UTIL_PERMILLE) begin
          fail("read pass left gaps between records");
        end
      end
      $display("tb_mdk_act: phase %0d done, %0d records", index, ph.num_recs);
    end

    if (err_rows.size() != 0) fail("parity reports left over");
    $display("tb_mdk_act: %0d records committed, %0d lost to resets, %0d parity reports",
             committed_total, lost, err_total);
    $display("tb_mdk_act: %0d key queue reports", key_reports);
    if (key_reports == 0) fail("no key queue upset was reported");
    $display("TEST PASSED");
    $finish;
  end

endmodule
