module mdk_axw_order_sva #(
    parameter int ROW_W = 7,
    parameter int ENTRIES = 256,
    parameter int RESERVE = 4
) (
    input wire         clk,
    input wire         rst_n,
    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [ 47:0] m_axi_awaddr,
    input wire [  7:0] m_axi_awlen,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire [255:0] m_axi_wdata,
    input wire [ 31:0] m_axi_wstrb,
    input wire [ 31:0] m_axi_wuser,
    input wire         m_axi_bvalid,
    input wire         m_axi_bready,
    input wire         act_wb_we,
    input wire [ROW_W-1:0] act_wb_addr,
    input wire [287:0] act_wb_data,
    input wire         ctx_cmd_valid,
    input wire         axw_cmd_ready,
    input wire [  1:0] ctx_cmd_kind,
    input wire [ 47:0] ctx_cmd_addr,
    input wire [  5:0] ctx_cmd_beats,
    input wire [ROW_W-1:0] ctx_cmd_row,
    input wire [ 15:0] ctx_cmd_ctx,
    input wire [  9:0] ctx_cmd_records,
    input wire [ 16:0] ctx_cmd_bytes,
    input wire [  7:0] ctx_cmd_flags,
    input wire         rng_wr_valid,
    input wire         axw_rwr_ready,
    input wire         rng_wr_ring,
    input wire [ 47:0] rng_wr_addr,
    input wire [255:0] rng_wr_data,
    input wire [ 31:0] rng_wr_strb,
    input wire         axw_rwr_done,
    input wire         axw_rwr_done_ring,
    input wire         axw_cpl_valid,
    input wire         rng_cpl_ready,
    input wire         rng_axw_evt_ready,
    input wire [ 15:0] axw_cpl_ctx,
    input wire [ 47:0] axw_cpl_addr,
    input wire [  9:0] axw_cpl_records,
    input wire [ 16:0] axw_cpl_bytes,
    input wire [  7:0] axw_cpl_flags,
    input wire         axw_stopped,
    input wire         axw_idle
);

  localparam int ROWS = 1 << ROW_W;
  localparam int PAGE_BEATS = 128;
  localparam int MAX_BEATS = 32;
  localparam int CPL_BOUND = ENTRIES + 4;
  localparam int RING_BOUND = (ENTRIES - RESERVE) * MAX_BEATS + 8;
  localparam bit [1:0] CMD_WRITE = 2'd0;
  localparam bit [1:0] CMD_CPL = 2'd2;
  localparam bit [7:0] FLAGS_AFTER_COMMIT = 8'b0000_1010;

  typedef enum logic [1:0] {
    KIND_RECORD,
    KIND_CPL,
    KIND_EVT
  } kind_t;

  typedef struct {
    logic [47:0] addr;
    int          beats;
  } burst_t;

  typedef struct {
    logic [255:0] data;
    bit           header;
  } beat_t;

  typedef struct {
    logic         ring;
    logic [47:0]  addr;
    logic [255:0] data;
    logic [31:0]  strb;
  } ring_write_t;

  typedef struct {
    int          need;
    logic [15:0] ctx;
    logic [47:0] addr;
    logic [9:0]  records;
    logic [16:0] bytes;
    logic [7:0]  flags;
  } cpl_t;

  typedef struct {
    kind_t       kind;
    int          beats;
    ring_write_t ring;
  } offered_t;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // write buffer copy, bytes only
  logic [255:0] rows[ROWS];

  always @(posedge clk) begin
    if (act_wb_we) begin
      for (int lane = 0; lane < 32; lane++) rows[act_wb_addr][8*lane+:8] <= act_wb_data[9*lane+:8];
    end
  end

  // expected traffic
  burst_t record_bursts[$];
  beat_t record_beats[$];
  ring_write_t ring_writes[$];
  logic ring_done_queue[$];
  cpl_t cpls[$];
  offered_t w_queue[$];
  kind_t b_queue[$];

  int bursts_committed;
  int record_responses;
  int ring_responses;
  int ring_done_count;
  int offered;
  int responses;
  int cpl_ring_pending;
  int w_beat;
  int cpl_wait;
  int ring_wait;
  bit aw_waiting;
  bit aw_matched;
  bit w_matched;
  bit w_data_ok;
  bit cpl_fields_ok;
  bit ring_done_ok;
  kind_t aw_kind;
  bit aw_new;
  bit cpl_due;
  bit b_ring;

  assign aw_new = m_axi_awvalid && !aw_waiting;

  // a byte whose stored parity disagrees with it was upset in the buffer and
  // is flagged by the unit, so it is left out of the data compare
  function automatic bit record_beat_ok(input beat_t expected);
    for (int lane = 0; lane < 32; lane++) begin
      if (expected.header && lane >= 12 && lane <= 14) continue;
      if (m_axi_wuser[lane] != ~^m_axi_wdata[8*lane+:8]) continue;
      if (m_axi_wdata[8*lane+:8] != expected.data[8*lane+:8]) return 1'b0;
    end
    return &m_axi_wstrb;
  endfunction

  function automatic bit ring_beat_ok(input ring_write_t expected);
    for (int lane = 0; lane < 32; lane++) begin
      if (expected.strb[lane] && m_axi_wdata[8*lane+:8] != expected.data[8*lane+:8]) return 1'b0;
    end
    return m_axi_wstrb == expected.strb;
  endfunction

  always_comb begin
    aw_matched = 1'b0;
    aw_kind = KIND_RECORD;
    if (record_bursts.size() != 0 && m_axi_awaddr == record_bursts[0].addr
        && int'(m_axi_awlen) + 1 == record_bursts[0].beats) begin
      aw_matched = 1'b1;
    end else if (ring_writes.size() != 0 && m_axi_awaddr == ring_writes[0].addr
        && m_axi_awlen == 8'd0) begin
      aw_matched = 1'b1;
      aw_kind = ring_writes[0].ring ? KIND_EVT : KIND_CPL;
    end

    w_matched = w_queue.size() != 0;
    w_data_ok = 1'b0;
    if (w_matched) begin
      if (w_queue[0].kind == KIND_RECORD) begin
        w_data_ok = record_beats.size() != 0 && record_beat_ok(record_beats[0]);
      end else begin
        w_data_ok = ring_beat_ok(w_queue[0].ring);
      end
    end

    cpl_fields_ok = cpls.size() != 0;
    if (cpls.size() != 0 && (axw_cpl_flags & FLAGS_AFTER_COMMIT) == 8'd0) begin
      cpl_fields_ok = axw_cpl_ctx == cpls[0].ctx && axw_cpl_addr == cpls[0].addr
          && axw_cpl_records == cpls[0].records && axw_cpl_bytes == cpls[0].bytes
          && axw_cpl_flags == cpls[0].flags;
    end
    cpl_due = cpls.size() != 0 && record_responses >= cpls[0].need;

    b_ring = m_axi_bvalid && m_axi_bready && b_queue.size() != 0 && b_queue[0] != KIND_RECORD;
    ring_done_ok = ring_done_queue.size() != 0 && ring_done_queue[0] == axw_rwr_done_ring;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_bursts.delete();
      record_beats.delete();
      ring_writes.delete();
      ring_done_queue.delete();
      cpls.delete();
      w_queue.delete();
      b_queue.delete();
      bursts_committed <= 0;
      record_responses <= 0;
      ring_responses <= 0;
      ring_done_count <= 0;
      offered <= 0;
      responses <= 0;
      cpl_ring_pending <= 0;
      w_beat <= 0;
      cpl_wait <= 0;
      ring_wait <= 0;
      aw_waiting <= 1'b0;
    end else begin
      // commands
      if (ctx_cmd_valid && axw_cmd_ready && ctx_cmd_kind == CMD_WRITE) begin
        burst_t burst;
        int first;
        first = PAGE_BEATS - int'(ctx_cmd_addr[11:5]);
        if (first > int'(ctx_cmd_beats)) first = int'(ctx_cmd_beats);
        burst.addr = ctx_cmd_addr;
        burst.beats = first;
        record_bursts.push_back(burst);
        if (first < int'(ctx_cmd_beats)) begin
          burst.addr = ctx_cmd_addr + 48'(32 * first);
          burst.beats = int'(ctx_cmd_beats) - first;
          record_bursts.push_back(burst);
        end
        bursts_committed <= bursts_committed + (first < int'(ctx_cmd_beats) ? 2 : 1);
        for (int beat = 0; beat < int'(ctx_cmd_beats); beat++) begin
          beat_t expected;
          expected.data = rows[ROW_W'(int'(ctx_cmd_row) + beat)];
          expected.header = beat == 0;
          record_beats.push_back(expected);
        end
      end
      if (ctx_cmd_valid && axw_cmd_ready && ctx_cmd_kind == CMD_CPL) begin
        cpl_t cpl;
        cpl.need = bursts_committed;
        cpl.ctx = ctx_cmd_ctx;
        cpl.addr = ctx_cmd_addr;
        cpl.records = ctx_cmd_records;
        cpl.bytes = ctx_cmd_bytes;
        cpl.flags = ctx_cmd_flags;
        cpls.push_back(cpl);
      end

      // ring writes
      if (rng_wr_valid && axw_rwr_ready) begin
        ring_write_t write;
        write.ring = rng_wr_ring;
        write.addr = rng_wr_addr;
        write.data = rng_wr_data;
        write.strb = rng_wr_strb;
        ring_writes.push_back(write);
        ring_done_queue.push_back(rng_wr_ring);
      end

      // write addresses
      aw_waiting <= m_axi_awvalid && !m_axi_awready;
      if (aw_new && aw_matched) begin
        offered_t item;
        item.kind = aw_kind;
        item.beats = int'(m_axi_awlen) + 1;
        if (aw_kind == KIND_RECORD) begin
          void'(record_bursts.pop_front());
        end else begin
          item.ring = ring_writes.pop_front();
        end
        w_queue.push_back(item);
        b_queue.push_back(aw_kind);
      end
      if (aw_new) offered <= offered + 1;

      // write data
      if (m_axi_wvalid && m_axi_wready && w_matched) begin
        if (w_queue[0].kind == KIND_RECORD && record_beats.size() != 0)
          void'(record_beats.pop_front());
        if (w_beat + 1 == w_queue[0].beats) begin
          void'(w_queue.pop_front());
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end

      // responses
      if (m_axi_bvalid && m_axi_bready && b_queue.size() != 0) begin
        kind_t kind;
        kind = b_queue.pop_front();
        if (kind == KIND_RECORD) record_responses <= record_responses + 1;
        else ring_responses <= ring_responses + 1;
      end
      if (m_axi_bvalid && m_axi_bready) responses <= responses + 1;
      cpl_ring_pending <= cpl_ring_pending
          + ((rng_wr_valid && axw_rwr_ready && !rng_wr_ring) ? 1 : 0)
          - ((m_axi_bvalid && m_axi_bready && b_queue.size() != 0 && b_queue[0] == KIND_CPL) ? 1 : 0);

      // completions and ring responses leave
      if (axw_cpl_valid && rng_cpl_ready && cpls.size() != 0) void'(cpls.pop_front());
      if (axw_rwr_done && ring_done_queue.size() != 0) void'(ring_done_queue.pop_front());
      if (axw_rwr_done) ring_done_count <= ring_done_count + 1;

      // waits
      // a stopped unit holds its ring writes and completions until the resume
      // command, and a completion behind a write-error event waits for the
      // event ring, so the waits count only while the unit runs and both
      // rings take entries
      cpl_wait <= cpl_due && rng_cpl_ready && rng_axw_evt_ready && !axw_cpl_valid && !axw_stopped ?
          cpl_wait + 1 : 0;
      if (rng_wr_valid && !rng_wr_ring && !axw_rwr_ready && cpl_ring_pending < RESERVE
          && !axw_stopped) begin
        if (m_axi_awready && m_axi_wready) ring_wait <= ring_wait + 1;
      end else begin
        ring_wait <= 0;
      end
    end
  end

  // every burst was committed or accepted as a ring write, in order
  a_aw_expected :
  assert property (aw_new |-> aw_matched);

  // records and ring writes reach W in order, whole and once
  a_w_expected :
  assert property (m_axi_wvalid && m_axi_wready |-> w_matched);
  a_w_data :
  assert property (m_axi_wvalid && m_axi_wready && w_matched |-> w_data_ok);

  // completions leave in order, whole, once and after their chunk's responses
  a_cpl_expected :
  assert property (axw_cpl_valid |-> cpl_fields_ok);
  a_cpl_after_response :
  assert property (axw_cpl_valid |-> cpl_due);
  a_cpl_progress :
  assert property (cpl_wait <= CPL_BOUND);

  // ring write responses come once each, in order, after their burst's response
  a_ring_done_expected :
  assert property (axw_rwr_done |-> ring_done_ok);
  a_ring_done_after_response :
  assert property (axw_rwr_done |-> ring_done_count < ring_responses + int'(b_ring));

  // outstanding bursts and the completion-ring reserve
  a_bursts_bounded :
  assert property (offered - responses <= ENTRIES);
  a_reserve_shared :
  assert property (aw_new && aw_matched && aw_kind != KIND_CPL |-> offered - responses < ENTRIES
      - RESERVE);
  a_cpl_ring_progress :
  assert property (ring_wait <= RING_BOUND);

  // nothing owed when idle
  a_idle_drained :
  assert property (axw_idle |-> record_bursts.size() == 0 && record_beats.size() == 0
      && ring_writes.size() == 0 && cpls.size() == 0 && w_queue.size() == 0
      && ring_done_queue.size() == 0 && offered == responses);

endmodule

bind mdk_axw mdk_axw_order_sva #(
    .ROW_W  (MDK_WB_ROW_W),
    .ENTRIES(MDK_TRK_ENTRIES),
    .RESERVE(MDK_TRK_CPL_RESERVE)
) u_mdk_axw_order_sva (
    .*
);
