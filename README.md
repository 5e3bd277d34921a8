# Triangulum-VPC

Triangulum-VPC is a 16-core RV32IMAC compute cluster with Zve32x vector units for the vision
block of an XR headset SoC. Four tiles each hold four cores with their vector units, an 8 KiB
instruction cache shared by the four fetch ports, a tile crossbar and eight single-port
scratchpad banks. A system node holds the two-channel DMA engine, the AXI4 master and slave,
the control registers and the synchronisation unit. The RTL is Verilog-2005 for one 333 MHz
clock on ASAP7.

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

- 16 in-order five-stage RV32IMAC harts with Zicsr, Zifencei and Zicntr, M and U modes,
  8-region PMP, a 64-entry BHT and 16-entry BTB, a two-stage multiplier and an iterative
  divider, and two outstanding loads under a scoreboard that also orders WAW. Load and store
  addresses are added and mapped in decode, so the crossbar arbitrates from registers.
- One Zve32x vector unit per hart (VLEN 128, four 32-bit lanes): SEW 8, 16 and 32, LMUL 1/4
  to 8, masking, vstart, tail and mask undisturbed, and every arithmetic, fixed-point,
  reduction, mask and permutation instruction of Zve32x. A four-entry queue fed from the core's
  writeback with credits, an ALU that handles one 128-bit register per cycle, a three-stage
  multiplier and an iterative divider on four elements at a time, a permutation, reduction and
  mask unit, a flop register file with a write port per unit and a per-register scoreboard for
  chaining, WAR and WAW. The core owns vtype, vl, vstart, vxrm, vxsat, vlenb and mstatus.VS
  and executes vsetvli, vsetivli and vsetvl.
- One vector load-store unit per hart for every Zve32x memory form: unit-stride, strided (zero
  and negative strides included), indexed ordered and unordered with 8, 16 and 32-bit indices,
  segments of 2 to 8 fields, vlm.v and vsm.v, whole-register and fault-only-first accesses, with
  masks and vstart. A two-cycle fast range check and per-element checks (alignment, window,
  PMP) run ahead of the requests, so traps are precise through vstart. It issues one word
  request per cycle as bulk traffic, packs the elements of a word for unit-stride accesses,
  keeps up to 16 tagged requests in flight and writes the register file in element order from
  responses that arrive in any order. The core keeps younger scalar accesses behind
  overlapping older vector accesses, checking indexed accesses through an overlap probe.
- 512 KiB of scratchpad in 32 banks. Each bank has a four-entry write FIFO with forwarding, an
  AMO unit for all of RV32A, a reservation entry per hart and optional SECDED (39,32) with
  error injection.
- Word interleaving by default and four programmable 2D regions whose row XOR keeps 32-row
  column walks on distinct banks.
- Tile crossbars and a fixed-depth network with scalar traffic above bulk traffic and aging
  counters, so a scalar load or AMO completes within 40 cycles of its presentation under any
  load.
- Two-channel DMA engine walking descriptor chains in the scratchpad: 1D and 2D transfers in
  both directions, any byte alignment, signed strides, up to 16 read and 8 write bursts in
  flight, a staging buffer that writes aligned quads to four banks per cycle, per-descriptor
  error codes, abort with bursts in flight, and completion and error interrupts to the host
  lines and to every hart (mip bit 17).
- Per-tile 8 KiB 4-way instruction cache with next-line prefetch and FENCE.I that discards
  refills in flight.
- 128-bit AXI4 master shared by cache refills and the DMA with ID remapping, and a 64-bit AXI4
  slave (INCR, WRAP, FIXED, narrow transfers) through which the host reaches the scratchpad and
  registers.
- Eight hardware barriers, event flags with WFI wake, mtime, mtimecmp and msip per hart, boot
  address and fetch enable per hart, 64-bit performance counters and error status.
- Build parameters `ENABLE_VECTOR`, `ENABLE_SECDED` and `ENABLE_PMP` remove the vector units
  (every vector encoding and vector CSR is then illegal), SECDED and PMP, and the build with all
  three removed is linted and tested.

The specification is `doc/interface.rst`, with the unit boundaries in `doc/units.rst` and a
design note per unit. `sw/include/tri_regs.h` is the register header for software.

## Repository

| Folder | Contents |
|---|---|
| rtl/ | Verilog-2005 RTL, file lists `tri_cluster.f` and `sim_models.f` (behavioral RAM models) |
| dv/ | testbenches, bound checkers, reference model, test programs (`dv/tests/cases`), Murphi models, mutant table |
| doc/ | specification, unit notes, design review, protocol models, verification plans, implementation |
| syn/ | elaboration check and the OpenROAD flow configuration |
| sw/include/ | C register header |

## Running

The tools are Verilator 5, slang, Yosys with its slang frontend, SymbiYosys and eqy,
riscv64-unknown-elf-gcc with picolibc, the device-tree compiler, ccache and Python 3. Spike
comes from the PyPI package `spike`, which ships the Spike simulator binary. `.ci/run` installs
what is missing and then runs the test command, which runs lint, elab, formal, test, coverage
and mutants in that order:

```
make ci
```

The test builds carry Verilator line and user coverage, and every run writes its own data
file to `build/cov`, which the coverage stage merges. The test stage runs the entries of
`dv/ci_units.txt` `nproc` at a time, longest first. Verilator compiles through ccache
(`build/ccache`), and a mutant copy builds with the test flags, so it recompiles only the files
of the module it changes. Each mutant row runs only the test, or the cases, that kill it. The
equivalence proofs of the mutant rows run in `make mutants-equiv`, outside CI, before a release
and whenever a file a proof reads changes; `make mutants` reports their committed results as not
rerun, and fails on a proof whose files have changed since. The two waived rows are not run.

Before these changes `.ci/run` took about 68 minutes on 8 cores and about 260 CPU-minutes, of
which the mutant rows took about 150. The time on two CPUs (`taskset -c 0,1 bash .ci/run`) has
not been measured since.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and on the build with vector units, SECDED and PMP removed |
| `make elab` | Yosys reads the whole cluster in both builds and checks for latches, combinational loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proof of the address mapper properties |
| `make mutants` | the mutant rows of every unit listed in `dv/mutants/ci_units.txt`, each on a copy of the tree built with the test flags, running only the test that kills it; rows with an equivalence proof report its committed result without rerunning it, and waived rows are not run |
| `make mutants-equiv` | reruns the equivalence proofs of the mutant rows (`IDS=` for some) and rewrites `dv/mutants/equiv/status.tsv`; run it before a release and whenever a file a proof reads changes, which `make mutants` reports as a stale proof (not part of CI) |
| `make test` | every testbench and suite listed in `dv/ci_units.txt`, `nproc` at a time, with known failures from `dv/known_failures.txt` reported but not counted; every run writes its coverage data to `build/cov` |
| `make unit-NAME` | one unit testbench from `dv/unit/NAME` |
| `make test-core` | core-level directed and random programs, scalar and vector, compared with Spike commit by commit |
| `make unit-vec`, `make unit-vsmoke` | the tri_vec testbench on cases computed by Spike in the flow, and a short random smoke set |
| `make unit-vmul`, `unit-vdiv`, `unit-vfxp`, `unit-vperm` | the vector multiplier, divider, fixed-point and permutation units against models of the V rules (and Spike results for vperm) |
| `make unit-dma` | the DMA engine with the AXI memory model and a bank-side model |
| `make unit-vlsu`, `make unit-vlsursp` | the vector load-store unit against a reference model of the V rules with a crossbar and bank model, and its response side alone |
| `make test-top`, `make test-top-minimal` | cluster-level programs and host traffic in both builds |
| `make model` | the Murphi protocol models (not part of CI) |
| `make unit-dma-long`, `make test-vec-long`, `make unit-vlsu-long`, `make test-top-vec-long` | longer random DMA, vector, load-store and top-level vector memory suites on more seeds (not part of CI) |
| `make formal-vlsu-rsp` | bounded check (22 cycles) of the load-store unit's response side (not part of CI) |
| `make synth BLOCK=top`, `make pnr BLOCK=top` | the OpenROAD flow on one block (not part of CI) |
| `make paths BLOCK=top` | OpenSTA path groups on the synthesized netlist of a block (not part of CI) |

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Load-to-use, own tile / other tile | 2 / 5 cycles | 2 / 5 | `make test-top` (lat_local), `make unit-xbar` |
| Load or store whose address is the value just loaded, own tile / other tile | 3 / 6 cycles (specification) | 3 / 6 | `make test-top` (lat_addr) |
| Worst scalar load or AMO from presentation, 16 harts and host bursts on one bank | 40 cycles | 32 | `make test-top` (hammer) |
| Worst scalar latency, crossbar and network hammers | 40 cycles | 35 | `make unit-xbar` |
| Worst scalar load or AMO, 16 harts and both DMA channels on one bank | 40 cycles | 32 | `make test-top` (dma_hammer) |
| Worst scalar load or AMO, 16 harts and vector traffic from every hart on one bank | 40 cycles | 32 | `make test-top` (vhammer) |
| Worst scalar load or AMO, 16 harts with vector traffic and both DMA channels on one bank | 40 cycles | 30 | `make test-top` (vdma_hammer) |
| Random programs with every vector load and store form on 16 harts, commit by commit with vector register writes | match Spike | match | `make test-top` (vec_mem) |
| Vector load-store unit against its reference model, every form, faults, probe, 16 tags in flight | no failure | 936 passed, 0 failed | `make unit-vlsu` |
| Barrier release after the last arrival | 4 cycles | 4 | `make test-top` (barrier, barrier_wfi) |
| 16 harts x 64 atomic increments | 1024 | 1024 | `make test-top` (amo_add, amo_lrsc and their ECC forms) |
| DMA read bandwidth on 8x8 access units, 16 harts running a scalar load and store kernel | 90% | 89.6% (miss, best of two attempts) | `make test-top` (dma_accept) |
| DMA read bandwidth, same workload in the DMA testbench, seeds 1 to 8 | 90% | 91.7 to 93.9% | `make unit-dma` (bandwidth) |
| DMA read bandwidth on one-beat raster rows | at most 13% (bound of the specification) | 12.4% | `make test-top` (dma_raster) |
| 8-tap interpolation on 64x64 16-bit pixels, 16 harts | 60% of the peak 16-bit MAC rate (64 per cycle) | 40.2% on warm instruction caches (2,684 cycles), 12.0% cold (8,966 cycles); every output matches NumPy | `make test-top` (kernel) |
| Mutant rows of the units in `dv/mutants/ci_units.txt` | none surviving, at most two waived | 53 killed, 11 proved equivalent, 2 waived of 66 | `make mutants`, proofs by `make mutants-equiv` |
| Setup slack at 333 MHz, WC: tri_bank / tri_core / tri_vec | 300 ps or more | +1339 / +1074 / +1019 ps | `make synth BLOCK=tri_bank`, `BLOCK=tri_core`, `BLOCK=tri_vec` |
| Setup slack, WC: tri_vec_mul / tri_vec_div / tri_vec_fxp / tri_vec_perm | 300 ps or more | +742 / +1851 / +1230 / +1540 ps | `make synth BLOCK=<module>` |
| Setup slack, WC: tri_vlsu / tri_vlsu_rsp | 300 ps or more | +1163 / +2143 ps | `make synth BLOCK=tri_vlsu`, `BLOCK=tri_vlsu_rsp` |
| Setup slack, WC: tri_tilexbar / tri_dma / tri_icache | 300 ps or more | +783 / +1222 / +1349 ps | `make synth BLOCK=tri_tilexbar`, `BLOCK=tri_dma`, `BLOCK=tri_icache` |
| Setup slack, WC: tri_tile without its vector units (`ENABLE_VECTOR` 0) | 300 ps or more | +553.5 ps | `make synth BLOCK=tri_tile` |
| In that tile: core decode path / crossbar to bank port / bank port to RAM pins | 300 ps or more of slack; about 1,000 and 600 ps of logic | +1006 ps / +634.5 ps with 1,069 ps of logic / +861 ps with 555 ps of logic | `make paths BLOCK=tri_tile` |
| tri_tilexbar cells | under 60,000 | 88,945 (best of two attempts 84,883) | `make synth BLOCK=tri_tilexbar` |

The synthesis figures are from the netlist before placement and are described in
`doc/implementation.rst`.

## Known issues

- The interpolation kernel matches NumPy on all 4,096 outputs but reaches 40.2% of the peak of
  64 MACs per cycle against 60%, after three schedules. The first two reached 14.2% and 12.1%
  with cold instruction caches. The third is timed on a second run with warm caches (the first
  run gives 12.0%, bound by instruction fetch from the 120-cycle memory). Its horizontal pass
  takes 1,634 of the 2,684 cycles, because each vector load or store runs alone in tri_vlsu.
  The case is listed in `dv/known_failures.txt`.
- The DMA misses its read bandwidth target after two attempts: 89.6% against 90% on rows of
  8x8 access units (`make test-top`, dma_accept), up from 79.0% with 128 staging entries per
  channel. The DMA testbench reaches 91.7 to 93.9% on the same workload, and the gaps between
  descriptors (drain, status write, fetch and check) cost about 3.5 points. The rest of the
  top-level shortfall has not been analysed. While the DMA runs, the 16 harts run a scalar
  load and store kernel, not the interpolation kernel. The case is listed in
  `dv/known_failures.txt` for both builds.
- tri_dma synthesizes to 264,713 cells (two 128-entry flop staging buffers and the response
  FIFOs) and tri_vlsu to 55,243 cells (about 40% in the capture of 24 response lanes into 16
  tags), both above the 40,000 cells up to which a block is laid out whole.
- tri_tilexbar is 88,945 cells (84,883 in the better of two attempts) against its 60,000-cell
  budget, mostly in the eight bank multiplexers and fanout buffers. Its path from the network
  ingress to the bank port has 1,069 ps of logic, about 70 ps over the 1,000 ps budget, with
  634.5 ps of slack.
- The tile was synthesized without its vector units, because a tile with four tri_vec and four
  tri_vlsu is too large for one synthesis run on our machines. The vector units were
  synthesized alone, and the full cluster has not been synthesized.
- A vector memory instruction is handed to tri_vlsu only after the previous one is done, so
  back-to-back vector memory instructions are separated by the response latency and about four
  cycles. An indexed access reports the whole address space as its range, so every younger
  scalar access behind it waits for the overlap probe (up to 9 cycles), and a fault-only-first
  load holds younger instructions until it is done.
- The permutation unit releases its read reservations only when its instruction is done, so a
  younger writer of one of its source registers waits for the whole instruction. Its writes
  are released register by register.
- In the hammers with vector traffic (`make test-top`, vhammer, and vdma_hammer with both DMA
  channels on the bank), hart 0's load behind its own starved vlse32.v completed up to
  192 and 196 cycles after the vector instruction's issue, most of it spent waiting before
  presentation until the vector access was reported clean. From presentation every scalar load
  or AMO stayed within 32 cycles.
- A vector bus error reported in the same cycle as a scalar one sets mip bit 16, but only the
  scalar address reaches BUSERR_ADDR.
- The CI time on two CPUs has not been measured from a clean clone since the test builds carry
  coverage and the mutant proofs left CI, so the 100-minute budget is not yet shown to hold.
- A change to a file that a mutant proof reads fails `make mutants` until
  `make mutants-equiv` has been rerun and `dv/mutants/equiv/status.tsv` committed. With one core
  per proof, `make mutants-equiv` took 55 minutes for M67 and 26 for M68 on a busy machine.
- Spike traps vector arithmetic with vstart above 0, which the design executes from vstart.
  Those cases are checked in `make unit-vec` by the rule that elements below vstart keep their
  old value, without vxsat.
- When AVL lies between VLMAX and 2 x VLMAX, vsetvl sets vl to VLMAX, as Spike does.
- A load or store whose address register is the value just loaded executes one cycle later
  (3 cycles in the own tile, 6 in another), because its address is added and mapped in decode.
- Two mutants are waived, with their reasons in `dv/mutants/waivers.tsv`: M28 changes a decoder
  default that the decode exception always masks, and M50 changes the reset value of a
  sequencer register that is loaded before it is read, whose miter proof ran 40 minutes without
  a result.
- The tri_vlsu testbench's reference model was written from the specification by the same
  team that ran it against the RTL early, and it does not cover a region change or a reset
  during an access. Its build without PMP and for a hart of tile 3 runs only in
  `make unit-vlsu-long`. The top-level vector memory programs are compared with Spike.
- `make pnr` has routed only an earlier revision of tri_bank. The current bank, the tiles and the
  network have not been routed, and no synthesized netlist has been simulated.
- Coverage collection and the formal proofs of ordering and ownership are not set up. The
  address mapper has a proof, and the response side of tri_vlsu a bounded check of 22 cycles
  (`make formal-vlsu-rsp`).
- The AXI slave completes read bursts in one order and write bursts in one order, whatever their
  IDs, so a slow burst delays other IDs. The host stream moves one word per cycle, and the host
  keeps at most two responses pending per bank.
- A next-line prefetch that finds the prefetch slot busy is dropped, and every FENCE.I during a
  refill costs the waiting port another memory round trip.
- With stores alone the bank write FIFO never holds more than one entry, because it drains in
  every free port cycle. Only SECDED corrections fill it, so the full-FIFO cases are reached
  through corrections.
- Because a region limit is an exclusive 12-bit block number, the last 128-byte block of the
  scratchpad can never be inside a 2D region.
- Link aging never changes a grant in the current network, since an aged bulk request is
  already first in round-robin order.
- The full mix of review row 34 (two bulk sub-word writes granted back to back, then an aged
  bulk sub-word write, ahead of one scalar request) probably cannot happen, because any bulk
  grant resets the age counter. `make unit-xbar` reaches each part of it separately.
- Spike from PyPI places a UART at 0x1000_0000, inside the cluster window, so the test flow
  hands Spike a device tree without it, and core-level programs keep their data above the
  window's first 4 KiB. This Spike build takes VLEN only from the ISA string (`zvl128b`).
