System node
===========

The system node joins the cluster's AXI ports to the scratchpad and to the register block.
It contains tri_axi, a copy of the scratchpad mapper (tri_addr_map), the host request path,
the register port, tri_ctrl, tri_sync and the DMA engine tri_dma, which is described in
``dma.rst``. ``irq_dma`` of every hart is the DMA's single ``irq_dma`` line.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - tri_sysnode
     - Instances and wiring only
   * - tri_sysnode_host
     - Host request buffer, mapper, lane credits, pending limits, DMA lane registers and lane
       output register
   * - tri_sysnode_hostrsp
     - Response FIFO per bank lane and the host response register
   * - tri_sysnode_regbus
     - Register port arbiter, access stage and response stage
   * - tri_ctrl
     - Boot control, regions, error status, ECC injection, performance counters
   * - tri_sync
     - mtime, mtimecmp, msip, event send and eight barriers
   * - tri_dma
     - Two DMA channels, see ``dma.rst``
   * - tri_dbg, tri_dbg_cmd, tri_dbg_sba
     - The debug module: DMI registers, hart status and the debug reset; abstract commands,
       program area and fetch answers; system bus access. See ``debug.rst``

Host scratchpad path
--------------------

tri_axi turns every slave beat into word requests on the host stream. The host path takes
at most one request per cycle into a two-entry buffer, so ``m_host_req_ready`` comes from a
flop and is low while the block is in reset. The window offset is mapped on the way into the
buffer, using ``region_cfg`` straight from the tri_ctrl flops, so the host switches mappings in
the same cycle as every tile crossbar.

A scratchpad request leaves on the quad lane of its bank (tile ``bank[4:3]``, lane
``bank[1:0]``) as a bulk request from source 32 with the host tag. One payload register feeds
all 16 lanes, and only the lane of the bank is valid. Two counters per bank decide whether the
head of the buffer may leave:

- The lane credit counter starts at ``TRI_QUAD_LANE_DEPTH`` (4), is decremented per request and
  incremented per ``s_sys_credit`` pulse, so the lane buffer in the tile never overflows.
- The pending counter holds the requests of that bank whose response has not yet left the
  response FIFO, and it is limited to two.

The head waits while either counter blocks it, so requests behind it wait too and host order
is kept. While the host is the only user of the lanes the pending limit is the tighter one,
since a request is pending for as long as it occupies a lane entry.

The DMA shares the lanes and the credit counters. It presents one quad at a time, up to four
word requests on the four lanes of one tile. The quad is taken into four DMA lane registers,
one per lane position, when every lane register it needs is empty or sends its word in that
cycle. A lane position holds two words with their tiles and sends the older when the word's bank has a
credit and the host does not issue on that lane in that cycle, so each word of a quad leaves on
its own. The host has priority on a shared lane, and the two never take the same bank's credit
in one cycle. A word that leaves is registered in the DMA payload register of its lane
position, and a per-lane select picks the host or the DMA payload. Every DMA word for a bank
passes through the lane registers of that bank's lane position in order, so the words of a
channel reach each bank in issue order. The host cannot starve the DMA, since its
pending limit allows it at most two requests per bank round trip.

Words may leave from several lane registers in one cycle, each taking one credit. The credit
loop is seven cycles long (``dma.rst``, Credit loop), so the lanes keep one word per cycle on a
bank only with a lane buffer depth of seven or more. The credit counters are sized from
``TRI_QUAD_LANE_DEPTH`` and follow it.

Responses come back on the 32 bank lanes without backpressure. Each lane writes the responses
from source 32 into its own two-entry FIFO, which cannot overflow because of the pending limit,
and responses for the DMA channels are left to tri_dma. A register response
for the host goes straight into the output register. Otherwise one bank FIFO is drained per
cycle, round-robin. A bank response reaches ``m_host_rsp`` two cycles after it arrives at the
earliest. A continuous stream of host register reads delays the scratchpad responses, because
the register response has no buffer and always takes the output register.

A pending limit of two keeps a sequential host stream at one word per cycle, since consecutive
words go to different banks. A FIXED burst that keeps hitting one bank is limited to two words
per round trip through the network and the bank.

Register port
-------------

The register block is one resource and performs one access per cycle. Five requesters share
it: the register link of each tile and the head of the host buffer. A round-robin arbiter
grants one of them per cycle, and ``s_sysreg_req_ready`` is that grant (gated low in reset).
A requester that presents a request therefore waits at most four cycles.

.. list-table:: Register access timing (grant in cycle g)
   :header-rows: 1

   * - Cycle
     - Step
   * - g
     - Arbitration, request captured in the access register
   * - g+1
     - Access cycle a: read data selected, write performed at the end of the cycle
   * - g+2
     - Response valid toward the tile (``m_sysreg_rsp_valid``) or the host buffer

A write therefore changes its register from cycle g+2, and a region write reaches every
mapper in that same cycle. Host reads and writes to offsets 0x8_3000 to 0x8_3FFF go to the
debug module, whose read data is selected in the access cycle like the other blocks'. A hart's
access to that block, any access to offsets 0x8_4000 to 0x8_FFFF, and AMO, LR or SC operations
on any register, are answered with ``err`` and change nothing. The response of a
write carries data 0.

tri_ctrl
--------

Registers are as in the interface specification. Implementation details that the tables
leave open:

- ERR_IRQ_EN implements bits [2:0], FETCH_EN bits [15:0], ECC_INJ_CTRL bits [0] and [12:8],
  ECC_INJ_CHECK bits [6:0]. Other bits read 0.
- ERR_STATUS takes its write-one-to-clear first and then the new errors of the cycle, so an
  error reported in the cycle of a clearing write stays set.
- The bank error pulses are reduced in one stage (counts and the lowest reporting bank) and
  applied in the next. A pulse in cycle t changes ECC_CE_COUNT, ECC_UE_COUNT, ECC_LAST_ADDR
  and ERR_STATUS at the end of cycle t+1. Several banks in one cycle add their counts.
- Bus errors take the same two stages. When several harts report in one cycle, the lowest hart
  is recorded. BUSERR_ADDR keeps the window offset (address bits [19:2]).
- A write to a counter (ECC counts or either word of a PERF counter) wins over that cycle's
  increment, so the increment of that cycle is dropped.
- ``perf_event`` is registered once before counting. An event in cycle t is counted at the end
  of cycle t+1. Writing one word of a PERF counter leaves the other word unchanged.
- The injection arm drives ``ecc_inject_arm`` of the selected bank only. The bank's
  ``ecc_inject_done`` clears arm at the end of that cycle, unless ECC_INJ_CTRL is written in
  the same cycle, in which case the write wins.

tri_sync
--------

- mtime counts every cycle from reset. A write to MTIME_LO or MTIME_HI sets the enabled bytes
  of that word, and mtime does not count in the cycle of the write.
- ``irq_timer`` is registered. It is high in cycle t+1 if mtime >= mtimecmp in cycle t.
  Software writes mtimecmp high word first to all ones, then the low word, then the high word,
  to avoid a spurious interrupt (``tri_mtimecmp_write`` in the register header).
- ``irq_software`` is MSIP bit 0 of the hart, straight from the flop.
- Barriers and EVENT_SEND drive one ``event_pulse`` register. An arrival or an EVENT_SEND
  write performed in access cycle a gives a pulse in cycle a+1 only. The tile registers the
  pulse once more, so the core's event bit is set in a+2. A barrier release and the next
  generation's first arrival can follow in consecutive access cycles.
- An arrival counts only from a hart's scalar port (source 0 to 15) whose bit is set in the
  barrier's mask. A repeated arrival of the same hart changes nothing. Arrivals from a vector
  unit or from the host are ignored and still answered. EVENT_SEND takes the bits of the enabled
  bytes only.
- The generation count is 16 bits and wraps.

Because only one register access is performed per cycle, two arrivals never meet in tri_sync.
Arrivals presented in the same cycle on several links are performed in consecutive cycles in
round-robin order, and the release follows the last of them.

Reset
-----

Every control flop is reset synchronously. The tile links and the host stream are not ready
while ``rst_n`` is low, and both accept in the first cycle after reset. A request accepted
before reset is dropped with its response, and the credits return to ``TRI_QUAD_LANE_DEPTH`` per bank, which
matches tri_net, whose lane buffers are reset with it. Payload registers of the response FIFOs
have no reset, since each is written before its count covers it.

Verification
------------

``make unit-sysnode`` builds ``dv/unit/sysnode/tb_sysnode``. The testbench drives the tile
register links, the bank lanes and the AXI slave, and keeps a cycle model of every register
that is advanced at each clock edge from the stimulus. Every hart and bank output of the
system node is compared with the model in every cycle, and every register response is
compared with the model's answer and its due cycle. A bank lane model stands in for tri_net
and the banks: it checks the lane of each request, holds at most four requests per bank
(so a credit error shows as an overflow), answers in order per bank after a random delay and
can mark words as uncorrectable.

.. list-table:: Cases
   :header-rows: 1

   * - Case
     - Checks
   * - reset_values
     - Every register against the reset column of the specification
   * - access_types
     - All-ones and byte-1 writes to every register, reserved offsets, error answers
   * - subword
     - Byte enables on RW registers of both blocks
   * - w1c
     - ERR_STATUS set and clear, an error in the clearing cycle, ``irq_host_err``, BUSERR
   * - ecc_counts
     - Several banks per cycle, lowest bank, random pulses, saturation, write sets value
   * - injection
     - Arm per bank, done of another bank, done of the armed bank, re-arm and disarm
   * - perf
     - Random events on all 128 counters, carry into the high word, write under events
   * - perf_unbuilt
     - Reduced size only. Both words of every counter that is not built written under random
       events, then every counter read. The unbuilt ones read zero and the built ones have
       counted
   * - fetch_boot
     - FETCH_EN and BOOT_ADDR outputs
   * - timer_msip
     - mtime writes and carry, mtimecmp per hart, msip
   * - barriers
     - Pulse in a+1, generations, repeated and foreign arrivals, same-cycle arrivals on four
       links, mask write, one-hart and empty masks, back-to-back generations
   * - event_send
     - Pulse timing and byte enables
   * - host_registers
     - Register reads and writes through the slave, the write-only DMA CTRL register, the
       debug module's block reached by the host and refused to a hart, DECERR beyond it
   * - concurrent_registers
     - Four links and the host at once, back-to-back link streams, wait bound of four cycles
   * - spm_basic
     - Bursts with random strobes and sizes, read-back, stored at the specified {row, bank}
   * - spm_credits
     - FIXED bursts onto two stalled banks stop at the pending limit, late credits stop them at
       four requests, slow banks and host with stray responses for other sources
   * - spm_errors_regions
     - SLVERR on an uncorrectable word, a 2D region seen by the host mapper, k outside 4 to 14
   * - host_mixed
     - Scratchpad bursts and register accesses on the two AXI directions at once
   * - reset_mid_traffic
     - Reset under AXI and link traffic, nothing ready in reset, a link request and an AXI
       address in the first cycle after reset, reset values again, traffic again
   * - drained
     - No response or lane request left over

``make unit-sysnode_reduced`` builds the same testbench with tri_ctrl at its layout size
(``PERF_HARTS`` 8, set through ``dv/unit/sysnode_reduced/tb.f``). The model keeps the 64
counters of harts 8 to 15 at zero and ignores writes to them, so every case checks them, and
the case perf_unbuilt runs at this size only. The bound checker of tri_ctrl takes the number of
built counters from the block. All 20 cases pass on seed 1. The testbench is not in
``dv/ci_units.txt``, because the test stage builds each unit on one job and there the build
takes 82 s (37 s on two jobs), although the run itself takes under a second.

Bound assertions are in ``dv/checkers/tri_ctrl_checker.sv``, ``dv/checkers/tri_sync_checker.sv``
and ``dv/unit/sysnode/tri_sysnode_checker.sv`` (credit and pending bounds, one lane per
cycle, the host buffer bound, a shadow count of every response FIFO, one drain per cycle and
none beside a register response, one grant per cycle, one response per access, link requests
held until ready). Inside generate loops they keep their
own previous-value flops, because ``$past`` there was not kept per instance in Verilator 5.052.
