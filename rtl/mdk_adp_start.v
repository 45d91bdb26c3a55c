module mdk_adp_start (
    adp_class_s0,
    adp_cfg_code,
    adp_cfg_threshold,
    adp_pass_s0
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"

  localparam integer CLASSES = 5;
  localparam integer CLASS_OUTSIDE = 4;
  localparam integer BASES = 4;
  localparam integer CODE_BITS = 6;
  localparam integer CODE_ANY = 4;
  localparam integer CODE_OUTSIDE = 5;
  localparam integer CODE_W = MDK_ADP_MAX * CODE_BITS;
  localparam integer PART = 3;
  localparam integer PARTS = MDK_ADP_MAX / PART;
  localparam integer TRIPLES = (PARTS + 1) / PART;
  localparam integer COUNT_W = $clog2(MDK_ADP_MAX + 1);

  // window lanes from this start on, the start lane first
  input wire [MDK_ADP_MAX*CLASSES-1:0] adp_class_s0;

  // slot adapter and threshold
  input wire [CODE_W-1:0] adp_cfg_code;
  input wire [MDK_ADP_LEN_W-1:0] adp_cfg_threshold;

  output wire adp_pass_s0;

  // matches
  reg [MDK_ADP_MAX-1:0] adp_good_s0;
  integer pos;

  // count tree
  wire [PARTS-1:0] adp_a_sum;
  wire [PARTS-1:0] adp_a_carry;
  wire [TRIPLES-1:0] adp_b1_sum_n;
  wire [TRIPLES-1:0] adp_b1_carry_n;
  wire [TRIPLES-1:0] adp_b2_sum_n;
  wire [TRIPLES-1:0] adp_b2_carry_n;
  wire adp_c1_carry;
  wire [1:0] adp_c2_sum;
  wire [1:0] adp_c2_carry;
  wire adp_c4_sum;
  wire adp_c4_carry;
  wire adp_d2_carry_n;
  wire adp_d4_sum_n;
  wire adp_d4_carry_n;
  wire [PARTS:0] adp_a_sum_pad;
  wire [PARTS:0] adp_a_carry_pad;
  wire [COUNT_W-1:0] adp_threshold_n;
  wire adp_e8_carry;
  wire adp_e8_sum_n;
  wire adp_e16_carry_n;
  wire adp_e8_both;

  // sums left alone in the three lowest columns cannot carry, so only the
  // carries out of them are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire adp_c1_sum;
  wire adp_d2_sum_n;
  wire adp_e4_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (pos = 0; pos < MDK_ADP_MAX; pos = pos + 1) begin
      adp_good_s0[pos] = adp_cfg_code[CODE_BITS*pos+CODE_ANY] ||
          |(adp_class_s0[CLASSES*pos+:BASES] & adp_cfg_code[CODE_BITS*pos+:BASES]) ||
          (adp_class_s0[CLASSES*pos+CLASS_OUTSIDE] && adp_cfg_code[CODE_BITS*pos+CODE_OUTSIDE]);
    end
  end

  // the tree counts mismatches from match bits, and every adder inverts both
  // outputs, so the first level gives true mismatch sums and the levels
  // alternate in polarity from there. the threshold joins the tree as
  // 31 - threshold in the free inputs where it can, so a start passes when
  // the sum stays below 32
  assign adp_threshold_n = ~adp_cfg_threshold;

  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_a
      mdk_adp_fa u_fa (
          .fa_a      (adp_good_s0[PART*part]),
          .fa_b      (adp_good_s0[PART*part+1]),
          .fa_c      (adp_good_s0[PART*part+2]),
          .fa_sum_n  (adp_a_sum[part]),
          .fa_carry_n(adp_a_carry[part])
      );
    end

    assign adp_a_sum_pad   = {adp_threshold_n[0], adp_a_sum};
    assign adp_a_carry_pad = {adp_threshold_n[1], adp_a_carry};

    for (part = 0; part < TRIPLES; part = part + 1) begin : g_b
      mdk_adp_fa u_fa1 (
          .fa_a      (adp_a_sum_pad[PART*part]),
          .fa_b      (adp_a_sum_pad[PART*part+1]),
          .fa_c      (adp_a_sum_pad[PART*part+2]),
          .fa_sum_n  (adp_b1_sum_n[part]),
          .fa_carry_n(adp_b1_carry_n[part])
      );
      mdk_adp_fa u_fa2 (
          .fa_a      (adp_a_carry_pad[PART*part]),
          .fa_b      (adp_a_carry_pad[PART*part+1]),
          .fa_c      (adp_a_carry_pad[PART*part+2]),
          .fa_sum_n  (adp_b2_sum_n[part]),
          .fa_carry_n(adp_b2_carry_n[part])
      );
    end
  endgenerate

  mdk_adp_fa u_c1 (
      .fa_a      (adp_b1_sum_n[0]),
      .fa_b      (adp_b1_sum_n[1]),
      .fa_c      (adp_b1_sum_n[2]),
      .fa_sum_n  (adp_c1_sum),
      .fa_carry_n(adp_c1_carry)
  );

  mdk_adp_fa u_c2a (
      .fa_a      (adp_b1_carry_n[0]),
      .fa_b      (adp_b1_carry_n[1]),
      .fa_c      (adp_b1_carry_n[2]),
      .fa_sum_n  (adp_c2_sum[0]),
      .fa_carry_n(adp_c2_carry[0])
  );

  mdk_adp_fa u_c2b (
      .fa_a      (adp_b2_sum_n[0]),
      .fa_b      (adp_b2_sum_n[1]),
      .fa_c      (adp_b2_sum_n[2]),
      .fa_sum_n  (adp_c2_sum[1]),
      .fa_carry_n(adp_c2_carry[1])
  );

  mdk_adp_fa u_c4 (
      .fa_a      (adp_b2_carry_n[0]),
      .fa_b      (adp_b2_carry_n[1]),
      .fa_c      (adp_b2_carry_n[2]),
      .fa_sum_n  (adp_c4_sum),
      .fa_carry_n(adp_c4_carry)
  );

  mdk_adp_fa u_d2 (
      .fa_a      (adp_c1_carry),
      .fa_b      (adp_c2_sum[0]),
      .fa_c      (adp_c2_sum[1]),
      .fa_sum_n  (adp_d2_sum_n),
      .fa_carry_n(adp_d2_carry_n)
  );

  mdk_adp_fa u_d4 (
      .fa_a      (adp_c2_carry[0]),
      .fa_b      (adp_c2_carry[1]),
      .fa_c      (adp_c4_sum),
      .fa_sum_n  (adp_d4_sum_n),
      .fa_carry_n(adp_d4_carry_n)
  );

  mdk_adp_fa u_e4 (
      .fa_a      (adp_d2_carry_n),
      .fa_b      (adp_d4_sum_n),
      .fa_c      (!adp_threshold_n[2]),
      .fa_sum_n  (adp_e4_sum),
      .fa_carry_n(adp_e8_carry)
  );

  mdk_adp_fa u_e8 (
      .fa_a      (adp_c4_carry),
      .fa_b      (adp_e8_carry),
      .fa_c      (adp_threshold_n[3]),
      .fa_sum_n  (adp_e8_sum_n),
      .fa_carry_n(adp_e16_carry_n)
  );

  // the lower columns sum to at most 15, so the total reaches 32 exactly
  // when two of the three weight-16 terms are set
  assign adp_e8_both = !adp_e8_sum_n && !adp_d4_carry_n;
  assign adp_pass_s0 = !((!adp_e16_carry_n && adp_threshold_n[4]) ||
                         (!adp_e16_carry_n && adp_e8_both) ||
                         (adp_threshold_n[4] && adp_e8_both));

endmodule
