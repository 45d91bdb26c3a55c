module mdk_rng (
    clk,
    rst_n,
    csr_cpl_base,
    csr_cpl_log2,
    csr_cpl_cons,
    csr_cpl_restart,
    csr_evt_base,
    csr_evt_log2,
    csr_evt_cons,
    csr_evt_restart,
    csr_irq_enable,
    csr_irq_clear,
    csr_irq_count,
    csr_irq_timeout,
    csr_errlog_pending,
    ing_rec_malformed,
    axw_write_error,
    axw_read_error,
    axw_cpl_valid,
    rng_cpl_ready,
    axw_cpl_ctx,
    axw_cpl_addr,
    axw_cpl_records,
    axw_cpl_bytes,
    axw_cpl_flags,
    cnt_evt_valid,
    rng_cnt_evt_ready,
    cnt_evt_entry,
    ctx_evt_valid,
    rng_ctx_evt_ready,
    ctx_evt_entry,
    axw_evt_valid,
    rng_axw_evt_ready,
    axw_evt_entry,
    rng_wr_valid,
    axw_rwr_ready,
    rng_wr_ring,
    rng_wr_addr,
    rng_wr_data,
    rng_wr_strb,
    axw_rwr_done,
    axw_rwr_done_ring,
    axw_rwr_done_err,
    axw_ring_busy,
    rng_cpl_prod,
    rng_evt_prod,
    rng_irq_status,
    rng_idle,
    irq,
    rng_err_valid,
    rng_err_row
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_iface.vh"

  localparam integer CTX16_W = 16;
  localparam integer WORD_W = 32;
  localparam integer HALF_KEEP_W = MDK_KEEP_W / 2;
  localparam integer IDX_W = MDK_RING_IDX_W;
  localparam integer CHUNK_SHIFT = 12;
  localparam integer CHUNK_W = MDK_ADDR_W - CHUNK_SHIFT;
  localparam integer FLAGS_USED_W = 4;
  localparam integer CPL_W = MDK_CTX_W + CHUNK_W + MDK_RECS_W + MDK_CPL_BYTES_W + FLAGS_USED_W;
  localparam integer CPL_DEPTH = 16;
  localparam integer SLOT_W = 4;
  localparam integer EVT_DEPTH = 4;
  localparam integer EVT_SLOT_W = 2;
  localparam integer ENTRY_SHIFT = 4;
  localparam integer SOURCES = 3;
  localparam integer TURN_W = 2;
  localparam [TURN_W-1:0] TURN_CNT = 2'd0;
  localparam [TURN_W-1:0] TURN_CTX = 2'd1;
  localparam [TURN_W-1:0] TURN_AXW = 2'd2;
  localparam integer STORE_DEPTH = 32;
  localparam integer STORE_ADDR_W = 5;
  localparam integer EVT_LOW_W = MDK_EVT_ENTRY_PARITY;
  localparam integer EVT_TOP_W = 16;
  localparam integer EVT_KEPT_W = EVT_LOW_W + 2 * WORD_W + EVT_TOP_W;
  localparam integer ROW_DATA_W = EVT_KEPT_W;
  localparam integer CPL_SPARE = EVT_LOW_W;
  localparam integer CPL_BYTES_TOP = 3 * WORD_W + EVT_TOP_W;
  localparam integer BYTE_W = 8;
  localparam integer ROW_PAR_W = ROW_DATA_W / BYTE_W;
  localparam integer CHECK_LSB = ROW_DATA_W + ROW_PAR_W;
  localparam integer STORE_W = CHECK_LSB + BYTE_W + 1;
  localparam integer COALESCE_W = 17;
  localparam integer TIMER_W = 16;
  localparam integer RINGS = 2;

  input wire clk;
  input wire rst_n;

  // ring geometry
  input wire [MDK_ADDR_W-1:0] csr_cpl_base;
  input wire [MDK_RING_LOG2_W-1:0] csr_cpl_log2;
  input wire [IDX_W-1:0] csr_cpl_cons;
  input wire csr_cpl_restart;
  input wire [MDK_ADDR_W-1:0] csr_evt_base;
  input wire [MDK_RING_LOG2_W-1:0] csr_evt_log2;
  input wire [IDX_W-1:0] csr_evt_cons;
  input wire csr_evt_restart;

  // interrupt control and causes
  input wire [MDK_IRQ_W-1:0] csr_irq_enable;
  input wire [MDK_IRQ_W-1:0] csr_irq_clear;
  input wire [15:0] csr_irq_count;
  input wire [TIMER_W-1:0] csr_irq_timeout;
  input wire csr_errlog_pending;
  input wire ing_rec_malformed;
  input wire axw_write_error;
  input wire axw_read_error;

  // completions
  input wire axw_cpl_valid;
  output wire rng_cpl_ready;
  // high context bits, low address bits and high flags are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CTX16_W-1:0] axw_cpl_ctx;
  input wire [MDK_ADDR_W-1:0] axw_cpl_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MDK_RECS_W-1:0] axw_cpl_records;
  input wire [MDK_CPL_BYTES_W-1:0] axw_cpl_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MDK_CPL_FLAG_W-1:0] axw_cpl_flags;
  /* verilator lint_on UNUSEDSIGNAL */

  // events
  input wire cnt_evt_valid;
  output wire rng_cnt_evt_ready;
  input wire [MDK_RING_ENTRY_W-1:0] cnt_evt_entry;
  input wire ctx_evt_valid;
  output wire rng_ctx_evt_ready;
  input wire [MDK_RING_ENTRY_W-1:0] ctx_evt_entry;
  input wire axw_evt_valid;
  output wire rng_axw_evt_ready;
  input wire [MDK_RING_ENTRY_W-1:0] axw_evt_entry;

  // ring writes
  output reg rng_wr_valid;
  input wire axw_rwr_ready;
  output reg rng_wr_ring;
  output wire [MDK_ADDR_W-1:0] rng_wr_addr;
  output reg [MDK_DATA_W-1:0] rng_wr_data;
  output wire [MDK_KEEP_W-1:0] rng_wr_strb;
  input wire axw_rwr_done;
  input wire axw_rwr_done_ring;
  input wire axw_rwr_done_err;
  input wire axw_ring_busy;

  // status
  output wire [IDX_W-1:0] rng_cpl_prod;
  output wire [IDX_W-1:0] rng_evt_prod;
  output reg [MDK_IRQ_W-1:0] rng_irq_status;
  output wire rng_idle;
  output reg irq;

  // error report, logged with source 16 and sequence 0
  output reg rng_err_valid;
  output reg [STORE_ADDR_W-1:0] rng_err_row;

  reg                            rng_up;

  // completion stage
  reg                            stage_full;
  wire                           stage_load;
  wire    [           CPL_W-1:0] stage_fields;

  // completion queue
  wire                           cpl_full;
  wire    [           CPL_W-1:0] cpl_push_data;
  wire    [          SLOT_W-1:0] cpl_push_slot;
  wire                           cpl_candidate;
  wire    [          SLOT_W-1:0] cpl_candidate_slot;
  wire    [          SLOT_W-1:0] cpl_candidate_next;
  wire    [           IDX_W-1:0] cpl_candidate_index;
  wire                           cpl_candidate_pair;
  wire    [                 1:0] cpl_written;
  // completions are never tagged
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           cpl_tag_waiting;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                           cpl_idle;

  // event queue
  wire                           evt_full;
  wire                           evt_room;
  wire                           evt_push;
  reg     [MDK_RING_ENTRY_W-1:0] evt_push_entry;
  wire    [      EVT_SLOT_W-1:0] evt_push_slot;
  wire                           evt_candidate;
  wire    [      EVT_SLOT_W-1:0] evt_candidate_slot;
  wire    [      EVT_SLOT_W-1:0] evt_candidate_next;
  wire    [           IDX_W-1:0] evt_candidate_index;
  wire                           evt_candidate_pair;
  wire    [                 1:0] evt_written;
  wire                           evt_tag_waiting;
  wire                           evt_idle;

  // event sources, round robin on a registered turn
  wire    [         SOURCES-1:0] src_valid;
  wire    [         SOURCES-1:0] src_at_turn;
  wire    [         SOURCES-1:0] src_ready;
  wire    [         SOURCES-1:0] src_want;
  reg     [          TURN_W-1:0] src_turn;
  reg     [          TURN_W-1:0] turn_next;
  wire                           turn_hold;

  // entry store
  wire                           store_wen;
  wire    [    STORE_ADDR_W-1:0] store_waddr;
  wire    [      ROW_DATA_W-1:0] store_wrow;
  wire    [         STORE_W-1:0] store_wdata;
  wire                           store_ren;
  wire    [    STORE_ADDR_W-1:0] store_raddr;
  wire    [    STORE_ADDR_W-1:0] pick_row;
  wire    [    STORE_ADDR_W-1:0] pick_next_row;
  wire    [    STORE_ADDR_W-1:0] fetch_row;
  wire    [         STORE_W-1:0] store_rdata;
  wire    [          BYTE_W-1:0] store_wcheck;
  wire    [      ROW_DATA_W-1:0] row_raw;
  reg     [         ROW_PAR_W:0] row_byte_perr;
  wire    [      ROW_DATA_W-1:0] row_data;
  wire                           row_perr;
  wire                           row_flag;
  wire    [      ROW_DATA_W-1:0] first_data;
  wire                           first_flag;
  reg                            check_valid;
  reg     [    STORE_ADDR_W-1:0] check_row;

  // write under way
  wire    [          SLOT_W-1:0] wr_slot;
  reg                            wr_pair;
  reg                            wr_fetch;
  wire                           wr_load;
  wire    [      MDK_ADDR_W-1:0] wr_entry_addr;
  wire    [          SLOT_W-1:0] pick_slot;
  wire    [      MDK_ADDR_W-1:0] pick_addr;
  reg                            prefer_evt;
  wire                           pick_cpl;
  wire                           pick_evt;
  wire                           pick_pair;
  wire                           wr_fire;
  wire                           wr_phase;
  wire    [      MDK_ADDR_W-1:0] pick_base;
  wire    [ MDK_RING_LOG2_W-1:0] pick_log2;
  wire    [           IDX_W-1:0] pick_index;
  wire                           pick_phase;
  wire    [MDK_RING_ENTRY_W-1:0] entry_first;
  wire    [MDK_RING_ENTRY_W-1:0] entry_last;

  // interrupt
  reg     [      COALESCE_W-1:0] coalesce_count      [0:RINGS-1];
  reg     [         TIMER_W-1:0] coalesce_timer      [0:RINGS-1];
  reg     [           RINGS-1:0] coalesce_fire;
  reg     [      COALESCE_W-1:0] coalesce_sum        [0:RINGS-1];
  reg     [         TIMER_W-1:0] timer_plus          [0:RINGS-1];
  reg     [           RINGS-1:0] timer_carry;
  wire    [                 1:0] ring_written        [0:RINGS-1];
  reg     [       MDK_IRQ_W-1:0] status_set;
  integer                        row_byte;
  integer                        sum_ring;
  integer                        count_ring;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rng_up <= 1'b0;
    else rng_up <= 1'b1;
  end

  // completion stage
  // an accepted completion waits one cycle in the stage and enters the store
  // in the next, when no event is taken. every ready output then comes from
  // flops, and the store needs one write port
  assign rng_cpl_ready = rng_up && !stage_full && !cpl_full;
  assign stage_load = axw_cpl_valid && rng_cpl_ready;
  assign cpl_push_data = {
    axw_cpl_ctx[MDK_CTX_W-1:0],
    axw_cpl_addr[MDK_ADDR_W-1:CHUNK_SHIFT],
    axw_cpl_records,
    axw_cpl_bytes,
    axw_cpl_flags[FLAGS_USED_W-1:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_full <= 1'b0;
    else stage_full <= stage_load;
  end

  mdk_greg #(
      .WIDTH(CPL_W),
      .RESET(0)
  ) u_stage (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(stage_load),
      .reg_d (cpl_push_data),
      .reg_q (stage_fields)
  );

  mdk_rng_queue #(
      .DEPTH (CPL_DEPTH),
      .SLOT_W(SLOT_W)
  ) u_cpl_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .q_push       (stage_full),
      .q_push_tag   (1'b0),
      .q_push_slot  (cpl_push_slot),
      .q_full       (cpl_full),
      .csr_log2     (csr_cpl_log2),
      .csr_cons     (csr_cpl_cons),
      .csr_restart  (csr_cpl_restart),
      .base_aligned (!csr_cpl_base[ENTRY_SHIFT]),
      .q_cand       (cpl_candidate),
      .q_cand_slot  (cpl_candidate_slot),
      .q_cand_next  (cpl_candidate_next),
      .q_cand_index (cpl_candidate_index),
      .q_cand_pair  (cpl_candidate_pair),
      .q_take       (wr_fire && rng_wr_ring == MDK_RING_CPL[0]),
      .q_take_slot  (wr_slot),
      .q_take_pair  (wr_pair),
      .q_done       (axw_rwr_done && axw_rwr_done_ring == MDK_RING_CPL[0]),
      .q_done_err   (axw_rwr_done_err),
      .q_prod       (rng_cpl_prod),
      .q_written    (cpl_written),
      .q_tag_waiting(cpl_tag_waiting),
      .q_idle       (cpl_idle)
  );

  // events
  assign src_valid = {axw_evt_valid, ctx_evt_valid, cnt_evt_valid};
  assign evt_room = rng_up && !evt_full && !stage_full;

  assign src_at_turn = {src_turn == TURN_AXW, src_turn == TURN_CTX, src_turn == TURN_CNT};
  assign src_ready = {SOURCES{evt_room}} & src_at_turn;
  assign rng_cnt_evt_ready = src_ready[0];
  assign rng_ctx_evt_ready = src_ready[1];
  assign rng_axw_evt_ready = src_ready[2];
  assign evt_push = |(src_valid & src_ready);

  // round robin turn
  // a source that waits for room keeps the turn, so the first free cycle is
  // not lost
  assign src_want = src_valid & ~src_ready;
  assign turn_hold = !evt_room && |(src_valid & src_at_turn);

  always @(*) begin
    turn_next = src_turn;
    case (src_turn)
      TURN_CNT: begin
        if (src_want[1]) turn_next = TURN_CTX;
        else if (src_want[2]) turn_next = TURN_AXW;
        else if (src_want[0]) turn_next = TURN_CNT;
      end
      TURN_CTX: begin
        if (src_want[2]) turn_next = TURN_AXW;
        else if (src_want[0]) turn_next = TURN_CNT;
        else if (src_want[1]) turn_next = TURN_CTX;
      end
      default: begin
        if (src_want[0]) turn_next = TURN_CNT;
        else if (src_want[1]) turn_next = TURN_CTX;
        else if (src_want[2]) turn_next = TURN_AXW;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) src_turn <= TURN_CNT;
    else if (!turn_hold) src_turn <= turn_next;
  end

  always @(*) begin
    case (src_turn)
      TURN_AXW: evt_push_entry = axw_evt_entry;
      TURN_CTX: evt_push_entry = ctx_evt_entry;
      default:  evt_push_entry = cnt_evt_entry;
    endcase
  end

  // event queue
  // write-error events from the manager are tagged, because they must reach
  // the ring ahead of any completion that the manager releases after them
  mdk_rng_queue #(
      .DEPTH (EVT_DEPTH),
      .SLOT_W(EVT_SLOT_W)
  ) u_evt_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .q_push       (evt_push),
      .q_push_tag   (src_turn == TURN_AXW),
      .q_push_slot  (evt_push_slot),
      .q_full       (evt_full),
      .csr_log2     (csr_evt_log2),
      .csr_cons     (csr_evt_cons),
      .csr_restart  (csr_evt_restart),
      .base_aligned (!csr_evt_base[ENTRY_SHIFT]),
      .q_cand       (evt_candidate),
      .q_cand_slot  (evt_candidate_slot),
      .q_cand_next  (evt_candidate_next),
      .q_cand_index (evt_candidate_index),
      .q_cand_pair  (evt_candidate_pair),
      .q_take       (wr_fire && rng_wr_ring == MDK_RING_EVT[0]),
      .q_take_slot  (wr_slot[EVT_SLOT_W-1:0]),
      .q_take_pair  (wr_pair),
      .q_done       (axw_rwr_done && axw_rwr_done_ring == MDK_RING_EVT[0]),
      .q_done_err   (axw_rwr_done_err),
      .q_prod       (rng_evt_prod),
      .q_written    (evt_written),
      .q_tag_waiting(evt_tag_waiting),
      .q_idle       (evt_idle)
  );

  // entry store
  // completions take rows 0 to 15 and events rows 16 to 19, without the bits
  // that no entry can set. above the data byte parity is a check byte, the XOR
  // of the data bytes, with its own parity. a row is written only while its
  // slot is free and read only while it waits, so no read meets a write of its
  // row
  assign store_wen    = stage_full || evt_push;
  assign store_waddr  = stage_full ? {1'b0, cpl_push_slot} : {3'b100, evt_push_slot};
  assign store_wrow   = stage_full ? cpl_kept(stage_fields) : event_kept(evt_push_entry);
  assign store_wcheck = row_check(store_wrow);
  assign store_wdata  = {~^store_wcheck, store_wcheck, row_parity(store_wrow), store_wrow};

  // event sources leave bits 31:24 of word 0 and 31:16 of word 3 clear
  /* verilator lint_off UNUSEDSIGNAL */
  function [ROW_DATA_W-1:0] event_kept(input [MDK_RING_ENTRY_W-1:0] entry);
    begin
      event_kept = {entry[3*WORD_W+:EVT_TOP_W], entry[WORD_W+:2*WORD_W], entry[EVT_LOW_W-1:0]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a completion uses the event layout. the top bit of its byte count does not
  // fit and takes the place of address bit 0, which no chunk sets
  function [ROW_DATA_W-1:0] cpl_kept(input [CPL_W-1:0] fields);
    reg [MDK_RING_ENTRY_W-1:0] entry;
    begin
      entry = cpl_entry(fields, 1'b0);
      cpl_kept = event_kept(entry);
      cpl_kept[CPL_SPARE] = entry[CPL_BYTES_TOP];
    end
  endfunction

  function [ROW_PAR_W-1:0] row_parity(input [ROW_DATA_W-1:0] data);
    integer byte_index;
    begin
      row_parity = {ROW_PAR_W{1'b1}};
      for (byte_index = 0; byte_index < ROW_PAR_W; byte_index = byte_index + 1) begin
        row_parity[byte_index] = ~^data[BYTE_W*byte_index+:BYTE_W];
      end
    end
  endfunction

  function [BYTE_W-1:0] row_check(input [ROW_DATA_W-1:0] data);
    integer byte_index;
    begin
      row_check = {BYTE_W{1'b0}};
      for (byte_index = 0; byte_index < ROW_PAR_W; byte_index = byte_index + 1) begin
        row_check = row_check ^ data[BYTE_W*byte_index+:BYTE_W];
      end
    end
  endfunction

  // store read
  assign pick_row = pick_cpl ? {1'b0, cpl_candidate_slot} : {3'b100, evt_candidate_slot};
  assign store_ren = wr_fetch || (wr_load && (pick_cpl || pick_evt));
  // the second entry of a pair is in the next slot of its queue. a set-up
  // restarts the ring index but not the queue, so a pair can start in an odd
  // slot
  assign pick_next_row = pick_cpl ? {1'b0, cpl_candidate_next} : {3'b100, evt_candidate_next};
  assign store_raddr = wr_fetch ? fetch_row : pick_row;

  mdk_ram_1r1w #(
      .WIDTH (STORE_W),
      .DEPTH (STORE_DEPTH),
      .ADDR_W(STORE_ADDR_W),
      .MACRO ("fakeregfile_64x64")
  ) u_store (
      .clk      (clk),
      .ram_wen  (store_wen),
      .ram_waddr(store_waddr),
      .ram_wdata(store_wdata),
      .ram_ren  (store_ren),
      .ram_raddr(store_raddr),
      .ram_rdata(store_rdata)
  );

  // row check
  // a failed data byte is restored as its XOR with the syndrome. one failed
  // byte, data or check, leaves the entry correct and unflagged, and two or
  // more set its parity flag
  assign row_raw = store_rdata[ROW_DATA_W-1:0];

  always @(*) begin
    for (row_byte = 0; row_byte < ROW_PAR_W; row_byte = row_byte + 1) begin
      row_byte_perr[row_byte] = ~^{store_rdata[ROW_DATA_W+row_byte], row_raw[BYTE_W*row_byte+:BYTE_W]};
    end
    row_byte_perr[ROW_PAR_W] = ~^store_rdata[CHECK_LSB+:BYTE_W+1];
  end

  // restore and two or more failures
  // the row data is not muxed on the flag, because the path from the store
  // to the write data port has no room for it
  mdk_byte_restore #(
      .BYTES(ROW_PAR_W)
  ) u_restore (
      .restore_raw     (row_raw),
      .restore_fail    (row_byte_perr),
      .restore_check   (store_rdata[CHECK_LSB+:BYTE_W]),
      .restore_data    (row_data),
      .restore_multiple(row_flag)
  );

  assign row_perr = |row_byte_perr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_valid <= 1'b0;
    else check_valid <= store_ren;
  end

  always @(posedge clk) begin
    check_row <= store_raddr;
  end

  // error report
  // a retried write reads its row again, so a failed row is reported again
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rng_err_valid <= 1'b0;
    else rng_err_valid <= check_valid && row_perr;
  end

  always @(posedge clk) begin
    rng_err_row <= check_row;
  end

  // first entry of a pair
  mdk_greg #(
      .WIDTH(ROW_DATA_W + 1),
      .RESET(0)
  ) u_first (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(wr_fetch),
      .reg_d ({row_flag, row_data}),
      .reg_q ({first_flag, first_data})
  );

  // next write
  assign pick_cpl = cpl_candidate && !evt_tag_waiting && (!prefer_evt || !evt_candidate);
  assign pick_evt = evt_candidate && !pick_cpl;
  assign pick_pair = pick_cpl ? cpl_candidate_pair : evt_candidate_pair;
  // a ring set-up clears its producer index at the end of the restart cycle,
  // while the new base and size are already in place, so nothing is picked in
  // that cycle. the block is quiescent then, so no entry of the ring has been
  // picked before it either
  assign wr_load = !rng_wr_valid && !axw_ring_busy && !wr_fetch && !csr_cpl_restart &&
      !csr_evt_restart;
  assign wr_fire = rng_wr_valid && axw_rwr_ready;

  assign pick_base = pick_cpl ? csr_cpl_base : csr_evt_base;
  assign pick_log2 = pick_cpl ? csr_cpl_log2 : csr_evt_log2;
  assign pick_index = pick_cpl ? cpl_candidate_index : evt_candidate_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_wr_valid <= 1'b0;
      rng_wr_ring  <= 1'b0;
      wr_pair      <= 1'b0;
      wr_fetch     <= 1'b0;
      prefer_evt   <= 1'b0;
    end else if (wr_load) begin
      if (pick_cpl || pick_evt) begin
        rng_wr_valid <= !pick_pair;
        wr_fetch     <= pick_pair;
        prefer_evt   <= pick_cpl;
        rng_wr_ring  <= pick_cpl ? MDK_RING_CPL[0] : MDK_RING_EVT[0];
        wr_pair      <= pick_pair;
      end
    end else if (wr_fetch) begin
      wr_fetch     <= 1'b0;
      rng_wr_valid <= 1'b1;
    end else if (axw_rwr_ready) begin
      rng_wr_valid <= 1'b0;
    end
  end

  // write slot, phase and address
  // these load only with a new pick, because the manager reads the data of a
  // granted beat from here until that beat reaches W
  assign pick_slot = pick_cpl ? cpl_candidate_slot
      : {{(SLOT_W - EVT_SLOT_W) {1'b0}}, evt_candidate_slot};
  assign pick_addr = pick_base + {{(MDK_ADDR_W - IDX_W - ENTRY_SHIFT) {1'b0}},
      pick_index & ring_mask(
      pick_log2
  ), {ENTRY_SHIFT{1'b0}}};

  assign pick_phase = ~pick_index[pick_log2];

  mdk_greg #(
      .WIDTH(STORE_ADDR_W + SLOT_W + 1 + MDK_ADDR_W),
      .RESET(0)
  ) u_wr_fields (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(wr_load && (pick_cpl || pick_evt)),
      .reg_d ({pick_next_row, pick_slot, pick_phase, pick_addr}),
      .reg_q ({fetch_row, wr_slot, wr_phase, wr_entry_addr})
  );

  function [IDX_W-1:0] ring_mask(input [MDK_RING_LOG2_W-1:0] log2);
    begin
      ring_mask = ~({IDX_W{1'b1}} << log2);
    end
  endfunction

  // entry formatting
  assign entry_first = ring_entry(rng_wr_ring, first_data, wr_phase, first_flag);
  assign entry_last  = ring_entry(rng_wr_ring, row_data, wr_phase, row_flag);

  function [MDK_RING_ENTRY_W-1:0] ring_entry(input ring, input [ROW_DATA_W-1:0] data, input phase,
                                             input flag);
    reg [EVT_TOP_W-1:0] top;
    reg [ 2*WORD_W-1:0] middle;
    reg [EVT_LOW_W-1:0] low;
    begin
      {top, middle, low} = data;
      ring_entry = {
        {(WORD_W - EVT_TOP_W) {1'b0}},
        top,
        middle,
        phase,
        {(MDK_RING_PHASE - EVT_LOW_W) {1'b0}},
        low
      };
      if (ring == MDK_RING_CPL[0]) begin
        ring_entry[WORD_W] = 1'b0;
        ring_entry[CPL_BYTES_TOP] = data[CPL_SPARE];
        ring_entry[CTX16_W+MDK_CPLF_ENTRY_PARITY] = flag;
      end else begin
        ring_entry[MDK_EVT_ENTRY_PARITY] = flag;
      end
    end
  endfunction

  // write data
  // a single entry is placed in both halves and the strobes select one, so no
  // gating is needed on 128 data bits
  always @(*) begin
    rng_wr_data = {entry_last, wr_pair ? entry_first : entry_last};
  end

  function [MDK_RING_ENTRY_W-1:0] cpl_entry(input [CPL_W-1:0] fields, input phase);
    reg [MDK_CTX_W-1:0] ctx_used;
    reg [CHUNK_W-1:0] chunk;
    reg [MDK_RECS_W-1:0] records;
    reg [MDK_CPL_BYTES_W-1:0] bytes;
    reg [FLAGS_USED_W-1:0] flags_used;
    reg [CTX16_W-1:0] ctx;
    reg [MDK_ADDR_W-1:0] addr;
    reg [MDK_CPL_FLAG_W-1:0] flags;
    begin
      {ctx_used, chunk, records, bytes, flags_used} = fields;
      ctx = {{(CTX16_W - MDK_CTX_W) {1'b0}}, ctx_used};
      addr = {chunk, {CHUNK_SHIFT{1'b0}}};
      flags = {{(MDK_CPL_FLAG_W - FLAGS_USED_W) {1'b0}}, flags_used};
      cpl_entry = {
        {(WORD_W - MDK_CPL_BYTES_W) {1'b0}},
        bytes,
        {(WORD_W / 2 - MDK_RECS_W) {1'b0}},
        records,
        addr[MDK_ADDR_W-1:WORD_W],
        addr[WORD_W-1:0],
        phase,
        {(WORD_W - 1 - MDK_CPL_FLAG_W - CTX16_W) {1'b0}},
        flags,
        ctx
      };
    end
  endfunction

  // address and strobes
  assign rng_wr_addr = {wr_entry_addr[MDK_ADDR_W-1:ENTRY_SHIFT+1], {(ENTRY_SHIFT + 1) {1'b0}}};
  assign rng_wr_strb = wr_pair ? {MDK_KEEP_W{1'b1}}
      : (wr_entry_addr[ENTRY_SHIFT] ? {{HALF_KEEP_W{1'b1}}, {HALF_KEEP_W{1'b0}}}
                                     : {{HALF_KEEP_W{1'b0}}, {HALF_KEEP_W{1'b1}}});

  // coalescing by count and timeout
  // a count of 0 acts as 1 without a special case, because a cycle that writes
  // an entry always reaches a sum of 1 or more. the timer carry marks a
  // saturated timer
  assign ring_written[MDK_RING_CPL] = cpl_written;
  assign ring_written[MDK_RING_EVT] = evt_written;

  always @(*) begin
    for (sum_ring = 0; sum_ring < RINGS; sum_ring = sum_ring + 1) begin
      coalesce_sum[sum_ring] = coalesce_count[sum_ring]
          + {{(COALESCE_W - 2) {1'b0}}, ring_written[sum_ring]};
      {timer_carry[sum_ring], timer_plus[sum_ring]} = {1'b0, coalesce_timer[sum_ring]} + 1'b1;
      coalesce_fire[sum_ring] = (ring_written[sum_ring] != 2'd0 &&
          coalesce_sum[sum_ring] >= {1'b0, csr_irq_count})
          || (coalesce_count[sum_ring] != {COALESCE_W{1'b0}} && csr_irq_timeout != {TIMER_W{1'b0}}
              && timer_plus[sum_ring] >= csr_irq_timeout);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (count_ring = 0; count_ring < RINGS; count_ring = count_ring + 1) begin
        coalesce_count[count_ring] <= {COALESCE_W{1'b0}};
        coalesce_timer[count_ring] <= {TIMER_W{1'b0}};
      end
    end else begin
      for (count_ring = 0; count_ring < RINGS; count_ring = count_ring + 1) begin
        if (coalesce_fire[count_ring]) begin
          coalesce_count[count_ring] <= {COALESCE_W{1'b0}};
          coalesce_timer[count_ring] <= {TIMER_W{1'b0}};
        end else begin
          coalesce_count[count_ring] <= coalesce_sum[count_ring];
          if (coalesce_count[count_ring] != {COALESCE_W{1'b0}} && !timer_carry[count_ring]) begin
            coalesce_timer[count_ring] <= timer_plus[count_ring];
          end
        end
      end
    end
  end

  // status and interrupt
  always @(*) begin
    status_set                      = {MDK_IRQ_W{1'b0}};
    status_set[MDK_IRQ_CPL]         = coalesce_fire[MDK_RING_CPL];
    status_set[MDK_IRQ_EVT]         = coalesce_fire[MDK_RING_EVT];
    status_set[MDK_IRQ_ERRLOG]      = csr_errlog_pending;
    status_set[MDK_IRQ_WRITE_ERROR] = axw_write_error;
    status_set[MDK_IRQ_READ_ERROR]  = axw_read_error;
    status_set[MDK_IRQ_MALFORMED]   = ing_rec_malformed;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_irq_status <= {MDK_IRQ_W{1'b0}};
      irq            <= 1'b0;
    end else begin
      rng_irq_status <= (rng_irq_status & ~csr_irq_clear) | status_set;
      irq            <= |(rng_irq_status & csr_irq_enable);
    end
  end

  assign rng_idle = cpl_idle && evt_idle && !stage_full && !wr_fetch && !rng_wr_valid;

endmodule
