localparam int PARITY_UPSET_BIT = 9;
localparam longint PARITY_WAIT_CYCLES = 20000;
localparam longint ERROR_QUIET_CYCLES = 2000;

// record bursts that get SLVERR, by address
task automatic load_write_errors(input string dir);
  int file;
  string line;
  logic [47:0] address;

  fork
    begin
      u_host.bresp_err_addrs.delete();
      file = $fopen({dir, "/write_errors.txt"}, "r");
      if (file != 0) begin
        while ($fgets(line, file) > 0) begin
          if (line.len() < 2 || line.getc(0) == "#") continue;
          if ($sscanf(line, "%h", address) != 1)
            $fatal(1, "%s/write_errors.txt: bad line %s", dir, line);
          u_host.bresp_err_addrs[address] = 1'b1;
        end
        $fclose(file);
      end
    end
  join
endtask

// error responses given to record bursts
int bresp_errors_seen = 0;
longint last_bresp_error = 0;

always @(posedge clk) begin
  if (rst_n && m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00) begin
    bresp_errors_seen++;
    last_bresp_error = cycle;
  end
end

// Each failed burst stops delivery until resume. Failures close together can
// fall into one stop, so the block is resumed whenever it reads as stopped
// until every error response has been given and some time has passed. It runs
// from the start of traffic, because a pause for a command waits for every
// record sent before it to commit.
bit write_errors_resumed = 1'b0;

task automatic resume_write_errors();
  logic [31:0] status;
  int expected;
  int stops;

  fork
    begin
      write_errors_resumed = 1'b0;
      expected = int'(run_value("write_error_count", 0));
      stops = 0;
      forever begin
        u_regs.read(MDK_REG_STATUS, status);
        if (status[MDK_ST_DELIVERY_STOPPED]) begin
          stops++;
          compare_register("IRQ_STATUS write error", MDK_REG_IRQ_STATUS,
                           longint'(1) << MDK_IRQ_WRITE_ERROR, 32'd1 << MDK_IRQ_WRITE_ERROR);
          repeat (200) @(posedge clk);
          u_regs.write(MDK_REG_CMD, 32'd1 << MDK_CMD_RESUME);
          repeat (20) @(posedge clk);
        end else if (bresp_errors_seen >= expected && cycle - last_bresp_error > ERROR_QUIET_CYCLES) begin
          break;
        end else begin
          repeat (50) @(posedge clk);
        end
      end
      if (bresp_errors_seen != expected)
        difference($sformatf("%0d error responses given, expected %0d", bresp_errors_seen,
                             expected));
      if (stops == 0)
        difference($sformatf("delivery never read as stopped after %0d failed bursts",
                             bresp_errors_seen));
      $display("delivery stopped %0d times for %0d failed bursts, resumed each time", stops,
               bresp_errors_seen);
      write_errors_resumed = 1'b1;
    end
  join
endtask

`ifndef MDK_GLS

// write buffer rows written and read while the target record goes through
bit wbuf_watch = 1'b0;
int wbuf_written[$];
bit wbuf_was_read[int];
int parity_commits = 0;

always @(posedge clk) begin
  if (wbuf_watch) begin
    if (u_dut.u_axw.u_wr.u_wb_ram.ram_ren)
      wbuf_was_read[int'(u_dut.u_axw.u_wr.u_wb_ram.ram_raddr)] = 1'b1;
    if (u_dut.u_axw.u_wr.u_wb_ram.ram_wen) begin
      wbuf_written.push_back(int'(u_dut.u_axw.u_wr.u_wb_ram.ram_waddr));
      wbuf_was_read.delete(int'(u_dut.u_axw.u_wr.u_wb_ram.ram_waddr));
    end
    if (u_dut.act_cmt_valid && u_dut.ctx_cmt_ready) parity_commits++;
  end
end

// The upset byte reaches W with its stored parity, which the manager
// checker's a_w_parity rejects. Verilator's $assertoff takes no scope, so every
// assertion rests for the cycles in which that one beat is on W, and a second
// beat with bad parity is not excused.
bit parity_excuse = 1'b0;
bit asserts_resting = 1'b0;
int excused_beats = 0;

always @(negedge clk) begin
  if (parity_excuse) begin
    bit bad;
    bad = 1'b0;
    for (int lane = 0; lane < 32; lane++)
      if (!(^{m_axi_wdata[8*lane+:8], m_axi_wuser[lane]})) bad = 1'b1;
    if (m_axi_wvalid && bad && excused_beats == 0) begin
      if (!asserts_resting) $assertoff;
      asserts_resting = 1'b1;
      if (m_axi_wready) excused_beats++;
    end else if (asserts_resting) begin
      $asserton;
      asserts_resting = 1'b0;
    end
  end
end

always @(negedge u_host.watch_on) begin
  if (parity_excuse)
    $display("write buffer upset: %0d W beat with bad parity excused", excused_beats);
end

// parity error after commit
// every earlier record has settled, so the stream sends the target record
// alone with W ready held low. once it has committed and all its rows are
// written, the last row that W has not read takes the upset
task automatic data_parity_upset();
  int beats;
  int row;
  longint started;
  bit placed;

  fork
    begin
      beats = int'(run_value("parity_beats", 0));
      wbuf_written.delete();
      wbuf_was_read.delete();
      parity_commits = 0;
      u_host.w_hold = 1'b1;
      wbuf_watch = 1'b1;
      u_stream.stop_after = int'(run_value("parity_stop_beats", 0));
      started = cycle;
      placed = 1'b0;
      while (!placed && cycle - started < PARITY_WAIT_CYCLES) begin
        @(negedge clk);
        if (parity_commits == 0 || wbuf_written.size() < beats) continue;
        for (int index = wbuf_written.size() - 1; index >= 0 && !placed; index--) begin
          row = wbuf_written[index];
          if (!wbuf_was_read.exists(row)) begin
            u_dut.u_axw.u_wr.u_wb_ram.flip_bit(row, PARITY_UPSET_BIT);
            parity_excuse = 1'b1;
            placed = 1'b1;
            // the log names the write buffer row, which only the bench knows
            foreach (expect_errlog[entry])
              if (expect_errlog[entry][47:32] == 16'd9 && expect_errlog[entry][31:16] == '1)
                expect_errlog[entry][31:16] = 16'(row);
          end
        end
        if (!placed) break;
      end
      wbuf_watch = 1'b0;
      u_host.w_hold = 1'b0;
      if (!placed)
        difference($sformatf("no unread write buffer row of the committed record: %0d commits, %0d rows written",
                             parity_commits, wbuf_written.size()));
      else
        $display("write buffer row %0d bit %0d upset after the commit of record %0d",
                 row, PARITY_UPSET_BIT, run_value("pause_records", 0));
    end
  join
endtask

`else

task automatic data_parity_upset();
  $fatal(1, "the write buffer upset needs the RTL hierarchy");
endtask

`endif
