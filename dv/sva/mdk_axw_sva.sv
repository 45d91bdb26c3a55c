module mdk_axw_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [ 47:0] m_axi_awaddr,
    input wire [  7:0] m_axi_awlen,
    input wire [  2:0] m_axi_awsize,
    input wire [  1:0] m_axi_awburst,
    input wire [  3:0] m_axi_awcache,
    input wire [  2:0] m_axi_awprot,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire [255:0] m_axi_wdata,
    input wire [ 31:0] m_axi_wstrb,
    input wire [ 31:0] m_axi_wuser,
    input wire         m_axi_wlast,
    input wire         m_axi_bvalid,
    input wire         m_axi_bready,
    input wire         m_axi_arvalid,
    input wire         m_axi_arready,
    input wire [ 47:0] m_axi_araddr,
    input wire [  7:0] m_axi_arlen,
    input wire [  2:0] m_axi_arsize,
    input wire [  1:0] m_axi_arburst,
    input wire [  3:0] m_axi_arcache,
    input wire [  2:0] m_axi_arprot,
    input wire         m_axi_rvalid,
    input wire         m_axi_rready,
    input wire         m_axi_rlast,
    input wire         ctx_cmd_valid,
    input wire         axw_cmd_ready,
    input wire [  1:0] ctx_cmd_kind,
    input wire [ 47:0] ctx_cmd_addr,
    input wire [  5:0] ctx_cmd_beats,
    input wire [  6:0] ctx_cmd_row,
    input wire [ 15:0] ctx_cmd_ctx,
    input wire [  7:0] ctx_cmd_outcome,
    input wire [  9:0] ctx_cmd_records,
    input wire [ 16:0] ctx_cmd_bytes,
    input wire [  7:0] ctx_cmd_flags,
    input wire         ctx_rd_valid,
    input wire         axw_rd_ready,
    input wire [ 47:0] ctx_rd_addr,
    input wire [  7:0] ctx_rd_len,
    input wire         rng_wr_valid,
    input wire         axw_rwr_ready,
    input wire         rng_wr_ring,
    input wire [ 47:0] rng_wr_addr,
    input wire [255:0] rng_wr_data,
    input wire [ 31:0] rng_wr_strb,
    input wire         axw_rwr_done,
    input wire         axw_cpl_valid,
    input wire         rng_cpl_ready,
    input wire [ 15:0] axw_cpl_ctx,
    input wire [ 47:0] axw_cpl_addr,
    input wire [  9:0] axw_cpl_records,
    input wire [ 16:0] axw_cpl_bytes,
    input wire [  7:0] axw_cpl_flags,
    input wire         axw_evt_valid,
    input wire         rng_axw_evt_ready,
    input wire [127:0] axw_evt_entry,
    input wire [  7:0] axw_wb_rptr,
    input wire         axw_stopped,
    input wire         axw_err_valid,
    input wire [  4:0] axw_err_src,
    input wire         axw_idle,
    input wire         trk_alloc,
    input wire [  1:0] trk_alloc_kind,
    input wire         trk_ring_issue,
    input wire         trk_ring_sel,
    input wire         trk_room_entry
);

  localparam int ENTRIES = 256;
  localparam int RESERVE = 4;
  localparam int PAGE_BEATS = 128;
  localparam int READS = 8;
  localparam bit [4:0] ERR_READ_RESP = 5'd14;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // nothing is offered or accepted in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid
      && !m_axi_arvalid && !m_axi_bready && !m_axi_rready && !axw_cmd_ready && !axw_rd_ready
      && !axw_rwr_ready && !axw_cpl_valid && !axw_evt_valid);

  // address channels
  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen}
  ));
  a_aw_attributes :
  assert property (m_axi_awvalid |-> m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01
      && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 && m_axi_awaddr[4:0] == 5'd0);
  a_aw_no_4k_cross :
  assert property (m_axi_awvalid |-> 9'(m_axi_awaddr[11:5]) + 9'(m_axi_awlen) < 9'(PAGE_BEATS));
  a_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arlen}
  ));
  a_ar_attributes :
  assert property (m_axi_arvalid |-> m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01
      && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000);

  a_ar_no_4k_cross :
  assert property (m_axi_arvalid |-> m_axi_araddr[4:0] == 5'd0
      && 9'(m_axi_araddr[11:5]) + 9'(m_axi_arlen) < 9'(PAGE_BEATS));

  // write data
  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wuser, m_axi_wlast}
  ));

  // burst lengths are kept as each address is first offered, so that wlast
  // can be checked on data that overtakes its address handshake
  logic [7:0] aw_len[512];
  logic [8:0] aw_offered;
  logic [8:0] w_bursts;
  logic [7:0] w_beat;
  logic aw_waiting;
  int aw_taken;
  int b_taken;
  int w_done;
  int ar_taken;
  int r_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_offered <= '0;
      w_bursts <= '0;
      w_beat <= '0;
      aw_waiting <= 1'b0;
      aw_taken <= 0;
      b_taken <= 0;
      w_done <= 0;
      ar_taken <= 0;
      r_done <= 0;
    end else begin
      if (m_axi_awvalid && !aw_waiting) begin
        aw_len[aw_offered] <= m_axi_awlen;
        aw_offered <= aw_offered + 1'b1;
      end
      aw_waiting <= m_axi_awvalid && !m_axi_awready;
      if (m_axi_awvalid && m_axi_awready) aw_taken <= aw_taken + 1;
      if (m_axi_bvalid && m_axi_bready) b_taken <= b_taken + 1;
      if (m_axi_wvalid && m_axi_wready) begin
        w_beat <= m_axi_wlast ? 8'd0 : w_beat + 1'b1;
        if (m_axi_wlast) begin
          w_bursts <= w_bursts + 1'b1;
          w_done   <= w_done + 1;
        end
      end
      if (m_axi_arvalid && m_axi_arready) ar_taken <= ar_taken + 1;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) r_done <= r_done + 1;
    end
  end

  a_w_after_address :
  assert property (m_axi_wvalid |-> w_bursts != aw_offered);
  a_wlast_position :
  assert property (m_axi_wvalid |-> m_axi_wlast == (w_beat == aw_len[w_bursts]));
  a_bursts_outstanding :
  assert property (aw_taken - b_taken <= ENTRIES);
  a_b_expected :
  assert property (m_axi_bvalid |-> b_taken < aw_taken && b_taken < w_done);
  a_r_expected :
  assert property (m_axi_rvalid |-> r_done < ar_taken);
  a_reads_bounded :
  assert property (ar_taken - r_done <= READS);

  // unit handshakes
  a_cmd_stable :
  assert property (ctx_cmd_valid && !axw_cmd_ready |=> ctx_cmd_valid && $stable(
      {ctx_cmd_kind,
      ctx_cmd_addr, ctx_cmd_beats, ctx_cmd_row, ctx_cmd_ctx, ctx_cmd_outcome, ctx_cmd_records,
      ctx_cmd_bytes, ctx_cmd_flags}
  ));
  a_cmd_kind :
  assert property (ctx_cmd_valid |-> ctx_cmd_kind != 2'd3);
  a_cmd_write_fields :
  assert property (ctx_cmd_valid && ctx_cmd_kind != 2'd2 |-> ctx_cmd_beats >= 6'd1
      && ctx_cmd_beats <= 6'd32);
  a_rd_stable :
  assert property (ctx_rd_valid && !axw_rd_ready |=> ctx_rd_valid && $stable(
      {ctx_rd_addr, ctx_rd_len}
  ));
  a_ring_write_stable :
  assert property (rng_wr_valid && !axw_rwr_ready |=> rng_wr_valid && $stable(
      {rng_wr_ring, rng_wr_addr, rng_wr_data, rng_wr_strb}
  ));
  a_cpl_stable :
  assert property (axw_cpl_valid && !rng_cpl_ready |=> axw_cpl_valid && $stable(
      {axw_cpl_ctx, axw_cpl_addr, axw_cpl_records, axw_cpl_bytes, axw_cpl_flags}
  ));
  a_evt_stable :
  assert property (axw_evt_valid && !rng_axw_evt_ready |=> axw_evt_valid && $stable(axw_evt_entry));

  // completions wait for every write response of earlier bursts, and a
  // write-error event goes out ahead of any later completion
  int record_bursts;
  int record_responses;
  int cpl_due[$];
  int cpl_needs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_bursts <= 0;
      record_responses <= 0;
      cpl_due.delete();
    end else begin
      if (ctx_cmd_valid && axw_cmd_ready && ctx_cmd_kind == 2'd0) begin
        record_bursts <= record_bursts
            + ((int'(ctx_cmd_addr[11:5]) + int'(ctx_cmd_beats) > PAGE_BEATS) ? 2 : 1);
      end
      if (ctx_cmd_valid && axw_cmd_ready && ctx_cmd_kind == 2'd2) cpl_due.push_back(record_bursts);
      if (u_trk.b_record) record_responses <= record_responses + 1;
      if (axw_cpl_valid && rng_cpl_ready) void'(cpl_due.pop_front());
    end
  end

  assign cpl_needs = cpl_due.size() > 0 ? cpl_due[0] : 0;

  a_cpl_after_responses :
  assert property (axw_cpl_valid |-> cpl_due.size() > 0 && record_responses >= cpl_needs);
  a_cpl_not_beside_event :
  assert property (axw_cpl_valid |-> !axw_evt_valid);

  // tracker entries and burst slots
  a_entries_bounded :
  assert property (int'(u_trk.used) <= ENTRIES);
  a_in_flight_bounded :
  assert property (int'(u_trk.in_flight) <= ENTRIES);
  a_entry_room :
  assert property (trk_alloc |-> trk_room_entry);
  a_reserve_records :
  assert property (trk_alloc && trk_alloc_kind == 2'd0 |-> int'(u_trk.in_flight) < ENTRIES
      - RESERVE);
  a_reserve_events :
  assert property (trk_ring_issue && trk_ring_sel |-> int'(u_trk.in_flight) < ENTRIES - RESERVE);
  a_reserve_completions :
  assert property (trk_ring_issue && !trk_ring_sel |-> int'(u_trk.in_flight) < ENTRIES);
  a_record_order :
  assert property (int'(9'(u_trk.record_alloc_count - u_trk.record_response_count)) <= ENTRIES
      && int'(9'(u_trk.record_response_count - u_trk.record_retire_count)) <= ENTRIES);

  // delivery stop
  a_stop_holds_bursts :
  assert property (u_iss.issue_burst && axw_stopped |-> u_iss.split_pending && !trk_ring_issue);

  // write buffer pointer only moves forward, by at most one record
  a_rptr_step :
  assert property (8'(axw_wb_rptr - $past(axw_wb_rptr)) <= 8'd32);

  // free-ring read errors are logged by the prefetcher alone
  a_read_not_logged :
  assert property (axw_err_valid |-> axw_err_src != ERR_READ_RESP);

  // idle means nothing left anywhere
  a_idle_empty :
  assert property (axw_idle |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid
      && aw_taken == b_taken && ar_taken == r_done);

  // tracker scrub: one reader of the RAM per cycle, the entry read ahead is
  // not taken while its copy is being restored, and no step waits past its
  // fourth cycle
  a_scrub_port :
  assert property (!(u_trk.trk_ren && u_trk.scrub_read) && !(u_trk.trk_ren && u_trk.scrub_restore));
  a_scrub_restore :
  assert property (u_trk.scrub_restore |-> !u_trk.s2_move);
  a_scrub_step_bound :
  assert property (u_trk.scrub_step && u_trk.scrub_wait == 2'd3 |-> u_trk.scrub_slot);
  c_scrub_find :
  cover property (u_trk.trk_scrub_err);

  // queues in register files: no push when full, no pop when empty
  a_wq_push :
  assert property (u_wr.wq_push |-> !u_wr.wq_full);
  a_wq_pop :
  assert property (u_wr.wq_pop |-> !u_wr.wq_empty);
  a_ring_q_push :
  assert property (u_trk.trk_ring_issue |-> !u_trk.ring_q_full);
  a_ring_q_pop :
  assert property (u_trk.ring_q_pop |-> !u_trk.ring_q_empty);
  c_wq_full :
  cover property (u_wr.wq_full);

  // register file parity
  localparam int WQ_BYTES = 4;
  localparam int RING_Q_GROUPS = 2;
  localparam int RING_Q_GROUP_LSB[RING_Q_GROUPS] = '{0, 9};
  localparam int RING_Q_GROUP_W[RING_Q_GROUPS] = '{9, 8};
  logic [WQ_BYTES-1:0] wq_push_ok;
  logic [RING_Q_GROUPS-1:0] ring_q_push_ok;
  logic [31:0] w_lane_ok;

  always_comb begin
    for (int i = 0; i < WQ_BYTES; i++) wq_push_ok[i] = ^u_wr.wq_wdata[i*9+:9];
    for (int i = 0; i < RING_Q_GROUPS; i++) begin
      ring_q_push_ok[i] = ^(u_trk.ring_q_wdata >> RING_Q_GROUP_LSB[i]
          & ((17'd1 << RING_Q_GROUP_W[i]) - 1));
    end
    for (int i = 0; i < 32; i++) w_lane_ok[i] = ^{m_axi_wuser[i], m_axi_wdata[i*8+:8]};
  end

  a_wq_push_parity :
  assert property (u_wr.wq_push |-> &wq_push_ok);
  a_ring_q_push_parity :
  assert property (trk_ring_issue |-> &ring_q_push_ok);
  a_resp_flags_parity :
  assert property (u_trk.u_resp_flags.group_done |->
      ^{u_trk.u_resp_flags.stage_parity[0], u_trk.u_resp_flags.stage_d[7:0]}
      && ^{u_trk.u_resp_flags.stage_parity[1], u_trk.u_resp_flags.stage_d[15:8]});
  a_parity_flags_parity :
  assert property (u_trk.u_parity_flags.group_done |->
      ^{u_trk.u_parity_flags.stage_parity[0], u_trk.u_parity_flags.stage_d[7:0]}
      && ^{u_trk.u_parity_flags.stage_parity[1], u_trk.u_parity_flags.stage_d[15:8]});

  // a record burst from a failed queue entry writes no byte and carries the
  // data parity flag, and every other bad lane on W reaches the flag too
  a_wq_bad_no_strobe :
  assert property (m_axi_wvalid && u_wr.w_bad |-> m_axi_wstrb == '0 && &w_lane_ok);
  a_wq_bad_flagged :
  assert property (u_wr.wr_burst_done && u_wr.w_bad |-> u_wr.wr_burst_perr);
  a_w_lane_flagged :
  assert property (m_axi_wvalid && !(&w_lane_ok) |-> u_wr.w_perr && !u_wr.w_ring);
  a_wq_bad_reported :
  assert property (u_wr.wq_pop && u_wr.wq_head_bad |-> u_wr.wr_wq_err);

  // a flag read from a failed row reads as set
  a_resp_flag_bad_set :
  assert property (u_trk.u_resp_flags.rd_bad |-> u_trk.head_resp_err);
  a_parity_flag_bad_set :
  assert property (u_trk.u_parity_flags.rd_bad |-> u_trk.head_data_err);
  a_flag_bad_reported :
  assert property (u_trk.retire_burst && (u_trk.u_resp_flags.rd_bad && !u_trk.u_resp_flags.rd_logged
      || u_trk.u_parity_flags.rd_bad && !u_trk.u_parity_flags.rd_logged) |-> u_trk.trk_flag_err);

  // failed contexts. a slot stays until a completion of its context leaves,
  // the overflow until a returned chunk leaves, and both only gain flags
  localparam int FAILED_SLOTS = 8;
  logic [FAILED_SLOTS-1:0][15:0] slot_ctx;
  logic [FAILED_SLOTS-1:0][1:0] slot_flags;
  logic [FAILED_SLOTS-1:0][15:0] slot_ctx_q;
  logic [FAILED_SLOTS-1:0][1:0] slot_flags_q;
  logic [FAILED_SLOTS-1:0] slot_keep_q;
  logic [FAILED_SLOTS-1:0] slot_clear_q;
  logic [FAILED_SLOTS-1:0] failed_held;
  logic [FAILED_SLOTS-1:0] failed_kept;
  logic [FAILED_SLOTS-1:0] failed_same;
  logic [FAILED_SLOTS-1:0] failed_cpl_flags;
  logic recorded_check;
  logic [15:0] recorded_ctx;
  logic [1:0] recorded_flags;
  logic overflow_keep_q;
  logic [1:0] overflow_flags_q;

  always_comb begin
    for (int slot = 0; slot < FAILED_SLOTS; slot++) begin
      slot_ctx[slot]   = u_trk.cam_ctx[slot];
      slot_flags[slot] = u_trk.cam_flags[slot];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recorded_check   <= 1'b0;
      recorded_ctx     <= 16'd0;
      recorded_flags   <= 2'b00;
      slot_ctx_q       <= '0;
      slot_flags_q     <= '0;
      slot_keep_q      <= '0;
      slot_clear_q     <= '0;
      overflow_keep_q  <= 1'b0;
      overflow_flags_q <= 2'b00;
    end else begin
      recorded_check   <= u_trk.cam_insert;
      recorded_ctx     <= u_trk.head_ctx;
      recorded_flags   <= u_trk.insert_flags;
      slot_ctx_q       <= slot_ctx;
      slot_flags_q     <= slot_flags;
      slot_keep_q      <= u_trk.cam_valid & ~({FAILED_SLOTS{u_trk.retire_cpl}} & u_trk.cam_match);
      slot_clear_q     <= {FAILED_SLOTS{u_trk.retire_cpl}} & u_trk.cam_match;
      overflow_keep_q  <= u_trk.overflow_valid && !u_trk.overflow_clear;
      overflow_flags_q <= u_trk.overflow_flags;
    end
  end

  always_comb begin
    for (int slot = 0; slot < FAILED_SLOTS; slot++) begin
      failed_held[slot] = u_trk.cam_valid[slot] && slot_ctx[slot] == recorded_ctx
          && (recorded_flags & ~slot_flags[slot]) == 2'b00;
      failed_kept[slot] = !slot_keep_q[slot] || u_trk.cam_valid[slot]
          && slot_ctx[slot] == slot_ctx_q[slot] && (slot_flags_q[slot] & ~slot_flags[slot]) == 2'b00;
      failed_cpl_flags[slot] = !u_trk.cam_match[slot]
          || (slot_flags[slot] & ~{axw_cpl_flags[3], axw_cpl_flags[1]}) == 2'b00;
      failed_same[slot] = 1'b0;
      for (int other = 0; other < slot; other++) begin
        if (u_trk.cam_valid[slot] && u_trk.cam_valid[other] && slot_ctx[slot] == slot_ctx[other])
          failed_same[slot] = 1'b1;
      end
    end
  end

  a_one_retire :
  assert property (!(u_trk.retire_burst && u_trk.retire_cpl));
  a_failed_unique :
  assert property (failed_same == '0);
  a_failure_recorded :
  assert property (recorded_check |-> |failed_held
      || u_trk.overflow_valid && (recorded_flags & ~u_trk.overflow_flags) == 2'b00);
  a_failed_kept :
  assert property (&failed_kept);
  a_failed_cleared :
  assert property ((slot_clear_q & u_trk.cam_valid) == '0);
  a_failed_flags :
  assert property (axw_cpl_valid |-> &failed_cpl_flags);
  a_overflow_kept :
  assert property (overflow_keep_q |-> u_trk.overflow_valid
      && (overflow_flags_q & ~u_trk.overflow_flags) == 2'b00);
  a_overflow_flags :
  assert property (axw_cpl_valid && u_trk.overflow_valid |->
      (u_trk.overflow_flags & ~{axw_cpl_flags[3], axw_cpl_flags[1]}) == 2'b00);

  c_failed_twice :
  cover property (u_trk.cam_insert && |u_trk.cam_match);
  c_failed_other_cpl :
  cover property (u_trk.retire_cpl && |u_trk.cam_valid && !(|u_trk.cam_match));
  c_overflow_cleared :
  cover property (u_trk.overflow_valid && u_trk.overflow_clear);

  // failed ring write queue rows
  a_ring_q_reported :
  assert property (u_trk.ring_q_pop && |u_trk.ring_q_rperr |-> u_trk.trk_ring_q_err);

  c_wq_bad :
  cover property (u_wr.wr_wq_err);
  c_flag_bad :
  cover property (u_trk.trk_flag_err);
  c_ring_q_bad :
  cover property (u_trk.trk_ring_q_err);

  c_ring_q_full :
  cover property (u_trk.ring_q_full);

  // a taken ring write is held until issued, and a requesting one loses at
  // most one turn to commands
  a_ring_held_busy :
  assert property (u_iss.ring_held |-> u_wr.ring_busy && !axw_rwr_ready);
  a_ring_turn :
  assert property (u_iss.ring_req && !u_iss.grant_ring |=> !u_iss.ring_req || u_iss.grant_ring);
  c_ring_held :
  cover property (u_iss.ring_held && u_iss.grant_ring);

  // a held ring write whose burst slot is free waits at most for the write
  // queue to drain (8 bursts of up to 32 beats) while AW and W are ready
  localparam int HELD_BOUND = 8 * 32 + 8;
  int ring_held_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_held_wait <= 0;
    end else if (u_iss.ring_held && !u_iss.grant_ring && !axw_stopped && u_iss.trk_ring_room
        && u_iss.ring_room) begin
      if (m_axi_awready && m_axi_wready) ring_held_wait <= ring_held_wait + 1;
    end else begin
      ring_held_wait <= 0;
    end
  end

  a_ring_held_progress :
  assert property (ring_held_wait <= HELD_BOUND);

  c_split :
  cover property (u_iss.split_pending);
  c_tracker_full :
  cover property (!trk_room_entry);
  c_reserve_used :
  cover property (trk_ring_issue && !trk_ring_sel && int'(u_trk.in_flight) >= ENTRIES - RESERVE);
  c_stopped :
  cover property (axw_stopped && m_axi_bvalid);
  c_cam_overflow :
  cover property (u_trk.overflow_valid);
  c_reads_at_limit :
  cover property (ar_taken - r_done == READS);

endmodule

bind mdk_axw mdk_axw_sva u_mdk_axw_sva (.*);
