module tb_mdk_clk_gate;

  localparam integer WIDTH = 12;
  localparam [WIDTH-1:0] RESET_VALUE = 12'ha5c;

  reg              clk = 1'b0;
  // starts low with no falling edge, as a reset synchronizer that powers up at 0
  reg              rst_n = 1'b0;
  reg              gate_en;
  reg              reg_en;
  reg  [WIDTH-1:0] reg_d;
  wire             gate_clk;
  wire [WIDTH-1:0] reg_q;
  wire [WIDTH-1:0] plain_q;
  integer          gated_edges;
  integer          errors;
  integer          cycle;
  reg  [WIDTH-1:0] model_q;
  reg  [WIDTH-1:0] plain_model_q;

  always #5 clk = ~clk;

  mdk_clk_gate u_gate (
      .clk      (clk),
      .gate_en  (gate_en),
      .gate_test(1'b0),
      .gate_clk (gate_clk)
  );

  mdk_greg #(
      .WIDTH      (WIDTH),
      .RESET      (1),
      .RESET_VALUE(RESET_VALUE)
  ) u_reset_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(reg_en),
      .reg_d (reg_d),
      .reg_q (reg_q)
  );

  mdk_greg #(
      .WIDTH(WIDTH),
      .RESET(0)
  ) u_plain_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(reg_en),
      .reg_d (reg_d),
      .reg_q (plain_q)
  );

  initial gated_edges = 0;
  always @(posedge gate_clk) gated_edges = gated_edges + 1;

  `include "mdk_tb_random.svh"

  mdk_tb_random load_random = new("load");

  task automatic check(input ok, input [8*48-1:0] what);
    if (!ok) begin
      errors = errors + 1;
      $display("ERROR: %0s at cycle %0d", what, cycle);
    end
  endtask

  initial begin
    errors  = 0;
    cycle   = 0;
    gate_en = 1'b0;
    reg_en  = 1'b0;
    reg_d   = {WIDTH{1'b0}};

    // reset with the enable held low throughout
    repeat (3) @(posedge clk);
    check(reg_q == RESET_VALUE, "gated register not reset");
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    check(reg_q == RESET_VALUE, "gated register left its reset value");

    // enable pulses while the clock is high never reach the gated clock
    gated_edges = 0;
    repeat (8) begin
      @(posedge clk);
      #1 gate_en = 1'b1;
      #3 gate_en = 1'b0;
    end
    @(negedge clk);
    check(gated_edges == 0, "gated clock pulsed for a high-phase enable");

    // an enable set before the low phase ends gives exactly one edge
    @(posedge clk);
    gate_en <= 1'b1;
    @(posedge clk);
    gate_en <= 1'b0;
    repeat (2) @(posedge clk);
    check(gated_edges == 1, "gated clock edge count");

    // random loads and holds against model registers
    // the plain register loaded zeros while the reset held its gate open
    model_q = RESET_VALUE;
    plain_model_q = {WIDTH{1'b0}};
    for (cycle = 0; cycle < 400; cycle = cycle + 1) begin
      @(posedge clk);
      #2;
      check(reg_q == model_q, "gated register differs from its model");
      check(plain_q == plain_model_q, "plain gated register differs");
      reg_en = (load_random.next() & 3) == 0;
      reg_d  = WIDTH'(load_random.next());
      if (reg_en) begin
        model_q = reg_d;
        plain_model_q = reg_d;
      end
    end

    if (errors == 0) $display("tb_mdk_clk_gate: PASS");
    else $display("tb_mdk_clk_gate: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
