// backdoor reads of the synthesized netlist
// Sample rows come from the counter macros, three 32-bit columns of one macro
// row. The undetermined and quarantine rows are flops, which keep their
// register names in the netlist and are read at their inverted outputs.
task automatic read_counter_row(input int ctx, output logic [MDK_CR_DATA_W-1:0] row);
  logic [95:0] raw;
  if (ctx < MDK_SAMPLES) begin
    raw = {u_dut.\u_cnt.u_rows.gen_row[0].gen_col[2].gen_macro.u_macro .u_model.peek(ctx),
           u_dut.\u_cnt.u_rows.gen_row[0].gen_col[1].gen_macro.u_macro .u_model.peek(ctx),
           u_dut.\u_cnt.u_rows.gen_row[0].gen_col[0].gen_macro.u_macro .u_model.peek(ctx)};
  end else if (ctx == MDK_CTX_UNDET) begin
    raw = 96'(~{
      u_dut.\u_cnt.cnt_undet_row[67]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[66]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[65]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[64]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[63]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[62]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[61]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[60]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[59]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[58]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[57]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[56]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[55]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[54]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[53]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[52]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[51]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[50]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[49]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[48]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[47]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[46]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[45]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[44]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[43]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[42]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[41]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[40]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[39]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[38]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[37]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[36]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[35]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[34]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[33]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[32]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[31]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[30]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[29]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[28]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[27]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[26]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[25]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[24]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[23]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[22]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[21]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[20]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[19]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[18]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[17]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[16]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[15]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[14]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[13]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[12]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[11]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[10]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[9]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[8]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[7]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[6]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[5]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[4]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[3]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[2]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_undet_row[1]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_undet_row[0]$_DFFE_PN0P_ .QN
    });
  end else begin
    raw = 96'(~{
      u_dut.\u_cnt.cnt_quar_row[67]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[66]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[65]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[64]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[63]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[62]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[61]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[60]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[59]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[58]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[57]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[56]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[55]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[54]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[53]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[52]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[51]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[50]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[49]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[48]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[47]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[46]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[45]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[44]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[43]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[42]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[41]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[40]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[39]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[38]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[37]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[36]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[35]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[34]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[33]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[32]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[31]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[30]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[29]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[28]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[27]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[26]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[25]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[24]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[23]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[22]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[21]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[20]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[19]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[18]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[17]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[16]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[15]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[14]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[13]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[12]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[11]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[10]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[9]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[8]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[7]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[6]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[5]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[4]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[3]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[2]$_DFFE_PN0P_ .QN,
      u_dut.\u_cnt.cnt_quar_row[1]$_DFFE_PN0P_ .QN, u_dut.\u_cnt.cnt_quar_row[0]$_DFFE_PN0P_ .QN
    });
  end
  row = raw[MDK_CR_DATA_W-1:0];
endtask

// Upsets need the RTL's RAM models, so the upset kinds run on the RTL only.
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
