tri_icache
==========

Each tile has one instruction cache of 8 KiB, shared by the fetch ports of its four cores. It is
4-way set associative with 32-byte lines and 64 sets. The line data sits in one
fakeram7_256x256 macro (``tri_sram_256x256``) addressed by ``{set, way}``. Tags, valid bits
and the pseudo-LRU bits are flops, so a lookup needs no RAM read and the array is read only
for hits and written only for fills.

.. list-table:: Files
   :header-rows: 1

   * - Module
     - Contents
   * - tri_icache
     - Port arbitration, lookup, miss handling, responses
   * - tri_icache_tags
     - Tags, valid bits and pseudo-LRU, with a lookup port, a next-line probe port and the
       install port
   * - tri_icache_refill
     - The demand and prefetch refill slots, the refill request and beat assembly
   * - tri_sram_256x256
     - RAM wrapper around the macro (``rtl/lib``)

The ports are listed in the tri_icache section of Unit boundaries. A fetch address splits as
follows.

.. list-table:: Fetch address fields
   :header-rows: 1

   * - Bits
     - Field
   * - [4:0]
     - Byte in the line, ignored
   * - [10:5]
     - Set
   * - [31:11]
     - Tag (21 bits)

Lookup and hits
---------------

One fetch port is served per cycle. A round-robin arbiter picks among the ports that present a
request and have none outstanding, and ``s_fetch_req_ready`` is high for the winner only. In
the same cycle the winner's line address is compared with the four tags of its set, and a hit
sets up the RAM read at the end of the cycle. The line is returned in the next cycle, so a hit
accepted in cycle t has ``s_fetch_rsp_valid`` high in t+1. All ports see the same RAM output,
and each port's valid bit picks its own line.

A port has at most one request outstanding and is not granted again until its response has
been delivered. The port may present its next request in the cycle of the response.

``fetch_miss`` pulses in t+1 for a request accepted in t that missed. A request that hits, and
a request inside the cluster window, do not pulse it. A replay (below) does not pulse it again.

``s_fetch_req_ready`` is low for every port:

- while ``rst_n`` is low;
- in a fill cycle (a line is written into the array or dropped, one cycle per refill);
- in a cycle in which a parked port replays.

Replacement uses an invalid way of the set first, then a tree pseudo-LRU with three bits per
set. A hit and a fill both mark the way as used. A hit is registered and marks its way in the
next cycle, so the lookup does not reach the pseudo-LRU bits. The victim choice counts the
pending mark, and the two most recently used lines of a set are therefore never the victim.

Misses
------

There are two refill slots per tile: one demand miss and one next-line prefetch. A missing
lookup takes one of these paths:

- If the line is already being refilled by either slot, the port waits for that refill.
- Otherwise, if the demand slot is free, the port allocates it and waits.
- Otherwise the port is parked. It keeps its line address and is looked up again once the
  demand slot is free. Parked ports go ahead of new requests and take turns among
  themselves, so a parked port waits for the demand miss in flight and at most three others.

Other ports keep hitting while a miss is outstanding.

Every lookup outside the window proposes the next line (line address plus one, without wrap).
In the following cycle the proposal is looked up on the second tag port, and if the line is
not present, not in flight, not in the window and the prefetch slot is free, the prefetch slot
is allocated. A proposal that finds the slot busy is dropped. A prefetched line is installed
like a demand line and serves any port that waits on it.

Refill
------

Each slot sends one request on ``m_refill_req``, which becomes one two-beat AXI burst. The
request comes from flops, and its address holds until it is accepted. The demand slot goes first
when both slots have a request ready, unless the prefetch request is already being presented.
Beats come back in request order and are never refused. Beat 0 (bytes 0 to 15) is held in a
register, and the last beat completes the line.

The macro has no write mask, so the line is written only once both beats are in. In the cycle
after the last beat (the fill cycle) the line is written to the victim way, the tag and valid
bit are set, and every port waiting on that slot receives the line from the fill register. No
lookup is made in a fill cycle, which keeps the RAM single-ported and the slot free of new
waiters as it retires.

The victim is chosen from registers. In the cycle of the last beat the line address is copied
into the fill register, and the valid bits and pseudo-LRU bits of its set are copied with the
pending mark of the previous cycle's hit applied. A hit to the same set in that cycle is
registered beside the copy and applied in the fill cycle before the way is picked. A FENCE.I
in that cycle clears the copied valid bits. No other change can reach the set before the
fill, because the fill cycle makes no lookup and two fills are at least two cycles apart. The
fill cycle therefore picks the same way as it would from the live state, without the set
multiplexers on its path.

Errors
------

A refill whose beats carry ``m_refill_rsp_err`` on either beat is not installed. Every port
waiting on it receives ``s_fetch_rsp_err`` = 1 in the fill cycle. A later fetch of that line
misses and refills again. A failed prefetch with no waiting port is dropped.

A fetch whose line address lies in the cluster window
(``WINDOW_BASE`` to ``WINDOW_BASE`` + 1 MiB) is answered in the next cycle with
``s_fetch_rsp_err`` = 1 and makes no refill. ``s_fetch_rsp_data`` is undefined whenever
``s_fetch_rsp_err`` is set.

FENCE.I
-------

A ``fence_i`` pulse from any core in cycle f does the following at the end of f:

- every valid bit is cleared;
- every slot whose request has been accepted on ``m_refill_req`` is marked no-install.

A marked refill still collects its beats, because the AXI side returns them anyway, but its
fill neither writes the array nor answers. Its waiting ports are parked and look up the line
again, so they receive data from a refill requested after the fence. A slot whose request is
still waiting on the refill port is not marked, because the memory is read after the fence.

The timing rules that a testbench can rely on are:

- A lookup accepted in cycle f sees the cache as it was before the pulse. A hit accepted in f
  returns the old line.
- A fill completing in cycle f is still delivered to its waiting ports, but its line is not
  left valid.
- A request accepted after f returns only data from a refill request accepted on
  ``m_refill_req`` after f.

Each FENCE.I that falls inside a refill costs the ports waiting on it one more memory round
trip.

Reset
-----

Reset clears every valid bit, both slots, the waiting and parked state of all ports and the
beat assembly. Tags and the data array are not reset. ``s_fetch_req_ready`` is low while
``rst_n`` is low and a request can be accepted in the first cycle after reset. Refill beats
that were in flight at reset are not expected afterwards, because the cluster reset also resets
the AXI side.

Timing
------

The longest path is the lookup: arbitration, the address multiplexer, a 64-to-1 tag
multiplexer per way, the 21-bit compare, and then the RAM address and enable or the registered
mark of a hit. The RAM inputs need 50 ps of setup. In the tile the lookup can start in the
fetch unit of a core, because a port may present its next request in the cycle of its
response, and the response valid bits come from registers through a few gates. The fill
starts from the fill register and the copied set state, so its way choice, the RAM address
and the tag, valid and pseudo-LRU writes of a fill pass no set multiplexer. The response path
starts at the macro output (218 ps clock to output) and passes one 2-to-1 multiplexer per port
before it leaves the cache. ``s_fetch_req_ready`` depends on the valid inputs through the
arbiter. The figures of ``make synth`` are in ``implementation.rst``.

Verification
------------

The unit testbench (``dv/unit/icache``) drives the four fetch ports and holds a model of the
external memory. The memory model answers refill requests in order after a random latency,
with random request backpressure and gaps between beats, and injects errors on chosen lines.
The line data is a hash of the line address and a generation number that the testbench
increments to model new code. Each response is checked against the model: the error flag must
match, and the data must be a version of the line that was still current after the last
FENCE.I before the request. A request that did not pulse ``fetch_miss`` must be answered in
the next cycle. The bound checker ``tri_icache_checker`` adds the assertions listed below.

Run it with ``make unit-icache``. With seed 1 all 18 tests pass and about 16,500 responses are
checked. Seeds 2, 3 and 7 also pass.

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - Case
   * - reset_first_request
     - A request in the first cycle after reset is accepted, misses and returns the line, then
       hits
   * - hit_one_cycle
     - Repeated hits from every port return in the next cycle without a miss pulse
   * - four_ports_contend
     - All ports request cached lines every cycle. Each waits at most three cycles for its
       turn and the array serves one line per cycle
   * - hit_under_miss
     - Three ports hit while a miss with a latency of 100 cycles is outstanding
   * - same_line_waits
     - Three ports miss on one line and it is refilled once
   * - next_line_prefetch
     - The next line is prefetched and then hits, and a miss on a line being prefetched waits
       for that refill
   * - second_miss_waits_for_slot
     - A second miss waits for the demand slot, and four simultaneous misses finish within
       four refills
   * - fence_i_prefetch_held_new_request
     - A prefetch is held in the memory past a FENCE.I while the memory changes. A new request
       gets the new data, the stale line is never installed, and the other lines are gone
   * - fence_i_prefetch_held_waiting_port
     - The same, with a port already waiting on the held prefetch. The port replays and gets
       the new data
   * - replacement_keeps_recent
     - In a full set, a new line never evicts one of the two most recently used lines
   * - fill_under_rotating_hits
     - Three ports hit three lines of a full set in turn while the fourth misses into it, with
       the last beat moved across the rotation by the memory latency. The two lines looked up
       last before the fill cycle hit on their next lookup, so a hit in the cycle of the last
       beat counts in the victim choice
   * - refill_errors
     - Errors on a demand refill and on a prefetch. Neither line is installed and the error
       reaches the waiting port
   * - window_fault
     - Fetches inside the window fault in one cycle without a refill, and the line below the
       window does not prefetch into it
   * - reset_mid_traffic
     - Reset with refills and requests in flight, a request in the first cycle after reset, and
       the cached line gone
   * - random_fit_no_evictions
     - Random traffic on 48 lines that fit without eviction. No line is refilled twice
   * - random_evict_errors
     - Random traffic on 1024 lines with evictions, refill errors, window faults, backpressure
       and latencies up to 120 cycles
   * - random_fence_i
     - Random traffic on 96 lines with memory changes followed by FENCE.I pulses
   * - random_resets
     - Random traffic with FENCE.I and resets at random times

.. list-table:: Checker assertions
   :header-rows: 1

   * - Group
     - Properties
   * - Fetch ports
     - At most one ready per cycle, ready only with valid, no ready in reset, quiet outputs in
       reset, request held stable until accepted, responses only for outstanding requests, one
       request per port, a request without a miss pulse answered in the next cycle
   * - Refill port
     - Request held stable until accepted, line aligned, outside the window, at most two
       refills outstanding, beats only for outstanding refills, two beats per refill
   * - State
     - A slot is allocated only when free, two live slots never hold the same line, a hit never
       meets a live slot for the same line, a hit matches one way only, a waiting port's slot
       is busy, a port never waits and is parked at once, no valid bit survives a FENCE.I, a
       fill follows the last beat of its line and never coincides with another last beat
