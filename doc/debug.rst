External debug
==============

Debug is execution based. The debug module tri_dbg in the system node holds the registers a
debugger sees, turns each abstract command into a short program, and serves that program to
the selected hart over a debug link. The hart runs the program in debug mode through its
normal pipeline and load-store paths, so the scalar latency bound and every ordering rule hold
for debugger accesses too. The registers and outcomes seen at the ports are specified in
``interface.rst`` (External debug), and the unit ports in ``units.rst``.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - tri_dbg
     - DMI registers, hart selection and status, dmactive, the debug reset sequence and the
       link registers
   * - tri_dbg_cmd
     - data, progbuf, abstractcs, command and abstractauto, the program area and the fetch
       answers
   * - tri_dbg_sba
     - System bus access: sbcs, sbaddress0, sbdata0 and the single-access AXI port
   * - tri_tile_dbg
     - The tile end of the debug link and the per-core debug reset
   * - tri_core_debug
     - dcsr, dpc, dscratch0 and dscratch1, ddata0 and ddata1, halt, resume, step and the
       program's end
   * - tri_core_trig
     - Four mcontrol6 triggers, tselect, tinfo and tcontrol

Debug link
----------

Each tile has its own link to the module, built like the event path. The module registers
its outputs and its inputs, and the tile registers both directions at its boundary, so every
signal takes two cycles each way and nothing needs flow control. Toward the tile the link
carries haltreq, resumereq and the halt-on-reset flag of every hart, the reset sequence's stop
and reset, a cache invalidation, the start and abort of a command with data0 and data1, and
the answers to fetches. Toward the module it carries halted, running, stopped and resumeack of
every hart, the fetch request of the running hart, and the end of a program with its
exception flag and ddata values. Fetches and completions carry the core number, and the module
drops any that do not come from the hart of the running command.

Only the hart that runs a command fetches, and the module answers in the cycle after the
request reaches its input register, so a fetch is answered four cycles after the hart presents
it. The program area is two 32-byte lines held in flops in the module, and a line outside it is
answered with an error, which the hart takes as an instruction access fault.

Status seen by the debugger
---------------------------

The module knows of a hart's state two cycles late. To keep that delay invisible, a resumereq
write marks the selected harts as resuming and clears their resumeack at once. While a hart is
resuming, dmstatus shows it neither halted nor running, and a command for it sets cmderr 4.
The mark is cleared when the hart's resumeack arrives, and from then on the linked halted bit
is current. haltreq needs no such mark, because the debugger waits for halted.

Commands
--------

A command is checked when it is written. An accepted command builds the 16-word program area
(transfer, then ebreak or fall-through, then the eight progbuf words and ebreaks), sends the
start with data0 and data1 to the hart, and sets busy. The hart loads data0 and data1 into
ddata0 and ddata1, runs the area from its first word and reports the end with both ddata
values, which the module copies into data0 and data1.

CSR transfers use two custom-0 instructions that exist only in debug mode. One moves ddata0 to
a CSR and the other moves a CSR to ddata0. They go through the CSR unit's own legality checks,
so a CSR that does not exist or a write to a read-only one is an illegal instruction, which in
debug mode ends the program with cmderr 3 before any register is written. No GPR is borrowed,
so dscratch0 and dscratch1 are left to the debugger.

dmactive 0 resets the registers the debugger sees but not the command engine. If a command is
running, the module sends an abort to its hart, which stops fetching, waits for its requests
and reports the end. The module keeps dmactive at 1 until that report and any system bus
response have arrived, and only then resets the registers. Because the completion carries the
core number, a late report cannot be taken as the end of a later command to another hart of
the same tile.

Debug mode in the core
----------------------

Entry is taken in execute like an interrupt of the highest priority. The instruction in
execute and everything younger are flushed, fetch stops, and the hart reports halted only when
its load slots and store acknowledgements are empty, the vector memory tracker is empty and
tri_vec is idle. A debugger command therefore reads final register values, and a halted hart
has nothing in flight. An older vector access that traps still wins, so the hart takes that
trap and halts at the handler's first instruction.

In debug mode the fetch port goes to the link instead of the tile cache. The switch is made
only with no fetch outstanding, and the fetch line buffer is cleared at every command start
because the program changes between commands. An exception in debug mode is not taken. It
ends the program with the exception flag and writes no CSR, which also keeps vstart and vl as
they were. A vector load that faults at element i has still written elements 0 to i-1 of its
destination. An error response to a debug-mode access ends the program the same way and never
reaches mip bit 16 or tri_ctrl's error status. The program ends only when every request it
issued has been answered, so a late error cannot leak into the resumed program.

The hart's requests and those of its tri_vlsu carry a marker bit in their tag while a program
runs (``TRI_TAG_DEBUG_BIT``, above every tag bit that harts and vector units number). A bank
that reads a word with a single-bit or double-bit error for a marked request answers as usual
but does not report the error, so a debugger that reads a damaged word changes neither the
ECC counters nor ERR_STATUS. The marker counts only for hart and vector sources, because the
host and the DMA channels use all five tag bits.

haltreq abandons a divide in execute, as an interrupt does, so dpc is the divide and the
divide runs again in full after the resume.

Instructions in debug mode are not commits of the program. The trace wires that the commit
monitors read, tri_ctrl's retired-instruction event and the mcycle and minstret counters all
leave them out.

Step is an instruction count of one. After a resume with dcsr.step set, the next instruction
that reaches execute once the stepped one has left is the halt point, which is the trap
handler's first instruction when the stepped instruction traps. A stepped WFI completes at
once and leaves the event bit alone, so stepping a hart whose barrier partners are halted
never hangs.

Triggers
--------

The four triggers compare in decode, beside PMP, on the PC and on the data address that decode
already computes for the mapper. The match and its action are registered with the instruction.
An action 0 match becomes a breakpoint exception in decode's exception priority, so the
request is never issued. An action 1 match enters debug mode in execute before the instruction
runs. Vector memory instructions match execute triggers only, because their element addresses
are generated in tri_vlsu after the instruction has left the core.

Debug reset
-----------

A write of ndmreset 1 starts a sequence that the module runs to its end. It raises stop on
every tile. Each hart stops at an instruction boundary, issues nothing more and reports
stopped once its requests are answered. When all 16 have stopped, the module holds them in
reset for at least 16 cycles and until ndmreset is 0, invalidates the tile caches, and then
drops reset and stop together, so the harts leave reset in the same cycle. The banks,
crossbars, network, DMA, AXI ports, tri_sync and tri_ctrl never see the reset, and because
every hart has drained first, no response is ever sent to a requester in reset.

System bus access
-----------------

tri_dbg_sba is one more requester on the AXI master, with ID 8 and one access outstanding. It
places write data in the byte lanes of the address and takes read data from them. A system bus
write marks the tile caches stale, and the module sends a cache invalidation on the link in
the cycle of the next resume, so a debugger that patched code never runs the old line.
