module mdk_ctx_pf_issue (
    clk,
    rst_n,
    csr_run,
    csr_free_base,
    csr_free_log2,
    csr_free_prod,
    pf_need,
    pf_stop,
    ctx_pf_stopped,
    pf_draining,
    pf_ram_count,
    ctx_free_cons,
    pf_desc_full,
    pf_desc_empty,
    ctx_rd_valid,
    axw_rd_ready,
    ctx_rd_addr,
    ctx_rd_len,
    pf_req_done,
    pf_req_last,
    pf_mask,
    pf_small,
    pf_capacity,
    pf_inflight,
    pf_issue_state,
    pf_drain_end,
    pf_reads_idle
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_ring.vh"
  `include "mdk_iface.vh"

  localparam integer PTR_W = MDK_PF_W + 1;
  localparam integer SIZE_W = MDK_RING_IDX_W + 1;
  localparam integer COUNT_W = MDK_PF_W + 2;
  localparam integer LANE_W = 2;
  localparam [COUNT_W-1:0] PF_CAPACITY = MDK_PF_ENTRIES[COUNT_W-1:0];
  localparam integer PAGE_SLOTS_INT = MDK_AXI_4K / 8;
  localparam [COUNT_W-1:0] PAGE_SLOTS = PAGE_SLOTS_INT[COUNT_W-1:0];

  localparam [1:0] ISSUE_IDLE = 2'd0;
  localparam [1:0] ISSUE_SIZE = 2'd1;
  localparam [1:0] ISSUE_REQ = 2'd2;

  input wire clk;
  input wire rst_n;

  // configuration and state of the arrivals
  input wire csr_run;
  // free ring entries are 8 bytes, so the ring base has its low three bits clear
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MDK_ADDR_W-1:0] csr_free_base;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MDK_RING_LOG2_W-1:0] csr_free_log2;
  input wire [MDK_RING_IDX_W-1:0] csr_free_prod;
  input wire pf_need;
  input wire pf_stop;
  input wire ctx_pf_stopped;
  input wire pf_draining;
  input wire [PTR_W-1:0] pf_ram_count;
  input wire [MDK_RING_IDX_W-1:0] ctx_free_cons;
  input wire pf_desc_full;
  input wire pf_desc_empty;

  // free ring reads
  output reg ctx_rd_valid;
  input wire axw_rd_ready;
  output wire [MDK_ADDR_W-1:0] ctx_rd_addr;
  output wire [7:0] ctx_rd_len;
  output wire pf_req_done;
  output wire [LANE_W-1:0] pf_req_last;

  // ring geometry and state
  output wire [MDK_RING_IDX_W-1:0] pf_mask;
  output wire pf_small;
  output wire [COUNT_W-1:0] pf_capacity;
  output wire [COUNT_W-1:0] pf_inflight;
  output reg [1:0] pf_issue_state;
  output wire pf_drain_end;
  output wire pf_reads_idle;

  wire [        SIZE_W-1:0] pf_size;
  wire [MDK_RING_IDX_W-1:0] pf_rd_idx;
  wire [MDK_RING_IDX_W-1:0] pf_avail;
  wire [MDK_RING_IDX_W-1:0] pf_slot;
  wire [        SIZE_W-1:0] pf_to_end;
  wire [       COUNT_W-1:0] pf_avail_s1;
  wire [       COUNT_W-1:0] pf_room_s1;
  wire [       COUNT_W-1:0] pf_to_end_s1;
  wire [    MDK_ADDR_W-1:3] pf_addr_s1;
  wire [       COUNT_W-1:0] pf_to_page;
  wire [       COUNT_W-1:0] pf_min_a;
  wire [       COUNT_W-1:0] pf_min_b;
  wire [       COUNT_W-1:0] pf_count;
  // the last lane stays below 4 * 128, so its top bit is never used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       COUNT_W-1:0] pf_last_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       COUNT_W-1:0] pf_req_count;
  wire                      pf_req_load;
  wire                      pf_issue_go;

  // ring geometry
  assign pf_size = {{(SIZE_W - 1) {1'b0}}, 1'b1} << csr_free_log2;
  assign pf_mask = pf_size[MDK_RING_IDX_W-1:0] - 1'b1;
  assign pf_avail = csr_free_prod - pf_rd_idx;
  assign pf_inflight = pf_rd_idx[COUNT_W-1:0] - ctx_free_cons[COUNT_W-1:0];
  assign pf_slot = pf_rd_idx & pf_mask;
  assign pf_to_end = pf_size - {1'b0, pf_slot};

  // a two-entry ring leaves only two lanes in use, so it gets half the FIFO
  assign pf_small = pf_mask[1:0] == 2'b01;
  assign pf_capacity = pf_small ? {1'b0, PF_CAPACITY[COUNT_W-1:1]} : PF_CAPACITY;

  // after a read error no read starts until every burst of the failed batch
  // has come back, so nothing arrives out of turn
  assign pf_issue_go = (pf_issue_state == ISSUE_IDLE) && (csr_run || pf_need) && !pf_stop &&
      !ctx_pf_stopped &&
      !pf_draining && !pf_desc_full && (pf_avail != {MDK_RING_IDX_W{1'b0}});

  // sizing, first step
  mdk_greg #(
      .WIDTH(3 * COUNT_W + MDK_ADDR_W - 3),
      .RESET(1)
  ) u_size (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(pf_issue_go),
      .reg_d({
        (|pf_avail[MDK_RING_IDX_W-1:COUNT_W-1]) ? PF_CAPACITY : pf_avail[COUNT_W-1:0],
        pf_capacity - {1'b0, pf_ram_count} - pf_inflight,
        (|pf_to_end[SIZE_W-1:COUNT_W-1]) ? PF_CAPACITY : pf_to_end[COUNT_W-1:0],
        csr_free_base[MDK_ADDR_W-1:3] + {{(MDK_ADDR_W - MDK_RING_IDX_W - 3) {1'b0}}, pf_slot}
      }),
      .reg_q({pf_avail_s1, pf_room_s1, pf_to_end_s1, pf_addr_s1})
  );

  // sizing, second step
  assign pf_to_page = PAGE_SLOTS - {1'b0, pf_addr_s1[11:3]};
  assign pf_min_a = (pf_avail_s1 < pf_room_s1) ? pf_avail_s1 : pf_room_s1;
  assign pf_min_b = (pf_to_end_s1 < pf_to_page) ? pf_to_end_s1 : pf_to_page;
  assign pf_count = (pf_min_a < pf_min_b) ? pf_min_a : pf_min_b;
  assign pf_last_lane = {{(COUNT_W - 2) {1'b0}}, pf_addr_s1[4:3]} + pf_count - 1'b1;

  // the sizing registers hold still while a request waits
  assign ctx_rd_addr = {pf_addr_s1[MDK_ADDR_W-1:5], 5'b00000};
  assign pf_req_done = ctx_rd_valid && axw_rd_ready;

  assign pf_req_load = pf_issue_state == ISSUE_SIZE && pf_count != {COUNT_W{1'b0}} &&
      !ctx_pf_stopped && !pf_draining;

  mdk_greg #(
      .WIDTH(8 + COUNT_W + LANE_W),
      .RESET(1)
  ) u_request (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pf_req_load),
      .reg_d ({{1'b0, pf_last_lane[COUNT_W-2:2]}, pf_count, pf_last_lane[LANE_W-1:0]}),
      .reg_q ({ctx_rd_len, pf_req_count, pf_req_last})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_issue_state <= ISSUE_IDLE;
      ctx_rd_valid   <= 1'b0;
    end else begin
      case (pf_issue_state)
        ISSUE_IDLE: begin
          if (pf_issue_go) pf_issue_state <= ISSUE_SIZE;
        end
        ISSUE_SIZE: begin
          if (pf_req_load) begin
            pf_issue_state <= ISSUE_REQ;
            ctx_rd_valid   <= 1'b1;
          end else begin
            pf_issue_state <= ISSUE_IDLE;
          end
        end
        default: begin
          if (axw_rd_ready) begin
            pf_issue_state <= ISSUE_IDLE;
            ctx_rd_valid   <= 1'b0;
          end
        end
      endcase
    end
  end

  assign pf_drain_end = pf_draining && pf_desc_empty && pf_issue_state != ISSUE_REQ;

  mdk_greg #(
      .WIDTH(MDK_RING_IDX_W),
      .RESET(1)
  ) u_rd_idx (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(pf_drain_end || pf_req_done),
      .reg_d (pf_drain_end ? ctx_free_cons :
          pf_rd_idx + {{(MDK_RING_IDX_W - COUNT_W) {1'b0}}, pf_req_count}),
      .reg_q(pf_rd_idx)
  );

  assign pf_reads_idle = pf_desc_empty && (pf_issue_state == ISSUE_IDLE);

endmodule
