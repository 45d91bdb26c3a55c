module mdk_cnt_ss_sva (
    clk,
    rst_n,
    ss_sweep,
    ss_update,
    ss_s1,
    ss_s2,
    ss_hit_s1,
    ss_sel,
    ss_mask,
    ss_write,
    ss_mask_empty,
    ss_min,
    ss_next_min,
    ss_min_step,
    ss_win_s1,
    ss_clear_apply,
    ss_read_bad,
    ss_err_pend,
    ss_err_take
);

  localparam integer ENTRIES = 64;
  localparam integer COUNT_W = 16;

  input wire clk;
  input wire rst_n;
  input wire ss_sweep;
  input wire ss_update;
  input wire ss_s1;
  input wire ss_s2;
  input wire ss_hit_s1;
  input wire [ENTRIES-1:0] ss_sel;
  input wire [ENTRIES-1:0] ss_mask;
  input wire ss_write;
  input wire ss_mask_empty;
  input wire [COUNT_W-1:0] ss_min;
  input wire [COUNT_W-1:0] ss_next_min;
  input wire ss_min_step;
  input wire ss_win_s1;
  input wire ss_clear_apply;
  input wire ss_read_bad;
  input wire ss_err_pend;
  input wire ss_err_take;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // one update at a time, at most one every 4 cycles
  a_update_alone :
  assert property (ss_update |-> !ss_s1 && !ss_s2 && !ss_sweep);
  a_update_spacing :
  assert property (ss_update |=> !ss_update [* 3]);
  a_one_entry :
  assert property (ss_s1 |-> $onehot(ss_sel));
  a_write_pair :
  assert property (ss_write |=> !ss_write);

  // the read port and the table belong to one operation per cycle
  a_window_alone :
  assert property (ss_win_s1 |-> !ss_s1 && !ss_s2);
  a_clear_alone :
  assert property (ss_clear_apply |-> !ss_s1 && !ss_s2 && !ss_update);

  // minimum and mask
  a_mask_set :
  assert property (!ss_sweep |-> ss_mask != {ENTRIES{1'b0}});
  a_min_below :
  assert property (!ss_sweep && !ss_min_step |->
      ss_min < ss_next_min || ss_next_min == {COUNT_W{1'b1}});

  // a parity report is never overwritten
  a_report_room :
  assert property ((ss_s2 || ss_win_s1) && ss_read_bad |-> !ss_err_pend || ss_err_take);

  c_hit :
  cover property (ss_s2);
  c_miss :
  cover property (ss_s1 && !ss_hit_s1);
  c_reload :
  cover property (ss_write && ss_mask_empty);
  c_bad_hit :
  cover property (ss_s2 && ss_read_bad);
  c_window_between :
  cover property (ss_win_s1 && $past(ss_s2, 2));

endmodule

bind mdk_cnt_ss mdk_cnt_ss_sva u_mdk_cnt_ss_sva (.*);
