Known issues
============

Each item is an open failure, a missed target, a weakness or a feature not yet
built, with its reason. Tests named here stay in the suite and are listed in
``dv/known_fail.list`` while they fail. Figures from the simulator named in
``tools/`` and from Verilator are marked where only one of them was run.

Not built or not run
--------------------

* Line and branch coverage (``make coverage``), the proofs (``make formal``)
  and the replay models (``make model``) run outside continuous integration.
* ``make coverage`` has not been run in full. In two attempts at the C++
  build of the top-level testbench with coverage, the compilers were killed
  when the shared machine ran out of memory, and the build was then stopped
  for lack of time. The 62 top-level tests, and with them ``fdl_top``, the
  error unit and every test plan cover point, are therefore in no coverage
  figure yet. The unit tests alone reach 98.9% of the lines and 97.0% of the branches of
  the RTL they build, and ``fdl_reg_file`` has the fewest branches (85.7%)
  and ``fdl_axi_mgr_wr`` the fewest lines (89.9%)
  (``make coverage TEST_LISTS=...`` with the unit test lists, which fails on
  the missing cover points).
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
  the first shared-pool take reaches the receive buffer (cycle 26, the depth
  of its cover task is now 27). Most of the depth goes into link
  initialization. Depth 28 ran into the 900 s limit on a loaded machine with
  both engines tried.
* In the last ``make formal``, run on a machine loaded far beyond its cores,
  every task ran into its 900 s limit except the credit cover task and the
  function reset proof, which passed. The proofs and their depths are listed
  in the verification plan.
* ``top_link_down_func_reset`` and ``top_reset_dev_core_ats`` have not been
  run in Verilator since credits are taken as a TLP enters the receive
  buffer. They pass in the other simulator. Nor has the whole block been
  synthesized since, and the take now reaches the credit manager in the cycle
  the unpacker hands the TLP over.
* ``top_reset_dev_apb``, ``top_reset_host_apb`` and ``top_containment``, and
  the reworked first-cycle requests of ``top_reset_dev_core``,
  ``top_reset_host_core``, ``top_reset_first_cycle_dev`` and
  ``top_reset_first_cycle_host``, have run in the simulator named in
  ``tools/`` only. Verilator builds the testbench with them without a warning,
  but their Verilator runs have not been done.
* Place and route and the equivalence check of a netlist have no make target.
* The top-level testbench now gives each side its own traffic generator, so
  most top-level tests draw other traffic than in the last full run. Of the
  figures below, those of ``top_efficiency``, ``top_rx_dense`` and
  ``top_func_reset_target`` were measured again with the new traffic. The
  others come from the earlier traffic.

Failing tests
-------------

* ``top_single_write``: one function streaming 64-byte writes fills 43.4% of
  TLP space against 97%. Each such write is a header chunk and a line chunk,
  and the transmit queues stream one TLP (20 DWs) a cycle against the 30.7
  DWs of TLP space a cycle, so the packer runs dry. Credits no longer limit
  it.
* ``top_single_read``: the completions of one function streaming reads fill
  80.7% of TLP space against 97%. Completions leave the AXI manager one line a
  cycle, its 32 read slots fill, and the reads wait in the receive buffer.
* ``top_efficiency_ats`` and ``top_sustained_write_ats`` run the two
  throughput tests with translation on for half of the functions and reach
  89.7% from dev to host (87.4% in Verilator on earlier RTL, against 97%)
  and 12.8% (against 95%). A write that misses holds the W channel for a
  round trip to the host, as the specification allows, and the random
  traffic gives every request a page of its own, so 82% to 87% of translated
  requests miss.
* ``unpacker_rate_headers``: eight bare headers a flit drain at 1.97 TLPs a
  cycle against 2, because completions to DMA tags share one completion port,
  which takes one beat a cycle.
* ``unpacker_lane1_headers_rate_dense`` and ``unpacker_lane1_headers_rate_mix``
  test the unpacker with request payload on lane 0 only (``REQ1_DATA`` 0), a
  configuration ``fdl_top`` no longer builds. It drains dense unaligned writes
  at 0.43 flits a cycle and the mix at 81% of the link bound.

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
     - -143.1 ps (165 failing endpoints) before the latest fixes of the
       function manager, transmit queue misc port, unpacker and packer paths.
       The run after them was killed three times for lack of memory and has no
       figure. The credit manager (-137.9 ps) and the receive buffer
       (-107.0 ps) were the worst paths that those fixes leave
     - ``make synth`` (``SYN_TIMEOUT=3600``)
   * - Clock, units alone
     - 0 ps slack
     - every unit meets except ``fdl_tx_bank_alloc`` (-81.8 ps) and
       ``fdl_tx_store`` (-49.4 ps), on read-bank inputs that come from
       registers inside ``fdl_tx_queues``, which meets by 56.9 ps
     - ``make synth-<unit>``
   * - TLP-space efficiency, one function streaming 64-byte writes
     - 97%
     - 43.4%
     - ``make test`` (``top_single_write``)
   * - TLP-space efficiency of the completions, one function streaming reads
     - 97%
     - 80.7%
     - ``make test`` (``top_single_read``)
   * - TLP-space efficiency with translation on for half of the functions
     - 97%
     - 89.7% dev to host
     - ``make test`` (``top_efficiency_ats``)
   * - Sustained 512-byte writes with translation on for half of the functions
     - 95%
     - 12.8%
     - ``make test`` (``top_sustained_write_ats``)
   * - Test command time on eight cores
     - 10 minutes
     - not measured: both runs from a clean clone after the scheduling and
       build changes were stopped, after 23 and 33 min at load averages of 60
       to 210 on the eight shared cores, when most top-level tests in the
       simulator had hit the 900 s test limit (16 min before the changes)
     - ``.ci/run``

Targets that were met, in the simulator: random writes and reads filled
99.98% and 99.95% of TLP space (``top_efficiency``), sustained 512-byte writes
100.0% (``top_sustained_write``), and the dense unaligned mix at full rate both
ways 99.88% and 98.91% with no flit lost to a full hold buffer and no replay
(``top_rx_dense``). The receive gap after one uncorrectable flit was 148
cycles against 168 (``top_replay_gap``). A VF reset under traffic took 427
cycles against 2,136 (``top_func_reset``), and 1,420 with translation on for
half of the functions (``top_func_reset_ats``). With all 64 functions enabled and
the other 63 at full traffic both ways, a reset of VF 37 with a lost
completion took 7,660 cycles against 8,704 and every other function kept at
least 92.5% of its earlier bytes (``top_func_reset_target``).

The test command's time goes mostly to four kinds of job, measured with
``time`` on single steps and read as CPU seconds, because the machine was
shared. The simulator's top-level tests took 20 to 160 s each in the last
full run of ``make test``, about 2,400 s in all, and ``top_link_config`` alone takes 40 CPU
seconds on a quiet machine, 7 of them to load the compiled image. The C++
build of the top-level testbench in Verilator takes about 1,900 CPU seconds
at Verilator's default ``-Os`` (scaled from single files) and about 800 with
the flags of the Makefile (520 with none of it optimized),
after 90 s of Verilation on one core. Its top-level tests took 333 CPU seconds
in all at ``-Os`` and run up to 1.8 times as long with the testbench code
unoptimized. Each of the 26 unit testbenches takes 30 to 50 CPU seconds to
build in Verilator. Lint (``make lint``, 37 CPU seconds), elaboration
(``make elab``, 5) and the mutants (``make mutants``, 160) are small. The sum is about 5,000 CPU seconds, so the command needs
more than ten minutes even on eight idle cores until the top-level tests in
the simulator get faster. Under a load average of 60 to 210 the simulator
also restarted most top-level runs from the beginning after an internal fault
(``tools/README.rst``), so ``top_link_config`` took 103 CPU seconds, and the
900 s limit of a test ended most of them.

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
* A flit with more than eight TLP starts, which the packing rule forbids,
  loses the starts after the eighth without an error event. Only an assertion
  of the start finder reports it.
* ``top_rx_dense`` tells the receive path that takes one line a cycle from the
  current one only through its 97% efficiency check, which was not run against
  the older configuration.
* The completion tracker answers the outstanding reads of a reset function
  through its sweep, one tag a cycle, within 515 cycles rather than at once. At
  link down it answers every read at once.
* A request TLP whose first beat has entered the receive buffer when the link
  goes down loses the rest of its beats in the unpacker's flush. The receive
  buffer keeps that TLP open, so its queue's head never becomes ready and the
  next TLP started on its lane breaks the ``Lane0StartsWhenClosed`` or
  ``Lane1StartsWhenClosed`` assertion. This was found by reading the RTL, and
  no test has been seen to reach it.
* ``fdl_rx_buffer.sv`` holds about 1,060 lines and is not yet split.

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
  VF 2 busy for up to 172 cycles at a time, while the completion tracker held
  the reset longer. Writes that arrive during a reset no longer count as busy.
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
  invalidations open, an invalidation beyond the queue of 32 (the unit test
  does), or the translation fault logs in the error registers.
* With ``+ats_percent=50`` added by hand, two other top-level tests fail in
  the simulator. ``top_link_down`` gets OKAY for a write that the model
  registered while the link was down, which the specification allows, so the
  model is at fault, and ``top_shared_pool`` never borrows because write
  misses slow the writes. ``top_func_reset``, ``top_reset_dev_core`` and
  ``top_reset_host_core`` with translation on run in the suite
  (``top_func_reset_ats``, ``top_reset_dev_core_ats``,
  ``top_reset_host_core_ats``).
* The DMA bridge testbench compares epoch releases with its model as counts
  per epoch at the end of each test, and accepts either a whole write or none
  for a write whose function was reset while it was outstanding.

Resets and testbench

* No top-level test sends a flit with two corrected FEC groups. The checker's
  unit test (``checker_corrected_groups``) checks that such a flit counts once.
* The throughput of one function differs by up to 6.5% between two equal
  windows before the reset in ``top_func_reset_target``, which is the noise
  under its 90% check.
* Each VF BAR holds 16 pages, and the random traffic gives every open request
  a page of its own. With 256 requests open a side the VF pages are soon all
  held, and new requests then go mostly to the PF, so the throughput tests do
  not spread their load evenly over the functions.
* No top-level test issues APB accesses of one side from two processes at
  once. The driver would take them in turn through its semaphore.
* The AXI, message and PHY agents of the top-level testbench make their random
  generators in an initial block, which races the test's seed call at time
  zero. The simulator named in ``tools/`` runs the agents' blocks last, so its
  agents draw from their default seeds, while Verilator's draw from the test
  seed. With the generators made at their declaration, so that both use the
  test seed, ``top_late_cpl_timeout`` fails in the simulator: the held read's
  tag (291) is not given to a new read within 80,000 cycles and the late
  completion is not logged. This is not yet triaged.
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

Mutants that survive their named test (``mutants/results.tsv``): m01 (a read
valid left undriven that this seed starts at 1), m03 (link up with credits and
the first good flit far apart), m11 (message-port read over 16 DWs), m14
(AWLOCK on the AXI manager unchecked), m22 (error event fields unchecked), m27
(first-error header registers never read), m31 (unpacker counter pulses
unchecked) and m32. m32 reads ``partial_q[block + 1]``, one past the end for
the last block, and both simulators wrap that index to block 0, so it computes
the same CRC in simulation.
