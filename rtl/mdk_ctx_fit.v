module mdk_ctx_fit (
    fit_entry,
    fit_beats,
    fit_units,
    fit_bad,
    fit_sum,
    fit_fits,
    fit_full,
    fit_par,
    fit_open
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"

  localparam integer UNITS_W = MDK_FILL_W + 1;
  localparam integer ENTRY_W = MDK_CE_W + 1;
  localparam integer ENTRY_COPY = MDK_CE_W;
  localparam integer OPEN_BYTE = MDK_CE_OPEN / 8;

  input wire [ENTRY_W-1:0] fit_entry;
  input wire [MDK_BEATS_W-1:0] fit_beats;
  input wire [UNITS_W-1:0] fit_units;
  output wire fit_bad;
  output wire [MDK_FILL_W-1:0] fit_sum;
  output wire fit_fits;
  output wire fit_full;
  output wire [MDK_CE_PAR_W-1:0] fit_par;
  output wire fit_open;

  // odd parity of each byte
  function [MDK_CE_PAR_W-1:0] entry_parity(input [MDK_CE_DATA_W-1:0] data);
    integer byte_index;
    integer bit_index;
    begin
      entry_parity = {MDK_CE_PAR_W{1'b1}};
      for (byte_index = 0; byte_index < MDK_CE_PAR_W; byte_index = byte_index + 1) begin
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          if (byte_index * 8 + bit_index < MDK_CE_DATA_W) begin
            entry_parity[byte_index] = entry_parity[byte_index] ^ data[byte_index*8+bit_index];
          end
        end
      end
    end
  endfunction

  // Carry into each bit of fill plus beats, by parallel prefix and apart from
  // the adder.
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

  // bits that change when one is added
  function [MDK_RECS_W-1:0] recs_toggles(input [MDK_RECS_W-1:0] recs);
    integer bit_index;
    begin
      recs_toggles = {MDK_RECS_W{1'b0}};
      for (bit_index = 0; bit_index < MDK_RECS_W; bit_index = bit_index + 1) begin
        recs_toggles[bit_index] = &(recs | ~({MDK_RECS_W{1'b1}} >> (MDK_RECS_W - bit_index)));
      end
    end
  endfunction

  wire [MDK_CE_DATA_W-1:0] fit_data;
  wire [MDK_CE_PAR_W-1:0] fit_stored_par;
  wire [MDK_CE_PAR_W-1:0] fit_byte_bad;
  wire [MDK_FILL_W-1:0] fit_fill;
  wire [MDK_RECS_W-1:0] fit_recs;
  wire [MDK_FILL_W-1:0] fit_beats_ext;
  wire [MDK_FILL_W-1:0] fit_fill_toggles;
  wire [MDK_CE_DATA_W-1:0] fit_toggles;
  wire [UNITS_W-1:0] fit_total;

  assign fit_data = fit_entry[MDK_CE_DATA_W-1:0];
  assign fit_stored_par = fit_entry[MDK_CE_DATA_W+:MDK_CE_PAR_W];
  assign fit_fill = fit_data[MDK_CE_FILL+:MDK_FILL_W];
  assign fit_recs = fit_data[MDK_CE_RECS+:MDK_RECS_W];
  assign fit_beats_ext = {{(MDK_FILL_W - MDK_BEATS_W) {1'b0}}, fit_beats};

  // check and room
  assign fit_byte_bad = fit_stored_par ^ entry_parity(fit_data);
  assign fit_bad = (|fit_byte_bad) || (fit_entry[ENTRY_COPY] != fit_data[MDK_CE_OPEN]);
  assign fit_total = {1'b0, fit_fill} + {1'b0, fit_beats_ext};
  assign fit_sum = fit_total[MDK_FILL_W-1:0];
  assign fit_fits = fit_data[MDK_CE_OPEN] && !fit_bad && (fit_total <= fit_units);
  assign fit_full = fit_total == fit_units;

  // The copy of the open bit is used only when the byte that holds the open
  // bit fails its check, so no single upset can hide an open chunk or make up
  // one.
  assign fit_open = fit_byte_bad[OPEN_BYTE] ? fit_entry[ENTRY_COPY] : fit_data[MDK_CE_OPEN];

  // The parity of the appended entry comes from the stored parity and the
  // adder carries, never from the new fields, so an adder fault is caught at
  // the next read.
  assign fit_fill_toggles = fit_beats_ext ^ fill_carries(fit_fill, fit_beats_ext);
  assign fit_toggles = {
    {(MDK_CE_DATA_W - MDK_CE_RECS - MDK_RECS_W) {1'b0}},
    recs_toggles(fit_recs),
    fit_fill_toggles,
    {MDK_CE_FILL{1'b0}}
  };
  assign fit_par = fit_stored_par ^ ~entry_parity(fit_toggles);

endmodule
