module mdk_prs_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         ing_beat_valid,
    input wire [287:0] ing_beat_data,
    input wire         ing_beat_sop,
    input wire         ing_beat_eop,
    input wire         ing_rec_abort,
    input wire [ 15:0] ing_rec_seq,
    input wire         prs_idx_valid,
    input wire [ 15:0] prs_idx_seq,
    input wire         prs_adp_valid,
    input wire [287:0] prs_adp_data,
    input wire         prs_adp_sop,
    input wire         prs_adp_eop,
    input wire         prs_adp_abort,
    input wire         rbuf_rd_valid,
    input wire [287:0] rbuf_rd_data,
    input wire         rbuf_rd_sop,
    input wire         rbuf_rd_eop,
    input wire [  4:0] rbuf_rd_num,
    input wire         prs_rp_valid,
    input wire [287:0] prs_rp_data,
    input wire         prs_rp_sop,
    input wire         prs_rp_eop,
    input wire [ 95:0] prs_rp_tag,
    input wire         prs_st_valid,
    input wire         prs_err_valid,
    input wire [  3:0] prs_err_src,
    input wire         prs_idle
);

  localparam int LANES = 32;
  localparam logic [2:0] TAG_HEADER = 3'd5;
  localparam logic [2:0] TAG_PAD = 3'd6;
  localparam logic [3:0] ERR_PRS = 4'd2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic bit tags_legal(input logic [95:0] tags, input bit header);
    for (int lane = 0; lane < LANES; lane++) begin
      if (tags[3*lane+:3] > TAG_PAD) return 1'b0;
      if (header != (tags[3*lane+:3] == TAG_HEADER)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ingress side
  a_idx_after_eop :
  assert property (ing_beat_valid && ing_beat_eop |-> ##2 prs_idx_valid);

  a_idx_only_after_eop :
  assert property (prs_idx_valid |-> $past(ing_beat_valid && ing_beat_eop, 2));

  a_idx_seq :
  assert property (prs_idx_valid |-> prs_idx_seq == $past(ing_rec_seq, 2));

  a_idx_spacing :
  assert property (prs_idx_valid |=> !prs_idx_valid [* 3]);

  a_adp_follows :
  assert property (prs_adp_valid == $past(ing_beat_valid) && prs_adp_abort == $past(ing_rec_abort));

  a_adp_beat :
  assert property (prs_adp_valid |-> prs_adp_data == $past(
      ing_beat_data
  ) && prs_adp_sop == $past(
      ing_beat_sop
  ) && prs_adp_eop == $past(
      ing_beat_eop
  ));

  a_err_source :
  assert property (prs_err_valid |-> prs_err_src == ERR_PRS && $past(ing_beat_valid));

  // read pass side
  a_read_gapless :
  assert property (rbuf_rd_valid && !rbuf_rd_eop |=> rbuf_rd_valid && rbuf_rd_num == $past(
      rbuf_rd_num
  ) + 5'd1);

  a_rp_follows :
  assert property (prs_rp_valid == $past(rbuf_rd_valid));

  a_rp_beat :
  assert property (prs_rp_valid |-> prs_rp_data == $past(
      rbuf_rd_data
  ) && prs_rp_sop == $past(
      rbuf_rd_sop
  ) && prs_rp_eop == $past(
      rbuf_rd_eop
  ));

  a_rp_tags :
  assert property (prs_rp_valid |-> tags_legal(prs_rp_tag, prs_rp_sop));

  a_st_after_eop :
  assert property (prs_rp_valid && prs_rp_eop |-> ##2 prs_st_valid);

  a_st_only_after_eop :
  assert property (prs_st_valid |-> $past(prs_rp_valid && prs_rp_eop, 2));

  a_idle_quiet :
  assert property (prs_idle |-> !prs_idx_valid && !prs_adp_valid && !prs_rp_valid && !prs_st_valid);

  c_back_to_back_reads :
  cover property (prs_rp_valid && prs_rp_eop ##1 prs_rp_valid && prs_rp_sop);
  c_abort :
  cover property (prs_adp_abort);

endmodule

bind mdk_prs mdk_prs_sva u_sva (.*);
