module mdk_ctx_flush (
    clk,
    rst_n,
    csr_cmd_flush,
    ctx_sweep_done,
    ctx_busy,
    ctx_cmd_full,
    ctx_flush_open,
    prefetch_head_valid,
    prefetch_empty,
    prefetch_reads_idle,
    ctx_flush_busy,
    ctx_flush_admit,
    ctx_flush_idx,
    ctx_flush_read,
    ctx_flush_hold,
    ctx_flush_ram_read,
    ctx_flush_ram_write,
    ctx_flush_close,
    ctx_flush_push_close,
    ctx_flush_return
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"

  localparam [MDK_CTX_W-1:0] CTX_QUAR = MDK_CTX_QUAR[MDK_CTX_W-1:0];

  localparam [2:0] FLUSH_IDLE = 3'd0;
  localparam [2:0] FLUSH_WAIT = 3'd1;
  localparam [2:0] FLUSH_READ = 3'd2;
  localparam [2:0] FLUSH_HOLD = 3'd3;
  localparam [2:0] FLUSH_CLOSE = 3'd4;
  localparam [2:0] FLUSH_RETURN = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire csr_cmd_flush;
  input wire ctx_sweep_done;
  input wire ctx_busy;
  input wire ctx_cmd_full;
  input wire ctx_flush_open;
  input wire prefetch_head_valid;
  input wire prefetch_empty;
  input wire prefetch_reads_idle;
  output wire ctx_flush_busy;
  output wire ctx_flush_admit;
  output reg [MDK_CTX_W-1:0] ctx_flush_idx;
  output wire ctx_flush_read;
  output wire ctx_flush_hold;
  output wire ctx_flush_ram_read;
  output wire ctx_flush_ram_write;
  output wire ctx_flush_close;
  output wire ctx_flush_push_close;
  output wire ctx_flush_return;

  reg  [2:0] ctx_flush_state;
  wire       ctx_flush_sample;

  // commit is closed while the flush runs. records taken before it started
  // are still admitted while it waits for the schedule to empty
  assign ctx_flush_busy = ctx_flush_state != FLUSH_IDLE;
  assign ctx_flush_admit = (ctx_flush_state == FLUSH_IDLE) || (ctx_flush_state == FLUSH_WAIT);
  assign ctx_flush_sample = !ctx_flush_idx[MDK_SAMPLE_W];
  assign ctx_flush_read = ctx_flush_state == FLUSH_READ;
  assign ctx_flush_hold = ctx_flush_state == FLUSH_HOLD;
  assign ctx_flush_ram_read = ctx_flush_read && ctx_flush_sample;
  assign ctx_flush_close = (ctx_flush_state == FLUSH_CLOSE) && (!ctx_flush_open || !ctx_cmd_full);
  assign ctx_flush_push_close = ctx_flush_close && ctx_flush_open;
  assign ctx_flush_ram_write = ctx_flush_close && ctx_flush_sample;
  assign ctx_flush_return = (ctx_flush_state == FLUSH_RETURN) && prefetch_head_valid &&
      !ctx_cmd_full;

  // once the free-ring reads in flight have landed, every context is read and
  // its open chunk closed, and then every prefetched chunk goes back in a
  // completion of zero records. the schedule is empty by then, so each entry
  // is read into stage 1 and checked into stage 2 like a record's
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_flush_state <= FLUSH_IDLE;
      ctx_flush_idx   <= {MDK_CTX_W{1'b0}};
    end else begin
      case (ctx_flush_state)
        FLUSH_IDLE: begin
          if (csr_cmd_flush && ctx_sweep_done) ctx_flush_state <= FLUSH_WAIT;
        end
        FLUSH_WAIT: begin
          if (!ctx_busy && prefetch_reads_idle) begin
            ctx_flush_state <= FLUSH_READ;
            ctx_flush_idx   <= {MDK_CTX_W{1'b0}};
          end
        end
        FLUSH_READ: ctx_flush_state <= FLUSH_HOLD;
        FLUSH_HOLD: begin
          ctx_flush_state <= FLUSH_CLOSE;
        end
        FLUSH_CLOSE: begin
          if (ctx_flush_close) begin
            ctx_flush_idx   <= ctx_flush_idx + 1'b1;
            ctx_flush_state <= (ctx_flush_idx == CTX_QUAR) ? FLUSH_RETURN : FLUSH_READ;
          end
        end
        default: begin
          if (prefetch_empty) ctx_flush_state <= FLUSH_IDLE;
        end
      endcase
    end
  end

endmodule
