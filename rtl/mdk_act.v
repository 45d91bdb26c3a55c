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
  localparam integer QUEUE_PTR_W = MDK_INFLIGHT_W - 1;

  // Four records may sit between start and commit, which covers the
  // start-to-commit latency of back-to-back 4-beat records.
  localparam integer SLOTS = 4;
  localparam integer SLOT_W = 2;
  localparam integer KEY_ADDR_W = 6;
  localparam integer KEY_DEPTH = 1 << KEY_ADDR_W;
  localparam integer KEY_CNT_W = KEY_ADDR_W + 1;
  localparam integer PTR_W = SLOT_W + 1;
  localparam integer OCC_W = 9;
  localparam [OCC_W-1:0] WB_ROWS = MDK_WB_ROWS[OCC_W-1:0];
  localparam [PTR_W-1:0] SLOTS_FULL = SLOTS[PTR_W-1:0];

  // Three copied headers cover the records between start and header write
  // at full rate, so a fourth record waits for its start.
  localparam integer COPIES = 3;
  localparam [PTR_W-1:0] COPIES_FULL = COPIES[PTR_W-1:0];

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
  reg     [        READS-1:0] cfg_present;
  reg     [    MDK_POS_W-1:0] cfg_len0;
  reg     [    MDK_POS_W-1:0] cfg_len1;
  reg     [    MDK_POS_W-1:0] cfg_start0;
  reg     [    MDK_POS_W-1:0] cfg_start1;
  reg     [        READS-1:0] rs_present;
  reg     [    MDK_POS_W-1:0] rs_len0;
  reg     [    MDK_POS_W-1:0] rs_len1;
  reg     [    MDK_POS_W-1:0] rs_start0;
  reg     [    MDK_POS_W-1:0] rs_start1;
  reg     [    MDK_POS_W-1:0] rs_offset;
  reg     [MDK_SEG_LEN_W-1:0] seg_len;
  reg     [              1:0] templates_seen;
  reg                         seg_template;
  reg                         seg_first;
  reg                         seg_second;
  integer                     seg;

  always @* begin
    rs_present     = {READS{1'b0}};
    rs_len0        = {MDK_POS_W{1'b0}};
    rs_len1        = {MDK_POS_W{1'b0}};
    rs_start0      = {MDK_POS_W{1'b0}};
    rs_start1      = {MDK_POS_W{1'b0}};
    rs_offset      = {MDK_POS_W{1'b0}};
    templates_seen = 2'd0;
    for (seg = 0; seg < MDK_SEGS; seg = seg + 1) begin
      seg_len = csr_rs_len[seg*MDK_SEG_LEN_W+:MDK_SEG_LEN_W];
      seg_template = (seg < csr_rs_count) &&
          (csr_rs_type[seg*MDK_SEG_TYPE_W+:MDK_SEG_TYPE_W] == MDK_SEG_TEMPLATE);
      seg_first = seg_template && (templates_seen == 2'd0);
      seg_second = seg_template && (templates_seen == 2'd1);
      rs_present = rs_present | {seg_second, seg_first};
      rs_len0 = rs_len0 | (seg_len & {MDK_POS_W{seg_first}});
      rs_len1 = rs_len1 | (seg_len & {MDK_POS_W{seg_second}});
      rs_start0 = rs_start0 | (rs_offset & {MDK_POS_W{seg_first}});
      rs_start1 = rs_start1 | (rs_offset & {MDK_POS_W{seg_second}});
      if (seg_first || seg_second) templates_seen = templates_seen + 2'd1;
      rs_offset = rs_offset + seg_len;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_present <= {READS{1'b0}};
      cfg_len0    <= {MDK_POS_W{1'b0}};
      cfg_len1    <= {MDK_POS_W{1'b0}};
      cfg_start0  <= {MDK_POS_W{1'b0}};
      cfg_start1  <= {MDK_POS_W{1'b0}};
    end else begin
      cfg_present <= rs_present;
      cfg_len0    <= rs_len0;
      cfg_len1    <= rs_len1;
      cfg_start0  <= rs_start0;
      cfg_start1  <= rs_start1;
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

  // decision and adapter queues
  // Both queues leave at start, so they share one read pointer.
  wire    [     PAIR_W-1:0] pair_mem   [0:MDK_INFLIGHT-1];
  wire    [      ADP_W-1:0] adp_mem    [0:MDK_INFLIGHT-1];
  reg     [QUEUE_PTR_W-1:0] pair_wptr;
  reg     [QUEUE_PTR_W-1:0] adp_wptr;
  reg     [QUEUE_PTR_W-1:0] head_ptr;
  reg     [ FIFO_CNT_W-1:0] pair_level;
  reg     [ FIFO_CNT_W-1:0] adp_level;
  reg     [     PAIR_W-1:0] pair_or;
  reg     [      ADP_W-1:0] adp_or;
  wire                      pair_put;
  wire                      adp_put;
  integer                   head_entry;

  assign pair_count = pair_level;
  assign adp_count  = adp_level;
  assign pair_full  = (pair_level == MDK_INFLIGHT[FIFO_CNT_W-1:0]);
  assign adp_full   = (adp_level == MDK_INFLIGHT[FIFO_CNT_W-1:0]);
  assign pair_empty = (pair_level == {FIFO_CNT_W{1'b0}});
  assign adp_empty  = (adp_level == {FIFO_CNT_W{1'b0}});
  assign pair_put   = pair_res_valid && (!pair_full || start);
  assign adp_put    = adp_res_valid && (!adp_full || start);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_wptr  <= {QUEUE_PTR_W{1'b0}};
      adp_wptr   <= {QUEUE_PTR_W{1'b0}};
      head_ptr   <= {QUEUE_PTR_W{1'b0}};
      pair_level <= {FIFO_CNT_W{1'b0}};
      adp_level  <= {FIFO_CNT_W{1'b0}};
    end else begin
      if (pair_put) pair_wptr <= pair_wptr + 1'b1;
      if (adp_put) adp_wptr <= adp_wptr + 1'b1;
      if (start) head_ptr <= head_ptr + 1'b1;
      if (pair_put && !start) pair_level <= pair_level + 1'b1;
      else if (start && !pair_put) pair_level <= pair_level - 1'b1;
      if (adp_put && !start) adp_level <= adp_level + 1'b1;
      else if (start && !adp_put) adp_level <= adp_level - 1'b1;
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < MDK_INFLIGHT; entry = entry + 1) begin : gen_queue_entry
      localparam [QUEUE_PTR_W-1:0] ENTRY = entry;

      mdk_greg #(
          .WIDTH(PAIR_W),
          .RESET(0)
      ) u_pair (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(pair_put && pair_wptr == ENTRY),
          .reg_d (pair_word),
          .reg_q (pair_mem[entry])
      );

      mdk_greg #(
          .WIDTH(ADP_W),
          .RESET(0)
      ) u_adp (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(adp_put && adp_wptr == ENTRY),
          .reg_d ({adp_res_len, adp_res_trimmed, adp_res_perr}),
          .reg_q (adp_mem[entry])
      );
    end
  endgenerate

  always @* begin
    pair_or = {PAIR_W{1'b0}};
    adp_or  = {ADP_W{1'b0}};
    for (head_entry = 0; head_entry < MDK_INFLIGHT; head_entry = head_entry + 1) begin
      pair_or = pair_or |
          (pair_mem[head_entry] & {PAIR_W{head_ptr == head_entry[QUEUE_PTR_W-1:0]}});
      adp_or = adp_or | (adp_mem[head_entry] & {ADP_W{head_ptr == head_entry[QUEUE_PTR_W-1:0]}});
    end
  end

  assign pair_head = pair_or;
  assign adp_head  = adp_or;

  // key queue
  // The key is needed only with the commit request, so it waits in the
  // register-file macro. Its row is read as the request loads, and the RAM
  // output holds it until the request is taken. A key is written long before
  // its commit, so a read never meets the write of its own row.
  reg  [ KEY_ADDR_W:0] key_wptr;
  reg  [ KEY_ADDR_W:0] key_rptr;
  wire [KEY_CNT_W-1:0] key_level;

  assign key_level = key_wptr - key_rptr;
  assign key_count = key_level;
  assign key_full  = (key_level == KEY_DEPTH[KEY_CNT_W-1:0]);
  assign key_empty = (key_level == {KEY_CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_wptr <= {(KEY_ADDR_W + 1) {1'b0}};
      key_rptr <= {(KEY_ADDR_W + 1) {1'b0}};
    end else begin
      if (pair_res_valid) key_wptr <= key_wptr + 1'b1;
      if (key_pop) key_rptr <= key_rptr + 1'b1;
    end
  end

  mdk_ram_1r1w #(
      .WIDTH (HALVES_W),
      .DEPTH (KEY_DEPTH),
      .ADDR_W(KEY_ADDR_W),
      .MACRO ("fakeregfile_64x64")
  ) u_key_ram (
      .clk      (clk),
      .ram_wen  (pair_res_valid),
      .ram_waddr(key_wptr[KEY_ADDR_W-1:0]),
      .ram_wdata(pair_res_key),
      .ram_ren  (key_pop),
      .ram_raddr(key_rptr[KEY_ADDR_W-1:0]),
      .ram_rdata(key_head)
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
  wire [MDK_SEQ_W-1:0] tail_seq;

  mdk_greg #(
      .WIDTH(MDK_SEQ_W),
      .RESET(0)
  ) u_tail_seq (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(pair_res_valid),
      .reg_d (pair_res_seq),
      .reg_q (tail_seq)
  );

  assign head_seq = tail_seq - {{(MDK_SEQ_W - FIFO_CNT_W) {1'b0}}, pair_count} + 1'b1;
  assign {head_len, head_trimmed, head_adp_perr} = adp_head;

  // profile settings through one-hot selects
  localparam integer HEAD_SET_W = MDK_K_W + MDK_POS_W + 1 + MDK_ACTION_W;
  localparam integer ST_SET_W = MDK_K_W + MDK_QUAL_W + MDK_NOCALL_W;

  wire    [MDK_PROFILE_W-1:0] st_profile;
  reg     [   HEAD_SET_W-1:0] head_settings;
  reg     [     ST_SET_W-1:0] st_settings;
  integer                     profile;

  always @* begin
    head_settings = {HEAD_SET_W{1'b0}};
    st_settings   = {ST_SET_W{1'b0}};
    for (profile = 0; profile < MDK_PROFILES; profile = profile + 1) begin
      head_settings = head_settings | ({
        csr_prof_k[profile*MDK_K_W+:MDK_K_W],
        csr_prof_minlen[profile*MDK_POS_W+:MDK_POS_W],
        csr_prof_mask[profile],
        csr_prof_action[profile*MDK_ACTION_W+:MDK_ACTION_W]
      } & {HEAD_SET_W{head_profile == profile[MDK_PROFILE_W-1:0]}});
      st_settings = st_settings | ({
        csr_prof_k[profile*MDK_K_W+:MDK_K_W],
        csr_prof_qmean[profile*MDK_QUAL_W+:MDK_QUAL_W],
        csr_prof_nocall[profile*MDK_NOCALL_W+:MDK_NOCALL_W]
      } & {ST_SET_W{st_profile == profile[MDK_PROFILE_W-1:0]}});
    end
  end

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

  assign {head_k, head_minlen, head_mask, head_action} = head_settings;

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
  wire                    acc_alloc;
  wire [      SLOT_W-1:0] acc_alloc_slot;
  wire [MDK_WB_ROW_W-1:0] acc_alloc_row;
  wire                    acc_close;
  wire [      SLOT_W-1:0] acc_close_slot;
  wire [   MDK_POS_W-1:0] acc_close_bytes;
  wire [   MDK_POS_W-1:0] acc_close_q30;
  wire [  MDK_WB_ROW_W:0] acc_wptr;
  wire [     COUNT_W-1:0] acc_open_rows;
  wire [      SLOT_W-1:0] wb_slot;
  wire                    wb_hdr;
  wire                    wb_bad;

  // slot storage
  // slot words
  localparam integer SLOT_ROW = 0;
  localparam integer SLOT_TO_UNDET = SLOT_ROW + MDK_WB_ROW_W;
  localparam integer SLOT_OUTCOME = SLOT_TO_UNDET + 1;
  localparam integer SLOT_Q30 = SLOT_OUTCOME + OUTB_W;
  localparam integer SLOT_BYTES = SLOT_Q30 + MDK_POS_W;
  localparam integer SLOT_BEATS = SLOT_BYTES + MDK_POS_W;
  localparam integer SLOT_LEN_FAIL = SLOT_BEATS + MDK_BEATS_W;
  localparam integer SLOT_ACTION = SLOT_LEN_FAIL + 1;
  localparam integer SLOT_MASK = SLOT_ACTION + MDK_ACTION_W;
  localparam integer SLOT_TRIMMED = SLOT_MASK + 1;
  localparam integer SLOT_TRIM1 = SLOT_TRIMMED + 1;
  localparam integer SLOT_TRIM0 = SLOT_TRIM1 + MDK_POS_W;
  localparam integer SLOT_QUAR = SLOT_TRIM0 + MDK_POS_W;
  localparam integer SLOT_ONE_MM = SLOT_QUAR + 1;
  localparam integer SLOT_ROUTE = SLOT_ONE_MM + 1;
  localparam integer SLOT_PROFILE = SLOT_ROUTE + MDK_ROUTE_W;
  localparam integer SLOT_CTX = SLOT_PROFILE + MDK_PROFILE_W;
  localparam integer SLOT_WORD_W = SLOT_CTX + MDK_CTX_W;

  wire [SLOT_WORD_W-1:0] slot_word      [0:SLOTS-1];

  reg  [      SLOTS-1:0] slot_body_done;
  reg  [      SLOTS-1:0] slot_hdr_done;
  reg  [      SLOTS-1:0] slot_out_perr;

  wire [     SLOT_W-1:0] start_slot;
  wire [     SLOT_W-1:0] rp_slot;
  wire [     SLOT_W-1:0] st_slot;
  wire [     SLOT_W-1:0] hdr_slot;
  wire [     SLOT_W-1:0] cmt_slot;
  wire                   rp_take;
  wire                   hdr_load;
  wire                   pre_we;
  wire [     SLOT_W-1:0] pre_slot;
  wire [     OUTB_W-1:0] pre_outcome;
  wire                   pre_to_undet;
  wire                   cmt_load;

  assign start_slot = start_ptr[SLOT_W-1:0];
  assign rp_slot = rp_ptr[SLOT_W-1:0];
  assign st_slot = st_ptr[SLOT_W-1:0];
  assign hdr_slot = hdr_ptr[SLOT_W-1:0];
  assign cmt_slot = cmt_ptr[SLOT_W-1:0];
  assign rp_take = prs_rp_valid && prs_rp_sop;

  // slot reads
  reg     [SLOT_WORD_W-1:0] hdr_word;
  reg     [SLOT_WORD_W-1:0] cmt_word;
  reg     [SLOT_WORD_W-1:0] rp_word;
  reg     [SLOT_WORD_W-1:0] st_word;
  reg     [SLOT_WORD_W-1:0] close_word;
  integer                   read_slot;

  always @* begin
    hdr_word   = {SLOT_WORD_W{1'b0}};
    cmt_word   = {SLOT_WORD_W{1'b0}};
    rp_word    = {SLOT_WORD_W{1'b0}};
    st_word    = {SLOT_WORD_W{1'b0}};
    close_word = {SLOT_WORD_W{1'b0}};
    for (read_slot = 0; read_slot < SLOTS; read_slot = read_slot + 1) begin
      hdr_word = hdr_word |
          (slot_word[read_slot] & {SLOT_WORD_W{hdr_slot == read_slot[SLOT_W-1:0]}});
      cmt_word = cmt_word |
          (slot_word[read_slot] & {SLOT_WORD_W{cmt_slot == read_slot[SLOT_W-1:0]}});
      rp_word = rp_word | (slot_word[read_slot] & {SLOT_WORD_W{rp_slot == read_slot[SLOT_W-1:0]}});
      st_word = st_word | (slot_word[read_slot] & {SLOT_WORD_W{st_slot == read_slot[SLOT_W-1:0]}});
      close_word = close_word |
          (slot_word[read_slot] & {SLOT_WORD_W{acc_close_slot == read_slot[SLOT_W-1:0]}});
    end
  end

  // profile thresholds of the record whose statistics arrive
  wire [     MDK_K_W-1:0] st_k;
  wire [  MDK_QUAL_W-1:0] st_qmean;
  wire [MDK_NOCALL_W-1:0] st_nocall_max;
  wire [READS*NEED_W-1:0] st_need;

  assign st_profile = st_word[SLOT_PROFILE+:MDK_PROFILE_W];
  assign {st_k, st_qmean, st_nocall_max} = st_settings;

  // One multiplier makes both quality thresholds on alternate cycles, for the
  // slot whose statistics come next. That slot's profile is written at its
  // start, well before its statistics, and the slot moves on only when
  // statistics arrive, at least four cycles apart, so both are fresh when used.
  reg                  need_read;
  wire [MDK_POS_W-1:0] need_len;
  wire [   NEED_W-1:0] need_count;
  wire [   NEED_W-1:0] need_product;

  assign need_len = need_read ? cfg_len1 : cfg_len0;
  assign need_count = ({{(MDK_POS_W - MDK_K_W) {1'b0}}, st_k} < need_len) ?
      {{(NEED_W - MDK_K_W) {1'b0}}, st_k} : {{(NEED_W - MDK_K_W) {1'b0}}, need_len[MDK_K_W-1:0]};
  assign need_product = {{(NEED_W - MDK_QUAL_W) {1'b0}}, st_qmean} * need_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_read <= 1'b0;
    end else begin
      need_read <= !need_read;
    end
  end

  mdk_greg #(
      .WIDTH(NEED_W),
      .RESET(0)
  ) u_need0 (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(!need_read),
      .reg_d (need_product),
      .reg_q (st_need[0+:NEED_W])
  );

  mdk_greg #(
      .WIDTH(NEED_W),
      .RESET(0)
  ) u_need1 (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(need_read),
      .reg_d (need_product),
      .reg_q (st_need[NEED_W+:NEED_W])
  );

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

  assign st_qual_fail   = !st_word[SLOT_QUAR] && |st_qual_low;
  assign st_nocall_fail = !st_word[SLOT_QUAR] && |st_nocall_high;

  // copied header lanes
  wire    [COPY_W-1:0] copy_lanes  [0:COPIES-1];
  wire    [COPY_W-1:0] copy_word;
  reg     [COPIES-1:0] copy_wr_sel;
  reg     [COPIES-1:0] copy_rd_sel;
  reg     [COPY_W-1:0] copy_head;
  integer              copy;

  // read identifier and the two leading bytes of the input header
  assign copy_word = {
    prs_rp_data[MDK_HDR_READ_ID*MDK_LANE_W+:MDK_HDR_READ_ID_BYTES*MDK_LANE_W],
    prs_rp_data[0+:2*MDK_LANE_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_wr_sel <= {{(COPIES - 1) {1'b0}}, 1'b1};
      copy_rd_sel <= {{(COPIES - 1) {1'b0}}, 1'b1};
    end else begin
      if (rp_take) copy_wr_sel <= {copy_wr_sel[COPIES-2:0], copy_wr_sel[COPIES-1]};
      if (hdr_load) copy_rd_sel <= {copy_rd_sel[COPIES-2:0], copy_rd_sel[COPIES-1]};
    end
  end

  always @* begin
    copy_head = {COPY_W{1'b0}};
    for (copy = 0; copy < COPIES; copy = copy + 1) begin
      copy_head = copy_head | (copy_lanes[copy] & {COPY_W{copy_rd_sel[copy]}});
    end
  end

  // record fields
  // one gated group per writing event
  localparam integer START_W = MDK_CTX_W + MDK_PROFILE_W + MDK_ROUTE_W + 2 + 2 * MDK_POS_W + 2 +
      MDK_ACTION_W + 1 + MDK_BEATS_W;
  localparam integer CLOSE_W = 2 * MDK_POS_W;
  localparam integer PRE_W = OUTB_W + 1;

  wire [START_W-1:0] start_word;

  assign start_word = {
    head_ctx,
    head_profile,
    head_route,
    head_one_mm,
    head_quar,
    head_trim0,
    head_trim1,
    head_trimmed_any,
    head_mask,
    head_action,
    head_len_fail,
    rbuf_hd_beats
  };

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : gen_slot
      localparam [SLOT_W-1:0] SLOT = slot_index;

      wire [     START_W-1:0] start_q;
      wire [     CLOSE_W-1:0] close_q;
      wire [       PRE_W-1:0] pre_q;
      wire [MDK_WB_ROW_W-1:0] row_q;

      mdk_greg #(
          .WIDTH(START_W),
          .RESET(0)
      ) u_start (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(start && start_slot == SLOT),
          .reg_d (start_word),
          .reg_q (start_q)
      );

      mdk_greg #(
          .WIDTH(MDK_WB_ROW_W),
          .RESET(0)
      ) u_row (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(acc_alloc && acc_alloc_slot == SLOT),
          .reg_d (acc_alloc_row),
          .reg_q (row_q)
      );

      mdk_greg #(
          .WIDTH(CLOSE_W),
          .RESET(0)
      ) u_close (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(acc_close && acc_close_slot == SLOT),
          .reg_d ({acc_close_bytes, acc_close_q30}),
          .reg_q (close_q)
      );

      mdk_greg #(
          .WIDTH(PRE_W),
          .RESET(0)
      ) u_pre (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(pre_we && pre_slot == SLOT),
          .reg_d ({pre_outcome, pre_to_undet}),
          .reg_q (pre_q)
      );

      assign slot_word[slot_index] = {start_q, close_q, pre_q, row_q};
    end

    for (slot_index = 0; slot_index < COPIES; slot_index = slot_index + 1) begin : gen_copy
      mdk_greg #(
          .WIDTH(COPY_W),
          .RESET(0)
      ) u_copy (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(rp_take && copy_wr_sel[slot_index]),
          .reg_d (copy_word),
          .reg_q (copy_lanes[slot_index])
      );
    end
  endgenerate

  // statistics of the next header
  // A header is written within three cycles of its statistics, and
  // statistics come at least four cycles apart, so one set is held.
  reg              st_held;
  wire             st_qual_fail_held;
  wire             st_nocall_fail_held;
  wire             st_perr_held;
  wire [UMI_W-1:0] st_umi_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_held <= 1'b0;
    end else if (prs_st_valid) begin
      st_held <= 1'b1;
    end else if (hdr_load) begin
      st_held <= 1'b0;
    end
  end

  mdk_greg #(
      .WIDTH(UMI_W + 3),
      .RESET(0)
  ) u_st_held (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(prs_st_valid),
      .reg_d ({st_qual_fail, st_nocall_fail, prs_st_perr, prs_st_umi}),
      .reg_q ({st_qual_fail_held, st_nocall_fail_held, st_perr_held, st_umi_held})
  );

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
          close_word[SLOT_BEATS+:MDK_BEATS_W]} : {OCC_W{1'b0}});

      // The room figure lags by a cycle, which is safe because starts are at
      // least four cycles apart and every other change only frees rows.
      occupied <= {{(OCC_W - MDK_WB_ROW_W - 1) {1'b0}}, acc_wptr - axw_wb_rptr} + reserved -
          {{(OCC_W - COUNT_W) {1'b0}}, acc_open_rows};
    end
  end

  // sequence numbers of records in flight, counted back from the last start
  wire [MDK_SEQ_W-1:0] start_seq;
  wire [   SLOT_W-1:0] wb_back;
  wire [    PTR_W-1:0] cmt_back;
  wire [MDK_SEQ_W-1:0] wb_seq;
  wire [MDK_SEQ_W-1:0] cmt_seq;

  mdk_greg #(
      .WIDTH(MDK_SEQ_W),
      .RESET(0)
  ) u_start_seq (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(start),
      .reg_d (head_seq),
      .reg_q (start_seq)
  );

  assign wb_back  = start_slot - wb_slot - 1'b1;
  assign cmt_back = start_ptr - cmt_ptr - 1'b1;
  assign wb_seq   = start_seq - {{(MDK_SEQ_W - SLOT_W) {1'b0}}, wb_back};
  assign cmt_seq  = start_seq - {{(MDK_SEQ_W - PTR_W) {1'b0}}, cmt_back};

  // Every template base in front of the delivered length is written, so the
  // yield is the sum of the delivered lengths.
  wire [MDK_POS_W-1:0] cmt_yield;

  assign cmt_yield = cmt_word[SLOT_TRIM0+:MDK_POS_W] + cmt_word[SLOT_TRIM1+:MDK_POS_W];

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
      .act_rp_trim0(rp_word[SLOT_TRIM0+:MDK_POS_W]),
      .act_rp_trim1(rp_word[SLOT_TRIM1+:MDK_POS_W]),
      .act_rp_mask (rp_word[SLOT_MASK]),
      .act_start0  (cfg_start0),
      .act_start1  (cfg_start1),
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
      .act_hdr_quar       (hdr_word[SLOT_QUAR]),
      .act_hdr_st_perr    (st_perr_held),
      .act_hdr_trimmed    (hdr_word[SLOT_TRIMMED]),
      .act_hdr_one_mm     (hdr_word[SLOT_ONE_MM]),
      .act_hdr_route      (hdr_word[SLOT_ROUTE+:MDK_ROUTE_W]),
      .act_hdr_ctx        (hdr_word[SLOT_CTX+:MDK_CTX_W]),
      .act_hdr_profile    (hdr_word[SLOT_PROFILE+:MDK_PROFILE_W]),
      .act_hdr_action     (hdr_word[SLOT_ACTION+:MDK_ACTION_W]),
      .act_hdr_qual_fail  (st_qual_fail_held),
      .act_hdr_nocall_fail(st_nocall_fail_held),
      .act_hdr_len_fail   (hdr_word[SLOT_LEN_FAIL]),
      .act_hdr_trim       ({hdr_word[SLOT_TRIM1+:MDK_POS_W], hdr_word[SLOT_TRIM0+:MDK_POS_W]}),
      .act_hdr_bytes      (hdr_word[SLOT_BYTES+:MDK_POS_W]),
      .act_hdr_row        (hdr_word[SLOT_ROW+:MDK_WB_ROW_W]),
      .act_hdr_lanes      (copy_head),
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
      .act_cmt_pre       (cmt_word[SLOT_OUTCOME+:OUTB_W]),
      .act_cmt_ctx_in    (cmt_word[SLOT_CTX+:MDK_CTX_W]),
      .act_cmt_to_undet  (cmt_word[SLOT_TO_UNDET]),
      .act_cmt_route_in  (cmt_word[SLOT_ROUTE+:MDK_ROUTE_W]),
      .act_cmt_out_perr  (slot_out_perr[cmt_slot]),
      .act_cmt_bytes     (cmt_word[SLOT_BYTES+:MDK_POS_W]),
      .act_cmt_row_in    (cmt_word[SLOT_ROW+:MDK_WB_ROW_W]),
      .act_cmt_q30_in    (cmt_word[SLOT_Q30+:MDK_POS_W]),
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

  assign key_pop = cmt_load;
  assign act_cmt_ss_key = key_head;

  // status
  assign act_idle = (start_ptr == cmt_ptr) && !act_cmt_valid && pair_empty && adp_empty;

endmodule
