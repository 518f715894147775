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
  one waits for ever. Design review rows 2, 3, 7 and R2-1 have no test yet.
* Line and branch coverage has no make target yet, and the proofs and the
  replay models run outside continuous integration (``make formal``,
  ``make model``).
* No proof yet of transmit queue ordering or of replay delivering each
  sequence number once. The credit proof is bounded at 26 cycles, spends most
  of them on link initialization, and missed a planted fault in the
  eligibility headroom (``formal/README.rst``).
* No top-level test yet of translation, invalidation, a repartition under
  traffic, containment or interrupts.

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
       ``fdl_cpl_tracker`` -55 ps (grant index encoder of the 512-input
       arbiter)
     - ``make synth-<unit>``
   * - Sustained 512-byte DMA writes over 20,000 cycles
     - 95%
     - 76.1%
     - ``make test`` (``top_sustained_write``)

The efficiency target is met (99.98% from the device and 100.00% from the
host in Poppy, ``top_efficiency``), but the test still fails its filler
check. Poppy finds one flit of the device with filler after the measuring
window (cycle 11317), and Verilator stops at a flit of the host at cycle
4493. Neither was traced. The ones traced in an earlier run of the same
test were NOP flits sent while the packer had no complete flit and took the
queues' chunks in every cycle, so for a while the queues delivered less than
a flit per slot (a header chunk and a short tail chunk in most cycles).

The sustained write test shows the DMA write path accepting about 71% of the
offered W beats, so the limit is the bridge and queue handshake, not credits.

Targets that were met: the receive gap after one uncorrectable flit was 148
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
* The corrected-FEC counter (``STAT_COUNT[5]``) counts groups in the flit
  checker, one a cycle from a backlog, while the register map and the PHY
  model count flits with a corrected group. A flit that arrives with two
  corrected groups therefore reads one above the model. With
  ``+seed=205`` in place of the listed seed, ``top_fec_correctable`` fails
  this way in Poppy: one flit to the device carried groups 1 and 2
  corrected, and the device's counter read 45 against 44 delivered. The
  checker should count flits, or give its count as an increment now that the
  counters take several events a cycle.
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
