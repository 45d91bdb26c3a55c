// These models replace the platform's flops so that every flop of the netlist
// loads through a nonblocking assignment. The platform models keep the state in
// UDPs, which Verilator updates at once, and a flop that feeds a clock gate
// enable is evaluated with the clock logic ahead of all other flops, which then
// sample its new value.

module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) Q <= D;

endmodule

module DFFASRHQNx1_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire RESETN,
    input  wire SETN,
    input  wire CLK
);

  // set wins, as in the platform model
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

endmodule
