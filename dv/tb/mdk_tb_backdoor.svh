// backdoor reads of state that has no register window
// Counter rows are read from the RAM model and the two register rows, so the
// caller must only use this while the block is idle.
task automatic read_counter_row(input int ctx, output logic [MDK_CR_DATA_W-1:0] row);
  logic [MDK_CR_W-1:0] raw;
  if (ctx < MDK_SAMPLES) raw = u_dut.u_cnt.u_rows.peek(ctx);
  else if (ctx == MDK_CTX_UNDET) raw = u_dut.u_cnt.cnt_undet_row;
  else raw = u_dut.u_cnt.cnt_quar_row;
  row = raw[MDK_CR_DATA_W-1:0];
endtask
