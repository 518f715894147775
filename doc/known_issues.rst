Known issues
============

Each item is an open failure, a missed target, a weakness or a feature not yet
built, with its reason. Tests named here stay in the suite and are listed in
``dv/known_fail.list`` while they fail. Figures of the top-level tests come
from one run of the whole top-level list in the simulator named in ``tools/``
after the testbench's process-order fixes, and the other figures from the last
full run of ``make test`` in both simulators, unless an item says otherwise.

Not built or not run
--------------------

* The replay protocol models (``make model``) run outside continuous
  integration.
* The test command (``.ci/run``) has not been timed since coverage and the
  proofs joined it. With lint, tests, elaboration and mutants alone it took
  16 min 35 s from a clean clone on the otherwise idle machine, and the C++
  build of the top-level testbench in Verilator was the critical path. The aim
  for all six targets is half an hour.
* ``make coverage`` last failed on one cover point of the test plan,
  ``AccessAfterLinkUp`` (an AXI request in the first cycle the block's link
  state is up). ``top_link_up_first_cycle`` now offers such a request and
  checks that it did, and the three cover points of the plan that had no
  property have one, but ``make coverage`` has not been run again. Lines
  (99.6%) and branches (98.5%) of the RTL met the 90% target, and the tests
  on the known-failure lists add no coverage data.
* No proof yet that TLPs pass from packer to unpacker without loss,
  duplication or reordering, or that replay delivers each sequence number
  exactly once.
* The invalidation proof (``atc_inval``) covers the epoch bookkeeping of
  ``fdl_atc_inval`` alone and is bounded at 30 cycles (14 with link down
  free). The whole-cache proof (``atc``) runs ``fdl_atc`` at two sets of two
  ways, two slots and 4 KB pages, without function resets, from a fixed
  opening of 17 cycles that installs one translation, because from a free
  reset the solvers did not get past cycle 19 in useful time. Its depths are
  in ``formal/README.rst``.
* The credit proof's ``bmc`` task is bounded at 26 cycles, which ends before
  the first shared-pool take reaches the receive buffer (cycle 26, where its
  cover task at depth 27 reaches it). Most of the depth goes into link
  initialization. Its harness joins the two credit halves itself and still
  ends the receive session at a retrain, where ``fdl_credit_manager`` now ends
  it only at link down.
* Place and route and the equivalence check of a netlist have no make target.

Failing tests
-------------

* ``top_single_read``: the completions of one function streaming reads fill
  81.3% of TLP space against 97% (81.1% in Verilator). The AXI manager is not
  what holds them back once the traffic has settled. In a run of
  ``top_single_read`` with a counting monitor bound to the AXI manager and
  ``fdl_top`` (kept out of the project), its read slots refuse reads only in
  the first 4,500 cycles, and after that R carries 0.80 beats a cycle while
  every beat leaves as a completion line within a few cycles. The reads arrive too slowly.
  The dev side's ``s_axi`` takes 0.25 requests a cycle, refuses an AR in
  under 1% of the cycles from cycle 4,000 to 8,000 and never stalls R, while
  the testbench keeps at most 256 requests outstanding, so a request takes
  about 1,000 cycles from AR to its last R beat. The dev side's DMA read
  splitter waits for a free tag in 47% of those cycles, so all 512 tags are
  held for about 970 cycles each, far longer than the round trip of the link.
  At 125 bytes of TLP per beat, 97% needs 0.95 beats a cycle. Between cycles
  5,000 and 11,000 the dev side's completion tracker holds on average 510 of
  its 512 tags, and only 123 of them still wait for their completion. The
  others have their data and wait to be returned on ``s_axi`` R, which carries
  0.80 beats a cycle although RREADY is never low, so the return of read data
  in the completion tracker is the limit.
* ``unpacker_rate_headers``: eight bare headers a flit now start two TLPs in
  every cycle (1,500 cycles with two starts for 3,000 TLPs), but the test
  measures from the first flit taken to the last beat out against 1,500
  cycles, and the 9 cycles from a flit's arrival to its first beat come on
  top (1,509 cycles). The test's bound has no room for that latency.
* ``top_single_write``: function 0 offers a 64-byte write on every cycle with
  no backpressure, and ``s_axi`` takes one on 66.7% of the window's cycles
  against 97% (two writes in every three cycles). The link carries 43.4% of
  TLP space then. Each such write is a header chunk and a line chunk, and the
  transmit queues stream one TLP (20 DWs) a cycle.
* ``top_efficiency_ats`` and ``top_sustained_write_ats`` run the two
  throughput tests with translation on for half of the functions and reach
  89.0% dev to host and 93.0% host to dev (against 97%) and 12.4% (against
  95%). The functions without translation have an outstanding budget of
  their own, so they are offered saturating traffic whatever the translated
  ones do. A write that misses holds the W channel for a round trip to the
  host, as the specification allows, so it stalls the writes of every
  function, and the random traffic gives most requests a page of their own,
  so 80% to 90% of translated requests miss.
* Four new top-level tests follow rules that the designers have specified for
  the DMA bridge but that the RTL does not implement yet, and fail until it
  does.
  ``top_ats_slow_vf``, ``top_ats_parked_reset`` and
  ``top_ats_live_outstanding`` need write data parked while translations are
  outstanding and 32 waiting reads and write lookups. A write that misses
  holds the W channel, so four functions kept only 67% to 89% of their bytes
  and a write without translation waited, and only 24 translation requests
  were outstanding for 40 waiting misses. ``top_ats_reset_behind_arid`` fails
  on the design's ``ResetWithinBound`` assertion, because a read of the reset
  function behind another function's miss holds the reset.

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Required
     - Best figure
     - Measured by
   * - Clock at the slow ASAP7 corner, whole block
     - 480 MHz
     - -100.8 ps (135 failing endpoints), worst in the receive buffer's queue
       heads, then paths from a receive engine's output FIFO into the
       translation cache, the transmit queues and the function manager, and
       the AXI manager's read done FIFO (``syn/README.rst``). The transmit
       queue, function manager and AXI manager ends of these paths were
       changed after that run, and the receive engines have since moved the
       head of that FIFO into a register of its own
     - ``make synth`` (``SYN_TIMEOUT=3600``)
   * - Clock, units alone
     - 0 ps slack
     - every unit meets except ``fdl_tx_store`` (-97.5 ps, 227 failing
       endpoints), from its ``blocked_i`` and ``wr_avoid_i`` ports through the
       bank choice into the macro enables and the free bitmaps. Inside
       ``fdl_tx_queues`` those inputs come from registers
     - ``make synth-<unit>``
   * - Cycles on which ``s_axi`` takes a 64-byte write offered every cycle
     - 97%
     - 66.7%
     - ``make test`` (``top_single_write``)
   * - TLP-space efficiency of the completions, one function streaming reads
     - 97%
     - 80.8%
     - ``make test`` (``top_single_read``)
   * - TLP-space efficiency with translation on for half of the functions
     - 97%
     - 89.0% dev to host, 93.0% host to dev
     - ``make test`` (``top_efficiency_ats``)
   * - Sustained 512-byte writes with translation on for half of the functions
     - 95%
     - 12.4%
     - ``make test`` (``top_sustained_write_ats``)

Targets that were met: random writes and reads filled 99.95% and 99.98% of
TLP space (99.95% and 99.90% in Verilator, ``top_efficiency``), sustained
512-byte writes 100.0% (``top_sustained_write``), and the dense unaligned mix
at full rate both ways 99.76% each way with no flit lost to a full hold
buffer and no replay, the same figures in both simulators (``top_rx_dense``). The receive gap after one uncorrectable flit
was 148 cycles against 168 (``top_replay_gap``). A VF reset under traffic took
427 cycles against 2,136 (``top_func_reset``), and 1,420 with translation on
for half of the functions (``top_func_reset_ats``). With all 64 functions
enabled and the other 63 at full traffic both ways, a reset of VF 37 with a
lost completion took 7,144 cycles against 8,704 (7,196 in Verilator), and
every other function kept at least 93.4% of its earlier bytes
(``top_func_reset_target``). A VF reset with borrowed shared credits and both
memories stalling writes took 206 cycles against 1,536
(``top_func_reset_shared``).

Weaknesses
----------

Transmit path

* A queue's input register waits for every earlier TLP of its function and VC
  in the other input registers, also where the ordering rules would let it
  pass (a posted write behind a completion).
* The transmit queues take a DMA write header with its last line, so the
  bridge can return B while that line waits in the input register for a free
  payload bank. This happens only when the payload store is nearly full.
* The store allocator sets a bank aside for every writer, whether it writes or
  not, so a write can wait a cycle when fewer open banks than writers are
  left.
* The scheduler registers whether a purge waits, so a cycle in which every
  purge candidate was just picked passes without a pick.
* The eligible bits cover three of the largest TLPs, because the scheduler
  registers them. A class short of credits stops one TLP earlier than with
  two.
* Borrow caps of the shared pool are enforced from an estimate that matches
  shared returns to the oldest borrows, so they are a fairness limit and not a
  safety limit.
* The credit unit test (``credit_partition``) starts from the partition that
  was the reset value before, because its repartition steps were written
  against it.

Receive path

* The receive buffer drains dense unaligned writes through the AXI manager's
  write channel at one line a cycle, while the link can deliver about 1.2
  lines a cycle of them. The buffer then fills and its credits hold the peer
  back (``inbound_lanes_dense``).
* A flit with more than eight TLP starts loses the credits of the TLPs past
  the eighth until the next link down, because the start search stops at
  eight (``doc/interface.rst``, "Malformed TLPs").
* A flit with more than eight TLP starts, which the packing rule forbids,
  loses the starts after the eighth without an error event. Only an assertion
  of the start finder reports it.
* When several TLPs are open at a link down, only the first is logged as
  malformed, because the unpacker raises one error event per link down.
* A read tag whose request timed out is not given to a new read until about
  65,536 cycles later, the timeout of the reset value (code 6), although the
  read itself ends with SLVERR at its own timeout. In ``top_late_cpl_timeout``
  (VF 2 at code 0, 1,024 cycles) the held read's tag is first used again
  about 68,000 cycles after the read went out. A completion that arrives
  2,000 cycles after the timeout is dropped and logged as unexpected
  (``top_late_cpl_early``). With the traffic that the testbench drew before
  its process-order fixes, the tag was not used again within 80,000 cycles
  and the late completion, released at cycle 81,268 with the read's own
  generation, was dropped without a log entry. That case is no longer reached
  by a test.
* The completion tracker answers the outstanding reads of a reset function
  through its sweep, one tag a cycle, within 515 cycles rather than at once. At
  link down it answers every read at once.
* A reset function's TLPs that were queued before its reset are dropped or
  answered UR when they reach the head of their queue, also after the reset
  has ended, and are not logged then. No test holds a write or read at the AXI
  manager's input through a whole reset, and the drop of a queued write whose
  AW was not yet presented is reached only a few times.
* Credits are taken as a TLP enters the receive buffer, and that take now
  reaches the credit manager in the cycle the unpacker hands the TLP over.
* The TLPs-received counter (id 11) counts short when TLPs arrive faster
  than one a cycle. The unpacker sends one pulse a cycle from a 4-bit backlog
  that saturates at 15, so ``unpacker_mix`` saw 2,737 pulses for 3,000 TLPs.
  The unpacker tests check only that the count never runs over.

Translation

* The cache's side of the translation enable rule is built and tested in the
  unit test (``atc_enable_clear``). The DMA bridge's side (deciding
  translation at acceptance, keeping it for every piece of a read, and not
  logging the SLVERR a second time) is not yet checked by a test.
* The DMA bridge counts a read of a function in reset as busy until it is
  split, also when it arrived during the reset. A read waits for every earlier
  read with its ARID, so one queued behind another function's translation miss
  can hold the reset for a host round trip, up to that function's translation
  timeout, and past the reset bound. In ``top_func_reset_ats`` such reads kept
  VF 2 busy for up to 172 cycles at a time.
* The DMA bridge keeps 16 reads and 8 writes waiting for translation, so 32
  translations in flight are reached from live traffic only with orphaned
  slots (``top_ats_outstanding`` orphans 16 by a VF reset first).
* The 512 tags (32,768 bits) sit in flops, so that a lookup and the
  invalidation walker can read different sets in the same cycle. Only the data
  RAM is a macro.
* During a burst of misses, retries share the lookup pipeline with new
  lookups, so the lookup rate drops below one a cycle. At link down every
  waiting lookup fails through the pipeline, one a cycle.
* The translation tests reach no credit-blocked stale request, because the
  transmit queues take little beyond the link credits and a request held by
  credits also holds the requests behind it on AXI. The race test holds its
  stale writes by withholding their W data, and the burst test holds its stale
  read behind an earlier read of its ARID. Design review row 2 is covered only
  in that form.
* The top-level translation tests do not cover a link down with translations
  or invalidations open or an invalidation beyond the queue of 32 (the unit
  tests do).
* With ``+ats_percent=50`` added by hand, two other top-level tests fail.
  ``top_link_down`` gets OKAY for a write that the model registered while the
  link was down, which the specification allows, so the model is at fault, and
  ``top_shared_pool`` never borrows because write misses slow the writes.
* The translation tests do not cover an invalidation beyond the queue of 32
  (the unit test does). A link down with parked writes, and with a translation
  request and an invalidation completion held by credits, is covered by
  ``top_ats_parked_link_down`` and ``top_ats_link_down_pending``.
* The DMA bridge testbench compares epoch releases with its model as counts
  per epoch at the end of each test, and accepts either a whole write or none
  for a write whose function was reset while it was outstanding.

Resets, errors and testbench

* Each VF BAR holds 16 pages, and the random traffic gives every open request
  a page of its own. With 256 requests open a side the VF pages are soon all
  held, and new requests then go mostly to the PF, so the throughput tests do
  not spread their load evenly over the functions.
* No top-level test sends a flit with two corrected FEC groups. The checker's
  unit test (``checker_corrected_groups``) checks that such a flit counts once.
* The throughput of one function differs by up to 5% between two equal
  windows before the reset in ``top_func_reset_target``, which is the noise
  under its 90% check.
* No top-level test issues APB accesses of one side from two processes at
  once. The driver would take them in turn through its semaphore.
* After a core reset the link is down for some hundred cycles, so the
  requests that the peer offers toward the ``m_axi`` port in the first cycle
  end with SLVERR at the peer, and the first inbound requests that reach
  ``m_axi`` are those of the traffic after link up.
* The register map leaves some error log outcomes open, and the containment
  test accepts either: whether the host logs ``AXI_MGR_RESP`` for a read that
  it answers CA, whether an unexpected completion is logged on the function
  of its requester ID or without a function (the design logs it on the
  function), whether a function reset clears the function's status word, and
  which header the first-error log holds for an event that belongs to no TLP
  (a burst error, a completion or translation timeout, a translation fault).
* A message-port request offered in the first cycle after a core reset
  completes with UR status. The specification gives no status for a request
  made while the link is down, so the test only requires that it completes.
* Simulation runs in two states from random values in both simulators, so the
  X checks in the assertions never fire.

Mutants
-------

No mutant survives its named test (``make mutants``). Two rows are waived
with their reasons in ``mutants/table.tsv``: m01 leaves a read valid of the
transmit queues undriven, which ``make elab`` refuses but a simulation from
random values cannot see, and m32 reads ``partial_q[block + 1]``, one past
the end for the last block, which both simulators wrap to block 0, so it
computes the same CRC in simulation.
