module tb_top;

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_regs.vh"
  `include "mdk_ring.vh"

  localparam int RESET_CYCLES = 16;
  localparam longint QUIET_CYCLES = 2000;
  localparam int PRINT_LIMIT = 40;
  localparam logic [15:0] REG_CPL_PROD = 16'h014c;
  localparam logic [15:0] REG_EVT_PROD = 16'h016c;
  localparam logic [15:0] REG_FREE_PROD = 16'h018c;
  localparam logic [15:0] REG_FREE_CONS = 16'h0190;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // ports
  logic         s_axis_tvalid;
  logic         s_axis_tready;
  logic [255:0] s_axis_tdata;
  logic [ 31:0] s_axis_tkeep;
  logic         s_axis_tlast;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [ 47:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [255:0] m_axi_wdata;
  logic [ 31:0] m_axi_wstrb;
  logic [ 31:0] m_axi_wuser;
  logic         m_axi_wlast;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [ 47:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [255:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         s_axil_awvalid;
  logic         s_axil_awready;
  logic [ 15:0] s_axil_awaddr;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  logic [ 31:0] s_axil_wdata;
  logic [  3:0] s_axil_wstrb;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  logic [ 15:0] s_axil_araddr;
  logic         s_axil_rvalid;
  logic         s_axil_rready;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;
  logic         irq;

  mdk_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wuser   (m_axi_wuser),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  mdk_tb_stream u_stream (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast)
  );

  mdk_tb_host u_host (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  mdk_tb_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp)
  );

  `include "mdk_tb_random.svh"

  // the sequence and check tasks run their bodies as a forked process that the
  // caller joins. tasks are inlined at every call, and each fork compiles as a
  // C++ function of its own, so the main process is no longer one huge function
`ifdef MDK_GLS
  `include "mdk_gls_backdoor.svh"
`else
  `include "mdk_tb_backdoor.svh"
`endif
  `include "mdk_tb_files.svh"
  `include "mdk_tb_compare.svh"
  `include "mdk_tb_space.svh"
  `include "mdk_tb_drain.svh"
  `include "mdk_tb_command_meet.svh"
  `include "mdk_tb_protocol.svh"
  `include "mdk_tb_directed.svh"
  `include "mdk_tb_meet.svh"
  `include "mdk_tb_command_rules.svh"
  `include "mdk_tb_double_upset.svh"
  `include "mdk_tb_write_fail.svh"
  `include "mdk_tb_ring_setup.svh"
  `include "mdk_tb_drain_posts.svh"

  // cycle count and watchdog
  longint cycle = 0;
  longint deadline = 0;
  string phase_name = "reset";

  always @(posedge clk) begin
    cycle++;
    if (deadline != 0 && cycle > deadline) begin
      $display("watchdog in %s at cycle %0d: beats %0d of %0d, bursts outstanding %0d",
               phase_name, cycle, u_stream.beats_sent, u_stream.beat_count(),
               u_host.outstanding());
      $display("watchdog: completions %0d of %0d, events %0d of %0d", u_host.seen_cpl.size(),
               expect_cpl.size(), u_host.seen_evt.size(), expect_evt.size());
      $display("watchdog: %0d completion-ring bursts, %0d of them failed", u_host.cpl_bursts,
               u_host.cpl_failures);
      $fatal(1, "test did not finish within %0d cycles", run_value("watchdog", 0));
    end
  end

  // no port moves while reset is asserted
  int reset_faults = 0;

  function automatic void check_quiet(input string when);
    if (s_axis_tready || m_axi_awvalid || m_axi_wvalid || m_axi_bready || m_axi_arvalid ||
        m_axi_rready || s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready ||
        s_axil_rvalid || irq) begin
      reset_faults++;
      if (reset_faults <= PRINT_LIMIT) begin
        $display("ERROR: %s, an output is high: tready %b aw %b w %b bready %b ar %b rready %b",
                 when, s_axis_tready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid,
                 m_axi_rready);
        $display("ERROR: %s, registers awready %b wready %b bvalid %b arready %b rvalid %b irq %b",
                 when, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
                 s_axil_rvalid, irq);
      end
    end
  endfunction

  always @(negedge clk) begin
    if (!rst_n) check_quiet("during reset");
  end

  // the first cycle after a reset carries a register request
  logic rst_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !rst_seen && !s_axil_arvalid) begin
      reset_faults++;
      $display("ERROR: no register request in the first cycle after reset");
    end
    rst_seen <= rst_n;
  end

  // throughput window, from the first accepted beat to the last
  longint first_accept = -1;
  longint last_accept = -1;
  longint accepted_beats = 0;
  longint w_beats = 0;
  longint w_at_first = 0;
  longint w_at_last = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_axis_tvalid && s_axis_tready) begin
        if (first_accept < 0) begin
          first_accept = cycle;
          w_at_first = w_beats;
        end
        last_accept = cycle;
        accepted_beats++;
      end
      if (m_axi_wvalid && m_axi_wready) w_beats++;
      if (s_axis_tvalid && s_axis_tready) w_at_last = w_beats;
    end
  end

  // earlier windows of the phase, closed at restructuring pauses
  longint closed_clocks = 0;
  longint closed_beats = 0;
  longint closed_w_beats = 0;

  task automatic close_throughput();
    if (first_accept >= 0) begin
      closed_clocks += last_accept - first_accept + 1;
      closed_beats += accepted_beats;
      closed_w_beats += w_at_last - w_at_first;
    end
    first_accept = -1;
    last_accept = -1;
    accepted_beats = 0;
  endtask

  task automatic restart_throughput();
    first_accept = -1;
    last_accept = -1;
    accepted_beats = 0;
    closed_clocks = 0;
    closed_beats = 0;
    closed_w_beats = 0;
  endtask

  task automatic report_throughput();
    longint window;
    longint beats;
    longint w_total;
    close_throughput();
    window = closed_clocks;
    beats = closed_beats;
    w_total = closed_w_beats;
    if (window <= 0) return;
    $display("ingress acceptance %0.2f%% (%0d beats in %0d clocks)",
             100.0 * real'(beats) / real'(window), beats, window);
    $display("W utilization %0.2f%% (%0d beats in %0d clocks)",
             100.0 * real'(w_total) / real'(window), w_total, window);
  endtask

  // read structure changes at record boundaries, each with the block idle
  longint restructure_beats[$];
  string restructure_scripts[$];

  task automatic load_restructure(input string dir);
    int file;
    string line;
    string script;
    longint beats;
    restructure_beats.delete();
    restructure_scripts.delete();
    file = $fopen({dir, "/restructure.txt"}, "r");
    if (file == 0) return;
    while ($fgets(line, file) > 0) begin
      if (line.len() < 2 || line.getc(0) == "#") continue;
      if ($sscanf(line, "%h %s", beats, script) != 2)
        $fatal(1, "%s/restructure.txt: bad line %s", dir, line);
      restructure_beats.push_back(beats);
      restructure_scripts.push_back({dir, "/", script});
    end
    $fclose(file);
  endtask

  task automatic restructure_pauses();
    fork
      begin
        while (restructure_beats.size() != 0) begin
          while (longint'(u_stream.beats_sent) < restructure_beats[0]) @(posedge clk);
          if (first_accept >= 0)
            $display("block before %0d beats: acceptance %0.2f%% (%0d beats in %0d clocks)",
                     restructure_beats[0],
                     100.0 * real'(accepted_beats) / real'(last_accept - first_accept + 1),
                     accepted_beats, last_accept - first_accept + 1);
          close_throughput();
          u_regs.play(restructure_scripts.pop_front());
          void'(restructure_beats.pop_front());
          u_stream.stop_after = restructure_beats.size() != 0 ? int'(restructure_beats[0]) : -1;
        end
      end
    join
  endtask

  // consumer index writes from the host driver
  bit cons_enable = 1'b0;
  bit cons_busy = 1'b0;

  initial begin
    forever begin
      @(posedge clk);
      if (cons_enable && rst_n && u_host.cons_writes.size() != 0) begin
        logic [47:0] request;
        cons_busy = 1'b1;
        request = u_host.cons_writes.pop_front();
        u_regs.write(request[47:32], request[31:0]);
        cons_busy = 1'b0;
      end
    end
  end

  // reset and the first access after it
  // the first reset falls before the first clock edge. assertions stay off
  // over that edge, because a flop that powers up with its reset already
  // asserted sees no reset edge in simulation and clears only on the clock.
  // a later reset falls inside the low half of the clock, away from both edges
  task automatic apply_reset(input bit power_up);
    if (power_up) $assertoff;
    else @(negedge clk);
    #1;
    rst_n <= 1'b0;
    u_stream.playing = 1'b0;
    if (power_up) begin
      @(posedge clk);
      #1;
      $asserton;
    end

    // the reset is asynchronous, so the ports close before the next edge
    if (!power_up) begin
      #1;
      check_quiet("just after reset was asserted, before a clock edge");
    end
    repeat (RESET_CYCLES) @(posedge clk);
  endtask

  // the identification value comes from the model, so a wrong constant in the
  // register include cannot pass
  logic [31:0] id_expected = '0;

  task automatic release_reset();
    rst_n <= 1'b1;
    u_regs.read_at_release(MDK_REG_ID, id_expected);
  endtask

  // fault injection at a pause in the stream
  localparam int UPSET_CONTEXT = 1;
  localparam int UPSET_COUNTER = 2;
  localparam int UPSET_PREFETCH = 3;
  localparam int UPSET_BUCKET = 4;
  localparam int UPSET_SPACE = 5;
  localparam int UPSET_COUNTER_PAIR = 6;
  localparam int UPSET_DATA_PARITY = 7;
  localparam longint SETTLE_CYCLES = 500;

  // every record sent so far has committed and its writes have their
  // responses, so the next record to read the upset state is known
  task automatic settle(input int records);
    logic [31:0] count[5];
    longint fill;

    fork
      begin
        fill = run_value("prefetch_fill", -1);
        if (fill >= 0) u_regs.poll(REG_FREE_CONS, 32'hffff, 32'(fill), 0);
        forever begin
          u_regs.read(MDK_REG_RECORDS_IN, count[0]);
          u_regs.read(MDK_REG_MALFORMED, count[1]);
          u_regs.read(MDK_REG_DELIVERED, count[2]);
          u_regs.read(MDK_REG_DROPPED, count[3]);
          u_regs.read(MDK_REG_QUARANTINED, count[4]);
          if (count[0] == 32'(records) && count[1] + count[2] + count[3] + count[4] == count[0]) break;
        end
        while (u_host.outstanding() != 0 || u_host.cycle - u_host.last_write_cycle < SETTLE_CYCLES)
          @(posedge clk);
      end
    join
  endtask

  // the window returns the bucket as stored and reports its parity error, also
  // after lookups have read it
  task automatic check_upset_bucket();
    int slot;

    fork
      begin
        slot = int'(run_value("upset_slot", 0));
        u_regs.write(MDK_REG_TBL_SEL, 32'(run_value("upset_table", 0)));
        u_regs.write(MDK_REG_TBL_INDEX, 32'(run_value("upset_index", 0)));
        u_regs.write(MDK_REG_TBL_CMD, 32'(MDK_TBL_CMD_READ));
        u_regs.poll(MDK_REG_TBL_STATUS, 32'd1, 32'd0, 0);
        u_regs.read_check(MDK_REG_TBL_STATUS, 32'd2);
        u_regs.read_check(MDK_REG_TBL_DATA0 + 16'(4 * slot), 32'(run_value("upset_word", 0)));
      end
    join
  endtask

  task automatic apply_upset();
    int kind;
    int index;
    int bit_index;
    int slot;
    int table_sel;

    fork
      begin
        kind = int'(run_value("upset_kind", 0));
        index = int'(run_value("upset_index", 0));
        bit_index = int'(run_value("upset_bit", 0));
        slot = int'(run_value("upset_slot", 0));
        table_sel = int'(run_value("upset_table", 0));
        $display("upset %0d at index %0h bit %0d after %0d records", kind, index, bit_index,
                 u_stream.records_sent);
        case (kind)
          UPSET_CONTEXT: flip_context_bit(index, bit_index);
          UPSET_COUNTER: flip_counter_bit(index, bit_index);
          UPSET_PREFETCH: flip_prefetch_bit(index, longint'(u_host.free_base), bit_index);
          UPSET_BUCKET: begin
            flip_bucket_bit(table_sel, index,
                            slot * (table_sel == 4 ? MDK_PS_W : MDK_BCS_W) + bit_index);
            check_upset_bucket();
          end
          UPSET_SPACE: space_upset();
          UPSET_COUNTER_PAIR: counter_pair_upset();
          UPSET_DATA_PARITY: data_parity_upset();
          default: $fatal(1, "unknown upset kind %0d", kind);
        endcase
      end
    join
  endtask

  // the prefetch is full once the consumer index reaches the model's count and
  // then stays put. a different count is a difference, and the test goes on
  task automatic wait_free_cons(input int expected);
    logic [31:0] value;
    logic [31:0] previous;
    int steady;

    fork
      begin
        steady = 0;
        previous = '1;
        while (steady < 20) begin
          u_regs.read(REG_FREE_CONS, value);
          if (value[15:0] >= 16'(expected) && value == previous) steady++;
          else steady = 0;
          previous = value;
          repeat (50) @(posedge clk);
        end
        if (value[15:0] != 16'(expected))
          difference($sformatf("FREE_CONS with the prefetch full: expected %0d seen %0d", expected,
                               value[15:0]));
      end
    join
  endtask

  // chunk size is refused while chunks are open. the flush returns every open
  // and prefetched chunk, after which the block is quiescent and takes the
  // new size. the prefetch is full first, with more entries left on the ring
  task automatic flush_and_resize(input logic [31:0] chunk_size);
    logic [31:0] old_size;

    fork
      begin
        wait_free_cons(int'(run_value("flush_free_cons", 0)));
        u_regs.write(MDK_REG_CTRL, 32'd0);
        u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_IDLE, 32'd1 << MDK_ST_IDLE, 0);
        u_regs.read(MDK_REG_CHUNK_SIZE, old_size);
        u_regs.write_refused(MDK_REG_CHUNK_SIZE, chunk_size);
        u_regs.read_check(MDK_REG_CHUNK_SIZE, old_size);
        u_regs.write(MDK_REG_CMD, 32'd1 << MDK_CMD_FLUSH);
        u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_FLUSH_BUSY, 32'd0, 0);
        u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_QUIESCENT, 32'd1 << MDK_ST_QUIESCENT, 0);
        u_regs.write(MDK_REG_CHUNK_SIZE, chunk_size);
        u_regs.read_check(MDK_REG_CHUNK_SIZE, chunk_size);
        $display("flush done after %0d records, chunk size code %0d", u_stream.records_sent,
                 chunk_size);
        u_regs.write(MDK_REG_CTRL, 32'd1);
      end
    join
  endtask

  // a failed write burst stops delivery until the resume command
  task automatic resume_after_write_error();
    logic [47:0] address;

    fork
      begin
        address = 48'(run_value("write_error_addr", 0));
        u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_DELIVERY_STOPPED,
                    32'd1 << MDK_ST_DELIVERY_STOPPED, 0);
        compare_register("IRQ_STATUS write error", MDK_REG_IRQ_STATUS,
                         longint'(1) << MDK_IRQ_WRITE_ERROR, 32'd1 << MDK_IRQ_WRITE_ERROR);
        compare_register("WRITE_ERROR_ADDR", MDK_REG_WRITE_ERROR_ADDR_LO, longint'(address[31:0]),
                         '1);
        $display("delivery stopped after a write error at %012h, %0d records sent", address,
                 u_stream.records_sent);
        repeat (200) @(posedge clk);
        u_regs.write(MDK_REG_CMD, 32'd1 << MDK_CMD_RESUME);
        u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_DELIVERY_STOPPED, 32'd0, 0);
      end
    join
  endtask

  // one traffic phase
  task automatic run_phase(input string dir, input bit stop_for_reset);
    int free_entries;
    int initial_prod;
    int refill_after;
    int reset_after;
    int pause_beats;

    fork
      begin
        phase_name = dir;
        read_run({dir, "/run.txt"});
        deadline = cycle + run_value("watchdog", 0);
        u_host.wlat_min = int'(run_value("wlat_min", 1));
        u_host.wlat_max = int'(run_value("wlat_max", 1));
        u_host.rlat_min = int'(run_value("rlat_min", 1));
        u_host.rlat_max = int'(run_value("rlat_max", 1));
        u_host.ready_pct = int'(run_value("ready_pct", 100));
        u_host.bresp_err_at = int'(run_value("bresp_err_at", -1));
        u_host.rresp_err_at = int'(run_value("rresp_err_at", -1));
        load_write_errors(dir);
        u_host.cons_delay = int'(run_value("cons_delay", 0));
        u_host.cpl_cons_delay = int'(run_value("cpl_cons_delay", -1));
        u_host.cpl_err_first = int'(run_value("cpl_err_first", -1));
        u_host.cpl_err_count = int'(run_value("cpl_err_count", 0));
        u_host.clear_memory();
        u_host.load_expected({dir, "/expect_mem.txt"});
        // either outcome of a context meet may write its words until one is chosen
        if (run_text.exists("meet_context"))
          u_host.load_expected({dir, "/", meet_variant, "/expect_mem.txt"});
        u_host.set_rings(48'(run_value("cpl_base", 0)), int'(run_value("cpl_log2", 1)),
                         48'(run_value("evt_base", 0)), int'(run_value("evt_log2", 1)));
        u_host.load_free({dir, "/free.txt"}, 48'(run_value("free_base", 0)),
                         int'(run_value("free_log2", 1)), free_entries);
        u_stream.load({dir, "/stim.txt"});
        u_stream.gap_pct = int'(run_value("gap_pct", 0));
        load_expectations(dir);
        load_chunk_owners();
        load_space_states(dir);
        restart_throughput();
        u_host.watch_on = 1'b1;
        cons_enable = 1'b1;

        // configuration, tables and run
        u_regs.play({dir, "/csr.txt"});
        refill_after = int'(run_value("refill_after_records", -1));
        initial_prod = free_entries;
        if (refill_after >= 0) initial_prod = free_entries - int'(run_value("refill_entries", 0));
        if (run_text.exists("free_trickle")) initial_prod = 0;
        if (run_text.exists("free_hold")) initial_prod = int'(run_value("free_hold", 0));
        if (run_text.exists("free_first")) initial_prod = int'(run_value("free_first", 0));
        u_host.entry_check = run_text.exists("ring_setup");
        free_total = free_entries;
        u_regs.write(REG_FREE_PROD, 32'(initial_prod));
        if (run_text.exists("free_trickle")) begin
          fork
            trickle_free(int'(run_value("free_trickle", 0)), int'(run_value("trickle_gap", 1)),
                         free_entries);
          join_none
        end

        // traffic
        reset_after = stop_for_reset ? int'(run_value("reset_after_beats", -1)) : -1;
        if (stop_for_reset && reset_after < 0) $fatal(1, "%s/run.txt has no reset_after_beats", dir);
        u_stream.stop_after = reset_after;
        pause_beats = int'(run_value("pause_beats", -1));
        if (pause_beats >= 0) u_stream.stop_after = pause_beats;
        load_restructure(dir);
        if (restructure_beats.size() != 0) u_stream.stop_after = int'(restructure_beats[0]);
        ring_pair_target = run_text.exists("ring_pair_event") ?
            int'(run_value("ring_pair_event", 0)) : -1;
        u_stream.playing = 1'b1;
        space_watch = run_value("space_watch", 0) != 0;
        if (run_text.exists("tracker_upsets")) begin
          fork
            tracker_scrub_upsets();
          join_none
        end
        if (run_text.exists("beat_upsets")) begin
          fork
            beat_upsets();
          join_none
        end
        if (run_text.exists("run_stops")) begin
          fork
            run_stops();
          join_none
        end
        if (run_text.exists("bresp_hold_records")) begin
          fork
            hold_responses();
          join_none
        end
        if (run_text.exists("window_meet")) begin
          fork
            window_meet();
          join_none
        end
        if (run_text.exists("write_error_count")) begin
          write_errors_resumed = 1'b0;
          fork
            resume_write_errors();
          join_none
        end
        restructure_pauses();
        if (pause_beats >= 0) begin
          while (u_stream.beats_sent < pause_beats) @(posedge clk);
          settle(int'(run_value("pause_records", 0)));
          if (run_text.exists("command_rules")) command_rules();
          else if (run_text.exists("flush_chunk_size"))
            flush_and_resize(32'(run_value("flush_chunk_size", 0)));
          else if (run_text.exists("flush_meet")) flush_meet(32'(run_value("flush_meet", 0)));
          else if (run_text.exists("space_clear")) begin
            stop_space_watch();
            clear_space_table();
            space_watch = run_value("space_watch", 0) != 0;
          end else if (run_text.exists("scrub_wait")) begin
    `ifdef MDK_GLS
            $fatal(1, "the scrub upsets need the RTL hierarchy");
    `else
            scrub_pause();
    `endif
          end else if (run_text.exists("meet_context")) context_meet();
          else if (run_text.exists("ring_setup")) ring_setup(dir);
          else if (run_text.exists("drain_posts")) drain_posts_start();
          else apply_upset();
          u_stream.stop_after = -1;
        end
        if (refill_after >= 0) begin
          while (u_stream.records_sent < refill_after) @(posedge clk);
          u_regs.write(REG_FREE_PROD, 32'(free_entries));
        end
        if (stop_for_reset) begin
          while (u_stream.beats_sent < reset_after) @(posedge clk);
        end else begin
          finish_phase(dir);
        end
      end
    join
  endtask

  // the rest of the traffic, then the comparison with the model
  task automatic finish_phase(input string dir);
    int events_due;
    logic [31:0] producer;

    fork
      begin
        if (run_text.exists("write_error_addr")) resume_after_write_error();
        if (run_text.exists("write_error_count")) wait (write_errors_resumed);
        if (run_text.exists("read_error")) resume_after_read_error();
        if (run_text.exists("drain_meet")) drain_meet_start();
        if (run_text.exists("drain_first")) drains_in_traffic();
        if (u_host.cpl_err_count != 0) resume_ring_errors();
        if (run_text.exists("free_hold")) idle_meet(dir);
        while (!u_stream.done() || window_meet_running || run_stopped || pair_window_busy ||
               drain_posts_running)
          @(posedge clk);
        u_stream.playing = 1'b0;
        stop_space_watch();
        meet_select(dir);

        // stop and wait for the last writes, completions and events
        u_regs.write(MDK_REG_CTRL, 32'd0);
        u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_IDLE, 32'd1 << MDK_ST_IDLE, 0);
        events_due = expect_evt.size();

        // the event count of a drain under traffic depends on when the drain
        // reads the undetermined row. the idle block's producer index is
        // waited for instead, and check_drain_posts judges the count
        if (run_text.exists("drain_posts")) begin
          u_regs.read(REG_EVT_PROD, producer);
          events_due = int'(producer[15:0]);
        end
        while (u_host.cycle - u_host.last_write_cycle < QUIET_CYCLES || u_host.outstanding() != 0 ||
               u_host.seen_cpl.size() < expect_cpl.size() || u_host.seen_evt.size() < events_due)
          @(posedge clk);
        u_host.watch_on = 1'b0;
        cons_enable = 1'b0;
        while (cons_busy) @(posedge clk);
        u_host.take_entries(0);
        u_host.take_entries(1);
        report_throughput();

        if (run_text.exists("drain_first")) check_drains();
        if (run_text.exists("drain_posts")) check_drain_posts(dir);
        if (run_text.exists("command_rules")) check_command_rules();
        if (run_text.exists("tracker_fill")) check_tracker_fill();
        // words of a burst that got an error response hold no defined data
        foreach (expect_exempt[index]) u_host.expected.delete(expect_exempt[index]);
        compare_memory(1'b0);
        compare_ring("completion", u_host.seen_cpl, expect_cpl, 1'b0);
        compare_ring("event", u_host.seen_evt, expect_evt, 1'b0);
        compare_registers();
        compare_interrupts();
        compare_counters();
        compare_error_log();
        check_double_upsets();
        check_cpl_queue_fill();
        if (run_value("upset_kind", 0) == UPSET_BUCKET) check_upset_bucket();
        check_meets();
        if (space_checked(dir)) begin
          compare_space_table(space_epoch, "at the end");
          $display("%s: compared the space-saving table, %0d reads under traffic", dir,
                   space_watch_reads);
        end
        $display("%s: compared %0d records, %0d memory words, %0d completions, %0d events",
                 dir, u_stream.records_sent, u_host.expected.size(), expect_cpl.size(),
                 expect_evt.size());
        $display("%s: compared %0d counter rows, %0d of them not zero", dir, MDK_CTX_COUNT,
                 expect_rows.size());
      end
    join
  endtask

  // reset in mid-traffic, with bursts outstanding
  task automatic reset_in_traffic();
    int waited;

    fork
      begin
        waited = 0;
        while (u_host.outstanding() == 0 && waited < 10000) begin
          @(posedge clk);
          waited++;
        end
        if (u_host.outstanding() == 0) $fatal(1, "no write burst outstanding when reset was due");
        u_host.watch_on = 1'b0;
        cons_enable = 1'b0;
        while (cons_busy) @(posedge clk);
        $display("reset after %0d beats with %0d write bursts outstanding", u_stream.beats_sent,
                 u_host.outstanding());
        apply_reset(1'b0);

        // what landed before the reset must agree with the model
        u_host.take_entries(0);
        u_host.take_entries(1);
        compare_memory(1'b1);
        compare_ring("completion", u_host.seen_cpl, expect_cpl, 1'b1);
        compare_ring("event", u_host.seen_evt, expect_evt, 1'b1);

        release_reset();
      end
    join
  endtask

`ifndef MDK_GLS
  `include "mdk_tb_campaign.svh"
`endif

  initial begin
    string dir;
    if (!$value$plusargs("testdir=%s", dir)) $fatal(1, "+testdir= is missing");
    read_run({dir, "/run.txt"});
    if (!run_text.exists("id_value")) $fatal(1, "%s/run.txt has no id_value", dir);
    id_expected = 32'(run_value("id_value", 0));
    apply_reset(1'b1);
    release_reset();
    if (file_exists({dir, "/campaign.txt"})) begin
`ifdef MDK_GLS
      $fatal(1, "the upset campaign needs the RTL hierarchy");
`else
      run_campaign(dir);
`endif
    end else if (file_exists({dir, "/phase2/run.txt"})) begin
      run_phase(dir, 1'b1);
      reset_in_traffic();
      run_phase({dir, "/phase2"}, 1'b0);
    end else begin
      run_phase(dir, 1'b0);
    end
    errors += u_regs.errors + u_host.errors + reset_faults;
    if (errors != 0) $fatal(1, "%0d differences from the model", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
