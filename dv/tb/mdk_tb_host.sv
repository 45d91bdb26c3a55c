module mdk_tb_host (
    input logic clk,
    input logic rst_n,

    input  logic         m_axi_awvalid,
    output logic         m_axi_awready,
    input  logic [ 47:0] m_axi_awaddr,
    input  logic [  7:0] m_axi_awlen,
    input  logic         m_axi_wvalid,
    output logic         m_axi_wready,
    input  logic [255:0] m_axi_wdata,
    input  logic [ 31:0] m_axi_wstrb,
    input  logic         m_axi_wlast,
    output logic         m_axi_bvalid,
    input  logic         m_axi_bready,
    output logic [  1:0] m_axi_bresp,
    input  logic         m_axi_arvalid,
    output logic         m_axi_arready,
    input  logic [ 47:0] m_axi_araddr,
    input  logic [  7:0] m_axi_arlen,
    output logic         m_axi_rvalid,
    input  logic         m_axi_rready,
    output logic [255:0] m_axi_rdata,
    output logic [  1:0] m_axi_rresp,
    output logic         m_axi_rlast
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int RING_CPL = 0;
  localparam int RING_EVT = 1;
  localparam logic [15:0] REG_CPL_CONS = 16'h0150;
  localparam logic [15:0] REG_EVT_CONS = 16'h0170;
  // outstanding bursts that record and event-ring writes may hold
  localparam int SHARED_SLOTS = 252;

  typedef struct {
    logic [47:0] addr;
    int          beats;
    int          number;
    bit          fail;
  } burst_t;

  typedef struct {
    longint      due;
    logic [1:0]  resp;
    logic [47:0] addr;
  } response_t;

  typedef struct {
    logic [47:0] addr;
    int          beats;
    longint      due;
    bit          fail;
  } read_t;

  // knobs
  int wlat_min = 1;
  int wlat_max = 1;
  int rlat_min = 1;
  int rlat_max = 1;
  int ready_pct = 100;
  int bresp_err_at = -1;
  // read burst rresp_err_at (numbered from 0) is answered with SLVERR on every beat
  int rresp_err_at = -1;
  // completion-ring burst cpl_err_first (numbered from 0) gets SLVERR, and so
  // do its rewrites to the same address until it has failed cpl_err_count times
  int cpl_err_first = -1;
  int cpl_err_count = 0;
  int cpl_failures = 0;
  logic [47:0] cpl_err_addr = '0;
  int cons_delay = 0;
  int cpl_cons_delay = -1;
  // no write response leaves while set
  bit bresp_hold = 1'b0;
  // W ready stays low while set
  bit w_hold = 1'b0;
  // record bursts that get SLVERR, by address
  bit bresp_err_addrs[logic [47:0]];

  // memory, 32-byte words, byte 0 in bits 7:0
  logic [255:0] memory[logic [47:0]];
  int write_count[logic [47:0]];
  logic [255:0] expected[logic [47:0]];
  int errors = 0;

  // rings
  logic [47:0] free_base;
  int free_log2 = 0;
  logic [47:0] ring_base[2];
  int ring_log2[2];
  bit watch_on = 1'b0;
  logic [15:0] ring_cons[2];
  int ring_wait[2];
  bit ring_waiting[2];
  logic [127:0] seen_cpl[$];
  logic [127:0] seen_evt[$];
  // ring slots written since they were cleared or last taken
  bit entry_written[logic [47:0]];
  bit entry_check = 1'b0;
  // register address in 47:32, value in 31:0
  logic [47:0] cons_writes[$];

  // channel state
  burst_t aw_queue[$];
  burst_t unanswered[$];
  logic [255:0] w_data_queue[$];
  logic [31:0] w_strb_queue[$];
  bit w_last_queue[$];
  int w_beat;
  response_t b_queue[$];
  read_t r_queue[$];
  int r_beat;
  longint cycle = 0;
  longint last_write_cycle = 0;
  int bursts_accepted = 0;
  int bursts_answered = 0;
  int cpl_bursts = 0;
  int most_outstanding = 0;
  int cpl_unanswered = 0;
  int most_cpl_unanswered = 0;
  int reserve_writes = 0;
  logic [47:0] failed_addr = '0;
  int reads_accepted = 0;
  logic [47:0] failed_read_addr = '0;
  int failed_read_beats = 0;

  initial begin
    m_axi_awready <= 1'b0;
    m_axi_wready <= 1'b0;
    m_axi_bvalid <= 1'b0;
    m_axi_bresp <= RESP_OKAY;
    m_axi_arready <= 1'b0;
    m_axi_rvalid <= 1'b0;
    m_axi_rdata <= '0;
    m_axi_rresp <= RESP_OKAY;
    m_axi_rlast <= 1'b0;
  end

  `include "mdk_tb_random.svh"

  mdk_tb_random host_random = new("host");

  function automatic int draw(input int low, input int high);
    if (high <= low) return low;
    return low + int'(host_random.range(high - low));
  endfunction

  function automatic bit in_ring(input logic [47:0] addr);
    for (int ring = 0; ring < 2; ring++) begin
      if (addr >= (ring_base[ring] & ~48'h1f) &&
          addr < ring_base[ring] + (48'd16 << ring_log2[ring]))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit in_cpl_ring(input logic [47:0] addr);
    return addr >= (ring_base[RING_CPL] & ~48'h1f) &&
        addr < ring_base[RING_CPL] + (48'd16 << ring_log2[RING_CPL]);
  endfunction

  function automatic int outstanding();
    return bursts_accepted - bursts_answered;
  endfunction

  // backdoor
  task automatic clear_memory();
    memory.delete();
    write_count.delete();
    expected.delete();
    entry_written.delete();
  endtask

  task automatic poke_bytes(input logic [47:0] addr, input logic [63:0] value,
                            input int bytes);
    for (int i = 0; i < bytes; i++) begin
      logic [47:0] byte_addr;
      logic [47:0] word;
      byte_addr = addr + 48'(i);
      word = byte_addr & ~48'h1f;
      if (!memory.exists(word)) memory[word] = '0;
      memory[word][8*byte_addr[4:0]+:8] = value[8*i+:8];
    end
  endtask

  function automatic logic [127:0] peek_entry(input logic [47:0] addr);
    logic [47:0] word;
    word = addr & ~48'h1f;
    if (!memory.exists(word)) return '0;
    return memory[word][8*addr[4:0]+:128];
  endfunction

  task automatic load_expected(input string path);
    int file;
    string line;
    logic [47:0] addr;
    logic [255:0] data;

    fork
      begin
        file = $fopen(path, "r");
        if (file == 0) $fatal(1, "cannot open %s", path);
        while ($fgets(line, file) > 0) begin
          if (line.len() < 2 || line.getc(0) == "#") continue;
          if ($sscanf(line, "%h %h", addr, data) != 2) $fatal(1, "%s: bad line %s", path, line);
          expected[addr] = data;
        end
        $fclose(file);
      end
    join
  endtask

  task automatic load_free(input string path, input logic [47:0] base, input int log2_size,
                           output int entries);
    int file;
    string line;
    logic [63:0] entry;

    fork
      begin
        entries = 0;
        free_base = base;
        free_log2 = log2_size;
        file = $fopen(path, "r");
        if (file == 0) $fatal(1, "cannot open %s", path);
        while ($fgets(line, file) > 0) begin
          if (line.len() < 2 || line.getc(0) == "#") continue;
          if ($sscanf(line, "%h", entry) != 1) $fatal(1, "%s: bad line %s", path, line);
          if (entries >= (1 << log2_size))
            $fatal(1, "%s holds more entries than the free ring has slots", path);
          poke_bytes(base + 48'(8 * entries), entry, 8);
          entries++;
        end
        $fclose(file);
      end
    join
  endtask

  task automatic set_rings(input logic [47:0] cpl_base, input int cpl_log2,
                           input logic [47:0] evt_base, input int evt_log2);
    ring_base[RING_CPL] = cpl_base;
    ring_log2[RING_CPL] = cpl_log2;
    ring_base[RING_EVT] = evt_base;
    ring_log2[RING_EVT] = evt_log2;
    ring_cons[RING_CPL] = '0;
    ring_cons[RING_EVT] = '0;
    ring_waiting[RING_CPL] = 1'b0;
    ring_waiting[RING_EVT] = 1'b0;
    seen_cpl.delete();
    seen_evt.delete();
    cons_writes.delete();
    cpl_bursts = 0;
    cpl_failures = 0;
    most_outstanding = 0;
    cpl_unanswered = 0;
    most_cpl_unanswered = 0;
    reserve_writes = 0;
    reads_accepted = 0;
  endtask

  // a completion may only be written once every burst of its chunk has its
  // response
  task automatic check_completion(input logic [127:0] entry);
    logic [47:0] chunk;
    logic [47:0] chunk_end;
    chunk = {entry[79:64], entry[63:32]};
    chunk_end = chunk + 48'(entry[96+:17]);
    foreach (unanswered[index]) begin
      if (unanswered[index].addr < chunk_end &&
          unanswered[index].addr + 48'(32 * unanswered[index].beats) > chunk) begin
        errors++;
        $display("ERROR: completion for %012h written before the response to burst %0d at %012h",
                 chunk, unanswered[index].number, unanswered[index].addr);
      end
    end
  endtask

  // write channels
  task automatic store_beat(input burst_t burst, input int beat, input logic [255:0] data,
                            input logic [31:0] strb);
    logic [47:0] word;
    word = (burst.addr & ~48'h1f) + 48'(32 * beat);
    for (int half = 0; half < 2; half++) begin
      logic [47:0] entry_addr;
      entry_addr = word + 48'(16 * half);
      if (&strb[16*half+:16] && entry_addr >= ring_base[RING_CPL] &&
          entry_addr < ring_base[RING_CPL] + (48'd16 << ring_log2[RING_CPL]))
        check_completion(data[128*half+:128]);
    end
    // a ring beat strobes only its ring's own slots, and only one of them
    // when the ring base is not 32-byte aligned
    if (in_ring(word)) begin
      for (int ring = 0; ring < 2; ring++) begin
        if (ring_base[ring][4] && |strb[15:0] && |strb[31:16] &&
            word >= (ring_base[ring] & ~48'h1f) &&
            word < ring_base[ring] + (48'd16 << ring_log2[ring])) begin
          errors++;
          $display("ERROR: write burst %0d strobes both halves of %012h in ring %0d, %s",
                   burst.number, word, ring, "whose base is not 32-byte aligned");
        end
      end
      for (int half = 0; half < 2; half++) begin
        logic [47:0] entry_addr;
        bit owned;
        entry_addr = word + 48'(16 * half);
        owned = 1'b0;
        for (int ring = 0; ring < 2; ring++)
          if (entry_addr >= ring_base[ring] &&
              entry_addr < ring_base[ring] + (48'd16 << ring_log2[ring]))
            owned = 1'b1;
        if (|strb[16*half+:16] && !owned) begin
          errors++;
          $display("ERROR: write burst %0d beat %0d strobes %012h, outside the rings",
                   burst.number, beat, entry_addr);
        end
        if (|strb[16*half+:16]) entry_written[entry_addr] = 1'b1;
      end
    end
    if (!in_ring(word)) begin
      if (!expected.exists(word)) begin
        errors++;
        $display("ERROR: write burst %0d beat %0d to %012h, which no record may write",
                 burst.number, beat, word);
      end else if (write_count.exists(word)) begin
        errors++;
        $display("ERROR: write burst %0d beat %0d writes %012h a second time", burst.number, beat,
                 word);
      end
    end
    if (!memory.exists(word)) memory[word] = '0;
    for (int lane = 0; lane < 32; lane++) begin
      if (strb[lane]) memory[word][8*lane+:8] = data[8*lane+:8];
    end
    if (write_count.exists(word)) write_count[word]++;
    else write_count[word] = 1;
  endtask

  task automatic drain_writes();
    while (aw_queue.size() != 0 && w_data_queue.size() != 0) begin
      burst_t burst;
      bit last;
      burst = aw_queue[0];
      last = w_last_queue.pop_front();
      store_beat(burst, w_beat, w_data_queue.pop_front(), w_strb_queue.pop_front());
      w_beat++;
      if (last || w_beat > burst.beats) begin
        response_t response;
        if (w_beat != burst.beats) begin
          errors++;
          $display("ERROR: write burst %0d to %012h had %0d data beats for awlen %0d",
                   burst.number, burst.addr, w_beat, burst.beats - 1);
        end
        response.due = cycle + longint'(draw(wlat_min, wlat_max));
        response.resp = burst.fail ? RESP_SLVERR : RESP_OKAY;
        response.addr = burst.addr;
        b_queue.push_back(response);
        void'(aw_queue.pop_front());
        w_beat = 0;
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_bvalid <= 1'b0;
      m_axi_arready <= 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_rlast <= 1'b0;
      aw_queue.delete();
      unanswered.delete();
      w_data_queue.delete();
      w_strb_queue.delete();
      w_last_queue.delete();
      b_queue.delete();
      r_queue.delete();
      w_beat = 0;
      r_beat = 0;
      bursts_accepted = 0;
      bursts_answered = 0;
      cpl_bursts = 0;
      reads_accepted = 0;
    end else begin
      cycle++;

      // address and data
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        burst.addr = m_axi_awaddr;
        burst.beats = int'(m_axi_awlen) + 1;
        burst.number = bursts_accepted;
        burst.fail = burst.number == bresp_err_at || bresp_err_addrs.exists(m_axi_awaddr);
        if (in_ring(burst.addr) && (burst.addr[4:0] != 0 || burst.beats != 1)) begin
          errors++;
          $display("ERROR: ring write burst %0d at %012h of %0d beats, not one aligned beat",
                   burst.number, burst.addr, burst.beats);
        end
        if (in_cpl_ring(burst.addr)) begin
          if (outstanding() >= SHARED_SLOTS) reserve_writes++;
          if (cpl_bursts == cpl_err_first ||
              (cpl_failures != 0 && cpl_failures < cpl_err_count && burst.addr == cpl_err_addr))
          begin
            burst.fail = 1'b1;
            cpl_err_addr = burst.addr;
            cpl_failures++;
          end
          cpl_bursts++;
          cpl_unanswered++;
          if (cpl_unanswered > most_cpl_unanswered) most_cpl_unanswered = cpl_unanswered;
        end
        aw_queue.push_back(burst);
        unanswered.push_back(burst);
        bursts_accepted++;
        if (outstanding() > most_outstanding) most_outstanding = outstanding();
        last_write_cycle = cycle;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_data_queue.push_back(m_axi_wdata);
        w_strb_queue.push_back(m_axi_wstrb);
        w_last_queue.push_back(m_axi_wlast);
        last_write_cycle = cycle;
      end
      drain_writes();
      m_axi_awready <= host_random.range(99) < ready_pct;
      m_axi_wready <= (host_random.range(99) < ready_pct) && !w_hold;

      // responses in order
      if (m_axi_bvalid && m_axi_bready) begin
        bursts_answered++;
        if (in_cpl_ring(unanswered[0].addr)) cpl_unanswered--;
        void'(unanswered.pop_front());
      end
      if (!m_axi_bvalid || m_axi_bready) begin
        if (b_queue.size() != 0 && b_queue[0].due <= cycle && !bresp_hold) begin
          response_t response;
          response = b_queue.pop_front();
          m_axi_bvalid <= 1'b1;
          m_axi_bresp <= response.resp;
          if (response.resp != RESP_OKAY) failed_addr = response.addr;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end

      // reads
      if (m_axi_arvalid && m_axi_arready) begin
        read_t request;
        request.addr = m_axi_araddr & ~48'h1f;
        request.beats = int'(m_axi_arlen) + 1;
        request.due = cycle + longint'(draw(rlat_min, rlat_max));
        request.fail = reads_accepted == rresp_err_at;
        if (request.fail) begin
          failed_read_addr = m_axi_araddr;
          failed_read_beats = request.beats;
        end
        reads_accepted++;
        r_queue.push_back(request);
        for (int beat = 0; beat < request.beats; beat++) begin
          logic [47:0] word;
          word = request.addr + 48'(32 * beat);
          if (word + 48'd32 <= free_base || word >= free_base + (48'd8 << free_log2)) begin
            errors++;
            $display("ERROR: read burst at %012h beat %0d lies outside the free ring",
                     m_axi_araddr, beat);
          end
        end
      end
      m_axi_arready <= host_random.range(99) < ready_pct;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        void'(r_queue.pop_front());
        r_beat = 0;
      end else if (m_axi_rvalid && m_axi_rready) begin
        r_beat++;
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        if (r_queue.size() != 0 && r_queue[0].due <= cycle && host_random.range(99) < ready_pct)
        begin
          logic [47:0] word;
          word = r_queue[0].addr + 48'(32 * r_beat);
          m_axi_rvalid <= 1'b1;
          m_axi_rdata <= memory.exists(word) ? memory[word] : '0;
          m_axi_rresp <= r_queue[0].fail ? RESP_SLVERR : RESP_OKAY;
          m_axi_rlast <= r_beat == r_queue[0].beats - 1;
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end
    end
  end

  // host driver for the completion and event rings
  // an entry is new when its phase bit matches the pass through the ring.
  // the host waits cons_delay cycles after the first new entry, takes every
  // new entry then present and hands the consumer index to the register driver
  function automatic logic [47:0] slot_address(input int ring, input logic [15:0] index);
    int slot;
    slot = int'(index) & ((1 << ring_log2[ring]) - 1);
    return ring_base[ring] + 48'(16 * slot);
  endfunction

  function automatic bit entry_new(input int ring, input logic [15:0] index);
    logic [47:0] addr;
    logic [127:0] entry;
    bit phase;
    addr = slot_address(ring, index);
    entry = peek_entry(addr);
    phase = ((int'(index) >> ring_log2[ring]) & 1) == 0;
    return entry[31] == phase;
  endfunction

  // entries written and not yet taken, up to the ring size
  function automatic int new_entries(input int ring);
    int count;
    count = 0;
    while (count < (1 << ring_log2[ring]) && entry_new(ring, ring_cons[ring] + 16'(count)))
      count++;
    return count;
  endfunction

  task automatic take_entries(input int ring);
    while (entry_new(ring, ring_cons[ring])) begin
      logic [47:0] addr;
      addr = slot_address(ring, ring_cons[ring]);
      if (entry_check && !entry_written.exists(addr)) begin
        errors++;
        $display("ERROR: %s ring index %0d at %012h taken as new, but not written since %s",
                 ring == RING_CPL ? "completion" : "event", ring_cons[ring], addr,
                 "the slot was cleared or last taken");
      end
      entry_written.delete(addr);
      if (ring == RING_CPL) seen_cpl.push_back(peek_entry(addr));
      else seen_evt.push_back(peek_entry(addr));
      ring_cons[ring]++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || !watch_on) begin
      ring_waiting[RING_CPL] = 1'b0;
      ring_waiting[RING_EVT] = 1'b0;
    end else begin
      for (int ring = 0; ring < 2; ring++) begin
        if (!ring_waiting[ring]) begin
          if (entry_new(ring, ring_cons[ring])) begin
            ring_waiting[ring] = 1'b1;
            ring_wait[ring] = ring == RING_CPL && cpl_cons_delay >= 0 ? cpl_cons_delay : cons_delay;
          end
        end
        if (ring_waiting[ring]) begin
          if (ring_wait[ring] == 0) begin
            take_entries(ring);
            cons_writes.push_back({ring == RING_CPL ? REG_CPL_CONS : REG_EVT_CONS, 16'd0,
                                   ring_cons[ring]});
            ring_waiting[ring] = 1'b0;
          end else begin
            ring_wait[ring]--;
          end
        end
      end
    end
  end

endmodule
