module mdk_cnt_ss_sva (
    clk,
    rst_n,
    ss_sweep,
    ss_update,
    ss_due,
    ss_key_load,
    ss_s1,
    ss_pick,
    ss_mask,
    ss_write,
    ss_mask_empty,
    ss_min,
    ss_next_min,
    ss_min_step,
    ss_entry_en,
    ss_win_start,
    ss_win_s1,
    ss_win_s2,
    ss_win_bad_s2,
    ss_copy_ren,
    ss_near,
    ss_loaded,
    ss_clear_apply,
    ss_clear_now,
    ss_searching,
    ss_done,
    ss_done_hit,
    ss_probe_s1,
    ss_more_s1,
    ss_check_s1,
    ss_verify_hit,
    ss_issue_probe,
    ss_issue_check,
    ss_stall,
    ss_found_bad,
    ss_err_pend,
    ss_err_take
);

  localparam integer ENTRIES = 64;
  localparam integer COUNT_W = 16;

  input wire clk;
  input wire rst_n;
  input wire ss_sweep;
  input wire ss_update;
  input wire ss_due;
  input wire ss_key_load;
  input wire ss_s1;
  input wire [ENTRIES-1:0] ss_pick;
  input wire [ENTRIES-1:0] ss_mask;
  input wire ss_write;
  input wire ss_mask_empty;
  input wire [COUNT_W-1:0] ss_min;
  input wire [COUNT_W-1:0] ss_next_min;
  input wire ss_min_step;
  input wire [ENTRIES-1:0] ss_entry_en;
  input wire ss_win_start;
  input wire ss_win_s1;
  input wire ss_win_s2;
  input wire ss_win_bad_s2;
  input wire ss_copy_ren;
  input wire ss_near;
  input wire ss_loaded;
  input wire ss_clear_apply;
  input wire ss_clear_now;
  input wire ss_searching;
  input wire ss_done;
  input wire ss_done_hit;
  input wire ss_probe_s1;
  input wire ss_more_s1;
  input wire ss_check_s1;
  input wire ss_verify_hit;
  input wire ss_issue_probe;
  input wire ss_issue_check;
  input wire ss_stall;
  input wire ss_found_bad;
  input wire ss_err_pend;
  input wire ss_err_take;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // one update at a time, at most one every 4 cycles
  a_update_alone :
  assert property (ss_update |-> ss_due && !ss_s1 && !ss_sweep);
  a_update_spacing :
  assert property (ss_update |=> !ss_update [* 3]);
  a_one_entry :
  assert property (ss_update |-> $onehot(ss_pick));

  // the key and the chosen entry stand still until the write
  a_key_held :
  assert property (ss_update |-> !ss_key_load);
  a_key_after_decision :
  assert property (ss_key_load |-> !ss_loaded && !ss_near && !ss_due);
  a_pick_held :
  assert property (ss_update && ss_done |=> $stable(ss_pick));
  a_pick_write :
  assert property (ss_s1 |-> !ss_issue_probe && !ss_issue_check);

  // an entry is written only by an update, the clear or the sweep
  a_entry_quiet :
  assert property (!ss_write && !ss_clear_apply && !ss_sweep |-> ss_entry_en == '0);
  a_entry_one :
  assert property (ss_write |-> $onehot(ss_entry_en));

  // The decision finds the search over, or over in its own cycle. The row of
  // a hit is still on the register file output.
  a_update_found :
  assert property (ss_update |-> ss_done || (ss_probe_s1 && !ss_more_s1));
  a_row_held :
  assert property (ss_done && ss_done_hit && (ss_near || ss_due) |-> !ss_copy_ren);
  a_search_reads_alone :
  assert property (ss_issue_probe || ss_issue_check |-> !ss_win_start);
  a_probe_one_read :
  assert property (!(ss_issue_probe && ss_issue_check));
  a_stall_only_search :
  assert property (ss_stall |-> ss_due && ss_probe_s1 && !ss_done);
  a_stall_ends :
  assert property (ss_stall |-> ##[1:ENTRIES] !ss_stall);
  a_check_after_search :
  assert property (ss_check_s1 |-> !ss_searching);

  // the read port and the table belong to one operation per cycle
  a_window_alone :
  assert property (ss_win_start |-> !ss_s1 && !ss_update && !ss_clear_apply);
  a_window_quiet :
  assert property (ss_win_start |-> ss_entry_en == '0);
  a_window_row_held :
  assert property (ss_win_s1 |-> !ss_copy_ren && !ss_clear_apply);
  a_clear_alone :
  assert property (ss_clear_apply |-> !ss_s1 && !ss_update);

  // minimum and mask
  a_mask_set :
  assert property (!ss_sweep |-> ss_mask != {ENTRIES{1'b0}});
  a_min_below :
  assert property (!ss_sweep && !ss_min_step |->
      ss_min < ss_next_min || ss_next_min == {COUNT_W{1'b1}});

  // a parity report is never overwritten
  a_report_room :
  assert property (ss_found_bad || (ss_win_s2 && ss_win_bad_s2) |-> !ss_err_pend || ss_err_take);
  a_report_one :
  assert property (!(ss_found_bad && ss_win_s2 && ss_win_bad_s2));

  c_hit :
  cover property (ss_update && ss_done_hit);
  c_hit_late :
  cover property (ss_update && !ss_done && ss_verify_hit);
  c_miss :
  cover property (ss_update && !ss_done && !ss_verify_hit);
  c_false_probe :
  cover property (ss_probe_s1 && !ss_verify_hit && !ss_done);
  c_stall :
  cover property (ss_stall);
  c_reload :
  cover property (ss_write && ss_mask_empty);
  c_bad_entry :
  cover property (ss_found_bad);
  c_clear_in_search :
  cover property (ss_clear_apply && (ss_loaded || ss_near) && !ss_done);
  c_window_between :
  cover property (ss_win_start && $past(ss_s1, 2));

endmodule

bind mdk_cnt_ss mdk_cnt_ss_sva u_mdk_cnt_ss_sva (.*);
