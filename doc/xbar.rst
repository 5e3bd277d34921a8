Tile crossbar and network
=========================

Every scratchpad and register access of a hart passes through the crossbar of its tile. The
address is mapped in the core's decode stage by the tile's mapper for that core
(``tri_xbar_core_map`` around ``tri_addr_map``), and the crossbar hands the registered
request to a local bank, to the network (``tri_net``) for a bank in another tile, or to the
register link toward the system node. The network joins the four crossbars and the system node with point-to-point links of
fixed depth. Both follow the word request and response formats of ``units.rst``.

Address mapper
--------------

``tri_addr_map`` is combinational and has no parameters. The same module sits in every
crossbar and in the system node.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - word_offset
     - in
     - 18
     - Window offset bits [19:2]
   * - region_cfg
     - in
     - 4 x ``TRI_REGION_W``
     - The four 2D regions, straight from the tri_ctrl flops
   * - is_spm, is_reg, is_reserved
     - out
     - 1 each
     - Scratchpad (offset below 0x8_0000), register block (0x8_0000 to 0x8_FFFF), anything else
   * - bank, row
     - out
     - 5, 12
     - Scratchpad bank and row
   * - index
     - out
     - 17
     - Request index field: ``{row, bank}`` for the scratchpad, offset bits [15:2] otherwise
   * - region_match, region_index
     - out
     - 1, 2
     - A region matched, and which one

Outside the regions the bank is ``w[4:0]`` and the row ``w[16:5]``. A region matches when it
is enabled, its k lies in 4 to 14, and ``base <= offset[18:7] < limit``. The lowest matching
region wins and the bank becomes ``w[4:0] ^ w[k+2:k-2]``, selected by a case on k so that no
shifter sits in the path. The row never changes. Note that limit is a 12-bit exclusive bound,
so the last 128-byte block of the scratchpad (offset 0x7_FF80) is never inside a region.

Decode-stage mapping
~~~~~~~~~~~~~~~~~~~~

The tile places one ``tri_xbar_core_map`` on each core's ``m_map_addr``, the output of the
core's address adder in decode. It checks the window, maps the offset with ``tri_addr_map``
and returns the destination (``TRI_DEST_BANK`` for a bank of this tile, ``TRI_DEST_REMOTE``,
``TRI_DEST_REG`` or ``TRI_DEST_FAULT``) and the 17-bit request index in the same cycle. The
core registers both with the request when the instruction leaves decode, so in execute the
crossbar sees only flops. The mapper reads ``region_cfg`` of the cycle the instruction leaves
decode. A request that is flushed in decode is dropped with its mapping.

Tile crossbar
-------------

Source buffers
~~~~~~~~~~~~~~

The crossbar keeps a pending buffer of two entries for each of the 16 harts. A local hart
fills its buffer from its core's request registers. A remote hart fills it from the scalar
requests of its tile's incoming link (lanes whose ``src`` is that hart), which leave the
network's ingress register. Two entries are enough because a hart never has more than two
requests outstanding, so the buffer and the arriving request together hold at most two
requests. The buffer presents them as two positions, the oldest first: position 0 is entry 0
or else the arriving request, and position 1 is entry 1 or else the arriving request. A
request can therefore be served in the cycle it arrives and is stored only if it is not.
``s_core_req_ready`` is ``rst_n`` and the second entry being empty, both from flops.

Each position carries its destination kind and, for a bank of this tile, a one-hot bank
select, both decoded from registered fields. A bank sees position 0 of a hart when it selects
that bank, and otherwise position 1. Requests from one source to one bank therefore leave in
order, while requests to different banks pass each other. The remote, register and error
routes take position 0 before position 1 in the same way.

Destinations
~~~~~~~~~~~~

- Local bank: the bank arbiter below.
- Remote bank: the oldest eligible remote request of the core goes to ``m_net_req`` in the
  same cycle. The network never refuses a scalar request outside reset, so it is never
  buffered in practice.
- Register block: one request per cycle on ``m_reg_req``, round-robin over the four cores.
  While the link refuses, the offered request is held unchanged.
- Reserved offsets and addresses outside the window: the core traps these, but one that
  reaches the crossbar is answered in the next cycle with ``err`` set.

Bank arbiter
~~~~~~~~~~~~

Each bank has its own arbiter (``tri_xbar_bank_arb``). It grants only when the bank's
``s_req_ready`` is high. The candidates are:

- scalar: the 16 harts, each with at most one eligible request for this bank;
- bulk: the heads of the three incoming link buffers, the system node lane buffer of this
  bank and the heads of the four local vector load-store queues.

Scalar requests rank above bulk. Among scalar requests the arbiter serves harts round-robin.
When the granted hart has a second request for the same bank already waiting behind the
first, the arbiter keeps the turn for one more grant, so both are served before the pointer
moves on. A scalar request thus waits for at most one turn of every other hart, and a turn
never costs more than two port cycles because of the core's limits.

Bulk requests are served when no scalar request is pending. The bank's age counter counts
cycles in which bulk was pending and not granted. When it reaches AGE_LIMIT the next grant
goes to bulk even with scalar requests waiting, and the counter restarts.

Bulk candidates form two tiers. The system node lane (DMA and host words) ranks above the
vector units and the link bulk heads, which are served round-robin among themselves. A
second counter per bank, the bulk age, counts the bulk grants that the system node lane takes
while a lower head is pending. When it reaches BULK_AGE_LIMIT the next bulk grant goes to
the lower tier, and the counter restarts with every grant to the lower tier. Both counters
only choose which bulk head is granted, so the scalar bound below does not change.

BULK_AGE_LIMIT is 2 (``TRI_BULK_AGE_LIMIT``). The system node needs up to about one bank
cycle in three, with one DMA channel writing the scratchpad, the other reading it and host
words on top. With both tiers saturated the system node lane keeps two bulk grants in three,
twice that share, and the seven lower heads share the third. A lower head is therefore
granted within 7 x 3 = 21 bulk grants, and since a bulk grant comes at least once in every
AGE_LIMIT + 1 cycles in which the bank is ready, it waits at most

``7 x (BULK_AGE_LIMIT + 1) x (AGE_LIMIT + 1) - 1 = 860``

ready cycles. The system node lane waits for at most one lower grant and so at most
2 x (AGE_LIMIT + 1) - 1 = 81 ready cycles. Without scalar traffic every ready cycle grants
bulk, and the lower bound is 20 ready cycles.

The arbiter state is registered: the round-robin pointers are held as thermometer masks, the
turn completion as a one-hot hart, and the two ages as counters. The round-robin picks are
lowest-set-bit selects built from log-depth prefix ORs, and the grants are one-hot. The bank
request is an AND-OR of the sixteen harts' chosen positions and the eight bulk heads under
the one-hot grant. The bank field is this bank's number and a scalar request's source is
encoded from the grant, so neither passes through the multiplexer. The path from a source
register to the bank port is therefore: bank select, round-robin, one-hot multiplexer. The
figures of ``make synth`` are in ``implementation.rst``.

Bulk ingress and credits
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Buffer
     - Entries
     - Filled from
     - Credit
   * - Hart pending buffer (16)
     - 2
     - Core port or scalar link lanes
     - None, sized by the core limit
   * - Link bulk ingress (3)
     - ``TRI_LINK_BULK_DEPTH`` (8)
     - Bulk lanes of one link, up to 4 per cycle
     - ``m_net_credit`` pulse per freed entry
   * - System node lane buffer (8)
     - ``TRI_QUAD_LANE_DEPTH`` (8)
     - Quad lane ``bank[1:0]``, selected by ``bank[2]``
     - ``m_quad_credit`` pulse per freed entry

Credit pulses are registered, so they appear in the cycle after the entry leaves.

System node lanes
~~~~~~~~~~~~~~~~~

Each lane of a tile's quad carries words for two banks of the tile, and ``bank[2]`` of the
word picks the lane buffer. A lane buffer is a FIFO of its own, so words of one quad that
arrive in different cycles, or one by one per bank, go to their buffers independently and no
buffer waits for the others. The host port and both DMA channels share the lane of a bank,
and the lane registers in ``tri_net`` keep their order, so requests of one source to one bank
reach the bank in issue order.

The system node holds one credit per entry of each lane buffer. A credit spent in cycle 0 can
be spent again in cycle 7:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Place
   * - 0
     - Credit counter in ``tri_sysnode_host`` is not zero, the word is issued
   * - 1
     - Lane output register of the system node
   * - 2
     - First lane register in ``tri_net``
   * - 3
     - Second lane register in ``tri_net``, the word is written into the lane buffer
   * - 4
     - Head of the lane buffer, granted by the bank arbiter
   * - 5
     - ``m_quad_credit`` register in the crossbar
   * - 6
     - Credit register in ``tri_net``, added to the credit counter
   * - 7
     - The counter holds the credit again

One word per cycle to a bank therefore needs 7 credits. The queue needs a power of two, so
``TRI_QUAD_LANE_DEPTH`` is 8, and the credit counter of each bank in the system node holds 4
bits.

Vector load-store ports
~~~~~~~~~~~~~~~~~~~~~~~

Each local vector load-store unit has a bulk request port (``s_vlsu_req_*``) into a queue of
two entries, so ready comes from the registered count and a unit can issue one request per
cycle while its head is granted. The request arrives mapped, with its destination from the
unit's own mapper. A head for a bank of this tile is a bulk candidate of that bank, and a head
for another tile leaves on ``m_net_req`` lane 4 + c. A unit sends no register or faulting
access, which the checker asserts. Responses reach the units on ``s_vlsu_rsp_valid``, one bit
per unit for each of the 8 local bank responses and 16 network response lanes, whose
payloads are shared on ``s_vlsu_rsp``. A bank response for a vector unit of this tile stays in
the tile. The tile connects these ports to the cores' tri_vlsu units and ties them off in the
build without vector units.

Responses
~~~~~~~~~

A bank response whose ``src`` is a hart of this tile goes straight to that hart's slot lane
(``tag[0]``) in the cycle the bank answers. One whose ``src`` is a vector unit of this tile
(16 + 4 x tile + c) raises that unit's bit of ``s_vlsu_rsp_valid`` in the same cycle. Any
other response leaves on ``m_net_rsp`` of that bank, which the checker asserts. Responses
from the 16 incoming response lanes and from ``s_reg_rsp`` go to slot lanes the same way
(``tri_xbar_rsp_steer``). A hart can receive both lanes in one cycle, and a lane never
receives two responses in one cycle because each slot has one request outstanding.

Network
-------

.. list-table::
   :header-rows: 1

   * - Path
     - Registers
     - Notes
   * - Request link, tile to tile (12)
     - 2 (source, ingress)
     - 4 lanes, scalar first, bulk fills the rest
   * - Response link, tile to tile (12)
     - 1 (egress buffer)
     - 4 lanes, scalar responses leave first
   * - Quad lanes, system node to tile (16)
     - 2
     - One lane per bank of a quad
   * - Responses to the system node (32)
     - 1
     - One lane per bank
   * - Register link, tile to system node (4)
     - 2 request, 1 response
     - Ready toward the tile from flops

Request link
~~~~~~~~~~~~

``tri_net_req_link`` takes the eight request ports of its source tile that name its
destination. Scalar requests take lanes in core order. Since a tile has four cores and a link
four lanes, a scalar request always finds a lane, so the scalar ports are ready whenever the
network is out of reset. Bulk requests then fill the free lanes in round-robin order, each
using one credit, and a bulk port is ready in the cycle its request gets a lane.

A link holds two credit counters for bulk, both starting at 8. The ingress counter tracks the
destination's bulk ingress buffer and is refilled by the destination tile's ``m_net_credit``.
The egress counter reserves an entry in the bulk egress buffer of the reverse response link
and is refilled when a bulk response leaves that buffer. A bulk request needs both, so the
response of every accepted request has its egress entry before the request is sent and no
bank ever stalls on a response.

The link age counter counts cycles in which bulk had credits but found no lane, and it stops
at AGE_LIMIT. A bulk grant on the link, or a cycle without a bulk request for it, clears the
counter. The link also records the order in which its bulk ports started waiting. A port
starts waiting in the first cycle its request is refused, and it keeps presenting the same
request until it gets a lane. Ports that start waiting in the same cycle are ranked in
round-robin order from the pointer of that cycle. While the counter stands at AGE_LIMIT, the
bulk pick starts from the port that has waited longest instead of from the pointer, so the
aged request takes the first lane that scalar traffic leaves free and any other bulk request
that fits follows it in round-robin order. The pointer then moves past the last port taken,
as in every cycle. The aged pick reads only registers (the counter, the waiting ports and
their order), so it adds one multiplexer in front of the round-robin pick.

No bound in cycles holds for a bulk request at the link's own ports, because four scalar
requests per cycle hold all four lanes for as long as they are presented. Counted in cycles
with a free lane and a credit, a bulk request is refused at most 15 times. Round robin refuses
it at most three times between two aged picks, and each aged pick that passes it takes one of
the at most three requests that started waiting earlier. In the cluster the age never reaches
AGE_LIMIT, because four cores with two outstanding requests each cannot keep a link's four
lanes busy that long, and only the network testbench drives the link into aging.

Response link
~~~~~~~~~~~~~

``tri_net_rsp_link`` collects the bank responses of its source tile for one destination tile
in two queues of 8 entries, scalar and bulk, each taking up to 8 responses per cycle. Every
cycle up to four responses leave, scalar ones first, on the four lanes. The scalar queue
cannot overflow because a tile's cores have at most 8 scalar requests outstanding, and the
bulk queue cannot overflow because of the egress credits. The queue is the single register of
the path, so a response written in cycle t+3 is on the lane in t+4.

The queue module (``tri_multi_queue``, in ``rtl/xbar``) is shared with the crossbar's
ingress buffers. It writes several entries per cycle behind its tail and releases several
from its head, and space freed by a pop is reused from the next cycle.

Register link
~~~~~~~~~~~~~

``tri_net_reg_link`` has a first stage that always moves unless the output stage is held, and
an output stage with a skid entry toward the system node. Ready toward the tile is a flop
that is high when the three places cannot overflow in the next cycle, so a stream passes at
one request per cycle with a fixed two-cycle delay when the system node accepts. Register
responses pass through one register.

System node port
~~~~~~~~~~~~~~~~

``tri_net_sys_port`` holds the system node paths of one tile. The quad lanes pass through two
registers, and the bank credits and the bank responses addressed to the system node through
one each. ``tri_net`` selects those responses by the source field and instantiates one port
per tile, so the port is also the unit by which these paths are laid out.

Reduced sizes
-------------

The crossbar and the network take the number of tiles from their TILES parameter
(``units.rst``), which is 4 by default. The tile and the cluster always build the default,
and everything else in this chapter describes it. A smaller block exists only for layout.
With TILES = 2:

- the crossbar has 8 hart buffers, one link ingress buffer, 6 bulk candidates per bank and
  8 network response lanes;
- the network has two request links, two response links, 8 quad lanes, 16 bank lanes toward
  the system node and two register links.

Lanes per link, cores and banks per tile, the buffer depths and the request and response
formats keep their values. Harts and vector units keep their source numbers, so a reduced
block sees a subset of the sources of the full one. We offer no smaller lane count, because
the request link relies on four lanes to take the scalar requests of four cores in every
cycle. The bound checkers and the unit testbench are written for the default size, and no
test runs at a reduced size.

Timing per cycle
----------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Local load
     - Remote load
   * - t-1
     - Address add and map in decode
     - Address add and map in decode
   * - t
     - Arbitrate, bank RAM setup
     - Lane allocation, source link register
   * - t+1
     - RAM read, response on the slot lane
     - Ingress register
   * - t+2
     - Dependent executes
     - Arbitration at the destination bank
   * - t+3
     -
     - RAM read into the egress buffer
   * - t+4
     -
     - Response link to the slot lane
   * - t+5
     -
     - Dependent executes

What bounds the scalar latency
------------------------------

A scalar request waits for:

- the fixed path, 2 cycles local and 5 remote;
- at most one turn of each of the other 15 harts, two port cycles each;
- its own hart's earlier request to the same bank, one port cycle;
- at most one aged bulk grant, because the age counter needs AGE_LIMIT (at least 40) cycles
  to expire again, with the bulk work granted before the request arrived, up to three or four
  port cycles as shown below;
- one cycle in the egress buffer when more than four scalar responses for one tile leave a
  tile in the same cycle.

The count starts in the cycle the request is first presented to the crossbar. Waits that the
hart's own program order imposes before that are listed in ``interface.rst`` and are outside
it. For a remote load the bulk share and the own request trade against each other, and two
mixes reach the bound of 40 cycles.

- One aged bulk grant behind a bulk read-modify-write (3 port cycles) and the hart's own
  earlier request (1 port cycle) give 5 + 30 + 1 + 3 + 1 = 40.
- Two bulk sub-word writes granted in consecutive cycles before any scalar request is pending,
  then an aged bulk sub-word write, give 4 port cycles of bulk work. The own hart then has no
  earlier request waiting, and 5 + 30 + 0 + 4 + 1 = 40.

The crossbar adds no bubble: a request is arbitrated in the cycle it arrives, the arbiter
grants in every cycle the bank is ready, and scalar requests never wait at a link.

Verification
------------

The crossbar testbench (``dv/unit/xbar``, top ``tb_xbar``) instantiates the four crossbars,
the network and 32 banks. The banks are a behavioral model (``tb_bank_model.sv``) with the
tri_bank port contract, or the real tri_bank with ``tb_realbank.f``. Like the bank, the model
drops ready only in cycle t+2 of a read-modify-write accepted in t, so two sub-word writes or
AMOs can be accepted in consecutive cycles. The testbench drives 16
core ports with the core's slot rules, bulk requests from the system node quad lanes with
credits, bulk requests on the vector ports of the network, and a register responder behind the
register links. It keeps a shadow copy of every word and of the register words, in which each
word has one writer, so reads of a word by its writer are checked exactly and reads by others
are checked for the word's value format. AMO adds on one counter per bank must return distinct
old values and sum up. Every response is matched to exactly one request and checked for order
per source and bank, and all credits must be back after each phase. The concurrent assertion
on every busy slot fails if a scratchpad access waits past 40 cycles.

The run fills the pool of 8192 words, measures uncontended load-to-use for every hart and
bank, sends one read from vector unit 1 of tile 0 to bank 2 of its own tile on the local
vector port (its response must raise only that unit's bit for bank 2 and never leave the
tile), runs 20,000 cycles of random traffic, then three one-bank hammers of 4,000 cycles with
all 16 harts, the host lanes and the vector ports on one bank (two loads per core; loads and
AMOs; stores, sub-word stores and AMOs), then the bulk sub-word mix of the latency bound (host
sub-word writes streamed to bank 13 and a load hammer of all 16 harts started a few cycles
later, at eight offsets). Three cases on bank 2 of tile 0 follow. The host lane streams reads
to the bank alone for 600 cycles and must be granted in every cycle. It then saturates the
bank with writes, sub-word writes and reads while the vector units of the other three tiles
(the link heads) and the four local vector units stream to it, for 3,000 cycles without
scalar traffic and for 6,000 cycles under a load hammer of all 16 harts. A monitor on the
bank's arbiter prints the worst wait of each tier in ready cycles against the bounds of the
bank arbiter (20 without scalar traffic, 860 under it, and 81 for the system node lane), and
the hammer's scalar loads must stay within 40 cycles. The run finally resets in mid-traffic and checks
a local store, a remote load, a register read and a host write presented in the first cycle
after reset. The mapper test (``dv/unit/addr_map``)
compares every scratchpad word with a reference model for the default map, for one region
with each pitch, for illegal pitches and for overlapping and random regions, checks that
every (bank, row) pair is hit once, that aligned quads and groups of eight keep their bank
group, and that every 32-row column walk from every start word inside a region hits 32 banks.

.. list-table::
   :header-rows: 1

   * - Run
     - Command
     - Result
   * - Crossbar, bank model
     - ``make unit-xbar``
     - With 8-entry lane buffers (run on a copy whose system node counters were not
       changed, since the testbench stands in for the system node): 596,183 checks passed,
       none failed. The host lane alone got 600 grants in 600 cycles. Load-to-use 2 local, 5
       remote. Worst under the hammers 35. Bulk tiers without scalar traffic: worst lower wait
       20 ready cycles (27 cycles), system node lane 1. Under the hammer: lower 860, system
       node lane 81, worst scalar 34
   * - Crossbar, real tri_bank
     - ``make unit-xbar-realbank`` (``dv/unit/xbar/tb_realbank.f``, outside CI)
     - Seeds 1 to 5 (``SEED=``): 595,334 to 596,494 checks passed each, none failed, worst
       under the hammers 35. The first run after the request-path change failed one read
       after the reset in traffic (hart 4, word 103 read 006782f2 against 0067694b), because
       that word's store was still in its bank's write FIFO at reset, and seed 2 then found a
       counter value returned twice after an add lost in the read-modify-write stage. Both
       are losses that ``interface.rst`` (Reset) allows. The testbench now reads each bank's
       FIFO and read-modify-write stages in the first reset cycle and leaves those words
       unknown (13 to 18 words a seed)
   * - Network
     - ``make unit-net``
     - 8 of 8 cases passed, 2,006,801 checks, none failed, every assertion on. The aged
       request took the first freed lane on all 12 links. Longest bulk wait under random
       traffic 13 cycles
   * - Mapper
     - ``make unit-addr_map``
     - 135 checks passed, none failed
   * - Mapper proof
     - ``sby -f -d build/formal/addr_map dv/formal/addr_map/addr_map.sby`` from the root
     - Pass

The SymbiYosys proof (``dv/formal/addr_map``) runs on the full-size mapper, since it is
combinational, with a bounded check of depth 1 that covers every input. It proves that two
different scratchpad words never share a (bank, row) pair under any region setting, that
aligned quads and groups of eight keep their bank group, that the row is unchanged, that the
first matching region is reported, and that two different rows of one column walk inside
region 0 land on different banks. It takes a few seconds.

The network testbench (``dv/unit/net``, top ``tb_net``) places ``tri_net`` between four
behavioral tiles and a behavioral system node. Each tile model serves its ingress buffers and
banks at random rates and returns credits, and vector ports hold a refused bulk request. Every
request is booked when it is accepted and must arrive exactly once, unchanged, at the right
tile, 2 cycles later, in order per source and bank, and its response must come back to the
right tile and source in the same order. All credits must be back after each phase. The cases
are:

- idle_bulk: a bulk request alone on an idle link takes a lane in the cycle it is presented,
  for every vector port;
- aged_single: on each of the 12 links, four scalar requests per cycle hold the lanes until
  the age reaches AGE_LIMIT, and the waiting bulk port must take the lane that scalar traffic
  then leaves free, in the same cycle;
- aged_round_robin: three bulk ports wait from the same cycle on an aged link and must take
  three freed lanes in round-robin order;
- aged_older: a bulk port ages, a second one starts waiting 15 cycles later at the pointer,
  and the first freed lane must go to the aged port;
- random traffic with three seeds, 3,000 cycles each, then reset in mid-traffic with a scalar,
  a bulk, a host and a register access in the first cycle after reset.

The testbench runs with AGE_LIMIT 40 and every checker assertion on for the whole run. The
link checker counts each bulk port's wait from the ports alone and asserts that an aged link
gives its first free lane to a request that has waited longest (a_aged_first) and the bound of
15 refusals with a free lane and a credit (a_bulk_wait). The cover point net_bulk_aged is hit
only here.

The bound checkers (``dv/checkers/tri_tilexbar_checker.sv`` and
``dv/checkers/tri_net_checker.sv``) cover the core, bank, network and register handshakes,
the occupancy of every buffer and queue, the credit counters, the age counters, one response
per slot lane and cycle, the fixed latency of the links, and the order of grants inside each
source buffer.

Not built yet
-------------

- The crossbar's cell count is above its 60,000-cell budget at full size. At two tiles it is
  below the budget. The reduced crossbar has not been laid out, the reduced network missed its
  layout twice, and the network is laid out by its link and port units instead (see
  ``implementation.rst``).
