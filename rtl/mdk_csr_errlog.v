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
  reg [SOURCES*SOURCES-1:0] log_older;
  reg [SOURCES*SOURCES-1:0] log_older_next;
  reg [SOURCES-1:0] log_drain;
  reg log_younger;
  reg [SOURCES-1:0] log_accept;
  reg [ENTRY_W-1:0] log_push_entry;
  reg [SLOT_CNT_W-1:0] log_staged;
  reg [SLOT_CNT_W-1:0] log_ahead;
  reg [SLOT_CNT_W-1:0] log_refused;
  wire [OVF_W:0] log_overflow_sum;
  reg [USED_W-1:0] log_room;
  reg log_found;
  integer src_drain;
  integer other_drain;
  integer src_acc;
  integer src_age;
  integer other_age;
  integer src_wr;

  // log storage
  wire log_full;
  wire log_empty;
  wire log_push;

  // The oldest staged report moves to the FIFO when it has room. Bit
  // SOURCES*i+j of log_older is set when slot i was filled before slot j.
  always @* begin
    log_drain      = {SOURCES{1'b0}};
    log_push_entry = {ENTRY_W{1'b0}};
    log_found      = 1'b0;
    log_staged     = {SLOT_CNT_W{1'b0}};
    for (src_drain = 0; src_drain < SOURCES; src_drain = src_drain + 1) begin
      log_staged  = log_staged + {{SLOT_CNT_W - 1{1'b0}}, log_slot_valid[src_drain]};
      log_younger = 1'b0;
      for (other_drain = 0; other_drain < SOURCES; other_drain = other_drain + 1) begin
        if (other_drain != src_drain && log_slot_valid[other_drain] && log_older[SOURCES*other_drain+src_drain])
          log_younger = 1'b1;
      end
      if (log_slot_valid[src_drain] && !log_younger && !log_full) begin
        log_drain[src_drain] = 1'b1;
        log_push_entry       = log_slot_entry[src_drain];
        log_found            = 1'b1;
      end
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
    for (src_acc = 0; src_acc < SOURCES; src_acc = src_acc + 1) begin
      log_accept[src_acc] = 1'b0;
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

  // Reports of one cycle are ordered by source number.
  always @* begin
    log_older_next = log_older;
    for (src_age = 0; src_age < SOURCES; src_age = src_age + 1) begin
      for (other_age = 0; other_age < SOURCES; other_age = other_age + 1) begin
        if (log_accept[src_age] && log_accept[other_age])
          log_older_next[SOURCES*src_age+other_age] = (src_age < other_age);
        else if (log_accept[src_age]) log_older_next[SOURCES*src_age+other_age] = 1'b0;
        else if (log_accept[other_age]) log_older_next[SOURCES*src_age+other_age] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_slot_valid <= {SOURCES{1'b0}};
      log_older      <= {SOURCES * SOURCES{1'b0}};
      log_overflow   <= {OVF_W{1'b0}};
    end else begin
      log_slot_valid <= (log_slot_valid & ~log_drain) | log_accept;
      log_older      <= log_older_next;
      log_overflow <= log_overflow_sum[OVF_W] ? OVF_MAX : log_overflow_sum[OVF_W-1:0];
    end
  end

  assign log_overflow_sum = {1'b0, log_overflow} + {{OVF_W + 1 - SLOT_CNT_W{1'b0}}, log_refused}
      + {{OVF_W + 1 - LOST_W{1'b0}}, log_lost};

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
