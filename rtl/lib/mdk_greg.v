module mdk_greg #(
    parameter integer WIDTH = 8,
    parameter integer RESET = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             reg_en,
    input  wire [WIDTH-1:0] reg_d,
    output wire [WIDTH-1:0] reg_q
);

  reg  [WIDTH-1:0] reg_value;
  wire             reg_clk;
  wire             reg_load;

  // the enable view is the same register as a load enable on clk, for proofs and
  // equivalence runs, which put every flop on one global clock
`ifdef MDK_ENABLE_VIEW
  assign reg_clk  = clk;
  assign reg_load = reg_en | ~rst_n;
`else
  mdk_clk_gate u_gate (
      .clk      (clk),
      .gate_en  (reg_en),
      .gate_test(~rst_n),
      .gate_clk (reg_clk)
  );

  assign reg_load = 1'b1;
`endif

  generate
    if (RESET != 0) begin : gen_reset
      always @(posedge reg_clk or negedge rst_n) begin
        if (!rst_n) reg_value <= RESET_VALUE;
        else if (reg_load) reg_value <= reg_d;
      end
    end else begin : gen_plain
      always @(posedge reg_clk) begin
        if (reg_load) reg_value <= reg_d;
      end
    end
  endgenerate

  assign reg_q = reg_value;

endmodule
