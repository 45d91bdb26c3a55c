module mdk_adp (
    clk,
    rst_n,
    csr_rs_count,
    csr_rs_type,
    csr_rs_len,
    csr_adp_bases,
    csr_adp_len,
    csr_adp_minov,
    csr_adp_rate,
    csr_adp_sel,
    prs_adp_valid,
    prs_adp_data,
    prs_adp_sop,
    prs_adp_eop,
    prs_adp_abort,
    prs_adp_pos0,
    adp_res_valid,
    adp_res_len,
    adp_res_trimmed,
    adp_res_perr,
    adp_err_valid,
    adp_err_src,
    adp_err_index,
    adp_err_seq,
    adp_idle
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_ring.vh"

  localparam integer READS = 2;
  localparam integer RS_TYPE_W = MDK_SEGS * MDK_SEG_TYPE_W;
  localparam integer RS_LEN_W = MDK_SEGS * MDK_SEG_LEN_W;
  localparam integer ADP_BASES_W = MDK_ADP_MAX * MDK_BASE_W;
  localparam integer POS0_W = MDK_POS_W + 1;
  localparam integer STOP_W = MDK_POS_W + 2;
  localparam integer CALC_W = MDK_POS_W + 3;
  localparam integer WINDOW_LANES = MDK_LANES + MDK_ADP_CARRY;
  localparam integer LANE_IDX_W = $clog2(MDK_LANES);
  localparam integer EDGE_W = LANE_IDX_W + 1;
  localparam [CALC_W-1:0] LANES_CALC = MDK_LANES[CALC_W-1:0];
  localparam integer CLASSES = 5;
  localparam integer CLASS_OUTSIDE = 4;
  localparam integer CODE_BITS = 6;
  localparam integer CODE_W = MDK_ADP_MAX * CODE_BITS;
  localparam integer HELD_W = 1 + READS * POS0_W + MDK_LANES * (4 + MDK_BASE_W);
  localparam integer EARLIEST_W = MDK_POS_W + 1;

  input wire clk;
  input wire rst_n;

  // configuration
  input wire [3:0] csr_rs_count;
  input wire [RS_TYPE_W-1:0] csr_rs_type;
  input wire [RS_LEN_W-1:0] csr_rs_len;
  input wire [MDK_ADAPTERS*ADP_BASES_W-1:0] csr_adp_bases;
  input wire [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_len;
  input wire [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_minov;
  input wire [MDK_ADAPTERS*MDK_ADP_RATE_W-1:0] csr_adp_rate;
  input wire [READS-1:0] csr_adp_sel;

  // template beats
  input wire prs_adp_valid;
  input wire [MDK_BEAT_W-1:0] prs_adp_data;
  input wire prs_adp_sop;
  input wire prs_adp_eop;
  input wire prs_adp_abort;
  input wire [READS*POS0_W-1:0] prs_adp_pos0;

  // results
  output reg adp_res_valid;
  output reg [READS*MDK_POS_W-1:0] adp_res_len;
  output reg [READS-1:0] adp_res_trimmed;
  output reg adp_res_perr;

  // errors and status
  output reg adp_err_valid;
  output wire [MDK_ERR_SRC_W-1:0] adp_err_src;
  output reg [MDK_ERR_INDEX_W-1:0] adp_err_index;
  output reg [MDK_SEQ_W-1:0] adp_err_seq;
  output wire adp_idle;

  // configuration
  wire [READS*MDK_POS_W-1:0] adp_cfg_len;
  wire [READS*STOP_W-1:0] adp_cfg_stop;
  wire [CODE_W-1:0] adp_cfg_code;
  wire [MDK_ADP_LEN_W-1:0] adp_cfg_threshold;

  // record state
  reg adp_open;
  reg [MDK_BEAT_NUM_W-1:0] adp_beat_next;
  reg [MDK_SEQ_W-1:0] adp_seq_next;
  wire adp_take;
  wire [MDK_BEAT_NUM_W-1:0] adp_beat_in;

  // lanes of an arriving beat
  reg [CALC_W-1:0] adp_pos_in;
  reg [CALC_W-1:0] adp_calc_in;
  reg [EDGE_W-1:0] adp_low_in;
  reg [EDGE_W-1:0] adp_end_in;
  reg [EDGE_W-1:0] adp_stop_in;
  reg [MDK_LANES-1:0] adp_read0_in;
  reg [MDK_LANES-1:0] adp_read1_in;
  reg [MDK_LANES-1:0] adp_start_in;
  reg [MDK_LANES*MDK_BASE_W-1:0] adp_base_in;
  reg [MDK_LANES-1:0] adp_nocall_in;
  reg [MDK_LANES-1:0] adp_bad_in;
  wire adp_perr_in;
  integer read_in;
  integer lane_in;
  integer lane_data;

  // held beat
  reg adp_valid_s0;
  reg adp_sop_s0;
  reg adp_eop_s0;
  wire adp_perr_s0;
  wire [MDK_LANES*MDK_BASE_W-1:0] adp_base_s0;
  wire [MDK_LANES-1:0] adp_nocall_s0;
  wire [MDK_LANES-1:0] adp_read0_s0;
  wire [MDK_LANES-1:0] adp_read1_s0;
  wire [MDK_LANES-1:0] adp_start_s0;
  wire [READS*POS0_W-1:0] adp_pos0_s0;
  wire adp_evaluate_carry_s0;
  wire adp_evaluate_last_s0;
  wire adp_evaluate_s0;

  // held beat copy for read 1
  reg adp_valid_s1;
  reg adp_sop_s1;
  reg adp_eop_s1;
  reg adp_perr_s1;
  reg adp_carry_s1;
  reg adp_any1_s1;
  reg [MDK_LANES*MDK_BASE_W-1:0] adp_base_s1;
  reg [MDK_LANES-1:0] adp_nocall_s1;
  reg [MDK_LANES-1:0] adp_read1_s1;
  reg [MDK_LANES-1:0] adp_start1_s1;
  reg [MDK_POS_W-1:0] adp_pos1_s1;

  // scoring slot
  reg [CALC_W-1:0] adp_carry_end;
  reg [MDK_ADP_CARRY-1:0] adp_carry_read0;
  integer lane_carry;
  wire adp_slot1;
  wire adp_slot1_next;
  reg [WINDOW_LANES*MDK_BASE_W-1:0] adp_window_base;
  reg [WINDOW_LANES-1:0] adp_window_nocall;
  reg [WINDOW_LANES-1:0] adp_window_read;
  reg [WINDOW_LANES*CLASSES-1:0] adp_window_class;
  wire [MDK_LANES-1:0] adp_slot_start;
  wire [MDK_POS_W-1:0] adp_slot_pos;
  wire [MDK_LANES-1:0] adp_pass;
  reg [MDK_LANES-1:0] adp_encoder_found;
  reg [MDK_LANES*LANE_IDX_W-1:0] adp_encoder_idx;
  integer node;
  reg [LANE_IDX_W-1:0] adp_idx;
  reg adp_found;
  integer lane_win;
  integer lane_class;
  integer kind;

  // slot results
  reg adp_slot1_s2;
  reg [MDK_POS_W-1:0] adp_pos_s2;
  reg adp_valid0_s2;
  reg adp_first0_s2;
  reg adp_valid1_s2;
  reg adp_first1_s2;
  reg adp_last1_s2;
  reg adp_perr_s2;
  reg [LANE_IDX_W-1:0] adp_idx_s2;
  reg adp_found_s2;
  wire [MDK_POS_W-1:0] adp_start_pos_s2;
  integer level;

  // earliest start per read
  reg [READS-1:0] adp_earliest_en;
  reg [READS*EARLIEST_W-1:0] adp_earliest_d;
  wire [READS*EARLIEST_W-1:0] adp_earliest_q;
  reg adp_hit;
  reg adp_first;
  integer read_acc;

  // results
  reg [MDK_POS_W-1:0] adp_len0_s3;
  reg adp_trimmed0_s3;
  reg adp_done_s3;
  reg adp_perr_s3;

  mdk_adp_cfg u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_rs_count     (csr_rs_count),
      .csr_rs_type      (csr_rs_type),
      .csr_rs_len       (csr_rs_len),
      .csr_adp_bases    (csr_adp_bases),
      .csr_adp_len      (csr_adp_len),
      .csr_adp_minov    (csr_adp_minov),
      .csr_adp_rate     (csr_adp_rate),
      .csr_adp_sel      (csr_adp_sel),
      .adp_slot_next    (adp_slot1_next),
      .adp_slot_read    (adp_slot1),
      .adp_cfg_len      (adp_cfg_len),
      .adp_cfg_stop     (adp_cfg_stop),
      .adp_cfg_code     (adp_cfg_code),
      .adp_cfg_threshold(adp_cfg_threshold)
  );

  // lane flags of an arriving beat count from its lane 0. ingress has checked
  // the base count, so every read ends inside its record and the last beat
  // never needs carry lanes
  always @* begin
    adp_read0_in = {MDK_LANES{1'b0}};
    adp_read1_in = {MDK_LANES{1'b0}};
    adp_start_in = {MDK_LANES{1'b0}};
    for (read_in = 0; read_in < READS; read_in = read_in + 1) begin
      adp_pos_in = {
        {CALC_W - POS0_W{prs_adp_pos0[POS0_W*read_in+POS0_W-1]}},
        prs_adp_pos0[POS0_W*read_in+:POS0_W]
      };

      adp_calc_in = -adp_pos_in;
      if (!adp_pos_in[CALC_W-1]) adp_calc_in = {CALC_W{1'b0}};
      else if (adp_calc_in > LANES_CALC) adp_calc_in = LANES_CALC;
      adp_low_in = adp_calc_in[EDGE_W-1:0];

      adp_calc_in = {{CALC_W - MDK_POS_W{1'b0}}, adp_cfg_len[MDK_POS_W*read_in+:MDK_POS_W]} -
          adp_pos_in;
      if (adp_calc_in[CALC_W-1]) adp_calc_in = {CALC_W{1'b0}};
      else if (adp_calc_in > LANES_CALC) adp_calc_in = LANES_CALC;
      adp_end_in = adp_calc_in[EDGE_W-1:0];

      adp_calc_in = {adp_cfg_stop[STOP_W*read_in+STOP_W-1], adp_cfg_stop[STOP_W*read_in+:STOP_W]} -
          adp_pos_in;
      if (adp_calc_in[CALC_W-1]) adp_calc_in = {CALC_W{1'b0}};
      else if (adp_calc_in > LANES_CALC) adp_calc_in = LANES_CALC;
      adp_stop_in = adp_calc_in[EDGE_W-1:0];

      for (lane_in = 0; lane_in < MDK_LANES; lane_in = lane_in + 1) begin
        if (lane_in >= adp_low_in && lane_in < adp_end_in) begin
          if (read_in == 0) adp_read0_in[lane_in] = 1'b1;
          else adp_read1_in[lane_in] = 1'b1;
        end
        if (lane_in >= adp_low_in && lane_in < adp_stop_in) adp_start_in[lane_in] = 1'b1;
      end
    end
  end

  // bases, no-calls and parity
  always @* begin
    for (lane_data = 0; lane_data < MDK_LANES; lane_data = lane_data + 1) begin
      adp_base_in[MDK_BASE_W*lane_data+:MDK_BASE_W] = prs_adp_data[MDK_LANE_W*lane_data+:MDK_BASE_W];
      adp_nocall_in[lane_data] = prs_adp_data[MDK_LANE_W*lane_data+MDK_BASE_W+:MDK_QUAL_W] ==
          {MDK_QUAL_W{1'b0}};
      adp_bad_in[lane_data] = !(^prs_adp_data[MDK_LANE_W*lane_data+:MDK_LANE_W]);
    end
  end

  assign adp_perr_in = |((adp_read0_in | adp_read1_in) & adp_bad_in);

  // a beat of a record that is not open is ignored, so a stray beat after an
  // abort cannot join the next record
  assign adp_take = prs_adp_valid && (prs_adp_sop || adp_open);
  assign adp_beat_in = prs_adp_sop ? {MDK_BEAT_NUM_W{1'b0}} : adp_beat_next;

  // record state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_open      <= 1'b0;
      adp_beat_next <= {MDK_BEAT_NUM_W{1'b0}};
      adp_seq_next  <= {MDK_SEQ_W{1'b0}};
    end else if (adp_take) begin
      adp_open      <= !prs_adp_eop;
      adp_beat_next <= adp_beat_in + 1'b1;
      if (prs_adp_eop) adp_seq_next <= adp_seq_next + 1'b1;
    end else if (prs_adp_abort) begin
      adp_open <= 1'b0;
    end
  end

  // every template lane is checked as its beat arrives, so the beat that an
  // abort leaves behind is reported like any other
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) adp_err_valid <= 1'b0;
    else adp_err_valid <= adp_take && adp_perr_in;
  end

  always @(posedge clk) begin
    adp_err_index <= {{MDK_ERR_INDEX_W - MDK_BEAT_NUM_W{1'b0}}, adp_beat_in};
    adp_err_seq   <= adp_seq_next;
  end

  assign adp_err_src = MDK_ERR_ADP;

  // held beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_valid_s0 <= 1'b0;
      adp_sop_s0   <= 1'b0;
      adp_eop_s0   <= 1'b0;
    end else if (adp_take) begin
      adp_valid_s0 <= 1'b1;
      adp_sop_s0   <= prs_adp_sop;
      adp_eop_s0   <= prs_adp_eop;
    end else if (adp_evaluate_last_s0 || prs_adp_abort) begin
      adp_valid_s0 <= 1'b0;
    end
  end

  mdk_greg #(
      .WIDTH(HELD_W),
      .RESET(0)
  ) u_held (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(adp_take),
      .reg_d({
        (adp_perr_s0 && !prs_adp_sop) || adp_perr_in,
        prs_adp_pos0,
        adp_start_in,
        adp_read1_in,
        adp_read0_in,
        adp_nocall_in,
        adp_base_in
      }),
      .reg_q({
        adp_perr_s0,
        adp_pos0_s0,
        adp_start_s0,
        adp_read1_s0,
        adp_read0_s0,
        adp_nocall_s0,
        adp_base_s0
      })
  );

  // a held beat is scored when the next beat of its record arrives, with that
  // beat's first lanes as carry. the last beat of a record is scored on the
  // next clock, because every overlap in it ends inside it
  assign adp_evaluate_carry_s0 = prs_adp_valid && !prs_adp_sop && adp_valid_s0 && !adp_eop_s0;
  assign adp_evaluate_last_s0 = adp_valid_s0 && adp_eop_s0;
  assign adp_evaluate_s0 = adp_evaluate_carry_s0 || adp_evaluate_last_s0;

  // read 1 of a scored beat is scored one cycle later from this copy. its
  // carry lanes are then the first lanes of the held beat, which a carry
  // evaluation has just replaced with the next beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) adp_valid_s1 <= 1'b0;
    else adp_valid_s1 <= adp_evaluate_s0;
  end

  always @(posedge clk) begin
    adp_sop_s1    <= adp_sop_s0;
    adp_eop_s1    <= adp_eop_s0;
    adp_perr_s1   <= adp_perr_s0;
    adp_carry_s1  <= adp_evaluate_carry_s0;
    adp_any1_s1   <= |(adp_start_s0 & adp_read1_s0);
    adp_base_s1   <= adp_base_s0;
    adp_nocall_s1 <= adp_nocall_s0;
    adp_read1_s1  <= adp_read1_s0;
    adp_start1_s1 <= adp_start_s0 & adp_read1_s0;
    adp_pos1_s1   <= adp_pos0_s0[POS0_W+:MDK_POS_W];
  end

  // read 0 ends before read 1 starts, so a beat that follows one with read 1
  // starts has no read 0 start and the slot is free for the copy. the header
  // beat of the next record has no start either
  assign adp_slot1 = adp_valid_s1 && adp_any1_s1;
  assign adp_slot1_next = adp_evaluate_s0 && |(adp_start_s0 & adp_read1_s0);

  // carry lanes of read 0 are derived from the held beat's position, one beat
  // on, to keep the arriving beat's position arithmetic off the scoring path.
  // a held beat with a read 0 start has the read begun, so only the read's
  // end limits them
  always @* begin
    adp_carry_end = {{CALC_W - MDK_POS_W{1'b0}}, adp_cfg_len[0+:MDK_POS_W]} -
        {{CALC_W - POS0_W{adp_pos0_s0[POS0_W-1]}}, adp_pos0_s0[0+:POS0_W]} - LANES_CALC;
    if (adp_carry_end[CALC_W-1]) adp_carry_end = {CALC_W{1'b0}};
    else if (adp_carry_end > LANES_CALC) adp_carry_end = LANES_CALC;
    for (lane_carry = 0; lane_carry < MDK_ADP_CARRY; lane_carry = lane_carry + 1) begin
      adp_carry_read0[lane_carry] = lane_carry < adp_carry_end[EDGE_W-1:0];
    end
  end

  // window lanes
  always @* begin
    for (lane_win = 0; lane_win < WINDOW_LANES; lane_win = lane_win + 1) begin
      if (lane_win < MDK_LANES) begin
        adp_window_base[MDK_BASE_W*lane_win+:MDK_BASE_W] = adp_slot1 ?
            adp_base_s1[MDK_BASE_W*lane_win+:MDK_BASE_W] :
            adp_base_s0[MDK_BASE_W*lane_win+:MDK_BASE_W];
        adp_window_nocall[lane_win] = adp_slot1 ? adp_nocall_s1[lane_win] : adp_nocall_s0[lane_win];
        adp_window_read[lane_win] = adp_slot1 ? adp_read1_s1[lane_win] : adp_read0_s0[lane_win];
      end else begin
        adp_window_base[MDK_BASE_W*lane_win+:MDK_BASE_W] = adp_slot1 ?
            adp_base_s0[MDK_BASE_W*(lane_win-MDK_LANES)+:MDK_BASE_W] :
            adp_base_in[MDK_BASE_W*(lane_win-MDK_LANES)+:MDK_BASE_W];
        adp_window_nocall[lane_win] = adp_slot1 ? adp_nocall_s0[lane_win-MDK_LANES] :
            adp_nocall_in[lane_win-MDK_LANES];
        adp_window_read[lane_win] = adp_slot1 ?
            adp_carry_s1 && adp_read1_s0[lane_win-MDK_LANES] : adp_carry_read0[lane_win-MDK_LANES];
      end
    end
  end

  // a no-call in the read gets no class bit, so it matches only past the
  // adapter's length
  always @* begin
    for (lane_class = 0; lane_class < WINDOW_LANES; lane_class = lane_class + 1) begin
      for (kind = 0; kind < CLASSES; kind = kind + 1) begin
        if (kind == CLASS_OUTSIDE) begin
          adp_window_class[CLASSES*lane_class+kind] = !adp_window_read[lane_class];
        end else begin
          adp_window_class[CLASSES*lane_class+kind] = adp_window_read[lane_class] &&
              !adp_window_nocall[lane_class] &&
              adp_window_base[MDK_BASE_W*lane_class+:MDK_BASE_W] == kind[MDK_BASE_W-1:0];
        end
      end
    end
  end

  assign adp_slot_start = adp_slot1 ? adp_start1_s1 : adp_start_s0 & adp_read0_s0;
  assign adp_slot_pos   = adp_slot1 ? adp_pos1_s1 : adp_pos0_s0[0+:MDK_POS_W];

  // scoring of 32 starts
  genvar start;
  generate
    for (start = 0; start < MDK_LANES; start = start + 1) begin : g_start
      mdk_adp_start u_start (
          .adp_class_s0(adp_window_class[CLASSES*start+:MDK_ADP_MAX*CLASSES]),
          .adp_cfg_code(adp_cfg_code),
          .adp_cfg_threshold(adp_cfg_threshold),
          .adp_pass_s0(adp_pass[start])
      );
    end
  endgenerate

  // earliest passing start, by halves
  always @* begin
    adp_encoder_found = adp_slot_start & adp_pass;
    adp_encoder_idx   = {MDK_LANES * LANE_IDX_W{1'b0}};
    for (level = 0; level < LANE_IDX_W; level = level + 1) begin
      for (node = 0; node < (MDK_LANES >> (level + 1)); node = node + 1) begin
        if (adp_encoder_found[2*node]) begin
          adp_encoder_idx[LANE_IDX_W*node+:LANE_IDX_W] =
              adp_encoder_idx[LANE_IDX_W*2*node+:LANE_IDX_W];
        end else begin
          adp_encoder_idx[LANE_IDX_W*node+:LANE_IDX_W] =
              adp_encoder_idx[LANE_IDX_W*(2*node+1)+:LANE_IDX_W] | (1 << level);
        end
        adp_encoder_found[node] = adp_encoder_found[2*node] || adp_encoder_found[2*node+1];
      end
    end
    adp_found = adp_encoder_found[0];
    adp_idx   = adp_encoder_idx[0+:LANE_IDX_W];
  end

  // slot results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_valid0_s2 <= 1'b0;
      adp_valid1_s2 <= 1'b0;
    end else begin
      adp_valid0_s2 <= adp_evaluate_s0;
      adp_valid1_s2 <= adp_valid_s1;
    end
  end

  always @(posedge clk) begin
    adp_slot1_s2  <= adp_slot1;
    adp_found_s2  <= adp_found;
    adp_idx_s2    <= adp_idx;
    adp_pos_s2    <= adp_slot_pos;
    adp_first0_s2 <= adp_sop_s0;
    adp_first1_s2 <= adp_sop_s1;
    adp_last1_s2  <= adp_eop_s1;
    adp_perr_s2   <= adp_perr_s1;
  end

  assign adp_start_pos_s2 = adp_pos_s2 + {{MDK_POS_W - LANE_IDX_W{1'b0}}, adp_idx_s2};

  // beats are scored in order, so the first slot with a match holds the
  // earliest start of its read. a record's first slot of each read clears
  // the earliest start of that read
  always @* begin
    for (read_acc = 0; read_acc < READS; read_acc = read_acc + 1) begin
      adp_earliest_en[read_acc] = (read_acc == 0) ? adp_valid0_s2 : adp_valid1_s2;
      adp_first = (read_acc == 0) ? adp_first0_s2 : adp_first1_s2;
      adp_hit = adp_found_s2 && (adp_slot1_s2 == (read_acc == 1));
      adp_earliest_d[EARLIEST_W*read_acc+EARLIEST_W-1] = adp_hit ||
          (!adp_first && adp_earliest_q[EARLIEST_W*read_acc+EARLIEST_W-1]);
      if (adp_hit && (adp_first || !adp_earliest_q[EARLIEST_W*read_acc+EARLIEST_W-1]))
        adp_earliest_d[EARLIEST_W*read_acc+:MDK_POS_W] = adp_start_pos_s2;
      else
        adp_earliest_d[EARLIEST_W*read_acc+:MDK_POS_W] =
            adp_earliest_q[EARLIEST_W*read_acc+:MDK_POS_W];
    end
  end

  genvar acc;
  generate
    for (acc = 0; acc < READS; acc = acc + 1) begin : g_earliest
      mdk_greg #(
          .WIDTH(EARLIEST_W),
          .RESET(0)
      ) u_earliest (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(adp_earliest_en[acc]),
          .reg_d (adp_earliest_d[EARLIEST_W*acc+:EARLIEST_W]),
          .reg_q (adp_earliest_q[EARLIEST_W*acc+:EARLIEST_W])
      );
    end
  endgenerate

  // read 0 of a record is final one cycle before read 1 and is taken from its
  // register then, because the next record can clear it in the cycle after
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_done_s3   <= 1'b0;
      adp_res_valid <= 1'b0;
    end else begin
      adp_done_s3   <= adp_valid1_s2 && adp_last1_s2;
      adp_res_valid <= adp_done_s3;
    end
  end

  always @(posedge clk) begin
    adp_len0_s3 <= adp_earliest_q[EARLIEST_W-1] ? adp_earliest_q[0+:MDK_POS_W] :
        adp_cfg_len[0+:MDK_POS_W];
    adp_trimmed0_s3 <= adp_earliest_q[EARLIEST_W-1];
    adp_perr_s3 <= adp_perr_s2;
    adp_res_len <= {
      adp_earliest_q[2*EARLIEST_W-1] ? adp_earliest_q[EARLIEST_W+:MDK_POS_W] :
          adp_cfg_len[MDK_POS_W+:MDK_POS_W],
      adp_len0_s3
    };
    adp_res_trimmed <= {adp_earliest_q[2*EARLIEST_W-1], adp_trimmed0_s3};
    adp_res_perr <= adp_perr_s3;
  end

  assign adp_idle = !adp_open && !adp_valid_s0 && !adp_valid_s1 && !adp_valid0_s2 &&
      !adp_valid1_s2 && !adp_done_s3 && !adp_res_valid;

endmodule
