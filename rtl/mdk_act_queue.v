module mdk_act_queue (
    clk,
    rst_n,
    pair_res_valid,
    pair_res_ctx,
    pair_res_profile,
    pair_res_route,
    pair_res_one_mm,
    pair_res_perr,
    pair_res_seq,
    pair_res_key,
    adp_res_valid,
    adp_res_len,
    adp_res_trimmed,
    adp_res_perr,
    start,
    key_pop,
    pair_empty,
    adp_empty,
    head_ctx,
    head_profile,
    head_route,
    head_one_mm,
    head_pair_perr,
    head_seq,
    head_len,
    head_trimmed,
    head_adp_perr,
    key_head
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"

  localparam integer HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam integer READS = 2;
  localparam integer PAIR_W = MDK_CTX_W + MDK_PROFILE_W + MDK_ROUTE_W + 2;
  localparam integer ADP_W = READS * MDK_POS_W + READS + 1;
  localparam integer FIFO_CNT_W = MDK_INFLIGHT_W;
  localparam integer QUEUE_PTR_W = MDK_INFLIGHT_W - 1;
  localparam integer KEY_ADDR_W = 6;
  localparam integer KEY_DEPTH = 1 << KEY_ADDR_W;
  localparam integer KEY_CNT_W = KEY_ADDR_W + 1;

  input wire clk;
  input wire rst_n;

  // decisions
  input wire pair_res_valid;
  input wire [MDK_CTX_W-1:0] pair_res_ctx;
  input wire [MDK_PROFILE_W-1:0] pair_res_profile;
  input wire [MDK_ROUTE_W-1:0] pair_res_route;
  input wire pair_res_one_mm;
  input wire pair_res_perr;
  input wire [MDK_SEQ_W-1:0] pair_res_seq;
  input wire [HALVES_W-1:0] pair_res_key;

  // adapter results
  input wire adp_res_valid;
  input wire [READS*MDK_POS_W-1:0] adp_res_len;
  input wire [READS-1:0] adp_res_trimmed;
  input wire adp_res_perr;

  // head record
  input wire start;
  input wire key_pop;
  output wire pair_empty;
  output wire adp_empty;
  output wire [MDK_CTX_W-1:0] head_ctx;
  output wire [MDK_PROFILE_W-1:0] head_profile;
  output wire [MDK_ROUTE_W-1:0] head_route;
  output wire head_one_mm;
  output wire head_pair_perr;
  output wire [MDK_SEQ_W-1:0] head_seq;
  output wire [READS*MDK_POS_W-1:0] head_len;
  output wire [READS-1:0] head_trimmed;
  output wire head_adp_perr;
  output wire [HALVES_W-1:0] key_head;

  wire [    PAIR_W-1:0] pair_head;
  wire [     ADP_W-1:0] adp_head;
  wire [FIFO_CNT_W-1:0] pair_count;

  // The other queue levels are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  pair_full;
  wire                  adp_full;
  wire [FIFO_CNT_W-1:0] adp_count;
  wire                  key_full;
  wire                  key_empty;
  wire [ KEY_CNT_W-1:0] key_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [    PAIR_W-1:0] pair_word;

  assign pair_word = {
    pair_res_ctx, pair_res_profile, pair_res_route, pair_res_one_mm, pair_res_perr
  };

  // decision and adapter queues
  // Both queues leave at start, so they share one read pointer.
  wire    [     PAIR_W-1:0] pair_mem   [0:MDK_INFLIGHT-1];
  wire    [      ADP_W-1:0] adp_mem    [0:MDK_INFLIGHT-1];
  reg     [QUEUE_PTR_W-1:0] pair_wptr;
  reg     [QUEUE_PTR_W-1:0] adp_wptr;
  reg     [QUEUE_PTR_W-1:0] head_ptr;
  reg     [ FIFO_CNT_W-1:0] pair_level;
  reg     [ FIFO_CNT_W-1:0] adp_level;
  reg     [     PAIR_W-1:0] pair_or;
  reg     [      ADP_W-1:0] adp_or;
  wire                      pair_put;
  wire                      adp_put;
  integer                   head_entry;

  assign pair_count = pair_level;
  assign adp_count  = adp_level;
  assign pair_full  = (pair_level == MDK_INFLIGHT[FIFO_CNT_W-1:0]);
  assign adp_full   = (adp_level == MDK_INFLIGHT[FIFO_CNT_W-1:0]);
  assign pair_empty = (pair_level == {FIFO_CNT_W{1'b0}});
  assign adp_empty  = (adp_level == {FIFO_CNT_W{1'b0}});
  assign pair_put   = pair_res_valid && (!pair_full || start);
  assign adp_put    = adp_res_valid && (!adp_full || start);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_wptr  <= {QUEUE_PTR_W{1'b0}};
      adp_wptr   <= {QUEUE_PTR_W{1'b0}};
      head_ptr   <= {QUEUE_PTR_W{1'b0}};
      pair_level <= {FIFO_CNT_W{1'b0}};
      adp_level  <= {FIFO_CNT_W{1'b0}};
    end else begin
      if (pair_put) pair_wptr <= pair_wptr + 1'b1;
      if (adp_put) adp_wptr <= adp_wptr + 1'b1;
      if (start) head_ptr <= head_ptr + 1'b1;
      if (pair_put && !start) pair_level <= pair_level + 1'b1;
      else if (start && !pair_put) pair_level <= pair_level - 1'b1;
      if (adp_put && !start) adp_level <= adp_level + 1'b1;
      else if (start && !adp_put) adp_level <= adp_level - 1'b1;
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < MDK_INFLIGHT; entry = entry + 1) begin : gen_queue_entry
      localparam [QUEUE_PTR_W-1:0] ENTRY = entry;

      mdk_greg #(
          .WIDTH(PAIR_W),
          .RESET(0)
      ) u_pair (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(pair_put && pair_wptr == ENTRY),
          .reg_d (pair_word),
          .reg_q (pair_mem[entry])
      );

      mdk_greg #(
          .WIDTH(ADP_W),
          .RESET(0)
      ) u_adp (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(adp_put && adp_wptr == ENTRY),
          .reg_d ({adp_res_len, adp_res_trimmed, adp_res_perr}),
          .reg_q (adp_mem[entry])
      );
    end
  endgenerate

  always @* begin
    pair_or = {PAIR_W{1'b0}};
    adp_or  = {ADP_W{1'b0}};
    for (head_entry = 0; head_entry < MDK_INFLIGHT; head_entry = head_entry + 1) begin
      pair_or = pair_or |
          (pair_mem[head_entry] & {PAIR_W{head_ptr == head_entry[QUEUE_PTR_W-1:0]}});
      adp_or = adp_or | (adp_mem[head_entry] & {ADP_W{head_ptr == head_entry[QUEUE_PTR_W-1:0]}});
    end
  end

  assign pair_head = pair_or;
  assign adp_head  = adp_or;

  // key queue
  // The key is needed only with the commit request, so it waits in the
  // register-file macro. Its row is read as the request loads, and the RAM
  // output holds it until the request is taken. A key is written long before
  // its commit, so a read never meets the write of its own row.
  reg  [ KEY_ADDR_W:0] key_wptr;
  reg  [ KEY_ADDR_W:0] key_rptr;
  wire [KEY_CNT_W-1:0] key_level;

  assign key_level = key_wptr - key_rptr;
  assign key_count = key_level;
  assign key_full  = (key_level == KEY_DEPTH[KEY_CNT_W-1:0]);
  assign key_empty = (key_level == {KEY_CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_wptr <= {(KEY_ADDR_W + 1) {1'b0}};
      key_rptr <= {(KEY_ADDR_W + 1) {1'b0}};
    end else begin
      if (pair_res_valid) key_wptr <= key_wptr + 1'b1;
      if (key_pop) key_rptr <= key_rptr + 1'b1;
    end
  end

  mdk_ram_1r1w #(
      .WIDTH (HALVES_W),
      .DEPTH (KEY_DEPTH),
      .ADDR_W(KEY_ADDR_W),
      .MACRO ("fakeregfile_64x64")
  ) u_key_ram (
      .clk      (clk),
      .ram_wen  (pair_res_valid),
      .ram_waddr(key_wptr[KEY_ADDR_W-1:0]),
      .ram_wdata(pair_res_key),
      .ram_ren  (key_pop),
      .ram_raddr(key_rptr[KEY_ADDR_W-1:0]),
      .ram_rdata(key_head)
  );

  assign {head_ctx, head_profile, head_route, head_one_mm, head_pair_perr} = pair_head;

  // Sequence numbers of good records are consecutive, so only the newest one
  // is kept and the head's number is counted back from it.
  wire [MDK_SEQ_W-1:0] tail_seq;

  mdk_greg #(
      .WIDTH(MDK_SEQ_W),
      .RESET(0)
  ) u_tail_seq (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pair_res_valid),
      .reg_d (pair_res_seq),
      .reg_q (tail_seq)
  );

  assign head_seq = tail_seq - {{(MDK_SEQ_W - FIFO_CNT_W) {1'b0}}, pair_count} + 1'b1;
  assign {head_len, head_trimmed, head_adp_perr} = adp_head;

endmodule
