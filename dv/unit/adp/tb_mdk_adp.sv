`timescale 1ns / 1ps

module tb_mdk_adp;

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_ring.vh"

  localparam integer READS = 2;
  localparam integer POS0_W = MDK_POS_W + 1;
  localparam integer LATENCY = 5;
  localparam integer WATCHDOG = 400000;
  localparam integer REC_BYTES = MDK_REC_MAX_BEATS * MDK_LANES;

  // clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b1;
  always #1.3 clk = ~clk;

  // configuration
  reg [3:0] csr_rs_count;
  reg [MDK_SEGS*MDK_SEG_TYPE_W-1:0] csr_rs_type;
  reg [MDK_SEGS*MDK_SEG_LEN_W-1:0] csr_rs_len;
  reg [MDK_ADAPTERS*MDK_ADP_MAX*MDK_BASE_W-1:0] csr_adp_bases;
  reg [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_len;
  reg [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_minov;
  reg [MDK_ADAPTERS*MDK_ADP_RATE_W-1:0] csr_adp_rate;
  reg [READS-1:0] csr_adp_sel;

  // template beats
  reg prs_adp_valid;
  reg [MDK_BEAT_W-1:0] prs_adp_data;
  reg prs_adp_sop;
  reg prs_adp_eop;
  reg prs_adp_abort;
  reg [READS*POS0_W-1:0] prs_adp_pos0;

  // results
  wire adp_res_valid;
  wire [READS*MDK_POS_W-1:0] adp_res_len;
  wire [READS-1:0] adp_res_trimmed;
  wire adp_res_perr;
  wire adp_err_valid;
  wire [MDK_ERR_SRC_W-1:0] adp_err_src;
  wire [MDK_ERR_INDEX_W-1:0] adp_err_index;
  wire [MDK_SEQ_W-1:0] adp_err_seq;
  wire adp_idle;

  mdk_adp dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_rs_count   (csr_rs_count),
      .csr_rs_type    (csr_rs_type),
      .csr_rs_len     (csr_rs_len),
      .csr_adp_bases  (csr_adp_bases),
      .csr_adp_len    (csr_adp_len),
      .csr_adp_minov  (csr_adp_minov),
      .csr_adp_rate   (csr_adp_rate),
      .csr_adp_sel    (csr_adp_sel),
      .prs_adp_valid  (prs_adp_valid),
      .prs_adp_data   (prs_adp_data),
      .prs_adp_sop    (prs_adp_sop),
      .prs_adp_eop    (prs_adp_eop),
      .prs_adp_abort  (prs_adp_abort),
      .prs_adp_pos0   (prs_adp_pos0),
      .adp_res_valid  (adp_res_valid),
      .adp_res_len    (adp_res_len),
      .adp_res_trimmed(adp_res_trimmed),
      .adp_res_perr   (adp_res_perr),
      .adp_err_valid  (adp_err_valid),
      .adp_err_src    (adp_err_src),
      .adp_err_index  (adp_err_index),
      .adp_err_seq    (adp_err_seq),
      .adp_idle       (adp_idle)
  );

  // run description kept by the bench
  int seg_count;
  int seg_type[MDK_SEGS];
  int seg_len[MDK_SEGS];
  int tmpl_len[READS];
  int tmpl_off[READS];
  int body_bases;
  int adp_len[MDK_ADAPTERS];
  int adp_minov[MDK_ADAPTERS];
  int adp_rate[MDK_ADAPTERS];
  int adp_base[MDK_ADAPTERS][MDK_ADP_MAX];
  int adp_sel[READS];

  // record under construction
  byte unsigned rec_byte[REC_BYTES];
  bit rec_flip[REC_BYTES];
  int rec_beats;

  typedef struct {
    int len[READS];
    bit trimmed[READS];
    bit perr;
    int eop_cycle;
  } result_t;

  typedef struct {
    int beat;
    int seq;
  } report_t;

  result_t exp_results[$];
  report_t exp_reports[$];
  int cycle = 0;
  int good_seq = 0;
  int records_checked = 0;
  int reports_checked = 0;
  int trims_seen = 0;
  int tail_trims = 0;
  int edge_trims = 0;
  int records_sent = 0;
  int aborts_sent = 0;
  int resets_done = 0;
  bit start_now = 1'b0;

  always @(negedge clk) cycle <= cycle + 1;

  `include "mdk_tb_random.svh"

  mdk_tb_random main_random = new("main");

  // reference model: the earliest start whose overlap passes the rule
  function automatic int model_trim(int read, int adapter);
    int n;
    int a;
    int min_overlap;
    int overlap;
    int miss;
    byte unsigned call;
    n = tmpl_len[read];
    a = adp_len[adapter];
    min_overlap = (adp_minov[adapter] < 1) ? 1 : adp_minov[adapter];
    for (int p = 0; p < n; p++) begin
      overlap = (a < n - p) ? a : n - p;
      if (overlap < min_overlap) continue;
      miss = 0;
      for (int i = 0; i < overlap; i++) begin
        call = rec_byte[MDK_HDR_BYTES+tmpl_off[read]+p+i];
        if ((call >> 2) == 0 || (call & 3) != adp_base[adapter][i]) miss++;
      end
      if (miss <= (overlap * adp_rate[adapter]) / 256) return p;
    end
    return n;
  endfunction

  // configuration
  task automatic apply_config();
    logic [MDK_SEGS*MDK_SEG_TYPE_W-1:0] rs_type;
    logic [MDK_SEGS*MDK_SEG_LEN_W-1:0] rs_len;
    logic [MDK_ADAPTERS*MDK_ADP_MAX*MDK_BASE_W-1:0] bases;
    logic [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] lengths;
    logic [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] overlaps;
    logic [MDK_ADAPTERS*MDK_ADP_RATE_W-1:0] rates;
    rs_type = '0;
    rs_len  = '0;
    for (int s = 0; s < MDK_SEGS; s++) begin
      rs_type[MDK_SEG_TYPE_W*s+:MDK_SEG_TYPE_W] = seg_type[s][1:0];
      rs_len[MDK_SEG_LEN_W*s+:MDK_SEG_LEN_W] = seg_len[s][9:0];
    end
    for (int a = 0; a < MDK_ADAPTERS; a++) begin
      lengths[MDK_ADP_LEN_W*a+:MDK_ADP_LEN_W]  = adp_len[a][4:0];
      overlaps[MDK_ADP_LEN_W*a+:MDK_ADP_LEN_W] = adp_minov[a][4:0];
      rates[MDK_ADP_RATE_W*a+:MDK_ADP_RATE_W]  = adp_rate[a][7:0];
      for (int i = 0; i < MDK_ADP_MAX; i++)
      bases[MDK_ADP_MAX*MDK_BASE_W*a+MDK_BASE_W*i+:MDK_BASE_W] = adp_base[a][i][1:0];
    end
    csr_rs_count  <= seg_count[3:0];
    csr_rs_type   <= rs_type;
    csr_rs_len    <= rs_len;
    csr_adp_bases <= bases;
    csr_adp_len   <= lengths;
    csr_adp_minov <= overlaps;
    csr_adp_rate  <= rates;
    csr_adp_sel   <= {adp_sel[1][0], adp_sel[0][0]};
    tmpl_len   = '{0, 0};
    tmpl_off   = '{0, 0};
    body_bases = 0;
    begin
      int found;
      found = 0;
      for (int s = 0; s < seg_count; s++) begin
        if (seg_type[s] == MDK_SEG_TEMPLATE && found < READS) begin
          tmpl_len[found] = seg_len[s];
          tmpl_off[found] = body_bases;
          found++;
        end
        body_bases += seg_len[s];
      end
    end
  endtask

  // random read structure, 65 to 992 bases, up to two templates
  task automatic random_structure();
    int total;
    int templates;
    int budget;
    do begin
      seg_count = main_random.range(1, MDK_SEGS);
      total = 0;
      templates = 0;
      for (int s = 0; s < MDK_SEGS; s++) begin
        seg_type[s] = 0;
        seg_len[s]  = 0;
      end
      for (int s = 0; s < seg_count; s++) begin
        seg_type[s] = main_random.range(0, 3);
        if (seg_type[s] == MDK_SEG_TEMPLATE) begin
          if (templates == READS) seg_type[s] = MDK_SEG_SKIP;
          else templates++;
        end
        case (seg_type[s])
          MDK_SEG_TEMPLATE: begin
            budget = main_random.range(0, 3);
            seg_len[s] = (budget == 0) ? main_random.range(1, 40) : main_random.range(20, 480);
          end
          MDK_SEG_INDEX: seg_len[s] = main_random.range(MDK_INDEX_MIN, MDK_INDEX_MAX);
          MDK_SEG_UMI: seg_len[s] = main_random.range(1, 6);
          default: seg_len[s] = main_random.range(1, 40);
        endcase
        total += seg_len[s];
      end
    end while (total < 65 || total > MDK_MAX_BASES);
  endtask

  task automatic random_adapters();
    for (int a = 0; a < MDK_ADAPTERS; a++) begin
      case (main_random.range(0, 5))
        0: adp_len[a] = 0;
        1: adp_len[a] = main_random.range(1, 4);
        2: adp_len[a] = MDK_ADP_MAX;
        default: adp_len[a] = main_random.range(1, MDK_ADP_MAX);
      endcase
      adp_minov[a] = (main_random.range(0, 3) == 0) ? main_random.range(0, 31) :
                                                      main_random.range(0, 8);
      case (main_random.range(0, 3))
        0: adp_rate[a] = 0;
        1: adp_rate[a] = 255;
        default: adp_rate[a] = main_random.range(0, 80);
      endcase
      for (int i = 0; i < MDK_ADP_MAX; i++) adp_base[a][i] = main_random.range(0, 3);
    end
    adp_sel[0] = main_random.range(0, 1);
    adp_sel[1] = main_random.range(0, 1);
  endtask

  // adapter copy with a few errors, cut at the read end
  task automatic plant(int read, int start, int errors);
    int a;
    int at;
    a = adp_sel[read];
    for (int i = 0; i < adp_len[a] && start + i < tmpl_len[read]; i++) begin
      at = MDK_HDR_BYTES + tmpl_off[read] + start + i;
      rec_byte[at] = {6'(main_random.range(1, 63)), 2'(adp_base[a][i])};
    end
    for (int e = 0; e < errors; e++) begin
      if (adp_len[a] == 0) break;
      at = main_random.range(0, adp_len[a] - 1);
      if (start + at >= tmpl_len[read]) continue;
      at = MDK_HDR_BYTES + tmpl_off[read] + start + at;
      if (main_random.range(0, 3) == 0) rec_byte[at] = {6'd0, 2'(main_random.range(0, 3))};
      else rec_byte[at] = {6'(main_random.range(1, 63)), 2'(main_random.range(0, 3))};
    end
  endtask

  // a start whose byte sits in the last lanes of a beat, or the last bases of
  // the read, is chosen often
  function automatic int pick_start(int read, int mode);
    int n;
    int lane;
    int start;
    n = tmpl_len[read];
    case (mode)
      0: return main_random.range(0, n - 1);
      1: begin
        for (int tries = 0; tries < 64; tries++) begin
          start = main_random.range(0, n - 1);
          lane  = (MDK_HDR_BYTES + tmpl_off[read] + start) % MDK_LANES;
          if (lane >= MDK_LANES - 4) return start;
        end
        return main_random.range(0, n - 1);
      end
      default:
      return (n > MDK_ADP_MAX) ? main_random.range(n - MDK_ADP_MAX, n - 1) :
                                 main_random.range(0, n - 1);
    endcase
  endfunction

  // record contents
  task automatic build_record(int plant_mode, int nocall_pct, int flip_count);
    int bytes;
    int start;
    bytes = MDK_HDR_BYTES + body_bases;
    rec_beats = (bytes + MDK_LANES - 1) / MDK_LANES;
    for (int b = 0; b < REC_BYTES; b++) begin
      rec_flip[b] = 1'b0;
      if (b < MDK_HDR_BYTES) rec_byte[b] = 8'(main_random.next());
      else if (b < bytes) begin
        if (main_random.range(0, 99) < nocall_pct)
          rec_byte[b] = {6'd0, 2'(main_random.range(0, 3))};
        else rec_byte[b] = {6'(main_random.range(1, 63)), 2'(main_random.range(0, 3))};
      end else rec_byte[b] = 8'h00;
    end
    for (int r = 0; r < READS; r++) begin
      if (tmpl_len[r] == 0 || plant_mode == 0) continue;
      for (int copies = main_random.range(0, 2); copies > 0; copies--) begin
        start = pick_start(r, main_random.range(0, 2));
        plant(r, start, main_random.range(0, 3));
      end
    end
    for (int f = 0; f < flip_count; f++)
      rec_flip[main_random.range(0, rec_beats*MDK_LANES-1)] = 1'b1;
  endtask

  function automatic bit is_template_byte(int b);
    for (int r = 0; r < READS; r++) begin
      if (b >= MDK_HDR_BYTES + tmpl_off[r] && b < MDK_HDR_BYTES + tmpl_off[r] + tmpl_len[r])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // expected parity report of one beat
  bit rec_perr;

  task automatic expect_beat(int beat);
    report_t rep;
    bit beat_bad;
    beat_bad = 1'b0;
    for (int lane = 0; lane < MDK_LANES; lane++) begin
      if (rec_flip[beat*MDK_LANES+lane] && is_template_byte(beat * MDK_LANES + lane))
        beat_bad = 1'b1;
    end
    if (beat == 0) rec_perr = 1'b0;
    if (beat_bad) begin
      rep.beat = beat;
      rep.seq  = good_seq;
      exp_reports.push_back(rep);
      rec_perr = 1'b1;
    end
  endtask

  // expected result of a good record
  task automatic expect_record(int eop_cycle);
    result_t res;
    int got;
    for (int r = 0; r < READS; r++) begin
      got = (tmpl_len[r] == 0) ? 0 : model_trim(r, adp_sel[r]);
      res.len[r] = got;
      res.trimmed[r] = (got < tmpl_len[r]);
      if (res.trimmed[r]) begin
        trims_seen++;
        if (got > tmpl_len[r] - adp_len[adp_sel[r]]) tail_trims++;
        if ((MDK_HDR_BYTES + tmpl_off[r] + got) % MDK_LANES >= MDK_LANES - 4) edge_trims++;
      end
    end
    res.perr = rec_perr;
    res.eop_cycle = eop_cycle;
    exp_results.push_back(res);
  endtask

  // beat driver
  task automatic idle_inputs();
    prs_adp_valid <= 1'b0;
    prs_adp_sop   <= 1'b0;
    prs_adp_eop   <= 1'b0;
    prs_adp_abort <= 1'b0;
    prs_adp_data  <= {MDK_BEAT_W{1'bx}};
    prs_adp_pos0  <= {READS * POS0_W{1'bx}};
  endtask

  task automatic drive_beat(int beat);
    int b;
    int pos0;
    logic [MDK_BEAT_W-1:0] data;
    logic [READS*POS0_W-1:0] starts;
    for (int lane = 0; lane < MDK_LANES; lane++) begin
      b = beat * MDK_LANES + lane;
      data[MDK_LANE_W*lane+:MDK_LANE_W] = {~^rec_byte[b] ^ rec_flip[b], rec_byte[b]};
    end
    for (int r = 0; r < READS; r++) begin
      pos0 = beat * MDK_LANES - MDK_HDR_BYTES - tmpl_off[r];
      if (tmpl_len[r] == 0) starts[POS0_W*r+:POS0_W] = POS0_W'(main_random.next());
      else starts[POS0_W*r+:POS0_W] = POS0_W'(pos0);
    end
    prs_adp_valid <= 1'b1;
    prs_adp_sop   <= (beat == 0);
    prs_adp_eop   <= (beat == rec_beats - 1);
    prs_adp_abort <= 1'b0;
    prs_adp_data  <= data;
    prs_adp_pos0  <= starts;
  endtask

  task automatic gap_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      idle_inputs();
    end
  endtask

  // one record with random gaps, aborts and resets
  task automatic send_record(int gap_pct, int abort_after, int reset_after);
    for (int beat = 0; beat < rec_beats; beat++) begin
      if (beat == abort_after) begin
        @(negedge clk);
        idle_inputs();
        prs_adp_abort <= 1'b1;
        aborts_sent++;
        return;
      end
      if (beat == reset_after) begin
        do_reset();
        return;
      end
      if (!start_now) begin
        while (main_random.range(0, 99) < gap_pct) begin
          @(negedge clk);
          idle_inputs();
        end
        @(negedge clk);
      end
      start_now = 1'b0;
      drive_beat(beat);
      expect_beat(beat);
      if (beat == rec_beats - 1) begin
        expect_record(cycle);
        good_seq++;
      end
    end
    records_sent++;
  endtask

  // reset in mid-traffic drops every record in flight, and a new record
  // starts in the first cycle after reset
  task automatic do_reset();
    @(negedge clk);
    #0.2;
    idle_inputs();
    rst_n <= 1'b0;
    exp_results.delete();
    exp_reports.delete();
    good_seq = 0;
    resets_done++;
    repeat (main_random.range(1, 4)) @(negedge clk);
    #0.2;
    rst_n <= 1'b1;
    start_now = 1'b1;
  endtask

  // result checks
  always @(negedge clk) begin
    if (rst_n) begin
      if (adp_res_valid) begin
        result_t res;
        if (exp_results.size() == 0) $fatal(1, "unexpected result at cycle %0d", cycle);
        res = exp_results.pop_front();
        if (cycle - res.eop_cycle != LATENCY)
          $fatal(1, "result latency %0d, expected %0d", cycle - res.eop_cycle, LATENCY);
        for (int r = 0; r < READS; r++) begin
          if (adp_res_len[MDK_POS_W*r+:MDK_POS_W] != res.len[r][MDK_POS_W-1:0] ||
              adp_res_trimmed[r] != res.trimmed[r])
            $fatal(
                1,
                "read %0d: length %0d trimmed %0d, expected %0d %0d (N %0d, seq %0d)",
                r,
                adp_res_len[MDK_POS_W*r+:MDK_POS_W],
                adp_res_trimmed[r],
                res.len[r],
                res.trimmed[r],
                tmpl_len[r],
                records_checked
            );
        end
        if (adp_res_perr != res.perr)
          $fatal(1, "parity flag %0d, expected %0d", adp_res_perr, res.perr);
        records_checked++;
      end
      if (adp_err_valid) begin
        report_t rep;
        if (exp_reports.size() == 0) $fatal(1, "unexpected parity report at cycle %0d", cycle);
        rep = exp_reports.pop_front();
        if (adp_err_src != MDK_ERR_ADP || adp_err_index != 16'(rep.beat) ||
            adp_err_seq != 16'(rep.seq))
          $fatal(
              1,
              "report src %0d index %0d seq %0d, expected %0d %0d %0d",
              adp_err_src,
              adp_err_index,
              adp_err_seq,
              MDK_ERR_ADP,
              rep.beat,
              rep.seq
          );
        reports_checked++;
      end
    end
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  task automatic drain();
    start_now = 1'b0;
    gap_cycles(LATENCY + 2);
    if (exp_results.size() != 0 || exp_reports.size() != 0)
      $fatal(1, "%0d results and %0d reports missing", exp_results.size(), exp_reports.size());
    if (!adp_idle) $fatal(1, "not idle after the last result");
  endtask

  // directed: adapter in the last bases of the final beat, then silence
  task automatic directed_final_edge();
    seg_count = 3;
    seg_type  = '{MDK_SEG_INDEX, MDK_SEG_TEMPLATE, MDK_SEG_TEMPLATE, 0, 0, 0, 0, 0};
    seg_len   = '{8, 100, 84, 0, 0, 0, 0, 0};
    adp_len   = '{12, 12};
    adp_minov = '{3, 1};
    adp_rate  = '{0, 0};
    adp_sel   = '{0, 1};
    for (int a = 0; a < MDK_ADAPTERS; a++)
      for (int i = 0; i < MDK_ADP_MAX; i++) adp_base[a][i] = (i * 7 + a) % 4;
    apply_config();
    gap_cycles(3);
    // body ends at byte 224, lanes 29 to 31 of the last beat hold read 1's last bases
    for (int tail = 1; tail <= 5; tail++) begin
      build_record(0, 0, 0);
      plant(1, tmpl_len[1] - tail, 0);
      plant(0, tmpl_len[0] - 3, 0);
      send_record(0, -1, -1);
      gap_cycles(12);
      if (exp_results.size() != 0) $fatal(1, "final-edge result waited for a later beat");
    end
    // a start in lane 31 of a middle beat, crossing into the next beat
    for (int lane = 28; lane < MDK_LANES; lane++) begin
      build_record(0, 0, 0);
      plant(0, lane + 2 * MDK_LANES - MDK_HDR_BYTES - tmpl_off[0], 0);
      send_record(0, -1, -1);
    end
    drain();
  endtask

  // directed: a short record of 4 beats sent back to back, with no gaps
  task automatic directed_back_to_back();
    seg_count = 2;
    seg_type  = '{MDK_SEG_TEMPLATE, MDK_SEG_TEMPLATE, 0, 0, 0, 0, 0, 0};
    seg_len   = '{40, 56, 0, 0, 0, 0, 0, 0};
    adp_len   = '{MDK_ADP_MAX, 6};
    adp_minov = '{5, 2};
    adp_rate  = '{26, 0};
    adp_sel   = '{0, 1};
    for (int a = 0; a < MDK_ADAPTERS; a++)
      for (int i = 0; i < MDK_ADP_MAX; i++) adp_base[a][i] = main_random.range(0, 3);
    apply_config();
    gap_cycles(3);
    for (int rec = 0; rec < 200; rec++) begin
      build_record(1, 3, (rec % 17 == 0) ? 2 : 0);
      send_record(0, -1, -1);
    end
    drain();
  endtask

  // directed: abort while a beat is held, once with a parity error in a
  // template lane of the held beat and once clean
  task automatic directed_abort_held();
    int reports_before;
    int lane;
    seg_count = 2;
    seg_type  = '{MDK_SEG_TEMPLATE, MDK_SEG_TEMPLATE, 0, 0, 0, 0, 0, 0};
    seg_len   = '{100, 60, 0, 0, 0, 0, 0, 0};
    adp_len   = '{10, 10};
    adp_minov = '{3, 3};
    adp_rate  = '{0, 0};
    adp_sel   = '{0, 1};
    for (int a = 0; a < MDK_ADAPTERS; a++)
      for (int i = 0; i < MDK_ADP_MAX; i++) adp_base[a][i] = main_random.range(0, 3);
    apply_config();
    gap_cycles(3);
    for (int held = 1; held < 4; held++) begin
      // one bad template lane in the held beat
      build_record(0, 0, 0);
      lane = main_random.range(0, MDK_LANES - 1);
      rec_flip[held*MDK_LANES+lane] = 1'b1;
      if (!is_template_byte(held * MDK_LANES + lane)) $fatal(1, "abort case: lane is not template");
      reports_before = reports_checked;
      send_record(0, held + 1, -1);
      gap_cycles(LATENCY + 2);
      if (reports_checked != reports_before + 1 || exp_reports.size() != 0)
        $fatal(
            1, "abort with a bad held beat %0d: %0d reports", held, reports_checked - reports_before
        );
      // the same abort with a clean beat
      build_record(0, 0, 0);
      reports_before = reports_checked;
      send_record(0, held + 1, -1);
      gap_cycles(LATENCY + 2);
      if (reports_checked != reports_before)
        $fatal(
            1,
            "abort with a clean held beat %0d: %0d reports",
            held,
            reports_checked - reports_before
        );
      if (exp_results.size() != 0) $fatal(1, "aborted record gave a result");
    end
    drain();
  endtask

  // directed: one beat holds the end of template read 0 and the start of
  // template read 1, each read with its own adapter
  task automatic directed_shared_beat();
    int gap;
    int shared;
    shared = 0;
    for (int variant = 0; variant < 64; variant++) begin
      gap = variant % 4;
      seg_count = (gap == 0) ? 3 : 4;
      if (gap == 0) begin
        seg_type = '{MDK_SEG_INDEX, MDK_SEG_TEMPLATE, MDK_SEG_TEMPLATE, 0, 0, 0, 0, 0};
        seg_len  = '{6 + (variant / 4) % 7, 40 + variant % 32, 70, 0, 0, 0, 0, 0};
      end else begin
        seg_type = '{MDK_SEG_INDEX, MDK_SEG_TEMPLATE, MDK_SEG_SKIP, MDK_SEG_TEMPLATE, 0, 0, 0, 0};
        seg_len  = '{6 + (variant / 4) % 7, 40 + variant % 32, gap, 70, 0, 0, 0, 0};
      end
      adp_len   = '{8 + variant % 5, MDK_ADP_MAX - variant % 3};
      adp_minov = '{1 + variant % 3, 2};
      adp_rate  = '{(variant % 2) ? 40 : 0, 30};
      adp_sel   = '{variant % 2, 1 - variant % 2};
      for (int a = 0; a < MDK_ADAPTERS; a++)
      for (int i = 0; i < MDK_ADP_MAX; i++) adp_base[a][i] = main_random.range(0, 3);
      apply_config();
      if ((MDK_HDR_BYTES + tmpl_off[0] + tmpl_len[0] - 1) / MDK_LANES ==
          (MDK_HDR_BYTES + tmpl_off[1]) / MDK_LANES)
        shared++;
      gap_cycles(3);
      for (int rec = 0; rec < 6; rec++) begin
        build_record(0, (rec == 5) ? 10 : 0, 0);
        case (rec)
          // read 0 trimmed in its last bases, read 1 at its first start
          0: begin
            plant(0, tmpl_len[0] - 1 - main_random.range(0, 4), 0);
            plant(1, 0, 0);
          end
          // both near the boundary lanes
          1: begin
            plant(0, tmpl_len[0] - adp_len[adp_sel[0]] + 1, 0);
            plant(1, main_random.range(0, 3), 1);
          end
          // an adapter starting in the last lanes of a beat
          2: begin
            plant(0, pick_start(0, 1), 0);
            plant(1, pick_start(1, 1), 0);
          end
          // only read 1 trimmed
          3: plant(1, main_random.range(0, 8), 0);
          // only read 0 trimmed
          4: plant(0, tmpl_len[0] - 2, 0);
          default: begin
            plant(0, tmpl_len[0] - 4, 1);
            plant(1, 1, 1);
          end
        endcase
        send_record(0, -1, -1);
      end
      drain();
    end
    if (shared < 32) $fatal(1, "shared-beat case: only %0d layouts share a beat", shared);
  endtask

  // directed: read 0 ends and read 1 starts in one beat, both trimmed there,
  // with records back to back so that the read 1 slot of a last beat meets
  // the next record's header beat
  task automatic directed_two_reads_one_beat();
    int end_lane;
    int gap;
    int boundary_beat;
    int trim[READS];
    int both;
    both = 0;
    for (int variant = 0; variant < 3 * MDK_LANES; variant++) begin
      end_lane = variant % MDK_LANES;
      gap = variant / MDK_LANES;
      seg_count = (gap == 0) ? 3 : 4;
      // read 0 covers bytes 40 to 96 + end_lane, so it ends in lane end_lane of beat 3
      seg_type = (gap == 0) ?
      '{MDK_SEG_INDEX, MDK_SEG_TEMPLATE, MDK_SEG_TEMPLATE, 0, 0, 0, 0, 0}
      :
      '{MDK_SEG_INDEX, MDK_SEG_TEMPLATE, MDK_SEG_SKIP, MDK_SEG_TEMPLATE, 0, 0, 0, 0};
      seg_len = '{8, 57 + end_lane, 0, 0, 0, 0, 0, 0};
      if (gap != 0) seg_len[2] = gap;
      // read 1 ends in the same beat when it fits, otherwise it runs on
      seg_len[seg_count-1] = (variant % 2 == 0 && end_lane + gap < MDK_LANES - 2) ?
          MDK_LANES - 1 - end_lane - gap : 30 + variant % 40;
      adp_len = '{8 + variant % 17, 5 + variant % 20};
      adp_minov = '{1 + variant % 3, 1 + variant % 2};
      adp_rate = '{(variant % 3 == 0) ? 0 : 32, (variant % 4 == 1) ? 0 : 48};
      adp_sel = (variant % 4 == 3) ? '{1, 1} : '{variant % 2, 1 - variant % 2};
      for (int a = 0; a < MDK_ADAPTERS; a++)
      for (int i = 0; i < MDK_ADP_MAX; i++) adp_base[a][i] = main_random.range(0, 3);
      apply_config();
      boundary_beat = (MDK_HDR_BYTES + tmpl_off[0] + tmpl_len[0] - 1) / MDK_LANES;
      gap_cycles(3);
      for (int rec = 0; rec < 4; rec++) begin
        build_record(0, (rec == 3) ? 5 : 0, 0);
        case (rec)
          0: begin
            plant(0, tmpl_len[0] - 1 - main_random.range(0, 3), 0);
            plant(1, 0, 0);
          end
          1: begin
            plant(0, (tmpl_len[0] > adp_len[adp_sel[0]]) ? tmpl_len[0] - adp_len[adp_sel[0]] : 0,
                  1);
            plant(1, main_random.range(0, (tmpl_len[1] > 4) ? 3 : tmpl_len[1] - 1), 1);
          end
          2: begin
            plant(0, tmpl_len[0] - 2, 0);
            plant(1, tmpl_len[1] - 1 - main_random.range(0, (tmpl_len[1] > 3) ? 2 : 0), 0);
          end
          default: begin
            plant(0, tmpl_len[0] - 1 - main_random.range(0, 6), 1);
            plant(1, main_random.range(0, tmpl_len[1] - 1), 1);
          end
        endcase
        for (int r = 0; r < READS; r++) trim[r] = model_trim(r, adp_sel[r]);
        if (trim[0] < tmpl_len[0] && trim[1] < tmpl_len[1] &&
            (MDK_HDR_BYTES + tmpl_off[0] + trim[0]) / MDK_LANES == boundary_beat &&
            (MDK_HDR_BYTES + tmpl_off[1] + trim[1]) / MDK_LANES == boundary_beat)
          both++;
        send_record(0, -1, -1);
      end
      drain();
    end
    if (both < 100)
      $fatal(1, "two-reads case: only %0d records trimmed both reads in one beat", both);
    $display("tb_mdk_adp: %0d records trimmed both reads in one beat", both);
  endtask

  // random runs with gaps, aborts and resets
  task automatic random_runs(int runs, int records);
    int abort_after;
    int reset_after;
    for (int run = 0; run < runs; run++) begin
      random_structure();
      random_adapters();
      apply_config();
      gap_cycles(3);
      for (int rec = 0; rec < records; rec++) begin
        build_record(main_random.range(0, 4) != 0,
                     main_random.range(0, 1) * main_random.range(0, 15),
                     (main_random.range(0, 9) == 0) ? main_random.range(1, 3) : 0);
        abort_after = -1;
        reset_after = -1;
        if (main_random.range(0, 19) == 0) begin
          abort_after = main_random.range(0, rec_beats - 1);
        end else if (main_random.range(0, 149) == 0) begin
          reset_after = main_random.range(1, rec_beats - 1);
        end
        send_record((run % 3 == 0) ? 0 : main_random.range(0, 40), abort_after, reset_after);
      end
      drain();
    end
  endtask

  initial begin
    #0.5 rst_n <= 1'b0;
    idle_inputs();
    csr_rs_count  <= '0;
    csr_rs_type   <= '0;
    csr_rs_len    <= '0;
    csr_adp_bases <= '0;
    csr_adp_len   <= '0;
    csr_adp_minov <= '0;
    csr_adp_rate  <= '0;
    csr_adp_sel   <= '0;
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;

    directed_final_edge();
    directed_back_to_back();
    directed_abort_held();
    directed_shared_beat();
    directed_two_reads_one_beat();
    random_runs(100, 60);

    if (trims_seen < 200 || tail_trims < 20 || edge_trims < 20 || resets_done == 0)
      $fatal(
          1,
          "weak stimulus: %0d trims, %0d tail, %0d beat edge, %0d resets",
          trims_seen,
          tail_trims,
          edge_trims,
          resets_done
      );
    $display("tb_mdk_adp: %0d records, %0d parity reports, %0d trims (%0d tail, %0d beat edge)",
             records_checked, reports_checked, trims_seen, tail_trims, edge_trims);
    $display("tb_mdk_adp: %0d aborts, %0d resets, %0d cycles", aborts_sent, resets_done, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
