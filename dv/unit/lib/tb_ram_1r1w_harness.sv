module tb_ram_1r1w_harness #(
    parameter integer WIDTH = 288,
    parameter integer DEPTH = 256,
    parameter integer ADDR_W = 8,
    parameter [8*24-1:0] MACRO = "fakeregfile_128x64",
    parameter integer CYCLES = 4000
) (
    input  wire    clk,
    output reg     done,
    output integer errors
);

  // macro geometry, kept apart from the wrapper on purpose
  localparam integer MACRO_WIDTH = 64;
  localparam integer MACRO_DEPTH = (MACRO == "fakeregfile_64x64") ? 64 : 128;
  localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;

  reg               ram_wen;
  reg  [ADDR_W-1:0] ram_waddr;
  reg  [ WIDTH-1:0] ram_wdata;
  reg               ram_ren;
  reg  [ADDR_W-1:0] ram_raddr;
  wire [ WIDTH-1:0] ram_rdata;

  mdk_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .MACRO (MACRO)
  ) u_dut (
      .clk      (clk),
      .ram_wen  (ram_wen),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata),
      .ram_ren  (ram_ren),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata)
  );

  logic   [WIDTH-1:0] model_mem    [DEPTH];
  bit                 model_known  [DEPTH];
  logic   [WIDTH-1:0] expect_data;
  bit                 expect_valid;
  integer             checks;
  integer             collisions;

  `include "mdk_tb_random.svh"

  mdk_tb_random access_random = new($sformatf("%m"));

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    repeat ((WIDTH + 31) / 32) word = (word << 32) | WIDTH'(access_random.next());
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    // half of the accesses go to a few hot rows so that reads meet writes
    if (access_random.range(1) != 0) return ADDR_W'(access_random.range(DEPTH - 1));
    return ADDR_W'((DEPTH - 1) - access_random.range(3) * (DEPTH / 4));
  endfunction

  // inputs change on the falling edge, where the read of the previous cycle
  // is checked. the read sees the contents from before the write of its own
  // cycle, and a read of the row being written is undefined
  task automatic access (input bit wen, input logic [ADDR_W-1:0] waddr,
                         input logic [WIDTH-1:0] wdata, input bit ren,
                         input logic [ADDR_W-1:0] raddr);
    @(negedge clk);
    if (expect_valid) begin
      checks++;
      if (ram_rdata !== expect_data) begin
        errors++;
        if (errors <= 10)
          $display("%m: error at %0t: read data %h, expected %h", $time, ram_rdata, expect_data);
      end
    end
    ram_wen   = wen;
    ram_waddr = waddr;
    ram_wdata = wdata;
    ram_ren   = ren;
    ram_raddr = raddr;
    if (ren) begin
      expect_valid = model_known[raddr] && !(wen && waddr == raddr);
      expect_data  = model_mem[raddr];
      if (wen && waddr == raddr) collisions++;
    end
    if (wen) begin
      model_mem[waddr]   = wdata;
      model_known[waddr] = 1'b1;
    end
  endtask

  initial begin
    done         = 1'b0;
    errors       = 0;
    checks       = 0;
    collisions   = 0;
    expect_valid = 1'b0;
    ram_wen      = 1'b0;
    ram_ren      = 1'b0;
    ram_waddr    = '0;
    ram_raddr    = '0;
    ram_wdata    = '0;

    // every row written, then read back while the next pass rewrites it
    for (int a = 0; a < DEPTH; a++) access (1'b1, ADDR_W'(a), random_word(), 1'b0, '0);
    for (int a = 0; a < DEPTH; a++) begin
      access (1'b1, ADDR_W'(DEPTH - 1 - a), random_word(), 1'b1, ADDR_W'(a));
    end

    // random traffic with idle read cycles, where read data must hold
    for (int c = 0; c < CYCLES; c++) begin
      access (1'(access_random.range(1)), random_addr(), random_word(),
              access_random.range(2) == 0, random_addr());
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
      access (1'b0, '0, '0, 1'b0, '0);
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
      access (1'b0, '0, '0, 1'b1, ADDR_W'(addr));
    end
`else
    access (1'b0, '0, '0, 1'b0, '0);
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

    access (1'b0, '0, '0, 1'b0, '0);
    $display("%m: %0dx%0d on %0s, %0d checks, %0d collisions, %0d errors", DEPTH, WIDTH, MACRO,
             checks, collisions, errors);
    done = 1'b1;
  end

endmodule
