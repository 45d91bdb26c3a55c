module mdk_axw_formal (
    input logic clk,

    // host memory
    input logic       m_axi_awready,
    input logic       m_axi_wready,
    input logic       m_axi_bvalid,
    input logic       m_axi_arready,
    input logic [1:0] m_axi_bresp,

    // record writer
    input logic       record_start,
    input logic       record_release,
    input logic [2:0] record_beats,
    input logic [6:0] record_beat_offset,
    input logic [1:0] record_page,
    input logic       row_step,
    input logic       cpl_offer,
    input logic [7:0] cmd_outcome,
    input logic [3:0] cmd_ctx,

    // ring writer and consumers
    input logic       ring_valid,
    input logic       ring_select,
    input logic [1:0] ring_slot,
    input logic [1:0] ring_halves,
    input logic       cpl_ready,
    input logic       evt_ready,
    input logic       scrub_tick,

    // held from the first cycle
    input logic [ 7:0] watch_cpl,
    input logic [ 7:0] watch_ring,
    input logic [11:0] cpl_base_pick,
    input logic [11:0] evt_base_pick
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_iface.vh"

  localparam int ROWS = MDK_WB_ROWS;
  localparam int ROW_W = MDK_WB_ROW_W;
  localparam int ENTRIES = MDK_TRK_ENTRIES;
  localparam int RESERVE = MDK_TRK_CPL_RESERVE;
  localparam int MAX_BEATS = 4;
  localparam int PAGE_BEATS = 128;
  localparam int COUNT_W = 8;
  localparam logic [7:0] RING_MARK = 8'ha5;
  localparam logic [7:0] RELEASE_MARK = 8'h5a;

  // cycles from the last response a completion needs to its offer on the
  // completion port, with the port ready: one retirement per entry ahead of it
  // and the read-ahead of the tracker RAM
  localparam int CPL_BOUND = ENTRIES + 4;
  // cycles that a completion-ring write waits with both host channels ready and
  // fewer than RESERVE completion-ring writes outstanding: the data beats of
  // the record bursts already issued, and the issue pipeline
  localparam int RING_BOUND = (ENTRIES - RESERVE) * MAX_BEATS + 4;

  localparam logic [1:0] KIND_RECORD = 2'd0;
  localparam logic [1:0] KIND_CPL = 2'd2;
  localparam logic [1:0] KIND_EVT = 2'd3;

  // reset and the held choices
  logic started = 1'b0;
  logic rst_n;
  logic [39:0] choices;
  logic [39:0] held_choices;

  assign choices = {watch_cpl, watch_ring, cpl_base_pick, evt_base_pick};

  always_ff @(posedge clk) begin
    started <= 1'b1;
    held_choices <= choices;
  end

  always_comb if (started) assume (choices == held_choices);

  assign rst_n = started;

  // unit ports
  logic m_axi_awvalid;
  logic [MDK_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic [MDK_DATA_W-1:0] m_axi_wdata;
  logic [MDK_KEEP_W-1:0] m_axi_wstrb;
  logic [MDK_KEEP_W-1:0] m_axi_wuser;
  logic m_axi_wlast;
  logic m_axi_bready;
  logic m_axi_arvalid;
  logic [MDK_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rready;
  logic [MDK_ADDR_W-1:0] csr_cpl_base;
  logic [MDK_ADDR_W-1:0] csr_evt_base;
  logic act_wb_we;
  logic [ROW_W-1:0] act_wb_addr;
  logic [MDK_BEAT_W-1:0] act_wb_data;
  logic [ROW_W:0] axw_wb_rptr;
  logic ctx_cmd_valid;
  logic axw_cmd_ready;
  logic [MDK_CMD_KIND_W-1:0] ctx_cmd_kind;
  logic [MDK_ADDR_W-1:0] ctx_cmd_addr;
  logic [MDK_BEATS_W-1:0] ctx_cmd_beats;
  logic [ROW_W-1:0] ctx_cmd_row;
  logic [15:0] ctx_cmd_ctx;
  logic [7:0] ctx_cmd_outcome;
  logic [MDK_RECS_W-1:0] ctx_cmd_records;
  logic [MDK_CPL_BYTES_W-1:0] ctx_cmd_bytes;
  logic [MDK_CPL_FLAG_W-1:0] ctx_cmd_flags;
  logic [MDK_SEQ_W-1:0] ctx_cmd_seq;
  logic axw_rd_ready;
  logic axw_rdat_valid;
  logic [MDK_DATA_W-1:0] axw_rdat_data;
  logic axw_rdat_last;
  logic axw_rdat_err;
  logic rng_wr_valid;
  logic axw_ring_busy;
  logic axw_rwr_ready;
  logic rng_wr_ring;
  logic [MDK_ADDR_W-1:0] rng_wr_addr;
  logic [MDK_DATA_W-1:0] rng_wr_data;
  logic [MDK_KEEP_W-1:0] rng_wr_strb;
  logic axw_rwr_done;
  logic axw_rwr_done_ring;
  logic axw_rwr_done_err;
  logic axw_cpl_valid;
  logic [15:0] axw_cpl_ctx;
  logic [MDK_ADDR_W-1:0] axw_cpl_addr;
  logic [MDK_RECS_W-1:0] axw_cpl_records;
  logic [MDK_CPL_BYTES_W-1:0] axw_cpl_bytes;
  logic [MDK_CPL_FLAG_W-1:0] axw_cpl_flags;
  logic axw_evt_valid;
  logic [MDK_RING_ENTRY_W-1:0] axw_evt_entry;
  logic axw_stopped;
  logic axw_write_error;
  logic axw_read_error;
  logic [MDK_ADDR_W-1:0] axw_werr_addr;
  logic axw_err_valid;
  logic [MDK_ERR_SRC_W-1:0] axw_err_src;
  logic [MDK_ERR_INDEX_W-1:0] axw_err_index;
  logic [MDK_SEQ_W-1:0] axw_err_seq;
  logic axw_idle;

  // ring bases sit above bit 46 and record chunks below it, so every write
  // address tells its kind
  assign csr_cpl_base = {2'b10, 34'd0, cpl_base_pick[11:4], 4'd0};
  assign csr_evt_base = {2'b11, 34'd0, evt_base_pick[11:4], 4'd0};

  mdk_axw u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wuser      (m_axi_wuser),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_rvalid     (1'b0),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rdata      ({MDK_DATA_W{1'b0}}),
      .m_axi_rresp      (2'b00),
      .m_axi_rlast      (1'b0),
      .csr_cmd_resume   (1'b0),
      .csr_scrub_tick   (scrub_tick),
      .csr_cpl_base     (csr_cpl_base),
      .csr_evt_base     (csr_evt_base),
      .act_wb_we        (act_wb_we),
      .act_wb_addr      (act_wb_addr),
      .act_wb_data      (act_wb_data),
      .axw_wb_rptr      (axw_wb_rptr),
      .ctx_cmd_valid    (ctx_cmd_valid),
      .axw_cmd_ready    (axw_cmd_ready),
      .ctx_cmd_kind     (ctx_cmd_kind),
      .ctx_cmd_addr     (ctx_cmd_addr),
      .ctx_cmd_beats    (ctx_cmd_beats),
      .ctx_cmd_row      (ctx_cmd_row),
      .ctx_cmd_ctx      (ctx_cmd_ctx),
      .ctx_cmd_outcome  (ctx_cmd_outcome),
      .ctx_cmd_records  (ctx_cmd_records),
      .ctx_cmd_bytes    (ctx_cmd_bytes),
      .ctx_cmd_flags    (ctx_cmd_flags),
      .ctx_cmd_seq      (ctx_cmd_seq),
      .ctx_rd_valid     (1'b0),
      .axw_rd_ready     (axw_rd_ready),
      .ctx_rd_addr      ({MDK_ADDR_W{1'b0}}),
      .ctx_rd_len       (8'd0),
      .axw_rdat_valid   (axw_rdat_valid),
      .axw_rdat_data    (axw_rdat_data),
      .axw_rdat_last    (axw_rdat_last),
      .axw_rdat_err     (axw_rdat_err),
      .rng_wr_valid     (rng_wr_valid),
      .axw_rwr_ready    (axw_rwr_ready),
      .rng_wr_ring      (rng_wr_ring),
      .rng_wr_addr      (rng_wr_addr),
      .rng_wr_data      (rng_wr_data),
      .rng_wr_strb      (rng_wr_strb),
      .axw_rwr_done     (axw_rwr_done),
      .axw_rwr_done_ring(axw_rwr_done_ring),
      .axw_ring_busy    (axw_ring_busy),
      .axw_rwr_done_err (axw_rwr_done_err),
      .axw_cpl_valid    (axw_cpl_valid),
      .rng_cpl_ready    (cpl_ready),
      .axw_cpl_ctx      (axw_cpl_ctx),
      .axw_cpl_addr     (axw_cpl_addr),
      .axw_cpl_records  (axw_cpl_records),
      .axw_cpl_bytes    (axw_cpl_bytes),
      .axw_cpl_flags    (axw_cpl_flags),
      .axw_evt_valid    (axw_evt_valid),
      .rng_axw_evt_ready(evt_ready),
      .axw_evt_entry    (axw_evt_entry),
      .axw_stopped      (axw_stopped),
      .axw_write_error  (axw_write_error),
      .axw_read_error   (axw_read_error),
      .axw_werr_addr    (axw_werr_addr),
      .axw_err_valid    (axw_err_valid),
      .axw_err_src      (axw_err_src),
      .axw_err_index    (axw_err_index),
      .axw_err_seq      (axw_err_seq),
      .axw_idle         (axw_idle)
  );

  function automatic logic [MDK_BEAT_W-1:0] beat_lanes(input logic [MDK_DATA_W-1:0] bytes);
    logic [MDK_BEAT_W-1:0] lanes;
    for (int lane = 0; lane < MDK_LANES; lane++) begin
      lanes[MDK_LANE_W*lane+:MDK_LANE_W] = {~^bytes[8*lane+:8], bytes[8*lane+:8]};
    end
    return lanes;
  endfunction

  // record writer
  // a record's rows are written one per chosen cycle, then its command is
  // queued. each row carries the record's tag, its beat number and a last
  // flag, and a released record carries a mark that no write may show
  logic [ROW_W:0] row_pointer = '0;
  logic [ROW_W:0] commit_pointer = '0;
  logic writing = 1'b0;
  logic written = 1'b0;
  logic [2:0] rows_done = '0;
  logic [2:0] row_count = '0;
  logic [ROW_W-1:0] first_row = '0;
  logic release_record = 1'b0;
  logic [MDK_ADDR_W-1:0] record_addr = '0;
  logic [COUNT_W-1:0] record_tag = '0;
  logic [COUNT_W-1:0] next_tag = '0;
  logic [ROW_W:0] rows_used;
  logic command_load;
  logic [2:0] start_beats;
  logic start;
  logic [MDK_DATA_W-1:0] row_bytes;

  assign rows_used = row_pointer - axw_wb_rptr;
  assign start_beats = record_beats == 3'd0 ? 3'd1 : (record_beats > 3'(MAX_BEATS) ? 3'(MAX_BEATS)
      : record_beats);
  assign start = started && record_start && !writing && (!written || command_load)
      && int'(rows_used) + int'(start_beats) <= ROWS;

  always_comb begin
    row_bytes = '0;
    row_bytes[7:0] = record_tag;
    row_bytes[15:8] = 8'(rows_done);
    row_bytes[16] = rows_done == row_count - 3'd1;
    row_bytes[39:32] = release_record ? RELEASE_MARK : 8'd0;
  end

  assign act_wb_we = writing && row_step;
  assign act_wb_addr = row_pointer[ROW_W-1:0];
  assign act_wb_data = beat_lanes(row_bytes);

  // command register
  logic command_valid = 1'b0;
  logic [1:0] command_kind = '0;
  logic [MDK_ADDR_W-1:0] command_addr = '0;
  logic [2:0] command_beats = '0;
  logic [ROW_W-1:0] command_row = '0;
  logic [COUNT_W-1:0] command_tag = '0;
  logic [3:0] command_ctx = '0;
  logic [7:0] command_outcome = '0;
  logic command_take;
  logic [COUNT_W-1:0] cpl_commands = '0;

  assign command_take = command_valid && axw_cmd_ready;
  assign command_load = (!command_valid || command_take) && written;

  always_ff @(posedge clk) begin
    if (start) begin
      writing <= 1'b1;
      rows_done <= '0;
      row_count <= start_beats;
      first_row <= row_pointer[ROW_W-1:0];
      release_record <= record_release;
      record_addr <= {34'd0, record_page, record_beat_offset, 5'd0};
      record_tag <= record_release ? 8'hff : next_tag;
      if (!record_release) next_tag <= next_tag + 1'b1;
    end
    if (act_wb_we) begin
      row_pointer <= row_pointer + 1'b1;
      rows_done <= rows_done + 1'b1;
      if (rows_done == row_count - 3'd1) begin
        writing <= 1'b0;
        written <= 1'b1;
      end
    end

    if (!command_valid || command_take) begin
      if (written) begin
        command_valid <= 1'b1;
        command_kind <= release_record ? MDK_CMD_RELEASE : MDK_CMD_WRITE;
        command_addr <= record_addr;
        command_beats <= row_count;
        command_row <= first_row;
        command_tag <= record_tag;
        command_ctx <= cmd_ctx;
        command_outcome <= cmd_outcome;
        written <= 1'b0;
      end else if (cpl_offer && started) begin
        command_valid <= 1'b1;
        command_kind <= MDK_CMD_CPL;
        command_tag <= cpl_commands;
        cpl_commands <= cpl_commands + 1'b1;
      end else begin
        command_valid <= 1'b0;
      end
    end
  end

  // a completion carries its number in every field, so the output shows which
  // one leaves and whether its fields came through whole
  assign ctx_cmd_valid = command_valid;
  assign ctx_cmd_kind = command_kind;
  assign ctx_cmd_addr = command_kind == MDK_CMD_CPL ? {20'd0, command_tag, 20'd0} : command_addr;
  assign ctx_cmd_beats = MDK_BEATS_W'(command_beats);
  assign ctx_cmd_row = command_row;
  assign ctx_cmd_ctx = command_kind == MDK_CMD_CPL ? {8'd0, command_tag} : {12'd0, command_ctx};
  assign ctx_cmd_outcome = command_outcome;
  assign ctx_cmd_records = MDK_RECS_W'(command_tag);
  assign ctx_cmd_bytes = MDK_CPL_BYTES_W'({command_tag, 5'd0});
  assign ctx_cmd_flags = '0;
  assign ctx_cmd_seq = command_kind == MDK_CMD_CPL ? '0 : MDK_SEQ_W'(command_tag);

  // ring writer
  // a ring write holds its fields until it is taken, and its data carries a
  // mark and the write's number in both halves. after the take the writer
  // keeps the taken write's fields and offers nothing while the manager
  // reports the beat busy
  logic [COUNT_W-1:0] ring_accepted = '0;
  logic [COUNT_W-1:0] ring_number;
  logic ring_waiting = 1'b0;
  logic held_ring = 1'b0;
  logic [1:0] held_slot = '0;
  logic [1:0] held_halves = '0;
  logic taken_ring = 1'b0;
  logic [1:0] taken_slot = '0;
  logic [1:0] taken_halves = '0;
  logic [MDK_ADDR_W-1:0] ring_base;
  logic ring_take;

  assign rng_wr_valid = ring_valid && started;
  assign rng_wr_ring = ring_select;
  assign ring_base = ring_select == 1'(MDK_RING_CPL) ? csr_cpl_base : csr_evt_base;
  assign rng_wr_addr = {ring_base[MDK_ADDR_W-1:5] + (MDK_ADDR_W - 5)'(ring_slot), 5'd0};
  assign rng_wr_strb = {{16{ring_halves[1]}}, {16{ring_halves[0]}}};
  always_comb begin
    rng_wr_data = '0;
    rng_wr_data[31:24] = RING_MARK;
    rng_wr_data[39:32] = ring_number;
    rng_wr_data[159:152] = RING_MARK;
    rng_wr_data[167:160] = ring_number;
  end
  assign ring_take = rng_wr_valid && axw_rwr_ready;
  assign ring_number = axw_ring_busy ? ring_accepted - 1'b1 : ring_accepted;

  always_ff @(posedge clk) begin
    ring_waiting <= rng_wr_valid && !axw_rwr_ready;
    held_ring <= ring_select;
    held_slot <= ring_slot;
    held_halves <= ring_halves;
    if (ring_take) ring_accepted <= ring_accepted + 1'b1;
    if (ring_take) begin
      taken_ring   <= ring_select;
      taken_slot   <= ring_slot;
      taken_halves <= ring_halves;
    end
  end

  always_comb begin
    assume (ring_halves != 2'b00);
    if (ring_waiting) assume (ring_valid && ring_select == held_ring && ring_slot == held_slot
        && ring_halves == held_halves);
    if (axw_ring_busy) assume (!ring_valid && ring_select == taken_ring && ring_slot == taken_slot
        && ring_halves == taken_halves);
  end

  // write addresses
  // bursts are numbered as their address is first offered, which is their
  // order on W and B. the kind of every outstanding burst is kept in a short
  // queue so that each response is counted against its kind
  logic aw_waiting = 1'b0;
  logic aw_new;
  logic [1:0] aw_kind;
  logic [COUNT_W-1:0] aw_offered = '0;
  logic [COUNT_W-1:0] aw_taken = '0;
  logic [1:0] kind_queue[ENTRIES+1];
  logic [3:0] kind_count = '0;
  logic [COUNT_W-1:0] responses = '0;
  logic [COUNT_W-1:0] record_responses = '0;
  logic [COUNT_W-1:0] ring_responses = '0;
  logic [3:0] cpl_ring_outstanding = '0;
  logic [3:0] outstanding;
  logic b_take;
  logic [1:0] b_kind;

  initial for (int index = 0; index <= ENTRIES; index++) kind_queue[index] = '0;

  assign aw_new = m_axi_awvalid && !aw_waiting;
  assign aw_kind = !m_axi_awaddr[47] ? KIND_RECORD : (m_axi_awaddr[46] ? KIND_EVT : KIND_CPL);
  assign outstanding = 4'(aw_offered - responses);
  assign b_take = m_axi_bvalid && m_axi_bready;
  assign b_kind = kind_queue[0];

  always_ff @(posedge clk) begin
    aw_waiting <= m_axi_awvalid && !m_axi_awready;
    if (m_axi_awvalid && m_axi_awready) aw_taken <= aw_taken + 1'b1;
    if (aw_new) aw_offered <= aw_offered + 1'b1;
    for (int index = 0; index <= ENTRIES; index++) begin
      if (b_take) begin
        if (index < ENTRIES) kind_queue[index] <= kind_queue[index+1];
        if (aw_new && index == int'(kind_count) - 1) kind_queue[index] <= aw_kind;
      end else if (aw_new && index == int'(kind_count)) begin
        kind_queue[index] <= aw_kind;
      end
    end
    kind_count <= kind_count + 4'(aw_new) - 4'(b_take);
    if (b_take) begin
      responses <= responses + 1'b1;
      if (b_kind == KIND_RECORD) record_responses <= record_responses + 1'b1;
      else ring_responses <= ring_responses + 1'b1;
    end
    cpl_ring_outstanding <= cpl_ring_outstanding
        + 4'(ring_take && rng_wr_ring == 1'(MDK_RING_CPL)) - 4'(b_take && b_kind == KIND_CPL);
  end

  // host memory
  // a response follows the last data beat of its burst and holds until taken
  logic [COUNT_W-1:0] w_bursts = '0;
  logic b_waiting = 1'b0;

  always_ff @(posedge clk) begin
    if (m_axi_wvalid && m_axi_wready && m_axi_wlast) w_bursts <= w_bursts + 1'b1;
    b_waiting <= m_axi_bvalid && !m_axi_bready;
  end

  always_comb begin
    if (!started) assume (!m_axi_bvalid);
    if (m_axi_bvalid) assume (responses != aw_taken && responses != w_bursts);
    if (b_waiting) assume (m_axi_bvalid);
    assume (m_axi_bresp == MDK_AXI_RESP_OKAY);
  end

  // commands taken
  logic [COUNT_W-1:0] records_committed = '0;
  logic [COUNT_W-1:0] bursts_committed = '0;
  logic [COUNT_W-1:0] cpl_taken = '0;
  logic cpl_watched = 1'b0;
  logic [COUNT_W-1:0] watch_owed = '0;
  logic record_response;
  logic split;

  assign record_response = b_take && b_kind == KIND_RECORD;

  assign split = int'(command_addr[11:5]) + int'(command_beats) > PAGE_BEATS;

  always_ff @(posedge clk) begin
    if (command_take) begin
      if (command_kind != MDK_CMD_CPL) commit_pointer <= commit_pointer + (ROW_W + 1)'(command_beats);
      if (command_kind == MDK_CMD_WRITE) begin
        records_committed <= records_committed + 1'b1;
        bursts_committed <= bursts_committed + (split ? 8'd2 : 8'd1);
      end
      if (command_kind == MDK_CMD_CPL) cpl_taken <= cpl_taken + 1'b1;
    end

    // the watched completion counts down the record responses that it still
    // waits for, which keeps the proof free of counter wrap
    if (command_take && command_kind == MDK_CMD_CPL && !cpl_watched && cpl_taken == watch_cpl) begin
      cpl_watched <= 1'b1;
      watch_owed  <= bursts_committed - record_responses - 8'(record_response);
    end else if (record_response && watch_owed != '0) begin
      watch_owed <= watch_owed - 1'b1;
    end
  end

  // a record committed right after a release
  logic release_taken = 1'b0;
  logic [COUNT_W-1:0] release_tag = '0;

  always_ff @(posedge clk) begin
    if (command_take && command_kind == MDK_CMD_RELEASE && !release_taken) begin
      release_taken <= 1'b1;
      release_tag <= records_committed;
    end
  end

  // W channel
  logic [COUNT_W-1:0] expect_tag = '0;
  logic [2:0] expect_beat = '0;
  logic [COUNT_W-1:0] ring_beats = '0;
  logic w_take;
  logic w_ring;
  logic [7:0] w_ring_tag;

  assign w_take = m_axi_wvalid && m_axi_wready;
  assign w_ring = (m_axi_wstrb[3] && m_axi_wdata[31:24] == RING_MARK)
      || (m_axi_wstrb[19] && m_axi_wdata[159:152] == RING_MARK);
  assign w_ring_tag = m_axi_wstrb[4] ? m_axi_wdata[39:32] : m_axi_wdata[167:160];

  always_ff @(posedge clk) begin
    if (w_take && !w_ring) begin
      if (m_axi_wdata[16]) begin
        expect_tag  <= expect_tag + 1'b1;
        expect_beat <= '0;
      end else begin
        expect_beat <= expect_beat + 1'b1;
      end
    end
    if (w_take && w_ring) ring_beats <= ring_beats + 1'b1;
  end

  // completions and ring write responses
  logic [COUNT_W-1:0] cpl_left = '0;
  logic [COUNT_W-1:0] ring_done = '0;
  logic watch_left = 1'b0;
  logic ring_watched = 1'b0;
  logic ring_checked = 1'b0;
  logic watch_ring_select = 1'b0;
  logic [7:0] cpl_wait = '0;
  logic [7:0] ring_wait = '0;
  logic cpl_due;

  assign cpl_due = cpl_watched && !watch_left && watch_owed == '0;

  always_ff @(posedge clk) begin
    if (axw_cpl_valid && cpl_ready) begin
      cpl_left <= cpl_left + 1'b1;
      if (cpl_watched && cpl_left == watch_cpl) watch_left <= 1'b1;
    end
    if (axw_rwr_done) ring_done <= ring_done + 1'b1;
    if (axw_rwr_done && ring_watched && ring_done == watch_ring) ring_checked <= 1'b1;
    if (ring_take && !ring_watched && ring_accepted == watch_ring) begin
      ring_watched <= 1'b1;
      watch_ring_select <= rng_wr_ring;
    end
    cpl_wait <= cpl_due && cpl_ready && evt_ready && !(axw_cpl_valid && cpl_left == watch_cpl) ?
        cpl_wait + 1'b1 : 8'd0;
    if (rng_wr_valid && rng_wr_ring == 1'(MDK_RING_CPL) && !axw_rwr_ready
        && int'(cpl_ring_outstanding) < RESERVE) begin
      if (m_axi_awready && m_axi_wready) ring_wait <= ring_wait + 1'b1;
    end else begin
      ring_wait <= '0;
    end
  end

  // properties
  // the data checks and the flow checks are proved in separate runs, so that
  // each run drops the logic that its checks do not see
`ifdef MDK_CHECK_DATA
  always_comb begin
    if (started) begin
      // records reach W in commit order, each beat once
      if (w_take && !w_ring) begin
        a_record_committed : assert (expect_tag != records_committed);
        a_record_order : assert (m_axi_wdata[7:0] == expect_tag);
        a_record_beat : assert (m_axi_wdata[15:8] == 8'(expect_beat));
        a_record_not_released : assert (m_axi_wdata[39:32] != RELEASE_MARK);
        a_record_strobes : assert (&m_axi_wstrb);
        a_record_last : assert (!m_axi_wdata[16] || m_axi_wlast);
      end

      // ring writes reach W in order, each once
      if (w_take && w_ring) begin
        a_ring_accepted : assert (ring_beats != ring_accepted);
        a_ring_order : assert (w_ring_tag == ring_beats);
      end

      // no parity or write error reaches a completion
      if (axw_cpl_valid) begin
        a_cpl_flags : assert (axw_cpl_flags == '0);
      end

      // idle means every committed record went out
      if (axw_idle) begin
        a_idle_sent : assert (expect_tag == records_committed && expect_beat == 3'd0
            && ring_beats == ring_accepted);
      end
    end
  end

  always_comb begin
    if (started) begin
      c_second_record : cover (w_take && !w_ring && m_axi_wdata[16] && expect_tag == 8'd1);
      c_after_release : cover (w_take && !w_ring && release_taken
          && m_axi_wdata[7:0] == release_tag);
      c_ring_between : cover (w_take && w_ring && expect_tag == 8'd1);
    end
  end
`else
  always_comb begin
    if (started) begin
      // rows are freed only behind the records that committed them
      a_rows_committed : assert (int'((ROW_W + 1)'(commit_pointer - axw_wb_rptr)) <= ROWS);

      // completions leave in order, whole and once
      if (axw_cpl_valid) begin
        a_cpl_taken : assert (cpl_left != cpl_taken);
        a_cpl_order : assert (axw_cpl_records == MDK_RECS_W'(cpl_left));
        a_cpl_fields : assert (axw_cpl_ctx == {8'd0, cpl_left}
            && axw_cpl_addr == {20'd0, cpl_left, 20'd0}
            && axw_cpl_bytes == MDK_CPL_BYTES_W'({cpl_left, 5'd0}));
      end

      // no completion before the response of its chunk's last burst
      if (axw_cpl_valid && cpl_left == watch_cpl && cpl_watched && !watch_left) begin
        a_cpl_after_response : assert (watch_owed == '0);
      end

      // a completion with every response leaves within CPL_BOUND
      a_cpl_progress : assert (int'(cpl_wait) <= CPL_BOUND);

      // ring write responses, in order and each once
      if (axw_rwr_done) begin
        a_ring_done_after_response : assert (ring_done != ring_responses
            || (b_take && b_kind != KIND_RECORD));
        a_ring_done_once : assert (ring_done != ring_accepted);
        a_ring_done_okay : assert (!axw_rwr_done_err);
        if (ring_watched && !ring_checked && ring_done == watch_ring) begin
          a_ring_done_ring : assert (axw_rwr_done_ring == watch_ring_select);
        end
      end

      // outstanding bursts and the completion-ring reserve
      a_bursts_bounded : assert (int'(outstanding) <= ENTRIES);
      if (aw_new && aw_kind != KIND_CPL) begin
        a_reserve_shared : assert (int'(outstanding) < ENTRIES - RESERVE);
      end
      if (aw_new) begin
        a_burst_room : assert (int'(outstanding) < ENTRIES);
      end
      a_cpl_ring_progress : assert (int'(ring_wait) <= RING_BOUND);

      // idle means nothing is owed
      if (axw_idle) begin
        a_idle_drained : assert (cpl_left == cpl_taken && ring_done == ring_accepted
            && responses == aw_offered && !m_axi_awvalid && !m_axi_wvalid);
      end
    end
  end
`endif

  // reachability
`ifndef MDK_CHECK_DATA
  always_comb begin
    if (started) begin
      c_split : cover (command_take && command_kind == MDK_CMD_WRITE && split);
      c_tracker_full : cover (int'(outstanding) == ENTRIES);
      c_reserve_used : cover (aw_new && aw_kind == KIND_CPL && int'(outstanding) >= ENTRIES
          - RESERVE);
      c_watched_waits : cover (cpl_watched && watch_owed >= 8'd2);
      c_watched_left : cover (watch_left);
      c_ring_done : cover (axw_rwr_done);
      c_ring_dones : cover (axw_rwr_done && ring_done >= 8'd1);
    end
  end
`endif

endmodule
