module mdk_cnt (
    clk,
    rst_n,
    csr_cmd_drain,
    csr_cmd_ss_clear,
    csr_scrub_tick,
    csr_tbl_req,
    csr_tbl_we,
    csr_tbl_sel,
    csr_tbl_index,
    cnt_tbl_ack,
    cnt_tbl_rdata,
    cnt_tbl_perr,
    ctx_cnt_valid,
    ctx_cnt_ctx,
    ctx_cnt_inc_pass,
    ctx_cnt_inc_fail,
    ctx_cnt_inc_one_mm,
    ctx_cnt_inc_trim,
    ctx_cnt_q30,
    ctx_cnt_yield,
    ctx_cnt_ss_valid,
    ctx_cnt_ss_key,
    ctx_cnt_seq,
    ctx_cnt_hold,
    ctx_cnt_quar,
    cnt_ctx_perr,
    cnt_ctx_stall,
    cnt_evt_valid,
    rng_cnt_evt_ready,
    cnt_evt_entry,
    cnt_drain_busy,
    cnt_err_valid,
    cnt_err_src,
    cnt_err_index,
    cnt_err_seq,
    cnt_idle,
    cnt_sweep_done
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"

  localparam integer HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam integer TBL_DATA_W = MDK_TBL_WORDS * MDK_CSR_DATA_W;
  localparam integer WORD_W = 32;
  localparam integer CTX16_W = 16;
  localparam integer FLAGS_W = 4;
  localparam integer SS_ENTRY_W = 6;
  localparam integer STAGE_W = MDK_CTX_W + FLAGS_W + 2 * MDK_POS_W + MDK_SEQ_W;

  localparam [MDK_CTX_W-1:0] CTX_UNDET = MDK_CTX_UNDET[MDK_CTX_W-1:0];
  localparam [MDK_CTX_W-1:0] CTX_QUAR = MDK_CTX_QUAR[MDK_CTX_W-1:0];
  localparam [MDK_SAMPLE_W-1:0] LAST_SAMPLE = {MDK_SAMPLE_W{1'b1}};
  localparam [MDK_CR_W-1:0] ROW_ZERO = {{MDK_CR_PAR_W{1'b1}}, {MDK_CR_DATA_W{1'b0}}};

`ifdef MDK_REDUCED
  localparam [8*24-1:0] CNT_MACRO = "fakeram7_256x32";
`else
  localparam [8*24-1:0] CNT_MACRO = "fakeram7_2048x39";
`endif

  input wire clk;
  input wire rst_n;

  // commands and table window
  input wire csr_cmd_drain;
  input wire csr_cmd_ss_clear;
  input wire csr_scrub_tick;
  input wire csr_tbl_req;
  input wire csr_tbl_we;
  input wire [MDK_TBL_SEL_W-1:0] csr_tbl_sel;
  input wire [MDK_BC_BKT_W-1:0] csr_tbl_index;
  output wire cnt_tbl_ack;
  output wire [TBL_DATA_W-1:0] cnt_tbl_rdata;
  output wire cnt_tbl_perr;

  // shared schedule with the contexts
  input wire ctx_cnt_valid;
  input wire [MDK_CTX_W-1:0] ctx_cnt_ctx;
  input wire ctx_cnt_inc_pass;
  input wire ctx_cnt_inc_fail;
  input wire ctx_cnt_inc_one_mm;
  input wire ctx_cnt_inc_trim;
  input wire [MDK_POS_W-1:0] ctx_cnt_q30;
  input wire [MDK_POS_W-1:0] ctx_cnt_yield;
  input wire ctx_cnt_ss_valid;
  input wire [HALVES_W-1:0] ctx_cnt_ss_key;
  input wire [MDK_SEQ_W-1:0] ctx_cnt_seq;
  input wire ctx_cnt_hold;
  input wire ctx_cnt_quar;
  output reg cnt_ctx_perr;
  output wire cnt_ctx_stall;

  // events
  output wire cnt_evt_valid;
  input wire rng_cnt_evt_ready;
  output wire [MDK_RING_ENTRY_W-1:0] cnt_evt_entry;

  // status and errors
  output reg cnt_drain_busy;
  output reg cnt_err_valid;
  output wire [MDK_ERR_SRC_W-1:0] cnt_err_src;
  output wire [MDK_ERR_INDEX_W-1:0] cnt_err_index;
  output wire [MDK_SEQ_W-1:0] cnt_err_seq;
  output wire cnt_idle;
  output reg cnt_sweep_done;

  // odd parity of each byte
  function [MDK_CR_PAR_W-1:0] row_parity(input [MDK_CR_DATA_W-1:0] data);
    integer byte_index;
    integer bit_index;
    begin
      row_parity = {MDK_CR_PAR_W{1'b1}};
      for (byte_index = 0; byte_index < MDK_CR_PAR_W; byte_index = byte_index + 1) begin
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          if (byte_index * 8 + bit_index < MDK_CR_DATA_W) begin
            row_parity[byte_index] = row_parity[byte_index] ^ data[byte_index*8+bit_index];
          end
        end
      end
    end
  endfunction

  // carry into each bit of a 14-bit add, by parallel prefix. it is computed
  // apart from the adders, so an adder fault disagrees with the parity
  function [MDK_CNT_WIDE_W-1:0] prefix_carries(input [MDK_CNT_WIDE_W-1:0] augend,
                                               input [MDK_CNT_WIDE_W-1:0] addend);
    reg     [MDK_CNT_WIDE_W-1:0] generate_bits;
    reg     [MDK_CNT_WIDE_W-1:0] propagate_bits;
    integer                      span;
    integer                      bit_index;
    begin
      generate_bits  = augend & addend;
      propagate_bits = augend ^ addend;
      for (span = 1; span < MDK_CNT_WIDE_W; span = span * 2) begin
        for (bit_index = MDK_CNT_WIDE_W - 1; bit_index >= span; bit_index = bit_index - 1) begin
          generate_bits[bit_index] = generate_bits[bit_index] |
              (propagate_bits[bit_index] & generate_bits[bit_index-span]);
          propagate_bits[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-span];
        end
      end
      prefix_carries = {generate_bits[MDK_CNT_WIDE_W-2:0], 1'b0};
    end
  endfunction

  // per-field row carries
  function [MDK_CR_DATA_W-1:0] row_carries(input [MDK_CR_DATA_W-1:0] row,
                                           input [MDK_CR_DATA_W-1:0] addend);
    reg [MDK_CNT_WIDE_W-1:0] carries;
    begin
      carries = prefix_carries(
          {
            {(MDK_CNT_WIDE_W - MDK_CNT_NARROW_W) {1'b0}}, row[MDK_CR_PASS+:MDK_CNT_NARROW_W]
          },
          {
            {(MDK_CNT_WIDE_W - MDK_CNT_NARROW_W) {1'b0}}, addend[MDK_CR_PASS+:MDK_CNT_NARROW_W]
          }
      );
      row_carries[MDK_CR_PASS+:MDK_CNT_NARROW_W] = carries[MDK_CNT_NARROW_W-1:0];
      carries = prefix_carries(
          {
            {(MDK_CNT_WIDE_W - MDK_CNT_NARROW_W) {1'b0}}, row[MDK_CR_FAIL+:MDK_CNT_NARROW_W]
          },
          {
            {(MDK_CNT_WIDE_W - MDK_CNT_NARROW_W) {1'b0}}, addend[MDK_CR_FAIL+:MDK_CNT_NARROW_W]
          }
      );
      row_carries[MDK_CR_FAIL+:MDK_CNT_NARROW_W] = carries[MDK_CNT_NARROW_W-1:0];
      carries = prefix_carries(
          {
            {(MDK_CNT_WIDE_W - MDK_CNT_NARROW_W) {1'b0}}, row[MDK_CR_ONE_MM+:MDK_CNT_NARROW_W]
          },
          {
            {(MDK_CNT_WIDE_W - MDK_CNT_NARROW_W) {1'b0}}, addend[MDK_CR_ONE_MM+:MDK_CNT_NARROW_W]
          }
      );
      row_carries[MDK_CR_ONE_MM+:MDK_CNT_NARROW_W] = carries[MDK_CNT_NARROW_W-1:0];
      carries = prefix_carries(
          {
            {(MDK_CNT_WIDE_W - MDK_CNT_NARROW_W) {1'b0}}, row[MDK_CR_TRIM+:MDK_CNT_NARROW_W]
          },
          {
            {(MDK_CNT_WIDE_W - MDK_CNT_NARROW_W) {1'b0}}, addend[MDK_CR_TRIM+:MDK_CNT_NARROW_W]
          }
      );
      row_carries[MDK_CR_TRIM+:MDK_CNT_NARROW_W] = carries[MDK_CNT_NARROW_W-1:0];
      carries = prefix_carries(row[MDK_CR_Q30+:MDK_CNT_WIDE_W], addend[MDK_CR_Q30+:MDK_CNT_WIDE_W]);
      row_carries[MDK_CR_Q30+:MDK_CNT_WIDE_W] = carries;
      carries =
          prefix_carries(row[MDK_CR_YIELD+:MDK_CNT_WIDE_W], addend[MDK_CR_YIELD+:MDK_CNT_WIDE_W]);
      row_carries[MDK_CR_YIELD+:MDK_CNT_WIDE_W] = carries;
    end
  endfunction

  // event entry from a row
  function [MDK_RING_ENTRY_W-1:0] event_entry(
      input [MDK_EVT_TYPE_W-1:0] kind, input [MDK_CTX_W-1:0] owner, input [MDK_CR_W-1:0] row);
    reg [3*WORD_W-1:0] words;
    begin
      if (kind == MDK_EVT_COUNTERS) begin
        words = {
          {(WORD_W - MDK_CNT_WIDE_W) {1'b0}},
          row[MDK_CR_YIELD+:MDK_CNT_WIDE_W],
          {(WORD_W - MDK_CNT_WIDE_W - MDK_CNT_NARROW_W) {1'b0}},
          row[MDK_CR_TRIM+:MDK_CNT_WIDE_W+MDK_CNT_NARROW_W],
          {(WORD_W - 3 * MDK_CNT_NARROW_W) {1'b0}},
          row[MDK_CR_PASS+:3*MDK_CNT_NARROW_W]
        };
      end else begin
        words = {{(3 * WORD_W - MDK_CR_W) {1'b0}}, row};
      end
      event_entry = {
        words,
        {(WORD_W - CTX16_W - MDK_EVT_TYPE_W) {1'b0}},
        {(CTX16_W - MDK_CTX_W) {1'b0}},
        owner,
        kind
      };
    end
  endfunction

  // schedule
  reg                       cnt_valid_s1;
  reg                       cnt_valid_s2;
  reg                       cnt_valid_s3;
  reg                       cnt_write_s4;
  reg                       cnt_write_s5;
  reg                       cnt_write_s6;
  wire                      cnt_adv;
  wire                      cnt_decide;
  wire                      cnt_ram_write;
  reg  [  MDK_SAMPLE_W-1:0] cnt_sweep_idx;

  // record through the read stages
  wire [     MDK_CTX_W-1:0] cnt_ctx_s1;
  wire [       FLAGS_W-1:0] cnt_flags_s1;
  wire [     MDK_POS_W-1:0] cnt_q30_s1;
  wire [     MDK_POS_W-1:0] cnt_yield_s1;
  wire [     MDK_SEQ_W-1:0] cnt_seq_s1;
  wire                      cnt_fwd_hit_s1;
  wire [     MDK_CTX_W-1:0] cnt_ctx_s2;
  wire [       FLAGS_W-1:0] cnt_flags_s2;
  wire [     MDK_POS_W-1:0] cnt_q30_s2;
  wire [     MDK_POS_W-1:0] cnt_yield_s2;
  wire [     MDK_SEQ_W-1:0] cnt_seq_s2;
  wire [      MDK_CR_W-1:0] cnt_row_ctx_s2;
  wire [      MDK_CR_W-1:0] cnt_ram_rdata;
  wire [      MDK_CR_W-1:0] cnt_row_ctx_s1;
  wire                      cnt_row_bad_s1;
  wire                      cnt_sample_s1;

  // decision stage
  reg                       cnt_bad_q_s3;
  wire                      cnt_sample_s3;
  wire                      cnt_undet_s3;
  wire                      cnt_quar_s3;
  wire                      cnt_use_q;
  wire                      cnt_final_q;
  wire                      cnt_base_bad;
  wire [      MDK_CR_W-1:0] cnt_base;
  wire [ MDK_CR_DATA_W-1:0] cnt_base_data;
  wire [ MDK_CR_DATA_W-1:0] cnt_addend;
  wire [ MDK_CR_DATA_W-1:0] cnt_sum_data;
  wire [  MDK_CR_PAR_W-1:0] cnt_sum_par;
  wire                      cnt_overflow;
  wire [      MDK_CR_W-1:0] cnt_sum;
  wire [      MDK_CR_W-1:0] cnt_f_new;
  wire [      MDK_CR_W-1:0] cnt_c_new;
  wire                      cnt_pass_s3;
  wire                      cnt_fail_s3;

  // write-back and forwarding
  wire [  MDK_SAMPLE_W-1:0] cnt_fwd_ctx;
  wire [      MDK_CR_W-1:0] cnt_fwd_row;
  wire [      MDK_CR_W-1:0] cnt_undet_row;
  wire [      MDK_CR_W-1:0] cnt_quar_row;
  reg                       cnt_ram_write_s4;

  // events
  reg                       cnt_evt_a_valid;
  wire [MDK_EVT_TYPE_W-1:0] cnt_evt_a_type;
  wire [     MDK_CTX_W-1:0] cnt_evt_a_ctx;
  wire [      MDK_CR_W-1:0] cnt_evt_a_row;
  reg                       cnt_evt_b_valid;
  wire [MDK_EVT_TYPE_W-1:0] cnt_evt_b_type;
  wire [     MDK_CTX_W-1:0] cnt_evt_b_ctx;
  wire [      MDK_CR_W-1:0] cnt_evt_b_row;
  reg                       cnt_err_q_pend;
  wire                      cnt_pop_a;
  wire                      cnt_pop_b;
  wire                      cnt_pop_d;

  // drain
  reg  [               1:0] cnt_phase;
  reg                       cnt_drain_last;
  reg  [     MDK_CTX_W-1:0] cnt_drain_idx;
  wire                      cnt_drain_issue;
  wire                      cnt_drain_sample;
  reg                       cnt_drain_valid_s1;
  reg  [     MDK_CTX_W-1:0] cnt_drain_ctx_s1;
  reg                       cnt_drain_hit_s1;
  reg                       cnt_drain_valid_s2;
  wire [     MDK_CTX_W-1:0] cnt_drain_ctx_s2;
  wire [      MDK_CR_W-1:0] cnt_drain_row_s2;
  wire                      cnt_drain_decide;
  wire                      cnt_drain_bad;
  wire                      cnt_drain_nonzero;
  wire                      cnt_drain_clear_ram;
  wire                      cnt_drain_done;
  reg                       cnt_q_drained_s3;
  wire                      cnt_bad_q_used;
  reg                       cnt_evt_d_valid;
  wire [MDK_EVT_TYPE_W-1:0] cnt_evt_d_type;
  wire [     MDK_CTX_W-1:0] cnt_evt_d_ctx;
  wire [      MDK_CR_W-1:0] cnt_evt_d_row;
  reg                       cnt_drain_err_pend;
  wire [     MDK_CTX_W-1:0] cnt_drain_err_ctx;

  // error reports
  wire                      cnt_err_from_ss;
  wire                      cnt_err_from_q;
  wire                      cnt_err_from_drain;
  wire [     MDK_CTX_W-1:0] cnt_err_next_ctx;
  wire [     MDK_SEQ_W-1:0] cnt_err_q_seq;

  // counter scrub
  reg                       cnt_scrub_pend;
  reg  [  MDK_SAMPLE_W-1:0] cnt_scrub_idx;
  wire                      cnt_scrub_issue;
  reg                       cnt_scrub_s1;
  reg                       cnt_scrub_skip_s1;
  reg                       cnt_scrub_s2;
  reg                       cnt_scrub_skip_s2;
  wire                      cnt_scrub_find;
  wire                      cnt_drain_post;
  reg                       cnt_evt_d_scrub;
  reg                       cnt_evt_d_held;
  wire                      cnt_offer_d;

  // space-saving table
  wire                      cnt_ss_valid_s1;
  wire                      cnt_ss_valid_s2;
  wire                      cnt_ss_due;
  wire                      cnt_ss_err_pend;
  wire [    SS_ENTRY_W-1:0] cnt_ss_err_index;
  wire [     MDK_SEQ_W-1:0] cnt_ss_err_seq;
  wire                      cnt_ss_err_take;

  // advance with the context schedule
  assign cnt_adv = !ctx_cnt_hold;
  assign cnt_decide = cnt_valid_s3 && cnt_adv;
  assign cnt_ram_write = cnt_write_s6 && cnt_adv && cnt_ram_write_s4;

  // the phase follows the context unit's phase, since both start at reset and
  // move on the same hold
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_phase <= 2'd0;
    end else if (cnt_adv) begin
      cnt_phase <= cnt_phase + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_valid_s1 <= 1'b0;
      cnt_valid_s2 <= 1'b0;
      cnt_valid_s3 <= 1'b0;
      cnt_write_s4 <= 1'b0;
      cnt_write_s5 <= 1'b0;
      cnt_write_s6 <= 1'b0;
    end else if (cnt_adv) begin
      cnt_valid_s1 <= ctx_cnt_valid;
      cnt_valid_s2 <= cnt_valid_s1;
      cnt_valid_s3 <= cnt_valid_s2;
      cnt_write_s4 <= cnt_valid_s3;
      cnt_write_s5 <= cnt_write_s4;
      cnt_write_s6 <= cnt_write_s5;
    end
  end

  // reset sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_sweep_idx  <= {MDK_SAMPLE_W{1'b0}};
      cnt_sweep_done <= 1'b0;
    end else if (!cnt_sweep_done) begin
      cnt_sweep_idx  <= cnt_sweep_idx + 1'b1;
      cnt_sweep_done <= cnt_sweep_idx == LAST_SAMPLE;
    end
  end

  // counter RAM
  mdk_ram_sp #(
      .WIDTH (MDK_CR_W),
      .DEPTH (MDK_SAMPLES),
      .ADDR_W(MDK_SAMPLE_W),
      .MACRO (CNT_MACRO)
  ) u_rows (
      .clk(clk),
      .ram_ce(!cnt_sweep_done || (ctx_cnt_valid && !ctx_cnt_ctx[MDK_SAMPLE_W]) || cnt_ram_write ||
              (cnt_drain_issue && cnt_drain_sample) || cnt_scrub_issue || cnt_drain_clear_ram),
      .ram_we(!cnt_sweep_done || cnt_ram_write || cnt_drain_clear_ram),
      .ram_addr (!cnt_sweep_done ? cnt_sweep_idx : cnt_ram_write ? cnt_fwd_ctx :
          cnt_drain_clear_ram ? cnt_drain_ctx_s2[MDK_SAMPLE_W-1:0] :
          cnt_drain_issue ? cnt_drain_idx[MDK_SAMPLE_W-1:0] : cnt_scrub_issue ? cnt_scrub_idx :
          ctx_cnt_ctx[MDK_SAMPLE_W-1:0]),
      .ram_wdata((!cnt_sweep_done || cnt_drain_clear_ram) ? ROW_ZERO : cnt_fwd_row),
      .ram_rdata(cnt_ram_rdata)
  );

  // stage 1: read issued
  mdk_greg #(
      .WIDTH(STAGE_W + 2),
      .RESET(0)
  ) u_stage1 (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(ctx_cnt_valid),
      .reg_d({
        ctx_cnt_ss_valid,
        cnt_write_s4 && cnt_ram_write_s4 && (cnt_fwd_ctx == ctx_cnt_ctx[MDK_SAMPLE_W-1:0]),
        ctx_cnt_seq,
        ctx_cnt_yield,
        ctx_cnt_q30,
        ctx_cnt_inc_trim,
        ctx_cnt_inc_one_mm,
        ctx_cnt_inc_fail,
        ctx_cnt_inc_pass,
        ctx_cnt_ctx
      }),
      .reg_q({
        cnt_ss_valid_s1,
        cnt_fwd_hit_s1,
        cnt_seq_s1,
        cnt_yield_s1,
        cnt_q30_s1,
        cnt_flags_s1,
        cnt_ctx_s1
      })
  );

  // stage 2: row as read, or as last written by the record ahead
  assign cnt_sample_s1 = !cnt_ctx_s1[MDK_SAMPLE_W];

  assign cnt_row_ctx_s1 = (cnt_drain_issue && cnt_drain_idx == cnt_ctx_s1) ? ROW_ZERO :
      cnt_sample_s1 ? (cnt_fwd_hit_s1 ? cnt_fwd_row : cnt_ram_rdata) :
      (cnt_ctx_s1 == CTX_UNDET) ? cnt_undet_row : cnt_quar_row;

  mdk_greg #(
      .WIDTH(STAGE_W + 1 + MDK_CR_W),
      .RESET(0)
  ) u_stage2 (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(cnt_adv && cnt_valid_s1),
      .reg_d({
        cnt_row_ctx_s1,
        cnt_ss_valid_s1,
        cnt_seq_s1,
        cnt_yield_s1,
        cnt_q30_s1,
        cnt_flags_s1,
        cnt_ctx_s1
      }),
      .reg_q({
        cnt_row_ctx_s2,
        cnt_ss_valid_s2,
        cnt_seq_s2,
        cnt_yield_s2,
        cnt_q30_s2,
        cnt_flags_s2,
        cnt_ctx_s2
      })
  );

  // the record's own row is checked as it enters stage 2, so the context unit
  // has the result a cycle before the decision and holds its port from
  // registers only. it stays valid until the next record's row is read
  assign cnt_row_bad_s1 = cnt_row_ctx_s1[MDK_CR_DATA_W+:MDK_CR_PAR_W] != row_parity(
      cnt_row_ctx_s1[MDK_CR_DATA_W-1:0]
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cnt_ctx_perr <= 1'b0;
    else if (cnt_adv && cnt_valid_s1) cnt_ctx_perr <= cnt_row_bad_s1;
  end

  // stage 3 keeps only the parity checks. the record and its row stay in the
  // stage 2 registers until the next record replaces them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_bad_q_s3 <= 1'b0;
      cnt_q_drained_s3 <= 1'b0;
    end else if (cnt_adv && cnt_valid_s2) begin
      cnt_q_drained_s3 <= cnt_drain_valid_s1 && (cnt_drain_ctx_s1 == CTX_QUAR);
      cnt_bad_q_s3 <= cnt_quar_row[MDK_CR_DATA_W+:MDK_CR_PAR_W] != row_parity(
          cnt_quar_row[MDK_CR_DATA_W-1:0]
      );
    end
  end

  // stage 3: add to the final context's row
  assign cnt_sample_s3 = !cnt_ctx_s2[MDK_SAMPLE_W];
  assign cnt_undet_s3 = cnt_ctx_s2 == CTX_UNDET;
  assign cnt_quar_s3 = !cnt_sample_s3 && !cnt_undet_s3;
  assign cnt_use_q = ctx_cnt_quar && !cnt_quar_s3;
  assign cnt_final_q = ctx_cnt_quar || cnt_quar_s3;
  // a quarantine row that the drain takes in this slot counts as cleared
  assign cnt_bad_q_used = cnt_use_q && cnt_bad_q_s3 && !cnt_q_drained_s3;
  assign cnt_base_bad = cnt_use_q ? (cnt_bad_q_s3 || cnt_q_drained_s3) : cnt_ctx_perr;
  assign cnt_base = cnt_base_bad ? ROW_ZERO : cnt_use_q ? cnt_quar_row : cnt_row_ctx_s2;
  assign cnt_base_data = cnt_base[MDK_CR_DATA_W-1:0];

  // a record moved to quarantine at commit counts there as passing
  assign cnt_pass_s3 = ctx_cnt_quar || cnt_flags_s2[0];
  assign cnt_fail_s3 = !ctx_cnt_quar && cnt_flags_s2[1];

  assign cnt_addend = {
    {(MDK_CNT_WIDE_W - MDK_POS_W) {1'b0}},
    cnt_yield_s2,
    {(MDK_CNT_WIDE_W - MDK_POS_W) {1'b0}},
    cnt_q30_s2,
    {(MDK_CNT_NARROW_W - 1) {1'b0}},
    cnt_flags_s2[3],
    {(MDK_CNT_NARROW_W - 1) {1'b0}},
    cnt_flags_s2[2],
    {(MDK_CNT_NARROW_W - 1) {1'b0}},
    cnt_fail_s3,
    {(MDK_CNT_NARROW_W - 1) {1'b0}},
    cnt_pass_s3
  };

  assign cnt_sum_data[MDK_CR_PASS+:MDK_CNT_NARROW_W] =
      cnt_base_data[MDK_CR_PASS+:MDK_CNT_NARROW_W] + cnt_addend[MDK_CR_PASS+:MDK_CNT_NARROW_W];
  assign cnt_sum_data[MDK_CR_FAIL+:MDK_CNT_NARROW_W] =
      cnt_base_data[MDK_CR_FAIL+:MDK_CNT_NARROW_W] + cnt_addend[MDK_CR_FAIL+:MDK_CNT_NARROW_W];
  assign cnt_sum_data[MDK_CR_ONE_MM+:MDK_CNT_NARROW_W] =
      cnt_base_data[MDK_CR_ONE_MM+:MDK_CNT_NARROW_W] +
      cnt_addend[MDK_CR_ONE_MM+:MDK_CNT_NARROW_W];
  assign cnt_sum_data[MDK_CR_TRIM+:MDK_CNT_NARROW_W] =
      cnt_base_data[MDK_CR_TRIM+:MDK_CNT_NARROW_W] + cnt_addend[MDK_CR_TRIM+:MDK_CNT_NARROW_W];
  assign cnt_sum_data[MDK_CR_Q30+:MDK_CNT_WIDE_W] =
      cnt_base_data[MDK_CR_Q30+:MDK_CNT_WIDE_W] + cnt_addend[MDK_CR_Q30+:MDK_CNT_WIDE_W];
  assign cnt_sum_data[MDK_CR_YIELD+:MDK_CNT_WIDE_W] =
      cnt_base_data[MDK_CR_YIELD+:MDK_CNT_WIDE_W] + cnt_addend[MDK_CR_YIELD+:MDK_CNT_WIDE_W];

  // the new parity comes from the stored parity, the addend and the carries,
  // so an adder fault shows at the next read of the row
  assign cnt_sum_par = cnt_base[MDK_CR_DATA_W+:MDK_CR_PAR_W] ^ ~row_parity(
      cnt_addend ^ row_carries(cnt_base_data, cnt_addend)
  );
  assign cnt_sum = {cnt_sum_par, cnt_sum_data};

  // any counter at half range posts the row and clears it
  assign cnt_overflow = cnt_sum_data[MDK_CR_PASS+MDK_CNT_NARROW_W-1] ||
      cnt_sum_data[MDK_CR_FAIL+MDK_CNT_NARROW_W-1] ||
      cnt_sum_data[MDK_CR_ONE_MM+MDK_CNT_NARROW_W-1] ||
      cnt_sum_data[MDK_CR_TRIM+MDK_CNT_NARROW_W-1] ||
      cnt_sum_data[MDK_CR_Q30+MDK_CNT_WIDE_W-1] || cnt_sum_data[MDK_CR_YIELD+MDK_CNT_WIDE_W-1];

  assign cnt_f_new = cnt_overflow ? ROW_ZERO : cnt_sum;
  assign cnt_c_new = !cnt_final_q ? cnt_f_new : cnt_ctx_perr ? ROW_ZERO : cnt_row_ctx_s2;

  // row updates and forwarding
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cnt_ram_write_s4 <= 1'b0;
    else if (cnt_decide) cnt_ram_write_s4 <= cnt_sample_s3;
  end

  mdk_greg #(
      .WIDTH(MDK_SAMPLE_W + MDK_CR_W),
      .RESET(0)
  ) u_fwd (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(cnt_decide && cnt_sample_s3),
      .reg_d ({cnt_c_new, cnt_ctx_s2[MDK_SAMPLE_W-1:0]}),
      .reg_q ({cnt_fwd_row, cnt_fwd_ctx})
  );

  // the undetermined and quarantine rows keep a reset of every bit, parity
  // included, because no sweep passes over them. a record decided in the
  // same cycle as a drain of the row has already seen the clear
  mdk_greg #(
      .WIDTH(MDK_CR_W),
      .RESET(1),
      .RESET_VALUE(ROW_ZERO)
  ) u_undet_row (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en((cnt_decide && cnt_undet_s3) || (cnt_drain_decide && cnt_drain_ctx_s2 == CTX_UNDET)),
      .reg_d ((cnt_decide && cnt_undet_s3) ? cnt_c_new : ROW_ZERO),
      .reg_q (cnt_undet_row)
  );

  mdk_greg #(
      .WIDTH(MDK_CR_W),
      .RESET(1),
      .RESET_VALUE(ROW_ZERO)
  ) u_quar_row (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en((cnt_decide && cnt_final_q) || (cnt_drain_decide && cnt_drain_ctx_s2 == CTX_QUAR)),
      .reg_d ((cnt_decide && cnt_final_q) ? cnt_f_new : ROW_ZERO),
      .reg_q (cnt_quar_row)
  );

  // slot a holds the record's own row when it fails parity, slot b the final
  // row when it fails parity or reaches half range. decisions wait while
  // either is full, so neither is ever overwritten
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_evt_a_valid <= 1'b0;
      cnt_evt_b_valid <= 1'b0;
    end else if (cnt_decide) begin
      cnt_evt_a_valid <= cnt_ctx_perr;
      cnt_evt_b_valid <= cnt_bad_q_used || cnt_overflow;
    end else begin
      if (cnt_pop_a) cnt_evt_a_valid <= 1'b0;
      if (cnt_pop_b) cnt_evt_b_valid <= 1'b0;
    end
  end

  // slot a always posts as suspect, so only its context and row are held
  assign cnt_evt_a_type = MDK_EVT_COUNTERS_SUSPECT;

  mdk_greg #(
      .WIDTH(MDK_CTX_W + MDK_CR_W),
      .RESET(0)
  ) u_evt_a (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(cnt_decide && cnt_ctx_perr),
      .reg_d ({cnt_row_ctx_s2, cnt_ctx_s2}),
      .reg_q ({cnt_evt_a_row, cnt_evt_a_ctx})
  );

  mdk_greg #(
      .WIDTH(MDK_EVT_TYPE_W + MDK_CTX_W + MDK_CR_W),
      .RESET(0)
  ) u_evt_b (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(cnt_decide && (cnt_bad_q_used || cnt_overflow)),
      .reg_d({
        cnt_bad_q_used ? MDK_EVT_COUNTERS_SUSPECT : MDK_EVT_COUNTERS,
        cnt_bad_q_used ? cnt_quar_row : cnt_sum,
        cnt_final_q ? CTX_QUAR : cnt_ctx_s2
      }),
      .reg_q({cnt_evt_b_type, cnt_evt_b_row, cnt_evt_b_ctx})
  );

  // slot d holds the drain's posts and the scrub's findings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_evt_d_valid <= 1'b0;
      cnt_evt_d_scrub <= 1'b0;
    end else if (cnt_drain_post) begin
      cnt_evt_d_valid <= 1'b1;
      cnt_evt_d_scrub <= cnt_scrub_s2;
    end else if (cnt_drain_done) begin
      cnt_evt_d_valid <= 1'b1;
      cnt_evt_d_scrub <= 1'b0;
    end else if (cnt_pop_d) begin
      cnt_evt_d_valid <= 1'b0;
    end
  end

  mdk_greg #(
      .WIDTH(MDK_EVT_TYPE_W + MDK_CTX_W + MDK_CR_W),
      .RESET(0)
  ) u_evt_d (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(cnt_drain_post || cnt_drain_done),
      .reg_d({
        cnt_drain_post ? (cnt_drain_bad ? MDK_EVT_COUNTERS_SUSPECT : MDK_EVT_COUNTERS) :
            MDK_EVT_DRAIN_DONE,
        cnt_drain_post ? cnt_drain_row_s2 : {MDK_CR_W{1'b0}},
        cnt_drain_post ? cnt_drain_ctx_s2 : {MDK_CTX_W{1'b0}}
      }),
      .reg_q({cnt_evt_d_type, cnt_evt_d_row, cnt_evt_d_ctx})
  );

  // an entry on offer stays until it is taken. slots a and b load only when
  // both are empty, so only slot d can be passed by a later load, and a d
  // entry that was offered keeps its place ahead of them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cnt_evt_d_held <= 1'b0;
    else cnt_evt_d_held <= cnt_offer_d && !rng_cnt_evt_ready;
  end

  assign cnt_offer_d = cnt_evt_d_valid &&
      (cnt_evt_d_held || (!cnt_evt_a_valid && !cnt_evt_b_valid));

  assign cnt_pop_a = rng_cnt_evt_ready && cnt_evt_a_valid && !cnt_evt_d_held;
  assign cnt_pop_b = rng_cnt_evt_ready && !cnt_evt_a_valid && cnt_evt_b_valid && !cnt_evt_d_held;
  assign cnt_pop_d = rng_cnt_evt_ready && cnt_offer_d;

  assign cnt_evt_valid = cnt_evt_a_valid || cnt_evt_b_valid || cnt_evt_d_valid;
  assign cnt_evt_entry = cnt_offer_d ? event_entry(
      cnt_evt_d_type, cnt_evt_d_ctx, cnt_evt_d_row
  ) : cnt_evt_a_valid ? event_entry(
      cnt_evt_a_type, cnt_evt_a_ctx, cnt_evt_a_row
  ) : event_entry(
      cnt_evt_b_type, cnt_evt_b_ctx, cnt_evt_b_row
  );
  // later decisions also wait while a scrub finding waits
  assign cnt_ctx_stall = !cnt_sweep_done || cnt_evt_a_valid || cnt_evt_b_valid ||
      (cnt_evt_d_valid && cnt_evt_d_scrub);

  // errors, the record's own row first and the quarantine row next
  assign cnt_err_from_ss = !cnt_decide && cnt_ss_err_pend;
  assign cnt_err_from_q = !cnt_decide && !cnt_ss_err_pend && cnt_err_q_pend;
  assign cnt_err_from_drain = !cnt_decide && !cnt_ss_err_pend && !cnt_err_q_pend &&
      cnt_drain_err_pend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_err_valid <= 1'b0;
      cnt_err_q_pend <= 1'b0;
      cnt_drain_err_pend <= 1'b0;
    end else begin
      if (cnt_drain_decide && cnt_drain_bad && !cnt_scrub_skip_s2) cnt_drain_err_pend <= 1'b1;
      else if (cnt_err_from_drain) cnt_drain_err_pend <= 1'b0;

      // other reports in free cycles
      if (cnt_decide) begin
        cnt_err_valid  <= cnt_ctx_perr || cnt_bad_q_used;
        cnt_err_q_pend <= cnt_ctx_perr && cnt_bad_q_used;
      end else begin
        cnt_err_valid <= cnt_ss_err_pend || cnt_err_q_pend || cnt_drain_err_pend;
        if (cnt_err_from_q) cnt_err_q_pend <= 1'b0;
      end
    end
  end

  mdk_greg #(
      .WIDTH(MDK_CTX_W),
      .RESET(0)
  ) u_drain_err (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(cnt_drain_decide && cnt_drain_bad && !cnt_scrub_skip_s2),
      .reg_d (cnt_drain_ctx_s2),
      .reg_q (cnt_drain_err_ctx)
  );

  // the report fields are read only with cnt_err_valid
  mdk_greg #(
      .WIDTH(MDK_ERR_SRC_W + MDK_ERR_INDEX_W + MDK_SEQ_W),
      .RESET(0)
  ) u_err (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(cnt_decide || cnt_ss_err_pend || cnt_err_q_pend || cnt_drain_err_pend),
      .reg_d({
        cnt_err_from_ss ? MDK_ERR_SPACE_SAVING : MDK_ERR_COUNTER,
        cnt_err_from_ss ? {{(MDK_ERR_INDEX_W - SS_ENTRY_W) {1'b0}}, cnt_ss_err_index} :
            {{(MDK_ERR_INDEX_W - MDK_CTX_W) {1'b0}}, cnt_err_next_ctx},
        cnt_decide ? cnt_seq_s2 : cnt_err_from_ss ? cnt_ss_err_seq :
            cnt_err_from_q ? cnt_err_q_seq : {MDK_SEQ_W{1'b0}}
      }),
      .reg_q({cnt_err_src, cnt_err_index, cnt_err_seq})
  );

  // a space-saving report can go between the record's two reports, so the
  // quarantine row's report keeps the record's sequence number apart
  mdk_greg #(
      .WIDTH(MDK_SEQ_W),
      .RESET(0)
  ) u_err_q_seq (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(cnt_decide && cnt_ctx_perr && cnt_bad_q_used),
      .reg_d (cnt_seq_s2),
      .reg_q (cnt_err_q_seq)
  );

  assign cnt_err_next_ctx = cnt_decide ? (cnt_ctx_perr ? cnt_ctx_s2 : CTX_QUAR) :
      cnt_err_from_q ? CTX_QUAR : cnt_drain_err_ctx;

  assign cnt_ss_err_take = !cnt_decide && cnt_ss_err_pend;

  // drain
  // one row per slot is read in phase 1 and cleared in phase 3, the two spare
  // RAM slots. the read takes the write still owed by the record one slot
  // ahead, and a record that reads the same row in this slot sees it cleared,
  // so every update lands either in this post or in a later one
  assign cnt_drain_issue = cnt_drain_busy && !cnt_drain_last && (cnt_phase == 2'd1) && cnt_adv &&
      !cnt_evt_d_valid && !cnt_drain_err_pend;
  assign cnt_drain_sample = !cnt_drain_idx[MDK_SAMPLE_W];
  assign cnt_drain_decide = cnt_drain_valid_s2 && cnt_adv;
  assign cnt_drain_bad = cnt_drain_row_s2[MDK_CR_DATA_W+:MDK_CR_PAR_W] != row_parity(
      cnt_drain_row_s2[MDK_CR_DATA_W-1:0]
  );
  assign cnt_drain_nonzero = |cnt_drain_row_s2[MDK_CR_DATA_W-1:0];
  assign cnt_drain_post = cnt_drain_decide && (cnt_scrub_s2 ? cnt_scrub_find : (cnt_drain_bad || cnt_drain_nonzero));
  assign cnt_drain_clear_ram = cnt_drain_decide && !cnt_drain_ctx_s2[MDK_SAMPLE_W] &&
      (!cnt_scrub_s2 || cnt_scrub_find);
  assign cnt_drain_done = cnt_drain_busy && cnt_drain_last && !cnt_drain_valid_s1 &&
      !cnt_drain_valid_s2 && !cnt_evt_d_valid && !cnt_drain_err_pend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_drain_busy   <= 1'b0;
      cnt_drain_last   <= 1'b0;
      cnt_drain_idx    <= {MDK_CTX_W{1'b0}};
      cnt_drain_valid_s1     <= 1'b0;
      cnt_drain_ctx_s1 <= {MDK_CTX_W{1'b0}};
      cnt_drain_hit_s1 <= 1'b0;
      cnt_drain_valid_s2     <= 1'b0;
    end else begin
      if (!cnt_drain_busy && csr_cmd_drain && cnt_sweep_done) begin
        cnt_drain_busy <= 1'b1;
        cnt_drain_last <= 1'b0;
        cnt_drain_idx  <= {MDK_CTX_W{1'b0}};
      end else if (cnt_drain_done) begin
        cnt_drain_busy <= 1'b0;
      end
      if (cnt_drain_issue) begin
        cnt_drain_idx <= cnt_drain_idx + 1'b1;
        cnt_drain_last <= cnt_drain_idx == CTX_QUAR;
        cnt_drain_ctx_s1 <= cnt_drain_idx;
        cnt_drain_hit_s1 <= cnt_drain_sample && cnt_write_s5 && cnt_ram_write_s4 &&
            (cnt_fwd_ctx == cnt_drain_idx[MDK_SAMPLE_W-1:0]);
      end
      if (cnt_scrub_issue) begin
        cnt_drain_ctx_s1 <= {1'b0, cnt_scrub_idx};
        cnt_drain_hit_s1 <= 1'b0;
      end
      if (cnt_adv) begin
        cnt_drain_valid_s1 <= cnt_drain_issue || cnt_scrub_issue;
        cnt_drain_valid_s2 <= cnt_drain_valid_s1;
      end
    end
  end

  mdk_greg #(
      .WIDTH(MDK_CTX_W + MDK_CR_W),
      .RESET(0)
  ) u_drain_s2 (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(cnt_adv && cnt_drain_valid_s1),
      .reg_d({
        !cnt_drain_ctx_s1[MDK_SAMPLE_W] ? (cnt_drain_hit_s1 ? cnt_fwd_row : cnt_ram_rdata) :
            (cnt_drain_ctx_s1 == CTX_UNDET) ? cnt_undet_row : cnt_quar_row,
        cnt_drain_ctx_s1
      }),
      .reg_q({cnt_drain_row_s2, cnt_drain_ctx_s2})
  );

  // counter scrub
  // a step reads one row in the drain's read slot and goes through the drain's
  // stages. a row that a record read in this frame or in the last one still has
  // a write pending, so it is skipped, and a finding is cleared before any
  // later record reads the row
  assign cnt_scrub_issue = cnt_scrub_pend && cnt_sweep_done && !cnt_drain_busy && (cnt_phase == 2'd1) &&
      cnt_adv && !cnt_evt_d_valid && !cnt_drain_err_pend;
  assign cnt_scrub_find = cnt_scrub_s2 && !cnt_scrub_skip_s2 && cnt_drain_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_scrub_pend    <= 1'b0;
      cnt_scrub_idx     <= {MDK_SAMPLE_W{1'b0}};
      cnt_scrub_s1      <= 1'b0;
      cnt_scrub_skip_s1 <= 1'b0;
      cnt_scrub_s2      <= 1'b0;
      cnt_scrub_skip_s2 <= 1'b0;
    end else begin
      if (csr_scrub_tick) cnt_scrub_pend <= 1'b1;
      else if (cnt_scrub_issue) cnt_scrub_pend <= 1'b0;
      if (cnt_scrub_issue) cnt_scrub_idx <= cnt_scrub_idx + 1'b1;
      if (cnt_drain_issue || cnt_scrub_issue) begin
        cnt_scrub_s1 <= cnt_scrub_issue;
        cnt_scrub_skip_s1 <= cnt_scrub_issue &&
            ((cnt_write_s5 && cnt_ram_write_s4 && cnt_fwd_ctx == cnt_scrub_idx) ||
             (cnt_valid_s1 && cnt_ctx_s1 == {1'b0, cnt_scrub_idx}));
      end
      if (cnt_adv && cnt_drain_valid_s1) begin
        cnt_scrub_s2      <= cnt_scrub_s1;
        cnt_scrub_skip_s2 <= cnt_scrub_skip_s1;
      end
    end
  end

  // space-saving table
  assign cnt_ss_due = cnt_valid_s3 && cnt_ss_valid_s2;

  mdk_cnt_ss u_ss (
      .clk          (clk),
      .rst_n        (rst_n),
      .ss_sweep     (!cnt_sweep_done),
      .ss_clear     (csr_cmd_ss_clear),
      .ss_key_load  (ctx_cnt_valid && ctx_cnt_ss_valid),
      .ss_key_in    (ctx_cnt_ss_key),
      .ss_seq_in    (ctx_cnt_seq),
      .ss_due       (cnt_ss_due),
      .ss_update    (cnt_decide && cnt_ss_valid_s2 && !ctx_cnt_quar),
      .csr_tbl_req  (csr_tbl_req),
      .csr_tbl_we   (csr_tbl_we),
      .csr_tbl_sel  (csr_tbl_sel),
      .csr_tbl_index(csr_tbl_index),
      .cnt_tbl_ack  (cnt_tbl_ack),
      .cnt_tbl_rdata(cnt_tbl_rdata),
      .cnt_tbl_perr (cnt_tbl_perr),
      .ss_err_pend  (cnt_ss_err_pend),
      .ss_err_index (cnt_ss_err_index),
      .ss_err_seq   (cnt_ss_err_seq),
      .ss_err_take  (cnt_ss_err_take)
  );

  assign cnt_idle = !(cnt_valid_s1 || cnt_valid_s2 || cnt_valid_s3 || cnt_write_s4 ||
      cnt_write_s5 || cnt_write_s6) &&
      !cnt_evt_a_valid && !cnt_evt_b_valid && !cnt_evt_d_valid && !cnt_err_valid &&
      !cnt_err_q_pend && !cnt_drain_busy;

endmodule
