module mdk_rng_formal (
    input logic clk,

    // producers
    input logic cpl_offer,
    input logic [2:0] event_offer,

    // manager
    input logic write_ready,
    input logic done_pulse,
    input logic done_error,
    input logic busy_drop,
    input logic resume,

    // host
    input logic cpl_consume,
    input logic evt_consume,
    input logic cpl_setup,
    input logic evt_setup,

    // reset in mid-operation
    input logic reset_request,

    // held from the first cycle
    input logic cpl_size_pick,
    input logic cpl_offset_pick,
    input logic evt_size_pick,
    input logic evt_offset_pick
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_iface.vh"

  localparam int IDX_W = MDK_RING_IDX_W;
  localparam int RINGS = 2;
  localparam int SLOTS = 4;
  localparam int SOURCES = 3;
  localparam int IN_FLIGHT = 12;
  localparam int CPL = MDK_RING_CPL;
  localparam int EVT = MDK_RING_EVT;

  // entries taken but not yet written, at most the completion stage and queue
  // and the event queue
  localparam int CPL_HELD = 17;
  localparam int EVT_HELD = 4;

  localparam logic [1:0] SLOT_EMPTY = 2'd0;
  localparam logic [1:0] SLOT_SENT = 2'd1;
  localparam logic [1:0] SLOT_FAILED = 2'd2;
  localparam logic [1:0] SLOT_ACKED = 2'd3;

  // reset and the held choices
  logic started = 1'b0;
  logic rst_n;
  logic [3:0] held_choices;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    held_choices <= {cpl_size_pick, cpl_offset_pick, evt_size_pick, evt_offset_pick};
  end

  always_comb begin
    if (started) begin
      assume ({cpl_size_pick, cpl_offset_pick, evt_size_pick, evt_offset_pick} == held_choices);
    end
  end

  assign rst_n = started && !reset_request;

  // task choices
  // each proof task leaves out what it does not check, to keep its depth
`ifdef RNG_NO_EVENTS
  always_comb assume (event_offer == '0);
`endif
`ifdef RNG_NO_COMPLETIONS
  always_comb assume (!cpl_offer);
`endif
`ifdef RNG_NO_ERRORS
  always_comb assume (!done_error && !reset_request);
`endif

  // ring geometry
  // each ring has 2 or 4 entries, and its base sits on a 32-byte boundary or
  // 16 bytes past one
  logic [MDK_RING_LOG2_W-1:0] log2_size[RINGS];
  logic [IDX_W-1:0] size[RINGS];
  logic [IDX_W-1:0] mask[RINGS];
  logic [MDK_ADDR_W-1:0] base[RINGS];
  logic offset[RINGS];

  assign log2_size[CPL] = cpl_size_pick ? 4'd2 : 4'd1;
  assign log2_size[EVT] = evt_size_pick ? 4'd2 : 4'd1;
  assign offset[CPL] = cpl_offset_pick;
  assign offset[EVT] = evt_offset_pick;
  assign base[CPL] = {32'd1, 11'd0, cpl_offset_pick, 4'd0};
  assign base[EVT] = {32'd2, 11'd0, evt_offset_pick, 4'd0};

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      size[ring] = IDX_W'(1) << log2_size[ring];
      mask[ring] = size[ring] - 1'b1;
    end
  end

  // unit ports
  logic rng_cpl_ready;
  logic [SOURCES-1:0] evt_valid;
  logic [SOURCES-1:0] evt_ready;
  logic [MDK_RING_ENTRY_W-1:0] evt_entry[SOURCES];
  logic rng_wr_valid;
  logic rng_wr_ring;
  logic [MDK_ADDR_W-1:0] rng_wr_addr;
  logic [MDK_DATA_W-1:0] rng_wr_data;
  logic [MDK_KEEP_W-1:0] rng_wr_strb;
  logic [IDX_W-1:0] prod[RINGS];
  logic [IDX_W-1:0] cons[RINGS];
  logic [IDX_W-1:0] cons_kept[RINGS];
  logic [RINGS-1:0] restart;
  logic [7:0] cpl_origin;
  logic [3:0] queue_offset[RINGS];
  logic [MDK_IRQ_W-1:0] rng_irq_status;
  logic rng_idle;
  logic irq;
  logic rng_err_valid;
  logic axw_cpl_valid;
  logic [15:0] axw_cpl_ctx;
  logic [MDK_ADDR_W-1:0] axw_cpl_addr;
  logic [MDK_RECS_W-1:0] axw_cpl_records;
  logic [MDK_CPL_BYTES_W-1:0] axw_cpl_bytes;
  logic [MDK_CPL_FLAG_W-1:0] axw_cpl_flags;
  logic axw_rwr_done;
  logic done_ring;
  logic manager_busy;

  mdk_rng u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_cpl_base      (base[CPL]),
      .csr_cpl_log2      (log2_size[CPL]),
      .csr_cpl_cons      (cons[CPL]),
      .csr_cpl_restart   (restart[CPL]),
      .csr_evt_base      (base[EVT]),
      .csr_evt_log2      (log2_size[EVT]),
      .csr_evt_cons      (cons[EVT]),
      .csr_evt_restart   (restart[EVT]),
      .csr_irq_enable    ({MDK_IRQ_W{1'b0}}),
      .csr_irq_clear     ({MDK_IRQ_W{1'b0}}),
      .csr_irq_count     (16'd0),
      .csr_irq_timeout   (16'd0),
      .csr_errlog_pending(1'b0),
      .ing_rec_malformed (1'b0),
      .axw_write_error   (1'b0),
      .axw_read_error    (1'b0),
      .axw_cpl_valid     (axw_cpl_valid),
      .rng_cpl_ready     (rng_cpl_ready),
      .axw_cpl_ctx       (axw_cpl_ctx),
      .axw_cpl_addr      (axw_cpl_addr),
      .axw_cpl_records   (axw_cpl_records),
      .axw_cpl_bytes     (axw_cpl_bytes),
      .axw_cpl_flags     (axw_cpl_flags),
      .cnt_evt_valid     (evt_valid[0]),
      .rng_cnt_evt_ready (evt_ready[0]),
      .cnt_evt_entry     (evt_entry[0]),
      .ctx_evt_valid     (evt_valid[1]),
      .rng_ctx_evt_ready (evt_ready[1]),
      .ctx_evt_entry     (evt_entry[1]),
      .axw_evt_valid     (evt_valid[2]),
      .rng_axw_evt_ready (evt_ready[2]),
      .axw_evt_entry     (evt_entry[2]),
      .rng_wr_valid      (rng_wr_valid),
      .axw_rwr_ready     (write_ready),
      .rng_wr_ring       (rng_wr_ring),
      .rng_wr_addr       (rng_wr_addr),
      .rng_wr_data       (rng_wr_data),
      .rng_wr_strb       (rng_wr_strb),
      .axw_rwr_done      (axw_rwr_done),
      .axw_rwr_done_ring (done_ring),
      .axw_rwr_done_err  (done_error),
      .axw_ring_busy     (manager_busy),
      .rng_cpl_prod      (prod[CPL]),
      .rng_evt_prod      (prod[EVT]),
      .rng_irq_status    (rng_irq_status),
      .rng_idle          (rng_idle),
      .irq               (irq),
      .rng_err_valid     (rng_err_valid),
      .rng_err_row       ()
  );

  // entry contents
  // each completion carries its number in every field that the ring keeps,
  // and each event carries its source and its number at that source in every
  // byte that an event can set. bits 31:24 of word 0 and 31:16 of word 3 are
  // left clear, as by every event source, and the flag bits of a completion
  // (bit 20) and an event (bit 24) must come out clear, because no row is
  // upset here
  function automatic logic [MDK_RING_ENTRY_W-1:0] cpl_entry(input logic [7:0] number,
                                                            input logic phase);
    logic [MDK_RING_ENTRY_W-1:0] entry;
    entry = '0;
    entry[7:0] = number;
    entry[19:16] = number[3:0];
    entry[MDK_RING_PHASE] = phase;
    entry[51:44] = number;
    entry[87:80] = number;
    entry[103:96] = number;
    return entry;
  endfunction

  function automatic logic [MDK_RING_ENTRY_W-1:0] event_entry(input logic [7:0] tag);
    return {16'd0, {10{tag}}, 8'd0, {3{tag}}};
  endfunction

  function automatic logic [MDK_RING_ENTRY_W-1:0] event_written(input logic [7:0] tag,
                                                                input logic phase);
    logic [MDK_RING_ENTRY_W-1:0] entry;
    entry = event_entry(tag);
    entry[MDK_RING_PHASE] = phase;
    return entry;
  endfunction

  // completions
  logic [7:0] cpl_taken;
  logic cpl_waiting;

  assign axw_cpl_valid = rst_n && (cpl_offer || cpl_waiting);
  assign axw_cpl_ctx = {8'd0, cpl_taken};
  assign axw_cpl_addr = {28'd0, cpl_taken, 12'd0};
  assign axw_cpl_records = {2'd0, cpl_taken};
  assign axw_cpl_bytes = {9'd0, cpl_taken};
  assign axw_cpl_flags = {4'd0, cpl_taken[3:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_taken <= '0;
      cpl_waiting <= 1'b0;
    end else begin
      cpl_waiting <= axw_cpl_valid && !rng_cpl_ready;
      if (axw_cpl_valid && rng_cpl_ready) cpl_taken <= cpl_taken + 1'b1;
    end
  end

  // events
  // a source holds its valid and entry until the unit takes it
  logic [5:0] evt_taken[SOURCES];
  logic [SOURCES-1:0] evt_waiting;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      evt_valid[source] = rst_n && (event_offer[source] || evt_waiting[source]);
      evt_entry[source] = event_entry({2'(source), evt_taken[source]});
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (!rst_n) begin
        evt_taken[source] <= '0;
        evt_waiting[source] <= 1'b0;
      end else begin
        evt_waiting[source] <= evt_valid[source] && !evt_ready[source];
        if (evt_valid[source] && evt_ready[source]) evt_taken[source] <= evt_taken[source] + 1'b1;
      end
    end
  end

  // offered write, one 16-byte half at a time
  logic write_take;
  logic [1:0] half_used;
  logic [IDX_W-1:0] half_place[2];
  logic [IDX_W-1:0] half_slot[2];
  logic [MDK_RING_ENTRY_W-1:0] half_data[2];
  logic [7:0] half_tag[2];
  logic half_phase[2];
  logic [1:0] half_state[2];
  logic [1:0] half_fresh;
  logic [IDX_W-1:0] half_number[2];
  logic [5:0] half_sequence[2];
  logic [1:0] half_source[2];
  logic [MDK_ADDR_W-1:0] beat_base;
  logic [IDX_W-1:0] low_place;
  logic [IDX_W-1:0] fresh[RINGS];
  logic [5:0] evt_written[SOURCES];
  logic [1:0] slot_state[RINGS][SLOTS];
  logic [IDX_W-1:0] slot_index[RINGS][SLOTS];
  logic [7:0] slot_tag[RINGS][SLOTS];
  logic slot_phase[RINGS][SLOTS];

  assign write_take = rng_wr_valid && write_ready;
  assign half_used = {|rng_wr_strb[31:16], |rng_wr_strb[15:0]};
  assign half_data[0] = rng_wr_data[127:0];
  assign half_data[1] = rng_wr_data[255:128];

  // places count 16-byte entries from the ring base, so with a base 16 bytes
  // past a boundary the low half of the first beat is place -1
  assign beat_base = {base[rng_wr_ring][MDK_ADDR_W-1:5], 5'd0};
  assign low_place = IDX_W'((rng_wr_addr - beat_base) >> 4) - IDX_W'(offset[rng_wr_ring]);

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      half_place[half] = low_place + IDX_W'(half);
      half_slot[half] = half_place[half] & mask[rng_wr_ring];
      half_tag[half] = half_data[half][7:0];
      half_phase[half] = half_data[half][MDK_RING_PHASE];
      half_state[half] = slot_state[rng_wr_ring][half_slot[half][1:0]];
      half_fresh[half] = half_used[half] && half_state[half] != SLOT_FAILED;
      half_source[half] = half_tag[half][7:6];
      half_sequence[half] = half_tag[half][5:0];
    end

    // a second new entry in the beat follows the first
    half_number[0] = fresh[rng_wr_ring];
    half_number[1] = fresh[rng_wr_ring] + IDX_W'(half_fresh[0]);
  end

  function automatic logic [5:0] next_sequence(input int half);
    logic [5:0] sequence_number;
    sequence_number = evt_written[half_source[half]];
    if (half == 1 && half_fresh[0] && half_source[0] == half_source[1]) begin
      sequence_number = sequence_number + 1'b1;
    end
    return sequence_number;
  endfunction

  // manager
  // accepted writes wait in a queue for their responses, which come in order
  // at free times. a beat that the manager still holds (busy) is not answered,
  // and after an error response no write is taken until the resume command
  localparam int FLIGHT_W = 7;

  logic [FLIGHT_W-1:0] flight[IN_FLIGHT];
  logic [3:0] flight_count;
  logic [FLIGHT_W-1:0] flight_new;
  logic [FLIGHT_W-1:0] flight_head;
  logic stopped;

  assign flight_new = {rng_wr_ring, half_used, half_slot[1][1:0], half_slot[0][1:0]};
  assign flight_head = flight[0];
  assign done_ring = flight_head[6];
  assign axw_rwr_done = rst_n && done_pulse && flight_count != 4'd0
      && !(manager_busy && flight_count == 4'd1);

  always_comb begin
    if (manager_busy || stopped || flight_count == 4'(IN_FLIGHT)) assume (!write_ready);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_count <= '0;
      manager_busy <= 1'b0;
      stopped <= 1'b0;
      for (int entry = 0; entry < IN_FLIGHT; entry++) flight[entry] <= '0;
    end else begin
      for (int entry = 0; entry < IN_FLIGHT; entry++) begin
        if (axw_rwr_done) begin
          if (entry < IN_FLIGHT - 1) flight[entry] <= flight[entry+1];
          if (write_take && entry == int'(flight_count) - 1) flight[entry] <= flight_new;
        end else if (write_take && entry == int'(flight_count)) begin
          flight[entry] <= flight_new;
        end
      end
      flight_count <= flight_count + 4'(write_take) - 4'(axw_rwr_done);

      if (write_take) manager_busy <= 1'b1;
      else if (busy_drop) manager_busy <= 1'b0;

      if (axw_rwr_done && done_error) stopped <= 1'b1;
      else if (resume) stopped <= 1'b0;
    end
  end

  // host
  // the host takes an entry only once the producer index has passed it. a
  // set-up clears the consumer index in the cycle of the restart
  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) cons[ring] = restart[ring] ? '0 : cons_kept[ring];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cons_kept[CPL] <= '0;
      cons_kept[EVT] <= '0;
    end else begin
      cons_kept[CPL] <= cons[CPL] + IDX_W'(cpl_consume && cons[CPL] != prod[CPL] && !restart[CPL]);
      cons_kept[EVT] <= cons[EVT] + IDX_W'(evt_consume && cons[EVT] != prod[EVT] && !restart[EVT]);
    end
  end

  // host memory, one record per ring slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        fresh[ring] <= '0;
        for (int slot = 0; slot < SLOTS; slot++) begin
          slot_state[ring][slot] <= SLOT_EMPTY;
          slot_index[ring][slot] <= '0;
          slot_tag[ring][slot] <= '0;
          slot_phase[ring][slot] <= 1'b0;
        end
      end
      for (int source = 0; source < SOURCES; source++) evt_written[source] <= '0;
    end else begin
      if (axw_rwr_done) begin
        for (int half = 0; half < 2; half++) begin
          if (flight_head[4+half]) begin
            slot_state[done_ring][flight_head[2*half+:2]] <= done_error ? SLOT_FAILED : SLOT_ACKED;
          end
        end
      end

      if (write_take) begin
        for (int half = 0; half < 2; half++) begin
          if (half_used[half]) slot_state[rng_wr_ring][half_slot[half][1:0]] <= SLOT_SENT;
          if (half_fresh[half]) begin
            slot_index[rng_wr_ring][half_slot[half][1:0]] <= half_number[half];
            slot_tag[rng_wr_ring][half_slot[half][1:0]] <= half_tag[half];
            slot_phase[rng_wr_ring][half_slot[half][1:0]] <= half_phase[half];
          end
        end
        fresh[rng_wr_ring] <= fresh[rng_wr_ring] + IDX_W'(half_fresh[0]) + IDX_W'(half_fresh[1]);
        if (rng_wr_ring == 1'(EVT)) begin
          for (int source = 0; source < SOURCES; source++) begin
            evt_written[source] <= evt_written[source]
                + 6'(half_fresh[0] && half_source[0] == 2'(source))
                + 6'(half_fresh[1] && half_source[1] == 2'(source));
          end
        end
      end

      // a set-up starts the ring again in host memory cleared to zero
      for (int ring = 0; ring < RINGS; ring++) begin
        if (restart[ring]) begin
          fresh[ring] <= '0;
          for (int slot = 0; slot < SLOTS; slot++) begin
            slot_state[ring][slot] <= SLOT_EMPTY;
            slot_index[ring][slot] <= '0;
            slot_tag[ring][slot] <= '0;
            slot_phase[ring][slot] <= 1'b0;
          end
        end
      end
    end
  end

  // producer indices as last seen, and the offered write as last seen
  logic [IDX_W-1:0] prod_seen[RINGS];
  logic offer_held;
  logic offer_ring;
  logic [MDK_ADDR_W-1:0] offer_addr;
  logic [MDK_DATA_W-1:0] offer_data;
  logic [MDK_KEEP_W-1:0] offer_strb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod_seen[CPL] <= '0;
      prod_seen[EVT] <= '0;
      offer_held <= 1'b0;
    end else begin
      prod_seen[CPL] <= restart[CPL] ? '0 : prod[CPL];
      prod_seen[EVT] <= restart[EVT] ? '0 : prod[EVT];
      offer_held <= rng_wr_valid && !write_ready;
    end
    offer_ring <= rng_wr_ring;
    offer_addr <= rng_wr_addr;
    offer_data <= rng_wr_data;
    offer_strb <= rng_wr_strb;
  end

  // properties
  // beat shape
  always_comb begin
    if (rst_n && rng_wr_valid) begin
      a_write_aligned : assert (rng_wr_addr[4:0] == 5'd0);
      a_write_strobes : assert (rng_wr_strb == {{16{half_used[1]}}, {16{half_used[0]}}}
          && half_used != 2'b00);
      a_write_pair : assert (half_used != 2'b11 || !offset[rng_wr_ring]);
    end
  end

  // entries
  for (genvar half = 0; half < 2; half++) begin : gen_half
    logic [1:0] slot;

    assign slot = half_slot[half][1:0];

    always_comb begin
      if (rst_n && rng_wr_valid && half_used[half]) begin
        a_write_in_ring : assert (half_place[half] < size[rng_wr_ring]);
        if (rng_wr_ring == 1'(CPL)) begin
          a_entry_data_cpl : assert (half_data[half] == cpl_entry(half_tag[half], half_phase[half]));
        end else begin
          a_entry_data_evt : assert (half_data[half] == event_written(half_tag[half], half_phase[half]));
        end

        // no slot is written again before its last write has a response
        a_slot_free : assert (half_state[half] != SLOT_SENT);

        if (!half_fresh[half]) begin
          // a failed entry is written again whole, to its own slot
          a_retry_same : assert (half_tag[half] == slot_tag[rng_wr_ring][slot]
              && half_phase[half] == slot_phase[rng_wr_ring][slot]);
        end else begin
          // a new entry takes the next index, its slot and the phase of its pass
          a_fresh_slot : assert (half_slot[half] == (half_number[half] & mask[rng_wr_ring]));
          a_fresh_phase : assert (half_phase[half] == !half_number[half][log2_size[rng_wr_ring]]);
          a_ring_room : assert (IDX_W'(half_number[half] - cons[rng_wr_ring]) < size[rng_wr_ring]);
          // numbers are compared modulo their width, so the checks hold past
          // a wrap of the counters
          if (rng_wr_ring == 1'(CPL)) begin
            a_cpl_order : assert (half_tag[half] == 8'(half_number[half][7:0] + cpl_origin)
                && 8'(cpl_taken - half_tag[half] - 1'b1) < 8'(CPL_HELD));
          end else begin
            a_evt_order : assert (half_source[half] != 2'd3
                && half_sequence[half] == next_sequence(half)
                && 6'(evt_taken[half_source[half]] - half_sequence[half] - 1'b1) < 6'(EVT_HELD));
          end
        end
      end
    end
  end

  // the unit holds an offered write until it is taken, also while stopped
  always_comb begin
    if (rst_n && offer_held) begin
      a_offer_held : assert (rng_wr_valid && rng_wr_ring == offer_ring && rng_wr_addr == offer_addr
          && rng_wr_data == offer_data && rng_wr_strb == offer_strb);
    end
  end

  // producer indices pass only entries with an OKAY response
  for (genvar ring = 0; ring < RINGS; ring++) begin : gen_ring
    logic [IDX_W-1:0] passed;
    logic [IDX_W-1:0] first;
    logic [IDX_W-1:0] second;

    assign passed = prod[ring] - prod_seen[ring];
    assign first = prod_seen[ring];
    assign second = prod_seen[ring] + 1'b1;

    always_comb begin
      if (rst_n) begin
        a_producer_step : assert (passed <= IDX_W'(2));
        if (passed != '0) begin
          a_producer_first : assert (slot_state[ring][2'(first & mask[ring])] == SLOT_ACKED
              && slot_index[ring][2'(first & mask[ring])] == first);
        end
        if (passed == IDX_W'(2)) begin
          a_producer_second : assert (slot_state[ring][2'(second & mask[ring])] == SLOT_ACKED
              && slot_index[ring][2'(second & mask[ring])] == second);
        end
      end
      if (rst_n && rng_idle) begin
        a_idle_slots : assert (slot_state[ring][0] != SLOT_SENT && slot_state[ring][0] != SLOT_FAILED
            && slot_state[ring][1] != SLOT_SENT && slot_state[ring][1] != SLOT_FAILED
            && slot_state[ring][2] != SLOT_SENT && slot_state[ring][2] != SLOT_FAILED
            && slot_state[ring][3] != SLOT_SENT && slot_state[ring][3] != SLOT_FAILED);
      end
    end
  end

  always_comb begin
    if (rst_n) a_in_flight : assert (flight_count != 4'(IN_FLIGHT) || !rng_wr_valid);
  end

  // idle means every accepted entry is in its ring with an OKAY response
  always_comb begin
    if (rst_n && rng_idle) begin
      a_idle_cpl : assert (cpl_taken == 8'(fresh[CPL][7:0] + cpl_origin) && prod[CPL] == fresh[CPL]);
      a_idle_evt : assert (evt_written[0] == evt_taken[0] && evt_written[1] == evt_taken[1]
          && evt_written[2] == evt_taken[2] && prod[EVT] == fresh[EVT]);
      a_idle_flight : assert (flight_count == 4'd0);
    end
  end

  // reset takes nothing, offers nothing and starts both rings again
  always_comb begin
    if (started && !rst_n) begin
      a_reset_quiet : assert (!rng_wr_valid && !rng_cpl_ready && evt_ready == '0);
      a_reset_clear : assert (prod[CPL] == '0 && prod[EVT] == '0 && rng_idle);
    end
  end

  // no row is upset here, so no read fails its check
  always_comb begin
    if (rst_n) a_no_entry_report : assert (!rng_err_valid);
  end

  // invariants
  // these tie the queues, the response order and the entry store of the unit
  // to the harness model, so that k-induction starts only from states in
  // which the two agree. each one is proved with the rest
  localparam int DEPTH_MAX = 16;
  localparam int ROW_DATA_W = 104;
  localparam int ROW_PAR_W = ROW_DATA_W / 8;
  localparam int STORE_W = ROW_DATA_W + ROW_PAR_W + 9;
  localparam int EVT_ROW = 16;

  localparam logic [1:0] QUEUE_FREE = 2'd0;
  localparam logic [1:0] QUEUE_WAIT = 2'd1;
  localparam logic [1:0] QUEUE_SENT = 2'd2;
  localparam logic [1:0] QUEUE_DONE = 2'd3;

  // a stored row is the kept part of an entry, a parity bit per byte and a
  // check byte, the XOR of the data bytes, with its own parity bit
  function automatic logic [ROW_DATA_W-1:0] kept_row(input logic [MDK_RING_ENTRY_W-1:0] entry);
    return {entry[111:96], entry[95:32], entry[23:0]};
  endfunction

  function automatic logic [STORE_W-1:0] stored_row(input logic [ROW_DATA_W-1:0] row);
    logic [7:0] check;
    logic [ROW_PAR_W-1:0] parity;
    check = '0;
    for (int row_byte = 0; row_byte < ROW_PAR_W; row_byte++) begin
      parity[row_byte] = ~^row[8*row_byte+:8];
      check = check ^ row[8*row_byte+:8];
    end
    return {~^check, check, parity, row};
  endfunction

  function automatic logic [1:0] slot_seen(input logic [1:0] queue_state);
    case (queue_state)
      QUEUE_SENT: return SLOT_SENT;
      QUEUE_DONE: return SLOT_ACKED;
      default: return SLOT_FAILED;
    endcase
  endfunction

  // unit state, one view for both queues
  logic [4:0] depth[RINGS];
  logic [3:0] depth_mask[RINGS];
  logic [4:0] queue_head[RINGS];
  logic [4:0] queue_count[RINGS];
  logic [1:0] queue_state[RINGS][DEPTH_MAX];
  logic queue_tag[RINGS][DEPTH_MAX];
  logic [3:0] done_read[RINGS];
  logic [3:0] done_write[RINGS];
  logic [4:0] done_count[RINGS];
  logic [4:0] done_entry[RINGS][DEPTH_MAX];
  logic [STORE_W-1:0] row_now[RINGS][DEPTH_MAX];

  assign depth[CPL] = 5'd16;
  assign depth[EVT] = 5'd4;
  assign depth_mask[CPL] = 4'd15;
  assign depth_mask[EVT] = 4'd3;
  assign queue_head[CPL] = u_dut.u_cpl_queue.q_head;
  assign queue_head[EVT] = {2'd0, u_dut.u_evt_queue.q_head};
  assign queue_count[CPL] = 5'(u_dut.u_cpl_queue.q_tail - u_dut.u_cpl_queue.q_head);
  assign queue_count[EVT] = {2'd0, 3'(u_dut.u_evt_queue.q_tail - u_dut.u_evt_queue.q_head)};
  assign done_read[CPL] = u_dut.u_cpl_queue.u_done_fifo.fifo_rd_ptr;
  assign done_read[EVT] = {2'd0, u_dut.u_evt_queue.u_done_fifo.fifo_rd_ptr};
  assign done_write[CPL] = u_dut.u_cpl_queue.u_done_fifo.fifo_wr_ptr;
  assign done_write[EVT] = {2'd0, u_dut.u_evt_queue.u_done_fifo.fifo_wr_ptr};
  assign done_count[CPL] = u_dut.u_cpl_queue.u_done_fifo.fifo_cnt;
  assign done_count[EVT] = {2'd0, u_dut.u_evt_queue.u_done_fifo.fifo_cnt};

  for (genvar slot = 0; slot < DEPTH_MAX; slot++) begin : gen_view
    assign queue_state[CPL][slot] = u_dut.u_cpl_queue.q_state[slot];
    assign queue_tag[CPL][slot] = u_dut.u_cpl_queue.q_tag[slot];
    assign done_entry[CPL][slot] = u_dut.u_cpl_queue.u_done_fifo.fifo_mem[slot];
    assign row_now[CPL][slot] = u_dut.u_store.mem[slot];
    if (slot < 4) begin : gen_evt
      assign queue_state[EVT][slot] = u_dut.u_evt_queue.q_state[slot];
      assign queue_tag[EVT][slot] = u_dut.u_evt_queue.q_tag[slot];
      assign done_entry[EVT][slot] = {
        u_dut.u_evt_queue.u_done_fifo.fifo_mem[slot][2], 2'd0,
        u_dut.u_evt_queue.u_done_fifo.fifo_mem[slot][1:0]
      };
      assign row_now[EVT][slot] = u_dut.u_store.mem[EVT_ROW+slot];
    end else begin : gen_none
      assign queue_state[EVT][slot] = QUEUE_FREE;
      assign queue_tag[EVT][slot] = 1'b0;
      assign done_entry[EVT][slot] = '0;
      assign row_now[EVT][slot] = '0;
    end
  end

  // queue positions and ring indices
  // the entry at position p from the head has ring index prod + p, and the
  // entries from fresh - prod on have never been written
  logic [IDX_W-1:0] written[RINGS];
  logic [IDX_W-1:0] host_held[RINGS];
  logic [3:0] position[RINGS][DEPTH_MAX];
  logic live[RINGS][DEPTH_MAX];
  logic unwritten[RINGS][DEPTH_MAX];
  logic [IDX_W-1:0] ring_index[RINGS][DEPTH_MAX];
  logic [STORE_W-1:0] row_expected[RINGS][DEPTH_MAX];
  logic [1:0] row_source[DEPTH_MAX];
  logic [5:0] row_sequence[DEPTH_MAX];

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      written[ring] = fresh[ring] - prod[ring];
      // the producer index in effect is 0 in the cycle of a restart, in
      // which the consumer index is already cleared
      host_held[ring] = (restart[ring] ? '0 : prod[ring]) - cons[ring];
      for (int slot = 0; slot < DEPTH_MAX; slot++) begin
        position[ring][slot] = 4'(slot - queue_head[ring]) & depth_mask[ring];
        live[ring][slot] = slot < depth[ring] && 5'(position[ring][slot]) < queue_count[ring];
        unwritten[ring][slot] = live[ring][slot] && IDX_W'(position[ring][slot]) >= written[ring];
        ring_index[ring][slot] = prod[ring] + IDX_W'(position[ring][slot]);
      end
    end

    for (int slot = 0; slot < DEPTH_MAX; slot++) begin
      row_expected[CPL][slot] = stored_row(kept_row(cpl_entry(
          8'(ring_index[CPL][slot][7:0] + cpl_origin), 1'b0)));
      row_expected[EVT][slot] = stored_row(kept_row(event_entry(row_now[EVT][slot][7:0])));
      row_source[slot] = row_now[EVT][slot][7:6];
      row_sequence[slot] = row_now[EVT][slot][5:0];
    end
  end

  // queues
  for (genvar ring = 0; ring < RINGS; ring++) begin : gen_queue_ring
    always_comb begin
      if (rst_n) begin
        a_queue_count : assert (queue_count[ring] <= depth[ring]);
        a_queue_prod : assert (((prod[ring][3:0] + queue_offset[ring]) & depth_mask[ring])
            == (queue_head[ring][3:0] & depth_mask[ring]));
        a_queue_written : assert (written[ring] <= IDX_W'(queue_count[ring]));
        a_host_room : assert (host_held[ring] <= size[ring]
            && written[ring] + host_held[ring] <= size[ring]);
        a_done_count : assert (done_count[ring] <= depth[ring]
            && done_write[ring] == ((done_read[ring] + done_count[ring][3:0]) & depth_mask[ring])
            && IDX_W'(done_count[ring]) <= written[ring]);
      end
    end

    for (genvar slot = 0; slot < DEPTH_MAX; slot++) begin : gen_slot
      logic [1:0] place;
      logic [2:0] sent_by;

      assign place = 2'(ring_index[ring][slot] & mask[ring]);

      // responses owed to the slot
      always_comb begin
        sent_by = '0;
        for (int entry = 0; entry < DEPTH_MAX; entry++) begin
          logic [4:0] done;
          done = done_entry[ring][4'(done_read[ring] + 4'(entry)) & depth_mask[ring]];
          if (entry < done_count[ring] && (done[3:0] == 4'(slot)
              || (done[4] && ((done[3:0] + 1'b1) & depth_mask[ring]) == 4'(slot)))) begin
            sent_by = sent_by + 1'b1;
          end
        end
      end

      always_comb begin
        if (rst_n && slot < depth[ring]) begin
          a_queue_live : assert (live[ring][slot] == (queue_state[ring][slot] != QUEUE_FREE));
          a_done_once : assert (sent_by == 3'(queue_state[ring][slot] == QUEUE_SENT));
          if (unwritten[ring][slot]) begin
            a_queue_unwritten : assert (queue_state[ring][slot] == QUEUE_WAIT);
          end
          if (live[ring][slot]) begin
            a_store_row : assert (row_now[ring][slot] == row_expected[ring][slot]);
            if (ring == EVT) begin
              a_store_source : assert (row_source[slot] != 2'd3
                  && queue_tag[ring][slot] == (row_source[slot] == 2'd2));
            end
          end
          if (live[ring][slot] && !unwritten[ring][slot]) begin
            a_host_record : assert (slot_index[ring][place] == ring_index[ring][slot]
                && slot_state[ring][place] == slot_seen(queue_state[ring][slot])
                && slot_phase[ring][place] == !ring_index[ring][slot][log2_size[ring]]
                && slot_tag[ring][place] == row_now[ring][slot][7:0]);
          end
        end
      end
    end

    // ring slots that hold no live written entry
    for (genvar place = 0; place < SLOTS; place++) begin : gen_place
      logic [IDX_W-1:0] ahead;

      assign ahead = (IDX_W'(place) - prod[ring]) & mask[ring];

      always_comb begin
        if (rst_n && !(IDX_W'(place) < size[ring] && ahead < written[ring])) begin
          a_host_settled : assert (slot_state[ring][place] != SLOT_SENT
              && slot_state[ring][place] != SLOT_FAILED);
        end
      end
    end
  end

  // completion numbers
  // the stage holds the last completion taken, and the queue entries count
  // up to it
  logic [7:0] stage_number;

  assign stage_number = cpl_taken - 1'b1;

  always_comb begin
    if (rst_n) begin
      a_stage_count : assert (cpl_taken
          == 8'(cpl_origin + prod[CPL] + IDX_W'(queue_count[CPL]) + IDX_W'(u_dut.stage_full)));
      if (u_dut.stage_full) begin
        a_stage_room : assert (queue_count[CPL] < depth[CPL]);
        a_stage_fields : assert (u_dut.stage_fields == {
          5'd0, stage_number, 28'd0, stage_number, 2'd0, stage_number, 9'd0, stage_number,
          stage_number[3:0]
        });
      end
    end
  end

  // event numbers
  // the entries of a source that are not yet written carry the numbers from
  // its written count on, in queue order
  for (genvar source = 0; source < SOURCES; source++) begin : gen_source_count
    logic [5:0] owed;

    always_comb begin
      owed = '0;
      for (int slot = 0; slot < 4; slot++) begin
        if (unwritten[EVT][slot] && row_source[slot] == 2'(source)) owed = owed + 1'b1;
      end
    end

    always_comb begin
      if (rst_n) a_source_count : assert (6'(evt_written[source] + owed) == evt_taken[source]);
    end
  end

  for (genvar slot = 0; slot < 4; slot++) begin : gen_source_order
    logic [5:0] earlier;

    always_comb begin
      earlier = '0;
      for (int other = 0; other < 4; other++) begin
        if (unwritten[EVT][other] && row_source[other] == row_source[slot]
            && position[EVT][other] < position[EVT][slot]) begin
          earlier = earlier + 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n && unwritten[EVT][slot]) begin
        a_source_order : assert (row_sequence[slot]
            == 6'(evt_written[row_source[slot]] + earlier));
      end
    end
  end

  // write under way
  // the unit offers or fetches a waiting entry, the first not yet written
  // or one before it
  logic pending;
  logic pending_ring;
  logic [3:0] pending_slot;
  logic [3:0] pending_next;
  logic [IDX_W-1:0] pending_index;

  assign pending = u_dut.rng_wr_valid || u_dut.wr_fetch;
  assign pending_ring = u_dut.rng_wr_ring;
  assign pending_slot = u_dut.wr_slot;
  assign pending_next = (pending_slot + 1'b1) & depth_mask[pending_ring];
  assign pending_index = ring_index[pending_ring][pending_slot];

  // ring set-up
  // a set-up restarts a ring at any time at which none of its entries has
  // been picked for a write, which the quiescent rule of its registers
  // ensures. waiting entries keep their queue slots and go to the new ring
  // from index 0, so the queue slot of index 0 and the number of the next
  // completion are kept here
  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      restart[ring] = rst_n && (ring == CPL ? cpl_setup : evt_setup) && written[ring] == '0
          && !(pending && pending_ring == 1'(ring));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_origin <= '0;
      queue_offset[CPL] <= '0;
      queue_offset[EVT] <= '0;
    end else begin
      if (restart[CPL]) cpl_origin <= cpl_origin + prod[CPL][7:0];
      for (int ring = 0; ring < RINGS; ring++) begin
        if (restart[ring]) queue_offset[ring] <= queue_head[ring][3:0] & depth_mask[ring];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_pending_one : assert (!(u_dut.rng_wr_valid && u_dut.wr_fetch));
      a_pending_read : assert (!u_dut.check_valid || pending);
      if (u_dut.wr_fetch) a_pending_pair : assert (u_dut.wr_pair);
    end

    if (rst_n && pending) begin
      a_pending_entry : assert ((pending_slot & depth_mask[pending_ring]) == pending_slot
          && live[pending_ring][pending_slot]
          && queue_state[pending_ring][pending_slot] == QUEUE_WAIT
          && IDX_W'(position[pending_ring][pending_slot]) <= written[pending_ring]
          && IDX_W'(pending_index - cons[pending_ring]) < size[pending_ring]);
      a_pending_fields : assert (u_dut.wr_phase == !pending_index[log2_size[pending_ring]]
          && u_dut.wr_entry_addr == base[pending_ring]
              + {28'd0, pending_index & mask[pending_ring], 4'd0});
      if (u_dut.wr_pair) begin
        a_pending_second : assert (!offset[pending_ring] && !pending_index[0]
            && (pending_index & mask[pending_ring]) != mask[pending_ring]
            && 5'(position[pending_ring][pending_slot]) + 5'd1 < queue_count[pending_ring]
            && queue_state[pending_ring][pending_next] == QUEUE_WAIT
            && IDX_W'(pending_index + 1'b1 - cons[pending_ring]) < size[pending_ring]);
      end
      if (u_dut.wr_fetch || !u_dut.wr_pair) begin
        a_pending_data : assert (u_dut.store_rdata == row_now[pending_ring][pending_slot]);
      end else begin
        a_pending_data_pair : assert (u_dut.store_rdata == row_now[pending_ring][pending_next]
            && u_dut.first_data == row_now[pending_ring][pending_slot][ROW_DATA_W-1:0]
            && !u_dut.first_flag);
      end
    end
  end

  // responses owed
  // the writes in flight to each ring are, in order, the entries of its
  // response queue in the unit
  logic [3:0] flight_ring_count[RINGS];

  always_comb begin
    flight_ring_count[CPL] = '0;
    flight_ring_count[EVT] = '0;
    for (int entry = 0; entry < IN_FLIGHT; entry++) begin
      if (entry < flight_count) begin
        flight_ring_count[flight[entry][6]] = flight_ring_count[flight[entry][6]] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_flight_count : assert (flight_count <= 4'(2 * SLOTS)
          && 5'(flight_ring_count[CPL]) == done_count[CPL]
          && 5'(flight_ring_count[EVT]) == done_count[EVT]);
    end
  end

  for (genvar entry = 0; entry < IN_FLIGHT; entry++) begin : gen_flight
    logic ring;
    logic [3:0] rank;
    logic [4:0] done;
    logic [IDX_W-1:0] index;
    logic [1:0] place;
    logic half;

    assign ring = flight[entry][6];

    always_comb begin
      rank = '0;
      for (int other = 0; other < entry; other++) begin
        if (flight[other][6] == ring) rank = rank + 1'b1;
      end
      done = done_entry[ring][(done_read[ring] + rank) & depth_mask[ring]];
      index = ring_index[ring][done[3:0]];
      place = 2'(index & mask[ring]);
      half = place[0] ^ offset[ring];
    end

    always_comb begin
      if (rst_n && entry < flight_count) begin
        if (done[4]) begin
          a_flight_pair : assert (flight[entry][5:0] == {2'b11, place + 2'd1, place}
              && !offset[ring] && !index[0] && IDX_W'(place) != mask[ring]
              && 5'(position[ring][done[3:0]]) + 5'd1 < queue_count[ring]);
        end else begin
          a_flight_single : assert (flight[entry][5:4] == (half ? 2'b10 : 2'b01)
              && flight[entry][2*half+:2] == place);
        end
      end
    end
  end

  // what each task leaves out stays out
`ifdef RNG_NO_EVENTS
  always_comb begin
    if (rst_n) begin
      a_task_events : assert (evt_waiting == '0 && queue_count[EVT] == '0
          && fresh[EVT] == prod[EVT]);
    end
  end
`endif
`ifdef RNG_NO_COMPLETIONS
  always_comb begin
    if (rst_n) begin
      a_task_completions : assert (!cpl_waiting && !u_dut.stage_full && queue_count[CPL] == '0
          && fresh[CPL] == prod[CPL]);
    end
  end
`endif
`ifdef RNG_NO_ERRORS
  for (genvar ring = 0; ring < RINGS; ring++) begin : gen_task_errors
    for (genvar slot = 0; slot < DEPTH_MAX; slot++) begin : gen_slot
      always_comb begin
        if (rst_n && live[ring][slot] && !unwritten[ring][slot]) begin
          a_task_errors : assert (queue_state[ring][slot] != QUEUE_WAIT && !stopped);
        end
      end
    end
  end
`endif

  // reachability
  logic resumed;
  logic reset_in_traffic;

  always_ff @(posedge clk) begin
    if (!started) begin
      resumed <= 1'b0;
      reset_in_traffic <= 1'b0;
    end else begin
      if (rst_n && stopped && resume) resumed <= 1'b1;
      if (!rst_n && (flight_count != 4'd0 || !rng_idle)) reset_in_traffic <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_pair_cpl : cover (write_take && !rng_wr_ring && half_used == 2'b11);
      c_pair_evt : cover (write_take && rng_wr_ring && half_used == 2'b11);
      c_full : cover (IDX_W'(prod[CPL] - cons[CPL]) == size[CPL] && size[CPL] == 16'd4);
      c_second_pass : cover (write_take && !half_phase[0] && half_fresh[0]);
      c_sources : cover (evt_written[0] != '0 && evt_written[1] != '0 && evt_written[2] != '0);
      c_retry : cover (write_take && half_used[0] && !half_fresh[0]);
      c_resume : cover (axw_rwr_done && !done_error && resumed);
      c_reset_traffic : cover (write_take && reset_in_traffic);
      c_restart_used : cover (restart[CPL] && prod[CPL] != '0);
      c_restart_waiting : cover (restart[EVT] && queue_count[EVT] != '0);
      c_pair_odd_slot : cover (write_take && half_used == 2'b11 && u_dut.wr_slot[0]);
    end
  end

endmodule
