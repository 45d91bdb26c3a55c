const
  CONTEXTS: 2;
  CHUNKS: 3;
  CHUNK_UNITS: 2;
  PAGE_UNITS: 1;
  MAX_RECORD: 2;
  TRACKER_DEPTH: 3;
  TRACKER_RESERVED: 1;
  PREFETCH_DEPTH: 2;
  FREE_SLOTS: 2;
  COMPLETION_SLOTS: 2;
  EVENT_SLOTS: 1;
  COMPLETION_QUEUE: 1;
  DRAIN_EVENTS: 2;

  -- run scope
  DRAINS: 1;
  WRITE_FAULTS: false;
  READ_FAULTS: false;
  ERROR_EVENTS: true;
  EARLY_LANDING: true;
  CHECK_DRAIN: true;
  CHECK_CORNER: true;

  -- variant switches
  EVENT_TAKES_RESERVE: false;
  COMPLETION_CREDIT: true;
  RETRY_CHECKS_FULL: false;

type
  Context: scalarset(CONTEXTS);
  Chunk: scalarset(CHUNKS);
  Units: 0..CHUNK_UNITS;
  RecordLength: 1..MAX_RECORD;
  TrackerCount: 0..TRACKER_DEPTH;
  TrackerIndex: 0..TRACKER_DEPTH-1;
  PrefetchCount: 0..PREFETCH_DEPTH;
  PrefetchIndex: 0..PREFETCH_DEPTH-1;
  FreeSlot: 0..FREE_SLOTS-1;
  FreeCount: 0..FREE_SLOTS;
  CompletionIndex: 0..2*COMPLETION_SLOTS-1;
  CompletionSlot: 0..COMPLETION_SLOTS-1;
  EventIndex: 0..2*EVENT_SLOTS-1;
  EventSlot: 0..EVENT_SLOTS-1;
  QueueCount: 0..COMPLETION_QUEUE;
  QueueIndex: 0..COMPLETION_QUEUE-1;

  Owner: enum {
    on_free_ring, reading, prefetched, open, closing, queued, written,
    with_host
  };

  EntryKind: enum {record_burst, completion_write, event_write, completion};

  FreeEntry: record
    corrupt: boolean;
    chunk: Chunk;
  end;

  CompletionEntry: record
    phase: boolean;
    chunk: Chunk;
    context: Context;
    bytes: Units;
    records: Units;
    flagged: boolean;
  end;

  EventEntry: record
    phase: boolean;
  end;

  TrackerEntry: record
    kind: EntryKind;
    chunk: Chunk;
    context: Context;
    bytes: Units;
    records: Units;
    responded: boolean;
  end;

  HostWrite: record
    kind: EntryKind;
    chunk: Chunk;
    length: RecordLength;
    last: boolean;
    index: 0..7;
    completion: CompletionEntry;
    event: EventEntry;
    landed: boolean;
  end;

  ContextEntry: record
    open: boolean;
    chunk: Chunk;
    fill: Units;
    records: Units;
  end;

var
  -- commit
  commit_active: boolean;
  commit_context: Context;
  commit_length: RecordLength;
  commit_left: 0..MAX_RECORD;
  contexts: array [Context] of ContextEntry;

  -- prefetch
  prefetch: array [PrefetchIndex] of Chunk;
  prefetch_count: PrefetchCount;
  free_head: FreeSlot;
  reads_live: PrefetchCount;
  reads_dropped: PrefetchCount;
  read_error: boolean;

  -- burst tracker
  tracker: array [TrackerIndex] of TrackerEntry;
  tracker_count: TrackerCount;

  -- ring unit
  completion_queue: array [QueueIndex] of CompletionEntry;
  completion_count: QueueCount;
  completion_issued: boolean;
  completion_slot_held: boolean;
  completion_producer: CompletionIndex;
  event_pending: boolean;
  event_issued: boolean;
  event_slot_held: boolean;
  event_producer: EventIndex;

  -- write errors
  write_error: boolean;
  failed: array [Chunk] of boolean;
  error_event: array [Chunk] of boolean;
  drain_left: 0..DRAIN_EVENTS;
  drains_left: 0..DRAINS;

  -- host memory and host
  free_ring: array [FreeSlot] of FreeEntry;
  free_count: FreeCount;
  completion_ring: array [CompletionSlot] of CompletionEntry;
  completion_consumer: CompletionIndex;
  event_ring: array [EventSlot] of EventEntry;
  event_consumer: EventIndex;
  writes: array [TrackerIndex] of HostWrite;
  write_count: TrackerCount;

  -- checker state
  owner: array [Chunk] of Owner;
  bursts_out: array [Chunk] of 0..CHUNK_UNITS;
  burst_failed: array [Chunk] of boolean;
  sent_bytes: array [Chunk] of Units;
  sent_records: array [Chunk] of Units;
  landed_bytes: array [Chunk] of Units;
  landed_records: array [Chunk] of Units;
  open_order: array [Context] of array [0..CHUNKS-1] of Chunk;
  open_order_count: array [Context] of 0..CHUNKS;

function phase_of(index: 0..7; slots: 1..4): boolean;
begin
  return index < slots;
end;

function completion_full(): boolean;
begin
  return (completion_producer - completion_consumer + 2*COMPLETION_SLOTS)
         % (2*COMPLETION_SLOTS) = COMPLETION_SLOTS;
end;

function event_full(): boolean;
begin
  return (event_producer - event_consumer + 2*EVENT_SLOTS)
         % (2*EVENT_SLOTS) = EVENT_SLOTS;
end;

-- the host injects one fault at a time
function quiet(): boolean;
begin
  return !write_error & !read_error & reads_dropped = 0
         & (forall c: Chunk do !failed[c] & !burst_failed[c] & !error_event[c] end)
         & (forall f: FreeSlot do f >= free_count | !free_ring[(free_head + f) % FREE_SLOTS].corrupt end);
end;

function common_room(): boolean;
begin
  return tracker_count < TRACKER_DEPTH - TRACKER_RESERVED;
end;

function event_room(): boolean;
begin
  if EVENT_TAKES_RESERVE then
    return tracker_count < TRACKER_DEPTH;
  else
    return common_room();
  end;
end;

function completions_held(): 0..TRACKER_DEPTH+COMPLETION_QUEUE;
var held: 0..TRACKER_DEPTH+COMPLETION_QUEUE;
begin
  held := completion_count;
  for i: TrackerIndex do
    if i < tracker_count & tracker[i].kind = completion then
      held := held + 1;
    end;
  end;
  return held;
end;

function completion_room(): boolean;
begin
  return !COMPLETION_CREDIT | completions_held() < COMPLETION_QUEUE;
end;

function first_unanswered(): TrackerCount;
begin
  for i: TrackerIndex do
    if i < tracker_count & tracker[i].kind != completion
       & !tracker[i].responded then
      return i;
    end;
  end;
  return TRACKER_DEPTH;
end;

function unanswered_writes(): TrackerCount;
var count: TrackerCount;
begin
  count := 0;
  for i: TrackerIndex do
    if i < tracker_count & tracker[i].kind != completion
       & !tracker[i].responded then
      count := count + 1;
    end;
  end;
  return count;
end;

procedure tracker_push(kind: EntryKind);
begin
  assert tracker_count < TRACKER_DEPTH "tracker overflow";
  undefine tracker[tracker_count];
  tracker[tracker_count].kind := kind;
  tracker[tracker_count].responded := false;
  tracker_count := tracker_count + 1;
end;

procedure tracker_pop();
begin
  for i: TrackerIndex do
    if i + 1 < tracker_count then
      tracker[i] := tracker[i + 1];
    end;
  end;
  tracker_count := tracker_count - 1;
  undefine tracker[tracker_count];
end;

procedure host_write_push(kind: EntryKind);
begin
  assert write_count < TRACKER_DEPTH "more writes than tracker entries";
  undefine writes[write_count];
  writes[write_count].kind := kind;
  writes[write_count].landed := false;
  write_count := write_count + 1;
end;

procedure host_write_pop();
begin
  for i: TrackerIndex do
    if i + 1 < write_count then
      writes[i] := writes[i + 1];
    end;
  end;
  write_count := write_count - 1;
  undefine writes[write_count];
end;

function bursts_needed(): 1..2;
var start: Units;
begin
  if contexts[commit_context].open then
    start := contexts[commit_context].fill;
  else
    start := 0;
  end;
  if (start % PAGE_UNITS) + commit_length > PAGE_UNITS then
    return 2;
  else
    return 1;
  end;
end;

procedure land_completion(i: TrackerIndex);
var s: CompletionSlot;
begin
  writes[i].landed := true;
  s := writes[i].index % COMPLETION_SLOTS;

  -- a retried entry the host has already taken changes nothing it can see
  if (completion_consumer - writes[i].index + 2*COMPLETION_SLOTS)
     % (2*COMPLETION_SLOTS) = 0
     | (completion_consumer - writes[i].index + 2*COMPLETION_SLOTS)
       % (2*COMPLETION_SLOTS) > COMPLETION_SLOTS then
    completion_ring[s] := writes[i].completion;
  else
    undefine completion_ring[s];
    completion_ring[s].phase := writes[i].completion.phase;
  end;
end;

procedure place_completion(k: Context);
var c: Chunk;
begin
  c := contexts[k].chunk;
  assert owner[c] = open "closing a chunk the context does not own";
  tracker_push(completion);
  tracker[tracker_count - 1].chunk := c;
  tracker[tracker_count - 1].context := k;
  tracker[tracker_count - 1].bytes := contexts[k].fill;
  tracker[tracker_count - 1].records := contexts[k].records;
  owner[c] := closing;
  contexts[k].open := false;
  undefine contexts[k].chunk;
  undefine contexts[k].fill;
  undefine contexts[k].records;
end;

procedure end_commit();
begin
  commit_active := false;
  undefine commit_context;
  undefine commit_length;
  undefine commit_left;
end;

startstate
begin
  commit_active := false;
  undefine commit_context;
  undefine commit_length;
  undefine commit_left;
  for k: Context do
    contexts[k].open := false;
    undefine contexts[k].chunk;
    undefine contexts[k].fill;
    undefine contexts[k].records;
    open_order_count[k] := 0;
    undefine open_order[k];
  end;

  undefine prefetch;
  prefetch_count := 0;
  free_head := 0;
  reads_live := 0;
  reads_dropped := 0;
  read_error := false;

  undefine tracker;
  tracker_count := 0;

  undefine completion_queue;
  completion_count := 0;
  completion_issued := false;
  completion_slot_held := false;
  completion_producer := 0;
  event_pending := false;
  event_issued := false;
  event_slot_held := false;
  event_producer := 0;

  write_error := false;
  drain_left := 0;
  drains_left := DRAINS;

  -- every chunk starts with the host and both rings hold stale entries
  undefine free_ring;
  free_count := 0;
  for s: CompletionSlot do
    undefine completion_ring[s];
    completion_ring[s].phase := false;
  end;
  completion_consumer := 0;
  for s: EventSlot do
    event_ring[s].phase := false;
  end;
  event_consumer := 0;
  undefine writes;
  write_count := 0;

  for c: Chunk do
    owner[c] := with_host;
    failed[c] := false;
    error_event[c] := false;
    bursts_out[c] := 0;
    burst_failed[c] := false;
    undefine sent_bytes[c];
    undefine sent_records[c];
    undefine landed_bytes[c];
    undefine landed_records[c];
  end;
end;

-- commit

ruleset k: Context; n: RecordLength do
  rule "record arrives"
    !commit_active & !write_error
  ==>
  begin
    commit_active := true;
    commit_context := k;
    commit_length := n;
    commit_left := n;
  end;
end;

rule "close chunk that cannot take the record"
  commit_active & commit_left = commit_length
  & contexts[commit_context].open
  & (contexts[commit_context].fill + commit_length > CHUNK_UNITS
     | failed[contexts[commit_context].chunk])
  & common_room() & completion_room()
==>
begin
  place_completion(commit_context);
end;

rule "write record"
  commit_active & commit_left > 0 & !write_error
  & (contexts[commit_context].open
     & contexts[commit_context].fill + commit_length <= CHUNK_UNITS
     & !failed[contexts[commit_context].chunk]
     | !contexts[commit_context].open & prefetch_count > 0)
  & tracker_count + bursts_needed() <= TRACKER_DEPTH - TRACKER_RESERVED
==>
var k: Context;
    c: Chunk;
    start: Units;
    length: RecordLength;
begin
  k := commit_context;

  -- open a chunk from the prefetch FIFO
  if !contexts[k].open then
    c := prefetch[0];
    assert owner[c] = prefetched "opening a chunk that was not prefetched";
    assert bursts_out[c] = 0 "opening a chunk with writes outstanding";
    for i: PrefetchIndex do
      if i + 1 < prefetch_count then
        prefetch[i] := prefetch[i + 1];
      end;
    end;
    prefetch_count := prefetch_count - 1;
    undefine prefetch[prefetch_count];

    contexts[k].open := true;
    contexts[k].chunk := c;
    contexts[k].fill := 0;
    contexts[k].records := 0;
    owner[c] := open;
    sent_bytes[c] := 0;
    sent_records[c] := 0;
    landed_bytes[c] := 0;
    landed_records[c] := 0;
    burst_failed[c] := false;
    open_order[k][open_order_count[k]] := c;
    open_order_count[k] := open_order_count[k] + 1;
  end;

  -- one burst, or two at a page boundary
  c := contexts[k].chunk;
  while commit_left > 0 do
    start := contexts[k].fill;
    length := commit_left;
    if (start % PAGE_UNITS) + commit_left > PAGE_UNITS then
      length := PAGE_UNITS - (start % PAGE_UNITS);
    end;

    tracker_push(record_burst);
    tracker[tracker_count - 1].chunk := c;
    host_write_push(record_burst);
    writes[write_count - 1].chunk := c;
    writes[write_count - 1].length := length;
    writes[write_count - 1].last := length = commit_left;
    bursts_out[c] := bursts_out[c] + 1;

    -- host side checks on the write address
    assert owner[c] = open "record burst to a chunk no context owns";
    assert start = sent_bytes[c] "record burst out of order in its chunk";
    assert start / PAGE_UNITS = (start + length - 1) / PAGE_UNITS
      "burst crosses a page boundary";
    assert start + length <= CHUNK_UNITS "burst past the chunk end";
    sent_bytes[c] := start + length;
    if length = commit_left then
      sent_records[c] := sent_records[c] + 1;
    end;

    contexts[k].fill := start + length;
    commit_left := commit_left - length;
  end;

  contexts[k].records := contexts[k].records + 1;
  if contexts[k].fill < CHUNK_UNITS then
    end_commit();
  end;
end;

rule "close full chunk"
  commit_active & commit_left = 0
  & common_room() & completion_room()
==>
begin
  assert contexts[commit_context].fill = CHUNK_UNITS "full close of a chunk with room";
  place_completion(commit_context);
  end_commit();
end;

-- burst tracker

rule "retire answered write"
  tracker_count > 0 & tracker[0].kind != completion & tracker[0].responded
==>
begin
  tracker_pop();
end;

rule "release completion"
  tracker_count > 0 & tracker[0].kind = completion
  & completion_count < COMPLETION_QUEUE
==>
var c: Chunk;
begin
  c := tracker[0].chunk;
  assert bursts_out[c] = 0 "completion released before its writes answered";
  assert owner[c] = closing "completion for a chunk that is not closing";
  undefine completion_queue[completion_count];
  completion_queue[completion_count].chunk := c;
  completion_queue[completion_count].context := tracker[0].context;
  completion_queue[completion_count].bytes := tracker[0].bytes;
  completion_queue[completion_count].records := tracker[0].records;
  completion_queue[completion_count].flagged := failed[c];
  completion_count := completion_count + 1;
  failed[c] := false;
  owner[c] := queued;
  tracker_pop();
end;

-- ring unit

rule "issue completion write"
  completion_count > 0 & !completion_issued & !write_error
  & tracker_count < TRACKER_DEPTH
  & (completion_slot_held & !RETRY_CHECKS_FULL | !completion_full())
==>
begin
  completion_issued := true;
  completion_slot_held := true;
  tracker_push(completion_write);
  host_write_push(completion_write);
  writes[write_count - 1].index := completion_producer;
  writes[write_count - 1].completion := completion_queue[0];
  writes[write_count - 1].completion.phase :=
    phase_of(completion_producer, COMPLETION_SLOTS);
end;

ruleset c: Chunk do
  rule "queue write error event"
    error_event[c] & !event_pending
  ==>
  begin
    error_event[c] := false;
    event_pending := true;
  end;
end;

rule "queue drain event"
  drain_left > 0 & !event_pending
==>
begin
  event_pending := true;
  drain_left := drain_left - 1;
end;

rule "issue event write"
  event_pending & !event_issued & !write_error & event_room()
  & (event_slot_held | !event_full())
==>
begin
  event_issued := true;
  event_slot_held := true;
  tracker_push(event_write);
  host_write_push(event_write);
  writes[write_count - 1].index := event_producer;
  writes[write_count - 1].event.phase := phase_of(event_producer, EVENT_SLOTS);
end;

-- free-chunk prefetch

rule "read free entry"
  !read_error & prefetch_count + reads_live < PREFETCH_DEPTH
  & free_count > reads_live
==>
var s: FreeSlot;
begin
  s := (free_head + reads_live) % FREE_SLOTS;
  if !free_ring[s].corrupt then
    assert owner[free_ring[s].chunk] = on_free_ring "reading a chunk off the free ring twice";
    owner[free_ring[s].chunk] := reading;
  end;
  reads_live := reads_live + 1;
end;

-- host memory: read data

rule "read data dropped"
  reads_dropped > 0
==>
begin
  reads_dropped := reads_dropped - 1;
end;

rule "read data"
  reads_dropped = 0 & reads_live > 0
  & (!free_ring[free_head].corrupt | !event_pending)
==>
var s: FreeSlot;
    c: Chunk;
begin
  s := free_head;
  if free_ring[s].corrupt then
    event_pending := true;
  else
    c := free_ring[s].chunk;
    assert owner[c] = reading "read data for a chunk not being read";
    assert prefetch_count < PREFETCH_DEPTH "prefetch overflow";
    prefetch[prefetch_count] := c;
    prefetch_count := prefetch_count + 1;
    owner[c] := prefetched;
  end;
  undefine free_ring[s];
  free_head := (free_head + 1) % FREE_SLOTS;
  free_count := free_count - 1;
  reads_live := reads_live - 1;
end;

rule "read error"
  reads_dropped = 0 & reads_live > 0 & READ_FAULTS & quiet()
==>
var s: FreeSlot;
begin
  -- later reads in flight are dropped and read again after resume
  for i: PrefetchIndex do
    if i < reads_live then
      s := (free_head + i) % FREE_SLOTS;
      if !free_ring[s].corrupt then
        owner[free_ring[s].chunk] := on_free_ring;
      end;
    end;
  end;
  read_error := true;
  reads_dropped := reads_live - 1;
  reads_live := 0;
end;

-- host memory: writes

ruleset i: TrackerIndex do
  rule "ring write lands"
    EARLY_LANDING
    & i < write_count & writes[i].kind = completion_write & !writes[i].landed
  ==>
  begin
    land_completion(i);
  end;
end;

ruleset okay: boolean do
  rule "write response"
    write_count > 0
    & (okay & (writes[0].kind != completion_write | writes[0].landed
               | !EARLY_LANDING)
       | !okay & WRITE_FAULTS & quiet())
  ==>
  var t: TrackerCount;
      c: Chunk;
  begin
    t := first_unanswered();
    assert t < TRACKER_DEPTH "write response with no write outstanding";
    assert tracker[t].kind = writes[0].kind "write response for another kind of write";
    tracker[t].responded := true;

    switch writes[0].kind
    case record_burst:
      c := writes[0].chunk;
      assert tracker[t].chunk = c "write response for another chunk";
      assert owner[c] = open | owner[c] = closing "write response for a chunk not being filled";
      bursts_out[c] := bursts_out[c] - 1;
      if okay then
        landed_bytes[c] := landed_bytes[c] + writes[0].length;
        if writes[0].last then
          landed_records[c] := landed_records[c] + 1;
        end;
      else
        write_error := true;
        failed[c] := true;
        error_event[c] := ERROR_EVENTS;
        burst_failed[c] := true;
      end;

    case completion_write:
      assert completion_issued "completion write answered twice";
      if okay & !writes[0].landed then
        land_completion(0);
      end;
      completion_issued := false;
      if okay then
        c := completion_queue[0].chunk;
        if owner[c] = queued then
          owner[c] := written;
        end;
        for j: QueueIndex do
          if j + 1 < completion_count then
            completion_queue[j] := completion_queue[j + 1];
          end;
        end;
        completion_count := completion_count - 1;
        undefine completion_queue[completion_count];
        completion_slot_held := false;
        completion_producer := (completion_producer + 1) % (2*COMPLETION_SLOTS);
      else
        write_error := true;
      end;

    case event_write:
      assert event_issued "event write answered twice";
      event_issued := false;
      if okay then
        event_ring[writes[0].index % EVENT_SLOTS] := writes[0].event;
        event_pending := false;
        event_slot_held := false;
        event_producer := (event_producer + 1) % (2*EVENT_SLOTS);
      else
        write_error := true;
      end;
    end;

    host_write_pop();
  end;
end;

-- host

ruleset c: Chunk do
  rule "host returns chunk to free ring"
    owner[c] = with_host & free_count < FREE_SLOTS
  ==>
  var s: FreeSlot;
  begin
    s := (free_head + free_count) % FREE_SLOTS;
    free_ring[s].corrupt := false;
    free_ring[s].chunk := c;
    free_count := free_count + 1;
    owner[c] := on_free_ring;
  end;
end;

rule "host writes corrupt free entry"
  free_count < FREE_SLOTS & READ_FAULTS & quiet()
==>
var s: FreeSlot;
begin
  s := (free_head + free_count) % FREE_SLOTS;
  free_ring[s].corrupt := true;
  undefine free_ring[s].chunk;
  free_count := free_count + 1;
end;

rule "host takes completion"
  completion_ring[completion_consumer % COMPLETION_SLOTS].phase
    = phase_of(completion_consumer, COMPLETION_SLOTS)
==>
var e: CompletionEntry;
    c: Chunk;
    k: Context;
begin
  e := completion_ring[completion_consumer % COMPLETION_SLOTS];
  c := e.chunk;
  k := e.context;
  assert owner[c] = queued | owner[c] = written "completion for a chunk the block does not hold";
  assert bursts_out[c] = 0 "completion seen with writes outstanding";
  assert e.bytes = sent_bytes[c] "completion bytes differ from bytes written";
  assert e.records = sent_records[c] "completion records differ from records written";
  assert e.flagged = burst_failed[c] "completion error flag wrong";
  if !e.flagged then
    assert landed_bytes[c] = e.bytes & landed_records[c] = e.records
      "completion without error but data missing";
  end;
  assert open_order_count[k] > 0 & open_order[k][0] = c "completions of a context out of order";
  for i: 0..CHUNKS-1 do
    if i + 1 < open_order_count[k] then
      open_order[k][i] := open_order[k][i + 1];
    end;
  end;
  open_order_count[k] := open_order_count[k] - 1;
  undefine open_order[k][open_order_count[k]];
  owner[c] := with_host;
  undefine sent_bytes[c];
  undefine sent_records[c];
  undefine landed_bytes[c];
  undefine landed_records[c];
  burst_failed[c] := false;

  -- the host keeps only the phase of an entry it has taken
  undefine completion_ring[completion_consumer % COMPLETION_SLOTS];
  completion_ring[completion_consumer % COMPLETION_SLOTS].phase := e.phase;
  completion_consumer := (completion_consumer + 1) % (2*COMPLETION_SLOTS);
end;

rule "host takes event"
  event_ring[event_consumer % EVENT_SLOTS].phase
    = phase_of(event_consumer, EVENT_SLOTS)
==>
begin
  event_consumer := (event_consumer + 1) % (2*EVENT_SLOTS);
end;

rule "host starts drain"
  drain_left = 0 & drains_left > 0
==>
begin
  drains_left := drains_left - 1;
  drain_left := DRAIN_EVENTS;
end;

rule "host resumes"
  write_error | read_error
==>
begin
  write_error := false;
  read_error := false;
end;

-- properties

invariant "chunk held by exactly one party"
  forall c: Chunk do
    ((owner[c] = on_free_ring | owner[c] = reading) =
       exists f: FreeSlot do
         f < free_count
         & !free_ring[(free_head + f) % FREE_SLOTS].corrupt
         & free_ring[(free_head + f) % FREE_SLOTS].chunk = c
       end)
    & ((owner[c] = prefetched) =
       exists i: PrefetchIndex do i < prefetch_count & prefetch[i] = c end)
    & ((owner[c] = open) =
       exists k: Context do contexts[k].open & contexts[k].chunk = c end)
    & ((owner[c] = closing) =
       exists i: TrackerIndex do
         i < tracker_count & tracker[i].kind = completion & tracker[i].chunk = c
       end)
    & (owner[c] = queued ->
       exists j: QueueIndex do j < completion_count & completion_queue[j].chunk = c end)
  end;

invariant "context never shares a chunk"
  forall k: Context do forall l: Context do
    (k != l & contexts[k].open & contexts[l].open) -> contexts[k].chunk != contexts[l].chunk
  end end;

invariant "writes outstanding only while filling or closing"
  forall c: Chunk do
    bursts_out[c] > 0 -> (owner[c] = open | owner[c] = closing)
  end;

invariant "tracker and host agree on writes in flight"
  write_count = unanswered_writes();

invariant "ring never holds more than its size"
  (completion_producer + (completion_slot_held ? 1 : 0) - completion_consumer
   + 2*COMPLETION_SLOTS) % (2*COMPLETION_SLOTS) <= COMPLETION_SLOTS
  & (event_producer + (event_slot_held ? 1 : 0) - event_consumer
     + 2*EVENT_SLOTS) % (2*EVENT_SLOTS) <= EVENT_SLOTS;

liveness "delivery can always drain"
  !CHECK_DRAIN
  | !commit_active & tracker_count = 0 & completion_count = 0 & !event_pending
  & drain_left = 0 & !write_error & !read_error
  & forall c: Chunk do !error_event[c] end;

cover "tracker full with both rings full and no free chunk"
  !CHECK_CORNER
  | tracker_count = TRACKER_DEPTH & completion_full() & event_full()
  & free_count = 0 & prefetch_count = 0;
