module mdk_clk_gate (
    input  wire clk,
    input  wire gate_en,
    input  wire gate_test,
    output wire gate_clk
);

`ifdef MDK_SYNTH_MACROS

  // the platform's DONT_USE list only keeps the mapper from choosing this cell
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (gate_en),
      .SE  (gate_test),
      .GCLK(gate_clk)
  );

`else

  reg gate_open_l;

  // low-transparent enable latch
  always @(clk or gate_en or gate_test) begin
    if (!clk) gate_open_l = gate_en | gate_test;
  end

  assign gate_clk = clk & gate_open_l;

`endif

endmodule
