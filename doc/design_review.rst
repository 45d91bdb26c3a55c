Design review
=============

Before design work started, the plan was reviewed by reviewers who had no
part in it and who were given only the requirements and the plan. Their task
was to break it. They worked concrete cases through the plan step by step,
among them operations that meet on the same state, full queues, and errors
and resets in mid-operation, recomputed its budgets, and reported only faults
that they could show with a failing case. The plan was fixed before design.
Later changes to the architecture were reviewed by reviewers who had no part
in the change, as the sections below state.

Each row gives the failing case, its severity, the fix or the reason for
none, and the test or run of this tree that covers it. Top-level runs are
named by their kind in ``mk/top.mk`` and ``mk/top_integrity.mk``, and unit
runs by their name in the unit test targets.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A 384-byte record at offset 3,840 of a 16 KiB chunk is one burst across
       a 4 KiB boundary, which AXI4 forbids.
     - high
     - A write that crosses a 4 KiB boundary is split into two bursts there,
       each with its own tracker entry.
     - top-level ``chunks`` runs (16 and 64 KiB, records across 4 KiB) with the
       AXI4 checker's 4 KiB assertion, and ``test-axw``
   * - 2
     - Barcodes at distance two from each other share a read at distance one.
       If an upset slot were cleared by hardware, the read would be assigned to
       the other barcode.
     - high
     - A bucket that fails parity is never rewritten by hardware. Every record
       that reads it is quarantined until software rewrites it.
     - ``test-bcm`` and ``test-pair`` (records that read an upset bucket are
       quarantined and the bucket is left as stored), top-level
       ``bucket_upset``, ``scrub_bucket``, ``scrub_pair``, ``scrub_meet`` and
       ``scrub_rewrite``, and the upset campaign (``make test-campaign``)
   * - 3
     - A context entry with 40 acknowledged records takes an upset. Clearing it
       would lose the chunk, and clearing a counter row would lose up to 511
       reads.
     - high
     - The chunk is closed with a completion that carries the entry as read and
       the corrupt flag, and the counter row is posted as suspect, before
       either is reinitialized.
     - ``test-ctx`` (upsets in context entries with open chunks and in counter
       rows), top-level ``context_upset``, ``counter_upset``, ``scrub_context``
       and ``scrub_counter``, and the upset campaign
   * - 4
     - An adapter in the last lanes of the final record before a pause is never
       evaluated, so the record never commits and the block never goes idle.
     - high
     - The beat holding a read's last base is evaluated at once, and every unit
       finishes a record without waiting for the next.
     - ``test-adp`` (adapter in the last bases of the final beat with no
       following beat) and the top-level ``actions`` runs, which end with the
       run bit cleared, an idle wait and register checks
   * - 5
     - Two undetermined records 4 clocks apart both replace the same
       space-saving entry, because a 64-entry minimum search takes longer.
     - high
     - The table keeps the minimum count and a mask of the entries holding it,
       so a miss replaces an entry in one clock.
     - ``test-cnt`` (two misses four clocks apart fill different entries, and
       the miss that empties the mask is followed 4 cycles later by a miss that
       takes the reloaded entry), top-level ``space_saving`` runs
   * - 6
     - A chunk size change while chunks are open makes the next run write past
       the old chunks. A ring geometry change misplaces queued entries.
     - medium
     - Chunk size and ring geometry are accepted only while quiescent, and a
       chunk flush reaches that state.
     - ``test-csr`` (quiescent interlock) and ``test-ctx`` (flush), top-level
       ``flush`` and ``idle_meet`` (chunk size and ring geometry writes
       refused while chunks are open)
   * - 7
     - A pair bucket written at once after reset is erased by the clearing
       sweep, and a command issued then reads entries not yet cleared.
     - medium
     - Table writes and commands are refused with SLVERR until the sweeps are
       done, and the scrub starts after them.
     - ``test-csr``, top-level ``sweep_meet`` (window commands and commands
       refused before the sweeps end) and every top-level run, which accesses the register
       port in the first cycle after reset and loads the tables after polling
       the sweep status
   * - 8
     - One idle W cycle per burst limits ingress to about 92 percent for the
       acceptance record.
     - medium
     - W runs bursts back to back with no idle cycle, and two ready ring
       entries share a beat.
     - ``make test-throughput``, which reports the W busy share beside the
       ingress acceptance
   * - 9
     - Holding 64 qualities per template read from tlast to the profile costs
       about 4,500 register bits and breaks the cell budget.
     - medium
     - The quality statistics are accumulated on the read pass, when the
       profile is known, and the header is written after the body.
     - top-level ``actions`` runs (profile tests on the read pass). The cell
       count is measured by ``make synth``
   * - 10
     - A prefetch FIFO small enough for registers supplies one chunk per 7.8
       clocks at 768 cycles of read latency, below the 128-byte record rate.
     - medium
     - The prefetch FIFO holds 256 chunks in a 1R1W RAM.
     - ``make test-throughput``, 128-byte run, with free-ring reads after up to
       768 cycles in the stress runs
   * - 11
     - A closed chunk's completion rode on the next chunk's first burst and
       waited for the free ring.
     - low
     - A completion takes a tracker entry of its own and needs no response.
     - ``test-ctx`` (empty free ring while a completion is due) and
       ``test-axw``
   * - 12
     - Clearing the run bit in mid-record left a partial record that blocked
       idle.
     - low
     - The stream port stops after the current record's tlast.
     - ``test-ing`` (run bit cleared in mid-record) and top-level
       ``run_stop``
   * - 13
     - A reset with bursts outstanding puts W beats and B responses out of step
       unless the host port is reset too.
     - low
     - The host port's interconnect is reset with the block.
     - top-level ``reset`` runs, with 47 to 64 bursts outstanding at reset and
       the host model reset with the block
   * - 14
     - A half key reaches only two buckets, so at most 8 barcodes can share a
       half and some 2,048-barcode sets cannot be placed.
     - note
     - The capacity rule is specified and host software rejects a set it cannot
       place.
     - ``test-model`` (an over-capacity barcode set is rejected)

Second review of the plan
-------------------------

A second round of the plan review gave rows 15 to 19.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 15
     - A prefetch row with a flipped address bit still opens a chunk, and the
       context then writes into memory the block does not own.
     - high
     - A row that fails parity is discarded before it can open a chunk and is
       posted as a corrupt free chunk, and the next row is used.
     - ``test-ctx`` (prefetch row upsets), top-level ``prefetch_upset`` and
       ``scrub_prefetch``, and the upset campaign
   * - 16
     - With the completion ring full, event writes take the reserved tracker
       entries, and no completion can be written once the ring drains.
     - high
     - Tracker entries are reserved for completion-ring writes alone, and event
       writes use the common pool.
     - ``test-axw`` (tracker and error runs) and the top-level ``rings`` and
       ``ring_full`` runs
   * - 17
     - A write error on a chunk that is still open is forgotten by the time the
       chunk closes, so its completion looks good.
     - high
     - A write error is posted as an event naming the context and address ahead
       of every later completion. The burst tracker keeps the failed context in
       one of 8 slots until a completion of that context leaves, however late
       the chunk closes, and that completion takes the write error or data
       parity flag. A failure that finds every slot taken sets a shared overflow, which
       flags every completion until a completion of a chunk returned by a flush
       leaves with a good entry.
     - ``test-axw`` (``errors`` runs with failed bursts that retire while their
       chunks are open, a clean completion of another context between and two
       failures of one context, and ``overflow`` runs with ten failed contexts
       for 8 slots and a flush that ends the overflow), top-level
       ``write_error``, ``write_error_open``, ``parity_open`` and
       ``write_error_contexts``, and the upset campaign for the data parity flag
       of write buffer upsets
   * - 18
     - A record moved to quarantine at commit keeps a header naming its
       original sample and outcome.
     - medium
     - Commit supplies the final context and outcome with the write command,
       and they are merged into the header as it leaves the write buffer.
     - ``test-axw`` (header bytes 12 to 14 replaced from the command) and the
       top-level ``context_upset`` run
   * - 19
     - A chunk flush with the free ring still full refills the prefetch FIFO
       and never reaches quiescence.
     - medium
     - With the run bit clear, a flush stops prefetch, waits for outstanding
       free-ring reads and returns their chunks too. Prefetch restarts with the
       run bit.
     - ``test-ctx`` (flush with the run bit clear, prefetch stopped,
       outstanding reads returned), top-level ``flush``

Protocol models
---------------

The Murphi models of the protocol models chapter found these cases in the
plan's delivery protocol.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 20
     - Event writes take the reserved tracker entries while a completion waits
       at the head for a full completion ring, and a drain then hangs delivery
       for good.
     - high
     - Ring writes take no tracker entry in ``mdk_axw``. Completion-ring writes
       have outstanding-burst slots of their own, and event writes use the
       common pool.
     - ``make model`` (delivery_reserve fails as expected, the chosen rule
       passes), top-level ``ring_full`` and ``tracker_full``, which writes a
       completion in the tracker's reserve
   * - 21
     - A completion-ring write answered with SLVERR twice, with a resume after
       each, piles retries up behind the waiting completion until the tracker
       is full.
     - high
     - As for row 20, retries of ring writes hold no tracker entry. A failed
       ring write is rewritten to the same slot after resume.
     - ``make model`` (delivery_retry), ``test-rng`` (ring_retry) and the
       top-level ``ring_retry`` run
   * - 22
     - A ring entry lands and is consumed before its SLVERR response, so the
       host's consumer index leads the producer index and a retry that tests
       for a full ring never issues.
     - medium
     - The retry of a failed ring write is not tested for a full ring. A
       consumer index that leads the producer index counts as an empty ring, a
       beat takes one write of its ring at a time, and no slot is written again
       before the previous entry's response.
     - ``make model`` (delivery_refull), ``test-rng`` (ring_taken) and the
       top-level ``ring_taken`` run
   * - 23
     - A drain that reads a counter row in the same frame as a record to that
       row, or a record that passes half range right after a drain of its row,
       loses or doubles counts.
     - medium
     - Drain reads and write-backs use their own slots of the frame and are
       forwarded with records from the youngest older write.
     - ``make model`` (commit_drain_early, commit_records_only), ``test-ctx``
       (drains racing records, checked by conservation) and top-level
       ``drain``

Review of the scrub, the space-saving table and the smaller units
------------------------------------------------------------------

The patrol scrub, the space-saving table, the four-slot rewrite unit, the
128-row write buffer, the adapter finder's per-read lane classes and the
parser's per-beat segment tags were reviewed from the specification, the
design chapter and the RTL by a reviewer who had no part in them. Rows 30 to
34 come from the same kind of review of the change to gated register groups
and reset.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 24
     - An upset clears the open bit of context 12, whose chunk is open. The bad
       entry is rewritten closed without a completion, and the open-chunk count
       never returns to zero, so the block is never quiescent again. A set open
       bit on a closed context lowers the count while another chunk is open.
     - high
     - Every entry keeps a copy of its open bit outside the parity bytes. A bad
       entry's open state comes from the copy when the open bit's own byte
       fails, and from the open bit otherwise.
     - ``test-ctx`` (open bit and copy upsets read by a record, the scrub and
       the flush)
   * - 25
     - The run bit is cleared with records still stored and a flush is written
       at once. The flush closes chunks while those records still commit, and
       with an empty free ring they wait for a chunk forever.
     - medium
     - A flush is accepted only while the block is idle.
     - ``test-csr`` (flush refused unless idle), top-level ``flush``,
       ``idle_meet`` and ``command_rules`` (a flush refused while a drain
       runs)
   * - 26
     - A record decided while a flush waits is logged with the flush's context
       index and sequence 0.
     - low
     - Only the flush's own close takes the flush index and sequence 0.
     - ``test-ctx`` (a bad record entry decided during the flush wait)
   * - 27
     - Lowering ``SCRUB_CTRL.INTERVAL`` below the running step count stops the
       steps until the count wraps, about 260,000 cycles.
     - low
     - A ``SCRUB_CTRL`` write restarts the step count.
     - top-level ``scrub_interval`` (interval 0xFFFF, then 0 while the count
       runs, and the context pass must still end within its pass time)
   * - 28
     - A record with more than 4 failing bucket reads is followed by another
       failing record within 8 cycles. The first record's unsent reports are
       replaced and counted nowhere.
     - low
     - ``mdk_bcm`` passes the number of replaced reports to the error log,
       which adds it to the overflow count.
     - ``test-bcm`` (8 bad buckets read twice 4 cycles apart) and ``test-csr``
   * - 29
     - A counter scrub finding with the event ring full holds every later
       record decision, although the scrub is meant to delay nothing.
     - low
     - Kept, because it keeps the suspect post ahead of any later post, and
       specified as an exception of the scrub.
     - ``test-cnt`` (a finding that waits while the ring is full)
   * - 30
     - The undetermined and quarantine contexts and their counter rows sit in
       registers. Without reset of their data and parity bits, the first
       undetermined record after power-up or a reset in mid-traffic reads
       random parity, is quarantined and closes a corrupt chunk.
     - high
     - Those entries are gated registers that keep their reset on every bit,
       parity included.
     - ``test-cnt`` and ``test-ctx`` from random initial state, top-level
       ``reset`` runs (reset in mid-traffic, then a second phase that sends
       undetermined records) and the upset runs (quarantined records after a
       start from random state)
   * - 31
     - The reset synchronizer starts at 0 in a random-state simulation, so the
       internal reset never has a falling edge. A gated register whose enable
       is low sees no clock edge and keeps its random value.
     - high
     - Every clock gate is open while the internal reset is asserted (its test
       input is driven by the reset).
     - ``test-lib`` (a gated register with its enable low is reset with the
       reset low from time 0), and every test from random initial state
   * - 32
     - SymbiYosys places every flop on the global clock, so a group written as
       a plain load on a gated clock loads on every step and the proofs cover
       another circuit.
     - high
     - ``mdk_greg`` has an enable view (``MDK_ENABLE_VIEW``) in which it is a
       register with a load enable on ``clk``.
     - ``make formal`` reads that view and fails if a latch or clock gate is
       left in the proved netlist
   * - 33
     - A testbench task writes a block input with a blocking assignment at the
       clock edge. A raw-clock flop takes it, a gated register behind the
       gate's latch does not.
     - medium
     - Every testbench drives block inputs with nonblocking assignments.
     - no test of its own. Every unit and top-level bench follows the rule, and
       no check enforces it.
   * - 34
     - A space-saving window read in several words could tear against an
       update.
     - note
     - A window read takes one whole entry from the register-file copy in one
       cycle, and waits while an update holds the read port.
     - ``test-cnt`` (window reads under traffic) and the top-level
       ``space_saving`` runs

Review of the integrity change
------------------------------

The change puts byte parity on the register files of the manager, the ring
unit, the rewrite unit's key queue and the prefetch marks, adds the tracker's
check byte and rebuilds the space-saving table in flops. It was reviewed from
the specification, the design chapter and the RTL by a reviewer who had no
part in it. Single upsets were worked through each new store while an entry
is written, waiting, read, read again and read while another row is written,
and together with write error responses, full queues, scrub steps and window
reads. None of the cases worked
through left the block without a flag. The two faults below were shown, each
with a test that failed on the RTL of that time. Both are fixed, and the
tests pass on this tree.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 35
     - Undetermined records commit in every 4-cycle slot (128-byte records at
       full rate that match no barcode) while the host reads the space-saving
       table. The write, key load, search, check and decision of consecutive
       updates take every cycle in which a window read may start, so
       ``TBL_STATUS.BUSY`` stays set for as long as every slot carries an
       update.
     - low
     - Fixed. The update holds the row's count and error for its decision,
       which frees the register-file port and the compare banks for one cycle
       of every slot. A window read starts in that cycle and answers within 6
       cycles with a record in every slot.
     - ``test-cnt`` (the ``window_busy`` run and the window stream phase of
       every seed, with the bound checked on every window read)
   * - 36
     - Bit 0 of the beat count takes an upset in both copies of a write queue
       entry. The second copy is used although it fails its check, and W
       carries 7 beats for an AWLEN of 6 beats, so every later burst is out of
       step with its address. The ring write queue takes its second copy in the
       same way.
     - low
     - Fixed. The write queue keeps kind and beat count, and the ring write
       queue keeps ring select and burst number, in flops loaded as the
       address is issued. The register files hold only fields whose upset
       gives flagged data or a flagged error address, so no upset changes the
       number of W beats or the response that answers a ring write.
     - ``test-axw`` (``wq_double``, ``wq_triple``, ``ring_q_double``,
       ``ring_q_triple``)

Repairs of the RTL
------------------

The faults below were found in the RTL after the reviews above, each with a
failing case, and repaired. Row 17 above gives the repair of the write error
flag.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 37
     - Software clears a completion ring of 4 entries and sets it up while
       ``CPL_PROD`` is 6. The producer index ran on from the old ring, so the
       next entry went to slot 2 with phase 0, the phase of the second pass,
       and the host took the cleared slots 2 and 3 as new entries. With
       ``CPL_CONS`` 254 and ``CPL_PROD`` 271 set up to a ring of 4, the ring
       unit's overfill check failed in the set-up cycle, because it compared
       the old producer index with the new size and consumer index.
     - high
     - A set-up of the completion or event ring clears its consumer index and
       pulses a restart that clears its producer index, so the first pass of
       the new ring starts at slot 0 with phase 1. The queue does not restart,
       so the second entry of a pair is read from the next queue slot. A
       free-ring event still on offer counts against quiescence. The ring
       unit's checkers take the producer index as 0 in the restart cycle.
     - ``test-rng`` (the ``clean`` run ends with nine set-ups, among them the
       overfill case, producer indices in an odd pass of the new size,
       base-only set-ups, a base 16 bytes past a beat and counter events at and
       after the set-up edge), ``test-csr`` (restart pulses, refused set-ups,
       the free ring's indices, quiescence with a free-ring event on offer,
       index reads that meet a set-up), the ring unit proof of ``make formal``
       with set-ups, and top-level ``ring_setup`` (seeds 1 to 5)
   * - 38
     - A 64 KiB chunk takes up to 2,048 records whose templates are cut to
       nothing, each a 32-byte header. The 10-bit record count of the context
       entry wraps at the 1,024th record, and the completion reports 1,024
       fewer records than the chunk holds.
     - high
     - A chunk closes as full when it holds 1,023 records (``MDK_RECS_MAX``),
       and its completion reports the fill that its last record leaves, not
       the chunk size.
     - ``test-ctx`` (1,030 header-only records each to a sample, the
       undetermined and the quarantine context, and the limit reached together
       with an exactly full chunk and with one unit left) with the context
       checker's rule that an open entry stays below the limit, and top-level
       ``records_limit``
   * - 39
     - A drain post in slot d is on offer while the ring unit is not ready, and
       a record brings another row to half range. Its post, loaded into slot a
       or b, replaces the offer before the ring unit takes it, against the
       valid/ready handshake.
     - low
     - One flop (``cnt_evt_d_held``) marks slot d as offered and not taken.
       While it is set, slot d keeps the offer and slots a and b wait behind
       it.
     - ``test-cnt`` (every entry not taken is offered again unchanged, and the
       ``drain_post_hold`` phase holds the drain's first post while a record
       brings another row to half range), the counter checker's
       ``a_evt_stable`` and ``a_evt_held_valid``, and top-level
       ``drain_posts`` (seeds 1 to 3)
