Microarchitecture
=================

This chapter describes the units inside ``mdk_top`` and the signals between
them. What is visible at the ports and registers is specified in
``interface.rst``. Widths, fields and encodings named here are the
localparams of ``rtl/include``.

Every unit runs on ``clk`` with the synchronized active-low reset. A record
moves through the units in ingress order and is never reordered. Beats travel
as 32 lanes of 9 bits, lane ``i`` in bits ``9*i+8:9*i``, with the byte in the
low 8 bits and its odd parity bit on top (the parity bit is the inverse of the
XOR of the byte, so an all-zero byte has parity 1).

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
``ing_beat_eop``. ``ing_beat_num`` counts beats from 0. A beat with
``ing_beat_eop`` ends a good record, and ``ing_rec_seq`` then holds the
record's sequence number (good records counted from reset, wrapping).
``ing_rec_abort`` is a single-cycle pulse with ``ing_beat_valid`` low. It
discards every beat of the current record that was presented so far and may
come after any beat of the record, or with no beat of it presented. No beat of
an aborted record follows its abort. ``ing_rec_in`` pulses once per record
that ends at ingress, good or malformed, and ``ing_rec_malformed`` pulses with
it for a malformed one.

Every consumer of the beat stream (``mdk_rbuf``, ``mdk_prs``) handles one beat
per cycle with no dead cycle between records, and releases the results of a
record a fixed number of cycles after its eop beat, without waiting for a
later beat.

Records in flight
-----------------

At most ``MDK_INFLIGHT`` (16) good records are stored in ``mdk_rbuf`` and not
yet started on the read pass. ``mdk_rbuf`` stops accepting the first beat of
a record while that many are stored. Every per-record result FIFO in front of
``mdk_act`` therefore holds 16 entries and cannot overflow, which its checker
asserts.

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

``mdk_prs`` registers the read-pass beats and adds a tag and a base position
per lane (``prs_rp_tag``, ``prs_rp_pos``, encodings ``MDK_TAG_*``). The
position is the base index within the lane's segment. At a fixed latency after
the eop beat it presents ``prs_st_*`` once: for each template read the quality
sum and no-call count over its first ``min(K, length)`` bases, where ``K`` is
``act_prs_k``, and the UMI bytes with their parity in segment order, packed
from UMI byte 0, with unused bytes zero (parity 1). ``act_prs_k`` changes
with ``act_rd_start`` and is sampled by ``mdk_prs`` with the record's first
read-pass beat. ``act_rd_start`` pulses are at least the previous record's
length in beats apart. For a start in cycle ``s``, the record's rows are read
in cycles ``s+1`` to ``s+B`` and ``rbuf_rd_*`` is valid in cycles ``s+2`` to
``s+B+1``.

Fixed latencies of ``mdk_prs``: ``prs_adp_*`` one cycle after the ingress
beat, ``prs_idx_*`` two cycles after the ingress eop, ``prs_rp_*`` one cycle
after ``rbuf_rd_*``, and ``prs_st_*`` two cycles after ``prs_rp_eop``.
``mdk_adp`` presents ``adp_res_*`` five cycles after ``prs_adp_eop``,
``mdk_bcm`` presents ``bcm_res_*`` six cycles after ``prs_idx_valid`` and
``mdk_pair`` presents ``pair_res_*`` seven cycles after ``bcm_res_valid``.

``s_axis_tready`` is registered. It rises 31 cycles after the run bit is set,
so that the parser's decode of the read structure has settled, and it stays
high to the end of a record once the record has started.

Index halves and decisions
--------------------------

At a fixed latency after each good eop, ``mdk_prs`` presents
``prs_idx_*`` once. ``prs_idx_half`` holds four 12-bit keys in the order of
``MDK_TBL_BC1A`` to ``MDK_TBL_BC2B``, each the half's bases at 2 bits,
first base in the low bits, zero above the half's length. ``prs_idx_half_nc``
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

``mdk_adp`` takes the template beats that ``mdk_prs`` presents on
``prs_adp_*`` (the ingress beats delayed, with ``prs_adp_pos0`` giving, for
each template read, the signed base index of lane 0 within that read) and
presents ``adp_res_*`` once per good record at a fixed latency after its eop.
``adp_res_len`` is each template read's length after trimming (its full
length when no adapter matched) and ``adp_res_trimmed`` marks the trimmed
ones. ``prs_adp_abort`` discards the record in progress.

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

RAM wrappers
------------

``mdk_ram_sp`` and ``mdk_ram_1r1w`` place a RAM on the platform's macros in
rows of the macro depth and columns of the macro width. Unused columns are
written as zero. The row of the last read is kept one-hot in a register, and
the read data is the and-or of every row's output with it, so no decoder sits
in the data path. The macros hold their outputs while they are not enabled,
so read data holds until the next read. Without ``MDK_SYNTH_MACROS`` the
wrappers are behavioral models with random initial contents and the test
hooks ``flip_bit``, ``poke`` and ``peek``.

Write buffer and commit
-----------------------

``mdk_act`` writes output rows into the write buffer inside ``mdk_axw``
through ``act_wb_*``, a plain RAM write port. ``mdk_act`` owns the write
pointer and ``mdk_axw`` returns its read pointer on ``axw_wb_rptr`` (one wrap
bit above the row index), advanced as rows are sent on W or released. A
record's rows are contiguous modulo 64, body rows first and the header row,
at the record's first row, written after them. After the header row is
written, ``mdk_act`` presents the commit request on ``act_cmt_*`` with a
valid/ready handshake. ``act_cmt_row`` is the first row, ``act_cmt_beats``
the output length in beats and ``act_cmt_outcome`` the outcome byte of the
header.

``mdk_ctx`` starts at most one commit every 4 cycles and shares the schedule
with ``mdk_cnt`` through ``ctx_cnt_*`` and ``cnt_ctx_*``. For every record,
dropped ones included, it sends one command on ``ctx_cmd_*`` in commit order:
``MDK_CMD_WRITE`` with the host address, or ``MDK_CMD_RELEASE`` for a record
that is not written. A chunk close sends ``MDK_CMD_CPL`` after the chunk's
last write. ``ctx_cmd_ctx`` and ``ctx_cmd_outcome`` are the final context and
outcome byte, which ``mdk_axw`` merges into header bytes 12 to 14 (with fresh
parity) as the header row leaves the write buffer, because commit can still
move a record to quarantine.

Manager and rings
-----------------

``mdk_axw`` splits a write at a 4 KiB boundary into two bursts, places every
burst and every completion in the burst tracker in command order and presents
a completion on ``axw_cpl_*`` when every entry before it has its response.
``mdk_rng`` formats ring entries, writes them through ``rng_wr_*`` (two
entries may share one beat when the ring base is 32-byte aligned, with
``rng_wr_strb`` marking the written halves) and advances a producer index when
``axw_rwr_done`` reports that entry's response. It keeps up to 8 completions
and 4 events until their writes have their responses, because a write that
gets SLVERR is written again. A completion is kept without the bits that no
chunk can set (context bits 15:13, address bits 11:0 and flag bits 7:4), and
they are written as zero. Ring writes take no tracker
entry. They hold only an outstanding-burst slot, which their own response
frees, so a completion waits only for the record bursts before it. Of the 256
outstanding-burst slots, 4 are reserved for completion-ring writes: record
bursts and event-ring writes are issued only while fewer than 252 bursts are
outstanding. A full completion ring therefore cannot block event writes, and
event writes cannot take the slots that an acknowledged completion needs.
A write error is posted as an event when its burst retires, and the first
completion of the same context queued behind the failed burst carries the
write error flag (an 8-entry table of failed contexts, flagging
conservatively when it overflows). Free-ring reads from ``mdk_ctx`` go through ``ctx_rd_*`` and
come back on ``axw_rdat_*``.

Status and errors
-----------------

Each unit reports ``*_idle`` when it holds no record. ``mdk_csr`` combines
them into the idle status, and adds ``axw_idle``, ``rng_idle`` and
``ctx_quiet`` for the quiescent status. Units that own RAMs clear them after
reset and report ``*_sweep_done``. Parity and protocol errors are reported
on ``*_err_*`` as single-cycle pulses with a source, an index (bucket, row or
context) and the record's sequence number, and ``mdk_csr`` logs them.

The error log stages a unit's report in a slot of that unit's own and moves
one staged report a cycle into its 16-entry FIFO. A staged report counts
against the FIFO's room, so a report is refused only when the FIFO and the
slots together hold 16 or when its unit's slot is still taken. When a report
is staged, its slot is given the number of cycles until its turn: the
reports already staged, less the one that leaves in that cycle, and the
reports of lower-numbered units in the same cycle. Every slot counts down and
the one at zero drains, which keeps arrival order without comparing ages.

Cell budgets
------------

The full build must fit 120,000 standard cells outside macros, counted flat
by ``make synth``. Each unit has a budget below. ``make synth-units``
synthesizes each unit of the full build on its own, with the same flow
settings, and prints its cells and flops against the budget. A unit
synthesized alone keeps the logic that constants at its ports would remove in
the flat run, so the sum is a little above the flat count. The budgets leave
7,000 cells for the top-level glue and margin.

========= ======
unit      budget
========= ======
mdk_ing   2,000
mdk_rbuf  3,000
mdk_prs   12,000
mdk_adp   12,000
mdk_bcm   9,000
mdk_pair  5,000
mdk_act   20,000
mdk_ctx   8,000
mdk_cnt   16,000
mdk_axw   10,000
mdk_rng   6,000
mdk_csr   10,000
========= ======

The budgets of ``mdk_bcm``, ``mdk_pair``, ``mdk_ctx``, ``mdk_cnt`` and
``mdk_axw`` include their patrol scrub, and that of ``mdk_cnt`` the
space-saving table.
