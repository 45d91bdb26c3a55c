Protocol models
===============

The delivery protocol of ``mdk_ctx``, ``mdk_axw`` and ``mdk_rng`` is checked
with two Murphi models. The message model (``dv/murphi/delivery.m``) follows
every chunk from the free ring through a context, the burst tracker and the
completion ring back to the host. The pipeline model (``dv/murphi/commit.m``)
runs the commit schedule clock by clock, with the context and counter
read-modify-write, forwarding, chunk close and open, the drain and the scrub.
``make model`` runs both with Rumur outside CI. Every counterexample has a
directed test.

Message model
-------------

The block side commits records, prefetches free chunks, keeps the burst
tracker and writes both host rings. The host side answers reads and writes
in order, lands ring writes, takes ring entries by their phase bit, returns
chunks to the free ring, starts a counter drain and gives the resume command,
each on its own schedule. AW and its W beats travel as one message. One read
returns one free-ring entry.

================================ ================== =========================
item                             model              full size
================================ ================== =========================
contexts                         2                  4,098
chunks                           3                  set by host software
chunk size                       2 units            4, 16 or 64 KiB
4 KiB boundary                   every unit         every 4 KiB
record length                    1 or 2 units       128 to 1,024 bytes
burst tracker                    3, 1 reserved      256
completion queue (credits)       1                  see Decisions
prefetch FIFO                    2, or 1 in some    256
free ring                        2                  software's choice
completion ring                  2, or 1 in some    software's choice
event ring                       1                  software's choice
events per drain                 2                  one per counter, and done
================================ ================== =========================

The runs that use the smaller sizes are listed under Results. A 2-unit record
at offset 0 is split into two bursts and fills its chunk. A 2-unit record at
offset 1 does not fit and closes the chunk first. The tracker entries and the
ring entries are checked by the host side as they arrive, so an entry that the
receiving side does not expect fails an assertion.

Write errors are kept as one flag per chunk. The model checks the following
properties:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - property
     - check
   * - ownership
     - Every chunk is on the free ring, in a read, in the prefetch FIFO, open
       in one context, closing, queued, written or with the host, and the
       block's structures agree with that state.
   * - writes only to owned chunks
     - A record burst is issued only while its chunk is open in its own
       context.
   * - completion after its writes
     - A completion leaves the tracker and reaches the host only with no
       write of its chunk outstanding.
   * - bytes and records
     - The host compares each completion with the bursts that it received
       for the chunk.
   * - error flag
     - A completion is flagged exactly when a burst of its chunk failed.
   * - order
     - Bursts arrive at contiguous offsets in their chunk, and the
       completions of a context arrive in the order in which its chunks were
       opened.
   * - AXI rules
     - No burst crosses 4 KiB, and B matches the oldest write without a
       response.
   * - ring bounds
     - The block never has more entries written or in flight than the ring
       holds.
   * - deadlock
     - A state with no enabled rule fails. From every state the block can
       reach a state with nothing queued, nothing in the tracker and no
       error pending.

Faults are injected one at a time. An error response or a corrupt free-ring
entry is allowed only when the previous one has been resumed and its chunk's
completion has been checked by the host. Later faults can follow, so repeated
failures of one ring write are covered.

Pipeline model
--------------

The context RAM and the counter RAM are single-port, and every cycle belongs
to one slot of a four-cycle frame.

==== ========================== ==========================================
slot context RAM                counter RAM
==== ========================== ==========================================
0    record read                record read
1    record write-back          record write-back
2    scrub read                 drain read, or scrub read with no drain
3    idle                       drain write-back
==== ========================== ==========================================

Each operation reads in its slot and passes fixed stages, counted in cycles
from its read.

========= ======= ======= ========== ============
operation read    forward result     write-back
========= ======= ======= ========== ============
record    0       1       4          5
drain     0       2       3          5
========= ======= ======= ========== ============

At the forward stage an operation takes the result of the youngest older
operation that has a write pending to the same row, or the RAM data when
there is none. The context entry is forwarded only from records, and the
counter row from records and drains. A result is visible to a forward stage
in the cycle in which it becomes valid. A record started 4 clocks after a
record to the same context therefore takes that record's entry, and a drain
started 2 clocks after a record takes the record's counter row.

The model has 2 contexts and 4 chunks of 3 units with a 4 KiB boundary every 2
units. Records are 1 or 2 units long. One counter per context holds 0 to 3 and
is posted and cleared when an update reaches 2. The tracker has room for 6
entries, the prefetch FIFO holds 2 chunks and the event ring 2 entries. A
record or drain operation starts only when it can finish without a stall (see
Decisions). The environment supplies records, free chunks, tracker retirement,
event writes and the drain command at any time. The model checks that
forwarded values are valid when they are used, that every burst and completion
is right for its chunk (as in the message model), that the counter updates of
a context are posted or held exactly once, that no RAM is accessed twice in
one cycle and that a waiting record can always start.

Decisions
---------

The following rules were decided while the models were written. The block
follows them with two exceptions. Rules 1 to 3 are replaced by the
outstanding-burst slots and the ring writes in flight that the interface
specification gives in its section on the protocol models. The failed-chunk
list of rules 7 and 9 is replaced by a table of 8 failed contexts in the
burst tracker, which keeps each failure until a completion of its context
leaves the tracker, flags that completion and posts the write-error event
ahead of it, as the burst tracker section of the design chapter describes. No
failed open chunk is treated as full, and the overflow bit of rule 9 clears
when a completion of a chunk returned by the flush leaves the tracker with a
good entry.

1. A chunk's completion is placed in the tracker only with a completion
   credit. The credits equal the depth of the completion queue in
   ``mdk_rng``, and a credit returns when the completion's ring write gets
   OKAY. A completion at the tracker head therefore never waits, and the head
   never blocks answered writes behind it. The depth must cover the chunks
   that close within one write-response latency.
2. One tracker entry is reserved for completion-ring writes. Record bursts,
   completion entries and event-ring writes use the remaining entries, and a
   completion-ring write may use any entry. With the credits above, the
   reservation only bounds the wait of a completion write.
3. The ring unit has one write in flight per ring. A ring write that gets
   SLVERR is written again after resume, to the same slot with the same
   phase and contents. The retry is not tested for a full ring.
4. A ring is full when its issue index (the producer index plus the write in
   flight) minus the consumer index equals its size. The producer index is
   published only after the entry's OKAY. The host can take an entry as soon
   as it lands, before the response, so its consumer index can lead the
   published producer index by one.
5. A SLVERR on any write stops delivery. No record is written and no ring
   write is issued until resume. Bursts already issued complete, chunks that
   cannot take the next record are still closed, and completions still move
   from the tracker to the completion queue.
6. The bursts of one record are issued together, and a split record reserves
   both tracker entries first. Delivery therefore stops at a record boundary.
7. A record burst that fails puts its chunk in the failed-chunk list of
   ``mdk_axw``. A completion takes the write-error flag
   (``MDK_CPLF_WRITE_ERROR``) when it leaves the tracker head if its chunk is
   in the list, and the entry is then freed. A failed chunk that is still
   open is treated as full, so the next record to its context closes it.
8. Each failing record burst posts one write-error event
   (``MDK_EVT_WRITE_ERROR``) naming the context and the address of the failed
   burst, after resume.
   The event is not ordered against the chunk's completion, whose flag is
   authoritative.
9. The failed-chunk list holds 8 entries. A failing burst whose chunk does
   not fit sets an overflow bit. While it is set, every completion leaving
   the tracker is flagged. A chunk flush closes every open chunk, and the bit
   clears when the last completion placed by the flush leaves the tracker.
   This fallback is not modeled.
10. One resume command clears both the write-error and the read-error stop.
    It is accepted at any time, with writes still outstanding, and a later
    error stops delivery again.
11. The prefetcher advances its free-ring consumer index when the read data
    returns, not when the read is issued, so the host never rewrites an entry
    that is being read. A read error drops the later reads in flight, and
    after resume the prefetcher reads again from its consumer index.
12. A corrupt free-ring entry is skipped and posts a corrupt-entry event.
    While the event queue is full the read data is held on the R channel.
13. A record reserves three tracker entries (at most two bursts and a close),
    one prefetched chunk and one event slot at its start, and
    returns the unused ones at its result. A drain operation reserves one
    event slot.
14. The drain takes its forwarded counter row two cycles after its read. One
    cycle is too early, because the record that started in slot 0 of the same
    frame has no result yet.
15. Record write-back is in slot 1, five cycles after the read. At four
    cycles it would meet the next record's read in slot 0.

Counterexamples and directed tests
----------------------------------

Each run in the table below changes one rule and must fail. Its failing case
is also a directed test, named in parentheses, which must pass with the rules
above.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - run
     - failing case
     - directed test
   * - delivery_reserve
     - Event writes may take the reserved entry, and there are no credits. A
       completion waits at the tracker head for the full completion queue,
       two event writes take the remaining entries, and the queued completion
       can never get an entry.
     - Hold the completion ring full, close a chunk so that its completion
       waits, start a counter drain, then let the host take entries. Every
       completion and event arrives (top-level ``ring_full`` and
       ``tracker_full``).
   * - delivery_retry
     - The reserved entry without credits. A completion-ring write gets SLVERR
       twice, and each answered write stays behind the next completion at the
       tracker head until the tracker is full.
     - Answer the completion-ring writes of one chunk with SLVERR twice in a
       row while a second chunk closes, resume after each error, then answer
       OKAY. Both completions arrive (``test-rng`` and top-level
       ``ring_retry``).
   * - delivery_refull
     - The retry is tested for a full ring. The host takes an entry that
       landed before its response, the response is SLVERR, and the consumer
       index leads the producer index, so the ring looks full forever.
     - Land a completion entry, let the host take it, answer its write with
       SLVERR and resume. The entry is written again and delivery goes on
       (``test-rng`` and top-level ``ring_taken``).
   * - commit_drain_early
     - The drain forwards one cycle after its read, before the record in
       slot 0 of the same frame has a result.
     - Commit a record to context k and start a drain whose sweep reads row k
       in the same frame. Posted and held counts equal the records counted
       (``test-ctx``, drains that meet records on the rows they read).
   * - commit_records_only
     - Counter rows are forwarded only from records. A record after a drain
       of the same row takes the value from before the drain and posts it a
       second time.
     - Drain row k, then commit a record to k in the next frame that passes
       half range. The drained value is posted once (``test-ctx``, as
       above).
   * - commit_no_forward
     - Context entries are not forwarded. A record 4 clocks after a record to
       the same context reads a stale entry.
     - Records to one context 4 clocks apart while its chunk closes, with
       writes outstanding (top-level ``chunks``).
   * - commit_write_early
     - Record write-back four cycles after the read meets the next record's
       read.
     - No stimulus of its own. The counter unit's checker flags a record
       write-back in a record read cycle (``a_write_slot``) in every test.

Results
-------

``make model`` gave the following with two checker threads, in about eight
minutes including the C compiles. State counts are after symmetry reduction.
Times are for the checker alone and include the liveness pass. A run that
passes its five-minute limit fails, and so does an expected counterexample
that is not found.

.. list-table::
   :header-rows: 1
   :widths: 20 44 12 8 16

   * - run
     - scope
     - states
     - time
     - result
   * - delivery_normal
     - No faults, one drain, completion ring of 2.
     - 1,013,028
     - 45 s
     - pass
   * - delivery_write
     - Write faults with error events, ring writes land at their response,
       completion ring of 1, prefetch FIFO of 1.
     - 2,314,376
     - 88 s
     - pass
   * - delivery_landing
     - Write faults, ring writes may land before their response, no error
       events, completion ring of 1, prefetch FIFO of 1.
     - 450,348
     - 16 s
     - pass
   * - delivery_read
     - Read errors and corrupt free entries, completion ring of 1.
     - 1,400,004
     - 62 s
     - pass
   * - delivery_no_credit
     - As delivery_normal, without credits.
     - 2,103,704
     - 92 s
     - pass
   * - delivery_reserve
     - Event writes take the reserved entry, without credits.
     - stops early
     - 3 s
     - deadlock found
   * - delivery_retry
     - As delivery_landing, without credits.
     - stops early
     - 1 s
     - deadlock found
   * - delivery_refull
     - As delivery_landing, with the retry tested for a full ring.
     - stops early
     - 0 s
     - deadlock found
   * - commit_schedule
     - Schedule and stages above.
     - 1,128,285
     - 23 s
     - pass
   * - commit_drain_early
     - Drain forward at 1 and result at 2.
     - stops early
     - 0 s
     - assertion fails
   * - commit_records_only
     - Counter rows forwarded from records only.
     - stops early
     - 1 s
     - assertion fails
   * - commit_no_forward
     - No forwarding of context entries.
     - stops early
     - 0 s
     - invariant fails
   * - commit_write_early
     - Record write-back at 4.
     - stops early
     - 0 s
     - assertion fails

What the models leave out
-------------------------

The sizes above are the smallest at which the requests meet. With every fault
kind, the drain and a completion ring of 2 in one run, the message model
passed 17 million states without finishing in ten minutes, so each delivery
run is cut down as its scope says. Write faults are checked once with ring
writes that land early and once with error events, never both in one run, and
only one drain is started per run. Events are tokens, so their contents are
not checked.

The message model does not contain the chunk flush or its zero-record
completions, counter posts from records, interrupts, parity errors and
quarantine, the failed-chunk list overflow, two ring entries sharing one
beat, more than one write in flight per ring, four free-ring entries per
read beat, or reset.

The pipeline model has one counter per context and no parity errors, so the
scrub only reads and its checks are limited to slot use. It has no write-error
handling and no chunk flush. With two contexts, two drain operations on the
same row are never closer than two frames, so a drain write that lands
between a later drain's read and its forward stage is not exercised. The
tracker, the event ring and the prefetch path are counters fed by the
environment.
