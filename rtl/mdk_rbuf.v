module mdk_rbuf (
    clk,
    rst_n,
    ing_beat_valid,
    ing_beat_data,
    ing_beat_sop,
    ing_beat_eop,
    ing_rec_abort,
    ing_rec_seq,
    rbuf_in_ready,
    act_rd_start,
    rbuf_hd_valid,
    rbuf_hd_beats,
    rbuf_rd_valid,
    rbuf_rd_data,
    rbuf_rd_sop,
    rbuf_rd_eop,
    rbuf_rd_num,
    rbuf_err_valid,
    rbuf_err_src,
    rbuf_err_index,
    rbuf_err_seq,
    rbuf_idle
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"

  localparam integer PTR_W = MDK_RBUF_ROW_W + 1;
  localparam integer QUEUE_W = MDK_BEATS_W + MDK_SEQ_W;
  localparam integer QUEUE_COUNT_W = MDK_INFLIGHT_W;

  // ready looks at registered state that can be up to four presented beats
  // behind, and at most one record can open in that window
  localparam integer ROWS_READY = MDK_RBUF_ROWS - 4;
  localparam integer RECORDS_READY = MDK_INFLIGHT - 1;

`ifdef MDK_REDUCED
  localparam [8*24-1:0] RBUF_MACRO = "fakeregfile_64x64";
`else
  localparam [8*24-1:0] RBUF_MACRO = "fakeregfile_128x64";
`endif

  input wire clk;
  input wire rst_n;

  // ingress beats
  input wire ing_beat_valid;
  input wire [MDK_BEAT_W-1:0] ing_beat_data;
  input wire ing_beat_sop;
  input wire ing_beat_eop;
  input wire ing_rec_abort;
  input wire [MDK_SEQ_W-1:0] ing_rec_seq;
  output reg rbuf_in_ready;

  // read pass
  input wire act_rd_start;
  output wire rbuf_hd_valid;
  output wire [MDK_BEATS_W-1:0] rbuf_hd_beats;
  output reg rbuf_rd_valid;
  output wire [MDK_BEAT_W-1:0] rbuf_rd_data;
  output reg rbuf_rd_sop;
  output reg rbuf_rd_eop;
  output reg [MDK_BEAT_NUM_W-1:0] rbuf_rd_num;

  // errors and status
  output reg rbuf_err_valid;
  output wire [MDK_ERR_SRC_W-1:0] rbuf_err_src;
  output reg [MDK_ERR_INDEX_W-1:0] rbuf_err_index;
  output reg [MDK_SEQ_W-1:0] rbuf_err_seq;
  output wire rbuf_idle;

  // write side
  reg  [         PTR_W-1:0] rbuf_wr_tentative;
  reg  [         PTR_W-1:0] rbuf_wr_commit;
  reg  [   MDK_BEATS_W-1:0] rbuf_wr_beats;
  wire [   MDK_BEATS_W-1:0] rbuf_wr_beats_next;
  wire                      rbuf_wr_open;
  wire [         PTR_W-1:0] rbuf_used;

  // record queue
  wire                      rbuf_queue_push;
  wire [       QUEUE_W-1:0] rbuf_queue_wdata;
  wire [       QUEUE_W-1:0] rbuf_queue_rdata;
  wire                      rbuf_queue_empty;
  wire [ QUEUE_COUNT_W-1:0] rbuf_queue_count;

  // ready holds back a record before the queue can overflow, and the bound
  // checker reads the full flag
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      rbuf_queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     MDK_SEQ_W-1:0] rbuf_hd_seq;
  wire [   QUEUE_COUNT_W:0] rbuf_records_held;

  // read side
  reg                       rbuf_rd_active;
  reg  [         PTR_W-1:0] rbuf_rd_ptr;
  reg  [   MDK_BEATS_W-1:0] rbuf_rd_left;
  reg  [MDK_BEAT_NUM_W-1:0] rbuf_rd_beat;
  wire [     MDK_SEQ_W-1:0] rbuf_rd_seq;
  wire                      rbuf_rd_last;
  reg  [MDK_RBUF_ROW_W-1:0] rbuf_row_s1;
  reg  [     MDK_SEQ_W-1:0] rbuf_seq_s1;
  wire [     MDK_LANES-1:0] rbuf_lane_perr_s1;

  // tentative and committed write pointers
  assign rbuf_wr_open = rbuf_wr_tentative != rbuf_wr_commit;
  assign rbuf_wr_beats_next = ing_beat_sop ? {{(MDK_BEATS_W - 1) {1'b0}}, 1'b1} :
      rbuf_wr_beats + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbuf_wr_tentative <= {PTR_W{1'b0}};
      rbuf_wr_commit <= {PTR_W{1'b0}};
      rbuf_wr_beats <= {MDK_BEATS_W{1'b0}};
    end else if (ing_rec_abort) begin
      rbuf_wr_tentative <= rbuf_wr_commit;
      rbuf_wr_beats <= {MDK_BEATS_W{1'b0}};
    end else if (ing_beat_valid) begin
      rbuf_wr_tentative <= rbuf_wr_tentative + 1'b1;
      if (ing_beat_eop) begin
        rbuf_wr_commit <= rbuf_wr_tentative + 1'b1;
        rbuf_wr_beats  <= {MDK_BEATS_W{1'b0}};
      end else begin
        rbuf_wr_beats <= rbuf_wr_beats_next;
      end
    end
  end

  // record store
  mdk_ram_1r1w #(
      .WIDTH (MDK_BEAT_W),
      .DEPTH (MDK_RBUF_ROWS),
      .ADDR_W(MDK_RBUF_ROW_W),
      .MACRO (RBUF_MACRO)
  ) u_store (
      .clk      (clk),
      .ram_wen  (ing_beat_valid),
      .ram_waddr(rbuf_wr_tentative[MDK_RBUF_ROW_W-1:0]),
      .ram_wdata(ing_beat_data),
      .ram_ren  (rbuf_rd_active),
      .ram_raddr(rbuf_rd_ptr[MDK_RBUF_ROW_W-1:0]),
      .ram_rdata(rbuf_rd_data)
  );

  // records are read in the order they were stored and an abort rewinds its
  // rows, so a record's first row is always the read pointer and the queue
  // does not hold it
  assign rbuf_queue_push  = ing_beat_valid && ing_beat_eop;
  assign rbuf_queue_wdata = {rbuf_wr_beats_next, ing_rec_seq};

  mdk_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(MDK_INFLIGHT),
      .CNT_W(QUEUE_COUNT_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (rbuf_queue_push),
      .fifo_wdata(rbuf_queue_wdata),
      .fifo_full (rbuf_queue_full),
      .fifo_pop  (act_rd_start),
      .fifo_rdata(rbuf_queue_rdata),
      .fifo_empty(rbuf_queue_empty),
      .fifo_count(rbuf_queue_count)
  );

  assign {rbuf_hd_beats, rbuf_hd_seq} = rbuf_queue_rdata;
  assign rbuf_hd_valid = !rbuf_queue_empty;

  // ingress ready
  assign rbuf_used = rbuf_wr_tentative - rbuf_rd_ptr;
  assign rbuf_records_held = {1'b0, rbuf_queue_count} + {{QUEUE_COUNT_W{1'b0}}, rbuf_wr_open};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbuf_in_ready <= 1'b0;
    end else begin
      rbuf_in_ready <= (rbuf_used <= ROWS_READY[PTR_W-1:0]) &&
          (rbuf_records_held <= RECORDS_READY[QUEUE_COUNT_W:0]);
    end
  end

  // read pass
  assign rbuf_rd_last = rbuf_rd_active && (rbuf_rd_left == {{(MDK_BEATS_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbuf_rd_active <= 1'b0;
      rbuf_rd_ptr    <= {PTR_W{1'b0}};
      rbuf_rd_left   <= {MDK_BEATS_W{1'b0}};
      rbuf_rd_beat   <= {MDK_BEAT_NUM_W{1'b0}};
    end else begin
      if (rbuf_rd_active) rbuf_rd_ptr <= rbuf_rd_ptr + 1'b1;
      if (act_rd_start) begin
        rbuf_rd_active <= 1'b1;
        rbuf_rd_left   <= rbuf_hd_beats;
        rbuf_rd_beat   <= {MDK_BEAT_NUM_W{1'b0}};
      end else if (rbuf_rd_active) begin
        rbuf_rd_active <= !rbuf_rd_last;
        rbuf_rd_left   <= rbuf_rd_left - 1'b1;
        rbuf_rd_beat   <= rbuf_rd_beat + 1'b1;
      end
    end
  end

  mdk_greg #(
      .WIDTH(MDK_SEQ_W)
  ) u_rd_seq (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(act_rd_start),
      .reg_d (rbuf_hd_seq),
      .reg_q (rbuf_rd_seq)
  );

  // read beats at store output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbuf_rd_valid <= 1'b0;
      rbuf_rd_sop   <= 1'b0;
      rbuf_rd_eop   <= 1'b0;
    end else begin
      rbuf_rd_valid <= rbuf_rd_active;
      rbuf_rd_sop   <= rbuf_rd_active && (rbuf_rd_beat == {MDK_BEAT_NUM_W{1'b0}});
      rbuf_rd_eop   <= rbuf_rd_last;
    end
  end

  always @(posedge clk) begin
    rbuf_rd_num <= rbuf_rd_beat;
    rbuf_row_s1 <= rbuf_rd_ptr[MDK_RBUF_ROW_W-1:0];
    rbuf_seq_s1 <= rbuf_rd_seq;
  end

  // parity of every lane read
  genvar lane;

  generate
    for (lane = 0; lane < MDK_LANES; lane = lane + 1) begin : gen_lane
      assign rbuf_lane_perr_s1[lane] = ~^rbuf_rd_data[MDK_LANE_W*lane+:MDK_LANE_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rbuf_err_valid <= 1'b0;
    else rbuf_err_valid <= rbuf_rd_valid && (|rbuf_lane_perr_s1);
  end

  always @(posedge clk) begin
    rbuf_err_index <= {{(MDK_ERR_INDEX_W - MDK_RBUF_ROW_W) {1'b0}}, rbuf_row_s1};
    rbuf_err_seq   <= rbuf_seq_s1;
  end

  assign rbuf_err_src = MDK_ERR_RBUF;

  assign rbuf_idle = rbuf_queue_empty && !rbuf_wr_open && !rbuf_rd_active && !rbuf_rd_valid &&
      !rbuf_err_valid;

endmodule
