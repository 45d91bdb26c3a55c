Microarchitecture
=================

``mdk_top`` is built from twelve units, and every unit runs on ``clk`` with
the synchronized active-low reset. A record moves through the units in
ingress order and is never reordered. What is visible at the ports and
registers is specified in the interface specification, and the widths, fields
and encodings named here are the localparams of ``rtl/include``.

Beats travel as 32 lanes of 9 bits, lane ``i`` in bits ``9*i+8:9*i``, with
the byte in the low 8 bits and its odd parity bit on top (the parity bit is
the inverse of the XOR of the byte, so an all-zero byte has parity 1).

Units
-----

========= ==========================================================
unit      function
========= ==========================================================
mdk_ing   stream port, header and length checks, parity generation
mdk_rbuf  record store ring and queue of stored records
mdk_prs   segment extraction at ingress and on the read pass
mdk_adp   adapter finder on template reads
mdk_bcm   half-key barcode tables, verification, ambiguity
mdk_pair  pair table, sample and profile
mdk_act   profile tests, rewrite, compaction, header
mdk_ctx   commit schedule, chunk contexts, free-chunk prefetch
mdk_cnt   counters, events, space-saving table
mdk_axw   write buffer, AXI4 manager, burst tracker
mdk_rng   completion and event rings, interrupt
mdk_csr   registers, table windows, interlocks, error log
========= ==========================================================

Ingress beats
-------------

``mdk_ing`` registers each accepted stream beat, adds the parity lanes and
presents it on ``ing_beat_*`` one cycle later. The beat stream carries no
backpressure. ``mdk_rbuf`` drives ``rbuf_in_ready`` from registered state and
asserts it only when it can take every beat that ``mdk_ing`` may present in
the next two cycles, and ``mdk_ing`` accepts a stream beat only while it is
asserted.

A record is a run of beats from one with ``ing_beat_sop`` to one with
``ing_beat_eop``. Beat data and numbers are defined only in cycles with
``ing_beat_valid``, and the same holds for every data field in this chapter
that has a valid signal, so consumers must not rely on a held value.
``ing_beat_num`` counts beats from 0. A beat with ``ing_beat_eop`` ends a good
record, and ``ing_rec_seq`` then holds the record's sequence number (good
records counted from 0 after reset, wrapping at 65,536). ``ing_rec_abort`` is
a single-cycle pulse with ``ing_beat_valid`` low. It discards every beat of
the current record that was presented so far and may come after any beat of
the record, or with no beat of it presented. No beat of an aborted record
follows its abort. ``ing_rec_in`` pulses once per record that ends at ingress,
good or malformed, and ``ing_rec_malformed`` pulses with it for a malformed
one.

The good-record sequence counter of ``mdk_ing`` and the sequence number of
the record being read in ``mdk_rbuf`` are clock-gated groups with reset.

Every consumer of the beat stream (``mdk_rbuf``, ``mdk_prs``) handles one beat
per cycle with no dead cycle between records, and releases the results of a
record a fixed number of cycles after its eop beat, without waiting for a
later beat.

Records in flight
-----------------

At most ``MDK_INFLIGHT`` (16) good records are stored in ``mdk_rbuf`` and not
yet started on the read pass. ``mdk_rbuf`` lowers ``rbuf_in_ready`` at any
beat of a record while it holds 16 records, the one being received included,
or while fewer than four of its rows are free. Every per-record result FIFO
in front of ``mdk_act`` therefore holds 16 entries and cannot overflow, which
its checker asserts.

Read pass
---------

``mdk_rbuf`` shows the oldest stored record on ``rbuf_hd_valid`` with its
length in ``rbuf_hd_beats``. A one-cycle ``act_rd_start`` starts it, and the
record's beats then come out on ``rbuf_rd_*`` one per cycle without a gap,
starting at most two cycles after the start. ``act_rd_start`` may be asserted
in the cycle in which the previous record's last row is read, so records
follow each other with no gap. ``mdk_act`` starts a record only when its
decision and adapter results are present and the write buffer has room for
the whole record.

``mdk_prs`` registers the read-pass beats and adds a tag per lane
(``prs_rp_tag``, encodings ``MDK_TAG_*``). At a fixed latency after
the eop beat it presents ``prs_st_*`` once: for each template read the quality
sum and no-call count over its first ``min(K, length)`` bases, where ``K`` is
``act_prs_k``, and the UMI bytes with their parity in segment order, packed
from UMI byte 0, with unused bytes zero (parity 1). ``act_prs_k`` changes
with ``act_rd_start`` and is sampled by ``mdk_prs`` with the record's first
read-pass beat. ``act_rd_start`` pulses are at least the previous record's
length in beats apart. For a start in cycle ``s``, the record's rows are read
in cycles ``s+1`` to ``s+B`` and ``rbuf_rd_*`` is valid in cycles ``s+2`` to
``s+B+1``.

The parser keeps the read structure as the start of every segment and of the
padding, split into a beat and a lane, and the tag of every segment, which a
walker rebuilds one segment per cycle. A new read structure settles within the
32 cycles that the stream port waits after ``csr_run`` rises. One cycle ahead
of each read-pass beat, every segment start is compared with the beat number,
which tells whether the segment started in an earlier beat or starts in this
one. A lane is in the last segment that starts at or before it.

The first ``K`` bases of template read ``r`` are the lanes tagged with it
whose body position is below the read's start plus ``K``. That end position
is computed once per record, when ``act_prs_k`` is sampled. The qualities
of these lanes and the record sum so far go through one carry-save tree per
template read, which keeps the sum as a sum word and a carry word, and one
adder resolves the words after the eop beat. No-calls are counted in
binary.

A single rotator gathers the UMI bytes. The first UMI segment is taken from
``rbuf_rd_data`` and the second from ``prs_rp_data`` one cycle later, which
never collide because the first segment ends before the second starts.
Because the next record's first segment can be loaded one cycle before
``prs_st_valid``, ``prs_st_umi`` is registered from the held bytes.

The registers of ``mdk_prs`` that hold a value across cycles are clock-gated
groups (``mdk_greg``) without reset, and each is loaded before any beat reads
it. The walker rewrites the read-structure copies every 8 cycles, and the
other groups are loaded by the beat that starts their use.

================================== ===== =========================================
group (full build)                 bits  loaded when
================================== ===== =========================================
segment start and tag              14    the walker is at the segment (8 groups)
padding start                      11    the walker is at the last segment
template read start                11    the walk finds the read or ends without it
index read start and length        22    the same, per index read
UMI segment start and length       22    the same, per UMI segment
index slot (base, no-call, parity) 4     the slot's ingress beat (24 groups)
end of the first K bases           22    the record's first read-pass beat
UMI byte with parity               9     the byte's read-pass beat (12 groups)
================================== ===== =========================================

Each segment start is compared with every lane through a mask of the lanes at
or above its start lane, built one start bit at a time. The end of the first
``K`` bases uses the same mask.

Fixed latencies of ``mdk_prs``: ``prs_adp_*`` one cycle after the ingress
beat, ``prs_idx_*`` two cycles after the ingress eop, ``prs_rp_*`` one cycle
after ``rbuf_rd_*``, and ``prs_st_*`` two cycles after ``prs_rp_eop``.
``mdk_adp`` presents ``adp_res_*`` five cycles after ``prs_adp_eop``,
``mdk_bcm`` presents ``bcm_res_*`` six cycles after ``prs_idx_valid`` and
``mdk_pair`` presents ``pair_res_*`` seven cycles after ``bcm_res_valid``.

``s_axis_tready`` is registered. It rises 32 cycles after ``csr_run`` rises,
so that the parser's decode of the read structure has settled. After
``csr_run`` falls it stays high only to the end of a record already started,
and it falls inside a record whenever ``rbuf_in_ready`` is low.

Index halves and decisions
--------------------------

At a fixed latency after each good eop, ``mdk_prs`` presents
``prs_idx_*`` once. ``prs_idx_half`` holds four 12-bit keys in the order of
``MDK_TBL_BC1A`` to ``MDK_TBL_BC2B``, each the half's bases at 2 bits,
first base in the low bits, zero above the half's length. ``prs_idx_no_call``
marks no-call bases the same way (bit ``j`` of the half's 6-bit field is base
``j``). A half of an absent index read is zero. Index read ``r`` of length
``L`` has half A of ``ceil(L/2)`` bases and half B of the rest.
``prs_idx_perr`` reports a parity error on any index byte.

``mdk_bcm`` accepts one ``prs_idx_valid`` per 4 cycles at most, which the
4-beat minimum record guarantees, and presents ``bcm_res_*`` once per record
at a fixed latency. ``mdk_pair`` does the same with ``pair_res_*``.
In ``bcm_res_*`` index read 1 is in the low bits, and the ID and
one-mismatch bit of an index read are zero unless it matched exactly one
barcode. ``pair_res_ctx`` is the destination context before profile tests
(sample, ``MDK_CTX_UNDET`` or ``MDK_CTX_QUAR``), ``pair_res_route`` tells why,
and ``pair_res_profile`` is the sample's profile or, for undetermined records,
``csr_undet_profile``. ``*_key`` carries the four halves unchanged for the
space-saving table. Any ``*_perr`` sends the record to quarantine in
``mdk_act``.

Adapter finder
--------------

``mdk_adp`` takes the template beats that ``mdk_prs`` presents on
``prs_adp_*`` (the ingress beats delayed, with ``prs_adp_pos0`` giving, for
each template read, the signed base index of lane 0 within that read) and
presents ``adp_res_*`` once per good record at a fixed latency after its eop.
``adp_res_len`` is each template read's length after trimming (its full
length when no adapter matched) and ``adp_res_trimmed`` marks the trimmed
ones. ``prs_adp_abort`` discards the record in progress.

Each beat is held (s0) with its bases, no-call flags and, per lane, the
template read it belongs to and whether a start with the minimum overlap
begins there. The held beat is scored when the next beat of its record
arrives. Its 32 starts then see a window of 55 lanes, the held beat and the
first 23 lanes of the arriving beat. The last beat of a record is scored on
the next clock without carry lanes, because every overlap in it ends inside
it.

One scoring array serves one template read per cycle. Read 0 of a beat is
scored from s0 as the beat is evaluated. Read 1 is scored one cycle later
from a copy of the held beat (s1), whose carry lanes are then the first lanes
of the next beat, which s0 holds by that time. The array is never claimed
twice, because read 0 ends before read 1 starts, so a beat evaluated right
after one with read 1 starts has no read 0 start. The header beat of the next
record has no start either, which lets a record follow a last beat with read
1 starts without a gap. Which carry lanes belong to read 0 is derived from
the held beat's own position rather than from ``prs_adp_pos0`` of the
arriving beat, which keeps the position arithmetic off the scoring path.

A window lane is marked with its base when it is a called base of the slot's
read, or as outside the read, and a no-call in the read carries no mark.
``mdk_adp_cfg`` turns the adapter of the slot's read into a code per adapter
position: the adapter base, a bit for positions past the adapter's length,
which match every lane, and a bit for the positions where an outside lane
matches. An outside lane counts as a mismatch exactly where the threshold steps
(``floor(L * rate / 256)`` grows with ``L``), so a start whose overlap is cut
by the read's end is compared with the full-length threshold. The threshold
steps of the two reads are derived on alternate cycles by one circuit, settle
within three cycles of a configuration write and are held in gated registers.

Each start counts the mismatches of its 24 positions in a carry-save tree of
full-adder cells (``mdk_adp_fa``, the library's ``FAx1`` under
``MDK_SYNTH_MACROS``), and ``31 - thr`` enters the tree so that the start
passes when the sum stays below 32. The earliest passing start of the slot
is found in the same cycle and goes to its read's accumulator in the next,
and the read's first slot of a record clears that accumulator.

======= ==============================================================
cycle   work (eop beat taken in cycle ``t``)
======= ==============================================================
t+1     read 0 of the last beat scored from s0, earliest passing start
t+2     read 0 accumulator, read 1 scored from s1
t+3     read 0 result with the full length when untrimmed, read 1
        accumulator
t+4     result register
t+5     ``adp_res_*``
======= ==============================================================

Read 0 is taken from its accumulator at t+3 and read 1 at t+4, because the
next record's first slots can clear them one cycle later, and the result
leaves five cycles after ``prs_adp_eop``.

============== ==================================================== =====================
registers      contents                                             loaded
============== ==================================================== =====================
s0 (gated)     bases, no-calls, read and start flags per lane,      every accepted beat
               lane 0 positions, parity flag of the record
s1             the s0 fields that read 1 needs                      every cycle
s2             earliest passing start of the slot, its read and     every cycle
               lane 0 position
accumulators   found bit and earliest start, one gated group per    each slot of the read
               read
steps          threshold steps and threshold, one gated group per   alternate cycles
               read
============== ==================================================== =====================

Template lanes are parity-checked as their beat arrives. A beat with a bad
template lane is reported once on ``adp_err_*`` with its beat number and the
sequence number that the record would get, whether or not the record later
ends good. The beat held when an abort arrives is therefore covered too.

Barcode and pair tables
-----------------------

Each of the four barcode tables and the pair table is a single-port RAM
(``mdk_ram_sp``) with one bucket per row, each slot stored with its parity
bits above its data bits. A record owns two read cycles of every table:
``mdk_bcm`` reads choice 0 in s2 and choice 1 in s3 after ``prs_idx_valid``,
and ``mdk_pair`` reads them in s3 and s4 after ``bcm_res_valid``. Records come
at least 4 cycles apart, so at least two cycles in every 4 are spare. A spare
cycle goes to the table window first, then to the reset sweep and then to the
patrol scrub. None of them can delay a record, and the scrub cannot delay the
window or the sweep.

``mdk_csr`` pulses ``csr_tbl_req`` for one cycle and holds ``csr_tbl_sel``,
``csr_tbl_index``, ``csr_tbl_we`` and ``csr_tbl_wdata`` until the ack, so the
units keep only the pending request. The access takes the next spare cycle,
and ``*_tbl_ack`` pulses in the cycle after it, 2 to 4 cycles after the
request. Read data and ``*_tbl_perr`` come straight from the RAM output and
are valid only in the ack cycle, in which ``mdk_csr`` captures them.

Every ``csr_scrub_tick`` adds one to a count of pending scrub steps, which
saturates at 3. A step reads the unit's next bucket in a spare cycle (the same
index in all four barcode tables) and checks its parity in the following
cycle. A failing bucket is reported unless it is the table's last finding and
no window write to it came since. A step waits while a finding of the
previous step is not yet reported, and the count makes up the delay.

A unit sends at most one report per cycle on ``*_err_*``, and scrub reports
carry sequence 0. ``mdk_bcm`` holds the failing bucket reads of the last
record that had any, with their buckets and the sequence number, and sends
them in the order of the tables, choice 0 first, ahead of scrub findings. The
first leaves in the cycle after ``bcm_res_valid``. A record's findings replace
those of the previous record that are still waiting, which takes a record with
more than 4 failing reads and another failing record less than 8 cycles behind
it. The number of findings replaced is given on ``bcm_err_dropped`` in the
cycle in which the last finding sent before them is reported, and ``mdk_csr``
adds it to the error log's overflow count. ``mdk_pair``
reports a failing choice-0 bucket in the cycle before ``pair_res_valid`` and a
failing choice-1 bucket with it, so records never compete for the port, and
a scrub finding waits at most two cycles.

The stage copies of ``mdk_bcm`` and ``mdk_pair`` are clock-gated groups
without reset. A copy is loaded with the stage valid in the table below and is
read only while a later stage valid of the same record is set. The first
record after reset therefore never reads an unloaded copy. The reset sweep and
scrub row counters are gated groups with reset.

========= =================================================== ===== ==================
unit      group (full build)                                  bits  loaded with
========= =================================================== ===== ==================
mdk_bcm   s1 copy: halves, no-call flags, lookup, present,    95    ``prs_idx_valid``
          sequence, index parity error
mdk_bcm   s5 copy: halves, present, sequence, parity error    67    ``bcm_valid_s4``
mdk_bcm   choice 0 bucket result, per table                   15    ``bcm_valid_s3``
mdk_bcm   choice 1 bucket result, per table                   15    ``bcm_valid_s4``
mdk_bcm   failing buckets and sequence of a record            96    s5 with a finding
mdk_bcm   last scrub finding, per table                       10    a new finding
mdk_pair  s1 copy: pair key, summary flags, sequence, halves  90    ``bcm_res_valid``
mdk_pair  s4 copy: summary flags, sequence, halves            68    ``pair_valid_s3``
mdk_pair  choice 0 bucket result                              19    ``pair_valid_s4``
mdk_pair  choice 1 bucket result                              19    ``pair_valid_s5``
mdk_pair  last scrub finding                                  10    a new finding
========= =================================================== ===== ==================

RAM wrappers
------------

``mdk_ram_sp`` and ``mdk_ram_1r1w`` place a RAM on the platform's macros in
rows of the macro depth and columns of the macro width. Unused columns are
written as zero. The row of the last read is kept one-hot in a register, and
the read data is the and-or of every row's output with it, so no decoder sits
in the data path. The macros hold their outputs while they are not enabled,
so read data holds until the next read. Without ``MDK_SYNTH_MACROS`` the
wrappers are behavioral models with random initial contents and the test
hooks ``flip_bit``, ``poke`` and ``peek``. ``mdk_ram_1r1w_mask`` adds a bit
write mask (``ram_wmask``) for an array that fits one macro, and is used only
for the prefetch's bad-entry marks.

Registers and clock gates
-------------------------

The ASAP7 library has no flop with a load enable, so a register that holds
its value would need a multiplexer in front of every bit. A group of about
eight or more bits that loads under one enable is therefore built as
``mdk_greg``: one ``mdk_clk_gate`` and the group's flops on the gated clock.
Register arrays in flops (FIFO entries, queue slots, table entries),
software-written registers, error-log entries and per-record fields held
across beats are built this way. Pipeline registers that load on every cycle
stay on ``clk``.

``mdk_clk_gate`` instantiates the platform's integrated gate
(``ICGx1_ASAP7_75t_R``) under ``MDK_SYNTH_MACROS``. The platform's
``DONT_USE`` list only keeps the mapper from choosing that cell. The
simulation model is a latch that is transparent while ``clk`` is low,
followed by an AND. The gate's test input is driven from the inverted
internal reset, so every gate is open while reset is asserted. A gated
register with reset then sees clock edges during reset like any other flop,
which matters when the synchronizer starts at 0 and no falling reset edge
ever occurs, and a gated register without reset loads its input during
reset.

The enable is ordinary logic timed to the rising edge through the gate's
latch. A blocking write to a block input at the clock edge would reach a
flop on ``clk`` but not the latch, so testbench drivers use nonblocking
assignments. Under ``MDK_ENABLE_VIEW`` every ``mdk_greg`` becomes an ordinary
register with a load enable on ``clk``, and formal and equivalence runs read
the RTL with that define, because SymbiYosys places every flop on one global
clock. ``mdk_greg_sva`` is bound to every instance and checks that the
register holds after a cycle with its enable low and loads its input after a
cycle with it high.

Control state keeps its asynchronous reset. A data field without reset is
read only under a valid bit that has one. Entries that sit in registers with
parity (the undetermined and quarantine contexts and their counter rows) are
reset or swept whole, parity bits included.

Write buffer and commit
-----------------------

``mdk_act`` writes output rows into the write buffer inside ``mdk_axw``
through ``act_wb_*``, a plain RAM write port. The buffer has 128 rows of 288
bits (``MDK_WB_ROWS``) in five ``fakeregfile_128x64`` macros. A record
reserves its input length in rows when its read pass starts, and 128 rows
let a 32-beat record start while the records before it still wait for commit
or drain. ``mdk_act`` owns the write pointer and ``mdk_axw`` returns its read
pointer on ``axw_wb_rptr`` (one wrap bit above the row index), advanced as
rows are sent on W or released. A record's rows are contiguous modulo 128,
body rows first and the header row, at the record's first row, written after
them. After the header row is written, ``mdk_act`` presents the commit
request on ``act_cmt_*`` with a valid/ready handshake. ``act_cmt_row`` is the
first row, ``act_cmt_beats`` the output length in beats and
``act_cmt_outcome`` the outcome byte of the header.

``mdk_ctx`` starts at most one commit every 4 cycles and shares the schedule
with ``mdk_cnt`` through ``ctx_cnt_*`` and ``cnt_ctx_*``. For every record,
dropped ones included, it sends one command on ``ctx_cmd_*`` in commit order:
``MDK_CMD_WRITE`` with the host address, or ``MDK_CMD_RELEASE`` for a record
that is not written. A chunk close sends ``MDK_CMD_CPL`` after the chunk's
last write. ``ctx_cmd_ctx`` and ``ctx_cmd_outcome`` are the final context and
outcome byte, which ``mdk_axw`` merges into header bytes 12 to 14 (with fresh
parity) as the header row leaves the write buffer, because commit can still
move a record to quarantine. ``ctx_cmd_seq`` carries the record's sequence
number with a write or release and is 0 with a completion.

A context entry holds the chunk base, fill, record count, open bit and error
bit (``MDK_CE_*``) with one odd parity bit per byte. ``mdk_ctx`` stores a copy
of the open bit above the parity bits, so the context RAM is 68 bits wide, and
the undetermined and quarantine entries in registers carry the same copy. An
entry is bad when a parity bit fails or the two open bits differ. The open
state of a bad entry comes from the copy when the byte that holds the open
bit fails its check, and from the open bit otherwise. A single upset anywhere
in the entry therefore neither hides an open chunk nor makes one up, and the
count of open chunks behind ``ctx_quiet`` stays exact. A record, a scrub step
and the chunk flush all read an entry this way.

One parity check serves the record whose entry enters the stage 2 registers,
the patrol scrub and the chunk flush. The scrub's check comes in the cycle
after its read in phase 1, when stage 1 never holds a record. The flush starts
only once the schedule is empty, so it reads each entry into stage 1 and
checks it into the stage 2 registers like a record, and its completion is
built from stage 2 exactly as the corrupt completion of a record is.

The record count is 10 bits (``MDK_RECS_W``), because a wider entry would not
fit the two 34-bit columns of the context RAM. ``mdk_ctx_fit`` flags the
record that brings the count to ``MDK_RECS_MAX`` (1,023), and the decision
closes that chunk as a full one. Such a chunk need not be full, so stage 4
carries the fill that the record leaves (``ctx_full_fill_s4``, 12 bits, so
that a full 64 KiB chunk reads 2,048 units), and the completion reports it in
place of the chunk size.

The 68 bits fill two columns of ``fakeram7_256x34`` exactly, so the context
RAM is built from that macro in both builds, 16 rows by 2 columns in the full
build. The wrapper's one-hot row select is the cost of the narrow macro. The
RAM address reaches all 32 macros, so the hold is kept off it. The
write-back of phase 2 is made in every cycle of a held slot, which writes the
same entry again, and the scrub address is driven through phase 1 while only
its enable waits for the hold.

The undetermined and quarantine entries are gated registers that reset to a
closed entry with good parity and a clear open copy, because no sweep passes
over them. The request register, the per-record fields of the read stages,
the pending write-back and its context and the decision fields of stages 3
and 4 are gated register groups without reset, read only under their stage
valid bits or flush state.

Commit schedule
~~~~~~~~~~~~~~~

A commit request is taken into the request register of ``mdk_ctx`` when that
register is empty or its record starts in the same cycle. The record then
starts in the next phase 0 that is free, so ``ctx_cmt_ready`` and every
``ctx_cnt_*`` output come from registers, and the handshake adds one cycle
or none before the start. The register counts as busy for ``ctx_idle``. A
request taken before a chunk flush starts is committed ahead of the flush.

====== ================ ========================================================
phase  valid            work
====== ================ ========================================================
0      start            context and counter RAM reads, ``ctx_cnt_valid``
1      ``ctx_valid_s1`` entry from the RAM, the forwarded write-back or a register,
                        checked and held in the stage 2 registers
2      ``ctx_valid_s2`` the entry that takes the record (its own or quarantine) is
                        chosen with ``cnt_ctx_perr`` and fitted, and the decision is
                        held in the stage 3 registers
3      ``ctx_valid_s3`` new entries written, chunk taken from the prefetch, corrupt
                        completion
0      ``ctx_valid_s4`` completion of a closed chunk
1      ``ctx_valid_s5`` write or release
2      ``ctx_valid_s6`` completion of a full chunk or one at the record limit,
                        write-back to the context RAM
====== ================ ========================================================

The counter port is timed as follows, so no input of ``mdk_ctx`` reaches an
output through logic.

=================== ====== ====================================================
signal              port   timing
=================== ====== ====================================================
``ctx_cnt_valid``   out    phase 0, with the record fields from the request
                           register
``ctx_cnt_hold``    out    from registers, and holds both schedules
``ctx_cnt_quar``    out    phase 3, registered at the end of phase 2
``cnt_ctx_perr``    in     registered by ``mdk_cnt`` at the end of phase 1 and
                           held until the next record's phase 1
``cnt_ctx_stall``   in     sampled every cycle, and may rise only at the end of
                           phase 3
``cnt_sweep_done``  in     sampled every cycle
=================== ====== ====================================================

A decision held by ``cnt_ctx_stall`` starts one cycle after the stall falls.
``mdk_cnt`` raises the stall only as a decision or a drain step leaves phase
3, so the sampled copy is set whenever the stall is set in phase 3. The
checker of ``mdk_ctx`` asserts both timing rules of the inputs.

================== ============================================================
file               contents
================== ============================================================
mdk_ctx.v          ports, context RAM, entry registers and forwarding, unit
                   wiring
mdk_ctx_sched.v    request register, schedule and hold, reset sweep, context
                   scrub
mdk_ctx_read.v     stages 1 and 2, entry select and check
mdk_ctx_check.v    parity and open-bit check of one entry
mdk_ctx_decide.v   fit and chunk decision, new entries, stage 4 fields
mdk_ctx_fit.v      room, new fill and predicted parity of one entry
mdk_ctx_cmd.v      command select and queue
mdk_ctx_flush.v    chunk flush sequence
mdk_ctx_status.v   open chunk count, record outcomes, errors
mdk_ctx_prefetch.v free-chunk prefetch, head stage and its scrub
mdk_ctx_pf_issue.v free-ring request sizing and issue
mdk_ctx_pf_marks.v bad-entry marks
================== ============================================================

The stages 3 to 6 each own one phase of the slot, and the flush sends
completions only while the schedule is empty, so no two sources of the
command queue meet in a cycle. The queue's input select is an and-or of its
sources without priority, and the checker of ``mdk_ctx`` asserts that the
sources are exclusive.

The figures below come from ``make synth-unit-mdk_ctx`` (full build, the
unit alone, 2.60 ns, slow corner, no wires), one run after each step. The
first row is the tree before the steps. The flops exclude the clock gates
(24, and 25 after the first step). The worst setup path of every step ends
at the ``ctx_quiet`` output, within its 780 ps share.

=============================================== ====== ===== ===========
step                                            cells  flops worst slack
=============================================== ====== ===== ===========
before the steps                                11,142 1,763 +248.9 ps
bad-entry marks in a register file              9,204  1,509 +127.8 ps
flush entry through stages 1 and 2              8,907  1,441 +112.3 ps
command select without priority                 8,730  1,441 +127.7 ps
modules split out of both files                 8,713  1,441 +72.2 ps
prefetch empty from the pointers                8,847  1,441 +281.8 ps
=============================================== ====== ===== ===========

The last step changes the structure of one compare but not its function.
It takes the ring index subtraction off ``ctx_quiet``, and the mapper's
result moves by about 130 cells with it.

With the record limit of a chunk, the unit measures 8,816 cells, 1,454 flops
and +245.7 ps, still at ``ctx_quiet``, under the current constraints. It
remains 3,816 cells above its budget. Synthesized alone, the
modules count as follows.

==================== ====== ===== ============================================
module               cells  flops largest parts
==================== ====== ===== ============================================
mdk_ctx_prefetch     3,477  462   request sizing, read-ahead, head and dropped
                                  row registers, parity of four arriving
                                  entries, bank select and check
mdk_ctx_decide       1,387  175   fit, new entries, stage 4 fields
mdk_ctx_read         1,006  176   stage 1 and 2 registers, entry select, check
mdk_ctx_cmd          934    206   two 100-bit queue entries, input select
mdk_ctx_status       467    55    error merge, open chunk count
mdk_ctx_sched        412    151   request register, schedule, scrub
mdk_ctx_flush        164    16    flush sequence
==================== ====== ===== ============================================

The rest, about 1,000 cells, sits in ``mdk_ctx`` itself, mostly the one-hot
row select of the 32 context RAM macros and the pending write-back,
undetermined and quarantine entry registers. Built from ``fakeram7_2048x39``
the context RAM would need two macro rows in place of 16, but it would add
40,960 bits of SRAM, far more than the 5,184 bits that the full build has
left.

Bad-entry marks
~~~~~~~~~~~~~~~

A free-ring entry that fails its checks is kept whole in its bank, because
its event carries the entry as read. A good row leaves no spare bit either,
since every 64-bit value is a possible bad entry. The 256 marks that tell the
two apart are therefore kept in a ``fakeregfile_32x46`` macro of their own
(``mdk_ram_1r1w_mask``, 1,472 bits), which the macro's bit mask lets each beat
write without a read. The entries of one read beat lie in one group of four
FIFO positions (position plus the lane of the ring base, over four, or the
position over two for a ring of two entries), so a beat writes one row. A
row holds the marks of two groups in bits 7:0 and the odd parity bit of each
mark in bits 15:8. Bits 45:16 are never written.

The head and the scrub read the mark with the bank row, and both arrive in
the next cycle. A mark that fails its parity check makes the row corrupt,
so the row is dropped, logged (source 11) and posted as a corrupt free chunk
whatever the mark says. A good mark of a bad entry skips the row's own parity
check, as a bad entry carries none.

A read of the row that is written in the same cycle is not defined for the
macro, masked columns included, and the model returns noise. A head or scrub
read whose mark row the arriving beat writes therefore waits a cycle. A burst
writes each mark row in at most two consecutive beats, so a read waits at most
two cycles for one burst. The wait occurs only when the position read lies in
the mark row of the arriving entries, near the FIFO's write pointer. The
checker of ``mdk_ctx_pf_marks`` asserts that no read meets a write of its row.

Free-chunk prefetch registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The registers of ``mdk_ctx_prefetch`` that hold a value across cycles are
gated groups. The groups without reset are read only while the head stage's
``prefetch_read_pending``, ``prefetch_head_valid`` or ``prefetch_event_valid``
is set. The issue state, the valid bits and the single-bit flags stay on
``clk``.

=========================== ===== ===== ==================================
group (full build)          bits  reset loaded when
=========================== ===== ===== ==================================
request sizing              75    yes   a request is sized (``prefetch_issue_go``)
request length and lanes    20    yes   the request is issued
ring read index             16    yes   a request is accepted or a drain ends
failed ring slot            16    yes   a read response has an error
head read index             16    yes   the head stage reads a row
head read slot              26    no    the head stage reads a row
row read ahead and check    66    no    the first cycle of that read
mark column                 3     no    the head or the scrub reads a mark
head chunk and parity       41    no    the row moves to the head
dropped row                 64    no    the row is dropped
error report                20    yes   an error is logged
scrub position              8     yes   the scrub moves on
last scrub finding          8     yes   the scrub finds a bad row
=========================== ===== ===== ==================================

Rewrite unit
------------

``mdk_act`` keeps the results of stored records until they start, rewrites
each record on its read pass, writes it into the write buffer and asks for its
commit. Records pass every stage in start order, and each stage keeps its own
pointer into the record slots.

The unit is divided into the modules below. ``mdk_act`` holds the slot
pointers and the start condition and connects the others.

================= ==========================================================
module            contents
================= ==========================================================
``mdk_act``       slot pointers, start, copied header lanes, held
                  statistics, error report
``mdk_act_queue`` decision, adapter and key queues, head sequence number
``mdk_act_prof``  template reads of the read structure, profile selects,
                  length, quality and no-call tests
``mdk_act_room``  read-pass spacing and write-buffer room
``mdk_act_slot``  record slot registers, slot reads and slot progress
``mdk_act_lane``  lane classification, compaction, Q30 count
``mdk_act_acc``   accumulator, skid row, write port and row parity check
``mdk_act_hdr``   header builder, outcome and fail action
``mdk_act_cmt``   commit request register
================= ==========================================================

Result queues
~~~~~~~~~~~~~

======== ======= ========================================== =================
queue    entries contents                                   leaves
======== ======= ========================================== =================
decision 16      context, profile, route, one-mismatch bit, at start
                 lookup parity error
adapter  16      trimmed length and trimmed bit of each     at start
                 template read, parity error
key      64      ``pair_res_key`` and the odd parity of     when the commit
                 each of its bytes                          request loads
======== ======= ========================================== =================

The decision and adapter queues leave together at start and share one binary
read pointer. Their entries are gated registers, written only by the result
that fills them, and each head is an and-or of the entries under a decoded
pointer. Only the newest ``pair_res_seq`` is kept, because sequence numbers of
good records are consecutive. The head record's number is counted back from it
by the decision queue's level, and the numbers of records in flight are
counted back from the last start. The bound checker asserts that every
``pair_res_seq`` follows the one before it.

The key is needed only with the commit request. It is written into one
``fakeregfile_64x64`` macro (4,096 bits, 54 of 64 columns used) through
``mdk_ram_1r1w`` and does not pass through the record slots. Each row holds
the key and the odd parity of its six bytes in bits 53:48. The parity is
generated at the write, because ``pair_res_key`` comes from the half-key
registers without parity.

The head key is read ahead. Its row is read as soon as the queue holds it and
the macro output is free, which is when no commit request waits or the
waiting one is taken in that cycle. The macro output then holds the head key,
and its parity is checked there before the request loads. After the load the
same output drives ``act_cmt_ss_key`` while the request waits for
``ctx_cmt_ready``. A request loads only while the head key is held, so a
request taken in one cycle lets the next one load one cycle later at the
earliest. ``mdk_ctx`` takes at most one request per 4-cycle frame, which hides
that cycle. At most 20 keys wait in the macro (16 records waiting for their
start and four in slots), so the write pointer cannot reach the row being
read, and a row is read only after the edge that writes it.

A key that fails its check quarantines the record as a bad row of the record
does, and the request then carries no space-saving update. The key row is
reported on ``act_err_*`` as source 17 with the record's sequence number. The
report is sent in the first cycle without a write buffer report, and no
request loads while it waits, so neither report is lost.

Start and record slots
~~~~~~~~~~~~~~~~~~~~~~

A record starts when both of its results are queued, ``rbuf_hd_valid`` is
asserted, the previous record's rows have all been read, one of the four
record slots is free, fewer than three started records wait for their header
row and the write buffer has room for the record's input length
(``MDK_WB_ROWS`` rows in all). ``act_rd_start`` and ``act_prs_k`` follow one
cycle later. The length test is decided at start, because it needs only the
trimmed lengths. A record with a lookup or adapter parity error keeps every
base and skips the profile tests.

A slot is freed when its commit request is loaded into the commit register.
Header bytes 0, 1 and 4 to 11 of the first read-pass beat are copied into a
buffer of three gated entries and read by the header builder. Three records
between start and header write are enough to keep the read pass full.

A slot is one word of the fields below, held in four gated register groups,
one for each event that writes them. Every stage reads the slot of its own
pointer through a one-hot and-or select. The groups have no reset, because no
field is read before the event that writes it.

=========================== ======================= =======================
slot field                  written                 read
=========================== ======================= =======================
context, profile, route,    at start                header, commit
one-mismatch, quarantine
trimmed lengths, mask mode  at start                first read-pass beat,
                                                    header
action, length failure,     at start                header
trimmed bit
input length                at start                body close
first row                   first read-pass beat    header, commit
body bytes, Q30             body close              header, commit
outcome byte                header                  commit
=========================== ======================= =======================

Statistics
~~~~~~~~~~

``prs_st_*`` is tested as it arrives, with the thresholds of the profile in
the record's slot (``Qm * min(K, N)`` and the no-call limit). The record's
outcome is decided in the same cycle, from the two test results, the
statistics parity error and the start fields of that slot. One set is held in
a gated register of ``mdk_act_hdr``: the UMI lanes, the context, outcome and
profile lanes of the header with their parity, and the undetermined bit. A
header is written at most three cycles after its statistics, and statistics
come at least four cycles apart, which the bound checker asserts. With
statistics later than the parser's two cycles the unit stays correct, but
starts wait for free slots and the read pass has gaps.

The two quality thresholds come from one multiplier, which computes the first
template read's threshold in even cycles and the second's in odd cycles, each
into its own register. They are made for the slot of the next statistics,
whose profile is written at its start, and that slot changes only when
statistics arrive. Both thresholds are therefore fresh two cycles later,
before the next statistics can arrive, and the bound checker compares them
with a direct product whenever statistics arrive.

Lane stage
~~~~~~~~~~

Each read-pass beat is classified and compacted in the cycle it arrives and
registered once. A lane is kept when it is an index base, a template base
inside the trimmed length, or, in mask mode, a template base behind it, which
is replaced by a no-call. The trim test needs no lane positions. With the
first read-pass beat each template read takes a limit, its trimmed length plus
the body offset of its segment, and the limit drops by 32 at every body beat.
The limits are a gated register that loads with every read-pass beat. A lane
of that read is inside the trimmed length when its lane number is below the
limit. The destination of a kept lane is its rank among the kept lanes plus
the row fill that the beat meets in the accumulator, modulo 32. Ranks are
counted within groups of eight lanes, and each group starts at the fill plus
the kept lanes of the groups below it. An inverse butterfly of five levels,
low bit first, moves every kept lane to its destination. It never places two
lanes on one position for a rotated compaction. Each position is therefore the
and-or of the lane that stays and the lane that arrives. The stage registers
the moved lanes with a bit per position that a lane reached, and the
accumulator pads the other positions. The stage also counts the delivered
template bases with quality 30 or more. The yield needs no count, because it
is the sum of the delivered lengths.

Accumulator and write port
~~~~~~~~~~~~~~~~~~~~~~~~~~

The accumulator keeps the partial row below the fill. A beat that reaches 32
lanes emits a row, and the lanes above 32 start the next partial row. The last
beat of a record emits its partial row padded with pad lanes, or, when it
overflowed the row, one full row and the padded remainder in the next cycle.
That cycle always carries the next record's header beat or no beat, never a
body beat. Rows are taken from the write pointer in order, and the first
read-pass beat takes the record's header row.

The write port is driven without a register, from the skid row, the header
builder or the merge, in that order of priority, through one-hot selects. The
body byte and Q30 sums of the open record are a gated register. A header takes
the port as soon as it is ready, and a body row emitted in that cycle waits
one cycle in the skid row. Every written row is parity-checked lane by lane. A
failing row is reported on ``act_err_*`` one cycle later with its row and
sequence number, and quarantines its record at commit.

Header and commit
~~~~~~~~~~~~~~~~~

The header row is built once the record's body is closed and its statistics
are held. The outcome, context and profile lanes and the UMI lanes come from
the held decision, the lengths, byte count and first row from the slot, and
the other lanes from the copy of the first read-pass beat. The row is always
written after the body. Because the decision is held, no decision logic lies
between the slot select of the header pointer and the write port. The commit
request is loaded in the cycle after the header row is written and holds its
fields until ``ctx_cmt_ready``. Its fields are one gated register that loads
with the request, and ``act_cmt_valid`` alone is reset. A parity error found
on any row of the record or in its key changes the request to quarantine.

============================ ===========================================
event                        cycle, with the last beat on ``prs_rp_*``
                             in cycle t
============================ ===========================================
last body row written        t+1, or t+2 after an overflow, one more
                             when a header takes the port
header row written           one cycle after the later of body close and
                             statistics, one more when the skid is busy
commit request valid         two cycles after the header row, one more
                             when the previous request is taken in the
                             cycle of the load, and later while a key
                             report waits
============================ ===========================================

Area and timing
~~~~~~~~~~~~~~~

The figures below come from ``make synth-unit-mdk_act`` (the unit alone,
2.60 ns clock, slow corner, no wires, port budget included), before and after
the outcome lanes moved into the held decision.

========================================= ============ ============
figure                                    before       after
========================================= ============ ============
standard cells outside macros             15,555       15,630
flops                                     2,763        2,793
clock gates                               60           60
worst setup slack, port budget included   -5.0 ps      +48.6 ps
========================================= ============ ============

Before the change the worst path ran from ``hdr_ptr`` through the slot
select, the quarantine and fail decision and the parity of the context byte
to lane 12 of ``act_wb_data``. After it, the worst path runs from ``hdr_ptr``
through ``hdr_ready`` and the buffered select of the write port to
``act_wb_data``, with an arrival of 731 ps against the 780 ps of the port
budget. The select fans out to every bit of the row, and in the synthesized
netlist it passes a chain of six buffers.

Counters
--------

``mdk_cnt`` follows the commit schedule of ``mdk_ctx``. Its phase counter
starts with reset and advances in every cycle without ``ctx_cnt_hold``, so
both units agree on the slot of each cycle. The counter RAM is single-port,
and each slot has one owner.

===== ==================================================
phase counter RAM access
===== ==================================================
0     record read (``ctx_cnt_valid``)
1     drain read, or scrub read while no drain runs
2     record write-back, six cycles after its read
3     drain or scrub clear
===== ==================================================

A record's row comes from the RAM, or from the write still owed by the record
one slot ahead. The record is decided in phase 3, where ``ctx_cnt_quar`` tells
whether commit moved it to quarantine. Rows of the undetermined and quarantine
contexts are registers. Posts wait in three event slots: slot a for a record's
own bad row, slot b for its final row at half range or a bad quarantine row,
and slot d for the drain and the scrub. A record is not decided while slot a
or b is full. The entry on offer to the ring unit stays unchanged until it is
taken, and the next one is chosen, a and b ahead of d, only when nothing is on
offer or the offer is taken in that cycle. A drain or scrub post in slot d
that is offered and not taken sets ``cnt_evt_d_held``, and while that flop is
set slot d keeps the offer and a post that a later record loads into slot a
or b waits behind it.

Fields that are held across cycles sit in gated register groups: the two read
stages, the pending write-back with its context, the three event slots, the
drain's read stage, the context of a waiting drain report and the source,
index and sequence number of ``cnt_err_*``. In the space-saving table the
search key with its sequence number, the index of the first flop entry that
failed the search check, and the index and sequence number of a waiting
report are gated groups too. They have no reset, because their readers are
qualified by the stage, slot and report valid bits, and the search key is
read only by the search and write that follow its load. The undetermined and
quarantine rows are gated registers that keep a reset of every bit, parity
included, because no sweep passes over them.

A scrub step (``csr_scrub_tick``) reads the next row in phase 1 and passes the
drain's stages. A row that the record in stage 1 read, or that the record one
slot ahead still has to write, is skipped in that step. A bad row is posted
through slot d, cleared in phase 3 and logged with sequence 0. While a scrub
post waits in slot d, ``cnt_ctx_stall`` holds the next decision, so no later
record's post can overtake it. The scrub pauses while a drain runs and while
slot d or a drain or scrub report is waiting.

Space-saving table
~~~~~~~~~~~~~~~~~~

``mdk_cnt_ss`` keeps two copies of every entry. The flops hold what the
parallel compares need, which is the key, the count and the valid pair, each
with its parity, in one ``mdk_greg`` of 74 bits per entry. A 64 by 90
register file (``u_copy``, two ``fakeregfile_64x64`` side by side) holds the
key, the count and the error, each with its byte parities. An update writes
both copies in the same cycle. The clear command and the reset sweep write
only the flops, because the register file takes one row per cycle. They
leave key 0, count 0 and the valid pair at valid 0 with parity 1, all with
good parity, and a row whose flops show that pair is treated as empty, so
its stale contents are never used. The flops have no reset of their own and
are emptied by the reset sweep of the counter RAM before any update or
window read can reach them.

=========== ================================ =========================
bits        field                            kept in
=========== ================================ =========================
47:0        key                              flops and register file
53:48       odd parity of the six key bytes  flops and register file
69:54       count                            flops and register file
71:70       count byte parities              flops and register file
87:72       error                            register file
89:88       error byte parities              register file
=========== ================================ =========================

The flop entry holds bits 71:0 of the row in the same places, valid in bit
72 and its odd parity in bit 73.

Search
^^^^^^

The key and sequence number of a record with ``ctx_cnt_ss_valid`` are loaded
at commit, three stages before its decision, into a gated group without
reset. In the next cycle the key bank compares every flop key with the
record's key. The hit is the lowest valid entry whose key matches, and
without a hit the lowest masked entry is chosen, because that is the entry a
miss replaces. The chosen entry's row is read in the same cycle and checked
in the next, when its count and error are also loaded into ``u_row_s2``. The
decision takes them from there, which leaves the read port free from the
check to the next search. The previous update writes in the key load cycle,
so the search always sees the table that the decision updates.

The search takes one cycle for any set of keys, and the decision comes two
cycles after it at the earliest, so the table never holds a decision and
``cnt_ctx_stall`` has no term from it. A clear during a search ends it as a
miss on entry 0, which is what the cleared table gives, and drops its
findings.

=================== ==========================================================
cycle               step
=================== ==========================================================
key load            key and sequence number loaded, previous update written
key load + 1        compares, flop checks of every entry, hit or replaced
                    entry chosen and its row read
key load + 2        both copies of the chosen entry checked, finding reported,
                    row count and error held in ``u_row_s2``
decision            new count and error held in ``u_fields``
decision + 1        both copies written, mask and ``M`` updated, flop counts
                    checked if the mask reloads
decision + 2        ``M + 1`` steps on the shared incrementer
=================== ==========================================================

Update
^^^^^^

A hit takes its count and error from ``u_row_s2``. The count goes through the
incrementer that ``M + 1`` shares, and the new count and error with fresh
parity are held in ``u_fields``. A miss takes ``M + 1`` and ``M`` instead.
In the next cycle one entry is written in both copies with the held fields,
the loaded key and its parity, and valid set. A hit therefore also writes
the row key again from the record's key. The mask is updated in the same
cycle from the flop compares with ``M + 1``, and ``M + 1`` steps one cycle
later.

Each bank compares every entry with one value. The key bank takes the
record's key in the search cycle and the row key in every other cycle, so
the flop key of an entry that is read is compared with its row. The count
bank takes ``M + 1`` in a write cycle, for the mask reload, and the row
count in every other cycle.

Checks
^^^^^^

Every field that decides an update or answers a window read is checked in
the cycle that uses it. The flop checks of the search cycle cover all 64
entries, because every flop key and valid bit takes part in the compare.

=================== ================ =========================================
check point         entries          fails when
=================== ================ =========================================
search cycle        all              a flop key byte parity, or a valid pair
                                     with equal bits
row check of a hit  the hit entry    a byte parity of the row, a flop count
                                     byte parity, a flop key or flop count
                                     other than the row's, or the valid pair
row check of a miss the replaced     as for a hit, or a row count other
                    entry, unless    than ``M``
                    empty
mask reload         all but the one  a flop count byte parity
                    written
window read         the entry read,  as for a hit
                    unless empty
=================== ================ =========================================

A search reports at most one finding, in the cycle after its row is read.
The lowest-numbered entry that fails in the search cycle goes ahead of the
row check. The finding carries the record's sequence number, quarantined or
not, and the update then goes ahead with fresh parity on every byte. A mask
reload reports the lowest-numbered failing entry with the sequence number of
the record whose write reloaded it. A masked entry was last written when its
count was ``M``, so a replaced row with any other count has an upset in one
copy.

An upset flop key or valid bit is found by the next update, whatever its
key. The entry keeps the upset until a miss replaces it or the table is
cleared, and every update reports it again. An upset flop key also hides
the entry from its own key, which the table then takes a second time. An
upset flop count is found when the entry is read or at the next reload, and
a hit rewrites it.

Window and clear
^^^^^^^^^^^^^^^^

The window reads the row in its start cycle and checks it in the next, in
both copies as the table above gives, with both compare banks taking the
row. The check result, the valid bit and the empty flag are registered
there, and the answer leaves on ``cnt_tbl_ack`` one cycle later, two cycles
after the start. Its data are the register file output, forced to the empty
entry when the flops showed one. Every window output therefore comes from a
register or the register file output through one gate, which keeps the
parity trees off the port paths.

A window read starts only in a cycle that meets all of the following:

* no key load and no search, because a search would take the read port in
  the start cycle, or the key bank and the register file output after it
* no record in the decision stage (``ss_due``) and no write, because the
  write after a decision takes the count bank for the mask reload
* no clear taking effect

Apart from the key load, these conditions come from registers, so the start
does not depend on the hold of the same cycle. With a record in every
4-cycle slot, the key load and write share phase 0, the search takes phase
1 and the decision phase 3. The window then starts in phase 2, the check
cycle of the record, and its own check falls in the decision cycle, which
takes the row from ``u_row_s2`` and leaves both banks and the read port
free. No record waits for a window read.

The clear command takes effect in a cycle without a write, without a record
in the decision stage and without a window check. A clear during a search
ends it as described under Search.

The answer shows the table as it stood in the start cycle, because no entry
is written between the start and the check and nothing reads the register
file in the check cycle. It contains every update decided before the start
and no later one. With a record in every slot, the update decided in the
cycle before ``cnt_tbl_ack`` is not in the answer.

The wait from ``csr_tbl_req`` to ``cnt_tbl_ack`` is bounded as follows,
whatever the record rate.

=================================================== =======================
case                                                cycles from the request
                                                    to the answer
=================================================== =======================
no record in the unit                               3
records in every slot                               at most 6
every cycle with ``ctx_cnt_hold`` during the wait   1 more
a clear taking effect during the wait               4 more
=================================================== =======================

The held cycles count because a record held in its decision stage keeps
``ss_due`` set, and a write or search held for one cycle moves the next free
cycle by one.

A window read reports a failed check with sequence 0. A report waits in
``ss_err_pend`` and enters the counter unit's report ahead of the quarantine
and drain reports. A record whose own row and the quarantine row both fail
parity reports the quarantine row after its own, and keeps its sequence
number for that report in ``u_err_q_seq``, because a space-saving report can
go between the two. An update reports at most one finding per cycle, and the
window's finding goes in the cycle of its answer unless an update reports in
that cycle. That happens when the write after the window's check empties the
mask and finds a bad flop count. The window's finding then waits one cycle in
``ss_win_owed``, and no update reports in that next cycle. Each report finds
``ss_err_pend`` free or taken in the same cycle.

Area and timing
~~~~~~~~~~~~~~~

The figures below come from ``make synth-unit-mdk_cnt`` (the unit alone,
2.60 ns clock, slow corner, no wires). The first column has the table
searched by a 12-bit signature in flops, the second by the full flop keys,
and the third adds ``u_row_s2``, which lets window reads start in the check
cycle. The fourth, the current unit, holds the search key, the report
fields and the drain report context in gated groups without reset instead
of reset registers with a hold multiplexer, and adds ``u_err_q_seq``, the
quarantine row report's sequence number (16 flops and a clock gate). In all
four the worst path is a port path of the event slot multiplexer to
``cnt_evt_entry``, so no register-to-register path, the search cycle
included, has less slack.

========================================= ========== ========== ========== ==========
figure                                    signature  full keys  row held   gated
========================================= ========== ========== ========== ==========
standard cells                            14,613     27,765     26,509     26,566
flops                                     3,192      5,963      5,995      6,011
clock gates                               74         74         75         81
worst setup slack, port budget included   +395.7 ps  +397.2 ps  +396.9 ps  +402.2 ps
========================================= ========== ========== ========== ==========

With the held drain offer (``cnt_evt_d_held``), the unit measures 26,370
cells, 6,012 flops and +392.0 ps under the current constraints, still on a
port path to ``cnt_evt_entry``.

``u_row_s2`` adds 32 flops and a clock gate, yet the unit maps to 1,256
fewer cells, nearly all of them two-input and AOI gates. Where the mapper
saves them has not been traced. The gated groups without the sequence
register came to 26,396 cells, 5,995 flops and +403.2 ps, so the register
costs 170 cells and 16 flops. On that version, sharing one count compare and
its parity tree between entries n and n + 32, with the mask reloaded over
the write cycle and the next, came to 27,074 cells, so each entry keeps its
own, and selecting the event slot before formatting its entry, which removes
two of the three formats, came to 26,718 cells, so each slot keeps its
format. Changes of a few hundred cells are within the mapper's spread.

The unit is above its budget of 18,000 cells. The flop copy grows from 30 to
74 bits per entry, and the 64 key compares and the parity trees of the flop
keys and counts add about 5,500 XOR gates. Taking each byte parity from the
compare's XOR gates instead (the stored key XOR the reference, with the
reference's parity folded back in) came to about 2,600 cells more, because
the fold costs a gate per byte and entry, so the parity trees read the flops
directly. With one register file read port and 5,184 bits of SRAM left in
the block, no search over stored rows can be both exact and of fixed
length, so the keys stay in flops.

Manager and rings
-----------------

``mdk_axw`` splits a write at a 4 KiB boundary into two bursts, places every
burst and every completion in the burst tracker in command order and presents
a completion on ``axw_cpl_*`` when every entry before it has its response.
``mdk_rng`` formats ring entries, writes them through ``rng_wr_*`` (two
entries may share one beat when the ring base is 32-byte aligned, with
``rng_wr_strb`` marking the written halves) and advances a producer index when
``axw_rwr_done`` reports that entry's response. It keeps up to 16 completions
and 4 events until their writes have their responses, because a write that
gets SLVERR is written again. A completion is kept without the bits that no
chunk can set (context bits 15:13, address bits 11:0 and flag bits 7:4), and
they are written as zero. Free-ring reads from ``mdk_ctx`` go through
``ctx_rd_*`` and come back on ``axw_rdat_*`` one cycle after the R beat,
from a register.

``axw_rwr_ready`` is driven from flops. It is asserted whenever the manager
holds no ring beat, and a write taken on it waits in the manager until its
address can be issued, which may be in the same cycle. A taken write
competes with commands for the write address register. It alternates with
them, needs a free outstanding-burst slot (one of the reserve for a
completion-ring write) and is not issued while delivery is stopped. Its place
in the W order is therefore set when its address is issued, not when it is
taken.

Ring writes take no tracker entry. They hold only an outstanding-burst slot,
which their own response frees, so a completion waits only for the record
bursts before it. Of the 256 outstanding-burst slots, 4 are reserved for
completion-ring writes: record bursts and event-ring writes are issued only
while fewer than 252 bursts are outstanding. A full completion ring therefore
cannot block the event writes already offered, and event writes cannot take
the slots that an acknowledged completion needs. The queue that matches ring
writes to their responses has 12 entries, and a taken ring write is not issued
while it is full, so at most 12 ring writes are outstanding.

Ring unit
~~~~~~~~~

The entries that wait for a write or its response are kept in a 32 by 126
register file (``u_store``, two ``fakeregfile_64x64`` side by side).
Completions take rows 0 to 15 and events rows 16 to 19, each in the row of its
queue slot. A row holds the formatted entry without the bits that no entry
sets, the odd parity of each of its 13 data bytes, and a check byte with its
own odd parity. The check byte is the XOR of the 13 data bytes, as in the
burst tracker. Both kinds use one layout, so the entry is taken from the row
without a multiplexer per bit.

========= ==================================================================
row bits  contents
========= ==================================================================
23:0      word 0 bits 23:0
87:24     words 1 and 2 (for a completion, bit 24 holds bit 16 of the byte
          count in the place of address bit 0)
103:88    word 3 bits 15:0
116:104   odd parity, bit 104 + k for row bits 8k + 7 to 8k
124:117   check byte, the XOR of the 13 data bytes
125       odd parity of the check byte
========= ==================================================================

No chunk sets context bits 15:13, address bits 11:0 or flag bits 7:4, and no
event source sets bits 31:24 of word 0 or bits 31:16 of word 3, which the
bound checker asserts at the ports. These bits are written as zero. The
phase bit and the entry parity flag (completion flag 4, event bit 24) are
added on the way out, the flag from the row check. The row with its parity
and check byte fits the two 64-bit macros, so neither adds SRAM. The queues
in ``mdk_rng_queue`` keep only the state of each slot and the order of the
writes in flight.

The completion queue is sized for one context that closes a 4 KiB chunk
every 32 records of 128 bytes, which is one close every 128 clocks. A
completion keeps its entry until its own write has its response. A
completion in the upper half of a beat is also written only after the lower
half has its response, and with responses after up to 768 cycles it can
therefore hold its entry for about 1,540 cycles. That is 12 closes, and the
queue has 16 entries because its depth is a power of two.
With 8 entries the queue filled, the completion at the tracker head waited
for it, the tracker filled to its 256 entries behind that completion and
commit stalled.

Every row read from the store is checked in the following cycle, in which it
is either offered as a single entry, moved to ``u_first`` with its check
result as the first entry of a pair, or offered as the second entry of a
pair. The check finds which of the 14 bytes (13 data bytes and the check
byte) fail their parity, and XORs every failed data byte with the syndrome,
the XOR of all 14 bytes as read. When exactly one byte fails, the syndrome
is its error, so the entry leaves correct and without its flag. When two or
more fail, a tree over the 14 failure bits sets the entry parity flag, and
the restored bytes are no better than the read ones. The syndrome, the
restoring XOR and the tree sit in ``mdk_byte_restore``, which the burst
tracker uses as well. The tree is as wide as the next power of two above the
number of failure bits (16 here, four levels), so a wider row widens it. The
data is not selected on that result, because the row goes from the store to
``rng_wr_data`` in the same cycle. With that multiplexer, ``make
synth-unit-mdk_rng`` measured the path 225 ps over the register-to-output
share of the port budget. Every failed row is reported on ``rng_err_valid``
and ``rng_err_row`` one cycle after the check, and ``mdk_top`` adds source
16 and sequence 0 on the way to the error log. The store is read at most
once per cycle, so the report needs no holding register. A report that finds
the unit's error log slot still full is counted as overflow. A write retried
after an error response reads its row again, so a bad row is reported at
every write of its entry.

Every ready output of the unit comes from flops. The event sources take turns
in the order counters, contexts, manager. The turn is a register that moves,
for the next cycle, to the next source that is valid and not taken. A source
that holds the turn while the event queue is full keeps it until the queue
has room. A source that was valid in the previous cycle is therefore taken
in every cycle with room, which is a cycle in which the event queue is not
full and no completion is written, so events enter at one per clock. A
waiting source is taken within three cycles with room.

An accepted completion waits one cycle in a stage register (``u_stage``) and
is written to the store in the next cycle, in which no event is taken,
because the store has one write port. ``rng_cpl_ready`` is low while the
stage is full, so completions enter at most every other cycle.

======= ====================================================================
cycle   offered write
======= ====================================================================
``t``   the oldest waiting entry is picked and its row is read
``t+1`` single entry: ``rng_wr_valid``, data from the store output
``t+1`` pair: the first entry moves to ``u_first``, the second row is read
``t+2`` pair: ``rng_wr_valid``, data from ``u_first`` and the store output
======= ====================================================================

A single entry is placed in both halves of the beat, and its strobes select
the half that is written. The store output and ``u_first`` hold while a write
is offered and while ``axw_ring_busy`` is set, because the store is read only
with a new pick or the second row of a pair. A row is written only while its slot is free and
read only while its entry waits, so no read meets a write of its own row.

The phase bit of an entry is taken from its ring index when the entry is
picked and is kept with the write's slot and address, so the ring index is
not held while the write is offered. The ring size registers are quiescent
and cannot change while a write is under way. Each coalescing timer has one
increment, which serves both the timeout test and the timer itself, and its
carry marks a saturated timer. Because a cycle that writes an entry always
reaches a count of 1 or more, an ``IRQ_COUNT`` of 0 needs no special case in
the count test.

A set-up of the completion or event ring arrives as a one-cycle
``csr_cpl_restart`` or ``csr_evt_restart``, in the cycle in which the new
base, size and cleared consumer index appear. ``mdk_rng_queue`` clears its
producer index at the end of that cycle, and no entry is picked in it, so the
next entry goes to slot 0 with phase 1. The queue itself does not restart, so
a pair can start in an odd queue slot. Each queue gives the slot after its
candidate (``q_cand_next``), and the store row of a pair's second entry is
loaded into ``fetch_row`` with the other write fields at the pick, so the
second read of a pair comes from a flop.

The figures below come from ``make synth-unit-mdk_rng`` (the unit alone,
2.60 ns clock, slow corner, no wires). The first three versions keep the
entries in flops, in the register file, and in the register file with row
parity and the error report. The fourth adds the held phase bit and the
shared timer increment to the third, and the fifth doubles the completion
queue to 16 entries. The current version adds the check byte to every store
row. The store adds 8,192 bits of macros to the block in every register-file
version.

========================================= ============ ============= ============ ============ ============ ============
figure                                    flops        register file with parity  phase bit    16 entries   check byte
========================================= ============ ============= ============ ============ ============ ============
standard cells outside macros             7,234        4,417         4,523        4,447        5,170        5,726
flops                                     1,426        488           476          461          533          533
clock gates                               13           3             3            3            3            3
worst register-to-register setup slack    +1,038.5 ps  +1,067.6 ps   not measured not measured not measured not measured
worst setup slack, port budget included   not measured +165.4 ps     +154.9 ps    +199.6 ps    +130.3 ps    +87.2 ps
========================================= ============ ============= ============ ============ ============ ============

The restore of a failed byte later moved into the shared module
``mdk_byte_restore``, which a Yosys equivalence check of the unit showed to
leave its logic as it was. The unit then measured 5,836 cells and +56.7 ps
(``make synth-unit-mdk_rng``). A plain Yosys synthesis gives the same cell
counts before and after the move, so the 110 cells are the mapper's spread.
With the set-up restart and the pair's second row in ``fetch_row``, the unit
measures 5,787 cells, 538 flops and +68.4 ps under the current constraints,
1,287 cells over its budget of 4,500. The 16-entry
completion queue added 723 cells with its slot state and write order, and the
check byte 556 with the syndrome, the restoring XOR of every data byte, the
failure tree and the check byte on the write side. With the hierarchy kept
(``SYNTH_HIERARCHICAL=1``), the completion queue takes 1,585 cells, 521 of them
in the FIFO that holds the order of its writes in flight, and the event queue
751. Its worst path runs from the store output through the row check to
``rng_wr_data``. Versions of the parity design with the same logic but
different source text gave 4,512 to 4,533 cells, so a change of source text
alone can move the count by about 20 cells. Rotating the waiting flags with
one shifter gave 5,751 cells, and taking the masked ring index and phase from
the queues gave 5,705, so neither was kept.

Write data path
~~~~~~~~~~~~~~~

Every burst, ring write and release enters an 8-entry queue in address order
when its address is issued, so W never waits for an address. The queue is
kept in a register file whose row at the next read pointer is read in every
cycle. An entry pushed on the edge that reads its row is taken from a copy of
the last push, because the register file does not return a row that is
written on the same edge. The fetch stage
reads one buffer row a cycle, the RAM output register holds it as the read
stage, and the W output register follows. A beat moves on whenever the W
register is empty or accepted, so bursts run back to back with no idle cycle.
A release advances ``axw_wb_rptr`` over the record's rows without reading
them.

The read stage checks the parity of every lane read from the buffer. In a
record's first beat, lanes 12 to 14 take the final context and outcome with
fresh parity and are not checked, because the stored bytes are never sent. A
failed lane is reported once per beat (source 9, the row), and the burst's
data parity flag is the OR over its beats, taken when its last beat leaves W.

The kind and beat count of a write queue entry are held in flops, one
8-bit register per row, and are loaded in the cycle that the address is
issued from the same value that sets AWLEN. The buffer row, header bit,
context and outcome sit in the register file. Each of its 4 bytes carries an
odd parity bit, generated as the entry is pushed because the command arrives
without parity, so a row uses 36 of the 64 bits of its register file.

=========== ==========================================================
row bits    contents
=========== ==========================================================
8:0         outcome, with parity
26:9        context, two bytes with parity
35:27       header bit (27) and buffer row (34:28), with parity
=========== ==========================================================

No register file upset reaches the fields that set the number of W beats, so
W always carries exactly the length of its address, and a failed row can
change only which buffer rows are read and what the header bytes hold. An
earlier version kept kind and beat count three times in the row and took a
bitwise majority when no copy passed its check. Three upsets, two of them in
the same bit, then gave a W beat count that disagreed with AWLEN, or a
release in place of a burst, which left the host port waiting for W beats
that never came.

The entry is checked as it is popped. A record burst whose entry fails in any
byte is sent with its length and every strobe low, with user bits computed
from the data sent, and with its data parity flag set. Its lanes are not
reported, because a failed row field can point at rows of another record. A
ring write or a release uses only the kind and beat count, so it goes on
unchanged. Every failed entry is reported once (source 18, the queue row 0 to
7). The copy of the last push that serves the bypass holds the whole register
file row.

A ring beat's ring select, address, data and strobes are not copied into the
manager. ``axw_ring_busy`` rises in the cycle after the take and falls as the
beat enters the W register. ``mdk_rng`` keeps the taken write's slot, index
and address registers, and so its entry data, while it is set, and offers no
new write. Only one ring beat is in the manager at a time. A ring beat's user
bits come from the same parity trees that check the record lanes.

Burst tracker
~~~~~~~~~~~~~

A record burst's tracker entry keeps the record's sequence number in the
fields that a completion uses for its counts, so a write-response error is
logged with it when the burst retires. The queue of ring writes in flight
keeps each write's beat address, which goes to ``axw_werr_addr`` when its
response is an error.

A tracker entry has 13 data bytes with odd parity and a check byte with its
own parity (126 bits of the two ``fakeregfile_128x64`` columns). The check
byte is the XOR of bytes 0 to 8, which hold the first kind copy, the context
and the address. When exactly one of these bytes fails its parity check as the
entry is read, the XOR of the check byte and the other eight restores it, in
the same ``mdk_byte_restore`` as the ring unit's row check. The
entry is still reported (source 10) and still raises its event, but the event
names the burst's own context and address, and ``axw_werr_addr`` its own
address. This matters when a burst's
data has also failed, because an upset in a chunk bit of the address would
otherwise send its data parity event to another chunk and leave the record's
own chunk without any flag. The other bytes (counts, flags, the second kind
copy) are not restored. The kind is taken from the first copy when its byte
passes, from the second copy when only the first fails, and from the first
copy as the check byte restores it when both fail. No two upsets in different
bytes of an entry can therefore turn a burst into a completion or back. A
completion entry that fails is flagged as before.

The response error and the data parity error of each record burst are kept in
two flag stores of 256 entries, indexed by record burst number. Responses and
last W beats both come in burst order, so each store is written in order and
read in order at retirement. A store collects 16 flags in a stage register
and writes them as one row of its own register file (16 rows of 16 bits).
In every cycle a store reads the row of the entry after the head burst, so
that this entry's flag is checked and loaded into a flop when the head
retires. A flag that is written while its burst is already the head is loaded
into that flop as it is written. A read whose group
(lap bit included) is the one being collected comes from the stage, and so
does a read in the cycle after its group was written, when the register file
output is not yet valid. A burst is answered only after its last W beat, so
both flags are written before the burst can retire.

A register file row also holds an odd parity bit for each 8 flags (18 bits),
generated from the stage as the row is written. A read from the register file
checks the byte that holds the flag, and a flag whose byte fails reads as
set. The burst then retires as failed in that store. A failed response flag
gives a write error event, a write response report (source 13) and the write
error flag on the next completion of its context, as a real error response
does, except that delivery does not stop. A failed parity flag gives
the data parity event and flag. The first failed read of a row in each pass
is reported (source 19) as its burst retires, with the row in index bits 3:0,
bit 4 set for the response store and bit 5 for the data parity store. Both
stores are read at the same pointer, so one report covers both when they fail
together. Reads from the stage are not checked, because the stage is flops.

The queue of ring writes in flight holds 12 entries over 16 row positions.
The ring select and burst number of each position are held in flops, one
9-bit register per position, loaded in the cycle that the address is issued
with that write's ring select and burst count. The head's burst number is
compared with the response count, and a match pops the entry and sends
``axw_rwr_done`` with the head's ring select. The burst number is kept modulo
256, which identifies the response because a ring write is issued only while
fewer than 256 bursts are outstanding.

The beat address sits in a register file of 16 rows, read ahead and bypassed
in the same way as the write queue, in two groups with an odd parity bit each
(17 bits). The copy of the last push that serves the bypass holds the whole
row.

=========== ==========================================================
row bits    contents
=========== ==========================================================
8:0         beat address bits 12:5, with parity
16:9        beat address bits 19:13, with parity
=========== ==========================================================

No register file upset reaches the fields that match responses, so every
ring write is answered by its own response, with its own ring select. A
failed address group changes nothing but ``axw_werr_addr`` when that ring
write fails. A failed row is reported (source 20, the row 0 to 15) when its
response pops it. An earlier version kept ring select and burst number three
times in the row and took a bitwise majority when no copy passed its check.
Three upsets, two of them in the same bit, then matched the entry with
another response, so a record burst could retire before its own response and
the ring unit could wait for a done that never came.

A write error or a data parity error is posted as an event from the tracker
head. The failed burst retires when ``mdk_rng`` takes the event, so the event
precedes every later completion. Whether the head burst is answered is held in
a flop beside its flags, so ``axw_evt_valid`` follows flops through two gates,
within the register-to-output share of the port budget. The failed burst's context and flags then go into an 8-entry
table of failed contexts, and stay there until a completion of that context
leaves the tracker. That completion takes the write error or data parity flag
and clears the entry, whether it was allocated before or after the failed
burst retired. A failure of a context that is not in the table, when the table
is full, goes into one overflow record without its context. While the overflow
record is held, every completion leaving the tracker takes its flags. It is
cleared as a completion with the returned flag and a good entry leaves,
because a chunk flush places the completion of every open chunk ahead of its
returned chunks. One entry retires in a cycle, so a failure and a completion
never reach the table together, and the table is searched by comparing the
context of each valid entry, all in flops, with the head's.

The manager has eight report sources (write buffer, tracker entry, record
burst response, ring write response, tracker scrub, write queue, flag stores
and ring write queue). Each holds one report for the error log, and one report
a cycle is sent, in the reverse of that order. A report that arrives while its
source still holds an unsent one is dropped and counted on ``axw_err_lost``,
which ``mdk_csr`` adds to the overflow count. A source gets at most one new
report a cycle and one source is granted, so no more than 7 reports are lost
in a cycle, which the 3-bit count holds.

Register groups
~~~~~~~~~~~~~~~

Groups of flops that hold under one enable sit in ``mdk_greg``. Fields
without a reset are read only while the valid bit beside them is set.

====================================== ========= ===== ==========================
group                                  bits      reset read while
====================================== ========= ===== ==========================
completion stage                       80        no    stage full
first entry of a pair and its check    105       no    ``rng_wr_valid`` or busy
offered ring write                     67        no    ``rng_wr_valid`` or busy
W data, user bits, strobes and row     327       no    ``m_axi_wvalid``
write and read address                 56 each   no    address valid
free-ring read data                    256       no    ``axw_rdat_valid``
second half of a split write           49        no    split pending
read stage row, context and outcome    31        no    read stage valid
header context and outcome             24        no    fetch valid
last push of the write queue           36        no    bypass selected
write queue kind and beat count (8)    8         no    row queued
last push of the ring write queue      17        no    bypass selected
ring write queue select and burst (16) 9         no    row queued
tracker head fields                    99        no    head valid
failed-context table entry (8)         27        no    entry live
error flag stage (2)                   16        no    group collected
error log index per source (8)         8         no    source pending
error log sequence                     16        no    source pending
====================================== ========= ===== ==========================

The report fields of ``axw_err_*`` load in every cycle without a reset and
are read only with ``axw_err_valid``. The per-row groups of the write queue
and of the ring write queue are one ``mdk_reg_array`` each, which loads the
row at the write pointer on a push and reads the row at the read pointer.

Area
~~~~

The figures come from ``make synth-unit-mdk_axw`` (the unit alone, full
build, 2.60 ns clock, slow corner, no wires) before and after the port and
area changes of this section. The worst slack that the target prints
includes the port budget, so the worst register-to-register slack is given
beside it.

========================================= ============ ===========
figure                                    before       after
========================================= ============ ===========
standard cells                            9,837        6,846
flops                                     2,553        1,681
clock gates                               76           28
register file macros (128x64 and 64x64)   9 and 0      9 and 4
worst setup slack, ports included         -370.3 ps    +202.0 ps
worst register-to-register setup slack    not measured +1,589.4 ps
========================================= ============ ===========

The four 64 x 64 register files (two flag stores, the write queue and the
ring write queue) add 16,384 bits of SRAM. They replace about 1,070 flops
(the flag groups and the queue entries) with their load gates and read
multiplexers. The free-ring read data register adds 256 flops, which take
the place of as many port buffers. The worst path with ports
ends at ``axw_cpl_flags``, from the retirement count through the
failed-context compare.

Row parity on the four register files and the tracker's check byte were
measured the same way, before and after. The rows stay inside their macros,
so no SRAM is added. Parity alone gave 7,241 cells, and the check byte adds
the rest. The worst path with ports now runs from the data parity flag
store through its row check to ``axw_evt_valid``.

========================================= ============ ===========
figure                                    before       after
========================================= ============ ===========
standard cells                            6,847        7,497
flops                                     1,681        1,712
clock gates                               28           31
worst setup slack, ports included         +202.0 ps    +186.1 ps
========================================= ============ ===========

The third copies in the two queues were measured the same way. They take spare
columns of the rows, so no SRAM is added. The logic that picks a copy is
offset by the bypass copies, which no longer multiplex copies B and C, and by
a burst number one bit narrower in the ring write queue. The worst path with
ports is the same as before.

========================================= ============ ===========
figure                                    before       after
========================================= ============ ===========
standard cells                            7,497        7,467
flops                                     1,712        1,711
clock gates                               31           31
worst setup slack, ports included         +186.1 ps    +175.2 ps
========================================= ============ ===========

Moving the write queue's kind and beat count from the register file into
flops was measured the same way. The row keeps its 64-bit macro, so the SRAM
is unchanged. The 8 row registers and their read multiplexer cost more than
the copy checks and the narrower bypass save. The worst path with ports
moves to ``axw_cpl_flags``, from the retirement count through the
failed-context compare, with logic that the change did not touch.

========================================= ============ ===========
figure                                    before       after
========================================= ============ ===========
standard cells                            7,467        7,625
flops                                     1,711        1,766
clock gates                               31           39
worst setup slack, ports included         +175.2 ps    +98.6 ps
========================================= ============ ===========

Moving the ring write queue's ring select and burst number into flops was
measured the same way. The row keeps its 64-bit macro. The 16 row registers
and their read multiplexer cost more than the copy checks, the copy select
and the narrower bypass save. With the failed-byte restore in
``mdk_byte_restore`` and both per-row banks in ``mdk_reg_array`` (each change
shown equivalent by a Yosys equivalence check), the unit measured 7,859 cells
and +189.2 ps (``make synth-unit-mdk_axw``). The worst path with ports then ran
from the retirement count through the failed-context compare to
``axw_cpl_flags``.

========================================= ============ ===========
figure                                    before       after
========================================= ============ ===========
standard cells                            7,625        7,853
flops                                     1,766        1,899
clock gates                               39           55
worst setup slack, ports included         +98.6 ps     +211.8 ps
========================================= ============ ===========

The failed-context table without limits, and the head's flags and answered
state in flops, give 7,662 cells, 1,823 flops and +243.2 ps
(``make synth-unit-mdk_axw``) under the current constraints, 162 cells over
the budget of 7,500. The worst path with ports runs from the response count
to ``axw_idle``.

Patrol scrub
------------

``csr_scrub_tick`` starts one step in ``mdk_ctx``, its prefetch FIFO and the
burst tracker. The context step reads its entry in phase 1 of the commit
frame, a cycle that no record uses. It is skipped when the record one slot
ahead or the record in stage 1 has that context, because their write-back
would replace the entry. The index goes on from the reset sweep's counter. A
bad entry takes the next commit slot in place of a record. It goes through
the record stages with forwarding, as a record of that context with
sequence 0, and closes the chunk, logs and reinitializes the entry exactly
as a record read of a bad entry does. It sends no write or release, updates
no counter and has no outcome.

The prefetch step checks the row at its FIFO position when the position lies
between the read and write pointers and the row holds a chunk, in a cycle in
which the head stage does not read. The row read ahead of the head is copied
into a register in its first cycle, so the banks' read ports are free
otherwise. The head's read and the scrub's read return in different cycles,
so they share one bank select, one parity check and the read port of the
bad-entry marks. The tracker step checks
an outstanding entry in a cycle in which the read-ahead does not use the RAM,
and takes the port after three cycles.
The entry read ahead waits in the RAM output register, so after a scrub read
it is read again in the next cycle and the head does not take it in that
cycle. Both scrubs keep the index of their last finding, which the head
taking that row or a new allocation of that entry clears.

Status and errors
-----------------

Each unit reports ``*_idle`` when it holds no record. ``mdk_csr`` combines
them into the idle status, and adds ``axw_idle``, ``rng_idle``, ``ctx_quiet``
and a low ``ctx_evt_valid`` for the quiescent status. The last term is needed
because ``mdk_ctx`` reports its prefetch empty while a free-ring event still
waits for the ring unit. Units that own RAMs clear them after reset and report
``*_sweep_done``. Parity and protocol errors are reported on ``*_err_*`` as
single-cycle pulses with a source, an index (bucket, row or context) and the
record's sequence number, and ``mdk_csr`` logs them.

Register block
--------------

``mdk_csr`` is split by function into the modules below. Each register
belongs to exactly one of them, and the read multiplexer sees them all.

================== ==========================================================
module             contents
================== ==========================================================
``mdk_csr``        port handshakes, unit status, write decode and access rules
``mdk_csr_cfg``    read structure, profiles, adapters, chunk size
``mdk_csr_ring``   ring bases, sizes and host pointers
``mdk_csr_ctrl``   ``RUN``, command pulses, interrupt registers, scrub pace,
                   global counters
``mdk_csr_window`` table window
``mdk_csr_errlog`` error log
``mdk_csr_read``   read data multiplexer
================== ==========================================================

The port takes one write and one read at a time. The write address and the
write data are captured as they are accepted, and the write is decoded and
checked against the access rules in the cycle in which both are held and no
write response is waiting. An accepted write raises one bit of
``csr_wr_strobe`` for one cycle, with the word offset inside its register
group, and the owning module loads the register from the captured data in
that edge. A read is answered from the multiplexer one cycle after its
address is held, and the response data register loads only then.

Most software-written registers are gated registers (``mdk_greg``) with
their write strobe as the enable: each segment word, each profile and adapter
word, each half of a ring base, the ring sizes and host pointers,
``IRQ_ENABLE``, ``IRQ_COUNT``, ``IRQ_TIMEOUT``, ``SCRUB_CTRL``,
``TBL_INDEX`` and the ``TBL_DATA`` words. They reset to the values of the
register table (``SCRUB_CTRL`` to ``ENABLE`` set). A ``TBL_DATA`` word also
loads when a window read is acknowledged. A ring base keeps only the bits
above its alignment. ``RUN``, ``RS_COUNT``, ``CHUNK_SIZE``,
``UNDET_PROFILE``, ``ADAPTER_SEL`` and ``TBL_SEL`` are narrow and keep load
multiplexers. The captured request, the staged error reports and
the log's FIFO entries are gated registers without reset, qualified by their
held and valid bits and the FIFO count. The response data register is gated
and reset. The global counters add their pulse in every cycle and need no
gate.

A write to the base or size register of the completion or event ring also
loads 0 into that ring's consumer index in ``mdk_csr_ring`` and sets a restart
flop. Its output (``csr_cpl_restart``, ``csr_evt_restart``) is high for the
next cycle, together with the new geometry and the cleared index. A set-up of
the free ring changes only the register written. The unit status behind the
quiescent class is registered once, so a counter post that appears in slot d
in the cycle in which a set-up write is taken does not refuse it, and the ring
unit's restart puts that post at slot 0 of the new ring.

Error log
~~~~~~~~~

The error log stages a unit's report in a slot of that unit's own and moves
one staged report a cycle into its 16-entry FIFO. A register counts the
entries in the FIFO and the slots together, so a staged report always fits
once it reaches the FIFO. A report can stage when its unit's slot is free or
drains in the same cycle, and such a report is accepted when fewer of them
come from lower-numbered units in that cycle than there is room left. Every
other report is refused and counted as overflow. The acceptance is therefore
a prefix count over the sources and not a chain of comparisons.

When a report is staged, its slot is given the number of cycles until its
turn: the reports already staged, less the one that leaves in that cycle, and
the reports of lower-numbered units accepted in the same cycle. Every slot
counts down and the one at zero drains, which keeps arrival order without
comparing ages.

The refused reports and the reports that ``mdk_bcm`` dropped are summed in
one cycle and added to the saturating overflow count in the next, so the
count in ``ERRLOG_STATUS`` moves two cycles after the report. The saturating
add is kept off the acceptance path by that stage.

Area and timing
~~~~~~~~~~~~~~~

The figures below come from ``make synth-unit-mdk_csr`` (the unit alone,
2.60 ns clock, slow corner, no wires), before and after the split onto gated
registers.

========================================= ============ ===========
figure                                    before       after
========================================= ============ ===========
standard cells                            14,916       10,440
flops                                     2,581        2,593
clock gates                               16           100
worst register-to-register setup slack    +9.7 ps      +781.3 ps
========================================= ============ ===========

The worst path before the change ran from a slot's valid bit through the
chained acceptance to the overflow count. After it, the worst path ends at
the log's entry count, and no path in the unit has less than 260 ps of slack.
With the ring set-up restart, the unit measures 11,108 cells, 2,663 flops and
+66.2 ps with ports under the current constraints, on a path from a segment
register to ``csr_rs_len``.

Cell budgets
------------

The full build must fit 120,000 standard cells outside macros, counted flat
by ``make synth``. Each unit has a budget below, and ``make synth-units``
synthesizes each unit of the full build on its own, with the same flow
settings, and prints its cells outside macros and its flops against the
budget. Figures said to be under the current constraints include the port
drive, load and clock uncertainty of ``syn/constraints.sdc``, with every net
buffered before timing. A unit synthesized alone keeps the logic that
constants at its ports
would remove in the flat run, and its RAM wrappers' row selects count in the
unit, so the flat count runs about a tenth below the sum of the units. The
budgets sum to 103,000 and leave 5,000 for the top-level glue and the RAM
tilings, which puts the flat estimate near 108,000 with room below the limit.

========= ======
unit      budget
========= ======
mdk_ing   2,000
mdk_rbuf  4,000
mdk_prs   12,000
mdk_adp   10,000
mdk_bcm   7,500
mdk_pair  4,500
mdk_act   16,000
mdk_ctx   5,000
mdk_cnt   18,000
mdk_axw   7,500
mdk_rng   4,500
mdk_csr   12,000
========= ======

The budgets of ``mdk_bcm``, ``mdk_pair``, ``mdk_ctx``, ``mdk_cnt`` and
``mdk_axw`` include their patrol scrub, and that of ``mdk_cnt`` the
space-saving table.

Layout and netlist
------------------

The block is laid out with the OpenROAD flow on the ASAP7 PDK, from one
configuration (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``). The full build and the reduced build
(``rtl/reduced.f``: 256 samples, 128 barcodes per index read, 2 KiB record
store) are both far past 40,000 cells, because the reduced build shrinks only
the RAMs. Layout therefore runs on the reduced build one unit at a time, with
the unit as the top of its own run. ``mdk_top`` itself is never laid out.

The glue that ``mdk_top`` adds between the units (the reset synchronizer and
the wiring of the unit ports) is timed by ``make synth`` only. It synthesizes
the full build flat, buffers the netlist by load as the layout does around
placement but without wires, and reports setup and hold over every path of the
block with an ideal clock, the paths between units included. It also reports
recovery and removal from the reset synchronizer to every asynchronous reset
pin, and the release of the synchronized reset at the unit ports
(``rst_sync_n``) against the 50 ps to 0.30 T that every unit run assumes for
its ``rst_n``, and fails when the release falls outside it. No run shows the
wires between units, the clock tree that drives the synchronizer and all
units, or the skew between the clock trees of the units.

============================ ===================================================
target                       action
============================ ===================================================
``make pnr-<unit>``          one unit of the reduced build, from synthesis to
                             the detailed route and the final reports
``make pnr``                 every unit of ``mdk_top`` in turn, then the summary
``make io-paths-<unit>``     synthesis of one unit and its port path depths
``make gls``                 one top-level test on the synthesized netlist
``make gls-reset``           reset from unknown state on the netlist, in Icarus
============================ ===================================================

Each layout runs with ``NUM_CORES=2`` in ``build/pnr/<unit>``, with its log in
``build/pnr/<unit>.log``, and is timed by ``/usr/bin/time`` into
``time.txt`` there. The runs take from minutes to hours each, so they are
kept out of CI.

Flow settings
~~~~~~~~~~~~~

Every run uses the same settings, except the core utilization of
``mdk_csr``. Both corners are analyzed (``CORNERS = WC BC``), each with the
platform's NLDM libraries and the Liberty views of the memory macros. The
standard cells are characterized at 0.63 V and 100 °C for WC and at 0.77 V
and 0 °C for BC. Each memory macro has one Liberty view, characterized at one
typical point (0.7 V, 25 °C) and used at both corners, with a clock-to-output
delay of 218 ps at every input slew and load and setup and hold times of
50 ps on every input, so a macro's timing is the same at both corners. The LEF
and Liberty views of all nine macros are listed for every unit, and a unit
places the ones it holds with a halo of 2 µm. The placement density is 0.60.
The core utilization is 30 percent. Utilization counts the macro area, and at
40 percent the five record store macros of ``mdk_rbuf`` did not fit side by
side in the core.

``mdk_csr`` runs at 10 percent, because its pins sit on the core edge two
tracks apart. Its 2,704 pins would take 84 percent of the edge's pin slots at
30 percent, and that layout still had 424 routing violations after the third
iteration of its detailed route. At 10 percent the pins take about half of
the slots.

Hold is repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``). The repair
after clock tree synthesis and global route works on estimated wires, and
with no margin ``mdk_bcm`` left a register-to-output path on a gated clock
branch at -10.8 ps in the BC corner after the detailed route. ``mdk_ing`` repairs
to no margin, because it drives 322 outputs straight from flops and a buffer
on each would pass the repair's limit of 20 percent added buffers.
``mdk_axw`` repairs to 15 ps, because the data pins of its register files hold
for 50 ps and with 20 ps its hold buffers reach the same limit. Its layout
fails hold in the BC corner (README, known issues).

Port budget
~~~~~~~~~~~

The constraint file names no design and serves ``mdk_top`` and every unit.
The clock is 2.60 ns. Every input is driven by ``BUFx2_ASAP7_75t_R`` and every
output is loaded with 3.898 fF, the figures that synthesis assumes, so the
pins and wire between two units are charged to both. The clock has 25 ps of
uncertainty for setup and for hold, which is the skew budget between the
register clock pins of two units, because each unit is laid out with a clock
tree of its own. A path that crosses a unit port is checked in both units, so
the uncertainty is taken back out of the output delays and charged once, at
the receiving input. The budget below splits the period between the two
units. The clock tree of the assembled block and the wires between units are
not shown to fit these figures, because ``mdk_top`` is never laid out.

================== ============== ============== ===================================
port               input delay    output delay   time left inside the unit
================== ============== ============== ===================================
data port          0.30 T (max)   0.70 T - 25 ps 0.70 T input to register, 0.30 T
                                                 register to output, none input to
                                                 output
``csr_*`` port     0.10 T (max)   0.90 T - 25 ps 0.90 T input to register, 0.20 T
                                                 input to output into a data port
every port         50 ps (min)    -25 ps (min)
================== ============== ============== ===================================

The ``csr_*`` ports carry registers of ``mdk_csr``, whose own run holds each
of them to 10 percent of the period from register to output. A unit can then
pass a register value on to an output (a table window select, a ring size)
within 0.20 T. Any other path from an input to an output has no time and
fails its unit run, because the unit on either side may already use its own
share. With the hold uncertainty, the minimum output delay of -25 ps asks
every output to change no earlier than 50 ps after the clock, which is the
minimum input delay that the next unit assumes.

Port delays are taken from the clock at a register of the design
(``-reference_pin``), not at the ``clk`` port. The register on the far side
of a port sits behind a clock tree of its own unit, so the insertion delay of
the unit's own tree must not count against its hold margin, and the
difference between the two trees is charged as the clock uncertainty. Without
the reference pin, the inputs of ``mdk_rbuf`` failed hold by up to 210 ps
after clock tree synthesis, and the hold repair ran out of buffers. ``rst_n``
is false only into the reset synchronizer, where it clears flops
asynchronously. Into a unit it is the synchronized reset, released on a
clock edge, with the input delays of a data port, so every unit run checks
recovery and removal from its ``rst_n`` through the reset tree of its own
layout.

The split was chosen from the depths that ``make io-paths`` reports for each
unit after synthesis, with port delays of zero, at the slow corner and
without wires. The units register most outputs, but a few ports are
combinational on both sides, so registering every port on one side does not
hold for this design. The table gives the worst arrival of each kind
(``-`` where the unit has no such path).

========= ============== ============== ============== ==============
unit      input to       ``csr_*`` to   input to       register to
          output (ps)    output (ps)    register (ps)  output (ps)
========= ============== ============== ============== ==============
mdk_ing   ``-``          ``-``          270            210
mdk_rbuf  ``-``          ``-``          343            463
mdk_prs   ``-``          ``-``          671            340
mdk_adp   ``-``          ``-``          1,295          165
mdk_bcm   ``-``          212            446            586
mdk_pair  ``-``          ``-``          238            592
mdk_act   ``-``          ``-``          1,366          683
mdk_ctx   ``-``          ``-``          877            548
mdk_cnt   ``-``          ``-``          857            382
mdk_axw   ``-``          ``-``          625            578
mdk_rng   ``-``          ``-``          1,402          588
mdk_csr   ``-``          ``-``          1,735          550
========= ============== ============== ============== ==============

Every unit now meets the budget. The rows of ``mdk_act`` and ``mdk_rng`` are
the latest. They were measured after the header decision of ``mdk_act`` moved
to the arrival of the statistics and ``mdk_rng`` began to hold the phase bit of
the entry it writes, which removed the ring unit's path from ``csr_cpl_log2``
and ``csr_evt_log2`` to ``rng_wr_data``. The rows of ``mdk_axw``, ``mdk_ctx``
and ``mdk_cnt`` were measured after their ready outputs, the counter port and
the space-saving window check moved onto flops (for ``mdk_ctx`` see "Commit
schedule"). Before that change ``mdk_rng`` granted an event source from the
valid of another (``cnt_evt_valid`` to ``rng_axw_evt_ready``, 252 ps),
``mdk_axw`` drove ``axw_rwr_ready`` from ``m_axi_awready`` (392 ps) and from
the tracker count (826 ps), ``mdk_ctx`` drove ``ctx_cnt_hold`` from
``cnt_ctx_perr`` (417 ps), and ``mdk_cnt`` checked the parity of a window read
between ``csr_tbl_index`` and ``cnt_tbl_perr`` (835 ps, and 964 ps from a
register). The other rows were measured before ``csr_errlog_pending`` (550 ps
then) was given a flop of its own.

Sign-off report
~~~~~~~~~~~~~~~

After the flow, ``syn/pnr_report.tcl`` reloads the final database with its
extracted parasitics and writes ``pnr_summary.rpt`` next to the flow's
reports. ``syn/pnr_summary.py`` reads it and the router's violation report
(``5_route_drc.rpt``) and prints one line per unit. A unit fails on any of
these, and on a missing report or a line that cannot be parsed:

- a signal net without routing,
- a router DRC violation,
- negative worst setup or hold slack at WC or at BC.

Cells are counted without fill and tap cells, and utilization is the area of
the cells and macros over the core area.

Netlist tests
~~~~~~~~~~~~~

Both tests simulate the reduced ``mdk_top`` as the flow synthesizes it flat
(``1_2_yosys.v``), without delays, with the macro models of ``dv/macros`` and
the platform's Verilog cell models read where the PDK keeps them. Every
gated register group is a platform clock gate (``ICGx1_ASAP7_75t_R``) driving
plain flops, as in the layout.

===================== ========= ============================ ==========================================
target                simulator flop models                  check
===================== ========= ============================ ==========================================
``make gls``          Verilator ``dv/gls/mdk_gls_cells.v``   one top-level test against the model
``make gls-reset``    Icarus    platform                     control outputs known after reset from X
===================== ========= ============================ ==========================================

``make gls`` builds ``tb_top`` with the defines ``MDK_GLS`` and
``MDK_REDUCED`` and runs one test folder generated for the reduced build
(``match``, seed 1). The bench compares memory, rings, registers, interrupts,
counters and the error log with the model's expected results exactly as in
the RTL run, and any difference fails the target. The checkers that bind
inside units are left out, and the three port protocol checkers are kept.
Under ``MDK_GLS`` the bench reads counter rows from the counter macro models
and from the flops of the undetermined and quarantine rows
(``u_cnt.u_undet_row``, ``u_cnt.u_quar_row``) by their netlist names. Upset
tests need the RTL's RAM models and stop with an error on the netlist.

The platform models keep the state of a flop in a sequential UDP, which
Verilator updates at once instead of as a nonblocking assignment. Verilator
also evaluates the fan-in of every clock ahead of the other flops, and that
includes each flop that drives the enable or test input of a clock gate. With
the platform models such a flop takes its new value before the flops that
sample it on the same edge, on ``clk`` and on gated clocks alike, so a value
skips a register stage. ``make gls`` therefore reads ``dv/gls/mdk_gls_cells.v``
ahead of the platform files. It replaces the two flop cells of the netlist
(``DFFHQx4_ASAP7_75t_R`` and ``DFFASRHQNx1_ASAP7_75t_R``) with models that
load through nonblocking assignments, and Verilator keeps the first
definition of a module that it reads twice. The clock gate and every
combinational cell keep the platform model. The target stops before the
build if the netlist holds a flop or latch cell that has no replacement.
Icarus schedules UDP outputs as events, so ``make gls-reset`` uses the
platform models unchanged.

``make gls-reset`` runs ``dv/gls/tb_gls_reset.v``, where every flop, latch
and macro output starts unknown. Reset is held for 16 cycles with all inputs
idle and every ready input high. From the first clock edge after ``rst_n``
rises, for 200 cycles, each control output must be 0 or 1:
``s_axis_tready``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
``m_axi_arvalid``, ``m_axi_rready``, ``s_axil_awready``, ``s_axil_wready``,
``s_axil_bvalid``, ``s_axil_arready``, ``s_axil_rvalid`` and ``irq``.
