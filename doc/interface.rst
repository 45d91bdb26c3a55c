Medick-DEMUX interface specification
====================================

Medick-DEMUX sorts sequencer reads by sample. Records arrive from the base
caller on an AXI4-Stream port, one 256-bit beat per clock. For each record the
block matches its index reads against the barcode tables at Hamming distance
one, resolves the barcode pair to a sample and its filter profile, finds and
trims adapters, tests the profile, rewrites the record and writes it into the
open chunk of its context in host memory through an AXI4 manager port. Full
chunks are reported on a completion ring, counter overflows and errors on an
event ring. An AXI4-Lite port holds the configuration, the table windows and
the ring pointers.

::

   s_axis --> mdk_ing --> mdk_rbuf ----------------> mdk_act --> mdk_axw --> m_axi
                 |            (read pass, mdk_prs)      ^  |        ^  |
                 +--> mdk_prs --> mdk_bcm --> mdk_pair -+  v        |  v
                 |        \                             |  mdk_ctx -+  mdk_rng
                 |         +--> mdk_adp ----------------+  mdk_cnt ----^
   s_axil --> mdk_csr (configuration, tables, status, error log)      irq

Clock and reset
---------------

The block has one clock, ``clk``, specified at 384 MHz, and one active-low
asynchronous reset, ``rst_n``. Reset is released inside the block through a
two-flop synchronizer, so the block leaves reset two clock edges after
``rst_n`` rises. The block has a single reset domain, and a reset resets all
of it.

While reset is asserted, and until the synchronized reset is released, no
ready or valid output is asserted on any port and ``irq`` is low. Bursts that
are outstanding on the host port when reset is asserted are abandoned, so the
interconnect of the host port must be reset together with the block. Records
partly received on the stream port are discarded.

After reset, hardware sweeps clear every barcode bucket, pair bucket, context
entry and counter row. The sweeps take at most 4,200 cycles in the full build.
Until the sweeps are done (``STATUS.SWEEP_DONE``) the stream port is not
ready, and table window commands, commands, ``CTRL`` writes and the idle and
quiescent register classes are refused with SLVERR, because the block is not
idle before the sweeps end. Register reads, the interrupt registers, the ring
indices and the table window staging registers are accepted from the first
cycle after reset. The register port's ready outputs rise one cycle after
reset ends, so an access presented in that cycle completes one cycle
later.

Ports
-----

=================== === ======= ==========================================
signal              dir width   description
=================== === ======= ==========================================
clk                 in  1       clock
rst_n               in  1       asynchronous reset, active low
s_axis_tvalid       in  1       record beat valid
s_axis_tready       out 1       record beat accepted
s_axis_tdata        in  256     record bytes, byte 0 in bits 7:0
s_axis_tkeep        in  32      must be all ones
s_axis_tlast        in  1       last beat of a record
m_axi_aw*           out         write address: awaddr 48, awlen 8, awsize 3,
                                awburst 2, awcache 4, awprot 3
m_axi_w*            out         wdata 256, wstrb 32, wuser 32, wlast
m_axi_b*            in          bvalid, bresp 2 (bready out)
m_axi_ar*           out         read address: araddr 48, arlen 8, arsize 3,
                                arburst 2, arcache 4, arprot 3
m_axi_r*            in          rvalid, rdata 256, rresp 2, rlast (rready
                                out)
s_axil_*            in/ ``-``   AXI4-Lite subordinate, 16-bit address,
                    out         32-bit data
irq                 out 1       level interrupt, active high
=================== === ======= ==========================================

The host port has no ID signals and uses one ID, so write responses return in
the order of the write addresses. Every burst is INCR with 32-byte beats
(``awsize`` and ``arsize`` 5), ``awcache`` and ``arcache`` are 0011 and
``awprot`` and ``arprot`` are 000. ``m_axi_wuser`` bit ``i`` is the odd parity
bit of ``m_axi_wdata`` byte ``i``, so the XOR of each byte with its user bit
is 1. No burst crosses a 4 KiB boundary. The block keeps up to 256 write
bursts outstanding and accepts every write response at once (``bready`` is
high after reset).

The stream port starts a record only while ``RUN`` is set and the sweeps are
done. ``s_axis_tready`` rises 32 cycles after the cycle in which the write
response of the ``CTRL`` write that sets ``RUN`` is first presented. It can
fall at any beat of a record while the record store is full, which is when
fewer than four of its 32-byte rows are free or it holds 16 records, the one
being received included. Rows are freed as records move on toward commit, so
whatever holds commit (a chunk flush, an empty free-chunk prefetch, a
completion ring kept full) can hold ``s_axis_tready`` low inside a record. No
beat is lost.

Record format
-------------

A record is a 32-byte header followed by one byte per base call, padded with
zero bytes to a multiple of 32 bytes. A base call byte holds the quality in
bits 7:2 and the base in bits 1:0 (A, C, G, T as 0 to 3). Quality 0 marks a
no-call. A record is 4 to 32 beats (128 to 1,024 bytes). Body base ``j`` is
in beat ``1 + j/32``, byte ``j mod 32``.

Input header
~~~~~~~~~~~~

===== ===== =================================================
byte  size  field
===== ===== =================================================
0     1     magic, 0x4D
1     1     version, 0x01
2     2     base count, little-endian
4     8     read identifier from the base caller
12    20    ignored, overwritten on output
===== ===== =================================================

Output header
~~~~~~~~~~~~~

The block rewrites the header of every record it writes to host memory.

===== ===== =================================================
byte  size  field
===== ===== =================================================
0     1     magic, unchanged
1     1     version, unchanged
2     2     body length in bytes before padding, little-endian
4     8     read identifier, unchanged
12    2     context the record was written to, little-endian
14    1     outcome byte
15    1     profile byte
16    2     delivered length of template read 0
18    2     delivered length of template read 1
20    12    UMI bytes in segment order, zero when unused
===== ===== =================================================

The outcome and profile bytes hold these fields.

====== ==== ============ ==================================================
byte   bits field        value
====== ==== ============ ==================================================
14     1:0  outcome      0 delivered, 1 delivered flagged, 2 dropped,
                         3 quarantined
14     4:2  route        0 assigned to a sample, 1 no barcode match,
                         2 ambiguous barcode, 3 unknown barcode pair,
                         4 failed the profile and sent to undetermined
14     5    one mismatch set when the lookup assigned the record to a sample
                         and a barcode of it matched at distance one
14     6    trimmed      set when a template read was trimmed
14     7    parity       set when a parity error quarantined the record
15     3:0  profile      profile number
15     4    quality      set when the mean quality test failed
15     5    no-calls     set when the no-call test failed
15     6    length       set when the length test failed
15     7                 0
====== ==== ============ ==================================================

The delivered length of a template read is its length after adapter trimming,
which is the number of its bases that carry data in the output. In mask mode
the bases behind it are still present as no-calls. The length is 0 for a
template read that the read structure does not have.

Read structure
--------------

The read structure (``RS_COUNT`` and ``RS_SEG0`` to ``RS_SEG7``) divides the
body into up to 8 segments in order, each a type and a length in bases.

==== ======== =======================================================
type name     on output
==== ======== =======================================================
0    template kept, trimmed against an adapter and tested by the profile
1    index    kept unchanged, matched against the barcode tables
2    UMI      moved into header bytes 20 to 31
3    skip     removed
==== ======== =======================================================

Template segments are numbered 0 and 1 in body order, and index segments are
index read 1 and index read 2. Software must keep these rules, which the
hardware does not check: at most 2 template, 2 index and 2 UMI segments,
index reads of 6 to 12 bases, at most 12 UMI bases in all, and 65 to 992
bases in all. A record is malformed unless its header's base count equals the
sum of the segment lengths.

Record output
~~~~~~~~~~~~~

The output body holds the kept template and index bases in input order.
Trimmed template bases are removed in cut mode and replaced by no-calls
(byte 0x00) in mask mode. The body is padded with zero bytes to a multiple of
32 bytes. A record never grows, and it occupies ``1 + ceil(body length / 32)``
beats in host memory.

Barcode matching
----------------

Each index read of length ``L`` is split into half A, its first
``ceil(L/2)`` bases, and half B, the remaining ``floor(L/2)`` bases. The key
of a half is its bases at 2 bits each, first base in bits 1:0, zero-extended
to 12 bits. A read within distance one of a barcode equals it exactly in at
least one half.

Each half has its own table (four tables: 1A, 1B, 2A, 2B) of 1,024 buckets of
4 slots (64 buckets in the reduced build). Each key has two candidate
buckets, one per mix:

* mix 0: ``x = (key * 0x9E3) mod 4096``, then ``x = x XOR (x >> 6)``
* mix 1: ``x = (key * 0x5A7) mod 4096``, then ``x = x XOR (x >> 6)``

The bucket is the low 10 bits of ``x`` (6 bits in the reduced build) and the
quotient is the remaining high bits. Both mixes are invertible, so
``(bucket, quotient)`` identifies the key.

A slot holds the following data bits, low bit first. ``Q`` is the quotient
width (2, or 6 in the reduced build) and ``I`` the barcode ID width (11, or 7
in the reduced build).

========== ======= ===================================================
bits       field   meaning
========== ======= ===================================================
0          valid   slot in use
1          choice  mix that placed the barcode (0 or 1)
2 .. Q+1   quot    quotient of the half under that mix
Q+2 ..     other   the barcode's other half, 2 bits per base, first
Q+13               base low, zero-extended to 12 bits
Q+14 ..    id      barcode ID
Q+13+I
========== ======= ===================================================

A slot has 27 data bits in both builds. A barcode of index read ``r`` is
stored twice: in table ``rA`` under its half A (with its half B as other),
and in table ``rB`` under its half B (with its half A as other), each time in
one of its key's two buckets with the matching choice bit.

Lookup. For each half of the read that contains no no-call, both candidate
buckets of its table are read. A slot hits when it is valid and its choice and
quotient equal the mix and quotient of the read's key for that bucket. For
each hit, ``d`` is the Hamming distance between the slot's other half and the
read's other half, where a no-call base of the read counts as a mismatch. The
number of barcodes within distance one is the number of hits in table A with
``d`` at most 1 plus the number of hits in table B with ``d`` equal to 1.
Exactly one is a match, two or more are ambiguous and none is no match. A
match at ``d`` equal to 1 is a one-mismatch match. A half with a no-call is
not looked up, so a read with no-calls in both halves has no match.

Capacity. A key reaches only its two buckets, so at most 8 barcodes of one
index read can share a half value. Software places barcodes with cuckoo
relocation and must reject a set that it cannot place. A set of barcodes
closer than distance three gives ambiguity for the reads between them, never a
guess, because both barcodes are counted.

Pair table
----------

The pair key is ``{ID1, ID2}`` (22 bits, 14 in the reduced build) with ID1 in
the high bits and ID2 zero when the run has one index read. The table has
1,024 buckets of 7 slots (64 in the reduced build) and two mixes:

* mix 0: ``x = (key * 0x2C9277) mod 2^22``, then ``x = x XOR (x >> 11)``
* mix 1: ``x = (key * 0x1A3E5B) mod 2^22``, then ``x = x XOR (x >> 11)``

In the reduced build the constants are taken modulo ``2^14`` and the shift is
7. The bucket is the low 10 bits (6) and the quotient the remaining 12 bits
(8). A slot holds valid (bit 0), choice (bit 1), quotient, the sample number
(12 bits, 8 in the reduced build) and the profile number (4 bits), low bit
first, 30 data bits (22 in the reduced build). A slot hits when valid, choice
and quotient match.

Routing is decided in this order.

#. A parity error in the record's index bytes, in a barcode bucket read for
   it, or in a pair bucket when both index reads matched, sends the record to
   the quarantine context.
#. An ambiguous index read sends it to undetermined with route ambiguous.
#. An index read with no match, or a run with no index read, sends it to
   undetermined with route no match.
#. Exactly one pair hit assigns it to the slot's sample and profile.
#. Otherwise it goes to undetermined with route unknown pair.

Records sent to undetermined are tested with the profile in
``UNDET_PROFILE``. A record quarantined at lookup keeps the route that the
lookup found, is not assigned to a sample, so its outcome bit 5 is clear, and
takes the profile in ``UNDET_PROFILE``. A record quarantined later keeps its
route and its bits 5 and 6.

Profiles and adapters
---------------------

There are 16 profiles. Each has ``K`` (0 to 64), a mean quality threshold
``Qm``, a no-call limit, a minimum length, a trim mode (cut or mask) and a
fail action (drop, flag, or send to undetermined). For each template read of
length ``N`` with ``K' = min(K, N)``:

* The quality test passes when the sum of the qualities of its first ``K'``
  bases is at least ``Qm * K'``.
* The no-call test passes when at most the no-call limit of its first ``K'``
  bases are no-calls.
* The length test passes when its delivered length is at least the minimum
  length.

``K`` equal to 0 makes the first two tests pass. A record fails when any test
fails for any template read.

Each template read is tested against one of two adapters (``ADAPTER_SEL`` bit
``r`` selects the adapter of template read ``r``). An adapter has up to 24
bases, a minimum overlap and a mismatch rate in mismatches per 256 bases. Its
bases are stored at 2 bits each, first base in the low bits, bases 0 to 15 in
``ADAPTER_LO`` and bases 16 to 23 in ``ADAPTER_HI``. At
start position ``p`` of a read of length ``N``, the overlap is
``L = min(A, N - p)`` for an adapter of ``A`` bases. Start ``p`` matches when
``L`` is at least the minimum overlap (and at least 1) and the number of
positions ``i < L`` where read base ``p + i`` differs from adapter base ``i``
is at most ``floor(L * rate / 256)``. A no-call base always counts as a
mismatch. The earliest matching start is the read's delivered length. With no
match, the read keeps its full length. An adapter of length 0 never matches.

Outcomes and counting
---------------------

Every record that passes the ingress checks has exactly one outcome and is
counted in exactly one context. Contexts 0 to 4,095 (0 to 255 in the reduced
build) are samples, context 4,096 (256) is undetermined and context 4,097
(257) is quarantine.

============ ========================= ================ ================
outcome      when                      written to       counted as
============ ========================= ================ ================
delivered    profile passed            routed context   passing
flagged      failed, action flag       routed context   failing
flagged      failed, action            undetermined     failing, in
             undetermined              (route 4 for a   undetermined
                                       sample record)
dropped      failed, action drop       not written      failing, in the
                                                        routed context
quarantined  parity error before or    quarantine       passing, in
             at commit                                  quarantine
============ ========================= ================ ================

A record that fails keeps the trim mode of the profile that tested it. An
undetermined record that fails with the action undetermined stays in
undetermined, flagged, and keeps its route. A
record quarantined before its rewrite is neither tested nor trimmed.
Quarantine overrides every other outcome.

Each context has six counters: reads passing, reads failing, one-mismatch
reads and trimmed reads (10 bits each), and Q30 bases and yield bases
(14 bits each). Yield counts the delivered template bases of a record that is
written (bases in front of the delivered length), and Q30 those of them with
quality 30 or more. A dropped record adds nothing to either. One-mismatch
reads count the records whose outcome bit 5 is set and trimmed reads those
whose bit 6 is set, dropped records and records with route 4 included.

When a counter reaches half its range (512 or 8,192) after an update, the
context's six counters are posted to the event ring and cleared together.
Host software adds the posted values. A drain command posts every non-zero
row and then a drain-done event.

Space-saving table
------------------

A 64-entry table estimates the most frequent index pairs among undetermined
records. A record updates it when it is counted in the undetermined context
with route 1, 2 or 3 (no match, ambiguous, unknown pair), whatever its
outcome. Records with route 4, and records quarantined at lookup or at commit,
leave it unchanged. Updates are applied one at a time in commit order.

The key is 48 bits, made of the four index half keys of the barcode section
with index read 1 half A in bits 11:0, half B in 23:12, index read 2 half A in
35:24 and half B in 47:36. A no-call base keeps its base bits, and an absent
index read gives zero. An entry holds valid, the key, a count and an error (16
bits each, saturating at 65,535), with one parity bit per byte.

The table keeps a minimum ``M`` and a 64-bit mask of the entries whose count
is ``M``. After reset and after the clear command every entry is invalid with
count and error 0, ``M`` is 0 and every mask bit is set. An update with key
``k`` works as follows.

#. If a valid entry holds ``k``, its count increases by one and its mask bit
   is cleared.
#. Otherwise the lowest-numbered entry whose mask bit is set takes ``k``, an
   error of ``M`` and a count of ``M + 1``, becomes valid, and its mask bit is
   cleared.
#. If the mask is now empty, ``M`` increases by one and the mask is set for
   every entry whose count equals the new ``M``.

Empty entries therefore fill in index order, and ties at the minimum are
broken toward the lowest entry number. A table window read of table 5 (entry
``TBL_INDEX``, 0 to 63) returns the entry between two updates. An update is
never seen in part. The clear command also takes effect between two updates.

Beside its stored copy, each entry keeps a search copy of its key, its
count and its valid bit, each with its parity. An update compares its key
with the search key of every entry at once, so its timing does not depend on
the keys. It reads the lowest valid entry whose search key is the record's
key, or when none is, the lowest masked entry, which it replaces. The
update's checks and the entries they cover are given below. A failing entry
is logged (source 15) with the record's sequence number, and the update then
goes ahead with fresh parity.

=========== ================================ ==================================
check       entries                          an entry fails when
=========== ================================ ==================================
search      every entry                      its search key fails a byte
                                             parity, or its valid bit fails
                                             its parity
read        the entry read, unless empty     a parity bit of its stored copy
            (valid 0 with good parity)       fails, its search count fails a
                                             byte parity, or its search key or
                                             count differs from the stored
                                             one, and a replaced entry also
                                             when its stored count is not
                                             ``M``
mask reload every entry but the one updated, its search count fails a byte
            when the mask empties            parity
=========== ================================ ==================================

From its search and read checks an update logs at most one entry, which is
the lowest-numbered entry that fails the search check, or else the entry read
if it fails. When the mask empties, it logs the lowest-numbered entry that
fails the mask reload check.

A window read checks the entry as an update checks the entry it reads,
except for the comparison with ``M``. It reports a failure in
``TBL_STATUS`` and logs it with sequence 0.

The following cases complete the rules above.

* Reset and the clear command also set every key to 0, so a window read of
  an entry that has not been filled since returns valid 0 and zero key,
  count and error.
* ``M`` saturates at 65,535 like the counts. When the mask empties with ``M``
  at 65,535, ``M`` stays there and the mask is set for every entry whose count
  is 65,535. A miss then takes a count of 65,535.
* A hit rewrites the entry with the record's key, its count increased and
  fresh parity on every byte. An upset count or error bit therefore stays in
  the entry with good parity, and an upset stored key is replaced.
* If more than one valid entry holds ``k`` in its search key, which only an
  upset can cause, the lowest-numbered one is updated.
* An upset of a search key can hide an entry from its own key, which is then
  counted in a second entry. An upset search key or valid bit is logged by
  every update until the entry is replaced or the table is cleared.
* A record quarantined at commit updates nothing, but its search checks and
  logs as above.
* A clear that takes effect in the cycle of an update's search or of its
  check ends the search as a miss. The update then takes entry 0 of the
  cleared table with count 1, and the search logs nothing.
* An update's log entry carries the record's sequence number. A window read's
  carries sequence 0.
* A window read or a clear that arrives while an update is in progress waits
  for the update to finish and never delays a record.
* A window read that meets a clear command returns the entry as it stood
  either before or after the clear, never a part of each.
* A window read of table 5 keeps ``TBL_STATUS.BUSY`` set at most three
  cycles longer than on a table without updates, whatever the record rate.
  Every cycle in which commit stalls during the read adds at most one
  cycle, and a clear command that takes effect during the read adds at most
  four.

The global counters obey ``RECORDS_IN = MALFORMED + DELIVERED + DROPPED +
QUARANTINED`` once the block is idle, where ``DELIVERED`` counts delivered and
flagged records. Summed over all contexts and all posted events, passing plus
failing equals ``RECORDS_IN - MALFORMED``.

Chunks
------

Every context owns at most one open chunk. A chunk is a region of host memory
of ``CHUNK_SIZE`` (4, 16 or 64 KiB), aligned to its size, taken from the
free-chunk ring. Records are packed into the open chunk at 32-byte
granularity in the order they commit, so a context's records appear in its
chunks in ingress order, and a record never spans two chunks.

* A record that fits is written at the chunk's fill offset.
* A record that does not fit closes the chunk and opens the next free chunk.
* A chunk that becomes exactly full, or that holds 1,023 records, closes at
  once.
* A record written across a 4 KiB boundary is written as two bursts.

When the free-chunk prefetch is empty, commit stalls and the stall backs up to
the stream port. No record is dropped for lack of a chunk.

A closed chunk is reported by a completion entry once every write to it has
its response. A completion never precedes any write response of its chunk,
and completions appear in the completion ring in the order of the chunks'
closes.

A chunk flush writes its completions in a fixed order. First come the open
chunks in context order (samples 0 to 4,095, then undetermined and
quarantine), then the prefetched chunks in the order in which they were read
from the free ring. A prefetched chunk whose row fails its parity check is
posted as free chunk corrupt instead of being returned.

Rings
-----

The block uses three rings in host memory. Each has a base address, a size of
``2^SIZE`` entries (``SIZE`` 1 to 15), a producer index and a consumer index.
Indices are free-running 16-bit counts, and entry ``n`` is at slot
``n mod 2^SIZE``. A ring is full when ``producer - consumer`` equals its size.

=========== ======= ========== ============= =============
ring        entry   written by producer      consumer
=========== ======= ========== ============= =============
completion  16 B    block      block         host
event       16 B    block      block         host
free chunk  8 B     host       host          block
=========== ======= ========== ============= =============

The block writes completion and event entries with a phase bit, bit 31 of
word 0, which is 1 on the first pass through the ring after reset or a set-up,
0 on the second and so on. Host software clears a ring to zero before it is
used and sees an entry as new when its phase bit has the expected value. The
block advances its producer index past an entry only after that entry's own
write response. A full completion or event ring stalls its producer. Two
entries that are ready together may be written in one beat.

A taken write to a ring's base or size register sets the ring up. A set-up of
the completion or event ring sets its producer and consumer indices to 0, so
the next entry goes to slot 0 with phase 1. A set-up of the free ring leaves
``FREE_PROD`` and ``FREE_CONS`` as they are. The block reads its next entry at
slot ``FREE_CONS`` mod the new size, and the host fills the new ring from slot
``FREE_PROD`` mod the new size.

The completion and event ring bases need only 16-byte alignment. A write is
always one 32-byte beat at a 32-byte aligned address, and its strobes mark
the 16-byte halves that it writes. With a base that is 16-byte but not
32-byte aligned, every entry is written alone, in its half of the beat, and
the other half is never written.

Completion entry, four little-endian 32-bit words:

==== ====== ===============================================
word bits   field
==== ====== ===============================================
0    15:0   context
0    23:16  flags: 0 corrupt context, 1 write error, 2 returned
            unused by a flush, 3 data parity error after commit,
            4 entry parity error in the ring unit
0    31     phase
1    31:0   chunk address, bits 31:0
2    15:0   chunk address, bits 47:32
2    31:16  records in the chunk
3    16:0   bytes used in the chunk
==== ====== ===============================================

Event entry: word 0 holds the type in bits 7:0, the context in bits 23:8,
the entry parity error flag in bit 24 and the phase in bit 31.

==== =================== ==============================================
type name                words 1 to 3
==== =================== ==============================================
1    counters            word 1 holds passing in 9:0, failing in 19:10
                         and one-mismatch in 29:20, word 2 trimmed in
                         9:0 and Q30 in 23:10, and word 3 yield in 13:0
2    counters suspect    the counter row as read, low bits first
3    drain done          none
4    write error         the address of the failed burst, bits 31:0 in
                         word 1 and bits 47:32 in word 2 bits 15:0, with
                         word 2 bit 16 set for a data parity error,
                         whether or not the write response also failed
5    free chunk corrupt  words 1 and 2 hold the prefetch row as read
6    free entry bad      words 1 and 2 hold the free-ring entry
==== =================== ==============================================

A prefetch row holds the chunk address bits 47:12 in its bits 47:12 and the
odd parity of those bits' bytes in bits 11:7 (bit ``7 + k`` covers address
bits ``8k + 19`` to ``8k + 12``, the last group shorter). Fields and words
that an event type does not list are 0. Returned-chunk completions, free-ring
events and drain-done events carry context 0, and errors that belong to no
record are logged with sequence 0.

While an entry waits in the ring unit, each of its stored bytes carries odd
parity, and a check byte (the XOR of the data bytes) is stored with its own
parity. When exactly one of these bytes fails its parity at a read, the entry
is restored and written correct, with flag 4 of a completion or bit 24 of an
event clear. When two or more bytes fail, that flag is set, and the entry's
other fields cannot be trusted. In both cases the row is logged (source 16).

Free-chunk ring entries are 8 bytes holding a chunk address. While ``RUN`` is
set, or a record waits for a chunk, the block reads the free ring whenever the
host's producer index is ahead and its prefetch has room, and it advances the
free ring's consumer index as entries arrive. Reads are 32-byte aligned beats,
so with a base or end that is not 32-byte aligned up to 24 bytes outside the
ring are read. The prefetch holds up to 258 chunks (256 in its FIFO and 2
staged for commit). An entry with bits 63:48 set or not aligned to the chunk
size is skipped, logged and posted as a free-entry-bad event. The FIFO keeps
each entry in the bank of its 8-byte lane in the read beat, and the entries of
a free ring of 2 occupy only two of the four lanes. With a free ring of 2
entries the prefetch therefore holds up to 130 chunks (128 in its FIFO and 2
staged).

Registers
---------

Registers are 32-bit words at the byte offsets below. Bits that a register
does not list read 0. A read of an unmapped offset returns 0 with SLVERR,
and a write to one is refused. Reset values are 0 unless the table says
otherwise.

=========== =================== ====== ========================================
offset      name                access description
=========== =================== ====== ========================================
0x000       ID                  RO     0x4D444B10, 31:8 ``MDK`` in ASCII, 7:4
                                       major version 1, 3:0 minor version 0
0x004       BUILD               RO     15:0 samples/16, 23:16 log2 barcode
                                       buckets, 31:24 log2 record-store rows
                                       (32-byte rows, 256 or 64 in the reduced
                                       build)
0x008       CTRL                RW (S) 0 RUN
0x00C       STATUS              RO     0 sweeps done, 1 idle, 2 quiescent, 3
                                       delivery stopped, 4 prefetch stopped, 5
                                       drain busy, 6 flush busy, 7 table window
                                       busy
0x010       CMD                 WO (S) 0 drain, 1 chunk flush, 2 resume, 3
                                       clear space-saving table
0x014       CHUNK_SIZE          RW (Q) 1:0 chunk size (0 4 KiB, 1 16 KiB, 2 64
                                       KiB)
0x018       UNDET_PROFILE       RW (I) 3:0 profile for undetermined records
0x01C       ADAPTER_SEL         RW (I) bit r selects the adapter of template
                                       read r
0x020       IRQ_STATUS          W1C    5:0 interrupt causes (see Interrupts)
0x024       IRQ_ENABLE          RW     5:0 cause enables
0x028       IRQ_COUNT           RW     15:0 entries per coalesced interrupt
0x02C       IRQ_TIMEOUT         RW     15:0 cycles, 0 disables the timeout
0x030       SCRUB_CTRL          RW     0 ENABLE (reset 1), 31:16 INTERVAL
                                       (reset 0)
0x040       RS_COUNT            RW (I) 3:0 number of segments, 0 to 8
0x044 + 4s  RS_SEG0..7          RW (I) 9:0 length in bases and 13:12 type of
                                       segment s
0x080 + 8p  PROFILE_W0          RW (I) 6:0 K, 13:8 Qm and 22:16 no-call limit
                                       of profile p
0x084 + 8p  PROFILE_W1          RW (I) 9:0 minimum length, 16 mask mode and
                                       25:24 fail action (0 drop, 1 flag, 2
                                       undetermined) of profile p
0x100 + 16a ADAPTER_LO          RW (I) bases 0 to 15 of adapter a
0x104 + 16a ADAPTER_HI          RW (I) 15:0 bases 16 to 23 of adapter a
0x108 + 16a ADAPTER_CFG         RW (I) 4:0 length in bases, 12:8 minimum
                                       overlap and 23:16 mismatch rate of
                                       adapter a
0x140       CPL_BASE_LO         RW (Q) completion ring base bits 31:0, 16-byte
                                       aligned
0x144       CPL_BASE_HI         RW (Q) 15:0 completion ring base bits 47:32
0x148       CPL_SIZE            RW (Q) 3:0 log2 entries
0x14C       CPL_PROD            RO     15:0 producer index, 0 after a set-up
0x150       CPL_CONS            RW     15:0 consumer index, 0 after a set-up
0x160       EVT_BASE_LO         RW (Q) event ring base bits 31:0, 16-byte
                                       aligned
0x164       EVT_BASE_HI         RW (Q) 15:0 event ring base bits 47:32
0x168       EVT_SIZE            RW (Q) 3:0 log2 entries
0x16C       EVT_PROD            RO     15:0 producer index, 0 after a set-up
0x170       EVT_CONS            RW     15:0 consumer index, 0 after a set-up
0x180       FREE_BASE_LO        RW (Q) free ring base bits 31:0, 8-byte aligned
0x184       FREE_BASE_HI        RW (Q) 15:0 free ring base bits 47:32
0x188       FREE_SIZE           RW (Q) 3:0 log2 entries
0x18C       FREE_PROD           RW     15:0 producer index, written by the host
0x190       FREE_CONS           RO     15:0 consumer index
0x1A0       RECORDS_IN          RO     records ended at the stream port
0x1A4       MALFORMED           RO     malformed records dropped at ingress
0x1A8       DELIVERED           RO     records written, flagged ones included
0x1AC       DROPPED             RO     records dropped by a profile
0x1B0       QUARANTINED         RO     records written to quarantine
0x1C0       ERRLOG_STATUS       RO     4:0 entries, 31:16 overflow count
0x1C4       ERRLOG_ENTRY        RO     4:0 source and 31:16 index of the head
                                       entry
0x1C8       ERRLOG_SEQ          RO     15:0 record sequence of the head entry
0x1CC       ERRLOG_POP          WO     any write removes the head entry
0x1D0       WRITE_ERROR_ADDR_LO RO     bits 31:0 of the address of the last
                                       failed write burst or ring write
0x1D4       WRITE_ERROR_ADDR_HI RO     15:0 bits 47:32 of that address
0x200       TBL_SEL             RW     2:0 table (0 to 3 barcode 1A, 1B, 2A,
                                       2B, 4 pair, 5 space-saving)
0x204       TBL_INDEX           RW     9:0 bucket
0x208       TBL_CMD             WO (S) 1 read, 2 write
0x20C       TBL_STATUS          RO     0 busy, 1 parity error on the last read
0x220 + 4w  TBL_DATA0..7        RW     slot w, all 32 bits kept as written. A
                                       table write stores the slot's data
                                       bits, and a table read returns them
                                       with the bits above them 0
=========== =================== ====== ========================================

The write error address is set when a ring write's error response arrives
or when a failed record burst retires. A ring write's address is that of its
32-byte beat. ``ERRLOG_ENTRY`` and ``ERRLOG_SEQ`` read 0 while the log is
empty, and a write to ``ERRLOG_POP`` then changes nothing.

Access classes: (S) is refused until the sweeps are done, (I) is accepted only
while the block is idle, and (Q) only while it is quiescent. A refused write
gets SLVERR and changes nothing. Writes to read-only registers are refused.
A write with some strobes low writes the whole word. A write with all strobes
low is never refused. It gets OKAY and changes nothing, also at a read-only or
unmapped offset and with a field value out of range. Write-only registers
read 0. The low address bits that a ring base's alignment requires are read
back as zero. ``TBL_SEL``, ``TBL_INDEX`` and ``TBL_DATA`` writes are refused
while the window is busy, and a ``TBL_CMD`` write is refused for a command
other than 1 or 2, a select above 5, or an index at or above the table's
bucket count. A field value outside its range (a ``K``
above 64, a chunk size of 3, a ring size of 0, a fail action of 3, an adapter
length above 24, a segment count above 8) is also refused with SLVERR. Table
window writes (``TBL_CMD`` 2) are accepted only while idle, and any window
command is refused while the window is busy.

The block is idle when the sweeps are done, ``RUN`` is clear and no record is
between the stream port and commit. It is quiescent when it is idle, no burst,
completion or event is outstanding, no chunk is open and the prefetch FIFO is
empty. While a write error stops delivery, a record that has committed but is
not yet written keeps the block from being idle, so a flush is refused until
resume.

Table window. Software writes ``TBL_SEL``, ``TBL_INDEX`` and, for a write,
the slot words in ``TBL_DATA0`` onward (slot ``s`` in word ``s``, data bits
as in the slot tables above), then ``TBL_CMD``. ``TBL_STATUS.BUSY`` clears
when the command is done, and a read's slot words are then in ``TBL_DATA``.
``BUSY`` is set by the time the ``TBL_CMD`` write response is given, so a
``TBL_STATUS`` read whose address is accepted in the cycle of that response or
later reads 1 until the command is done.
Parity is generated by the block on every table write. A read reports a
parity error in ``TBL_STATUS`` and returns the stored data bits.

The space-saving table (select 5) is read only, and a ``TBL_CMD`` write of 2
with select 5 or of an index above 63 with select 5 is refused. A read returns
the key bits 31:0 in ``TBL_DATA0``, key bits 47:32 in bits 15:0 of
``TBL_DATA1`` with valid in bit 31, and the count in bits 15:0 and the error
in bits 31:16 of ``TBL_DATA2``. The other words read 0.

Commands
--------

==== ================ ========================================================
bit  command          action
==== ================ ========================================================
0    drain            posts every non-zero counter row, then a drain-done event
1    chunk flush      closes every open chunk and returns every prefetched
                      chunk in a completion of zero records with the returned
                      flag, accepted only while idle
2    resume           restarts delivery after a write error and prefetch after
                      a read error
3    clear            empties the space-saving table
==== ================ ========================================================

A ``CMD`` write can set several bits, and the commands it carries start in the
same cycle. A write that sets the flush bit while the block is not idle is
refused whole, so none of its other commands starts either. A drain or flush
that has started reads as busy in ``STATUS`` to every read issued after its
write response, until it is done.

Interrupts
----------

``IRQ_STATUS`` has six causes. ``irq`` is high while any cause that is set is
also enabled in ``IRQ_ENABLE``.

==== ============ ===========================================================
bit  cause        set when
==== ============ ===========================================================
0    completion   ``IRQ_COUNT`` completions were written since the cause
                  was last set (0 counts as 1), or ``IRQ_TIMEOUT`` cycles
                  passed since the first completion not yet counted was
                  written
1    event        as completion, for event entries
2    error log    the error log is not empty (cleared only once it is empty)
3    write error  a write response was an error
4    read error   a free-ring read response was an error
5    malformed    a malformed record was dropped
==== ============ ===========================================================

Writing 1 to a status bit clears it.

An entry counts as written when the producer index passes it, which is 3
cycles after its write response at the earliest. The completion or event
cause is set in the cycle in which the producer index passes the entry that
reaches the count, or ``IRQ_TIMEOUT`` cycles after the producer index passed
the first entry not yet counted. ``irq`` follows ``IRQ_STATUS`` and
``IRQ_ENABLE`` by one cycle.

Errors
------

================================= ============================================
case                              action
================================= ============================================
bad magic, version or base count  record dropped, MALFORMED counted, beats
                                  discarded up to tlast
keep not all ones, tlast early or record dropped as malformed
late
parity error in index or template record quarantined, logged
bytes, record store or rewrite
parity error in a barcode or pair every record whose lookup reads the bucket
bucket                            is quarantined and the error logged, and
                                  the bucket stays as stored until software
                                  rewrites it
parity error in a context entry   record quarantined, an open chunk closed
                                  with the entry as read and the corrupt
                                  flag, the entry reinitialized and logged
parity error in a counter row     record quarantined, the row posted as
                                  counters suspect, cleared and logged
parity error in a prefetch row    row discarded, posted as free chunk corrupt
                                  and logged, and the next row used
free-ring entry misaligned or     entry skipped, logged, posted as free entry
above 48 bits                     bad
parity error in the rewrite key   record quarantined without a space-saving
queue                             update, logged
parity error after commit (write  logged, and a write error event with bit 16
buffer, tracker)                  set names the context and the burst's
                                  address. A single failed byte of a tracker
                                  entry's context or address is restored, so
                                  the event names the burst's own context
                                  and address. After a write buffer parity
                                  error, the completion of the burst's chunk
                                  carries the data parity flag.
parity error in a manager write   logged. A record burst is sent with its
queue entry                       length and every strobe low, and acts as a
                                  write buffer parity error. A ring write or
                                  release goes on unchanged.
parity error in a burst error     logged, and the flag reads as set, so the
flag row                          burst acts as a write response error
                                  (response flags, without the delivery
                                  stop) or as a parity error after commit
                                  (data parity flags)
parity error in a ring write      logged, and the ring write goes on
queue entry                       unchanged, but the failed address register
                                  may hold a wrong address if its response
                                  is an error
parity error in one byte of a     entry restored and written correct,
ring entry waiting in the ring    without its entry parity flag, and logged
unit                              at every write of the entry
parity errors in two or more      entry written with its entry parity flag,
bytes of a waiting ring entry     its fields not to be trusted, and logged
                                  at every write of the entry
write response error              logged, with the write-error interrupt.
                                  Delivery stops at a record boundary until
                                  resume. A failed record burst posts a
                                  write error event that names the context
                                  and the burst's address. A failed ring
                                  write posts no event and is written again
                                  after resume. The completion of the
                                  burst's chunk carries the write error
                                  flag.
read response error on the free   logged, read-error interrupt, prefetch stops
ring                              until resume. An error response of a read
                                  that an earlier error dropped is not
                                  logged.
================================= ============================================

Delivery stops one cycle after a write error response. A record burst whose
address goes valid in the cycle after the response or earlier is still
written, and so is the second burst of a record split at 4 KiB. No other
record burst is issued until resume.

A record burst with a write response error or a write buffer parity error
stays recorded until a completion of its context, the one of the burst's
chunk, leaves the burst tracker with the flags, and the record is then
cleared. Failures of up to 8 contexts are recorded apart.
Failures beyond those are recorded together, without their contexts, and
every completion that leaves the tracker while they are recorded carries
their flags. They are cleared when a completion of a chunk returned by a chunk
flush leaves with a good tracker entry, because a flush completes every open
chunk before it returns any. That completion still carries their flags. A
flush that returns no chunk leaves them recorded, and a reset clears every
record.

The error log holds 16 entries of source, index and record sequence, in arrival
order. Good records are numbered from 0 after reset, and the number wraps at
65,536. Reports in one cycle enter in the order of the sources' units (record
store, parser, adapter finder, barcode match, pair table, rewrite, contexts,
counters, manager, ring unit) within 10 cycles. A report that cannot enter,
because the log is full or its unit still has a report waiting, increments the
overflow count instead.

A record's lookup reports every barcode bucket and pair bucket that fails its
parity check, barcode tables in the order 1A, 1B, 2A, 2B and choice 0 before
choice 1 within a table. A write response error is logged with the sequence
number of the record that the burst carries. A ring write has no record and
is logged with sequence 0. Parity errors in the beat that the adapter finder
holds when its record is aborted as malformed are logged (source 3) with the
beat number, and the record stays malformed. Parity errors in the bytes of a
record that ends malformed carry the sequence number that the next good
record receives, because a malformed record gets none.

====== ========================== =============================
source location                   index
====== ========================== =============================
1      record store               row
2      index bytes                beat
3      template bytes             beat
4      barcode bucket             table in 11:10, bucket
5      pair bucket                bucket
6      rewrite output             write buffer row
7      context entry              context
8      counter row                context
9      write buffer               row
10     burst tracker              entry
11     prefetch FIFO              row
12     free-ring entry            ring slot
13     write response             tracker entry, or for a ring
                                  write the count of earlier
                                  write responses modulo 256
14     read response              ring slot
15     space-saving table         entry
16     ring entry store           row
17     rewrite key queue          row
18     manager write queue        row 0 to 7
19     burst error flags          row in 3:0, bit 4 response flags,
                                  bit 5 data parity flags
20     ring write queue           row 0 to 15
====== ========================== =============================

Integrity
---------

Every byte carries an odd parity bit from the stream port to the W channel.
Bytes that the block moves keep their parity, and bytes that it computes get
parity from the values that produce them. Parity is checked at the record
store output, on index and template bytes, at the rewrite output and on the W
channel. Every barcode, pair, context, counter, tracker and prefetch entry,
every key waiting for its record's commit, every ring entry waiting for its
write and every row of the manager's write queue, burst error flags and ring
write queue is stored with one parity bit per byte of data. An error found
before commit quarantines the record. An error found after commit is logged
and reported.

The manager's register files hold no record bytes. The kind and beat count of
a write queue entry, which decide the number of W beats, are kept in flops
outside the register file, so the W beats of every burst match its address
whatever upsets its row takes. The ring select and burst number of a ring
write queue entry, which decide the response that answers the ring write, are
kept in flops in the same way, and its row holds only the beat address. A
failed manager row therefore never changes a bus address, a burst length, the
number of W beats, the response that a ring write is matched with or the ring
that is told of its completion, and no burst crosses a 4 KiB boundary because
of it. A failed ring write queue row can change only the address that
``WRITE_ERROR_ADDR`` gives for a failed ring write. Two upsets in one byte
pass its parity check, as in every other store. A tracker entry keeps its kind
twice, and the first copy can also be restored from the entry's check byte, so
no two upsets in different bytes of an entry turn a burst into a completion or
back. A burst error flag row holds one parity bit per 8 flags. The error log
index of source 19 names the row, which is shared by both flag stores, and
whether the response flags (bit 4) or the data parity flags (bit 5) failed. A
row is logged once each time the tracker passes it.

Patrol scrub
~~~~~~~~~~~~

An upset in an entry that no record reads is found by the patrol scrub. It
starts when the sweeps are done and runs while ``SCRUB_CTRL.ENABLE`` is set.
Every ``4 * (INTERVAL + 1)`` cycles it takes a step, counted afresh from each
``SCRUB_CTRL`` write, in which each scrubbed RAM checks the parity of one
entry, in index order and wrapping. The scrub uses RAM cycles that records,
drains, window accesses and the sweeps do not use, so it never delays them.
The one exception is a context finding, which takes one commit slot as a
record of that context would, so a record waiting for commit starts 4 cycles
later. While the finding is in commit, which takes 7 cycles or more, the block
is not idle, and a write of the idle class in those cycles is refused. The
context scrub pauses while a chunk flush runs, because the flush reads every
context entry itself. The steps counted during the flush collapse into one
step after it, so a context pass takes longer than its stated time by the
length of the flush. A context finding that has not taken its commit slot
when a flush starts is dropped, the flush logs and reinitializes that entry
itself, and the scrub checks the same index again. A counter finding is posted through the event ring like
any counter post, so while the event ring is full it holds the commit of later
records until the host frees an entry. When ``ENABLE`` is cleared, steps that
were already counted may still run, up to three in the barcode and pair tables
and one in the other RAMs.

============== ================ ============ ================================
RAM            entries checked  full pass,   action on a parity error
                                INTERVAL 0
============== ================ ============ ================================
barcode tables every bucket of  4,096 cycles logged (source 4) and left as
               each of the four              stored, and every record whose
               tables, in                    lookup reads the bucket is
               parallel                      quarantined
pair table     every bucket     4,096 cycles logged (source 5) and left as
                                             stored, as above
contexts       0 to 4,095       16,384       as for a record read, an open
                                cycles       chunk closed with the corrupt
                                             flag and the entry
                                             reinitialized and logged
                                             (source 7)
counters       0 to 4,095       16,384       as for a record read, the row
                                cycles       posted as counters suspect,
                                             cleared and logged (source 8)
prefetch FIFO  rows that hold a 1,024 cycles logged (source 11), and the row
               chunk                         is discarded when it reaches
                                             the head
burst tracker  entries          1,024 cycles logged (source 10), and the
               outstanding                   entry acts as before when it
                                             retires
============== ================ ============ ================================

The pass times hold idle and with records at one per 4 cycles, because the
scrub of the barcode, pair, context and counter RAMs has a cycle of its own
in every 4-cycle frame, and the prefetch FIFO and tracker scrubs read in a
cycle in which the RAM's read port is free, which comes at least once in
every 4 cycles. The tracker scrub takes the read port in the fourth cycle of
its step if the port has not been free before. A drain takes the counter RAM's
scrub cycles, so the counter scrub pauses during a drain. A step already
under way when a drain starts completes first, so its finding is logged and
posted once before the drain's first read and is not posted again by the
drain. The scrub resumes at the next row after the drain. Scrub findings are
logged with sequence 0, and their index is the context, the FIFO row (0 to
255) or the tracker entry (0 to 255).

A bucket, prefetch row or tracker entry that the scrub finds bad stays as it
is until it is rewritten, so each of these scrubs remembers the index of its
last finding and does not log that index again until a different index is
found bad or that entry is written. A single bad bucket is therefore logged
once, and several bad buckets of one table each once per pass. A context or
counter finding reinitializes the entry, so every later upset is logged
again. A prefetch row found by the scrub is logged a second time, with the
free-chunk-corrupt event, when it is discarded at the head, and a tracker
entry found by the scrub a second time when it retires.

Where the scrub meets other requests on one entry:

* A lookup and the scrub read one bucket in different cycles. Both check
  it, so a bad bucket can be logged by both.
* A window read and the scrub use different spare cycles and both see the
  bucket as stored.
* A window write and the scrub also use different spare cycles, and a step
  that reads the bucket after the write checks the new contents.
* A context or counter row with a record or drain write pending is not
  checked by that step, because the pending write replaces it. The row is
  checked on the next pass.
* A context or counter finding is ordered with records through the same
  forwarding as a record update. A record committed after the finding sees
  the reinitialized entry. The corrupt completion comes before any
  completion that a later record causes, and the suspect post before any
  event that a later record causes. The two rings are written independently,
  so a later record's event can land before the corrupt completion.
* A record and the context scrub that reach one bad entry in the same frame
  are served in commit order, and the ports do not decide which comes first.
  Either order can occur. If the record reads the entry first, it is
  quarantined and its read logs the error. If the scrub comes first, the
  scrub logs the finding and the record sees the reinitialized entry. The
  error log's sequence number tells which happened.

Ordering and conflicts
----------------------

Records are never reordered. A context's records land in its chunks in
ingress order, and completions are written in close order. Where two requests
meet on one resource, the outcome is as follows.

================================== ==========================================
requests                           outcome
================================== ==========================================
table window write and a lookup    cannot meet, because window writes are
                                   accepted only while idle
table window read and a lookup     the read uses a spare RAM slot and returns
                                   the bucket as stored, and the lookup is
                                   not delayed
two records to one context         the second sees the first's update, also
                                   while its chunk closes with writes
                                   outstanding
drain and a record update          the drain reads each row in a spare slot
                                   after every earlier record update to it,
                                   and a record committed later is counted in
                                   the next post or drain
drain command while a drain runs   the command gets OKAY and is ignored, and
                                   the running drain posts one drain-done
                                   event
flush and a record                 a flush is accepted only while idle, so
                                   every earlier record has committed.
                                   ``RUN`` can be set while the flush runs.
                                   Records are then taken at the stream port,
                                   but none commits until the flush ends, so
                                   they land in chunks taken after it and
                                   their completions follow every completion
                                   of the flush.
flush command while a flush runs   no second flush starts. The write gets
                                   OKAY, or SLVERR in a cycle in which the
                                   flush's own completions leave the block
                                   not idle, and either can occur.
drain command while a flush runs   the drain starts and runs alongside the
                                   flush. Records held back by the flush are
                                   counted in this drain or a later post.
flush command while a drain runs   refused with SLVERR when issued after the
                                   drain command's write response, because
                                   the block is not idle while a drain runs.
                                   A flush written before that response can
                                   still be accepted, and then runs alongside
                                   the drain.
table window command and the       refused with SLVERR until the sweeps end
sweeps
full completion ring and event     independent, because completion-ring
writes                             writes have outstanding-burst slots
                                   reserved for them. A drain and a counter
                                   scrub step run on the commit schedule,
                                   which stops while commit is held (a
                                   completion ring kept full until the burst
                                   tracker fills, an empty free-chunk
                                   prefetch). Their events are then posted
                                   once commit moves again.
``CHUNK_SIZE`` or ring geometry    refused unless quiescent
write and open chunks
completion or event ring set-up    refused while a post waits to be written,
and a drain or counter scrub post  because the block is not quiescent. A post
                                   made in the cycle before the set-up write
                                   is taken does not count yet, and it goes,
                                   like every later post, to the new ring
                                   from slot 0 with phase 1. A set-up written
                                   before the write response of a drain
                                   command can still be taken, and that drain
                                   then posts into the new ring. No post goes
                                   to the old ring after a set-up.
ring set-up and a ``CPL_CONS`` or  cannot meet, because the register port
``EVT_CONS`` write                 applies a write only after the response of
                                   the previous one has been taken. A
                                   consumer index written after the set-up
                                   replaces its 0.
ring set-up and a read of that     the read returns the index before or after
ring's ``PROD`` or ``CONS``        the set-up. A read whose address is
register                           accepted in the cycle in which the
                                   set-up's write response is first
                                   presented, or later, returns the new
                                   index, which is 0 until an entry is
                                   written or the host writes ``CONS``.
ring set-up and interrupt          the set-up changes neither ``IRQ_STATUS``
coalescing                         nor the ring's coalescing. Entries written
                                   to the old ring that have not yet set the
                                   cause still count toward ``IRQ_COUNT``,
                                   and the ``IRQ_TIMEOUT`` that the first of
                                   them started runs on.
completion or event ring set-up    independent. The free ring keeps its
and the free ring                  indices, and the block reads no free-ring
                                   entry while it is quiescent. A
                                   free-chunk-corrupt or free-entry-bad event
                                   that the prefetch has raised and the ring
                                   unit has not yet written keeps the block
                                   from being quiescent, so the set-up is
                                   refused.
``RUN`` cleared in mid-record      a record whose first beat is taken by the
                                   cycle in which the write response of the
                                   ``CTRL`` write is first presented is taken
                                   whole, up to its tlast, and no record
                                   starts later
resume and an error response       an error response that arrives in the
                                   cycle in which the resume takes effect
                                   leaves its port stopped, and a later one
                                   stops it again
``IRQ_STATUS`` write and a new     a cause set in the cycle in which the
cause                              write clears it stays set, and the error
                                   log cause stays set while the log holds an
                                   entry
register read and write at the     served independently, as AXI4-Lite
same time                          allows, so the read can return the value
                                   before or after the write. Software that
                                   needs the new value waits for the write
                                   response.
space-saving update, window read   as given under Space-saving table
and clear command
``ERRLOG_POP`` write and a report  a pop frees its place for reports from
on a full error log                the next cycle on, so a report that
                                   reaches a full log in the cycle of the
                                   pop is counted as overflow
patrol scrub step and a lookup,    as given under Patrol scrub
window access, record, drain or
flush on one entry
================================== ==========================================

Protocol models
---------------

The delivery protocol and the commit pipeline were model-checked in Murphi (see
the protocol models chapter and ``make model``). The block follows the models'
decisions on the commit schedule, forwarding, chunk ownership, the free-ring
consumer index and the resume command. It differs on the tracker. A ring write
holds no tracker entry, only one of the 256 outstanding-burst slots, of which 4
are kept for completion-ring writes, so completions wait only for record bursts
and need no credit. A ring write that gets SLVERR is written again, to the same
slot with the same contents, after the resume command. It also differs on ring
writes in flight. The models allow one write per ring, and the block allows one
per 32-byte beat of a ring. A slot is not written again before the response of
the entry written there before it, and a consumer index that leads the producer
index, which happens when the host takes an entry before its response, counts
as an empty ring. The commit pipeline reads the scrub and the drain in other
cycles of the frame than the pipeline model, with the same ordering through
forwarding.
