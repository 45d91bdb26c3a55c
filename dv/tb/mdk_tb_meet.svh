localparam int RECORD_END_LIMIT = 5000;
localparam int STOPPED_CYCLES = 500;
localparam int BUSY_ATTEMPTS = 16;
localparam int WINDOW_GAP = 8;
localparam int FULL_RING_MARGIN = 64;

int free_total = 0;

// records and beats taken at the stream port
int port_records = 0;
int port_beat = 0;

// RUN cleared in mid-record
bit run_stopped = 1'b0;
int stopped_record = -1;
longint beats_while_stopped = 0;
longint offered_while_stopped = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    port_records = 0;
    port_beat = 0;
  end else begin
    if (run_stopped && port_records > stopped_record) begin
      if (s_axis_tvalid) offered_while_stopped++;
      if (s_axis_tvalid && s_axis_tready) beats_while_stopped++;
    end
    if (s_axis_tvalid && s_axis_tready) begin
      if (s_axis_tlast) begin
        port_records++;
        port_beat = 0;
      end else begin
        port_beat++;
      end
    end
  end
end

// the write is issued once the named beat of the record is taken. its
// response must come back before the record's tlast is taken, so the record
// was open for the whole write
task automatic run_stops();
  int count;
  count = int'(run_value("run_stops", 0));
  for (int number = 0; number < count; number++) begin
    int record;
    int beat;
    int waited;
    record = int'(run_value($sformatf("run_stop%0d_record", number), 0));
    beat = int'(run_value($sformatf("run_stop%0d_beat", number), 0));
    do @(negedge clk);
    while (port_records < record || (port_records == record && port_beat < beat));
    if (port_records != record) begin
      difference($sformatf("run stop %0d: record %0d had passed the port before the write",
                           number, record));
      continue;
    end
    stopped_record = record;
    beats_while_stopped = 0;
    offered_while_stopped = 0;
    run_stopped = 1'b1;
    u_regs.write(MDK_REG_CTRL, 32'd0);
    @(negedge clk);
    if (port_records != record)
      difference($sformatf("run stop %0d: record %0d ended before RUN was cleared", number,
                           record));

    // the rest of the record, then nothing
    for (waited = 0; waited < RECORD_END_LIMIT && port_records == record; waited++)
      @(negedge clk);
    if (port_records == record)
      difference($sformatf("run stop %0d: record %0d open %0d cycles after RUN was cleared",
                           number, record, RECORD_END_LIMIT));
    u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_IDLE, 32'd1 << MDK_ST_IDLE, 0);
    repeat (STOPPED_CYCLES) @(posedge clk);
    @(negedge clk);
    run_stopped = 1'b0;
    if (beats_while_stopped != 0)
      difference($sformatf("run stop %0d: %0d beats taken after record %0d with RUN clear",
                           number, beats_while_stopped, record));
    if (offered_while_stopped == 0)
      difference($sformatf("run stop %0d: no beat was offered while RUN was clear", number));
    $display("run stop %0d: RUN cleared at beat %0d of record %0d, %0d cycles offered, none taken",
             number, beat, record, offered_while_stopped);
    u_regs.write(MDK_REG_CTRL, 32'd1);
  end
endtask

// a record waits for a chunk while RUN is cleared, and the block is not idle.
// the scripts check the refusals and bracket them with STATUS reads. the
// window busy attempts run idle and then with records streaming
task automatic idle_meet(input string dir);
  fork
    begin
      while (u_stream.records_sent < int'(run_value("hold_records", 0))) @(posedge clk);
      repeat (300) @(posedge clk);
      u_regs.play({dir, "/meet_stalled.txt"});
      u_regs.write(REG_FREE_PROD, 32'(free_total));
      u_regs.play({dir, "/meet_idle.txt"});
      window_busy_meet(BUSY_ATTEMPTS);
      u_regs.write(MDK_REG_CTRL, 32'd1);
      window_busy_meet(BUSY_ATTEMPTS);
      $display("window busy: %0d of %0d writes met a running read command", window_busy_met,
               2 * BUSY_ATTEMPTS);
      if (window_busy_met == 0) difference("window busy: no register write met a running read");
    end
  join
endtask

// window registers and commands while the window is busy
// each write follows a read command as closely as the port allows, and a
// TBL_STATUS read is presented only once the write is taken. a busy status
// then shows that the write met the running read
int window_busy_met = 0;

task automatic window_busy_meet(input int attempts);
  logic [15:0] table_sel;
  logic [15:0] bucket;
  logic [15:0] addr;
  logic [31:0] data;
  logic [31:0] status;
  logic [1:0] command_resp;
  logic [1:0] resp;

  fork
    begin
      table_sel = 16'(run_value("meet_table", 0));
      bucket = 16'(run_value("meet_bucket", 0));
      u_regs.write(MDK_REG_TBL_SEL, 32'(table_sel));
      u_regs.write(MDK_REG_TBL_INDEX, 32'(bucket));
      for (int attempt = 0; attempt < attempts; attempt++) begin
        case (attempt % 4)
          0: begin
            addr = MDK_REG_TBL_INDEX;
            data = 32'(run_value("meet_other_bucket", 0));
          end
          1: begin
            addr = MDK_REG_TBL_CMD;
            data = 32'(MDK_TBL_CMD_READ);
          end
          2: begin
            addr = MDK_REG_TBL_SEL;
            data = 32'(table_sel ^ 16'd1);
          end
          default: begin
            addr = MDK_REG_TBL_DATA0;
            data = ~32'(run_value("meet_word0", 0));
          end
        endcase
        u_regs.write_pair(MDK_REG_TBL_CMD, 32'(MDK_TBL_CMD_READ), addr, data, MDK_REG_TBL_STATUS,
                          command_resp, resp, status);
        if (command_resp != 2'b00)
          difference($sformatf("window busy: read command got response %0d", command_resp));
        u_regs.poll(MDK_REG_TBL_STATUS, 32'd1, 32'd0, 0);

        // a second read command that was taken keeps the window busy itself
        if (status[0] && !(addr == MDK_REG_TBL_CMD && resp == 2'b00)) begin
          window_busy_met++;
          if (resp != 2'b10)
            difference($sformatf("window busy: write %03h = %08h got response %0d, expected SLVERR",
                                 addr, data, resp));
          u_regs.read_check(MDK_REG_TBL_SEL, 32'(table_sel));
          u_regs.read_check(MDK_REG_TBL_INDEX, 32'(bucket));
          for (int slot = 0; run_text.exists($sformatf("meet_word%0d", slot)); slot++)
            u_regs.read_check(MDK_REG_TBL_DATA0 + 16'(4 * slot),
                              32'(run_value($sformatf("meet_word%0d", slot), 0)));
        end else if (resp == 2'b00) begin
          u_regs.write(MDK_REG_TBL_SEL, 32'(table_sel));
          u_regs.write(MDK_REG_TBL_INDEX, 32'(bucket));
        end
      end
    end
  join
endtask

// window reads of a bucket that every lookup reads, with records streaming
int window_meet_reads = 0;
int window_meet_overlaps = 0;
bit window_meet_running = 1'b0;

task automatic window_meet();
  int records_before;
  window_meet_running = 1'b1;
  u_regs.write(MDK_REG_TBL_SEL, 32'(run_value("meet_table", 0)));
  u_regs.write(MDK_REG_TBL_INDEX, 32'(run_value("meet_bucket", 0)));
  while (!u_stream.done()) begin
    @(negedge clk);
    records_before = port_records;
    u_regs.write(MDK_REG_TBL_CMD, 32'(MDK_TBL_CMD_READ));
    u_regs.poll(MDK_REG_TBL_STATUS, 32'd1, 32'd0, 0);
    @(negedge clk);
    if (port_records != records_before) window_meet_overlaps++;
    window_meet_reads++;
    u_regs.read_check(MDK_REG_TBL_STATUS, 32'd0);
    for (int slot = 0; run_text.exists($sformatf("meet_word%0d", slot)); slot++)
      u_regs.read_check(MDK_REG_TBL_DATA0 + 16'(4 * slot),
                        32'(run_value($sformatf("meet_word%0d", slot), 0)));
    repeat (WINDOW_GAP) @(posedge clk);
  end
  window_meet_running = 1'b0;
endtask

// bursts into a context's next chunk while its closed chunk waits for responses
int chunk_owner[logic [47:0]];
int close_meets = 0;

function automatic logic [47:0] chunk_of(input logic [47:0] addr);
  return addr & ~(48'(run_value("close_meet", 0)) - 48'd1);
endfunction

function automatic void load_chunk_owners();
  chunk_owner.delete();
  foreach (expect_cpl[index]) begin
    logic [47:0] chunk;
    chunk = {expect_cpl[index][79:64], expect_cpl[index][63:32]};
    chunk_owner[chunk] = int'(expect_cpl[index][15:0]);
  end
  foreach (expect_open[addr]) chunk_owner[addr] = expect_open[addr];
endfunction

always @(negedge clk) begin
  if (rst_n && run_text.exists("close_meet") && m_axi_awvalid && m_axi_awready &&
      !u_host.in_ring(m_axi_awaddr) && chunk_owner.exists(chunk_of(m_axi_awaddr))) begin
    logic [47:0] chunk;
    chunk = chunk_of(m_axi_awaddr);
    foreach (u_host.unanswered[index]) begin
      logic [47:0] other;
      other = chunk_of(u_host.unanswered[index].addr);
      if (!u_host.in_ring(u_host.unanswered[index].addr) && other != chunk &&
          chunk_owner.exists(other) && chunk_owner[other] == chunk_owner[chunk]) begin
        close_meets++;
        break;
      end
    end
  end
end

// event-ring writes while the completion ring is full
// the host sees every completion slot new and has not taken them. once the
// longest write response has passed, the block sees the ring full too
longint cpl_full_since = -1;
int full_ring_events = 0;

always @(negedge clk) begin
  if (!rst_n || !run_text.exists("cpl_full_events")) begin
    cpl_full_since = -1;
  end else begin
    if (u_host.new_entries(0) == 1 << u_host.ring_log2[0]) begin
      if (cpl_full_since < 0) cpl_full_since = cycle;
    end else begin
      cpl_full_since = -1;
    end
    if (m_axi_awvalid && m_axi_awready && u_host.in_ring(m_axi_awaddr) &&
        !u_host.in_cpl_ring(m_axi_awaddr) && cpl_full_since >= 0 &&
        cycle - cpl_full_since > longint'(u_host.wlat_max) + longint'(FULL_RING_MARGIN))
      full_ring_events++;
  end
end

// the meetings that the run's folder asks for
task automatic check_meets();
  if (run_text.exists("close_meet")) begin
    $display("close meet: %0d bursts into a next chunk while the closed chunk waited for responses",
             close_meets);
    if (close_meets == 0)
      difference("close meet: no burst to a next chunk while the closed chunk waited");
  end
  if (run_text.exists("cpl_full_events")) begin
    $display("full completion ring: %0d event-ring writes while it was full", full_ring_events);
    if (full_ring_events == 0)
      difference("full completion ring: no event-ring write while the completion ring was full");
  end
  if (run_text.exists("window_meet")) begin
    $display("window meet: %0d window reads, %0d of them while a record passed the port",
             window_meet_reads, window_meet_overlaps);
    if (window_meet_reads == 0 || 2 * window_meet_overlaps < window_meet_reads)
      difference("window meet: fewer than half of the window reads met streaming records");
  end
endtask
