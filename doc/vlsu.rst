Vector load-store unit (tri_vlsu)
=================================

Every hart has one tri_vlsu between its tri_vec and the tile crossbar. It takes one vector
load or store at a time from tri_vec, reads the registers it needs, checks and maps every
element, sends word requests into the crossbar as bulk traffic and writes load data back in
element order. Its ports are listed in ``units.rst``. The rules the software sees are in
``interface.rst`` (Vector memory accesses).

Design
------

We split the unit into six modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - tri_vlsu
     - Top. Accepts the instruction, holds the check stage and the request register, and
       sends the clean, range and done reports
   * - tri_vlsu_decode
     - Access form, element sizes, field count, register group sizes and the element count
       (evl) from the encoding, vtype and vl
   * - tri_vlsu_operand
     - Reads v0, the index registers and the store data registers into the unit's own copies
   * - tri_vlsu_agen
     - Setup arithmetic for the byte range and the element sequencer with its addresses
   * - tri_vlsu_check
     - Fast range check, and the element check with the unit's ``tri_xbar_core_map`` and a
       ``tri_pmp``
   * - tri_vlsu_probe
     - Compares a scalar word with the held element addresses of an indexed access
   * - tri_vlsu_rsp
     - Tags, response capture, reordering and register writes (section Responses)

The unit is busy from the cycle it accepts an instruction until it sends done, so
``s_req_ready`` is low while an instruction runs. Done goes to tri_vec (``m_done``) and to the
core (``m_done_valid``) in the same cycle.

Forms
-----

The decoder reduces every encoding to a small set of fields. EEW is the width field, except
for indexed accesses, whose data uses SEW and whose width field gives the index size. The
field count is nf + 1. EMUL is EEW / SEW * LMUL and a fractional group takes one register.

.. list-table::
   :header-rows: 1

   * - Form
     - Element count (evl)
     - Element i, field f
   * - Unit-stride, fault-only-first
     - vl
     - rs1 + (i * fields + f) * EEW/8
   * - Strided
     - vl
     - rs1 + i * rs2 + f * EEW/8
   * - Indexed, ordered and unordered
     - vl
     - rs1 + index[i] + f * SEW/8, the index zero-extended from 8, 16 or 32 bits
   * - Mask (vlm.v, vsm.v)
     - ceil(vl / 8), EEW 8
     - rs1 + i
   * - Whole register
     - registers * 16 / (EEW/8), vl ignored
     - rs1 + i * EEW/8

Field f of element i sits in register vd + f * EMUL + (i * EEW/8) / 16, at byte
(i * EEW/8) mod 16. Whole-register and mask accesses are one field of contiguous bytes. Only
elements from vstart to evl - 1 with their v0 bit set (or unmasked) are accessed. Tail and
masked-off elements are neither accessed nor written.

Operand reads
-------------

The operand reader goes through one list per instruction, one register per granted read: v0
when the access is masked, then the index registers that hold body indices, then for a store
the data registers that hold body elements. Data registers are read register by register
across the fields (register 0 of every field, then register 1), so the fields of the first
elements arrive first. A register is marked last unless it is read again later in the list,
which happens when v0 or an index register is also part of the store data.

Each register read lands in the unit's own copy (the mask, eight index registers and eight
data registers) with a valid bit. The sequencer waits on the valid bit of the register it
needs, so a unit-stride store streams behind its reads, and a younger instruction may
overwrite the index registers of an indexed access once they are read.

Sequencer and pipeline
----------------------

The sequencer works on steps. A step of a plain unit-stride access (one field and a base
aligned to EEW, including mask, whole-register and fault-only-first loads) covers the
elements from the current one up to the end of its word, the end of its register or evl,
whichever comes first. A load step also ends where the mask changes, so that one response
writes one contiguous run of register bytes, and a run of masked-off elements is skipped in
one step without a request. A store step sends every active byte of the word with its byte
enables. Every other form has one step per element and field, and a masked-off element is
skipped in one step.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Accept
     - Decode into the instruction registers
   * - Setup 1
     - vstart * stride and (evl - 1) * stride into 42-bit registers, the first step is loaded
       when vstart is 0 and the access is not indexed
   * - Setup 2
     - Both products added to rs1
   * - Setup 3
     - Lowest and highest byte of the range, the wrap flag, and the first step when vstart is
       above 0
   * - Step
     - The step register holds the element, field and address. The next address is one add
       away: the current address plus the step's bytes, the element address plus the element
       stride, or rs1 plus the next element's index from the index copy
   * - Check
     - Map, PMP and alignment results of the step's address, the store data rotated into its
       byte lanes, and the tag allocation
   * - Request
     - The request register drives the crossbar with the mapped destination and index

Every request field, the destination and the index come from registers, and the step address
is a register before the mapper and PMP see it. The add, the map and the PMP check are in
separate stages.

Checks
------

Fast check
~~~~~~~~~~

The range of an access runs from the lowest to the highest byte of the elements vstart to
evl - 1 with all their fields, whatever the mask. It takes two cycles after setup. The
first registers, for every PMP entry, whether the entry contains the range and whether it
overlaps it. The second picks the lowest overlapping entry. The access passes when

- it is not indexed,
- its base (and stride) are multiples of EEW/8,
- the range does not wrap around the address space,
- the lowest and the highest byte lie in the scratchpad part of the window, and
- the lowest overlapping PMP entry contains the whole range and grants the access, or no
  entry overlaps it and the hart runs at M privilege. At M privilege an unlocked entry
  grants everything. With ENABLE_PMP=0 the PMP part always passes.

An access that passes reports clean as soon as the result is known.

Element check
~~~~~~~~~~~~~

Every step is checked in the check stage, in element order, before its request is sent. An
access that failed the fast check reports clean only when its last step has passed.

- An element whose address is not a multiple of its size is address-misaligned. A plain
  unit-stride access with a misaligned base is not packed, so its first active element
  carries the fault.
- An element whose word maps to the register block, the reserved range or outside the window
  (``TRI_DEST_REG`` or ``TRI_DEST_FAULT``), or which ``tri_pmp`` denies, has an access fault.

The first faulting step stops the sequencer. Older steps are already in the request register
or in flight and complete. Done then carries the element index as vstart and the byte
address of the faulting element as tval (the first active element of a packed store step).
A fault-only-first load that faults at an element above 0 reports trim instead of a fault.
Fields of a faulting segment element that come before the faulting field have already been
performed, which the V extension allows.

Reports
-------

.. list-table::
   :header-rows: 1

   * - Report
     - When
   * - m_range_valid
     - Setup 3 for unit-stride and strided forms. An indexed access reports once every index
       register is in its copy, and it reports the whole address space (0 to 0xFFFF_FFFF) so
       that the core relies on the probe. A wrapping range reports the whole address space
       too, and an access with no element reports first 0xFFFF_FFFF and last 0
   * - m_clean_valid
     - After a passing fast check, or after the last step passed the element check. Never for
       an access that faults or trims
   * - m_done_valid, m_done
     - Once the sequencer is finished, the request register is empty, every read is done,
       tri_vlsu_rsp is empty and the range (and the clean, unless it stopped) have been sent

Done also waits for the fast check result, so nothing of the setup pipeline outlives its
instruction.

Probe
-----

While an indexed access has reported its range and is not done, a probe from the core
compares the scalar word w with the element addresses held in the index copy and rs1. One
index register is compared per cycle, sixteen, eight or four elements at a time. An element
of len bytes (the fields times SEW/8) at address a touches w when 4w + 3 - a, taken modulo
2^32, is below len + 3, so one subtraction per element covers a segment and an address
that wraps. Only elements from vstart to evl - 1 with their mask bit count. The answer is a
one-cycle pulse on ``m_probe_done``. It comes in the cycle after the probe is first seen for a
miss that is known at once (no indexed access held, or a scalar load behind an indexed load).
Otherwise the first cycle computes 4w + 3 - rs1, one index register follows per cycle, and
the answer comes in the cycle after the register that hit or the last register, at most nine
cycles after the probe is first seen. The probe ignores ``s_probe_valid`` in the cycle after an
answer, while the core drops the request it has just had answered.

Requests
--------

A request carries tag ``{0, alloc_tag}``, source ``TRI_SRC_VLSU_BASE`` + HART_ID, the bulk
class, the store data in its byte lanes, the byte enables, the mapped index and READ or
WRITE. The unit issues in element order, one request per cycle while the crossbar is ready
and tri_vlsu_rsp has a tag, so requests to one bank keep that order.

Cycle costs
-----------

The figures count from the cycle tri_vlsu accepts the instruction (cycle 0), with the
crossbar always ready, register reads granted at once and no mask.

.. list-table::
   :header-rows: 1

   * - Form
     - First request presented
     - Then
   * - Unit-stride load, vstart 0
     - cycle 4
     - one word per cycle
   * - Unit-stride store, or any masked access
     - cycle 5 (the data or v0 read comes first)
     - one word per cycle
   * - Strided, segment
     - cycle 4 (load) or 5 (store)
     - one element field per cycle
   * - Indexed
     - cycle 6, one cycle later when masked
     - one element field per cycle
   * - Any form with vstart above 0, not indexed
     - cycle 6
     - as above

Range is reported in cycle 5 and a passing fast check reports clean in cycle 7. A masked-off
element costs one cycle, or one per run in a packed access. A packed load whose mask has
holes inside a word sends one request per run of active elements. Done follows one cycle after
the last response is retired, and tri_vec offers the next instruction one cycle after done,
so two back-to-back instructions are separated by the response latency plus about five
cycles.
