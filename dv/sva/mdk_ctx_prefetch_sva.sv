module mdk_ctx_prefetch_sva (
    clk,
    rst_n,
    ctx_rd_valid,
    axw_rd_ready,
    ctx_rd_addr,
    ctx_rd_len,
    axw_rdat_valid,
    axw_rdat_last,
    ctx_free_cons,
    ctx_pf_stopped,
    pf_head_valid,
    pf_head_pop,
    pf_evt_valid,
    pf_evt_ready,
    pf_evt_entry,
    pf_err_valid,
    pf_err_taken,
    pf_err_src,
    pf_err_index,
    pf_inflight,
    pf_ram_count,
    pf_desc_empty,
    pf_beat_use,
    pf_take,
    pf_first,
    pf_lane0,
    pf_desc_last,
    pf_capacity,
    pf_rd_row_addr,
    pf_draining,
    pf_bank_wen,
    pf_bank_waddr,
    pf_bank_ren,
    pf_rd_to_head,
    pf_rd_issue,
    pf_scrub_read,
    pf_scrub_new,
    pf_rd_fresh,
    pf_scrub_chk
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"

  localparam integer COUNT_W = MDK_PF_W + 2;
  localparam integer PTR_W = MDK_PF_W + 1;
  localparam integer BANK_ADDR_W = MDK_PF_W - 2;

  input wire clk;
  input wire rst_n;
  input wire ctx_rd_valid;
  input wire axw_rd_ready;
  input wire [MDK_ADDR_W-1:0] ctx_rd_addr;
  input wire [7:0] ctx_rd_len;
  input wire axw_rdat_valid;
  input wire axw_rdat_last;
  input wire [MDK_RING_IDX_W-1:0] ctx_free_cons;
  input wire ctx_pf_stopped;
  input wire pf_head_valid;
  input wire pf_head_pop;
  input wire pf_evt_valid;
  input wire pf_evt_ready;
  input wire [MDK_RING_ENTRY_W-1:0] pf_evt_entry;
  input wire pf_err_valid;
  input wire pf_err_taken;
  input wire [MDK_ERR_SRC_W-1:0] pf_err_src;
  input wire [MDK_ERR_INDEX_W-1:0] pf_err_index;
  input wire [COUNT_W-1:0] pf_inflight;
  input wire [PTR_W-1:0] pf_ram_count;
  input wire pf_desc_empty;
  input wire pf_beat_use;
  input wire [2:0] pf_take;
  input wire pf_first;
  input wire [1:0] pf_lane0;
  input wire [1:0] pf_desc_last;
  input wire [COUNT_W-1:0] pf_capacity;
  input wire [BANK_ADDR_W-1:0] pf_rd_row_addr;
  input wire pf_draining;
  input wire [3:0] pf_bank_wen;
  input wire [4*BANK_ADDR_W-1:0] pf_bank_waddr;
  input wire [3:0] pf_bank_ren;
  input wire pf_rd_to_head;
  input wire pf_rd_issue;
  input wire pf_scrub_read;
  input wire pf_scrub_new;
  input wire pf_rd_fresh;
  input wire pf_scrub_chk;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // read requests
  a_rd_stable :
  assert property (ctx_rd_valid && !axw_rd_ready |=> ctx_rd_valid && $stable(
      {ctx_rd_addr, ctx_rd_len}
  ));
  a_rd_aligned :
  assert property (ctx_rd_valid |-> ctx_rd_addr[4:0] == 5'd0);
  a_rd_page :
  assert property (ctx_rd_valid |-> 13'(ctx_rd_addr[11:0]) + (13'(ctx_rd_len) + 13'd1) * 13'd32 <=
      13'd4096);
  a_rd_not_draining :
  assert property ($rose(ctx_rd_valid) |-> !$past(pf_draining));

  // room for every entry in flight
  a_room :
  assert property (32'(pf_inflight) + 32'(pf_ram_count) <= 32'(pf_capacity));
  a_data_expected :
  assert property (axw_rdat_valid |-> !pf_desc_empty);
  a_take_in_request :
  assert property (pf_beat_use |-> pf_take != 3'd0 && pf_take <= 3'd4);
  a_single_beat :
  assert property (pf_beat_use && pf_first && axw_rdat_last |-> pf_desc_last >= pf_lane0);
  a_cons_moves_on_data :
  assert property (ctx_free_cons != $past(ctx_free_cons) |-> $past(pf_beat_use));

  // a bank never reads the row written in the same cycle
  for (genvar bank = 0; bank < 4; bank++) begin : gen_bank
    a_no_same_row :
    assert property (!(pf_bank_wen[bank] && pf_bank_ren[bank] &&
        pf_bank_waddr[bank*BANK_ADDR_W+:BANK_ADDR_W] == pf_rd_row_addr));
  end

  // head, events and errors
  a_head_load :
  assert property (pf_rd_to_head |-> !pf_head_valid);
  a_head_pop :
  assert property (pf_head_pop |-> pf_head_valid);
  a_evt_stable :
  assert property (pf_evt_valid && !pf_evt_ready |=> pf_evt_valid && $stable(pf_evt_entry));
  a_err_stable :
  assert property (pf_err_valid && !pf_err_taken |=> pf_err_valid && $stable(
      {pf_err_src, pf_err_index}
  ));

  // the scrub reads only in cycles without a head read
  a_scrub_port :
  assert property (!(pf_scrub_read && pf_rd_issue));
  a_bank_check_shared :
  assert property (!(pf_rd_fresh && pf_scrub_chk));

  c_scrub_find :
  cover property (pf_scrub_new);
  c_stopped :
  cover property (ctx_pf_stopped);
  c_full :
  cover property (pf_ram_count == PTR_W'(MDK_PF_ENTRIES));

endmodule

bind mdk_ctx_prefetch mdk_ctx_prefetch_sva u_mdk_ctx_prefetch_sva (.*);
