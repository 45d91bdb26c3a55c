module mdk_ctx_status (
    clk,
    rst_n,
    ctx_advance,
    ctx_valid_s4,
    ctx_decide,
    ctx_context_s2,
    ctx_seq_s2,
    ctx_entry_bad_s3,
    ctx_corrupt_s3,
    ctx_final_quarantine,
    ctx_release,
    ctx_write,
    ctx_close,
    ctx_open,
    ctx_full,
    ctx_quarantine_error_s4,
    ctx_flush_idx,
    ctx_flush_close,
    ctx_flush_bad,
    ctx_flush_open,
    ctx_prefetch_error_valid,
    ctx_prefetch_error_taken,
    ctx_prefetch_error_source,
    ctx_prefetch_error_index,
    ctx_open_count,
    ctx_rec_delivered,
    ctx_rec_dropped,
    ctx_rec_quarantined,
    ctx_err_valid,
    ctx_err_src,
    ctx_err_index,
    ctx_err_seq
);

  `include "mdk_build.vh"
  `include "mdk_ring.vh"

  localparam integer OPEN_COUNT_W = MDK_CTX_W + 1;

  localparam [MDK_CTX_W-1:0] CTX_QUAR = MDK_CTX_QUAR[MDK_CTX_W-1:0];

  input wire clk;
  input wire rst_n;

  // stage 3 decision
  input wire ctx_advance;
  input wire ctx_valid_s4;
  input wire ctx_decide;
  input wire [MDK_CTX_W-1:0] ctx_context_s2;
  input wire [MDK_SEQ_W-1:0] ctx_seq_s2;
  input wire ctx_entry_bad_s3;
  input wire ctx_corrupt_s3;
  input wire ctx_final_quarantine;
  input wire ctx_release;
  input wire ctx_write;
  input wire ctx_close;
  input wire ctx_open;
  input wire ctx_full;
  input wire ctx_quarantine_error_s4;

  // chunk flush
  input wire [MDK_CTX_W-1:0] ctx_flush_idx;
  input wire ctx_flush_close;
  input wire ctx_flush_bad;
  input wire ctx_flush_open;

  // prefetch errors
  input wire ctx_prefetch_error_valid;
  output wire ctx_prefetch_error_taken;
  input wire [MDK_ERR_SRC_W-1:0] ctx_prefetch_error_source;
  input wire [MDK_ERR_INDEX_W-1:0] ctx_prefetch_error_index;

  // counts, outcomes and errors
  output reg [OPEN_COUNT_W-1:0] ctx_open_count;
  output reg ctx_rec_delivered;
  output reg ctx_rec_dropped;
  output reg ctx_rec_quarantined;
  output reg ctx_err_valid;
  output reg [MDK_ERR_SRC_W-1:0] ctx_err_src;
  output reg [MDK_ERR_INDEX_W-1:0] ctx_err_index;
  output reg [MDK_SEQ_W-1:0] ctx_err_seq;

  // open chunks
  wire [   OPEN_COUNT_W-1:0] ctx_open_up;
  wire [   OPEN_COUNT_W-1:0] ctx_open_down;

  // errors
  wire                       ctx_commit_error;
  wire                       ctx_flush_error;
  wire [MDK_ERR_INDEX_W-1:0] ctx_commit_error_index;

  // open chunk count
  assign ctx_open_up = {{(OPEN_COUNT_W - 1) {1'b0}}, ctx_open};
  assign ctx_open_down = {
    {(OPEN_COUNT_W - 2) {1'b0}}, {1'b0, ctx_corrupt_s3} + {1'b0, ctx_close} + {1'b0, ctx_full}
  };

  // an upset of two bits can still mislead the open bit and its copy, so the
  // count stops at zero rather than wrap
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_open_count <= {OPEN_COUNT_W{1'b0}};
    end else if (ctx_decide) begin
      ctx_open_count <= (ctx_open_count + ctx_open_up < ctx_open_down) ? {OPEN_COUNT_W{1'b0}} :
          ctx_open_count + ctx_open_up - ctx_open_down;
    end else if (ctx_flush_close && ctx_flush_open && ctx_open_count != {OPEN_COUNT_W{1'b0}}) begin
      ctx_open_count <= ctx_open_count - 1'b1;
    end
  end

  // record outcomes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_rec_delivered   <= 1'b0;
      ctx_rec_dropped     <= 1'b0;
      ctx_rec_quarantined <= 1'b0;
    end else begin
      ctx_rec_delivered   <= ctx_decide && ctx_write && !ctx_final_quarantine;
      ctx_rec_dropped     <= ctx_decide && ctx_release;
      ctx_rec_quarantined <= ctx_decide && ctx_write && ctx_final_quarantine;
    end
  end

  // errors, commit first
  // records still in commit when a flush starts are decided while it waits, so
  // only the flush's own close takes its index
  assign ctx_flush_error = ctx_flush_close && ctx_flush_bad;
  assign ctx_commit_error = (ctx_decide && ctx_entry_bad_s3) ||
      (ctx_valid_s4 && ctx_advance && ctx_quarantine_error_s4) ||
      ctx_flush_error;
  assign ctx_commit_error_index = {
    {(MDK_ERR_INDEX_W - MDK_CTX_W) {1'b0}},
    ctx_flush_error ? ctx_flush_idx : ctx_valid_s4 ? CTX_QUAR : ctx_context_s2
  };
  assign ctx_prefetch_error_taken = ctx_prefetch_error_valid && !ctx_commit_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_err_valid <= 1'b0;
      ctx_err_src   <= {MDK_ERR_SRC_W{1'b0}};
      ctx_err_index <= {MDK_ERR_INDEX_W{1'b0}};
      ctx_err_seq   <= {MDK_SEQ_W{1'b0}};
    end else begin
      ctx_err_valid <= ctx_commit_error || ctx_prefetch_error_valid;
      if (ctx_commit_error) begin
        ctx_err_src   <= MDK_ERR_CONTEXT;
        ctx_err_index <= ctx_commit_error_index;
        ctx_err_seq   <= ctx_flush_error ? {MDK_SEQ_W{1'b0}} : ctx_seq_s2;
      end else if (ctx_prefetch_error_valid) begin
        ctx_err_src   <= ctx_prefetch_error_source;
        ctx_err_index <= ctx_prefetch_error_index;
        ctx_err_seq   <= {MDK_SEQ_W{1'b0}};
      end
    end
  end

endmodule
