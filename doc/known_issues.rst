Known issues
============

Each line is an open failure, a missed target, a weakness or a feature not yet
built, with its reason. Tests named here stay in the suite and are listed in
``dv/known_fail.list`` while they fail.

Features not built
------------------

* Address translation cache (``fdl_atc``): not built. DMA addresses go out
  untranslated, translation requests are never issued, and an invalidation
  request is logged as unsupported and never completed, so a host that sends
  one waits for ever. The ten ``top_ats_*`` tests fail on it, and so do
  ``top_efficiency`` and ``top_sustained_write``, which run with translation
  on for half of their functions.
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
     - 95.3% to 96.3% depending on direction and simulator
     - ``make test`` (``top_efficiency``)
   * - Sustained 512-byte DMA writes over 20,000 cycles
     - 95%
     - 76.1%
     - ``make test`` (``top_sustained_write``)

The efficiency test also fails its filler check: the transmitter closes flits
with NOP filler while a posted TLP with credits waits in the transmit queues.
The sustained write test shows the DMA write path accepting about 71% of the
offered W beats, so the limit is the bridge and queue handshake, not credits.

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
* The corrected-group counter was once seen one above the PHY model's count
  of corrected groups delivered (``top_fec_correctable``, one seed); not yet
  explained.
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
