// context entry byte parity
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
