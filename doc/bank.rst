Scratchpad bank (tri_bank)
==========================

A bank holds 4096 words of 32 data bits and 7 check bits in one single-port RAM, built from
two ``fakeram7_2048x39`` macros behind ``tri_sram_2048x39``. Row bit 11 selects the macro, and
the wrapper registers it to steer the read data of the following cycle. Around the RAM we
place a write FIFO of four full words, an AMO unit, a reservation table with one entry per
hart and the SECDED encoder and decoder.

The bank answers every request exactly one cycle after accepting it, writes included, so
responses leave in grant order and never need buffering.

Ports and parameters
--------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - s_req_valid / s_req_ready
     - in / out
     - 1
     - Request handshake. Ready is a function of registered state and rst_n only
   * - s_req
     - in
     - 69
     - Word request. The bank field is ignored, the row field addresses the RAM
   * - m_rsp_valid, m_rsp
     - out
     - 1, 45
     - Response, valid in the cycle after acceptance
   * - ecc_inject_arm, ecc_inject_mask
     - in
     - 1, 39
     - While arm is high the next RAM write has the mask XORed into its code
   * - ecc_inject_done
     - out
     - 1
     - Registered, high in the cycle after that RAM write
   * - ecc_corrected, ecc_uncorrectable, ecc_row
     - out
     - 1, 1, 12
     - Registered pulse two cycles after the access, with its row

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ENABLE_SECDED
     - 1
     - 0 writes the check bits as zero and never decodes them, so they synthesize away

Pipeline
--------

A request accepted in cycle t drives the RAM port at the end of t if it needs it. In t+1 the
RAM data goes through the decoder to the response. A read-modify-write registers the old
value at the end of t+1 and computes, encodes and writes the result in t+2. The AMO adder and
comparators therefore sit in a cycle of their own, starting from flops.

.. list-table::
   :header-rows: 1

   * - Request
     - Port cycles
     - Response data
   * - Read, LR
     - 1 (read in t), none when forwarded
     - Word
   * - Full-word write
     - none (FIFO), or 1 in t when written through
     - 0
   * - SC with a FIFO entry or a free FIFO slot
     - none (FIFO) when it succeeds, none when it fails
     - 0 success, 1 failure
   * - SC finding the FIFO full and no entry for its word
     - 1 (write in t+2) when it succeeds, none when it fails
     - 0 success, 1 failure
   * - AMO, sub-word write
     - 2 (read in t, write in t+2)
     - Old word for an AMO, 0 for a write

The RAM port serves one user per cycle, in this priority: the write-back of stage 2, the
request accepted in this cycle (read or write-through), the oldest FIFO entry.

In the cycle of acceptance the RAM enable, address and write depend only on the operation
class, the registered FIFO state (count and the pending read-modify-write) and the FIFO's word
match. The reservation lookup and the error-injection logic do not steer the port. An SC
counts as a full-word write for this decision. An SC that finds the FIFO full and no entry
for its word would need the port, so it takes the read-modify-write path instead: it leaves
the port idle in t, and if the registered lookup says it succeeded its data is written in
t+2 like an AMO result. That write is a full word, so it ignores the data and check bits
that are in the RAM, and a double-bit error under it is neither reported nor kept.

Ready is low only while rst_n is low and in cycle t+2 of a read-modify-write (including a
successful late SC) whose write-back was not cancelled. Nothing else lowers it, so a read or AMO never waits for a drain or a
correction.

Write FIFO
----------

Full-word writes and successful SCs enter the FIFO and are acknowledged there.

- A write to a word that has an entry replaces that entry's data.
- A read, LR or read-modify-write looks the word up in the same cycle and takes the entry's
  data (captured at acceptance) instead of the RAM's, whose check bits are then ignored.
- The oldest entry drains in every cycle in which the port is otherwise idle. The drain
  decision looks only at the operation class of the accepted request, never at a FIFO hit, so
  the entry that drains is known before the lookup that must skip it. An entry draining in
  the current cycle never matches, and a write to its word allocates a new entry.
- When the FIFO is full, an accepted full-word write or SC blocks the drain for that cycle. A
  write without an entry is then written through the port in that cycle, like a read.

Because a write cycle leaves the port free, writes alone keep at most one entry in the FIFO.
It fills only with correction write-backs, which arrive without a request of their own.

Read-modify-write
-----------------

An AMO or sub-word write to a word with a FIFO entry takes the entry over: the entry's data
becomes the old value and the entry is freed, and the result goes to the RAM in the
write-back. The result always contains the entry's data, so nothing is lost, and the
read-modify-write costs two port cycles whether or not it hit.

While a read-modify-write of word W sits in stage 1, the request accepted in that cycle
meets it as follows.

.. list-table::
   :header-rows: 1

   * - Request to W in t+1
     - Outcome
   * - Read, LR, AMO or sub-word write
     - Takes the stage 2 result of t+2 as its old value, with that result's poison flag (0
       for a late SC). The data and check bits it read from the RAM are ignored, and no
       error is reported for them
   * - Full-word write or successful SC
     - The pending write-back is cancelled and ready stays high in t+2. The newer write
       goes to the FIFO or through the port. This holds for a late SC in stage 1 too, so a
       store written through a full FIFO in the cycle after the SC survives
   * - Any request to another word
     - No interaction

A failed late SC leaves no pending result, so a request to W in t+1 takes its old value from
the RAM as usual.

Reservations
------------

Each of the 16 harts owns one entry (valid and row). A hart is a request with src below 16.

- LR sets the entry of its hart.
- Every SC from a hart clears that hart's entry, whether it succeeds or not.
- SC succeeds only if the entry is valid and holds the SC's row. SCs from other sources fail.
- A full-word write, sub-word write, AMO or successful SC clears every entry on its row at
  acceptance. Correction write-backs do not change the value, so they clear nothing.

SECDED
------

The code is a Hsiao (39,32) code with odd-weight columns, and every check bit covers 13 or 14
data bits. Every read path corrects single-bit errors, and a decoded double-bit error sets
err in the response of a read, LR, AMO or sub-word write.

A corrected word is written back through the FIFO only when all of these hold in the cycle
after the read:

- the access was a plain read or LR whose data came from the RAM;
- no write, AMO or successful SC to the word is accepted in that cycle;
- the word has no FIFO entry;
- a slot is still free after the write accepted in that cycle (a slot freed by a drain in
  the same cycle does not count).

Otherwise the write-back is dropped and the next read corrects the word again. A
read-modify-write always writes corrected data.

An uncorrectable word stays uncorrectable through an AMO or sub-word write. We compute the
result on the raw data and write it back with check bits 0 and 1 flipped, so the word decodes
as a double-bit error until a full-word write replaces it. Such a sub-word write or AMO
returns err, and so does any access that takes the pending result.

Error injection flips the mask into the code of the next RAM write of any kind (drain,
write-through, write-back). ecc_inject_done is registered and high in the next cycle. The
arm input is still high in that cycle, so the bank injects nothing while done is high. A
re-arm written in the done cycle keeps arm high, and the next write is injected.

Reset
-----

Reset empties the FIFO, clears every reservation and drops a pending write-back. RAM writes
are suppressed while rst_n is low, and the RAM contents are kept. A write still in the FIFO,
or a read-modify-write result not yet written, is lost. Ready is high in the first cycle after
reset.

Timing notes
------------

The longest paths we expect are the RAM output through the decoder and the forwarding mux to
the response (0.22 ns clock to output, then about 0.6 ns of correction), and the stage 2 path
from flops through the AMO unit and encoder to the RAM data pins. A write-through encodes the
request data in the cycle of arbitration, which adds the encoder to the crossbar's grant path.
The synthesis and layout figures of the bank are in ``implementation.rst``.

Verification
------------

``make unit-bank`` builds ``dv/unit/bank`` with Verilator and runs two banks, one with and one
without SECDED, against a word-array reference model with 16 reservation entries written
from the rules above. The model applies each accepted request in grant order and predicts its
response, which must arrive in the following cycle. After a reset in mid-traffic it accepts,
for each word touched since the last checkpoint, any value the word has held since then. The
bound checker ``tri_bank_checker`` asserts the ready rule, one response per request in the
following cycle with the request's source and tag, a single RAM port user per cycle,
write-through only when full, and one FIFO entry per word.

.. list-table::
   :header-rows: 1

   * - Test group
     - What it drives
   * - secded_codec
     - Encoder and decoder alone: 45 words, every single and double flip of the 39 bits
   * - init, amo_edges, subword_writes
     - Every row written and read; each AMO with 8 x 8 signed and unsigned edge values;
       every byte-enable pattern
   * - fifo_sequences, draining_entry, lock_release_take, fifo_combine
     - Short random sequences on one word; a store meeting its word's draining entry; a lock
       released by a store and taken by amoswap at gaps 0 to 3; combining behind a correction
   * - full_fifo_amoswap_then_store, write_through_when_full
     - Lock word 1, FIFO full of corrections, amoswap at t, store 0 at t+1, word must end 0
   * - correction_vs_newer_write, forwarded_read_bad_ram_copy, amoadd_with_pending_correction,
       repeated_read_one_correction, correction_three_entries_and_write
     - The SECDED ordering cases, each with an empty and a full FIFO where it matters
   * - double_error_poison
     - Reads, AMOs, sub-word writes and LR over a double-bit error in data or check bits,
       then a full-word write that heals the word
   * - reservation tests, 16_harts_lrsc_and_amoadd
     - LR cleared by every kind of write from other sources, own SC to another word, 16 harts
       running LR/SC and amoadd loops (20 each, also with single-bit injection)
   * - reset_mid_traffic
     - 12 resets of 1 to 3 cycles in random traffic, a write in the first cycle after reset
   * - random_block0 to 3
     - 4000 random requests each from all 35 sources on 6 to 18 words, with single-bit
       injection in blocks 1 to 3

With seed 1 the run passes 41 tests and checks about 100,000 responses, in about one second of
run time after a build of about 25 seconds. Seeds 2 to 7 also pass.
