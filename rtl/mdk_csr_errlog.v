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

  parameter integer SOURCES = 9;
  parameter integer LOST_W = 3;

  localparam integer ENTRY_W = MDK_ERR_SRC_W + MDK_ERR_INDEX_W + MDK_SEQ_W;
  localparam integer CNT_W = $clog2(MDK_ERRLOG_DEPTH + 1);
  localparam integer SLOT_CNT_W = $clog2(SOURCES + 1);
  localparam integer USED_W = CNT_W + 1;
  localparam integer OVF_W = 16;
  localparam [USED_W-1:0] DEPTH_USED = MDK_ERRLOG_DEPTH[USED_W-1:0];
  localparam [OVF_W-1:0] OVF_MAX = {OVF_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // reports, one per source
  input wire [SOURCES-1:0] log_rep_valid;
  input wire [SOURCES*MDK_ERR_SRC_W-1:0] log_rep_src;
  input wire [SOURCES*MDK_ERR_INDEX_W-1:0] log_rep_index;
  input wire [SOURCES*MDK_SEQ_W-1:0] log_rep_seq;

  // reports that a unit dropped before sending them
  input wire [LOST_W-1:0] log_lost;

  // register side
  input wire log_pop;
  output wire [ENTRY_W-1:0] log_head;
  output wire [CNT_W-1:0] log_count;
  output reg [OVF_W-1:0] log_overflow;
  output wire log_pending;

  // staging slots
  reg [SOURCES-1:0] log_slot_valid;
  reg [ENTRY_W-1:0] log_slot_entry[0:SOURCES-1];
  reg [SLOT_CNT_W-1:0] log_wait[0:SOURCES-1];
  reg [SLOT_CNT_W-1:0] log_wait_new[0:SOURCES-1];
  reg [SLOT_CNT_W-1:0] log_behind;
  reg [SOURCES-1:0] log_drain;
  reg [SOURCES-1:0] log_accept;
  reg [ENTRY_W-1:0] log_push_entry;
  reg [SLOT_CNT_W-1:0] log_staged;
  reg [SLOT_CNT_W-1:0] log_ahead;
  reg [SLOT_CNT_W-1:0] log_refused;
  wire [OVF_W:0] log_overflow_sum;
  reg [USED_W-1:0] log_room;
  reg log_found;
  integer src_drain;
  integer src_acc;
  integer src_wait;
  integer src_wr;

  // log storage
  // the bound checker confirms that a staged report never meets a full FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  wire log_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire log_empty;
  wire log_push;

  // Staged reports leave for the FIFO one per cycle, in arrival order. Each
  // slot counts down the cycles until its turn, which is fixed when the
  // report is staged, and the slot at zero drains.
  always @* begin
    log_push_entry = {ENTRY_W{1'b0}};
    log_found      = 1'b0;
    log_staged     = {SLOT_CNT_W{1'b0}};
    for (src_drain = 0; src_drain < SOURCES; src_drain = src_drain + 1) begin
      log_staged = log_staged + {{SLOT_CNT_W - 1{1'b0}}, log_slot_valid[src_drain]};
      log_drain[src_drain] = log_slot_valid[src_drain] && log_wait[src_drain] == {SLOT_CNT_W{1'b0}};
      if (log_drain[src_drain]) log_push_entry = log_push_entry | log_slot_entry[src_drain];
      log_found = log_found || log_drain[src_drain];
    end
  end

  assign log_push = log_found;

  // Staged reports count against the log's depth, so a staged report always
  // fits once it reaches the FIFO. A report is counted as overflow when the
  // log holds 16 entries or when its own unit still has one staged.
  always @* begin
    log_room = DEPTH_USED - ({1'b0, log_count} + {{USED_W - SLOT_CNT_W{1'b0}}, log_staged});
    log_ahead = {SLOT_CNT_W{1'b0}};
    log_refused = {SLOT_CNT_W{1'b0}};
    log_behind = log_found ? log_staged - 1'b1 : log_staged;
    for (src_acc = 0; src_acc < SOURCES; src_acc = src_acc + 1) begin
      log_accept[src_acc]   = 1'b0;
      log_wait_new[src_acc] = log_behind + log_ahead;
      if (log_rep_valid[src_acc]) begin
        if ((!log_slot_valid[src_acc] || log_drain[src_acc]) &&
            ({{USED_W - SLOT_CNT_W{1'b0}}, log_ahead} < log_room)) begin
          log_accept[src_acc] = 1'b1;
          log_ahead = log_ahead + 1'b1;
        end else begin
          log_refused = log_refused + 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_slot_valid <= {SOURCES{1'b0}};
      log_overflow   <= {OVF_W{1'b0}};
    end else begin
      log_slot_valid <= (log_slot_valid & ~log_drain) | log_accept;
      log_overflow   <= log_overflow_sum[OVF_W] ? OVF_MAX : log_overflow_sum[OVF_W-1:0];
    end
  end

  assign log_overflow_sum = {1'b0, log_overflow} + {{OVF_W + 1 - SLOT_CNT_W{1'b0}}, log_refused}
      + {{OVF_W + 1 - LOST_W{1'b0}}, log_lost};

  // Reports of one cycle queue behind the staged ones in source order.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (src_wait = 0; src_wait < SOURCES; src_wait = src_wait + 1)
      log_wait[src_wait] <= {SLOT_CNT_W{1'b0}};
    end else begin
      for (src_wait = 0; src_wait < SOURCES; src_wait = src_wait + 1) begin
        if (log_accept[src_wait]) log_wait[src_wait] <= log_wait_new[src_wait];
        else if (log_slot_valid[src_wait] && !log_drain[src_wait])
          log_wait[src_wait] <= log_wait[src_wait] - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (src_wr = 0; src_wr < SOURCES; src_wr = src_wr + 1) begin
      if (log_accept[src_wr]) begin
        log_slot_entry[src_wr] <= {
          log_rep_src[MDK_ERR_SRC_W*src_wr+:MDK_ERR_SRC_W],
          log_rep_index[MDK_ERR_INDEX_W*src_wr+:MDK_ERR_INDEX_W],
          log_rep_seq[MDK_SEQ_W*src_wr+:MDK_SEQ_W]
        };
      end
    end
  end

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

  assign log_pending = !log_empty || (log_slot_valid != {SOURCES{1'b0}});

endmodule
