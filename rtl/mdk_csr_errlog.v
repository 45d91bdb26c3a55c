module mdk_csr_errlog (
    clk,
    rst_n,
    log_rep_valid,
    log_rep_src,
    log_rep_index,
    log_rep_seq,
    log_lost,
    log_pop,
    log_head,
    log_count,
    log_overflow,
    log_pending
);

  `include "mdk_build.vh"
  `include "mdk_ring.vh"

  parameter integer SOURCES = 10;
  parameter integer LOST_W = 3;

  localparam integer ENTRY_W = MDK_ERR_SRC_W + MDK_ERR_INDEX_W + MDK_SEQ_W;
  localparam integer CNT_W = $clog2(MDK_ERRLOG_DEPTH + 1);
  localparam integer SLOT_CNT_W = $clog2(SOURCES + 1);
  localparam integer MISSED_W = $clog2(SOURCES + (1 << LOST_W));
  localparam integer OVF_W = 16;
  localparam [CNT_W:0] DEPTH_LIMIT = MDK_ERRLOG_DEPTH[CNT_W:0];
  localparam [OVF_W-1:0] OVF_MAX = {OVF_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // reports, one per source
  input wire [SOURCES-1:0] log_rep_valid;
  input wire [SOURCES*MDK_ERR_SRC_W-1:0] log_rep_src;
  input wire [SOURCES*MDK_ERR_INDEX_W-1:0] log_rep_index;
  input wire [SOURCES*MDK_SEQ_W-1:0] log_rep_seq;

  // reports dropped inside units
  input wire [LOST_W-1:0] log_lost;

  // register side
  input wire log_pop;
  output wire [ENTRY_W-1:0] log_head;
  output wire [CNT_W-1:0] log_count;
  output reg [OVF_W-1:0] log_overflow;
  output wire log_pending;

  // staging slots
  reg [SOURCES-1:0] log_slot_valid;
  wire [SOURCES*ENTRY_W-1:0] log_slot_entry;
  reg [SLOT_CNT_W-1:0] log_wait[0:SOURCES-1];
  reg [SLOT_CNT_W-1:0] log_staged;
  reg [CNT_W-1:0] log_used;
  reg [MISSED_W-1:0] log_missed;
  reg [SOURCES-1:0] log_drain;
  reg [SOURCES-1:0] log_free;
  reg [SOURCES-1:0] log_accept;
  reg [SLOT_CNT_W-1:0] log_ahead[0:SOURCES-1];
  reg [SLOT_CNT_W-1:0] log_free_count;
  reg [SLOT_CNT_W-1:0] log_taken;
  reg [SLOT_CNT_W-1:0] log_refused;
  reg [SLOT_CNT_W-1:0] log_behind;
  reg [ENTRY_W-1:0] log_push_entry;
  reg log_found;
  wire [OVF_W:0] log_overflow_sum;
  wire log_popped;
  integer src_drain;
  integer src_acc;
  integer src_wait;

  // log storage
  // the bound checker confirms that a staged report never meets a full FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  wire log_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire log_empty;
  wire log_push;

  // staged reports leave for the FIFO one per cycle, in arrival order. each
  // slot counts down the cycles until its turn, which is fixed when the
  // report is staged, and the slot at zero drains
  always @* begin
    log_push_entry = {ENTRY_W{1'b0}};
    log_found      = 1'b0;
    for (src_drain = 0; src_drain < SOURCES; src_drain = src_drain + 1) begin
      log_drain[src_drain] = log_slot_valid[src_drain] && log_wait[src_drain] == {SLOT_CNT_W{1'b0}};
      if (log_drain[src_drain])
        log_push_entry = log_push_entry | log_slot_entry[ENTRY_W*src_drain+:ENTRY_W];
      log_found = log_found || log_drain[src_drain];
    end
  end

  assign log_push = log_found;

  // a report may stage when its unit's slot is free or drains in this cycle.
  // those reports take the room left in source order, so a report is
  // accepted while fewer free-slot reports stand ahead of it than there is
  // room. staged reports count against the depth, so a staged report always
  // fits once it reaches the FIFO
  always @* begin
    log_free_count = {SLOT_CNT_W{1'b0}};
    log_taken    = {SLOT_CNT_W{1'b0}};
    log_refused  = {SLOT_CNT_W{1'b0}};
    log_behind   = log_found ? log_staged - 1'b1 : log_staged;
    for (src_acc = 0; src_acc < SOURCES; src_acc = src_acc + 1) begin
      log_free[src_acc] = log_rep_valid[src_acc] &&
          (!log_slot_valid[src_acc] || log_drain[src_acc]);
      log_ahead[src_acc] = log_free_count;
      log_accept[src_acc] = log_free[src_acc] &&
          ({1'b0, log_used} + {{CNT_W + 1 - SLOT_CNT_W{1'b0}}, log_free_count} < DEPTH_LIMIT);
      log_free_count = log_free_count + {{SLOT_CNT_W - 1{1'b0}}, log_free[src_acc]};
      log_taken = log_taken + {{SLOT_CNT_W - 1{1'b0}}, log_accept[src_acc]};
      log_refused = log_refused +
          {{SLOT_CNT_W - 1{1'b0}}, log_rep_valid[src_acc] && !log_accept[src_acc]};
    end
  end

  assign log_popped = log_pop && !log_empty;

  // refused and lost reports reach the overflow count one cycle later,
  // which keeps the saturating add off the acceptance path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_slot_valid <= {SOURCES{1'b0}};
      log_staged     <= {SLOT_CNT_W{1'b0}};
      log_used       <= {CNT_W{1'b0}};
      log_missed     <= {MISSED_W{1'b0}};
      log_overflow   <= {OVF_W{1'b0}};
    end else begin
      log_slot_valid <= (log_slot_valid & ~log_drain) | log_accept;
      log_staged <= log_behind + log_taken;
      log_used       <= log_used + {{CNT_W - SLOT_CNT_W{1'b0}}, log_taken} -
          {{CNT_W - 1{1'b0}}, log_popped};
      log_missed     <= {{MISSED_W - SLOT_CNT_W{1'b0}}, log_refused} +
          {{MISSED_W - LOST_W{1'b0}}, log_lost};
      log_overflow <= log_overflow_sum[OVF_W] ? OVF_MAX : log_overflow_sum[OVF_W-1:0];
    end
  end

  assign log_overflow_sum = {1'b0, log_overflow} + {{OVF_W + 1 - MISSED_W{1'b0}}, log_missed};

  // reports of one cycle queue behind the staged ones in source order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (src_wait = 0; src_wait < SOURCES; src_wait = src_wait + 1)
      log_wait[src_wait] <= {SLOT_CNT_W{1'b0}};
    end else begin
      for (src_wait = 0; src_wait < SOURCES; src_wait = src_wait + 1) begin
        if (log_accept[src_wait]) log_wait[src_wait] <= log_behind + log_ahead[src_wait];
        else if (log_slot_valid[src_wait] && !log_drain[src_wait])
          log_wait[src_wait] <= log_wait[src_wait] - 1'b1;
      end
    end
  end

  // staged entries
  genvar slot;
  generate
    for (slot = 0; slot < SOURCES; slot = slot + 1) begin : g_slot
      mdk_greg #(
          .WIDTH(ENTRY_W),
          .RESET(0)
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .reg_en(log_accept[slot]),
          .reg_d({
            log_rep_src[MDK_ERR_SRC_W*slot+:MDK_ERR_SRC_W],
            log_rep_index[MDK_ERR_INDEX_W*slot+:MDK_ERR_INDEX_W],
            log_rep_seq[MDK_SEQ_W*slot+:MDK_SEQ_W]
          }),
          .reg_q(log_slot_entry[ENTRY_W*slot+:ENTRY_W])
      );
    end
  endgenerate

  mdk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(MDK_ERRLOG_DEPTH),
      .CNT_W(CNT_W)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (log_push),
      .fifo_wdata(log_push_entry),
      .fifo_full (log_full),
      .fifo_pop  (log_pop),
      .fifo_rdata(log_head),
      .fifo_empty(log_empty),
      .fifo_count(log_count)
  );

  // the interrupt cause is registered because it leaves the unit on a csr_ port,
  // whose budget assumes a register. it follows the log one cycle late
  reg log_pending_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) log_pending_q <= 1'b0;
    else log_pending_q <= !log_empty || (log_slot_valid != {SOURCES{1'b0}});
  end

  assign log_pending = log_pending_q;

endmodule
