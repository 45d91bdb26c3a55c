module mdk_ing_cover (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    csr_rs_bases,
    ing_rec_malformed
);
  `include "mdk_build.vh"
  `include "mdk_record.vh"

  localparam [7:0] MAGIC = 8'h4d;
  localparam [7:0] VERSION = 8'h01;
  localparam integer BEAT_BYTES = 32;
  localparam integer COUNT_W = 16;
  localparam integer BEATS_W = 12;

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  input wire s_axis_tready;
  input wire [255:0] s_axis_tdata;
  input wire [31:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire [MDK_POS_W-1:0] csr_rs_bases;
  input wire ing_rec_malformed;

  wire beat = s_axis_tvalid && s_axis_tready;
  wire [COUNT_W-1:0] header_count = s_axis_tdata[31:16];
  wire [BEATS_W-1:0] record_beats = BEATS_W'((32'(csr_rs_bases) + 2 * BEAT_BYTES - 1) / BEAT_BYTES);

  // record framing as sent
  reg in_record;
  reg [BEATS_W-1:0] beat_number;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_record <= 1'b0;
      beat_number <= '0;
    end else if (beat) begin
      in_record <= !s_axis_tlast;
      beat_number <= s_axis_tlast ? '0 : beat_number + 1'b1;
    end
  end

  wire first_beat = beat && !in_record;
  wire header_good = s_axis_tdata[7:0] == MAGIC && s_axis_tdata[15:8] == VERSION;

  // malformed records by kind
  c_bad_magic : cover property (@(posedge clk) disable iff (!rst_n)
      first_beat && s_axis_tdata[7:0] != MAGIC);
  c_bad_version : cover property (@(posedge clk) disable iff (!rst_n)
      first_beat && s_axis_tdata[7:0] == MAGIC && s_axis_tdata[15:8] != VERSION);
  c_bad_base_count : cover property (@(posedge clk) disable iff (!rst_n)
      first_beat && header_good && 32'(header_count) != 32'(csr_rs_bases));
  c_bad_keep : cover property (@(posedge clk) disable iff (!rst_n)
      beat && s_axis_tkeep != '1);
  c_early_tlast : cover property (@(posedge clk) disable iff (!rst_n)
      beat && in_record && s_axis_tlast && beat_number + 1'b1 < record_beats);
  c_late_tlast : cover property (@(posedge clk) disable iff (!rst_n)
      beat && in_record && !s_axis_tlast && beat_number + 1'b1 == record_beats);
  c_malformed : cover property (@(posedge clk) disable iff (!rst_n) ing_rec_malformed);
endmodule
