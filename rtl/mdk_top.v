module mdk_top (
    input wire clk,
    input wire rst_n,

    // record stream
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    input  wire [255:0] s_axis_tdata,
    input  wire [ 31:0] s_axis_tkeep,
    input  wire         s_axis_tlast,

    // host memory
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [ 47:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire [ 31:0] m_axi_wuser,
    output wire         m_axi_wlast,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    input  wire [  1:0] m_axi_bresp,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    output wire [ 47:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,

    // registers
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [15:0] s_axil_awaddr,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [15:0] s_axil_araddr,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    output wire irq
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"

  localparam integer RS_TYPE_W = MDK_SEGS * MDK_SEG_TYPE_W;
  localparam integer RS_LEN_W = MDK_SEGS * MDK_SEG_LEN_W;
  localparam integer HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam integer RNG_ROW_W = 5;
  localparam integer HALVES_NC_W = MDK_BC_TABLES * MDK_HALF_MAX;
  localparam integer POS0_W = MDK_POS_W + 1;
  localparam integer TAGS_W = MDK_LANES * MDK_TAG_W;
  localparam integer UMI_W = MDK_UMI_MAX * MDK_LANE_W;
  localparam integer TBL_DATA_W = MDK_TBL_WORDS * MDK_CSR_DATA_W;
  localparam integer OUTB_W = 8;
  localparam integer CTX16_W = 16;
  localparam integer ADP_BASES_W = MDK_ADP_MAX * MDK_BASE_W;

  // reset
  wire rst_sync_n;

  mdk_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // configuration and commands
  wire                                   csr_run;
  wire                                   csr_sweeps_done;
  wire [                            3:0] csr_rs_count;
  wire [                  RS_TYPE_W-1:0] csr_rs_type;
  wire [                   RS_LEN_W-1:0] csr_rs_len;
  wire [                  MDK_POS_W-1:0] csr_rs_bases;
  wire [       MDK_PROFILES*MDK_K_W-1:0] csr_prof_k;
  wire [    MDK_PROFILES*MDK_QUAL_W-1:0] csr_prof_qmean;
  wire [  MDK_PROFILES*MDK_NOCALL_W-1:0] csr_prof_nocall;
  wire [     MDK_PROFILES*MDK_POS_W-1:0] csr_prof_minlen;
  wire [               MDK_PROFILES-1:0] csr_prof_mask;
  wire [  MDK_PROFILES*MDK_ACTION_W-1:0] csr_prof_action;
  wire [              MDK_PROFILE_W-1:0] csr_undet_profile;
  wire [   MDK_ADAPTERS*ADP_BASES_W-1:0] csr_adp_bases;
  wire [ MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_len;
  wire [ MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_minov;
  wire [MDK_ADAPTERS*MDK_ADP_RATE_W-1:0] csr_adp_rate;
  wire [                            1:0] csr_adp_sel;
  wire [           MDK_CHUNK_SIZE_W-1:0] csr_chunk_size;
  wire [                 MDK_ADDR_W-1:0] csr_cpl_base;
  wire [            MDK_RING_LOG2_W-1:0] csr_cpl_log2;
  wire [             MDK_RING_IDX_W-1:0] csr_cpl_cons;
  wire                                   csr_cpl_restart;
  wire [                 MDK_ADDR_W-1:0] csr_evt_base;
  wire [            MDK_RING_LOG2_W-1:0] csr_evt_log2;
  wire [             MDK_RING_IDX_W-1:0] csr_evt_cons;
  wire                                   csr_evt_restart;
  wire [                 MDK_ADDR_W-1:0] csr_free_base;
  wire [            MDK_RING_LOG2_W-1:0] csr_free_log2;
  wire [             MDK_RING_IDX_W-1:0] csr_free_prod;
  wire                                   csr_cmd_drain;
  wire                                   csr_cmd_flush;
  wire                                   csr_cmd_resume;
  wire                                   csr_cmd_ss_clear;
  wire [                  MDK_IRQ_W-1:0] csr_irq_enable;
  wire [                  MDK_IRQ_W-1:0] csr_irq_clear;
  wire [                           15:0] csr_irq_count;
  wire                                   csr_scrub_tick;
  wire [                           15:0] csr_irq_timeout;
  wire                                   csr_errlog_pending;

  // table window
  wire                                   csr_tbl_req;
  wire                                   csr_tbl_we;
  wire [              MDK_TBL_SEL_W-1:0] csr_tbl_sel;
  wire [               MDK_BC_BKT_W-1:0] csr_tbl_index;
  wire [                 TBL_DATA_W-1:0] csr_tbl_wdata;
  wire                                   bcm_tbl_ack;
  wire [                 TBL_DATA_W-1:0] bcm_tbl_rdata;
  wire                                   bcm_tbl_perr;
  wire                                   pair_tbl_ack;
  wire [                 TBL_DATA_W-1:0] pair_tbl_rdata;
  wire                                   pair_tbl_perr;
  wire                                   cnt_tbl_ack;
  wire [                 TBL_DATA_W-1:0] cnt_tbl_rdata;
  wire                                   cnt_tbl_perr;

  // ingress beats
  wire                                   ing_beat_valid;
  wire [                 MDK_BEAT_W-1:0] ing_beat_data;
  wire                                   ing_beat_sop;
  wire                                   ing_beat_eop;
  wire [             MDK_BEAT_NUM_W-1:0] ing_beat_num;
  wire                                   ing_rec_abort;
  wire [                  MDK_SEQ_W-1:0] ing_rec_seq;
  wire                                   ing_rec_in;
  wire                                   ing_rec_malformed;
  wire                                   ing_idle;
  wire                                   rbuf_in_ready;

  // record store read pass
  wire                                   act_rd_start;
  wire                                   rbuf_hd_valid;
  wire [                MDK_BEATS_W-1:0] rbuf_hd_beats;
  wire                                   rbuf_rd_valid;
  wire [                 MDK_BEAT_W-1:0] rbuf_rd_data;
  wire                                   rbuf_rd_sop;
  wire                                   rbuf_rd_eop;
  wire [             MDK_BEAT_NUM_W-1:0] rbuf_rd_num;
  wire                                   rbuf_idle;

  // index halves
  wire                                   prs_idx_valid;
  wire [                   HALVES_W-1:0] prs_idx_half;
  wire [                HALVES_NC_W-1:0] prs_idx_no_call;
  wire [                  MDK_SEQ_W-1:0] prs_idx_seq;
  wire                                   prs_idx_perr;

  // template beats to the adapter finder
  wire                                   prs_adp_valid;
  wire [                 MDK_BEAT_W-1:0] prs_adp_data;
  wire                                   prs_adp_sop;
  wire                                   prs_adp_eop;
  wire                                   prs_adp_abort;
  wire [                   2*POS0_W-1:0] prs_adp_pos0;

  // tagged read pass
  wire [                    MDK_K_W-1:0] act_prs_k;
  wire                                   prs_rp_valid;
  wire [                 MDK_BEAT_W-1:0] prs_rp_data;
  wire                                   prs_rp_sop;
  wire                                   prs_rp_eop;
  wire [                     TAGS_W-1:0] prs_rp_tag;
  wire                                   prs_st_valid;
  wire [               2*MDK_QSUM_W-1:0] prs_st_qsum;
  wire [             2*MDK_NOCALL_W-1:0] prs_st_nocall;
  wire [                      UMI_W-1:0] prs_st_umi;
  wire                                   prs_st_perr;
  wire                                   prs_idle;

  // adapter results
  wire                                   adp_res_valid;
  wire [                2*MDK_POS_W-1:0] adp_res_len;
  wire [                            1:0] adp_res_trimmed;
  wire                                   adp_res_perr;
  wire                                   adp_idle;

  // barcode results
  wire                                   bcm_res_valid;
  wire [              2*MDK_MATCH_W-1:0] bcm_res_match;
  wire [              2*MDK_BC_ID_W-1:0] bcm_res_id;
  wire [                            1:0] bcm_res_one_mm;
  wire                                   bcm_res_perr;
  wire [                  MDK_SEQ_W-1:0] bcm_res_seq;
  wire [                   HALVES_W-1:0] bcm_res_key;
  wire                                   bcm_idle;
  wire                                   bcm_sweep_done;

  // pair results
  wire                                   pair_res_valid;
  wire [                  MDK_CTX_W-1:0] pair_res_ctx;
  wire [              MDK_PROFILE_W-1:0] pair_res_profile;
  wire [                MDK_ROUTE_W-1:0] pair_res_route;
  wire                                   pair_res_one_mm;
  wire                                   pair_res_perr;
  wire [                  MDK_SEQ_W-1:0] pair_res_seq;
  wire [                   HALVES_W-1:0] pair_res_key;
  wire                                   pair_idle;
  wire                                   pair_sweep_done;

  // write buffer
  wire                                   act_wb_we;
  wire [               MDK_WB_ROW_W-1:0] act_wb_addr;
  wire [                 MDK_BEAT_W-1:0] act_wb_data;
  wire [                 MDK_WB_ROW_W:0] axw_wb_rptr;

  // commit request
  wire                                   act_cmt_valid;
  wire                                   ctx_cmt_ready;
  wire [                  MDK_CTX_W-1:0] act_cmt_ctx;
  wire [                     OUTB_W-1:0] act_cmt_outcome;
  wire [                MDK_BEATS_W-1:0] act_cmt_beats;
  wire [               MDK_WB_ROW_W-1:0] act_cmt_row;
  wire                                   act_cmt_inc_pass;
  wire                                   act_cmt_inc_fail;
  wire                                   act_cmt_inc_one_mm;
  wire                                   act_cmt_inc_trim;
  wire [                  MDK_POS_W-1:0] act_cmt_q30;
  wire [                  MDK_POS_W-1:0] act_cmt_yield;
  wire                                   act_cmt_ss_valid;
  wire [                   HALVES_W-1:0] act_cmt_ss_key;
  wire [                  MDK_SEQ_W-1:0] act_cmt_seq;
  wire                                   act_idle;

  // commit to counters
  wire                                   ctx_cnt_valid;
  wire [                  MDK_CTX_W-1:0] ctx_cnt_ctx;
  wire                                   ctx_cnt_inc_pass;
  wire                                   ctx_cnt_inc_fail;
  wire                                   ctx_cnt_inc_one_mm;
  wire                                   ctx_cnt_inc_trim;
  wire [                  MDK_POS_W-1:0] ctx_cnt_q30;
  wire [                  MDK_POS_W-1:0] ctx_cnt_yield;
  wire                                   ctx_cnt_ss_valid;
  wire [                   HALVES_W-1:0] ctx_cnt_ss_key;
  wire [                  MDK_SEQ_W-1:0] ctx_cnt_seq;
  wire                                   ctx_cnt_hold;
  wire                                   ctx_cnt_quar;
  wire                                   cnt_ctx_perr;
  wire                                   cnt_ctx_stall;

  // commit-order commands and completions
  wire                                   ctx_cmd_valid;
  wire                                   axw_cmd_ready;
  wire [                            1:0] ctx_cmd_kind;
  wire [                 MDK_ADDR_W-1:0] ctx_cmd_addr;
  wire [                MDK_BEATS_W-1:0] ctx_cmd_beats;
  wire [               MDK_WB_ROW_W-1:0] ctx_cmd_row;
  wire [                    CTX16_W-1:0] ctx_cmd_ctx;
  wire [                     OUTB_W-1:0] ctx_cmd_outcome;
  wire [                 MDK_RECS_W-1:0] ctx_cmd_records;
  wire [            MDK_CPL_BYTES_W-1:0] ctx_cmd_bytes;
  wire [             MDK_CPL_FLAG_W-1:0] ctx_cmd_flags;
  wire [                  MDK_SEQ_W-1:0] ctx_cmd_seq;

  // free ring reads
  wire                                   ctx_rd_valid;
  wire                                   axw_rd_ready;
  wire [                 MDK_ADDR_W-1:0] ctx_rd_addr;
  wire [                            7:0] ctx_rd_len;
  wire                                   axw_rdat_valid;
  wire [                 MDK_DATA_W-1:0] axw_rdat_data;
  wire                                   axw_rdat_last;
  wire                                   axw_rdat_err;

  // commit status
  wire [             MDK_RING_IDX_W-1:0] ctx_free_cons;
  wire                                   ctx_flush_busy;
  wire                                   ctx_pf_stopped;
  wire                                   ctx_rec_delivered;
  wire                                   ctx_rec_dropped;
  wire                                   ctx_rec_quarantined;
  wire                                   ctx_idle;
  wire                                   ctx_quiet;
  wire                                   ctx_sweep_done;
  wire                                   cnt_drain_busy;
  wire                                   cnt_idle;
  wire                                   cnt_sweep_done;

  // events
  wire                                   cnt_evt_valid;
  wire                                   rng_cnt_evt_ready;
  wire [           MDK_RING_ENTRY_W-1:0] cnt_evt_entry;
  wire                                   ctx_evt_valid;
  wire                                   rng_ctx_evt_ready;
  wire [           MDK_RING_ENTRY_W-1:0] ctx_evt_entry;
  wire                                   axw_evt_valid;
  wire                                   rng_axw_evt_ready;
  wire [           MDK_RING_ENTRY_W-1:0] axw_evt_entry;

  // completions released in response order
  wire                                   axw_cpl_valid;
  wire                                   rng_cpl_ready;
  wire [                    CTX16_W-1:0] axw_cpl_ctx;
  wire [                 MDK_ADDR_W-1:0] axw_cpl_addr;
  wire [                 MDK_RECS_W-1:0] axw_cpl_records;
  wire [            MDK_CPL_BYTES_W-1:0] axw_cpl_bytes;
  wire [             MDK_CPL_FLAG_W-1:0] axw_cpl_flags;

  // ring writes
  wire                                   rng_wr_valid;
  wire                                   axw_rwr_ready;
  wire                                   rng_wr_ring;
  wire [                 MDK_ADDR_W-1:0] rng_wr_addr;
  wire [                 MDK_DATA_W-1:0] rng_wr_data;
  wire [                 MDK_KEEP_W-1:0] rng_wr_strb;
  wire                                   axw_rwr_done;
  wire                                   axw_rwr_done_ring;
  wire                                   axw_rwr_done_err;
  wire                                   axw_ring_busy;

  // delivery status
  wire                                   axw_stopped;
  wire                                   axw_write_error;
  wire                                   axw_read_error;
  wire [                 MDK_ADDR_W-1:0] axw_werr_addr;
  wire                                   axw_idle;
  wire [             MDK_RING_IDX_W-1:0] rng_cpl_prod;
  wire [             MDK_RING_IDX_W-1:0] rng_evt_prod;
  wire [                  MDK_IRQ_W-1:0] rng_irq_status;
  wire                                   rng_idle;

  // error reports
  wire                                   rbuf_err_valid;
  wire [              MDK_ERR_SRC_W-1:0] rbuf_err_src;
  wire [            MDK_ERR_INDEX_W-1:0] rbuf_err_index;
  wire [                  MDK_SEQ_W-1:0] rbuf_err_seq;
  wire                                   prs_err_valid;
  wire [              MDK_ERR_SRC_W-1:0] prs_err_src;
  wire [            MDK_ERR_INDEX_W-1:0] prs_err_index;
  wire [                  MDK_SEQ_W-1:0] prs_err_seq;
  wire                                   adp_err_valid;
  wire [              MDK_ERR_SRC_W-1:0] adp_err_src;
  wire [            MDK_ERR_INDEX_W-1:0] adp_err_index;
  wire [                  MDK_SEQ_W-1:0] adp_err_seq;
  wire                                   bcm_err_valid;
  wire [              MDK_ERR_SRC_W-1:0] bcm_err_src;
  wire [            MDK_ERR_INDEX_W-1:0] bcm_err_index;
  wire [                  MDK_SEQ_W-1:0] bcm_err_seq;
  wire [                            2:0] bcm_err_dropped;
  wire                                   pair_err_valid;
  wire [              MDK_ERR_SRC_W-1:0] pair_err_src;
  wire [            MDK_ERR_INDEX_W-1:0] pair_err_index;
  wire [                  MDK_SEQ_W-1:0] pair_err_seq;
  wire                                   act_err_valid;
  wire [              MDK_ERR_SRC_W-1:0] act_err_src;
  wire [            MDK_ERR_INDEX_W-1:0] act_err_index;
  wire [                  MDK_SEQ_W-1:0] act_err_seq;
  wire                                   ctx_err_valid;
  wire [              MDK_ERR_SRC_W-1:0] ctx_err_src;
  wire [            MDK_ERR_INDEX_W-1:0] ctx_err_index;
  wire [                  MDK_SEQ_W-1:0] ctx_err_seq;
  wire                                   cnt_err_valid;
  wire [              MDK_ERR_SRC_W-1:0] cnt_err_src;
  wire [            MDK_ERR_INDEX_W-1:0] cnt_err_index;
  wire [                  MDK_SEQ_W-1:0] cnt_err_seq;
  wire                                   axw_err_valid;
  wire [              MDK_ERR_SRC_W-1:0] axw_err_src;
  wire [            MDK_ERR_INDEX_W-1:0] axw_err_index;
  wire [                  MDK_SEQ_W-1:0] axw_err_seq;
  wire [                            2:0] axw_err_lost;
  wire                                   rng_err_valid;
  wire [                  RNG_ROW_W-1:0] rng_err_row;

  // ingress
  mdk_ing u_ing (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tkeep     (s_axis_tkeep),
      .s_axis_tlast     (s_axis_tlast),
      .csr_run          (csr_run),
      .csr_sweeps_done  (csr_sweeps_done),
      .csr_rs_bases     (csr_rs_bases),
      .rbuf_in_ready    (rbuf_in_ready),
      .ing_beat_valid   (ing_beat_valid),
      .ing_beat_data    (ing_beat_data),
      .ing_beat_sop     (ing_beat_sop),
      .ing_beat_eop     (ing_beat_eop),
      .ing_beat_num     (ing_beat_num),
      .ing_rec_abort    (ing_rec_abort),
      .ing_rec_seq      (ing_rec_seq),
      .ing_rec_in       (ing_rec_in),
      .ing_rec_malformed(ing_rec_malformed),
      .ing_idle         (ing_idle)
  );

  // record store
  mdk_rbuf u_rbuf (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .ing_beat_valid(ing_beat_valid),
      .ing_beat_data (ing_beat_data),
      .ing_beat_sop  (ing_beat_sop),
      .ing_beat_eop  (ing_beat_eop),
      .ing_rec_abort (ing_rec_abort),
      .ing_rec_seq   (ing_rec_seq),
      .rbuf_in_ready (rbuf_in_ready),
      .act_rd_start  (act_rd_start),
      .rbuf_hd_valid (rbuf_hd_valid),
      .rbuf_hd_beats (rbuf_hd_beats),
      .rbuf_rd_valid (rbuf_rd_valid),
      .rbuf_rd_data  (rbuf_rd_data),
      .rbuf_rd_sop   (rbuf_rd_sop),
      .rbuf_rd_eop   (rbuf_rd_eop),
      .rbuf_rd_num   (rbuf_rd_num),
      .rbuf_err_valid(rbuf_err_valid),
      .rbuf_err_src  (rbuf_err_src),
      .rbuf_err_index(rbuf_err_index),
      .rbuf_err_seq  (rbuf_err_seq),
      .rbuf_idle     (rbuf_idle)
  );

  // segment parser
  mdk_prs u_prs (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .csr_rs_count   (csr_rs_count),
      .csr_rs_type    (csr_rs_type),
      .csr_rs_len     (csr_rs_len),
      .ing_beat_valid (ing_beat_valid),
      .ing_beat_data  (ing_beat_data),
      .ing_beat_sop   (ing_beat_sop),
      .ing_beat_eop   (ing_beat_eop),
      .ing_beat_num   (ing_beat_num),
      .ing_rec_abort  (ing_rec_abort),
      .ing_rec_seq    (ing_rec_seq),
      .prs_idx_valid  (prs_idx_valid),
      .prs_idx_half   (prs_idx_half),
      .prs_idx_no_call(prs_idx_no_call),
      .prs_idx_seq    (prs_idx_seq),
      .prs_idx_perr   (prs_idx_perr),
      .prs_adp_valid  (prs_adp_valid),
      .prs_adp_data   (prs_adp_data),
      .prs_adp_sop    (prs_adp_sop),
      .prs_adp_eop    (prs_adp_eop),
      .prs_adp_abort  (prs_adp_abort),
      .prs_adp_pos0   (prs_adp_pos0),
      .rbuf_rd_valid  (rbuf_rd_valid),
      .rbuf_rd_data   (rbuf_rd_data),
      .rbuf_rd_sop    (rbuf_rd_sop),
      .rbuf_rd_eop    (rbuf_rd_eop),
      .rbuf_rd_num    (rbuf_rd_num),
      .act_prs_k      (act_prs_k),
      .prs_rp_valid   (prs_rp_valid),
      .prs_rp_data    (prs_rp_data),
      .prs_rp_sop     (prs_rp_sop),
      .prs_rp_eop     (prs_rp_eop),
      .prs_rp_tag     (prs_rp_tag),
      .prs_st_valid   (prs_st_valid),
      .prs_st_qsum    (prs_st_qsum),
      .prs_st_nocall  (prs_st_nocall),
      .prs_st_umi     (prs_st_umi),
      .prs_st_perr    (prs_st_perr),
      .prs_err_valid  (prs_err_valid),
      .prs_err_src    (prs_err_src),
      .prs_err_index  (prs_err_index),
      .prs_err_seq    (prs_err_seq),
      .prs_idle       (prs_idle)
  );

  // adapter finder
  mdk_adp u_adp (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .csr_rs_count   (csr_rs_count),
      .csr_rs_type    (csr_rs_type),
      .csr_rs_len     (csr_rs_len),
      .csr_adp_bases  (csr_adp_bases),
      .csr_adp_len    (csr_adp_len),
      .csr_adp_minov  (csr_adp_minov),
      .csr_adp_rate   (csr_adp_rate),
      .csr_adp_sel    (csr_adp_sel),
      .prs_adp_valid  (prs_adp_valid),
      .prs_adp_data   (prs_adp_data),
      .prs_adp_sop    (prs_adp_sop),
      .prs_adp_eop    (prs_adp_eop),
      .prs_adp_abort  (prs_adp_abort),
      .prs_adp_pos0   (prs_adp_pos0),
      .adp_res_valid  (adp_res_valid),
      .adp_res_len    (adp_res_len),
      .adp_res_trimmed(adp_res_trimmed),
      .adp_res_perr   (adp_res_perr),
      .adp_err_valid  (adp_err_valid),
      .adp_err_src    (adp_err_src),
      .adp_err_index  (adp_err_index),
      .adp_err_seq    (adp_err_seq),
      .adp_idle       (adp_idle)
  );

  // barcode match
  mdk_bcm u_bcm (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .csr_rs_count   (csr_rs_count),
      .csr_rs_type    (csr_rs_type),
      .csr_scrub_tick (csr_scrub_tick),
      .csr_tbl_req    (csr_tbl_req),
      .csr_tbl_we     (csr_tbl_we),
      .csr_tbl_sel    (csr_tbl_sel),
      .csr_tbl_index  (csr_tbl_index),
      .csr_tbl_wdata  (csr_tbl_wdata),
      .bcm_tbl_ack    (bcm_tbl_ack),
      .bcm_tbl_rdata  (bcm_tbl_rdata),
      .bcm_tbl_perr   (bcm_tbl_perr),
      .prs_idx_valid  (prs_idx_valid),
      .prs_idx_half   (prs_idx_half),
      .prs_idx_no_call(prs_idx_no_call),
      .prs_idx_seq    (prs_idx_seq),
      .prs_idx_perr   (prs_idx_perr),
      .bcm_res_valid  (bcm_res_valid),
      .bcm_res_match  (bcm_res_match),
      .bcm_res_id     (bcm_res_id),
      .bcm_res_one_mm (bcm_res_one_mm),
      .bcm_res_perr   (bcm_res_perr),
      .bcm_res_seq    (bcm_res_seq),
      .bcm_res_key    (bcm_res_key),
      .bcm_err_valid  (bcm_err_valid),
      .bcm_err_src    (bcm_err_src),
      .bcm_err_index  (bcm_err_index),
      .bcm_err_seq    (bcm_err_seq),
      .bcm_err_dropped(bcm_err_dropped),
      .bcm_idle       (bcm_idle),
      .bcm_sweep_done (bcm_sweep_done)
  );

  // pair table
  mdk_pair u_pair (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .csr_rs_count     (csr_rs_count),
      .csr_rs_type      (csr_rs_type),
      .csr_undet_profile(csr_undet_profile),
      .csr_scrub_tick   (csr_scrub_tick),
      .csr_tbl_req      (csr_tbl_req),
      .csr_tbl_we       (csr_tbl_we),
      .csr_tbl_sel      (csr_tbl_sel),
      .csr_tbl_index    (csr_tbl_index),
      .csr_tbl_wdata    (csr_tbl_wdata),
      .pair_tbl_ack     (pair_tbl_ack),
      .pair_tbl_rdata   (pair_tbl_rdata),
      .pair_tbl_perr    (pair_tbl_perr),
      .bcm_res_valid    (bcm_res_valid),
      .bcm_res_match    (bcm_res_match),
      .bcm_res_id       (bcm_res_id),
      .bcm_res_one_mm   (bcm_res_one_mm),
      .bcm_res_perr     (bcm_res_perr),
      .bcm_res_seq      (bcm_res_seq),
      .bcm_res_key      (bcm_res_key),
      .pair_res_valid   (pair_res_valid),
      .pair_res_ctx     (pair_res_ctx),
      .pair_res_profile (pair_res_profile),
      .pair_res_route   (pair_res_route),
      .pair_res_one_mm  (pair_res_one_mm),
      .pair_res_perr    (pair_res_perr),
      .pair_res_seq     (pair_res_seq),
      .pair_res_key     (pair_res_key),
      .pair_err_valid   (pair_err_valid),
      .pair_err_src     (pair_err_src),
      .pair_err_index   (pair_err_index),
      .pair_err_seq     (pair_err_seq),
      .pair_idle        (pair_idle),
      .pair_sweep_done  (pair_sweep_done)
  );

  // actions and rewrite
  mdk_act u_act (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .csr_rs_count      (csr_rs_count),
      .csr_rs_type       (csr_rs_type),
      .csr_rs_len        (csr_rs_len),
      .csr_prof_k        (csr_prof_k),
      .csr_prof_qmean    (csr_prof_qmean),
      .csr_prof_nocall   (csr_prof_nocall),
      .csr_prof_minlen   (csr_prof_minlen),
      .csr_prof_mask     (csr_prof_mask),
      .csr_prof_action   (csr_prof_action),
      .pair_res_valid    (pair_res_valid),
      .pair_res_ctx      (pair_res_ctx),
      .pair_res_profile  (pair_res_profile),
      .pair_res_route    (pair_res_route),
      .pair_res_one_mm   (pair_res_one_mm),
      .pair_res_perr     (pair_res_perr),
      .pair_res_seq      (pair_res_seq),
      .pair_res_key      (pair_res_key),
      .adp_res_valid     (adp_res_valid),
      .adp_res_len       (adp_res_len),
      .adp_res_trimmed   (adp_res_trimmed),
      .adp_res_perr      (adp_res_perr),
      .rbuf_hd_valid     (rbuf_hd_valid),
      .rbuf_hd_beats     (rbuf_hd_beats),
      .act_rd_start      (act_rd_start),
      .act_prs_k         (act_prs_k),
      .prs_rp_valid      (prs_rp_valid),
      .prs_rp_data       (prs_rp_data),
      .prs_rp_sop        (prs_rp_sop),
      .prs_rp_eop        (prs_rp_eop),
      .prs_rp_tag        (prs_rp_tag),
      .prs_st_valid      (prs_st_valid),
      .prs_st_qsum       (prs_st_qsum),
      .prs_st_nocall     (prs_st_nocall),
      .prs_st_umi        (prs_st_umi),
      .prs_st_perr       (prs_st_perr),
      .act_wb_we         (act_wb_we),
      .act_wb_addr       (act_wb_addr),
      .act_wb_data       (act_wb_data),
      .axw_wb_rptr       (axw_wb_rptr),
      .act_cmt_valid     (act_cmt_valid),
      .ctx_cmt_ready     (ctx_cmt_ready),
      .act_cmt_ctx       (act_cmt_ctx),
      .act_cmt_outcome   (act_cmt_outcome),
      .act_cmt_beats     (act_cmt_beats),
      .act_cmt_row       (act_cmt_row),
      .act_cmt_inc_pass  (act_cmt_inc_pass),
      .act_cmt_inc_fail  (act_cmt_inc_fail),
      .act_cmt_inc_one_mm(act_cmt_inc_one_mm),
      .act_cmt_inc_trim  (act_cmt_inc_trim),
      .act_cmt_q30       (act_cmt_q30),
      .act_cmt_yield     (act_cmt_yield),
      .act_cmt_ss_valid  (act_cmt_ss_valid),
      .act_cmt_ss_key    (act_cmt_ss_key),
      .act_cmt_seq       (act_cmt_seq),
      .act_err_valid     (act_err_valid),
      .act_err_src       (act_err_src),
      .act_err_index     (act_err_index),
      .act_err_seq       (act_err_seq),
      .act_idle          (act_idle)
  );

  // chunk contexts and prefetch
  mdk_ctx u_ctx (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .csr_run            (csr_run),
      .csr_chunk_size     (csr_chunk_size),
      .csr_free_base      (csr_free_base),
      .csr_free_log2      (csr_free_log2),
      .csr_free_prod      (csr_free_prod),
      .csr_cmd_flush      (csr_cmd_flush),
      .csr_cmd_resume     (csr_cmd_resume),
      .csr_scrub_tick     (csr_scrub_tick),
      .act_cmt_valid      (act_cmt_valid),
      .ctx_cmt_ready      (ctx_cmt_ready),
      .act_cmt_ctx        (act_cmt_ctx),
      .act_cmt_outcome    (act_cmt_outcome),
      .act_cmt_beats      (act_cmt_beats),
      .act_cmt_row        (act_cmt_row),
      .act_cmt_inc_pass   (act_cmt_inc_pass),
      .act_cmt_inc_fail   (act_cmt_inc_fail),
      .act_cmt_inc_one_mm (act_cmt_inc_one_mm),
      .act_cmt_inc_trim   (act_cmt_inc_trim),
      .act_cmt_q30        (act_cmt_q30),
      .act_cmt_yield      (act_cmt_yield),
      .act_cmt_ss_valid   (act_cmt_ss_valid),
      .act_cmt_ss_key     (act_cmt_ss_key),
      .act_cmt_seq        (act_cmt_seq),
      .ctx_cnt_valid      (ctx_cnt_valid),
      .ctx_cnt_ctx        (ctx_cnt_ctx),
      .ctx_cnt_inc_pass   (ctx_cnt_inc_pass),
      .ctx_cnt_inc_fail   (ctx_cnt_inc_fail),
      .ctx_cnt_inc_one_mm (ctx_cnt_inc_one_mm),
      .ctx_cnt_inc_trim   (ctx_cnt_inc_trim),
      .ctx_cnt_q30        (ctx_cnt_q30),
      .ctx_cnt_yield      (ctx_cnt_yield),
      .ctx_cnt_ss_valid   (ctx_cnt_ss_valid),
      .ctx_cnt_ss_key     (ctx_cnt_ss_key),
      .ctx_cnt_seq        (ctx_cnt_seq),
      .ctx_cnt_hold       (ctx_cnt_hold),
      .ctx_cnt_quar       (ctx_cnt_quar),
      .cnt_ctx_perr       (cnt_ctx_perr),
      .cnt_ctx_stall      (cnt_ctx_stall),
      .cnt_sweep_done     (cnt_sweep_done),
      .ctx_cmd_valid      (ctx_cmd_valid),
      .axw_cmd_ready      (axw_cmd_ready),
      .ctx_cmd_kind       (ctx_cmd_kind),
      .ctx_cmd_addr       (ctx_cmd_addr),
      .ctx_cmd_beats      (ctx_cmd_beats),
      .ctx_cmd_row        (ctx_cmd_row),
      .ctx_cmd_ctx        (ctx_cmd_ctx),
      .ctx_cmd_outcome    (ctx_cmd_outcome),
      .ctx_cmd_records    (ctx_cmd_records),
      .ctx_cmd_bytes      (ctx_cmd_bytes),
      .ctx_cmd_flags      (ctx_cmd_flags),
      .ctx_cmd_seq        (ctx_cmd_seq),
      .ctx_rd_valid       (ctx_rd_valid),
      .axw_rd_ready       (axw_rd_ready),
      .ctx_rd_addr        (ctx_rd_addr),
      .ctx_rd_len         (ctx_rd_len),
      .axw_rdat_valid     (axw_rdat_valid),
      .axw_rdat_data      (axw_rdat_data),
      .axw_rdat_last      (axw_rdat_last),
      .axw_rdat_err       (axw_rdat_err),
      .ctx_evt_valid      (ctx_evt_valid),
      .rng_ctx_evt_ready  (rng_ctx_evt_ready),
      .ctx_evt_entry      (ctx_evt_entry),
      .ctx_free_cons      (ctx_free_cons),
      .ctx_flush_busy     (ctx_flush_busy),
      .ctx_pf_stopped     (ctx_pf_stopped),
      .ctx_rec_delivered  (ctx_rec_delivered),
      .ctx_rec_dropped    (ctx_rec_dropped),
      .ctx_rec_quarantined(ctx_rec_quarantined),
      .ctx_err_valid      (ctx_err_valid),
      .ctx_err_src        (ctx_err_src),
      .ctx_err_index      (ctx_err_index),
      .ctx_err_seq        (ctx_err_seq),
      .ctx_idle           (ctx_idle),
      .ctx_quiet          (ctx_quiet),
      .ctx_sweep_done     (ctx_sweep_done)
  );

  // counters
  mdk_cnt u_cnt (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .csr_cmd_drain     (csr_cmd_drain),
      .csr_cmd_ss_clear  (csr_cmd_ss_clear),
      .csr_scrub_tick    (csr_scrub_tick),
      .csr_tbl_req       (csr_tbl_req),
      .csr_tbl_we        (csr_tbl_we),
      .csr_tbl_sel       (csr_tbl_sel),
      .csr_tbl_index     (csr_tbl_index),
      .cnt_tbl_ack       (cnt_tbl_ack),
      .cnt_tbl_rdata     (cnt_tbl_rdata),
      .cnt_tbl_perr      (cnt_tbl_perr),
      .ctx_cnt_valid     (ctx_cnt_valid),
      .ctx_cnt_ctx       (ctx_cnt_ctx),
      .ctx_cnt_inc_pass  (ctx_cnt_inc_pass),
      .ctx_cnt_inc_fail  (ctx_cnt_inc_fail),
      .ctx_cnt_inc_one_mm(ctx_cnt_inc_one_mm),
      .ctx_cnt_inc_trim  (ctx_cnt_inc_trim),
      .ctx_cnt_q30       (ctx_cnt_q30),
      .ctx_cnt_yield     (ctx_cnt_yield),
      .ctx_cnt_ss_valid  (ctx_cnt_ss_valid),
      .ctx_cnt_ss_key    (ctx_cnt_ss_key),
      .ctx_cnt_seq       (ctx_cnt_seq),
      .ctx_cnt_hold      (ctx_cnt_hold),
      .ctx_cnt_quar      (ctx_cnt_quar),
      .cnt_ctx_perr      (cnt_ctx_perr),
      .cnt_ctx_stall     (cnt_ctx_stall),
      .cnt_evt_valid     (cnt_evt_valid),
      .rng_cnt_evt_ready (rng_cnt_evt_ready),
      .cnt_evt_entry     (cnt_evt_entry),
      .cnt_drain_busy    (cnt_drain_busy),
      .cnt_err_valid     (cnt_err_valid),
      .cnt_err_src       (cnt_err_src),
      .cnt_err_index     (cnt_err_index),
      .cnt_err_seq       (cnt_err_seq),
      .cnt_idle          (cnt_idle),
      .cnt_sweep_done    (cnt_sweep_done)
  );

  // host memory manager
  mdk_axw u_axw (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wuser      (m_axi_wuser),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .csr_cmd_resume   (csr_cmd_resume),
      .csr_scrub_tick   (csr_scrub_tick),
      .csr_cpl_base     (csr_cpl_base),
      .csr_evt_base     (csr_evt_base),
      .act_wb_we        (act_wb_we),
      .act_wb_addr      (act_wb_addr),
      .act_wb_data      (act_wb_data),
      .axw_wb_rptr      (axw_wb_rptr),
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
      .ctx_rd_valid     (ctx_rd_valid),
      .axw_rd_ready     (axw_rd_ready),
      .ctx_rd_addr      (ctx_rd_addr),
      .ctx_rd_len       (ctx_rd_len),
      .axw_rdat_valid   (axw_rdat_valid),
      .axw_rdat_data    (axw_rdat_data),
      .axw_rdat_last    (axw_rdat_last),
      .axw_rdat_err     (axw_rdat_err),
      .rng_wr_valid     (rng_wr_valid),
      .axw_rwr_ready    (axw_rwr_ready),
      .rng_wr_ring      (rng_wr_ring),
      .rng_wr_addr      (rng_wr_addr),
      .rng_wr_data      (rng_wr_data),
      .rng_wr_strb      (rng_wr_strb),
      .axw_rwr_done     (axw_rwr_done),
      .axw_rwr_done_ring(axw_rwr_done_ring),
      .axw_rwr_done_err (axw_rwr_done_err),
      .axw_ring_busy    (axw_ring_busy),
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
      .axw_stopped      (axw_stopped),
      .axw_write_error  (axw_write_error),
      .axw_read_error   (axw_read_error),
      .axw_werr_addr    (axw_werr_addr),
      .axw_err_valid    (axw_err_valid),
      .axw_err_src      (axw_err_src),
      .axw_err_index    (axw_err_index),
      .axw_err_seq      (axw_err_seq),
      .axw_err_lost     (axw_err_lost),
      .axw_idle         (axw_idle)
  );

  // rings and interrupt
  mdk_rng u_rng (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .csr_cpl_base      (csr_cpl_base),
      .csr_cpl_log2      (csr_cpl_log2),
      .csr_cpl_cons      (csr_cpl_cons),
      .csr_cpl_restart   (csr_cpl_restart),
      .csr_evt_base      (csr_evt_base),
      .csr_evt_log2      (csr_evt_log2),
      .csr_evt_cons      (csr_evt_cons),
      .csr_evt_restart   (csr_evt_restart),
      .csr_irq_enable    (csr_irq_enable),
      .csr_irq_clear     (csr_irq_clear),
      .csr_irq_count     (csr_irq_count),
      .csr_irq_timeout   (csr_irq_timeout),
      .csr_errlog_pending(csr_errlog_pending),
      .ing_rec_malformed (ing_rec_malformed),
      .axw_write_error   (axw_write_error),
      .axw_read_error    (axw_read_error),
      .axw_cpl_valid     (axw_cpl_valid),
      .rng_cpl_ready     (rng_cpl_ready),
      .axw_cpl_ctx       (axw_cpl_ctx),
      .axw_cpl_addr      (axw_cpl_addr),
      .axw_cpl_records   (axw_cpl_records),
      .axw_cpl_bytes     (axw_cpl_bytes),
      .axw_cpl_flags     (axw_cpl_flags),
      .cnt_evt_valid     (cnt_evt_valid),
      .rng_cnt_evt_ready (rng_cnt_evt_ready),
      .cnt_evt_entry     (cnt_evt_entry),
      .ctx_evt_valid     (ctx_evt_valid),
      .rng_ctx_evt_ready (rng_ctx_evt_ready),
      .ctx_evt_entry     (ctx_evt_entry),
      .axw_evt_valid     (axw_evt_valid),
      .rng_axw_evt_ready (rng_axw_evt_ready),
      .axw_evt_entry     (axw_evt_entry),
      .rng_wr_valid      (rng_wr_valid),
      .axw_rwr_ready     (axw_rwr_ready),
      .rng_wr_ring       (rng_wr_ring),
      .rng_wr_addr       (rng_wr_addr),
      .rng_wr_data       (rng_wr_data),
      .rng_wr_strb       (rng_wr_strb),
      .axw_rwr_done      (axw_rwr_done),
      .axw_rwr_done_ring (axw_rwr_done_ring),
      .axw_rwr_done_err  (axw_rwr_done_err),
      .axw_ring_busy     (axw_ring_busy),
      .rng_cpl_prod      (rng_cpl_prod),
      .rng_evt_prod      (rng_evt_prod),
      .rng_irq_status    (rng_irq_status),
      .rng_idle          (rng_idle),
      .irq               (irq),
      .rng_err_valid     (rng_err_valid),
      .rng_err_row       (rng_err_row)
  );

  // registers
  mdk_csr u_csr (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .csr_run            (csr_run),
      .csr_sweeps_done    (csr_sweeps_done),
      .csr_rs_count       (csr_rs_count),
      .csr_rs_type        (csr_rs_type),
      .csr_rs_len         (csr_rs_len),
      .csr_rs_bases       (csr_rs_bases),
      .csr_prof_k         (csr_prof_k),
      .csr_prof_qmean     (csr_prof_qmean),
      .csr_prof_nocall    (csr_prof_nocall),
      .csr_prof_minlen    (csr_prof_minlen),
      .csr_prof_mask      (csr_prof_mask),
      .csr_prof_action    (csr_prof_action),
      .csr_undet_profile  (csr_undet_profile),
      .csr_adp_bases      (csr_adp_bases),
      .csr_adp_len        (csr_adp_len),
      .csr_adp_minov      (csr_adp_minov),
      .csr_adp_rate       (csr_adp_rate),
      .csr_adp_sel        (csr_adp_sel),
      .csr_chunk_size     (csr_chunk_size),
      .csr_cpl_base       (csr_cpl_base),
      .csr_cpl_log2       (csr_cpl_log2),
      .csr_cpl_cons       (csr_cpl_cons),
      .csr_cpl_restart    (csr_cpl_restart),
      .csr_evt_base       (csr_evt_base),
      .csr_evt_log2       (csr_evt_log2),
      .csr_evt_cons       (csr_evt_cons),
      .csr_evt_restart    (csr_evt_restart),
      .csr_free_base      (csr_free_base),
      .csr_free_log2      (csr_free_log2),
      .csr_free_prod      (csr_free_prod),
      .csr_cmd_drain      (csr_cmd_drain),
      .csr_cmd_flush      (csr_cmd_flush),
      .csr_cmd_resume     (csr_cmd_resume),
      .csr_cmd_ss_clear   (csr_cmd_ss_clear),
      .csr_irq_enable     (csr_irq_enable),
      .csr_irq_clear      (csr_irq_clear),
      .csr_irq_count      (csr_irq_count),
      .csr_irq_timeout    (csr_irq_timeout),
      .csr_scrub_tick     (csr_scrub_tick),
      .csr_errlog_pending (csr_errlog_pending),
      .csr_tbl_req        (csr_tbl_req),
      .csr_tbl_we         (csr_tbl_we),
      .csr_tbl_sel        (csr_tbl_sel),
      .csr_tbl_index      (csr_tbl_index),
      .csr_tbl_wdata      (csr_tbl_wdata),
      .bcm_tbl_ack        (bcm_tbl_ack),
      .bcm_tbl_rdata      (bcm_tbl_rdata),
      .bcm_tbl_perr       (bcm_tbl_perr),
      .pair_tbl_ack       (pair_tbl_ack),
      .pair_tbl_rdata     (pair_tbl_rdata),
      .pair_tbl_perr      (pair_tbl_perr),
      .cnt_tbl_ack        (cnt_tbl_ack),
      .cnt_tbl_rdata      (cnt_tbl_rdata),
      .cnt_tbl_perr       (cnt_tbl_perr),
      .bcm_sweep_done     (bcm_sweep_done),
      .pair_sweep_done    (pair_sweep_done),
      .ctx_sweep_done     (ctx_sweep_done),
      .cnt_sweep_done     (cnt_sweep_done),
      .ing_idle           (ing_idle),
      .rbuf_idle          (rbuf_idle),
      .prs_idle           (prs_idle),
      .adp_idle           (adp_idle),
      .bcm_idle           (bcm_idle),
      .pair_idle          (pair_idle),
      .act_idle           (act_idle),
      .ctx_idle           (ctx_idle),
      .cnt_idle           (cnt_idle),
      .ctx_quiet          (ctx_quiet),
      .ctx_evt_valid      (ctx_evt_valid),
      .axw_idle           (axw_idle),
      .rng_idle           (rng_idle),
      .ctx_flush_busy     (ctx_flush_busy),
      .ctx_pf_stopped     (ctx_pf_stopped),
      .cnt_drain_busy     (cnt_drain_busy),
      .axw_stopped        (axw_stopped),
      .axw_werr_addr      (axw_werr_addr),
      .ctx_free_cons      (ctx_free_cons),
      .rng_cpl_prod       (rng_cpl_prod),
      .rng_evt_prod       (rng_evt_prod),
      .rng_irq_status     (rng_irq_status),
      .ing_rec_in         (ing_rec_in),
      .ing_rec_malformed  (ing_rec_malformed),
      .ctx_rec_delivered  (ctx_rec_delivered),
      .ctx_rec_dropped    (ctx_rec_dropped),
      .ctx_rec_quarantined(ctx_rec_quarantined),
      .rbuf_err_valid     (rbuf_err_valid),
      .rbuf_err_src       (rbuf_err_src),
      .rbuf_err_index     (rbuf_err_index),
      .rbuf_err_seq       (rbuf_err_seq),
      .prs_err_valid      (prs_err_valid),
      .prs_err_src        (prs_err_src),
      .prs_err_index      (prs_err_index),
      .prs_err_seq        (prs_err_seq),
      .adp_err_valid      (adp_err_valid),
      .adp_err_src        (adp_err_src),
      .adp_err_index      (adp_err_index),
      .adp_err_seq        (adp_err_seq),
      .bcm_err_valid      (bcm_err_valid),
      .bcm_err_src        (bcm_err_src),
      .bcm_err_index      (bcm_err_index),
      .bcm_err_seq        (bcm_err_seq),
      .bcm_err_dropped    (bcm_err_dropped),
      .pair_err_valid     (pair_err_valid),
      .pair_err_src       (pair_err_src),
      .pair_err_index     (pair_err_index),
      .pair_err_seq       (pair_err_seq),
      .act_err_valid      (act_err_valid),
      .act_err_src        (act_err_src),
      .act_err_index      (act_err_index),
      .act_err_seq        (act_err_seq),
      .ctx_err_valid      (ctx_err_valid),
      .ctx_err_src        (ctx_err_src),
      .ctx_err_index      (ctx_err_index),
      .ctx_err_seq        (ctx_err_seq),
      .cnt_err_valid      (cnt_err_valid),
      .cnt_err_src        (cnt_err_src),
      .cnt_err_index      (cnt_err_index),
      .cnt_err_seq        (cnt_err_seq),
      .axw_err_valid      (axw_err_valid),
      .axw_err_src        (axw_err_src),
      .axw_err_index      (axw_err_index),
      .axw_err_seq        (axw_err_seq),
      .axw_err_lost       (axw_err_lost),
      .rng_err_valid      (rng_err_valid),
      .rng_err_src        (MDK_ERR_RING_ENTRY),
      .rng_err_index      ({{(MDK_ERR_INDEX_W - RNG_ROW_W) {1'b0}}, rng_err_row}),
      .rng_err_seq        ({MDK_SEQ_W{1'b0}})
  );

endmodule
