module tb_ram_sp_harness #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 1024,
    parameter integer ADDR_W = 10,
    parameter [8*24-1:0] MACRO = "fakeram7_2048x39",
    parameter integer CYCLES = 4000
) (
    input  wire    clk,
    output reg     done,
    output integer errors
);

  // macro geometry, kept apart from the wrapper on purpose
  localparam integer MACRO_WIDTH =
      (MACRO == "fakeram_256x128") ? 128 :
      (MACRO == "fakeram7_256x256") ? 256 :
      (MACRO == "fakeram7_64x256") ? 256 :
      (MACRO == "fakeram7_2048x39") ? 39 :
      (MACRO == "fakeram7_256x34") ? 34 : 32;
  localparam integer MACRO_DEPTH =
      (MACRO == "fakeram7_64x256") ? 64 : (MACRO == "fakeram7_2048x39") ? 2048 : 256;
  localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;

  reg               ram_ce;
  reg               ram_we;
  reg  [ADDR_W-1:0] ram_addr;
  reg  [ WIDTH-1:0] ram_wdata;
  wire [ WIDTH-1:0] ram_rdata;

  mdk_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .MACRO (MACRO)
  ) u_dut (
      .clk      (clk),
      .ram_ce   (ram_ce),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  logic   [WIDTH-1:0] model_mem    [DEPTH];
  bit                 model_known  [DEPTH];
  logic   [WIDTH-1:0] expect_data;
  bit                 expect_valid;
  integer             checks;

  `include "mdk_tb_random.svh"

  mdk_tb_random access_random = new($sformatf("%m"));

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    repeat ((WIDTH + 31) / 32) word = (word << 32) | WIDTH'(access_random.next());
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    // half of the accesses go to a few hot words so that reads hit writes
    if (access_random.range(1) != 0) return ADDR_W'(access_random.range(DEPTH - 1));
    return ADDR_W'((DEPTH - 1) - access_random.range(7) * (DEPTH / 8));
  endfunction

  // one access per cycle. inputs change on the falling edge, and the result
  // of the previous access is checked there too
  task automatic access (input bit ce, input bit we, input logic [ADDR_W-1:0] addr,
                         input logic [WIDTH-1:0] data);
    @(negedge clk);
    if (expect_valid) begin
      checks++;
      if (ram_rdata !== expect_data) begin
        errors++;
        if (errors <= 10)
          $display("%m: error at %0t: read data %h, expected %h", $time, ram_rdata, expect_data);
      end
    end
    ram_ce    = ce;
    ram_we    = we;
    ram_addr  = addr;
    ram_wdata = data;
    if (ce && we) begin
      model_mem[addr]   = data;
      model_known[addr] = 1'b1;
      expect_valid      = 1'b0;
    end else if (ce) begin
      expect_valid = model_known[addr];
      expect_data  = model_mem[addr];
    end
  endtask

  task automatic idle();
    access (1'b0, 1'b0, random_addr(), random_word());
  endtask

  initial begin
    done         = 1'b0;
    errors       = 0;
    checks       = 0;
    expect_valid = 1'b0;
    ram_ce       = 1'b0;
    ram_we       = 1'b0;
    ram_addr     = '0;
    ram_wdata    = '0;

    // every word written, then read back
    for (int a = 0; a < DEPTH; a++) access (1'b1, 1'b1, ADDR_W'(a), random_word());
    for (int a = DEPTH - 1; a >= 0; a--) access (1'b1, 1'b0, ADDR_W'(a), random_word());

    // random traffic with idle cycles, where read data must hold
    for (int c = 0; c < CYCLES; c++) begin
      case (access_random.range(3))
        0: idle();
        1: access (1'b1, 1'b1, random_addr(), random_word());
        default: access (1'b1, 1'b0, random_addr(), random_word());
      endcase
    end

`ifndef MDK_SYNTH_MACROS
    // test hooks of the behavioral model
    for (int n = 0; n < 40; n++) begin
      int unsigned addr;
      int unsigned bit_index;
      logic [WIDTH-1:0] word;
      addr      = access_random.range(DEPTH - 1);
      bit_index = access_random.range(WIDTH - 1);
      word      = random_word();
      idle();
      case (n % 3)
        0: begin
          u_dut.poke(addr, word);
          model_mem[addr]   = word;
          model_known[addr] = 1'b1;
        end
        1:
        if (model_known[addr]) begin
          u_dut.flip_bit(addr, bit_index);
          model_mem[addr][bit_index] = ~model_mem[addr][bit_index];
        end
        default:
        if (model_known[addr]) begin
          checks++;
          if (u_dut.peek(addr) !== model_mem[addr]) begin
            errors++;
            $display("%m: error: peek(%0d) %h, expected %h", addr, u_dut.peek(addr),
                     model_mem[addr]);
          end
        end
      endcase
      access (1'b1, 1'b0, ADDR_W'(addr), random_word());
    end
`else
    idle();
    // corner tiles hold the expected slices, with the unused bits low
    for (int a = 0; a < MACRO_DEPTH && a < DEPTH; a++) begin
      logic [COLUMNS*MACRO_WIDTH-1:0] first;
      logic [COLUMNS*MACRO_WIDTH-1:0] last;
      int last_addr;
      last_addr = (ROWS - 1) * MACRO_DEPTH + a;
      first     = (COLUMNS * MACRO_WIDTH)'(model_mem[a]);
      if (model_known[a]) begin
        checks++;
        if (u_dut.gen_row[0].gen_col[0].gen_macro.u_macro.u_model.peek(
                a
            ) !== first[MACRO_WIDTH-1:0]) begin
          errors++;
          if (errors <= 10) $display("%m: error: tile 0,0 word %0d", a);
        end
      end
      if (last_addr < DEPTH && model_known[last_addr]) begin
        last = (COLUMNS * MACRO_WIDTH)'(model_mem[last_addr]);
        checks++;
        if (u_dut.gen_row[ROWS-1].gen_col[COLUMNS-1].gen_macro.u_macro.u_model.peek(
                a
            ) !== last[(COLUMNS-1)*MACRO_WIDTH+:MACRO_WIDTH]) begin
          errors++;
          if (errors <= 10) $display("%m: error: last tile word %0d", a);
        end
      end
    end
`endif

    idle();
    $display("%m: %0dx%0d on %0s, %0d checks, %0d errors", DEPTH, WIDTH, MACRO, checks, errors);
    done = 1'b1;
  end

endmodule
