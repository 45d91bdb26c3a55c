module mdk_rng_ring_sva (
    input wire         clk,
    input wire         rst_n,
    input wire [ 47:0] csr_cpl_base,
    input wire [  3:0] csr_cpl_log2,
    input wire [ 15:0] csr_cpl_cons,
    input wire         csr_cpl_restart,
    input wire [ 47:0] csr_evt_base,
    input wire [  3:0] csr_evt_log2,
    input wire [ 15:0] csr_evt_cons,
    input wire         csr_evt_restart,
    input wire         axw_cpl_valid,
    input wire         rng_cpl_ready,
    input wire [ 15:0] axw_cpl_ctx,
    input wire [ 47:0] axw_cpl_addr,
    input wire [  9:0] axw_cpl_records,
    input wire [ 16:0] axw_cpl_bytes,
    input wire [  7:0] axw_cpl_flags,
    input wire         cnt_evt_valid,
    input wire         rng_cnt_evt_ready,
    input wire [127:0] cnt_evt_entry,
    input wire         ctx_evt_valid,
    input wire         rng_ctx_evt_ready,
    input wire [127:0] ctx_evt_entry,
    input wire         axw_evt_valid,
    input wire         rng_axw_evt_ready,
    input wire [127:0] axw_evt_entry,
    input wire         rng_wr_valid,
    input wire         axw_rwr_ready,
    input wire         rng_wr_ring,
    input wire [ 47:0] rng_wr_addr,
    input wire [255:0] rng_wr_data,
    input wire [ 31:0] rng_wr_strb,
    input wire         axw_rwr_done,
    input wire         axw_rwr_done_ring,
    input wire         axw_rwr_done_err,
    input wire [ 15:0] rng_cpl_prod,
    input wire [ 15:0] rng_evt_prod,
    input wire         rng_idle
);

  `include "mdk_build.vh"

  localparam int CPL = 0;
  localparam int EVT = 1;
  localparam int SOURCES = 3;
  localparam int PHASE = 31;
  localparam int CPL_FLAG = 20;
  localparam int EVT_FLAG = 24;

  typedef enum logic [1:0] {
    SLOT_SENT,
    SLOT_FAILED,
    SLOT_ACKED
  } slot_state_t;

  typedef struct {
    slot_state_t  state;
    logic [15:0]  index;
    logic [127:0] entry;
  } slot_t;

  typedef struct {
    logic       ring;
    logic [1:0] used;
    int         slot[2];
  } flight_t;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic restart[2];

  assign restart[CPL] = csr_cpl_restart;
  assign restart[EVT] = csr_evt_restart;

  // entries owed to each ring, kept with the phase bit clear
  logic [127:0] cpl_owed[$];
  logic [127:0] evt_owed[SOURCES][$];
  slot_t slots[2][int];
  flight_t flights[$];
  logic [15:0] fresh[2];
  int unanswered;

  logic [SOURCES-1:0] evt_take;
  logic [127:0] evt_in[SOURCES];

  assign evt_take = {
    axw_evt_valid && rng_axw_evt_ready,
    ctx_evt_valid && rng_ctx_evt_ready,
    cnt_evt_valid && rng_cnt_evt_ready
  };
  assign evt_in[0] = cnt_evt_entry;
  assign evt_in[1] = ctx_evt_entry;
  assign evt_in[2] = axw_evt_entry;

  function automatic logic [127:0] cpl_format();
    logic [127:0] entry;
    // the ring unit keeps only the bits that a chunk can set and writes the
    // others as zero, which matters when an upset entry reaches the port
    entry = '0;
    entry[15:0] = 16'(axw_cpl_ctx[MDK_CTX_W-1:0]);
    entry[19:16] = axw_cpl_flags[3:0];
    entry[63:32] = {axw_cpl_addr[31:12], 12'd0};
    entry[79:64] = axw_cpl_addr[47:32];
    entry[95:80] = 16'(axw_cpl_records);
    entry[112:96] = axw_cpl_bytes;
    return entry;
  endfunction

  function automatic logic [127:0] no_phase(input logic [127:0] entry);
    logic [127:0] cleared;
    cleared = entry;
    cleared[PHASE] = 1'b0;
    return cleared;
  endfunction

  // parity flag of an entry
  function automatic logic flagged(input logic ring, input logic [127:0] entry);
    return ring ? entry[EVT_FLAG] : entry[CPL_FLAG];
  endfunction

  // a flagged entry may differ from its owed entry in two bits, the most that
  // two single-bit upsets of one row leave after the failed bytes are restored
  function automatic logic owed_match(input logic ring, input logic [127:0] entry,
                                      input logic [127:0] owed);
    logic [127:0] cleared;
    cleared = no_phase(entry);
    if (!flagged(ring, entry)) return cleared == owed;
    if (ring) cleared[EVT_FLAG] = 1'b0;
    else cleared[CPL_FLAG] = 1'b0;
    return $countones(cleared ^ owed) <= 2;
  endfunction

  // the offered beat, one 16-byte half at a time
  logic write_take;
  logic [1:0] used;
  logic [47:0] ring_base;
  logic [3:0] ring_log2;
  logic [15:0] ring_mask;
  logic [15:0] ring_cons;
  logic [15:0] low_place;
  logic [15:0] place[2];
  int slot[2];
  logic [127:0] half[2];
  logic known[2];
  slot_state_t state[2];
  logic is_fresh[2];
  logic [15:0] number[2];
  int source[2];
  logic in_ring[2];
  logic slot_free[2];
  logic retry_same[2];
  logic fresh_slot[2];
  logic fresh_phase[2];
  logic room[2];
  logic in_order[2];

  assign write_take = rng_wr_valid && axw_rwr_ready;
  assign used = {|rng_wr_strb[31:16], |rng_wr_strb[15:0]};
  assign ring_base = rng_wr_ring ? csr_evt_base : csr_cpl_base;
  assign ring_log2 = rng_wr_ring ? csr_evt_log2 : csr_cpl_log2;
  assign ring_cons = rng_wr_ring ? csr_evt_cons : csr_cpl_cons;
  assign ring_mask = ~(16'hffff << ring_log2);
  assign half[0] = rng_wr_data[127:0];
  assign half[1] = rng_wr_data[255:128];

  // with a base 16 bytes past a 32-byte boundary the low half of the first
  // beat is place -1, which is outside the ring
  assign low_place = 16'((rng_wr_addr - {ring_base[47:5], 5'd0}) >> 4) - 16'(ring_base[4]);

  always_comb begin
    int cpl_next;
    int evt_next[SOURCES];

    cpl_next = 0;
    for (int s = 0; s < SOURCES; s++) evt_next[s] = 0;

    for (int h = 0; h < 2; h++) begin
      place[h] = low_place + 16'(h);
      slot[h] = int'(place[h] & ring_mask);
      known[h] = slots[rng_wr_ring].exists(slot[h]);
      state[h] = known[h] ? slots[rng_wr_ring][slot[h]].state : SLOT_ACKED;
      is_fresh[h] = used[h] && state[h] != SLOT_FAILED;
      number[h] = fresh[rng_wr_ring] + 16'(h == 1 && is_fresh[0]);
      source[h] = -1;

      in_ring[h] = place[h] <= ring_mask;
      slot_free[h] = state[h] != SLOT_SENT;
      retry_same[h] = known[h] && half[h] == slots[rng_wr_ring][slot[h]].entry;
      fresh_slot[h] = slot[h] == int'(number[h] & ring_mask);
      fresh_phase[h] = half[h][PHASE] == !number[h][ring_log2];
      room[h] = $signed(16'(number[h] - ring_cons)) < $signed(17'(ring_mask) + 17'sd1);

      // oldest owed entry
      in_order[h] = 1'b0;
      if (is_fresh[h] && !rng_wr_ring) begin
        in_order[h] = cpl_next < cpl_owed.size() && owed_match(1'b0, half[h], cpl_owed[cpl_next]);
        cpl_next++;
      end else if (is_fresh[h]) begin
        for (int s = 0; s < SOURCES; s++) begin
          if (!in_order[h] && evt_next[s] < evt_owed[s].size()
              && owed_match(1'b1, half[h], evt_owed[s][evt_next[s]])) begin
            in_order[h] = 1'b1;
            source[h] = s;
          end
        end
        if (in_order[h]) evt_next[source[h]]++;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_owed.delete();
      for (int s = 0; s < SOURCES; s++) evt_owed[s].delete();
      slots[CPL].delete();
      slots[EVT].delete();
      flights.delete();
      fresh[CPL] <= '0;
      fresh[EVT] <= '0;
      unanswered <= 0;
    end else begin
      int change;
      change = 0;

      // accepted entries
      if (axw_cpl_valid && rng_cpl_ready) cpl_owed.push_back(cpl_format());
      for (int s = 0; s < SOURCES; s++) begin
        if (evt_take[s]) evt_owed[s].push_back(no_phase(evt_in[s]));
      end

      // responses
      if (axw_rwr_done && flights.size() != 0) begin
        flight_t flight;
        flight = flights.pop_front();
        for (int h = 0; h < 2; h++) begin
          if (flight.used[h] && slots[flight.ring].exists(flight.slot[h])) begin
            slots[flight.ring][flight.slot[h]].state = axw_rwr_done_err ? SLOT_FAILED : SLOT_ACKED;
            if (!axw_rwr_done_err) change--;
          end
        end
      end

      // writes taken
      if (write_take) begin
        flight_t flight;
        flight.ring = rng_wr_ring;
        flight.used = used;
        for (int h = 0; h < 2; h++) begin
          flight.slot[h] = slot[h];
          if (used[h]) begin
            slot_t entry;
            entry.state = SLOT_SENT;
            entry.index = is_fresh[h] ? number[h] : slots[rng_wr_ring][slot[h]].index;
            entry.entry = half[h];
            slots[rng_wr_ring][slot[h]] = entry;
            if (is_fresh[h]) change++;
            if (is_fresh[h] && in_order[h]) begin
              if (!rng_wr_ring) void'(cpl_owed.pop_front());
              else void'(evt_owed[source[h]].pop_front());
            end
          end
        end
        flights.push_back(flight);
        fresh[rng_wr_ring] <= fresh[rng_wr_ring] + 16'(is_fresh[0]) + 16'(is_fresh[1]);
      end
      unanswered <= unanswered + change;

      // a set-up starts the ring again at index 0, with every slot unwritten
      for (int ring = 0; ring < 2; ring++) begin
        if (restart[ring]) begin
          slots[ring].delete();
          fresh[ring] <= '0;
        end
      end
    end
  end

  // entries passed by a producer index since the last cycle
  function automatic bit passed_acked(input int ring, input logic [15:0] from,
                                      input logic [15:0] to, input logic [3:0] log2);
    logic [15:0] mask;
    mask = ~(16'hffff << log2);
    for (logic [15:0] index = from; index != to; index++) begin
      if (!slots[ring].exists(int'(index & mask))) return 1'b0;
      if (slots[ring][int'(index & mask)].state != SLOT_ACKED) return 1'b0;
      if (slots[ring][int'(index & mask)].index != index) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic [15:0] prod_seen[2];
  logic prod_ok[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_seen[CPL] <= '0;
      prod_seen[EVT] <= '0;
    end else begin
      prod_seen[CPL] <= csr_cpl_restart ? '0 : rng_cpl_prod;
      prod_seen[EVT] <= csr_evt_restart ? '0 : rng_evt_prod;
    end
  end

  always_comb begin
    prod_ok[CPL] = passed_acked(CPL, prod_seen[CPL], rng_cpl_prod, csr_cpl_log2);
    prod_ok[EVT] = passed_acked(EVT, prod_seen[EVT], rng_evt_prod, csr_evt_log2);
  end

  // each half a whole entry inside its ring
  a_write_in_ring :
  assert property (write_take |-> (!used[0] || in_ring[0]) && (!used[1] || in_ring[1]));

  // a slot is written again only after the response of its last write
  a_slot_free :
  assert property (write_take |-> (!used[0] || slot_free[0]) && (!used[1] || slot_free[1]));

  // a failed entry goes again, unchanged, to its own slot
  a_retry_same :
  assert property (write_take |-> (!used[0] || is_fresh[0] || retry_same[0])
      && (!used[1] || is_fresh[1] || retry_same[1]));

  // a new entry takes the next index, its slot, its phase and a free place
  a_fresh_slot :
  assert property (write_take |-> (!is_fresh[0] || fresh_slot[0])
      && (!is_fresh[1] || fresh_slot[1]));
  a_fresh_phase :
  assert property (write_take |-> (!is_fresh[0] || fresh_phase[0])
      && (!is_fresh[1] || fresh_phase[1]));
  a_ring_room :
  assert property (write_take |-> (!is_fresh[0] || room[0]) && (!is_fresh[1] || room[1]));

  // completions in acceptance order, events in the order of their source
  a_cpl_order :
  assert property (write_take && !rng_wr_ring |-> (!is_fresh[0] || in_order[0])
      && (!is_fresh[1] || in_order[1]))
  else $error("%m: completion halves %h %h, oldest owed %h", half[0], half[1],
              cpl_owed.size() != 0 ? cpl_owed[0] : 128'd0);
  a_evt_order :
  assert property (write_take && rng_wr_ring |-> (!is_fresh[0] || in_order[0])
      && (!is_fresh[1] || in_order[1]));

  // producer indices pass only entries with an OKAY response
  a_cpl_producer :
  assert property (16'(rng_cpl_prod - prod_seen[CPL]) <= 16'd2 && prod_ok[CPL]);
  a_evt_producer :
  assert property (16'(rng_evt_prod - prod_seen[EVT]) <= 16'd2 && prod_ok[EVT]);

  // idle owes nothing
  a_idle_written :
  assert property (rng_idle |-> cpl_owed.size() == 0 && evt_owed[0].size() == 0
      && evt_owed[1].size() == 0 && evt_owed[2].size() == 0 && flights.size() == 0
      && unanswered == 0 && rng_cpl_prod == fresh[CPL] && rng_evt_prod == fresh[EVT]);

  // reset starts both rings again
  a_reset_clear :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> rng_cpl_prod == '0
      && rng_evt_prod == '0 && rng_idle && !rng_wr_valid);

  c_retry :
  cover property (write_take && used[0] && !is_fresh[0]);
  c_event_pair :
  cover property (write_take && rng_wr_ring && used == 2'b11);

endmodule

bind mdk_rng mdk_rng_ring_sva u_mdk_rng_ring_sva (.*);
