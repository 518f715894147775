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
* The credit proof's cover task no longer reaches a TLP that borrowed from
  the shared pool within its 24 cycles (``make formal``), so it fails. It
  fails the same way on the design before the credit update and partition
  changes, and its ``bmc`` task passes.
* No top-level test yet of translation, invalidation or containment. The
  specification does not say which error codes are uncorrectable, so the
  containment rule has no expected value yet.

Failing tests
-------------

* A VF reset overruns its bound of completion timeout plus 512 cycles when
  the VF holds shared credits in both directions and both memories stall
  writes. The function manager's ``ResetWithinBound`` assertion fires
  (``top_func_reset_shared``).
* No top-level test yet of a repartition under traffic, containment or
  interrupts.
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
     - ``fdl_flit_packer`` -166 ps, ``fdl_cpl_tracker`` -55 ps (grant index
       encoder of the 512-input arbiter), ``fdl_tx_bank_alloc`` -82 ps and
       ``fdl_tx_store`` -49 ps alone, on read-bank inputs that come from
       registers inside ``fdl_tx_queues``, which meets the clock by 57 ps
     - ``make synth-<unit>``
   * - TLP-space efficiency, random 64 to 512 byte writes and reads
     - 97%
     - 99.9% dev to host and 96.3% host to dev with translation off,
       66.2% and 69.4% with translation on for half of the functions
     - ``make test`` (``top_efficiency``, ``top_efficiency_ats``)
   * - TLP-space efficiency, one function streaming 64-byte writes
     - 97%
     - 65.1%
     - ``make test`` (``top_single_write``)
   * - TLP-space efficiency of the completions, one function streaming reads
     - 97%
     - 58.5%
     - ``make test`` (``top_single_read``)
   * - Sustained 512-byte DMA writes over 20,000 cycles, translation on for
       half of the functions
     - 95%
     - 76.1% (76.6% in Poppy after the transmit queue input registers)
     - ``make test`` (``top_sustained_write``)
     - 13.0%
     - ``make test`` (``top_sustained_write_ats``)

With translation off, posted credits no longer limit these tests. The posted
eligible bit of VC0 was never low in the measured windows of
``top_sustained_write`` (100.0%, which now passes) and ``top_single_write``,
and the credit loop and the reset partition are described in the
architecture's "Credits" section. What is left:

The sustained write test shows the DMA write path accepting about 71% of the
offered W beats. The same kind of probe on ``top_sustained_write`` showed the
posted eligible bit of VC0 low on 91% of the cycles and the queues holding
back the bridge's lines on 29%, so posted data credits set that limit.
Since the transmit queues register their input ports, the test's filler check
also fires on its seed, three times near cycle 11,660. A temporary monitor of
the queue signals (not part of the project) showed the waiting posted TLP of
VC1 already in its queue and the posted eligible bit of VC1 clear for about 25
cycles, while the link monitor's count of the peer's credits had room for it.
* In ``top_efficiency`` the host to dev direction carries the completions of
  the dev's reads. The AXI manager sends a completion's lines and then its
  header through one output, one item a cycle, so a two-line completion takes
  three cycles (see the weakness below). Reads then wait for its read slots,
  the testbench's 256 outstanding transactions per side turn over slowly, and
  the host's queues run empty on 3.7% of the slots although its credits never
  ran short in the measured window. The filler check passes. With the old
  partition the host's posted VC1 credits ran short on 44% of the cycles,
  which kept its queues full and the figure at 99.9%, and the dev's filler
  check failed.
* In ``top_single_read`` the same AXI manager limit holds the completions to
  58.5%. Its 32 read slots stay full, and the reads wait in the receive buffer
  for about 190 cycles while holding their non-posted credits.
* In ``top_single_write`` a 64-byte write is a header chunk and a line chunk,
  and the transmit queues stream at most one such TLP a cycle (20 DWs against
  30.7 DWs of TLP space a cycle), so the link reaches 65.1%.

These figures came from simulator runs of the tests and from a temporary
monitor of the credit, receive buffer and AXI manager signals during them,
which is not part of the project.

``top_efficiency_ats`` and ``top_sustained_write_ats`` run the same tests with
``+ats_percent=50``. The figures with translation on
were measured in the simulator on the design with the translation cache in
``fdl_top``, and the ones with translation off before it. With translation
on, 82.5% (``top_efficiency``) and 86.7% (``top_sustained_write``) of the
translated DMA requests sent a translation request. The random traffic gives
every request a page of its own, so most lookups are first touches, and a
large page helps little because its entry serves only the 4 KB pages that
fall in its set (in ``top_ats_hits`` another 4 KB page of the same large page
was served without a request for 1 of 18 page sizes). A write that misses
holds the W channel for a round trip to the host, as the interface
specification allows, so the sustained write test accepted W on 2,421 of
20,000 cycles.

Targets that were met: the receive gap after one uncorrectable flit was 150
cycles against a bound of 168 (``top_replay_gap``), and a VF reset under
traffic finished in 637 cycles against 2,136 (``top_func_reset``). With all 64
functions enabled and the other 63 at full traffic both ways, a reset of VF 37
with a lost completion took 7,529 cycles against 8,704, and every other
function moved at least 95.2% of the bytes of an equal window before the
reset, 109.4% over all 63 (``top_func_reset_target``). Two equal windows
before the reset differ by up to 18.1% for one function, so a single
function's figure is coarse, and a failure of the 90% check needs the
control windows of the same run to judge it.
traffic finished in 637 cycles against 2,136 (``top_func_reset``). The dense
unaligned mix at full rate both ways filled 98.96% and 98.47% of TLP space
in Poppy, with no flit lost to a full hold buffer, no nak and no replay
(``top_rx_dense``).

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
* The unpacker built with ``REQ1_DATA`` at 0, which ``fdl_top`` no longer
  uses, moves request payload one line a cycle. It drains dense unaligned
  writes at 0.43 flits a cycle and the mix of shapes at 81% of the link
  bound, so ``unpacker_lane1_headers_rate_dense`` and
  ``unpacker_lane1_headers_rate_mix`` still fail on it.
* The receive buffer's output on dense unaligned writes is bounded by the AXI
  manager's write channel at one line a cycle, while the link delivers about
  1.2 lines a cycle of such writes. The buffer then fills and its credits
  hold the peer back. ``inbound_lanes_dense`` left 3,000 TLPs in 6,320
  cycles against 6,311 write lines in Poppy, with input taken at 1.04 lines
  a cycle. A burst that fits in the credits is taken at 2.00 lines a cycle
  (``inbound_lanes_burst``).
* A flit with more than eight TLP starts, which the packing rule forbids,
  loses the starts after the eighth without an error event. Only an
  assertion of the start finder reports it, in simulation.
* The unpacker meets 480 MHz by 29 ps in ``make synth-fdl_tlp_unpacker``,
  and the whole block was not synthesized again after its rework.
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
* A queue picked in one cycle sits out the next, so one function and VC
  streaming one-line TLPs gets one TLP every two cycles.
* A TLP in an input register of the transmit queues waits for every earlier
  TLP of its function and VC in the other input registers, also where the
  ordering rules would let it pass (a posted write behind a completion).
* The transmit queues take a DMA write header together with its last line,
  so the bridge can return B while that line still waits in the input
  register for a free payload bank. This happens only when the payload
  store is nearly full.
* The completion tracker answers outstanding reads of a reset function, or of
  every function at link down, through its sweep, within 515 cycles rather
  than at once.
* A TLP in the receive buffer's two-cycle input pipeline is not yet counted in
  its function's busy bit, so a function reset can end just as such a TLP
  enters.
* A tag orphaned by a function reset stays allocated for the completion
  timeout of the function's reset value (65,536 cycles), not for the timeout
  its read was sent with (1,024 cycles in ``top_late_cpl_reset``, where the
  tag came back about 69,500 cycles after the read was sent). The
  specification does not say which of the two applies.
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
* The translation tests reach no credit-blocked stale request. The transmit
  queues take little beyond the link credits, so a write or read held by
  exhausted credits also holds back the requests behind it on AXI. The race
  test holds its stale writes by withholding their W data, and the burst test
  holds its stale read behind an earlier read of its ARID whose answer is
  held. Design review row 2 is covered only in that form.
* With ``+ats_percent=50`` added by hand (the test list does not carry it for
  these tests), five of the other top-level tests fail in the simulator.
  ``top_func_reset`` trips the function manager's ``ResetWithinBound``
  assertion for VF 2, against the reset bound of the specification.
  ``top_reset_dev_core`` trips the host credit receiver's
  ``NoTakeBetweenSessions`` and ``TakeCovered`` assertions around the dev core
  reset. ``top_reset_host_core`` leaves a translated dev read without a
  response after the host core reset. ``top_link_down`` gets OKAY for a write
  that the model registered while the link was down, which the interface
  specification allows when the write's first beat is taken after link up, so
  the model is at fault there. ``top_shared_pool`` never borrows from the
  shared pool, because write misses slow the writes too much. The first three
  are not yet triaged.
* The ten ``top_ats_*`` tests pass in the simulator on the design with the
  translation cache. They have not yet run in Verilator on that design,
  because its C++ build did not finish in the time available. Before the
  cache was in ``fdl_top`` the testbench built in Verilator.
* The translation tests do not cover a link down with translations or
  invalidations open, an invalidation beyond the queue of 32, or the
  translation fault logs in the error registers.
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
