module mdk_adp_start (
    clk,
    adp_win_base_s0,
    adp_win_nocall_s0,
    adp_start_in_s0,
    adp_end_s0,
    adp_cfg_alen,
    adp_cfg_bases,
    adp_cfg_step,
    adp_cfg_thr,
    adp_match_s2
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"

  parameter integer START = 0;

  localparam integer READS = 2;
  localparam integer ADP_BASES_W = MDK_ADP_MAX * MDK_BASE_W;
  localparam integer WIN_W = $clog2(MDK_LANES + MDK_ADP_MAX + 1);
  localparam integer HALF = MDK_ADP_MAX / 2;
  localparam integer HALF_CNT_W = $clog2(HALF + 1);
  localparam [WIN_W-1:0] START_POS = START[WIN_W-1:0];

  input wire clk;

  // window from this start on
  input wire [ADP_BASES_W-1:0] adp_win_base_s0;
  input wire [MDK_ADP_MAX-1:0] adp_win_nocall_s0;
  input wire [READS-1:0] adp_start_in_s0;
  input wire [READS*WIN_W-1:0] adp_end_s0;

  // adapter of each read
  input wire [READS*MDK_ADP_LEN_W-1:0] adp_cfg_alen;
  input wire [READS*ADP_BASES_W-1:0] adp_cfg_bases;
  input wire [READS*MDK_ADP_MAX-1:0] adp_cfg_step;
  input wire [READS*MDK_ADP_LEN_W-1:0] adp_cfg_thr;

  output reg [READS-1:0] adp_match_s2;

  // compare
  wire adp_read_s0;
  wire [WIN_W-1:0] adp_end_sel_s0;
  wire [WIN_W-1:0] adp_dist_s0;
  wire [MDK_ADP_LEN_W-1:0] adp_alen_sel_s0;
  wire [MDK_ADP_LEN_W-1:0] adp_ovl_s0;
  wire [ADP_BASES_W-1:0] adp_bases_sel_s0;
  wire [MDK_ADP_MAX-1:0] adp_step_sel_s0;
  reg [MDK_ADP_MAX-1:0] adp_miss_s0;
  reg [HALF_CNT_W-1:0] adp_cnt_lo_s0;
  reg [HALF_CNT_W-1:0] adp_cnt_hi_s0;
  integer pos_miss;
  integer pos_cnt;

  // counts
  reg adp_valid_s1;
  reg adp_read_s1;
  reg [HALF_CNT_W-1:0] adp_cnt_lo_s1;
  reg [HALF_CNT_W-1:0] adp_cnt_hi_s1;
  wire [MDK_ADP_LEN_W-1:0] adp_cnt_s1;
  wire [MDK_ADP_LEN_W-1:0] adp_thr_sel_s1;
  wire adp_match_s1;

  // overlap of this start
  assign adp_read_s0 = adp_start_in_s0[1];
  assign adp_end_sel_s0 = adp_read_s0 ? adp_end_s0[WIN_W+:WIN_W] : adp_end_s0[0+:WIN_W];
  assign adp_alen_sel_s0 = adp_read_s0 ? adp_cfg_alen[MDK_ADP_LEN_W+:MDK_ADP_LEN_W] :
      adp_cfg_alen[0+:MDK_ADP_LEN_W];
  assign adp_bases_sel_s0 = adp_read_s0 ? adp_cfg_bases[ADP_BASES_W+:ADP_BASES_W] :
      adp_cfg_bases[0+:ADP_BASES_W];
  assign adp_step_sel_s0 = adp_read_s0 ? adp_cfg_step[MDK_ADP_MAX+:MDK_ADP_MAX] :
      adp_cfg_step[0+:MDK_ADP_MAX];
  assign adp_dist_s0 = adp_end_sel_s0 - START_POS;
  assign adp_ovl_s0 = (adp_dist_s0 >= {{WIN_W - MDK_ADP_LEN_W{1'b0}}, adp_alen_sel_s0}) ?
      adp_alen_sel_s0 : adp_dist_s0[MDK_ADP_LEN_W-1:0];

  // Positions past the read's end count the threshold steps that the shorter
  // overlap loses, so every start compares against the full-length threshold.
  always @* begin
    for (pos_miss = 0; pos_miss < MDK_ADP_MAX; pos_miss = pos_miss + 1) begin
      if (pos_miss < adp_ovl_s0) begin
        adp_miss_s0[pos_miss] = adp_win_nocall_s0[pos_miss] ||
            (adp_win_base_s0[MDK_BASE_W*pos_miss+:MDK_BASE_W] !=
             adp_bases_sel_s0[MDK_BASE_W*pos_miss+:MDK_BASE_W]);
      end else begin
        adp_miss_s0[pos_miss] = adp_step_sel_s0[pos_miss];
      end
    end
  end

  // half counts
  always @* begin
    adp_cnt_lo_s0 = {HALF_CNT_W{1'b0}};
    adp_cnt_hi_s0 = {HALF_CNT_W{1'b0}};
    for (pos_cnt = 0; pos_cnt < HALF; pos_cnt = pos_cnt + 1) begin
      adp_cnt_lo_s0 = adp_cnt_lo_s0 + {{HALF_CNT_W - 1{1'b0}}, adp_miss_s0[pos_cnt]};
      adp_cnt_hi_s0 = adp_cnt_hi_s0 + {{HALF_CNT_W - 1{1'b0}}, adp_miss_s0[HALF+pos_cnt]};
    end
  end

  always @(posedge clk) begin
    adp_valid_s1  <= |adp_start_in_s0;
    adp_read_s1   <= adp_read_s0;
    adp_cnt_lo_s1 <= adp_cnt_lo_s0;
    adp_cnt_hi_s1 <= adp_cnt_hi_s0;
  end

  // threshold
  assign adp_cnt_s1 = {1'b0, adp_cnt_lo_s1} + {1'b0, adp_cnt_hi_s1};
  assign adp_thr_sel_s1 = adp_read_s1 ? adp_cfg_thr[MDK_ADP_LEN_W+:MDK_ADP_LEN_W] :
      adp_cfg_thr[0+:MDK_ADP_LEN_W];
  assign adp_match_s1 = adp_valid_s1 && (adp_cnt_s1 <= adp_thr_sel_s1);

  always @(posedge clk) begin
    adp_match_s2 <= {adp_match_s1 && adp_read_s1, adp_match_s1 && !adp_read_s1};
  end

endmodule
