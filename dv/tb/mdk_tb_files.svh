string run_text[string];
logic [127:0] expect_cpl[$];
logic [127:0] expect_evt[$];
int expect_rows[int][6];
longint expect_global[string];
longint expect_misc[string];
int expect_open[logic [47:0]];
logic [47:0] expect_errlog[$];
int expect_errgroup[$];
logic [31:0] popped_entry[$];
logic [31:0] popped_sequence[$];
int untrusted_event = -1;
logic [47:0] expect_exempt[$];

function automatic bit file_exists(input string path);
  int file;
  file = $fopen(path, "r");
  if (file == 0) return 1'b0;
  $fclose(file);
  return 1'b1;
endfunction

function automatic int split_word(input string line, output string word, output string rest);
  int space;
  space = 0;
  while (space < line.len() && line.getc(space) != " ") space++;
  word = line.substr(0, space - 1);
  rest = space + 1 < line.len() ? line.substr(space + 1, line.len() - 1) : "";
  return space;
endfunction

// run.txt keys are hex except the latencies, percentages, delays and the watchdog
localparam int RUN_DECIMAL_KEYS = 11;
localparam string RUN_DECIMAL[RUN_DECIMAL_KEYS] = '{
    "wlat_min",
    "wlat_max",
    "rlat_min",
    "rlat_max",
    "ready_pct",
    "gap_pct",
    "bresp_err_at",
    "rresp_err_at",
    "cons_delay",
    "cpl_cons_delay",
    "watchdog"
};

function automatic bit run_key_decimal(input string key);
  foreach (RUN_DECIMAL[index]) if (RUN_DECIMAL[index] == key) return 1'b1;
  return 1'b0;
endfunction

// values are converted once here, so run_value stays a small lookup where it
// is inlined. a plusarg of the same name overrides a decimal knob, for stress
// runs
longint run_number[string];

task automatic read_run(input string path);
  int file;
  string line;
  string key;
  string value;
  int override;

  fork
    begin
      run_text.delete();
      run_number.delete();
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open %s", path);
      while ($fgets(line, file) > 0) begin
        if (line.len() < 2 || line.getc(0) == "#") continue;
        if (line.getc(line.len() - 1) == "\n") line = line.substr(0, line.len() - 2);
        void'(split_word(line, key, value));
        run_text[key] = value;
      end
      $fclose(file);

      foreach (run_text[name]) begin
        logic [63:0] number;
        if (run_key_decimal(name)) begin
          run_number[name] = longint'(run_text[name].atoi());
        end else begin
          void'($sscanf(run_text[name], "%h", number));
          run_number[name] = longint'(number);
        end
      end
      foreach (RUN_DECIMAL[index])
        if ($value$plusargs({RUN_DECIMAL[index], "=%d"}, override))
          run_number[RUN_DECIMAL[index]] = longint'(override);
    end
  join
endtask

function automatic longint run_value(input string key, input longint fallback);
  return run_number.exists(key) ? run_number[key] : fallback;
endfunction

task automatic read_ring(input string path, ref logic [127:0] entries[$]);
  int file;
  string line;
  logic [31:0] word[4];

  fork
    begin
      entries.delete();
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open %s", path);
      while ($fgets(line, file) > 0) begin
        if (line.len() < 2 || line.getc(0) == "#") continue;
        if ($sscanf(line, "%h %h %h %h", word[0], word[1], word[2], word[3]) != 4)
          $fatal(1, "%s: bad line %s", path, line);
        entries.push_back({word[3], word[2], word[1], word[0]});
      end
      $fclose(file);
    end
  join
endtask

task automatic load_expectations(input string dir);
  int file;
  string line;
  string kind;
  string rest;
  string name;
  string value;
  int context_number;
  int row[6];
  logic [63:0] number;

  fork
    begin
      read_ring({dir, "/expect_cpl.txt"}, expect_cpl);
      read_ring({dir, "/expect_evt.txt"}, expect_evt);

      // residual counter rows and global counters, decimal
      expect_rows.delete();
      expect_global.delete();
      file = $fopen({dir, "/expect_cnt.txt"}, "r");
      if (file == 0) $fatal(1, "cannot open %s/expect_cnt.txt", dir);
      while ($fgets(line, file) > 0) begin
        if (line.len() < 2 || line.getc(0) == "#") continue;
        if (line.getc(line.len() - 1) == "\n") line = line.substr(0, line.len() - 2);
        void'(split_word(line, kind, rest));
        if (kind == "C") begin
          if ($sscanf(rest, "%d %d %d %d %d %d %d", context_number, row[0], row[1], row[2], row[3],
                      row[4], row[5]) != 7)
            $fatal(1, "%s/expect_cnt.txt: bad line %s", dir, line);
          foreach (row[field]) expect_rows[context_number][field] = row[field];
        end else if (kind == "G") begin
          void'(split_word(rest, name, value));
          expect_global[name] = longint'(value.atoi());
        end else begin
          $fatal(1, "%s/expect_cnt.txt: bad line %s", dir, line);
        end
      end
      $fclose(file);

      // other predictions, hex
      expect_misc.delete();
      expect_errlog.delete();
      expect_errgroup.delete();
      popped_entry.delete();
      popped_sequence.delete();
      expect_exempt.delete();
      expect_open.delete();
      file = $fopen({dir, "/expect_misc.txt"}, "r");
      if (file == 0) $fatal(1, "cannot open %s/expect_misc.txt", dir);
      while ($fgets(line, file) > 0) begin
        if (line.len() < 2 || line.getc(0) == "#") continue;
        if (line.getc(line.len() - 1) == "\n") line = line.substr(0, line.len() - 2);
        void'(split_word(line, name, value));
        if (name == "open") begin
          int context_number;
          logic [47:0] chunk;
          if ($sscanf(value, "%h %h", context_number, chunk) != 2)
            $fatal(1, "%s/expect_misc.txt: bad line %s", dir, line);
          expect_open[chunk] = context_number;
          continue;
        end
        if (name == "exempt") begin
          void'($sscanf(value, "%h", number));
          expect_exempt.push_back(48'(number));
          continue;
        end
        // a fourth field puts the report in a group whose order is free
        if (name == "errlog") begin
          logic [15:0] source;
          logic [15:0] index;
          logic [15:0] sequence_number;
          int group;
          int fields;
          int words;
          group = 0;
          words = 1;
          for (int place = 0; place < value.len(); place++) if (value.getc(place) == " ") words++;
          if (words == 4)
            fields = $sscanf(value, "%h %h %h %h", source, index, sequence_number, group);
          else fields = $sscanf(value, "%h %h %h", source, index, sequence_number);
          if (fields != words || words < 3)
            $fatal(1, "%s/expect_misc.txt: bad line %s", dir, line);
          expect_errlog.push_back({source, index, sequence_number});
          expect_errgroup.push_back(group);
          continue;
        end
        void'($sscanf(value, "%h", number));
        expect_misc[name] = longint'(number);
      end
      $fclose(file);
    end
  join
endtask
