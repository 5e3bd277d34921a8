Unit boundaries
===============

This note fixes the ports between units. Every unit is written against it and against
``rtl/include/tri_defs.vh``, which holds the field layouts named here. Per-instance arrays are
flattened, lowest index in the lowest bits (``x[i*W +: W]`` is element ``i``). Every unit has
``clk`` and ``rst_n`` (synchronous, active low), which are not repeated in the tables.

Word requests and responses
---------------------------

A scratchpad or register access travels as one word request (``TRI_REQ_W`` bits) and comes
back as one word response (``TRI_RSP_W`` bits).

.. list-table:: Word request fields
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - tag
     - 5
     - Requester's tag, returned unchanged
   * - src
     - 6
     - Source ID: 0 to 15 hart scalar port, 16 to 31 vector load-store unit of hart (src - 16),
       32 host port, 33 and 34 DMA channels
   * - cls
     - 1
     - 0 scalar, 1 bulk
   * - data
     - 32
     - Write data, AMO operand or SC data, already placed in its byte lanes
   * - be
     - 4
     - Byte enables of a write; a write with fewer than four enables is a sub-word write
   * - index
     - 17
     - Scratchpad: bank in bits [4:0], row in bits [16:5]. Register block: word offset
       (offset bits [15:2])
   * - op
     - 4
     - ``TRI_OP_*``: read, write, LR, SC and the nine AMOs

.. list-table:: Word response fields
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - tag, src, cls
     - 5, 6, 1
     - Copied from the request
   * - err
     - 1
     - Uncorrectable data, or a register access that was refused
   * - data
     - 32
     - Read data, the old value of an AMO or LR, 0 or 1 for an SC (0 is success), 0 for a write

A read returns the whole word whatever its byte enables. Every request gets exactly one
response, writes included.

tri_core
--------

Parameters: ``WINDOW_BASE``, ``ENABLE_PMP``, ``ENABLE_VECTOR``, ``ENABLE_VLSU``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - hart_id
     - in
     - 4
     - Hart number, a constant from the tile, read as ``mhartid``
   * - boot_addr
     - in
     - 32
     - First fetch address, sampled when fetch_enable first rises
   * - fetch_enable
     - in
     - 1
     - The hart starts fetching in the cycle after this is first seen high
   * - m_fetch_req_valid / ready
     - out / in
     - 1
     - Line request to the tile cache, at most one outstanding
   * - m_fetch_req_addr
     - out
     - 32
     - Line address, bits [4:0] zero
   * - m_fetch_rsp_valid
     - in
     - 1
     - Line returned (one cycle after acceptance on a hit), never refused
   * - m_fetch_rsp_data
     - in
     - 256
     - The 32-byte line, byte 0 in bits [7:0]
   * - m_fetch_rsp_err
     - in
     - 1
     - Instruction access fault for the whole line
   * - fence_i
     - out
     - 1
     - One-cycle pulse when FENCE.I executes
   * - m_data_req_valid / ready
     - out / in
     - 1
     - Data request. ready depends only on registered state of the crossbar
   * - m_map_addr
     - out
     - 32
     - Decode-stage data address, the output of the address adder. Meaningful while decode
       holds a load, store or AMO
   * - m_map_dest
     - in
     - 2
     - Destination of m_map_addr in the same cycle (``TRI_DEST_*``): bank of this tile, bank
       of another tile, register block, or fault
   * - m_map_index
     - in
     - 17
     - Request index of m_map_addr in the same cycle (bank and row, or register word)
   * - m_data_req_addr
     - out
     - 32
     - Word address (bits [1:0] zero), from a register loaded at the end of decode
   * - m_data_req_dest, m_data_req_index
     - out
     - 2, 17
     - m_map_dest and m_map_index, registered with the request at the end of decode
   * - m_data_req_op, be, wdata
     - out
     - 4, 4, 32
     - As in the word request
   * - m_data_req_tag
     - out
     - 1
     - Response slot used by this request
   * - m_data_rsp_valid
     - in
     - 2
     - One lane per slot; both lanes may be valid in one cycle
   * - m_data_rsp_data
     - in
     - 64
     - Response data, 32 bits per lane
   * - m_data_rsp_err
     - in
     - 2
     - Response error per lane
   * - irq_software, irq_timer, irq_external, irq_dma
     - in
     - 1 each
     - Interrupt levels (msip, mtip, meip and the DMA local interrupt, mip bit 17)
   * - event_pulse
     - in
     - 1
     - One-cycle set of the hart's event bit, already registered at the tile boundary
   * - mtime
     - in
     - 64
     - Timer value for the time and timeh CSRs
   * - perf_event
     - out
     - 8
     - One pulse per event and cycle (``TRI_PERF_*``; the fetch-miss bit is driven by the tile cache)
   * - buserr_valid, buserr_addr
     - out
     - 1, 32
     - A data response came back with err set, and the word address of that request

Timing of the data port: the core adds the address of a load, store or AMO in decode (cycle
t-1) and drives it on m_map_addr. The tile's mapper for this core returns m_map_dest and
m_map_index in the same cycle, and the core registers them with the request when the
instruction leaves decode. The misalignment, window and PMP checks also finish in t-1. In
execute (cycle t) every request field, the destination and the index come from registers, and
the crossbar only arbitrates and steers, so the RAM is set up at the end of t. A local read
answers in t+1 (the lane is valid during t+1 and the core captures it at the end of t+1). A
remote read answers in t+4 at the earliest. A request is accepted whenever ready is high, so
the core issues without waiting on arbitration.

The mapper reads the region registers of the cycle in which the instruction leaves decode. A
request that is flushed after it was mapped (mispredict or trap) is dropped with its
registered destination and never reaches the crossbar. A pending interrupt keeps the request
of the instruction in execute from being presented and takes the interrupt on that
instruction, which drops the mapping the same way. Once a request has been presented, the
instruction is not interrupted until the request is accepted, so no request reaches the
crossbar twice. A base register written by the
instruction just ahead in execute costs one interlock cycle, because the adder takes only
flop-based sources. A load's value used as the next access's address therefore gives an
address-use latency of 3 cycles in the own tile and 6 in another tile.

The vector dispatch and completion ports (``m_vec_*``) are listed in ``core.rst``. The tile
connects the dispatch, result, saturation and idle ports to tri_vec and the clean, done,
range, probe, bus error and PMP ports to tri_vlsu, and sets ``ENABLE_VLSU`` to
``ENABLE_VECTOR``. Without vector units the inputs are tied low and vector loads and stores trap
as illegal.

tri_vec
-------

The vector unit of one hart (``doc/vec.rst``). Its constants are in
``rtl/include/tri_vec_defs.vh``. It has no parameters. The core dispatches from writeback, so
every instruction tri_vec receives is architecturally committed and nothing is flushed.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - s_vec_req_valid
     - in
     - 1
     - A vector instruction leaves the core's writeback. Never refused, because the core
       dispatches only while it holds a credit
   * - s_vec_req_instr
     - in
     - 32
     - Encoding
   * - s_vec_req_rs1, s_vec_req_rs2
     - in
     - 32 each
     - x[rs1] and x[rs2] as the core read them
   * - s_vec_req_vtype, s_vec_req_vl, s_vec_req_vstart
     - in
     - 32 each
     - Vector state at dispatch
   * - s_vec_req_vxrm
     - in
     - 2
     - Rounding mode at dispatch
   * - s_vec_req_checked
     - in
     - 1
     - A vector load or store passed the core's fast check (``core.rst``)
   * - s_vec_credit
     - out
     - 1
     - One pulse per queue entry freed, the cycle after its instruction issues to its unit.
       The core holds ``TRI_VEC_QUEUE_DEPTH`` (4) credits after reset and spends one per
       dispatched instruction
   * - s_vec_rsp_valid, s_vec_rsp_data
     - out
     - 1, 32
     - Scalar result of vmv.x.s, vcpop.m and vfirst.m, in dispatch order
   * - s_vec_sat
     - out
     - 1
     - Pulse for each instruction step that saturated. The core ORs it into vxsat
   * - s_vec_idle
     - out
     - 1
     - Registered. The queue is empty, no instruction is in flight, and no scalar result or
       saturation pulse is still to be sent
   * - m_vlsu_req_valid
     - out
     - 1
     - A vector load or store (LOAD-FP or STORE-FP with a vector width) is handed to tri_vlsu
       in the cycle it enters the queue. tri_vlsu always has room, because the core keeps at
       most four pending, and numbers them modulo four (slots) in this order
   * - m_vlsu_req_instr, m_vlsu_req_rs1, m_vlsu_req_rs2, m_vlsu_req_vtype
     - out
     - 32 each
     - As dispatched by the core
   * - m_vlsu_req_vl, m_vlsu_req_vstart
     - out
     - 8, 8
     - vl and vstart, at most 128
   * - m_vlsu_req_checked
     - out
     - 1
     - The core's fast-check result for the instruction, for tri_vlsu's ``s_req_checked``
   * - m_vlsu_issue
     - out
     - 1
     - The oldest handed-over instruction not yet issued leaves the head of the queue with a
       tag. Until then tri_vlsu may only read its mask and index registers
   * - s_vlsu_rd_slot, s_vlsu_wr_slot, s_vlsu_done_slot
     - in
     - 2 each
     - Slot of the instruction that reads, writes or is done
   * - s_vlsu_rd_valid / grant
     - in / out
     - 1
     - tri_vlsu reads a register (store data, index or v0). Granted when no older instruction
       still has to write it, counting the queue entries ahead of a slot that has not issued
   * - s_vlsu_rd_reg, s_vlsu_rd_last
     - in
     - 5, 1
     - Register, and whether this is the instruction's last read of it (releases younger
       writers of that register)
   * - s_vlsu_rd_data
     - out
     - 128
     - Register contents in the cycle of the grant
   * - s_vlsu_wr_valid / grant
     - in / out
     - 1
     - tri_vlsu writes load data. Granted when no older instruction still has to read or
       write the register. The write lands at the end of the grant cycle
   * - s_vlsu_wr_reg, s_vlsu_wr_data, s_vlsu_wr_be
     - in
     - 5, 128, 16
     - Register, data and byte enables. Bytes of tail, masked-off and not yet loaded elements
       are not enabled
   * - s_vlsu_wr_last
     - in
     - 1
     - Last write of this register by the instruction. Younger readers chain from the next
       cycle
   * - s_vlsu_done
     - in
     - 1
     - The instruction of ``s_vlsu_done_slot`` has finished, every write granted, faulting or
       not. Registers it did not mark last are released now

The ``s_vlsu_*`` and ``m_vlsu_*`` ports connect to the hart's tri_vlsu in the tile.

Inside tri_vec, ``tri_vec_issue`` holds the queue, issue, the tags, the scoreboard and the core
responses, and tri_vec only connects it to the register file and the three sequencers. Its core
and load-store ports are the tri_vec ports of the same names, apart from the fields of
``m_vlsu_req_*``, which tri_vec passes on from the core's request, ``s_vec_req_rs2`` and
``s_vec_req_checked``, which only those fields use, and the data ports, which belong to the
register file. The multiply-divide ports follow the ALU ports with ``md_`` for ``alu_``, without
``alu_sb_rd_a`` and ``alu_sb_wr_reg``, and with ``md_rd_d_reg`` for the destination it reads and
writes.

.. list-table:: Ports of tri_vec_issue toward the units
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - cand_instr, cand_sew, cand_vlmul, cand_vl, cand_vstart, cand_vxrm
     - out
     - 32, 2, 3, 8, 8, 2
     - The head entry of the queue, offered to every unit
   * - dec_alu_op, dec_form, dec_use_vs2, dec_use_vs1, dec_ext_signed, dec_mask_en,
       dec_v0_data, dec_fxp, dec_md_div, dec_md_wide, dec_md_vd_read, dec_vl, dec_scalar
     - out
     - ``TRI_VALU_OP_W``, ``TRI_VFORM_W``, 1 each, 8, 32
     - Controls of the head entry from ``tri_vec_decode``
   * - m_alu_valid / ready
     - out / in
     - 1
     - Issue of the head entry to the ALU sequencer
   * - m_alu_entry
     - out
     - 2
     - Number of the instruction issued, modulo four
   * - alu_sb_entry, alu_sb_rd_a, alu_sb_rd_b, alu_sb_rd_v0, alu_sb_wr_reg
     - in
     - 2, 1, 1, 1, 5
     - The ALU's next step: its instruction's number, the sources it reads and the register
       it writes
   * - alu_rd_a_reg, alu_rd_b_reg
     - in
     - 5, 5
     - Source registers of that step, also the register file read addresses
   * - alu_sb_ok
     - out
     - 1
     - The step may read and write its registers in this cycle
   * - alu_rel_rd_a, alu_rel_rd_b
     - in
     - 1
     - The step is the last read of its source register
   * - alu_rel_wr, alu_rel_wr_entry, alu_rel_wr_reg
     - in
     - 1, 2, 5
     - Last write of a register by the instruction of that number
   * - alu_done, alu_done_entry
     - in
     - 1, 2
     - The instruction of that number is done and its tag is released
   * - alu_sat, alu_busy
     - in
     - 1
     - Saturation and activity for ``s_vec_sat`` and ``s_vec_idle``
   * - m_perm_valid / ready
     - out / in
     - 1
     - Issue of the head entry to the permutation unit
   * - perm_rd_valid / grant, perm_rd_reg, perm_rd_last
     - in / out, in, in
     - 1, 5, 1
     - Register read of the permutation unit, granted once no older instruction has to write
       the register
   * - perm_wr_valid / grant, perm_wr_reg
     - in / out, in
     - 1, 5
     - Register write of the permutation unit, granted once no older instruction has to read
       or write the register
   * - perm_scalar_valid, perm_scalar_data, perm_done
     - in
     - 1, 32, 1
     - Scalar result for ``s_vec_rsp_*``, and the end of the instruction
   * - trace_wr_seq, trace_done_valid, trace_done_seq
     - out
     - 4 x 8, 9, 9 x 8
     - Trace wires of ``vec.rst``

tri_vlsu
--------

The vector load-store unit of one hart (``vlsu.rst``). Parameters:
``WINDOW_BASE``, ``ENABLE_PMP``. Its instruction and register ports mirror the ``m_vlsu_*``
and ``s_vlsu_*`` ports of tri_vec. Its check, done, range and probe ports connect to the
core's ``m_vec_*`` ports of the same names (``core.rst``), and its memory port is the hart's
bulk port into the tile crossbar. The unit maps its own element addresses with a
``tri_xbar_core_map`` fed by ``region_cfg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - hart_id
     - in
     - 4
     - Hart number, a constant from the tile. It gives the request source and the tile
       whose banks are local
   * - s_req_valid / ready
     - in / out
     - 1
     - Instruction handed over by tri_vec as it enters tri_vec's queue, in dispatch order.
       ready is decoded from a register, high while fewer than four instructions are
       accepted and not done, and valid must not be raised while it is low. Nothing may be
       offered after an instruction with ``s_req_checked`` 0 until its check report
   * - s_issue
     - in
     - 1
     - tri_vec issues the oldest accepted instruction not yet issued, at the earliest in the
       cycle after it was accepted. An instruction starts only once issued, and before that
       the unit only reads its mask and index registers (for its element check and the probe)
   * - s_req_instr, s_req_rs1, s_req_rs2, s_req_vtype
     - in
     - 32 each
     - Encoding, base address, stride and vtype
   * - s_req_vl, s_req_vstart
     - in
     - 8, 8
     - vl and vstart
   * - s_req_checked
     - in
     - 1
     - The access passed the core's fast check: no element of it stops, and its clean check
       report is not awaited. 0 for indexed accesses, fault-only-first loads and accesses that failed
       the fast check
   * - m_rd_slot
     - out
     - 2
     - Slot of the instruction whose register is read (the n-th instruction since reset has
       slot n mod 4)
   * - m_rd_valid / s_rd_grant
     - out / in
     - 1
     - Register read for store data, indices and v0. The register and slot may change while
       valid is high and not granted
   * - m_rd_reg, m_rd_last
     - out
     - 5, 1
     - Register, last read of it by this instruction (never for a read of the checks)
   * - s_rd_data
     - in
     - 128
     - Valid in the cycle of the grant
   * - m_wr_valid / s_wr_grant
     - out / in
     - 1
     - Register write of load data, in element order
   * - m_wr_reg, m_wr_data, m_wr_be, m_wr_last
     - out
     - 5, 128, 16, 1
     - Register, data, byte enables, last write of the register by this instruction
   * - m_wr_slot
     - out
     - 2
     - Slot of the instruction that writes
   * - m_done, m_done_slot
     - out
     - 1, 2
     - To tri_vec: the oldest instruction in flight finished, and its slot. Up to four
       instructions are in flight. On a fault at element i the elements before i are written
       first
   * - m_check_valid
     - out
     - 1
     - To the core: check report of the oldest instruction not yet reported, once its checks
       are done or have found its first faulting element. Sent for checked accesses too,
       which the core does not wait for
   * - m_check_fault, m_check_trim, m_check_misaligned
     - out
     - 1 each
     - The instruction traps at element ``m_check_vstart``, or (trim) a fault-only-first load
       stops there and vl becomes ``m_check_vstart`` without a trap. misaligned selects
       address-misaligned over access fault. Neither: it will not fault
   * - m_check_vstart, m_check_tval
     - out
     - 32, 32
     - Element index and byte address of the first faulting element
   * - m_done_valid
     - out
     - 1
     - To the core: an instruction finished, oldest first. Every request it issued has been
       answered
   * - m_range_valid, m_range_store, m_range_indexed, m_range_first, m_range_last
     - out
     - 1, 1, 1, 32, 32
     - To the core: byte range of the oldest instruction whose range was not yet reported,
       with its kind. An indexed access reports the whole address space once the unit holds
       its own copy of the element addresses, possibly before it starts, and the probe answers
       for it from then on. Other forms report after their setup
   * - s_probe_valid, s_probe_word, s_probe_store
     - in
     - 1, 30, 1
     - From the core: a younger scalar access (word address, store or AMO) asks whether it
       overlaps an access in flight. Asked while it waits only on indexed accesses whose range
       was reported. Held until answered
   * - m_probe_done, m_probe_hit
     - out
     - 1, 1
     - Answer, one cycle. hit means an element of an accepted instruction that is not yet
       performed touches the word (for a scalar load, an element of a store)
   * - pmp_cfg, pmp_addr, pmp_machine
     - in
     - 64, 256, 1
     - The hart's PMP registers and whether its data accesses run at M privilege (MPRV
       included)
   * - region_cfg
     - in
     - 4 x ``TRI_REGION_W``
     - 2D region registers for the unit's mapper
   * - debug_mode
     - in
     - 1
     - The hart runs a command program. Requests then carry the debug marker, tag bit
       ``TRI_TAG_DEBUG_BIT``
   * - m_mem_req_valid / ready
     - out / in
     - 1
     - Word request to the tile crossbar, bulk class, source ``TRI_SRC_VLSU_BASE`` + hart
   * - m_mem_req_dest, m_mem_req
     - out
     - ``TRI_DEST_W``, ``TRI_REQ_W``
     - Destination and the mapped word request with a 4-bit tag (``TRI_VLSU_TAG_W``), at
       most 16 in flight, all from registers
   * - s_mem_rsp_valid, s_mem_rsp
     - in
     - ``TRI_VLSU_RSP_LANES``, ``TRI_VLSU_RSP_LANES`` x ``TRI_RSP_W``
     - Responses in any order and several in one cycle (the unit's slice of the crossbar's
       ``s_vlsu_rsp_valid`` and the shared ``s_vlsu_rsp``), never refused
   * - buserr_valid, buserr_addr
     - out
     - 1, 32
     - A response came back with err set, and the byte address of that word. The core
       raises its bus-error local interrupt for it

tri_icache
----------

Parameters: ``WINDOW_BASE``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - s_fetch_req_valid / ready
     - in / out
     - 4
     - One fetch port per core of the tile
   * - s_fetch_req_addr
     - in
     - 4 x 32
     - Line addresses
   * - s_fetch_rsp_valid, s_fetch_rsp_data, s_fetch_rsp_err
     - out
     - 4, 4 x 256, 4
     - Line responses
   * - fence_i
     - in
     - 4
     - FENCE.I pulses from the cores
   * - fetch_miss
     - out
     - 4
     - One pulse per port for each fetch that missed
   * - m_refill_req_valid / ready
     - out / in
     - 1
     - Line refill request to the AXI master
   * - m_refill_req_addr
     - out
     - 32
     - Line address
   * - m_refill_rsp_valid, m_refill_rsp_data, m_refill_rsp_last, m_refill_rsp_err
     - in
     - 1, 128, 1, 1
     - Refill beats, in request order, never refused. Beat 0 carries bytes 0 to 15

tri_bank
--------

Parameters: ``ENABLE_SECDED``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - s_req_valid / ready
     - in / out
     - 1
     - Request. ready depends only on registered bank state
   * - s_req
     - in
     - ``TRI_REQ_W``
     - Word request (row in the index field)
   * - m_rsp_valid, m_rsp
     - out
     - 1, ``TRI_RSP_W``
     - Response, never refused, at most one per cycle
   * - ecc_inject_arm
     - in
     - 1
     - Flip ecc_inject_mask into the next word this bank writes to its RAM
   * - ecc_inject_mask
     - in
     - 39
     - Bits to flip, data in [31:0], check bits in [38:32]
   * - ecc_inject_done
     - out
     - 1
     - Registered, high in the cycle after the RAM write that takes the armed mask
   * - ecc_corrected, ecc_uncorrectable
     - out
     - 1, 1
     - Registered pulse two cycles after the access is accepted, for each access that took its
       data from the RAM and found a single-bit or a double-bit error
   * - ecc_row
     - out
     - 12
     - Row of the error reported in the same cycle

tri_tilexbar
------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - TILES
     - 4 (``TRI_NUM_TILES``)
     - Tiles of the cluster, 2, 3 or 4. Below 4 the crossbar has fewer remote harts, links and
       network lanes. Other values stop elaboration
   * - TILE_ID
     - 0
     - Number of this tile, below TILES
   * - AGE_LIMIT
     - 40
     - Bulk starvation limit of the bank arbiters

The widths below are those of the default size. The network lane ports (``s_net_req*``,
``s_net_rsp*``) carry TILES x 4 lanes, ``m_net_credit`` has TILES bits, and the vector
response ports carry 8 + TILES x 4 lanes. The tile and the cluster always use the default.

The crossbar has the core ports of the tile (``s_core_req_*``, ``s_core_rsp_*``, the core
ports above with a 4 x prefix, including ``s_core_req_dest`` and ``s_core_req_index``), the
bank ports (``m_bank_req_valid``, ``m_bank_req_ready``, ``m_bank_req``, ``m_bank_rsp_valid``,
``m_bank_rsp``, 8 each), the vector load-store ports below and the network ports of the tile.
It does not map core requests. The tile places one ``tri_xbar_core_map`` per core (the
window check, ``tri_addr_map`` and the destination decode) on the core's ``m_map_addr``, fed
by ``region_cfg`` (4 x ``TRI_REGION_W``). ``s_core_req_debug`` (4 bits, from the cores'
``dbg_running``) sets the debug marker, tag bit ``TRI_TAG_DEBUG_BIT``, in the tag of each core's
scalar requests, local and remote.

.. list-table:: Vector load-store ports (bulk class)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - s_vlsu_req_valid / ready
     - in / out
     - 4
     - Word request of the local vector unit of core c on bit c. ready depends only on
       registered crossbar state
   * - s_vlsu_req_dest
     - in
     - 4 x 2
     - ``TRI_DEST_*`` from the unit's own mapper, registered in the unit
   * - s_vlsu_req
     - in
     - 4 x ``TRI_REQ_W``
     - Word request, already mapped, with src 16 + hart and cls bulk
   * - s_vlsu_rsp_valid
     - out
     - 4 x 24
     - Response for vector unit c from local bank b (bit c*24+b) or from network response
       lane i, numbered as ``s_net_rsp`` (bit c*24+8+i)
   * - s_vlsu_rsp
     - out
     - 24 x ``TRI_RSP_W``
     - The eight local bank responses and the sixteen network response lanes, shared by the
       four units

Requests from one vector unit to one bank are never reordered. A vector request for another
tile leaves on ``m_net_req`` lane 4 + c. The tile connects port c to the tri_vlsu of core c
and ties the ports off in the build without vector units.

tri_tile and tri_net
--------------------

A tile's ports toward the network. tri_net has the same ports for every tile, with a TILES x
prefix in its widths and the ``s_`` and ``m_`` roles mirrored.

.. list-table:: tri_net parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - TILES
     - 4 (``TRI_NUM_TILES``)
     - Tiles connected, 2, 3 or 4. The network has TILES x (TILES - 1) request links and as
       many response links. Other values stop elaboration
   * - AGE_LIMIT
     - 40
     - Bulk starvation limit of the links

.. list-table::
   :header-rows: 1

   * - Tile port
     - Dir
     - Width
     - Meaning
   * - m_net_req_valid / ready
     - out / in
     - 8
     - Requests for another tile: 0 to 3 from the cores (scalar, ready is high outside reset),
       4 to 7 from the vector units (bulk, ready when a lane and a credit are free)
   * - m_net_req_dst
     - out
     - 8 x 2
     - Destination tile
   * - m_net_req
     - out
     - 8 x ``TRI_REQ_W``
     - Word request, already mapped
   * - s_net_req_valid, s_net_req
     - in
     - 16, 16 x ``TRI_REQ_W``
     - Requests arriving from tile s on lane l at index s*4+l, after the ingress register
   * - m_net_credit
     - out
     - 4
     - One pulse per freed bulk ingress entry, per source tile
   * - m_net_rsp_valid, m_net_rsp
     - out
     - 8, 8 x ``TRI_RSP_W``
     - Bank responses for a requester outside the tile (another tile or the system node), one per bank
   * - s_net_rsp_valid, s_net_rsp
     - in
     - 16, 16 x ``TRI_RSP_W``
     - Responses arriving from tile s on lane l at index s*4+l
   * - m_reg_req_valid / ready, m_reg_req
     - out / in
     - 1, ``TRI_REQ_W``
     - Register link toward the system node
   * - s_reg_rsp_valid, s_reg_rsp
     - in
     - 1, ``TRI_RSP_W``
     - Register responses
   * - s_quad_req_valid, s_quad_req
     - in
     - 4, 4 x ``TRI_REQ_W``
     - System node lanes, lane i for a bank whose index bits [1:0] are i
   * - m_quad_credit
     - out
     - 8
     - One pulse per freed system-node lane entry, per local bank

tri_net ports toward the system node:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - s_sys_req_valid, s_sys_req
     - in
     - 16, 16 x ``TRI_REQ_W``
     - Quad lanes, tile t lane l at index t*4+l
   * - m_sys_credit
     - out
     - 32
     - Lane entry freed, per global bank
   * - m_sys_rsp_valid, m_sys_rsp
     - out
     - 32, 32 x ``TRI_RSP_W``
     - Responses to system node requests, per global bank
   * - m_sysreg_req_valid / ready, m_sysreg_req
     - out / in
     - 4, 4 x ``TRI_REQ_W``
     - Register link of each tile
   * - s_sysreg_rsp_valid, s_sysreg_rsp
     - in
     - 4, 4 x ``TRI_RSP_W``
     - Register responses, per tile

These widths are those of the default size. With fewer tiles tri_net has TILES x 4 quad lanes,
TILES x 8 bank lanes and TILES register links. The cluster always uses the default.

The system node holds ``TRI_QUAD_LANE_DEPTH`` credits per bank at reset.

tri_tile
--------

Parameters: ``TILE_ID``, ``WINDOW_BASE``, ``ENABLE_VECTOR``, ``ENABLE_SECDED``, ``ENABLE_PMP``,
``AGE_LIMIT``. Besides the network ports above:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - boot_addr, fetch_enable
     - in
     - 4 x 32, 4
     - Per core of the tile
   * - irq_software, irq_timer, irq_external, irq_dma
     - in
     - 4 each
     - Interrupt levels per core
   * - event_pulse
     - in
     - 4
     - Event set pulses from tri_sync; the tile registers them once
   * - mtime
     - in
     - 64
     - Timer value
   * - region_cfg
     - in
     - 4 x ``TRI_REGION_W``
     - 2D regions, from tri_ctrl flops
   * - perf_event
     - out
     - 4 x 8
     - Per core
   * - buserr_valid, buserr_addr
     - out
     - 4, 4 x 32
     - Per core
   * - ecc_inject_arm, ecc_inject_mask, ecc_inject_done
     - in, in, out
     - 8, 39, 8
     - Per local bank
   * - ecc_corrected, ecc_uncorrectable, ecc_row
     - out
     - 8, 8, 8 x 12
     - Per local bank
   * - m_refill_*
     - 
     - 
     - The tile cache's refill port

tri_sysnode
-----------

Parameters: ``WINDOW_BASE``, ``ENABLE_VECTOR``, ``ENABLE_SECDED``, ``ENABLE_PMP``,
``S_AXI_ID_W``. It carries the cluster's AXI ports and host interrupt lines, the network ports
toward the system node above (mirrored), four ``s_refill_*`` ports, and per hart
``boot_addr``, ``fetch_enable``, ``irq_software``, ``irq_timer``, ``irq_dma``, ``event_pulse``,
``perf_event``, ``buserr_valid`` and ``buserr_addr``, plus ``mtime``, ``region_cfg``
(from flops) and the per-bank ECC signals (32 of each, with one shared ``ecc_inject_mask``).

Between the cluster ports and tri_sysnode sits ``tri_port_gate``. It has no clock or reset of its
own, only ``port_rst_n`` from ``tri_rst_sync``, and it passes every AXI READY and VALID and both
host interrupt outputs through an AND with it, toward the pins and toward tri_sysnode alike
(``node_`` prefix on the tri_sysnode side). Payload signals bypass it. Every other block,
tri_sysnode included, takes ``rst_n_sync``.

External debug
--------------

The debug module tri_dbg sits in the system node. Each tile has a debug link to it, built like
the event path: one register at the system node (tri_dbg registers its own outputs and inputs)
and one at the tile boundary, in each direction, with no flow control. A signal therefore
takes two cycles each way, and a fetch is answered four cycles after the hart presents it
(tile register, module input register, module output register, tile register). Only the
hart running a command fetches, so the link needs no buffering.

.. list-table:: tri_tile debug link (system node to tile)
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - s_dbg_halt_req
     - 4
     - haltreq level per core
   * - s_dbg_resume_req
     - 4
     - Resume pulse per core
   * - s_dbg_reset_halt
     - 4
     - Halt-on-reset flag per core, a level
   * - s_dbg_stop
     - 1
     - Debug reset: stop every core and drain it
   * - s_dbg_hart_reset
     - 1
     - Debug reset: hold every core, vector unit and load-store unit in reset
   * - s_dbg_cache_inval
     - 1
     - Pulse: invalidate the tile cache as a FENCE.I does
   * - s_dbg_cmd_start, s_dbg_cmd_abort
     - 1, 1
     - Pulses for core s_dbg_cmd_core: start the program area, or abort the running program
   * - s_dbg_cmd_core
     - 2
     - Local core of the command
   * - s_dbg_cmd_data0, s_dbg_cmd_data1
     - 32, 32
     - data0 and data1 with the start
   * - s_dbg_fetch_valid, s_dbg_fetch_core, s_dbg_fetch_err
     - 1, 2, 1
     - Answer to a fetch, for core s_dbg_fetch_core; err for a line outside the program area
   * - s_dbg_fetch_data
     - 256
     - The program line

.. list-table:: tri_tile debug link (tile to system node)
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - m_dbg_halted
     - 4
     - Core is in debug mode (halted, with or without a running program)
   * - m_dbg_running
     - 4
     - Core runs a command program
   * - m_dbg_stopped
     - 4
     - Core has taken s_dbg_stop and has no request outstanding
   * - m_dbg_resume_ack
     - 4
     - Pulse in the cycle the core leaves debug mode
   * - m_dbg_fetch_valid, m_dbg_fetch_core, m_dbg_fetch_addr
     - 1, 2, 27
     - Line fetch of the running core, line address bits [31:5]
   * - m_dbg_done_valid, m_dbg_done_core, m_dbg_done_exception
     - 1, 2, 1
     - Pulse when the core's program has ended (ebreak, exception, error response, abort or
       stop) and every request it issued has been answered
   * - m_dbg_done_data0, m_dbg_done_data1
     - 32, 32
     - ddata0 and ddata1 at the end

tri_sysnode carries the same signals for the whole cluster: per hart ``halt_req``,
``resume_req``, ``reset_halt``, ``halted``, ``running``, ``stopped`` and ``resume_ack`` (16
each); one ``stop``, ``hart_reset`` and ``cache_inval`` for every tile; ``cmd_start``,
``cmd_abort`` and ``fetch_valid`` per tile (4 each) with one shared ``cmd_core``,
``cmd_data0``, ``cmd_data1``, ``fetch_core``, ``fetch_err`` and ``fetch_data``; and per tile
``fetch_valid``, ``fetch_core``, ``fetch_addr``, ``done_valid``, ``done_core``,
``done_exception``, ``done_data0`` and ``done_data1`` toward the module (``m_dbg_*`` outputs
and ``s_dbg_*`` inputs of tri_sysnode, named as in tri_dbg below).

tri_core debug ports
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - dbg_halt_req, dbg_resume_req, dbg_reset_halt, dbg_stop
     - in
     - 1 each
     - As the tile's link signals for this core
   * - dbg_cmd_start, dbg_cmd_abort
     - in
     - 1, 1
     - Pulses for this core
   * - dbg_cmd_data0, dbg_cmd_data1
     - in
     - 32, 32
     - Loaded into ddata0 and ddata1 on dbg_cmd_start
   * - dbg_halted, dbg_running, dbg_stopped, dbg_resume_ack
     - out
     - 1 each
     - As the tile's link signals
   * - dbg_done_valid, dbg_done_exception, dbg_done_data0, dbg_done_data1
     - out
     - 1, 1, 32, 32
     - Program end
   * - dbg_fetch_valid, dbg_fetch_addr
     - out
     - 1, 27
     - Debug-mode line fetch. m_fetch_req_valid stays low in debug mode
   * - dbg_fetch_rsp_valid, dbg_fetch_rsp_err, dbg_fetch_rsp_data
     - in
     - 1, 1, 256
     - The answer, four cycles after dbg_fetch_valid

The tile drives a core's ``rst_n`` low while rst_n is low or its registered s_dbg_hart_reset
is high, and does the same for the core's tri_vec and tri_vlsu.

tri_core_trig
~~~~~~~~~~~~~

The four triggers of one hart. The compare runs in decode; the core registers the result with
the instruction and acts on it in execute.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - check_addr, check_hit
     - in, out
     - 12, 1
     - Decode: the CSR number is one of the trigger CSRs (0x7A0 to 0x7A5)
   * - access_valid, access_addr, access_op, access_write, access_wdata, access_rdata
     - in, in, in, in, in, out
     - 1, 12, 2, 1, 32, 32
     - Execute: CSR access as in tri_core_csr (op 1 write, 2 set, 3 clear); rdata is the old
       value of the addressed CSR and is valid whenever access_addr names one
   * - debug_mode, machine
     - in
     - 1 each
     - Hart in debug mode; current mode is M (data matches use it too, whatever MPRV)
   * - trap_to_machine, mret
     - in
     - 1, 1
     - A trap into M mode is taken (not a debug entry); an mret retires
   * - exec_addr, data_addr, data_load, data_store
     - in
     - 32, 32, 1, 1
     - Decode: the instruction's PC, its data address, and whether it reads or writes memory
       (an AMO both, LR load, SC store). Both flags are 0 for non-memory and vector
       instructions
   * - match_valid, match_action, match_exec, match_hit
     - out
     - 1, 1, 1, 4
     - A chain fires; its action (0 breakpoint, 1 debug mode); the firing match is an execute
       match (mtval is the PC) rather than a data match (mtval is the data address); the
       triggers whose hit0 to set
   * - hit_valid, hit_set
     - in
     - 1, 4
     - Execute: the registered match was acted on, set hit0 of these triggers

tri_dbg
~~~~~~~

Parameters: ``WINDOW_BASE``. Besides the link ports (``m_dbg_*`` toward the tiles, ``s_dbg_*``
from them, widths as for tri_sysnode above), tri_dbg has a register port like tri_sync's
(``s_reg_valid``, ``s_reg_write``, ``s_reg_be``, ``s_reg_wdata``, ``s_reg_addr`` with the
word offset inside the 4 KiB block, and ``s_reg_rdata``, valid in the access cycle), which
the register port drives only for host accesses, and the system bus port below.

.. list-table:: System bus port (tri_dbg to tri_axi)
   :header-rows: 1

   * - Port
     - Dir (tri_dbg)
     - Width
     - Meaning
   * - m_sba_ar_valid, m_sba_ar_ready, m_sba_ar_addr, m_sba_ar_size
     - out, in, out, out
     - 1, 1, 32, 3
     - Single-beat read
   * - s_sba_r_valid, s_sba_r_data, s_sba_r_resp
     - in
     - 1, 128, 2
     - Its beat, never stalled
   * - m_sba_aw_valid, m_sba_aw_ready, m_sba_aw_addr, m_sba_aw_size, m_sba_w_data,
       m_sba_w_strb
     - out, in, out, out, out, out
     - 1, 1, 32, 3, 128, 16
     - Single-beat write, address and data together
   * - s_sba_b_valid, s_sba_b_resp
     - in
     - 1, 2
     - Its response, never stalled

tri_axi passes the port to tri_axi_master, which sends it with ID 8 (``TRI_AXI_ID_SBA``) on AR
and AW and returns ID 8 on R and B to it.

tri_dma
-------

Parameters: ``WINDOW_BASE``. The register port follows the register access cycle of the
system node: the read data is selected in the access cycle and a write is performed at its
end.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - s_reg_valid, s_reg_write, s_reg_be, s_reg_wdata
     - in
     - 1, 1, 4, 32
     - Register access to the DMA block in the access cycle
   * - s_reg_addr
     - in
     - 10
     - Word offset inside the block (offset bits [11:2])
   * - s_reg_rdata
     - out
     - 32
     - Read data of the access
   * - region_cfg
     - in
     - 4 x ``TRI_REGION_W``
     - 2D regions, from tri_ctrl flops
   * - m_ar_valid / ready
     - out / in
     - 2
     - Read burst request per channel to the AXI master
   * - m_ar_addr, m_ar_len
     - out
     - 2 x 32, 2 x 8
     - ARADDR (16-byte aligned) and ARLEN per channel
   * - s_r_valid
     - in
     - 2
     - R beat for channel c (RID 4 + 2c), registered once in the master, never refused
   * - s_r_data, s_r_err, s_r_decerr, s_r_last
     - in
     - 128, 1, 1, 1
     - Beat data, RRESP[1], RRESP[0] and RLAST
   * - m_aw_valid / ready
     - out / in
     - 1
     - Write burst request to the AXI master
   * - m_aw_channel, m_aw_addr, m_aw_len
     - out
     - 1, 32, 8
     - Channel (AWID 5 + 2c), AWADDR (16-byte aligned), AWLEN
   * - m_w_valid / ready
     - out / in
     - 1
     - Write beat
   * - m_w_data, m_w_strb, m_w_last
     - out
     - 128, 16, 1
     - WDATA, WSTRB, WLAST
   * - s_b_valid
     - in
     - 2
     - B response for channel c (BID 5 + 2c), never refused
   * - s_b_err, s_b_decerr
     - in
     - 1, 1
     - BRESP[1], BRESP[0]
   * - m_quad_valid / ready
     - out / in
     - 1
     - Quad request toward the lanes, ready is the lane grant of the system node
   * - m_quad_tile
     - out
     - 2
     - Tile of the quad, whose four lanes carry it
   * - m_quad_lane_valid
     - out
     - 4
     - Lane l carries a word request
   * - m_quad_req
     - out
     - 4 x ``TRI_REQ_W``
     - Word request of lane l, bank and row already mapped, bulk class, source 33 + c
   * - s_sys_rsp_valid, s_sys_rsp
     - in
     - 32, 32 x ``TRI_RSP_W``
     - Bank responses; the unit takes those with source 33 or 34
   * - irq_host_dma
     - out
     - 2
     - Channel interrupt lines, from flops
   * - irq_dma
     - out
     - 1
     - OR of both lines, from a flop, fanned out to every hart's mip bit 17

tri_axi has the same AR, R, AW, W and B signals as ``s_dma_*`` ports (``s_dma_ar_valid``,
``s_dma_r_data``, ``s_dma_aw_channel`` and so on) and maps them onto the master's IDs. Every
output is low in the cycles ``rst_n`` is low, the interrupt lines included.

AR, AW and W keep the AXI rules at these ports. Only one channel presents AR at a time, and a
presented AR, AW or W stays unchanged until its ready, also through an error or abort. The quad
request is not an AXI channel: it may change while not granted, because tri_dma arbitrates its
two channels in every cycle, and the system node decides on it afresh in every cycle. The system node takes a quad when each
DMA lane register that a valid lane needs is empty or sends its word in that cycle. Each word
then leaves on its own when its bank has a lane credit and the host does not issue on its lane,
and the host and the DMA share the credit counters of ``tri_sysnode_host``.

tri_dma connects its two ``tri_dma_chan`` channels to ``tri_dma_ctrl``, which holds the
registers and interrupt flops and arbitrates the channels onto the AXI and quad ports. The
other ports of tri_dma_ctrl are the tri_dma ports of the same names, apart from ``m_ar_addr``
and ``m_ar_len``, which the channels drive directly, and the ports it does not use
(``region_cfg``, ``s_r_data``, the error inputs and the bank responses), which go to the
channels only. Channel c uses bit c, or bits c x W to c x W + W - 1, of each port below.

.. list-table:: Ports of tri_dma_ctrl toward the channels
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ch_start, ch_abort
     - out
     - 2, 2
     - A write of START or ABORT to the channel's CTRL register, in the access cycle
   * - ch_desc_ptr
     - out
     - 2 x 14
     - DESC_PTR bits [18:5] of each channel
   * - ch_busy, ch_aborting, ch_code, ch_cur_desc
     - in
     - 2, 2, 2 x 8, 2 x 14
     - Channel state read through STATUS and CUR_DESC
   * - ch_done, ch_error
     - in
     - 2, 2
     - One-cycle pulses that set IRQ_STATUS bits 0 and 1
   * - ch_draining
     - in
     - 2
     - The channel's W beats at the head of the write order are sent with zero strobes
   * - s_ch_ar_valid / ready
     - in / out
     - 2
     - Read burst request of each channel. Its address and length go straight to
       ``m_ar_addr`` and ``m_ar_len``
   * - ch_ar_hold, ch_aw_hold
     - out
     - 2, 2
     - The channel's AR or AW is presented and not yet taken
   * - s_ch_aw_valid / ready, s_ch_aw_addr, s_ch_aw_len
     - in / out, in, in
     - 2, 2 x 32, 2 x 8
     - Write burst request of each channel
   * - s_ch_w_valid / ready, s_ch_w_data, s_ch_w_strb
     - in / out, in, in
     - 2, 2 x 128, 2 x 16
     - Write beats, taken from the channel at the head of the write order
   * - s_ch_quad_valid / ready, s_ch_quad_tile, s_ch_quad_lane_valid, s_ch_quad_req
     - in / out, in, in, in
     - 2, 2 x 2, 2 x 4, 2 x 4 x ``TRI_REQ_W``
     - Quad of each channel, granted round-robin when both are valid
