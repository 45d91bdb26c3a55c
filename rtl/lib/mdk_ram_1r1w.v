module mdk_ram_1r1w #(
    parameter integer WIDTH = 288,
    parameter integer DEPTH = 256,
    parameter integer ADDR_W = 8,
    parameter [8*24-1:0] MACRO = "fakeregfile_128x64"
) (
    input  wire              clk,
    input  wire              ram_wen,
    input  wire [ADDR_W-1:0] ram_waddr,
    input  wire [ WIDTH-1:0] ram_wdata,
    input  wire              ram_ren,
    input  wire [ADDR_W-1:0] ram_raddr,
    output wire [ WIDTH-1:0] ram_rdata
);

  // macro geometry
  localparam integer MACRO_WIDTH =
      (MACRO == "fakeregfile_128x64") ? 64 :
      (MACRO == "fakeregfile_64x64") ? 64 : 0;
  localparam integer MACRO_ADDR_W =
      (MACRO == "fakeregfile_128x64") ? 7 :
      (MACRO == "fakeregfile_64x64") ? 6 : 0;

`ifndef MDK_SYNTH_MACROS

  reg [WIDTH-1:0] mem          [0:DEPTH-1];
  reg [WIDTH-1:0] ram_rdata_s1;

  // write port
  always @(posedge clk) begin
    if (ram_wen) mem[ram_waddr] <= ram_wdata;
  end

  // reading the row that is written on the same edge returns noise, so a
  // caller that needs the new data must bypass around the RAM
  always @(posedge clk) begin
    if (ram_ren) begin
      if (ram_wen && ram_raddr == ram_waddr) begin
`ifndef SYNTHESIS
        ram_rdata_s1 <= scramble(mem[ram_raddr]);
`endif
      end else begin
        ram_rdata_s1 <= mem[ram_raddr];
      end
    end
  end

  assign ram_rdata = ram_rdata_s1;

`ifndef SYNTHESIS
  `include "mdk_ram_model.vh"
`endif

`else

  // tiling
  localparam integer MACRO_DEPTH = 1 << MACRO_ADDR_W;
  localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer PAD_W = COLUMNS * MACRO_WIDTH;
  localparam integer BANK_W = (ROWS > 1) ? ADDR_W - MACRO_ADDR_W : 1;

  wire [MACRO_ADDR_W-1:0] ram_row_waddr;
  wire [MACRO_ADDR_W-1:0] ram_row_raddr;
  wire [      BANK_W-1:0] ram_wbank;
  wire [      BANK_W-1:0] ram_rbank;
  wire [       PAD_W-1:0] ram_wdata_pad;
  wire [       PAD_W-1:0] ram_rdata_pad;
  wire [       PAD_W-1:0] row_rdata     [0:ROWS-1];

  // address split
  generate
    if (ROWS > 1) begin : gen_bank
      assign ram_row_waddr = ram_waddr[MACRO_ADDR_W-1:0];
      assign ram_row_raddr = ram_raddr[MACRO_ADDR_W-1:0];
      assign ram_wbank     = ram_waddr[ADDR_W-1:MACRO_ADDR_W];
      assign ram_rbank     = ram_raddr[ADDR_W-1:MACRO_ADDR_W];
    end else if (ADDR_W < MACRO_ADDR_W) begin : gen_short
      assign ram_row_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_waddr};
      assign ram_row_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_raddr};
      assign ram_wbank     = 1'b0;
      assign ram_rbank     = 1'b0;
    end else begin : gen_exact
      assign ram_row_waddr = ram_waddr;
      assign ram_row_raddr = ram_raddr;
      assign ram_wbank     = 1'b0;
      assign ram_rbank     = 1'b0;
    end
  endgenerate

  // unused data columns are tied low
  generate
    if (PAD_W > WIDTH) begin : gen_pad
      assign ram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};
    end else begin : gen_nopad
      assign ram_wdata_pad = ram_wdata;
    end
  endgenerate

  // macro array
  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : gen_row
      wire row_wen;
      wire row_ren;

      assign row_wen = ram_wen && (ram_wbank == row);
      assign row_ren = ram_ren && (ram_rbank == row);

      for (col = 0; col < COLUMNS; col = col + 1) begin : gen_col
        if (MACRO == "fakeregfile_128x64") begin : gen_macro
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_ren),
              .wen_in   (row_wen),
              .raddr_in (ram_row_raddr),
              .waddr_in (ram_row_waddr),
              .wdata_in (ram_wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == "fakeregfile_64x64") begin : gen_macro
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_ren),
              .wen_in   (row_wen),
              .raddr_in (ram_row_raddr),
              .waddr_in (ram_row_waddr),
              .wdata_in (ram_wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  endgenerate

  // the row of the last read is kept one-hot, so that the read mux is a
  // plain and-or behind a register and not a decoder per data bit
  wire              ram_read;
  wire [BANK_W-1:0] ram_read_bank;

  assign ram_read      = ram_ren;
  assign ram_read_bank = ram_rbank;

  `include "mdk_ram_read_mux.vh"

  assign ram_rdata = ram_rdata_pad[WIDTH-1:0];

`endif

endmodule
