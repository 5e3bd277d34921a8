tri_dma
=======

tri_dma sits in the system node and moves data between external memory, reached through the
AXI master, and the scratchpad, reached through the system node's quad lanes. It has two
channels. Each channel walks a linked list of descriptors held in the scratchpad, and each
descriptor moves one 1D or 2D block in one direction. The registers, the descriptor format,
the status codes and the outcomes seen at the ports are specified in ``interface.rst``, and
the ports of the unit in ``units.rst``. This note describes how the unit works.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - tri_dma
     - The two channels and the control unit, joined with no logic of its own
   * - tri_dma_ctrl
     - Register block, interrupts, lane arbitration, write burst order, shared burst limits
   * - tri_dma_chan
     - One channel: walkers, quad requests, write counts, errors and the status sequence
   * - tri_dma_desc
     - Descriptor slots of one channel: reads, the check and the prefetch wait
   * - tri_dma_stage
     - Staging buffer, realigner and quad FIFO of one channel
   * - tri_dma_buffer
     - Staging entries in two register-file macros per half (even and odd beats), and the
       first failed entry
   * - tri_dma_rsp
     - Scratchpad read responses of one channel, collected by tag, and write acknowledges
   * - tri_dma_walk
     - Row and beat walker, three per channel (source, destination, AW)
   * - tri_rf_64x64 (rtl/lib)
     - Wrapper of the platform's 64 x 64 two-port register file (one read, one write port)

Descriptor pipeline
-------------------

A channel is started by a write of START to its CTRL register. It keeps up to three
descriptors of the chain in slots, used in ring order. Every descriptor goes through four
steps, and each step takes the slots in chain order:

#. Read. The channel reads words 0 to 6 as two quad reads into a free slot.
#. Check. One checker per channel checks the slots in order (``interface.rst`` lists the
   cases). The range check of the scratchpad side computes the start of the last row with a
   shift-and-add multiplier, one bit of the row count per cycle, so it takes about 20 cycles.
   It also keeps the destination span of a DIR 0 descriptor for the prefetch wait.
#. Transfer. The source walker loads the next checked slot as soon as it has issued every read
   of the previous one, and the destination and AW walkers do the same on the write side, so
   the read side runs on while the previous descriptor still writes.
#. Status. The oldest slot writes its status word once every write of it has been acknowledged
   and the previous status write has been acknowledged. The slot is then free.

The next descriptor is read as soon as the one before it has passed its check, unless one of
the waits of ``interface.rst`` applies: a third slot is used only after the status write of the
descriptor before the oldest one, and the read waits for a status write when the next pointer
lies in the destination span of a DIR 0 descriptor that is still under way, or is the address
of such a descriptor. The compares cover every slot in use, which holds every descriptor of the
channel whose writes may not all be acknowledged. A read begins only with at most two slots in
use, so they are compares of the 32-byte descriptor address against two spans and two
addresses, made in every cycle while the read waits.

The walkers take the direction of their own slot, so a chain may mix both directions. When the
source walker changes direction it waits until every source beat of the previous slot is in
the staging buffer, so that beats enter the buffer in chain order. Every destination beat
carries its slot number and direction from the realigner to the lanes or the W channel.

Both directions move the same way. Every row is cut into 16-byte aligned beats on each side,
starting with the beat that holds the row's first byte. The source walker produces source
beats in order. The staging buffer holds them, and the realigner combines two consecutive
source beats into each destination beat with a byte rotation of ``(src - dst) mod 16``.
Destination bytes outside the row are masked off with their byte enables or write strobes.
Row start addresses are kept in accumulators that add the stride once per row, so no
multiplier is on the transfer path.

Staging buffer
--------------

Each channel has 128 staging entries (2 KiB) of one source beat each. Even entries sit in one
pair of ``fakeregfile_64x64`` macros and odd entries in another pair, each pair holding the
128 data bits of its 64 entries. Beats are written as they arrive, one per cycle. The
realigner stops at the first failed beat in transfer order and never uses a beat after it, so
the buffer keeps only the index and error kind of the first failed entry, cleared by a drain. The realigner needs two consecutive entries, which are
always one even and one odd, so each half is read once per cycle. The read address is the next
head of the buffer, computed in the cycle before, and the macros deliver the two entries
registered. An entry written in one cycle can be read from the next cycle on, so the realigner
counts a beat as present one cycle after it is written.

The realigner writes each destination beat into the realignment register, which passes it on to
a quad FIFO of three entries in the next cycle. The quad register toward the lanes and the W
channel both take beats from the head of that FIFO. The realigner builds a beat only when the
FIFO's registered count plus the realignment register leaves an entry free, whatever leaves the
FIFO in that cycle. The macro read address therefore depends on registers of the channel only,
never on a lane credit or on WREADY. With one beat in the FIFO a beat is built and one leaves in
every cycle, so three entries are the fewest that keep one beat per cycle.

External to scratchpad
~~~~~~~~~~~~~~~~~~~~~~

The source walker issues AXI read bursts. A burst is INCR with 16-byte beats, stays inside one
row and never crosses a 256-byte boundary, so it has at most 16 beats and never crosses
4 KiB. Before a burst is requested the channel reserves one staging entry per beat, so R beats
are always accepted. The two channels together can keep all 16 read bursts in flight at 16
beats each. A burst's slot among the 16 is free again when its last beat arrives.

The destination walker turns each destination beat into one quad write. The four words of an
aligned quad lie on four banks of one tile, which are the four quad lanes of that tile. Words
with no enabled byte are not sent, and a word with one to three enabled bytes is a sub-word
write. Every write carries the slot number in its tag, and the
channel counts the acknowledges of each slot.

Scratchpad to external
~~~~~~~~~~~~~~~~~~~~~~

The source walker issues quad reads, one per cycle, requesting only the words that hold bytes
of the row. A quad read is tagged with its bank group (bank bits [4:2]), and a channel keeps at
most one read in flight per group, descriptor reads included. Responses from different tiles
can arrive in one cycle, and the words of one quad in any order, so every word is written into
a flop buffer of one word per bank, with a valid bit, where it lands. An order FIFO of eight
entries names the groups in issue order, and the oldest quad leaves when all its requested
words are valid, one quad per cycle, into the staging buffer or into the descriptor being read.
Consecutive quads of a row rotate through the eight groups, so a row keeps up to eight quads
in flight.

A third walker issues the AW requests of the destination rows with the same burst rule as the
read side. AW may be issued before the burst's data is in the staging buffer. The W channel
carries the beats of the bursts in AW order. A channel's W beats come from its realigner, and
WSTRB marks exactly the destination bytes of the row. B responses of one channel arrive in AW
order, so each is counted for the oldest slot with a write burst in flight.

Shared resources
----------------

- AR. The two channels take turns round-robin, and one of them presents a read burst to the
  AXI master until it is accepted. The master arbitrates its AR channel round-robin among the
  four tile refill slots and the two DMA read slots, one AR per cycle. At most 16 DMA read
  bursts are in flight, counted from AR acceptance to the last R beat, across both channels.
- AW and W. The two channels' AW requests meet in a round-robin arbiter in tri_dma_ctrl, which
  keeps a presented AW until it is accepted. A write-order FIFO of eight entries records the
  channel and length of every accepted AW, and the W sequencer takes beats from the channel at
  its head and drives WLAST. At most eight write bursts are in flight, counted from AW
  acceptance to B.
- Quad lanes. Inside a channel one quad register carries descriptor reads, data reads, data
  writes and status writes, with status writes first, then data writes, descriptor reads and
  data reads. The channels' quad requests meet in a round-robin arbiter, one quad per cycle.
  The system node takes a quad into its four DMA lane registers, one per lane position, when
  every lane register the quad needs is empty or sends its word in that cycle. Each lane
  register then sends its word on the lane of its tile as soon as the word's bank has a credit
  and the host does not use that lane in that cycle. One busy bank therefore holds back only its
  own word, and the next quad can enter as soon as its lane registers are free. The host and
  the DMA share the 16 lanes and the ``TRI_QUAD_LANE_DEPTH`` credits of every bank. The host
  has priority on a shared lane, and it can hold a lane for at most two requests per bank
  round trip because of its pending limit, so the DMA is never starved. Every word of a channel
  to a given bank passes through the same lane register, so those words leave in issue order.

Errors and abort
----------------

Every slot keeps the first error code found for it. An R beat with SLVERR or DECERR and a
scratchpad response with ``err`` are acted on when the realigner reaches them, in transfer
order, so no destination beat is built from a failed source beat or from one after it. A B
with SLVERR or DECERR and a failed write acknowledge are acted on when they arrive, for the
slot they belong to. A failed descriptor read or check is kept in its slot and acted on when
the slot becomes the oldest.

An error or an abort stops the walkers and the descriptor reads, and the channel drains
everything in flight. A quad that is already in the channel's quad register still leaves, and
so does every destination beat already built in the realignment register or the quad FIFO, as
a quad write or as a W beat with its data. The only exception is a W beat that no accepted AW
covers, which is dropped, since its AW is never issued. The channel tells the two apart by
counting the W beats it owes to accepted AWs, and zero-strobe beats count as sent like any
other. Zero-strobe W beats start once no built beat is left, so a presented W beat never
changes before WREADY. Read bursts
in flight are received and dropped, scratchpad reads in flight are received and dropped, and
an AW that was already accepted gets its remaining W beats with WSTRB of zero. Scratchpad
writes and write bursts in flight are completed and acknowledged.

When nothing is in flight the status sequence goes on from the oldest slot. Nothing is in
flight when the realignment register, the quad FIFO and the quad register are empty, no AR or
AW is presented, every scratchpad read has returned and every scratchpad write and write burst
of every slot has been acknowledged. This is the same condition under which a slot gets OK in
a run, so the channel never writes an error or abort status, and never reports itself stopped,
while a data word of the chain can still be performed. Each slot records
whether it has started (its first write presented) and whether all its writes had been
presented when the channel stopped, and the code of each status follows the rules of
``interface.rst`` from these two flags, its own error code and its place before or after the
slot whose error stopped the channel. A slot ahead of that slot has built every destination
beat, because beats are built in chain order, so it finishes its writes in the drain and keeps
an error that one of them returns. A slot that gets no status is freed without a write.

Bandwidth
---------

A read burst holds one of the 16 burst slots from AR to its last R beat, and its beats hold
staging entries from AR until the realigner has used them. With a round trip of L cycles from
AR to the first R beat and bursts of n beats, the read channel carries at most
``min(1, 16n / (L + n))`` beats per cycle, and one channel alone at most
``min(1, 128 / (L + n))``. For the 120-cycle memory model, rows of 128-byte access units
(n = 8) give at most 100% with both channels and with one. Raster rows of 16 bytes (n = 1)
give at most 13%. Because the next descriptor is read and checked while the current one is
moving, consecutive descriptors keep the read channel busy across descriptor boundaries.

The bandwidth case of ``make unit-dma`` moves four 2D descriptors per channel, both channels
at once, each 16 rows of 1 KiB at a 4 KiB pitch, from the 120-cycle memory model. The R
channel carries 8192 beats in 8700 cycles from the first AR, 94.2%. Three back-to-back
descriptors of one 65535-byte row take 15736 cycles to the scratchpad and 18310 cycles to
external memory (chain_max_to_spm and chain_max_to_ext of the same run).

The dma_accept case of ``make test-top`` moves the same kind of chains while all 16 harts
call the vector interpolation kernel (``doc/kernel.rst``) again and again. The harts meet at
the hardware barriers of tri_sync and wait for them in WFI. The R channel carries 8192 beats
in 8458 cycles from the first AR, 96.9 % against the 90 % target, and a quad leaves in 8216 of
the 8303 cycles in which one waits, 99.0 %. The worst scalar load or AMO of the run takes 22
cycles, and the kernel's 4,096 outputs match NumPy (``.ci/run`` on f2c3b1b).

The case dma_accept_spin of ``make test-top-long`` runs the same chains beside the spinning form of
the kernel, whose harts poll a scratchpad word at every barrier. There the R channel needs 9556
cycles, 85.7 %, and a quad leaves in 8216 of 9453 cycles, 86.9 % (worst scalar load or AMO 26
cycles). Fifteen harts polling one word keep its bank busy with scalar loads in nearly every
cycle, so that bank grants bulk only once in AGE_LIMIT + 1 cycles (``doc/interface.rst``,
Latency bound). A DMA word that waits for it holds its lane, the quads behind it hold the
staging buffer, and the read channel waits for staging space. The polled words of that program
lie in banks 0 to 3, in tile 0. The case has no target.

A beat holds its staging entry until its quad has left, so toward the scratchpad the read
channel runs no faster than the quads leave. The rest of this section was measured with the
spinning kernel, before the cause above was found. On the slower kernel of the in-order
queue the R channel carried 8192 beats in 9751 cycles, 84.0 %, and a quad
presented by tri_dma was taken in 85.4 % of the cycles (8216 quads in 9619 cycles). With one
DMA lane register per lane position it was 9913 cycles, 82.6 %, and before the words of a quad
left on their own lanes 10131 cycles, 80.9 %. The bandwidth case of ``make unit-dma`` rose
from 94.2 % to 96.6 % (8192 beats in 8478 cycles). A probe bound to the tile crossbars in a
copy of the testbench (not committed) showed the cause of the rest. In tiles 1 to 3 the head
of a system node lane buffer waited in about 4 % of its cycles, mostly for other bulk heads.
In tile 0 it waited in 3,089 of 21,785 cycles, 2,385 of them behind scalar requests, and the
lane buffer was full in 1,344 cycles, so the credits ran out and both channels held their
read requests for staging space in over 95 % of the cycles in which they had one. The
earlier analysis below was made on the tree before the lane change. Counters added
to a copy of the RTL (not committed) showed why: the harts' vector traffic keeps the banks
busy, the lane credits come back later, quads leave in only about 86 % of cycles, and the
staging buffers stay nearly full, so the read requests wait for staging space. All 16 read
slots were in use in only 3 % of the cycles. In that copy, a quad offer that alternates between
the channels while both wait reached 85.6 %, and one that offers the quad the lanes will grant
raised ``make unit-dma`` to 98.1 % but left dma_accept at 82.6 %. Neither is in this tree. The
limit was how fast the banks take the system node's lane requests, and the scalar requests
that held tile 0 were most likely the polls of the barriers.

Scalar grants at tile 0
~~~~~~~~~~~~~~~~~~~~~~~

The dma_accept case of ``make test-top`` and the dma_accept_spin case of ``make test-top-long`` print a census of the scalar
requests granted at the eight banks of tile 0 (``+grant_census``). It covers the bandwidth
window, from the first DMA AR to the last DMA R beat, and names each word after the data
symbol below it in ``riscv64-unknown-elf-nm -n`` of the program. The figures below come from
dma_accept_spin, whose harts meet by an ``amoadd`` on a scratchpad word followed by a loop of
loads of that word (``arrivals`` in ``kernel_spin.S``, ``call_arrivals`` and ``decision`` in
``dma_vkernel_spin.S``). The same census was taken first with dma_accept on the tree before
its programs moved to the barriers of tri_sync, with the same figures. Because ``.data``
starts at the window base, these five words sit in banks 0 to 4 of tile 0.

In the 10,161 cycles of the window the banks of tile 0 granted 3,430 scalar requests.

.. list-table:: Scalar grants per bank of tile 0 (dma_accept_spin, ``make test-top-long``)
   :header-rows: 1

   * - Bank
     - Scalar grants
     - Cycles with a scalar grant
   * - 0
     - 1,844
     - 18.1 %
   * - 1
     - 212
     - 2.1 %
   * - 2
     - 192
     - 1.9 %
   * - 3
     - 579
     - 5.7 %
   * - 4
     - 195
     - 1.9 %
   * - 5, 6, 7
     - 136 each
     - 1.3 % each

.. list-table:: Busiest words of tile 0 (dma_accept_spin, ``make test-top-long``)
   :header-rows: 1

   * - Word
     - Symbol
     - Grants
     - Loads / AMOs / stores
     - Harts
   * - 0x1000_0000
     - arrivals
     - 1,707
     - 1,674 / 32 / 1
     - all 16
   * - 0x1000_000C
     - call_arrivals
     - 442
     - 426 / 16 / 0
     - all 16
   * - 0x1000_0004
     - arrivals+0x4
     - 76
     - 59 / 16 / 1
     - 0 to 7
   * - 0x1000_0010
     - decision
     - 59
     - 58 / 0 / 1
     - all 16
   * - 0x1000_0008
     - arrivals+0x8
     - 55
     - 38 / 16 / 1
     - 0 and 8 to 15

The barrier and decision words took 2,339 of the 3,430 grants, 68.2 %. Bank 0, which holds
the first arrival count, had a scalar grant in 18.1 % of the cycles, and 1,455 of its 1,844
grants came from harts 8 to 15 in tiles 2 and 3. The rest went to the kernel's input rows
at 0x1004_0000 to 0x1004_4FFF (1,056 grants, the row stores and the edge-word loads of the
horizontal pass, no word above 3), to the time stamps (32) and to the mailbox (3).

With the barriers of tri_sync (dma_accept) the window is 8,342 cycles long and the banks of
tile 0 grant 1,025 scalar requests. Every bank has a scalar grant in at most 1.7 % of the
cycles. The only word left of the synchronization is ``decision``, read once per call by each
hart, with 17 grants (1.7 % of the 1,025). The rest are the kernel's input rows.

Credit loop
~~~~~~~~~~~

A lane credit taken by a word in cycle t can be taken again in cycle t + 7 at the earliest.

.. list-table:: Credit loop of one bank (word granted in cycle t)
   :header-rows: 1

   * - Cycle
     - Step
   * - t
     - Credit counter of ``tri_sysnode_host`` decremented, word into the lane output register
   * - t+1
     - Lane output register of the system node
   * - t+2
     - First lane register of tri_net
   * - t+3
     - Second lane register of tri_net, word written into the tile's lane buffer
   * - t+4
     - Word at the head of the lane buffer, granted by the bank arbiter and popped
   * - t+5
     - Registered credit pulse of the tile (``m_quad_credit``)
   * - t+6
     - Credit register of tri_net (``s_sys_credit``), counter incremented at the end of the cycle
   * - t+7
     - Credit usable again

A bank takes one system node word per cycle only with seven credits, so ``TRI_QUAD_LANE_DEPTH``
must be at least 7 for the lanes to run at one word per cycle per bank. With the default of 4 a
single bank takes at most four words in seven cycles. A stream of quads visits each bank once in
eight quads, so the default depth covers a stream that the banks serve at once, and the deeper
buffer matters when a bank delays the system node lane. The counters in ``tri_sysnode_host``
take their width and reset value from ``TRI_QUAD_LANE_DEPTH``.

Synthesis
---------

``make synth BLOCK=tri_dma FLOW_CORES=2`` gives 68,742 standard cells and eight
``fakeregfile_64x64`` macros, with 1114.9 ps of setup slack at WC and 21.2 ps of hold slack.
The block misses its target of 40,000 cells, so it cannot yet be laid out whole. The quad FIFOs
of the two channels added about 6,600 cells to the 62,167 cells and 1164.4 ps of the run before
them, in which 7,252 of the cells were flops (descriptor slots, walkers, the response word
buffers and the quad registers) and 6,701 were buffers. The same run before descriptor
prefetch, with the staging macros and the response word buffers, gave 52,383 cells and
1319.9 ps.

Verification
------------

The bound checkers in ``dv/checkers/tri_dma_checker.sv`` check bursts that stay inside 256
bytes and hold 1 to 16 beats, at most 16 read and 8 write bursts in flight, one AR and one B
per cycle, W beats against the accepted AW lengths and WLAST, the lane and source of every
quad word, one response per lane request, that beats only enter reserved staging entries,
that a channel owes no W beat once it leaves a transfer, that a read response lands only in a
group with a read in flight and never over a waiting word, that the descriptor slots stay a
ring of three, that the realignment register and quad FIFO hold at most three beats and hand
on every built beat once and in order, that a stopped channel writes no status and does not
stop before its quad register and FIFO are empty and every write is acknowledged, and that a
slot gets OK in a run only with all its writes acknowledged. Bound to ``tri_sysnode_host``,
they check that no bank's lane credits are overdrawn or taken by the host and the DMA in one
cycle, and that every DMA word taken into a lane register leaves exactly once, unchanged, on
its own tile's lane, and in the order taken for its lane position, which is the order per
bank. The dma_stage proof of ``make formal`` covers the FIFO bound. The
AXI handshake rules of the master port are checked by the tri_axi checker. The simulation
models of the register-file macros in ``rtl/sim`` drive X on a read of an entry that was never
written or that is written in the same cycle. The unit testbench and the top-level tests are
written from ``interface.rst`` and are described with the DMA verification.
