module mdk_act_hdr (
    clk,
    rst_n,
    act_dec_valid,
    act_dec_quar,
    act_dec_st_perr,
    act_dec_trimmed,
    act_dec_one_mm,
    act_dec_route,
    act_dec_ctx,
    act_dec_profile,
    act_dec_action,
    act_dec_qual_fail,
    act_dec_nocall_fail,
    act_dec_len_fail,
    act_dec_umi,
    act_hdr_ready,
    act_hdr_slot,
    act_hdr_trim,
    act_hdr_bytes,
    act_hdr_row,
    act_hdr_lanes,
    act_hdr_load,
    act_hdr_wr_valid,
    act_hdr_wr_addr,
    act_hdr_wr_data,
    act_hdr_wr_slot,
    act_hdr_wr_take,
    act_pre_we,
    act_pre_slot,
    act_pre_outcome,
    act_pre_to_undet
);

  parameter integer SLOT_W = 3;

  `include "mdk_build.vh"
  `include "mdk_record.vh"

  localparam integer READS = 2;
  localparam integer COPY_LANES = 2 + MDK_HDR_READ_ID_BYTES;
  localparam integer COPY_W = COPY_LANES * MDK_LANE_W;
  localparam integer UMI_W = MDK_UMI_MAX * MDK_LANE_W;
  localparam integer OUTB_W = 8;
  localparam integer BYTE_W = 8;
  localparam integer FIELD_W = 16;
  localparam integer DECIDED_W = 4 * MDK_LANE_W + 1;
  localparam [MDK_CTX_W-1:0] CTX_QUAR = MDK_CTX_QUAR[MDK_CTX_W-1:0];
  localparam [MDK_CTX_W-1:0] CTX_UNDET = MDK_CTX_UNDET[MDK_CTX_W-1:0];

  input wire clk;
  input wire rst_n;

  // statistics and slot fields
  input wire act_dec_valid;
  input wire act_dec_quar;
  input wire act_dec_st_perr;
  input wire act_dec_trimmed;
  input wire act_dec_one_mm;
  input wire [MDK_ROUTE_W-1:0] act_dec_route;
  input wire [MDK_CTX_W-1:0] act_dec_ctx;
  input wire [MDK_PROFILE_W-1:0] act_dec_profile;
  input wire [MDK_ACTION_W-1:0] act_dec_action;
  input wire act_dec_qual_fail;
  input wire act_dec_nocall_fail;
  input wire act_dec_len_fail;
  input wire [UMI_W-1:0] act_dec_umi;

  // record fields of the next header
  input wire act_hdr_ready;
  input wire [SLOT_W-1:0] act_hdr_slot;
  input wire [READS*MDK_POS_W-1:0] act_hdr_trim;
  input wire [MDK_POS_W-1:0] act_hdr_bytes;
  input wire [MDK_WB_ROW_W-1:0] act_hdr_row;
  input wire [COPY_W-1:0] act_hdr_lanes;
  output wire act_hdr_load;

  // header row to the write port
  output wire act_hdr_wr_valid;
  output wire [MDK_WB_ROW_W-1:0] act_hdr_wr_addr;
  output wire [MDK_BEAT_W-1:0] act_hdr_wr_data;
  output wire [SLOT_W-1:0] act_hdr_wr_slot;
  input wire act_hdr_wr_take;

  // outcome before the output check
  output wire act_pre_we;
  output wire [SLOT_W-1:0] act_pre_slot;
  output wire [OUTB_W-1:0] act_pre_outcome;
  output wire act_pre_to_undet;

  // the row is built from the slot ring while it waits for the write port.
  // its fields stay fixed until the record commits, which needs the row written
  assign act_hdr_wr_valid = act_hdr_ready;
  assign act_hdr_wr_addr = act_hdr_row;
  assign act_hdr_wr_slot = act_hdr_slot;
  assign act_hdr_load = act_hdr_ready && act_hdr_wr_take;

  // outcome
  wire                     quar;
  wire                     fail;
  wire                     to_undet;
  wire [MDK_OUTCOME_W-1:0] outcome;
  wire [  MDK_ROUTE_W-1:0] route;
  wire [       OUTB_W-1:0] outcome_byte;
  wire [       OUTB_W-1:0] profile_byte;
  wire [    MDK_CTX_W-1:0] ctx;
  wire [      FIELD_W-1:0] ctx_field;

  assign quar = act_dec_quar || act_dec_st_perr;
  assign fail = act_dec_qual_fail || act_dec_nocall_fail || act_dec_len_fail;
  assign to_undet = fail && (act_dec_action == MDK_ACT_UNDET);
  assign outcome = quar ? MDK_OUT_QUARANTINED :
      !fail ? MDK_OUT_DELIVERED :
      (act_dec_action == MDK_ACT_FLAG || to_undet) ? MDK_OUT_FLAGGED : MDK_OUT_DROPPED;
  assign route = (!quar && to_undet && act_dec_route == MDK_ROUTE_SAMPLE) ?
      MDK_ROUTE_FAILED : act_dec_route;
  assign ctx = quar ? CTX_QUAR : to_undet ? CTX_UNDET : act_dec_ctx;
  assign ctx_field = {{(FIELD_W - MDK_CTX_W) {1'b0}}, ctx};
  assign outcome_byte = {quar, act_dec_trimmed, act_dec_one_mm, route, outcome};
  assign profile_byte = {
    1'b0, act_dec_len_fail, act_dec_nocall_fail, act_dec_qual_fail, act_dec_profile
  };

  // held decision
  // the outcome is decided when the statistics arrive, from the slot they
  // belong to. one set is held and serves the next header, which keeps the
  // slot select off the path to the write port
  wire [MDK_LANE_W-1:0] ctx_low_lane;
  wire [MDK_LANE_W-1:0] ctx_high_lane;
  wire [MDK_LANE_W-1:0] outcome_lane;
  wire [MDK_LANE_W-1:0] profile_lane;
  wire                  to_undet_held;
  wire [     UMI_W-1:0] umi_held;

  mdk_greg #(
      .WIDTH(DECIDED_W + UMI_W),
      .RESET(0)
  ) u_decided (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(act_dec_valid),
      .reg_d({
        lane_of(ctx_field[0+:BYTE_W]),
        lane_of(ctx_field[BYTE_W+:BYTE_W]),
        lane_of(outcome_byte),
        lane_of(profile_byte),
        to_undet,
        act_dec_umi
      }),
      .reg_q({ctx_low_lane, ctx_high_lane, outcome_lane, profile_lane, to_undet_held, umi_held})
  );

  assign act_pre_we = act_hdr_load;
  assign act_pre_slot = act_hdr_slot;
  assign act_pre_outcome = outcome_lane[OUTB_W-1:0];
  assign act_pre_to_undet = to_undet_held;

  // header row
  wire [FIELD_W-1:0] bytes_field;
  wire [FIELD_W-1:0] trim0_field;
  wire [FIELD_W-1:0] trim1_field;

  assign bytes_field = {{(FIELD_W - MDK_POS_W) {1'b0}}, act_hdr_bytes};
  assign trim0_field = {{(FIELD_W - MDK_POS_W) {1'b0}}, act_hdr_trim[0+:MDK_POS_W]};
  assign trim1_field = {{(FIELD_W - MDK_POS_W) {1'b0}}, act_hdr_trim[MDK_POS_W+:MDK_POS_W]};

  assign act_hdr_wr_data[0+:2*MDK_LANE_W] = act_hdr_lanes[0+:2*MDK_LANE_W];
  assign act_hdr_wr_data[MDK_HDR_BASES*MDK_LANE_W+:MDK_LANE_W] = lane_of(bytes_field[0+:BYTE_W]);
  assign act_hdr_wr_data[(MDK_HDR_BASES+1)*MDK_LANE_W+:MDK_LANE_W] = lane_of(
      bytes_field[BYTE_W+:BYTE_W]
  );
  assign act_hdr_wr_data[MDK_HDR_READ_ID*MDK_LANE_W+:MDK_HDR_READ_ID_BYTES*MDK_LANE_W] =
      act_hdr_lanes[2*MDK_LANE_W+:MDK_HDR_READ_ID_BYTES*MDK_LANE_W];
  assign act_hdr_wr_data[MDK_HDR_CTX*MDK_LANE_W+:MDK_LANE_W] = ctx_low_lane;
  assign act_hdr_wr_data[(MDK_HDR_CTX+1)*MDK_LANE_W+:MDK_LANE_W] = ctx_high_lane;
  assign act_hdr_wr_data[MDK_HDR_OUTCOME*MDK_LANE_W+:MDK_LANE_W] = outcome_lane;
  assign act_hdr_wr_data[MDK_HDR_PROFILE*MDK_LANE_W+:MDK_LANE_W] = profile_lane;
  assign act_hdr_wr_data[MDK_HDR_LEN0*MDK_LANE_W+:MDK_LANE_W] = lane_of(trim0_field[0+:BYTE_W]);
  assign act_hdr_wr_data[(MDK_HDR_LEN0+1)*MDK_LANE_W+:MDK_LANE_W] = lane_of(
      trim0_field[BYTE_W+:BYTE_W]
  );
  assign act_hdr_wr_data[MDK_HDR_LEN1*MDK_LANE_W+:MDK_LANE_W] = lane_of(trim1_field[0+:BYTE_W]);
  assign act_hdr_wr_data[(MDK_HDR_LEN1+1)*MDK_LANE_W+:MDK_LANE_W] = lane_of(
      trim1_field[BYTE_W+:BYTE_W]
  );
  assign act_hdr_wr_data[MDK_HDR_UMI*MDK_LANE_W+:UMI_W] = umi_held;

  function [MDK_LANE_W-1:0] lane_of;
    input [BYTE_W-1:0] value;
    begin
      lane_of = {~^value, value};
    end
  endfunction

endmodule
