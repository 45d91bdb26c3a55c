// sample rows come from the counter macros, three 32-bit columns of one macro
// row. the undetermined and quarantine rows are flops, which keep their
// register names in the netlist and are read at their inverted outputs
task automatic read_counter_row(input int ctx, output logic [MDK_CR_DATA_W-1:0] row);
  logic [95:0] raw;
  if (ctx < MDK_SAMPLES) begin
    raw = {u_dut.\u_cnt.u_rows.gen_row[0].gen_col[2].gen_macro.u_macro .u_model.peek(ctx),
           u_dut.\u_cnt.u_rows.gen_row[0].gen_col[1].gen_macro.u_macro .u_model.peek(ctx),
           u_dut.\u_cnt.u_rows.gen_row[0].gen_col[0].gen_macro.u_macro .u_model.peek(ctx)};
  end else if (ctx == MDK_CTX_UNDET) begin
    raw = 96'(~{
      u_dut.\u_cnt.u_undet_row.reg_q[67]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[66]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[65]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[64]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[63]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[62]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[61]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[60]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[59]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[58]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[57]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[56]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[55]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[54]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[53]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[52]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[51]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[50]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[49]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[48]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[47]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[46]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[45]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[44]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[43]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[42]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[41]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[40]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[39]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[38]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[37]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[36]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[35]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[34]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[33]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[32]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[31]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[30]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[29]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[28]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[27]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[26]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[25]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[24]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[23]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[22]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[21]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[20]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[19]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[18]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[17]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[16]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[15]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[14]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[13]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[12]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[11]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[10]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[9]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[8]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[7]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[6]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[5]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[4]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[3]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[2]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[1]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_undet_row.reg_q[0]$_DFF_PN0_ .QN
    });
  end else begin
    raw = 96'(~{
      u_dut.\u_cnt.u_quar_row.reg_q[67]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[66]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[65]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[64]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[63]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[62]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[61]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[60]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[59]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[58]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[57]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[56]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[55]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[54]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[53]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[52]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[51]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[50]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[49]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[48]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[47]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[46]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[45]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[44]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[43]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[42]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[41]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[40]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[39]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[38]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[37]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[36]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[35]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[34]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[33]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[32]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[31]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[30]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[29]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[28]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[27]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[26]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[25]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[24]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[23]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[22]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[21]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[20]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[19]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[18]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[17]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[16]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[15]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[14]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[13]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[12]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[11]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[10]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[9]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[8]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[7]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[6]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[5]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[4]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[3]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[2]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[1]$_DFF_PN0_ .QN,
      u_dut.\u_cnt.u_quar_row.reg_q[0]$_DFF_PN0_ .QN
    });
  end
  row = raw[MDK_CR_DATA_W-1:0];
endtask

// upsets need the RTL's RAM models, so the upset kinds run on the RTL only
task automatic flip_context_bit(input int ctx, input int bit_index);
  $fatal(1, "no context upsets on the netlist");
endtask

task automatic flip_counter_bit(input int ctx, input int bit_index);
  $fatal(1, "no counter upsets on the netlist");
endtask

task automatic flip_prefetch_bit(input int position, input longint free_base, input int bit_index);
  $fatal(1, "no prefetch upsets on the netlist");
endtask

task automatic flip_bucket_bit(input int table_sel, input int bucket, input int bit_index);
  $fatal(1, "no bucket upsets on the netlist");
endtask

task automatic flip_store_bit(input int row, input int bit_index);
  $fatal(1, "no record store upsets on the netlist");
endtask
