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
* The tests on the known-failure lists add no coverage data.
* The link proof (``link``) covers the framer, replay buffer, receive flit
  checker and hold buffer, with the CRC replaced by a corrupt flag, and is
  bounded at 22 cycles. The sequence wrap is reached by starting the sequence
  registers at 1,020, because the sequence width is a package constant.
* The TLP proof (``tlp_path``) fails: its ``bmc`` task has not closed at depth
  16, the least depth at which a TLP reaches the unpacker's ports (the first
  leaves at cycle 15). The best run passed steps 0 to 14 in about eight
  minutes and left step 15 undecided after twelve more, and a run of step 15
  alone was still undecided after 21 minutes. The task is left out of ``make
  formal``. Both units are sized by package constants, so the model runs at
  full size. No TLP that crosses flits is therefore checked by a proof, and
  TLPs rest on the unit tests and on the same properties bound as assertions
  in every top-level test.
* The requirement's proof that no TLP is lost, duplicated or reordered from
  the packer through the framer, checker and unpacker is not reached.
  ``tlp_path`` joins the packer straight to the unpacker over a channel that
  hands over every flit once and in order. No framer, replay buffer or receive
  flit checker sits between them, and no flit is dropped or corrupted. The
  link proof has the replay units and a channel that drops flits and flags
  them uncorrectable, but carries no TLPs. The two proofs meet only at the
  flit hand-over, and no model holds the packer, the replay units and the
  unpacker together.
* The ``straddle`` fault task of ``tlp_path`` (a copy of the unpacker that
  drops every TLP whose header starts in the last three DWs of a flit) did not
  find its fault in 15 minutes on step 15, nor in 18 minutes on step 16 alone,
  so it is not part of ``make formal``. The fault is caught by
  ``TlpInStreamOrder`` in ``top_dma``.
* The ``tlp_path`` ``cover`` task, which ``make formal`` runs, took 174 s
  and 484 s in two runs but reached a 900 s limit twice at a load average of
  about 40. Its limit is 1,800 s, and on a heavily loaded machine it can
  still fail.
* The invalidation proof (``atc_inval``) covers the epoch bookkeeping of
  ``fdl_atc_inval`` alone and is bounded at 30 cycles (14 with link down
  free). The whole-cache proof (``atc``) runs ``fdl_atc`` at two sets of two
  ways, two slots and 4 KB pages, without function resets, from a fixed
  opening of 17 cycles that installs one translation, because from a free
  reset the solvers did not get past cycle 19 in useful time. Its depths are
  in ``formal/README.rst``.
* The credit proof's ``bmc`` task is bounded at 27 cycles, and most of the
  depth goes into link initialization. With two dedicated data lines per
  posted class the shared pool is borrowed and returned within the depth, but
  it runs below one TLP at cycle 26, inside the depth. The lowering of a
  reclaimed limit, a full receive buffer and a second link session are not
  reached, so the reclaim race with a pick in flight and the debits that a
  link down cuts are checked only by the credit unit tests
  (``credit_reclaim_in_flight``, ``credit_debit_link_down``). An unbounded
  ``abc pdr`` run did not close in 1,500 s.
* The busy bounds of the completion tracker (the completion timeout plus 8
  cycles), the AXI manager (never busy for a function in reset) and the
  message port (315 cycles after the later of the start of the reset and the
  last TLP of the function taken on ``msg_tx``) are proved and taken by the
  function reset proof. It still assumes that the DMA bridge, transmit
  queues, translation cache and receive buffer drop a function's busy bit
  within 40 cycles of the start of its reset. The receive buffer's proved
  bound (``rxb_busy``) holds only from the function's last arrival, with a
  configuration request on offer allowed, because the host may send to a
  function in reset. The assumption is known to be wrong for the
  transmit queues and the DMA bridge, whose proofs (``txq_busy``,
  ``dma_busy``) found no bound. The queues' pick logic purges about one queued
  TLP of the function a cycle, so by reading a backlog of 512 headers takes
  about 512 cycles, and a completion of a function whose own posted TLPs are
  held by credits waits with them (see Transmit path under Weaknesses). The
  bridge counts writes that
  have not started, as the next item describes. The queues' proof is bounded
  at 11 cycles and only shows that a function holding no TLP there is not
  busy.
* The DMA bridge keeps a function in reset busy for an AW that has not
  started, although the specification says that it waits only for writes that
  had started to leave and reads that had started to send their requests. An
  AW taken before the reset that waits in the write table's intake register
  keeps counting as busy, because that register takes its reset mark only
  when it accepts the AW. Both covers of the ``dma_busy`` proof's ``findings``
  task reach this case, at reduced table sizes. In the second trace function 1
  has five AWs taken and the accelerator offers one W beat. The fifth AW waits
  in the intake register for an entry, because the function's four entries
  wait for their W beats and so are never picked or freed. The function enters
  reset and stays busy for the 13 cycles to the end of the trace with nothing
  at all going to the transmit queues. In the first trace an AW of function 2
  waits there in the same way while no tag is offered. By reading, entries and
  parking room can also be held by other functions' writes waiting for B or a
  translation. Marking the AW while it waits puts a flag and a copy of the
  taken entry on the write pick's ready path, which then misses the clock in
  synthesis of ``fdl_dma_bridge``. Reads do not hold a reset this way: a read
  that a reset meets in the splitter's queue, or while it is being split, is
  marked to fail and stops counting as busy.
* The message port's bound rests on two rules that are not proved: misc
  port 2 of the transmit queues never stalls for more than two cycles in a
  row, and no two completion starts reach the port in consecutive cycles.
  A link that holds its credits can fill the queues and stall misc port 2
  for longer, and one flit can carry several small completions. The
  function reset proof also assumes that ``msg_tx`` takes no TLP of a
  function more than 40 cycles into its reset. Nothing at the ports tells
  the accelerator in time that a reset has begun, so a user that keeps
  sending TLPs of the function can hold its reset beyond the completion
  timeout plus 512 cycles.
* The translation cache's reset walk and invalidation queue release a
  function in reset within 2 (sets + 1) + 4 cycles (``atc_busy``), which is
  134 cycles at the package's 64 sets, so the 40-cycle assumption of the
  function reset proof does not hold for the cache at full size. The open
  lookups of a function in reset have no proved bound, because the
  ``lookups`` task of ``atc_busy`` timed out with ``abc pdr`` after 2,400 s,
  so that proof keeps the 40-cycle assumption for the cache.
* Place and route (``make pnr``) runs outside continuous integration, one unit
  at a time, and the whole block has not been laid out as one. The credit
  manager, packer, unpacker, completion tracker, receive buffer, DMA bridge,
  translation cache and AXI manager were laid out on the RTL as it stands,
  ``fdl_tx_queues`` on RTL that differs only by a comment, and the other
  seven units on RTL that differs from today's only by options of
  ``fdl_fifo`` and ``fdl_rr_arb`` that they leave off, and were not laid out
  again. ``make pnr`` as a whole, which takes about two hours, was not run
  on the RTL as it stands. The combinational logic of ``fdl_top`` itself (the
  ORs of the busy vectors and counter events between the units) lies in no
  unit, so it is timed only by ``make synth``. The
  equivalence check of ``fdl_err_unit`` leaves its clock crossing unchecked, because the guard for crossings is off with two clocks.
  Where the RTL leaves a value open, as in a read that can pass the end of an
  array, the equivalence checks let the netlist take any value, so the netlist
  can differ there from what a simulation of the RTL shows as x.

Failing tests
-------------

* ``dma_reset_intake`` and ``dma_reset_intake_others``: an AW taken before
  its function's reset waits in the write table's intake register, in the
  first test behind the function's own 64 entries and in the second behind
  parking room held by the writes of functions 2 and 3 waiting for their
  translations. The function then enters reset. We expect it to stop counting
  as busy once only that unstarted AW is left, as the specification says. It
  stays busy for the 160 cycles that the tests allow, in both simulators.
  This is the intake case of the DMA bridge's busy bits above. When the AW
  later gets its entry it is not failed, although the reset met it, so in the
  event simulator, which runs on past the first error, the tests also report
  that it did not fail.
* ``top_single_read``: the completions of one function streaming reads fill
  96.98% of TLP space against 97% in the simulator named in ``tools/``. The
  host's ``m_axi`` R channel is the limit. A counting monitor on the host's AXI
  manager (kept out of the project) saw R carry a beat on each of the 8,000
  cycles of the window. The test's reads of 64 to 512 bytes use only part of
  most 128-byte beats, and the completions made from those 8,000 beats come to
  238,476 DWs with their headers, 97.01% of the window's TLP space. No change
  on the host side can go past that with this traffic, because R cannot carry
  more than one beat a cycle and each read already asks for only the lines it
  touches.
* ``top_single_write``: the AXI subordinate takes a 64-byte write on 89.78% of
  cycles against 97% (58.43% of TLP space) in both simulators. The transmit
  queues take one such write a cycle (``tx_queues_line_rate``), and every
  write that the testbench offers is taken, but it offers one on only about
  90% of cycles. The posted credits of VC0 are the limit. A counting monitor
  of the credit manager, the queues and both AXI ports (kept out of the
  project) saw the class's eligible bit low on about a tenth of the cycles,
  with all 24 of its dedicated data lines and about 175 lines of the shared
  pool in flight, and the rest of the pool under the reserve that the bit
  keeps. About 198 lines in flight at 0.90 writes a cycle give a loop of
  about 221 cycles, of which about 47 lie between the host unpacker and the
  last W beat on the host's ``m_axi``. Writes therefore wait about 143 cycles
  in the transmit queues, and each holds one of the 256 pages of the PF BAR in
  the testbench for that time, which is what slows the offers. At 97% the
  class would need about 214 lines in flight plus its reserve, against 216.
* ``top_efficiency_ats`` fills 87.51% of TLP space from dev to host and
  83.77% from host to dev against 97%, with translation on for half of the
  functions, in the event simulator. The same run with the posted stall report
  tied off in a copy of the design gives the same figures, so the stalls are
  not the cause. The host's reads of functions at their completion share go
  through the held lists (see Receive path under Weaknesses).
* ``top_rx_too_many_starts`` fills 91.74% of TLP space from host to dev after
  the retrain, against 97% (98.82% dev to host), in the event simulator. The
  PF's completion share is full in the dense traffic after the retrain, and
  its requests then go through the held list (see Receive path under
  Weaknesses). Which direction falls short, and by how much, changes from
  build to build.
* ``inbound_share_larger_head``: the share function holds its share, a
  two-unit read of it on VC 0 is held, and sixteen one-unit reads of it on
  VC 1 are held behind it. As its units come back one at a time, each goes to
  a one-unit read of VC 1, and the two-unit read is still not carried out
  after four units came back, against a bound of three (see Receive path
  under Weaknesses).
* ``cpl_tracker_rate_mixed``: R missed 1 of 18,588 cycles on which an ARID's
  oldest chunk had its data. A read loses its cycle when all four held
  completion writes wait and the oldest of them is in the bank of the read
  (see the weakness under Receive path). It fails in the event simulator and
  passes in Verilator.
* ``top_ats_slow_vf``: VF 5 offers a 256-byte write or read every 8 cycles,
  in turn, each on a 4 KB page it has not used before, so every one misses,
  and the host answers each translation after 300 to 400 cycles. The PF and
  VFs 1 to 7 other than VF 5 stream 256-byte writes and reads both ways, all
  on TC 0. Each side keeps at most 256 requests open, and a request holds a
  page of the peer's BAR of its function until it ends, so each VF keeps at
  most 16 requests open a side (its BAR has 16 pages) and the PF the rest.
  VF 5's own requests have a budget of 256 apart from these. Each function's
  bytes over 8,000 cycles, starting 1,000 cycles after VF 5 starts, are
  compared with an 8,000-cycle window before it started. The lowest other
  function moved 59.2% of the bytes it moved without that VF, in the event
  simulator. The figure holds only for these limits. Functions that keep
  more requests open, or a VF offered at the other functions' rate, are left
  less. The cache's 32 translation slots serve one miss in about 18 cycles
  over a round trip of about 570 cycles, so the VF's writes pile up until
  they reach the limit of 64 write entries of one function. Its next AW then
  waits in the input register and holds AW for every function. No limit can
  absorb a function that is offered more than its translations can serve,
  because AXI has one AW channel. The test passes only when the VF's manager
  keeps its own writes within the limits of the specification.
* ``top_rx_dense`` fills 73.12% of TLP space from host to dev and 96.40%
  from dev to host in the event simulator. The side whose generator holds its
  256 reads in flight offers too few writes, because the generator waits for
  its read budget before it draws the next request. In this run that side is
  the host, and the dev side falls short for the reason that follows. The PF answers most of the host's reads, because the
  VF BARs of the testbench have few pages (579 of 904 in one window of 8,000
  cycles), and its completions wait some 390 cycles in the dev's transmit
  queues, where its function and VC gets one turn in each round of the round
  robin over the busy functions and VCs, shared with its own posted writes. Its
  share of 96 units then holds its later reads in the receive buffer, where
  they go through the held lists. Which generator runs out first depends on
  the build, the seed and the shares.
* ``top_session_software_pulse``: reads whose requests had not been sent when
  software pulsed ``CTRL.LINK_DOWN`` (two APB writes at a 1.5 ns APB clock)
  get no response within 1,024 cycles, in the event simulator at cycles
  14,176, 78,519 and 86,442 of the run. The splitter marks such a read to
  fail, but failing it takes a completion tracker tag, and none is free. The
  reads whose MRds had left when a link down came end with SLVERR at once, but
  their tags stay held until a completion or their timeout, as the
  specification's tag rules say, because a completion of the old session may
  still arrive. About 100 tags stay held for each link down, so by the fifth
  pulse within one completion timeout all 512 are held, and every function's
  reads wait for the timeouts, about 50,000 cycles here. Freeing such tags at
  the link down with their generation reserved, as a timed-out read already
  does, would close it, and needs a change of the tag rules.
* ``top_reclaim_in_init``: a partition committed in Init starts no reclaim
  exchange until the link is Up. The host comes up alone, with the dev's link
  held down, and shrinks its idle posted VC1 headers from 48 to 24. The
  interface description applies a partition at the next flit boundary in every
  state but Down and has the receiver ask for an idle class's credits, with
  the request in place of its counter during the turn. In the 400 cycles after
  the commit the host sent counter 4 as a plain limit 21 times and no request,
  in both simulators. In the event simulator the run goes on after that
  error, and there the host sent the request once the dev was let
  up and the host reached Up, and the exchange completed, so the partition
  does take effect. The ports cannot show whether the partition waits for Up
  or only the request does, and the specification has to say which is meant.
  Because of this an instance of the block never sends a request into its
  peer's opening turn, and ``top_reclaim_opening_turn`` takes its requests
  from the PHY model.

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Required
     - Best figure
     - Measured by
   * - Clock at the slow ASAP7 corner, units alone
     - 480 MHz
     - ``fdl_rx_buffer`` -54.1 ps (4 endpoints, from the
       ``func_in_reset_i`` input into the dispatch's ``np_stale_any_q``, and
       -12.2 ps between registers, from a record FIFO's read pointer into an
       engine's ``block_pick_q``), ``fdl_tx_stream`` -35.8 ps (see Transmit path) and
       ``fdl_tx_queues`` -6.0 ps (1 endpoint, the ``debit_o`` output from
       ``pc_read_q``). All three meet inside the whole block and are laid out
       with positive slack (``syn/README.rst``)
     - ``make synth-<unit> SYN_THREADS=2 SYN_TIMEOUT=2400``
   * - Time of the test command on eight cores
     - half an hour
     - 40 min 17 s from a clean clone with an empty HOME, for 362 tests in
       two simulators, coverage, proofs and mutants. The longest test
       (``top_session_software_pulse`` in Verilator, a listed failure) took
       6 minutes.
       Where the rest of the time goes has not been traced
     - ``.ci/run``
   * - TLP-space efficiency under saturating random writes and reads of 64
       to 512 bytes, other seeds of the traffic of ``top_efficiency``
     - 97%
     - 95.55% dev to host and 94.89% host to dev with seed 114, 97.28% and
       96.42% with seed 115 (seed 113 and the suite's seed meet it)
     - the test with its seed changed, in the event simulator, outside the
       suite
   * - Cycles on which ``s_axi`` takes a 64-byte write offered every cycle
     - 97%
     - 89.42%
     - ``make test`` (``top_single_write``)
   * - TLP-space efficiency of the completions, one function streaming reads
     - 97%
     - 96.98%, with ``m_axi`` R busy on every cycle
     - ``make test`` (``top_single_read``)
   * - TLP-space efficiency of the dense unaligned mix, both ways at full rate
     - 97%
     - 73.12% host to dev and 96.40% dev to host (see ``top_rx_dense`` under
       Failing tests)
     - ``make test`` (``top_rx_dense``)
   * - TLP-space efficiency with translation on for half of the functions
     - 97%
     - 87.51% dev to host, 83.77% host to dev
     - ``make test`` (``top_efficiency_ats``)
   * - TLP-space efficiency of dense small TLPs after a retrain
     - 97%
     - 98.82% dev to host, 91.74% host to dev
     - ``make test`` (``top_rx_too_many_starts``)
   * - Other functions run on untouched beside functions stalled on VC 0
     - every other function served
     - met through the last 16 completion units when the stalled functions'
       writes were listed as their reads were carried out
       (``top_stall_cpl_early``), not when the reads came first, which no test
       builds
     - ``make test``
   * - Throughput of the other functions while one VF misses every
       translation against a slow host
     - 90% of their throughput without it
     - 59.2% for the lowest, with the traffic of ``top_ats_slow_vf`` under
       Failing tests
     - ``make test`` (``top_ats_slow_vf``)

Targets that were met, in both simulators: random writes and reads filled
99.01% and 97.56% of TLP space (``top_efficiency``, with its own seed), sustained 512-byte writes
99.44% (``top_sustained_write``), and 96.53% with translation on for half of
the functions (``top_sustained_write_ats``). The three-flit rule costs these
writes the filler in front of each one that would end in a fourth flit. 32
translation requests were outstanding from live DMA traffic
(``top_ats_live_outstanding``). The receive gap after one uncorrectable flit
was 148 cycles against 168 (``top_replay_gap``). A VF reset under traffic took
429 cycles (``top_func_reset``). With all 64 functions enabled and the other
63 at full traffic both ways, a reset of VF 37 with a lost completion took
7,414 cycles against 8,704, and every other function kept at least 94.9% of
its earlier bytes (``top_func_reset_target``). Summed over twelve resets of
VF 33 with the other 63 functions streaming 512-byte writes, the lowest
function kept 94.7% and the longest reset took 1,575 cycles against 4,608
(``top_func_reset_share``).

Weaknesses
----------

Transmit path

* DMA reads that the bridge picked before their function's stall was seen
  keep their places in the transmit queues until the stall ends. A function
  that holds places takes a read only while the total is 112 or less, so such
  functions hold at most 160, and a function that holds none is picked only
  while the total is 144 or less. The other functions are therefore sure of
  their reads only when the stalled functions stop at 144, and three 4 KB
  reads picked back to back at a total above 96 take them past it. A function
  that holds none can also take 48 places with three reads picked before its
  count shows them, so twelve such functions can fill the 192 places. In both
  cases the reads of every other function wait until the stall ends. No test
  stalls functions right after such picks. A limit of 96 would bound the
  functions that hold places by 144, but costs ``top_efficiency`` its 97%
  target, because reads that wait behind their own function's posted writes
  pass 96 in ordinary traffic.
* While stalled functions hold more than 112, another function takes up to
  three reads and then waits until all of its requests have left the store,
  so its reads go out in bursts rather than at the link rate. No test
  measures the rate this leaves it.
* The translation cache's port is taken in order, and its invalidation
  completions are posted TLPs of VC 0, counted in ``misc_posted`` of VC 0
  with the messages. Eight posted misc TLPs of VC 0 that wait for the posted
  VC 0 credits fill that count, and the next invalidation completion then
  waits in the cache's output register with the translation requests of
  every function behind it. For example, the peer keeps the posted VC 0
  credits while the host sends nine invalidations. Eight completions fill
  ``misc_posted`` of VC 0 and the ninth holds the port, so a miss of a
  function with no posted TLPs queued waits in its slot and times out until
  the peer returns the credits. No test builds the case.

* A queue's input register waits for every earlier TLP of its function and VC
  in the other input registers, also where the ordering rules would let it
  pass (a posted write behind a completion).
* The transmit queues take a DMA write header with its last line, so the
  bridge can return B while that line waits in the input register for a free
  payload bank. This happens only when the payload store is nearly full.
* The store allocator sets a bank aside for every writer a cycle ahead,
  whether it writes or not. A bank set aside in one cycle is set aside again
  only if it has a second free entry, and while the streamer's pair may wait,
  up to four of the eight payload banks are kept from the writers. A write can
  therefore wait a cycle when few open banks are left.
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
* A DMA write counts as started once its first line has passed the write
  side's TLP cut, and a link down finishes a started write. The transmit
  queues drop every TLP whose header they took before the link down ended.
  A write of several TLPs whose first TLP was queued but not yet picked at a
  short link down therefore loses that TLP, while the rest of the write is
  sent in the new session and its B carries OKAY. This is a torn write with
  a good response. No test builds the case. Closing it needs the write side
  to learn which of its TLPs the queues dropped, or the queues to keep the
  TLPs of a started write.
* While a non-posted head of a function and VC holds back that function's
  posted picks, the other functions' non-posted heads of the same VC wait too,
  so the held read wins its arbiter once the posted TLPs in flight have
  drained. For that time, at most some hundred cycles of link time, one
  function's posted stream delays another function's reads.
* The drops of a link down are counted one TLP a cycle, so a TLP whose whole
  remainder drains from the chunk streamer's output stage in the same cycle
  as another drop is not counted. ``tx_queues_short_link_downs`` checks only
  an upper bound of the count.
* ``fdl_tx_stream`` alone misses the clock by 35.8 ps (``make
  synth-fdl_tx_stream``), from ``p_ready_i`` through the pop of the posted and
  completion queue into the write enables of its ring, because a push into a
  queue whose head leaves with the ring empty goes to the head register
  instead. Inside ``fdl_tx_queues`` the same enables keep 521.9 ps. Writing
  such pushes to the ring as well took that path away, but the stream alone
  then missed by 150.3 ps and ``fdl_tx_queues`` by 18.4 ps, so the first form
  stays.
* The message port's ``msg_tx`` is taken in order. A posted TLP that it
  offers on a VC whose misc posted room is full waits, and so does a completion
  while 8 of its completions, or a request while 32 of its requests, wait in
  the transmit queues. Every later TLP of ``msg_tx`` waits behind it, whatever
  its function and VC.
* The DMA write pick holds the writes of a VC whose posted TLPs fill their
  room in the write table. While posted credits of that VC stay closed, these
  writes can fill the table's 128 entries, or a function can reach its limit
  of 64, and the next AW then holds AW for every function, VC1 writes
  included. Writes that fail at the pick because of a failed translation, a
  contained function or bus mastering off also wait for the VC to open before
  their SLVERR responses. Writes of a function in reset or met by a link down
  pass the gate.
* The DMA write pick's round robin runs over write table entries, not over
  functions or age. A function whose next strict write sits in an entry that
  the pointer has not yet reached is picked again in the same pass, so the
  shares depend on how the functions' writes lie in the table. When a VF in
  reset keeps offering writes while its VC is closed, each of them fails at
  the pick and frees its entry at once, so later AWs take entries out of AW
  order. In unit runs of that kind (32 functions with strict 512-byte writes on
  VC 0, a one-beat write of the VF in every four AWs, VC 0 draining 0.4 lines a
  cycle) the lowest function queued 80% to 90% of the mean over 8,000 cycles in
  four seeds, against 95% to 100% in three seeds with the VF's writes not
  failing. No test in the suite builds this case.

Receive path

* Requests held at their function's completion share keep their header slots
  and the non-posted credits that cover them. The credits are per class and
  VC, so once one function's held requests use up its VC's non-posted
  allotment and the shared pool, the peer can send no more non-posted requests
  on that VC for any function until some of them leave (design review row
  H-1). For example, with 48 non-posted VC 0 headers and no shared pool, a host
  that keeps 256 reads of VF 1 open on VC 0 while VF 1 is stalled on VC 0 has
  32 reads carried out and 48 held, and a configuration write on VC 0 then
  waits in the host. ``top_held_vc0_cfg`` keeps fewer reads open, which leaves
  the host credits. Handing the credits of held requests back early needs
  header room that the partition does not advertise.
* Requests carried out before their function's stall is seen keep their
  completion units until the stall ends. A request whose function had posted
  TLPs of its VC listed when it was carried out took the total to 112 at most,
  so the last 16 units still serve the other functions, one request at a time
  at worst (``top_stall_cpl_early``, ``top_reserve_cpl_three``). Requests
  carried out before their function's writes were listed were checked against
  128. When such requests of functions whose writes arrive later hold the
  last 16 units as the peer starts to keep the posted credits, every other
  function's requests wait until the stall ends. No test builds this case.
* The limit of 112 can cost TLP-space efficiency in dense traffic, because
  most busy functions have writes listed most of the time, and their reads
  then go through the held lists sooner. ``top_efficiency`` passes with its
  own seed, but not with every seed. The same test with seeds 113, 114 and
  115 (kept out of the suite) gave 98.13%/97.87%, 95.55%/94.89% and
  97.28%/96.42% dev to host and host to dev in the event simulator, so the
  efficiency target is met for the suite's traffic and missed for some other
  random traffic of the same kind.
* The order of held requests is kept per function and VC only. While a
  function is at its share with a two-unit read held on one VC, one-unit
  requests of it on the other VC take each unit that comes back to it, and
  the two-unit read can wait until that VC's list is empty
  (``inbound_share_larger_head``, listed under Failing tests). Holding a
  function's new requests on both VCs while either of its lists waits for its
  share, and picking its lists only when the larger head fits, would close
  it, but costs ``top_efficiency`` its 97% target.
* Once a function and VC has a request held, every later request of it goes
  through the held list, and while a list waits for room in the total so do
  the new requests of every function. A request on its way back holds its own
  units from the pick until it reaches the engine again, behind the other
  requests of its VC queue, and a function gives back at most one request
  every other cycle. A function that sits at its share therefore gets fewer
  requests carried out than its completions would allow. In
  ``top_rx_too_many_starts`` the PF's list had entries throughout a window of
  6,000 cycles and the PF held 94 units or more on 4,083 of them, so its share
  rather than the pick rate is what limits it there. ``top_rx_too_many_starts``,
  ``top_efficiency_ats`` and ``top_rx_dense`` fall short of 97% with such
  traffic (see Failing tests). How much each of these causes costs has not
  been traced.
* The receive buffer and the AXI manager rely on the unpacker to drop a
  memory read that asks for more than 256 bytes or crosses a 256-byte
  boundary, so every read that reaches them spans at most two lines. Neither
  checks a read as it arrives. The AXI manager's slots hold two lines, and its
  ``BeatWithinRead`` and ``AtMostTwoLines`` assertions fire only later, at the
  R beats and at the completion of a longer read. A read of 256 bytes
  that starts inside a line spans three lines, and it is malformed because it
  crosses a 256-byte boundary. Reads of this kind fired both assertions in an
  inbound unit run, because that testbench drives the receive buffer below
  the unpacker. We traced them to its stimulus and reproduced them in the
  event simulator by letting the random reads of ``inbound_normal`` ask for
  64 DWs from any DW. The generators as they stand never make a read of three
  lines. Their reads of the completer-abort and unsupported regions (4 and 2
  DWs) did cross 256-byte boundaries, and their writes outside every BAR (8
  DWs) crossed 512-byte boundaries, in every test of the random stream
  (``inbound_normal`` had 12 such reads and 2 such writes). Some of these
  reads also sent an AR across a 4 KB boundary. Such requests now stay inside
  their blocks, and the testbench flags any request on its lanes that the
  unpacker would drop as malformed.
* A configuration write that sets the function-reset bit waits at the head of
  its VC's non-posted queue, and is not held, while the units of every
  function reach 136, so the requests behind it on that VC wait with it. It is
  never held behind its own function's held requests, which would wait for the
  completions that only its reset frees.

* The first cycle of a link down empties the hold buffer and the unpacker, so
  complete TLPs in flits that were already acked are lost without a log or a
  count. After a replay has filled the hold buffer, its flits are acked at
  once and leave at about one a cycle, which takes longer than the ack needs
  to reach the peer, so a link down in that window loses posted writes that
  the peer counts as delivered. Delivering them would need the receive path
  to go on unpacking acked flits after the link down and to cut only what is
  open at their end. No test builds this case.
* A CplD cut off by a link down keeps its tag allocated until the next
  completion on the first completion lane starts and the tag's timeout has
  passed. Its read has already ended with SLVERR at the link down.
* ``inbound_lanes_linkdown`` passes on its own seed (14) but fails when run by
  hand with seeds 22, 23, 25 and 26. With seed 22 the assertion
  ``Lane1ContinuesOpen`` fires, which may be the lane driver of the unit test
  continuing a TLP that the link down left open without ``+cut``. Seeds 23
  and 26 fail the test's check that the buffer never refuses both lanes while
  at most half full. Neither has been traced.
* The receive buffer drains dense unaligned writes through the AXI manager's
  write channel at one line a cycle, while the link can deliver about 1.2
  lines a cycle of them. The buffer then fills and its credits hold the peer
  back (``inbound_lanes_dense``).
* A generation that a read reserved by timing out is released only by its
  completion. When that completion never comes, the generation stays reserved
  until the block is reset, and a tag that loses 16 completions this way is
  not given out again. A read whose request is purged from the transmit
  queues after its timeout reserves its generation in the same way, although
  it never left.
* A late completion that carries its read's own generation, to a tag not yet
  used again, was once seen dropped without a log entry in a top-level run,
  and the cause was not found. No top-level test reaches that case. The unit
  tests ``cpl_tracker_late`` and ``cpl_tracker_small_late`` send such
  completions, also after the tag's generation has wrapped, and check that
  the tracker logs as many unexpected completions as the model expects.
* The completion tracker's R reader loses a cycle when all four held
  completion writes wait and the oldest is in the bank of the next read. No
  test has lost a beat that way. In six runs of the mixed rate test on other
  seeds (about 135,000 cycles, counted with a monitor that is not kept in the
  project) the held queue was full in two cycles, and in neither did the read
  want that bank.
* The completion tracker answers the outstanding reads of a reset function
  through its sweep, one tag a cycle, within 515 cycles rather than at once. At
  link down it answers every read at once. A completion that arrives for such
  a read before the sweep has answered it ends the read with SLVERR and is not
  logged.
* A reset function's TLPs that were queued before its reset are dropped or
  answered UR when they reach the head of their queue, also after the reset
  has ended, and are not logged then. ``top_func_reset_held_inbound`` holds
  one write and one read at the AXI manager's input through a whole reset
  behind a write whose AW the memory does not take. Other cases of the drop
  of a queued write whose AW was not yet presented are reached only a few
  times.
* Credits are taken as a TLP enters the receive buffer, and that take
  reaches the credit manager in the cycle the unpacker hands the TLP over.
* An overfull flit is logged as ``MALFORMED`` without a function, like a cut
  TLP with a split header, and id 12 counts it together with malformed TLPs,
  so software cannot tell it apart. A status code of its own was left out,
  because only a broken peer sends such a flit.
* A cut-off TLP is logged on the function that its requester ID names. With
  that function's containment mask bit set, a link down that cuts an inbound
  host request contains a function of ours that did nothing wrong.
* In ``top_func_reset_held_inbound``, a VC1 read of function 3 did not
  finish while a VC0 write held AW on the host's ``m_axi`` and a VC0 read
  waited behind it, and finished once the stall ended. The specification
  orders an inbound read only behind the posted TLPs of its own VC, but does
  not say whether reads of one VC may pass waiting reads of the other, so the
  test only requires the read to finish. This has not been traced.

Translation

* The cache's side of the translation enable rule is built and tested in the
  unit tests (``atc_enable_clear``, ``atc_enable_toggle``), and the DMA
  bridge's side in ``top_ats_enable_bridge``. A second fault logged in the
  same few cycles as the first would not be seen there, because the test can
  only clear the log after the request has ended.
* A read takes its tags when it is accepted, so a read that misses holds them
  for the translation round trip, and later reads of its ARID hold theirs
  until the miss's data has gone out on R. The reads of one function that are
  not sent yet hold at most 256 tags, but tags of sent reads that wait on R
  behind a miss have no per-function limit.
* An AR of a function at one of its read limits waits at the head of the
  splitter's queue, and AXI holds every later AR behind it. The limits keep
  the read table's entries, lookup ids and tags for the other functions, but
  they cannot keep the AR channel moving for a manager that offers reads of a
  function at its limit.
* In ``top_ats_slow_vf`` the 32 translation slots serve about one miss every
  19 cycles, fewer than the VF offers. Its reads therefore reach their 48
  entries, and its next AR then holds the channel. In the
  8,000-cycle window with the VF, AR was held in about 5,000 cycles and a VF
  read waited for room at the head of the queue in about 3,000 (counted by a
  monitor that is not kept in the project). No per-function limit short of the VF's whole
  outstanding budget (256 requests) keeps AR moving in this test.
* Each function may hold 64 of the DMA bridge's 128 write entries, 320 of its
  512 parked lines and 16 of its 32 write lookup ids. A function at its entry
  or line limit whose next AW arrives holds AW for every function until one of
  its writes frees what it needs, because AXI has one AW channel (see
  ``top_ats_slow_vf``).
* Every per-function limit of the DMA bridge is half or more of its pool (64
  of 128 write entries, 320 of 512 parked lines, 16 of 32 write lookup ids, 48
  of 128 read entries, 24 of 32 read lookup ids, 256 of 512 unsent tags), so
  two functions that miss every translation together can fill a pool and stop
  the others (design review row D-5).
* A write that a function reset or a link down has marked to fail can still
  wait for a lookup id and make its lookup, so after link up it may send a
  translation request into the new session. The write fails when it is picked
  whatever the answer (design review row D-7).
  ``top_ats_marked_lookup_link_down`` checks that such writes fail and send
  nothing, but in its run the waiting write made no request in either
  session.
* Write lookups of one function are not made in AW order, so the DMA
  bridge testbench matches a write lookup with the earliest waiting write of
  the same function and page. Two such writes whose answers carry different
  epochs could be told apart only by their entries, which the testbench does
  not see.
* A parked write keeps the translation it got before an invalidation and
  holds that invalidation's completion until it leaves, which can be a
  translation round trip when an earlier strict write of its function and VC
  still misses.
* Invalidation epochs count translated TLPs of every function together. A
  translated write of VF 1 that waits in the transmit queues behind posted
  credits that the peer holds keeps its epoch open, so an invalidation of
  VF 2 completes only once that write has left, and after three closed epochs
  the walks stop and the invalidation queue of 32 fills. Counting releases
  per function and epoch would close this. Found by reading, and no test
  builds the case.
* The 512 tags (32,768 bits) sit in flops, so that a lookup and the
  invalidation walker can read different sets in the same cycle. Only the data
  RAM is a macro.
* During a burst of misses, retries share the lookup pipeline with new
  lookups, so the lookup rate drops below one a cycle. At link down every
  waiting lookup fails through the pipeline, one a cycle.
* The translation tests reach no credit-blocked stale request, because the
  transmit queues take little beyond the link credits and a request held by
  credits also holds the requests behind it on AXI. The race test holds its
  stale writes by withholding their W data, and the burst test holds a stale
  write behind an earlier strict write of its function and VC that misses. No
  test holds a stale read, because a read waits only for its own
  translation. Design review row 2 is covered only in that form.
* The translation tests do not cover an invalidation beyond the queue of 32
  (the unit test does). A link down with parked writes, and with a translation
  request and an invalidation completion held by credits, is covered by
  ``top_ats_parked_link_down`` and ``top_ats_link_down_pending``.
* The DMA bridge testbench compares epoch releases with its model as counts
  per epoch at the end of each test, and accepts either a whole write or none
  for a write whose function was reset while it was outstanding.

Resets, errors and testbench

* The read sender cancels the pieces of a reset function's reads one a cycle,
  in the same pick and walk as the requests of other functions. When a
  function holds its 256 tags at the reset, another function's read waits
  behind those cancels. In ``dma_read_marked_at_limit`` the read of function 2
  that followed took its first tag 5 cycles after the reset but sent its
  request only after 151 cycles.
* Each VF BAR holds 16 pages, and the random traffic gives every open request
  a page of its own. With 256 requests open a side the VF pages are soon all
  held, and new requests then go mostly to the PF, so the throughput tests do
  not spread their load evenly over the functions.
* No top-level test sends a flit with two corrected FEC groups. The checker's
  unit test (``checker_corrected_groups``) checks that such a flit counts once.
* The throughput of one function differs by up to 16.7% between two equal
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
  completes with UR status, as the specification requires while the link is
  not up, but the test only requires that it completes.
* Some fields of the testbench's transaction and configuration classes are
  left at their start values until set, which Verilator draws at random. A
  read's response was one of them and has been fixed. The others have not
  been checked for a read before they are set.
* A failing test runs only to its first error in Verilator and to its tenth
  in the event simulator. The checks after that point, such as the reference
  model's drain at the end of a test, do not run, so a test on the
  known-failure list can hide a later failure there.
* Only the four ``_four_state`` top-level tests start from X, in the event
  simulator. Every other test, and every unit testbench, runs in two states
  from random values, so the X checks of the assertions fire only in those
  four.
* A non-posted TLP placed ahead of posted chunks that wait in the packer's
  lane register is found only during a replay, and only about once in 40
  go-back-N replays (see the order tests in ``doc/verification.rst``).
  ``top_order_write_read_replay`` found two such reads at its seed on a copy
  of the tree without the packer's fix, but a timing change could make that
  seed miss, and ``top_order_write_read`` and ``top_order_completions`` cannot
  find it at all. The model's check at the far memory missed both reads in
  that run, so only the check on the link caught them.
* Of 21,254 pairs of a completion and a write that it had to follow in
  ``top_order_completions`` (``make test``, the same figure in both
  simulators), only 10 went out within three TLPs of each other, so the
  completion rule is mostly checked on pairs that the queues never brought
  close.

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
