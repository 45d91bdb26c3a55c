module mdk_rng_formal (
    input logic clk,

    // completions from the manager
    input logic cpl_offer,

    // ring writes and their responses
    input logic write_ready,
    input logic done_pulse,
    input logic busy_drop,

    // host
    input logic consume,

    // held from the first cycle
    input logic size_pick,
    input logic offset_pick
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_iface.vh"

  localparam int IDX_W = MDK_RING_IDX_W;
  localparam int IN_FLIGHT = 8;

  // reset and the held choices
  logic started = 1'b0;
  logic rst_n;
  logic [1:0] held_choices;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    held_choices <= {size_pick, offset_pick};
  end

  always_comb if (started) assume ({size_pick, offset_pick} == held_choices);

  assign rst_n = started;

  // ring geometry
  // The ring has 2 or 4 entries, and its base sits on a 32-byte boundary or
  // 16 bytes past one.
  logic [MDK_RING_LOG2_W-1:0] log2_size;
  logic [IDX_W-1:0] size;
  logic [MDK_ADDR_W-1:0] cpl_base;

  assign log2_size = size_pick ? 4'd2 : 4'd1;
  assign size = size_pick ? 16'd4 : 16'd2;
  assign cpl_base = {32'd1, 11'd0, offset_pick, 4'd0};

  // unit ports
  logic rng_cpl_ready;
  logic rng_cnt_evt_ready;
  logic rng_ctx_evt_ready;
  logic rng_axw_evt_ready;
  logic rng_wr_valid;
  logic rng_wr_ring;
  logic [MDK_ADDR_W-1:0] rng_wr_addr;
  logic [MDK_DATA_W-1:0] rng_wr_data;
  logic [MDK_KEEP_W-1:0] rng_wr_strb;
  logic [IDX_W-1:0] rng_cpl_prod;
  logic [IDX_W-1:0] rng_evt_prod;
  logic [MDK_IRQ_W-1:0] rng_irq_status;
  logic rng_idle;
  logic irq;
  logic axw_cpl_valid;
  logic [15:0] axw_cpl_ctx;
  logic [MDK_ADDR_W-1:0] axw_cpl_addr;
  logic [MDK_RECS_W-1:0] axw_cpl_records;
  logic [MDK_CPL_BYTES_W-1:0] axw_cpl_bytes;
  logic [MDK_CPL_FLAG_W-1:0] axw_cpl_flags;
  logic axw_rwr_done;
  logic manager_busy = 1'b0;
  logic [IDX_W-1:0] cpl_cons = '0;

  mdk_rng u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_cpl_base     (cpl_base),
      .csr_cpl_log2     (log2_size),
      .csr_cpl_cons     (cpl_cons),
      .csr_evt_base     (48'h2_0000),
      .csr_evt_log2     (4'd1),
      .csr_evt_cons     (rng_evt_prod),
      .csr_irq_enable   ({MDK_IRQ_W{1'b0}}),
      .csr_irq_clear    ({MDK_IRQ_W{1'b0}}),
      .csr_irq_count    (16'd0),
      .csr_irq_timeout  (16'd0),
      .csr_errlog_pending(1'b0),
      .ing_rec_malformed(1'b0),
      .axw_write_error  (1'b0),
      .axw_read_error   (1'b0),
      .axw_cpl_valid    (axw_cpl_valid),
      .rng_cpl_ready    (rng_cpl_ready),
      .axw_cpl_ctx      (axw_cpl_ctx),
      .axw_cpl_addr     (axw_cpl_addr),
      .axw_cpl_records  (axw_cpl_records),
      .axw_cpl_bytes    (axw_cpl_bytes),
      .axw_cpl_flags    (axw_cpl_flags),
      .cnt_evt_valid    (1'b0),
      .rng_cnt_evt_ready(rng_cnt_evt_ready),
      .cnt_evt_entry    ({MDK_RING_ENTRY_W{1'b0}}),
      .ctx_evt_valid    (1'b0),
      .rng_ctx_evt_ready(rng_ctx_evt_ready),
      .ctx_evt_entry    ({MDK_RING_ENTRY_W{1'b0}}),
      .axw_evt_valid    (1'b0),
      .rng_axw_evt_ready(rng_axw_evt_ready),
      .axw_evt_entry    ({MDK_RING_ENTRY_W{1'b0}}),
      .rng_wr_valid     (rng_wr_valid),
      .axw_rwr_ready    (write_ready),
      .rng_wr_ring      (rng_wr_ring),
      .rng_wr_addr      (rng_wr_addr),
      .rng_wr_data      (rng_wr_data),
      .rng_wr_strb      (rng_wr_strb),
      .axw_rwr_done     (axw_rwr_done),
      .axw_rwr_done_ring(1'b0),
      .axw_rwr_done_err (1'b0),
      .axw_ring_busy    (manager_busy),
      .rng_cpl_prod     (rng_cpl_prod),
      .rng_evt_prod     (rng_evt_prod),
      .rng_irq_status   (rng_irq_status),
      .rng_idle         (rng_idle),
      .irq              (irq)
  );

  // completions
  // Each completion carries its number in every field that the ring keeps.
  logic [7:0] cpl_offered = '0;
  logic cpl_waiting = 1'b0;
  logic cpl_take;

  assign axw_cpl_valid = started && (cpl_offer || cpl_waiting);
  assign axw_cpl_ctx = {8'd0, cpl_offered};
  assign axw_cpl_addr = {28'd0, cpl_offered, 12'd0};
  assign axw_cpl_records = {2'd0, cpl_offered};
  assign axw_cpl_bytes = {9'd0, cpl_offered};
  assign axw_cpl_flags = {4'd0, cpl_offered[3:0]};
  assign cpl_take = axw_cpl_valid && rng_cpl_ready;

  always_ff @(posedge clk) begin
    cpl_waiting <= axw_cpl_valid && !rng_cpl_ready;
    if (cpl_take) cpl_offered <= cpl_offered + 1'b1;
  end

  // ring writes and responses
  // The entries of every accepted write are kept in a short queue until its
  // response, which the harness gives in order at a free time.
  logic write_take;
  logic [1:0] write_entries;
  logic [1:0] entry_queue[IN_FLIGHT+1];
  logic [3:0] queue_count = '0;
  logic [IDX_W-1:0] entries_written = '0;
  logic [IDX_W-1:0] entries_done = '0;

  initial for (int index = 0; index <= IN_FLIGHT; index++) entry_queue[index] = '0;

  assign write_take = rng_wr_valid && write_ready;
  assign write_entries = 2'(|rng_wr_strb[15:0]) + 2'(|rng_wr_strb[31:16]);
  assign axw_rwr_done = started && done_pulse && queue_count != 4'd0;

  always_ff @(posedge clk) begin
    for (int index = 0; index <= IN_FLIGHT; index++) begin
      if (axw_rwr_done) begin
        if (index < IN_FLIGHT) entry_queue[index] <= entry_queue[index+1];
        if (write_take && index == int'(queue_count) - 1) entry_queue[index] <= write_entries;
      end else if (write_take && index == int'(queue_count)) begin
        entry_queue[index] <= write_entries;
      end
    end
    queue_count <= queue_count + 4'(write_take) - 4'(axw_rwr_done);
    if (write_take) manager_busy <= 1'b1;
    else if (busy_drop) manager_busy <= 1'b0;
    if (write_take) entries_written <= entries_written + IDX_W'(write_entries);
    if (axw_rwr_done) entries_done <= entries_done + IDX_W'(entry_queue[0]);
  end

  // The manager keeps a taken beat busy until it enters W, takes no other
  // write meanwhile, and cannot answer that beat before it has left.
  always_comb begin
    if (manager_busy) assume (!write_ready);
    if (manager_busy && queue_count == 4'd1) assume (!done_pulse);
  end

  // host
  // The host takes an entry only once the producer index has passed it.
  always_ff @(posedge clk) begin
    if (consume && cpl_cons != rng_cpl_prod) cpl_cons <= cpl_cons + 1'b1;
  end

  // expected entries
  function automatic logic [MDK_RING_ENTRY_W-1:0] entry_of(input logic [IDX_W-1:0] number);
    logic [MDK_RING_ENTRY_W-1:0] entry;
    entry = '0;
    entry[7:0] = number[7:0];
    entry[19:16] = number[3:0];
    entry[MDK_RING_PHASE] = ((number >> log2_size) & 16'd1) == 16'd0;
    entry[51:44] = number[7:0];
    entry[87:80] = number[7:0];
    entry[103:96] = number[7:0];
    return entry;
  endfunction

  logic [MDK_ADDR_W-1:0] beat_base;
  logic [IDX_W-1:0] low_slot;
  logic [IDX_W-1:0] first_entry_slot;
  logic [IDX_W-1:0] second_number;
  logic low_used;
  logic high_used;
  logic [MDK_RING_ENTRY_W-1:0] first_entry;
  logic [MDK_RING_ENTRY_W-1:0] second_entry;

  // Slot numbers count 16-byte places from the ring base, so with a base 16
  // bytes past a boundary the low half of the first beat is slot -1.
  assign beat_base = {cpl_base[MDK_ADDR_W-1:5], 5'd0};
  assign low_slot = IDX_W'((rng_wr_addr - beat_base) >> 4) - IDX_W'(offset_pick);
  assign low_used = |rng_wr_strb[15:0];
  assign high_used = |rng_wr_strb[31:16];
  assign first_entry_slot = low_used ? low_slot : low_slot + 1'b1;
  assign first_entry = low_used ? rng_wr_data[127:0] : rng_wr_data[255:128];
  assign second_number = entries_written + 1'b1;
  assign second_entry = rng_wr_data[255:128];

  // properties
  always_comb begin
    if (started) begin
      if (rng_wr_valid) begin
        // completion entries are written in order, each once, whole
        a_ring_select : assert (rng_wr_ring == 1'(MDK_RING_CPL));
        a_write_aligned : assert (rng_wr_addr[4:0] == 5'd0);
        a_write_strobes : assert (rng_wr_strb == {{16{high_used}}, {16{low_used}}}
            && (low_used || high_used));
        a_entry_slot : assert (first_entry_slot == (entries_written & (size - 1'b1)));
        a_entry_data : assert (first_entry == entry_of(entries_written));
        if (low_used && high_used) begin
          a_pair_data : assert (second_entry == entry_of(second_number));
          a_pair_slot : assert (((low_slot + 1'b1) & (size - 1'b1)) == (second_number & (size - 1'b1)));
        end

        // only completions that were taken, and never into a slot the host holds
        a_entry_taken : assert (entries_written[7:0] != cpl_offered);
        a_ring_room : assert (IDX_W'(entries_written + IDX_W'(write_entries) - cpl_cons) <= size);
      end

      // the producer index follows the responses
      a_producer : assert (IDX_W'(entries_done - rng_cpl_prod) <= IDX_W'(2 * IN_FLIGHT));
      a_in_flight : assert (int'(queue_count) <= IN_FLIGHT);

      // idle means every taken completion is in the ring
      if (rng_idle) begin
        a_idle_written : assert (entries_written[7:0] == cpl_offered && entries_done
            == entries_written && rng_cpl_prod == entries_done);
      end
    end
  end

  // reachability
  always_comb begin
    if (started) begin
      c_pair : cover (write_take && low_used && high_used);
      c_full : cover (IDX_W'(rng_cpl_prod - cpl_cons) == size && size == 16'd4);
      c_wrap : cover (write_take && entries_written == 16'd5);
    end
  end

endmodule
