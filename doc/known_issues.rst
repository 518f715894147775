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
* No top-level test yet of a repartition under traffic, containment or
  interrupts.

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
     - ``fdl_tlp_unpacker`` -697 ps, ``fdl_tx_queues`` -519 ps (store
       allocation to payload RAM address), ``fdl_tx_sched`` -229 ps (credit
       eligibility into the pick arbiter, with the assumed input delay),
       ``fdl_flit_packer`` -166 ps, ``fdl_cpl_tracker`` -55 ps (grant index
       encoder of the 512-input arbiter)
     - ``make synth-<unit>``
   * - TLP-space efficiency, random 64 to 512 byte writes and reads
     - 97%
     - 95.3% to 96.3% with translation off, 66.9% and 68.5% with translation
       on for half of the functions
     - ``make test`` (``top_efficiency``)
   * - Sustained 512-byte DMA writes over 20,000 cycles
     - 95%
     - 76.1% with translation off, 13.2% with translation on for half of the
       functions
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

Both tests now run with ``+ats_percent=50``. The figures with translation on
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
traffic finished in 637 cycles against 2,136 (``top_func_reset``).

Weaknesses found by reasoning, by the unit owners or by mutants
---------------------------------------------------------------

* The test command takes about 15 minutes on eight cores, against an aim of
  ten, most of it in Verilator's C++ build of the two-instance testbench.

* Unpacker drain rate: about 0.36 flits a cycle on a dense mix of unaligned
  TLPs against the link's 0.52, so sustained traffic of that shape fills the
  hold buffer and falls back to go-back-N.
* The receive buffer sends a completion's lines and header one after another,
  so a two-line completion takes three cycles.
* A queue picked in one cycle sits out the next, so one function and VC
  streaming one-line TLPs gets one TLP every two cycles.
* The completion tracker answers outstanding reads of a reset function, or of
  every function at link down, through its sweep, within 515 cycles rather
  than at once.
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
  still waiting is lost, which takes unexpected completions or overflowing
  invalidations at the full rate for several cycles.
* A translation completion is read from its first beat. The specification
  fixes its lower address at 0, so its two DWs are always in that beat, and a
  completion that breaks this rule is not detected.
* Mutants that survive their named test (``mutants/results.tsv``): m01 (an
  undriven read-valid that this seed starts at 1), m03 (link up with credits and the first
  good flit far apart), m11 (message-port read over 16 DWs), m14 (AWLOCK on
  the AXI manager unchecked), m22 (error event fields unchecked), m25
  (non-posted TLP with payload mixed with posted writes in the receive
  buffer), m27 (first-error header registers never read), m31 (unpacker
  counter pulses unchecked), m32 (the checker test builds its flits with the
  CRC module it checks). A mutant whose line has since been rewritten also
  showed that no test bounds how long a ready tag waits for the completion
  tracker's pick.
