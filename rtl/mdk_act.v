module mdk_act (
    clk,
    rst_n,
    csr_rs_count,
    csr_rs_type,
    csr_rs_len,
    csr_prof_k,
    csr_prof_qmean,
    csr_prof_nocall,
    csr_prof_minlen,
    csr_prof_mask,
    csr_prof_action,
    pair_res_valid,
    pair_res_ctx,
    pair_res_profile,
    pair_res_route,
    pair_res_one_mm,
    pair_res_perr,
    pair_res_seq,
    pair_res_key,
    adp_res_valid,
    adp_res_len,
    adp_res_trimmed,
    adp_res_perr,
    rbuf_hd_valid,
    rbuf_hd_beats,
    act_rd_start,
    act_prs_k,
    prs_rp_valid,
    prs_rp_data,
    prs_rp_sop,
    prs_rp_eop,
    prs_rp_tag,
    prs_rp_pos,
    prs_st_valid,
    prs_st_qsum,
    prs_st_nocall,
    prs_st_umi,
    prs_st_perr,
    act_wb_we,
    act_wb_addr,
    act_wb_data,
    axw_wb_rptr,
    act_cmt_valid,
    ctx_cmt_ready,
    act_cmt_ctx,
    act_cmt_outcome,
    act_cmt_beats,
    act_cmt_row,
    act_cmt_inc_pass,
    act_cmt_inc_fail,
    act_cmt_inc_one_mm,
    act_cmt_inc_trim,
    act_cmt_q30,
    act_cmt_yield,
    act_cmt_ss_valid,
    act_cmt_ss_key,
    act_cmt_seq,
    act_err_valid,
    act_err_src,
    act_err_index,
    act_err_seq,
    act_idle
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"

  localparam integer RS_COUNT_W = MDK_SEG_IDX_W + 1;
  localparam integer RS_TYPE_W = MDK_SEGS * MDK_SEG_TYPE_W;
  localparam integer RS_LEN_W = MDK_SEGS * MDK_SEG_LEN_W;
  localparam integer HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam integer TAGS_W = MDK_LANES * MDK_TAG_W;
  localparam integer POSS_W = MDK_LANES * MDK_POS_W;
  localparam integer UMI_W = MDK_UMI_MAX * MDK_LANE_W;
  localparam integer OUTB_W = 8;
  localparam integer READS = 2;
  localparam integer NEED_W = MDK_QUAL_W + MDK_K_W;
  localparam integer COUNT_W = 6;
  localparam integer FILL_W = 5;
  localparam integer COPY_LANES = 2 + MDK_HDR_READ_ID_BYTES;
  localparam integer COPY_W = COPY_LANES * MDK_LANE_W;
  localparam integer PAIR_W = MDK_CTX_W + MDK_PROFILE_W + MDK_ROUTE_W + 2;
  localparam integer ADP_W = READS * MDK_POS_W + READS + 1;
  localparam integer FIFO_CNT_W = MDK_INFLIGHT_W;

  // Four records may sit between start and commit, which covers the
  // start-to-commit latency of back-to-back 4-beat records. The key queue also
  // holds the records that wait for their start and the one at the commit port.
  localparam integer SLOTS = 4;
  localparam integer SLOT_W = 2;
  localparam integer KEY_DEPTH = MDK_INFLIGHT + SLOTS + 1;
  localparam integer KEY_CNT_W = MDK_INFLIGHT_W;
  localparam integer PTR_W = SLOT_W + 1;
  localparam integer OCC_W = 9;
  localparam [OCC_W-1:0] WB_ROWS = MDK_WB_ROWS[OCC_W-1:0];
  localparam [PTR_W-1:0] SLOTS_FULL = SLOTS[PTR_W-1:0];

  // Three copied headers cover the records between start and header write
  // at full rate, so a fourth record waits for its start.
  localparam integer COPIES = 3;
  localparam integer COPY_IDX_W = 2;
  localparam [PTR_W-1:0] COPIES_FULL = COPIES[PTR_W-1:0];
  localparam integer COPY_LAST_INDEX = COPIES - 1;
  localparam [COPY_IDX_W-1:0] COPY_LAST = COPY_LAST_INDEX[COPY_IDX_W-1:0];

  input wire clk;
  input wire rst_n;

  // configuration
  input wire [RS_COUNT_W-1:0] csr_rs_count;
  input wire [RS_TYPE_W-1:0] csr_rs_type;
  input wire [RS_LEN_W-1:0] csr_rs_len;
  input wire [MDK_PROFILES*MDK_K_W-1:0] csr_prof_k;
  input wire [MDK_PROFILES*MDK_QUAL_W-1:0] csr_prof_qmean;
  input wire [MDK_PROFILES*MDK_NOCALL_W-1:0] csr_prof_nocall;
  input wire [MDK_PROFILES*MDK_POS_W-1:0] csr_prof_minlen;
  input wire [MDK_PROFILES-1:0] csr_prof_mask;
  input wire [MDK_PROFILES*MDK_ACTION_W-1:0] csr_prof_action;

  // decisions
  input wire pair_res_valid;
  input wire [MDK_CTX_W-1:0] pair_res_ctx;
  input wire [MDK_PROFILE_W-1:0] pair_res_profile;
  input wire [MDK_ROUTE_W-1:0] pair_res_route;
  input wire pair_res_one_mm;
  input wire pair_res_perr;
  input wire [MDK_SEQ_W-1:0] pair_res_seq;
  input wire [HALVES_W-1:0] pair_res_key;

  // adapter results
  input wire adp_res_valid;
  input wire [READS*MDK_POS_W-1:0] adp_res_len;
  input wire [READS-1:0] adp_res_trimmed;
  input wire adp_res_perr;

  // read pass
  input wire rbuf_hd_valid;
  input wire [MDK_BEATS_W-1:0] rbuf_hd_beats;
  output reg act_rd_start;
  output reg [MDK_K_W-1:0] act_prs_k;
  input wire prs_rp_valid;
  input wire [MDK_BEAT_W-1:0] prs_rp_data;
  input wire prs_rp_sop;
  input wire prs_rp_eop;
  input wire [TAGS_W-1:0] prs_rp_tag;
  input wire [POSS_W-1:0] prs_rp_pos;
  input wire prs_st_valid;
  input wire [READS*MDK_QSUM_W-1:0] prs_st_qsum;
  input wire [READS*MDK_NOCALL_W-1:0] prs_st_nocall;
  input wire [UMI_W-1:0] prs_st_umi;
  input wire prs_st_perr;

  // write buffer
  output wire act_wb_we;
  output wire [MDK_WB_ROW_W-1:0] act_wb_addr;
  output wire [MDK_BEAT_W-1:0] act_wb_data;
  input wire [MDK_WB_ROW_W:0] axw_wb_rptr;

  // commit request
  output wire act_cmt_valid;
  input wire ctx_cmt_ready;
  output wire [MDK_CTX_W-1:0] act_cmt_ctx;
  output wire [OUTB_W-1:0] act_cmt_outcome;
  output wire [MDK_BEATS_W-1:0] act_cmt_beats;
  output wire [MDK_WB_ROW_W-1:0] act_cmt_row;
  output wire act_cmt_inc_pass;
  output wire act_cmt_inc_fail;
  output wire act_cmt_inc_one_mm;
  output wire act_cmt_inc_trim;
  output wire [MDK_POS_W-1:0] act_cmt_q30;
  output wire [MDK_POS_W-1:0] act_cmt_yield;
  output wire act_cmt_ss_valid;
  output wire [HALVES_W-1:0] act_cmt_ss_key;
  output wire [MDK_SEQ_W-1:0] act_cmt_seq;

  // error report and status
  output reg act_err_valid;
  output wire [MDK_ERR_SRC_W-1:0] act_err_src;
  output reg [MDK_ERR_INDEX_W-1:0] act_err_index;
  output reg [MDK_SEQ_W-1:0] act_err_seq;
  output wire act_idle;

  // template reads of the read structure
  reg     [    READS-1:0] cfg_present;
  reg     [MDK_POS_W-1:0] cfg_len0;
  reg     [MDK_POS_W-1:0] cfg_len1;
  reg     [    READS-1:0] rs_present;
  reg     [MDK_POS_W-1:0] rs_len0;
  reg     [MDK_POS_W-1:0] rs_len1;
  integer                 seg;

  always @* begin
    rs_present = {READS{1'b0}};
    rs_len0    = {MDK_POS_W{1'b0}};
    rs_len1    = {MDK_POS_W{1'b0}};
    for (seg = 0; seg < MDK_SEGS; seg = seg + 1) begin
      if (seg < csr_rs_count &&
          csr_rs_type[seg*MDK_SEG_TYPE_W+:MDK_SEG_TYPE_W] == MDK_SEG_TEMPLATE) begin
        if (!rs_present[0]) begin
          rs_present[0] = 1'b1;
          rs_len0       = csr_rs_len[seg*MDK_SEG_LEN_W+:MDK_SEG_LEN_W];
        end else if (!rs_present[1]) begin
          rs_present[1] = 1'b1;
          rs_len1       = csr_rs_len[seg*MDK_SEG_LEN_W+:MDK_SEG_LEN_W];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_present <= {READS{1'b0}};
      cfg_len0    <= {MDK_POS_W{1'b0}};
      cfg_len1    <= {MDK_POS_W{1'b0}};
    end else begin
      cfg_present <= rs_present;
      cfg_len0    <= rs_len0;
      cfg_len1    <= rs_len1;
    end
  end

  // result queues
  wire                  start;
  wire                  pair_empty;
  wire [    PAIR_W-1:0] pair_head;
  wire                  adp_empty;
  wire [     ADP_W-1:0] adp_head;
  wire                  key_pop;
  wire [  HALVES_W-1:0] key_head;
  wire [FIFO_CNT_W-1:0] pair_count;

  // The other queue levels are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  pair_full;
  wire                  adp_full;
  wire [FIFO_CNT_W-1:0] adp_count;
  wire                  key_full;
  wire                  key_empty;
  wire [ KEY_CNT_W-1:0] key_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [    PAIR_W-1:0] pair_word;

  assign pair_word = {
    pair_res_ctx, pair_res_profile, pair_res_route, pair_res_one_mm, pair_res_perr
  };

  mdk_fifo #(
      .WIDTH(PAIR_W),
      .DEPTH(MDK_INFLIGHT),
      .CNT_W(FIFO_CNT_W)
  ) u_pair_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(pair_res_valid),
      .fifo_wdata(pair_word),
      .fifo_full(pair_full),
      .fifo_pop(start),
      .fifo_rdata(pair_head),
      .fifo_empty(pair_empty),
      .fifo_count(pair_count)
  );

  // The key is read only at commit, so it waits in a queue of its own.
  mdk_fifo #(
      .WIDTH(HALVES_W),
      .DEPTH(KEY_DEPTH),
      .CNT_W(KEY_CNT_W)
  ) u_key_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (pair_res_valid),
      .fifo_wdata(pair_res_key),
      .fifo_full (key_full),
      .fifo_pop  (key_pop),
      .fifo_rdata(key_head),
      .fifo_empty(key_empty),
      .fifo_count(key_count)
  );

  mdk_fifo #(
      .WIDTH(ADP_W),
      .DEPTH(MDK_INFLIGHT),
      .CNT_W(FIFO_CNT_W)
  ) u_adp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (adp_res_valid),
      .fifo_wdata({adp_res_len, adp_res_trimmed, adp_res_perr}),
      .fifo_full (adp_full),
      .fifo_pop  (start),
      .fifo_rdata(adp_head),
      .fifo_empty(adp_empty),
      .fifo_count(adp_count)
  );

  wire [      MDK_CTX_W-1:0] head_ctx;
  wire [  MDK_PROFILE_W-1:0] head_profile;
  wire [    MDK_ROUTE_W-1:0] head_route;
  wire                       head_one_mm;
  wire                       head_pair_perr;
  wire [      MDK_SEQ_W-1:0] head_seq;
  wire [READS*MDK_POS_W-1:0] head_len;
  wire [          READS-1:0] head_trimmed;
  wire                       head_adp_perr;

  assign {head_ctx, head_profile, head_route, head_one_mm, head_pair_perr} = pair_head;

  // Sequence numbers of good records are consecutive, so only the newest one
  // is kept and the head's number is counted back from it.
  reg [MDK_SEQ_W-1:0] tail_seq;

  always @(posedge clk) begin
    if (pair_res_valid) tail_seq <= pair_res_seq;
  end

  assign head_seq = tail_seq - {{(MDK_SEQ_W - FIFO_CNT_W) {1'b0}}, pair_count} + 1'b1;
  assign {head_len, head_trimmed, head_adp_perr} = adp_head;

  // profile of the head record
  wire [     MDK_K_W-1:0] head_k;
  wire [   MDK_POS_W-1:0] head_minlen;
  wire                    head_mask;
  wire [MDK_ACTION_W-1:0] head_action;
  wire                    head_quar;
  wire [   MDK_POS_W-1:0] head_trim0;
  wire [   MDK_POS_W-1:0] head_trim1;
  wire                    head_trimmed_any;
  wire                    head_len_fail;

  assign head_k = csr_prof_k[head_profile*MDK_K_W+:MDK_K_W];
  assign head_minlen = csr_prof_minlen[head_profile*MDK_POS_W+:MDK_POS_W];
  assign head_mask = csr_prof_mask[head_profile];
  assign head_action = csr_prof_action[head_profile*MDK_ACTION_W+:MDK_ACTION_W];

  // A record quarantined at start keeps every base.
  assign head_quar = head_pair_perr || head_adp_perr;
  assign head_trim0 = !cfg_present[0] ? {MDK_POS_W{1'b0}} :
      head_quar ? cfg_len0 : head_len[0+:MDK_POS_W];
  assign head_trim1 = !cfg_present[1] ? {MDK_POS_W{1'b0}} :
      head_quar ? cfg_len1 : head_len[MDK_POS_W+:MDK_POS_W];
  assign head_trimmed_any = !head_quar && |(head_trimmed & cfg_present);

  // The length test needs only the trimmed lengths, so it is done at start.
  assign head_len_fail = !head_quar &&
      ((cfg_present[0] && (head_trim0 < head_minlen)) ||
       (cfg_present[1] && (head_trim1 < head_minlen)));

  // slot pointers
  reg  [PTR_W-1:0] start_ptr;
  reg  [PTR_W-1:0] rp_ptr;
  reg  [PTR_W-1:0] st_ptr;
  reg  [PTR_W-1:0] hdr_ptr;
  reg  [PTR_W-1:0] cmt_ptr;
  wire [PTR_W-1:0] slots_used;
  wire [PTR_W-1:0] headers_due;

  assign slots_used  = start_ptr - cmt_ptr;
  assign headers_due = start_ptr - hdr_ptr;

  // start
  reg  [MDK_BEATS_W-1:0] rd_left;
  reg  [      OCC_W-1:0] occupied;
  reg  [      OCC_W-1:0] reserved;
  wire [      OCC_W-1:0] room_need;

  assign room_need = occupied + {{(OCC_W - MDK_BEATS_W) {1'b0}}, rbuf_hd_beats};
  assign start = !pair_empty && !adp_empty && rbuf_hd_valid &&
      (rd_left == {MDK_BEATS_W{1'b0}}) && (slots_used != SLOTS_FULL) &&
      (headers_due != COPIES_FULL) && (room_need <= WB_ROWS);

  // accumulator interface
  wire                     acc_alloc;
  wire [       SLOT_W-1:0] acc_alloc_slot;
  wire [ MDK_WB_ROW_W-1:0] acc_alloc_row;
  wire                     acc_close;
  wire [       SLOT_W-1:0] acc_close_slot;
  wire [    MDK_POS_W-1:0] acc_close_bytes;
  wire [    MDK_POS_W-1:0] acc_close_q30;
  wire [   MDK_WB_ROW_W:0] acc_wptr;
  wire [      COUNT_W-1:0] acc_open_rows;
  wire [       SLOT_W-1:0] wb_slot;
  wire                     wb_hdr;
  wire                     wb_bad;

  // slot storage
  reg  [    MDK_CTX_W-1:0] ring_ctx        [0:SLOTS-1];
  reg  [MDK_PROFILE_W-1:0] ring_profile    [0:SLOTS-1];
  reg  [  MDK_ROUTE_W-1:0] ring_route      [0:SLOTS-1];
  reg                      ring_one_mm     [0:SLOTS-1];
  reg                      ring_quar       [0:SLOTS-1];
  reg  [    MDK_POS_W-1:0] ring_trim0      [0:SLOTS-1];
  reg  [    MDK_POS_W-1:0] ring_trim1      [0:SLOTS-1];
  reg                      ring_trimmed    [0:SLOTS-1];
  reg                      ring_mask       [0:SLOTS-1];
  reg  [ MDK_ACTION_W-1:0] ring_action     [0:SLOTS-1];
  reg                      ring_len_fail   [0:SLOTS-1];
  reg  [  MDK_BEATS_W-1:0] ring_beats      [0:SLOTS-1];
  reg  [ MDK_WB_ROW_W-1:0] ring_row        [0:SLOTS-1];
  reg  [    MDK_POS_W-1:0] ring_bytes      [0:SLOTS-1];
  reg  [    MDK_POS_W-1:0] ring_q30        [0:SLOTS-1];
  reg  [       OUTB_W-1:0] ring_outcome    [0:SLOTS-1];
  reg                      ring_to_undet   [0:SLOTS-1];

  reg  [        SLOTS-1:0] slot_body_done;
  reg  [        SLOTS-1:0] slot_hdr_done;
  reg  [        SLOTS-1:0] slot_out_perr;

  wire [       SLOT_W-1:0] start_slot;
  wire [       SLOT_W-1:0] rp_slot;
  wire [       SLOT_W-1:0] st_slot;
  wire [       SLOT_W-1:0] hdr_slot;
  wire [       SLOT_W-1:0] cmt_slot;
  wire                     rp_take;
  wire                     hdr_load;
  wire                     pre_we;
  wire [       SLOT_W-1:0] pre_slot;
  wire [       OUTB_W-1:0] pre_outcome;
  wire                     pre_to_undet;
  wire                     cmt_load;

  assign start_slot = start_ptr[SLOT_W-1:0];
  assign rp_slot = rp_ptr[SLOT_W-1:0];
  assign st_slot = st_ptr[SLOT_W-1:0];
  assign hdr_slot = hdr_ptr[SLOT_W-1:0];
  assign cmt_slot = cmt_ptr[SLOT_W-1:0];
  assign rp_take = prs_rp_valid && prs_rp_sop;

  // profile thresholds of the record whose statistics arrive
  wire [MDK_PROFILE_W-1:0] st_profile;
  wire [      MDK_K_W-1:0] st_k;
  wire [   MDK_QUAL_W-1:0] st_qmean;
  wire [ MDK_NOCALL_W-1:0] st_nocall_max;
  wire [       NEED_W-1:0] st_k_wide;
  wire [       NEED_W-1:0] st_qmean_wide;
  wire [ READS*NEED_W-1:0] st_need;

  assign st_profile = ring_profile[st_slot];
  assign st_k = csr_prof_k[st_profile*MDK_K_W+:MDK_K_W];
  assign st_qmean = csr_prof_qmean[st_profile*MDK_QUAL_W+:MDK_QUAL_W];
  assign st_nocall_max = csr_prof_nocall[st_profile*MDK_NOCALL_W+:MDK_NOCALL_W];
  assign st_k_wide = {{(NEED_W - MDK_K_W) {1'b0}}, st_k};
  assign st_qmean_wide = {{(NEED_W - MDK_QUAL_W) {1'b0}}, st_qmean};
  assign st_need[0+:NEED_W] = st_qmean_wide *
      (({{(MDK_POS_W - MDK_K_W) {1'b0}}, st_k} < cfg_len0) ? st_k_wide :
      {{(NEED_W - MDK_K_W) {1'b0}}, cfg_len0[MDK_K_W-1:0]});
  assign st_need[NEED_W+:NEED_W] = st_qmean_wide *
      (({{(MDK_POS_W - MDK_K_W) {1'b0}}, st_k} < cfg_len1) ? st_k_wide :
      {{(NEED_W - MDK_K_W) {1'b0}}, cfg_len1[MDK_K_W-1:0]});

  // quality and no-call tests as the statistics arrive
  // K of 0 needs no special case: its threshold and counts are zero.
  wire [READS-1:0] st_qual_low;
  wire [READS-1:0] st_nocall_high;
  wire             st_qual_fail;
  wire             st_nocall_fail;

  genvar read;
  generate
    for (read = 0; read < READS; read = read + 1) begin : gen_st_test
      wire [NEED_W-1:0] qsum;

      assign qsum = {{(NEED_W - MDK_QSUM_W) {1'b0}}, prs_st_qsum[read*MDK_QSUM_W+:MDK_QSUM_W]};
      assign st_qual_low[read] = cfg_present[read] && (qsum < st_need[read*NEED_W+:NEED_W]);
      assign st_nocall_high[read] = cfg_present[read] &&
          (prs_st_nocall[read*MDK_NOCALL_W+:MDK_NOCALL_W] > st_nocall_max);
    end
  endgenerate

  assign st_qual_fail   = !ring_quar[st_slot] && |st_qual_low;
  assign st_nocall_fail = !ring_quar[st_slot] && |st_nocall_high;

  // copied header lanes
  reg [    COPY_W-1:0] copy_lanes[0:COPIES-1];
  reg [COPY_IDX_W-1:0] copy_wr;
  reg [COPY_IDX_W-1:0] copy_rd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_wr <= {COPY_IDX_W{1'b0}};
      copy_rd <= {COPY_IDX_W{1'b0}};
    end else begin
      if (rp_take) copy_wr <= (copy_wr == COPY_LAST) ? {COPY_IDX_W{1'b0}} : copy_wr + 1'b1;
      if (hdr_load) copy_rd <= (copy_rd == COPY_LAST) ? {COPY_IDX_W{1'b0}} : copy_rd + 1'b1;
    end
  end

  // record fields
  always @(posedge clk) begin
    if (start) begin
      ring_ctx[start_slot]      <= head_ctx;
      ring_profile[start_slot]  <= head_profile;
      ring_route[start_slot]    <= head_route;
      ring_one_mm[start_slot]   <= head_one_mm;
      ring_quar[start_slot]     <= head_quar;
      ring_trim0[start_slot]    <= head_trim0;
      ring_trim1[start_slot]    <= head_trim1;
      ring_trimmed[start_slot]  <= head_trimmed_any;
      ring_mask[start_slot]     <= head_mask;
      ring_action[start_slot]   <= head_action;
      ring_len_fail[start_slot] <= head_len_fail;
      ring_beats[start_slot]    <= rbuf_hd_beats;
    end

    // read identifier and the two leading bytes of the input header
    if (rp_take) begin
      copy_lanes[copy_wr] <= {
        prs_rp_data[MDK_HDR_READ_ID*MDK_LANE_W+:MDK_HDR_READ_ID_BYTES*MDK_LANE_W],
        prs_rp_data[0+:2*MDK_LANE_W]
      };
    end

    if (acc_alloc) ring_row[acc_alloc_slot] <= acc_alloc_row;

    if (acc_close) begin
      ring_bytes[acc_close_slot] <= acc_close_bytes;
      ring_q30[acc_close_slot]   <= acc_close_q30;
    end

    if (pre_we) begin
      ring_outcome[pre_slot]  <= pre_outcome;
      ring_to_undet[pre_slot] <= pre_to_undet;
    end
  end

  // statistics of the next header
  // A header is written within three cycles of its statistics, and
  // statistics come at least four cycles apart, so one set is held.
  reg             st_held;
  reg             st_qual_fail_held;
  reg             st_nocall_fail_held;
  reg             st_perr_held;
  reg [UMI_W-1:0] st_umi_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_held <= 1'b0;
    end else if (prs_st_valid) begin
      st_held <= 1'b1;
    end else if (hdr_load) begin
      st_held <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (prs_st_valid) begin
      st_qual_fail_held   <= st_qual_fail;
      st_nocall_fail_held <= st_nocall_fail;
      st_perr_held        <= prs_st_perr;
      st_umi_held         <= prs_st_umi;
    end
  end

  // slot progress
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_body_done <= {SLOTS{1'b0}};
      slot_hdr_done  <= {SLOTS{1'b0}};
      slot_out_perr  <= {SLOTS{1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (cmt_load && cmt_slot == slot[SLOT_W-1:0]) begin
          slot_body_done[slot] <= 1'b0;
          slot_hdr_done[slot]  <= 1'b0;
          slot_out_perr[slot]  <= 1'b0;
        end else begin
          if (acc_close && acc_close_slot == slot[SLOT_W-1:0]) slot_body_done[slot] <= 1'b1;
          if (act_wb_we && wb_hdr && wb_slot == slot[SLOT_W-1:0]) slot_hdr_done[slot] <= 1'b1;
          if (wb_bad && wb_slot == slot[SLOT_W-1:0]) slot_out_perr[slot] <= 1'b1;
        end
      end
    end
  end

  // pointers, read pass spacing and write-buffer room
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_ptr    <= {PTR_W{1'b0}};
      rp_ptr       <= {PTR_W{1'b0}};
      st_ptr       <= {PTR_W{1'b0}};
      hdr_ptr      <= {PTR_W{1'b0}};
      cmt_ptr      <= {PTR_W{1'b0}};
      act_rd_start <= 1'b0;
      act_prs_k    <= {MDK_K_W{1'b0}};
      rd_left      <= {MDK_BEATS_W{1'b0}};
      reserved     <= {OCC_W{1'b0}};
      occupied     <= {OCC_W{1'b0}};
    end else begin
      if (start) start_ptr <= start_ptr + 1'b1;
      if (rp_take) rp_ptr <= rp_ptr + 1'b1;
      if (prs_st_valid) st_ptr <= st_ptr + 1'b1;
      if (hdr_load) hdr_ptr <= hdr_ptr + 1'b1;
      if (cmt_load) cmt_ptr <= cmt_ptr + 1'b1;

      act_rd_start <= start;
      if (start) act_prs_k <= head_k;

      // The next record may start in the cycle its predecessor's last row is read.
      if (start) rd_left <= rbuf_hd_beats - 1'b1;
      else if (rd_left != {MDK_BEATS_W{1'b0}}) rd_left <= rd_left - 1'b1;

      reserved <= reserved + (start ? {{(OCC_W - MDK_BEATS_W) {1'b0}}, rbuf_hd_beats} :
          {OCC_W{1'b0}}) - (acc_close ? {{(OCC_W - MDK_BEATS_W) {1'b0}},
          ring_beats[acc_close_slot]} : {OCC_W{1'b0}});

      // The room figure lags by a cycle, which is safe because starts are at
      // least four cycles apart and every other change only frees rows.
      occupied <= {{(OCC_W - MDK_WB_ROW_W - 1) {1'b0}}, acc_wptr - axw_wb_rptr} + reserved -
          {{(OCC_W - COUNT_W) {1'b0}}, acc_open_rows};
    end
  end

  // sequence numbers of records in flight, counted back from the last start
  reg  [MDK_SEQ_W-1:0] start_seq;
  wire [   SLOT_W-1:0] wb_back;
  wire [    PTR_W-1:0] cmt_back;
  wire [MDK_SEQ_W-1:0] wb_seq;
  wire [MDK_SEQ_W-1:0] cmt_seq;

  always @(posedge clk) begin
    if (start) start_seq <= head_seq;
  end

  assign wb_back  = start_slot - wb_slot - 1'b1;
  assign cmt_back = start_ptr - cmt_ptr - 1'b1;
  assign wb_seq   = start_seq - {{(MDK_SEQ_W - SLOT_W) {1'b0}}, wb_back};
  assign cmt_seq  = start_seq - {{(MDK_SEQ_W - PTR_W) {1'b0}}, cmt_back};

  // Every template base in front of the delivered length is written, so the
  // yield is the sum of the delivered lengths.
  wire [MDK_POS_W-1:0] cmt_yield;

  assign cmt_yield = ring_trim0[cmt_slot] + ring_trim1[cmt_slot];

  // lane pipeline
  wire                  lane_valid_s1;
  wire                  lane_sop_s1;
  wire                  lane_eop_s1;
  wire [MDK_BEAT_W-1:0] lane_comp_s1;
  wire [ MDK_LANES-1:0] lane_used_s1;
  wire [   COUNT_W-1:0] lane_kept_s1;
  wire [   COUNT_W-1:0] lane_q30_s1;
  wire [    FILL_W-1:0] acc_fill_next;

  mdk_act_lane u_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .prs_rp_valid(prs_rp_valid),
      .prs_rp_data (prs_rp_data),
      .prs_rp_sop  (prs_rp_sop),
      .prs_rp_eop  (prs_rp_eop),
      .prs_rp_tag  (prs_rp_tag),
      .prs_rp_pos  (prs_rp_pos),
      .act_rp_trim0(ring_trim0[rp_slot]),
      .act_rp_trim1(ring_trim1[rp_slot]),
      .act_rp_mask (ring_mask[rp_slot]),
      .act_fill    (acc_fill_next),
      .act_valid_s1(lane_valid_s1),
      .act_sop_s1  (lane_sop_s1),
      .act_eop_s1  (lane_eop_s1),
      .act_comp_s1 (lane_comp_s1),
      .act_used_s1 (lane_used_s1),
      .act_kept_s1 (lane_kept_s1),
      .act_q30_s1  (lane_q30_s1)
  );

  // header builder
  wire                    hdr_wr_valid;
  wire [MDK_WB_ROW_W-1:0] hdr_wr_addr;
  wire [  MDK_BEAT_W-1:0] hdr_wr_data;
  wire [      SLOT_W-1:0] hdr_wr_slot;
  wire                    hdr_wr_take;
  wire                    hdr_ready;

  assign hdr_ready = (hdr_ptr != start_ptr) && slot_body_done[hdr_slot] && st_held;

  mdk_act_hdr #(
      .SLOT_W(SLOT_W)
  ) u_hdr (
      .act_hdr_ready      (hdr_ready),
      .act_hdr_slot       (hdr_slot),
      .act_hdr_quar       (ring_quar[hdr_slot]),
      .act_hdr_st_perr    (st_perr_held),
      .act_hdr_trimmed    (ring_trimmed[hdr_slot]),
      .act_hdr_one_mm     (ring_one_mm[hdr_slot]),
      .act_hdr_route      (ring_route[hdr_slot]),
      .act_hdr_ctx        (ring_ctx[hdr_slot]),
      .act_hdr_profile    (ring_profile[hdr_slot]),
      .act_hdr_action     (ring_action[hdr_slot]),
      .act_hdr_qual_fail  (st_qual_fail_held),
      .act_hdr_nocall_fail(st_nocall_fail_held),
      .act_hdr_len_fail   (ring_len_fail[hdr_slot]),
      .act_hdr_trim       ({ring_trim1[hdr_slot], ring_trim0[hdr_slot]}),
      .act_hdr_bytes      (ring_bytes[hdr_slot]),
      .act_hdr_row        (ring_row[hdr_slot]),
      .act_hdr_lanes      (copy_lanes[copy_rd]),
      .act_hdr_umi        (st_umi_held),
      .act_hdr_load       (hdr_load),
      .act_hdr_wr_valid   (hdr_wr_valid),
      .act_hdr_wr_addr    (hdr_wr_addr),
      .act_hdr_wr_data    (hdr_wr_data),
      .act_hdr_wr_slot    (hdr_wr_slot),
      .act_hdr_wr_take    (hdr_wr_take),
      .act_pre_we         (pre_we),
      .act_pre_slot       (pre_slot),
      .act_pre_outcome    (pre_outcome),
      .act_pre_to_undet   (pre_to_undet)
  );

  // accumulator and write port
  mdk_act_acc #(
      .SLOT_W(SLOT_W)
  ) u_acc (
      .clk             (clk),
      .rst_n           (rst_n),
      .act_valid_s1    (lane_valid_s1),
      .act_sop_s1      (lane_sop_s1),
      .act_eop_s1      (lane_eop_s1),
      .act_comp_s1     (lane_comp_s1),
      .act_used_s1     (lane_used_s1),
      .act_kept_s1     (lane_kept_s1),
      .act_q30_s1      (lane_q30_s1),
      .act_fill_next   (acc_fill_next),
      .act_hdr_wr_valid(hdr_wr_valid),
      .act_hdr_wr_addr (hdr_wr_addr),
      .act_hdr_wr_data (hdr_wr_data),
      .act_hdr_wr_slot (hdr_wr_slot),
      .act_hdr_wr_take (hdr_wr_take),
      .act_alloc       (acc_alloc),
      .act_alloc_slot  (acc_alloc_slot),
      .act_alloc_row   (acc_alloc_row),
      .act_close       (acc_close),
      .act_close_slot  (acc_close_slot),
      .act_close_bytes (acc_close_bytes),
      .act_close_q30   (acc_close_q30),
      .act_wptr        (acc_wptr),
      .act_open_rows   (acc_open_rows),
      .act_wb_we       (act_wb_we),
      .act_wb_addr     (act_wb_addr),
      .act_wb_data     (act_wb_data),
      .act_wb_slot     (wb_slot),
      .act_wb_hdr      (wb_hdr),
      .act_wb_bad      (wb_bad)
  );

  // output parity errors
  assign act_err_src = MDK_ERR_ACT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_err_valid <= 1'b0;
    end else begin
      act_err_valid <= wb_bad;
    end
  end

  always @(posedge clk) begin
    act_err_index <= {{(MDK_ERR_INDEX_W - MDK_WB_ROW_W) {1'b0}}, act_wb_addr};
    act_err_seq   <= wb_seq;
  end

  // commit request
  wire cmt_ready;

  assign cmt_ready = (cmt_ptr != start_ptr) && slot_hdr_done[cmt_slot];

  mdk_act_cmt u_cmt (
      .clk               (clk),
      .rst_n             (rst_n),
      .act_cmt_ready     (cmt_ready),
      .act_cmt_pre       (ring_outcome[cmt_slot]),
      .act_cmt_ctx_in    (ring_ctx[cmt_slot]),
      .act_cmt_to_undet  (ring_to_undet[cmt_slot]),
      .act_cmt_route_in  (ring_route[cmt_slot]),
      .act_cmt_out_perr  (slot_out_perr[cmt_slot]),
      .act_cmt_bytes     (ring_bytes[cmt_slot]),
      .act_cmt_row_in    (ring_row[cmt_slot]),
      .act_cmt_q30_in    (ring_q30[cmt_slot]),
      .act_cmt_yield_in  (cmt_yield),
      .act_cmt_seq_in    (cmt_seq),
      .act_cmt_load      (cmt_load),
      .act_cmt_valid     (act_cmt_valid),
      .ctx_cmt_ready     (ctx_cmt_ready),
      .act_cmt_ctx       (act_cmt_ctx),
      .act_cmt_outcome   (act_cmt_outcome),
      .act_cmt_beats     (act_cmt_beats),
      .act_cmt_row       (act_cmt_row),
      .act_cmt_inc_pass  (act_cmt_inc_pass),
      .act_cmt_inc_fail  (act_cmt_inc_fail),
      .act_cmt_inc_one_mm(act_cmt_inc_one_mm),
      .act_cmt_inc_trim  (act_cmt_inc_trim),
      .act_cmt_q30       (act_cmt_q30),
      .act_cmt_yield     (act_cmt_yield),
      .act_cmt_ss_valid  (act_cmt_ss_valid),
      .act_cmt_seq       (act_cmt_seq)
  );

  // The key leaves its queue when the commit request is taken.
  assign key_pop = act_cmt_valid && ctx_cmt_ready;
  assign act_cmt_ss_key = key_head;

  // status
  assign act_idle = (start_ptr == cmt_ptr) && !act_cmt_valid && pair_empty && adp_empty;

endmodule
