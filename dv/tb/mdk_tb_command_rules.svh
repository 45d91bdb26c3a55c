int rule_drains = 0;

task automatic expect_status(input string what, input int status_bit, input bit value);
  logic [31:0] status;

  fork
    begin
      u_regs.read(MDK_REG_STATUS, status);
      if (status[status_bit] != value)
        difference($sformatf("%s: STATUS %02h, expected bit %0d at %0d", what, status, status_bit,
                             value));
    end
  join
endtask

// the flush of the folder is given in steps that meet other requests. the
// outcome the model predicts still holds, because every refused write changes
// nothing, the accepted flush keeps the chunk size and the drains are counted
// apart at the end
task automatic command_rules();
  logic [31:0] status;
  logic [31:0] records_in;
  logic [31:0] records_start;
  int committed;
  int count;
  int entered;
  int polls;

  fork
    begin
      wait_free_cons(int'(run_value("flush_free_cons", 0)));

      // a command write with the flush bit while RUN is set
      expect_status("RUN set", MDK_ST_IDLE, 1'b0);
      u_regs.write_refused(MDK_REG_CMD, 32'hf);
      repeat (40) @(posedge clk);
      expect_status("refused command word", MDK_ST_DRAIN_BUSY, 1'b0);
      expect_status("refused command word", MDK_ST_FLUSH_BUSY, 1'b0);

      // a flush while a drain runs
      u_regs.write(MDK_REG_CTRL, 32'd0);
      u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_IDLE, 32'd1 << MDK_ST_IDLE, 0);
      u_regs.write(MDK_REG_CMD, 32'd1 << MDK_CMD_DRAIN);
      rule_drains++;
      u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_DRAIN_BUSY, 32'd1 << MDK_ST_DRAIN_BUSY, 8);
      expect_status("drain running", MDK_ST_IDLE, 1'b0);
      u_regs.write_refused(MDK_REG_CMD, 32'd1 << MDK_CMD_FLUSH);
      u_regs.write_refused(MDK_REG_CMD, (32'd1 << MDK_CMD_FLUSH) | (32'd1 << MDK_CMD_DRAIN));
      expect_status("flush refused in a drain", MDK_ST_DRAIN_BUSY, 1'b1);
      repeat (40) @(posedge clk);
      expect_status("flush refused in a drain", MDK_ST_FLUSH_BUSY, 1'b0);
      u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_DRAIN_BUSY, 32'd0, 0);
      u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_IDLE, 32'd1 << MDK_ST_IDLE, 0);

      // a drain while the flush runs
      u_regs.write(MDK_REG_CMD, 32'd1 << MDK_CMD_FLUSH);
      expect_status("flush started", MDK_ST_FLUSH_BUSY, 1'b1);
      u_regs.write(MDK_REG_CMD, 32'd1 << MDK_CMD_DRAIN);
      rule_drains++;
      u_regs.read(MDK_REG_STATUS, status);
      if (!status[MDK_ST_FLUSH_BUSY] || !status[MDK_ST_DRAIN_BUSY])
        difference($sformatf("drain in a flush: STATUS %02h, expected both busy", status));

      // RUN set while the flush runs. records enter but none commits until the
      // flush ends
      committed_records(committed);
      u_regs.read(MDK_REG_RECORDS_IN, records_start);
      u_regs.write(MDK_REG_CTRL, 32'd1);
      expect_status("RUN set in a flush", MDK_ST_FLUSH_BUSY, 1'b1);
      u_stream.stop_after = -1;
      entered = 0;
      polls = 0;
      forever begin
        committed_records(count);
        u_regs.read(MDK_REG_RECORDS_IN, records_in);
        u_regs.read(MDK_REG_STATUS, status);
        if (!status[MDK_ST_FLUSH_BUSY]) break;
        polls++;
        if (count != committed)
          difference($sformatf("%0d records committed while the flush ran", count - committed));
        entered = int'(records_in - records_start);
        repeat (50) @(posedge clk);
      end
      $display("command rules: %0d records entered in %0d polls while the flush ran", entered,
               polls);
      if (entered == 0) difference("no record entered the block while the flush ran");
    end
  join
endtask

// each context's posts and residual row add up to the model's, whatever the
// drains took. the seen events then stand as expected
task automatic check_command_rules();
  int totals[int][6];
  int markers;

  fork
    begin
      markers = 0;
      foreach (expect_rows[context_number, field])
        totals[context_number][field] = expect_rows[context_number][field];
      foreach (expect_evt[index]) begin
        int context_number;
        context_number = int'(expect_evt[index][23:8]);
        if (int'(expect_evt[index][7:0]) != EVT_TYPE_COUNTERS) continue;
        for (int field = 0; field < 6; field++) begin
          if (!totals.exists(context_number)) totals[context_number] = '{0, 0, 0, 0, 0, 0};
          totals[context_number][field] += event_field(expect_evt[index], field);
        end
      end

      foreach (u_host.seen_evt[index]) begin
        int kind;
        int context_number;
        kind = int'(u_host.seen_evt[index][7:0]);
        context_number = int'(u_host.seen_evt[index][23:8]);
        if (kind == EVT_TYPE_DRAIN_DONE) begin
          markers++;
        end else if (kind != EVT_TYPE_COUNTERS || context_number >= MDK_CTX_COUNT) begin
          difference($sformatf("event %0d: type %0d context %0d", index, kind, context_number));
        end else begin
          if (!totals.exists(context_number)) totals[context_number] = '{0, 0, 0, 0, 0, 0};
          for (int field = 0; field < 6; field++)
            totals[context_number][field] -= event_field(u_host.seen_evt[index], field);
        end
      end
      if (markers != rule_drains)
        difference($sformatf("%0d drain-done events for %0d accepted drains", markers,
                             rule_drains));

      expect_rows.delete();
      foreach (totals[context_number]) begin
        bit kept;
        kept = 1'b0;
        for (int field = 0; field < 6; field++) begin
          if (totals[context_number][field] < 0)
            difference($sformatf("context %0d field %0d: %0d more posted than the model counted",
                                 context_number, field, -totals[context_number][field]));
          if (totals[context_number][field] != 0) kept = 1'b1;
        end
        if (kept) expect_rows[context_number] = totals[context_number];
      end
      $display("command rules: %0d events for %0d model events, %0d drain-done events",
               u_host.seen_evt.size(), expect_evt.size(), markers);
      expect_evt = u_host.seen_evt;
      if (expect_misc.exists("evt_prod")) expect_misc["evt_prod"] = u_host.seen_evt.size() % 65536;
    end
  join
endtask
