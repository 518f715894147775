Known issues
============

Each item is an open failure, a missed target, a weakness or a feature not yet
built, with its reason. Tests named here stay in the suite and are listed in
``dv/known_fail.list`` while they fail. Figures of the tests come from the
last full run of ``.ci/run``, in both simulators unless an item says
otherwise.

Not built or not run
--------------------

* The replay protocol models (``make model``) run outside continuous
  integration.
* The test command (``.ci/run``) runs lint, tests, elaboration, coverage,
  proofs and mutants and took 32 min 36 s from a clean clone on eight cores
  against the aim of half an hour. A whole-block synthesis on three threads
  shared the machine for most of that run. The Verilator build of the
  top-level testbench is the critical path.
* The three cover points of the test plan that had no property now have one,
  and ``AccessAfterLinkUp`` is reached by ``top_link_up_first_cycle``. The
  tests on the known-failure lists add no coverage data.
* The link proof (``link``) covers the framer, replay buffer, receive flit
  checker and hold buffer, with the CRC replaced by a corrupt flag, and is
  bounded at 22 cycles. The packer and the unpacker are not in any proof, so
  TLPs that straddle flits rely on the unit and top-level tests. The sequence
  wrap is reached by starting the sequence registers at 1,020, because the
  sequence width is a package constant.
* The invalidation proof (``atc_inval``) covers the epoch bookkeeping of
  ``fdl_atc_inval`` alone and is bounded at 30 cycles (14 with link down
  free). The whole-cache proof (``atc``) runs ``fdl_atc`` at two sets of two
  ways, two slots and 4 KB pages, without function resets, from a fixed
  opening of 17 cycles that installs one translation, because from a free
  reset the solvers did not get past cycle 19 in useful time. Its depths are
  in ``formal/README.rst``.
* The credit proof's ``bmc`` task is bounded at 26 cycles, and most of the
  depth goes into link initialization. With two dedicated data lines per
  posted class the shared pool is borrowed and returned within the depth, but
  it runs below one TLP only at cycle 32, and the reclaim exchange, a full
  receive buffer and a second link session are not reached. An unbounded
  ``abc pdr`` run did not close in 1,500 s.
* Only the completion tracker's busy bound is proved (the completion timeout
  plus 8 cycles). The function reset proof still assumes that every other unit
  drops a function's busy bit within 40 cycles of the start of its reset.
* Place and route (``make pnr``) runs outside continuous integration, one
  unit at a time, and the whole block has not been laid out as one. The units
  not laid out are listed in ``syn/README.rst``. The equivalence check of
  ``fdl_err_unit`` leaves its clock crossing unchecked, because the guard for
  crossings is off with two clocks.

Failing tests
-------------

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
* ``unpacker_rate_headers``: eight bare headers a flit now start two TLPs in
  every cycle (1,500 cycles with two starts for 3,000 TLPs), but the test
  measures from the first flit taken to the last beat out against 1,500
  cycles, and the 9 cycles from a flit's arrival to its first beat come on
  top (1,509 cycles). The test's bound has no room for that latency.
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

* ``top_efficiency_ats`` fills 88.31% of TLP space from host to dev against
  97% with translation on for half of the functions (99.95% from dev to
  host), in the simulator named in ``tools/``. A DMA read that misses holds
  every later read of its ARID, whatever their function, so the host's reads
  of translated pages stall the completions of the others. The figure moves
  from build to build between 88% and 98%. It was 97.05% on one build of the
  write side redesign and 93.07% and 88.31% on later ones that changed only
  the timing of write lookups.
* ``top_ats_slow_vf``: one VF whose writes and reads all miss while the host
  answers after 300 to 400 cycles, with the other functions streaming. The
  lowest other function (the PF) moved 89.8% of the bytes it moved without
  that VF, in the simulator named in ``tools/``. The other six stay at
  98.6% or more. The VF offers a request every 8 cycles, but the cache's 32
  translation slots serve one miss in about 18 cycles over a round trip of
  about 570 cycles, so its writes pile up until they reach the limit of 64
  write entries of one function. Its next AW then waits in the input register
  and holds AW for every function. A counting monitor bound to the write table
  (kept out of the project) saw AW held on a function's entry limit for 3,369
  cycles between cycles 12,000 and 18,000, 3,306 of them on the VF's, and on
  the shared blocks for 80 cycles. No limit can absorb a function that is
  offered more than its translations can serve, because AXI has one AW
  channel. The test passes only when the VF's manager keeps its own writes
  within the limits of the specification.
* ``top_ats_link_down_pending`` is failed by its reference model. A read of
  the old session (function 2, cycle 2,038) ends with SLVERR at the link down,
  as the specification requires, but the host had presented its AR on
  ``m_axi`` 3,381 cycles before, held by the memory model's stall, and AXI
  does not let ARVALID fall. When the stall is lifted at cycle 5,736 the model
  has forgotten the read and rejects the AR. Nothing of the old session
  crossed the link in the new one. The specification does not say yet what
  becomes of an inbound read whose AR is on ``m_axi`` at a link down (its
  data and completion are discarded, as for a presented AW at a function
  reset), and the model must follow it.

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
     - -329.9 ps (463 failing endpoints) at the low effort of the whole block,
       all in the DMA bridge's write table (the order lookup of a new write
       against the 128 entries, 274 endpoints) and the transmit payload
       store's bank choice (189 endpoints). Every other instance meets
       (``syn/README.rst``). This run was made before the write side redesign
       of the DMA bridge, and the whole block has not been synthesized since
     - ``make synth`` (``SYN_THREADS=3 SYN_TIMEOUT=3600``)
   * - Clock, units alone
     - 0 ps slack
     - every unit meets except ``fdl_tx_store`` (-97.5 ps, 227 failing
       endpoints), from its ``blocked_i`` and ``wr_avoid_i`` ports through the
       bank choice into the macro enables and the free bitmaps (inside
       ``fdl_tx_queues`` those inputs come from registers), ``fdl_dma_bridge``
       (-52.4 ps, 108 failing endpoints, all in the read table's dependency
       and state registers from its request fields, none on the write side),
       and ``fdl_rx_buffer``, which meets at low effort
       (118.0 ps) but misses at medium effort (-70.3 ps, 912 failing
       endpoints) on a receive engine's head register, from the head through
       the dispatch pop into the load of the whole head
     - ``make synth-<unit>``
   * - Router DRC of ``fdl_msg_port`` and ``fdl_axi_mgr``
     - no violation
     - ``fdl_msg_port``: 739 violations with pins on every track, 1,276 with
       the floorplan of ``syn/pnr/config.mk``. ``fdl_axi_mgr``: 2,426 in its
       one run, 2,417 of them within 0.5 um of a side edge of its 16
       ``fakeregfile_128x64`` macros, most on M4. The macros' own VDD and VSS
       stripes on M4 reach to within 0.05 um of their edge, and the wires
       routed beside them break corner and end-of-line spacing. A routing
       halo on M4 around these macros is the next thing to try
     - ``make pnr-fdl_msg_port``, ``make pnr-fdl_axi_mgr``
   * - Cycles on which ``s_axi`` takes a 64-byte write offered every cycle
     - 97%
     - 66.66%
     - ``make test`` (``top_single_write``)
   * - TLP-space efficiency of the completions, one function streaming reads
     - 97%
     - 94.65%
     - ``make test`` (``top_single_read``)
   * - TLP-space efficiency with translation on for half of the functions
     - 97%
     - 99.95% dev to host, 88.31% host to dev (the simulator named in
       ``tools/``)
     - ``make test`` (``top_efficiency_ats``)
   * - Throughput of the other functions while one VF misses every
       translation against a slow host
     - 90% of their throughput without it
     - 89.8% for the lowest (the simulator named in ``tools/``)
     - ``make test`` (``top_ats_slow_vf``)
   * - Test command time on eight cores
     - half an hour
     - 32 min 36 s, with a synthesis run sharing the machine
     - ``.ci/run``

Targets that were met: random writes and reads filled 99.95% and 100.00% of
TLP space (``top_efficiency``), and sustained 512-byte writes 100.00%
(``top_sustained_write``), and 96.47% with translation on for half of the
functions (``top_sustained_write_ats``, the simulator named in ``tools/``,
99.75% before the write side redesign). 32 translation requests were
outstanding from live DMA traffic (``top_ats_live_outstanding``). The dense
unaligned mix at full rate filled 99.93% and 99.86% with no flit lost to a
full hold buffer and no replay (``top_rx_dense``). The receive gap after one
uncorrectable flit was 148 cycles against 168 (``top_replay_gap``). A VF reset
under traffic took 427 cycles (``top_func_reset``). With all 64 functions
enabled and the other 63 at full traffic both ways, a reset of VF 37 with a
lost completion took 7,225 cycles against 8,704, and every other function
kept at least 91.5% of its earlier bytes (``top_func_reset_target``).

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

* Three changes of the receive path have had no independent review of the
  architecture: the cut-off mark of a request TLP open at link down, the
  second completion lane of the unpacker and the tracker, and the drop of
  invalidation requests and completions held in the receive buffer across a
  link down.
* The Link down section of ``doc/interface.rst`` says that queued posted TLPs
  are dropped. The receive buffer still delivers the posted writes that it
  queued before the link went down.
* The receive buffer drains dense unaligned writes through the AXI manager's
  write channel at one line a cycle, while the link can deliver about 1.2
  lines a cycle of them. The buffer then fills and its credits hold the peer
  back (``inbound_lanes_dense``).
* A flit with more than eight TLP starts loses the credits of the TLPs past
  the eighth until the next link down, because the start search stops at
  eight (``doc/interface.rst``, "Malformed TLPs").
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
* A DMA read that misses holds every later read of its ARID, whatever their
  function, because tags are taken in acceptance order within an ARID. A read
  of a function in reset behind such a miss no longer counts as busy, and it
  fails in its turn after the reset (``dma_reset_read_behind``).
* Each function may hold 64 of the DMA bridge's 128 write entries, 320 of its
  512 parked lines and 16 of its 32 write lookup ids. A function at its entry
  or line limit whose next AW arrives holds AW for every function until one of
  its writes frees what it needs, because AXI has one AW channel (see
  ``top_ats_slow_vf``).
* Write lookups of one function are no longer made in AW order, so the DMA
  bridge testbench matches a write lookup with the earliest waiting write of
  the same function and page. Two such writes whose answers carry different
  epochs could be told apart only by their entries, which the testbench does
  not see.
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
* The translation tests reach no credit-blocked stale request, because the
  transmit queues take little beyond the link credits and a request held by
  credits also holds the requests behind it on AXI. The race test holds its
  stale writes by withholding their W data, and the burst test holds its stale
  read behind an earlier read of its ARID. Design review row 2 is covered only
  in that form.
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
computes the same CRC in simulation. In the last run of ``make mutants`` the
test of m01 caught it, because the undriven valid started at 1 with that
run's random values, so the row stays waived.
