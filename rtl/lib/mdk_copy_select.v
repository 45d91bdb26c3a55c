module mdk_copy_select #(
    parameter integer WIDTH = 8
) (
    input  wire [      2:0] copy_ok,
    input  wire [WIDTH-1:0] copy_a,
    input  wire [WIDTH-1:0] copy_b,
    input  wire [WIDTH-1:0] copy_c,
    output reg  [WIDTH-1:0] copy_value
);

  wire [WIDTH-1:0] copy_vote;

  // The first copy that passes its check is used. With none passing, each
  // bit is taken by majority, which is still right unless two copies took an
  // upset in the same bit.
  assign copy_vote = (copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c);

  always @(*) begin
    if (copy_ok[0]) copy_value = copy_a;
    else if (copy_ok[1]) copy_value = copy_b;
    else if (copy_ok[2]) copy_value = copy_c;
    else copy_value = copy_vote;
  end

endmodule
