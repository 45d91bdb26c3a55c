module mdk_ctx_flush (
    clk,
    rst_n,
    csr_cmd_flush,
    ctx_sweep_done,
    ctx_busy,
    ctx_cmd_full,
    ctx_fl_open,
    pf_head_valid,
    pf_empty,
    pf_reads_idle,
    ctx_flush_busy,
    ctx_fl_admit,
    ctx_fl_idx,
    ctx_fl_read,
    ctx_fl_hold,
    ctx_fl_ram_read,
    ctx_fl_ram_write,
    ctx_fl_close,
    ctx_fl_push_close,
    ctx_fl_return
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"

  localparam [MDK_CTX_W-1:0] CTX_QUAR = MDK_CTX_QUAR[MDK_CTX_W-1:0];

  localparam [2:0] FL_IDLE = 3'd0;
  localparam [2:0] FL_WAIT = 3'd1;
  localparam [2:0] FL_READ = 3'd2;
  localparam [2:0] FL_HOLD = 3'd3;
  localparam [2:0] FL_CLOSE = 3'd4;
  localparam [2:0] FL_RETURN = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire csr_cmd_flush;
  input wire ctx_sweep_done;
  input wire ctx_busy;
  input wire ctx_cmd_full;
  input wire ctx_fl_open;
  input wire pf_head_valid;
  input wire pf_empty;
  input wire pf_reads_idle;
  output wire ctx_flush_busy;
  output wire ctx_fl_admit;
  output reg [MDK_CTX_W-1:0] ctx_fl_idx;
  output wire ctx_fl_read;
  output wire ctx_fl_hold;
  output wire ctx_fl_ram_read;
  output wire ctx_fl_ram_write;
  output wire ctx_fl_close;
  output wire ctx_fl_push_close;
  output wire ctx_fl_return;

  reg  [2:0] ctx_fl_state;
  wire       ctx_fl_sample;

  // commit is closed while the flush runs. records taken before it started
  // are still admitted while it waits for the schedule to empty
  assign ctx_flush_busy = ctx_fl_state != FL_IDLE;
  assign ctx_fl_admit = (ctx_fl_state == FL_IDLE) || (ctx_fl_state == FL_WAIT);
  assign ctx_fl_sample = !ctx_fl_idx[MDK_SAMPLE_W];
  assign ctx_fl_read = ctx_fl_state == FL_READ;
  assign ctx_fl_hold = ctx_fl_state == FL_HOLD;
  assign ctx_fl_ram_read = ctx_fl_read && ctx_fl_sample;
  assign ctx_fl_close = (ctx_fl_state == FL_CLOSE) && (!ctx_fl_open || !ctx_cmd_full);
  assign ctx_fl_push_close = ctx_fl_close && ctx_fl_open;
  assign ctx_fl_ram_write = ctx_fl_close && ctx_fl_sample;
  assign ctx_fl_return = (ctx_fl_state == FL_RETURN) && pf_head_valid && !ctx_cmd_full;

  // once the free-ring reads in flight have landed, every context is read and
  // its open chunk closed, and then every prefetched chunk goes back in a
  // completion of zero records. the schedule is empty by then, so each entry
  // is read into stage 1 and checked into stage 2 like a record's
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_fl_state <= FL_IDLE;
      ctx_fl_idx   <= {MDK_CTX_W{1'b0}};
    end else begin
      case (ctx_fl_state)
        FL_IDLE: begin
          if (csr_cmd_flush && ctx_sweep_done) ctx_fl_state <= FL_WAIT;
        end
        FL_WAIT: begin
          if (!ctx_busy && pf_reads_idle) begin
            ctx_fl_state <= FL_READ;
            ctx_fl_idx   <= {MDK_CTX_W{1'b0}};
          end
        end
        FL_READ: ctx_fl_state <= FL_HOLD;
        FL_HOLD: begin
          ctx_fl_state <= FL_CLOSE;
        end
        FL_CLOSE: begin
          if (ctx_fl_close) begin
            ctx_fl_idx   <= ctx_fl_idx + 1'b1;
            ctx_fl_state <= (ctx_fl_idx == CTX_QUAR) ? FL_RETURN : FL_READ;
          end
        end
        default: begin
          if (pf_empty) ctx_fl_state <= FL_IDLE;
        end
      endcase
    end
  end

endmodule
