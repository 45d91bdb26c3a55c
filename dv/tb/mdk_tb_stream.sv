module mdk_tb_stream (
    input logic clk,
    input logic rst_n,

    output logic         s_axis_tvalid,
    input  logic         s_axis_tready,
    output logic [255:0] s_axis_tdata,
    output logic [ 31:0] s_axis_tkeep,
    output logic         s_axis_tlast
);

  logic [255:0] beat_data[$];
  logic [31:0] beat_keep[$];
  bit beat_last[$];

  int gap_pct = 0;
  bit playing = 1'b0;
  int stop_after = -1;
  int next_beat = 0;
  int beats_sent = 0;
  int records_sent = 0;

  `include "mdk_tb_random.svh"

  mdk_tb_random gap_random = new("stream gaps");

  initial begin
    s_axis_tvalid <= 1'b0;
    s_axis_tdata <= '0;
    s_axis_tkeep <= '0;
    s_axis_tlast <= 1'b0;
  end

  task automatic load(input string path);
    int file;
    string line;
    int last;
    logic [31:0] keep;
    logic [255:0] data;

    beat_data.delete();
    beat_keep.delete();
    beat_last.delete();
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(line, file) > 0) begin
      if (line.len() < 2 || line.getc(0) == "#") continue;
      if ($sscanf(line, "%h %h %h", last, keep, data) != 3)
        $fatal(1, "%s: bad line %s", path, line);
      beat_data.push_back(data);
      beat_keep.push_back(keep);
      beat_last.push_back(last != 0);
    end
    $fclose(file);
    next_beat = 0;
    beats_sent = 0;
    records_sent = 0;
  endtask

  function automatic int beat_count();
    return beat_data.size();
  endfunction

  function automatic bit done();
    return beats_sent == beat_data.size();
  endfunction

  // beat player
  // the beat on the bus is held until it is taken. a new beat goes up only
  // after a draw against gap_pct, which makes the idle cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_tvalid <= 1'b0;
    end else begin
      bit taken;
      taken = s_axis_tvalid && s_axis_tready;
      if (taken) begin
        beats_sent++;
        if (s_axis_tlast) records_sent++;
      end
      if (!s_axis_tvalid || taken) begin
        if (playing && next_beat < beat_data.size() && beats_sent != stop_after &&
            gap_random.range(99) >= gap_pct) begin
          s_axis_tvalid <= 1'b1;
          s_axis_tdata <= beat_data[next_beat];
          s_axis_tkeep <= beat_keep[next_beat];
          s_axis_tlast <= beat_last[next_beat];
          next_beat++;
        end else begin
          s_axis_tvalid <= 1'b0;
        end
      end
    end
  end

endmodule
