module mdk_axw_wr (
    clk,
    rst_n,
    act_wb_we,
    act_wb_addr,
    act_wb_data,
    axw_wb_rptr,
    wq_push,
    wq_kind,
    wq_row,
    wq_beats,
    wq_header,
    wq_ctx,
    wq_outcome,
    wq_full,
    ring_take,
    ring_data,
    ring_strb,
    ring_busy,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wuser,
    m_axi_wlast,
    wr_perr,
    wr_perr_row,
    wr_wq_err,
    wr_wq_err_row,
    wr_burst_done,
    wr_burst_perr,
    wr_idle
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_iface.vh"

  localparam integer CTX16_W = 16;
  localparam integer OUTB_W = 8;
  localparam integer BYTE_W = 8;
  localparam integer WQ_DEPTH = 8;
  localparam integer WQ_PTR_W = 3;
  localparam integer PTR_W = MDK_WB_ROW_W + 1;

  // kind and beat count stay in flops beside the register file, because they
  // set the number of W beats for an address that has already gone out
  localparam integer SHAPE_W = 2 + MDK_BEATS_W;
  localparam integer FIELDS_W = MDK_WB_ROW_W + 1 + CTX16_W + OUTB_W;
  localparam integer WQ_BYTES = (FIELDS_W + BYTE_W - 1) / BYTE_W;
  localparam integer WQ_DATA_W = WQ_BYTES * BYTE_W;
  localparam integer WQ_W = WQ_BYTES * (BYTE_W + 1);

  // write queue kinds
  localparam [1:0] WQ_RECORD = 2'd0;
  localparam [1:0] WQ_RING = 2'd1;
  localparam [1:0] WQ_RELEASE = 2'd2;

  input wire clk;
  input wire rst_n;

  // write buffer
  input wire act_wb_we;
  input wire [MDK_WB_ROW_W-1:0] act_wb_addr;
  input wire [MDK_BEAT_W-1:0] act_wb_data;
  output reg [PTR_W-1:0] axw_wb_rptr;

  // bursts in address order
  input wire wq_push;
  input wire [1:0] wq_kind;
  input wire [MDK_WB_ROW_W-1:0] wq_row;
  input wire [MDK_BEATS_W-1:0] wq_beats;
  input wire wq_header;
  input wire [CTX16_W-1:0] wq_ctx;
  input wire [OUTB_W-1:0] wq_outcome;
  output wire wq_full;
  // the ring unit holds the taken beat's data and strobes until ring_busy
  // falls, so they are not copied here
  input wire ring_take;
  input wire [MDK_DATA_W-1:0] ring_data;
  input wire [MDK_KEEP_W-1:0] ring_strb;
  output reg ring_busy;

  // write data channel
  output reg m_axi_wvalid;
  input wire m_axi_wready;
  output wire [MDK_DATA_W-1:0] m_axi_wdata;
  output wire [MDK_KEEP_W-1:0] m_axi_wstrb;
  output wire [MDK_KEEP_W-1:0] m_axi_wuser;
  output reg m_axi_wlast;

  // parity errors by beat and by record burst
  output wire wr_perr;
  output wire [MDK_WB_ROW_W-1:0] wr_perr_row;
  output wire wr_wq_err;
  output wire [WQ_PTR_W-1:0] wr_wq_err_row;
  output wire wr_burst_done;
  output wire wr_burst_perr;

  output wire wr_idle;

  // queue
  reg     [   WQ_DATA_W-1:0] wq_wbytes;
  reg     [        WQ_W-1:0] wq_wdata;
  wire    [        WQ_W-1:0] wq_rdata;
  reg     [   WQ_DATA_W-1:0] wq_rbytes;
  reg     [    WQ_BYTES-1:0] wq_rperr;
  wire                       wq_head_bad;
  wire                       wq_empty;
  wire                       wq_pop;
  reg     [      WQ_PTR_W:0] wq_wr_ptr;
  reg     [      WQ_PTR_W:0] wq_rd_ptr;
  wire    [      WQ_PTR_W:0] wq_rd_next;
  reg                        wq_fresh;
  wire    [        WQ_W-1:0] wq_ram_rdata;
  wire    [        WQ_W-1:0] wq_last;
  wire    [             1:0] wq_head_kind;
  wire    [MDK_WB_ROW_W-1:0] wq_head_row;
  wire    [ MDK_BEATS_W-1:0] wq_head_beats;
  wire                       wq_head_header;
  wire    [     CTX16_W-1:0] wq_head_ctx;
  wire    [      OUTB_W-1:0] wq_head_outcome;
  integer                    wq_write_byte;
  integer                    wq_read_byte;

  // fetch
  reg                        cur_valid;
  reg     [             1:0] cur_kind;
  reg     [MDK_WB_ROW_W-1:0] cur_row;
  reg     [ MDK_BEATS_W-1:0] cur_left;
  reg                        cur_header;
  reg                        cur_bad;
  wire    [     CTX16_W-1:0] cur_ctx;
  wire    [      OUTB_W-1:0] cur_outcome;
  wire                       cur_last;
  wire                       fetch_go;
  wire                       fetch_done;
  wire                       fetch_read;
  wire                       fetch_release;
  wire                       fetch_beat;

  // buffer read
  reg                        s2_valid;
  reg                        s2_ring;
  reg                        s2_last;
  reg                        s2_header;
  reg                        s2_bad;
  wire    [MDK_WB_ROW_W-1:0] s2_row;
  wire    [     CTX16_W-1:0] s2_ctx;
  wire    [      OUTB_W-1:0] s2_outcome;
  wire                       s2_move;
  wire    [  MDK_BEAT_W-1:0] wb_rdata;

  // header merge and parity check
  reg     [  MDK_BEAT_W-1:0] merged;
  reg     [   MDK_LANES-1:0] lane_perr;
  reg     [  MDK_KEEP_W-1:0] lane_parity;
  reg     [  MDK_DATA_W-1:0] w_data;
  reg     [  MDK_KEEP_W-1:0] w_user;
  reg     [  MDK_KEEP_W-1:0] w_strb;
  reg                        w_perr;
  reg                        w_burst_perr;
  reg                        w_ring;
  reg                        w_bad;
  wire    [MDK_WB_ROW_W-1:0] w_row;
  wire                       w_fire;
  integer                    check_lane;

  // queue entry with a parity bit per byte
  always @(*) begin
    wq_wbytes = {WQ_DATA_W{1'b0}};
    wq_wbytes[0+:FIELDS_W] = {wq_row, wq_header, wq_ctx, wq_outcome};
    for (wq_write_byte = 0; wq_write_byte < WQ_BYTES; wq_write_byte = wq_write_byte + 1) begin
      wq_wdata[wq_write_byte*(BYTE_W+1)+:BYTE_W+1] = {
        ~^wq_wbytes[wq_write_byte*BYTE_W+:BYTE_W], wq_wbytes[wq_write_byte*BYTE_W+:BYTE_W]
      };
    end
  end

  // the queue sits in a register file. its row at the next read pointer is
  // read every cycle, and an entry pushed on the edge that reads its row comes
  // from a copy of the last push
  assign wq_empty = wq_wr_ptr == wq_rd_ptr;
  assign wq_full = wq_wr_ptr == {~wq_rd_ptr[WQ_PTR_W], wq_rd_ptr[WQ_PTR_W-1:0]};
  assign wq_rd_next = wq_rd_ptr + {{WQ_PTR_W{1'b0}}, wq_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_wr_ptr <= {(WQ_PTR_W + 1) {1'b0}};
      wq_rd_ptr <= {(WQ_PTR_W + 1) {1'b0}};
      wq_fresh  <= 1'b0;
    end else begin
      if (wq_push) wq_wr_ptr <= wq_wr_ptr + 1'b1;
      wq_rd_ptr <= wq_rd_next;
      wq_fresh  <= wq_push && wq_wr_ptr[WQ_PTR_W-1:0] == wq_rd_next[WQ_PTR_W-1:0];
    end
  end

  mdk_ram_1r1w #(
      .WIDTH (WQ_W),
      .DEPTH (WQ_DEPTH),
      .ADDR_W(WQ_PTR_W),
      .MACRO ("fakeregfile_64x64")
  ) u_wq_ram (
      .clk      (clk),
      .ram_wen  (wq_push),
      .ram_waddr(wq_wr_ptr[WQ_PTR_W-1:0]),
      .ram_wdata(wq_wdata),
      .ram_ren  (1'b1),
      .ram_raddr(wq_rd_next[WQ_PTR_W-1:0]),
      .ram_rdata(wq_ram_rdata)
  );

  mdk_greg #(
      .WIDTH(WQ_W),
      .RESET(0)
  ) u_wq_last (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(wq_push),
      .reg_d (wq_wdata),
      .reg_q (wq_last)
  );

  assign wq_rdata = wq_fresh ? wq_last : wq_ram_rdata;

  // kind and beat count of every row
  mdk_reg_array #(
      .WIDTH(SHAPE_W),
      .ROWS (WQ_DEPTH),
      .PTR_W(WQ_PTR_W)
  ) u_shape (
      .clk          (clk),
      .rst_n        (rst_n),
      .array_load   (wq_push),
      .array_wr_ptr (wq_wr_ptr[WQ_PTR_W-1:0]),
      .array_wr_data({wq_kind, wq_beats}),
      .array_rd_ptr (wq_rd_ptr[WQ_PTR_W-1:0]),
      .array_rd_data({wq_head_kind, wq_head_beats})
  );

  always @(*) begin
    for (wq_read_byte = 0; wq_read_byte < WQ_BYTES; wq_read_byte = wq_read_byte + 1) begin
      wq_rbytes[wq_read_byte*BYTE_W+:BYTE_W] = wq_rdata[wq_read_byte*(BYTE_W+1)+:BYTE_W];
      wq_rperr[wq_read_byte] = ~^wq_rdata[wq_read_byte*(BYTE_W+1)+:BYTE_W+1];
    end
  end

  assign {wq_head_row, wq_head_header, wq_head_ctx, wq_head_outcome} = wq_rbytes[0+:FIELDS_W];
  assign wq_head_bad = |wq_rperr;

  // one report per failed entry, at its pop
  assign wr_wq_err = wq_pop && wq_head_bad;
  assign wr_wq_err_row = wq_rd_ptr[WQ_PTR_W-1:0];

  // fetch
  assign cur_last = cur_left == {{(MDK_BEATS_W - 1) {1'b0}}, 1'b1};
  assign fetch_go = cur_valid && (cur_kind == WQ_RELEASE || !s2_valid || s2_move);
  assign fetch_read = fetch_go && cur_kind == WQ_RECORD;
  assign fetch_release = fetch_go && cur_kind == WQ_RELEASE;
  assign fetch_done = fetch_go && (cur_kind != WQ_RECORD || cur_last);
  assign fetch_beat = fetch_go && !fetch_release;
  assign wq_pop = !wq_empty && (!cur_valid || fetch_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid  <= 1'b0;
      cur_kind   <= WQ_RECORD;
      cur_row    <= {MDK_WB_ROW_W{1'b0}};
      cur_left   <= {MDK_BEATS_W{1'b0}};
      cur_header <= 1'b0;
      cur_bad    <= 1'b0;
    end else if (wq_pop) begin
      cur_valid  <= 1'b1;
      cur_kind   <= wq_head_kind;
      cur_row    <= wq_head_row;
      cur_left   <= wq_head_beats;
      cur_header <= wq_head_header;
      cur_bad    <= wq_head_bad;
    end else if (fetch_done) begin
      cur_valid <= 1'b0;
    end else if (fetch_read) begin
      cur_row    <= cur_row + 1'b1;
      cur_left   <= cur_left - 1'b1;
      cur_header <= 1'b0;
    end
  end

  mdk_greg #(
      .WIDTH(CTX16_W + OUTB_W),
      .RESET(0)
  ) u_cur_fields (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(wq_pop),
      .reg_d ({wq_head_ctx, wq_head_outcome}),
      .reg_q ({cur_ctx, cur_outcome})
  );

  // a row is free once its read is issued, because the RAM output register
  // holds the data until the beat moves on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) axw_wb_rptr <= {PTR_W{1'b0}};
    else if (fetch_read) axw_wb_rptr <= axw_wb_rptr + 1'b1;
    else if (fetch_release) axw_wb_rptr <= axw_wb_rptr + {{(PTR_W - MDK_BEATS_W) {1'b0}}, cur_left};
  end

  // write buffer
  mdk_ram_1r1w #(
      .WIDTH (MDK_BEAT_W),
      .DEPTH (MDK_WB_ROWS),
      .ADDR_W(MDK_WB_ROW_W),
      .MACRO ("fakeregfile_128x64")
  ) u_wb_ram (
      .clk      (clk),
      .ram_wen  (act_wb_we),
      .ram_waddr(act_wb_addr),
      .ram_wdata(act_wb_data),
      .ram_ren  (fetch_read),
      .ram_raddr(cur_row),
      .ram_rdata(wb_rdata)
  );

  // read stage
  assign s2_move = s2_valid && (!m_axi_wvalid || m_axi_wready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid  <= 1'b0;
      s2_ring   <= 1'b0;
      s2_last   <= 1'b0;
      s2_header <= 1'b0;
      s2_bad    <= 1'b0;
    end else if (fetch_beat) begin
      s2_valid  <= 1'b1;
      s2_ring   <= cur_kind == WQ_RING;
      s2_last   <= cur_kind == WQ_RING || cur_last;
      s2_header <= cur_kind == WQ_RECORD && cur_header;
      s2_bad    <= cur_kind == WQ_RECORD && cur_bad;
    end else if (s2_move) begin
      s2_valid <= 1'b0;
    end
  end

  mdk_greg #(
      .WIDTH(MDK_WB_ROW_W + CTX16_W + OUTB_W),
      .RESET(0)
  ) u_s2_fields (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(fetch_beat),
      .reg_d ({cur_row, cur_ctx, cur_outcome}),
      .reg_q ({s2_row, s2_ctx, s2_outcome})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ring_busy <= 1'b0;
    else if (ring_take) ring_busy <= 1'b1;
    else if (s2_move && s2_ring) ring_busy <= 1'b0;
  end

  // header bytes 12 to 14 take the final context and outcome with fresh
  // parity, so their check passes by construction. a ring beat shares the
  // lane parity trees and takes the tree output as its user bits
  always @(*) begin
    merged = wb_rdata;
    if (s2_header) begin
      merged[MDK_HDR_CTX*MDK_LANE_W+:MDK_LANE_W] = {~^s2_ctx[BYTE_W-1:0], s2_ctx[BYTE_W-1:0]};
      merged[(MDK_HDR_CTX+1)*MDK_LANE_W+:MDK_LANE_W] = {
        ~^s2_ctx[CTX16_W-1:BYTE_W], s2_ctx[CTX16_W-1:BYTE_W]
      };
      merged[MDK_HDR_OUTCOME*MDK_LANE_W+:MDK_LANE_W] = {~^s2_outcome, s2_outcome};
    end
    for (check_lane = 0; check_lane < MDK_LANES; check_lane = check_lane + 1) begin
      w_data[check_lane*BYTE_W+:BYTE_W] = s2_ring ? ring_data[check_lane*BYTE_W+:BYTE_W]
          : merged[check_lane*MDK_LANE_W+:BYTE_W];
      lane_parity[check_lane] = ~^w_data[check_lane*BYTE_W+:BYTE_W];
      lane_perr[check_lane] = lane_parity[check_lane] != merged[check_lane*MDK_LANE_W+BYTE_W];
      w_user[check_lane] = (s2_ring || s2_bad) ? lane_parity[check_lane]
          : merged[check_lane*MDK_LANE_W+BYTE_W];
    end
  end

  // a record burst whose queue entry failed may read the wrong rows, so it
  // goes out with every strobe low and its lane checks are not reported
  always @(*) begin
    if (s2_ring) w_strb = ring_strb;
    else if (s2_bad) w_strb = {MDK_KEEP_W{1'b0}};
    else w_strb = {MDK_KEEP_W{1'b1}};
  end

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
      m_axi_wlast  <= 1'b0;
      w_perr       <= 1'b0;
      w_ring       <= 1'b0;
      w_bad        <= 1'b0;
    end else if (s2_move) begin
      m_axi_wvalid <= 1'b1;
      m_axi_wlast  <= s2_last;
      w_perr       <= !s2_ring && !s2_bad && |lane_perr;
      w_ring       <= s2_ring;
      w_bad        <= s2_bad;
    end else if (m_axi_wready) begin
      m_axi_wvalid <= 1'b0;
    end
  end

  mdk_greg #(
      .WIDTH(MDK_DATA_W + 2 * MDK_KEEP_W + MDK_WB_ROW_W),
      .RESET(0)
  ) u_w_data (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(s2_move),
      .reg_d ({w_data, w_user, w_strb, s2_row}),
      .reg_q ({m_axi_wdata, m_axi_wuser, m_axi_wstrb, w_row})
  );

  // parity errors by beat for the log, by record burst for the tracker
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign wr_perr = w_fire && w_perr;
  assign wr_perr_row = w_row;
  assign wr_burst_done = w_fire && m_axi_wlast && !w_ring;
  assign wr_burst_perr = w_burst_perr || w_perr || w_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_burst_perr <= 1'b0;
    else if (w_fire) w_burst_perr <= !m_axi_wlast && wr_burst_perr;
  end

  assign wr_idle = wq_empty && !cur_valid && !s2_valid && !m_axi_wvalid && !ring_busy;

endmodule
