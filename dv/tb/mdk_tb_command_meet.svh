// the first flush is taken while the block is idle. further flush commands
// go in while STATUS shows the flush busy, and each gets OKAY, or SLVERR in a
// cycle in which the flush's own completions leave the block not idle. no
// second flush starts, so the rings hold the completions of one flush, as the
// comparison with the model at the end of the run checks
task automatic flush_meet(input logic [31:0] chunk_size);
  logic   [31:0] status;
  logic   [ 1:0] resp;
  int            during;
  int            okay;
  int            refused;
  longint        ended;

  fork
    begin
      wait_free_cons(int'(run_value("flush_free_cons", 0)));
      u_regs.write(MDK_REG_CTRL, 32'd0);
      u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_IDLE, 32'd1 << MDK_ST_IDLE, 0);
      u_regs.write(MDK_REG_CMD, 32'd1 << MDK_CMD_FLUSH);
      during  = 0;
      okay    = 0;
      refused = 0;
      forever begin
        u_regs.read(MDK_REG_STATUS, status);
        if (!status[MDK_ST_FLUSH_BUSY]) break;
        u_regs.acquire();
        u_regs.write_raw(MDK_REG_CMD, 32'd1 << MDK_CMD_FLUSH, resp);
        u_regs.release_bus();
        if (resp == u_regs.RESP_OKAY) okay++;
        else if (resp == u_regs.RESP_SLVERR) refused++;
        else difference($sformatf("flush command during a flush got response %0d", resp));
        u_regs.read(MDK_REG_STATUS, status);
        if (status[MDK_ST_FLUSH_BUSY]) during++;
      end
      if (during == 0) difference("no flush command went in while a flush ran");

      // a second flush would keep the busy bit set for a whole context pass
      ended = cycle;
      while (cycle - ended < 2 * MDK_CTX_COUNT) begin
        u_regs.read(MDK_REG_STATUS, status);
        if (status[MDK_ST_FLUSH_BUSY]) begin
          difference("a second flush started after flush commands during a flush");
          break;
        end
        repeat (20) @(posedge clk);
      end

      u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_QUIESCENT, 32'd1 << MDK_ST_QUIESCENT, 0);
      u_regs.write(MDK_REG_CHUNK_SIZE, chunk_size);
      u_regs.read_check(MDK_REG_CHUNK_SIZE, chunk_size);
      $display("flush with %0d flush commands while it ran (%0d OKAY, %0d SLVERR), %0d records",
               during, okay, refused, u_stream.records_sent);
      u_regs.write(MDK_REG_CTRL, 32'd1);
    end
  join
endtask

// further drain commands go in early in each drain of the drain test, well
// before a pass over every counter row can end, with STATUS showing the drain
// busy before and after each. they get OKAY and are ignored, so the drain
// check still finds one drain-done event per drain issued
int drain_meetings = 0;

task automatic drain_meet_watch();
  logic   [31:0] status;
  logic   [ 1:0] resp;
  longint        started;

  fork
    begin
      for (int drain = 0; drain < 2; drain++) begin
        while (drains_issued <= drain) @(posedge clk);
        started = cycle;
        for (int command = 0; command < 4; command++) begin
          u_regs.read(MDK_REG_STATUS, status);
          if (!status[MDK_ST_DRAIN_BUSY] || cycle - started > MDK_CTX_COUNT / 4) break;
          u_regs.acquire();
          u_regs.write_raw(MDK_REG_CMD, 32'd1 << MDK_CMD_DRAIN, resp);
          u_regs.release_bus();
          if (resp != u_regs.RESP_OKAY)
            difference($sformatf("drain command during a drain got response %0d", resp));
          u_regs.read(MDK_REG_STATUS, status);
          if (status[MDK_ST_DRAIN_BUSY]) drain_meetings++;
          repeat (40) @(posedge clk);
        end
      end
      if (drain_meetings == 0) difference("no drain command went in while a drain ran");
      $display("%0d drain commands while a drain ran", drain_meetings);
    end
  join
endtask

task automatic drain_meet_start();
  fork
    drain_meet_watch();
  join_none
endtask
