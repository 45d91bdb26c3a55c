module mdk_adp_start (
    adp_class_s0,
    adp_read0_s0,
    adp_read1_s0,
    adp_cfg_code,
    adp_cnt_s0
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"

  localparam integer READS = 2;
  localparam integer CLASSES = 6;
  localparam integer LANE_CLASS_W = READS * CLASSES;
  localparam integer CODE_W = MDK_ADP_MAX * CLASSES;
  localparam integer PART = 3;
  localparam integer PARTS = MDK_ADP_MAX / PART;
  localparam integer PART_CNT_W = $clog2(PARTS + 1);
  localparam integer CNT_W = $clog2(MDK_ADP_MAX + 1);

  // window lanes from this start on, the start lane first
  input wire [MDK_ADP_MAX*LANE_CLASS_W-1:0] adp_class_s0;

  // read of the start
  input wire adp_read0_s0;
  input wire adp_read1_s0;

  // adapter of each read
  input wire [READS*CODE_W-1:0] adp_cfg_code;

  output wire [CNT_W-1:0] adp_cnt_s0;

  // mismatches
  reg [MDK_ADP_MAX-1:0] adp_miss_s0;
  reg [READS-1:0] adp_good_s0;
  integer pos;
  integer read;
  integer kind;

  // count
  reg [PARTS-1:0] adp_sum_s0;
  reg [PARTS-1:0] adp_carry_s0;
  reg [PART_CNT_W-1:0] adp_sum_cnt_s0;
  reg [PART_CNT_W-1:0] adp_carry_cnt_s0;
  integer part;

  // Each lane is classed once for either read, and the start picks the class
  // of its own read.
  always @* begin
    for (pos = 0; pos < MDK_ADP_MAX; pos = pos + 1) begin
      for (read = 0; read < READS; read = read + 1) begin
        adp_good_s0[read] = 1'b0;
        for (kind = 0; kind < CLASSES; kind = kind + 1) begin
          adp_good_s0[read] = adp_good_s0[read] ||
              (adp_class_s0[LANE_CLASS_W*pos+CLASSES*read+kind] &&
               adp_cfg_code[CODE_W*read+CLASSES*pos+kind]);
        end
      end
      adp_miss_s0[pos] = !((adp_read0_s0 && adp_good_s0[0]) || (adp_read1_s0 && adp_good_s0[1]));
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

endmodule
