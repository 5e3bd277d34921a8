Top-level verification
======================

The top-level testbench runs the whole cluster on Verilator with models of everything outside
its ports. Programs for the harts are built with the riscv64-unknown-elf compiler, the host
loads them, and the host and the programs together decide whether a test passed. Expected
values come from the transaction-level reference model, from Spike, or from the rule being
tested. They never come from the design.

Testbench
---------

``tb_cluster`` holds one ``tri_cluster`` and these models:

- ``tri_axi_mem`` stands in for LPDDR on ``m_axi``. Reads and write responses come back 120
  cycles after the address (``+mem_latency``) plus up to 8 random cycles (``+mem_jitter``), so
  bursts of different IDs return out of order while each ID stays in order. Every channel is
  held back on a random 20 % of cycles (``+mem_stall``). SLVERR and DECERR are injected by
  address range (``+mem_slverr_lo/hi``, ``+mem_decerr_lo/hi``) and by rate
  (``+mem_err_rate``, per 10,000 bursts). Read data is taken when the address is accepted, so a
  later write to the memory never leaks into a read in flight. A read can be held back, and
  the testbench lets it go four cycles after the next FENCE.I pulse of any hart. The B
  response of a write burst can be held too, by address range, which also holds every later
  B of its ID.
- ``tri_axi_host`` is the host master on ``s_axi``. It issues single and burst reads and writes
  of every size and burst type, with several transfers in flight on different IDs, random
  VALID gaps and random RREADY and BREADY backpressure (``+host_gap``, ``+host_stall``).
- ``irq_external`` is driven by the testbench when a program asks for it.
- ``tri_core_mon`` is bound into every ``tri_core``. It checks that every data request gets
  exactly one response on its slot, measures each access from the first cycle the request is
  presented to the cycle its response lane is valid, and asserts the 40-cycle bound on loads,
  LR, SC and AMOs as a concurrent assertion. It also watches ``event_pulse`` and the core's
  trace signals to time barrier releases. With ``+check_barrier_leave`` it fails any hart
  whose first WFI after a BAR_ARRIVE store retires without a release of a barrier that
  includes the hart since that store.
- ``tri_barrier_mon`` is bound into ``tri_sync`` and records, for every hart, the cycle of the
  last generation step of a barrier whose mask contains the hart. These are the releases that
  ``+check_barrier_leave`` compares with the arrivals.
- ``tri_grant_mon`` is bound into every ``tri_tilexbar``. With ``+grant_census`` it logs each
  scalar request granted at a bank of tile 0, with the hart, the operation and the address the
  core presented for that slot. The row of the bank request must match that address. The DMA
  test prints the census over its bandwidth window, as ``dma.rst`` describes.
- ``tri_dma_quad_mon`` is bound into ``tri_dma``. It follows every quad the channels put on
  the lanes to its bank responses, which a bank returns in issue order for each source. For
  the read quads it counts those whose words came back out of lane order, those that came
  back in exactly reverse lane order, and the cycles with read responses from all four tiles.
  For each channel, tile and lane it keeps the least, mean and greatest word latency from the
  quad's grant to the bank response, which ``+check_quads`` prints.
  It also records when each scratchpad word was last read by a channel, which the window
  tests use to see a descriptor read ahead, counts the cycles in which a quad waits at
  ``m_quad_valid`` and those in which one leaves (the departure rate), and keeps the words of
  each channel still owed a response.
- ``tri_bulk_wait_mon`` is bound into every ``tri_xbar_bank_arb``. It measures how long each
  bulk head waits for its grant in ready cycles, from the cycle it heads its queue to the
  cycle before the grant, as ``interface.rst`` (Latency bound) counts them, and keeps the
  worst wait of the system node lane, that of the heads below it, and the number of system
  node grants made while a lower head waited.
- ``tri_ram_pin_checker`` is bound into every RAM wrapper (``tri_sram_2048x39``,
  ``tri_sram_256x256`` and ``tri_rf_64x64``). It fails the run when an input of the macro (chip
  enable, write enable, address, write data with the check bits) changes at any time other than
  a rising edge of clk. The reset case drops rst_n halfway between two edges, so the checker
  covers the reset path too.
- A watchdog ends the run with a failure after ``+timeout`` cycles (150,000 by default).

All random choices come from seeded generators (``+seed``, 1 by default), so a run repeats
exactly. Every register and memory without a reset, in the cluster and in the models, starts from
random values that the same seed fixes (``+verilator+rand+reset+2`` with ``+verilator+seed``), so
no test passes because state happens to start at zero. Only the testbench's two-state variables
(``bit``, ``int``) start at zero, as SystemVerilog defines them.

Running a program
~~~~~~~~~~~~~~~~~

Code is linked at 0x8000_0000 in external memory and data in the window at 0x1000_0000
(``dv/tests/cases/link.ld``). Constants are placed in the window too, because harts cannot load
from external memory. The testbench reads the ``objcopy -O verilog`` image, puts external bytes
straight into the memory model and writes window bytes through ``s_axi``. It then clears the
mailbox, writes the 2D regions, barrier masks and fill words the test needs, writes
``BOOT_ADDR`` and finally ``FETCH_EN``.

The mailbox is the last 4 KiB of the scratchpad. Each hart writes 0x600D to its status word
when it passes, 0x0BAD_nnnn when a check fails and 0x0BAD_Cnnn on an unexpected trap, with
mepc in its value word. The host polls the status words. A program can also post a request
(host write, held read, code rewrite in the memory model, memory error range, interrupt
line, ECC injection) and
wait for the testbench to acknowledge it. When every hart has reported, the host reads the
words the model expects and compares them, using 64-bit bursts.

Reference model
~~~~~~~~~~~~~~~

``dv/model/tri_model.py`` models the address map with its 2D regions, the banks with SECDED as
seen at the ports, atomics and LR/SC reservations. A test's operation list
(``dv/tests/cases/*.ops``) is a short Python file that states what the host and the harts do.
The model turns it into an expectation file with the expected final words, the host fill
words, the region settings, and the bank and row of words that tests probe. Several lists
given together run in order over one model, which is how vdma_hammer adds its DMA chains to
the vhammer list.
The DMA part walks each chain in chain order over the model's scratchpad and a byte map of
external memory. A descriptor is read when the channel gets to it in that walk, which is what
the read-ahead rules of ``interface.rst`` (DMA chains) guarantee for a descriptor that an
earlier descriptor of the chain writes, and for the second pass of a ring. For an error or an
abort that the test provokes while later descriptors have started, the operation list names
the window: the descriptor that is finishing and how many after it have issued a write. The
model then gives the statuses in chain order as the specification does (the failing
descriptor its own code, or OK after an abort when all its writes were issued, each started
descriptor after it ABORTED), leaves the descriptor read ahead untouched, status word
included, and gives the final CODE and CUR_DESC. Destination bytes that may hold their old or
their new value (a failing burst and what follows it, a started descriptor that was stopped)
go to the expectation as ``extor`` or ``wordor`` lines, and the testbench accepts either value
for each of their bytes.
``tri_model.py --check-mapping`` checks the properties the 2D map relies on for every pitch.
These are a bijection inside a region, 32 distinct banks for any 32 consecutive rows of a
column, and quads that stay on one quad of banks.

The data-race-free programs (smoke, order, waw, lat_local) are also compared with Spike commit
by commit. The commit monitor bound into every core writes one log per hart
(``+commit_log``), and ``tri_spike.py`` runs the same ELF on Spike (16 harts for the multi-hart programs) and
compares
each hart's entries (pc, instruction, register writes, traps) up to that hart's mailbox store.

The same cases also compare each compared hart's final state. The start-up code (``crt0.S``)
clears every integer register, and the vector registers in programs built with Zve32x,
because Spike starts them at zero and the cluster does not. Before its mailbox store,
``tri_finish`` stores x1 to x31, mstatus, mepc, mcause and mtval, and in vector programs
vtype, vl, vstart, vxsat and v0 to v31, in the hart's area of 0x300 bytes at window offset
0x7_8000 + 0x400 h (``tri_test.h``). The rest of the area is cleared, because a word that was
never written can hold an uncorrectable check code. The testbench reads the areas of the
started harts through the host port after the program (``+state_log``), and ``tri_spike.py``
compares them with the same words of Spike's memory. Each comparison then changes x5 of the
first hart (and v1 in vector programs) in a copy of Spike's values and fails unless that
change is reported, so a comparison that could not see a difference never passes. hammer is
compared through its final state only (``--state-only``), because its harts meet on one
counter and one reservation. For the same reason its a4 (the AMO's old value) and t2 (the SC
result) are left out (``--state-skip``). The gate-level runs use this comparison for the hart
whose core or vector unit is a netlist (``doc/implementation.rst``).

A case passes only when the testbench's own summary line shows it passed and no line reports
a failure. The testbench ends with exit code 0 whatever its result, and before commit 3ac8462
the pass line printed by the Spike comparison was enough for a case with one, so a testbench
error in such a case would have gone unreported. The full default suite passed with the
stricter check on 3ac8462.

The self-checking programs that need no testbench service also run on Spike on their own, and
their final words are compared with the model (``make -f dv/top.mk top-spike``). Spike places a
UART at 0x1000_0000, so ``tri_spike.py`` removes it from the device tree it hands to Spike.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Expected values from
   * - host_regs
     - Reset value of every register, read-only and read-write behaviour, field masks, sub-word
       register writes, reserved offsets reading 0, DECERR above 0x8_3000, 64-bit and burst
       register reads, exclusive access answered OKAY, host arrivals ignored
     - doc/interface.rst register tables
   * - host_bursts
     - Scratchpad through ``s_axi``: eight IDs in flight, sizes 1 to 8 bytes, INCR, WRAP and
       FIXED bursts of 1 to 16 beats, a quarter of the writes with sparse or empty strobes,
       random backpressure
     - Byte shadow of what the host wrote
   * - smoke
     - Hart 0 runs a program end to end, with word and sub-word stores and loads
     - Model, Spike commit log
   * - addrmap
     - The host fills four 2D regions (pitches 16 B to 8 KiB, one shadowed by another) and 16
       harts copy them to a default-mapped area. Then each probed word gets a single-bit
       injection armed on the bank the model names, and ECC_LAST_ADDR must report the model's
       row and bank
     - Model
   * - order
     - 16 harts (C) store, store twice, write bytes and halves and load back with two loads in
       flight, against a private shadow, while the host runs FIXED and INCR bursts elsewhere
     - Program shadow, model, Spike commit logs
   * - order_stress
     - The order program with read data interleaved across IDs on ``m_axi``, 50 % backpressure
       on both ports and up to 40 cycles of extra memory latency
     - Program shadow, model
   * - amo_add, amo_lrsc
     - 16 harts add 1 to one word 64 times each with amoadd.w or an LR/SC loop, giving exactly
       1024
     - Model, Spike
   * - amo_add_ecc, amo_lrsc_ecc
     - The same while the host keeps arming single-bit injections on the counter's bank (24
       of them). The count must still be exact, with at least one corrected read and no
       uncorrectable read. An injected RAM copy that is overwritten before it is read back
       (an AMO result forwarded to the next access) is never corrected, so the number of
       corrections is not compared with the number of injections
     - Model
   * - resv
     - A reservation held by hart 0 is cleared by a store, AMO, successful SC, byte and half
       store from hart 1 and by host word and byte writes. It survives a write to the next
       word, a write to the same bank in another row and an LR from another hart. LR A, SC B,
       SC A fails
     - doc/interface.rst ordering rules
   * - waw
     - On one hart per tile, a remote load followed by a local load or an ALU write of the same
       register leaves the younger value, also after the remote response has arrived
     - Program, Spike commit logs
   * - lat_local
     - One hart alone loads from every bank with a dependent add. Load-to-use, counted as the
       port latency plus one, must be 2 to the own tile and 5 to another tile
     - Latency targets
   * - hammer
     - 16 harts on bank 5 with two loads in flight, amoadd, LR/SC, byte stores and full-word
       stores, and host FIXED bursts on the same bank. Every load, LR, SC and AMO must finish
       within 40 cycles (assertion), and the worst case is printed
     - Latency bound, model, Spike
   * - barrier
     - 16 harts meet 48 times at barriers 0 and 1 with staggered delays and wait in WFI. After
       each release the generation must have advanced (a stale event fails it). The release
       time of every waiting hart is printed and must be at most 4 cycles, and at least one
       release must land while a hart is entering WFI
     - doc/interface.rst barrier rules, latency target
   * - barrier_wfi
     - The last arrival at a barrier is swept over a range of delays until the release pulse
       reaches a hart in the first cycle its WFI waits in execute. The test fails unless that
       cycle was hit at least once, and every release must still come within 4 cycles
     - doc/interface.rst barrier rules, latency target
   * - barrier16
     - 16 harts pass barrier 0 128 times in a row, each pass joined by a BAR_ARRIVE write and
       left through WFI. One hart per pass holds back its arrival by a swept number of nops,
       and every hart waits a swept number of nops before its WFI. Every hart checks that the
       generation equals the pass number before it arrives and is exactly one more after its
       WFI. The test fails if a WFI is left with no release since the hart's arrival, if no
       release pulse reached a hart in the first cycle its WFI waits in execute, if a release
       takes more than 4 cycles, and through the watchdog if a release is lost
     - doc/interface.rst barrier rules, latency target
   * - lat_addr
     - One hart alone loads a pointer and uses it at once as the address of the next load, to
       its own tile and to another tile. The address-use latency must be 3 and 6 cycles
     - Latency figures of doc/interface.rst, Spike commit logs
   * - region_fence
     - A hart writes a region register, executes FENCE and accesses the region at once. The
       access must use the new mapping
     - doc/interface.rst bank mapping rules
   * - vec_random
     - Every hart runs a generated vector program (all Zve32x arithmetic classes, no vector
       loads or stores). Scalar commits and the final value of every vector register each
       instruction writes are compared with Spike
     - Spike commit logs
   * - vmem_smoke
     - Hart 0 copies 16 words with vle32.v and vse32.v at LMUL 4, then loads every third word
       with vlse32.v and four words in scrambled order with vluxei32.v. The program checks the
       copy and two elements itself, and the scalar commits and vector register writes are
       compared with Spike
     - Spike commit logs
   * - reset
     - Twice, reset is asserted while the hammer program, host bursts and refills are in flight
       on both ports. Every READY, VALID and interrupt output must stay low during reset and
       the two synchronizer cycles, the slave must accept a read (first round) or a write
       (second round) in the first cycle after that, registers return to reset values,
       scratchpad words written long before the reset survive, and the program then runs
       again to the model's image
     - doc/interface.rst reset rules, model
   * - reset_edge_ram
     - Five times, rst_n falls between clock edges (0.1, 0.3, 0.4, 0.7 and 0.9 of the period
       after a rising edge) while every hart loops over full-word stores, loads, halfword stores
       and amoadd.w on tagged words of all 32 banks and the host runs its bursts. Every READY,
       VALID and interrupt output must be low one time unit after the fall and at each edge in
       reset, the host access waiting at the release must be taken in the first cycle after
       it, the loaded rows and 1024 words nobody writes must be unchanged, every written word
       must keep its tag with a count no higher than the harts can have reached, and no AMO
       count may fall
     - doc/interface.rst reset rules, tags written by the host
   * - fencei
     - A next-line prefetch is held in the memory model while the line is rewritten and the hart
       executes FENCE.I. The stale data returns after the FENCE.I, and the new code must run.
       The program first runs the same lines once without the miss, because any later miss
       would queue behind the held read on the tile's AXI ID
     - Program
   * - refill_err
     - Hart 0 jumps into a line answered with SLVERR and hart 1 into one answered with DECERR.
       Both must take an instruction access fault at that address
     - Privileged specification
   * - buserr
     - A load of a word with two flipped bits raises the bus-error interrupt (mip bit 16) with
       BUSERR_ADDR, BUSERR_HART and ERR_STATUS set, and a single flipped bit is corrected with
       no interrupt
     - doc/interface.rst SECDED rules
   * - irq_ext
     - Harts 0 and 9 take a machine external interrupt from their own line, and a WFI wakes on
       the pending line with mstatus.MIE clear
     - Privileged specification
   * - event
     - A token goes eight times round the 16 harts. Each hart waits in WFI for an EVENT_SEND
       pulse from the previous hart and checks the token value it was sent
     - Program
   * - timer
     - Every hart takes a machine timer interrupt from its own mtimecmp, checks mtime in the
       handler, then takes a software interrupt raised through its MSIP
     - Privileged specification, doc/interface.rst tri_sync registers
   * - secded
     - From the host: a corrected data bit and check bit, counters, ERR_STATUS W1C,
       ECC_LAST_ADDR and irq_host_err, a newer write not overwritten after a correction, SLVERR
       on a double-bit word, a byte write over it answered SLVERR and leaving it uncorrectable,
       and a full write clearing it
     - doc/interface.rst SECDED rules, model for the banks
   * - dma_mixed
     - Both channels run chains of 1D and 2D descriptors in both directions (any byte
       alignment, negative source and destination strides, a row across a 4 KiB page) while
       16 harts run a scalar load and store kernel. Scratchpad words, external words,
       DESC_STATUS words and the channel registers are compared, and the worst scalar latency
       is printed
     - Model
   * - dma_hammer
     - The hammer program on bank 5 with host FIXED bursts on that bank, while channel 0
       writes one word of bank 5 per row from external memory and channel 1 reads one word of
       bank 5 per row out to it. Every load, LR, SC and AMO must finish within 40 cycles
     - Model, latency bound
   * - dma_accept
     - Both channels move four blocks of 8 by 16 access units (128 contiguous bytes each, rows
       of 1 KiB) into the scratchpad with 2D descriptors while the 16 harts run the
       interpolation kernel of ``kernel.S`` over and over (``dma_vkernel.S``), meeting at
       tri_sync barriers in WFI. The chains start once every hart has finished its first
       kernel call. The read bandwidth is printed
       against 90 % and the worst scalar latency against 40 cycles (assertion) in the same
       run, and the kernel's output is compared with NumPy. The quad monitor prints the
       departure rate, the fraction of cycles with a quad waiting in which one leaves. The
       memory model runs without its random R stall, which alone would keep the channel below
       90 %. The build without vector units runs the scalar kernel (``dma_kernel.S``) instead
       and prints so in its ``WORKLOAD`` line
     - Model, NumPy reference, bandwidth and latency targets
   * - dma_accept_spin
     - dma_accept with the spinning programs (``dma_vkernel_spin.S`` over ``kernel_spin.S``),
       whose barriers poll a scratchpad word. The data, the kernel's output and the latency
       bound are checked as in dma_accept, and the read bandwidth and the departure rate are
       printed without a target (``+bandwidth_report``)
     - Model, NumPy reference, latency target
   * - dma_raster
     - Each channel moves 1024 aligned 16-byte pieces of raster lines (one-beat bursts). The
       read bandwidth is printed against the bound 16 / (120 + 1) of the DMA specification
     - Model, bandwidth bound
   * - dma_abort_ecc
     - Channel 0 has reads held in memory while 15 harts keep bank 5 busy with loads. Hart 0
       loads a bank 5 word with a single-bit error, which queues a correction, and then writes
       ABORT. The monitors print how many read bursts were held and how many banks held a
       queued correction when the abort was performed, and both must be non-zero. Every
       destination byte must hold its old or its new value, DESC_STATUS, STATUS and IRQ_STATUS
       must show ABORTED, the flipped word must read corrected, and the channel must then run
       a new chain
     - doc/interface.rst abort rules, model for the restart
   * - dma_spm_tiles
     - Channel 0 reads an 8 KiB row out of the scratchpad, whose quads go round the tiles two
       at a time, and channel 1 reads 16 rows of 1000 bytes at an odd address, both to
       external memory. In every tile t three harts run bursts of 32, 16 and 8 scalar loads on
       the lane 0, 1 and 2 banks of quad group 2t, and the fourth runs none. Barrier 0 starts
       the bursts of all 16 harts in the same cycle, so the lane 0 banks of the four tiles
       free together and inside a tile the lane 2, 1 and 0 banks free in turn
       (``dma_tiles.S``). The quad monitor must see read quads whose four words came back in
       reverse lane order and cycles with read responses from all four tiles, and prints both
       counts with the word latencies of every channel, tile and lane. External words and the
       channel registers are compared
     - Model, quad monitor
   * - dma_err_window
     - Channel 0 runs D1, D2 and D3 from the scratchpad to external memory. The memory holds
       the B of D1's last burst, answered with SLVERR, until D2 has write bursts accepted on
       the same ID and D3 has been read. D1 must end with WR_SLVERR, D2 with ABORTED, D3 must
       keep its words and its status word and write nothing, and STATUS, CUR_DESC and
       IRQ_STATUS must show WR_SLVERR on D2. D1's last burst and D2's bytes may be old or new
     - Model (statuses in chain order), doc/interface.rst outcome rules
   * - dma_abort_window
     - The same window, with ABORT written before the held B is let go with OKAY. D1 must end
       with OK (with its DONE interrupt), D2 with ABORTED and D3 untouched, and the channel
       with ABORTED
     - Model (statuses in chain order), doc/interface.rst outcome rules
   * - dma_self_chain
     - A descriptor copies 16 rows of 32 bytes from external memory into the scratchpad, and
       its last row is its own next descriptor. The old next descriptor names another
       transfer. The chain must go on with the fresh descriptor, whose 2D transfer at odd
       alignment must land, and the old one's destination must stay as it was
     - Model (descriptor read after the write, as the read-ahead rules give)
   * - dma_ring
     - A ring of two: D1 copies data and links to D2, D2 writes a new D1 (words 0 to 6) over
       the old one and links back to it. The chain must run D1, D2 and the new D1, which ends
       it, with both status words OK and the DONE interrupt of the new D1
     - Model (second pass read after D2's writes and D1's status write)
   * - dma_abort_held
     - Every hart loads bank 6 with scalar loads (``dma_held.S``) while channel 0 writes
       64 rows of 16 bytes into the quads of banks 4 to 7, with D2 read ahead. ABORT is
       written once a quad of the channel has waited 8 cycles for its lanes. When the error
       interrupt rises no word of the channel may be in flight. The destination words are then
       rewritten by the host and must keep the new value 2,000 cycles later. D1 must end
       ABORTED with every destination byte old or new, and D2 must keep its words
     - Model (abort with writes still to issue), doc/interface.rst abort rules
   * - dma_error_held
     - The same harts, while both channels write 16 rows into the quads of banks 4 to 7. On
       channel 0 the first read burst of D2, read ahead, returns SLVERR, and it must arrive
       while a quad of the channel waits for its lanes. On channel 1 D2 has no rows. D1 must
       end OK, D2 with RD_SLVERR or BAD_DESC, and D3 must keep its words
     - Model, doc/interface.rst outcome rules
   * - dma_bank_tier
     - Channel 0 writes 128 rows of 16 bytes and channel 1 reads 128, every row on the quad
       of banks 4 to 7, while every hart's vector unit streams strided loads down one of those
       banks and sums them (``dma_vstream.S``). The bulk wait monitor prints the worst wait of
       the heads below the system node lane against 860 ready cycles and of the system node
       lane against 81 (``interface.rst``, Latency bound), and the run fails if either is
       passed or the lane never met a waiting lower head. The harts are compared with Spike
       commit by commit, vector register writes included
     - Model, Spike, bulk wait bounds
   * - kernel
     - The 16 harts run the 8-tap interpolation kernel of ``kernel.rst`` on a generated
       71x71 input. Every output word is compared, and the pass times and the MAC rate are
       printed against 60% of the peak. ``+kernel_trace`` adds the class of every cycle of
       each hart's vector unit per pass (``kernel.rst``, Rate), and a cycle without a class
       fails the case. Its spinning form (``kernel_spin.S``) runs on Spike in
       ``make top-spike``, since Spike has no tri_sync
     - NumPy reference (``dv/scripts/kernel_ref.py``), rate target

Vector loads and stores
-----------------------

These tests need tri_vlsu in the tile. Programs that Spike can follow are compared with it
commit by commit, vector register writes included. Spike runs from debug commands and logs
no exception lines. It logs a vector memory instruction that faults, with its elements
before the fault, as the design's commit monitor does, so ``tri_spike.py`` drops the
design's trap entries (and makes a trap entry at such an instruction into its commit when
the design did not log one), and the handler's own commits (mcause, mtval, vstart)
stand for the trap. The vector write log of a faulting instruction is compared when the design
logs one, and otherwise its elements only update the reference copy of the register file.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Expected values from
   * - vec_mem
     - Every hart runs a program of ``gen_vec.py --top --mem`` (seed 1, 400 items) in a 2 KiB
       data area of its own. The forms are unit-stride, strided (zero, negative and 128-byte
       strides included), ordered and unordered indexed with 8, 16 and 32-bit indices, segment
       loads and stores with 2 to 8 fields in all three forms, vlm.v and vsm.v, whole-register
       loads and stores and fault-only-first loads. The program starts with each of these 40
       forms of load or store, masked and unmasked, and the main forms at each of the 15 legal
       SEW and LMUL pairs, then mixes random accesses with the arithmetic items, with repeated
       indices and scalar loads and stores of the words just accessed. The area is read back
       with scalar loads at the end
     - Spike commit logs, vector register writes
   * - vidx_bank
     - Every hart gathers 32 words of its own that all lie in bank 7 with vluxei32.v and a
       masked vloxei32.v, their upper halves with vluxei16.v and bytes of two rows with
       vloxei8.v, and stores them elsewhere
     - Spike commit logs, model
   * - vregion
     - Two adjacent 2D regions (pitches 512 and 32 bytes) are set before the start. Unit-stride,
       strided, byte and indexed loads and stores each cross a region boundary (into region 0,
       from region 0 to region 1, out of region 1) inside one access. The words are written
       with scalar stores first and read back with scalar loads and by the host
     - Spike commit logs, model (words placed through the regions)
   * - vseg_fault
     - In user mode PMP entry 0 denies 32 bytes inside the range of a vlseg4e32.v whose first
       and last bytes are granted. The load faults on field 2 of segment 3, the handler opens
       the hole and the load resumes from vstart 3. A vle32ff.v stops at the hole with vl 8, a
       vssseg2e16.v faults at segment 5 and resumes, and a vlse32.v whose stride of
       0x8000_0000 wraps element 1 out of the window faults at element 1
     - Spike commit logs (cause, mtval and vstart in the handler), model
   * - vamo_fault
     - Every hart, in user mode, runs eight rounds of a vlseg2e32.v that faults on a PMP hole
       at segment 5 followed by amoadd.w on a shared counter. The counter must end at 128 and
       each hart must count eight faults
     - Model, Spike commit logs
   * - vorder_pair
     - Hart 0 runs ``vse32.v v8,(a0); lw t0,0(a1)``,
       ``vsoxei32.v v8,(a0),v4; vmv.v.i v4,0; lw t0,0(a1)``, ``vle32.v v16,(a0); sw t1,0(a1)``
       and ``vle32.v v16,(a0); amoadd.w t2,t1,(a1)`` with a1 inside and outside the access
       (for the indexed store, a1 = a0 overlaps only the zeroed indices), then ``vse32.v v8``
       followed by ``vmv.v.i v8,0`` and ``vle32.v v8`` followed by ``vadd.vv v8``, while harts
       1 to 15 keep banks 8 to 15 busy
     - Spike commit logs
   * - vrelease
     - Hart 0 writes a buffer in bank 5 with vsse32.v and releases it with amoswap.w.rl, six
       times, while 14 harts keep bank 5 busy. Hart 1 takes each flag value with amoor.w.aq
       and must read the new buffer
     - Program, model
   * - vhammer
     - The bank 5 hammer with host bursts, every hart adding a strided load and a strided
       store in bank 5 each round. Hart 0 runs vlse32.v over bank 5 and then lw from bank 20.
       Hart 1 runs vsuxei32.v of 32 words into bank 5, then lw from bank 20 and
       amoadd.w.aqrl. Every scalar load, LR, SC and AMO must finish within 40 cycles of its
       presentation (assertion), the worst is printed, and the two harts print their worst
       time from issue to result (``ORDER`` lines), which for the AMO includes its ordering
       wait
     - Model, latency bound
   * - vdma_hammer
     - The vhammer program (built with ``WITH_DMA``) and host bursts, while channel 0 writes
       one word of bank 5 per row from external memory and channel 1 reads one word of bank 5
       per row out to it, four chains of 150 rows each. Each hart waits for the stop word
       after its 40 rounds, and harts 0 and 1 print the cycle their last round ended. The
       latency assertion, the printed worst case and the ``ORDER`` lines are those of
       vhammer, and scratchpad words, external words and the channel registers are compared
     - Model (vhammer list and the DMA chains), latency bound
   * - vgather_load
     - Hart 0 runs vrgather.vv at SEW 8 with LMUL 8 and 1, every destination register reading
       only the first source register, and then vle8.v into the source group. Every gathered
       byte must be an old source byte, and the new data must land
     - Program, Spike commit logs

   * - vbuserr_fast
     - Hart 0 in M mode with every PMP entry off runs a vle32.v of eight words that passes the
       fast check, with a double-bit error injected into element 3. The error must come as
       the bus-error interrupt (mip bit 16) with BUSERR_ADDR and BUSERR_HART set, vstart must
       read 0 in the handler and after it, no synchronous trap may be taken, and the other
       seven elements must hold their words
     - doc/interface.rst vector memory and SECDED rules
   * - vfast_hold
     - Hart 0 times ``rdcycle; vle32.v; four addi; rdcycle`` against the same lines with
       vadd.vv in place of the load, the lowest of eight passes, in M mode with every PMP entry
       off and in U mode under one granting NAPOT entry, and the same for vluxei32.v. The
       retirement holds are printed (``ORDER`` lines), the fast-checked load must hold nothing
       and the indexed load must show a hold
     - Fast check rules of doc/interface.rst and doc/core.rst
   * - vreuse_seq
     - Every hart runs ``vle32 v4; vse32 v4; vle32 v4; vadd.vv v8,v4,v4`` at LMUL 1 and 4,
       then the same group loaded, stored and loaded again with a multiply, a slide, an add
       or a widening multiply-add between, four loads of one group followed by its store,
       stores and loads alternating on one address, strided and indexed accesses with the
       index group rewritten between, and segment loads and stores of the same groups, at e32,
       e16 and e8
     - Spike commit logs, vector register writes
   * - vreuse1 to vreuse3
     - Every hart runs a program of ``dv/tests/gen/gen_vreuse.py`` (seeds 1 to 3, 120
       patterns each) in a 2 KiB data area of its own. Each pattern keeps to three register
       groups of the current vtype (SEW 8 to 32, LMUL 1/2 to 8, vl from 0 to VLMAX, a new one
       every eight patterns): a load, store and load of one group followed by a reader, a load,
       multiply or slide, store and load of one group, three to six loads and stores of one
       group back to back, or a random mix. The accesses start from ten base offsets, so they
       overlap, and take every form (unit-stride, strided, indexed with the index group among
       the three, two-field segments, fault-only-first, whole-register and mask), a quarter of
       them masked. Every register and the area are read back at the end
     - Spike commit logs, vector register writes
   * - vend_early
     - Hart 0 in user mode, with a PMP hole that forces the element-by-element check. A
       vlseg2e32.v faults at element 5 and is resumed from vstart 5, twice more it is skipped,
       a vssseg2e32.v faults at element 5 and is skipped, and a vluxei32.v faults at element 5
       and is resumed. Fault-only-first loads are trimmed to 8 (e32), 2 (e8, masked) and 4
       (vlseg2e16ff.v) elements, loads, stores and a fault-only-first load run at vl 0, and
       loads and a masked store leave tail and masked-off registers. Each access is followed
       at once by a writer and a reader of the registers it left unwritten, at the full vl.
       The program checks the five faults' vstart
     - Spike commit logs, vector register writes
   * - vidx_hammer
     - Hart 1 times ``fence; csrr t0, mcycle; <vector instructions>; <scalar access>; [add];
       csrr t1, mcycle`` in eighteen forms. Forms 1 to 6 access rows 0 to 31 of bank 5:
       ``vsuxei32.v`` then lw and add, ``vluxei32.v`` then sw or amoadd.w, ``vsse32.v`` whose
       rows 0 to 15 lie under a locked PMP entry, so that it fails the fast check, then lw,
       ``vsuxei32.v`` faulting at element 20 up to the trap handler, and ``vle32ff.v`` of row 0,
       whose word 5 is in bank 5, then lw. Forms 7 to 11 start with a ``vsse32.v`` of rows 32
       to 63 of bank 5, which passes the fast check, and put element-checked accesses to idle
       banks behind it: ``vsuxei32.v`` into bank 6 then lw, the same faulting at element 20
       up to the trap handler, ``vle32ff.v`` that the register block trims to vl 8 then
       ``csrr`` of vl, a fast-checked ``vle32.v`` and then the ``vsuxei32.v`` and lw, and two
       indexed stores into banks 6 and 7 then lw of a bank 6 word that the first does not
       write (and, untimed, of one it does). Forms 12 to 15 start with a ``vlse32.v`` of rows
       32 to 63 of bank 5, which passes the fast check, and keep a ``vsuxei32.v`` into bank 6
       waiting in tri_vec's queue behind an instruction held at issue by a unit that waits
       for the loaded registers: ``vadd.vi`` behind ``vadd.vv`` in the ALU, three ``vmul.vx``
       behind a fourth in the multiply-divide sequencer, and ``vslidedown.vi`` behind
       ``vslideup.vi`` in the permutation unit, each followed by lw, and the ALU form again
       followed by sw. No form waits for a tag. The core keeps at most three memory
       instructions pending ahead of the indexed store, and each unit holds one waiting
       instruction, so at most six of the eight tags can wait for the load. Form 16 puts four
       ``vadd.vi`` in tri_vec's queue, which hold every dispatch credit, form 17 puts four
       ``vlse32.v`` ahead of the ``vsuxei32.v``, which as the fifth pending memory instruction
       waits in execute until the first is done, and form 18 loads bank 6, bank 5 and bank 6
       again before indexed stores into banks 6 and 7, the second of which takes the pending
       entry that the first load frees. It runs each form first with
       the other harts parked at barrier 0, then 800 cycles after they start hammering bank 5
       with pairs of lw, and prints the worst of both (``LATENCY`` lines). The hammered worst
       of the forms ending in a scalar access must stay within the idle worst plus the
       40-cycle load bound, and that of the faulting, trimming and fault-only-first forms
       within the idle worst plus 4 cycles, because the check report releases the load, takes
       the trap or sets vl before the hammered bank grants anything. The loaded words, the
       gathered rows, the AMO's old value, vl and the loaded elements after both
       fault-only-first loads, vstart, mtval and mepc at both faults, the rows stored before
       them, the strided loads of forms 12 to 15 and the sums, products and slides made from
       them are checked. Form 17 is measured against no bound
     - doc/interface.rst vector memory rules and latency bound, model

All eighteen are in the default build's top-level list, and vmem_smoke, vidx_bank, vregion,
vseg_fault, vbuserr_fast, vend_early, vreuse3 and vidx_hammer are in its CI set (Running). Every program except vdma_hammer, which waits
for the testbench's stop word, vidx_hammer, which needs the barriers of tri_sync, vbuserr_fast,
which needs the testbench's injection, and vfast_hold, whose figures are cycle counts, was also
run on Spike alone (16 harts where the test uses 16),
and vidx_bank, vregion, vseg_fault, vamo_fault and vrelease are in
``make -f dv/top.mk top-spike``, where Spike's final words match the model's image.

On the cluster with tri_vlsu in every tile (seed 1) every test of the table passes in
``make test-top``, with the Spike comparison where the table gives one. In vhammer the worst
scalar load or AMO took 32 cycles from presentation. Hart 0's lw behind its vlse32.v took at
most 192 cycles from the vlse32.v's issue, and hart 1's amoadd.w.aqrl at most 40 cycles from
its own issue (ordering wait and AMO) and 480 from the vsuxei32.v's issue. In vdma_hammer
the channels started at cycle 11,115 with the harts and were seen idle at cycles 25,524 and
25,828, while the hammer rounds ended at cycle 22,773 on hart 0 and 29,705 on hart 1. The
worst scalar load or AMO took 30 cycles from presentation, hart 0's lw at most 196 cycles
from the vlse32.v's issue, and hart 1's amoadd.w.aqrl at most 76 cycles from its own issue
and 500 from the vsuxei32.v's issue. With seed 2, on the build before the host transactions
moved into the testbench package, the worst case was 32 cycles. An earlier run stopped
vec_mem on the bound checker of the response side of tri_vlsu (a_alloc_bytes) at a masked
vse8.v, before the unit's byte count of packed stores was fixed.

``make test-top-vec-long`` runs the generator on 12 more seeds with 1500 items each
(``TOP_VEC_LONG_SEEDS``, ``TOP_VEC_LONG_LENGTH``) and compares each run with Spike. It is not part
of CI. The core testbench cannot run these programs, because its hart has tri_vec with idle
load-store ports and ``ENABLE_VLSU`` at 0, so vector loads and stores are compared at the top
level only.

External debug
--------------

The debug tests drive the debug module through the host port with a debugger model
(``dv/tb/tb_debug.svh``). Its tasks write and read DMI registers at window offset 0x8_3000, halt
and resume harts by hartsel or through hawindow, run Access Register commands and program
buffers, and make system bus accesses. The cases were written from ``interface.rst``, not from
the RTL, except the dbgc cases. Those were written with the RTL open, to reach the cover points
of the debug logic that the other cases left without a hit.

.. list-table::
   :header-rows: 1

   * - Group
     - Cases
     - Checks
   * - Halt and resume
     - dbg_halt_scalar, dbg_halt_vector, dbg_halt_all, dbg_halt_all_vector
     - Halts at seeded random times of Spike-compared scalar and vector programs without
       tri_sync waits, one hart by hartsel or all 16 through hawindow. At each halt minstret
       and the GPRs read by abstract commands are logged, and ``tri_spike.py --halt-log``
       compares them with Spike's state after that many commits. The commit logs of the
       resumed programs are compared with Spike as usual
   * - Abstract commands
     - dbg_abstract, dbg_smoke
     - Every GPR read and written, legal, read-only and nonexistent CSRs and dscratch0 and
       dscratch1 with every GPR compared before and after, aarsize, cmdtype and regno errors,
       busy, commands to running, resuming and nonexistent harts, postincrement with
       abstractauto streaming, and the constant fields
   * - Step, triggers, ebreak
     - dbgt_step, dbgt_trig, dbgt_trig_self, dbgt_ebreak, dbgt_swbp
     - Steps over a remote load, a branch, an AMO, an ecall, a vector load, a WFI with its
       barrier partner halted and a pending interrupt with stepie 0 and 1, each dpc against
       Spike's next PC (``dv/scripts/dbgt_steps.py``); action-1 triggers on execute, load,
       store and AMO addresses with equal, NAPOT and chained matches and memory read back
       unchanged; a program with its own action-0 triggers compared with Spike; ebreak in M
       and U mode; a software breakpoint patched and restored by system bus access
   * - System bus and program buffer
     - dbgt_sba, dbgt_sba_err, dbgt_progbuf, dbgt_pbvec, dbgt_pberr, dbgt_autoexec
     - Every size at every byte offset, autoincrement and read-on-data streams, busy,
       alignment, size, SLVERR and DECERR errors; program buffers that load, store, branch and
       run vector instructions; a faulting vector access and error responses in the program
       buffer; abstractauto on data1 and progbuf
   * - Corners and debug reset
     - dbgr_trap, dbgr_irq, dbgr_trigger, dbgr_loads, dbgr_divide, dbgr_vector,
       dbgr_requests, dbgr_kernel_wfi, dbgr_dmactive, dbgr_dmactive_vector, dbgr_reset_held,
       dbgr_reset_pulse, dbgr_reset_halt, dbgr_reset_edge, dbgr_step
     - haltreq swept across the cycle of a trap, an interrupt and a trigger; halts with loads
       outstanding, during a divide and with a trapping indexed vector load in flight; a
       halt in WFI inside the kernel's barrier loop with the kernel still equal to NumPy;
       dmactive dropped during program-buffer loads; the debug reset held, as a one-cycle
       pulse in mid-traffic, with halt on reset and at its first cycle; a step in the build
       without vector units
   * - Coverage closure
     - dbgc_cancel, dbgc_reset_command
     - A command dropped before its start by dmactive 0 and by ndmreset 1 in the next cycle
       (one WRAP burst from abstractcs writes command and then dmcontrol), with x31 unchanged,
       cmderr 4 for the debug reset and a halt on reset at BOOT_ADDR; a halt of a hart still
       waiting for its FETCH_EN bit; dmactive 0 behind a system bus read; ndmreset during
       scalar and vector program-buffer loops, with cmderr 4 and busy falling only after the
       hart has stopped

``make unit-dbg`` tests tri_dbg alone against a model of 16 harts behind the link with its
fixed delays and an AXI responder on the system bus port, and ``make unit-trig`` tests
tri_core_trig against a model of the trigger rules with 200,000 random cycles. The core
testbench has its own debug module model (``dv/unit/core/tb_debug_model.svh``), which halts,
reads and steps random programs in ``test-core`` and compares each halt with Spike.

Of the debug cases, dbgr_reset_edge fails and is listed in ``dv/known_failures.txt``. Its two
halts on nops, which calibrate haltreq's delay at the core, disagree by two cycles when harts 0
to 3 share the tile cache, because fetch stalls break the one-nop-per-cycle spacing that the
calibration assumes. Its checks of the debug reset pass. The earlier failures were traced as
follows:

- dbgt_pberr was a design fault. Program-buffer reads of words with ECC errors were reported
  to tri_ctrl, and requests now carry the debug marker.
- dbgt_pbvec wrote vstart on a fault in debug mode (fixed in tri_core_vcfg). Its expectation
  that the elements before the fault stay unchanged went beyond the specification, which now
  allows them to be written, and the vector write log left the program buffer's vector
  instructions in (fixed in the monitor).
- dbgr_divide expected a halted divide to complete, and the specification abandons it.
- dbgr_irq calibrated on the wrong trap, and dbgr_requests read a mailbox before its hart had
  finished.
- dbgr_reset_held, dbgr_reset_pulse and dbgr_reset_halt selected hart 0 beside the window,
  checked the first instruction before its fetch, and started their watch late. The core
  checker also rejected a fetch in the cycle of a hart's resume acknowledgement.

DMA unit testbench
------------------

``make unit-dma`` builds ``dv/unit/dma/tb_dma`` around tri_dma alone. The project's AXI
memory model (120-cycle latency, random backpressure, SLVERR and DECERR windows) sits behind a
stand-in for the AXI master, which arbitrates the two AR requests round-robin and registers R
and B once. AR and AW are granted into register slices, as in the master. A bank-side model stands in
for the host path, the network and the banks. It
grants a quad only when every bank named has one of its four credits and no host word uses
its lanes, buffers the words per bank, serves them in order after random delays, returns
credits, and keeps uncorrectable words. Host reads take lanes and credits ahead of the DMA, and
their responses reach the DMA as stray responses.

A reference model in the testbench walks each chain over copies of both memories from the
descriptor, status and error rules of ``interface.rst``. After a chain the testbench compares
every scratchpad and external byte the model knows, applies the outcome rules to the
destination bytes of a descriptor that ended with an error or an abort, and checks DESC_STATUS,
STATUS, CUR_DESC, IRQ_STATUS, both interrupt lines and that nothing of the channel is left in
flight. Monitors check the burst shape (16-byte aligned, at most 16 beats, inside 256 bytes),
at most 16 read and 8 write bursts in flight, at most 128 read beats per channel, write strobes
and byte enables only on destination bytes, the lane and tile of every quad word, no AR or AW
first presented more than one cycle after an abort is performed, AR, AW and W unchanged until
they are taken, one channel at a time on AR, and quiet outputs in reset. The bound checker of tri_dma runs in the same testbench.

.. list-table:: Cases
   :header-rows: 1

   * - Case
     - Checks
   * - registers
     - Reset values, field masks, byte enables, CTRL reading 0, ABORT while idle, reserved words
   * - align_to_spm, align_to_ext
     - All 256 source and destination alignments, rows of 1 to 70 bytes, chains of 16
   * - lengths_to_spm, lengths_to_ext
     - Rows of 1 to 6000 bytes starting just below a 4 KiB page
   * - stride_2d_to_spm, stride_2d_to_ext
     - Positive, negative, zero and smaller-than-row strides on either side
   * - region
     - A 2D region on the scratchpad side, written and read back through the DMA
   * - both_channels, slow_banks
     - Random chains on both channels at once, then with slow banks, late credits, heavy host
       use of the lanes and 50 % AXI stall
   * - bandwidth
     - The acceptance workload of dma_accept on both channels, with the memory's random R stall
       off. The read bandwidth (beats over cycles from the first AR to the last R beat) is
       printed and must reach 90 %
   * - rd_slverr, rd_decerr, wr_slverr, wr_decerr
     - An AXI error in the third row of a 2D descriptor, its code, the outcome rule and the
       chain not followed
   * - spm_err_read, spm_err_write, spm_err_desc
     - An uncorrectable source word, a sub-word write onto an uncorrectable word, and an
       uncorrectable descriptor word, each giving SPM_ERR
   * - bad_desc
     - Each BAD_DESC rule after a good descriptor, and the largest legal range
   * - check_time
     - A bad descriptor, an uncorrectable descriptor word and an abort during the fetch, with
       the banks answering in order: the status write is presented exactly the check time of
       ``interface.rst`` after the last descriptor word returns
   * - abort_to_spm, abort_to_ext
     - Six aborts per direction at random points of a four-descriptor chain, then a new start
   * - abort_at_status
     - An abort one to four cycles after the status write of the first or the last descriptor
       of a chain is granted, with slow acknowledges: that descriptor keeps OK, the chain is not
       followed, and the channel ends with ABORTED
   * - start_busy, reset_mid_transfer
     - START while busy ignored; reset under traffic on both channels, then new chains
   * - abort_rounds_to_ext
     - Eight aborts of a chain to external memory from a fixed seed whose eighth abort once
       left the channel busy, because zero-strobe W beats were not counted as sent
   * - quad_rate_free_lanes
     - One channel moves 8 rows of 4 KiB, aligned, from a memory with a 16-cycle latency
       with every lane free. The quads of the channel over the cycles from its first quad to
       its last are printed and must reach 90 %
   * - prefetch_rd_error_tail, prefetch_bad_desc_tail
     - D1's last quad waits for bank 30, whose credits are held for 1,500 cycles, while D2,
       read ahead, gets SLVERR on its first read burst (which must arrive before the held
       quad leaves) or fails its check. D1 must end OK, D2 with its own code, and D3 must not
       start
   * - chain_writes_d3
     - D1 copies a fresh D3 from external memory over the old one and D2 is short. D3 must
       be read after D1's status write and move its own rows
   * - reset_first_cycle
     - No output high in the first cycle of any reset of the run

``make unit-dma-long`` runs seeds 1 to 8 with 20 abort points per direction and four rounds of
random chains. It is not part of CI.

Running
-------

``make -f dv/top.mk test-top`` builds the programs, the expectation files and the testbench
under ``build/top`` and runs every test in its own simulation, ``JOBS`` of them at a time
(``dv/scripts/run_top.sh``). Each run writes ``build/top/<test>.log``, and once all have ended
the make target prints, in list order, one ``CASE <test>: PASS`` or ``FAIL`` line per test with
its latency and barrier figures, and a closing line ``top: N passed, M failed``.
``TESTS="smoke order"`` selects tests and ``SEED=n`` changes every random stream. A test that
does not print its PASS line, ends early, or hits the watchdog counts as failed.

CI runs only the 52 cases of ``TOP_CI`` (``dv/top.mk``) in the default build, because the two
cluster builds with all 137 top-level cases take CI far past its 90 minutes on two CPUs. The set
measures every latency, bandwidth and rate target of the requirements, runs their corner cases,
the reset, error and ECC cases, the regression cases of the load-store unit, one generated vector
program (vreuse3) and a debug case for each debug function with a cover point. With the unit and
core testbenches it reached the same coverage as all 97 cases of the default build when the set
was chosen: 100.0 % of 1,484 lines, 99.6 % of 2,248 branches and every cover point, which we
computed by running ``dv/coverage/report.sh`` over the data files of a full run (unit and core
data of 725844e, top-level data of 4b5f2cc). On 18cf55d, with the checks ahead of older
accesses, the CI run reaches 99.9 % of 1,511 lines, 99.5 % of 2,328 branches and all 131
cover points, and on 237d2fe, with the hand-over at queue entry, 99.9 % of 1,514 lines,
99.5 % of 2,340 branches and all 133 cover points. The full set was not measured. ``make
test-top-long`` runs the other 45 cases of the default build, and ``make test-top-minimal``
every case of the build without vector units, SECDED and PMP, both outside CI. CI still lints
and elaborates that build. ``make test-top-long JOBS=2`` passed all 45 cases on 1f20383, and
``make test-top-minimal JOBS=2`` all 40 cases on 2663ef9.

``TOP_CONFIG=minimal`` builds the cluster without vector units, SECDED and PMP into
``build/top-minimal`` and runs every test that does not inject ECC errors.

``make -f dv/top.mk top-spike`` runs the Spike cross-check. It needs ``spike`` and ``dtc`` on the
path.

Results
-------

With seed 1 on the default build every test in the table passes, and on the build without
vector units, SECDED and PMP every test that does not inject ECC errors passes, as ``make
test`` runs them in CI. The measured figures of the current tree, from ``.ci/run`` on
f2c3b1b and again identical on e0db52d and c4f1f76 (every latency, rate and quad line of the
top-level case logs compared), are:

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
   * - Load-to-use, own tile (lat_local)
     - 2 cycles
     - 2 cycles
   * - Load-to-use, another tile (lat_local)
     - 5 cycles
     - 5 cycles
   * - Worst scalar load, LR, SC or AMO under the bank 5 hammer (hammer)
     - 32 cycles
     - 40 cycles
   * - Barrier release after the last arrival (barrier, 664 waiting WFIs)
     - 4 cycles
     - 4 cycles
   * - Barrier release after the last arrival, 16 harts through one barrier 128 times
       (barrier16, 1,652 waiting WFIs, 46 pulses in the first cycle of a waiting WFI)
     - 4 cycles
     - 4 cycles
   * - DMA read bandwidth, both channels, 8x8 access units, 16 harts running the
       interpolation kernel with tri_sync barriers (dma_accept)
     - 96.9 %
     - 90 %
   * - Worst scalar load or AMO in the same run (dma_accept)
     - 22 cycles
     - 40 cycles
   * - The same with the kernel's barriers polling a scratchpad word (dma_accept_spin)
     - 85.7 %, quads left in 86.9 % of the cycles with one waiting, worst scalar load or AMO
       26 cycles
     - none
   * - DMA read bandwidth, 16-byte raster rows (dma_raster)
     - 12.4 %
     - at most 13 %
   * - Worst scalar load or AMO with both channels on bank 5 (dma_hammer)
     - 32 cycles
     - 40 cycles
   * - Read quads in reverse lane order / cycles with one channel's read responses from all
       four tiles (dma_spm_tiles, seed 1)
     - 100 of 1,524 / 35 (6 and 29 on the two channels)
     - at least 1 / at least 1
   * - Interpolation kernel MAC rate on warm instruction caches (kernel, outputs match NumPy)
     - 60.9 %
     - 60 %
   * - The same at 8 code placements and 6 seeds from random initial state (``make
       kernel-sweep``, not in CI, on 15b77a4, ``doc/kernel.rst``)
     - 57.5 % to 62.9 %, 5 of 48 runs below the target
     - 60 %
   * - Load or store whose address is the value just loaded, own tile / another tile
       (lat_addr)
     - 3 / 6 cycles
     - 3 / 6 cycles (specification)
   * - Worst scalar load or AMO, 16 harts and vector traffic from every hart on one bank
       (vhammer)
     - 34 cycles
     - 40 cycles
   * - The same with both DMA channels on that bank (vdma_hammer)
     - 32 cycles
     - 40 cycles
   * - Random programs with every vector load and store form on 16 harts (vec_mem)
     - match Spike commit by commit, with vector register writes
     - match Spike
   * - Retirement hold of a fast-checked vle32.v, M mode with PMP off / U mode under a PMP
       entry (vfast_hold)
     - 0 / 0 cycles
     - 0 cycles
   * - DMA read bandwidth, 8x8 access units, 16 harts running a scalar kernel, build without
       vector units, SECDED and PMP (``make test-top-minimal``, dma_accept)
     - 97.7 %
     - 90 %

The unit and core testbenches of the same run gave these figures:

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
   * - Worst scalar latency under the crossbar and network hammers (``make unit-xbar``)
     - 35 cycles
     - 40 cycles
   * - Worst wait of a vector or link bulk head at a bank saturated by the system node lane,
       without / with a 16-hart load hammer (``make unit-xbar``)
     - 20 / 860 ready cycles
     - 20 / 860 ready cycles (specification)
   * - tri_vlsu against its reference model, every form, faults, probe, 16 tags and four
       instructions in flight (``make unit-vlsu``)
     - 1011 passed, 0 failed
     - no failure
   * - Retirement hold of a fast-checked vector access at core level, unit-stride in M mode
       with PMP off, with a locked entry, in U mode and with PMP built out / strided in U
       mode, with PMP built out and with the stride register just written (``make
       test-core``, vhold_mmode, vhold_locked, vhold_user, vhold_nopmp, vstride)
     - 0 / 0 cycles
     - 0 cycles
   * - DMA read bandwidth, both channels on 2D rows of 1 KiB, 120-cycle memory (``make
       unit-dma``, bandwidth)
     - 96.6 %
     - 90 %
   * - Quads leaving the staging buffer with the lanes always free, one channel (``make
       unit-dma``, quad_rate_free_lanes)
     - 97.3 % of cycles
     - a quad every cycle

The paragraphs below record how cases added with later changes behaved on the trees before
those changes, and the DMA figures of those trees.

The cases added for the descriptor read-ahead, the chain-order statuses and the fast check
in the core were first run with seed 1 on the RTL from before those changes, in which the DMA
reads no descriptor ahead and tri_vlsu runs the fast check. dma_self_chain, dma_ring and vbuserr_fast pass.
dma_err_window and dma_abort_window fail because D2 issues no write while D1's last B is
held, so the window is never reached. vfast_hold fails with a retirement hold of 11 cycles for
the fast-checked vle32.v in M mode and 10 in U mode (15 and 16 for vluxei32.v). dma_spm_tiles saw 1 quad in reverse
lane order (channel 1, 246 of 1010 quads out of lane order, none with seed 2) and no cycle
with read responses from all four tiles, since the channel reads about one quad every three
cycles. dma_accept
with the interpolation kernel reached 81.3 % against 90 %, with its kernel output equal to
NumPy's. dma_mixed,
dma_hammer, dma_abort_ecc, vhammer, vdma_hammer, vec_mem and the vector corner cases pass
with the new testbench, with the worst scalar load or AMO at 32 cycles in vhammer and 30 in
vdma_hammer. dma_accept on the build without vector units was not run with the new
testbench.

The same testbench was then run with seed 1 on a merge of the DMA changes (descriptor
read-ahead, chain-order statuses, staging macros) with the integrated core and load-store
changes (fast check in the core, overlapping vector memory instructions), taken before
they reached this tree.
dma_err_window and dma_abort_window pass there (D2 had two write bursts accepted and D3 was
read 32 cycles after D1's last burst was held), as do dma_self_chain, dma_ring,
vbuserr_fast, dma_mixed, dma_abort_ecc, dma_hammer (worst 32 cycles), vhammer (worst 32
cycles), vdma_hammer (worst 24 cycles), vec_mem and the vector corner cases (vidx_bank,
vregion, vseg_fault, vamo_fault, vorder_pair, vrelease, vmem_smoke). vfast_hold measured a hold of 1 cycle in M mode and 0 in U mode (16 and
17 for vluxei32.v) and fails on the M-mode cycle. The program now starts every timed pass on
a 32-byte fetch line, since the closing cycle read of the M-mode pass fell across one, and
with that change vfast_hold measures 0 cycles in both modes (17 for vluxei32.v) and passes
in ``make test``. dma_accept reached 82.6 % with a worst
scalar load of 25 cycles, and dma_spm_tiles again found 1 reversed quad and no cycle with
responses from all four tiles. Both were listed in ``dv/known_failures.txt``, and dma_spm_tiles
left the list when its hart program was rewritten (below).

The cases added for the per-word lanes, the drain rule and the bulk tiers were run with seed 1
on the RTL of this tree, before those changes. dma_abort_held passes: ABORT was performed with
a quad waiting and 4 words of the channel in flight, and none was left when the error interrupt
rose. dma_error_held failed in that run, because D2's read error arrived when no quad of D1
waited any more. It passes with the per-word lanes (below) and in every later CI run, and
``dv/known_failures.txt`` lists no case. dma_bank_tier matched the model with the worst
wait of a lower bulk head at 5 ready cycles and of the system node lane at 4 (1,197 system node
grants over a waiting lower head), and every hart matched Spike commit by commit. dma_accept
reached 80.9 % as before, with a worst scalar load of 22 cycles, and its departure rate was
82.1 % (8,216 of 10,004 cycles with a quad waiting). dma_mixed passes. In ``make unit-dma`` every new case passes, quad_rate_free_lanes with 97.3 % (2,051
quads in 2,107 cycles), and the bandwidth case now also prints the quads of each channel (4,108
in 8,753 and 8,418 cycles). On a merge with the per-word lanes and the bulk tiers, dma_error_held
and dma_abort_held pass at the top level, and dma_bank_tier was not run there. In ``make unit-dma`` on a merge with that
RTL the four new cases pass (quad_rate_free_lanes at 97.3 %), and the bandwidth case reaches
96.6 %.

dma_spm_tiles was then rewritten on this tree, with no change to the RTL or the DMA shapes. We
added word latency prints to the quad monitor (quad grant to bank response, per channel, tile
and lane), which is 7 cycles for a free bank. Vector loads cannot hold a bank against the DMA,
because the system node lane ranks above them, and bursts of 32-bit scalar loads barely did
either. A hart changes fetch lines every eight such loads and the four harts of a tile share
one cache port, so the bank was free every few cycles, the lane 0 words averaged at most 7.6
cycles and no quad came back reversed. Free-running bursts of compressed loads raised the lane
0 averages to 11 to 14 cycles and gave 33 reversed quads, but only one cycle with all four
tiles, because the bursts of different tiles ended at unrelated times. The harts now start
their bursts from barrier 0, which releases all 16 in the same cycle. With seed 1, ``make
test-top TESTS=dma_spm_tiles`` saw 97 of 1,524 read quads in reverse lane order (36 on channel
0, 61 on channel 1) and 37 cycles with read responses from all four tiles (12 and 25). Seeds 2
and 3 gave 96 and 98 reversed quads and 42 and 44 such cycles. The worst scalar load or AMO was
20 cycles with seed 1, 31 and 24 with seeds 2 and 3. A DMA word waited at most 32 cycles for a
lane 0 burst, below the age limit of 40, so no word takes a slot from a burst and the bursts of
the four tiles stay in step.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof in ``dv/formal`` and fails unless each one ends
in PASS within its time limit (``FORMAL_LIMIT``, 600 seconds per proof). A failed, undecided
or timed-out proof fails the target. Each proof folder holds its ``.sby`` file and an
environment module that drives the unit's inputs freely under the requester rules of the
specification (assumptions) and states the property as immediate assertions. The same properties are written as
concurrent assertions in the bound checkers named in the table, so the unit and top-level
simulations check them too.

The debug proofs (``dbg_*``) also hold a cover task, which ``make formal`` runs after the
proof tasks listed in the ``.sby`` file. Every cover statement of the environment must be reached within the cover depth,
so a property cannot pass only because its condition never arises. A proof or cover task that
ends in anything but PASS, or runs past ``FORMAL_LIMIT``, fails the proof.

Where a property is about one of many entries (a word, a hart, a bulk head), the environment
picks it freely in the first cycle and holds it, so the proof covers every choice. Every
proof except the address mapper's was also run once on a copy of the RTL with a planted fault
and produced a counterexample.

.. list-table:: Formal proofs (``make formal``)
   :header-rows: 1

   * - Property
     - Module
     - Parameters
     - Engine
     - Depth
     - Run time
   * - Address mapper: bijection, column walks, quads, first region match
     - tri_addr_map
     - full size
     - smtbmc bitwuzla
     - 1 (combinational, covers every input)
     - 3 s
   * - A waiting scalar request sees at most two grants of each other hart and 2(N-1) in
       all; bulk passes a pending scalar request only with the age at AGE_LIMIT; the system
       node lane waits fewer than 2 x (AGE_LIMIT + 1) ready cycles and a lower bulk head
       fewer than (NUM_BULK - 1) x (BULK_AGE_LIMIT + 1) x (AGE_LIMIT + 1); the bulk age
       never passes BULK_AGE_LIMIT
     - tri_xbar_bank_arb (checker ``tri_xbar_bank_arb_checker``)
     - 4 harts, 4 bulk heads with the system node lane at position 1, AGE_LIMIT 6,
       BULK_AGE_LIMIT 2
     - abc pdr
     - unbounded
     - 9 s
   * - A reservation is valid exactly while no write to its word and no SC of its hart
       followed the LR
     - tri_bank_resv (``tri_bank_resv_checker``)
     - full size, requests from two harts
     - smtbmc yices, k-induction
     - unbounded (k = 4)
     - 3 s
   * - The write FIFO holds at most one entry per word with its newest value, a lookup
       returns it, a drain writes it, the older of two words drains first, and a correction
       takes only a slot left free by the write of the same cycle
     - tri_bank_wfifo (``tri_bank_wfifo_checker``)
     - full size, two watched words
     - smtbmc yices, k-induction
     - unbounded (k = 4)
     - 5 s
   * - Per-source, per-bank order of grants and exactly one response per request, on the
       request's slot, in issue order per bank
     - tri_net_req_link, tri_tilexbar, tri_bank, tri_net_rsp_link (``tri_xbar_order_checker``)
     - full-size crossbar of tile 0; hart 0 local, hart 4 of tile 1 over the links; banks 0
       (real, RAM data free) and 1 (model of the bank contract); no bulk traffic
     - abc scorr, pdr
     - unbounded
     - 79 s
   * - A load-store tag is never given out while in use, and is freed once, after its
       response
     - tri_vlsu_rsp (``tri_vlsu_tag_checker``)
     - full size, 16 tags, 24 lanes
     - smtbmc yices, k-induction
     - unbounded (k = 2)
     - 28 s
   * - A staging entry never takes a beat while it holds one, only entries holding a beat
       written before the last edge are read and freed, reservations never exceed the
       buffer, and the realignment register and quad FIFO never hold more than three beats
     - tri_dma_stage, tri_dma_buffer (``tri_dma_entry_checker``)
     - 16 entries instead of 128, register-file macros replaced by a model with free read
       data
     - smtbmc yices, k-induction
     - unbounded (k = 2)
     - 7 s
   * - A halted hart with no program running presents no data request, vector request,
       debug-link fetch or tile cache fetch and has no load-store slot, line fetch or vector
       memory instruction outstanding, and debug mode never fetches through the tile cache. A stopped hart presents no request, has no load-store slot, line fetch or vector
       memory instruction outstanding, and stays stopped until its reset
     - tri_core (``tri_core_halt_checker``, and ``a_stopped_quiet`` and ``a_stopped_sticky``
       of ``tri_core_debug_checker``)
     - default and minimal builds (two proof tasks), every input free; the multiplier and
       divider results and the two products of the vector memory span are free values
     - abc pdr; covers btormc
     - unbounded; covers within 24 steps
     - 106 s
   * - At most one abstract command is in flight: none is accepted while busy is 1, busy is 1
       exactly from acceptance to the command's end, so it falls once per command, the start
       goes out once and only to the command's hart, and the hart's report of the program's
       end drops busy in the next cycle
     - tri_dbg, tri_dbg_cmd, tri_dbg_sba (``tri_dbg_props``)
     - full size, register port, debug link and system bus free
     - smtbmc yices, k-induction
     - unbounded (k = 4); covers within 18 steps
     - 23 s
   * - A core enters and stays in the debug reset only with no request outstanding
     - tri_dbg and four tri_tile_dbg, with a model of each core (``tri_tile_reset_checker``)
     - full size, 16 core models, register port and system bus free
     - abc pdr; covers smtbmc yices
     - unbounded; covers within 40 steps
     - 12 s

The run times are wall-clock times of one ``make formal`` on a shared 8-core machine under
load from other jobs. The whole target took 4 minutes 35 seconds of wall-clock time and
4 minutes 13 seconds of CPU time, on one CPU, since the proofs run one after another. The
times of the debug proofs include their cover tasks.

We note these limits of the proofs:

- The path proof ties off bulk traffic. With a bulk source on the request link the same
  proof ran 30 minutes without a result. Bulk interference at the bank is covered by the
  arbiter proof, and bulk order through the links only by simulation.
- The path proof starts every register without a reset at zero (``setundef -zero -init``), so
  that ABC can remove the idle buffers of the crossbar. Faults that read a stale entry before
  it is written are therefore not covered there.
- The path proof runs the crossbar at full size with one local and one remote hart active and
  the other ports idle. The crossbar's TILES parameter would make it smaller, but the proof
  has not been tried at two tiles.
- The DMA stage proof assumes the destination walker's geometry (fixed row parameters from
  the first to the last destination beat, and the last beat holding the row's last byte).
  The bound checker asserts the two channel rules but not the walker geometry. The proof
  replaces the register-file macros by a model whose read data is free in every cycle, so it
  covers the entry bookkeeping but not the data path.
- The halted-hart proof replaces the multiplier result, the divider result and the two
  products of the vector memory span (element count and stride span) by free values, because
  the SMT solver of the cover task stalls on them. Free values allow every behaviour of the
  real design and more, so the proof still holds for it, and the pipeline control, the fetch
  unit, the load-store slots and the vector dispatch stay exact.
- The debug reset proof replaces each core by a model of its contract. A core issues requests
  only until it takes the stop, takes the stop only while its tile presents it, reports
  stopped only once it has taken the stop and every response has arrived, and keeps the
  report until its reset. The halted-hart proof shows the last two rules on tri_core for the
  requests the core itself tracks. Requests still inside the vector unit and the load-store
  unit are seen by the core only through its vector memory tracking and the vector unit's idle
  signal, so for them the contract rests on simulation. The tile checker asserts the property
  itself in the top-level simulation, as a reset entry after every core of the tile reported
  stopped and no response to a core held in reset.
- The command proof leaves the debug link inputs free, so it also holds for a hart that
  reports an end it never started. That a hart reports exactly one end per start is not
  proved.
- The arbiter proof runs at 4 harts, 4 bulk heads and AGE_LIMIT 6. At the crossbar's size
  (16 harts, 8 bulk heads, AGE_LIMIT 40) abc pdr ran 18 minutes without a result. The bound
  checker asserts the same properties at that size in simulation. Both bulk bounds are
  reached at the reduced size: the same proof with either bound lowered by one fails.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line faults drawn by
``dv/mutants/draw.sh``, which picks lines with a seeded ``shuf`` and a fault from a fixed
operator list, half of them in control logic. Each row names the test that is expected to
kill it. ``make mutants`` (``dv/mutants/run.sh``) applies every row of the units listed in
``dv/mutants/ci_units.txt`` to a copy of the tree and runs that test. A test failure or the
testbench's cycle watchdog counts as a kill, and a row whose copy does not build or whose line
is gone is dropped from the count.

A row that survives needs a new test, an equivalence proof or a waiver. The proofs in
``dv/mutants/equiv`` run in ``make mutants-equiv``, outside CI, which records each result in
``dv/mutants/equiv/status.tsv`` with a hash of every file the proof reads (the row's file,
``rtl/include``, the proof's own files and the RTL files they name). ``make mutants`` reports a
proved row as equivalent by its committed proof without rerunning it, and fails on a row whose
proof is missing, failed or older than its files. A copy of the tree for a killed row builds
with the test flags through ccache, so it compiles only the files of the module it changes, and
runs only its test, narrowed to the quickest killing case where the suite allows it.

A row narrows a unit suite with the testbench's own case plusarg, given as ``PLUSARGS`` in its
test column (``+case=`` on tb_dma, tb_vlsu, tb_vperm and tb_addr_map, ``+only=`` on tb_vec),
and a core row with ``CASES``. A selection that names no case prints ``no test matches``, and
``run.sh`` reports the row as without its test, never as killed. The units that add a case file
of their own (tri_vec, tri_vperm) append it with ``override``, so a row's ``PLUSARGS`` keeps it.
On tb_vlsu and tb_addr_map a case is one group of checks, named after its task or block
(``rate`` for ``run_rate``). tb_vperm still draws the operands of the cases it skips, so the
chosen case gets the stimulus it has in the full run, and it leaves out the latency report.

.. list-table:: Narrowed unit rows, with the seconds of the row and of its testbench run
   :header-rows: 1

   * - Row
     - Test
     - Row before
     - Row after
     - Run before
     - Run after
   * - M58
     - ``unit-dma PLUSARGS=+case=align_to_spm``
     - 38
     - 15
     - 0.06
     - 0.05
   * - M60
     - ``unit-dma PLUSARGS=+case=rd_slverr``
     - 364
     - 15
     - 345
     - 0.04
   * - M61
     - ``unit-dma PLUSARGS=+case=registers``
     - 14
     - 17
     - under 0.1
     - under 0.1
   * - M62
     - ``unit-dma PLUSARGS=+case=align_to_spm``
     - 349
     - 16
     - 316
     - 0.09
   * - M63
     - ``unit-vlsu PLUSARGS=+case=rate``
     - 91
     - 48
     - 27
     - 0.3
   * - M64
     - ``unit-vlsu PLUSARGS=+case=rate``
     - 74
     - 48
     - 15
     - 0.4
   * - M53
     - ``unit-vperm PLUSARGS=+case=vrgather_vv_e8_mf4_t0``
     - 67
     - 8
     - 35
     - 0.1
   * - M16
     - ``unit-addr_map PLUSARGS=+case=overlap``
     - 89
     - 9
     - 52
     - 0.6
   * - M51
     - ``unit-vec PLUSARGS=+only=vadd_vi_t1_e32m1_6``
     - 50
     - 23
     - 19
     - 0.2
   * - M52
     - ``unit-vec PLUSARGS=+only=vslidedown_vi_t0_e8m8_399``
     - 46
     - 22
     - 20
     - 0.2

The ten rows took 1182 s before and 221 s after, measured with ``MUTANT_IDS="..." JOBS=2
MUTANT_WORKERS=2 bash dv/mutants/run.sh <units>`` on 725844e and then on 68ec7d6, with the
mutated files of both already in ccache, on a busy machine. The run seconds are those of the
mutated testbench alone, built as ``run.sh`` builds it, and the rest of a row's time is its
build, which narrowing leaves as it is. In the full suite M60 and M62 ended at the tb_dma
watchdog (M60 waits 400,000 cycles in most cases), and M53 hung after its first case until the
tb_vperm watchdog. M58 and M61 trip a checker assertion within the first two cases, so
narrowing gains them nothing.

The crossbar rows M11, M12 and M15 still run the whole of ``unit-xbar``, because their checkers
fire within the first 16,000 cycles and nearly all of their time (255, 285 and 110 s on
725844e, with the mutated file outside ccache) is the tb_xbar build. The core rows already run one program each, and their time is the tb_core build.

A row keeps its old and new text for good, but its line number follows the text when lines
are added above it. The numbers of M14 and M15 moved when the request link gained its aged
lane rule, and that of M49 twice, with the in-flight tags and when ``tri_vec.v`` was
formatted with Verible. M64 and M65 moved with their lines from ``tri_vlsu_agen.v`` into
``tri_vlsu_walk.v`` when the element walker became a module of its own, and M67 took the
current number of its line in ``tri_vlsu.v``. M63 and M68 moved again when tri_vlsu began to
check instructions ahead of older ones, and M67 now changes the reset value of ``vd_reg`` in
``tri_vlsu.v``. M49 moved again when tri_vec's queue began to record the writes of its entries
and to hand memory instructions over as they enter. No row was added or removed for these
moves.

M87 was added by hand with that change. It reverses the age compare by which a mask or index
read of a memory instruction that has not issued waits for the queue entries ahead of it, so
the read no longer waits for an older instruction in the queue that writes v0. The tb_vec
case ``mask_wait_queue_e32m1_1089`` kills it, and the checker assertion
``a_vlsu_early_read_after_writer`` fires at its first early read.

- eqy proves rows whose change is combinational or cut back by the logic around it (M05,
  M10, M14, M24, M39, M40 and M68).
- A changed reset value cannot be proved by eqy, because its partitions start from an
  undefined state. Such rows (M31 and M47) are proved by SymbiYosys (abc pdr) on a miter of the
  original and the mutated module that starts in reset, closes the loops tri_vec wraps around
  the module and compares every output whenever its consumer reads it.
- A change whose effect the rest of the unit ignores cannot be proved at the module's ports.
  M65 and M67 are proved by SymbiYosys on a miter of the whole tri_vlsu that starts in reset
  and compares every output in every cycle (ABC ``scorr`` followed by ``pdr``, see
  ``verification_vec.rst``).
- At most two rows are waived, each with its reason in ``dv/mutants/waivers.tsv`` (M28 and
  M50). The miter of M50 ran 40 minutes without a result.

M57 and M59 (tri_dma) and M66 (tri_vlsu) left the table, because the DMA read-ahead and the
fast check in the core removed their lines, which leaves 63 rows. ``make mutants`` on the merged
tree gives 50 killed, 11 equivalent by their committed proofs and 2 waived, with none
surviving. The proofs were rerun on the
merged tree with ``make mutants-equiv``: M65 880 s, M67 847 s, M68 594 s, M14 550 s and M47
491 s, each on one core of a busy machine. M24's eqy proof was rerun alone after tri_ctrl
gained ``PERF_HARTS`` (``make mutants-equiv IDS=M24``) and passed in 509 s on one core. M65 and M67 were
rerun (``make mutants-equiv IDS="M65 M67"``) after ``tri_xbar_core_map.v``, which their miter
reads, was formatted with Verible, and passed in 205 s and 216 s. Every proof reads
``rtl/include``, so all fourteen were rerun when the queue constants of ``tri_vec_defs.vh``
changed with the hand-over at queue entry, one or two at a time beside a layout, and all pass:
M24 in 931 s, M67 in 1,725 s, M14 in 477 s, M65 in 467 s, M68 in 438 s, M82 in 325 s, M47 in
152 s and the other seven in under a minute each (``dv/mutants/equiv/status.tsv``).

Debug rows
~~~~~~~~~~

Rows M69 to M86 were drawn on the debug RTL of commit 4085464 with seed 11, with one
``draw.sh`` call per unit in this order:

.. code-block:: sh

   D=dv/mutants/draw.sh L=dv/mutants/debug_lines.txt
   bash $D dbg unit-dbg 6 11 rtl/sys/tri_dbg.v rtl/sys/tri_dbg_cmd.v rtl/sys/tri_dbg_sba.v
   DRAW_LINES=$L bash $D core 'test-core CASES=^(debug_|random_dbg_)' 4 11 \
     rtl/core/tri_core_debug.v rtl/core/tri_core.v
   bash $D trig unit-trig 2 11 rtl/core/tri_core_trig.v
   bash $D tile_dbg 'unit-tile_dbg UNIT_F_tile_dbg=dv/unit/dbg/tile_dbg.f' 2 11 \
     rtl/top/tri_tile_dbg.v
   DRAW_LINES=$L bash $D sysnode unit-sysnode 2 11 rtl/sys/tri_sysnode.v \
     rtl/sys/tri_sysnode_host.v rtl/sys/tri_sysnode_regbus.v
   DRAW_LINES=$L bash $D axi unit-axi 2 11 rtl/sys/tri_axi_master.v

The files that existed before debug are drawn only on the lines that changed for it. These
are listed in ``dv/mutants/debug_lines.txt``, written by ``dv/mutants/changed_lines.sh
3654360`` with the five files of the calls above, where 3654360 is the parent of the commit
that added ``tri_dbg.v``. A file named in ``DRAW_LINES`` is limited to its listed lines and
every other file is drawn whole, so a call without it draws as before. Nine of the 18 rows are
in control logic.

tri_tile_dbg had no testbench of its own, so its rows run ``dv/unit/dbg/tb_tile_dbg.sv``, which
drives random traffic on both sides of the tile end of the link and checks every output against
one register each way, each payload with its valid bit. The Makefile has no file list for it,
so the rows give one (``UNIT_F_tile_dbg``), and ``run.sh`` passes a row's variables to the
unit build as well as to the run. After the first runs, the core rows and the trigger rows were
narrowed to the quickest core case that kills them. The trigger rows name the core suite's
``debug_trigger`` cases rather than ``unit-trig``, whose build takes about 14 minutes, and the
two cases kill both rows.

.. list-table:: Debug rows, with the seconds of each row as CI runs it (unit builds in ccache)
   :header-rows: 1

   * - Row
     - Line
     - Result
     - Test or proof
     - Seconds
   * - M69 to M74
     - tri_dbg_cmd.v and tri_dbg.v
     - killed
     - ``unit-dbg``
     - 9 to 12 each
   * - M75
     - dcsr.prv reset value in tri_core_debug.v
     - equivalent
     - SymbiYosys miter (abc pdr)
     - 6
   * - M76
     - running flag in tri_core_debug.v
     - killed
     - core ``debug_ebreak``
     - 15
   * - M77
     - divider kill in tri_core.v
     - killed
     - core ``irq_divide``
     - 141, with the core build outside ccache
   * - M78
     - interrupt guard with break_pending in tri_core.v
     - killed
     - core ``debug_csr_4``
     - 20
   * - M79, M80
     - tselect write and dmode reset in tri_core_trig.v
     - killed
     - core ``debug_trigger`` and ``debug_trigger_halt``
     - 18, 21
   * - M81
     - done_exception reset value in tri_tile_dbg.v
     - equivalent
     - SymbiYosys miter (abc pdr)
     - 2
   * - M82
     - fan-out loop bound in tri_tile_dbg.v
     - equivalent
     - eqy
     - 303
   * - M83, M84
     - debug block in tri_sysnode_regbus.v
     - killed
     - ``unit-sysnode``
     - 20, 23
   * - M85, M86
     - system bus port and DMA write ID in tri_axi_master.v
     - killed
     - ``unit-axi``
     - 18, 8

The killed rows add 205 seconds of row time to ``make mutants``, under two minutes on two
workers. The proofs are the following:

- M75 sets the reset value of dcsr.prv to U mode. The field is loaded at every entry into debug
  mode and read only through dcsr, in a command program, and as ``mode_machine`` with a resume.
  The miter starts in reset, allows a debug CSR access only while a command program runs (decode
  makes them illegal outside debug mode, and only programs execute in it), and compares dpc,
  dscratch0, dscratch1, ddata0 and ddata1, which are not reset, once both copies hold the same
  value.
- M81 sets the reset value of the tile's done_exception register. tri_dbg reads the flag only
  with done_valid, because its other program end, a stopped hart, occurs only while the debug
  reset holds ``stop_request`` high. The miter compares every output of tri_tile_dbg, each
  payload with its valid bit.
- M82 runs the fan-out loop once past the last core, and the three assignments to bit 4 fall
  outside the ports and are dropped.

M77 keeps the divider running when a trap or a halt abandons the divide in execute. No core,
debug or interrupt case of the suite killed it, because the abandoned divide runs again with the
same operands and gets the same quotient. The core case ``irq_divide`` takes a software
interrupt while a divide waits in execute and runs a divide of its own in the handler, which
then receives the abandoned quotient on the mutant.

Coverage
--------

Every testbench of the CI list is built with Verilator's line and user coverage
(``--coverage-line --coverage-user``), and every run writes its own data file into
``build/cov``: ``unit_<name>.dat`` for a unit testbench, ``core_<case>.dat`` for a core case,
and ``top_<case>.dat`` and ``top-minimal_<case>.dat`` for the top-level cases of the two
builds. ``make coverage`` runs after ``make test`` and calls ``dv/coverage/report.sh``, which

- fails unless every unit testbench, core case and top-level case of the CI list left its file,
- merges the files with ``verilator_coverage --write``,
- keeps the line and branch points of ``rtl/`` outside ``rtl/sim`` and gives each point its
  module as instance path, so that one source line counts once over all instances,
  testbenches and both builds,
- removes the points listed in ``dv/coverage/exclusions.txt``,
- reports line and branch coverage per module and in total (``verilator_coverage --report``)
  against 90 % each,
- reports the hit count of every cover point of the bound checkers.

A line point is one block of statements and a branch point one arm of an ``if`` or of a
conditional operator. Case items count as line points. Each check prints one line, for
example ``CASE line_coverage: PASS 93.1% (...)`` or ``CASE cover_bank_write_through: FAIL 0
hits``, and the stage ends with ``coverage: N passed, M failed``. Failures listed in
``dv/known_failures.txt`` under the suite ``coverage`` are printed but not counted. A missing
data file, a data line that does not parse, an exclusion whose source line has changed or whose
point is gone, and a tool error each fail the stage.

Every exclusion is one line of ``dv/coverage/exclusions.txt`` with the file and line, the point
type, the text expected on that line and the reason. A hole that a test can reach gets a test
instead. ``build/coverage/annotate`` holds the sources annotated by ``verilator_coverage`` with
every point below one hit marked, and ``build/coverage/rtl.info`` the same data for lcov's
``genhtml``.

Results
~~~~~~~

The first full run of the stage was the CI run of the tree before the strided fast check
moved into decode (``make test``, then ``make coverage``). It read 210 data files and reached
100.0 % of line points (1318 of 1318) and 99.6 % of branch points (1954 of 1962), with no
exclusion. The eight branch points left are two in tri_axi_slave, two in tri_vec_perm and one
each in tri_dma, tri_dma_chan, tri_dma_stage and tri_sysnode_regbus. Of the 68 cover points,
64 were hit and four were not, which failed the stage:

- ``core_wfi_event`` was bound to a WFI that waits and an event pulse in the same cycle, but
  the pulse itself wakes the WFI, so the two could never meet. It is now bound to a WFI in
  execute that an event pulse reaches.
- ``xbar_core_stall`` counted a core request held back by the crossbar. A core has no more
  requests outstanding than its source queue has positions, so the crossbar never refuses
  one. The cover point became the assertion ``a_core_ready`` in the crossbar checker.
- ``xbar_bank_stall`` counted a bank request with the bank not ready, but the bank arbiter
  grants only while the bank is ready, so no such request is ever offered. It now counts a
  cycle in which the arbiter holds a request because the bank is writing back a
  read-modify-write result.
- ``net_bulk_aged`` counts a bulk request on a link that waits AGE_LIMIT cycles with a credit.
  Four cores with two requests outstanding each cannot keep all four lanes of a link busy
  with scalar traffic that long in the cluster, so the age limit is reached only in the
  network testbench (``make unit-net``), which holds a link's lanes with scalar requests.

The CI run of commit 69a551e read 225 data files and reached 100.0 % of line points (1346 of
1346) and 99.6 % of branch points (1980 of 1988), again with no exclusion, and 69 of the 70
cover points were hit. vec_tags_all_held, the one left, was then listed in
``dv/known_failures.txt``. The unit-vec model of tri_vlsu runs its memory instructions one after
another, but it takes four and keeps them while the first waits for a register. The
tags_all_held cases of ``make unit-vec`` use that: four loads masked by v0 wait for a divide
that writes v0, a slide waits for the first load, and the ALU holds two tags, one for an
instruction in its last step and one for the instruction it took in that cycle. Both cases hit
the point (4 hits in ``make unit-vec``), so it is no longer listed.

With these cases, ``make test`` and then ``make coverage`` on the tree that added them read 225
data files, reached the same line and branch figures (1346 of 1346 and 1980 of 1988) and hit
all 70 cover points. The CI run of commit b1cf9bd, after tri_ctrl gained ``PERF_HARTS``,
reached 100.0 % of line points (1348 of 1348) and 99.5 % of branch points (1981 of 1990),
with no exclusion, and hit all 70 cover points.

Cover points
------------

The cover points of the top-level plan are cover properties in ``dv/checkers``, each in a
module of its own that the checker file binds beside its checker. They are counted in every
testbench that binds them, and ``make coverage`` prints each one's hits, summed over all
instances and runs (``cover_<name>``). A point with no hit fails the stage.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - bank_write_through
     - A full-word write goes past a full write FIFO straight to the RAM
   * - bank_forward_fifo
     - A read takes its word from the write FIFO
   * - bank_forward_rmw
     - A read-modify-write takes the result of the one just ahead
   * - bank_sc_success
     - A successful SC
   * - bank_ecc_inject
     - An armed ECC injection is applied
   * - bank_ecc_corrected
     - A single-bit error is corrected
   * - bank_ecc_uncorrectable
     - A double-bit error is reported
   * - xbar_four_cores
     - All four cores of a tile present a request in one cycle
   * - xbar_vlsu_stall
     - A tri_vlsu request is held back
   * - xbar_bank_stall
     - The bank arbiter holds a request while its bank writes back a read-modify-write result
   * - xbar_net_stall
     - A request to the network is held back
   * - xbar_bulk_aged
     - A bulk request wins a bank by aging while a scalar request waits
   * - xbar_turn_kept
     - A core's second word keeps the bank for the rest of its turn
   * - xbar_lower_aged
     - A vector or link bulk head wins a bank by the bulk age while the system node lane waits
   * - net_req_stall
     - A tile's request is held back at the network
   * - net_bulk_aged
     - A bulk request on a link reaches the age limit
   * - net_no_credit
     - A link has no bulk credit left
   * - axi_read_interleave
     - An R beat of another ID arrives inside a burst on ``m_axi``
   * - axi_read_slverr
     - An R beat with SLVERR on ``m_axi``
   * - axi_read_decerr
     - An R beat with DECERR on ``m_axi``
   * - axi_write_error
     - A B response with SLVERR or DECERR on ``m_axi``
   * - axi_refill_error
     - A refill beat reaches a tile with its error flag
   * - axi_host_wrap_read
     - A WRAP read burst is taken on ``s_axi``
   * - axi_host_fixed_write
     - A FIXED write burst is taken on ``s_axi``
   * - axi_host_exclusive
     - An exclusive read is taken on ``s_axi``
   * - axi_host_read_decerr
     - A host read is answered DECERR
   * - axi_host_write_slverr
     - A host write is answered SLVERR
   * - axi_host_first_cycle
     - A host address is taken in the first cycle after reset
   * - dma_end_ok
     - A descriptor ends OK
   * - dma_end_rd_slverr
     - A descriptor ends with RD_SLVERR
   * - dma_end_rd_decerr
     - A descriptor ends with RD_DECERR
   * - dma_end_wr_slverr
     - A descriptor ends with WR_SLVERR
   * - dma_end_wr_decerr
     - A descriptor ends with WR_DECERR
   * - dma_end_spm_err
     - A descriptor ends with SPM_ERR
   * - dma_end_bad_desc
     - A descriptor ends with BAD_DESC
   * - dma_end_aborted
     - A descriptor ends ABORTED
   * - dma_abort_in_xfer
     - ABORT is written while a channel transfers
   * - dma_abort_writes_out
     - ABORT is written while write bursts are unanswered
   * - dma_both_reading
     - Both channels have a read burst to present
   * - icache_attach_prefetch
     - A miss joins the refill of the next-line prefetch
   * - icache_park
     - A miss waits because the demand refill slot is busy
   * - icache_fence_during_refill
     - FENCE.I arrives while a refill is outstanding
   * - icache_fetch_error
     - A fetch is answered with an error
   * - sync_release_all
     - One barrier releases all 16 harts in one cycle
   * - sync_timer_irq
     - A timer interrupt is raised
   * - ctrl_host_err_irq
     - ``irq_host_err`` is raised
   * - ctrl_err_status_clear
     - ERR_STATUS is written while ``irq_host_err`` is high

Debug cover points
~~~~~~~~~~~~~~~~~~

``dv/checkers/tri_dbg_cover.sv`` holds the cover points of the debug logic that the debug
checkers do not have. With those (``dbg_cancel``, ``dbg_abort``, ``debug_halt_entry`` and the
others) they cover every halt cause, every cmderr and sberror value the module can raise,
every trigger match type, a step over each kind of instruction of dbgt_step, and the debug
resets and dmactive writes that meet a command or a bus access.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - dbg_deactivate_busy
     - dmactive is written 0 while a command is busy
   * - dbg_deactivate_bus
     - dmactive is written 0 while a system bus access is outstanding
   * - dbg_reset_busy
     - ndmreset 1 starts a debug reset while a command is busy
   * - dbg_reset_halt_set, dbg_reset_halt_clear
     - setresethaltreq and clrresethaltreq are written
   * - dbg_cmderr_busy, dbg_cmderr_not_supported, dbg_cmderr_exception, dbg_cmderr_halt_resume
     - cmderr goes from 0 to 1, 2, 3 or 4 (4 for a command that finds its hart not halted)
   * - dbg_cmderr_reset_stop
     - cmderr goes from 0 to 4 because a debug reset stopped the hart of a running command
   * - dbg_sberror_address, dbg_sberror_alignment, dbg_sberror_size, dbg_sberror_other
     - sberror goes from 0 to 2 (DECERR), 3, 4 or 7 (SLVERR)
   * - dbg_sbbusyerror
     - sbbusyerror is set
   * - debug_reset_entry, debug_idle_entry
     - A hart halts on reset, or halts while it waits for its FETCH_EN bit
   * - debug_step_remote_load, debug_step_taken_branch, debug_step_amo, debug_step_ecall,
       debug_step_vector_load, debug_step_wfi
     - The stepped instruction is a load from another tile, a taken branch, an AMO, an ecall,
       a vector load or a WFI
   * - debug_step_irq_masked, debug_step_irq_taken
     - A step with an interrupt pending completes the instruction (stepie 0) or takes the
       interrupt (stepie 1)
   * - debug_stop_scalar_outstanding, debug_stop_program_outstanding,
       debug_stop_vector_outstanding
     - A hart that a debug reset is stopping still has scalar requests outstanding, in the
       program or in a command program, or vector requests outstanding
   * - trig_match_equal, trig_match_napot, trig_match_greater_equal, trig_match_less_than
     - A firing trigger or chain holds a trigger of that match type

The module can raise neither cmderr 5 nor cmderr 7, and it never sets sberror 1. The Debug
Specification gives cmderr 5 as "The abstract command failed due to a bus error (e.g.
alignment, access size, or timeout)". Access Register is the only command, and its transfers
are instructions of the hart, so an error response met by a command program is an exception
of that program and ends with cmderr 3. cmderr 7 is "The command failed for another reason",
and every failure of a command here has one of the causes of cmderr 1 to 4. sberror 1 is
"There was a timeout". The system bus port waits for its AXI response without a time limit.
cmderr 6 and sberror 5 and 6 are reserved.

``dbg_stray_done`` of the debug checker is hit by ``make unit-dbg`` only. In the cluster only the
hart of the running command runs a program, so no other hart can report the end of one.

Known limits
------------

- The barrier release time is taken from the cycle ``event_pulse`` reaches the core, minus the
  two cycles of the tri_sync pulse flop and the tile register. It does not see inside tri_sync.
- Load-to-use is measured at the core's data port, from request to response lane, plus one
  cycle for the dependent instruction.
- dma_accept on the build without vector units runs the scalar kernel, since that build has
  no interpolation kernel.
- dma_spm_tiles provokes quads from all four tiles and reversed quads with hart traffic, so
  how many it gets depends on timing. It fails when it gets none. The counts also depend on
  where the bursts of ``dma_tiles.S`` change fetch lines. Bursts of 36, 24 and 12 loads gave
  only 5 reversed quads with seed 1.
- The window tests reach their window by holding a B response, so the error or abort always
  meets D2 with at most seven of its bursts accepted.
- The ECC injection tests do not compare the number of corrections with the number of
  injections, for the reason given in the table.
