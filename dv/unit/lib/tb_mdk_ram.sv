module tb_mdk_ram;

  localparam integer HARNESSES = 9;

  reg                     clk;
  wire    [HARNESSES-1:0] done;
  integer                 errors[HARNESSES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // single-port geometries of the full and reduced builds
  tb_ram_sp_harness #(
      .WIDTH (124),
      .DEPTH (1024),
      .ADDR_W(10),
      .MACRO ("fakeram_256x128")
  ) u_barcode (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_ram_sp_harness #(
      .WIDTH (124),
      .DEPTH (64),
      .ADDR_W(6),
      .MACRO ("fakeram_256x128")
  ) u_barcode_reduced (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_ram_sp_harness #(
      .WIDTH (238),
      .DEPTH (1024),
      .ADDR_W(10),
      .MACRO ("fakeram7_256x256")
  ) u_pair (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_ram_sp_harness #(
      .WIDTH (66),
      .DEPTH (4096),
      .ADDR_W(12),
      .MACRO ("fakeram7_2048x39")
  ) u_context (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_ram_sp_harness #(
      .WIDTH (77),
      .DEPTH (256),
      .ADDR_W(8),
      .MACRO ("fakeram7_256x32")
  ) u_narrow (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  // two-port geometries
  tb_ram_1r1w_harness #(
      .WIDTH (288),
      .DEPTH (256),
      .ADDR_W(8),
      .MACRO ("fakeregfile_128x64")
  ) u_record (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  tb_ram_1r1w_harness #(
      .WIDTH (288),
      .DEPTH (64),
      .ADDR_W(6),
      .MACRO ("fakeregfile_128x64")
  ) u_record_reduced (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  tb_ram_1r1w_harness #(
      .WIDTH (288),
      .DEPTH (64),
      .ADDR_W(6),
      .MACRO ("fakeregfile_64x64")
  ) u_write_buffer (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  tb_ram_1r1w_harness #(
      .WIDTH (64),
      .DEPTH (256),
      .ADDR_W(8),
      .MACRO ("fakeregfile_128x64")
  ) u_prefetch (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  initial begin
    integer total;
    wait (&done);
    total = 0;
    for (int h = 0; h < HARNESSES; h++) total += errors[h];
    if (total != 0) $fatal(1, "tb_mdk_ram: FAIL, %0d errors", total);
    $display("tb_mdk_ram: PASS");
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "tb_mdk_ram: FAIL, timeout");
  end

endmodule
