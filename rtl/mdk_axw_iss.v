module mdk_axw_iss (
    clk,
    rst_n,
    ctx_cmd_valid,
    axw_cmd_ready,
    ctx_cmd_kind,
    ctx_cmd_addr,
    ctx_cmd_beats,
    ctx_cmd_row,
    ctx_cmd_ctx,
    ctx_cmd_outcome,
    ctx_cmd_records,
    ctx_cmd_bytes,
    ctx_cmd_flags,
    ctx_cmd_seq,
    rng_wr_valid,
    axw_rwr_ready,
    rng_wr_ring,
    rng_wr_addr,
    rng_wr_data,
    rng_wr_strb,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awaddr,
    m_axi_awlen,
    trk_room_entry,
    trk_room_common,
    trk_room_any,
    trk_ring_room,
    trk_stopped,
    trk_alloc,
    trk_alloc_kind,
    trk_alloc_ctx,
    trk_alloc_addr,
    trk_alloc_records,
    trk_alloc_bytes,
    trk_alloc_flags,
    trk_alloc_seq,
    trk_ring_issue,
    trk_ring_sel,
    trk_ring_addr,
    wq_push,
    wq_kind,
    wq_row,
    wq_beats,
    wq_header,
    wq_ctx,
    wq_outcome,
    wq_full,
    ring_take,
    ring_data,
    ring_strb,
    ring_busy,
    issue_idle
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_iface.vh"

  localparam integer CTX16_W = 16;
  localparam integer OUTB_W = 8;
  localparam integer LEN_W = 8;
  localparam integer PAGE_BEATS_W = 7;
  localparam integer CMD_W = MDK_CMD_KIND_W + MDK_ADDR_W + MDK_BEATS_W + MDK_WB_ROW_W + CTX16_W
      + OUTB_W + MDK_RECS_W + MDK_CPL_BYTES_W + MDK_CPL_FLAG_W + MDK_SEQ_W;
  localparam integer CMD_DEPTH = 1;
  localparam integer CMD_COUNT_W = 1;
  localparam integer PAGE_SHIFT = 12;
  localparam integer BEAT_SHIFT = 5;
  localparam integer RING_SPAN_W = 20;

  // tracker entry kinds
  localparam [1:0] TRK_RECORD = 2'd0;
  localparam [1:0] TRK_CPL = 2'd1;

  // write queue kinds
  localparam [1:0] WQ_RECORD = 2'd0;
  localparam [1:0] WQ_RING = 2'd1;
  localparam [1:0] WQ_RELEASE = 2'd2;

  input wire clk;
  input wire rst_n;

  // commands in commit order
  input wire ctx_cmd_valid;
  output wire axw_cmd_ready;
  input wire [MDK_CMD_KIND_W-1:0] ctx_cmd_kind;
  input wire [MDK_ADDR_W-1:0] ctx_cmd_addr;
  input wire [MDK_BEATS_W-1:0] ctx_cmd_beats;
  input wire [MDK_WB_ROW_W-1:0] ctx_cmd_row;
  input wire [CTX16_W-1:0] ctx_cmd_ctx;
  input wire [OUTB_W-1:0] ctx_cmd_outcome;
  input wire [MDK_RECS_W-1:0] ctx_cmd_records;
  input wire [MDK_CPL_BYTES_W-1:0] ctx_cmd_bytes;
  input wire [MDK_CPL_FLAG_W-1:0] ctx_cmd_flags;
  input wire [MDK_SEQ_W-1:0] ctx_cmd_seq;

  // ring writes
  input wire rng_wr_valid;
  output wire axw_rwr_ready;
  input wire rng_wr_ring;
  input wire [MDK_ADDR_W-1:0] rng_wr_addr;
  input wire [MDK_DATA_W-1:0] rng_wr_data;
  input wire [MDK_KEEP_W-1:0] rng_wr_strb;

  // write address channel
  output reg m_axi_awvalid;
  input wire m_axi_awready;
  output wire [MDK_ADDR_W-1:0] m_axi_awaddr;
  output wire [LEN_W-1:0] m_axi_awlen;

  // tracker
  input wire trk_room_entry;
  input wire trk_room_common;
  input wire trk_room_any;
  input wire trk_ring_room;
  input wire trk_stopped;
  output wire trk_alloc;
  output reg [1:0] trk_alloc_kind;
  output reg [CTX16_W-1:0] trk_alloc_ctx;
  output reg [MDK_ADDR_W-1:0] trk_alloc_addr;
  output wire [MDK_RECS_W-1:0] trk_alloc_records;
  output wire [MDK_CPL_BYTES_W-1:0] trk_alloc_bytes;
  output wire [MDK_CPL_FLAG_W-1:0] trk_alloc_flags;
  output wire [MDK_SEQ_W-1:0] trk_alloc_seq;
  output wire trk_ring_issue;
  output wire trk_ring_sel;
  output wire [RING_SPAN_W-1:BEAT_SHIFT] trk_ring_addr;

  // write data queue
  output wire wq_push;
  output reg [1:0] wq_kind;
  output reg [MDK_WB_ROW_W-1:0] wq_row;
  output reg [MDK_BEATS_W-1:0] wq_beats;
  output reg wq_header;
  output wire [CTX16_W-1:0] wq_ctx;
  output wire [OUTB_W-1:0] wq_outcome;
  input wire wq_full;
  output wire ring_take;
  output wire [MDK_DATA_W-1:0] ring_data;
  output wire [MDK_KEEP_W-1:0] ring_strb;
  input wire ring_busy;

  output wire issue_idle;

  reg                            issue_up;

  // command queue
  wire [              CMD_W-1:0] cmd_wdata;
  wire [              CMD_W-1:0] cmd_rdata;
  wire                           cmd_full;
  wire                           cmd_empty;
  wire                           cmd_pop;
  // occupancy is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        CMD_COUNT_W-1:0] cmd_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     MDK_CMD_KIND_W-1:0] cmd_kind;
  wire [         MDK_ADDR_W-1:0] cmd_addr;
  wire [        MDK_BEATS_W-1:0] cmd_beats;
  wire [       MDK_WB_ROW_W-1:0] cmd_row;
  wire [            CTX16_W-1:0] cmd_ctx;
  wire [             OUTB_W-1:0] cmd_outcome;
  wire [         MDK_RECS_W-1:0] cmd_records;
  wire [    MDK_CPL_BYTES_W-1:0] cmd_bytes;
  wire [     MDK_CPL_FLAG_W-1:0] cmd_flags;
  wire [          MDK_SEQ_W-1:0] cmd_seq;

  // page split
  reg                            split_pending;
  wire [MDK_ADDR_W-1:PAGE_SHIFT] split_page;
  wire [         MDK_ADDR_W-1:0] split_addr;
  wire [        MDK_BEATS_W-1:0] split_beats;
  wire [       MDK_WB_ROW_W-1:0] split_row;
  wire [       PAGE_BEATS_W-1:0] page_offset;
  wire [         PAGE_BEATS_W:0] page_room;
  wire                           page_cross;
  wire [        MDK_BEATS_W-1:0] first_beats;

  // requests and grants
  wire                           aw_free;
  wire                           cmd_is_write;
  wire                           cmd_is_release;
  wire                           cmd_is_cpl;
  wire                           cmd_is_undefined;
  wire                           cmd_req;
  wire                           ring_room;
  reg                            ring_held;
  wire                           ring_offer;
  wire                           ring_req;
  reg                            prefer_ring;
  wire                           grant_cmd;
  wire                           grant_ring;
  wire                           issue_burst;
  reg  [         MDK_ADDR_W-1:0] aw_addr_d;
  reg  [              LEN_W-1:0] aw_len_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) issue_up <= 1'b0;
    else issue_up <= 1'b1;
  end

  // command queue
  assign axw_cmd_ready = issue_up && !cmd_full;

  assign cmd_wdata = {
    ctx_cmd_kind,
    ctx_cmd_addr,
    ctx_cmd_beats,
    ctx_cmd_row,
    ctx_cmd_ctx,
    ctx_cmd_outcome,
    ctx_cmd_records,
    ctx_cmd_bytes,
    ctx_cmd_flags,
    ctx_cmd_seq
  };

  mdk_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH),
      .CNT_W(CMD_COUNT_W)
  ) u_cmd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (ctx_cmd_valid && axw_cmd_ready),
      .fifo_wdata(cmd_wdata),
      .fifo_full (cmd_full),
      .fifo_pop  (cmd_pop),
      .fifo_rdata(cmd_rdata),
      .fifo_empty(cmd_empty),
      .fifo_count(cmd_count)
  );

  assign {cmd_kind, cmd_addr, cmd_beats, cmd_row, cmd_ctx, cmd_outcome, cmd_records, cmd_bytes,
          cmd_flags, cmd_seq} = cmd_rdata;

  // 4 KiB split
  assign page_offset = cmd_addr[PAGE_SHIFT-1:BEAT_SHIFT];
  assign page_room = {1'b1, {PAGE_BEATS_W{1'b0}}} - {1'b0, page_offset};
  assign page_cross = {{(PAGE_BEATS_W + 1 - MDK_BEATS_W) {1'b0}}, cmd_beats} > page_room;
  assign first_beats = page_cross ? page_room[MDK_BEATS_W-1:0] : cmd_beats;

  // command kinds
  assign aw_free = !m_axi_awvalid || m_axi_awready;
  assign cmd_is_write = !cmd_empty && cmd_kind == MDK_CMD_WRITE;
  assign cmd_is_release = !cmd_empty && cmd_kind == MDK_CMD_RELEASE;
  assign cmd_is_cpl = !cmd_empty && cmd_kind == MDK_CMD_CPL;
  assign cmd_is_undefined = !cmd_empty && !cmd_is_write && !cmd_is_release && !cmd_is_cpl;

  // the second half of a split record is issued even after a write error, so
  // delivery stops on a record boundary. an undefined kind is dropped
  assign cmd_req = (cmd_is_write && aw_free && trk_room_entry && trk_room_common && !wq_full
                    && (split_pending || !trk_stopped))
      || (cmd_is_release && !wq_full)
      || (cmd_is_cpl && trk_room_entry)
      || cmd_is_undefined;

  // take a ring write whenever no ring beat is held, and issue it in the same
  // cycle or later. the ready then comes from flops only, because the port
  // has no time for a path from AW or the tracker counts. the ring unit keeps
  // the write's fields until ring_busy falls
  assign axw_rwr_ready = issue_up && !ring_busy;
  assign ring_take = rng_wr_valid && axw_rwr_ready;
  assign ring_offer = ring_take || ring_held;

  assign ring_room = (rng_wr_ring == MDK_RING_CPL[0]) ? trk_room_any : trk_room_common;
  assign ring_req = ring_offer && aw_free && !trk_stopped && !wq_full && trk_ring_room && ring_room;

  // ring writes and commands take turns
  assign grant_ring = ring_req && (prefer_ring || !cmd_req);
  assign grant_cmd = cmd_req && !grant_ring;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_ring <= 1'b0;
      ring_held   <= 1'b0;
    end else begin
      if (grant_ring) prefer_ring <= 1'b0;
      else if (grant_cmd) prefer_ring <= 1'b1;
      ring_held <= ring_offer && !grant_ring;
    end
  end

  // command retirement
  assign cmd_pop = grant_cmd && !(cmd_is_write && !split_pending && page_cross);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) split_pending <= 1'b0;
    else if (grant_cmd && cmd_is_write) split_pending <= !split_pending && page_cross;
  end

  // second half fields, read only while split_pending is set
  mdk_greg #(
      .WIDTH(MDK_ADDR_W - PAGE_SHIFT + MDK_BEATS_W + MDK_WB_ROW_W),
      .RESET(0)
  ) u_split (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(grant_cmd && cmd_is_write),
      .reg_d({
        cmd_addr[MDK_ADDR_W-1:PAGE_SHIFT] + 1'b1,
        cmd_beats - first_beats,
        cmd_row + {{(MDK_WB_ROW_W - MDK_BEATS_W) {1'b0}}, first_beats}
      }),
      .reg_q({split_page, split_beats, split_row})
  );

  assign split_addr  = {split_page, {PAGE_SHIFT{1'b0}}};

  // write address register
  assign issue_burst = grant_ring || (grant_cmd && cmd_is_write);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_axi_awvalid <= 1'b0;
    else if (issue_burst) m_axi_awvalid <= 1'b1;
    else if (m_axi_awready) m_axi_awvalid <= 1'b0;
  end

  always @(*) begin
    if (grant_ring) begin
      aw_addr_d = rng_wr_addr;
      aw_len_d  = {LEN_W{1'b0}};
    end else if (split_pending) begin
      aw_addr_d = split_addr;
      aw_len_d  = {{(LEN_W - MDK_BEATS_W) {1'b0}}, split_beats - 1'b1};
    end else begin
      aw_addr_d = cmd_addr;
      aw_len_d  = {{(LEN_W - MDK_BEATS_W) {1'b0}}, first_beats - 1'b1};
    end
  end

  mdk_greg #(
      .WIDTH(MDK_ADDR_W + LEN_W),
      .RESET(0)
  ) u_aw (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(issue_burst),
      .reg_d ({aw_addr_d, aw_len_d}),
      .reg_q ({m_axi_awaddr, m_axi_awlen})
  );

  // tracker allocation
  assign trk_alloc = grant_cmd && (cmd_is_write || cmd_is_cpl);
  assign trk_ring_issue = grant_ring;
  assign trk_ring_sel = rng_wr_ring;
  assign trk_ring_addr = rng_wr_addr[RING_SPAN_W-1:BEAT_SHIFT];
  assign trk_alloc_records = cmd_records;
  assign trk_alloc_bytes = cmd_bytes;
  assign trk_alloc_flags = cmd_flags;
  assign trk_alloc_seq = cmd_seq;

  always @(*) begin
    trk_alloc_ctx  = cmd_ctx;
    trk_alloc_kind = cmd_is_cpl ? TRK_CPL : TRK_RECORD;
    trk_alloc_addr = (cmd_is_write && split_pending) ? split_addr : cmd_addr;
  end

  // write data queue
  assign wq_push = grant_ring || (grant_cmd && (cmd_is_write || cmd_is_release));
  assign wq_ctx = cmd_ctx;
  assign wq_outcome = cmd_outcome;
  assign ring_data = rng_wr_data;
  assign ring_strb = rng_wr_strb;

  always @(*) begin
    wq_kind   = WQ_RECORD;
    wq_row    = cmd_row;
    wq_beats  = cmd_beats;
    wq_header = 1'b0;
    if (grant_ring) begin
      wq_kind  = WQ_RING;
      wq_beats = {{(MDK_BEATS_W - 1) {1'b0}}, 1'b1};
    end else if (cmd_is_release) begin
      wq_kind = WQ_RELEASE;
    end else if (split_pending) begin
      wq_row   = split_row;
      wq_beats = split_beats;
    end else begin
      wq_beats  = first_beats;
      wq_header = 1'b1;
    end
  end

  assign issue_idle = cmd_empty && !m_axi_awvalid && !split_pending;

endmodule
