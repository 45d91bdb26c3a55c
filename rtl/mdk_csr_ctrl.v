module mdk_csr_ctrl (
    clk,
    rst_n,
    csr_wr_strobe,
    csr_w_data,
    csr_sweeps_done,
    csr_count_pulse,
    csr_run,
    csr_cmd_drain,
    csr_cmd_flush,
    csr_cmd_resume,
    csr_cmd_ss_clear,
    csr_irq_enable,
    csr_irq_clear,
    csr_irq_count,
    csr_irq_timeout,
    csr_scrub_enable,
    csr_scrub_interval,
    csr_scrub_tick,
    csr_counters
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"

  `include "mdk_csr_map.vh"
  localparam integer SCRUB_COUNT_W = MDK_SCRUB_INTERVAL_W + 2;
  localparam [SCRUB_W-1:0] SCRUB_RESET = {{MDK_SCRUB_INTERVAL_W{1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  // accepted writes
  input wire [WR_W-1:0] csr_wr_strobe;
  input wire [DATA_W-1:0] csr_w_data;

  // status and record pulses
  input wire csr_sweeps_done;
  input wire [COUNTERS-1:0] csr_count_pulse;

  // control and commands
  output reg csr_run;
  output reg csr_cmd_drain;
  output reg csr_cmd_flush;
  output reg csr_cmd_resume;
  output reg csr_cmd_ss_clear;

  // interrupt
  output wire [MDK_IRQ_W-1:0] csr_irq_enable;
  output reg [MDK_IRQ_W-1:0] csr_irq_clear;
  output wire [IRQ_REG_W-1:0] csr_irq_count;
  output wire [IRQ_REG_W-1:0] csr_irq_timeout;

  // patrol scrub
  output wire csr_scrub_enable;
  output wire [MDK_SCRUB_INTERVAL_W-1:0] csr_scrub_interval;
  output reg csr_scrub_tick;

  // global counters
  output wire [COUNTERS*DATA_W-1:0] csr_counters;

  wire [SCRUB_W-1:0] ctrl_scrub_q;
  reg [SCRUB_COUNT_W-1:0] ctrl_scrub_count;
  wire ctrl_scrub_step_end;
  reg [DATA_W-1:0] ctrl_counter[0:COUNTERS-1];

  // run bit and command pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_run          <= 1'b0;
      csr_cmd_drain    <= 1'b0;
      csr_cmd_flush    <= 1'b0;
      csr_cmd_resume   <= 1'b0;
      csr_cmd_ss_clear <= 1'b0;
      csr_irq_clear    <= {MDK_IRQ_W{1'b0}};
    end else begin
      if (csr_wr_strobe[WR_CTRL]) csr_run <= csr_w_data[MDK_CTRL_RUN];
      csr_cmd_drain <= csr_wr_strobe[WR_CMD] && csr_w_data[MDK_CMD_DRAIN];
      csr_cmd_flush <= csr_wr_strobe[WR_CMD] && csr_w_data[MDK_CMD_FLUSH];
      csr_cmd_resume <= csr_wr_strobe[WR_CMD] && csr_w_data[MDK_CMD_RESUME];
      csr_cmd_ss_clear <= csr_wr_strobe[WR_CMD] && csr_w_data[MDK_CMD_SS_CLEAR];
      csr_irq_clear <= csr_wr_strobe[WR_IRQ_STATUS] ? csr_w_data[MDK_IRQ_W-1:0] : {MDK_IRQ_W{1'b0}};
    end
  end

  // interrupt registers
  mdk_greg #(
      .WIDTH(MDK_IRQ_W)
  ) u_irq_enable (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(csr_wr_strobe[WR_IRQ_ENABLE]),
      .reg_d (csr_w_data[MDK_IRQ_W-1:0]),
      .reg_q (csr_irq_enable)
  );

  mdk_greg #(
      .WIDTH(IRQ_REG_W)
  ) u_irq_count (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(csr_wr_strobe[WR_IRQ_COUNT]),
      .reg_d (csr_w_data[IRQ_REG_W-1:0]),
      .reg_q (csr_irq_count)
  );

  mdk_greg #(
      .WIDTH(IRQ_REG_W)
  ) u_irq_timeout (
      .clk   (clk),
      .rst_n (rst_n),
      .reg_en(csr_wr_strobe[WR_IRQ_TIMEOUT]),
      .reg_d (csr_w_data[IRQ_REG_W-1:0]),
      .reg_q (csr_irq_timeout)
  );

  // patrol scrub pace
  mdk_greg #(
      .WIDTH(SCRUB_W),
      .RESET_VALUE(SCRUB_RESET)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .reg_en(csr_wr_strobe[WR_SCRUB]),
      .reg_d({
        csr_w_data[MDK_SCRUB_INTERVAL_LSB+:MDK_SCRUB_INTERVAL_W], csr_w_data[MDK_SCRUB_ENABLE]
      }),
      .reg_q(ctrl_scrub_q)
  );

  assign csr_scrub_enable = ctrl_scrub_q[0];
  assign csr_scrub_interval = ctrl_scrub_q[SCRUB_W-1:1];
  assign ctrl_scrub_step_end = (ctrl_scrub_count == {csr_scrub_interval, 2'b11});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_scrub_count <= {SCRUB_COUNT_W{1'b0}};
      csr_scrub_tick   <= 1'b0;
    end else if (!csr_scrub_enable || !csr_sweeps_done || csr_wr_strobe[WR_SCRUB]) begin
      ctrl_scrub_count <= {SCRUB_COUNT_W{1'b0}};
      csr_scrub_tick   <= 1'b0;
    end else begin
      ctrl_scrub_count <= ctrl_scrub_step_end ? {SCRUB_COUNT_W{1'b0}} : ctrl_scrub_count + 1'b1;
      csr_scrub_tick   <= ctrl_scrub_step_end;
    end
  end

  // global counters add their pulse every cycle. a gate would save nothing
  // here because the adder is needed either way
  genvar count;
  generate
    for (count = 0; count < COUNTERS; count = count + 1) begin : g_count
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) ctrl_counter[count] <= {DATA_W{1'b0}};
        else
          ctrl_counter[count] <= ctrl_counter[count] + {{DATA_W - 1{1'b0}}, csr_count_pulse[count]};
      end

      assign csr_counters[DATA_W*count+:DATA_W] = ctrl_counter[count];
    end
  endgenerate

endmodule
