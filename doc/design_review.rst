Design review

The cluster plan was reviewed before design work by reviewers who had only the requirements
and the plan, and a second review later worked more cases through it. Each row below is a
fault that was shown with a concrete case. The plan was fixed as the Fix column says, and the
last column names the make target and the case or run that covers it. A row whose test or run
has not been done says so. Row 51 was added to the second review's table last, so it
follows row 19. The unit testbenches of ``dv/ci_units.txt``, ``test-core``, the ``test-top``
cases of ``TOP_CI`` in ``dv/top.mk`` and ``make formal`` run in ``make ci``. The other
``test-top`` cases, marked (long), run in ``make test-top-long``, and any other target is marked
outside CI where a row names it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A load of a word with a single-bit error forwards a newer store from the write FIFO,
       but its corrected old value is queued as a write and later replaces the store. An AMO
       on a corrected word is undone the same way, and a correction plus an accepted write
       can need five FIFO entries.
     - serious
     - A correction is written back only for a plain read that was not forwarded, and only
       with an entry still free after the cycle's accepted write. Forwarded reads ignore the
       RAM check bits.
     - ``unit-bank``: dut0_forwarded_read_bad_ram_copy, dut0_amoadd_with_pending_correction,
       dut0_correction_three_entries_and_write, dut0_16_harts_lrsc_and_amoadd_injected;
       ``test-top``: amo_add_ecc, amo_lrsc_ecc (long); ``make model`` (outside CI): bank_pipe
   * - 2
     - A vector access whose first and last bytes pass PMP reads a denied hole in between,
       and a strided access that wraps the address space is never faulted.
     - serious
     - The two-cycle fast check passes only without wrap, inside one window region, and
       inside one granting PMP entry with no higher-priority entry overlapping. Everything
       else is checked element by element.
     - ``test-top``: vseg_fault (a U-mode PMP hole inside a segment load, trapped at the
       hole's element and resumed from vstart, and a strided load whose stride wraps out of
       the window); ``test-core``: vlsu_vfast (ranges ending on and straddling PMP entries),
       vlsu_vfast_fault (a wrapping range); ``unit-vlsu``: pmp_hole_ld, pmp_hole_st,
       pmp_hole_segment_st, pmp_hole_segment_field_ld, wrapping_stride_ld,
       wrapping_negative_stride_st, wrapping_half_stride_st
   * - 3
     - A next-line prefetch in flight returns old code after FENCE.I and installs it.
     - serious
     - FENCE.I marks every refill and prefetch in flight as no-install, and a waiting port
       requests the line again.
     - ``unit-icache``: fence_i_prefetch_held_new_request, fence_i_prefetch_held_waiting_port,
       random_fence_i; ``test-top``: fencei
   * - 4
     - An 8x8 access unit in a raster frame is eight one-beat bursts, so 16 bursts in flight
       over a 120-cycle round trip give 13% of read bandwidth.
     - serious
     - The acceptance workload stores one access unit per 128 contiguous bytes and moves
       rows of them with 2D descriptors. The bound for raster rows is stated.
     - The bound is stated in the interface specification (DMA bursts and bandwidth).
       ``test-top``: dma_accept (the acceptance workload, read bandwidth printed against
       90 %), dma_raster (long) (one-beat raster rows, printed against the bound 16 / (120 + 1));
       ``unit-dma``: bandwidth
   * - 5
     - With the row shift clamped for pitches under 128 bytes, rows 1 and 32 of a column map
       to one bank.
     - serious
     - The shift is k - 2 for every pitch from 16 B to 16 KiB.
     - ``unit-addr_map`` (bijection and 32-row column walks for every pitch and start row);
       ``make formal`` (the same properties proved on the combinational mapper)
   * - 6
     - A store behind a vector load to the same bytes reaches the bank first, and an AMO
       behind a faulting vector load runs twice.
     - serious
     - The core counts vector memory instructions from decode and holds an overlapping
       younger scalar access in execute.
     - ``test-core``, ordering build with a behavioural load-store unit: vlsu_vorder (store
       and AMO behind a vector load and store), vlsu_vorder_fault (AMO behind a faulting
       vector store performed once); ``test-top``: vorder_pair (long) (store and amoadd behind a
       vector load, compared with Spike), vamo_fault (long) (AMO after a faulting segment load, 16 x
       8 exactly)
   * - 7
     - A remote load followed by a local load (or li) to the same rd leaves the older value,
       and vector writers overtake older readers of the same group.
     - serious
     - The core stalls on WAW with a pending load. The vector scoreboard orders WAR and WAW
       per element group.
     - ``test-core`` and ``test-top``: waw, compared with Spike; ``test-top``: vorder_pair (long)
       (vse32.v v8 then vmv.v.i v8, vle32.v v8 then vadd.vv v8, compared with Spike)
   * - 8
     - A barrier's event bit cleared through registered paths releases the hart's next WFI
       before the other harts arrive.
     - serious
     - The event bit lives in the core. tri_sync sends set pulses, WFI clears locally, and a
       set in the same cycle as a clear wins. Barriers have a generation count.
     - ``test-core``: wfi_event (pulse before, in the same cycle as, and after the WFI, and an
       old event that must not release the next WFI); ``test-top``: barrier (48 back-to-back
       barriers with a generation check), barrier_wfi, barrier16 (long) (128 passes, and a WFI left
       without a release since the hart's arrival fails the case)
   * - 9
     - A store merges into the FIFO entry of its word in the cycle that entry drains, and
       the RAM keeps the older value, so a released lock stays free for a second owner.
     - serious
     - A draining entry never matches, and the write allocates a new entry.
     - ``unit-bank``: dut0_draining_entry, dut0_lock_release_take (and the dut1 forms);
       ``make model`` (outside CI): bank_pipe
   * - 10
     - A hart's scalar load waits behind its own vector access that is starved at a
       hammered bank, about 320 cycles.
     - serious
     - Scalar accesses are held only by overlapping vector accesses.
     - ``test-top``: vhammer (long) (hart 0 runs vlse32.v into the hammered bank and then lw to
       another bank; the lw stays within 40 cycles of presentation with the assertion on),
       vdma_hammer (long) (the same with both DMA channels on the hammered bank)
   * - 11
     - A drain bubble after a full write FIFO, and an aged bulk request taking a link lane
       a scalar request needed, bring the worst case to 42 cycles.
     - serious
     - A write that finds the FIFO full is written through like a read, and an aged bulk
       request takes only a lane left free by scalar traffic. The budget sums to 40.
     - ``unit-bank``: dut0_write_through_when_full; ``unit-xbar``: one-bank hammers with the
       40-cycle assertion on every core slot; ``test-top``: hammer
   * - 12
     - With the request registered at the end of execute, local load-to-use is 3.
     - serious
     - The address is computed in decode and execute holds mapping, arbitration and RAM
       setup.
     - ``unit-xbar``: prints load-to-use for every hart and bank (2 local, 5 remote);
       ``test-top``: lat_local. The cycle time of this path was met after the request-path
       change, in a synthesis run outside CI (row 21)
   * - 13
     - The AMO read, correct, compute and encode path leaves about 0.4 ns for wiring.
     - minor
     - The write-back may trail the read by one cycle, with the result forwarded.
     - ``unit-bank``: dut0_amo_edges and dut0_fifo_sequences forward the trailing result,
       and dut0_internal_cases_reached fails if no result was forwarded;
       timing of tri_bank in ``make synth BLOCK=tri_bank`` (see ``implementation.rst``), a
       run outside CI with the earlier constraints whose commit was not recorded

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 14
     - A spinning amoswap's trailing write-back lands after a release store that was written
       through a full FIFO, so the lock stays taken for ever.
     - serious
     - A full-word write accepted while a read-modify-write result for its word is pending
       cancels that write-back.
     - ``unit-bank``: dut0_full_fifo_amoswap_then_store; ``make model`` (outside CI): bank_pipe
   * - 15
     - An AMO or SC with release ordering performs before older vector stores of its hart.
     - serious
     - An AMO, LR or SC with rl set waits, as FENCE does, until every older vector access of
       the hart is acknowledged.
     - ``test-core``, ordering build with a behavioural load-store unit: vlsu_vorder
       (amoswap.w.rl, lr.w.rl and sc.w.rl behind a vector store); ``test-top``: vrelease (long)
       (amoswap.w.rl behind a vector store held at a busy bank, and a second hart that takes
       the lock reads the new buffer)
   * - 16
     - An AMO behind a vector access that later faults has already been performed, so it
       runs again after the trap handler returns.
     - serious
     - Younger stores, AMOs, SCs and register accesses wait before issue until every older
       vector access is reported clean.
     - ``test-core``, ordering build with a behavioural load-store unit: vlsu_vorder_fault;
       ``test-top``: vamo_fault (long) (segment load faulting at an element, then amoadd, resumed)
   * - 17
     - An SC that fails locally leaves the reservation, so a later SC of another thread on
       the same hart succeeds (LR A, SC B, SC A).
     - serious
     - Every SC clears the hart's remembered LR address, and the bank clears the hart's
       entry on every SC it sees.
     - ``test-core``: lrsc; ``unit-bank``: dut0_reservation_kept_and_own_sc;
       ``test-top``: resv; ``make model`` (outside CI): bank_msg
   * - 18
     - A correction queued by a load is written after a newer store to the same word,
       accepted in the cycle after the load.
     - serious
     - A correction is dropped when any write, AMO or successful SC to the word was accepted
       since the read, the current cycle included.
     - ``unit-bank``: dut0_correction_vs_newer_write; ``make model`` (outside CI): bank_pipe
   * - 19
     - An indexed vector store treated as covering the whole window holds a younger scalar
       load for over 1,200 cycles at a hammered bank.
     - serious
     - The scalar address is compared with the element addresses of a pending indexed
       store, and the load waits only on a real match.
     - ``test-top``: vorder_pair (long) (vsoxei32.v, vmv.v.i on the index register, lw with and
       without overlap, compared with Spike), vhammer (long) (vsuxei32.v into the hammered bank,
       then an unrelated lw within 40 cycles), vidx_hammer (forms 1, 7, 10 and 11, the last
       with two indexed stores waiting behind a hammered one); ``test-core``: vlsu_vprobe;
       ``unit-vlsu``: probe_0_ld to probe_11_st, probe_count
   * - 51
     - ``vse32.v v8,(a0); lw t0,0(a1)`` with overlapping bytes. The vector store is handed
       over at writeback while the lw is already in execute, so the lw reads old data.
     - serious
     - The core forms the range of a unit-stride, strided or segment access from rs1, rs2,
       vl and vtype as the access leaves decode, and a younger scalar access is checked
       against it before it issues (the indexed form is row 19).
     - ``test-top``: vorder_pair (long) (the store, then lw with a1 inside and outside the stored
       bytes, compared with Spike)

Review of the request-path change
---------------------------------

The first tile synthesis missed the clock because mapping, arbitration and bank setup shared
one execute cycle. The change maps in decode, arbitrates from registers and keeps the SC
lookup off the bank port. Its specification was then worked through case by case, which gave
rows 20 to 29, and a second pass by reviewers with no part in the change worked through the
cases again and added rows 30 to 35.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 20
     - ``lw a0,0(a0)`` twice to an idle own-tile bank. The second load adds and maps its
       address in decode, so it executes at t+3 (t+6 remote). RAM output, SECDED, the return
       path, the add and the mapper do not fit one cycle.
     - minor
     - None in the pipeline. Load-to-use 2 and 5 hold for data uses, the address-use figures
       3 and 6 are specified beside them and listed as a known limitation.
     - ``test-top``: lat_addr (prints and checks 3 and 6), lat_local (2 and 5)
   * - 21
     - The decode path gains the mapper after the address add (region compares, bank XOR).
     - serious
     - The mapper works in parallel with PMP after the add. Carry-save compares are the
       fallback if synthesis shows less than 300 ps of slack.
     - ``make synth BLOCK=tri_tile BLOCK_PARAMS="ENABLE_VECTOR 0"`` (run 3 of
       ``implementation.rst``, Tile, commit not recorded), then ``make paths BLOCK=tri_tile``,
       which reports the decode path as a group: 1006.3 ps of slack at WC, tile without
       vector units. The tile has not been synthesized on its own since. The cluster netlist
       of commit fb0d742, timed whole (``make synth-timing BLOCK=tri_cluster
       TIMING_CORNER=WC TIMING_REG2REG=0``), has 479.8 ps of setup slack at WC on its worst
       path, which is not the decode path. The core synthesis cuts the path at ``m_map_addr`` and
       ``m_map_dest`` with port delays. None of these runs is in CI
   * - 22
     - A mispredict or a trap in execute flushes a load that decode has already mapped.
     - minor
     - The mapping is registered only when the instruction leaves decode, and a flushed
       instruction never sets its request valid, so the registered mapping is dropped with
       it.
     - ``test-core``: wrong_path (error-range loads on mispredicted paths), trap_access,
       random_irq_01 to random_irq_10 (random programs with interrupts)
   * - 23
     - A region register is written while mapped requests are in flight, so a request
       mapped in decode under the old regions is presented after the switch.
     - minor
     - A request uses the mapping of the cycle it left decode. After a region write and a
       FENCE every later access of the hart uses the new mapping, because the register
       write's response arrives after the new value reaches every mapper.
     - ``test-top``: region_fence
   * - 24
     - A base register written by the instruction just ahead in execute.
     - minor
     - The address adder takes only flop-based sources, so this costs one interlock cycle.
     - ``test-core``: random_01 to random_20, compared with Spike
   * - 25
     - The write FIFO is full with no entry for X. An SC to X takes the read-modify-write
       path at t, and at t+1 a full-word store to X is written through. At t+2 the SC's
       trailing write would overwrite the store.
     - serious
     - A full-word write that matches the pending read-modify-write result cancels it, for
       a late SC as for an AMO.
     - ``unit-bank``: dut0_full_fifo_sc_then_store; ``make model`` (outside CI): bank_pipe
       (late SC cover points)
   * - 26
     - Word W holds a double-bit error and hart 0 holds a reservation on it. With the FIFO
       full of corrections, hart 0's SC to W succeeds on the late path at t and leaves the
       port idle. A sub-word store to W in t+1 reads the poisoned RAM copy, and W could end
       poisoned although the SC had just rewritten it.
     - serious
     - A request to W in t+1 takes the late SC's pending result with its poison flag, which
       is 0 for an SC, and ignores the data and check bits read from the RAM. The SC writes
       a clean word and reports no error.
     - ``unit-bank``: dut0_full_fifo_sc_over_double_error, dut0_late_sc_then_access
   * - 27
     - An AMO and a full-word store to one word in consecutive cycles with the FIFO full.
     - serious
     - The store cancels the AMO's pending write-back (unchanged by this change).
     - ``unit-bank``: dut0_full_fifo_amoswap_then_store; ``make model`` (outside CI): bank_pipe
   * - 28
     - 16 harts and both DMA channels hammer one bank while hart 0's AMO waits behind its
       own indexed vector store for about 2,600 cycles, which the 40-cycle bound cannot
       cover. Recounted for a remote request from presentation: 5 fixed, 30 for other
       cores, 1 own request, 3 for one bulk turn, 1 egress cycle, 40 in all.
     - serious
     - The bound counts from the cycle the request is first presented to the crossbar. The
       waits imposed by the hart's own program order are listed in the specification.
     - ``test-top``: hammer (assertion from presentation, maximum printed); ``unit-xbar``
       hammers; ``test-top``: vhammer (long) (hart 1 runs vsuxei32.v into the hammered bank and then
       amoadd.w.aqrl, its ordering wait printed apart from the figure from presentation) and
       vdma_hammer (long) (the same with both DMA channels on the hammered bank)
   * - 29
     - ``csrs mstatus`` (MPRV with MPP=U) or a locking ``pmpcfg`` write followed at once by
       an access. The access is checked in decode while the CSR write is in execute.
     - serious
     - A CSR instruction that writes flushes the younger instructions, so the access is
       checked again with the new state.
     - ``test-core``: pmp_csr_access, vlsu_vfast (an MPRV change and a pmpcfg write right
       before a vector store)
   * - 30
     - Bank 3 injects into a RAM write in cycle c, and ecc_inject_done is high in c+1 while
       arm is still high. Software rewrites ECC_INJ_CTRL with arm set for bank 3 in c+1, and
       the write wins. The bank's taken flag held injection off until arm fell, so no later
       write was injected and arm never cleared.
     - minor
     - The bank holds injection off only while its registered done is high. The taken flag
       is gone, so the re-arm applies to the next write and its done clears arm.
     - ``unit-bank``: dut0_inject_rearm_in_done_cycle (fails on the bank before the fix)
   * - 31
     - As row 26, but the late SC fails because the hart holds no reservation. The t+1 table
       said a read, LR or AMO takes the stage 2 result, but a failed SC leaves none.
     - minor
     - A failed late SC leaves no pending result, so a request in t+1 takes its old value
       and the double-bit error from the RAM. The bank already did this, and the bank note
       now says so.
     - ``unit-bank``: dut0_late_sc_then_access (read, LR, AMO and sub-word store after a
       failed and a successful late SC)
   * - 32
     - The bank model notes described the SC before the late path, and their cover list
       named no late SC cover point although row 25 cites them.
     - minor
     - The cycle table has a late SC row, and the cover list names the late SC written back
       and cancelled by a newer write, as in the model.
     - ``make model`` (outside CI): bank_pipe (the model itself is unchanged)
   * - 33
     - A read from vector unit 1 of tile 0 to a bank of its own tile. The crossbar note said
       any response not for a local hart leaves on ``m_net_rsp``, and no link leads back to
       the own tile.
     - minor
     - The tile crossbar already keeps such a response in the tile and raises the unit's bit
       of ``s_vlsu_rsp_valid``. The note states the rule, and the checker asserts that no
       response for a local hart or vector unit leaves the tile.
     - ``unit-xbar``: local vector read on tile 0; ``test-top``: vmem_smoke and every vector
       memory test, with the crossbar checker bound
   * - 34
     - The bulk share of the 40-cycle budget is 4 port cycles when two bulk sub-word writes
       are granted in consecutive cycles before any scalar request is pending and an aged
       bulk sub-word write follows. The own hart then has no earlier request waiting.
     - minor
     - None in the RTL, the total stays 40. The crossbar note states both worst mixes.
     - ``unit-xbar``: bulk sub-word mix (host sub-word writes on bank 13 under a load hammer
       of all 16 harts, started at eight offsets; the run must see two idle bulk sub-word
       grants in a row just ahead of a scalar request and aged sub-word grants, and every
       scalar request stays within 40). The run counts the two parts apart and does not show
       both ahead of one scalar request
   * - 35
     - The unit note said an interrupt drops a mapped request. The core holds a new request
       back while an interrupt is pending and takes the interrupt on that instruction, and
       it never interrupts an instruction whose request was presented and not yet accepted.
       A doubled store of the same value would not show in a comparison with Spike.
     - minor
     - The unit note states the rule as the core implements it.
     - ``test-core``: irq_amo_sweep_1 to irq_amo_sweep_3 (``irq_external`` at 1 to 160
       cycles after a register write ahead of eight amoadd instructions, fixed latencies in
       three runs. Both counters must end at exactly 640, the old values returned must sum as
       for 0 to 639, every interrupt is taken once, and an interrupt must have been taken on
       each of the eight AMOs)

Review of the vector memory overlap and DMA changes
---------------------------------------------------

The plan was changed so that the load-store unit overlaps consecutive vector memory
instructions, the core runs the fast check itself, the permutation unit releases its sources
as it reads them, and the DMA stages data in register-file macros and reads descriptors ahead.
A reviewer who had no part in the change worked cases through it and recomputed the budgets.
The scalar bound stays 40 cycles, because descriptor reads and status writes are bulk accesses
inside the one bulk turn, and the DMA read side can reach about 97% once a read burst's slot
is freed on its last beat.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 36
     - SEW 8, LMUL 8, ``vrgather.vv v16,v8,v24`` whose indices in v23 point into v8, then
       ``vle8.v v8,(a0)``. If v8 is released after the first destination register, the load,
       which holds nothing after its fast check, overwrites v8 before v23's elements read it.
     - serious
     - vrgather and vrgatherei16 hold their whole data source group until their last
       destination register is written and release only the index group as it is read.
       Slides and reductions release their sources as read.
     - ``unit-vec``: war_gather_load cases at LMUL 1 and 8; ``test-top``: vgather_load (long)
       (compared with Spike). The gather buffers its source group before its first write, so
       these results alone would not show an early release. The bound checker of
       tri_vec_perm asserts that a gather never releases its source group before done
       (a_gather_holds_source, bound in ``unit-vperm`` and ``test-top``)
   * - 37
     - A bare-metal kernel in M mode with every pmpcfg off. No entry contains the range, so
       every vector access took the per-element check and held retirement, which caps the
       kernel near 50% of peak. A build without PMP could never pass the check.
     - serious
     - The PMP term also passes for an M-mode access (after MPRV) with no locked entry
       overlapping the range, and always when PMP is built out.
     - ``test-core``: vlsu_vhold_mmode, vlsu_vhold_locked, vlsu_vhold_user (retirement
       hold printed), nopmp_vhold_nopmp in the build without PMP; ``test-top``: vfast_hold (long)
   * - 38
     - vl is 1 from the previous strip. ``vsetvli`` sets vl to 4 in execute while
       ``vse32.v v1,(a0)`` builds its range in decode from vl 1. A younger ``lw 12(a0)`` is
       not held, and with a0+4 to a0+15 denied to U mode the store passes the fast check.
     - serious
     - vl and vtype are operands of the range computation. An access right behind a vset
       waits one cycle, and one behind a pending fault-only-first load waits in decode.
     - ``test-core``: vlsu_vfast (vsetvli right before a vector store and a vector load,
       then an overlapping scalar access, and with a PMP boundary inside the new range)
   * - 39
     - Scratchpad to external memory. Quads 0 and 2 sit in tiles 0 and 1, and their responses
       arrive on two links in one cycle, both for the even macro. A quad's four words also
       arrive from four banks in different cycles. Response paths cannot be stalled, so data
       would be lost in a one-port macro.
     - serious
     - Responses land in a flop buffer of one word per bank with a valid bit, indexed by the
       read tag (the bank group). A channel keeps one read per group in flight, so the buffer
       caps its outstanding reads at eight quads. Complete quads move into the staging macros
       in issue order, one per cycle.
     - ``unit-dma``: rsp_all_tiles (responses released every eight cycles, failing without a
       cycle of responses from all four tiles), rsp_reverse_words (lane l delayed by
       3 * (3 - l) cycles), align_to_ext, lengths_to_ext; ``test-top``: dma_spm_tiles (long) (with
       seed 1 on f2c3b1b, 35 cycles with one channel's read responses from all four tiles and
       100 of 1,524 quads in reverse lane order)
   * - 40
     - Chain D1, D2, D3 to external memory. D2 issues writes while D3 is read ahead, and D1's
       last B returns SLVERR later. D2 has written memory but would get no status, and an
       abort in that window would write one ABORTED where D1 needs OK and D2 ABORTED.
     - serious
     - A descriptor counts as started at its first write. An error or abort gives every
       started descriptor its status in chain order (OK before the failing one, its code,
       ABORTED after it), and only a descriptor read ahead with no write is left untouched.
       ``interface.rst`` (Errors and aborts in a chain) states the rules.
     - ``unit-dma``: b_error_window (D1 WR_SLVERR, D2 ABORTED, D3 read and untouched),
       abort_in_b_window (D1 OK, D2 ABORTED, D3 untouched), wr_slverr, wr_decerr,
       prefetch_rd_error, abort_prefetched, abort_status_pending_to_spm and _to_ext;
       ``test-top``: dma_err_window, dma_abort_window (long), checked against the reference model's
       status words
   * - 41
     - D1 copies fresh descriptors into the scratchpad and its next pointer names one of them,
       so a prefetch would read the old D2. In a ring of two, D1 would be read again before
       its status is written.
     - minor
     - The next descriptor waits for the status write of a descriptor still under way when it
       lies in that descriptor's DIR 0 destination span or is that descriptor. A third
       descriptor is read only after the status of the one two places back.
       ``interface.rst`` (DMA chains) states when each descriptor is read.
     - ``unit-dma``: self_writing_chain (the fresh D2 moves its rows, the old one is never
       used), ring_of_two (D1's second read follows its first status write); ``test-top``:
       dma_self_chain (long), dma_ring (long)
   * - 42
     - A ``vle32.v`` that passed the fast check gets a double-bit error on element 3 after
       younger instructions retired, so a trap through vstart is impossible. A misaligned
       element would be the same.
     - minor
     - Vector data errors raise the bus-error interrupt (mip bit 16) and leave vstart alone.
       The fast check requires base and stride aligned to the element width.
     - ``test-top``: vbuserr_fast; ``test-core``: vlsu_vfast_fault (misaligned base and
       stride)
   * - 43
     - A synthesis mismatch in the DMA's macro wrapper (a read and a write of one entry in
       the same cycle) or in tri_net is unseen when only tile 0 is simulated as a netlist.
     - minor
     - The short top-level test and the X-start check run on the whole assembled netlist
       where it fits the machine, outside CI.
     - The assembled cluster netlist (6.3 million cells, ``make synth BLOCK=tri_cluster``) is
       too large for Verilator on the build machine, and one tile of it (1.48 million cells)
       is estimated at about 42 GB, so neither has been simulated. Instead the DMA and the
       network of the first cluster netlist each replaced their RTL in one case, and both
       passed: ``make gate-top`` with ``GATE_MODULE=tri_dma GATE_CASE=dma_mixed`` and
       ``GATE_MODULE=tri_net GATE_CASE=amo_add`` (``doc/implementation.rst``, Gate-level
       simulation). Both netlists predate the DMA's quad FIFO and the network's aged lane
       pick and system node ports, their commit was not recorded, and they were not run
       again. The routed DMA channel of 1ce45ff (release RTL, its four register-file macros
       and their wrapper included) then replaced channel 0 in six DMA cases on aba3ffe, and
       all passed: ``make gate-top`` with ``GATE_MODULE=tri_dma_chan
       GATE_REPLACES='u_sysnode.u_dma.gen_channel[0].u_channel'`` and ``dma_mixed dma_hammer
       dma_err_window dma_abort_window dma_abort_held dma_error_held``. No run shows that the
       wrapper's same-entry read and write occurred. The X-start check runs on single routed
       blocks (``make xstart``), among them ``tri_dma_chan``, not on the level of tri_dma
       above its channels, which has no layout. All of these runs are outside CI
   * - 44
     - ``vle32 v4,(a0); vse32 v4,(a1); vle32 v4,(a2); vadd.vv v8,v4,v4`` all issue once queue
       entries are freed at issue. If the second load replaces the first as the writer of v4,
       the store waits on it while it waits behind the store. If it does not, vadd chains on
       the first load and reads the old v4.
     - serious
     - Every issued instruction gets an in-flight tag and records at issue the tags older
       than it. Reads wait for every older writer of the register and writes for every older
       reader and writer, so any number of each can be in flight.
     - ``unit-vec``: mem_load_store_load, mem_load_mul_store_slide_load, mem_four_in_flight,
       war_<reader>_<writer> for the ALU, multiplier, permutation unit and load-store port,
       each at three vtypes; assertions in ``tri_vec_checker.sv``; ``test-top``: vreuse_seq (long)
       (that sequence at LMUL 1 and 4, and with a multiply, a slide, an add or a widening
       multiply-add between, four loads of one group, strided, indexed and segment forms, at
       three vtypes on 16 harts), vreuse1 to vreuse3 (vreuse1 and vreuse2 long, generated by ``gen_vreuse.py``), each
       compared with Spike including the vector register writes; ``test-core``:
       vlsu_vreuse_seq, vlsu_vreuse1 to vlsu_vreuse3 (the core's dispatch of the same
       sequences, behavioural vector unit)
   * - 45
     - ``vlseg2e32.v v4,(a0)`` checked element by element faults at element 5. Groups for
       elements 5 and up are never written and stay reserved, so the resumed instruction
       waits on them forever. The same with a fault-only-first trim, vl of zero, and tail or
       masked-off groups.
     - serious
     - An instruction that ends for any reason releases its tag and every register it still
       holds.
     - ``unit-vec``: mem_vl0 at three vtypes, reset_busy; ``test-top``: vseg_fault,
       vend_early (that segment load resumed from vstart 5 and, twice, skipped, a strided
       segment store and an indexed load faulting at element 5, fault-only-first trims at e32,
       at e8 masked and of a segment load, loads, stores and a fault-only-first load at vl 0,
       tail and masked-off registers of loads and of a masked store, each followed at once by
       a writer and a reader of the registers left unwritten, compared with Spike);
       ``test-core``: vlsu_vtrim
   * - 46
     - Words 0, 1 and 3 of a DMA quad have left and word 2 waits for a bank that scalar
       traffic holds. An abort arrives, the bursts drain and the aborted status is written, a
       hart reuses the buffer, and word 2 lands after it.
     - serious
     - No error or abort status is written, and the channel does not report stopped, until
       the quad register and FIFO are empty and every scratchpad and AXI write is
       acknowledged.
     - ``test-top``: dma_abort_held (long) (the harts hold bank 6 with scalar loads, ABORT while a
       quad waits; no word in flight when the error interrupt rises, the reused words keep
       their new value, statuses and image from the model)
   * - 47
     - D1's last word is stuck, D2 was read ahead and its first read burst returns SLVERR
       before any D2 write. The rule discards D2 untouched and gives D1 no status, so no
       descriptor reports the error.
     - serious
     - The failing descriptor always gets its error code, older ones finish and get OK, and
       only younger ones are aborted or discarded.
     - ``unit-dma``: prefetch_rd_error_tail, prefetch_bad_desc_tail (D1's last quad waits
       for a held bank); ``test-top``: dma_error_held (both, with the harts holding bank 6)
   * - 48
     - A quad read from the staging macros at t arrives at t+1, but the quad register is
       freed only when its last word leaves, so either a read quad has nowhere to go or
       reads wait for the free and a quad leaves every other cycle.
     - serious
     - A quad FIFO of three entries after the realignment register, with staging reads
       launched on its registered space.
     - ``unit-dma``: quad_rate_free_lanes (a quad per cycle required, the rate printed);
       ``test-top``: dma_accept (departure rate printed)
   * - 49
     - D1 loads D3 from external memory. D3 is read ahead while D2 is current and D1's data
       is still staged, so D3 is read stale.
     - minor
     - The next pointer is compared with the destination range of every descriptor of the
       channel whose writes are not all acknowledged.
     - ``unit-dma``: chain_writes_d3 (D3 read after D1's status write, its fresh rows moved)
   * - 50
     - One channel writing and one reading the scratchpad plus host words make up to about
       one bank cycle in three, not one in eight.
     - minor
     - The plan gives the real figure. The system node lane ranks above the other bulk
       heads, and BULK_AGE_LIMIT bounds the wait of the lower tier.
     - ``test-top``: dma_bank_tier (long) (both channels on the quad of banks 4 to 7 while every
       vector unit streams down those banks; worst waits printed against the bounds of
       ``interface.rst``, vector results compared with Spike), bound checker of
       ``tri_xbar_bank_arb``

Review of external debug
------------------------

The external debug plan was reviewed before design work by a reviewer who had only the
requirements and the plan. The reviewer worked cases through ordinary operation, limits,
errors, resets and mode changes, and recomputed the budgets. The rows follow this table's
numbering, so the plan review's findings 35 to 44 are rows 52 to 61 here, in the same order.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 52
     - Hart 5 runs a command whose program buffer holds a remote load. The debugger writes
       dmactive 0 and then 1. The reset clears the program area and the fetch server, so
       hart 5 waits for a program word forever or runs zeroed words, and a later command to
       hart 6 of the same tile takes hart 5's late completion as its own.
     - serious
     - dmactive 0 does not reset the command engine. A running program is aborted over the
       link, the hart drains and returns to halted, and dmactive reads 1 until it has
       reported. Fetches and completions carry the core number, and stray ones are dropped.
     - ``unit-dbg``: deactivate_command, deactivate_bus; ``test-top``: dbgr_dmactive (dmactive
       dropped during a program-buffer remote load, then a command to another hart of the same
       tile), dbgr_dmactive_vector (long) (the same during a program-buffer vector load)
   * - 53
     - The debugger writes ndmreset 1 and 0 a few cycles apart. A hart with an indexed vector
       load in flight to a busy bank drains for hundreds of cycles, finds ndmreset 0 and is
       never reset, and its late stores land on the restarted program's data.
     - serious
     - ndmreset 1 starts a latched sequence. Every hart stops and drains, all are held in
       reset for a minimum time and until ndmreset is 0, and all are released together.
       ndmresetpending and unavailable stay 1 throughout.
     - ``unit-dbg``: ndmreset_pulse, ndmreset_held, ndmreset_command; ``test-top``:
       dbgr_reset_pulse (long) (one-cycle pulse with scalar, vector, DMA and host traffic in flight
       and the latency checker on), dbgr_reset_held, dbgr_reset_edge (a DMI access and the
       first fetch right after the release), dbgr_reset_halt (long)
   * - 54
     - A program-buffer load of a reserved register offset or of a word with a double-bit
       error turns into the bus-error interrupt, so the command ends with cmderr 0, the
       debugger shows garbage as memory, and the resumed program takes an interrupt it did
       not cause.
     - serious
     - In debug mode an error response ends the program with cmderr 3 and sets neither mip
       bit 16 nor tri_ctrl's error status. Requests of a command program carry a debug marker
       in their tag, and the banks report no ECC error of a marked read.
     - ``test-core``: random_dbg_01 (``+dbg_extra``: error responses in a program);
       ``test-top``: dbgt_pberr (loads and stores of a reserved offset, of the debug block and of a word with a double-bit
       error, and of a word with a single-bit error); ``unit-bank``: dut0_debug_marker, with
       the bank checker's a_marked_not_reported
   * - 55
     - Harts execute from external memory, but program-buffer accesses outside the window
       fault and the host port reaches only the window, so a debugger can neither insert a
       software breakpoint nor load a program.
     - serious
     - System bus access in tri_dbg as an AXI master requester with its own ID, 8, 16 and
       32-bit accesses and one access outstanding. The tile caches are invalidated after a
       system bus write, before the next resume.
     - ``unit-dbg``: sb_errors, sb_busyerror, sb_streams, cache_inval; ``unit-axi``; ``test-top``:
       dbgt_swbp (an ebreak patched into external memory and restored), dbgt_sba, dbgt_sba_err
   * - 56
     - The other 15 harts are halted and the debugger steps a hart at the WFI of its
       barrier loop. No interrupt is pending and the barrier cannot complete, so the step
       never ends.
     - serious
     - A stepped WFI is a no-op and leaves the event bit alone.
     - ``test-core``: debug_wfi; ``test-top``: dbgt_step (WFI stepped with its barrier partner
       halted, halting with cause 4 at the next instruction)
   * - 57
     - Saving s0 in dscratch1 for CSR transfers makes a read of dscratch1 return s0, a write
       corrupt s0, and a CSR write that traps leave s0 holding the debugger's value.
     - minor
     - Two debug-mode-only custom-0 instructions move a CSR to or from ddata0. No GPR is
       used, and both dscratch registers are the debugger's.
     - ``test-top``: dbg_abstract (long) (dscratch0, dscratch1, a read-only and a nonexistent CSR, with
       every GPR compared before and after)
   * - 58
     - A program-buffer vector load faults at element i and writes vstart, so the resumed
       program's next vector instruction starts at element i.
     - minor
     - In debug mode an exception writes no CSR, vstart and vl included. The elements
       before the fault may be written, as before a vector trap, and the specification says so.
     - ``test-top``: dbgt_pbvec (long) (a faulting program-buffer vector load, then the resumed
       program compared with Spike, elements 0 and 1 written and the rest and every CSR
       unchanged); ``test-core``: vlsu_debug_vfault (vstart restored after the fault)
   * - 59
     - The module learns of a hart's state a few cycles late, so a dmstatus read right after
       resumereq shows the old halted state, and a command sent then reaches a running hart
       and never completes.
     - minor
     - A resumereq write marks the harts resuming and clears resumeack at once, and a
       command for a resuming hart sets cmderr 4 until the hart reports.
     - ``unit-dbg``: command_after_resume; ``test-top``: dbg_abstract (long) (a command and a dmstatus
       read right after resumereq)
   * - 60
     - A barrier wait loop runs a timing-dependent number of iterations, so Spike's state
       after minstret commits does not match the hart's.
     - minor
     - The halt comparisons use programs without tri_sync waits.
     - ``test-top``: dbg_halt_scalar (long), dbg_halt_vector (long), dbg_halt_all (long), dbg_halt_all_vector (long)
   * - 61
     - This design does not match vector accesses against load and store triggers, and Spike
       does, so a comparison differs on a vector access in a matched range.
     - minor
     - The specification states the limit, and Spike-compared trigger programs keep vector
       accesses out of matched ranges.
     - ``test-top``: dbgt_trig (a vector access inside a matched range runs on),
       dbgt_trig_self (action-0 triggers compared with Spike, vector accesses outside the
       ranges)

Review of the early element checks
----------------------------------

The change that checks an element-checked vector access ahead of the requests of older
accesses, and takes its fault at the check report, was reviewed on its specification by a
reviewer with no part in it, who had the requirements and the changed documents only. Rows 62
and 63 are the cases that led to the change, and rows 64 to 68 the review's findings.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 62
     - ``vsse32.v`` into a bank that 15 harts hammer (it passes the fast check), then
       ``vsuxei32.v`` into an idle bank, then an unrelated ``lw``. The indexed store starts,
       and is checked, only after the strided store has sent its last request, so the load
       waits about 800 cycles for the hammered bank's bulk grants.
     - serious
     - tri_vlsu checks each unchecked access as soon as it has it, with its own copies of
       the mask and index registers, and its report releases the load.
     - ``test-top``: vidx_hammer (form 7, within the idle time plus 40 cycles)
   * - 63
     - An indexed store that faults at element 20, or a fault-only-first load that trims,
       behind or into a hammered bank. The trap and the new vl come only when the access is
       done, after the bank has granted every earlier element.
     - serious
     - The check report carries the fault or the trim, and the core takes the trap or sets
       vl at once. The entry stays pending until done, so younger overlapping accesses still
       wait for the earlier elements.
     - ``test-top``: vidx_hammer (forms 5, 8 and 9, within the idle time plus 4 cycles, with
       the faulting store's rows read back after the trap)
   * - 64
     - A hammered ``vle32.v``, then a fast-checked ``vle32.v``, then ``vluxei32.v``. The
       second access waits in the one-entry next-instruction register until it starts, so
       the indexed load cannot be accepted or checked before the first access has sent its
       last request.
     - serious
     - Every accepted instruction waits in the entry of its slot, up to the four the core
       allows, and the check walker is free again at each report instead of at the start.
       The sequencer reads the mask and index registers again at the start, and the check
       reads are never the last, so the registers cannot change in between. A probe scans a
       waiting indexed access from the check copies, loading them again when they hold
       another instruction.
     - ``test-top``: vidx_hammer (forms 10 and 11); ``unit-vlsu``: the held cases
   * - 65
     - A mask or index register of the access is written by an older load from a busy bank,
       so its report waits for that load, yet the specification said the report depends on no
       traffic, and left out the wait for the read port.
     - minor
     - The specification counts every cycle a mask or index read waits, for an older writer
       or for its turn at the read port, and says that the first follows the older
       instruction's progress.
     - ``unit-vlsu``: the held cases (read grants held back)
   * - 66
     - After the early trap, the handler's first store or register access is held by the rule
       that it waits until every older access is reported free of faults, which a faulting
       access never is, while the core issues it.
     - minor
     - The rule now says checked, a fault taken counting as checked, and that a bus error on
       an earlier element may be raised after the trap.
     - ``test-top``: vidx_hammer (forms 5 and 8, rows read back in the handler's return path)
   * - 67
     - The order of the check report and done of one access, and the check report of an
       access with no element, were not stated.
     - minor
     - Done comes in the cycle of the check report at the earliest, and an access with no
       step reports two cycles after its launch. The core's checker asserts the first.
     - bound checker of ``tri_core`` (done after the check report)
   * - 68
     - With two read lists taking turns, the register and slot of a read request may change
       before the grant, which the port description did not allow for.
     - minor
     - The port description says that they may change while the request waits.
     - ``test-top``: vec_mem, vreuse1 to vreuse3 (register reads checked through Spike)

Review of the hand-over at queue entry
--------------------------------------

The change that hands every vector memory instruction to tri_vlsu as it enters tri_vec's queue,
and issues it separately, was reviewed on its plan and RTL by a reviewer with no part in it, who
worked cases through it and timed sequences on the cluster testbench. Row 69 is the case that led
to the change, row 70 a case of the same cause, and rows 71 to 75 the review's further
findings. The review found row 70 too, in a tree that did not yet hold its fix. Row 76 is a
fault in the core that the forms added for row 71 showed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 69
     - ``vlse32.v`` from a bank that 15 harts hammer (it passes the fast check), then
       ``vadd.vv`` on the loaded data and ``vadd.vi``, then ``vsuxei32.v`` into an idle bank and
       an unrelated ``lw``. tri_vec issues only the head of its queue, ``vadd.vi`` waits there
       for the ALU, and the indexed store is not handed to tri_vlsu, so its check and the load
       wait about 1,300 cycles for the hammered bank. The same holds behind an instruction that
       waits for the multiply-divide sequencer, the permutation unit or a tag.
     - serious
     - tri_vec hands every vector memory instruction to tri_vlsu in the cycle it enters the
       queue and signals its issue later. tri_vlsu checks it at once and starts it only once
       issued. A mask or index read of an instruction not yet issued is granted once no tag
       and no queue entry ahead of it has the register left to write, and the queue records
       each entry's writes as it enters.
     - ``test-top``: vidx_hammer (forms 12 to 15, no form for a tag, because at most six
       of the eight tags can wait for the load); ``unit-vec``: the mask_wait and mask_ahead
       cases; ``unit-vlsu``: the cases issued late
   * - 70
     - Four vector arithmetic instructions wait at issue behind an instruction that waits for
       the hammered load, and hold the core's four dispatch credits, so the indexed store
       waits in execute for a credit and is not handed over. Measured by the review: 45 idle
       and 287 hammered cycles to the ``lw``.
     - serious
     - Vector loads and stores take no dispatch credit. The core's limit of four pending
       memory instructions bounds them, and tri_vec has four queue entries for them beside
       the four of the credits.
     - ``test-top``: vidx_hammer (form 16); cover ``c_vec_queue_full_memory``
   * - 71
     - Four hammered ``vlse32.v``, then ``vluxei32.v`` and ``lw``: the fifth memory
       instruction waits in execute until the oldest is done, and so its check does too.
       Measured by the review: 48 idle and 1,016 hammered cycles.
     - serious
     - None in this change. Four pending memory instructions are a limit of the core and of
       tri_vlsu, and more entries would only move the limit. The specification lists the wait
       among those outside the scalar bound, and the README lists it as a known limit.
     - ``test-top``: vidx_hammer (form 17, measured against no bound)
   * - 72
     - tb_vec, tb_vsmoke and tb_vlsu still used the old port, and tb_vlsu never issued, so
       three CI suites failed.
     - serious
     - The models and drivers hand over at entry and issue later, in order, with late issues
       drawn at random.
     - ``unit-vec``, ``unit-vsmoke``, ``unit-vlsu``
   * - 73
     - The bound of the check report was given as 5 + n cycles after the hand-over, while the
       check walker launches in the next cycle, and a probe raised before the hand-over delays
       the launch.
     - minor
     - The specification gives 6 + n cycles after the hand-over and counts each cycle the
       unit still answers such a probe.
     - ``unit-vlsu``: the report bound of every case
   * - 74
     - An access behind an older access that is not yet checked is handed over only after that
       access's report, so it also waits for the writers of the older access's mask and index
       registers, which the bound did not say.
     - minor
     - The specification says so.
     - ``test-top``: vidx_hammer (form 11)
   * - 75
     - vec.rst, units.rst and vlsu.rst still described the hand-over at issue.
     - minor
     - They describe the hand-over at entry, the issue signal and the read grants before
       issue.
     - none (documents)
   * - 76
     - Three strided loads and an indexed store pending, all four with their ranges reported,
       so the core's range pointer equals the head. The first load's done moved the pointer
       on, the next indexed store's range was written to the wrong entry, and a younger ``lw``
       that overlaps nothing waited for that store's done, behind a hammered load.
     - serious
     - The range pointer moves only on a range report, which tri_vlsu sends for every access
       no later than its done. The core's checker asserts that order.
     - ``test-top``: vidx_hammer (form 18); bound checker of ``tri_core`` (done after the
       range)
