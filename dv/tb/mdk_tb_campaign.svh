// scrub pause
// the upset goes in while the stream is paused, and the stream stays paused
// until the scrub has passed the entry, so the model knows what the scrub
// found before the next record
task automatic scrub_pause();
  int wait_cycles;
  wait_cycles = int'(run_value("scrub_wait", 0));
  if (run_text.exists("rewrite_bit")) rewrite_bucket(wait_cycles);
  else if (run_text.exists("scrub_deadline")) begin
    apply_upset();
    fork
      scrub_deadline_check();
    join_none
  end else begin
    apply_upset();
    repeat (wait_cycles) @(posedge clk);
  end
  if (run_text.exists("window_reads")) begin
    fork
      window_reads();
    join_none
  end
endtask

// scrub finding under traffic
// the stream resumes at once, and the scrub must report the entry within the
// deadline. the report is taken from the unit ports inside the block, so that
// it is timed to the cycle
task automatic scrub_deadline_check();
  longint limit;
  int source;
  int index;
  limit = run_value("scrub_deadline", 0);
  source = int'(run_value("scrub_source", 0));
  index = int'(run_value("upset_index", 0));
  for (longint waited = 0; waited < limit; waited++) begin
    @(posedge clk);
    if (u_dut.ctx_err_valid && int'(u_dut.ctx_err_src) == source &&
        int'(u_dut.ctx_err_index) == index)
      return;
    if (u_dut.axw_err_valid && int'(u_dut.axw_err_src) == source &&
        int'(u_dut.axw_err_index) == index)
      return;
  end
  difference($sformatf("scrub source %0d index %0d not reported within %0d cycles", source,
                       index, limit));
endtask

// a window read of the upset bucket, with or without a parity error
task automatic check_bucket_word(input bit upset, input logic [31:0] word);
  int slot;
  slot = int'(run_value("upset_slot", 0));
  u_regs.write(MDK_REG_TBL_SEL, 32'(run_value("upset_table", 0)));
  u_regs.write(MDK_REG_TBL_INDEX, 32'(run_value("upset_index", 0)));
  u_regs.write(MDK_REG_TBL_CMD, 32'(MDK_TBL_CMD_READ));
  u_regs.poll(MDK_REG_TBL_STATUS, 32'd1, 32'd0, 0);
  u_regs.read_check(MDK_REG_TBL_STATUS, upset ? 32'd2 : 32'd0);
  if (upset) u_regs.read_check(MDK_REG_TBL_DATA0 + 16'(4 * slot), word);
endtask

// one bad bucket is logged once over several passes. a window write while
// idle repairs it, and a second upset is logged again
task automatic rewrite_bucket(input int wait_cycles);
  int table_sel;
  int index;
  int slot_width;
  int slot_bit;
  table_sel = int'(run_value("upset_table", 0));
  index = int'(run_value("upset_index", 0));
  slot_width = table_sel == 4 ? MDK_PS_W : MDK_BCS_W;
  slot_bit = int'(run_value("upset_slot", 0)) * slot_width;
  flip_bucket_bit(table_sel, index, slot_bit + int'(run_value("upset_bit", 0)));
  check_bucket_word(1'b1, 32'(run_value("rewrite_first_word", 0)));
  repeat (wait_cycles) @(posedge clk);

  // window write while idle
  u_regs.write(MDK_REG_CTRL, 32'd0);
  u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_IDLE, 32'd1 << MDK_ST_IDLE, 0);
  u_regs.write(MDK_REG_TBL_SEL, 32'(table_sel));
  u_regs.write(MDK_REG_TBL_INDEX, 32'(index));
  for (int slot = 0; run_text.exists($sformatf("rewrite_word%0d", slot)); slot++) begin
    logic [31:0] slot_word;
    slot_word = 32'(run_value($sformatf("rewrite_word%0d", slot), 0));
    u_regs.write(MDK_REG_TBL_DATA0 + 16'(4 * slot), slot_word);
  end
  u_regs.write(MDK_REG_TBL_CMD, 32'(MDK_TBL_CMD_WRITE));
  u_regs.poll(MDK_REG_TBL_STATUS, 32'd1, 32'd0, 0);
  check_bucket_word(1'b0, '0);
  u_regs.write(MDK_REG_CTRL, 32'd1);
  $display("bucket %0d of table %0d rewritten after %0d records", index, table_sel,
           u_stream.records_sent);

  flip_bucket_bit(table_sel, index, slot_bit + int'(run_value("rewrite_bit", 0)));
  check_bucket_word(1'b1, 32'(run_value("upset_word", 0)));
  repeat (wait_cycles) @(posedge clk);
endtask

// window reads of the upset bucket while lookups read it
task automatic window_reads();
  int count;
  count = 0;
  while (!u_stream.done()) begin
    check_bucket_word(1'b1, 32'(run_value("upset_word", 0)));
    count++;
    repeat (40) @(posedge clk);
  end
  $display("%0d window reads of the upset bucket under traffic", count);
endtask

// upset campaign
localparam int RAM_BARCODE = 0;
localparam int RAM_PAIR = 1;
localparam int RAM_CONTEXT = 2;
localparam int RAM_COUNTER = 3;
localparam int RAM_STORE = 4;
localparam int RAM_WBUF = 5;
localparam int RAM_PREFETCH = 6;
localparam int RAM_TRACKER = 7;
localparam int RAM_RING_STORE = 8;
localparam int RAM_KEY_QUEUE = 9;
localparam int RAM_WRITE_QUEUE = 10;
localparam int RAM_RESP_FLAGS = 11;
localparam int RAM_PARITY_FLAGS = 12;
localparam int RAM_RING_QUEUE = 13;
localparam int RAM_SPACE = 14;
localparam int RAM_PF_MARKS = 15;
localparam int CAMPAIGN_RAMS = 16;
localparam int FIRST_PORT_RAM = RAM_RING_STORE;
localparam int LAST_PORT_RAM = RAM_SPACE;
localparam int PORT_ROWS = 64;
localparam int RING_CPL_ROWS = 16;
localparam int SOURCE_KEY_QUEUE = 17;
localparam int SOURCE_RING_STORE = 16;
localparam int PREFETCH_ROWS = 256;
localparam int PREFETCH_HEAD_MARGIN = 2;
localparam int PREFETCH_LOW_BIT = 7;
localparam int PREFETCH_HIGH_BIT = 47;
localparam int MARK_COLUMNS = 8;
localparam int FLAG_INDEX_RESPONSE = 16;
localparam int FLAG_INDEX_PARITY = 32;
localparam int CHUNK_FLAGGED = (1 << MDK_CPLF_CORRUPT) | (1 << MDK_CPLF_WRITE_ERROR) |
    (1 << MDK_CPLF_DATA_PARITY);
localparam int TRACKER_HEAD_MARGIN = 1;
localparam int TRACKER_SLACK = 4;
localparam int INJECT_RETRY = 5000;
localparam int POP_IDLE = 16;
localparam int POLL_GAP = 64;

typedef struct {
  int     ram;
  int     table_sel;
  int     entry;
  int     ram_row;
  int     bit_index;
  longint cycle;
  int     owner;
  int     index_code;
  longint lost_cycle;
  longint masked_cycle;
} upset_t;

typedef struct {
  longint cycle;
  int     source;
  int     index;
  int     sequence_number;
} report_t;

string ram_names[CAMPAIGN_RAMS] = '{"barcode", "pair", "context", "counter", "store", "wbuf",
                                     "prefetch", "tracker", "ringstore", "keyqueue", "writequeue",
                                     "respflags", "parityflags", "ringqueue", "spacesaving",
                                     "prefetchmarks"};
int target_sources[CAMPAIGN_RAMS][$];
int target_width[CAMPAIGN_RAMS];

bit campaign_on = 1'b0;
bit popper_stop = 1'b0;
upset_t upsets[$];
report_t reports[$];
int planned_beat[$];
int planned_ram[$];
int planned_pick[$];
int planned_bit[$];
int not_injected = 0;
longint chunk_bytes = 4096;
longint flush_cycle = 0;

// model records
logic [63:0] record_read_id[$];
logic [47:0] record_address[$];
int record_beats[$];
int record_context[$];
int record_of_sequence[int];
int record_of_id[logic [63:0]];
int bucket_records[int][$];
logic [255:0] campaign_expected[logic [47:0]];

// entries that hold an upset not yet found or rewritten
bit bucket_hit[5][MDK_BC_BUCKETS];
bit context_hit[MDK_SAMPLES];
bit counter_hit[MDK_SAMPLES];
bit store_hit[MDK_RBUF_ROWS];
bit wbuf_hit[MDK_WB_ROWS];
int store_upset[MDK_RBUF_ROWS];
int wbuf_upset[MDK_WB_ROWS];
bit prefetch_hit[PREFETCH_ROWS];
bit tracker_hit[MDK_TRK_ENTRIES];

// live rows
bit store_live[MDK_RBUF_ROWS];
int store_owner[MDK_RBUF_ROWS];
int store_writes = 0;
int record_of_beat[$];
longint record_in_cycle[$];
bit wbuf_live[MDK_WB_ROWS];
int prefetch_queue[$];
logic [47:0] prefetch_chunk[PREFETCH_ROWS];
int prefetch_next = 0;
int tracker_queue[$];
bit tracker_queued[MDK_TRK_ENTRIES];

// register files added later are followed by their ports alone. a row lives
// from a write to the next read of it. a row written and read on one edge is
// taken from the writer's bypass copy, so it does not live at all. a
// space-saving row lives while its flops hold a valid entry instead, because
// every later update of that entry and every window read checks the row
logic port_wen[CAMPAIGN_RAMS];
int port_waddr[CAMPAIGN_RAMS];
logic port_ren[CAMPAIGN_RAMS];
int port_raddr[CAMPAIGN_RAMS];
bit port_live[CAMPAIGN_RAMS][PORT_ROWS];
bit port_read[CAMPAIGN_RAMS][PORT_ROWS];
int port_upset[CAMPAIGN_RAMS][PORT_ROWS];
logic [63:0] space_valid;

assign space_valid = u_dut.u_cnt.u_ss.ss_valid;

assign port_wen[RAM_RING_STORE] = u_dut.u_rng.u_store.ram_wen;
assign port_waddr[RAM_RING_STORE] = int'(u_dut.u_rng.u_store.ram_waddr);
assign port_ren[RAM_RING_STORE] = u_dut.u_rng.u_store.ram_ren;
assign port_raddr[RAM_RING_STORE] = int'(u_dut.u_rng.u_store.ram_raddr);
assign port_wen[RAM_KEY_QUEUE] = u_dut.u_act.u_queue.u_key_ram.ram_wen;
assign port_waddr[RAM_KEY_QUEUE] = int'(u_dut.u_act.u_queue.u_key_ram.ram_waddr);
assign port_ren[RAM_KEY_QUEUE] = u_dut.u_act.u_queue.u_key_ram.ram_ren;
assign port_raddr[RAM_KEY_QUEUE] = int'(u_dut.u_act.u_queue.u_key_ram.ram_raddr);
assign port_wen[RAM_WRITE_QUEUE] = u_dut.u_axw.u_wr.u_wq_ram.ram_wen;
assign port_waddr[RAM_WRITE_QUEUE] = int'(u_dut.u_axw.u_wr.u_wq_ram.ram_waddr);
assign port_ren[RAM_WRITE_QUEUE] = u_dut.u_axw.u_wr.u_wq_ram.ram_ren;
assign port_raddr[RAM_WRITE_QUEUE] = int'(u_dut.u_axw.u_wr.u_wq_ram.ram_raddr);
assign port_wen[RAM_RESP_FLAGS] = u_dut.u_axw.u_trk.u_resp_flags.u_flag_ram.ram_wen;
assign port_waddr[RAM_RESP_FLAGS] = int'(u_dut.u_axw.u_trk.u_resp_flags.u_flag_ram.ram_waddr);
assign port_ren[RAM_RESP_FLAGS] = u_dut.u_axw.u_trk.u_resp_flags.u_flag_ram.ram_ren;
assign port_raddr[RAM_RESP_FLAGS] = int'(u_dut.u_axw.u_trk.u_resp_flags.u_flag_ram.ram_raddr);
assign port_wen[RAM_PARITY_FLAGS] = u_dut.u_axw.u_trk.u_parity_flags.u_flag_ram.ram_wen;
assign port_waddr[RAM_PARITY_FLAGS] = int'(u_dut.u_axw.u_trk.u_parity_flags.u_flag_ram.ram_waddr);
assign port_ren[RAM_PARITY_FLAGS] = u_dut.u_axw.u_trk.u_parity_flags.u_flag_ram.ram_ren;
assign port_raddr[RAM_PARITY_FLAGS] = int'(u_dut.u_axw.u_trk.u_parity_flags.u_flag_ram.ram_raddr);
assign port_wen[RAM_RING_QUEUE] = u_dut.u_axw.u_trk.u_ring_ram.ram_wen;
assign port_waddr[RAM_RING_QUEUE] = int'(u_dut.u_axw.u_trk.u_ring_ram.ram_waddr);
assign port_ren[RAM_RING_QUEUE] = u_dut.u_axw.u_trk.u_ring_ram.ram_ren;
assign port_raddr[RAM_RING_QUEUE] = int'(u_dut.u_axw.u_trk.u_ring_ram.ram_raddr);
assign port_wen[RAM_SPACE] = u_dut.u_cnt.u_ss.u_copy.ram_wen;
assign port_waddr[RAM_SPACE] = int'(u_dut.u_cnt.u_ss.u_copy.ram_waddr);
assign port_ren[RAM_SPACE] = u_dut.u_cnt.u_ss.u_copy.ram_ren;
assign port_raddr[RAM_SPACE] = int'(u_dut.u_cnt.u_ss.u_copy.ram_raddr);

// the two flag stores read a row every cycle, but a step takes only the slot
// it lands on, and takes it from the stage while the writer fills that group.
// an upset there counts as read only once a step takes a slot of its byte
// (parity bit n belongs to byte n) from the RAM, out of data read after the
// upset went in
logic flag_capture[CAMPAIGN_RAMS];
int flag_group[CAMPAIGN_RAMS];
int flag_slot[CAMPAIGN_RAMS];
int flag_loaded[CAMPAIGN_RAMS] = '{default: -1};

assign flag_capture[RAM_RESP_FLAGS] = u_dut.u_axw.u_trk.u_resp_flags.flag_rd_step &&
    !u_dut.u_axw.u_trk.u_resp_flags.ahead_staged && !u_dut.u_axw.u_trk.u_resp_flags.write_ahead;
assign flag_group[RAM_RESP_FLAGS] = int'(u_dut.u_axw.u_trk.u_resp_flags.ahead_group);
assign flag_slot[RAM_RESP_FLAGS] = int'(u_dut.u_axw.u_trk.u_resp_flags.ahead_slot);
assign flag_capture[RAM_PARITY_FLAGS] = u_dut.u_axw.u_trk.u_parity_flags.flag_rd_step &&
    !u_dut.u_axw.u_trk.u_parity_flags.ahead_staged &&
    !u_dut.u_axw.u_trk.u_parity_flags.write_ahead;
assign flag_group[RAM_PARITY_FLAGS] = int'(u_dut.u_axw.u_trk.u_parity_flags.ahead_group);
assign flag_slot[RAM_PARITY_FLAGS] = int'(u_dut.u_axw.u_trk.u_parity_flags.ahead_slot);

function automatic int flag_byte(input int bit_index);
  int slots;
  slots = u_dut.u_axw.u_trk.u_resp_flags.SLOTS;
  return bit_index < slots ? bit_index / 8 : bit_index - slots;
endfunction

task automatic flag_read(input int ram);
  int upset;
  upset = port_upset[ram][flag_group[ram]];
  if (flag_capture[ram] && upset >= 0 && upset == flag_loaded[ram] &&
      flag_slot[ram] / 8 == flag_byte(upsets[upset].bit_index))
    port_read[ram][flag_group[ram]] = 1'b1;
  if (port_wen[ram] && port_waddr[ram] == port_raddr[ram]) flag_loaded[ram] = -1;
  else flag_loaded[ram] = port_upset[ram][port_raddr[ram]];
endtask

// instances, rows and row width of each target as built
task automatic target_geometry(input int ram, output int instances, output int rows,
                               output int width);
  instances = 1;
  case (ram)
    RAM_BARCODE: begin
      instances = 4;
      rows = u_dut.u_bcm.gen_table[0].u_table.u_ram.DEPTH;
      width = u_dut.u_bcm.gen_table[0].u_table.u_ram.WIDTH;
    end
    RAM_PAIR: begin
      rows = u_dut.u_pair.u_ram.DEPTH;
      width = u_dut.u_pair.u_ram.WIDTH;
    end
    RAM_CONTEXT: begin
      rows = u_dut.u_ctx.u_entries.DEPTH;
      width = u_dut.u_ctx.u_entries.WIDTH;
    end
    RAM_COUNTER: begin
      rows = u_dut.u_cnt.u_rows.DEPTH;
      width = u_dut.u_cnt.u_rows.WIDTH;
    end
    RAM_STORE: begin
      rows = u_dut.u_rbuf.u_store.DEPTH;
      width = u_dut.u_rbuf.u_store.WIDTH;
    end
    RAM_WBUF: begin
      rows = u_dut.u_axw.u_wr.u_wb_ram.DEPTH;
      width = u_dut.u_axw.u_wr.u_wb_ram.WIDTH;
    end
    RAM_PREFETCH: begin
      instances = 4;
      rows = u_dut.u_ctx.u_prefetch.gen_bank[0].u_bank.DEPTH;
      width = u_dut.u_ctx.u_prefetch.gen_bank[0].u_bank.WIDTH;
    end
    RAM_TRACKER: begin
      rows = u_dut.u_axw.u_trk.u_trk_ram.DEPTH;
      width = u_dut.u_axw.u_trk.u_trk_ram.WIDTH;
    end
    RAM_RING_STORE: begin
      rows = u_dut.u_rng.u_store.DEPTH;
      width = u_dut.u_rng.u_store.WIDTH;
    end
    RAM_KEY_QUEUE: begin
      rows = u_dut.u_act.u_queue.u_key_ram.DEPTH;
      width = u_dut.u_act.u_queue.u_key_ram.WIDTH;
    end
    RAM_WRITE_QUEUE: begin
      rows = u_dut.u_axw.u_wr.u_wq_ram.DEPTH;
      width = u_dut.u_axw.u_wr.u_wq_ram.WIDTH;
    end
    RAM_RESP_FLAGS: begin
      rows = u_dut.u_axw.u_trk.u_resp_flags.u_flag_ram.DEPTH;
      width = u_dut.u_axw.u_trk.u_resp_flags.u_flag_ram.WIDTH;
    end
    RAM_PARITY_FLAGS: begin
      rows = u_dut.u_axw.u_trk.u_parity_flags.u_flag_ram.DEPTH;
      width = u_dut.u_axw.u_trk.u_parity_flags.u_flag_ram.WIDTH;
    end
    RAM_RING_QUEUE: begin
      rows = u_dut.u_axw.u_trk.u_ring_ram.DEPTH;
      width = u_dut.u_axw.u_trk.u_ring_ram.WIDTH;
    end
    RAM_SPACE: begin
      rows = u_dut.u_cnt.u_ss.u_copy.DEPTH;
      width = u_dut.u_cnt.u_ss.u_copy.WIDTH;
    end
    default: begin
      rows = u_dut.u_ctx.u_prefetch.u_marks.u_marks.DEPTH;
      width = u_dut.u_ctx.u_prefetch.u_marks.u_marks.WIDTH;
    end
  endcase
endtask

// prefetch bank ports
logic prefetch_wen[4];
int prefetch_waddr[4];
logic [47:0] prefetch_wdata[4];
logic prefetch_ren[4];
int prefetch_raddr[4];

assign prefetch_wen[0] = u_dut.u_ctx.u_prefetch.gen_bank[0].u_bank.ram_wen;
assign prefetch_wen[1] = u_dut.u_ctx.u_prefetch.gen_bank[1].u_bank.ram_wen;
assign prefetch_wen[2] = u_dut.u_ctx.u_prefetch.gen_bank[2].u_bank.ram_wen;
assign prefetch_wen[3] = u_dut.u_ctx.u_prefetch.gen_bank[3].u_bank.ram_wen;
assign prefetch_waddr[0] = int'(u_dut.u_ctx.u_prefetch.gen_bank[0].u_bank.ram_waddr);
assign prefetch_waddr[1] = int'(u_dut.u_ctx.u_prefetch.gen_bank[1].u_bank.ram_waddr);
assign prefetch_waddr[2] = int'(u_dut.u_ctx.u_prefetch.gen_bank[2].u_bank.ram_waddr);
assign prefetch_waddr[3] = int'(u_dut.u_ctx.u_prefetch.gen_bank[3].u_bank.ram_waddr);
assign prefetch_wdata[0] = 48'(u_dut.u_ctx.u_prefetch.gen_bank[0].u_bank.ram_wdata);
assign prefetch_wdata[1] = 48'(u_dut.u_ctx.u_prefetch.gen_bank[1].u_bank.ram_wdata);
assign prefetch_wdata[2] = 48'(u_dut.u_ctx.u_prefetch.gen_bank[2].u_bank.ram_wdata);
assign prefetch_wdata[3] = 48'(u_dut.u_ctx.u_prefetch.gen_bank[3].u_bank.ram_wdata);
assign prefetch_ren[0] = u_dut.u_ctx.u_prefetch.gen_bank[0].u_bank.ram_ren;
assign prefetch_ren[1] = u_dut.u_ctx.u_prefetch.gen_bank[1].u_bank.ram_ren;
assign prefetch_ren[2] = u_dut.u_ctx.u_prefetch.gen_bank[2].u_bank.ram_ren;
assign prefetch_ren[3] = u_dut.u_ctx.u_prefetch.gen_bank[3].u_bank.ram_ren;
assign prefetch_raddr[0] = int'(u_dut.u_ctx.u_prefetch.gen_bank[0].u_bank.ram_raddr);
assign prefetch_raddr[1] = int'(u_dut.u_ctx.u_prefetch.gen_bank[1].u_bank.ram_raddr);
assign prefetch_raddr[2] = int'(u_dut.u_ctx.u_prefetch.gen_bank[2].u_bank.ram_raddr);
assign prefetch_raddr[3] = int'(u_dut.u_ctx.u_prefetch.gen_bank[3].u_bank.ram_raddr);

task automatic flip_wbuf_bit(input int row, input int bit_index);
  u_dut.u_axw.u_wr.u_wb_ram.flip_bit(row, bit_index);
endtask

task automatic flip_tracker_bit(input int entry, input int bit_index);
  u_dut.u_axw.u_trk.u_trk_ram.flip_bit(entry, bit_index);
endtask

task automatic flip_port_bit(input int ram, input int row, input int bit_index);
  case (ram)
    RAM_RING_STORE: u_dut.u_rng.u_store.flip_bit(row, bit_index);
    RAM_KEY_QUEUE: u_dut.u_act.u_queue.u_key_ram.flip_bit(row, bit_index);
    RAM_WRITE_QUEUE: u_dut.u_axw.u_wr.u_wq_ram.flip_bit(row, bit_index);
    RAM_RESP_FLAGS: u_dut.u_axw.u_trk.u_resp_flags.u_flag_ram.flip_bit(row, bit_index);
    RAM_PARITY_FLAGS: u_dut.u_axw.u_trk.u_parity_flags.u_flag_ram.flip_bit(row, bit_index);
    RAM_RING_QUEUE: u_dut.u_axw.u_trk.u_ring_ram.flip_bit(row, bit_index);
    default: u_dut.u_cnt.u_ss.u_copy.flip_bit(row, bit_index);
  endcase
endtask

// the mark of position p is column (p + free base bits 4:3) mod 8 of row
// (p + free base bits 4:3) / 8, with its odd parity bit 8 columns higher
function automatic int mark_place(input int position);
  return (position + int'((u_host.free_base >> 3) & 3)) % PREFETCH_ROWS;
endfunction

// position p of the prefetch sits in bank (p + free base bits 4:3) mod 4,
// row p / 4, so a bank and row give back p
function automatic int prefetch_position(input int bank, input int row);
  return 4 * row + ((bank - int'(u_host.free_base >> 3)) & 3);
endfunction

function automatic void prefetch_consumed(input int position);
  int count;
  count = 0;
  foreach (prefetch_queue[index]) if (prefetch_queue[index] == position) count = index + 1;
  repeat (count) void'(prefetch_queue.pop_front());
endfunction

// liveness follows the RAM ports. a read ends the life of a record store or
// write buffer row. the prefetch FIFO and the tracker are also read by the
// scrub, so only a read of the oldest entry ends a life there, and a chunk
// that shows up on AW ends the life of its row and every older one. an upset
// whose row is written again while it still lives was never read, so it is
// marked lost and left out of the count.
// a burst whose write queue entry failed goes out with every strobe low, and
// the manager order checker fails each such beat, so the count is printed for
// the make target to compare
int empty_strobe_beats = 0;

always @(posedge clk) begin
  if (campaign_on) begin
    if (s_axis_tvalid && s_axis_tready && s_axis_tlast) record_in_cycle.push_back(cycle);
    if (m_axi_wvalid && m_axi_wready && m_axi_wstrb == '0) empty_strobe_beats++;

    if (u_dut.u_rbuf.u_store.ram_ren) store_live[int'(u_dut.u_rbuf.u_store.ram_raddr)] = 1'b0;
    if (u_dut.u_rbuf.u_store.ram_wen) begin
      int row;
      row = int'(u_dut.u_rbuf.u_store.ram_waddr);
      if (store_hit[row] && store_live[row]) upsets[store_upset[row]].lost_cycle = cycle;
      store_live[row] = 1'b1;
      store_hit[row] = 1'b0;
      store_owner[row] = store_writes < record_of_beat.size() ? record_of_beat[store_writes] : -1;
      store_writes++;
    end

    if (u_dut.u_axw.u_wr.s2_move && u_dut.u_axw.u_wr.s2_bad &&
        wbuf_hit[int'(u_dut.u_axw.u_wr.s2_row)])
      upsets[wbuf_upset[int'(u_dut.u_axw.u_wr.s2_row)]].masked_cycle = cycle;
    if (u_dut.u_axw.u_wr.u_wb_ram.ram_ren)
      wbuf_live[int'(u_dut.u_axw.u_wr.u_wb_ram.ram_raddr)] = 1'b0;
    if (u_dut.u_axw.u_wr.u_wb_ram.ram_wen) begin
      int row;
      row = int'(u_dut.u_axw.u_wr.u_wb_ram.ram_waddr);
      if (wbuf_hit[row] && wbuf_live[row]) upsets[wbuf_upset[row]].lost_cycle = cycle;
      wbuf_live[row] = 1'b1;
      wbuf_hit[row] = 1'b0;
    end

    for (int ram = FIRST_PORT_RAM; ram <= LAST_PORT_RAM; ram++) begin
      if (port_ren[ram]) begin
        if (ram != RAM_RESP_FLAGS && ram != RAM_PARITY_FLAGS)
          port_read[ram][port_raddr[ram]%PORT_ROWS] = 1'b1;
        if (ram != RAM_SPACE) port_live[ram][port_raddr[ram]%PORT_ROWS] = 1'b0;
      end
      if (ram == RAM_RESP_FLAGS || ram == RAM_PARITY_FLAGS) flag_read(ram);
      if (port_wen[ram]) begin
        int row;
        row = port_waddr[ram] % PORT_ROWS;
        if (port_upset[ram][row] >= 0 && !port_read[ram][row])
          upsets[port_upset[ram][row]].lost_cycle = cycle;
        port_upset[ram][row] = -1;
        port_live[ram][row] = !(port_ren[ram] && port_raddr[ram] == port_waddr[ram]);
      end
    end

    // a clear empties the space-saving flops and leaves the rows unread
    for (int row = 0; row < 64; row++) begin
      if (!space_valid[row] && port_upset[RAM_SPACE][row] >= 0 && !port_read[RAM_SPACE][row]) begin
        upsets[port_upset[RAM_SPACE][row]].lost_cycle = cycle;
        port_upset[RAM_SPACE][row] = -1;
      end
    end

    for (int bank = 0; bank < 4; bank++) begin
      if (prefetch_ren[bank] && prefetch_queue.size() != 0 &&
          prefetch_queue[0] == prefetch_position(bank, prefetch_raddr[bank]))
        void'(prefetch_queue.pop_front());
    end
    for (int step = 0; step < 4; step++) begin
      for (int bank = 0; bank < 4; bank++) begin
        int position;
        position = prefetch_position(bank, prefetch_waddr[bank]);
        if (prefetch_wen[bank] && position == prefetch_next) begin
          prefetch_queue.push_back(position);
          prefetch_chunk[position] = {prefetch_wdata[bank][47:12], 12'd0};
          prefetch_hit[position] = 1'b0;
          prefetch_next = (prefetch_next + 1) % PREFETCH_ROWS;
        end
      end
    end
    if (m_axi_awvalid && m_axi_awready) begin
      logic [47:0] chunk;
      chunk = m_axi_awaddr & ~48'(chunk_bytes - 1);
      foreach (prefetch_queue[index]) begin
        if (prefetch_chunk[prefetch_queue[index]] == chunk) begin
          prefetch_consumed(prefetch_queue[index]);
          break;
        end
      end
    end

    if (u_dut.u_axw.u_trk.u_trk_ram.ram_ren && tracker_queue.size() != 0 &&
        tracker_queue[0] == int'(u_dut.u_axw.u_trk.u_trk_ram.ram_raddr)) begin
      tracker_queued[tracker_queue[0]] = 1'b0;
      void'(tracker_queue.pop_front());
    end
    if (u_dut.u_axw.u_trk.u_trk_ram.ram_wen) begin
      int entry;
      entry = int'(u_dut.u_axw.u_trk.u_trk_ram.ram_waddr);
      tracker_hit[entry] = 1'b0;
      if (!tracker_queued[entry]) begin
        tracker_queued[entry] = 1'b1;
        tracker_queue.push_back(entry);
      end
    end
    // every entry past the outstanding bursts and a few completions has retired
    while (tracker_queue.size() > u_host.outstanding() + TRACKER_SLACK) begin
      tracker_queued[tracker_queue[0]] = 1'b0;
      void'(tracker_queue.pop_front());
    end
  end
end

// reports are also taken where the units hand them to the error log, so that
// a miss shows whether its unit raised it and the log lost it to overflow
report_t raised[$];

task automatic note_raised(input logic valid, input int source, input int index);
  report_t report;
  if (!valid) return;
  report.cycle = cycle;
  report.source = source;
  report.index = index;
  report.sequence_number = 0;
  raised.push_back(report);
endtask

always @(posedge clk) begin
  if (campaign_on) begin
    note_raised(u_dut.rbuf_err_valid, int'(u_dut.rbuf_err_src), int'(u_dut.rbuf_err_index));
    note_raised(u_dut.prs_err_valid, int'(u_dut.prs_err_src), int'(u_dut.prs_err_index));
    note_raised(u_dut.adp_err_valid, int'(u_dut.adp_err_src), int'(u_dut.adp_err_index));
    note_raised(u_dut.bcm_err_valid, int'(u_dut.bcm_err_src), int'(u_dut.bcm_err_index));
    note_raised(u_dut.pair_err_valid, int'(u_dut.pair_err_src), int'(u_dut.pair_err_index));
    note_raised(u_dut.act_err_valid, int'(u_dut.act_err_src), int'(u_dut.act_err_index));
    note_raised(u_dut.ctx_err_valid, int'(u_dut.ctx_err_src), int'(u_dut.ctx_err_index));
    note_raised(u_dut.cnt_err_valid, int'(u_dut.cnt_err_src), int'(u_dut.cnt_err_index));
    note_raised(u_dut.axw_err_valid, int'(u_dut.axw_err_src), int'(u_dut.axw_err_index));
    note_raised(u_dut.rng_err_valid, SOURCE_RING_STORE, int'(u_dut.rng_err_row));
  end
end

// campaign files
task automatic read_campaign(input string dir);
  int file;
  string line;
  string word;
  string rest;
  int beat;
  int ram;
  int pick;
  int bit_pick;
  int records;
  int beats;
  int number;
  logic [47:0] address;
  logic [255:0] data;

  planned_beat.delete();
  planned_ram.delete();
  planned_pick.delete();
  planned_bit.delete();
  file = $fopen({dir, "/campaign.txt"}, "r");
  if (file == 0) $fatal(1, "cannot open %s/campaign.txt", dir);
  for (int target = 0; target < CAMPAIGN_RAMS; target++) target_sources[target].delete();
  while ($fgets(line, file) > 0) begin
    if (line.len() < 2 || line.getc(0) == "#") continue;
    if (line.substr(0, 5) == "target") begin
      int planned[3];
      int built[3];
      if (line.getc(line.len() - 1) == "\n") line = line.substr(0, line.len() - 2);
      for (int field = 0; field < 6; field++) begin
        void'(split_word(line, word, rest));
        line = rest;
        if (field == 1) void'($sscanf(word, "%d", number));
        if (field == 2 && (number >= CAMPAIGN_RAMS || word != ram_names[number]))
          $fatal(1, "%s/campaign.txt: target %0d is %s, the bench knows no such target", dir,
                 number, word);
        if (field >= 3) void'($sscanf(word, "%d", planned[field-3]));
      end
      target_geometry(number, built[0], built[1], built[2]);
      if (planned != built)
        $fatal(1, "%s/campaign.txt: target %s planned as %0d x %0d x %0d bits, built as %0d x %0d x %0d",
               dir, ram_names[number], planned[0], planned[1], planned[2], built[0], built[1],
               built[2]);
      target_width[number] = built[2];
      while (split_word(line, word, rest) != 0) begin
        int source;
        line = rest;
        void'($sscanf(word, "%d", source));
        target_sources[number].push_back(source);
      end
      continue;
    end
    if ($sscanf(line, "upset %d %d %d %d", beat, ram, pick, bit_pick) != 4)
      $fatal(1, "%s/campaign.txt: bad line %s", dir, line);
    if (ram >= CAMPAIGN_RAMS || target_sources[ram].size() == 0)
      $fatal(1, "%s/campaign.txt: upset in target %0d without sources", dir, ram);
    planned_beat.push_back(beat);
    planned_ram.push_back(ram);
    planned_pick.push_back(pick);
    planned_bit.push_back(bit_pick);
  end
  $fclose(file);

  // records with the buckets their lookups read
  file = $fopen({dir, "/expect_rec.txt"}, "r");
  if (file == 0) $fatal(1, "cannot open %s/expect_rec.txt", dir);
  while ($fgets(line, file) > 0) begin
    logic [63:0] read_id;
    int sequence_number;
    int context_number;
    int count;
    if (line.len() < 2 || line.getc(0) == "#") continue;
    if (line.getc(line.len() - 1) == "\n") line = line.substr(0, line.len() - 2);
    if ($sscanf(line, "%d %h %h %d %d %d", sequence_number, read_id, address, beats,
                context_number, count) != 6)
      $fatal(1, "%s/expect_rec.txt: bad line %s", dir, line);
    records = record_read_id.size();
    record_read_id.push_back(read_id);
    record_address.push_back(address);
    record_beats.push_back(beats);
    record_context.push_back(context_number);
    record_of_sequence[sequence_number] = records;
    record_of_id[read_id] = records;
    for (int field = 0; field < 6; field++) begin
      void'(split_word(line, word, rest));
      line = rest;
    end
    for (int index = 0; index < count; index++) begin
      void'(split_word(line, word, rest));
      line = rest;
      void'($sscanf(word, "%h", number));
      bucket_records[number].push_back(records);
    end
  end
  $fclose(file);

  // expected words, and every word of every free chunk as a place records may land
  file = $fopen({dir, "/expect_mem.txt"}, "r");
  if (file == 0) $fatal(1, "cannot open %s/expect_mem.txt", dir);
  while ($fgets(line, file) > 0) begin
    if (line.len() < 2 || line.getc(0) == "#") continue;
    if ($sscanf(line, "%h %h", address, data) != 2) $fatal(1, "bad line %s", line);
    campaign_expected[address] = data;
  end
  $fclose(file);
  file = $fopen({dir, "/free.txt"}, "r");
  if (file == 0) $fatal(1, "cannot open %s/free.txt", dir);
  while ($fgets(line, file) > 0) begin
    logic [63:0] entry;
    if (line.len() < 2 || line.getc(0) == "#") continue;
    void'($sscanf(line, "%h", entry));
    for (longint offset = 0; offset < chunk_bytes; offset += 32)
      u_host.expected[48'(entry) + 48'(offset)] = '0;
  end
  $fclose(file);

  // beat to record, for record store rows
  record_of_beat.delete();
  number = 0;
  for (int index = 0; index < u_stream.beat_count(); index++) begin
    record_of_beat.push_back(number);
    if (u_stream.beat_last[index]) number++;
  end
endtask

// error log reader
task automatic pop_report();
  logic [31:0] entry;
  logic [31:0] sequence_number;
  report_t report;
  u_regs.read(MDK_REG_ERRLOG_ENTRY, entry);
  u_regs.read(MDK_REG_ERRLOG_SEQ, sequence_number);
  u_regs.write(MDK_REG_ERRLOG_POP, 32'd1);
  report.cycle = cycle;
  report.source = int'(entry[4:0]);
  report.index = int'(entry[31:16]);
  report.sequence_number = int'(sequence_number[15:0]);
  reports.push_back(report);
  if (report.source == 7 && report.index < MDK_SAMPLES) context_hit[report.index] = 1'b0;
  if (report.source == 8 && report.index < MDK_SAMPLES) counter_hit[report.index] = 1'b0;
endtask

// the error log interrupt cause stays set while the log holds an entry, and
// every cause is enabled, so irq must be high whenever the reader finds one
int irq_checks = 0;

task automatic pop_reports();
  logic [31:0] status;
  logic [31:0] causes;
  while (!popper_stop) begin
    u_regs.read(MDK_REG_ERRLOG_STATUS, status);
    if (status[4:0] != 0) begin
      u_regs.read(MDK_REG_IRQ_STATUS, causes);
      if (!causes[MDK_IRQ_ERRLOG] || !irq)
        difference($sformatf("error log holds %0d entries, IRQ_STATUS %02h, irq %b", status[4:0],
                             causes, irq));
      irq_checks++;
    end
    repeat (int'(status[4:0])) pop_report();
    if (status[4:0] == 0) repeat (POP_IDLE) @(posedge clk);
  end
endtask

// a tight poll would keep the register port from the log reader, so the
// status is read only every POLL_GAP cycles
task automatic slow_poll(input logic [31:0] mask, input logic [31:0] value);
  logic [31:0] status;
  forever begin
    u_regs.read(MDK_REG_STATUS, status);
    if ((status & mask) == value) break;
    repeat (POLL_GAP) @(posedge clk);
  end
endtask

task automatic log_empty_poll();
  logic [31:0] status;
  forever begin
    u_regs.read(MDK_REG_ERRLOG_STATUS, status);
    if (status[4:0] == 0) break;
    repeat (POLL_GAP) @(posedge clk);
  end
endtask

task automatic show_overflow(input string when);
  logic [31:0] status;
  u_regs.read(MDK_REG_ERRLOG_STATUS, status);
  $display("campaign log: %0d reports lost to overflow %s, cycle %0d", status[31:16], when,
           cycle);
endtask

task automatic drain_reports(output int overflow);
  logic [31:0] status;
  forever begin
    u_regs.read(MDK_REG_ERRLOG_STATUS, status);
    if (status[4:0] == 0) break;
    pop_report();
  end
  overflow = int'(status[31:16]);
endtask

task automatic inject(input int number, output bit done);
  upset_t upset;
  int candidates[$];
  int pick;
  int bit_pick;
  pick = planned_pick[number];
  bit_pick = planned_bit[number];
  upset.ram = planned_ram[number];
  upset.table_sel = 0;
  upset.entry = -1;
  upset.ram_row = -1;
  upset.owner = -1;
  upset.cycle = cycle;
  upset.lost_cycle = 0;
  upset.masked_cycle = 0;
  done = 1'b0;
  case (upset.ram)
    RAM_BARCODE: begin
      for (int step = 0; step < 4 * MDK_BC_BUCKETS && upset.entry < 0; step++) begin
        int flat;
        flat = (pick + step) % (4 * MDK_BC_BUCKETS);
        if (!bucket_hit[flat/MDK_BC_BUCKETS][flat%MDK_BC_BUCKETS]) begin
          upset.table_sel = flat / MDK_BC_BUCKETS;
          upset.entry = flat % MDK_BC_BUCKETS;
        end
      end
      upset.bit_index = bit_pick % target_width[RAM_BARCODE];
    end
    RAM_PAIR: begin
      upset.table_sel = 4;
      for (int step = 0; step < MDK_PAIR_BUCKETS && upset.entry < 0; step++)
        if (!bucket_hit[4][(pick+step)%MDK_PAIR_BUCKETS])
          upset.entry = (pick + step) % MDK_PAIR_BUCKETS;
      upset.bit_index = bit_pick % target_width[RAM_PAIR];
    end
    RAM_CONTEXT: begin
      for (int step = 0; step < MDK_SAMPLES && upset.entry < 0; step++)
        if (!context_hit[(pick+step)%MDK_SAMPLES]) upset.entry = (pick + step) % MDK_SAMPLES;
      upset.bit_index = bit_pick % target_width[RAM_CONTEXT];
    end
    RAM_COUNTER: begin
      for (int step = 0; step < MDK_SAMPLES && upset.entry < 0; step++)
        if (!counter_hit[(pick+step)%MDK_SAMPLES]) upset.entry = (pick + step) % MDK_SAMPLES;
      upset.bit_index = bit_pick % target_width[RAM_COUNTER];
    end
    RAM_STORE: begin
      for (int row = 0; row < MDK_RBUF_ROWS; row++)
        if (store_live[row] && !store_hit[row]) candidates.push_back(row);
      if (candidates.size() != 0) upset.entry = candidates[pick%candidates.size()];
      upset.bit_index = bit_pick % target_width[upset.ram];
    end
    RAM_WBUF: begin
      for (int row = 0; row < MDK_WB_ROWS; row++)
        if (wbuf_live[row] && !wbuf_hit[row]) candidates.push_back(row);
      if (candidates.size() != 0) upset.entry = candidates[pick%candidates.size()];
      upset.bit_index = bit_pick % target_width[upset.ram];
    end
    RAM_PREFETCH: begin
      for (int index = PREFETCH_HEAD_MARGIN; index < prefetch_queue.size(); index++)
        if (!prefetch_hit[prefetch_queue[index]]) candidates.push_back(prefetch_queue[index]);
      if (candidates.size() != 0) upset.entry = candidates[pick%candidates.size()];
      upset.table_sel = (upset.entry + int'((u_host.free_base >> 3) & 3)) & 3;
      upset.bit_index = PREFETCH_LOW_BIT + bit_pick % (PREFETCH_HIGH_BIT - PREFETCH_LOW_BIT + 1);
    end
    RAM_TRACKER: begin
      for (int index = TRACKER_HEAD_MARGIN; index < tracker_queue.size(); index++)
        if (!tracker_hit[tracker_queue[index]]) candidates.push_back(tracker_queue[index]);
      if (candidates.size() != 0) upset.entry = candidates[pick%candidates.size()];
      upset.bit_index = bit_pick % target_width[RAM_TRACKER];
    end
    RAM_PF_MARKS: begin
      for (int index = PREFETCH_HEAD_MARGIN; index < prefetch_queue.size(); index++)
        if (!prefetch_hit[prefetch_queue[index]]) candidates.push_back(prefetch_queue[index]);
      if (candidates.size() != 0) begin
        upset.entry = candidates[pick%candidates.size()];
        upset.ram_row = mark_place(upset.entry) / MARK_COLUMNS;
        upset.bit_index = mark_place(upset.entry) % MARK_COLUMNS + MARK_COLUMNS * (bit_pick % 2);
      end
    end
    RAM_SPACE: begin
      for (int row = 0; row < PORT_ROWS; row++)
        if (space_valid[row] && port_upset[RAM_SPACE][row] < 0) candidates.push_back(row);
      if (candidates.size() != 0) upset.entry = candidates[pick%candidates.size()];
      upset.bit_index = bit_pick % target_width[RAM_SPACE];
    end
    default: begin
      for (int row = 0; row < PORT_ROWS; row++)
        if (port_live[upset.ram][row] && port_upset[upset.ram][row] < 0) candidates.push_back(row);
      if (candidates.size() != 0) upset.entry = candidates[pick%candidates.size()];
      upset.bit_index = bit_pick % target_width[upset.ram];
    end
  endcase
  if (upset.entry < 0) return;
  case (upset.ram)
    RAM_BARCODE: upset.index_code = (upset.table_sel << 10) | upset.entry;
    RAM_RESP_FLAGS: upset.index_code = FLAG_INDEX_RESPONSE | upset.entry;
    RAM_PARITY_FLAGS: upset.index_code = FLAG_INDEX_PARITY | upset.entry;
    default: upset.index_code = upset.entry;
  endcase
  if (upset.ram_row < 0)
    upset.ram_row = upset.ram == RAM_PREFETCH ? (upset.entry >> 2) & 63 : upset.entry;

  case (upset.ram)
    RAM_BARCODE, RAM_PAIR: begin
      flip_bucket_bit(upset.table_sel, upset.entry, upset.bit_index);
      bucket_hit[upset.table_sel][upset.entry] = 1'b1;
    end
    RAM_CONTEXT: begin
      flip_context_bit(upset.entry, upset.bit_index);
      context_hit[upset.entry] = 1'b1;
    end
    RAM_COUNTER: begin
      flip_counter_bit(upset.entry, upset.bit_index);
      counter_hit[upset.entry] = 1'b1;
    end
    RAM_STORE: begin
      flip_store_bit(upset.entry, upset.bit_index);
      store_hit[upset.entry] = 1'b1;
      store_upset[upset.entry] = upsets.size();
      upset.owner = store_owner[upset.entry];
    end
    RAM_WBUF: begin
      flip_wbuf_bit(upset.entry, upset.bit_index);
      wbuf_hit[upset.entry] = 1'b1;
      wbuf_upset[upset.entry] = upsets.size();
    end
    RAM_PREFETCH: begin
      flip_prefetch_bit(upset.entry, longint'(u_host.free_base), upset.bit_index);
      prefetch_hit[upset.entry] = 1'b1;
    end
    RAM_TRACKER: begin
      flip_tracker_bit(upset.entry, upset.bit_index);
      tracker_hit[upset.entry] = 1'b1;
    end
    RAM_PF_MARKS: begin
      u_dut.u_ctx.u_prefetch.u_marks.u_marks.flip_bit(upset.ram_row, upset.bit_index);
      prefetch_hit[upset.entry] = 1'b1;
    end
    default: begin
      flip_port_bit(upset.ram, upset.entry, upset.bit_index);
      port_upset[upset.ram][upset.entry] = upsets.size();
      port_read[upset.ram][upset.entry] = 1'b0;
    end
  endcase
  $display("campaign upset %0d: %s %s at cycle %0d", upsets.size(), ram_names[upset.ram],
           upset_location(upset), cycle);
  upsets.push_back(upset);
  done = 1'b1;
endtask

// upsets go in at a falling edge, so the next rising edge already reads them.
// each waits on its own for a live row, so that an upset whose target has
// none does not hold back the upsets planned after it
task automatic inject_all();
  int next;
  int waiting[$];
  longint since[$];
  next = 0;
  while (next < planned_beat.size() || waiting.size() != 0) begin
    @(negedge clk);
    while (next < planned_beat.size() && u_stream.beats_sent >= planned_beat[next]) begin
      waiting.push_back(next);
      since.push_back(cycle);
      next++;
    end
    for (int index = 0; index < waiting.size();) begin
      bit done;
      inject(waiting[index], done);
      if (done || cycle - since[index] >= INJECT_RETRY) begin
        if (!done) not_injected++;
        waiting.delete(index);
        since.delete(index);
      end else begin
        index++;
      end
    end
  end
endtask

function automatic string upset_location(input upset_t upset);
  case (upset.ram)
    RAM_BARCODE, RAM_PAIR:
    return $sformatf("table %0d row %0d bit %0d", upset.table_sel, upset.ram_row, upset.bit_index);
    RAM_PREFETCH:
    return $sformatf("bank %0d row %0d bit %0d (position %0d)", upset.table_sel, upset.ram_row,
                     upset.bit_index, upset.entry);
    RAM_PF_MARKS:
    return $sformatf("row %0d bit %0d (position %0d)", upset.ram_row, upset.bit_index,
                     upset.entry);
    default: return $sformatf("row %0d bit %0d", upset.ram_row, upset.bit_index);
  endcase
endfunction

// findings
// the chunk flush reads every context and prefetch row, so only reports read
// before it count, and the scrub has to find what no record met.
// a flag store report sets bit 4, bit 5 or both for the stores that failed
function automatic bit report_matches(input upset_t upset, input report_t report);
  if (report.cycle < upset.cycle || report.cycle >= flush_cycle) return 1'b0;
  if (upset.ram == RAM_RESP_FLAGS || upset.ram == RAM_PARITY_FLAGS) begin
    if ((report.index & (FLAG_INDEX_RESPONSE - 1)) != upset.entry ||
        (report.index & upset.index_code & ~(FLAG_INDEX_RESPONSE - 1)) == 0)
      return 1'b0;
  end else if (report.index != upset.index_code) begin
    return 1'b0;
  end
  foreach (target_sources[upset.ram][index])
    if (target_sources[upset.ram][index] == report.source) return 1'b1;
  return 1'b0;
endfunction

// a record that met the upset after it went in and was quarantined
function automatic bit quarantine_matches(input upset_t upset, ref bit quarantined[$]);
  int code;
  case (upset.ram)
    RAM_STORE: return upset.owner >= 0 && quarantined[upset.owner];
    RAM_BARCODE, RAM_PAIR: begin
      code = (upset.table_sel << 10) | upset.entry;
      if (!bucket_records.exists(code)) return 1'b0;
      foreach (bucket_records[code][index]) begin
        int record;
        record = bucket_records[code][index];
        if (record < record_in_cycle.size() && record_in_cycle[record] > upset.cycle &&
            quarantined[record])
          return 1'b1;
      end
      return 1'b0;
    end
    RAM_CONTEXT, RAM_COUNTER: begin
      foreach (record_context[record]) begin
        if (record_context[record] == upset.entry && record < record_in_cycle.size() &&
            record_in_cycle[record] > upset.cycle && quarantined[record])
          return 1'b1;
      end
      return 1'b0;
    end
    default: return 1'b0;
  endcase
endfunction

function automatic bit in_free_ring(input logic [47:0] address);
  return address + 48'd32 > u_host.free_base &&
      address < u_host.free_base + (48'd8 << u_host.free_log2);
endfunction

// each record either lands as the model wrote it or carries a flag: the
// quarantine outcome on its header, the corrupt, write error or data parity
// flag on the completion of its chunk (or of its context, when the corrupt
// entry named another address), or a write error event for its chunk. a
// response flag upset makes a burst act as a write error, so a write error
// flag or event excuses a record even without the data parity bit. a ring
// entry with its entry parity flag set cannot be trusted, so it excuses no
// record
task automatic campaign_results(input int overflow);
  logic [47:0] address;
  logic [47:0] found[$];
  bit quarantined[$];
  int chunk_flags[logic [47:0]];
  bit corrupt_context[int];
  bit error_chunk[logic [47:0]];
  bit untrusted_chunk[logic [47:0]];
  bit claimed[logic [47:0]];
  int flagged;
  int per_ram_injected[CAMPAIGN_RAMS];
  int per_ram_flagged[CAMPAIGN_RAMS];
  int as_model;
  int quarantine_count;
  int excused;
  int missing;
  int after_flush;
  int strays;
  bit garbage_flagged;
  int lost;
  bit upset_hit[$];
  int ring_flagged[2];
  int ring_logged[2];
  int ring_placed[2];

  strays = 0;
  ring_flagged = '{default: 0};
  ring_logged = '{default: 0};
  ring_placed = '{default: 0};
  foreach (record_read_id[record]) begin
    found.push_back('1);
    quarantined.push_back(1'b0);
  end

  // completions and write error events
  foreach (u_host.seen_cpl[index]) begin
    logic [127:0] entry;
    logic [47:0] chunk;
    entry = u_host.seen_cpl[index];
    chunk = {entry[79:64], entry[63:32]};
    if (entry[16+MDK_CPLF_ENTRY_PARITY]) begin
      ring_flagged[0]++;
      continue;
    end
    if (chunk_flags.exists(chunk)) chunk_flags[chunk] |= int'(entry[23:16]);
    else chunk_flags[chunk] = int'(entry[23:16]);
    if (entry[16+MDK_CPLF_CORRUPT]) corrupt_context[int'(entry[15:0])] = 1'b1;
  end
  foreach (u_host.seen_evt[index]) begin
    logic [127:0] entry;
    entry = u_host.seen_evt[index];
    if (entry[MDK_EVT_ENTRY_PARITY]) begin
      ring_flagged[1]++;
      if (entry[7:0] == MDK_EVT_WRITE_ERROR)
        untrusted_chunk[{entry[79:64], entry[63:32]} & ~48'(chunk_bytes - 1)] = 1'b1;
      continue;
    end
    if (entry[7:0] == MDK_EVT_WRITE_ERROR)
      error_chunk[{entry[79:64], entry[63:32]} & ~48'(chunk_bytes - 1)] = 1'b1;
  end

  // records by read identifier
  // a quarantined header whose read identifier took an upset can carry the
  // identifier of another record. such a copy is set aside as a flagged
  // stray, and the record it came from then counts as missing
  if (u_host.memory.first(address) != 0) begin
    do begin
      logic [255:0] word;
      word = u_host.memory[address];
      if (!u_host.in_ring(address) && !in_free_ring(address) && word[7:0] == MDK_MAGIC &&
          word[15:8] == MDK_VERSION && record_of_id.exists(word[95:32])) begin
        int record;
        bit flag;
        record = record_of_id[word[95:32]];
        flag = word[8*MDK_HDR_OUTCOME+MDK_OUTB_PARITY];
        if (found[record] === '1) begin
          found[record] = address;
          quarantined[record] = flag;
        end else if (flag) begin
          strays++;
        end else if (!flag && quarantined[record]) begin
          strays++;
          found[record] = address;
          quarantined[record] = 1'b0;
        end else begin
          difference($sformatf("record %0d found at %012h and %012h, headers %064h and %064h",
                               record, found[record], address, u_host.memory[found[record]],
                               word));
        end
      end
    end while (u_host.memory.next(address) != 0);
  end

  as_model = 0;
  after_flush = 0;
  quarantine_count = 0;
  excused = 0;
  missing = 0;
  foreach (found[record]) begin
    bit same;
    logic [47:0] chunk;
    int flags;
    if (found[record] === '1) begin
      missing++;
      $display("campaign: record %0d (read id %016h) not found in host memory", record,
               record_read_id[record]);
      continue;
    end
    for (int beat = 0; beat < record_beats[record]; beat++)
      claimed[found[record]+48'(32*beat)] = 1'b1;
    if (quarantined[record]) begin
      quarantine_count++;
      continue;
    end
    same = 1'b1;
    for (int beat = 0; beat < record_beats[record]; beat++) begin
      logic [47:0] seen_at;
      seen_at = found[record] + 48'(32 * beat);
      if (!u_host.memory.exists(seen_at) ||
          u_host.memory[seen_at] !== campaign_expected[record_address[record]+48'(32*beat)])
        same = 1'b0;
    end
    if (same) begin
      as_model++;
      continue;
    end
    chunk = found[record] & ~48'(chunk_bytes - 1);
    flags = chunk_flags.exists(chunk) ? chunk_flags[chunk] : 0;
    if (flags[MDK_CPLF_CORRUPT] || flags[MDK_CPLF_WRITE_ERROR] || flags[MDK_CPLF_DATA_PARITY] ||
        error_chunk.exists(chunk) ||
        (!chunk_flags.exists(chunk) && corrupt_context.exists(record_context[record])))
      excused++;
    else begin
      string lanes;
      lanes = "";
      for (int beat = 0; beat < record_beats[record]; beat++) begin
        logic [47:0] seen_at;
        logic [255:0] seen;
        logic [255:0] expected;
        seen_at = found[record] + 48'(32 * beat);
        expected = campaign_expected[record_address[record]+48'(32*beat)];
        seen = u_host.memory.exists(seen_at) ? u_host.memory[seen_at] : 'x;
        for (int lane = 0; lane < 32; lane++)
          if (seen[8*lane+:8] !== expected[8*lane+:8])
            lanes = {lanes, $sformatf(" beat %0d lane %0d %02h for %02h", beat, lane,
                                      seen[8*lane+:8], expected[8*lane+:8])};
      end
      foreach (u_host.seen_evt[index]) begin
        logic [127:0] entry;
        logic [47:0] named;
        entry = u_host.seen_evt[index];
        named = {entry[79:64], entry[63:32]} & ~48'(chunk_bytes - 1);
        if (entry[MDK_EVT_ENTRY_PARITY] && entry[7:0] == MDK_EVT_WRITE_ERROR &&
            (int'(entry[23:8]) == record_context[record] || $countones(named ^ chunk) <= 1))
          lanes = {lanes, $sformatf(", write error event %0d with its entry parity flag names %012h context %0d",
                                    index, named, entry[23:8])};
      end
      difference($sformatf({"record %0d (read id %016h) at %012h changed without a flag,",
                            " context %0d, chunk flags %02h%s, changed:%s"}, record,
                           record_read_id[record], found[record], record_context[record], flags,
                           untrusted_chunk.exists(chunk) ?
                           ", named by a write error event with its entry parity flag" : "",
                           lanes));
    end
  end

  // a record whose header was hit after the check can only be missing inside
  // a flagged chunk
  garbage_flagged = 1'b0;
  if (u_host.memory.first(address) != 0) begin
    do begin
      logic [47:0] chunk;
      chunk = address & ~48'(chunk_bytes - 1);
      if (!u_host.in_ring(address) && !in_free_ring(address) && !claimed.exists(address) &&
          ((chunk_flags.exists(chunk) && (chunk_flags[chunk] & CHUNK_FLAGGED) != 0) ||
           error_chunk.exists(chunk)))
        garbage_flagged = 1'b1;
    end while (u_host.memory.next(address) != 0);
  end

  // a missing record whose header landed with one read identifier bit changed
  // must carry a flag like any other changed record
  foreach (found[record]) begin
    if (found[record] !== '1) continue;
    if (u_host.memory.first(address) != 0) begin
      do begin
        logic [255:0] word;
        logic [47:0] chunk;
        word = u_host.memory[address];
        chunk = address & ~48'(chunk_bytes - 1);
        if (!u_host.in_ring(address) && !in_free_ring(address) && word[7:0] == MDK_MAGIC &&
            word[15:8] == MDK_VERSION && !record_of_id.exists(word[95:32]) &&
            $countones(word[95:32] ^ record_read_id[record]) == 1) begin
          if (word[8*MDK_HDR_OUTCOME+MDK_OUTB_PARITY] || error_chunk.exists(chunk) ||
              (chunk_flags.exists(chunk) && (chunk_flags[chunk] & CHUNK_FLAGGED) != 0))
            $display("campaign: record %0d landed at %012h with its read id changed, flagged",
                     record, address);
          else
            difference($sformatf("record %0d landed at %012h with its read id changed, no flag",
                                 record, address));
        end
      end while (u_host.memory.next(address) != 0);
    end
  end
  if (missing > strays && !garbage_flagged)
    difference($sformatf("%0d records never reached host memory", missing));

  // upsets found
  flagged = 0;
  lost = 0;
  per_ram_injected = '{default: 0};
  per_ram_flagged = '{default: 0};
  foreach (upsets[number]) begin
    bit hit;
    hit = 1'b0;
    upset_hit.push_back(1'b0);
    if (upsets[number].lost_cycle != 0) begin
      lost++;
      $display("campaign lost: %s %s injected at cycle %0d, written at %0d",
               ram_names[upsets[number].ram], upset_location(upsets[number]),
               upsets[number].cycle, upsets[number].lost_cycle);
      continue;
    end
    foreach (reports[index]) begin
      if (report_matches(upsets[number], reports[index])) begin
        hit = 1'b1;
        break;
      end
    end
    if (!hit) hit = quarantine_matches(upsets[number], quarantined);
    per_ram_injected[upsets[number].ram]++;
    upset_hit[number] = hit;
    if (hit) begin
      flagged++;
      per_ram_flagged[upsets[number].ram]++;
    end else begin
      longint raised_at;
      raised_at = -1;
      foreach (raised[index]) begin
        if (report_matches(upsets[number], raised[index])) begin
          raised_at = raised[index].cycle;
          break;
        end
      end
      $display("campaign miss: %s %s injected at cycle %0d, %s%s", ram_names[upsets[number].ram],
               upset_location(upsets[number]), upsets[number].cycle,
               raised_at < 0 ? "raised by no unit" :
               $sformatf("raised at cycle %0d and lost in the log", raised_at),
               upsets[number].masked_cycle == 0 ? "" :
               $sformatf(", read at cycle %0d by a burst whose write queue entry failed",
                         upsets[number].masked_cycle));
    end
  end

  // a ring store row takes at most one upset between its write and its read,
  // so each read finds one failed byte, which the row check restores. such an
  // entry leaves without its entry parity flag and must match the accepted
  // entry in the ring checker, and only the log names the upset. an entry with
  // the flag needs two failed bytes in one row, which no campaign places
  foreach (upsets[number]) begin
    if (upsets[number].ram == RAM_RING_STORE && upsets[number].lost_cycle == 0) begin
      int ring;
      ring = upsets[number].entry < RING_CPL_ROWS ? 0 : 1;
      ring_placed[ring]++;
      if (upset_hit[number]) ring_logged[ring]++;
    end
  end
  for (int ring = 0; ring < 2; ring++) begin
    $display("campaign ring %s: %0d entries with the entry parity flag, %0d upsets logged of %0d",
             ring == 0 ? "completions" : "events", ring_flagged[ring], ring_logged[ring],
             ring_placed[ring]);
    if (ring_flagged[ring] != 0)
      difference($sformatf("%0d ring %s with the entry parity flag for %0d single-byte upsets",
                           ring_flagged[ring], ring == 0 ? "completions" : "events",
                           ring_placed[ring]));
  end

  // a prefetch row or mark upset that reaches the head is posted as a corrupt
  // free chunk, so there can be no more such events than those upsets
  begin
    int corrupt_events;
    int prefetch_placed;
    corrupt_events = 0;
    prefetch_placed = 0;
    foreach (u_host.seen_evt[index])
      if (u_host.seen_evt[index][7:0] == MDK_EVT_FREE_CORRUPT &&
          !u_host.seen_evt[index][MDK_EVT_ENTRY_PARITY])
        corrupt_events++;
    foreach (upsets[number])
      if (upsets[number].ram == RAM_PREFETCH || upsets[number].ram == RAM_PF_MARKS)
        prefetch_placed++;
    $display("campaign prefetch: %0d free chunk corrupt events for %0d upsets placed",
             corrupt_events, prefetch_placed);
    if (corrupt_events > prefetch_placed)
      difference($sformatf("%0d free chunk corrupt events for %0d prefetch upsets",
                           corrupt_events, prefetch_placed));
  end

  // a key queue report quarantines its record. sequence 0 also stands for no
  // record, so such a report names none
  foreach (reports[index]) begin
    int record;
    if (reports[index].source != SOURCE_KEY_QUEUE || reports[index].cycle >= flush_cycle ||
        reports[index].sequence_number == 0)
      continue;
    if (!record_of_sequence.exists(reports[index].sequence_number)) begin
      difference($sformatf("key queue report with sequence %0d, which no record has",
                           reports[index].sequence_number));
      continue;
    end
    record = record_of_sequence[reports[index].sequence_number];
    if (found[record] !== '1 && !quarantined[record])
      difference($sformatf("key queue report for record %0d, which landed without quarantine",
                           record));
  end

  if (store_writes != u_stream.beat_count())
    $display("campaign note: %0d record store writes for %0d beats, row owners are approximate",
             store_writes, u_stream.beat_count());
  for (int ram = 0; ram < CAMPAIGN_RAMS; ram++)
    $display("campaign %s %0d of %0d flagged", ram_names[ram], per_ram_flagged[ram],
             per_ram_injected[ram]);
  $display("campaign records: %0d compared, %0d as the model, %0d quarantined", found.size(),
           as_model, quarantine_count);
  $display("campaign records: %0d changed in a flagged chunk, %0d missing, %0d quarantined strays",
           excused, missing, strays);
  $display("campaign log: %0d reports read, %0d lost to overflow, %0d upsets not placed",
           reports.size(), overflow, not_injected);
  foreach (reports[index]) if (reports[index].cycle >= flush_cycle) after_flush++;
  $display("campaign log: %0d reports read after the flush began, not counted", after_flush);
  for (int source = 1; source < 32; source++) begin
    int count;
    count = 0;
    foreach (reports[index]) if (reports[index].source == source) count++;
    if (count != 0) $display("campaign log: source %0d reported %0d times", source, count);
  end
  $display("campaign log: %0d upsets lost to a rewrite before any read, not counted", lost);
  $display("campaign log: irq checked high at %0d nonempty log polls", irq_checks);
  $display("campaign W: %0d beats with every strobe low", empty_strobe_beats);
  $display("campaign: %0d of %0d upsets flagged (%0.2f%%)", flagged, upsets.size() - lost,
           upsets.size() == lost ? 0.0 : 100.0 * real'(flagged) / real'(upsets.size() - lost));
  if (upsets.size() == lost) difference("no upset was injected");
endtask

// the space-saving table has no scrub, so every entry is read once through
// the window, which logs a parity error like an update does
task automatic space_sweep();
  logic [31:0] status;
  int bad;
  bad = 0;
  u_regs.write(MDK_REG_TBL_SEL, 32'(MDK_TBL_SPACE_SAVING));
  for (int entry = 0; entry < SPACE_ENTRIES; entry++) begin
    u_regs.write(MDK_REG_TBL_INDEX, 32'(entry));
    u_regs.write(MDK_REG_TBL_CMD, 32'(MDK_TBL_CMD_READ));
    u_regs.poll(MDK_REG_TBL_STATUS, 32'd1, 32'd0, 0);
    u_regs.read(MDK_REG_TBL_STATUS, status);
    if (status[1]) bad++;
  end
  $display("campaign log: %0d space-saving entries read bad through the window", bad);
endtask

task automatic campaign_counters();
  logic [31:0] count[5];
  u_regs.read(MDK_REG_RECORDS_IN, count[0]);
  u_regs.read(MDK_REG_MALFORMED, count[1]);
  u_regs.read(MDK_REG_DELIVERED, count[2]);
  u_regs.read(MDK_REG_DROPPED, count[3]);
  u_regs.read(MDK_REG_QUARANTINED, count[4]);
  if (count[0] != 32'(record_read_id.size()))
    difference($sformatf("RECORDS_IN: expected %0d seen %0d", record_read_id.size(), count[0]));
  if (count[1] + count[2] + count[3] + count[4] != count[0])
    difference($sformatf("RECORDS_IN %0d, outcome counters %0d %0d %0d %0d", count[0],
                         count[1], count[2], count[3], count[4]));
endtask

task automatic run_campaign(input string dir);
  int free_entries;
  int overflow;

  phase_name = dir;
  read_run({dir, "/run.txt"});
  deadline = cycle + run_value("watchdog", 0);
  chunk_bytes = run_value("chunk_bytes", 4096);
  u_host.wlat_min = int'(run_value("wlat_min", 1));
  u_host.wlat_max = int'(run_value("wlat_max", 1));
  u_host.rlat_min = int'(run_value("rlat_min", 1));
  u_host.rlat_max = int'(run_value("rlat_max", 1));
  u_host.ready_pct = int'(run_value("ready_pct", 100));
  u_host.cons_delay = int'(run_value("cons_delay", 0));
  u_host.clear_memory();
  u_host.set_rings(48'(run_value("cpl_base", 0)), int'(run_value("cpl_log2", 1)),
                   48'(run_value("evt_base", 0)), int'(run_value("evt_log2", 1)));
  u_host.load_free({dir, "/free.txt"}, 48'(run_value("free_base", 0)),
                   int'(run_value("free_log2", 1)), free_entries);
  u_stream.load({dir, "/stim.txt"});
  u_stream.gap_pct = int'(run_value("gap_pct", 0));
  read_campaign(dir);
  u_host.watch_on = 1'b1;
  cons_enable = 1'b1;

  // configuration, tables and run
  u_regs.play({dir, "/csr.txt"});
  u_regs.write(REG_FREE_PROD, 32'(free_entries));
  prefetch_next = 0;
  foreach (port_upset[ram, row]) begin
    port_upset[ram][row] = -1;
    port_live[ram][row] = 1'b0;
    port_read[ram][row] = 1'b0;
  end
  campaign_on = 1'b1;
  fork
    pop_reports();
    inject_all();
  join_none
  u_stream.playing = 1'b1;
  while (!u_stream.done()) @(posedge clk);
  u_stream.playing = 1'b0;

  // the scrub gets a full pass of every RAM after the last record
  u_regs.write(MDK_REG_CTRL, 32'd0);
  slow_poll(32'd1 << MDK_ST_IDLE, 32'd1 << MDK_ST_IDLE);
  show_overflow("after the stream");
  repeat (int'(run_value("campaign_tail", 0))) @(posedge clk);
  show_overflow("after the scrub passes");

  // a flush is refused unless the block is idle, and a context scrub finding in
  // commit makes it busy for a few cycles, so the scrub stops first. it also
  // stops before the window sweep, because its repeated bucket reports would
  // fill the log while the sweep's reports come in
  u_regs.write(MDK_REG_SCRUB_CTRL, 32'd0);
  repeat (64) @(posedge clk);
  slow_poll(32'd1 << MDK_ST_IDLE, 32'd1 << MDK_ST_IDLE);
  log_empty_poll();
  space_sweep();
  log_empty_poll();
  show_overflow("before the flush");

  // every open chunk gets a completion
  flush_cycle = cycle;
  u_regs.write(MDK_REG_CMD, 32'd1 << MDK_CMD_FLUSH);
  slow_poll(32'd1 << MDK_ST_FLUSH_BUSY, 32'd0);
  slow_poll(32'd1 << MDK_ST_QUIESCENT, 32'd1 << MDK_ST_QUIESCENT);
  while (u_host.cycle - u_host.last_write_cycle < QUIET_CYCLES) @(posedge clk);
  popper_stop = 1'b1;
  campaign_on = 1'b0;
  u_host.watch_on = 1'b0;
  cons_enable = 1'b0;
  while (cons_busy) @(posedge clk);
  u_host.take_entries(0);
  u_host.take_entries(1);
  drain_reports(overflow);
  report_throughput();

  campaign_counters();
  campaign_results(overflow);
  $display("%s: %0d records, %0d completions, %0d events", dir, u_stream.records_sent,
           u_host.seen_cpl.size(), u_host.seen_evt.size());
endtask
