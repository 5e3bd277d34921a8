Vector permutation unit (tri_vec_perm)
======================================

The permutation unit runs the Zve32x instructions that move elements across lanes or fold a
whole group into one value. It takes one instruction at a time from the tri_vec sequencer,
reads its source registers through a read port of its own into local buffers, computes, and
writes the destination registers through a write port of its own. The scoreboard of tri_vec
grants each register access, so the unit never needs to know which other instructions are in
flight.

The unit is split into four files.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - tri_vec_perm
     - Decode, read sequence, source buffers, element engine, output window, write port
   * - tri_vec_perm_gather
     - Registered four-slot gather from the 1024-bit source group buffer
   * - tri_vec_perm_red
     - Reduction pipeline with its accumulator
   * - tri_vec_perm_mask
     - Mask logical instructions, vmsbf, vmsif, vmsof, vcpop and vfirst

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - s_valid / s_ready
     - in / out
     - 1
     - Start an instruction. Ready is high only while the unit is idle
   * - s_instr
     - in
     - 32
     - Encoding. The unit decodes funct6, vm, vs2, vs1, funct3 and vd itself
   * - s_sew, s_lmul
     - in
     - 2, 3
     - vtype fields, SEW as 0, 1, 2 for 8, 16, 32 bits and LMUL in the vlmul encoding
   * - s_vl, s_vstart
     - in
     - 8 each
     - At most 128 elements
   * - s_scalar
     - in
     - 32
     - x[rs1], or for the .vi forms the immediate as tri_vec_decode extends it (unsigned for
       slides and vrgather)
   * - m_rd_valid / s_rd_grant, m_rd_reg, s_rd_data
     - out / in
     - 1, 5, 128
     - Register read. The data is taken in the cycle of the grant
   * - m_rd_last
     - out
     - 1
     - With m_rd_valid: the instruction will not read m_rd_reg again and does not need it
       kept, so the grant releases its read reservation
   * - m_wr_valid / s_wr_grant, m_wr_reg, m_wr_data, m_wr_be
     - out / in
     - 1, 5, 128, 16
     - Register write with byte enables
   * - m_scalar_valid, m_scalar_data
     - out
     - 1, 32
     - Result of vmv.x.s, vcpop.m and vfirst.m, in the cycle of m_done
   * - m_done
     - out
     - 1
     - One-cycle pulse after the last write was granted

A request stays asserted with the same register, data and byte enables until it is granted.

Register accesses
-----------------

Every instruction reads each register of its source groups exactly once and writes each
register of its destination group exactly once, in ascending register order. A register whose
elements are all tail or masked off is still written, with all byte enables low, so the
scoreboard sees one write per register of the group.

The reads come in a fixed order before any computation starts.

.. list-table::
   :header-rows: 1

   * - Order
     - Register
     - Read by
   * - 1
     - v0
     - Every masked instruction (vm = 0)
   * - 2
     - vs2 group (LMUL registers)
     - Slides, vrgather, vcompress and reductions
   * - 2
     - vs2 (one register)
     - Mask logical, vcpop, vfirst, vmsbf, vmsif, vmsof, viota, vmv.x.s
   * - 3
     - vs1 (one register)
     - vcompress, reductions, mask logical
   * - 4
     - vd (one register)
     - Mask logical, vmsbf, vmsif, vmsof, which merge bits into the old value

A read carries ``m_rd_last`` when no later read of the instruction names the same register.
The unit works this out from the read order above: a read in one phase is the last unless the
register also lies in a group read in a later phase (the index group of vrgather.vv counts as
read after vs2). Reads of the vs2 group of vrgather and vrgatherei16 never carry it, so that
group stays reserved until ``m_done``, which follows the last destination write. Every other
source register is released by its last read, so a long slide or reduction does not hold a
younger writer of its sources until it finishes.

The index group of vrgather.vv and vrgatherei16.vv is not buffered whole. The engine reads
index register k while it runs, when it first needs the indices of that register, so these
reads interleave with the destination writes. Because the whole vs2 group is read before the
first write, a destination that overlaps its source (allowed for vslidedown, vslide1down,
reductions and mask logical instructions) reads the old values, as the specification requires.

Element engine
--------------

Slides, vrgather, vcompress, viota, vid and the element side of the reductions share one
engine that handles a slot group of four elements per cycle in three stages.

- Issue: the engine computes for each slot the source element index, whether the element is
  active (between vstart and vl and enabled by v0), and whether the value is zero, the scalar
  or a direct value. A running count implements viota and the write positions of vcompress.
- Gather: four 32:1 word multiplexers with a byte and halfword select pick the source elements
  from the 1024-bit buffer. The result is registered, so the wide multiplexer has a cycle of
  its own.
- Insert: the elements are placed into a window of four destination registers with their byte
  enables. The lowest register is written as soon as every position in it is final.

The issue stage holds a slot group whose positions would fall beyond the window, so the
pipeline never stalls after issue. A group of LMUL 8 at SEW 8 takes 32 issue cycles.
Fractional LMUL stops at VLMAX, so a vrgatherei16 index read never leaves its group.

Reductions take the gathered elements into tri_vec_perm_red, which extends them to 32 bits
(signed for vredmin, vredmax and vwredsum), replaces inactive elements by the identity of the
operation, folds the four slots in two registered stages and accumulates in a third. The
accumulator starts from vs1[0] at the result width. The result goes to element 0 of vd at SEW,
or at 2 SEW for vwredsum and vwredsumu.

Mask instructions
-----------------

tri_vec_perm_mask works on one register in three registered stages. The first computes the
active bits (vstart to vl, enabled by v0) and the logical operation. The second forms the
prefix OR of the active source bits as a seven-level tree and counts the bits of each byte.
The third derives vmsbf, vmsif and vmsof from the prefix OR, encodes the first set bit for
vfirst, adds the byte counts for vcpop, and merges the new bits into the old vd so that
inactive and tail bits keep their value.

Special cases
-------------

- vl = 0 writes nothing: every byte enable is low, reductions and vmv.s.x leave vd as it was,
  vcpop.m returns 0 and vfirst.m returns -1. vmv.x.s ignores vl and vstart.
- vmv.s.x writes element 0 only when vstart is below vl.
- vrgather indices are compared at full width, so any index at or beyond VLMAX gives 0.
- Slide offsets are compared at full width as well. vslideup leaves elements below the offset
  undisturbed, and vslidedown returns 0 for every source index at or beyond VLMAX.
- Tail and masked-off elements are undisturbed. Mask results keep their tail bits too.
- vstart is honoured by slides, vrgather, vid, vmv.s.x and the mask logical instructions. The
  core raises an illegal-instruction exception for a nonzero vstart on reductions, vcompress,
  vcpop, vfirst, vmsbf, vmsif, vmsof and viota, so the unit assumes vstart = 0 for them.
- Register overlaps that the specification forbids are the program's duty. The unit does not
  detect them.
- An encoding the unit does not own finishes at once with m_done and no access.

Latency
-------

The table gives the cycles from the accepting clock edge to m_done when every read and write
is granted at once, as ``make unit-vperm`` prints them.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Configuration
     - Cycles
   * - vrgather.vv
     - SEW 8, LMUL 8, vl 128
     - 57
   * - vrgather.vv
     - SEW 32, LMUL 1, vl 4
     - 9
   * - vslideup.vx
     - SEW 32, LMUL 8, vl 32
     - 22
   * - vslidedown.vx
     - SEW 8, LMUL 1, vl 16
     - 11
   * - vslide1down.vx
     - SEW 32, LMUL 4, vl 16
     - 14
   * - vcompress.vm
     - SEW 8, LMUL 8, vl 128
     - 51
   * - vredsum.vs
     - SEW 8, LMUL 8, vl 128
     - 51
   * - vredsum.vs
     - SEW 32, LMUL 1, vl 4
     - 13
   * - viota.m
     - SEW 8, LMUL 8, vl 128
     - 39
   * - vmand.mm
     - vl 128
     - 10
   * - vcpop.m
     - vl 128
     - 6
   * - vmv.x.s
     - SEW 32
     - 4
   * - vmv.s.x
     - SEW 32
     - 5

A write leaves four cycles after its last slot group was issued. At SEW 32 a register holds
only one slot group, so the four-register output window keeps the engine four groups ahead of
the write port and a long group takes about five cycles for four registers.

Synthesis
---------

``make synth BLOCK=tri_vec_perm`` gives 1540 ps of setup slack at the slow corner with 35,192
cells. The worst register-to-register path runs through the element extension and first fold of
the reduction pipeline, and the worst path overall from the SEW register to the m_wr_valid
output.

Verification
------------

``make unit-vperm`` runs dv/unit/vperm. A register-file model around the unit grants reads and
writes after random delays of up to three cycles. Two references check the results.

- A model in the testbench, written element by element from the V specification, computes the
  expected register file and scalar result. The testbench runs every instruction of the unit
  at SEW 8, 16 and 32 and at every legal LMUL from 1/4 to 8, seven cases each: vl = 0,
  vl = VLMAX, a random vl, vstart above 0 where the instruction allows it, masked and unmasked
  forms, indices and offsets beyond VLMAX, and a destination on top of its source where that
  is legal. After every instruction it compares all 32 registers, the number and order of the
  writes and the scalar result.
- dv/tests/cases/vperm_spike.txt holds 1122 cases whose results Spike computed, two for every
  instruction and legal SEW and LMUL, with random vl (a quarter of them vl = 0), masks, sparse
  mask registers and scalar operands. dv/tests/gen/gen_vperm.py builds one program for all
  cases, runs it on Spike and writes the registers each instruction wrote. The Spike build we
  use raises an illegal-instruction exception for vector arithmetic with a nonzero vstart, so
  these cases all start at vstart 0 and vstart is checked against the testbench model only.

The bound checker dv/checkers/tri_vec_perm_checker.sv holds the handshake rules.
