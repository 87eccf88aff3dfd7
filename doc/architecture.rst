Balcony-SLC microarchitecture
=============================

Balcony-SLC is built from four port ingress units, a four-by-four crossbar
and four slices, with a register block, a key controller and four downstream
multiplexers around them. A cacheable request is cut into line requests at
its port, sent to the slice that its address hashes to, and looked up there
under a keyed row index. Each slice owns one downstream AXI4 master, which it
shares with the pass-through traffic of the port of the same number. One
clock of 320 MHz (3.125 ns at the ASAP7 slow corner) and one active-low
reset serve the whole block.

What is visible at the ports and registers is specified in the interface
specification. This note describes how the design meets it.

.. code-block:: text

   AXI slave 0..3                                           AXI master 0..3
        |                                                          ^
        v                                                          |
   +------------+  line req, wdata  +--------+   +-------------+   |
   | port 0..3  | ----------------> |  xbar  | ->| slice 0..3  | --+
   | split, ROB |                   |  4x4   |   | sctl | sdat |   |
   | wbuf, B    | <---------------- |        | <-|             |   |
   +------------+  lines, acks      +--------+   +-------------+   |
        |                                                          |
        +------ pass-through p (store and forward) ---> dnmux p ---+

   APB4 -----> regs (config, counters, ECC log, irq) <----- slice events
   key port -> keyctl -> key slots A and B of every slice

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Unit
     - Module
     - In this build
   * - Port ingress
     - ``bslc_port``
     - Yes.
   * - Slice crossbar
     - ``bslc_xbar``
     - Yes.
   * - IDF
     - ``bslc_idf``, ``bslc_idf_cipher``
     - Yes. Both key slots are built, and the next-key slot is used only
       during transitions, which this build lacks.
   * - Slice control (tag pipeline, hazards, MSHRs, victim selection)
     - ``bslc_sctl_*``
     - Yes, skewed build.
   * - Slice data (data array, data pipeline, fill and writeback)
     - ``bslc_sdat_*``
     - Yes, skewed build.
   * - Downstream multiplexer
     - ``bslc_dnmux``
     - Yes.
   * - Key controller
     - ``bslc_keyctl``
     - First key only. A second key is refused.
   * - Registers and error log
     - ``bslc_regs``
     - Yes.
   * - Rekey and relocation engine
     - 
     - Not yet.
   * - Decoupled arrays, global eviction, data-location locks
     - 
     - Not yet.
   * - Maintenance engine
     - 
     - Not yet.

The shared building blocks sit in ``rtl/common`` behind fixed interfaces: a
show-ahead FIFO, the 1R1W and 1RW RAM wrappers, the SECDED encoder and
decoder, the reset synchronizer and a round-robin arbiter. Shared widths and
field positions live in the include files of ``rtl/include``.

Port ingress
------------

Each upstream port has its own ingress unit.

* Reads are accepted while fewer than 32 are outstanding. A burst of any type
  is cut into line requests. Each line request reserves a line slot in the
  port's reorder buffer (ROB, 128 lines of 512 bits) before it is issued, so
  a response always has a place to land. Reservations are granted in
  acceptance order, which keeps a long read from being starved by short ones,
  and line requests of one ID are issued in transaction order. Together these
  make the ROB deadlock-free.
* R beats leave in order within an ID. Lines of different IDs may interleave
  at line boundaries.
* Writes are accepted while fewer than 16 are outstanding. W data and strobes
  fill the write buffer (128 lines, 8 KiB, enough for one 256-beat burst). A
  cacheable line is issued as soon as its bytes are complete, as a line write
  of 512 data bits and a 64-bit byte mask.
* The B tracker sends B in ID order once every line of the burst has been
  acknowledged, with the worst response of its lines.
* Line requests wait in per-slice virtual output queues, so a busy slice does
  not block lines for the others.

Pass-through traffic (Device and Normal non-cacheable) bypasses the split
and goes whole to downstream master ``p`` with ID 0x80. A pass-through write
is stored and forwarded. Its AW is presented only when the whole burst is in
the write buffer, so a slow upstream master can never hold the shared
downstream W channel. A pass-through read reserves ROB space for all of its
beats, and its returning beats take the ROB write port ahead of slice
responses (the port raises ``port_rsp_busy`` for those cycles), because the
downstream RREADY is always high and the beats cannot wait.

Crossbar
--------

On the request side each slice has a 4:1 arbiter over the virtual output
queue heads of the four ports. It is weighted by partition with a deficit
counter per partition, fed from ``PART_WEIGHT``. One line request (address,
op, partition, port, token, and for writes 512 data bits and a mask) moves to
each slice per cycle. The crossbar sends only with a credit. A read needs a
request credit, and a write needs a request credit and a write-data credit.
The slice returns a credit pulse as its input FIFO (16 entries) or its
write-data buffer (32 lines) frees an entry.

On the response side each slice returns whole lines with a response code and
the ROB slot, and write acknowledgements. Each port ROB has one write port,
given to pass-through beats first and then round-robin among the slices.
Write acknowledgements need no arbitration, since a port takes up to four per
cycle. The internal paths are a line wide, which gives the slice and the ROB
twice the bandwidth of a 256-bit port.

Slice
-----

A slice is split into control (``u_sctl``) and data (``u_sdat``).

* Control holds the input FIFO, the IDF instances, the tag banks, the tag
  pipeline, the hazard checks, the retry FIFO, the MSHR file, victim
  selection and the poisoned-line table.
* Data holds the write-data buffer, the data array, the data-op queue, the
  fill buffer, the writeback trackers and their data lines, and the
  downstream master. It also drives the read responses and write
  acknowledgements towards the crossbar.

The two halves talk over four channels.

* Commit channel. At S8 control sends one data op per committed operation
  (kind, data location, write-data slot, port and token, MSHR, tag, the
  dirty state the commit saw, partition and response). It is always
  accepted, because control reserved two data-op queue entries per admitted
  op at S0 and data returns a credit per entry freed.
* Fetch channel. Control starts a fill for an MSHR with the line, its
  location and whether the fill is installed, forwarded and merged. Data
  issues the AR (ID = MSHR index), collects both beats, and runs the fill op
  once every commit op enqueued before the fetch has issued. It then reports
  the MSHR done with the fill's response.
* Trackers. Control reserves a writeback tracker at S0 for any op that may
  need one, by credit (``WBTS - 1`` initially, one kept back for the
  write-out after a failed fill). Data allocates the lowest free tracker at
  the commit edge of the op, and shows every tracker's line to control for
  the lock checks from the next cycle.
* Poison. Data reports a dirty line whose data was lost, and control adds it
  to the poisoned-line table.

Write data never passes through control. The crossbar's write data goes
straight into the data half's write-data buffer, whose free slot is offered
combinationally, and control stores the slot number with the request.

Arrays
~~~~~~

The arrays are the only part that differs between the builds.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - 
     - Skewed
     - Decoupled
   * - Tag store
     - 16 banks of ``ROWS`` rows, one way per bank
     - 24 banks (two skews of 12 ways) of ``ROWS`` rows, 24,576 tags at
       full size
   * - Tag entry
     - valid, dirty, epoch, partition, tag[31:0], 7 check bits (46 bits)
     - as skewed plus a 14-bit forward pointer (60 bits)
   * - Data
     - 16,384 lines, entry ``{way, row}``
     - 16,384 entries, entry given by the forward pointer
   * - Extra
     - swap buffer of 16 lines
     - reverse-pointer array (valid, skew, row, way, 6 check bits),
       separate from the data

* Tag banks and the reverse-pointer array are 1R1W and map to the ASAP7
  platform's register-file macros behind ``bslc_ram_1r1w``. With one way per
  bank every tag write is a blind write of one entry, so writes never steal a
  read slot.
* The data array is two 1RW columns (``u_data_ram0`` for beat 0,
  ``u_data_ram1`` for beat 1) of 16,384 words of 288 bits, four (72,64)
  SECDED words each. They map to the platform's single-port SRAM macros
  behind ``bslc_ram_1rw``. Both columns are accessed together, so one line is
  read or written per cycle. A partial write is a read-merge-write and takes
  two data slots.
* The wrappers tile an array larger than 4,096 bits onto macros. Smaller
  arrays stay in flops.
* Every RAM read is followed by a register inside the wrapper, so the read
  latency is two cycles and no path runs from a RAM through logic into
  another RAM.

Tag pipeline
~~~~~~~~~~~~

The tag pipeline takes one operation per cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - Arbitration in priority order: MSHR-issued passes, ready retry
       entries, overdue relocation, demand, relocation, maintenance.
       Admission reserves a retry slot, an MSHR, a writeback tracker and two
       data-op entries for the op.
   * - I1 to I3
     - IDF of the tag under both key slots in parallel, two rounds per stage.
       An evict pass reads the reverse pointer here.
   * - S4
     - Row selection against the relocation pointer, using registered copies
       of the pointer per bank group. RAW check.
   * - S5
     - Tag read in every bank.
   * - S6
     - RAM output register. Lock comparisons start from here.
   * - S7
     - SECDED correction, parallel tag compare, hit vector, victim
       candidates, poisoned-line check.
   * - S8
     - Decide and commit: tag writes, reverse-pointer writes, MSHR and
       tracker allocation, data-op enqueue, retry push.

The metadata read-modify-write loop runs RAM, register, logic, register, RAM.
The wide compare of S7 and the decision of S8 never share a cycle with a RAM
access, which is the loop that the reference study found on the critical
path of its decoupled design ("Randomized Caches in Hardware: Challenges and
Trade-offs", Section V, Diagnosing the Critical Paths).

Commit at S8 is the ordering point of the slice. Operations on one line
commit in arrival order, and data ops for one location execute in commit
order.

Hazards
~~~~~~~

* RAW. An op at S4 waits while an older op at S5 to S7 has the same bank and
  row and may write it. The wait is at most three cycles, and only older ops
  move during it. Because rows differ per bank, the check is per bank, not
  per set.
* Locks. MSHRs, writeback trackers and relocation trackers hold locks. Each
  holds a line address and a location (bank, row), and in the decoupled
  build a data entry. A request whose line, hit location or data entry is
  locked goes to the retry FIFO. A locked victim or destination candidate is
  excluded. Allocations made at S8 are visible to the next op's comparison
  at S7, so the check is exact.
* Retry FIFO (``RETRY_DEPTH`` entries, in age order). An entry records its
  holder (an MSHR, a tracker or an older retry entry of the same line). It is
  ready whenever that holder no longer holds a matching lock. The test is a
  level test at the push and in every cycle after it, so a release between
  S6 and S8 is never missed. A new request for a line that has a retry entry
  also goes to the retry FIFO, so it cannot overtake. Ready entries replay
  through S0 in order and back to back, with the IDF recomputed. An entry
  leaves when its replay commits. A replay that meets a lock again updates
  its holder and stays, and a younger replay of the same line behind it is
  squashed at S8 and stays. An MSHR freed while the oldest entry waits for
  one is kept for it.

Line-level locks, the retry FIFO and per-bank RAW checks follow the
reference study (Section IV-A, Common Hardware Changes, and Section III-C,
Asynchronous Paths).

MSHR file and miss engine
~~~~~~~~~~~~~~~~~~~~~~~~~

There are ``MSHRS`` entries (64). Metadata is updated eagerly.

* A miss writes the new tag at S8 (dirty for a write), hands a dirty victim
  to a writeback tracker in the same commit with its data read enqueued
  ahead of any fill, and allocates the MSHR that locks the new line and its
  location. The MSHR is released when its fill has been written.
* A partial write miss keeps its data and mask in the MSHR as the merge
  buffer, and the fill is merged under the mask. A full-line write miss is
  not fetched. A read miss forwards the merged fill to the ROB in the same
  data op that writes the array.
* Downstream, each MSHR issues one AR with its index as ID. Fill beats land in
  a 64-line fill buffer. RREADY and BREADY are always high outside reset.
* A failed fill with merged bytes sends them out as a masked write (ID 0x41)
  on the tracker kept back for it, before an MSHR-issued pass invalidates the
  line. Waiters then replay.

Writeback trackers
~~~~~~~~~~~~~~~~~~

The data half holds ``WBTS`` trackers (64) and 16 line-data entries. Every
downstream write of the slice (victim, relocation eviction, clean,
non-allocating write miss, failed-fill write-out) has a tracker that locks
its line address until its B returns. A request for that line retries, so no
two writes of one line are in flight and no read overtakes a write. A data
entry is freed as soon as its W beats are sent. An error on a writeback B
adds the line to the poisoned-line table, or for a clean marks the line
dirty again.

Data pipeline
~~~~~~~~~~~~~

One data-op queue (32 entries) per slice is fed by S8 commits, fill
completions and relocation trackers, and issues one line op per cycle in
order.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Kind
     - Work
   * - ``DOP_RD_HIT``
     - Read the location and send the line to the port.
   * - ``DOP_WR_FULL``
     - Write the slot's data to the location and acknowledge.
   * - ``DOP_WR_MERGE``
     - Read, merge under the mask, write and acknowledge.
   * - ``DOP_VICTIM_RD``
     - Read the location into a writeback data line for a downstream write.
   * - ``DOP_MSHR_LOAD``
     - Copy the slot's data and mask into an MSHR merge buffer and
       acknowledge.
   * - ``DOP_WR_AROUND``
     - Move the slot's data and mask into a writeback data line for a
       masked downstream write. Acknowledge with the B response.
   * - ``DOP_RD_ERR``
     - Answer the requester with an error, without an array access.

* An op waits while an older op's write to the same location has not landed.
  The ECC correction write obeys the same rule.
* A write that depends on data gathered elsewhere, such as a relocation
  destination write, is enqueued as its own op once its data is complete, so
  the in-order queue never idles behind it.
* Each op carries the dirty state that its commit saw. A single-bit error is
  corrected on the fly, and the corrected line is written back and logged.
* An uncorrectable error in a clean line holds the data pipeline while a
  reserved MSHR refetches the line into place (ID 0x40). The op then
  continues with good data, so later ops on the line keep their order. This
  is rare, and a hold is simpler than sending ops back past S8.
* An uncorrectable error in a dirty line answers a read with SLVERR and is
  logged. Failing words that a merge does not fully overwrite are rewritten
  with a poison check pattern. Poison flags travel with line data through the
  swap buffer and writeback staging and are recreated at the destination.
* A dirty victim with an uncorrectable error is not written back. Its line
  address goes to the poisoned-line table (8 entries per slice, checked at
  S7).

Victim selection
~~~~~~~~~~~~~~~~

The random bits come from a keyed generator: a counter run through the
cipher on lane 3, rekeyed with each epoch, rather than a bare LFSR.

* Skewed. A fill takes a random unlocked candidate way and prefers invalid
  ones.
* Decoupled. The fill takes the skew with more invalid unlocked tags (random
  on a tie) and a random invalid way there. Its data entry comes from a
  sequential pointer until the first wrap after reset and from a random
  global draw after that. A drawn entry held by a lock holder is rejected.
  The MSHR then issues an evict pass that reads the reverse pointer afresh,
  checks that the owner is valid and points back at the entry, invalidates
  it and hands it to a writeback tracker if dirty. An entry without a valid
  owner is used as is. When neither skew has an invalid tag, a random tag of
  the two rows is evicted and its data entry reused.
* Partition caps. Each slice enforces a quarter of a partition's cap. A fill
  from a partition at or over its cap replaces one of that partition's own
  candidates when one exists.

Rekey and relocation
~~~~~~~~~~~~~~~~~~~~

This engine is not in this build. The design below is what it will add.

* Each slice counts its own demand accesses and relocates one row per
  ``RELOC_PERIOD`` accesses. A debt of two rows raises relocation above
  demand at S0, so the rate in accesses holds under any load. A transition
  ends when every slice has passed its last row. The epoch parity then flips
  and the key port becomes ready again.
* For row ``r``, the engine stops new old-key allocations in the row and waits
  until no lock holder holds a location in it. The wait uses registered
  comparisons spread over several cycles and never meets the pointer fanout
  in one cycle, which was the critical path of the relocating design in the
  reference study (Section V, Diagnosing the Critical Paths). A row-read pass
  then captures every valid old-epoch entry of the row into relocation
  trackers (16 skewed, 24 decoupled, separate from the MSHRs) and sets
  ``P = r + 1`` at its S4. In the decoupled build the pass is abandoned and
  reissued if a captured entry's data entry is locked.
* Each captured line takes one destination pass: a lookup of its own address
  under the new pointer, an invalid unlocked candidate if one exists (new-key
  rows preferred), otherwise an eviction. The destination tag is written and
  the source invalidated in the same commit. In the skewed build the data is
  read into the swap buffer and written at the destination by a later data
  op, and the tracker is released when that write lands. In the decoupled
  build only the tag moves and the reverse pointer is rewritten.
* Writes to a line in motion are acknowledged without waiting. In the skewed
  build they merge into its swap-buffer entry under a byte mask, so the
  later source read fills only the bytes not written. In the decoupled build
  they write the data entry in place. The destination tag's dirty bit
  includes every merge made before the destination pass, and later writes
  retry until the release. Reads of a line in motion replay.

The swap buffer follows the reference study (Section IV-B, CEASER-S-specific
Implementation).

Maintenance engine
~~~~~~~~~~~~~~~~~~

This engine is not in this build. It will run clean, invalidate and
clean-invalidate by address range, by partition or for the whole cache. A
range of at most 1,024 lines per slice is walked by line address, each slice
filtering its own lines with one lookup per line. A larger range, a
partition or the whole cache is walked over the array with a range compare.
An array walk pauses relocation at a row boundary, so no line escapes by
moving. Cleans go through writeback trackers. The operation completes when
every slice is done and every writeback has its B, and it raises the
interrupt.

Key controller and registers
----------------------------

After reset the key controller holds ``key_ready`` high until the first key
has been loaded into slot A of every slice. Initialization ends when that key
is in and every slice has cleared its tags, and only then do the AXI ports
open. Later keys go to the next-key slot of every slice at once and start a
transition, which this build does not have.

The register block is an APB4 slave without wait states. It holds the
configuration, sums the per-slice occupancy counts into per-partition
totals, counts hits and misses from slice events, keeps the ECC log and
drives the interrupt. Keys are never readable.

Flow control and progress
-------------------------

One line is ordered at one slice, by arrival at S0 and commit at S8. Same-ID
order is restored at the port ROB and B tracker.

Every queue that can stall is either credited in advance or drains into a
consumer that never waits on it.

* Credited: ROB slots, slice input FIFO, write-data buffer, retry slots,
  MSHRs, writeback trackers and data-op entries.
* Draining: downstream W is fed only by data already on chip, and downstream
  R and B are always accepted.

No cycle of waits exists, and every wait is either for a resource that an op
in flight frees or ordered by age. The interface specification derives the
completion bound from these queues.

Budgets
-------

Loads are per slice, in operations per cycle, at the port peak of half a line
per cycle per slice.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Item
     - Figure
   * - Tag pipeline, read hits
     - 0.5 of 1
   * - Tag pipeline, skewed relocation at one row per 64 accesses
     - 17 more passes per 128 cycles (row read and 16 moves), +0.13
   * - Tag pipeline, decoupled relocation
     - 25 more passes per 128 cycles, +0.2
   * - Data pipeline, read hits
     - 0.5 of 1
   * - Data pipeline, skewed relocation
     - 32 more ops per 128 cycles (source read and destination write for a
       full row), +0.25
   * - Streaming misses (rekeying off, four-line bursts, cache pre-dirtied)
     - 0.425 misses per cycle for 85% R busy. Tag 0.43 skewed and 0.85
       decoupled (demand and evict pass). Data 0.85 (victim read and fill
       write).
   * - Unloaded read hit
     - At most 24 cycles from AR handshake to first R beat, so 16
       single-line reads (32 beats) keep a port busy while the loaded
       latency stays under 30
   * - MSHR coverage
     - About 115 cycles per miss at 100-cycle latency. 64 entries give 0.55
       lines per cycle against 0.425.
   * - Writeback trackers
     - 64, covering 0.425 writebacks per cycle for B latencies up to about
       140 cycles
   * - ROB
     - 128 lines per port against about 55 in flight at 85%
   * - Hit tests
     - Working set half the cache, so relocation moves find invalid
       candidates and do not evict the measured lines

Timing
------

The clock period is 3.125 ns. The IDF uses XOR, rotations and a 4-bit S-box
and no adder, over three registered stages, following the pipelined IDF of
the reference study (Section III-B, IDF Integration). The wide points of
the slice are S7 (tag compare over 16 or 24 banks, victim choice and, in
the decoupled build, a popcount and a random pick in parallel) and the lock
comparisons, which start at S6 to have two cycles. Full-size synthesis
times the whole design. The layout run takes one slice at 128 rows per bank
(128 KiB) with the ASAP7 SRAM macros.

Parameters
----------

``bslc_top`` takes the build parameter and the sizes ``ROWS``, ``MSHRS``,
``WBTS`` and ``RETRY_DEPTH``, down to the small sizes used by the proofs.
Shared localparams live in the include files and are included inside module
bodies.
