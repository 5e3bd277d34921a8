tri_axi
=======

tri_axi holds the cluster's two AXI4 ports. The master (``tri_axi_master``) is 128 bits wide
with a 4-bit ID and carries instruction-cache refills and DMA bursts. The slave (``tri_axi_slave``) is 64 bits
wide and turns host bursts into 32-bit word requests toward the system node. The two halves
share nothing but the clock and reset.

.. list-table:: Files
   :header-rows: 1

   * - Module
     - Contents
   * - tri_axi
     - Top, instantiates the master and the slave
   * - tri_axi_master
     - Refill intake, AR arbitration, R routing
   * - tri_axi_slave
     - Address and data queues, word request arbitration, output slices
   * - tri_axi_slave_read, tri_axi_slave_write
     - Burst engines of the two directions
   * - tri_axi_beat
     - Byte lanes, decode and next address of one beat
   * - tri_axi_fifo, tri_axi_skid, tri_axi_rr_arbiter
     - Flop FIFO, register slice with skid entry, round-robin arbiter

The ports are listed in ``units.rst`` (``s_refill_*`` and the host word stream) and in
``interface.rst`` (both AXI ports).

Master
------

Each tile cache has one holding register. A refill request is accepted when the register is
empty and the tile has fewer than two refills in flight, counted from acceptance to the last R
beat. Both conditions come from flops, so ``s_refill_req_ready`` does not depend on the
arbiter or on ``m_axi_arready``.

A round-robin arbiter over nine ID slots picks one request per cycle and loads a register
slice that drives AR. The ID is the slot number. Slots 0 to 3 are the tiles' holding registers.
Slots 4 and 6 are the read requests of DMA channels 0 and 1, which present their burst address
and length directly. Slots 5 and 7 are the DMA write IDs and never request AR. Slot 8 is the
debug module's system bus read. Refills, DMA reads and system bus reads therefore share AR
round-robin, one AR per cycle.

.. list-table:: Refill read attributes
   :header-rows: 1

   * - Field
     - Value
   * - ARID
     - Tile number
   * - ARADDR
     - Line address from the cache (32-byte aligned)
   * - ARLEN, ARSIZE, ARBURST
     - 1 (two beats), 4 (16 bytes), INCR
   * - ARLOCK, ARCACHE, ARPROT
     - 0, 0b0010, 0b100 (instruction, secure, unprivileged)

RREADY is high in every cycle outside reset, because each cache has reserved space for its
line and each DMA channel has reserved staging entries for its bursts. An R beat is registered
once and then presented to the tile whose number equals RID, with beat 0 carrying bytes 0 to
15, or to DMA channel c for RID 4+2c. RRESP of SLVERR or DECERR sets ``s_refill_rsp_err`` on that
beat, and the cache then treats the line as faulted. A beat whose RID names no tile is dropped.
AXI keeps the beats of one ID in order, so each tile sees its refills in request order.

Write channel
~~~~~~~~~~~~~

The DMA and the debug module's system bus port write. tri_dma presents one AW at a time with
its channel, address and length,
and one W beat at a time in AW order, and the master passes each through a register slice, so
every AW and W output comes from a flop. AWID is 5+2c. AWSIZE is 4 (16 bytes), AWBURST INCR,
AWLOCK 0, AWCACHE 0b0010 and AWPROT 0b000, and DMA reads use the same attributes. BREADY is high
outside reset. A B response is registered once and presented to DMA channel c for BID 5+2c,
and a B with any other ID is dropped.

A system bus write is a single beat with ID 8, its size and its strobes. It is taken with its
data in one handshake into a holding register. Its AW goes ahead of a waiting DMA AW, which
costs the DMA one AW cycle per system bus write. AXI4 has no WID, so its beat enters the W slice
only after the last beat of every DMA burst whose AW went before it, and DMA beats wait while it
is due. System bus reads and writes use AxCACHE 0b0010 and AxPROT 0b001, and R and B with ID 8
go back to the debug module. The module keeps one access outstanding, so neither response path
needs buffering.

Slave
-----

The slave accepts AR, AW and W into three flop FIFOs of four entries each. Their ready outputs
come from flops, and a W beat may be accepted before its AW. A read engine and a write engine
each walk one burst at a time, one word request per cycle, while the queues keep accepting
later addresses. Word requests of the two engines meet in a round-robin arbiter and leave
through a register slice, so every ``m_host_req_*`` output comes from a flop. The word
responses are registered once before use.

Bursts
~~~~~~

The engines follow the AXI address rules for INCR, WRAP and FIXED bursts, sizes of 1 to 8
bytes and unaligned start addresses. A beat covers two words of the 64-bit data bus, and a word
is requested only if the beat has at least one active byte in it. A read requests the word
with the beat's active lanes as byte enables. A write uses WSTRB masked by the beat's active
lanes, so a strobe outside the addressed bytes is ignored. A write word with fewer than four
enables travels as a sub-word write. A 64-bit beat to the register block is two word requests,
like any other beat.

Address bits [31:20] are not decoded. AxSIZE above 3 is illegal on a 64-bit port and is taken
as 3. AxCACHE and AxPROT do not change an access. An exclusive access (AxLOCK set) is performed
as a normal access and is answered OKAY, never EXOKAY.

Tags and buffers
~~~~~~~~~~~~~~~~

Every word request carries a tag whose response space is reserved before the request is
issued, so responses can arrive in any order and are never refused.

.. list-table:: Host word tags
   :header-rows: 1

   * - Tag
     - Owner
     - Reserved space
   * - 0 to 15
     - Read engine, ``{0, slot[2:0], word}``
     - One of eight beat slots, each holding 64 bits of data and two pending bits
   * - 16 to 31
     - Write engine, ``{1, index[3:0]}``
     - One of sixteen write tags, allocated in order, each naming its burst

A read beat takes the next beat slot together with its first word request. Slots are
allocated and drained in order, so R beats leave in the order the bursts were accepted, for
every ID. A word that is not requested reads as zero. A write burst takes one of four entries
in the write response table when the engine starts it. The entry counts the burst's word
writes that are not yet acknowledged, and B is sent when the whole burst has been issued and
the count is zero. B responses also leave in acceptance order. AXI only asks for order within
one ID, and we keep one order for all IDs because it costs no reordering logic.

Decode and responses
~~~~~~~~~~~~~~~~~~~~

Each beat is decoded on its own 8-byte container.

.. list-table::
   :header-rows: 1

   * - Offset (address bits [19:0])
     - Beat goes to
     - Response
   * - 0x0_0000 to 0x7_FFFF
     - Scratchpad, through the host stream
     - OKAY, or SLVERR if a word response has err set
   * - 0x8_0000 to 0x8_2FFF
     - Register blocks, through the host stream
     - OKAY, or SLVERR if a word response has err set
   * - 0x8_3000 to 0x8_3FFF
     - Debug module (DMI registers)
     - OKAY
   * - 0x8_4000 to 0xF_FFFF
     - No request
     - DECERR for the whole beat

A read beat answers DECERR, SLVERR or OKAY on its own. A write burst answers DECERR if any of
its beats was DECERR, otherwise SLVERR if any word response had err set, otherwise OKAY. A legal
burst cannot cross 0x8_4000 because the boundary is 4 KiB aligned. A burst that crosses it
anyway gets DECERR on the beats above the boundary and normal handling below it.

Reset
-----

Every READY and VALID output of tri_axi, including ``s_refill_req_ready``,
``s_refill_rsp_valid`` and ``m_host_req_valid``, is gated with ``rst_n``. It is therefore low in
every cycle in which ``rst_n`` is low, also before the first clock edge of a reset. Queues,
engines, buffers, tags and in-flight counts are reset, so a transfer in flight at either port
is abandoned. The system node must drop word responses owed to the slave, and the devices on
both AXI ports must be reset with the cluster. In the first cycle with ``rst_n`` high the queues
are empty, so AWREADY, WREADY, ARREADY and every ``s_refill_req_ready`` are high.

In the cluster ``rst_n`` is the internal reset, which changes only at clock edges. The port
gate at the cluster boundary (``tri_port_gate``) ANDs every READY and VALID of both ports,
inputs and outputs alike, with the port reset, so the ports close as soon as the cluster's
rst_n falls and tri_axi takes no transfer that the pins did not show. An input VALID of the
slave can therefore fall before its READY in the cycle or two before this unit's reset, and
the checker accepts that only when the reset follows within two edges.

Checker
-------

``dv/checkers/tri_axi_checker.sv`` is bound to tri_axi. It checks on both AXI ports that a
VALID stays high until READY and its payload is stable meanwhile, that RLAST comes on the last
beat of the oldest read of that RID, that every RID and BID belongs to an outstanding
transaction, that WLAST matches AWLEN (also when W runs ahead of AW), and that a B comes only
after its AW and last W beat. It also checks the reset rule above, the limit of two refills per
tile, that only the DMA write IDs appear on AW, that no B comes before its AW and last W beat, that a host tag is never reissued while
outstanding, and that host requests stay below offset 0x8_4000. Inside the slave it checks that
every word response finds its read word pending, or its write burst with an unacknowledged
word.

Verification
------------

The unit testbench (``make unit-axi``) drives the slave with a host AXI master model and
answers the host stream with a word memory that applies random latency, answers out of order,
backpressures and injects errors on a fixed set of words. A refill model stands in for the
four tile caches, and an AXI memory model on the master port answers with random latency,
interleaves R beats across IDs and injects SLVERR and DECERR. Expected read data and write
responses come from a byte-level shadow memory and an independent implementation of the AXI
burst address rules in the testbench. The testbench also counts the word requests each burst
must produce and compares the word memory with the shadow after every phase. Writes in flight
at a reset leave their bytes unchecked until they are written again.

.. list-table:: Test phases (seed 1)
   :header-rows: 1

   * - Phase
     - Contents
   * - first_cycle_after_reset
     - AR, AW, W and four refill requests in the first cycle after reset
   * - incr_aligned
     - INCR bursts of 64-bit beats, refills alongside
   * - narrow_unaligned
     - Sizes 1 to 8 bytes with unaligned start addresses and partial strobes
   * - wrap
     - WRAP bursts of 2, 4, 8 and 16 beats at every size, starting inside the window
   * - fixed
     - FIXED bursts at every size and alignment
   * - long_incr
     - INCR bursts of 65 to 255 beats
   * - register_block
     - Bursts of every type to 0x8_0000 to 0x8_2FFF
   * - decerr
     - Bursts to the reserved range and bursts crossing 0x8_3000
   * - slverr
     - Every shape with word errors injected
   * - exclusive_okay
     - Exclusive reads and writes, expected OKAY
   * - many_in_flight
     - Twelve transactions in flight, no backpressure, refills from all tiles
   * - backpressure
     - Heavy backpressure and gaps on every channel, errors injected
   * - refills_with_errors
     - 600 refills with SLVERR and DECERR beats and interleaved R beats
   * - reset_mid_traffic, reset_mid_traffic_again
     - Reset of 5 and 1 cycles under traffic on both ports, then traffic again

All 15 phases pass with seed 1 and with seeds 2 to 9. The closing line is
``axi: N passed, M failed``. A failing checker assertion stops the run with an error.

Limitations
-----------

- The slave issues at most one word request per cycle, shared by reads and writes, so a full
  64-bit beat takes two cycles.
- All read bursts, and all write bursts, complete in acceptance order whatever their IDs, so a
  slow burst delays later bursts of other IDs.
- At most eight read beats and sixteen write words are outstanding on the host stream.
