module mdk_csr_window (
    clk,
    rst_n,
    csr_wr_strobe,
    csr_wr_word,
    csr_w_data,
    csr_tbl_req,
    csr_tbl_we,
    csr_tbl_sel_q,
    csr_tbl_index_q,
    csr_tbl_data,
    csr_tbl_busy,
    csr_tbl_perr,
    csr_tbl_target_ok,
    bcm_tbl_ack,
    bcm_tbl_rdata,
    bcm_tbl_perr,
    pair_tbl_ack,
    pair_tbl_rdata,
    pair_tbl_perr,
    cnt_tbl_ack,
    cnt_tbl_rdata,
    cnt_tbl_perr
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"

  `include "mdk_csr_map.vh"
  localparam integer SS_ENTRIES = 64;
  localparam integer TBL_LIMIT_W = TBL_INDEX_W + 1;
  localparam [TBL_LIMIT_W-1:0] BC_LIMIT = MDK_BC_BUCKETS[TBL_LIMIT_W-1:0];
  localparam [TBL_LIMIT_W-1:0] PAIR_LIMIT = MDK_PAIR_BUCKETS[TBL_LIMIT_W-1:0];
  localparam [TBL_LIMIT_W-1:0] SS_LIMIT = SS_ENTRIES[TBL_LIMIT_W-1:0];
  localparam [DATA_W-1:0] TBL_CMD_WRITE_WORD = {{DATA_W - 2{1'b0}}, MDK_TBL_CMD_WRITE};

  input wire clk;
  input wire rst_n;

  // accepted writes
  input wire [WR_W-1:0] csr_wr_strobe;
  input wire [TBL_WORD_W-1:0] csr_wr_word;
  input wire [DATA_W-1:0] csr_w_data;

  // window state
  output reg csr_tbl_req;
  output reg csr_tbl_we;
  output reg [MDK_TBL_SEL_W-1:0] csr_tbl_sel_q;
  output wire [TBL_INDEX_W-1:0] csr_tbl_index_q;
  output wire [TBL_DATA_W-1:0] csr_tbl_data;
  output reg csr_tbl_busy;
  output reg csr_tbl_perr;
  output reg csr_tbl_target_ok;

  // table owners
  input wire bcm_tbl_ack;
  input wire [TBL_DATA_W-1:0] bcm_tbl_rdata;
  input wire bcm_tbl_perr;
  input wire pair_tbl_ack;
  input wire [TBL_DATA_W-1:0] pair_tbl_rdata;
  input wire pair_tbl_perr;
  input wire cnt_tbl_ack;
  input wire [TBL_DATA_W-1:0] cnt_tbl_rdata;
  input wire cnt_tbl_perr;

  reg window_ack_sel;
  reg [TBL_DATA_W-1:0] window_rdata_sel;
  reg window_perr_sel;
  reg [TBL_LIMIT_W-1:0] window_limit;
  reg window_sel_ok;
  wire window_done;
  wire window_capture;

  // table selected by the window
  always @* begin
    case (csr_tbl_sel_q)
      MDK_TBL_BC1A, MDK_TBL_BC1B, MDK_TBL_BC2A, MDK_TBL_BC2B: begin
        window_ack_sel   = bcm_tbl_ack;
        window_rdata_sel = bcm_tbl_rdata;
        window_perr_sel  = bcm_tbl_perr;
        window_limit     = BC_LIMIT;
        window_sel_ok    = 1'b1;
      end
      MDK_TBL_PAIR: begin
        window_ack_sel   = pair_tbl_ack;
        window_rdata_sel = pair_tbl_rdata;
        window_perr_sel  = pair_tbl_perr;
        window_limit     = PAIR_LIMIT;
        window_sel_ok    = 1'b1;
      end
      MDK_TBL_SPACE_SAVING: begin
        window_ack_sel   = cnt_tbl_ack;
        window_rdata_sel = cnt_tbl_rdata;
        window_perr_sel  = cnt_tbl_perr;
        window_limit     = SS_LIMIT;
        window_sel_ok    = 1'b1;
      end
      default: begin
        window_ack_sel   = 1'b0;
        window_rdata_sel = {TBL_DATA_W{1'b0}};
        window_perr_sel  = 1'b0;
        window_limit     = {TBL_LIMIT_W{1'b0}};
        window_sel_ok    = 1'b0;
      end
    endcase
    csr_tbl_target_ok = window_sel_ok && {1'b0, csr_tbl_index_q} < window_limit;
  end

  // the request is one cycle long, and select, index and data stay put until
  // the owning unit acknowledges
  assign window_done = csr_tbl_busy && !csr_tbl_req && window_ack_sel;
  assign window_capture = window_done && !csr_tbl_we;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_tbl_req   <= 1'b0;
      csr_tbl_we    <= 1'b0;
      csr_tbl_busy  <= 1'b0;
      csr_tbl_perr  <= 1'b0;
      csr_tbl_sel_q <= {MDK_TBL_SEL_W{1'b0}};
    end else begin
      csr_tbl_req <= csr_wr_strobe[WR_TBL_CMD];
      if (csr_wr_strobe[WR_TBL_CMD]) begin
        csr_tbl_busy <= 1'b1;
        csr_tbl_we   <= (csr_w_data == TBL_CMD_WRITE_WORD);
      end else if (window_done) begin
        csr_tbl_busy <= 1'b0;
      end
      if (window_capture) csr_tbl_perr <= window_perr_sel;
      if (csr_wr_strobe[WR_TBL_SEL]) csr_tbl_sel_q <= csr_w_data[MDK_TBL_SEL_W-1:0];
    end
  end

  mdk_greg #(
      .WIDTH(TBL_INDEX_W)
  ) u_index (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(csr_wr_strobe[WR_TBL_INDEX]),
      .reg_d (csr_w_data[TBL_INDEX_W-1:0]),
      .reg_q (csr_tbl_index_q)
  );

  // data words, written by software or by a read's acknowledge
  genvar word;
  generate
    for (word = 0; word < MDK_TBL_WORDS; word = word + 1) begin : g_word
      mdk_greg #(
          .WIDTH(DATA_W)
      ) u_data (
          .clk(clk),
          .rst_n(rst_n),
          .reg_en(window_capture ||
                  (csr_wr_strobe[WR_TBL_DATA] && csr_wr_word == word[TBL_WORD_W-1:0])),
          .reg_d(window_capture ? window_rdata_sel[DATA_W*word+:DATA_W] : csr_w_data),
          .reg_q(csr_tbl_data[DATA_W*word+:DATA_W])
      );
    end
  endgenerate

endmodule
