module mdk_ctx_prefetch (
    clk,
    rst_n,
    csr_run,
    csr_chunk_size,
    csr_free_base,
    csr_free_log2,
    csr_free_prod,
    csr_cmd_resume,
    prefetch_need,
    prefetch_stop,
    prefetch_scrub_tick,
    ctx_rd_valid,
    axw_rd_ready,
    ctx_rd_addr,
    ctx_rd_len,
    axw_rdat_valid,
    axw_rdat_data,
    axw_rdat_last,
    axw_rdat_err,
    prefetch_head_valid,
    prefetch_head_base,
    prefetch_head_parity,
    prefetch_head_pop,
    prefetch_event_valid,
    prefetch_event_ready,
    prefetch_event_entry,
    prefetch_error_valid,
    prefetch_error_taken,
    prefetch_error_source,
    prefetch_error_index,
    ctx_free_cons,
    ctx_pf_stopped,
    prefetch_empty,
    prefetch_reads_idle
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"
  `include "mdk_iface.vh"

  localparam integer BANKS = 4;
  localparam integer BANK_DEPTH = MDK_PF_ENTRIES / BANKS;
  localparam integer BANK_ADDR_W = MDK_PF_W - 2;
  localparam integer ROW_W = MDK_FREE_ENTRY_W;
  localparam integer BASE_PARITY_W = (MDK_CHUNK_BASE_W + 7) / 8;
  localparam integer PTR_W = MDK_PF_W + 1;
  localparam integer COUNT_W = MDK_PF_W + 2;
  localparam integer DESCRIPTOR_DEPTH = 16;
  localparam integer DESCRIPTOR_COUNT_W = 5;
  localparam integer LANE_W = 2;
  localparam integer TAKE_W = 3;
  localparam integer WORD_W = 32;
  localparam integer CHUNK_LSB = 12;
  localparam integer PARITY_LSB = CHUNK_LSB - BASE_PARITY_W;

  input wire clk;
  input wire rst_n;

  // configuration
  input wire csr_run;
  input wire [MDK_CHUNK_SIZE_W-1:0] csr_chunk_size;
  // free ring entries are 8 bytes, so the ring base has its low three bits clear
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MDK_ADDR_W-1:0] csr_free_base;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MDK_RING_LOG2_W-1:0] csr_free_log2;
  input wire [MDK_RING_IDX_W-1:0] csr_free_prod;
  input wire csr_cmd_resume;
  input wire prefetch_need;
  input wire prefetch_stop;
  input wire prefetch_scrub_tick;

  // free ring reads
  output wire ctx_rd_valid;
  input wire axw_rd_ready;
  output wire [MDK_ADDR_W-1:0] ctx_rd_addr;
  output wire [7:0] ctx_rd_len;
  input wire axw_rdat_valid;
  input wire [MDK_DATA_W-1:0] axw_rdat_data;
  input wire axw_rdat_last;
  input wire axw_rdat_err;

  // chunk at the head
  output reg prefetch_head_valid;
  output wire [MDK_CHUNK_BASE_W-1:0] prefetch_head_base;
  output wire [BASE_PARITY_W-1:0] prefetch_head_parity;
  input wire prefetch_head_pop;

  // events and errors
  output reg prefetch_event_valid;
  input wire prefetch_event_ready;
  output wire [MDK_RING_ENTRY_W-1:0] prefetch_event_entry;
  output reg prefetch_error_valid;
  input wire prefetch_error_taken;
  output wire [MDK_ERR_SRC_W-1:0] prefetch_error_source;
  output wire [MDK_ERR_INDEX_W-1:0] prefetch_error_index;

  // status
  output reg [MDK_RING_IDX_W-1:0] ctx_free_cons;
  output reg ctx_pf_stopped;
  output wire prefetch_empty;
  output wire prefetch_reads_idle;

  // chunk base byte parity
  function [BASE_PARITY_W-1:0] base_parity(input [MDK_CHUNK_BASE_W-1:0] base);
    integer byte_index;
    integer bit_index;
    begin
      base_parity = {BASE_PARITY_W{1'b1}};
      for (byte_index = 0; byte_index < BASE_PARITY_W; byte_index = byte_index + 1) begin
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          if (byte_index * 8 + bit_index < MDK_CHUNK_BASE_W) begin
            base_parity[byte_index] = base_parity[byte_index] ^ base[byte_index*8+bit_index];
          end
        end
      end
    end
  endfunction

  // ring geometry and requests
  wire [    MDK_RING_IDX_W-1:0] prefetch_mask;
  wire                          prefetch_small;
  // read only by the bound checker and the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           COUNT_W-1:0] prefetch_capacity;
  wire [           COUNT_W-1:0] prefetch_inflight;
  wire [                   1:0] prefetch_issue_state;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                          prefetch_drain_end;
  reg                           prefetch_draining;
  wire [            LANE_W-1:0] prefetch_request_last;
  wire                          prefetch_request_done;

  // outstanding requests
  wire                          prefetch_descriptor_push;
  wire                          prefetch_descriptor_pop;
  wire [            LANE_W-1:0] prefetch_descriptor_last;
  wire                          prefetch_descriptor_full;
  wire                          prefetch_descriptor_empty;
  // the request queue's fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DESCRIPTOR_COUNT_W-1:0] prefetch_descriptor_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // arriving beats
  reg                           prefetch_first_beat;
  wire [            LANE_W-1:0] prefetch_start_lane;
  wire [            LANE_W-1:0] prefetch_first_lane;
  wire [            LANE_W-1:0] prefetch_last_lane_now;
  wire [            TAKE_W-1:0] prefetch_take;
  wire                          prefetch_beat_use;
  wire [             BANKS-1:0] prefetch_lane_bad;
  wire [           ROW_W*4-1:0] prefetch_lane_row;
  wire [                   3:0] prefetch_align_mask;

  // storage
  wire [             PTR_W-1:0] prefetch_write_ptr;
  wire [             PTR_W-1:0] prefetch_read_ptr;
  wire [             PTR_W-1:0] prefetch_ram_count;
  wire [            LANE_W-1:0] prefetch_read_bank_now;
  wire [       BANK_ADDR_W-1:0] prefetch_head_row_addr;
  wire [       BANK_ADDR_W-1:0] prefetch_read_row_addr;
  wire [             BANKS-1:0] prefetch_bank_write_enable;
  wire [     BANK_ADDR_W*4-1:0] prefetch_bank_write_addr;
  wire [           ROW_W*4-1:0] prefetch_bank_write_data;
  wire [             BANKS-1:0] prefetch_bank_read_enable;
  wire [           ROW_W*4-1:0] prefetch_bank_read_data;

  // bad-entry marks
  wire                          prefetch_head_blocked;
  wire                          prefetch_scrub_blocked;
  wire                          prefetch_mark_bit;
  wire                          prefetch_mark_parity_error;

  // head stage
  wire                          prefetch_read_issue;
  reg                           prefetch_read_pending;
  wire [            LANE_W-1:0] prefetch_read_bank;
  wire                          prefetch_read_bad;
  wire                          prefetch_pending_bad;
  wire [          MDK_PF_W-1:0] prefetch_read_position;
  wire [    MDK_RING_IDX_W-1:0] prefetch_read_ring;
  wire [    MDK_RING_IDX_W-1:0] prefetch_out_idx;
  wire [             ROW_W-1:0] prefetch_read_row;
  reg                           prefetch_read_fresh;
  wire [             ROW_W-1:0] prefetch_pending_row;
  wire [            LANE_W-1:0] prefetch_bank_select;
  wire [             ROW_W-1:0] prefetch_bank_row;
  wire                          prefetch_bank_parity_error;
  wire                          prefetch_pending_parity_error;
  wire                          prefetch_read_parity_error;
  wire                          prefetch_read_drop;
  wire                          prefetch_read_to_head;
  wire                          prefetch_report_free;
  wire [             ROW_W-1:0] prefetch_event_row;
  reg                           prefetch_event_bad;
  reg                           prefetch_read_error_pending;
  wire [    MDK_RING_IDX_W-1:0] prefetch_read_error_slot;
  wire                          prefetch_read_fail;
  wire                          prefetch_error_load;
  wire [     MDK_ERR_SRC_W-1:0] prefetch_error_source_next;
  wire [   MDK_ERR_INDEX_W-1:0] prefetch_error_index_next;

  // patrol scrub
  reg                           prefetch_scrub_step;
  wire [          MDK_PF_W-1:0] prefetch_scrub_position;
  reg                           prefetch_scrub_check;
  reg  [            LANE_W-1:0] prefetch_scrub_check_bank;
  reg                           prefetch_scrub_report;
  reg                           prefetch_scrub_last_valid;
  wire [          MDK_PF_W-1:0] prefetch_scrub_last_position;
  wire [          MDK_PF_W-1:0] prefetch_scrub_offset;
  wire                          prefetch_scrub_held;
  wire [            LANE_W-1:0] prefetch_scrub_bank;
  wire [       BANK_ADDR_W-1:0] prefetch_scrub_row_addr;
  wire                          prefetch_scrub_slot;
  wire                          prefetch_scrub_read;
  wire                          prefetch_scrub_parity_error;
  wire                          prefetch_scrub_new;
  wire                          prefetch_scrub_next;

  // FIFO pointers
  assign prefetch_ram_count = prefetch_write_ptr - prefetch_read_ptr;

  // every entry taken gets the next FIFO position and every row read the next
  // position out, so both pointers are the low bits of the ring indices
  assign prefetch_write_ptr = ctx_free_cons[PTR_W-1:0];
  assign prefetch_read_ptr  = prefetch_out_idx[PTR_W-1:0];

  // request sizing and issue
  mdk_ctx_pf_issue u_issue (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .csr_run                  (csr_run),
      .csr_free_base            (csr_free_base),
      .csr_free_log2            (csr_free_log2),
      .csr_free_prod            (csr_free_prod),
      .prefetch_need            (prefetch_need),
      .prefetch_stop            (prefetch_stop),
      .ctx_pf_stopped           (ctx_pf_stopped),
      .prefetch_draining        (prefetch_draining),
      .prefetch_ram_count       (prefetch_ram_count),
      .ctx_free_cons            (ctx_free_cons),
      .prefetch_descriptor_full (prefetch_descriptor_full),
      .prefetch_descriptor_empty(prefetch_descriptor_empty),
      .ctx_rd_valid             (ctx_rd_valid),
      .axw_rd_ready             (axw_rd_ready),
      .ctx_rd_addr              (ctx_rd_addr),
      .ctx_rd_len               (ctx_rd_len),
      .prefetch_request_done    (prefetch_request_done),
      .prefetch_request_last    (prefetch_request_last),
      .prefetch_mask            (prefetch_mask),
      .prefetch_small           (prefetch_small),
      .prefetch_capacity        (prefetch_capacity),
      .prefetch_inflight        (prefetch_inflight),
      .prefetch_issue_state     (prefetch_issue_state),
      .prefetch_drain_end       (prefetch_drain_end),
      .prefetch_reads_idle      (prefetch_reads_idle)
  );

  // outstanding requests and last lanes
  assign prefetch_descriptor_push = prefetch_request_done;
  assign prefetch_descriptor_pop  = axw_rdat_valid && axw_rdat_last;

  mdk_fifo #(
      .WIDTH(LANE_W),
      .DEPTH(DESCRIPTOR_DEPTH),
      .CNT_W(DESCRIPTOR_COUNT_W)
  ) u_descriptors (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (prefetch_descriptor_push),
      .fifo_wdata(prefetch_request_last),
      .fifo_full (prefetch_descriptor_full),
      .fifo_pop  (prefetch_descriptor_pop),
      .fifo_rdata(prefetch_descriptor_last),
      .fifo_empty(prefetch_descriptor_empty),
      .fifo_count(prefetch_descriptor_count)
  );

  // entries of each beat
  // a request's entries are contiguous, so only its first beat starts after
  // lane 0 and only its last beat ends before lane 3
  assign prefetch_start_lane = csr_free_base[4:3] + (ctx_free_cons[1:0] & prefetch_mask[1:0]);
  assign prefetch_first_lane = prefetch_first_beat ? prefetch_start_lane : 2'd0;
  assign prefetch_last_lane_now = axw_rdat_last ? prefetch_descriptor_last : 2'd3;
  assign prefetch_take = !prefetch_beat_use ? 3'd0 :
      {1'b0, prefetch_last_lane_now - prefetch_first_lane} + 3'd1;
  assign prefetch_beat_use = axw_rdat_valid && !axw_rdat_err && !prefetch_draining;

  // chunk alignment mask
  assign prefetch_align_mask = (csr_chunk_size == MDK_CHUNK_4K) ? 4'b0000 :
      (csr_chunk_size == MDK_CHUNK_16K) ? 4'b0011 : 4'b1111;

  genvar lane;

  generate
    for (lane = 0; lane < BANKS; lane = lane + 1) begin : gen_lane
      wire [ROW_W-1:0] entry;

      assign entry = axw_rdat_data[ROW_W*lane+:ROW_W];
      assign prefetch_lane_bad[lane] = (|entry[ROW_W-1:MDK_ADDR_W]) || (|entry[11:0]) ||
          (|(entry[15:12] & prefetch_align_mask));

      // a good entry has its low bits clear, so the parity of its chunk base
      // goes into bits 11:7. a bad entry is kept whole for its event
      assign prefetch_lane_row[ROW_W*lane+:ROW_W] = {
        entry[ROW_W-1:PARITY_LSB+BASE_PARITY_W],
        entry[PARITY_LSB+:BASE_PARITY_W] | ({BASE_PARITY_W{!prefetch_lane_bad[lane]}} & base_parity(
            entry[MDK_ADDR_W-1:CHUNK_LSB]
        )),
        entry[PARITY_LSB-1:0]
      };
    end
  endgenerate

  // each entry is kept in the bank of its lane, which follows from its ring
  // slot, so a beat needs no rotation and its entries land in one cycle
  genvar bank;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_bank
      wire [LANE_W-1:0] offset;
      // the lowest bit of the position only carries into the row
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MDK_PF_W-1:0] position;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [BANK_ADDR_W-1:0] entry_row;

      assign offset = bank[LANE_W-1:0] - prefetch_first_lane;
      assign position = prefetch_write_ptr[MDK_PF_W-1:0] + {{(MDK_PF_W - LANE_W) {1'b0}}, offset};
      assign entry_row = prefetch_small ? position[MDK_PF_W-2:1] : position[MDK_PF_W-1:LANE_W];
      assign prefetch_bank_write_enable[bank] = prefetch_beat_use &&
          (offset <= prefetch_last_lane_now - prefetch_first_lane);
      assign prefetch_bank_write_addr[BANK_ADDR_W*bank+:BANK_ADDR_W] = entry_row;
      assign prefetch_bank_write_data[ROW_W*bank+:ROW_W] = prefetch_lane_row[ROW_W*bank+:ROW_W];
      assign prefetch_bank_read_enable[bank] = (prefetch_read_issue &&
          (prefetch_read_bank_now == bank[LANE_W-1:0])) ||
          (prefetch_scrub_read && (prefetch_scrub_bank == bank[LANE_W-1:0]));

      mdk_ram_1r1w #(
          .WIDTH (ROW_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_ADDR_W),
          .MACRO ("fakeregfile_64x64")
      ) u_bank (
          .clk      (clk),
          .ram_wen  (prefetch_bank_write_enable[bank]),
          .ram_waddr(prefetch_bank_write_addr[BANK_ADDR_W*bank+:BANK_ADDR_W]),
          .ram_wdata(prefetch_bank_write_data[ROW_W*bank+:ROW_W]),
          .ram_ren  (prefetch_bank_read_enable[bank]),
          .ram_raddr(prefetch_read_row_addr),
          .ram_rdata(prefetch_bank_read_data[ROW_W*bank+:ROW_W])
      );
    end
  endgenerate

  // bad-entry marks
  mdk_ctx_pf_marks u_marks (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .prefetch_base_lane        (csr_free_base[4:3]),
      .prefetch_small            (prefetch_small),
      .prefetch_write_ptr        (prefetch_write_ptr[MDK_PF_W-1:0]),
      .prefetch_read_ptr         (prefetch_read_ptr[MDK_PF_W-1:0]),
      .prefetch_scrub_position   (prefetch_scrub_position),
      .prefetch_beat_use         (prefetch_beat_use),
      .prefetch_bank_write_enable(prefetch_bank_write_enable),
      .prefetch_lane_bad         (prefetch_lane_bad),
      .prefetch_read_issue       (prefetch_read_issue),
      .prefetch_scrub_read       (prefetch_scrub_read),
      .prefetch_head_blocked     (prefetch_head_blocked),
      .prefetch_scrub_blocked    (prefetch_scrub_blocked),
      .prefetch_mark_bit         (prefetch_mark_bit),
      .prefetch_mark_parity_error(prefetch_mark_parity_error)
  );

  // arrival bookkeeping
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_free_cons               <= {MDK_RING_IDX_W{1'b0}};
      prefetch_first_beat         <= 1'b1;
      prefetch_draining           <= 1'b0;
      ctx_pf_stopped              <= 1'b0;
      prefetch_read_error_pending <= 1'b0;
    end else begin
      if (prefetch_read_error_pending && !prefetch_error_valid) prefetch_read_error_pending <= 1'b0;
      ctx_free_cons <= ctx_free_cons + {{(MDK_RING_IDX_W - TAKE_W) {1'b0}}, prefetch_take};
      if (axw_rdat_valid) prefetch_first_beat <= axw_rdat_last;

      // a failed beat and every later beat already requested are dropped, and
      // the ring is read again from the first entry not taken
      if (prefetch_read_fail) begin
        ctx_pf_stopped <= 1'b1;
        prefetch_draining    <= 1'b1;
        prefetch_read_error_pending   <= 1'b1;
      end else if (csr_cmd_resume) begin
        ctx_pf_stopped <= 1'b0;
      end
      if (prefetch_drain_end) prefetch_draining <= 1'b0;
    end
  end

  assign prefetch_read_fail = axw_rdat_valid && axw_rdat_err && !prefetch_draining;

  mdk_greg #(
      .WIDTH(MDK_RING_IDX_W),
      .RESET(1)
  ) u_read_error_slot (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(prefetch_read_fail),
      .reg_d (ctx_free_cons & prefetch_mask),
      .reg_q (prefetch_read_error_slot)
  );

  // head stage
  // the row read ahead of the head is copied out of its bank in its first
  // cycle, because its RAM slot is free from then on and the scrub may read the
  // bank
  assign prefetch_read_issue = !prefetch_read_pending && (prefetch_ram_count != {PTR_W{1'b0}}) &&
      !prefetch_head_blocked;
  assign prefetch_read_bank_now = csr_free_base[4:3] +
      (prefetch_small ? {1'b0, prefetch_read_ptr[0]} : prefetch_read_ptr[LANE_W-1:0]);
  assign prefetch_head_row_addr = prefetch_small ? prefetch_read_ptr[MDK_PF_W-2:1] :
      prefetch_read_ptr[MDK_PF_W-1:LANE_W];
  assign prefetch_read_row_addr = prefetch_scrub_read ? prefetch_scrub_row_addr :
      prefetch_head_row_addr;

  // a row read by the head arrives in the cycle after its issue and a row
  // read by the scrub in the cycle after the scrub read, and the two reads
  // never share a cycle, so one bank select and one parity check serve both
  assign prefetch_bank_select = prefetch_read_fresh ? prefetch_read_bank :
      prefetch_scrub_check_bank;
  assign prefetch_bank_row = prefetch_bank_read_data[ROW_W*prefetch_bank_select+:ROW_W];
  assign prefetch_bank_parity_error = prefetch_bank_row[PARITY_LSB+:BASE_PARITY_W] != base_parity(
      prefetch_bank_row[MDK_ADDR_W-1:CHUNK_LSB]
  );
  assign prefetch_read_row = prefetch_read_fresh ? prefetch_bank_row : prefetch_pending_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) prefetch_read_fresh <= 1'b0;
    else prefetch_read_fresh <= prefetch_read_issue;
  end

  mdk_greg #(
      .WIDTH(2 + ROW_W),
      .RESET(0)
  ) u_pending_row (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(prefetch_read_fresh),
      .reg_d({
        prefetch_mark_bit && !prefetch_mark_parity_error,
        prefetch_bank_parity_error || prefetch_mark_parity_error,
        prefetch_bank_row
      }),
      .reg_q({prefetch_pending_bad, prefetch_pending_parity_error, prefetch_pending_row})
  );

  assign prefetch_read_bad = prefetch_read_fresh ? prefetch_mark_bit &&
      !prefetch_mark_parity_error : prefetch_pending_bad;
  assign prefetch_read_parity_error = prefetch_read_fresh ? prefetch_bank_parity_error ||
      prefetch_mark_parity_error : prefetch_pending_parity_error;
  assign prefetch_report_free = !prefetch_event_valid && !prefetch_error_valid &&
      !prefetch_read_error_pending && !prefetch_scrub_report;
  assign prefetch_read_drop = prefetch_read_pending &&
      (prefetch_read_bad || prefetch_read_parity_error) && prefetch_report_free;
  assign prefetch_read_to_head = prefetch_read_pending && !prefetch_read_bad &&
      !prefetch_read_parity_error && !prefetch_head_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_read_pending <= 1'b0;
    end else begin
      if (prefetch_read_issue) begin
        prefetch_read_pending <= 1'b1;
      end else if (prefetch_read_drop || prefetch_read_to_head) begin
        prefetch_read_pending <= 1'b0;
      end
    end
  end

  mdk_greg #(
      .WIDTH(MDK_RING_IDX_W),
      .RESET(1)
  ) u_out_idx (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(prefetch_read_issue),
      .reg_d (prefetch_out_idx + 1'b1),
      .reg_q (prefetch_out_idx)
  );

  // head row data
  mdk_greg #(
      .WIDTH(LANE_W + MDK_PF_W + MDK_RING_IDX_W),
      .RESET(0)
  ) u_read_slot (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(prefetch_read_issue),
      .reg_d ({prefetch_read_bank_now, prefetch_read_ptr[MDK_PF_W-1:0], prefetch_out_idx}),
      .reg_q ({prefetch_read_bank, prefetch_read_position, prefetch_read_ring})
  );

  mdk_greg #(
      .WIDTH(MDK_CHUNK_BASE_W + BASE_PARITY_W),
      .RESET(0)
  ) u_head (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(prefetch_read_to_head),
      .reg_d({
        prefetch_read_row[MDK_ADDR_W-1:CHUNK_LSB], prefetch_read_row[PARITY_LSB+:BASE_PARITY_W]
      }),
      .reg_q({prefetch_head_base, prefetch_head_parity})
  );

  mdk_greg #(
      .WIDTH(ROW_W),
      .RESET(0)
  ) u_event_row (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(prefetch_read_drop),
      .reg_d (prefetch_read_row),
      .reg_q (prefetch_event_row)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) prefetch_head_valid <= 1'b0;
    else if (prefetch_read_to_head) prefetch_head_valid <= 1'b1;
    else if (prefetch_head_pop) prefetch_head_valid <= 1'b0;
  end

  // bad entry and row events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_event_valid <= 1'b0;
      prefetch_event_bad   <= 1'b0;
      prefetch_error_valid <= 1'b0;
    end else begin
      if (prefetch_read_drop) begin
        prefetch_event_valid <= 1'b1;
        prefetch_event_bad   <= prefetch_read_bad;
      end else if (prefetch_event_ready) begin
        prefetch_event_valid <= 1'b0;
      end

      // a read error is logged ahead of any row waiting at the head
      if (prefetch_error_load) prefetch_error_valid <= 1'b1;
      else if (prefetch_error_taken) prefetch_error_valid <= 1'b0;
    end
  end

  assign prefetch_error_load = (prefetch_read_error_pending && !prefetch_error_valid) ||
      prefetch_read_drop ||
      (prefetch_scrub_report && !prefetch_error_valid);
  assign prefetch_error_source_next = (prefetch_read_error_pending && !prefetch_error_valid) ?
      MDK_ERR_READ_RESP :
      (prefetch_read_drop && prefetch_read_bad) ? MDK_ERR_FREE_ENTRY : MDK_ERR_PREFETCH;
  assign prefetch_error_index_next = (prefetch_read_error_pending && !prefetch_error_valid) ?
      prefetch_read_error_slot :
      (prefetch_read_drop && prefetch_read_bad) ? (prefetch_read_ring & prefetch_mask) :
      {{(MDK_ERR_INDEX_W - MDK_PF_W) {1'b0}}, prefetch_read_drop ? prefetch_read_position :
          prefetch_scrub_position};

  mdk_greg #(
      .WIDTH(MDK_ERR_SRC_W + MDK_ERR_INDEX_W),
      .RESET(1)
  ) u_error (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(prefetch_error_load),
      .reg_d ({prefetch_error_source_next, prefetch_error_index_next}),
      .reg_q ({prefetch_error_source, prefetch_error_index})
  );

  assign prefetch_event_entry = {
    {WORD_W{1'b0}},
    prefetch_event_row,
    {(WORD_W - MDK_EVT_TYPE_W) {1'b0}},
    prefetch_event_bad ? MDK_EVT_FREE_BAD : MDK_EVT_FREE_CORRUPT
  };

  // patrol scrub
  // a step checks the row at its position when that row holds a chunk, in a
  // cycle in which the head does not read. a row found bad is logged once until
  // another row is found or the head takes it
  assign prefetch_scrub_offset = prefetch_scrub_position - prefetch_read_ptr[MDK_PF_W-1:0];
  assign prefetch_scrub_held = {1'b0, prefetch_scrub_offset} < prefetch_ram_count;
  assign prefetch_scrub_bank = csr_free_base[4:3] +
      (prefetch_small ? {1'b0, prefetch_scrub_position[0]} : prefetch_scrub_position[LANE_W-1:0]);
  assign prefetch_scrub_row_addr = prefetch_small ? prefetch_scrub_position[MDK_PF_W-2:1] :
      prefetch_scrub_position[MDK_PF_W-1:LANE_W];
  assign prefetch_scrub_slot = prefetch_scrub_step && !prefetch_scrub_check &&
      !prefetch_scrub_report && !prefetch_read_issue &&
      !prefetch_scrub_blocked;
  assign prefetch_scrub_read = prefetch_scrub_slot && prefetch_scrub_held;
  assign prefetch_scrub_parity_error = prefetch_mark_parity_error ||
      (!prefetch_mark_bit && prefetch_bank_parity_error);
  assign prefetch_scrub_new = prefetch_scrub_check && prefetch_scrub_parity_error &&
      !(prefetch_scrub_last_valid && prefetch_scrub_last_position == prefetch_scrub_position);
  assign prefetch_scrub_next = (prefetch_scrub_slot && !prefetch_scrub_held) ||
      (prefetch_scrub_check && !prefetch_scrub_new) ||
      (prefetch_scrub_report && !prefetch_error_valid && !prefetch_read_error_pending &&
          !prefetch_read_drop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_scrub_step       <= 1'b0;
      prefetch_scrub_check      <= 1'b0;
      prefetch_scrub_check_bank <= {LANE_W{1'b0}};
      prefetch_scrub_report     <= 1'b0;
      prefetch_scrub_last_valid <= 1'b0;
    end else begin
      if (prefetch_scrub_tick) prefetch_scrub_step <= 1'b1;
      else if (prefetch_scrub_slot) prefetch_scrub_step <= 1'b0;
      prefetch_scrub_check <= prefetch_scrub_read;
      if (prefetch_scrub_read) prefetch_scrub_check_bank <= prefetch_scrub_bank;
      if (prefetch_scrub_new) prefetch_scrub_report <= 1'b1;
      else if (prefetch_scrub_next) prefetch_scrub_report <= 1'b0;
      if (prefetch_scrub_new) begin
        prefetch_scrub_last_valid <= 1'b1;
      end else if (prefetch_read_issue &&
          prefetch_read_ptr[MDK_PF_W-1:0] == prefetch_scrub_last_position) begin
        prefetch_scrub_last_valid <= 1'b0;
      end
    end
  end

  mdk_greg #(
      .WIDTH(MDK_PF_W),
      .RESET(1)
  ) u_scrub_pos (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(prefetch_scrub_next),
      .reg_d (prefetch_scrub_position + 1'b1),
      .reg_q (prefetch_scrub_position)
  );

  mdk_greg #(
      .WIDTH(MDK_PF_W),
      .RESET(1)
  ) u_scrub_last (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(prefetch_scrub_new),
      .reg_d (prefetch_scrub_position),
      .reg_q (prefetch_scrub_last_position)
  );

  // status
  // the pointers are compared directly to keep the subtractor off ctx_quiet
  assign prefetch_empty = (prefetch_write_ptr == prefetch_read_ptr) && !prefetch_read_pending &&
      !prefetch_head_valid;

endmodule
