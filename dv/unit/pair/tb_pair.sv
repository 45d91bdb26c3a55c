module tb_pair;

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"

  localparam integer RS_TYPE_W = MDK_SEGS * MDK_SEG_TYPE_W;
  localparam integer HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam integer TBL_DATA_W = MDK_TBL_WORDS * MDK_CSR_DATA_W;
  localparam longint WATCHDOG = 2000000;
  localparam integer WINDOW_TIMEOUT = 40;

  typedef struct {
    logic [HALVES_W-1:0]      half;
    logic [MDK_SEQ_W-1:0]     seq;
    bit                       check_route;
    logic [MDK_CTX_W-1:0]     ctx;
    logic [MDK_PROFILE_W-1:0] profile;
    logic [MDK_ROUTE_W-1:0]   route;
    bit                       one_mm;
    bit                       perr;
    longint                   issued;
  } expect_t;

  typedef struct {
    logic [MDK_ERR_INDEX_W-1:0] index;
    logic [MDK_SEQ_W-1:0]       seq;
  } report_t;

  typedef struct {
    int                                       bucket;
    logic [MDK_PAIR_SLOTS*MDK_CSR_DATA_W-1:0] data;
    bit                                       perr;
  } window_read_t;

  reg                        clk;
  reg                        rst_n;
  reg  [                3:0] csr_rs_count;
  reg  [      RS_TYPE_W-1:0] csr_rs_type;
  reg  [  MDK_PROFILE_W-1:0] csr_undet_profile;
  reg                        csr_scrub_tick;
  reg                        csr_tbl_req;
  reg                        csr_tbl_we;
  reg  [  MDK_TBL_SEL_W-1:0] csr_tbl_sel;
  reg  [   MDK_BC_BKT_W-1:0] csr_tbl_index;
  reg  [     TBL_DATA_W-1:0] csr_tbl_wdata;
  wire                       pair_tbl_ack;
  wire [     TBL_DATA_W-1:0] pair_tbl_rdata;
  wire                       pair_tbl_perr;
  reg                        bcm_res_valid;
  reg  [  2*MDK_MATCH_W-1:0] bcm_res_match;
  reg  [  2*MDK_BC_ID_W-1:0] bcm_res_id;
  reg  [                1:0] bcm_res_one_mm;
  reg                        bcm_res_perr;
  reg  [      MDK_SEQ_W-1:0] bcm_res_seq;
  reg  [       HALVES_W-1:0] bcm_res_key;
  wire                       pair_res_valid;
  wire [      MDK_CTX_W-1:0] pair_res_ctx;
  wire [  MDK_PROFILE_W-1:0] pair_res_profile;
  wire [    MDK_ROUTE_W-1:0] pair_res_route;
  wire                       pair_res_one_mm;
  wire                       pair_res_perr;
  wire [      MDK_SEQ_W-1:0] pair_res_seq;
  wire [       HALVES_W-1:0] pair_res_key;
  wire                       pair_err_valid;
  wire [  MDK_ERR_SRC_W-1:0] pair_err_src;
  wire [MDK_ERR_INDEX_W-1:0] pair_err_index;
  wire [      MDK_SEQ_W-1:0] pair_err_seq;
  wire                       pair_idle;
  wire                       pair_sweep_done;

  mdk_pair u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_rs_count     (csr_rs_count),
      .csr_rs_type      (csr_rs_type),
      .csr_undet_profile(csr_undet_profile),
      .csr_scrub_tick   (csr_scrub_tick),
      .csr_tbl_req      (csr_tbl_req),
      .csr_tbl_we       (csr_tbl_we),
      .csr_tbl_sel      (csr_tbl_sel),
      .csr_tbl_index    (csr_tbl_index),
      .csr_tbl_wdata    (csr_tbl_wdata),
      .pair_tbl_ack     (pair_tbl_ack),
      .pair_tbl_rdata   (pair_tbl_rdata),
      .pair_tbl_perr    (pair_tbl_perr),
      .bcm_res_valid    (bcm_res_valid),
      .bcm_res_match    (bcm_res_match),
      .bcm_res_id       (bcm_res_id),
      .bcm_res_one_mm   (bcm_res_one_mm),
      .bcm_res_perr     (bcm_res_perr),
      .bcm_res_seq      (bcm_res_seq),
      .bcm_res_key      (bcm_res_key),
      .pair_res_valid   (pair_res_valid),
      .pair_res_ctx     (pair_res_ctx),
      .pair_res_profile (pair_res_profile),
      .pair_res_route   (pair_res_route),
      .pair_res_one_mm  (pair_res_one_mm),
      .pair_res_perr    (pair_res_perr),
      .pair_res_seq     (pair_res_seq),
      .pair_res_key     (pair_res_key),
      .pair_err_valid   (pair_err_valid),
      .pair_err_src     (pair_err_src),
      .pair_err_index   (pair_err_index),
      .pair_err_seq     (pair_err_seq),
      .pair_idle        (pair_idle),
      .pair_sweep_done  (pair_sweep_done)
  );

  expect_t      expected       [$];
  report_t      lookup_reports [$];
  report_t      scrub_reports  [$];
  window_read_t window_reads   [$];
  window_read_t frame_read;
  bit           frame_pending;
  bit           window_busy;
  int           scrub_ticks;
  int           scrub_interval;
  bit           scrub_busy;
  int           reports_seen;
  int           scrub_seen;
  int           frames;
  bit           in_reset;
  longint       cycle;
  longint       last_issue;
  longint       latency;
  int           records;
  int           results;
  int           window_checks;
  int           route_counts   [8];
  int           quarantined;
  int           resets;

  `include "mdk_tb_random.svh"

  mdk_tb_random script_random = new("script");
  mdk_tb_random window_random = new("window");

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_pair: watchdog expired at cycle %0d", cycle);
  end

  task automatic idle_inputs();
    bcm_res_valid  <= 1'b0;
    bcm_res_match  <= '0;
    bcm_res_id     <= '0;
    bcm_res_one_mm <= '0;
    bcm_res_perr   <= 1'b0;
    bcm_res_seq    <= '0;
    bcm_res_key    <= '0;
    csr_tbl_req    <= 1'b0;
    csr_tbl_we     <= 1'b0;
    csr_tbl_sel    <= '0;
    csr_tbl_index  <= '0;
    csr_tbl_wdata  <= '0;
    csr_scrub_tick <= 1'b0;
  endtask

  // scrub steps come as single-cycle ticks at the register block's spacing
  initial begin
    scrub_ticks = 0;
    scrub_busy  = 1'b0;
    forever begin
      @(negedge clk);
      if (scrub_ticks != 0 && !in_reset) begin
        scrub_busy = 1'b1;
        while (scrub_ticks != 0 && !in_reset) begin
          csr_scrub_tick <= 1'b1;
          @(negedge clk);
          csr_scrub_tick <= 1'b0;
          scrub_ticks--;
          repeat (4 * (scrub_interval + 1) - 1) @(negedge clk);
        end
        scrub_busy = 1'b0;
      end
    end
  end

  // records go out at least 4 cycles apart, most of them exactly 4
  task automatic issue_record(input expect_t item, input logic [2*MDK_MATCH_W-1:0] match,
                              input logic [2*MDK_BC_ID_W-1:0] id, input logic [1:0] one_mm,
                              input bit perr);
    longint gap;
    gap = (script_random.range(99) < 60) ? 0 : longint'(script_random.range(12, 1));
    while (cycle - last_issue < 4 + gap) @(negedge clk);
    bcm_res_valid  <= 1'b1;
    bcm_res_match  <= match;
    bcm_res_id     <= id;
    bcm_res_one_mm <= one_mm;
    bcm_res_perr   <= perr;
    bcm_res_seq    <= item.seq;
    bcm_res_key    <= item.half;
    item.issued = cycle;
    last_issue  = cycle;
    expected.push_back(item);
    records++;
    if (frame_pending) begin
      // window read and scrub step in the record's own cycle
      csr_tbl_req    <= 1'b1;
      csr_tbl_we     <= 1'b0;
      csr_tbl_sel    <= MDK_TBL_PAIR;
      csr_tbl_index  <= MDK_BC_BKT_W'(frame_read.bucket);
      csr_scrub_tick <= 1'b1;
    end
    @(negedge clk);
    bcm_res_valid  <= 1'b0;
    bcm_res_match  <= {2 * MDK_MATCH_W{1'bx}};
    bcm_res_id     <= {2 * MDK_BC_ID_W{1'bx}};
    bcm_res_one_mm <= 2'bxx;
    bcm_res_perr   <= 1'bx;
    bcm_res_key    <= {HALVES_W{1'bx}};
    if (frame_pending) begin
      logic [TBL_DATA_W-1:0] rdata;
      bit                    perr;
      csr_tbl_req    <= 1'b0;
      csr_scrub_tick <= 1'b0;
      frame_pending = 1'b0;
      wait_window_ack(script_random, frame_read.bucket, rdata, perr);
      check_window_read(frame_read, rdata, perr);
      frames++;
    end
  endtask

  // result check against the model's expectation
  always @(negedge clk) begin
    if (!in_reset && pair_res_valid) begin
      expect_t item;
      if (expected.size() == 0) $fatal(1, "tb_pair: result with no record in flight");
      item = expected.pop_front();
      results++;
      if (latency < 0) latency = cycle - item.issued;
      if (cycle - item.issued != latency) begin
        $fatal(1, "tb_pair: seq %0d latency %0d, earlier records %0d", item.seq,
               cycle - item.issued, latency);
      end
      if (pair_res_seq !== item.seq || pair_res_key !== item.half) begin
        $fatal(1, "tb_pair: seq %0d came back as seq %0d key %h", item.seq, pair_res_seq,
               pair_res_key);
      end
      if (pair_res_perr !== item.perr || pair_res_ctx !== item.ctx ||
          pair_res_profile !== item.profile) begin
        $fatal(1, "tb_pair: seq %0d ctx %0d profile %0d perr %0b, expected %0d %0d %0b", item.seq,
               pair_res_ctx, pair_res_profile, pair_res_perr, item.ctx, item.profile, item.perr);
      end
      if (item.check_route) begin
        if (pair_res_route !== item.route || pair_res_one_mm !== item.one_mm) begin
          $fatal(1, "tb_pair: seq %0d route %0d one_mm %0b, expected %0d %0b", item.seq,
                 pair_res_route, pair_res_one_mm, item.route, item.one_mm);
        end
        route_counts[item.route]++;
      end
      if (item.perr) quarantined++;
    end
  end

  // reports of records come in record order, choice 0 first, and scrub
  // reports (sequence 0) in scrub order. the two streams may interleave
  always @(negedge clk) begin
    if (!in_reset && pair_err_valid) begin
      report_t want;
      if (pair_err_src !== MDK_ERR_PAIR_TABLE)
        $fatal(1, "tb_pair: report source %0d", pair_err_src);
      if (pair_err_seq == '0) begin
        if (scrub_reports.size() == 0)
          $fatal(1, "tb_pair: unexpected scrub report, index %h", pair_err_index);
        want = scrub_reports.pop_front();
        scrub_seen++;
      end else begin
        if (lookup_reports.size() == 0)
          $fatal(1, "tb_pair: unexpected report, index %h seq %0d", pair_err_index, pair_err_seq);
        want = lookup_reports.pop_front();
        reports_seen++;
      end
      if (pair_err_index !== want.index || pair_err_seq !== want.seq) begin
        $fatal(1, "tb_pair: report index %h seq %0d, expected index %h seq %0d", pair_err_index,
               pair_err_seq, want.index, want.seq);
      end
    end
  end

  // select, index and data stay put until the ack, as the register block
  // holds them, and change afterwards
  task automatic wait_window_ack(input mdk_tb_random stream, input int bucket,
                                 output logic [TBL_DATA_W-1:0] rdata, output bit perr);
    int waited;
    waited = 0;
    while (!pair_tbl_ack) begin
      if (++waited > WINDOW_TIMEOUT) $fatal(1, "tb_pair: no window ack for bucket %0d", bucket);
      @(negedge clk);
    end
    rdata = pair_tbl_rdata;
    perr  = pair_tbl_perr;
    @(negedge clk);
    if (pair_tbl_ack) $fatal(1, "tb_pair: window ack longer than one cycle");
    csr_tbl_sel   <= MDK_TBL_SEL_W'(stream.next());
    csr_tbl_index <= MDK_BC_BKT_W'(stream.next());
    csr_tbl_wdata <= {TBL_DATA_W{1'bx}};
  endtask

  // one window command, as the register block issues it
  task automatic window_access(input mdk_tb_random stream, input bit write, input int bucket,
                               input logic [TBL_DATA_W-1:0] data,
                               output logic [TBL_DATA_W-1:0] rdata, output bit perr);
    csr_tbl_req   <= 1'b1;
    csr_tbl_we    <= write;
    csr_tbl_sel   <= MDK_TBL_PAIR;
    csr_tbl_index <= MDK_BC_BKT_W'(bucket);
    csr_tbl_wdata <= data;
    @(negedge clk);
    csr_tbl_req <= 1'b0;
    wait_window_ack(stream, bucket, rdata, perr);
  endtask

  task automatic check_window_read(input window_read_t item, input logic [TBL_DATA_W-1:0] rdata,
                                   input bit perr);
    if (rdata !== {{(TBL_DATA_W - MDK_PAIR_SLOTS * MDK_CSR_DATA_W) {1'b0}}, item.data} ||
        perr !== item.perr) begin
      $fatal(1, "tb_pair: window read bucket %0d gave %h perr %0b, expected %h %0b", item.bucket,
             rdata, perr, item.data, item.perr);
    end
    window_checks++;
  endtask

  // requests for the barcode tables and the space-saving table must be
  // ignored, so a few are sent between the pair commands
  task automatic foreign_request();
    csr_tbl_req   <= 1'b1;
    csr_tbl_we    <= 1'b0;
    csr_tbl_sel   <= (window_random.range(1) != 0) ? MDK_TBL_SPACE_SAVING : MDK_TBL_BC2B;
    csr_tbl_index <= MDK_BC_BKT_W'(window_random.next());
    @(negedge clk);
    csr_tbl_req <= 1'b0;
    repeat (6) begin
      if (pair_tbl_ack) $fatal(1, "tb_pair: ack for another table");
      @(negedge clk);
    end
  endtask

  // window reads run beside the record stream
  initial begin
    window_read_t                  item;
    logic         [TBL_DATA_W-1:0] rdata;
    bit                            perr;
    window_busy = 1'b0;
    forever begin
      @(negedge clk);
      if (window_reads.size() != 0 && !in_reset) begin
        window_busy = 1'b1;
        item = window_reads.pop_front();
        repeat (window_random.range(3)) @(negedge clk);
        if (window_random.range(7) == 0) foreign_request();
        window_access(window_random, 1'b0, item.bucket, '0, rdata, perr);
        check_window_read(item, rdata, perr);
        window_busy = 1'b0;
      end
    end
  end

  task automatic wait_drained();
    int waited;
    waited = 0;
    while (expected.size() != 0 || window_reads.size() != 0 || window_busy ||
           scrub_ticks != 0 || scrub_busy) begin
      if (++waited > 20000) $fatal(1, "tb_pair: records, window reads or scrub steps stuck");
      @(negedge clk);
    end
    repeat (16) @(negedge clk);
    if (!pair_idle) $fatal(1, "tb_pair: not idle with nothing in flight");
    if (lookup_reports.size() != 0 || scrub_reports.size() != 0) begin
      $fatal(1, "tb_pair: %0d record reports and %0d scrub reports missing, next %h",
             lookup_reports.size(), scrub_reports.size(),
             (lookup_reports.size() != 0) ? lookup_reports[0].index : scrub_reports[0].index);
    end
  endtask

  task automatic wait_sweep();
    int waited;
    waited = 0;
    while (!pair_sweep_done) begin
      if (++waited > MDK_PAIR_BUCKETS + 64) $fatal(1, "tb_pair: sweep did not finish");
      @(negedge clk);
    end
  endtask

  // reset lands while records are in flight. the first window request goes
  // out in the first cycle after reset and must still be answered
  task automatic reset_in_traffic();
    logic [TBL_DATA_W-1:0] rdata;
    bit                    perr;
    repeat (script_random.range(5, 1)) @(negedge clk);
    #2;
    if (expected.size() == 0) $fatal(1, "tb_pair: reset test has no record in flight");
    rst_n <= 1'b0;
    in_reset = 1'b1;
    expected.delete();
    lookup_reports.delete();
    scrub_reports.delete();
    scrub_ticks = 0;
    idle_inputs();
    @(negedge clk);
    if (pair_res_valid || pair_err_valid || pair_tbl_ack || pair_sweep_done || !pair_idle) begin
      $fatal(1, "tb_pair: outputs active in reset");
    end
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    in_reset = 1'b0;
    resets++;
    window_access(script_random, 1'b0, script_random.range(MDK_PAIR_BUCKETS - 1), '0, rdata,
                  perr);
    wait_sweep();
    last_issue = cycle;
  endtask

  // script from the model
  initial begin
    string                            path;
    string                            command;
    int                               file;
    int                               fields;
    int                               bucket;
    int                               bit_index;
    logic         [             31:0] value     [24];
    report_t                          report;
    int                               count;
    logic         [     HALVES_W-1:0] halves;
    logic         [2*MDK_MATCH_W-1:0] match;
    logic         [2*MDK_BC_ID_W-1:0] id;
    logic         [              1:0] one_mm;
    bit                               perr;
    logic         [   TBL_DATA_W-1:0] data;
    logic         [   TBL_DATA_W-1:0] rdata;
    expect_t                          item;
    window_read_t                     read_item;

    cycle          = 0;
    last_issue     = 0;
    reports_seen   = 0;
    scrub_seen     = 0;
    frames         = 0;
    frame_pending  = 1'b0;
    scrub_interval = 0;
    latency        = -1;
    records        = 0;
    results        = 0;
    window_checks  = 0;
    quarantined    = 0;
    resets         = 0;
    route_counts   = '{default: 0};
    in_reset       = 1'b1;
    csr_rs_count      <= '0;
    csr_rs_type       <= '0;
    csr_undet_profile <= '0;
    idle_inputs();
    rst_n <= 1'b0;
    if (!$value$plusargs("script=%s", path)) $fatal(1, "tb_pair: no +script=");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_pair: cannot open %s", path);
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    in_reset = 1'b0;
    wait_sweep();

    forever begin
      fields = $fscanf(file, "%s", command);
      if (fields != 1) $fatal(1, "tb_pair: script ends without E");
      case (command)
        "C": begin
          wait_drained();
          fields = $fscanf(file, "%h %h %h", value[0], value[1], value[2]);
          csr_rs_count      <= value[0][3:0];
          csr_rs_type       <= value[1][RS_TYPE_W-1:0];
          csr_undet_profile <= value[2][MDK_PROFILE_W-1:0];
          repeat (2) @(negedge clk);
        end
        "W": begin
          wait_drained();
          fields = $fscanf(file, "%h", bucket);
          data   = '0;
          for (int slot = 0; slot < MDK_PAIR_SLOTS; slot++) begin
            fields = $fscanf(file, "%h", value[slot]);
            data[32*slot+:32] = value[slot];
          end
          window_access(script_random, 1'b1, bucket, data, rdata, perr);
        end
        "R": begin
          fields = $fscanf(file, "%h", bucket);
          read_item.bucket = bucket;
          for (int slot = 0; slot < MDK_PAIR_SLOTS; slot++) begin
            fields = $fscanf(file, "%h", value[slot]);
            read_item.data[32*slot+:32] = value[slot];
          end
          fields = $fscanf(file, "%h", value[0]);
          read_item.perr = value[0][0];
          window_reads.push_back(read_item);
        end
        "F": begin
          wait_drained();
          fields = $fscanf(file, "%h %h", bucket, bit_index);
          u_dut.u_ram.flip_bit(bucket, bit_index);
        end
        "T": begin
          fields = $fscanf(file, "%h %h %h", value[0], value[1], count);
          for (int number = 0; number < count; number++) begin
            fields = $fscanf(file, "%h", value[2]);
            report.index = value[2][MDK_ERR_INDEX_W-1:0];
            report.seq = '0;
            scrub_reports.push_back(report);
          end
          scrub_interval = int'(value[1]);
          scrub_ticks = int'(value[0]);
        end
        "M": begin
          wait_drained();
          fields = $fscanf(file, "%h", bucket);
          frame_read.bucket = bucket;
          for (int slot = 0; slot < MDK_PAIR_SLOTS; slot++) begin
            fields = $fscanf(file, "%h", value[slot]);
            frame_read.data[32*slot+:32] = value[slot];
          end
          fields = $fscanf(file, "%h %h", value[0], count);
          frame_read.perr = value[0][0];
          for (int number = 0; number < count; number++) begin
            fields = $fscanf(file, "%h", value[2]);
            report.index = value[2][MDK_ERR_INDEX_W-1:0];
            report.seq = '0;
            scrub_reports.push_back(report);
          end
          frame_pending = 1'b1;
        end
        "P": begin
          for (int field = 0; field < 8; field++) fields = $fscanf(file, "%h", value[field]);
          fields = $fscanf(file, "%h", halves);
          for (int field = 8; field < 15; field++) fields = $fscanf(file, "%h", value[field]);
          for (int read = 0; read < 2; read++) begin
            match[MDK_MATCH_W*read+:MDK_MATCH_W] = value[read][MDK_MATCH_W-1:0];
            id[MDK_BC_ID_W*read+:MDK_BC_ID_W]    = value[2+read][MDK_BC_ID_W-1:0];
            one_mm[read]                         = value[4+read][0];
          end
          perr             = value[6][0];
          item.seq         = value[7][MDK_SEQ_W-1:0];
          item.half        = halves;
          item.check_route = value[8][0];
          item.ctx         = value[9][MDK_CTX_W-1:0];
          item.profile     = value[10][MDK_PROFILE_W-1:0];
          item.route       = value[11][MDK_ROUTE_W-1:0];
          item.one_mm      = value[12][0];
          item.perr        = value[13][0];
          count            = int'(value[14]);
          for (int number = 0; number < count; number++) begin
            fields = $fscanf(file, "%h", value[0]);
            report.index = value[0][MDK_ERR_INDEX_W-1:0];
            report.seq = item.seq;
            lookup_reports.push_back(report);
          end
          issue_record(item, match, id, one_mm, perr);
        end
        "S": wait_drained();
        "Z": reset_in_traffic();
        "E": begin
          wait_drained();
          $display("tb_pair: %0d records, %0d results, latency %0d, %0d window reads checked",
                   records, results, latency, window_checks);
          $display("tb_pair: routes sample %0d no match %0d ambiguous %0d unknown pair %0d",
                   route_counts[MDK_ROUTE_SAMPLE], route_counts[MDK_ROUTE_NO_MATCH],
                   route_counts[MDK_ROUTE_AMBIGUOUS], route_counts[MDK_ROUTE_UNKNOWN_PAIR]);
          $display("tb_pair: %0d quarantined, %0d resets", quarantined, resets);
          $display("tb_pair: %0d record reports, %0d scrub reports, %0d shared frames",
                   reports_seen, scrub_seen, frames);
          if (window_checks == 0 || reports_seen == 0 || scrub_seen == 0 || frames == 0 ||
              resets == 0 || quarantined == 0 ||
              route_counts[MDK_ROUTE_SAMPLE] == 0 || route_counts[MDK_ROUTE_UNKNOWN_PAIR] == 0 ||
              route_counts[MDK_ROUTE_AMBIGUOUS] == 0 || route_counts[MDK_ROUTE_NO_MATCH] == 0) begin
            $fatal(1, "tb_pair: a case class was never exercised");
          end
          $display("TEST PASSED");
          $finish;
        end
        // a window write and a scrub step of its bucket in one cycle. the
        // step reports the bucket only if it read it before the write
        "X": begin
          int reports_before;
          wait_drained();
          fields = $fscanf(file, "%h", bucket);
          data   = '0;
          for (int slot = 0; slot < MDK_PAIR_SLOTS; slot++) begin
            fields = $fscanf(file, "%h", value[slot]);
            data[32*slot+:32] = value[slot];
          end
          fields = $fscanf(file, "%h", value[0]);
          report.index = value[0][MDK_ERR_INDEX_W-1:0];
          report.seq = '0;
          scrub_reports.push_back(report);
          reports_before = scrub_seen;
          csr_tbl_req    <= 1'b1;
          csr_tbl_we     <= 1'b1;
          csr_tbl_sel    <= MDK_TBL_PAIR;
          csr_tbl_index  <= MDK_BC_BKT_W'(bucket);
          csr_tbl_wdata  <= data;
          csr_scrub_tick <= 1'b1;
          @(negedge clk);
          csr_tbl_req    <= 1'b0;
          csr_scrub_tick <= 1'b0;
          wait_window_ack(script_random, bucket, rdata, perr);
          repeat (40) @(negedge clk);
          if (scrub_seen - reports_before == 1) begin
            $display("tb_pair: bucket %0d written in its scrub step's cycle, old checked", bucket);
          end else if (scrub_seen == reports_before && scrub_reports.size() == 1) begin
            scrub_reports.delete();
            $display("tb_pair: bucket %0d written in its scrub step's cycle, new checked", bucket);
          end else begin
            $fatal(1, "tb_pair: %0d scrub reports for a window write in the step's cycle",
                   scrub_seen - reports_before);
          end
        end
        default: $fatal(1, "tb_pair: unknown script command %s", command);
      endcase
    end
  end

endmodule
