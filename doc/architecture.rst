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
       during transitions.
   * - Slice control (tag pipeline, hazards, MSHRs, victim selection)
     - ``bslc_sctl`` (skewed), ``bslc_sctl_dec`` (decoupled),
       ``bslc_sctl_core`` (both), ``bslc_sctl_*``
     - Yes, both builds.
   * - Slice data (data array, data pipeline, fill and writeback)
     - ``bslc_sdat_*``
     - Yes, both builds. The swap buffer is built in the skewed build only.
   * - Downstream multiplexer
     - ``bslc_dnmux``
     - Yes.
   * - Key controller
     - ``bslc_keyctl``
     - Yes. A transition ends only when every slice reports its relocation
       done.
   * - Registers and error log
     - ``bslc_regs``, ``bslc_regs_ecc``, ``bslc_regs_irq``,
       ``bslc_regs_cnt``, ``bslc_regs_mnt``
     - Yes.
   * - Rekey and relocation engine
     - ``bslc_sctl_reloc``, ``bslc_sdat_swap`` (skewed),
       ``bslc_sctl_dec_reloc`` (decoupled)
     - Yes, both builds.
   * - Decoupled arrays, global eviction, data-location locks
     - ``bslc_sctl_dec``, ``bslc_sctl_rptr``, ``bslc_sctl_draw``,
       ``bslc_sctl_dlock``, ``bslc_sctl_dec_lookup``,
       ``bslc_sctl_dec_decide``, ``bslc_sctl_dec_reloc``
     - Built, linted and elaborated. See the test README for what runs on
       this build.
   * - Maintenance engine
     - ``bslc_sctl_mnt``, ``bslc_sctl_decide_mnt``, ``bslc_regs_mnt``
     - Yes, skewed build.

The top, ``bslc_top``, holds the reset synchronizer, the four slices, the key
controller and the registers. The ports, the crossbar and the four downstream
multiplexers sit one level down in ``bslc_fabric``, and stage 3 of the data
pipeline is ``bslc_sdat_retire`` inside ``bslc_sdat``.

The shared building blocks sit in ``rtl/common`` behind fixed interfaces: a
show-ahead FIFO, the 1R1W and 1RW RAM wrappers, the SECDED encoder and
decoder, the reset synchronizer and a round-robin arbiter. Shared widths and
field positions live in the include files of ``rtl/include``.

Port ingress
------------

Each upstream port has its own ingress unit.

* Reads are accepted while fewer than 32 are outstanding. A burst is cut into
  line requests by the rule of the interface specification (Transactions,
  Cacheable transactions).
* Read data waits in one of two buffers. The reorder buffer (ROB) holds the
  lines of cacheable reads and the pass-through buffer holds the beats of
  pass-through reads. Each has its own write port, so neither source ever
  waits for the other.
* Reads reserve buffer space in acceptance order, one read at a time, and a
  read that does not fit holds up the reads behind it. A cacheable read
  reserves all of its lines at once before its first line request leaves.
  A pass-through read reserves all of its beats before its AR goes
  downstream, because the downstream RREADY is always high. Space comes back
  in ring order once its last beat has been sent. A response therefore
  always has a place to land, and first-come reservation keeps a long read
  from being starved by short ones.
* R beats leave in order within an ID, across both buffers. The
  interleaving rule between IDs is the one in the Ordering section of the
  interface specification.
* Writes are accepted while fewer than 16 are outstanding. W data and strobes
  fill the write buffer (128 lines, 8 KiB, enough for one 256-beat burst),
  and no W beat is taken ahead of its AW. A cacheable line is issued as soon
  as its bytes are complete, as a line write of 512 data bits and a 64-bit
  byte mask, and its buffer line is freed when the slice acknowledges it. A
  pass-through line is freed once it has been read out downstream.
* The B tracker sends B in ID order once every line of the burst has been
  acknowledged, with the worst response of its lines.
* Line requests wait in per-slice virtual output queues, so a busy slice does
  not block lines for the others.
* Unloaded, a read takes 3 cycles from its AR handshake to its crossbar
  request, and a line takes 4 cycles from the slice response to its first R
  beat.

Read buffers
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Buffer
     - Size
     - Written by
     - Reserved per read
   * - ROB
     - 128 lines of 512 bits
     - one slice response line per cycle
     - one line per line request
   * - Pass-through buffer
     - 256 beats of 256 bits, in 128 pairs
     - one downstream beat per cycle
     - ceil((ARLEN + 1) / 2) pairs

Both are 1R1W RAMs with the response code stored beside each beat. The
pass-through buffer is counted in pairs so that its index runs parallel to
a ROB slot, and the R scheduler treats a pair like a line of two beats. A
256-beat read needs the whole pass-through buffer and gets it once the reads
ahead of it have drained, because no later read can reserve first.

The R scheduler reads one beat per cycle from either buffer. It keeps a
current and a next transaction. A read is a candidate once its older same-ID
read, of either class, has sent its last beat.

The scheduler's decisions start from flops. Whether the current line or
half line has arrived is kept in a register, which a loaded read takes from
its table entry and a beat that leaves the line takes from the fill state of
the next slot. The current and next reads are also held one-hot, and each
entry's match against the current pass-through read is registered, so the
candidate set needs no index compare.

* Cacheable candidates are picked round-robin over the read table.
* Pass-through reads complete in acceptance order. Each one records the
  pass-through read accepted before it and becomes a candidate when that
  read has sent its last beat, or already while that read is current. Its
  beats arrive only after all of the older read's beats, so the older read
  never gives way to it.
* When both classes have a candidate, the pick alternates between them.
* A read whose first beat has arrived is preferred over one still waiting,
  and a read gives up R only at the points that the interleaving rule
  allows.

A ready cacheable read therefore waits behind at most two pass-through reads
(the current one and the next one already picked), however long the
pass-through stream runs, and a pass-through read gets every second turn
against cacheable traffic. Neither a slice response nor a pass-through beat
ever waits for a write port.

Pass-through traffic
~~~~~~~~~~~~~~~~~~~~

Pass-through traffic (Device and Normal non-cacheable) bypasses the split
and goes whole to downstream master ``p`` with ID 0x80. A pass-through write
is stored and forwarded. Its AW is presented only when the whole burst is in
the write buffer, so a slow upstream master can never hold the shared
downstream W channel. The beats of a pass-through read are registered once
and written into the pass-through buffer at the pair that the read reserved,
in the order of an internal queue of read bases.

Crossbar
--------

On the request side each slice has a 4:1 arbiter over the virtual output
queue heads of the four ports, weighted by partition with one deficit
counter per partition. The deficit rule is given in the interface
specification (Transactions, Crossbar arbitration). One line request
(address, op, partition, port, token, and for writes 512 data bits and a
mask) moves to each slice per cycle and reaches it one cycle after the
grant. The crossbar sends only with a credit. A read needs a request credit,
and a write needs a request credit and a write-data credit. Each slice has
16 request credits (its input FIFO) and 32 write-data credits (its
write-data buffer). Credits are spent at the grant and come back as one-cycle
pulses when the slice frees an entry.

On the response side each slice returns whole lines with a response code and
the ROB slot, and write acknowledgements. Each port ROB has one write port,
shared round-robin among the slices. Pass-through beats go to their own
buffer, so the port always takes a granted response in the cycle it
arrives and never holds a slice off.
Write acknowledgements need no arbitration, since a port takes up to four per
cycle. Responses pass the crossbar combinationally and are registered at
the port before they write the ROB and wake the read control, so the slice
response FIFO and the arbiter never share a cycle with the read control.
That register is one of the 24 cycles of an unloaded read hit.
Acknowledgements arrive one cycle after the grant. The internal paths are a line wide, which gives the
slice and the ROB twice the bandwidth of a 256-bit port.

Downstream multiplexer
----------------------

Each downstream master carries the traffic of its slice and the pass-through
traffic of the port of the same number.

* AR and AW alternate round-robin between the slice and pass-through through
  an output register.
* W bursts follow the order in which their AWs were sent, kept in an 8-entry
  order FIFO. Both sources hold their W data on chip, so W never waits on an
  upstream master.
* R and B are registered for one cycle and steered by ID. ID 0x80 goes to the
  port, and every other ID to the slice.

Slice
-----

A slice is split into control (``u_sctl``) and data (``u_sdat``).

* Control holds the input FIFO, the IDF instances, the tag banks, the tag
  pipeline, the hazard checks, the retry FIFO, the MSHR file, victim
  selection, the poisoned-line table and the commit-order queue.
* Data holds the write-data buffer, the data array, the data-op queue, the
  fill buffer, the writeback trackers and their data lines, and the
  downstream master. It also drives the read responses and write
  acknowledgements towards the crossbar.

The two halves talk over four channels.

* Commit channel. S8 writes its data ops into a 16-entry commit-order queue
  in control, which passes one per cycle to the data side (kind, data
  location, write-data slot, port and token, MSHR, tag, the dirty state the
  commit saw, partition and response). A commit can produce two data ops, a
  dirty victim's read and then the write or merge-buffer load, and the
  victim read always enters first. The data side always accepts, because
  control reserved two data-op queue entries per admitted op at S0 and data
  returns a credit per entry freed. S0 also admits an op only while the
  commit-order queue has room for it and every op ahead of it.
* Fetch channel. A fetch travels through the same queue beside the main data
  op of its commit, with the line, its location and whether the fill is
  installed, forwarded and merged. Data issues the AR (ID = MSHR index),
  collects both beats, and runs the fill op once every data op enqueued
  before the fetch has issued. It then reports the MSHR done with the fill's
  response.
* Trackers. Control reserves a writeback tracker at S0 for any op that may
  need one, by credit (``WBTS - 1`` initially, one kept back for the
  write-out after a failed fill). Data allocates the lowest free tracker when
  it takes the op from the queue, and shows every tracker's line to control
  for the lock checks from the next cycle. Until then the queue entry itself
  is compared with the line at S6, so the victim line is locked from its
  commit on.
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

Decoupled slice control
~~~~~~~~~~~~~~~~~~~~~~~

The decoupled build replaces ``bslc_sctl`` by ``bslc_sctl_dec``, which has
the same ports. Both are instantiated as ``u_sctl`` in ``bslc_slice``. The
choice is made by the define ``BSLC_DECOUPLED`` of the decoupled file list
rather than by a generate block, because a generate block would add a scope
to the instance path that the testbench uses for the arrays. The ``BUILD``
parameter must match the file list, since the register block reports it.
Each control top checks it and, on a mismatch, instantiates a module that no
file list holds, so lint, elaboration and synthesis stop there.

The units that both builds share sit once in ``bslc_sctl_core``, which each
top instantiates as ``u_core``: the key slots, the epoch view, the tag clear
after reset, the issue stage, the tag pipeline, the retry FIFO, the
poisoned-line table, the keyed generator, the maintenance engine, the
data-op queue, the lost-data flag and the event outputs. The build's own
top holds what differs: the tag banks (24 in this build, with the
reverse-pointer array), the owner records and occupancy counters
(``bslc_sctl_occ``), the MSHRs and writeback trackers, the data-entry locks
and draw, relocation and the S7 decision. The MSHRs and the writeback
trackers are the skewed units, extended under their ``BUILD`` parameter, and
the registers that only the decoupled build uses are generated only there.

* Bank ``b`` holds way ``b % 12`` of skew ``b / 12``. All twelve banks of a
  skew are read at the row of that skew. A bank is written at the row that
  the commit gives it, which is the row its skew read except for the source
  of a move, which is written at its captured row.
* Each tag bank keeps an owner record (valid bit and partition) beside its
  entries, as in the skewed build, so that occupancy stays exact when an
  entry is later found uncorrectable.
* The clear after reset writes the all-zero code word into every row of the
  24 tag banks and their owner records, in ``ROWS`` cycles.
* The reverse-pointer array (``u_rptr_ram``, ``16 * ROWS`` words of 22 bits)
  sits behind ``bslc_ram_1r1w``. It is not cleared after reset. The
  sequential draw hands out every data entry once, and that entry's first
  commit writes its pointer, before any evict pass can read one.
* One keyed generator gives the victim rank byte, the skew tie bit and the
  random draw from separate bits.

The tag pipeline is ``bslc_sctl_pipe`` in both builds.

* The IDF runs one lane per key slot and gives two rows, one per skew. The
  rows are compared with ``P`` and ``P + 1`` at I3 from two registered
  pointer copies, one per skew, and selected at S4 as in the skewed build.
* An evict pass reads ``RPA[D]`` at I1. The word leaves the RAM's output
  register at I3, where it is decoded and corrected, and it travels with the
  op to S7. The pass reads fixed rows: the owner's row in the owner's skew
  and its own row in the other skew. When the pointer is invalid or
  uncorrectable, it reads its own row in both skews, since it may then
  rewrite its own entry with a new draw.
* A row capture reads its captured row in both skews. A destination pass
  reads the line's rows, and its source row is an extra write location.
* RAW is checked per skew, which is the same as per bank, since the twelve
  banks of a skew share a row. An op at S4 also waits while an older move at
  S5 to S7 has its source row in that skew.
* A commit writes at most one reverse pointer, encoded at S8.

In the data half only the swap buffer is left out, since no data moves in
this build. The data side reports every victim read that it retires, and
control releases the oldest victim entry held in its table on each report.
Victim reads are counted at retire rather than at issue because a refetch
squash can issue one twice.

Tag pipeline
~~~~~~~~~~~~

The tag pipeline takes one operation per cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - Arbitration in priority order: MSHR-issued passes, redirty passes,
       maintenance that has waited 15 cycles, ready retry entries, overdue
       relocation, demand, relocation, maintenance. Admission reserves an
       MSHR, a writeback tracker and two data-op entries for the op, and a
       retry slot for a demand op. A destination pass and a maintenance step
       that can write back reserve a writeback tracker and two data-op
       entries, a row capture and the other passes nothing. Admission depends on
       registered state only. A credit count for the S4 buffer replaces the
       buffer's occupancy, so no path runs from the S4 compares to S0. The
       oldest ready retry entry is picked in the cycle before and registered
       with its request, so the replay and the IDF behind it start from
       flops. The MSHR pass is picked the same way: the lowest requesting
       MSHR other than the one offered is registered with its line, and it
       replaces the offered pass when S0 takes that pass or none is offered.
       A new pass request is therefore offered two cycles after it is set.
       The redirty pass is picked the same way, straight from the data
       side's requests, so no S0 choice and no IDF input reads the data
       side. A redirty request falls only after its own pass has committed,
       so a registered pick that S0 has not taken is still wanted.
       The ops above the replay in the order and those below it are built
       apart, and the offer of the replay head only makes the final select.
   * - I1 to I3
     - IDF of the tag under both key slots in parallel, two rounds per stage.
       An evict pass reads the reverse pointer here.
   * - S4
     - Head of a 5-entry buffer behind I3, since the IDF cannot stall. Row
       selection against the relocation pointer. The old rows are compared
       with ``P`` and ``P + 1`` at I3, from four registered copies of the
       pointer (one per group of four banks), and S4 picks between the two
       results with one registered bit that tells whether the pointer has
       stepped since. The pointer steps at most once in that time (steps are
       at least 29 cycles apart, and an op spends at most 26 cycles from I3
       to leaving S4), which the slice-control checker asserts. RAW check.
   * - S5
     - Tag read address to every bank.
   * - S6
     - RAM read and its output register. Lock, retry-line and cap
       comparisons run here and are registered for S7.
   * - S7
     - Tag data usable. Parallel tag compare on the stored bits, hit
       vector, victim candidates and draw, poisoned-line check. The kind of
       the op (pass, invalidate, redirty, maintenance, capture, move,
       demand, replay, write) is decoded from the S6 op and registered
       beside the S7 op, so the candidate pools, the draw and the data-op
       records of the skewed decision start from flops. The tag write
       enables of a maintenance or redirty pass do not wait for its retry
       flag, because a pass that goes again has cleared its own enables, and
       the entry of an entry step is built before its scope test. The 16
       SECDED decoders run beside the decision and feed only the repair
       write, a replay flag and the clear of the op's own write enables. An
       op that read any entry with a nonzero syndrome drops its decision,
       writes the corrected or invalidated entry of the one bank that it
       reports and replays, so no path runs from the tag register through a
       decoder into the decision.
   * - S8
     - Decide and commit: tag writes, reverse-pointer writes, MSHR and
       tracker allocation, commit-order queue write, retry push. The
       victim read of a dirty victim is added to the queue write here, from
       the victim's registered dirty bit. The per-bank error flags and
       syndromes arrive in registers, and the reported bank is chosen.
   * - S9
     - Tag error report to the log, and the repair-table update.

A stuck bit brings a tag error back after its repair. Each slice keeps a
repair table of four locations (bank and row), compared with the rows of
the op at S6 and registered as two bank vectors for S7. An error read again
at a repaired location retires it: the entry is invalidated as
uncorrectable, and from then on the retired vector masks the location out
of the compare, the pools and the error flags, as if it were an invalid
locked entry. The rules and the log are given in the interface
specification (Tag repair table).

A pass rewrites only the entry that it reports. The bank is chosen at S7
from the decoder flags by the same priority as the report (uncorrectable
and retiring entries first, then the lowest bank), and the one-hot result is
registered as the repair write enable. The other failing entries keep their
code words and are reported by the repeated passes, one each.

The repeat limit lives in ``bslc_sctl_decide_limit`` inside the repair unit.
It keeps a count of repeats for tag errors and a vector of excluded banks
for every source that can repeat an op:

* the 32 retry slots (a demand takes its slot when it is pushed),
* the MSHRs (invalidate and evict passes) and the writeback trackers
  (redirty passes),
* the relocation trackers, once for captures and once for moves,
* the banks of the array walk's entry steps and its one row read,
* 16 places for address-walk lines, found by tag, since the address walk
  holds at most 16 lines in flight or queued.

The place of the S6 op is read and registered as a limit flag and an
excluded-bank vector for S7. The vector is ORed into the retired vector, so
an excluded bank needs no new logic in the compare or the pools, and the
limit flag turns every failing entry of the op into a retiring one. At S8 the
place is updated from the outcome of the pass: a tag error counts one more
repeat (saturating at the limit) and, past the limit, adds the reported
bank, a wait on a lock clears the vector, and any other end clears both.
Past the limit a location that is not in the table is kept out of it. A
correctable entry invalidated there whose corrected entry is clean or
invalid loses nothing, so the report unit takes its line address from the
corrected entry at S7 and reports it as correctable, which sets no loss. Both
flags reach S7 from registers and the update starts from S8 registers, so
the limit adds no logic between the tag RAM output and a write enable.

The metadata read-modify-write loop runs RAM, register, logic, register, RAM.
The wide compare of S7 and the decision of S8 never share a cycle with a RAM
access, which is the loop that the reference study found on the critical
path of its decoupled design ("Randomized Caches in Hardware: Challenges and
Trade-offs", Section V, Diagnosing the Critical Paths).

Commit at S8 is the ordering point of the slice. Operations on one line
commit in arrival order, and data ops for one location execute in commit
order. Unloaded, a line request becomes a data op 10 cycles after its
crossbar request.

Decoupled lookup and decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the decoupled build S7 gets 24 tag entries, the twelve ways of each skew
at that skew's row, and an evict pass also brings the reverse pointer that
it read at I1 and decoded by I3. As in the skewed build the decision runs on
the stored bits, and the 24 SECDED decoders feed only the repair write and
the replay flag.

These are computed side by side at S7 (BU-8):

* 24 raw compares of valid, tag and epoch, and the hit entry with its
  forward pointer through a one-hot AND-OR;
* a way draw in each skew over its invalid unlocked tags, from the same
  random byte, so the skew compare and the tie bit only select between two
  finished draws;
* five victim draws over the 24 banks, one per pool, so the late choice of
  pool only selects a finished draw. The pools are every unlocked valid tag
  for a fallback, the partition's own tags for an over-cap fill, and for a
  move the invalid locations in new-key rows, all invalid locations and
  every location that it may use;
* the owner check of an evict pass, 24 compares of the forward pointers with
  the pass's data entry, masked by the one bank that the pointer names;
* the held-entry vector, which marks the banks whose forward pointer an MSHR
  with a pending evict pass holds (including the allocation at S8). It is a
  compare on the tag register, so it is applied after the draw: a drawn
  victim that it marks is not used and the op replays to draw again, and a
  capture that would take a marked tag is abandoned (LE-4).

Each draw counts its candidates one-hot in groups of four and sums the
group counts with AND-OR terms, so no carry chain lies on the path. The rank
that the random byte picks among ``k`` candidates, ``floor(r * k / 256)``, is
read from a table built from ``r`` alone beside the counts, and a candidate is
drawn when its rank equals the entry of its pool's count. Whether an
allocating miss has a usable candidate is tested after the rest of the
decision, because the draw is the last input to settle. The result is
registered on its own, and a miss without a candidate is dropped at S8 as a
retry, in the same way as a hit whose data entry is held (below).

Line and location locks are compared at S6 and registered, as in the skewed
build. The forward pointer of a hit exists only in the tag register, so its
compare with the data entries of MSHRs and trackers runs at S7 next to the
decision and is registered. A hit that it finds held is dropped at S8 and
pushed to the retry FIFO with that holder, in the same way as a replay after
a tag error. The flag is a register and gates only write enables, queue
pushes and counts, so no path runs from a RAM through the compare into
another RAM.

The decision chain ends in one-hot choices, which are registered for S8
beside the values they choose between:

* the holder of a retry, which is an older retry entry of the line, the
  MSHR of the line or of the location, the writeback tracker, the
  relocation tracker of the line or of the location, or the stopped row,
  with every candidate's index registered;
* the bank vector that the commit writes, which is the hit, the picked
  location, the owner or the own tag of an evict pass, the two banks of a
  move, or the result of a maintenance step, with every vector registered.

At S8 the commit record builds the tag write enables and the holder's kind,
index and generation from these registers, so no write enable depends on
the tag register through the compare and the decision in one cycle, and the
chain does not end in a wide multiplexer.

What the pick decides is also put together at S8, from registers that the
draw feeds directly and not through the chain:

* the bank and row of the picked location, from the registered pick vector
  and rows;
* the location, tag and partition of a victim read, and whether it is
  queued at all, from the registered fields and dirty bit of the pick;
* the location of a fill's data op and its reverse-pointer address, from
  the registered fill location;
* the forward pointer of a fill into an invalid tag, which is the drawn
  entry, put into every bank that read no error.

The reverse pointer of the picked location is built at S7 from the pick,
beside the chain, and registered. It is chosen against the own pointer of an
evict pass by the op kind alone. Built at S8 it would sit in front of the
pointer encoder and the write stage of the pointer array, whose copies of
the write data make that path long at full size. The writeback-tracker and
data-op counts that an op hands back are worked out at S8 from its
registered queue entries.

The generation of an MSHR or a relocation tracker is read at S8 from its
registered array by the registered index. It is the value that a read at S7
would give. An MSHR that S6 saw holding is picked as free only after its
release shows at S7, so a new allocation of it steps the generation at the
S8 of a later op. A row capture is issued only while every tracker is free,
and it takes eight stages to commit, so no tracker that S6 saw holding is
captured again by S8. A writeback tracker can be freed and taken again two
cycles apart, so its generation is read at S7 and registered, as is that of
an older retry entry.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Op at S8
     - Commit
   * - Hit
     - Data op at the forward pointer. A write sets the dirty bit.
   * - Miss, invalid tag, sequential draw
     - New tag with the drawn entry, fetch or full-line write, reverse
       pointer of the entry. The entry has no owner.
   * - Miss, invalid tag, random draw ``D``
     - New tag with ``D`` and an MSHR with its evict pass pending, also for
       a full-line write. A partial write loads the merge buffer. The fetch,
       the full-line write and the reverse pointer wait for the pass.
   * - Miss, fallback or over cap
     - The victim is replaced and its entry reused. A dirty victim's read is
       queued ahead of the fill ops. The reverse pointer is rewritten.
   * - Evict pass
     - The owner is invalidated and a dirty owner's read of ``D`` is queued
       ahead of the released fetch or full-line write. The reverse pointer of
       ``D`` names the MSHR's own location. A full-line write frees its MSHR here.
   * - Evict pass, uncorrectable pointer
     - The own tag takes a new draw ``D'`` and the MSHR sends a pass for it.
       An entry handed out in order has no owner, so the pass then commits
       at ``D'`` at once. Without a ready entry the pass goes again.
   * - Row capture
     - Trackers take the valid current-key entries, and ``P`` steps. An
       abandoned capture changes nothing.
   * - Destination pass
     - The destination takes the tag with the same forward pointer, dirty
       when the tracker's flag is set. The source is cleared at its captured
       row and the reverse pointer rewritten. The tracker is freed.
   * - Write to a line in motion
     - Data op in place at the tracker's entry, and the tracker's dirty flag
       is set. The tag is not written.

Each bank is written at the row its skew read, except the source of a move,
which is written at its captured row. The owner record of that location is
taken from the moving line, since it was not read. A commit writes at most
one reverse pointer. A replay after a tag error writes only the repair of
the reported entry, at the row that was read.

Hazards
~~~~~~~

* RAW. An op at S4 waits while an older op at S5 to S7 has the same row in
  any bank and may write it. An op at S7 writes at the end of its S8, on the
  edge at which an op leaving S4 would read, so S5 to S7 is the whole
  window. The wait is at most three cycles, and only older ops move during
  it. Because rows differ per bank, the check is per bank, not per set. In
  this build every op may write. In the decoupled build the check is per
  skew and also covers the source row of a move.
* Locks. MSHRs, writeback trackers and relocation trackers hold locks. An
  MSHR holds a line address and, when it installs the line, a location
  (bank, row). A writeback tracker holds a line address only. In the
  decoupled build a holder can also lock a data entry. A request whose line,
  hit location or data entry is locked goes to the retry FIFO. A locked
  victim or destination candidate is excluded.
* The lock comparisons run at S6 against the holder tables. There is no
  separate bypass from the allocation at S8. Two ops that meet on a line or
  a location share a row in some bank, so the RAW wait keeps them three
  cycles apart, and the older op's S8 has updated the tables before the
  younger one reaches S6. The relocation row-read pass writes no tag, but it
  counts as a writer of its row in every bank, so the same argument holds for
  the trackers it allocates and no same-cycle compare with S8 is needed
  (CE-4 and CE-5 in Protocol model findings of the interface
  specification).
* Victim lines that a queued data op will hand to a writeback tracker are
  locked from the commit on by comparing the commit-order queue at S6. A
  request that meets such an entry retries without a holder and replays at
  once.
* Retry FIFO (``RETRY_DEPTH`` entries, in age order). An entry records its
  holder (an MSHR, a writeback tracker or an older retry entry of the same
  line) with the holder's 2-bit allocation generation, so a later allocation
  of the same MSHR, tracker or retry slot is told apart from the one the
  entry waited for. It is ready whenever that holder no longer holds the
  matching lock. The test is a level test at the push and in every cycle
  after it, so a release between S6 and S8 is never missed. A new request
  for a line that has a retry entry also goes to the retry FIFO, so it
  cannot overtake. Ready entries replay through S0 in order and back to
  back, with the IDF recomputed. An entry leaves when its replay commits. A
  replay that meets a lock again updates its holder and stays, and a younger
  replay of the same line behind it is squashed at S8 and stays. An MSHR
  freed while the oldest entry waits for one is kept for it.
* Replay head. Each entry has a registered ready bit, written in every
  cycle with the level test of its holder on that cycle's state (the entry
  is valid, not in flight, and its holder no longer holds the matching
  lock). The head for the next cycle is the oldest entry whose ready bit is
  set and that is valid and not in flight, leaving out the current head
  when S0 takes it in this cycle, and it is registered with its request. A
  holder released in cycle t therefore gives a ready bit in t + 1 and a
  replay at S0 in t + 2 at the earliest. The head is not offered to S0
  while it waits on an older entry of its line that is valid, not in
  flight and of the generation the head recorded. That test is registered
  with the head: it is worked out on the entry state that the S8 updates
  and the take write in the same cycle, for the head picked with and
  without the take, and the take chooses between the two results, so the
  offer is a flop. The retry checker asserts that it equals the test on
  current state. Such a head can be picked again for up to two cycles after the older
  entry failed, until its ready bit drops, and is held back each time, so
  the younger entry never passes the older one.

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
  buffer, and the fill is merged under the mask. A read miss forwards the
  merged fill to the ROB in the same data op that writes the array.
* A full-line write miss is not fetched and takes no MSHR. It writes its tag
  at S8 and queues the read of a dirty victim and then its full write, and
  data ops for one location run in commit order, so a later request for the
  line simply hits behind it.
* Downstream, each MSHR issues one AR with its index as ID. Fill beats land in
  a 64-line fill buffer. RREADY and BREADY are always high outside reset.
* A failed fill with merged bytes sends them out as a masked write (ID 0x41)
  on the tracker kept back for it, before an MSHR-issued pass invalidates the
  line. The fill op waits until that tracker is free (CE-1 in Protocol model
  findings of the interface specification), and the MSHR keeps its line and
  location locks until the invalidating pass commits. Waiters then replay.
* In the decoupled build an installing MSHR also holds its data entry, and
  its location is a skew, a way and a row. After a random draw it keeps the
  request, write slot and full-line flag of the miss, which its evict pass
  carries so that the pass commit can queue the fetch or the full-line write.
  A full-line write takes an MSHR in that case and frees it at the pass
  commit. The evict pass is requested beside the invalidating pass, and the
  lowest MSHR with either request is issued first. A pass that replays goes
  again as the same kind, and a new entry after an uncorrectable reverse
  pointer sends a new evict pass. An evict pass reserves a writeback tracker
  and two data-op entries at S0, as a demand op does.

Writeback trackers
~~~~~~~~~~~~~~~~~~

The data half holds ``WBTS`` trackers (64) and 16 line-data entries. Every
downstream write of the slice (victim, relocation eviction, clean,
non-allocating write miss, failed-fill write-out) has a tracker that locks
its line address until its B returns. A request for that line retries, so no
two writes of one line are in flight and no read overtakes a write. A data
entry is freed as soon as its W beats are sent. An error on a writeback B
adds the line to the poisoned-line table.

A clean keeps its line resident, so it is handled apart.

* The victim read of a maintenance writeback carries two flags in its
  tracker field, which only swap ops use otherwise. One marks the writeback
  as maintenance, the other a line that stays resident.
* When the B of such a clean carries an error, or its victim read finds an
  uncorrectable word, the tracker is not freed. It keeps the line lock and
  asks slice control for a redirty pass, which sets the dirty bit of the
  line where it stands. The pass commit releases the tracker (LE-6 of the
  design review).
* A release waits for a cycle without a dropped victim and holds the B queue
  in its own cycle, so one tracker is freed per cycle and the one-bit credit
  pulse counts every release.
* The data side reports each maintenance writeback when its tracker is
  freed, and each one that failed, so the engine can count them and set
  ``MNT_STATUS.WB_ERROR``.

Data pipeline
~~~~~~~~~~~~~

One data-op queue (32 entries) per slice takes the data ops of the
commit-order queue and issues them in order.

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
   * - ``DOP_SWAP_WR``
     - Read-merge-write of the slot's data at the source location of a line
       in motion, before its source read, with the dirty state of the
       tracker. It runs and is acknowledged as ``DOP_WR_MERGE``.
   * - ``DOP_SWAP_RD``
     - Read the source location of a line in motion into its swap entry,
       filling only the bytes that no merge has written, and record the
       destination location.

The queue and the fills feed a five-stage pipeline that issues one line op
per cycle. A fill whose data is complete goes ahead of the queue head.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 0
     - Issue from the queue head or a fill. The array and the write-data
       buffer are read for the head (or the fill candidate) ahead of the
       issue decision, so no stage-3 result and no response backpressure
       reaches a RAM enable. A read that is not issued is dropped.
   * - 1
     - Array read.
   * - 2
     - Array output register. SECDED check of the eight words, and the
       choice of old data (array, fill or refetched line) and new data.
   * - 3
     - Correction, merge under the byte mask, SECDED encode, read response,
       write acknowledgement, writeback data entry and fill completion.
   * - 4
     - The coded line is registered, then written to the array directly or
       through the write queue.

* The array port gives reads priority. A write from stage 4 that meets a
  read, or finds an older write waiting, goes into a 2-entry write queue
  and lands at a later cycle without a read, so writes stay in order. A read
  waits only while the queue is full and stage 4 holds another write.
* Same-location interlock. An op at the queue head that reads the array
  (read, merge or victim read) waits while an op at stages 1 to 4 or in the
  write queue will write the same location. Writes need no wait, since
  they land in order. A correction write-back is known only from stage 4
  on. The younger reads issued before that correct the line by themselves,
  and the write-back still lands ahead of every younger write.
* The swap buffer holds 16 lines in flops, one per relocation tracker, each
  with a written mask, poison flags per word and its destination. Once an
  entry's source read is done and no merge or source read for it is in
  flight, its line is coded and written straight to the array port ahead of
  the head's read. It takes no queue entry, so the in-order queue never idles
  behind it. It waits while an older op writes or reads its location in
  stages 1 to 4 or in the write queue, which makes it the one write that
  treats reads of its location as writes. The release pulse follows one cycle
  after the write.
* A head op whose location is a pending destination does not touch the
  array. A full or partial write merges into the swap entry once its source
  read is done, with the poison rules of an in-place merge. Every other op
  waits until the destination write has landed.
* Three rules keep the array port fair. A fill that is sure to issue leaves
  its cycle to queued writes, the write queue takes the port after a dropped
  read, and a destination write goes ahead of the head.
* Each op carries the dirty state that its commit saw. A single-bit error is
  corrected on the fly, and the corrected line is written back and logged.
* An uncorrectable error found by a read or a merge of a clean line squashes
  that op at stage 3 together with the ops behind it at stages 1 and 2,
  before any of them has an effect. The queue rewinds to the failing op,
  and the data side fetches the line with ID 0x40 into its own line
  register, writes it into place and then runs the op again. Later ops on the
  line therefore keep their order, as the hold of the design review
  intended, and no op is sent back past S8. One refetch runs at a time per
  slice. If the refetch fails, the op runs again without a second refetch
  and carries the response code of the refetch (SLVERR or DECERR) in place
  of the SLVERR a dirty line would give.
* An uncorrectable error in a dirty line answers a read with SLVERR and is
  logged. When the line is written again, failing words that the write does
  not cover whole are encoded with the poison pattern given in Word layouts
  of the interface specification, which always decodes as a double error. A
  merge that writes bytes into a poisoned word returns SLVERR. Poison flags
  travel with line data through the swap buffer and writeback staging and
  are recreated at the destination.
* A dirty victim with an uncorrectable error is not written back. Its line
  address goes to the poisoned-line table (8 entries per slice, checked at
  S7).

Victim selection
~~~~~~~~~~~~~~~~

The random bits come from a keyed generator rather than a bare LFSR. A
62-bit counter ``c`` steps once per cycle after initialization, and the block
``{c[61:32], 2'b11, c[31:0]}`` (lane 3 in the IDF block format) runs through
a cipher instance of its own keyed with the current key. The low 8 bits
``r`` of the output pick the victim among the ``k`` candidates of the pool
as the candidate of rank ``floor(r * k / 256)`` in bank order, so every
candidate is drawn alike to within 1/256 and no divider is needed.

* Skewed. The pool is the unlocked candidate ways of the partition's own
  lines when the partition is over its cap and has one, otherwise the
  invalid unlocked ways if there are any, otherwise every unlocked way.
* Decoupled. The fill takes the skew with more invalid unlocked tags (random
  on a tie) and a random invalid way there. Its data entry comes from a
  sequential pointer until the first wrap after reset and from a random
  global draw after that. A drawn entry held by a lock holder is rejected.
  The MSHR then issues an evict pass that reads the reverse pointer afresh,
  checks that the owner is valid and points back at the entry, invalidates
  it and hands it to a writeback tracker if dirty. An entry without a valid
  owner is used as is. An owner at the requesting MSHR's own tag location
  also counts as no owner. That happens when an invalidation (an
  uncorrectable tag error, for example) left the reverse pointer in place and
  the new line was written into the same tag, and evicting it would drop the
  new line and write the entry's stale data to its address. When neither
  skew has an invalid tag, a random tag of the two rows is evicted and its
  data entry reused.
* Partition caps. Each slice enforces a quarter of a partition's cap. A fill
  from a partition at or over its cap replaces one of that partition's own
  candidates when one exists. The occupancy count is sampled at S6 and
  registered for S7, so it can be up to two commits stale.

Data-entry draw
~~~~~~~~~~~~~~~

In the decoupled build the draw unit (``bslc_sctl_draw``) keeps four checked
data entries ready for the S7 decision and offers one of them in every cycle.

* After reset a pointer hands out entries 0, 1, 2 and so on until it wraps.
  Such an entry has no owner, so it is offered with a sequential flag and
  its miss commits without an evict pass. The reverse-pointer array is not
  cleared after reset. Every entry therefore passes the pointer exactly once,
  and its first commit writes its reverse pointer before any evict pass can
  read it.
* After the wrap a candidate is taken from the keyed generator, from the
  bits above those that the S7 decision uses.
* One candidate is checked per cycle, from registers into the ready slots.
  It is compared with the data entries of the installing MSHRs, of the victim
  reads that have not yet retired and of the busy relocation trackers, with
  the entries that the op at S8 takes in the same cycle, and with the
  entries already waiting. A held random candidate is dropped and the next
  one is drawn. A sequential candidate is never dropped.
* The waiting entries are compared in every cycle with what the op at S8
  takes (its MSHR's entry, a victim's entry handed to a writeback tracker,
  and the entries of a row capture). A match leaves its slot and is not
  offered in that cycle.
* An entry leaves its slot only when the op that was offered it commits
  with it at S8, so a retried or replayed miss loses nothing. In the cycle of
  that commit the entry is not offered to the op behind. Four slots let
  misses commit back to back.
* Sequential entries are offered ahead of random ones and the oldest
  waiting entry first. The first pass therefore hands the entries out in
  order, except that an entry whose miss did not commit can follow the ones
  behind it, and every sequential entry has been offered before the first
  random one.
* When no checked entry is ready, the miss goes to the retry FIFO with the
  holder NONE and replays at once.

The data entries of victim reads are kept in control in commit order. Each
committed victim read adds its entry, and each victim read that the data
side retires releases the oldest, because victim reads retire in commit
order.

Rekey and relocation
~~~~~~~~~~~~~~~~~~~~

A transition starts when the key controller loads a new key into the
next-key slot of every slice and raises ``kc_trans_active``. Each slice then
moves its lines row by row from their old-key rows to their new-key rows,
under a relocation pointer ``P`` that starts at 0. The transition ends when
every slice reports that its pointer has passed the last row and its
trackers are free. The epoch parity then flips and the key port opens again.

* Each slice counts its own demand accesses and owes one row per
  ``RELOC_PERIOD`` accesses. Relocation passes normally take S0 slots that
  demand leaves free. A debt of two rows raises them above demand, so the
  rate in accesses holds while relocation can move rows as fast as they fall
  due. When demand is faster the debt grows and is paid ahead of demand, as
  the interface specification states (Address mapping, Rows). Without
  traffic a slice finishes the rows it owes and goes quiet.
* Stop. For row ``r`` the engine first stops demand fills from choosing any
  location of row index ``r``, in every bank and either epoch. A demand miss
  whose only candidates lie in the stopped row waits in the retry FIFO with
  the row as its holder, until the pointer has passed the row.
* Wait. The capture starts when every relocation tracker is free and no MSHR
  holds a location in the row. The check uses registered comparisons spread
  over several cycles and never meets the pointer fanout in one cycle, which
  was the critical path of the relocating design in the reference study
  (Section V, Diagnosing the Critical Paths).
* Capture. A row-read pass reads row ``r`` of every bank. It counts as a
  writer of that row for the RAW wait, so an op that touches the row waits
  at S4 until the pass has committed. At S8 it hands every valid old-epoch
  entry of the row to the relocation tracker of its bank (16 trackers,
  separate from the MSHRs) and sets ``P = r + 1``. The pointer therefore
  moves only in a commit, and no lookup can pass the row between the read
  of its tags and the trackers taking their locks.
* Move. Each captured line takes one destination pass, a lookup of its own
  address under the new pointer. The candidates are every bank but the
  source bank, less locked locations. An invalid candidate in a new-key row
  comes first, then any invalid candidate, then a random eviction, whose
  dirty victim goes to a writeback tracker as on a miss. The stopped row may
  be used, and a line placed in an old-key row is captured again with that
  row. The commit writes the destination tag and invalidates the source, and
  queues the source read into the line's swap-buffer entry. A pass that finds
  no candidate is reissued later by its tracker and never enters the retry
  FIFO.
* Release. The data side writes the swap entry straight to the array port
  as soon as it is complete, ahead of the queue head and without a queue
  entry, so the in-order queue never idles behind it (design review BU-2).
  The tracker is released when that write lands.
* A tracker locks its line from capture to its destination pass, its source
  location until then, and its destination location from then until release.
  A read that meets the line lock waits in the retry FIFO with the tracker as
  its holder. A write that meets it is merged at the source location by a
  read-merge-write with the tracker's dirty state, so it checks the source
  data itself and is answered as a write to the line out of motion. A clean
  line is refetched by that write, and in a dirty line its bytes aimed at a
  word that stays uncorrectable are dropped with SLVERR. The source read
  later takes the merged line. The destination tag is dirty when the source
  was dirty or a merge took place. After the destination pass the line is found at
  its destination. A write that reaches the head of the data-op queue while
  the destination write is pending merges into the swap entry once the
  source read is done, and a read waits until the destination write lands.
* Errors in motion. The source read corrects single-bit errors and logs
  them. A clean line with an uncorrectable error is refetched into the
  unwritten bytes of its entry. A line that took a write before the source
  read is dirty by then, and the write has already checked the source. In a dirty line the poison flags of the
  failing words travel in the entry and are recreated at the destination,
  unless a merge has overwritten the whole word.
* Relocation passes count as neither hits nor misses. A move leaves the
  occupancy counters unchanged, and an eviction by a destination pass
  decrements them.

The swap buffer follows the reference study (Section IV-B, CEASER-S-specific
Implementation).

Relocation in the decoupled build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bslc_sctl_dec_reloc`` keeps the debt, the overdue priority, the stop of
row ``r`` and the wait of the skewed engine. What changes is that only the
tag moves, so a tracker is done when its destination pass commits. The
commits themselves are in the table of the decoupled decision above.

* Trackers. There are 24, one per bank. The capture reads row ``r`` in both
  skews and gives every valid old-epoch entry to the tracker of its bank,
  which records its tag, partition, dirty bit and forward pointer.
* Dropped capture (LE-4). The decision drops the capture at S8 when one of
  the captured entries is owed an evict pass by an MSHR, using the
  held-entry vector of S7. A dropped capture takes no tracker and leaves
  ``P`` where it is. The engine then copies the evict-pending vector of the
  MSHRs and issues the capture again, after the usual wait, once every pass
  in that copy has committed. The copy holds the MSHRs that blocked the
  capture and possibly others, which saves keeping their numbers. Each of
  those passes commits on its own, so the wait ends.
* Draw recheck. The draw unit removes the captured forward pointers from its
  ready entries in the capture's S8, so no miss behind the capture is handed
  an entry of a line in motion.
* Move. Each captured line takes one destination pass, a lookup of its tag
  under the new pointer, which carries the tracker's data entry and its
  source location ``{skew, way, row}`` in the op. A pass that finds no
  candidate is issued again by its tracker. The tracker is released in the
  commit of its pass, and nothing is left for the data side to do, since
  there is no swap buffer and no destination write.
* Locks. From the capture to the move commit a tracker holds its line, its
  source location and its data entry. There is no destination lock. The
  line and source compares run at S6 and are registered for S7, and since
  all busy trackers come from one capture each skew needs one row compare.
  The stop compares the two S6 rows with ``P`` in the same way. The data
  entries go out as vectors to the data-location compare and the draw.
* Writes in motion (LE-7). A write that meets a tracker's line lock runs in
  place at the line's data entry and is acknowledged there. Its commit sets
  the tracker's dirty flag, which the destination pass reads at S7. A write
  just ahead of the pass is never missed, because the two look up the same
  rows and the RAW wait keeps them three cycles apart. A read that meets the
  line lock waits in the retry FIFO with the tracker as its holder and
  replays once the tracker is released.
* Pause. ``mnt_reloc_pause`` holds relocation at a row boundary. A capture
  already issued runs to its commit or its drop, and its trackers finish
  their moves. No capture starts while the pause is seen, and once none is
  in flight the stop falls too, so demand fills are not kept out of row
  ``P`` for the length of a walk. The debt keeps counting while paused, as
  in the skewed build, and the rows owed are caught up after the walk ahead
  of demand. ``reloc_paused`` rises from a flop once no capture
  is in flight and every tracker is free. The maintenance engine of the
  slice drives the pause, and its clean locks hold a row from its capture
  through the row probe, as in the skewed build.

A row costs one capture and at most 24 destination passes in the tag
pipeline, and a dropped capture one slot more. Relocation adds no data ops
in this build. The read-hit test with relocation at one row per 64 accesses
(``perf_reloc_dec``, run by ``make perf``) measured a cost of 0.02 points
against the target of 3, with 127.9 bytes per cycle both with and without
rekeying and 31 rows relocated by the slowest slice in its 4,000-cycle
window.

The engine has a unit test of its own (``sctl_dec_reloc``,
``sctl_dec_reloc_s2``, ``sctl_dec_reloc_rows64`` and
``sctl_dec_reloc_reset`` in the test list). Its
bench drives the S0 grants and the S8 commits, and keeps a model of the
rows, the trackers, the owed evict passes and the pointer. It checks every
cycle the pointer, the overdue flag, the tracker state and locks, the
registered compares and the paused flag, and at each grant that a capture
waited for the owed passes, the pause and the wait. It also plants drops
behind a draw or a redraw at S8, retried and dropped captures together,
failed passes, writes in motion and, in the last line, resets in the middle
of a transition.

Maintenance engine
~~~~~~~~~~~~~~~~~~

The sequencer in the register block (``bslc_regs_mnt``) accepts or refuses a
start, sends the operation to the four slices one cycle after the write of
``MNT_CTRL`` and collects one done pulse from each. Each slice has its own
engine (``bslc_sctl_mnt``), which latches the operation, issues maintenance
passes into the tag pipeline and reports done once its walk is over and its
count of maintenance writebacks has returned to zero. The S7 decision of the
passes is in ``bslc_sctl_decide_mnt``, beside the demand decision.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Pass
     - Work
   * - ``SCTL_PASS_MNT_LINE``
     - Lookup of one line address with the rows of the pointer rule. A hit
       is cleaned or invalidated at S8. A line that meets an MSHR, a
       writeback tracker, a relocation tracker or a queued victim read goes
       back to the engine.
   * - ``SCTL_PASS_MNT_ROW``
     - Read of one row in every bank, with the scope compare on all 16
       entries at S7. Entries that need no writeback and are not locked are
       settled in the same commit. The others are returned as a mask.
   * - ``SCTL_PASS_MNT_ENTRY``
     - The same row again, acting on the one bank named in the op. It can
       write back, so it holds a tracker and two data-op credits.
   * - ``SCTL_PASS_REDIRTY``
     - Lookup of the line of a failed clean, which sets its dirty bit and
       releases the tracker.

* Address walk. The engine steps a group counter from ``lo[33:2]`` to
  ``hi[33:2]`` and rebuilds the slice's own line of each group from the
  slice hash, one group per cycle into a candidate register. Lines that go
  back wait in a 16-entry queue and are looked up again. Issue stops while
  lines in flight and queued lines would fill the queue, so every returned
  line has a place.
* Array walk. The engine raises ``mnt_reloc_pause`` and waits until
  relocation reports that no capture or move is left, then walks the rows.
  The pause is held until the operation completes, which also covers the
  three cycles that the row probe of relocation takes to see a new clean
  lock.
  One row pass is in flight at a time, followed by the entry steps of its
  mask, and the next row starts once every step of the current row has
  committed.
* Clean locks. A clean that keeps its line takes one of 8 location locks per
  slice, reserved at S0, from its commit until its tracker is freed. Victim
  and destination candidates exclude a locked location, and relocation
  counts a locked location in the row it waits on as it counts an MSHR. A
  clean in the address walk is sent back while its row is stopped for a
  capture, so the 20-cycle wait of the capture also covers cleans in flight.
* Poisoned lines. The address walk clears a matching table entry at the S8
  commit of each line. An array walk that invalidates by range or for the
  whole cache clears the entries in its scope in one cycle after its last
  row, except the entries that its own failed writebacks added. The engine
  marks such an entry when the add comes in the cycle that a maintenance
  writeback other than a clean leaves its tracker, since the data side adds
  at most one line a cycle, and clears the marks when the next operation
  starts. The sweep waits until every writeback tracker that was busy when
  the walk left its last row has released, so a victim in scope that fails
  meanwhile is removed as well. Trackers allocated during the wait do not
  extend it.
* Share. An issue counter gives maintenance the S0 slot after 15 cycles of
  waiting, ahead of replays, relocation and demand, and holds those back while
  the step waits for its credits. Otherwise maintenance takes only slots
  that nothing else wants. Four ports can offer two lines per cycle to one
  slice, whose S0 admits one op per cycle, so without the counter a walk
  would never run under that load. With relocation paused the transition
  could not end either.
* Timing. The scope compare of the row pass rebuilds 16 line addresses and
  compares each with both range ends at S7, beside the tag compare. The
  tag part and the two folded low bits are compared apart, so the fold runs
  beside the wide compares. The result only feeds the write enables and the
  pending mask registered for S8.

In the decoupled build ``bslc_sctl_dec`` has the same engine, sized for 24
banks with a 5-bit bank in the op's ``AUX`` field, and the decisions are in
``bslc_sctl_dec_decide_mnt`` beside the decoupled decision. We kept the
rules of the skewed build and changed only what the arrays need:

* A row pass reads row ``r`` of all 24 banks, both skews at the same row,
  and compares 24 entries. An entry step names one of the 24 banks.
* An invalidation writes an invalid entry and leaves the reverse pointer of
  its data entry as it is. The entry is reclaimed when it is next drawn,
  because the owner check then fails, so a whole-cache invalidate followed
  by misses keeps forward and reverse pointers mutual inverses (LE-5).
* The victim read of a clean or clean-invalidate reads the entry's data
  entry (its forward pointer). It takes the data-entry hold of a writeback
  tracker until the read has issued, as the victim read of an eviction
  does, so a clean-invalidate's entry is never drawn under its read.
* An entry whose data entry an MSHR is about to evict (the held-entry
  vector) counts as locked for every maintenance pass, which retries it
  after the evict pass. The walk and the pass therefore never both find the
  line dirty.
* Clean locks keep their location out of every victim and destination pool,
  as MSHR locks do, and a hit on a clean-locked line goes ahead, as in the
  skewed build. A clean's data entry stops being held once its victim read
  has issued, so an evict pass that draws it and finds the clean-locked line
  as its owner goes again until the clean's B. A failed clean therefore
  always finds its line in place (LE-6).
* Maintenance steps that can write back hold a writeback tracker and two
  data-op credits from S0, and the decoupled commit returns the unused ones,
  as for an evict pass.

The slice unit test ``slice_mnt`` (``make test``) runs every operation and
scope at ``ROWS`` 32, ranges of 1,024 and 1,025 groups with the walk each
takes, cleans with failed writebacks and with uncorrectable data, the
removal of poisoned lines, operations under traffic, under a full read load
and during transitions, and ends with a flush that must leave memory equal
to the test's reference of every line. A whole-slice clean of
512 dirty lines took about 3,000 cycles unloaded and about 6,600 with a read
request offered in every cycle. With the share counter removed from a copy
of the design, the clean under 70% load did not complete in 200,000 cycles.

The unit test reads the 16 skewed tag banks and runs only the skewed control.
The decoupled decisions are tested through the top-level maintenance tests
on the decoupled build (the ``_dec`` lines of the test list).

Key controller and registers
----------------------------

The key controller owns the epoch. After reset it holds ``key_ready`` high
until the first key has been loaded into slot A of every slice.
Initialization ends when that key is in and every slice has cleared its
tags, and only then do the AXI ports open.

A later key goes to the next-key slot of every slice at once, in the cycle
after the handshake, and ``kc_trans_active`` rises in the cycle after that.
Every slice then relocates on its own and reports ``sl_reloc_done`` from a
flop once its pointer has reached ``ROWS`` and its trackers are free. The
controller ends the transition in the first cycle in which all four report
done. In the next cycle the epoch flag ``kc_epoch`` has flipped,
``kc_trans_active`` has fallen, the epoch count has stepped and
``EPOCH_DONE`` is set in the interrupt status. The end pulse goes to the
interrupt block without a register, so all four happen in that one cycle.

* ``key_ready`` is a flop. Its next value needs ``CTRL.REKEY_EN``, the end
  of initialization, no transition and no key taken or being loaded, so at
  most one key is ever pending and the next-key slot is never written
  during a transition.
* ``sl_reloc_done`` includes ``kc_trans_active`` in each slice, so the done
  of the previous transition cannot end the next one. The next transition
  starts three cycles after ``kc_trans_active`` falls at the earliest, so a
  slice may take
  ``kc_trans_active`` through up to two registers (slice control takes it
  through one). The key controller checker asserts that every done is low
  when a transition starts.
* ``CTRL.REKEY_EN`` only gates the port. Clearing it during a transition
  lets the transition finish.
* The key register is loaded only at a handshake and has no reset, because
  it is data. Every control flop is reset, so a reset during a transition
  returns the block to initialization with slot A current.

The register block is an APB4 slave without wait states, split into four
modules.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``bslc_regs``
     - Address decode, the APB phases, configuration, the maintenance
       fields, ``LOSS`` and the lowest relocation pointer
   * - ``bslc_regs_ecc``
     - Event registers of the eight ECC channels, the saturating counts and
       the first-error capture
   * - ``bslc_regs_irq``
     - ``IRQ_STATUS``, ``IRQ_ENABLE``, the source registers, the edge
       detect of the ``LOSS`` flags and the ``irq`` flop
   * - ``bslc_regs_cnt``
     - Per-partition hit and miss counters and the occupancy sums
   * - ``bslc_regs_mnt``
     - Maintenance start and refusal, the broadcast to the slices,
       completion and ``MNT_STATUS``

Read data is captured in the setup phase, so no path runs from the APB
inputs to its outputs. The ECC log registers all eight channels before it
counts and captures. Each count takes a 4-bit increment that is computed
ahead of that register, and the capture picks one channel with a priority
encoder over the registered valid bits. The minimum of the four slice
pointers is registered ahead of the read multiplexer, because the pointers
come from the far ends of the block. Keys are never readable.

The register offsets, fields and reset values live in one table, from which
a script writes both the Verilog include of constants and the C header for
software. The test target regenerates both and compares them with the
committed files.

Flow control and progress
-------------------------

One line is ordered at one slice, by arrival at S0 and commit at S8. Same-ID
order is restored at the port ROB and B tracker.

Every queue that can stall is either credited in advance or drains into a
consumer that never waits on it.

* Credited or reserved at admission: ROB slots, slice input FIFO,
  write-data buffer, retry slots, MSHRs, writeback trackers, data-op
  entries and commit-order queue entries.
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
     - 63 usable, since one is kept back for the failed-fill write-out. A
       tracker is held for about the write latency plus 14 cycles. With
       every victim dirty they cover a write latency of about 120 cycles. A
       140-cycle write latency would need about 70 trackers.
   * - ROB
     - 128 lines per port against about 55 in flight at 85%
   * - Hit tests
     - Working set half the cache, so relocation moves find invalid
       candidates and do not evict the measured lines
   * - Maintenance under full load
     - One slot in 16, 0.0625 of the tag pipeline. An array walk of a full
       slice needs 1,024 row steps and one entry step per dirty line, at
       most 17,408 steps or about 280,000 cycles when every line is dirty.
       Cleans are held to 8 in flight per slice.

Timing
------

The clock period is 3.125 ns. The IDF uses XOR, rotations and a 4-bit S-box
and no adder, over three registered stages, following the pipelined IDF of
the reference study (Section III-B, IDF Integration). The wide points of
the slice are S7 (tag compare over 16 or 24 banks, victim choice and, in
the decoupled build, the rank networks of the fill and victim draws) and the lock
comparisons at S6, whose results are registered for S7. Full-size synthesis
times the whole design. The layout run takes one slice at 128 rows per bank
(128 KiB) with the ASAP7 SRAM macros.

We arranged the skewed S7 and the S0 grant so that no wide result waits on
another.

* The victim is drawn from three pools in parallel: the preferred pool (the
  partition's own lines, or invalid new-key rows for a move), the invalid
  pool and every unlocked candidate. Each draw sums its ranks in groups of
  four banks. The pool is chosen after the draws, and the last pool needs
  only registered state (the locks and the stopped row or source bank).
* The victim's write enable, its location and its victim read join the
  decision after the priority chain. Whether the victim read is queued, and
  the tracker and queue credits it takes, is settled at S8.
* An op that read a tag error has its own write enables cleared at S7, so
  the S8 replay flag does not fan out into the bank enables and the
  occupancy counters. Each counter adds one signed change per commit.
* In the decoupled build the decision chain ends in registered one-hot
  choices of the holder and of the bank vector to write, and what the pick
  decides is put together at S8, so the victim draw and the decision chain
  each end in registers of their own (Decoupled lookup and decision).
* S0 chooses its op without the room check and the credits. The grant
  still needs both, and whenever a choice is held back for them nothing
  below it is granted either, so the op of every grant is unchanged. The
  IDF block registers load in every cycle and only the valid flags follow
  the grant.

Parameters
----------

``bslc_top`` takes the build parameter and the sizes ``ROWS``, ``MSHRS``,
``WBTS`` and ``RETRY_DEPTH``, down to the small sizes used by the proofs.
Shared localparams live in the include files and are included inside module
bodies.
