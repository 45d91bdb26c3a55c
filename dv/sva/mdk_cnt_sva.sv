module mdk_cnt_sva (
    clk,
    rst_n,
    ctx_cnt_valid,
    ctx_cnt_hold,
    cnt_ctx_stall,
    cnt_evt_valid,
    rng_cnt_evt_ready,
    cnt_evt_entry,
    cnt_err_valid,
    cnt_sweep_done,
    cnt_idle,
    cnt_valid_s1,
    cnt_valid_s2,
    cnt_valid_s3,
    cnt_write_s4,
    cnt_write_s5,
    cnt_write_s6,
    cnt_decide,
    cnt_evt_a_valid,
    cnt_evt_b_valid,
    cnt_sum_data,
    cnt_sum_par,
    cnt_f_new,
    cnt_c_new,
    cnt_ram_write,
    cnt_phase,
    cnt_drain_issue,
    cnt_drain_clear_ram,
    cnt_drain_decide,
    cnt_evt_d_valid,
    cnt_drain_busy,
    cnt_scrub_issue,
    cnt_scrub_s2,
    cnt_scrub_skip_s2,
    cnt_scrub_find,
    cnt_evt_d_scrub,
    cnt_evt_d_held
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"

  input wire clk;
  input wire rst_n;
  input wire ctx_cnt_valid;
  input wire ctx_cnt_hold;
  input wire cnt_ctx_stall;
  input wire cnt_evt_valid;
  input wire rng_cnt_evt_ready;
  input wire [MDK_RING_ENTRY_W-1:0] cnt_evt_entry;
  input wire cnt_err_valid;
  input wire cnt_sweep_done;
  input wire cnt_idle;
  input wire cnt_valid_s1;
  input wire cnt_valid_s2;
  input wire cnt_valid_s3;
  input wire cnt_write_s4;
  input wire cnt_write_s5;
  input wire cnt_write_s6;
  input wire cnt_decide;
  input wire cnt_evt_a_valid;
  input wire cnt_evt_b_valid;
  input wire [MDK_CR_DATA_W-1:0] cnt_sum_data;
  input wire [MDK_CR_PAR_W-1:0] cnt_sum_par;
  input wire [MDK_CR_W-1:0] cnt_f_new;
  input wire [MDK_CR_W-1:0] cnt_c_new;
  input wire cnt_ram_write;
  input wire [1:0] cnt_phase;
  input wire cnt_drain_issue;
  input wire cnt_drain_clear_ram;
  input wire cnt_drain_decide;
  input wire cnt_evt_d_valid;
  input wire cnt_drain_busy;
  input wire cnt_scrub_issue;
  input wire cnt_scrub_s2;
  input wire cnt_scrub_skip_s2;
  input wire cnt_scrub_find;
  input wire cnt_evt_d_scrub;
  input wire cnt_evt_d_held;

  function automatic logic [MDK_CR_PAR_W-1:0] row_parity(input logic [MDK_CR_DATA_W-1:0] data);
    logic [MDK_CR_PAR_W-1:0] parity;
    for (int byte_index = 0; byte_index < MDK_CR_PAR_W; byte_index++) begin
      parity[byte_index] = 1'b1;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (byte_index * 8 + bit_index < MDK_CR_DATA_W)
          parity[byte_index] ^= data[byte_index*8+bit_index];
      end
    end
    return parity;
  endfunction

  function automatic logic below_half(input logic [MDK_CR_W-1:0] row);
    return !row[MDK_CR_PASS+MDK_CNT_NARROW_W-1] && !row[MDK_CR_FAIL+MDK_CNT_NARROW_W-1] &&
        !row[MDK_CR_ONE_MM+MDK_CNT_NARROW_W-1] && !row[MDK_CR_TRIM+MDK_CNT_NARROW_W-1] &&
        !row[MDK_CR_Q30+MDK_CNT_WIDE_W-1] && !row[MDK_CR_YIELD+MDK_CNT_WIDE_W-1];
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // schedule follows the context unit
  a_valid_moves :
  assert property (ctx_cnt_valid |-> !ctx_cnt_hold && cnt_sweep_done);
  a_stage_spacing_a :
  assert property ($onehot0({cnt_valid_s1, cnt_valid_s2, cnt_valid_s3, cnt_write_s4}));
  a_stage_spacing_b :
  assert property ($onehot0({cnt_valid_s3, cnt_write_s4, cnt_write_s5, cnt_write_s6}));
  a_write_slot :
  assert property (cnt_ram_write |-> !ctx_cnt_valid);

  // events are never overwritten
  a_decide_room :
  assert property (cnt_decide |-> !cnt_evt_a_valid && !cnt_evt_b_valid);
  a_stall_pending :
  assert property (cnt_evt_a_valid || cnt_evt_b_valid |-> cnt_ctx_stall);
  a_drain_read_slot :
  assert property (!cnt_drain_issue || cnt_phase == 2'd1);
  a_drain_clear_slot :
  assert property (!cnt_drain_clear_ram || cnt_phase == 2'd3);
  a_drain_room :
  assert property (cnt_drain_decide |-> !cnt_evt_d_valid);
  // the scrub reads in the drain's slot only while no drain runs, and its
  // finding holds later decisions until it is posted
  a_scrub_slot :
  assert property (cnt_scrub_issue |-> cnt_phase == 2'd1 && !cnt_drain_busy && !cnt_drain_issue);
  a_scrub_room :
  assert property (cnt_scrub_issue |-> !cnt_evt_d_valid);
  a_scrub_post_first :
  assert property (cnt_evt_d_valid && cnt_evt_d_scrub |-> cnt_ctx_stall);
  a_scrub_post_before_decision :
  assert property (cnt_decide |-> !(cnt_evt_d_valid && cnt_evt_d_scrub));
  a_evt_stable :
  assert property (cnt_evt_valid && !rng_cnt_evt_ready |=> cnt_evt_valid && $stable(cnt_evt_entry));
  a_evt_held_valid :
  assert property (cnt_evt_d_held |-> cnt_evt_d_valid);

  // stored rows stay below half range and carry consistent parity
  a_sum_parity :
  assert property (cnt_decide |-> cnt_sum_par == row_parity(cnt_sum_data));
  a_final_below_half :
  assert property (cnt_decide |-> below_half(cnt_f_new));
  a_own_parity :
  assert property (cnt_decide |-> cnt_c_new[MDK_CR_W-1:MDK_CR_DATA_W] == row_parity(
      cnt_c_new[MDK_CR_DATA_W-1:0]
  ));
  a_idle :
  assert property (cnt_idle |-> !cnt_evt_valid && !cnt_valid_s3);

  c_drain_meets_record :
  cover property (cnt_drain_issue && cnt_valid_s1);

  c_event_stall :
  cover property (cnt_evt_valid && !rng_cnt_evt_ready);
  c_two_events :
  cover property (cnt_evt_a_valid && cnt_evt_b_valid);
  c_held_drain_post_passed :
  cover property (cnt_evt_d_held && (cnt_evt_a_valid || cnt_evt_b_valid));
  c_err :
  cover property (cnt_err_valid);
  c_scrub_find :
  cover property (cnt_drain_decide && cnt_scrub_find);
  c_scrub_skip :
  cover property (cnt_drain_decide && cnt_scrub_s2 && cnt_scrub_skip_s2);

endmodule

bind mdk_cnt mdk_cnt_sva u_mdk_cnt_sva (.*);
