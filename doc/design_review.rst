Design review
=============

The plan was reviewed before design by engineers who had no part in it. Each
row is a failing case they showed, the fix now in the design, and the test or
run that covers it. "Not yet covered" means that no test exercises the case
yet.

Findings
--------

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
     - not yet covered
   * - 2
     - Barcodes at distance two from each other share a read at distance one.
       If an upset slot were cleared by hardware, the read would be assigned to
       the other barcode.
     - high
     - A bucket that fails parity is never rewritten by hardware. Every record
       that reads it is quarantined until software rewrites it.
     - not yet covered
   * - 3
     - A context entry with 40 acknowledged records takes an upset. Clearing it
       would lose the chunk, and clearing a counter row would lose up to 511
       reads.
     - high
     - The chunk is closed with a completion that carries the entry as read
       and the corrupt flag, and the counter row is posted as suspect, before
       either is reinitialized.
     - not yet covered
   * - 4
     - An adapter in the last lanes of the final record before a pause is
       never evaluated, so the record never commits and the block never goes
       idle.
     - high
     - The beat holding a read's last base is evaluated at once, and every unit
       finishes a record without waiting for the next.
     - not yet covered
   * - 5
     - Two undetermined records 4 clocks apart both replace the same
       space-saving entry, because a 64-entry minimum search takes longer.
     - high
     - The table keeps the minimum count and a mask of the entries holding it,
       so a miss replaces an entry in one clock.
     - not yet covered (the table is not built)
   * - 6
     - A chunk size change while chunks are open makes the next run write past
       the old chunks. A ring geometry change misplaces queued entries.
     - medium
     - Chunk size and ring geometry are accepted only while quiescent, and a
       chunk flush reaches that state.
     - not yet covered
   * - 7
     - A pair bucket written at once after reset is erased by the clearing
       sweep, and a command issued then reads entries not yet cleared.
     - medium
     - Table writes and commands are refused with SLVERR until the sweeps are
       done, and the scrub starts after them.
     - not yet covered
   * - 8
     - One idle W cycle per burst limits ingress to about 92 percent for the
       acceptance record.
     - medium
     - W runs bursts back to back with no idle cycle, and two ready ring
       entries share a beat.
     - not yet covered
   * - 9
     - Holding 64 qualities per template read from tlast to the profile costs
       about 4,500 register bits and breaks the cell budget.
     - medium
     - The quality statistics are accumulated on the read pass, when the
       profile is known, and the header is written after the body.
     - not yet covered
   * - 10
     - A prefetch FIFO small enough for registers supplies one chunk per 7.8
       clocks at 768 cycles of read latency, below the 128-byte record rate.
     - medium
     - The prefetch FIFO holds 256 chunks in a 1R1W RAM.
     - not yet covered
   * - 11
     - A closed chunk's completion rode on the next chunk's first burst and
       waited for the free ring.
     - low
     - A completion takes a tracker entry of its own and needs no response.
     - not yet covered
   * - 12
     - Clearing the run bit in mid-record left a partial record that blocked
       idle.
     - low
     - The stream port stops after the current record's tlast.
     - not yet covered
   * - 13
     - A reset with bursts outstanding puts W beats and B responses out of
       step unless the host port is reset too.
     - low
     - The host port's interconnect is reset with the block.
     - not yet covered
   * - 14
     - A half key reaches only two buckets, so at most 8 barcodes can share a
       half and some 2,048-barcode sets cannot be placed.
     - note
     - The capacity rule is specified and host software rejects a set it
       cannot place.
     - not yet covered

Second review
-------------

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
     - not yet covered
   * - 16
     - With the completion ring full, event writes take the reserved tracker
       entries, and no completion can be written once the ring drains.
     - high
     - Tracker entries are reserved for completion-ring writes alone, and
       event writes use the common pool.
     - not yet covered
   * - 17
     - A write error on a chunk that is still open is forgotten by the time
       the chunk closes, so its completion looks good.
     - high
     - A write error is posted as an event naming the context and address
       ahead of the chunk's completion, and a completion queued behind the
       failed burst carries the write error flag.
     - not yet covered
   * - 18
     - A record moved to quarantine at commit keeps a header naming its
       original sample and outcome.
     - medium
     - Commit supplies the final context and outcome with the write command,
       and they are merged into the header as it leaves the write buffer.
     - not yet covered
   * - 19
     - A chunk flush with the free ring still full refills the prefetch FIFO
       and never reaches quiescence.
     - medium
     - With the run bit clear, a flush stops prefetch, waits for outstanding
       free-ring reads and returns their chunks too. Prefetch restarts with
       the run bit.
     - not yet covered (the flush is not built)
