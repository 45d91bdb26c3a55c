module mdk_csr_cfg (
    clk,
    rst_n,
    csr_wr_strobe,
    csr_wr_offset,
    csr_w_data,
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
    csr_chunk_size
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"

  `include "mdk_csr_map.vh"

  input wire clk;
  input wire rst_n;

  // accepted writes
  input wire [WR_W-1:0] csr_wr_strobe;
  input wire [WORD_OFF_W-1:0] csr_wr_offset;
  input wire [DATA_W-1:0] csr_w_data;

  // read structure
  output reg [RS_COUNT_W-1:0] csr_rs_count;
  output wire [RS_TYPE_W-1:0] csr_rs_type;
  output wire [RS_LEN_W-1:0] csr_rs_len;
  output reg [MDK_POS_W-1:0] csr_rs_bases;

  // profiles
  output wire [MDK_PROFILES*MDK_K_W-1:0] csr_prof_k;
  output wire [MDK_PROFILES*MDK_QUAL_W-1:0] csr_prof_qmean;
  output wire [MDK_PROFILES*MDK_NOCALL_W-1:0] csr_prof_nocall;
  output wire [MDK_PROFILES*MDK_POS_W-1:0] csr_prof_minlen;
  output wire [MDK_PROFILES-1:0] csr_prof_mask;
  output wire [MDK_PROFILES*MDK_ACTION_W-1:0] csr_prof_action;
  output reg [MDK_PROFILE_W-1:0] csr_undet_profile;

  // adapters
  output wire [MDK_ADAPTERS*ADP_BASES_W-1:0] csr_adp_bases;
  output wire [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_len;
  output wire [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_minov;
  output wire [MDK_ADAPTERS*MDK_ADP_RATE_W-1:0] csr_adp_rate;
  output reg [MDK_ADAPTERS-1:0] csr_adp_sel;

  // chunks
  output reg [MDK_CHUNK_SIZE_W-1:0] csr_chunk_size;

  wire [SEG_IDX_W-1:0] cfg_seg;
  wire [PROF_IDX_W-1:0] cfg_prof;
  wire cfg_prof_word;
  wire [ADP_IDX_W-1:0] cfg_adp;
  wire [ADP_WORD_W-1:0] cfg_adp_word;
  reg [MDK_POS_W-1:0] cfg_bases_sum;
  integer seg_sum;

  assign cfg_seg       = csr_wr_offset[SEG_IDX_W-1:0];
  assign cfg_prof      = csr_wr_offset[1+:PROF_IDX_W];
  assign cfg_prof_word = csr_wr_offset[0];
  assign cfg_adp       = csr_wr_offset[2+:ADP_IDX_W];
  assign cfg_adp_word  = csr_wr_offset[0+:ADP_WORD_W];

  // narrow registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rs_count      <= {RS_COUNT_W{1'b0}};
      csr_undet_profile <= {MDK_PROFILE_W{1'b0}};
      csr_adp_sel       <= {MDK_ADAPTERS{1'b0}};
      csr_chunk_size    <= {MDK_CHUNK_SIZE_W{1'b0}};
    end else begin
      if (csr_wr_strobe[WR_RS_COUNT]) csr_rs_count <= csr_w_data[RS_COUNT_W-1:0];
      if (csr_wr_strobe[WR_UNDET]) csr_undet_profile <= csr_w_data[MDK_PROFILE_W-1:0];
      if (csr_wr_strobe[WR_ADP_SEL]) csr_adp_sel <= csr_w_data[MDK_ADAPTERS-1:0];
      if (csr_wr_strobe[WR_CHUNK]) csr_chunk_size <= csr_w_data[MDK_CHUNK_SIZE_W-1:0];
    end
  end

  // read structure segments
  genvar seg;
  generate
    for (seg = 0; seg < MDK_SEGS; seg = seg + 1) begin : g_seg
      wire [SEG_W-1:0] seg_q;

      mdk_greg #(
          .WIDTH(SEG_W)
      ) u_seg (
          .clk(clk),
          .rst_n(rst_n),
          .reg_en(csr_wr_strobe[WR_RS_SEG] && cfg_seg == seg[SEG_IDX_W-1:0]),
          .reg_d({
            csr_w_data[MDK_RSF_TYPE+:MDK_SEG_TYPE_W], csr_w_data[MDK_RSF_LEN+:MDK_SEG_LEN_W]
          }),
          .reg_q(seg_q)
      );

      assign csr_rs_len[MDK_SEG_LEN_W*seg+:MDK_SEG_LEN_W]    = seg_q[MDK_SEG_LEN_W-1:0];
      assign csr_rs_type[MDK_SEG_TYPE_W*seg+:MDK_SEG_TYPE_W] = seg_q[SEG_W-1:MDK_SEG_LEN_W];
    end
  endgenerate

  // total bases of the read structure
  always @* begin
    cfg_bases_sum = {MDK_POS_W{1'b0}};
    for (seg_sum = 0; seg_sum < MDK_SEGS; seg_sum = seg_sum + 1) begin
      if (seg_sum < csr_rs_count)
        cfg_bases_sum = cfg_bases_sum + csr_rs_len[MDK_SEG_LEN_W*seg_sum+:MDK_SEG_LEN_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) csr_rs_bases <= {MDK_POS_W{1'b0}};
    else csr_rs_bases <= cfg_bases_sum;
  end

  // profiles, two words each
  genvar prof;
  generate
    for (prof = 0; prof < MDK_PROFILES; prof = prof + 1) begin : g_prof
      wire prof_hit = csr_wr_strobe[WR_PROFILE] && cfg_prof == prof[PROF_IDX_W-1:0];
      wire [PROF_W0_W-1:0] word0_q;
      wire [PROF_W1_W-1:0] word1_q;

      mdk_greg #(
          .WIDTH(PROF_W0_W)
      ) u_word0 (
          .clk(clk),
          .rst_n(rst_n),
          .reg_en(prof_hit && !cfg_prof_word),
          .reg_d({
            csr_w_data[MDK_PF0_NOCALL+:MDK_NOCALL_W],
            csr_w_data[MDK_PF0_QMEAN+:MDK_QUAL_W],
            csr_w_data[MDK_PF0_K+:MDK_K_W]
          }),
          .reg_q(word0_q)
      );

      mdk_greg #(
          .WIDTH(PROF_W1_W)
      ) u_word1 (
          .clk(clk),
          .rst_n(rst_n),
          .reg_en(prof_hit && cfg_prof_word),
          .reg_d({
            csr_w_data[MDK_PF1_ACTION+:MDK_ACTION_W],
            csr_w_data[MDK_PF1_MASK],
            csr_w_data[MDK_PF1_MINLEN+:MDK_POS_W]
          }),
          .reg_q(word1_q)
      );

      assign {
        csr_prof_nocall[MDK_NOCALL_W*prof+:MDK_NOCALL_W],
        csr_prof_qmean[MDK_QUAL_W*prof+:MDK_QUAL_W],
        csr_prof_k[MDK_K_W*prof+:MDK_K_W]
      } = word0_q;
      assign {
        csr_prof_action[MDK_ACTION_W*prof+:MDK_ACTION_W],
        csr_prof_mask[prof],
        csr_prof_minlen[MDK_POS_W*prof+:MDK_POS_W]
      } = word1_q;
    end
  endgenerate

  // adapters, three words each
  genvar adp;
  generate
    for (adp = 0; adp < MDK_ADAPTERS; adp = adp + 1) begin : g_adp
      wire adp_hit = csr_wr_strobe[WR_ADAPTER] && cfg_adp == adp[ADP_IDX_W-1:0];
      wire [DATA_W-1:0] word0_q;
      wire [ADP_WORD1_W-1:0] word1_q;
      wire [ADP_W2_W-1:0] word2_q;

      mdk_greg #(
          .WIDTH(DATA_W)
      ) u_word0 (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(adp_hit && cfg_adp_word == 2'd0),
          .reg_d (csr_w_data),
          .reg_q (word0_q)
      );

      mdk_greg #(
          .WIDTH(ADP_WORD1_W)
      ) u_word1 (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(adp_hit && cfg_adp_word == 2'd1),
          .reg_d (csr_w_data[ADP_WORD1_W-1:0]),
          .reg_q (word1_q)
      );

      mdk_greg #(
          .WIDTH(ADP_W2_W)
      ) u_word2 (
          .clk(clk),
          .rst_n(rst_n),
          .reg_en(adp_hit && cfg_adp_word == 2'd2),
          .reg_d({
            csr_w_data[MDK_AD2_RATE+:MDK_ADP_RATE_W],
            csr_w_data[MDK_AD2_MINOV+:MDK_ADP_LEN_W],
            csr_w_data[MDK_AD2_LEN+:MDK_ADP_LEN_W]
          }),
          .reg_q(word2_q)
      );

      assign csr_adp_bases[ADP_BASES_W*adp+:ADP_BASES_W] = {word1_q, word0_q};
      assign {
        csr_adp_rate[MDK_ADP_RATE_W*adp+:MDK_ADP_RATE_W],
        csr_adp_minov[MDK_ADP_LEN_W*adp+:MDK_ADP_LEN_W],
        csr_adp_len[MDK_ADP_LEN_W*adp+:MDK_ADP_LEN_W]
      } = word2_q;
    end
  endgenerate

endmodule
