module mdk_prs_cfg (
    clk,
    rst_n,
    csr_rs_count,
    csr_rs_type,
    csr_rs_len,
    prs_cfg_segment_start,
    prs_cfg_segment_tag,
    prs_cfg_template_offset,
    prs_cfg_idx_rotation,
    prs_cfg_idx_rotation_n,
    prs_cfg_idx_beat,
    prs_cfg_idx_wrap,
    prs_cfg_idx_used,
    prs_cfg_idx_half_a,
    prs_cfg_idx_half_b,
    prs_cfg_umi_rotation,
    prs_cfg_umi_rotation_n,
    prs_cfg_umi_beat,
    prs_cfg_umi_src,
    prs_cfg_umi_wrap
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"

  localparam integer RS_TYPE_W = MDK_SEGS * MDK_SEG_TYPE_W;
  localparam integer RS_LEN_W = MDK_SEGS * MDK_SEG_LEN_W;
  localparam integer START_W = MDK_POS_W + 1;
  localparam integer BOUNDS = MDK_SEGS + 1;
  localparam integer READS = 2;
  localparam integer LANE_SEL_W = 5;
  localparam integer BEAT_SEL_W = START_W - LANE_SEL_W + 1;
  localparam integer OFFSET_W = START_W;
  localparam integer RANK_W = MDK_SEG_IDX_W + 1;
  localparam integer HALF_LEN_W = 3;
  localparam integer UMI_LEN_W = 4;
  localparam [START_W-1:0] BEAT_BASES = MDK_LANES[START_W-1:0];
  localparam [START_W-1:0] INDEX_CLAMP = MDK_INDEX_MAX[START_W-1:0];
  localparam [START_W-1:0] UMI_CLAMP = MDK_UMI_MAX[START_W-1:0];
  localparam [RANK_W-1:0] ONE_RANK = {{(RANK_W - 1) {1'b0}}, 1'b1};
  localparam integer LAST_SEGMENT = MDK_SEGS - 1;

  input wire clk;
  input wire rst_n;

  input wire [3:0] csr_rs_count;
  input wire [RS_TYPE_W-1:0] csr_rs_type;
  input wire [RS_LEN_W-1:0] csr_rs_len;

  // segment bounds and lane tags
  output wire [BOUNDS*START_W-1:0] prs_cfg_segment_start;
  output wire [MDK_SEGS*MDK_TAG_W-1:0] prs_cfg_segment_tag;

  // template reads: start in the body plus one beat
  output reg [READS*OFFSET_W-1:0] prs_cfg_template_offset;

  // index reads
  output reg [READS*LANE_SEL_W-1:0] prs_cfg_idx_rotation;
  output reg [READS*LANE_SEL_W-1:0] prs_cfg_idx_rotation_n;
  output reg [READS*BEAT_SEL_W-1:0] prs_cfg_idx_beat;
  output reg [READS*MDK_INDEX_MAX-1:0] prs_cfg_idx_wrap;
  output reg [READS*MDK_INDEX_MAX-1:0] prs_cfg_idx_used;
  output reg [READS*HALF_LEN_W-1:0] prs_cfg_idx_half_a;
  output reg [READS*HALF_LEN_W-1:0] prs_cfg_idx_half_b;

  // UMI bytes
  output reg [READS*LANE_SEL_W-1:0] prs_cfg_umi_rotation;
  output reg [READS*LANE_SEL_W-1:0] prs_cfg_umi_rotation_n;
  output reg [READS*BEAT_SEL_W-1:0] prs_cfg_umi_beat;
  output reg [READS*MDK_UMI_MAX-1:0] prs_cfg_umi_src;
  output reg [MDK_UMI_MAX-1:0] prs_cfg_umi_wrap;

  // the walker visits one segment per clock, so a new read structure settles
  // within two walks. only the walker is reset, because the structure changes
  // only while the block is idle and the stream port waits longer than two
  // walks after the run bit is set
  reg  [ MDK_SEG_IDX_W-1:0] prs_walk_segment;
  reg  [       START_W-1:0] prs_walk_start;
  reg  [        RANK_W-1:0] prs_walk_template;
  reg  [        RANK_W-1:0] prs_walk_idx;
  reg  [        RANK_W-1:0] prs_walk_umi;
  wire                      prs_walk_used;
  wire                      prs_walk_last;
  wire [MDK_SEG_TYPE_W-1:0] prs_walk_type;
  wire [       START_W-1:0] prs_walk_len;
  wire [       START_W-1:0] prs_walk_end;
  reg  [     MDK_TAG_W-1:0] prs_walk_tag;
  wire                      prs_walk_is_template;
  wire                      prs_walk_is_idx;
  wire                      prs_walk_is_umi;
  wire [        RANK_W-1:0] prs_walk_template_next;
  wire [        RANK_W-1:0] prs_walk_idx_next;
  wire [        RANK_W-1:0] prs_walk_umi_next;
  wire [      MDK_SEGS-1:0] prs_walk_at;
  wire [         READS-1:0] prs_template_take;
  wire [         READS-1:0] prs_template_load;
  wire [         READS-1:0] prs_idx_take;
  wire [         READS-1:0] prs_idx_load;
  wire [         READS-1:0] prs_umi_take;
  wire [         READS-1:0] prs_umi_load;
  wire [ READS*START_W-1:0] prs_template_start_c2;
  wire [ READS*START_W-1:0] prs_idx_start_c2;
  wire [ READS*START_W-1:0] prs_idx_len_c2;
  wire [ READS*START_W-1:0] prs_umi_start_c2;
  wire [ READS*START_W-1:0] prs_umi_len_c2;
  genvar seg_slot;
  genvar read_slot;

  // segment in hand
  assign prs_walk_used = {1'b0, prs_walk_segment} < csr_rs_count;
  assign prs_walk_last = prs_walk_segment == LAST_SEGMENT[MDK_SEG_IDX_W-1:0];
  assign prs_walk_type = csr_rs_type[MDK_SEG_TYPE_W*prs_walk_segment+:MDK_SEG_TYPE_W];
  assign prs_walk_len = prs_walk_used ?
      {1'b0, csr_rs_len[MDK_SEG_LEN_W*prs_walk_segment+:MDK_SEG_LEN_W]} : {START_W{1'b0}};
  assign prs_walk_end = prs_walk_start + prs_walk_len;
  assign prs_walk_is_template = prs_walk_used && (prs_walk_type == MDK_SEG_TEMPLATE);
  assign prs_walk_is_idx = prs_walk_used && (prs_walk_type == MDK_SEG_INDEX);
  assign prs_walk_is_umi = prs_walk_used && (prs_walk_type == MDK_SEG_UMI);
  assign prs_walk_template_next = prs_walk_template + {{(RANK_W - 1) {1'b0}}, prs_walk_is_template};
  assign prs_walk_idx_next = prs_walk_idx + {{(RANK_W - 1) {1'b0}}, prs_walk_is_idx};
  assign prs_walk_umi_next = prs_walk_umi + {{(RANK_W - 1) {1'b0}}, prs_walk_is_umi};

  // a third template segment is dropped like a skip segment
  always @(*) begin
    case (prs_walk_type)
      MDK_SEG_TEMPLATE: begin
        if (prs_walk_template == {RANK_W{1'b0}}) prs_walk_tag = MDK_TAG_TEMPLATE0;
        else if (prs_walk_template == ONE_RANK) prs_walk_tag = MDK_TAG_TEMPLATE1;
        else prs_walk_tag = MDK_TAG_SKIP;
      end
      MDK_SEG_INDEX: prs_walk_tag = MDK_TAG_INDEX;
      MDK_SEG_UMI: prs_walk_tag = MDK_TAG_UMI;
      default: prs_walk_tag = MDK_TAG_SKIP;
    endcase
  end

  // walk position and ranks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_walk_segment <= {MDK_SEG_IDX_W{1'b0}};
      prs_walk_start <= {START_W{1'b0}};
      prs_walk_template <= {RANK_W{1'b0}};
      prs_walk_idx <= {RANK_W{1'b0}};
      prs_walk_umi <= {RANK_W{1'b0}};
    end else begin
      prs_walk_segment <= prs_walk_segment + 1'b1;
      if (prs_walk_last) begin
        prs_walk_start <= {START_W{1'b0}};
        prs_walk_template <= {RANK_W{1'b0}};
        prs_walk_idx <= {RANK_W{1'b0}};
        prs_walk_umi <= {RANK_W{1'b0}};
      end else begin
        prs_walk_start <= prs_walk_end;
        prs_walk_template <= prs_walk_template_next;
        prs_walk_idx <= prs_walk_idx_next;
        prs_walk_umi <= prs_walk_umi_next;
      end
    end
  end

  // segment starts and tags
  generate
    for (seg_slot = 0; seg_slot < MDK_SEGS; seg_slot = seg_slot + 1) begin : gen_segment
      localparam [MDK_SEG_IDX_W-1:0] SEG = seg_slot;

      assign prs_walk_at[seg_slot] = prs_walk_segment == SEG;

      mdk_greg #(
          .WIDTH(START_W + MDK_TAG_W),
          .RESET(0)
      ) u_segment (
          .clk(clk),
          .rst_n(rst_n),
          .reg_en(prs_walk_at[seg_slot]),
          .reg_d({prs_walk_tag, prs_walk_start}),
          .reg_q({
            prs_cfg_segment_tag[MDK_TAG_W*seg_slot+:MDK_TAG_W],
            prs_cfg_segment_start[START_W*seg_slot+:START_W]
          })
      );
    end
  endgenerate

  mdk_greg #(
      .WIDTH(START_W),
      .RESET(0)
  ) u_pad_start (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(prs_walk_last),
      .reg_d (prs_walk_end),
      .reg_q (prs_cfg_segment_start[START_W*MDK_SEGS+:START_W])
  );

  // each read takes the start and length of its segment. a read that the
  // walk did not find is cleared when the walk ends
  generate
    for (read_slot = 0; read_slot < READS; read_slot = read_slot + 1) begin : gen_read
      localparam [RANK_W-1:0] RANK = read_slot;

      assign prs_template_take[read_slot] = prs_walk_is_template && prs_walk_template == RANK;
      assign prs_template_load[read_slot] = prs_template_take[read_slot] ||
          (prs_walk_last && prs_walk_template_next <= RANK);
      assign prs_idx_take[read_slot] = prs_walk_is_idx && prs_walk_idx == RANK;
      assign prs_idx_load[read_slot] = prs_idx_take[read_slot] ||
          (prs_walk_last && prs_walk_idx_next <= RANK);
      assign prs_umi_take[read_slot] = prs_walk_is_umi && prs_walk_umi == RANK;
      assign prs_umi_load[read_slot] = prs_umi_take[read_slot] ||
          (prs_walk_last && prs_walk_umi_next <= RANK);

      mdk_greg #(
          .WIDTH(START_W),
          .RESET(0)
      ) u_template (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(prs_template_load[read_slot]),
          .reg_d (prs_walk_start & {START_W{prs_template_take[read_slot]}}),
          .reg_q (prs_template_start_c2[START_W*read_slot+:START_W])
      );

      mdk_greg #(
          .WIDTH(2 * START_W),
          .RESET(0)
      ) u_idx (
          .clk(clk),
          .rst_n(rst_n),
          .reg_en(prs_idx_load[read_slot]),
          .reg_d({prs_walk_len, prs_walk_start} & {2 * START_W{prs_idx_take[read_slot]}}),
          .reg_q({
            prs_idx_len_c2[START_W*read_slot+:START_W], prs_idx_start_c2[START_W*read_slot+:START_W]
          })
      );

      mdk_greg #(
          .WIDTH(2 * START_W),
          .RESET(0)
      ) u_umi (
          .clk(clk),
          .rst_n(rst_n),
          .reg_en(prs_umi_load[read_slot]),
          .reg_d({prs_walk_len, prs_walk_start} & {2 * START_W{prs_umi_take[read_slot]}}),
          .reg_q({
            prs_umi_len_c2[START_W*read_slot+:START_W], prs_umi_start_c2[START_W*read_slot+:START_W]
          })
      );
    end
  endgenerate

  // index slots, template offsets, UMI placement
  reg [     READS*OFFSET_W-1:0] prs_template_offset_calc;
  reg [   READS*LANE_SEL_W-1:0] prs_idx_rotation_calc;
  reg [   READS*BEAT_SEL_W-1:0] prs_idx_beat_calc;
  reg [READS*MDK_INDEX_MAX-1:0] prs_idx_wrap_calc;
  reg [READS*MDK_INDEX_MAX-1:0] prs_idx_used_calc;
  reg [   READS*HALF_LEN_W-1:0] prs_idx_half_a_calc;
  reg [   READS*HALF_LEN_W-1:0] prs_idx_half_b_calc;
  reg [            START_W-1:0] prs_idx_len;
  reg [            START_W-1:0] prs_lane_sum;
  reg [          UMI_LEN_W-1:0] prs_umi0_len_calc;
  reg [          UMI_LEN_W-1:0] prs_umi1_len_calc;
  reg [            START_W-1:0] prs_umi1_room;
  reg [      READS*START_W-1:0] prs_umi_base_calc;
  reg [          UMI_LEN_W-1:0] prs_umi0_len_c3;
  reg [          UMI_LEN_W-1:0] prs_umi1_len_c3;
  reg [      READS*START_W-1:0] prs_umi_base_c3;

  always @(*) begin : read_shape
    integer read;
    integer slot;

    prs_template_offset_calc = {READS * OFFSET_W{1'b0}};
    prs_idx_rotation_calc    = {READS * LANE_SEL_W{1'b0}};
    prs_idx_beat_calc        = {READS * BEAT_SEL_W{1'b0}};
    prs_idx_wrap_calc        = {READS * MDK_INDEX_MAX{1'b0}};
    prs_idx_used_calc        = {READS * MDK_INDEX_MAX{1'b0}};
    prs_idx_half_a_calc      = {READS * HALF_LEN_W{1'b0}};
    prs_idx_half_b_calc      = {READS * HALF_LEN_W{1'b0}};
    prs_idx_len              = {START_W{1'b0}};
    prs_lane_sum             = {START_W{1'b0}};
    for (read = 0; read < READS; read = read + 1) begin
      prs_template_offset_calc[OFFSET_W*read+:OFFSET_W] =
          prs_template_start_c2[START_W*read+:START_W] + BEAT_BASES;

      // an index read longer than 12 bases keeps its first 12
      prs_idx_len = prs_idx_len_c2[START_W*read+:START_W];
      if (prs_idx_len > INDEX_CLAMP) prs_idx_len = INDEX_CLAMP;
      prs_idx_rotation_calc[LANE_SEL_W*read+:LANE_SEL_W] =
          prs_idx_start_c2[START_W*read+:LANE_SEL_W];
      prs_idx_beat_calc[BEAT_SEL_W*read+:BEAT_SEL_W] =
          {1'b0, prs_idx_start_c2[START_W*read+LANE_SEL_W+:START_W-LANE_SEL_W]} + 1'b1;
      prs_idx_half_a_calc[HALF_LEN_W*read+:HALF_LEN_W] = prs_idx_len[HALF_LEN_W:1] +
          {{(HALF_LEN_W - 1) {1'b0}}, prs_idx_len[0]};
      prs_idx_half_b_calc[HALF_LEN_W*read+:HALF_LEN_W] = prs_idx_len[HALF_LEN_W:1];
      for (slot = 0; slot < MDK_INDEX_MAX; slot = slot + 1) begin
        prs_lane_sum = {{(START_W - LANE_SEL_W) {1'b0}},
                        prs_idx_start_c2[START_W*read+:LANE_SEL_W]} + slot[START_W-1:0];
        prs_idx_wrap_calc[MDK_INDEX_MAX*read+slot] = prs_lane_sum[LANE_SEL_W];
        prs_idx_used_calc[MDK_INDEX_MAX*read+slot] = slot < prs_idx_len;
      end
    end

    // UMI bytes beyond 12 in all are dropped
    prs_umi0_len_calc = (prs_umi_len_c2[0+:START_W] > UMI_CLAMP) ? UMI_CLAMP[UMI_LEN_W-1:0] :
        prs_umi_len_c2[0+:UMI_LEN_W];
    prs_umi1_room = UMI_CLAMP - {{(START_W - UMI_LEN_W) {1'b0}}, prs_umi0_len_calc};
    prs_umi1_len_calc = (prs_umi_len_c2[START_W+:START_W] > prs_umi1_room) ?
        prs_umi1_room[UMI_LEN_W-1:0] : prs_umi_len_c2[START_W+:UMI_LEN_W];

    // output byte b of UMI segment u comes from body base (base_u + b), where
    // base_u is the segment start less the bytes packed ahead of it
    prs_umi_base_calc[0+:START_W] = prs_umi_start_c2[0+:START_W];
    prs_umi_base_calc[START_W+:START_W] = prs_umi_start_c2[START_W+:START_W] -
        {{(START_W - UMI_LEN_W) {1'b0}}, prs_umi0_len_calc};
  end

  always @(posedge clk) begin
    prs_cfg_template_offset    <= prs_template_offset_calc;
    prs_cfg_idx_rotation    <= prs_idx_rotation_calc;
    prs_cfg_idx_rotation_n  <= ~prs_idx_rotation_calc;
    prs_cfg_idx_beat   <= prs_idx_beat_calc;
    prs_cfg_idx_wrap   <= prs_idx_wrap_calc;
    prs_cfg_idx_used   <= prs_idx_used_calc;
    prs_cfg_idx_half_a <= prs_idx_half_a_calc;
    prs_cfg_idx_half_b <= prs_idx_half_b_calc;
    prs_umi0_len_c3    <= prs_umi0_len_calc;
    prs_umi1_len_c3    <= prs_umi1_len_calc;
    prs_umi_base_c3    <= prs_umi_base_calc;
  end

  // UMI byte sources
  reg [         UMI_LEN_W:0] prs_umi_end;
  reg [     MDK_UMI_MAX-1:0] prs_umi_src0_calc;
  reg [     MDK_UMI_MAX-1:0] prs_umi_src1_calc;
  reg [     MDK_UMI_MAX-1:0] prs_umi_wrap_calc;
  reg [READS*LANE_SEL_W-1:0] prs_umi_rotation_calc;
  reg [READS*BEAT_SEL_W-1:0] prs_umi_beat_calc;
  reg [        LANE_SEL_W:0] prs_umi_lane_sum;

  always @(*) begin : umi_place
    integer read;
    integer slot;

    prs_umi_end = {1'b0, prs_umi0_len_c3} + {1'b0, prs_umi1_len_c3};
    for (read = 0; read < READS; read = read + 1) begin
      prs_umi_rotation_calc[LANE_SEL_W*read+:LANE_SEL_W] =
          prs_umi_base_c3[START_W*read+:LANE_SEL_W];
      prs_umi_beat_calc[BEAT_SEL_W*read+:BEAT_SEL_W] =
          {1'b0, prs_umi_base_c3[START_W*read+LANE_SEL_W+:START_W-LANE_SEL_W]} + 1'b1;
    end
    for (slot = 0; slot < MDK_UMI_MAX; slot = slot + 1) begin
      prs_umi_src0_calc[slot] = slot < prs_umi0_len_c3;
      prs_umi_src1_calc[slot] = (slot >= prs_umi0_len_c3) && (slot < prs_umi_end);
      prs_umi_lane_sum = {1'b0, prs_umi_src1_calc[slot] ?
          prs_umi_base_c3[START_W+:LANE_SEL_W] : prs_umi_base_c3[0+:LANE_SEL_W]} + slot[LANE_SEL_W:0];
      prs_umi_wrap_calc[slot] = prs_umi_lane_sum[LANE_SEL_W];
    end
  end

  always @(posedge clk) begin
    prs_cfg_umi_rotation <= prs_umi_rotation_calc;
    prs_cfg_umi_rotation_n <= ~prs_umi_rotation_calc;
    prs_cfg_umi_beat <= prs_umi_beat_calc;
    prs_cfg_umi_src <= {prs_umi_src1_calc, prs_umi_src0_calc};
    prs_cfg_umi_wrap <= prs_umi_wrap_calc;
  end

endmodule
