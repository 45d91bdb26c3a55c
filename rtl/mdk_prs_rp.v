module mdk_prs_rp (
    clk,
    rst_n,
    prs_cfg_seg_start,
    prs_cfg_seg_tag,
    prs_cfg_umi_rot,
    prs_cfg_umi_beat,
    prs_cfg_umi_src,
    prs_cfg_umi_wrap,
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
    prs_rp_pos,
    prs_st_valid,
    prs_st_qsum,
    prs_st_nocall,
    prs_st_umi,
    prs_st_perr,
    prs_rp_busy
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"

  localparam integer START_W = MDK_POS_W + 1;
  localparam integer BOUNDS = MDK_SEGS + 1;
  localparam integer READS = 2;
  localparam integer LANE_SEL_W = 5;
  localparam integer BEAT_SEL_W = START_W - LANE_SEL_W + 1;
  localparam integer DIFF_W = START_W + 2;
  localparam integer BOUND_W = LANE_SEL_W + 1;
  localparam integer TAGS_W = MDK_LANES * MDK_TAG_W;
  localparam integer POSS_W = MDK_LANES * MDK_POS_W;
  localparam integer UMI_W = MDK_UMI_MAX * MDK_LANE_W;
  localparam integer GROUP = 4;
  localparam integer GROUPS = MDK_LANES / GROUP;
  localparam integer GSUM_W = MDK_QUAL_W + 2;
  localparam integer GCNT_W = 3;
  localparam integer BSUM_W = GSUM_W + 3;
  localparam integer BCNT_W = GCNT_W + 3;
  localparam [BOUND_W-1:0] BOUND_MAX = MDK_LANES[BOUND_W-1:0];
  localparam [MDK_LANE_W-1:0] UMI_UNUSED = {1'b1, MDK_NOCALL_BYTE};

  input wire clk;
  input wire rst_n;

  // configuration
  input wire [BOUNDS*START_W-1:0] prs_cfg_seg_start;
  input wire [MDK_SEGS*MDK_TAG_W-1:0] prs_cfg_seg_tag;
  input wire [READS*LANE_SEL_W-1:0] prs_cfg_umi_rot;
  input wire [READS*BEAT_SEL_W-1:0] prs_cfg_umi_beat;
  input wire [READS*MDK_UMI_MAX-1:0] prs_cfg_umi_src;
  input wire [MDK_UMI_MAX-1:0] prs_cfg_umi_wrap;

  // read pass from the record store
  input wire rbuf_rd_valid;
  input wire [MDK_BEAT_W-1:0] rbuf_rd_data;
  input wire rbuf_rd_sop;
  input wire rbuf_rd_eop;
  input wire [MDK_BEAT_NUM_W-1:0] rbuf_rd_num;
  input wire [MDK_K_W-1:0] act_prs_k;

  // tagged beats
  output reg prs_rp_valid;
  output reg [MDK_BEAT_W-1:0] prs_rp_data;
  output reg prs_rp_sop;
  output reg prs_rp_eop;
  output reg [TAGS_W-1:0] prs_rp_tag;
  output reg [POSS_W-1:0] prs_rp_pos;

  // record statistics
  output reg prs_st_valid;
  output reg [READS*MDK_QSUM_W-1:0] prs_st_qsum;
  output reg [READS*MDK_NOCALL_W-1:0] prs_st_nocall;
  output reg [UMI_W-1:0] prs_st_umi;
  output reg prs_st_perr;
  output wire prs_rp_busy;

  // lane ranges of the coming beat
  reg  [         BOUNDS*BOUND_W-1:0] prs_bound_r0;
  reg  [              MDK_POS_W-1:0] prs_lead_base_r0;
  reg  [   MDK_POS_W-LANE_SEL_W-1:0] prs_lead_high_r0;
  reg  [         BOUNDS*BOUND_W-1:0] prs_bound_calc;
  reg  [              MDK_POS_W-1:0] prs_lead_base_calc;
  reg  [   MDK_POS_W-LANE_SEL_W-1:0] prs_lead_high_calc;
  reg  [         MDK_BEAT_NUM_W-1:0] prs_body_beat;
  reg  [                 DIFF_W-1:0] prs_diff           [  0:BOUNDS-1];
  reg  [                 BOUNDS-1:0] prs_after;

  // lane decode
  reg  [                 BOUNDS-1:0] prs_past;
  reg  [MDK_LANES*MDK_SEG_IDX_W-1:0] prs_seg_idx;
  reg  [              MDK_LANES-1:0] prs_body;
  reg  [              MDK_LANES-1:0] prs_run_start;
  reg  [              MDK_LANES-1:0] prs_found          [0:LANE_SEL_W];
  reg  [   MDK_LANES*LANE_SEL_W-1:0] prs_dist           [0:LANE_SEL_W];
  reg  [               LANE_SEL_W:0] prs_lead_low;
  reg  [                 TAGS_W-1:0] prs_tag_calc;
  reg  [                 POSS_W-1:0] prs_pos_calc;
  reg                                prs_hdr_r0;
  reg  [         MDK_BEAT_NUM_W-1:0] prs_num_r1;
  reg  [                MDK_K_W-1:0] prs_k_r1;

  // statistics
  reg  [          GROUPS*GSUM_W-1:0] prs_qpart_calc     [   0:READS-1];
  reg  [          GROUPS*GCNT_W-1:0] prs_npart_calc     [   0:READS-1];
  reg  [          GROUPS*GSUM_W-1:0] prs_qpart_r2       [   0:READS-1];
  reg  [          GROUPS*GCNT_W-1:0] prs_npart_r2       [   0:READS-1];
  reg  [             MDK_QSUM_W-1:0] prs_qacc           [   0:READS-1];
  reg  [           MDK_NOCALL_W-1:0] prs_nacc           [   0:READS-1];
  reg  [             MDK_QSUM_W-1:0] prs_qacc_next      [   0:READS-1];
  reg  [           MDK_NOCALL_W-1:0] prs_nacc_next      [   0:READS-1];
  reg  [                 BSUM_W-1:0] prs_qbeat;
  reg  [                 BCNT_W-1:0] prs_nbeat;
  reg  [              MDK_TAG_W-1:0] prs_want_tag;
  reg  [             MDK_QUAL_W-1:0] prs_qual;
  reg                                prs_count_lane;
  reg                                prs_perr_r2;
  reg                                prs_perr_acc;
  reg                                prs_valid_r2;
  reg                                prs_sop_r2;
  reg                                prs_eop_r2;
  wire [              MDK_LANES-1:0] prs_lane_perr_r1;

  // UMI bytes
  wire [            READS*UMI_W-1:0] prs_umi_rot_r1;
  reg  [                  UMI_W-1:0] prs_umi_hold;
  reg  [                  UMI_W-1:0] prs_umi_pick;
  reg  [            MDK_UMI_MAX-1:0] prs_umi_take;
  reg  [             BEAT_SEL_W-1:0] prs_umi_beat;
  reg  [                  READS-1:0] prs_umi_first;
  reg  [                  READS-1:0] prs_umi_next;
  genvar umi_seg;
  genvar parity_lane;

  // Lane ranges are worked out one beat ahead for the beat after the one in
  // flight, because a record's beats come without a gap. Only the segment
  // that holds lane 0 can start before the beat, so it alone needs a full
  // position, and every later segment starts at position 0 in its first lane.
  always @(*) begin : range_calc
    integer seg;

    prs_body_beat = rbuf_rd_valid ? rbuf_rd_num : {MDK_BEAT_NUM_W{1'b0}};
    for (seg = 0; seg < BOUNDS; seg = seg + 1) begin
      prs_diff[seg] = {2'b0, prs_cfg_seg_start[START_W*seg+:START_W]} -
          {{(DIFF_W - MDK_BEAT_NUM_W - LANE_SEL_W) {1'b0}}, prs_body_beat, {LANE_SEL_W{1'b0}}};
      prs_after[seg] = !prs_diff[seg][DIFF_W-1] && (prs_diff[seg] != {DIFF_W{1'b0}});
      if (prs_diff[seg][DIFF_W-1]) begin
        prs_bound_calc[BOUND_W*seg+:BOUND_W] = {BOUND_W{1'b0}};
      end else if (prs_diff[seg][DIFF_W-2:0] > {{(DIFF_W - 1 - BOUND_W) {1'b0}}, BOUND_MAX}) begin
        prs_bound_calc[BOUND_W*seg+:BOUND_W] = BOUND_MAX;
      end else begin
        prs_bound_calc[BOUND_W*seg+:BOUND_W] = prs_diff[seg][BOUND_W-1:0];
      end
    end

    // position of lane 0 in its segment
    prs_lead_base_calc = {MDK_POS_W{1'b0}};
    for (seg = 0; seg < MDK_SEGS; seg = seg + 1) begin
      if (!prs_after[seg] && prs_after[seg+1]) prs_lead_base_calc = -prs_diff[seg][MDK_POS_W-1:0];
    end
    prs_lead_high_calc = prs_lead_base_calc[MDK_POS_W-1:LANE_SEL_W] + 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_bound_r0     <= {BOUNDS * BOUND_W{1'b0}};
      prs_lead_base_r0 <= {MDK_POS_W{1'b0}};
      prs_lead_high_r0 <= {(MDK_POS_W - LANE_SEL_W) {1'b0}};
    end else begin
      prs_bound_r0     <= prs_bound_calc;
      prs_lead_base_r0 <= prs_lead_base_calc;
      prs_lead_high_r0 <= prs_lead_high_calc;
    end
  end

  // Boundaries only grow from segment to segment, so the lanes at or past
  // them form a thermometer and the lane's segment is its length.
  always @(*) begin : lane_segment
    integer seg;
    integer lane;

    for (lane = 0; lane < MDK_LANES; lane = lane + 1) begin
      for (seg = 0; seg < BOUNDS; seg = seg + 1) begin
        prs_past[seg] = lane >= prs_bound_r0[BOUND_W*seg+:BOUND_W];
      end
      prs_seg_idx[MDK_SEG_IDX_W*lane+:MDK_SEG_IDX_W] = {
        prs_past[4],
        prs_past[6] || (prs_past[2] && !prs_past[4]),
        prs_past[7] || (prs_past[5] && !prs_past[6]) || (prs_past[3] && !prs_past[4]) ||
            (prs_past[1] && !prs_past[2])
      };
      prs_body[lane] = prs_past[0] && !prs_past[MDK_SEGS];
      prs_run_start[lane] = (lane != 0) && (prs_seg_idx[MDK_SEG_IDX_W*lane+:MDK_SEG_IDX_W] !=
                                            prs_seg_idx[MDK_SEG_IDX_W*(lane-1)+:MDK_SEG_IDX_W]);
    end
  end

  // Distance back to the nearest segment start in the beat, doubling the
  // window at each level. A lane with no start behind it is in the lead
  // segment.
  always @(*) begin : run_scan
    integer level;
    integer lane;

    prs_found[0] = prs_run_start;
    prs_dist[0]  = {MDK_LANES * LANE_SEL_W{1'b0}};
    for (level = 1; level <= LANE_SEL_W; level = level + 1) begin
      for (lane = 0; lane < MDK_LANES; lane = lane + 1) begin
        if (prs_found[level-1][lane] || lane < (1 << (level - 1))) begin
          prs_found[level][lane] = prs_found[level-1][lane];
          prs_dist[level][LANE_SEL_W*lane+:LANE_SEL_W] =
              prs_dist[level-1][LANE_SEL_W*lane+:LANE_SEL_W];
        end else begin
          prs_found[level][lane] = prs_found[level-1][lane-(1<<(level-1))];
          prs_dist[level][LANE_SEL_W*lane+:LANE_SEL_W] =
              prs_dist[level-1][LANE_SEL_W*(lane-(1<<(level-1)))+:LANE_SEL_W];
          prs_dist[level][LANE_SEL_W*lane+level-1] = 1'b1;
        end
      end
    end
  end

  // lane tags and positions
  always @(*) begin : lane_decode
    integer lane;

    prs_hdr_r0 = rbuf_rd_num == {MDK_BEAT_NUM_W{1'b0}};
    for (lane = 0; lane < MDK_LANES; lane = lane + 1) begin
      prs_lead_low = {1'b0, prs_lead_base_r0[LANE_SEL_W-1:0]} + lane[LANE_SEL_W:0];
      if (prs_hdr_r0) begin
        prs_tag_calc[MDK_TAG_W*lane+:MDK_TAG_W] = MDK_TAG_HEADER;
        prs_pos_calc[MDK_POS_W*lane+:MDK_POS_W] = {MDK_POS_W{1'b0}};
      end else if (!prs_body[lane]) begin
        prs_tag_calc[MDK_TAG_W*lane+:MDK_TAG_W] = MDK_TAG_PAD;
        prs_pos_calc[MDK_POS_W*lane+:MDK_POS_W] = {MDK_POS_W{1'b0}};
      end else begin
        prs_tag_calc[MDK_TAG_W*lane+:MDK_TAG_W] =
            prs_cfg_seg_tag[MDK_TAG_W*prs_seg_idx[MDK_SEG_IDX_W*lane+:MDK_SEG_IDX_W]+:MDK_TAG_W];
        if (prs_found[LANE_SEL_W][lane]) begin
          prs_pos_calc[MDK_POS_W*lane+:MDK_POS_W] = {
            {(MDK_POS_W - LANE_SEL_W) {1'b0}}, prs_dist[LANE_SEL_W][LANE_SEL_W*lane+:LANE_SEL_W]
          };
        end else begin
          prs_pos_calc[MDK_POS_W*lane+:MDK_POS_W] = {
            prs_lead_low[LANE_SEL_W] ? prs_lead_high_r0 : prs_lead_base_r0[MDK_POS_W-1:LANE_SEL_W],
            prs_lead_low[LANE_SEL_W-1:0]
          };
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_rp_valid <= 1'b0;
      prs_rp_sop   <= 1'b0;
      prs_rp_eop   <= 1'b0;
      prs_num_r1   <= {MDK_BEAT_NUM_W{1'b0}};
      prs_k_r1     <= {MDK_K_W{1'b0}};
    end else begin
      prs_rp_valid <= rbuf_rd_valid;
      prs_rp_sop   <= rbuf_rd_valid && rbuf_rd_sop;
      prs_rp_eop   <= rbuf_rd_valid && rbuf_rd_eop;
      if (rbuf_rd_valid) prs_num_r1 <= rbuf_rd_num;
      // K is taken with the header beat, because the next record's start can
      // change act_prs_k while this record's last beats are still summed.
      if (rbuf_rd_valid && rbuf_rd_sop) prs_k_r1 <= act_prs_k;
    end
  end

  always @(posedge clk) begin
    if (rbuf_rd_valid) begin
      prs_rp_data <= rbuf_rd_data;
      prs_rp_tag  <= prs_tag_calc;
      prs_rp_pos  <= prs_pos_calc;
    end
  end

  // template lanes within the first K bases, summed in groups of four
  always @(*) begin : stat_mask
    integer lane;
    integer read;
    integer group;
    integer member;

    for (read = 0; read < READS; read = read + 1) begin
      prs_want_tag = (read == 0) ? MDK_TAG_TEMPLATE0 : MDK_TAG_TEMPLATE1;
      prs_qpart_calc[read] = {GROUPS * GSUM_W{1'b0}};
      prs_npart_calc[read] = {GROUPS * GCNT_W{1'b0}};
      for (group = 0; group < GROUPS; group = group + 1) begin
        for (member = 0; member < GROUP; member = member + 1) begin
          lane = GROUP * group + member;
          prs_qual = prs_rp_data[MDK_LANE_W*lane+MDK_BASE_W+:MDK_QUAL_W];
          prs_count_lane = (prs_rp_tag[MDK_TAG_W*lane+:MDK_TAG_W] == prs_want_tag) &&
              (prs_rp_pos[MDK_POS_W*lane+:MDK_POS_W] <
               {{(MDK_POS_W - MDK_K_W) {1'b0}}, prs_k_r1});
          prs_qpart_calc[read][GSUM_W*group+:GSUM_W] =
              prs_qpart_calc[read][GSUM_W*group+:GSUM_W] +
              {2'b0, prs_count_lane ? prs_qual : {MDK_QUAL_W{1'b0}}};
          prs_npart_calc[read][GCNT_W*group+:GCNT_W] =
              prs_npart_calc[read][GCNT_W*group+:GCNT_W] +
              {{(GCNT_W - 1) {1'b0}}, prs_count_lane && (prs_qual == {MDK_QUAL_W{1'b0}})};
        end
      end
    end
  end

  // read pass parity
  generate
    for (parity_lane = 0; parity_lane < MDK_LANES; parity_lane = parity_lane + 1) begin : gen_perr
      assign prs_lane_perr_r1[parity_lane] = ~^prs_rp_data[MDK_LANE_W*parity_lane+:MDK_LANE_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_valid_r2 <= 1'b0;
      prs_sop_r2   <= 1'b0;
      prs_eop_r2   <= 1'b0;
      prs_perr_r2  <= 1'b0;
    end else begin
      prs_valid_r2 <= prs_rp_valid;
      prs_sop_r2   <= prs_rp_valid && prs_rp_sop;
      prs_eop_r2   <= prs_rp_valid && prs_rp_eop;
      prs_perr_r2  <= prs_rp_valid && (|prs_lane_perr_r1);
    end
  end

  always @(posedge clk) begin : stat_load
    integer read;

    for (read = 0; read < READS; read = read + 1) begin
      if (prs_rp_valid) begin
        prs_qpart_r2[read] <= prs_qpart_calc[read];
        prs_npart_r2[read] <= prs_npart_calc[read];
      end
    end
  end

  // record sums
  always @(*) begin : stat_sum
    integer read;
    integer group;

    for (read = 0; read < READS; read = read + 1) begin
      prs_qbeat = {BSUM_W{1'b0}};
      prs_nbeat = {BCNT_W{1'b0}};
      for (group = 0; group < GROUPS; group = group + 1) begin
        prs_qbeat = prs_qbeat + {3'b0, prs_qpart_r2[read][GSUM_W*group+:GSUM_W]};
        prs_nbeat = prs_nbeat + {3'b0, prs_npart_r2[read][GCNT_W*group+:GCNT_W]};
      end
      prs_qacc_next[read] = (prs_sop_r2 ? {MDK_QSUM_W{1'b0}} : prs_qacc[read]) +
          {{(MDK_QSUM_W - BSUM_W) {1'b0}}, prs_qbeat};
      prs_nacc_next[read] = (prs_sop_r2 ? {MDK_NOCALL_W{1'b0}} : prs_nacc[read]) +
          {{(MDK_NOCALL_W - BCNT_W) {1'b0}}, prs_nbeat};
    end
  end

  always @(posedge clk or negedge rst_n) begin : stat_acc
    integer read;

    if (!rst_n) begin
      for (read = 0; read < READS; read = read + 1) begin
        prs_qacc[read] <= {MDK_QSUM_W{1'b0}};
        prs_nacc[read] <= {MDK_NOCALL_W{1'b0}};
      end
      prs_perr_acc  <= 1'b0;
      prs_st_valid  <= 1'b0;
      prs_st_qsum   <= {READS * MDK_QSUM_W{1'b0}};
      prs_st_nocall <= {READS * MDK_NOCALL_W{1'b0}};
      prs_st_perr   <= 1'b0;
    end else begin
      if (prs_valid_r2) begin
        for (read = 0; read < READS; read = read + 1) begin
          prs_qacc[read] <= prs_qacc_next[read];
          prs_nacc[read] <= prs_nacc_next[read];
        end
        prs_perr_acc <= (prs_perr_acc && !prs_sop_r2) || prs_perr_r2;
      end
      prs_st_valid <= prs_eop_r2;
      if (prs_eop_r2) begin
        for (read = 0; read < READS; read = read + 1) begin
          prs_st_qsum[MDK_QSUM_W*read+:MDK_QSUM_W]       <= prs_qacc_next[read];
          prs_st_nocall[MDK_NOCALL_W*read+:MDK_NOCALL_W] <= prs_nacc_next[read];
        end
        prs_st_perr <= (prs_perr_acc && !prs_sop_r2) || prs_perr_r2;
      end
    end
  end

  // UMI windows
  generate
    for (umi_seg = 0; umi_seg < READS; umi_seg = umi_seg + 1) begin : gen_umi
      mdk_prs_rot #(
          .LANE_W   (MDK_LANE_W),
          .OUT_LANES(MDK_UMI_MAX)
      ) u_rot (
          .prs_rot_in    (prs_rp_data),
          .prs_rot_amount(prs_cfg_umi_rot[LANE_SEL_W*umi_seg+:LANE_SEL_W]),
          .prs_rot_out   (prs_umi_rot_r1[UMI_W*umi_seg+:UMI_W])
      );
    end
  endgenerate

  // The held bytes are read when prs_st_valid rises, two cycles after the eop
  // beat, and the next record overwrites them no earlier than that.
  always @(*) begin : umi_take
    integer read;
    integer umi;

    for (read = 0; read < READS; read = read + 1) begin
      prs_umi_beat = prs_cfg_umi_beat[BEAT_SEL_W*read+:BEAT_SEL_W];
      prs_umi_first[read] = prs_rp_valid &&
          ({{(BEAT_SEL_W - MDK_BEAT_NUM_W) {1'b0}}, prs_num_r1} == prs_umi_beat);
      prs_umi_next[read] = prs_rp_valid &&
          ({{(BEAT_SEL_W - MDK_BEAT_NUM_W) {1'b0}}, prs_num_r1} == prs_umi_beat + 1'b1);
    end
    for (umi = 0; umi < MDK_UMI_MAX; umi = umi + 1) begin
      prs_umi_take[umi] = 1'b0;
      prs_umi_pick[MDK_LANE_W*umi+:MDK_LANE_W] = prs_umi_rot_r1[MDK_LANE_W*umi+:MDK_LANE_W];
      for (read = 0; read < READS; read = read + 1) begin
        if (prs_cfg_umi_src[MDK_UMI_MAX*read+umi]) begin
          prs_umi_take[umi] = prs_cfg_umi_wrap[umi] ? prs_umi_next[read] : prs_umi_first[read];
          prs_umi_pick[MDK_LANE_W*umi+:MDK_LANE_W] =
              prs_umi_rot_r1[UMI_W*read+MDK_LANE_W*umi+:MDK_LANE_W];
        end
      end
    end
  end

  always @(posedge clk) begin : umi_load
    integer umi;

    for (umi = 0; umi < MDK_UMI_MAX; umi = umi + 1) begin
      if (prs_umi_take[umi]) begin
        prs_umi_hold[MDK_LANE_W*umi+:MDK_LANE_W] <= prs_umi_pick[MDK_LANE_W*umi+:MDK_LANE_W];
      end
    end
  end

  always @(*) begin : umi_out
    integer umi;

    for (umi = 0; umi < MDK_UMI_MAX; umi = umi + 1) begin
      if (prs_cfg_umi_src[umi] || prs_cfg_umi_src[MDK_UMI_MAX+umi]) begin
        prs_st_umi[MDK_LANE_W*umi+:MDK_LANE_W] = prs_umi_hold[MDK_LANE_W*umi+:MDK_LANE_W];
      end else begin
        prs_st_umi[MDK_LANE_W*umi+:MDK_LANE_W] = UMI_UNUSED;
      end
    end
  end

  assign prs_rp_busy = prs_rp_valid || prs_valid_r2 || prs_st_valid;

endmodule
