module mdk_ctx_pf_marks (
    clk,
    rst_n,
    prefetch_base_lane,
    prefetch_small,
    prefetch_write_ptr,
    prefetch_read_ptr,
    prefetch_scrub_position,
    prefetch_beat_use,
    prefetch_bank_write_enable,
    prefetch_lane_bad,
    prefetch_read_issue,
    prefetch_scrub_read,
    prefetch_head_blocked,
    prefetch_scrub_blocked,
    prefetch_mark_bit,
    prefetch_mark_parity_error
);

  `include "mdk_build.vh"

  localparam integer BANKS = 4;
  localparam integer LANE_W = 2;
  localparam integer MARK_LANES = 2 * BANKS;
  localparam integer MARK_W = 2 * MARK_LANES;
  localparam integer MARK_ROWS = (MDK_PF_ENTRIES > MARK_LANES) ? MDK_PF_ENTRIES / MARK_LANES : 1;
  localparam integer MARK_ADDR_W = (MDK_PF_W > 4) ? MDK_PF_W - 3 : 1;
  localparam integer MARK_COLUMN_W = 3;

  input wire clk;
  input wire rst_n;

  // FIFO positions and geometry
  input wire [LANE_W-1:0] prefetch_base_lane;
  input wire prefetch_small;
  input wire [MDK_PF_W-1:0] prefetch_write_ptr;
  input wire [MDK_PF_W-1:0] prefetch_read_ptr;
  input wire [MDK_PF_W-1:0] prefetch_scrub_position;

  // arriving entries
  input wire prefetch_beat_use;
  input wire [BANKS-1:0] prefetch_bank_write_enable;
  input wire [BANKS-1:0] prefetch_lane_bad;

  // head and scrub reads
  input wire prefetch_read_issue;
  input wire prefetch_scrub_read;
  output wire prefetch_head_blocked;
  output wire prefetch_scrub_blocked;
  output wire prefetch_mark_bit;
  output wire prefetch_mark_parity_error;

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
      mark_row = padded[MARK_ADDR_W+MARK_COLUMN_W-1:MARK_COLUMN_W];
    end
  endfunction

  // bad-entry marks
  wire [     MDK_PF_W-1:0] prefetch_mark_write_place;
  wire [     MDK_PF_W-1:0] prefetch_mark_head_place;
  wire [     MDK_PF_W-1:0] prefetch_mark_scrub_place;
  wire [  MARK_ADDR_W-1:0] prefetch_mark_write_addr;
  wire [  MARK_ADDR_W-1:0] prefetch_mark_head_addr;
  wire [  MARK_ADDR_W-1:0] prefetch_mark_scrub_addr;
  wire [  MARK_ADDR_W-1:0] prefetch_mark_read_addr;
  wire                     prefetch_mark_write_enable;
  reg  [       MARK_W-1:0] prefetch_mark_write_data;
  reg  [       MARK_W-1:0] prefetch_mark_write_mask;
  wire                     prefetch_mark_read_enable;
  wire [       MARK_W-1:0] prefetch_mark_read_data;
  wire [MARK_COLUMN_W-1:0] prefetch_mark_column;

  // bad entries are kept whole, so their marks sit in a RAM of their own. a
  // beat's entries share one group, and the marks of two groups share a row,
  // each mark with an odd parity bit beside it
  assign prefetch_mark_write_place = mark_place(
      prefetch_write_ptr, prefetch_small, prefetch_base_lane
  );
  assign prefetch_mark_head_place = mark_place(
      prefetch_read_ptr, prefetch_small, prefetch_base_lane
  );
  assign prefetch_mark_scrub_place = mark_place(
      prefetch_scrub_position, prefetch_small, prefetch_base_lane
  );
  assign prefetch_mark_write_addr = mark_row(prefetch_mark_write_place);
  assign prefetch_mark_head_addr = mark_row(prefetch_mark_head_place);
  assign prefetch_mark_scrub_addr = mark_row(prefetch_mark_scrub_place);
  assign prefetch_mark_write_enable = prefetch_beat_use;

  always @(*) begin
    prefetch_mark_write_data = {MARK_W{1'b0}};
    prefetch_mark_write_mask = {MARK_W{1'b0}};
    if (prefetch_mark_write_place[LANE_W]) begin
      prefetch_mark_write_data = {
        ~prefetch_lane_bad, {BANKS{1'b0}}, prefetch_lane_bad, {BANKS{1'b0}}
      };
      prefetch_mark_write_mask = {
        prefetch_bank_write_enable, {BANKS{1'b0}}, prefetch_bank_write_enable, {BANKS{1'b0}}
      };
    end else begin
      prefetch_mark_write_data = {
        {BANKS{1'b0}}, ~prefetch_lane_bad, {BANKS{1'b0}}, prefetch_lane_bad
      };
      prefetch_mark_write_mask = {
        {BANKS{1'b0}}, prefetch_bank_write_enable, {BANKS{1'b0}}, prefetch_bank_write_enable
      };
    end
  end

  // a read of the row that a beat writes in the same cycle waits a cycle
  assign prefetch_head_blocked = prefetch_mark_write_enable &&
      (prefetch_mark_write_addr == prefetch_mark_head_addr);
  assign prefetch_scrub_blocked = prefetch_mark_write_enable &&
      (prefetch_mark_write_addr == prefetch_mark_scrub_addr);
  assign prefetch_mark_read_enable = prefetch_read_issue || prefetch_scrub_read;
  assign prefetch_mark_read_addr = prefetch_scrub_read ? prefetch_mark_scrub_addr :
      prefetch_mark_head_addr;

  mdk_ram_1r1w_mask #(
      .WIDTH (MARK_W),
      .DEPTH (MARK_ROWS),
      .ADDR_W(MARK_ADDR_W),
      .MACRO ("fakeregfile_32x46")
  ) u_marks (
      .clk      (clk),
      .ram_wen  (prefetch_mark_write_enable),
      .ram_waddr(prefetch_mark_write_addr),
      .ram_wdata(prefetch_mark_write_data),
      .ram_wmask(prefetch_mark_write_mask),
      .ram_ren  (prefetch_mark_read_enable),
      .ram_raddr(prefetch_mark_read_addr),
      .ram_rdata(prefetch_mark_read_data)
  );

  mdk_greg #(
      .WIDTH(MARK_COLUMN_W),
      .RESET(0)
  ) u_mark_column (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(prefetch_mark_read_enable),
      .reg_d (prefetch_scrub_read ? prefetch_mark_scrub_place[MARK_COLUMN_W-1:0] :
          prefetch_mark_head_place[MARK_COLUMN_W-1:0]),
      .reg_q(prefetch_mark_column)
  );

  // a mark that fails its parity makes the row corrupt, whatever it says
  assign prefetch_mark_bit = prefetch_mark_read_data[{1'b0, prefetch_mark_column}];
  assign prefetch_mark_parity_error =
      prefetch_mark_bit == prefetch_mark_read_data[{1'b1, prefetch_mark_column}];

endmodule
