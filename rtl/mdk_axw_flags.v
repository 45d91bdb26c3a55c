module mdk_axw_flags (
    clk,
    rst_n,
    flag_wr,
    flag_wr_value,
    flag_wr_ptr,
    flag_rd_ptr,
    flag_rd_step,
    flag_rd_value,
    flag_rd_perr,
    flag_rd_row
);

  `include "mdk_build.vh"

  localparam integer PTR_W = MDK_TRK_W + 1;
  localparam integer SLOT_W = (MDK_TRK_W > 4) ? 4 : MDK_TRK_W - 1;
  localparam integer SLOTS = 1 << SLOT_W;
  localparam integer GROUP_W = MDK_TRK_W - SLOT_W;
  localparam integer GROUPS = 1 << GROUP_W;
  localparam integer BYTE_W = 8;
  localparam integer BYTE_SHIFT = 3;
  localparam integer PAR_W = (SLOTS + BYTE_W - 1) / BYTE_W;

  input wire clk;
  input wire rst_n;

  // writes in index order
  input wire flag_wr;
  input wire flag_wr_value;
  input wire [PTR_W-1:0] flag_wr_ptr;

  // reads of written entries only, in index order
  input wire [PTR_W-1:0] flag_rd_ptr;
  input wire flag_rd_step;
  output wire flag_rd_value;

  // a read from a row that failed its parity check, once per pass of the row
  output wire flag_rd_perr;
  output wire [GROUP_W-1:0] flag_rd_row;

  wire    [  SLOTS-1:0] stage_q;
  reg     [  SLOTS-1:0] stage_d;
  reg                   ram_fresh;
  wire                  group_done;
  wire    [GROUP_W-1:0] wr_group;
  wire    [GROUP_W-1:0] rd_group;
  wire    [ SLOT_W-1:0] rd_slot;
  wire    [  PTR_W-1:0] ahead_ptr;
  wire    [GROUP_W-1:0] ahead_group;
  wire    [GROUP_W-1:0] ahead_next_group;
  wire    [ SLOT_W-1:0] ahead_slot;
  wire                  ahead_staged;
  wire                  ahead_bad;
  wire                  ahead_value;
  wire                  write_ahead;
  wire                  write_head;
  reg     [  PAR_W-1:0] stage_parity;
  wire    [  SLOTS-1:0] ram_rdata;
  wire    [  PAR_W-1:0] ram_rparity;
  reg     [  PAR_W-1:0] ram_byte_bad;
  reg     [  SLOTS-1:0] slot_bad;
  reg                   rd_value;
  reg                   rd_bad;
  reg                   rd_logged;
  integer               parity_bit;
  integer               check_bit;
  integer               slot;

  // a group of flags (16 at full size) is collected in the stage and written
  // whole as one row of the register file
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
  assign wr_group = flag_wr_ptr[MDK_TRK_W-1:SLOT_W];

  // the row of the entry after the reader is read every cycle, so that its
  // flag is checked and held in a flop by the time the reader steps onto it
  assign rd_group = flag_rd_ptr[MDK_TRK_W-1:SLOT_W];
  assign rd_slot = flag_rd_ptr[SLOT_W-1:0];
  assign ahead_ptr = flag_rd_ptr + 1'b1;
  assign ahead_group = ahead_ptr[MDK_TRK_W-1:SLOT_W];
  assign ahead_slot = ahead_ptr[SLOT_W-1:0];
  assign ahead_next_group = (flag_rd_step && &ahead_slot) ? ahead_group + 1'b1 : ahead_group;

  // row parity, one bit per 8 flags
  always @(*) begin
    stage_parity = {PAR_W{1'b1}};
    for (parity_bit = 0; parity_bit < SLOTS; parity_bit = parity_bit + 1) begin
      stage_parity[parity_bit>>BYTE_SHIFT] = stage_parity[parity_bit>>BYTE_SHIFT]
          ^ stage_d[parity_bit];
    end
  end

  mdk_ram_1r1w #(
      .WIDTH (SLOTS + PAR_W),
      .DEPTH (GROUPS),
      .ADDR_W(GROUP_W),
      .MACRO ("fakeregfile_64x64")
  ) u_flag_ram (
      .clk      (clk),
      .ram_wen  (group_done),
      .ram_waddr(wr_group),
      .ram_wdata({stage_parity, stage_d}),
      .ram_ren  (1'b1),
      .ram_raddr(ahead_next_group),
      .ram_rdata({ram_rparity, ram_rdata})
  );

  // a row read on the edge that writes it is not valid. the stage still holds
  // that group in the next cycle, so it is read from there instead
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ram_fresh <= 1'b0;
    else ram_fresh <= group_done && ahead_next_group == wr_group;
  end

  // the lap bit keeps an entry one lap behind the writer out of the stage
  assign ahead_staged = ram_fresh || ahead_ptr[PTR_W-1:SLOT_W] == flag_wr_ptr[PTR_W-1:SLOT_W];

  always @(*) begin
    ram_byte_bad = ~ram_rparity;
    for (check_bit = 0; check_bit < SLOTS; check_bit = check_bit + 1) begin
      ram_byte_bad[check_bit>>BYTE_SHIFT] = ram_byte_bad[check_bit>>BYTE_SHIFT]
          ^ ram_rdata[check_bit];
    end
  end

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) slot_bad[slot] = ram_byte_bad[slot>>BYTE_SHIFT];
  end

  // a flag whose byte fails its check reads as set, so no error is lost
  assign ahead_bad   = !ahead_staged && slot_bad[ahead_slot];
  assign ahead_value = ahead_staged ? stage_q[ahead_slot] : ram_rdata[ahead_slot] || ahead_bad;

  // read register. an entry that is not yet written when the reader reaches
  // it is loaded as its flag is written
  assign write_ahead = flag_wr && flag_wr_ptr == ahead_ptr;
  assign write_head  = flag_wr && flag_wr_ptr == flag_rd_ptr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_value <= 1'b0;
      rd_bad   <= 1'b0;
    end else if (flag_rd_step) begin
      rd_value <= write_ahead ? flag_wr_value : ahead_value;
      rd_bad   <= !write_ahead && ahead_bad;
    end else if (write_head) begin
      rd_value <= flag_wr_value;
      rd_bad   <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_logged <= 1'b0;
    else if (flag_rd_step && &rd_slot) rd_logged <= 1'b0;
    else if (flag_rd_step && rd_bad) rd_logged <= 1'b1;
  end

  assign flag_rd_value = rd_value;
  assign flag_rd_perr  = rd_bad && !rd_logged;
  assign flag_rd_row   = rd_group;

endmodule
