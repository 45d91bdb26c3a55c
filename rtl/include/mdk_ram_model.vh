// behavioral contents and test hooks
  integer init_word;

  // every bit is flipped with probability one half, which gives random data
  // whatever the input
  function [WIDTH-1:0] scramble(input [WIDTH-1:0] data);
    integer             draw_bit;
    reg     [     31:0] draw;
    reg     [WIDTH-1:0] word;
    begin
      draw = 32'd0;
      for (draw_bit = 0; draw_bit < WIDTH; draw_bit = draw_bit + 1) begin
        if (draw_bit[4:0] == 5'd0) draw = $urandom;
        word[draw_bit] = data[draw_bit] ^ draw[draw_bit[4:0]];
      end
      scramble = word;
    end
  endfunction

  // parameter checks and random contents
  initial begin
    if (MACRO_WIDTH == 0 || MACRO_ADDR_W == 0) $fatal(1, "%m: unknown macro %0s", MACRO);
    if (DEPTH > 1 && ADDR_W != $clog2(DEPTH))
      $fatal(1, "%m: ADDR_W %0d for depth %0d", ADDR_W, DEPTH);
    for (init_word = 0; init_word < DEPTH; init_word = init_word + 1) begin
      mem[init_word] = scramble({WIDTH{1'b0}});
    end
  end

  // test hooks
  task flip_bit(input integer addr, input integer bit_index);
    begin
      if (addr < 0 || addr >= DEPTH || bit_index < 0 || bit_index >= WIDTH) begin
        $fatal(1, "%m: flip_bit(%0d, %0d) out of range", addr, bit_index);
      end
      mem[addr][bit_index] = ~mem[addr][bit_index];
    end
  endtask

  task poke(input integer addr, input [WIDTH-1:0] data);
    begin
      if (addr < 0 || addr >= DEPTH) $fatal(1, "%m: poke(%0d) out of range", addr);
      mem[addr] = data;
    end
  endtask

  function [WIDTH-1:0] peek(input integer addr);
    begin
      if (addr < 0 || addr >= DEPTH) $fatal(1, "%m: peek(%0d) out of range", addr);
      peek = mem[addr];
    end
  endfunction
