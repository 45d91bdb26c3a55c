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
    prefetch_head_valid,
    prefetch_head_pop,
    prefetch_event_valid,
    prefetch_event_ready,
    prefetch_event_entry,
    prefetch_error_valid,
    prefetch_error_taken,
    prefetch_error_source,
    prefetch_error_index,
    prefetch_inflight,
    prefetch_ram_count,
    prefetch_descriptor_empty,
    prefetch_beat_use,
    prefetch_take,
    prefetch_first_beat,
    prefetch_start_lane,
    prefetch_descriptor_last,
    prefetch_capacity,
    prefetch_read_row_addr,
    prefetch_draining,
    prefetch_bank_write_enable,
    prefetch_bank_write_addr,
    prefetch_bank_read_enable,
    prefetch_read_to_head,
    prefetch_read_issue,
    prefetch_scrub_read,
    prefetch_scrub_new,
    prefetch_read_fresh,
    prefetch_scrub_check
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
  input wire prefetch_head_valid;
  input wire prefetch_head_pop;
  input wire prefetch_event_valid;
  input wire prefetch_event_ready;
  input wire [MDK_RING_ENTRY_W-1:0] prefetch_event_entry;
  input wire prefetch_error_valid;
  input wire prefetch_error_taken;
  input wire [MDK_ERR_SRC_W-1:0] prefetch_error_source;
  input wire [MDK_ERR_INDEX_W-1:0] prefetch_error_index;
  input wire [COUNT_W-1:0] prefetch_inflight;
  input wire [PTR_W-1:0] prefetch_ram_count;
  input wire prefetch_descriptor_empty;
  input wire prefetch_beat_use;
  input wire [2:0] prefetch_take;
  input wire prefetch_first_beat;
  input wire [1:0] prefetch_start_lane;
  input wire [1:0] prefetch_descriptor_last;
  input wire [COUNT_W-1:0] prefetch_capacity;
  input wire [BANK_ADDR_W-1:0] prefetch_read_row_addr;
  input wire prefetch_draining;
  input wire [3:0] prefetch_bank_write_enable;
  input wire [4*BANK_ADDR_W-1:0] prefetch_bank_write_addr;
  input wire [3:0] prefetch_bank_read_enable;
  input wire prefetch_read_to_head;
  input wire prefetch_read_issue;
  input wire prefetch_scrub_read;
  input wire prefetch_scrub_new;
  input wire prefetch_read_fresh;
  input wire prefetch_scrub_check;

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
  assert property ($rose(ctx_rd_valid) |-> !$past(prefetch_draining));

  // room for every entry in flight
  a_room :
  assert property (32'(prefetch_inflight) + 32'(prefetch_ram_count) <= 32'(prefetch_capacity));
  a_data_expected :
  assert property (axw_rdat_valid |-> !prefetch_descriptor_empty);
  a_take_in_request :
  assert property (prefetch_beat_use |-> prefetch_take != 3'd0 && prefetch_take <= 3'd4);
  a_single_beat :
  assert property (prefetch_beat_use && prefetch_first_beat &&
      axw_rdat_last |-> prefetch_descriptor_last >= prefetch_start_lane);
  a_cons_moves_on_data :
  assert property (ctx_free_cons != $past(ctx_free_cons) |-> $past(prefetch_beat_use));

  // a bank never reads the row written in the same cycle
  for (genvar bank = 0; bank < 4; bank++) begin : gen_bank
    a_no_same_row :
    assert property (!(prefetch_bank_write_enable[bank] && prefetch_bank_read_enable[bank] &&
        prefetch_bank_write_addr[bank*BANK_ADDR_W+:BANK_ADDR_W] == prefetch_read_row_addr));
  end

  // head, events and errors
  a_head_load :
  assert property (prefetch_read_to_head |-> !prefetch_head_valid);
  a_head_pop :
  assert property (prefetch_head_pop |-> prefetch_head_valid);
  a_evt_stable :
  assert property (prefetch_event_valid && !prefetch_event_ready |=> prefetch_event_valid &&
      $stable(
      prefetch_event_entry
  ));
  a_err_stable :
  assert property (prefetch_error_valid && !prefetch_error_taken |=> prefetch_error_valid &&
      $stable(
      {prefetch_error_source, prefetch_error_index}
  ));

  // the scrub reads only in cycles without a head read
  a_scrub_port :
  assert property (!(prefetch_scrub_read && prefetch_read_issue));
  a_bank_check_shared :
  assert property (!(prefetch_read_fresh && prefetch_scrub_check));

  c_scrub_find :
  cover property (prefetch_scrub_new);
  c_stopped :
  cover property (ctx_pf_stopped);
  c_full :
  cover property (prefetch_ram_count == PTR_W'(MDK_PF_ENTRIES));

endmodule

bind mdk_ctx_prefetch mdk_ctx_prefetch_sva u_mdk_ctx_prefetch_sva (.*);
