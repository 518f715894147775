Known issues
============

Each line is an open failure, a missed target, a weakness or a feature not yet
built, with its reason. Tests named here stay in the suite and are listed in
``dv/known_fail.list`` when they fail.

Features not built
------------------

* Address translation cache (``fdl_atc``): not built. DMA addresses go out
  untranslated, translation requests are never issued, and an invalidation
  request is logged as unsupported and never completed, so a host that sends
  one waits for ever.
* Formal proofs run outside continuous integration (``make formal``), and
  line and branch coverage has no make target yet.
* ``STAT_TLP_TX`` is never pulsed, because the counter input takes one pulse a
  cycle and up to eight TLPs can start in one flit. The TLPs-sent counter reads
  0 (``top_apb_regs`` fails on it).

Missed targets
--------------

* Clock: the block misses 480 MHz at the slow ASAP7 corner. The first
  synthesis of the whole block gave a worst setup slack of -1,119 ps
  (``make synth``), with the unpacker's start planner, the transmit
  scheduler's head update and the completion tracker's pick as the worst
  paths. The unit results are in ``syn/README.rst``.
* TLP-space efficiency: the transmitter closes flits with NOP filler while
  TLPs are queued but not yet offered to the packer, so ``top_efficiency`` and
  ``top_sustained_write`` fail their filler check. The queues stream at most
  two chunks a cycle and a 4-DW header takes a whole chunk slot.
* Unpacker drain rate: about 0.36 flits a cycle on a dense mix of unaligned
  TLPs against the link's 0.52, so sustained traffic of that shape fills the
  hold buffer and falls back to go-back-N.

Weaknesses found by reasoning or by the unit owners
---------------------------------------------------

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
