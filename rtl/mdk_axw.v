module mdk_axw (
    clk,
    rst_n,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wuser,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bresp,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    csr_cmd_resume,
    csr_scrub_tick,
    csr_cpl_base,
    csr_evt_base,
    act_wb_we,
    act_wb_addr,
    act_wb_data,
    axw_wb_rptr,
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
    ctx_rd_valid,
    axw_rd_ready,
    ctx_rd_addr,
    ctx_rd_len,
    axw_rdat_valid,
    axw_rdat_data,
    axw_rdat_last,
    axw_rdat_err,
    rng_wr_valid,
    axw_rwr_ready,
    rng_wr_ring,
    rng_wr_addr,
    rng_wr_data,
    rng_wr_strb,
    axw_rwr_done,
    axw_rwr_done_ring,
    axw_rwr_done_err,
    axw_ring_busy,
    axw_cpl_valid,
    rng_cpl_ready,
    axw_cpl_ctx,
    axw_cpl_addr,
    axw_cpl_records,
    axw_cpl_bytes,
    axw_cpl_flags,
    axw_evt_valid,
    rng_axw_evt_ready,
    axw_evt_entry,
    axw_stopped,
    axw_write_error,
    axw_read_error,
    axw_werr_addr,
    axw_err_valid,
    axw_err_src,
    axw_err_index,
    axw_err_seq,
    axw_err_lost,
    axw_idle
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_iface.vh"

  localparam integer CTX16_W = 16;
  localparam integer OUTB_W = 8;
  localparam integer LEN_W = 8;
  localparam integer BEAT_SHIFT = 5;
  localparam integer RING_SPAN_W = 20;
  localparam integer ERR_SOURCES = 8;
  localparam integer ERR_RESP = 2;
  localparam integer ERR_LOST_W = 3;
  localparam integer WQ_PTR_W = 3;
  localparam integer FLAG_INDEX_W = 6;
  localparam integer RING_Q_PTR_W = 4;
  localparam integer ERR_INDEX_W = (MDK_TRK_W > MDK_WB_ROW_W) ? MDK_TRK_W : MDK_WB_ROW_W;
  localparam [3:0] AXI_CACHE = 4'b0011;
  localparam [2:0] AXI_PROT = 3'b000;

  input wire clk;
  input wire rst_n;

  // host memory
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [MDK_ADDR_W-1:0] m_axi_awaddr;
  output wire [LEN_W-1:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [MDK_DATA_W-1:0] m_axi_wdata;
  output wire [MDK_KEEP_W-1:0] m_axi_wstrb;
  output wire [MDK_KEEP_W-1:0] m_axi_wuser;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [1:0] m_axi_bresp;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [MDK_ADDR_W-1:0] m_axi_araddr;
  output wire [LEN_W-1:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [MDK_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;

  input wire csr_cmd_resume;
  input wire csr_scrub_tick;
  // ring writes are whole beats, so the low bits of the ring bases are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MDK_ADDR_W-1:0] csr_cpl_base;
  input wire [MDK_ADDR_W-1:0] csr_evt_base;
  /* verilator lint_on UNUSEDSIGNAL */

  // write buffer
  input wire act_wb_we;
  input wire [MDK_WB_ROW_W-1:0] act_wb_addr;
  input wire [MDK_BEAT_W-1:0] act_wb_data;
  output wire [MDK_WB_ROW_W:0] axw_wb_rptr;

  // commands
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

  // free-ring reads
  input wire ctx_rd_valid;
  output wire axw_rd_ready;
  input wire [MDK_ADDR_W-1:0] ctx_rd_addr;
  input wire [LEN_W-1:0] ctx_rd_len;
  output wire axw_rdat_valid;
  output wire [MDK_DATA_W-1:0] axw_rdat_data;
  output wire axw_rdat_last;
  output wire axw_rdat_err;

  // ring writes
  input wire rng_wr_valid;
  output wire axw_rwr_ready;
  input wire rng_wr_ring;
  input wire [MDK_ADDR_W-1:0] rng_wr_addr;
  input wire [MDK_DATA_W-1:0] rng_wr_data;
  input wire [MDK_KEEP_W-1:0] rng_wr_strb;
  output wire axw_rwr_done;
  output wire axw_rwr_done_ring;
  output wire axw_rwr_done_err;
  output wire axw_ring_busy;

  // completions and events
  output wire axw_cpl_valid;
  input wire rng_cpl_ready;
  output wire [CTX16_W-1:0] axw_cpl_ctx;
  output wire [MDK_ADDR_W-1:0] axw_cpl_addr;
  output wire [MDK_RECS_W-1:0] axw_cpl_records;
  output wire [MDK_CPL_BYTES_W-1:0] axw_cpl_bytes;
  output wire [MDK_CPL_FLAG_W-1:0] axw_cpl_flags;
  output wire axw_evt_valid;
  input wire rng_axw_evt_ready;
  output wire [MDK_RING_ENTRY_W-1:0] axw_evt_entry;

  // status and errors
  output wire axw_stopped;
  output wire axw_write_error;
  output wire axw_read_error;
  output wire [MDK_ADDR_W-1:0] axw_werr_addr;
  output reg axw_err_valid;
  output reg [MDK_ERR_SRC_W-1:0] axw_err_src;
  output reg [MDK_ERR_INDEX_W-1:0] axw_err_index;
  output reg [MDK_SEQ_W-1:0] axw_err_seq;
  output reg [ERR_LOST_W-1:0] axw_err_lost;
  output wire axw_idle;

  // issue to tracker and write path
  wire                               trk_room_entry;
  wire                               trk_room_common;
  wire                               trk_room_any;
  wire                               trk_ring_room;
  wire                               trk_stopped;
  wire                               trk_alloc;
  wire    [                     1:0] trk_alloc_kind;
  wire    [             CTX16_W-1:0] trk_alloc_ctx;
  wire    [          MDK_ADDR_W-1:0] trk_alloc_addr;
  wire    [          MDK_RECS_W-1:0] trk_alloc_records;
  wire    [     MDK_CPL_BYTES_W-1:0] trk_alloc_bytes;
  wire    [      MDK_CPL_FLAG_W-1:0] trk_alloc_flags;
  wire    [           MDK_SEQ_W-1:0] trk_alloc_seq;
  wire    [RING_SPAN_W-1:BEAT_SHIFT] trk_ring_addr;
  wire                               trk_ring_issue;
  wire                               trk_ring_sel;
  wire                               wq_push;
  wire    [                     1:0] wq_kind;
  wire    [        MDK_WB_ROW_W-1:0] wq_row;
  wire    [         MDK_BEATS_W-1:0] wq_beats;
  wire                               wq_header;
  wire    [             CTX16_W-1:0] wq_ctx;
  wire    [              OUTB_W-1:0] wq_outcome;
  wire                               wq_full;
  wire                               ring_take;
  wire    [          MDK_DATA_W-1:0] ring_data;
  wire    [          MDK_KEEP_W-1:0] ring_strb;
  wire                               ring_busy;
  wire                               issue_idle;

  // write path and tracker status
  wire                               wr_perr;
  wire    [        MDK_WB_ROW_W-1:0] wr_perr_row;
  wire                               wr_wq_err;
  wire    [            WQ_PTR_W-1:0] wr_wq_err_row;
  wire                               wr_burst_done;
  wire                               wr_burst_perr;
  wire                               wr_idle;
  wire                               trk_resp_err;
  wire                               trk_parity_err;
  wire    [           MDK_TRK_W-1:0] trk_err_index;
  wire                               trk_ring_err;
  wire    [           MDK_TRK_W-1:0] trk_ring_index;
  wire    [           MDK_SEQ_W-1:0] trk_err_seq;
  wire                               trk_scrub_err;
  wire    [           MDK_TRK_W-1:0] trk_scrub_index;
  wire                               trk_flag_err;
  wire    [        FLAG_INDEX_W-1:0] trk_flag_index;
  wire                               trk_ring_q_err;
  wire    [        RING_Q_PTR_W-1:0] trk_ring_q_index;
  wire                               trk_idle;
  wire                               rd_idle;

  // error reports
  reg     [         ERR_SOURCES-1:0] err_pending;
  wire    [         ERR_INDEX_W-1:0] err_held_index    [0:ERR_SOURCES-1];
  reg     [         ERR_SOURCES-1:0] err_new;
  reg     [         ERR_INDEX_W-1:0] err_new_index     [0:ERR_SOURCES-1];
  reg     [         ERR_SOURCES-1:0] err_grant;
  reg     [       MDK_ERR_SRC_W-1:0] err_grant_src;
  reg     [     MDK_ERR_INDEX_W-1:0] err_grant_index;
  wire    [           MDK_SEQ_W-1:0] err_held_seq;
  wire    [         ERR_SOURCES-1:0] err_take;
  reg     [          ERR_LOST_W-1:0] err_lost_d;
  reg     [       MDK_ERR_SRC_W-1:0] err_source_code   [0:ERR_SOURCES-1];
  integer                            pick_source;
  integer                            index_source;
  integer                            lost_source;

  assign m_axi_awsize  = MDK_AXI_SIZE_32B;
  assign m_axi_awburst = MDK_AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = AXI_PROT;
  assign m_axi_arsize  = MDK_AXI_SIZE_32B;
  assign m_axi_arburst = MDK_AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = AXI_PROT;

  // commands, ring writes and write addresses
  mdk_axw_iss u_iss (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_cmd_valid    (ctx_cmd_valid),
      .axw_cmd_ready    (axw_cmd_ready),
      .ctx_cmd_kind     (ctx_cmd_kind),
      .ctx_cmd_addr     (ctx_cmd_addr),
      .ctx_cmd_beats    (ctx_cmd_beats),
      .ctx_cmd_row      (ctx_cmd_row),
      .ctx_cmd_ctx      (ctx_cmd_ctx),
      .ctx_cmd_outcome  (ctx_cmd_outcome),
      .ctx_cmd_records  (ctx_cmd_records),
      .ctx_cmd_bytes    (ctx_cmd_bytes),
      .ctx_cmd_flags    (ctx_cmd_flags),
      .ctx_cmd_seq      (ctx_cmd_seq),
      .rng_wr_valid     (rng_wr_valid),
      .axw_rwr_ready    (axw_rwr_ready),
      .rng_wr_ring      (rng_wr_ring),
      .rng_wr_addr      (rng_wr_addr),
      .rng_wr_data      (rng_wr_data),
      .rng_wr_strb      (rng_wr_strb),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .trk_room_entry   (trk_room_entry),
      .trk_room_common  (trk_room_common),
      .trk_room_any     (trk_room_any),
      .trk_ring_room    (trk_ring_room),
      .trk_stopped      (trk_stopped),
      .trk_alloc        (trk_alloc),
      .trk_alloc_kind   (trk_alloc_kind),
      .trk_alloc_ctx    (trk_alloc_ctx),
      .trk_alloc_addr   (trk_alloc_addr),
      .trk_alloc_records(trk_alloc_records),
      .trk_alloc_bytes  (trk_alloc_bytes),
      .trk_alloc_flags  (trk_alloc_flags),
      .trk_alloc_seq    (trk_alloc_seq),
      .trk_ring_issue   (trk_ring_issue),
      .trk_ring_sel     (trk_ring_sel),
      .trk_ring_addr    (trk_ring_addr),
      .wq_push          (wq_push),
      .wq_kind          (wq_kind),
      .wq_row           (wq_row),
      .wq_beats         (wq_beats),
      .wq_header        (wq_header),
      .wq_ctx           (wq_ctx),
      .wq_outcome       (wq_outcome),
      .wq_full          (wq_full),
      .ring_take        (ring_take),
      .ring_data        (ring_data),
      .ring_strb        (ring_strb),
      .ring_busy        (ring_busy),
      .issue_idle       (issue_idle)
  );

  // write buffer and write data
  mdk_axw_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .act_wb_we    (act_wb_we),
      .act_wb_addr  (act_wb_addr),
      .act_wb_data  (act_wb_data),
      .axw_wb_rptr  (axw_wb_rptr),
      .wq_push      (wq_push),
      .wq_kind      (wq_kind),
      .wq_row       (wq_row),
      .wq_beats     (wq_beats),
      .wq_header    (wq_header),
      .wq_ctx       (wq_ctx),
      .wq_outcome   (wq_outcome),
      .wq_full      (wq_full),
      .ring_take    (ring_take),
      .ring_data    (ring_data),
      .ring_strb    (ring_strb),
      .ring_busy    (ring_busy),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wuser  (m_axi_wuser),
      .m_axi_wlast  (m_axi_wlast),
      .wr_perr      (wr_perr),
      .wr_perr_row  (wr_perr_row),
      .wr_wq_err    (wr_wq_err),
      .wr_wq_err_row(wr_wq_err_row),
      .wr_burst_done(wr_burst_done),
      .wr_burst_perr(wr_burst_perr),
      .wr_idle      (wr_idle)
  );

  // burst tracker and responses
  mdk_axw_trk u_trk (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_cmd_resume   (csr_cmd_resume),
      .csr_scrub_tick   (csr_scrub_tick),
      .csr_cpl_base     (csr_cpl_base[MDK_ADDR_W-1:BEAT_SHIFT]),
      .csr_evt_base     (csr_evt_base[MDK_ADDR_W-1:BEAT_SHIFT]),
      .trk_alloc        (trk_alloc),
      .trk_alloc_kind   (trk_alloc_kind),
      .trk_alloc_ctx    (trk_alloc_ctx),
      .trk_alloc_addr   (trk_alloc_addr),
      .trk_alloc_records(trk_alloc_records),
      .trk_alloc_bytes  (trk_alloc_bytes),
      .trk_alloc_flags  (trk_alloc_flags),
      .trk_alloc_seq    (trk_alloc_seq),
      .trk_ring_issue   (trk_ring_issue),
      .trk_ring_sel     (trk_ring_sel),
      .trk_ring_addr    (trk_ring_addr),
      .trk_room_entry   (trk_room_entry),
      .trk_room_common  (trk_room_common),
      .trk_room_any     (trk_room_any),
      .trk_ring_room    (trk_ring_room),
      .trk_stopped      (trk_stopped),
      .wr_burst_done    (wr_burst_done),
      .wr_burst_perr    (wr_burst_perr),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bresp      (m_axi_bresp),
      .axw_rwr_done     (axw_rwr_done),
      .axw_rwr_done_ring(axw_rwr_done_ring),
      .axw_rwr_done_err (axw_rwr_done_err),
      .axw_cpl_valid    (axw_cpl_valid),
      .rng_cpl_ready    (rng_cpl_ready),
      .axw_cpl_ctx      (axw_cpl_ctx),
      .axw_cpl_addr     (axw_cpl_addr),
      .axw_cpl_records  (axw_cpl_records),
      .axw_cpl_bytes    (axw_cpl_bytes),
      .axw_cpl_flags    (axw_cpl_flags),
      .axw_evt_valid    (axw_evt_valid),
      .rng_axw_evt_ready(rng_axw_evt_ready),
      .axw_evt_entry    (axw_evt_entry),
      .axw_write_error  (axw_write_error),
      .axw_werr_addr    (axw_werr_addr),
      .trk_resp_err     (trk_resp_err),
      .trk_parity_err   (trk_parity_err),
      .trk_err_index    (trk_err_index),
      .trk_ring_err     (trk_ring_err),
      .trk_ring_index   (trk_ring_index),
      .trk_err_seq      (trk_err_seq),
      .trk_scrub_err    (trk_scrub_err),
      .trk_scrub_index  (trk_scrub_index),
      .trk_flag_err     (trk_flag_err),
      .trk_flag_index   (trk_flag_index),
      .trk_ring_q_err   (trk_ring_q_err),
      .trk_ring_q_index (trk_ring_q_index),
      .trk_idle         (trk_idle)
  );

  // free-ring reads
  mdk_axw_rd u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_rd_valid  (ctx_rd_valid),
      .axw_rd_ready  (axw_rd_ready),
      .ctx_rd_addr   (ctx_rd_addr),
      .ctx_rd_len    (ctx_rd_len),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .axw_rdat_valid(axw_rdat_valid),
      .axw_rdat_data (axw_rdat_data),
      .axw_rdat_last (axw_rdat_last),
      .axw_rdat_err  (axw_rdat_err),
      .axw_read_error(axw_read_error),
      .rd_idle       (rd_idle)
  );

  assign axw_stopped   = trk_stopped;
  assign axw_ring_busy = ring_busy;

  // each source holds one report. a second report from a source that is
  // still waiting is dropped and counted on axw_err_lost. at most one source
  // is granted, so no more than 7 reports are lost in a cycle
  always @(*) begin
    err_new = {
      trk_ring_q_err,
      trk_flag_err,
      wr_wq_err,
      trk_scrub_err,
      trk_ring_err,
      trk_resp_err,
      trk_parity_err,
      wr_perr
    };
    for (index_source = 0; index_source < ERR_SOURCES; index_source = index_source + 1) begin
      err_new_index[index_source] = {ERR_INDEX_W{1'b0}};
    end
    err_new_index[7][RING_Q_PTR_W-1:0] = trk_ring_q_index;
    err_new_index[6][FLAG_INDEX_W-1:0] = trk_flag_index;
    err_new_index[5][WQ_PTR_W-1:0]     = wr_wq_err_row;
    err_new_index[4][MDK_TRK_W-1:0]    = trk_scrub_index;
    err_new_index[3][MDK_TRK_W-1:0]    = trk_ring_index;
    err_new_index[2][MDK_TRK_W-1:0]    = trk_err_index;
    err_new_index[1][MDK_TRK_W-1:0]    = trk_err_index;
    err_new_index[0][MDK_WB_ROW_W-1:0] = wr_perr_row;
    err_source_code[7]                 = MDK_ERR_RING_QUEUE;
    err_source_code[6]                 = MDK_ERR_BURST_FLAGS;
    err_source_code[5]                 = MDK_ERR_WRITE_QUEUE;
    err_source_code[4]                 = MDK_ERR_TRACKER;
    err_source_code[3]                 = MDK_ERR_WRITE_RESP;
    err_source_code[2]                 = MDK_ERR_WRITE_RESP;
    err_source_code[1]                 = MDK_ERR_TRACKER;
    err_source_code[0]                 = MDK_ERR_WRITE_BUF;
    err_grant                          = {ERR_SOURCES{1'b0}};
    err_grant_src                      = {MDK_ERR_SRC_W{1'b0}};
    err_grant_index                    = {MDK_ERR_INDEX_W{1'b0}};
    for (pick_source = 0; pick_source < ERR_SOURCES; pick_source = pick_source + 1) begin
      if (err_pending[pick_source]) begin
        err_grant = {ERR_SOURCES{1'b0}};
        err_grant[pick_source] = 1'b1;
        err_grant_src = err_source_code[pick_source];
        err_grant_index = {{(MDK_ERR_INDEX_W - ERR_INDEX_W) {1'b0}}, err_held_index[pick_source]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_pending <= {ERR_SOURCES{1'b0}};
    end else begin
      err_pending <= (err_pending & ~err_grant) | err_new;
    end
  end

  genvar held_source;
  generate
    for (held_source = 0; held_source < ERR_SOURCES; held_source = held_source + 1) begin : gen_held
      assign err_take[held_source] = err_new[held_source]
          && (!err_pending[held_source] || err_grant[held_source]);

      mdk_greg #(
          .WIDTH(ERR_INDEX_W),
          .RESET(0)
      ) u_index (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(err_take[held_source]),
          .reg_d (err_new_index[held_source]),
          .reg_q (err_held_index[held_source])
      );
    end
  endgenerate

  mdk_greg #(
      .WIDTH(MDK_SEQ_W),
      .RESET(0)
  ) u_held_seq (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(err_take[ERR_RESP]),
      .reg_d (trk_err_seq),
      .reg_q (err_held_seq)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) axw_err_valid <= 1'b0;
    else axw_err_valid <= |err_grant;
  end

  // report fields, read only with axw_err_valid
  always @(posedge clk) begin
    axw_err_src   <= err_grant_src;
    axw_err_index <= err_grant_index;
    axw_err_seq   <= err_grant[ERR_RESP] ? err_held_seq : {MDK_SEQ_W{1'b0}};
  end

  // lost reports, counted a cycle late
  always @(*) begin
    err_lost_d = {ERR_LOST_W{1'b0}};
    for (lost_source = 0; lost_source < ERR_SOURCES; lost_source = lost_source + 1) begin
      err_lost_d = err_lost_d + {{(ERR_LOST_W - 1) {1'b0}},
          err_new[lost_source] && !err_take[lost_source]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) axw_err_lost <= {ERR_LOST_W{1'b0}};
    else axw_err_lost <= err_lost_d;
  end

  assign axw_idle = issue_idle && wr_idle && trk_idle && rd_idle && !(|err_pending);

endmodule
