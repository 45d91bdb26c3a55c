module mdk_cnt_ss_sva (
    clk,
    rst_n,
    ss_sweep,
    ss_update,
    ss_due,
    ss_key_load,
    ss_s1,
    ss_pick,
    ss_pick_hit,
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
    ss_clear_apply,
    ss_bad_s1,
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
  input wire ss_pick_hit;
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
  input wire ss_clear_apply;
  input wire ss_bad_s1;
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

  // the entry chosen a cycle ahead is still the one written
  a_key_held :
  assert property (ss_update |-> !ss_key_load);
  a_pick_held :
  assert property (ss_s1 |-> $stable(ss_pick) && $stable(ss_pick_hit));

  // an entry is written only by an update, the clear or the sweep
  a_entry_quiet :
  assert property (!ss_write && !ss_clear_apply && !ss_sweep |-> ss_entry_en == '0);
  a_entry_one :
  assert property (ss_write |-> $onehot(ss_entry_en));

  // the read port and the table belong to one operation per cycle
  a_window_alone :
  assert property (ss_win_start |-> !ss_s1 && !ss_update && !ss_clear_apply);
  a_window_quiet :
  assert property (ss_win_start |-> ss_entry_en == '0);
  a_window_row_held :
  assert property (ss_win_s1 |-> !ss_copy_ren && !ss_clear_apply);
  a_update_row :
  assert property (ss_update |-> !$past(ss_win_start) && ($past(ss_near) || $past(ss_due)));
  a_update_same_pick :
  assert property (ss_update && ss_pick_hit |-> $past(ss_pick) == ss_pick);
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
  assert property (ss_bad_s1 || (ss_win_s2 && ss_win_bad_s2) |-> !ss_err_pend || ss_err_take);

  c_hit :
  cover property (ss_s1 && ss_pick_hit);
  c_miss :
  cover property (ss_s1 && !ss_pick_hit);
  c_reload :
  cover property (ss_write && ss_mask_empty);
  c_bad_hit :
  cover property (ss_bad_s1);
  c_window_between :
  cover property (ss_win_start && $past(ss_s1, 2));

endmodule

bind mdk_cnt_ss mdk_cnt_ss_sva u_mdk_cnt_ss_sva (.*);
