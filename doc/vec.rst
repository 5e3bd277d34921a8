Vector unit (tri_vec)
=====================

tri_vec is the Zve32x vector unit of one hart. VLEN is 128 and ELEN is 32, so every vector
register is four 32-bit lanes, and lane j holds bits [32j+31:32j]. Element i of SEW s in the
register group starting at vd lives in register vd + i / (128/s), at bit offset
(i mod (128/s)) * s. The ports are listed in ``units.rst`` and the shared constants in
``rtl/include/tri_vec_defs.vh``.

The core owns vtype, vl, vstart, vxrm and vxsat. It dispatches each vector instruction from
writeback together with x[rs1], x[rs2], vtype, vl, vstart and vxrm, so tri_vec only receives
committed instructions and never flushes anything. Vector arithmetic cannot trap.

Design
------

We split the unit into five parts.

- The instruction queue holds dispatched instructions until they issue, up to four that hold
  the core's dispatch credits and up to four vector memory instructions, which take no credit.
  It decouples dispatch from issue, and it hands every vector memory instruction to tri_vlsu as
  it enters.
- Issue decodes the oldest instruction in the queue and hands it to its unit, in program
  order, one instruction per cycle. An instruction that issues gets an in-flight tag and
  leaves the queue.
- Four units run in parallel: the ALU sequencer, the multiply-divide sequencer, the
  permutation unit and the load-store port. The ALU, the multiplier and the permutation unit
  each work on one instruction at a time, and the ALU and the multiplier accept the next
  instruction in the cycle they start the last step of the current one. tri_vlsu holds up to
  four.
- The scoreboard keeps, per in-flight tag, the registers the instruction still has to read
  and write, and which tags are older. It lets a unit read or write a register as soon as
  every older instruction in flight is finished with that register, register by register
  within a group.
- The register file is 32 registers of 128 flops with a write port per unit and a read port
  per operand.

``tri_vec.v`` only connects its modules. The queue, issue, the tags, the scoreboard and the
results for the core are in ``tri_vec_issue``, which contains ``tri_vec_decode``. The units are
``tri_vec_alu_seq``, ``tri_vec_md_seq`` and ``tri_vec_perm``, the register file is
``tri_vec_regfile``, and ``tri_vec_trace`` forms the register values of the write trace.

Instruction queue and issue
---------------------------

The core holds ``TRI_VEC_QUEUE_DEPTH`` (4) credits after reset and spends one per dispatched
instruction other than a vector load or store, so a dispatch is never refused. An entry is
written at the tail and freed when its instruction issues, and an instruction that took a
credit sends one ``s_vec_credit`` pulse in the next cycle. Credits therefore return in program
order, at most one per cycle. The queue has ``TRI_VEC_QUEUE_ENTRIES`` (8) entries: one per
credit, and one for each of the four vector memory instructions the core may keep pending. A
load or store therefore never waits in execute for a credit that older arithmetic holds while
it waits at issue.

A vector memory instruction is handed to tri_vlsu in the cycle it enters the queue, and
tri_vlsu checks its elements at once (``vlsu.rst``). The queue records, as each entry enters,
the registers its instruction will write. Until the memory instruction issues, tri_vlsu reads
only its mask and index registers, and each such read is granted once no tag and no entry
ahead of it still has that register to write. Its check report therefore waits only for the
older instructions that write those registers, never for one that waits at issue for its unit
or a tag.

Issue looks at the head entry. It decodes the encoding with the entry's vtype and vl into a
unit and that unit's controls (``tri_vec_decode``), and starts it when the unit can take it and
a tag is free. An ALU or multiply-divide instruction with nothing to do (vl = 0, or vstart at
or above vl) leaves the queue at issue without a tag and without touching any register.
Permutation and load-store instructions always go to their unit, because some of them act at
vl = 0 (vcpop.m returns 0, for example). When the next instruction's unit is busy, issue
waits, and younger instructions wait behind it.

There are eight tags (``TAGS`` in ``tri_vec_issue.v``). A tag is taken at issue and released
when the unit reports the instruction done, in any order. The ALU and the multiply-divide sequencer
number their instructions modulo four, as tri_vlsu numbers its slots, and tri_vec keeps the tag
of every number and every slot. Issue to the ALU or the multiplier waits while four of its
instructions are in flight. A load or store issues whenever a tag is free, so up to four
memory instructions run in tri_vlsu while the arithmetic behind them issues.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Instructions
   * - ALU (``tri_vec_alu_seq``)
     - vadd, vsub, vrsub, vand, vor, vxor, vsll, vsrl, vsra, vminu, vmin, vmaxu, vmax, vadc,
       vsbc, vmadc, vmsbc, vmerge, vmv.v.v/x/i, vmseq, vmsne, vmsltu, vmslt, vmsleu, vmsle,
       vmsgtu, vmsgt, vwaddu, vwadd, vwsubu, vwsub (.vv, .vx, .wv, .wx), vnsrl, vnsra,
       vzext and vsext (vf2, vf4), vmv1r, vmv2r, vmv4r, vmv8r. Through ``tri_vec_fxp``: vsaddu,
       vsadd, vssubu, vssub, vaaddu, vaadd, vasubu, vasub, vssrl, vssra, vnclipu, vnclip
   * - Multiply-divide (``tri_vec_md_seq``)
     - Through ``tri_vec_mul``: vmul, vmulh, vmulhu, vmulhsu, vmacc, vnmsac, vmadd, vnmsub,
       vwmul, vwmulu, vwmulsu, vwmacc, vwmaccu, vwmaccsu, vwmaccus, vsmul. Through
       ``tri_vec_div``: vdivu, vdiv, vremu, vrem
   * - Permutation (``tri_vec_perm``)
     - vslideup, vslidedown, vslide1up, vslide1down, vrgather, vrgatherei16, vcompress, the
       single-width and widening reductions, the mask logical instructions, vcpop.m, vfirst.m,
       vmsbf.m, vmsif.m, vmsof.m, viota.m, vid.v, vmv.x.s, vmv.s.x
   * - Load-store port
     - Every LOAD-FP and STORE-FP encoding, handed to tri_vlsu

ALU sequencer
-------------

The ALU works on one destination step per cycle. A step is the set of elements whose results
fill one destination register, or half of one for narrowing forms, or one source register for
mask results. The step has three stages.

- Read. The scoreboard check, the register reads, the selection of the part of a source
  register the step needs, sign or zero extension to the operation width, the scalar or
  immediate copied into every element, and the active elements of the step.
- Execute. ``tri_vec_alu_simd`` computes sixteen 8-bit, eight 16-bit or four 32-bit elements.
  Fixed-point instructions go to ``tri_vec_fxp`` instead, which has one register stage.
- Write. The result and its write mask go to the register file at the end of the cycle.

A result written at the end of the write stage of step k can be read by the read stage of any
unit in the next cycle, so a dependent ALU instruction starts its read three cycles after the
producing step's read.

.. list-table:: Step shapes
   :header-rows: 1

   * - Form
     - Operation width
     - Elements per step
     - vs2 per step
     - vd per step
   * - Single width
     - SEW
     - 128/SEW
     - one register
     - one register
   * - Widening .vv, .vx
     - 2*SEW
     - 64/SEW
     - half a register
     - one register
   * - Widening .wv, .wx
     - 2*SEW
     - 64/SEW
     - one register
     - one register
   * - Narrowing vnsrl, vnsra, vnclipu, vnclip
     - 2*SEW
     - 64/SEW
     - one register
     - half a register
   * - vzext, vsext vf2
     - SEW
     - 128/SEW
     - half a register
     - one register
   * - vzext, vsext vf4
     - SEW
     - 128/SEW
     - a quarter register
     - one register
   * - Mask result (compares, vmadc, vmsbc)
     - SEW
     - 128/SEW
     - one register
     - 128/SEW bits of vd

The first step is vstart divided by the elements per step and the last is (vl - 1) divided by
it, both by shifting. A whole-register move vmv<nr>r.v runs as a single-width move of
nr * 128 / SEW elements, unmasked and whatever vl is.

Multiply-divide sequencer
-------------------------

The multiply-divide sequencer works on slot groups of four elements, element 4k + j in slot j.
A register holds four, two or one slot group at SEW 8, 16 and 32, so a single-width multiply
of one register takes four, two or one cycle. In the read stage it reads vs2, vs1 and, for the
multiply-add forms, the old vd at the destination width, places the elements right aligned in
their slots and computes the active slots. The operands are registered and go to the
multiplier in the next cycle. The multiplier has three register stages and no backpressure, so
the result of a slot group read in cycle t is written at the end of cycle t + 4.

The divider takes one slot group at a time and iterates once per result bit. The sequencer
reads the next group only after the divider has returned the previous one. A multiply
instruction that follows a divide waits until the divide has written its last group, and
a divide waits for the multiplier pipeline to drain, so the two never write in the same cycle.

Permutation unit
----------------

The permutation unit runs one instruction at a time. It reads registers through its own read
port and writes through its own write port with byte enables, and each access asks the
scoreboard for a grant as the load-store port does. It writes every destination register
exactly once, in order, so each write releases that register's write reservation and a
consumer chains from it. With each read it tells the scoreboard whether it will read that
register again later in the instruction (as v0, a source, an index or the old destination), and
its last read of a register releases that register's read reservation. vrgather and
vrgatherei16 are the exception, because any destination element can read any source element:
their reads of the vs2 group release nothing, so the group stays reserved until done, which
follows the last destination write. Their index group and v0 are released as read. Its scalar
results (vmv.x.s, vcpop.m, vfirst.m) go to the core.

Scoreboard
----------

Each tag keeps two 32-bit masks. One has a bit for every register the instruction still has
to write, the other for every register it still has to read. Issue sets both from the decoded
register groups, and v0 is in the read mask when the instruction is masked or takes v0 as data.
A load-store instruction reserves its data group from vd, which is the field count times EMUL
(at least one register per field), NF+1 registers for a whole-register access and one register
for vlm.v and vsm.v. An indexed access also reserves its index group from vs2 at the index EMUL.

Issue also records, in the new tag's row of an age matrix, every tag that is held at that
moment. Issue is in program order, so these are exactly the older instructions in flight, and a
release clears its tag's column in every row. A unit working for tag t may

- read register r when no tag in the row of t has r in its write mask, and
- write register r when no tag in the row of t has r in its write mask or its read mask.

The reader thus chains on the youngest older writer of r and stays behind every older one, and
a writer stays behind every older reader and writer of r, whatever the number of each in flight.
A unit never checks its own tag, so an instruction may read and write the same register. A
single writer per register would not do, because a load, a store of the same register and a
second load into it can all sit in tri_vlsu at once.

The ALU and the multiply-divide sequencer clear a read bit when a step reads a register for the
last time and a write bit when the last write to a register lands. The permutation unit clears a
read bit with its last read of the register, except for the data source group of vrgather and
vrgatherei16, and a write bit with each write. Two exceptions keep read bits until done. A
masked instruction whose source group contains v0 still needs v0 for the mask of its later
steps, so v0 stays reserved. When the vs2 and vs1 groups overlap (a wide vs2 group holding the
narrow vs1 group, for example), the two operands reach a shared register at different steps, so
none of the instruction's reads is released early. The load-store port clears them with
``s_vlsu_rd_last`` and ``s_vlsu_wr_last``.

Done clears both masks of the tag and releases the tag. An instruction that ends early
therefore releases everything it still holds when it ends, whatever the reason: a trap at
element i, a fault-only-first load trimmed to fewer elements, vl of zero, or tail and
masked-off registers that are never written.

This gives chaining between units of different rates in every direction. A consumer starts
on register r of a group as soon as the producer has written r, and a younger writer of r
waits only until every older reader has read r and every older writer has written r. Because
the checks run only against older tags and older instructions never wait on younger ones, the
scheme cannot deadlock, and a free tag always comes back.

Register file
-------------

.. list-table::
   :header-rows: 1

   * - Port
     - User
   * - Read 0, 1
     - ALU vs2, vs1
   * - Read 2, 3, 4
     - Multiply-divide vs2, vs1, old vd
   * - Read 5
     - Permutation unit
   * - Read 6
     - Load-store port
   * - v0
     - A direct tap for the mask and carry bits of the ALU and multiply-divide steps
   * - Write 0
     - ALU, with a bit mask
   * - Write 1
     - Multiply-divide, with a bit mask
   * - Write 2
     - Permutation unit, with byte enables
   * - Write 3
     - Load-store port, with byte enables

The scoreboard never grants two units the same register in one cycle, so the write ports
never collide. Every register is reset to zero.

Masks, tails and vstart
-----------------------

Tail agnostic and mask agnostic are implemented as undisturbed. A step writes only its active
elements, those with vstart <= i < vl and, for a masked instruction, v0 bit i set. Mask
results write only the bits of active elements, so the other bits of vd keep their value. vadc,
vsbc and vmerge take v0 as data and write every body element, and vmadc and vmsbc with a
carry-in read v0 as data too. An instruction with vl = 0 writes nothing. tri_vec honours a
nonzero vstart on every ALU and multiply-divide instruction. Spike raises an
illegal-instruction exception for vector arithmetic with a nonzero vstart, which the V
extension permits, so comparisons with Spike do not cover that case.

Results for the core
--------------------

.. list-table::
   :header-rows: 1

   * - Output
     - Timing
   * - s_vec_credit
     - One cycle after an instruction issues
   * - s_vec_rsp_valid, s_vec_rsp_data
     - One cycle after the permutation unit finishes vmv.x.s, vcpop.m or vfirst.m. Only that
       unit returns scalars, and it runs in program order
   * - s_vec_sat
     - One cycle after a fixed-point step (ALU) or a vsmul slot group (multiplier) saturated
       an active element
   * - s_vec_idle
     - Registered. Low while any entry is valid, a tag is held, an instruction is being
       dispatched, a unit holds work, or a scalar result or saturation pulse is still to be
       sent

Load-store port
---------------

A LOAD-FP or STORE-FP instruction is handed over on ``m_vlsu_req_*`` in the cycle it enters the
queue, with the core's request fields and its fast-check result (``s_vec_req_checked`` on
``m_vlsu_req_checked``). The hand-over cannot be refused, because tri_vlsu has room for the four
memory instructions the core may keep pending. The instruction issues from the head of the queue
in program order, as any other, once a tag is free, whether or not older load-store instructions
are still in progress, and ``m_vlsu_issue`` tells tri_vlsu so. tri_vlsu numbers the instructions
in hand-over order modulo four (its slots), and tri_vec remembers the queue entry of each slot
until it issues and its tag afterwards. tri_vlsu reads store data, indices and v0 through
``s_vlsu_rd_*`` and writes load data through ``s_vlsu_wr_*`` with byte enables, naming the slot
on ``s_vlsu_rd_slot`` and ``s_vlsu_wr_slot``. Each access of an issued slot is granted by the
scoreboard for the tag of that slot, and a read of a slot that has not issued is granted as
described under Instruction queue and issue. A write lands at the end of its grant cycle, so a younger reader of
that register chains from the next cycle once the write carries ``s_vlsu_wr_last``.
``s_vlsu_done`` ends the instruction of slot ``s_vlsu_done_slot`` and releases its tag and the
rest of its reservations. Faults and byte ranges go from tri_vlsu to the core directly, and the
trap rules are those of ``vlsu.rst``.

Cycle counts
------------

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
   * - Dispatch to the first read of an ALU or multiply instruction, unit and registers free
     - 2 (queue write, then issue)
   * - ALU step read to result readable by any unit
     - 3
   * - ALU instruction of n steps, registers free
     - n cycles of issue, one step per cycle
   * - Multiply slot group read to result readable
     - 5
   * - Multiply instruction at LMUL 1
     - 4, 2 or 1 slot groups at SEW 8, 16, 32, one per cycle
   * - Divide slot group
     - SEW iterations in the divider, plus the read, the hand-off and the write
   * - Issue to credit pulse
     - 1

Trace wires
-----------

tri_vec carries these wires for bound monitors. Port n is write port n of the register file
(0 ALU, 1 multiply-divide, 2 permutation, 3 load-store). The dispatch numbers come out of
``tri_vec_issue`` as ports and the values out of ``tri_vec_trace``. Nothing in the design reads
them, so synthesis of tri_vec removes both. ``tri_vec_issue`` synthesized alone keeps the
dispatch numbers of its tags and of the head entry (72 flops), because they drive its ports.

.. list-table::
   :header-rows: 1

   * - Wire
     - Width
     - Meaning
   * - trace_wr_valid
     - 4
     - Write port n writes a register at the end of this cycle
   * - trace_wr_reg
     - 4 x 5
     - The register written by port n
   * - trace_wr_value
     - 4 x 128
     - The whole value of that register after the write
   * - trace_wr_seq
     - 4 x 8
     - Dispatch number (modulo 256, from 0 after reset) of the instruction that writes, from
       the writer's tag
   * - trace_done_valid, trace_done_seq
     - 9, 9 x 8
     - Lane t < 8: the instruction of tag t is done and its writes have all landed. Lane 8:
       an instruction with nothing to do leaves the queue at issue. Instructions finish in
       any order, and the monitors put them back in dispatch order by their numbers
   * - trace_regs
     - 32 x 128
     - The register file, register r in bits [128r+127:128r]

Synthesis
---------

``make synth BLOCK=tri_vec`` gives 973.5 ps of setup slack at the slow corner with 211,173 cells
(24,449 um\ :sup:`2`). The scoreboard indexed by queue position gave 950.6 ps with 205,357
cells, so the eight tags cost about 5,800 cells, which is over the cell budget of that earlier
run. The worst path runs from ``s_vlsu_wr_slot`` through the slot's tag and the scoreboard to
``s_vlsu_wr_grant``, with 600 ps allowed on each side for tri_vlsu. On commit 7915068 the same
run gives 949.2 ps with 212,640 cells, with the same worst path. The worst path between
registers runs from the ALU sequencer's funct6 register into the fixed-point saturation flag
(1042.5 ps). With the hand-over at queue entry (a9cdd86) the run gives 896.4 ps with 214,650
cells. The worst path now runs from ``s_vlsu_rd_slot`` to ``s_vlsu_rd_grant``, which decodes the
slot both ways (its tag, and its queue entry with the writes of the entries ahead), and the
worst path between registers is the same as before (1027.9 ps).

Verification
------------

``make unit-vsmoke`` dispatches a generated program of 300 random instructions of every unit
except the load-store port, with random SEW, LMUL, vl, masks and vxrm, and checks the final
register file and every scalar result against Spike. The program and the expected values are
in ``dv/tests/cases/vsmoke`` and come from ``dv/unit/vsmoke/gen_vsmoke.py``, which runs Spike.
The registers are loaded first through the load-store port by a model of tri_vlsu. The test
uses vstart 0 throughout and does not check vxsat. The full unit testbench is
``make unit-vec``.
