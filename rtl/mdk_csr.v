module mdk_csr (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    csr_run,
    csr_sweeps_done,
    csr_rs_count,
    csr_rs_type,
    csr_rs_len,
    csr_rs_bases,
    csr_prof_k,
    csr_prof_qmean,
    csr_prof_nocall,
    csr_prof_minlen,
    csr_prof_mask,
    csr_prof_action,
    csr_undet_profile,
    csr_adp_bases,
    csr_adp_len,
    csr_adp_minov,
    csr_adp_rate,
    csr_adp_sel,
    csr_chunk_size,
    csr_cpl_base,
    csr_cpl_log2,
    csr_cpl_cons,
    csr_evt_base,
    csr_evt_log2,
    csr_evt_cons,
    csr_free_base,
    csr_free_log2,
    csr_free_prod,
    csr_cmd_drain,
    csr_cmd_flush,
    csr_cmd_resume,
    csr_cmd_ss_clear,
    csr_irq_enable,
    csr_irq_clear,
    csr_irq_count,
    csr_irq_timeout,
    csr_scrub_tick,
    csr_errlog_pending,
    csr_tbl_req,
    csr_tbl_we,
    csr_tbl_sel,
    csr_tbl_index,
    csr_tbl_wdata,
    bcm_tbl_ack,
    bcm_tbl_rdata,
    bcm_tbl_perr,
    pair_tbl_ack,
    pair_tbl_rdata,
    pair_tbl_perr,
    cnt_tbl_ack,
    cnt_tbl_rdata,
    cnt_tbl_perr,
    bcm_sweep_done,
    pair_sweep_done,
    ctx_sweep_done,
    cnt_sweep_done,
    ing_idle,
    rbuf_idle,
    prs_idle,
    adp_idle,
    bcm_idle,
    pair_idle,
    act_idle,
    ctx_idle,
    cnt_idle,
    ctx_quiet,
    axw_idle,
    rng_idle,
    ctx_flush_busy,
    ctx_pf_stopped,
    cnt_drain_busy,
    axw_stopped,
    axw_werr_addr,
    ctx_free_cons,
    rng_cpl_prod,
    rng_evt_prod,
    rng_irq_status,
    ing_rec_in,
    ing_rec_malformed,
    ctx_rec_delivered,
    ctx_rec_dropped,
    ctx_rec_quarantined,
    rbuf_err_valid,
    rbuf_err_src,
    rbuf_err_index,
    rbuf_err_seq,
    prs_err_valid,
    prs_err_src,
    prs_err_index,
    prs_err_seq,
    adp_err_valid,
    adp_err_src,
    adp_err_index,
    adp_err_seq,
    bcm_err_valid,
    bcm_err_src,
    bcm_err_index,
    bcm_err_seq,
    bcm_err_dropped,
    pair_err_valid,
    pair_err_src,
    pair_err_index,
    pair_err_seq,
    act_err_valid,
    act_err_src,
    act_err_index,
    act_err_seq,
    ctx_err_valid,
    ctx_err_src,
    ctx_err_index,
    ctx_err_seq,
    cnt_err_valid,
    cnt_err_src,
    cnt_err_index,
    cnt_err_seq,
    axw_err_valid,
    axw_err_src,
    axw_err_index,
    axw_err_seq,
    axw_err_lost
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"
  `include "mdk_iface.vh"

  `include "mdk_csr_map.vh"
  localparam integer STRB_W = DATA_W / 8;
  localparam integer RESP_W = 2;
  localparam integer SOURCES = 9;
  localparam integer BCM_DROP_W = 3;
  localparam integer AXW_LOST_W = 3;
  localparam integer LOST_W = 4;
  localparam integer SS_ENTRIES = 64;
  localparam integer SCRUB_COUNT_W = MDK_SCRUB_INTERVAL_W + 2;
  localparam [MDK_K_W-1:0] K_LIMIT = MDK_K_MAX[MDK_K_W-1:0];
  localparam [MDK_ADP_LEN_W-1:0] ADP_LEN_LIMIT = MDK_ADP_MAX[MDK_ADP_LEN_W-1:0];
  localparam [RS_COUNT_W-1:0] RS_COUNT_LIMIT = MDK_SEGS[RS_COUNT_W-1:0];
  localparam [MDK_ACTION_W-1:0] ACTION_BAD = {MDK_ACTION_W{1'b1}};
  localparam [MDK_CHUNK_SIZE_W-1:0] CHUNK_BAD = {MDK_CHUNK_SIZE_W{1'b1}};
  localparam integer TBL_LIMIT_W = TBL_INDEX_W + 1;
  localparam [TBL_LIMIT_W-1:0] BC_LIMIT = MDK_BC_BUCKETS[TBL_LIMIT_W-1:0];
  localparam [TBL_LIMIT_W-1:0] PAIR_LIMIT = MDK_PAIR_BUCKETS[TBL_LIMIT_W-1:0];
  localparam [TBL_LIMIT_W-1:0] SS_LIMIT = SS_ENTRIES[TBL_LIMIT_W-1:0];
  localparam [DATA_W-1:0] TBL_CMD_READ_WORD = {{DATA_W - 2{1'b0}}, MDK_TBL_CMD_READ};
  localparam [DATA_W-1:0] TBL_CMD_WRITE_WORD = {{DATA_W - 2{1'b0}}, MDK_TBL_CMD_WRITE};
  localparam [1:0] RING_FREE_IDX = MDK_RING_FREE[1:0];
  localparam [RESP_W-1:0] RESP_OKAY = MDK_AXI_RESP_OKAY;
  localparam [RESP_W-1:0] RESP_SLVERR = MDK_AXI_RESP_SLVERR;

  input wire clk;
  input wire rst_n;

  // register port
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [DATA_W-1:0] s_axil_wdata;
  input wire [STRB_W-1:0] s_axil_wstrb;
  output reg s_axil_bvalid;
  input wire s_axil_bready;
  output reg [RESP_W-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [ADDR_W-1:0] s_axil_araddr;
  output reg s_axil_rvalid;
  input wire s_axil_rready;
  output reg [DATA_W-1:0] s_axil_rdata;
  output reg [RESP_W-1:0] s_axil_rresp;

  // control
  output reg csr_run;
  output reg csr_sweeps_done;

  // read structure
  output reg [RS_COUNT_W-1:0] csr_rs_count;
  output reg [RS_TYPE_W-1:0] csr_rs_type;
  output reg [RS_LEN_W-1:0] csr_rs_len;
  output reg [MDK_POS_W-1:0] csr_rs_bases;

  // profiles and adapters
  output reg [MDK_PROFILES*MDK_K_W-1:0] csr_prof_k;
  output reg [MDK_PROFILES*MDK_QUAL_W-1:0] csr_prof_qmean;
  output reg [MDK_PROFILES*MDK_NOCALL_W-1:0] csr_prof_nocall;
  output reg [MDK_PROFILES*MDK_POS_W-1:0] csr_prof_minlen;
  output reg [MDK_PROFILES-1:0] csr_prof_mask;
  output reg [MDK_PROFILES*MDK_ACTION_W-1:0] csr_prof_action;
  output reg [MDK_PROFILE_W-1:0] csr_undet_profile;
  output reg [MDK_ADAPTERS*ADP_BASES_W-1:0] csr_adp_bases;
  output reg [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_len;
  output reg [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_minov;
  output reg [MDK_ADAPTERS*MDK_ADP_RATE_W-1:0] csr_adp_rate;
  output reg [MDK_ADAPTERS-1:0] csr_adp_sel;

  // chunks and rings
  output reg [MDK_CHUNK_SIZE_W-1:0] csr_chunk_size;
  output wire [MDK_ADDR_W-1:0] csr_cpl_base;
  output wire [MDK_RING_LOG2_W-1:0] csr_cpl_log2;
  output wire [MDK_RING_IDX_W-1:0] csr_cpl_cons;
  output wire [MDK_ADDR_W-1:0] csr_evt_base;
  output wire [MDK_RING_LOG2_W-1:0] csr_evt_log2;
  output wire [MDK_RING_IDX_W-1:0] csr_evt_cons;
  output wire [MDK_ADDR_W-1:0] csr_free_base;
  output wire [MDK_RING_LOG2_W-1:0] csr_free_log2;
  output reg [MDK_RING_IDX_W-1:0] csr_free_prod;

  // commands and interrupt
  output reg csr_cmd_drain;
  output reg csr_cmd_flush;
  output reg csr_cmd_resume;
  output reg csr_cmd_ss_clear;
  output reg [MDK_IRQ_W-1:0] csr_irq_enable;
  output reg [MDK_IRQ_W-1:0] csr_irq_clear;
  output reg [IRQ_REG_W-1:0] csr_irq_count;
  output reg [IRQ_REG_W-1:0] csr_irq_timeout;
  output reg csr_scrub_tick;
  output wire csr_errlog_pending;

  // table window
  output reg csr_tbl_req;
  output reg csr_tbl_we;
  output wire [MDK_TBL_SEL_W-1:0] csr_tbl_sel;
  output wire [MDK_BC_BKT_W-1:0] csr_tbl_index;
  output wire [TBL_DATA_W-1:0] csr_tbl_wdata;
  input wire bcm_tbl_ack;
  input wire [TBL_DATA_W-1:0] bcm_tbl_rdata;
  input wire bcm_tbl_perr;
  input wire pair_tbl_ack;
  input wire [TBL_DATA_W-1:0] pair_tbl_rdata;
  input wire pair_tbl_perr;
  input wire cnt_tbl_ack;
  input wire [TBL_DATA_W-1:0] cnt_tbl_rdata;
  input wire cnt_tbl_perr;

  // unit status
  input wire bcm_sweep_done;
  input wire pair_sweep_done;
  input wire ctx_sweep_done;
  input wire cnt_sweep_done;
  input wire ing_idle;
  input wire rbuf_idle;
  input wire prs_idle;
  input wire adp_idle;
  input wire bcm_idle;
  input wire pair_idle;
  input wire act_idle;
  input wire ctx_idle;
  input wire cnt_idle;
  input wire ctx_quiet;
  input wire axw_idle;
  input wire rng_idle;
  input wire ctx_flush_busy;
  input wire ctx_pf_stopped;
  input wire cnt_drain_busy;
  input wire axw_stopped;
  input wire [MDK_ADDR_W-1:0] axw_werr_addr;
  input wire [MDK_RING_IDX_W-1:0] ctx_free_cons;
  input wire [MDK_RING_IDX_W-1:0] rng_cpl_prod;
  input wire [MDK_RING_IDX_W-1:0] rng_evt_prod;
  input wire [MDK_IRQ_W-1:0] rng_irq_status;

  // record counts
  input wire ing_rec_in;
  input wire ing_rec_malformed;
  input wire ctx_rec_delivered;
  input wire ctx_rec_dropped;
  input wire ctx_rec_quarantined;

  // error reports
  input wire rbuf_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] rbuf_err_src;
  input wire [MDK_ERR_INDEX_W-1:0] rbuf_err_index;
  input wire [MDK_SEQ_W-1:0] rbuf_err_seq;
  input wire prs_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] prs_err_src;
  input wire [MDK_ERR_INDEX_W-1:0] prs_err_index;
  input wire [MDK_SEQ_W-1:0] prs_err_seq;
  input wire adp_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] adp_err_src;
  input wire [MDK_ERR_INDEX_W-1:0] adp_err_index;
  input wire [MDK_SEQ_W-1:0] adp_err_seq;
  input wire bcm_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] bcm_err_src;
  input wire [MDK_ERR_INDEX_W-1:0] bcm_err_index;
  input wire [MDK_SEQ_W-1:0] bcm_err_seq;
  input wire [BCM_DROP_W-1:0] bcm_err_dropped;
  input wire pair_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] pair_err_src;
  input wire [MDK_ERR_INDEX_W-1:0] pair_err_index;
  input wire [MDK_SEQ_W-1:0] pair_err_seq;
  input wire act_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] act_err_src;
  input wire [MDK_ERR_INDEX_W-1:0] act_err_index;
  input wire [MDK_SEQ_W-1:0] act_err_seq;
  input wire ctx_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] ctx_err_src;
  input wire [MDK_ERR_INDEX_W-1:0] ctx_err_index;
  input wire [MDK_SEQ_W-1:0] ctx_err_seq;
  input wire cnt_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] cnt_err_src;
  input wire [MDK_ERR_INDEX_W-1:0] cnt_err_index;
  input wire [MDK_SEQ_W-1:0] cnt_err_seq;
  input wire axw_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] axw_err_src;
  input wire [MDK_ERR_INDEX_W-1:0] axw_err_index;
  input wire [MDK_SEQ_W-1:0] axw_err_seq;
  input wire [AXW_LOST_W-1:0] axw_err_lost;

  // port state
  reg csr_live;
  reg csr_aw_held;
  reg [ADDR_W-1:0] csr_aw_addr;
  reg csr_w_held;
  reg [DATA_W-1:0] csr_w_data;
  reg [STRB_W-1:0] csr_w_strb;
  reg csr_ar_held;
  reg [ADDR_W-1:0] csr_ar_addr;
  wire csr_wr_go;
  wire csr_rd_go;

  // status
  reg csr_idle_units;
  reg csr_quiet_units;
  reg [ST_W-1:0] csr_status_in;
  wire csr_idle;
  wire csr_quiet;
  wire [ST_W-1:0] csr_status;

  // ring registers
  reg [MDK_ADDR_W-1:0] csr_ring_base[0:RINGS-1];
  reg [MDK_RING_LOG2_W-1:0] csr_ring_log2[0:RINGS-1];
  reg [MDK_RING_IDX_W-1:0] csr_cpl_cons_q;
  reg [MDK_RING_IDX_W-1:0] csr_evt_cons_q;
  reg [MDK_ADDR_W-1:0] csr_ring_base_wr;

  // table window
  reg [MDK_TBL_SEL_W-1:0] csr_tbl_sel_q;
  reg [TBL_INDEX_W-1:0] csr_tbl_index_q;
  reg [TBL_DATA_W-1:0] csr_tbl_data;
  reg csr_tbl_busy;
  reg csr_tbl_perr;
  reg csr_tbl_ack_sel;
  reg [TBL_DATA_W-1:0] csr_tbl_rdata_sel;
  reg csr_tbl_perr_sel;
  reg [TBL_LIMIT_W-1:0] csr_tbl_limit;
  reg csr_tbl_sel_ok;

  // counters and error log
  reg [DATA_W-1:0] csr_counter[0:COUNTERS-1];
  wire [COUNTERS*DATA_W-1:0] csr_counters;
  wire [COUNTERS-1:0] csr_count_pulse;
  wire [ENTRY_W-1:0] csr_log_head;
  wire [LOG_CNT_W-1:0] csr_log_count;
  wire [OVF_W-1:0] csr_log_overflow;
  wire csr_log_pop;
  reg csr_log_pop_req;

  // write decode
  reg csr_wa_map;
  reg csr_wa_refuse;
  reg csr_wa_ctrl;
  reg csr_wa_cmd;
  reg csr_wa_chunk;
  reg csr_wa_undet;
  reg csr_wa_adp_sel;
  reg csr_wa_irq_status;
  reg csr_wa_irq_enable;
  reg csr_wa_irq_count;
  reg csr_wa_irq_timeout;
  reg csr_wa_scrub;
  reg csr_scrub_enable;
  reg [MDK_SCRUB_INTERVAL_W-1:0] csr_scrub_interval;
  reg [SCRUB_COUNT_W-1:0] csr_scrub_count;
  wire csr_scrub_step_end;
  reg csr_wa_rs_count;
  reg csr_wa_rs_seg;
  reg csr_wa_prof;
  reg csr_wa_adp;
  reg csr_wa_ring;
  reg csr_wa_log_pop;
  reg csr_wa_tbl_sel;
  reg csr_wa_tbl_index;
  reg csr_wa_tbl_cmd;
  reg csr_wa_tbl_data;
  reg [WORD_OFF_W-1:0] csr_wa_offset;
  reg [SEG_IDX_W-1:0] csr_wa_seg;
  reg [PROF_IDX_W-1:0] csr_wa_prof_idx;
  reg csr_wa_prof_word;
  reg [ADP_IDX_W-1:0] csr_wa_adp_idx;
  reg [ADP_WORD_W-1:0] csr_wa_adp_word;
  reg [1:0] csr_wa_ring_idx;
  reg [RING_REG_W-1:0] csr_wa_ring_reg;
  reg [TBL_WORD_W-1:0] csr_wa_tbl_word;
  wire csr_wr_apply;

  // read data
  wire [DATA_W-1:0] csr_rd_data;
  wire csr_rd_map;

  reg [MDK_POS_W-1:0] csr_rs_bases_sum;
  integer seg;

  // port handshakes
  assign s_axil_awready = csr_live && !csr_aw_held;
  assign s_axil_wready = csr_live && !csr_w_held;
  assign s_axil_arready = csr_live && !csr_ar_held && !s_axil_rvalid;
  assign csr_wr_go = csr_aw_held && csr_w_held && !s_axil_bvalid;
  assign csr_rd_go = csr_ar_held && !s_axil_rvalid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_live      <= 1'b0;
      csr_aw_held   <= 1'b0;
      csr_w_held    <= 1'b0;
      csr_ar_held   <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= RESP_OKAY;
    end else begin
      csr_live <= 1'b1;

      if (s_axil_awvalid && s_axil_awready) csr_aw_held <= 1'b1;
      else if (csr_wr_go) csr_aw_held <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) csr_w_held <= 1'b1;
      else if (csr_wr_go) csr_w_held <= 1'b0;

      if (csr_wr_go) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= (csr_wa_map && !csr_wa_refuse) || csr_w_strb == {STRB_W{1'b0}} ?
            RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end

      if (s_axil_arvalid && s_axil_arready) csr_ar_held <= 1'b1;
      else if (csr_rd_go) csr_ar_held <= 1'b0;

      if (csr_rd_go) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rresp  <= csr_rd_map ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) csr_aw_addr <= s_axil_awaddr;
    if (s_axil_wvalid && s_axil_wready) begin
      csr_w_data <= s_axil_wdata;
      csr_w_strb <= s_axil_wstrb;
    end
    if (s_axil_arvalid && s_axil_arready) csr_ar_addr <= s_axil_araddr;
    if (csr_rd_go) s_axil_rdata <= csr_rd_map ? csr_rd_data : {DATA_W{1'b0}};
  end

  // Unit status is registered once. A configuration write reads RUN from its
  // own register, so a write right after clearing RUN sees the new value.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_sweeps_done <= 1'b0;
      csr_idle_units  <= 1'b0;
      csr_quiet_units <= 1'b0;
      csr_status_in   <= {ST_W{1'b0}};
    end else begin
      csr_sweeps_done <= bcm_sweep_done && pair_sweep_done && ctx_sweep_done && cnt_sweep_done;
      csr_idle_units <= ing_idle && rbuf_idle && prs_idle && adp_idle && bcm_idle &&
          pair_idle && act_idle && ctx_idle && cnt_idle;
      csr_quiet_units <= axw_idle && rng_idle && ctx_quiet;
      csr_status_in[MDK_ST_DELIVERY_STOPPED] <= axw_stopped;
      csr_status_in[MDK_ST_PREFETCH_STOPPED] <= ctx_pf_stopped;
      csr_status_in[MDK_ST_DRAIN_BUSY] <= cnt_drain_busy;
      csr_status_in[MDK_ST_FLUSH_BUSY] <= ctx_flush_busy;
    end
  end

  assign csr_idle = csr_sweeps_done && !csr_run && csr_idle_units;
  assign csr_quiet = csr_idle && csr_quiet_units;

  assign csr_status[MDK_ST_SWEEP_DONE] = csr_sweeps_done;
  assign csr_status[MDK_ST_IDLE] = csr_idle;
  assign csr_status[MDK_ST_QUIESCENT] = csr_quiet;
  assign csr_status[MDK_ST_DELIVERY_STOPPED] = csr_status_in[MDK_ST_DELIVERY_STOPPED];
  assign csr_status[MDK_ST_PREFETCH_STOPPED] = csr_status_in[MDK_ST_PREFETCH_STOPPED];
  assign csr_status[MDK_ST_DRAIN_BUSY] = csr_status_in[MDK_ST_DRAIN_BUSY];
  assign csr_status[MDK_ST_FLUSH_BUSY] = csr_status_in[MDK_ST_FLUSH_BUSY];
  assign csr_status[MDK_ST_TBL_BUSY] = csr_tbl_busy;

  // table selected by the window
  always @* begin
    case (csr_tbl_sel_q)
      MDK_TBL_BC1A, MDK_TBL_BC1B, MDK_TBL_BC2A, MDK_TBL_BC2B: begin
        csr_tbl_ack_sel   = bcm_tbl_ack;
        csr_tbl_rdata_sel = bcm_tbl_rdata;
        csr_tbl_perr_sel  = bcm_tbl_perr;
        csr_tbl_limit     = BC_LIMIT;
        csr_tbl_sel_ok    = 1'b1;
      end
      MDK_TBL_PAIR: begin
        csr_tbl_ack_sel   = pair_tbl_ack;
        csr_tbl_rdata_sel = pair_tbl_rdata;
        csr_tbl_perr_sel  = pair_tbl_perr;
        csr_tbl_limit     = PAIR_LIMIT;
        csr_tbl_sel_ok    = 1'b1;
      end
      MDK_TBL_SPACE_SAVING: begin
        csr_tbl_ack_sel   = cnt_tbl_ack;
        csr_tbl_rdata_sel = cnt_tbl_rdata;
        csr_tbl_perr_sel  = cnt_tbl_perr;
        csr_tbl_limit     = SS_LIMIT;
        csr_tbl_sel_ok    = 1'b1;
      end
      default: begin
        csr_tbl_ack_sel   = 1'b0;
        csr_tbl_rdata_sel = {TBL_DATA_W{1'b0}};
        csr_tbl_perr_sel  = 1'b0;
        csr_tbl_limit     = {TBL_LIMIT_W{1'b0}};
        csr_tbl_sel_ok    = 1'b0;
      end
    endcase
  end

  // write address decode and access rules
  always @* begin
    csr_wa_map         = 1'b1;
    csr_wa_refuse      = 1'b0;
    csr_wa_ctrl        = 1'b0;
    csr_wa_cmd         = 1'b0;
    csr_wa_chunk       = 1'b0;
    csr_wa_undet       = 1'b0;
    csr_wa_adp_sel     = 1'b0;
    csr_wa_irq_status  = 1'b0;
    csr_wa_irq_enable  = 1'b0;
    csr_wa_irq_count   = 1'b0;
    csr_wa_irq_timeout = 1'b0;
    csr_wa_scrub = 1'b0;
    csr_wa_rs_count    = 1'b0;
    csr_wa_rs_seg      = 1'b0;
    csr_wa_prof        = 1'b0;
    csr_wa_adp         = 1'b0;
    csr_wa_ring        = 1'b0;
    csr_wa_log_pop     = 1'b0;
    csr_wa_tbl_sel     = 1'b0;
    csr_wa_tbl_index   = 1'b0;
    csr_wa_tbl_cmd     = 1'b0;
    csr_wa_tbl_data    = 1'b0;
    csr_wa_offset      = {WORD_OFF_W{1'b0}};
    csr_wa_seg         = {SEG_IDX_W{1'b0}};
    csr_wa_prof_idx    = {PROF_IDX_W{1'b0}};
    csr_wa_prof_word   = 1'b0;
    csr_wa_adp_idx     = {ADP_IDX_W{1'b0}};
    csr_wa_adp_word    = {ADP_WORD_W{1'b0}};
    csr_wa_ring_idx    = 2'd0;
    csr_wa_ring_reg    = {RING_REG_W{1'b0}};
    csr_wa_tbl_word    = {TBL_WORD_W{1'b0}};

    if (csr_aw_addr[1:0] != 2'b00) begin
      csr_wa_map = 1'b0;
    end else if (csr_aw_addr >= MDK_REG_RS_SEG0 && csr_aw_addr < RS_SEG_END) begin
      csr_wa_offset = csr_aw_addr[WORD_MSB:WORD_LSB] - MDK_REG_RS_SEG0[WORD_MSB:WORD_LSB];
      csr_wa_seg    = csr_wa_offset[SEG_IDX_W-1:0];
      csr_wa_rs_seg = 1'b1;
      csr_wa_refuse = !csr_idle;
    end else if (csr_aw_addr >= MDK_REG_PROFILE0 && csr_aw_addr < PROFILE_END) begin
      csr_wa_offset = csr_aw_addr[WORD_MSB:WORD_LSB] - MDK_REG_PROFILE0[WORD_MSB:WORD_LSB];
      csr_wa_prof_idx = csr_wa_offset[1+:PROF_IDX_W];
      csr_wa_prof_word = csr_wa_offset[0];
      csr_wa_prof = 1'b1;
      csr_wa_refuse    = !csr_idle ||
          (!csr_wa_prof_word && csr_w_data[MDK_PF0_K+:MDK_K_W] > K_LIMIT) ||
          (csr_wa_prof_word && csr_w_data[MDK_PF1_ACTION+:MDK_ACTION_W] == ACTION_BAD);
    end else if (csr_aw_addr >= MDK_REG_ADAPTER0 && csr_aw_addr < ADAPTER_END) begin
      csr_wa_offset   = csr_aw_addr[WORD_MSB:WORD_LSB] - MDK_REG_ADAPTER0[WORD_MSB:WORD_LSB];
      csr_wa_adp_idx  = csr_wa_offset[2+:ADP_IDX_W];
      csr_wa_adp_word = csr_wa_offset[0+:ADP_WORD_W];
      csr_wa_adp      = 1'b1;
      if (csr_wa_adp_word == 2'd3) csr_wa_map = 1'b0;
      csr_wa_refuse = !csr_idle || (csr_wa_adp_word == 2'd2 &&
          csr_w_data[MDK_AD2_LEN+:MDK_ADP_LEN_W] > ADP_LEN_LIMIT);
    end else if (csr_aw_addr >= MDK_REG_RING0 && csr_aw_addr < RING_END) begin
      csr_wa_offset   = csr_aw_addr[WORD_MSB:WORD_LSB] - MDK_REG_RING0[WORD_MSB:WORD_LSB];
      csr_wa_ring_idx = csr_wa_offset[3+:2];
      csr_wa_ring_reg = csr_wa_offset[0+:RING_REG_W];
      csr_wa_ring     = 1'b1;
      case (csr_wa_ring_reg)
        RING_BASE_LO, RING_BASE_HI: csr_wa_refuse = !csr_quiet;
        RING_SIZE:
        csr_wa_refuse = !csr_quiet || csr_w_data[MDK_RING_LOG2_W-1:0] == {MDK_RING_LOG2_W{1'b0}};
        RING_PROD: csr_wa_refuse = (csr_wa_ring_idx != RING_FREE_IDX);
        RING_CONS: csr_wa_refuse = (csr_wa_ring_idx == RING_FREE_IDX);
        default: csr_wa_map = 1'b0;
      endcase
    end else if (csr_aw_addr >= MDK_REG_TBL_DATA0 && csr_aw_addr < TBL_DATA_END) begin
      csr_wa_offset   = csr_aw_addr[WORD_MSB:WORD_LSB] - MDK_REG_TBL_DATA0[WORD_MSB:WORD_LSB];
      csr_wa_tbl_word = csr_wa_offset[0+:TBL_WORD_W];
      csr_wa_tbl_data = 1'b1;
      csr_wa_refuse   = csr_tbl_busy;
    end else begin
      case (csr_aw_addr)
        MDK_REG_ID, MDK_REG_BUILD, MDK_REG_STATUS, MDK_REG_RECORDS_IN, MDK_REG_MALFORMED,
            MDK_REG_DELIVERED, MDK_REG_DROPPED, MDK_REG_QUARANTINED, MDK_REG_ERRLOG_STATUS,
            MDK_REG_ERRLOG_ENTRY, MDK_REG_ERRLOG_SEQ, MDK_REG_WRITE_ERROR_ADDR_LO,
            MDK_REG_WRITE_ERROR_ADDR_HI, MDK_REG_TBL_STATUS:
        csr_wa_refuse = 1'b1;
        MDK_REG_CTRL: begin
          csr_wa_ctrl   = 1'b1;
          csr_wa_refuse = !csr_sweeps_done;
        end
        MDK_REG_CMD: begin
          csr_wa_cmd = 1'b1;
          csr_wa_refuse = !csr_sweeps_done || (csr_w_data[MDK_CMD_FLUSH] && !csr_idle);
        end
        MDK_REG_CHUNK_SIZE: begin
          csr_wa_chunk  = 1'b1;
          csr_wa_refuse = !csr_quiet || csr_w_data[MDK_CHUNK_SIZE_W-1:0] == CHUNK_BAD;
        end
        MDK_REG_UNDET_PROFILE: begin
          csr_wa_undet  = 1'b1;
          csr_wa_refuse = !csr_idle;
        end
        MDK_REG_ADAPTER_SEL: begin
          csr_wa_adp_sel = 1'b1;
          csr_wa_refuse  = !csr_idle;
        end
        MDK_REG_IRQ_STATUS: csr_wa_irq_status = 1'b1;
        MDK_REG_IRQ_ENABLE: csr_wa_irq_enable = 1'b1;
        MDK_REG_IRQ_COUNT: csr_wa_irq_count = 1'b1;
        MDK_REG_IRQ_TIMEOUT: csr_wa_irq_timeout = 1'b1;
        MDK_REG_SCRUB_CTRL: csr_wa_scrub = 1'b1;
        MDK_REG_RS_COUNT: begin
          csr_wa_rs_count = 1'b1;
          csr_wa_refuse   = !csr_idle || csr_w_data[RS_COUNT_W-1:0] > RS_COUNT_LIMIT;
        end
        MDK_REG_ERRLOG_POP: csr_wa_log_pop = 1'b1;
        MDK_REG_TBL_SEL: begin
          csr_wa_tbl_sel = 1'b1;
          csr_wa_refuse  = csr_tbl_busy;
        end
        MDK_REG_TBL_INDEX: begin
          csr_wa_tbl_index = 1'b1;
          csr_wa_refuse    = csr_tbl_busy;
        end
        MDK_REG_TBL_CMD: begin
          csr_wa_tbl_cmd = 1'b1;
          csr_wa_refuse = !csr_sweeps_done || csr_tbl_busy || !csr_tbl_sel_ok ||
              {1'b0, csr_tbl_index_q} >= csr_tbl_limit ||
              (csr_w_data != TBL_CMD_READ_WORD && csr_w_data != TBL_CMD_WRITE_WORD) ||
              (csr_w_data == TBL_CMD_WRITE_WORD &&
               (!csr_idle || csr_tbl_sel_q == MDK_TBL_SPACE_SAVING));
        end
        default: csr_wa_map = 1'b0;
      endcase
    end
  end

  assign csr_wr_apply = csr_wr_go && csr_wa_map && !csr_wa_refuse && csr_w_strb != {STRB_W{1'b0}};

  // control, commands and interrupt registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_run           <= 1'b0;
      csr_cmd_drain     <= 1'b0;
      csr_cmd_flush     <= 1'b0;
      csr_cmd_resume    <= 1'b0;
      csr_cmd_ss_clear  <= 1'b0;
      csr_irq_clear     <= {MDK_IRQ_W{1'b0}};
      csr_irq_enable    <= {MDK_IRQ_W{1'b0}};
      csr_irq_count     <= {IRQ_REG_W{1'b0}};
      csr_irq_timeout   <= {IRQ_REG_W{1'b0}};
      csr_chunk_size    <= {MDK_CHUNK_SIZE_W{1'b0}};
      csr_undet_profile <= {MDK_PROFILE_W{1'b0}};
      csr_adp_sel       <= {MDK_ADAPTERS{1'b0}};
      csr_log_pop_req   <= 1'b0;
    end else begin
      csr_cmd_drain <= csr_wr_apply && csr_wa_cmd && csr_w_data[MDK_CMD_DRAIN];
      csr_cmd_flush <= csr_wr_apply && csr_wa_cmd && csr_w_data[MDK_CMD_FLUSH];
      csr_cmd_resume <= csr_wr_apply && csr_wa_cmd && csr_w_data[MDK_CMD_RESUME];
      csr_cmd_ss_clear <= csr_wr_apply && csr_wa_cmd && csr_w_data[MDK_CMD_SS_CLEAR];
      csr_irq_clear    <= (csr_wr_apply && csr_wa_irq_status) ?
          csr_w_data[MDK_IRQ_W-1:0] : {MDK_IRQ_W{1'b0}};
      csr_log_pop_req <= csr_wr_apply && csr_wa_log_pop;
      if (csr_wr_apply) begin
        if (csr_wa_ctrl) csr_run <= csr_w_data[MDK_CTRL_RUN];
        if (csr_wa_irq_enable) csr_irq_enable <= csr_w_data[MDK_IRQ_W-1:0];
        if (csr_wa_irq_count) csr_irq_count <= csr_w_data[IRQ_REG_W-1:0];
        if (csr_wa_irq_timeout) csr_irq_timeout <= csr_w_data[IRQ_REG_W-1:0];
        if (csr_wa_chunk) csr_chunk_size <= csr_w_data[MDK_CHUNK_SIZE_W-1:0];
        if (csr_wa_undet) csr_undet_profile <= csr_w_data[MDK_PROFILE_W-1:0];
        if (csr_wa_adp_sel) csr_adp_sel <= csr_w_data[MDK_ADAPTERS-1:0];
      end
    end
  end

  // patrol scrub pace
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_scrub_enable   <= 1'b1;
      csr_scrub_interval <= {MDK_SCRUB_INTERVAL_W{1'b0}};
    end else if (csr_wr_apply && csr_wa_scrub) begin
      csr_scrub_enable   <= csr_w_data[MDK_SCRUB_ENABLE];
      csr_scrub_interval <= csr_w_data[MDK_SCRUB_INTERVAL_LSB+:MDK_SCRUB_INTERVAL_W];
    end
  end

  assign csr_scrub_step_end = (csr_scrub_count == {csr_scrub_interval, 2'b11});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_scrub_count <= {SCRUB_COUNT_W{1'b0}};
      csr_scrub_tick  <= 1'b0;
    end else if (!csr_scrub_enable || !csr_sweeps_done || (csr_wr_apply && csr_wa_scrub)) begin
      csr_scrub_count <= {SCRUB_COUNT_W{1'b0}};
      csr_scrub_tick  <= 1'b0;
    end else begin
      csr_scrub_count <= csr_scrub_step_end ? {SCRUB_COUNT_W{1'b0}} :
          csr_scrub_count + 1'b1;
      csr_scrub_tick <= csr_scrub_step_end;
    end
  end

  // record-path configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rs_count    <= {RS_COUNT_W{1'b0}};
      csr_rs_type     <= {RS_TYPE_W{1'b0}};
      csr_rs_len      <= {RS_LEN_W{1'b0}};
      csr_prof_k      <= {MDK_PROFILES * MDK_K_W{1'b0}};
      csr_prof_qmean  <= {MDK_PROFILES * MDK_QUAL_W{1'b0}};
      csr_prof_nocall <= {MDK_PROFILES * MDK_NOCALL_W{1'b0}};
      csr_prof_minlen <= {MDK_PROFILES * MDK_POS_W{1'b0}};
      csr_prof_mask   <= {MDK_PROFILES{1'b0}};
      csr_prof_action <= {MDK_PROFILES * MDK_ACTION_W{1'b0}};
      csr_adp_bases   <= {MDK_ADAPTERS * ADP_BASES_W{1'b0}};
      csr_adp_len     <= {MDK_ADAPTERS * MDK_ADP_LEN_W{1'b0}};
      csr_adp_minov   <= {MDK_ADAPTERS * MDK_ADP_LEN_W{1'b0}};
      csr_adp_rate    <= {MDK_ADAPTERS * MDK_ADP_RATE_W{1'b0}};
    end else if (csr_wr_apply) begin
      if (csr_wa_rs_count) csr_rs_count <= csr_w_data[RS_COUNT_W-1:0];
      if (csr_wa_rs_seg) begin
        csr_rs_len[MDK_SEG_LEN_W*csr_wa_seg+:MDK_SEG_LEN_W] <=
            csr_w_data[MDK_RSF_LEN+:MDK_SEG_LEN_W];
        csr_rs_type[MDK_SEG_TYPE_W*csr_wa_seg+:MDK_SEG_TYPE_W] <=
            csr_w_data[MDK_RSF_TYPE+:MDK_SEG_TYPE_W];
      end
      if (csr_wa_prof && !csr_wa_prof_word) begin
        csr_prof_k[MDK_K_W*csr_wa_prof_idx+:MDK_K_W] <= csr_w_data[MDK_PF0_K+:MDK_K_W];
        csr_prof_qmean[MDK_QUAL_W*csr_wa_prof_idx+:MDK_QUAL_W] <=
            csr_w_data[MDK_PF0_QMEAN+:MDK_QUAL_W];
        csr_prof_nocall[MDK_NOCALL_W*csr_wa_prof_idx+:MDK_NOCALL_W] <=
            csr_w_data[MDK_PF0_NOCALL+:MDK_NOCALL_W];
      end
      if (csr_wa_prof && csr_wa_prof_word) begin
        csr_prof_minlen[MDK_POS_W*csr_wa_prof_idx+:MDK_POS_W] <=
            csr_w_data[MDK_PF1_MINLEN+:MDK_POS_W];
        csr_prof_mask[csr_wa_prof_idx] <= csr_w_data[MDK_PF1_MASK];
        csr_prof_action[MDK_ACTION_W*csr_wa_prof_idx+:MDK_ACTION_W] <=
            csr_w_data[MDK_PF1_ACTION+:MDK_ACTION_W];
      end
      if (csr_wa_adp && csr_wa_adp_word == 2'd0) begin
        csr_adp_bases[ADP_BASES_W*csr_wa_adp_idx+:DATA_W] <= csr_w_data;
      end
      if (csr_wa_adp && csr_wa_adp_word == 2'd1) begin
        csr_adp_bases[ADP_BASES_W*csr_wa_adp_idx+DATA_W+:ADP_WORD1_W] <=
            csr_w_data[ADP_WORD1_W-1:0];
      end
      if (csr_wa_adp && csr_wa_adp_word == 2'd2) begin
        csr_adp_len[MDK_ADP_LEN_W*csr_wa_adp_idx+:MDK_ADP_LEN_W] <=
            csr_w_data[MDK_AD2_LEN+:MDK_ADP_LEN_W];
        csr_adp_minov[MDK_ADP_LEN_W*csr_wa_adp_idx+:MDK_ADP_LEN_W] <=
            csr_w_data[MDK_AD2_MINOV+:MDK_ADP_LEN_W];
        csr_adp_rate[MDK_ADP_RATE_W*csr_wa_adp_idx+:MDK_ADP_RATE_W] <=
            csr_w_data[MDK_AD2_RATE+:MDK_ADP_RATE_W];
      end
    end
  end

  // total bases of the read structure
  always @* begin
    csr_rs_bases_sum = {MDK_POS_W{1'b0}};
    for (seg = 0; seg < MDK_SEGS; seg = seg + 1) begin
      if (seg < csr_rs_count)
        csr_rs_bases_sum = csr_rs_bases_sum + csr_rs_len[MDK_SEG_LEN_W*seg+:MDK_SEG_LEN_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) csr_rs_bases <= {MDK_POS_W{1'b0}};
    else csr_rs_bases <= csr_rs_bases_sum;
  end

  // Ring bases keep their low bits at zero, 16-byte units for the
  // completion and event rings and 8-byte units for the free ring.
  always @* begin
    csr_ring_base_wr = csr_ring_base[csr_wa_ring_idx];
    if (csr_wa_ring_reg == RING_BASE_LO) csr_ring_base_wr[LO_W-1:0] = csr_w_data;
    else csr_ring_base_wr[MDK_ADDR_W-1:LO_W] = csr_w_data[HI_W-1:0];
    if (csr_wa_ring_idx == RING_FREE_IDX) csr_ring_base_wr[2:0] = 3'b000;
    else csr_ring_base_wr[3:0] = 4'b0000;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ring_base[MDK_RING_CPL] <= {MDK_ADDR_W{1'b0}};
      csr_ring_base[MDK_RING_EVT] <= {MDK_ADDR_W{1'b0}};
      csr_ring_base[MDK_RING_FREE] <= {MDK_ADDR_W{1'b0}};
      csr_ring_log2[MDK_RING_CPL] <= {MDK_RING_LOG2_W{1'b0}};
      csr_ring_log2[MDK_RING_EVT] <= {MDK_RING_LOG2_W{1'b0}};
      csr_ring_log2[MDK_RING_FREE] <= {MDK_RING_LOG2_W{1'b0}};
      csr_cpl_cons_q <= {MDK_RING_IDX_W{1'b0}};
      csr_evt_cons_q <= {MDK_RING_IDX_W{1'b0}};
      csr_free_prod <= {MDK_RING_IDX_W{1'b0}};
    end else if (csr_wr_apply && csr_wa_ring) begin
      case (csr_wa_ring_reg)
        RING_BASE_LO, RING_BASE_HI: csr_ring_base[csr_wa_ring_idx] <= csr_ring_base_wr;
        RING_SIZE: csr_ring_log2[csr_wa_ring_idx] <= csr_w_data[MDK_RING_LOG2_W-1:0];
        RING_PROD: csr_free_prod <= csr_w_data[MDK_RING_IDX_W-1:0];
        default: begin
          if (csr_wa_ring_idx == RING_CPL_IDX) csr_cpl_cons_q <= csr_w_data[MDK_RING_IDX_W-1:0];
          else csr_evt_cons_q <= csr_w_data[MDK_RING_IDX_W-1:0];
        end
      endcase
    end
  end

  assign csr_cpl_base  = csr_ring_base[MDK_RING_CPL];
  assign csr_cpl_log2  = csr_ring_log2[MDK_RING_CPL];
  assign csr_cpl_cons  = csr_cpl_cons_q;
  assign csr_evt_base  = csr_ring_base[MDK_RING_EVT];
  assign csr_evt_log2  = csr_ring_log2[MDK_RING_EVT];
  assign csr_evt_cons  = csr_evt_cons_q;
  assign csr_free_base = csr_ring_base[MDK_RING_FREE];
  assign csr_free_log2 = csr_ring_log2[MDK_RING_FREE];

  // Table window. The request is one cycle long, and select, index and data
  // stay put until the owning unit acknowledges.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_tbl_req     <= 1'b0;
      csr_tbl_we      <= 1'b0;
      csr_tbl_busy    <= 1'b0;
      csr_tbl_perr    <= 1'b0;
      csr_tbl_sel_q   <= {MDK_TBL_SEL_W{1'b0}};
      csr_tbl_index_q <= {TBL_INDEX_W{1'b0}};
    end else begin
      csr_tbl_req <= csr_wr_apply && csr_wa_tbl_cmd;
      if (csr_wr_apply && csr_wa_tbl_cmd) begin
        csr_tbl_busy <= 1'b1;
        csr_tbl_we   <= (csr_w_data == TBL_CMD_WRITE_WORD);
      end else if (csr_tbl_busy && !csr_tbl_req && csr_tbl_ack_sel) begin
        csr_tbl_busy <= 1'b0;
        if (!csr_tbl_we) csr_tbl_perr <= csr_tbl_perr_sel;
      end
      if (csr_wr_apply && csr_wa_tbl_sel) csr_tbl_sel_q <= csr_w_data[MDK_TBL_SEL_W-1:0];
      if (csr_wr_apply && csr_wa_tbl_index) csr_tbl_index_q <= csr_w_data[TBL_INDEX_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_tbl_data <= {TBL_DATA_W{1'b0}};
    end else if (csr_tbl_busy && !csr_tbl_req && csr_tbl_ack_sel && !csr_tbl_we) begin
      csr_tbl_data <= csr_tbl_rdata_sel;
    end else if (csr_wr_apply && csr_wa_tbl_data) begin
      csr_tbl_data[DATA_W*csr_wa_tbl_word+:DATA_W] <= csr_w_data;
    end
  end

  assign csr_tbl_sel = csr_tbl_sel_q;
  assign csr_tbl_index = csr_tbl_index_q[MDK_BC_BKT_W-1:0];
  assign csr_tbl_wdata = csr_tbl_data;

  // Global counters add their pulse every cycle, which costs less than a
  // hold multiplexer in front of every bit.
  assign csr_count_pulse = {
    ctx_rec_quarantined, ctx_rec_dropped, ctx_rec_delivered, ing_rec_malformed, ing_rec_in
  };

  genvar count;
  generate
    for (count = 0; count < COUNTERS; count = count + 1) begin : g_count
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) csr_counter[count] <= {DATA_W{1'b0}};
        else
          csr_counter[count] <= csr_counter[count] + {{DATA_W - 1{1'b0}}, csr_count_pulse[count]};
      end

      assign csr_counters[DATA_W*count+:DATA_W] = csr_counter[count];
    end
  endgenerate

  // error log
  assign csr_log_pop = csr_log_pop_req && (csr_log_count != {LOG_CNT_W{1'b0}});

  mdk_csr_errlog #(
      .SOURCES(SOURCES),
      .LOST_W (LOST_W)
  ) u_errlog (
      .clk(clk),
      .rst_n(rst_n),
      .log_rep_valid({
        axw_err_valid,
        cnt_err_valid,
        ctx_err_valid,
        act_err_valid,
        pair_err_valid,
        bcm_err_valid,
        adp_err_valid,
        prs_err_valid,
        rbuf_err_valid
      }),
      .log_rep_src({
        axw_err_src,
        cnt_err_src,
        ctx_err_src,
        act_err_src,
        pair_err_src,
        bcm_err_src,
        adp_err_src,
        prs_err_src,
        rbuf_err_src
      }),
      .log_rep_index({
        axw_err_index,
        cnt_err_index,
        ctx_err_index,
        act_err_index,
        pair_err_index,
        bcm_err_index,
        adp_err_index,
        prs_err_index,
        rbuf_err_index
      }),
      .log_rep_seq({
        axw_err_seq,
        cnt_err_seq,
        ctx_err_seq,
        act_err_seq,
        pair_err_seq,
        bcm_err_seq,
        adp_err_seq,
        prs_err_seq,
        rbuf_err_seq
      }),
      .log_lost({1'b0, bcm_err_dropped} + {1'b0, axw_err_lost}),
      .log_pop(csr_log_pop),
      .log_head(csr_log_head),
      .log_count(csr_log_count),
      .log_overflow(csr_log_overflow),
      .log_pending(csr_errlog_pending)
  );

  // read data select
  mdk_csr_read u_read (
      .csr_ar_addr(csr_ar_addr),
      .csr_rd_data(csr_rd_data),
      .csr_rd_map(csr_rd_map),
      .csr_run(csr_run),
      .csr_status(csr_status),
      .csr_rs_count(csr_rs_count),
      .csr_rs_type(csr_rs_type),
      .csr_rs_len(csr_rs_len),
      .csr_prof_k(csr_prof_k),
      .csr_prof_qmean(csr_prof_qmean),
      .csr_prof_nocall(csr_prof_nocall),
      .csr_prof_minlen(csr_prof_minlen),
      .csr_prof_mask(csr_prof_mask),
      .csr_prof_action(csr_prof_action),
      .csr_undet_profile(csr_undet_profile),
      .csr_adp_bases(csr_adp_bases),
      .csr_adp_len(csr_adp_len),
      .csr_adp_minov(csr_adp_minov),
      .csr_adp_rate(csr_adp_rate),
      .csr_adp_sel(csr_adp_sel),
      .csr_chunk_size(csr_chunk_size),
      .csr_cpl_base(csr_cpl_base),
      .csr_cpl_log2(csr_cpl_log2),
      .csr_cpl_cons(csr_cpl_cons),
      .csr_evt_base(csr_evt_base),
      .csr_evt_log2(csr_evt_log2),
      .csr_evt_cons(csr_evt_cons),
      .csr_free_base(csr_free_base),
      .csr_free_log2(csr_free_log2),
      .csr_free_prod(csr_free_prod),
      .rng_cpl_prod(rng_cpl_prod),
      .rng_evt_prod(rng_evt_prod),
      .ctx_free_cons(ctx_free_cons),
      .rng_irq_status(rng_irq_status),
      .csr_irq_enable(csr_irq_enable),
      .csr_irq_count(csr_irq_count),
      .csr_irq_timeout(csr_irq_timeout),
      .csr_scrub_enable(csr_scrub_enable),
      .csr_scrub_interval(csr_scrub_interval),
      .csr_counters(csr_counters),
      .csr_log_head(csr_log_head),
      .csr_log_count(csr_log_count),
      .csr_log_overflow(csr_log_overflow),
      .axw_werr_addr(axw_werr_addr),
      .csr_tbl_sel_q(csr_tbl_sel_q),
      .csr_tbl_index_q(csr_tbl_index_q),
      .csr_tbl_data(csr_tbl_data),
      .csr_tbl_perr(csr_tbl_perr),
      .csr_tbl_busy(csr_tbl_busy)
  );

endmodule
