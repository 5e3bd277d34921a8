Interface specification
=======================

Triangulum-VPC is seen from outside through one clock, one reset, a 128-bit AXI4 master, a
64-bit AXI4 slave and interrupt lines. This document gives everything a testbench needs to
check the block from those ports and from the programs its harts run. The internal unit
boundaries are in ``units.rst``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - WINDOW_BASE
     - 0x1000_0000
     - SoC address of the 1 MiB cluster window, 1 MiB aligned
   * - ENABLE_VECTOR
     - 1
     - Vector units present
   * - ENABLE_SECDED
     - 1
     - SECDED check bits written and checked
   * - ENABLE_PMP
     - 1
     - 8-region PMP present
   * - S_AXI_ID_W
     - 4
     - ID width of the slave port
   * - AGE_LIMIT
     - 40
     - Bulk starvation limit of banks and links, at least 40

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - clk
     - in
     - 1
     - The single clock, 333 MHz
   * - rst_n
     - in
     - 1
     - Active-low reset, asserted asynchronously, released at a clock edge (Reset)
   * - irq_external
     - in
     - 16
     - Machine external interrupt level, one per hart (hart h on bit h), synchronous to clk
   * - irq_host_dma
     - out
     - 2
     - DMA channel interrupt to the host, one per channel
   * - irq_host_err
     - out
     - 1
     - Error interrupt to the host (ERR_STATUS and ERR_IRQ_EN)
   * - m_axi_aw*, m_axi_w*, m_axi_b*, m_axi_ar*, m_axi_r*
     - 
     - 
     - AXI4 master, 32-bit address, 128-bit data, 4-bit ID
   * - s_axi_aw*, s_axi_w*, s_axi_b*, s_axi_ar*, s_axi_r*
     - 
     - 
     - AXI4 slave, 32-bit address, 64-bit data, S_AXI_ID_W-bit ID

Both AXI ports carry the AXI4 signals ``id``, ``addr``, ``len``, ``size``, ``burst``, ``lock``,
``cache``, ``prot``, ``valid`` and ``ready`` on AW and AR; ``data``, ``strb``, ``last``,
``valid`` and ``ready`` on W; ``id``, ``resp``, ``valid`` and ``ready`` on B; and ``id``,
``data``, ``resp``, ``last``, ``valid`` and ``ready`` on R. QoS, region and user signals are
not present.

Address map
-----------

.. list-table::
   :header-rows: 1

   * - Window offset
     - Size
     - Contents
   * - 0x0_0000
     - 512 KiB
     - Scratchpad
   * - 0x8_0000
     - 4 KiB
     - tri_ctrl registers
   * - 0x8_1000
     - 4 KiB
     - tri_sync registers
   * - 0x8_2000
     - 4 KiB
     - tri_dma registers
   * - 0x8_3000
     - 4 KiB
     - Debug module, host only (see External debug)
   * - 0x8_4000
     - 48 KiB
     - Reserved inside the register block
   * - 0x9_0000
     - 448 KiB
     - Reserved

Harts see the window at WINDOW_BASE. The slave port decodes address bits [19:0] as the window
offset and ignores the upper bits, since the SoC interconnect only routes window addresses to
it.

Everything outside the window is external memory for instruction fetch. A hart fetches every
address outside the window through its tile cache and the AXI master, and a fetch inside the
window is an instruction access fault. Hart data accesses outside the window, in the reserved
ranges, and AMO, LR or SC accesses to the register block raise a precise access fault.

Scratchpad bank mapping
-----------------------

The scratchpad word index is ``w = offset[18:2]``. Outside the 2D regions the bank is
``w[4:0]`` and the row inside the bank is ``w[16:5]``. Bank b is in tile ``b / 8``.

Inside region r, enabled with pitch ``2^k`` bytes (k from 4 to 14), the bank is
``w[4:0] ^ w[rs+4:rs]`` with ``rs = k - 2``, and the row is unchanged. A region matches an
offset when the region is enabled and ``base <= offset[18:7] < limit``. Regions are checked in
index order and the first match wins. A region whose k is outside 4 to 14 never matches.
Because the limit is an exclusive 12-bit block number, the last 128-byte block of the
scratchpad (offset 0x7_FF80) is never inside a region.

Changing a region register while accesses to the affected words are in flight or stored in the
scratchpad is a software error. Words written under the old mapping are read back from
whichever bank the new mapping names, so their values are undefined until rewritten. A region
change takes effect for all mappers in the same cycle, one cycle after the register write is
performed, and before the write's response reaches the hart.

A hart maps its own loads, stores and AMOs in the decode stage, one cycle before they are
presented to the crossbar. An access uses the mapping in force in the cycle it leaves decode,
so the few accesses that follow a region write without a FENCE may use either mapping. After
a store to a region register followed by FENCE, every later access of that hart uses the new
mapping, because the FENCE completes only when the store's response has arrived. Other harts
and the host order themselves against the change with the usual synchronization.

Registers
---------

All registers are 32 bits wide and word aligned. A sub-word write updates only the enabled
bytes. Reads of reserved offsets inside a register block return 0, and writes to them are
ignored. A hart load or store at offsets 0x8_3000 and above raises a precise access fault
(mcause 5 or 7). On the slave port, 0x8_3000 to 0x8_3FFF reaches the debug module and
0x8_4000 to 0x8_FFFF returns DECERR.

tri_ctrl (0x8_0000)
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x5452_4931
     - Block identifier
   * - 0x004
     - CONFIG
     - RO
     - build
     - [0] vector, [1] SECDED, [2] PMP, [7:4] tiles (4), [11:8] cores per tile (4),
       [19:12] banks (32)
   * - 0x008
     - FETCH_EN
     - RW
     - 0
     - Bit h enables hart h. A hart starts fetching at its BOOT_ADDR the first time its bit
       is seen set. Clearing the bit later has no effect on a running hart
   * - 0x00C
     - ERR_STATUS
     - W1C
     - 0
     - [0] a single-bit error was corrected, [1] an uncorrectable word was read,
       [2] a hart received an error response
   * - 0x010
     - ERR_IRQ_EN
     - RW
     - 0
     - irq_host_err is high while (ERR_STATUS & ERR_IRQ_EN) is not zero
   * - 0x014
     - ECC_CE_COUNT
     - RW
     - 0
     - Corrected reads, saturating; a write sets the value
   * - 0x018
     - ECC_UE_COUNT
     - RW
     - 0
     - Uncorrectable reads, saturating; a write sets the value
   * - 0x01C
     - ECC_LAST_ADDR
     - RO
     - 0
     - [16:5] row and [4:0] bank of the last error reported (lowest bank number wins within
       a cycle). Outside the 2D regions this is the window offset divided by 4
   * - 0x020
     - BUSERR_ADDR
     - RO
     - 0
     - Window offset of the last error response recorded for a hart (see below)
   * - 0x024
     - BUSERR_HART
     - RO
     - 0
     - [3:0] hart of that response
   * - 0x028
     - ECC_INJ_CTRL
     - RW
     - 0
     - [0] arm, [12:8] bank. The armed mask is flipped into the next word that bank writes
       to its RAM, then arm clears itself
   * - 0x02C
     - ECC_INJ_MASK
     - RW
     - 0
     - Data bits to flip
   * - 0x030
     - ECC_INJ_CHECK
     - RW
     - 0
     - [6:0] check bits to flip
   * - 0x040 + 4h
     - BOOT_ADDR[h]
     - RW
     - 0
     - First fetch address of hart h (h = 0 to 15). Bit 0 must be 0.
   * - 0x080 + 16r
     - REGION_BASE[r]
     - RW
     - 0
     - [18:7] first scratchpad offset of region r (r = 0 to 3), other bits read 0
   * - 0x084 + 16r
     - REGION_LIMIT[r]
     - RW
     - 0
     - [18:7] end offset of region r, exclusive
   * - 0x088 + 16r
     - REGION_CTRL[r]
     - RW
     - 0
     - [0] enable, [7:4] k (pitch is 2^k bytes)
   * - 0x400 + 64h + 8e
     - PERF[h][e]
     - RW
     - 0
     - 64-bit counter e of hart h, low word then high word. A write sets that word. e: 0
       cycles since fetch enable, 1 retired instructions, 2 loads, 3 stores, 4 AMOs and LR/SC,
       5 cycles stalled on memory, 6 fetch misses, 7 vector instructions

Events counted by tri_ctrl (ECC, bus-error and performance events) in cycle t are applied
at the end of cycle t+1. A software write to ECC_CE_COUNT, ECC_UE_COUNT or a PERF word wins
over an increment in the same cycle, and an error reported in the cycle of a clearing write to
ERR_STATUS leaves its bit set. When several harts report a bus error in one cycle, the lowest
hart is recorded. ERR_IRQ_EN implements bits [2:0].

A hart reports at most one error address per cycle, in this order: the scalar error of response
lane 0, that of lane 1 in the next cycle, and then a vector error. A vector error that arrives in
the same cycle as a scalar one is therefore recorded one or two cycles after it, and when no
other hart reports in between, BUSERR_ADDR keeps the vector address and BUSERR_HART that hart.
The scalar address was recorded first and is overwritten. A hart whose vector error is waiting
and gets a newer one records only the newer address. The hart's mip bit 16 is set for every
error in the cycle it arrives.

An error response to a scratchpad access comes from an uncorrectable word, which stays
uncorrectable until it is written again and returns an error on every read. Software that
needs the overwritten address reads ECC_UE_COUNT, and when it has grown by more than one since
the handler last ran, reads again the scratchpad words the interrupted code had loaded, one at
a time, and checks BUSERR_ADDR after each read.

tri_sync (0x8_1000)
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - MTIME_LO
     - RW
     - 0
     - mtime bits [31:0]. mtime counts up by one every clock cycle
   * - 0x004
     - MTIME_HI
     - RW
     - 0
     - mtime bits [63:32]
   * - 0x010
     - EVENT_SEND
     - WO
     - 
     - A write sends one event pulse to every hart whose bit is set in [15:0]
   * - 0x100 + 4h
     - MSIP[h]
     - RW
     - 0
     - [0] software interrupt of hart h
   * - 0x200 + 8h
     - MTIMECMP_LO[h]
     - RW
     - 0xFFFF_FFFF
     - mtimecmp of hart h, bits [31:0]
   * - 0x204 + 8h
     - MTIMECMP_HI[h]
     - RW
     - 0xFFFF_FFFF
     - bits [63:32]. irq_timer of hart h is high while mtime >= mtimecmp
   * - 0x400 + 16b
     - BAR_MASK[b]
     - RW
     - 0
     - [15:0] participants of barrier b (b = 0 to 7)
   * - 0x404 + 16b
     - BAR_ARRIVE[b]
     - WO
     - 
     - A write from hart h marks h arrived at barrier b. Writes from the host, or from a hart
       outside the mask, are ignored
   * - 0x408 + 16b
     - BAR_STATUS[b]
     - RO
     - 0
     - [15:0] arrived mask of the current generation, [31:16] generation count

A barrier completes in the cycle its arrived mask equals its non-zero participant mask. The
arrived mask then clears, the generation count increments, and every participant receives an
event pulse. Writing BAR_MASK clears the arrived mask. Arrivals from a vector unit source are
ignored like those from the host.

If the last arrival is performed in cycle a, tri_sync's event pulse is high in a+1 and reaches
the hart one register later, in a+2. A hart waiting in WFI retires it by a+4. irq_timer follows
``mtime >= mtimecmp`` one cycle later, and mtime does not count in the cycle it is written. A
register access from a hart is answered two cycles after the system node grants its register
link.

tri_dma (0x8_2000)
~~~~~~~~~~~~~~~~~~

Channel c (c = 0 or 1) has its registers at ``0x040 * c`` inside the block.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000 + 0x40c
     - DESC_PTR[c]
     - RW
     - 0
     - [18:5] scratchpad offset of the first descriptor, other bits read 0
   * - 0x004 + 0x40c
     - CTRL[c]
     - WO
     - 
     - [0] START, [1] ABORT. Reads return 0
   * - 0x008 + 0x40c
     - STATUS[c]
     - RO
     - 0
     - [0] BUSY, [1] ABORTING, [15:8] CODE of the last descriptor finished
   * - 0x00C + 0x40c
     - CUR_DESC[c]
     - RO
     - 0
     - [18:5] scratchpad offset of the descriptor in progress, or of the last one
   * - 0x010 + 0x40c
     - IRQ_EN[c]
     - RW
     - 0
     - [0] DONE, [1] ERROR
   * - 0x014 + 0x40c
     - IRQ_STATUS[c]
     - W1C
     - 0
     - [0] DONE, [1] ERROR

A START written while the channel is idle (BUSY low) copies DESC_PTR into CUR_DESC, sets BUSY
and starts the chain. A START while BUSY is high is ignored, and so is an ABORT while BUSY is
low. A write with both bits set is an ABORT while BUSY is high and does nothing while it is
low. An ABORT sets ABORTING, which stays set until BUSY falls.

CUR_DESC names the current descriptor, which is the oldest descriptor of the chain whose status
write has not been acknowledged. When a status write is acknowledged, STATUS.CODE takes the
code written, and CUR_DESC moves to the next descriptor of the chain if that descriptor is still
to get a status. BUSY falls in the cycle the last status write of the chain is acknowledged
when the chain ends without a stop. When an error or an ABORT stopped it, the descriptors read
ahead that get no status are dropped one per cycle after that acknowledge, and BUSY falls in
the cycle after the last of them (or after the acknowledge when there is none). CODE, CUR_DESC
and IRQ_STATUS take their final values in the cycle BUSY falls. When the chain was
stopped by an error, the final CODE is the code of the descriptor whose error stopped it, and
after an ABORT it is ABORTED, even when the last status written holds another code. When an
error and an ABORT both stop a chain, the first to stop it gives the final CODE. A descriptor
that failed its read or its check stops the chain when its status write is acknowledged.

``irq_host_dma[c]`` is high while ``IRQ_STATUS[c] & IRQ_EN[c]`` is not zero. Every hart's DMA
local interrupt (mip bit 17) is high while either ``irq_host_dma`` line is high. Both follow
the registers one cycle later. DONE is set in the cycle the status write of a descriptor with
its IRQ bit and code OK is acknowledged. ERROR is set when the channel stops with a final CODE
other than OK. A W1C write in the cycle a bit is set leaves it set.

DMA descriptor
~~~~~~~~~~~~~~

A descriptor is eight words in the scratchpad, 32-byte aligned.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - SRC
     - SoC address of the first byte of the first source row
   * - 0x04
     - DST
     - SoC address of the first byte of the first destination row
   * - 0x08
     - SIZE
     - [15:0] ROW_BYTES, bytes per row (1 to 65535), [31:16] ROWS, number of rows (1 to 65535)
   * - 0x0C
     - SRC_STRIDE
     - Signed distance in bytes from one source row start to the next
   * - 0x10
     - DST_STRIDE
     - Signed distance in bytes from one destination row start to the next
   * - 0x14
     - CTRL
     - [0] DIR (0 external to scratchpad, 1 scratchpad to external), [1] IRQ. Other bits are
       ignored
   * - 0x18
     - NEXT
     - [0] LINK, [18:5] scratchpad offset of the next descriptor when LINK is set
   * - 0x1C
     - DESC_STATUS
     - Written by the channel with the code in [7:0] and zero in [31:8]

Row r (r from 0 to ROWS - 1) copies ROW_BYTES bytes from ``SRC + r * SRC_STRIDE`` to
``DST + r * DST_STRIDE``. A 1D transfer is one row. Any byte alignment is allowed on both
sides, and the strides may be negative or smaller than the row. The scratchpad side is DST for
DIR 0 and SRC for DIR 1, and the other side is external. External addresses are computed
modulo 2^32 and are never checked, and an external address inside the cluster window is sent
to the AXI master like any other. The channel never reads DESC_STATUS. Software writes 0 there
before the start if it wants to poll for completion.

Rows are transferred in order, and the bytes of a row in increasing address order. A channel
issues its read bursts, and its write bursts, in row and beat order. The
channel writes DESC_STATUS only after every write of the descriptor has been acknowledged by
its bank or by a B response, and after the status write of the previous descriptor of the
chain has been acknowledged. A descriptor whose DESC_STATUS reads OK therefore has all its
data in place, and every earlier descriptor of the chain has its status written.

DMA chains
~~~~~~~~~~

A channel reads the next descriptor of a chain while the current one is still moving data, and
it can have three descriptors under way, for example one whose writes wait for their
acknowledges, one being transferred and the next one, read ahead. Every descriptor goes
through four steps, and each step is taken by the descriptors of a chain in chain order:

#. Read. Words 0 to 6 are read as two quad reads. DESC_STATUS is never read.
#. Check. The descriptor is checked (DMA status codes) in a fixed time.
#. Transfer. Reads and writes of the rows. The reads of a descriptor may be issued while the
   previous descriptor is still writing, and its writes may be issued while the writes of the
   previous descriptor wait for their acknowledges.
#. Status. DESC_STATUS is written as given above.

The first descriptor is read after START. When descriptor n has LINK set, descriptor n+1 at
its NEXT is read no earlier than the cycle in which all of these hold:

- descriptor n has passed its check;
- the status write of descriptor n-2 has been acknowledged (from the fourth descriptor of the
  chain on), so at most three descriptors of a chain are read and without an acknowledged
  status;
- for every descriptor of the chain whose status write has not been acknowledged (n-1 and n at
  most, because of the previous condition): when it is DIR 0 and the 32 bytes at NEXT overlap
  its destination span, from its lowest to its highest destination byte, or when NEXT is its
  own address, that status write has been acknowledged;
- the channel has not stopped on an error or an ABORT.

So every descriptor that an earlier DIR 0 descriptor of the same chain writes is read after
that write has been acknowledged, and in a ring a descriptor is read again only after the
status write of its previous pass has been acknowledged. A DIR 1 destination is external even
if the SoC routes it back into the scratchpad, and such a write is not waited for.

A descriptor counts as started once its first write has been presented, as a quad write on
the lanes or as an AW. Its writes have all been issued once every quad write of it has been
presented on the lanes, or every AW of it has been accepted and every W beat of it has been
sent with its data. A descriptor that has been read but has not started can still be discarded
without any status write (Errors and aborts in a chain, below).

Software and the channel meet on descriptor words and on the data as follows:

- A hart or the host may change a descriptor, NEXT included, until the channel reads it. A
  descriptor word written in the same period as the channel reads it is seen old or new, and
  the order is free for each word, so the channel may see some words of a descriptor old and
  others new. While CUR_DESC names descriptor n, descriptors after n+2 have not been read.
- To append to a running chain, software writes the new descriptors first and sets LINK in
  NEXT of the last descriptor last. If the channel read that descriptor before the write, the
  chain ends there, BUSY falls with CUR_DESC naming it, and software starts the new part with
  START.
- DESC_STATUS is written by the channel with one full-word write. A write by a hart or the
  host to the same word in the same period ends in the order the bank performs the two, which
  is free. A read returns the earlier value until the status write is performed and the code
  after it.
- A descriptor, and the scratchpad source bytes of a DIR 1 descriptor, must not be changed
  from the read of the descriptor until its status write is acknowledged, apart from
  DESC_STATUS. Scratchpad bytes written by the DMA and by harts or the host in the same period
  end in the order the banks perform the word requests, which is free.

DMA status codes
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 0x00
     - NONE
     - Reset value of STATUS.CODE; never written by the channel
   * - 0x01
     - OK
     - Every row transferred
   * - 0x02
     - RD_SLVERR
     - An R beat of the descriptor returned SLVERR
   * - 0x03
     - RD_DECERR
     - An R beat returned DECERR
   * - 0x04
     - WR_SLVERR
     - A B response returned SLVERR
   * - 0x05
     - WR_DECERR
     - A B response returned DECERR
   * - 0x06
     - SPM_ERR
     - A scratchpad read of data or of the descriptor found an uncorrectable word, or a
       sub-word data write of the descriptor (DIR 0) returned an error
   * - 0x07
     - BAD_DESC
     - The descriptor failed its check, nothing was transferred
   * - 0x08
     - ABORTED
     - The channel was aborted while working on this descriptor

A descriptor is bad when any of these holds:

- ROW_BYTES is 0 or ROWS is 0.
- LINK is set and NEXT has a bit set in [31:19] or [4:1], so the next pointer lies outside the
  scratchpad or is not 32-byte aligned.
- Some byte of some scratchpad-side row lies outside the scratchpad, that is outside
  ``WINDOW_BASE`` to ``WINDOW_BASE + 0x7_FFFF``. The rows are computed exactly, without wrap,
  so a first row starting below WINDOW_BASE and a last row (of either stride sign) reaching
  below or past the scratchpad are both bad. Because row starts are linear in r, the check
  covers the first and the last row.

A descriptor is checked in a fixed time. When the first descriptor of a chain is not
transferred (BAD_DESC, SPM_ERR on a descriptor word, or an ABORT that arrives before its check
ends), its status write is presented to the lanes 24 cycles after the cycle in which its last
descriptor word returns, provided the two quads of the descriptor return in the order they
were read.

Errors and aborts in a chain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An error is detected for a descriptor when the realigner reaches a source beat of it that
failed (an R beat with SLVERR or DECERR, a scratchpad data read with an error), when a B
response or a scratchpad write acknowledge of one of its writes carries an error, or when its
check fails or a word of it is read with an error (SPM_ERR). If several errors of one
descriptor are detected in one cycle the lowest code is kept, and only the first error of a
descriptor counts.

A descriptor that fails its read or its check is not transferred, and its error stops nothing
until it becomes the current descriptor. The channel then stops with that code. Any other
error, and an ABORT, stops the channel at once: it issues no new read or write, begins no
descriptor read other than that of the current descriptor, drains what is in flight (DMA
abort) and then writes, in chain order, each status write after the previous one has been
acknowledged, the status of

- the current descriptor, unless its status write had already been issued, and
- every later descriptor that has started or for which the error that stopped the channel was
  detected.

Every other descriptor already read is discarded untouched. The first of these status writes
is presented only when every quad the channel has built has left on the lanes and every
scratchpad write and every write burst of the channel has been acknowledged, so no data word of
the chain is performed after a status that software reads. The code written for each is

- its own first error, when that error was detected before the stop, or during the drain for a
  descriptor ahead of the one whose error stopped the channel or whose writes had all been
  issued before the stop;
- otherwise OK, for a descriptor ahead of the one whose error stopped the channel, and after
  an ABORT for a descriptor whose writes had all been issued before the ABORT;
- otherwise ABORTED.

The channel then puts the final code into STATUS.CODE, sets ERROR, clears BUSY and does not
follow NEXT. If an ABORT arrives before the current descriptor's check ends, its code is SPM_ERR
when one of its words was read with an error and ABORTED otherwise. For example, in a chain of
D1, D2 and D3 to external memory in which D2 issues writes while D3 has been read ahead, a
SLVERR on D1's last B response gives D1 WR_SLVERR and D2 ABORTED, and D3 is not touched. An
ABORT in the same window instead gives D1 OK once its B responses return without error, and D2
ABORTED.

After an error or abort, every destination byte of the descriptor holds either its value from
before the descriptor or the value of its source byte, never anything else. Further:

- For BAD_DESC nothing is read or written apart from the descriptor and its DESC_STATUS.
- For RD_SLVERR, RD_DECERR and SPM_ERR on a data read, every row before the row of the failing
  source beat is complete, and no byte of a later row is written.
- For WR_SLVERR, WR_DECERR and SPM_ERR on a data write, the failing burst or word holds
  whatever the memory stored, rows before it are complete, and writes already issued after it
  may have been performed.
- For SPM_ERR on a descriptor word, nothing is transferred.
- For ABORTED, no guarantee beyond the first rule.

DMA abort
~~~~~~~~~

From the cycle after the ABORT write is performed the channel issues no new AR or AW and no
new scratchpad request, apart from the status writes, at most four destination beats that were
already built (one in the channel's quad register and three in the realignment register and
the quad FIFO) and the reads of the current descriptor. A descriptor read that has begun is completed, and a current descriptor
that has not been read yet is read and checked, so that its status can be written. It then
drains:

- Read bursts in flight are received and their data is dropped.
- Scratchpad reads in flight, descriptor reads included, are received and dropped. A SECDED
  correction that a bank makes for such a read is still written back by the bank.
- Every write burst whose AW was accepted gets all its W beats. Beats that do not yet carry
  data are sent with WSTRB zero. The channel waits for every B.
- Scratchpad writes in flight complete and are acknowledged.

When nothing is in flight the channel writes the statuses given in Errors and aborts in a
chain and stops with final code ABORTED and ERROR set. When the current descriptor's status
write had already been issued and no later descriptor had started, only that status write
completes, with the code it carries. A new START is accepted once BUSY is low.

DMA bursts and bandwidth
~~~~~~~~~~~~~~~~~~~~~~~~

Each row is cut into 16-byte aligned beats, from the beat that holds the row's first byte to
the beat that holds its last byte. AXI bursts are INCR with 16-byte beats (AxSIZE 4). A burst
holds consecutive beats of one row and never crosses a 256-byte boundary, so it has 1 to 16
beats and never crosses 4 KiB. AxLOCK is 0, AxCACHE 0b0010 and AxPROT 0b000. Read bursts
start at the aligned beat address and all their bytes are read. Write bursts set WSTRB for
exactly the row's bytes, except the zero-strobe beats of a drain.

.. list-table:: AXI IDs of the master
   :header-rows: 1

   * - ID
     - Source
   * - 0 to 3
     - Instruction refills of tile 0 to 3
   * - 4, 6
     - Read bursts of DMA channel 0, 1
   * - 5, 7
     - Write bursts of DMA channel 0, 1

At most 16 DMA read bursts (AR accepted, last R beat not yet received) and 8 DMA write bursts
(AW accepted, B not yet received) are in flight across both channels. A channel holds at most
128 read beats between AR and the scratchpad. The AR channel is arbitrated round-robin among
the refill and DMA read sources, one AR per cycle. The W channel carries bursts in AW order,
and a W burst can wait for data after its AW.

A read burst of n beats occupies a burst slot for about L + n cycles, L being the memory's
latency from AR to the first R beat. The fraction of cycles in which the R channel carries DMA
data is therefore at most ``min(1, 16n / (L + n))`` with both channels and
``min(1, 128 / (L + n))`` for one channel alone. With L = 120, rows of 8x8 access units of
16-bit pixels (128 contiguous bytes, n = 8) reach at most 100% with both channels, while raster
rows of 16 aligned bytes (n = 1) reach at most 13%.

On the scratchpad side a channel sends each destination beat as one quad on the four lanes of
one tile, as bulk requests from source 33 + c. Each word of a quad leaves on its own lane as soon
as its bank has a lane credit, so a busy bank holds back only its own word and the words behind
it on that lane. Words of one channel to one bank are performed in issue order. A word without
enabled bytes is not sent, and a word with fewer than four enabled bytes is a sub-word write. For DIR 1 a channel reads only the
words that hold row bytes. A channel has at most one quad read in flight to each group of four
banks (bank bits [4:2]), descriptor reads included, so at most eight quads per scratchpad round
trip.

External debug
--------------

The cluster implements the RISC-V Debug Specification 1.0 (dmstatus.version 3) with an
execution-based debug module, tri_dbg, in the system node and debug mode in every hart. There
is no JTAG port. The SoC's debug transport reaches the module through the AXI slave, where DMI
register a sits at window offset 0x8_3000 + 4a. Harts cannot reach that block: their loads and
stores to it raise the access fault of the reserved range. Debug is present in every build.

Register access
~~~~~~~~~~~~~~~

DMI registers are 32 bits wide and are reached by 32-bit accesses. A 64-bit beat on the slave
performs two DMI accesses, the lower word first. A host write with fewer than four byte enables
updates only the enabled bytes of the written value and then acts as a whole-word write. Offsets
of the block above DMI address 0x7F read 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - DMI address
     - Register
     - Implemented fields and values
   * - 0x04, 0x05
     - data0, data1
     - Read and write. datacount is 2
   * - 0x10
     - dmcontrol
     - haltreq, resumereq, ackhavereset, hasel, hartsello [20:16] (five bits, so HARTSELLEN is
       5 and hartselhi reads 0), setresethaltreq, clrresethaltreq, ndmreset, dmactive.
       hartreset, ackunavail, setkeepalive and clrkeepalive read 0 and have no effect
   * - 0x11
     - dmstatus
     - ndmresetpending, impebreak 1, allhavereset, anyhavereset, allresumeack, anyresumeack,
       allnonexistent, anynonexistent, allunavail, anyunavail, allrunning, anyrunning,
       allhalted, anyhalted, authenticated 1, hasresethaltreq 1, version 3. The other fields
       read 0
   * - 0x12
     - hartinfo
     - nscratch 2, dataaccess 0, datasize 2, dataaddr 0x7C0
   * - 0x14
     - hawindowsel
     - Reads 0 (one window covers the 16 harts)
   * - 0x15
     - hawindow
     - maskdata [15:0], one bit per hart. Bits [31:16] read 0
   * - 0x16
     - abstractcs
     - progbufsize 8, busy, cmderr (write 1 to clear), datacount 2. relaxedpriv reads 0
   * - 0x17
     - command
     - Write only, reads 0. See Abstract commands
   * - 0x18
     - abstractauto
     - autoexecprogbuf [23:16] (progbuf0 to progbuf7), autoexecdata [1:0]. Other bits read 0
   * - 0x20 to 0x27
     - progbuf0 to progbuf7
     - Read and write
   * - 0x38
     - sbcs
     - sbversion 1, sbbusyerror (write 1 to clear), sbbusy, sbreadonaddr, sbaccess,
       sbautoincrement, sbreadondata, sberror (write 1 to clear), sbasize 32, sbaccess32,
       sbaccess16 and sbaccess8 1, sbaccess128 and sbaccess64 0
   * - 0x39
     - sbaddress0
     - Read and write
   * - 0x3C
     - sbdata0
     - Read and write
   * - 0x40
     - haltsum0
     - Bit h is 1 while hart h is halted, bits [31:16] read 0

Every other DMI address reads 0 and ignores writes: haltsum1 to haltsum3, authdata, dmcs2
(no halt groups), confstrptr0 to confstrptr3, nextdm, sbaddress1 to sbaddress3 and sbdata1 to
sbdata3. authenticated is always 1.

Harts and selection
~~~~~~~~~~~~~~~~~~~

Harts 0 to 15 exist, and a hartsel of 16 to 31 names a nonexistent hart. The selected harts
are the one named by hartsel, and with hasel 1 also every hart whose hawindow bit is set.
haltreq, resumereq, ackhavereset, setresethaltreq and clrresethaltreq act on every selected
hart, so one write can halt or resume all 16. Abstract commands always go to the hart named by
hartsel alone. The any and all fields of dmstatus are taken over the selected harts.

- haltreq is held per hart. Writing dmcontrol with haltreq 1 sets it for every selected hart
  and writing haltreq 0 clears it for every selected hart. A hart whose request is set halts
  and stays halted after a resume until the request is cleared. haltreq reads 0.
- resumereq 1 is ignored in a write that also has haltreq 1. Otherwise every selected hart
  that is halted and runs no command is marked resuming and its resumeack is cleared in the
  cycle of the write. Selected harts that are running are not affected. A resuming hart reads
  neither halted nor running nor resumeack until it has resumed, then it reads running and
  resumeack. A command for a resuming hart sets cmderr 4.
- A hart waiting for its FETCH_EN bit reads running.
- havereset is set for every hart by the cluster reset and by every debug reset, and is
  cleared for the selected harts by a write with ackhavereset 1.
- The halt-on-reset flag of every selected hart is set by setresethaltreq 1 and cleared by
  clrresethaltreq 1 (in a write with both, it is set). The cluster reset clears every flag,
  so the flags act only on debug resets.
- A hart reads unavailable from the start of a debug reset until it is released.

dmactive
~~~~~~~~

While dmactive is 0, the registers of the table take their reset values and writes other
than dmactive 1 are ignored. Their reset values are 0, except the constant fields and sbcs
sbaccess 2. havereset is kept. A write of dmactive 0 does not stop the command engine. If a
command is running, the module aborts the hart's program: the hart stops fetching, waits for
its outstanding requests and returns to halted. A system bus access in flight completes on the
bus and its result is dropped. dmactive reads 1 until the hart has reported and the bus access
has its response, and only then do the registers reset. Resets of a hart already in progress
(a debug reset sequence) continue.

Abstract commands
~~~~~~~~~~~~~~~~~

The only command is Access Register (cmdtype 0). Its fields are aarsize [22:20],
aarpostincrement [19], postexec [18], transfer [17], write [16] and regno [15:0].

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - cmdtype other than 0
     - cmderr 2, nothing runs
   * - transfer 1 and aarsize other than 2
     - cmderr 2, nothing runs
   * - transfer 1 and regno outside 0x0000 to 0x0FFF (CSRs) and 0x1000 to 0x101F (GPRs)
     - cmderr 2, nothing runs
   * - the hart named by hartsel is nonexistent, running, resuming or unavailable
     - cmderr 4, nothing runs
   * - a CSR that the hart does not implement, or a write to a read-only CSR
     - cmderr 3, no register changes
   * - an exception or an error response in the program buffer
     - cmderr 3 (see Debug mode)
   * - success
     - cmderr unchanged

With transfer 0, aarsize and regno are not checked. cmderr is only written when it is 0, so
the first error stays until the debugger clears it. A GPR read copies the register into data0,
a GPR write copies data0 into it, and a write to x0 has no effect. A CSR access has the
legality checks and side effects of csrrs with rs1 x0 (read) or csrrw (write) in M mode, so a
read of a read-only CSR succeeds and reads of counters and of mip return their live values.
dscratch0 and dscratch1 belong to the debugger. With aarpostincrement 1, regno is incremented
when the command completes with cmderr 0. With postexec 1, the program buffer runs after the
transfer.

The module turns a command into a program of 16 words, the program area, which the hart
fetches in debug mode at window offset 0x8_3800 to 0x8_383F. Word 0 holds the transfer (a nop
with transfer 0), word 1 an ebreak (a nop with postexec 1), words 2 to 9 progbuf0 to progbuf7,
and words 10 to 15 ebreak, so progbuf7 is followed by an implicit ebreak (impebreak 1). The
transfer uses ``csrw ddata0, xN`` and ``csrr xN, ddata0`` for GPRs and, for CSRs, one of two
instructions in the custom-0 opcode that exist in debug mode only (rd and rs1 are zero and
bits [31:20] hold the CSR number): funct3 1 moves ddata0 to the CSR and funct3 2 moves the CSR
to ddata0. Both are illegal instructions outside debug mode. ddata0 and ddata1 (CSRs 0x7C0
and 0x7C1) receive data0 and data1 when the command starts, and data0 and data1 take the
hart's ddata0 and ddata1 when its program ends, normally or with an exception.

busy is 1 from the cycle the command is accepted until the hart's program has ended and every
request it issued has been answered. Only one command runs in the cluster at a time. While busy
is 1, a write to command, abstractcs or abstractauto, and a read or write of data0, data1 or a
progbuf word, sets cmderr 1 if it is 0 and is otherwise ignored (a read returns the current
value). With abstractauto, an access to data0 or data1 whose autoexecdata bit is set, or to a
progbuf word whose autoexecprogbuf bit is set, runs the last command again after the access,
unless cmderr is not 0 or busy is 1 (then cmderr 1 is set as above and nothing runs). A write
to command while cmderr is not 0 is ignored.

Debug mode
~~~~~~~~~~

A hart enters debug mode for the causes below and reports halted when every older instruction
has completed: outstanding loads, store acknowledgements and every vector instruction already
passed to its vector unit. Entry flushes the instruction at dpc and everything younger. A
divide in execute is abandoned, as it is for an interrupt, so dpc is the divide and it runs
again in full after the resume. An older vector access that traps is taken first, and the hart then halts
at the first instruction of the handler.

.. list-table::
   :header-rows: 1

   * - dcsr.cause
     - Cause
     - Priority
     - dpc
   * - 2
     - Trigger with action 1 (before the instruction or access)
     - 4 (highest)
     - The matching instruction
   * - 1
     - ebreak or c.ebreak with dcsr.ebreakm (M mode) or dcsr.ebreaku (U mode) set
     - 3
     - The ebreak
   * - 5
     - Halt on reset, at the end of a debug reset
     - 2
     - BOOT_ADDR
   * - 3
     - haltreq
     - 1
     - The next instruction to execute
   * - 4
     - Step, after one instruction
     - 0
     - The next instruction to execute

haltreq is taken like an interrupt of higher priority than every interrupt, at the instruction
in execute, before that instruction's own exception or trigger of action 0, and it completes a
WFI, so dpc then points after the WFI. A hart still waiting for its FETCH_EN bit halts at once
with dpc at BOOT_ADDR, and resuming it starts it at dpc whatever its FETCH_EN bit. An interrupt
that is pending in the cycle of the halt stays pending. A halt in WFI does not change the
hart's event bit.

In debug mode the hart runs in M mode. MPRV applies to data accesses only when dcsr.mprven
is 1. Interrupts are not taken, triggers do not match, mcycle and minstret do not count, and
the instructions are not retired instructions of the program (tri_ctrl's retired counter
leaves them out). WFI is a no-op and dret is an illegal instruction. ebreak ends the program.
An exception ends the program with cmderr 3 and changes no CSR (mepc, mcause, mtval,
mstatus, dpc, dcsr, vstart, vl). A faulting scalar instruction writes no register. A vector
load that faults at element i has already written elements 0 to i-1 of its destination, as it
would before a vector trap, and the rest of the destination is unchanged. Because vstart is not
written, the debugger must treat the whole destination group as changed. An error response to a debug-mode load, store, AMO or vector access
ends the program with cmderr 3 once every request has been answered. It does not set mip bit
16, ERR_STATUS, BUSERR_ADDR or irq_host_err. A debug-mode read of a scratchpad word with a
single-bit or double-bit error is not reported either: the ECC counters and ERR_STATUS bits 0
and 1 keep their values. Debug-mode requests carry a marker in their tag for this. Program-buffer loads, stores, AMOs, fences and
vector instructions use the normal paths and ordering rules, and FENCE.I invalidates the tile
cache. A debug-mode fetch outside the program area is an instruction access fault. The
program area is fetched over the debug link, never through the tile cache.

On a resume, the hart restores the privilege mode from dcsr.prv and continues at dpc. With
dcsr.step 1 it runs exactly one instruction and halts with cause 4 at the next instruction,
which is the first instruction of the trap handler when the instruction traps. During a step,
interrupts are taken only if dcsr.stepie is 1 (the interrupt trap then counts as the step and
the hart halts at the handler). A stepped WFI is a no-op and leaves the event bit alone. A
trigger with action 1 on the stepped instruction halts before it with cause 2, and an ebreak
with the matching ebreakm or ebreaku halts at the ebreak with cause 1.

.. list-table:: Debug CSRs (accessible in debug mode only; elsewhere an illegal instruction)
   :header-rows: 1

   * - CSR
     - Name
     - Fields
   * - 0x7B0
     - dcsr
     - debugver 4, ebreakm [15], ebreaku [12], stepie [11], stopcount [10] reads 1, stoptime
       reads 0, cause [8:6] (read only), mprven [4], nmip 0, step [2], prv [1:0] (0 or 3;
       any written value other than 0 gives 3). Other fields read 0. Reset: prv 3, the
       rest 0 but the constants
   * - 0x7B1
     - dpc
     - Read and write, bit 0 reads 0
   * - 0x7B2, 0x7B3
     - dscratch0, dscratch1
     - Read and write
   * - 0x7C0, 0x7C1
     - ddata0, ddata1
     - Read and write, the command's data words

Triggers
~~~~~~~~

Each hart has four triggers of type mcontrol6 (``TRI_NUM_TRIGGERS``). The trigger CSRs are
accessible in M mode and in debug mode.

.. list-table::
   :header-rows: 1

   * - CSR
     - Name
     - Fields
   * - 0x7A0
     - tselect
     - 0 to 3. A written value above 3 keeps the old value
   * - 0x7A1
     - tdata1
     - Type 6 (mcontrol6): dmode [27], hit0 [22], select [21] reads 0, size [18:16] reads 0,
       action [15:12] (0 or 1, any other value gives 0), chain [11] (reads 0 in triggers 1
       and 3), match [10:7] (0 equal, 1 NAPOT, 2 greater or equal, 3 less than, any other
       value gives 0), m [6], u [3], execute [2], store [1], load [0]. uncertain, hit1, vs,
       vu, uncertainen and s read 0. A write with a type other than 6 makes the trigger
       disabled, type 15 (0xF000_0000 with the written dmode, which only debug mode can set).
       Reset: type 15
   * - 0x7A2
     - tdata2
     - The compared address
   * - 0x7A3
     - tdata3
     - Reads 0, writes ignored
   * - 0x7A4
     - tinfo
     - 0x0100_8040 (version 1, types 6 and 15), read only
   * - 0x7A5
     - tcontrol
     - mpte [7], mte [3]

A trigger with dmode 1 can be written only in debug mode. Writes from M mode are then
ignored, and a debug-mode write of dmode 0 to a trigger whose successor has dmode 1 clears
chain. A write of dmode 0 by M mode to a trigger whose successor has dmode 1 also clears
chain. A trigger matches when it is enabled for the current mode (m for M mode, u for U mode,
for data accesses too, whatever MPRV),
for the kind of access (execute on the instruction's PC, load on a load, LR or AMO address,
store on a store, SC or AMO address), and its compare holds against tdata2: equal, NAPOT
(the address equals tdata2 outside the mask formed by the trailing ones of tdata2 and one more
bit), greater or equal, or less than (unsigned). The data address is the byte address that the
instruction computes, whatever the access size, so an equal match on a byte inside a word
access does not fire (Spike fires on any byte of the access). A trigger with chain 1 fires only
together with its successor (0 with 1, 2 with 3), when both match the same kind of access, and
the pair takes the action of the successor. Triggers
act before the instruction executes or its request leaves the hart, so memory is unchanged.

- Action 0 raises a breakpoint exception (mcause 3) with mtval holding the matching address
  (the PC for execute, the data address for load and store). In M mode it fires only while
  tcontrol.mte is 1. Every trap into M mode copies mte to mpte and clears mte, and mret copies
  mpte back to mte.
- Action 1 enters debug mode with cause 2 and dpc at the instruction.
- When an execute match and a data match of the same instruction fire, the execute match is
  taken. A trigger of action 0 ranks with the instruction's other exceptions as the privileged
  specification orders them (an execute breakpoint above every fetch fault, a load or store
  breakpoint above misaligned and access faults).
- hit0 is set in every trigger of the firing chain when its action is taken.
- Vector memory accesses do not match load or store triggers. A vector instruction matches
  execute triggers on its PC only. This differs from Spike, which matches vector element
  addresses.
- Triggers do not match in debug mode.

System bus access
~~~~~~~~~~~~~~~~~

System bus accesses go out on the AXI master with ID 8 as single-beat INCR transfers of 1, 2
or 4 bytes (sbaccess 0, 1 or 2), with AxCACHE 0b0010 and AxPROT 0b001. Write data is placed in
the byte lanes of the address, and read data is taken from them and zero-extended into sbdata0.
Every address goes to the AXI master, including the cluster's own window, which the access
reaches only if the SoC routes it back to the slave port. One access is outstanding at a time.

- A write of sbaddress0 with sbreadonaddr 1 starts a read. A write of sbdata0 starts a write
  of its value. A read of sbdata0 with sbreadondata 1 returns the current value and then starts
  a read.
- With sbautoincrement 1, sbaddress0 increases by the access size after every access that
  completes without error.
- sbbusy is 1 from the start of an access until its response. A write of sbaddress0 or
  sbdata0, or a read of sbdata0, while sbbusy is 1 sets sbbusyerror and is otherwise ignored
  (the read returns the current value).
- No access starts while sbbusyerror is 1 or sberror is not 0.
- An access that cannot start sets sberror: 4 for sbaccess 3 or 4, 3 for an address not
  aligned to the size. A response of DECERR sets sberror 2 and SLVERR sets 7. sberror 1 is
  never set.
- After a system bus write, the module invalidates the four tile caches before the next
  resume of any hart reaches it.

Debug reset
~~~~~~~~~~~

dmcontrol.ndmreset resets every hart: its core, vector unit, load-store unit, triggers and
debug CSRs. The tile caches are invalidated. The debug module, banks, crossbars, network, DMA,
AXI ports, tri_sync and tri_ctrl keep running and keep their state, so FETCH_EN and BOOT_ADDR
are kept, and barriers and event flags are not reset. Software restarted by a debug reset
initialises the barriers it uses.

A write of ndmreset 1 starts a sequence that runs to its end even if ndmreset is cleared at
once. Every hart stops at an instruction boundary, issues nothing more and waits until every
outstanding scalar and vector request has its response (the responses are discarded). A hart
that runs a command is stopped the same way, the command ends with cmderr 4 if cmderr is 0,
and busy falls once the hart has stopped. When all 16 harts have stopped, they are held in
reset for at least ``TRI_DBG_RESET_CYCLES`` (16) cycles and until ndmreset is 0, and are then
released together. ndmresetpending and every hart's unavailable bit read 1 from the write until
the harts are out of reset, and havereset is then set for every hart. A write of ndmreset 1
during a sequence has no further effect. A hart whose FETCH_EN bit is set starts at BOOT_ADDR
again. A hart whose halt-on-reset flag is set halts before its first instruction, with cause 5
and dpc at BOOT_ADDR, whatever its FETCH_EN bit. resumereq and commands for unavailable harts
are ignored and set cmderr 4 respectively.

Outcomes when debug operations meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - haltreq in the cycle the instruction in execute raises an exception
     - The halt wins: no trap is taken and dpc is that instruction
   * - haltreq in the cycle an interrupt becomes pending
     - The halt wins and the interrupt stays pending
   * - haltreq in the cycle a trigger of action 1 matches
     - The trigger wins (cause 2)
   * - haltreq in WFI
     - WFI completes, dpc after it, event bit unchanged
   * - haltreq with an older vector access that traps
     - The vector trap is taken, the hart halts at the handler's first instruction
   * - haltreq with loads, stores or vector instructions outstanding
     - The hart reports halted once all of them have completed
   * - haltreq during a divide
     - The divide is abandoned and dpc is the divide
   * - haltreq and resumereq in one write
     - resumereq is ignored
   * - A command or an access to data or progbuf during busy
     - cmderr 1, ignored
   * - dmactive 0 during a command
     - The program is aborted and the hart returns to halted; dmactive reads 1 until it has
       reported. A completion or fetch from a hart other than the running one is dropped
   * - ndmreset during a command
     - The program is stopped, cmderr 4, busy falls when the hart has stopped
   * - A hart load or store to 0x8_3000 to 0x8_3FFF
     - Access fault, as for the reserved range (cmderr 3 in debug mode)
   * - A fetch of the program area outside debug mode
     - Instruction access fault, as for any fetch inside the window

Memory ordering and outcomes
----------------------------

These rules hold for every source: a hart's scalar port, a hart's vector load-store unit, the
host port and each DMA channel.

- Requests from one source to one word are performed in issue order, and their responses
  return in issue order.
- Every request gets exactly one response, stores included. A store is acknowledged when the
  bank has accepted it, and every later access from any source sees it.
- Requests from different sources to one word are performed in the order the bank grants
  them. That order is free, within the latency bound below.
- Requests from one source to different words complete in any order.
- An AMO is performed atomically at the bank. An LR sets the hart's reservation on the word,
  and an SC succeeds exactly when that reservation is still valid. Any write to a word, from any
  source, including AMOs and successful SCs, clears every reservation on that word. Every SC,
  successful or not, clears the hart's reservation. Traps, interrupts and debug mode leave a
  reservation in place.
- A hart's scalar accesses are performed in program order with respect to its own earlier
  overlapping accesses. FENCE waits until every earlier access of the hart is acknowledged.

Scalar and vector accesses of one hart
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Scalar and vector accesses of a hart keep program order for overlapping bytes. A younger
  scalar load waits only while it overlaps a pending older vector store. For an indexed store
  the overlap is checked against the element addresses, not the whole window.
- A younger scalar store, AMO, LR, SC or register access waits before issue until every older
  vector access of the hart has been checked, so a trap at element i never follows a
  performed younger side effect. A checked access is reported free of faults, or its fault is
  taken as a trap (Vector memory accesses, below). An access that passed the fast check (Vector
  memory accesses, below) is free of faults from the start.
- An AMO, LR or SC with the rl bit set waits, as FENCE does, until every older vector access
  of the hart has been acknowledged, every instruction in flight in the load-store unit
  included.
- A vector access starts only after the hart's older scalar accesses are acknowledged.

Vector memory accesses
~~~~~~~~~~~~~~~~~~~~~~

Vector loads and stores reach the scratchpad only. A unit-stride, strided or segment access
(fault-only-first loads excepted) first takes the fast check on its whole byte range, the
lowest to the highest byte of elements vstart to vl - 1 with all their fields, whatever the
mask. vl and vtype are those written by the closest older vsetvl, never an earlier value. The
access passes when all of these hold:

- the base address, and for a strided access the stride, are multiples of the element size,
- the range does not wrap around the address space,
- the whole range lies in the scratchpad part of the window, and
- with PMP built in, the lowest-numbered PMP entry that overlaps the range contains all of it
  and grants the access, or, for an access made at M privilege (after MPRV), no locked entry
  overlaps the range. With ENABLE_PMP=0 this term always holds.

An access that passes cannot fault, and younger instructions retire without waiting for it.
It is performed under the PMP and region state of its check: a pmpcfg, pmpaddr or mstatus
(MPRV) write that follows it in program order does not change it. An access with no element
in its range passes.

Indexed accesses, fault-only-first loads and accesses that fail the fast check are checked
element by element, in element order, each element before its request is sent, and younger
instructions retire only after the check is done:

- An element whose address is not a multiple of its size raises address-misaligned (mcause 4
  for a load, 6 for a store).
- An element with a byte outside the scratchpad (the register block, the reserved range or
  outside the window) or denied by PMP raises an access fault (mcause 5 or 7).

On a fault at element i the elements before i are performed, vstart becomes i, mtval holds
the element's byte address and mepc the vector instruction, and no younger instruction has
executed before the trap. Most accesses are known to be free of faults before they start, because the core
checks their whole byte range at once (``core.rst``). Such an access never delays a younger
instruction, and the trap rules above are unchanged by it, since it cannot fault. A fault-only-first load that faults at an element i above 0 sets vl to i instead
and takes no trap. Masked-off and tail elements are not accessed and never fault. An
instruction started with vstart above 0 begins at element vstart.

The element check runs ahead of the requests of the access and of every older vector access, and
waits for none of them. tri_vec hands a vector memory instruction to the hart's load-store unit
in the cycle it enters tri_vec's queue, two cycles after it leaves execute, whatever older
vector instructions still wait there to issue. The unit checks the access at once and reports it
free of faults, or reports its first faulting element, at most 6 + n cycles after the hand-over.
n is the number of element steps from vstart to vl - 1: one per field of an active element, one
per masked-off element, and for a unit-stride access of one field with an aligned base one per
word (or per run of equal mask bits in a word), 128 at most. An indexed access adds one per
index register that holds only elements below vstart (every index register of elements 0 to
vl - 1 when vstart is at or past vl). Each cycle in which one of its mask or index register reads
waits adds one, whether for an older vector instruction that still has to write the register or
for its turn at the unit's read port, and so does each cycle in which the unit still answers a
probe raised before the hand-over. Apart from these waits, the first of which follows the older
instruction's progress when the register is loaded from memory, the report depends neither on
the traffic of the hart's other accesses nor on that of any other source.

The hart holds every younger instruction in execute while an older access is not yet checked, so
an access behind one is handed over only after that access's report. A vector load or store
takes none of tri_vec's dispatch credits, so it never waits in execute behind older vector
arithmetic. The hart keeps up to four vector memory instructions pending (Vector memory
instructions of one hart overlap, below), so a fifth waits in execute until the oldest is done.

The trap of a fault at element i, and the new vl of a fault-only-first load that trims, take
effect at that report. Elements 0 to i-1 may still be in flight then. They are performed, and
every younger access of the hart that overlaps them, scalar or vector, comes after them, as
the rules below say for any pending vector access. A FENCE waits for them, and a bus error on
one of them raises mip bit 16 when it arrives, which may be after the trap.

Elements of one instruction are performed in element order to any one word, and a segment's
fields in field order. Between different words the order is free, for ordered indexed
accesses too, because the scratchpad has no side effects. A unit-stride store whose active
elements cover all four bytes of a word writes that word as one full-word write. Strided,
indexed and segment stores send one request per element field. A vector load or store that gets an
error response (a double-bit error under a load, for example) completes, writes an undefined
value into a loaded element, leaves vstart unchanged and raises the hart's bus-error local
interrupt (mip bit 16) with the address recorded, as for a scalar access. This holds whether
or not the access passed the fast check.

Vector memory instructions of one hart overlap. Up to four are pending, from the cycle they
leave execute until they are done, and a fifth waits in execute. The hart's load-store unit
checks each as soon as it has it, and starts sending the requests of the next one once tri_vec
has issued it and the current one has sent its last request.
They are performed in program order for every word, in either order of load and store, and
their register writes are made in program order, so a younger load that writes a register
never writes it before an older load's last write to it. A younger vector load that
overwrites a register which an older vector instruction still reads (the data of a store, an
index group, or the data source of a vrgather) waits until that register has been read.

The vector unit returns the core's dispatch credit when an instruction issues to its unit, not
when it finishes, and loads and stores take none. Arithmetic behind up to four memory
instructions therefore issues and chains on their registers as their writes land. Several
readers and writers of one vector register can be in flight at once. Each reads the value left
by the youngest older writer and writes only after every older reader and writer is done with
that register, so the register values are those of program order. An instruction that ends early
(a trap at element i, a fault-only-first load trimmed to fewer elements, vl of zero) releases
every register it still holds when it ends. The trap rules above do not change.

Latency bound
~~~~~~~~~~~~~

Load-to-use is counted from the cycle a load is in execute to the cycle a dependent
instruction is in execute. It is 2 cycles to a bank of the hart's own tile and 5 cycles to a
bank of another tile, uncontended, when the dependent uses the loaded value as data. When the
dependent is a load, store or AMO that uses the loaded value as its address, the figures are 3
and 6 cycles, because the address is added and mapped in decode.

A scalar load or AMO from any hart completes within 40 cycles of the cycle its request is first
presented to the crossbar, whatever the other harts, vector units, DMA channels and host do, as
long as AGE_LIMIT is at least 40. The bound does not include the waits that the hart's own
program order imposes before the request is presented:

- a FENCE ahead of it, which waits until every older access of the hart is acknowledged;
- aq and rl ordering of AMOs, LR and SC, including the wait for older vector accesses;
- overlap with an older vector access of the hart, and the wait until older vector accesses
  are checked;
- an older vector load or store that waits in execute while four are pending, until the
  oldest of them is done;
- a CSR write ahead of it, which flushes the younger instructions;
- the hart's own two-request limit (both response slots busy).

Bulk requests (vector load-store units, DMA channels and host port) make progress under any
load. At each bank the words of the system node (DMA channels and host port) rank above the
bulk requests of the vector units, which are served round-robin among themselves. The system
node's words pass waiting vector requests at most BULK_AGE_LIMIT = 2 times in a row, a fixed
value. Counted in cycles in which the bank accepts a request, and from the cycle a request
heads its queue at the bank to the cycle before it is granted:

- a vector unit's request waits at most 7 x (BULK_AGE_LIMIT + 1) x (AGE_LIMIT + 1) - 1
  cycles, 860 with AGE_LIMIT 40, and at most 20 when no scalar request is pending;
- a DMA or host word waits at most 2 x (AGE_LIMIT + 1) - 1 cycles, 81 with AGE_LIMIT 40.

A bank refuses requests only in cycle t+2 of a read-modify-write accepted in t, so the wait in
clock cycles is at most twice these counts plus two.

These bounds also set the bulk throughput of a bank that scalar requests keep busy. A bank
with a scalar request pending in every cycle grants bulk once in every AGE_LIMIT + 1 ready
cycles (41 with AGE_LIMIT 40). A DMA transfer whose quads need such a bank then runs at that
bank's bulk share, because the words behind the waiting one on its lane, and the quads behind
them, wait too. Harts that wait for each other should use the barriers of tri_sync with WFI
rather than poll a scratchpad word.

A vector unit's request to a bank of another tile waits at the network link while scalar
requests of its tile hold all four lanes, and that wait has no bound in cycles. The vector
requests of a tile for one other tile share the link's free lanes in round-robin order. Once
the link has refused them for AGE_LIMIT cycles in which it had a credit, the request that has
waited longest takes the next lane that scalar traffic leaves free, ahead of vector requests
that arrived later.

Write buffering
~~~~~~~~~~~~~~~

A bank acknowledges a full-word write when it enters the bank's write buffer, and every
later read, from any source, returns it. When a full-word write is accepted while the bank
still has to write back the result of an earlier AMO or sub-word write to the same word, the
earlier result is never written over the newer write. The word then holds the newer write, and
the AMO's response still carries the value the AMO read.

SECDED
~~~~~~

With ENABLE_SECDED, every scratchpad word carries 7 check bits (Hsiao (39,32)). A read of a
word with a single-bit error returns the corrected value, counts in ECC_CE_COUNT and sets
ERR_STATUS bit 0. A read of a word with a double-bit error returns an error response, counts
in ECC_UE_COUNT and sets bit 1. An error response reaches a hart as the bus-error local
interrupt (mip bit 16) and the host port as SLVERR. A corrected word may be written back by
the bank, but never over data written after the read was accepted. A read-modify-write (AMO
or sub-word write) of an uncorrectable word returns an error response and leaves the word
uncorrectable. The read of a read-modify-write is counted and reported like that of a load.

After power-up the scratchpad contents and check bits are undefined, so software writes a word
before it reads it.

Reset
-----

rst_n resets the whole cluster, since there is one clock domain. Two resets are taken from it
at the cluster boundary:

- The port reset is asserted as soon as rst_n falls. While it is asserted, every AXI READY and
  VALID output and every interrupt output is low, and neither port takes a transfer.
- The internal reset resets every block. It is rst_n passed through a two-stage synchronizer,
  so it is asserted at the second rising edge of clk that samples rst_n low. Until then the
  blocks keep running behind the closed ports.

Both resets are held until the second rising edge of clk that samples rst_n high, and are
released together at that edge. In the cycle that starts at that edge, the slave port accepts
an address. The ports are never open while the internal reset is asserted.

rst_n must be held low for at least three rising edges of clk. A shorter pulse can close the
ports for up to two cycles and leave the blocks out of reset.

An AXI transfer that was in flight at either port when rst_n fell is abandoned: the cluster
never completes it, and the testbench must reset its side of the interconnect with the cluster.

Reset clears every register to the value in the tables, invalidates the tile caches, clears
every reservation and write FIFO and leaves every hart waiting for its FETCH_EN bit. The
scratchpad contents are not changed by reset, but a write that was waiting in a write FIFO when
the internal reset was asserted, or the result of a read-modify-write (an AMO, SC or sub-word
store) not yet written back, may be lost, although the request has been answered. The inputs
of every RAM change only at rising edges of clk, in reset as at any other time. Reset stops
both DMA channels where they are, and their descriptors are left as they were, DESC_STATUS
included.
