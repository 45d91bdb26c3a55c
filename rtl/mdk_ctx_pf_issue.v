module mdk_ctx_pf_issue (
    clk,
    rst_n,
    csr_run,
    csr_free_base,
    csr_free_log2,
    csr_free_prod,
    prefetch_need,
    prefetch_stop,
    ctx_pf_stopped,
    prefetch_draining,
    prefetch_ram_count,
    ctx_free_cons,
    prefetch_descriptor_full,
    prefetch_descriptor_empty,
    ctx_rd_valid,
    axw_rd_ready,
    ctx_rd_addr,
    ctx_rd_len,
    prefetch_request_done,
    prefetch_request_last,
    prefetch_mask,
    prefetch_small,
    prefetch_capacity,
    prefetch_inflight,
    prefetch_issue_state,
    prefetch_drain_end,
    prefetch_reads_idle
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_ring.vh"
  `include "mdk_iface.vh"

  localparam integer PTR_W = MDK_PF_W + 1;
  localparam integer SIZE_W = MDK_RING_IDX_W + 1;
  localparam integer COUNT_W = MDK_PF_W + 2;
  localparam integer LANE_W = 2;
  localparam [COUNT_W-1:0] PREFETCH_CAPACITY = MDK_PF_ENTRIES[COUNT_W-1:0];
  localparam integer PAGE_SLOTS_INT = MDK_AXI_4K / 8;
  localparam [COUNT_W-1:0] PAGE_SLOTS = PAGE_SLOTS_INT[COUNT_W-1:0];

  localparam [1:0] ISSUE_IDLE = 2'd0;
  localparam [1:0] ISSUE_SIZE = 2'd1;
  localparam [1:0] ISSUE_REQUEST = 2'd2;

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
  input wire prefetch_need;
  input wire prefetch_stop;
  input wire ctx_pf_stopped;
  input wire prefetch_draining;
  input wire [PTR_W-1:0] prefetch_ram_count;
  input wire [MDK_RING_IDX_W-1:0] ctx_free_cons;
  input wire prefetch_descriptor_full;
  input wire prefetch_descriptor_empty;

  // free ring reads
  output reg ctx_rd_valid;
  input wire axw_rd_ready;
  output wire [MDK_ADDR_W-1:0] ctx_rd_addr;
  output wire [7:0] ctx_rd_len;
  output wire prefetch_request_done;
  output wire [LANE_W-1:0] prefetch_request_last;

  // ring geometry and state
  output wire [MDK_RING_IDX_W-1:0] prefetch_mask;
  output wire prefetch_small;
  output wire [COUNT_W-1:0] prefetch_capacity;
  output wire [COUNT_W-1:0] prefetch_inflight;
  output reg [1:0] prefetch_issue_state;
  output wire prefetch_drain_end;
  output wire prefetch_reads_idle;

  wire [        SIZE_W-1:0] prefetch_size;
  wire [MDK_RING_IDX_W-1:0] prefetch_read_idx;
  wire [MDK_RING_IDX_W-1:0] prefetch_available;
  wire [MDK_RING_IDX_W-1:0] prefetch_slot;
  wire [        SIZE_W-1:0] prefetch_to_end;
  wire [       COUNT_W-1:0] prefetch_available_s1;
  wire [       COUNT_W-1:0] prefetch_room_s1;
  wire [       COUNT_W-1:0] prefetch_to_end_s1;
  wire [    MDK_ADDR_W-1:3] prefetch_addr_s1;
  wire [       COUNT_W-1:0] prefetch_to_page;
  wire [       COUNT_W-1:0] prefetch_room_limit;
  wire [       COUNT_W-1:0] prefetch_ring_limit;
  wire [       COUNT_W-1:0] prefetch_count;
  // the last lane stays below 4 * 128, so its top bit is never used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       COUNT_W-1:0] prefetch_last_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       COUNT_W-1:0] prefetch_request_count;
  wire                      prefetch_request_load;
  wire                      prefetch_issue_go;

  // ring geometry
  assign prefetch_size = {{(SIZE_W - 1) {1'b0}}, 1'b1} << csr_free_log2;
  assign prefetch_mask = prefetch_size[MDK_RING_IDX_W-1:0] - 1'b1;
  assign prefetch_available = csr_free_prod - prefetch_read_idx;
  assign prefetch_inflight = prefetch_read_idx[COUNT_W-1:0] - ctx_free_cons[COUNT_W-1:0];
  assign prefetch_slot = prefetch_read_idx & prefetch_mask;
  assign prefetch_to_end = prefetch_size - {1'b0, prefetch_slot};

  // a two-entry ring leaves only two lanes in use, so it gets half the FIFO
  assign prefetch_small = prefetch_mask[1:0] == 2'b01;
  assign prefetch_capacity = prefetch_small ? {1'b0, PREFETCH_CAPACITY[COUNT_W-1:1]} :
      PREFETCH_CAPACITY;

  // after a read error no read starts until every burst of the failed batch
  // has come back, so nothing arrives out of turn
  assign prefetch_issue_go = (prefetch_issue_state == ISSUE_IDLE) && (csr_run || prefetch_need) &&
      !prefetch_stop &&
      !ctx_pf_stopped &&
      !prefetch_draining && !prefetch_descriptor_full &&
          (prefetch_available != {MDK_RING_IDX_W{1'b0}});

  // sizing, first step
  mdk_greg #(
      .WIDTH(3 * COUNT_W + MDK_ADDR_W - 3),
      .RESET(1)
  ) u_size (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(prefetch_issue_go),
      .reg_d({
        (|prefetch_available[MDK_RING_IDX_W-1:COUNT_W-1]) ? PREFETCH_CAPACITY :
            prefetch_available[COUNT_W-1:0],
        prefetch_capacity - {1'b0, prefetch_ram_count} - prefetch_inflight,
        (|prefetch_to_end[SIZE_W-1:COUNT_W-1]) ? PREFETCH_CAPACITY : prefetch_to_end[COUNT_W-1:0],
        csr_free_base[MDK_ADDR_W-1:3] + {{(MDK_ADDR_W - MDK_RING_IDX_W - 3) {1'b0}}, prefetch_slot}
      }),
      .reg_q({prefetch_available_s1, prefetch_room_s1, prefetch_to_end_s1, prefetch_addr_s1})
  );

  // sizing, second step
  assign prefetch_to_page = PAGE_SLOTS - {1'b0, prefetch_addr_s1[11:3]};
  assign prefetch_room_limit = (prefetch_available_s1 < prefetch_room_s1) ? prefetch_available_s1 :
      prefetch_room_s1;
  assign prefetch_ring_limit = (prefetch_to_end_s1 < prefetch_to_page) ? prefetch_to_end_s1 :
      prefetch_to_page;
  assign prefetch_count = (prefetch_room_limit < prefetch_ring_limit) ? prefetch_room_limit :
      prefetch_ring_limit;
  assign prefetch_last_lane = {{(COUNT_W - 2) {1'b0}}, prefetch_addr_s1[4:3]} + prefetch_count -
      1'b1;

  // the sizing registers hold still while a request waits
  assign ctx_rd_addr = {prefetch_addr_s1[MDK_ADDR_W-1:5], 5'b00000};
  assign prefetch_request_done = ctx_rd_valid && axw_rd_ready;

  assign prefetch_request_load = prefetch_issue_state == ISSUE_SIZE &&
      prefetch_count != {COUNT_W{1'b0}} &&
      !ctx_pf_stopped && !prefetch_draining;

  mdk_greg #(
      .WIDTH(8 + COUNT_W + LANE_W),
      .RESET(1)
  ) u_request (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(prefetch_request_load),
      .reg_d({
        {1'b0, prefetch_last_lane[COUNT_W-2:2]}, prefetch_count, prefetch_last_lane[LANE_W-1:0]
      }),
      .reg_q({ctx_rd_len, prefetch_request_count, prefetch_request_last})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_issue_state <= ISSUE_IDLE;
      ctx_rd_valid <= 1'b0;
    end else begin
      case (prefetch_issue_state)
        ISSUE_IDLE: begin
          if (prefetch_issue_go) prefetch_issue_state <= ISSUE_SIZE;
        end
        ISSUE_SIZE: begin
          if (prefetch_request_load) begin
            prefetch_issue_state <= ISSUE_REQUEST;
            ctx_rd_valid <= 1'b1;
          end else begin
            prefetch_issue_state <= ISSUE_IDLE;
          end
        end
        default: begin
          if (axw_rd_ready) begin
            prefetch_issue_state <= ISSUE_IDLE;
            ctx_rd_valid <= 1'b0;
          end
        end
      endcase
    end
  end

  assign prefetch_drain_end = prefetch_draining && prefetch_descriptor_empty &&
      prefetch_issue_state != ISSUE_REQUEST;

  mdk_greg #(
      .WIDTH(MDK_RING_IDX_W),
      .RESET(1)
  ) u_read_idx (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(prefetch_drain_end || prefetch_request_done),
      .reg_d (prefetch_drain_end ? ctx_free_cons :
          prefetch_read_idx + {{(MDK_RING_IDX_W - COUNT_W) {1'b0}}, prefetch_request_count}),
      .reg_q(prefetch_read_idx)
  );

  assign prefetch_reads_idle = prefetch_descriptor_empty && (prefetch_issue_state == ISSUE_IDLE);

endmodule
