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
* The specification does not say which error codes are uncorrectable, so the
  containment rule has no expected value and no test. ``top_error_irq``
  checks the error log, the pending vectors, the first-error log and the
  interrupt.
* Place and route and the equivalence check of a netlist have no make target.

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
* ``top_func_reset_shared``: a VF reset with borrowed shared credits in both
  directions and both memories stalling writes overruns its bound, and the
  function manager's ``ResetWithinBound`` assertion fires. The AXI manager
  holds a write of the function whose AW it has presented (AXI does not let
  it withdraw AWVALID) and counts it busy, and the function's other TLPs in
  the receive buffer wait behind that write's remaining beat, because they
  are dropped only when they reach the head of their queue. The fix is to
  stop counting a reset function's presented write and queued TLPs as busy,
  with a reset epoch recorded beside each queued TLP.
* ``top_efficiency_ats`` and ``top_sustained_write_ats`` run the two
  throughput tests with translation on for half of the functions and reach
  88.6% from dev to host (87.4% in Verilator, against 97%) and 12.8%
  (against 95%). A write that misses
  holds the W channel for a round trip to the host, as the specification
  allows, and the random traffic gives every request a page of its own, so
  82% to 87% of translated requests miss.
* ``top_link_down_func_reset``: the host credit receiver's
  ``NoTakeBetweenSessions`` assertion fires in both simulators, a credit take
  between two link sessions. The test passed before the last merges of the
  transmit, credit and receive changes and has not been triaged since.
* Ten top-level tests fail in Verilator only, and pass in the other
  simulator: ``top_link_down_phy``, ``top_link_down_software``,
  ``top_link_down_retrain``, ``top_link_down_partition``,
  ``top_late_cpl_reset``, ``top_partition_full``,
  ``top_partition_idle_shrink``, ``top_error_irq`` and
  ``top_func_reset_target`` report an APB access that never completes, and
  ``top_rx_dense`` fills 93.6% of TLP space from dev to host against 97%.
  These tests first ran in Verilator in the last full run, because the
  testbench's C++ build had been too slow for it before. They are not yet
  triaged. The APB tests call one APB driver from forked processes, which is
  a first suspect.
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
     - -207.9 ps (384 failing endpoints), on the RTL before the last credit
       and completion tracker changes, worst from the translation cache's
       invalidation register into the function manager and in the transmit
       queues' payload allocator (-946 ps before the unit fixes)
     - ``make synth``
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
     - 88.6% dev to host
     - ``make test`` (``top_efficiency_ats``)
   * - Sustained 512-byte writes with translation on for half of the functions
     - 95%
     - 12.8%
     - ``make test`` (``top_sustained_write_ats``)
   * - Test command time on eight cores
     - 10 minutes
     - 16 min from a clean clone (missed); most of it is the 60 top-level
       tests in two simulators and the C++ build of their testbench
     - ``.ci/run``

Targets that were met, in the simulator: random writes and reads filled
99.98% and 99.95% of TLP space (``top_efficiency``), sustained 512-byte writes
100.0% (``top_sustained_write``), and the dense unaligned mix at full rate both
ways 99.88% and 98.91% with no flit lost to a full hold buffer and no replay
(``top_rx_dense``). The receive gap after one uncorrectable flit was 150
cycles against 168 (``top_replay_gap``). A VF reset under traffic took 641
cycles against 2,136 (``top_func_reset``). With all 64 functions enabled and
the other 63 at full traffic both ways, a reset of VF 37 with a lost
completion took 7,529 cycles against 8,704 and every other function kept at
least 95.2% of its earlier bytes (``top_func_reset_target``).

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
* ``fdl_rx_buffer.sv`` holds about 1,060 lines and is not yet split.

Translation

* A translated DMA write whose strobes break exactly at a 512-byte cut queues
  its earlier memory writes unmarked and gives its epoch back at the end of the
  burst, so an invalidation may complete while those writes still wait in the
  transmit queues. The write itself ends with SLVERR.
* A lookup accepted in the cycle a function reset, a translation disable or a
  link down begins can still return ok, because the cache registers that state
  on entry.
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
* With ``+ats_percent=50`` added by hand, five other top-level tests fail in
  the simulator: ``top_func_reset`` trips ``ResetWithinBound`` for VF 2,
  ``top_reset_dev_core`` trips the host credit receiver's
  ``NoTakeBetweenSessions`` and ``TakeCovered`` assertions around the dev core
  reset, and ``top_reset_host_core`` leaves a translated dev read without a
  response after the host core reset. These three are not yet triaged.
  ``top_link_down`` gets OKAY for a write that the model registered while the
  link was down, which the specification allows, so the model is at fault, and
  ``top_shared_pool`` never borrows because write misses slow the writes.
* The DMA bridge testbench compares epoch releases with its model as counts
  per epoch at the end of each test, and accepts either a whole write or none
  for a write whose function was reset while it was outstanding.

Resets and testbench

* No top-level test sends a flit with two corrected FEC groups. The checker's
  unit test (``checker_corrected_groups``) checks that such a flit counts once.
* Throughput windows of one function differ by up to 18.1% between two equal
  windows before a reset, so the 90% check of ``top_func_reset_target`` is
  coarse for a single function.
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
