module mdk_ing (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    csr_run,
    csr_sweeps_done,
    csr_rs_bases,
    rbuf_in_ready,
    ing_beat_valid,
    ing_beat_data,
    ing_beat_sop,
    ing_beat_eop,
    ing_beat_num,
    ing_rec_abort,
    ing_rec_seq,
    ing_rec_in,
    ing_rec_malformed,
    ing_idle
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"

  localparam integer BYTE_W = 8;
  localparam integer HDR_BASES_W = 16;
  localparam integer LAST_W = MDK_BEAT_NUM_W + 1;
  localparam integer SETTLE_W = 5;
  localparam integer LANE_SEL_W = 5;
  localparam integer LAST_MIN = MDK_REC_MIN_BEATS - 1;
  localparam integer LAST_MAX = MDK_REC_MAX_BEATS - 1;
  localparam [SETTLE_W-1:0] SETTLE_DONE = {SETTLE_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // record stream
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [MDK_DATA_W-1:0] s_axis_tdata;
  input wire [MDK_KEEP_W-1:0] s_axis_tkeep;
  input wire s_axis_tlast;

  // configuration
  input wire csr_run;
  input wire csr_sweeps_done;
  input wire [MDK_POS_W-1:0] csr_rs_bases;

  // checked beats
  input wire rbuf_in_ready;
  output reg ing_beat_valid;
  output reg [MDK_BEAT_W-1:0] ing_beat_data;
  output reg ing_beat_sop;
  output reg ing_beat_eop;
  output reg [MDK_BEAT_NUM_W-1:0] ing_beat_num;
  output reg ing_rec_abort;
  output wire [MDK_SEQ_W-1:0] ing_rec_seq;
  output reg ing_rec_in;
  output reg ing_rec_malformed;
  output wire ing_idle;

  // record geometry
  reg     [     MDK_POS_W-1:0] ing_cfg_bases;
  reg     [        LAST_W-1:0] ing_cfg_last;
  reg                          ing_cfg_len_ok;
  wire    [        LAST_W-1:0] ing_last_calc;

  // run settle and ready
  reg     [      SETTLE_W-1:0] ing_run_settle;
  reg                          ing_tready;

  // record state
  reg                          ing_open;
  reg                          ing_discard;
  reg     [MDK_BEAT_NUM_W-1:0] ing_next_num;
  wire                         ing_accept;
  wire                         ing_first;
  wire    [MDK_BEAT_NUM_W-1:0] ing_num;
  wire                         ing_hdr_ok;
  wire                         ing_keep_ok;
  wire                         ing_last_ok;
  wire                         ing_beat_ok;
  wire                         ing_good;
  wire                         ing_bad;
  wire                         ing_open_next;
  wire                         ing_discard_next;
  integer                      lane;

  // the last beat number is ceil(bases / 32), because the header takes one
  // beat. geometry outside 4 to 32 beats makes every record malformed
  assign ing_last_calc = {1'b0, csr_rs_bases[MDK_POS_W-1:LANE_SEL_W]} +
      {{(LAST_W - 1) {1'b0}}, |csr_rs_bases[LANE_SEL_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_cfg_bases  <= {MDK_POS_W{1'b0}};
      ing_cfg_last   <= {LAST_W{1'b0}};
      ing_cfg_len_ok <= 1'b0;
    end else begin
      ing_cfg_bases <= csr_rs_bases;
      ing_cfg_last <= ing_last_calc;
      ing_cfg_len_ok <= (ing_last_calc >= LAST_MIN[LAST_W-1:0]) &&
          (ing_last_calc <= LAST_MAX[LAST_W-1:0]);
    end
  end

  // the port opens only after the run bit has been high for 31 cycles, so
  // that configuration derived from the read structure in other units has
  // settled before the first beat reaches them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_run_settle <= {SETTLE_W{1'b0}};
    end else if (!csr_run) begin
      ing_run_settle <= {SETTLE_W{1'b0}};
    end else if (ing_run_settle != SETTLE_DONE) begin
      ing_run_settle <= ing_run_settle + 1'b1;
    end
  end

  // beat checks
  assign ing_accept = s_axis_tvalid && ing_tready;
  assign ing_first = !ing_open && !ing_discard;
  assign ing_num = ing_first ? {MDK_BEAT_NUM_W{1'b0}} : ing_next_num;

  assign ing_hdr_ok = (s_axis_tdata[BYTE_W*MDK_HDR_MAGIC+:BYTE_W] == MDK_MAGIC) &&
      (s_axis_tdata[BYTE_W*MDK_HDR_VERSION+:BYTE_W] == MDK_VERSION) &&
      (s_axis_tdata[BYTE_W*MDK_HDR_BASES+:HDR_BASES_W] ==
       {{(HDR_BASES_W - MDK_POS_W) {1'b0}}, ing_cfg_bases}) && ing_cfg_len_ok;
  assign ing_keep_ok = &s_axis_tkeep;
  assign ing_last_ok = s_axis_tlast == ({1'b0, ing_num} == ing_cfg_last);
  assign ing_beat_ok = ing_keep_ok && ing_last_ok && (!ing_first || ing_hdr_ok);

  assign ing_good = ing_accept && !ing_discard && ing_beat_ok;
  assign ing_bad = ing_accept && !ing_discard && !ing_beat_ok;

  // record state
  assign ing_open_next = ing_good ? !s_axis_tlast : (ing_open && !ing_bad);
  assign ing_discard_next = (ing_accept && s_axis_tlast) ? 1'b0 : (ing_discard || ing_bad);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_open     <= 1'b0;
      ing_discard  <= 1'b0;
      ing_next_num <= {MDK_BEAT_NUM_W{1'b0}};
    end else begin
      ing_open    <= ing_open_next;
      ing_discard <= ing_discard_next;
      if (ing_good) ing_next_num <= ing_num + 1'b1;
    end
  end

  // the record store sizes its ready for this extra cycle, so the registered
  // ready may lag it by one clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_tready <= 1'b0;
    end else begin
      ing_tready <= csr_sweeps_done && rbuf_in_ready &&
          ((csr_run && ing_run_settle == SETTLE_DONE) || ing_open_next || ing_discard_next);
    end
  end

  assign s_axis_tready = ing_tready;

  // beat and record pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_beat_valid    <= 1'b0;
      ing_beat_sop      <= 1'b0;
      ing_beat_eop      <= 1'b0;
      ing_beat_num      <= {MDK_BEAT_NUM_W{1'b0}};
      ing_rec_abort     <= 1'b0;
      ing_rec_in        <= 1'b0;
      ing_rec_malformed <= 1'b0;
    end else begin
      ing_beat_valid    <= ing_good;
      ing_beat_sop      <= ing_good && ing_first;
      ing_beat_eop      <= ing_good && s_axis_tlast;
      ing_rec_abort     <= ing_bad && ing_open;
      ing_rec_in        <= ing_accept && s_axis_tlast;
      ing_rec_malformed <= ing_accept && s_axis_tlast && !ing_good;
      if (ing_good) ing_beat_num <= ing_num;
    end
  end

  // lanes with odd parity
  always @(posedge clk) begin
    for (lane = 0; lane < MDK_LANES; lane = lane + 1) begin
      ing_beat_data[MDK_LANE_W*lane+:MDK_LANE_W] <= {
        ~^s_axis_tdata[BYTE_W*lane+:BYTE_W], s_axis_tdata[BYTE_W*lane+:BYTE_W]
      };
    end
  end

  // good record sequence
  mdk_greg #(
      .WIDTH(MDK_SEQ_W)
  ) u_rec_seq (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(ing_beat_valid && ing_beat_eop),
      .reg_d (ing_rec_seq + 1'b1),
      .reg_q (ing_rec_seq)
  );

  assign ing_idle = !ing_tready && !ing_open && !ing_discard && !ing_beat_valid &&
      !ing_rec_abort && !ing_rec_in;

endmodule
