// counter rows are read from the RAM model and the two register rows, so the
// caller must only use this while the block is idle
task automatic read_counter_row(input int ctx, output logic [MDK_CR_DATA_W-1:0] row);
  logic [MDK_CR_W-1:0] raw;

  fork
    begin
      if (ctx < MDK_SAMPLES) raw = u_dut.u_cnt.u_rows.peek(ctx);
      else if (ctx == MDK_CTX_UNDET) raw = u_dut.u_cnt.cnt_undet_row;
      else raw = u_dut.u_cnt.cnt_quar_row;
      row = raw[MDK_CR_DATA_W-1:0];
    end
  join
endtask

// single-bit upsets in RAM contents, for the fault tests
task automatic flip_context_bit(input int ctx, input int bit_index);
  fork
    begin
      u_dut.u_ctx.u_entries.flip_bit(ctx, bit_index);
    end
  join
endtask

task automatic flip_counter_bit(input int ctx, input int bit_index);
  fork
    begin
      u_dut.u_cnt.u_rows.flip_bit(ctx, bit_index);
    end
  join
endtask

// prefetch position p sits in bank (p + free ring base bits 4:3) mod 4, row p / 4
task automatic flip_prefetch_bit(input int position, input longint free_base, input int bit_index);
  int bank;
  int row;

  fork
    begin
      bank = int'((free_base >> 3) + position) & 3;
      row  = (position >> 2) & 63;
      case (bank)
        0: u_dut.u_ctx.u_prefetch.gen_bank[0].u_bank.flip_bit(row, bit_index);
        1: u_dut.u_ctx.u_prefetch.gen_bank[1].u_bank.flip_bit(row, bit_index);
        2: u_dut.u_ctx.u_prefetch.gen_bank[2].u_bank.flip_bit(row, bit_index);
        default: u_dut.u_ctx.u_prefetch.gen_bank[3].u_bank.flip_bit(row, bit_index);
      endcase
    end
  join
endtask

task automatic flip_bucket_bit(input int table_sel, input int bucket, input int bit_index);
  fork
    begin
      case (table_sel)
        0: u_dut.u_bcm.gen_table[0].u_table.u_ram.flip_bit(bucket, bit_index);
        1: u_dut.u_bcm.gen_table[1].u_table.u_ram.flip_bit(bucket, bit_index);
        2: u_dut.u_bcm.gen_table[2].u_table.u_ram.flip_bit(bucket, bit_index);
        3: u_dut.u_bcm.gen_table[3].u_table.u_ram.flip_bit(bucket, bit_index);
        default: u_dut.u_pair.u_ram.flip_bit(bucket, bit_index);
      endcase
    end
  join
endtask

task automatic flip_store_bit(input int row, input int bit_index);
  fork
    begin
      u_dut.u_rbuf.u_store.flip_bit(row, bit_index);
    end
  join
endtask
