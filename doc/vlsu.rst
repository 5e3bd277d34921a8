Vector load-store unit (tri_vlsu)
=================================

Every hart has one tri_vlsu between its tri_vec and the tile crossbar. It takes vector loads and
stores from tri_vec in order, as they enter tri_vec's queue, reads the registers it needs,
checks and maps every element, sends word requests into the crossbar as bulk traffic and writes
load data back in element order. Consecutive instructions overlap: each is checked as soon as it
is accepted, while older instructions of any unit still wait or run, it starts once tri_vec has
issued it and the address sequencer has sent the last request of the one before, and up to four
instructions are accepted at once, sharing the 16 tags. Its ports are listed in ``units.rst``.
The rules the software sees are in ``interface.rst`` (Vector memory accesses).

Design
------

We split the unit into ten modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - tri_vlsu
     - Top. Holds the waiting instructions, the list of instructions in flight, the check
       stage and the request register, and sends the check, range and done reports
   * - tri_vlsu_decode
     - Access form, element sizes, field count, register group sizes and the element count
       (evl) from the encoding, vtype and vl
   * - tri_vlsu_operand
     - Reads v0 and the index registers into the check copies, and v0, the index registers
       and the store data registers into the sequencer's copies
   * - tri_vlsu_agen
     - Setup arithmetic for the byte range, the issue walker and the store data lanes
   * - tri_vlsu_walk
     - Element walker: the step register with its element, field and address, and the next
       step. Used twice, for the requests and for the checks
   * - tri_vlsu_precheck
     - Check walker of an unchecked access with its own instruction registers, setup and
       element check, and the step count that paces the issue walker
   * - tri_vlsu_check
     - Element check with the unit's ``tri_xbar_core_map`` and a ``tri_pmp``
   * - tri_vlsu_probe
     - Compares a scalar word with the held element addresses of the indexed accesses, in
       the sequencer and waiting, through two tri_vlsu_probe_slice compares
   * - tri_vlsu_rsp
     - Tags, response capture, reordering and register writes (section Responses), and the
       compare of a probe with the requests in flight

Instructions in flight
----------------------

tri_vec hands every vector memory instruction over in the cycle it enters tri_vec's queue, and
signals on ``s_issue`` when the instruction later leaves the head of that queue with a tag, in
the same order and never in the cycle of the hand-over. Every instruction takes the next of four
slots in turn, so the slot of the n-th instruction since reset is n mod 4, as tri_vec numbers
them. It waits in its slot's entry until it starts, with its encoding, rs1, rs2, vtype, vl and
vstart, and the entry notes its issue. ``s_req_ready`` is low while four instructions are
accepted and not yet done, and tri_vec never hands one over then, because the core never has
more than four vector memory instructions pending. Until an instruction is issued, the unit
reads only its mask and index registers, for its checks and the probe, and tri_vec grants those
reads once no older instruction, issued or still queued, has the register left to write.

In the cycle after it is accepted an instruction sends its first reports (Reports), and an
unchecked one is taken by the check walker, which we call launching it. The launch waits only
while the walker is still busy with an earlier instruction's checks or a probe uses the check
copies. The core sends nothing after an unchecked instruction until its check report, so at
most one instruction waits for its launch. The walker reads the instruction's mask and index
registers into the check copies, walks its element checks and sends its check report
(Checks). The entry then keeps the verdict, and the walker is free for the next instruction
whether or not this one has started. An instruction is therefore checked while any number of
older ones still wait in tri_vec or here, or send their requests, and no bank's traffic delays
its report.

The entry of the next slot in turn moves on into the sequencer, which we call starting it,
when all of these hold:

- tri_vec has issued it,
- its verdict is known, or the check walker runs on it, or it is launched in this cycle,
- the sequencer is free, or the instruction in it is released in this cycle,
- no instruction in flight has stopped at a fault, and
- no probe is raised or being answered, because the probe reads the copies that the start
  replaces.

The instruction in the sequencer is released in the cycle its last step leaves the sequencer
for the check stage, once its register reads are done and its range is reported. From then
on it lives only in its tags and in the list.

A started instruction's slot holds whether it was released and how many of its tags are still
in use (allocated and not yet retired, a load counting until its register write is granted).
The oldest slot reports done, to tri_vec (``m_done`` with ``m_done_slot``) and to the core
(``m_done_valid``) in the same cycle, when it was released (or stopped) and its count is
zero. Done is decoded from registers and comes in slot order, at most one per cycle.

Every tag carries its slot, and the register reads and writes carry the slot of their
instruction on ``m_rd_slot`` and ``m_wr_slot``, so tri_vec can keep each instruction's reads
and writes apart. Because tags are allocated in request order and tri_vlsu_rsp retires them
in that order, the register writes of all instructions in flight leave in program order.
Each instruction's writes are in element order, and no younger write to a register precedes
an older instruction's last write to it. A load and a store to the same word, in either
order, reach the bank in program order too, because they come from one source and requests
from one source to one bank are never reordered.

A step in the check stage or the request register carries its own slot and kind, so the
older instruction's last steps drain while the next instruction sets up behind them.

Forms
-----

The decoder reduces every encoding to a small set of fields. EEW is the width field, except
for indexed accesses, whose data uses SEW and whose width field gives the index size. The
field count is nf + 1. EMUL is EEW / SEW * LMUL and a fractional group takes one register.

.. list-table::
   :header-rows: 1

   * - Form
     - Element count (evl)
     - Element i, field f
   * - Unit-stride, fault-only-first
     - vl
     - rs1 + (i * fields + f) * EEW/8
   * - Strided
     - vl
     - rs1 + i * rs2 + f * EEW/8
   * - Indexed, ordered and unordered
     - vl
     - rs1 + index[i] + f * SEW/8, the index zero-extended from 8, 16 or 32 bits
   * - Mask (vlm.v, vsm.v)
     - ceil(vl / 8), EEW 8
     - rs1 + i
   * - Whole register
     - registers * 16 / (EEW/8), vl ignored
     - rs1 + i * EEW/8

Field f of element i sits in register vd + f * EMUL + (i * EEW/8) / 16, at byte
(i * EEW/8) mod 16. Whole-register and mask accesses are one field of contiguous bytes. Only
elements from vstart to evl - 1 with their v0 bit set (or unmasked) are accessed. Tail and
masked-off elements are neither accessed nor written.

Operand reads
-------------

The operand reader goes through one list per started instruction, one register per granted
read: v0 when the access is masked, then the index registers of elements 0 to evl - 1 (those
that hold only elements below vstart too), then for a store the data registers that hold body
elements. Data registers are read register by
register across the fields (register 0 of every field, then register 1), so the fields of the
first elements arrive first. A register is marked last unless it is read again later in the
list, which happens when v0 or an index register is also part of the store data.

For the checks, v0 and the index registers of an unchecked instruction are read a first time
at its launch, into the check copies (the mask and eight index registers), and a probe may
read those of a waiting indexed instruction again (Probe). None of these reads is marked
last, so the registers keep their values until the sequencer's own reads, and a check read of
a register always sees the value the sequencer reads later. The sequencer's reads of an
instruction wait until its check reads are done. ``m_rd_slot`` carries the slot of the
instruction whose register is read. The check reads and the sequencer's reads share the read
port and take turns, cycle by cycle, when both have a read to make, so a read that waits for
an older writer never holds up the other list for more than every other cycle.
``m_rd_reg`` and ``m_rd_slot`` may therefore change while ``m_rd_valid`` is high and not
granted.

Each register read lands in the unit's own copy (the sequencer's mask, eight index registers
and eight data registers, or the check copies) with a valid bit. The sequencer waits on the
valid bit of the register it needs, so a unit-stride store streams behind its reads, and a
younger instruction may overwrite the index registers of an indexed access once they are
read.

Sequencer and pipeline
----------------------

The sequencer works on steps. A step of a plain unit-stride access (one field and a base
aligned to EEW, including mask, whole-register and fault-only-first loads) covers the
elements from the current one up to the end of its word, the end of its register or evl,
whichever comes first. A load step also ends where the mask changes, so that one response
writes one contiguous run of register bytes, and a run of masked-off elements is skipped in
one step without a request. A store step sends every active byte of the word with its byte
enables. Every other form has one step per element and field, and a masked-off element is
skipped in one step.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Start
     - Decode of the waiting entry into the instruction registers. The first operand read is
       set up, and an access that is not indexed and starts at element 0 loads its first step
       from rs1
   * - Setup 1
     - vstart * stride into a register
   * - Setup 2
     - The product added to rs1
   * - Setup 3
     - The first step when vstart is above 0
   * - Step
     - The step register holds the element, field and address. The next address is one add
       away: the current address plus the step's bytes, the element address plus the element
       stride, or rs1 plus the next element's index from the index copy
   * - Check
     - Mapping of the step's address, the store data rotated into its byte lanes, the slot
       and kind of the step's instruction, whether the step is the one the check walker
       stopped at, and the tag allocation
   * - Request
     - The request register drives the crossbar with the mapped destination and index

Every request field, the destination and the index come from registers, and the step address
is a register before the mapper sees it. The add and the map are in separate stages.

Checks
------

Checked and unchecked accesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The core runs the fast check of unit-stride, strided and segment accesses itself, in execute
(``core.rst``), and hands the result over with the instruction on ``s_req_checked``, which
tri_vlsu samples with ``s_req_valid`` and ``s_req_instr``.

- ``s_req_checked`` 1: the access passed the core's fast check. tri_vlsu maps every step but
  does not check it, so the access never stops, and it sends a clean check report two cycles
  after it is accepted. The core does not wait for that report. A PMP or MPRV change that
  the core retires after such an access therefore never turns it into a fault.
- ``s_req_checked`` 0: indexed accesses, accesses that failed the fast check and
  fault-only-first loads. Every step is checked by the check walker as below, and the check
  report follows the last step or the first faulting one.

The unit has no fast check of its own.

Element check
~~~~~~~~~~~~~

Every step of an unchecked access is checked by the check walker, in element order, before
its request is sent. The check walker is a second tri_vlsu_walk with its own
``tri_vlsu_check``, its own copy of the instruction fields and its own setup of the address of
element vstart. It starts at the launch and takes the same steps as the issue walker, from
the check copies, one step per cycle, but it needs no tag, no store data, no crossbar ready
and no start. Its pace therefore depends only on its register reads and never on the unit's
own requests, on an older instruction's requests or on other traffic.

The two walkers count their steps. The issue walker may take step n only once the check
walker has found steps 0 to n clean, or has stopped at step n. With the check report, the
instruction's entry (or the sequencer, once it has started) takes the final count and whether
the walk stopped. A step that stopped the check walker moves into the check stage marked, and
from there it stops the instruction as below. No address is stored between the two walkers,
because the issue walker computes the same addresses again from registers with the same
values.

- An element whose address is not a multiple of its size is address-misaligned. A plain
  unit-stride access with a misaligned base is not packed, so its first active element
  carries the fault.
- An element whose word maps to the register block, the reserved range or outside the window
  (``TRI_DEST_REG`` or ``TRI_DEST_FAULT``), or which ``tri_pmp`` denies, has an access fault.

The first faulting step stops the check walker, in the cycle after it was checked, and the
check report carries its element index as vstart and the byte address of the faulting element
as tval (the first active element of a packed store step). A fault-only-first load that faults
at an element above 0 reports trim instead of a fault. The issue walker still sends the steps
before it, and the faulting step then stops the sequencer from the check stage, so nothing at
or after it is requested. Older steps are in the request register or in flight and complete,
and done follows once they are performed. Fields of a faulting segment element that come
before the faulting field are performed too, which the V extension allows.

Reports
-------

Every instruction sends one range, one check report and one done, each kind in program order.

.. list-table::
   :header-rows: 1

   * - Report
     - When
   * - m_range_valid
     - Always the whole address space (0 to 0xFFFF_FFFF), with the kind of the instruction.
       A unit-stride or strided access reports in the cycle after it is accepted, and the core
       keeps the range it computed itself (``core.rst``), so one whose range leaves the
       address space covers every address until it is done. An indexed access reports once
       its index registers are in the check copies, and from then on the core relies on the
       probe
   * - m_check_valid
     - A checked access two cycles after it is accepted. An unchecked access two cycles after
       the check walker took its last step or stopped (after its launch when it has no step),
       and not before its range, at most 5 + n cycles after its launch for n steps (below).
       Carries fault or trim with vstart, tval and misaligned
   * - m_done_valid, m_done
     - For the oldest instruction in flight, once it is released (or stopped with the check
       stage empty and its reads done) and every one of its tags is retired, never before its
       check report and range (at the earliest in the cycle of the check report). Both are
       decoded from registers and are not registered again

Reports of one kind never cross. An instruction accepted before an unchecked one reports
within two cycles, before the unchecked one can, and nothing is accepted after an unchecked
one until its check report. The unit relies on the core for the second rule (the core holds
every younger instruction in execute while an older one is unchecked), and the bound checker
asserts it. A stopped instruction blocks the next start until its done, but not the launch, so
the checks of the next instruction (the first of a trap handler, for example) go on.

Probe
-----

A probe from the core asks whether any accepted instruction still has to perform an access
that touches the scalar word w (for a scalar load, a store access). Three parts answer it
together:

- the request compare in tri_vlsu_rsp, in the first cycle of the probe: every tag in use
  whose response has not arrived and whose word is w (for a scalar load only store tags),
  and the step in the check stage. Every request of a released instruction is in one of
  these, and a request whose response has arrived is already performed at its bank;
- the scan of the instruction in the sequencer when it is indexed, has its index registers
  in the sequencer's copies and either it or the probe is a store, because its later
  elements are not requested yet;
- the scan of each waiting indexed instruction that has reported its range, where it or the
  probe is a store, from the check copies.

A scan compares w with the element addresses held in index copies and rs1. One index register
is compared per cycle, sixteen, eight or four elements at a time. An element of len bytes (the
fields times SEW/8) at address a touches w when 4w + 3 - a, taken modulo 2^32, is below
len + 3, so one subtraction per element covers a segment and an address that wraps. Only
elements from vstart to evl - 1 with their mask bit count. The instruction in the sequencer is
scanned first. The waiting instructions follow in slot order. The check copies hold the mask
and index registers of the instruction the check walker last took, so before the scan of
another waiting instruction the probe loads them again, once the walker has finished. Those
registers cannot have changed, because that instruction has not yet made its last read of
them.

The answer is a one-cycle pulse on ``m_probe_done``, hit when any part hits. It comes in the
cycle after the probe is first seen for a probe that needs no scan. The request compare is
registered in that first cycle. A scan of the instruction in the sequencer adds one cycle per
index register and one more, so the answer comes at most ten cycles after the probe is first
seen when no instruction waits, counted from the cycle after the sequencer's last index read
of that instruction. Each waiting indexed instruction adds two cycles and one per
index register, and, when the copies must be loaded again, one cycle per mask or index
register read, each of which may wait a cycle for its turn, and the rest of the check
walker's current walk. The probe ignores ``s_probe_valid`` in the cycle after an answer, while
the core drops the request it has just had answered.

Done releases every scalar access that waits on the instruction, so no probe is taken or
answered in a cycle with a done. A scan still running then ends without an answer, and a
probe that stays raised is taken again from the start. No instruction is launched or started
while a probe is raised or answered, so the copies and rs1 stay those of the scanned
instructions.

Requests
--------

A request carries tag ``{0, alloc_tag}``, source ``TRI_SRC_VLSU_BASE`` + ``hart_id``, the bulk
class, the store data in its byte lanes, the byte enables, the mapped index and READ or
WRITE. The unit issues in program and element order, one request per cycle while the crossbar
is ready and tri_vlsu_rsp has a tag, so requests to one bank keep that order across
instructions too.

Cycle costs
-----------

The request figures count from the cycle tri_vec issues the instruction (cycle 0), and the
reports from the cycle tri_vlsu accepts it. tri_vec issues an instruction at the earliest in the
cycle after the hand-over. With the sequencer free, the instruction starts in cycle 1. The
crossbar is always ready, register reads are granted at once and there is no mask.

.. list-table::
   :header-rows: 1

   * - Form
     - First request presented
     - Then
   * - Unit-stride load, vstart 0
     - cycle 4
     - one word per cycle
   * - Unit-stride store, or any masked access
     - cycle 5 (the data or v0 read comes first)
     - one word per cycle
   * - Strided, segment
     - cycle 4 (load) or 5 (store)
     - one element field per cycle
   * - Indexed
     - cycle 6, one cycle later when masked
     - one element field per cycle
   * - Any form with vstart above 0, not indexed
     - cycle 7
     - as above

A unit-stride or strided access reports its range in cycle 2 and a checked access its check
report in cycle 2. An unchecked access presents its first request later than the table says, by
one cycle because its issue walker waits for the check walker's first step, and by one cycle per
mask or index register, because the sequencer reads them again after the check reads. A
masked-off element costs one cycle, or one per run in a packed access. A packed load whose mask
has holes inside a word sends one request per run of active elements.

Behind a checked unit-stride or strided access, the next one waiting in its entry starts in
the cycle the last step of the current one leaves the sequencer. Its first step follows in the
next cycle, so back-to-back checked loads of one register or more each keep one request per
cycle without a gap. An unchecked access releases the sequencer in the same way, because its
check walker is done before its issue walker. Done does not pace the unit: it only frees the
slot.

The check report of an unchecked access comes at most 5 + n cycles after its launch, where n
is the number of steps from vstart to evl - 1: one per active element field, one per
masked-off element, and for a packed access one per word or run. The worst case is a masked
indexed access or one with vstart above 0, whose first check waits three cycles for v0 and
the first index register or for the setup. Every index register read that holds no element
from vstart on (one below the register of element vstart, or any when vstart is at or past
evl) adds one, every cycle in which one of its mask or index reads waits for ``s_rd_grant``
adds one, and so does every cycle in which such a read waits its turn behind a read of the
sequencer. The requests, tags and responses of the access and
of the instructions in front of it do not enter the figure. The launch waits only for the
check walker to finish an earlier walk, which is bounded the same way, and for a probe that
uses the check copies. ``make unit-vlsu`` checks the figure with the responses held back
(cases ``held_*``).

Timing and size
---------------

The worst path runs from the probe word input through the subtraction of rs1 into a probe
slice's key register. The worst register-to-register path runs in the issue walker, from its
element register through the next element's index lookup and address add into its element
address register. The start of the next instruction follows the issue walker's fire decision
(the crossbar's ready, the tag count, the step count, the mask and index readiness) through
the release condition into the enables of the instruction registers and the operand reader.
The check walker's element check ends in its own verdict registers and does not reach the
issue walker in the same cycle. Done is decoded from the slot registers only.

.. list-table:: ``make synth BLOCK=tri_vlsu FLOW_CORES=2`` (ASAP7, 3.0 ns), on 4f50546
   :header-rows: 1

   * - Result
     - Value
   * - Setup slack, slow corner (WC)
     - 979.2 ps (1722.3 ps at BC)
   * - Worst register-to-register path, WC
     - issue walker element to its element address, 1166.6 ps slack
   * - Hold slack
     - 47.8 ps at WC, 3.2 ps at BC
   * - Standard cells
     - 66,596, of which 7,152 flops
   * - Area
     - 8,469 um2

The unit had 56,220 cells on 4408cc5, with one check walker that followed the sequencer. The
check copies, the waiting entries with their second decoder, the second probe slice and the
check walker's own instruction registers and setup add about 10,400, net of the range
arithmetic that the unit no longer has.

Responses
---------

tri_vlsu_rsp takes the responses of the unit's requests, which come back in any order and
several in one cycle, and turns them into register writes in request order. It holds one entry
per tag. The front end allocates the tags in order around the circle of 16, one in each cycle
at most, and loads the request with the tag into its output register in the same cycle. The
entry then holds the placement of the access and the slot of its instruction until its
response has been written. Tags of up to four instructions are in use at once.

.. list-table:: Entry of one tag
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - load
     - 1
     - The response data is written back (a store is only acknowledged)
   * - reg
     - 5
     - Register written
   * - reg_offset
     - 4
     - First register byte written
   * - word_offset
     - 2
     - First byte of the response word that is used
   * - bytes
     - 3
     - Number of contiguous bytes, 1 to 4
   * - reg_last
     - 1
     - Last write of the register by this instruction
   * - slot
     - 2
     - Slot of the instruction
   * - addr
     - 30
     - Word address, reported on a bus error and compared with a probe
   * - done
     - 1
     - The response has arrived
   * - data, err
     - 32, 1
     - Response word and error flag

.. list-table:: tri_vlsu_rsp ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - alloc_ready
     - out
     - 1
     - Registered. Fewer than 16 entries are in use
   * - alloc_tag
     - out
     - 4
     - Tag of the next allocation, the next one in sequence
   * - alloc_valid
     - in
     - 1
     - An entry is allocated for a request with tag ``alloc_tag``. Only while ``alloc_ready``
   * - alloc_load, alloc_reg, alloc_reg_offset, alloc_word_offset, alloc_bytes, alloc_reg_last,
       alloc_slot, alloc_addr
     - in
     - 1, 5, 4, 2, 3, 1, 2, 30
     - Entry fields as in the table above
   * - s_mem_rsp_valid, s_mem_rsp
     - in
     - 24, 24 x ``TRI_RSP_W``
     - Response lanes, never refused. The entry is selected by the low four tag bits
   * - m_wr_valid / s_wr_grant
     - out / in
     - 1
     - Register write of one load entry, held until granted
   * - m_wr_reg, m_wr_data, m_wr_be, m_wr_last, m_wr_slot
     - out
     - 5, 128, 16, 1, 2
     - Register, data, byte enables, ``reg_last`` and slot of the entry
   * - store_free_valid, store_free_slot
     - out
     - 1, 2
     - A store entry of that slot retires in this cycle (decoded from the head entry)
   * - probe_word, probe_store
     - in
     - 30, 1
     - Word and kind of the core's probe
   * - probe_match
     - out
     - 1
     - An entry in use whose response has not arrived holds the probe word (for a load probe,
       a store entry). Combinational
   * - empty
     - out
     - 1
     - Registered. No entry is in use and no write is waiting
   * - buserr_valid, buserr_addr
     - out
     - 1, 32
     - An entry with an error response retired, and the byte address of its word

Operation
~~~~~~~~~

We register the 24 response lanes first. In the next cycle each entry compares its tag with the
tag of every valid lane and takes the word of the lane that matches. Tags are unique while in
flight, so at most one lane matches an entry, and an AND-OR of the 24 lanes selects the word
without priority logic. Any number of responses, up to the 16 in flight, can be taken in one
cycle.

The head pointer walks the entries in tag order and retires one entry per cycle as soon as its
response is there. A load entry moves into the write register, which presents it on
``m_wr_*`` until ``s_wr_grant``. The write register is refilled in the cycle of the grant, so
loads stream at one write per cycle while the grant stays high. A store entry retires without
a write and does not wait for the write register. A retired entry frees its tag, and
``alloc_ready`` rises in the next cycle.

The write places the used bytes of the response word at the register bytes of the entry. Byte
j of the register takes byte (j - reg_offset + word_offset) mod 4 of the word, so the word is
rotated by (word_offset - reg_offset) mod 4 bytes and repeated across the four slots of the
register, and ``m_wr_be`` enables ``bytes`` bytes from ``reg_offset``. Bytes that are not
enabled carry copies of the word.

.. list-table:: Response pipeline
   :header-rows: 1

   * - Cycle
     - Work
   * - t
     - Response on a lane
   * - t+1
     - Lane registers, tag compare and capture into the entry
   * - t+2
     - The entry is done and can retire into the write register (a store leaves here)
   * - t+3
     - ``m_wr_valid`` at the earliest

``empty`` and ``alloc_ready`` are registers computed from the next count of entries in use and
the next state of the write register. ``empty`` therefore falls in the cycle after an
allocation, and rises in the cycle after the last store retired or the last write was granted.
The front end counts each slot's tags in use from the allocations, ``store_free_*`` and the
granted writes with ``m_wr_slot``, and raises done for the oldest slot once its count is
zero.

Bus errors
~~~~~~~~~~

A response with ``err`` set is captured like any other, and a load writes whatever data came
back. When the entry retires, ``buserr_valid`` pulses for one cycle with the byte address of
the entry's word. The reports come in tag order, at most one per cycle, and at the latest in
the cycle in which the count of the entry's slot reaches zero, so the core sees the bus
error no later than that instruction's done report.

Timing and size
~~~~~~~~~~~~~~~

Every output of tri_vlsu_rsp is a register, and the only inputs that reach logic in their own
cycle are the allocation fields (into the entry registers) and ``s_wr_grant`` (into the head
pointer, the entry valid bits and the write register enable). The capture runs from the lane
registers, and the retire path is a 16-way select of the head entry and the byte rotation.

.. list-table:: ``make synth BLOCK=tri_vlsu_rsp`` (ASAP7, 3.0 ns)
   :header-rows: 1

   * - Result
     - Value
   * - Setup slack, slow corner (WC)
     - 2142.6 ps
   * - Worst register to register path
     - head pointer to the bus error address, 2418.9 ps slack
   * - Hold slack, fast corner (BC)
     - 23.2 ps
   * - Standard cells
     - 22,073, of which 2,293 flops
   * - Area
     - 2,799 um2

The table was measured before the slot field, the used bits and the probe compare were
added to the entries, and ``make synth BLOCK=tri_vlsu_rsp`` was not run again since. Most of
the area is the capture, 16 entries by 24 lanes by 33 bits of AND-OR, about 40% of the whole
unit. The lane
registers add 888 flops and one cycle of latency. They end the path that starts at a bank
response and passes the crossbar's source compare, which the four units of a tile share, so
the capture starts from flops.

Verification
~~~~~~~~~~~~

Two bound checkers watch the responses. ``tri_vlsu_rsp_checker`` sits on tri_vlsu_rsp
(allocation rules, one response per tag, entry count, empty, write hold). ``tri_vlsu_checker``
sits on tri_vlsu and sees its ports and the tag allocation with its slot. It holds the
request while ``m_mem_req_ready`` is low, reuses a tag only after its entry retired, issues
tags in sequence, accepts one response per request and none for a tag not in flight, writes
the loads in tag order with the data and slot of their responses, and reports the done of a
slot only after the last response, the last write and the last bus error of that slot's
tags. Every property is a single clocked expression, so a formal tool can read both
checkers.

``make unit-vlsursp`` runs tri_vlsu_rsp alone against a model in the testbench, with both
bound checkers (``tri_vlsu_rsp_checker`` and ``tri_vlsu_checker``, the latter fed with each
allocation as its request). The model draws the placement, data and error of every access at
allocation and computes the expected writes and bus errors from them.

.. list-table:: Unit test cases
   :header-rows: 1

   * - Case
     - Stimulus
     - Checked
   * - random_order
     - 3000 accesses, 70% loads, random delays of 1 to 30 cycles, up to 24 lanes per cycle,
       grant 70% of cycles, 5% errors
     - Every write (register, enabled bytes, data, last) in order, writes held while not
       granted, bus error addresses in order, tags in sequence, empty
   * - all_lanes
     - 20 rounds of 16 accesses held back and then answered in one cycle on 16 lanes
     - As above, and 16 tags in flight with ``alloc_ready`` low
   * - backpressure
     - 800 loads with the grant in 15% of cycles
     - As above
   * - stores_errors
     - 800 accesses, 80% stores, 40% errors
     - As above
   * - stream
     - 400 loads answered in order after 9 cycles, grant always high
     - 400 writes in 400 consecutive cycles

``make formal-vlsu-rsp`` (outside CI) reads tri_vlsu_rsp and its checker into SymbiYosys. The
checker's rules on the inputs (allocation only while ready, legal byte counts, responses only
for waiting tags and one per tag) become assumptions, and its other properties stay
assertions. A bounded check of 22 cycles, enough to fill all 16 entries, finds no failing
assertion, and three covers reach a full unit, a write after it was full and ``alloc_ready``
rising again. The bound is not a proof for longer runs. The last run, on commit 1ce45ff,
passed the bounded check and the covers in 140 s.
