module mdk_ctx_check (
    check_entry,
    check_bad,
    check_open
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"

  localparam integer ENTRY_W = MDK_CE_W + 1;
  localparam integer ENTRY_COPY = MDK_CE_W;
  localparam integer OPEN_BYTE = MDK_CE_OPEN / 8;

  input wire [ENTRY_W-1:0] check_entry;
  output wire check_bad;
  output wire check_open;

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

  wire [MDK_CE_PAR_W-1:0] check_byte_bad;

  assign check_byte_bad = check_entry[MDK_CE_DATA_W+:MDK_CE_PAR_W] ^ entry_parity(
      check_entry[MDK_CE_DATA_W-1:0]
  );
  assign check_bad = (|check_byte_bad) || (check_entry[ENTRY_COPY] != check_entry[MDK_CE_OPEN]);

  // The copy of the open bit is used only when the byte that holds the open
  // bit fails its check, so no single upset can hide an open chunk or make up
  // one.
  assign check_open = check_byte_bad[OPEN_BYTE] ? check_entry[ENTRY_COPY] :
      check_entry[MDK_CE_OPEN];

endmodule
