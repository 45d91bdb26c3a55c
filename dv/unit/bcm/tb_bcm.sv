module tb_bcm;

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"

  localparam integer RS_TYPE_W = MDK_SEGS * MDK_SEG_TYPE_W;
  localparam integer HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam integer HALVES_NC_W = MDK_BC_TABLES * MDK_HALF_MAX;
  localparam integer TBL_DATA_W = MDK_TBL_WORDS * MDK_CSR_DATA_W;
  localparam longint WATCHDOG = 2000000;
  localparam integer WINDOW_TIMEOUT = 40;

  typedef struct {
    logic [HALVES_W-1:0]      half;
    logic [MDK_SEQ_W-1:0]     seq;
    bit                       check_match;
    logic [2*MDK_MATCH_W-1:0] match;
    logic [2*MDK_BC_ID_W-1:0] id;
    logic [1:0]               one_mm;
    bit                       perr;
    longint                   issued;
  } expect_t;

  typedef struct {
    logic [MDK_ERR_INDEX_W-1:0] index;
    logic [MDK_SEQ_W-1:0]       seq;
  } report_t;

  typedef struct {
    int                                     table_sel;
    int                                     bucket;
    logic [MDK_BC_SLOTS*MDK_CSR_DATA_W-1:0] data;
    bit                                     perr;
  } window_read_t;

  reg                        clk;
  reg                        rst_n;
  reg  [                3:0] csr_rs_count;
  reg  [      RS_TYPE_W-1:0] csr_rs_type;
  reg                        csr_scrub_tick;
  reg                        csr_tbl_req;
  reg                        csr_tbl_we;
  reg  [  MDK_TBL_SEL_W-1:0] csr_tbl_sel;
  reg  [   MDK_BC_BKT_W-1:0] csr_tbl_index;
  reg  [     TBL_DATA_W-1:0] csr_tbl_wdata;
  wire                       bcm_tbl_ack;
  wire [     TBL_DATA_W-1:0] bcm_tbl_rdata;
  wire                       bcm_tbl_perr;
  reg                        prs_idx_valid;
  reg  [       HALVES_W-1:0] prs_idx_half;
  reg  [    HALVES_NC_W-1:0] prs_idx_no_call;
  reg  [      MDK_SEQ_W-1:0] prs_idx_seq;
  reg                        prs_idx_perr;
  wire                       bcm_res_valid;
  wire [  2*MDK_MATCH_W-1:0] bcm_res_match;
  wire [  2*MDK_BC_ID_W-1:0] bcm_res_id;
  wire [                1:0] bcm_res_one_mm;
  wire                       bcm_res_perr;
  wire [      MDK_SEQ_W-1:0] bcm_res_seq;
  wire [       HALVES_W-1:0] bcm_res_key;
  wire                       bcm_err_valid;
  wire [  MDK_ERR_SRC_W-1:0] bcm_err_src;
  wire [MDK_ERR_INDEX_W-1:0] bcm_err_index;
  wire [      MDK_SEQ_W-1:0] bcm_err_seq;
  wire [                2:0] bcm_err_dropped;
  wire                       bcm_idle;
  wire                       bcm_sweep_done;

  mdk_bcm u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_rs_count   (csr_rs_count),
      .csr_rs_type    (csr_rs_type),
      .csr_scrub_tick (csr_scrub_tick),
      .csr_tbl_req    (csr_tbl_req),
      .csr_tbl_we     (csr_tbl_we),
      .csr_tbl_sel    (csr_tbl_sel),
      .csr_tbl_index  (csr_tbl_index),
      .csr_tbl_wdata  (csr_tbl_wdata),
      .bcm_tbl_ack    (bcm_tbl_ack),
      .bcm_tbl_rdata  (bcm_tbl_rdata),
      .bcm_tbl_perr   (bcm_tbl_perr),
      .prs_idx_valid  (prs_idx_valid),
      .prs_idx_half   (prs_idx_half),
      .prs_idx_no_call(prs_idx_no_call),
      .prs_idx_seq    (prs_idx_seq),
      .prs_idx_perr   (prs_idx_perr),
      .bcm_res_valid  (bcm_res_valid),
      .bcm_res_match  (bcm_res_match),
      .bcm_res_id     (bcm_res_id),
      .bcm_res_one_mm (bcm_res_one_mm),
      .bcm_res_perr   (bcm_res_perr),
      .bcm_res_seq    (bcm_res_seq),
      .bcm_res_key    (bcm_res_key),
      .bcm_err_valid  (bcm_err_valid),
      .bcm_err_src    (bcm_err_src),
      .bcm_err_index  (bcm_err_index),
      .bcm_err_seq    (bcm_err_seq),
      .bcm_err_dropped(bcm_err_dropped),
      .bcm_idle       (bcm_idle),
      .bcm_sweep_done (bcm_sweep_done)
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
  int           drops_seen;
  int           drops_marked;
  bit           next_close;
  int           scrub_seen;
  int           frames;
  bit           in_reset;
  longint       cycle;
  longint       last_issue;
  longint       latency;
  int           records;
  int           results;
  int           window_checks;
  int           match_counts   [4];
  int           resets;

  `include "mdk_tb_random.svh"

  mdk_tb_random script_random = new("script");
  mdk_tb_random window_random = new("window");

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_bcm: watchdog expired at cycle %0d", cycle);
  end

  task automatic idle_inputs();
    prs_idx_valid   <= 1'b0;
    prs_idx_half    <= '0;
    prs_idx_no_call <= '0;
    prs_idx_seq     <= '0;
    prs_idx_perr    <= 1'b0;
    csr_tbl_req     <= 1'b0;
    csr_tbl_we      <= 1'b0;
    csr_tbl_sel     <= '0;
    csr_tbl_index   <= '0;
    csr_tbl_wdata   <= '0;
    csr_scrub_tick  <= 1'b0;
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
  task automatic issue_lookup(input expect_t item, input logic [HALVES_NC_W-1:0] nc,
                              input bit idx_perr);
    longint gap;
    gap = (script_random.range(99) < 60 || next_close) ? 0 : longint'(script_random.range(12, 1));
    next_close = 1'b0;
    while (cycle - last_issue < 4 + gap) @(negedge clk);
    prs_idx_valid   <= 1'b1;
    prs_idx_half    <= item.half;
    prs_idx_no_call <= nc;
    prs_idx_seq     <= item.seq;
    prs_idx_perr    <= idx_perr;
    item.issued = cycle;
    last_issue  = cycle;
    expected.push_back(item);
    records++;
    if (frame_pending) begin
      // window read and scrub step in the record's own cycle
      csr_tbl_req    <= 1'b1;
      csr_tbl_we     <= 1'b0;
      csr_tbl_sel    <= MDK_TBL_SEL_W'(frame_read.table_sel);
      csr_tbl_index  <= MDK_BC_BKT_W'(frame_read.bucket);
      csr_scrub_tick <= 1'b1;
    end
    @(negedge clk);
    prs_idx_valid   <= 1'b0;
    prs_idx_half    <= {HALVES_W{1'bx}};
    prs_idx_no_call <= {HALVES_NC_W{1'bx}};
    prs_idx_perr    <= 1'bx;
    if (frame_pending) begin
      logic [TBL_DATA_W-1:0] rdata;
      bit                    perr;
      csr_tbl_req    <= 1'b0;
      csr_scrub_tick <= 1'b0;
      frame_pending = 1'b0;
      wait_window_ack(script_random, frame_read.table_sel, frame_read.bucket, rdata, perr);
      check_window_read(frame_read, rdata, perr);
      frames++;
    end
  endtask

  // result check against the model's expectation
  always @(negedge clk) begin
    if (!in_reset && bcm_res_valid) begin
      expect_t item;
      if (expected.size() == 0) $fatal(1, "tb_bcm: result with no record in flight");
      item = expected.pop_front();
      results++;
      if (latency < 0) latency = cycle - item.issued;
      if (cycle - item.issued != latency) begin
        $fatal(1, "tb_bcm: seq %0d latency %0d, earlier records %0d", item.seq,
               cycle - item.issued, latency);
      end
      if (bcm_res_seq !== item.seq || bcm_res_key !== item.half) begin
        $fatal(1, "tb_bcm: seq %0d came back as seq %0d key %h", item.seq, bcm_res_seq,
               bcm_res_key);
      end
      if (bcm_res_perr !== item.perr) begin
        $fatal(1, "tb_bcm: seq %0d perr %0b, expected %0b", item.seq, bcm_res_perr, item.perr);
      end
      if (item.check_match) begin
        if (bcm_res_match !== item.match || bcm_res_id !== item.id ||
            bcm_res_one_mm !== item.one_mm) begin
          $fatal(1, "tb_bcm: seq %0d match %h id %h mm %b, expected match %h id %h mm %b", item.seq,
                 bcm_res_match, bcm_res_id, bcm_res_one_mm, item.match, item.id, item.one_mm);
        end
        for (int read = 0; read < 2; read++) match_counts[item.match[2*read+:2]]++;
      end
    end
  end

  // reports of records come in record order, each record's in table order,
  // and scrub reports (sequence 0) in scrub order. the two streams may
  // interleave
  always @(negedge clk) begin
    if (!in_reset && bcm_err_valid) begin
      report_t want;
      if (bcm_err_src !== MDK_ERR_BC_TABLE) $fatal(1, "tb_bcm: report source %0d", bcm_err_src);
      if (bcm_err_seq == '0) begin
        if (scrub_reports.size() == 0)
          $fatal(1, "tb_bcm: unexpected scrub report, index %h", bcm_err_index);
        want = scrub_reports.pop_front();
        scrub_seen++;
      end else begin
        if (lookup_reports.size() == 0)
          $fatal(1, "tb_bcm: unexpected report, index %h seq %0d", bcm_err_index, bcm_err_seq);
        want = lookup_reports.pop_front();
        reports_seen++;
      end
      if (bcm_err_index !== want.index || bcm_err_seq !== want.seq) begin
        $fatal(1, "tb_bcm: report index %h seq %0d, expected index %h seq %0d", bcm_err_index,
               bcm_err_seq, want.index, want.seq);
      end
    end

    // dropped reports are the unsent rest of the record just reported, so
    // every failing read is either reported or counted
    if (!in_reset && bcm_err_dropped != 0) begin
      if (!bcm_err_valid || bcm_err_seq == '0)
        $fatal(1, "tb_bcm: %0d reports dropped without a record report", bcm_err_dropped);
      for (int drop = 0; drop < int'(bcm_err_dropped); drop++) begin
        if (lookup_reports.size() == 0 || lookup_reports[0].seq !== bcm_err_seq)
          $fatal(
              1,
              "tb_bcm: %0d reports of seq %0d dropped, fewer were waiting",
              bcm_err_dropped,
              bcm_err_seq
          );
        void'(lookup_reports.pop_front());
        drops_seen++;
      end
    end
  end

  // select, index and data stay put until the ack, as the register block
  // holds them, and change afterwards
  task automatic wait_window_ack(input mdk_tb_random stream, input int table_sel, input int bucket,
                                 output logic [TBL_DATA_W-1:0] rdata, output bit perr);
    int waited;
    waited = 0;
    while (!bcm_tbl_ack) begin
      if (++waited > WINDOW_TIMEOUT)
        $fatal(1, "tb_bcm: no window ack for table %0d bucket %0d", table_sel, bucket);
      @(negedge clk);
    end
    rdata = bcm_tbl_rdata;
    perr  = bcm_tbl_perr;
    @(negedge clk);
    if (bcm_tbl_ack) $fatal(1, "tb_bcm: window ack longer than one cycle");
    csr_tbl_sel   <= MDK_TBL_SEL_W'(stream.next());
    csr_tbl_index <= MDK_BC_BKT_W'(stream.next());
    csr_tbl_wdata <= {TBL_DATA_W{1'bx}};
  endtask

  // one window command, as the register block issues it
  task automatic window_access(input mdk_tb_random stream, input bit write, input int table_sel,
                               input int bucket,
                               input logic [TBL_DATA_W-1:0] data,
                               output logic [TBL_DATA_W-1:0] rdata, output bit perr);
    csr_tbl_req   <= 1'b1;
    csr_tbl_we    <= write;
    csr_tbl_sel   <= MDK_TBL_SEL_W'(table_sel);
    csr_tbl_index <= MDK_BC_BKT_W'(bucket);
    csr_tbl_wdata <= data;
    @(negedge clk);
    csr_tbl_req <= 1'b0;
    wait_window_ack(stream, table_sel, bucket, rdata, perr);
  endtask

  task automatic check_window_read(input window_read_t item, input logic [TBL_DATA_W-1:0] rdata,
                                   input bit perr);
    if (rdata !== {{(TBL_DATA_W - MDK_BC_SLOTS * MDK_CSR_DATA_W) {1'b0}}, item.data} ||
        perr !== item.perr) begin
      $fatal(1, "tb_bcm: window read table %0d bucket %0d gave %h perr %0b, expected %h %0b",
             item.table_sel, item.bucket, rdata, perr, item.data, item.perr);
    end
    window_checks++;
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
        window_access(window_random, 1'b0, item.table_sel, item.bucket, '0, rdata, perr);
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
      if (++waited > 20000) $fatal(1, "tb_bcm: records, window reads or scrub steps stuck");
      @(negedge clk);
    end
    repeat (16) @(negedge clk);
    if (!bcm_idle) $fatal(1, "tb_bcm: not idle with nothing in flight");
    if (lookup_reports.size() != 0 || scrub_reports.size() != 0) begin
      $fatal(1, "tb_bcm: %0d record reports and %0d scrub reports missing, next %h",
             lookup_reports.size(), scrub_reports.size(),
             (lookup_reports.size() != 0) ? lookup_reports[0].index : scrub_reports[0].index);
    end
  endtask

  task automatic wait_sweep();
    int waited;
    waited = 0;
    while (!bcm_sweep_done) begin
      if (++waited > MDK_BC_BUCKETS + 64) $fatal(1, "tb_bcm: sweep did not finish");
      @(negedge clk);
    end
  endtask

  task automatic flip(input int table_sel, input int bucket, input int bit_index);
    case (table_sel)
      0: u_dut.gen_table[0].u_table.u_ram.flip_bit(bucket, bit_index);
      1: u_dut.gen_table[1].u_table.u_ram.flip_bit(bucket, bit_index);
      2: u_dut.gen_table[2].u_table.u_ram.flip_bit(bucket, bit_index);
      default: u_dut.gen_table[3].u_table.u_ram.flip_bit(bucket, bit_index);
    endcase
  endtask

  // reset lands while records are in flight. the first window request goes
  // out in the first cycle after reset and must still be answered
  task automatic reset_in_traffic();
    logic [TBL_DATA_W-1:0] rdata;
    bit                    perr;
    repeat (script_random.range(4, 1)) @(negedge clk);
    #2;
    if (expected.size() == 0) $fatal(1, "tb_bcm: reset test has no record in flight");
    rst_n <= 1'b0;
    in_reset = 1'b1;
    expected.delete();
    lookup_reports.delete();
    scrub_ticks = 0;
    scrub_reports.delete();
    idle_inputs();
    @(negedge clk);
    if (bcm_res_valid || bcm_err_valid || bcm_tbl_ack || bcm_sweep_done || !bcm_idle) begin
      $fatal(1, "tb_bcm: outputs active in reset");
    end
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    in_reset = 1'b0;
    resets++;
    window_access(script_random, 1'b0, script_random.range(3),
                  script_random.range(MDK_BC_BUCKETS - 1), '0, rdata, perr);
    wait_sweep();
    last_issue = cycle;
  endtask

  // script from the model
  initial begin
    string                          path;
    string                          command;
    int                             file;
    int                             fields;
    int                             table_sel;
    int                             bucket;
    int                             bit_index;
    logic         [           31:0] words     [ 4];
    logic         [HALVES_NC_W-1:0] nc;
    logic         [           31:0] value     [20];
    report_t                        report;
    int                             count;
    logic         [ TBL_DATA_W-1:0] data;
    logic         [ TBL_DATA_W-1:0] rdata;
    bit                             perr;
    expect_t                        item;
    window_read_t                   read_item;

    cycle          = 0;
    last_issue     = 0;
    reports_seen   = 0;
    drops_seen     = 0;
    drops_marked   = 0;
    next_close     = 1'b0;
    scrub_seen     = 0;
    frames         = 0;
    frame_pending  = 1'b0;
    scrub_interval = 0;
    latency        = -1;
    records        = 0;
    results        = 0;
    window_checks  = 0;
    resets         = 0;
    match_counts   = '{default: 0};
    in_reset       = 1'b1;
    csr_rs_count <= '0;
    csr_rs_type  <= '0;
    idle_inputs();
    rst_n <= 1'b0;
    if (!$value$plusargs("script=%s", path)) $fatal(1, "tb_bcm: no +script=");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_bcm: cannot open %s", path);
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    in_reset = 1'b0;
    wait_sweep();

    forever begin
      fields = $fscanf(file, "%s", command);
      if (fields != 1) $fatal(1, "tb_bcm: script ends without E");
      case (command)
        "C": begin
          wait_drained();
          fields = $fscanf(file, "%h %h", value[0], value[1]);
          csr_rs_count <= value[0][3:0];
          csr_rs_type  <= value[1][RS_TYPE_W-1:0];
          repeat (2) @(negedge clk);
        end
        "W": begin
          wait_drained();
          fields = $fscanf(file, "%h %h %h %h %h %h", table_sel, bucket, words[0], words[1],
                           words[2], words[3]);
          data = '0;
          for (int slot = 0; slot < 4; slot++) data[32*slot+:32] = words[slot];
          window_access(script_random, 1'b1, table_sel, bucket, data, rdata, perr);
        end
        "R": begin
          fields = $fscanf(
              file,
              "%h %h %h %h %h %h %h",
              table_sel,
              bucket,
              words[0],
              words[1],
              words[2],
              words[3],
              value[0]
          );
          read_item.table_sel = table_sel;
          read_item.bucket = bucket;
          for (int slot = 0; slot < 4; slot++) read_item.data[32*slot+:32] = words[slot];
          read_item.perr = value[0][0];
          window_reads.push_back(read_item);
        end
        "F": begin
          wait_drained();
          fields = $fscanf(file, "%h %h %h", table_sel, bucket, bit_index);
          flip(table_sel, bucket, bit_index);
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
          fields = $fscanf(
              file,
              "%h %h %h %h %h %h %h %h",
              table_sel,
              bucket,
              words[0],
              words[1],
              words[2],
              words[3],
              value[0],
              count
          );
          frame_read.table_sel = table_sel;
          frame_read.bucket = bucket;
          for (int slot = 0; slot < 4; slot++) frame_read.data[32*slot+:32] = words[slot];
          frame_read.perr = value[0][0];
          for (int number = 0; number < count; number++) begin
            fields = $fscanf(file, "%h", value[2]);
            report.index = value[2][MDK_ERR_INDEX_W-1:0];
            report.seq = '0;
            scrub_reports.push_back(report);
          end
          frame_pending = 1'b1;
        end
        "L": begin
          for (int field = 0; field < 19; field++) fields = $fscanf(file, "%h", value[field]);
          for (int tbl = 0; tbl < 4; tbl++) begin
            item.half[MDK_HALF_KEY_W*tbl+:MDK_HALF_KEY_W] = value[tbl][MDK_HALF_KEY_W-1:0];
            nc[MDK_HALF_MAX*tbl+:MDK_HALF_MAX] = value[4+tbl][MDK_HALF_MAX-1:0];
          end
          perr             = value[8][0];
          item.seq         = value[9][MDK_SEQ_W-1:0];
          item.check_match = value[10][0];
          for (int read = 0; read < 2; read++) begin
            item.match[MDK_MATCH_W*read+:MDK_MATCH_W] = value[11+read][MDK_MATCH_W-1:0];
            item.id[MDK_BC_ID_W*read+:MDK_BC_ID_W]    = value[13+read][MDK_BC_ID_W-1:0];
            item.one_mm[read]                         = value[15+read][0];
          end
          item.perr = value[17][0];
          count = int'(value[18]);
          for (int number = 0; number < count; number++) begin
            fields = $fscanf(file, "%h", value[0]);
            report.index = value[0][MDK_ERR_INDEX_W-1:0];
            report.seq = item.seq;
            lookup_reports.push_back(report);
          end
          issue_lookup(item, nc, perr);
        end
        "S": wait_drained();
        "P": next_close = 1'b1;
        "D": begin
          wait_drained();
          if (drops_seen == drops_marked) $fatal(1, "tb_bcm: no report was dropped");
          drops_marked = drops_seen;
        end
        "Z": reset_in_traffic();
        "E": begin
          wait_drained();
          $display("tb_bcm: %0d records, %0d results, latency %0d, %0d window reads checked",
                   records, results, latency, window_checks);
          $display("tb_bcm: match_counts none %0d one %0d ambiguous %0d unused %0d, %0d resets",
                   match_counts[0], match_counts[1], match_counts[2], match_counts[3], resets);
          $display("tb_bcm: %0d record reports, %0d dropped, %0d scrub reports, %0d shared frames",
                   reports_seen, drops_seen, scrub_seen, frames);
          if (results == 0 || window_checks == 0 || reports_seen == 0 || scrub_seen == 0 ||
              frames == 0 || resets == 0 || match_counts[1] == 0 || match_counts[2] == 0) begin
            $fatal(1, "tb_bcm: a case class was never exercised");
          end
          $display("TEST PASSED");
          $finish;
        end
        // a window write and a scrub step of its bucket in one cycle. the
        // step reports the bucket only if it read it before the write
        "X": begin
          int reports_before;
          fields = $fscanf(
              file,
              "%h %h %h %h %h %h %h",
              table_sel,
              bucket,
              words[0],
              words[1],
              words[2],
              words[3],
              count
          );
          wait_drained();
          for (int number = 0; number < count; number++) begin
            fields = $fscanf(file, "%h", value[2]);
            report.index = value[2][MDK_ERR_INDEX_W-1:0];
            report.seq = '0;
            scrub_reports.push_back(report);
          end
          fields = $fscanf(file, "%h", value[2]);
          report.index = value[2][MDK_ERR_INDEX_W-1:0];
          scrub_reports.push_back(report);
          reports_before = scrub_seen;
          data = '0;
          for (int slot = 0; slot < 4; slot++) data[32*slot+:32] = words[slot];
          csr_tbl_req    <= 1'b1;
          csr_tbl_we     <= 1'b1;
          csr_tbl_sel    <= MDK_TBL_SEL_W'(table_sel);
          csr_tbl_index  <= MDK_BC_BKT_W'(bucket);
          csr_tbl_wdata  <= data;
          csr_scrub_tick <= 1'b1;
          @(negedge clk);
          csr_tbl_req    <= 1'b0;
          csr_scrub_tick <= 1'b0;
          wait_window_ack(script_random, table_sel, bucket, rdata, perr);
          repeat (40) @(negedge clk);
          if (scrub_seen - reports_before == count + 1) begin
            $display("tb_bcm: table %0d bucket %0d written in its scrub step's cycle, old checked",
                     table_sel, bucket);
          end else if (scrub_seen - reports_before == count && scrub_reports.size() == 1) begin
            scrub_reports.delete();
            $display("tb_bcm: table %0d bucket %0d written in its scrub step's cycle, new checked",
                     table_sel, bucket);
          end else begin
            $fatal(1, "tb_bcm: %0d scrub reports for a window write in the step's cycle, %0d due",
                   scrub_seen - reports_before, count);
          end
        end
        default: $fatal(1, "tb_bcm: unknown script command %s", command);
      endcase
    end
  end

endmodule
