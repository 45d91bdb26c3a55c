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

  `include "mdk_ctx_parity.vh"

  wire [MDK_CE_PAR_W-1:0] check_byte_bad;

  assign check_byte_bad = check_entry[MDK_CE_DATA_W+:MDK_CE_PAR_W] ^ entry_parity(
      check_entry[MDK_CE_DATA_W-1:0]
  );
  assign check_bad = (|check_byte_bad) || (check_entry[ENTRY_COPY] != check_entry[MDK_CE_OPEN]);

  // the copy of the open bit is used only when the byte that holds the open
  // bit fails its check, so no single upset can hide an open chunk or make up
  // one
  assign check_open = check_byte_bad[OPEN_BYTE] ? check_entry[ENTRY_COPY] :
      check_entry[MDK_CE_OPEN];

endmodule
