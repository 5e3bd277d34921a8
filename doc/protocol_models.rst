Protocol models
===============

The request protocol between requesters and a bank, and the bank pipeline that reads and
writes the protocol's state, are checked with two Murphi models in ``dv/murphi``. Both are
explicit-state models run with rumur at the smallest size at which requests collide on one
word. A model that checks the rules as the specification states them passes. Each rule that
needed a fix or a decision has a switch, and with the switch off the model produces the
counterexample listed below.

Running
-------

``make model`` runs ``dv/murphi/run.sh``, which builds every model into ``build/model`` with
``rumur`` and ``cc -O2 -mcx16`` and runs it. The two models must finish without an error and
hit every cover statement. Each variant with one rule switched off must fail on the property
named in the script. The script ends with ``model: N passed, M failed``. It is not part of CI.

.. list-table:: Results on a shared 8-core machine with a load average near 20
   :header-rows: 1

   * - Run
     - Expected
     - States
     - Time, 8 threads
     - Time, 2 threads
   * - bank_msg
     - pass
     - 1,540,000
     - 65 s
     - 75 s
   * - bank_pipe
     - pass
     - 873,536
     - 181 s
     - 244 s
   * - bank_msg_sc_keeps_lr
     - fail (SC outcome)
     - about 2,000
     - under 1 s
     -
   * - bank_pipe_no_rmw_cancel
     - fail (acceptance order)
     - about 600
     - under 1 s
     -
   * - bank_pipe_draining_no_forward
     - fail (response data)
     - about 500
     - under 1 s
     -
   * - bank_pipe_correction_kept
     - fail (acceptance order)
     - about 400
     - under 1 s
     -

The model checker uses as many threads as the machine has, and the number of states a variant
visits before its counterexample changes with thread scheduling. The liveness check takes
between a third and a half of each passing run, and rumur runs it on one thread.

Message model
-------------

``bank_msg.m`` has two harts with scalar requests, one bulk source and one bank holding two
words. A hart has at most two requests outstanding. Loads and full-word stores take one slot,
and AMO, LR and SC take both, so they are outstanding alone. The bulk source issues loads and
stores with one outstanding. Requests of one source reach the bank in issue order, and the
bank serves the oldest request of any source in any order, which covers every grant order of
the arbiters, both classes and the aging counter. A store is acknowledged when it enters the
write FIFO. The core keeps its last LR address and fails an SC locally when the address
differs.

The model checks:

- every load, LR and AMO returns the value of the word in the order the bank accepted the
  writes, and every word the bank shows (FIFO entry or RAM) holds that value;
- an SC succeeds exactly when no write from any source and no SC of the same hart was
  accepted since the hart's LR of that word;
- an AMO, LR or SC is outstanding alone, and every request is answered;
- from every reachable state, a state with no request outstanding and an empty FIFO can be
  reached (liveness), so there is no deadlock.

To keep the state space small:

- every write stores the complement of the word's value in acceptance order, so requests carry
  no data and a stale read or a lost write still shows as a wrong value;
- the write FIFO has one entry, which is enough for acknowledge, forward, combine and
  write-through at this level;
- a response goes straight into the slot reserved at issue, because a reserved slot never
  refuses it;
- the AMO is an add.

Pipeline model
--------------

``bank_pipe.m`` is the bank cycle by cycle. One rule firing is one clock, in which at most one
request is accepted. It holds the RAM with a correctable-error flag per word, the write FIFO,
the request accepted in the previous cycle (whose response leaves in this cycle), the trailing
write-back register and the reservation table of two harts. The reference is the memory and
the reservation state in acceptance order. There are three words with one-bit data, and the
FIFO is cut from four entries to two, so three words can fill it. Sub-word writes take the same
read-modify-write path as AMOs, and with one-bit data their merge is a swap, so AMOSWAP stands
for them. A soft error may set the error flag of any word between two clocks.

These are the cycle rules the model follows. The first four restate the specification, and
the others are the decisions listed in the next section.

.. list-table:: Bank cycle as modelled
   :header-rows: 1

   * - Request accepted in cycle t
     - Port use
     - Effect
   * - Load, LR
     - RAM read at the end of t
     - Response in t+1. LR sets the hart's entry at the end of t
   * - Full-word store, successful SC
     - None, or for a store a write-through at the end of t when the FIFO is full and holds
       no entry for the word
     - Combine into the word's entry unless it drains in t, else allocate. Clears every
       reservation on the word and cancels an older read-modify-write or late SC of the word
       whose result is not yet written
   * - Late SC (successful SC that finds the FIFO full with no entry for its word)
     - None in t, no drain in t, write-back at the end of t+2 unless merged or cancelled
     - Its own data is the result, taken like a read-modify-write result in t+1 and written
       back in t+2, when ready is low. A full-word store or successful SC to the word
       accepted in t+1 cancels it. Clears every reservation on the word at t
   * - AMO, sub-word store
     - RAM read at the end of t, write-back at the end of t+2 unless merged
     - Result computed in t+1 and merged into the word's entry if one exists and is not
       draining, else written back in t+2, when ready is low. Clears every reservation on
       the word
   * - SC
     - As a store when it succeeds
     - Every SC clears the hart's own entry
   * - No port user and no write-back
     - The FIFO head drains at the end of t
     - The drained slot can take the store accepted in the same cycle

A response in t+1 takes its data from the trailing write-back register if it holds the word,
else from the word's FIFO entry (including one that drains in t+1), else from the RAM output
with the error corrected. A load whose data came from the RAM with a correctable error queues
the corrected word as a FIFO write at the end of t+1. This happens only if no store, AMO or
successful SC to the word was accepted in t+1, and only if a FIFO entry is still free after
that cycle's drain and accepted store.

The model checks:

- in every state, the trailing write-back, the FIFO and the RAM together hold the value of
  each word in acceptance order (with an AMO that was accepted in the last cycle applied on
  top, or the data of a late SC accepted in the last cycle);
- every response carries the data of the acceptance order;
- the FIFO holds at most one entry per word, and the write-back register never shares a word
  with a FIFO entry;
- the reservation table equals the reference, and an SC succeeds exactly when the reference
  says so;
- ready is never low for more than two cycles in a row;
- from every reachable state the pipeline can empty and the FIFO can drain (liveness).

Cover statements show that the run reaches a write-through on a full FIFO, a store to the
word of the draining entry, a response forwarded from an entry that drains in the same cycle,
an AMO result merged into an entry, cancelled by a newer store, and fed from the write-back
register, a late SC written back and a late SC cancelled by a newer write, a successful SC,
two cycles of low ready, and a correction written back, dropped for a store in the same cycle
and dropped for a full FIFO.

Findings
--------

With the rules as fixed below, neither model finds an error. The runs found the following.

- **Trailing write-back over a newer store.** A store accepted in the cycle after an AMO of the
  same word must cancel the AMO's result. Without the cancel, the older result lands after the
  store. If the FIFO has room, it is merged into the store's new entry. If the FIFO is full,
  the store is written through and the trailing write-back follows it. Forwarding the pending
  result to later accesses and merging it into an existing entry do not cover this, and the
  model fails without the cancel.
- **Forwarding from a draining entry.** The FIFO head can drain in the cycle in which a load
  accepted one cycle earlier is answered, because that cycle's port is free. The load's RAM
  read happened before the drain, so if "a draining entry never matches" also applied to
  forwarding, the load would return the old RAM data. The rule must apply to combining and
  merging only. A draining entry still forwards its data in its last cycle.
- **Correction over a store in the next cycle.** The correction of a load accepted in t is
  known in t+1. A store accepted in t+1 to the same word must drop it, or the old value is
  queued behind or over the store. The drop condition must include the current cycle, and with
  it the model passes.
- **SC that fails in the core.** The core fails an SC locally when its address differs from
  the last LR, without a request to the bank. Unless every SC also clears the
  core's remembered LR, the sequence LR A, SC B, SC A succeeds at the bank, although the
  specification says every SC clears the hart's reservation. The core must clear its LR
  record on every SC, including one that fails locally.
- **FIFO occupancy.** Because a cycle that accepts a store leaves the port free, the FIFO head
  drains in that cycle, and stores alone never hold more than one entry. Without soft errors the
  model never fills the FIFO and never writes through. Only corrections add entries beyond the
  first. A bank test cannot fill the FIFO with four stores to reach the write-through case. It
  needs corrections, or the bank must not drain in store cycles, and the specification should
  say which.

Decisions
---------

These choices were needed to write the models. The specification should state them.

- The order of the bank is the acceptance order. Reservations are set and cleared at acceptance.
- An SC succeeds only if the hart's entry is valid and on its word. A successful SC is a
  full-word store (combine, allocate or write-through) and does not read the RAM.
- A FIFO slot freed by a drain can be allocated in the same cycle. The write-through test
  ("full and no entry for the word") uses the count at the start of the cycle, and a
  write-through takes the port, so the head does not drain in that cycle.
- Forwarding is decided in the response cycle, in this order: the write-back register, the FIFO
  entry (draining or not), the RAM output.
- An AMO result merges only into an entry that exists in its compute cycle and is not draining.
  Otherwise it becomes the trailing write-back.
- Only plain loads queue corrections. LR does not, and a correction does not clear reservations,
  because it does not change the value.
- On the hart side, the LR record is set when LR issues and cleared when any SC issues or
  fails locally.

What the models leave out
-------------------------

- Four FIFO entries (the pipeline model has two, the message model one), more than two harts,
  and words beyond three. The FIFO rules do not depend on the depth beyond the full and
  not-full cases, which both models reach.
- Double-bit errors and the uncorrectable marking, error injection through the control
  registers, and reset.
- Arbitration priority, the aging counter and the 40-cycle bound. The message model allows
  every grant order, and the pipeline model accepts any request in any cycle in which ready is
  high.
- Byte enables. Sub-word stores are modelled as a swap of one-bit data.
- More than one bank, the network, and the vector and DMA sources as separate protocols. The
  bulk source of the message model stands for them.
- The order of requests on their way to the bank. The message model assumes one ordered
  channel per source, so it shows that the data and reservation rules hold given the
  specified order, not that the crossbar and links keep it.

Bank test cases from the counterexamples
----------------------------------------

Each row is a cycle-exact case for the bank unit test. t is the cycle in which the first
request is accepted, and the bank is otherwise idle.

.. list-table::
   :header-rows: 1

   * - Case
     - Sequence
     - Expected
   * - RMW cancelled, FIFO not full
     - Word W holds 0 with no FIFO entry. AMOSWAP W, 1 accepted at t, full-word store W, 0
       accepted at t+1, then idle.
     - AMOSWAP returns 0. W reads 0 afterwards and ends 0 in the RAM.
   * - RMW cancelled, FIFO full
     - As above, with the FIFO full of other words at t+1 so that the store writes through
       (the FIFO can only be filled through corrections, see Findings).
     - W ends 0.
   * - Forward from a draining entry
     - W holds 0 in the RAM. Store W, 1 accepted at t, load W at t+1, no request at t+2 (the
       entry drains in t+2).
     - The load returns 1.
   * - Correction dropped for a store
     - W holds 0 with a single-bit error injected. Load W accepted at t, store W, 1 accepted at
       t+1, then idle until the FIFO is empty.
     - The load returns 0 and reports a corrected error. W ends 1.
   * - SC after a local SC failure
     - Core level: LR A, SC B (fails in the core), SC A, with no other traffic.
     - Both SCs fail and A is unchanged.
