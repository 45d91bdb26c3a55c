Verification
============

The block is verified against one transaction-level reference model, which
was written from ``interface.rst`` alone. The top-level testbench plays the
model's stimulus into ``mdk_top``, acts as host memory and host driver, and
compares host memory, both rings and every counter with the model's
expectations. The hardest units (``mdk_bcm``, ``mdk_adp``, ``mdk_act``,
``mdk_ctx`` and ``mdk_axw``) also have testbenches of their own, with
expected values from models written in Python or in the bench from the
specification. Every test runs under Verilator with assertions on, from
random initial state (``--x-initial unique``, ``+verilator+rand+reset+2``)
and on fixed seeds.

Reference model
---------------

``dv/model`` is Python with NumPy. From a seed and a test kind,
``mdk_gen.py`` builds a run configuration, barcode sets and the pair table as
raw buckets (placed by cuckoo relocation, and rejected when they cannot be
placed), the stimulus records, and the expected results. The model covers the
barcode lookup, the pair table, profile tests, adapter trimming, the rewrite,
counters with half-range posts, chunk packing per context, completions and
the global counters. It has no notion of cycles, so every expectation is
independent of timing. ``make test-model`` runs its self-tests and generates
every kind once.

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
expect_misc.txt  ring indices and the chunks left open
================ ============================================================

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
                     ready, in-order write responses after up to 768 cycles,
                     injected SLVERR, read data after up to 768 cycles; it
                     also consumes ring entries by their phase bits
``mdk_tb_regs``      AXI4-Lite manager and the ``csr.txt`` player
``tb_top``           clock, reset, watchdog, throughput counters and the
                     final comparison
==================== ========================================================

The host model fails a test on a record write outside the expected words or
the ring areas, on a word written twice, and on a completion written while a
write of its chunk still waits for its response. Counter rows have no
register window, so the bench reads them through backdoor tasks in
``mdk_tb_backdoor.svh``, which also hold the fault-injection tasks.

Checkers
--------

Bound checkers in ``dv/sva`` cover the three ports (AXI4-Stream handshake and
reset, AXI4 manager rules including bursts that cross 4 KiB, W beat counts and
the W user parity, at most 256 bursts outstanding, and AXI4-Lite handshakes),
and every unit's handshakes, FIFOs and invariants.

Tests
-----

The fault kinds stream part of their records, wait until every record has
committed and the writes have settled, apply a backdoor upset or command, and
stream the rest, so that the model knows which record meets the upset.

``make test-top`` runs each kind on fixed seeds, and a stress rerun of some
folders under heavy backpressure (ready 25 percent, stream gaps 30 percent,
write latency 100 to 768 cycles, slow ring consumption).

================ ============================================================
kind             stimulus
================ ============================================================
smoke            a few records with exact barcodes, register access checks
match            distance-one reads, no-calls, ambiguity, unknown pairs,
                 barcode sets closer than distance three
actions          profiles and fail actions, cut and mask, adapters starting
                 in the last bases of a beat and of the final beat
chunks           16 and 64 KiB chunks, records across 4 KiB, back-to-back
                 records to one sample while its chunk closes, exactly full
                 chunks
backpressure     random ready, latencies up to 768 cycles, stream gaps
malformed        bad magic, base count and keep, early and late tlast, mixed
                 with good records
freering         a short free ring refilled late, so commit stalls, and
                 misaligned entries
rings            small completion and event rings consumed slowly, counters
                 crossing half range
reset            reset in mid-traffic with bursts outstanding, a register
                 access in the first cycle after it, and a second checked
                 traffic phase
prefetch_upset   an upset in a prefetch row before a record needs it: the
                 row is discarded and reported, the next chunk is used
context_upset    an upset in the context entry of a sample with an open
                 chunk: the next record is quarantined and the chunk closed
                 as corrupt
counter_upset    an upset in a counter row: the record is quarantined and the
                 row posted as suspect
bucket_upset     an upset in one of two close barcodes: every record that
                 reads the bucket is quarantined and the bucket stays as
                 stored
flush            chunk size refused while chunks are open, a chunk flush with
                 the free ring still ahead, and a second phase at the new
                 chunk size
ring_full        a 2-entry completion ring left full while counter posts
                 keep the event ring busy
write_error      a write error response on a record burst, the stop, the
                 event and the resume
throughput12     20,000 records of 2x151 template and 2x10 index bases over
                 4,096 samples, write responses after 200 to 768 cycles
throughput4      20,000 records of 128 bytes
throughput32     6,000 records of 1,024 bytes (32 beats), otherwise as
                 throughput12
throughput_mix   16 blocks of about 8,000 beats, each with its own record
                 size drawn from 4 to 32 beats, both ends included
================ ============================================================

The read structure can only change while the block is idle, so
``throughput_mix`` changes it between blocks of records. The generator writes
``restructure.txt``, which lists the beat count at each change and its
register script, and the bench stops the stream there, runs the script
(``RUN`` cleared, idle polled, new segments, ``RUN`` set) and resumes. The
cycles of these pauses are left out of the acceptance figure.

``make test-throughput`` prints ingress acceptance and W utilization of each
throughput kind and fails below its target: 97 percent for ``throughput12``
and ``throughput32``, and 95 percent for ``throughput4`` and
``throughput_mix``, whose blocks include 128-byte records.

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
test-act       mdk_act against a NumPy model of the rewrite
test-ctx       mdk_ctx and mdk_cnt against a bench model of chunk packing
               and counters
test-axw       mdk_axw and its bench's host memory model
test-rng       mdk_rng
test-csr       mdk_csr access rules and error log
============== ===============================================================

Mutants
-------

``dv/mutants/mutants.tsv`` lists 30 deliberate one-line faults, 15 on lines
of control logic and 15 on datapath lines, drawn once with ``shuf`` by
``dv/mutants/draw.sh``, each with the test that must catch it. ``make
mutants`` applies each fault to a copy of the tree and runs that test. A
fault counts as caught when the test fails by an assertion, a mismatch or its
cycle watchdog. A fault that does not build, or that runs out of wall-clock
time, is not caught. Faults of a unit run only once the unit's own tests pass
(``dv/mutants/units.txt``).
