localparam int RING_PAIR_CPL_ROWS = 16;

bit pair_window_busy = 1'b0;
int pair_count = 0;
int pair_met = 0;
int ring_pair_target = -1;
int ring_pair_row = -1;
int ring_pair_writes = 0;
bit ring_pair_due = 1'b0;
bit ring_pair_placed = 1'b0;
bit ring_pair_read = 1'b0;
bit ring_pair_lost = 1'b0;
longint cpl_queue_full_cycles = 0;
int cpl_queue_most = 0;

`ifndef MDK_GLS

// unit reports at the error log's inputs, printed with +report_trace
bit report_trace = 1'b0;

initial report_trace = $test$plusargs("report_trace");

always @(posedge clk) begin
  if (report_trace && rst_n) begin
    if (s_axis_tvalid && s_axis_tready && s_axis_tlast)
      $display("%0d: record %0d ends at the stream port", cycle, u_stream.records_sent);
    if (u_dut.ctx_err_valid)
      $display("%0d: context unit report, source %0d index %0h", cycle, u_dut.ctx_err_src,
               u_dut.ctx_err_index);
    if (u_dut.cnt_err_valid)
      $display("%0d: counter unit report, source %0d index %0h", cycle, u_dut.cnt_err_src,
               u_dut.cnt_err_index);
    if (u_dut.rng_err_valid)
      $display("%0d: ring unit report, row %0d", cycle, u_dut.rng_err_row);
  end
end

// the quarantine row is a register, so the assertions rest for the cycle of
// the backdoor write, which falls between clock edges
task automatic flip_quarantine_row_bit(input int bit_index);
  @(negedge clk);
  $assertoff;
  u_dut.u_cnt.u_quar_row.reg_value[bit_index] = ~u_dut.u_cnt.u_quar_row.reg_value[bit_index];
  @(posedge clk);
  @(negedge clk);
  $asserton;
endtask

// one window read of an entry whose stored copy failed, reported again each time
task automatic pair_window_read(input int entry);
  logic [31:0] status;

  fork
    begin
      u_regs.write(MDK_REG_TBL_CMD, 32'(MDK_TBL_CMD_READ));
      u_regs.poll(MDK_REG_TBL_STATUS, 32'd1, 32'd0, 0);
      u_regs.read(MDK_REG_TBL_STATUS, status);
      if (status != 32'd2)
        difference($sformatf("space-saving entry %0d, window read: TBL_STATUS %08h", entry,
                             status));
      for (int word = 0; word < 3; word++)
        u_regs.read_check(MDK_REG_TBL_DATA0 + 16'(4 * word),
                          32'(run_value($sformatf("window_word%0d", word), 0)));
    end
  join
endtask

// reports of the meetings, seen at the counter unit's error log port
int pair_next = 0;
int pair_entry = -1;
int pair_quarantine = -1;
int pair_target[int];
longint pair_record[int];
longint pair_tlast[int];
longint pair_own[int];
longint pair_quar[int];
longint pair_window[int];
longint pair_issue[int];
longint tlast_count = 0;

always @(posedge clk) begin
  if (rst_n && s_axis_tvalid && s_axis_tready && s_axis_tlast) begin
    for (int number = 0; number < pair_count; number++)
      if (pair_record[number] == tlast_count) pair_tlast[number] = cycle;
    tlast_count++;
  end
  if (rst_n && pair_count != 0 && u_dut.cnt_err_valid) begin
    for (int number = 0; number < pair_count; number++) begin
      if (int'(u_dut.cnt_err_src) == 8 && int'(u_dut.cnt_err_index) == pair_target[number])
        pair_own[number] = cycle;
    end
    if (pair_next < pair_count) begin
      if (int'(u_dut.cnt_err_src) == 8 && int'(u_dut.cnt_err_index) == pair_quarantine &&
          pair_own.exists(pair_next) && !pair_quar.exists(pair_next))
        pair_quar[pair_next] = cycle;
      if (int'(u_dut.cnt_err_src) == 15 && int'(u_dut.cnt_err_index) == pair_entry &&
          pair_issue.exists(pair_next) && !pair_window.exists(pair_next))
        pair_window[pair_next] = cycle;
    end
  end
end

// the first read goes out at the first record's last beat and measures both
// delays. each later read is aimed at the cycle after the record's own row
// report, moved by 0, -1, 1, -2, 2 and so on, because the window may wait for
// a spare slot of the commit frame
task automatic counter_pair_sweep();
  longint lead;
  longint aim;
  int shift;

  fork
    begin
      lead = 0;
      u_regs.write(MDK_REG_TBL_SEL, 32'(MDK_TBL_SPACE_SAVING));
      u_regs.write(MDK_REG_TBL_INDEX, 32'(pair_entry));
      for (int number = 0; number < pair_count; number++) begin
        while (!pair_tlast.exists(number)) @(posedge clk);
        shift = (number & 1) != 0 ? -(number / 2) : number / 2;
        aim = number == 0 ? cycle : pair_tlast[number] + lead + longint'(shift);
        if (aim < cycle) begin
          difference($sformatf("meeting %0d: the window read is due at cycle %0d, after cycle %0d",
                               number, aim, cycle));
          aim = cycle;
        end
        while (cycle < aim) @(posedge clk);
        pair_issue[number] = cycle;
        pair_window_read(pair_entry);
        while (!pair_quar.exists(number) || !pair_window.exists(number)) @(posedge clk);
        if (number == 0)
          lead = pair_own[0] - pair_tlast[0] + 1 - (pair_window[0] - pair_issue[0]);
        if (pair_window[number] > pair_own[number] && pair_window[number] < pair_quar[number])
          pair_met++;
        $display("meeting %0d: last beat %0d, window read %0d, reports own row %0d, window %0d, quarantine row %0d",
                 number, pair_tlast[number], pair_issue[number], pair_own[number],
                 pair_window[number], pair_quar[number]);
        pair_next = number + 1;

        // the row is written back after its report, so the next upset waits
        repeat (16) @(posedge clk);
        if (number + 1 < pair_count) flip_quarantine_row_bit(int'(run_value("upset_bit", 0)));
        pop_error_log();
      end
      pair_window_busy = 1'b0;
    end
  join
endtask

// sample records meet upsets in their own counter rows and in the quarantine
// row, and the stored copy of a space-saving entry takes an upset that every
// window read of it reports
task automatic counter_pair_upset();
  fork
    begin
      pair_count = int'(run_value("pair_count", 0));
      pair_entry = int'(run_value("window_entry", 0));
      pair_quarantine = int'(run_value("pair_quarantine", 0));
      for (int number = 0; number < pair_count; number++) begin
        pair_target[number] = int'(run_value($sformatf("pair_target%0d", number), 0));
        pair_record[number] = run_value($sformatf("pair_record%0d", number), 0);
        flip_counter_bit(pair_target[number], int'(run_value("upset_bit", 0)));
      end
      flip_quarantine_row_bit(int'(run_value("upset_bit", 0)));
      u_dut.u_cnt.u_ss.u_copy.flip_bit(pair_entry, int'(run_value("space_bit", 0)));
      pair_window_busy = 1'b1;
      fork
        counter_pair_sweep();
      join_none
    end
  join
endtask

// event rows follow the completion rows in the ring entry store. the row of
// the chosen event is written on one edge, and its two bits are inverted
// before the next, unless the same edge already read it through the bypass,
// in which case the next event row is taken
always @(posedge clk) begin
  if (rst_n && ring_pair_target >= 0 && !ring_pair_placed) begin
    if (u_dut.u_rng.u_store.ram_wen && int'(u_dut.u_rng.u_store.ram_waddr) >= RING_PAIR_CPL_ROWS)
    begin
      if (ring_pair_writes >= ring_pair_target && !ring_pair_due &&
          !(u_dut.u_rng.u_store.ram_ren &&
            u_dut.u_rng.u_store.ram_raddr == u_dut.u_rng.u_store.ram_waddr)) begin
        ring_pair_row = int'(u_dut.u_rng.u_store.ram_waddr);
        untrusted_event = ring_pair_writes;
        ring_pair_due = 1'b1;
      end
      ring_pair_writes++;
    end
  end
  if (rst_n && ring_pair_placed && !ring_pair_read) begin
    if (u_dut.u_rng.u_store.ram_ren && int'(u_dut.u_rng.u_store.ram_raddr) == ring_pair_row)
      ring_pair_read = 1'b1;
    else if (u_dut.u_rng.u_store.ram_wen && int'(u_dut.u_rng.u_store.ram_waddr) == ring_pair_row)
      ring_pair_lost = 1'b1;
  end
end

always @(negedge clk) begin
  if (ring_pair_due && !ring_pair_placed) begin
    u_dut.u_rng.u_store.flip_bit(ring_pair_row, int'(run_value("ring_pair_bit0", 0)));
    u_dut.u_rng.u_store.flip_bit(ring_pair_row, int'(run_value("ring_pair_bit1", 0)));
    ring_pair_placed = 1'b1;
    $display("ring store row %0d of event %0d: bits %0d and %0d inverted at cycle %0d",
             ring_pair_row, untrusted_event, run_value("ring_pair_bit0", 0),
             run_value("ring_pair_bit1", 0), cycle);
  end
end

always @(posedge clk) begin
  if (rst_n && u_dut.u_rng.u_cpl_queue.u_done_fifo.fifo_full) cpl_queue_full_cycles++;
  if (rst_n && int'(u_dut.u_rng.u_cpl_queue.q_count) > cpl_queue_most)
    cpl_queue_most = int'(u_dut.u_rng.u_cpl_queue.q_count);
end

`else

task automatic counter_pair_upset();
  $fatal(1, "the counter pair upset needs the RTL hierarchy");
endtask

`endif

// the host holds every write response for a while once the given number of
// records has been taken, so the chunks that close meanwhile finish together
task automatic hold_responses();
  fork
    begin
      while (u_stream.records_sent < int'(run_value("bresp_hold_records", 0))) @(posedge clk);
      u_host.bresp_hold = 1'b1;
      repeat (int'(run_value("bresp_hold_cycles", 0))) @(posedge clk);
      u_host.bresp_hold = 1'b0;
    end
  join
endtask

task automatic check_double_upsets();
  if (pair_count != 0) begin
    $display("%0d of %0d window reports fell between a record's two counter reports", pair_met,
             pair_count);
    if (pair_met == 0) difference("no window report fell between a record's two counter reports");
  end
  if (ring_pair_target >= 0) begin
    if (!ring_pair_placed)
      difference($sformatf("no event row of the ring entry store lived long enough for the upsets, %0d written",
                           ring_pair_writes));
    else if (ring_pair_lost)
      difference($sformatf("ring store row %0d was written again before it was read", ring_pair_row));
    else if (!ring_pair_read)
      difference($sformatf("ring store row %0d was never read", ring_pair_row));
    else
      $display("ring store row %0d with two upsets went out as event %0d", ring_pair_row,
               untrusted_event);
  end
endtask

// the ring unit's completion queue must reach the given number of entries.
// the count of its FIFO of ring writes in flight, whose full state is a
// cover point, is printed beside the most completion-ring writes that the
// host held without a response
task automatic check_cpl_queue_fill();
  if (run_text.exists("cpl_queue_fill")) begin
    $display("completion queue: %0d entries at most, its FIFO of writes in flight full in %0d cycles",
             cpl_queue_most, cpl_queue_full_cycles);
    $display("completion-ring writes without response: %0d at most",
             u_host.most_cpl_unanswered);
    if (cpl_queue_most < int'(run_value("cpl_queue_fill", 0)))
      difference($sformatf("the completion queue held %0d entries at most, not %0d",
                           cpl_queue_most, run_value("cpl_queue_fill", 0)));
  end
endtask
