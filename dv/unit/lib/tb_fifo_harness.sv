module tb_fifo_harness #(
    parameter integer WIDTH  = 8,
    parameter integer DEPTH  = 4,
    parameter integer CYCLES = 3000
) (
    input  wire    clk,
    input  wire    rst_n,
    output reg     done,
    output integer errors
);

  localparam integer CNT_W = $clog2(DEPTH + 1);

  reg              fifo_push;
  reg  [WIDTH-1:0] fifo_wdata;
  wire             fifo_full;
  reg              fifo_pop;
  wire [WIDTH-1:0] fifo_rdata;
  wire             fifo_empty;
  wire [CNT_W-1:0] fifo_count;

  mdk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .CNT_W(CNT_W)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (fifo_push),
      .fifo_wdata(fifo_wdata),
      .fifo_full (fifo_full),
      .fifo_pop  (fifo_pop),
      .fifo_rdata(fifo_rdata),
      .fifo_empty(fifo_empty),
      .fifo_count(fifo_count)
  );

  logic   [WIDTH-1:0] model              [$];
  integer             checks;
  integer             full_push_pops;
  integer             first_cycle_pushes;
  bit                 was_in_reset;
  bit                 inject_overflow;
  bit                 inject_underflow;

  `include "mdk_tb_random.svh"

  mdk_tb_random traffic_random = new($sformatf("%m"));

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 10) $display("%m: error at %0t: %0s", $time, what);
    end
  endtask

  initial begin
    int push_percent;
    int pop_percent;
    done               = 1'b0;
    errors             = 0;
    checks             = 0;
    full_push_pops     = 0;
    first_cycle_pushes = 0;
    was_in_reset       = 1'b1;
    fifo_push          = 1'b0;
    fifo_pop           = 1'b0;
    fifo_wdata         = '0;
    inject_overflow    = $test$plusargs("inject_overflow");
    inject_underflow   = $test$plusargs("inject_underflow");
    push_percent       = 50;
    pop_percent        = 50;

    for (int c = 0; c < CYCLES; c++) begin
      bit push;
      bit pop;
      @(negedge clk);

      // traffic mix changes every 100 cycles: filling, draining or balanced
      if (c % 100 == 0) begin
        push_percent = 20 + 30 * traffic_random.range(2);
        pop_percent  = 100 - push_percent;
      end

      if (!rst_n) begin
        // nothing is transferred while the FIFO is in reset
        model.delete();
        was_in_reset = 1'b1;
        check(fifo_empty && !fifo_full && fifo_count == 0, "not empty in reset");
        fifo_push = 1'b0;
        fifo_pop  = 1'b0;
        continue;
      end

      // outputs against the model
      check(int'(fifo_count) == model.size(), $sformatf(
            "count %0d, expected %0d", fifo_count, model.size()));
      check(fifo_empty == (model.size() == 0), "empty flag");
      check(fifo_full == (model.size() == DEPTH), "full flag");
      if (model.size() != 0) begin
        check(fifo_rdata === model[0], $sformatf("head %h, expected %h", fifo_rdata, model[0]));
      end

      // next request, legal unless a fault is being injected
      pop  = model.size() != 0 && traffic_random.range(99) < pop_percent;
      push = (model.size() < DEPTH || pop) && traffic_random.range(99) < push_percent;
      if (model.size() == DEPTH && traffic_random.range(3) == 0) begin
        push = 1'b1;
        pop  = 1'b1;
      end
      if (inject_overflow && c > CYCLES / 2 && model.size() == DEPTH) begin
        push = 1'b1;
        pop  = 1'b0;
      end
      if (inject_underflow && c > CYCLES / 2 && model.size() == 0) pop = 1'b1;
      if (was_in_reset) begin
        push = 1'b1;
        first_cycle_pushes++;
      end
      was_in_reset = 1'b0;

      if (push && pop && model.size() == DEPTH) full_push_pops++;
      fifo_push  = push;
      fifo_pop   = pop;
      fifo_wdata = WIDTH'(traffic_random.next());
      if (pop && model.size() != 0) void'(model.pop_front());
      if (push && model.size() < DEPTH) model.push_back(fifo_wdata);
    end

    @(negedge clk);
    fifo_push = 1'b0;
    fifo_pop  = 1'b0;
    check(full_push_pops > 0, "push and pop while full never happened");
    check(first_cycle_pushes > 1, "no push in the first cycle after reset");
    $display("%m: depth %0d, %0d checks, %0d full push-pops, %0d errors", DEPTH, checks,
             full_push_pops, errors);
    done = 1'b1;
  end

endmodule
