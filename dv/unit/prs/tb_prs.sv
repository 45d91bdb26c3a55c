`timescale 1ns / 1ps

module tb_prs;

  localparam int WATCHDOG = 300000;

  // the stream port opens 31 cycles after the run bit, so the read structure
  // has had at least that long to settle when the first beat arrives
  localparam int SETTLE = 31;
  localparam int SEGS = 8;
  localparam logic [2:0] TAG_T0 = 3'd0;
  localparam logic [2:0] TAG_T1 = 3'd1;
  localparam logic [2:0] TAG_INDEX = 3'd2;
  localparam logic [2:0] TAG_UMI = 3'd3;
  localparam logic [2:0] TAG_SKIP = 3'd4;
  localparam logic [2:0] TAG_HEADER = 3'd5;
  localparam logic [2:0] TAG_PAD = 3'd6;
  localparam int TYPE_TEMPLATE = 0;
  localparam int TYPE_INDEX = 1;
  localparam int TYPE_UMI = 2;
  localparam int TYPE_SKIP = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // read structure
  logic [  3:0] csr_rs_count = '0;
  logic [ 15:0] csr_rs_type = '0;
  logic [ 79:0] csr_rs_len = '0;

  // ingress side
  logic         ing_beat_valid = 1'b0;
  logic [287:0] ing_beat_data = '0;
  logic         ing_beat_sop = 1'b0;
  logic         ing_beat_eop = 1'b0;
  logic [  4:0] ing_beat_num = '0;
  logic         ing_rec_abort = 1'b0;
  logic [ 15:0] ing_rec_seq = '0;
  logic         prs_idx_valid;
  logic [ 47:0] prs_idx_half;
  logic [ 23:0] prs_idx_no_call;
  logic [ 15:0] prs_idx_seq;
  logic         prs_idx_perr;
  logic         prs_adp_valid;
  logic [287:0] prs_adp_data;
  logic         prs_adp_sop;
  logic         prs_adp_eop;
  logic         prs_adp_abort;
  logic [ 21:0] prs_adp_pos0;

  // read pass side
  logic         rbuf_rd_valid = 1'b0;
  logic [287:0] rbuf_rd_data = '0;
  logic         rbuf_rd_sop = 1'b0;
  logic         rbuf_rd_eop = 1'b0;
  logic [  4:0] rbuf_rd_num = '0;
  logic [  6:0] act_prs_k = '0;
  logic         prs_rp_valid;
  logic [287:0] prs_rp_data;
  logic         prs_rp_sop;
  logic         prs_rp_eop;
  logic [ 95:0] prs_rp_tag;
  logic         prs_st_valid;
  logic [ 23:0] prs_st_qsum;
  logic [ 13:0] prs_st_nocall;
  logic [107:0] prs_st_umi;
  logic         prs_st_perr;
  logic         prs_err_valid;
  logic [  3:0] prs_err_src;
  logic [ 15:0] prs_err_index;
  logic [ 15:0] prs_err_seq;
  logic         prs_idle;

  mdk_prs u_prs (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_rs_count   (csr_rs_count),
      .csr_rs_type    (csr_rs_type),
      .csr_rs_len     (csr_rs_len),
      .ing_beat_valid (ing_beat_valid),
      .ing_beat_data  (ing_beat_data),
      .ing_beat_sop   (ing_beat_sop),
      .ing_beat_eop   (ing_beat_eop),
      .ing_beat_num   (ing_beat_num),
      .ing_rec_abort  (ing_rec_abort),
      .ing_rec_seq    (ing_rec_seq),
      .prs_idx_valid  (prs_idx_valid),
      .prs_idx_half   (prs_idx_half),
      .prs_idx_no_call(prs_idx_no_call),
      .prs_idx_seq    (prs_idx_seq),
      .prs_idx_perr   (prs_idx_perr),
      .prs_adp_valid  (prs_adp_valid),
      .prs_adp_data   (prs_adp_data),
      .prs_adp_sop    (prs_adp_sop),
      .prs_adp_eop    (prs_adp_eop),
      .prs_adp_abort  (prs_adp_abort),
      .prs_adp_pos0   (prs_adp_pos0),
      .rbuf_rd_valid  (rbuf_rd_valid),
      .rbuf_rd_data   (rbuf_rd_data),
      .rbuf_rd_sop    (rbuf_rd_sop),
      .rbuf_rd_eop    (rbuf_rd_eop),
      .rbuf_rd_num    (rbuf_rd_num),
      .act_prs_k      (act_prs_k),
      .prs_rp_valid   (prs_rp_valid),
      .prs_rp_data    (prs_rp_data),
      .prs_rp_sop     (prs_rp_sop),
      .prs_rp_eop     (prs_rp_eop),
      .prs_rp_tag     (prs_rp_tag),
      .prs_st_valid   (prs_st_valid),
      .prs_st_qsum    (prs_st_qsum),
      .prs_st_nocall  (prs_st_nocall),
      .prs_st_umi     (prs_st_umi),
      .prs_st_perr    (prs_st_perr),
      .prs_err_valid  (prs_err_valid),
      .prs_err_src    (prs_err_src),
      .prs_err_index  (prs_err_index),
      .prs_err_seq    (prs_err_seq),
      .prs_idle       (prs_idle)
  );

  // read structure as the model sees it
  int seg_count;
  int seg_type[SEGS];
  int seg_len[SEGS];

  // one driven cycle of each side
  typedef struct packed {
    logic         valid;
    logic [287:0] data;
    logic         sop;
    logic         eop;
    logic [4:0]   num;
    logic         aborted;
  } ing_cycle_t;

  typedef struct packed {
    logic         valid;
    logic [287:0] data;
    logic         sop;
    logic         eop;
    logic [4:0]   num;
    logic [6:0]   k;
  } rp_cycle_t;

  // results the model expects, with the cycle they are due
  typedef struct packed {
    longint      due;
    logic [47:0] half;
    logic [23:0] nc;
    logic [15:0] seq;
    logic        perr;
  } idx_exp_t;

  typedef struct packed {
    longint       due;
    logic [287:0] data;
    logic         sop;
    logic         eop;
    logic [95:0]  tag;
  } rp_exp_t;

  typedef struct packed {
    longint       due;
    logic [23:0]  qsum;
    logic [13:0]  nocall;
    logic [107:0] umi;
    logic         perr;
  } st_exp_t;

  typedef struct packed {
    longint      due;
    logic [15:0] index;
    logic [15:0] seq;
  } err_exp_t;

  ing_cycle_t ing_q            [$];
  idx_exp_t   ing_idx_q        [$];
  bit         ing_perr_q       [$];
  rp_cycle_t  rp_q             [$];
  rp_exp_t    rp_beat_q        [$];
  st_exp_t    rp_st_q          [$];

  idx_exp_t   exp_idx          [$];
  err_exp_t   exp_err          [$];
  rp_exp_t    exp_rp           [$];
  st_exp_t    exp_st           [$];

  longint     cycle;
  int         checks;
  int         idx_seen;
  int         st_seen;
  int         beats_seen;
  int         errs_seen;
  int         model_seq;
  int         ing_gap_pct = 30;
  int         rp_gap_pct = 30;

  task automatic fail(input string what);
    $fatal(1, "tb_prs: FAIL at cycle %0d: %s", cycle, what);
  endtask

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) fail(what);
  endtask

  // read structure helpers
  function automatic int total_bases();
    int total = 0;
    for (int seg = 0; seg < seg_count; seg++) total += seg_len[seg];
    return total;
  endfunction

  function automatic int seg_start(input int seg);
    int start = 0;
    for (int earlier = 0; earlier < seg; earlier++) start += seg_len[earlier];
    return start;
  endfunction

  // n-th segment of a type, or -1
  function automatic int nth_segment(input int kind, input int rank);
    int seen = 0;
    for (int seg = 0; seg < seg_count; seg++) begin
      if (seg_type[seg] == kind) begin
        if (seen == rank) return seg;
        seen++;
      end
    end
    return -1;
  endfunction

  task automatic apply_structure();
    csr_rs_count <= 4'(seg_count);
    for (int seg = 0; seg < SEGS; seg++) begin
      csr_rs_type[2*seg+:2]  <= 2'(seg_type[seg]);
      csr_rs_len[10*seg+:10] <= 10'(seg_len[seg]);
    end
  endtask

  `include "mdk_tb_random.svh"

  mdk_tb_random main_random = new("main");
  mdk_tb_random filler_random = new("filler");

  // random read structure within the host software rules
  task automatic random_structure();
    int kinds[$];
    int templates = main_random.range(2, 0);
    int indexes = main_random.range(2, 0);
    int umis = main_random.range(2, 0);
    int skips;
    int others = 0;
    int umi_left = 12;
    int target;
    skips = main_random.range((8 - templates - indexes - umis > 3) ? 3 :
                           8 - templates - indexes - umis, 0);
    if (templates == 0 && skips == 0) templates = 1;
    for (int n = 0; n < templates; n++) kinds.push_back(TYPE_TEMPLATE);
    for (int n = 0; n < indexes; n++) kinds.push_back(TYPE_INDEX);
    for (int n = 0; n < umis; n++) kinds.push_back(TYPE_UMI);
    for (int n = 0; n < skips; n++) kinds.push_back(TYPE_SKIP);
    kinds.shuffle();
    seg_count = kinds.size();
    for (int seg = 0; seg < SEGS; seg++) begin
      seg_type[seg] = (seg < seg_count) ? kinds[seg] : main_random.range(3, 0);
      seg_len[seg]  = main_random.range(1023, 0);
    end
    for (int seg = 0; seg < seg_count; seg++) begin
      case (seg_type[seg])
        TYPE_INDEX: seg_len[seg] = main_random.range(12, 6);
        TYPE_UMI: begin
          seg_len[seg] = main_random.range(umi_left - (umis - 1), 1);
          umi_left -= seg_len[seg];
          umis--;
        end
        TYPE_SKIP: seg_len[seg] = main_random.range(40, 0);
        default: seg_len[seg] = 0;
      endcase
      if (seg_type[seg] != TYPE_TEMPLATE) others += seg_len[seg];
    end
    target = main_random.range(992, (others + 8 > 65) ? others + 8 : 65);
    if (main_random.range(3, 0) == 0) target = 992;
    others = 0;
    for (int seg = 0; seg < seg_count; seg++) begin
      if (seg_type[seg] == TYPE_TEMPLATE || (templates == 0 && seg_type[seg] == TYPE_SKIP)) begin
        seg_len[seg] = 1;
      end
      others += seg_len[seg];
    end
    while (others < target) begin
      int seg = main_random.range(seg_count - 1, 0);
      int grow;
      if (seg_type[seg] == TYPE_TEMPLATE || (templates == 0 && seg_type[seg] == TYPE_SKIP)) begin
        grow = main_random.range(target - others, 1);
        if (seg_len[seg] + grow > 1023) grow = 1023 - seg_len[seg];
        seg_len[seg] += grow;
        others += grow;
      end
    end
  endtask

  task automatic fixed_structure(input int kinds[], input int lens[]);
    seg_count = kinds.size();
    for (int seg = 0; seg < SEGS; seg++) begin
      seg_type[seg] = (seg < seg_count) ? kinds[seg] : TYPE_SKIP;
      seg_len[seg]  = (seg < seg_count) ? lens[seg] : 77;
    end
  endtask

  // records
  function automatic logic [8:0] lane_of(input logic [7:0] value);
    return {~^value, value};
  endfunction

  function automatic logic [8:0] body_lane(input logic [287:0] rec[], input int base);
    return rec[1+base/32][9*(base%32)+:9];
  endfunction

  // random record, parity inverted on the lanes in flips
  function automatic void make_record(output logic [287:0] rec[], input int flips);
    int total = total_bases();
    int beats = 1 + (total + 31) / 32;
    rec = new[beats];
    for (int lane = 0; lane < 32; lane++) rec[0][9*lane+:9] = lane_of(8'(main_random.next()));
    for (int base = 0; base < 32 * (beats - 1); base++) begin
      logic [7:0] value;
      if (base >= total) value = 8'h00;
      else if (main_random.range(6, 0) == 0) value = {6'd0, 2'(main_random.next())};
      else value = {6'(main_random.range(63, 1)), 2'(main_random.next())};
      rec[1+base/32][9*(base%32)+:9] = lane_of(value);
    end
    for (int flip = 0; flip < flips; flip++) begin
      int beat = main_random.range(beats - 1, 0);
      int lane = main_random.range(31, 0);
      rec[beat][9*lane+8] = ~rec[beat][9*lane+8];
    end
  endfunction

  // parity flip in an index lane
  function automatic void flip_index_lane(inout logic [287:0] rec[]);
    int seg = nth_segment(TYPE_INDEX, main_random.range(1, 0));
    int base;
    if (seg < 0) seg = nth_segment(TYPE_INDEX, 0);
    if (seg < 0) return;
    base = seg_start(seg) + main_random.range(seg_len[seg] - 1, 0);
    rec[1+base/32][9*(base%32)+8] = ~rec[1+base/32][9*(base%32)+8];
  endfunction

  // index halves of a record
  function automatic idx_exp_t model_halves(input logic [287:0] rec[]);
    idx_exp_t result = '0;
    for (int read = 0; read < 2; read++) begin
      int seg = nth_segment(TYPE_INDEX, read);
      int length;
      int half_a;
      if (seg < 0) continue;
      length = seg_len[seg];
      half_a = (length + 1) / 2;
      for (int base = 0; base < length; base++) begin
        logic [8:0] lane = body_lane(rec, seg_start(seg) + base);
        int         table_id = 2 * read + ((base < half_a) ? 0 : 1);
        int         offset = (base < half_a) ? base : base - half_a;
        result.half[12*table_id+2*offset+:2] = lane[1:0];
        result.nc[6*table_id+offset] = lane[7:2] == 6'd0;
        if (^lane == 1'b0) result.perr = 1'b1;
      end
    end
    return result;
  endfunction

  // beats of the record that hold an index byte with bad parity
  function automatic bit index_perr_in_beat(input logic [287:0] rec[], input int beat);
    for (int read = 0; read < 2; read++) begin
      int seg = nth_segment(TYPE_INDEX, read);
      if (seg < 0) continue;
      for (int base = seg_start(seg); base < seg_start(seg) + seg_len[seg]; base++) begin
        if (1 + base / 32 == beat && ^body_lane(rec, base) == 1'b0) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // tag of one lane
  function automatic void model_lane(input int beat, input int lane, output logic [2:0] tag);
    int base = 32 * (beat - 1) + lane;
    int start = 0;
    int templates = 0;
    tag = TAG_PAD;
    if (beat == 0) begin
      tag = TAG_HEADER;
      return;
    end
    for (int seg = 0; seg < seg_count; seg++) begin
      if (base >= start && base < start + seg_len[seg]) begin
        case (seg_type[seg])
          TYPE_TEMPLATE: tag = (templates == 0) ? TAG_T0 : (templates == 1) ? TAG_T1 : TAG_SKIP;
          TYPE_INDEX: tag = TAG_INDEX;
          TYPE_UMI: tag = TAG_UMI;
          default: tag = TAG_SKIP;
        endcase
        return;
      end
      if (seg_type[seg] == TYPE_TEMPLATE) templates++;
      start += seg_len[seg];
    end
  endfunction

  // statistics of a record on the read pass
  function automatic st_exp_t model_stats(input logic [287:0] rec[], input int k);
    st_exp_t result = '0;
    int      umi_byte = 0;
    for (int read = 0; read < 2; read++) begin
      int seg = nth_segment(TYPE_TEMPLATE, read);
      int first;
      int qsum = 0;
      int nocall = 0;
      if (seg < 0) continue;
      first = (k < seg_len[seg]) ? k : seg_len[seg];
      for (int base = 0; base < first; base++) begin
        logic [8:0] lane = body_lane(rec, seg_start(seg) + base);
        qsum += int'(lane[7:2]);
        if (lane[7:2] == 6'd0) nocall++;
      end
      result.qsum[12*read+:12] = 12'(qsum);
      result.nocall[7*read+:7] = 7'(nocall);
    end
    for (int byte_slot = 0; byte_slot < 12; byte_slot++) result.umi[9*byte_slot+:9] = 9'h100;
    for (int read = 0; read < 2; read++) begin
      int seg = nth_segment(TYPE_UMI, read);
      if (seg < 0) continue;
      for (int base = 0; base < seg_len[seg] && umi_byte < 12; base++) begin
        result.umi[9*umi_byte+:9] = body_lane(rec, seg_start(seg) + base);
        umi_byte++;
      end
    end
    foreach (rec[beat]) begin
      for (int lane = 0; lane < 32; lane++) begin
        if (^rec[beat][9*lane+:9] == 1'b0) result.perr = 1'b1;
      end
    end
    return result;
  endfunction

  // ingress record, optionally aborted
  task automatic ing_record(input int flips, input bit index_flip, input int abort_after);
    logic     [287:0] rec    [];
    idx_exp_t         wanted;
    make_record(rec, flips);
    if (index_flip) flip_index_lane(rec);
    wanted = model_halves(rec);
    foreach (rec[beat]) begin
      ing_cycle_t entry = '0;
      if (abort_after >= 0 && beat == abort_after) begin
        entry.aborted = 1'b1;
        ing_q.push_back(entry);
        ing_idx_q.push_back('0);
        ing_perr_q.push_back(1'b0);
        return;
      end
      while (main_random.range(
          99, 0
      ) < ing_gap_pct / 3) begin
        ing_q.push_back('0);
        ing_idx_q.push_back('0);
        ing_perr_q.push_back(1'b0);
      end
      entry.valid = 1'b1;
      entry.data  = rec[beat];
      entry.sop   = beat == 0;
      entry.eop   = beat == rec.size() - 1;
      entry.num   = 5'(beat);
      ing_q.push_back(entry);
      ing_idx_q.push_back(wanted);
      ing_perr_q.push_back(index_perr_in_beat(rec, beat));
    end
  endtask

  // queues one record on the read pass, its beats without a gap
  task automatic rp_record(input int flips, input int k);
    logic    [287:0] rec   [];
    st_exp_t         stats;
    make_record(rec, flips);
    stats = model_stats(rec, k);
    while (main_random.range(
        99, 0
    ) < rp_gap_pct) begin
      rp_q.push_back('0);
      rp_beat_q.push_back('0);
      rp_st_q.push_back('0);
    end
    foreach (rec[beat]) begin
      rp_cycle_t entry = '0;
      rp_exp_t   wanted = '0;
      entry.valid = 1'b1;
      entry.data = rec[beat];
      entry.sop = beat == 0;
      entry.eop = beat == rec.size() - 1;
      entry.num = 5'(beat);
      entry.k = 7'(k);
      wanted.data = rec[beat];
      wanted.sop = entry.sop;
      wanted.eop = entry.eop;
      for (int lane = 0; lane < 32; lane++) begin
        logic [2:0] tag;
        model_lane(beat, lane, tag);
        wanted.tag[3*lane+:3] = tag;
      end
      rp_q.push_back(entry);
      rp_beat_q.push_back(wanted);
      rp_st_q.push_back(stats);
    end
  endtask

  function automatic int pick_k();
    case (main_random.range(
        5, 0
    ))
      0: return 0;
      1: return 64;
      2: return main_random.range(3, 1);
      default: return main_random.range(64, 0);
    endcase
  endfunction

  // drivers
  always @(posedge clk) begin
    if (!rst_n) begin
      ing_beat_valid <= 1'b0;
      ing_rec_abort  <= 1'b0;
      rbuf_rd_valid  <= 1'b0;
    end else begin
      ing_cycle_t entry;
      rp_cycle_t  beat;
      entry = '0;
      beat  = '0;
      if (ing_q.size() > 0) begin
        idx_exp_t wanted;
        entry  = ing_q.pop_front();
        wanted = ing_idx_q.pop_front();
        if (entry.valid && entry.eop) begin
          wanted.due = cycle + 3;
          wanted.seq = 16'(model_seq);
          exp_idx.push_back(wanted);
        end
        if (ing_perr_q.pop_front()) begin
          exp_err.push_back('{due: cycle + 2, index: 16'(entry.num), seq: 16'(model_seq)});
        end
      end
      ing_beat_valid <= entry.valid;
      ing_beat_data  <= entry.valid ? entry.data : {9{filler_random.next()}};
      ing_beat_sop   <= entry.sop;
      ing_beat_eop   <= entry.eop;
      ing_beat_num   <= entry.valid ? entry.num : 5'(filler_random.next());
      ing_rec_abort  <= entry.aborted;
      ing_rec_seq    <= 16'(model_seq);
      if (entry.valid && entry.eop) model_seq = (model_seq + 1) % 65536;

      // K is driven for the record only with its first beat, like a start
      // that follows at once, and is noise otherwise
      if (rp_q.size() > 0) begin
        rp_exp_t wanted;
        st_exp_t stats;
        beat   = rp_q.pop_front();
        wanted = rp_beat_q.pop_front();
        stats  = rp_st_q.pop_front();
        if (beat.valid) begin
          wanted.due = cycle + 2;
          exp_rp.push_back(wanted);
        end
        if (beat.valid && beat.eop) begin
          stats.due = cycle + 4;
          exp_st.push_back(stats);
        end
      end
      rbuf_rd_valid <= beat.valid;
      rbuf_rd_data  <= beat.valid ? beat.data : {9{filler_random.next()}};
      rbuf_rd_sop   <= beat.sop;
      rbuf_rd_eop   <= beat.eop;
      rbuf_rd_num   <= beat.valid ? beat.num : 5'(filler_random.next());
      act_prs_k     <= (beat.valid && beat.sop) ? beat.k : 7'(filler_random.next());
    end
  end

  // cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG)) fail("watchdog: test did not finish");
  end

  // monitors
  logic       adp_valid_d;
  logic       adp_abort_d;
  ing_cycle_t adp_beat_d;

  function automatic logic [21:0] model_pos0(input int beat);
    logic [21:0] pos0 = '0;
    for (int read = 0; read < 2; read++) begin
      int seg = nth_segment(TYPE_TEMPLATE, read);
      int start = (seg < 0) ? 0 : seg_start(seg);
      pos0[11*read+:11] = 11'(32 * (beat - 1) - start);
    end
    return pos0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      adp_valid_d <= 1'b0;
      adp_abort_d <= 1'b0;
    end else begin
      // adapter stream, one cycle behind ingress
      check(prs_adp_valid == adp_valid_d && prs_adp_abort == adp_abort_d, "adapter stream valid");
      if (prs_adp_valid) begin
        check(
            prs_adp_data == adp_beat_d.data && prs_adp_sop == adp_beat_d.sop &&
              prs_adp_eop == adp_beat_d.eop,
            "adapter stream beat");
        check(prs_adp_pos0 == model_pos0(int'(adp_beat_d.num)), $sformatf(
              "pos0 %h for beat %0d, expected %h",
              prs_adp_pos0,
              adp_beat_d.num,
              model_pos0(
                  int'(adp_beat_d.num)
              )
              ));
      end
      adp_valid_d <= ing_beat_valid;
      adp_abort_d <= ing_rec_abort;
      adp_beat_d <= '{
          valid: ing_beat_valid,
          data: ing_beat_data,
          sop: ing_beat_sop,
          eop: ing_beat_eop,
          num: ing_beat_num,
          aborted: ing_rec_abort
      };

      // index halves
      if (exp_idx.size() > 0 && exp_idx[0].due == cycle) begin
        check(prs_idx_valid, "index halves missing");
        check(prs_idx_half == exp_idx[0].half, $sformatf(
              "halves %h, expected %h", prs_idx_half, exp_idx[0].half));
        check(prs_idx_no_call == exp_idx[0].nc, $sformatf(
              "no-call mask %h, expected %h", prs_idx_no_call, exp_idx[0].nc));
        check(prs_idx_seq == exp_idx[0].seq, "index sequence");
        check(prs_idx_perr == exp_idx[0].perr, "index parity flag");
        void'(exp_idx.pop_front());
        idx_seen++;
      end else begin
        check(!prs_idx_valid, "unexpected index halves");
      end

      // index parity reports
      if (exp_err.size() > 0 && exp_err[0].due == cycle) begin
        check(prs_err_valid && prs_err_src == 4'd2, "index parity report missing");
        check(prs_err_index == exp_err[0].index && prs_err_seq == exp_err[0].seq, $sformatf(
              "parity report beat %0d seq %0d, expected %0d %0d",
              prs_err_index,
              prs_err_seq,
              exp_err[0].index,
              exp_err[0].seq
              ));
        void'(exp_err.pop_front());
        errs_seen++;
      end else begin
        check(!prs_err_valid, "unexpected parity report");
      end

      // tagged beats
      if (exp_rp.size() > 0 && exp_rp[0].due == cycle) begin
        check(prs_rp_valid, "read pass beat missing");
        check(
            prs_rp_data == exp_rp[0].data && prs_rp_sop == exp_rp[0].sop &&
              prs_rp_eop == exp_rp[0].eop,
            "read pass beat");
        for (int lane = 0; lane < 32; lane++) begin
          check(prs_rp_tag[3*lane+:3] == exp_rp[0].tag[3*lane+:3], $sformatf(
                "lane %0d tag %0d, expected %0d",
                lane,
                prs_rp_tag[3*lane+:3],
                exp_rp[0].tag[3*lane+:3]
                ));
        end
        void'(exp_rp.pop_front());
        beats_seen++;
      end else begin
        check(!prs_rp_valid, "unexpected read pass beat");
      end

      // record statistics
      if (exp_st.size() > 0 && exp_st[0].due == cycle) begin
        check(prs_st_valid, "statistics missing");
        check(prs_st_qsum == exp_st[0].qsum, $sformatf(
              "quality sums %h, expected %h", prs_st_qsum, exp_st[0].qsum));
        check(prs_st_nocall == exp_st[0].nocall, $sformatf(
              "no-call counts %h, expected %h", prs_st_nocall, exp_st[0].nocall));
        check(prs_st_umi == exp_st[0].umi, $sformatf(
              "UMI %h, expected %h", prs_st_umi, exp_st[0].umi));
        check(prs_st_perr == exp_st[0].perr, "read pass parity flag");
        void'(exp_st.pop_front());
        st_seen++;
      end else begin
        check(!prs_st_valid, "unexpected statistics");
      end
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    int waited = 0;
    while (ing_q.size() > 0 || rp_q.size() > 0 || exp_idx.size() > 0 || exp_rp.size() > 0 ||
           exp_st.size() > 0 || exp_err.size() > 0) begin
      @(posedge clk);
      waited++;
      if (waited > 50000) fail("drain did not finish");
    end
    wait_cycles(4);
    check(prs_idle, "parser not idle after drain");
  endtask

  // read structure change while idle
  task automatic new_structure(input bit directed, input int kinds[], input int lens[]);
    drain();
    if (directed) fixed_structure(kinds, lens);
    else random_structure();
    apply_structure();
    wait_cycles(SETTLE);
  endtask

  // mixed traffic on both sides
  task automatic traffic(input int records);
    for (int rec = 0; rec < records; rec++) begin
      int roll = main_random.range(99, 0);
      if (roll < 10) ing_record(0, 1'b0, main_random.range(1 + total_bases() / 32, 1));
      else if (roll < 20) ing_record(0, 1'b1, -1);
      else if (roll < 25) ing_record(1, 1'b0, -1);
      else ing_record(0, 1'b0, -1);
      rp_record((main_random.range(9, 0) == 0) ? main_random.range(2, 1) : 0, pick_k());
    end
  endtask

  task automatic flush();
    ing_q.delete();
    ing_idx_q.delete();
    ing_perr_q.delete();
    rp_q.delete();
    rp_beat_q.delete();
    rp_st_q.delete();
    exp_idx.delete();
    exp_err.delete();
    exp_rp.delete();
    exp_st.delete();
    model_seq = 0;
  endtask

  initial begin
    fixed_structure('{0, 1, 1, 0}, '{151, 10, 10, 151});
    apply_structure();
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(SETTLE);

    // 2x151 template and 2x10 index, records back to back
    ing_gap_pct = 0;
    rp_gap_pct  = 0;
    traffic(40);

    // straddling index, UMI and template reads
    new_structure(1'b1, '{3, 1, 0, 2, 3, 2, 0, 1}, '{26, 12, 5, 8, 30, 4, 200, 7});
    traffic(30);
    new_structure(1'b1, '{0, 2, 1, 3, 0}, '{31, 12, 6, 0, 600});
    traffic(30);
    new_structure(1'b1, '{3, 1, 2}, '{980, 6, 6});
    traffic(20);
    new_structure(1'b1, '{0}, '{992});
    traffic(20);
    new_structure(1'b1, '{3, 3}, '{64, 1});
    traffic(20);

    // eight segments and 992 bases, seven starts and one-base segments in
    // the first body beat, skip and UMI bases between the template reads
    new_structure(1'b1, '{0, 3, 2, 3, 1, 2, 3, 0}, '{3, 1, 1, 1, 6, 2, 1, 977});
    traffic(20);

    // segments that end exactly on beat boundaries
    new_structure(1'b1, '{0, 1, 3, 2, 0}, '{32, 8, 24, 4, 60});
    traffic(20);
    new_structure(1'b1, '{3, 0, 2, 3, 0, 1}, '{1, 31, 1, 31, 32, 6});
    traffic(20);

    // both UMI segments and both index reads inside one beat
    new_structure(1'b1, '{0, 2, 1, 2, 1, 3, 0}, '{40, 5, 6, 7, 8, 1, 200});
    traffic(20);

    // random read structures, gaps on both sides
    for (int phase = 0; phase < 40; phase++) begin
      ing_gap_pct = main_random.range(60, 0);
      rp_gap_pct  = main_random.range(60, 0);
      new_structure(1'b0, '{0}, '{0});
      traffic(25);
    end

    // reset in mid-traffic
    traffic(30);
    wait_cycles(main_random.range(200, 20));
    rst_n <= 1'b0;
    wait_cycles(2);
    flush();
    wait_cycles(2);
    rst_n <= 1'b1;
    wait_cycles(SETTLE);
    traffic(30);
    drain();

    $display(
        "tb_prs: %0d checks, %0d index results, %0d tagged beats, %0d statistics, %0d parity reports",
        checks, idx_seen, beats_seen, st_seen, errs_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
