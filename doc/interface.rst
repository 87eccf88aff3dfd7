Balcony-SLC interface specification
===================================

Balcony-SLC is a 4 MiB memory-side cache for a multi-tenant server chip. It
has four 1 MiB slices behind four AXI4 slave ports, and each slice owns one
AXI4 master port to the memory controller. A cacheable request is cut into
64-byte line requests at its port. Each line goes to one slice by a fixed
hash of its address and is looked up there under a keyed index, so the
placement of a line cannot be predicted without the key. The key comes from
the chip's entropy source and can be replaced under live traffic.

This document states what is seen at the ports and registers. A reference
model and its tests are written from it. Where it and the RTL disagree, this
document decides which one is fixed.

We use these terms throughout.

* A *line* is 64 aligned bytes. Its *line address* is ``la = PA[39:6]``.
* A *line request* is the part of an upstream burst that falls in one line.
* A line is *resident* when a valid tag entry holds it.
* *Pass-through* traffic is not looked up in the cache.
* A *transition* is the period after a new key is taken, while lines are
  moved from their old-key rows to their new-key rows.

Builds and parameters
---------------------

One top module, ``bslc_top``, serves both builds. The build parameter selects
the organization of the slice arrays, and nothing else differs at the ports.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Parameter
     - Default
     - Meaning
   * - ``BUILD``
     - 0
     - 0 selects the skewed build (16 way banks of ``ROWS`` rows per slice).
       1 selects the decoupled build (two skews of 12 tag ways, 24,576 tags
       for 16,384 data entries per slice at full size). Each build is read
       from its own file list, ``rtl/bslc_skewed.f`` or
       ``rtl/bslc_decoupled.f``, and ``BUILD`` must match the list.
   * - ``ROWS``
     - 1024
     - Rows per tag bank, a power of two up to 1,024. A slice holds
       ``16 * ROWS`` lines. Layout runs use 128 (128 KiB per slice).
   * - ``MSHRS``
     - 64
     - Miss status holding registers per slice, at most 64.
   * - ``WBTS``
     - 64
     - Writeback trackers per slice, at most 64.
   * - ``RETRY_DEPTH``
     - 32
     - Entries of the retry FIFO per slice.

We write ``ROW_W`` for ``log2(ROWS)``. Figures in this document are for the
defaults unless a formula is given.

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 10 66

   * - Signal
     - Width
     - Direction
     - Description
   * - ``clk``
     - 1
     - in
     - The one clock of the block, 320 MHz. Every port is sampled on its
       rising edge.
   * - ``rst_n``
     - 1
     - in
     - Active-low reset. Assertion is asynchronous. Deassertion is
       synchronized inside the block with two flops.

Upstream AXI4 slave ports
~~~~~~~~~~~~~~~~~~~~~~~~~

The four slave ports are packed into shared vectors. Port ``p`` (0 to 3) of a
signal of width ``W`` per port occupies bits ``[p*W +: W]``. The ports follow
AXI4 with 256-bit data, 40-bit addresses and 8-bit IDs. There is no WID,
AxREGION or user signal other than AxUSER.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Width per port
     - Direction
     - Description
   * - ``s_axi_awid``
     - 8
     - in
     - Write ID.
   * - ``s_axi_awaddr``
     - 40
     - in
     - Physical byte address.
   * - ``s_axi_awlen``
     - 8
     - in
     - Beats minus one.
   * - ``s_axi_awsize``
     - 3
     - in
     - Bytes per beat as a power of two, 0 to 5.
   * - ``s_axi_awburst``
     - 2
     - in
     - FIXED, INCR or WRAP.
   * - ``s_axi_awlock``
     - 1
     - in
     - Exclusive access. Treated as a normal access.
   * - ``s_axi_awcache``
     - 4
     - in
     - Memory type and allocation hints (see `Transactions`_).
   * - ``s_axi_awprot``
     - 3
     - in
     - Forwarded on pass-through writes, otherwise ignored.
   * - ``s_axi_awqos``
     - 4
     - in
     - Forwarded on pass-through writes, otherwise ignored.
   * - ``s_axi_awuser``
     - 4
     - in
     - Partition ID.
   * - ``s_axi_awvalid``
     - 1
     - in
     -
   * - ``s_axi_awready``
     - 1
     - out
     - Low in reset, during initialization, and while the port holds 16
       writes that have not received B.
   * - ``s_axi_wdata``
     - 256
     - in
     - Byte ``j`` of a beat is ``wdata[8j+7:8j]``.
   * - ``s_axi_wstrb``
     - 32
     - in
     - Byte strobes.
   * - ``s_axi_wlast``
     - 1
     - in
     -
   * - ``s_axi_wvalid``
     - 1
     - in
     -
   * - ``s_axi_wready``
     - 1
     - out
     - Low in reset, during initialization, while the write buffer is full
       and while no accepted AW is waiting for data. A W beat is never taken
       ahead of its AW.
   * - ``s_axi_bid``
     - 8
     - out
     -
   * - ``s_axi_bresp``
     - 2
     - out
     - OKAY, SLVERR or DECERR. Never EXOKAY.
   * - ``s_axi_bvalid``
     - 1
     - out
     -
   * - ``s_axi_bready``
     - 1
     - in
     -
   * - ``s_axi_arid``
     - 8
     - in
     - Read ID.
   * - ``s_axi_araddr``
     - 40
     - in
     -
   * - ``s_axi_arlen``
     - 8
     - in
     -
   * - ``s_axi_arsize``
     - 3
     - in
     -
   * - ``s_axi_arburst``
     - 2
     - in
     -
   * - ``s_axi_arlock``
     - 1
     - in
     - Treated as a normal access.
   * - ``s_axi_arcache``
     - 4
     - in
     -
   * - ``s_axi_arprot``
     - 3
     - in
     - Forwarded on pass-through reads, otherwise ignored.
   * - ``s_axi_arqos``
     - 4
     - in
     - Forwarded on pass-through reads, otherwise ignored.
   * - ``s_axi_aruser``
     - 4
     - in
     - Partition ID.
   * - ``s_axi_arvalid``
     - 1
     - in
     -
   * - ``s_axi_arready``
     - 1
     - out
     - Low in reset, during initialization, and while the port holds 32
       reads whose last beat has not been sent.
   * - ``s_axi_rid``
     - 8
     - out
     -
   * - ``s_axi_rdata``
     - 256
     - out
     - See `Responses and byte lanes`_. Not specified on a beat whose RRESP
       is not OKAY.
   * - ``s_axi_rresp``
     - 2
     - out
     - OKAY, SLVERR or DECERR. Never EXOKAY.
   * - ``s_axi_rlast``
     - 1
     - out
     -
   * - ``s_axi_rvalid``
     - 1
     - out
     -
   * - ``s_axi_rready``
     - 1
     - in
     -

Each port accepts up to 32 reads and 16 writes outstanding. A read is
outstanding from its AR handshake to its last R handshake, and a write from
its AW handshake to its B handshake. The write buffer of a port holds 128
lines (8 KiB), so any legal burst fits in it.

Downstream AXI4 master ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Master ``m`` serves slice ``m``, and it also carries the pass-through traffic
of upstream port ``m``. The vectors are packed like the slave ports. There are
no user signals.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Width per port
     - Direction
     - Description
   * - ``m_axi_awid``, ``m_axi_arid``
     - 8
     - out
     - See the ID table below.
   * - ``m_axi_awaddr``, ``m_axi_araddr``
     - 40
     - out
     -
   * - ``m_axi_awlen``, ``m_axi_arlen``
     - 8
     - out
     -
   * - ``m_axi_awsize``, ``m_axi_arsize``
     - 3
     - out
     -
   * - ``m_axi_awburst``, ``m_axi_arburst``
     - 2
     - out
     -
   * - ``m_axi_awlock``, ``m_axi_arlock``
     - 1
     - out
     - Always 0.
   * - ``m_axi_awcache``, ``m_axi_arcache``
     - 4
     - out
     - 4'b0011 for slice traffic, the upstream value for pass-through.
   * - ``m_axi_awprot``, ``m_axi_arprot``
     - 3
     - out
     - 3'b000 for slice traffic, the upstream value for pass-through.
   * - ``m_axi_awqos``, ``m_axi_arqos``
     - 4
     - out
     - 0 for slice traffic, the upstream value for pass-through.
   * - ``m_axi_awvalid``, ``m_axi_arvalid``
     - 1
     - out
     -
   * - ``m_axi_awready``, ``m_axi_arready``
     - 1
     - in
     -
   * - ``m_axi_wdata``
     - 256
     - out
     -
   * - ``m_axi_wstrb``
     - 32
     - out
     -
   * - ``m_axi_wlast``
     - 1
     - out
     -
   * - ``m_axi_wvalid``
     - 1
     - out
     -
   * - ``m_axi_wready``
     - 1
     - in
     -
   * - ``m_axi_bid``
     - 8
     - in
     -
   * - ``m_axi_bresp``
     - 2
     - in
     -
   * - ``m_axi_bvalid``
     - 1
     - in
     -
   * - ``m_axi_bready``
     - 1
     - out
     - High outside reset.
   * - ``m_axi_rid``
     - 8
     - in
     -
   * - ``m_axi_rdata``
     - 256
     - in
     -
   * - ``m_axi_rresp``
     - 2
     - in
     -
   * - ``m_axi_rlast``
     - 1
     - in
     -
   * - ``m_axi_rvalid``
     - 1
     - in
     -
   * - ``m_axi_rready``
     - 1
     - out
     - High outside reset.

Every slice transaction moves one line. It is an INCR burst of two beats
(AxLEN 1, AxSIZE 5) at a line-aligned address. The downstream ID tells the
memory model what the transaction is for.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - ID
     - Channel
     - Transaction
   * - 0 to ``MSHRS-1``
     - read
     - Line fill for the MSHR of that index.
   * - 0x40
     - read
     - Refetch of a clean line after an uncorrectable data error.
   * - 0 to ``WBTS-1``
     - write
     - Writeback by the tracker of that index: a dirty victim, a line
       evicted by relocation, a clean by maintenance or a non-allocating
       write miss.
   * - 0x41
     - write
     - Write-out of merged write bytes after a failed fill.
   * - 0x80
     - read and write
     - Pass-through of upstream port ``m``.

Writebacks of whole lines set every strobe. A non-allocating write miss and
the write-out after a failed fill carry the byte mask of the bytes written,
so a beat can have some or all strobes low. The downstream side must return
R and B with the ID of the request. It may reorder responses of different
IDs. Slice transactions never reuse an ID that is still outstanding.
Pass-through transactions of one port share ID 0x80 on each channel, so the
memory returns them in order.

APB4 register port
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Signal
     - Width
     - Direction
     - Description
   * - ``apb_psel``
     - 1
     - in
     -
   * - ``apb_penable``
     - 1
     - in
     -
   * - ``apb_pwrite``
     - 1
     - in
     -
   * - ``apb_paddr``
     - 12
     - in
     - Byte address. An access with bits [1:0] not zero is unmapped.
   * - ``apb_pwdata``
     - 32
     - in
     -
   * - ``apb_pstrb``
     - 4
     - in
     - A write updates only the bytes whose strobe is set.
   * - ``apb_pprot``
     - 3
     - in
     - Ignored.
   * - ``apb_prdata``
     - 32
     - out
     - Zero on writes and on errors.
   * - ``apb_pready``
     - 1
     - out
     - Low in reset (see `Reset and initialization`_), high otherwise.
       There are no wait states.
   * - ``apb_pslverr``
     - 1
     - out
     - Set in the access phase of an access to an unmapped address or of a
       write to a read-only register. Such a write changes nothing.

The register port works from the cycle that `Reset and initialization`_
gives and does not wait for initialization.

Key port
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Signal
     - Width
     - Direction
     - Description
   * - ``key_valid``
     - 1
     - in
     - The entropy source offers a key.
   * - ``key_data``
     - 128
     - in
     - Key ``K[127:0]``, sampled at the handshake.
   * - ``key_ready``
     - 1
     - out
     - The block takes a key in a cycle with ``key_valid`` and
       ``key_ready`` both high.

After reset ``key_ready`` is high until the first key is taken. That key
goes into slot A of every slice and indexes the cache from the start, so the
cache is never indexed with a key that did not come from the port.
``STATUS.EPOCH`` and ``EPOCH_COUNT`` are 0, since taking the first key is
not a transition.

Once the first key has been taken, ``key_ready`` is driven from a flop. It is
high in a cycle exactly when, in the cycle before, all of these held:

* ``STATUS.INIT_DONE`` was set.
* ``CTRL.REKEY_EN`` was set.
* No transition ran (``STATUS.TRANSITION`` was 0).
* No key was taken in that cycle or in the cycle before it.

A key is therefore refused until the previous epoch has finished, and at
most one key is pending at any time. No register or port ever returns a key.

Transitions
~~~~~~~~~~~

A key taken after the first one starts a transition. With the handshake in
cycle ``t``, the key is written in cycle ``t+1`` into the next slot of every
slice, the slot that ``STATUS.EPOCH`` does not name. The transition runs from
cycle ``t+2``, and ``STATUS.TRANSITION`` reads 1 while it runs. During a
transition every slice relocates its rows at the rate that `Rows`_ gives,
so a transition advances only with demand traffic.

The transition ends once every slice has passed its last row
(``P = ROWS``) and freed every relocation tracker. When it ends, these
happen together in one cycle:

* ``STATUS.EPOCH`` flips, so the next key becomes the current one.
* ``STATUS.TRANSITION`` falls and ``RELOC_PTR`` reads 0.
* ``EPOCH_COUNT`` increments, wrapping at 32 bits.
* ``IRQ_STATUS.EPOCH_DONE`` is set.

``key_ready`` can rise again one cycle later, by the rule above.

Clearing ``CTRL.REKEY_EN`` during a transition does not stop it. The
transition runs to its end, and only the next key is refused. A write to
``RELOC_PERIOD`` applies from the next access that a slice counts. A reset
during a transition ends it and loses both keys. The block then initializes
as after any reset and takes its next key into slot A.

Interrupt
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Signal
     - Width
     - Direction
     - Description
   * - ``irq``
     - 1
     - out
     - Level interrupt, active high, driven from a flop. It is high in the
       cycle after any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set, and low
       in the cycle after none is.

Each cause in ``IRQ_STATUS`` has its enable at the same bit of
``IRQ_ENABLE``. A cause stays set until software writes 1 to it, so ``irq``
stays high until every enabled cause has been cleared or disabled.

Address mapping
---------------

Slice and tag
~~~~~~~~~~~~~

A line address is folded into a slice number by XOR of its seventeen 2-bit
pairs. The tag stored in the slice is the line address without its two low
bits.

.. code-block:: text

   la    = PA[39:6]                                   34 bits
   slice = la[1:0] ^ la[3:2] ^ ... ^ la[33:32]        2 bits
   tag   = la[33:2]                                   32 bits

Because ``la[1:0]`` enters the fold once, it is recovered from the slice and
the tag, and a slice number and tag give back the physical line address.

.. code-block:: text

   la[1:0] = slice ^ la[3:2] ^ la[5:4] ^ ... ^ la[33:32]
   PA      = {tag, la[1:0], 6'b0}

The hash does not depend on the key. Consecutive lines go to different
slices, and any aligned group of four lines covers all four slices.

Rows
~~~~

The tag is the input of the index derivation function (IDF), keyed by the
key of the slot in use. The IDF gives one 10-bit row field per bank, and a
build with fewer rows uses the low ``ROW_W`` bits of each field.

* Skewed build. Three IDF lanes give a 192-bit value ``C = {O_2, O_1, O_0}``.
  The row of bank ``b`` (0 to 15) is ``C[10b+9:10b]``, cut to ``ROW_W`` bits.
  Bits 191 to 160 of ``C`` are not used.
* Decoupled build. One lane is used. The row of skew ``s`` (0 or 1) is
  ``O_0[10s+9:10s]``, cut to ``ROW_W`` bits, and the twelve ways of a skew
  share that row.

Each slice has two key slots, A (0) and B (1). ``STATUS.EPOCH`` names the
current slot. Outside a transition a lookup uses the rows of the current
key. During a transition the other slot holds the next key, and each slice
keeps a relocation pointer ``P`` (0 to ``ROWS``). With ``old_b`` and
``new_b`` the rows of bank ``b`` under the current and the next key, a lookup
in bank ``b`` uses

.. code-block:: text

   row_b = (old_b >= P) ? old_b : new_b

Rows below ``P`` have been relocated. ``P`` starts at 0 when the transition
starts and steps by one row at a time, one row per ``RELOC_PERIOD`` demand
line requests that reach the slice, or as fast as relocation can move rows
when demand is faster (see `Walks`_). The rows that fall due meanwhile are
owed and are relocated ahead of demand. A slice without traffic therefore
moves its pointer only over the rows it owes. In the decoupled build a row
whose capture is dropped, as `Protocol model findings`_ states, is relocated
once the evict passes owed at the drop have committed. ``P`` can then fall
behind for as long as they take, and the rows owed are kept. A tag entry
records in its epoch bit the slot whose key produced its row. When the
transition ends the next key becomes current, ``STATUS.EPOCH`` flips and ``P``
no longer applies.

A line can sit only at the row of its bank that a lookup of its address
would use. A residency check rebuilds the line address of a valid entry from
its slice ``s`` and tag ``t``, and accepts the entry in bank ``b``, row
``r``, with epoch ``e``, when all of these hold:

* ``r`` equals the bank-``b`` row of ``t`` under the key of slot ``e``.
* Outside a transition, ``e`` is the current slot.
* During a transition, an entry of the current slot has ``r >= P``, and an
  entry of the next slot has ``old_b < P`` for its tag.
* No other valid entry, in any slice, bank or epoch, holds the same line.

Data location
~~~~~~~~~~~~~

In the skewed build the data of the line in bank ``b`` at row ``r`` is data
entry ``d = {b[3:0], r[ROW_W-1:0]}``. In the decoupled build a tag entry
carries a 14-bit forward pointer to its data entry, and the reverse-pointer
array maps each data entry back to its tag.

Once the block is idle, the two pointers of the decoupled build are
inverses over the valid tag entries. Each valid tag entry points at a data
entry below ``16 * ROWS`` that no other valid tag entry of the slice points
at, and that entry's reverse pointer is valid and names the tag entry by
skew, row and way. A reverse pointer may also name a location whose tag
entry is invalid or points elsewhere. The array is not cleared at reset, and
an invalidation leaves the pointer in place. The one exception to the rule
is a reverse pointer left with an uncorrectable error, which stays until its
owner is replaced through its tag or moved.

Index derivation function
-------------------------

The IDF is a 64-bit Feistel permutation of six rounds on 32-bit halves,
keyed by the 128-bit key. It uses only XOR, rotation and a 4-bit S-box, and
has no adder. We claim no cryptographic strength for it. It sits behind the
cipher interface below, so a vetted cipher can replace it without other
changes.

Key schedule
~~~~~~~~~~~~

The key ``K[127:0]`` is split into four words ``W_j = K[32j+31:32j]``. Round
``i`` (0 to 5) uses

.. code-block:: text

   k_i = W[i mod 4] ^ rotl(W[(i+1) mod 4], 13) ^ RC_i

where ``rotl`` is a 32-bit rotate left and the round constants are

.. list-table::
   :header-rows: 1

   * - ``RC_0``
     - ``RC_1``
     - ``RC_2``
     - ``RC_3``
     - ``RC_4``
     - ``RC_5``
   * - 243F6A88
     - 85A308D3
     - 13198A2E
     - 03707344
     - A4093822
     - 299F31D0

Round function
~~~~~~~~~~~~~~

.. code-block:: text

   F(x, k):
     u = x ^ k
     s = S applied to each nibble u[4n+3:4n], n = 0..7
     F = s ^ rotl(s, 5) ^ rotl(s, 17)

The S-box maps ``x`` to ``S[x]``:

.. list-table::
   :header-rows: 1

   * - x
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - A
     - B
     - C
     - D
     - E
     - F
   * - S[x]
     - C
     - 5
     - 6
     - B
     - 9
     - 0
     - A
     - D
     - 3
     - E
     - F
     - 8
     - 4
     - 7
     - 1
     - 2

Rounds and lanes
~~~~~~~~~~~~~~~~

The block input for lane ``n`` (0 to 3) and tag ``t`` is ``L_0 = {30'b0,
n[1:0]}`` and ``R_0 = t``. Round ``i`` (0 to 5) computes

.. code-block:: text

   L_(i+1) = R_i
   R_(i+1) = L_i ^ F(R_i, k_i)

The output block is ``O_n = {L_6, R_6}``, with ``L_6`` in bits 63 to 32.
The lane number in ``L_0`` gives each lane a different output for one
tag. Lanes 0 to 2 serve the rows. Lane 3 is reserved for the victim
selection generator and is never used for rows.

Cipher interface and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cipher sits behind one interface (``bslc_idf_cipher``) with a fixed
latency of three cycles. Two rounds are computed per stage, and each stage
ends in a register.

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Signal
     - Width
     - Direction
     - Description
   * - ``key``
     - 128
     - in
     - Must stay stable while blocks are in flight.
   * - ``in_valid``
     - 1
     - in
     -
   * - ``in_block``
     - 64
     - in
     - ``{L_0, R_0}``.
   * - ``out_valid``
     - 1
     - out
     - ``in_valid`` delayed by three cycles.
   * - ``out_block``
     - 64
     - out
     - ``{L_6, R_6}`` of the block presented three cycles earlier.

A block presented in cycle ``n`` appears at the output in cycle ``n+3``, and
a new block can be presented every cycle. A replacement cipher must keep the
width, the latency and the one-block-per-cycle rate. The rows are then taken
from its output exactly as above. Each slice has one instance per lane and
per key slot, so the skewed build runs six per slice for rows and the
decoupled build two.

Worked example
~~~~~~~~~~~~~~

The key is ``K = 000102030405060708090A0B0C0D0E0F`` (hex, bit 127 first),
so ``W_0 = 0C0D0E0F``, ``W_1 = 08090A0B``, ``W_2 = 04050607`` and
``W_3 = 00010203``. The address is ``PA = 87_6543_21C0``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Value
     - Result (hex unless noted)
   * - ``la``
     - 2_1D95_0C87
   * - slice
     - 1
   * - tag
     - 8765_4321
   * - ``la[1:0]`` recovered
     - 3
   * - ``k_0`` to ``k_5``
     - 09730586, 2D6AE258, 375CEC29, A2B090C6, 8945572C, 8156DB5B
   * - lane 0, ``(L_i, R_i)`` for i = 1 to 6
     - (87654321, 2FF3A7EE), (2FF3A7EE, BD4C4F2E), (BD4C4F2E, 0CAA5B3D),
       (0CAA5B3D, F7ABE0A6), (F7ABE0A6, E5F5D3DB), (E5F5D3DB, E75117F8)
   * - ``O_0``
     - E5F5D3DB_E75117F8
   * - ``O_1``
     - 09ACBF52_89F184D5
   * - ``O_2``
     - 559044ED_68930B44
   * - skewed rows, banks 0 to 15, ``ROWS`` 1024 (decimal)
     - 1016, 69, 629, 879, 467, 381, 350, 531, 497, 162, 1013, 690, 9, 721,
       304, 418
   * - skewed rows, banks 0 to 15, ``ROWS`` 128 (decimal)
     - 120, 69, 117, 111, 83, 125, 94, 19, 113, 34, 117, 50, 9, 81, 48, 34
   * - decoupled rows, skews 0 and 1, ``ROWS`` 1024 (decimal)
     - 1016, 69

Two short checks help when a model disagrees. ``S`` applied to ``01234567``
gives ``C56B90AD``, and ``F(0, 0)`` is ``CCCCCCCC``. With the all-zero key,
lane 0 of tag 0 gives ``5E982076_8853EB39``.

Transactions
------------

Memory types
~~~~~~~~~~~~

AxCACHE selects how a transaction is handled.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - AxCACHE[1]
     - AxCACHE[3:2]
     - Handling
   * - 0
     - any
     - Device. Passed through.
   * - 1
     - 00
     - Normal non-cacheable. Passed through.
   * - 1
     - not 00
     - Cacheable. Cut into line requests and looked up.

AxCACHE[0] is ignored. Write-through types are handled as write-back, since
the block never writes through.

The block supports every AXI4 burst with these exceptions, whose outcome is
not specified and which the port checker of the testbench flags:

* a burst that crosses a 4 KiB boundary;
* AxSIZE above 5;
* AxBURST 3 (reserved);
* a WRAP burst whose length is not 2, 4, 8 or 16 beats.

A write takes its length from AWLEN. WLAST is ignored, and a WLAST that
does not match AWLEN is flagged by the checker.

Cacheable transactions
~~~~~~~~~~~~~~~~~~~~~~

A cacheable burst is cut into line requests in beat order. A new line
request starts at every beat that falls in a different line from the beat
before it. For the burst types this gives the following.

* An INCR burst makes one request per line it touches.
* A FIXED burst of any length makes one line request. On a FIXED write the
  beats are merged in order and the last beat wins each byte. On a FIXED
  read every beat returns the same line data.
* A WRAP burst whose window spans several lines and whose start address is
  not line-aligned makes one request more than its window has lines. Its
  start line is requested first with the beats from the start address up,
  and again last with the wrapped beats below it. The two requests carry
  disjoint byte masks and reach the slice in that order. Any other WRAP
  burst makes one request per line of its window.

A line write carries the bytes whose strobes were set. A line request whose
beats set no strobe is still sent, as a line write with an empty mask. It is
looked up, counted and acknowledged like any partial write, so a hit marks
the line dirty, an allocating miss installs the line from memory, and a
non-allocating miss sends a downstream write with every strobe low.

A line request that hits is served from the cache whatever its allocation
bits. A miss is handled as follows.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Read miss, ARCACHE[2] set
     - The line is installed. The fill is forwarded to the requester and
       written into the cache.
   * - Read miss, ARCACHE[2] clear
     - The line is read from memory and forwarded. It is not installed.
   * - Write miss, AWCACHE[3] set, every byte of the line written
     - The line is installed from the write data and marked dirty. Memory is
       not read.
   * - Write miss, AWCACHE[3] set, some bytes not written
     - The line is installed, read from memory and merged under the byte
       mask. It is marked dirty.
   * - Write miss, AWCACHE[3] clear
     - The written bytes go to memory as a masked write. The line is not
       installed.

A write hit merges the written bytes into the line and marks it dirty. A
dirty victim is written back to memory whole. A clean victim is dropped.

A cacheable write is acknowledged per line when its bytes are in the cache
(in the line or the MSHR of its miss), before any memory write. A
non-allocating write miss is acknowledged when its downstream B returns. B
is sent once every line of the burst is acknowledged.

Pass-through
~~~~~~~~~~~~

Device and Normal non-cacheable transactions are neither cut nor looked up.
A pass-through transaction of upstream port ``p`` goes whole to downstream
master ``p`` with ID 0x80 and with its address, length, size, burst, cache,
protection and QoS values unchanged. AxLOCK is sent as 0 and AxUSER is
dropped.

A pass-through write is stored and forwarded. Its AW is presented downstream
only when the whole burst is in the port's write buffer, and the W beats then
follow back to back as the downstream side accepts them. Its B is sent
upstream when the downstream B returns.

A pass-through read reserves room for all of its beats in the port's
pass-through read buffer (256 beats) before its AR goes downstream, because
downstream RREADY is always high. Cacheable reads reserve their lines in the
reorder buffer (128 lines) in the same way before their first line request
leaves. Reservations of both kinds are granted one read at a time in
acceptance order, so a read that does not fit holds up the reads behind it
and a long read is never starved. Pass-through reads of one port complete in
acceptance order. When both a cacheable read and a pass-through read are
ready to send R beats, the port alternates between the two kinds at the
switch points of the Ordering section, so a ready cacheable read waits behind
at most two pass-through reads.

Responses and byte lanes
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Item
     - Cacheable
     - Pass-through
   * - RRESP of a beat
     - The response of the line request that the beat belongs to
     - The downstream RRESP of that beat
   * - BRESP
     - The worst response over the lines of the burst (DECERR over SLVERR
       over OKAY)
     - The downstream BRESP
   * - RDATA lanes outside the bytes that the beat addresses
     - Zero
     - As received from downstream, the whole beat

A downstream EXOKAY is returned upstream as OKAY.

Exclusive accesses
~~~~~~~~~~~~~~~~~~

AxLOCK is ignored. An exclusive read is served as a normal read, and an
exclusive write is performed as a normal write. The response is OKAY (or an
error) and never EXOKAY, which tells the master that exclusive access is not
supported.

Partitions
~~~~~~~~~~

AxUSER[3:0] of a cacheable transaction is its partition ID. It is used in
four places.

* The crossbar arbitrates between ports by partition weight, as given
  below.
* A line installed by a request belongs to the partition of that request.
  Later hits from other partitions do not change the owner.
* Hit and miss counters count the partition of the request, and occupancy
  counters count the owner of each resident line.
* Maintenance by partition acts on the lines that the partition owns.

AxUSER of a pass-through transaction is ignored, and pass-through traffic is
not counted.

Crossbar arbitration
~~~~~~~~~~~~~~~~~~~~

Each slice grants at most one line request per cycle among the four ports.
It keeps an 8-bit deficit per partition, 0 after reset, and one round-robin
pointer over the ports. A port is a candidate when it has a line request for
the slice and the slice can take it (a request credit, and for a write also a
write-data credit). The grant follows this rule.

* If any candidate's partition has a deficit above 0, the grant goes
  round-robin among those candidates, and the deficit of the granted
  partition falls by 1.
* Otherwise every deficit is reloaded with its partition's ``PART_WEIGHT``,
  a weight of 0 counting as 1. The grant goes round-robin among all
  candidates, and the granted partition's deficit is loaded with its weight
  minus 1.

Each partition that stays backlogged therefore receives its weight in lines
per round. A written weight is used from the next reload on.

When every backlogged partition is offered by ports of its own, so that no
request of one partition waits behind a request of another at a port, and no
write waits for a write-data credit, the rounds are exact. A window of ``N`` grants then gives partition ``p`` within
``2 w_p`` lines of ``N w_p / S``, where ``w_p`` is its weight and ``S`` the
sum of the weights of the backlogged partitions. With weights 1, 2, 3 and 4
and 2,000 grants, for example, every share is within 0.4 percentage points of
``w_p / S``. Partitions that share a port get their shares only on average.

Victim selection
~~~~~~~~~~~~~~~~

A fill, which is the install of any allocating miss, read or write, chooses
among its candidate locations, one row in each of the 16 banks in the skewed
build. Locations held by an operation in flight are excluded, invalid
locations are preferred, and the choice among the rest is pseudo-random from a
keyed generator. When the requesting partition holds at least ``PART_CAP / 4``
lines in the slice (integer division), the fill replaces one of that
partition's own lines among the candidates if there is one, and otherwise
follows the normal rule. The count that the fill sees can miss the lines
installed by the two commits just ahead of its own. A cap therefore limits
where a partition allocates and never stalls it. A slice can hold more than
``PART_CAP / 4`` lines of the partition, by up to two for the stale count and
by one for each fill at or over the cap whose candidates hold none of its
lines. A cap reserves nothing, so fills of other partitions can take the
capped partition below its cap. A request whose candidates are all held waits
and retries.

In the decoupled build the candidates are the 24 tag locations of the two
rows of the request (12 ways in each skew), and the data entry is chosen
apart from the tag.

* A fill takes an invalid candidate when there is one. It goes to the skew
  with more invalid candidates (a random skew on a tie) and to a random
  invalid way there. Its data entry is drawn over the whole slice. After
  reset the entries are handed out in order until the first wrap, and after
  that at random. An entry held by an operation in flight is never drawn.
  MSHRs, relocation trackers and writebacks whose data has not yet been read
  from the entry hold entries. When no entry is ready the request waits and
  retries.
* The owner of a drawn entry is the tag location that its reverse pointer
  names, but only when the pointer is valid, that tag entry is valid and
  points back at the entry, and it is not the location that the fill has
  just written. The owner is invalidated and written back if dirty before
  the fill writes the entry, and the reverse pointer then names the new
  line. An entry without an owner is used as it is.
* When neither skew has an invalid candidate, the fill replaces a random
  valid candidate and reuses its data entry. A candidate whose entry has been
  drawn by another fill and still waits for its owner's eviction is not
  used.
* An over-cap partition replaces one of its own valid candidates of the two
  rows, and reuses its data entry, whenever it has one, even while invalid
  candidates exist. Otherwise it follows the rules above.
* An uncorrectable tag error invalidates the entry and leaves its data
  entry without a valid owner. The entry is reclaimed when it is next drawn,
  because the owner check fails.
* A relocation move keeps the data entry of the line and only rewrites the
  tag and the reverse pointer. A write to a line in motion is applied in
  place at its data entry and is acknowledged without waiting, and the moved
  line is dirty when it was dirty or took such a write. A read of a line in
  motion waits until the move has committed.

The reference model cannot predict the chosen way. It accepts any choice
that the rules above allow, and checks the result through the residency
check and the data it reads back.

Ordering
--------

One line lives in exactly one slice, and that slice applies the requests for
the line one at a time in the order they reach it. Each line request is
applied whole, so a read of a line never returns part of a line write. A
burst that spans lines is not atomic, because each of its lines is ordered
on its own. Same-ID order at a port is restored by the port's reorder buffer
for reads and by its B tracker for writes.

The table gives the outcome wherever requests meet on one address or
resource. "Free" means that either order can be observed and the reference
model must accept both.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Reads of one port with the same ID, in one slice or across slices
     - R beats leave in AR order. When a burst spans two slices and the
       second slice answers first, its lines wait in the reorder buffer.
   * - Reads of one port with different IDs
     - Free, within one rule. R moves to another ID only after a beat that
       ends a line request of the current read (for pass-through, after every
       second beat), and only while the next line of the current read has not
       yet arrived at the port. The beats of one line request are therefore
       never split by another ID.
   * - Writes of one port with the same ID
     - B responses leave in AW order.
   * - Writes of one port with different IDs
     - The B order is free. Two cacheable writes of one port to the same
       line take effect in AW order whatever their IDs, because W data
       arrives in AW order and each line is issued as soon as its data is
       complete.
   * - Writes to one line from two ports, in flight together
     - Free. The line ends as if the two writes were applied one after the
       other in some order. A byte written by both holds the value of the
       one applied last.
   * - A read and a write of one line in flight together, from one port or
       two
     - Free. The read returns the line either without or with all the
       bytes of that write.
   * - A cacheable read whose AR handshake follows the B handshake of a
       cacheable write to the same bytes, on any port
     - The read returns that write's data or the data of a later write.
   * - Two reads of one line from one port with the same ID
     - The second returns data no older than the first.
   * - Two misses to one line, the first one allocating
     - One fill is fetched. The later request waits for it and then hits.
       After a non-allocating miss the later request waits and then
       fetches the line again.
   * - A dirty line is evicted and then requested again
     - The request waits until the writeback has its B, so memory is never
       read while a write of that line from its slice is in flight. At most
       one write of a line from its slice is in flight at any time.
   * - A cacheable access and a pass-through access to one line
     - See `Cacheable and pass-through access to one line`_.
   * - Pass-through transactions of one port in one direction
     - Issued downstream in acceptance order under one ID, so they complete
       in order.
   * - A pass-through read and a pass-through write to one address
     - Free, as between AXI4 read and write channels.
   * - Same-ID transactions of one port, one cacheable and one pass-through
     - The responses still leave in ID order.
   * - A write to a line that relocation is moving
     - Acknowledged without waiting for the move. In the skewed build it is
       merged at the source location before the source read and into the
       swap entry after it, and is acknowledged once the data it merges
       with has been checked. In the decoupled build it is applied at the
       line's data entry, which the move keeps. After the move the line
       holds every acknowledged write in order. A read of a line in motion
       waits until the move ends. The outcome is the same as without the
       move.
   * - A lookup during a transition
     - Finds the line under whichever key placed it. A line is resident at
       most once over both keys.
   * - Maintenance on a line that traffic also reaches
     - Free between the maintenance step on the line and each request. A
       write applied before an invalidate is discarded with the line, and
       one applied after it is handled as a write to a line that is not
       resident. A write applied before a clean-invalidate is written back.
       A write applied after a clean leaves the line dirty. Every line resident
       when the operation starts is acted on once. A line installed after
       the start may or may not be acted on.
   * - Maintenance during a transition
     - Lines under both keys are covered. A line moved by relocation during
       the operation is neither missed nor acted on twice.
   * - A register write and traffic in flight
     - A new cap or relocation period applies to decisions made after the
       write, and a new weight from the next reload of the crossbar
       deficits. No order against requests in flight is promised.

Cacheable and pass-through access to one line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Pass-through traffic never looks at the cache, so software must keep
cacheable and pass-through accesses to one line apart. Before a line is
accessed as non-cacheable it must be cleaned (for reads) or cleaned and
invalidated (for writes), and it must not be accessed both ways at the same
time. When software does not do this, the outcome is as follows.

* A pass-through read of a line that is dirty in the cache returns memory's
  value, not the cached one.
* A pass-through write neither updates nor invalidates a cached copy. A
  later cacheable read of a resident line returns the cached data. If the
  cached line is dirty, its later writeback overwrites the pass-through data
  in memory.
* A later cacheable read of a line that is not resident fetches memory's
  value, which includes completed pass-through writes.
* A pass-through write and a writeback of the same line can reach memory in
  either order, because they use different IDs and usually different
  masters.

Maintenance
-----------

Software cleans, invalidates or clean-invalidates lines through
``MNT_CTRL``, ``MNT_LO`` and ``MNT_HI``. One operation runs at a time. It acts
on every line of its scope that is resident when it starts, in both key
slots during a transition, and completes once the last writeback it caused
has its B.

Operations
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 28 22 32

   * - Operation
     - Dirty line
     - Clean line
     - Poisoned-line table
   * - Clean
     - Written back and kept, now clean
     - Kept as it is
     - Unchanged
   * - Invalidate
     - Removed. Its data is dropped without a write.
     - Removed
     - Entries of lines in scope removed, except for scope partition
   * - Clean-invalidate
     - Written back and removed
     - Removed
     - As for invalidate, apart from the lines of its own failed writebacks
       (see `Writebacks and errors`_)

Invalidate is meant for data that software no longer needs. It discards
dirty data silently, and no status bit reports it.

Scopes
~~~~~~

* Address range (``SCOPE`` 0). Every line whose line address lies from that
  of ``MNT_LO`` to that of ``MNT_HI``, both included.
* Partition (``SCOPE`` 1). Every resident line owned by partition ``PART``,
  the partition of the request that installed it (see `Partitions`_).
* Whole cache (``SCOPE`` 2). Every resident line.

A poisoned line is not resident and has no owner, so a partition scope
leaves the poisoned-line table as it is.

Walks
~~~~~

Each slice acts on its own lines. With ``lo = MNT_LO[39:6]`` and
``hi = MNT_HI[39:6]``, a range with ``hi[33:2] - lo[33:2] < 1024`` touches at
most 1,024 aligned groups of four lines, and each group holds exactly one line
of each slice. Such a range is walked by address. Each slice steps over the
groups, rebuilds the one line of the group that it owns, and looks that line
up once if it lies in the range, so it makes at most 1,024 lookups. Every
other range, a partition and the whole cache are walked over the array. Each
slice reads every row of every bank once and acts on the valid entries whose
line is in scope.

* Lookup during a transition. A lookup of line address ``la`` takes in each
  bank the row that the pointer rule of `Rows`_ gives. That row is the only
  place where the line can be resident under either key, so one lookup
  searches both epochs. The pointer steps only when a row capture commits,
  and the capture waits for older lookups of its row, so no line can pass
  the pointer between the two.
* Lines in motion. A line that relocation has captured and not yet placed
  is not acted on when the walk meets it. The slice looks it up again later
  and finds it at its destination, so it is acted on exactly once.
* Array walk. Before it reads its first row, a slice finishes the row that
  relocation is moving and starts no new one. It resumes relocation when the
  operation completes, so no line moves during the walk and the pointer steps
  at most once between the start and the completion. The slice keeps
  counting its demand accesses during the walk, and afterwards it relocates
  the rows it owes ahead of demand, as for any overdue row, so the pointer
  rate of `Rows`_ holds again once it has caught up. Each row takes
  one capture and one destination pass per captured line, and a capture
  starts at least 20 cycles after the pointer last stepped and takes 8 cycles
  to commit. Until the slice has caught up, relocation therefore takes at
  most 17 of any 28 consecutive tag-pipeline slots ahead of demand, apart
  from destination passes that found no candidate and go again. A row
  stopped for its capture when the walk begins stays stopped until the walk
  ends, and a demand miss whose every candidate lies in that row waits as
  long.
* Locked lines. A resident line whose fill, move or clean is in flight is
  retried by the slice until its holder releases it, and is never skipped. A
  line that is not resident needs nothing, except that an invalidate or
  clean-invalidate waits for a writeback of the line in flight to end and
  then removes the line from the poisoned-line table, because a failed
  writeback adds it there.

Writebacks and errors
~~~~~~~~~~~~~~~~~~~~~

A dirty line is written back with the ID of a writeback tracker, like a
victim. From the step that marks it clean until its B, the line is locked, so
requests for it wait, and it is never chosen as a victim or moved.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Outcome
   * - Clean, B with SLVERR or DECERR
     - The line is marked dirty again and stays resident with its data. Its
       lock is held until then (design review LE-6).
       ``MNT_STATUS.WB_ERROR`` and ``IRQ_STATUS.WB_ERR`` are set.
   * - Clean, uncorrectable data
     - No write is sent. The line stays dirty and keeps its uncorrectable
       words. ``MNT_STATUS.WB_ERROR`` is set and the data error is logged as
       uncorrectable, so ``IRQ_STATUS.ECC_UNCORR`` is set and
       ``IRQ_STATUS.WB_ERR`` is not.
   * - Clean-invalidate, B with SLVERR or DECERR, or uncorrectable data
     - As for a dirty victim (see `Errors`_). The line enters the
       poisoned-line table and stays there when the operation completes.
       ``MNT_STATUS.WB_ERROR`` is set as well.

Completion and refusal
~~~~~~~~~~~~~~~~~~~~~~

An accepted start reaches every slice one cycle after the write of
``MNT_CTRL``. Each slice reports once, when it has walked its part and every
writeback it caused has its B, including any line marked dirty again. In the
cycle after the last report ``BUSY`` falls and ``DONE`` and
``IRQ_STATUS.MNT_DONE`` are set. An empty range (``lo > hi``) completes
within 8 cycles of the write. A start while ``BUSY`` is set, or with ``OP``
0 or ``SCOPE`` 3, is refused as ``MNT_CTRL`` states. A start written before
``STATUS.INIT_DONE`` is accepted, and the slices begin their walks when
initialization has ended.

Requests that arrive during an operation are served as usual. Their order
against the step on their line is free (see `Ordering`_). A line installed
after the start may or may not be acted on, and the reference model accepts
both.

Share of the slice
~~~~~~~~~~~~~~~~~~

While a slice has maintenance work, its tag pipeline gives the work at least
one slot in every 16 cycles, ahead of replays, relocation and demand. Only
the passes of failed fills and of failed cleans come first. A step that can
write back also needs a free writeback tracker and two data-op entries, and
the slice holds new requests back until it has them. A walk therefore ends
under any demand load.

* An address walk takes one step for each of its own lines in the range and
  one more for each lookup that met a locked line.
* An array walk takes one step per row and one more for each entry in scope
  that is dirty (clean and clean-invalidate) or whose fill is in flight. A
  row starts only after the steps of the row before it have their results,
  which takes at most the pipeline allowance ``Pp`` of `Completion bound`_.
* A slice keeps at most 8 cleans in flight. A further clean waits until one
  of them has its B.
* A locked line or entry is stepped again until its holder lets go, which
  takes at most the longest lock hold ``T_L`` of `Completion bound`_. An
  array walk stays on the row of a locked entry until then, so each locked
  entry adds at most ``T_L + 16 + Pp`` cycles.

Under any load an array walk of a slice therefore ends within
``ROWS (16 + Pp) + 16 E`` cycles, with ``E`` the entry steps, plus the waits
for writeback trackers, for the 8 cleans and for locked entries. An
invalidate or clean-invalidate walked over the array then waits for the
writebacks that were in flight when it left its last row, which takes one
write round trip and at most the longest lock hold ``T_L`` of `Completion
bound`_, and then removes its scope from the poisoned-line table. The
operation completes once the last writeback has its B.

Decoupled build
~~~~~~~~~~~~~~~

Maintenance acts the same in both builds. These points differ:

* An array walk reads row ``r`` of all 24 tag banks, the twelve ways of each
  skew, in one step per row, so the bound above holds with the same
  ``ROWS``.
* An invalidated entry keeps the reverse pointer of its data entry. That
  pointer no longer names a valid tag entry that points back, so it is
  stale, and the data entry is reclaimed when it is next drawn. Forward and
  reverse pointers stay mutual inverses over valid entries, also after a
  whole-cache invalidate followed by misses (design review LE-5).
* A line whose data entry has been drawn by a miss that has not yet evicted
  it counts as locked, and the walk retries it.
* From the step that marks a line clean until its B, the line is not evicted
  through its data entry either. A miss that draws that entry waits.

Protocol model findings
-----------------------

The line protocol of one slice was model-checked before its RTL was
written, with one model of the messages and one of the tag pipeline cycle by
cycle. Stage names are those of the tag pipeline in the Balcony-SLC
microarchitecture, and the sizes of the models and what they leave out are
given in Protocol models. Each case below is removed by the rule beside it.
The first models found CE-1 to CE-4 and confirmed the fix of OP-1. When the
relocation rules were settled, both models were brought to them, and the
cases CE-5 to CE-8 are what each model finds when one of those rules is
switched off. CE-4's first rule was replaced by the RAW barrier of CE-5.

.. list-table::
   :header-rows: 1
   :widths: 8 38 38 16

   * - Case
     - Failing case
     - Rule
     - Model
   * - CE-1
     - Partial write miss X gets an SLVERR fill. Its merged bytes leave as a
       masked write (ID 0x41) on the tracker kept back for write-outs, and
       memory holds back that B. The invalidating pass frees X's MSHR.
       Partial write miss Y on another line then gets an SLVERR fill, and
       its write-out finds the kept-back tracker still waiting for X's B.
     - A failed fill with merged bytes waits until the kept-back tracker is
       free, and its MSHR keeps its line and location locks until then.
       Trackers are freed by their own B, so the wait ends. At most one ID
       0x41 write is outstanding per master, and the bytes of X and Y both
       reach memory.
     - Message
   * - CE-2
     - During a transition a destination pass takes a free row in the bank of
       its source, so one commit writes the destination and invalidates the
       source in one bank, which has a single write port.
     - Destination candidates exclude the bank of the source.
     - Pipeline
   * - CE-3
     - A line captured from row 0 has as its only other candidate its
       old-key row 1, which is stopped for the next capture. The capture of
       row 1 waits for the line's relocation tracker, so the destination
       pass never succeeds.
     - The allocation stop applies to demand fills only. A destination pass
       can use the stopped row, and the line is then captured again with
       that row.
     - Pipeline
   * - CE-4
     - A read one or two cycles behind a row-read pass compares its locks
       at S6 before the pass allocates its relocation tracker at S8. The
       read misses under the new key and installs a second copy of the
       line. A compare against the same-cycle S8 allocation does not remove
       the case for a read one cycle behind, and not at all for a miss on a
       line that was not resident, which then installs under the retiring
       key in the captured row.
     - The row-read pass is a RAW writer of its row in every bank (CE-5).
       No same-cycle compare is needed.
     - Pipeline
   * - CE-5
     - A write two cycles behind the capture of its row is not held at S4.
       It compares at S6 in the cycle the pass allocates the tracker with
       the clean bit, hits at the source and sets its dirty bit there. The
       line moves as clean and the write is lost.
     - The row-read pass counts as a writer of row ``P`` in every bank for
       the RAW wait, so an op that touches the row waits at S4 until the
       pass has committed.
     - Pipeline
   * - CE-6
     - A write miss held at S4 behind the capture of row 0 leaves S4 in the
       cycle of the capture's commit with rows chosen under ``P = 0``. The
       stop has already fallen, so it installs under the retiring key in
       the captured row.
     - ``P`` advances at the capture's S8 commit, and S4 selects its rows
       under the pointer in force when the op leaves S4, including the
       advance written in that cycle. An op that waits at S4 selects again.
     - Pipeline
   * - CE-7
     - After the destination pass a read hits at the destination and queues
       behind the source read. It issues before the destination write lands
       and returns stale bytes.
     - A read at a pending destination waits until the destination write
       lands. A write there merges into the swap entry.
     - Message
   * - CE-8
     - A half-line write that merged into the swap entry is overwritten by
       the later source read.
     - The source read fills only the bytes that no write has merged.
     - Message
   * - OP-1
     - With an edge-triggered wake-up, an MSHR released between the S6
       compare and the S8 push of a request for its line leaves the retry
       entry waiting for ever.
     - Retry readiness is a level test of the holder's current locks, made
       at the push and in every cycle after it (design review OP-1).
     - Pipeline

Where the plan was silent, the models had to settle the following rules.
The design follows them except where noted. Lock rules are internal,
and they are given because the outcomes above depend on them.

* A failed fill with merged bytes hands its line lock to the write-out
  tracker when the write-out starts, and its MSHR keeps the location lock
  until the invalidating pass commits. The design keeps the MSHR's line lock
  as well until that pass commits. Either way a request for the line waits
  until the write-out has its B.
* A writeback tracker locks the line address only, not a location.
* The tag compare includes the epoch bit, so an entry hits only under the
  key slot that placed it.
* The RAW wait counts every op as a possible writer of its rows. A read miss
  counts as a writer, because it writes its tag at S8, and the row-read pass
  counts as a writer of its row in every bank.
* The same-line retry check comes before the lock checks. A request that
  matches a retry entry waits with the older entry of its line as its
  holder. This also puts a write behind a waiting read of a line in motion,
  so that write waits instead of merging.
* A fill, and the failed-fill path, run only after every data op enqueued up
  to its fetch has issued.
* A full-line write miss takes no MSHR in the design, since data ops for one
  location run in commit order. The model releases an MSHR for it when the
  write lands. Both give the same order.
* Requests from one port to one line commit at the slice in the order the
  port issued them.

These concern relocation in the skewed build.

* A relocation tracker locks its line from capture to its destination-pass
  commit, the source location for the same time, and the destination
  location from the destination-pass commit until the destination write
  lands.
* A read that meets the line lock waits in the retry FIFO with the tracker
  as its holder. A write that meets it is merged at the source location by
  a read-merge-write ahead of the source read, including while the
  destination pass is in flight, because that pass is behind it. The write
  is acknowledged when its own read of the source has been checked, so an
  uncorrectable word is handled as for a write to the line out of motion.
  The models merged such a write into the swap entry. The design merges
  there only writes that arrive after the source read (CE-7, CE-8).
* After the destination pass a request for the line is an ordinary hit at
  the destination, and the data side orders it against the pending
  destination write (CE-7).
* A destination pass reserves two data-op entries and a writeback tracker at
  S0, as a miss does. A pass that finds no candidate is reissued later by
  its tracker and never enters the retry FIFO.
* A demand miss whose candidates are all excluded waits on the holder of a
  locked candidate if there is one, and otherwise on the stopped row, and
  is ready once the pointer has passed the row.
* The stop covers row index ``P`` under both keys, so the wait for MSHRs in
  the row always ends.
* A row capture starts only when every relocation tracker is free and no
  MSHR holds a location in the row.
* A transition ends when the pointer has passed the last row and every
  relocation tracker is free.

The decoupled build has no swap buffer, because a move keeps the data entry
of its line. A tracker holds its line and its data entry from the capture to
its destination-pass commit, and is then free. A write that meets the line
lock is applied in place at the data entry and acknowledged as a write hit.
CE-7 and CE-8 cannot occur there, since no destination write exists.
The decoupled build also keeps to these rules.

* There are 24 relocation trackers, one per tag bank, and the capture reads
  its row in both skews.
* A row capture is dropped at its S8 when the data entry of a captured entry
  is still owed an evict pass by an MSHR, counting the entry drawn by the op
  one ahead at S8 (LE-4 in the design review). A dropped capture takes no
  tracker and leaves ``P`` unchanged.
* A dropped capture is issued again once every evict pass owed at the drop
  has committed, with the wait before a capture counted afresh.
* A write that meets the line lock sets the tracker's dirty flag, and the
  destination tag is dirty when the source was dirty or such a write took
  place. A read that meets it waits in the retry FIFO with the tracker as
  its holder until the destination-pass commit.

Registers
---------

The register port is APB4 with 32-bit registers at word offsets. Every
access completes in its first access phase. A read returns the register as
it stood in the setup phase, and a write takes effect in the cycle after its
access phase, except that the clear of a ``LOSS`` flag takes effect one
cycle later (see ``LOSS`` under `Fields`_). An access to an unmapped offset,
or a write to a read-only register, completes with PSLVERR and changes
nothing. Reserved bits read as zero and ignore writes. Every register takes
its reset value when ``rst_n`` is asserted.

The access types are RW (read and write), RO (read only), W1C (a write of 1
clears the bit, a write of 0 has no effect) and WC (readable, any write
clears). When a hardware event sets a W1C bit in the cycle that software
clears it, the bit stays set.

Software takes the offsets, fields, access types and reset values of this
section from the C header ``sw/include/bslc_regs.h``. The header and the
register include of the RTL are generated from one table by
``make regmap``, and ``make test`` fails when either differs from it.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 18 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x42534C43
     - Block identifier ("BSLC").
   * - 0x004
     - ``BUILD``
     - RO
     - see fields
     - Build and sizes.
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - Control.
   * - 0x00C
     - ``STATUS``
     - RO
     - see fields
     - Initialization, epoch and engine status.
   * - 0x010
     - ``RELOC_PERIOD``
     - RW
     - 64
     - Demand accesses per relocated row, per slice.
   * - 0x014
     - ``RELOC_PTR``
     - RO
     - 0
     - Lowest relocation pointer over the slices.
   * - 0x018
     - ``EPOCH_COUNT``
     - RO
     - 0
     - Finished transitions.
   * - 0x01C
     - ``LOSS``
     - W1C
     - 0
     - Lost dirty data, one flag per slice.
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Interrupt causes.
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt enables, same bits as ``IRQ_STATUS``.
   * - 0x030
     - ``MNT_CTRL``
     - RW
     - 0
     - Maintenance operation and start.
   * - 0x034
     - ``MNT_STATUS``
     - RO
     - 0
     - Maintenance progress and result.
   * - 0x038
     - ``MNT_LO_L``
     - RW
     - 0
     - Range start, PA[31:0]. Bits [5:0] read as zero.
   * - 0x03C
     - ``MNT_LO_H``
     - RW
     - 0
     - Range start, PA[39:32] in bits [7:0].
   * - 0x040
     - ``MNT_HI_L``
     - RW
     - 0
     - Range end, inclusive, PA[31:0]. Bits [5:0] read as zero.
   * - 0x044
     - ``MNT_HI_H``
     - RW
     - 0
     - Range end, PA[39:32] in bits [7:0].
   * - 0x050
     - ``ECC_CORR``
     - RO
     - 0
     - Corrected errors, saturating at 0xFFFFFFFF.
   * - 0x054
     - ``ECC_UNCORR``
     - RO
     - 0
     - Uncorrectable errors, saturating at 0xFFFFFFFF.
   * - 0x058
     - ``ECC_INFO``
     - WC
     - 0
     - First-error capture. Any write clears it, ``ECC_LOC``,
       ``ECC_ADDR_L``, ``ECC_ADDR_H`` and both counts.
   * - 0x05C
     - ``ECC_LOC``
     - RO
     - 0
     - Location of the captured error.
   * - 0x060
     - ``ECC_ADDR_L``
     - RO
     - 0
     - PA[31:0] of the line of the captured error. Bits [5:0] are zero.
   * - 0x064
     - ``ECC_ADDR_H``
     - RO
     - 0
     - PA[39:32] of that line in bits [7:0].
   * - 0x100 + 4p
     - ``PART_WEIGHT[p]``
     - RW
     - 1
     - Crossbar weight of partition ``p`` (0 to 15) in bits [7:0].
   * - 0x140 + 4p
     - ``PART_CAP[p]``
     - RW
     - 0x10000
     - Line cap of partition ``p`` over the whole cache, in bits [16:0].
   * - 0x200 + 16p
     - ``PART_HIT[p]``
     - RO
     - 0
     - Hits of partition ``p``, wrapping.
   * - 0x204 + 16p
     - ``PART_MISS[p]``
     - RO
     - 0
     - Misses of partition ``p``, wrapping.
   * - 0x208 + 16p
     - ``PART_OCC[p]``
     - RO
     - 0
     - Resident lines owned by partition ``p``, in bits [16:0].

Every other offset is unmapped, including 0x20C + 16p.

Fields
~~~~~~

.. list-table:: ``BUILD``
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Value
   * - 0
     - ``DECOUPLED``
     - The ``BUILD`` parameter (0 skewed, 1 decoupled).
   * - 7:4
     - ``ROW_W``
     - log2 of ``ROWS`` (10 at full size).
   * - 15:8
     - ``MSHRS``
     - The ``MSHRS`` parameter.
   * - 23:16
     - ``WBTS``
     - The ``WBTS`` parameter.
   * - 31:24
     - ``RETRY_DEPTH``
     - The ``RETRY_DEPTH`` parameter.

The full-size skewed build reads 0x204040A0.

.. list-table:: ``CTRL``
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``REKEY_EN``
     - Allows the key port to take a new key when no transition runs.

.. list-table:: ``STATUS``
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``INIT_DONE``
     - Initialization has ended and the AXI ports accept transfers.
   * - 1
     - ``EPOCH``
     - The current key slot (0 for A, 1 for B).
   * - 2
     - ``TRANSITION``
     - A transition runs.
   * - 3
     - ``MNT_BUSY``
     - A maintenance operation runs.
   * - 4
     - ``KEY_READY``
     - The value of ``key_ready``.

``STATUS`` is 0 in reset. ``KEY_READY`` rises with ``key_ready`` (see
`Reset and initialization`_), so the register reads 0x10 until the first key
is taken. ``EPOCH`` and ``TRANSITION`` follow the rules of `Transitions`_.

``RELOC_PERIOD`` holds the period in bits [15:0]. A value of 0 acts as 1.
``RELOC_PTR`` holds in bits [10:0] the lowest pointer ``P`` over the four
slices (0 to ``ROWS``), and reads 0 outside a transition. The value read
can lag the slice pointers by two cycles. ``EPOCH_COUNT`` counts finished
transitions and wraps.

.. list-table:: ``LOSS``
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``SLICE``
     - Bit ``s`` is the lost-dirty-data flag of slice ``s``.

A slice sets its flag when its poisoned-line table must take a line while
full, and on every uncorrectable tag error, because the dirty bit of that
entry cannot be trusted. While the flag is set, read misses and partial-write
misses of the slice return SLVERR and are not installed. Full-line writes and
hits are served as usual. The register reads the flags as they are. Writing
1 to bit ``s`` clears the flag of slice ``s`` two cycles after the access
phase, and a write of 0 has no effect. A loss found in the cycle of the
clear keeps the flag set. A flag that rises sets ``IRQ_STATUS.ECC_UNCORR``.

.. list-table:: ``IRQ_STATUS`` and ``IRQ_ENABLE``
   :header-rows: 1
   :widths: 12 18 70

   * - Bit
     - Field
     - Set when
   * - 0
     - ``ECC_UNCORR``
     - An uncorrectable error lost data or returned SLVERR (see
       `Errors`_), or a flag of ``LOSS`` rose.
   * - 1
     - ``WB_ERR``
     - A writeback without a waiting requester (victim, relocation
       eviction, maintenance clean) received SLVERR or DECERR.
   * - 2
     - ``MNT_DONE``
     - A maintenance operation completed.
   * - 3
     - ``POISON_OVF``
     - A slice had to add a line to its full poisoned-line table.
   * - 4
     - ``FILL_LOSS``
     - The write-out of merged bytes after a failed fill received SLVERR
       or DECERR.
   * - 5
     - ``ECC_CORR``
     - An error was corrected, or a clean line with an uncorrectable data
       error was refetched.
   * - 6
     - ``EPOCH_DONE``
     - A transition finished.

.. list-table:: ``MNT_CTRL``
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``START``
     - Writing 1 starts the operation described by the other fields and
       ``MNT_LO``/``MNT_HI``. Reads as 0.
   * - 2:1
     - ``OP``
     - 1 clean, 2 invalidate, 3 clean-invalidate. 0 is not an operation.
   * - 4:3
     - ``SCOPE``
     - 0 address range, 1 partition, 2 whole cache. 3 is not a scope.
   * - 11:8
     - ``PART``
     - The partition for scope 1.

A start is refused when an operation is already running, when ``OP`` is 0 or
when ``SCOPE`` is 3. A refused start sets ``MNT_STATUS.REJECTED`` and
changes nothing else. The range covers every line whose line address lies
from that of ``MNT_LO`` to that of ``MNT_HI``, both included. A range whose
start lies above its end is empty, and the operation completes at once.
The operation reads its fields when it starts, so later register writes do
not affect it.

.. list-table:: ``MNT_STATUS``
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``BUSY``
     - The operation runs. Same as ``STATUS.MNT_BUSY``.
   * - 1
     - ``DONE``
     - The last accepted operation completed.
   * - 2
     - ``REJECTED``
     - The last start was refused.
   * - 3
     - ``WB_ERROR``
     - A writeback of the last operation failed (see `Maintenance`_).
   * - 7:4
     - ``SLICE_DONE``
     - Bit ``s`` is set when slice ``s`` has finished its part.

An accepted start clears ``DONE``, ``REJECTED``, ``WB_ERROR`` and
``SLICE_DONE`` and sets ``BUSY``. ``SLICE_DONE`` keeps its bits after the
operation completes. Completion and the share of the slice are given in
`Maintenance`_.

.. list-table:: ``ECC_INFO``
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``VALID``
     - An error is captured.
   * - 1
     - ``UNCORR``
     - The captured error is uncorrectable.
   * - 3:2
     - ``ARRAY``
     - 0 tag, 1 data, 2 reverse pointer, 3 owner record.
   * - 5:4
     - ``SLICE``
     - The slice of the error.
   * - 6
     - ``LINE_VALID``
     - ``ECC_ADDR_L`` and ``ECC_ADDR_H`` hold the line address.
   * - 7
     - ``OVERFLOW``
     - A further error occurred after the capture.
   * - 15:8
     - ``SYNDROME``
     - The syndrome of the failing code word. Tag syndromes use bits
       [14:8], reverse-pointer syndromes bits [13:8].

Each slice reports array errors on two channels, one for its tag side and
one for its data side, and each channel reports at most one error per cycle.
Reverse-pointer and owner-record errors are reported on the tag side's
channel.
Up to eight errors can therefore arrive in one cycle. ``ECC_CORR`` and
``ECC_UNCORR`` step by the number of correctable and uncorrectable errors
reported in the cycle, and saturate. A clean line refetched after an
uncorrectable data error counts as uncorrectable. When one line op finds
several failing data words, the data channel reports one error with the
syndrome of the lowest-numbered word, beat 0 first.

The capture holds the first reported error after reset or after a clear.
Every later error sets ``OVERFLOW`` and leaves the capture unchanged. When
several errors are reported in one cycle, one is captured by this priority
and the others set ``OVERFLOW``:

1. An uncorrectable error before a correctable one.
2. Then the lower-numbered slice.
3. Then the data side of a slice before its tag side.

An error reported in the cycle of a clear is applied after the clear.

.. list-table:: ``ECC_LOC``
   :header-rows: 1
   :widths: 22 78

   * - ``ARRAY``
     - Layout
   * - tag
     - Bits [9:0] row, bits [14:10] bank. In the decoupled build the bank
       is ``12 * skew + way``.
   * - data
     - Bits [13:0] data entry, bit 14 beat (0 for bytes 0 to 31 of the
       line).
   * - reverse pointer
     - Bits [13:0] data entry. Bit 14 reads 0.
   * - owner record
     - As for a tag error, bits [9:0] row and bits [14:10] bank.

The line address is known for every data error, and for a tag error that
was corrected. It is not known for an uncorrectable tag error, for any
reverse-pointer error or for any owner-record error, and ``LINE_VALID``
then reads 0. An owner-record error reports a syndrome of 0.

``PART_CAP`` counts lines over the whole cache, and each slice enforces
``PART_CAP / 4``. The reset value does not limit a partition, since a slice
holds at most 16,384 lines.

Counters
~~~~~~~~

Every cacheable line request is counted once, in the partition of the
request, when the lookup that decides it commits. It is a hit when the line
is resident and a miss otherwise. Reads and writes, allocating or not, are
counted. A request that waited in the retry FIFO is counted at its final
lookup, so a request that waited for another request's fill counts as a
hit. A read
refused by the poisoned-line table counts as a miss. Pass-through,
relocation and maintenance lookups are not counted.

``PART_OCC[p]`` is the number of valid tag entries owned by partition ``p``
over the four slices. The counters follow each tag write within a few
cycles, and once the block is idle they equal the lines they count.

Registers by build
~~~~~~~~~~~~~~~~~~

``BUILD.DECOUPLED`` reads 1 in the decoupled build and 0 in the skewed
build. In the skewed build ``ECC_INFO.ARRAY`` never reads 2, since that build
has no reverse pointers.

Errors
------

Errors come from downstream responses and from the SECDED codes of the
arrays. Errors that the block finds itself are answered with SLVERR.
Downstream SLVERR and DECERR are passed on as received. A line whose two
fill beats carry different codes takes the worse one.

Downstream responses
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Transaction with an error response
     - Outcome
   * - Fill of an allocating read miss
     - The requester's line returns the received code. The line is
       invalidated, and requests that were waiting for it fetch it again.
       Nothing is logged.
   * - Fill of a non-allocating read miss
     - The requester's line returns the received code.
   * - Fill of a partial write miss
     - The write was already acknowledged with OKAY. Its merged bytes are
       written to memory as a masked write (ID 0x41), and the line is then
       invalidated. Memory ends up holding the acknowledged bytes. Two such
       fills at once are covered by CE-1 of `Protocol model findings`_.
   * - Write-out after a failed fill (ID 0x41)
     - The acknowledged bytes are lost. The line enters the poisoned-line
       table and ``IRQ_STATUS.FILL_LOSS`` is set.
   * - Refetch of a clean line (ID 0x40)
     - The line stays resident with its uncorrectable word. The operation
       that waited for the refetch completes as for a dirty line with an
       uncorrectable error, except that it carries the code that memory
       returned for the refetch (SLVERR or DECERR) where a dirty line would
       return SLVERR. A read returns that code on its beats. A partial write
       whose bytes fall into the failing word without covering it is not
       applied there and returns that code, and a write that touches only
       good words or covers the failing word completely returns OKAY. A
       relocation source read moves the failing word as a poisoned word.
       After a read or a move the line stays clean, so the next access to it
       refetches it again. After a write the line is dirty, and a failing
       word that the write did not cover completely stays poisoned, as in
       any dirty line. ``IRQ_STATUS.ECC_UNCORR`` is set.
   * - Writeback of a dirty victim, of a line evicted by relocation, or of a
       clean-invalidate
     - The data is lost. The line enters the poisoned-line table and
       ``IRQ_STATUS.WB_ERR`` is set, and for a clean-invalidate also
       ``MNT_STATUS.WB_ERROR``.
   * - Writeback of a maintenance clean
     - The line is still resident, because a line with a writeback in flight
       is never chosen as a victim or moved. It is marked dirty again.
       ``MNT_STATUS.WB_ERROR`` and ``IRQ_STATUS.WB_ERR`` are set.
   * - Non-allocating write miss
     - The B of the upstream write carries the received code.
   * - Pass-through read or write
     - The upstream response carries the received code.

The address of a line lost through a writeback error is held in the
poisoned-line table but is not logged in a register.

Array errors
~~~~~~~~~~~~

Tag entries, data words and reverse pointers carry SECDED codes. A single
flipped bit in a code word is corrected. Two flipped bits in one code word
are detected and make the word uncorrectable. Every error found is reported
to ``ECC_CORR`` or ``ECC_UNCORR`` and to the capture in ``ECC_INFO`` as given
for those registers.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Error
     - Outcome
   * - Tag, correctable
     - The corrected entry is used and written back. ``ECC_CORR`` status is
       set.
   * - Tag, uncorrectable
     - The entry is invalidated. A clean line loses nothing. If the line
       was dirty, its data is lost and the address is not known. Because
       the stored dirty bit cannot be trusted, the slice sets its lost-data
       flag (see `Lost-data flag`_). ``ECC_UNCORR`` status is set.
   * - Tag, error again after a repair
     - The repair did not hold, so the location is retired (see `Tag
       repair table`_). Its entry is invalidated and the error is reported
       as uncorrectable, as for an uncorrectable entry above.
   * - Tag, retired location
     - The location is no longer used and its errors are not reported.
   * - Tag, error on a pass past the repeat limit
     - The entry is invalidated and the location is excluded for the rest
       of the op. A clean or invalid correctable entry is reported as
       correctable, and any other is reported as uncorrectable, as for an
       uncorrectable entry above (see `Repeat limit`_).
   * - Data, correctable
     - The corrected data is used and the corrected line is written back to
       the array. ``ECC_CORR`` status is set.
   * - Data, uncorrectable, clean line
     - The data pipeline holds while the line is refetched from memory into
       place (ID 0x40). The operation then continues with memory's data, and
       later operations on the line keep their order. The error is counted
       as uncorrectable and sets ``ECC_CORR`` status, since nothing is lost.
   * - Data, uncorrectable, dirty line, read
     - The line's beats return SLVERR. The stored words are left as they
       are, so the line stays uncorrectable. ``ECC_UNCORR`` status is
       set.
   * - Data, uncorrectable, dirty line, partial write
     - Words that the write covers completely are written and become good.
       Bytes written into a word that stays poisoned are not applied, and
       the write returns SLVERR. A write that touches only good words
       returns OKAY.
   * - Data, full-line write to a poisoned line
     - Every word is written, the poison is gone and the write returns OKAY.
   * - Data, uncorrectable or poisoned, dirty victim
     - The victim is not written back. Its line enters the poisoned-line
       table. ``ECC_UNCORR`` status is set.
   * - Data, dirty line in motion
     - Poisoned words stay poisoned at the destination. A write to the line
       during the move is answered only after the data it merges with has
       been checked, and exactly as a partial write to the line out of
       motion (the partial-write row above). Words that it covers completely become good.
       Bytes that it writes into a word that stays uncorrectable are not
       applied, and the write returns SLVERR. In the skewed build a write
       that arrives before the source read is merged at the source location
       as a read-merge-write, and one that arrives after it is merged into
       the swap entry.
   * - Data, uncorrectable, clean line in motion
     - The line is refetched as for any clean line, and the move then goes
       on with memory's data. A partial write merged before the source read
       finds the error itself, so the line is refetched and the write merged
       into memory's data, as for a clean line out of motion. The line is
       not poisoned, and the write returns OKAY.
   * - Reverse pointer, correctable
     - The corrected pointer is used for the owner check, and the same fill
       rewrites it. ``ECC_CORR`` status is set.
   * - Reverse pointer, uncorrectable
     - The data entry is not used for this fill, and the tag just written
       for the fill takes another drawn entry. The old entry stays with its
       unknown owner, and its pointer is rewritten when that owner is next
       replaced through its tag or moved. Nothing is lost, so the lost-data
       flag is not set. ``ECC_UNCORR`` status is set.
   * - Owner record, parity
     - The record is rebuilt from the tag entry read with it (see below).
       The error counts as correctable, and ``ECC_CORR`` status is set.
       The lost-data flag is not set.

A poisoned word decodes as uncorrectable. It returns SLVERR each time it is
read, and every detection is counted and offered to the log. Clean
victims are dropped without a data read, so an error in a clean victim is
never seen.

A tag error can be found in any entry that a lookup, a relocation row read
or a maintenance step reads, not only in the entry that matches.

Owner records
~~~~~~~~~~~~~

Each tag location also keeps an owner record, outside the tag code word, of
the valid bit and partition of its last write, with one bit of even parity
over the six bits. The occupancy counters follow the records. When an
uncorrectable tag entry is invalidated, the counter of the owner recorded
for it is decremented, so the counters stay equal to the lines they count.

Every op in the tag pipeline reads one record in each bank together with
the tag entry there, and checks the parity of each record it reads.

* A record with a parity error is replaced by the valid bit and partition of
  the tag entry that was read with it, as they are stored. The op uses that
  owner for its counter update.
* The record is rewritten at the commit of the op. Where the commit writes
  the tag entry, the record is written with it. Elsewhere the rebuilt
  record alone is written.
* The error is reported on the tag side's channel with ``ARRAY`` 3, the
  bank and row in ``ECC_LOC``, ``UNCORR`` 0 and ``LINE_VALID`` 0. When
  several records fail in one op, all are rebuilt and the lowest-numbered
  bank is reported.
* When the op also finds a tag or reverse-pointer error, that error is
  reported instead, and no record is written alone. The next op that reads
  the failing record (the repeat of the op after a tag error) reports it,
  unless the tag repair has rewritten that location.
* An op up to three cycles behind may read the record before the rewrite
  lands. It then rebuilds the record again and reports the error again, so
  one flipped bit is counted at least once.

After a parity error in a record whose tag entry reads without error, the
occupancy counters stay equal to the lines they count. When the record and
the tag entry beside it are both in error, the stored tag bits are taken as
they read, and if the flipped tag bits include the valid bit or the
partition, one or two occupancy counters can be off by one until the next
reset.

Tag repair table
~~~~~~~~~~~~~~~~

A lookup that reads tag entries with a nonzero syndrome reports one of them,
writes the repair of that one entry alone (the corrected entry, or an invalid
one) and is repeated. The reported entry is the lowest-numbered bank among
the entries that the pass invalidates: uncorrectable entries, single-bit
errors at a location recorded as repaired, and every failing entry past the
repeat limit (see `Repeat limit`_). When there is none, it is the
lowest-numbered bank among the correctable entries. The other failing
entries are left as they are, so they fail again on the repeated pass and
are reported there in turn. Every failing entry that a lookup reads is
therefore counted in ``ECC_CORR`` or ``ECC_UNCORR`` and offered to the
capture, one on each pass.

A hard fault, such as a bit cell stuck at 0 or 1, brings the error back on
the repeated lookup. Each slice therefore keeps a table of four tag
locations (bank and row), each free, repaired or retired, and applies these
rules to the one tag error that a pass reports.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Reported tag error at location X
     - Action
   * - X is not in the table
     - The entry is repaired and reported as usual, and the lookup is
       repeated. X is recorded as repaired in a free table entry. With no
       free entry it takes the lowest-numbered repaired entry, and with four
       retired entries X is not recorded.
   * - X is recorded as repaired
     - The repair did not hold. X is retired and its entry is invalidated
       under the rules of an uncorrectable tag entry: the counter of the
       recorded owner is decremented, the lost-data flag is set, and the
       error is reported as uncorrectable (``ECC_UNCORR`` counts it,
       ``LINE_VALID`` reads 0 and the syndrome is the one read). The lookup
       is repeated.

A lookup that reads a repaired location without an error frees its table
entry, since the repair held. A location that a relocation tracker holds
for its move is repaired again instead of retired, and its lookups are
repeated until the move has cleared it. That wait is the relocation tracker
term of ``T_S``. Only the reported error changes the table.

A retired location reads as an invalid, locked entry. It is never a hit, a
victim, a destination, a captured entry or a maintenance target, it is never
written, and errors read from it are neither repaired nor reported, so the
lookup is not repeated for it. The row loses that location until reset,
which empties the table. The residency walk and the occupancy check of the
testbench skip retired locations (see `Test-visible storage`_).

A stuck bit that disagrees with the corrected entry shows this sequence in
the log.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Fault in one code word
     - First lookup that reads it
     - Its repeated lookup
   * - One stuck bit
     - Correctable: ``ECC_CORR`` counts one, the capture holds the line
       address, and the corrected entry is written.
     - Uncorrectable: ``ECC_UNCORR`` counts one, ``LINE_VALID`` 0, the
       lost-data flag is set and X is retired. The third pass commits.
   * - Two stuck bits
     - Uncorrectable: ``ECC_UNCORR`` counts one, the entry is invalidated
       and the lost-data flag is set.
     - If the invalid entry still reads with an error, ``ECC_UNCORR``
       counts a second one and X is retired, and the third pass commits.
       If it reads clean, X is freed and the second pass commits.

A stuck bit that agrees with the stored value causes no error, so the
sequence starts again only when a later write to X disagrees with it (for
two stuck bits at 0, when a line whose entry has a 1 at both places is
installed there). A lookup that is repeated counts its request once, as
before.

Repeat limit
^^^^^^^^^^^^

The table cannot hold more than four locations, and a fault such as a stuck
column of a tag RAM fails every row of its bank whose word disagrees with
it. Every op that reads tag entries therefore keeps a count of its repeats
for tag errors: a demand or replayed lookup, a pass issued for an MSHR or a
writeback tracker (invalidate, evict, redirty), a relocation capture or
destination pass and a maintenance step. The count starts at 0 when the op
is first issued and is kept while the op waits in the retry FIFO or at its
source, until the op commits.

After ``R = 4`` repeats for tag errors, every further pass of the op that
reads a failing entry invalidates the reported entry, whatever its
syndrome, and the counter of the recorded owner is decremented.

* A location recorded as repaired is retired as in the table above. Any
  other location is not recorded, and the table is left unchanged.
* An uncorrectable entry, an entry at a location recorded as repaired, and
  a correctable entry whose corrected entry is valid and dirty are handled
  under the rules of an uncorrectable tag entry. The lost-data flag is set,
  and ``ECC_UNCORR`` counts the error with ``LINE_VALID`` 0 and the syndrome
  read.
* A correctable entry at a location that is not in the table, whose
  corrected entry is invalid or clean, loses nothing. ``ECC_CORR`` counts
  the error and the capture holds the line address of the corrected entry,
  as for any correctable error, and the lost-data flag is not set. The next
  access to the line misses and fetches it from memory.
* The location is excluded for the op, and the op is repeated. On its later
  passes the location reads as an invalid, locked entry without errors, as a
  retired one does: it is never a hit, a victim, a destination, a captured
  entry or a maintenance target, and it is never written.

A location that a relocation tracker holds for its move is repaired again
past the limit as well, and the op is repeated until the move has cleared
it, as below the limit.

The exclusions of an op are dropped when a pass of it ends without a tag
error, by a commit or by a wait on a lock or a holder, because the rows that
it reads can change before it is issued again. The count is kept. Every
repeat past the limit excludes one more bank, so between two such waits an
op is repeated for tag errors at most ``R + B`` times, besides the repeats
that wait for a relocation tracker, where ``B`` is the number of banks that
it reads (16 in the skewed build and 24 in the decoupled build).

The data of a dirty line whose entry is invalidated past the limit is lost,
which the lost-data flag reports: while it is set, read and partial-write
misses of the slice return SLVERR, and its rising edge sets
``IRQ_STATUS.ECC_UNCORR`` (see `Lost-data flag`_). No loss is silent. A
correctable entry is not used as corrected, because the decision of a pass
is taken on the stored bits and the decoder only marks the pass for
repetition.

A location that fails again after its invalidation (a stuck bit at 1 under an
invalid entry, for example) is met again by later ops, and each of them
reaches the limit before it excludes the location. A slice with a stuck
column therefore keeps working with lookups that read that bank repeated up
to ``R + 1`` times, and each of those passes is counted in ``ECC_CORR`` or
``ECC_UNCORR``.

Reverse pointers exist only in the decoupled build. A pointer is read only
for the owner check of a drawn entry, and each such read that finds an error
is reported, with ``ECC_LOC`` holding the data entry and ``LINE_VALID`` at 0.
A relocation move, a fill that reuses a victim's entry and a fill with an
entry handed out in order write the pointer without reading it, so an error
in the old word is replaced unseen. When one
lookup finds a tag error and a reverse-pointer error, the tag error is
reported and the lookup is repeated, which reads the pointer again.

Poisoned-line table
~~~~~~~~~~~~~~~~~~~

Each slice keeps a table of 8 line addresses whose dirty data has been lost.
Every lookup checks it.

* A read of a listed line returns SLVERR on its beats, without a memory
  access. It counts as a miss.
* A partial write of a listed line is not applied and returns SLVERR.
* A full-line write of a listed line removes it from the table and is then
  handled normally.
* A maintenance invalidate or clean-invalidate that covers a listed line
  removes it, as `Maintenance`_ gives.
* Reset empties the table.

A line already listed is not added again. When a line must be added to a
full table, it is not recorded, ``IRQ_STATUS.POISON_OVF`` is set and the
slice sets its lost-data flag. Pass-through reads never check the table.

Lost-data flag
~~~~~~~~~~~~~~

A slice sets its lost-data flag when it loses dirty data whose line address
it cannot record: a poisoned-line table overflow, or an uncorrectable tag
error. The flag of slice ``s`` reads as bit ``s`` of ``LOSS``, and its rising
edge sets ``IRQ_STATUS.ECC_UNCORR``. While the flag is set, every read miss
and every partial-write miss in that slice returns SLVERR without a memory
access and is not installed, because the lost line may be among them and its
old copy in memory must not be returned with OKAY. Hits, full-line writes
and pass-through traffic are served as usual. Software recovers the lost
data from elsewhere (or discards it) and writes 1 to the bit, which clears
the flag. A loss in the cycle of the clear leaves the flag set.

Logging and the interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~

Array errors are counted and captured in the cycle they are detected.
Downstream errors set their status bits when the B or the last R beat
arrives. ``irq`` follows ``IRQ_STATUS & IRQ_ENABLE`` as given for the
interrupt port, and ``IRQ_STATUS`` bits stay set until software clears them.

Reset and initialization
------------------------

The block has one clock domain and one reset. A reset of the block is a
reset of that whole domain, so the upstream masters, the memory controller
and the entropy source are reset with it.

While ``rst_n`` is low, and at the first three rising edges of ``clk`` at
which it is high, the block accepts no transfer on any port.

* Every READY output is low: ``s_axi_awready``, ``s_axi_wready``,
  ``s_axi_arready``, ``m_axi_bready``, ``m_axi_rready``, ``key_ready`` and
  ``apb_pready``.
* Every VALID output is low: ``s_axi_bvalid``, ``s_axi_rvalid``,
  ``m_axi_awvalid``, ``m_axi_wvalid`` and ``m_axi_arvalid``.
* ``irq`` and ``apb_pslverr`` are low.

A reset under traffic loses every transfer in flight. Upstream transactions
that were accepted get no response. Downstream transactions that were issued
are abandoned, and the downstream side must not present their responses
after reset. The cache contents are lost, including dirty lines not yet
written back, and so are the keys, the poisoned-line tables and every
register. Memory keeps every write whose B had arrived. The contents of a
line with a downstream write in flight at reset are not specified. The data
array is not cleared, and its old contents are never returned, because a
line is read only after it has been installed.

After reset the block initializes.

1. ``apb_pready`` and ``key_ready`` are high from the cycle after the third
   rising edge of ``clk`` at which ``rst_n`` is high.
2. Every slice clears its tag arrays, one row of every bank per cycle, which
   takes ``ROWS`` cycles plus a few cycles of pipeline.
3. The first key is taken from the key port into slot A of every slice, and
   ``STATUS.EPOCH`` is 0. The key may come at any time after reset.
4. Initialization ends when both steps are done, and ``STATUS.INIT_DONE`` is
   set. ``s_axi_awready``, ``s_axi_wready`` and ``s_axi_arready`` stay low
   in the first cycle in which ``INIT_DONE`` is set and can rise from the
   next one.

``INIT_DONE`` rises no later than ``ROWS + 16`` cycles after reset release
and no later than 16 cycles after the key handshake, whichever is later. The
AXI ports stay closed for as long as the entropy source holds back the first
key, so the cache is never indexed with a reset key.

Completion bound
----------------

Every accepted request completes within a bound, given that the downstream
side makes progress. Every wait in the block is for a resource that is
freed by an operation already in flight, or is ordered by age, so no request
can be overtaken without limit. The bound below adds up worst cases that do
not occur together in practice. It holds during transitions and maintenance
operations and with unequal partition weights.

Assumptions
~~~~~~~~~~~

* A1. On each master, AWREADY, WREADY and ARREADY are never low for more
  than ``Q = 16`` cycles in a row while the matching VALID is high. The last
  R beat of a read arrives within ``L = 1,000`` cycles of its AR handshake,
  and the B of a write within ``L`` cycles of its last W handshake.
* A2. Cycles in which a port holds RVALID (or BVALID) high while its master
  holds RREADY (or BREADY) low are not counted for that port's reads (or
  writes). A write is timed from its AW handshake, and the cycles before its
  last W handshake in which WVALID is low are not counted.
* A3. No partition weight is above ``W`` (at most 255, and a weight of 0
  counts as 1).
* A4. At most one uncorrectable data error is being refetched per slice at a
  time.
* A5. Any number of tag locations may fail. The repeat limit of `Tag
  repair table`_ bounds the repeats of every op for tag errors, which
  ``T_F`` counts.

Derivation
~~~~~~~~~~

The terms use the parameters, the slice input FIFO of 16 entries, the
data-op queue of 32 entries, 16 writeback data lines per slice, a pipeline
allowance ``Pp = 16`` cycles and the port queues given above.

.. list-table::
   :header-rows: 1
   :widths: 12 48 28 12

   * - Term
     - Meaning
     - Formula
     - Full size
   * - ``T_R``
     - One slice read downstream. An AR waits behind at most the other
       MSHRs, the refetch and 32 pass-through reads on its master.
     - ``(MSHRS + 33)(Q + 1) + L``
     - 2,649
   * - ``T_W``
     - One slice write downstream. It waits behind at most the other
       trackers, the write-out and 16 pass-through AWs, and behind 32
       writeback beats and 256 stored pass-through beats.
     - ``(WBTS + 17 + 288)(Q + 1) + L``
     - 7,273
   * - ``T_L``
     - Longest hold of a line lock, including the data-op queue and one
       refetch hold. This covers an MSHR, a writeback tracker, a relocation
       tracker (whose destination pass waits at most ``T_W`` for a
       writeback tracker) and a maintenance clean (which holds its line
       through a writeback tracker). The invalidating pass of a failed fill
       and the redirty pass of a failed clean are picked a cycle ahead of S0
       from registered requests, which adds one cycle (the ``1``).
     - ``max(T_R, T_W) + 64 + 1 + T_R``
     - 9,987
   * - ``T_F``
     - Extra passes after tag errors between two waits of an op. It is
       repeated ``R = 4`` times before the limit and then at most once for
       each of the ``B`` banks that it reads (24 in the decoupled build, the
       larger), each pass taking at most ``Pp``.
     - ``(R + B) Pp``
     - 448
   * - ``T_S``
     - Service in the slice. The op meets at most one new lock for each
       older op on its line in the retry FIFO, the input FIFO or the tag
       pipeline, one relocation tracker and one maintenance step, and it
       and each of those ops may take the extra passes of ``T_F``.
     - ``(RETRY_DEPTH + 28)(T_L + Pp + T_F)``
     - 627,060
   * - ``T_X``
     - Crossbar and admission. At most 16 ops of the slice input FIFO and
       ``3 W`` grants to other ports come first. Every reservation that
       admission makes (retry slot, MSHR, tracker, data-op entries) is
       released within ``T_S``, and the data-op queue, the smallest pool,
       then admits at least 16 ops. The slots that maintenance (one in 16)
       and relocation at its usual rate take ahead of demand are within
       ``Pp``.
     - ``ceil((16 + 3 W) / 16)(T_S + 2 Pp)``
     - 1,254,184 (``W`` 1), 30,727,508 (``W`` 255)
   * - ``T_C``
     - Relocation catch-up after an array walk. Until the slice has caught
       up, relocation takes at most 17 of any 28 tag-pipeline slots ahead of
       demand, for at most ``ROWS`` owed rows.
     - ``17 ROWS``
     - 17,408
   * - ``T_E``
     - Egress. The reorder buffer holds at most 128 lines of at most 64
       narrow beats, the R output takes turns with at most 33 pass-through
       reads of at most 256 beats, and the request has at most 256 beats.
     - ``128 * 64 + 33 * 256 + 256``
     - 16,896
   * - ``G``
     - Generations of reorder buffer, pass-through buffer or write buffer
       space. At most 31 older reads (15 older writes) wait ahead in
       acceptance order, and a 256-beat pass-through read fills its buffer
       alone.
     - ``32``
     - 32
   * - ``T_req``
     - Bound for one request.
     - ``G (T_X + T_S + T_C + T_E)``
     - 61,297,536 (``W`` 1), 1,004,443,904 (``W`` 255)

An accepted read or write therefore completes within 61,297,536 counted
cycles at full size with equal weights (about 192 ms at 320 MHz), and within
1,004,443,904 with a weight of 255. Smaller parameters give a smaller figure
from the same formulas.

A write to a line in motion is acknowledged after the check of the data it
merges with. In the skewed build that is its own read of the source
location, one data op with at most one refetch hold, which ``Pp`` and
``T_L`` already cover, so the bound is the same.

Bound of one request
~~~~~~~~~~~~~~~~~~~~

The same formulas give a much smaller figure for one request when the
counts that it actually meets replace the worst cases.

* ``G`` becomes ``g``, one more than the reads (for a write, the writes) of
  its port that were outstanding at its AR (AW) handshake.
* In ``T_S``, ``RETRY_DEPTH + 28`` becomes ``n + 2``, where ``n`` is the
  largest number of cacheable line requests, its own included, open at
  the same time as it on one of its lines.
* In ``T_X``, ``T_S`` is taken with ``n_open + 2``, where ``n_open`` is the
  largest such number on any line while the request is open.
* ``n`` and ``n_open`` are capped at ``RETRY_DEPTH + 26``, and ``W`` and ``L``
  are those in force.

With ``L = 100`` and equal weights, a request alone on its lines and at its
port (``g = 1``, ``n = n_open = 1``) completes within 112,227 counted cycles
at full size.

Watchdog
~~~~~~~~

The testbench applies three checks, each with a memory model within A1.

* A progress watchdog fails the test when at least one accepted request is
  outstanding and no handshake takes place on any upstream R or B channel or
  any downstream channel for 4,096 counted cycles. While a request is
  outstanding, the block can stay silent for at most ``L`` and about 1,100
  cycles of internal work (retry replays, the data-op queue, the pipelines
  and one READY stall), which is under 2,100 cycles at full size.
* A per-request watchdog fails every request whose counted cycles pass its
  own bound from `Bound of one request`_, with ``L`` the longest latency the
  memory model was given plus its jitter, any B delay and 18 cycles for the
  beats and one READY stall.
* Every request must also complete within ``T_req``.

The testbench memory model (100-cycle latency, random backpressure,
out-of-order IDs) must keep every response within ``L``.

Performance targets
-------------------

The testbench measures these targets against its memory model with a
100-cycle read latency (AR handshake to first R beat). Measured figures are
reported beside the make target that produced them.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Target
     - Figure
     - Conditions
   * - Read-hit bandwidth, both builds
     - At least 90% of 128 bytes per cycle, so at least 115.2 bytes of R
       data per cycle summed over the four ports
     - All four ports issue single-line cacheable reads (ARLEN 1, ARSIZE 5,
       line-aligned) with 16 outstanding per port, each with an ID drawn at
       random from 16, and RREADY high. Addresses are uniform random over
       resident lines. The working set is half the cache (32,768 lines at
       full size) and is installed before the window. Rekeying is off.
   * - Streaming misses
     - Each downstream R channel transfers a beat in at least 85% of cycles
     - Rekeying is off. Each port reads its own sequential stream of
       non-resident lines in INCR bursts of four lines (ARLEN 7, ARSIZE 5,
       256-byte aligned, read-allocate) with 32 outstanding. The cache is
       filled with dirty lines beforehand, so every miss writes back a dirty
       victim. The figure is taken over the 3,000 cycles that start 1,500
       cycles after the first read of the stream, which is short enough that
       victims stay dirty. The memory model answers reads after 100 cycles and
       writes after 100 cycles with no backpressure. The figure with a write
       latency of 140 cycles (the design review's longer B latency) is
       reported but is not a target.
   * - Relocation cost, both builds
     - Read-hit bandwidth falls by at most 3 percentage points of the peak
     - The read-hit test is run with ``REKEY_EN`` set, ``RELOC_PERIOD`` 64
       and a new key offered as soon as the previous transition ends, and
       compared with the same test with rekeying off. The half-cache
       working set lets relocation find invalid destinations, so moves do
       not evict the measured lines.
   * - Unloaded read-hit latency
     - At most 24 cycles from the AR handshake to the first R beat
     - One single-line cacheable read of a resident line into an idle block,
       with RREADY high.

Test-visible storage
--------------------

The testbench reads and writes the arrays directly through the simulation
models of the RAM wrappers. The residency walk reads every tag entry, and
error injection flips stored bits. The hierarchy names are fixed.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Storage
     - Instance
   * - Tag bank ``b`` of slice ``s``, skewed (``b`` 0 to 15)
     - ``bslc_top.g_slice[s].u_slice.u_sctl.g_bank[b].u_tag_ram.mem[row]``
   * - Tag bank ``b`` of slice ``s``, decoupled (``b = 12 * skew + way``, 0
       to 23)
     - ``bslc_top.g_slice[s].u_slice.u_sctl.g_bank[b].u_tag_ram.mem[row]``
   * - Reverse pointers of slice ``s``, decoupled
     - ``bslc_top.g_slice[s].u_slice.u_sctl.u_rptr_ram.mem[d]``
   * - Owner records of tag bank ``b`` of slice ``s``, both builds (``b`` as
       for the tag bank)
     - ``bslc_top.g_slice[s].u_slice.u_sctl.u_occ.g_bank[b].u_owner_ram.mem[row]``
   * - Data beat 0 (bytes 0 to 31 of the line) of slice ``s``
     - ``bslc_top.g_slice[s].u_slice.u_sdat.u_data_ram0.mem[d]``
   * - Data beat 1 (bytes 32 to 63 of the line) of slice ``s``
     - ``bslc_top.g_slice[s].u_slice.u_sdat.u_data_ram1.mem[d]``

The testbench also reads these signals, to know the epoch and the pointer of
every slice during a transition.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Signal
     - Meaning
   * - ``bslc_top.kc_epoch``
     - The current key slot, as ``STATUS.EPOCH``
   * - ``bslc_top.kc_trans_active``
     - A transition runs, as ``STATUS.TRANSITION``
   * - ``bslc_top.g_slice[s].u_slice.sl_reloc_ptr``
     - The pointer ``P`` of slice ``s`` (0 to ``ROWS``), 0 outside a
       transition
   * - ``bslc_top.g_slice[s].u_slice.sl_reloc_busy``
     - Slice ``s`` owes a row, or a row capture or a move is in progress
   * - ``bslc_top.g_slice[s].u_slice.u_sctl.u_decide.u_repair.rep_state_q``
     - State of tag repair table entry ``e`` of slice ``s`` in bits
       ``[2e+1:2e]``, ``e`` 0 to 3: 0 free, 1 repaired, 2 retired
   * - ``bslc_top.g_slice[s].u_slice.u_sctl.u_decide.u_repair.rep_bank_q``
     - Bank of entry ``e`` in bits ``[5e+4:5e]``, numbered as in ``ECC_LOC``
   * - ``bslc_top.g_slice[s].u_slice.u_sctl.u_decide.u_repair.rep_row_q``
     - Row of entry ``e`` in bits ``[ROW_W*e+ROW_W-1:ROW_W*e]``

A slice with no demand traffic finishes the rows it owes and then leaves
``sl_reloc_busy`` low, so the residency walk can run mid-transition once no
request is in flight and every ``sl_reloc_busy`` is low.

Each ``mem`` is a Verilog array of words, indexed by row or by data entry
``d``. The RAM models have a read latency of two cycles, and a read and a
write of one address in the same cycle return the old word. The testbench
therefore changes a word only while no operation on that line is in flight.

Word layouts
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Word
     - Width
     - Bits, most significant first
   * - Skewed tag entry
     - 46
     - ``check[6:0]`` [45:39], ``valid`` [38], ``dirty`` [37], ``epoch``
       [36], ``part[3:0]`` [35:32], ``tag[31:0]`` [31:0]
   * - Decoupled tag entry
     - 60
     - ``check[6:0]`` [59:53], ``fptr[13:0]`` [52:39], then bits [38:0] as
       in the skewed entry
   * - Owner record
     - 6
     - ``parity`` [5], ``valid`` [4], ``part[3:0]`` [3:0]. The parity bit
       is the XOR of bits [4:0].
   * - Reverse pointer
     - 22
     - ``check[5:0]`` [21:16], ``valid`` [15], ``skew`` [14], ``row[9:0]``
       [13:4], ``way[3:0]`` [3:0]
   * - Data beat
     - 288
     - ``check_i[7:0]`` of word ``i`` at [256+8i+7 : 256+8i], word ``i`` (bytes
       ``8i`` to ``8i+7`` of the beat) at [64i+63 : 64i], for i = 0 to 3.
       Byte ``j`` of the beat is at [8j+7 : 8j].

The epoch bit names the key slot that produced the row (0 for A, 1 for B).
The code words are a tag entry with its check bits, a reverse pointer with
its check bits, and each 64-bit data word with its 8 check bits. The check
bits are an extended Hamming code over the entry bits below them. Flipping
one bit of a code word makes a correctable error and flipping two bits of
one code word makes an uncorrectable one. The testbench needs no more of the
code than that, since it injects errors by flipping bits of words that the
block wrote. A poisoned data word is stored as data zero with check bits 1
and 0 inverted from the code of zero.

