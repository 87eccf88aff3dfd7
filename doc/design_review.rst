Balcony-SLC design review
=========================

The plan was reviewed before design work began. Reviewers who had no part in
the plan received the requirements and the plan, worked concrete cases
through it step by step and recomputed its budgets, and reported only faults
that they could show with a failing case. Every finding was fixed in the plan
or answered with a reason, and the fixes are part of the architecture.

Later changes to the architecture get the same review.

The last column names the tests and runs that cover each finding. Top-level
tests are given by their ``+TEST`` name and unit tests by their name in the
test list. Each is marked as existing or planned. Findings on units that
this build does not contain (relocation, the decoupled build and
maintenance) are marked as such, and their tests come with those units.
Every test named here as existing is in ``make test`` and passes there, and
the protocol models pass in ``make model``.

Ordinary operation
------------------

.. list-table::
   :header-rows: 1
   :widths: 7 33 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - OP-1
     - A full-line write miss to X allocates MSHR m, which is freed two
       cycles later. A read of X sees the lock at S6 but is pushed into the
       retry FIFO at S8 after the release, and waits for an event that has
       already happened. The retry head blocks for ever.
     - serious
     - Retry readiness is a level test of the holder's current locks, made
       at the push and in every cycle.
     - Top-level ``op1`` and unit ``sctl_directed``: full-line write miss,
       then a read of the line in the next cycle and no later traffic, within
       the watchdog bound. Both exist. The pipeline model confirms the fix.
       A full-line write miss takes no MSHR in the built design, so the case
       now needs another holder released between S6 and S8, and the level
       test covers every holder.
   * - OP-2
     - Two partial writes to one resident line run their read-merge-writes
       in consecutive cycles. The second reads before the first's write
       lands, and an acknowledged write is lost. A read right behind a merge
       returns old data.
     - serious
     - Same-location interlock in the data pipeline. A merge takes two
       slots. The ECC correction write obeys the same rule.
     - Top-level ``op2`` and unit ``sdat_op2_s1``: partial writes from two
       ports to one line behind a backed-up data pipeline, then reads. Both
       exist.
   * - OP-3
     - A miss on X evicts dirty V. While V's writeback is in flight, a
       non-allocating write to V sends a second downstream write, and the
       memory reorders the two IDs so the old data lands last. Reinstalling
       and evicting V again gives the same result.
     - serious
     - Writeback trackers lock V's line address until B returns.
     - Top-level ``op3``: dirty eviction of V, a write-around and a
       full-line write of V while memory reorders IDs, and a second
       eviction. Unit ``sctl_random`` has requests meet the lock of a queued
       victim. Both exist.
   * - OP-4
     - A 16-beat Device read returns on master 0 while slices 1 to 3 return
       hits to port 0. With a round-robin ROB write port, pass-through beats
       that the always-high RREADY cannot stall are dropped.
     - serious
     - Pass-through beats take the ROB write port with strict priority.
     - Top-level ``op4``: 16-beat and 8-beat pass-through reads among read
       hits on one port. Unit ``port_pass_mix``. Both exist.
   * - OP-5
     - A long Device write holds downstream W on master p until its WLAST
       arrives upstream. Slice p's writebacks queue behind it and S0
       admission stops. A master whose W waits on its own read from slice p
       deadlocks.
     - serious
     - Store and forward. The AW goes downstream only when the whole burst
       is in the 8 KiB port write buffer.
     - Top-level ``op5``: a 256-beat pass-through write with W gaps beside
       dirty misses in the same slice. Unit ``port_pass_long``. Both
       exist.
   * - OP-6
     - The data-op queue is not credited, so S8 can block.
     - minor
     - Two data-op entries are reserved at S0 for every admitted op.
     - Assertion in the slice-control checker that the data-op queue is
       never found full, run by every ``sctl_`` unit test and
       ``slice_smoke``. Unit ``sctl_random`` requires admission to stop at
       the data-op credits. Top-level ``rnd`` and ``rnd_err`` show no stall
       at the ports. All exist.
   * - OP-7
     - A non-cacheable access to a line that is dirty in the cache sees or
       leaves stale data.
     - minor
     - The interface specification states the outcome. Software cleans or
       invalidates first.
     - Top-level ``mixed``, against the outcomes of the interface
       specification. Exists.
   * - OP-8
     - With one replay at a time, the retry FIFO drains at one entry per
       nine cycles.
     - minor
     - Ready entries replay back to back. A younger same-line replay behind
       a failed one is squashed.
     - Unit ``sctl_hot``: many requests on few lines, reporting the peak
       retry occupancy and requiring squashed replays. Top-level ``op8``:
       2,000 requests on four lines, reporting the mean completion time.
       Both exist.
   * - OP-9
     - A 256-beat pass-through read that needs all 128 ROB lines starves
       under first-come reservation.
     - minor
     - Reservations are granted in acceptance order.
     - Top-level ``op9``: 256-beat and 128-beat pass-through reads among
       read traffic on one port. Unit ``port_pass_long``. Both exist.

Limits, errors and mode changes
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 7 33 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - LE-1
     - A partial write miss is acknowledged once it is in the MSHR. Its fill
       then returns SLVERR, and the invalidating pass drops the acknowledged
       bytes.
     - serious
     - The merge buffer leaves as a masked downstream write before the line
       is invalidated. Only an error on that B loses data, and it is
       reported.
     - Top-level ``err_fill``: SLVERR on the fill of a partial write miss,
       the write-out with ID 0x41, then a read of the bytes. Unit
       ``sdat_fill_error_s1``. Both exist.
   * - LE-2
     - A dirty victim with an uncorrectable error is dropped, and the next
       read returns stale memory data with OKAY. In the skewed build a
       relocation write recomputes ECC and erases the poison of a moved
       dirty line.
     - serious
     - Poisoned-line table of 8 entries per slice. Poison flags travel
       through the swap buffer and writeback staging. A clean line in motion
       is refetched.
     - Top-level ``ecc`` and unit ``sdat_dirty_double_s1``: double-bit
       error in a dirty victim, then reads (SLVERR). Both exist. The line in
       motion needs relocation, which this build does not contain.
   * - LE-3
     - A clean line holds a latent double-bit error. Read R0 commits, then
       full-line write W1 commits. R0's data op finds the error and is sent
       back, W1 writes, and R0's refetch overwrites W1.
     - serious
     - The data pipeline holds while the line is refetched in place, and
       each data op carries the dirty state its commit saw. Sending ops back
       was rejected, since it needs retry slots after S8 and adds a lock
       race. The hold keeps order, and the event is rare. It is built as a
       squash of the failing op and the ops behind it in the data pipeline,
       which then run again from the data-op queue.
     - Top-level ``ecc`` and unit ``sdat_clean_double_s1``: double-bit
       error in a clean line, then a read, a full-line write and a partial
       write to it. Both exist.
   * - LE-4
     - Decoupled build. Miss M draws data entry D, whose owner T is in row
       r. The relocation of row r captures T and moves it, M's owner
       invalidation misses it, and T ends up pointing at X's data.
     - serious
     - The row capture is abandoned while a captured entry's data entry is
       locked. The evict pass reads the reverse pointer afresh and checks
       the owner.
     - Directed, decoupled build: a forced draw of an entry whose owner is in
       the row being relocated. Not in this build (decoupled build and
       relocation).
   * - LE-5
     - Decoupled build. After a whole-cache invalidate overlapping traffic, a
       sequential free pointer hands out an entry that a new line already
       uses.
     - serious
     - The sequential pointer is used only after reset, and every draw
       checks the reverse pointer.
     - Directed: whole-cache invalidate under traffic, then misses, then the
       pointer-bijection walk. Not in this build (decoupled build and
       maintenance).
   * - LE-6
     - A clean's B returns SLVERR. The line stays marked clean, and its good
       data is dropped at the next eviction.
     - minor
     - The line is marked dirty again if it is still resident.
     - Directed: SLVERR on a maintenance clean writeback. Not in this build
       (maintenance).
   * - LE-7
     - Decoupled build. A row can hold 24 lines in motion, but the swap
       buffer has 16 entries.
     - minor
     - The decoupled build writes in place and has 24 relocation trackers.
     - Relocation test in the decoupled build at full occupancy. Not in
       this build (decoupled build and relocation).
   * - LE-8
     - The reset key (zero) indexes the cache until the first transition
       ends.
     - minor
     - Initialization ends only after the first key is in the current slot.
     - Top-level ``key_delay``: the key 3,000 cycles after reset, no READY
       and no acceptance before it. Exists.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 7 33 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - BU-1
     - Decoupled build with 1RW tag RAMs. Global eviction costs four tag
       slots per miss (two reads and two stolen writes), which caps
       streaming at 50% R busy against the 85% target. Relocation source
       invalidates need a fresh read.
     - serious
     - 1R1W tag banks with one way per bank, so writes are blind and free.
       The evict pass costs one slot, for a load of 0.85.
     - Top-level ``perf_stream`` in the decoupled build. Not in this build
       (decoupled build).
   * - BU-2
     - Skewed relocation. The in-order data queue idles while each
       destination write waits for its source read, 3 to 4 cycles per move.
       The data pipeline reaches 0.875 to 1.0 and the 3-point target fails.
     - serious
     - The destination write is enqueued as its own op once its data is
       complete, for a load of 0.75.
     - Relocation-cost target test, skewed build. Not in this build
       (relocation).
   * - BU-3
     - A rekey during streaming dirty misses overloads the tag pipeline, the
       data pipeline, W and the MSHRs, because relocation draws on the 64
       demand MSHRs.
     - serious
     - Relocation trackers are separate from the MSHRs. The streaming target
       is measured with rekeying off, since the requirements state the
       relocation cost only against read hits, and the rekey-on figure is
       reported. Overdue relocation takes priority, so its rate in accesses
       holds.
     - Top-level ``perf_stream`` with rekeying off exists. The run with
       rekeying on needs relocation, which this build does not contain.
   * - BU-4
     - With 32 reads per port, single-line reads allow 128 lines in flight,
       which gives 49% R busy.
     - minor
     - The streaming test uses INCR bursts of four lines.
     - Top-level ``perf_stream`` (INCR bursts of four lines, cache
       pre-dirtied, short window). Exists.
   * - BU-5
     - Victims turn clean under random replacement, and the budget table
       lacked the tag pipeline row.
     - minor
     - The cache is pre-dirtied and the measurement window is short. The row
       is in the table.
     - Top-level ``perf_stream`` (INCR bursts of four lines, cache
       pre-dirtied, short window). Exists.
   * - BU-6
     - MSHR hold time includes the writeback B latency.
     - minor
     - Writeback trackers are separate, and the MSHR is released at fill.
     - Top-level ``perf_stream`` with ``+DN_WR_LAT=140`` exists and its
       figure is reported. The recomputed budget gives 63 usable writeback
       trackers a reach of about 120 cycles of write latency when every
       victim is dirty, so at 140 cycles such a stream can fall below 85%.
       This is listed as a known issue.
   * - BU-7
     - An address walk over up to a cache's worth of lines is 16 times
       slower than an array walk.
     - minor
     - Above 1,024 lines per slice the engine walks the array.
     - Maintenance test at both sizes. Not in this build (maintenance).
   * - BU-8
     - In the decoupled build, S7 holds a popcount, a compare and a random
       pick.
     - note
     - None needed. They run in parallel.
     - Synthesis timing report of the decoupled build. Not in this build
       (decoupled build).

Protocol model counterexamples
------------------------------

The protocol models found these cases before the RTL was written. The full
cases and rules are in Protocol model findings of the interface
specification. ``make model`` runs both models.

.. list-table::
   :header-rows: 1
   :widths: 7 33 30 30

   * - ID
     - Failing case
     - Fix
     - Test or run
   * - CE-1
     - Two partial write misses get SLVERR fills, and the second write-out
       finds the kept-back tracker still waiting for the B of the first.
     - The second failed fill waits for the tracker and keeps its locks.
     - Message model (``bslc_msg``). Directed top-level test, planned:
       SLVERR on both fills with the first ID 0x41 B held back at least 200
       cycles, then both lines' bytes in memory and reads of them with
       OKAY.
   * - CE-2
     - A destination pass writes the destination and invalidates the source
       in one bank in one commit.
     - Destination candidates exclude the source bank.
     - Pipeline model (``bslc_pipe``, ``DEST_OTHER_BANK``). Not in this
       build (relocation).
   * - CE-3
     - A destination pass whose only candidate is in the stopped row never
       succeeds.
     - The allocation stop applies to demand misses only.
     - Pipeline model (``bslc_pipe``). Not in this build (relocation).
   * - CE-4
     - A read two cycles behind a row-read pass misses its tracker lock and
       installs a second copy.
     - S6 also compares against the same-cycle S8 allocation.
     - Pipeline model (``bslc_pipe``, ``S6_BYPASS``). Not in this build
       (relocation). Without relocation, the slice-control checker asserts
       that ops at S6 to S8 never share a row, which keeps the S6 compare
       exact. It runs in every ``sctl_`` unit test and ``slice_smoke``, and
       exists.
   * - OP-1
     - An edge-triggered wake-up misses a release between S6 and S8.
     - Level-tested readiness.
     - Pipeline model (``bslc_pipe``, ``LEVEL_READY``) confirms. Top-level
       ``op1`` and unit ``sctl_directed`` exist.
