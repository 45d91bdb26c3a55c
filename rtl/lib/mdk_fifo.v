module mdk_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4,
    parameter integer CNT_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             fifo_push,
    input  wire [WIDTH-1:0] fifo_wdata,
    output wire             fifo_full,
    input  wire             fifo_pop,
    output wire [WIDTH-1:0] fifo_rdata,
    output wire             fifo_empty,
    output wire [CNT_W-1:0] fifo_count
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST = DEPTH - 1;

  wire [WIDTH-1:0] fifo_mem     [0:DEPTH-1];
  reg  [PTR_W-1:0] fifo_wr_ptr;
  reg  [PTR_W-1:0] fifo_rd_ptr;
  reg  [CNT_W-1:0] fifo_cnt;
  wire             fifo_do_push;
  wire             fifo_do_pop;

  // a push into a full FIFO is taken only when the same cycle pops
  assign fifo_do_pop  = fifo_pop && !fifo_empty;
  assign fifo_do_push = fifo_push && (!fifo_full || fifo_do_pop);

  // pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
      fifo_cnt    <= {CNT_W{1'b0}};
    end else begin
      if (fifo_do_push)
        fifo_wr_ptr <= (fifo_wr_ptr == LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
      if (fifo_do_pop)
        fifo_rd_ptr <= (fifo_rd_ptr == LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : fifo_rd_ptr + 1'b1;
      if (fifo_do_push && !fifo_do_pop) fifo_cnt <= fifo_cnt + 1'b1;
      else if (fifo_do_pop && !fifo_do_push) fifo_cnt <= fifo_cnt - 1'b1;
    end
  end

  // storage, a gated entry per slot once a gate costs less than the hold multiplexers
  localparam integer GATE_MIN_W = 8;

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : gen_slot
      wire slot_load = fifo_do_push && (fifo_wr_ptr == slot[PTR_W-1:0]);

      if (WIDTH >= GATE_MIN_W) begin : gen_gated
        mdk_greg #(
            .WIDTH(WIDTH),
            .RESET(0)
        ) u_entry (
            .clk   (clk),
            .rst_n (rst_n),
            .reg_en(slot_load),
            .reg_d (fifo_wdata),
            .reg_q (fifo_mem[slot])
        );
      end else begin : gen_held
        reg [WIDTH-1:0] entry_q;

        always @(posedge clk) begin
          if (slot_load) entry_q <= fifo_wdata;
        end

        assign fifo_mem[slot] = entry_q;
      end
    end
  endgenerate

  assign fifo_full  = (fifo_cnt == DEPTH[CNT_W-1:0]);
  assign fifo_empty = (fifo_cnt == {CNT_W{1'b0}});
  assign fifo_count = fifo_cnt;
  assign fifo_rdata = fifo_mem[fifo_rd_ptr];

endmodule
