module mdk_axis_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         s_axis_tvalid,
    input wire         s_axis_tready,
    input wire [255:0] s_axis_tdata,
    input wire [ 31:0] s_axis_tkeep,
    input wire         s_axis_tlast
);

  default clocking cb @(posedge clk);
  endclocking

  // reset
  a_no_ready_in_reset :
  assert property (!rst_n |-> !s_axis_tready)
  else $error("%m: tready asserted during reset");

  a_no_ready_after_release :
  assert property (!rst_n ##1 rst_n |-> !s_axis_tready)
  else $error("%m: tready asserted in the first cycle after reset");

  // source rules
  a_valid_held :
  assert property (disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("%m: tvalid dropped before tready");

  a_payload_stable :
  assert property (disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=>
      $stable(s_axis_tdata) && $stable(s_axis_tkeep) && $stable(s_axis_tlast))
  else $error("%m: beat changed while waiting for tready");

endmodule

bind mdk_top mdk_axis_chk u_axis_chk (.*);
