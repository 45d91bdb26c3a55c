const
  CONTEXTS: 2;
  CHUNKS: 4;
  CHUNK_UNITS: 3;
  PAGE_UNITS: 2;
  MAX_RECORD: 2;
  COUNTER_HALF: 2;
  COUNTER_MAX: 3;
  TRACKER_ROOM: 6;
  RECORD_ENTRIES: 3;
  PREFETCH_DEPTH: 2;
  EVENT_ROOM: 2;
  OPS: 4;

  -- slots and stage offsets from the read cycle
  RECORD_SLOT: 0;
  DRAIN_SLOT: 2;
  RECORD_FORWARD: 1;
  RECORD_RESULT: 4;
  RECORD_WRITE: 5;
  DRAIN_FORWARD: 2;
  DRAIN_RESULT: 3;
  DRAIN_WRITE: 5;

  -- variant switches
  FORWARD_CONTEXT: true;
  FORWARD_RECORDS_ONLY: false;

type
  Context: 0..CONTEXTS-1;
  Chunk: scalarset(CHUNKS);
  Units: 0..CHUNK_UNITS;
  RecordLength: 1..MAX_RECORD;
  Count: 0..COUNTER_MAX;
  Phase: 0..3;
  Age: 0..5;
  OpIndex: 0..OPS-1;
  OpCount: 0..OPS;
  PrefetchIndex: 0..PREFETCH_DEPTH-1;
  Unposted: 0..COUNTER_MAX+MAX_RECORD;

  OpKind: enum {record_op, drain_op};
  Owner: enum {in_prefetch, open, closed};

  ContextEntry: record
    open: boolean;
    chunk: Chunk;
    fill: Units;
    records: Units;
  end;

  Op: record
    kind: OpKind;
    row: Context;
    age: Age;
    length: RecordLength;
    read_entry: ContextEntry;
    read_count: Count;
    entry: ContextEntry;
    count: Count;
    done: boolean;
  end;

var
  phase: Phase;
  context_ram: array [Context] of ContextEntry;
  counter_ram: array [Context] of Count;
  ops: array [OpIndex] of Op;
  op_count: OpCount;

  -- inputs and credits
  input_valid: boolean;
  input_context: Context;
  input_length: RecordLength;
  prefetch: array [PrefetchIndex] of Chunk;
  prefetch_count: 0..PREFETCH_DEPTH;
  prefetch_reserved: 0..PREFETCH_DEPTH;
  tracker_used: 0..TRACKER_ROOM;
  tracker_reserved: 0..TRACKER_ROOM;
  events_used: 0..EVENT_ROOM;
  events_reserved: 0..EVENT_ROOM;
  drain_active: boolean;
  drain_row: Context;

  -- checker state
  owner: array [Chunk] of Owner;
  chunk_context: array [Chunk] of Context;
  sent_bytes: array [Chunk] of Units;
  sent_records: array [Chunk] of Units;
  unposted: array [Context] of Unposted;

-- youngest older op with a pending write to the same row, OPS if none
function forward_source(i: OpIndex; context_row: boolean): OpCount;
var source: OpCount;
begin
  source := OPS;
  for j: OpIndex do
    if j < i & ops[j].row = ops[i].row
       & (ops[j].kind = record_op | !context_row & !FORWARD_RECORDS_ONLY) then
      source := j;
    end;
  end;
  return source;
end;

procedure place_burst(c: Chunk; k: Context; start: Units; length: RecordLength; last: boolean);
begin
  assert tracker_used < TRACKER_ROOM "tracker overflow";
  tracker_used := tracker_used + 1;
  assert owner[c] = open & chunk_context[c] = k "burst to a chunk the context does not own";
  assert start = sent_bytes[c] "burst not contiguous in its chunk";
  assert start / PAGE_UNITS = (start + length - 1) / PAGE_UNITS "burst crosses a page boundary";
  assert start + length <= CHUNK_UNITS "burst past the chunk end";
  sent_bytes[c] := start + length;
  if last then
    sent_records[c] := sent_records[c] + 1;
  end;
end;

procedure place_completion(e: ContextEntry; k: Context);
begin
  assert tracker_used < TRACKER_ROOM "tracker overflow";
  tracker_used := tracker_used + 1;
  assert owner[e.chunk] = open & chunk_context[e.chunk] = k "completion for a chunk the context does not own";
  assert e.fill = sent_bytes[e.chunk] "completion bytes differ from bytes written";
  assert e.records = sent_records[e.chunk] "completion records differ from records written";
  owner[e.chunk] := closed;
  undefine chunk_context[e.chunk];
  undefine sent_bytes[e.chunk];
  undefine sent_records[e.chunk];
end;

-- record result: close, open, bursts, counter update
procedure record_result(i: OpIndex);
var e: ContextEntry;
    k: Context;
    c: Chunk;
    n: RecordLength;
    left: 0..MAX_RECORD;
    length: RecordLength;
    entries: 0..RECORD_ENTRIES;
    sum: 0..COUNTER_MAX+MAX_RECORD;
begin
  e := ops[i].entry;
  k := ops[i].row;
  n := ops[i].length;
  entries := 0;

  if e.open & e.fill + n > CHUNK_UNITS then
    place_completion(e, k);
    entries := entries + 1;
    e.open := false;
  end;

  if !e.open then
    assert prefetch_count > 0 "prefetch empty at a reserved open";
    c := prefetch[0];
    assert owner[c] = in_prefetch "opening a chunk that was not prefetched";
    for j: PrefetchIndex do
      if j + 1 < prefetch_count then
        prefetch[j] := prefetch[j + 1];
      end;
    end;
    prefetch_count := prefetch_count - 1;
    undefine prefetch[prefetch_count];
    e.open := true;
    e.chunk := c;
    e.fill := 0;
    e.records := 0;
    owner[c] := open;
    chunk_context[c] := k;
    sent_bytes[c] := 0;
    sent_records[c] := 0;
  end;
  prefetch_reserved := prefetch_reserved - 1;

  for j: OpIndex do
    if j < i then
      assert !(ops[j].kind = record_op & ops[j].row = k & !ops[j].done)
        "records of a context out of order";
    end;
  end;

  -- split at the page boundary
  left := n;
  while left > 0 do
    length := left;
    if (e.fill % PAGE_UNITS) + left > PAGE_UNITS then
      length := PAGE_UNITS - (e.fill % PAGE_UNITS);
    end;
    place_burst(e.chunk, k, e.fill, length, length = left);
    entries := entries + 1;
    e.fill := e.fill + length;
    left := left - length;
  end;
  e.records := e.records + 1;

  if e.fill = CHUNK_UNITS then
    place_completion(e, k);
    entries := entries + 1;
    e.open := false;
    undefine e.chunk;
    undefine e.fill;
    undefine e.records;
  end;
  assert entries <= RECORD_ENTRIES "record used more tracker entries than it reserved";
  tracker_reserved := tracker_reserved - RECORD_ENTRIES;

  -- counter passing half range posts and clears
  sum := ops[i].count + n;
  unposted[k] := unposted[k] + n;
  if sum >= COUNTER_HALF then
    assert unposted[k] >= sum "counter posted more than was counted";
    unposted[k] := unposted[k] - sum;
    events_used := events_used + 1;
    sum := 0;
  end;
  events_reserved := events_reserved - 1;
  assert unposted[k] = sum "counter lost or doubled an update";

  ops[i].entry := e;
  ops[i].count := sum;
  ops[i].done := true;
end;

procedure drain_result(i: OpIndex);
var k: Context;
begin
  k := ops[i].row;
  if ops[i].count > 0 then
    assert unposted[k] >= ops[i].count "drain posted more than was counted";
    unposted[k] := unposted[k] - ops[i].count;
    events_used := events_used + 1;
  end;
  events_reserved := events_reserved - 1;
  ops[i].count := 0;
  assert unposted[k] = 0 "drain lost or doubled an update";
  ops[i].done := true;
end;

procedure forward(i: OpIndex);
var j: OpCount;
begin
  if ops[i].kind = record_op then
    j := OPS;
    if FORWARD_CONTEXT then
      j := forward_source(i, true);
    end;
    if j = OPS then
      ops[i].entry := ops[i].read_entry;
    else
      assert ops[j].done "forwarded context entry not ready";
      ops[i].entry := ops[j].entry;
    end;
  end;

  j := forward_source(i, false);
  if j = OPS then
    ops[i].count := ops[i].read_count;
  else
    assert ops[j].done "forwarded counter row not ready";
    ops[i].count := ops[j].count;
  end;
  undefine ops[i].read_entry;
  undefine ops[i].read_count;
end;

startstate
begin
  phase := 0;
  for k: Context do
    context_ram[k].open := false;
    undefine context_ram[k].chunk;
    undefine context_ram[k].fill;
    undefine context_ram[k].records;
    counter_ram[k] := 0;
    unposted[k] := 0;
  end;
  undefine ops;
  op_count := 0;

  input_valid := false;
  undefine input_context;
  undefine input_length;
  undefine prefetch;
  prefetch_count := 0;
  prefetch_reserved := 0;
  tracker_used := 0;
  tracker_reserved := 0;
  events_used := 0;
  events_reserved := 0;
  drain_active := false;
  undefine drain_row;

  for c: Chunk do
    owner[c] := closed;
    undefine chunk_context[c];
    undefine sent_bytes[c];
    undefine sent_records[c];
  end;
end;

-- one clock of the commit pipeline

rule "clock"
  true
==>
var ram_reads: 0..2;
    ram_writes: 0..2;
    i: OpCount;
begin
  ram_reads := 0;
  ram_writes := 0;

  -- results first, so forwarding sees them in the same cycle
  for j: OpIndex do
    if j < op_count then
      if ops[j].kind = record_op & ops[j].age = RECORD_RESULT then
        record_result(j);
      elsif ops[j].kind = drain_op & ops[j].age = DRAIN_RESULT then
        drain_result(j);
      end;
    end;
  end;

  -- forwarding from every pending write
  for j: OpIndex do
    if j < op_count then
      if ops[j].kind = record_op & ops[j].age = RECORD_FORWARD
         | ops[j].kind = drain_op & ops[j].age = DRAIN_FORWARD then
        forward(j);
      end;
    end;
  end;

  -- write back the oldest op
  if op_count > 0 then
    if ops[0].kind = record_op & ops[0].age = RECORD_WRITE
       | ops[0].kind = drain_op & ops[0].age = DRAIN_WRITE then
      assert ops[0].done "write back before the result";
      ram_writes := ram_writes + 1;
      if ops[0].kind = record_op then
        context_ram[ops[0].row] := ops[0].entry;
      end;
      counter_ram[ops[0].row] := ops[0].count;
      for j: OpIndex do
        if j + 1 < op_count then
          ops[j] := ops[j + 1];
        end;
      end;
      op_count := op_count - 1;
      undefine ops[op_count];
    end;
  end;
  for j: OpIndex do
    if j < op_count then
      assert !(ops[j].kind = record_op & ops[j].age >= RECORD_WRITE
               | ops[j].kind = drain_op & ops[j].age >= DRAIN_WRITE)
        "write back out of order";
    end;
  end;

  -- record start
  if phase = RECORD_SLOT & input_valid
     & tracker_used + tracker_reserved + RECORD_ENTRIES <= TRACKER_ROOM
     & prefetch_count > prefetch_reserved
     & events_used + events_reserved < EVENT_ROOM then
    assert op_count < OPS "pipeline overflow";
    i := op_count;
    undefine ops[i];
    ops[i].kind := record_op;
    ops[i].row := input_context;
    ops[i].age := 0;
    ops[i].length := input_length;
    ops[i].read_entry := context_ram[input_context];
    ops[i].read_count := counter_ram[input_context];
    ops[i].done := false;
    op_count := op_count + 1;
    tracker_reserved := tracker_reserved + RECORD_ENTRIES;
    prefetch_reserved := prefetch_reserved + 1;
    events_reserved := events_reserved + 1;
    input_valid := false;
    undefine input_context;
    undefine input_length;
    ram_reads := ram_reads + 1;
  end;

  -- drain in a spare slot, scrub when no drain runs
  if phase = DRAIN_SLOT then
    if drain_active & events_used + events_reserved < EVENT_ROOM then
      assert op_count < OPS "pipeline overflow";
      i := op_count;
      undefine ops[i];
      ops[i].kind := drain_op;
      ops[i].row := drain_row;
      ops[i].age := 0;
      ops[i].read_count := counter_ram[drain_row];
      ops[i].done := false;
      op_count := op_count + 1;
      events_reserved := events_reserved + 1;
      if drain_row = CONTEXTS - 1 then
        drain_active := false;
        undefine drain_row;
      else
        drain_row := drain_row + 1;
      end;
    end;
    ram_reads := ram_reads + 1;
  end;

  assert ram_reads + ram_writes <= 1 "two accesses to a single-port RAM in one cycle";

  for j: OpIndex do
    if j < op_count then
      ops[j].age := ops[j].age + 1;
    end;
  end;
  phase := (phase + 1) % 4;
end;

-- environment

ruleset k: Context; n: RecordLength do
  rule "record arrives"
    !input_valid
  ==>
  begin
    input_valid := true;
    input_context := k;
    input_length := n;
  end;
end;

ruleset c: Chunk do
  rule "free chunk arrives"
    owner[c] = closed & prefetch_count < PREFETCH_DEPTH
  ==>
  begin
    prefetch[prefetch_count] := c;
    prefetch_count := prefetch_count + 1;
    owner[c] := in_prefetch;
  end;
end;

rule "tracker entry retires"
  tracker_used > 0
==>
begin
  tracker_used := tracker_used - 1;
end;

rule "event written"
  events_used > 0
==>
begin
  events_used := events_used - 1;
end;

rule "drain command"
  !drain_active
==>
begin
  drain_active := true;
  drain_row := 0;
end;

-- properties

invariant "chunk open in exactly one context"
  forall c: Chunk do
    owner[c] = open ->
      (exists k: Context do
         context_ram[k].open & context_ram[k].chunk = c
       end
       | exists j: OpIndex do
           j < op_count & ops[j].kind = record_op & ops[j].done
           & ops[j].entry.open & ops[j].entry.chunk = c
         end)
  end;

liveness "commit can always take the waiting record"
  !input_valid;

invariant "prefetch reservations covered"
  prefetch_reserved <= prefetch_count;

cover "back-to-back records to one context with its chunk closing"
  op_count >= 2 & ops[0].kind = record_op & ops[1].kind = record_op
  & ops[0].row = ops[1].row & ops[0].done & !ops[0].entry.open;

cover "drain forwards from a record"
  exists j: OpIndex do
    j > 0 & j < op_count & ops[j].kind = drain_op & ops[j].age = DRAIN_FORWARD
    & ops[j - 1].kind = record_op & ops[j - 1].row = ops[j].row
  end;
