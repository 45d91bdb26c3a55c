bit drain_posts_running = 1'b0;

// the drain starts once the sample records have settled, and the stream goes
// on while it runs
task automatic drain_posts_start();
  fork
    begin
      u_regs.write(MDK_REG_CMD, 32'd1 << MDK_CMD_DRAIN);
      drain_posts_running = 1'b1;
      $display("drain after %0d records at cycle %0d", u_stream.records_sent, cycle);
      fork
        begin
          logic [31:0] status;
          longint started;
          started = cycle;
          forever begin
            u_regs.read(MDK_REG_STATUS, status);
            if (!status[MDK_ST_DRAIN_BUSY]) break;
            repeat (20) @(posedge clk);
          end
          $display("drain done after %0d cycles, %0d records sent", cycle - started,
                   u_stream.records_sent);
          drain_posts_running = 1'b0;
        end
      join_none
    end
  join
endtask

function automatic bit event_below_half(input logic [127:0] entry);
  for (int field = 0; field < 6; field++)
    if (event_field(entry, field) >= (field < 4 ? 512 : 8192)) return 1'b0;
  return 1'b1;
endfunction

// every sample row is posted once before the marker, and the undetermined
// posts and row left are those of one cut that the model gives. the event
// list is then taken in the order seen, with the phase the model gives each
// index
task automatic check_drain_posts(input string dir);
  int file;
  string line;
  string kind;
  string rest;
  logic [31:0] word[4];
  int value[6];
  int undetermined;
  logic [127:0] sample_post[int];
  logic [127:0] marker;
  int cut_first[$];
  int cut_count[$];
  bit cut_drained[$];
  logic [127:0] cut_drain_post[$];
  int cut_row[$][6];
  logic [127:0] cut_half[$];
  bit phase[int];
  bit posted[int];
  logic [127:0] half_seen[$];
  logic [127:0] drained_seen[$];
  int markers;
  int marker_at;
  int last_sample_at;
  int drained_at;
  int chosen;
  logic [MDK_CR_DATA_W-1:0] row;
  int row_seen[6];

  fork
    begin
      file = $fopen({dir, "/expect_drain_posts.txt"}, "r");
      if (file == 0) $fatal(1, "cannot open %s/expect_drain_posts.txt", dir);
      while ($fgets(line, file) > 0) begin
        if (line.len() < 2 || line.getc(0) == "#") continue;
        if (line.getc(line.len() - 1) == "\n") line = line.substr(0, line.len() - 2);
        void'(split_word(line, kind, rest));
        case (kind)
          "u": void'($sscanf(rest, "%h", undetermined));
          "s", "h", "d": begin
            logic [127:0] entry;
            if ($sscanf(rest, "%h %h %h %h", word[0], word[1], word[2], word[3]) != 4)
              $fatal(1, "%s/expect_drain_posts.txt: bad line %s", dir, line);
            entry = {word[3], word[2], word[1], word[0]};
            if (kind == "s" && entry[7:0] == 8'(EVT_TYPE_DRAIN_DONE)) marker = entry;
            else if (kind == "s") sample_post[int'(entry[23:8])] = entry;
            else if (kind == "h") begin
              cut_half.push_back(entry);
              cut_count[cut_count.size()-1]++;
            end else begin
              cut_drained[cut_drained.size()-1] = 1'b1;
              cut_drain_post[cut_drain_post.size()-1] = entry;
            end
          end
          "c": begin
            cut_first.push_back(cut_half.size());
            cut_count.push_back(0);
            cut_drained.push_back(1'b0);
            cut_drain_post.push_back('0);
          end
          "r": begin
            if ($sscanf(rest, "%h %h %h %h %h %h", value[0], value[1], value[2], value[3], value[4],
                        value[5]) != 6)
              $fatal(1, "%s/expect_drain_posts.txt: bad line %s", dir, line);
            cut_row.push_back(value);
          end
          "p": begin
            int index;
            int bit_value;
            void'($sscanf(rest, "%h %h", index, bit_value));
            phase[index] = bit_value != 0;
          end
          default: $fatal(1, "%s/expect_drain_posts.txt: bad line %s", dir, line);
        endcase
      end
      $fclose(file);
      if (cut_row.size() != cut_first.size() || sample_post.size() == 0)
        $fatal(1, "%s/expect_drain_posts.txt is incomplete", dir);

      // sort the events seen
      markers = 0;
      marker_at = -1;
      last_sample_at = -1;
      drained_at = -1;
      foreach (u_host.seen_evt[index]) begin
        logic [127:0] entry;
        int context_number;
        entry = u_host.seen_evt[index];
        entry[31] = 1'b0;
        context_number = int'(entry[23:8]);
        if (entry[7:0] == 8'(EVT_TYPE_DRAIN_DONE)) begin
          markers++;
          marker_at = index;
          if (entry !== marker)
            difference($sformatf("event %0d: expected the drain marker %s seen %s", index,
                                 entry_text(marker), entry_text(entry)));
        end else if (context_number == undetermined) begin
          if (event_below_half(entry)) begin
            drained_seen.push_back(entry);
            drained_at = index;
          end else begin
            half_seen.push_back(entry);
          end
        end else if (!sample_post.exists(context_number)) begin
          difference($sformatf("event %0d: not expected, seen %s", index, entry_text(entry)));
        end else begin
          if (posted.exists(context_number))
            difference($sformatf("event %0d: context %0d posted twice", index, context_number));
          else if (entry !== sample_post[context_number])
            difference($sformatf("event %0d: expected %s seen %s", index,
                                 entry_text(sample_post[context_number]), entry_text(entry)));
          posted[context_number] = 1'b1;
          last_sample_at = index;
        end
      end
      if (markers != 1) difference($sformatf("%0d drain markers, expected 1", markers));
      foreach (sample_post[context_number])
        if (!posted.exists(context_number))
          difference($sformatf("the drain never posted context %0d: expected %s", context_number,
                               entry_text(sample_post[context_number])));
      if (last_sample_at > marker_at || drained_at > marker_at)
        difference($sformatf("a drain post at event %0d follows the marker at event %0d",
                             last_sample_at > drained_at ? last_sample_at : drained_at, marker_at));

      // the cut whose posts and row left match
      read_counter_row(undetermined, row);
      row_seen[0] = int'(row[MDK_CR_PASS+:MDK_CNT_NARROW_W]);
      row_seen[1] = int'(row[MDK_CR_FAIL+:MDK_CNT_NARROW_W]);
      row_seen[2] = int'(row[MDK_CR_ONE_MM+:MDK_CNT_NARROW_W]);
      row_seen[3] = int'(row[MDK_CR_TRIM+:MDK_CNT_NARROW_W]);
      row_seen[4] = int'(row[MDK_CR_Q30+:MDK_CNT_WIDE_W]);
      row_seen[5] = int'(row[MDK_CR_YIELD+:MDK_CNT_WIDE_W]);
      chosen = -1;
      foreach (cut_first[cut]) begin
        bit same;
        same = cut_count[cut] == half_seen.size() &&
            drained_seen.size() == int'(cut_drained[cut]) && row_seen == cut_row[cut];
        for (int number = 0; same && number < cut_count[cut]; number++)
          if (half_seen[number] !== cut_half[cut_first[cut] + number]) same = 1'b0;
        if (same && cut_drained[cut] && drained_seen[0] !== cut_drain_post[cut]) same = 1'b0;
        if (same) begin
          chosen = cut;
          break;
        end
      end
      if (chosen < 0) begin
        difference($sformatf("undetermined posts match no cut of the model: %0d half-range posts, %0d drain posts, row left %0d %0d %0d %0d %0d %0d",
                             half_seen.size(), drained_seen.size(), row_seen[0], row_seen[1],
                             row_seen[2], row_seen[3], row_seen[4], row_seen[5]));
        foreach (half_seen[number])
          difference($sformatf("undetermined half-range post %0d: %s", number,
                               entry_text(half_seen[number])));
      end else begin
        $display("drain read the undetermined row after %0d of its records: %0d half-range posts, %0d drain post",
                 chosen, cut_count[chosen], cut_drained[chosen]);
        expect_rows.delete(undetermined);
        for (int field = 0; field < 6; field++)
          if (cut_row[chosen][field] != 0) expect_rows[undetermined] = cut_row[chosen];
        expect_misc["evt_prod"] = longint'(sample_post.size() + 1 + cut_count[chosen] +
                                           int'(cut_drained[chosen]));
      end

      expect_evt.delete();
      foreach (u_host.seen_evt[index]) begin
        logic [127:0] entry;
        entry = u_host.seen_evt[index];
        if (!phase.exists(index)) difference($sformatf("event %0d: more events than the model allows", index));
        else entry[31] = phase[index];
        expect_evt.push_back(entry);
      end
      if (chosen >= 0 && longint'(expect_evt.size()) != expect_misc["evt_prod"])
        difference($sformatf("%0d events seen, %0d expected", expect_evt.size(),
                             expect_misc["evt_prod"]));
      $display("drain posts: %0d samples posted, %0d events", posted.size(), u_host.seen_evt.size());
    end
  join
endtask
