Verification
============

The block is verified against one transaction-level reference model, which
was written from the interface specification alone. The top-level testbench
plays the model's stimulus into ``mdk_top``, acts as host memory and host
driver, and compares host memory, both rings and every counter with the
model's expectations. Every unit also has a testbench of its own, some shared
by two units, with expected values from models written in Python or in the
bench from the specification. Every test runs under Verilator with assertions
on, from random initial state (``--x-initial unique``,
``+verilator+rand+reset+2``) and on fixed seeds.

Reference model
---------------

``dv/model`` is Python with NumPy. From a seed and a test kind,
``mdk_gen.py`` builds a run configuration, barcode sets and the pair table as
raw buckets (placed by cuckoo relocation, and rejected when they cannot be
placed), the stimulus records, and the expected results. The model covers the
barcode lookup, the pair table, profile tests, adapter trimming, the rewrite,
counters with half-range posts, the space-saving table, chunk packing per
context, completions and the global counters. It has no notion of cycles, so
every expectation is independent of timing. ``make test-model`` runs its
self-tests and generates every kind once.

A test folder holds these files.

================ ============================================================
file             contents
================ ============================================================
run.txt          bench knobs: latencies, ready and gap percentages, consumer
                 delay, watchdog, ring bases and sizes, injected errors
csr.txt          register script: ``W`` write, ``E`` write refused with
                 SLVERR, ``R`` read and compare, ``X`` read refused with
                 SLVERR, ``P`` poll under a mask
free.txt         free-ring entries in ring order
stim.txt         stream beats: last, keep, data
expect_mem.txt   every 32-byte word that records write to host memory
expect_cpl.txt   completion entries in ring order
expect_evt.txt   event entries in ring order
expect_cnt.txt   residual counter rows and the global counters
expect_misc.txt  ring indices, the chunks left open and the error log
expect_space.txt every state of every space-saving entry, in update order,
                 per clear
restructure.txt  beat counts at which the read structure changes, each with
                 its register script
================ ============================================================

Three kinds add files of their own: ``write_errors.txt`` (the addresses of
the record bursts that get SLVERR), ``ring_setup.txt`` (the register script
of the ring set-ups), ``free_setup.txt`` (the entries of a new free ring by
slot) and ``expect_drain_posts.txt`` (the sample posts of a drain, and the
undetermined posts and row left for every point at which the drain can read
that row).

The model keeps the whole history of the space-saving table, because a window
read may come between any two updates. A read under traffic passes when it
shows one of its entry's states, no older than the state of the previous read
of that entry.

Any decimal knob of ``run.txt`` can be overridden by a plusarg of the same
name, which the stress runs use.

Top-level testbench
-------------------

``dv/tb`` holds a module-based SystemVerilog testbench.

==================== ========================================================
part                 function
==================== ========================================================
``mdk_tb_stream``    plays ``stim.txt`` with random gaps and holds each beat
                     until it is accepted
``mdk_tb_host``      sparse host memory behind an AXI4 subordinate with random
                     ready, in-order write responses and read data after a
                     latency drawn per burst from the run's range, injected
                     SLVERR, and a host driver that consumes ring entries by
                     their phase bits
``mdk_tb_regs``      AXI4-Lite manager that serves its callers in the order
                     they ask, and the ``csr.txt`` player
``tb_top``           clock, reset, watchdog, throughput counters and the
                     test sequence
``mdk_tb_files``     readers of the test folder's files
``mdk_tb_compare``   the final comparison of memory, rings, registers and
                     counters with the model
``mdk_tb_directed``  free-ring read errors, tracker scrub upsets and the
                     meeting of a record with a context scrub finding
``mdk_tb_campaign``  scrub pauses and the upset campaign
``mdk_tb_space``     table window reads of the space-saving table, under
                     traffic and in full, and the clear command
``mdk_tb_drain``     drain commands under traffic and their conservation check
``mdk_tb_protocol``  resumes after completion-ring write errors and the
                     tracker reserve check
==================== ========================================================

``mdk_tb_stream``, ``mdk_tb_host`` and ``mdk_tb_regs`` are modules, and the
other ``mdk_tb_*`` parts are task files included in ``tb_top``.

Every process that draws random stimulus (the stream's gaps, the host's ready
and latency draws and the watch of the space-saving table) owns a stream of
the class ``mdk_tb_random`` in ``mdk_tb_random.svh``. A stream is seeded from
the run's ``+verilator+seed`` and its own name, so the stimulus of a run does
not depend on the order in which the simulator runs its processes. That order
can change with coverage instrumentation. The unit benches draw from streams
of the same class. A harness that is instantiated more than once names its
stream after its instance path, so each instance has a stream of its own.

The host model fails a test on a record write outside the expected words or
the ring areas, on a word written twice, and on a completion written while a
write of its chunk still waits for its response. It also fails a ring write
that is not one 32-byte beat at an aligned address, a ring beat that strobes
bytes outside the rings' slots, and a beat that writes two slots of a ring
whose base is not 32-byte aligned. Counter rows have no register window, so
the bench reads them through backdoor tasks in ``mdk_tb_backdoor.svh``, which
also hold the fault-injection tasks.

The identification register is read in the first cycle after every reset
and compared with ``id_value`` of ``run.txt``, which the generator takes from
the model's register map. A wrong constant in the register include therefore
fails every run.

Where a folder lists the error log, the entries read at the end must be the
listed reports in order, with some of them possibly left out by the log's
depth limit, and the entries plus the overflow count must equal the number
of reports listed. Reports whose order depends on timing carry a group
number in ``expect_misc.txt``, and the reports of one group may arrive in
any order among themselves. Entries that a run takes from the log while it
runs are compared together with those left at the end.

Checkers
--------

Bound checkers in ``dv/sva`` cover the three ports (AXI4-Stream handshake and
reset, AXI4 manager rules including bursts that cross 4 KiB, W beat counts and
the W user parity, at most 256 bursts outstanding, and AXI4-Lite handshakes),
and every unit's handshakes, FIFOs and invariants.

Tests
-----

``make test-top`` runs each kind on the fixed seeds listed in ``TOP_RUNS``
and ``THROUGHPUT_RUNS`` of ``mk/top.mk``, and a stress rerun of the folders in
``STRESS_RUNS`` under heavy backpressure (ready 25 percent, stream gaps 30 percent, write
latency 100 to 768 cycles, slow ring consumption). Unless the table says
otherwise, a run compares host memory, both rings in order, the ring indices,
the global counters, the interrupt causes and every counter row with the
model, and the checkers and the host model watch the ports throughout.

The fault kinds, ``flush`` and ``space_saving`` stream part of their records,
wait until every record has committed and the writes have settled, apply a
backdoor upset or a command, and stream the rest, so that the model knows
which record meets it.

==================== =========================================================
kind                 stimulus and checks
==================== =========================================================
smoke                a few records with exact barcodes, register access checks
match                distance-one reads, no-calls, ambiguity, unknown pairs,
                     barcode sets closer than distance three
actions              profiles and fail actions, cut and mask, adapters
                     starting in the last bases of a beat and of the final
                     beat
chunks               16 and 64 KiB chunks, records across 4 KiB, back-to-back
                     records to one sample while its chunk closes, exactly
                     full chunks. The run fails unless some burst goes into a
                     context's next chunk while a burst into its closed chunk
                     still waits for its response
backpressure         random ready, latencies up to 768 cycles, stream gaps
malformed            bad magic, base count and keep, early and late tlast,
                     mixed with good records
freering             a short free ring refilled late, so commit stalls, and
                     misaligned entries
rings                small completion and event rings consumed slowly,
                     counters crossing half range
ring_offset          as ``rings``, with both ring bases 16 bytes past a
                     32-byte boundary, so the first and last slots of each
                     ring share a 32-byte word with memory that the ring does
                     not own
reset                reset in mid-traffic with bursts outstanding, a register
                     access in the first cycle after it, and a second checked
                     traffic phase
space_saving         a skewed stream of undetermined records over more than 64
                     keys (routes 1 to 3, some dropped by the undetermined
                     profile) mixed with sample records, some of them sent to
                     undetermined with route 4. Back-to-back 4-beat records
                     that both miss a full table, and a miss followed by a hit
                     on its new key. Window reads under traffic, the whole
                     table compared before the clear command and at the end,
                     an empty table after the clear, and a refused write and
                     read of table 5
drain                two drain commands while records flow, with a 2-entry
                     event ring that the host empties only every 2,000 cycles,
                     so the drains wait on a full ring. No context reaches
                     half range, so every event comes from a drain. Each drain
                     fails unless the commit count (``DELIVERED``, ``DROPPED``
                     and ``QUARANTINED``) has grown since the command at a
                     read that a busy ``STATUS`` read follows
flush                chunk size refused while chunks are open, a chunk flush
                     with the free ring still ahead, its completions compared
                     in the specified order, and a second phase at the new
                     chunk size
prefetch_upset       an upset in a prefetch row before a record needs it. The
                     row is discarded and reported, and the next chunk is used
context_upset        an upset in the context entry of a sample with an open
                     chunk. The next record is quarantined and the chunk
                     closed as corrupt
counter_upset        an upset in a counter row. The record is quarantined and
                     the row posted as suspect
counter_pair         eight sample records each meet an upset in their own
                     counter row and one in the quarantine row, which the
                     bench inverts again after each record has cleared it.
                     Both rows must be posted as suspect and logged with the
                     record's sequence number, and the record counts in the
                     cleared quarantine row. Once per record, a window read of
                     a space-saving entry whose stored copy took an upset logs
                     the entry with sequence 0. The first read measures how
                     far its report trails the read and how far the record's
                     own row report trails its last beat, and the later reads
                     are aimed at the cycle after the own row report, moved by
                     0, -1, 1, -2 and so on. The run fails unless a window
                     report came between the two counter reports of one record
bucket_upset         an upset in one of two close barcodes. Every record that
                     reads the bucket is quarantined and the bucket stays as
                     stored
ring_full            a 2-entry completion ring left full while counter posts
                     keep the event ring busy. The run fails unless an
                     event-ring write goes out after the host has seen every
                     completion slot filled and not taken them for longer than
                     the slowest write response plus 64 cycles
tracker_full         write responses after 2,500 to 3,000 cycles with 4-beat
                     records in 16 KiB chunks, so record bursts hold all 252
                     shared slots. Eight samples in turn close their chunks
                     together. The first four completions fill a 4-entry ring
                     whose host waits 4,000 cycles, and the other four are
                     written after that in the reserved slots
tracker_limit        4-beat records offered in 25 percent of cycles and write
                     responses after 8,000 to 8,800 cycles, so record bursts
                     hold the 252 shared slots. Eight samples close their 16
                     KiB chunks together into an 8-entry completion ring at a
                     32-byte aligned base, and the host takes the entries only
                     60,000 cycles after the first. The next eight completions
                     then wait, and the host's consumer index releases them as
                     four writes while the shared slots are all taken. The
                     bench prints each completion-ring write with the bursts
                     outstanding
write_error          a write error response on a record burst, the stop, the
                     event and the resume
ring_retry           the third completion-ring write and its rewrite get
                     SLVERR while other chunks close, with a resume after each
                     stop. The host takes entries only after their responses
ring_taken           a completion-ring write gets SLVERR after the host has
                     taken its entry, so the host's consumer index leads
                     ``CPL_PROD`` of a 2-entry ring, then the resume
ring_load            1,024-byte records close a 4 KiB chunk every 4 records
                     and post yield events often, with responses after 1,800
                     to 2,000 cycles, so more completions and events wait for
                     ring write responses than the ring unit keeps
cpl_queue_fill       sixteen samples take 1,024-byte records in turn, so their
                     4 KiB chunks close within 16 records of each other. The
                     host holds every write response for 20,000 cycles from
                     the 200th record on, so closed chunks wait in the ring
                     unit's completion queue. Every completion is compared in
                     ring order, and the run fails unless the queue held its
                     16 entries
ring_store_pair      a 2-entry event ring that the host empties 3,000 cycles
                     after an entry lands, so events wait in the ring unit.
                     Bits 0 and 63 of the third event's row of the ring entry
                     store, which lie in different bytes, are inverted in the
                     cycle after the row is written. The event must carry the
                     entry parity flag and its phase, its other fields are not
                     compared, and one log entry (source 16, sequence 0) is
                     expected. The run fails unless the row was read after the
                     upsets and not written before
write_error_open     twelve 12-beat records to the undetermined context, ten
                     to a 4 KiB chunk, with write responses 2 to 4 cycles
                     after the last W beat. The fourth record's burst gets
                     SLVERR and retires long before the eleventh record closes
                     the chunk, and the chunk's completion must carry the
                     write error flag
parity_open          the stream of ``write_error_open`` with a write buffer
                     upset in place of the error response. The stream pauses
                     before the fourth record and sends it alone with W ready
                     held low, and once it has committed, a write buffer row
                     of it that W has not read takes a bit upset. The
                     completion must carry the data parity flag, and the log
                     entry (source 9) must name the upset row. Every assertion
                     rests while that one beat with bad parity is on W,
                     because the manager checker rejects it and Verilator's
                     ``$assertoff`` takes no scope
write_error_contexts twelve samples each get one failed burst in an open
                     chunk, chosen by address, and a thirteenth sample closes
                     a chunk after the failures and before any of theirs. The
                     last four failures find the 8 failed-context slots taken,
                     so that completion and every later one carry the write
                     error flag. A chunk flush with the prefetch full then
                     closes the 13 open chunks, and its first returned chunk
                     still carries the flag and ends the overflow. The
                     thirteenth sample's next chunk closes clean. The bench
                     resumes delivery whenever it reads as stopped, from the
                     start of traffic, and fails unless every error response
                     was given and delivery stopped at least once
records_limit        2,058 records whose template adapter 0 cuts to nothing,
                     so each leaves its 32-byte header alone, go to the
                     undetermined context in 64 KiB chunks. Two chunks must
                     close at 1,023 records each, and the other 12 records
                     stay in an open chunk
ring_setup           1,024-byte records to the undetermined context, four to a
                     4 KiB chunk, with a yield post every 9 records. ``RUN``
                     is then cleared, the counters are drained, every chunk is
                     flushed and the host takes every entry. New rings,
                     cleared to zero, are set up by seed: every register of
                     both rings (1), one base register of each (2), every
                     register of the completion and free rings and the event
                     ring's size (3), the completion ring cut from 256 entries
                     to 4 while the host's consumer indices lag, and every
                     register of the event ring (4), and the free ring alone
                     (5). The indices of every ring are read before the
                     set-ups, and those of the ring set up after each of its
                     writes, and compared with the model. The host takes the
                     producer index it reads as its consumer index, takes
                     entries by their phase bit and fails on a slot taken as
                     new that the block has not written since it was cleared.
                     The rest of the records follow, and the rings are
                     compared with the model, whose phase starts at 1 again
                     with each set-up
drain_posts          300 samples count one record each, and a drain then runs
                     while 200 records that match no barcode go to the
                     undetermined context, whose yield reaches half range
                     every 9 records. The event ring has 32, 2 or 4 entries
                     (seeds 1 to 3), and seeds 2 and 3 spread the records over
                     the drain with a slow host. Every sample row must be
                     posted once, as the model gives it, before the one
                     drain-done event. The model gives the undetermined posts
                     and the row left for every point at which the drain can
                     read that row, and the half-range posts, the drain post
                     and the row left in the counter RAM must match one of
                     them. Every event must carry the phase bit that the model
                     gives its index, and ``EVT_PROD`` must count the events
                     of the chosen point
read_error           the host raises ``FREE_PROD`` one entry every 16 cycles
                     while reads take 1,000 to 1,400 cycles, and answers the
                     sixth read with SLVERR. The bench checks the stop, the
                     read-error cause and that the log entry (source 14) names
                     a slot of the failed read, then resumes. Chunks are used
                     in ring order as without the error
space_upset          a parity bit of one space-saving entry is flipped at a
                     pause. The window read then reports it (``TBL_STATUS``
                     and source 15 with sequence 0) and returns the entry's
                     data, and the first record that hits the entry logs it
                     again with its own sequence number
space_collide        6,000 back-to-back 128-byte undetermined records whose
                     keys all fold to one value of the 12-bit signature that
                     the table used to search by. Index read 1 is constant and
                     at distance three or more from its barcodes. Index read 2
                     changes a base of half A together with the base of half B
                     that moves the same folded bits, which gives 256 keys.
                     The first 64 fill the table, and a skewed draw over all
                     256 then gives both hits and replacements. Write
                     responses come after 200 to 768 cycles. Odd seeds use 4
                     KiB chunks, which the undetermined context closes every
                     32 records, and even seeds 64 KiB chunks. The run fails
                     when ingress acceptance falls below 95 percent, and the
                     whole table is compared with the model at the end
parity_malformed     one bit of an index byte of one malformed record and of a
                     template byte of another is inverted on the beat bus
                     behind ingress. Each is logged once (source 2 or 3, the
                     beat) with the sequence number of the next good record,
                     and nothing of either record is written. The ingress
                     checker skips its beat parity assertion for the upset
                     beat alone, and the stream pauses for one cycle after
                     that beat, because the released beat bus holds the forced
                     value until ingress loads the next beat
sweep_meet           the smoke folder, whose register script starts before the
                     sweeps end. ``TBL_CMD``, ``CTRL``, ``CMD`` and writes of
                     the idle and quiescent classes get SLVERR and change
                     nothing, the window staging registers and all reads are
                     accepted, and ``STATUS`` still reads 0 after them
idle_meet            the host holds the free ring back, so the first record of
                     a fifth sample waits for a chunk, and ``RUN`` is cleared.
                     A window write, a flush and writes of ``UNDET_PROFILE``,
                     ``CHUNK_SIZE`` and every ring's base and size are refused
                     and change nothing, between two ``STATUS`` reads that
                     show the block not idle. With the chunk given, the block
                     is idle with chunks open, the quiescent class is still
                     refused, the bucket reads as stored and a window write of
                     its own words is accepted. Then 32 window register writes
                     and commands, half of them idle and half with records
                     streaming, each follow a read command as closely as the
                     port allows, with a ``TBL_STATUS`` read presented once
                     the write is taken. Every write that this read shows to
                     have met the running read must get SLVERR and leave the
                     read's result. The run fails unless one did
run_stop             ``RUN`` is cleared three times while a 32-beat record is
                     part way through the stream port, and the write's
                     response must come before that record's tlast. The rest
                     of the record must be taken, and then no beat while the
                     stream offers one, until 500 cycles after the block is
                     idle. Seed 2 adds stream gaps and host backpressure
window_meet          800 back-to-back 4-beat records of one barcode pair, so
                     every lookup reads the same buckets, and a window read of
                     one of them every few cycles. Each read must return the
                     bucket as stored, at least half of the reads must span
                     the tlast of a record, and ingress acceptance must stay
                     at 99 percent or more
throughput12         20,000 records of 2x151 template and 2x10 index bases
                     over 4,096 samples, write responses after 200 to 768
                     cycles
throughput4          20,000 records of 128 bytes
throughput32         6,000 records of 1,024 bytes (32 beats), otherwise as
                     throughput12
throughput_mix       16 blocks of about 8,000 beats, each with its own record
                     size drawn from 4 to 32 beats, both ends included
==================== =========================================================

The read structure can only change while the block is idle, so
``throughput_mix`` changes it between blocks of records. The generator writes
``restructure.txt``, which lists the beat count at each change and its
register script, and the bench stops the stream there, runs the script
(``RUN`` cleared, idle polled, new segments, ``RUN`` set) and resumes. The
cycles of these pauses are left out of the acceptance figure.

The host numbers the bursts to the completion ring and answers the chosen
one with SLVERR, and then each rewrite to the same address until the write
has failed the given number of times. At each stop the bench checks the
write-error interrupt cause and ``WRITE_ERROR_ADDR`` against the failed
burst, waits 200 cycles and gives the resume command. The host also records
the most bursts outstanding at once and counts the completion-ring bursts
accepted while 252 or more were outstanding, and ``tracker_full`` fails
unless both reach the reserve. ``tracker_limit`` fails unless 256 bursts were
outstanding at once.

The drain kind cannot be compared with an event list, because the rows that a
drain posts depend on when it passes each row. The bench checks instead that
exactly one drain-done event follows each drain, that a drain posts only
non-zero rows and no context twice, that the posts plus the rows left in the
counter RAM (read through the backdoor) equal the model's totals for every
context and field, that these counts plus ``MALFORMED`` equal ``RECORDS_IN``,
and that ``EVT_PROD`` matches the entries seen. While a drain runs, no beat
may wait at the stream port as long as the host's consumer delay, because no
record of this kind needs an event-ring entry.

``make test-throughput`` prints ingress acceptance and W utilization of each
throughput kind and fails below its target: 97 percent for ``throughput12``
and ``throughput32``, and 95 percent for ``throughput4`` and
``throughput_mix``, whose blocks include 128-byte records.

Requests that meet
~~~~~~~~~~~~~~~~~~

The runs below drive the cases in which the specification states the outcome
of two requests on one resource. Where the last column says so, the run also
fails when the two requests did not meet.

===================================== ======================= ===============
requests                              runs                    meeting checked
===================================== ======================= ===============
table window write and a lookup       ``idle_meet``, and      yes
                                      ``smoke`` and
                                      ``actions`` with
                                      ``RUN`` set
table window read and a lookup        ``window_meet``         yes
                                      ``scrub_meet``          no
two records to one context while its  ``chunks``              yes
chunk closes
drain and a record update             ``drain``               yes
flush and a record                    ``idle_meet``           yes
host window read and the sweep        ``sweep_meet``          yes
full completion ring and event writes ``ring_full``           yes
``CHUNK_SIZE`` or ring geometry write ``idle_meet``           yes
and open chunks                       ``flush``               no
``RUN`` cleared in mid-record         ``run_stop``            yes
window register or command while the  ``idle_meet``           yes
window is busy
lookup or window read and the scrub   ``scrub_meet``          no
on one bucket
record and context scrub on one entry ``context_meet``        yes
space-saving update and a window read ``space_saving``        no
or clear
drain command while a drain runs      ``drain_meet``,         yes
                                      ``test-cnt``
counter scrub step and a row with a   ``scrub_write_meet``,   yes
record write pending                  ``test-cnt``
counter scrub finding and a record of ``scrub_find_meet``,    yes
its context                           ``test-cnt``
drain and the counter scrub           ``drain_scrub_meet``,   yes
                                      ``test-cnt``
space-saving clear and an update's    ``clear_search_meet``,  yes
search                                ``test-cnt``
flush command while a flush runs      ``flush_meet``,         yes
                                      ``test-ctx``
command word with flush and other     ``command_rules``,      yes
bits, drain and flush that meet,      ``test-csr``
``RUN`` set in a flush
table window busy at the write        ``test-csr``            yes
response
resume and a write error response     ``test-axw``            yes
``IRQ_STATUS`` write and a new cause  ``test-rng``            yes
register read and write at once       ``test-csr``            yes
window write and the scrub on one     ``test-bcm``,           yes
bucket                                ``test-pair``
context scrub step and a context row  ``test-ctx``            yes
with a record write pending
chunk flush and the context scrub     ``test-ctx``            yes
completion or event ring set-up and   ``test-rng``            yes
a counter event taken at its edge
ring set-up and a read of the ring's  ``test-csr``            no
indices
ring set-up and a free-ring event on  ``test-csr``            no
offer
===================================== ======================= ===============

The context bench times its meetings from the schedule's phase. A scrub step
takes its slot in phase 1, when a record started in the same slot is in stage
1 and a record started one slot earlier waits in stage 5 for its write-back.
The bench starts a record to the context at the scrub index and raises the
scrub tick so that the step comes in one of these two cycles, and it upsets
the stored entry after the record's read. The case fails unless, in that
cycle, the step is pending, the index names the record's context and the
record has not written the entry back. The step must not read the RAM, the
index must move on, and the write-back must replace the upset, so no finding
is logged. The next full pass must then find an upset of each entry.

Two cases make a chunk flush meet the context scrub. In the first, the flush
command arrives in the cycle in which a step checks a bad entry, so the
finding waits for its commit slot in the flush's first cycle, and the case
fails otherwise. The flush reads the entry itself, and the bench expects one
log entry (source 7, sequence 0) and the corrupt completion among the
flush's closes in context order. The specification does not say which entry
the scrub checks after such a flush. The scrub index is left at the bad
entry, which the flush has reinitialized, and the bench accepts that entry or
the next one. In the second case, scrub ticks arrive every 4 cycles
throughout a flush. The scrub index must not move and the scrub must not read
the RAM while the flush runs, and a step must be pending in its last cycle.
The bench then upsets the entry at the paused index, and the step after the
flush must find it. Only one step runs for all the ticks of the flush, which
the specification does not state either.

The counter unit's runs place each meeting in the cycle it targets and fail
when it does not happen there. In ``scrub_write_meet`` the step reaches a
row that the record in stage 1 has read, and then a row whose write the
record one slot ahead still owes, and the row is upset after the record's
read. The step reads the upset row and skips it, the record's write replaces
it, and neither that step nor the next pass reports it. In
``scrub_find_meet`` a record of the found row commits in the cycle after the
finding. It counts from the cleared row, is not quarantined, and its decision
waits while the suspect post waits for the event ring. In
``drain_scrub_meet`` the drain starts while a step that finds an upset is in
its stages. The step's finding is logged and posted once, the drain does not
post the cleared row, no step runs during the drain, and the scrub resumes
at the next row. In ``clear_search_meet`` the clear takes effect in the
update's search cycle and then in its check cycle, with a search key upset
that every other search logs. Neither search logs it, and the update is a
miss into entry 0 of the cleared table. ``quar_seq`` sends a window read's
report between the two reports of a record whose own row and the quarantine
row fail parity, and checks that both carry the record's sequence number.

Patrol scrub
------------

The scrub kinds pause the stream at a record boundary, apply one upset
through the backdoor and keep the stream paused until the scrub has passed
the entry, so the model places every scrub finding between two known
records. Each folder writes ``SCRUB_CTRL`` with ``INTERVAL`` 0, and
``make test-scrub`` runs them. The error log, events, completions and
counters are compared with the model as in the other kinds.

============== =================================== ==================================
kind           stimulus                            expected
============== =================================== ==================================
scrub_bucket   upset in a barcode bucket that no   one log entry (source 4, sequence
               record reads, then three bucket     0) over all three passes, and the
               passes                              window returns the stored word
                                                   with the parity error
scrub_pair     the same in the pair table          one log entry (source 5)
scrub_context  upset in the fill field of a        corrupt completion with the entry
               sample's context entry while its    as read, log entry (source 7), and
               chunk is open, then one context     the sample's next records open a
               pass                                new chunk and are not quarantined
scrub_counter  upset in a sample's counter row,    counters-suspect event with the
               then one counter pass               row as read, log entry (source
                                                   8), counting restarts from zero
scrub_prefetch upset in prefetch position 30 while log entry (source 11) from the
               the head is at 16, then two         scrub, and a second one with the
               prefetch passes                     free-chunk-corrupt event when the
                                                   row reaches the head
scrub_meet     upset in a bucket that records      the scrub's entry first, then one
               read, one bucket pass, then traffic entry per record that reads the
               with a window read of the bucket    bucket, each quarantined, and
               every 40 cycles                     every window read returns the
                                                   stored word with the parity error
scrub_rewrite  one bad bucket over three passes,   two log entries, one per upset
               a window write while idle, and a
               second upset of the same bucket
============== =================================== ==================================

Four more kinds check the scrub under traffic and run in ``make test-top``.
``scrub_interval`` is ``scrub_context`` with a different register script.
``SCRUB_CTRL`` is first written with ``INTERVAL`` 0xFFFF, read back eight
times, and then written with ``INTERVAL`` 0, so the running step count is
already past the new step length. The context pass must still end within the
folder's wait of 18,384 cycles, which holds only when the write restarts the
count. Until the stream starts, every context read is a scrub step, so the
bench also times the steps after each ``SCRUB_CTRL`` write. The first step
may come within two frames of the write or ``4 * (INTERVAL + 1)`` cycles
after it, and every later step must follow exactly that many cycles after
the one before. While ``INTERVAL`` is 0xFFFF only the step at the write may
come, and with ``INTERVAL`` 0 a step is due every 4 cycles. The block takes
its first step 2 cycles after the write.
``scrub_prefetch_traffic`` is ``scrub_prefetch`` with the stream
resumed as soon as the upset is in, so the prefetch pass runs under commit
traffic. The bench watches the error reports at the unit ports inside the
block and fails the run unless source 11 with the upset row arrives within
1,056 cycles (one prefetch pass and 32 cycles for the read, the check and the
report). Both are compared with the model like the other scrub kinds.

``scrub_tracker_traffic`` streams 480 records of 11 beats over 16 samples
with write responses after 1,300 to 1,500 cycles, so records commit at full
rate throughout. At three points of the stream the bench flips a bit of the
tracker entry written last and watches the manager's error reports. The
report (source 10 with that entry) must arrive within 1,056 cycles (one
tracker pass and 32 cycles), and the bench prints each wait and the longest.
The bit is then flipped back, so the burst retires clean and the model
expects one log entry per upset with sequence 0.

``context_meet`` makes a record and a context scrub finding meet on one
context. The stream pauses, and one record of another sample gives the
cycles from the stream's release to that record's context read. With the
stream paused every context read is a scrub step, so the bench knows when
the scrub will read the target entry. It upsets the entry and releases the
stream so that the target's next record reads its entry in the same cycle
as that scrub step, 4 cycles after it or 4 cycles before it (seeds 1, 2 and
3). Whether the record reads the bad entry first (the record is quarantined
and the corrupt completion carries its sequence number) or the finding takes
the commit slot first (sequence 0, and the record opens a new chunk) depends
on the cycle. The folder holds both outcomes, and the bench compares with the
one whose log entry it reads. The run fails unless the report comes within 16
cycles before and 64 cycles after the scrub step, so that the two requests
did meet.

Either order is allowed only within one frame. The bench takes the cycle of
the target record's commit handshake and adds the handshake-to-read delay of
the timing record, which gives the cycle of the record's context read. A
record that reads the entry 4 cycles or more before the scrub step must be
the one quarantined, and one that reads it 4 cycles or more after must see
the reinitialized entry, so the log sequence must then be 0.

Upset campaign
--------------

The campaign counts how many single-bit upsets in RAM and register file
contents the block flags under traffic. Each campaign folder holds 3,000
records in one of four read structures, with profiles that flag or send to
undetermined but never drop, no malformed record, write responses after 50
to 768 cycles and random ready. Dropped and malformed records are left out
because their record store and write buffer rows are never read out. The
folder lists 280 upsets drawn from its seed, each a stream beat between 5 and
98 percent of the stream, a target and two random numbers. When the stream
reaches the beat, the bench picks the target's entry and bit with those
numbers among the live rows of that cycle and flips the bit through the RAM
model's ``flip_bit`` hook at a falling clock edge. An upset whose target has
no live row is tried again at every edge, apart from the upsets after it.

Every instance of ``mdk_ram_sp``, ``mdk_ram_1r1w`` and ``mdk_ram_1r1w_mask``
in the full build is a target, and no other storage is. The instances are
under ``tb_top.u_dut``.

=============== ======================================= ========= ===== ========= ====== =======
target          instance                                live rows bits  stored    share  sources
                                                                        bits
=============== ======================================= ========= ===== ========= ====== =======
barcode         ``u_bcm.gen_table[0..3].u_table.u_ram`` every     124   507,904   20.4 % 4
                                                        bucket
pair            ``u_pair.u_ram``                        every     238   243,712   11.3 % 5
                                                        bucket
context         ``u_ctx.u_entries``                     0 to      68    278,528   12.5 % 7
                                                        4,095
counter         ``u_cnt.u_rows``                        0 to      77    315,392   13.8 % 8
                                                        4,095
store           ``u_rbuf.u_store``                      (a)       288   73,728    5.5 %  1
wbuf            ``u_axw.u_wr.u_wb_ram``                 (a)       288   36,864    4.3 %  9, 6
prefetch        ``u_ctx.u_prefetch.gen_bank[0..3]``     (b)       41    16,384    3.6 %  11
                ``.u_bank``
tracker         ``u_axw.u_trk.u_trk_ram``               (c)       126   32,256    4.1 %  10
ringstore       ``u_rng.u_store``                       (d)       126   4,032     3.1 %  16
keyqueue        ``u_act.u_queue.u_key_ram``             (d)       54    3,456     3.1 %  17
writequeue      ``u_axw.u_wr.u_wq_ram``                 (d)       36    288       3.0 %  18
respflags       ``u_axw.u_trk.u_resp_flags``            (d)       18    288       3.0 %  19
                ``.u_flag_ram``
parityflags     ``u_axw.u_trk.u_parity_flags``          (d)       18    288       3.0 %  19
                ``.u_flag_ram``
ringqueue       ``u_axw.u_trk.u_ring_ram``              (d)       17    272       3.0 %  20
spacesaving     ``u_cnt.u_ss.u_copy``                   (e)       90    5,760     3.2 %  15
prefetchmarks   ``u_ctx.u_prefetch.u_marks.u_marks``    (b)       2     512       3.0 %  11
=============== ======================================= ========= ===== ========= ====== =======

Every target takes 3 percent of the upsets, and the remaining 52 percent are
divided in proportion to stored bits, which are instances times rows times
row width as built. A share in proportion to bits alone would leave the eight
small register files with about one upset in a hundred between them. The
model writes each target's instances, rows and width into the folder's
``campaign.txt``, and the bench stops on a folder whose target names or
geometry differ from the ``DEPTH`` and ``WIDTH`` of the instances. A row
width changed in the RTL must therefore be changed in ``CAMPAIGN_TARGETS``
of ``dv/model/mdk_integrity.py`` as well.

The bits column gives the bits that an upset can hit. Prefetch rows use bits
7 to 47, which hold the chunk address and its parity, because a good entry
leaves the other bits unread and the campaign's free ring holds no bad entry.
A mark upset flips either the mark of a live FIFO position or its parity bit.
The mark of position ``p`` is in row ``(p + b) / 8`` and column
``(p + b) mod 8`` of the mark register file, and its parity bit 8 columns
higher, where ``b`` is bits 4:3 of the free ring base. The mark model holds
the 16 written columns only, so columns 45:16 of the macro are no target. The
barcode and prefetch targets pick one of their four instances with the
entry.

The search copy of the space-saving table (key, count and valid pair of each
entry) is held in flops, so it is no target. The unit bench of ``mdk_cnt``
(``make test-cnt``) upsets those flops, and the campaign upsets only the
stored copy in ``u_copy``.

The bench follows the RAM ports to know which rows are live.

a. A record store or write buffer row lives from a write until the next read
   of it.
b. A prefetch position lives while it holds a chunk, except the 2 oldest. The
   FIFO is also read by the scrub, so only a read of the oldest entry ends a
   life, and a position also ends when its chunk, or a younger one, appears
   on AW. The bank row and the mark of a position share its life, and a
   position takes one upset in either.
c. A tracker entry lives while it holds an outstanding burst or a completion,
   except the oldest. Only a read of the oldest entry ends a life, and the
   list is cut to the host's unanswered bursts plus 4, so that an entry that
   retires without a read drops out.
d. A register file row lives from a write until the next read of it. A row
   that is written and read on the same edge does not live, because the
   writer takes that entry from its bypass copy and the register file does
   not return it. Rows that are read in every cycle (the head of the write
   queue, the ring write queue and the flag stores) therefore live only until
   they reach the head. A flag store uses only the slot that its reader steps
   onto, and takes that slot from the stage while the writer fills the group.
   A flag store upset therefore counts as read only when a step takes a slot
   of its byte from the register file, out of data read after the upset went
   in (parity bit n belongs to byte n).
e. A space-saving row lives while the flops of its entry hold valid, because
   every update of that entry and every window read checks the row.

An entry that holds an upset that has not been logged or rewritten is not
chosen again, because a second upset in the same byte would cancel the first.
A bucket is never rewritten under traffic, so it takes at most one upset per
run. An upset whose row is written again before any read of it, or whose
space-saving entry is cleared first, was never read, so no check could see
it and no byte of it left the block. Such an upset is printed as lost, with
its location and the cycle of the write, and is left out of both the flagged
and the placed count.

An upset counts as flagged when the error log holds an entry with one of its
target's sources and its index, read after the injection and before the
chunk flush at the end, or when a record that met the upset after it went in
was quarantined (the record whose beat the record store row holds, a record
whose lookup reads the bucket, or a record of the context). The index is the
table in bits 11:10 and the bucket for the barcode tables, the FIFO position
for the prefetch banks and marks, and the row or entry for every other
target. Reports read after the flush began do not count, because the flush
reads every context entry and prefetch row, and the scrub has to find every
upset that no record meets. The register driver pops the log throughout the
run and reads the status register only every 64 cycles while it waits, so
that the log does not overflow behind a tight poll. Every placed upset is
printed with its target, instance or table, row, bit and cycle. A miss is
printed again with whether its unit raised a matching report at the unit's
error log port (so that the log lost it) and whether a burst whose write
queue entry failed read its write buffer row.

Beyond the log entry, the bench checks these outcomes of the specification.

=============== ================================== ===================================
target          outcome                            check
=============== ================================== ===================================
every target    the error log interrupt cause is   whenever the log reader finds
                set while the log holds an entry   entries, ``IRQ_STATUS`` bit 2 and
                                                   ``irq`` must be set (every cause
                                                   is enabled)
ringstore       the failed byte is restored, and   no completion may carry flag 4 and
                the entry is written correct with  no event bit 24, and every ring
                completion flag 4 or event word 0  entry must match the accepted
                bit 24 clear                       entry in the ring checker
keyqueue        the record is quarantined and      a source 17 report with a nonzero
                takes no space-saving update       sequence must name a record that
                                                   landed quarantined
writequeue      the burst writes no changed byte   every record must land as the
                and its chunk's completion         model wrote it or in a flagged
                carries the data parity flag       chunk (below)
respflags,      the chunk's completion carries     as for the write queue
parityflags     error flags conservatively
prefetch,       the row is dropped at the head     free chunk corrupt events must not
prefetchmarks   and posted as a corrupt free chunk outnumber the upsets placed in
                                                   both targets
ringqueue       logged only                        none beyond the log
spacesaving     logged with the entry              none beyond the log
=============== ================================== ===================================

The space-saving update that a quarantined record must not make is not
checked, because quarantine depends on timing and the model's table assumes
none. The exact AW and W traffic of a burst whose write queue entry failed is
left to the design. A ring entry with flag 4 or bit 24 set cannot be
trusted, so it excuses no record.

``SCRUB_CTRL`` is written with ``INTERVAL`` 0. After the last beat the run
bit is cleared, and the bench waits 36,768 cycles, two context passes and
4,000 cycles more, so that the scrub reaches every upset. The scrub is then
stopped and the log read empty. The space-saving table has no scrub, so the
bench reads all 64 entries through the table window, and a window read logs
a parity error (source 15) like an update does. The log is read empty again,
and a chunk flush gives every chunk a completion.

Because quarantine depends on timing, host memory is compared per record.
Each record is found by its read identifier and must hold the model's
bytes, carry outcome bit 7, or lie in a chunk whose completion carries the
corrupt, write error or data parity flag or that a write error event names.
A write error event without bit 16 counts too, because a response flag
upset makes a burst act as a write error. A record in a chunk without a completion also passes
when its context has a corrupt completion, because the entry as read can name
another address. A quarantined header whose read identifier took an upset
can carry the identifier of another record, so it is set aside as a flagged
copy when that record is found elsewhere. A header found with one read
identifier bit changed stands for the missing record and must carry a flag as
above. A record that is not found passes only when there are at least as many
such copies as missing records, or some flagged chunk holds words that no
found record covers. A run fails on any other record, and on ``RECORDS_IN``
not matching the model or not equal to the sum of the outcome counters.

Some checkers fail by design when an upset leaves the block. The W parity
assertion of the manager checker (``a_w_parity``) fails whenever a write
buffer row carries an upset, because the block sends the stored parity on.
The order checker's ``a_w_data`` fails on every beat of a burst whose write
queue entry failed, because the beat leaves with every strobe low. The bench
counts such beats, and a run must fail ``a_w_data`` exactly that many times.
Campaign runs therefore continue past failed assertions, and the make target
fails a run on any failed assertion other than these two. The ring checker's
``a_cpl_order`` and ``a_evt_order`` are not excepted, so every ring store
upset must leave its entry restored.

``campaign_replay`` (seed 3, in ``make test-scrub``) is the folder of seed 3 of
the first campaign plan (eight targets, 252 upsets) cut after its first 27
upsets, and runs like a campaign folder. Its
23rd upset changes a data byte of record 385 in the write buffer, and its
27th flips address bit 36 in the tracker entry of that record's burst. The
run passes only if the burst's data parity event still names the record's
chunk. Its upsets are drawn with the eight shares of that plan and zero for
the later targets, which leaves the drawn beats, targets and numbers as the
first plan wrote them.

``make test-campaign`` runs 8 folders (seeds 1 to 8), prints every miss and
every lost upset, the flagged count per target and the total, and fails when
fewer than 2,000 upsets were placed or fewer than 99.5 percent of them were
flagged. An upset whose target has no live row for 5,000 cycles is not placed
and is left out of the count, so the folders plan 2,240 upsets.

Campaign results
~~~~~~~~~~~~~~~~

These runs were made by ``make test-campaign`` and
``make build/top/logs/campaign_replay-3.log`` within a ``.ci/run`` of this
tree. Upsets lost to a rewrite before any read are left out of the counts.

=================== ========================================================
run                 result
=================== ========================================================
campaign-1          265 of 267 flagged, 3 not placed, 10 lost
campaign-2          267 of 268 flagged, 12 lost
campaign-3          271 of 271 flagged, 9 lost
campaign-4          276 of 276 flagged, 4 lost
campaign-5          273 of 274 flagged, 3 not placed, 3 lost
campaign-6          268 of 269 flagged, 11 lost
campaign-7          273 of 273 flagged, 7 lost
campaign-8          276 of 276 flagged, 1 not placed, 3 lost
all eight           2,169 of 2,174 flagged (99.77 %), every run passes
campaign_replay-3   27 of 27 flagged, passes
=================== ========================================================

Of the 59 lost upsets, 30 are response flag store upsets whose byte no step
took from the register file before the row was written again, mostly
because the reader took that group from the stage while the writer was
still filling it. Between 0 and 3 reports per run
were lost to log overflow. Every run compared all 3,000 records, passed its
ring, prefetch, key queue and interrupt checks, and found no changed record
without a flag. All 66 ring store upsets were logged and restored, so no
ring entry carried the entry parity flag and the ring checker matched every
entry.

=============== ======= =========
target          placed  flagged
=============== ======= =========
barcode         433     433
pair            265     265
context         270     270
counter         314     314
store           123     123
wbuf            106     102
prefetch        82      82
tracker         93      93
ringstore       66      66
keyqueue        76      76
writequeue      62      62
respflags       24      23
parityflags     66      66
ringqueue       63      63
spacesaving     62      62
prefetchmarks   69      69
=============== ======= =========

An earlier draw of the same folders, made before the manager queue rows
took their third copy and before the ring entry store rows took their check
byte, met one case that needs two upsets. A write buffer upset changed a
data byte of a record, and the block logged it and posted the burst's data
parity event, which was the only flag of the chunk because the chunk's
completion came after the failed burst. A second upset hit that event's row
in the ring entry store about 800 cycles later, so the event left with its
entry parity flag and a changed address, and no trusted flag named the
chunk. The check byte now restores such a row, and the event leaves
correct. Only a third upset, in another byte of the same row before it is
read, would leave the chunk without a trusted flag. The ``ring_store_pair``
run checks that two failed bytes in one row send the entry with its entry
parity flag.

The write buffer rows hold 32 lanes of 9 bits, lane ``k`` in bits ``9k + 8``
to ``9k`` with the data byte in the low 8 bits and its odd parity in the top
bit. No unit raised a report for any of the five misses.

========== ========= ====================================================
run        row, bit  diagnosis
========== ========= ====================================================
campaign-1 80, 134   Parity bit of lane 14 of a write buffer row, which
                     holds the outcome byte in a header row.
campaign-1 112, 120  Bit 3 of lane 13 of a write buffer row, which holds
                     context bits 15:8 in a header row.
campaign-2 66, 114   Bit 6 of lane 12 of a write buffer row, which holds
                     context bits 7:0 in a header row. The burst that read
                     it went out with every strobe low, because its write
                     queue entry failed.
campaign-5 16, 119   Bit 2 of lane 13 of a write buffer row, which holds
                     context bits 15:8 in a header row.
campaign-6 13, 4     A response flag store row that the reader did not
                     reach again before the run ended, so no step used the
                     bit and the row was never written again.
========== ========= ====================================================

In a record's first beat the read stage replaces lanes 12 to 14 with the
final context and outcome and fresh parity, and it does not check the stored
lanes, because they are never sent. No W parity failure followed these
reads and no unit reported them, which leaves the header row as the only
reading. These bits never leave the block, so no changed byte can result.
The five misses stay in the count, because the bench draws bits from the
whole row and a run ends where it ends.

Unit testbenches
----------------

============== ===============================================================
target         unit and reference
============== ===============================================================
test-lib       RAM wrappers against a bench model, behavioral and tiled, and
               the FIFO
test-ing       mdk_ing and mdk_rbuf
test-prs       mdk_prs
test-adp       mdk_adp against a plain model of the trim rule
test-bcm       mdk_bcm against a Python model that compares each read with
               the whole barcode set
test-pair      mdk_pair against a Python model of the placed pairs
test-act       mdk_act against a NumPy model of the rewrite, with key
               queue rows upset in the macro model
test-ctx       mdk_ctx and mdk_cnt against a bench model of chunk packing
               and counters
test-cnt       mdk_cnt's space-saving table and counter scrub against a
               bench model of the table, with flop and register file upsets
test-axw       mdk_axw and its bench's host memory model
test-rng       mdk_rng with the manager, and alone (``tb_rng``) with one
               or two bits of stored entries upset in the macro model,
               each restored entry, flag and error log report checked
test-csr       mdk_csr against a bench model of the register table, its
               access rules and the error log
============== ===============================================================

The context bench fills the free-chunk prefetch's descriptor FIFO on
purpose. It holds back the free-ring read responses while the host adds one
ring entry every 8 cycles, so every read is for one entry. The case fails
unless 16 reads wait when the FIFO turns full and no further read is issued
in the next 200 cycles while entries wait in the ring. The responses are
then released, records take chunks and a flush returns the rest. Every chunk
must come out in ring order as the model expects, and the chunks taken and
returned must add up to the ring entries read.

The manager bench places upsets through the RAM models' ``flip_bit`` hook
and keeps its own expectation of each outcome. ``wq_upset`` flips a bit of
a write queue row that has another entry ahead of it. A record burst from
that row must reach W with its length and every strobe low, leave host
memory unwritten and raise its data parity event and completion flag.
``flag_upset`` flips a bit of a written flag store row before the tracker
reaches its byte, and every burst of that byte must retire as a write error
(response flags) or with a data parity event (parity flags).
``ring_q_upset`` flips a bit of a ring write queue row while its write is
outstanding. Each upset must appear once in the error log with its source
and row. ``tracker_parity`` flips address bit 36 of the tracker entry of
bursts that carry a bad lane, and their events must still name their own
address. ``wq_double`` flips bit 0 of the outcome and of the first context
byte of a record entry, and ``wq_triple`` also flips bit 0 of its buffer row.
In both, the burst must keep the length of its address and go out with every
strobe low. ``error_parity`` gives many bursts both an error response and a
bad write buffer lane, and their events must carry bit 16.
``ring_q_double`` flips bit 0 of both address groups of a ring write queue
row, and ``ring_q_triple`` also flips bit 1 of the low group, whose parity
then passes. In both, the row must be reported once and every ring write
must still be answered by its own response, with its ring told of it. ``tracker_kind`` flips the kind bit
in both kind copies of record burst entries, which must still retire as
bursts.

The register unit bench expects the identification word 0x4D444B10 and a
build word from the build's own sizes (4,096 or 256 samples, 1,024 or 64
buckets, an 8 or 2 KiB record store in 32-byte rows), both written in the
bench rather than taken from the RTL's include files. Its full log case fills
the error log through the units' report inputs without a pop. Ten reports in
one cycle are followed by ten more with room for six, then by a report of
each unit alone and ten more in one cycle. The log must keep the first 16 in
arrival order, lower units first within a cycle, and count the other 24 as
overflow. After one pop, exactly one of two further reports enters, at the
tail, and every entry is then read and popped in order.

Formal proofs
-------------

``make formal`` runs SymbiYosys on ``mdk_axw``, the unit that orders bursts,
completions and ring writes between commit and the host, and on ``mdk_rng``,
which writes the completion and event rings. Both units are read in
the ``MDK_FORMAL`` build, which has 4 tracker entries, 2 of them reserved for
completion-ring writes. The write buffer keeps its 128 rows, because the
manager's row arithmetic needs them. The RTL is read with ``MDK_ENABLE_VIEW``, so
every gated register group is an ordinary register with a load enable on
``clk``, and the script fails if a clock gate or a latch is left in the
proved netlist.

The harness ``dv/formal/mdk_axw_formal.sv`` drives every input from free
choices, limited only by these rules:

* A record's rows are written before its command, and a row is reused only
  after ``axw_wb_rptr`` has passed it.
* Commands, ring writes and write responses hold until they are taken, and
  a taken ring write keeps its fields and offers nothing new while
  ``axw_ring_busy`` is set.
* A ring write is one 32-byte beat inside its own ring, with either half or
  both halves strobed.
* A write response follows the last data beat of its burst and is OKAY.
* Free-ring reads and the resume command stay idle, and the scrub step is
  free.

Records are 1 to 4 beats long at any beat offset in a 4 KiB page, so splits
occur. Each row carries its record's number, its beat number and a last-beat
flag, and each ring write carries its own number, so every W beat shows which
item it belongs to. Completions carry their number in every field. One
completion and one ring write, chosen freely, are followed through the unit,
and a 5-entry queue holds the kind of every burst between its address and its
response, so that each response is counted against its kind. Everything else
is counted, not modelled.

============================ ===============================================
property                     statement
============================ ===============================================
``a_record_*``               record beats reach W in commit order, each beat
                             once, with full strobes and ``wlast`` on the
                             last beat, and a released record never appears
``a_ring_order``             ring writes reach W in the order they were
                             accepted, each once
``a_cpl_flags``              no completion carries an error flag
``a_rows_committed``         ``axw_wb_rptr`` never passes a row whose record
                             has not committed
``a_cpl_order``              completions leave in command order, each once,
                             with context, address, records and bytes intact
``a_cpl_after_response``     a completion leaves only after the response to
                             every record burst committed before it
``a_cpl_progress``           a completion whose bursts all have their
                             responses is offered within 8 cycles (the
                             tracker entries plus 4) while ``rng_cpl_ready``
                             and ``rng_axw_evt_ready`` stay high
``a_ring_done_*``            each ring write gets ``axw_rwr_done`` once, in
                             order, with its own ring and after its own
                             response
``a_bursts_bounded``         at most 4 bursts are outstanding
``a_reserve_shared``         a record burst or event-ring write is offered
                             only while fewer than 2 bursts are outstanding
``a_cpl_ring_progress``      a completion-ring write with fewer than 2
                             completion-ring writes outstanding is accepted
                             within 12 cycles in which AW and W are ready
``a_idle_*``                 ``axw_idle`` means that every committed record,
                             ring write and completion has left
============================ ===============================================

``a_reserve_shared`` and ``a_bursts_bounded`` together mean that a
completion-ring write always finds a free outstanding-burst slot while fewer
completion-ring writes than the reserve are in flight. This is the case that
the top-level ``tracker_full`` run reaches by stimulus.

The proofs run as four tasks of ``dv/formal/axw.sby``. Every proof is
bounded.

============ ============ ===== ===========================================
task         engine       depth checks
============ ============ ===== ===========================================
data         smtbmc yices 13    W order, ring order, completion flags
data_cover   smtbmc yices 13    the data covers are reached
flow         abc bmc3     16    every other property
flow_cover   smtbmc yices 14    the flow covers are reached
============ ============ ===== ===========================================

The flow tasks cut the write buffer's contents free, because none of their
checks reads write data. Any W beat can then carry a parity error, so the
flow properties hold with parity errors after commit as well. They also cut
the ring write queue's register file free, so ``a_ring_done_*`` hold whatever
its rows hold. The version that kept ring select and burst number three times
in the row fails ``a_ring_done_ring`` at step 8 under this cut. The cover tasks
show what the depths reach: a split record at step 5, a ring write on W
after a record at step 10, a second record's last beat and a record written
after a released one at step 11, a completion waiting for two responses at
step 9, a completion-ring write offered with 2 bursts outstanding at step 7,
and all 4 slots taken at step 12. A wait longer than a progress bound shows
within the depth only when the wait starts by step 2 for
``a_cpl_ring_progress`` and by step 6 for ``a_cpl_progress``.

The same properties are written as concurrent assertions in
``dv/sva/mdk_axw_order_sva.sv``, bound to ``mdk_axw`` in every top-level run
at full size. That checker keeps queues of the expected bursts, beats, ring
writes and completions from the unit's inputs and a copy of the write buffer.
It leaves out bytes whose W parity shows an upset and completions that carry
an error flag, so the upset campaign does not trip it, and its progress
counts stop while the unit is stopped by a write error.

``mdk_rng`` has a harness of its own, ``dv/formal/mdk_rng_formal.sv``.
Completions and the three event sources (``cnt``, ``ctx`` and ``axw``) offer
entries at free times and hold each valid and its entry until the unit takes
it. A completion carries its number in every field that the ring keeps, and an
event carries its source and its number at that source in every byte, bit 31
included. Each ring has 2 or 4 entries, and its base is 32-byte aligned or 16
bytes past a boundary. The harness takes ring writes at free times and answers
them in order, OKAY or SLVERR, at free times. After a take it keeps
``axw_ring_busy`` set for a free number of cycles and does not answer the busy
beat. After an SLVERR it takes no write until a free resume, as the manager
does. The host advances each consumer index up to the producer index. A free
input sets either ring up again in any cycle in which none of its entries has
been picked for a write, as a set-up while quiescent does, which clears its
consumer index and starts its host memory over. A free input resets the unit
and the harness together in any cycle after the first.

The harness keeps one record per ring slot in host memory: the index and the
entry last written there, and whether that write is in flight, failed or
acknowledged. A write to a slot whose last write failed is a retry, and any
other write carries new entries.

============================ ===============================================
property                     statement
============================ ===============================================
``a_write_*``                every ring write is one aligned beat whose
                             strobes cover whole entries inside the ring,
                             and two entries share a beat only in a ring
                             based on a 32-byte boundary
``a_entry_data_cpl``,        every entry is written intact, except the
``a_entry_data_evt``         phase bit, which the unit sets
``a_slot_free``              a slot is not written while its previous write
                             waits for its response
``a_retry_same``             a slot whose write failed is written again with
                             the same entry and phase
``a_fresh_slot``,            a new entry with ring index ``n`` goes to slot
``a_fresh_phase``            ``n mod size`` with the phase of its pass
``a_cpl_order``              completions are written in the order they were
                             taken, each once, and only the last 17 taken
                             (the stage and the queue)
``a_evt_order``              the events of each source are written in the
                             order they were taken from it, each once, and
                             only the last 4 taken from it
``a_ring_room``              a new entry never goes into a slot that the
                             host has not consumed
``a_offer_held``             an offered write keeps its fields until it is
                             taken, also while the manager is stopped
``a_producer_*``             a producer index moves by at most two entries,
                             and only past entries whose write had an OKAY
                             response
``a_in_flight``              at most 12 ring writes are in flight
``a_idle_*``                 ``rng_idle`` means that every taken completion
                             and event is in its ring with an OKAY response,
                             no write is in flight and both producer indices
                             are past them
``a_reset_quiet``,           during reset the unit takes and offers nothing,
``a_reset_clear``            reads both producer indices as 0 and is idle
============================ ===============================================

The order across event sources is not specified, so only the order within
each source is checked. Every ordering rule of the specification for events
concerns the events of one source. Completion numbers are 8 bits wide and
event numbers 6 bits, so every number is compared modulo its width and the
checks hold past a wrap.

The harness also asserts invariants that tie the state of ``mdk_rng`` and
its two ``mdk_rng_queue`` instances to the model. A queue entry at position
``p`` from the head has ring index ``prod + p``, and the entries from
position ``fresh - prod`` on have never been written. The invariants are
checked in every task like the properties above.

============================ ===============================================
invariant                    statement
============================ ===============================================
``a_queue_*``                an entry is live exactly when its position is
                             below the queue count, and every live entry not
                             yet written is waiting
``a_done_*``                 each response queue is as long as its pointers
                             say, and every entry in flight is named by
                             exactly one of its rows
``a_host_*``                 the host record of a slot that holds a live
                             written entry has its index, phase, entry and
                             state, every other slot holds no write in
                             flight or failed, and the written entries fit
                             between the consumer index and the ring size
``a_store_*``                the store row of every live entry holds that
                             entry with its byte parity and check byte, and
                             an event row holds a source below 3 that
                             matches the entry's tag bit
``a_stage_*``                the completion count equals the producer
                             index plus the queue count and the stage, and
                             the stage holds the last completion taken
``a_source_*``               the unwritten events of a source carry
                             consecutive numbers in queue order, from its
                             written count up to its taken count
``a_pending_*``              a fetched or offered write is a live waiting
                             entry, at most the first unwritten one, with
                             its phase, address, ring room, pair rule and
                             read data
``a_flight_*``               the writes in flight to each ring are, in
                             order, the rows of that ring's response queue
``a_task_*``                 what a task leaves out (events, completions or
                             errors) never appears inside the unit
============================ ===============================================

The bounded tasks split the inputs, because all of them together double the
solver time with every step past step 10.

============ ============ ========== =========================================
task         engine       depth      inputs and checks
============ ============ ========== =========================================
cpl          abc bmc3     16         completions, SLVERR, stop, resume and
                                     reset, with the event sources idle
evt          abc bmc3     16         events of all three sources, SLVERR,
                                     stop, resume and reset, with no
                                     completions
mix          abc bmc3     12         completions and events sharing the
                                     writer, all responses OKAY, no reset
ring_cover   smtbmc yices 18         every input free: the covers below
shape        smtbmc yices unbounded  k-induction of ``a_write_*``,
                                     ``a_producer_step`` and ``a_reset_*``
============ ============ ========== =========================================

The shape properties close by induction at depth 1. The other properties
and the invariants stay bounded. With the invariants, the one-step
induction query of the ``cpl`` task did not finish in 45 minutes on the
shared machine, and ``abc pdr``, stopped after 6 minutes, had decided only
a few properties. An undecided proof fails the run, so the tasks keep
``mode bmc``.

The bounds are argued by the steps at which each task, with its own inputs,
first reaches the sequences of the cover statements. A sequence that the
task's inputs exclude is marked n/a, and one that is not reached within the
task's depth (16 for ``cpl`` and ``evt``, 12 for ``mix``) is marked none.

======================================== ===== ===== =====
sequence                                 cpl   evt   mix
======================================== ===== ===== =====
two completions in one beat              10    n/a   8
two events in one beat                   n/a   9     9
a failed entry written again             9     8     n/a
an OKAY response after a resume          10    9     n/a
a write after a reset in mid-traffic     11    9     n/a
an event of every source written         n/a   11    11
an entry of the second pass              14    13    none
a full 4-entry completion ring           none  n/a   none
======================================== ===== ===== =====

Every check is made at every step of every trace up to the depth, so each
sequence in the table is checked from its first step to the end of the
bound, and a fault that needs a longer sequence is outside the proof. None
of the three tasks fills a 4-entry completion ring, and ``mix`` writes no
entry of a second pass. The unit takes a completion at most every second
cycle, because of the stage, so within the bounds the 16-entry completion
queue is never more than half full. The wrap of a number or a ring index is
far outside every bound. With every input free the cover task reaches an
event ring set-up with entries waiting at step 3, a completion ring set-up
after entries were written at step 9, a pair that starts in an odd queue
slot at step 11, an entry of the second pass at step 12 and the full ring at
step 16. In the ``.ci/run`` of this tree, with two layouts beside it, the
cover task took 14.4 minutes and ``evt`` 6.8, each as its own make job.

A failing task of the abc engine prints no trace with this version of
SymbiYosys, because its witness conversion stops. The same task run with
``smtbmc yices`` in its engine line gives the trace.

Free-ring reads, interrupt coalescing and any size above the ``MDK_FORMAL``
build are not proved. ``make formal`` fails on any failed, undecided or
timed-out task.

The same ring properties are written as concurrent assertions in
``dv/sva/mdk_rng_ring_sva.sv``, bound to ``mdk_rng`` in the unit bench
(``test-axw``, ``test-rng``) and in every top-level run. It keeps the
entries that each ring owes (completions in acceptance order, events in one
queue per source, with the phase bit cleared), a record per slot and the
writes in flight, and checks every taken write against them. Holding an
offered write is checked by ``a_write_stable`` and quiet reset outputs by
``a_quiet_in_reset`` of ``dv/sva/mdk_rng_sva.sv``.

Mutants
-------

``dv/mutants/mutants.tsv`` lists 31 deliberate one-line faults, 15 on lines
of control logic and 16 on datapath lines, drawn with ``shuf`` by
``dv/mutants/draw.sh``, each with the test that must catch it. M17 and M32
were drawn on two lines that later became one, so they apply the same fault
and the table holds 30 distinct faults. A row that repeats an earlier row's
fault is not built again and takes that row's verdict. ``make mutants`` applies each fault
to a copy of the tree and runs that test. A fault counts as caught when the
test fails by an assertion, a mismatch or its cycle watchdog. A fault that
does not build, or that runs out of wall-clock time, is not caught. Faults of
a unit run only once the unit's own tests pass (``dv/mutants/units.txt``). A
row whose line is gone leaves the table, a row whose line moved follows it by
its text, and a later draw adds rows of the same class. Faults that survive
their test are listed in ``dv/mutants/known_survivors.tsv``, each proved
equivalent or waived with its reason.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL and the hits
of the test plan's cover points. The unit test targets build their
testbenches with ``--coverage-line --coverage-user`` (``UNIT_COV_FLAGS`` of
``mk/coverage.mk``) and with the cover modules of ``dv/cover``
(``UNIT_COV_DV``), and every unit run writes its own data file, so the data
comes from the same runs that pass or fail the tests. The reduced builds of
``mdk_ing``, ``mdk_csr``, ``mdk_bcm``, ``mdk_pair``, ``mdk_ctx`` and
``mdk_cnt`` are therefore counted, as are the ring unit's own bench and the
RAM wrapper bench with the macro tiling (``MDK_SYNTH_MACROS``). The Icarus runs
of ``test-lib`` write no data, and the two FIFO runs that must stop on an
assertion are not merged. The wrapper benches of ``test-lib`` are built
without cover modules, because their FIFOs have no counterpart in ``mdk_top``.

The top-level testbench is built once, with the same options, for the test
target itself, and every top-level run writes its own data file beside its
log. The report merges the data of every top-level run of the test target
(the lists ``TOP_RUNS``, ``THROUGHPUT_RUNS``, ``STRESS_RUNS``, ``SCRUB_RUNS``
and ``CAMPAIGN_RUNS``), so a run added to a list is counted without further
change. The campaign runs are prerequisites like the others, so ``make
coverage`` runs every campaign folder whose log is missing or older than the
testbench, and only their upsets reach the log sources of the register files.
A run of ``KNOWN_FAIL_RUNS`` counts when it wrote its data file.
``verilator_coverage`` merges the data files, ``dv/cover/cov_report.py``
counts the merged points, and the report lists the runs that it merged.

A cover point is named by its instance path in ``tb_top``. The report gives a
point of a unit run the name of the same instance in the top-level bench,
from a table in ``cov_report.py`` that pairs the design instances of the unit
benches with their instance names in ``rtl/mdk_top.v``.

==================================== ========================
unit bench instance                  top-level instance
==================================== ========================
``tb_mdk_act.dut``                   ``tb_top.u_dut.u_act``
``tb_mdk_adp.dut``                   ``tb_top.u_dut.u_adp``
``tb_mdk_csr.dut``                   ``tb_top.u_dut.u_csr``
``tb_bcm.u_dut``                     ``tb_top.u_dut.u_bcm``
``tb_pair.u_dut``                    ``tb_top.u_dut.u_pair``
``tb_ing.u_ing``                     ``tb_top.u_dut.u_ing``
``tb_ing.u_rbuf``                    ``tb_top.u_dut.u_rbuf``
``tb_prs.u_prs``                     ``tb_top.u_dut.u_prs``
``tb_ctx.u_ctx``                     ``tb_top.u_dut.u_ctx``
``tb_ctx.u_cnt``, ``tb_cnt.u_dut``   ``tb_top.u_dut.u_cnt``
``tb_axw.u_axw``                     ``tb_top.u_dut.u_axw``
``tb_axw.u_rng``, ``tb_rng.u_rng``   ``tb_top.u_dut.u_rng``
==================================== ========================

The report fails when a row names an instance that ``mdk_top`` does not have,
and when a unit run holds a cover point that the top-level runs lack, so the
set of points is always that of the top-level bench. The reduced unit builds
count toward the same points. ``MDK_REDUCED`` changes no FIFO depth, and the
other conditions name the same events at both sizes. The report prints each
point's count over all runs and over the unit runs alone.

A line point is a block of statements and a branch point is one arm of an
``if`` or ``case``, as Verilator emits them. A point is counted once per
source location and is hit when any instance in any run reached it. Every
``.v`` file in ``rtl`` and ``rtl/lib`` is counted, together with the code that
``rtl/include/mdk_ram_model.vh`` brings into the RAM wrappers. Code under
``MDK_SYNTH_MACROS`` is elaborated only in the RAM wrapper bench, and code
under ``MDK_ENABLE_VIEW`` is never elaborated in simulation and has no
points.

The target fails when line or branch coverage is below 90 percent, when a
cover point was never hit and is not listed with its reason in
``dv/cover/known_unhit.txt``, when a run or a data file is missing, when a file
of ``rtl`` has no points, or when an exclusion no longer matches its source
line. It prints the counted and excluded points per file and in total, every
exclusion with its reason and the count of every cover point, and lists the
points that no run reached.

Results
~~~~~~~

The figures were taken by ``make coverage`` within ``.ci/run`` on this tree's
RTL. They come from the data of every unit run and every top-level run of the
test target (167 runs, the eight campaign runs and the manager bench's
``storm`` run included).

=================== ======== ================================== =================
figure              target   measured                           make target
=================== ======== ================================== =================
line coverage       90 %     736 of 736 points (100.0 %)        ``make coverage``
branch coverage     90 %     1,043 of 1,047 points (99.6 %)     ``make coverage``
cover points hit    all      79 of 80, the rest listed below    ``make coverage``
runs merged         all      167                                ``make coverage``
=================== ======== ================================== =================

The report prints the branch points that no run reaches, file by file.

The cover points that no run hits are gaps of the tests. They are
listed in ``dv/cover/known_unhit.txt``, which the report prints beside the
counts, and a listed point that a run starts to hit is reported as such. Of
the top-level runs, only the campaign runs hit the log sources of the register
files (16 to 20). ``test-csr`` hits every log source and fills the error log,
and ``test-ctx`` fills the prefetch descriptor FIFO, which no top-level run
fills.

=============================== ===============================================
cover point                     reason
=============================== ===============================================
c_fifo_full of the completion   ``cpl_queue_fill`` fills the ring unit's
queue of the ring unit          16-entry completion queue, but no more than 9
                                completion-ring writes were ever in flight.
                                Sixteen queued entries span at most 9 ring
                                beats and a beat has one write in flight, so
                                this FIFO of writes in flight appears unable
                                to fill while the queue keeps each entry
                                until its write response
=============================== ===============================================

Exclusions
~~~~~~~~~~

``dv/cover/exclusions.txt`` holds every exclusion as a file, a line range, the
kind of point, the text that the first line of the range must still hold and
the reason. The report fails when that text has moved, so an exclusion never
drifts onto other code.

==================================== ======== ====== ==========================================
file                                 lines    kind   reason
==================================== ======== ====== ==========================================
``rtl/include/mdk_ram_model.vh``     21-28    all    parameter checks and random start contents
                                                     of the behavioral RAM model. The fatal
                                                     branches fire only on a wrongly sized
                                                     instance.
``rtl/include/mdk_ram_model.vh``     31-52    all    test hooks of the behavioral RAM model
                                                     (``flip_bit``, ``poke``, ``peek``), which
                                                     only the testbench calls
``rtl/include/mdk_signed_digits.vh`` 2-24     all    constant function for the hash multipliers,
                                                     evaluated during elaboration and never
                                                     called at run time
``rtl/lib/mdk_greg.v``               37-41    branch the hold arm of the load enable, which is
                                                     constant 1 in simulation and exists for the
                                                     enable view of proofs and equivalence runs
==================================== ======== ====== ==========================================

Cover points
~~~~~~~~~~~~

The cover points are SystemVerilog cover properties in ``dv/cover``, bound to
``mdk_top`` and to the ports of the units that the microarchitecture chapter describes. They
are compiled into the top-level bench and into every unit bench except the
wrapper benches, and never into a mutant's build. A point bound to a module
that has several instances is one point for all instances of equal
parameters, because Verilator merges their counts. The FIFO point is therefore kept per width and
depth, and the other points are written out one by one instead of in
generate loops.

=================================== =========== ==============================================
cover point                         bound to    condition
=================================== =========== ==============================================
c_stream_backpressure               mdk_top     a beat waits with ``s_axis_tready`` low
c_shared_tracker_full               mdk_top     252 or more write bursts outstanding
c_bursts_at_limit                   mdk_top     256 write bursts outstanding
c_write_error_response              mdk_top     a write response with SLVERR
c_read_error_response               mdk_top     a free-ring read response with SLVERR
c_reset_mid_traffic                 mdk_top     reset while bursts are outstanding and a beat
                                                is offered
c_access_after_reset                mdk_top     a register request in the first cycle after
                                                ``rst_n`` rises from a reset under traffic
c_interrupt                         mdk_top     ``irq`` rises
c_bad_magic, c_bad_version,         mdk_ing     a record as sent with a bad magic, version or
c_bad_base_count                                base count (below 96 or above 992)
c_bad_keep, c_early_tlast,          mdk_ing     a beat with ``tkeep`` not all ones, tlast
c_late_tlast                                    before or missing at the beat that the base
                                                count gives
c_malformed                         mdk_ing     a record dropped as malformed
c_one_nocall_matches_1, _2          mdk_bcm     index read 1 or 2 with one no-call matches
                                                at distance one
c_two_nocalls_no_match_1, _2        mdk_bcm     index read 1 or 2 with two no-calls has no
                                                match
c_ambiguous_1, _2                   mdk_bcm     index read 1 or 2 is ambiguous, which needs
                                                two barcodes closer than distance three
c_route_sample_one_mismatch,        mdk_act     the pair result of each route
c_route_no_match,
c_route_ambiguous,
c_route_unknown_pair
c_delivered, c_flagged, c_dropped,  mdk_act     a commit with each outcome
c_quarantined
c_failed_to_undetermined            mdk_act     a record that failed its profile commits to
                                                the undetermined context with route 4
c_trim_cut, c_trim_mask             mdk_act     a trimmed record commits under a profile that
                                                cuts or masks
c_decision_queue_full,              mdk_act     the decision or the adapter queue holds 16
c_adapter_queue_full                            results
c_source_record_store to            mdk_csr     an error report of each of the 20 log
c_source_space_saving,                          sources, at the reporting unit's port
c_source_ring_entry_store,
c_source_rewrite_key_queue,
c_source_manager_write_queue,
c_source_burst_error_flags,
c_source_ring_write_queue
c_read_bc1a to c_read_space_saving, mdk_csr     a table window read of each table, and a
c_write_bc1a to c_write_pair                    write of each writable table
c_free_ring_empty_burst             mdk_ctx     a commit of the same context as the last one
                                                waits while the free ring is empty
c_prefetch_full                     mdk_ctx     the prefetch FIFO holds 256 entries
c_close_with_writes_outstanding     mdk_axw     a completion command with writes outstanding,
                                                and within 8 cycles a write command of the
                                                same context
c_write_queue_full                  mdk_axw     the write queue holds 8 entries
c_ring_queue_full                   mdk_axw_trk the queue of ring writes in flight holds 12
c_event_ring_full_at_drain          mdk_cnt     a drain post waits on the event ring
c_completion_ring_full              mdk_rng     a completion waits while its ring is full
c_event_ring_full                   mdk_rng     the event ring is full
c_fifo_full                         mdk_fifo    a FIFO full, one point per width and depth
=================================== =========== ==============================================

The rewrite key queue has no full point. At most 20 keys wait in its 64 rows
(16 records before their start and four in slots), so it cannot fill.

Continuous integration
----------------------

``.ci/run`` installs the packages that the checks use and calls ``make
-j$(nproc) ci MDK_JOBS=1 TOP_JOBS=2``. Every Verilator build then compiles on
one thread, except the top-level build, which leads the longest chain and
takes two. Every mutant is a make job of its own, so make alone decides how
many jobs run at once.

=============== =============================================================
chain           contents
=============== =============================================================
top level       one build of ``tb_top`` with coverage, then every top-level,
                stress, throughput, scrub and campaign run, slowest first
units           the unit benches, built with coverage, and their runs, then
                the mutants of each unit once its own test has passed
coverage        the merge of the unit runs' and the top-level runs' data
formal          the nine SymbiYosys tasks, one job each, ``rng-evt`` and
                ``rng-ring_cover`` first
lint, elab      Verilator, slang and Yosys on both builds
=============== =============================================================

The top-level build leads the longest chain. Verilator inlines a task at
every call, and with the whole bench inlined into it the stimulus process of
``tb_top`` became one coroutine of about 143,000 lines, which g++ compiled
alone for most of the build. The register driver's accesses and the
sequence and check tasks of ``tb_top`` therefore run their bodies as a forked
process that the caller joins. Each such process is a C++ function of its own,
and the stimulus process shrinks to about 4,800 lines. Large generated
functions are split (``--output-split-cfuncs 5000``), and the generated files
are compiled one by one (``--output-groups 0``) instead of being concatenated
into one file per job, so the jobs of the build share many short compiles.
The unit benches are compiled at ``-Os`` as well, since their runs take
seconds and ``-O0`` does not shorten their builds.

Each mutant rebuilds its unit bench without coverage in a copy of the tree.
Verilator writes a unit bench's generated classes into one file per build
job, and the mutant's line changes that file, so it is compiled again. When
``ccache`` is installed, ``mk/tools.mk`` sets ``OBJCACHE`` so that Verilator's
makefiles compile through it, and ``dv/mutants/run.sh`` gives every copy the
cache of the tree that runs it. The cache then serves the Verilator runtime
files, which are the same in every build with the same options. A test target
with a full and a reduced build compiles the reduced build only after the
full build's runs have passed, so a mutant that a full build run catches ends
after one compile.
