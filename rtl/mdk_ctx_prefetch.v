module mdk_ctx_prefetch (
    clk,
    rst_n,
    csr_run,
    csr_chunk_size,
    csr_free_base,
    csr_free_log2,
    csr_free_prod,
    csr_cmd_resume,
    pf_need,
    pf_stop,
    pf_scrub_tick,
    ctx_rd_valid,
    axw_rd_ready,
    ctx_rd_addr,
    ctx_rd_len,
    axw_rdat_valid,
    axw_rdat_data,
    axw_rdat_last,
    axw_rdat_err,
    pf_head_valid,
    pf_head_base,
    pf_head_par,
    pf_head_pop,
    pf_evt_valid,
    pf_evt_ready,
    pf_evt_entry,
    pf_err_valid,
    pf_err_taken,
    pf_err_src,
    pf_err_index,
    ctx_free_cons,
    ctx_pf_stopped,
    pf_empty,
    pf_reads_idle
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
  localparam integer BASE_PAR_W = (MDK_CHUNK_BASE_W + 7) / 8;
  localparam integer PTR_W = MDK_PF_W + 1;
  localparam integer COUNT_W = MDK_PF_W + 2;
  localparam integer DESC_DEPTH = 16;
  localparam integer DESC_CNT_W = 5;
  localparam integer LANE_W = 2;
  localparam integer TAKE_W = 3;
  localparam integer WORD_W = 32;
  localparam integer CHUNK_LSB = 12;
  localparam integer PAR_LSB = CHUNK_LSB - BASE_PAR_W;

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
  input wire pf_need;
  input wire pf_stop;
  input wire pf_scrub_tick;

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
  output reg pf_head_valid;
  output wire [MDK_CHUNK_BASE_W-1:0] pf_head_base;
  output wire [BASE_PAR_W-1:0] pf_head_par;
  input wire pf_head_pop;

  // events and errors
  output reg pf_evt_valid;
  input wire pf_evt_ready;
  output wire [MDK_RING_ENTRY_W-1:0] pf_evt_entry;
  output reg pf_err_valid;
  input wire pf_err_taken;
  output wire [MDK_ERR_SRC_W-1:0] pf_err_src;
  output wire [MDK_ERR_INDEX_W-1:0] pf_err_index;

  // status
  output reg [MDK_RING_IDX_W-1:0] ctx_free_cons;
  output reg ctx_pf_stopped;
  output wire pf_empty;
  output wire pf_reads_idle;

  // chunk base byte parity
  function [BASE_PAR_W-1:0] base_parity(input [MDK_CHUNK_BASE_W-1:0] base);
    integer byte_index;
    integer bit_index;
    begin
      base_parity = {BASE_PAR_W{1'b1}};
      for (byte_index = 0; byte_index < BASE_PAR_W; byte_index = byte_index + 1) begin
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          if (byte_index * 8 + bit_index < MDK_CHUNK_BASE_W) begin
            base_parity[byte_index] = base_parity[byte_index] ^ base[byte_index*8+bit_index];
          end
        end
      end
    end
  endfunction

  // ring geometry and requests
  wire [ MDK_RING_IDX_W-1:0] pf_mask;
  wire                       pf_small;
  // read only by the bound checker and the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        COUNT_W-1:0] pf_capacity;
  wire [        COUNT_W-1:0] pf_inflight;
  wire [                1:0] pf_issue_state;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       pf_drain_end;
  reg                        pf_draining;
  wire [         LANE_W-1:0] pf_req_last;
  wire                       pf_req_done;

  // outstanding requests
  wire                       pf_desc_push;
  wire                       pf_desc_pop;
  wire [         LANE_W-1:0] pf_desc_last;
  wire                       pf_desc_full;
  wire                       pf_desc_empty;
  // the request queue's fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     DESC_CNT_W-1:0] pf_desc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // arriving beats
  reg                        pf_first;
  wire [         LANE_W-1:0] pf_lane0;
  wire [         LANE_W-1:0] pf_first_lane;
  wire [         LANE_W-1:0] pf_last_lane_now;
  wire [         TAKE_W-1:0] pf_take;
  wire                       pf_beat_use;
  wire [          BANKS-1:0] pf_lane_bad;
  wire [        ROW_W*4-1:0] pf_lane_row;
  wire [                3:0] pf_align_mask;

  // storage
  wire [          PTR_W-1:0] pf_wp;
  wire [          PTR_W-1:0] pf_rp;
  wire [          PTR_W-1:0] pf_ram_count;
  wire [         LANE_W-1:0] pf_rd_bank_now;
  wire [    BANK_ADDR_W-1:0] pf_head_row_addr;
  wire [    BANK_ADDR_W-1:0] pf_rd_row_addr;
  wire [          BANKS-1:0] pf_bank_wen;
  wire [  BANK_ADDR_W*4-1:0] pf_bank_waddr;
  wire [        ROW_W*4-1:0] pf_bank_wdata;
  wire [          BANKS-1:0] pf_bank_ren;
  wire [        ROW_W*4-1:0] pf_bank_rdata;

  // bad-entry marks
  wire                       pf_head_blocked;
  wire                       pf_scrub_blocked;
  wire                       pf_mark_bit;
  wire                       pf_mark_perr;

  // head stage
  wire                       pf_rd_issue;
  reg                        pf_rd_pend;
  wire [         LANE_W-1:0] pf_rd_bank;
  wire                       pf_rd_bad;
  wire                       pf_pend_bad;
  wire [       MDK_PF_W-1:0] pf_rd_pos;
  wire [ MDK_RING_IDX_W-1:0] pf_rd_ring;
  wire [ MDK_RING_IDX_W-1:0] pf_out_idx;
  wire [          ROW_W-1:0] pf_rd_row;
  reg                        pf_rd_fresh;
  wire [          ROW_W-1:0] pf_pend_row;
  wire [         LANE_W-1:0] pf_bank_sel;
  wire [          ROW_W-1:0] pf_bank_row;
  wire                       pf_bank_perr;
  wire                       pf_pend_perr;
  wire                       pf_rd_perr;
  wire                       pf_rd_drop;
  wire                       pf_rd_to_head;
  wire                       pf_report_free;
  wire [          ROW_W-1:0] pf_evt_row;
  reg                        pf_evt_bad;
  reg                        pf_rerr_pend;
  wire [ MDK_RING_IDX_W-1:0] pf_rerr_slot;
  wire                       pf_read_fail;
  wire                       pf_err_load;
  wire [  MDK_ERR_SRC_W-1:0] pf_err_src_d;
  wire [MDK_ERR_INDEX_W-1:0] pf_err_index_d;

  // patrol scrub
  reg                        pf_scrub_step;
  wire [       MDK_PF_W-1:0] pf_scrub_pos;
  reg                        pf_scrub_chk;
  reg  [         LANE_W-1:0] pf_scrub_chk_bank;
  reg                        pf_scrub_report;
  reg                        pf_scrub_last_valid;
  wire [       MDK_PF_W-1:0] pf_scrub_last_pos;
  wire [       MDK_PF_W-1:0] pf_scrub_offset;
  wire                       pf_scrub_held;
  wire [         LANE_W-1:0] pf_scrub_bank;
  wire [    BANK_ADDR_W-1:0] pf_scrub_row_addr;
  wire                       pf_scrub_slot;
  wire                       pf_scrub_read;
  wire                       pf_scrub_perr;
  wire                       pf_scrub_new;
  wire                       pf_scrub_next;

  // FIFO pointers
  assign pf_ram_count = pf_wp - pf_rp;

  // every entry taken gets the next FIFO position and every row read the next
  // position out, so both pointers are the low bits of the ring indices
  assign pf_wp = ctx_free_cons[PTR_W-1:0];
  assign pf_rp = pf_out_idx[PTR_W-1:0];

  // request sizing and issue
  mdk_ctx_pf_issue u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_run       (csr_run),
      .csr_free_base (csr_free_base),
      .csr_free_log2 (csr_free_log2),
      .csr_free_prod (csr_free_prod),
      .pf_need       (pf_need),
      .pf_stop       (pf_stop),
      .ctx_pf_stopped(ctx_pf_stopped),
      .pf_draining   (pf_draining),
      .pf_ram_count  (pf_ram_count),
      .ctx_free_cons (ctx_free_cons),
      .pf_desc_full  (pf_desc_full),
      .pf_desc_empty (pf_desc_empty),
      .ctx_rd_valid  (ctx_rd_valid),
      .axw_rd_ready  (axw_rd_ready),
      .ctx_rd_addr   (ctx_rd_addr),
      .ctx_rd_len    (ctx_rd_len),
      .pf_req_done   (pf_req_done),
      .pf_req_last   (pf_req_last),
      .pf_mask       (pf_mask),
      .pf_small      (pf_small),
      .pf_capacity   (pf_capacity),
      .pf_inflight   (pf_inflight),
      .pf_issue_state(pf_issue_state),
      .pf_drain_end  (pf_drain_end),
      .pf_reads_idle (pf_reads_idle)
  );

  // outstanding requests and last lanes
  assign pf_desc_push = pf_req_done;
  assign pf_desc_pop  = axw_rdat_valid && axw_rdat_last;

  mdk_fifo #(
      .WIDTH(LANE_W),
      .DEPTH(DESC_DEPTH),
      .CNT_W(DESC_CNT_W)
  ) u_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (pf_desc_push),
      .fifo_wdata(pf_req_last),
      .fifo_full (pf_desc_full),
      .fifo_pop  (pf_desc_pop),
      .fifo_rdata(pf_desc_last),
      .fifo_empty(pf_desc_empty),
      .fifo_count(pf_desc_count)
  );

  // entries of each beat
  // a request's entries are contiguous, so only its first beat starts after
  // lane 0 and only its last beat ends before lane 3
  assign pf_lane0 = csr_free_base[4:3] + (ctx_free_cons[1:0] & pf_mask[1:0]);
  assign pf_first_lane = pf_first ? pf_lane0 : 2'd0;
  assign pf_last_lane_now = axw_rdat_last ? pf_desc_last : 2'd3;
  assign pf_take = !pf_beat_use ? 3'd0 : {1'b0, pf_last_lane_now - pf_first_lane} + 3'd1;
  assign pf_beat_use = axw_rdat_valid && !axw_rdat_err && !pf_draining;

  // chunk alignment mask
  assign pf_align_mask = (csr_chunk_size == MDK_CHUNK_4K) ? 4'b0000 :
      (csr_chunk_size == MDK_CHUNK_16K) ? 4'b0011 : 4'b1111;

  genvar lane;

  generate
    for (lane = 0; lane < BANKS; lane = lane + 1) begin : gen_lane
      wire [ROW_W-1:0] entry;

      assign entry = axw_rdat_data[ROW_W*lane+:ROW_W];
      assign pf_lane_bad[lane] = (|entry[ROW_W-1:MDK_ADDR_W]) || (|entry[11:0]) ||
          (|(entry[15:12] & pf_align_mask));

      // a good entry has its low bits clear, so the parity of its chunk base
      // goes into bits 11:7. a bad entry is kept whole for its event
      assign pf_lane_row[ROW_W*lane+:ROW_W] = {
        entry[ROW_W-1:PAR_LSB+BASE_PAR_W],
        entry[PAR_LSB+:BASE_PAR_W] | ({BASE_PAR_W{!pf_lane_bad[lane]}} & base_parity(
            entry[MDK_ADDR_W-1:CHUNK_LSB]
        )),
        entry[PAR_LSB-1:0]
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

      assign offset = bank[LANE_W-1:0] - pf_first_lane;
      assign position = pf_wp[MDK_PF_W-1:0] + {{(MDK_PF_W - LANE_W) {1'b0}}, offset};
      assign entry_row = pf_small ? position[MDK_PF_W-2:1] : position[MDK_PF_W-1:LANE_W];
      assign pf_bank_wen[bank] = pf_beat_use && (offset <= pf_last_lane_now - pf_first_lane);
      assign pf_bank_waddr[BANK_ADDR_W*bank+:BANK_ADDR_W] = entry_row;
      assign pf_bank_wdata[ROW_W*bank+:ROW_W] = pf_lane_row[ROW_W*bank+:ROW_W];
      assign pf_bank_ren[bank] = (pf_rd_issue && (pf_rd_bank_now == bank[LANE_W-1:0])) ||
          (pf_scrub_read && (pf_scrub_bank == bank[LANE_W-1:0]));

      mdk_ram_1r1w #(
          .WIDTH (ROW_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_ADDR_W),
          .MACRO ("fakeregfile_64x64")
      ) u_bank (
          .clk      (clk),
          .ram_wen  (pf_bank_wen[bank]),
          .ram_waddr(pf_bank_waddr[BANK_ADDR_W*bank+:BANK_ADDR_W]),
          .ram_wdata(pf_bank_wdata[ROW_W*bank+:ROW_W]),
          .ram_ren  (pf_bank_ren[bank]),
          .ram_raddr(pf_rd_row_addr),
          .ram_rdata(pf_bank_rdata[ROW_W*bank+:ROW_W])
      );
    end
  endgenerate

  // bad-entry marks
  mdk_ctx_pf_marks u_marks (
      .clk             (clk),
      .rst_n           (rst_n),
      .pf_base_lane    (csr_free_base[4:3]),
      .pf_small        (pf_small),
      .pf_wp           (pf_wp[MDK_PF_W-1:0]),
      .pf_rp           (pf_rp[MDK_PF_W-1:0]),
      .pf_scrub_pos    (pf_scrub_pos),
      .pf_beat_use     (pf_beat_use),
      .pf_bank_wen     (pf_bank_wen),
      .pf_lane_bad     (pf_lane_bad),
      .pf_rd_issue     (pf_rd_issue),
      .pf_scrub_read   (pf_scrub_read),
      .pf_head_blocked (pf_head_blocked),
      .pf_scrub_blocked(pf_scrub_blocked),
      .pf_mark_bit     (pf_mark_bit),
      .pf_mark_perr    (pf_mark_perr)
  );

  // arrival bookkeeping
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_free_cons  <= {MDK_RING_IDX_W{1'b0}};
      pf_first       <= 1'b1;
      pf_draining    <= 1'b0;
      ctx_pf_stopped <= 1'b0;
      pf_rerr_pend   <= 1'b0;
    end else begin
      if (pf_rerr_pend && !pf_err_valid) pf_rerr_pend <= 1'b0;
      ctx_free_cons <= ctx_free_cons + {{(MDK_RING_IDX_W - TAKE_W) {1'b0}}, pf_take};
      if (axw_rdat_valid) pf_first <= axw_rdat_last;

      // a failed beat and every later beat already requested are dropped, and
      // the ring is read again from the first entry not taken
      if (pf_read_fail) begin
        ctx_pf_stopped <= 1'b1;
        pf_draining    <= 1'b1;
        pf_rerr_pend   <= 1'b1;
      end else if (csr_cmd_resume) begin
        ctx_pf_stopped <= 1'b0;
      end
      if (pf_drain_end) pf_draining <= 1'b0;
    end
  end

  assign pf_read_fail = axw_rdat_valid && axw_rdat_err && !pf_draining;

  mdk_greg #(
      .WIDTH(MDK_RING_IDX_W),
      .RESET(1)
  ) u_rerr_slot (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pf_read_fail),
      .reg_d (ctx_free_cons & pf_mask),
      .reg_q (pf_rerr_slot)
  );

  // head stage
  // the row read ahead of the head is copied out of its bank in its first
  // cycle, because its RAM slot is free from then on and the scrub may read the
  // bank
  assign pf_rd_issue = !pf_rd_pend && (pf_ram_count != {PTR_W{1'b0}}) && !pf_head_blocked;
  assign pf_rd_bank_now = csr_free_base[4:3] + (pf_small ? {1'b0, pf_rp[0]} : pf_rp[LANE_W-1:0]);
  assign pf_head_row_addr = pf_small ? pf_rp[MDK_PF_W-2:1] : pf_rp[MDK_PF_W-1:LANE_W];
  assign pf_rd_row_addr = pf_scrub_read ? pf_scrub_row_addr : pf_head_row_addr;

  // a row read by the head arrives in the cycle after its issue and a row
  // read by the scrub in the cycle after the scrub read, and the two reads
  // never share a cycle, so one bank select and one parity check serve both
  assign pf_bank_sel = pf_rd_fresh ? pf_rd_bank : pf_scrub_chk_bank;
  assign pf_bank_row = pf_bank_rdata[ROW_W*pf_bank_sel+:ROW_W];
  assign pf_bank_perr = pf_bank_row[PAR_LSB+:BASE_PAR_W] != base_parity(
      pf_bank_row[MDK_ADDR_W-1:CHUNK_LSB]
  );
  assign pf_rd_row = pf_rd_fresh ? pf_bank_row : pf_pend_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pf_rd_fresh <= 1'b0;
    else pf_rd_fresh <= pf_rd_issue;
  end

  mdk_greg #(
      .WIDTH(2 + ROW_W),
      .RESET(0)
  ) u_pend_row (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pf_rd_fresh),
      .reg_d ({pf_mark_bit && !pf_mark_perr, pf_bank_perr || pf_mark_perr, pf_bank_row}),
      .reg_q ({pf_pend_bad, pf_pend_perr, pf_pend_row})
  );

  assign pf_rd_bad = pf_rd_fresh ? pf_mark_bit && !pf_mark_perr : pf_pend_bad;
  assign pf_rd_perr = pf_rd_fresh ? pf_bank_perr || pf_mark_perr : pf_pend_perr;
  assign pf_report_free = !pf_evt_valid && !pf_err_valid && !pf_rerr_pend && !pf_scrub_report;
  assign pf_rd_drop = pf_rd_pend && (pf_rd_bad || pf_rd_perr) && pf_report_free;
  assign pf_rd_to_head = pf_rd_pend && !pf_rd_bad && !pf_rd_perr && !pf_head_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_rd_pend <= 1'b0;
    end else begin
      if (pf_rd_issue) begin
        pf_rd_pend <= 1'b1;
      end else if (pf_rd_drop || pf_rd_to_head) begin
        pf_rd_pend <= 1'b0;
      end
    end
  end

  mdk_greg #(
      .WIDTH(MDK_RING_IDX_W),
      .RESET(1)
  ) u_out_idx (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pf_rd_issue),
      .reg_d (pf_out_idx + 1'b1),
      .reg_q (pf_out_idx)
  );

  // head row data
  mdk_greg #(
      .WIDTH(LANE_W + MDK_PF_W + MDK_RING_IDX_W),
      .RESET(0)
  ) u_rd_slot (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pf_rd_issue),
      .reg_d ({pf_rd_bank_now, pf_rp[MDK_PF_W-1:0], pf_out_idx}),
      .reg_q ({pf_rd_bank, pf_rd_pos, pf_rd_ring})
  );

  mdk_greg #(
      .WIDTH(MDK_CHUNK_BASE_W + BASE_PAR_W),
      .RESET(0)
  ) u_head (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pf_rd_to_head),
      .reg_d ({pf_rd_row[MDK_ADDR_W-1:CHUNK_LSB], pf_rd_row[PAR_LSB+:BASE_PAR_W]}),
      .reg_q ({pf_head_base, pf_head_par})
  );

  mdk_greg #(
      .WIDTH(ROW_W),
      .RESET(0)
  ) u_evt_row (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pf_rd_drop),
      .reg_d (pf_rd_row),
      .reg_q (pf_evt_row)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pf_head_valid <= 1'b0;
    else if (pf_rd_to_head) pf_head_valid <= 1'b1;
    else if (pf_head_pop) pf_head_valid <= 1'b0;
  end

  // bad entry and row events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_evt_valid <= 1'b0;
      pf_evt_bad   <= 1'b0;
      pf_err_valid <= 1'b0;
    end else begin
      if (pf_rd_drop) begin
        pf_evt_valid <= 1'b1;
        pf_evt_bad   <= pf_rd_bad;
      end else if (pf_evt_ready) begin
        pf_evt_valid <= 1'b0;
      end

      // a read error is logged ahead of any row waiting at the head
      if (pf_err_load) pf_err_valid <= 1'b1;
      else if (pf_err_taken) pf_err_valid <= 1'b0;
    end
  end

  assign pf_err_load = (pf_rerr_pend && !pf_err_valid) || pf_rd_drop ||
      (pf_scrub_report && !pf_err_valid);
  assign pf_err_src_d = (pf_rerr_pend && !pf_err_valid) ? MDK_ERR_READ_RESP :
      (pf_rd_drop && pf_rd_bad) ? MDK_ERR_FREE_ENTRY : MDK_ERR_PREFETCH;
  assign pf_err_index_d = (pf_rerr_pend && !pf_err_valid) ? pf_rerr_slot :
      (pf_rd_drop && pf_rd_bad) ? (pf_rd_ring & pf_mask) :
      {{(MDK_ERR_INDEX_W - MDK_PF_W) {1'b0}}, pf_rd_drop ? pf_rd_pos : pf_scrub_pos};

  mdk_greg #(
      .WIDTH(MDK_ERR_SRC_W + MDK_ERR_INDEX_W),
      .RESET(1)
  ) u_err (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pf_err_load),
      .reg_d ({pf_err_src_d, pf_err_index_d}),
      .reg_q ({pf_err_src, pf_err_index})
  );

  assign pf_evt_entry = {
    {WORD_W{1'b0}},
    pf_evt_row,
    {(WORD_W - MDK_EVT_TYPE_W) {1'b0}},
    pf_evt_bad ? MDK_EVT_FREE_BAD : MDK_EVT_FREE_CORRUPT
  };

  // patrol scrub
  // a step checks the row at its position when that row holds a chunk, in a
  // cycle in which the head does not read. a row found bad is logged once until
  // another row is found or the head takes it
  assign pf_scrub_offset = pf_scrub_pos - pf_rp[MDK_PF_W-1:0];
  assign pf_scrub_held = {1'b0, pf_scrub_offset} < pf_ram_count;
  assign pf_scrub_bank = csr_free_base[4:3] +
      (pf_small ? {1'b0, pf_scrub_pos[0]} : pf_scrub_pos[LANE_W-1:0]);
  assign pf_scrub_row_addr = pf_small ? pf_scrub_pos[MDK_PF_W-2:1] :
      pf_scrub_pos[MDK_PF_W-1:LANE_W];
  assign pf_scrub_slot = pf_scrub_step && !pf_scrub_chk && !pf_scrub_report && !pf_rd_issue &&
      !pf_scrub_blocked;
  assign pf_scrub_read = pf_scrub_slot && pf_scrub_held;
  assign pf_scrub_perr = pf_mark_perr || (!pf_mark_bit && pf_bank_perr);
  assign pf_scrub_new = pf_scrub_chk && pf_scrub_perr &&
      !(pf_scrub_last_valid && pf_scrub_last_pos == pf_scrub_pos);
  assign pf_scrub_next = (pf_scrub_slot && !pf_scrub_held) || (pf_scrub_chk && !pf_scrub_new) ||
      (pf_scrub_report && !pf_err_valid && !pf_rerr_pend && !pf_rd_drop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_scrub_step       <= 1'b0;
      pf_scrub_chk        <= 1'b0;
      pf_scrub_chk_bank   <= {LANE_W{1'b0}};
      pf_scrub_report     <= 1'b0;
      pf_scrub_last_valid <= 1'b0;
    end else begin
      if (pf_scrub_tick) pf_scrub_step <= 1'b1;
      else if (pf_scrub_slot) pf_scrub_step <= 1'b0;
      pf_scrub_chk <= pf_scrub_read;
      if (pf_scrub_read) pf_scrub_chk_bank <= pf_scrub_bank;
      if (pf_scrub_new) pf_scrub_report <= 1'b1;
      else if (pf_scrub_next) pf_scrub_report <= 1'b0;
      if (pf_scrub_new) begin
        pf_scrub_last_valid <= 1'b1;
      end else if (pf_rd_issue && pf_rp[MDK_PF_W-1:0] == pf_scrub_last_pos) begin
        pf_scrub_last_valid <= 1'b0;
      end
    end
  end

  mdk_greg #(
      .WIDTH(MDK_PF_W),
      .RESET(1)
  ) u_scrub_pos (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pf_scrub_next),
      .reg_d (pf_scrub_pos + 1'b1),
      .reg_q (pf_scrub_pos)
  );

  mdk_greg #(
      .WIDTH(MDK_PF_W),
      .RESET(1)
  ) u_scrub_last (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pf_scrub_new),
      .reg_d (pf_scrub_pos),
      .reg_q (pf_scrub_last_pos)
  );

  // status
  // the pointers are compared directly to keep the subtractor off ctx_quiet
  assign pf_empty = (pf_wp == pf_rp) && !pf_rd_pend && !pf_head_valid;

endmodule
