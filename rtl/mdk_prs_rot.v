module mdk_prs_rot #(
    parameter integer LANE_W = 9,
    parameter integer OUT_LANES = 12
) (
    prs_rot_in,
    prs_rot_amount,
    prs_rot_amount_n,
    prs_rot_out
);

  `include "mdk_build.vh"

  localparam integer AMOUNT_W = 5;

  // output lane k is input lane (k + amount) mod 32, and each stage keeps only
  // the lanes that later stages can still reach. the amount comes in both
  // polarities from separate registers, so every stage maps to one AND-OR
  // cell per bit instead of a multiplexer
  localparam integer W4 = OUT_LANES + 1;
  localparam integer W3 = W4 + 2;
  localparam integer W2 = (W3 + 4 > MDK_LANES) ? MDK_LANES : W3 + 4;
  localparam integer W1 = (W2 + 8 > MDK_LANES) ? MDK_LANES : W2 + 8;

  input wire [MDK_LANES*LANE_W-1:0] prs_rot_in;
  input wire [AMOUNT_W-1:0] prs_rot_amount;
  input wire [AMOUNT_W-1:0] prs_rot_amount_n;
  output wire [OUT_LANES*LANE_W-1:0] prs_rot_out;

  wire [W1*LANE_W-1:0] prs_rot_by16;
  wire [W2*LANE_W-1:0] prs_rot_by8;
  wire [W3*LANE_W-1:0] prs_rot_by4;
  wire [W4*LANE_W-1:0] prs_rot_by2;

  genvar lane;

  generate
    for (lane = 0; lane < W1; lane = lane + 1) begin : gen_by16
      assign prs_rot_by16[LANE_W*lane+:LANE_W] =
          (prs_rot_in[LANE_W*((lane+16)%MDK_LANES)+:LANE_W] & {LANE_W{prs_rot_amount[4]}}) |
          (prs_rot_in[LANE_W*lane+:LANE_W] & {LANE_W{prs_rot_amount_n[4]}});
    end

    for (lane = 0; lane < W2; lane = lane + 1) begin : gen_by8
      assign prs_rot_by8[LANE_W*lane+:LANE_W] =
          (prs_rot_by16[LANE_W*((lane+8)%W1)+:LANE_W] & {LANE_W{prs_rot_amount[3]}}) |
          (prs_rot_by16[LANE_W*lane+:LANE_W] & {LANE_W{prs_rot_amount_n[3]}});
    end

    for (lane = 0; lane < W3; lane = lane + 1) begin : gen_by4
      assign prs_rot_by4[LANE_W*lane+:LANE_W] =
          (prs_rot_by8[LANE_W*((lane+4)%W2)+:LANE_W] & {LANE_W{prs_rot_amount[2]}}) |
          (prs_rot_by8[LANE_W*lane+:LANE_W] & {LANE_W{prs_rot_amount_n[2]}});
    end

    for (lane = 0; lane < W4; lane = lane + 1) begin : gen_by2
      assign prs_rot_by2[LANE_W*lane+:LANE_W] =
          (prs_rot_by4[LANE_W*(lane+2)+:LANE_W] & {LANE_W{prs_rot_amount[1]}}) |
          (prs_rot_by4[LANE_W*lane+:LANE_W] & {LANE_W{prs_rot_amount_n[1]}});
    end

    for (lane = 0; lane < OUT_LANES; lane = lane + 1) begin : gen_by1
      assign prs_rot_out[LANE_W*lane+:LANE_W] =
          (prs_rot_by2[LANE_W*(lane+1)+:LANE_W] & {LANE_W{prs_rot_amount[0]}}) |
          (prs_rot_by2[LANE_W*lane+:LANE_W] & {LANE_W{prs_rot_amount_n[0]}});
    end
  endgenerate

endmodule
