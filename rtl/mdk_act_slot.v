module mdk_act_slot #(
    parameter integer SLOTS   = 4,
    parameter integer SLOT_W  = 2,
    parameter integer START_W = 64,
    parameter integer OUTB_W  = 8
) (
    clk,
    rst_n,
    start,
    start_slot,
    start_word,
    acc_alloc,
    acc_alloc_slot,
    acc_alloc_row,
    acc_close,
    acc_close_slot,
    acc_close_bytes,
    acc_close_q30,
    pre_we,
    pre_slot,
    pre_outcome,
    pre_to_undet,
    act_wb_we,
    wb_hdr,
    wb_bad,
    wb_slot,
    cmt_load,
    hdr_slot,
    cmt_slot,
    rp_slot,
    st_slot,
    hdr_word,
    cmt_word,
    rp_word,
    st_word,
    close_word,
    slot_body_done,
    slot_hdr_done,
    slot_out_perr
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"

  localparam integer CLOSE_W = 2 * MDK_POS_W;
  localparam integer PRE_W = OUTB_W + 1;
  localparam integer SLOT_WORD_W = START_W + CLOSE_W + PRE_W + MDK_WB_ROW_W;

  input wire clk;
  input wire rst_n;

  // writes
  input wire start;
  input wire [SLOT_W-1:0] start_slot;
  input wire [START_W-1:0] start_word;
  input wire acc_alloc;
  input wire [SLOT_W-1:0] acc_alloc_slot;
  input wire [MDK_WB_ROW_W-1:0] acc_alloc_row;
  input wire acc_close;
  input wire [SLOT_W-1:0] acc_close_slot;
  input wire [MDK_POS_W-1:0] acc_close_bytes;
  input wire [MDK_POS_W-1:0] acc_close_q30;
  input wire pre_we;
  input wire [SLOT_W-1:0] pre_slot;
  input wire [OUTB_W-1:0] pre_outcome;
  input wire pre_to_undet;

  // progress events
  input wire act_wb_we;
  input wire wb_hdr;
  input wire wb_bad;
  input wire [SLOT_W-1:0] wb_slot;
  input wire cmt_load;

  // reads
  input wire [SLOT_W-1:0] hdr_slot;
  input wire [SLOT_W-1:0] cmt_slot;
  input wire [SLOT_W-1:0] rp_slot;
  input wire [SLOT_W-1:0] st_slot;
  output reg [SLOT_WORD_W-1:0] hdr_word;
  output reg [SLOT_WORD_W-1:0] cmt_word;
  output reg [SLOT_WORD_W-1:0] rp_word;
  output reg [SLOT_WORD_W-1:0] st_word;
  output reg [SLOT_WORD_W-1:0] close_word;
  output reg [SLOTS-1:0] slot_body_done;
  output reg [SLOTS-1:0] slot_hdr_done;
  output reg [SLOTS-1:0] slot_out_perr;

  wire [SLOT_WORD_W-1:0] slot_word[0:SLOTS-1];

  // record fields by writing event
  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : gen_slot
      localparam [SLOT_W-1:0] SLOT = slot_index;

      wire [     START_W-1:0] start_q;
      wire [     CLOSE_W-1:0] close_q;
      wire [       PRE_W-1:0] pre_q;
      wire [MDK_WB_ROW_W-1:0] row_q;

      mdk_greg #(
          .WIDTH(START_W),
          .RESET(0)
      ) u_start (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(start && start_slot == SLOT),
          .reg_d (start_word),
          .reg_q (start_q)
      );

      mdk_greg #(
          .WIDTH(MDK_WB_ROW_W),
          .RESET(0)
      ) u_row (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(acc_alloc && acc_alloc_slot == SLOT),
          .reg_d (acc_alloc_row),
          .reg_q (row_q)
      );

      mdk_greg #(
          .WIDTH(CLOSE_W),
          .RESET(0)
      ) u_close (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(acc_close && acc_close_slot == SLOT),
          .reg_d ({acc_close_bytes, acc_close_q30}),
          .reg_q (close_q)
      );

      mdk_greg #(
          .WIDTH(PRE_W),
          .RESET(0)
      ) u_pre (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(pre_we && pre_slot == SLOT),
          .reg_d ({pre_outcome, pre_to_undet}),
          .reg_q (pre_q)
      );

      assign slot_word[slot_index] = {start_q, close_q, pre_q, row_q};
    end
  endgenerate

  // slot reads
  integer read_slot;

  always @* begin
    hdr_word   = {SLOT_WORD_W{1'b0}};
    cmt_word   = {SLOT_WORD_W{1'b0}};
    rp_word    = {SLOT_WORD_W{1'b0}};
    st_word    = {SLOT_WORD_W{1'b0}};
    close_word = {SLOT_WORD_W{1'b0}};
    for (read_slot = 0; read_slot < SLOTS; read_slot = read_slot + 1) begin
      hdr_word = hdr_word |
          (slot_word[read_slot] & {SLOT_WORD_W{hdr_slot == read_slot[SLOT_W-1:0]}});
      cmt_word = cmt_word |
          (slot_word[read_slot] & {SLOT_WORD_W{cmt_slot == read_slot[SLOT_W-1:0]}});
      rp_word = rp_word | (slot_word[read_slot] & {SLOT_WORD_W{rp_slot == read_slot[SLOT_W-1:0]}});
      st_word = st_word | (slot_word[read_slot] & {SLOT_WORD_W{st_slot == read_slot[SLOT_W-1:0]}});
      close_word = close_word |
          (slot_word[read_slot] & {SLOT_WORD_W{acc_close_slot == read_slot[SLOT_W-1:0]}});
    end
  end

  // slot progress
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_body_done <= {SLOTS{1'b0}};
      slot_hdr_done  <= {SLOTS{1'b0}};
      slot_out_perr  <= {SLOTS{1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (cmt_load && cmt_slot == slot[SLOT_W-1:0]) begin
          slot_body_done[slot] <= 1'b0;
          slot_hdr_done[slot]  <= 1'b0;
          slot_out_perr[slot]  <= 1'b0;
        end else begin
          if (acc_close && acc_close_slot == slot[SLOT_W-1:0]) slot_body_done[slot] <= 1'b1;
          if (act_wb_we && wb_hdr && wb_slot == slot[SLOT_W-1:0]) slot_hdr_done[slot] <= 1'b1;
          if (wb_bad && wb_slot == slot[SLOT_W-1:0]) slot_out_perr[slot] <= 1'b1;
        end
      end
    end
  end

endmodule
