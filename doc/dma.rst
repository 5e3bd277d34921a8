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
     - Register block, interrupts, lane arbitration, write burst order, shared burst limits
   * - tri_dma_chan
     - One channel: sequencer, descriptor check, source and destination walkers
   * - tri_dma_stage
     - Staging buffer and realigner of one channel
   * - tri_dma_rsp
     - Per-bank response FIFOs of one channel, reassembling quads in issue order
   * - tri_dma_walk
     - Row and beat walker, three per channel (source, destination, AW)
   * - tri_dma_buffer
     - Flop register file of the staging buffer, split into even and odd halves so that two
       consecutive entries are read with one multiplexer per half

Channel operation
-----------------

A channel is started by a write of START to its CTRL register. It then repeats four phases
for every descriptor of the chain:

#. Fetch. The channel reads words 0 to 6 of the descriptor as two quad reads and waits for
   all seven words.
#. Check. The descriptor is checked (``interface.rst`` lists the cases). The range check of
   the scratchpad side computes the start of the last row with a shift-and-add multiplier,
   one bit of the row count per cycle, so it takes about 20 cycles.
#. Transfer. The source walker issues reads and the destination walker issues writes, row by
   row, until every write of the descriptor is acknowledged.
#. Status. The channel writes the status word of the descriptor and waits for its
   acknowledge. It then raises its interrupt bits and follows the next pointer, or stops.

Both directions move the same way. Every row is cut into 16-byte aligned beats on each side,
starting with the beat that holds the row's first byte. The source walker produces source
beats in order. The staging buffer holds them, and the realigner combines two consecutive
source beats into each destination beat with a byte rotation of ``(src - dst) mod 16``.
Destination bytes outside the row are masked off with their byte enables or write strobes.
Row start addresses are kept in accumulators that add the stride once per row, so no
multiplier is on the transfer path.

External to scratchpad
~~~~~~~~~~~~~~~~~~~~~~

The source walker issues AXI read bursts. A burst is INCR with 16-byte beats, stays inside one
row and never crosses a 256-byte boundary, so it has at most 16 beats and never crosses
4 KiB. Before a burst is requested the channel reserves one staging entry per beat, so R beats
are always accepted. Each channel has 128 staging entries (2 KiB), so the two channels
together can keep all 16 read bursts in flight at 16 beats each.

The destination walker turns each destination beat into one quad write. The four words of an
aligned quad lie on four banks of one tile, which are the four quad lanes of that tile, so a
quad leaves in one cycle. Words with no enabled byte are not sent, and a word with one to three
enabled bytes is a sub-word write. The channel counts the word writes it has issued and the
acknowledges it has received. The status write waits until the two counts are equal.

Scratchpad to external
~~~~~~~~~~~~~~~~~~~~~~

The source walker issues quad reads, one per cycle, requesting only the words that hold bytes
of the row. Every response lands in a per-bank FIFO of the channel. A bank returns the
responses of one source in issue order, so the oldest quad in flight always finds its words at
the heads of its banks' FIFOs, and no tag is needed. A channel keeps at most four reads in
flight per bank, which bounds each FIFO at four entries and still allows 32 quads in flight
when consecutive quads rotate through the eight bank groups. The reassembled quads enter the
staging buffer.

A third walker issues the AW requests of the destination rows with the same burst rule as the
read side. AW may be issued before the burst's data is in the staging buffer. The W channel
carries the beats of the bursts in AW order. A channel's W beats come from its realigner, and
WSTRB marks exactly the destination bytes of the row.

Shared resources
----------------

- AR. The two channels take turns round-robin, and one of them presents a read burst to the
  AXI master until it is accepted. The master arbitrates its AR channel round-robin among the
  four tile refill slots and the two DMA read slots, one AR per cycle. At most 16 DMA read bursts are in flight, counted from AR acceptance to the last
  R beat, across both channels.
- AW and W. The two channels' AW requests meet in a round-robin arbiter in tri_dma, which
  keeps a presented AW until it is accepted. A
  write-order FIFO of eight entries records the channel and length of every accepted AW, and
  the W sequencer takes beats from the channel at its head and drives WLAST. At most eight
  write bursts are in flight, counted from AW acceptance to B.
- Quad lanes. The channels' quad requests meet in a round-robin arbiter, one quad per cycle.
  The host port and the DMA share the 16 lanes and the credits of every bank (four lane
  entries per bank). A host word leaves whenever its bank has a credit. A DMA quad leaves in
  the same cycle when every bank it needs has a credit and the host does not use any of its
  lanes in that cycle. The host therefore has priority on a shared lane, and it can hold a
  lane for at most two requests per bank round trip because of its pending limit, so the DMA
  is never starved.

Errors and abort
----------------

An error stops the walkers from issuing, and the channel drains everything in flight in the
same way as an abort. A quad that is already in the channel's lane register still leaves,
and so does a destination beat already built in the staging output register, as a quad write
or as a W beat with its data. The only exception is a W beat that no accepted AW covers, which
is dropped, since its AW is never issued. The channel tells the two apart by counting the W
beats it owes to accepted AWs, and zero-strobe beats count as sent like any other.
Zero-strobe W beats start after that beat, so a presented W beat never changes before WREADY.
Read bursts in flight are received and dropped, scratchpad reads in flight are received and
dropped, and an AW that was already accepted gets its remaining W beats with WSTRB of zero.
Scratchpad writes and write bursts in flight are completed and acknowledged. When nothing of
the descriptor is in flight the channel writes the code into the status word and stops.

An R beat with SLVERR or DECERR and a scratchpad response with ``err`` are acted on when the
realigner reaches them, in transfer order, so no destination beat is built from a failed
source beat or from one after it. A B with SLVERR or DECERR is acted on when it arrives.

Bandwidth
---------

A read burst holds one of the 16 burst slots and its beats hold staging entries from AR until
the data leaves the staging buffer. With a round trip of L cycles from AR to the first R beat
and bursts of n beats, the read channel carries at most ``min(1, 16n / (L + n))`` beats per
cycle, and one channel alone at most ``min(1, 128 / (L + n))``. For the 120-cycle memory
model, rows of 128-byte access units (n = 8) give at most 100% with both channels and with one.
Raster rows of 16 bytes (n = 1) give at most 13%.

Every beat of a burst holds its staging entry for the whole round trip, which is the memory
latency plus a few cycles in the master's AR slice, its R register and the realigner. The
acceptance workload (rows of 1 KiB, bursts of 16 beats) therefore needs more than 64 entries
per channel to keep the read channel 90% busy with both channels.

Verification
------------

The bound checkers in ``dv/checkers/tri_dma_checker.sv`` check bursts that stay inside 256
bytes and hold 1 to 16 beats, at most 16 read and 8 write bursts in flight, one AR and one B
per cycle, W beats against the accepted AW lengths and WLAST, the lane and source of every
quad word, one response per lane request, that beats only enter reserved staging entries,
that a channel owes no W beat once it leaves a transfer, and, bound to ``tri_sysnode_host``,
that no bank's lane credits are overdrawn or taken by the host and the DMA in one cycle. The AXI handshake rules of the master port are checked by the
tri_axi checker. The unit testbench and the top-level tests are written from
``interface.rst`` and are described with the DMA verification.
