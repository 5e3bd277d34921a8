Interpolation kernel
====================

The acceptance kernel is a separable 8-tap interpolation of a 64x64 block of 16-bit pixels,
run on all 16 harts with their vector units. It reads a 71x71 input, which is the block with
3 pixels of border before it and 4 after it in each direction, filters every row of the input
(the horizontal pass) and then every column of the result (the vertical pass). Both passes use
the taps {-1, 4, -11, 40, 40, -11, 4, -1}, whose sum is 64.

The program ``dv/tests/cases/kernel.S`` is written by ``dv/tests/gen/gen_kernel.py`` with
``--schedule pairs --regions --barriers hardware``. Its spinning form ``kernel_spin.S`` is the
same program written with ``--barriers spin``. The expected output comes from
``dv/scripts/kernel_ref.py``.

Arithmetic
----------

Input pixels are unsigned 16-bit values. We follow the HEVC scheme for high bit depths and
keep a signed 16-bit intermediate, with a rounding shift after each pass. For a bit depth of
16 the first shift is 16 - 8 = 8, and the second shift brings the gain of 64 x 64 back to one.

.. list-table::
   :header-rows: 1

   * - Step
     - Definition
     - Range
   * - Horizontal sum
     - ``A1[y][x] = sum over k of c[k] * X[y][x + k]``, for y in 0 to 70 and x in 0 to 63
     - -1,572,840 to 5,767,080, 32-bit signed
   * - Intermediate
     - ``H[y][x] = sat16((A1[y][x] + 128) >> 8)``
     - -6,144 to 22,528, so the saturation never acts
   * - Vertical sum
     - ``A2[y][x] = sum over k of c[k] * H[y + k][x]``, for y and x in 0 to 63
     - within 32-bit signed
   * - Output
     - ``O[y][x] = min(max((A2[y][x] + 8) >> 4, 0), 65535)``
     - unsigned 16-bit

``>>`` is an arithmetic shift, so the rounding is half up for both signs. The sums are exact,
because every product and partial sum fits in 32 bits. On the vector unit the horizontal pass
starts with vwmulu.vx on tap 1, whose coefficient 4 is positive, and adds the other taps with
vwmaccsu.vx (signed tap, unsigned pixel). It is narrowed by vnclip.wi with shift 8. The
vertical pass is vwmul.vx and vwmacc.vx, then vmax.vx with zero at 32 bits and vnclipu.wi with
shift 4. vxrm is 0 (round to nearest up), which gives the rounding of the table.

Input
-----

The harts write the input before the timed part starts. Pixel ``X[y][x]`` takes the low 16
bits of a 32-bit integer hash of its index ``i = 128 y + x``, all arithmetic modulo 2^32:

.. code-block:: text

   v = (i + 0x1D2C3B4A) * 0x9E3779B1
   v = v ^ (v >> 15)
   v = v * 0x85EBCA77
   v = v ^ (v >> 13)
   X[y][x] = v & 0xFFFF

Hart h writes the rows h, h + 16 and so on up to row 71, two pixels per word, including the
pad pixel at x = 71. Row 71 is padding as well (see the work split). With this input 175 of
the 4,096 outputs are clipped to 0 or 65535, so the clip is exercised at both ends.

Data layout
-----------

.. list-table::
   :header-rows: 1

   * - Array
     - Window offset
     - Row pitch
     - Element
   * - Input X, 72 rows of 72 pixels
     - 0x4_0000
     - 256 bytes
     - X[y][x] at 0x4_0000 + 256 y + 2 x
   * - Intermediate H, 71 rows of 64 values
     - 0x4_8000
     - 128 bytes
     - H[y][x] at 0x4_8000 + 128 y + 2 x
   * - Output O, 64 rows of 64 pixels
     - 0x4_C000
     - 128 bytes
     - O[y][x] at 0x4_C000 + 128 y + 2 x
   * - Time stamps of hart h
     - 0x4_E100 + 32 h
     -
     - four words per run

The input and H each lie in a 2D region whose pitch is their row pitch (region 0 over the
input with k = 8, region 1 over H with k = 7). Every hart writes the same region registers and
executes a FENCE before it writes its input rows. Inside a region the bank of a word is its
default bank XOR the row number modulo 32 (``doc/interface.rst``), so the eight rows that a
filter window of the vertical pass reads, and the eight rows that a half of the harts reads
together in the horizontal pass, sit on distinct banks. The XOR also moves bits 4 and 3 of the
bank, which select the tile, so the tile of a piece of H or of the input changes every eight
rows. O is not in a region, so bytes 32c to 32c + 31 of every 128-byte line of O lie in the
banks of tile c.

Work split
----------

Hart h is in tile h / 4.

- Horizontal pass. H consists of 142 half rows of 32 outputs. Harts 0 to 7 compute the left
  halves and harts 8 to 15 the right halves. Hart h takes the rows y = h mod 8, h mod 8 + 8
  and so on, nine half rows per hart. Harts 7 and 15 have only eight real ones and compute
  the unused row 71 of H from the padding row of the input, which costs them nothing on the
  critical path. Without the regions a half row would sit in the pair of tiles of its half.
  With them, the four of a hart's nine half rows whose row modulo 32 is 16 or more sit in
  the other pair of tiles, both in the input and in H.
- Vertical pass. Hart h computes the 16 columns of chunk h / 4 for the output rows
  16 (h mod 4) to 16 (h mod 4) + 15, so its stores of O stay in its own tile. It reads rows
  16 (h mod 4) to 16 (h mod 4) + 22 of H in the same chunk, and because of the region 15 or
  16 of those 23 rows lie in other tiles.

Every hart runs the kernel twice from the same code, and the first barrier of the second run
also separates the runs. Both runs compute the same H and O. The first run fills the
instruction caches, because the unrolled program (3,296 bytes when ``kernel.S`` is assembled
with the case's ``-march``) would otherwise be fetched from memory a line at a time during the
timed pass.

Barriers
--------

The harts meet at the hardware barriers of tri_sync and wait for the release in WFI, so no
hart polls a scratchpad word. The first barrier follows the input generation and joins all 16
harts. The second separates the passes. Since tiles 0 and 1 read only the left halves of H and
tiles 2 and 3 only the right halves, harts 0 to 7 and harts 8 to 15 meet there at barriers of
their own.

.. list-table::
   :header-rows: 1

   * - tri_sync barrier
     - Mask
     - Use
   * - 0
     - 0xFFFF
     - first barrier, all harts
   * - 1
     - 0x00FF
     - second barrier, harts 0 to 7
   * - 2
     - 0xFF00
     - second barrier, harts 8 to 15
   * - 3
     - 0xFFFF
     - between the calls of ``dma_vkernel.S``

At a barrier a hart reads the generation count from BAR_STATUS, executes FENCE and writes
BAR_ARRIVE. The FENCE is needed because the scratchpad stores and the register write take
different paths, and every store of the hart must be acknowledged before it arrives. The hart
then executes WFI and reads BAR_STATUS again until the generation differs from the one read
before arriving. The event bit keeps a release that comes before the WFI, and a hart that
wakes for another reason waits again.

The program sets the masks itself. Hart 0 writes the masks of barriers 0 and 1, executes FENCE,
writes the mask of barrier 2, executes FENCE again and sends an event to the other harts with
EVENT_SEND. The other harts wait in WFI until they read the mask of barrier 2, so every mask is
in place before the first arrival. Hart 0 skips the writes when the mask of barrier 2 is already
set, because a mask write clears the arrived mask, and ``dma_vkernel.S`` calls the kernel again
while other harts may already be waiting at barrier 0. That wrapper writes the mask of barrier 3
from hart 0 once, before the first call. Hart 0 publishes its decision (go on or stop, with the
call number) in a scratchpad word before it arrives at barrier 3, and every hart reads that word
once after the release.

With ``--barriers spin`` (``kernel_spin.S``, called by ``dma_vkernel_spin.S``) a hart executes
FENCE, adds one to an arrival count in ``.data`` (``arrivals``) with amoadd.w and polls the
count until its group has arrived. At the second barrier it pauses for a short loop between
polls. The counts are never cleared, so run r waits until a count reaches r times the size of
its group. Fifteen harts polling one word keep its bank busy with scalar loads in nearly every
cycle, which slows the DMA of ``dma_accept`` (``doc/dma.rst``). Spike runs this form, since it
has no tri_sync.

Schedule
--------

One run of the program is, in order:

- barrier 0, then the start stamp (``csrr time``)
- the horizontal pass, then the end stamp of the pass
- barrier 1 or 2, then the start stamp of the vertical pass
- the vertical pass
- FENCE, the finish stamp, and the four stamps stored at 0x4_E100 + 32 h + 16 (r - 1)

The region registers, the barrier masks and the input come once before the first run, and
``tp`` counts the runs. Both passes are fully unrolled.

Horizontal pass
~~~~~~~~~~~~~~~

A half row is one vl = 32 group at SEW 16 and LMUL 4, accumulated in v0 to v7. Only the
operands of taps 0 and 1 are loaded (v24 and v28). vslide1down.vx at SEW 32 (vl 16) moves an
operand down by two pixels and takes the two new top pixels from a scalar register, so taps
2, 4 and 6 follow from tap 0 and taps 3, 5 and 7 from tap 1, through v8, v12, v16 and v20.
The scalar pairs are built from four words holding pixels 32 to 39 of the half row, which
are loaded one half row ahead into t4, t5, t6 and a7. Each half row begins with the scalar
instructions that form the six pairs, then follows this order:

.. code-block:: text

   S2 M1 S3 M0 L0 M2 S4 ST M3 S5 L1 M4 S6 M5 S7 M6 M7 N

Sk is the slide that makes the operand of tap k, Mk the multiply-add of tap k, L0 and L1 the
loads of the next half row's operands (L1 followed by its four pair words), ST the store of
the previous half row from v20, and N the vnclip.wi of this half row into v20. ST comes before
S5, which overwrites v20. Every slide has a vsetvli before it and after it, twelve in a half
row of 18 vector instructions. Before the first half row the pass loads both operands and the
pair words of that half row, and after the ninth it stores the last result.

The four pair words follow the tap 1 load, and their first word overlaps that operand's last
pixel, so the scalar load waits until the vector load is done. Both orders that we measured
with the pair words ahead of the tap 1 operand were slower (see Rate).

Vertical pass
~~~~~~~~~~~~~

A row of the hart's chunk is one vl = 16 group at SEW 16 and LMUL 2. The last eight rows of H
stay in a ring of register pairs v16 to v30 (row r in v16 + 2 (r mod 8)), so each row is
loaded once and feeds the eight outputs that need it. Output rows 2b and 2b + 1 form pair b
and accumulate in v8 and v12 (b even) or in v0 and v4 (b odd), so one vmax at SEW 32 and
LMUL 8 and one in-place vnclipu.wi at SEW 16 and LMUL 4 narrow both, and the next pair runs in
the other registers meanwhile. The order of pair b is:

.. code-block:: text

   C A3 B2 L7 A4 B3 X A5 B4 N A6 B5 SA A0 B0 A1 B1 A2 L8 A7 B6 SB

Ak and Bk are tap k of rows 2b and 2b + 1, C is tap 7 of row 2b - 1, L7 and L8 load rows
2b + 7 and 2b + 8, and X, N, SA and SB are the vmax, the vnclipu and the two stores of the
previous pair. Row 2b + 8 replaces row 2b once A0 has read it. The first pair starts on rows
3 to 6, loaded before it, and loads rows 0 to 2 between its first multiply-adds
(``A3 B2 L0 A4 B3 L1 A5 B4 L2 A6 B5 L7 A0 B0 A1 B1 A2 L8 A7 B6``). The pass ends with tap 7
of row 15 and the narrowing and stores of pair 7.

Notes on the order
~~~~~~~~~~~~~~~~~~

The comments of ``gen_kernel.py`` give two reasons for these orders that no longer hold for
the RTL.

- They keep the loads and stores of a half row and of a pair apart, because each held one of
  the four entries of tri_vec's queue until it was done. tri_vec now frees an entry when its
  instruction issues (``doc/vec.rst``). We measured the orders again on that RTL and kept the
  committed ones (see Rate).
- In the vertical pass the taps that read rows 2b to 2b + 2 come after the other rows,
  because their ring registers lay inside the eight registers that a vector load reserved from
  its first register. SB comes last in a pair for the same reason, since the store of row
  2b + 1 of an odd pair starts at v2. Since 6e56208 a vector memory instruction reserves only
  its data group, two registers here, so these rules no longer spare a wait, and the order
  stays as measured.

The generator also keeps the direct form (``--schedule loads``), in which each tap loads its
own shifted operand, alternately into v16 and v24, and the vertical pass computes one output
row at a time in v0 and v4. Harts 7 and 15 compute eight half rows there. It is not built by
any case and is far slower (see Rate).

Rate
----

The useful work is 8 multiply-accumulates per output of both passes, 8 x 64 x 71 + 8 x 64 x
64 = 69,120. The peak of the cluster is 64 16-bit multiply-accumulates per cycle (4 per vector
unit), and the target is at least 60% of it, a span of at most 1,800 cycles. The rate is
69,120 / (64 x span), where the span runs from the earliest start stamp to the latest finish
stamp of a run. The stamps read the ``time`` CSR (mtime, which counts every cycle).

The second run, on warm instruction caches, is held to the target. The first run is reported
beside it as the cold figure, in which every tile fetches the code from memory a line at a
time, and has no target. The testbench prints each pass as a ``RATE`` line. The horizontal
pass runs from the first start to the last end of the pass, the barrier from that last end to
the last start of the vertical pass, and the vertical pass from its first start to the last
finish.

Placement and initial state
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The kernel case (``make test-top TESTS=kernel``) runs the program where the start-up code
leaves it, with main at 0x8000_0340, the start of a 32-byte line of the instruction cache. The
placement of the code and the initial state of the cluster both move the warm span, so the rate
is measured with ``make kernel-sweep``, which is not part of CI. The target builds
``kernel.S`` with ``-DKERNEL_OFFSET=N``, which starts main N bytes into a 32-byte line
(program ``kernel_atN``), for N in ``KERNEL_SWEEP_PLACEMENTS`` (0, 4 and so on up to 28). It
runs each program with the plusargs of the kernel case and ``+verilator+rand+reset+2`` for
every seed in ``KERNEL_SWEEP_SEEDS``, so the flops and RAMs that reset does not set start from
the seed's random contents. ``dv/scripts/kernel_sweep.sh`` prints a line per run with the
placement, the seed, the address of main, the warm span, the rate, the output check and the
case's result, then the range and the minimum. The target fails when a run misses the target
of the case or has no rate or output check.

.. list-table:: Warm span in cycles, ``make kernel-sweep``, on 15b77a4, every output equal to NumPy's
   :header-rows: 1

   * - Placement (bytes)
     - main
     - Seed 1
     - Seed 7
     - Seed 9
     - Seed 13
     - Seed 15
     - Seed 16
     - Lowest rate
   * - 0
     - 0x8000_0340
     - 1,772
     - 1,877
     - 1,749
     - 1,776
     - 1,796
     - 1,773
     - 57.5%
   * - 4
     - 0x8000_0344
     - 1,769
     - 1,748
     - 1,784
     - 1,762
     - 1,764
     - 1,781
     - 60.5%
   * - 8
     - 0x8000_0348
     - 1,770
     - 1,786
     - 1,782
     - 1,778
     - 1,779
     - 1,806
     - 59.8%
   * - 12
     - 0x8000_034C
     - 1,831
     - 1,754
     - 1,796
     - 1,775
     - 1,800
     - 1,800
     - 59.0%
   * - 16
     - 0x8000_0350
     - 1,753
     - 1,756
     - 1,746
     - 1,751
     - 1,858
     - 1,786
     - 58.1%
   * - 20
     - 0x8000_0354
     - 1,717
     - 1,793
     - 1,763
     - 1,761
     - 1,777
     - 1,773
     - 60.2%
   * - 24
     - 0x8000_0358
     - 1,754
     - 1,785
     - 1,767
     - 1,769
     - 1,779
     - 1,812
     - 59.6%
   * - 28
     - 0x8000_035C
     - 1,747
     - 1,778
     - 1,753
     - 1,763
     - 1,759
     - 1,764
     - 60.7%

Over the 48 runs the warm span is 1,717 to 1,877 cycles, a rate of 62.9% to 57.5%, and 5 runs
miss the target. Every placement but 4, 20 and 28 has a seed below 60%, and the seed moves the
span as much as the placement does. At placement 0 the four next seeds that run (17, 21, 22 and
23) give 1,737 to 1,775 cycles, so the ten seeds there span 1,737 to 1,877. In the runs of
seeds 7, 9 and 13 the horizontal pass takes 958 to 1,101 cycles, the vertical pass 714 to 822
and the cold run 8,601 to 8,776 (12.6% to 12.3%).

Placement 0 with seed 1 gives the figures of the kernel case on 3ac8462 (a warm span of 1,772
cycles with 999 in the horizontal pass, 66 at the second barrier and 747 in the vertical pass,
and a cold span of 8,636), so the random initial state did not move that run.

In the slowest runs one or two harts of a half spend 100 to 150 cycles longer in the
horizontal pass than the others, and the whole half waits for them at the second barrier. At
placement 0 with seed 7, hart 4 takes 1,086 cycles for its horizontal pass, of which its
multiply-adds wait 296 on load data, against 926 and 129 with seed 9. The multiplier is busy
for 576 cycles of a hart's horizontal pass (nine half rows of 64) and 512 of its vertical pass
(eight pairs of 64), so the passes take about 1.7 and 1.5 times their multiply time.

Seeds 2 to 4 are not in the table. On 15b77a4 the case stopped with them in the first clock
cycle at an assertion of a core's bound checker (``tri_core_vec_checker``), which saw the random
state of the core while the random contents of the reset synchronizer still kept the internal
reset deasserted. The testbench now starts the synchronizer in reset. With ``+verilator+noassert`` a check of the system node's DMA lanes stops seed 2 at
the same time. Of the seeds 2 to 60, 33 ended within four seconds and were not examined one by
one, and 26 ran on. The sweep uses seed 1 and the first five seeds above it that run (7, 9, 13,
15 and 16).

Cycle classes
~~~~~~~~~~~~~

The kernel case runs with ``+kernel_trace``, which turns on a monitor per hart in the cluster
testbench (``dv/tb/tri_kernel_trace.sv``). Every cycle of the hart's vector unit gets one
class, the first of the list below that applies, and is logged by mtime. At the end of the
run the testbench cuts each run at the hart's own four stamps and prints lines starting with
``KTRACE``. The windows are the cycles from the first start of the run to the hart's start,
its horizontal pass, the cycles between its two passes, its vertical pass, and the cycles from
its finish to the last finish of the run. A cycle of a pass or between the passes without a
class fails the case.

The classes, in priority order, are:

- multiplier busy, when the multiply-divide sequencer reads a slot group, which enters the
  multiplier in the next cycle
- multiply-add issues, when the idle sequencer takes a multiply-add from the queue
- multiply-add waits, when the scoreboard refuses the next slot group of the sequencer's
  multiply-add, named by the unit of the older instruction that holds a register the step
  needs (load data, a slide, the ALU, a multiply or a store, in that order)
- the head of the queue cannot issue to the idle sequencer, for want of a free tag or because
  the multiplier, the permutation unit, tri_vlsu or the ALU cannot take it
- load-store request not granted, when tri_vlsu presents a request that the crossbar does not
  take
- the core classes, when the next multiply-add is still in the core. They follow the execute
  stage, which is held by a FENCE, a missing credit, vector memory order or a scalar access
  that is not accepted, or passes a scalar instruction, a vsetvli or a vector instruction.
  With execute empty the cycle is a load-use stall in decode, or else a fetch stall
- barrier wait, a core class before the hart's start stamp or between its passes, except the
  FENCE drain
- finished, any cycle after the hart's finish stamp

The multiplier bounds the rate, so its stalls come first, and a multiply-add that waits on a
load is counted there even when a bank conflict delays that load. A queue whose head issues
in the cycle counts like an empty queue, because in both cases the next multiply-add has not
reached tri_vec. The barrier is placed by the stamps rather than by priority, since the
passes hold no barrier and the stamps bracket every one.

Where the cycles go
~~~~~~~~~~~~~~~~~~~

The table gives hart 0 and hart 15, which finishes last, for the warm run. The multiplier
cycles of the horizontal pass are 561 rather than 576, because the last 15 slot groups of a
hart run after its stamp at the end of the pass. Those 15 cycles fall between the passes,
together with the FENCE drain of the barrier (29 cycles on hart 0, 28 on hart 15) and the
barrier wait, which is 74 cycles on hart 0 (118 between its passes) and 45 on hart 15 (88).
Hart 0 also waits 3 cycles for its start and 55 after its finish, and hart 15 waits 14 for its
start. No class that the table and these sentences leave out has a cycle on either hart.

.. list-table:: Warm run, ``make test-top TESTS=kernel``, seed 1, on 3ac8462
   :header-rows: 1

   * - Class
     - Hart 0, horizontal
     - Hart 0, vertical
     - Hart 15, horizontal
     - Hart 15, vertical
   * - Cycles in the window
     - 904
     - 692
     - 962
     - 708
   * - Multiplier busy
     - 561
     - 512
     - 561
     - 512
   * - Multiply-add issues
     - 29
     - 2
     - 27
     - 5
   * - Multiply-add waits on load data
     - 128
     - 96
     - 179
     - 62
   * - Multiply-add waits on a multiply
     - 0
     - 8
     - 0
     - 12
   * - Head waits for the permutation unit
     - 85
     - 0
     - 78
     - 0
   * - Head waits for tri_vlsu
     - 12
     - 13
     - 31
     - 51
   * - Head waits for the ALU
     - 0
     - 4
     - 0
     - 4
   * - Load-store request not granted
     - 17
     - 0
     - 29
     - 7
   * - Core waits for a credit
     - 15
     - 2
     - 14
     - 0
   * - Core fetch stall
     - 11
     - 4
     - 12
     - 4
   * - Core scalar access not accepted
     - 3
     - 0
     - 3
     - 0
   * - Core FENCE drain
     - 0
     - 29
     - 0
     - 29
   * - Core scalar instruction
     - 32
     - 17
     - 24
     - 17
   * - Core vsetvli
     - 5
     - 1
     - 1
     - 1
   * - Core vector instruction
     - 6
     - 4
     - 3
     - 4

In the horizontal pass two stalls stand out on every hart. Summed over the 16 harts in the
same run, the multiply-adds wait 2,461 cycles on load data and the head of the queue waits
1,443 cycles for the permutation unit, against 8,976 multiplier cycles. Hart 9, whose
horizontal pass ends last, waits 214 and 79 cycles. The two are likely linked. A
vslide1down.vx at SEW 32 and LMUL 4 holds the permutation unit for 14 cycles
(``make unit-vperm``), so the six slides of a half row need about 85 cycles of the unit, more
than the 64 of its multiply-adds. While a slide waits for the unit at the head of the queue,
the loads and multiply-adds behind it do not issue, so a load for the next half row starts
late and the multiply-add that reads it waits. The core's own cycles (scalar instructions,
fetch, vsetvli and credits) come to 72 on hart 0 and 57 on hart 15 in the horizontal pass and
under 30 in the vertical pass.

In the vertical pass the multiply-adds wait 1,102 cycles on load data summed over the harts
(49 to 111 each), and the head waits 519 cycles for tri_vlsu, 48 to 59 on each odd hart and
12 to 17 on each even one. A multiply-add waits 7 to 12 cycles per hart for the one before
it, and each pass ends with a FENCE drain of 28 to 31 cycles.

Load data is the largest stall in both passes. We have not traced the loads further, so how
much of their time is the queue order, the request rate of tri_vlsu (one word per cycle for
the two loads and the store of a half row) or bank conflicts is not measured.

Alternatives measured
~~~~~~~~~~~~~~~~~~~~~

The choices of the program (hardware barriers, the pair schedule, the regions and the two
orders above) rest on the runs below, all with ``make test-top TESTS=kernel`` or its arguments,
seed 1, and every output equal to NumPy's. On 7915068 the committed program measured 1,788
cycles, as on 537f373, before the start-up code moved it. The rows of 7915068 ran on the current RTL or a copy of it,
and the other rows ran on earlier trees and have not been repeated on the current one. The cold
rate was 12.3 to 12.6% in every row except the load schedule's 15.2%.

.. list-table::
   :header-rows: 1

   * - Program
     - Warm span
     - Horizontal pass
     - Vertical pass
     - Warm rate
     - Tree
   * - Spinning barriers
     - 1,828
     - 1,028
     - 779
     - 59.1%
     - 7915068, current RTL
   * - tri_sync barriers, early vslide1down
     - 1,794
     - 1,022
     - 765
     - 60.2%
     - 7915068, copy of the RTL
   * - Spinning barriers, early vslide1down
     - 1,744
     - 949
     - 741
     - 61.9%
     - 7915068, copy of the RTL
   * - Spinning, committed horizontal order
     - 1,842
     - 1,049
     - 804
     - 58.6%
     - fdca45d, queue freed at issue (merge)
   * - Spinning, store first, loads after their readers, pair words first
     - 1,884
     - 1,077
     - 755
     - 57.3%
     - df606bd, queue freed at issue (merge)
   * - Spinning, both loads together, pair words first
     - 1,912
     - 1,109
     - 756
     - 56.5%
     - df606bd, queue freed at issue (merge)
   * - Spinning, pair schedule, regions
     - 2,382
     - 1,299
     - 1,030
     - 45.3%
     - 93c924d, queue freed in order
   * - Spinning, pair schedule, no region
     - 2,594
     - 1,591
     - 960
     - 41.6%
     - 93c924d, queue freed in order
   * - Spinning, load schedule, no region
     - 4,357
     - 3,288
     - 1,057
     - 24.8%
     - 93c924d, queue freed in order

The rows marked as a merge ran on this tree merged with the tri_vec change that frees a queue
entry at issue, before that change was committed. The two other orders were built outside the
case and run with its plusargs. The rows of 93c924d ran on the RTL in which a queue entry was
held until its instruction was done, with the load-store overlap and the core's fast check.
The cold pass times of the load schedule were not kept.

- Barriers. With the hardware barriers both passes are shorter, because the harts that reach
  a barrier early no longer poll a word in a bank that the vector loads and stores of the other
  harts also use.
- Early slide. In a copy of the RTL, not in this tree, tri_vec_perm let vslide1down issue a
  slot group as soon as the source register of the element after it was read, and drained the
  writes while the remaining registers were read, so the slide took 10 cycles instead of 14
  (``make unit-vperm``). The head then waited only 40 cycles for the permutation unit in the
  horizontal pass, summed over the harts, but the multiply-adds waited 3,761 cycles on load
  data there and 1,238 in the vertical pass. The slides' time moved to the loads, and with the
  tri_sync barriers the span did not shrink, because the horizontal passes of harts 9 and 11
  grew to 1,004 and 1,006 cycles. The change is not in this tree.
- Orders. With the queue freed at issue the committed horizontal order measured best, and the
  differences between the three are within 70 cycles.
- Schedule and regions. The pair schedule and the regions were chosen on the older RTL, where
  the regions gained mostly in the horizontal pass, whose harts no longer read their half rows
  from the same banks. The vertical pass got slightly slower with the regions, because most of
  its rows of H then come from other tiles.

Two later changes were measured with ``make kernel-sweep`` and compared with the committed
program on the same placements and seeds, every output equal to NumPy's. Neither is in the
generator now. They are the generator of c3bf38e and d75e7fe.

.. list-table::
   :header-rows: 1

   * - Program
     - Placements and seeds
     - Warm span
     - Warm rate
     - Tree
   * - Committed program
     - 0 and 4, seeds 1, 7, 9 and 13
     - 1,748 to 1,877
     - 57.5% to 61.8%
     - 15b77a4
   * - Claimed half rows
     - 0 and 4, seeds 1, 7, 9 and 13
     - 1,772 to 1,837
     - 58.8% to 60.9%
     - c3bf38e
   * - Tap 1 load after L0
     - 0, seeds 1, 7, 9 and 13
     - 1,907 to 1,931
     - 55.9% to 56.6%
     - d75e7fe

- Claimed half rows. The harts of a half take their rows from a counter in the scratchpad
  (amoadd.w, one half row ahead) instead of every eighth row, so a hart slowed by its loads
  computes fewer rows. The worst run gained 40 cycles, but the mean of the eight runs lost
  about 30 (1,811 against 1,780). With 71 rows over eight harts one hart still ends on a ninth
  or tenth row, and every half row now carries the claim and its address arithmetic.
- Tap 1 load after L0. The order ``S2 M1 S3 M0 L0 L1 M2 S4 ST M3 S5 P M4 S6 M5 S7 M6 M7 N``,
  with P the pair words, issues L1 four slides earlier. The multiply-adds of hart 9 at seed 1
  waited only 57 cycles on load data in the horizontal pass, but the head of its queue waited
  261 cycles for the permutation unit, and the horizontal pass grew to 1,128 to 1,153 cycles.

Known issues and limits
-----------------------

- The warm rate misses the 60% target at some code placements and initial states. Over 8
  placements and 6 seeds of ``make kernel-sweep`` on 15b77a4 the warm span is 1,717 to 1,877
  cycles (62.9% to 57.5%), and 5 of the 48 runs are below 60% (see Placement and initial
  state). The kernel case itself, at placement 0 with seed 1, measures 60.9%. The multiply-adds
  of the slowest harts wait for load data (see Where the cycles go). Claimed half rows and an
  earlier tap 1 load did not help (see Alternatives measured).
- Seeds 2 to 4, and 33 of the seeds 2 to 60, stopped the sweep's runs on 15b77a4 in the first
  cycles at the bound checkers, so the sweep ran on seeds 1, 7, 9, 13, 15 and 16 (see Placement
  and initial state), and it has not been run since the testbench starts the synchronizer in
  reset.
- The split of the load wait between queue order, the request rate of tri_vlsu and bank
  conflicts is not measured.
- The cold run reaches 12.5% and has no target. It is bound by instruction fetch.
- The alternatives measured on earlier trees were not repeated on the current one, and the
  cold pass times of the load schedule were not kept.
- The comments of ``gen_kernel.py`` give reasons for the orders that no longer hold for the RTL
  (see Notes on the order).
- Spike has no tri_sync, so ``kernel.S`` itself runs only on the cluster testbench, and Spike
  runs the spinning form.
- The gate-level build has no kernel trace monitors, and a gate-level run given
  ``+kernel_trace`` fails (``doc/implementation.rst``).

Verification
------------

``dv/scripts/kernel_ref.py`` computes the input and the output from the definitions above
with NumPy and writes the expected output words. It also checks 64 outputs against a plain
per-pixel loop, the input against the hash written as scalar code, and that H stays within
16 bits, and it prints the number of clipped outputs.

.. list-table::
   :header-rows: 1

   * - Check
     - Program
     - Result
     - Measured by
   * - Every output word against NumPy, warm rate against 60%, a class for every cycle
     - ``kernel.S``
     - pass, 60.9% (3ac8462)
     - ``make test-top TESTS=kernel``
   * - Every output word against NumPy and warm rate against 60%, at 8 placements and 6 seeds
       from random initial state
     - ``kernel_at0`` to ``kernel_at28``
     - fail, 5 of 48 runs below 60%, 57.5% to 62.9%, every output equal (15b77a4)
     - ``make kernel-sweep``
   * - Final output words on Spike, 16 harts with Zve32x, against NumPy
     - ``kernel_spin.S``
     - pass (13 of 13 programs passed on fbadc3e)
     - ``make -f dv/top.mk top-spike``

The kernel case reads back every output word, prints the pass times and the rate as lines
starting with ``RATE`` and fails when the rate of the second run is below 60%. The kernel's
output is also checked in ``dma_accept`` and ``dma_accept_spin`` (``doc/dma.rst``).
