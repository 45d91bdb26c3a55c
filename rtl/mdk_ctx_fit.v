module mdk_ctx_fit (
    fit_entry,
    fit_beats,
    fit_units,
    fit_bad,
    fit_total,
    fit_fits,
    fit_full,
    fit_last,
    fit_parity,
    fit_open
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"

  localparam integer UNITS_W = MDK_FILL_W + 1;
  localparam integer ENTRY_W = MDK_CE_W + 1;
  localparam [MDK_RECS_W-1:0] RECORDS_BEFORE_LAST = MDK_RECS_MAX[MDK_RECS_W-1:0] - 1'b1;

  input wire [ENTRY_W-1:0] fit_entry;
  input wire [MDK_BEATS_W-1:0] fit_beats;
  input wire [UNITS_W-1:0] fit_units;
  output wire fit_bad;
  output wire [UNITS_W-1:0] fit_total;
  output wire fit_fits;
  output wire fit_full;
  output wire fit_last;
  output wire [MDK_CE_PAR_W-1:0] fit_parity;
  output wire fit_open;

  `include "mdk_ctx_parity.vh"

  // prefix carries of fill plus beats
  function [MDK_FILL_W-1:0] fill_carries(input [MDK_FILL_W-1:0] fill, input [MDK_FILL_W-1:0] beats);
    reg     [MDK_FILL_W-1:0] generate_bits;
    reg     [MDK_FILL_W-1:0] propagate_bits;
    integer                  span;
    integer                  bit_index;
    begin
      generate_bits  = fill & beats;
      propagate_bits = fill ^ beats;
      for (span = 1; span < MDK_FILL_W; span = span * 2) begin
        for (bit_index = MDK_FILL_W - 1; bit_index >= span; bit_index = bit_index - 1) begin
          generate_bits[bit_index] = generate_bits[bit_index] |
              (propagate_bits[bit_index] & generate_bits[bit_index-span]);
          propagate_bits[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-span];
        end
      end
      fill_carries = {generate_bits[MDK_FILL_W-2:0], 1'b0};
    end
  endfunction

  // increment toggle bits
  function [MDK_RECS_W-1:0] records_toggles(input [MDK_RECS_W-1:0] records);
    integer bit_index;
    begin
      records_toggles = {MDK_RECS_W{1'b0}};
      for (bit_index = 0; bit_index < MDK_RECS_W; bit_index = bit_index + 1) begin
        records_toggles[bit_index] = &(records | ~({MDK_RECS_W{1'b1}} >> (MDK_RECS_W - bit_index)));
      end
    end
  endfunction

  wire [MDK_CE_DATA_W-1:0] fit_data;
  wire [MDK_CE_PAR_W-1:0] fit_stored_parity;
  wire [MDK_FILL_W-1:0] fit_fill;
  wire [MDK_RECS_W-1:0] fit_records;
  wire [MDK_FILL_W-1:0] fit_beats_extended;
  wire [MDK_FILL_W-1:0] fit_fill_toggles;
  wire [MDK_CE_DATA_W-1:0] fit_toggles;

  assign fit_data = fit_entry[MDK_CE_DATA_W-1:0];
  assign fit_stored_parity = fit_entry[MDK_CE_DATA_W+:MDK_CE_PAR_W];
  assign fit_fill = fit_data[MDK_CE_FILL+:MDK_FILL_W];
  assign fit_records = fit_data[MDK_CE_RECS+:MDK_RECS_W];
  assign fit_beats_extended = {{(MDK_FILL_W - MDK_BEATS_W) {1'b0}}, fit_beats};

  // check and room
  mdk_ctx_check u_check (
      .check_entry(fit_entry),
      .check_bad  (fit_bad),
      .check_open (fit_open)
  );

  assign fit_total = {1'b0, fit_fill} + {1'b0, fit_beats_extended};
  assign fit_fits = fit_data[MDK_CE_OPEN] && !fit_bad && (fit_total <= fit_units);
  assign fit_full = fit_total == fit_units;
  assign fit_last = fit_records >= RECORDS_BEFORE_LAST;

  // the parity of the appended entry comes from the stored parity and the
  // adder carries, never from the new fields, so an adder fault is caught at
  // the next read
  assign fit_fill_toggles = fit_beats_extended ^ fill_carries(fit_fill, fit_beats_extended);
  assign fit_toggles = {
    {(MDK_CE_DATA_W - MDK_CE_RECS - MDK_RECS_W) {1'b0}},
    records_toggles(fit_records),
    fit_fill_toggles,
    {MDK_CE_FILL{1'b0}}
  };
  assign fit_parity = fit_stored_parity ^ ~entry_parity(fit_toggles);

endmodule
