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
    key_free,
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
    key_ready,
    key_head,
    key_perr,
    key_row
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
  localparam integer KEY_PAR_W = (HALVES_W + 7) / 8;
  localparam integer KEY_ROW_W = HALVES_W + KEY_PAR_W;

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
  input wire key_free;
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
  output wire key_ready;
  output wire [HALVES_W-1:0] key_head;
  output wire key_perr;
  output wire [KEY_ADDR_W-1:0] key_row;

  wire [    PAIR_W-1:0] pair_head;
  wire [     ADP_W-1:0] adp_head;
  wire [FIFO_CNT_W-1:0] pair_count;

  // the other queue levels are read only by the bound checker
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
  // both queues leave at start, so they share one read pointer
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
  // the head key is read ahead into the register file output, so its parity is
  // known before the commit request loads, and the next row is read only once
  // the request is taken. a row is read only after the edge that writes it, so
  // a read never meets the write of its own row
  reg  [ KEY_ADDR_W:0] key_wptr;
  reg  [ KEY_ADDR_W:0] key_rptr;
  wire [KEY_CNT_W-1:0] key_level;
  reg                  key_held;
  wire                 key_fetch;
  wire [KEY_ROW_W-1:0] key_wdata;
  wire [KEY_ROW_W-1:0] key_rdata;
  wire [KEY_PAR_W-1:0] key_check;

  assign key_level = key_wptr - key_rptr;
  assign key_count = key_level;
  assign key_full  = (key_level == KEY_DEPTH[KEY_CNT_W-1:0]);
  assign key_empty = (key_level == {KEY_CNT_W{1'b0}});
  assign key_fetch = !key_held && !key_empty && key_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_wptr <= {(KEY_ADDR_W + 1) {1'b0}};
      key_rptr <= {(KEY_ADDR_W + 1) {1'b0}};
      key_held <= 1'b0;
    end else begin
      if (pair_res_valid) key_wptr <= key_wptr + 1'b1;
      if (key_pop) key_rptr <= key_rptr + 1'b1;
      if (key_fetch) key_held <= 1'b1;
      else if (key_pop) key_held <= 1'b0;
    end
  end

  // the keys come from the half-key registers without parity, so it is
  // generated here
  assign key_wdata = {key_parity(pair_res_key), pair_res_key};

  mdk_ram_1r1w #(
      .WIDTH (KEY_ROW_W),
      .DEPTH (KEY_DEPTH),
      .ADDR_W(KEY_ADDR_W),
      .MACRO ("fakeregfile_64x64")
  ) u_key_ram (
      .clk      (clk),
      .ram_wen  (pair_res_valid),
      .ram_waddr(key_wptr[KEY_ADDR_W-1:0]),
      .ram_wdata(key_wdata),
      .ram_ren  (key_fetch),
      .ram_raddr(key_rptr[KEY_ADDR_W-1:0]),
      .ram_rdata(key_rdata)
  );

  assign key_ready = key_held;
  assign key_head  = key_rdata[HALVES_W-1:0];
  assign key_check = key_parity(key_head) ^ key_rdata[KEY_ROW_W-1:HALVES_W];
  assign key_perr  = |key_check;
  assign key_row   = key_rptr[KEY_ADDR_W-1:0];

  function [KEY_PAR_W-1:0] key_parity(input [HALVES_W-1:0] key);
    integer byte_index;
    integer bit_index;
    begin
      key_parity = {KEY_PAR_W{1'b1}};
      for (byte_index = 0; byte_index < KEY_PAR_W; byte_index = byte_index + 1) begin
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          if (byte_index * 8 + bit_index < HALVES_W) begin
            key_parity[byte_index] = key_parity[byte_index] ^ key[byte_index*8+bit_index];
          end
        end
      end
    end
  endfunction

  assign {head_ctx, head_profile, head_route, head_one_mm, head_pair_perr} = pair_head;

  // sequence numbers of good records are consecutive, so only the newest one
  // is kept and the head's number is counted back from it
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
