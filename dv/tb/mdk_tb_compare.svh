int errors = 0;

function automatic void difference(input string text);
  errors++;
  if (errors <= PRINT_LIMIT) $display("ERROR: %s", text);
  else if (errors == PRINT_LIMIT + 1) $display("ERROR: further differences not printed");
endfunction

function automatic string entry_text(input logic [127:0] entry);
  return $sformatf("%08h %08h %08h %08h", entry[31:0], entry[63:32], entry[95:64],
                   entry[127:96]);
endfunction

// with partial set, only the words written so far are checked, because a
// reset cut the phase short
task automatic compare_memory(input bit partial);
  logic [47:0] addr;
  if (partial) begin
    if (u_host.write_count.first(addr) != 0) begin
      do begin
        if (u_host.expected.exists(addr) && u_host.memory[addr] !== u_host.expected[addr])
          difference($sformatf("memory %012h: expected %064h seen %064h", addr,
                               u_host.expected[addr], u_host.memory[addr]));
      end while (u_host.write_count.next(addr) != 0);
    end
    return;
  end
  if (u_host.expected.first(addr) != 0) begin
    do begin
      if (!u_host.write_count.exists(addr))
        difference($sformatf("memory %012h: expected %064h, never written", addr,
                             u_host.expected[addr]));
      else if (u_host.memory[addr] !== u_host.expected[addr])
        difference($sformatf("memory %012h: expected %064h seen %064h", addr,
                             u_host.expected[addr], u_host.memory[addr]));
    end while (u_host.expected.next(addr) != 0);
  end
endtask

// with prefix set, the ring may hold fewer entries than the model predicts
task automatic compare_ring(input string name, ref logic [127:0] seen[$],
                            ref logic [127:0] expected[$], input bit prefix);
  int count;

  fork
    begin
      count = seen.size() < expected.size() ? seen.size() : expected.size();
      for (int index = 0; index < count; index++) begin
        // an event whose stored row failed in two bytes keeps only its flag and phase
        if (name == "event" && index == untrusted_event) begin
          if (seen[index][31] !== expected[index][31] || seen[index][24] !== 1'b1)
            difference($sformatf("%s entry %0d: expected the entry parity flag, seen %s", name,
                                 index, entry_text(seen[index])));
        end else if (seen[index] !== expected[index]) begin
          difference($sformatf("%s entry %0d: expected %s seen %s", name, index,
                               entry_text(expected[index]), entry_text(seen[index])));
        end
      end
      if (seen.size() > expected.size())
        for (int index = expected.size(); index < seen.size(); index++)
          difference($sformatf("%s entry %0d: not expected, seen %s", name, index,
                               entry_text(seen[index])));
      if (!prefix && seen.size() < expected.size())
        for (int index = seen.size(); index < expected.size(); index++)
          difference($sformatf("%s entry %0d: expected %s, never written", name, index,
                               entry_text(expected[index])));
    end
  join
endtask

task automatic compare_register(input string name, input logic [15:0] addr,
                                input longint expected, input logic [31:0] mask);
  logic [31:0] data;

  fork
    begin
      u_regs.read(addr, data);
      if ((data & mask) !== (32'(expected) & mask))
        difference($sformatf("register %s (%03h): expected %0d seen %0d", name, addr,
                             32'(expected) & mask, data & mask));
    end
  join
endtask

task automatic compare_registers();
  string name;

  fork
    begin
      if (expect_global.exists("RECORDS_IN"))
        compare_register("RECORDS_IN", MDK_REG_RECORDS_IN, expect_global["RECORDS_IN"], '1);
      if (expect_global.exists("MALFORMED"))
        compare_register("MALFORMED", MDK_REG_MALFORMED, expect_global["MALFORMED"], '1);
      if (expect_global.exists("DELIVERED"))
        compare_register("DELIVERED", MDK_REG_DELIVERED, expect_global["DELIVERED"], '1);
      if (expect_global.exists("DROPPED"))
        compare_register("DROPPED", MDK_REG_DROPPED, expect_global["DROPPED"], '1);
      if (expect_global.exists("QUARANTINED"))
        compare_register("QUARANTINED", MDK_REG_QUARANTINED, expect_global["QUARANTINED"], '1);
      if (expect_misc.exists("free_cons"))
        compare_register("FREE_CONS", REG_FREE_CONS, expect_misc["free_cons"], 32'hffff);
      if (expect_misc.exists("cpl_prod"))
        compare_register("CPL_PROD", REG_CPL_PROD, expect_misc["cpl_prod"], 32'hffff);
      if (expect_misc.exists("evt_prod"))
        compare_register("EVT_PROD", REG_EVT_PROD, expect_misc["evt_prod"], 32'hffff);
      if (expect_global.first(name) != 0) begin
        do begin
          case (name)
            "RECORDS_IN", "MALFORMED", "DELIVERED", "DROPPED", "QUARANTINED": ;
            default: difference($sformatf("expect_cnt.txt names an unknown counter %s", name));
          endcase
        end while (expect_global.next(name) != 0);
      end
    end
  join
endtask

// interrupt causes that follow from the predicted counts
// the check is skipped for a timeout of QUIET_CYCLES or more, because the bench
// waits only that long after the last write
function automatic bit cause_expected(input int entries, input logic [15:0] count,
                                      input logic [15:0] timeout);
  int threshold;
  threshold = count == 0 ? 1 : int'(count);
  return entries >= threshold || (timeout != 0 && entries > 0);
endfunction

task automatic compare_interrupts();
  logic [31:0] status;
  logic [31:0] enable;
  logic [15:0] count;
  logic [15:0] timeout;
  bit expected[3];
  int bits[3];
  if (!u_regs.written.exists(MDK_REG_IRQ_TIMEOUT) || !expect_global.exists("MALFORMED")) return;
  timeout = u_regs.written[MDK_REG_IRQ_TIMEOUT][15:0];
  if (timeout >= 16'(QUIET_CYCLES)) return;
  count = u_regs.written.exists(MDK_REG_IRQ_COUNT) ? u_regs.written[MDK_REG_IRQ_COUNT][15:0] : '0;
  enable = u_regs.written.exists(MDK_REG_IRQ_ENABLE) ? u_regs.written[MDK_REG_IRQ_ENABLE] : '0;
  bits = '{MDK_IRQ_CPL, MDK_IRQ_EVT, MDK_IRQ_MALFORMED};
  expected[0] = cause_expected(expect_cpl.size(), count, timeout);
  expected[1] = cause_expected(expect_evt.size(), count, timeout);
  expected[2] = expect_global["MALFORMED"] != 0;
  u_regs.read(MDK_REG_IRQ_STATUS, status);
  foreach (bits[index]) begin
    if (status[bits[index]] != expected[index])
      difference($sformatf("IRQ_STATUS bit %0d: expected %0d seen %0d", bits[index],
                           expected[index], status[bits[index]]));
  end
  if (irq != ((status & enable & 32'h3f) != 0))
    difference($sformatf("irq is %0d with IRQ_STATUS %02h and IRQ_ENABLE %02h", irq, status,
                         enable));
endtask

// residual rows through the backdoor, every context
task automatic compare_counters();
  logic [MDK_CR_DATA_W-1:0] row;
  int seen[6];
  int expected[6];
  string names[6];

  fork
    begin
      names = '{"passing", "failing", "one-mismatch", "trimmed", "Q30", "yield"};
      for (int context_number = 0; context_number < MDK_CTX_COUNT; context_number++) begin
        read_counter_row(context_number, row);
        seen[0] = int'(row[MDK_CR_PASS+:MDK_CNT_NARROW_W]);
        seen[1] = int'(row[MDK_CR_FAIL+:MDK_CNT_NARROW_W]);
        seen[2] = int'(row[MDK_CR_ONE_MM+:MDK_CNT_NARROW_W]);
        seen[3] = int'(row[MDK_CR_TRIM+:MDK_CNT_NARROW_W]);
        seen[4] = int'(row[MDK_CR_Q30+:MDK_CNT_WIDE_W]);
        seen[5] = int'(row[MDK_CR_YIELD+:MDK_CNT_WIDE_W]);
        if (expect_rows.exists(context_number)) expected = expect_rows[context_number];
        else expected = '{0, 0, 0, 0, 0, 0};
        for (int field = 0; field < 6; field++) begin
          if (seen[field] != expected[field])
            difference($sformatf("counter row %0d %s: expected %0d seen %0d", context_number,
                                 names[field], expected[field], seen[field]));
        end
      end
    end
  join
endtask

// the log keeps what it can hold and counts the rest as overflow, so the
// entries seen must be the expected reports in order with some left out.
// consecutive reports of one group may arrive in any order among themselves.
// an index or sequence of ffff stands for a value that the model cannot know
function automatic bit errlog_matches(input int expected, input logic [31:0] entry,
                                      input logic [31:0] sequence_number);
  return entry[4:0] == expect_errlog[expected][36:32] &&
      (entry[31:16] == expect_errlog[expected][31:16] || expect_errlog[expected][31:16] == '1) &&
      (sequence_number[15:0] == expect_errlog[expected][15:0] ||
       expect_errlog[expected][15:0] == '1);
endfunction

// entries taken from the log under traffic join those left at the end
task automatic pop_error_log();
  logic [31:0] status;
  logic [31:0] entry;
  logic [31:0] sequence_number;

  fork
    begin
      u_regs.read(MDK_REG_ERRLOG_STATUS, status);
      repeat (int'(status[4:0])) begin
        u_regs.read(MDK_REG_ERRLOG_ENTRY, entry);
        u_regs.read(MDK_REG_ERRLOG_SEQ, sequence_number);
        u_regs.write(MDK_REG_ERRLOG_POP, 32'd1);
        popped_entry.push_back(entry);
        popped_sequence.push_back(sequence_number);
      end
    end
  join
endtask

task automatic compare_error_log();
  logic [31:0] status;
  logic [31:0] entry;
  logic [31:0] sequence_number;
  int entries;
  int overflow;
  int first;
  bit used[];
  if (!expect_misc.exists("errlog_check")) return;
  u_regs.read(MDK_REG_ERRLOG_STATUS, status);
  entries = popped_entry.size() + int'(status[4:0]);
  overflow = int'(status[31:16]);
  if (entries + overflow != expect_errlog.size())
    difference($sformatf("error log: expected %0d reports, seen %0d entries and %0d overflow",
                         expect_errlog.size(), entries, overflow));
  pop_error_log();
  used = new[expect_errlog.size()];
  first = 0;
  for (int number = 0; number < popped_entry.size(); number++) begin
    bit found;
    int resume;
    entry = popped_entry[number];
    sequence_number = popped_sequence[number];
    found = 1'b0;
    resume = first;
    while (first < expect_errlog.size() && !found) begin
      int last;
      last = first + 1;
      if (expect_errgroup[first] != 0)
        while (last < expect_errlog.size() && expect_errgroup[last] == expect_errgroup[first])
          last++;
      for (int index = first; index < last && !found; index++) begin
        if (!used[index] && errlog_matches(index, entry, sequence_number)) begin
          used[index] = 1'b1;
          found = 1'b1;
        end
      end
      if (!found || expect_errgroup[first] == 0) first = last;
    end
    // an entry that matches nothing leaves the later ones to be matched as before
    if (!found) begin
      difference($sformatf("error log entry %0d: source %0d index %03h sequence %0d not expected",
                           number, entry[4:0], entry[31:16], sequence_number[15:0]));
      first = resume;
    end
  end
  u_regs.read(MDK_REG_ERRLOG_STATUS, status);
  if (status[4:0] != 0)
    difference($sformatf("error log holds %0d entries after %0d pops", status[4:0], entries));
endtask
