module mdk_act_lane (
    clk,
    rst_n,
    prs_rp_valid,
    prs_rp_data,
    prs_rp_sop,
    prs_rp_eop,
    prs_rp_tag,
    act_rp_trim0,
    act_rp_trim1,
    act_rp_mask,
    act_start0,
    act_start1,
    act_fill,
    act_valid_s1,
    act_sop_s1,
    act_eop_s1,
    act_comp_s1,
    act_used_s1,
    act_kept_s1,
    act_q30_s1
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"

  localparam integer TAGS_W = MDK_LANES * MDK_TAG_W;
  localparam integer COUNT_W = 6;
  localparam integer SHIFT_W = 5;
  localparam integer SHIFTS_W = MDK_LANES * SHIFT_W;
  localparam integer FILL_W = 5;
  localparam integer GROUPS = 4;
  localparam integer GROUP_W = 4;
  localparam integer GROUP_LANES = MDK_LANES / GROUPS;
  localparam integer GROUPS_W = GROUPS * GROUP_W;
  localparam integer PREFIX3_W = MDK_LANES * GROUP_W;
  localparam [MDK_LANE_W-1:0] NOCALL_LANE = {~^MDK_NOCALL_BYTE, MDK_NOCALL_BYTE};
  localparam [MDK_QUAL_W-1:0] Q30_QUAL = MDK_Q30[MDK_QUAL_W-1:0];
  localparam integer LIMIT_W = MDK_POS_W + 2;

  input wire clk;
  input wire rst_n;

  // tagged read pass
  input wire prs_rp_valid;
  input wire [MDK_BEAT_W-1:0] prs_rp_data;
  input wire prs_rp_sop;
  input wire prs_rp_eop;
  input wire [TAGS_W-1:0] prs_rp_tag;

  // trim settings at start
  input wire [MDK_POS_W-1:0] act_rp_trim0;
  input wire [MDK_POS_W-1:0] act_rp_trim1;
  input wire act_rp_mask;

  // template read offsets
  input wire [MDK_POS_W-1:0] act_start0;
  input wire [MDK_POS_W-1:0] act_start1;

  // accumulator row fill
  input wire [FILL_W-1:0] act_fill;

  // compacted beats
  output reg act_valid_s1;
  output reg act_sop_s1;
  output reg act_eop_s1;
  output reg [MDK_BEAT_W-1:0] act_comp_s1;
  output reg [MDK_LANES-1:0] act_used_s1;
  output reg [COUNT_W-1:0] act_kept_s1;
  output reg [COUNT_W-1:0] act_q30_s1;

  // trim limits of the record
  // a template lane is inside the trimmed length when its lane number is
  // below the read's limit, which is the trimmed length plus the segment
  // start less the body offset of the beat. the limit steps down by a beat
  // at every body beat and may go negative
  wire [  LIMIT_W-1:0] limit0;
  wire [  LIMIT_W-1:0] limit1;
  wire                 cur_mask;
  wire [  LIMIT_W-1:0] limit0_next;
  wire [  LIMIT_W-1:0] limit1_next;
  wire [MDK_LANES-1:0] below0;
  wire [MDK_LANES-1:0] below1;

  assign limit0_next = prs_rp_sop ? {2'b00, act_rp_trim0} + {2'b00, act_start0} :
      limit0 - MDK_LANES[LIMIT_W-1:0];
  assign limit1_next = prs_rp_sop ? {2'b00, act_rp_trim1} + {2'b00, act_start1} :
      limit1 - MDK_LANES[LIMIT_W-1:0];

  mdk_greg #(
      .WIDTH(2 * LIMIT_W + 1),
      .RESET(0)
  ) u_limit (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(prs_rp_valid),
      .reg_d ({limit0_next, limit1_next, prs_rp_sop ? act_rp_mask : cur_mask}),
      .reg_q ({limit0, limit1, cur_mask})
  );

  assign below0 = lanes_below(limit0);
  assign below1 = lanes_below(limit1);

  function [MDK_LANES-1:0] lanes_below;
    input [LIMIT_W-1:0] limit;
    integer index;
    begin
      lanes_below = {MDK_LANES{1'b0}};
      for (index = 0; index < MDK_LANES; index = index + 1) begin
        lanes_below[index] = !limit[LIMIT_W-1] &&
            ((limit[LIMIT_W-2:SHIFT_W] != {(LIMIT_W - 1 - SHIFT_W) {1'b0}}) ||
            (index[SHIFT_W-1:0] < limit[SHIFT_W-1:0]));
      end
    end
  endfunction

  // lane classes
  wire [MDK_BEAT_W-1:0] class_data;
  wire [ MDK_LANES-1:0] class_keep;
  wire [ MDK_LANES-1:0] class_delivered;
  wire [ MDK_LANES-1:0] class_q30;

  genvar lane;
  generate
    for (lane = 0; lane < MDK_LANES; lane = lane + 1) begin : gen_class
      wire [MDK_TAG_W-1:0] tag;
      wire [MDK_LANE_W-1:0] data;
      wire is_template;
      wire in_trim;

      assign tag = prs_rp_tag[lane*MDK_TAG_W+:MDK_TAG_W];
      assign data = prs_rp_data[lane*MDK_LANE_W+:MDK_LANE_W];
      assign is_template = (tag == MDK_TAG_TEMPLATE0) || (tag == MDK_TAG_TEMPLATE1);
      assign in_trim = (tag == MDK_TAG_TEMPLATE1) ? below1[lane] : below0[lane];

      assign class_delivered[lane] = is_template && in_trim && !prs_rp_sop;
      assign class_keep[lane] = !prs_rp_sop &&
          ((is_template && (in_trim || cur_mask)) || (tag == MDK_TAG_INDEX));
      assign class_q30[lane] = data[MDK_LANE_W-2:MDK_BASE_W] >= Q30_QUAL;
      assign class_data[lane*MDK_LANE_W+:MDK_LANE_W] = (is_template && !in_trim) ?
          NOCALL_LANE : data;
    end
  endgenerate

  wire [MDK_LANES-1:0] keep_in;
  wire [MDK_LANES-1:0] delivered_in;
  wire [MDK_LANES-1:0] q30_in;

  assign keep_in = class_keep & {MDK_LANES{prs_rp_valid}};
  assign delivered_in = class_delivered & {MDK_LANES{prs_rp_valid}};
  assign q30_in = class_q30 & delivered_in;

  // kept lanes per group of eight
  wire [2*MDK_LANES-1:0] prefix1;
  wire [3*MDK_LANES-1:0] prefix2;
  wire [  PREFIX3_W-1:0] prefix3;

  generate
    for (lane = 0; lane < MDK_LANES; lane = lane + 1) begin : gen_prefix
      localparam integer INDEX = lane % GROUP_LANES;

      if (INDEX >= 1) begin : gen_l1
        assign prefix1[lane*2+:2] = {1'b0, keep_in[lane]} + {1'b0, keep_in[lane-1]};
      end else begin : gen_l1_edge
        assign prefix1[lane*2+:2] = {1'b0, keep_in[lane]};
      end
      if (INDEX >= 2) begin : gen_l2
        assign prefix2[lane*3+:3] = {1'b0, prefix1[lane*2+:2]} + {1'b0, prefix1[(lane-2)*2+:2]};
      end else begin : gen_l2_edge
        assign prefix2[lane*3+:3] = {1'b0, prefix1[lane*2+:2]};
      end
      if (INDEX >= 4) begin : gen_l3
        assign prefix3[lane*GROUP_W+:GROUP_W] = {1'b0, prefix2[lane*3+:3]} +
            {1'b0, prefix2[(lane-4)*3+:3]};
      end else begin : gen_l3_edge
        assign prefix3[lane*GROUP_W+:GROUP_W] = {1'b0, prefix2[lane*3+:3]};
      end
    end
  endgenerate

  // Q30 counts per group
  wire [GROUPS_W-1:0] q30_group;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : gen_group
      wire [GROUP_LANES-1:0] q30;

      assign q30 = q30_in[group*GROUP_LANES+:GROUP_LANES];
      assign q30_group[group*GROUP_W+:GROUP_W] = count8(q30);
    end
  endgenerate

  function [GROUP_W-1:0] count8;
    input [GROUP_LANES-1:0] bits;
    reg [2:0] low;
    reg [2:0] high;
    begin
      low    = ({2'b00, bits[0]} + {2'b00, bits[1]}) + ({2'b00, bits[2]} + {2'b00, bits[3]});
      high   = ({2'b00, bits[4]} + {2'b00, bits[5]}) + ({2'b00, bits[6]} + {2'b00, bits[7]});
      count8 = {1'b0, low} + {1'b0, high};
    end
  endfunction

  // group base positions
  wire [      GROUPS_W-1:0] group_kept;
  wire [GROUPS*SHIFT_W-1:0] group_base;
  wire [       SHIFT_W-1:0] pair_kept;
  wire [      SHIFTS_W-1:0] dest_calc;
  wire [       COUNT_W-1:0] kept_calc;
  wire [       COUNT_W-1:0] q30_calc;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : gen_group_kept
      assign group_kept[group*GROUP_W+:GROUP_W] =
          prefix3[(group*GROUP_LANES+GROUP_LANES-1)*GROUP_W+:GROUP_W];
    end
  endgenerate

  assign pair_kept = {1'b0, group_kept[0+:GROUP_W]} + {1'b0, group_kept[GROUP_W+:GROUP_W]};
  assign group_base[0+:SHIFT_W] = act_fill;
  assign group_base[SHIFT_W+:SHIFT_W] = act_fill + {1'b0, group_kept[0+:GROUP_W]};
  assign group_base[2*SHIFT_W+:SHIFT_W] = act_fill + pair_kept;
  assign group_base[3*SHIFT_W+:SHIFT_W] = act_fill + pair_kept +
      {1'b0, group_kept[2*GROUP_W+:GROUP_W]};
  assign kept_calc = sum4(group_kept);
  assign q30_calc = sum4(q30_group);

  // kept lane destinations
  generate
    for (lane = 0; lane < MDK_LANES; lane = lane + 1) begin : gen_dest
      localparam integer GROUP = lane / GROUP_LANES;

      if (lane % GROUP_LANES >= 1) begin : gen_inside
        assign dest_calc[lane*SHIFT_W+:SHIFT_W] = group_base[GROUP*SHIFT_W+:SHIFT_W] +
            {1'b0, prefix3[(lane-1)*GROUP_W+:GROUP_W]};
      end else begin : gen_first
        assign dest_calc[lane*SHIFT_W+:SHIFT_W] = group_base[GROUP*SHIFT_W+:SHIFT_W];
      end
    end
  endgenerate

  function [COUNT_W-1:0] sum4;
    input [GROUPS_W-1:0] groups;
    begin
      sum4 = ({2'b00, groups[0+:GROUP_W]} + {2'b00, groups[GROUP_W+:GROUP_W]}) +
          ({2'b00, groups[2*GROUP_W+:GROUP_W]} + {2'b00, groups[3*GROUP_W+:GROUP_W]});
    end
  endfunction

  // compaction and rotation in one inverse butterfly. level b sets bit b of a
  // lane's position to bit b of its destination. a rotated compaction never
  // puts two lanes on one position at any level when the levels go low bit
  // first
  wire [ MDK_LANES-1:0] net_valid[0:SHIFT_W];
  wire [MDK_BEAT_W-1:0] net_data [0:SHIFT_W];
  wire [  SHIFTS_W-1:0] net_dest [0:SHIFT_W];

  assign net_valid[0] = keep_in;
  assign net_data[0]  = class_data;
  assign net_dest[0]  = dest_calc;

  genvar level;
  generate
    for (level = 0; level < SHIFT_W; level = level + 1) begin : gen_level
      localparam integer STEP = 1 << level;
      for (lane = 0; lane < MDK_LANES; lane = lane + 1) begin : gen_lane
        localparam integer PARTNER = lane ^ STEP;
        localparam integer SIDE = (lane >> level) & 1;
        wire stay;
        wire arrive;

        assign stay = net_valid[level][lane] && (net_dest[level][lane*SHIFT_W+level] == SIDE[0]);
        assign arrive = net_valid[level][PARTNER] &&
            (net_dest[level][PARTNER*SHIFT_W+level] == SIDE[0]);
        assign net_valid[level+1][lane] = arrive || stay;
        assign net_data[level+1][lane*MDK_LANE_W+:MDK_LANE_W] =
            (net_data[level][PARTNER*MDK_LANE_W+:MDK_LANE_W] & {MDK_LANE_W{arrive}}) |
            (net_data[level][lane*MDK_LANE_W+:MDK_LANE_W] & {MDK_LANE_W{stay}});
        assign net_dest[level+1][lane*SHIFT_W+:SHIFT_W] =
            (net_dest[level][PARTNER*SHIFT_W+:SHIFT_W] & {SHIFT_W{arrive}}) |
            (net_dest[level][lane*SHIFT_W+:SHIFT_W] & {SHIFT_W{stay}});
      end
    end

  endgenerate

  // stage 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_s1 <= 1'b0;
      act_sop_s1   <= 1'b0;
      act_eop_s1   <= 1'b0;
    end else begin
      act_valid_s1 <= prs_rp_valid;
      act_sop_s1   <= prs_rp_valid && prs_rp_sop;
      act_eop_s1   <= prs_rp_valid && prs_rp_eop;
    end
  end

  always @(posedge clk) begin
    act_comp_s1 <= net_data[SHIFT_W];
    act_used_s1 <= net_valid[SHIFT_W];
    act_kept_s1 <= kept_calc;
    act_q30_s1  <= q30_calc;
  end

endmodule
