Vector unit verification
========================

We check tri_vec against Spike at three levels. A unit testbench drives tri_vec through its
core port, random vector programs run on ``tb_core`` and are compared commit by commit, and one
generated program runs on all sixteen harts of the cluster. The tests were written from the RISC-V
V extension 1.0 as it applies to Zve32x, from ``vec.rst``, ``units.rst`` and ``core.rst``, and
not from the RTL.

Reference
---------

Spike comes from the PyPI package ``spike``. This build has no ``--varch`` option, so it takes
the vector configuration from the ISA string ``rv32imac_zicsr_zifencei_zve32x_zvl128b`` (ELEN 32
from Zve32x, VLEN 128 from Zvl128b). Programs are built with
``-march=rv32imac_zicsr_zifencei_zve32x``. Spike implements tail and mask agnostic as
undisturbed, as tri_vec does, so the policies need no special handling.

Spike raises an illegal-instruction exception for vector arithmetic with a nonzero vstart,
which the V extension permits. tri_vec honours vstart instead. The random programs therefore
write and read vstart but never leave it nonzero in front of an arithmetic instruction, and
vstart above 0 is checked in the unit testbench only, as described below.

Random programs
---------------

``dv/tests/gen/gen_vec.py`` writes one assembly program per seed. It uses the instruction
table of ``dv/tests/gen/vec_isa.py``, which describes every Zve32x arithmetic instruction by
its operands and their element widths relative to SEW. Register group sizes, alignment and the
overlap rules of the V extension follow from that description, and the generator only emits
legal register choices.

A program

- sets mstatus.VS and loads all 32 vector registers without vector loads. vmv.v.x with vl 4,
  3, 2 and 1 leaves a different word in each lane, and a few registers then get vslide1down,
  vid.v and vmerge patterns,
- runs random items. These are vsetvli, vsetivli and vsetvl over every legal SEW and LMUL with AVL 0,
  1, VLMAX, above VLMAX and random, illegal vtype values (vill) followed by a legal one,
  arithmetic of every class with masks and vl below VLMAX, the scalar-returning instructions
  with a scalar use of their result, writes of v0 by compares, and CSR items (vxrm, vxsat,
  vcsr, vl, vtype, vlenb, vstart written then read back, and vstart reset by a vset
  instruction),
- ends with a dump that rewrites every register with vor.vv and reads element 0 of each with
  vmv.x.s, then reads vxsat and vcsr.

Every third seed keeps most register groups in five registers chosen by the seed, so that
nearly every instruction reads or overwrites a register of a recent one. Vector loads and
stores are not generated, because the core treats them as illegal until the load-store unit
is built.

Commit comparison
-----------------

``dv/checkers/tri_vec_commit_mon.sv`` is bound into tri_vec. It numbers the dispatches on
``s_vec_req`` and follows the trace wires of ``vec.rst``. Each ``trace_wr_*`` write sets the
value of that register for the instruction with that dispatch number, and each lane of
``trace_done_*`` ends the instruction with the dispatch number it carries. Instructions end in
any order, and the monitor logs them in dispatch order once every older one has ended. The last
write of a register by an instruction is its final value, because a younger writer waits until
the older one is done with that register. With ``+vec_log=<prefix>`` the monitor writes
``<prefix><hart>.log``, one line per instruction in dispatch order.

.. code-block:: text

   vec 17 0x0220a457 v8 0x...128 bits... v9 0x...

A write by an unknown dispatch number or an instruction leaving out of order is logged as an
error line. An instruction still in flight at the end is logged as pending. The hart number
comes from the generate indices of the instance path (tile times four plus core) and is 0 in
``tb_core``. ``+vec_log_detail`` adds a comment line with the operands and time of each
dispatch.

``dv/scripts/commit_compare.py`` compares each vector instruction of Spike's commit log with
the monitor's line of the same dispatch number. Spike logs only the registers in which it
wrote an element, while tri_vec may also write a register of the group in which every
element stays undisturbed. Both sides therefore keep a copy of the register file, and after
each instruction every register written by either side must hold the same value in both
copies. Scalar results (vmv.x.s, vcpop.m, vfirst.m) and CSR reads are compared in the core's
own commit log as before. An error line, a pending instruction, an unparsed line or a missing
log fails the comparison.

Unit testbench
--------------

``make unit-vec`` runs ``dv/unit/vec/tb_vec.sv`` on a case file that
``dv/tests/gen/gen_vec_unit.py`` generates in the flow with Spike. A case loads the registers
it reads, dispatches one or more instructions with explicit vtype, vl, vstart, vxrm and
x[rs1], and checks the scalar results, vxsat and the registers it wrote. The same
instructions run in one Spike program, whose commit log gives the expected values.

.. list-table:: Case file lines
   :header-rows: 1

   * - Line
     - Meaning
   * - ``case NAME MODE``
     - Start of a case. ``burst`` dispatches whenever a credit is free, ``gap`` waits 0 to 3
       cycles between dispatches
   * - ``m``
     - The memory of the load-store model returns to its fixed pattern
   * - ``v REG W0 W1 W2 W3``
     - Load a register (vmv.v.x with vl 4, 3, 2, 1 at e32, so only the ALU is needed)
   * - ``i INSTR RS1 VTYPE VL VSTART VXRM [IDLE]``
     - Dispatch, optionally after the given number of idle cycles
   * - ``r VALUE``
     - Scalar result of the instruction before
   * - ``s SAT``
     - vxsat after the case, 0 or 1, or x when not checked
   * - ``c REG W0 W1 W2 W3``
     - Expected register contents at the end of the case
   * - ``end``
     - Run the case

By default the registers are read from ``trace_regs`` once the unit is idle. ``+readback=store``
stores them through the load-store model instead, and ``+readback=scalar`` reads them with
vmv.x.s and vslidedown.vi, which also exercises those paths. ``+only=NAME`` runs one case.

The testbench holds the four credits of the core, spends them on every instruction but loads
and stores and, as the core does, dispatches no vector memory instruction while four are
pending from dispatch until done. A case fails when

- a scalar result, a register word or vxsat differs from Spike,
- a credit returns beyond the queue depth, or a case named queue_full never used every credit,
- a case named tags_all_held never held all eight in-flight tags in one cycle,
- the load-store model is handed a fifth instruction while four are not done, or sees an issue
  for a slot that holds no instruction waiting for it,
- a v0 read of the load-store model, ahead of the issue or after it, differs from v0 as the
  last older writer left it,
- a case named mask_ahead never had a v0 read granted ahead of its issue, or a case named
  mask_wait never had one held back,
- the unit is not idle with all credits back within 200,000 cycles (the case fails and the
  testbench resets the unit before the next one).

``dv/unit/vec/tb_vec_vlsu.sv`` models tri_vlsu for unit-stride loads and stores (vle8, vle16,
vle32, vse8, vse16, vse32, masked or not) over a memory whose bytes follow a fixed pattern
that the generator also stores on Spike. It takes every instruction tri_vec hands over, up to
four, gives the n-th since reset slot n mod 4, and marks them issued on ``m_vlsu_issue`` in
the same order. For a masked access it reads v0 in the cycle after the hand-over, with the
slot's number and not marked last, as the element check of tri_vlsu does, whether or not the
access has issued by then. An access runs once it is issued and this read is done, one after
the other in slot order. It then reads v0 again marked last, and reads or writes its data
registers one per access, each marked last, with random pauses.

The model has one read port. The running access goes first, and a v0 read ahead of issue that
is not granted leaves the port free in every cycle, so it never holds up an older access.

The reference for the v0 reads comes from the trace wires. The testbench numbers the
dispatches since reset and keeps v0 as the last write of each dispatch left it
(``trace_wr_*``, whose dispatch number is taken modulo 256). Once the case is idle, every v0
read of the model is compared with v0 after the last write by a dispatch older than the access.
A read granted too early returns v0 from before that write, which the comparison catches even
where no destination register changes.

The cases in CI are

- every instruction on two vtypes, chosen in rotation so that every SEW and LMUL is used, and
  one instruction of each class (ALU, fixed point, multiply, divide, permutation) on every
  legal vtype, with random masks, vl, vxrm and legal overlaps,
- vl 0, and vl below VLMAX with tails on every vtype, and all four rounding modes,
- vstart above 0 on element-wise instructions. Spike runs them with vstart 0, and the
  expected destination keeps its old elements below vstart, as the V extension requires,
- chaining, WAR and WAW pairs between the ALU, the multiplier, the divider, the fixed-point
  unit, the permutation unit and the load-store model in both directions, in burst and gap
  modes, including v0 written behind an instruction that uses it as a mask,
- queue full, with six divides of a whole group back to back with dependent work behind them.
- a gather whose last destination register reads the first register of its source group,
  followed by a load into that group (war_gather_load, vrgather.vv at SEW 8 with LMUL 1 and 8,
  vrgatherei16.vv at SEW 32 with LMUL 1 and 8), compared with Spike. The gather buffers its
  source group before its first write, so a wrong release would not change this result. The
  bound checker of tri_vec_perm therefore checks the release itself: a released register is
  never read again, and a gather never releases its source group before done.
- every tag held at once (tags_all_held, SEW 32 and 8 with LMUL 1). A divide writes v0, four
  loads masked by v0 wait for it in the load-store model, a slide waits for the first load, and
  two independent ALU instructions take the last two tags while the divide runs.
- v0 reads ahead of issue (mask_wait_queue, mask_wait_alu and mask_ahead, SEW 32 and 8 with
  LMUL 1). A load and a store masked by v0 are handed over while an older instruction waits,
  and a load of the stored bytes follows. In mask_wait_queue an ALU instruction that writes v0
  waits in the queue behind a slide held by the busy permutation unit, and in mask_wait_alu it
  waits in the ALU for a divide, so the v0 reads must wait for its write. In mask_ahead v0 is
  not written, and the reads are granted while the slide still holds the queue. These cases
  start from the memory pattern, so each also runs alone with ``+only``.

``make unit-vsmoke`` runs ``dv/unit/vsmoke/tb_vsmoke.sv`` on the program in
``dv/tests/cases/vsmoke``, which ``dv/unit/vsmoke/gen_vsmoke.py`` generated with Spike. Four
whole-group loads (vle32.v at LMUL 8) first fill the register file from ``init.hex``, and random
ALU, multiply, divide and fixed-point instructions follow, each dispatched in a random three of
four cycles while a credit is free (the loads take none). The testbench's load model takes the
loads as they are handed over, gives them slots in hand-over order, and runs each once it is
issued, in slot order, writing its eight registers. The run fails when tri_vec hands over a
fifth load while four are not done or issues a slot that holds no load waiting for it, and at
the end the register file must match ``expect.hex`` and the scalar results ``rsp.hex``.

Mutant M87 turns the age compare of the early read grant in ``tri_vec_issue.v`` around
(``entry_age > rd_age``), so a queue entry ahead of the access no longer holds back its v0
read. Its row runs ``mask_wait_queue`` at SEW 32 alone, where the checker assertion
``a_vlsu_early_read_after_writer`` stops the run at the first early read. With the assertions
let through (``+verilator+error+limit+1000``) the testbench's own comparison of v0 fails
mask_wait_queue and mask_wait_alu at SEW 32 and 8 on the mutant, and mask_ahead passes.

``make test-vec-long`` (outside CI) runs every instruction on every legal vtype for
``VEC_UNIT_LONG_SEEDS`` seeds (5 by default), then 40 random programs of 2,000 items on tb_core.
Until commit 610b8bb the unit seeds and the top-level long set shared one variable name, so the
unit suite read the top-level seed list as its count, ran no unit seed and reported only the
core programs. It now fails when it has no seed to run. On 3cabde9, and again on 1ce45ff, it
passed 5 unit seeds (3,467 to 3,470 cases each) and the 40 programs.

Load-store unit testbench
-------------------------

``make unit-vlsu`` builds ``dv/unit/vlsu/tb_vlsu`` around tri_vlsu alone, with its bound
checkers, for hart 5 (tile 1). The testbench plays tri_vec, the core and the crossbar:

- an instruction driver that hands over one encoded load or store with rs1, rs2, vtype, vl,
  vstart and the checked flag, and scrambles those inputs once the unit has taken them. It
  raises ``s_req_valid`` only while ``s_req_ready`` is high, because tri_vec cannot hold a
  hand-over back. An access that cannot fault is handed over as checked at random, as the
  core would after its fast check. As the core does, the driver presents nothing behind an
  unchecked access until its check report,
- an issue driver that pulses ``s_issue`` for the accepted instructions in order, at most one
  per cycle, each once a delay drawn at its acceptance has passed. The delay counts from the
  cycle after the acceptance and is 0 to 3 cycles, or 50 to 400 cycles for 5 % of the
  instructions. The cases that need their instructions to overlap (four in flight, the
  back-to-back rate and reset with four in flight) issue every instruction after the first
  right behind it,
- a register file that grants reads and writes after random delays, and, while several
  instructions are in flight, only as tri_vec would: a read waits for older writers of the
  register and a write for older readers and writers, told apart by the slots,
- a crossbar and bank model with a random ready, a random latency per request (1 cycle and
  up for a bank of the tile, 4 and up for another tile), one response per lane and cycle on
  the 24 lanes, and the issue order kept per bank. Chosen words answer with err set and
  scrambled data,
- PMP and privilege settings, the region registers, and core probes raised while an indexed
  access is in progress.

The reference model is written from the V extension 1.0 and ``interface.rst``. For each
instruction it lists the element fields in element order with their addresses, registers and
bytes, applies the checks (misaligned, outside the scratchpad, PMP with priority, TOR, NA4 and
NAPOT), and finds the fault, its vstart and tval, or the trimmed vl. From that list it derives
the expected requests, register file and scratchpad. The scratchpad model holds words at their
mapped bank and row, so a wrong region mapping shows up as wrong data.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Requests
     - Exactly the expected sequence of mapped index, destination, op, source and class, with
       byte enables and data for stores. A plain unit-stride access may send one request per
       word and register or one per run of active elements. Every other form sends one per
       element field
   * - Tags
     - No tag reused while in flight, at most 16 in flight, and a directed case must reach 16
   * - Acceptance
     - ``s_req_ready`` high exactly while fewer than four instructions are accepted and not
       done. The bound checker asserts that ``s_req_valid`` is never high while it is low
   * - Issue
     - Before its issue an instruction presents only reads of v0 and its index registers, for
       its checks or a probe, and none of them is marked last. A checked one presents no read.
       It writes no register, sends no request and is not done. The bound checker asserts for
       every slot that no read marked last, register write, tag allocation or done comes
       before its issue, and that no instruction is issued before it is accepted or starts
       before it is issued
   * - Registers
     - Every register compared after done. Writes only to loaded bytes, each byte once, in
       element order, nothing after a last write or after done. Reads only inside the
       footprint tri_vec reserves, nothing after a last read or after done. The first read of
       an unchecked access with a body element is a read of v0 or an index register that is
       not marked last
   * - Scratchpad
     - Every word the access touched compared with the model
   * - Done
     - One m_done and one m_done_valid, every request answered
   * - Check report
     - Exactly one, clean, fault or trim as the model has it, with vstart for a fault or trim
       and tval and misaligned for a fault. Clean for a checked access. Never after done, and
       accepted in the cycle of done, which tri_core_vmem takes in one cycle
   * - Range
     - Exactly one, never after done and never after the check report, from 0 to 0xFFFF_FFFF
       with the kind of the access. An indexed access reports it only once every index
       register that holds a body index has been read
   * - Report cycles
     - Counted from the cycle of acceptance (cycle 0), whatever the issue. The check report of
       a checked access and the range of every access that is not indexed come in cycle 2. The
       check report of an unchecked access comes by cycle 6 + n for n steps (one per active
       element field or masked-off element from vstart), plus one for every cycle in which a
       read of another instruction is presented or one of its own reads waits for its grant
   * - Probe
     - Answered within 10 cycles of being first seen (the request compare, then one cycle per
       index register and one more) when no indexed access waits. The count starts no earlier
       than the cycle after the sequencer has read the access's own index registers that hold
       body indices. An access that has not issued when the probe is raised cannot start until
       it is answered, and the bound is then 12 cycles and one per index register, plus the
       cycles in which a read waits for its grant. Hit when an element that touches
       the word is not requested yet or still waits for its response, and the access or the
       probe is a store. Miss when no active element touches it. Either answer for an element
       already answered
   * - Bus errors
     - One report with the word's byte address per error response, in request order and no
       later than done
   * - Rate
     - With a ready crossbar and immediate grants, unit-stride, strided, segment and indexed
       accesses send one request per cycle, with 3 cycles of slack over the whole access
   * - Several in flight
     - Lists of instructions handed over as fast as the unit takes them (behind an unchecked
       one only after its check report) end with the registers and scratchpad
       of the instructions applied one after the other. One done, check report and range per
       instruction, done in slot order, check reports and ranges in program order with the
       model's values as above, register writes in program order, reads and writes only in the
       footprint of the slot's instruction, nothing after its last read or write, and no read
       of the mask or an index register after a read of the same instruction's store data

Where the rules leave a choice, the testbench accepts either outcome. Fields of a faulting
segment element ahead of the faulting field may or may not be performed, and the model then
expects the registers or the scratchpad to match whichever happened. A probe word that only
elements at or after the fault touch may hit or miss. tval of a segment is the address of the
faulting field.

The directed part covers vstart, vl 0 and tail cases, the request rate, 16 tags in flight,
responses out of order, misaligned base, stride and index, accesses leaving the scratchpad
into the register block and below or above the window, wrapping strides whose first and last
elements pass, a PMP hole inside a range whose ends pass, read-only, TOR, unmatched U-mode
and locked M-mode entries, checked accesses (their report cycles, and a checked access that the PMP
denies by the time it runs, which completes, beside the same access unchecked, which stops),
resuming a store from the reported vstart, fault-only-first trims, unchecked accesses of
more than 16 steps with every response held back (``held_*``: indexed, masked with vstart,
indexed from vstart 16 with the body in the last two of four index registers, indexed with
vstart past vl, unit-stride and strided segments, a fault, a misaligned element, a PMP hole
and a fault-only-first trim past element 16 send their check report within 6 + n cycles of
acceptance for n steps while the responses are still held, and the stopped ones stop at the
right element once they return), masked accesses without a body element whose v0 read is
granted ten cycles late (``late_mask_reads``, which must end every read before done),
bus errors on loads and stores, accesses across 2D region boundaries, probes, indexed
accesses into one bank, groups shared between data, index and v0, and a sweep of every form
over every SEW, legal LMUL, EEW and index EEW, with 2 to 8 fields in unit-stride, strided
and indexed segments. A random part of 300 instructions (``+random_count``) mixes all forms
with random bus and register delays, occasional faults, error words, region settings and
back-to-back hand-over.

The cases with several instructions in flight are: four loads and four stores of four words
each holding all 16 tags and four slots, with late responses and with responses held until
every tag is in use and then sent in reverse order; a load and a store of the same bytes in
both orders; two loads into one register; a load into the index group of an older gather,
followed by a store from that register; strided stores and a unit-stride load from vstart 2
behind an indexed load with vl 0 (``behind_empty_gather_*``); four unchecked accesses;
checked loads back to back with no gap between their requests and stores with one cycle
between instructions; and 60 random lists of two to six instructions of every form. Reset is
asserted with four instructions and 16 requests in flight, every output and ``s_req_ready``
must stay low in reset, and a store is handed over in the first cycle after reset. The run
prints the tags reached, the probes answered (and how many of them ahead of the access's
issue), how many responses came back out of issue order, how many issues had a long delay,
and the instructions run by form and by ending.

The checks ahead of an older access have cases of their own. An older checked load of 32
words is stalled, either by a crossbar that is never ready or by responses held back once its
16 tags are in use, and an unchecked access is handed over behind it once the older one has
sent its check report. The younger access must send its check report within the bound of the
table above while the older load is still stalled. The stall is then released and the pair is
compared as above.

- ``held_ahead``: a masked indexed load with vstart 2 and a fault-only-first load behind the
  crossbar stall, and an indexed store and a fault-only-first load behind the held
  responses, all clean.
- ``fault_ahead``: an indexed load with an access fault at element 5, an indexed store
  misaligned at element 7, a unit-stride store handed over unchecked with a PMP hole at
  element 9, and a fault-only-first load that faults at element 0. The younger access must be
  done with no request in flight and only its elements ahead of the fault performed.
- ``trim_ahead``: fault-only-first loads that trim at element 10, and masked with vstart 3 at
  element 6.
- ``probe_two``: an indexed load of 32 elements is stalled in the sequencer (both stall kinds)
  and a masked indexed store of 8 elements, whose words interleave with the load's, waits
  behind it with its check report and range sent. Eight probes must hit the word of a load
  element not yet requested (store probe), the word of the load's element 0, which waits at
  the crossbar or for its response, and the words of two store elements, and must miss for a
  load probe of a load element's word, the word of a masked-off store element and two words
  that no element touches. The bound of each answer is 10 cycles plus two and one per index
  register for the waiting store, whose registers are still in the check copies.
- ``probe_waiting``: the older checked load is stalled (both stall kinds), and two indexed
  stores wait behind it with their check reports and ranges sent, the second handed over after
  the first's check report. The first is masked with one element off and has four elements in
  one index register, the second has eight elements in one index register of 8-bit indices.
  Nine probes, alternating between the stores so that the unit loads the check copies again,
  must hit a word of each store for store and load probes and miss for the masked-off
  element, a word past the second store's elements and a word between the two. The bound of
  each answer is 10 cycles, plus for each store two cycles, one per index register and two per
  mask or index register read into the check copies, plus the cycles in which a read waits for
  its grant.

The checks ahead of the issue have cases of their own, in which the access is issued 300
cycles after its earliest issue. Its check report and range must come within the bound of the
table above and before the issue, and its first request must follow the issue.

- ``report_before_issue``: an indexed store of 16 elements, the same store masked with vstart
  3, and a unit-stride load of 32 words handed over unchecked, all clean.
- ``fault_before_issue``: an indexed load with an access fault at element 5 and an indexed
  store misaligned at element 7, whose elements ahead of the fault are performed after the
  issue.
- ``trim_before_issue``: vle32ff that trims at element 10, and masked with vstart 3 at
  element 6.
- ``probe_before_issue``: a masked indexed store and a masked indexed load of eight elements
  wait for their issue with their check report and range sent. Seven probes must hit the
  words of two active elements (a load probe only against the store) and miss a masked-off
  element, a word between two elements and a word past the last, each within the bound of
  the table for an access that has not issued, and the last one before the issue.

Every group runs a second time in the ``late_issue`` pass, whose case names begin with
``late_issue_``. There a drawn delay is 50 to 400 cycles with a chance of 75 %, and 0 to 3
cycles otherwise, so the checks, reports and probes of most accesses are done while they wait
for their issue. ``+case=late_issue`` runs that pass alone, and ``+issue=late`` makes the first
pass late as well.

``make unit-vlsu-long`` (outside CI) runs seeds 1 to 8 with 4,000 random instructions each,
and seeds 1 and 2 on a second build of the testbench without PMP (``ENABLE_PMP`` = 0) for
hart 14 in tile 3.

With the RTL of 0f6f775 and the testbench of b28ba0b, ``make unit-vlsu`` passes all 2,144
cases on seed 1 (1,072 in each pass), and ``make unit-vlsu-long`` passes all ten runs, 9,544
cases each (4,772 in each pass), seeds 1 to 8 and seeds 1 and 2 without PMP. The unit reads
for the checks every register of the index group that holds an element from 0 to
evl - 1, also those ahead of the register that holds element vstart, and ``vlsu.rst`` counts
one cycle for each of them in the check bound. The testbench's bound follows it. The two
faults found on 41cd977 (a v0 read granted after done, and a wrong start address behind an
indexed access without a body element) no longer show.

The testbench does not cover a region change while an access is in flight, random probes
while several instructions are in flight (only the ``probe_two`` and ``probe_waiting``
cases), or the unit together with the real tri_vec and crossbar.

The mutant table has six rows for tri_vlsu (M63, M64, M65, M67, M68 and M88). On the RTL of
8096372 the ``rate`` cases of the testbench kill M63, which inverts the reset of
tri_vlsu_probe, and M64, whose line is in tri_vlsu_walk and changes both walkers. Both fail two
of the ten cases, which all pass on the unmutated unit. M66 mutated the fast check of
tri_vlsu_check, which moved into the core. M68 runs the copy loop of tri_vlsu_operand once
past the last register, where the writes fall outside every copy, and eqy proves it
equivalent (``dv/mutants/equiv/M68.eqy``).

M88 drops ``wait_issued_reg[tail_slot_reg]`` from ``start_now``, so an instruction starts
once its checks are launched, before tri_vec issues it. Its row runs the
``report_before_issue`` cases, and ``a_vlsu_start_after_issue`` fails in the first of them
(``make mutants CI_MUTANTS=vlsu MUTANT_IDS="M67 M88"`` with the RTL of 0f6f775, killed in
348 s).

M65 and M67 survive the testbench and are proved equivalent by SymbiYosys on a miter of the
whole tri_vlsu (``dv/mutants/equiv/tri_vlsu_miter.sv``), in which the original and the mutated
unit get the same inputs, start in reset and have every output compared in every cycle.
Registers without a reset and undefined constants start at zero in both copies, and
``s_issue`` is a free input like the others. The engine first merges the registers that the
two copies share by signal correspondence (ABC ``scorr``) and then runs ``pdr`` on what is
left. ``make mutants-equiv IDS="M67 M65 M68"`` with the final RTL of the hand-over at queue
entry, two proofs at a time beside a layout, proved M65 in 467 s, M67 in 1,725 s and M68 in
438 s. An earlier miter of the whole
unit with ``pdr`` alone ran for about fifteen minutes on each row without a result. After
these proofs, ``make mutants CI_MUTANTS=vlsu`` kills M63, M64 and M88 and reports the three
proofs as valid.

- M65 changes the byte count of a packed step that starts past its first element. Only a
  store step does, and only a load entry of tri_vlsu_rsp uses the byte count.
- M67 changes the reset value of ``vd_reg``, which only sets the register number of a step
  entering the check stage. Every start loads it before the first step.

Cover points
------------

The cover points of the vector units are cover properties in the checkers of tri_vec, its
multiplier, fixed-point unit and divider, tri_vlsu and its response side
(``dv/checkers``). ``make coverage`` prints the hits of each, summed over every testbench
that binds them (see the Coverage section of ``verification.rst``).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - vec_queue_full
     - Every dispatch credit is held by an instruction waiting in the queue
   * - vec_queue_full_memory
     - A memory instruction enters the queue while every credit is held there
   * - vec_tags_all_held
     - All eight in-flight tags of tri_vec are held
   * - vec_vlsu_four
     - Four issued memory instructions are not done
   * - vec_vlsu_read_ahead
     - A read of a memory instruction that has not issued yet is granted
   * - vec_vlsu_handed_behind
     - A memory instruction is handed over while an older instruction waits at the head of
       the queue
   * - vec_mul_sat
     - A multiplier result saturates
   * - vec_fxp_sat
     - A fixed-point result saturates
   * - vec_div_busy
     - The divider refuses an operand while busy
   * - vlsu_fault
     - A vector access reports a fault
   * - vlsu_misaligned
     - A vector access reports a misaligned fault
   * - vlsu_buserr
     - A vector access gets an error response
   * - vlsu_request_stall
     - A tri_vlsu request is held back by the crossbar
   * - vlsu_clean_ahead
     - An unchecked access reports clean while no tag is free and steps are still to be sent
   * - vlsu_clean_before_start
     - An unchecked access reports clean while it waits in its entry behind the access in the
       sequencer
   * - vlsu_tags_full
     - All 16 tags of tri_vlsu are in flight
   * - vlsu_rsp_lanes
     - Responses arrive on more than one lane in one cycle

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Vector content
   * - ``make unit-vec``
     - The unit testbench on seed 1 (CI)
   * - ``make test-core``
     - ``random_vec_01`` to ``random_vec_04``, 300 items each, default build (CI)
   * - ``make test-top``
     - The vector load and store tests of the CI set of ``verification.rst``, among them
       vbuserr_fast (a double-bit error under a fast-checked vle32.v: bus-error interrupt,
       vstart unchanged) (CI, default build only)
   * - ``make test-top-long``
     - ``vec_random``, the program ``dv/tests/cases/vec_random.S`` (gen_vec.py seed 7, 400
       items, committed) on all 16 harts, each hart's commit log and vector log compared with
       Spike, and the other vector load and store tests, among them vfast_hold (the
       retirement hold of a fast-checked load in M mode with PMP off and in U mode under a
       granting PMP entry, printed and required to be zero) (not in CI)
   * - ``make test-vec-long``
     - The long suites above (not in CI)

Not covered
-----------

- The tri_vec unit testbench reaches memory through a model of the load-store unit with
  unit-stride accesses only. The other forms run against tri_vlsu in ``make unit-vlsu`` and at
  core and top level. Index register reads ahead of issue therefore meet the grant rule of
  tri_vec only where tri_vlsu runs beside it, at top level.
- vstart above 0 is not compared with Spike for arithmetic, only with the vstart rule applied
  to Spike's vstart 0 results. vxsat is not checked for fixed-point cases with vstart above 0.
- Illegal encodings and reserved register overlaps are never generated. Their traps belong to
  the core's directed tests.
- vl for AVL between VLMAX and 2*VLMAX is compared with Spike, which gives VLMAX. The V
  extension also allows ceil(AVL / 2).
