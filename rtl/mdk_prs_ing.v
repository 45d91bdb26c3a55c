module mdk_prs_ing (
    clk,
    rst_n,
    prs_cfg_template_offset,
    prs_cfg_idx_rotation,
    prs_cfg_idx_rotation_n,
    prs_cfg_idx_beat,
    prs_cfg_idx_wrap,
    prs_cfg_idx_used,
    prs_cfg_idx_half_a,
    prs_cfg_idx_half_b,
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
    prs_err_valid,
    prs_err_index,
    prs_err_seq,
    prs_ing_busy
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"

  localparam integer START_W = MDK_POS_W + 1;
  localparam integer READS = 2;
  localparam integer LANE_SEL_W = 5;
  localparam integer BEAT_SEL_W = START_W - LANE_SEL_W + 1;
  localparam integer OFFSET_W = START_W;
  localparam integer POS0_W = MDK_POS_W + 1;
  localparam integer HALF_LEN_W = 3;
  localparam integer HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam integer HALVES_NO_CALL_W = MDK_BC_TABLES * MDK_HALF_MAX;

  // per lane: base, no-call, parity error
  localparam integer INFO_W = MDK_BASE_W + 2;
  localparam integer INFO_NO_CALL = MDK_BASE_W;
  localparam integer INFO_PERR = MDK_BASE_W + 1;
  localparam integer SLOTS_W = MDK_INDEX_MAX * INFO_W;

  input wire clk;
  input wire rst_n;

  // configuration
  input wire [READS*OFFSET_W-1:0] prs_cfg_template_offset;
  input wire [READS*LANE_SEL_W-1:0] prs_cfg_idx_rotation;
  input wire [READS*LANE_SEL_W-1:0] prs_cfg_idx_rotation_n;
  input wire [READS*BEAT_SEL_W-1:0] prs_cfg_idx_beat;
  input wire [READS*MDK_INDEX_MAX-1:0] prs_cfg_idx_wrap;
  input wire [READS*MDK_INDEX_MAX-1:0] prs_cfg_idx_used;
  input wire [READS*HALF_LEN_W-1:0] prs_cfg_idx_half_a;
  input wire [READS*HALF_LEN_W-1:0] prs_cfg_idx_half_b;

  // ingress beats
  input wire ing_beat_valid;
  input wire [MDK_BEAT_W-1:0] ing_beat_data;
  input wire ing_beat_sop;
  input wire ing_beat_eop;
  input wire [MDK_BEAT_NUM_W-1:0] ing_beat_num;
  input wire ing_rec_abort;
  input wire [MDK_SEQ_W-1:0] ing_rec_seq;

  // index halves
  output reg prs_idx_valid;
  output reg [HALVES_W-1:0] prs_idx_half;
  output reg [HALVES_NO_CALL_W-1:0] prs_idx_no_call;
  output reg [MDK_SEQ_W-1:0] prs_idx_seq;
  output reg prs_idx_perr;

  // beats to the adapter finder
  output reg prs_adp_valid;
  output reg [MDK_BEAT_W-1:0] prs_adp_data;
  output reg prs_adp_sop;
  output reg prs_adp_eop;
  output reg prs_adp_abort;
  output reg [READS*POS0_W-1:0] prs_adp_pos0;

  // index parity errors
  output reg prs_err_valid;
  output reg [MDK_ERR_INDEX_W-1:0] prs_err_index;
  output reg [MDK_SEQ_W-1:0] prs_err_seq;
  output wire prs_ing_busy;

  wire [      MDK_LANES*INFO_W-1:0] prs_info_i0;
  wire [         READS*SLOTS_W-1:0] prs_rotated_i0;
  wire [         READS*SLOTS_W-1:0] prs_slot_i1;
  reg  [   READS*MDK_INDEX_MAX-1:0] prs_take_i0;
  reg                               prs_perr_i0;
  reg  [            BEAT_SEL_W-1:0] prs_beat_first;
  reg  [                 READS-1:0] prs_in_first;
  reg  [                 READS-1:0] prs_in_next;
  reg                               prs_record_perr;
  reg                               prs_eop_i1;
  reg  [             MDK_SEQ_W-1:0] prs_seq_i1;
  reg  [          READS*POS0_W-1:0] prs_pos0_i0;
  reg  [              OFFSET_W-1:0] prs_pos_lane0;
  reg  [              OFFSET_W-1:0] prs_pos_difference;
  reg  [              HALVES_W-1:0] prs_half_calc;
  reg  [      HALVES_NO_CALL_W-1:0] prs_half_no_call_calc;
  reg  [            HALF_LEN_W-1:0] prs_half_a;
  reg  [READS*(MDK_HALF_MAX+1)-1:0] prs_half_pick;
  reg  [            HALF_LEN_W-1:0] prs_half_b;
  reg  [                INFO_W-1:0] prs_slot_info;
  genvar lane;
  genvar index_read;
  genvar slot_index;

  // lane info
  generate
    for (lane = 0; lane < MDK_LANES; lane = lane + 1) begin : gen_info
      assign prs_info_i0[INFO_W*lane+:MDK_BASE_W] = ing_beat_data[MDK_LANE_W*lane+:MDK_BASE_W];
      assign prs_info_i0[INFO_W*lane+INFO_NO_CALL] =
          ing_beat_data[MDK_LANE_W*lane+MDK_BASE_W+:MDK_QUAL_W] == {MDK_QUAL_W{1'b0}};
      assign prs_info_i0[INFO_W*lane+INFO_PERR] = ~^ing_beat_data[MDK_LANE_W*lane+:MDK_LANE_W];
    end
  endgenerate

  // index windows
  generate
    for (index_read = 0; index_read < READS; index_read = index_read + 1) begin : gen_window
      mdk_prs_rot #(
          .LANE_W   (INFO_W),
          .OUT_LANES(MDK_INDEX_MAX)
      ) u_rot (
          .prs_rot_in      (prs_info_i0),
          .prs_rot_amount  (prs_cfg_idx_rotation[LANE_SEL_W*index_read+:LANE_SEL_W]),
          .prs_rot_amount_n(prs_cfg_idx_rotation_n[LANE_SEL_W*index_read+:LANE_SEL_W]),
          .prs_rot_out     (prs_rotated_i0[SLOTS_W*index_read+:SLOTS_W])
      );
    end
  endgenerate

  // a slot is taken from the first beat of the read, or from the next beat
  // once the window has wrapped past lane 31
  always @(*) begin : slot_take
    integer read;
    integer slot;

    prs_perr_i0 = 1'b0;
    for (read = 0; read < READS; read = read + 1) begin
      prs_beat_first = prs_cfg_idx_beat[BEAT_SEL_W*read+:BEAT_SEL_W];
      prs_in_first[read] = ing_beat_valid &&
          ({{(BEAT_SEL_W - MDK_BEAT_NUM_W) {1'b0}}, ing_beat_num} == prs_beat_first);
      prs_in_next[read] = ing_beat_valid &&
          ({{(BEAT_SEL_W - MDK_BEAT_NUM_W) {1'b0}}, ing_beat_num} == prs_beat_first + 1'b1);
      for (slot = 0; slot < MDK_INDEX_MAX; slot = slot + 1) begin
        prs_take_i0[MDK_INDEX_MAX*read+slot] = prs_cfg_idx_wrap[MDK_INDEX_MAX*read+slot] ?
            prs_in_next[read] : prs_in_first[read];
        prs_perr_i0 = prs_perr_i0 || (prs_take_i0[MDK_INDEX_MAX*read+slot] &&
            prs_cfg_idx_used[MDK_INDEX_MAX*read+slot] &&
            prs_rotated_i0[SLOTS_W*read+INFO_W*slot+INFO_PERR]);
      end
    end
  end

  // one gate per slot, because the slots of a read load in two different
  // beats
  generate
    for (index_read = 0; index_read < READS; index_read = index_read + 1) begin : gen_read_slots
      for (slot_index = 0; slot_index < MDK_INDEX_MAX; slot_index = slot_index + 1) begin : gen_slot
        mdk_greg #(
            .WIDTH(INFO_W),
            .RESET(0)
        ) u_slot (
            .clk   (clk),
            .rst_n (rst_n),
            .reg_en(prs_take_i0[MDK_INDEX_MAX*index_read+slot_index]),
            .reg_d (prs_rotated_i0[SLOTS_W*index_read+INFO_W*slot_index+:INFO_W]),
            .reg_q (prs_slot_i1[SLOTS_W*index_read+INFO_W*slot_index+:INFO_W])
        );
      end
    end
  endgenerate

  // record parity and end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_record_perr  <= 1'b0;
      prs_eop_i1    <= 1'b0;
      prs_err_valid <= 1'b0;
    end else begin
      if (ing_beat_valid) prs_record_perr <= (prs_record_perr && !ing_beat_sop) || prs_perr_i0;
      prs_eop_i1    <= ing_beat_valid && ing_beat_eop;
      prs_err_valid <= prs_perr_i0;
    end
  end

  always @(posedge clk) begin
    prs_seq_i1    <= ing_rec_seq;
    prs_err_index <= {{(MDK_ERR_INDEX_W - MDK_BEAT_NUM_W) {1'b0}}, ing_beat_num};
    prs_err_seq   <= ing_rec_seq;
  end

  // half B starts at the slot after half A. its offset is decoded once from
  // the static half A length, so each base takes an AND-OR of its candidate
  // slots rather than a multiplexer tree
  always @(posedge clk) begin : half_offset
    integer read;
    integer offset;

    for (read = 0; read < READS; read = read + 1) begin
      for (offset = 0; offset <= MDK_HALF_MAX; offset = offset + 1) begin
        prs_half_pick[(MDK_HALF_MAX+1)*read+offset] <=
            prs_cfg_idx_half_a[HALF_LEN_W*read+:HALF_LEN_W] == offset[HALF_LEN_W-1:0];
      end
    end
  end

  // halves
  always @(*) begin : half_build
    integer read;
    integer base;
    integer offset;

    prs_half_calc    = {HALVES_W{1'b0}};
    prs_half_no_call_calc = {HALVES_NO_CALL_W{1'b0}};
    for (read = 0; read < READS; read = read + 1) begin
      prs_half_a = prs_cfg_idx_half_a[HALF_LEN_W*read+:HALF_LEN_W];
      prs_half_b = prs_cfg_idx_half_b[HALF_LEN_W*read+:HALF_LEN_W];
      for (base = 0; base < MDK_HALF_MAX; base = base + 1) begin
        prs_slot_info = prs_slot_i1[SLOTS_W*read+INFO_W*base+:INFO_W];
        if (base < prs_half_a) begin
          prs_half_calc[MDK_HALF_KEY_W*(2*read)+MDK_BASE_W*base+:MDK_BASE_W] =
              prs_slot_info[0+:MDK_BASE_W];
          prs_half_no_call_calc[MDK_HALF_MAX*(2*read)+base] = prs_slot_info[INFO_NO_CALL];
        end
        prs_slot_info = {INFO_W{1'b0}};
        for (offset = 0; offset <= MDK_HALF_MAX; offset = offset + 1) begin
          if (prs_half_pick[(MDK_HALF_MAX+1)*read+offset]) begin
            prs_slot_info = prs_slot_info | prs_slot_i1[SLOTS_W*read+INFO_W*(base+offset)+:INFO_W];
          end
        end
        if (base < prs_half_b) begin
          prs_half_calc[MDK_HALF_KEY_W*(2*read+1)+MDK_BASE_W*base+:MDK_BASE_W] =
              prs_slot_info[0+:MDK_BASE_W];
          prs_half_no_call_calc[MDK_HALF_MAX*(2*read+1)+base] = prs_slot_info[INFO_NO_CALL];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) prs_idx_valid <= 1'b0;
    else prs_idx_valid <= prs_eop_i1;
  end

  always @(posedge clk) begin
    prs_idx_half    <= prs_half_calc;
    prs_idx_no_call <= prs_half_no_call_calc;
    prs_idx_seq     <= prs_seq_i1;
    prs_idx_perr    <= prs_record_perr;
  end

  // template positions of lane 0
  always @(*) begin : pos_calc
    integer read;

    prs_pos_lane0 = {
      {(OFFSET_W - MDK_BEAT_NUM_W - LANE_SEL_W) {1'b0}}, ing_beat_num, {LANE_SEL_W{1'b0}}
    };
    for (read = 0; read < READS; read = read + 1) begin
      prs_pos_difference = prs_pos_lane0 - prs_cfg_template_offset[OFFSET_W*read+:OFFSET_W];
      prs_pos0_i0[POS0_W*read+:POS0_W] = prs_pos_difference[POS0_W-1:0];
    end
  end

  // beats to the adapter finder
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_adp_valid <= 1'b0;
      prs_adp_sop   <= 1'b0;
      prs_adp_eop   <= 1'b0;
      prs_adp_abort <= 1'b0;
    end else begin
      prs_adp_valid <= ing_beat_valid;
      prs_adp_sop   <= ing_beat_valid && ing_beat_sop;
      prs_adp_eop   <= ing_beat_valid && ing_beat_eop;
      prs_adp_abort <= ing_rec_abort;
    end
  end

  always @(posedge clk) begin
    prs_adp_pos0 <= prs_pos0_i0;
    prs_adp_data <= ing_beat_data;
  end

  assign prs_ing_busy = prs_adp_valid || prs_adp_abort || prs_eop_i1 || prs_idx_valid ||
      prs_err_valid;

endmodule
