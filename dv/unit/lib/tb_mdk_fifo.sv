module tb_mdk_fifo;

  localparam integer HARNESSES = 5;

  reg                     clk;
  reg                     rst_n_in;
  wire                    rst_n;
  wire    [HARNESSES-1:0] done;
  integer                 errors      [HARNESSES];
  integer                 sync_errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mdk_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n)
  );

  tb_fifo_harness #(
      .WIDTH(8),
      .DEPTH(1)
  ) u_depth1 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_fifo_harness #(
      .WIDTH(8),
      .DEPTH(2)
  ) u_depth2 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_fifo_harness #(
      .WIDTH(13),
      .DEPTH(3)
  ) u_depth3 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_fifo_harness #(
      .WIDTH(13),
      .DEPTH(5)
  ) u_depth5 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_fifo_harness #(
      .WIDTH(40),
      .DEPTH(8)
  ) u_depth8 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[4]),
      .errors(errors[4])
  );

  `include "mdk_tb_random.svh"

  mdk_tb_random reset_random = new("reset");

  // reset is asserted between clock edges, several times under traffic. the
  // synchronized reset must fall at once and rise on the second rising edge
  task automatic pulse_reset(input int low_cycles);
    @(posedge clk);
    #3;
    rst_n_in = 1'b0;
    #1;
    if (rst_n !== 1'b0) begin
      sync_errors++;
      $display("tb_mdk_fifo: error: reset not asserted at once");
    end
    repeat (low_cycles) @(posedge clk);
    #3;
    rst_n_in = 1'b1;
    @(posedge clk);
    #1;
    if (rst_n !== 1'b0) begin
      sync_errors++;
      $display("tb_mdk_fifo: error: reset released after one edge");
    end
    @(posedge clk);
    #1;
    if (rst_n !== 1'b1) begin
      sync_errors++;
      $display("tb_mdk_fifo: error: reset not released after two edges");
    end
  endtask

  initial begin
    integer total;
    sync_errors = 0;
    rst_n_in    = 1'b1;
    #2;
    pulse_reset(3);
    repeat (4) begin
      repeat (reset_random.range(300, 700)) @(posedge clk);
      pulse_reset(reset_random.range(1, 4));
    end
    wait (&done);
    total = sync_errors;
    for (int h = 0; h < HARNESSES; h++) total += errors[h];
    if (total != 0) $fatal(1, "tb_mdk_fifo: FAIL, %0d errors", total);
    $display("tb_mdk_fifo: PASS");
    $finish;
  end

  initial begin
    repeat (100000) @(posedge clk);
    $fatal(1, "tb_mdk_fifo: FAIL, timeout");
  end

endmodule
