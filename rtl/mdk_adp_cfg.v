module mdk_adp_cfg (
    clk,
    csr_rs_count,
    csr_rs_type,
    csr_rs_len,
    csr_adp_bases,
    csr_adp_len,
    csr_adp_minov,
    csr_adp_rate,
    csr_adp_sel,
    adp_cfg_len,
    adp_cfg_stop,
    adp_cfg_alen,
    adp_cfg_bases,
    adp_cfg_step,
    adp_cfg_thr
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"

  localparam integer READS = 2;
  localparam integer RS_TYPE_W = MDK_SEGS * MDK_SEG_TYPE_W;
  localparam integer RS_LEN_W = MDK_SEGS * MDK_SEG_LEN_W;
  localparam integer ADP_BASES_W = MDK_ADP_MAX * MDK_BASE_W;
  localparam integer STOP_W = MDK_POS_W + 2;
  localparam integer PROD_W = MDK_ADP_RATE_W + 1;
  localparam integer PROD_TOP = PROD_W - 1;
  localparam integer COUNT_W = 2;
  localparam [MDK_ADP_LEN_W-1:0] ADP_MAX = MDK_ADP_MAX[MDK_ADP_LEN_W-1:0];
  localparam [MDK_ADP_LEN_W-1:0] MINOV_MIN = 1;

  input wire clk;

  // configuration registers
  input wire [3:0] csr_rs_count;
  input wire [RS_TYPE_W-1:0] csr_rs_type;
  input wire [RS_LEN_W-1:0] csr_rs_len;
  input wire [MDK_ADAPTERS*ADP_BASES_W-1:0] csr_adp_bases;
  input wire [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_len;
  input wire [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_minov;
  input wire [MDK_ADAPTERS*MDK_ADP_RATE_W-1:0] csr_adp_rate;
  input wire [READS-1:0] csr_adp_sel;

  // per template read
  output reg [READS*MDK_POS_W-1:0] adp_cfg_len;
  output reg [READS*STOP_W-1:0] adp_cfg_stop;
  output reg [READS*MDK_ADP_LEN_W-1:0] adp_cfg_alen;
  output reg [READS*ADP_BASES_W-1:0] adp_cfg_bases;
  output reg [READS*MDK_ADP_MAX-1:0] adp_cfg_step;
  output reg [READS*MDK_ADP_LEN_W-1:0] adp_cfg_thr;

  // template lengths
  reg [READS*MDK_POS_W-1:0] adp_tmpl_len;
  reg [COUNT_W-1:0] adp_tmpl_count;
  integer seg;

  // threshold steps per adapter
  reg [(MDK_ADP_MAX+1)*PROD_W-1:0] adp_prod[0:MDK_ADAPTERS-1];
  reg [MDK_ADP_MAX-1:0] adp_step_raw[0:MDK_ADAPTERS-1];
  integer adapter;
  integer pos;

  // first stage per read
  reg [READS*MDK_ADP_LEN_W-1:0] adp_alen_next;
  reg [READS*MDK_ADP_LEN_W-1:0] adp_minov_next;
  reg [READS*ADP_BASES_W-1:0] adp_bases_next;
  reg [READS*MDK_ADP_MAX-1:0] adp_step_next;
  reg [READS*MDK_ADP_LEN_W-1:0] adp_minov_c1;
  reg [READS*MDK_ADP_MAX-1:0] adp_step_c1;
  reg [MDK_ADP_LEN_W-1:0] adp_len_sel;
  reg [MDK_ADP_LEN_W-1:0] adp_minov_sel;
  integer read_sel;

  // second stage per read
  reg [READS*STOP_W-1:0] adp_stop_next;
  reg [READS*MDK_ADP_MAX-1:0] adp_mask_next;
  reg [READS*MDK_ADP_LEN_W-1:0] adp_thr_next;
  reg [MDK_ADP_MAX-1:0] adp_step_mask;
  reg [MDK_ADP_LEN_W-1:0] adp_thr_sum;
  reg [STOP_W-1:0] adp_stop_calc;
  reg [MDK_ADP_LEN_W-1:0] adp_alen_read;
  reg [MDK_ADP_LEN_W-1:0] adp_minov_read;
  integer read_thr;
  integer bit_idx;

  // template reads in body order
  always @* begin
    adp_tmpl_len   = {READS * MDK_POS_W{1'b0}};
    adp_tmpl_count = {COUNT_W{1'b0}};
    for (seg = 0; seg < MDK_SEGS; seg = seg + 1) begin
      if (seg < csr_rs_count &&
          csr_rs_type[MDK_SEG_TYPE_W*seg+:MDK_SEG_TYPE_W] == MDK_SEG_TEMPLATE &&
          adp_tmpl_count != READS[COUNT_W-1:0]) begin
        adp_tmpl_len[MDK_POS_W*adp_tmpl_count+:MDK_POS_W] =
            csr_rs_len[MDK_SEG_LEN_W*seg+:MDK_SEG_LEN_W];
        adp_tmpl_count = adp_tmpl_count + 1'b1;
      end
    end
  end

  // Bit 8 of L * rate mod 512 is the parity of floor(L * rate / 256), and the
  // threshold rises by at most one per base, so its steps are the changes of
  // that bit. Odd multiples take one add each and even ones a shift.
  always @* begin
    for (adapter = 0; adapter < MDK_ADAPTERS; adapter = adapter + 1) begin
      adp_prod[adapter] = {(MDK_ADP_MAX + 1) * PROD_W{1'b0}};
      for (pos = 1; pos <= MDK_ADP_MAX; pos = pos + 1) begin
        if (pos == 1) begin
          adp_prod[adapter][PROD_W*pos+:PROD_W] = {
            1'b0, csr_adp_rate[MDK_ADP_RATE_W*adapter+:MDK_ADP_RATE_W]
          };
        end else if ((pos & 1) == 0) begin
          adp_prod[adapter][PROD_W*pos+:PROD_W] = {
            adp_prod[adapter][PROD_W*(pos>>1)+:PROD_W-1], 1'b0
          };
        end else begin
          adp_prod[adapter][PROD_W*pos+:PROD_W] = adp_prod[adapter][PROD_W*(pos-1)+:PROD_W] +
              {1'b0, csr_adp_rate[MDK_ADP_RATE_W*adapter+:MDK_ADP_RATE_W]};
        end
      end
      for (pos = 0; pos < MDK_ADP_MAX; pos = pos + 1) begin
        adp_step_raw[adapter][pos] = adp_prod[adapter][PROD_W*(pos+1)+PROD_TOP] ^
            adp_prod[adapter][PROD_W*pos+PROD_TOP];
      end
    end
  end

  // adapter of each read_sel
  always @* begin
    for (read_sel = 0; read_sel < READS; read_sel = read_sel + 1) begin
      adp_len_sel = csr_adp_len[MDK_ADP_LEN_W*csr_adp_sel[read_sel]+:MDK_ADP_LEN_W];
      adp_minov_sel = csr_adp_minov[MDK_ADP_LEN_W*csr_adp_sel[read_sel]+:MDK_ADP_LEN_W];
      adp_alen_next[MDK_ADP_LEN_W*read_sel+:MDK_ADP_LEN_W] =
          (adp_len_sel > ADP_MAX) ? ADP_MAX : adp_len_sel;
      adp_minov_next[MDK_ADP_LEN_W*read_sel+:MDK_ADP_LEN_W] =
          (adp_minov_sel < MINOV_MIN) ? MINOV_MIN : adp_minov_sel;
      adp_bases_next[ADP_BASES_W*read_sel+:ADP_BASES_W] =
          csr_adp_bases[ADP_BASES_W*csr_adp_sel[read_sel]+:ADP_BASES_W];
      adp_step_next[MDK_ADP_MAX*read_sel+:MDK_ADP_MAX] = adp_step_raw[csr_adp_sel[read_sel]];
    end
  end

  // The derived registers reload on every clock, also during reset, so they
  // need no reset of their own.
  always @(posedge clk) begin
    adp_cfg_len   <= adp_tmpl_len;
    adp_cfg_alen  <= adp_alen_next;
    adp_cfg_bases <= adp_bases_next;
    adp_minov_c1  <= adp_minov_next;
    adp_step_c1   <= adp_step_next;
  end

  // A read_thr whose adapter is shorter than its minimum overlap gets a start
  // limit of zero, so it never matches.
  always @* begin
    for (read_thr = 0; read_thr < READS; read_thr = read_thr + 1) begin
      adp_alen_read  = adp_cfg_alen[MDK_ADP_LEN_W*read_thr+:MDK_ADP_LEN_W];
      adp_minov_read = adp_minov_c1[MDK_ADP_LEN_W*read_thr+:MDK_ADP_LEN_W];
      for (bit_idx = 0; bit_idx < MDK_ADP_MAX; bit_idx = bit_idx + 1) begin
        adp_step_mask[bit_idx] = adp_step_c1[MDK_ADP_MAX*read_thr+bit_idx] && (bit_idx < adp_alen_read);
      end
      adp_thr_sum = {MDK_ADP_LEN_W{1'b0}};
      for (bit_idx = 0; bit_idx < MDK_ADP_MAX; bit_idx = bit_idx + 1) begin
        adp_thr_sum = adp_thr_sum + {{MDK_ADP_LEN_W - 1{1'b0}}, adp_step_mask[bit_idx]};
      end
      adp_stop_calc = {2'b00, adp_cfg_len[MDK_POS_W*read_thr+:MDK_POS_W]} -
          {{STOP_W - MDK_ADP_LEN_W{1'b0}}, adp_minov_read} + 1'b1;
      if (adp_alen_read < adp_minov_read) adp_stop_calc = {STOP_W{1'b0}};
      adp_stop_next[STOP_W*read_thr+:STOP_W] = adp_stop_calc;
      adp_mask_next[MDK_ADP_MAX*read_thr+:MDK_ADP_MAX] = adp_step_mask;
      adp_thr_next[MDK_ADP_LEN_W*read_thr+:MDK_ADP_LEN_W] = adp_thr_sum;
    end
  end

  always @(posedge clk) begin
    adp_cfg_stop <= adp_stop_next;
    adp_cfg_step <= adp_mask_next;
    adp_cfg_thr  <= adp_thr_next;
  end

endmodule
