module mdk_adp_cfg (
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
    adp_slot_next,
    adp_slot_read,
    adp_cfg_len,
    adp_cfg_stop,
    adp_cfg_code,
    adp_cfg_threshold
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"

  localparam integer READS = 2;
  localparam integer RS_TYPE_W = MDK_SEGS * MDK_SEG_TYPE_W;
  localparam integer RS_LEN_W = MDK_SEGS * MDK_SEG_LEN_W;
  localparam integer ADP_BASES_W = MDK_ADP_MAX * MDK_BASE_W;
  localparam integer STOP_W = MDK_POS_W + 2;
  localparam integer PRODUCT_W = MDK_ADP_RATE_W + 1;
  localparam integer PRODUCT_TOP = PRODUCT_W - 1;
  localparam integer COUNT_W = 2;
  localparam integer BASES = 4;
  localparam integer CODE_BITS = 6;
  localparam integer CODE_ANY = 4;
  localparam integer CODE_OUTSIDE = 5;
  localparam integer CODE_W = MDK_ADP_MAX * CODE_BITS;
  localparam integer STEP_W = MDK_ADP_MAX + MDK_ADP_LEN_W;
  localparam [MDK_ADP_LEN_W-1:0] ADP_MAX = MDK_ADP_MAX[MDK_ADP_LEN_W-1:0];
  localparam [MDK_ADP_LEN_W-1:0] MIN_OVERLAP_FLOOR = 1;

  input wire clk;
  input wire rst_n;

  // configuration registers
  input wire [3:0] csr_rs_count;
  input wire [RS_TYPE_W-1:0] csr_rs_type;
  input wire [RS_LEN_W-1:0] csr_rs_len;
  input wire [MDK_ADAPTERS*ADP_BASES_W-1:0] csr_adp_bases;
  input wire [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_len;
  input wire [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_minov;
  input wire [MDK_ADAPTERS*MDK_ADP_RATE_W-1:0] csr_adp_rate;
  input wire [READS-1:0] csr_adp_sel;

  // scoring slot read, ahead and current
  input wire adp_slot_next;
  input wire adp_slot_read;

  // per template read
  output reg [READS*MDK_POS_W-1:0] adp_cfg_len;
  output reg [READS*STOP_W-1:0] adp_cfg_stop;

  // for the scoring slot
  output reg [CODE_W-1:0] adp_cfg_code;
  output wire [MDK_ADP_LEN_W-1:0] adp_cfg_threshold;

  // template lengths
  reg [READS*MDK_POS_W-1:0] adp_template_len;
  reg [COUNT_W-1:0] adp_template_count;
  integer seg;

  // adapter lengths
  reg [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] adp_adapter_len;
  reg [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] adp_min_overlap;
  reg [MDK_ADP_LEN_W-1:0] adp_len_sel;
  reg [MDK_ADP_LEN_W-1:0] adp_min_overlap_sel;
  integer adapter;

  // threshold steps, one read per cycle
  reg adp_step_read;
  wire adp_step_adapter;
  wire [MDK_ADP_RATE_W-1:0] adp_step_rate;
  wire [MDK_ADP_LEN_W-1:0] adp_step_adapter_len;
  reg [(MDK_ADP_MAX+1)*PRODUCT_W-1:0] adp_product;
  reg [MDK_ADP_MAX-1:0] adp_step_next;
  reg [MDK_ADP_LEN_W-1:0] adp_threshold_next;
  wire [READS*STEP_W-1:0] adp_step_q;
  integer pos;

  // slot code
  reg adp_slot_adapter;
  wire [ADP_BASES_W-1:0] adp_slot_bases;
  wire [MDK_ADP_LEN_W-1:0] adp_slot_adapter_len;
  wire [STEP_W-1:0] adp_slot_step;
  integer base;
  integer kind;

  // start limits
  reg [READS*STOP_W-1:0] adp_stop_next;
  reg [STOP_W-1:0] adp_stop_calc;
  reg [MDK_ADP_LEN_W-1:0] adp_adapter_len_read;
  reg [MDK_ADP_LEN_W-1:0] adp_min_overlap_read;
  integer read;

  // template reads in body order
  always @* begin
    adp_template_len   = {READS * MDK_POS_W{1'b0}};
    adp_template_count = {COUNT_W{1'b0}};
    for (seg = 0; seg < MDK_SEGS; seg = seg + 1) begin
      if (seg < csr_rs_count &&
          csr_rs_type[MDK_SEG_TYPE_W*seg+:MDK_SEG_TYPE_W] == MDK_SEG_TEMPLATE &&
          adp_template_count != READS[COUNT_W-1:0]) begin
        adp_template_len[MDK_POS_W*adp_template_count+:MDK_POS_W] =
            csr_rs_len[MDK_SEG_LEN_W*seg+:MDK_SEG_LEN_W];
        adp_template_count = adp_template_count + 1'b1;
      end
    end
  end

  // clamped lengths
  always @* begin
    for (adapter = 0; adapter < MDK_ADAPTERS; adapter = adapter + 1) begin
      adp_len_sel = csr_adp_len[MDK_ADP_LEN_W*adapter+:MDK_ADP_LEN_W];
      adp_min_overlap_sel = csr_adp_minov[MDK_ADP_LEN_W*adapter+:MDK_ADP_LEN_W];
      adp_adapter_len[MDK_ADP_LEN_W*adapter+:MDK_ADP_LEN_W] = (adp_len_sel > ADP_MAX) ? ADP_MAX :
          adp_len_sel;
      adp_min_overlap[MDK_ADP_LEN_W*adapter+:MDK_ADP_LEN_W] =
          (adp_min_overlap_sel < MIN_OVERLAP_FLOOR) ? MIN_OVERLAP_FLOOR : adp_min_overlap_sel;
    end
  end

  // the steps of the two reads are derived on alternate cycles by one
  // circuit. they settle within three cycles of a register write, far inside
  // the delay from setting RUN to the first beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) adp_step_read <= 1'b0;
    else adp_step_read <= !adp_step_read;
  end

  assign adp_step_adapter = csr_adp_sel[adp_step_read];
  assign adp_step_rate = csr_adp_rate[MDK_ADP_RATE_W*adp_step_adapter+:MDK_ADP_RATE_W];
  assign adp_step_adapter_len = adp_adapter_len[MDK_ADP_LEN_W*adp_step_adapter+:MDK_ADP_LEN_W];

  // bit 8 of L * rate mod 512 is the parity of floor(L * rate / 256), and the
  // threshold rises by at most one per base, so its steps are the changes of
  // that bit. odd multiples take one add each and even ones a shift
  always @* begin
    adp_product = {(MDK_ADP_MAX + 1) * PRODUCT_W{1'b0}};
    for (pos = 1; pos <= MDK_ADP_MAX; pos = pos + 1) begin
      if (pos == 1) begin
        adp_product[PRODUCT_W*pos+:PRODUCT_W] = {1'b0, adp_step_rate};
      end else if ((pos & 1) == 0) begin
        adp_product[PRODUCT_W*pos+:PRODUCT_W] = {
          adp_product[PRODUCT_W*(pos>>1)+:PRODUCT_W-1], 1'b0
        };
      end else begin
        adp_product[PRODUCT_W*pos+:PRODUCT_W] =
            adp_product[PRODUCT_W*(pos-1)+:PRODUCT_W] + {1'b0, adp_step_rate};
      end
    end

    adp_threshold_next = {MDK_ADP_LEN_W{1'b0}};
    for (pos = 0; pos < MDK_ADP_MAX; pos = pos + 1) begin
      adp_step_next[pos] = (adp_product[PRODUCT_W*(pos+1)+PRODUCT_TOP] ^
          adp_product[PRODUCT_W*pos+PRODUCT_TOP]) && (pos < adp_step_adapter_len);
      adp_threshold_next = adp_threshold_next + {{MDK_ADP_LEN_W - 1{1'b0}}, adp_step_next[pos]};
    end
  end

  // steps and threshold per read
  genvar step_reg;
  generate
    for (step_reg = 0; step_reg < READS; step_reg = step_reg + 1) begin : g_step
      mdk_greg #(
          .WIDTH(STEP_W),
          .RESET(0)
      ) u_step (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(adp_step_read == step_reg),
          .reg_d ({adp_threshold_next, adp_step_next}),
          .reg_q (adp_step_q[STEP_W*step_reg+:STEP_W])
      );
    end
  endgenerate

  // a read whose adapter is shorter than its minimum overlap gets a start
  // limit of zero, so it never matches
  always @* begin
    for (read = 0; read < READS; read = read + 1) begin
      adp_adapter_len_read = adp_adapter_len[MDK_ADP_LEN_W*csr_adp_sel[read]+:MDK_ADP_LEN_W];
      adp_min_overlap_read = adp_min_overlap[MDK_ADP_LEN_W*csr_adp_sel[read]+:MDK_ADP_LEN_W];
      adp_stop_calc  = {2'b00, adp_template_len[MDK_POS_W*read+:MDK_POS_W]} -
          {{STOP_W - MDK_ADP_LEN_W{1'b0}}, adp_min_overlap_read} + 1'b1;
      if (adp_adapter_len_read < adp_min_overlap_read) adp_stop_calc = {STOP_W{1'b0}};
      adp_stop_next[STOP_W*read+:STOP_W] = adp_stop_calc;
    end
  end

  // the slot's adapter is chosen a cycle ahead, which keeps the adapter
  // select off the scoring path
  always @(posedge clk) begin
    adp_slot_adapter <= csr_adp_sel[adp_slot_next];
  end

  assign adp_slot_bases = csr_adp_bases[ADP_BASES_W*adp_slot_adapter+:ADP_BASES_W];
  assign adp_slot_adapter_len = adp_adapter_len[MDK_ADP_LEN_W*adp_slot_adapter+:MDK_ADP_LEN_W];
  assign adp_slot_step = adp_step_q[STEP_W*adp_slot_read+:STEP_W];
  assign adp_cfg_threshold = adp_slot_step[MDK_ADP_MAX+:MDK_ADP_LEN_W];

  // code of position i: the adapter base one-hot in bits 0 to 3, bit 4 past
  // the adapter's length, where every lane matches, no-calls included, and
  // bit 5 where a lane outside the start's read matches, which is wherever
  // the threshold does not step
  always @* begin
    for (base = 0; base < MDK_ADP_MAX; base = base + 1) begin
      for (kind = 0; kind < BASES; kind = kind + 1) begin
        adp_cfg_code[CODE_BITS*base+kind] =
            adp_slot_bases[MDK_BASE_W*base+:MDK_BASE_W] == kind[MDK_BASE_W-1:0];
      end
      adp_cfg_code[CODE_BITS*base+CODE_ANY] = base >= adp_slot_adapter_len;
      adp_cfg_code[CODE_BITS*base+CODE_OUTSIDE] = !adp_slot_step[base];
    end
  end

  // the derived registers reload on every clock, also during reset, so they
  // need no reset of their own
  always @(posedge clk) begin
    adp_cfg_len  <= adp_template_len;
    adp_cfg_stop <= adp_stop_next;
  end

endmodule
