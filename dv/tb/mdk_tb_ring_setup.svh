localparam logic [15:0] REG_CPL_CONS = 16'h0150;
localparam logic [15:0] REG_EVT_CONS = 16'h0170;

// the host driver has taken every entry so far and written its consumer index
task automatic ring_setup_host_done();
  while (u_host.ring_waiting[0] || u_host.ring_waiting[1] || u_host.cons_writes.size() != 0 ||
         cons_busy)
    @(posedge clk);
endtask

// RUN clear, drain and flush, and every entry of the old rings taken. the
// prefetch stops reading with RUN clear, so it must hold its entries first.
// with setup_lag the host takes the drain and flush entries without writing
// its consumer indices
task automatic ring_setup_quiesce();
  bit lag;

  fork
    begin
      lag = run_text.exists("setup_lag");
      wait_free_cons(int'(run_value("free_first", 0)));
      u_regs.write(MDK_REG_CTRL, 32'd0);
      u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_IDLE, 32'd1 << MDK_ST_IDLE, 0);
      if (lag) begin
        ring_setup_host_done();
        u_host.watch_on = 1'b0;
      end
      u_regs.write(MDK_REG_CMD, 32'd1 << MDK_CMD_DRAIN);
      u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_DRAIN_BUSY, 32'd0, 0);
      u_regs.write(MDK_REG_CMD, 32'd1 << MDK_CMD_FLUSH);
      u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_FLUSH_BUSY, 32'd0, 0);
      while (!lag && (u_host.seen_cpl.size() < int'(run_value("setup_cpl", 0)) ||
                      u_host.seen_evt.size() < int'(run_value("setup_evt", 0))))
        @(posedge clk);
      ring_setup_host_done();
      while (u_host.outstanding() != 0) @(posedge clk);
      u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_QUIESCENT, 32'd1 << MDK_ST_QUIESCENT, 0);
      u_host.watch_on = 1'b0;
      if (lag) begin
        u_host.take_entries(0);
        u_host.take_entries(1);
      end
      $display("ring set-up after %0d records: %0d completions and %0d events taken",
               u_stream.records_sent, u_host.seen_cpl.size(), u_host.seen_evt.size());
    end
  join
endtask

// a ring cleared to zero, so that no slot reads as new before it is written
task automatic ring_setup_clear(input int ring, input logic [47:0] base, input int log2_size);
  for (int slot = 0; slot < (1 << log2_size); slot++) begin
    logic [47:0] addr;
    addr = base + 48'(16 * slot);
    u_host.poke_bytes(addr, 64'd0, 8);
    u_host.poke_bytes(addr + 48'd8, 64'd0, 8);
    u_host.entry_written.delete(addr);
  end
  u_host.ring_base[ring] = base;
  u_host.ring_log2[ring] = log2_size;
  u_host.ring_waiting[ring] = 1'b0;
endtask

// the host starts from the producer index it reads, as software does, and
// writes it to the consumer index
task automatic ring_setup_adopt(input int ring, input logic [15:0] prod_addr,
                                input logic [15:0] cons_addr);
  logic [31:0] producer;

  fork
    begin
      u_regs.read(prod_addr, producer);
      u_host.ring_cons[ring] = producer[15:0];
      u_regs.write(cons_addr, {16'd0, producer[15:0]});
      $display("ring %0d set up: producer index %0d, first entry expected at slot %0d with phase %0d",
               ring, producer[15:0], int'(producer[15:0]) & ((1 << u_host.ring_log2[ring]) - 1),
               ((int'(producer[15:0]) >> u_host.ring_log2[ring]) & 1) == 0);
    end
  join
endtask

// the new free ring is filled from its producer index on
task automatic ring_setup_free(input string dir);
  int file;
  string line;
  int slot;
  logic [63:0] entry;

  fork
    begin
      file = $fopen({dir, "/free_setup.txt"}, "r");
      if (file != 0) begin
        u_host.free_base = 48'(run_value("new_free_base", 0));
        u_host.free_log2 = int'(run_value("new_free_log2", 1));
        while ($fgets(line, file) > 0) begin
          if (line.len() < 2 || line.getc(0) == "#") continue;
          if ($sscanf(line, "%h %h", slot, entry) != 2)
            $fatal(1, "%s/free_setup.txt: bad line %s", dir, line);
          u_host.poke_bytes(u_host.free_base + 48'(8 * slot), entry, 8);
        end
        $fclose(file);
      end
      u_regs.write(REG_FREE_PROD, 32'(run_value("setup_free_prod", 0)));
    end
  join
endtask

task automatic ring_setup(input string dir);
  fork
    begin
      ring_setup_quiesce();
      if (run_text.exists("new_cpl_base"))
        ring_setup_clear(0, 48'(run_value("new_cpl_base", 0)), int'(run_value("new_cpl_log2", 1)));
      if (run_text.exists("new_evt_base"))
        ring_setup_clear(1, 48'(run_value("new_evt_base", 0)), int'(run_value("new_evt_log2", 1)));
      u_regs.play({dir, "/ring_setup.txt"});
      ring_setup_adopt(0, REG_CPL_PROD, REG_CPL_CONS);
      ring_setup_adopt(1, REG_EVT_PROD, REG_EVT_CONS);
      ring_setup_free(dir);
      u_host.watch_on = 1'b1;
      u_regs.write(MDK_REG_CTRL, 32'd1);
    end
  join
endtask
