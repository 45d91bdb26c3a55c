module mdk_reg_array #(
    parameter integer WIDTH = 8,
    parameter integer ROWS  = 8,
    parameter integer PTR_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             array_load,
    input  wire [PTR_W-1:0] array_wr_ptr,
    input  wire [WIDTH-1:0] array_wr_data,
    input  wire [PTR_W-1:0] array_rd_ptr,
    output wire [WIDTH-1:0] array_rd_data
);

  wire [WIDTH-1:0] row_value[0:ROWS-1];

  // one register group per row, loaded at the write pointer
  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : gen_row
      localparam [PTR_W-1:0] ROW = row;

      mdk_greg #(
          .WIDTH(WIDTH),
          .RESET(0)
      ) u_row (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(array_load && array_wr_ptr == ROW),
          .reg_d (array_wr_data),
          .reg_q (row_value[row])
      );
    end
  endgenerate

  assign array_rd_data = row_value[array_rd_ptr];

endmodule
