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
    csr_cpl_restart,
    csr_evt_base,
    csr_evt_log2,
    csr_evt_cons,
    csr_evt_restart,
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
    ctx_evt_valid,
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
    axw_err_lost,
    rng_err_valid,
    rng_err_src,
    rng_err_index,
    rng_err_seq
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
  localparam integer SOURCES = 10;
  localparam integer BCM_DROP_W = 3;
  localparam integer AXW_LOST_W = 3;
  localparam integer LOST_W = 4;
  localparam [MDK_K_W-1:0] K_LIMIT = MDK_K_MAX[MDK_K_W-1:0];
  localparam [MDK_ADP_LEN_W-1:0] ADP_LEN_LIMIT = MDK_ADP_MAX[MDK_ADP_LEN_W-1:0];
  localparam [RS_COUNT_W-1:0] RS_COUNT_LIMIT = MDK_SEGS[RS_COUNT_W-1:0];
  localparam [MDK_ACTION_W-1:0] ACTION_BAD = {MDK_ACTION_W{1'b1}};
  localparam [MDK_CHUNK_SIZE_W-1:0] CHUNK_BAD = {MDK_CHUNK_SIZE_W{1'b1}};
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
  output wire [DATA_W-1:0] s_axil_rdata;
  output reg [RESP_W-1:0] s_axil_rresp;

  // control
  output wire csr_run;
  output reg csr_sweeps_done;

  // read structure
  output wire [RS_COUNT_W-1:0] csr_rs_count;
  output wire [RS_TYPE_W-1:0] csr_rs_type;
  output wire [RS_LEN_W-1:0] csr_rs_len;
  output wire [MDK_POS_W-1:0] csr_rs_bases;

  // profiles and adapters
  output wire [MDK_PROFILES*MDK_K_W-1:0] csr_prof_k;
  output wire [MDK_PROFILES*MDK_QUAL_W-1:0] csr_prof_qmean;
  output wire [MDK_PROFILES*MDK_NOCALL_W-1:0] csr_prof_nocall;
  output wire [MDK_PROFILES*MDK_POS_W-1:0] csr_prof_minlen;
  output wire [MDK_PROFILES-1:0] csr_prof_mask;
  output wire [MDK_PROFILES*MDK_ACTION_W-1:0] csr_prof_action;
  output wire [MDK_PROFILE_W-1:0] csr_undet_profile;
  output wire [MDK_ADAPTERS*ADP_BASES_W-1:0] csr_adp_bases;
  output wire [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_len;
  output wire [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_minov;
  output wire [MDK_ADAPTERS*MDK_ADP_RATE_W-1:0] csr_adp_rate;
  output wire [MDK_ADAPTERS-1:0] csr_adp_sel;

  // chunks and rings
  output wire [MDK_CHUNK_SIZE_W-1:0] csr_chunk_size;
  output wire [MDK_ADDR_W-1:0] csr_cpl_base;
  output wire [MDK_RING_LOG2_W-1:0] csr_cpl_log2;
  output wire [MDK_RING_IDX_W-1:0] csr_cpl_cons;
  output wire csr_cpl_restart;
  output wire [MDK_ADDR_W-1:0] csr_evt_base;
  output wire [MDK_RING_LOG2_W-1:0] csr_evt_log2;
  output wire [MDK_RING_IDX_W-1:0] csr_evt_cons;
  output wire csr_evt_restart;
  output wire [MDK_ADDR_W-1:0] csr_free_base;
  output wire [MDK_RING_LOG2_W-1:0] csr_free_log2;
  output wire [MDK_RING_IDX_W-1:0] csr_free_prod;

  // commands and interrupt
  output wire csr_cmd_drain;
  output wire csr_cmd_flush;
  output wire csr_cmd_resume;
  output wire csr_cmd_ss_clear;
  output wire [MDK_IRQ_W-1:0] csr_irq_enable;
  output wire [MDK_IRQ_W-1:0] csr_irq_clear;
  output wire [IRQ_REG_W-1:0] csr_irq_count;
  output wire [IRQ_REG_W-1:0] csr_irq_timeout;
  output wire csr_scrub_tick;
  output wire csr_errlog_pending;

  // table window
  output wire csr_tbl_req;
  output wire csr_tbl_we;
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
  input wire ctx_evt_valid;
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
  input wire rng_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] rng_err_src;
  input wire [MDK_ERR_INDEX_W-1:0] rng_err_index;
  input wire [MDK_SEQ_W-1:0] rng_err_seq;

  // port state
  reg csr_live;
  reg csr_aw_held;
  wire [ADDR_W-1:0] csr_aw_addr;
  reg csr_w_held;
  wire [DATA_W-1:0] csr_w_data;
  wire [STRB_W-1:0] csr_w_strb;
  reg csr_ar_held;
  wire [ADDR_W-1:0] csr_ar_addr;
  wire csr_aw_take;
  wire csr_w_take;
  wire csr_ar_take;
  wire csr_wr_go;
  wire csr_rd_go;

  // status
  reg csr_idle_units;
  reg csr_quiet_units;
  reg [ST_W-1:0] csr_status_in;
  wire csr_idle;
  wire csr_quiet;
  wire [ST_W-1:0] csr_status;

  // write decode
  reg csr_wa_map;
  reg csr_wa_refuse;
  reg [WR_W-1:0] csr_wa_group;
  reg [WORD_OFF_W-1:0] csr_wa_offset;
  reg [RING_REG_W-1:0] csr_wa_ring_reg;
  reg [1:0] csr_wa_ring_idx;
  wire csr_wr_apply;
  wire [WR_W-1:0] csr_wr_strobe;

  // table window
  wire [MDK_TBL_SEL_W-1:0] csr_tbl_sel_q;
  wire [TBL_INDEX_W-1:0] csr_tbl_index_q;
  wire [TBL_DATA_W-1:0] csr_tbl_data;
  wire csr_tbl_busy;
  wire csr_tbl_perr;
  wire csr_tbl_target_ok;

  // control, counters and error log
  wire csr_scrub_enable;
  wire [MDK_SCRUB_INTERVAL_W-1:0] csr_scrub_interval;
  wire [COUNTERS*DATA_W-1:0] csr_counters;
  wire [ENTRY_W-1:0] csr_log_head;
  wire [LOG_CNT_W-1:0] csr_log_count;
  wire [OVF_W-1:0] csr_log_overflow;
  wire csr_log_pop;
  reg csr_log_pop_req;

  // read data
  wire [DATA_W-1:0] csr_rd_data;
  wire csr_rd_map;

  // port handshakes
  assign s_axil_awready = csr_live && !csr_aw_held;
  assign s_axil_wready = csr_live && !csr_w_held;
  assign s_axil_arready = csr_live && !csr_ar_held && !s_axil_rvalid;
  assign csr_aw_take = s_axil_awvalid && s_axil_awready;
  assign csr_w_take = s_axil_wvalid && s_axil_wready;
  assign csr_ar_take = s_axil_arvalid && s_axil_arready;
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

      if (csr_aw_take) csr_aw_held <= 1'b1;
      else if (csr_wr_go) csr_aw_held <= 1'b0;
      if (csr_w_take) csr_w_held <= 1'b1;
      else if (csr_wr_go) csr_w_held <= 1'b0;

      if (csr_wr_go) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= (csr_wa_map && !csr_wa_refuse) || csr_w_strb == {STRB_W{1'b0}} ?
            RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end

      if (csr_ar_take) csr_ar_held <= 1'b1;
      else if (csr_rd_go) csr_ar_held <= 1'b0;

      if (csr_rd_go) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rresp  <= csr_rd_map ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  // request and response registers
  mdk_greg #(
      .WIDTH(ADDR_W),
      .RESET(0)
  ) u_aw_addr (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(csr_aw_take),
      .reg_d (s_axil_awaddr),
      .reg_q (csr_aw_addr)
  );

  mdk_greg #(
      .WIDTH(STRB_W + DATA_W),
      .RESET(0)
  ) u_w_data (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(csr_w_take),
      .reg_d ({s_axil_wstrb, s_axil_wdata}),
      .reg_q ({csr_w_strb, csr_w_data})
  );

  mdk_greg #(
      .WIDTH(ADDR_W),
      .RESET(0)
  ) u_ar_addr (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(csr_ar_take),
      .reg_d (s_axil_araddr),
      .reg_q (csr_ar_addr)
  );

  mdk_greg #(
      .WIDTH(DATA_W)
  ) u_rdata (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(csr_rd_go),
      .reg_d (csr_rd_map ? csr_rd_data : {DATA_W{1'b0}}),
      .reg_q (s_axil_rdata)
  );

  // unit status is registered once. a configuration write reads RUN from its
  // own register, so a write right after clearing RUN sees the new value. a
  // free-ring event still on offer counts against quiescence, because the
  // context unit reports its prefetch empty while the event waits, and a ring
  // set-up must not be taken with an event on its way into the ring unit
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
      csr_quiet_units <= axw_idle && rng_idle && ctx_quiet && !ctx_evt_valid;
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

  // write address decode and access rules
  always @* begin
    csr_wa_map      = 1'b1;
    csr_wa_refuse   = 1'b0;
    csr_wa_group    = {WR_W{1'b0}};
    csr_wa_offset   = {WORD_OFF_W{1'b0}};
    csr_wa_ring_idx = 2'd0;
    csr_wa_ring_reg = {RING_REG_W{1'b0}};

    if (csr_aw_addr[1:0] != 2'b00) begin
      csr_wa_map = 1'b0;
    end else if (csr_aw_addr >= MDK_REG_RS_SEG0 && csr_aw_addr < RS_SEG_END) begin
      csr_wa_offset = csr_aw_addr[WORD_MSB:WORD_LSB] - MDK_REG_RS_SEG0[WORD_MSB:WORD_LSB];
      csr_wa_group[WR_RS_SEG] = 1'b1;
      csr_wa_refuse = !csr_idle;
    end else if (csr_aw_addr >= MDK_REG_PROFILE0 && csr_aw_addr < PROFILE_END) begin
      csr_wa_offset = csr_aw_addr[WORD_MSB:WORD_LSB] - MDK_REG_PROFILE0[WORD_MSB:WORD_LSB];
      csr_wa_group[WR_PROFILE] = 1'b1;
      csr_wa_refuse = !csr_idle ||
          (!csr_wa_offset[0] && csr_w_data[MDK_PF0_K+:MDK_K_W] > K_LIMIT) ||
          (csr_wa_offset[0] && csr_w_data[MDK_PF1_ACTION+:MDK_ACTION_W] == ACTION_BAD);
    end else if (csr_aw_addr >= MDK_REG_ADAPTER0 && csr_aw_addr < ADAPTER_END) begin
      csr_wa_offset = csr_aw_addr[WORD_MSB:WORD_LSB] - MDK_REG_ADAPTER0[WORD_MSB:WORD_LSB];
      csr_wa_group[WR_ADAPTER] = 1'b1;
      if (csr_wa_offset[0+:ADP_WORD_W] == 2'd3) csr_wa_map = 1'b0;
      csr_wa_refuse = !csr_idle || (csr_wa_offset[0+:ADP_WORD_W] == 2'd2 &&
          csr_w_data[MDK_AD2_LEN+:MDK_ADP_LEN_W] > ADP_LEN_LIMIT);
    end else if (csr_aw_addr >= MDK_REG_RING0 && csr_aw_addr < RING_END) begin
      csr_wa_offset = csr_aw_addr[WORD_MSB:WORD_LSB] - MDK_REG_RING0[WORD_MSB:WORD_LSB];
      csr_wa_ring_idx = csr_wa_offset[3+:2];
      csr_wa_ring_reg = csr_wa_offset[0+:RING_REG_W];
      csr_wa_group[WR_RING] = 1'b1;
      case (csr_wa_ring_reg)
        RING_BASE_LO, RING_BASE_HI: csr_wa_refuse = !csr_quiet;
        RING_SIZE:
        csr_wa_refuse = !csr_quiet || csr_w_data[MDK_RING_LOG2_W-1:0] == {MDK_RING_LOG2_W{1'b0}};
        RING_PROD: csr_wa_refuse = (csr_wa_ring_idx != RING_FREE_IDX);
        RING_CONS: csr_wa_refuse = (csr_wa_ring_idx == RING_FREE_IDX);
        default: csr_wa_map = 1'b0;
      endcase
    end else if (csr_aw_addr >= MDK_REG_TBL_DATA0 && csr_aw_addr < TBL_DATA_END) begin
      csr_wa_offset = csr_aw_addr[WORD_MSB:WORD_LSB] - MDK_REG_TBL_DATA0[WORD_MSB:WORD_LSB];
      csr_wa_group[WR_TBL_DATA] = 1'b1;
      csr_wa_refuse = csr_tbl_busy;
    end else begin
      case (csr_aw_addr)
        MDK_REG_ID, MDK_REG_BUILD, MDK_REG_STATUS, MDK_REG_RECORDS_IN, MDK_REG_MALFORMED,
            MDK_REG_DELIVERED, MDK_REG_DROPPED, MDK_REG_QUARANTINED, MDK_REG_ERRLOG_STATUS,
            MDK_REG_ERRLOG_ENTRY, MDK_REG_ERRLOG_SEQ, MDK_REG_WRITE_ERROR_ADDR_LO,
            MDK_REG_WRITE_ERROR_ADDR_HI, MDK_REG_TBL_STATUS:
        csr_wa_refuse = 1'b1;
        MDK_REG_CTRL: begin
          csr_wa_group[WR_CTRL] = 1'b1;
          csr_wa_refuse = !csr_sweeps_done;
        end
        MDK_REG_CMD: begin
          csr_wa_group[WR_CMD] = 1'b1;
          csr_wa_refuse = !csr_sweeps_done || (csr_w_data[MDK_CMD_FLUSH] && !csr_idle);
        end
        MDK_REG_CHUNK_SIZE: begin
          csr_wa_group[WR_CHUNK] = 1'b1;
          csr_wa_refuse = !csr_quiet || csr_w_data[MDK_CHUNK_SIZE_W-1:0] == CHUNK_BAD;
        end
        MDK_REG_UNDET_PROFILE: begin
          csr_wa_group[WR_UNDET] = 1'b1;
          csr_wa_refuse = !csr_idle;
        end
        MDK_REG_ADAPTER_SEL: begin
          csr_wa_group[WR_ADP_SEL] = 1'b1;
          csr_wa_refuse = !csr_idle;
        end
        MDK_REG_IRQ_STATUS: csr_wa_group[WR_IRQ_STATUS] = 1'b1;
        MDK_REG_IRQ_ENABLE: csr_wa_group[WR_IRQ_ENABLE] = 1'b1;
        MDK_REG_IRQ_COUNT: csr_wa_group[WR_IRQ_COUNT] = 1'b1;
        MDK_REG_IRQ_TIMEOUT: csr_wa_group[WR_IRQ_TIMEOUT] = 1'b1;
        MDK_REG_SCRUB_CTRL: csr_wa_group[WR_SCRUB] = 1'b1;
        MDK_REG_RS_COUNT: begin
          csr_wa_group[WR_RS_COUNT] = 1'b1;
          csr_wa_refuse = !csr_idle || csr_w_data[RS_COUNT_W-1:0] > RS_COUNT_LIMIT;
        end
        MDK_REG_ERRLOG_POP: csr_wa_group[WR_LOG_POP] = 1'b1;
        MDK_REG_TBL_SEL: begin
          csr_wa_group[WR_TBL_SEL] = 1'b1;
          csr_wa_refuse = csr_tbl_busy;
        end
        MDK_REG_TBL_INDEX: begin
          csr_wa_group[WR_TBL_INDEX] = 1'b1;
          csr_wa_refuse = csr_tbl_busy;
        end
        MDK_REG_TBL_CMD: begin
          csr_wa_group[WR_TBL_CMD] = 1'b1;
          csr_wa_refuse = !csr_sweeps_done || csr_tbl_busy || !csr_tbl_target_ok ||
              (csr_w_data != TBL_CMD_READ_WORD && csr_w_data != TBL_CMD_WRITE_WORD) ||
              (csr_w_data == TBL_CMD_WRITE_WORD &&
               (!csr_idle || csr_tbl_sel_q == MDK_TBL_SPACE_SAVING));
        end
        default: csr_wa_map = 1'b0;
      endcase
    end
  end

  assign csr_wr_apply  = csr_wr_go && csr_wa_map && !csr_wa_refuse && csr_w_strb != {STRB_W{1'b0}};
  assign csr_wr_strobe = csr_wr_apply ? csr_wa_group : {WR_W{1'b0}};

  // record-path configuration
  mdk_csr_cfg u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_wr_strobe    (csr_wr_strobe),
      .csr_wr_offset    (csr_wa_offset),
      .csr_w_data       (csr_w_data),
      .csr_rs_count     (csr_rs_count),
      .csr_rs_type      (csr_rs_type),
      .csr_rs_len       (csr_rs_len),
      .csr_rs_bases     (csr_rs_bases),
      .csr_prof_k       (csr_prof_k),
      .csr_prof_qmean   (csr_prof_qmean),
      .csr_prof_nocall  (csr_prof_nocall),
      .csr_prof_minlen  (csr_prof_minlen),
      .csr_prof_mask    (csr_prof_mask),
      .csr_prof_action  (csr_prof_action),
      .csr_undet_profile(csr_undet_profile),
      .csr_adp_bases    (csr_adp_bases),
      .csr_adp_len      (csr_adp_len),
      .csr_adp_minov    (csr_adp_minov),
      .csr_adp_rate     (csr_adp_rate),
      .csr_adp_sel      (csr_adp_sel),
      .csr_chunk_size   (csr_chunk_size)
  );

  // rings
  mdk_csr_ring u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_wr_strobe  (csr_wr_strobe),
      .csr_wr_offset  (csr_wa_offset),
      .csr_w_data     (csr_w_data),
      .csr_cpl_base   (csr_cpl_base),
      .csr_cpl_log2   (csr_cpl_log2),
      .csr_cpl_cons   (csr_cpl_cons),
      .csr_cpl_restart(csr_cpl_restart),
      .csr_evt_base   (csr_evt_base),
      .csr_evt_log2   (csr_evt_log2),
      .csr_evt_cons   (csr_evt_cons),
      .csr_evt_restart(csr_evt_restart),
      .csr_free_base  (csr_free_base),
      .csr_free_log2  (csr_free_log2),
      .csr_free_prod  (csr_free_prod)
  );

  // control, commands, interrupt and counters
  mdk_csr_ctrl u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .csr_wr_strobe(csr_wr_strobe),
      .csr_w_data(csr_w_data),
      .csr_sweeps_done(csr_sweeps_done),
      .csr_count_pulse({
        ctx_rec_quarantined, ctx_rec_dropped, ctx_rec_delivered, ing_rec_malformed, ing_rec_in
      }),
      .csr_run(csr_run),
      .csr_cmd_drain(csr_cmd_drain),
      .csr_cmd_flush(csr_cmd_flush),
      .csr_cmd_resume(csr_cmd_resume),
      .csr_cmd_ss_clear(csr_cmd_ss_clear),
      .csr_irq_enable(csr_irq_enable),
      .csr_irq_clear(csr_irq_clear),
      .csr_irq_count(csr_irq_count),
      .csr_irq_timeout(csr_irq_timeout),
      .csr_scrub_enable(csr_scrub_enable),
      .csr_scrub_interval(csr_scrub_interval),
      .csr_scrub_tick(csr_scrub_tick),
      .csr_counters(csr_counters)
  );

  // table window
  mdk_csr_window u_window (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_wr_strobe    (csr_wr_strobe),
      .csr_wr_word      (csr_wa_offset[TBL_WORD_W-1:0]),
      .csr_w_data       (csr_w_data),
      .csr_tbl_req      (csr_tbl_req),
      .csr_tbl_we       (csr_tbl_we),
      .csr_tbl_sel_q    (csr_tbl_sel_q),
      .csr_tbl_index_q  (csr_tbl_index_q),
      .csr_tbl_data     (csr_tbl_data),
      .csr_tbl_busy     (csr_tbl_busy),
      .csr_tbl_perr     (csr_tbl_perr),
      .csr_tbl_target_ok(csr_tbl_target_ok),
      .bcm_tbl_ack      (bcm_tbl_ack),
      .bcm_tbl_rdata    (bcm_tbl_rdata),
      .bcm_tbl_perr     (bcm_tbl_perr),
      .pair_tbl_ack     (pair_tbl_ack),
      .pair_tbl_rdata   (pair_tbl_rdata),
      .pair_tbl_perr    (pair_tbl_perr),
      .cnt_tbl_ack      (cnt_tbl_ack),
      .cnt_tbl_rdata    (cnt_tbl_rdata),
      .cnt_tbl_perr     (cnt_tbl_perr)
  );

  assign csr_tbl_sel   = csr_tbl_sel_q;
  assign csr_tbl_index = csr_tbl_index_q[MDK_BC_BKT_W-1:0];
  assign csr_tbl_wdata = csr_tbl_data;

  // error log
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) csr_log_pop_req <= 1'b0;
    else csr_log_pop_req <= csr_wr_strobe[WR_LOG_POP];
  end

  assign csr_log_pop = csr_log_pop_req && (csr_log_count != {LOG_CNT_W{1'b0}});

  mdk_csr_errlog #(
      .SOURCES(SOURCES),
      .LOST_W (LOST_W)
  ) u_errlog (
      .clk(clk),
      .rst_n(rst_n),
      .log_rep_valid({
        rng_err_valid,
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
        rng_err_src,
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
        rng_err_index,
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
        rng_err_seq,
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
