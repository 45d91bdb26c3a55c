module mdk_fifo_sva #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4,
    parameter integer CNT_W = 3
) (
    input wire             clk,
    input wire             rst_n,
    input wire             fifo_push,
    input wire [WIDTH-1:0] fifo_wdata,
    input wire             fifo_full,
    input wire             fifo_pop,
    input wire [WIDTH-1:0] fifo_rdata,
    input wire             fifo_empty,
    input wire [CNT_W-1:0] fifo_count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshake rules
  a_no_overflow :
  assert property (!(fifo_push && fifo_full && !fifo_pop))
  else $error("%m: push into a full FIFO without a pop");

  a_no_underflow :
  assert property (!(fifo_pop && fifo_empty))
  else $error("%m: pop from an empty FIFO");

  // flags and count
  a_count_range :
  assert property (int'(fifo_count) <= DEPTH);
  a_full_flag :
  assert property (fifo_full == (fifo_count == CNT_W'(DEPTH)));
  a_empty_flag :
  assert property (fifo_empty == (fifo_count == '0));

  logic             took_push;
  logic             took_pop;
  logic [CNT_W-1:0] count_next;

  assign took_push  = fifo_push && (!fifo_full || fifo_pop);
  assign took_pop   = fifo_pop && !fifo_empty;
  assign count_next = fifo_count + took_push - took_pop;

  a_count_step :
  assert property (1'b1 |=> fifo_count == $past(count_next));

  // the head word stays put until it is popped
  a_head_stable :
  assert property (!fifo_empty && !fifo_pop |=> $stable(fifo_rdata));

  c_full_push_pop :
  cover property (fifo_full && fifo_push && fifo_pop);
  c_empty_after_full :
  cover property (fifo_full ##[1:$] fifo_empty);

endmodule

bind mdk_fifo mdk_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_mdk_fifo_sva (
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
