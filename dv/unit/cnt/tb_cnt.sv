module tb_cnt;

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"

  localparam int HALVES_W = MDK_BC_TABLES * MDK_HALF_KEY_W;
  localparam int TBL_DATA_W = MDK_TBL_WORDS * MDK_CSR_DATA_W;
  localparam int UNDET = MDK_CTX_UNDET;
  localparam int QUAR = MDK_CTX_QUAR;
  localparam int ENTRIES = 64;
  localparam int MAX_CYCLES = 3_000_000;

  // stored layout of a table entry
  localparam int ENTRY_BITS = 90;
  localparam int E_KEY = 0;
  localparam int E_KEY_PAR = 48;
  localparam int E_COUNT = 54;
  localparam int E_COUNT_PAR = 70;
  localparam int E_ERROR = 72;
  localparam int E_ERROR_PAR = 88;

  // counter fields
  localparam int FIELDS = 6;
  localparam int F_PASS = 0;
  localparam int F_FAIL = 1;
  localparam int F_ONE_MM = 2;
  localparam int F_TRIM = 3;
  localparam int F_Q30 = 4;
  localparam int F_YIELD = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // stimulus
  logic csr_cmd_drain = 1'b0;
  logic csr_cmd_ss_clear = 1'b0;
  logic csr_scrub_tick = 1'b0;
  logic csr_tbl_req = 1'b0;
  logic csr_tbl_we = 1'b0;
  logic [MDK_TBL_SEL_W-1:0] csr_tbl_sel = '0;
  logic [MDK_BC_BKT_W-1:0] csr_tbl_index = '0;
  logic ctx_cnt_valid = 1'b0;
  logic [MDK_CTX_W-1:0] ctx_cnt_ctx = '0;
  logic ctx_cnt_inc_pass = 1'b0;
  logic ctx_cnt_inc_fail = 1'b0;
  logic ctx_cnt_inc_one_mm = 1'b0;
  logic ctx_cnt_inc_trim = 1'b0;
  logic [MDK_POS_W-1:0] ctx_cnt_q30 = '0;
  logic [MDK_POS_W-1:0] ctx_cnt_yield = '0;
  logic ctx_cnt_ss_valid = 1'b0;
  logic [HALVES_W-1:0] ctx_cnt_ss_key = '0;
  logic [MDK_SEQ_W-1:0] ctx_cnt_seq = '0;
  logic ctx_cnt_hold = 1'b0;
  logic ctx_cnt_quar = 1'b0;
  logic rng_cnt_evt_ready = 1'b0;

  // responses
  wire cnt_tbl_ack;
  wire [TBL_DATA_W-1:0] cnt_tbl_rdata;
  wire cnt_tbl_perr;
  wire cnt_ctx_perr;
  wire cnt_ctx_stall;
  wire cnt_evt_valid;
  wire [MDK_RING_ENTRY_W-1:0] cnt_evt_entry;
  wire cnt_drain_busy;
  wire cnt_err_valid;
  wire [MDK_ERR_SRC_W-1:0] cnt_err_src;
  wire [MDK_ERR_INDEX_W-1:0] cnt_err_index;
  wire [MDK_SEQ_W-1:0] cnt_err_seq;
  wire cnt_idle;
  wire cnt_sweep_done;

  mdk_cnt u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_cmd_drain     (csr_cmd_drain),
      .csr_cmd_ss_clear  (csr_cmd_ss_clear),
      .csr_scrub_tick    (csr_scrub_tick),
      .csr_tbl_req       (csr_tbl_req),
      .csr_tbl_we        (csr_tbl_we),
      .csr_tbl_sel       (csr_tbl_sel),
      .csr_tbl_index     (csr_tbl_index),
      .cnt_tbl_ack       (cnt_tbl_ack),
      .cnt_tbl_rdata     (cnt_tbl_rdata),
      .cnt_tbl_perr      (cnt_tbl_perr),
      .ctx_cnt_valid     (ctx_cnt_valid),
      .ctx_cnt_ctx       (ctx_cnt_ctx),
      .ctx_cnt_inc_pass  (ctx_cnt_inc_pass),
      .ctx_cnt_inc_fail  (ctx_cnt_inc_fail),
      .ctx_cnt_inc_one_mm(ctx_cnt_inc_one_mm),
      .ctx_cnt_inc_trim  (ctx_cnt_inc_trim),
      .ctx_cnt_q30       (ctx_cnt_q30),
      .ctx_cnt_yield     (ctx_cnt_yield),
      .ctx_cnt_ss_valid  (ctx_cnt_ss_valid),
      .ctx_cnt_ss_key    (ctx_cnt_ss_key),
      .ctx_cnt_seq       (ctx_cnt_seq),
      .ctx_cnt_hold      (ctx_cnt_hold),
      .ctx_cnt_quar      (ctx_cnt_quar),
      .cnt_ctx_perr      (cnt_ctx_perr),
      .cnt_ctx_stall     (cnt_ctx_stall),
      .cnt_evt_valid     (cnt_evt_valid),
      .rng_cnt_evt_ready (rng_cnt_evt_ready),
      .cnt_evt_entry     (cnt_evt_entry),
      .cnt_drain_busy    (cnt_drain_busy),
      .cnt_err_valid     (cnt_err_valid),
      .cnt_err_src       (cnt_err_src),
      .cnt_err_index     (cnt_err_index),
      .cnt_err_seq       (cnt_err_seq),
      .cnt_idle          (cnt_idle),
      .cnt_sweep_done    (cnt_sweep_done)
  );

  // random numbers from a fixed seed
  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;

  function automatic int unsigned rnd();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return 32'((rng_state * 64'h2545_f491_4f6c_dd1d) >> 32);
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return rnd() % limit;
  endfunction

  int errors = 0;

  task automatic fail(string text);
    errors++;
    $display("MISMATCH at %0t: %s", $time, text);
    if (errors > 20) $fatal(1, "too many mismatches");
  endtask

  // space-saving model, with the flop copy and the register file row apart
  typedef struct {
    bit valid;
    bit valid_par;
    bit [47:0] flop_key;
    bit [5:0] flop_key_par;
    bit [15:0] flop_count;
    bit [1:0] flop_count_par;
    bit [47:0] key;
    bit [15:0] count;
    bit [15:0] error;
    bit [9:0] parity;  // key bytes 0 to 5, count bytes, error bytes
  } ss_entry_t;

  ss_entry_t m_table[ENTRIES];
  bit [ENTRIES-1:0] m_upset;
  bit [15:0] m_min;
  bit [ENTRIES-1:0] m_mask;

  function automatic bit [11:0] rotate_left(bit [11:0] value, int amount);
    return 12'((value << amount) | (value >> (12 - amount)));
  endfunction

  // a linear fold of the four half keys (1A, 1B, 2A and 2B rotated left by
  // 0, 3, 5 and 9 bits). keys that share it are the worst case for any
  // table that narrows its search by a signature like this one
  function automatic bit [11:0] fold_signature(bit [47:0] key);
    return key[11:0] ^ rotate_left(key[23:12], 3) ^ rotate_left(key[35:24], 5) ^
        rotate_left(key[47:36], 9);
  endfunction

  // a key other than base with the same fold signature
  function automatic bit [47:0] colliding_key(bit [47:0] base, bit [47:0] random_key);
    bit [47:0] key;
    key = random_key;
    key[11:0] ^= fold_signature(key) ^ fold_signature(base);
    if (key == base) key[12] ^= 1'b1;
    key[11:0] ^= fold_signature(key) ^ fold_signature(base);
    return key;
  endfunction

  // index read 1 stays as in base. in index read 2, base b of half A and
  // base b + 4 (mod 6) of half B change by the same two bits, which leaves
  // the fold unchanged. two such pairs give 16 keys with one signature
  function automatic bit [47:0] structured_key(bit [47:0] base, int first, int second, int value);
    bit [47:0] key;
    key = base;
    key[24+2*first+:2] ^= 2'(value);
    key[36+2*((first+4)%6)+:2] ^= 2'(value);
    key[24+2*second+:2] ^= 2'(value >> 2);
    key[36+2*((second+4)%6)+:2] ^= 2'(value >> 2);
    return key;
  endfunction

  function automatic bit [5:0] key_parity(bit [47:0] key);
    bit [5:0] parity;
    for (int b = 0; b < 6; b++) parity[b] = ~^key[8*b+:8];
    return parity;
  endfunction

  function automatic bit [1:0] count_parity(bit [15:0] count);
    return {~^count[15:8], ~^count[7:0]};
  endfunction

  function automatic bit [9:0] fresh_parity(ss_entry_t entry);
    return {count_parity(entry.error), count_parity(entry.count), key_parity(entry.key)};
  endfunction

  function automatic bit entry_empty_model(int e);
    return !m_table[e].valid && m_table[e].valid_par;
  endfunction

  function automatic bit pair_bad(int e);
    return m_table[e].valid == m_table[e].valid_par;
  endfunction

  function automatic bit flop_key_bad(int e);
    return m_table[e].flop_key_par != key_parity(m_table[e].flop_key);
  endfunction

  function automatic bit flop_count_bad(int e);
    return m_table[e].flop_count_par != count_parity(m_table[e].flop_count);
  endfunction

  // an entry that is read fails in either copy or where the copies differ
  function automatic bit entry_bad(ss_entry_t entry);
    return entry.parity != fresh_parity(entry) || entry.valid == entry.valid_par ||
        entry.flop_key_par != key_parity(entry.flop_key) ||
        entry.flop_count_par != count_parity(entry.flop_count) || entry.flop_key != entry.key ||
        entry.flop_count != entry.count;
  endfunction

  function automatic bit read_bad(int e);
    return entry_bad(m_table[e]);
  endfunction

  function automatic bit [15:0] saturate_inc(bit [15:0] value);
    return (value == 16'hffff) ? value : value + 16'd1;
  endfunction

  function automatic void m_clear();
    for (int e = 0; e < ENTRIES; e++) begin
      m_table[e] = '{1'b0, 1'b1, 48'd0, 6'h3f, 16'd0, 2'b11, 48'd0, 16'd0, 16'd0, 10'd0};
      m_table[e].parity = fresh_parity(m_table[e]);
    end
    m_min   = 16'd0;
    m_mask  = '1;
    m_upset = '0;
  endfunction

  typedef struct {
    int src;
    int index;
    int seq;
    int alt_seq;
  } err_t;

  err_t exp_err[$];
  int n_victim_checks = 0;
  int n_flop_findings = 0;
  int n_read_findings = 0;
  int n_reload_findings = 0;

  function automatic int lowest_masked();
    for (int n = 0; n < ENTRIES; n++) if (m_mask[n]) return n;
    return -1;
  endfunction

  // every entry's flop key parity and valid pair are checked at the compare.
  // the hit (the lowest valid entry whose flop key is the record's) or else
  // the lowest masked entry is read and checked in both copies. one finding
  // per search is reported, a flop finding first
  function automatic int m_search(bit [47:0] key, int seq, bit report, output int victim);
    int hit;
    int read;
    int found;
    hit   = -1;
    found = -1;
    for (int e = 0; e < ENTRIES; e++) begin
      if ((flop_key_bad(e) || pair_bad(e)) && found < 0) found = e;
      if (m_table[e].valid && m_table[e].flop_key == key && hit < 0) hit = e;
    end
    victim = lowest_masked();
    read   = (hit >= 0) ? hit : victim;
    if (report && found >= 0) n_flop_findings++;
    if (!entry_empty_model(read)) begin
      if (report && hit < 0) n_victim_checks++;
      if (found < 0 && (read_bad(read) || (hit < 0 && m_table[read].count != m_min))) begin
        found = read;
        if (report) n_read_findings++;
      end
    end
    if (report && found >= 0) exp_err.push_back('{MDK_ERR_SPACE_SAVING, found, seq, -1});
    return hit;
  endfunction

  function automatic void m_update(bit [47:0] key, int seq);
    int hit;
    int victim;
    int e;
    hit = m_search(key, seq, 1'b0, victim);
    if (hit >= 0) begin
      e = hit;
      m_table[e].count = saturate_inc(m_table[e].count);
    end else begin
      e = victim;
      m_table[e].error = m_min;
      m_table[e].count = saturate_inc(m_min);
    end
    m_table[e].key = key;
    m_table[e].valid = 1'b1;
    m_table[e].valid_par = 1'b0;
    m_table[e].flop_key = key;
    m_table[e].flop_key_par = key_parity(key);
    m_table[e].flop_count = m_table[e].count;
    m_table[e].flop_count_par = count_parity(m_table[e].count);
    m_table[e].parity = fresh_parity(m_table[e]);
    m_upset[e] = 1'b0;
    m_mask[e] = 1'b0;

    // the reload checks the parity of every other flop count
    if (m_mask == '0) begin
      for (int n = 0; n < ENTRIES; n++) begin
        if (n != e && flop_count_bad(n)) begin
          exp_err.push_back('{MDK_ERR_SPACE_SAVING, n, seq, -1});
          n_reload_findings++;
          break;
        end
      end
      m_min = saturate_inc(m_min);
      for (int n = 0; n < ENTRIES; n++) m_mask[n] = (m_table[n].flop_count == m_min);
    end
  endfunction

  // flop copy as the design holds it: the row up to the error, then valid
  // and its parity
  localparam int FLOP_BITS = 74;
  localparam int F_VALID = 72;
  localparam int F_VALID_PAR = 73;

  // upset positions above the register file row
  localparam int P_VALID = 90;
  localparam int P_VALID_PAR = 91;
  localparam int P_FLOP = 92;
  localparam int P_FLOP_KEY = P_FLOP + E_KEY;
  localparam int P_FLOP_KEY_PAR = P_FLOP + E_KEY_PAR;
  localparam int P_FLOP_COUNT = P_FLOP + E_COUNT;
  localparam int P_FLOP_COUNT_PAR = P_FLOP + E_COUNT_PAR;

  wire [FLOP_BITS-1:0] dut_flops[ENTRIES];

  for (genvar g = 0; g < ENTRIES; g++) begin : g_peek
    assign dut_flops[g] = u_dut.u_ss.g_entry[g].flop_entry;
  end

  function automatic logic [ENTRY_BITS-1:0] peek_copy(int e);
    return ENTRY_BITS'(u_dut.u_ss.u_copy.mem[e]);
  endfunction

  function automatic bit entry_empty(int e);
    return !dut_flops[e][F_VALID] && dut_flops[e][F_VALID_PAR];
  endfunction

  function automatic ss_entry_t peek_entry(int e);
    logic [FLOP_BITS-1:0] flops;
    logic [ENTRY_BITS-1:0] stored;
    ss_entry_t entry;
    flops = dut_flops[e];
    stored = peek_copy(e);
    entry.valid = flops[F_VALID];
    entry.valid_par = flops[F_VALID_PAR];
    entry.flop_key = flops[E_KEY+:48];
    entry.flop_key_par = flops[E_KEY_PAR+:6];
    entry.flop_count = flops[E_COUNT+:16];
    entry.flop_count_par = flops[E_COUNT_PAR+:2];
    entry.key = stored[E_KEY+:48];
    entry.count = stored[E_COUNT+:16];
    entry.error = stored[E_ERROR+:16];
    entry.parity = {stored[E_ERROR_PAR+:2], stored[E_COUNT_PAR+:2], stored[E_KEY_PAR+:6]};
    return entry;
  endfunction

  // both copies of a written entry agree unless an upset has not been
  // overwritten yet
  task automatic compare_copies(string when);
    ss_entry_t got;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_empty(e) || m_upset[e]) continue;
      got = peek_entry(e);
      if (got.flop_key != got.key || got.flop_count != got.count ||
          got.flop_key_par != got.parity[5:0] || got.flop_count_par != got.parity[7:6])
        fail($sformatf(
             "%s: entry %0d flops key %h count %0d, register file key %h count %0d",
             when,
             e,
             got.flop_key,
             got.flop_count,
             got.key,
             got.count
             ));
    end
  endtask

  // flips one stored bit of entry e, in the design and in the model
  int   flip_entry = -1;
  int   flip_position;
  bit   flip_pending = 1'b0;
  event flip_now;

  function automatic int flop_position(int position);
    if (position == P_VALID) return F_VALID;
    if (position == P_VALID_PAR) return F_VALID_PAR;
    if (position >= P_FLOP) return position - P_FLOP;
    return -1;
  endfunction

  for (genvar g = 0; g < ENTRIES; g++) begin : g_flip
    always @(flip_now) begin
      if (flip_entry == g) begin
        if (flop_position(flip_position) >= 0)
          u_dut.u_ss.g_entry[g].u_entry.reg_value[flop_position(
            flip_position
          )] = ~u_dut.u_ss.g_entry[g].u_entry.reg_value[flop_position(
            flip_position
          )];
        else u_dut.u_ss.u_copy.flip_bit(g, flip_position);
        flip_pending = 1'b0;
      end
    end
  end

  task automatic flip_entry_bit(int e, int position);
    flip_entry = e;
    flip_position = position;
    flip_pending = 1'b1;
    m_upset[e] = 1'b1;

    // an upset changes a gated register with its enable low, which the
    // register checker would report, so checks are off until the next edge
    // has passed
    $assertoff;
    ->flip_now;
    wait (!flip_pending);
    @(posedge clk);
    @(negedge clk);
    $asserton;
    if (position < E_KEY_PAR) m_table[e].key[position-E_KEY] ^= 1'b1;
    else if (position < E_COUNT) m_table[e].parity[position-E_KEY_PAR] ^= 1'b1;
    else if (position < E_COUNT_PAR) m_table[e].count[position-E_COUNT] ^= 1'b1;
    else if (position < E_ERROR) m_table[e].parity[6+position-E_COUNT_PAR] ^= 1'b1;
    else if (position < E_ERROR_PAR) m_table[e].error[position-E_ERROR] ^= 1'b1;
    else if (position < P_VALID) m_table[e].parity[8+position-E_ERROR_PAR] ^= 1'b1;
    else if (position == P_VALID) m_table[e].valid ^= 1'b1;
    else if (position == P_VALID_PAR) m_table[e].valid_par ^= 1'b1;
    else if (position < P_FLOP_KEY_PAR) m_table[e].flop_key[position-P_FLOP_KEY] ^= 1'b1;
    else if (position < P_FLOP_COUNT) m_table[e].flop_key_par[position-P_FLOP_KEY_PAR] ^= 1'b1;
    else if (position < P_FLOP_COUNT_PAR) m_table[e].flop_count[position-P_FLOP_COUNT] ^= 1'b1;
    else m_table[e].flop_count_par[position-P_FLOP_COUNT_PAR] ^= 1'b1;
  endtask

  int n_compares = 0;

  task automatic compare_table(string when);
    ss_entry_t got;
    ss_entry_t want;
    for (int e = 0; e < ENTRIES; e++) begin
      got  = peek_entry(e);
      want = m_table[e];

      // a register file row behind empty flops is never used
      if (entry_empty_model(e)) begin
        got.key = want.key;
        got.count = want.count;
        got.error = want.error;
        got.parity = want.parity;
      end
      if (got != want)
        fail($sformatf(
             "%s: entry %0d holds valid %0d%0d flops %h/%h %0d/%h row %h %0d %0d parity %h, model %0d%0d %h/%h %0d/%h %h %0d %0d %h",
             when,
             e,
             got.valid,
             got.valid_par,
             got.flop_key,
             got.flop_key_par,
             got.flop_count,
             got.flop_count_par,
             got.key,
             got.count,
             got.error,
             got.parity,
             want.valid,
             want.valid_par,
             want.flop_key,
             want.flop_key_par,
             want.flop_count,
             want.flop_count_par,
             want.key,
             want.count,
             want.error,
             want.parity
             ));
    end
    compare_copies(when);
    if (u_dut.u_ss.ss_min != m_min)
      fail($sformatf("%s: M %0d, model %0d", when, u_dut.u_ss.ss_min, m_min));
    if (u_dut.u_ss.ss_mask != m_mask)
      fail($sformatf("%s: mask %h, model %h", when, u_dut.u_ss.ss_mask, m_mask));
    n_compares++;
  endtask

  // counter model
  typedef struct {
    int ctx;
    bit [3:0] flags;  // trim, one-mismatch, fail, pass
    int q30;
    int yield_bases;
    bit ss_valid;
    bit [47:0] key;
    bit quar;
    int seq;
  } rec_t;

  int m_rows[MDK_CTX_COUNT][FIELDS];
  bit track_rows = 1'b0;

  typedef struct {
    int kind;
    int ctx;
    bit [MDK_CR_W-1:0] row;
    bit [95:0] words;
  } evt_t;

  evt_t got_evt [$];
  evt_t exp_post[$];

  function automatic bit [MDK_CR_W-1:0] encode_row(int fields[FIELDS]);
    bit [MDK_CR_DATA_W-1:0] data;
    bit [ MDK_CR_PAR_W-1:0] parity;
    data[MDK_CR_PASS+:MDK_CNT_NARROW_W] = fields[F_PASS];
    data[MDK_CR_FAIL+:MDK_CNT_NARROW_W] = fields[F_FAIL];
    data[MDK_CR_ONE_MM+:MDK_CNT_NARROW_W] = fields[F_ONE_MM];
    data[MDK_CR_TRIM+:MDK_CNT_NARROW_W] = fields[F_TRIM];
    data[MDK_CR_Q30+:MDK_CNT_WIDE_W] = fields[F_Q30];
    data[MDK_CR_YIELD+:MDK_CNT_WIDE_W] = fields[F_YIELD];
    for (int b = 0; b < MDK_CR_PAR_W; b++) begin
      parity[b] = 1'b1;
      for (int i = 0; i < 8; i++) if (8 * b + i < MDK_CR_DATA_W) parity[b] ^= data[8*b+i];
    end
    return {parity, data};
  endfunction

  // counters event, words 1 to 3
  function automatic bit [95:0] counter_words(int fields[FIELDS]);
    bit [95:0] words;
    words = '0;
    words[9:0] = fields[F_PASS];
    words[19:10] = fields[F_FAIL];
    words[29:20] = fields[F_ONE_MM];
    words[41:32] = fields[F_TRIM];
    words[55:42] = fields[F_Q30];
    words[77:64] = fields[F_YIELD];
    return words;
  endfunction

  // a record counts in its own row unless it is quarantined at commit
  function automatic void m_count(rec_t rec, bit quarantined);
    int row  [FIELDS];
    bit post;
    if (!track_rows || quarantined || rec.ctx >= MDK_SAMPLES) return;
    row = m_rows[rec.ctx];
    row[F_PASS] += rec.flags[0];
    row[F_FAIL] += rec.flags[1];
    row[F_ONE_MM] += rec.flags[2];
    row[F_TRIM] += rec.flags[3];
    row[F_Q30] += rec.q30;
    row[F_YIELD] += rec.yield_bases;
    post = row[F_PASS] >= 512 || row[F_FAIL] >= 512 || row[F_ONE_MM] >= 512 ||
        row[F_TRIM] >= 512 || row[F_Q30] >= 8192 || row[F_YIELD] >= 8192;
    if (post) begin
      exp_post.push_back('{MDK_EVT_COUNTERS, rec.ctx, encode_row(row), counter_words(row)});
      row = '{0, 0, 0, 0, 0, 0};
    end
    m_rows[rec.ctx] = row;
  endfunction

  // commit schedule as the context unit runs it
  rec_t rec_q[$];
  rec_t stage[1:3];
  bit stage_v[1:3];
  bit [1:0] phase = 2'd0;
  int hold_rate = 0;
  int ready_rate = 90;
  bit hold_n;
  bit quar_n;
  bit ready_n;
  bit accept_n;
  int next_seq = 1;
  int n_updates = 0;
  int n_hits = 0;
  int n_misses = 0;
  int n_quar_skips = 0;
  int compare_in = -1;
  int update_cycles[$];
  int update_stalls[$];
  int cycle = 0;

  // the bench reads the design's outputs only between clock edges
  bit win_busy = 1'b0;
  int win_index;
  int n_win = 0;

  // the answer leaves out an update decided in the cycle before it, so the
  // window entry is kept as it was before each decision
  ss_entry_t win_before;
  int win_before_cycle = -1;

  // clock edges from the request to the answer, less held cycles and a
  // clear, exceed the idle figure by at most three
  localparam int WIN_IDLE_EDGES = 2;
  localparam int WIN_SLOT_EDGES = 3;
  localparam int WIN_CLEAR_EDGES = 4;
  int win_edges = 0;
  int win_held = 0;
  bit win_clear = 1'b0;
  int win_edges_max = 0;
  int n_clear_applied = 0;
  bit clear_wait = 1'b0;
  bit clear_last = 1'b0;
  int clear_age = 0;
  int quar_by_perr[$];
  int n_stall_cycles = 0;
  int n_spacing_checked = 0;

  // an entry offered and not taken must be offered unchanged in the next cycle
  bit offer_waits = 1'b0;
  logic [MDK_RING_ENTRY_W-1:0] offer_entry;
  int n_offer_waits = 0;
  int n_found_by_record = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      ctx_cnt_valid <= 1'b0;
      ctx_cnt_hold  <= 1'b0;
      offer_waits = 1'b0;
    end else begin
      cycle++;

      // window answer first, since it shows the table before this cycle's
      // update decision
      if (cnt_tbl_ack) begin
        ss_entry_t expected;
        bit [TBL_DATA_W-1:0] want;
        bit bad;
        if (!win_busy) fail("window acknowledge without a request");
        expected = (win_before_cycle == cycle - 1) ? win_before : m_table[win_index];
        want = '0;
        bad = 1'b0;
        if (expected.valid || !expected.valid_par) begin
          want[31:0] = expected.key[31:0];
          want[47:32] = expected.key[47:32];
          want[63] = expected.valid;
          want[79:64] = expected.count;
          want[95:80] = expected.error;
          bad = entry_bad(expected);
        end
        if (win_edges - win_held > WIN_IDLE_EDGES + WIN_SLOT_EDGES + (win_clear ? WIN_CLEAR_EDGES : 0))
          fail($sformatf(
               "window read of entry %0d answered after %0d edges, %0d of them held",
               win_index,
               win_edges,
               win_held
               ));
        if (win_edges - win_held > win_edges_max) win_edges_max = win_edges - win_held;
        if (cnt_tbl_rdata != want || cnt_tbl_perr != bad)
          fail($sformatf(
               "window read of entry %0d gave %h perr %0d, model %h perr %0d",
               win_index,
               cnt_tbl_rdata[95:0],
               cnt_tbl_perr,
               want[95:0],
               bad
               ));
        if (bad) exp_err.push_back('{MDK_ERR_SPACE_SAVING, win_index, 0, -1});
        win_busy = 1'b0;
        n_win++;
      end

      if (stage_v[3] && cnt_ctx_stall) n_stall_cycles++;

      // a clear in the last cycle is still writing the back halves
      if (compare_in >= 0) begin
        if (compare_in == 0 && !clear_last) compare_table("after update");
        compare_in--;
      end
      clear_last = 1'b0;
      if (phase != u_dut.cnt_phase) fail("bench phase differs from the counter unit's");

      // the clear lands between two updates
      if (u_dut.u_ss.ss_clear_apply) begin
        if (win_busy) win_clear = 1'b1;
        if (!clear_wait) fail("clear applied without a command");
        clear_wait = 1'b0;
        clear_last = 1'b1;
        m_clear();
        n_clear_applied++;
      end
      if (clear_wait && ++clear_age > 12) fail("clear waited more than 12 cycles");

      // errors and events
      if (cnt_err_valid) begin
        int found;
        found = -1;
        foreach (exp_err[i]) begin
          if (exp_err[i].src == cnt_err_src && exp_err[i].index == cnt_err_index &&
              (exp_err[i].seq == cnt_err_seq || exp_err[i].alt_seq == cnt_err_seq)) begin
            found = i;
            break;
          end
          // found either by the scrub or by a record that was quarantined for it
          if (exp_err[i].alt_seq == -2 && exp_err[i].src == cnt_err_src &&
              exp_err[i].index == cnt_err_index && cnt_err_seq != 0) begin
            foreach (quar_by_perr[q]) begin
              if (quar_by_perr[q] == cnt_err_seq) begin
                quar_by_perr.delete(q);
                found = i;
                n_found_by_record++;
                break;
              end
            end
            if (found >= 0) break;
          end
        end
        if (found < 0)
          fail($sformatf(
               "unexpected error report source %0d index %0d sequence %0d",
               cnt_err_src,
               cnt_err_index,
               cnt_err_seq
               ));
        else begin
          if (cnt_err_src == MDK_ERR_SPACE_SAVING) ss_reports.push_back(int'(cnt_err_index));
          exp_err.delete(found);
        end
      end
      if (offer_waits) begin
        n_offer_waits++;
        if (!cnt_evt_valid || cnt_evt_entry !== offer_entry)
          fail($sformatf(
               "event on offer changed before it was taken: type %0d context %0d, then valid %0d type %0d context %0d",
               offer_entry[7:0],
               offer_entry[23:8],
               cnt_evt_valid,
               cnt_evt_entry[7:0],
               cnt_evt_entry[23:8]
               ));
      end
      ready_n = below(100) < ready_rate;
      rng_cnt_evt_ready <= ready_n;
      if (cnt_evt_valid && ready_n) begin
        got_evt.push_back('{int'(cnt_evt_entry[7:0]), int'(cnt_evt_entry[23:8]),
                          cnt_evt_entry[32+:MDK_CR_W], cnt_evt_entry[32+:96]});
      end
      offer_waits = cnt_evt_valid && !ready_n;
      offer_entry = cnt_evt_entry;

      // schedule: stage 3 decides unless the unit holds
      hold_n = (stage_v[3] && cnt_ctx_stall) || (below(100) < hold_rate);
      ctx_cnt_hold <= hold_n;
      quar_n = stage_v[3] && (stage[3].quar || cnt_ctx_perr);
      ctx_cnt_quar <= quar_n;
      if (stage_v[3] && !hold_n) begin
        if (cnt_ctx_perr) quar_by_perr.push_back(stage[3].seq);
        m_count(stage[3], quar_n);
        if (stage[3].ss_valid) begin
          if (quar_n) begin
            n_quar_skips++;
          end else begin
            int victim;
            if (win_busy) begin
              win_before = m_table[win_index];
              win_before_cycle = cycle;
            end
            if (m_search(stage[3].key, stage[3].seq, 1'b0, victim) >= 0) n_hits++;
            else n_misses++;
            m_update(stage[3].key, stage[3].seq);
            update_cycles.push_back(cycle);
            update_stalls.push_back(n_stall_cycles);
            n_updates++;
            compare_in = 3;
          end
        end
      end

      accept_n = cnt_sweep_done && phase == 2'd0 && !hold_n && rec_q.size() != 0;
      ctx_cnt_valid <= accept_n;
      if (accept_n) begin
        rec_t rec;
        rec = rec_q[0];
        ctx_cnt_ctx <= MDK_CTX_W'(rec.ctx);
        {ctx_cnt_inc_trim, ctx_cnt_inc_one_mm, ctx_cnt_inc_fail, ctx_cnt_inc_pass} <= rec.flags;
        ctx_cnt_q30 <= MDK_POS_W'(rec.q30);
        ctx_cnt_yield <= MDK_POS_W'(rec.yield_bases);
        ctx_cnt_ss_valid <= rec.ss_valid;
        ctx_cnt_ss_key <= rec.key;
        ctx_cnt_seq <= MDK_SEQ_W'(rec.seq);

        // the search runs on the table as it stands at the key load, and its
        // reports can come before the decision
        if (rec.ss_valid) begin
          int victim;
          void'(m_search(rec.key, rec.seq, 1'b1, victim));
        end
      end else begin
        ctx_cnt_ss_key   <= {rnd(), rnd()};
        ctx_cnt_ss_valid <= below(2);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !hold_n) begin
      phase <= phase + 2'd1;
      stage_v[1] <= accept_n;
      stage_v[2] <= stage_v[1];
      stage_v[3] <= stage_v[2];
      if (accept_n) stage[1] <= rec_q.pop_front();
      stage[2] <= stage[1];
      stage[3] <= stage[2];
    end
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // window wait, counted on the edges that see the bench's own drives
  always @(posedge clk) begin
    if (csr_tbl_req) begin
      win_edges = 0;
      win_held  = 0;
      win_clear = 1'b0;
    end else if (win_busy) begin
      win_edges++;
      if (ctx_cnt_hold) win_held++;
    end
  end

  // drivers
  task automatic push_record(int ctx, bit ss_valid, bit [47:0] key, bit quar);
    rec_t rec;
    rec.ctx = ctx;
    rec.flags = {below(4) == 0, below(4) == 0, 1'b0, 1'b1};
    rec.flags[1] = below(3) == 0;
    rec.flags[0] = !rec.flags[1];
    rec.q30 = below(200);
    rec.yield_bases = rec.q30 + below(100);
    rec.ss_valid = ss_valid;
    rec.key = key;
    rec.quar = quar;
    rec.seq = next_seq & 16'hffff;
    next_seq++;
    rec_q.push_back(rec);
  endtask

  task automatic wait_records();
    while (rec_q.size() != 0 || stage_v[1] || stage_v[2] || stage_v[3]) @(negedge clk);
    repeat (8) @(negedge clk);
  endtask

  task automatic window_read(int index);
    @(negedge clk);
    while (win_busy) @(negedge clk);
    csr_tbl_sel <= MDK_TBL_SPACE_SAVING;
    csr_tbl_index <= MDK_BC_BKT_W'(index);
    csr_tbl_we <= 1'b0;
    csr_tbl_req <= 1'b1;
    win_index = index;
    win_busy  = 1'b1;
    @(negedge clk);
    csr_tbl_req <= 1'b0;
    while (win_busy) @(negedge clk);
  endtask

  task automatic clear_table();
    @(negedge clk);
    csr_cmd_ss_clear <= 1'b1;
    clear_wait = 1'b1;
    clear_age  = 0;
    @(negedge clk);
    csr_cmd_ss_clear <= 1'b0;
  endtask

  // keys: a few frequent ones, many rare ones, and pairs that share one half
  bit [47:0] frequent[8];
  bit [47:0] rare[200];

  function automatic bit [47:0] draw_key();
    int pick;
    pick = below(100);
    if (pick < 55) return frequent[below(8)];
    return rare[below(200)];
  endfunction

  // phases
  task automatic phase_fill();
    bit [47:0] key;
    hold_rate  = 0;
    ready_rate = 100;
    clear_table();
    wait_records();
    compare_table("after clear");

    // 64 distinct keys fill the table in order, then every entry is at M
    for (int n = 0; n < ENTRIES; n++) push_record(UNDET, 1'b1, rare[n], 1'b0);
    wait_records();
    compare_table("table full");
    if (m_min != 16'd1 || m_mask != '1) fail("model did not reach M 1 with a full mask");

    // two misses four clocks apart
    push_record(UNDET, 1'b1, 48'h1111_2222_3333, 1'b0);
    push_record(UNDET, 1'b1, 48'h4444_5555_6666, 1'b0);
    wait_records();

    // hits leave one entry at M, then two misses four clocks apart: the
    // first empties the mask and the second takes the reloaded one
    for (int n = 0; n < ENTRIES; n++)
      if (m_mask[n] && n != 40) push_record(UNDET, 1'b1, m_table[n].key, 1'b0);
    wait_records();
    if (m_mask != (64'd1 << 40)) fail($sformatf("directed mask %h", m_mask));
    update_cycles.delete();
    update_stalls.delete();
    push_record(UNDET, 1'b1, 48'h7777_8888_9999, 1'b0);
    push_record(UNDET, 1'b1, 48'haaaa_bbbb_cccc, 1'b0);
    push_record(UNDET, 1'b1, 48'haaaa_bbbb_cccc, 1'b0);
    wait_records();
    if (update_cycles.size() != 3 || update_cycles[1] - update_cycles[0] != 4 ||
        update_cycles[2] - update_cycles[1] != 4)
      fail("the reload pair was not decided 4 cycles apart");
    compare_table("after the reload pair");

    // keys that share a half with a stored key do not hit it
    key = m_table[5].key;
    push_record(UNDET, 1'b1, {key[47:24], ~key[23:0]}, 1'b0);
    push_record(UNDET, 1'b1, {~key[47:24], key[23:0]}, 1'b0);
    push_record(UNDET, 1'b1, key ^ 48'h1, 1'b0);
    push_record(UNDET, 1'b1, key ^ (48'h1 << 47), 1'b0);
    push_record(UNDET, 1'b1, key, 1'b1);
    wait_records();
    compare_table("after near keys");
  endtask

  task automatic phase_random(int records);
    hold_rate  = 12;
    ready_rate = 70;
    fork
      begin
        for (int n = 0; n < records; n++) begin
          int ctx;
          ctx = (below(10) == 0) ? 16 + int'(below(MDK_SAMPLES - 16)) : UNDET;
          push_record(ctx, ctx == UNDET && below(12) != 0, draw_key(), below(10) == 0);
          while (rec_q.size() > 4) @(negedge clk);
          if (below(4) == 0) repeat (below(12)) @(negedge clk);
        end
      end
      begin
        for (int n = 0; n < records / 20; n++) begin
          repeat (below(60)) @(negedge clk);
          window_read(below(ENTRIES));
        end
      end
      begin
        for (int n = 0; n < 3; n++) begin
          repeat (records + below(records)) @(negedge clk);
          clear_table();
        end
      end
    join
    wait_records();
    compare_table("after random traffic");
    for (int e = 0; e < ENTRIES; e++) window_read(e);
  endtask

  // reports of the space-saving table since the last mark
  int ss_reports[$];

  task automatic expect_report(int e, string what);
    repeat (20) @(negedge clk);
    if (!(e inside {ss_reports})) fail($sformatf("%s: entry %0d not reported", what, e));
    ss_reports.delete();
  endtask

  // a key that no valid entry holds in either copy
  function automatic bit [47:0] lone_key();
    bit [47:0] key;
    bit clash;
    do begin
      key   = {rnd(), rnd()};
      clash = 1'b0;
      foreach (m_table[n]) if (m_table[n].flop_key == key || m_table[n].key == key) clash = 1'b1;
    end while (clash);
    return key;
  endfunction

  // decisions of records queued back to back come exactly 4 cycles apart
  // unless an event post held one
  task automatic check_spacing(int first, string what, inout int checked);
    for (int n = first + 1; n < update_cycles.size(); n++) begin
      if (update_stalls[n] != update_stalls[n-1]) continue;
      checked++;
      if (update_cycles[n] - update_cycles[n-1] != 4)
        fail($sformatf(
             "%s: update %0d decided %0d cycles after the one before",
             what,
             n,
             update_cycles[n] - update_cycles[n-1]
             ));
    end
  endtask

  task automatic refill(int count);
    clear_table();
    wait_records();
    for (int n = 0; n < count; n++) push_record(UNDET, 1'b1, rare[n], 1'b0);
    wait_records();
  endtask

  task automatic phase_parity();
    int e;
    bit [47:0] key;
    hold_rate  = 0;
    ready_rate = 100;
    for (int n = 0; n < 200; n++) push_record(UNDET, 1'b1, rare[n], 1'b0);
    wait_records();
    if (m_table[9].valid == 0 || m_table[47].valid == 0) fail("table not full before the upsets");
    ss_reports.delete();

    // a register file count bit, found by the window and by a hit
    e   = 9;
    key = m_table[e].key;
    @(negedge clk);
    flip_entry_bit(e, E_COUNT + 3);
    window_read(e);
    push_record(UNDET, 1'b1, key, 1'b0);
    wait_records();
    expect_report(e, "register file count bit");
    compare_table("after a count upset and a hit");
    window_read(e);

    // a key parity bit and an error bit in the high half, found by a hit
    e   = 20;
    key = m_table[e].key;
    @(negedge clk);
    flip_entry_bit(e, E_KEY_PAR + 4);
    flip_entry_bit(e, E_ERROR + 10);
    push_record(UNDET, 1'b1, key, 1'b0);
    wait_records();
    expect_report(e, "key parity and error bits");
    compare_table("after a parity upset and a hit");

    // a register file key bit. the record hits by the flop key, finds the
    // row key different and writes the row again with its own key
    e   = 33;
    key = m_table[e].key;
    @(negedge clk);
    flip_entry_bit(e, E_KEY + 30);
    push_record(UNDET, 1'b1, key, 1'b0);
    wait_records();
    expect_report(e, "register file key bit");
    push_record(UNDET, 1'b1, key ^ (48'h1 << 30), 1'b0);
    wait_records();
    compare_table("after a key upset");

    // the valid parity bit, found by a window read and by the next compare
    e = 47;
    @(negedge clk);
    flip_entry_bit(e, P_VALID_PAR);
    window_read(e);
    expect_report(e, "valid parity bit by the window");
    push_record(UNDET, 1'b1, m_table[e].key, 1'b0);
    wait_records();
    expect_report(e, "valid parity bit by the compare");
    compare_table("after a valid parity upset");

    // a flop count bit, found when the entry is hit
    e   = 12;
    key = m_table[e].key;
    @(negedge clk);
    flip_entry_bit(e, P_FLOP_COUNT + 2);
    push_record(UNDET, 1'b1, key, 1'b0);
    wait_records();
    expect_report(e, "flop count bit by a hit");
    compare_table("after a flop count upset");

    // a register file count and its parity bit of the entry that the next
    // miss replaces, which only the comparisons with M and the flops find
    e = lowest_masked();
    @(negedge clk);
    flip_entry_bit(e, E_COUNT + 9);
    flip_entry_bit(e, E_COUNT_PAR + 1);
    push_record(UNDET, 1'b1, lone_key(), 1'b0);
    wait_records();
    expect_report(e, "count of the replaced entry");
    compare_table("after a replaced count upset");

    // a flop count bit and a flop count parity bit of entries above M,
    // found by the mask reload and then by a hit that rewrites them
    for (int variant = 0; variant < 2; variant++) begin
      int reload_before;
      e = -1;
      while (e < 0) begin
        for (int n = ENTRIES - 1; n >= 0; n--) if (!m_mask[n]) e = n;
        if (e < 0) begin
          push_record(UNDET, 1'b1, lone_key(), 1'b0);
          wait_records();
        end
      end
      key = m_table[e].key;
      @(negedge clk);
      flip_entry_bit(e, variant == 0 ? P_FLOP_COUNT + 11 : P_FLOP_COUNT_PAR);
      reload_before = n_reload_findings;
      for (int n = 0; n < ENTRIES; n++)
      if (m_mask[n] && n != e) push_record(UNDET, 1'b1, m_table[n].key, 1'b0);
      wait_records();
      if (n_reload_findings == reload_before) fail("no reload after the flop count upset");
      expect_report(
          e, variant == 0 ? "flop count bit by the reload" : "flop count parity bit by the reload");
      push_record(UNDET, 1'b1, key, 1'b0);
      wait_records();
      expect_report(e, "flop count upset by the hit after the reload");
      compare_table("after a flop count upset and a reload");
    end

    // upsets that only a clear or a replacement removes. each is found by
    // the next compare, whatever the record's key
    for (int variant = 0; variant < 4; variant++) begin
      refill(30);
      e   = 3 + 7 * variant;
      key = m_table[e].key;
      @(negedge clk);
      case (variant)
        0: flip_entry_bit(e, P_FLOP_KEY + 17);
        1: flip_entry_bit(e, P_FLOP_KEY_PAR + 5);
        2: flip_entry_bit(e, P_VALID);
        default: flip_entry_bit(e, P_FLOP_KEY + 47);
      endcase
      push_record(UNDET, 1'b1, lone_key(), 1'b0);
      wait_records();
      expect_report(e, "flop upset by an unrelated record");
      window_read(e);
      if (variant != 2) expect_report(e, "flop upset by the window");

      // the entry's own key misses it and is counted in a second entry
      push_record(UNDET, 1'b1, key, 1'b0);
      wait_records();
      expect_report(e, "flop upset by its own key");
      compare_table("after a flop key or valid upset");
    end
    refill(0);
    ss_reports.delete();
  endtask

  // keys that a 12-bit fold cannot tell apart are stored, hit and replaced
  // with every decision 4 cycles after the one before
  task automatic phase_collide();
    bit [47:0] base;
    bit [47:0] family[16];
    bit [47:0] others[8];
    int first;
    int checked;
    hold_rate  = 0;
    ready_rate = 100;
    clear_table();
    wait_records();
    base = {rnd(), rnd()};
    for (int n = 0; n < 16; n++) family[n] = structured_key(base, 1, 3, n);
    for (int n = 0; n < 8; n++) others[n] = structured_key(base, 0, 2, n + 1);
    for (int n = 0; n < 16; n++)
      if (fold_signature(
              family[n]
          ) != fold_signature(
              base
          ) || (n < 8 && fold_signature(
              others[n]
          ) != fold_signature(
              base
          )))
        fail("structured keys do not share one fold signature");

    for (int n = 0; n < 40; n++) push_record(UNDET, 1'b1, rare[n], 1'b0);
    for (int n = 0; n < 16; n++) push_record(UNDET, 1'b1, family[n], 1'b0);
    wait_records();
    compare_table("family stored");

    // hits across the family and misses with the same signature, then two
    // quarantined records that update nothing
    first = update_cycles.size();
    for (int n = 0; n < 16; n++) push_record(UNDET, 1'b1, family[15-n], 1'b0);
    for (int n = 0; n < 8; n++) push_record(UNDET, 1'b1, others[n], 1'b0);
    for (int n = 0; n < 16; n++) push_record(UNDET, 1'b1, family[n], 1'b0);
    wait_records();
    checked = 0;
    check_spacing(first, "family", checked);
    push_record(UNDET, 1'b1, family[4], 1'b1);
    push_record(UNDET, 1'b1, others[7], 1'b1);
    wait_records();
    compare_table("family hits and misses");

    // the table full, back-to-back misses and hits of colliding keys
    for (int n = 40; n < 64; n++) push_record(UNDET, 1'b1, rare[n], 1'b0);
    wait_records();
    if (m_mask == '1 && m_min == 0) fail("table not full before the burst");
    first = update_cycles.size();
    for (int n = 0; n < 160; n++) begin
      case (below(
          4
      ))
        0: push_record(UNDET, 1'b1, family[below(16)], 1'b0);
        1: push_record(UNDET, 1'b1, others[below(8)], 1'b0);
        2: push_record(UNDET, 1'b1, structured_key(base, below(6), below(6), below(16)), 1'b0);
        default: push_record(UNDET, 1'b1, colliding_key(base, {rnd(), rnd()}), 1'b0);
      endcase
    end
    wait_records();
    check_spacing(first, "full table", checked);
    if (checked < 150) fail($sformatf("only %0d decision pairs checked for spacing", checked));
    n_spacing_checked += checked;
    compare_table("family traffic");
    for (int e = 0; e < ENTRIES; e++) window_read(e);
  endtask

  // counter scrub
  int scrub_period = 4;

  initial begin
    forever begin
      @(negedge clk);
      csr_scrub_tick <= 1'b0;
      if (scrub_period > 0 && cycle % scrub_period == 0) csr_scrub_tick <= 1'b1;
    end
  end

  function automatic int count_events(int kind, int ctx);
    int n;
    n = 0;
    foreach (got_evt[i]) if (got_evt[i].kind == kind && got_evt[i].ctx == ctx) n++;
    return n;
  endfunction

  function automatic bit [MDK_CR_W-1:0] find_event(int kind, int ctx);
    foreach (got_evt[i])
    if (got_evt[i].kind == kind && got_evt[i].ctx == ctx) return got_evt[i].row;
    return '0;
  endfunction

  function automatic bit [95:0] find_words(int kind, int ctx);
    foreach (got_evt[i])
    if (got_evt[i].kind == kind && got_evt[i].ctx == ctx) return got_evt[i].words;
    return '0;
  endfunction

  // a quarantined record adds its bases to the quarantine row, which posts at
  // half range whenever the earlier phases have brought it there
  function automatic void drop_quarantine_posts();
    for (int i = got_evt.size() - 1; i >= 0; i--)
    if (got_evt[i].kind == MDK_EVT_COUNTERS && got_evt[i].ctx == QUAR) got_evt.delete(i);
  endfunction

  task automatic check_row(int ctx, string when);
    bit [MDK_CR_W-1:0] want;
    bit [MDK_CR_W-1:0] got;
    want = encode_row(m_rows[ctx]);
    got  = u_dut.u_rows.peek(ctx);
    if (got != want) fail($sformatf("%s: row %0d holds %h, model %h", when, ctx, got, want));
  endtask

  task automatic phase_scrub_quiet();
    int row;
    bit [MDK_CR_W-1:0] flipped;
    hold_rate  = 0;
    ready_rate = 100;
    track_rows = 1'b1;
    for (int c = 0; c < 8; c++) for (int n = 0; n < 3; n++) push_record(c, 1'b0, 48'd0, 1'b0);
    wait_records();
    for (int c = 0; c < 8; c++) check_row(c, "before the scrub");

    // an upset in a row that no record touches, with the event ring full
    // for a while so that the finding waits
    row = 5;
    got_evt.delete();
    u_dut.u_rows.flip_bit(row, 13);
    flipped = u_dut.u_rows.peek(row);
    exp_err.push_back('{MDK_ERR_COUNTER, row, 0, -1});
    ready_rate   = 0;
    scrub_period = 4;
    repeat (4 * MDK_SAMPLES + 400) @(negedge clk);
    if (got_evt.size() != 0) fail("event taken while the ring was not ready");

    // a later record that finds another bad row posts after the finding
    u_dut.u_rows.flip_bit(row + 1, 2);
    exp_err.push_back('{MDK_ERR_COUNTER, row + 1, next_seq, -1});
    m_rows[row+1] = '{0, 0, 0, 0, 0, 0};
    push_record(row + 1, 1'b0, 48'd0, 1'b0);
    repeat (100) @(negedge clk);
    if (!stage_v[3] || rec_q.size() != 0) fail("later record was not held at its decision");
    ready_rate = 100;
    repeat (200) @(negedge clk);
    if (count_events(MDK_EVT_COUNTERS_SUSPECT, row) != 1)
      fail($sformatf(
           "%0d suspect posts for row %0d", count_events(MDK_EVT_COUNTERS_SUSPECT, row), row));
    else if (find_event(MDK_EVT_COUNTERS_SUSPECT, row) != flipped)
      fail("suspect post differs from the row");
    m_rows[row] = '{0, 0, 0, 0, 0, 0};
    check_row(row, "after the scrub finding");
    check_row(row + 1, "after the record finding");
    drop_quarantine_posts();
    if (got_evt.size() != 2 || got_evt[0].ctx != row || got_evt[1].ctx != row + 1 ||
        got_evt[1].kind != MDK_EVT_COUNTERS_SUSPECT)
      fail("scrub finding and the later record's post out of order");

    // a full pass finds nothing more
    repeat (4 * MDK_SAMPLES + 100) @(negedge clk);
    drop_quarantine_posts();
    if (got_evt.size() != 2) fail("scrub posted a good row");
  endtask

  task automatic phase_scrub_busy();
    int row;
    int flips;
    int last_accept;
    bit [MDK_CR_W-1:0] flipped[$];
    hold_rate = 8;
    ready_rate = 80;
    row = 3;
    flips = 0;
    got_evt.delete();
    scrub_period = 4;
    quar_by_perr.delete();

    // records keep updating the row while upsets land in it and the scrub
    // passes over it
    fork
      begin
        for (int n = 0; n < 1500; n++) begin
          push_record((below(3) == 0) ? row : int'(below(8)), 1'b0, 48'd0, 1'b0);
          while (rec_q.size() > 2) @(negedge clk);
          if (below(3) == 0) repeat (below(20)) @(negedge clk);
        end
      end
      begin
        repeat (60) begin
          repeat (40 + below(200)) @(negedge clk);
          // only while no update of the row is on its way, so that the upset
          // is read before it is overwritten
          while (rec_q.size() != 0 || stage_v[1] || stage_v[2] || stage_v[3] ||
                 u_dut.cnt_write_s4 || u_dut.cnt_write_s5 || u_dut.cnt_write_s6 ||
                 u_dut.cnt_drain_valid_s1 || u_dut.cnt_drain_valid_s2)
          @(negedge clk);
          u_dut.u_rows.flip_bit(row, below(MDK_CR_W));
          flipped.push_back(u_dut.u_rows.peek(row));
          m_rows[row] = '{0, 0, 0, 0, 0, 0};
          exp_err.push_back('{MDK_ERR_COUNTER, row, 0, -2});
          flips++;

          // the next upset waits for this one's report, because two upsets
          // in one byte would cancel
          for (int wait_cycles = 0; exp_err.size() != 0; wait_cycles++) begin
            if (wait_cycles > 8 * MDK_SAMPLES + 1000) begin
              fail("upset not found within two scrub passes");
              break;
            end
            @(negedge clk);
          end
        end
      end
    join
    wait_records();
    repeat (4 * MDK_SAMPLES + 100) @(negedge clk);
    if (quar_by_perr.size() != 0) fail("a record was quarantined without a report");
    if (count_events(MDK_EVT_COUNTERS_SUSPECT, row) != flips)
      fail($sformatf(
           "%0d suspect posts for %0d upsets", count_events(MDK_EVT_COUNTERS_SUSPECT, row), flips));
    foreach (got_evt[i]) begin
      if (got_evt[i].kind == MDK_EVT_COUNTERS_SUSPECT) begin
        if (got_evt[i].ctx != row || flipped.size() == 0) fail("suspect post for a good row");
        else if (got_evt[i].row != flipped.pop_front())
          fail("suspect post differs from the upset row");
      end
    end
    check_row(row, "after the busy scrub");
    $display("tb_cnt: busy scrub, %0d upsets, %0d found by records", flips, n_found_by_record);
  endtask

  task automatic phase_scrub_drain();
    int row;
    int posted[int];
    bit [MDK_CR_W-1:0] flipped;
    hold_rate  = 0;
    ready_rate = 60;
    for (int c = 0; c < 16; c++) for (int n = 0; n < 2; n++) push_record(c, 1'b0, 48'd0, 1'b0);
    wait_records();
    repeat (20) @(negedge clk);
    got_evt.delete();

    // an upset just before the drain: found once, by the scrub or the drain
    row = 11;
    u_dut.u_rows.flip_bit(row, 40);
    flipped = u_dut.u_rows.peek(row);
    exp_err.push_back('{MDK_ERR_COUNTER, row, 0, -1});
    @(negedge clk);
    csr_cmd_drain <= 1'b1;
    @(negedge clk);
    csr_cmd_drain <= 1'b0;
    while (!cnt_drain_busy) @(negedge clk);
    while (cnt_drain_busy) @(negedge clk);
    repeat (100) @(negedge clk);
    if (count_events(MDK_EVT_COUNTERS_SUSPECT, row) != 1)
      fail("upset before the drain not posted once");
    else if (find_event(MDK_EVT_COUNTERS_SUSPECT, row) != flipped) fail("suspect row differs");
    m_rows[row] = '{0, 0, 0, 0, 0, 0};
    for (int c = 0; c < MDK_SAMPLES; c++) begin
      int n;
      n = count_events(MDK_EVT_COUNTERS, c);
      if (c < 16 && c != row && m_rows[c][F_PASS] + m_rows[c][F_FAIL] != 0) begin
        if (n != 1 || find_words(MDK_EVT_COUNTERS, c) != counter_words(m_rows[c]))
          fail($sformatf("drain post of row %0d: %0d posts", c, n));
        m_rows[c] = '{0, 0, 0, 0, 0, 0};
      end else if (n != 0 && c < 16) begin
        fail($sformatf("drain posted row %0d that the model holds at zero", c));
      end
    end
    if (count_events(MDK_EVT_DRAIN_DONE, 0) != 1) fail("no drain-done event");
    if (got_evt[got_evt.size()-1].kind != MDK_EVT_DRAIN_DONE)
      fail("drain-done is not the last event");
    for (int c = 0; c < 16; c++) check_row(c, "after the drain");

    // the scrub goes on after the drain
    got_evt.delete();
    row = 2;
    u_dut.u_rows.flip_bit(row, 70);
    flipped = u_dut.u_rows.peek(row);
    exp_err.push_back('{MDK_ERR_COUNTER, row, 0, -1});
    repeat (4 * MDK_SAMPLES + 200) @(negedge clk);
    if (count_events(MDK_EVT_COUNTERS_SUSPECT, row) != 1)
      fail("scrub did not resume after the drain");
  endtask

  // a window read issued while undetermined records commit in every slot
  // must be answered between two updates, not only once the records stop
  task automatic phase_window_busy();
    int start;
    int waited;
    hold_rate  = 0;
    ready_rate = 100;
    refill(ENTRIES);
    for (int n = 0; n < 200; n++) push_record(UNDET, 1'b1, draw_key(), 1'b0);
    repeat (40) @(negedge clk);
    start = cycle;
    window_read(below(ENTRIES));
    waited = cycle - start;
    $display("tb_cnt: window read under back-to-back updates answered after %0d cycles", waited);
    if (waited > 16)
      fail($sformatf("window read waited %0d cycles with %0d records still queued", waited,
                     rec_q.size()));
    wait_records();
    compare_table("after the window under traffic");
  endtask

  // an entry with a bad flop count parity is read through the window while
  // new keys commit in every slot. its own findings then meet the reload
  // findings of the same entry, which the design posts first
  int n_win_owed = 0;

  always @(negedge clk) if (u_dut.u_ss.ss_win_owed) n_win_owed++;

  task automatic phase_window_stream();
    int e;
    int reads;
    bit stream_done;
    hold_rate  = 0;
    ready_rate = 100;
    refill(ENTRIES);

    // one entry far above M, never hit again and never replaced
    e = 20;
    for (int n = 0; n < 120; n++) push_record(UNDET, 1'b1, m_table[e].key, 1'b0);
    wait_records();
    flip_entry_bit(e, P_FLOP_COUNT_PAR);

    stream_done = 1'b0;
    reads = 0;
    fork
      begin
        for (int n = 0; n < 2500; n++) begin
          push_record(UNDET, 1'b1, lone_key(), 1'b0);
          while (rec_q.size() > 4) @(negedge clk);
        end
        stream_done = 1'b1;
      end
      begin
        while (!stream_done) begin
          window_read((below(4) == 0) ? below(ENTRIES) : e);
          reads++;
        end
      end
    join
    wait_records();
    compare_table("after windows in an unbroken stream");
    $display("tb_cnt: %0d window reads in an unbroken stream, %0d findings posted late", reads,
             n_win_owed);
    if (n_win_owed == 0) fail("no window finding met a reload finding");
    clear_table();
    wait_records();
  endtask


  // drain commands sampled while the drain busy output is high, and the edge
  // at which it falls
  int drain_rises = 0;
  int drain_cmd_busy = 0;
  int drain_cmd_last = 0;
  bit drain_cmd_edge = 1'b0;
  bit drain_busy_edge = 1'b0;

  always @(posedge clk) begin
    drain_cmd_edge  <= csr_cmd_drain && cnt_drain_busy;
    drain_busy_edge <= cnt_drain_busy;
    if (csr_cmd_drain && cnt_drain_busy) drain_cmd_busy++;
  end

  always @(negedge clk) begin
    if (rst_n && cnt_drain_busy && !drain_busy_edge) drain_rises++;
    if (rst_n && drain_busy_edge && !cnt_drain_busy && drain_cmd_edge) drain_cmd_last++;
  end

  // one drain with a further drain command in each of its cycles, the last
  // one included
  task automatic drain_with_commands();
    @(negedge clk);
    csr_cmd_drain <= 1'b1;
    @(negedge clk);
    csr_cmd_drain <= 1'b0;
    while (!cnt_drain_busy) @(negedge clk);
    while (cnt_drain_busy) begin
      csr_cmd_drain <= 1'b1;
      @(negedge clk);
    end
    csr_cmd_drain <= 1'b0;
  endtask

  task automatic check_drain_posts(string when);
    for (int c = 0; c < MDK_SAMPLES; c++) begin
      int n;
      n = count_events(MDK_EVT_COUNTERS, c);
      if (m_rows[c][F_PASS] + m_rows[c][F_FAIL] != 0) begin
        if (n != 1 || find_words(MDK_EVT_COUNTERS, c) != counter_words(m_rows[c]))
          fail($sformatf("%s: row %0d posted %0d times", when, c, n));
        m_rows[c] = '{0, 0, 0, 0, 0, 0};
      end else if (n != 0) begin
        fail($sformatf("%s: row %0d posted with the model at zero", when, c));
      end
    end
    if (count_events(MDK_EVT_DRAIN_DONE, 0) != 1)
      fail($sformatf("%s: %0d drain-done events", when, count_events(MDK_EVT_DRAIN_DONE, 0)));
    else if (got_evt[got_evt.size()-1].kind != MDK_EVT_DRAIN_DONE)
      fail($sformatf("%s: drain-done is not the last event", when));
  endtask

  // a drain command while a drain runs is ignored, and the running drain
  // posts each row once and one drain-done. a command in the first cycle
  // after the busy output falls starts a new drain
  task automatic phase_drain_meet();
    int rises_before;
    int last_before;
    hold_rate  = 0;
    ready_rate = 60;
    track_rows = 1'b1;
    for (int c = 0; c < 24; c++) for (int n = 0; n < 2; n++) push_record(c, 1'b0, 48'd0, 1'b0);
    wait_records();
    repeat (20) @(negedge clk);
    got_evt.delete();

    rises_before = drain_rises;
    last_before  = drain_cmd_last;
    drain_with_commands();
    repeat (4 * MDK_SAMPLES + 400) @(negedge clk);
    if (drain_cmd_last != last_before + 1) fail("no drain command met the last busy cycle");
    if (drain_rises != rises_before + 1)
      fail($sformatf("%0d drains ran for commands while a drain ran", drain_rises - rises_before));
    check_drain_posts("drain with commands while it runs");
    for (int c = 0; c < 24; c++) check_row(c, "after the drain");

    // the command right after the busy output falls is a new drain
    for (int c = 0; c < 8; c++) push_record(c, 1'b0, 48'd0, 1'b0);
    wait_records();
    repeat (20) @(negedge clk);
    got_evt.delete();
    rises_before = drain_rises;
    drain_with_commands();
    csr_cmd_drain <= 1'b1;
    @(negedge clk);
    csr_cmd_drain <= 1'b0;
    repeat (4 * MDK_SAMPLES + 400) @(negedge clk);
    if (drain_rises != rises_before + 2)
      fail($sformatf("%0d drains for a command after the drain ended", drain_rises - rises_before));
    if (count_events(MDK_EVT_DRAIN_DONE, 0) != 2)
      fail($sformatf("%0d drain-done events for two drains", count_events(MDK_EVT_DRAIN_DONE, 0)));
    else begin
      got_evt.delete(got_evt.size() - 1);
      check_drain_posts("drain before a command in the next cycle");
    end
    $display("tb_cnt: %0d drain commands while a drain ran, %0d in its last busy cycle",
             drain_cmd_busy, drain_cmd_last);
  endtask

  // a record with the given yield, and half of it as Q30 bases
  task automatic push_yield(int ctx, int yield_bases);
    push_record(ctx, 1'b0, 48'd0, 1'b0);
    rec_q[rec_q.size()-1].yield_bases = yield_bases;
    rec_q[rec_q.size()-1].q30 = yield_bases >> 1;
  endtask

  // a drain post waits on offer while the ring is not ready, and a record
  // decided meanwhile brings another row to half range. the drain post stays
  // on offer until it is taken, and every post arrives once with its sums
  task automatic phase_drain_post_hold();
    int row;
    int first_row;
    bit [95:0] first_words;
    logic [MDK_RING_ENTRY_W-1:0] offered;
    evt_t half_post;
    bit matched;
    hold_rate  = 0;
    ready_rate = 100;
    track_rows = 1'b1;
    for (int c = 0; c < 8; c++) push_record(2 * c + 1, 1'b0, 48'd0, 1'b0);

    // the row's yield stays 92 below half range
    row = 40;
    for (int n = 0; n < 8; n++) push_yield(row, 1000);
    push_yield(row, 100);
    wait_records();
    check_row(row, "before the drain");
    if (m_rows[row][F_YIELD] != 8100) fail("row not brought near half range");
    repeat (20) @(negedge clk);
    got_evt.delete();
    exp_post.delete();
    first_row   = 1;
    first_words = counter_words(m_rows[first_row]);

    // the drain's first post is offered and not taken
    ready_rate  = 0;
    csr_cmd_drain <= 1'b1;
    @(negedge clk);
    csr_cmd_drain <= 1'b0;
    for (int n = 0; n < 40 && !cnt_evt_valid; n++) @(negedge clk);
    offered = cnt_evt_entry;
    if (!cnt_evt_valid || offered[7:0] != MDK_EVT_COUNTERS || offered[23:8] != first_row ||
        offered[32+:96] != first_words)
      fail("drain post hold: the first drain post is not on offer");

    // the record that reaches half range is decided behind it
    push_yield(row, 200);
    repeat (40) @(negedge clk);
    if (rec_q.size() != 0 || stage_v[1] || stage_v[2] || stage_v[3])
      fail("drain post hold: the record was not decided while the drain post waited");
    if (exp_post.size() != 1 || exp_post[0].ctx != row)
      fail($sformatf("drain post hold: the model made %0d half-range posts", exp_post.size()));
    if (!cnt_evt_valid || cnt_evt_entry !== offered)
      fail("drain post hold: the drain post left the offer before it was taken");
    if (got_evt.size() != 0) fail("drain post hold: event taken while the ring was not ready");

    ready_rate = 60;
    while (cnt_drain_busy) @(negedge clk);
    repeat (100) @(negedge clk);

    // the held post leaves first, the half-range post once with the model's
    // sums, and then the drain's posts as the model's rows give them
    if (got_evt.size() == 0 || got_evt[0].kind != MDK_EVT_COUNTERS ||
        got_evt[0].ctx != first_row || got_evt[0].words != first_words)
      fail("drain post hold: the first event taken is not the post that was on offer");
    if (exp_post.size() == 1) begin
      half_post = exp_post.pop_front();
      matched   = 1'b0;
      for (int i = got_evt.size() - 1; i >= 0; i--) begin
        if (got_evt[i].kind == MDK_EVT_COUNTERS && got_evt[i].ctx == row) begin
          if (matched || got_evt[i].words != half_post.words)
            fail($sformatf(
                 "drain post hold: row %0d posted %h, model %h",
                 row,
                 got_evt[i].words,
                 half_post.words
                 ));
          matched = 1'b1;
          got_evt.delete(i);
        end
      end
      if (!matched) fail("drain post hold: the half-range post never arrived");
    end
    check_drain_posts("drain post hold");
    if (got_evt.size() != 9)
      fail($sformatf(
           "drain post hold: %0d events, expected 9 after the half-range post", got_evt.size()));
    for (int c = 0; c < 16; c++) check_row(c, "after the drain post hold");
    check_row(row, "after the drain post hold");
    track_rows = 1'b0;
    $display("tb_cnt: drain post held on offer while the record of row %0d reached half range",
             row);
  endtask

  // every report of the unit, in the order it leaves
  typedef struct {
    int cycle;
    int src;
    int index;
    int seq;
  } seen_t;

  seen_t err_seen[$];

  always @(negedge clk)
    if (rst_n && cnt_err_valid)
      err_seen.push_back('{cycle, int'(cnt_err_src), int'(cnt_err_index), int'(cnt_err_seq)});

  function automatic int seen_at(int src, int index, int from);
    for (int i = from; i < err_seen.size(); i++)
    if (err_seen[i].src == src && err_seen[i].index == index) return i;
    return -1;
  endfunction

  // an upset of the quarantine row, which a gated register holds
  task automatic flip_quar_row(int position);
    $assertoff;
    u_dut.u_quar_row.reg_value[position] = ~u_dut.u_quar_row.reg_value[position];
    @(posedge clk);
    @(negedge clk);
    $asserton;
  endtask

  // a record whose own row and the quarantine row both fail parity reports
  // both with its sequence number, also when a window read's report (sequence
  // 0) leaves between the two. the window request moves one cycle per try
  task automatic phase_quar_seq();
    int row;
    int e;
    int between;
    hold_rate  = 0;
    ready_rate = 100;
    refill(8);
    e = 3;
    @(negedge clk);
    flip_entry_bit(e, E_COUNT + 3);
    between = 0;
    for (int offset = 0; offset < 12; offset++) begin
      int seq;
      int first;
      int own;
      int quar;
      int table_report;
      row = 7 + offset;
      seq = next_seq & 16'hffff;
      first = err_seen.size();
      u_dut.u_rows.flip_bit(row, 5);
      flip_quar_row(offset % 8);
      exp_err.push_back('{MDK_ERR_COUNTER, row, seq, -1});
      exp_err.push_back('{MDK_ERR_COUNTER, QUAR, seq, -1});
      fork
        push_record(row, 1'b0, 48'd0, 1'b0);
        begin
          repeat (offset) @(negedge clk);
          window_read(e);
        end
      join
      wait_records();
      repeat (20) @(negedge clk);
      own = seen_at(MDK_ERR_COUNTER, row, first);
      quar = seen_at(MDK_ERR_COUNTER, QUAR, first);
      table_report = seen_at(MDK_ERR_SPACE_SAVING, e, first);
      if (own < 0 || quar < 0 || table_report < 0) begin
        fail($sformatf("try %0d: reports own %0d, quarantine %0d, table %0d", offset, own, quar,
                       table_report));
        continue;
      end
      if (err_seen[own].seq != seq)
        fail($sformatf("try %0d: own row report of record %0d carries sequence %0d", offset, seq,
                       err_seen[own].seq));
      if (err_seen[quar].seq != seq)
        fail($sformatf("try %0d: quarantine row report of record %0d carries sequence %0d%s",
                       offset, seq, err_seen[quar].seq,
                       (table_report > own && table_report < quar) ?
                           ", after a table report between the two" : ""));
      if (quar < own)
        fail($sformatf("try %0d: quarantine row reported before the own row", offset));
      if (table_report > own && table_report < quar) between++;
      // a report the design did not send stays expected, so it is dropped here
      for (int i = exp_err.size() - 1; i >= 0; i--)
      if (exp_err[i].src == MDK_ERR_COUNTER && exp_err[i].seq == seq) begin
        fail($sformatf("try %0d: report of index %0d sequence %0d not seen", offset,
                       exp_err[i].index, seq));
        exp_err.delete(i);
      end
    end
    $display("tb_cnt: quarantine sequence, %0d of 12 tries with a table report between the two",
             between);
    if (between == 0) fail("no table report went between a record's own and quarantine reports");
  endtask

  // lines up with the cycle whose negedge accepts the next queued record: the
  // caller resumes after the posedge of a phase 0 cycle with the pipeline empty
  task automatic align_phase0();
    do begin
      @(posedge clk);
      #0.5;
    end while (phase != 2'd0 || rec_q.size() != 0 || stage_v[1] || stage_v[2] || stage_v[3]);
  endtask

  // a scrub step that meets a row with a record write pending skips the row,
  // the pending write replaces it and the next pass checks it. the upset is
  // placed after the record's read, so only the skip keeps it unreported.
  // variant 0 meets the record in stage 1, variant 1 the record one slot
  // ahead with its write still owed
  task automatic phase_scrub_write_meet();
    hold_rate  = 0;
    ready_rate = 100;
    track_rows = 1'b1;
    for (int c = 0; c < 32; c++) push_record(c, 1'b0, 48'd0, 1'b0);
    wait_records();
    scrub_period = 1;
    got_evt.delete();
    for (int variant = 0; variant < 2; variant++) begin
      int row;
      int seq;
        int first;
      bit met;
      bit skipped_bad;
      align_phase0();
      // no scrub step issues in phase 0, so the index is the next step's row
      row = int'(u_dut.cnt_scrub_idx) + variant;
      if (row >= MDK_SAMPLES) row -= MDK_SAMPLES;
      seq = next_seq & 16'hffff;
      first = err_seen.size();
      push_record(row, 1'b0, 48'd0, 1'b0);
      // the negedge that commits the record
      @(negedge clk);
      #0.2;
      if (!ctx_cnt_valid || ctx_cnt_ctx != row) fail("scrub write meeting: record not committed");
      met = 1'b0;
      skipped_bad = 1'b0;
      for (int n = 1; n <= 8 && !met; n++) begin
        @(negedge clk);
        #0.2;
        if (ctx_cnt_hold) fail("scrub write meeting: the schedule held");
        if (u_dut.cnt_scrub_issue && u_dut.cnt_scrub_idx == row) begin
          // the record reads at the end of its commit cycle, is in stage 1
          // one cycle later and writes six cycles later
          if (variant == 0 && n == 1 && stage_v[1] && stage[1].seq == seq) met = 1'b1;
          if (variant == 1 && n == 5 && !stage_v[1] && !stage_v[2] && !stage_v[3]) met = 1'b1;
          if (!met)
            fail($sformatf("scrub write meeting %0d: step for row %0d %0d cycles after the commit",
                           variant, row, n));
          u_dut.u_rows.flip_bit(row, 9 + variant);
        end
      end
      if (!met) fail($sformatf("scrub write meeting %0d: no step met row %0d", variant, row));
      // the step reads the upset row and skips it
      for (int n = 0; n < 4; n++) begin
        @(negedge clk);
        #0.2;
        if (u_dut.cnt_drain_decide && u_dut.cnt_scrub_s2 && u_dut.cnt_drain_ctx_s2 == row &&
            u_dut.cnt_scrub_skip_s2 && u_dut.cnt_drain_bad)
          skipped_bad = 1'b1;
      end
      if (!skipped_bad) fail($sformatf("scrub write meeting %0d: step did not read the upset",
                                       variant));
      wait_records();
      if (seen_at(MDK_ERR_COUNTER, row, first) >= 0)
        fail($sformatf("scrub write meeting %0d: row %0d reported", variant, row));
      if (count_events(MDK_EVT_COUNTERS_SUSPECT, row) != 0)
        fail($sformatf("scrub write meeting %0d: row %0d posted as suspect", variant, row));
      check_row(row, $sformatf("scrub write meeting %0d", variant));
      // the next pass checks the row written by the record
      repeat (4 * MDK_SAMPLES + 40) @(negedge clk);
      if (seen_at(MDK_ERR_COUNTER, row, first) >= 0)
        fail($sformatf("scrub write meeting %0d: row %0d reported on the next pass", variant,
                       row));
      if (variant == 0)
        $display("tb_cnt: scrub step met row %0d read by the record in stage 1", row);
      else
        $display("tb_cnt: scrub step met row %0d with the write of the record one slot ahead owed",
                 row);
    end
    scrub_period = 0;
  endtask

  // a scrub finding clears its row in the cycle of its decision, and a record
  // of that context committed in the next frame reads the cleared row. its
  // decision waits while the suspect post waits, and it is not quarantined
  task automatic phase_scrub_find_meet();
    int row;
    int seq;
    bit found;
    int first;
    bit [MDK_CR_W-1:0] flipped;
    hold_rate  = 0;
    ready_rate = 100;
    track_rows = 1'b1;
    for (int n = 0; n < 3; n++) for (int c = 0; c < 32; c++) push_record(c, 1'b0, 48'd0, 1'b0);
    wait_records();
    got_evt.delete();
    scrub_period = 1;
    align_phase0();
    row = int'(u_dut.cnt_scrub_idx);
    if (m_rows[row][F_PASS] + m_rows[row][F_FAIL] == 0) begin
      // the row must hold counts, so that the record's view of it shows
      scrub_period = 0;
      repeat (8) @(negedge clk);
      for (int c = 0; c < MDK_SAMPLES; c++) push_record(c, 1'b0, 48'd0, 1'b0);
      wait_records();
      scrub_period = 1;
      align_phase0();
      row = int'(u_dut.cnt_scrub_idx);
    end
    u_dut.u_rows.flip_bit(row, 21);
    flipped = u_dut.u_rows.peek(row);
    exp_err.push_back('{MDK_ERR_COUNTER, row, 0, -1});
    first = err_seen.size();
    ready_rate = 0;
    found = 1'b0;
    for (int n = 0; n < 8 && !found; n++) begin
      @(negedge clk);
      #0.2;
      found = u_dut.cnt_scrub_find && u_dut.cnt_drain_ctx_s2 == row;
    end
    if (!found) fail("scrub finding meeting: the step did not find the upset");
    // the finding clears the row at the end of phase 3, and the record
    // commits in the next cycle, phase 0
    m_rows[row] = '{0, 0, 0, 0, 0, 0};
    seq = next_seq & 16'hffff;
    push_record(row, 1'b0, 48'd0, 1'b0);
    @(negedge clk);
    #0.2;
    if (!ctx_cnt_valid || ctx_cnt_ctx != row)
      fail($sformatf("scrub finding meeting: record of row %0d not committed after the finding",
                     row));
    // the decision waits for the suspect post
    repeat (40) @(negedge clk);
    if (!(stage_v[3] && stage[3].seq == seq))
      fail("scrub finding meeting: the record was decided before the suspect post left");
    ready_rate = 100;
    wait_records();
    repeat (20) @(negedge clk);
    if (count_events(MDK_EVT_COUNTERS_SUSPECT, row) != 1)
      fail($sformatf("scrub finding meeting: %0d suspect posts",
                     count_events(MDK_EVT_COUNTERS_SUSPECT, row)));
    else if (find_event(MDK_EVT_COUNTERS_SUSPECT, row) != flipped)
      fail("scrub finding meeting: the suspect post differs from the upset row");
    foreach (err_seen[i])
    if (i >= first && err_seen[i].seq == seq)
      fail("scrub finding meeting: the record reported the row it found cleared");
    check_row(row, "scrub finding meeting");
    scrub_period = 0;
    $display("tb_cnt: record of row %0d committed in the cycle after the scrub finding", row);
  endtask

  // a drain that starts while a scrub step is in its stages: the step ends
  // with its finding, the scrub pauses for the drain and resumes after it
  task automatic phase_drain_scrub_meet();
    int row;
    int first;
    int resume_index;
    int paused_steps;
    bit met;
    bit [MDK_CR_W-1:0] flipped;
    hold_rate  = 0;
    ready_rate = 100;
    track_rows = 1'b1;
    for (int c = 0; c < 16; c++) for (int n = 0; n < 2; n++) push_record(c, 1'b0, 48'd0, 1'b0);
    wait_records();
    repeat (20) @(negedge clk);
    got_evt.delete();
    row = 6;
    u_dut.u_rows.flip_bit(row, 33);
    flipped = u_dut.u_rows.peek(row);
    exp_err.push_back('{MDK_ERR_COUNTER, row, 0, -1});
    first = err_seen.size();
    scrub_period = 1;
    do begin
      @(negedge clk);
      #0.2;
    end while (!(u_dut.cnt_scrub_issue && u_dut.cnt_scrub_idx == row));
    csr_cmd_drain <= 1'b1;
    @(negedge clk);
    csr_cmd_drain <= 1'b0;
    #0.2;
    met = cnt_drain_busy && u_dut.cnt_drain_valid_s1 && u_dut.cnt_scrub_s1 &&
        u_dut.cnt_drain_ctx_s1 == row;
    if (!met) fail("drain scrub meeting: the drain did not start with the step in its stages");
    m_rows[row] = '{0, 0, 0, 0, 0, 0};
    paused_steps = 0;
    while (cnt_drain_busy) begin
      @(negedge clk);
      #0.2;
      if (u_dut.cnt_scrub_issue) paused_steps++;
    end
    if (paused_steps != 0) fail($sformatf("drain scrub meeting: %0d scrub steps during the drain",
                                          paused_steps));
    resume_index = -1;
    for (int n = 0; n < 40 && resume_index < 0; n++) begin
      @(negedge clk);
      #0.2;
      if (u_dut.cnt_scrub_issue) resume_index = int'(u_dut.cnt_scrub_idx);
    end
    if (resume_index != row + 1)
      fail($sformatf("drain scrub meeting: scrub resumed at row %0d after the step of row %0d",
                     resume_index, row));
    scrub_period = 0;
    repeat (100) @(negedge clk);
    if (count_events(MDK_EVT_COUNTERS_SUSPECT, row) != 1)
      fail($sformatf("drain scrub meeting: %0d suspect posts of row %0d",
                     count_events(MDK_EVT_COUNTERS_SUSPECT, row), row));
    else if (find_event(MDK_EVT_COUNTERS_SUSPECT, row) != flipped)
      fail("drain scrub meeting: the suspect post differs from the upset row");
    if (seen_at(MDK_ERR_COUNTER, row, first) < 0 ||
        seen_at(MDK_ERR_COUNTER, row, seen_at(MDK_ERR_COUNTER, row, first) + 1) >= 0)
      fail("drain scrub meeting: the row was not reported exactly once");
    for (int i = got_evt.size() - 1; i >= 0; i--)
    if (got_evt[i].kind == MDK_EVT_COUNTERS_SUSPECT) got_evt.delete(i);
    check_drain_posts("drain scrub meeting");
    for (int c = 0; c < 16; c++) check_row(c, "after the drain scrub meeting");
    $display("tb_cnt: drain started with the scrub step of row %0d in its stages", row);
  endtask

  // a clear that takes effect in an update's search cycle (variant 0) or
  // check cycle (variant 1) ends the search as a miss that logs nothing,
  // although an upset search key would be logged by any other search
  task automatic phase_clear_search_meet();
    hold_rate  = 0;
    ready_rate = 100;
    for (int variant = 0; variant < 2; variant++) begin
      int e;
      int seq;
      int first;
      bit met;
      refill(20);
      e = 11 + variant;
      @(negedge clk);
      flip_entry_bit(e, P_FLOP_KEY_PAR + 2);
      wait_records();
      align_phase0();
      seq = next_seq & 16'hffff;
      first = err_seen.size();
      push_record(UNDET, 1'b1, lone_key(), 1'b0);
      // the accept cycle, then the search cycle, then the check cycle
      @(negedge clk);
      if (variant == 1) @(negedge clk);
      csr_cmd_ss_clear <= 1'b1;
      clear_wait = 1'b1;
      clear_age  = 0;
      @(negedge clk);
      csr_cmd_ss_clear <= 1'b0;
      #0.2;
      met = u_dut.u_ss.ss_clear_apply && (variant == 0 ?
          (u_dut.u_ss.ss_loaded && stage_v[1] && stage[1].seq == seq) :
          (u_dut.u_ss.ss_read_s1 && stage_v[2] && stage[2].seq == seq));
      if (!met) fail($sformatf("clear search meeting %0d: the clear did not meet the search",
                               variant));
      // the bench's search at the key load expected the upset's report
      for (int i = exp_err.size() - 1; i >= 0; i--)
      if (exp_err[i].src == MDK_ERR_SPACE_SAVING && exp_err[i].seq == seq) exp_err.delete(i);
      wait_records();
      repeat (20) @(negedge clk);
      foreach (err_seen[i])
      if (i >= first && err_seen[i].src == MDK_ERR_SPACE_SAVING)
        fail($sformatf("clear search meeting %0d: entry %0d reported with sequence %0d", variant,
                       err_seen[i].index, err_seen[i].seq));
      // the record is a miss on the cleared table, in entry 0 with count 1
      if (!m_table[0].valid || m_table[0].count != 16'd1 || m_table[1].valid)
        fail($sformatf("clear search meeting %0d: model after the clear", variant));
      compare_table($sformatf("clear search meeting %0d", variant));
      if (variant == 0)
        $display("tb_cnt: clear took effect in the search cycle of record %0d", seq);
      else $display("tb_cnt: clear took effect in the check cycle of record %0d", seq);
    end
  endtask

  initial begin
    int seed;
    string test_name;
    if ($value$plusargs("seed=%d", seed)) rng_state ^= 64'(seed) * 64'h9e37_79b9_7f4a_7c15;
    for (int n = 0; n < 8; n++) frequent[n] = {rnd(), rnd()};
    for (int n = 0; n < 200; n++) rare[n] = {rnd(), rnd()};
    // rare keys that share one half with a frequent one
    for (int n = 0; n < 8; n++) begin
      rare[100+n] = {frequent[n][47:24], rare[100+n][23:0]};
      rare[120+n] = {rare[120+n][47:24], frequent[n][23:0]};
    end
    // rare keys that share a fold signature with a frequent one
    for (int n = 0; n < 24; n++) rare[140+n] = colliding_key(frequent[n%8], rare[140+n]);
    foreach (m_rows[c]) m_rows[c] = '{0, 0, 0, 0, 0, 0};
    m_clear();
    scrub_period = 0;
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    while (!cnt_sweep_done) @(negedge clk);
    repeat (4) @(negedge clk);
    compare_table("after reset");

    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (test_name == "window_busy") begin
      phase_window_busy();
      if (errors != 0) $fatal(1, "tb_cnt: %0d mismatches", errors);
      $display("TEST PASSED");
      $finish;
    end
    if (test_name == "quar_seq") begin
      phase_quar_seq();
      repeat (50) @(negedge clk);
      if (exp_err.size() != 0) fail($sformatf("%0d expected reports not seen", exp_err.size()));
      if (errors != 0) $fatal(1, "tb_cnt: %0d mismatches", errors);
      $display("TEST PASSED");
      $finish;
    end
    if (test_name inside {"scrub_write_meet", "scrub_find_meet", "drain_scrub_meet",
                          "clear_search_meet", "drain_post_hold"}) begin
      case (test_name)
        "scrub_write_meet": phase_scrub_write_meet();
        "scrub_find_meet": phase_scrub_find_meet();
        "drain_scrub_meet": phase_drain_scrub_meet();
        "drain_post_hold": phase_drain_post_hold();
        default: phase_clear_search_meet();
      endcase
      repeat (50) @(negedge clk);
      if (exp_err.size() != 0) fail($sformatf("%0d expected reports not seen", exp_err.size()));
      if (errors != 0) $fatal(1, "tb_cnt: %0d mismatches", errors);
      $display("TEST PASSED");
      $finish;
    end
    if (test_name == "drain_meet") begin
      phase_drain_meet();
      if (errors != 0) $fatal(1, "tb_cnt: %0d mismatches", errors);
      $display("TEST PASSED");
      $finish;
    end

    phase_drain_post_hold();
    phase_fill();
    phase_collide();
    phase_random(3000);
    phase_parity();
    phase_window_stream();
    phase_scrub_quiet();
    phase_scrub_busy();
    phase_scrub_drain();

    repeat (50) @(negedge clk);
    if (exp_err.size() != 0) begin
      foreach (exp_err[i])
      fail($sformatf(
           "error not reported: source %0d index %0d sequence %0d",
           exp_err[i].src,
           exp_err[i].index,
           exp_err[i].seq
           ));
    end
    $display("tb_cnt: %0d updates (%0d hits, %0d misses), %0d skipped as quarantined, %0d compares",
             n_updates, n_hits, n_misses, n_quar_skips, n_compares);
    $display("tb_cnt: %0d window reads, longest wait %0d edges less held cycles, %0d clears",
             n_win, win_edges_max, n_clear_applied);
    $display("tb_cnt: %0d replaced entries checked, %0d decision pairs 4 cycles apart",
             n_victim_checks, n_spacing_checked);
    $display("tb_cnt: findings at the compare %0d, at the read %0d, at the reload %0d",
             n_flop_findings, n_read_findings, n_reload_findings);
    $display("tb_cnt: %0d cycles with an event offered again after it was not taken",
             n_offer_waits);
    if (n_quar_skips == 0 || n_clear_applied < 4 || n_win < 100 || n_victim_checks == 0 ||
        n_flop_findings == 0 || n_read_findings == 0 || n_reload_findings == 0)
      fail("coverage of the table cases");
    if (errors != 0) $fatal(1, "tb_cnt: %0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
