module mdk_ram_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 1024,
    parameter integer ADDR_W = 10,
    parameter [8*24-1:0] MACRO = "fakeram7_2048x39"
) (
    input  wire              clk,
    input  wire              ram_ce,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);

  // macro geometry
  localparam integer MACRO_WIDTH =
      (MACRO == "fakeram_256x128") ? 128 :
      (MACRO == "fakeram7_256x256") ? 256 :
      (MACRO == "fakeram7_64x256") ? 256 :
      (MACRO == "fakeram7_2048x39") ? 39 :
      (MACRO == "fakeram7_256x34") ? 34 :
      (MACRO == "fakeram7_256x32") ? 32 : 0;
  localparam integer MACRO_ADDR_W =
      (MACRO == "fakeram_256x128") ? 8 :
      (MACRO == "fakeram7_256x256") ? 8 :
      (MACRO == "fakeram7_64x256") ? 6 :
      (MACRO == "fakeram7_2048x39") ? 11 :
      (MACRO == "fakeram7_256x34") ? 8 :
      (MACRO == "fakeram7_256x32") ? 8 : 0;

`ifndef MDK_SYNTH_MACROS

  reg [WIDTH-1:0] mem          [0:DEPTH-1];
  reg [WIDTH-1:0] ram_rdata_s1;

  // access
  always @(posedge clk) begin
    if (ram_ce) begin
      if (ram_we) begin
        mem[ram_addr] <= ram_wdata;
`ifndef SYNTHESIS
        ram_rdata_s1 <= scramble(ram_wdata);
`endif
      end else begin
        ram_rdata_s1 <= mem[ram_addr];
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

  wire [MACRO_ADDR_W-1:0] ram_row_addr;
  wire [      BANK_W-1:0] ram_bank;
  wire [       PAD_W-1:0] ram_wdata_pad;
  wire [       PAD_W-1:0] ram_rdata_pad;
  wire [       PAD_W-1:0] row_rdata     [0:ROWS-1];

  // address split
  generate
    if (ROWS > 1) begin : gen_bank
      assign ram_row_addr = ram_addr[MACRO_ADDR_W-1:0];
      assign ram_bank     = ram_addr[ADDR_W-1:MACRO_ADDR_W];
    end else if (ADDR_W < MACRO_ADDR_W) begin : gen_short
      assign ram_row_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_addr};
      assign ram_bank     = 1'b0;
    end else begin : gen_exact
      assign ram_row_addr = ram_addr;
      assign ram_bank     = 1'b0;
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
      wire row_ce;

      assign row_ce = ram_ce && (ram_bank == row);

      for (col = 0; col < COLUMNS; col = col + 1) begin : gen_col
        if (MACRO == "fakeram_256x128") begin : gen_macro
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(ram_row_addr),
              .wd_in  (ram_wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == "fakeram7_256x256") begin : gen_macro
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(ram_row_addr),
              .wd_in  (ram_wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == "fakeram7_64x256") begin : gen_macro
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(ram_row_addr),
              .wd_in  (ram_wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == "fakeram7_2048x39") begin : gen_macro
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(ram_row_addr),
              .wd_in  (ram_wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == "fakeram7_256x34") begin : gen_macro
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(ram_row_addr),
              .wd_in  (ram_wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == "fakeram7_256x32") begin : gen_macro
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (ram_we),
              .addr_in(ram_row_addr),
              .wd_in  (ram_wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  endgenerate

  // the row of the last read is kept one-hot, so that the read mux is a
  // plain and-or behind a register and not a decoder per data bit
  wire              ram_read;
  wire [BANK_W-1:0] ram_read_bank;

  assign ram_read      = ram_ce && !ram_we;
  assign ram_read_bank = ram_bank;

  `include "mdk_ram_read_mux.vh"

  assign ram_rdata = ram_rdata_pad[WIDTH-1:0];

`endif

endmodule
