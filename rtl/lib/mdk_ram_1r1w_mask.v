module mdk_ram_1r1w_mask #(
    parameter integer WIDTH = 16,
    parameter integer DEPTH = 32,
    parameter integer ADDR_W = 5,
    parameter [8*24-1:0] MACRO = "fakeregfile_32x46"
) (
    input  wire              clk,
    input  wire              ram_wen,
    input  wire [ADDR_W-1:0] ram_waddr,
    input  wire [ WIDTH-1:0] ram_wdata,
    input  wire [ WIDTH-1:0] ram_wmask,
    input  wire              ram_ren,
    input  wire [ADDR_W-1:0] ram_raddr,
    output wire [ WIDTH-1:0] ram_rdata
);

  // macro geometry
  localparam integer MACRO_WIDTH = (MACRO == "fakeregfile_32x46") ? 46 : 0;
  localparam integer MACRO_ADDR_W = (MACRO == "fakeregfile_32x46") ? 5 : 0;

`ifndef MDK_SYNTH_MACROS

  reg [WIDTH-1:0] mem          [0:DEPTH-1];
  reg [WIDTH-1:0] ram_rdata_s1;

  // masked write port
  always @(posedge clk) begin
    if (ram_wen) mem[ram_waddr] <= (ram_wdata & ram_wmask) | (mem[ram_waddr] & ~ram_wmask);
  end

  // a read of the row written on the same edge returns noise in every bit,
  // masked or not, so a caller must keep the two apart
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

  localparam integer PAD_W = MACRO_WIDTH;

  wire [MACRO_ADDR_W-1:0] ram_row_waddr;
  wire [MACRO_ADDR_W-1:0] ram_row_raddr;
  wire [       PAD_W-1:0] ram_wdata_pad;
  wire [       PAD_W-1:0] ram_wmask_pad;
  wire [       PAD_W-1:0] ram_rdata_pad;

  // single macro, short addresses padded
  generate
    if (ADDR_W < MACRO_ADDR_W) begin : gen_short
      assign ram_row_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_waddr};
      assign ram_row_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_raddr};
    end else begin : gen_exact
      assign ram_row_waddr = ram_waddr[MACRO_ADDR_W-1:0];
      assign ram_row_raddr = ram_raddr[MACRO_ADDR_W-1:0];
    end
  endgenerate

  // unused columns tied low
  assign ram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};
  assign ram_wmask_pad = {{(PAD_W - WIDTH) {1'b0}}, ram_wmask};

  generate
    if (MACRO == "fakeregfile_32x46") begin : gen_macro
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (ram_ren),
          .wen_in   (ram_wen),
          .raddr_in (ram_row_raddr),
          .waddr_in (ram_row_waddr),
          .wdata_in (ram_wdata_pad),
          .wmask_in (ram_wmask_pad),
          .rdata_out(ram_rdata_pad)
      );
    end
  endgenerate

  assign ram_rdata = ram_rdata_pad[WIDTH-1:0];

`endif

endmodule
