Known issues
============

Each line is an open failure, a missed target, a weakness or a feature not yet
built, with its reason. Tests named here stay in the suite and are listed in
``dv/known_fail.list`` while they fail.

Features not built
------------------

* Address translation cache (``fdl_atc``): built and tested as a unit
  (``dv/unit/atc``), but not yet wired into ``fdl_top``. Until it is, DMA
  addresses go out untranslated, translation requests are never issued, and an
  invalidation request is logged as unsupported and never completed, so a host
  that sends one waits for ever. Design review rows 2, 3, 7 and R2-1 have unit
  tests but no top-level test.
* ``make lint`` and ``make elab`` check the hierarchy of ``fdl_top``, which
  does not contain ``fdl_atc`` yet, so they do not check the cache. Verilator,
  slang and the elaboration check were run on ``fdl_atc`` as its own top by
  hand, and ``make synth-fdl_atc`` reads it.
* No proof yet that no invalidation completes while a stale use is in flight.
  The property is checked by the assertions of ``fdl_atc_inval`` and by the
  unit testbench's scoreboard only.
* ``STAT_TLP_TX`` is never pulsed, because a counter input takes one pulse a
  cycle and up to eight TLPs can start in one flit. The TLPs-sent counter
  reads 0, so ``top_apb_regs`` and ``top_fec_correctable`` fail on it.
* Line and branch coverage has no make target yet, and the proofs and the
  replay models run outside continuous integration (``make formal``,
  ``make model``).
* No proof yet of transmit queue ordering or of replay delivering each
  sequence number once. The credit proof is bounded at 26 cycles, spends most
  of them on link initialization, and missed a planted fault in the
  eligibility headroom (``formal/README.rst``).
* No top-level test yet of translation, invalidation or containment. The
  specification does not say which error codes are uncorrectable, so the
  containment rule has no expected value yet.

Failing tests
-------------

* A VF reset overruns its bound of completion timeout plus 512 cycles when
  the VF holds shared credits in both directions and both memories stall
  writes. The function manager's ``ResetWithinBound`` assertion fires
  (``top_func_reset_shared``). On the dev side the receive buffer and the AXI
  manager keep the VF busy to the end. The manager holds one write of the VF
  whose AW waits for AWREADY and cannot be withdrawn, and whose W queue is
  full, so the receive buffer cannot hand on the rest of that TLP. The VF's
  other 31 TLPs wait behind it in the posted queue, where they can only be
  dropped once they reach its head.

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Required
     - Best figure
     - Measured by
   * - Clock at the slow ASAP7 corner
     - 480 MHz
     - whole block -946 ps after the second attempt (-1,119 ps at the first),
       worst in the unpacker's start planner
     - ``make synth``
   * - Unit timing after the fixes
     - 0 ps slack
     - ``fdl_tx_queues`` -128 ps (DMA write
       and completion header inputs through the header commit into the
       header store enables, register to register +109 ps),
       ``fdl_flit_packer`` -166 ps
     - ``make synth-<unit>``
   * - TLP-space efficiency, random 64 to 512 byte writes and reads
     - 97%
     - 94.2% dev to host and 96.3% host to dev in Poppy
     - ``make test`` (``top_efficiency``)
   * - TLP-space efficiency, one function streaming 64-byte writes
     - 97%
     - 38.4%
     - ``make test`` (``top_single_write``)
   * - TLP-space efficiency of the completions, one function streaming reads
     - 97%
     - 58.5%
     - ``make test`` (``top_single_read``)
   * - Sustained 512-byte DMA writes over 20,000 cycles
     - 95%
     - 76.1% (75.8% in Poppy after the transmit queue rework)
     - ``make test`` (``top_sustained_write``)

The efficiency figures come from a Poppy run of ``top_efficiency`` without
the simulator's stop after ten errors, because under ``make test`` the filler
errors stop the run before the figures are printed. They were 96.6% and 96.8%
on the same seed before the transmit queues were reworked. The test also fails
its filler check, because NOP flits go out while posted TLPs with credits wait.
In a Poppy run with the transmit queue signals traced (a probe outside the
suite), the queues offered chunks to the packer on every cycle of a
6,000-cycle window, 34 DWs a pair on average, while the packer refused them on
18% of the cycles. The
packer takes a chunk pair only while its ring can hold 64 more DWs, and the
framer picks a NOP flit whenever no flit is complete at its slot and the
lanes are busy, so it is the packer and framer that leave the slots empty.

The sustained write test shows the DMA write path accepting about 71% of the
offered W beats. The same kind of probe on ``top_sustained_write`` showed the
posted eligible bit of VC0 low on 91% of the cycles and the queues holding
back the bridge's lines on 29%, so posted data credits set that limit.

The one-function tests miss for other reasons. A stream of 64-byte writes is
a header chunk and a line chunk per TLP, so it moves at most one TLP (20 DWs)
a cycle against 30.7 DWs of TLP space, and it also waits for posted VC0
credits on 40% of the cycles. The reads of ``top_single_read`` wait for
non-posted VC0 credits on 61% of the cycles, which holds the completions in
the other direction to 58.5%.

     - 76.1% in Poppy, 76.4% in Verilator
     - ``make test`` (``top_sustained_write``)

The efficiency test also fails its filler check: the transmitter closes flits
with NOP filler while a posted TLP with credits waits in the transmit queues.

In the sustained write test the DMA bridge takes about 71% of the offered W
beats, but it is not the limit. Every cycle that W is refused is a cycle in
which the transmit queues refuse a line, because their payload store is full
(fewer than 16 free lines in 19,908 of the 20,000 measured cycles). The store
stays full because the scheduler's posted eligible bits are clear for both VCs
in 82% of those cycles. The transmitter then holds on average 2.8 lines of
dedicated posted data credit per VC and has borrowed close to its cap of 32
shared lines, so the limit is the posted credit loop and the eligibility
headroom of two largest TLPs, not the bridge. These figures came from a
temporary monitor of the bridge, queue and credit manager signals during
``top_sustained_write`` in the simulator, which is not part of the project. The
bridge alone takes one W beat a cycle whenever the queues have room
(``dma_line_rate``).

Targets that were met: the receive gap after one uncorrectable flit was 148
cycles against a bound of 168 (``top_replay_gap``), and a VF reset under
traffic finished in 637 cycles against 2,136 (``top_func_reset``). With all 64
functions enabled and the other 63 at full traffic both ways, a reset of VF 37
with a lost completion took 7,529 cycles against 8,704, and every other
function moved at least 95.2% of the bytes of an equal window before the
reset, 109.4% over all 63 (``top_func_reset_target``). Two equal windows
before the reset differ by up to 18.1% for one function, so a single
function's figure is coarse, and a failure of the 90% check needs the
control windows of the same run to judge it.

Weaknesses found by reasoning, by the unit owners or by mutants
---------------------------------------------------------------

* The test command takes about 15 minutes on eight cores, against an aim of
  ten, most of it in Verilator's C++ build of the two-instance testbench.
* The top-level replay, function reset, partition, link down, error and
  first-cycle tests (``top_replay_*`` other than ``top_replay_gap``,
  ``top_func_reset_target``,
  ``top_func_reset_shared``, ``top_late_cpl_*``, ``top_vf_count``,
  ``top_partition_*``, ``top_link_down_*`` other than ``top_link_down``,
  ``top_error_irq``, ``top_reset_first_cycle_*``) have run in the event
  simulator only. Verilator parses and elaborates them without a warning,
  but its C++ build of the testbench did not complete on two cores, so they
  have not run there yet.

* Unpacker drain rate, measured by the ``unpacker_rate_*`` tests of
  ``make test`` on the unit with request payload on both lanes. The link
  bound gives each flit one link slot (1.92 cycles) or half a cycle for each
  of its TLP starts, whichever is longer, and the figures are Verilator's
  (Poppy draws other streams from the same seeds and lands within a
  percent). Dense unaligned writes of 64 to 512 bytes drain at 0.69 flits a
  cycle, 0.65 with completions mixed in, 512-byte writes across three flits
  followed by one-DW TLPs at 106% of the bound, and a mix of all shapes at
  107%. Eight bare headers a flit drain at 1.97 TLPs a cycle against 2,
  because completions to DMA tags share the one completion port, which takes
  one beat a cycle, so two in a row take two cycles. ``unpacker_rate_headers``
  fails on it.
* ``fdl_top`` builds the unpacker with ``REQ1_DATA`` at 0, because the
  receive buffer writes the payload line of request lane 0 only. Request
  payload then moves one line a cycle, while dense unaligned writes need
  about 1.3 lines a cycle at the link rate. In that configuration the unit
  drains dense unaligned writes at 0.43 flits a cycle and the mix of shapes
  at 81% of the link bound (``unpacker_lane1_headers_rate_dense`` and
  ``unpacker_lane1_headers_rate_mix``, both failing), so such traffic still
  backs up into the hold buffer at the top level until the receive buffer
  takes a line on each lane.
* A flit with more than eight TLP starts, which the packing rule forbids,
  loses the starts after the eighth without an error event. Only an
  assertion of the start finder reports it, in simulation.
* The unpacker meets 480 MHz by 29 ps in ``make synth-fdl_tlp_unpacker``,
  and the whole block was not synthesized again after its rework.
* The receive buffer sends a completion's lines and header one after another,
  so a two-line completion takes three cycles.
* The store allocator sets a bank aside for every writer, whether it writes
  or not, so when fewer open banks than writers are left a write can wait a
  cycle that it would not have waited before.
* The scheduler registers whether a purge waits, so a cycle in which every
  purge candidate was just picked passes without a pick.
* The eligible bits now cover three of the largest TLPs instead of two,
  because the scheduler registers them again. A class that runs short of
  credits stops one TLP earlier.
* While the misc port register holds a TLP, a DMA or completion header of
  the same function and VC waits for it, so the order in which the ports
  handed them over is kept.
* Unpacker drain rate: about 0.36 flits a cycle on a dense mix of unaligned
  TLPs against the link's 0.52, so sustained traffic of that shape fills the
  hold buffer and falls back to go-back-N.
* The AXI manager's read side sends each completion's lines and then its
  header through one output FIFO, one entry a cycle, so a two-line completion
  takes three cycles. A stream of one-line and two-line reads therefore leaves
  the receive buffer at about 0.4 reads a cycle, and ``inbound_rate_reads``
  fails on it (3,000 reads took 7,446 and 7,414 cycles in the two simulators
  against a bound of 4,534). The receive buffer's own paths keep up with a
  stream of writes and reads (``inbound_rate``, 3,290 cycles against a bound
  of 3,323, and 3,337 against 3,370).
* A queue picked in one cycle sits out the next, so one function and VC
  streaming one-line TLPs gets one TLP every two cycles.
* The completion tracker answers outstanding reads of a reset function
  through its sweep, within 515 cycles rather than at once. At link down it
  answers every function's reads at once.
* A TLP in the receive buffer's two-cycle input pipeline is not yet counted in
  its function's busy bit, so a function reset can end just as such a TLP
  enters.
* Borrow caps of the shared pool are enforced from an estimate that matches
  shared returns to the oldest borrows, so they are a fairness limit and not a
  safety limit.
* Simulation runs in two states from random values in both simulators, so the
  X checks in the assertions never fire.
* A translated DMA write whose strobes break exactly at a 512-byte cut queues
  its earlier memory writes unmarked and gives its epoch back at the end of the
  burst, so an invalidation may complete while those writes still wait in the
  transmit queues. The write itself ends with SLVERR.
* The DMA bridge testbench compares epoch releases with its model as counts
  per epoch at the end of each test, not one by one, and it accepts either a
  whole write or none for a write whose function was reset while the write
  was outstanding.
* The corrected-group counter was once seen one above the PHY model's count
  of corrected groups delivered (``top_fec_correctable``, one seed); not yet
  explained.
* The translation cache's 512 tags (32,768 bits) sit in flops, not behind a
  RAM wrapper, so that a lookup and the invalidation walker can read different
  sets in the same cycle. Only the data RAM is a macro.
* A translation miss that finds every request slot busy waits and is sent back
  into the lookup pipeline whenever a slot is free. These retries and the
  retries after each answer take turns with new lookups, so during a burst of
  misses the lookup rate drops below one a cycle. At link down every waiting
  lookup fails through the pipeline, one a cycle, which takes up to 64
  cycles.
* The translation cache keeps two error events per source (pipeline,
  completions, invalidations). A third event from a source whose two are
  still waiting is lost. The pipeline's events go first, so a run of
  permission faults one a cycle can crowd out completion and invalidation
  events, and unexpected completions or overflowing invalidations at the full
  rate for several cycles lose some of their own.
* A translation request or invalidation completion that the transmit queues
  have not taken when the link goes down still leaves afterwards, because the
  offer on the transmit queue port is never withdrawn. The request's slot was
  freed at link down, so an answer to it is dropped and logged as an
  unexpected completion (``atc_link_down``).
* A translation completion is read from its first beat. The specification
  fixes its lower address at 0, so its two DWs are always in that beat, and a
  completion that breaks this rule is not detected.
* Mutants that survive their named test (``mutants/results.tsv``): m01 (an
  undriven read-valid that this seed starts at 1), m03 (link up with credits and the first
  good flit far apart), m11 (message-port read over 16 DWs), m14 (AWLOCK on
  the AXI manager unchecked), m22 (error event fields unchecked), m25
  (non-posted TLP with payload mixed with posted writes in the receive
  buffer), m27 (first-error header registers never read), m31 (unpacker
  counter pulses unchecked), m32 (see below). A mutant whose line has since been rewritten also
  showed that no test bounds how long a ready tag waits for the completion
  tracker's pick; an assertion in the tracker now bounds it at two sweeps of
  the round-robin pointer.
* m32 survives although the checker test builds its flits with a bit-serial
  CRC of its own, now the reference shared with the CRC test. The mutant reads
  ``partial_q[block + 1]``, one past the end of a packed array for the last
  block, and both simulators wrap that index to block 0, so in simulation the
  mutant computes the same CRC as the design and survives in each
  (``mutants/run``). The CRC test passes it too.
