module mdk_adp_fa (
    input  wire fa_a,
    input  wire fa_b,
    input  wire fa_c,
    output wire fa_sum_n,
    output wire fa_carry_n
);

`ifdef MDK_SYNTH_MACROS

  // the mapper does not use multi-output cells, so the full adder of the
  // mismatch counts is placed by name. both outputs are inverted
  FAx1_ASAP7_75t_R u_fa (
      .A  (fa_a),
      .B  (fa_b),
      .CI (fa_c),
      .SN (fa_sum_n),
      .CON(fa_carry_n)
  );

`else

  assign fa_sum_n   = !(fa_a ^ fa_b ^ fa_c);
  assign fa_carry_n = !((fa_a && fa_b) || (fa_a && fa_c) || (fa_b && fa_c));

`endif

endmodule
