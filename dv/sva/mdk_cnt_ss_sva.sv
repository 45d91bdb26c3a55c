module mdk_cnt_ss_sva (
    clk,
    rst_n,
    ss_sweep,
    ss_update,
    ss_due,
    ss_key_load,
    ss_update_s1,
    ss_pick,
    ss_mask,
    ss_write,
    ss_mask_empty,
    ss_min,
    ss_next_min,
    ss_min_step,
    ss_entry_en,
    ss_win_pend,
    ss_win_start,
    ss_win_s1,
    ss_win_s2,
    ss_win_bad_s2,
    ss_win_owed,
    ss_win_post,
    ss_copy_ren,
    ss_loaded,
    ss_clear_apply,
    ss_clear_now,
    ss_search,
    ss_hit,
    ss_hits,
    ss_read_s1,
    ss_flop_bad_s1,
    ss_found_bad,
    ss_reload_bad,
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
  input wire ss_update_s1;
  input wire [ENTRIES-1:0] ss_pick;
  input wire [ENTRIES-1:0] ss_mask;
  input wire ss_write;
  input wire ss_mask_empty;
  input wire [COUNT_W-1:0] ss_min;
  input wire [COUNT_W-1:0] ss_next_min;
  input wire ss_min_step;
  input wire [ENTRIES-1:0] ss_entry_en;
  input wire ss_win_pend;
  input wire ss_win_start;
  input wire ss_win_s1;
  input wire ss_win_s2;
  input wire ss_win_bad_s2;
  input wire ss_win_owed;
  input wire ss_win_post;
  input wire ss_copy_ren;
  input wire ss_loaded;
  input wire ss_clear_apply;
  input wire ss_clear_now;
  input wire ss_search;
  input wire ss_hit;
  input wire [ENTRIES-1:0] ss_hits;
  input wire ss_read_s1;
  input wire ss_flop_bad_s1;
  input wire ss_found_bad;
  input wire ss_reload_bad;
  input wire ss_err_pend;
  input wire ss_err_take;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // set once the record loaded last has been searched, or a clear has ended
  // its search
  logic searched;

  // set from the search until the decision
  logic near;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) searched <= 1'b0;
    else if (ss_key_load) searched <= 1'b0;
    else if (ss_loaded || ss_clear_now) searched <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) near <= 1'b0;
    else if (ss_loaded) near <= 1'b1;
    else if (ss_due) near <= 1'b0;
  end

  // one update at a time, at most one every 4 cycles
  a_update_alone :
  assert property (ss_update |-> ss_due && !ss_update_s1 && !ss_sweep);
  a_update_spacing :
  assert property (ss_update |=> !ss_update [* 3]);
  a_one_entry :
  assert property (ss_update |-> $onehot(ss_pick));

  // the key and the chosen entry stand still until the write
  a_key_held :
  assert property (ss_update |-> !ss_key_load);
  a_key_after_decision :
  assert property (ss_key_load |-> !ss_loaded && !near && !ss_due);
  a_pick_held :
  assert property (ss_update |=> $stable(ss_pick));

  // an entry is written only by an update, the clear or the sweep
  a_entry_quiet :
  assert property (!ss_write && !ss_clear_apply && !ss_sweep |-> ss_entry_en == '0);
  a_entry_one :
  assert property (ss_write |-> $onehot(ss_entry_en));

  // the search takes the cycle after the key load whatever the keys, and
  // its row is checked in the next, so a record in the decision stage never
  // waits for the table
  a_search_one_cycle :
  assert property (ss_loaded |=> searched);
  a_decision_ready :
  assert property (ss_due |-> searched && !ss_loaded && !ss_read_s1);
  a_read_after_search :
  assert property (ss_read_s1 |-> $past(ss_search));
  a_search_reads_alone :
  assert property (ss_search |-> !ss_win_start && !ss_write);

  // the read port and the table belong to one operation per cycle
  a_window_alone :
  assert property (ss_win_start |-> !ss_update_s1 && !ss_update && !ss_clear_apply && !ss_search);
  a_window_quiet :
  assert property (ss_win_start |-> ss_entry_en == '0);
  a_window_row_held :
  assert property (ss_win_s1 |-> !ss_copy_ren && !ss_clear_apply && !ss_write && !ss_loaded);
  a_clear_alone :
  assert property (ss_clear_apply |-> !ss_update_s1 && !ss_update);

  // a waiting window read starts within four cycles unless a record waits
  // in its decision stage or a clear takes the cycle, whatever the record
  // rate. the fourth cycle is needed only when the write is held
  a_window_progress :
  assert property (ss_win_pend && !ss_win_start |->
      ##[1:4] (ss_win_start || ss_due || ss_clear_now));

  // minimum and mask
  a_mask_set :
  assert property (!ss_sweep |-> ss_mask != {ENTRIES{1'b0}});
  a_min_below :
  assert property (!ss_sweep && !ss_min_step |->
      ss_min < ss_next_min || ss_next_min == {COUNT_W{1'b1}});

  // a parity report is never overwritten, and a window finding waits at
  // most one cycle
  a_report_room :
  assert property (ss_found_bad || ss_reload_bad || ss_win_post |-> !ss_err_pend || ss_err_take);
  a_report_one :
  assert property ($onehot0({ss_found_bad, ss_reload_bad, ss_win_post}));
  a_window_owed_once :
  assert property (ss_win_owed |-> ss_win_post);

  c_hit :
  cover property (ss_update && ss_hit);
  c_miss :
  cover property (ss_update && !ss_hit);
  c_two_hits :
  cover property (ss_search && !$onehot0(ss_hits));
  c_reload :
  cover property (ss_write && ss_mask_empty);
  c_bad_flops :
  cover property (ss_found_bad && ss_flop_bad_s1);
  c_bad_read :
  cover property (ss_found_bad && !ss_flop_bad_s1);
  c_bad_reload :
  cover property (ss_reload_bad);
  c_clear_in_search :
  cover property (ss_clear_apply && (ss_loaded || ss_read_s1));
  c_window_between :
  cover property (ss_win_start && $past(ss_update_s1, 2));
  c_window_in_check :
  cover property (ss_win_start && ss_read_s1);
  c_window_owed :
  cover property (ss_win_owed);

endmodule

bind mdk_cnt_ss mdk_cnt_ss_sva u_mdk_cnt_ss_sva (.*);
