`timescale 1ns / 1ps

module tb_ing;

`ifdef MDK_REDUCED
  localparam int ROWS = 64;
`else
  localparam int ROWS = 256;
`endif
  localparam int INFLIGHT = 16;
  localparam int WATCHDOG = 400000;
  localparam logic [7:0] MAGIC = 8'h4d;
  localparam logic [7:0] VERSION = 8'h01;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // stream and configuration
  logic         s_axis_tvalid = 1'b0;
  logic         s_axis_tready;
  logic [255:0] s_axis_tdata = '0;
  logic [ 31:0] s_axis_tkeep = '0;
  logic         s_axis_tlast = 1'b0;
  logic         csr_run = 1'b0;
  logic         csr_sweeps_done = 1'b0;
  logic [  9:0] csr_rs_bases = 10'd322;

  // beats between the units
  logic         rbuf_in_ready;
  logic         ing_beat_valid;
  logic [287:0] ing_beat_data;
  logic         ing_beat_sop;
  logic         ing_beat_eop;
  logic [  4:0] ing_beat_num;
  logic         ing_rec_abort;
  logic [ 15:0] ing_rec_seq;
  logic         ing_rec_in;
  logic         ing_rec_malformed;
  logic         ing_idle;

  // read pass
  logic         act_rd_start = 1'b0;
  logic         rbuf_hd_valid;
  logic [  5:0] rbuf_hd_beats;
  logic         rbuf_rd_valid;
  logic [287:0] rbuf_rd_data;
  logic         rbuf_rd_sop;
  logic         rbuf_rd_eop;
  logic [  4:0] rbuf_rd_num;
  logic         rbuf_err_valid;
  logic [  3:0] rbuf_err_src;
  logic [ 15:0] rbuf_err_index;
  logic [ 15:0] rbuf_err_seq;
  logic         rbuf_idle;

  mdk_ing u_ing (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tkeep     (s_axis_tkeep),
      .s_axis_tlast     (s_axis_tlast),
      .csr_run          (csr_run),
      .csr_sweeps_done  (csr_sweeps_done),
      .csr_rs_bases     (csr_rs_bases),
      .rbuf_in_ready    (rbuf_in_ready),
      .ing_beat_valid   (ing_beat_valid),
      .ing_beat_data    (ing_beat_data),
      .ing_beat_sop     (ing_beat_sop),
      .ing_beat_eop     (ing_beat_eop),
      .ing_beat_num     (ing_beat_num),
      .ing_rec_abort    (ing_rec_abort),
      .ing_rec_seq      (ing_rec_seq),
      .ing_rec_in       (ing_rec_in),
      .ing_rec_malformed(ing_rec_malformed),
      .ing_idle         (ing_idle)
  );

  mdk_rbuf u_rbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .ing_beat_valid(ing_beat_valid),
      .ing_beat_data (ing_beat_data),
      .ing_beat_sop  (ing_beat_sop),
      .ing_beat_eop  (ing_beat_eop),
      .ing_rec_abort (ing_rec_abort),
      .ing_rec_seq   (ing_rec_seq),
      .rbuf_in_ready (rbuf_in_ready),
      .act_rd_start  (act_rd_start),
      .rbuf_hd_valid (rbuf_hd_valid),
      .rbuf_hd_beats (rbuf_hd_beats),
      .rbuf_rd_valid (rbuf_rd_valid),
      .rbuf_rd_data  (rbuf_rd_data),
      .rbuf_rd_sop   (rbuf_rd_sop),
      .rbuf_rd_eop   (rbuf_rd_eop),
      .rbuf_rd_num   (rbuf_rd_num),
      .rbuf_err_valid(rbuf_err_valid),
      .rbuf_err_src  (rbuf_err_src),
      .rbuf_err_index(rbuf_err_index),
      .rbuf_err_seq  (rbuf_err_seq),
      .rbuf_idle     (rbuf_idle)
  );

  // stream source queue
  logic   [255:0] src_data            [$];
  logic   [ 31:0] src_keep            [$];
  bit             src_last            [$];
  int             src_valid_pct = 100;

  // reference model state
  bit             exp_group_bad       [$];
  bit             exp_group_abort     [$];
  int             exp_group_seq       [$];
  logic   [287:0] exp_beat            [$];
  bit             exp_beat_flip       [$];
  int             exp_rec_len         [$];
  int             exp_rec_seq         [$];
  int             exp_rec_row         [$];
  int             model_good_seq;
  int             model_row;

  // scoreboard counters
  longint         cycle;
  int             checks;
  int             groups_sent;
  int             groups_bad;
  int             records_read;
  int             aborts_seen;
  int             errors_seen;
  int             beats_accepted;

  // read-side driver
  bit             act_hold = 1'b0;
  int             act_start_pct = 100;
  longint         act_busy_until;
  int             act_started;

  // error expected from an injected upset
  bit             err_due;
  int             err_due_row;
  int             err_due_seq;

  `include "mdk_tb_random.svh"

  mdk_tb_random main_random = new("main");
  mdk_tb_random source_random = new("source");
  mdk_tb_random reader_random = new("reader");

  task automatic fail(input string what);
    $fatal(1, "tb_ing: FAIL at cycle %0d: %s", cycle, what);
  endtask

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) fail(what);
  endtask

  // model
  function automatic logic [287:0] with_parity(input logic [255:0] data);
    logic [287:0] beat;
    for (int lane = 0; lane < 32; lane++) begin
      beat[9*lane+:9] = {~^data[8*lane+:8], data[8*lane+:8]};
    end
    return beat;
  endfunction

  function automatic int beats_for(input int bases);
    return 1 + (bases + 31) / 32;
  endfunction

  // expected results of one tlast group
  task automatic model_group(input logic [255:0] data[$], input logic [31:0] keep[$]);
    int count;
    int expect_beats;
    bit header_ok;
    bit good;
    int first_bad;
    count = data.size();
    expect_beats = beats_for(int'(csr_rs_bases));
    header_ok    = data[0][7:0] == MAGIC && data[0][15:8] == VERSION &&
        data[0][31:16] == 16'(csr_rs_bases) && expect_beats >= 4 && expect_beats <= 32;
    first_bad = -1;
    for (int beat = 0; beat < count; beat++) begin
      bit bad;
      bad = (beat == 0 && !header_ok) || keep[beat] != '1 ||
          (beat == count - 1 && beat != expect_beats - 1) ||
          (beat == expect_beats - 1 && beat != count - 1);
      if (bad && first_bad < 0) first_bad = beat;
    end
    good = first_bad < 0;
    exp_group_bad.push_back(!good);
    exp_group_abort.push_back(!good && first_bad > 0);
    exp_group_seq.push_back(model_good_seq);
    groups_sent++;
    if (!good) groups_bad++;
    if (good) begin
      for (int beat = 0; beat < count; beat++) begin
        exp_beat.push_back(with_parity(data[beat]));
        exp_beat_flip.push_back(1'b0);
      end
      exp_rec_len.push_back(count);
      exp_rec_seq.push_back(model_good_seq);
      exp_rec_row.push_back(model_row);
      model_good_seq = (model_good_seq + 1) % 65536;
      model_row      = (model_row + count) % ROWS;
    end
  endtask

  // record kinds: 0 good, 1 bad magic, 2 bad version, 3 bad base count,
  // 4 keep hole, 5 early tlast, 6 late tlast, 7 keep hole and late tlast
  task automatic send_record(input int kind);
    logic [255:0] data  [$];
    logic [ 31:0] keep  [$];
    int           bases;
    int           count;
    int           hole;
    bases = int'(csr_rs_bases);
    count = beats_for(bases);
    if (kind == 5) count = (count > 1) ? main_random.range(count - 1, 1) : 1;
    if (kind == 6 || kind == 7) count = count + main_random.range(5, 1);
    hole = main_random.range(count - 1, 0);
    for (int beat = 0; beat < count; beat++) begin
      logic [255:0] word;
      for (int part = 0; part < 8; part++) word[32*part+:32] = main_random.next();
      if (beat == 0) begin
        word[7:0]   = (kind == 1) ? MAGIC ^ 8'(1 << main_random.range(7, 0)) : MAGIC;
        word[15:8]  = (kind == 2) ? VERSION + 8'(main_random.range(255, 1)) : VERSION;
        word[31:16] = (kind == 3) ? 16'(bases + main_random.range(40, 1)) : 16'(bases);
      end else begin
        for (int lane = 0; lane < 32; lane++) begin
          int base = 32 * (beat - 1) + lane;
          if (base >= bases) word[8*lane+:8] = 8'h00;
          else if (main_random.range(9, 0) == 0) word[8*lane+:8] = {6'd0, word[8*lane+:2]};
        end
      end
      data.push_back(word);
      keep.push_back((kind == 4 || kind == 7) && beat == hole ?
                     ~(32'h1 << main_random.range(31, 0)) : '1);
    end
    for (int beat = 0; beat < count; beat++) begin
      src_data.push_back(data[beat]);
      src_keep.push_back(keep[beat]);
      src_last.push_back(beat == count - 1);
    end
    model_group(data, keep);
  endtask

  task automatic send_mix(input int records, input int bad_pct);
    for (int rec = 0; rec < records; rec++) begin
      send_record((main_random.range(99, 0) < bad_pct) ? main_random.range(7, 1) : 0);
    end
  endtask

  // stream source
  always @(posedge clk) begin
    if (!rst_n) begin
      s_axis_tvalid <= 1'b0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) beats_accepted++;
      if (!s_axis_tvalid || s_axis_tready) begin
        if (src_data.size() > 0 && source_random.range(99, 0) < src_valid_pct) begin
          s_axis_tvalid <= 1'b1;
          s_axis_tdata  <= src_data.pop_front();
          s_axis_tkeep  <= src_keep.pop_front();
          s_axis_tlast  <= src_last.pop_front();
        end else begin
          s_axis_tvalid <= 1'b0;
          s_axis_tdata  <= {8{source_random.next()}};
        end
      end
    end
  end

  // record ends and aborts at ingress
  int aborts_in_group;

  always @(posedge clk) begin
    if (!rst_n) begin
      aborts_in_group = 0;
    end else begin
      if (ing_rec_abort) begin
        aborts_in_group++;
        aborts_seen++;
      end
      if (ing_rec_in) begin
        check(exp_group_bad.size() > 0, "record end with none expected");
        check(ing_rec_malformed == exp_group_bad[0], $sformatf(
              "record %0d malformed %0d, expected %0d",
              groups_sent - exp_group_bad.size(),
              ing_rec_malformed,
              exp_group_bad[0]
              ));
        check(aborts_in_group == int'(exp_group_abort[0]), $sformatf(
              "record %0d had %0d aborts, expected %0d",
              groups_sent - exp_group_bad.size(),
              aborts_in_group,
              exp_group_abort[0]
              ));
        if (!exp_group_bad[0]) begin
          check(ing_beat_valid && ing_beat_eop, "good record end without its eop beat");
          check(ing_rec_seq == 16'(exp_group_seq[0]), "sequence number of good record");
        end
        void'(exp_group_bad.pop_front());
        void'(exp_group_abort.pop_front());
        void'(exp_group_seq.pop_front());
        aborts_in_group = 0;
      end
    end
  end

  // read-pass driver
  always @(posedge clk) begin
    if (!rst_n) begin
      act_rd_start <= 1'b0;
      act_busy_until = 0;
    end else begin
      if (act_rd_start) begin
        check(act_started < exp_rec_len.size(), "start with no stored record expected");
        check(int'(rbuf_hd_beats) == exp_rec_len[act_started], $sformatf(
              "head length %0d, expected %0d", rbuf_hd_beats, exp_rec_len[act_started]));
        act_busy_until = cycle + longint'(rbuf_hd_beats);
        act_started++;
      end
      act_rd_start <= !act_hold && rbuf_hd_valid && !act_rd_start &&
          (cycle + 1 >= act_busy_until) && (reader_random.range(99, 0) < act_start_pct);
    end
  end

  // read-pass data
  int beat_in_rec;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_in_rec = 0;
      err_due     = 1'b0;
    end else begin
      check(rbuf_err_valid == err_due, $sformatf(
            "store error report %0d, expected %0d", rbuf_err_valid, err_due));
      if (err_due) begin
        check(
            rbuf_err_src == 4'd1 && int'(rbuf_err_index) == err_due_row &&
              int'(rbuf_err_seq) == err_due_seq,
            $sformatf(
            "store error row %0d seq %0d, expected %0d %0d",
            rbuf_err_index,
            rbuf_err_seq,
            err_due_row,
            err_due_seq
            ));
        errors_seen++;
      end
      err_due = 1'b0;
      if (rbuf_rd_valid) begin
        check(exp_beat.size() > 0 && exp_rec_len.size() > 0, "read beat with none expected");
        check(rbuf_rd_data == exp_beat[0], $sformatf(
              "record seq %0d beat %0d data mismatch", exp_rec_seq[0], beat_in_rec));
        check(rbuf_rd_sop == (beat_in_rec == 0), "read sop");
        check(rbuf_rd_eop == (beat_in_rec == exp_rec_len[0] - 1), "read eop");
        check(int'(rbuf_rd_num) == beat_in_rec, "read beat number");
        if (exp_beat_flip[0]) begin
          err_due     = 1'b1;
          err_due_row = (exp_rec_row[0] + beat_in_rec) % ROWS;
          err_due_seq = exp_rec_seq[0];
        end
        void'(exp_beat.pop_front());
        void'(exp_beat_flip.pop_front());
        beat_in_rec++;
        if (beat_in_rec == exp_rec_len[0]) begin
          void'(exp_rec_len.pop_front());
          void'(exp_rec_seq.pop_front());
          void'(exp_rec_row.pop_front());
          act_started--;
          records_read++;
          beat_in_rec = 0;
        end
      end
    end
  end

  // cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG)) fail("watchdog: test did not finish");
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // wait for the queues to empty
  task automatic drain(input int limit);
    int waited = 0;
    while (src_data.size() > 0 || s_axis_tvalid || exp_group_bad.size() > 0 ||
           exp_rec_len.size() > 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) fail("drain did not finish");
    end
    wait_cycles(8);
  endtask

  task automatic flush_model();
    src_data.delete();
    src_keep.delete();
    src_last.delete();
    exp_group_bad.delete();
    exp_group_abort.delete();
    exp_group_seq.delete();
    exp_beat.delete();
    exp_beat_flip.delete();
    exp_rec_len.delete();
    exp_rec_seq.delete();
    exp_rec_row.delete();
    model_good_seq = 0;
    model_row      = 0;
    act_started    = 0;
  endtask

  // resets both units, then holds the sweeps off with a beat already
  // offered, which must not be taken until the sweeps and run bit allow it
  task automatic reset_units(input int hold);
    int accepted_before;
    rst_n <= 1'b0;
    csr_run <= 1'b0;
    csr_sweeps_done <= 1'b0;
    wait_cycles(3);
    flush_model();
    wait_cycles(2);
    rst_n <= 1'b1;
    send_record(0);
    csr_run <= 1'b1;
    for (int wait_cycle = 0; wait_cycle < hold; wait_cycle++) begin
      @(posedge clk);
      check(!s_axis_tready, "stream ready before the sweeps are done");
    end
    csr_run <= 1'b0;
    csr_sweeps_done <= 1'b1;
    accepted_before = beats_accepted;
    wait_cycles(hold);
    check(!s_axis_tready && beats_accepted == accepted_before, "stream ready before the run bit");
    csr_run <= 1'b1;
  endtask

  task automatic set_bases(input int bases);
    drain(20000);
    csr_run <= 1'b0;
    wait_cycles(4);
    check(ing_idle && rbuf_idle, "units not idle between phases");
    csr_rs_bases <= 10'(bases);
    wait_cycles(2);
    csr_run <= 1'b1;
  endtask

  // throughput with an always-valid source and a read side that starts at once
  task automatic measure(input int bases, input int records, input real floor);
    longint start_cycle;
    int     start_beats;
    real    ratio;
    set_bases(bases);
    src_valid_pct = 100;
    act_start_pct = 100;
    send_mix(records, 0);
    wait_cycles(100);
    start_cycle = cycle;
    start_beats = beats_accepted;
    wait_cycles(2000);
    ratio = real'(beats_accepted - start_beats) / real'(cycle - start_cycle);
    $display("tb_ing: %0d-beat records accepted a beat on %0.2f%% of clocks", beats_for(bases),
             100.0 * ratio);
    check(ratio >= floor, $sformatf("acceptance %0.4f below %0.2f", ratio, floor));
    drain(40000);
  endtask

  int max_held;

  always @(posedge clk) begin
    if (rst_n && int'(u_rbuf.rbuf_records_held) > max_held) begin
      max_held = int'(u_rbuf.rbuf_records_held);
    end
  end

  initial begin
    // reset with a beat offered in the first cycle
    reset_units(20);
    drain(2000);
    check(records_read == 1, "first record after reset");

    // random traffic with malformed records and backpressure on both sides
    for (int phase = 0; phase < 10; phase++) begin
      automatic int bases_list[6] = '{322, 65, 992, 96, 97, 161};
      set_bases(phase < 6 ? bases_list[phase] : main_random.range(992, 65));
      src_valid_pct = main_random.range(100, 40);
      act_start_pct = main_random.range(100, 10);
      send_mix(60, 25);
      drain(60000);
    end
    $display("tb_ing: %0d groups, %0d malformed, %0d records read", groups_sent, groups_bad,
             records_read);

    // read structures whose records cannot be 4 to 32 beats
    for (int phase = 0; phase < 3; phase++) begin
      automatic int bases_list[3] = '{40, 1000, 0};
      set_bases(bases_list[phase]);
      send_mix(10, 30);
      drain(5000);
      check(exp_rec_len.size() == 0 && groups_bad == groups_sent - records_read,
            "every record malformed");
    end

    // the record queue fills while the read side holds off
    // the source offers a beat every cycle here, because the wait below is
    // only long enough for a full-rate source
    set_bases(65);
    src_valid_pct = 100;
    act_hold = 1'b1;
    send_mix(40, 0);
    wait_cycles(400);
    check(max_held == INFLIGHT || ROWS < INFLIGHT * 4 + 4, $sformatf(
          "store held at most %0d records", max_held));
    check(!s_axis_tready, "stream still ready with the queue full");
    act_hold = 1'b0;
    drain(20000);

    // the ring fills with long records while the read side holds off
    set_bases(992);
    src_valid_pct = 100;
    act_hold = 1'b1;
    send_mix(ROWS / 32 + 3, 10);
    wait_cycles(600);
    check(int'(u_rbuf.rbuf_used) > ROWS - 32, $sformatf("ring filled to %0d rows", u_rbuf.rbuf_used
          ));
    check(!s_axis_tready, "stream still ready with the ring full");
    act_hold = 1'b0;
    drain(20000);

    // parity upsets in stored rows
    set_bases(322);
    act_hold = 1'b1;
    send_mix(3, 0);
    wait_cycles(100);
    check(exp_rec_len.size() == 3, "three records stored");
    begin
      automatic int beat = main_random.range(exp_rec_len[1] - 1, 0);
      automatic int index = exp_rec_len[0] + beat;
      automatic int row = (exp_rec_row[1] + beat) % ROWS;
      automatic int lane = main_random.range(30, 0);
      automatic int bit_a = 9 * lane + main_random.range(8, 0);
      automatic int bit_b = 9 * (lane + 1) + main_random.range(8, 0);
      u_rbuf.u_store.flip_bit(row, bit_a);
      u_rbuf.u_store.flip_bit(row, bit_b);
      exp_beat[index][bit_a] = ~exp_beat[index][bit_a];
      exp_beat[index][bit_b] = ~exp_beat[index][bit_b];
      exp_beat_flip[index]   = 1'b1;
    end
    act_hold = 1'b0;
    drain(2000);
    check(errors_seen == 1, $sformatf("%0d store errors reported, expected 1", errors_seen));

    // run bit cleared in mid-record
    set_bases(992);
    src_valid_pct = 100;
    send_mix(3, 0);
    wait (u_ing.ing_open);
    wait_cycles(main_random.range(10, 1));
    csr_run <= 1'b0;
    wait (!u_ing.ing_open && !u_ing.ing_discard);
    wait_cycles(2);
    begin
      automatic int accepted_at_stop = beats_accepted;
      wait_cycles(200);
      check(beats_accepted == accepted_at_stop, "beats accepted with the run bit clear");
      check(src_data.size() > 0, "later records waiting");
    end
    csr_run <= 1'b1;
    drain(20000);

    // throughput
    measure(322, 250, 0.97);
    measure(96, 700, 0.95);

    // reset in mid-traffic
    csr_run <= 1'b1;
    src_valid_pct = 80;
    act_start_pct = 60;
    send_mix(40, 20);
    wait_cycles(main_random.range(300, 60));
    reset_units(10);
    src_valid_pct = 90;
    act_start_pct = 70;
    send_mix(80, 20);
    drain(60000);

    csr_run <= 1'b0;
    wait_cycles(6);
    check(ing_idle && rbuf_idle, "units idle at the end");
    $display("tb_ing: %0d checks, %0d groups, %0d malformed, %0d records read, %0d aborts", checks,
             groups_sent, groups_bad, records_read, aborts_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
