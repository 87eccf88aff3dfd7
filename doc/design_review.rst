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
test list. Each is marked as existing or planned. Findings on the
decoupled build, which this build does not contain, are marked as such, and
their tests come with that build.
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
     - Pass-through beats first took the ROB write port with strict
       priority. That let a steady pass-through stream starve slice
       responses (case SR-3 below), so pass-through beats now have their own
       256-beat buffer and write port.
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
       is refetched. A write to a skewed line in motion before its source
       read is merged at the source location and acknowledged after that
       read is checked, so its bytes are never lost after an OKAY and a
       clean line that took it is refetched, not poisoned.
     - Top-level ``ecc`` and unit ``sdat_dirty_double_s1``: double-bit
       error in a dirty victim, then reads (SLVERR). Top-level ``rekey_ecc``
       and unit ``sdat_swap_errors_s1``: single and double errors in clean
       and dirty lines in motion, including partial writes before the source
       read into a failing word of a dirty line (SLVERR) and of a clean line
       (refetch, OKAY). All exist. No top-level test of this revision
       injects an error between the capture and the source read.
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
       write to it, and failed refetches answering a read and a partial
       write with DECERR. Both exist.
   * - LE-4
     - Decoupled build. Miss M draws data entry D, whose owner T is in row
       r. The relocation of row r captures T and moves it, M's owner
       invalidation misses it, and T ends up pointing at X's data.
     - serious
     - The row capture is abandoned while a captured entry's data entry is
       locked. The evict pass reads the reverse pointer afresh and checks
       the owner.
     - Top-level ``dec_le4`` (decoupled build). The draw is keyed and cannot
       be set from the ports, so every data entry is kept owned while rows
       are captured under misses, and at least 8 misses must draw an entry
       whose owner's row was captured while the miss was open. The residency
       and bijection walks follow. Unit ``sctl_dec_reloc`` drops captures
       behind owed evict passes and reissues them. Both exist.
   * - LE-5
     - Decoupled build. After a whole-cache invalidate overlapping traffic, a
       sequential free pointer hands out an entry that a new line already
       uses.
     - serious
     - The sequential pointer is used only after reset, and every draw
       checks the reverse pointer.
     - Top-level ``dec_le5`` (decoupled build): a whole-cache invalidate
       under read traffic, then misses over the whole cache, then the
       residency and bijection walks. Passes.
   * - LE-6
     - A clean's B returns SLVERR. The line stays marked clean, and its good
       data is dropped at the next eviction.
     - minor
     - The line is marked dirty again if it is still resident. The tracker
       keeps its line lock until a redirty pass has set the dirty bit, and
       the clean holds a location lock, so the line is still resident and
       no request sees it clean in between. In the decoupled build an evict pass
       whose owner is clean-locked also waits for the clean's B.
     - Unit ``slice_mnt`` and ``slice_mnt_s2``: cleans by array and by
       address walk with a third and a half of their writebacks answered
       SLVERR. Every failed line must be resident and dirty, every other one
       clean with memory current, and each failure reported once.
       Top-level ``mnt_wb_err``: SLVERR on the writeback of a clean, then the
       line found resident and dirty, ``WB_ERROR`` and ``WB_ERR`` set, and a
       clean-invalidate with a failed writeback that poisons its line, also
       on the decoupled build (``mnt_wb_err_dec``). All exist.
   * - LE-7
     - Decoupled build. A row can hold 24 lines in motion, but the swap
       buffer has 16 entries.
     - minor
     - The decoupled build writes in place and has 24 relocation trackers.
     - Top-level ``dec_le7`` (decoupled build): every data entry owned, so
       captured rows hold more than 16 lines, with partial writes and reads
       of lines in motion and walks inside transitions. Unit
       ``sctl_dec_reloc`` covers writes in motion and the release at the
       move. Both exist.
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
     - Top-level ``perf_stream`` in the decoupled build (test list name
       ``perf_stream_dec``, target 85%). Exists.
   * - BU-2
     - Skewed relocation. The in-order data queue idles while each
       destination write waits for its source read, 3 to 4 cycles per move.
       The data pipeline reaches 0.875 to 1.0 and the 3-point target fails.
     - serious
     - The destination write is enqueued as its own op once its data is
       complete, for a load of 0.75.
     - Top-level ``perf_reloc`` (relocation cost in points, target 3) and
       unit ``sdat_reloc_perf_s1``. Both exist. The destination write
       finally goes straight to the array port from the swap buffer and
       takes no queue entry at all.
   * - BU-3
     - A rekey during streaming dirty misses overloads the tag pipeline, the
       data pipeline, W and the MSHRs, because relocation draws on the 64
       demand MSHRs.
     - serious
     - Relocation trackers are separate from the MSHRs. The streaming target
       is measured with rekeying off, since the requirements state the
       relocation cost only against read hits, and the rekey-on figure is
       reported. Overdue relocation takes priority, so its rate in accesses
       holds while relocation can keep up with demand (Interface
       specification, Rows).
     - Top-level ``perf_stream`` (rekeying off, target 85%) and
       ``perf_stream_rekey`` (rekeying on, reported). Both exist.
   * - BU-4
     - With 32 reads per port, single-line reads allow 128 lines in flight,
       which gives 49% R busy.
     - minor
     - The streaming test uses INCR bursts of four lines.
     - Top-level ``perf_stream`` (INCR bursts of four lines, cache
       pre-dirtied, the window of Interface specification, Performance
       targets). Exists.
   * - BU-5
     - Victims turn clean under random replacement, and the budget table
       lacked the tag pipeline row.
     - minor
     - The cache is pre-dirtied and the measurement window is short. The row
       is in the table.
     - Top-level ``perf_stream`` (INCR bursts of four lines, cache
       pre-dirtied, the window of Interface specification, Performance
       targets). Exists.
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
     - A range is walked by address when it touches at most 1,024 groups of
       four lines (at most 1,024 lines per slice), and over the array
       otherwise.
     - Unit ``slice_mnt``: clean-invalidate of 1,024 and of 1,025 groups,
       each required to take its walk and checked entry by entry. Top-level
       ``mnt_range``: ranges of 4,096, 4,100, 4,094 and 4,093 lines on
       either side of the switch, one line and an empty range. Both exist.
   * - BU-8
     - In the decoupled build, S7 holds a popcount, a compare and a random
       pick.
     - note
     - None needed. They run in parallel.
     - Synthesis timing report of the decoupled build, ``make
       synth-decoupled``, run outside CI. The draw and the compares do not
       run in parallel closely enough: the ideal-clock reports show -375 ps
       from the S7 op through the victim-pool count and rank select into the
       S8 tag-entry record, a listed timing miss.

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
     - Pipeline model (``bslc_pipe``, ``DEST_OTHER_BANK``). Top-level
       ``rekey_ce2``. Both exist.
   * - CE-3
     - A destination pass whose only candidate is in the stopped row never
       succeeds.
     - The allocation stop applies to demand misses only.
     - Pipeline model (``bslc_pipe``, ``DEST_STOPPED_ROW``). Top-level
       ``rekey_ce3``. Both exist.
   * - CE-4
     - A read one or two cycles behind a row-read pass misses its tracker
       lock and installs a second copy.
     - The first fix, a compare against the same-cycle S8 allocation, does
       not cover the read one cycle behind. The row-read pass is a RAW
       writer of its row instead (CE-5).
     - Pipeline model (``bslc_pipe``, ``S8_BYPASS``). Top-level
       ``rekey_ce4``. Both exist.
   * - CE-5
     - A write two cycles behind a row capture hits at the source after the
       tracker took the clean bit, so the line moves as clean.
     - The row-read pass counts as a writer of its row in every bank until
       it has committed.
     - Pipeline model (``bslc_pipe``, ``CAPTURE_RAW``). Top-level
       ``rekey_rv_capture`` and ``rekey_pw_swap``. Both exist.
   * - CE-6
     - A write miss held at S4 behind a capture leaves S4 with rows chosen
       under the old pointer and installs under the retiring key in the
       captured row.
     - The pointer moves at the capture's commit, and S4 selects under the
       pointer in force when the op leaves, including a same-cycle step.
     - Pipeline model (``bslc_pipe``, ``S4_NEW_POINTER``). Unit
       ``sctl_reloc`` asserts every S4 row against the live pointer. Both
       exist.
   * - CE-7
     - A read that hits at a destination before the destination write has
       landed returns stale bytes.
     - A read at a pending destination waits, and a write there merges into
       the swap entry.
     - Message model (``bslc_msg``, ``DEST_ORDERING``). Unit
       ``sdat_swap_s1`` and top-level ``rekey_pw_after``. Both exist.
   * - CE-8
     - The source read overwrites bytes that a write merged into the swap
       entry.
     - The source read fills only bytes that no write has merged.
     - Message model (``bslc_msg``, ``SOURCE_UNWRITTEN``). Unit
       ``sdat_swap_s1`` and top-level ``rekey_pw_swap``. Both exist.
   * - OP-1
     - An edge-triggered wake-up misses a release between S6 and S8.
     - Level-tested readiness.
     - Pipeline model (``bslc_pipe``, ``LEVEL_READY``) confirms. Top-level
       ``op1`` and unit ``sctl_directed`` exist.

Second review
-------------

A second set of cases was worked through the plan and the requirements
after the skewed build ran end to end. Each was checked against the design
as built, and the ones that held are kept here.

.. list-table::
   :header-rows: 1
   :widths: 7 33 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - SR-1
     - A row capture sets ``P = r + 1`` at its S4. A read of dirty line X in
       row r one cycle later uses X's new-key row, misses and installs a
       second copy from memory. In the decoupled build an abandoned capture
       leaves the whole row hidden behind the pointer.
     - serious
     - ``P`` advances only at the capture's S8 commit, and only when every
       valid old-epoch entry was captured. The capture is a RAW writer of
       its row, so younger ops that read it wait at S4. The skewed build
       never abandons a capture. The decoupled rule comes with that build.
     - Top-level ``rekey_rv_capture`` (a read of a dirty line in the row
       one cycle behind the capture) and ``rekey_ce4``. Pipeline model
       cases CE-5 and CE-6. All exist. The decoupled case is planned with
       that build.
   * - SR-2
     - A full-line write miss replaces dirty victim V at L. V's read finds
       a single-bit error after the new line was written, and the corrected
       V is written back over it. A refetch after an uncorrectable error
       could do the same.
     - none
     - The case does not occur. The correction write-back lands at stage 4
       before the younger write, since writes land in stage order, and the
       refetch squash removes younger ops at stages 1 and 2 before they have
       any effect. The relocation destination write, the only write that
       lands outside stage order, treats an array read of its location in
       flight as a write and waits for it.
     - Unit ``sdat_wb_order_s1`` and top-level ``corr_wb`` and
       ``refetch_full``. All exist.
   * - SR-3
     - A port with one cacheable read and a steady stream of 31
       pass-through reads of 8 beats gives every ROB write cycle to the
       pass-through beats. The slice response waits until the ROB runs out
       of reclaimable lines (about 500 cycles in the unit test, not for
       ever, because ROB lines return in ring order), and the slice's data
       queue stalls behind it.
     - serious
     - Pass-through beats have their own 256-beat buffer and write port
       per port, and the R output takes turns between the two buffers, so
       a ready cacheable read waits behind at most two pass-through reads.
     - Unit ``port_pass_stream`` (failed on the old design with 495
       cycles per read) and top-level ``pt_block``. Both exist.
   * - SR-4
     - Decoupled build. An uncorrectable tag error invalidates a tag whose
       reverse pointer still names it. A later miss reuses that tag and
       draws the same data entry, and its evict pass finds a valid owner
       pointing back, which is the new line itself. It evicts it and writes
       stale data to memory.
     - serious
     - An owner at the requesting MSHR's own tag location counts as no
       owner, and the reverse pointer is rewritten.
     - Directed test in the decoupled build, planned with that build.
   * - SR-5
     - Four ports keep reading resident lines of one slice, which admits
       one op per cycle. A lowest-priority maintenance walk never runs, the
       walk keeps relocation paused, and the transition and every further
       rekey wait for as long as the traffic lasts.
     - serious
     - Maintenance gets one S0 slot in every 16 when it has work, with the
       reservations its op needs, ahead of demand.
     - Unit ``slice_mnt``: a whole-slice clean with a read offered in every
       cycle, within four times 16 cycles per possible step, and cleans during
       transitions. With the share removed from a copy of the design the
       clean under load did not complete. Top-level ``mnt_progress``: a
       whole-cache clean-invalidate during a rekey while four ports read one
       slice's resident lines, within a stated bound. Both exist.
   * - SR-6
     - A ninth dirty victim with an uncorrectable error overflows the
       poisoned-line table, or an uncorrectable tag error drops a dirty
       line whose address is unknown. The next read misses and returns old
       memory data with OKAY.
     - serious
     - A per-slice lost-data flag. While it is set, read and partial-write
       misses of the slice return SLVERR, until software clears the flag in
       ``LOSS``.
     - Top-level ``loss_ovf``, ``loss_tag`` and ``regs_loss``, and the tag
       case of ``ecc``. All exist.

   * - SR-7
     - The owner record beside a tag location has no check bits. A flipped
       bit in it makes the next write of that location decrement the wrong
       partition's occupancy counter, or none, and the counter stays wrong
       until reset.
     - minor
     - Each record carries even parity. A record that fails is rebuilt from
       the valid bit and partition of the tag entry read with it, rewritten
       at the op's commit and reported to the ECC log as array 3. A record
       and a tag entry of one location that both fail are not covered.
     - Top-level test of the error tests that flips a record bit by
       backdoor and checks the log and the occupancy counters. Planned.
