tri_vec_mul, tri_vec_div and tri_vec_fxp
========================================

These are the three arithmetic element units of tri_vec besides its integer ALU. The multiplier
and the divider work on one slot group per request, four elements with one element right
aligned in each 32-bit slot. The fixed-point unit works on a whole 128-bit register per request,
SIMD at SEW. Every unit decodes its own operation from the raw ``funct6`` and ``funct3`` fields,
and the sequencer places a scalar or an immediate, already extended, in every element of vs1.
Bits above an element in its slot are ignored on input and undefined on output.

.. list-table:: Files
   :header-rows: 1

   * - Module
     - Contents
   * - tri_vec_mul
     - Multiplies, multiply-adds, widening forms and vsmul, three register stages
   * - tri_vec_div
     - Four radix-2 restoring dividers, one slot group at a time
   * - tri_vec_fxp
     - Decode, lanes at the three widths, narrowing clip and the output register
   * - tri_vec_fxp_lane
     - One fixed-point element of a given width

SEW is given in the vsew encoding (0 for 8 bits, 1 for 16 bits, 2 for 32 bits) and vxrm in its
CSR encoding (0 rnu, 1 rne, 2 rdn, 3 rod). Every unit has ``clk`` and ``rst_n``.

Multiplier
----------

The multiplier accepts one slot group in every cycle and returns it three cycles later. It has
no backpressure.

.. list-table:: tri_vec_mul ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - s_valid
     - in
     - 1
     - A slot group enters
   * - s_funct6, s_funct3
     - in
     - 6, 3
     - Instruction fields
   * - s_sew, s_vxrm
     - in
     - 2, 2
     - Element width and rounding mode
   * - s_vs2, s_vs1
     - in
     - 128 each
     - Source elements at SEW, one per slot
   * - s_vd
     - in
     - 128
     - Old destination elements, at 2*SEW for the widening forms
   * - s_active
     - in
     - 4
     - Slots whose element is active
   * - s_tag
     - in
     - 8
     - Returned unchanged
   * - m_valid
     - out
     - 1
     - Result of the group that entered three cycles earlier
   * - m_result
     - out
     - 128
     - One element per slot, at SEW or at 2*SEW for the widening forms
   * - m_sat
     - out
     - 4
     - vsmul saturated in this slot (active slots only)
   * - m_tag
     - out
     - 8
     - Tag of the group

We compute every product, at every SEW, as a 33 by 33 signed product of the operands extended
to 33 bits, signed or unsigned as the operation asks. This gives one datapath for the low,
high, mixed-sign and widening forms. The product is split into four 17 by 17 signed partial
products, because a full 32 by 32 multiply does not fit one cycle.

.. list-table:: Multiplier stages
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - Decode, choice of factors and addend, extension to 33 bits, four partial products
   * - B
     - Sum of the partial products into the low 64 bits of the product
   * - C
     - High part, the 32-bit accumulation, vsmul rounding and saturation, result select

vmadd and vnmsub multiply vs1 by the old destination and add vs2, so stage A swaps the roles of
vs2 and vd for them. vnmsac and vnmsub add the inverted product with a carry in. For the
widening multiply-adds the destination is at most 32 bits wide, because SEW 32 has no widening
form in Zve32x, so one 32-bit adder serves every accumulation.

vsmul shifts the product right by SEW-1 and adds the rounding increment of vxrm. The result
overflows only when both factors are the most negative value, so stage A flags that case and
stage C returns the largest positive value and sets ``m_sat`` for the slot if it is active.

Divider
-------

The divider takes one slot group at a time and runs the four slots in parallel, one quotient
bit per cycle. ``s_ready`` is high when the unit is idle and in the cycle in which it finishes a
group, so groups follow each other without a gap.

.. list-table:: tri_vec_div ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - s_valid / s_ready
     - in / out
     - 1
     - A slot group enters when both are high
   * - s_funct6, s_funct3
     - in
     - 6, 3
     - Instruction fields (vdivu, vdiv, vremu, vrem)
   * - s_sew
     - in
     - 2
     - Element width
   * - s_vs2, s_vs1
     - in
     - 128 each
     - Dividends and divisors at SEW, one per slot
   * - s_active
     - in
     - 4
     - Slots whose element is active. Inactive slots are not loaded
   * - s_tag
     - in
     - 8
     - Returned unchanged
   * - m_valid
     - out
     - 1
     - One-cycle pulse with the result
   * - m_result, m_tag
     - out
     - 128, 8
     - Quotients or remainders at SEW, and the tag

In the accept cycle each slot extends its operands, takes their magnitudes and left-aligns the
dividend in a 32-bit register, so that every SEW shifts out of the same bit. SEW steps of
restoring division follow, and a finishing cycle applies the signs and registers the result.
A group therefore takes SEW+2 cycles from acceptance to ``m_valid`` (10, 18 and 34 cycles), and
the next group can be accepted SEW+1 cycles after the previous one.

.. list-table:: Special cases
   :header-rows: 1

   * - Case
     - Quotient
     - Remainder
   * - Divisor 0
     - All ones
     - The dividend
   * - Most negative dividend divided by -1 (signed)
     - The dividend
     - 0

Neither case needs its own path. With a zero divisor every restoring step succeeds, which
yields a quotient of all ones and leaves the dividend magnitude as the remainder, and we only
suppress the quotient negation. The signed overflow produces the magnitude 2^(SEW-1), whose bit
pattern at SEW is the most negative value.

Fixed-point unit
----------------

The fixed-point unit takes one register in every cycle and returns it one cycle later, without
backpressure. It holds 16 lanes of 8 bits, 8 lanes of 16 bits and 4 lanes of 32 bits and
selects the result of the lanes of the current SEW.

.. list-table:: tri_vec_fxp ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - s_valid
     - in
     - 1
     - A register enters
   * - s_funct6, s_funct3
     - in
     - 6, 3
     - Instruction fields
   * - s_sew, s_vxrm
     - in
     - 2, 2
     - Element width and rounding mode
   * - s_vs2
     - in
     - 128
     - Source register, or 128 bits of 2*SEW sources for vnclip and vnclipu
   * - s_vs1
     - in
     - 128
     - Register or splatted scalar or immediate at SEW. For vnclip and vnclipu, the shift
       amounts of the matching sources at SEW in the low 64 bits
   * - s_active
     - in
     - 16
     - Active elements at SEW (the low 128/SEW bits are used)
   * - s_tag
     - in
     - 8
     - Returned unchanged
   * - m_valid
     - out
     - 1
     - Result of the register that entered in the previous cycle
   * - m_result
     - out
     - 128
     - Result elements. For vnclip and vnclipu the SEW results are in the low 64 bits
   * - m_sat
     - out
     - 1
     - An active element saturated
   * - m_tag
     - out
     - 8
     - Tag of the register

.. list-table:: Operations of a lane
   :header-rows: 1

   * - Kind
     - Instructions
     - Work
   * - Saturating
     - vsaddu, vsadd, vssubu, vssub
     - Sum or difference one bit wider than the element, clamped on overflow
   * - Averaging
     - vaaddu, vaadd, vasubu, vasub
     - The same sum shifted right by one with the vxrm increment
   * - Scaling shift
     - vssrl, vssra, and the shift of vnclipu, vnclip
     - Shift by the low log2(width) bits of vs1, plus the vxrm increment

The averaging increment depends only on the two lowest bits of the sum, which we compute
directly from the operands. The lane adds it at bit 1 through a carry-save step, so the sum and
its rounding share one carry chain. The scaling shift carries a guard bit along to obtain the
half bit, and a mask built from the shift amount gives the sticky bit.

vnclipu and vnclip at SEW run the scaling shift in the lanes of width 2*SEW, whose shift amount
takes log2(2*SEW) bits as the V extension asks, and then clip the lane result to SEW. So the
8-bit results come from the 16-bit lanes and the 16-bit results from the 32-bit lanes.

Verification
------------

Each unit has a testbench under ``dv/unit`` that compares it with a behavioural model in the
testbench. The models compute the V extension's element rules on 128-bit signed integers, with
the rounding increment written from the definition of vxrm, and share no code with the RTL.
Operands mix random values with 0, 1, -1, the most negative and most positive values and their
neighbours. The multiplier and divider testbenches put random bits above each element in its
slot, and the fixed-point testbench puts them above the bits of each shift amount that count. Each testbench checks at the end that every
operation was drawn at every legal SEW (and every vxrm where it applies), and bound checkers in
``dv/checkers`` assert the latencies and the handshake.

.. list-table:: Unit testbenches
   :header-rows: 1

   * - Target
     - Cases
   * - make unit-vmul
     - 6,000 slot groups over the 16 operations, active masks and scalar forms
   * - make unit-vdiv
     - 3,000 slot groups over the four operations, with back-to-back groups
   * - make unit-vfxp
     - 8,000 registers over the 12 operations in their .vv, .vx and .vi forms

The mutant table has sixteen rows for these units (M31 to M46), run by ``make mutants``. The
testbenches kill thirteen. M39 and M40 widen a sign replication that the assignment cuts back,
and eqy proves them equivalent. M31 changes the reset value of a stage B control register that
is always loaded before it is read. eqy cannot take a reset value, so SymbiYosys proves it
equivalent on a miter of the original and the mutated multiplier that starts in reset
(``dv/mutants/equiv/M31.sby``).

Synthesis
---------

``make synth BLOCK=<module>`` gives these figures at the slow corner (WC) on the 3.0 ns clock,
from the synthesized netlist without wires.

.. list-table:: Synthesis at the slow corner
   :header-rows: 1

   * - Block
     - Setup slack
     - Cells
     - Worst path
   * - tri_vec_mul
     - 742 ps
     - 39,122
     - Decode and operand extension into a partial product of stage A
   * - tri_vec_div
     - 1,851 ps
     - 5,703
     - Operand magnitude into the divisor register in the accept cycle
   * - tri_vec_fxp
     - 1,230 ps
     - 16,455
     - Decode through a lane into the result register
