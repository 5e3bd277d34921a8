Interpolation kernel
====================

The acceptance kernel is a separable 8-tap interpolation of a 64x64 block of 16-bit pixels,
run on all 16 harts with their vector units. It reads a 71x71 input, which is the block with
3 pixels of border before it and 4 after it in each direction, filters every row of the input
(the horizontal pass) and then every column of the result (the vertical pass). Both passes use
the taps {-1, 4, -11, 40, 40, -11, 4, -1}, whose sum is 64.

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
is vwmulu.vx for the first tap and vwmaccsu.vx for the others (signed tap, unsigned pixel),
narrowed by vnclip.wi with shift 8. The vertical pass is vwmul.vx and vwmacc.vx, then
vmax.vx with zero at 32 bits and vnclipu.wi with shift 4. vxrm is 0 (round to nearest up),
which gives the rounding of the table.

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

Hart h writes the rows h, h + 16 and so on up to row 71, including the pad pixel at x = 71.
Row 71 is padding as well (see the work split). With this input 175 of the 4,096 outputs are
clipped to 0 or 65535, so the clip is exercised at both ends.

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
input with k = 8, region 1 over H with k = 7). Every hart writes the same region registers
before it writes its input rows, followed by a FENCE. Inside a region the bank of a word is
its default bank XOR the row number modulo 32, so the eight rows that a filter window of the
vertical pass reads, and the rows the harts of the horizontal pass read together, sit on
distinct banks. An aligned quad and an aligned group of eight words stay together, but the
tile of a 16-pixel chunk of H now changes with the row, so the vertical pass reads some of its
rows from other tiles. O is not in a region, so bytes 32c to 32c + 31 of every 128-byte line
of O lie in the banks of tile c.

Work split
----------

- Horizontal pass. The 142 half rows of H (32 outputs each) are shared out so that harts 0
  to 7 (tiles 0 and 1) compute the left halves and harts 8 to 15 (tiles 2 and 3) the right
  halves. Hart h takes the rows y = h mod 8, h mod 8 + 8 and so on, nine half rows for harts
  0 to 6 and 8 to 14 and eight for harts 7 and 15. The half rows of H land in the hart's own
  pair of tiles, and most of their input does too.
- Vertical pass. Hart h computes the 16 columns of chunk h / 4, which lie in its own tile,
  for the output rows 16 (h mod 4) to 16 (h mod 4) + 15. It reads rows 16 (h mod 4) to
  16 (h mod 4) + 22 of H in the same chunk, so every access of this pass stays in its tile.

Every hart runs the kernel twice from the same code, and the first barrier of the second run
also separates the runs. Both runs compute the same H and O. The first run fills the
instruction caches, because the unrolled code of about 1.9 KB would otherwise be fetched from
memory a line at a time during the timed pass.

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
wakes for another reason (a stale event bit) waits again.

The program sets the masks itself. Hart 0 writes the masks of barriers 0 and 1, executes FENCE,
writes the mask of barrier 2, executes FENCE again and sends an event to the other harts with
EVENT_SEND. The other harts wait in WFI until they read the mask of barrier 2, so every mask is
in place before the first arrival. Hart 0 skips the writes when the mask of barrier 2 is already
set, because a mask write clears the arrived mask, and ``dma_vkernel.S`` calls the kernel again
while other harts may already be waiting at barrier 0. That wrapper writes the mask of barrier 3
from hart 0 before the first call. Hart 0 publishes its decision (go on or stop, with the call
number) in a scratchpad word before it arrives at barrier 3, and every hart reads that word once
after the release.

The generator's option ``--barriers spin`` writes the earlier form, kept as
``dv/tests/cases/kernel_spin.S`` and called by ``dv/tests/cases/dma_vkernel_spin.S``. There a
hart executes FENCE, adds one to an arrival count in ``.data`` with amoadd.w and polls the
count until its group has arrived. The counts are never cleared, so run r waits until a count
reaches r times the size of its group. Fifteen harts polling one word keep its bank busy with
scalar loads in nearly every cycle, which slows the DMA of ``dma_accept`` (``doc/dma.rst``).

Schedules
---------

The program is written by ``dv/tests/gen/gen_kernel.py``, which unrolls the passes and offers
two schedules, the placement in 2D regions (``--regions``) and the two forms of barrier
(``--barriers hardware``, the default, or ``spin``). ``dv/tests/cases/kernel.S`` holds the pair
schedule with regions and hardware barriers (``--schedule pairs --regions``), the fastest on the
cluster once the instruction caches are warm (see Rate). Every vector memory instruction
reserves eight registers from its first register. Since the core runs the fast check itself, an
access that passes the check no longer holds younger instructions. tri_vlsu overlaps up to four
vector memory instructions. How many of them reach it at once depends on when tri_vec frees
their queue entries (see Rate).

The load schedule (``--schedule loads``) is the direct form.

- Horizontal pass. A half row is one vl = 32 group at SEW 16 and LMUL 4. Each tap loads its
  shifted operand with a unit-stride load, alternately into v16 and v24, and the multiply-add
  of one buffer follows the load of the other. The two buffers are eight registers apart, so
  the reservation of one load never covers the other buffer. The sum is in v0 to v7 and is
  narrowed into v28.
- Vertical pass. A row of the hart's chunk is one vl = 16 group at SEW 16 and LMUL 2. The last
  eight rows of H stay in a ring of register pairs v16 to v30, so each row is loaded once and
  feeds the eight outputs that need it. Output rows alternate between the accumulators v0 and
  v4 and are narrowed into v8. After the load of a new row the taps whose ring registers fall
  inside that load's reservation are ordered last.

The pair schedule (``--schedule pairs``) loads two operands per half row and pairs the
output rows of the vertical pass.

- Horizontal pass. Only the operands of taps 0 and 1 are loaded. vslide1down.vx at SEW 32
  moves an operand down by two pixels and takes the two new top pixels from a scalar
  register, so taps 2, 4 and 6 follow from tap 0 and taps 3, 5 and 7 from tap 1. The scalar
  pairs come from four words loaded one half row ahead. Every hart computes nine half rows,
  and harts 7 and 15 compute the unused row 71 of H from the padding row of the input, which
  costs them nothing on the critical path.
- Vertical pass. Output rows 2b and 2b + 1 accumulate in v8 and v12 or in v0 and v4, so one
  vmax and one in-place vnclipu narrow both, and the next pair runs in the other registers
  meanwhile. The ring is the same as above. Row 2b + 8 replaces row 2b once tap 0 of row 2b
  has read it. The pass starts on rows 3 to 6 and loads rows 0 to 2 between the first
  multiply-adds.

Rate
----

The useful work is 8 multiply-accumulates per output of both passes, 8 x 64 x 71 + 8 x 64 x
64 = 69,120. The peak of the cluster is 64 16-bit multiply-accumulates per cycle (4 per vector
unit), and the target is at least 60% of it. Every hart reads the ``time`` CSR (mtime, which
counts every cycle) after the first barrier, after its horizontal pass, after the second
barrier and after a final FENCE. The rate is 69,120 / (64 x span), where the span runs from
the earliest start stamp to the latest finish stamp.

The program runs the kernel twice, and each run has its own four stamps per hart. The rate
of the kernel is measured on the second run, with the instruction caches warm. The first run
is reported beside it as the cold figure, in which every tile fetches the code from memory a
line at a time.

.. list-table:: Measured with ``make test-top TESTS=kernel``, seed 1
   :header-rows: 1

   * - Schedule
     - Run
     - Cycles
     - Horizontal pass
     - Vertical pass
     - Rate
   * - Pair schedule, regions
     - warm
     - 2,382
     - 1,299
     - 1,030
     - 45.3%
   * - Pair schedule, regions
     - cold
     - 8,800
     - 5,183
     - 3,434
     - 12.3%
   * - Pair schedule, no region
     - warm
     - 2,594
     - 1,591
     - 960
     - 41.6%
   * - Pair schedule, no region
     - cold
     - 8,792
     - 5,283
     - 3,479
     - 12.3%
   * - Load schedule, no region
     - warm
     - 4,357
     - 3,288
     - 1,057
     - 24.8%
   * - Load schedule, no region
     - cold
     - 7,121
     - not kept
     - not kept
     - 15.2%

The figures were measured on the merge of the load-store overlap with the core's fast check
and tri_vec's several load-store instructions in flight. Every schedule misses the 60% target.
The overlap and the fast check moved the pair schedule from 40.2% to 41.6%, and the regions
to 45.3%, mostly in the horizontal pass, whose harts no longer read their half rows from the
same banks. The vertical pass gets slightly slower with the regions, because three quarters
of its rows of H now come from other tiles.

Where the cycles go with the queue freed in order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We traced the warm run of hart 0 with the dispatch log of the testbench's vector monitor
(``+vec_log`` and ``+vec_log_detail``), which gives the cycle in which tri_vec takes each
instruction from the core. A half row of the horizontal pass repeats every 142 to 146 cycles,
of which the multiplier is busy for 64 (eight multiply-adds of eight slot groups). A pair of
rows of the vertical pass repeats every 109 to 112 cycles, of which the multiplier is busy for
64 (sixteen multiply-adds of four slot groups).

The limit is tri_vec's instruction queue. It holds four instructions, frees them in program
order, and a vector load or store keeps its entry from dispatch until tri_vlsu reports it
done. The core takes a credit per instruction, so an instruction is dispatched only when the
instruction four places older has been freed, together with everything older than it. The
time from the dispatch of an instruction to the dispatch of the fourth younger one is the
longest its entry can have been held.

.. list-table:: Hart 0, warm run, dispatch to the dispatch of the fourth younger instruction
   :header-rows: 1

   * - Pass
     - Instruction
     - Count
     - Median
     - Range
     - Own work
   * - Horizontal
     - vle16.v, 16 words
     - 18
     - 43
     - 35 to 102
     - 16 requests
   * - Horizontal
     - vse16.v, 16 words
     - 9
     - 37
     - 35 to 127
     - 16 requests
   * - Horizontal
     - vslide1down.vx, SEW 32, LMUL 4
     - 54
     - 26
     - 20 to 78
     - 4 slot groups
   * - Horizontal
     - vwmaccsu.vx, SEW 16, LMUL 4
     - 63
     - 28
     - 18 to 145
     - 8 slot groups
   * - Vertical
     - vle16.v, 8 words
     - 19
     - 27
     - 23 to 29
     - 8 requests
   * - Vertical
     - vse16.v, 8 words
     - 14
     - 23
     - 23 to 27
     - 8 requests
   * - Vertical
     - vwmacc.vx, SEW 16, LMUL 2
     - 112
     - 17
     - 14 to 30
     - 4 slot groups

With four entries the period of a half row is about the sum of the medians over its 18
vector instructions divided by four, 130 cycles, and that of a pair about 103 cycles over its
22 instructions, close to what is measured (the narrowing, vmax and first multiplies, not in
the table, count with their own medians of 17 to 27 cycles). A load or store holds its entry two to three
times as long as its own requests take, because the entry also covers the queue write, the
start of tri_vlsu, the response latency (other tiles for three quarters of the rows of H),
the done report and the free. Behind it only three younger instructions fit. In the
vertical pass these are multiply-adds of four cycles, so a load or store stalls dispatch for
about 12 cycles, and the four of a pair cost about 49 of its 110 cycles. In the horizontal
pass the three loads and stores of a half row stall dispatch for 62 cycles in total, the
slides, which run one at a time in the permutation unit, for 48, and the multiply-adds for
35. tri_vlsu could hold four instructions at once, but at most one or two reach it, because
the queue is shared with the arithmetic.

The core's retirement holds, bank conflicts and the scalar instructions (about 30 per half
row, the slide pairs, vsetvli and address updates) were not separated in this trace. The
dispatch gaps account for the whole period, so they are hidden behind the queue. The
vertical pass span (1,030 cycles) is longer than hart 0's own (895 cycles from its first to
its last dispatch), because harts that read more of H from other tiles finish later.

We tried other instruction orders with the same registers (``--unit-order`` and
``--pair-order`` of the generator), each checked against NumPy on the cluster and on Spike.
None is better than the committed one. With the horizontal code unchanged, the horizontal
pass varied by up to 70 cycles between these runs, so differences of about 3% are within the
variation of one run.

.. list-table:: Warm runs on the cluster testbench with the arguments of ``make test-top TESTS=kernel``, seed 1
   :header-rows: 1

   * - Change
     - Horizontal
     - Vertical
     - Rate
   * - Committed orders
     - 1,299
     - 1,030
     - 45.3%
   * - Store first in the half row, loads spread over it
     - 1,480
     - 1,054
     - 42.2%
   * - Store after tap 0, loads one place later each
     - 1,424
     - 1,094
     - 42.2%
   * - Store and the second load one place later
     - 1,428
     - 1,097
     - 42.8%
   * - Second load after the third slide
     - 1,390
     - 1,105
     - 43.0%
   * - Loads and store four places apart
     - 1,491
     - 1,059
     - 41.6%
   * - Both loads together
     - 1,610
     - 1,088
     - 39.4%
   * - Stores of a pair later in the pair
     - 1,353 to 1,368
     - 1,025 to 1,132
     - 43.7 to 45.4%

Reaching 60% (a span of 1,800 cycles) needs the queue limit removed rather than another
order.

With the queue freed at issue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

tri_vec now frees a queue entry when its instruction issues to its unit, so a load or store
holds no entry while tri_vlsu runs it, and the arithmetic behind it issues. We ran the
committed program on that RTL and tried two other orders of the half row of the horizontal
pass. The first puts the store of the previous half row first, so it has read v20 before
the slide of tap 5 writes it, the load of tap 0 after its last readers and the load of tap
1 after the slide of tap 4 (``ST S2 M1 S3 M0 L0 S4 M2 L1 S5 M3 S6 M4 S7 M5 M6 M7 N``). The
second issues both loads together (``S2 M1 S3 M0 ST L0 L1 S4 M2 S5 M3 S6 M4 S7 M5 M6 M7 N``).
Both also load the four words of scalar pairs ahead of the tap 1 operand rather than behind
it, because their first word overlaps that operand's last pixel, and a scalar load behind an
overlapping vector load waits until the load is done. Neither beat the committed order, which
stays.

.. list-table:: ``make test-top`` case kernel, seed 1, outputs equal to NumPy's in every run
   :header-rows: 1

   * - RTL
     - Horizontal order
     - Warm cycles
     - Horizontal pass
     - Vertical pass
     - Warm rate
     - Cold rate
   * - Queue freed in order
     - Previous order
     - 2,382
     - 1,299
     - 1,030
     - 45.3%
     - 12.3%
   * - Queue freed in order
     - Previous order, pairs loaded first
     - 2,532
     - 1,406
     - 1,106
     - 42.7%
     - 12.3%
   * - Queue freed at issue
     - Previous order
     - 1,842
     - 1,049
     - 804
     - 58.6%
     - 12.4%
   * - Queue freed at issue
     - Store first, loads after their readers, pairs loaded first
     - 1,884
     - 1,077
     - 755
     - 57.3%
     - 12.4%
   * - Queue freed at issue
     - Both loads together, pairs loaded first
     - 1,912
     - 1,109
     - 756
     - 56.5%
     - 12.4%

The rows with the queue freed at issue were run on a merge of this tree with the tri_vec
change before it reached this tree, the previous order as the case itself and the two
others built outside the case and run with the case's plusargs. The first row repeats the
figure above. The second row is the previous order with only the pair words moved.

On the tree that holds the change, the case itself (``make test-top TESTS=kernel``, seed 1)
takes 1,828 warm cycles (horizontal pass 1,028, vertical 779), 59.1%, within the variation
between runs of the 1,842 above.

The kernel still misses 60% by 28 cycles (a span of 1,800). The multiplier is busy for 576
cycles of the horizontal pass (nine half rows of 64) and 512 of the vertical pass (eight
pairs of 64), so the passes take 1.8 and 1.6 times their multiply time. The vertical pass
gained most (1,030 to 804 cycles). The differences between the three orders are within the
variation of about 70 cycles seen between runs. We have not traced the new
runs, so what holds the remaining cycles (slides, which run one at a time in the
permutation unit, the vsetvli between every slide and multiply-add, or the issue order) is
not measured. The cold run stays at 12.4%, since it is bound by instruction fetch.

With hardware barriers
~~~~~~~~~~~~~~~~~~~~~~

All figures above were measured with the spinning barriers. With the hardware barriers of
tri_sync the same schedule and RTL meet the target.

.. list-table:: ``make test-top TESTS=kernel``, seed 1, outputs equal to NumPy's
   :header-rows: 1

   * - Run
     - Cycles
     - Horizontal pass
     - Second barrier
     - Vertical pass
     - Rate
   * - warm
     - 1,788
     - 1,001
     - 70
     - 746
     - 60.4%
   * - cold
     - 8,585
     - 5,161
     - 273
     - 3,298
     - 12.6%

The second barrier column runs from the last end of the horizontal pass to the last start
of the vertical pass. The spinning form on the same RTL is the 1,828-cycle run above
(horizontal pass 1,028, vertical 779). Both passes are shorter with the hardware barriers,
because the harts that reach a barrier early no longer poll a word in a bank that the vector
loads and stores of the other harts also use. The margin over the 1,800 cycles of the target
is 12 cycles, well within the variation of about 70 cycles seen between instruction orders,
so a change to the schedule or to the RTL can move the rate back below 60%.

Where the cycles go with hardware barriers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The kernel case runs with ``+kernel_trace``, which turns on a monitor per hart in the cluster
testbench (``dv/tb/tri_kernel_trace.sv``). Every cycle of the hart's vector unit gets one
class, the first of the table below that applies, and is logged by mtime. At the end of the
run the testbench cuts each run at the hart's own four stamps and prints lines starting with
``KTRACE``. The windows are the cycles from the first start of the run to the hart's start,
its horizontal pass, the cycles between its two passes, its vertical pass, and the cycles from
its finish to the last finish of the run.

.. list-table:: Cycle classes, in priority order
   :header-rows: 1

   * - Class
     - Condition
   * - Multiplier busy
     - The multiply-divide sequencer reads a slot group, which enters the multiplier in the
       next cycle
   * - Multiply-add issues
     - The sequencer is idle and takes a multiply-add from the queue in this cycle
   * - Multiply-add waits on load data, a slide, the ALU, a multiply or a store
     - The sequencer holds a multiply-add whose next slot group the scoreboard refuses. The
       class names the unit of the older instruction that holds a register the step needs,
       loads first
   * - No free tag, or the head waits for the multiplier, the permutation unit, tri_vlsu or
       the ALU
     - The sequencer is idle and the head of the queue cannot issue
   * - Load-store request not granted
     - tri_vlsu presents a request that the crossbar does not take
   * - Core classes
     - None of the above, so the next multiply-add is still in the core. The class follows
       the execute stage: held by a FENCE, by a missing credit, by vector memory order (a
       vector access waiting for scalar loads, or a scalar access overlapping a vector one)
       or by a scalar access that is not accepted, or passing a scalar instruction, a vsetvli
       or a vector instruction. With execute empty it is a load-use stall in decode, or else
       a fetch stall
   * - Barrier wait
     - A core class before the hart's start stamp or between its passes, except the FENCE
       drain
   * - Finished
     - Any cycle after the hart's finish stamp

The multiplier bounds the rate, so its stalls come first, and a multiply-add that waits on a
load is counted there even when a bank conflict delays that load. A queue whose head issues
in the cycle counts like an empty queue, because in both cases the next multiply-add has not
reached tri_vec. The barrier is placed by the stamps rather than by priority, since the
passes hold no barrier and the stamps bracket every one.

The table gives hart 0 and hart 3, which finishes last, for the warm run on the hardware
barriers. The multiplier cycles of the horizontal pass are 561 rather than 576, because the
last 15 slot groups of a hart run after its stamp at the end of the pass. Hart 0 also waits 7
cycles for its start and 38 after its finish, and hart 3 waits 18 for its start. No class
that the table leaves out has a cycle on either hart.

.. list-table:: Warm run, ``make test-top TESTS=kernel``, seed 1
   :header-rows: 1

   * - Class
     - Hart 0, horizontal
     - Hart 0, between
     - Hart 0, vertical
     - Hart 3, horizontal
     - Hart 3, between
     - Hart 3, vertical
   * - Cycles in the window
     - 895
     - 162
     - 686
     - 920
     - 132
     - 718
   * - Multiplier busy
     - 561
     - 15
     - 512
     - 561
     - 15
     - 512
   * - Multiply-add issues
     - 33
     - 0
     - 3
     - 29
     - 0
     - 5
   * - Multiply-add waits on load data
     - 96
     - 0
     - 90
     - 134
     - 0
     - 70
   * - Multiply-add waits on a multiply
     - 0
     - 0
     - 8
     - 0
     - 0
     - 10
   * - Head waits for the permutation unit
     - 110
     - 0
     - 0
     - 97
     - 0
     - 0
   * - Head waits for tri_vlsu
     - 5
     - 0
     - 13
     - 10
     - 0
     - 57
   * - Head waits for the ALU
     - 0
     - 0
     - 4
     - 0
     - 0
     - 4
   * - Load-store request not granted
     - 17
     - 0
     - 1
     - 21
     - 0
     - 7
   * - Core waits for a credit
     - 13
     - 0
     - 2
     - 14
     - 0
     - 0
   * - Core fetch stall
     - 14
     - 0
     - 2
     - 12
     - 0
     - 2
   * - Core scalar access not accepted
     - 3
     - 0
     - 0
     - 3
     - 0
     - 0
   * - Core FENCE drain
     - 0
     - 29
     - 29
     - 0
     - 29
     - 29
   * - Core scalar instruction
     - 33
     - 0
     - 17
     - 32
     - 0
     - 17
   * - Core vsetvli
     - 6
     - 0
     - 1
     - 3
     - 0
     - 1
   * - Core vector instruction
     - 4
     - 0
     - 4
     - 4
     - 0
     - 4
   * - Barrier wait
     - 0
     - 118
     - 0
     - 0
     - 88
     - 0

The kernel meets the target on this tree without a change to the RTL (60.4%, 1,788 cycles).

In the horizontal pass two stalls stand out on every hart. Summed over the 16 harts the
multiply-adds wait 2,465 cycles on load data and the head of the queue waits 1,484 cycles
for the permutation unit, against 8,976 multiplier cycles. Hart 5, whose horizontal pass
ends last, waits 220 and 69 cycles. The two are likely linked. A vslide1down.vx at SEW 32
and LMUL 4 holds the permutation unit for 14 cycles (``make unit-vperm``), so the six slides
of a half row need about 85 cycles of the unit, more than the 64 of its multiply-adds. While
a slide waits for the unit at the head of the queue, the loads and multiply-adds behind it
do not issue, so a load for the next half row starts late and the multiply-add that reads it
waits. The core's own cycles (scalar instructions, fetch, vsetvli and credits) come to about
70 per hart in the horizontal pass and under 30 in the vertical pass.

In the vertical pass the multiply-adds wait 1,185 cycles on load data summed over the harts
(51 to 112 each), and the head waits 545 cycles for tri_vlsu, 51 to 57 on each odd hart and
13 to 18 on each even one. A multiply-add waits 8 to 12 cycles per hart for the one before
it, and each pass ends with a FENCE drain of 29 cycles.

The spinning barriers give the same picture. On the tree before the hardware barriers, whose
kernel spun on its barriers (1,828 cycles), the same two classes of the horizontal pass came
to 2,227 and 1,641 cycles summed over the harts.

We also tried a faster slide on a copy of the RTL. There tri_vec_perm lets vslide1down issue a
slot group as soon as the source register of the element after it is read, and drains the
writes while the remaining registers are read, so the slide above takes 10 cycles instead of
14 (``make unit-vperm``). The change is not in this tree.

.. list-table:: ``make test-top TESTS=kernel``, seed 1, outputs equal to NumPy's in every run
   :header-rows: 1

   * - Barriers
     - Permutation unit
     - Warm cycles
     - Horizontal pass
     - Vertical pass
     - Warm rate
     - Cold rate
   * - Spinning
     - As in this tree
     - 1,828
     - 1,028
     - 779
     - 59.1%
     - 12.4%
   * - Spinning
     - Early vslide1down
     - 1,744
     - 949
     - 741
     - 61.9%
     - 12.4%
   * - tri_sync
     - As in this tree
     - 1,788
     - 1,001
     - 746
     - 60.4%
     - 12.6%
   * - tri_sync
     - Early vslide1down
     - 1,794
     - 1,022
     - 765
     - 60.2%
     - 12.6%

With the early slide the head waits only 40 cycles for the permutation unit in the horizontal
pass, summed over the harts, but the multiply-adds wait 3,761 cycles on load data there and
1,238 in the vertical pass. The slides' time moves to the loads, and with the hardware
barriers the span does not shrink, because the horizontal passes of harts 9 and 11 grow to
1,004 and 1,006 cycles. Load data is the largest stall either way. We have not traced the
loads further, so how much of their time is the queue order, the request rate of tri_vlsu (one
word per cycle for the two loads and the store of a half row) or bank conflicts is not
measured.

Verification
------------

``dv/scripts/kernel_ref.py`` computes the input and the output from the definitions above
with NumPy and writes the expected output words. It also checks 64 outputs against a plain
per-pixel loop and the input against the hash written as scalar code. The kernel runs on
Spike (``make top-spike``, 16 harts with Zve32x) in its spinning form ``kernel_spin.S``,
because Spike has no tri_sync, and its final output words must all match the reference.
``kernel.S`` runs on the cluster testbench (``make test-top TESTS=kernel``), which reads back
every output word, prints the pass times and the rate as lines starting with ``RATE`` and
fails when the rate of the second run is below 60%.
