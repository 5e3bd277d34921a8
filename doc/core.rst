tri_core design note
====================

tri_core is an in-order RV32IMAC hart with Zicsr, Zifencei and Zicntr, machine and user
modes, an 8-region PMP and the core side of Zve32x (decode, vector state, vset instructions and
dispatch to tri_vec). It has five stages (fetch, decode, execute, memory, writeback).
Instructions advance together, and only fetch, decode and execute can stall, so an instruction
that leaves execute in cycle t is in writeback in t+2. Every exception is known before an
instruction leaves execute, which is where traps are taken. The ports are fixed in
``units.rst``.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Fetch
     - Line buffer, alignment of 16-bit and split instructions, BHT and BTB lookup, expansion
       of compressed instructions, fetch-to-decode register
   * - Decode
     - Decode, vector legality, register read and bypass, load and store address, branch and
       JAL target, window, alignment and PMP checks, scoreboard, SC address compare, overlap
       with pending vector accesses, stride product of a strided vector access
   * - Execute
     - ALU, branch compare and redirect, CSR access, vset instructions, traps and interrupts,
       first multiplier stage, divider, data request from the decode flops, WFI wait, vector
       credits and ordering holds, byte range and fast check of a vector access
   * - Memory
     - Second multiplier stage, local load response
   * - Writeback
     - Register write, vector dispatch, trace

File layout:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``tri_core``
     - Decode stage, pipeline registers, execute control, trace wires
   * - ``tri_core_hazard``
     - Operand bypass, load scoreboard, interlocks and the busy rd of a vector scalar result
   * - ``tri_core_fetch``
     - Line buffer, alignment buffer, BHT, BTB, line requests
   * - ``tri_core_rvc``
     - Compressed instruction expander
   * - ``tri_core_decode``
     - Instruction decoder
   * - ``tri_core_regfile``
     - 31 registers, two read ports, one retire, two late and one vector result write port
   * - ``tri_core_alu``
     - ALU and branch comparator
   * - ``tri_core_mul``
     - Two-stage multiplier
   * - ``tri_core_div``
     - Radix-2 divider, 34 cycles in execute
   * - ``tri_core_lsu``
     - Request presentation, response slots, LR address, late writes, bus error report
   * - ``tri_core_csr``
     - CSRs, trap entry and return, interrupts, counters, event bit
   * - ``tri_core_vdec``
     - Vector decoder and legality against vtype, vstart and mstatus.VS
   * - ``tri_core_vcfg``
     - vtype, vl, vstart, vxrm, vxsat, the vector CSRs and the vset instructions
   * - ``tri_core_vmem``
     - Pending vector memory instructions, their byte ranges, reports and faults
   * - ``tri_core_vcheck``
     - Fast check of a vector access range against the window and the PMP entries
   * - ``tri_pmp``
     - PMP check of one word (three copies: fetch low half, fetch high half, data)

Fetch
-----

Fetch starts in the cycle after ``fetch_enable`` is first seen high, at ``boot_addr``. The
fetch unit keeps the last 32-byte line it received and requests a line only when the next
instruction is not in it. At most one request is outstanding. A request that is not accepted
at once is held with its address. A line is used in the cycle it arrives, so a hit costs one
bubble per line change. A 32-bit instruction that starts in the last halfword of a line
keeps its low half in the alignment buffer while the next line is fetched.

Prediction uses a 64-entry BHT of 2-bit counters indexed by pc[6:1] and a 16-entry BTB
indexed by pc[4:1] with a full tag. The BTB holds taken branches, JAL and JALR. Branches are
resolved in execute, and a misprediction costs two cycles. An instruction that the BTB
predicted taken but that is not a jump (after the code changed) removes its entry.

``m_fetch_rsp_err`` marks every instruction taken from that line with an instruction access
fault. For a 32-bit instruction split across two lines, or across two words with a PMP
fault on the second, mtval is the address of the faulting half (pc or pc+2). FENCE.I pulses
``fence_i``, drops the line buffer and ignores any response to a request accepted before or
with the pulse, then refetches the next instruction.

Loads, stores and atomics
-------------------------

The address is computed in decode and registered, and execute drives ``m_data_req_*`` from
those flops. The base register is bypassed into the address adder only from flops (memory
and writeback results). A base register written by the instruction in execute, by a multiply
in memory, or by a pending load costs interlock cycles. The window, alignment and PMP checks
also run in decode, so a faulting access traps precisely without a request.

Data requests use two response slots, and the tag is the slot:

- Loads and full-word stores take one free slot.
- AMO, LR, SC and sub-word stores take both slots (tag 0) and answer on lane 0.
- A request that was presented and not accepted stays unchanged until it is accepted.
- The response frees the slot at the end of its cycle.
- FENCE and FENCE.I wait in execute until both slots are free.

Sub-word loads extract and extend their bytes from the returned word. A response with err set
does not trap. The core writes the returned data to rd as usual, sets mip bit 16 and pulses
``buserr_valid`` one cycle later with the word address of the request. If both lanes return an
error in one cycle, lane 0 is reported first and lane 1 in the next cycle.

The vector load-store unit reports its own error responses on ``m_vec_buserr_valid``. The core
sets mip bit 16 for them in that cycle as well and passes the address on to ``buserr_addr``,
one report per cycle:

- A vector report in a cycle without a scalar report is passed on in the same cycle.
- A vector report that meets a scalar one (lane 0, or lane 1 a cycle later) waits in a
  one-entry register and is passed on in the first cycle without a scalar report, so the
  scalar address is recorded first and the vector address after it.
- A vector report that arrives while an older one still waits replaces it. The older address
  is then never recorded, though mip bit 16 was set for it.

Load-to-use, counted from the load's execute cycle t to the dependent's execute cycle, is 2
for a response in t+1, because the response lane is bypassed into the decode operand flops
while the load is in memory. A remote response in t+4 gives 5. A dependent that uses the
loaded value as a load or store base waits one more cycle, for the register write.

Scoreboard
~~~~~~~~~~

The bypass network, the scoreboard and the interlocks are in ``tri_core_hazard``. Decode stalls an instruction that reads or writes the rd of a load, AMO, LR or SC in
execute or pending in a slot (RAW and WAW). A read waits only until the response lane is
valid, because the lane is bypassed. Two pending accesses never have the same nonzero rd.

LR and SC
~~~~~~~~~

The core keeps the word address of its last LR, set when the LR request is accepted. An SC to
another address, or with no address kept, fails locally: it sends no request and writes 1 to
rd at retire. Every SC that leaves execute, successful or not, sent or not, clears the kept
address. An SC that traps (misaligned or access fault) leaves it unchanged.

Access faults
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Access
     - Cause
   * - Misaligned load or LR
     - 4
   * - Misaligned store, AMO or SC
     - 6
   * - Load or LR outside the window, at offset 0x8_3000 and above, or denied by PMP
     - 5
   * - Store, AMO or SC outside the window, at offset 0x8_3000 and above, or denied by PMP
     - 7
   * - AMO, LR or SC to the register block (0x8_0000 to 0x8_2FFF)
     - 7 (5 for LR)

Misalignment is checked before the access fault. mtval is the byte address.

CSRs
----

.. list-table::
   :header-rows: 1

   * - CSR
     - Behaviour
   * - misa
     - 0x4010_1105 (RV32 I M A C U), writes are ignored. V stays 0, as Zve32x is not the V extension
   * - mvendorid, marchid, mimpid, mconfigptr
     - 0
   * - mhartid
     - The ``hart_id`` input
   * - mstatus
     - MIE, MPIE, MPP (M or U, other values written as U), MPRV, TW, VS (all four values) and
       SD (VS is dirty). VS resets to Off. With ENABLE_VECTOR=0, VS and SD read 0
   * - mstatush, menvcfg, menvcfgh
     - 0
   * - mtvec
     - Direct (mode 0) and vectored (mode 1), bit 1 reads 0
   * - mie
     - Bits 3, 7, 11, 16 and 17 writable
   * - mip
     - MSIP (3), MTIP (7), MEIP (11) and DMA (17) follow the inputs. Bus error (16) is set by
       an error response or a CSR write of 1 and cleared only by a CSR write of 0
   * - mscratch, mepc, mcause, mtval
     - mepc bit 0 reads 0, mcause and mtval are fully writable
   * - mcounteren
     - CY, TM, IR
   * - mcountinhibit
     - CY, IR
   * - mcycle(h), minstret(h)
     - 64-bit counters. A CSR write wins over the increment of the writing instruction
   * - cycle, time, instret and their high halves
     - User access needs the mcounteren bit, and time reads the mtime input
   * - pmpcfg0-1, pmpaddr0-7
     - TOR, NA4 and NAPOT with a 4-byte grain and lock. W without R is written as neither.
       With ENABLE_PMP=0 they read 0 and every access is allowed
   * - pmpcfg2-15, pmpaddr8-63, mhpmcounter3-31(h), mhpmevent3-31, hpmcounter3-31(h)
     - Read 0, writes ignored (user access to hpmcounters is illegal)
   * - vstart, vxsat, vxrm, vcsr
     - User read and write. vstart keeps 7 bits, vcsr is {vxrm, vxsat}
   * - vl, vtype, vlenb
     - User read only. vlenb is 16

Any other CSR, a write to a read-only CSR and a machine CSR accessed from user mode raise an
illegal instruction. minstret counts an instruction when it leaves execute, so a CSR read
sees every older instruction counted. A CSR instruction that writes flushes the younger
instructions and refetches, so a change of MPRV, PMP or interrupt enables applies to the next
instruction.

Traps and interrupts
--------------------

Exceptions and interrupts are taken when the instruction reaches execute. The instruction is
not executed, mepc is its pc, and it reaches writeback as a trap record. mtval is the
instruction encoding for an illegal instruction (16 bits for a compressed one), the pc for
a breakpoint, the address for fetch and data faults and 0 otherwise. The legality of vector
encodings is described under Vector instructions.

An interrupt is taken when ``mip & mie`` is not zero and the hart is in user mode or
mstatus.MIE is set. The pending flag is registered, so an interrupt is taken one cycle after
it becomes pending, on the next instruction that reaches execute. An instruction whose data
request is presented and not yet accepted is not interrupted, and the interrupt is taken on the
instruction after it. Priority, highest first:

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
   * - 16
     - Bus error (sticky)
   * - 17
     - DMA completion (``irq_dma``)
   * - 11
     - External (``irq_external``)
   * - 3
     - Software (``irq_software``)
   * - 7
     - Timer (``irq_timer``)

The local interrupts rank above the standard ones, lowest number first. With vectored mtvec an
interrupt jumps to base + 4 x cause.

WFI and the event bit
---------------------

The event bit is set by ``event_pulse``. WFI waits in execute while no enabled interrupt is
pending (``mip & mie``, whatever mstatus.MIE) and the event bit is clear. ``event_pulse`` and
an enabled interrupt input release it in the same cycle, so the WFI retires two cycles after the
pulse. With the pulse at the core in a+2 of a barrier, the WFI retires in a+4.

- A WFI that completes clears the event bit, and a pulse that arrives while it is cleared
  sets it again (set wins).
- A WFI released by the pulse itself leaves the bit clear, since that pulse is consumed.
- A WFI that is interrupted does not complete and leaves the bit unchanged. mepc is the WFI,
  so it runs again after mret.
- WFI is legal in user mode unless mstatus.TW is set.

An interrupt that becomes pending while WFI waits lets the WFI retire. The interrupt is
then taken on the next instruction, with mepc pointing after the WFI.

Debug mode
----------

tri_core_debug holds the debug CSRs and a state machine with seven states: running,
entering, halted, running a program, draining after a program, stopping and stopped. The
debug module's view of these states and the link are described in ``debug.rst``.

- Entry is decided in execute. A trigger of action 1, an ebreak allowed by dcsr, haltreq and a
  finished step take the instruction in execute under the guards of an interrupt, flush it and
  everything younger without a trap, and record dpc and dcsr.prv. A hart that has not fetched
  yet enters at once with dpc at BOOT_ADDR, for haltreq or, in its first cycle out of reset,
  for its halt-on-reset flag.
- A divide in execute is killed by the entry as an interrupt kills it. dpc is then the divide,
  which starts again from its operands after the resume. The core case ``debug_divide`` halts
  the hart a few cycles into divides and checks dpc and the idle divider at each halt.
- The hart reports halted after two quiet cycles in a row: no older instruction left in memory
  or writeback, both load slots and the store counter empty, the vector memory tracker empty,
  tri_vec idle and no line fetch held or outstanding on either fetch path. The second cycle
  lets a vector error that is reported one cycle after its last response reach the program's
  exception flag.
- A command start loads ddata0 and ddata1, clears the fetch line buffer and redirects fetch to
  the program area. In debug mode the fetch unit sends line requests on the debug link instead
  of the tile cache, and a line still goes through the line buffer, so a program line costs one
  extra cycle over a cache hit.
- In a program, an exception flushes execute without a trap and starts the drain with the
  exception flag. An error response, a vector error, an abort or a stop does the same at the
  next instruction boundary. ebreak ends the program without the flag. Errors in debug mode
  never reach mip bit 16 or ``buserr_valid``. mret in a program behaves as in M mode.
- A vector load of a program that faults at element i has written elements 0 to i-1, as it
  does before a vector trap, and leaves the rest of its destination alone. The access cleared
  vstart when it left execute unchecked, and because every younger instruction waited for the
  check, tri_core_vcfg puts back the value it kept from that cycle. vl and vtype are not
  touched. The core case ``debug_vfault`` runs such a load with vstart 1 and reads the CSRs
  back.
- Every request of a program carries the debug marker, tag bit ``TRI_TAG_DEBUG_BIT``. The tile
  sets it on the core's requests from ``dbg_running``, and tri_vlsu sets it on its own from the
  same signal. A bank still answers a marked read of a word with a single-bit or double-bit
  error as usual, but leaves it out of tri_ctrl's ECC counters and error status. The marker
  comes back in the response tag, and the slot of a core response is still the low tag bit.
- The two CSR moves decode as CSR instructions whose source or destination is ddata0. They
  use the CSR unit's own legality checks and side effects, vector CSRs included.
- Trigger and debug CSR writes flush the younger instructions like every CSR write, so decode
  compares with the new trigger state.
- Step counts one instruction leaving execute, or one trap taken, after the resume. WFI in a
  program or a step completes at once without touching the event bit.
- While the hart is in debug mode, mcycle and minstret hold, the RETIRED and VECTOR events are
  low and the trace wires carry nothing, so commit monitors see only the program.
- Stop takes the instruction in execute like haltreq but ends in the stopped state, which
  lasts until the tile resets the hart.

Performance events
------------------

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - 0
     - Every cycle after fetch enable was seen
   * - 1
     - An instruction retired (writeback without trap)
   * - 2
     - A load request was accepted
   * - 3
     - A store request was accepted
   * - 4
     - An AMO, LR or SC left execute (including an SC that failed locally)
   * - 5
     - Execute holds a memory access or fence that cannot proceed, or decode waits on the
       scoreboard
   * - 6
     - 0 (the tile drives fetch misses)
   * - 7
     - A vector instruction retired (every OP-V encoding including the vset instructions, and
       vector loads and stores)

Vector instructions
-------------------

The core decodes every vector encoding, owns vtype, vl and vstart, executes the vset
instructions itself and passes every other legal vector instruction to tri_vec from writeback.
Nothing that leaves execute is flushed, so tri_vec only sees committed instructions.

Legality
~~~~~~~~

``tri_core_vdec`` checks each OP-V encoding in decode against the current vtype, vstart and
mstatus.VS. An encoding is an illegal instruction when any of these holds:

- mstatus.VS is Off, or the build has ENABLE_VECTOR=0. The vector CSRs are illegal then too.
- The encoding is not a Zve32x instruction (floating point, unassigned funct6, a reserved vm
  value, vf8 extensions, a whole-register move of other than 1, 2, 4 or 8 registers).
- vtype.vill is set, except for the vset instructions and the whole-register moves.
- A register group is not aligned to its EMUL, a widening or narrowing form runs at SEW 32 or
  LMUL 8, a masked instruction writes v0 as a data destination, or source and destination
  groups overlap where the V extension reserves it.
- vstart is not 0 for a reduction, vcpop.m, vfirst.m, vmsbf.m, vmsif.m, vmsof.m, viota.m or
  vcompress.vm. Every other instruction runs from vstart.

We chose an illegal instruction for every encoding that the V extension calls reserved. The
vector loads and stores (LOAD-FP and STORE-FP with widths 8, 16, 32 and 64) are decoded with
their own rules (EEW, EMUL, fields, alignment). The core parameter ENABLE_VLSU (1 by default)
makes them legal and turns on the ordering logic below. With ENABLE_VLSU=0 they are illegal.
The tile sets it to ENABLE_VECTOR, so the build without vector units has no ordering table.

A vector instruction in decode waits one cycle behind a vset in execute, so that it is checked
against the new vtype. A vector instruction in execute clears vstart as it leaves, and decode
checks the instruction behind it against vstart 0.

Configuration
~~~~~~~~~~~~~

vsetvli, vsetivli and vsetvl execute in the ALU slot of execute and write the new vl to rd at
retire. They clear vstart.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - vsew above 32, vlmul 100 or 101, SEW above LMUL x 32, a reserved vtype bit set
     - vtype = 0x8000_0000 (vill), vl = 0
   * - AVL from rs1 (rs1 not x0) or from the immediate
     - vl = min(AVL, VLMAX)
   * - rs1 = x0, rd not x0
     - vl = VLMAX
   * - rs1 = x0, rd = x0, VLMAX unchanged
     - vl kept
   * - rs1 = x0, rd = x0, VLMAX changed (reserved)
     - vill, vl = 0

VLMAX is LMUL x 128 / SEW, from 1 to 128. vtype resets to vill with vl 0.

mstatus.VS becomes Dirty when a vector instruction or a vset leaves execute, and when a
vector CSR is written. Reads leave it unchanged.

Dispatch
~~~~~~~~

The core holds ``TRI_VEC_QUEUE_DEPTH`` (4) credits after reset. A vector instruction other than
a load or store takes a credit as it leaves execute and waits in execute while none is left. A
vector load or store takes none, because it is bounded by the four pending vector memory
instructions (Ordering with vector memory accesses) and tri_vec keeps a queue entry for each. A
vector instruction reaches writeback two cycles later and is presented on ``m_vec_req_*`` for
that one cycle with rs1, rs2 and the vtype, vl, vstart and vxrm it saw in execute. A vector load
or store also carries the result of its fast check on ``m_vec_req_checked``. Each
``m_vec_credit`` pulse returns a credit.

vmv.x.s, vcpop.m and vfirst.m retire without writing rd. Their rd stays busy in the scoreboard
until ``m_vec_rsp_valid``, when the register file takes ``m_vec_rsp_data``. One of them is
outstanding at a time, so a second one waits in decode. A read or write of the busy rd waits in
decode as well.

``m_vec_sat`` sets vxsat. A CSR instruction that reads or writes vxsat or vcsr waits in
execute until every credit is back and ``m_vec_idle`` has been high for two cycles in a row.
The second cycle covers a credit returned in the cycle the registered idle flag still shows the
old state.

Ordering with vector memory accesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ENABLE_VLSU=1 the core keeps up to four pending vector memory instructions in
``tri_core_vmem``, from the cycle they leave execute until ``m_vec_done_valid``. A fifth waits
in execute. A vector memory instruction also waits in execute until both response slots are
free, so every older scalar access is acknowledged before it is dispatched.

Each entry holds the byte range of its access, computed by the core from rs1, rs2, vl, the
fields and the EEW. vstart is ignored, so the range can only be larger. Decode computes the
offsets of the first and the last byte from rs1, and execute adds both to rs1.

- Unit-stride, segment, whole-register and mask accesses: the first offset is 0 and the last
  is the size less one.
- Strided accesses: decode multiplies the stride by vl - 1. The range runs from the lowest to
  the highest element plus the bytes of one element and its fields, so a negative stride puts
  the product in the first offset and a positive one in the last.
- Indexed accesses, and ranges that leave the address space, cover every address. tri_vlsu
  reports the whole address space as the range of every access, so such an entry keeps
  covering every address until it is done, unless it is indexed (next item).
- Once an indexed access has reported its range, a scalar access that waits in execute only
  because of such entries raises ``m_vec_probe_valid``. The unit compares the word with its
  own copy of the element addresses, and on a miss the access stops waiting for them. A hit
  keeps it waiting until those entries are done.

The probe is asked once per scalar access, from a register in the cycle after the access
finds that only reported indexed entries hold it. ``m_vec_probe_store`` is set for every access
but a load, so an LR or AMO also waits behind an overlapping indexed load. A miss releases the
access from the entries that were reported when it asked. The answer is dropped if the access
has left execute in the meantime, for example because the entries finished or an interrupt was
taken, and no new probe is raised before it arrives.

.. list-table::
   :header-rows: 1

   * - Instruction in execute
     - Waits (and presents no request) until
   * - Any instruction
     - Every older vector memory instruction that did not pass the fast check, and every
       older fault-only-first load, is reported clean or faulting
   * - Load
     - No older vector store overlapping its word is pending
   * - Store, AMO, LR, SC
     - No older vector access overlapping its word is pending
   * - AMO, LR or SC with rl, FENCE, FENCE.I
     - No older vector access is pending

The overlap is compared in decode against the word address and registered, so a scalar
access behind a vector memory instruction in execute waits one cycle in decode. A range
reported while the scalar access already waits in execute does not release it before the
vector access is done. Interrupts are not taken while a vector memory instruction is
unchecked.

tri_vlsu sends one check report per vector memory instruction, in program order, within the
bound of ``interface.rst`` (Vector memory accesses), counted from the cycle tri_vec takes the
instruction from writeback. tri_vec hands it to tri_vlsu at once, whatever older vector
instructions wait at its issue. The bound depends on older vector instructions only where they
write the access's mask or index registers, and neither on the requests of any access nor on
other traffic, so the wait in execute is bounded too. The entry stays pending after its report
until ``m_vec_done_valid``.

A fault-only-first load whose report carries ``m_vec_check_trim`` sets vl to
``m_vec_check_vstart`` and vstart to 0, and takes no trap. Such a load counts as unchecked
until its report, so no younger instruction leaves execute with the old vl. A fault
(``m_vec_check_fault``) is taken as a trap on the next instruction in execute, which is
younger and has waited. mepc is the pc of the vector instruction, mcause is 5 or 7 by the
entry's kind, or 4 or 6 with ``m_vec_check_misaligned``, mtval is ``m_vec_check_tval`` and
vstart becomes ``m_vec_check_vstart``. The trap does not wait for the elements before the
fault, which tri_vlsu still performs, and the entry keeps younger overlapping accesses behind
them until it is done. The vector instruction itself has already retired in the trace, so the
trace shows it followed by the trap record with its pc.

``pmp_cfg`` and ``pmp_addr`` are the PMP registers as the CSR file holds them, and
``pmp_machine`` is the privilege of data accesses after MPRV and MPP. The unit checks the
elements of every access that did not pass the fast check against the live values. Such an
access is checked with the values of its own program point too, because a younger CSR write
cannot leave execute while an older access is unchecked.

Fast check
~~~~~~~~~~

``tri_core_vcheck`` checks the byte range of a unit-stride, strided, segment, whole-register or
mask access as a whole, so that most accesses need no element checks and never hold the
younger instructions. An access passes when all of these hold:

- The range does not wrap past the top of the address space.
- rs1, and for a strided access rs2, is a multiple of the EEW in bytes, so every element and
  segment field is aligned.
- The first and the last byte lie in the scratchpad part of the window (offsets 0 to
  0x7_FFFF).
- The PMP term holds: ``ENABLE_PMP`` is 0, or data accesses run at M privilege (after MPRV)
  and no locked entry overlaps the range, or the lowest-numbered entry that overlaps the range
  contains all of it and grants the access (R for a load, W for a store, everything for an
  unlocked entry at M privilege).

An access with an empty range (vl 0, except for whole-register accesses) passes. Indexed
accesses and fault-only-first loads never pass, so tri_vlsu checks them element by element.
The range of every form is formed and checked in execute, the strided one from the product
registered in decode, and the result is written into the access's ordering entry as it
leaves execute. The instruction behind an access that passes is therefore not held at all.
The result travels with the instruction and reaches tri_vlsu on ``m_vec_req_checked``, which
then sends no element checks for it.

The stride multiplier takes rs2 only from flops, as the load and store address adder takes
its base (memory and writeback results and the register file). A strided access whose rs2 is
written by the instruction in execute, by a multiply in memory, or by a pending load waits in
decode until the value is in one of them. This keeps the multiplier off the bypass from
execute.

An access that passes counts as clean from then on. Accesses that fail, indexed accesses and
fault-only-first loads hold the younger instructions until tri_vlsu reports them, as below.
A data error on any vector access raises mip bit 16 and leaves vstart alone.

The check reads the PMP registers and the privilege after MPRV in the cycle in which it runs.
A CSR write before the access flushes the younger instructions, so the access reaches execute
after the write is performed. A younger CSR write is still in decode or earlier when the
check runs. Each access is therefore checked with the values of its own program point.

vl is an operand of the range like a register. The size and the stride product are computed
in decode from vl, and a vector instruction in decode waits one cycle behind a vset in
execute, so an access right behind a vsetvli uses the new vl. A vector load or store also
waits in decode while an older fault-only-first load is pending and has not sent its check
report, because that load can still shorten vl. vtype does not enter the range, since the EEW comes from the encoding.

Vector ports
------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - m_vec_req_valid
     - out
     - 1
     - A vector instruction leaves writeback. Never refused, because the core holds a credit
   * - m_vec_req_instr
     - out
     - 32
     - Instruction encoding
   * - m_vec_req_rs1, m_vec_req_rs2
     - out
     - 32 each
     - x[rs1] and x[rs2] as read in decode
   * - m_vec_req_vtype, m_vec_req_vl, m_vec_req_vstart
     - out
     - 32 each
     - Vector state when the instruction left execute
   * - m_vec_req_vxrm
     - out
     - 2
     - Rounding mode when the instruction left execute
   * - m_vec_req_checked
     - out
     - 1
     - A vector load or store passed the fast check. 0 for every other instruction
   * - m_vec_credit
     - in
     - 1
     - One pulse per returned credit, when an instruction other than a load or store issues
       in tri_vec
   * - m_vec_rsp_valid, m_vec_rsp_data
     - in
     - 1, 32
     - Scalar result of vmv.x.s, vcpop.m or vfirst.m, in dispatch order
   * - m_vec_sat
     - in
     - 1
     - An instruction saturated. Sets vxsat
   * - m_vec_idle
     - in
     - 1
     - Registered. tri_vec has nothing queued or in flight
   * - m_vec_check_valid
     - in
     - 1
     - Check report of the oldest vector memory instruction not yet reported. Without fault or
       trim it will neither fault nor trim. Sent for accesses that passed the fast check as
       well
   * - m_vec_check_fault, m_vec_check_trim, m_vec_check_misaligned
     - in
     - 1, 1, 1
     - Its first faulting element traps, or a fault-only-first load trims to
       ``m_vec_check_vstart`` elements with no trap, and whether a fault is
       address-misaligned (mcause 4 or 6) rather than an access fault
   * - m_vec_check_vstart, m_vec_check_tval
     - in
     - 32, 32
     - Element index and byte address of the first faulting element
   * - m_vec_done_valid
     - in
     - 1
     - A vector memory instruction finished, oldest first
   * - m_vec_range_valid
     - in
     - 1
     - Byte range of the oldest vector memory instruction whose range was not yet reported
   * - m_vec_range_store, m_vec_range_indexed
     - in
     - 1, 1
     - Kind of that access. The core does not use them, as it knows the kind of every entry
   * - m_vec_range_first, m_vec_range_last
     - in
     - 32, 32
     - First and last byte address, inclusive
   * - m_vec_probe_valid, m_vec_probe_word, m_vec_probe_store
     - out
     - 1, 30, 1
     - A scalar access waiting in execute behind a reported indexed access asks the unit for
       an overlap. Held until answered
   * - m_vec_probe_done, m_vec_probe_hit
     - in
     - 1, 1
     - The answer. On a miss the access no longer waits for that indexed access
   * - m_vec_buserr_valid, m_vec_buserr_addr
     - in
     - 1, 32
     - A vector response came back with err set. Raises mip bit 16 and is passed on to
       ``buserr_*`` in the first cycle in which the scalar side reports nothing
   * - pmp_cfg, pmp_addr, pmp_machine
     - out
     - 64, 256, 1
     - PMP registers and whether data accesses run at M privilege, for the unit's checks

The tile connects these ports to the hart's own tri_vlsu. In the build without vector units it
ties the inputs low.

Trace signals
-------------

tri_core carries these internal wires for a bound commit monitor. All are valid in the cycle
named and need no other qualification than ``trace_valid`` where stated.

.. list-table::
   :header-rows: 1

   * - Wire
     - Width
     - Meaning
   * - trace_valid
     - 1
     - An instruction leaves writeback this cycle, retired or trapped
   * - trace_pc
     - 32
     - Its pc
   * - trace_instr
     - 32
     - Its raw encoding, a compressed one in bits [15:0] with bits [31:16] zero
   * - trace_trap
     - 1
     - It trapped instead of retiring, and trace_cause is the mcause written
   * - trace_cause
     - 32
     - mcause of the trap
   * - trace_rd_we
     - 1
     - rd is written at retire (never for an issued load, AMO, LR or SC)
   * - trace_rd, trace_rd_data
     - 5, 32
     - Destination and value. trace_rd is also valid with trace_load
   * - trace_load
     - 1
     - A load, AMO, LR or SC whose request was sent retires, or a vmv.x.s, vcpop.m or
       vfirst.m, and its rd (if not x0) is written later through a late write
   * - trace_lwb_valid
     - 2
     - Late register write from response slot 0 or 1, only for rd != x0
   * - trace_lwb_rd
     - 10
     - Slot 0 in [4:0], slot 1 in [9:5]
   * - trace_lwb_data
     - 64
     - Slot 0 in [31:0], slot 1 in [63:32]
   * - trace_vwb_valid, trace_vwb_rd, trace_vwb_data
     - 1, 5, 32
     - Late register write of a vector scalar result, only for rd != x0
   * - trace_priv
     - 1
     - Privilege after this instruction (1 = machine), so 1 for a trap
   * - trace_wfi_wait
     - 1
     - A WFI is waiting in execute
   * - trace_event_bit
     - 1
     - The event bit

Rules for the monitor:

- A late write is reported in the cycle its load retires or later, never before. The register
  file is written one cycle before the report.
- A late write belongs to the retired load with the same rd that has no value yet. The
  scoreboard keeps the rd of pending loads distinct, so there is at most one.
- An SC that fails locally is not a load. It has trace_load = 0 and writes 1 through
  trace_rd_we at retire.
- An SC that is sent writes 0 (success) or 1 through a late write.
- A load with rd = x0 has trace_load = 1 and no late write.
- A trapped instruction writes no register and trace_rd_we is 0.

The core-level tests are described in ``verification_core.rst``.

Timing
------

tri_core alone was synthesized with ``syn/flow.mk`` (``make synth BLOCK=tri_core``) and timed
on the synthesized netlist without wires at 3.0 ns. The run uses the default parameters, so
``ENABLE_VLSU`` is 1 and the ordering table, the fast check, the stride multiplier, the probe
and the trim are in the netlist. It has 57,020 standard cells. The worst path and the worst
path between registers come from the summary of ``make synth``, and the path groups from
``make paths BLOCK=tri_core`` on the same netlist.

.. list-table::
   :header-rows: 1

   * - Path (slow corner)
     - Setup slack (ps)
   * - Worst path, decode-stage registers through the address adder to ``m_map_addr`` (600 ps
       allowed outside)
     - 1023.7
   * - Decode-stage registers into the request registers
     - 1203.6
   * - ``m_map_dest`` and ``m_map_index`` to the request registers
     - 2458.0
   * - Worst path between registers (register read of the stride through the stride
       multiplier in decode to the range offsets)
     - 1197.6
   * - Execute operands and range offsets through the range adders and the fast check to the
       ordering entries
     - 1259.6
   * - Same, to the dispatch check bit
     - 1320.9

The block cuts the decode path at the mapper port. Both ports are given 600 ps for the tile's
side, so the adder reaches ``m_map_addr`` about 1246 ps after the clock and the returned
destination needs about 72 ps to its register. The mapper and its wires in the tile therefore
have about 1.25 ns before the 300 ps margin is used up. Hold was not checked, because there is
no clock tree at that stage.

``make synth BLOCK=tri_core BLOCK_F=rtl/core/tri_core.f FLOW_CORES=2`` on 84f2215 gives 847.3 ps
of setup slack at WC (the same path to ``m_map_addr``), 1011.1 ps between registers and
1473.5 ps at BC, with 61,448 standard cells (5,542 flops) and 7,648 um2.
