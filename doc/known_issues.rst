Known issues
============

Each item is an open failure, a missed target, a weakness or a feature not yet
built, with its reason. Tests named here stay in the suite and are listed in
``dv/known_fail.list`` while they fail. Figures come from the last full run of
``make test`` in both simulators unless an item says otherwise.

Not built or not run
--------------------

* Line and branch coverage (``make coverage``), the proofs (``make formal``)
  and the replay models (``make model``) run outside continuous integration.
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

* ``top_replay_timer_retrain`` and ``top_link_down_func_reset`` fail in
  Verilator on the receive buffer's ``Lane0StartsWhenClosed`` assertion, and
  pass in the other simulator. This is a design fault. A request TLP whose
  first beat has entered the receive buffer when the link goes down loses the
  rest of its beats in the unpacker's flush, the buffer keeps its lane open,
  and the next TLP started on that lane breaks the assertion. Without the
  assertion the queue holding that TLP would never move again. Both tests
  passed in Verilator before the testbench gave each side its own traffic
  generator, which changed the traffic that Verilator draws. The fix is to
  mark a TLP that is open at link down as cut off, close its lane, and drop it
  at the head of its queue, freeing the lines it holds and returning the
  credits it took.
* ``top_rx_dense`` fills 96.2% of TLP space from dev to host in Verilator
  against 97% (99.95% and 99.86% in the other simulator). The two simulators
  draw different traffic (see the seeding race below), and the cause of the
  147 NOP flits has not been found.
* ``top_single_write``: one function streaming 64-byte writes fills 43.4% of
  TLP space against 97% in the simulator named in ``tools/``. The AXI
  subordinate takes a write on 5,334 of 8,000 cycles (0.67), counted with a
  monitor on the bridge ports that is not kept in the project. The bridge
  itself offers one 64-byte write a cycle (``dma_line_rate`` takes 256 in 256
  cycles). The DMA write port of the transmit queues takes the header of the
  next TLP only once the header before it commits, which is two cycles after
  that TLP's line was taken, so it takes two one-line TLPs in every three
  cycles and holds the bridge's header output on the third. Even at one TLP a
  cycle, the queues stream 20 DWs a cycle against the 30.7 DWs of TLP space.
* ``top_single_read``: the completions of one function streaming reads fill
  81.3% of TLP space against 97% (81.1% in Verilator). Completions leave the
  AXI manager one line a cycle, its 32 read slots fill, and the reads wait in
  the receive buffer.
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
     - -100.8 ps (135 failing endpoints), worst in the receive buffer's queue
       heads, then paths from a receive engine's output FIFO into the
       translation cache, the transmit queues and the function manager, and
       the AXI manager's read done FIFO (``syn/README.rst``)
     - ``make synth`` (``SYN_TIMEOUT=3600``)
   * - Clock, units alone
     - 0 ps slack
     - every unit meets except ``fdl_tx_bank_alloc`` (-81.8 ps) and
       ``fdl_tx_store`` (-49.4 ps), on read-bank inputs that come from
       registers inside ``fdl_tx_queues``, which meets, and
       ``fdl_dma_bridge`` (-305.6 ps, 265 failing endpoints, with
       ``SYN_TIMEOUT=1200``, since the DMA write parking)
     - ``make synth-<unit>``
   * - TLP-space efficiency, one function streaming 64-byte writes
     - 97%
     - 43.4%
     - ``make test`` (``top_single_write``)
   * - TLP-space efficiency of the completions, one function streaming reads
     - 97%
     - 81.3%
     - ``make test`` (``top_single_read``)
   * - Test command time on eight cores
     - 10 minutes
     - 16 min 35 s from a clean clone on the otherwise idle machine. The C++
       build of the top-level testbench in Verilator is the critical path. It
       ends 12.9 minutes into the run, because it shares the eight job slots
       with every other build and test, and its tests take the rest
     - ``.ci/run``

Targets that were met: random writes and reads filled 99.95% and 99.98% of
TLP space (99.95% and 99.90% in Verilator, ``top_efficiency``), sustained
512-byte writes 100.0% (``top_sustained_write``). With translation on for half
of the functions, random traffic filled 100.00% dev to host and 98.31% host to
dev (``top_efficiency_ats``) and sustained writes 99.44%
(``top_sustained_write_ats``), both in the simulator named in ``tools/``, one
run each. The dense unaligned mix at full rate filled 99.95% and 99.86% both
ways, with no flit lost to a full hold
buffer and no replay in the simulator named in ``tools/`` (``top_rx_dense``,
missed in Verilator, see above). The receive gap after one uncorrectable flit
was 148 cycles against 168 (``top_replay_gap``). A VF reset under traffic took
427 cycles against 2,136 (``top_func_reset``), and 1,426 with translation on
for half of the functions (``top_func_reset_ats``, the simulator named in
``tools/``, after the DMA write parking). With all 64 functions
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
* A flit with more than eight TLP starts, which the packing rule forbids,
  loses the starts after the eighth without an error event. Only an assertion
  of the start finder reports it.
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

Translation

* The specification does not say what becomes of a DMA request accepted
  while its function's translation enable bit is set when software clears the
  bit before the request is split. A request whose result came back before the
  cache registered the cleared bit goes out translated, and a later one ends
  with SLVERR that is not logged.
* A DMA read that misses holds every later read of its ARID, whatever their
  function, because tags are taken in acceptance order within an ARID. A read
  of a function in reset behind such a miss no longer counts as busy, and it
  fails in its turn after the reset (``dma_reset_read_behind``).
* The DMA bridge keeps its 128 write entries, their translations and their
  order pointers in flops, about 24,000 bits, because every entry is checked
  in every cycle. Only the 512 parked lines are in a RAM. The bridge misses
  the clock by 305.6 ps in ``make synth-fdl_dma_bridge SYN_TIMEOUT=1200``
  (223,840 cells, 45,657 registers), which also needs more than the default
  600 seconds. The failing paths run from each entry's relaxed bit and settle
  state through the 128-way pick arbiter into the pick register, and from the
  registered AW through the AWID order table into every entry's B wait bit.
  Each needs one more register stage (a registered ready vector that masks the
  entry just picked, and the order-table lookups taken in the AW register's
  cycle).
* Behind a DMA write miss, short writes are limited by the 128 write entries
  and not by the 512 parked lines. Every entry taken behind the miss is held
  for the translation round trip of about 343 cycles (about 397 with a
  saturated link), so writes of fewer than about 2.7 lines each fill the table
  first. A stream of 64-byte writes behind a miss stops at AWREADY after 128
  writes for the remaining 215 cycles or so.
* Every write lookup holds one of the 32 write lookup ids until its answer is
  back, also one that joins a miss already outstanding for the same page. So
  32 writes to one missing page take every id, and a write of another function
  that would hit waits in the lookup queue for that round trip (about 343
  cycles).
* Invalidation completions of different functions are posted TLPs in
  different transmit queues, which the ordering rules let pass each other, so
  nothing keeps them in arrival order once the translation cache has handed
  them over. On one build of the DMA write parking, ``top_ats_inv_traffic``
  saw the completions of function 0 (tag 26) and function 1 (tag 27), handed
  over one cycle apart in order, cross the link two cycles apart in the other
  order. It passes on the current build.
* A parked write keeps the translation it got before an invalidation and
  holds that invalidation's completion until it leaves, which can be a
  translation round trip when an earlier strict write of its function and VC
  still misses.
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

Mutants that survive their named test (``mutants/results.tsv``): m01 (a read
valid left undriven that this seed starts at 1), m03 (link up with credits and
the first good flit far apart), m11 (message-port read over 16 DWs), m14
(AWLOCK on the AXI manager unchecked), m27 (first-error header registers never
read by the APB unit test), m31 (unpacker counter pulses unchecked) and m32.
m32 reads ``partial_q[block + 1]``, one past the end for the last block, and
both simulators wrap that index to block 0, so it computes the same CRC in
simulation.
