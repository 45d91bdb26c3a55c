// a limit of 0 waits until the watchdog ends the test
task automatic wait_status(input int status_bit, input bit value, input longint limit,
                           output bit seen);
  logic [31:0] status;
  longint started;

  fork
    begin
      started = cycle;
      seen = 1'b0;
      while (!seen && (limit == 0 || cycle - started < limit)) begin
        u_regs.read(MDK_REG_STATUS, status);
        seen = status[status_bit] == value;
        if (!seen) repeat (20) @(posedge clk);
      end
    end
  join
endtask

// each failed completion-ring write stops delivery until the resume command,
// after which the block writes the entry again to the same slot
task automatic resume_ring_errors();
  logic [31:0] producer;
  bit seen;

  fork
    begin
      for (int number = 1; number <= u_host.cpl_err_count; number++) begin
        wait_status(MDK_ST_DELIVERY_STOPPED, 1'b1, 50000, seen);
        if (!seen) begin
          difference($sformatf("ring write error %0d: delivery did not stop, %0d of %0d writes failed",
                               number, u_host.cpl_failures, u_host.cpl_err_count));
          break;
        end
        u_regs.read(REG_CPL_PROD, producer);
        $display("ring write error %0d at %012h: CPL_PROD %0d, host consumer %0d, %0d records sent",
                 number, u_host.failed_addr, producer[15:0], u_host.ring_cons[0],
                 u_stream.records_sent);
        if (run_text.exists("cpl_taken_early") && u_host.ring_cons[0] == producer[15:0])
          difference($sformatf("ring write error %0d: the host had not taken the entry", number));
        compare_register("IRQ_STATUS write error", MDK_REG_IRQ_STATUS,
                         longint'(1) << MDK_IRQ_WRITE_ERROR, 32'd1 << MDK_IRQ_WRITE_ERROR);
        u_regs.write(MDK_REG_IRQ_STATUS, 32'd1 << MDK_IRQ_WRITE_ERROR);
        compare_register("WRITE_ERROR_ADDR_LO", MDK_REG_WRITE_ERROR_ADDR_LO,
                         longint'(u_host.failed_addr[31:0]), '1);
        compare_register("WRITE_ERROR_ADDR_HI", MDK_REG_WRITE_ERROR_ADDR_HI,
                         longint'(u_host.failed_addr[47:32]), 32'hffff);
        repeat (200) @(posedge clk);
        u_regs.write(MDK_REG_CMD, 32'd1 << MDK_CMD_RESUME);
        wait_status(MDK_ST_DELIVERY_STOPPED, 1'b0, 0, seen);
      end

      // the producer index must move on once the rewrite has its response
      repeat (3000) @(posedge clk);
      u_regs.read(REG_CPL_PROD, producer);
      $display("after the last resume: CPL_PROD %0d, host consumer %0d, %0d completion-ring bursts",
               producer[15:0], u_host.ring_cons[0], u_host.cpl_bursts);
    end
  join
endtask

// the run must have filled the shared slots of the tracker
task automatic check_tracker_fill();
  fork
    begin
      $display("bursts outstanding at most %0d, %0d completion-ring writes in the reserve",
               u_host.most_outstanding, u_host.reserve_writes);
      if (u_host.most_outstanding < u_host.SHARED_SLOTS)
        difference($sformatf("only %0d bursts were outstanding at once", u_host.most_outstanding));
      if (u_host.reserve_writes == 0)
        difference("no completion-ring write went out with the shared slots all taken");
    end
  join
endtask
