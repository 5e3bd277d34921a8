Core verification
=================

Core-level tests
----------------

We check ``tri_core`` on its own in ``tb_core``, with behavioural models of the tile cache,
the tile crossbar and the interrupt sources around one hart (``hart_id`` 0, ``ENABLE_PMP`` 1,
``ENABLE_VECTOR`` 1), and the hart's ``tri_vec`` beside it with its load-store ports idle as
in the tile. Programs are built with the
riscv64-unknown-elf compiler and run on the testbench and on Spike. Every retired instruction
is compared with Spike where Spike can follow the program, and the other programs check
themselves. The testbench and the tests were written from ``units.rst``, ``interface.rst``
and the trace signal list in ``core.rst``.

Testbench
~~~~~~~~~

``dv/unit/core/tb_core.sv`` contains the core and these models:

- The fetch responder holds 1 MiB of external memory at 0x8000_0000, loaded from a hex
  image. A line comes back one cycle after acceptance, or after 2 to ``+fetch_miss_max``
  cycles on a random ``+fetch_miss`` percent of requests. ``m_fetch_req_ready`` is low on a
  random ``+fetch_ready_low`` percent of cycles. Lines inside the window, lines outside the
  memory and the lines from 0x8007_F000 to 0x8007_FFFF answer with ``m_fetch_rsp_err``. A
  second request while one is outstanding, or an unaligned line address, is an error.
- The data responder performs each request when it is accepted and answers on the lane of
  its slot. ``m_data_req_ready`` comes from a flop and is low on a random
  ``+data_ready_low`` percent of cycles. A word whose window offset has bits [6:5] zero sits
  in the hart's own tile and answers in t+1 (plus 1 to ``+local_extra_max`` cycles on
  ``+local_extra`` percent of requests), other scratchpad words answer after
  ``+remote_min`` to ``+remote_max`` cycles, and responses of one bank keep issue order.
  Both lanes can be valid in one cycle. It models reads, sub-word writes, the nine AMOs and
  one reservation for LR/SC (any write to the word clears it, every SC clears it). Offsets
  0x7_E000 to 0x7_EFFF answer with err set. The register block stub
  (0x8_0000 to 0x8_2FFF) reads as 0. A request outside the window, at offset 0x8_3000 or
  above, or an AMO, LR or SC to the register block is an error, because the core must trap
  those before issue.
- Writes to the register block drive the interrupt inputs, as tri_sync would: MSIP[0]
  (0x8_1100) drives ``irq_software``, MTIME and MTIMECMP[0] drive ``irq_timer`` and the
  ``mtime`` input, and EVENT_SEND (0x8_1010) sends an ``event_pulse``. Offsets in the unused
  part of tri_ctrl serve the tests only (table below).
- A request that was presented and not accepted must stay unchanged until it is accepted,
  on both ports, and no request may be presented during reset.
- A FENCE that retires while a slot accepted more than three cycles earlier is still
  outstanding is an error, and every retired FENCE.I must have pulsed ``fence_i``.
- Each ``perf_event`` bit is counted and compared at the end: cycles since fetch enable,
  retired instructions from the trace, load and store requests accepted on the data port, and
  AMO, LR and SC instructions from the trace, and vector instructions from the trace. The
  fetch-miss bit must stay 0.
- With ``+irq_random=n`` the testbench raises the software, external or DMA interrupt at
  random, each a random 0 to 2n cycles after the previous one was cleared.
- With ``+reset_at=c`` it applies a second reset of ``+reset_len`` cycles at cycle c. The reset
  clears ``fetch_enable`` as the FETCH_EN register would, abandons the requests in flight and
  keeps the scratchpad, and ready is high in the first cycle after it.
- An event pulse that arrives while a WFI waits must retire that WFI within two cycles,
  which is the core's share of the 4-cycle barrier release. The largest delay is printed.
- Every error response must be reported on ``buserr_valid`` with its word address (two in
  one cycle are reported once, with either address). A vector bus error must be reported in
  its own cycle, or, when it meets a scalar report, in the first cycle without one, unless a
  newer vector error replaced it while it waited (``core.rst``).
- A watchdog (``+max_cycles``, 200,000 by default) fails the run.

.. list-table:: Testbench registers (window offsets)
   :header-rows: 1

   * - Offset
     - Write
   * - 0x8_0F00
     - ``irq_external`` level, bit 0
   * - 0x8_0F04
     - ``irq_dma`` level, bit 0
   * - 0x8_0F08
     - One ``event_pulse`` n cycles after the write is accepted
   * - 0x8_0F0C
     - Raise ``irq_external`` n cycles after the write is accepted
   * - 0x8_0F10, 0x8_0F14
     - Code address, then the word to write there in the fetch memory

A test ends when the program stores to ``tohost``: 1 passes, any other value fails with the
code ``value >> 1``. Without ``+code`` the testbench runs a short built-in program, so
``make unit-core`` passes on its own. ``+debug`` prints every data request, response,
retirement and interrupt level with its cycle.

Commit monitor
~~~~~~~~~~~~~~

``dv/checkers/tri_commit_mon.sv`` is bound into every ``tri_core`` and reads the trace
signals of ``core.rst``. With ``+commit_log=<prefix>`` hart h writes ``<prefix><h>.log``,
one line per instruction in program order, in the form of Spike's commit log:

.. code-block:: text

   core   0: 3 0x80000010 (0x00042503) x10 0x00000000
   core   0: exception 0x00000005, epc 0x80000014

The digit after the hart is the privilege the instruction ran in. A load, AMO, LR or SC that
sent a request keeps its line open until the late write with the same rd arrives, so its
value is the one that reached the register file. The top-level testbench uses the same
monitor.

Vector unit checker
~~~~~~~~~~~~~~~~~~~

``dv/checkers/tri_vec_checker.sv`` is bound into the hart's ``tri_vec`` in ``tb_core``, with
its cover module, as in the unit testbench and the cluster. The checkers of its multiplier,
divider, fixed-point, permutation and mask units are bound there too, so every assertion of
tri_vec runs in ``make test-core``. Its assertions check the credits
against the queue depth, every scalar result against a dispatched instruction, that a tag is
taken only when free and released only while held, that the age matrix orders the held tags,
and that no register is read or written while an older instruction still has to access it.
They run on every program of the default build, and a failed assertion stops the run, so the
case fails with the assertion's name. The vector load-store and nopmp builds put the
behavioural unit in place of tri_vec and the minimal build has no vector unit, so there the
checker is compiled but bound to nothing.

The load-store ports of tri_vec are idle here. Every slot input is 0 and no read, write or
done arrives. This is legal only because the core of the default build (``ENABLE_VLSU`` 0)
traps every vector load and store, so tri_vec never hands one over or issues one, and the
testbench reports an error if ``m_vlsu_req_valid`` or ``m_vlsu_issue`` is ever asserted. The
checks on the load-store port therefore hold trivially in ``tb_core`` and are exercised by
``make unit-vec`` and the cluster testbench.

We checked once that the checker runs here, with ``make test-core`` on two copies of the tree
whose ``tri_vec.v`` carries a planted fault. A copy that also releases the ALU's done tag when
the multiply-divide sequencer finishes stops vlegal and random_vec_01 to random_vec_04 on
``a_tag_release_held``, and a copy whose ALU writes a register without waiting for older
readers stops the same cases on ``a_write_after_older``.

Programs and comparison
~~~~~~~~~~~~~~~~~~~~~~~

Programs are linked by ``dv/tests/cases/core/link.ld``: code at 0x8000_0000 and data from
0x1000_1000 in the window. ``crt.S`` sets up the trap handler and PMP entry 7 (all memory,
RWX), and ``core_test.h`` holds the check macros. The handler returns an expected exception to
the address in s11 in M mode, with mcause in s10, mtval in s9 and mepc in s8, and counts,
logs and clears interrupts.

Spike runs with ``--isa=rv32imac_zicsr_zifencei_zicntr --priv=mu --pmpregions=8
--log-commits -l`` and the memory map ``0x1000_1000`` (0x82000 bytes) and ``0x8000_0000``
(1 MiB). ``dv/scripts/commit_compare.py`` compares, from the entry point up to the store to
``tohost``, the pc, encoding, privilege and register write of every instruction and the cause
of every exception, and then every store, AMO and successful SC against the responder's
store log. Some differences from Spike are deliberate:

- Spike places a UART on the first page of the window, so the programs keep their data above
  0x1000_1000.
- Spike opens PMP entry 0 at reset, while the core resets every entry off. ``crt.S`` writes
  all PMP configuration registers first.
- Counter reads (cycle, time, instret and their h and m forms) and mip reads compare only the
  register number.
- Register-block accesses, interrupts, fetch errors and code written by the testbench are not
  seen by Spike, so the tests that use them check themselves.

Random programs
~~~~~~~~~~~~~~~

``dv/tests/gen/gen_core.py`` writes an assembly program for a seed. It mixes ALU,
immediate and upper-immediate forms, every compressed instruction class, multiply and divide
with corner operands (0, ±1, 0x8000_0000), loads and stores of every width through three
pointers into a 4 KiB buffer covering own-tile and remote-tile words, the nine AMOs with
ordering bits, LR/SC pairs (LR A, SC A, LR A, SC B, SC A, and a lone SC), CSR
instructions on mscratch and the identity CSRs, the FENCE forms and FENCE.I, forward branches
and jumps of every kind (compressed, JAL, JALR through a register), calls, counted loops and
load-use, store-load, two-loads-in-flight and write-after-write sequences. It also places
expected exceptions (misaligned and faulting accesses, ECALL, EBREAK, an illegal word, and an
ECALL behind a slow load) and stretches of U-mode code left through ECALL. Most U-mode
stretches first program PMP entries 0 to 3 over the data buffer with random modes (off, TOR,
NA4, NAPOT of 8 bytes to 1 KiB) and permissions, so their loads, stores and AMOs fault or not
as Spike decides. Registers x1, x2, x4, x8, x9 and x24 to x31 are reserved, and the programs
have no data races. The seed also picks the responder settings: default, slow (40 % ready
low, 40 % fetch misses of up to 40 cycles, remote latency up to 40) or fast (no backpressure,
remote latency 4).

With ``--interrupts`` the program enables the software, external and DMA interrupts, which
Spike never raises, leaves mscratch to the handler and masks interrupts while it sets up
mepc, and half of these programs switch mtvec to vectored mode. The testbench then raises
the interrupts at random (``+irq_random=150``). The handler restores
everything the program can see, so we drop every interrupt and its handler up to the mret
from the core's log, and the handler's own stores from the store log, and compare the rest
with Spike. This checks that an interrupt taken at any point, including under outstanding
loads, AMOs and divides, loses or repeats nothing.

Directed programs
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Program
     - Checks
     - Expected from
   * - trap_misaligned
     - Misaligned loads, stores, AMO, LR and SC, mtval, no register or memory change
     - Spike and self
   * - trap_illegal
     - Zero and all-ones encodings, reserved compressed encodings, vector encodings
       (vsetvli, vsetvl, vadd.vv, vle32.v, vse32.v, vmv.x.s, and random ones for every OP-V
       funct3 and vector load and store width), F and D forms (also compressed), custom and
       RV64-only opcodes, missing and read-only CSRs,
       sret, machine CSRs, mret, rdcycle and WFI with mstatus.TW from U mode
     - Spike and self
   * - trap_reserved
     - An AMO with a reserved funct5 (the word is left unchanged), MISC-MEM with funct3 010 and
       SYSTEM with funct3 100 raise illegal instruction
     - Spike and self
   * - trap_ecall
     - ECALL from M and U, EBREAK and C.EBREAK, mepc
     - Spike and self
   * - trap_access
     - Loads, stores and AMOs outside the window and in its reserved ranges, mtval
     - Spike and self
   * - trap_access_regs
     - AMO, LR and SC to the register block, data accesses to external memory
     - Self
   * - fetch_fault
     - Fetch inside the window and from error lines, a 32-bit instruction split across a good
       and a faulting line (mepc and mtval)
     - Self
   * - irq_basic
     - Software, timer, external and DMA interrupts, masking in mie, priority MEI, MSI, MTI
       and bus error, DMA, MEI (the order in ``core.rst``), no nesting, vectored mtvec, WFI
       with MIE clear and with MIE set (mepc)
     - Self
   * - irq_buserr
     - Error responses to a load, a store, an AMO and two loads in flight set mip bit 16,
       which stays set until software clears it
     - Self
   * - irq_stress
     - 300 external interrupts landing on AMOs, sub-word stores, loads, divides and branches;
       every access performed once
     - Self
   * - pmp
     - U mode under TOR, NA4 and NAPOT entries on data and fetch, entry priority, MPRV, a
       locked entry that binds M mode and ignores writes
     - Spike and self
   * - csr
     - misa, mhartid, mscratch forms, mepc, mtval, mcause, mstatus.MPP, MPRV cleared by mret
       to U mode, mcounteren for U mode
     - Spike and self
   * - counters
     - minstret counts, writes, carry into minstreth, mcountinhibit on minstret and mcycle,
       rdinstret
     - Spike and self
   * - mcycle
     - mcycle and mcycleh take written words while mcountinhibit.CY holds them, the low word
       carries into mcycleh once counting resumes, rdcycle reads the same counter
     - Self
   * - time_csr
     - time and timeh follow the ``mtime`` input across a carry and ignore mcountinhibit
     - Self
   * - muldiv
     - Divide by zero, overflow, signs, MULH forms, chained results
     - Spike and self
   * - fence
     - FENCE forms and FENCE.I behind slow remote stores and loads
     - Spike, self and the FENCE check
   * - fencei
     - Code rewritten by the testbench becomes visible after FENCE.I, in another line, in
       the current line, and over a jump the predictor has learned
     - Self
   * - waw
     - The write-after-write case of the design review: lw a5 remote then lw a5 local,
       lw a5 remote then li a5, 1, with compressed, AMO, multiply, divide and CSR writers
     - Spike and self
   * - lrsc
     - LR A, SC A; lone SC; LR A, SC B, SC A (both fail); LR A, LR B; an increment loop
     - Spike and self
   * - wrong_path
     - Stores, CSR writes, faulting and illegal instructions and error-range loads on
       mispredicted paths have no effect; JALR targets that change on every pass; calls with
       rd equal to rs1
     - Spike and self
   * - reset_restart
     - A reset at four points of a program with fetches, loads, stores, AMOs and a divide in
       flight; the program starts again at the boot address and completes
     - Self
   * - wfi_event
     - The stale event case of the design review: event before the WFI, events swept
       over 16 cycles around it, two events before one WFI, an interrupt release that
       leaves the event bit set. Each following WFI must wait
     - Self and the release check

   * - vcfg
     - vsetvl over all 256 vtype values of SEW, LMUL, ta and ma with nine AVL values, reserved
       vtype bits, every immediate form, rs1 = x0 with and without rd, a kept vl with a
       changed VLMAX, vstart cleared by a vset, back-to-back vsets
     - Spike
   * - vcsr
     - Vector CSRs with VS Off, Initial, Clean and Dirty, SD, vcsr against vxrm and vxsat,
       vxsat set by a saturating add, read-only vl, vtype and vlenb, vector use in U mode
     - Spike and self
   * - vstatus
     - VS written on in both builds: vector CSRs and instructions work with the vector unit
       and stay illegal without it, VS and SD read 0 there
     - Spike and self
   * - vdispatch
     - Bursts longer than the queue, vmv.x.s at every SEW read and overwritten by the next
       instruction, back-to-back scalar results, x0 as destination, vcpop.m and vfirst.m at vl
       16, 4 and 0, a load to the busy rd
     - Spike
   * - vlegal
     - 1500 random OP-V encodings (generated by ``dv/tests/gen/gen_vlegal.py``) under random
       vtype and vl, each either trapping or not as Spike decides
     - Spike
   * - vstart
     - vstart 1 makes reductions, vcpop.m, vfirst.m, vmsbf.m, vmsif.m, vmsof.m, viota.m and
       vcompress.vm illegal and leaves vstart, other instructions run and clear it, elements
       below vstart keep their value. Spike traps every arithmetic instruction with vstart
       above 0, which the V extension allows, so this program checks itself
     - Self
   * - vorder (vlsu build)
     - Loads behind overlapping and separate vector stores, a store and an AMO behind vector
       accesses, rl AMO, LR and SC behind a vector store, strided stores with positive,
       negative and zero stride, vl 0, byte elements read as a half word, FENCE behind a
       vector store
     - Spike and self
   * - vorder_fault (vlsu build)
     - A vector store and a vector load faulting at elements 2 and 3: cause, mepc, mtval,
       vstart, elements before the fault written, no younger instruction run, an AMO behind
       the faulting store performed once after the handler
     - Self
   * - vtrim (vlsu build)
     - Fault-only-first loads at e32 and e8 trimmed to 3 and 5 elements with no trap, vl seen
       by the next CSR read and vector instruction, a masked-off faulting element that trims
       nothing, a fault at element 0 that traps with vl unchanged
     - Self
   * - vmisalign (vlsu build)
     - Unit-stride load and store and strided load and store misaligned at element 0 or 1:
       mcause 4 or 6, mtval, mepc, vstart, elements before the fault done
     - Self
   * - vprobe (vlsu build)
     - An indexed store followed by an overwrite of its index register and a load beside or
       on an element, a store beside or on an element of an indexed load, a load behind an
       indexed load, a unit-stride store with and without overlap. Exactly two probes hit and
       two miss, and both misses let the scalar access go before the vector access finishes
     - Spike and self
   * - vbuserr (vlsu build)
     - Vector load and store error responses set mip bit 16 and reach ``buserr_addr``, the
       loaded element keeps the returned data, and at least one vector error arrives in the
       cycle of a scalar one and is reported after it
     - Self
   * - vfast (vlsu build)
     - The fast check at its boundaries: ranges ending on the last byte of the scratchpad, of
       a TOR entry and of a NAPOT entry, ranges straddling the two entries and a NAPOT entry
       and entry 7, vl changed by a vset between two accesses, vsetvli right before a store
       whose new range crosses into a read-only entry (element 1 faults), vsetvli right
       before a store and a load followed by an overlapping scalar load and store, an MPRV
       change and a pmpcfg write right before a store
     - Spike and self
   * - vfast_fault (vlsu build)
     - Ranges that fail the fast check and fault element by element: one word past the
       scratchpad, an address range that wraps, a misaligned base, a misaligned stride and
       a base misaligned for the EEW. Exactly one access passes
     - Self
   * - vhold_mmode, vhold_locked, vhold_user (vlsu build)
     - The retirement hold after each access, measured and printed (``+hold_trace``): M mode
       with every PMP entry off, M mode with a locked entry inside and across the range, and
       U mode with unit-stride, strided, straddling and indexed accesses. The case fixes how
       many accesses pass and the largest hold after a passing one (0)
     - Spike and self
   * - vhold_nopmp (build without PMP)
     - The same measurement with PMP built out: unit-stride and strided loads and stores, one
       with a negative stride, in M mode, in M mode with MPRV and MPP at U, and in U mode,
       then an indexed load. All 15 unit-stride and strided accesses must pass and hold
       nothing
     - Spike and self
   * - vstride (vlsu build)
     - Strided stores whose stride register is written by the instruction just ahead (ALU,
       load, multiply), by one two ahead, and with a negative stride, each followed by a
       scalar load of its last element, which a range from the old stride would miss. All 5
       pass the fast check and hold nothing
     - Spike and self
   * - vreuse_seq (vlsu build)
     - Loads and stores of one register group back to back with arithmetic between:
       ``vle32 v4; vse32 v4; vle32 v4; vadd.vv v8,v4,v4``, an add between the load and the
       store with the second load reading what the store wrote, four loads of one group, stores
       and loads alternating on one address around a scalar store, strided and indexed forms
       with the index group rewritten between, and accesses with vl 0 between a writer and a
       reader
     - Spike and self
   * - vreuse1 to vreuse3 (vlsu build)
     - Programs of ``dv/tests/gen/gen_vreuse.py --core`` (seeds 11 to 13, 120 patterns
       each), dense in unit-stride, strided, indexed and fault-only-first accesses on three
       register groups per vtype, with vadd, vsaddu and the moves between them, several
       accesses of one group back to back and scalar accesses of the words just accessed.
       Every register and the data area are stored and read back with scalar loads. The
       behavioural unit stands in for tri_vec here, so these cases cover the core's dispatch
       and ordering, and tri_vec's own hazards are covered by the top-level cases vreuse_seq
       and vreuse1 to vreuse3
     - Spike

Vector load-store build
~~~~~~~~~~~~~~~~~~~~~~~

The ordering logic of the core is tested without tri_vlsu in a third build
(``build/unit/core/vlsu``, cases with the prefix ``vlsu_``) with ``ENABLE_VLSU`` at 1 and a
behavioural vector unit (``dv/unit/core/tb_vec_model.svh``, ``+define+TB_VEC_MODEL``) in
place of tri_vec. The model has a four-entry queue drained after random delays
(``+vec_delay_max``), executes vmv.v.*, vmv.s.x, vadd, vsaddu, vmv.x.s, vcpop.m and vfirst.m,
and plays tri_vlsu for unit-stride, fault-only-first, strided and indexed accesses without
segments. It copies the element addresses, the mask and the store data when an access starts,
reports the range, the check result and the completion after random delays
(``+vlsu_delay_max``, ``+vlsu_done_min``), answers probes after up to
``+vlsu_probe_delay_max`` cycles and performs the access at completion. OP-V instructions
wait behind a load in progress. Elements fault as follows:

- An element outside the scratchpad, or denied by PMP with the values the core had when the
  access left execute, raises an access fault, and a misaligned element raises
  address-misaligned. An element in the error page (offset 0x7_E000) also raises an access
  fault unless the access passed the core's fast check, since the page stands for a fault the
  core cannot see. A fault-only-first load trims instead when the element is not element 0.
- An access that passed the fast check and would fault is an error of the core.
- An element in the page at offset 0x7_C000 is performed and reported on
  ``m_vec_buserr_valid``, at random or, with ``+vlsu_buserr_collide``, in the cycle of a
  scalar error response.

The model flags any scalar request accepted while it holds an access with an overlapping
element still to be performed. A case can require exact counts with ``+expect_probe_hits``,
``+expect_probe_misses``, ``+expect_probe_released`` and ``+expect_trims``, and a vector bus
error beside a scalar one with ``+expect_buserr_beside_scalar``. The testbench checks that
every vector bus error is passed on to ``buserr_addr`` unless a scalar one is reported in the
same cycle. ``+vec_trace`` prints every dispatch.

``dv/checkers/tri_core_vec_checker.sv`` is bound to the core in every build. It checks that no
instruction is dispatched without a credit, no credit or scalar result comes back without an
instruction, vl and vstart stay below 128, nothing leaves execute and no scalar request is
presented while an older vector access is unchecked, that the load-store reports never
outnumber the accesses, that a trim never comes with a fault, and that a probe stays unchanged
until its answer and is never answered unasked.

Minimal build
~~~~~~~~~~~~~

The script also builds ``tb_core`` with ``ENABLE_PMP`` and ``ENABLE_VECTOR`` at 0 (in
``build/unit/core/minimal``) and runs the directed programs, except ``pmp``, and the first
five random seeds on it, with Spike at ``--pmpregions=0``. Spike makes the PMP registers
illegal when it has no regions, while this build reads them as 0, so ``crt.S`` leaves them
alone there (``-DNO_PMP``). These cases carry the prefix ``minimal_``.

Build without PMP
~~~~~~~~~~~~~~~~~

A fourth build (``build/unit/core/nopmp``) is the vector load-store build with ``ENABLE_PMP``
at 0, as in a cluster built without PMP and with its vector units. Cases ask for it with
``config: nopmp`` and carry the prefix ``nopmp_``. Spike and ``crt.S`` run as for the minimal
build, with ``--pmpregions=0`` and ``-DNO_PMP``, and a case in this build leaves the PMP
registers alone. Its only case is vhold_nopmp. The build takes about 32 s with two jobs (51 s
of CPU time) after the vector load-store build has filled the compiler cache, and the case
runs in under a second (``make test-core JOBS=2 CASES=vhold_nopmp``, with
``CORE_FLAGS=--build-only`` for the build alone).

Cover points
~~~~~~~~~~~~

The cover points of the core are cover properties in ``dv/checkers/tri_core_checker.sv``,
bound to every ``tri_core`` of ``tb_core`` and of the cluster. ``make coverage`` prints the
hits of each, summed over all runs (see the Coverage section of ``verification.rst``). The
cover points of tri_vec (``verification_vec.rst``) are counted from the default build too.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - core_irq_loads_out
     - An interrupt is taken while a data request is outstanding
   * - core_two_loads_out
     - Both data slots are busy
   * - core_data_stall
     - A data request is held back by the tile
   * - core_fence_wait
     - A FENCE or FENCE.I waits in execute for outstanding requests
   * - core_wfi_event
     - An event pulse reaches a WFI in execute
   * - core_fetch_stall
     - A fetch request is held back by the cache
   * - core_vmem_fault
     - A vector access fault is taken
   * - core_vec_trim
     - A fault-only-first load is trimmed
   * - core_probe_hit
     - An overlap probe of an indexed access hits
   * - core_probe_miss
     - An overlap probe of an indexed access misses

Running
~~~~~~~

``make test-core`` (``dv/core.mk``) builds the four testbenches through ``make build-unit-core``
and runs ``dv/scripts/core_tests.py``, which needs ``spike`` on the path (PyPI package
``spike``, which calls ``dtc`` from the Debian package ``device-tree-compiler``). Each case runs
in ``build/unit/core/runs/<case>`` with its ELF, disassembly, Spike log, commit log, store log
and testbench log. ``CASES=<regex>`` selects cases, and ``CORE_SEEDS`` and ``CORE_LENGTH``
size the random programs (20 seeds of 4000 items by default, about 7000 retired instructions
each, plus 10 seeds with interrupts). A missing tool, a build error, a Spike failure or a
time-out fails the case. The run ends with ``core: N passed, M failed``.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cases
     - Count
     - Passed
     - Failed
   * - Directed, default build (reset_restart counts four runs)
     - 36
     - 36
     - 0
   * - Random, default build
     - 20
     - 20
     - 0
   * - Random with interrupts, default build
     - 10
     - 10
     - 0
   * - Random vector programs, default build (``gen_vec.py``)
     - 4
     - 4
     - 0
   * - Directed and random, minimal build
     - 34
     - 34
     - 0
   * - Directed, vector load-store build
     - 12
     - 12
     - 0
   * - Directed, build without PMP
     - 1
     - 1
     - 0

These are the counts of the last ``make test-core`` run (117 passed, 0 failed). The whole run
takes about eight minutes with two jobs on an idle machine, most of it the four builds, which
now include tri_vec. The largest delay
from an event pulse to the retirement of a waiting WFI was 2 cycles, and the random programs
with interrupts took between 180 and 621 interrupts each.

The hold programs of ``make test-core`` printed these retirement holds (cycles an instruction
waited in execute for an unchecked vector access, after each access). The holds after failing
accesses depend on the model's random report delays (``+vlsu_delay_max=12``).

.. list-table::
   :header-rows: 1

   * - Case
     - Passed the check, hold (largest)
     - Failed the check, hold (largest)
   * - vhold_mmode (M mode, every PMP entry off)
     - 5 accesses, 0
     - 1 indexed, 61
   * - vhold_locked (M mode, locked entry)
     - 3 accesses, 0
     - 1 across the locked entry, 16
   * - vhold_user (U mode)
     - 3 unit-stride, 0, and 1 strided, 0
     - 1 across two entries and 1 indexed, 61
   * - vhold_nopmp (no PMP, M mode, MPRV, U mode)
     - 9 unit-stride, 0, and 6 strided, 0
     - 1 indexed, 69

The vhold_user and vhold_nopmp rows come from ``make test-core
CASES='vhold_(nopmp|mmode|user|locked)'``, which printed the same holds for the other two
cases, except 34 cycles after the failing access of vhold_locked.

Outside CI we also ran 150 random seeds with 60 interrupt seeds, and 60 seeds on the minimal
build, all passing (``--seeds``, ``--irq-seeds`` and ``--minimal-seeds`` of
``core_tests.py``).
