# Triangulum-VPC

Triangulum-VPC is a 16-core RV32IMAC compute cluster with Zve32x vector units for the vision block
of an XR headset SoC. Four tiles each hold four cores with their vector units, an 8 KiB instruction
cache shared by the four fetch ports, a tile crossbar and eight single-port scratchpad banks. A
system node holds the two-channel DMA engine, the AXI4 master and slave, the control registers and
the synchronisation unit. The RTL is Verilog-2005 for one 333 MHz clock on ASAP7. The specification
is `doc/interface.rst`, with the unit boundaries in `doc/units.rst` and a design note per unit, and
`sw/include/tri_regs.h` is the register header for software. This is
release 1.0, tree <to be filled>.

```
            +---------------------------- tri_cluster ----------------------------+
            |  tri_tile x4                                   tri_sysnode           |
            |  +-----------------------------------+        +-------------------+ |
            |  | 4 x tri_core (RV32IMAC, PMP)      |        | tri_dma (2 ch)    | |
            |  | 4 x tri_vec (Zve32x, VLEN 128)    |        | tri_axi master ---+-+--> m_axi (128 bit)
            |  | 4 x tri_vlsu (vector loads/stores)|        |                   | |
            |  | tri_icache (4 fetch ports)        |        | tri_axi slave  <--+-+--- s_axi (64 bit)
            |  | tri_tilexbar (arbiters)           |<-net-->| tri_ctrl          | |
            |  | 8 x tri_bank (write FIFO, AMO,    |        | tri_sync          | |
            |  |   LR/SC, SECDED)                  |        +-------------------+ |
            |  +-----------------------------------+                              |
            +---------------------------------------------------------------------+
```

## Features

- 16 in-order five-stage RV32IMAC harts with Zicsr, Zifencei and Zicntr, M and U modes, 8-region
  PMP, a 64-entry BHT and 16-entry BTB, a two-stage multiplier, an iterative divider and two
  outstanding loads under a scoreboard that also orders WAW. Load and store addresses are added and
  mapped in decode, so the crossbar arbitrates from registers.
- A Zve32x vector unit per hart (VLEN 128, four 32-bit lanes) with SEW 8, 16 and 32, LMUL 1/4 to 8,
  masking, vstart, tail and mask undisturbed, and every arithmetic, fixed-point, reduction, mask
  and permutation instruction of Zve32x. A four-entry queue, fed from the core's writeback with
  credits and freed at issue, serves an ALU for one 128-bit register per cycle, a three-stage
  multiplier, an iterative divider on four elements at a time, a permutation, reduction and mask
  unit, and a flop register file with a write port per unit. Eight in-flight tags keep chaining,
  WAR and WAW correct with several readers and writers of a register in flight, and every unit
  releases a source register once read (vrgather keeps its data source until done). The core owns
  vtype, vl, vstart, vxrm, vxsat, vlenb and mstatus.VS and executes vsetvli, vsetivli and vsetvl.
- A vector load-store unit per hart for every Zve32x memory form with masks and vstart:
  unit-stride, strided (zero and negative strides included), indexed ordered and unordered (8, 16
  and 32-bit indices), segments of 2 to 8 fields, vlm.v, vsm.v, whole-register and
  fault-only-first. An access that passes the core's fast range check in the two stages after
  decode (no wrap, aligned base and stride, one window region, one granting PMP entry or M mode
  without a locked entry in the way) never holds retirement, and indexed or failing accesses take
  per-element checks ahead of the requests, so traps are precise through vstart. The unit issues
  one word request per cycle as bulk traffic, packs unit-stride elements into words, overlaps up to
  four consecutive instructions sharing 16 tagged requests and writes the register file in element
  and program order from responses in any order. Younger scalar accesses wait behind overlapping
  older vector accesses, found for indexed ones by an overlap probe.
- 512 KiB of scratchpad in 32 banks, each with a four-entry write FIFO with forwarding, an AMO unit
  for all of RV32A, a reservation entry per hart and optional SECDED (39,32) with error injection.
  Words are interleaved by default, and four programmable 2D regions apply a row XOR that keeps
  32-row column walks on distinct banks.
- Tile crossbars and a fixed-depth network rank scalar above bulk traffic with aging counters, so a
  scalar load or AMO completes within 40 cycles of its presentation under any load. Among bulk
  requests at a bank the system node lane ranks above the vector units and links, which still get
  every third bulk grant when they wait (BULK_AGE_LIMIT 2), and an aged bulk request of a link
  takes the next lane that scalar traffic leaves free, ahead of later ones.
- A two-channel DMA engine walks descriptor chains in the scratchpad: 1D and 2D transfers both
  ways, any byte alignment, signed strides, up to 16 read and 8 write bursts in flight, descriptors
  read and checked ahead during the previous one's bursts, per-descriptor error codes in chain
  order on an error or abort, abort with bursts in flight, and completion and error interrupts to
  the host lines and to every hart (mip bit 17). Staging is in two-port register-file macros with a
  three-entry quad FIFO behind the realignment. Each word of a quad leaves on its own bank lane as
  its bank has a credit, and eight-entry tile lane buffers cover the seven-cycle credit loop.
- A per-tile 8 KiB 4-way instruction cache with next-line prefetch and FENCE.I that discards
  refills in flight.
- A 128-bit AXI4 master shared by cache refills and the DMA with ID remapping, and a 64-bit AXI4
  slave (INCR, WRAP, FIXED, narrow transfers) for the host to reach the scratchpad and registers.
- Eight hardware barriers, event flags with WFI wake, mtime, mtimecmp and msip per hart, boot
  address and fetch enable per hart, 64-bit performance counters and error status.
- Build parameters `ENABLE_VECTOR`, `ENABLE_SECDED` and `ENABLE_PMP` remove the vector units (every
  vector encoding and CSR is then illegal), SECDED and PMP, and the build without all three is
  linted and tested.

## Measured results

Each row names its make target, and a row that names no commit was measured on the release tree.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Load-to-use, own tile / other tile | 2 / 5 cycles | 2 / 5 | `make test-top` (lat_local), `make unit-xbar` |
| Load or store whose address is the value just loaded, own tile / other tile | 3 / 6 cycles (specification) | 3 / 6 | `make test-top` (lat_addr) |
| Worst scalar load or AMO from presentation, 16 harts and host bursts on one bank | 40 cycles | 32 | `make test-top` (hammer) |
| Worst scalar latency, crossbar and network hammers | 40 cycles | 35 | `make unit-xbar` |
| Worst wait of a vector or link bulk head at a bank saturated by the system node lane, without / with a 16-hart load hammer | 20 / 860 ready cycles (specification) | 20 / 860 | `make unit-xbar` |
| Worst scalar load or AMO, 16 harts and both DMA channels on one bank | 40 cycles | 32 | `make test-top` (dma_hammer) |
| Worst scalar load or AMO, 16 harts and vector traffic from every hart on one bank | 40 cycles | 32 | `make test-top` (vhammer) |
| Worst scalar load or AMO, 16 harts with vector traffic and both DMA channels on one bank | 40 cycles | 24 | `make test-top` (vdma_hammer) |
| Random programs with every vector load and store form on 16 harts, commit by commit with vector register writes | match Spike | match | `make test-top` (vec_mem) |
| Vector load-store unit against its reference model, every form, faults, probe, 16 tags and four instructions in flight | no failure | 1011 passed, 0 failed | `make unit-vlsu` |
| Retirement hold of a vector access that passes the fast check, core level: unit-stride in M mode with PMP off, with a locked entry, in U mode, with PMP built out / strided in U mode, with PMP built out and with the stride register just written | 0 cycles | 0 / 0 | `make test-core` (vhold_mmode, vhold_locked, vhold_user, vhold_nopmp, vstride) |
| The same at the top level, vle32.v in M mode with PMP off / in U mode under a PMP entry | 0 cycles | 0 / 0 | `make test-top` (vfast_hold) |
| Barrier release after the last arrival | 4 cycles | 4 | `make test-top` (barrier, barrier_wfi, barrier16) |
| 16 harts x 64 atomic increments | 1024 | 1024 | `make test-top` (amo_add, amo_lrsc and their ECC forms) |
| DMA read bandwidth on 8x8 access units, 16 harts running the vector interpolation kernel with tri_sync barriers | 90% | 98.2% (quads left in 99.0% of cycles with one waiting; kernel outputs match NumPy) | `make test-top` (dma_accept) |
| Worst scalar load or AMO in that run | 40 cycles | 21 | `make test-top` (dma_accept) |
| The same with the kernel's barriers polling a scratchpad word | none | 80.6% (quads left in 82.1% of cycles with one waiting; worst scalar load or AMO 24 cycles; kernel outputs match NumPy) | `make test-top` (dma_accept_spin) |
| DMA read bandwidth on 8x8 access units, 16 harts running a scalar kernel, build without vector units, SECDED and PMP | 90% | 96.8% | `make test-top-minimal` (dma_accept) |
| DMA read bandwidth, both channels on 2D rows of 1 KiB in the DMA testbench, 120-cycle memory | 90% | 96.6% | `make unit-dma` (bandwidth) |
| Quads leaving the staging buffer with the lanes always free, one channel | a quad every cycle | 97.3% of cycles | `make unit-dma` (quad_rate_free_lanes) |
| DMA read quads of one channel answered by all four tiles in one cycle / quads whose words return in reverse lane order, harts holding the lane banks in bursts started by a barrier | at least one each | 37 cycles / 97 of 1,524 quads (seed 1) | `make test-top` (dma_spm_tiles) |
| DMA read bandwidth on one-beat raster rows | at most 13% (bound of the specification) | 12.4% | `make test-top` (dma_raster) |
| 8-tap interpolation on 64x64 16-bit pixels, 16 harts | 60% of the peak 16-bit MAC rate (64 per cycle) | 60.4% on warm instruction caches (1,788 cycles: horizontal pass 1,001, vertical 746), 12.6% cold (8,585 cycles); every output matches NumPy | `make test-top` (kernel) |
| Line and branch coverage of the shipped RTL, merged over every CI run of both builds | 90% each | 100.0% of 1,348 line points, 99.5% of 1,990 branch points, no exclusion | `make coverage` |
| Cover points of the test plans | every point hit | 70 of 70 (cover_vec_tags_all_held 4 hits, from the tags_all_held cases of `make unit-vec`) | `make coverage` |
| Mutant rows of the units in `dv/mutants/ci_units.txt` | none surviving, at most two waived | 50 killed, 11 proved equivalent (M65 and M67 rerun on this tree after `tri_xbar_core_map.v`, which their miter reads, was formatted, the other nine on earlier trees whose files they read are unchanged), 2 waived of 63 | `make mutants`, proofs by `make mutants-equiv` |
| Formal proofs (mapper, arbiter bound and aging, reservations, write FIFO, order and one response through link, crossbar and bank, load-store tags, DMA staging entries) | all proved | 7 of 7 | `make formal` |
| Full cluster on commit fb0d742, hierarchical synthesis timed whole before placement, one corner at a time: setup slack at WC / BC, hold at WC / BC before hold repair | 300 ps or more of setup slack | +479.8 / +1766.0 ps, +2.6 / -0.9 ps | `make synth BLOCK=tri_cluster`, `make synth-timing BLOCK=tri_cluster TIMING_CORNER=WC TIMING_REG2REG=0`, and `TIMING_CORNER=BC` |
| Full cluster cells and area, per module in `doc/implementation.rst` | none | 6,347,042 cells and 76 macros, 993,120 um² | `make synth BLOCK=tri_cluster`, `make synth-modules BLOCK=tri_cluster` |
| Control outputs known after reset from X, tri_bank synthesized and routed netlists, routed netlists of tri_sync (both layouts), tri_axi (all three), the three system node units, tri_ctrl, tri_vec_perm, tri_vec_regfile and tri_net_rsp_link, in Icarus | all known | 5 of 5 for 32 cycles in both bank netlists, 4 of 4 in tri_sync, 18 of 18 in tri_axi, 7 of 7 in regbus, 4 of 4 in both host layouts, 2 of 2 in hostrsp, 6 of 6 in tri_ctrl at `PERF_HARTS` 8, 4 of 4 in tri_vec_perm, every output (3 of 3) of tri_vec_regfile at `WIDTH` 64, 1 of 1 in tri_net_rsp_link (6 of 6 with its release, count and overflow outputs) | `make xstart BLOCK=<block>`, with `XSTART_NETLIST=<synthesized netlist>` for the bank's synthesized one and `XSTART_OUTPUTS=.` for the register file |
| Top-level case with a netlist of the first cluster run in place of the RTL: tri_dma (dma_mixed) / tri_net (amo_add) | pass | pass / pass | `make gate-top GATE_NETLIST=<cluster 1_2_yosys.v> GATE_MODULE=tri_dma GATE_REPLACES=tri_dma GATE_CASE=dma_mixed`, and the same with tri_net and amo_add |
| Top-level cases with the routed tri_sysnode_host of commit 4893032 in place of its RTL: dma_mixed / dma_hammer | pass | pass / pass (dma_hammer: 606 and 600 words checked, worst scalar load or AMO 32 cycles) | `make gate-top GATE_NETLIST=<6_final.v of make pnr BLOCK=tri_sysnode_host> GATE_MODULE=tri_sysnode_host GATE_REPLACES=tri_sysnode_host GATE_CASE=dma_hammer` |
| Top-level cases with a synthesized unit of commit c959c27 in place of one instance of tile 0: tri_core of hart 0 (smoke, hammer) / tri_icache (smoke, hammer) / tri_tilexbar (hammer, smoke, amo_add) / tri_vlsu of hart 0 (vmem_smoke, vec_mem) / tri_vec of hart 0, commit 7915068 (vmem_smoke, vec_mem) | pass | pass / pass / pass / pass / fail (hammer: worst scalar load or AMO 32 cycles; vec_mem: 16 harts match Spike; tri_vec: the programs pass and the commits match, but hart 0 has no vector write log to compare) | `make gate-top GATE_NETLIST=<1_2_yosys.v of make synth BLOCK=<unit>> GATE_MODULE=<unit> GATE_REPLACES=<instance path> GATE_CASE=<cases>` |
| `.ci/run` from a clean clone pinned to two CPUs (`taskset -c 0,1 bash .ci/run`) | 90 minutes | 3,235 s (54 min) on commit fb0d742, from a fresh clone without a compiler cache, with CI=true and an empty HOME, beside a cluster synthesis (not pinned) and two gate-level builds (pinned to two other CPUs). Its test stage took 258 s for the core suite, 962 s for the minimal cluster testbench and 2,159 s for the default one with its cases (42.5 CPU-minutes), two at a time. Unpinned on all eight CPUs it passed in 1,041 s on commit b1cf9bd beside a synthesis job, in 580 s on fb0d742 with a warm compiler cache and in 1,163 s on 4f8584b from a fresh clone without a compiler cache | `make ci`, run by `.ci/run` |

Per-block synthesis, timing and layout figures are in `doc/implementation.rst` (Results, Layouts).
Laid out with every check met: tri_bank, tri_sync (second attempt), tri_axi (third attempt), tri_sysnode_regbus, tri_sysnode_host (again on commit 4893032), tri_sysnode_hostrsp and tri_vec_perm at their default size, tri_ctrl at `PERF_HARTS` 8, tri_vec_regfile at `WIDTH` 64 and tri_net_rsp_link. Missed: tri_net at two tiles after two attempts, and its request link, register link and system node port, which stop in the hold repair. Not run: tri_icache (started and stopped for time), tri_core, tri_vec_md_seq, tri_vec_alu_seq, tri_vlsu, tri_dma and tri_tilexbar at two tiles.

## Running

The tools are Verilator 5, slang, Yosys with its slang frontend, SymbiYosys, eqy,
riscv64-unknown-elf-gcc with picolibc, the device-tree compiler, ccache, Python 3 and Spike from
the PyPI package `spike`, which ships the Spike simulator binary. `.ci/run` installs what is
missing and then runs `make ci`, which runs lint, elab and formal side by side, then test, coverage
and mutants. The cluster testbench is compiled at -O1, because GCC takes over five times longer on
its instrumented C++ at Verilator's default -Os (the cases then run 14 to 40% slower).
`doc/verification.rst` describes the test runs, coverage and mutants.

| Target | What it runs | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build, on the build with vector units, SECDED and PMP removed, and on tri_ctrl at its layout size (`PERF_HARTS` 8) | yes |
| `make elab` | Yosys reads the whole cluster in both builds and checks for latches, combinational loops, undriven and multiply driven nets | yes |
| `make formal` | the seven SymbiYosys proofs of the Measured results (`doc/verification.rst`), 8.5 minutes wall-clock and 3.7 CPU-minutes on a shared machine | yes |
| `make test` | every testbench and suite of `dv/ci_units.txt`, `nproc` at a time and longest first, with known failures from `dv/known_failures.txt` reported but not counted, each run writing its coverage data to `build/cov` | yes |
| `make test-core`, `make test-top`, `make test-top-minimal` | core-level directed and random programs, scalar and vector, compared with Spike commit by commit, and cluster-level programs and host traffic in both builds | yes |
| `make unit-NAME` | one unit testbench from `dv/unit/NAME`, for example `vec` on cases computed by Spike in the flow, `vsmoke` a short random smoke set, `vmul`, `vdiv`, `vfxp` and `vperm` against models of the V rules (and Spike results for vperm), `dma` with the AXI memory model and a bank-side model, `net` at its own ports with tile and system node models (lane filling, link aging, order, routing and reset under traffic), `vlsu` against a reference model of the V rules with a crossbar and bank model and `vlsursp` its response side alone, and `sysnode_reduced` the system node testbench with tri_ctrl at `PERF_HARTS` 8, whose unbuilt counters must read zero and ignore writes | those in `dv/ci_units.txt`, which `sysnode_reduced` is not |
| `make coverage` | merges the coverage data of the test stage and checks line and branch coverage and every cover point | yes |
| `make mutants` | the mutant rows of every unit of `dv/mutants/ci_units.txt`, each on a copy of the tree built with the test flags through ccache and running only the test that kills it, with committed results for the rows with an equivalence proof and no run of the waived rows | yes |
| `make mutants-equiv` | reruns the equivalence proofs of the mutant rows (`IDS=` for some) and rewrites `dv/mutants/equiv/status.tsv`, before a release and whenever a file a proof reads changes, which `make mutants` reports as a stale proof | no |
| `make unit-dma-long`, `make test-vec-long`, `make unit-vlsu-long`, `make test-top-vec-long` | longer random DMA, vector, load-store and top-level vector memory suites on more seeds | no |
| `make formal-vlsu-rsp`, `make model`, `make format`, `make format-check` | bounded check (22 cycles) of the load-store unit's response side, the Murphi protocol models, and Verible on every RTL file with the committed settings in `rtl/verible_format.flags`, rewriting them or only reporting the files it would change | no |
| `make synth`, `make pnr`, `make pnr-results`, `make xstart`, `make paths`, `make synth-timing`, `make synth-modules`, `make module-timing` (`BLOCK=top`, `MODULE=name`) | the OpenROAD flow on one block, the routed figures of every laid-out block, a routed netlist started from X in Icarus, OpenSTA path groups on the synthesized netlist of a block, that netlist timed again, its cells and area per module, or one of its modules timed on its own (`doc/implementation.rst`) | no |
| `make gate-top GATE_NETLIST=... GATE_MODULE=... GATE_REPLACES=...` | short top-level cases on one build (smoke unless `GATE_CASE` names others) with every instance of a module, or one instance by path, replaced by a netlist flattened with the Liberty cell functions (the whole cluster and one tile do not fit the build machine, `doc/implementation.rst`) | no |

## Known issues

- The interpolation kernel meets the 60% target by 12 cycles (60.4%, 1,788 warm cycles against 1,800, `make test-top`, kernel), within the variation of about 70 cycles seen between instruction orders, because the horizontal and vertical passes still take about 1.7 and 1.5 times their multiplier time, mostly with multiply-adds waiting for load data and slides waiting for the permutation unit (`doc/kernel.rst`).
- tri_dma synthesizes to 68,742 cells and eight register-file macros with the quad FIFO, above the 40,000 cells up to which a block is laid out whole, so it cannot be laid out whole, and tri_vlsu is 51,754 cells (commit c959c27).
- tri_vec synthesizes to 212,640 cells (commit 7915068; 211,173 when the tags came in), above the 205,357 of the in-order queue that the eight in-flight tags were to keep, and fewer tags or shared age logic, neither tried, would win the cells back.
- tri_tilexbar is 98,509 cells against its 60,000-cell budget and above the 88,945 it had before the bulk tiers and eight-entry lane buffers, mostly in the eight bank multiplexers, the lane buffers and fanout buffers, and its path from the network ingress to the bank port had 1,069 ps of logic, about 70 ps over its 1,000 ps budget, with 634.5 ps of slack, in the last tile run (`make paths BLOCK=tri_tile`, not rerun since).
- The full cluster is timed one corner at a time with a 16 GB swap file added (`make synth-timing BLOCK=tri_cluster TIMING_CORNER=WC TIMING_REG2REG=0` and `TIMING_CORNER=BC`), without a register-to-register report and without its reset tree from the synchronizer, which has not been timed, because its netlist needs more memory to time than the 23 GB build machine has.
- The tile with its vector units has been timed only as a module of the cluster netlist (`make synth BLOCK=tri_tile` has not been rerun since the tile's units are kept as levels), and no tile has run as a gate-level netlist, because its 1.48 million cells would need about 42 GB for Verilator alone (scaled from the tri_net run), more than the build machine has.
- `make gate-top` has run only with the tri_bank netlists (every bank and one bank), the tri_dma and tri_net netlists of the first cluster run, the routed tri_sysnode_host and the synthesized units of tile 0, without the commit comparison for tri_core and the vector write comparison for tri_vec (whose vmem_smoke and vec_mem therefore fail although the programs pass), because their monitors read signals inside the RTL units.
- tri_icache, tri_core, tri_vec_md_seq, tri_vec_alu_seq, tri_vlsu, tri_dma and tri_tilexbar at two tiles have not been laid out, because one layout runs at a time, and the tri_icache layout was stopped for time in the router's second pass.
- tri_net misses its layout at two tiles after two attempts, and by its units only the response link meets, while the request link (+8.0 ps), register link (+3.0 ps) and system node port (-13.0 ps) stop in the hold repair at the flow's buffer limit, likely because the 20 ps that the SDC's minimum port delays leave on each side of an assumed 130 ps clock tree are less than these trees' spread (not measured), and those delays have not been changed (`doc/implementation.rst`, Blocks not laid out).
- The X-start check has run only on the netlists of tri_bank and the routed ones of the other nine blocks that met their layout.
- A strided vector access whose stride register is written by the instruction just ahead of it (or by a multiply in memory, or a pending load) waits in decode until the value is in a flop, as a load base register does, because its stride product is formed in decode.
- An indexed access reports the whole address space as its range, so every younger scalar access behind it waits for the overlap probe (up to 9 cycles), and a fault-only-first load holds younger instructions until it is done.
- The vector ALU and multiplier hold their source registers until the instruction is done when the vs1 and vs2 groups overlap.
- When a vector and a scalar bus error meet in one cycle, BUSERR_ADDR keeps the vector address, as `doc/interface.rst` specifies, and software finds the other word by reading the loaded words again.
- The mutant rows M57, M59 (tri_dma) and M66 (tri_vlsu) left the table, because the DMA read-ahead and the fast check in the core removed their lines, and no new rows were drawn.
- A change to a file that a mutant proof reads fails `make mutants` until `make mutants-equiv` has been rerun and `dv/mutants/equiv/status.tsv` committed, and every proof reads `rtl/include`, so a change there makes all eleven stale.
- The formal proofs of order and one response per request (without bulk traffic), of the arbiter (4 harts, 4 bulk heads, AGE_LIMIT 6, BULK_AGE_LIMIT 2) and of the DMA staging entries (16 of 128, macros returning free data) run at reduced sizes, because the full sizes did not finish (`doc/verification.rst`).
- Spike traps vector arithmetic with vstart above 0, which the design executes from vstart, so `make unit-vec` checks those cases by the rule that elements below vstart keep their old value, without vxsat.
- When AVL lies between VLMAX and 2 x VLMAX, vsetvl sets vl to VLMAX, as Spike does.
- A load or store whose address register is the value just loaded executes one cycle later (3 cycles in the own tile, 6 in another), because its address is added and mapped in decode.
- Two mutants are waived (`dv/mutants/waivers.tsv`), M28 because it changes a decoder default that the decode exception always masks, and M50 because it changes the reset value of a sequencer register loaded before it is read and its miter proof ran 40 minutes without a result.
- The tri_vlsu reference model was written from the specification by the same team that ran it against the RTL early and covers no region change or reset during an access, and its builds without PMP and for a hart of tile 3 run only in `make unit-vlsu-long` (the top-level vector memory programs are compared with Spike).
- The bounded check of tri_vlsu's response side (22 cycles, `make formal-vlsu-rsp`) ran before the overlap change and not since.
- The AXI slave completes read bursts in one order and write bursts in one order, whatever their IDs, so a slow burst delays other IDs, and the host stream moves one word per cycle with at most two responses pending per bank.
- A next-line prefetch that finds the prefetch slot busy is dropped, and every FENCE.I during a refill costs the waiting port another memory round trip.
- With stores alone the bank write FIFO never holds more than one entry, because it drains in every free port cycle, so the full-FIFO cases are reached only through SECDED corrections.
- The last 128-byte block of the scratchpad can never be inside a 2D region, because a region limit is an exclusive 12-bit block number.
- No link bulk request in the cluster reaches the age limit, because four cores with two requests outstanding each cannot keep a link's four lanes busy that long, so the aged pick and net_bulk_aged are reached only in `make unit-net`, and the bound of 15 refusals at the link's ports is argued in `doc/xbar.rst` and asserted, not proved.
- The full mix of review row 34 (two bulk sub-word writes granted back to back, then an aged bulk sub-word write, ahead of one scalar request) probably cannot happen, because any bulk grant resets the age counter, so `make unit-xbar` reaches each part of it separately.
- Spike from PyPI places a UART at 0x1000_0000, inside the cluster window, so the test flow hands Spike a device tree without it and core-level programs keep their data above the window's first 4 KiB, and this Spike build takes VLEN only from the ISA string (`zvl128b`).

## Known limits

- DMA reaches 80.6% of the AXI read bandwidth when software spins on one scratchpad word, against 98.2% at tri_sync barriers (`make test-top`, dma_accept_spin and dma_accept), because a bank kept busy by scalar polling grants bulk traffic once in every AGE_LIMIT + 1 cycles and a DMA word waiting for it holds its lane and the quad FIFO, so software that waits for other harts should use the barriers of tri_sync with WFI.
