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
  localparam integer COUNT_W = 6;
  localparam integer FILL_W = 5;
  localparam integer COPY_LANES = 2 + MDK_HDR_READ_ID_BYTES;
  localparam integer COPY_W = COPY_LANES * MDK_LANE_W;
  localparam integer KEY_ADDR_W = 6;

  // four records may sit between start and commit, which covers the
  // start-to-commit latency of back-to-back 4-beat records
  localparam integer SLOTS = 4;
  localparam integer SLOT_W = 2;
  localparam integer PTR_W = SLOT_W + 1;
  localparam integer OCC_W = 9;
  localparam [PTR_W-1:0] SLOTS_FULL = SLOTS[PTR_W-1:0];

  // three copied headers cover the records between start and header write
  // at full rate, so a fourth record waits for its start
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
  output reg [MDK_ERR_SRC_W-1:0] act_err_src;
  output reg [MDK_ERR_INDEX_W-1:0] act_err_index;
  output reg [MDK_SEQ_W-1:0] act_err_seq;
  output wire act_idle;
  // result queues
  wire                       start;
  wire                       pair_empty;
  wire                       adp_empty;
  wire                       key_free;
  wire                       key_pop;
  wire                       key_ready;
  wire [       HALVES_W-1:0] key_head;
  wire                       key_perr;
  wire [     KEY_ADDR_W-1:0] key_row;
  wire [      MDK_CTX_W-1:0] head_ctx;
  wire [  MDK_PROFILE_W-1:0] head_profile;
  wire [    MDK_ROUTE_W-1:0] head_route;
  wire                       head_one_mm;
  wire                       head_pair_perr;
  wire [      MDK_SEQ_W-1:0] head_seq;
  wire [READS*MDK_POS_W-1:0] head_len;
  wire [          READS-1:0] head_trimmed;
  wire                       head_adp_perr;

  mdk_act_queue u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .pair_res_valid  (pair_res_valid),
      .pair_res_ctx    (pair_res_ctx),
      .pair_res_profile(pair_res_profile),
      .pair_res_route  (pair_res_route),
      .pair_res_one_mm (pair_res_one_mm),
      .pair_res_perr   (pair_res_perr),
      .pair_res_seq    (pair_res_seq),
      .pair_res_key    (pair_res_key),
      .adp_res_valid   (adp_res_valid),
      .adp_res_len     (adp_res_len),
      .adp_res_trimmed (adp_res_trimmed),
      .adp_res_perr    (adp_res_perr),
      .start           (start),
      .key_free        (key_free),
      .key_pop         (key_pop),
      .pair_empty      (pair_empty),
      .adp_empty       (adp_empty),
      .head_ctx        (head_ctx),
      .head_profile    (head_profile),
      .head_route      (head_route),
      .head_one_mm     (head_one_mm),
      .head_pair_perr  (head_pair_perr),
      .head_seq        (head_seq),
      .head_len        (head_len),
      .head_trimmed    (head_trimmed),
      .head_adp_perr   (head_adp_perr),
      .key_ready       (key_ready),
      .key_head        (key_head),
      .key_perr        (key_perr),
      .key_row         (key_row)
  );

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

  // slot word fields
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

  wire [SLOT_WORD_W-1:0] cmt_word;
  wire [SLOT_WORD_W-1:0] rp_word;
  wire [SLOT_WORD_W-1:0] st_word;
  wire [      SLOTS-1:0] slot_body_done;
  wire [      SLOTS-1:0] slot_hdr_done;
  wire [      SLOTS-1:0] slot_out_perr;

  // partly read slot words
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_WORD_W-1:0] close_word;
  wire [SLOT_WORD_W-1:0] hdr_word;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // start
  wire room_ok;

  assign start = !pair_empty && !adp_empty && rbuf_hd_valid && room_ok &&
      (slots_used != SLOTS_FULL) && (headers_due != COPIES_FULL);

  mdk_act_room #(
      .OCC_W  (OCC_W),
      .COUNT_W(COUNT_W)
  ) u_room (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .rbuf_hd_beats(rbuf_hd_beats),
      .acc_close    (acc_close),
      .close_beats  (close_word[SLOT_BEATS+:MDK_BEATS_W]),
      .acc_wptr     (acc_wptr),
      .axw_wb_rptr  (axw_wb_rptr),
      .acc_open_rows(acc_open_rows),
      .room_ok      (room_ok)
  );

  // profile tests
  wire [   MDK_POS_W-1:0] cfg_start0;
  wire [   MDK_POS_W-1:0] cfg_start1;
  wire [     MDK_K_W-1:0] head_k;
  wire                    head_mask;
  wire [MDK_ACTION_W-1:0] head_action;
  wire                    head_quar;
  wire [   MDK_POS_W-1:0] head_trim0;
  wire [   MDK_POS_W-1:0] head_trim1;
  wire                    head_trimmed_any;
  wire                    head_len_fail;
  wire                    st_qual_fail;
  wire                    st_nocall_fail;

  mdk_act_prof u_prof (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_rs_count    (csr_rs_count),
      .csr_rs_type     (csr_rs_type),
      .csr_rs_len      (csr_rs_len),
      .csr_prof_k      (csr_prof_k),
      .csr_prof_qmean  (csr_prof_qmean),
      .csr_prof_nocall (csr_prof_nocall),
      .csr_prof_minlen (csr_prof_minlen),
      .csr_prof_mask   (csr_prof_mask),
      .csr_prof_action (csr_prof_action),
      .head_profile    (head_profile),
      .head_len        (head_len),
      .head_trimmed    (head_trimmed),
      .head_pair_perr  (head_pair_perr),
      .head_adp_perr   (head_adp_perr),
      .st_profile      (st_word[SLOT_PROFILE+:MDK_PROFILE_W]),
      .st_quar         (st_word[SLOT_QUAR]),
      .prs_st_qsum     (prs_st_qsum),
      .prs_st_nocall   (prs_st_nocall),
      .cfg_start0      (cfg_start0),
      .cfg_start1      (cfg_start1),
      .head_k          (head_k),
      .head_mask       (head_mask),
      .head_action     (head_action),
      .head_quar       (head_quar),
      .head_trim0      (head_trim0),
      .head_trim1      (head_trim1),
      .head_trimmed_any(head_trimmed_any),
      .head_len_fail   (head_len_fail),
      .st_qual_fail    (st_qual_fail),
      .st_nocall_fail  (st_nocall_fail)
  );

  // fields written at start
  localparam integer START_W = MDK_CTX_W + MDK_PROFILE_W + MDK_ROUTE_W + 2 + 2 * MDK_POS_W + 2 +
      MDK_ACTION_W + 1 + MDK_BEATS_W;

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

  mdk_act_slot #(
      .SLOTS  (SLOTS),
      .SLOT_W (SLOT_W),
      .START_W(START_W),
      .OUTB_W (OUTB_W)
  ) u_slot (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .start_slot     (start_slot),
      .start_word     (start_word),
      .acc_alloc      (acc_alloc),
      .acc_alloc_slot (acc_alloc_slot),
      .acc_alloc_row  (acc_alloc_row),
      .acc_close      (acc_close),
      .acc_close_slot (acc_close_slot),
      .acc_close_bytes(acc_close_bytes),
      .acc_close_q30  (acc_close_q30),
      .pre_we         (pre_we),
      .pre_slot       (pre_slot),
      .pre_outcome    (pre_outcome),
      .pre_to_undet   (pre_to_undet),
      .act_wb_we      (act_wb_we),
      .wb_hdr         (wb_hdr),
      .wb_bad         (wb_bad),
      .wb_slot        (wb_slot),
      .cmt_load       (cmt_load),
      .hdr_slot       (hdr_slot),
      .cmt_slot       (cmt_slot),
      .rp_slot        (rp_slot),
      .st_slot        (st_slot),
      .hdr_word       (hdr_word),
      .cmt_word       (cmt_word),
      .rp_word        (rp_word),
      .st_word        (st_word),
      .close_word     (close_word),
      .slot_body_done (slot_body_done),
      .slot_hdr_done  (slot_hdr_done),
      .slot_out_perr  (slot_out_perr)
  );

  // copied header lanes
  wire    [COPY_W-1:0] copy_lanes  [0:COPIES-1];
  wire    [COPY_W-1:0] copy_word;
  reg     [COPIES-1:0] copy_wr_sel;
  reg     [COPIES-1:0] copy_rd_sel;
  reg     [COPY_W-1:0] copy_head;
  integer              copy;

  // read identifier and header bytes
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

  genvar copy_index;
  generate
    for (copy_index = 0; copy_index < COPIES; copy_index = copy_index + 1) begin : gen_copy
      mdk_greg #(
          .WIDTH(COPY_W),
          .RESET(0)
      ) u_copy (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(rp_take && copy_wr_sel[copy_index]),
          .reg_d (copy_word),
          .reg_q (copy_lanes[copy_index])
      );
    end
  endgenerate

  // statistics of the next header
  // a header is written within three cycles of its statistics, and
  // statistics come at least four cycles apart, so one set is held
  reg st_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_held <= 1'b0;
    end else if (prs_st_valid) begin
      st_held <= 1'b1;
    end else if (hdr_load) begin
      st_held <= 1'b0;
    end
  end

  // slot pointers and read pass start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_ptr    <= {PTR_W{1'b0}};
      rp_ptr       <= {PTR_W{1'b0}};
      st_ptr       <= {PTR_W{1'b0}};
      hdr_ptr      <= {PTR_W{1'b0}};
      cmt_ptr      <= {PTR_W{1'b0}};
      act_rd_start <= 1'b0;
      act_prs_k    <= {MDK_K_W{1'b0}};
    end else begin
      if (start) start_ptr <= start_ptr + 1'b1;
      if (rp_take) rp_ptr <= rp_ptr + 1'b1;
      if (prs_st_valid) st_ptr <= st_ptr + 1'b1;
      if (hdr_load) hdr_ptr <= hdr_ptr + 1'b1;
      if (cmt_load) cmt_ptr <= cmt_ptr + 1'b1;

      act_rd_start <= start;
      if (start) act_prs_k <= head_k;
    end
  end

  // in-flight sequence numbers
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

  // delivered yield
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
      .clk                (clk),
      .rst_n              (rst_n),
      .act_dec_valid      (prs_st_valid),
      .act_dec_quar       (st_word[SLOT_QUAR]),
      .act_dec_st_perr    (prs_st_perr),
      .act_dec_trimmed    (st_word[SLOT_TRIMMED]),
      .act_dec_one_mm     (st_word[SLOT_ONE_MM]),
      .act_dec_route      (st_word[SLOT_ROUTE+:MDK_ROUTE_W]),
      .act_dec_ctx        (st_word[SLOT_CTX+:MDK_CTX_W]),
      .act_dec_profile    (st_word[SLOT_PROFILE+:MDK_PROFILE_W]),
      .act_dec_action     (st_word[SLOT_ACTION+:MDK_ACTION_W]),
      .act_dec_qual_fail  (st_qual_fail),
      .act_dec_nocall_fail(st_nocall_fail),
      .act_dec_len_fail   (st_word[SLOT_LEN_FAIL]),
      .act_dec_umi        (prs_st_umi),
      .act_hdr_ready      (hdr_ready),
      .act_hdr_slot       (hdr_slot),
      .act_hdr_trim       ({hdr_word[SLOT_TRIM1+:MDK_POS_W], hdr_word[SLOT_TRIM0+:MDK_POS_W]}),
      .act_hdr_bytes      (hdr_word[SLOT_BYTES+:MDK_POS_W]),
      .act_hdr_row        (hdr_word[SLOT_ROW+:MDK_WB_ROW_W]),
      .act_hdr_lanes      (copy_head),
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

  // error reports
  // a bad key is reported in the first cycle without a write buffer report,
  // and no commit loads while it waits, so neither report is lost
  reg                   key_report;
  wire [KEY_ADDR_W-1:0] key_report_row;
  wire [ MDK_SEQ_W-1:0] key_report_seq;
  wire                  key_bad;

  assign key_bad = cmt_load && key_perr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) key_report <= 1'b0;
    else if (key_bad) key_report <= 1'b1;
    else if (!wb_bad) key_report <= 1'b0;
  end

  mdk_greg #(
      .WIDTH(KEY_ADDR_W + MDK_SEQ_W),
      .RESET(0)
  ) u_key_report (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(key_bad),
      .reg_d ({key_row, cmt_seq}),
      .reg_q ({key_report_row, key_report_seq})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_err_valid <= 1'b0;
      act_err_src   <= MDK_ERR_ACT;
    end else begin
      act_err_valid <= wb_bad || key_report;
      act_err_src   <= wb_bad ? MDK_ERR_ACT : MDK_ERR_KEY_QUEUE;
    end
  end

  always @(posedge clk) begin
    if (wb_bad) begin
      act_err_index <= {{(MDK_ERR_INDEX_W - MDK_WB_ROW_W) {1'b0}}, act_wb_addr};
      act_err_seq   <= wb_seq;
    end else begin
      act_err_index <= {{(MDK_ERR_INDEX_W - KEY_ADDR_W) {1'b0}}, key_report_row};
      act_err_seq   <= key_report_seq;
    end
  end

  // commit request
  wire cmt_ready;

  assign cmt_ready = (cmt_ptr != start_ptr) && slot_hdr_done[cmt_slot] && key_ready && !key_report;

  mdk_act_cmt u_cmt (
      .clk               (clk),
      .rst_n             (rst_n),
      .act_cmt_ready     (cmt_ready),
      .act_cmt_pre       (cmt_word[SLOT_OUTCOME+:OUTB_W]),
      .act_cmt_ctx_in    (cmt_word[SLOT_CTX+:MDK_CTX_W]),
      .act_cmt_to_undet  (cmt_word[SLOT_TO_UNDET]),
      .act_cmt_route_in  (cmt_word[SLOT_ROUTE+:MDK_ROUTE_W]),
      .act_cmt_out_perr  (slot_out_perr[cmt_slot]),
      .act_cmt_key_perr  (key_perr),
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

  assign key_free = !act_cmt_valid || ctx_cmt_ready;
  assign key_pop = cmt_load;
  assign act_cmt_ss_key = key_head;

  // status
  assign act_idle = (start_ptr == cmt_ptr) && !act_cmt_valid && pair_empty && adp_empty;

endmodule
