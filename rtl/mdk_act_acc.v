module mdk_act_acc (
    clk,
    rst_n,
    act_valid_s1,
    act_sop_s1,
    act_eop_s1,
    act_comp_s1,
    act_used_s1,
    act_kept_s1,
    act_q30_s1,
    act_fill_next,
    act_hdr_wr_valid,
    act_hdr_wr_addr,
    act_hdr_wr_data,
    act_hdr_wr_slot,
    act_hdr_wr_take,
    act_alloc,
    act_alloc_slot,
    act_alloc_row,
    act_close,
    act_close_slot,
    act_close_bytes,
    act_close_q30,
    act_wptr,
    act_open_rows,
    act_wb_we,
    act_wb_addr,
    act_wb_data,
    act_wb_slot,
    act_wb_hdr,
    act_wb_bad
);

  parameter integer SLOT_W = 3;

  `include "mdk_build.vh"
  `include "mdk_record.vh"

  localparam integer COUNT_W = 6;
  localparam integer FILL_W = 5;
  localparam [MDK_LANE_W-1:0] PAD_LANE = {1'b1, 8'h00};

  input wire clk;
  input wire rst_n;

  // compacted beats
  input wire act_valid_s1;
  input wire act_sop_s1;
  input wire act_eop_s1;
  input wire [MDK_BEAT_W-1:0] act_comp_s1;
  input wire [MDK_LANES-1:0] act_used_s1;
  input wire [COUNT_W-1:0] act_kept_s1;
  input wire [COUNT_W-1:0] act_q30_s1;
  output wire [FILL_W-1:0] act_fill_next;

  // header rows
  input wire act_hdr_wr_valid;
  input wire [MDK_WB_ROW_W-1:0] act_hdr_wr_addr;
  input wire [MDK_BEAT_W-1:0] act_hdr_wr_data;
  input wire [SLOT_W-1:0] act_hdr_wr_slot;
  output wire act_hdr_wr_take;

  // record events
  output wire act_alloc;
  output wire [SLOT_W-1:0] act_alloc_slot;
  output wire [MDK_WB_ROW_W-1:0] act_alloc_row;
  output wire act_close;
  output wire [SLOT_W-1:0] act_close_slot;
  output wire [MDK_POS_W-1:0] act_close_bytes;
  output wire [MDK_POS_W-1:0] act_close_q30;
  output reg [MDK_WB_ROW_W:0] act_wptr;
  output reg [COUNT_W-1:0] act_open_rows;

  // write port
  output wire act_wb_we;
  output wire [MDK_WB_ROW_W-1:0] act_wb_addr;
  output wire [MDK_BEAT_W-1:0] act_wb_data;
  output wire [SLOT_W-1:0] act_wb_slot;
  output wire act_wb_hdr;
  output wire act_wb_bad;

  // accumulator state
  reg  [    FILL_W-1:0] fill;
  reg  [MDK_BEAT_W-1:0] part;
  reg                   flush_due;
  reg  [    SLOT_W-1:0] rec_slot;
  reg  [    SLOT_W-1:0] next_slot;
  wire [ MDK_POS_W-1:0] rec_bytes;
  wire [ MDK_POS_W-1:0] rec_q30;

  // row decisions
  wire [   COUNT_W-1:0] sum;
  wire                  body;
  wire                  full;
  wire                  rest_zero;
  wire                  flush_now;
  wire                  flush_later;
  wire                  emit;

  assign sum = {1'b0, fill} + act_kept_s1;
  assign body = act_valid_s1 && !act_sop_s1;
  assign full = sum[FILL_W];
  assign rest_zero = (sum[FILL_W-1:0] == {FILL_W{1'b0}});
  assign flush_now = body && act_eop_s1 && !full && !rest_zero;
  assign flush_later = body && act_eop_s1 && full && !rest_zero;
  assign emit = (body && full) || flush_now || flush_due;

  // fill for the lane stage
  assign act_fill_next = flush_due ? {FILL_W{1'b0}} :
      !body ? fill :
      (act_eop_s1 && !flush_later) ? {FILL_W{1'b0}} : sum[FILL_W-1:0];

  // merge below the fill count
  // a flush row pads above the fill count, and the partial row keeps its lanes
  // below it unless the beat filled a whole row
  wire [MDK_BEAT_W-1:0] emit_data;
  wire [MDK_BEAT_W-1:0] part_next;

  genvar lane;
  generate
    for (lane = 0; lane < MDK_LANES; lane = lane + 1) begin : gen_merge
      wire below;
      wire take_comp;
      wire take_pad;
      wire keep_part;
      wire [MDK_LANE_W-1:0] part_lane;
      wire [MDK_LANE_W-1:0] comp_lane;

      assign below = lane < fill;
      assign take_comp = !below && !flush_due && act_used_s1[lane];
      assign take_pad = !below && !take_comp;
      assign keep_part = below && !full;
      assign part_lane = part[lane*MDK_LANE_W+:MDK_LANE_W];
      assign comp_lane = act_comp_s1[lane*MDK_LANE_W+:MDK_LANE_W];
      assign emit_data[lane*MDK_LANE_W+:MDK_LANE_W] = (part_lane & {MDK_LANE_W{below}}) |
          (comp_lane & {MDK_LANE_W{take_comp}}) | (PAD_LANE & {MDK_LANE_W{take_pad}});
      assign part_next[lane*MDK_LANE_W+:MDK_LANE_W] = (part_lane & {MDK_LANE_W{keep_part}}) |
          (comp_lane & {MDK_LANE_W{!keep_part}});
    end
  endgenerate

  // record events
  wire [MDK_POS_W-1:0] beat_bytes;
  wire [MDK_POS_W-1:0] beat_q30;

  assign beat_bytes = {{(MDK_POS_W - COUNT_W) {1'b0}}, act_kept_s1};
  assign beat_q30 = {{(MDK_POS_W - COUNT_W) {1'b0}}, act_q30_s1};
  assign act_alloc = act_valid_s1 && act_sop_s1;
  assign act_alloc_slot = next_slot;
  assign act_alloc_row = act_wptr[MDK_WB_ROW_W-1:0] + {{(MDK_WB_ROW_W - 1) {1'b0}}, emit};
  assign act_close = (body && act_eop_s1 && !flush_later) || flush_due;
  assign act_close_slot = rec_slot;
  assign act_close_bytes = flush_due ? rec_bytes : rec_bytes + beat_bytes;
  assign act_close_q30 = flush_due ? rec_q30 : rec_q30 + beat_q30;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill          <= {FILL_W{1'b0}};
      flush_due     <= 1'b0;
      rec_slot      <= {SLOT_W{1'b0}};
      next_slot     <= {SLOT_W{1'b0}};
      act_wptr      <= {(MDK_WB_ROW_W + 1) {1'b0}};
      act_open_rows <= {COUNT_W{1'b0}};
    end else begin
      act_wptr <= act_wptr + {{MDK_WB_ROW_W{1'b0}}, emit} + {{MDK_WB_ROW_W{1'b0}}, act_alloc};

      if (act_alloc) begin
        rec_slot      <= next_slot;
        next_slot     <= next_slot + 1'b1;
        act_open_rows <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end else if (act_close) begin
        act_open_rows <= {COUNT_W{1'b0}};
      end else if (emit) begin
        act_open_rows <= act_open_rows + 1'b1;
      end

      fill <= act_fill_next;
      if (flush_due) flush_due <= 1'b0;
      else if (body) flush_due <= flush_later;
    end
  end

  // partial row and record sums
  // the partial row is loaded every cycle. it is read only in the cycle after
  // a body beat, because a record's body beats come without a gap
  always @(posedge clk) begin
    part <= part_next;
  end

  mdk_greg #(
      .WIDTH(2 * MDK_POS_W),
      .RESET(0)
  ) u_sums (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(act_alloc || body),
      .reg_d (act_alloc ? {2 * MDK_POS_W{1'b0}} : {rec_bytes + beat_bytes, rec_q30 + beat_q30}),
      .reg_q ({rec_bytes, rec_q30})
  );

  // write port
  // a ready header takes the port at once, and a body row emitted in the same
  // cycle waits one cycle in the skid row, so a header never waits a whole
  // record behind body rows. a record's last row can still be in the skid when
  // it closes, but its header is built a cycle later and cannot pass it
  reg                     skid_valid;
  reg  [MDK_WB_ROW_W-1:0] skid_addr;
  reg  [  MDK_BEAT_W-1:0] skid_data;
  reg  [      SLOT_W-1:0] skid_slot;
  wire                    to_skid;

  assign act_hdr_wr_take = act_hdr_wr_valid && !skid_valid;
  assign to_skid = emit && (skid_valid || act_hdr_wr_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
    end else begin
      skid_valid <= to_skid;
    end
  end

  always @(posedge clk) begin
    skid_addr <= act_wptr[MDK_WB_ROW_W-1:0];
    skid_data <= emit_data;
    skid_slot <= rec_slot;
  end

  // the port is driven straight from the skid, the header builder or the
  // merge, because the write buffer registers it
  wire take_header;
  wire take_merge;

  assign take_header = act_hdr_wr_valid && !skid_valid;
  assign take_merge = !act_hdr_wr_valid && !skid_valid;
  assign act_wb_we = emit || act_hdr_wr_valid || skid_valid;
  assign act_wb_hdr = act_hdr_wr_take;
  assign act_wb_addr = (skid_addr & {MDK_WB_ROW_W{skid_valid}}) |
      (act_hdr_wr_addr & {MDK_WB_ROW_W{take_header}}) |
      (act_wptr[MDK_WB_ROW_W-1:0] & {MDK_WB_ROW_W{take_merge}});
  assign act_wb_data = (skid_data & {MDK_BEAT_W{skid_valid}}) |
      (act_hdr_wr_data & {MDK_BEAT_W{take_header}}) | (emit_data & {MDK_BEAT_W{take_merge}});
  assign act_wb_slot = (skid_slot & {SLOT_W{skid_valid}}) |
      (act_hdr_wr_slot & {SLOT_W{take_header}}) | (rec_slot & {SLOT_W{take_merge}});

  // output parity check
  wire [MDK_LANES-1:0] lane_bad;

  generate
    for (lane = 0; lane < MDK_LANES; lane = lane + 1) begin : gen_check
      assign lane_bad[lane] = ~^act_wb_data[lane*MDK_LANE_W+:MDK_LANE_W];
    end
  endgenerate

  assign act_wb_bad = act_wb_we && |lane_bad;

endmodule
