Known issues
============

Each item is an open failure, a missed target, a weakness or a feature not yet
built, with its reason. Tests named here stay in the suite and are listed in
``dv/known_fail.list`` while they fail. Figures come from the last full run of
``make test`` in both simulators unless an item says otherwise.

Not built or not run
--------------------

* The replay protocol models (``make model``) run outside continuous
  integration.
* The test command (``.ci/run``) has not been timed since coverage and the
  proofs joined it. With lint, tests, elaboration and mutants alone it took
  16 min 35 s from a clean clone on the otherwise idle machine, and the C++
  build of the top-level testbench in Verilator was the critical path. The aim
  for all six targets is half an hour.
* ``make coverage`` fails on one cover point of the test plan,
  ``AccessAfterLinkUp`` (an AXI request in the first cycle the block's link
  state is up), which no test reaches, because ``top_link_down`` offers its
  first request when the PHY reports the link up, before credit
  initialization ends. Lines (99.6%) and branches (98.5%) of the RTL meet the
  90% target. Three cover points of the plan have no cover property, and the
  tests on the known-failure lists add no coverage data.
* No proof yet that TLPs pass from packer to unpacker without loss,
  duplication or reordering, or that replay delivers each sequence number
  exactly once.
* The invalidation proof (``atc_inval``) covers the epoch bookkeeping of
  ``fdl_atc_inval`` alone and is bounded at 30 cycles (14 with link down
  free). The walk is a free delay there, and no end-to-end proof on the whole
  translation cache was run, because a completion after a stale use needs
  about 80 cycles over 32,768 tag bits. Function resets are held off in the
  proof.
* The credit proof's ``bmc`` task is bounded at 26 cycles, which ends before
  the first shared-pool take reaches the receive buffer (cycle 26, where its
  cover task at depth 27 reaches it). Most of the depth goes into link
  initialization. Its harness joins the two credit halves itself and still
  ends the receive session at a retrain, where ``fdl_credit_manager`` now ends
  it only at link down.
* Place and route and the equivalence check of a netlist have no make target.

Failing tests
-------------

* ``top_rx_dense`` fills 96.2% of TLP space from dev to host in Verilator
  against 97% (99.95% and 99.86% in the other simulator). The two simulators
  draw different traffic (see the seeding race below), and the cause of the
  147 NOP flits has not been found.
* ``top_single_write``: one function streaming 64-byte writes fills 43.4% of
  TLP space against 97%. Each such write is a header chunk and a line chunk,
  and the transmit queues stream one TLP (20 DWs) a cycle against the 30.7
  DWs of TLP space a cycle, so the packer runs dry.
* ``top_single_read``: the completions of one function streaming reads fill
  94.65% of TLP space against 97% (``make build/test/top_single_read.poppy.result``).
  The completion tracker is no longer what holds them back. A counting monitor
  bound to ``fdl_cpl_tracker`` (kept out of the project) saw the dev side's
  ``s_axi`` R carry 5,858 beats in the 6,000 cycles from 5,000 to 11,000
  (0.80 beats a cycle before the buffer and pick changes). The tracker still
  holds 510 of its 512 tags on average, but 506 of them now wait for their
  completion and only 5 hold data, where 387 did before. The tracker allocates
  0.63 tags a cycle, so a tag waits about 800 cycles for its completion, far
  longer than the link round trip, while the host to dev direction still
  carries 223 NOP flits in 4,167 slots. The next limit is on the host side,
  between the arrival of a read request and its completion on the link, and it
  has not been traced further.
* ``cpl_tracker_rate_mixed`` measures R against one beat a cycle whenever the
  oldest chunk of any ARID has had its data for 8 cycles, with chunks of one or
  two beats on four ARIDs. R missed 263 of 19,004 such cycles (266 of 19,047
  in Verilator, and 1,592 of 20,000 before the buffer and pick changes). ``cpl_tracker_rate``, with two-beat
  chunks only, missed none. The remaining misses have not been traced. Likely
  causes are a held write forced over a read when both held entries are full,
  and the rule that a chained pick gives the next cycle back to the round
  robin when another head is waiting.
* ``top_efficiency_ats`` and ``top_sustained_write_ats`` run the two
  throughput tests with translation on for half of the functions and reach
  89.3% and 88.5% (87.8% from dev to host in Verilator, against 97%) and
  12.3% (against 95%). A write that misses holds the W channel for a round
  trip to the host, as the specification allows, and the random traffic gives
  most requests a page of their own, so 84% to 90% of translated requests
  miss.
* ``unpacker_rate_headers``: eight bare headers a flit now start two TLPs in
  every cycle (1,500 cycles with two starts for 3,000 TLPs), but the test
  measures from the first flit taken to the last beat out against 1,500
  cycles, and the 9 cycles from a flit's arrival to its first beat come on
  top (1,509 cycles). The test's bound has no room for that latency.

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
   * - TLP-space efficiency, one function streaming 64-byte writes
     - 97%
     - 43.4%
     - ``make test`` (``top_single_write``)
   * - TLP-space efficiency of the completions, one function streaming reads
     - 97%
     - 81.3%
     - ``make test`` (``top_single_read``)
   * - TLP-space efficiency with translation on for half of the functions
     - 97%
     - 89.3% dev to host, 88.5% host to dev
     - ``make test`` (``top_efficiency_ats``)
   * - Sustained 512-byte writes with translation on for half of the functions
     - 95%
     - 12.3%
     - ``make test`` (``top_sustained_write_ats``)

Targets that were met: random writes and reads filled 99.95% and 99.98% of
TLP space (99.95% and 99.90% in Verilator, ``top_efficiency``), sustained
512-byte writes 100.0% (``top_sustained_write``), and the dense unaligned mix
at full rate both ways 99.95% and 99.86% with no flit lost to a full hold
buffer and no replay in the simulator named in ``tools/`` (``top_rx_dense``,
missed in Verilator, see above). The receive gap after one uncorrectable flit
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

* The specification does not say what becomes of a DMA request accepted
  while its function's translation enable bit is set when software clears the
  bit before the request is split. A request whose result came back before the
  cache registered the cleared bit goes out translated, and a later one ends
  with SLVERR that is not logged.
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
* The cache keeps two error events per source. A third event from a source
  whose two are still waiting is lost.
* A translation request or invalidation completion that the transmit queues
  have not taken when the link goes down still leaves afterwards, because the
  offer is never withdrawn. An answer to that request is dropped as an
  unexpected completion.
* A translation completion is read from its first beat. The specification
  fixes its lower address at 0, so a completion that breaks this rule is not
  detected.
* The translation tests reach no credit-blocked stale request, because the
  transmit queues take little beyond the link credits and a request held by
  credits also holds the requests behind it on AXI. The race test holds its
  stale writes by withholding their W data, and the burst test holds its stale
  read behind an earlier read of its ARID. Design review row 2 is covered only
  in that form.
* The translation tests do not cover a link down with translations or
  invalidations open or an invalidation beyond the queue of 32 (the unit test
  does).
* With ``+ats_percent=50`` added by hand, two other top-level tests fail.
  ``top_link_down`` gets OKAY for a write that the model registered while the
  link was down, which the specification allows, so the model is at fault, and
  ``top_shared_pool`` never borrows because write misses slow the writes.
* The DMA bridge testbench compares epoch releases with its model as counts
  per epoch at the end of each test, and accepts either a whole write or none
  for a write whose function was reset while it was outstanding.

Resets, errors and testbench

* The AXI, message and PHY agents of the top-level testbench make their random
  generators in an initial block, which races the test's seed call at time
  zero. The simulator named in ``tools/`` runs the agents' blocks last, so its
  agents draw from their default seeds, while Verilator's draw from the test
  seed, and the two simulators run different traffic. With the generators
  made at their declaration, so that both use the test seed,
  ``top_late_cpl_timeout`` fails in the simulator: the held read's tag (291)
  is not given to a new read within 80,000 cycles and the late completion is
  not logged. This is not yet triaged.
* Each VF BAR holds 16 pages, and the random traffic gives every open request
  a page of its own. With 256 requests open a side the VF pages are soon all
  held, and new requests then go mostly to the PF, so the throughput tests do
  not spread their load evenly over the functions.
* A generator request that waits for room while a core reset flushes its
  agent is dropped after the flush, and its page stays taken.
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
