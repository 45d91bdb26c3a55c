module mdk_adp_start (
    adp_class_s0,
    adp_cfg_code,
    adp_cfg_thr,
    adp_pass_s0
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"

  localparam integer CLASSES = 6;
  localparam integer CODE_W = MDK_ADP_MAX * CLASSES;
  localparam integer PART = 3;
  localparam integer PARTS = MDK_ADP_MAX / PART;
  localparam integer PART_CNT_W = $clog2(PARTS + 1);
  localparam integer CNT_W = $clog2(MDK_ADP_MAX + 1);

  // window lanes from this start on, the start lane first
  input wire [MDK_ADP_MAX*CLASSES-1:0] adp_class_s0;

  // adapter and threshold of the slot's read
  input wire [CODE_W-1:0] adp_cfg_code;
  input wire [MDK_ADP_LEN_W-1:0] adp_cfg_thr;

  output wire adp_pass_s0;

  // mismatches
  reg [MDK_ADP_MAX-1:0] adp_miss_s0;
  integer pos;

  // count
  reg [PARTS-1:0] adp_sum_s0;
  reg [PARTS-1:0] adp_carry_s0;
  reg [PART_CNT_W-1:0] adp_sum_cnt_s0;
  reg [PART_CNT_W-1:0] adp_carry_cnt_s0;
  wire [CNT_W-1:0] adp_cnt_s0;
  integer part;

  always @* begin
    for (pos = 0; pos < MDK_ADP_MAX; pos = pos + 1) begin
      adp_miss_s0[pos] = ~|(adp_class_s0[CLASSES*pos+:CLASSES] &
                            adp_cfg_code[CLASSES*pos+:CLASSES]);
    end
  end

  // mismatch count
  always @* begin
    for (part = 0; part < PARTS; part = part + 1) begin
      adp_sum_s0[part] = ^adp_miss_s0[PART*part+:PART];
      adp_carry_s0[part] = (adp_miss_s0[PART*part] && adp_miss_s0[PART*part+1]) ||
          (adp_miss_s0[PART*part] && adp_miss_s0[PART*part+2]) ||
          (adp_miss_s0[PART*part+1] && adp_miss_s0[PART*part+2]);
    end
    adp_sum_cnt_s0   = {PART_CNT_W{1'b0}};
    adp_carry_cnt_s0 = {PART_CNT_W{1'b0}};
    for (part = 0; part < PARTS; part = part + 1) begin
      adp_sum_cnt_s0   = adp_sum_cnt_s0 + {{PART_CNT_W - 1{1'b0}}, adp_sum_s0[part]};
      adp_carry_cnt_s0 = adp_carry_cnt_s0 + {{PART_CNT_W - 1{1'b0}}, adp_carry_s0[part]};
    end
  end

  assign adp_cnt_s0 = {{CNT_W - PART_CNT_W{1'b0}}, adp_sum_cnt_s0} +
      {{CNT_W - PART_CNT_W - 1{1'b0}}, adp_carry_cnt_s0, 1'b0};

  assign adp_pass_s0 = adp_cnt_s0 <= adp_cfg_thr;

endmodule
