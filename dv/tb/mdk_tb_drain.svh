localparam int EVT_TYPE_COUNTERS = 1;
localparam int EVT_TYPE_DRAIN_DONE = 3;

int drains_issued = 0;

// longest run of cycles with a beat offered and not taken
bit stall_watch = 1'b0;
longint stall_run = 0;
longint stall_longest = 0;

always @(posedge clk) begin
  if (stall_watch && s_axis_tvalid && !s_axis_tready) stall_run++;
  else stall_run = 0;
  if (stall_run > stall_longest) stall_longest = stall_run;
end

// no record needs an event-ring entry in these tests, so a stall as long as
// the host's consumer delay means records waited for the drain
task automatic drain_in_traffic(input int after_records);
  int beats_before;
  longint started;
  int commits_in_drain;

  fork
    begin
      while (u_stream.records_sent < after_records) @(posedge clk);
      if (u_stream.done()) $fatal(1, "the stream ended before drain %0d", drains_issued + 1);
      beats_before = u_stream.beats_sent;
      started = cycle;
      stall_longest = 0;
      stall_watch = 1'b1;
      u_regs.write(MDK_REG_CMD, 32'd1 << MDK_CMD_DRAIN);
      drains_issued++;
      drain_wait(commits_in_drain);
      stall_watch = 1'b0;
      $display("drain %0d after %0d records: %0d cycles, %0d beats taken, longest stall %0d, %0d records committed while it ran",
               drains_issued, after_records, cycle - started, u_stream.beats_sent - beats_before,
               stall_longest, commits_in_drain);
      if (commits_in_drain == 0)
        difference($sformatf("drain %0d: no record committed while the drain ran", drains_issued));
      if (stall_longest >= longint'(u_host.cons_delay))
        difference($sformatf("drain %0d: the stream stalled %0d cycles while the drain ran",
                             drains_issued, stall_longest));
    end
  join
endtask

// polls leave gaps, so that the host's consumer index writes get the bus.
// the commit count is read before each STATUS read, so a count that has grown
// since the command, followed by a busy drain, shows records committed while
// the drain ran
task automatic drain_wait(output int commits);
  logic [31:0] status;
  int first;
  int count;

  fork
    begin
      committed_records(first);
      commits = 0;
      forever begin
        committed_records(count);
        u_regs.read(MDK_REG_STATUS, status);
        if (!status[MDK_ST_DRAIN_BUSY]) break;
        commits = count - first;
        repeat (20) @(posedge clk);
      end
    end
  join
endtask

task automatic committed_records(output int count);
  logic [31:0] delivered;
  logic [31:0] dropped;
  logic [31:0] quarantined;

  fork
    begin
      u_regs.read(MDK_REG_DELIVERED, delivered);
      u_regs.read(MDK_REG_DROPPED, dropped);
      u_regs.read(MDK_REG_QUARANTINED, quarantined);
      count = int'(delivered + dropped + quarantined);
    end
  join
endtask

task automatic drains_in_traffic();
  fork
    begin
      drain_in_traffic(int'(run_value("drain_first", 0)));
      drain_in_traffic(int'(run_value("drain_second", 0)));
    end
  join
endtask

function automatic int event_field(input logic [127:0] entry, input int field);
  case (field)
    0: return int'(entry[32+:10]);
    1: return int'(entry[42+:10]);
    2: return int'(entry[52+:10]);
    3: return int'(entry[64+:10]);
    4: return int'(entry[74+:14]);
    default: return int'(entry[96+:14]);
  endcase
endfunction

// every counters event is a non-zero row that a drain posted, no context is
// posted twice by one drain, and the posts plus the rows left in the RAM add up
// to the model's totals. the exact event list is then taken as seen, and the
// expected residual rows become the totals less the posts
task automatic check_drains();
  int posted[MDK_CTX_COUNT][6];
  bit in_drain[int];
  int markers;
  int counted;
  logic [MDK_CR_DATA_W-1:0] row;
  logic [31:0] records_in;
  logic [31:0] malformed;
  logic [31:0] producer;

  fork
    begin
      markers = 0;
      foreach (posted[context_number, field]) posted[context_number][field] = 0;
      foreach (u_host.seen_evt[index]) begin
        logic [127:0] entry;
        int kind;
        int context_number;
        bit zero;
        entry = u_host.seen_evt[index];
        kind = int'(entry[7:0]);
        context_number = int'(entry[23:8]);
        if (kind == EVT_TYPE_DRAIN_DONE) begin
          markers++;
          in_drain.delete();
        end else if (kind != EVT_TYPE_COUNTERS || context_number >= MDK_CTX_COUNT) begin
          difference($sformatf("event %0d: type %0d context %0d in a drain test", index, kind,
                               context_number));
        end else begin
          if (in_drain.exists(context_number))
            difference($sformatf("event %0d: context %0d posted twice by one drain", index,
                                 context_number));
          in_drain[context_number] = 1'b1;
          zero = 1'b1;
          for (int field = 0; field < 6; field++) begin
            int value;
            value = event_field(entry, field);
            posted[context_number][field] = posted[context_number][field] + value;
            if (value != 0) zero = 1'b0;
          end
          if (zero) difference($sformatf("event %0d: a drain posted the empty row of %0d", index,
                                         context_number));
        end
      end
      if (markers != drains_issued)
        difference($sformatf("%0d drain-done events for %0d drains", markers, drains_issued));

      for (int context_number = 0; context_number < MDK_CTX_COUNT; context_number++) begin
        int total[6];
        bit kept;
        if (expect_rows.exists(context_number)) total = expect_rows[context_number];
        else total = '{0, 0, 0, 0, 0, 0};
        kept = 1'b0;
        for (int field = 0; field < 6; field++) begin
          if (posted[context_number][field] > total[field])
            difference($sformatf("context %0d field %0d: %0d posted, %0d counted by the model",
                                 context_number, field, posted[context_number][field], total[field]));
          total[field] -= posted[context_number][field];
          if (total[field] != 0) kept = 1'b1;
        end
        if (kept) expect_rows[context_number] = total;
        else expect_rows.delete(context_number);
      end

      counted = 0;
      for (int context_number = 0; context_number < MDK_CTX_COUNT; context_number++) begin
        counted += posted[context_number][0] + posted[context_number][1];
        read_counter_row(context_number, row);
        counted += int'(row[MDK_CR_PASS+:MDK_CNT_NARROW_W]) + int'(row[MDK_CR_FAIL+:MDK_CNT_NARROW_W]);
      end
      u_regs.read(MDK_REG_RECORDS_IN, records_in);
      u_regs.read(MDK_REG_MALFORMED, malformed);
      if (32'(counted) + malformed != records_in)
        difference($sformatf("posted and stored counts %0d plus %0d malformed, RECORDS_IN %0d", counted,
                             malformed, records_in));
      u_regs.read(REG_EVT_PROD, producer);
      if (producer[15:0] != 16'(u_host.seen_evt.size()))
        difference($sformatf("EVT_PROD %0d, %0d events seen", producer[15:0], u_host.seen_evt.size()));
      $display("drains: %0d events, %0d markers, %0d records counted", u_host.seen_evt.size(),
               markers, counted);
      expect_evt = u_host.seen_evt;
    end
  join
endtask
