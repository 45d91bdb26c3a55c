// one-hot read mux of a macro tiling
// the including wrapper defines ram_read and ram_read_bank
generate
  if (ROWS > 1) begin : gen_read_mux
    reg     [ ROWS-1:0] ram_row_s1;
    reg     [PAD_W-1:0] rdata_or;
    integer             sel_row;
    integer             or_row;

    always @(posedge clk) begin
      if (ram_read) begin
        for (sel_row = 0; sel_row < ROWS; sel_row = sel_row + 1) begin
          ram_row_s1[sel_row] <= (ram_read_bank == sel_row[BANK_W-1:0]);
        end
      end
    end

    always @(*) begin
      rdata_or = {PAD_W{1'b0}};
      for (or_row = 0; or_row < ROWS; or_row = or_row + 1) begin
        rdata_or = rdata_or | (row_rdata[or_row] & {PAD_W{ram_row_s1[or_row]}});
      end
    end

    assign ram_rdata_pad = rdata_or;
  end else begin : gen_single_row
    assign ram_rdata_pad = row_rdata[0];
  end
endgenerate
