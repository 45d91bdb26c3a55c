module mdk_bcm_table #(
    parameter integer HALF_A = 1
) (
    clk,
    rst_n,
    bcm_valid_s2,
    bcm_valid_s3,
    bcm_valid_s4,
    bcm_key_s1,
    bcm_other_s1,
    bcm_other_no_call_s1,
    bcm_lookup_s1,
    bcm_spare_ce,
    bcm_spare_we,
    bcm_spare_addr,
    bcm_spare_wdata,
    bcm_row_data,
    bcm_row_perr,
    bcm_bucket0_s2,
    bcm_bucket1_s2,
    bcm_any0_s4,
    bcm_many0_s4,
    bcm_one_mismatch0_s4,
    bcm_perr0_s4,
    bcm_id0_s4,
    bcm_any1_s5,
    bcm_many1_s5,
    bcm_one_mismatch1_s5,
    bcm_perr1_s5,
    bcm_id1_s5
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"

  localparam integer ROW_DATA_W = MDK_BC_SLOTS * MDK_BCS_DATA_W;
  localparam integer CLASS_W = 4 + MDK_BC_ID_W;
  localparam [8*24-1:0] MACRO = "fakeram_256x128";

  input wire clk;
  input wire rst_n;

  // record stages
  input wire bcm_valid_s2;
  input wire bcm_valid_s3;
  input wire bcm_valid_s4;
  input wire [MDK_HALF_KEY_W-1:0] bcm_key_s1;
  input wire [MDK_HALF_KEY_W-1:0] bcm_other_s1;
  input wire [MDK_HALF_MAX-1:0] bcm_other_no_call_s1;
  input wire bcm_lookup_s1;

  // window, sweep and scrub access
  input wire bcm_spare_ce;
  input wire bcm_spare_we;
  input wire [MDK_BC_BKT_W-1:0] bcm_spare_addr;
  input wire [MDK_BC_ROW_W-1:0] bcm_spare_wdata;
  output wire [ROW_DATA_W-1:0] bcm_row_data;
  output wire bcm_row_perr;

  // per-bucket results
  output reg [MDK_BC_BKT_W-1:0] bcm_bucket0_s2;
  output reg [MDK_BC_BKT_W-1:0] bcm_bucket1_s2;
  output wire bcm_any0_s4;
  output wire bcm_many0_s4;
  output wire bcm_one_mismatch0_s4;
  output wire bcm_perr0_s4;
  output wire [MDK_BC_ID_W-1:0] bcm_id0_s4;
  output wire bcm_any1_s5;
  output wire bcm_many1_s5;
  output wire bcm_one_mismatch1_s5;
  output wire bcm_perr1_s5;
  output wire [MDK_BC_ID_W-1:0] bcm_id1_s5;

  reg  [ MDK_BC_QUOT_W-1:0] bcm_quotient0_s2;
  reg  [ MDK_BC_QUOT_W-1:0] bcm_quotient1_s2;
  wire [MDK_HALF_KEY_W-1:0] bcm_mix0_s1;
  wire [MDK_HALF_KEY_W-1:0] bcm_mix1_s1;
  wire                      bcm_ram_ce;
  wire                      bcm_ram_we;
  wire [  MDK_BC_BKT_W-1:0] bcm_ram_addr;
  wire [  MDK_BC_ROW_W-1:0] bcm_ram_rdata;
  wire                      bcm_choice_read;
  wire [ MDK_BC_QUOT_W-1:0] bcm_quotient_read;
  wire [       CLASS_W-1:0] bcm_class_read;
  wire [       CLASS_W-1:0] bcm_class_hit;

  // each multiplier constant is split into signed digits with no two
  // neighbours nonzero, {minus, plus}, which needs fewer partial products
  // than its binary form. digits above the key width drop out modulo 4096
  localparam integer SIGNED_DIGITS_W = MDK_HALF_KEY_W;

  `include "mdk_signed_digits.vh"

  localparam [2*MDK_HALF_KEY_W-1:0] MULT0_DIGITS = signed_digits(MDK_BC_MULT0);
  localparam [2*MDK_HALF_KEY_W-1:0] MULT1_DIGITS = signed_digits(MDK_BC_MULT1);

  function [MDK_HALF_KEY_W-1:0] mix;
    input [MDK_HALF_KEY_W-1:0] key;
    input [2*MDK_HALF_KEY_W-1:0] digits;
    reg [MDK_HALF_KEY_W-1:0] product;
    begin
      product = key * digits[MDK_HALF_KEY_W-1:0] - key * digits[2*MDK_HALF_KEY_W-1:MDK_HALF_KEY_W];
      mix = product ^ (product >> MDK_BC_SHIFT);
    end
  endfunction

  function slot_perr;
    input [MDK_BCS_W-1:0] slot;
    integer group;
    integer bit_index;
    reg sum;
    begin
      slot_perr = 1'b0;
      for (group = 0; group < MDK_BCS_PAR_W; group = group + 1) begin
        sum = slot[MDK_BCS_DATA_W+group];
        for (bit_index = 8 * group; bit_index < 8 * group + 8; bit_index = bit_index + 1) begin
          if (bit_index < MDK_BCS_DATA_W) sum = sum ^ slot[bit_index];
        end
        if (!sum) slot_perr = 1'b1;
      end
    end
  endfunction

  // bucket row check, {any, many, one mismatch, parity error, id}
  function [CLASS_W-1:0] classify;
    input [MDK_BC_ROW_W-1:0] row;
    input choice;
    input [MDK_BC_QUOT_W-1:0] quotient;
    input [MDK_HALF_KEY_W-1:0] other;
    input [MDK_HALF_MAX-1:0] other_no_call;
    integer slot;
    integer base;
    reg [MDK_BCS_W-1:0] entry;
    reg [MDK_HALF_MAX-1:0] mismatch;
    reg hit;
    reg exact;
    reg single;
    reg candidate;
    reg any;
    reg many;
    reg one_mismatch;
    reg perr;
    reg [MDK_BC_ID_W-1:0] id;
    begin
      any = 1'b0;
      many = 1'b0;
      one_mismatch = 1'b0;
      perr = 1'b0;
      id = {MDK_BC_ID_W{1'b0}};
      for (slot = 0; slot < MDK_BC_SLOTS; slot = slot + 1) begin
        entry = row[slot*MDK_BCS_W+:MDK_BCS_W];
        hit = entry[MDK_BCS_VALID] && (entry[MDK_BCS_CHOICE] == choice) &&
            (entry[MDK_BCS_QUOT+:MDK_BC_QUOT_W] == quotient);

        // distance over the other half, no-calls count as mismatches
        for (base = 0; base < MDK_HALF_MAX; base = base + 1) begin
          mismatch[base] = other_no_call[base] ||
              (entry[MDK_BCS_OTHER+2*base+:2] != other[2*base+:2]);
        end
        exact = (mismatch == {MDK_HALF_MAX{1'b0}});
        single = !exact && ((mismatch & (mismatch - 1'b1)) == {MDK_HALF_MAX{1'b0}});
        candidate = hit && (single || (HALF_A != 0 && exact));

        many = many || (any && candidate);
        any = any || candidate;
        if (candidate) begin
          one_mismatch = one_mismatch || single;
          id = id | entry[MDK_BCS_ID+:MDK_BC_ID_W];
        end
        perr = perr || slot_perr(entry);
      end
      classify = {any, many, one_mismatch, perr, id};
    end
  endfunction

  // key mixes
  assign bcm_mix0_s1 = mix(bcm_key_s1, MULT0_DIGITS);
  assign bcm_mix1_s1 = mix(bcm_key_s1, MULT1_DIGITS);

  // the key in s1 holds until the next record, so these registers need no
  // enable and keep a record's buckets through its s5
  always @(posedge clk) begin
    bcm_bucket0_s2   <= bcm_mix0_s1[MDK_BC_BKT_W-1:0];
    bcm_quotient0_s2 <= bcm_mix0_s1[MDK_HALF_KEY_W-1:MDK_BC_BKT_W];
    bcm_bucket1_s2   <= bcm_mix1_s1[MDK_BC_BKT_W-1:0];
    bcm_quotient1_s2 <= bcm_mix1_s1[MDK_HALF_KEY_W-1:MDK_BC_BKT_W];
  end

  // bucket reads in s2 and s3, spare slots otherwise
  assign bcm_ram_ce = ((bcm_valid_s2 || bcm_valid_s3) && bcm_lookup_s1) || bcm_spare_ce;
  assign bcm_ram_we = bcm_spare_ce && bcm_spare_we;
  assign bcm_ram_addr = bcm_valid_s2 ? bcm_bucket0_s2 :
      bcm_valid_s3 ? bcm_bucket1_s2 : bcm_spare_addr;

  mdk_ram_sp #(
      .WIDTH (MDK_BC_ROW_W),
      .DEPTH (MDK_BC_BUCKETS),
      .ADDR_W(MDK_BC_BKT_W),
      .MACRO (MACRO)
  ) u_ram (
      .clk      (clk),
      .ram_ce   (bcm_ram_ce),
      .ram_we   (bcm_ram_we),
      .ram_addr (bcm_ram_addr),
      .ram_wdata(bcm_spare_wdata),
      .ram_rdata(bcm_ram_rdata)
  );

  // row check
  assign bcm_choice_read = bcm_valid_s4;
  assign bcm_quotient_read = bcm_valid_s4 ? bcm_quotient1_s2 : bcm_quotient0_s2;
  assign bcm_class_read = classify(
      bcm_ram_rdata, bcm_choice_read, bcm_quotient_read, bcm_other_s1, bcm_other_no_call_s1
  );

  genvar word;
  generate
    for (word = 0; word < MDK_BC_SLOTS; word = word + 1) begin : gen_slot
      assign bcm_row_data[word*MDK_BCS_DATA_W+:MDK_BCS_DATA_W] =
          bcm_ram_rdata[word*MDK_BCS_W+:MDK_BCS_DATA_W];
    end
  endgenerate

  assign bcm_row_perr = bcm_class_read[MDK_BC_ID_W];

  // bucket results
  assign bcm_class_hit = {
    bcm_lookup_s1 ? bcm_class_read[CLASS_W-1:MDK_BC_ID_W] : 4'b0000, bcm_class_read[MDK_BC_ID_W-1:0]
  };

  mdk_greg #(
      .WIDTH(CLASS_W),
      .RESET(0)
  ) u_choice0 (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(bcm_valid_s3),
      .reg_d (bcm_class_hit),
      .reg_q ({bcm_any0_s4, bcm_many0_s4, bcm_one_mismatch0_s4, bcm_perr0_s4, bcm_id0_s4})
  );

  mdk_greg #(
      .WIDTH(CLASS_W),
      .RESET(0)
  ) u_choice1 (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(bcm_valid_s4),
      .reg_d (bcm_class_hit),
      .reg_q ({bcm_any1_s5, bcm_many1_s5, bcm_one_mismatch1_s5, bcm_perr1_s5, bcm_id1_s5})
  );

endmodule
