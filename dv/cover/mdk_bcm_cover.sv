module mdk_bcm_cover (
    clk,
    rst_n,
    prs_idx_valid,
    prs_idx_no_call,
    prs_idx_seq,
    bcm_res_valid,
    bcm_res_match,
    bcm_res_one_mm,
    bcm_res_seq
);
  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_iface.vh"
  `include "mdk_ring.vh"
  `include "mdk_table.vh"

  localparam integer INDEX_READS = 2;
  localparam integer READ_NC_W = 2 * MDK_HALF_MAX;
  localparam integer SLOTS_W = 6;
  localparam integer COUNT_W = 4;

  input wire clk;
  input wire rst_n;
  input wire prs_idx_valid;
  input wire [MDK_BC_TABLES*MDK_HALF_MAX-1:0] prs_idx_no_call;
  input wire [MDK_SEQ_W-1:0] prs_idx_seq;
  input wire bcm_res_valid;
  input wire [INDEX_READS*MDK_MATCH_W-1:0] bcm_res_match;
  input wire [INDEX_READS-1:0] bcm_res_one_mm;
  input wire [MDK_SEQ_W-1:0] bcm_res_seq;

  // no-calls per index read, kept by record
  reg [COUNT_W-1:0] nocalls_of[2**SLOTS_W][INDEX_READS];

  always @(posedge clk) begin
    if (prs_idx_valid) begin
      for (int read = 0; read < INDEX_READS; read++)
        nocalls_of[prs_idx_seq[SLOTS_W-1:0]][read] <=
            COUNT_W'($countones(prs_idx_no_call[read*READ_NC_W+:READ_NC_W]));
    end
  end

  // index reads 1 and 2
  wire [COUNT_W-1:0] nocalls_1 = nocalls_of[bcm_res_seq[SLOTS_W-1:0]][0];
  wire [MDK_MATCH_W-1:0] match_1 = bcm_res_match[0*MDK_MATCH_W+:MDK_MATCH_W];

  c_one_nocall_matches_1 : cover property (@(posedge clk) disable iff (!rst_n)
      bcm_res_valid && nocalls_1 == 1 && match_1 == MDK_MATCH_ONE && bcm_res_one_mm[0]);
  c_two_nocalls_no_match_1 : cover property (@(posedge clk) disable iff (!rst_n)
      bcm_res_valid && nocalls_1 == 2 && match_1 == MDK_MATCH_NONE);
  c_ambiguous_1 : cover property (@(posedge clk) disable iff (!rst_n)
      bcm_res_valid && match_1 == MDK_MATCH_AMBIGUOUS);

  wire [COUNT_W-1:0] nocalls_2 = nocalls_of[bcm_res_seq[SLOTS_W-1:0]][1];
  wire [MDK_MATCH_W-1:0] match_2 = bcm_res_match[1*MDK_MATCH_W+:MDK_MATCH_W];

  c_one_nocall_matches_2 : cover property (@(posedge clk) disable iff (!rst_n)
      bcm_res_valid && nocalls_2 == 1 && match_2 == MDK_MATCH_ONE && bcm_res_one_mm[1]);
  c_two_nocalls_no_match_2 : cover property (@(posedge clk) disable iff (!rst_n)
      bcm_res_valid && nocalls_2 == 2 && match_2 == MDK_MATCH_NONE);
  c_ambiguous_2 : cover property (@(posedge clk) disable iff (!rst_n)
      bcm_res_valid && match_2 == MDK_MATCH_AMBIGUOUS);
endmodule
