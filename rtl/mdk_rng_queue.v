module mdk_rng_queue #(
    parameter integer DEPTH  = 8,
    parameter integer SLOT_W = 3
) (
    clk,
    rst_n,
    q_push,
    q_push_tag,
    q_push_slot,
    q_full,
    csr_log2,
    csr_cons,
    csr_restart,
    base_aligned,
    q_cand,
    q_cand_slot,
    q_cand_next,
    q_cand_index,
    q_cand_pair,
    q_take,
    q_take_slot,
    q_take_pair,
    q_done,
    q_done_err,
    q_prod,
    q_written,
    q_tag_waiting,
    q_idle
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_iface.vh"

  localparam integer IDX_W = MDK_RING_IDX_W;
  localparam integer PTR_W = SLOT_W + 1;
  localparam integer DONE_W = SLOT_W + 1;
  localparam integer DONE_CNT_W = SLOT_W + 1;

  // entry states
  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_SENT = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  input wire clk;
  input wire rst_n;

  // new entries
  input wire q_push;
  input wire q_push_tag;
  output wire [SLOT_W-1:0] q_push_slot;
  output wire q_full;

  // ring geometry
  input wire [MDK_RING_LOG2_W-1:0] csr_log2;
  input wire [IDX_W-1:0] csr_cons;
  input wire csr_restart;
  input wire base_aligned;

  // next write
  output reg q_cand;
  output reg [SLOT_W-1:0] q_cand_slot;
  output reg [SLOT_W-1:0] q_cand_next;
  output reg [IDX_W-1:0] q_cand_index;
  output reg q_cand_pair;
  input wire q_take;
  input wire [SLOT_W-1:0] q_take_slot;
  input wire q_take_pair;

  // responses in issue order
  input wire q_done;
  input wire q_done_err;

  output reg [IDX_W-1:0] q_prod;
  output wire [1:0] q_written;
  output reg q_tag_waiting;
  output wire q_idle;

  reg     [     DEPTH-1:0] q_tag;
  reg     [           1:0] q_state         [0:DEPTH-1];
  reg     [     PTR_W-1:0] q_head;
  reg     [     PTR_W-1:0] q_tail;
  wire    [     PTR_W-1:0] q_count;
  wire    [    SLOT_W-1:0] head_slot;
  wire    [    SLOT_W-1:0] head_next;
  wire    [    SLOT_W-1:0] tail_slot;
  wire                     retire_one;
  wire                     retire_two;

  // issue order of writes in flight
  wire    [    DONE_W-1:0] done_rdata;
  // the issue order bounds the queue, so its flags are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     done_full;
  wire                     done_empty;
  wire    [DONE_CNT_W-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [    SLOT_W-1:0] done_slot;
  wire                     done_pair;

  // candidate search
  wire    [     IDX_W-1:0] ring_mask;
  reg     [    SLOT_W-1:0] scan_slot;
  reg     [     DEPTH-1:0] scan_wait;
  reg                      first_found;
  reg     [    SLOT_W-1:0] first_step;
  wire    [     DEPTH-1:0] wait_after;
  wire                     next_wait;
  wire    [     IDX_W-1:0] first_index;
  wire    [     IDX_W-1:0] ring_used;
  wire                     host_ahead;
  wire    [     IDX_W-1:0] ring_held;
  wire    [     IDX_W-1:0] first_used0;
  wire    [     IDX_W-1:0] first_used1;
  wire    [     IDX_W-1:0] first_ring_slot;
  wire                     first_upper;
  wire                     first_below;
  wire                     first_above;
  wire    [     IDX_W-1:0] first_beat_end;
  wire    [    SLOT_W-1:0] first_prev;
  integer                  step;
  integer                  first_scan;
  integer                  tag_entry;
  integer                  state_entry;

  assign q_count   = q_tail - q_head;
  assign q_full    = q_count == DEPTH[PTR_W-1:0];
  assign head_slot = q_head[SLOT_W-1:0];
  assign head_next = head_slot + 1'b1;
  assign tail_slot = q_tail[SLOT_W-1:0];

  always @(posedge clk) begin
    if (q_push) q_tag[tail_slot] <= q_push_tag;
  end

  // entry data is kept outside, in the entry's slot
  assign q_push_slot = tail_slot;

  // ring fill
  // the host may take an entry that has landed before its response, so its
  // consumer index can lead the producer index. the ring then counts as empty,
  // and a failed entry can always be written again
  assign ring_mask   = ~({IDX_W{1'b1}} << csr_log2);
  assign ring_used   = q_prod - csr_cons;
  assign host_ahead  = ring_used[IDX_W-1] && ring_used[IDX_W-2:0] != {(IDX_W - 1) {1'b0}};
  assign ring_held   = host_ahead ? {IDX_W{1'b0}} : ring_used;

  // oldest waiting entry
  always @(*) begin
    for (step = 0; step < DEPTH; step = step + 1) begin
      scan_slot = head_slot + step[SLOT_W-1:0];
      scan_wait[step] = step < q_count && q_state[scan_slot] == ST_WAIT;
    end
  end

  always @(*) begin
    first_found = 1'b0;
    first_step  = {SLOT_W{1'b0}};
    for (first_scan = DEPTH - 1; first_scan >= 0; first_scan = first_scan - 1) begin
      if (scan_wait[first_scan]) begin
        first_found = 1'b1;
        first_step  = first_scan[SLOT_W-1:0];
      end
    end
  end

  assign wait_after = {1'b0, scan_wait[DEPTH-1:1]};
  assign next_wait = wait_after[first_step];
  assign first_index = q_prod + {{(IDX_W - SLOT_W) {1'b0}}, first_step};
  assign first_used0 = ring_held + {{(IDX_W - SLOT_W) {1'b0}}, first_step};
  assign first_used1 = first_used0 + 1'b1;

  // one write per beat
  // an entry waits until the previous pass of its beat is acknowledged and, in
  // the upper half, until the lower half is answered, so a failed write is
  // never overtaken on its beat and its rewrite cannot overwrite a newer entry
  assign first_ring_slot = first_index & ring_mask;
  assign first_upper = first_index[0] == base_aligned;
  assign first_below = first_upper && first_ring_slot != {IDX_W{1'b0}};
  assign first_above = !first_upper && first_ring_slot != ring_mask;
  assign first_beat_end = {{(IDX_W - SLOT_W) {1'b0}}, first_step} +
      {{(IDX_W - 1) {1'b0}}, first_above};
  assign first_prev = head_slot + first_step - 1'b1;

  // candidate and pair
  always @(*) begin
    q_cand_slot = head_slot + first_step;
    q_cand_next = head_next + first_step;
    q_cand_index = first_index;
    q_cand = first_found && (first_used0 & ~ring_mask) == {IDX_W{1'b0}}
        && (first_beat_end & ~ring_mask) == {IDX_W{1'b0}}
        && !(first_below && first_step != {SLOT_W{1'b0}} && q_state[first_prev] == ST_SENT);
    q_cand_pair  = first_found && next_wait && base_aligned && !first_index[0]
        && (first_index & ring_mask) != ring_mask && (first_used1 & ~ring_mask) == {IDX_W{1'b0}};
  end

  // tagged entry waiting
  always @(*) begin
    q_tag_waiting = 1'b0;
    for (tag_entry = 0; tag_entry < DEPTH; tag_entry = tag_entry + 1) begin
      if (q_tag[tag_entry] && q_state[tag_entry] == ST_WAIT) q_tag_waiting = 1'b1;
    end
  end

  // responses
  mdk_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(DEPTH),
      .CNT_W(DONE_CNT_W)
  ) u_done_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (q_take),
      .fifo_wdata({q_take_pair, q_take_slot}),
      .fifo_full (done_full),
      .fifo_pop  (q_done),
      .fifo_rdata(done_rdata),
      .fifo_empty(done_empty),
      .fifo_count(done_count)
  );

  assign {done_pair, done_slot} = done_rdata;

  // in-order retirement
  assign retire_one = q_count != {PTR_W{1'b0}} && q_state[head_slot] == ST_DONE;
  assign retire_two = retire_one && q_count > 1 && q_state[head_next] == ST_DONE;
  assign q_written = retire_two ? 2'd2 : (retire_one ? 2'd1 : 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_head <= {PTR_W{1'b0}};
      q_tail <= {PTR_W{1'b0}};
      q_prod <= {IDX_W{1'b0}};
    end else begin
      if (q_push) q_tail <= q_tail + 1'b1;
      q_head <= q_head + {{(PTR_W - 2) {1'b0}}, q_written};
      if (csr_restart) q_prod <= {IDX_W{1'b0}};
      else q_prod <= q_prod + {{(IDX_W - 2) {1'b0}}, q_written};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (state_entry = 0; state_entry < DEPTH; state_entry = state_entry + 1)
      q_state[state_entry] <= ST_FREE;
    end else begin
      for (state_entry = 0; state_entry < DEPTH; state_entry = state_entry + 1) begin
        if (q_push && tail_slot == state_entry[SLOT_W-1:0]) begin
          q_state[state_entry] <= ST_WAIT;
        end else if (q_take && (q_take_slot == state_entry[SLOT_W-1:0]
                                || (q_take_pair && q_take_slot + 1'b1 == state_entry[SLOT_W-1:0]))) begin
          q_state[state_entry] <= ST_SENT;
        end else if (q_done && (done_slot == state_entry[SLOT_W-1:0]
                                || (done_pair && done_slot + 1'b1 == state_entry[SLOT_W-1:0]))) begin
          q_state[state_entry] <= q_done_err ? ST_WAIT : ST_DONE;
        end else if ((retire_one && head_slot == state_entry[SLOT_W-1:0])
                     || (retire_two && head_next == state_entry[SLOT_W-1:0])) begin
          q_state[state_entry] <= ST_FREE;
        end
      end
    end
  end

  assign q_idle = q_count == {PTR_W{1'b0}};

endmodule
