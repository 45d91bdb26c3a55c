module mdk_csr_read (
    csr_ar_addr,
    csr_rd_data,
    csr_rd_map,
    csr_run,
    csr_status,
    csr_rs_count,
    csr_rs_type,
    csr_rs_len,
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
    rng_cpl_prod,
    rng_evt_prod,
    ctx_free_cons,
    rng_irq_status,
    csr_irq_enable,
    csr_irq_count,
    csr_irq_timeout,
    csr_scrub_enable,
    csr_scrub_interval,
    csr_counters,
    csr_log_head,
    csr_log_count,
    csr_log_overflow,
    axw_werr_addr,
    csr_tbl_sel_q,
    csr_tbl_index_q,
    csr_tbl_data,
    csr_tbl_perr,
    csr_tbl_busy
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"
  `include "mdk_iface.vh"

  `include "mdk_csr_map.vh"
  localparam [15:0] BUILD_SAMPLES = MDK_SAMPLES[19:4];
  localparam [7:0] BUILD_BKT_W = MDK_BC_BKT_W[7:0];
  localparam [7:0] BUILD_ROW_W = MDK_RBUF_ROW_W[7:0];
  localparam [1:0] RING_EVT_IDX = MDK_RING_EVT[1:0];

  // address and result
  input wire [ADDR_W-1:0] csr_ar_addr;
  output reg [DATA_W-1:0] csr_rd_data;
  output reg csr_rd_map;

  // control and configuration
  input wire csr_run;
  input wire [ST_W-1:0] csr_status;
  input wire [RS_COUNT_W-1:0] csr_rs_count;
  input wire [RS_TYPE_W-1:0] csr_rs_type;
  input wire [RS_LEN_W-1:0] csr_rs_len;
  input wire [MDK_PROFILES*MDK_K_W-1:0] csr_prof_k;
  input wire [MDK_PROFILES*MDK_QUAL_W-1:0] csr_prof_qmean;
  input wire [MDK_PROFILES*MDK_NOCALL_W-1:0] csr_prof_nocall;
  input wire [MDK_PROFILES*MDK_POS_W-1:0] csr_prof_minlen;
  input wire [MDK_PROFILES-1:0] csr_prof_mask;
  input wire [MDK_PROFILES*MDK_ACTION_W-1:0] csr_prof_action;
  input wire [MDK_PROFILE_W-1:0] csr_undet_profile;
  input wire [MDK_ADAPTERS*ADP_BASES_W-1:0] csr_adp_bases;
  input wire [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_len;
  input wire [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_minov;
  input wire [MDK_ADAPTERS*MDK_ADP_RATE_W-1:0] csr_adp_rate;
  input wire [MDK_ADAPTERS-1:0] csr_adp_sel;
  input wire [MDK_CHUNK_SIZE_W-1:0] csr_chunk_size;

  // rings
  input wire [MDK_ADDR_W-1:0] csr_cpl_base;
  input wire [MDK_RING_LOG2_W-1:0] csr_cpl_log2;
  input wire [MDK_RING_IDX_W-1:0] csr_cpl_cons;
  input wire [MDK_ADDR_W-1:0] csr_evt_base;
  input wire [MDK_RING_LOG2_W-1:0] csr_evt_log2;
  input wire [MDK_RING_IDX_W-1:0] csr_evt_cons;
  input wire [MDK_ADDR_W-1:0] csr_free_base;
  input wire [MDK_RING_LOG2_W-1:0] csr_free_log2;
  input wire [MDK_RING_IDX_W-1:0] csr_free_prod;
  input wire [MDK_RING_IDX_W-1:0] rng_cpl_prod;
  input wire [MDK_RING_IDX_W-1:0] rng_evt_prod;
  input wire [MDK_RING_IDX_W-1:0] ctx_free_cons;

  // interrupt, counters and error log
  input wire [MDK_IRQ_W-1:0] rng_irq_status;
  input wire [MDK_IRQ_W-1:0] csr_irq_enable;
  input wire [IRQ_REG_W-1:0] csr_irq_count;
  input wire [IRQ_REG_W-1:0] csr_irq_timeout;
  input wire csr_scrub_enable;
  input wire [MDK_SCRUB_INTERVAL_W-1:0] csr_scrub_interval;
  input wire [COUNTERS*DATA_W-1:0] csr_counters;
  input wire [ENTRY_W-1:0] csr_log_head;
  input wire [LOG_CNT_W-1:0] csr_log_count;
  input wire [OVF_W-1:0] csr_log_overflow;
  input wire [MDK_ADDR_W-1:0] axw_werr_addr;

  // table window
  input wire [MDK_TBL_SEL_W-1:0] csr_tbl_sel_q;
  input wire [TBL_INDEX_W-1:0] csr_tbl_index_q;
  input wire [TBL_DATA_W-1:0] csr_tbl_data;
  input wire csr_tbl_perr;
  input wire csr_tbl_busy;

  wire [MDK_ADDR_W-1:0] csr_ring_base[0:RINGS-1];
  wire [MDK_RING_LOG2_W-1:0] csr_ring_log2[0:RINGS-1];
  reg [WORD_OFF_W-1:0] csr_ra_offset;
  reg [SEG_IDX_W-1:0] csr_ra_seg;
  reg [PROF_IDX_W-1:0] csr_ra_prof;
  reg [ADP_IDX_W-1:0] csr_ra_adp;
  reg [1:0] csr_ra_ring;
  reg [RING_REG_W-1:0] csr_ra_ring_reg;
  reg [TBL_WORD_W-1:0] csr_ra_tbl_word;

  assign csr_ring_base[MDK_RING_CPL]  = csr_cpl_base;
  assign csr_ring_base[MDK_RING_EVT]  = csr_evt_base;
  assign csr_ring_base[MDK_RING_FREE] = csr_free_base;
  assign csr_ring_log2[MDK_RING_CPL]  = csr_cpl_log2;
  assign csr_ring_log2[MDK_RING_EVT]  = csr_evt_log2;
  assign csr_ring_log2[MDK_RING_FREE] = csr_free_log2;

  // read mux
  always @* begin
    csr_rd_data     = {DATA_W{1'b0}};
    csr_rd_map      = 1'b1;
    csr_ra_offset   = {WORD_OFF_W{1'b0}};
    csr_ra_seg      = {SEG_IDX_W{1'b0}};
    csr_ra_prof     = {PROF_IDX_W{1'b0}};
    csr_ra_adp      = {ADP_IDX_W{1'b0}};
    csr_ra_ring     = 2'd0;
    csr_ra_ring_reg = {RING_REG_W{1'b0}};
    csr_ra_tbl_word = {TBL_WORD_W{1'b0}};

    if (csr_ar_addr[1:0] != 2'b00) begin
      csr_rd_map = 1'b0;
    end else if (csr_ar_addr >= MDK_REG_RS_SEG0 && csr_ar_addr < RS_SEG_END) begin
      csr_ra_offset = csr_ar_addr[WORD_MSB:WORD_LSB] - MDK_REG_RS_SEG0[WORD_MSB:WORD_LSB];
      csr_ra_seg = csr_ra_offset[SEG_IDX_W-1:0];
      csr_rd_data[MDK_RSF_LEN+:MDK_SEG_LEN_W] = csr_rs_len[MDK_SEG_LEN_W*csr_ra_seg+:MDK_SEG_LEN_W];
      csr_rd_data[MDK_RSF_TYPE+:MDK_SEG_TYPE_W] =
          csr_rs_type[MDK_SEG_TYPE_W*csr_ra_seg+:MDK_SEG_TYPE_W];
    end else if (csr_ar_addr >= MDK_REG_PROFILE0 && csr_ar_addr < PROFILE_END) begin
      csr_ra_offset = csr_ar_addr[WORD_MSB:WORD_LSB] - MDK_REG_PROFILE0[WORD_MSB:WORD_LSB];
      csr_ra_prof   = csr_ra_offset[1+:PROF_IDX_W];
      if (!csr_ra_offset[0]) begin
        csr_rd_data[MDK_PF0_K+:MDK_K_W] = csr_prof_k[MDK_K_W*csr_ra_prof+:MDK_K_W];
        csr_rd_data[MDK_PF0_QMEAN+:MDK_QUAL_W] = csr_prof_qmean[MDK_QUAL_W*csr_ra_prof+:MDK_QUAL_W];
        csr_rd_data[MDK_PF0_NOCALL+:MDK_NOCALL_W] =
            csr_prof_nocall[MDK_NOCALL_W*csr_ra_prof+:MDK_NOCALL_W];
      end else begin
        csr_rd_data[MDK_PF1_MINLEN+:MDK_POS_W] = csr_prof_minlen[MDK_POS_W*csr_ra_prof+:MDK_POS_W];
        csr_rd_data[MDK_PF1_MASK] = csr_prof_mask[csr_ra_prof];
        csr_rd_data[MDK_PF1_ACTION+:MDK_ACTION_W] =
            csr_prof_action[MDK_ACTION_W*csr_ra_prof+:MDK_ACTION_W];
      end
    end else if (csr_ar_addr >= MDK_REG_ADAPTER0 && csr_ar_addr < ADAPTER_END) begin
      csr_ra_offset = csr_ar_addr[WORD_MSB:WORD_LSB] - MDK_REG_ADAPTER0[WORD_MSB:WORD_LSB];
      csr_ra_adp = csr_ra_offset[2+:ADP_IDX_W];
      case (csr_ra_offset[0+:ADP_WORD_W])
        2'd0: csr_rd_data = csr_adp_bases[ADP_BASES_W*csr_ra_adp+:DATA_W];
        2'd1:
        csr_rd_data[ADP_WORD1_W-1:0] = csr_adp_bases[ADP_BASES_W*csr_ra_adp+DATA_W+:ADP_WORD1_W];
        2'd2: begin
          csr_rd_data[MDK_AD2_LEN+:MDK_ADP_LEN_W] =
              csr_adp_len[MDK_ADP_LEN_W*csr_ra_adp+:MDK_ADP_LEN_W];
          csr_rd_data[MDK_AD2_MINOV+:MDK_ADP_LEN_W] =
              csr_adp_minov[MDK_ADP_LEN_W*csr_ra_adp+:MDK_ADP_LEN_W];
          csr_rd_data[MDK_AD2_RATE+:MDK_ADP_RATE_W] =
              csr_adp_rate[MDK_ADP_RATE_W*csr_ra_adp+:MDK_ADP_RATE_W];
        end
        default: csr_rd_map = 1'b0;
      endcase
    end else if (csr_ar_addr >= MDK_REG_RING0 && csr_ar_addr < RING_END) begin
      csr_ra_offset   = csr_ar_addr[WORD_MSB:WORD_LSB] - MDK_REG_RING0[WORD_MSB:WORD_LSB];
      csr_ra_ring     = csr_ra_offset[3+:2];
      csr_ra_ring_reg = csr_ra_offset[0+:RING_REG_W];
      case (csr_ra_ring_reg)
        RING_BASE_LO: csr_rd_data = csr_ring_base[csr_ra_ring][LO_W-1:0];
        RING_BASE_HI: csr_rd_data[HI_W-1:0] = csr_ring_base[csr_ra_ring][MDK_ADDR_W-1:LO_W];
        RING_SIZE: csr_rd_data[MDK_RING_LOG2_W-1:0] = csr_ring_log2[csr_ra_ring];
        RING_PROD: begin
          if (csr_ra_ring == RING_CPL_IDX) csr_rd_data[MDK_RING_IDX_W-1:0] = rng_cpl_prod;
          else if (csr_ra_ring == RING_EVT_IDX) csr_rd_data[MDK_RING_IDX_W-1:0] = rng_evt_prod;
          else csr_rd_data[MDK_RING_IDX_W-1:0] = csr_free_prod;
        end
        RING_CONS: begin
          if (csr_ra_ring == RING_CPL_IDX) csr_rd_data[MDK_RING_IDX_W-1:0] = csr_cpl_cons;
          else if (csr_ra_ring == RING_EVT_IDX) csr_rd_data[MDK_RING_IDX_W-1:0] = csr_evt_cons;
          else csr_rd_data[MDK_RING_IDX_W-1:0] = ctx_free_cons;
        end
        default: csr_rd_map = 1'b0;
      endcase
    end else if (csr_ar_addr >= MDK_REG_TBL_DATA0 && csr_ar_addr < TBL_DATA_END) begin
      csr_ra_offset   = csr_ar_addr[WORD_MSB:WORD_LSB] - MDK_REG_TBL_DATA0[WORD_MSB:WORD_LSB];
      csr_ra_tbl_word = csr_ra_offset[0+:TBL_WORD_W];
      csr_rd_data     = csr_tbl_data[DATA_W*csr_ra_tbl_word+:DATA_W];
    end else begin
      case (csr_ar_addr)
        MDK_REG_ID: csr_rd_data = MDK_ID_VALUE;
        MDK_REG_BUILD: csr_rd_data = {BUILD_ROW_W, BUILD_BKT_W, BUILD_SAMPLES};
        MDK_REG_CTRL: csr_rd_data[MDK_CTRL_RUN] = csr_run;
        MDK_REG_STATUS: csr_rd_data[ST_W-1:0] = csr_status;
        MDK_REG_CMD, MDK_REG_ERRLOG_POP, MDK_REG_TBL_CMD: csr_rd_data = {DATA_W{1'b0}};
        MDK_REG_CHUNK_SIZE: csr_rd_data[MDK_CHUNK_SIZE_W-1:0] = csr_chunk_size;
        MDK_REG_UNDET_PROFILE: csr_rd_data[MDK_PROFILE_W-1:0] = csr_undet_profile;
        MDK_REG_ADAPTER_SEL: csr_rd_data[MDK_ADAPTERS-1:0] = csr_adp_sel;
        MDK_REG_IRQ_STATUS: csr_rd_data[MDK_IRQ_W-1:0] = rng_irq_status;
        MDK_REG_IRQ_ENABLE: csr_rd_data[MDK_IRQ_W-1:0] = csr_irq_enable;
        MDK_REG_IRQ_COUNT: csr_rd_data[IRQ_REG_W-1:0] = csr_irq_count;
        MDK_REG_IRQ_TIMEOUT: csr_rd_data[IRQ_REG_W-1:0] = csr_irq_timeout;
        MDK_REG_SCRUB_CTRL: begin
          csr_rd_data[MDK_SCRUB_ENABLE] = csr_scrub_enable;
          csr_rd_data[MDK_SCRUB_INTERVAL_LSB+:MDK_SCRUB_INTERVAL_W] = csr_scrub_interval;
        end
        MDK_REG_RS_COUNT: csr_rd_data[RS_COUNT_W-1:0] = csr_rs_count;
        MDK_REG_RECORDS_IN: csr_rd_data = csr_counters[0+:DATA_W];
        MDK_REG_MALFORMED: csr_rd_data = csr_counters[DATA_W+:DATA_W];
        MDK_REG_DELIVERED: csr_rd_data = csr_counters[2*DATA_W+:DATA_W];
        MDK_REG_DROPPED: csr_rd_data = csr_counters[3*DATA_W+:DATA_W];
        MDK_REG_QUARANTINED: csr_rd_data = csr_counters[4*DATA_W+:DATA_W];
        MDK_REG_ERRLOG_STATUS:
        csr_rd_data = {csr_log_overflow, {16 - LOG_CNT_W{1'b0}}, csr_log_count};
        MDK_REG_ERRLOG_ENTRY: begin
          if (csr_log_count != {LOG_CNT_W{1'b0}}) begin
            csr_rd_data[MDK_ERR_SRC_W-1:0] = csr_log_head[ENTRY_W-1-:MDK_ERR_SRC_W];
            csr_rd_data[DATA_W-1-:MDK_ERR_INDEX_W] = csr_log_head[MDK_SEQ_W+:MDK_ERR_INDEX_W];
          end
        end
        MDK_REG_ERRLOG_SEQ: begin
          if (csr_log_count != {LOG_CNT_W{1'b0}})
            csr_rd_data[MDK_SEQ_W-1:0] = csr_log_head[MDK_SEQ_W-1:0];
        end
        MDK_REG_WRITE_ERROR_ADDR_LO: csr_rd_data = axw_werr_addr[LO_W-1:0];
        MDK_REG_WRITE_ERROR_ADDR_HI: csr_rd_data[HI_W-1:0] = axw_werr_addr[MDK_ADDR_W-1:LO_W];
        MDK_REG_TBL_SEL: csr_rd_data[MDK_TBL_SEL_W-1:0] = csr_tbl_sel_q;
        MDK_REG_TBL_INDEX: csr_rd_data[TBL_INDEX_W-1:0] = csr_tbl_index_q;
        MDK_REG_TBL_STATUS: csr_rd_data[1:0] = {csr_tbl_perr, csr_tbl_busy};
        default: csr_rd_map = 1'b0;
      endcase
    end
  end

endmodule
