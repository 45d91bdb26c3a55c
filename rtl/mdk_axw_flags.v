module mdk_axw_flags (
    clk,
    rst_n,
    flag_wr,
    flag_wr_value,
    flag_wr_ptr,
    flag_rd_ptr,
    flag_rd_value
);

  `include "mdk_build.vh"

  localparam integer PTR_W = MDK_TRK_W + 1;
  localparam integer SLOT_W = (MDK_TRK_W > 4) ? 4 : MDK_TRK_W - 1;
  localparam integer SLOTS = 1 << SLOT_W;
  localparam integer GROUP_W = MDK_TRK_W - SLOT_W;
  localparam integer GROUPS = 1 << GROUP_W;

  input wire clk;
  input wire rst_n;

  // writes in index order
  input wire flag_wr;
  input wire flag_wr_value;
  input wire [PTR_W-1:0] flag_wr_ptr;

  // reads of written entries only
  input wire [PTR_W-1:0] flag_rd_ptr;
  output wire flag_rd_value;

  wire [  SLOTS-1:0] stage_q;
  reg  [  SLOTS-1:0] stage_d;
  wire               group_done;
  wire [  SLOTS-1:0] group_q    [0:GROUPS-1];
  wire               rd_staged;
  wire [GROUP_W-1:0] rd_group;
  wire [ SLOT_W-1:0] rd_slot;

  // A group of flags (16 at full size) is collected in the stage and copied
  // out whole, so the group registers need no per-bit load multiplexer.
  always @(*) begin
    stage_d = stage_q;
    stage_d[flag_wr_ptr[SLOT_W-1:0]] = flag_wr_value;
  end

  mdk_greg #(
      .WIDTH(SLOTS),
      .RESET(0)
  ) u_stage (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(flag_wr),
      .reg_d (stage_d),
      .reg_q (stage_q)
  );

  assign group_done = flag_wr && &flag_wr_ptr[SLOT_W-1:0];

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : gen_group
      mdk_greg #(
          .WIDTH(SLOTS),
          .RESET(0)
      ) u_group (
          .clk   (clk),
          .rst_n (rst_n),
          .reg_en(group_done && flag_wr_ptr[MDK_TRK_W-1:SLOT_W] == group[GROUP_W-1:0]),
          .reg_d (stage_d),
          .reg_q (group_q[group])
      );
    end
  endgenerate

  // The lap bit keeps an entry one lap behind the writer out of the stage.
  assign rd_staged = flag_rd_ptr[PTR_W-1:SLOT_W] == flag_wr_ptr[PTR_W-1:SLOT_W];
  assign rd_group = flag_rd_ptr[MDK_TRK_W-1:SLOT_W];
  assign rd_slot = flag_rd_ptr[SLOT_W-1:0];
  assign flag_rd_value = rd_staged ? stage_q[rd_slot] : group_q[rd_group][rd_slot];

endmodule
