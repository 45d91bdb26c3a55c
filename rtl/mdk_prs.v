module mdk_prs (
    clk,
    rst_n,
    csr_rs_count,
    csr_rs_type,
    csr_rs_len,
    ing_beat_valid,
    ing_beat_data,
    ing_beat_sop,
    ing_beat_eop,
    ing_beat_num,
    ing_rec_abort,
    ing_rec_seq,
    prs_idx_valid,
    prs_idx_half,
    prs_idx_no_call,
    prs_idx_seq,
    prs_idx_perr,
    prs_adp_valid,
    prs_adp_data,
    prs_adp_sop,
    prs_adp_eop,
    prs_adp_abort,
    prs_adp_pos0,
    rbuf_rd_valid,
    rbuf_rd_data,
    rbuf_rd_sop,
    rbuf_rd_eop,
    rbuf_rd_num,
    act_prs_k,
    prs_rp_valid,
    prs_rp_data,
    prs_rp_sop,
    prs_rp_eop,
    prs_rp_tag,
    prs_st_valid,
    prs_st_qsum,
    prs_st_nocall,
    prs_st_umi,
    prs_st_perr,
    prs_err_valid,
    prs_err_src,
    prs_err_index,
    prs_err_seq,
    prs_idle
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"

  localparam integer RS_TYPE_W = MDK_SEGS * MDK_SEG_TYPE_W;
  localparam integer RS_LEN_W = MDK_SEGS * MDK_SEG_LEN_W;
  localparam integer HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam integer HALVES_NO_CALL_W = MDK_BC_TABLES * MDK_HALF_MAX;
  localparam integer POS0_W = MDK_POS_W + 1;
  localparam integer TAGS_W = MDK_LANES * MDK_TAG_W;
  localparam integer UMI_W = MDK_UMI_MAX * MDK_LANE_W;
  localparam integer START_W = MDK_POS_W + 1;
  localparam integer BOUNDS = MDK_SEGS + 1;
  localparam integer READS = 2;
  localparam integer LANE_SEL_W = 5;
  localparam integer BEAT_SEL_W = START_W - LANE_SEL_W + 1;
  localparam integer OFFSET_W = START_W;
  localparam integer HALF_LEN_W = 3;

  input wire clk;
  input wire rst_n;

  // read structure
  input wire [3:0] csr_rs_count;
  input wire [RS_TYPE_W-1:0] csr_rs_type;
  input wire [RS_LEN_W-1:0] csr_rs_len;

  // ingress beats
  input wire ing_beat_valid;
  input wire [MDK_BEAT_W-1:0] ing_beat_data;
  input wire ing_beat_sop;
  input wire ing_beat_eop;
  input wire [MDK_BEAT_NUM_W-1:0] ing_beat_num;
  input wire ing_rec_abort;
  input wire [MDK_SEQ_W-1:0] ing_rec_seq;

  // index halves
  output wire prs_idx_valid;
  output wire [HALVES_W-1:0] prs_idx_half;
  output wire [HALVES_NO_CALL_W-1:0] prs_idx_no_call;
  output wire [MDK_SEQ_W-1:0] prs_idx_seq;
  output wire prs_idx_perr;

  // beats to the adapter finder
  output wire prs_adp_valid;
  output wire [MDK_BEAT_W-1:0] prs_adp_data;
  output wire prs_adp_sop;
  output wire prs_adp_eop;
  output wire prs_adp_abort;
  output wire [READS*POS0_W-1:0] prs_adp_pos0;

  // read pass
  input wire rbuf_rd_valid;
  input wire [MDK_BEAT_W-1:0] rbuf_rd_data;
  input wire rbuf_rd_sop;
  input wire rbuf_rd_eop;
  input wire [MDK_BEAT_NUM_W-1:0] rbuf_rd_num;
  input wire [MDK_K_W-1:0] act_prs_k;
  output wire prs_rp_valid;
  output wire [MDK_BEAT_W-1:0] prs_rp_data;
  output wire prs_rp_sop;
  output wire prs_rp_eop;
  output wire [TAGS_W-1:0] prs_rp_tag;
  output wire prs_st_valid;
  output wire [READS*MDK_QSUM_W-1:0] prs_st_qsum;
  output wire [READS*MDK_NOCALL_W-1:0] prs_st_nocall;
  output wire [UMI_W-1:0] prs_st_umi;
  output wire prs_st_perr;

  // errors and status
  output wire prs_err_valid;
  output wire [MDK_ERR_SRC_W-1:0] prs_err_src;
  output wire [MDK_ERR_INDEX_W-1:0] prs_err_index;
  output wire [MDK_SEQ_W-1:0] prs_err_seq;
  output wire prs_idle;

  wire [     BOUNDS*START_W-1:0] prs_cfg_segment_start;
  wire [ MDK_SEGS*MDK_TAG_W-1:0] prs_cfg_segment_tag;
  wire [     READS*OFFSET_W-1:0] prs_cfg_template_offset;
  wire [   READS*LANE_SEL_W-1:0] prs_cfg_idx_rotation;
  wire [   READS*LANE_SEL_W-1:0] prs_cfg_idx_rotation_n;
  wire [   READS*BEAT_SEL_W-1:0] prs_cfg_idx_beat;
  wire [READS*MDK_INDEX_MAX-1:0] prs_cfg_idx_wrap;
  wire [READS*MDK_INDEX_MAX-1:0] prs_cfg_idx_used;
  wire [   READS*HALF_LEN_W-1:0] prs_cfg_idx_half_a;
  wire [   READS*HALF_LEN_W-1:0] prs_cfg_idx_half_b;
  wire [   READS*LANE_SEL_W-1:0] prs_cfg_umi_rotation;
  wire [   READS*LANE_SEL_W-1:0] prs_cfg_umi_rotation_n;
  wire [   READS*BEAT_SEL_W-1:0] prs_cfg_umi_beat;
  wire [  READS*MDK_UMI_MAX-1:0] prs_cfg_umi_src;
  wire [        MDK_UMI_MAX-1:0] prs_cfg_umi_wrap;
  wire                           prs_ing_busy;
  wire                           prs_rp_busy;

  // read structure
  mdk_prs_cfg u_cfg (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .csr_rs_count           (csr_rs_count),
      .csr_rs_type            (csr_rs_type),
      .csr_rs_len             (csr_rs_len),
      .prs_cfg_segment_start  (prs_cfg_segment_start),
      .prs_cfg_segment_tag    (prs_cfg_segment_tag),
      .prs_cfg_template_offset(prs_cfg_template_offset),
      .prs_cfg_idx_rotation   (prs_cfg_idx_rotation),
      .prs_cfg_idx_rotation_n (prs_cfg_idx_rotation_n),
      .prs_cfg_idx_beat       (prs_cfg_idx_beat),
      .prs_cfg_idx_wrap       (prs_cfg_idx_wrap),
      .prs_cfg_idx_used       (prs_cfg_idx_used),
      .prs_cfg_idx_half_a     (prs_cfg_idx_half_a),
      .prs_cfg_idx_half_b     (prs_cfg_idx_half_b),
      .prs_cfg_umi_rotation   (prs_cfg_umi_rotation),
      .prs_cfg_umi_rotation_n (prs_cfg_umi_rotation_n),
      .prs_cfg_umi_beat       (prs_cfg_umi_beat),
      .prs_cfg_umi_src        (prs_cfg_umi_src),
      .prs_cfg_umi_wrap       (prs_cfg_umi_wrap)
  );

  // ingress side
  mdk_prs_ing u_ing (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .prs_cfg_template_offset(prs_cfg_template_offset),
      .prs_cfg_idx_rotation   (prs_cfg_idx_rotation),
      .prs_cfg_idx_rotation_n (prs_cfg_idx_rotation_n),
      .prs_cfg_idx_beat       (prs_cfg_idx_beat),
      .prs_cfg_idx_wrap       (prs_cfg_idx_wrap),
      .prs_cfg_idx_used       (prs_cfg_idx_used),
      .prs_cfg_idx_half_a     (prs_cfg_idx_half_a),
      .prs_cfg_idx_half_b     (prs_cfg_idx_half_b),
      .ing_beat_valid         (ing_beat_valid),
      .ing_beat_data          (ing_beat_data),
      .ing_beat_sop           (ing_beat_sop),
      .ing_beat_eop           (ing_beat_eop),
      .ing_beat_num           (ing_beat_num),
      .ing_rec_abort          (ing_rec_abort),
      .ing_rec_seq            (ing_rec_seq),
      .prs_idx_valid          (prs_idx_valid),
      .prs_idx_half           (prs_idx_half),
      .prs_idx_no_call        (prs_idx_no_call),
      .prs_idx_seq            (prs_idx_seq),
      .prs_idx_perr           (prs_idx_perr),
      .prs_adp_valid          (prs_adp_valid),
      .prs_adp_data           (prs_adp_data),
      .prs_adp_sop            (prs_adp_sop),
      .prs_adp_eop            (prs_adp_eop),
      .prs_adp_abort          (prs_adp_abort),
      .prs_adp_pos0           (prs_adp_pos0),
      .prs_err_valid          (prs_err_valid),
      .prs_err_index          (prs_err_index),
      .prs_err_seq            (prs_err_seq),
      .prs_ing_busy           (prs_ing_busy)
  );

  // read pass side
  mdk_prs_rp u_rp (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .prs_cfg_segment_start  (prs_cfg_segment_start),
      .prs_cfg_segment_tag    (prs_cfg_segment_tag),
      .prs_cfg_template_offset(prs_cfg_template_offset),
      .prs_cfg_umi_rotation   (prs_cfg_umi_rotation),
      .prs_cfg_umi_rotation_n (prs_cfg_umi_rotation_n),
      .prs_cfg_umi_beat       (prs_cfg_umi_beat),
      .prs_cfg_umi_src        (prs_cfg_umi_src),
      .prs_cfg_umi_wrap       (prs_cfg_umi_wrap),
      .rbuf_rd_valid          (rbuf_rd_valid),
      .rbuf_rd_data           (rbuf_rd_data),
      .rbuf_rd_sop            (rbuf_rd_sop),
      .rbuf_rd_eop            (rbuf_rd_eop),
      .rbuf_rd_num            (rbuf_rd_num),
      .act_prs_k              (act_prs_k),
      .prs_rp_valid           (prs_rp_valid),
      .prs_rp_data            (prs_rp_data),
      .prs_rp_sop             (prs_rp_sop),
      .prs_rp_eop             (prs_rp_eop),
      .prs_rp_tag             (prs_rp_tag),
      .prs_st_valid           (prs_st_valid),
      .prs_st_qsum            (prs_st_qsum),
      .prs_st_nocall          (prs_st_nocall),
      .prs_st_umi             (prs_st_umi),
      .prs_st_perr            (prs_st_perr),
      .prs_rp_busy            (prs_rp_busy)
  );

  assign prs_err_src = MDK_ERR_PRS;
  assign prs_idle = !prs_ing_busy && !prs_rp_busy;

endmodule
