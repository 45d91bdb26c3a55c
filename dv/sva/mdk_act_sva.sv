module mdk_act_sva #(
    parameter integer SLOTS = 4,
    parameter integer SLOT_W = 2,
    parameter integer PTR_W = 3,
    parameter integer OCC_W = 9,
    parameter integer FIFO_CNT_W = 5,
    parameter integer WB_ROWS = 64,
    parameter integer WB_ROW_W = 6
) (
    input wire clk,
    input wire rst_n,

    input wire                  pair_res_valid,
    input wire                  adp_res_valid,
    input wire                  pair_full,
    input wire                  adp_full,
    input wire                  pair_empty,
    input wire                  adp_empty,
    input wire [FIFO_CNT_W-1:0] pair_count,
    input wire [FIFO_CNT_W-1:0] adp_count,
    input wire                  key_full,
    input wire                  key_pop,
    input wire                  key_empty,
    input wire                  key_ready,
    input wire                  key_perr,
    input wire                  key_report,
    input wire                  start,
    input wire                  rbuf_hd_valid,
    input wire [           5:0] rbuf_hd_beats,
    input wire                  act_rd_start,
    input wire [           6:0] act_prs_k,
    input wire                  prs_rp_valid,
    input wire                  prs_rp_sop,
    input wire                  prs_st_valid,
    input wire                  st_held,
    input wire                  hdr_load,
    input wire [          15:0] pair_res_seq,
    input wire [     PTR_W-1:0] start_ptr,
    input wire [     PTR_W-1:0] rp_ptr,
    input wire [     PTR_W-1:0] st_ptr,
    input wire [     PTR_W-1:0] hdr_ptr,
    input wire [     PTR_W-1:0] cmt_ptr,
    input wire                  acc_alloc,
    input wire                  acc_close,
    input wire [    SLOT_W-1:0] acc_close_slot,
    input wire                  lane_valid_s1,
    input wire                  lane_eop_s1,
    input wire                  lane_sop_s1,
    input wire                  flush_due,
    input wire                  skid_valid,
    input wire                  emit,
    input wire                  wb_hdr,
    input wire [    SLOT_W-1:0] wb_slot,
    input wire [    SLOT_W-1:0] acc_alloc_slot,
    input wire                  to_skid,
    input wire [           8:0] room_need,
    input wire [          15:0] head_seq,
    input wire [    WB_ROW_W:0] acc_wptr,
    input wire [    WB_ROW_W:0] axw_wb_rptr,
    input wire [     OCC_W-1:0] reserved,
    input wire [           5:0] acc_open_rows,
    input wire                  act_wb_we,
    input wire [  WB_ROW_W-1:0] act_wb_addr,
    input wire                  hdr_wr_valid,
    input wire                  hdr_wr_take,
    input wire                  cmt_load,
    input wire [     SLOTS-1:0] slot_body_done,
    input wire [     SLOTS-1:0] slot_hdr_done,
    input wire                  act_cmt_valid,
    input wire                  ctx_cmt_ready,
    input wire [          12:0] act_cmt_ctx,
    input wire [           7:0] act_cmt_outcome,
    input wire [           5:0] act_cmt_beats,
    input wire [  WB_ROW_W-1:0] act_cmt_row,
    input wire                  act_cmt_inc_pass,
    input wire                  act_cmt_inc_fail,
    input wire                  act_cmt_inc_one_mm,
    input wire                  act_cmt_inc_trim,
    input wire [           9:0] act_cmt_q30,
    input wire [           9:0] act_cmt_yield,
    input wire                  act_cmt_ss_valid,
    input wire [          47:0] act_cmt_ss_key,
    input wire [          15:0] act_cmt_seq,
    input wire                  act_err_valid,
    input wire [           4:0] act_err_src,
    input wire                  act_idle,
    input wire [          25:0] st_need,
    input wire [           3:0] st_profile,
    input wire [         111:0] csr_prof_k,
    input wire [          95:0] csr_prof_qmean,
    input wire [           9:0] cfg_len0,
    input wire [           9:0] cfg_len1
);

  localparam integer MIN_BEATS = 4;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // result queues
  a_pair_no_overflow :
  assert property (!(pair_res_valid && pair_full && !start))
  else $error("%m: decision queue overflow");

  a_adp_no_overflow :
  assert property (!(adp_res_valid && adp_full && !start))
  else $error("%m: adapter result queue overflow");

  a_start_has_results :
  assert property (start |-> !pair_empty && !adp_empty && rbuf_hd_valid);

  // the head's sequence number is counted back from the newest one
  logic        seq_seen;
  logic [15:0] seq_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_seen <= 1'b0;
    end else if (pair_res_valid) begin
      seq_seen <= 1'b1;
      seq_last <= pair_res_seq;
    end
  end

  a_seq_consecutive :
  assert property (pair_res_valid && seq_seen |-> pair_res_seq == seq_last + 16'd1)
  else $error("%m: decision sequence %0h does not follow %0h", pair_res_seq, seq_last);

  a_queues_in_step :
  assert property (int'(pair_count) <= 16 && int'(adp_count) <= 16);

  a_key_no_overflow :
  assert property (!(pair_res_valid && key_full && !key_pop))
  else $error("%m: key queue overflow");

  // the head key is read ahead, and a request loads only with it in hand
  a_key_for_commit :
  assert property (key_pop |-> !key_empty && cmt_load && key_ready);

  a_key_report_holds_commit :
  assert property (key_report |-> !cmt_load);

  a_key_error_reported :
  assert property (cmt_load && key_perr |=> key_report);

  a_key_error_quarantines :
  assert property (cmt_load && key_perr |=> act_cmt_valid && act_cmt_outcome[1:0] == 2'd3 &&
      !act_cmt_ss_valid);

  a_key_held :
  assert property (act_cmt_valid && !ctx_cmt_ready |=> $stable(act_cmt_ss_key));

  // read pass
  a_start_pulse_follows :
  assert property (start |=> act_rd_start);

  logic [6:0] since_start;
  logic [5:0] last_beats;
  logic       started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start <= '0;
      last_beats  <= '0;
      started     <= 1'b0;
    end else if (start) begin
      since_start <= 7'd1;
      last_beats  <= rbuf_hd_beats;
      started     <= 1'b1;
    end else if (since_start != '1) begin
      since_start <= since_start + 1'b1;
    end
  end

  a_start_spacing :
  assert property (start && started |-> since_start >= 7'(last_beats))
  else $error("%m: start %0d cycles after a %0d-beat record", since_start, last_beats);

  a_start_min_gap :
  assert property (start |=> !start [* MIN_BEATS - 1]);

  a_prs_k_held :
  assert property (!start |=> $stable(act_prs_k));

  a_sop_for_started :
  assert property (prs_rp_valid && prs_rp_sop |-> rp_ptr != start_ptr)
  else $error("%m: read-pass beat of a record that was never started");

  a_stats_for_started :
  assert property (prs_st_valid |-> st_ptr != start_ptr)
  else $error("%m: statistics for a record that was never started");

  a_stats_not_overrun :
  assert property (prs_st_valid |-> !st_held || hdr_load)
  else $error("%m: statistics arrived before the previous header was written");

  // the held decision belongs to the next header's record
  a_decision_for_next_header :
  assert property (PTR_W'(st_ptr - hdr_ptr) == PTR_W'(st_held))
  else $error("%m: held decision of slot %0d, next header in slot %0d", st_ptr - st_held, hdr_ptr);

  // quality thresholds by direct product
  function automatic logic [12:0] threshold(input logic [3:0] profile, input logic [9:0] len);
    logic [6:0] k;
    logic [5:0] qmean;
    k = csr_prof_k[7*profile+:7];
    qmean = csr_prof_qmean[6*profile+:6];
    return 13'(qmean) * ((10'(k) < len) ? 13'(k) : 13'(len));
  endfunction

  a_need_fresh :
  assert property (prs_st_valid |-> st_need == {threshold(
      st_profile, cfg_len1
  ), threshold(
      st_profile, cfg_len0
  )})
  else $error("%m: quality thresholds stale when statistics arrived");

  a_stats_after_sop :
  assert property (prs_st_valid |-> st_ptr != rp_ptr || (prs_rp_valid && prs_rp_sop));

  // slot pointers stay in order
  a_slots_bounded :
  assert property (PTR_W'(start_ptr - cmt_ptr) <= PTR_W'(SLOTS));

  a_copies_bounded :
  assert property (PTR_W'(start_ptr - hdr_ptr) <= PTR_W'(3));

  a_hdr_behind_start :
  assert property (PTR_W'(hdr_ptr - cmt_ptr) <= PTR_W'(start_ptr - cmt_ptr));

  a_rp_behind_start :
  assert property (PTR_W'(rp_ptr - cmt_ptr) <= PTR_W'(start_ptr - cmt_ptr));

  a_st_behind_rp :
  assert property (PTR_W'(st_ptr - cmt_ptr) <= PTR_W'(rp_ptr - cmt_ptr));

  a_cmt_behind_hdr :
  assert property (cmt_load |-> cmt_ptr != hdr_ptr);

  a_close_once :
  assert property (acc_close |-> !slot_body_done[acc_close_slot]);

  a_skid_drains :
  assert property (skid_valid && !(lane_valid_s1 && !lane_sop_s1) && !flush_due |=> !skid_valid)
  else $error("%m: skid row not written in an idle cycle");

  // accumulator
  // the partial row is loaded every cycle, which needs a record's beats
  // back to back
  a_record_without_gap :
  assert property (lane_valid_s1 && !lane_eop_s1 |=> lane_valid_s1 && !lane_sop_s1)
  else $error("%m: gap inside a record on the read pass");

  a_no_body_during_flush :
  assert property (flush_due |-> !(lane_valid_s1 && !lane_sop_s1))
  else $error("%m: body beat arrived while a flush row was pending");

  a_alloc_not_twice :
  assert property (acc_alloc |=> !acc_alloc);

  a_open_rows_bounded :
  assert property (int'(acc_open_rows) <= 32);

  // write buffer rows
  a_rows_in_buffer :
  assert property (int'((WB_ROW_W + 1)'(acc_wptr - axw_wb_rptr)) <= WB_ROWS)
  else $error("%m: write pointer ran past the released rows");

  // a body row that goes straight to the port is written as it is allocated
  logic direct_row;

  assign direct_row = emit && !skid_valid && !hdr_wr_valid;

  a_write_inside_window :
  assert property (act_wb_we |-> {1'b0, WB_ROW_W'(act_wb_addr - axw_wb_rptr[WB_ROW_W-1:0])} <
      (WB_ROW_W + 1)'(acc_wptr - axw_wb_rptr) + direct_row)
  else $error("%m: write to row %0d outside the allocated window", act_wb_addr);

  a_reserved_fits :
  assert property (int'((WB_ROW_W + 1)'(acc_wptr - axw_wb_rptr)) + int'(reserved) -
      int'(acc_open_rows) <= WB_ROWS);

  // the header row is the last row written for its record
  logic [SLOTS-1:0] header_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_written <= '0;
    end else begin
      if (act_wb_we && wb_hdr) header_written[wb_slot] <= 1'b1;
      if (acc_alloc) header_written[acc_alloc_slot] <= 1'b0;
    end
  end

  a_body_before_header :
  assert property (act_wb_we && !wb_hdr |-> !header_written[wb_slot])
  else $error("%m: body row of slot %0d written after its header", wb_slot);

  a_one_header :
  assert property (act_wb_we && wb_hdr |-> !header_written[wb_slot]);

  a_header_slot_free :
  assert property (hdr_wr_take |-> hdr_wr_valid);

  a_header_row_held :
  assert property (hdr_wr_valid && !hdr_wr_take |=> hdr_wr_valid);

  // commit handshake
  a_cmt_stable :
  assert property (act_cmt_valid && !ctx_cmt_ready |=> act_cmt_valid && $stable(
      {
        act_cmt_ctx,
        act_cmt_outcome,
        act_cmt_beats,
        act_cmt_row,
        act_cmt_inc_pass,
        act_cmt_inc_fail,
        act_cmt_inc_one_mm,
        act_cmt_inc_trim,
        act_cmt_q30,
        act_cmt_yield,
        act_cmt_ss_valid,
        act_cmt_ss_key,
        act_cmt_seq
      }
  ))
  else $error("%m: commit request changed while not accepted");

  a_cmt_one_count :
  assert property (act_cmt_valid |-> act_cmt_inc_pass != act_cmt_inc_fail);

  a_cmt_needs_header :
  assert property (cmt_load |-> slot_hdr_done[cmt_ptr[SLOT_W-1:0]]);

  a_cmt_beats_range :
  assert property (act_cmt_valid |-> act_cmt_beats >= 6'd1 && act_cmt_beats <= 6'd32);

  a_cmt_quarantine_ctx :
  assert property (act_cmt_valid && act_cmt_outcome[1:0] == 2'd3 |->
      act_cmt_outcome[7] && !act_cmt_ss_valid && act_cmt_inc_pass);

  a_cmt_dropped_adds_nothing :
  assert property (act_cmt_valid && act_cmt_outcome[1:0] == 2'd2 |->
      act_cmt_q30 == 10'd0 && act_cmt_yield == 10'd0 && act_cmt_inc_fail);

  a_cmt_q30_within_yield :
  assert property (act_cmt_valid |-> act_cmt_q30 <= act_cmt_yield);

  // one commit per started record, in start order
  logic [15:0] seq_queue[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_queue.delete();
    end else begin
      if (act_cmt_valid && ctx_cmt_ready) begin
        a_cmt_order :
        assert (seq_queue.size() > 0 && seq_queue[0] == act_cmt_seq)
        else $error("%m: commit of sequence %0h out of start order", act_cmt_seq);
        if (seq_queue.size() > 0) void'(seq_queue.pop_front());
      end
      if (start) seq_queue.push_back(head_seq);
    end
  end

  // errors and status
  a_err_source :
  assert property (act_err_valid |-> act_err_src == 5'd6 || act_err_src == 5'd17);

  a_idle_means_empty :
  assert property (act_idle |-> !act_cmt_valid && start_ptr == cmt_ptr && !act_wb_we);

  c_slots_full :
  cover property (PTR_W'(start_ptr - cmt_ptr) == PTR_W'(SLOTS));
  c_cmt_backpressure :
  cover property (act_cmt_valid && !ctx_cmt_ready);
  c_header_waits :
  cover property (hdr_wr_valid && !hdr_wr_take);
  c_header_first :
  cover property (hdr_wr_take && to_skid);
  c_flush_with_alloc :
  cover property (flush_due && acc_alloc);
  c_room_stall :
  cover property (rbuf_hd_valid && !pair_empty && !adp_empty && int'(room_need) > WB_ROWS);
  c_queue_full :
  cover property (pair_full);

endmodule

bind mdk_act mdk_act_sva #(
    .SLOTS     (SLOTS),
    .SLOT_W    (SLOT_W),
    .PTR_W     (PTR_W),
    .OCC_W     (OCC_W),
    .FIFO_CNT_W(MDK_INFLIGHT_W),
    .WB_ROWS   (MDK_WB_ROWS),
    .WB_ROW_W  (MDK_WB_ROW_W)
) u_mdk_act_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .pair_res_valid    (pair_res_valid),
    .adp_res_valid     (adp_res_valid),
    .pair_full         (u_queue.pair_full),
    .adp_full          (u_queue.adp_full),
    .pair_empty        (pair_empty),
    .adp_empty         (adp_empty),
    .pair_count        (u_queue.pair_count),
    .adp_count         (u_queue.adp_count),
    .key_full          (u_queue.key_full),
    .key_pop           (key_pop),
    .key_empty         (u_queue.key_empty),
    .key_ready         (key_ready),
    .key_perr          (key_perr),
    .key_report        (key_report),
    .start             (start),
    .rbuf_hd_valid     (rbuf_hd_valid),
    .rbuf_hd_beats     (rbuf_hd_beats),
    .act_rd_start      (act_rd_start),
    .act_prs_k         (act_prs_k),
    .prs_rp_valid      (prs_rp_valid),
    .prs_rp_sop        (prs_rp_sop),
    .prs_st_valid      (prs_st_valid),
    .st_held           (st_held),
    .hdr_load          (hdr_load),
    .pair_res_seq      (pair_res_seq),
    .start_ptr         (start_ptr),
    .rp_ptr            (rp_ptr),
    .st_ptr            (st_ptr),
    .hdr_ptr           (hdr_ptr),
    .cmt_ptr           (cmt_ptr),
    .acc_alloc         (acc_alloc),
    .acc_close         (acc_close),
    .acc_close_slot    (acc_close_slot),
    .lane_valid_s1     (lane_valid_s1),
    .lane_eop_s1       (lane_eop_s1),
    .lane_sop_s1       (lane_sop_s1),
    .flush_due         (u_acc.flush_due),
    .skid_valid        (u_acc.skid_valid),
    .emit              (u_acc.emit),
    .wb_hdr            (wb_hdr),
    .wb_slot           (wb_slot),
    .acc_alloc_slot    (acc_alloc_slot),
    .to_skid           (u_acc.to_skid),
    .room_need         (u_room.room_need),
    .head_seq          (head_seq),
    .acc_wptr          (acc_wptr),
    .axw_wb_rptr       (axw_wb_rptr),
    .reserved          (u_room.reserved),
    .acc_open_rows     (acc_open_rows),
    .act_wb_we         (act_wb_we),
    .act_wb_addr       (act_wb_addr),
    .hdr_wr_valid      (hdr_wr_valid),
    .hdr_wr_take       (hdr_wr_take),
    .cmt_load          (cmt_load),
    .slot_body_done    (slot_body_done),
    .slot_hdr_done     (slot_hdr_done),
    .act_cmt_valid     (act_cmt_valid),
    .ctx_cmt_ready     (ctx_cmt_ready),
    .act_cmt_ctx       (act_cmt_ctx),
    .act_cmt_outcome   (act_cmt_outcome),
    .act_cmt_beats     (act_cmt_beats),
    .act_cmt_row       (act_cmt_row),
    .act_cmt_inc_pass  (act_cmt_inc_pass),
    .act_cmt_inc_fail  (act_cmt_inc_fail),
    .act_cmt_inc_one_mm(act_cmt_inc_one_mm),
    .act_cmt_inc_trim  (act_cmt_inc_trim),
    .act_cmt_q30       (act_cmt_q30),
    .act_cmt_yield     (act_cmt_yield),
    .act_cmt_ss_valid  (act_cmt_ss_valid),
    .act_cmt_ss_key    (act_cmt_ss_key),
    .act_cmt_seq       (act_cmt_seq),
    .act_err_valid     (act_err_valid),
    .act_err_src       (act_err_src),
    .act_idle          (act_idle),
    .st_need           (u_prof.st_need),
    .st_profile        (u_prof.st_profile),
    .csr_prof_k        (csr_prof_k),
    .csr_prof_qmean    (csr_prof_qmean),
    .cfg_len0          (u_prof.cfg_len0),
    .cfg_len1          (u_prof.cfg_len1)
);

module mdk_act_lane_sva #(
    parameter integer LANES = 32
) (
    input wire               clk,
    input wire               rst_n,
    input wire               prs_rp_valid,
    input wire               prs_rp_sop,
    input wire [3*LANES-1:0] prs_rp_tag,
    input wire [        9:0] act_rp_trim0,
    input wire [        9:0] act_rp_trim1,
    input wire [        9:0] act_start0,
    input wire [        9:0] act_start1,
    input wire [  LANES-1:0] below0,
    input wire [  LANES-1:0] below1
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // trim test by base position
  logic        seen_sop;
  logic [ 9:0] trim0;
  logic [ 9:0] trim1;
  logic [ 9:0] start0;
  logic [ 9:0] start1;
  logic [10:0] body_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_sop <= 1'b0;
    end else if (prs_rp_valid && prs_rp_sop) begin
      seen_sop  <= 1'b1;
      trim0     <= act_rp_trim0;
      trim1     <= act_rp_trim1;
      start0    <= act_start0;
      start1    <= act_start1;
      body_base <= '0;
    end else if (prs_rp_valid) begin
      body_base <= body_base + 11'(LANES);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    wire [ 2:0] tag = prs_rp_tag[3*lane+:3];
    wire [11:0] pos0 = 12'(body_base) + 12'(lane) - 12'(start0);
    wire [11:0] pos1 = 12'(body_base) + 12'(lane) - 12'(start1);

    a_limit0 :
    assert property (seen_sop && prs_rp_valid && !prs_rp_sop && tag == 3'd0 |->
        below0[lane] == (pos0 < 12'(trim0)))
    else $error("%m: lane %0d position %0d against trim %0d", lane, pos0, trim0);

    a_limit1 :
    assert property (seen_sop && prs_rp_valid && !prs_rp_sop && tag == 3'd1 |->
        below1[lane] == (pos1 < 12'(trim1)))
    else $error("%m: lane %0d position %0d against trim %0d", lane, pos1, trim1);
  end

endmodule

bind mdk_act_lane mdk_act_lane_sva #(
    .LANES(MDK_LANES)
) u_mdk_act_lane_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .prs_rp_valid(prs_rp_valid),
    .prs_rp_sop  (prs_rp_sop),
    .prs_rp_tag  (prs_rp_tag),
    .act_rp_trim0(act_rp_trim0),
    .act_rp_trim1(act_rp_trim1),
    .act_start0  (act_start0),
    .act_start1  (act_start1),
    .below0      (below0),
    .below1      (below1)
);
