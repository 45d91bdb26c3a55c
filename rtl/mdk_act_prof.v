module mdk_act_prof (
    clk,
    rst_n,
    csr_rs_count,
    csr_rs_type,
    csr_rs_len,
    csr_prof_k,
    csr_prof_qmean,
    csr_prof_nocall,
    csr_prof_minlen,
    csr_prof_mask,
    csr_prof_action,
    head_profile,
    head_len,
    head_trimmed,
    head_pair_perr,
    head_adp_perr,
    st_profile,
    st_quar,
    prs_st_qsum,
    prs_st_nocall,
    cfg_start0,
    cfg_start1,
    head_k,
    head_mask,
    head_action,
    head_quar,
    head_trim0,
    head_trim1,
    head_trimmed_any,
    head_len_fail,
    st_qual_fail,
    st_nocall_fail
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"

  localparam integer RS_COUNT_W = MDK_SEG_IDX_W + 1;
  localparam integer RS_TYPE_W = MDK_SEGS * MDK_SEG_TYPE_W;
  localparam integer RS_LEN_W = MDK_SEGS * MDK_SEG_LEN_W;
  localparam integer READS = 2;
  localparam integer NEED_W = MDK_QUAL_W + MDK_K_W;

  input wire clk;
  input wire rst_n;

  // configuration
  input wire [RS_COUNT_W-1:0] csr_rs_count;
  input wire [RS_TYPE_W-1:0] csr_rs_type;
  input wire [RS_LEN_W-1:0] csr_rs_len;
  input wire [MDK_PROFILES*MDK_K_W-1:0] csr_prof_k;
  input wire [MDK_PROFILES*MDK_QUAL_W-1:0] csr_prof_qmean;
  input wire [MDK_PROFILES*MDK_NOCALL_W-1:0] csr_prof_nocall;
  input wire [MDK_PROFILES*MDK_POS_W-1:0] csr_prof_minlen;
  input wire [MDK_PROFILES-1:0] csr_prof_mask;
  input wire [MDK_PROFILES*MDK_ACTION_W-1:0] csr_prof_action;

  // head record at start
  input wire [MDK_PROFILE_W-1:0] head_profile;
  input wire [READS*MDK_POS_W-1:0] head_len;
  input wire [READS-1:0] head_trimmed;
  input wire head_pair_perr;
  input wire head_adp_perr;

  // record whose statistics arrive
  input wire [MDK_PROFILE_W-1:0] st_profile;
  input wire st_quar;
  input wire [READS*MDK_QSUM_W-1:0] prs_st_qsum;
  input wire [READS*MDK_NOCALL_W-1:0] prs_st_nocall;

  // template positions
  output reg [MDK_POS_W-1:0] cfg_start0;
  output reg [MDK_POS_W-1:0] cfg_start1;

  // start decisions
  output wire [MDK_K_W-1:0] head_k;
  output wire head_mask;
  output wire [MDK_ACTION_W-1:0] head_action;
  output wire head_quar;
  output wire [MDK_POS_W-1:0] head_trim0;
  output wire [MDK_POS_W-1:0] head_trim1;
  output wire head_trimmed_any;
  output wire head_len_fail;

  // statistics decisions
  output wire st_qual_fail;
  output wire st_nocall_fail;

  // template reads of the read structure
  reg     [        READS-1:0] cfg_present;
  reg     [    MDK_POS_W-1:0] cfg_len0;
  reg     [    MDK_POS_W-1:0] cfg_len1;
  reg     [        READS-1:0] rs_present;
  reg     [    MDK_POS_W-1:0] rs_len0;
  reg     [    MDK_POS_W-1:0] rs_len1;
  reg     [    MDK_POS_W-1:0] rs_start0;
  reg     [    MDK_POS_W-1:0] rs_start1;
  reg     [    MDK_POS_W-1:0] rs_offset;
  reg     [MDK_SEG_LEN_W-1:0] seg_len;
  reg     [              1:0] templates_seen;
  reg                         seg_template;
  reg                         seg_first;
  reg                         seg_second;
  integer                     seg;

  always @* begin
    rs_present     = {READS{1'b0}};
    rs_len0        = {MDK_POS_W{1'b0}};
    rs_len1        = {MDK_POS_W{1'b0}};
    rs_start0      = {MDK_POS_W{1'b0}};
    rs_start1      = {MDK_POS_W{1'b0}};
    rs_offset      = {MDK_POS_W{1'b0}};
    templates_seen = 2'd0;
    for (seg = 0; seg < MDK_SEGS; seg = seg + 1) begin
      seg_len = csr_rs_len[seg*MDK_SEG_LEN_W+:MDK_SEG_LEN_W];
      seg_template = (seg < csr_rs_count) &&
          (csr_rs_type[seg*MDK_SEG_TYPE_W+:MDK_SEG_TYPE_W] == MDK_SEG_TEMPLATE);
      seg_first = seg_template && (templates_seen == 2'd0);
      seg_second = seg_template && (templates_seen == 2'd1);
      rs_present = rs_present | {seg_second, seg_first};
      rs_len0 = rs_len0 | (seg_len & {MDK_POS_W{seg_first}});
      rs_len1 = rs_len1 | (seg_len & {MDK_POS_W{seg_second}});
      rs_start0 = rs_start0 | (rs_offset & {MDK_POS_W{seg_first}});
      rs_start1 = rs_start1 | (rs_offset & {MDK_POS_W{seg_second}});
      if (seg_first || seg_second) templates_seen = templates_seen + 2'd1;
      rs_offset = rs_offset + seg_len;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_present <= {READS{1'b0}};
      cfg_len0    <= {MDK_POS_W{1'b0}};
      cfg_len1    <= {MDK_POS_W{1'b0}};
      cfg_start0  <= {MDK_POS_W{1'b0}};
      cfg_start1  <= {MDK_POS_W{1'b0}};
    end else begin
      cfg_present <= rs_present;
      cfg_len0    <= rs_len0;
      cfg_len1    <= rs_len1;
      cfg_start0  <= rs_start0;
      cfg_start1  <= rs_start1;
    end
  end

  // profile settings through one-hot selects
  localparam integer HEAD_SET_W = MDK_K_W + MDK_POS_W + 1 + MDK_ACTION_W;
  localparam integer ST_SET_W = MDK_K_W + MDK_QUAL_W + MDK_NOCALL_W;

  reg     [HEAD_SET_W-1:0] head_settings;
  reg     [  ST_SET_W-1:0] st_settings;
  integer                  profile;

  always @* begin
    head_settings = {HEAD_SET_W{1'b0}};
    st_settings   = {ST_SET_W{1'b0}};
    for (profile = 0; profile < MDK_PROFILES; profile = profile + 1) begin
      head_settings = head_settings | ({
        csr_prof_k[profile*MDK_K_W+:MDK_K_W],
        csr_prof_minlen[profile*MDK_POS_W+:MDK_POS_W],
        csr_prof_mask[profile],
        csr_prof_action[profile*MDK_ACTION_W+:MDK_ACTION_W]
      } & {HEAD_SET_W{head_profile == profile[MDK_PROFILE_W-1:0]}});
      st_settings = st_settings | ({
        csr_prof_k[profile*MDK_K_W+:MDK_K_W],
        csr_prof_qmean[profile*MDK_QUAL_W+:MDK_QUAL_W],
        csr_prof_nocall[profile*MDK_NOCALL_W+:MDK_NOCALL_W]
      } & {ST_SET_W{st_profile == profile[MDK_PROFILE_W-1:0]}});
    end
  end

  // profile of the head record
  wire [MDK_POS_W-1:0] head_minlen;

  assign {head_k, head_minlen, head_mask, head_action} = head_settings;

  // a record quarantined at start keeps every base
  assign head_quar = head_pair_perr || head_adp_perr;
  assign head_trim0 = !cfg_present[0] ? {MDK_POS_W{1'b0}} :
      head_quar ? cfg_len0 : head_len[0+:MDK_POS_W];
  assign head_trim1 = !cfg_present[1] ? {MDK_POS_W{1'b0}} :
      head_quar ? cfg_len1 : head_len[MDK_POS_W+:MDK_POS_W];
  assign head_trimmed_any = !head_quar && |(head_trimmed & cfg_present);

  // length test at start
  assign head_len_fail = !head_quar &&
      ((cfg_present[0] && (head_trim0 < head_minlen)) ||
       (cfg_present[1] && (head_trim1 < head_minlen)));

  // thresholds for arriving statistics
  wire [     MDK_K_W-1:0] st_k;
  wire [  MDK_QUAL_W-1:0] st_qmean;
  wire [MDK_NOCALL_W-1:0] st_nocall_max;
  wire [READS*NEED_W-1:0] st_need;

  assign {st_k, st_qmean, st_nocall_max} = st_settings;

  // one multiplier makes both quality thresholds on alternate cycles, for the
  // slot whose statistics come next. that slot's profile is written at its
  // start, well before its statistics, and the slot moves on only when
  // statistics arrive, at least four cycles apart, so both are fresh when used
  reg                  need_read;
  wire [MDK_POS_W-1:0] need_len;
  wire [   NEED_W-1:0] need_count;
  wire [   NEED_W-1:0] need_product;

  assign need_len = need_read ? cfg_len1 : cfg_len0;
  assign need_count = ({{(MDK_POS_W - MDK_K_W) {1'b0}}, st_k} < need_len) ?
      {{(NEED_W - MDK_K_W) {1'b0}}, st_k} : {{(NEED_W - MDK_K_W) {1'b0}}, need_len[MDK_K_W-1:0]};
  assign need_product = {{(NEED_W - MDK_QUAL_W) {1'b0}}, st_qmean} * need_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_read <= 1'b0;
    end else begin
      need_read <= !need_read;
    end
  end

  mdk_greg #(
      .WIDTH(NEED_W),
      .RESET(0)
  ) u_need0 (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(!need_read),
      .reg_d (need_product),
      .reg_q (st_need[0+:NEED_W])
  );

  mdk_greg #(
      .WIDTH(NEED_W),
      .RESET(0)
  ) u_need1 (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(need_read),
      .reg_d (need_product),
      .reg_q (st_need[NEED_W+:NEED_W])
  );

  // quality and no-call tests
  // a K of 0 needs no special case, because its threshold and counts are zero
  wire [READS-1:0] st_qual_low;
  wire [READS-1:0] st_nocall_high;

  genvar read;
  generate
    for (read = 0; read < READS; read = read + 1) begin : gen_st_test
      wire [NEED_W-1:0] qsum;

      assign qsum = {{(NEED_W - MDK_QSUM_W) {1'b0}}, prs_st_qsum[read*MDK_QSUM_W+:MDK_QSUM_W]};
      assign st_qual_low[read] = cfg_present[read] && (qsum < st_need[read*NEED_W+:NEED_W]);
      assign st_nocall_high[read] = cfg_present[read] &&
          (prs_st_nocall[read*MDK_NOCALL_W+:MDK_NOCALL_W] > st_nocall_max);
    end
  endgenerate

  assign st_qual_fail   = !st_quar && |st_qual_low;
  assign st_nocall_fail = !st_quar && |st_nocall_high;

endmodule
