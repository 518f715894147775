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

* Reads left open by a link down are not failed when the link goes down.
  They end with SLVERR only at their completion timeout, about 63,800 cycles
  later at the reset value of the timeout, so the specification's rule that
  every outstanding non-posted request fails at link down does not hold. It
  was seen for dev DMA reads with the link taken down by the PHY, by
  ``CTRL.LINK_DOWN`` and by ``CTRL.RETRAIN`` (``top_link_down_phy``,
  ``top_link_down_software``, ``top_link_down_retrain``), and for host reads
  that were still unacknowledged in the replay buffer when four timer
  expiries retrained the link (``top_replay_timer_retrain``).
* A link down from the PHY 300 cycles into a VF reset corrupts data. The
  host receive buffer's line free list takes a push while full
  (``NoPushWhenFull`` fires), and a DMA write of another function then lands
  at host memory with wrong bytes (``top_link_down_func_reset``).
* A VF reset overruns its bound of completion timeout plus 512 cycles when
  the VF holds shared credits in both directions and both memories stall
  writes. The function manager's ``ResetWithinBound`` assertion fires
  (``top_func_reset_shared``).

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
traffic finished in 637 cycles against 2,136 (``top_func_reset``). With all 64
functions enabled and the other 63 at full traffic both ways, a reset of VF 37
with a lost completion took 7,049 cycles against 8,704, and every other
function moved at least 93.2% of the bytes of an equal window before the
reset, 99.6% over all 63 (``top_func_reset_target``). Two equal windows before
the reset differ by up to 6.9% for one function, which is the resolution of
that figure.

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
* A tag orphaned by a function reset stays allocated for the completion
  timeout of the function's reset value (65,536 cycles), not for the timeout
  its read was sent with (1,024 cycles in ``top_late_cpl_reset``, where the
  tag came back about 69,500 cycles after the read was sent). The
  specification does not say which of the two applies.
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
