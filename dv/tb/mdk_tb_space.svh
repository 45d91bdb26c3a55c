localparam int SPACE_ENTRIES = 64;

// states of each entry per clear epoch, window words 0 to 2
logic [95:0] space_states[int][int][$];
int space_epoch = 0;
int space_position[int];
bit space_watch = 1'b0;
bit space_watch_busy = 1'b0;
int space_watch_reads = 0;

task automatic load_space_states(input string dir);
  int file;
  string line;
  int epoch;
  int entry;
  logic [31:0] word[3];
  space_states.delete();
  space_position.delete();
  space_epoch = 0;
  file = $fopen({dir, "/expect_space.txt"}, "r");
  if (file == 0) return;
  while ($fgets(line, file) > 0) begin
    if (line.len() < 2 || line.getc(0) == "#") continue;
    if ($sscanf(line, "%h %h %h %h %h", epoch, entry, word[0], word[1], word[2]) != 5)
      $fatal(1, "%s/expect_space.txt: bad line %s", dir, line);
    space_states[epoch][entry].push_back({word[2], word[1], word[0]});
  end
  $fclose(file);
endtask

function automatic bit space_checked(input string dir);
  return file_exists({dir, "/expect_space.txt"});
endfunction

function automatic bit space_matches(input logic [95:0] seen, input logic [95:0] expected);
  return seen === expected;
endfunction

function automatic logic [95:0] space_final(input int epoch, input int entry);
  if (!space_states.exists(epoch) || !space_states[epoch].exists(entry)) return '0;
  return space_states[epoch][entry][$];
endfunction

function automatic string space_text(input logic [95:0] words);
  return $sformatf("key %04h%08h valid %0d count %0d error %0d", words[47:32], words[31:0],
                   words[63], words[79:64], words[95:80]);
endfunction

// one window read of table 5, with the unused words and the status checked
task automatic read_space_entry(input int entry, output logic [95:0] words);
  logic [31:0] data;
  logic [31:0] status;

  fork
    begin
      u_regs.write(MDK_REG_TBL_SEL, 32'(MDK_TBL_SPACE_SAVING));
      u_regs.write(MDK_REG_TBL_INDEX, 32'(entry));
      u_regs.write(MDK_REG_TBL_CMD, 32'(MDK_TBL_CMD_READ));
      u_regs.poll(MDK_REG_TBL_STATUS, 32'd1, 32'd0, 0);
      u_regs.read(MDK_REG_TBL_STATUS, status);
      if (status != 0)
        difference($sformatf("space-saving entry %0d: TBL_STATUS %08h after the read", entry, status));
      for (int word = 0; word < 3; word++) begin
        u_regs.read(MDK_REG_TBL_DATA0 + 16'(4 * word), data);
        words[32*word+:32] = data;
      end
      for (int word = 3; word < 8; word++) begin
        u_regs.read(MDK_REG_TBL_DATA0 + 16'(4 * word), data);
        if (data != 0)
          difference($sformatf("space-saving entry %0d: TBL_DATA%0d reads %08h", entry, word, data));
      end
    end
  join
endtask

task automatic compare_space_table(input int epoch, input string when);
  logic [95:0] words;

  fork
    begin
      for (int entry = 0; entry < SPACE_ENTRIES; entry++) begin
        read_space_entry(entry, words);
        if (!space_matches(words, space_final(epoch, entry)))
          difference($sformatf("space-saving entry %0d %s: expected %s seen %s", entry, when,
                               space_text(space_final(epoch, entry)), space_text(words)));
      end
    end
  join
endtask

// a read under traffic must show a state that the entry passes through, and
// never one older than the previous read of the same entry
mdk_tb_random space_random = new("space watch");

task automatic watch_space_table();
  logic [95:0] words;
  int entry;
  int position;

  fork
    begin
      forever begin
        while (!space_watch) @(posedge clk);
        space_watch_busy = 1'b1;
        entry = space_random.range(SPACE_ENTRIES - 1);
        read_space_entry(entry, words);
        position = space_position.exists(entry) ? space_position[entry] : -1;
        if (position < 0 && space_matches(words, '0)) begin
          space_watch_reads++;
        end else begin
          int found;
          found = -1;
          if (space_states.exists(space_epoch) && space_states[space_epoch].exists(entry))
            for (int index = position < 0 ? 0 : position;
                 index < space_states[space_epoch][entry].size() && found < 0; index++)
              if (space_matches(words, space_states[space_epoch][entry][index])) found = index;
          if (found < 0)
            difference($sformatf("space-saving entry %0d under traffic: %s is no state at or after %0d",
                                 entry, space_text(words), position));
          else space_position[entry] = found;
          space_watch_reads++;
        end
        space_watch_busy = 1'b0;
        repeat (20 + space_random.range(100)) @(posedge clk);
      end
    end
  join
endtask

initial watch_space_table();

task automatic stop_space_watch();
  fork
    begin
      space_watch = 1'b0;
      while (space_watch_busy) @(posedge clk);
    end
  join
endtask

// with every record of the first part committed: the table as predicted, the
// clear command, an empty table, and window commands that table 5 refuses
task automatic clear_space_table();
  logic [95:0] words;

  fork
    begin
      compare_space_table(0, "before the clear");
      u_regs.write(MDK_REG_CTRL, 32'd0);
      u_regs.poll(MDK_REG_STATUS, 32'd1 << MDK_ST_IDLE, 32'd1 << MDK_ST_IDLE, 0);
      u_regs.write(MDK_REG_CMD, 32'd1 << MDK_CMD_SS_CLEAR);
      for (int entry = 0; entry < SPACE_ENTRIES; entry++) begin
        read_space_entry(entry, words);
        if (!space_matches(words, '0))
          difference($sformatf("space-saving entry %0d after the clear: %s", entry, space_text(words)));
      end
      u_regs.write(MDK_REG_TBL_SEL, 32'(MDK_TBL_SPACE_SAVING));
      u_regs.write(MDK_REG_TBL_INDEX, 32'd3);
      u_regs.write(MDK_REG_TBL_DATA0, 32'h1234_5678);
      u_regs.write_refused(MDK_REG_TBL_CMD, 32'(MDK_TBL_CMD_WRITE));
      u_regs.write(MDK_REG_TBL_INDEX, 32'(SPACE_ENTRIES));
      u_regs.write_refused(MDK_REG_TBL_CMD, 32'(MDK_TBL_CMD_READ));
      u_regs.read_check(MDK_REG_TBL_STATUS, 32'd0);
      read_space_entry(3, words);
      if (!space_matches(words, '0))
        difference($sformatf("space-saving entry 3 after a refused write: %s", space_text(words)));
      space_epoch = 1;
      space_position.delete();
      $display("space-saving table cleared after %0d records, %0d reads under traffic so far",
               u_stream.records_sent, space_watch_reads);
      u_regs.write(MDK_REG_CTRL, 32'd1);
    end
  join
endtask
