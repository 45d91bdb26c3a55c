// constant multiplier as signed digits, {minus, plus}, of width SIGNED_DIGITS_W
function [2*SIGNED_DIGITS_W-1:0] signed_digits;
  input [SIGNED_DIGITS_W-1:0] value;
  integer position;
  reg [SIGNED_DIGITS_W:0] rest;
  reg [SIGNED_DIGITS_W-1:0] plus;
  reg [SIGNED_DIGITS_W-1:0] minus;
  begin
    rest  = {1'b0, value};
    plus  = {SIGNED_DIGITS_W{1'b0}};
    minus = {SIGNED_DIGITS_W{1'b0}};
    for (position = 0; position < SIGNED_DIGITS_W; position = position + 1) begin
      if (rest[0] && rest[1]) begin
        minus[position] = 1'b1;
        rest = rest + 1'b1;
      end else if (rest[0]) begin
        plus[position] = 1'b1;
        rest = rest - 1'b1;
      end
      rest = rest >> 1;
    end
    signed_digits = {minus, plus};
  end
endfunction
