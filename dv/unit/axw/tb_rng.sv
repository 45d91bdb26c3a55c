module tb_rng;

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_iface.vh"

  localparam int RING_LOG2 = 4;
  localparam int RING_SLOTS = 256;
  localparam int STORE_W = 126;
  localparam int ROW_DATA_W = 104;
  localparam int ROW_BYTES = 13;
  localparam int WATCHDOG = 5000;
  localparam longint CPL_BASE = 48'h0000_1234_5000;
  localparam longint EVT_BASE = 48'h0000_0abc_d000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #1 rst_n <= 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  longint last_progress = 0;
  always @(posedge clk) cycle <= cycle + 1;

  string test_name;
  int cfg_completions;
  int cfg_events;
  int cfg_p_upset;
  int cfg_p_double;
  int cfg_p_offer;
  int cfg_lat_max;

  task automatic fail(string message);
    $fatal(1, "tb_rng: cycle %0d: %s", cycle, message);
  endtask

  // unit ports
  logic                        axw_cpl_valid;
  wire                         rng_cpl_ready;
  logic [                15:0] axw_cpl_ctx;
  logic [      MDK_ADDR_W-1:0] axw_cpl_addr;
  logic [      MDK_RECS_W-1:0] axw_cpl_records;
  logic [ MDK_CPL_BYTES_W-1:0] axw_cpl_bytes;
  logic [  MDK_CPL_FLAG_W-1:0] axw_cpl_flags;
  logic                        cnt_evt_valid;
  wire                         rng_cnt_evt_ready;
  logic [MDK_RING_ENTRY_W-1:0] cnt_evt_entry;
  wire                         rng_wr_valid;
  logic                        axw_rwr_ready;
  wire                         rng_wr_ring;
  wire  [      MDK_ADDR_W-1:0] rng_wr_addr;
  wire  [      MDK_DATA_W-1:0] rng_wr_data;
  wire  [      MDK_KEEP_W-1:0] rng_wr_strb;
  logic                        axw_rwr_done;
  logic                        axw_rwr_done_ring;
  logic                        axw_ring_busy;
  logic [  MDK_RING_IDX_W-1:0] csr_cpl_cons;
  logic [  MDK_RING_IDX_W-1:0] csr_evt_cons;

  // ring geometry as the register block gives it. a set-up changes it, clears
  // the consumer index and pulses the restart in one cycle
  logic [      MDK_ADDR_W-1:0] ring_base      [2];
  logic [ MDK_RING_LOG2_W-1:0] ring_log2      [2];
  logic                        ring_restart   [2];
  wire  [  MDK_RING_IDX_W-1:0] rng_cpl_prod;
  wire  [  MDK_RING_IDX_W-1:0] rng_evt_prod;
  wire  [       MDK_IRQ_W-1:0] rng_irq_status;
  wire                         rng_idle;
  wire                         irq;
  wire                         rng_err_valid;
  wire  [                 4:0] rng_err_row;

  // interrupt causes and clears, driven by the interrupt tests only
  logic [       MDK_IRQ_W-1:0] irq_clear = '0;
  logic [       MDK_IRQ_W-1:0] cause_pulse = '0;
  logic                        errlog_pending = 1'b0;

  mdk_rng u_rng (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_cpl_base      (ring_base[MDK_RING_CPL]),
      .csr_cpl_log2      (ring_log2[MDK_RING_CPL]),
      .csr_cpl_cons      (csr_cpl_cons),
      .csr_cpl_restart   (ring_restart[MDK_RING_CPL]),
      .csr_evt_base      (ring_base[MDK_RING_EVT]),
      .csr_evt_log2      (ring_log2[MDK_RING_EVT]),
      .csr_evt_cons      (csr_evt_cons),
      .csr_evt_restart   (ring_restart[MDK_RING_EVT]),
      .csr_irq_enable    ({MDK_IRQ_W{1'b0}}),
      .csr_irq_clear     (irq_clear),
      .csr_irq_count     (16'd1),
      .csr_irq_timeout   (16'd0),
      .csr_errlog_pending(errlog_pending),
      .ing_rec_malformed (cause_pulse[MDK_IRQ_MALFORMED]),
      .axw_write_error   (cause_pulse[MDK_IRQ_WRITE_ERROR]),
      .axw_read_error    (cause_pulse[MDK_IRQ_READ_ERROR]),
      .axw_cpl_valid     (axw_cpl_valid),
      .rng_cpl_ready     (rng_cpl_ready),
      .axw_cpl_ctx       (axw_cpl_ctx),
      .axw_cpl_addr      (axw_cpl_addr),
      .axw_cpl_records   (axw_cpl_records),
      .axw_cpl_bytes     (axw_cpl_bytes),
      .axw_cpl_flags     (axw_cpl_flags),
      .cnt_evt_valid     (cnt_evt_valid),
      .rng_cnt_evt_ready (rng_cnt_evt_ready),
      .cnt_evt_entry     (cnt_evt_entry),
      .ctx_evt_valid     (1'b0),
      .rng_ctx_evt_ready (),
      .ctx_evt_entry     ('0),
      .axw_evt_valid     (1'b0),
      .rng_axw_evt_ready (),
      .axw_evt_entry     ('0),
      .rng_wr_valid      (rng_wr_valid),
      .axw_rwr_ready     (axw_rwr_ready),
      .rng_wr_ring       (rng_wr_ring),
      .rng_wr_addr       (rng_wr_addr),
      .rng_wr_data       (rng_wr_data),
      .rng_wr_strb       (rng_wr_strb),
      .axw_rwr_done      (axw_rwr_done),
      .axw_rwr_done_ring (axw_rwr_done_ring),
      .axw_rwr_done_err  (1'b0),
      .axw_ring_busy     (axw_ring_busy),
      .rng_cpl_prod      (rng_cpl_prod),
      .rng_evt_prod      (rng_evt_prod),
      .rng_irq_status    (rng_irq_status),
      .rng_idle          (rng_idle),
      .irq               (irq),
      .rng_err_valid     (rng_err_valid),
      .rng_err_row       (rng_err_row)
  );

  // expected entries
  // a row holds word 0 bits 23:0, words 1 and 2 and word 3 bits 15:0 of the
  // entry from bit 0, the parity of the 13 data bytes in bits 116:104, the
  // check byte in bits 124:117 and its parity in bit 125. a completion keeps
  // bit 16 of its byte count in row bit 24, the place of address bit 0
  typedef struct {
    logic [ROW_DATA_W-1:0] row;
    int                    upset_bit[2];
  } owed_t;

  owed_t cpl_owed[$];
  owed_t evt_owed[$];
  int cpl_stored = 0;
  int evt_stored = 0;
  int cpl_done = 0;
  int evt_done = 0;
  int upsets = 0;
  int doubles = 0;
  int flagged = 0;
  int restored = 0;
  int reports = 0;
  int report_owed[32];

  function automatic logic [ROW_DATA_W-1:0] row_of(input logic ring, input logic [127:0] entry);
    logic [ROW_DATA_W-1:0] row;
    row = {entry[111:96], entry[95:32], entry[23:0]};
    if (ring == MDK_RING_CPL[0]) row[24] = entry[112];
    return row;
  endfunction

  // byte group of a row bit: data byte with its parity bit, or the check byte
  function automatic int group_of(input int bit_index);
    if (bit_index < ROW_DATA_W) return bit_index / 8;
    if (bit_index < ROW_DATA_W + ROW_BYTES) return bit_index - ROW_DATA_W;
    return ROW_BYTES;
  endfunction

  // one failed group is restored. with two failed groups the entry has its
  // parity flag set, and each failed data byte leaves as read, XORed with the
  // syndrome (the XOR of all data bytes and the check byte as read)
  function automatic bit row_flagged(input owed_t owed);
    return owed.upset_bit[0] >= 0 && owed.upset_bit[1] >= 0
        && group_of(owed.upset_bit[0]) != group_of(owed.upset_bit[1]);
  endfunction

  function automatic logic [127:0] entry_of(input logic ring, input owed_t owed, input logic phase);
    logic [ROW_DATA_W-1:0] row;
    logic [127:0] entry;
    bit flag;
    logic [STORE_W-1:0] change;
    logic [7:0] syndrome;
    row  = owed.row;
    flag = row_flagged(owed);
    if (flag) begin
      change = '0;
      foreach (owed.upset_bit[upset]) change[owed.upset_bit[upset]] = 1'b1;
      syndrome = change[ROW_DATA_W+ROW_BYTES+:8];
      for (int group = 0; group < ROW_BYTES; group++) syndrome ^= change[8*group+:8];
      row ^= change[ROW_DATA_W-1:0];
      for (int group = 0; group < ROW_BYTES; group++) begin
        if (^{change[ROW_DATA_W+group], change[8*group+:8]}) row[8*group+:8] ^= syndrome;
      end
    end
    entry = '0;
    entry[23:0] = row[23:0];
    entry[95:32] = row[87:24];
    entry[111:96] = row[103:88];
    if (ring == MDK_RING_CPL[0]) begin
      entry[32] = 1'b0;
      entry[112] = row[24];
      entry[16+MDK_CPLF_ENTRY_PARITY] = flag;
    end else begin
      entry[MDK_EVT_ENTRY_PARITY] = flag;
    end
    entry[MDK_RING_PHASE] = phase;
    return entry;
  endfunction

  function automatic logic [127:0] cpl_written();
    logic [127:0] entry;
    entry = '0;
    entry[15:0] = 16'(axw_cpl_ctx[MDK_CTX_W-1:0]);
    entry[19:16] = axw_cpl_flags[3:0];
    entry[63:32] = {axw_cpl_addr[31:12], 12'd0};
    entry[79:64] = axw_cpl_addr[47:32];
    entry[95:80] = 16'(axw_cpl_records);
    entry[127:96] = 32'(axw_cpl_bytes);
    return entry;
  endfunction

  `include "mdk_tb_random.svh"

  mdk_tb_random source_random = new("source");
  mdk_tb_random upset_random = new("upset");
  mdk_tb_random manager_random = new("manager");

  // completion source
  int cpl_sent = 0;

  task automatic next_completion();
    axw_cpl_ctx     <= 16'(source_random.range(MDK_CTX_COUNT - 1));
    axw_cpl_addr    <= {source_random.next(), source_random.next()} & 48'hffff_ffff_f000;
    axw_cpl_records <= MDK_RECS_W'(source_random.next());
    axw_cpl_bytes   <= MDK_CPL_BYTES_W'(source_random.next());
    axw_cpl_flags   <= 8'(source_random.range(15));
  endtask

  // event source
  int evt_sent = 0;

  task automatic next_event();
    logic [127:0] entry;
    entry = {16'd0, 16'(source_random.next()), source_random.next(), source_random.next(), 8'd0,
             24'(source_random.next())};
    cnt_evt_entry <= entry;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      axw_cpl_valid <= 1'b0;
      cnt_evt_valid <= 1'b0;
    end else begin
      if (axw_cpl_valid && rng_cpl_ready) begin
        owed_t owed;
        owed.row = row_of(MDK_RING_CPL[0], cpl_written());
        owed.upset_bit = '{-1, -1};
        cpl_owed.push_back(owed);
        cpl_sent++;
        axw_cpl_valid <= 1'b0;
      end
      if (cnt_evt_valid && rng_cnt_evt_ready) begin
        owed_t owed;
        owed.row = row_of(MDK_RING_EVT[0], cnt_evt_entry);
        owed.upset_bit = '{-1, -1};
        evt_owed.push_back(owed);
        evt_sent++;
        cnt_evt_valid <= 1'b0;
      end
      if ((!axw_cpl_valid || rng_cpl_ready) &&
          cpl_sent + 32'(axw_cpl_valid && rng_cpl_ready) < cfg_completions &&
          source_random.range(99) < cfg_p_offer) begin
        axw_cpl_valid <= 1'b1;
        next_completion();
      end
      if ((!cnt_evt_valid || rng_cnt_evt_ready) &&
          evt_sent + 32'(cnt_evt_valid && rng_cnt_evt_ready) < cfg_events &&
          source_random.range(99) < cfg_p_offer) begin
        cnt_evt_valid <= 1'b1;
        next_event();
      end
    end
  end

  // store upsets
  // an upset is made at the falling edge after the store write, before the row
  // can be read. rows 0 to 15 take completions and 16 to 19 events, each in the
  // order the unit took them, and a double upset changes one bit in each of two
  // byte groups of the row
  int written_row = -1;

  always @(posedge clk) begin
    written_row = (rst_n && u_rng.store_wen) ? int'(u_rng.store_waddr) : -1;
  end

  always @(negedge clk) begin
    if (written_row >= 0) begin
      int bit_index[2];
      bit upset;
      bit double;
      upset = upset_random.range(99) < cfg_p_upset;
      double = upset && upset_random.range(99) < cfg_p_double;
      bit_index[0] = upset ? upset_random.range(STORE_W - 1) : -1;
      bit_index[1] = -1;
      if (double) begin
        do bit_index[1] = upset_random.range(STORE_W - 1);
        while (group_of(bit_index[1]) == group_of(bit_index[0]));
      end

      if (written_row < 16) begin
        if (cpl_stored - cpl_done >= cpl_owed.size())
          fail("completion row written with none taken");
        cpl_owed[cpl_stored-cpl_done].upset_bit = bit_index;
        cpl_stored++;
      end else begin
        if (evt_stored - evt_done >= evt_owed.size()) fail("event row written with none taken");
        evt_owed[evt_stored-evt_done].upset_bit = bit_index;
        evt_stored++;
      end

      if (upset) begin
        u_rng.u_store.flip_bit(written_row, bit_index[0]);
        if (double) u_rng.u_store.flip_bit(written_row, bit_index[1]);
        report_owed[written_row]++;
        upsets++;
        if (double) doubles++;
      end
      written_row = -1;
    end
  end

  // manager
  // a taken beat is held for one to three cycles with busy set, and its
  // response comes, in order, some cycles after that
  typedef struct {
    longint due;
    logic   ring;
  } response_t;

  response_t responses[$];
  int busy_left = 0;
  logic [127:0] ring_mem[2][RING_SLOTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      axw_rwr_ready <= 1'b0;
      axw_ring_busy <= 1'b0;
      axw_rwr_done  <= 1'b0;
      busy_left = 0;
    end else begin
      axw_rwr_done <= 1'b0;
      if (responses.size() > 0 && responses[0].due <= cycle) begin
        axw_rwr_done      <= 1'b1;
        axw_rwr_done_ring <= responses[0].ring;
        void'(responses.pop_front());
      end

      if (rng_wr_valid && axw_rwr_ready) begin
        longint base;
        longint place;
        base = longint'(ring_base[rng_wr_ring]);
        for (int half = 0; half < 2; half++) begin
          if (rng_wr_strb[16*half]) begin
            place = (longint'(rng_wr_addr) + 16 * half - base) / 16;
            if (place < 0 || place >= (longint'(1) << ring_log2[rng_wr_ring]))
              fail($sformatf("ring write outside the ring at %h", rng_wr_addr));
            ring_mem[rng_wr_ring][place] = rng_wr_data[128*half+:128];
          end
        end
        busy_left = 1 + manager_random.range(2);
        responses.push_back('{cycle + busy_left + 1 + manager_random.range(cfg_lat_max),
                              rng_wr_ring});
        axw_rwr_ready <= 1'b0;
        axw_ring_busy <= 1'b1;
      end else if (busy_left > 0) begin
        busy_left--;
        if (busy_left == 0) begin
          axw_ring_busy <= 1'b0;
          axw_rwr_ready <= 1'b1;
        end
      end else begin
        axw_rwr_ready <= 1'b1;
      end
    end
  end

  // host
  // every entry that a producer index passes is compared at once, and the
  // host frees it in the same cycle
  task automatic consume(input logic ring, input logic [MDK_RING_IDX_W-1:0] index);
    owed_t owed;
    logic [127:0] want;
    logic [127:0] seen;
    if (ring == MDK_RING_CPL[0]) begin
      if (cpl_owed.size() == 0) fail("completion produced with none owed");
      owed = cpl_owed.pop_front();
      cpl_done++;
    end else begin
      if (evt_owed.size() == 0) fail("event produced with none owed");
      owed = evt_owed.pop_front();
      evt_done++;
    end
    // the phase is 1 on the first pass after reset or set-up, 0 on the next
    want = entry_of(ring, owed, !index[ring_log2[ring]]);
    seen = ring_mem[ring][int'(index & ~(16'hffff << ring_log2[ring]))];
    if (seen !== want) begin
      fail($sformatf(
           "%s entry %0d (upset bits %0d %0d): %h, expected %h",
           ring ? "event" : "completion",
           index,
           owed.upset_bit[0],
           owed.upset_bit[1],
           seen,
           want
           ));
    end
    if (row_flagged(owed)) flagged++;
    else if (owed.upset_bit[0] >= 0) restored++;
    last_progress = cycle;
  endtask

  // the host compares entries from its own count, and writes the producer
  // index back as consumer index up to an optional limit. a set-up asked for
  // by the test takes effect at the next edge
  logic [MDK_RING_IDX_W-1:0] host_seen[2];
  int cons_limit[2] = '{-1, -1};
  bit setup_asked[2] = '{1'b0, 1'b0};
  logic [MDK_ADDR_W-1:0] setup_base[2];
  logic [MDK_RING_LOG2_W-1:0] setup_log2[2];
  bit restarted[2] = '{1'b0, 1'b0};
  int setups = 0;

  function automatic logic [MDK_RING_IDX_W-1:0] prod_of(input int ring);
    return ring == MDK_RING_CPL ? rng_cpl_prod : rng_evt_prod;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      csr_cpl_cons <= '0;
      csr_evt_cons <= '0;
      host_seen = '{'0, '0};
      ring_base[MDK_RING_CPL] <= CPL_BASE;
      ring_base[MDK_RING_EVT] <= EVT_BASE;
      ring_log2[MDK_RING_CPL] <= MDK_RING_LOG2_W'(RING_LOG2);
      ring_log2[MDK_RING_EVT] <= MDK_RING_LOG2_W'(RING_LOG2);
      ring_restart[MDK_RING_CPL] <= 1'b0;
      ring_restart[MDK_RING_EVT] <= 1'b0;
    end else begin
      for (int ring = 0; ring < 2; ring++) begin
        logic [MDK_RING_IDX_W-1:0] prod;
        logic [MDK_RING_IDX_W-1:0] cons;
        prod = prod_of(ring);
        cons = prod;
        if (cons_limit[ring] >= 0 && int'(prod) > cons_limit[ring]) cons = 16'(cons_limit[ring]);

        // in the restart cycle the unit still shows its old producer index
        if (ring_restart[ring]) begin
          ring_restart[ring] <= 1'b0;
          restarted[ring] = 1'b1;
        end else begin
          if (restarted[ring] && prod != '0) begin
            fail($sformatf("%s producer index %0d after the set-up, expected 0",
                           ring == MDK_RING_CPL ? "completion" : "event", prod));
          end
          restarted[ring] = 1'b0;
          for (logic [MDK_RING_IDX_W-1:0] index = host_seen[ring]; index != prod; index++) begin
            consume(ring[0], index);
          end
          host_seen[ring] = prod;
          if (ring == MDK_RING_CPL) csr_cpl_cons <= cons;
          else csr_evt_cons <= cons;
        end

        // set-up: new geometry, consumer index 0 and the restart together,
        // and the new ring cleared to zero by the host
        if (setup_asked[ring]) begin
          setup_asked[ring] = 1'b0;
          ring_base[ring] <= setup_base[ring];
          ring_log2[ring] <= setup_log2[ring];
          ring_restart[ring] <= 1'b1;
          host_seen[ring] = '0;
          cons_limit[ring] = -1;
          if (ring == MDK_RING_CPL) csr_cpl_cons <= '0;
          else csr_evt_cons <= '0;
          for (int slot = 0; slot < RING_SLOTS; slot++) ring_mem[ring][slot] = '0;
          setups++;
        end
      end
    end
  end

  // error reports
  always @(posedge clk) begin
    if (rst_n && rng_err_valid) begin
      if (report_owed[rng_err_row] == 0) begin
        fail($sformatf("report for row %0d, which was not upset", rng_err_row));
      end
      report_owed[rng_err_row]--;
      reports++;
    end
  end


  // status seen between edges, one sample per cycle from the window start
  localparam int IRQ_WINDOW = 16;
  localparam int IRQ_CLEAR_AT = 6;
  logic [MDK_IRQ_W-1:0] irq_trace[IRQ_WINDOW];
  int irq_meetings = 0;
  int irq_checks = 0;

  function automatic int first_at(int bit_index, logic value, int from);
    for (int t = from; t < IRQ_WINDOW; t++) if (irq_trace[t][bit_index] == value) return t;
    return -1;
  endfunction

  // clears and cause pulses are driven for one cycle at chosen samples of the
  // window, and the status is sampled in every cycle
  task automatic irq_window(logic [MDK_IRQ_W-1:0] clear, int clear_at, logic [MDK_IRQ_W-1:0] cause,
                            int cause_at);
    for (int t = 0; t < IRQ_WINDOW; t++) begin
      @(negedge clk);
      irq_trace[t] = rng_irq_status;
      irq_clear   <= (t == clear_at) ? clear : '0;
      cause_pulse <= (t == cause_at) ? cause : '0;
    end
    @(negedge clk);
    irq_clear   <= '0;
    cause_pulse <= '0;
  endtask

  task automatic irq_settle();
    irq_window('1, 4, '0, -1);
    if (rng_irq_status != '0 && !errlog_pending)
      fail($sformatf("interrupt status %b after a clear of every cause", rng_irq_status));
  endtask

  // a cause pulse and a clear of it at offsets around their meeting. a second
  // cause, set beforehand and cleared by the same write, shows the edge at
  // which the clear takes effect. a cause set before that edge is cleared, one
  // set at it or later stays set, and no cause is lost
  task automatic irq_pulse_meet(int cause, int marker);
    int met;
    met = 0;
    for (int offset = -4; offset <= 4; offset++) begin
      int cleared;
      int set;
      irq_settle();
      irq_window('0, -1, MDK_IRQ_W'(1) << marker, 1);
      if (!rng_irq_status[marker]) fail($sformatf("cause %0d not set", marker));
      irq_window((MDK_IRQ_W'(1) << marker) | (MDK_IRQ_W'(1) << cause), IRQ_CLEAR_AT,
                 MDK_IRQ_W'(1) << cause, IRQ_CLEAR_AT + offset);
      cleared = first_at(marker, 1'b0, 0);
      set = first_at(cause, 1'b1, 0);
      if (cleared < 0) fail($sformatf("clear of cause %0d never took effect", marker));
      if (set < 0)
        fail($sformatf("cause %0d at offset %0d never set: lost to the clear", cause, offset));
      for (int t = set; t < IRQ_WINDOW; t++) begin
        if (irq_trace[t][cause] != (set >= cleared || t < cleared))
          fail($sformatf(
               "cause %0d at offset %0d: set at %0d, clear at %0d, sample %0d reads %0d",
               cause,
               offset,
               set,
               cleared,
               t,
               irq_trace[t][cause]
               ));
      end
      if (set == cleared) met++;
      irq_checks++;
    end
    if (met == 0) fail($sformatf("cause %0d was never set at the edge of its clear", cause));
    irq_meetings += met;
  endtask

  // the error log cause follows the log's pending level. a clear while the
  // log holds an entry, at any offset from the level's rise, leaves it set
  task automatic irq_errlog_meet();
    int met;
    met = 0;
    for (int offset = -4; offset <= 4; offset++) begin
      int cleared;
      int set;
      errlog_pending <= 1'b0;
      irq_settle();
      irq_window('0, -1, MDK_IRQ_W'(1) << MDK_IRQ_MALFORMED, 1);
      @(negedge clk);
      fork
        irq_window((MDK_IRQ_W'(1) << MDK_IRQ_MALFORMED) | (MDK_IRQ_W'(1) << MDK_IRQ_ERRLOG),
                   IRQ_CLEAR_AT + offset, '0, -1);
        begin
          repeat (IRQ_CLEAR_AT) @(negedge clk);
          errlog_pending <= 1'b1;
        end
      join
      cleared = first_at(MDK_IRQ_MALFORMED, 1'b0, 0);
      set = first_at(MDK_IRQ_ERRLOG, 1'b1, 0);
      if (cleared < 0 || set < 0)
        fail($sformatf("error log offset %0d: clear at %0d, set at %0d", offset, cleared, set));
      for (int t = set; t < IRQ_WINDOW; t++) begin
        if (!irq_trace[t][MDK_IRQ_ERRLOG])
          fail($sformatf(
               "error log cause dropped at sample %0d with the log not empty, offset %0d", t, offset
               ));
      end
      if (!rng_irq_status[MDK_IRQ_ERRLOG]) fail("error log cause clear with the log not empty");
      if (set == cleared) met++;

      // a clear in every cycle while the log holds an entry
      for (int t = 0; t < 8; t++) begin
        @(negedge clk);
        irq_clear <= '1;
        if (t > 0 && !rng_irq_status[MDK_IRQ_ERRLOG])
          fail("error log cause cleared while the log holds an entry");
      end
      @(negedge clk);
      irq_clear <= '0;
      irq_checks += 2;
    end
    if (met == 0) fail("the error log cause was never set at the edge of its clear");
    irq_meetings += met;

    // once the log is empty, a later clear takes the cause away
    errlog_pending <= 1'b0;
    repeat (4) @(negedge clk);
    irq_settle();
    if (rng_irq_status[MDK_IRQ_ERRLOG]) fail("error log cause set after the log emptied");
    irq_checks++;
  endtask

  task automatic irq_meet();
    repeat (10) @(negedge clk);
    irq_pulse_meet(MDK_IRQ_WRITE_ERROR, MDK_IRQ_MALFORMED);
    irq_pulse_meet(MDK_IRQ_READ_ERROR, MDK_IRQ_WRITE_ERROR);
    irq_pulse_meet(MDK_IRQ_MALFORMED, MDK_IRQ_READ_ERROR);
    irq_errlog_meet();
    $display("tb_rng: %0d interrupt clear windows, %0d clears met a new cause", irq_checks,
             irq_meetings);
  endtask

  // ring set-ups
  // every entry offered so far is written and compared, and the unit is idle,
  // as it is while the block is quiescent
  task automatic settle();
    longint start;
    start = cycle;
    do begin
      @(negedge clk);
      if (cycle - start > WATCHDOG) begin
        fail($sformatf("not settled: %0d of %0d completions, %0d of %0d events", cpl_done,
                       cfg_completions, evt_done, cfg_events));
      end
    end while (cpl_done < cfg_completions || evt_done < cfg_events || !rng_idle || axw_cpl_valid
               || cnt_evt_valid);
  endtask

  // a set-up write of one ring register. an event can be offered so that the
  // unit takes it at the edge of the set-up (meet 0), one cycle later (1) or
  // two cycles later (2), as a counter scrub post can arrive while the block
  // is quiescent
  task automatic setup(input int ring, input logic [MDK_ADDR_W-1:0] base, input int log2,
                       input int meet = -1);
    settle();
    if (meet == 0) cfg_events++;
    @(negedge clk);
    setup_base[ring] = base;
    setup_log2[ring] = MDK_RING_LOG2_W'(log2);
    setup_asked[ring] = 1'b1;
    $display("tb_rng: cycle %0d: set-up of ring %0d, base %h, log2 %0d, producer %0d", cycle, ring,
             base, log2, prod_of(ring));
    if (meet == 1) cfg_events++;
    @(negedge clk);
    if (!ring_restart[ring]) fail("set-up not applied");
    if (meet == 0 && u_rng.u_evt_queue.q_idle) fail("event not taken at the set-up edge");
    if (meet == 2) cfg_events++;
    repeat (2) @(negedge clk);
    if (meet < 0 && prod_of(ring) != '0) fail("producer index not 0 after the set-up");
  endtask

  task automatic more(input int completions, input int events);
    cfg_completions += completions;
    cfg_events += events;
    settle();
  endtask

  localparam longint CPL_BASE_NEXT = 48'h0001_1234_5000;
  localparam longint EVT_BASE_NEXT = 48'h0000_0abc_f000;

  task automatic setup_sequence();
    cfg_p_offer = 100;
    settle();

    // producer indices in an odd pass of the new size are left behind. the
    // completion ring is the checker case: consumer index 254, producer 271,
    // then a ring of 4
    setup(MDK_RING_CPL, CPL_BASE, 8);
    setup(MDK_RING_EVT, EVT_BASE, 7);
    cons_limit[MDK_RING_CPL] = 254;
    more(271, 182);
    if (rng_cpl_prod != 16'd271 || csr_cpl_cons != 16'd254 || rng_evt_prod != 16'd182)
      fail($sformatf("indices %0d %0d %0d before the set-up", rng_cpl_prod, csr_cpl_cons,
                     rng_evt_prod));
    setup(MDK_RING_CPL, CPL_BASE, 2);
    more(6, 0);

    // base only, with an event at the set-up edge
    setup(MDK_RING_EVT, EVT_BASE_NEXT, 7, 0);
    more(0, 2);

    // base only, completion ring in its second pass
    setup(MDK_RING_CPL, CPL_BASE_NEXT, 2);
    more(3, 0);

    // size, event ring in an odd pass of 2, events after the set-up edge
    setup(MDK_RING_EVT, EVT_BASE_NEXT, 1, 1);
    more(0, 3);
    setup(MDK_RING_EVT, EVT_BASE, 1, 2);
    more(0, 3);

    // a base 16 bytes past a beat, so entries go alone in their halves
    setup(MDK_RING_CPL, CPL_BASE + 16, 3);
    more(11, 0);
    setup(MDK_RING_CPL, CPL_BASE, 3);
    more(5, 4);

    if (setups != 9) fail($sformatf("%0d set-ups made", setups));
    $display("tb_rng: %0d ring set-ups", setups);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "upsets";
    cfg_completions = 400;
    cfg_events = 400;
    cfg_p_upset = 20;
    cfg_p_double = 0;
    cfg_p_offer = 70;
    cfg_lat_max = 20;
    case (test_name)
      "upsets": ;
      "upsets_dense": begin
        cfg_p_upset = 60;
        cfg_p_offer = 100;
        cfg_lat_max = 4;
      end
      "upsets_double": begin
        cfg_p_upset  = 40;
        cfg_p_double = 50;
      end
      "clean": cfg_p_upset = 0;
      "irq_meet": begin
        cfg_completions = 0;
        cfg_events = 0;
        cfg_p_upset = 0;
      end
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    for (int row = 0; row < 32; row++) report_owed[row] = 0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    if (test_name == "irq_meet") irq_meet();

    // the clean run ends with ring set-ups
    if (test_name == "clean") begin
      while (cpl_done < cfg_completions || evt_done < cfg_events) @(posedge clk);
      setup_sequence();
    end

    while (cpl_done < cfg_completions || evt_done < cfg_events) begin
      @(posedge clk);
      if (cycle - last_progress > WATCHDOG) begin
        fail($sformatf("stalled with %0d completions and %0d events written", cpl_done, evt_done));
      end
    end
    repeat (20) @(posedge clk);

    if (!rng_idle) fail("unit not idle at the end");
    for (int row = 0; row < 32; row++) begin
      if (report_owed[row] != 0)
        fail($sformatf("row %0d: %0d reports missing", row, report_owed[row]));
    end
    if (reports != upsets || flagged != doubles || restored != upsets - doubles) begin
      fail($sformatf(
           "%0d upset rows (%0d double), %0d restored, %0d flagged, %0d reports",
           upsets,
           doubles,
           restored,
           flagged,
           reports
           ));
    end
    if (cfg_p_upset != 0 && upsets == 0) fail("no upset was made");
    if (cfg_p_double != 0 && doubles == 0) fail("no double upset was made");
    $display("tb_rng: %0d completions, %0d events, %0d upset rows reported, %0d restored, %0d flagged",
             cpl_done, evt_done, upsets, restored, flagged);
    $display("TEST PASSED");
    $finish;
  end

endmodule
