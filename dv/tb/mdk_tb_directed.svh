localparam int MEET_TOLERANCE = 16;
localparam int CONTEXT_PASS = 16384;
localparam int TRACKER_BIT = 5;
localparam int FRAME_CYCLES = 4;
localparam longint NOT_MEASURED = -(longint'(1) << 40);
string meet_variant = "scrub_first";
// target record's context read less the scrub step's read, in cycles
longint meet_offset = NOT_MEASURED;

// free ring raised one entry at a time
task automatic trickle_free(input int count, input int gap, input int entries);
  for (int number = 1; number <= count; number++) begin
    repeat (gap) @(posedge clk);
    u_regs.write(REG_FREE_PROD, 32'(number));
  end
  u_regs.write(REG_FREE_PROD, 32'(entries));
endtask

// a read error stops prefetch until the resume command. the log's entry names
// a ring slot of the failed read
task automatic resume_after_read_error();
  logic [31:0] entry;
  int first_slot;
  int last_slot;
  int slot;
  int ring_slots;
  bit seen;
  wait_status(MDK_ST_PREFETCH_STOPPED, 1'b1, 200000, seen);
  if (!seen) begin
    difference("prefetch did not stop after the read error response");
    return;
  end
  compare_register("IRQ_STATUS read error", MDK_REG_IRQ_STATUS,
                   longint'(1) << MDK_IRQ_READ_ERROR, 32'd1 << MDK_IRQ_READ_ERROR);
  u_regs.read(MDK_REG_ERRLOG_ENTRY, entry);
  ring_slots = 1 << u_host.free_log2;
  first_slot = int'((u_host.failed_read_addr - u_host.free_base) >> 3);
  if (u_host.failed_read_addr < u_host.free_base) first_slot = 0;
  last_slot = int'((u_host.failed_read_addr + 48'(32 * u_host.failed_read_beats) -
                    u_host.free_base) >> 3) - 1;
  slot = int'(entry[31:16]);
  if (entry[4:0] != 5'd14 || slot < first_slot % ring_slots ||
      slot > (last_slot < ring_slots ? last_slot : ring_slots - 1))
    difference($sformatf("read error log entry: source %0d slot %0d, expected 14 and a slot %0d to %0d",
                         entry[4:0], slot, first_slot, last_slot));
  $display("prefetch stopped after a read error at %012h (%0d beats), %0d records sent",
           u_host.failed_read_addr, u_host.failed_read_beats, u_stream.records_sent);
  u_regs.write(MDK_REG_IRQ_STATUS, 32'd1 << MDK_IRQ_READ_ERROR);
  repeat (200) @(posedge clk);
  u_regs.write(MDK_REG_CMD, 32'd1 << MDK_CMD_RESUME);
  wait_status(MDK_ST_PREFETCH_STOPPED, 1'b0, 0, seen);
endtask

// the folder holds a second outcome for a record that meets a context scrub
// finding. the log entry's sequence shows which one happened, and the
// expectations of the other are dropped
task automatic meet_select(input string dir);
  logic [31:0] sequence_number;
  string chosen;
  logic [47:0] addr;
  if (!run_text.exists("meet_context")) return;
  u_regs.read(MDK_REG_ERRLOG_SEQ, sequence_number);
  chosen = sequence_number[15:0] == 16'd0 ? {dir, "/", meet_variant} : dir;
  $display("context meet: log sequence %0d, compared with %s", sequence_number[15:0], chosen);

  // only requests in one frame may be served in either order. a record that
  // reads the entry a frame or more before the scrub step is quarantined, and
  // one that reads it a frame or more after sees the reinitialized entry
  if (meet_offset == NOT_MEASURED)
    difference("context meet: the target record's commit was not seen");
  else if (meet_offset <= -FRAME_CYCLES && sequence_number[15:0] == 16'd0)
    difference($sformatf("context meet: the record read its entry %0d cycles before the scrub step, but the scrub logged the finding",
                         -meet_offset));
  else if (meet_offset >= FRAME_CYCLES && sequence_number[15:0] != 16'd0)
    difference($sformatf("context meet: the record read its entry %0d cycles after the scrub step, but was quarantined",
                         meet_offset));
  u_host.expected.delete();
  u_host.load_expected({chosen, "/expect_mem.txt"});
  load_expectations(chosen);
  if (u_host.write_count.first(addr) != 0) begin
    do begin
      if (!u_host.in_ring(addr) && !u_host.expected.exists(addr))
        difference($sformatf("memory %012h written, which no record of this outcome writes",
                             addr));
    end while (u_host.write_count.next(addr) != 0);
  end
endtask

`ifndef MDK_GLS

// last tracker entry written
int tracker_last_write = -1;

always @(posedge clk) begin
  if (u_dut.u_axw.u_trk.u_trk_ram.ram_wen)
    tracker_last_write = int'(u_dut.u_axw.u_trk.u_trk_ram.ram_waddr);
end

// tracker scrub under commit traffic
// the entry written last is upset, and the bit is flipped back once the scrub
// has reported it, so the burst retires clean. its response is due well after
// the deadline, so the entry is still outstanding when the bit is restored
task automatic tracker_scrub_upsets();
  int count;
  longint limit;
  longint slowest;
  count = int'(run_value("tracker_upsets", 0));
  limit = run_value("tracker_deadline", 0);
  slowest = 0;
  for (int number = 0; number < count; number++) begin
    int entry;
    longint waited;
    bit found;
    while (longint'(u_stream.beats_sent) < run_value($sformatf("tracker_upset%0d", number), 0))
      @(posedge clk);
    @(negedge clk);
    entry = tracker_last_write;
    flip_tracker_bit(entry, TRACKER_BIT);
    found = 1'b0;
    for (waited = 0; waited < limit && !found; waited++) begin
      @(posedge clk);
      found = u_dut.axw_err_valid && int'(u_dut.axw_err_src) == 10 &&
          int'(u_dut.axw_err_index) == entry;
    end
    @(negedge clk);
    flip_tracker_bit(entry, TRACKER_BIT);
    if (!found) begin
      difference($sformatf("tracker scrub: entry %0d not reported within %0d cycles", entry,
                           limit));
      continue;
    end
    if (waited > slowest) slowest = waited;
    $display("tracker scrub: entry %0d reported %0d cycles after the upset, %0d bursts outstanding",
             entry, waited, u_host.outstanding());
  end
  $display("tracker scrub: longest wait %0d cycles, bound %0d", slowest, limit);
endtask

// a record and a context scrub finding in one commit slot
// one record of another sample first gives the cycles from the stream's
// release to that record's context read. with the stream paused, every context
// read is a scrub step, which gives the cycle at which the scrub reads the
// target. the entry is then upset and the stream released so that the target's
// record reads its entry at that cycle, moved by the folder's lead less 8
task automatic context_meet();
  int target;
  int other;
  int lead;
  int scrub_index;
  longint released;
  longint handshake;
  longint latency;
  longint commit_latency;
  longint commit;
  longint due;
  longint start;
  longint reported;
  logic [15:0] reported_seq;
  target = int'(run_value("meet_context", 0));
  lead = int'(run_value("meet_lead", 8));

  // path from the stream to the context read
  released = cycle;
  u_stream.stop_after = int'(run_value("meet_calibrate_beats", 0));
  handshake = -1;
  latency = -1;
  while (latency < 0 && cycle - released < 5000) begin
    @(posedge clk);
    if (handshake < 0 && u_dut.act_cmt_valid && u_dut.ctx_cmt_ready) begin
      handshake = cycle;
      other = int'(u_dut.act_cmt_ctx);
    end
    if (handshake >= 0 && cycle - handshake > 16) break;
    if (handshake >= 0 && u_dut.u_ctx.u_entries.ram_ce && !u_dut.u_ctx.u_entries.ram_we &&
        int'(u_dut.u_ctx.u_entries.ram_addr) == other)
      latency = cycle - released;
  end
  if (latency < 0) begin
    difference("context meet: the timing record's context read was not seen");
    return;
  end
  commit_latency = handshake - released;
  settle(int'(run_value("pause_records", 0)) + 1);

  // where the scrub is
  do @(posedge clk);
  while (!(u_dut.u_ctx.u_entries.ram_ce && !u_dut.u_ctx.u_entries.ram_we));
  scrub_index = int'(u_dut.u_ctx.u_entries.ram_addr);
  due = cycle + 4 * longint'((target - scrub_index) & (MDK_SAMPLES - 1));
  if (due - cycle < latency + 64) due += CONTEXT_PASS;
  @(negedge clk);
  flip_context_bit(target, int'(run_value("meet_bit", 0)));
  start = due + longint'(lead) - 8 - latency;
  while (cycle < start) @(posedge clk);
  u_stream.stop_after = -1;

  // the finding or the quarantine, near the aimed cycle
  // the target's record is the first after the release, and its context read
  // follows its commit handshake as the timing record's did
  reported = -1;
  commit = -1;
  while ((reported < 0 || commit < 0) && cycle < due + 2000) begin
    @(posedge clk);
    if (commit < 0 && u_dut.act_cmt_valid && u_dut.ctx_cmt_ready &&
        int'(u_dut.act_cmt_ctx) == target)
      commit = cycle;
    if (reported < 0 && u_dut.ctx_err_valid && int'(u_dut.ctx_err_src) == 7 &&
        int'(u_dut.ctx_err_index) == target) begin
      reported = cycle;
      reported_seq = 16'(u_dut.ctx_err_seq);
    end
  end
  if (commit >= 0) meet_offset = commit + latency - commit_latency - due;
  $display("context meet: context %0d, record read aimed at %0d (scrub read at %0d), %s, %s",
           target, due + longint'(lead) - 8, due,
           commit < 0 ? "record not committed" :
           $sformatf("record read at %0d", commit + latency - commit_latency),
           reported < 0 ? "no report" :
           $sformatf("reported at %0d with sequence %0d", reported, reported_seq));
  if (reported < 0 || reported < due - MEET_TOLERANCE || reported > due + 4 * MEET_TOLERANCE)
    difference($sformatf("context meet: the finding of context %0d did not come near cycle %0d",
                         target, due));
endtask

// parity upsets on the ingress beats
// one bit of the named beat of the named record (counted from 0 over every
// record sent) is forced to its inverse for that beat's cycle, after ingress
// has made its parity, so the parser and the adapter finder see a bad byte.
// the ingress checker skips its parity check for that beat alone.
// the stream stops after the upset beat until the force is released, because
// the released beat bus keeps the forced value until ingress loads the next
// beat, and the next cycle must therefore carry no beat
logic [MDK_BEAT_W-1:0] beat_forced;

function automatic int stream_beat_of(input int record, input int beat);
  int found;
  found = 0;
  for (int index = 0; index < u_stream.beat_last.size(); index++) begin
    if (found == record) return index + beat;
    if (u_stream.beat_last[index]) found++;
  end
  return -1;
endfunction

task automatic beat_upsets();
  int count;
  int record;
  count = int'(run_value("beat_upsets", 0));
  record = -1;
  for (int number = 0; number < count; number++) begin
    int target;
    int beat;
    int bit_index;
    bit done;
    target = int'(run_value($sformatf("beat_upset%0d_record", number), 0));
    beat = int'(run_value($sformatf("beat_upset%0d_beat", number), 0));
    bit_index = int'(run_value($sformatf("beat_upset%0d_bit", number), 0));
    u_stream.stop_after = stream_beat_of(target, beat) + 1;
    done = 1'b0;
    while (!done) begin
      @(negedge clk);
      if (!u_dut.ing_beat_valid) continue;
      if (u_dut.ing_beat_sop) record++;
      if (record == target && int'(u_dut.ing_beat_num) == beat) begin
        beat_forced = u_dut.ing_beat_data;
        beat_forced[bit_index] = ~beat_forced[bit_index];
        u_dut.u_ing.u_sva.beat_upset = 1'b1;
        force u_dut.ing_beat_data = beat_forced;
        @(negedge clk);
        if (u_dut.ing_beat_valid) difference("beat upset: a beat follows the upset beat");
        release u_dut.ing_beat_data;
        u_dut.u_ing.u_sva.beat_upset = 1'b0;
        u_stream.stop_after = -1;
        $display("beat upset: record %0d beat %0d bit %0d", target, beat, bit_index);
        done = 1'b1;
      end
    end
  end
endtask

// bursts outstanding at most, checked when the phase has settled
always @(negedge u_host.watch_on) begin
  if (run_text.exists("tracker_limit") &&
      u_host.most_outstanding < int'(run_value("tracker_limit", 0)))
    difference($sformatf("at most %0d bursts were outstanding, expected %0d",
                         u_host.most_outstanding, run_value("tracker_limit", 0)));
end

// ingress acceptance floor, checked when the phase has settled
always @(negedge u_host.watch_on) begin
  if (run_text.exists("acceptance_floor")) check_acceptance_floor();
end

function automatic void check_acceptance_floor();
  longint clocks;
  longint beats;
  real percent;
  clocks = closed_clocks;
  beats = closed_beats;
  if (first_accept >= 0) begin
    clocks += last_accept - first_accept + 1;
    beats += accepted_beats;
  end
  if (clocks <= 0) begin
    difference("acceptance floor: no beat was accepted");
    return;
  end
  percent = 100.0 * real'(beats) / real'(clocks);
  if (percent < real'(run_value("acceptance_floor", 0)))
    difference($sformatf("ingress acceptance %0.2f%% is below %0d%%", percent,
                         run_value("acceptance_floor", 0)));
  else
    $display("acceptance floor of %0d%% held at %0.2f%%", run_value("acceptance_floor", 0),
             percent);
endfunction

// completion-ring writes against the bursts outstanding
// responses come in order, so a queue of the bursts' kinds follows the port
bit burst_to_cpl_ring[$];
int cpl_ring_in_flight = 0;

always @(negedge clk) begin
  if (!rst_n) begin
    burst_to_cpl_ring.delete();
    cpl_ring_in_flight = 0;
  end else if (run_text.exists("tracker_limit")) begin
    if (m_axi_bvalid && m_axi_bready && burst_to_cpl_ring.size() != 0)
      cpl_ring_in_flight -= int'(burst_to_cpl_ring.pop_front());
    if (m_axi_awvalid && m_axi_awready) begin
      burst_to_cpl_ring.push_back(u_host.in_cpl_ring(m_axi_awaddr));
      if (u_host.in_cpl_ring(m_axi_awaddr)) begin
        cpl_ring_in_flight++;
        $display("completion-ring write %012h at %0d: %0d bursts outstanding, %0d of them to the ring",
                 m_axi_awaddr, cycle, burst_to_cpl_ring.size(), cpl_ring_in_flight);
      end
    end
  end
end

// scrub steps after each SCRUB_CTRL write
// the register script runs before the stream plays, so every context read in
// that time is a scrub step. a write takes effect once both its address and
// its data are taken, and its window ends where the next write takes effect
logic [15:0] scrub_write_addr;
logic [31:0] scrub_write_data;
longint scrub_addr_cycle = 0;
longint scrub_data_cycle = 0;
longint scrub_written = -1;
longint scrub_step = 0;
longint scrub_reads[$];

task automatic close_scrub_window(input longint ended);
  longint first;
  longint last;
  first = -1;
  while (scrub_reads.size() != 0 && scrub_reads[0] < ended) begin
    longint read_cycle;
    read_cycle = scrub_reads.pop_front();
    if (first < 0) first = read_cycle;
    else if (read_cycle - last != scrub_step)
      difference($sformatf("scrub: steps %0d cycles apart at %0d, expected %0d",
                           read_cycle - last, read_cycle, scrub_step));
    last = read_cycle;
  end
  // a step may come at once, since the count starts at the write
  if (first - scrub_written > 2 * FRAME_CYCLES && first - scrub_written < scrub_step - FRAME_CYCLES)
    difference($sformatf("scrub: first step %0d cycles after a SCRUB_CTRL write, expected %0d",
                         first - scrub_written, scrub_step));
  if (first < 0 && ended - scrub_written > scrub_step + FRAME_CYCLES)
    difference($sformatf("scrub: no step in %0d cycles after a SCRUB_CTRL write, expected one every %0d",
                         ended - scrub_written, scrub_step));
  scrub_written = -1;
endtask

always @(posedge clk) begin
  if (run_text.exists("scrub_steps") && !u_stream.playing) begin
    if (s_axil_awvalid && s_axil_awready) begin
      scrub_write_addr = s_axil_awaddr;
      scrub_addr_cycle = cycle;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      scrub_write_data = s_axil_wdata;
      scrub_data_cycle = cycle;
    end
    if (u_dut.u_ctx.u_entries.ram_ce && !u_dut.u_ctx.u_entries.ram_we)
      scrub_reads.push_back(cycle);

    // window boundaries
    if (s_axil_bvalid && s_axil_bready) begin
      longint effect;
      effect = scrub_addr_cycle > scrub_data_cycle ? scrub_addr_cycle : scrub_data_cycle;
      if (scrub_written >= 0) close_scrub_window(effect);
      while (scrub_reads.size() != 0 && scrub_reads[0] < effect) void'(scrub_reads.pop_front());
      if (scrub_write_addr == MDK_REG_SCRUB_CTRL && scrub_write_data[0]) begin
        scrub_written = effect;
        scrub_step = 4 * (longint'(scrub_write_data[31:16]) + 1);
        $display("scrub: SCRUB_CTRL %08h at %0d, a step every %0d cycles", scrub_write_data,
                 effect, scrub_step);
      end
    end
  end
end

// space-saving entry upset at a pause, seen by the window
task automatic space_upset();
  int entry;
  entry = int'(run_value("upset_index", 0));
  u_dut.u_cnt.u_ss.u_copy.flip_bit(entry, int'(run_value("upset_bit", 0)));
  u_regs.write(MDK_REG_TBL_SEL, 32'(MDK_TBL_SPACE_SAVING));
  u_regs.write(MDK_REG_TBL_INDEX, 32'(entry));
  u_regs.write(MDK_REG_TBL_CMD, 32'(MDK_TBL_CMD_READ));
  u_regs.poll(MDK_REG_TBL_STATUS, 32'd1, 32'd0, 0);
  u_regs.read_check(MDK_REG_TBL_STATUS, 32'd2);
  for (int word = 0; word < 3; word++)
    u_regs.read_check(MDK_REG_TBL_DATA0 + 16'(4 * word),
                      32'(run_value($sformatf("upset_word%0d", word), 0)));
endtask

`else

task automatic tracker_scrub_upsets();
  $fatal(1, "the tracker scrub case needs the RTL hierarchy");
endtask

task automatic context_meet();
  $fatal(1, "the context meet case needs the RTL hierarchy");
endtask

task automatic space_upset();
  $fatal(1, "the space-saving upset needs the RTL hierarchy");
endtask

task automatic beat_upsets();
  $fatal(1, "the ingress beat upsets need the RTL hierarchy");
endtask

`endif
