`timescale 1ns / 1ps

module tb_mdk_csr;

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"

  localparam integer TBL_DATA_W = MDK_TBL_WORDS * 32;
  localparam integer SOURCES = 10;
  localparam integer WATCHDOG = 2000000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // identification and build words
  localparam logic [31:0] ID_WORD = {"MDK", 4'd1, 4'd0};
`ifdef MDK_REDUCED
  localparam integer BUILD_SAMPLES = 256;
  localparam integer BUILD_BUCKETS = 64;
  localparam integer BUILD_STORE_BYTES = 2048;
`else
  localparam integer BUILD_SAMPLES = 4096;
  localparam integer BUILD_BUCKETS = 1024;
  localparam integer BUILD_STORE_BYTES = 8192;
`endif
  localparam logic [31:0] BUILD_WORD = {
    8'($clog2(BUILD_STORE_BYTES / 32)), 8'($clog2(BUILD_BUCKETS)), 16'(BUILD_SAMPLES / 16)
  };
  localparam integer ERRLOG_ENTRIES = 16;

  // clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b1;
  always #1.3 clk = ~clk;

  // register port
  reg s_axil_awvalid;
  wire s_axil_awready;
  reg [15:0] s_axil_awaddr;
  reg s_axil_wvalid;
  wire s_axil_wready;
  reg [31:0] s_axil_wdata;
  reg [3:0] s_axil_wstrb;
  wire s_axil_bvalid;
  reg s_axil_bready;
  wire [1:0] s_axil_bresp;
  reg s_axil_arvalid;
  wire s_axil_arready;
  reg [15:0] s_axil_araddr;
  wire s_axil_rvalid;
  reg s_axil_rready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;

  // configuration outputs
  wire csr_run;
  wire csr_sweeps_done;
  wire [3:0] csr_rs_count;
  wire [MDK_SEGS*MDK_SEG_TYPE_W-1:0] csr_rs_type;
  wire [MDK_SEGS*MDK_SEG_LEN_W-1:0] csr_rs_len;
  wire [MDK_POS_W-1:0] csr_rs_bases;
  wire [MDK_PROFILES*MDK_K_W-1:0] csr_prof_k;
  wire [MDK_PROFILES*MDK_QUAL_W-1:0] csr_prof_qmean;
  wire [MDK_PROFILES*MDK_NOCALL_W-1:0] csr_prof_nocall;
  wire [MDK_PROFILES*MDK_POS_W-1:0] csr_prof_minlen;
  wire [MDK_PROFILES-1:0] csr_prof_mask;
  wire [MDK_PROFILES*MDK_ACTION_W-1:0] csr_prof_action;
  wire [MDK_PROFILE_W-1:0] csr_undet_profile;
  wire [MDK_ADAPTERS*MDK_ADP_MAX*MDK_BASE_W-1:0] csr_adp_bases;
  wire [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_len;
  wire [MDK_ADAPTERS*MDK_ADP_LEN_W-1:0] csr_adp_minov;
  wire [MDK_ADAPTERS*MDK_ADP_RATE_W-1:0] csr_adp_rate;
  wire [1:0] csr_adp_sel;
  wire [MDK_CHUNK_SIZE_W-1:0] csr_chunk_size;
  wire [MDK_ADDR_W-1:0] csr_cpl_base;
  wire [MDK_RING_LOG2_W-1:0] csr_cpl_log2;
  wire [MDK_RING_IDX_W-1:0] csr_cpl_cons;
  wire [MDK_ADDR_W-1:0] csr_evt_base;
  wire [MDK_RING_LOG2_W-1:0] csr_evt_log2;
  wire [MDK_RING_IDX_W-1:0] csr_evt_cons;
  wire csr_cpl_restart;
  wire csr_evt_restart;
  wire [MDK_ADDR_W-1:0] csr_free_base;
  wire [MDK_RING_LOG2_W-1:0] csr_free_log2;
  wire [MDK_RING_IDX_W-1:0] csr_free_prod;
  wire csr_cmd_drain;
  wire csr_cmd_flush;
  wire csr_cmd_resume;
  wire csr_cmd_ss_clear;
  wire [MDK_IRQ_W-1:0] csr_irq_enable;
  wire [MDK_IRQ_W-1:0] csr_irq_clear;
  wire [15:0] csr_irq_count;
  wire [15:0] csr_irq_timeout;
  wire csr_errlog_pending;
  wire csr_scrub_tick;

  // table window
  wire csr_tbl_req;
  wire csr_tbl_we;
  wire [MDK_TBL_SEL_W-1:0] csr_tbl_sel;
  wire [MDK_BC_BKT_W-1:0] csr_tbl_index;
  wire [TBL_DATA_W-1:0] csr_tbl_wdata;
  reg bcm_tbl_ack;
  reg [TBL_DATA_W-1:0] bcm_tbl_rdata;
  reg bcm_tbl_perr;
  reg pair_tbl_ack;
  reg [TBL_DATA_W-1:0] pair_tbl_rdata;
  reg pair_tbl_perr;
  reg cnt_tbl_ack;
  reg [TBL_DATA_W-1:0] cnt_tbl_rdata;
  reg cnt_tbl_perr;

  // unit status driven by the bench
  reg [3:0] sweep_done;
  reg [8:0] unit_idle;
  reg ctx_quiet;
  reg ctx_evt_valid;
  reg axw_idle;
  reg rng_idle;
  reg ctx_flush_busy;
  reg ctx_pf_stopped;
  reg cnt_drain_busy;
  reg axw_stopped;
  reg [MDK_ADDR_W-1:0] axw_werr_addr;
  reg [15:0] ctx_free_cons;
  reg [15:0] rng_cpl_prod;
  reg [15:0] rng_evt_prod;
  reg [MDK_IRQ_W-1:0] rng_irq_status;
  reg [4:0] rec_pulse;

  // error reports
  reg [SOURCES-1:0] err_valid;
  reg [SOURCES*MDK_ERR_SRC_W-1:0] err_src;
  reg [SOURCES*16-1:0] err_index;
  reg [SOURCES*16-1:0] err_seq;
  reg [2:0] err_dropped;
  reg [2:0] err_axw_lost;

  mdk_csr dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .csr_run            (csr_run),
      .csr_sweeps_done    (csr_sweeps_done),
      .csr_rs_count       (csr_rs_count),
      .csr_rs_type        (csr_rs_type),
      .csr_rs_len         (csr_rs_len),
      .csr_rs_bases       (csr_rs_bases),
      .csr_prof_k         (csr_prof_k),
      .csr_prof_qmean     (csr_prof_qmean),
      .csr_prof_nocall    (csr_prof_nocall),
      .csr_prof_minlen    (csr_prof_minlen),
      .csr_prof_mask      (csr_prof_mask),
      .csr_prof_action    (csr_prof_action),
      .csr_undet_profile  (csr_undet_profile),
      .csr_adp_bases      (csr_adp_bases),
      .csr_adp_len        (csr_adp_len),
      .csr_adp_minov      (csr_adp_minov),
      .csr_adp_rate       (csr_adp_rate),
      .csr_adp_sel        (csr_adp_sel),
      .csr_chunk_size     (csr_chunk_size),
      .csr_cpl_base       (csr_cpl_base),
      .csr_cpl_log2       (csr_cpl_log2),
      .csr_cpl_cons       (csr_cpl_cons),
      .csr_cpl_restart    (csr_cpl_restart),
      .csr_evt_base       (csr_evt_base),
      .csr_evt_log2       (csr_evt_log2),
      .csr_evt_cons       (csr_evt_cons),
      .csr_evt_restart    (csr_evt_restart),
      .csr_free_base      (csr_free_base),
      .csr_free_log2      (csr_free_log2),
      .csr_free_prod      (csr_free_prod),
      .csr_cmd_drain      (csr_cmd_drain),
      .csr_cmd_flush      (csr_cmd_flush),
      .csr_cmd_resume     (csr_cmd_resume),
      .csr_cmd_ss_clear   (csr_cmd_ss_clear),
      .csr_irq_enable     (csr_irq_enable),
      .csr_irq_clear      (csr_irq_clear),
      .csr_irq_count      (csr_irq_count),
      .csr_irq_timeout    (csr_irq_timeout),
      .csr_scrub_tick     (csr_scrub_tick),
      .csr_errlog_pending (csr_errlog_pending),
      .csr_tbl_req        (csr_tbl_req),
      .csr_tbl_we         (csr_tbl_we),
      .csr_tbl_sel        (csr_tbl_sel),
      .csr_tbl_index      (csr_tbl_index),
      .csr_tbl_wdata      (csr_tbl_wdata),
      .bcm_tbl_ack        (bcm_tbl_ack),
      .bcm_tbl_rdata      (bcm_tbl_rdata),
      .bcm_tbl_perr       (bcm_tbl_perr),
      .pair_tbl_ack       (pair_tbl_ack),
      .pair_tbl_rdata     (pair_tbl_rdata),
      .pair_tbl_perr      (pair_tbl_perr),
      .cnt_tbl_ack        (cnt_tbl_ack),
      .cnt_tbl_rdata      (cnt_tbl_rdata),
      .cnt_tbl_perr       (cnt_tbl_perr),
      .bcm_sweep_done     (sweep_done[0]),
      .pair_sweep_done    (sweep_done[1]),
      .ctx_sweep_done     (sweep_done[2]),
      .cnt_sweep_done     (sweep_done[3]),
      .ing_idle           (unit_idle[0]),
      .rbuf_idle          (unit_idle[1]),
      .prs_idle           (unit_idle[2]),
      .adp_idle           (unit_idle[3]),
      .bcm_idle           (unit_idle[4]),
      .pair_idle          (unit_idle[5]),
      .act_idle           (unit_idle[6]),
      .ctx_idle           (unit_idle[7]),
      .cnt_idle           (unit_idle[8]),
      .ctx_quiet          (ctx_quiet),
      .ctx_evt_valid      (ctx_evt_valid),
      .axw_idle           (axw_idle),
      .rng_idle           (rng_idle),
      .ctx_flush_busy     (ctx_flush_busy),
      .ctx_pf_stopped     (ctx_pf_stopped),
      .cnt_drain_busy     (cnt_drain_busy),
      .axw_stopped        (axw_stopped),
      .axw_werr_addr      (axw_werr_addr),
      .ctx_free_cons      (ctx_free_cons),
      .rng_cpl_prod       (rng_cpl_prod),
      .rng_evt_prod       (rng_evt_prod),
      .rng_irq_status     (rng_irq_status),
      .ing_rec_in         (rec_pulse[0]),
      .ing_rec_malformed  (rec_pulse[1]),
      .ctx_rec_delivered  (rec_pulse[2]),
      .ctx_rec_dropped    (rec_pulse[3]),
      .ctx_rec_quarantined(rec_pulse[4]),
      .rbuf_err_valid     (err_valid[0]),
      .rbuf_err_src       (err_src[0+:MDK_ERR_SRC_W]),
      .rbuf_err_index     (err_index[0+:16]),
      .rbuf_err_seq       (err_seq[0+:16]),
      .prs_err_valid      (err_valid[1]),
      .prs_err_src        (err_src[5+:MDK_ERR_SRC_W]),
      .prs_err_index      (err_index[16+:16]),
      .prs_err_seq        (err_seq[16+:16]),
      .adp_err_valid      (err_valid[2]),
      .adp_err_src        (err_src[10+:MDK_ERR_SRC_W]),
      .adp_err_index      (err_index[32+:16]),
      .adp_err_seq        (err_seq[32+:16]),
      .bcm_err_valid      (err_valid[3]),
      .bcm_err_src        (err_src[15+:MDK_ERR_SRC_W]),
      .bcm_err_index      (err_index[48+:16]),
      .bcm_err_seq        (err_seq[48+:16]),
      .bcm_err_dropped    (err_dropped),
      .pair_err_valid     (err_valid[4]),
      .pair_err_src       (err_src[20+:MDK_ERR_SRC_W]),
      .pair_err_index     (err_index[64+:16]),
      .pair_err_seq       (err_seq[64+:16]),
      .act_err_valid      (err_valid[5]),
      .act_err_src        (err_src[25+:MDK_ERR_SRC_W]),
      .act_err_index      (err_index[80+:16]),
      .act_err_seq        (err_seq[80+:16]),
      .ctx_err_valid      (err_valid[6]),
      .ctx_err_src        (err_src[30+:MDK_ERR_SRC_W]),
      .ctx_err_index      (err_index[96+:16]),
      .ctx_err_seq        (err_seq[96+:16]),
      .cnt_err_valid      (err_valid[7]),
      .cnt_err_src        (err_src[35+:MDK_ERR_SRC_W]),
      .cnt_err_index      (err_index[112+:16]),
      .cnt_err_seq        (err_seq[112+:16]),
      .axw_err_valid      (err_valid[8]),
      .axw_err_src        (err_src[40+:MDK_ERR_SRC_W]),
      .axw_err_index      (err_index[128+:16]),
      .axw_err_seq        (err_seq[128+:16]),
      .axw_err_lost       (err_axw_lost),
      .rng_err_valid      (err_valid[9]),
      .rng_err_src        (err_src[45+:MDK_ERR_SRC_W]),
      .rng_err_index      (err_index[144+:16]),
      .rng_err_seq        (err_seq[144+:16])
  );

  int cycle = 0;
  int checks = 0;
  int writes_done = 0;
  int reads_done = 0;
  int refusals = 0;
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  // handshakes seen at the clock edge
  reg aw_fire;
  reg w_fire;
  reg b_fire;
  reg ar_fire;
  reg r_fire;
  reg [1:0] b_resp_q;
  reg [31:0] r_data_q;
  reg [1:0] r_resp_q;
  always @(posedge clk) begin
    aw_fire <= s_axil_awvalid && s_axil_awready;
    w_fire  <= s_axil_wvalid && s_axil_wready;
    b_fire  <= s_axil_bvalid && s_axil_bready;
    ar_fire <= s_axil_arvalid && s_axil_arready;
    r_fire  <= s_axil_rvalid && s_axil_rready;
    if (s_axil_bvalid && s_axil_bready) b_resp_q <= s_axil_bresp;
    if (s_axil_rvalid && s_axil_rready) begin
      r_data_q <= s_axil_rdata;
      r_resp_q <= s_axil_rresp;
    end
  end

  // register model, written from the register table

  bit [31:0] mreg[bit [15:0]];
  bit m_sweeps;
  bit m_run;
  bit m_units_idle;
  bit m_quiet_units;
  bit m_tbl_busy;
  bit m_tbl_perr;
  bit [31:0] m_counter[5];
  int m_restarts[2];
  bit m_prod_restarted[2];
  int m_cmd_pulses[4];
  int m_irq_clears[MDK_IRQ_W];
  bit [TBL_DATA_W-1:0] tbl_mem[6][1024];

  function automatic bit m_idle();
    return m_sweeps && !m_run && m_units_idle;
  endfunction

  function automatic bit m_quiet();
    return m_idle() && m_quiet_units;
  endfunction

  // 0 unmapped, 1 read-write, 2 read-only, 3 write-only, 4 read and write-1 pulse
  typedef struct {
    int kind;
    bit [31:0] mask;
    int access;  // 0 any, 1 sweeps, 2 idle, 3 quiescent
  } reg_info_t;

  function automatic reg_info_t reg_info(bit [15:0] addr);
    reg_info_t info;
    int ring;
    int word;
    info.kind   = 0;
    info.mask   = 0;
    info.access = 0;
    if (addr[1:0] != 0) return info;
    if (addr >= 16'h044 && addr < 16'h064) begin
      info = '{1, 32'h0000_33ff, 2};
      return info;
    end
    if (addr >= 16'h080 && addr < 16'h100) begin
      if (addr[2] == 0) info = '{1, 32'h007f_3f7f, 2};
      else info = '{1, 32'h0301_03ff, 2};
      return info;
    end
    if (addr >= 16'h100 && addr < 16'h120) begin
      word = (addr >> 2) & 3;
      case (word)
        0: info = '{1, 32'hffff_ffff, 2};
        1: info = '{1, 32'h0000_ffff, 2};
        2: info = '{1, 32'h00ff_1f1f, 2};
        default: info.kind = 0;
      endcase
      return info;
    end
    if (addr >= 16'h140 && addr < 16'h1a0) begin
      ring = (addr - 16'h140) >> 5;
      word = ((addr - 16'h140) >> 2) & 7;
      case (word)
        0: info = '{1, (ring == 2) ? 32'hffff_fff8 : 32'hffff_fff0, 3};
        1: info = '{1, 32'h0000_ffff, 3};
        2: info = '{1, 32'h0000_000f, 3};
        3: info = (ring == 2) ? '{1, 32'h0000_ffff, 0} : '{2, 32'h0, 0};
        4: info = (ring == 2) ? '{2, 32'h0, 0} : '{1, 32'h0000_ffff, 0};
        default: info.kind = 0;
      endcase
      return info;
    end
    if (addr >= 16'h220 && addr < 16'h240) begin
      info = '{1, 32'hffff_ffff, 0};
      return info;
    end
    case (addr)
      16'h000, 16'h004, 16'h00c, 16'h1a0, 16'h1a4, 16'h1a8, 16'h1ac, 16'h1b0, 16'h1c0, 16'h1c4,
          16'h1c8, 16'h1d0, 16'h1d4, 16'h20c:
      info = '{2, 32'h0, 0};
      16'h008: info = '{1, 32'h1, 1};
      16'h010: info = '{3, 32'hf, 1};
      16'h014: info = '{1, 32'h3, 3};
      16'h018: info = '{1, 32'hf, 2};
      16'h01c: info = '{1, 32'h3, 2};
      16'h020: info = '{4, 32'h3f, 0};
      16'h024: info = '{1, 32'h3f, 0};
      16'h028, 16'h02c: info = '{1, 32'hffff, 0};
      16'h030: info = '{1, 32'hffff_0001, 0};
      16'h040: info = '{1, 32'hf, 2};
      16'h1cc: info = '{3, 32'h0, 0};
      16'h200: info = '{1, 32'h7, 0};
      16'h204: info = '{1, 32'h3ff, 0};
      16'h208: info = '{3, 32'h3, 1};
      default: info.kind = 0;
    endcase
    return info;
  endfunction

  // value refused by range
  function automatic bit value_bad(bit [15:0] addr, bit [31:0] data);
    if (addr == 16'h040) return data[3:0] > 8;
    if (addr == 16'h014) return data[1:0] == 3;
    if (addr >= 16'h080 && addr < 16'h100)
      return (addr[2] == 0) ? (data[6:0] > 64) : (data[25:24] == 3);
    if (addr >= 16'h100 && addr < 16'h120 && ((addr >> 2) & 3) == 2) return data[4:0] > 24;
    if (addr >= 16'h140 && addr < 16'h1a0 && (((addr - 16'h140) >> 2) & 7) == 2)
      return data[3:0] == 0;
    if (addr == 16'h010) return data[1] && !m_idle();
    return 1'b0;
  endfunction

  function automatic int tbl_limit(int sel);
    if (sel <= 4) return BUILD_BUCKETS;
    if (sel == 5) return 64;
    return 0;
  endfunction

  // expected response of a write, and its effect on the model
  function automatic bit [1:0] model_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb,
                                           output bit tbl_start);
    reg_info_t info;
    bit refuse;
    tbl_start = 1'b0;
    info = reg_info(addr);
    if (strb == 0) return OKAY;
    if (info.kind == 0 || info.kind == 2) return SLVERR;
    case (info.access)
      1: refuse = !m_sweeps;
      2: refuse = !m_idle();
      3: refuse = !m_quiet();
      default: refuse = 1'b0;
    endcase
    refuse |= value_bad(addr, data);
    if ((addr == 16'h200 || addr == 16'h204 || (addr >= 16'h220 && addr < 16'h240)) && m_tbl_busy)
      refuse = 1'b1;
    if (addr == 16'h208) begin
      if (m_tbl_busy || (data != 1 && data != 2)) refuse = 1'b1;
      if (mreg[16'h200] > 5 || mreg[16'h204] >= tbl_limit(mreg[16'h200])) refuse = 1'b1;
      if (data == 2 && (!m_idle() || mreg[16'h200] == 5)) refuse = 1'b1;
    end
    if (refuse) return SLVERR;

    // a taken set-up write of the completion or event ring sets both of its
    // indices to 0
    if (addr >= 16'h140 && addr < 16'h180 && (((addr - 16'h140) >> 2) & 7) <= 2) begin
      mreg[16'h150+(addr&16'h20)] = 32'h0;
      m_restarts[(addr-16'h140)>>5]++;
      m_prod_restarted[(addr-16'h140)>>5] = 1'b1;
    end
    case (addr)
      16'h008: m_run = data[0];
      16'h010: for (int b = 0; b < 4; b++) if (data[b]) m_cmd_pulses[b]++;
      16'h020: for (int b = 0; b < MDK_IRQ_W; b++) if (data[b]) m_irq_clears[b]++;
      16'h1cc: if (log_q.size() != 0) void'(log_q.pop_front());
      16'h208: tbl_start = 1'b1;
      default: if (info.kind == 1) mreg[addr] = data & info.mask;
    endcase
    return OKAY;
  endfunction

  // expected read data
  function automatic bit [31:0] model_read(bit [15:0] addr, output bit [1:0] resp);
    reg_info_t info;
    int ring;
    int word;
    info = reg_info(addr);
    resp = (info.kind == 0) ? SLVERR : OKAY;
    if (info.kind == 0 || info.kind == 3) return 32'h0;
    case (addr)
      16'h000: return ID_WORD;
      16'h004: return BUILD_WORD;
      16'h008: return {31'b0, m_run};
      16'h00c:
      return {
        24'b0,
        m_tbl_busy,
        ctx_flush_busy,
        cnt_drain_busy,
        ctx_pf_stopped,
        axw_stopped,
        m_quiet(),
        m_idle(),
        m_sweeps
      };
      16'h020: return {26'b0, rng_irq_status};
      16'h1a0, 16'h1a4, 16'h1a8, 16'h1ac, 16'h1b0: return m_counter[(addr-16'h1a0)>>2];
      16'h1c0: return {m_overflow, 11'b0, 5'(log_q.size())};
      16'h1c4: return (log_q.size() == 0) ? 0 : {log_q[0].index, 11'b0, log_q[0].src};
      16'h1c8: return (log_q.size() == 0) ? 0 : {16'b0, log_q[0].seq};
      16'h1d0: return axw_werr_addr[31:0];
      16'h1d4: return {16'b0, axw_werr_addr[47:32]};
      16'h20c: return {30'b0, m_tbl_perr, m_tbl_busy};
      default: ;
    endcase
    if (addr >= 16'h140 && addr < 16'h1a0) begin
      ring = (addr - 16'h140) >> 5;
      word = ((addr - 16'h140) >> 2) & 7;
      if (word == 3 && ring != 2 && m_prod_restarted[ring]) return 32'h0;
      if (word == 3 && ring != 2) return {16'b0, (ring == 0) ? rng_cpl_prod : rng_evt_prod};
      if (word == 4 && ring == 2) return {16'b0, ctx_free_cons};
    end
    return mreg.exists(addr) ? mreg[addr] : 32'h0;
  endfunction

  // error log model: per-unit staging, oldest first into 16 entries

  typedef struct {
    bit [MDK_ERR_SRC_W-1:0] src;
    bit [15:0] index;
    bit [15:0] seq;
    int unit;
  } entry_t;

  entry_t log_q[$];
  entry_t stage_q[$];
  bit [15:0] m_overflow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_q.delete();
      stage_q.delete();
      m_overflow = 0;
    end else begin
      int drained_unit;
      bit busy_unit;
      entry_t e;
      drained_unit = -1;
      if (stage_q.size() != 0 && log_q.size() < ERRLOG_ENTRIES) begin
        e = stage_q.pop_front();
        drained_unit = e.unit;
        log_q.push_back(e);
      end
      for (int u = 0; u < SOURCES; u++) begin
        if (!err_valid[u]) continue;
        busy_unit = 1'b0;
        foreach (stage_q[k]) if (stage_q[k].unit == u) busy_unit = 1'b1;
        if (busy_unit || log_q.size() + stage_q.size() >= ERRLOG_ENTRIES) begin
          if (m_overflow != 16'hffff) m_overflow++;
        end else begin
          e.src   = err_src[MDK_ERR_SRC_W*u+:MDK_ERR_SRC_W];
          e.index = err_index[16*u+:16];
          e.seq   = err_seq[16*u+:16];
          e.unit  = u;
          stage_q.push_back(e);
        end
      end
      // reports dropped inside the barcode match unit and the manager
      for (int d = 0; d < int'(err_dropped) + int'(err_axw_lost); d++)
        if (m_overflow != 16'hffff) m_overflow++;
    end
  end

  // counters and pulses seen at the outputs
  int seen_cmd[4];
  int seen_irq[MDK_IRQ_W];
  int seen_restart[2];

  // the ring unit clears its producer index at the end of a restart cycle
  always @(posedge clk) begin
    if (rst_n) begin
      if (csr_cpl_restart) begin
        seen_restart[0]++;
        rng_cpl_prod <= '0;
      end
      if (csr_evt_restart) begin
        seen_restart[1]++;
        rng_evt_prod <= '0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (csr_cmd_drain) seen_cmd[0]++;
      if (csr_cmd_flush) seen_cmd[1]++;
      if (csr_cmd_resume) seen_cmd[2]++;
      if (csr_cmd_ss_clear) seen_cmd[3]++;
      for (int b = 0; b < MDK_IRQ_W; b++) if (csr_irq_clear[b]) seen_irq[b]++;
      for (int c = 0; c < 5; c++) if (rec_pulse[c]) m_counter[c]++;
    end
  end

  // table responder for the barcode and pair tables

  int resp_delay_max = 12;
  int tbl_requests = 0;
  bit tbl_expect = 1'b0;

  `include "mdk_tb_random.svh"

  mdk_tb_random main_random = new("main");
  mdk_tb_random responder_random = new("responder");
  mdk_tb_random address_random = new("write address");
  mdk_tb_random data_random = new("write data");

  bit tbl_hold = 1'b0;

  // the request is sampled at the clock edge, the acknowledge is driven for
  // one cycle after a random delay
  task automatic table_responder();
    int sel;
    int index;
    bit we;
    bit [TBL_DATA_W-1:0] wdata;
    bit perr;
    bit aborted;
    forever begin
      @(posedge clk);
      if (!rst_n || !csr_tbl_req) continue;
      if (!tbl_expect) $fatal(1, "table request that the bench did not start");
      sel = csr_tbl_sel;
      index = csr_tbl_index;
      we = csr_tbl_we;
      wdata = csr_tbl_wdata;
      if (sel > 5 || sel != mreg[16'h200] || index != mreg[16'h204])
        $fatal(
            1,
            "table request sel %0d index %0d, expected %0d %0d",
            sel,
            index,
            mreg[16'h200],
            mreg[16'h204]
        );
      if (we && wdata != tbl_expected_wdata()) $fatal(1, "table write data differs from TBL_DATA");
      aborted = 1'b0;
      @(negedge clk);
      if (csr_tbl_req) $fatal(1, "table request longer than one cycle");
      for (int d = responder_random.range(0, resp_delay_max); d > 0 || tbl_hold; d--) begin
        @(negedge clk);
        if (!rst_n) begin
          aborted = 1'b1;
          break;
        end
        if (csr_tbl_sel != sel || csr_tbl_index != index || csr_tbl_we != we ||
            csr_tbl_wdata != wdata)
          $fatal(1, "table request changed before its acknowledge");
      end
      if (aborted) continue;
      perr = (responder_random.range(0, 3) == 0);
      if (we) tbl_mem[sel][index] = wdata;
      if (sel == 5) begin
        cnt_tbl_ack   <= 1'b1;
        cnt_tbl_rdata <= tbl_mem[sel][index];
        cnt_tbl_perr  <= perr;
      end else if (sel == 4) begin
        pair_tbl_ack   <= 1'b1;
        pair_tbl_rdata <= tbl_mem[sel][index];
        pair_tbl_perr  <= perr;
      end else begin
        bcm_tbl_ack   <= 1'b1;
        bcm_tbl_rdata <= tbl_mem[sel][index];
        bcm_tbl_perr  <= perr;
      end
      if (!we) begin
        for (int w = 0; w < MDK_TBL_WORDS; w++) mreg[16'h220+4*w] = tbl_mem[sel][index][32*w+:32];
        m_tbl_perr = perr;
      end
      tbl_requests++;
      @(negedge clk);
      bcm_tbl_ack <= 1'b0;
      pair_tbl_ack <= 1'b0;
      cnt_tbl_ack <= 1'b0;
      bcm_tbl_rdata <= {TBL_DATA_W{1'bx}};
      cnt_tbl_rdata <= {TBL_DATA_W{1'bx}};
      pair_tbl_rdata <= {TBL_DATA_W{1'bx}};
      m_tbl_busy = 1'b0;
      tbl_expect = 1'b0;
    end
  endtask

  function automatic bit [TBL_DATA_W-1:0] tbl_expected_wdata();
    bit [TBL_DATA_W-1:0] data;
    for (int w = 0; w < MDK_TBL_WORDS; w++) data[32*w+:32] = mreg[16'h220+4*w];
    return data;
  endfunction

  // register driver

  bit ready_random = 1'b1;

  // AW and W each presented after its own delay, and each valid dropped on
  // its handshake. returns once both are taken
  task automatic write_request(bit [15:0] addr, bit [31:0] data, bit [3:0] strb,
                               int address_delay = 0, int data_delay = 0);
    fork
      begin
        repeat (address_delay) @(negedge clk);
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr  <= addr;
        do @(negedge clk); while (!aw_fire);
        s_axil_awvalid <= 1'b0;
        s_axil_awaddr  <= 16'hxxxx;
      end
      begin
        repeat (data_delay) @(negedge clk);
        s_axil_wvalid <= 1'b1;
        s_axil_wdata  <= data;
        s_axil_wstrb  <= strb;
        do @(negedge clk); while (!w_fire);
        s_axil_wvalid <= 1'b0;
        s_axil_wdata  <= 32'hxxxx_xxxx;
      end
    join
  endtask

  task automatic read_request(bit [15:0] addr, int delay = 0);
    repeat (delay) @(negedge clk);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= addr;
    do @(negedge clk); while (!ar_fire);
    s_axil_arvalid <= 1'b0;
    s_axil_araddr  <= 16'hxxxx;
  endtask

  // BREADY and RREADY random per cycle or held high
  task automatic write_response(bit random_ready, output bit [1:0] resp);
    do begin
      s_axil_bready <= random_ready ? (main_random.range(0, 2) != 0) : 1'b1;
      @(negedge clk);
    end while (!b_fire);
    s_axil_bready <= 1'b0;
    resp = b_resp_q;
  endtask

  task automatic read_response(bit random_ready, output bit [31:0] data, output bit [1:0] resp);
    do begin
      s_axil_rready <= random_ready ? (main_random.range(0, 2) != 0) : 1'b1;
      @(negedge clk);
    end while (!r_fire);
    s_axil_rready <= 1'b0;
    data = r_data_q;
    resp = r_resp_q;
  endtask

  task automatic axil_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb,
                            output bit [1:0] resp);
    int address_delay;
    int data_delay;
    address_delay = address_random.range(0, 2);
    data_delay = data_random.range(0, 2);
    write_request(addr, data, strb, address_delay, data_delay);
    write_response(ready_random, resp);
    writes_done++;
  endtask

  task automatic axil_read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    read_request(addr, main_random.range(0, 1));
    read_response(ready_random, data, resp);
    reads_done++;
  endtask

  // write checked against the model
  task automatic wr(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
    bit [1:0] exp;
    bit [1:0] got;
    bit tbl_start;
    exp = model_write(addr, data, strb, tbl_start);
    if (tbl_start) begin
      m_tbl_busy = 1'b1;
      tbl_expect = 1'b1;
    end
    axil_write(addr, data, strb, got);
    if (got != exp)
      $fatal(1, "write %h data %h strb %h: resp %0d, expected %0d", addr, data, strb, got, exp);
    if (exp == SLVERR) refusals++;
    checks++;
  endtask

  task automatic rd(bit [15:0] addr);
    bit [31:0] exp;
    bit [31:0] got;
    bit [ 1:0] exp_resp;
    bit [ 1:0] resp;
    exp = model_read(addr, exp_resp);
    axil_read(addr, got, resp);
    if (resp != exp_resp || got != exp)
      $fatal(1, "read %h: data %h resp %0d, expected %h %0d", addr, got, resp, exp, exp_resp);
    checks++;
  endtask

  // sweeps-done stays low through reset and until every unit's sweep is done
  bit reset_seen = 1'b0;
  bit sweeps_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (csr_sweeps_done) $fatal(1, "csr_sweeps_done high during reset");
      reset_seen  <= 1'b1;
      sweeps_seen <= 1'b0;
    end else if (reset_seen) begin
      if (csr_sweeps_done && !sweeps_seen) begin
        $fatal(1, "csr_sweeps_done high before every unit's sweep is done");
      end
      if (&sweep_done) sweeps_seen <= 1'b1;
    end
  end

  // unit status changes settle for two clocks before the next access
  task automatic set_status(bit sweeps, bit units_idle, bit quiet_units);
    @(negedge clk);
    sweep_done <= sweeps ? 4'hf : 4'(main_random.range(0, 14));
    unit_idle  <= units_idle ? 9'h1ff : 9'(main_random.range(0, 510));
    ctx_quiet  <= quiet_units || main_random.range(0, 1);
    ctx_evt_valid <= !quiet_units && main_random.range(0, 1);
    axw_idle   <= quiet_units || main_random.range(0, 1);
    rng_idle   <= quiet_units;
    m_sweeps = sweeps;
    m_units_idle = units_idle;
    m_quiet_units = quiet_units;
    repeat (2) @(negedge clk);
  endtask

  // address list and checks

  bit [15:0] addrs[$];

  task automatic build_addrs();
    addrs.delete();
    for (int a = 0; a < 16'h250; a += 4) addrs.push_back(16'(a));
    addrs.push_back(16'h0401);
    addrs.push_back(16'h0402);
    addrs.push_back(16'h1000);
    addrs.push_back(16'hfffc);
  endtask

  task automatic read_all();
    foreach (addrs[i]) rd(addrs[i]);
  endtask

  function automatic bit [31:0] random_value(bit [15:0] addr);
    bit [31:0] v;
    v = main_random.next();
    case (main_random.range(0, 3))
      0: v = v & 32'h0000_007f;
      1: v = v & 32'h03ff_3fff;
      default: ;
    endcase
    return v;
  endfunction

  // configuration outputs against the model
  task automatic check_outputs();
    bit [31:0] v;
    if (csr_run != m_run) $fatal(1, "csr_run %0d, expected %0d", csr_run, m_run);
    if (csr_rs_count != mreg[16'h040][3:0]) $fatal(1, "csr_rs_count");
    for (int s = 0; s < MDK_SEGS; s++) begin
      v = mreg[16'h044+4*s];
      if (csr_rs_len[10*s+:10] != v[9:0] || csr_rs_type[2*s+:2] != v[13:12])
        $fatal(1, "read structure segment %0d", s);
    end
    begin
      int total;
      total = 0;
      for (int s = 0; s < mreg[16'h040]; s++) total += mreg[16'h044+4*s] & 32'h3ff;
      if (csr_rs_bases != 10'(total))
        $fatal(1, "csr_rs_bases %0d, expected %0d", csr_rs_bases, total);
    end
    for (int p = 0; p < MDK_PROFILES; p++) begin
      v = mreg[16'h080+8*p];
      if (csr_prof_k[7*p+:7] != v[6:0] || csr_prof_qmean[6*p+:6] != v[13:8] ||
          csr_prof_nocall[7*p+:7] != v[22:16])
        $fatal(1, "profile %0d word 0", p);
      v = mreg[16'h084+8*p];
      if (csr_prof_minlen[10*p+:10] != v[9:0] || csr_prof_mask[p] != v[16] ||
          csr_prof_action[2*p+:2] != v[25:24])
        $fatal(1, "profile %0d word 1", p);
    end
    for (int a = 0; a < MDK_ADAPTERS; a++) begin
      if (csr_adp_bases[48*a+:48] != {mreg[16'h104+16*a][15:0], mreg[16'h100+16*a]})
        $fatal(1, "adapter %0d bases", a);
      v = mreg[16'h108+16*a];
      if (csr_adp_len[5*a+:5] != v[4:0] || csr_adp_minov[5*a+:5] != v[12:8] ||
          csr_adp_rate[8*a+:8] != v[23:16])
        $fatal(1, "adapter %0d word 2", a);
    end
    if (csr_adp_sel != mreg[16'h01c][1:0] || csr_undet_profile != mreg[16'h018][3:0] ||
        csr_chunk_size != mreg[16'h014][1:0])
      $fatal(1, "select registers");
    if (csr_cpl_base != {mreg[16'h144][15:0], mreg[16'h140]} ||
        csr_evt_base != {mreg[16'h164][15:0], mreg[16'h160]} ||
        csr_free_base != {mreg[16'h184][15:0], mreg[16'h180]})
      $fatal(1, "ring bases");
    if (csr_cpl_log2 != mreg[16'h148][3:0] || csr_evt_log2 != mreg[16'h168][3:0] ||
        csr_free_log2 != mreg[16'h188][3:0])
      $fatal(1, "ring sizes");
    if (csr_cpl_cons != mreg[16'h150][15:0] || csr_evt_cons != mreg[16'h170][15:0] ||
        csr_free_prod != mreg[16'h18c][15:0])
      $fatal(1, "ring pointers");
    if (csr_irq_enable != mreg[16'h024][5:0] || csr_irq_count != mreg[16'h028][15:0] ||
        csr_irq_timeout != mreg[16'h02c][15:0])
      $fatal(1, "interrupt registers");
    if (csr_sweeps_done != m_sweeps) $fatal(1, "csr_sweeps_done");
    for (int b = 0; b < 4; b++)
      if (seen_cmd[b] != m_cmd_pulses[b])
        $fatal(1, "command %0d: %0d pulses, expected %0d", b, seen_cmd[b], m_cmd_pulses[b]);
    for (int b = 0; b < MDK_IRQ_W; b++)
      if (seen_irq[b] != m_irq_clears[b]) $fatal(1, "irq clear %0d pulses", b);
    for (int ring = 0; ring < 2; ring++)
      if (seen_restart[ring] != m_restarts[ring])
        $fatal(1, "ring %0d: %0d restarts, expected %0d", ring, seen_restart[ring],
               m_restarts[ring]);
    if (csr_errlog_pending != (log_q.size() + stage_q.size() != 0))
      $fatal(1, "csr_errlog_pending %0d", csr_errlog_pending);
    checks++;
  endtask

  // random accesses under the current status
  task automatic random_accesses(int count);
    bit [15:0] addr;
    for (int n = 0; n < count; n++) begin
      addr = addrs[main_random.range(0, addrs.size()-1)];
      if (addr == 16'h208) continue;
      if (main_random.range(0, 2) == 0) rd(addr);
      else
        wr(addr, random_value(addr),
           (main_random.range(0, 9) == 0) ? 4'h0 : 4'(main_random.next()));
    end
    check_outputs();
  endtask

  // sequences

  task automatic reset_model();
    mreg.delete();
    mreg[16'h030] = 32'h1;
    m_run = 1'b0;
    m_tbl_busy = 1'b0;
    m_tbl_perr = 1'b0;
    tbl_expect = 1'b0;
    for (int c = 0; c < 5; c++) m_counter[c] = 0;
    for (int b = 0; b < 4; b++) begin
      m_cmd_pulses[b] = 0;
      seen_cmd[b] = 0;
    end
    for (int b = 0; b < MDK_IRQ_W; b++) begin
      m_irq_clears[b] = 0;
      seen_irq[b] = 0;
    end
    m_restarts = '{0, 0};
    seen_restart = '{0, 0};
    m_prod_restarted = '{1'b0, 1'b0};
  endtask

  task automatic idle_port();
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_bready  <= 1'b0;
    s_axil_rready  <= 1'b0;
    s_axil_awaddr  <= 16'hxxxx;
    s_axil_araddr  <= 16'hxxxx;
    s_axil_wdata   <= 32'hxxxx_xxxx;
    s_axil_wstrb   <= 4'hx;
  endtask

  // reset, with a read and a write presented in the first cycle after it
  task automatic reset_block(bit first_access);
    bit [31:0] data;
    bit [ 1:0] resp;
    @(negedge clk);
    #0.2;
    rst_n <= 1'b0;
    idle_port();
    err_valid   <= '0;
    err_dropped <= '0;
    err_axw_lost <= '0;
    rec_pulse   <= '0;
    reset_model();

    // the units restart their sweeps with the same reset
    sweep_done <= '0;
    m_sweeps = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid)
        $fatal(1, "register port ready during reset");
    end
    #0.2;
    rst_n <= 1'b1;
    if (first_access) begin
      // IRQ_COUNT is writable before the sweeps end
      fork
        begin
          read_request(16'h000);
          read_response(1'b0, data, resp);
          if (data != ID_WORD || resp != OKAY)
            $fatal(1, "first read after reset: %h %0d, expected %h", data, resp, ID_WORD);
        end
        begin
          bit [1:0] write_resp;
          write_request(16'h028, 32'h1234_5678, 4'hf);
          write_response(1'b0, write_resp);
          if (write_resp != OKAY) $fatal(1, "first write after reset refused");
          mreg[16'h028] = 32'h5678;
        end
      join
      checks++;

      // still sweeping: STATUS.SWEEP_DONE reads 0 and CTRL is refused
      rd(16'h00c);
      wr(16'h008, 32'h1);
    end
  endtask

  // every register at reset, then the sweep interlock
  task automatic test_reset_values();
    set_status(1'b0, 1'b1, 1'b1);
    read_all();
    check_outputs();
    // before the sweeps: reads, interrupt and pointer writes work, commands do not
    wr(16'h008, 32'h1);
    wr(16'h010, 32'h1);
    wr(16'h208, 32'h1);
    wr(16'h040, 32'h2);
    wr(16'h024, 32'h15);
    wr(16'h150, 32'h77);
    wr(16'h18c, 32'h99);
    check_outputs();
  endtask

  // every access rule with random values and strobes
  task automatic test_access_rules();
    for (int phase = 0; phase < 24; phase++) begin
      case (phase % 6)
        0: set_status(1'b1, 1'b1, 1'b1);
        1: set_status(1'b1, 1'b1, 1'b0);
        2: set_status(1'b1, 1'b0, 1'b1);
        3: set_status(1'b0, 1'b1, 1'b1);
        4: set_status(1'b1, 1'b1, 1'b1);
        default: set_status(1'b1, main_random.range(0, 1), main_random.range(0, 1));
      endcase
      if (phase % 6 == 4) wr(16'h008, 32'h1);
      else if (m_sweeps && main_random.range(0, 1)) wr(16'h008, 32'h0);
      random_accesses(150);
      read_all();
    end
    // directed range refusals with the block idle
    set_status(1'b1, 1'b1, 1'b1);
    wr(16'h008, 32'h0);
    wr(16'h040, 32'h9);
    wr(16'h040, 32'h8);
    wr(16'h080, 32'h41);
    wr(16'h080, 32'h40);
    wr(16'h084, 32'h0300_0000);
    wr(16'h084, 32'h0201_0005);
    wr(16'h108, 32'h19);
    wr(16'h118, 32'h0018_0518);
    wr(16'h014, 32'h3);
    wr(16'h014, 32'h2);
    wr(16'h148, 32'h0);
    wr(16'h188, 32'hf);
    wr(16'h14c, 32'h5);
    wr(16'h190, 32'h5);
    wr(16'h010, 32'h2);
    wr(16'h008, 32'h1);
    wr(16'h010, 32'h2);
    wr(16'h010, 32'hd);
    wr(16'h008, 32'h0);
    wr(16'h020, 32'h2a);
    wr(16'h1cc, 32'h0);
    wr(16'h030, 32'h1);
    wr(16'h10c, 32'h1);
    wr(16'h0402, 32'h1);
    read_all();
    check_outputs();
  endtask

  // ring pointers, status inputs and counters
  task automatic test_inputs();
    for (int n = 0; n < 20; n++) begin
      @(negedge clk);
      axw_werr_addr <= {main_random.next(), main_random.next()};
      ctx_free_cons <= main_random.next();
      rng_cpl_prod <= main_random.next();
      rng_evt_prod <= main_random.next();
      m_prod_restarted = '{1'b0, 1'b0};
      rng_irq_status <= main_random.next();
      {ctx_flush_busy, ctx_pf_stopped, cnt_drain_busy, axw_stopped} <= 4'(main_random.next());
      repeat (main_random.range(5, 60)) begin
        @(negedge clk);
        rec_pulse <= 5'(main_random.next());
      end
      @(negedge clk);
      rec_pulse <= 5'h0;
      repeat (2) @(negedge clk);
      rd(16'h00c);
      rd(16'h020);
      rd(16'h14c);
      rd(16'h16c);
      rd(16'h190);
      rd(16'h1d0);
      rd(16'h1d4);
      for (int c = 0; c < 5; c++) rd(16'(16'h1a0 + 4 * c));
    end
  endtask

  // table window against the responder
  task automatic tbl_cmd_wait();
    while (m_tbl_busy) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  task automatic test_table_window();
    set_status(1'b1, 1'b1, 1'b1);
    wr(16'h008, 32'h0);
    for (int n = 0; n < 120; n++) begin
      int sel;
      sel = (main_random.range(0, 9) == 0) ? main_random.range(5, 7) : main_random.range(0, 4);
      wr(16'h200, 32'(sel));
      wr(16'h204, (main_random.range(0, 9) == 0) ? 32'(main_random.range(0, 1023)) :
                  32'(main_random.range(0, BUILD_BUCKETS - 1)));
      tbl_hold = 1'b1;
      if (main_random.range(0, 1)) begin
        for (int w = 0; w < MDK_TBL_WORDS; w++) wr(16'(16'h220 + 4 * w), main_random.next());
        wr(16'h208, 32'h2);
      end else begin
        wr(16'h208, 32'h1);
      end
      if (m_tbl_busy) begin
        // commands and window writes are refused while busy
        rd(16'h20c);
        rd(16'h00c);
        wr(16'h208, 32'h1);
        wr(16'h200, 32'h1);
        wr(16'h224, 32'h1);
      end
      tbl_hold = 1'b0;
      tbl_cmd_wait();
      rd(16'h20c);
      for (int w = 0; w < MDK_TBL_WORDS; w++) rd(16'(16'h220 + 4 * w));
      if (n % 10 == 0) begin
        // writes need the block idle, reads do not
        set_status(1'b1, 1'b0, 1'b1);
        wr(16'h200, 32'h4);
        wr(16'h208, 32'h2);
        wr(16'h208, 32'h7);
        wr(16'h208, 32'h1);
        tbl_cmd_wait();
        rd(16'h220);
        set_status(1'b1, 1'b1, 1'b1);
      end
    end
    check_outputs();
  endtask

  // error log with simultaneous reports, overflow and saturation
  // reports are built in locals and assigned whole. Verilator keeps only the
  // last of several part-select nonblocking assignments in a loop once the
  // loop calls a class method
  task automatic inject_reports(int cycles, int density);
    for (int c = 0; c < cycles; c++) begin
      reg [SOURCES-1:0] valid;
      reg [SOURCES*MDK_ERR_SRC_W-1:0] source;
      reg [SOURCES*16-1:0] index;
      reg [SOURCES*16-1:0] sequence_number;
      @(negedge clk);
      for (int u = 0; u < SOURCES; u++) begin
        valid[u] = main_random.range(0, 99) < density;
        source[MDK_ERR_SRC_W*u+:MDK_ERR_SRC_W] = MDK_ERR_SRC_W'(main_random.range(1, 20));
        index[16*u+:16] = 16'(main_random.next());
        sequence_number[16*u+:16] = 16'(main_random.next());
      end
      err_valid <= valid;
      err_src   <= source;
      err_index <= index;
      err_seq   <= sequence_number;
      err_dropped <= (main_random.range(0, 99) < density / 4) ? 3'(main_random.range(1, 7)) : 3'd0;
      err_axw_lost <= (main_random.range(0, 99) < density / 4) ? 3'(main_random.range(1, 7)) : 3'd0;
    end
    @(negedge clk);
    err_valid   <= '0;
    err_dropped <= '0;
    err_axw_lost <= '0;
    repeat (12) @(negedge clk);
  endtask

  task automatic drain_log();
    while (log_q.size() != 0) begin
      rd(16'h1c0);
      rd(16'h1c4);
      rd(16'h1c8);
      wr(16'h1cc, main_random.next());
    end
    rd(16'h1c0);
    rd(16'h1c4);
    rd(16'h1c8);
    wr(16'h1cc, 32'h0);
    rd(16'h1c0);
  endtask

  task automatic test_error_log();
    bit [15:0] overflow_before;
    // all ten at once, the ring unit last, then a burst that overflows
    @(negedge clk);
    err_valid <= '1;
    for (int u = 0; u < SOURCES; u++) begin
      err_src[MDK_ERR_SRC_W*u+:MDK_ERR_SRC_W] <= MDK_ERR_SRC_W'(u + 1);
      err_index[16*u+:16] <= 16'(100 + u);
      err_seq[16*u+:16] <= 16'(200 + u);
    end
    @(negedge clk);
    err_valid <= '0;
    repeat (12) @(negedge clk);
    check_outputs();
    drain_log();
    // dropped reports alone, then with a full cycle of reports
    overflow_before = m_overflow;
    @(negedge clk);
    err_dropped <= 3'd7;
    @(negedge clk);
    err_dropped <= 3'd3;
    err_axw_lost <= 3'd2;
    err_valid   <= '1;
    @(negedge clk);
    err_dropped <= '0;
    err_axw_lost <= '0;
    err_valid   <= '0;
    repeat (12) @(negedge clk);
    rd(16'h1c0);
    if (m_overflow != overflow_before + 16'd12)
      $fatal(1, "model overflow %0d after 12 dropped reports", m_overflow);
    drain_log();
    // full rounds on consecutive cycles, where only a draining slot takes a
    // new report and the room left decides how many of those enter
    for (int rounds = 2; rounds <= 4; rounds++) begin
      for (int c = 0; c < rounds; c++) begin
        reg [SOURCES*MDK_ERR_SRC_W-1:0] source;
        reg [SOURCES*16-1:0] index;
        reg [SOURCES*16-1:0] sequence_number;
        @(negedge clk);
        for (int u = 0; u < SOURCES; u++) begin
          source[MDK_ERR_SRC_W*u+:MDK_ERR_SRC_W] = MDK_ERR_SRC_W'(u + 1);
          index[16*u+:16] = 16'(16 * c + u);
          sequence_number[16*u+:16] = 16'(main_random.next());
        end
        err_valid <= '1;
        err_src   <= source;
        err_index <= index;
        err_seq   <= sequence_number;
      end
      @(negedge clk);
      err_valid <= '0;
      repeat (12) @(negedge clk);
      rd(16'h1c0);
      check_outputs();
      if (rounds != 4) drain_log();
    end
    // a full log with reports still staged
    inject_reports(3, 100);
    rd(16'h1c0);
    drain_log();
    for (int round = 0; round < 6; round++) begin
      inject_reports(main_random.range(1, 20), main_random.range(5, 100));
      check_outputs();
      drain_log();
      check_outputs();
    end
    // a slow trickle with pops in between
    for (int n = 0; n < 40; n++) begin
      inject_reports(1, 20);
      if (main_random.range(0, 1)) begin
        rd(16'h1c4);
        wr(16'h1cc, 32'h0);
      end
    end
    drain_log();
    // the overflow count saturates
    inject_reports(7400, 100);
    rd(16'h1c0);
    if (m_overflow != 16'hffff) $fatal(1, "overflow count did not saturate in the model");
    drain_log();
    check_outputs();
  endtask

  // reset in mid-traffic: a write half presented, a table command pending and
  // reports staged
  task automatic test_reset_midtraffic();
    set_status(1'b1, 1'b1, 1'b1);
    wr(16'h024, 32'h3f);
    wr(16'h200, 32'h4);
    wr(16'h204, 32'h3);
    resp_delay_max = 40;
    wr(16'h208, 32'h1);
    resp_delay_max = 12;
    @(negedge clk);
    err_valid <= '1;
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr <= 16'h024;
    @(negedge clk);
    err_valid <= '0;
    reset_block(1'b1);
    set_status(1'b0, 1'b1, 1'b1);
    read_all();
    check_outputs();
    set_status(1'b1, 1'b1, 1'b1);
    wr(16'h200, 32'h4);
    wr(16'h204, 32'h3);
    wr(16'h208, 32'h1);
    tbl_cmd_wait();
    read_all();
  endtask

  // scrub step pulses: count and spacing over a window of cycles
  task automatic scrub_watch(int cycles, output int ticks, output int gap_min, output int gap_max);
    int last;
    ticks   = 0;
    last    = -1;
    gap_min = cycles;
    gap_max = 0;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      if (csr_scrub_tick) begin
        if (last >= 0) begin
          if (c - last < gap_min) gap_min = c - last;
          if (c - last > gap_max) gap_max = c - last;
        end
        last = c;
        ticks++;
      end
    end
  endtask

  // one pulse every 4 * (INTERVAL + 1) cycles, counted from the first pulse
  // after the setting changes
  task automatic scrub_pace(int interval);
    int period;
    int ticks;
    int gap_min;
    int gap_max;
    period = 4 * (interval + 1);
    wr(16'h030, {16'(interval), 15'b0, 1'b1});
    do @(negedge clk); while (!csr_scrub_tick);
    scrub_watch(6 * period + 2, ticks, gap_min, gap_max);
    if (ticks < 5 || gap_min != period || gap_max != period)
      $fatal(
          1,
          "scrub interval %0d: %0d pulses %0d to %0d apart, expected %0d apart",
          interval,
          ticks,
          gap_min,
          gap_max,
          period
      );
    checks++;
  endtask

  task automatic test_scrub_tick();
    int ticks;
    int gap_min;
    int gap_max;
    // reset value: enabled with INTERVAL 0, but silent until the sweeps end
    reset_block(1'b0);
    set_status(1'b0, 1'b1, 1'b1);
    scrub_watch(200, ticks, gap_min, gap_max);
    if (ticks != 0) $fatal(1, "%0d scrub pulses before the sweeps ended", ticks);
    set_status(1'b1, 1'b1, 1'b1);
    scrub_watch(64, ticks, gap_min, gap_max);
    if (ticks < 14 || gap_min != 4 || gap_max != 4)
      $fatal(
          1,
          "scrub at reset: %0d pulses %0d to %0d apart, expected 4 apart",
          ticks,
          gap_min,
          gap_max
      );
    checks += 2;

    scrub_pace(5);
    scrub_pace(77);

    // ENABLE clear stops the pulses, and setting it again restarts them
    wr(16'h030, {16'd5, 16'h0000});
    scrub_watch(400, ticks, gap_min, gap_max);
    if (ticks != 0) $fatal(1, "%0d scrub pulses with ENABLE clear", ticks);
    rd(16'h030);
    scrub_pace(0);

    // the sweeps of a unit reset stop them too
    set_status(1'b0, 1'b1, 1'b1);
    scrub_watch(100, ticks, gap_min, gap_max);
    if (ticks != 0) $fatal(1, "%0d scrub pulses while sweeping", ticks);
    set_status(1'b1, 1'b1, 1'b1);
    checks += 2;
  endtask


  // a read and a write presented with a chosen offset, every handshake edge
  // recorded
  int meet_edge = 0;
  int meet_ar_edge;
  int meet_aw_edge;
  int meet_w_edge;
  int meet_b_edge;
  int meet_r_edge;
  int meet_same_edge = 0;
  int meet_trials = 0;
  int meet_old_seen = 0;
  int meet_new_seen = 0;

  always @(posedge clk) begin
    meet_edge <= meet_edge + 1;
    if (s_axil_arvalid && s_axil_arready) meet_ar_edge <= meet_edge;
    if (s_axil_awvalid && s_axil_awready) meet_aw_edge <= meet_edge;
    if (s_axil_wvalid && s_axil_wready) meet_w_edge <= meet_edge;
    if (s_axil_bvalid && s_axil_bready) meet_b_edge <= meet_edge;
    if (s_axil_rvalid && s_axil_rready) meet_r_edge <= meet_edge;
  end

  // the read starts offset cycles after the write (before it when negative).
  // its data must be the value before or after the write, and it must be the
  // old one if it was returned before the write was taken, and the new one if
  // the read was taken after the write response
  task automatic meet_access(bit [15:0] read_addr, bit [15:0] write_addr, bit [31:0] write_data,
                             int offset);
    bit [31:0] old_value;
    bit [31:0] new_value;
    bit [1:0] read_resp;
    bit [1:0] write_resp;
    bit [1:0] exp_resp;
    bit tbl_start;
    int write_taken;
    old_value = model_read(read_addr, read_resp);
    exp_resp  = model_write(write_addr, write_data, 4'hf, tbl_start);
    new_value = model_read(read_addr, read_resp);
    if (tbl_start) $fatal(1, "meeting test started a table command");
    @(negedge clk);
    s_axil_bready <= 1'b1;
    s_axil_rready <= 1'b1;
    fork
      begin
        read_request(read_addr, (offset > 0) ? offset : 0);
        while (!r_fire) @(negedge clk);
      end
      begin
        write_request(write_addr, write_data, 4'hf, (offset < 0) ? -offset : 0,
                      (offset < 0) ? -offset : 0);
        while (!b_fire) @(negedge clk);
      end
    join
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    write_resp = b_resp_q;
    writes_done++;
    reads_done++;
    meet_trials++;

    write_taken = (meet_aw_edge > meet_w_edge) ? meet_aw_edge : meet_w_edge;
    if (write_resp != exp_resp)
      $fatal(
          1,
          "write %h beside a read of %h: resp %0d, expected %0d",
          write_addr,
          read_addr,
          write_resp,
          exp_resp
      );
    if (r_resp_q != read_resp)
      $fatal(1, "read %h beside a write of %h: resp %0d", read_addr, write_addr, r_resp_q);
    if (r_data_q != old_value && r_data_q != new_value)
      $fatal(
          1,
          "read %h beside a write of %h at offset %0d: %h, neither %h nor %h",
          read_addr,
          write_addr,
          offset,
          r_data_q,
          old_value,
          new_value
      );
    if (meet_r_edge < write_taken && r_data_q != old_value)
      $fatal(
          1, "read %h returned %h before the write of %h was taken", read_addr, r_data_q, write_addr
      );
    if (meet_ar_edge > meet_b_edge && r_data_q != new_value)
      $fatal(
          1,
          "read %h taken after the write response returned %h, not %h",
          read_addr,
          r_data_q,
          new_value
      );
    if (meet_ar_edge == write_taken) meet_same_edge++;
    if (old_value != new_value) begin
      if (r_data_q == old_value) meet_old_seen++;
      else meet_new_seen++;
    end
    checks++;
  endtask

  task automatic meet_sweep(bit [15:0] read_addr, bit [15:0] write_addr, bit [31:0] mask);
    for (int offset = -4; offset <= 4; offset++) begin
      bit [31:0] value;
      bit [ 1:0] resp;
      value = model_read(write_addr, resp);
      meet_access(read_addr, write_addr, (value ^ (main_random.next() | 32'h1)) & mask, offset);
    end
  endtask

  task automatic test_read_write_meet();
    int same_before;
    set_status(1'b1, 1'b1, 1'b1);
    ready_random = 1'b0;
    wr(16'h008, 32'h0);

    // one register read and written
    meet_sweep(16'h028, 16'h028, 32'h0000_ffff);
    meet_sweep(16'h220, 16'h220, 32'hffff_ffff);
    meet_sweep(16'h150, 16'h150, 32'h0000_ffff);
    meet_sweep(16'h030, 16'h030, 32'hffff_0001);

    // STATUS.IDLE and QUIESCENT follow a CTRL write of the run bit
    for (int offset = -4; offset <= 4; offset++)
      meet_access(16'h00c, 16'h008, {31'b0, !m_run}, offset);
    wr(16'h008, 32'h0);

    // the error log head read while a pop removes it
    @(negedge clk);
    err_valid <= '1;
    for (int u = 0; u < SOURCES; u++) begin
      err_src[MDK_ERR_SRC_W*u+:MDK_ERR_SRC_W] <= MDK_ERR_SRC_W'(u + 1);
      err_index[16*u+:16] <= 16'(16'h0300 + u);
      err_seq[16*u+:16] <= 16'(16'h0500 + u);
    end
    @(negedge clk);
    err_valid <= '0;
    repeat (12) @(negedge clk);
    if (log_q.size() != SOURCES) $fatal(1, "model log holds %0d entries", log_q.size());
    same_before = meet_same_edge;
    for (int offset = -4; offset <= 4; offset++) meet_access(16'h1c4, 16'h1cc, 32'h0, offset);
    drain_log();
    ready_random = 1'b1;
    check_outputs();

    $display(
        "tb_mdk_csr: %0d read and write meetings, %0d taken at one edge, %0d old and %0d new values",
        meet_trials, meet_same_edge, meet_old_seen, meet_new_seen);
    if (meet_same_edge == 0) $fatal(1, "no read and write were taken at the same edge");
    if (meet_same_edge == same_before) $fatal(1, "no error log pop met a head read");
    if (meet_old_seen == 0 || meet_new_seen == 0)
      $fatal(1, "meetings never returned both the old and the new value");
  endtask

  // command word rules
  int cmd_cycle[4];
  always @(posedge clk) begin
    if (csr_cmd_drain) cmd_cycle[0] <= cycle;
    if (csr_cmd_flush) cmd_cycle[1] <= cycle;
    if (csr_cmd_resume) cmd_cycle[2] <= cycle;
    if (csr_cmd_ss_clear) cmd_cycle[3] <= cycle;
  end

  task automatic expect_idle_bit(bit idle);
    bit [31:0] status;
    bit [ 1:0] resp;
    axil_read(16'h00c, status, resp);
    if (status[1] != idle) $fatal(1, "STATUS %h, expected IDLE %0d", status, idle);
    checks++;
  endtask

  // one write with flush and other command bits is refused whole while the
  // block is not idle, and every bit of an accepted word pulses in one cycle
  task automatic command_word(bit [3:0] word, bit [1:0] expected);
    bit [1:0] resp;
    int pulses_before[4];
    int first;
    for (int b = 0; b < 4; b++) pulses_before[b] = seen_cmd[b];
    axil_write(16'h010, 32'(word), 4'hf, resp);
    if (resp != expected)
      $fatal(1, "CMD %h: resp %0d, expected %0d", word, resp, expected);
    if (resp == OKAY) for (int b = 0; b < 4; b++) if (word[b]) m_cmd_pulses[b]++;
    repeat (6) @(negedge clk);
    first = -1;
    for (int b = 0; b < 4; b++) begin
      if (seen_cmd[b] - pulses_before[b] != ((resp == OKAY && word[b]) ? 1 : 0))
        $fatal(1, "CMD %h: command %0d pulsed %0d times", word, b, seen_cmd[b] - pulses_before[b]);
      if (resp == OKAY && word[b]) begin
        if (first < 0) first = cmd_cycle[b];
        else if (cmd_cycle[b] != first) $fatal(1, "CMD %h: command %0d in another cycle", word, b);
      end
    end
    checks++;
  endtask

  task automatic test_command_word();
    set_status(1'b1, 1'b1, 1'b1);
    wr(16'h008, 32'h1);
    expect_idle_bit(1'b0);
    for (int word = 2; word < 16; word += 1) if (word[1]) command_word(4'(word), SLVERR);
    expect_idle_bit(1'b0);
    command_word(4'hd, OKAY);
    wr(16'h008, 32'h0);
    set_status(1'b1, 1'b0, 1'b1);
    expect_idle_bit(1'b0);
    command_word(4'hf, SLVERR);
    command_word(4'h3, SLVERR);
    expect_idle_bit(1'b0);
    command_word(4'h5, OKAY);
    set_status(1'b1, 1'b1, 1'b1);
    expect_idle_bit(1'b1);
    command_word(4'h3, OKAY);
    command_word(4'hf, OKAY);
    check_outputs();
  endtask

  // TBL_STATUS.BUSY is set when the write response is given. the read below
  // is presented in the cycle of that response and must see it
  task automatic busy_at_response(bit hold);
    bit tbl_start;
    bit [1:0] resp;
    int acks_before;
    @(negedge clk);
    if (model_write(16'h208, 32'h1, 4'hf, tbl_start) != OKAY || !tbl_start)
      $fatal(1, "table read refused by the model");
    m_tbl_busy = 1'b1;
    tbl_expect = 1'b1;
    tbl_hold = hold;
    acks_before = tbl_requests;
    write_request(16'h208, 32'h1, 4'hf);
    while (!s_axil_bvalid) @(negedge clk);
    s_axil_bready  <= 1'b1;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= 16'h20c;
    @(negedge clk);
    if (!b_fire || !ar_fire) $fatal(1, "response and read address not taken in one cycle");
    if (b_resp_q != OKAY) $fatal(1, "TBL_CMD read refused");
    s_axil_bready  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do @(negedge clk); while (!r_fire);
    s_axil_rready <= 1'b0;
    writes_done++;
    reads_done++;
    if (!r_data_q[0] && (hold || tbl_requests == acks_before))
      $fatal(1, "TBL_STATUS %h at the write response, before the command was done", r_data_q);
    checks++;
    tbl_hold = 1'b0;
    tbl_cmd_wait();
    rd(16'h20c);
    for (int w = 0; w < MDK_TBL_WORDS; w++) rd(16'(16'h220 + 4 * w));
  endtask

  task automatic test_busy_at_response();
    set_status(1'b1, 1'b1, 1'b1);
    wr(16'h200, 32'h4);
    wr(16'h204, 32'h5);
    busy_at_response(1'b1);
    resp_delay_max = 0;
    for (int n = 0; n < 4; n++) busy_at_response(1'b0);
    resp_delay_max = 12;
  endtask

  // error log filled without a pop: the log keeps its first 16 reports in
  // arrival order, lower units first within a cycle, and counts every report
  // that finds it full as overflow
  localparam logic [SOURCES*MDK_ERR_SRC_W-1:0] UNIT_SOURCES = {
    5'd16, 5'd9, 5'd8, 5'd7, 5'd6, 5'd5, 5'd4, 5'd3, 5'd2, 5'd1
  };

  entry_t full_expected[$];
  int full_overflow;

  function automatic entry_t full_entry(int unit, int round);
    entry_t e;
    e.src   = UNIT_SOURCES[MDK_ERR_SRC_W*unit+:MDK_ERR_SRC_W];
    e.index = 16'('h0c00 + 16 * round + unit);
    e.seq   = 16'('h7000 + 16 * round + unit);
    e.unit  = unit;
    return e;
  endfunction

  // one cycle of reports from the units in the mask, then time to enter
  task automatic full_reports(bit [SOURCES-1:0] units, int round, int room);
    reg [SOURCES*MDK_ERR_SRC_W-1:0] source;
    reg [SOURCES*16-1:0] index;
    reg [SOURCES*16-1:0] sequence_number;
    entry_t e;
    for (int u = 0; u < SOURCES; u++) begin
      e = full_entry(u, round);
      source[MDK_ERR_SRC_W*u+:MDK_ERR_SRC_W] = e.src;
      index[16*u+:16] = e.index;
      sequence_number[16*u+:16] = e.seq;
      if (!units[u]) continue;
      if (room > 0) begin
        full_expected.push_back(e);
        room--;
      end else begin
        full_overflow++;
      end
    end
    @(negedge clk);
    err_valid <= units;
    err_src   <= source;
    err_index <= index;
    err_seq   <= sequence_number;
    @(negedge clk);
    err_valid <= '0;
    repeat (12) @(negedge clk);
  endtask

  task automatic expect_read(bit [15:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    bit [ 1:0] resp;
    axil_read(addr, data, resp);
    if (data != expected || resp != OKAY)
      $fatal(1, "%s: read %h gave %h resp %0d, expected %h", what, addr, data, resp, expected);
    checks++;
  endtask

  task automatic expect_log_state(string what);
    entry_t head;
    expect_read(16'h1c0, {16'(full_overflow), 11'b0, 5'(full_expected.size())}, what);
    if (full_expected.size() == 0) begin
      expect_read(16'h1c4, 32'h0, what);
      expect_read(16'h1c8, 32'h0, what);
    end else begin
      head = full_expected[0];
      expect_read(16'h1c4, {head.index, 11'b0, head.src}, what);
      expect_read(16'h1c8, {16'b0, head.seq}, what);
    end
  endtask

  // ring set-ups
  // each set-up register of the completion and event rings, written while
  // quiescent with consumer index 254 and producer index 271, leaves both
  // indices reading 0. free ring set-ups leave its indices alone, and a
  // refused set-up changes nothing
  task automatic ring_in_use(int ring);
    wr(16'(16'h150 + 32 * ring), 32'd254);
    @(negedge clk);
    if (ring == 0) rng_cpl_prod <= 16'd271;
    else rng_evt_prod <= 16'd271;
    m_prod_restarted[ring] = 1'b0;
    @(negedge clk);
    expect_read(16'(16'h14c + 32 * ring), 32'd271, "producer index in use");
    expect_read(16'(16'h150 + 32 * ring), 32'd254, "consumer index in use");
  endtask

  task automatic test_ring_setup();
    bit [31:0] setup_value[3];
    string ring_name[2];
    ring_name = '{"completion", "event"};
    set_status(1'b1, 1'b1, 1'b1);
    wr(16'h008, 32'h0);
    for (int ring = 0; ring < 2; ring++) begin
      setup_value = '{32'h0004_0000 + 32'(32 * ring), 32'h0000_0001, 32'h2};
      for (int word = 0; word < 3; word++) begin
        ring_in_use(ring);
        wr(16'(16'h140 + 32 * ring + 4 * word), setup_value[word]);
        expect_read(16'(16'h14c + 32 * ring), 32'h0,
                    $sformatf("%s producer index after set-up word %0d", ring_name[ring], word));
        expect_read(16'(16'h150 + 32 * ring), 32'h0,
                    $sformatf("%s consumer index after set-up word %0d", ring_name[ring], word));
        check_outputs();
      end

      // refused set-ups: not quiescent, size 0, no strobes
      ring_in_use(ring);
      set_status(1'b1, 1'b1, 1'b0);
      wr(16'(16'h148 + 32 * ring), 32'h3);
      set_status(1'b1, 1'b1, 1'b1);
      wr(16'(16'h148 + 32 * ring), 32'h0);
      wr(16'(16'h140 + 32 * ring), 32'h0008_0000, 4'h0);
      expect_read(16'(16'h14c + 32 * ring), 32'd271, "producer index after refused set-ups");
      expect_read(16'(16'h150 + 32 * ring), 32'd254, "consumer index after refused set-ups");
      check_outputs();
    end

    // a free-ring event on offer keeps the block from quiescent
    @(negedge clk);
    ctx_evt_valid <= 1'b1;
    m_quiet_units = 1'b0;
    repeat (2) @(negedge clk);
    rd(16'h00c);
    wr(16'h148, 32'h3);
    wr(16'h168, 32'h3);
    @(negedge clk);
    ctx_evt_valid <= 1'b0;
    m_quiet_units = 1'b1;
    repeat (2) @(negedge clk);
    rd(16'h00c);
    check_outputs();

    // the free ring keeps its indices
    wr(16'h18c, 32'd300);
    @(negedge clk);
    ctx_free_cons <= 16'd290;
    for (int word = 0; word < 3; word++) begin
      wr(16'(16'h180 + 4 * word), 32'h3);
      expect_read(16'h18c, 32'd300, "free ring producer index after its set-up");
      expect_read(16'h190, 32'd290, "free ring consumer index after its set-up");
    end
    check_outputs();

    // a consumer index read or a producer index read meeting a set-up
    for (int offset = -4; offset <= 4; offset++) begin
      ring_in_use(0);
      meet_access(16'h150, 16'h148, 32'(offset + 5), offset);
      ring_in_use(1);
      meet_access(16'h16c, 16'h160, 32'(offset + 8) << 4, offset);
    end
    check_outputs();
    $display("tb_mdk_csr: ring set-ups, %0d completion and %0d event restarts", seen_restart[0],
             seen_restart[1]);
  endtask

  task automatic test_error_log_full();
    int room;
    reset_block(1'b0);
    set_status(1'b1, 1'b1, 1'b1);
    full_expected.delete();
    full_overflow = 0;
    expect_log_state("empty log after reset");

    // ten at once enter in unit order, then ten more with room for six
    full_reports('1, 0, ERRLOG_ENTRIES);
    full_reports('1, 1, ERRLOG_ENTRIES - full_expected.size());
    if (full_expected.size() != ERRLOG_ENTRIES || full_overflow != 4)
      $fatal(1, "full log case: %0d kept and %0d lost", full_expected.size(), full_overflow);
    if (!csr_errlog_pending) $fatal(1, "csr_errlog_pending low with the log full");

    // every unit alone, then all ten in one cycle, on the full log
    for (int u = 0; u < SOURCES; u++) full_reports(SOURCES'(1) << u, 2 + u, 0);
    full_reports('1, 12, 0);
    expect_log_state("full log after 24 lost reports");
    expect_log_state("full log read twice");
    check_outputs();

    // a pop makes room for exactly one report, at the tail
    wr(16'h1cc, 32'h0);
    void'(full_expected.pop_front());
    expect_log_state("full log after one pop");
    room = ERRLOG_ENTRIES - full_expected.size();
    full_reports(10'b00_0010_0001, 13, room);
    expect_log_state("log refilled after one pop");

    // every entry in arrival order
    while (full_expected.size() != 0) begin
      expect_log_state("full log read back");
      wr(16'h1cc, 32'h5a5a_5a5a);
      void'(full_expected.pop_front());
    end
    expect_log_state("log emptied by pops");
    if (log_q.size() != 0 || m_overflow != 16'(full_overflow))
      $fatal(1, "error log model: %0d entries and overflow %0d, expected none and %0d",
             log_q.size(), m_overflow, full_overflow);
    check_outputs();
    $display("tb_mdk_csr: error log filled to %0d entries, %0d reports counted as overflow",
             ERRLOG_ENTRIES, full_overflow);
  endtask

  initial begin
    #0.5 rst_n <= 1'b0;
    idle_port();
    bcm_tbl_ack <= 1'b0;
    pair_tbl_ack <= 1'b0;
    cnt_tbl_ack <= 1'b0;
    bcm_tbl_perr <= 1'b0;
    pair_tbl_perr <= 1'b0;
    cnt_tbl_perr <= 1'b0;
    cnt_tbl_rdata <= '0;
    sweep_done <= '0;
    unit_idle <= '1;
    {ctx_quiet, axw_idle, rng_idle} <= 3'b111;
    ctx_evt_valid <= 1'b0;
    {ctx_flush_busy, ctx_pf_stopped, cnt_drain_busy, axw_stopped} <= 4'b0;
    axw_werr_addr <= '0;
    ctx_free_cons <= '0;
    rng_cpl_prod <= '0;
    rng_evt_prod <= '0;
    rng_irq_status <= '0;
    rec_pulse <= '0;
    err_valid <= '0;
    err_dropped <= '0;
    err_axw_lost <= '0;
    err_src <= '0;
    err_index <= '0;
    err_seq <= '0;
    for (int t = 0; t < 5; t++)
    for (int i = 0; i < 1024; i++)
    for (int w = 0; w < MDK_TBL_WORDS; w++) tbl_mem[t][i][32*w+:32] = main_random.next();
    build_addrs();
    reset_model();
    fork
      table_responder();
    join_none
    repeat (3) @(negedge clk);
    reset_block(1'b1);

    test_reset_values();
    test_access_rules();
    test_inputs();
    test_table_window();
    test_error_log();
    test_reset_midtraffic();
    test_scrub_tick();
    test_read_write_meet();
    test_ring_setup();
    test_command_word();
    test_busy_at_response();
    test_error_log_full();

    $display("tb_mdk_csr: %0d checks, %0d writes (%0d refused), %0d reads, %0d table commands",
             checks, writes_done, refusals, reads_done, tbl_requests);
    $display("TEST PASSED");
    $finish;
  end

endmodule
