module mdk_axw_wr_m18_check (
    input wire clk,
    input wire rst_n,
    input wire s2_load,
    input wire s2_valid,
    input wire s2_move
);

  reg s2_loaded;
  reg started = 1'b0;

  // the proof starts in reset
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_loaded <= 1'b0;
    else if (s2_load) s2_loaded <= 1'b1;
  end

  always @(*) begin
    if (rst_n) begin
      assert (!s2_move || s2_valid);
      assert (!s2_valid || s2_loaded);
    end
  end

endmodule

bind mdk_axw_wr mdk_axw_wr_m18_check u_m18_check (
    .clk     (clk),
    .rst_n   (rst_n),
    .s2_load (fetch_go && !fetch_release),
    .s2_valid(s2_valid),
    .s2_move (s2_move)
);
