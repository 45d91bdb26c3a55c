module mdk_ctx_pf_marks (
    clk,
    rst_n,
    pf_base_lane,
    pf_small,
    pf_wp,
    pf_rp,
    pf_scrub_pos,
    pf_beat_use,
    pf_bank_wen,
    pf_lane_bad,
    pf_rd_issue,
    pf_scrub_read,
    pf_head_blocked,
    pf_scrub_blocked,
    pf_mark_bit,
    pf_mark_perr
);

  `include "mdk_build.vh"

  localparam integer BANKS = 4;
  localparam integer LANE_W = 2;
  localparam integer MARK_LANES = 2 * BANKS;
  localparam integer MARK_W = 2 * MARK_LANES;
  localparam integer MARK_ROWS = (MDK_PF_ENTRIES > MARK_LANES) ? MDK_PF_ENTRIES / MARK_LANES : 1;
  localparam integer MARK_ADDR_W = (MDK_PF_W > 4) ? MDK_PF_W - 3 : 1;
  localparam integer MARK_COL_W = 3;

  input wire clk;
  input wire rst_n;

  // FIFO positions and geometry
  input wire [LANE_W-1:0] pf_base_lane;
  input wire pf_small;
  input wire [MDK_PF_W-1:0] pf_wp;
  input wire [MDK_PF_W-1:0] pf_rp;
  input wire [MDK_PF_W-1:0] pf_scrub_pos;

  // arriving entries
  input wire pf_beat_use;
  input wire [BANKS-1:0] pf_bank_wen;
  input wire [BANKS-1:0] pf_lane_bad;

  // head and scrub reads
  input wire pf_rd_issue;
  input wire pf_scrub_read;
  output wire pf_head_blocked;
  output wire pf_scrub_blocked;
  output wire pf_mark_bit;
  output wire pf_mark_perr;

  // place of a FIFO position among the bad-entry marks, as its group of four
  // ring entries that arrive in one beat and its bank
  function [MDK_PF_W-1:0] mark_place(input [MDK_PF_W-1:0] position, input two_lanes,
                                     input [LANE_W-1:0] base_lane);
    begin
      if (two_lanes) begin
        mark_place = {position[MDK_PF_W-2:1], base_lane + {1'b0, position[0]}};
      end else begin
        mark_place = position + {{(MDK_PF_W - LANE_W) {1'b0}}, base_lane};
      end
    end
  endfunction

  // the column bits of a place pick the mark within its row
  function [MARK_ADDR_W-1:0] mark_row(input [MDK_PF_W-1:0] mark_index);
    /* verilator lint_off UNUSEDSIGNAL */
    reg [MDK_PF_W:0] padded;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      padded   = {1'b0, mark_index};
      mark_row = padded[MARK_ADDR_W+MARK_COL_W-1:MARK_COL_W];
    end
  endfunction

  // bad-entry marks
  wire [   MDK_PF_W-1:0] pf_mark_wplace;
  wire [   MDK_PF_W-1:0] pf_mark_hplace;
  wire [   MDK_PF_W-1:0] pf_mark_splace;
  wire [MARK_ADDR_W-1:0] pf_mark_waddr;
  wire [MARK_ADDR_W-1:0] pf_mark_head_addr;
  wire [MARK_ADDR_W-1:0] pf_mark_scrub_addr;
  wire [MARK_ADDR_W-1:0] pf_mark_raddr;
  wire                   pf_mark_wen;
  reg  [     MARK_W-1:0] pf_mark_wdata;
  reg  [     MARK_W-1:0] pf_mark_wmask;
  wire                   pf_mark_ren;
  wire [     MARK_W-1:0] pf_mark_rdata;
  wire [ MARK_COL_W-1:0] pf_mark_col;

  // bad entries are kept whole, so their marks sit in a RAM of their own. a
  // beat's entries share one group, and the marks of two groups share a row,
  // each mark with an odd parity bit beside it
  assign pf_mark_wplace = mark_place(pf_wp, pf_small, pf_base_lane);
  assign pf_mark_hplace = mark_place(pf_rp, pf_small, pf_base_lane);
  assign pf_mark_splace = mark_place(pf_scrub_pos, pf_small, pf_base_lane);
  assign pf_mark_waddr = mark_row(pf_mark_wplace);
  assign pf_mark_head_addr = mark_row(pf_mark_hplace);
  assign pf_mark_scrub_addr = mark_row(pf_mark_splace);
  assign pf_mark_wen = pf_beat_use;

  always @(*) begin
    pf_mark_wdata = {MARK_W{1'b0}};
    pf_mark_wmask = {MARK_W{1'b0}};
    if (pf_mark_wplace[LANE_W]) begin
      pf_mark_wdata = {~pf_lane_bad, {BANKS{1'b0}}, pf_lane_bad, {BANKS{1'b0}}};
      pf_mark_wmask = {pf_bank_wen, {BANKS{1'b0}}, pf_bank_wen, {BANKS{1'b0}}};
    end else begin
      pf_mark_wdata = {{BANKS{1'b0}}, ~pf_lane_bad, {BANKS{1'b0}}, pf_lane_bad};
      pf_mark_wmask = {{BANKS{1'b0}}, pf_bank_wen, {BANKS{1'b0}}, pf_bank_wen};
    end
  end

  // a read of the row that a beat writes in the same cycle waits a cycle
  assign pf_head_blocked = pf_mark_wen && (pf_mark_waddr == pf_mark_head_addr);
  assign pf_scrub_blocked = pf_mark_wen && (pf_mark_waddr == pf_mark_scrub_addr);
  assign pf_mark_ren = pf_rd_issue || pf_scrub_read;
  assign pf_mark_raddr = pf_scrub_read ? pf_mark_scrub_addr : pf_mark_head_addr;

  mdk_ram_1r1w_mask #(
      .WIDTH (MARK_W),
      .DEPTH (MARK_ROWS),
      .ADDR_W(MARK_ADDR_W),
      .MACRO ("fakeregfile_32x46")
  ) u_marks (
      .clk      (clk),
      .ram_wen  (pf_mark_wen),
      .ram_waddr(pf_mark_waddr),
      .ram_wdata(pf_mark_wdata),
      .ram_wmask(pf_mark_wmask),
      .ram_ren  (pf_mark_ren),
      .ram_raddr(pf_mark_raddr),
      .ram_rdata(pf_mark_rdata)
  );

  mdk_greg #(
      .WIDTH(MARK_COL_W),
      .RESET(0)
  ) u_mark_col (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pf_mark_ren),
      .reg_d (pf_scrub_read ? pf_mark_splace[MARK_COL_W-1:0] : pf_mark_hplace[MARK_COL_W-1:0]),
      .reg_q (pf_mark_col)
  );

  // a mark that fails its parity makes the row corrupt, whatever it says
  assign pf_mark_bit  = pf_mark_rdata[{1'b0, pf_mark_col}];
  assign pf_mark_perr = pf_mark_bit == pf_mark_rdata[{1'b1, pf_mark_col}];

endmodule
