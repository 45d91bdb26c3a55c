module mdk_byte_restore #(
    parameter integer BYTES = 14
) (
    input  wire [BYTES*8-1:0] restore_raw,
    input  wire [    BYTES:0] restore_fail,
    input  wire [        7:0] restore_check,
    output reg  [BYTES*8-1:0] restore_data,
    output wire               restore_multiple
);

  localparam integer BYTE_W = 8;
  localparam integer FAIL_NODES = 1 << $clog2(BYTES + 1);

  reg     [    BYTE_W-1:0] syndrome;
  reg     [       BYTES:0] syndrome_column;
  reg     [FAIL_NODES-1:0] fail_any;
  reg     [FAIL_NODES-1:0] fail_two;
  integer                  row_bit;
  integer                  column_byte;
  integer                  data_byte;
  integer                  span;
  integer                  node;

  // syndrome
  // each bit is reduced over its own column, so it is a balanced tree rather
  // than a chain through the bytes
  always @(*) begin
    for (row_bit = 0; row_bit < BYTE_W; row_bit = row_bit + 1) begin
      for (column_byte = 0; column_byte < BYTES; column_byte = column_byte + 1) begin
        syndrome_column[column_byte] = restore_raw[BYTE_W*column_byte+row_bit];
      end
      syndrome_column[BYTES] = restore_check[row_bit];
      syndrome[row_bit] = ^syndrome_column;
    end
  end

  // restored bytes
  always @(*) begin
    for (data_byte = 0; data_byte < BYTES; data_byte = data_byte + 1) begin
      restore_data[BYTE_W*data_byte+:BYTE_W] = restore_raw[BYTE_W*data_byte+:BYTE_W]
          ^ (syndrome & {BYTE_W{restore_fail[data_byte]}});
    end
  end

  // two or more failures
  // the tree is as wide as the failure count rounded up to a power of two, so
  // every byte and the check byte reach its root
  always @(*) begin
    fail_any = {FAIL_NODES{1'b0}};
    fail_two = {FAIL_NODES{1'b0}};
    fail_any[BYTES:0] = restore_fail;
    for (span = 1; span < FAIL_NODES; span = span * 2) begin
      for (node = 0; node < FAIL_NODES; node = node + 2 * span) begin
        fail_two[node] = fail_two[node] | fail_two[node+span] | (fail_any[node] & fail_any[node+span]);
        fail_any[node] = fail_any[node] | fail_any[node+span];
      end
    end
  end

  assign restore_multiple = fail_two[0];

endmodule
