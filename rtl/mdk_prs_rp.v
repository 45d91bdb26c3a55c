module mdk_prs_rp (
    clk,
    rst_n,
    prs_cfg_segment_start,
    prs_cfg_segment_tag,
    prs_cfg_template_offset,
    prs_cfg_umi_rotation,
    prs_cfg_umi_rotation_n,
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
  localparam integer START_BEAT_W = START_W - LANE_SEL_W;
  localparam integer TAGS_W = MDK_LANES * MDK_TAG_W;
  localparam integer UMI_W = MDK_UMI_MAX * MDK_LANE_W;
  localparam [MDK_LANE_W-1:0] UMI_UNUSED = {1'b1, MDK_NOCALL_BYTE};

  localparam integer TERM_W = MDK_QSUM_W;
  localparam integer BEAT_NO_CALL_W = LANE_SEL_W + 1;
  localparam integer ACCUMULATOR_TERMS = MDK_LANES + 2;
  localparam integer CSA_LEVELS = 8;

  input wire clk;
  input wire rst_n;

  // configuration
  input wire [BOUNDS*START_W-1:0] prs_cfg_segment_start;
  input wire [MDK_SEGS*MDK_TAG_W-1:0] prs_cfg_segment_tag;
  input wire [READS*START_W-1:0] prs_cfg_template_offset;
  input wire [READS*LANE_SEL_W-1:0] prs_cfg_umi_rotation;
  input wire [READS*LANE_SEL_W-1:0] prs_cfg_umi_rotation_n;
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

  // record statistics
  output reg prs_st_valid;
  output reg [READS*MDK_QSUM_W-1:0] prs_st_qsum;
  output reg [READS*MDK_NOCALL_W-1:0] prs_st_nocall;
  output reg [UMI_W-1:0] prs_st_umi;
  output reg prs_st_perr;
  output wire prs_rp_busy;

  // segments started by the next beat
  reg  [                  MDK_SEGS:1] prs_before_r0;
  reg  [                  MDK_SEGS:1] prs_within_r0;
  reg  [                  MDK_SEGS:1] prs_before_calc;
  reg  [                  MDK_SEGS:1] prs_within_calc;
  reg  [            START_BEAT_W-1:0] prs_next_beat;
  reg  [            START_BEAT_W-1:0] prs_start_beat;

  // lane decode
  reg  [                  MDK_SEGS:1] prs_past;
  reg  [               MDK_LANES-1:0] prs_segment_lanes         [  1:MDK_SEGS];
  reg  [               MDK_LANES-1:0] prs_end_lanes;
  reg  [               MDK_TAG_W-1:0] prs_segment_tag;
  reg  [               MDK_LANES-1:0] prs_pad;
  reg  [                  TAGS_W-1:0] prs_lane_tag;
  reg  [                  TAGS_W-1:0] prs_tag_calc;
  reg                                 prs_header_r0;
  reg  [          MDK_BEAT_NUM_W-1:0] prs_num_r1;
  reg  [           READS*START_W-1:0] prs_end_calc;
  wire [           READS*START_W-1:0] prs_end_r1;
  reg  [            START_BEAT_W-1:0] prs_end_beat;
  reg                                 prs_end_before;
  reg                                 prs_end_within;

  // statistics
  reg  [                  TERM_W-1:0] prs_word_a;
  reg  [                  TERM_W-1:0] prs_word_b;
  reg  [                  TERM_W-1:0] prs_word_c;
  reg  [ACCUMULATOR_TERMS*TERM_W-1:0] prs_csa                   [0:CSA_LEVELS];
  reg  [                  TERM_W-1:0] prs_accumulator_sum       [   0:READS-1];
  reg  [                  TERM_W-1:0] prs_accumulator_carry     [   0:READS-1];
  reg  [                  TERM_W-1:0] prs_accumulator_sum_next  [   0:READS-1];
  reg  [                  TERM_W-1:0] prs_accumulator_carry_next[   0:READS-1];
  reg  [                  TERM_W-1:0] prs_total                 [   0:READS-1];
  reg  [               MDK_LANES-1:0] prs_no_call_lanes;
  reg  [          BEAT_NO_CALL_W-1:0] prs_no_call_beat          [   0:READS-1];
  reg  [            MDK_NOCALL_W-1:0] prs_no_call_count         [   0:READS-1];
  reg  [            MDK_NOCALL_W-1:0] prs_no_call_count_next    [   0:READS-1];
  reg  [               MDK_TAG_W-1:0] prs_want_tag;
  reg  [              MDK_QUAL_W-1:0] prs_quality;
  reg                                 prs_count_lane;
  reg                                 prs_perr_r2;
  reg                                 prs_record_perr;
  reg                                 prs_valid_r2;
  reg                                 prs_sop_r2;
  reg                                 prs_eop_r2;
  wire [               MDK_LANES-1:0] prs_lane_perr_r1;

  // UMI bytes
  wire [                   UMI_W-1:0] prs_umi_window;
  wire [              MDK_BEAT_W-1:0] prs_umi_source;
  reg                                 prs_umi_early;
  reg                                 prs_umi_early_n;
  reg  [              LANE_SEL_W-1:0] prs_umi_amount;
  reg  [              LANE_SEL_W-1:0] prs_umi_amount_n;
  wire [                   UMI_W-1:0] prs_umi_hold;
  reg  [             MDK_UMI_MAX-1:0] prs_umi_take_calc;
  reg  [             MDK_UMI_MAX-1:0] prs_umi_take;
  reg                                 prs_umi_early_calc;
  reg  [              BEAT_SEL_W-1:0] prs_umi_beat;
  reg  [                   READS-1:0] prs_umi_first;
  reg  [                   READS-1:0] prs_umi_next;
  genvar parity_lane;
  genvar umi_slot;

  // segment starts are compared with the beat one cycle ahead, because a
  // record's beats come without a gap. body beat n holds body bases 32n to
  // 32n+31 and is the beat after the one numbered n
  always @(*) begin : beat_flags
    integer seg;

    prs_next_beat = {START_BEAT_W{1'b0}};
    if (rbuf_rd_valid) prs_next_beat[MDK_BEAT_NUM_W-1:0] = rbuf_rd_num;
    for (seg = 1; seg <= MDK_SEGS; seg = seg + 1) begin
      prs_start_beat = prs_cfg_segment_start[START_W*seg+LANE_SEL_W+:START_BEAT_W];
      prs_before_calc[seg] = prs_start_beat < prs_next_beat;
      prs_within_calc[seg] = prs_start_beat == prs_next_beat;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_before_r0 <= {MDK_SEGS{1'b0}};
      prs_within_r0 <= {MDK_SEGS{1'b0}};
    end else begin
      prs_before_r0 <= prs_before_calc;
      prs_within_r0 <= prs_within_calc;
    end
  end

  // lane l is at or above start when bit l is set. the mask is built one
  // start bit at a time, so each level costs one gate per lane instead of a
  // comparator per lane
  function automatic [MDK_LANES-1:0] lanes_from;
    input [LANE_SEL_W-1:0] start;
    integer level;
    integer lane;
    reg [MDK_LANES-1:0] lower;
    begin
      lanes_from = {{(MDK_LANES - 1) {1'b0}}, 1'b1};
      for (level = 0; level < LANE_SEL_W; level = level + 1) begin
        lower = lanes_from;
        for (lane = 0; lane < (1 << level); lane = lane + 1) begin
          lanes_from[lane] = !start[level] && lower[lane];
          lanes_from[lane+(1<<level)] = !start[level] || lower[lane];
        end
      end
    end
  endfunction

  // a lane is past segment s when s starts at or before it. starts never
  // decrease, so the lane is in the last segment that it is past
  always @(*) begin : lane_segment
    integer seg;
    integer lane;

    for (seg = 1; seg <= MDK_SEGS; seg = seg + 1) begin
      prs_segment_lanes[seg] = lanes_from(prs_cfg_segment_start[START_W*seg+:LANE_SEL_W]);
    end
    for (lane = 0; lane < MDK_LANES; lane = lane + 1) begin
      for (seg = 1; seg <= MDK_SEGS; seg = seg + 1) begin
        prs_past[seg] = prs_before_r0[seg] || (prs_within_r0[seg] && prs_segment_lanes[seg][lane]);
      end
      prs_segment_tag = {MDK_TAG_W{1'b0}};
      for (seg = 0; seg < MDK_SEGS; seg = seg + 1) begin
        if ((seg == 0 || prs_past[seg]) && !prs_past[seg+1]) begin
          prs_segment_tag = prs_segment_tag | prs_cfg_segment_tag[MDK_TAG_W*seg+:MDK_TAG_W];
        end
      end
      prs_lane_tag[MDK_TAG_W*lane+:MDK_TAG_W] = prs_segment_tag;
      prs_pad[lane] = prs_past[MDK_SEGS];
    end
  end

  // lane tags
  always @(*) begin : lane_decode
    integer lane;

    prs_header_r0 = rbuf_rd_num == {MDK_BEAT_NUM_W{1'b0}};
    for (lane = 0; lane < MDK_LANES; lane = lane + 1) begin
      if (prs_header_r0) prs_tag_calc[MDK_TAG_W*lane+:MDK_TAG_W] = MDK_TAG_HEADER;
      else if (prs_pad[lane]) prs_tag_calc[MDK_TAG_W*lane+:MDK_TAG_W] = MDK_TAG_PAD;
      else prs_tag_calc[MDK_TAG_W*lane+:MDK_TAG_W] = prs_lane_tag[MDK_TAG_W*lane+:MDK_TAG_W];
    end
  end

  // K is taken with the header beat, because the next record's start can
  // change act_prs_k while this record's last beats are still summed. it is
  // kept as the body position, plus one beat, where each read's first K
  // bases end
  always @(*) begin : statistics_end
    integer read;

    for (read = 0; read < READS; read = read + 1) begin
      prs_end_calc[START_W*read+:START_W] = prs_cfg_template_offset[START_W*read+:START_W] +
          {{(START_W - MDK_K_W) {1'b0}}, act_prs_k};
    end
  end

  mdk_greg #(
      .WIDTH(READS * START_W),
      .RESET(0)
  ) u_end (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(rbuf_rd_valid && rbuf_rd_sop),
      .reg_d (prs_end_calc),
      .reg_q (prs_end_r1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_rp_valid <= 1'b0;
      prs_rp_sop   <= 1'b0;
      prs_rp_eop   <= 1'b0;
    end else begin
      prs_rp_valid <= rbuf_rd_valid;
      prs_rp_sop   <= rbuf_rd_valid && rbuf_rd_sop;
      prs_rp_eop   <= rbuf_rd_valid && rbuf_rd_eop;
    end
  end

  always @(posedge clk) begin
    prs_num_r1  <= rbuf_rd_num;
    prs_rp_data <= rbuf_rd_data;
    prs_rp_tag  <= prs_tag_calc;
  end

  // template lanes within K
  always @(*) begin : statistics_terms
    integer lane;
    integer read;
    integer level;
    integer count;
    integer group;
    integer rest;

    for (read = 0; read < READS; read = read + 1) begin
      prs_want_tag = (read == 0) ? MDK_TAG_TEMPLATE0 : MDK_TAG_TEMPLATE1;
      prs_end_beat = prs_end_r1[START_W*read+LANE_SEL_W+:START_BEAT_W];
      prs_end_before = prs_rp_valid && ({1'b0, prs_num_r1} < prs_end_beat);
      prs_end_within = prs_rp_valid && ({1'b0, prs_num_r1} == prs_end_beat);
      prs_end_lanes = lanes_from(prs_end_r1[START_W*read+:LANE_SEL_W]);
      prs_csa[0] = {ACCUMULATOR_TERMS * TERM_W{1'b0}};
      prs_no_call_lanes = {MDK_LANES{1'b0}};
      for (lane = 0; lane < MDK_LANES; lane = lane + 1) begin
        prs_quality = prs_rp_data[MDK_LANE_W*lane+MDK_BASE_W+:MDK_QUAL_W];
        prs_count_lane = (prs_rp_tag[MDK_TAG_W*lane+:MDK_TAG_W] == prs_want_tag) &&
            (prs_end_before || (prs_end_within && !prs_end_lanes[lane]));
        if (prs_count_lane) begin
          prs_csa[0][TERM_W*lane+:MDK_QUAL_W] = prs_quality;
          prs_no_call_lanes[lane] = prs_quality == {MDK_QUAL_W{1'b0}};
        end
      end
      prs_no_call_beat[read] = count_lanes(prs_no_call_lanes);
      prs_no_call_count_next[read] = (prs_rp_sop ? {MDK_NOCALL_W{1'b0}} : prs_no_call_count[read]) +
          {{(MDK_NOCALL_W - BEAT_NO_CALL_W) {1'b0}}, prs_no_call_beat[read]};

      // the record sums are kept as a sum word and a carry word. each beat's
      // lane terms and both words go through one carry-save tree, and a
      // single adder resolves the words once the record has ended
      if (!prs_rp_sop) begin
        prs_csa[0][MDK_LANES*TERM_W+:TERM_W] = prs_accumulator_sum[read];
        prs_csa[0][(MDK_LANES+1)*TERM_W+:TERM_W] = prs_accumulator_carry[read];
      end
      count = ACCUMULATOR_TERMS;
      for (level = 0; level < CSA_LEVELS; level = level + 1) begin
        prs_csa[level+1] = {ACCUMULATOR_TERMS * TERM_W{1'b0}};
        for (group = 0; group < ACCUMULATOR_TERMS / 3; group = group + 1) begin
          if (3 * group + 2 < count) begin
            prs_word_a = prs_csa[level][TERM_W*(3*group)+:TERM_W];
            prs_word_b = prs_csa[level][TERM_W*(3*group+1)+:TERM_W];
            prs_word_c = prs_csa[level][TERM_W*(3*group+2)+:TERM_W];
            prs_csa[level+1][TERM_W*(2*group)+:TERM_W] = prs_word_a ^ prs_word_b ^ prs_word_c;
            prs_csa[level+1][TERM_W*(2*group+1)+:TERM_W] = {
              (prs_word_a[TERM_W-2:0] & prs_word_b[TERM_W-2:0]) |
                 (prs_word_a[TERM_W-2:0] & prs_word_c[TERM_W-2:0]) |
                 (prs_word_b[TERM_W-2:0] & prs_word_c[TERM_W-2:0]),
              1'b0
            };
          end
        end
        for (rest = 0; rest < 2; rest = rest + 1) begin
          if (3 * (count / 3) + rest < count) begin
            prs_csa[level+1][TERM_W*(2*(count/3)+rest)+:TERM_W] =
                prs_csa[level][TERM_W*(3*(count/3)+rest)+:TERM_W];
          end
        end
        count = count - count / 3;
      end
      prs_accumulator_sum_next[read]   = prs_csa[CSA_LEVELS][0+:TERM_W];
      prs_accumulator_carry_next[read] = prs_csa[CSA_LEVELS][TERM_W+:TERM_W];
    end
  end

  // counted no-calls by fours
  function [BEAT_NO_CALL_W-1:0] count_lanes;
    input [MDK_LANES-1:0] lanes;
    integer group;
    reg [2:0] quad;
    begin
      count_lanes = {BEAT_NO_CALL_W{1'b0}};
      for (group = 0; group < MDK_LANES / 4; group = group + 1) begin
        quad = ({2'b0, lanes[4*group]} + {2'b0, lanes[4*group+1]}) +
            ({2'b0, lanes[4*group+2]} + {2'b0, lanes[4*group+3]});
        count_lanes = count_lanes + {{(BEAT_NO_CALL_W - 3) {1'b0}}, quad};
      end
    end
  endfunction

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

  always @(posedge clk) begin : statistics_accumulate
    integer read;

    for (read = 0; read < READS; read = read + 1) begin
      prs_accumulator_sum[read]   <= prs_accumulator_sum_next[read];
      prs_accumulator_carry[read] <= prs_accumulator_carry_next[read];
      prs_no_call_count[read]     <= prs_no_call_count_next[read];
    end
  end

  // record sums
  always @(*) begin : statistics_sum
    integer read;

    for (read = 0; read < READS; read = read + 1) begin
      prs_total[read] = prs_accumulator_sum[read] + prs_accumulator_carry[read];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_record_perr <= 1'b0;
      prs_st_valid <= 1'b0;
    end else begin
      if (prs_valid_r2) prs_record_perr <= (prs_record_perr && !prs_sop_r2) || prs_perr_r2;
      prs_st_valid <= prs_eop_r2;
    end
  end

  always @(posedge clk) begin : statistics_out
    integer read;

    for (read = 0; read < READS; read = read + 1) begin
      prs_st_qsum[MDK_QSUM_W*read+:MDK_QSUM_W]       <= prs_total[read];
      prs_st_nocall[MDK_NOCALL_W*read+:MDK_NOCALL_W] <= prs_no_call_count[read];
    end
    prs_st_perr <= (prs_record_perr && !prs_sop_r2) || prs_perr_r2;
  end

  // one rotator takes the first UMI segment from the record store output and
  // the second from prs_rp_data one cycle later. the first segment ends
  // before the second starts, so the two never meet in one cycle
  assign prs_umi_source = ({MDK_BEAT_W{prs_umi_early}} & rbuf_rd_data) |
      ({MDK_BEAT_W{prs_umi_early_n}} & prs_rp_data);

  mdk_prs_rot #(
      .LANE_W   (MDK_LANE_W),
      .OUT_LANES(MDK_UMI_MAX)
  ) u_rot (
      .prs_rot_in      (prs_umi_source),
      .prs_rot_amount  (prs_umi_amount),
      .prs_rot_amount_n(prs_umi_amount_n),
      .prs_rot_out     (prs_umi_window)
  );

  // slots of the first segment load in the next cycle when the next beat holds
  // them, and slots of the second when this beat does
  always @(*) begin : umi_take
    integer read;
    integer umi;

    for (read = 0; read < READS; read = read + 1) begin
      prs_umi_beat = prs_cfg_umi_beat[BEAT_SEL_W*read+:BEAT_SEL_W];
      if (read == 0) begin
        prs_umi_first[read] = rbuf_rd_valid && !rbuf_rd_eop &&
            ({{(BEAT_SEL_W - MDK_BEAT_NUM_W) {1'b0}}, rbuf_rd_num} + 1'b1 == prs_umi_beat);
        prs_umi_next[read] = rbuf_rd_valid && !rbuf_rd_eop &&
            ({{(BEAT_SEL_W - MDK_BEAT_NUM_W) {1'b0}}, rbuf_rd_num} == prs_umi_beat);
      end else begin
        prs_umi_first[read] = rbuf_rd_valid &&
            ({{(BEAT_SEL_W - MDK_BEAT_NUM_W) {1'b0}}, rbuf_rd_num} == prs_umi_beat);
        prs_umi_next[read] = rbuf_rd_valid &&
            ({{(BEAT_SEL_W - MDK_BEAT_NUM_W) {1'b0}}, rbuf_rd_num} == prs_umi_beat + 1'b1);
      end
    end
    prs_umi_early_calc = 1'b0;
    for (umi = 0; umi < MDK_UMI_MAX; umi = umi + 1) begin
      prs_umi_take_calc[umi] = 1'b0;
      for (read = 0; read < READS; read = read + 1) begin
        if (prs_cfg_umi_src[MDK_UMI_MAX*read+umi]) begin
          prs_umi_take_calc[umi] = prs_cfg_umi_wrap[umi] ? prs_umi_next[read] : prs_umi_first[read];
        end
      end
      if (prs_cfg_umi_src[umi] && prs_umi_take_calc[umi]) prs_umi_early_calc = 1'b1;
    end
  end

  // source and amount are registered in both polarities for the same reason
  // as in the rotator
  always @(posedge clk) begin
    prs_umi_early <= prs_umi_early_calc;
    prs_umi_early_n <= !prs_umi_early_calc;
    prs_umi_amount   <= prs_umi_early_calc ? prs_cfg_umi_rotation[0+:LANE_SEL_W] :
        prs_cfg_umi_rotation[LANE_SEL_W+:LANE_SEL_W];
    prs_umi_amount_n <= prs_umi_early_calc ? prs_cfg_umi_rotation_n[0+:LANE_SEL_W] :
        prs_cfg_umi_rotation_n[LANE_SEL_W+:LANE_SEL_W];
    prs_umi_take <= prs_umi_take_calc;
  end

  generate
    for (umi_slot = 0; umi_slot < MDK_UMI_MAX; umi_slot = umi_slot + 1) begin : gen_umi
      mdk_greg #(
          .WIDTH(MDK_LANE_W),
          .RESET(0)
      ) u_hold (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(prs_umi_take[umi_slot]),
          .reg_d (prs_umi_window[MDK_LANE_W*umi_slot+:MDK_LANE_W]),
          .reg_q (prs_umi_hold[MDK_LANE_W*umi_slot+:MDK_LANE_W])
      );
    end
  endgenerate

  // the next record's first segment can load its slots in the cycle before
  // prs_st_valid, so the bytes are registered on their way out
  always @(posedge clk) begin : umi_out
    integer umi;

    for (umi = 0; umi < MDK_UMI_MAX; umi = umi + 1) begin
      if (prs_cfg_umi_src[umi] || prs_cfg_umi_src[MDK_UMI_MAX+umi]) begin
        prs_st_umi[MDK_LANE_W*umi+:MDK_LANE_W] <= prs_umi_hold[MDK_LANE_W*umi+:MDK_LANE_W];
      end else begin
        prs_st_umi[MDK_LANE_W*umi+:MDK_LANE_W] <= UMI_UNUSED;
      end
    end
  end

  assign prs_rp_busy = prs_rp_valid || prs_valid_r2 || prs_st_valid;

endmodule
