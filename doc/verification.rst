Verification plan
=================

The top-level testbench joins two instances of ``fdl_top`` back to back
through a PHY model. The instance called ``dev`` plays the accelerator's port
and the one called ``host`` stands in for the host. Both run on one 480 MHz
core clock, with an asynchronous APB clock and a separate reset for each core
and each APB side. Every expected value comes from a transaction-level
reference model written from the interface specification, never from the
RTL. The tests run in the simulator and in Verilator from the same sources
with ``make test``.

Environment
-----------

::

     DMA manager ---s_axi--+                          +--s_axi--- MMIO manager
      dev memory <--m_axi--+  dev  <-- PHY model -->  host +--m_axi--> host memory
       msg agent ---msg----+                          +--msg----- msg agent
      APB driver ---apb----+                          +--apb----- APB driver

All pieces sit in ``dv/tb`` and the top and its tests in ``dv/top``.

.. list-table::
   :header-rows: 1

   * - Piece
     - Role
   * - ``fdl_tb_phy``
     - Pulses ``phy_tx_ready_i`` 25 times in every 48 cycles on both sides,
       delays each flit by a one-way latency (64 cycles by default), fills the
       six parity bytes with an XOR and a sum of each group's data bytes, and
       injects corrected, uncorrectable and silently miscorrected groups, or
       loses a flit or every flit of one direction. A test picks the flit by
       count of new payload flits, by sequence number, as the middle flit of a
       three-flit TLP, as the next replayed flit, or as the next flit whose
       header carries a given nak type. The model can replace the TLP space of
       the next new flit with TLPs of the test's choice under a good CRC of its
       own. It can hold chosen credit counters of one direction, so that a
       good flit updating a held counter carries the last limit that went
       through before the hold, under a new CRC. It raises ``phy_link_up_i`` on
       both sides once both cores are out of reset and drops it for a retrain
       request, a core reset or a test request. Playing a receiver that
       reclaims credits, it puts a reclaim request into every other good header
       of one side's flits, and into every header that would carry the counter
       asked for, until the peer's matching confirmation leaves. It then holds
       the counter at the confirmed limit, rebuilt from the nine bits of the
       confirmation and the lines the peer had sent. When a test pulses a
       side's link-down bit while the PHY stays up, the model stops delivering
       that side's flits (the monitor still sees them), and starts a new
       session for it once the side leaves a slot empty
   * - ``fdl_tb_axi_manager``
     - Drives ``s_axi`` of one side from a queue of requests with random
       valid gaps and random ``bready`` and ``rready``, and hands every
       handshake to the reference model
   * - ``fdl_tb_axi_memory``
     - Memory behind ``m_axi`` with random ready, random response delays,
       responses of one ID in order and of different IDs reordered, address
       regions that answer SLVERR or DECERR, address regions whose read data
       is held until the test releases it, and a WREADY stall on its own
   * - ``fdl_tb_msg_agent``
     - Sends configuration requests through the message port, with tags 544
       to 575, and checks each completion
   * - ``fdl_tb_apb_driver``
     - Single APB accesses with a time-out
   * - ``fdl_tb_dut``
     - Wraps one instance and carries the port assertions listed below
   * - ``fdl_tb_link_mon``
     - Decodes every flit a side hands to its PHY (one monitor a direction)

The host instance is configured through the dev instance's message port and
the dev instance through the host's, so both sides have their BARs, memory
enable and bus master set before traffic starts. Dev DMA targets the host's
PF BAR at ``0x80_0000_0000``. Host MMIO targets the dev PF BAR at
``0xA0_0000_0000`` and the VF aperture at ``0xB0_0000_0000``.

Every random choice comes from a xorshift generator seeded by ``+seed``, so
both simulators draw the same traffic. The testbench's start-up block creates
the generators of the agents, the PHY model and the host translation model
from the seed before the first clock edge, so the order of the initial blocks
does not matter. The outcome must not depend on the order of processes that
meet at one clock edge either. The AXI agent drives a request from the edge
after the one it was queued at, its two clocked blocks draw from generators of
their own, and its count of answered requests moves by a nonblocking update.
A page freed at an edge joins its pool in page order only after that time
step.

The random traffic keeps up to ``max_outstanding`` requests open on each side
(32 unless a test raises it). A throughput test can split this budget, so
that reads count apart from writes, or requests of functions without
translation apart from those of translated ones, each against a budget of
the same size. With one shared budget the requests that wait longest hold
most of it. In ``top_rx_dense``, for example, reads that wait a round trip for
their completions would take most of the 256 open requests, the port's write
queue would run dry, and the link would send NOP flits for lack of traffic
rather than because of the design. A request that the generator built but
drops, because a test stopped the traffic while it waited for room, gives its
page back.

The simulators start the design from random register values (the Makefile
passes the options), and every variable of the testbench has a declared start
value. Four tests whose names end in
``_four_state`` (DMA traffic, a link down, translation with invalidations, and
two replays) start from X in the event simulator instead, so that an unknown
value that reaches a FIFO head or an output fails the ``KNOWN`` assertions.
Verilator has no X and runs them in two states like every other test.

Reference model
---------------

The model (``fdl_tb_ref``) holds an image of the memory behind each
``m_axi`` port and the configuration space of each instance as the tests
wrote it. Each request gets a 4 KB page of its own from the target BAR, so a
request never shares bytes with another unless a test chains them on purpose.

.. list-table::
   :header-rows: 1

   * - Observed at
     - Expected
   * - ``s_axi`` B
     - OKAY, or SLVERR for an illegal burst, a function without bus master
       enable, or a link that is not up. B per ID in AW order
   * - ``s_axi`` R
     - Per ID in AR order, one beat per burst beat, RLAST on the last. Data
       is the memory image when AR was accepted, for every byte from the
       start address to the end of the last beat. SLVERR when the completer
       has no BAR for the address or its memory answers an error
   * - far ``m_axi`` W
     - Every strobed byte belongs to exactly one pending write and equals its
       data. A byte written twice or by no request is an error
   * - far ``m_axi`` AW and AR
     - INCR bursts of 128-byte beats, AxUSER naming the target function
   * - message port
     - Completion status SC or UR from the configuration model, read data
       from it, CplD for a successful read and Cpl otherwise

Ordering is checked at the far manager port against the rules of the
interface specification:

* A strict write's first burst must not appear before every burst of each
  earlier write (AW order) of its function and TC has appeared.
* A read's AR must not appear before every earlier write (B before its AR)
  of its function and TC has its last far B.
* A read's first R beat must not appear before the far B of every write that
  its completer function sent on the same VC before the completer started to
  read its memory.

The VC of a request comes from the TC to VC map at its reset value (TCs 4 to
7 on VC 1), and the monitor checks that every TLP travels on the VC that the
map gives its TC.

The ``top_order_`` tests also check the order on the link itself. The dev's
link monitor keeps the header of every TLP that starts in a new flit, in link
order, so a replayed flit adds nothing. After the drain the test matches each
memory write, memory read and completion to the piece of a request that owes
it: one memory write per 512-byte block of a DMA write, one read per 256-byte
piece of a DMA read, and one completion per read request of the host, found by
tag and generation. Each piece must appear exactly once and carry exactly its
bytes, and each read piece must reach the far ``m_axi`` exactly once. The
positions must then keep these rules, each within one function and VC:

* Every TLP of a write comes before the first TLP of a later strict write (AW
  order), and the TLPs of a strict write keep their address order.
* Every TLP of a write whose B came before a read's AR comes before the read's
  first request.
* Every TLP of a write of the completer function whose B came before the first
  R beat of the completer's memory read comes before the completion, on the
  completion's VC.

A write has its B only once it is queued, and a completion cannot be queued
before its first data beat, which is why the third rule takes that beat. The
specification lets no completion or read pass a relaxed write and has no
ordering by ID, so relaxed writes count in the last two rules like strict
ones. The test also counts the reads and completions that went out within
three TLPs of a write they had to follow, which shows that the traffic really
made them wait.

The last run of the three tests against a copy of the RTL whose packer places
a non-posted TLP ahead of posted chunks already waiting in its lane register,
each in the simulator with the seed of its line in ``dv/top/tests.list``,
gave these results:

.. list-table::
   :header-rows: 1

   * - Test
     - Packer with that fault
   * - ``top_order_write_read``
     - pass
   * - ``top_order_write_read_replay``
     - fails: two reads go out one TLP ahead of the last memory write of a
       write of their function and VC that had its B before their AR. The
       model's check at the far memory did not fire in that run
   * - ``top_order_completions``
     - pass

Such a read can pass only while the packer holds its finished flits for longer
than the read takes to follow its write in, which in these tests happens only
during replays, about once in 40 go-back-N replays. The write is then mostly
one cut at a 512-byte boundary, with the read just ahead of its last TLP. The
traffic therefore leads its reads mostly with such writes and brings a
go-back-N replay every 200 to 320 cycles.

The DMA bridge tests ask the model what a DMA request may wait for, following
the DMA section of the interface specification. A read waits for its own
translation and nothing else, whatever reads of its ARID came before it. A
relaxed write waits only for its translation too. A strict write also waits
until every earlier write of its function and VC has all its TLPs on the link.
A response waits for every earlier request of the same port, direction and ID.
So when function 1's read on ARID 3 misses, a later read of function 2 on
ARID 3 that hits must cross the link at once, and its R beats must follow
function 1's.

The agent hands each B and R to the oldest open request of its ID, so a
response sent ahead of an earlier one of its ID lands on the wrong request.
Where every request of a function misses on a page of its own, the tests mark
those requests, and the model fails an OKAY response of a marked request that
comes before the host has answered its translation. A response of a later
request sent ahead of the miss shows up there.

Around a core reset or a link down, requests in flight may fail. The model
then accepts OKAY or SLVERR for them, still checks the data of OKAY
responses, and does not require their writes to arrive. Pages they touched
are not used again. A read that ended this way keeps its page, so the far
AR that the memory accepts after the link down is still matched to it. The
model then records the read's request headers, and a completion that the far
side sends with one of their tags, generations and requester IDs is an error
until the tag is used by a new read.

The model also keeps the error registers of each instance
(``fdl_tb_err_model``): the status words, the first-error log, the
containment enables and the contained functions, and the interrupt causes.
A test names each event that its stimulus must cause (function, code and, where
the event belongs to one received or offered TLP, its header as the link
monitor saw it), and the model applies the register map's rules: the
Uncorrectable column of the error code table, the containment rule, the first
event of the log and the interrupt level. A request of a contained function
must end with SLVERR, a read to a contained function must end with SLVERR from
its UR completion, and a write to one must not reach the far memory. Where the
specification leaves an event open (the host's log of an AXI error on a read
that it answers CA), the model accepts either value of that bit and of what
follows from it.

Wire checks
-----------

The link monitor deinterleaves every transmitted flit and checks it against
the flit format:

* parity bytes are sent as zeros and the CRC is correct;
* a new payload flit takes the next sequence number, a replayed one repeats
  the TLP space of its first transmission exactly and lies in the replay
  window, and a NOP flit carries the next new sequence number or one of the
  replay window;
* ``first_start`` points at the first TLP that starts in the flit, at most
  eight start in one flit, and filler runs to the end;
* every TLP ends no later than the second new flit after the one it starts
  in. A TLP's DWs run on through the TLP space of the following new flits,
  so the 132 DWs of a 512-byte write fit only when they start at DW 45 or
  earlier;
* each TLP has a known type, zero reserved bits, the requester's function in
  ``req_id``, the relaxed bit of its AXI write, and lengths and boundaries
  within the rules;
* each posted or non-posted TLP fits the credit limit most recently delivered
  to its sender in a good flit (cumulative modulo 4096), and takes both its
  header and data credits from the shared counters when ``sh`` is set;
* in the efficiency tests, no filler is placed while the oldest waiting write
  of some function has had its B response for 24 cycles and fits the
  dedicated posted credits of its VC with 18 headers and 24 lines to spare.
  The spare covers the two largest TLPs that the transmitter keeps in hand
  and the TLPs it has picked but not yet sent, whose credits the monitor
  cannot see. Filler is allowed where that write's next TLP would have to
  reach a fourth flit.

The monitor also counts naks by type and ``nak_id``, replayed flits, NOP
flits and the TLP DWs of every flit for the efficiency figures. It logs the
type, ``ack_seq`` and cycle of each new nak, counts the replays of each
sequence number and the rewinds of the transmitter (a replayed flit that does
not follow the one before it), and records the tag of every read request and
the cycle of the last configuration write. It keeps the last ``ack_seq`` its
side sent and counts new flits by their number of TLP starts. When a test
asks, it also records for every TLP the new flits that hold its first and
last DW, counted from time 0, which the link-down tests compare with the
flits that the PHY model delivered.

At the end of some tests both links are held down through the ``CTRL``
register, so that the event counters stand still, and the counters of flits
sent, NOP flits, replayed flits, bad flits, corrected flits and TLPs sent are
compared with what the PHY model counted.

Port assertions
---------------

``fdl_tb_dut`` asserts that while ``rst_ni`` is low no ready or valid output
is high and no flit is sent, that ``phy_tx_valid_o`` is high only in a slot,
that handshake outputs are known out of reset, that B, R, AW, W, AR and
message port outputs hold while stalled, that ``pready_o`` answers no access
while ``preset_ni`` is low, and that every APB access completes within 200
APB cycles.

Translation
-----------

The host instance has no translation agent, so the testbench plays that part
through its message port (``fdl_tb_ats_host``). Translation requests that the
dev instance sends come out of the host's ``msg_rx``. The host model answers
each one from its page table after a random delay of 4 to 120 cycles, with a
CplD through the host's ``msg_tx`` that echoes the tag, generation and
requester and carries byte count 8, lower address 0 and the two result DWs.
The answer is taken from the table when the request arrives, so an answer that
is held back while a test remaps the page is the old translation. The same
port sends invalidation requests and takes the invalidation completions.
ATS_CTL of the dev functions is written through the host's message port like
every other configuration write.

Each translated function gets a page table that reaches the host's PF BAR
(``0x80_0000_0000``, 1 MB) through pages of every size from 4 KB to 1 GB. Each
size has its own untranslated region, ``0x4000_0000_0000 + (function << 40) +
((size_log2 - 12) << 35)``, with the pages placed at random inside it. A page
of 1 MB or more maps the whole BAR, so every BAR page can be reached through 19
mappings. A random request picks its host page first, as an untranslated one
does, and then a mapping that reaches it, with the page size drawn as 4 KB
(20%), 8 KB to 512 KB (20%), 2 MB (40%), 1 GB (10%) and the other sizes (10%).

The reference model follows these rules:

* A DMA of a translated function at untranslated address A lands at the page
  address of its mapping plus the bits of A below the page size, and carries
  address type 2. Every other DMA carries address type 0.
* A DMA whose mapping is missing, has the fault bit, lacks the permission for
  its direction, or whose answer fails (status, poison, size, length, no
  answer) ends with SLVERR.
* When a test remaps a page it retires the old mapping, moves the page to a
  free host page and sends an invalidation of the range. A DMA accepted before
  the invalidation completion arrived at the host may land on either page, and
  one accepted after it only on the new page. All TLPs of one AXI request use
  one translation. Read data is checked against the page the request used.
* The requests of the test that holds back a translation answer across an
  invalidation must land on the new page.

The host model checks the request fields (length 2, byte enables, tag 512 to
543, VC 0, address type 0, a 4 KB aligned address), that a tag is not reused
while its answer is still held (unless its translation timeout has passed),
that a reused tag has a new generation, and that no second request for a
function and page arrives while the first is unanswered, unless an
invalidation of that function was sent within a round trip of the first.
Invalidation completions must carry the tag, function and requester of the
oldest open invalidation, on VC 0. The host's transmit queues may reorder
invalidations of different functions, so the order that counts is the order
in which the link monitor sees them cross to the dev side.

The link monitor adds one check. Once the dev side has placed an invalidation
completion in a flit, every mapping that the invalidation removed is dead, and
a later MWr or MRd of that function on a dead translated page is an error,
unless a request of the same function owns that host page through a live
mapping.

``+ats_percent=N`` turns translation on for N percent of the active functions
(at least one), chosen at random, in every test that uses the common
bring-up. Every test with translated DMA prints a ``MEASURED translation`` line
with the number of translation requests, the number of translated DMA
requests accepted on ``s_axi`` and their ratio as the miss rate.

Tests
-----

Every test starts from reset, waits until both sides have received every
credit limit, configures both instances, runs its traffic, waits until every
request has its response and every write has landed, and then runs the final
checks. A cycle watchdog (``+max_cycles``) fails any test that hangs.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``top_link_config``
     - Reads of ID, DEVCTL, SR-IOV and unused registers, BAR size probes, UR
       for a VF above the count, byte enables, then all 64 functions
       configured on both sides and a write and a read from each
   * - ``top_dma``
     - 400 dev DMA writes and reads of 4 bytes to 4 KB, unaligned, 8
       functions, TCs 0 to 7, 20% relaxed writes
   * - ``top_mmio``
     - 300 host writes and reads into the dev PF and VF BARs, with
       configuration reads in between
   * - ``top_ordering``
     - Two strict writes over the same bytes, then a read of them, from one
       function and TC, with a host write racing the read's completion and
       slow write responses at the dev memory
   * - ``top_credit_stall``
     - Host memory stops taking writes for 4,000 cycles under 256 to 512 byte
       dev writes, then resumes
   * - ``top_shared_pool``
     - As above with reads in the mix, until a TLP borrows shared credits.
       ``top_shared_pool_ats`` runs it with translation on for half of the
       functions, where the untranslated functions have a budget of their
       own
   * - ``top_backpressure``
     - Traffic both ways with 50% stalls on every valid and ready and
       response delays up to 60 cycles
   * - ``top_fec_correctable``
     - Corrected groups on 5% of flits and on planned ones
   * - ``top_fec_uncorrectable``
     - Five uncorrectable flits each way, spread out, then two in one window
   * - ``top_fec_miscorrect``
     - As above with silent corruption that only the CRC catches
   * - ``top_replay_gap``
     - One uncorrectable flit under sustained 512-byte writes
   * - ``top_efficiency``
     - Saturating random writes and reads of 64 to 512 bytes both ways
   * - ``top_sustained_write``
     - 512-byte dev writes for 20,000 cycles
   * - ``top_efficiency_ats``, ``top_sustained_write_ats``
     - ``top_efficiency`` and ``top_sustained_write`` with translation on for
       half of the functions. The functions without translation have an
       outstanding budget of their own
   * - ``top_single_write``
     - Function 0 offers a 64-byte write on every cycle with no
       backpressure. ``s_axi`` must take one on 97% of the window's cycles,
       and every write must land, as the reference model checks
   * - ``top_single_read``
     - One function streaming reads whose completions are measured against
       97% of TLP space
   * - ``top_rx_dense``
     - Dense unaligned writes, reads and completions at full rate both ways,
       against 97% of TLP space with no flit lost to a full hold buffer and no
       replay
   * - ``top_dma_errors``
     - FIXED and WRAP bursts, a narrow multi-beat burst, sparse strobes, a
       burst across 4 KB, a function without bus master, and SLVERR and
       DECERR from host memory on reads and writes
   * - ``top_reset_dev_core``, ``top_reset_host_core``
     - Core reset of one side in mid-traffic, an APB access during it
       (PSLVERR), requests on every port in the first cycle after it (see
       below), then link up, reconfiguration and checked traffic
   * - ``top_reset_apb``
     - APB reset of each side in mid-traffic, an APB access in the first
       cycle after it, and all traffic checked in full
   * - ``top_reset_dev_apb``, ``top_reset_host_apb``
     - APB reset of one side, four times in mid-traffic, each while an APB
       write of ``CONTAIN_EN1`` or a read is in flight, cut 0, 1, 2 and the
       read time less 2 APB cycles after it started. During each reset a
       manager outside that reset offers a write, which must not be taken,
       ``irq_o`` must not move, and payload flits must cross both ways.
       Requests on every port in the first cycle after it, the APB one reading
       the abandoned write's register (the old value or the written one) or
       writing it. Afterwards the error and enable registers against the model,
       a shadow partition value, the link state, no replay, nak or link drop,
       and the event counters against the link monitors
   * - ``top_link_up_first_cycle``
     - Link down, then 64-byte dev writes offered back to back from the
       start of credit initialization, so that ``s_axi`` holds a request in
       the first cycle of the block's link state Up. The test fails when it
       does not. Afterwards checked traffic both ways
   * - ``top_link_down``
     - Link down for 200 cycles in mid-traffic, a write offered as soon as
       the link comes back, and the configuration read back afterwards.
       ``top_link_down_ats`` runs it with translation on for half of the
       functions. A translated write is checked only when its translation
       is back, so the first write may then end OKAY, and it must land
   * - ``top_func_reset``
     - Function reset of VF 2 (completion timeout code 0) under traffic from
       the other functions, polled with configuration reads, then its
       registers read back at their reset values, its requests refused and
       traffic after it is enabled again
   * - ``top_apb_regs``
     - Reset values of the identification, link, map, BAR size and partition
       registers, errors for an unmapped and an unaligned offset, a write to
       a read-only register, a read-write register, and the event counters
       after traffic
   * - ``top_replay_middle_flit``
     - Sustained 512-byte writes, and the middle flit of a TLP spanning three
       flits arrives bad. One selective nak, one replayed flit, no go-back-N,
       no timer expiry, the gap within its bound
   * - ``top_replay_seq_wrap``
     - As above with flit 1,023 bad, and in the next wrap flit 0 bad. Each
       gives a selective nak with that ``ack_seq`` and one replay
   * - ``top_replay_two_errors``
     - Two uncorrectable flits four flits apart under traffic both ways. At
       least one go-back-N nak, one rewind at most per new nak, no timer
       expiry and no retrain
   * - ``top_replay_lost_replacement``
     - A bad flit in light traffic whose replacement is lost. Exactly one
       timer expiry recovers it, no retrain
   * - ``top_replay_timer_retrain``
     - Every dev flit lost under traffic. Four timer expiries on one side,
       one retrain, every request open at the link down answered within
       1,024 cycles, and clean traffic in the new session
   * - ``top_replay_cex1_back_to_back``
     - Counterexample 1 of the replay protocol: six pairs of new flits sent
       one cycle apart arrive bad, each pair with the link one cycle longer,
       so that the receiving end's slot phase differs. At least one pair must
       raise only a go-back-N nak with one rewind, and every pair one
       go-back-N nak and at most one rewind per nak
   * - ``top_replay_cex2_lost_nak``, ``top_replay_cex4_lost_tail``,
       ``top_replay_cex6_bad_then_lost``, ``top_replay_cex7_idle_replay``
     - Counterexamples 2, 4, 6 and 7 of the replay protocol, each with the
       outcome that the replay protocol document gives, checked by nak
       counts, replayed flits, rewinds and the replay timer counter
   * - ``top_func_reset_target``
     - All 64 functions enabled on both sides, every function in turn moving
       256-byte writes and reads both ways. A read of VF 37 (completion
       timeout code 3) is held in host memory and the VF is reset. The reset
       time is checked against its bound, and every other function's bytes
       moved during the reset against those of an equal window before it
   * - ``top_func_reset_share``
     - All 64 functions enabled, each in turn offering 512-byte writes on
       TC 0 (AWID the function modulo 16) with AWVALID and WVALID held high.
       VF 33 (completion timeout code 2) has a read held in host memory and
       is reset twelve times. Before each reset the MWr bytes of every
       function on the link are counted over 3,000 cycles, and again over
       the 3,000 cycles from the reset's first cycle, when VF 33 leaves the
       rotation. After each reset VF 33 gets ``COMMAND`` = 6,
       ``DEVCTL`` = 2 and a new held read, and the next pair of windows
       starts 1,000 cycles later. Each reset must end within 4,608 cycles,
       and every other function must move at least 90% of its summed bytes
       before the resets during them. The seed draws the PHY latency (56 to
       72 cycles each way)
   * - ``top_func_reset_shared``
     - VF 3 fills both shared pools with posted writes while both memories
       stall writes, and is reset. Reset time within its bound, then the
       credits each side advertises when idle equal its partition registers
   * - ``top_late_cpl_timeout``, ``top_late_cpl_reset``
     - A read of VF 2 held in host memory fails by its completion timeout, or
       by a reset of the VF. New reads of the VF run until one is sent with
       the old tag, and then the old completion is released. It must be
       dropped and logged as unexpected, and the new read returns its own
       data
   * - ``top_late_cpl_early``
     - The held read of VF 2 times out, and its completion is released 2,000
       cycles later, before any new read of the VF. It must be dropped and
       logged as unexpected
   * - ``top_tag_reuse_timeout``
     - VF 3 (code 0) sends reads whose data the host memory never returns,
       and every one must end with SLVERR no earlier than its timeout after
       it was accepted. While seven functions stream 256-byte reads, their
       bytes are printed against an equal window before the lost reads. Then
       they stream one-beat reads, and from just before each round of four
       lost reads can time out, a read is offered in every cycle (the host PF
       BAR is 4 MB, so that pages do not run out). Because the tracker offers
       every free tag at least once in every 1,024 cycles to reads that take
       tags in acceptance order, each lost tag must go to a read accepted at
       most 1,024 reads after its last SLVERR beat. The test fails if some
       cycle of that span had no accepted read, because the bound then does
       not apply
   * - ``top_late_cpl_released``
     - A read of VF 2 (code 0) times out and its completion is released 400
       cycles later, while its tag is unused. Then a second one times out,
       and its completion is released once a new read of the VF holds the
       tag, with that read's data held back. Both late completions must be
       dropped and logged as unexpected, the new read must return its own
       data, and the error registers, the received TLP counter and the
       malformed counter are checked against the model
   * - ``top_ats_enable_bridge``
     - A read and then a write of function 1 that miss, with the answer held,
       and a request of the same function on a cached page behind each. The
       enable bit is cleared before the answer returns, and a read and a
       write follow. The miss must end with SLVERR and send nothing, the
       cached request must send every piece translated, the later requests
       must go out untranslated, and the first-error log must hold a
       translation fault with the translation request's header. After the
       log and status are cleared, nothing more may be logged
   * - ``top_vf_count``
     - Under traffic the VF count goes from 7 to 4 and back to 7, and VF
       enable is cleared and set again. Removed VFs answer UR and their DMA
       SLVERR, and VFs that return are at their reset values
   * - ``top_partition_full``
     - The host memory stalls reads and writes while dev writes fill the
       host buffer, and 32 lines move from the shared pool to posted VC0.
       The device sends at most 256 lines into the stalled buffer, nothing is
       lost, and the new partition is advertised once idle
   * - ``top_partition_idle_shrink``
     - Posted VC1 is idle and gives 32 lines to the shared pool under
       traffic on VC0. The new partition is advertised once idle
   * - ``top_link_down_phy``, ``top_link_down_software``,
       ``top_link_down_retrain``
     - Link down from the PHY, from ``CTRL.LINK_DOWN`` on both sides, or
       from ``CTRL.RETRAIN``, in mid-traffic with WREADY low at the host
       memory. Every request open at the link down is answered within 1,024
       cycles, the first advertisement of the new session stays below 256
       lines while old writes still hold the buffer, traffic starts at once,
       and the partition is advertised in full once idle
   * - ``top_link_down_func_reset``
     - Link down from the PHY 300 cycles into a reset of VF 2, whose read is
       held in host memory, under traffic both ways. The reset ends within
       its bound, and traffic after link up is checked in full
   * - ``top_link_down_partition``
     - Link down from the PHY right after a partition commit while the host
       buffer is full behind stalled writes. Traffic starts at once after
       link up, and the new partition is advertised once idle
   * - ``top_error_irq``
     - A FIXED burst of function 2 with the ``ERROR`` and ``FIRST``
       interrupts enabled. Every function's status word, the pending
       vectors, the first-error log, ``IRQ_STATUS`` and ``irq_o`` are checked,
       then cleared, and traffic after it raises no interrupt
   * - ``top_reset_first_cycle_dev``, ``top_reset_first_cycle_host``
     - Core reset of one side in mid-traffic, then requests on every port in
       the first cycle after the reset, as in ``top_reset_dev_core``, and
       checked traffic after link up
   * - ``top_containment``
     - Containment enabled on dev functions 1, 2, 4, 5, 7 and 8 and not on 0,
       3 and 6, interrupts on ``CONTAIN`` only, while functions 0, 6 and 7 run
       traffic both ways. In turn: a FIXED burst of function 2, a message port
       request of function 7 refused for its tag, an unexpected completion
       to function 7, CA completions for reads of functions 6 and 1 (host
       memory SLVERR), completion timeouts of functions 4 and 3, a
       translation of function 8 answered with the fault bit, and a host
       write to function 5 that the dev memory answers SLVERR. After each,
       both sides' error registers and ``irq_o`` against the model, and a
       DMA write and read of the function and a host write and read to it.
       Then function 1 and later 4 and 8 are released by writing their
       ``CONTAINED`` bits and function 5 by a function reset, and each works
       again

   * - ``top_ats_hits``
     - For each page size from 4 KB to 1 GB, three writes and a read on one
       page while its answer is held (exactly one request), a request on
       another 4 KB page of the same mapping (whether it hits is printed, since
       the cache may ask again at any time), then random translated traffic
   * - ``top_ats_outstanding``
     - With every answer held, 16 reads of VF 1 miss and VF 1 is reset, which
       leaves 16 slots orphaned. Then 16 reads and 8 writes of 24 other
       functions miss: exactly 32 requests are open, none of the 24 finish,
       and after the answers 40 requests were sent in all
   * - ``top_ats_faults``
     - UR and CA status, poisoned, bad size and one-DW answers, the fault
       bit, missing write, read or both permissions, an unmapped page and an
       answer that never comes (completion timeout code 0), each with a read
       and two writes, then good traffic
   * - ``top_ats_inv_traffic``
     - 500 random translated requests while 40 rounds remap a page in use and
       invalidate it, or invalidate a 1 GB range
   * - ``top_ats_inv_race``
     - Three writes of a cached page accepted on AW with their W data held
       back, then a remap and invalidation of the page, then the data
   * - ``top_ats_inv_overtake``
     - Six rounds of a held answer, a remap and invalidation that complete
       first, then the old answer: the write and read must send a second
       request and land on the new page
   * - ``top_ats_inv_burst``
     - 32 invalidations while a stale write waits in the parking store
       behind an earlier strict write of its function and VC whose answer is
       held, and the host posts 120 writes
   * - ``top_ats_inv_walk``
     - Eight rounds of an invalidation of a cached page followed by eleven
       writes and a read on that page spread over the next 150 cycles
   * - ``top_ats_vf_reset``
     - Reset of VF 2 while its answer is held, VF 3 maps the same
       untranslated page elsewhere and misses, then the late answer and VF 3's
       own
   * - ``top_ats_shared_arid``
     - A read of function 1 with ARID 5 held on a miss, later reads with ARID 5
       from functions 2 and 3 that hit, and reads of function 0 with other
       ARIDs, which must finish first
   * - ``top_ats_slow_vf``
     - VF 5 alone translates, every one of its writes and reads goes to a
       host page it has not used before, and the host answers after 300 to
       400 cycles, while the other seven functions stream 256-byte requests
       both ways. Function ``f`` uses AXI IDs ``8f`` to ``8f + 7`` only. Each
       other function must move at least 90% of the bytes of an equal window
       before the VF started, and the VF's strict writes must land in order
   * - ``top_ats_slow_vf_shared_ids``
     - The same traffic with every function drawing AXI IDs from 0 to 15, so
       B and R of the other functions may wait behind the VF's misses. Order
       and completion are checked against the model, and the lowest ratio is
       printed, not checked
   * - ``top_dma_function_limits``
     - Function 2 is brought to each of its DMA bridge limits in turn, with its
       translations held by the host: 64 write entries (one strict miss and 63
       relaxed writes that leave but keep their entries), 256 parked lines
       (eight 32-beat misses), 16 write lookup ids (20 missing writes, of which
       exactly 16 reach the host) and 48 read entries with 24 read lookup ids
       (48 missing reads, of which exactly 24 reach the host) and 256 unsent
       tags (sixteen missing 4 KB reads). Meanwhile function 1 offers 24 writes
       and 24 reads that hit, one every four cycles on IDs of its own. Every
       AW, AR and W beat of it must be taken within 2 cycles of being offered,
       because AWREADY and ARREADY fall only in the limit cases, and every
       request must finish while function 2 still waits. One more AW of
       function 2 at a write limit is then taken and must hold the AW channel,
       and one more read at a read limit must hold the reads behind it
   * - ``top_ats_strict_behind_miss``
     - A strict write of function 1 on VC 0 misses with its answer held.
       Behind it come a strict write, a relaxed write, a write on VC 1 and a
       second strict write of function 1, all hits, and 300 writes of
       functions 2 and 3. The 300 writes must finish during the miss, the
       relaxed and VC 1 writes must be sent and answered, and the two strict
       writes must send nothing until the miss is answered, then land after
       it in AW order
   * - ``top_ats_read_miss_arid``
     - A read of function 1 on ARID 3 misses with its answer held. Six reads
       of functions 0, 2 and 3 on ARID 3 must cross the link before the
       answer while their R beats wait, a read of function 1 on ARID 4 must
       finish, and after the answer R follows ARID order
   * - ``top_ats_live_outstanding``
     - 40 waiting misses of 40 functions (26 reads with their own ARIDs and
       14 writes) with every answer held. The host must see exactly 32
       translation requests while no request has ended, then 40 in all
   * - ``top_ats_parked_reset``
     - Four writes of VF 2 parked behind held answers, a write of a function
       without translation that must finish meanwhile, then a reset of VF 2.
       The parked writes end with SLVERR and send nothing, and the reset
       ends within its bound
   * - ``top_ats_parked_link_down``
     - Four parked writes at a link down end with SLVERR and send nothing,
       and traffic goes on after link up
   * - ``top_ats_parked_inv``
     - The host invalidates the page of a parked write while its translation
       request is out. The write asks again, lands, and the invalidation
       completes
   * - ``top_ats_reset_behind_arid``
     - A read of VF 2 waits behind function 1's held miss on ARID 5 when VF 2
       is reset (code 0). The reset must end within 1,536 cycles, and the
       read ends with SLVERR only after the earlier read
   * - ``top_ats_read_timeout_from_send``
     - A read of VF 2 (completion timeout code 0) whose translation is held
       for 800 cycles and whose data the host holds for 600 more. Its timeout
       runs from its request, so it must end with its data, more than 1,536
       cycles after its lookup
   * - ``top_rx_cut_link_down``
     - Host writes of 512 bytes, each over three flits, cut by six link
       downs at spread points. A cut TLP must be logged as malformed, and
       checked traffic both ways goes on
   * - ``top_ats_link_down_pending``
     - The host shrinks its posted and non-posted VC0 allotments to two
       headers and sets its ``PART_CAP`` to 0, which keeps its own transmitter
       from borrowing, and stalls its memory, so a translation
       request and an invalidation completion of the dev wait for credits.
       Neither may reach the host after the next link up. A dev read whose AR
       the host presented on ``m_axi`` before the link down must be accepted
       after it, with its read data taken and no completion sent
   * - ``top_link_down_posted``
     - The host memory stalls writes while 20 dev writes are acknowledged and
       queue in the host, eight more are on their way, and the link goes
       down. After link up, with new traffic both ways, the memory takes
       writes again. Every acknowledged write must land exactly once with its
       data, the others at most once, and no write of the old session may
       cross the link in the new one
   * - ``top_rx_too_many_starts``
     - A host flit of one small write is replaced by eleven one-DW writes
       with a good CRC. The dev must deliver the first eight exactly once and
       none of the others, log the flit once without a function, count one
       malformed TLP and request a retrain. After link up both sides must
       advertise their whole partitions, the saturating mix of
       ``top_efficiency`` must fill 97% of TLP space each way over 6,000
       cycles, and the partitions must be advertised again once idle. The link
       properties skip the session of the forged flit, which takes credits
       that the host never had
   * - ``top_link_down_cut_off``
     - Writes of 256 to 512 bytes from one side at a time, cut by six link
       downs. The PHY model loses every flit that the sender hands it from
       264 cycles before each link down, so the last delivered flit arrives
       200 cycles before it and the receiver has finished with every flit it
       got. From the spans that the sender's link monitor records, the
       test finds each TLP that started in a delivered flit and ended in a
       lost one. Only the TLP across the last delivered flit boundary can be
       cut, so each link down cuts at most one. The receiver's count of TLPs
       dropped by link down must grow by that number and its malformed count
       must not move, its error registers must match the model with each cut
       TLP logged as malformed on its requester, and no byte of a cut write
       may reach the far memory. At least three of the six link downs must
       cut a TLP
   * - ``top_rx_count_dense``
     - Writes and reads of 4 to 64 bytes at full rate both ways, so that more
       than one TLP a cycle reaches a receiver. After the drain each side's
       TLPs-received counter must have moved by the number of TLPs that the
       other side's link monitor saw sent, and it must match that number
       after the slow configuration traffic of the bring-up too. At least
       one receiver must get more than one TLP a cycle over a window of
       4,000 cycles
   * - ``top_retrain_held_credits``
     - The dev memory stops taking writes, and a host flit is replaced by
       eleven one-DW writes, so the dev retrains with up to eight of them
       still held. In the new session every counter that no old TLP holds
       must be advertised at its allotment, from its first update on, and
       posted VC0 must come short by as many headers as lines, at most
       eight. From the first cycle of Up the host writes until it has used
       its dedicated credits and borrowed from the shared pool, with the
       memory still stalled and the ``DataCreditsWithinBuffer`` assertion
       on. Then the memory takes writes again, the first eight land exactly
       once, the last three nowhere, the flit is logged once, and both
       partitions are advertised whole once idle
   * - ``top_ats_short_writes_behind_miss``
     - Function 1 misses on a write whose answer comes after the host's
       usual delay, and 63 strict one-line writes of the same function and
       VC that hit follow it, so the function holds its 64 write entries
       and 64 of its 80 blocks. Function 0 meanwhile offers 24 writes and 24
       reads that hit under the checks of ``top_dma_function_limits``.
       Every write must land in AW order. The round runs again while
       host writes keep the direction of the translation answer busy,
       and the miss's AW to B time and the wait of the short writes are
       printed for both rounds
   * - ``top_ats_one_page_misses``
     - 32 strict writes of function 1 to one page it has not used, with the
       answer held. Exactly one translation request may reach the host, no
       write may be sent, and function 0's hits must all finish under the
       checks of ``top_dma_function_limits`` before the answer. After it
       the 32 writes land in AW order
   * - ``top_malformed_in_init``
     - After a link down the PHY model loses every host flit until the host
       is Up, so the dev is still in Init when the host's first payload
       flit arrives. That flit's only TLP, a two-DW write touching two
       lines, is replaced by a two-DW write across a 512-byte boundary,
       which takes the same credits. The dev must drop it, count and log it
       once as malformed on the host's function, and advertise its whole
       partition once idle, before and after more traffic
   * - ``top_func_reset_held_inbound``
     - The dev memory stops taking writes while a host write to function 1
       holds AW on the dev's ``m_axi``. A host write and read to VF 2 queue
       behind it on VC 0, and a read of function 3 on VC 1 is issued. VF 2
       is reset (code 0) and the reset must end within 1,536 cycles with
       the memory still stalled. Then the memory takes writes again. The
       write of function 1 and the read of function 3 must complete, VF 2's
       write must never reach the memory and its read must be answered UR
       with no AR, nothing may be logged on VF 2 unless the read was
       answered while the reset lasted, and the host must log the UR
       completion. VF 2 then serves a write and a read again
   * - ``top_ats_marked_lookup_link_down``
     - Function 1 holds its 16 write lookup ids with misses whose answers
       the host holds, and a 17th missing write waits for an id. The link
       goes down, the answers are released while it is down, and the link
       comes up. All 17 writes must end with SLVERR and send nothing, and
       the translation requests for the 17th write's page before and after
       link up are printed. A later write to that page must land
   * - ``top_order_write_read``
     - Eight functions each run a chain of requests on both VCs: one or two
       writes of 4 bytes to 4 KB, the last mostly across a 512-byte boundary,
       and as soon as the last has its B, one or two reads of the same
       function and VC with the next writes. The host memory stops taking
       writes for 150 to 600 cycles every 300 to 1,200 cycles. The link
       checks above apply, the dev's posted credits must run low, and at
       least 50 reads must go out within three TLPs of a write they had to
       follow
   * - ``top_order_write_read_replay``
     - The same traffic while the host takes every write, so the dev keeps
       its link full. The PHY model loses two to four dev flits every 200 to
       320 cycles, and each loss brings a go-back-N replay that holds the
       packer's finished flits for a round trip. It also makes 0.3% of the
       dev flits uncorrectable, 0.2% miscorrected, a middle flit of a
       three-flit TLP bad and 0.1% of the host flits uncorrectable. At least
       40 go-back-N naks and no link down
   * - ``top_order_completions``
     - The traffic of ``top_order_write_read`` with host reads of 4 to 512
       bytes into every dev function on any TC, up to 48 open. At least five
       completions must go out within three TLPs of a write they had to
       follow
   * - ``top_iso_posted_hold``
     - The PHY model holds the host's posted VC0 and shared updates for 12,000
       cycles while VF 1 offers a strict write of 64 to 128 bytes on VC0 every
       cycle, up to 48 open. The PF and VF 2 keep up DMA reads, VC1 writes
       within one line (two open until they land, so that the dedicated VC1
       credits carry them), host reads on VC0 (whose completions the dev sends)
       and host writes, each function on AXI IDs of its own. VF 3 (code 0) is
       reset 3,000 cycles into the hold. Every request of the PF and VF 2 must
       end OKAY within 1,024 cycles of being offered, before, during and after
       the hold, and the reset must end within 1,536 cycles
   * - ``top_iso_silent_ats``
     - Functions 0 to 5 translate and 6 and 7 do not. After 3,000 cycles VF
       3 (code 2) starts writes and reads, up to 12 of each open, each on a
       4 KB page whose translation the host never answers. Over the next
       14,000 cycles the other functions' writes, reads and host requests
       must end OKAY within 1,024 cycles of being offered, every request of
       VF 3 must end with SLVERR and send nothing, and the host must see more
       than 16 translation requests of VF 3, so its slots free on timeout
   * - ``top_iso_shared_reset``
     - The PHY model holds the host's posted VC0 and shared updates, and VF 6
       offers strict writes of 64 to 128 bytes on VC0 until it holds the
       shared pool.
       It keeps at most 64 writes open until they land, so once the pool is
       gone at most 64 wait in the transmit queues. VF 2 (code 0) is reset,
       and 200 cycles later the VF count drops from 7 to 4, which resets VFs
       5 to 7 (code 0) and with them VF 6. The PF and VFs 1, 3 and 4 run the
       traffic of ``top_iso_posted_hold`` throughout. Each reset must end
       within 1,536 cycles, every request of the four within 1,024 cycles,
       and once the hold ends both partitions must be advertised whole. The
       VFs then come back and serve requests
   * - ``top_partition_commit_down``
     - With the link down, the dev commits a partition that shrinks posted
       VC0 to 16 headers and 12 lines and grows the shared pool to 224 and
       204. The dev memory then stops taking writes and the link comes up.
       Every counter's first update must carry the new partition, and while
       the memory is stalled no cumulative limit of the session may pass it.
       The host writes on VC0 until it has used its dedicated credits and
       borrowed from the shared pool, and sends at most 16 headers and 12
       lines of posted VC0. Throughout the session no counter may leave the
       host more than its allotment. Once the memory takes writes again every
       write lands, and the new partition is advertised whole once idle, also
       after mixed traffic
   * - ``top_reclaim_opening_turn``
     - The dev's link is held down while the host comes up alone, and the
       PHY model puts a reclaim request into the first host NOP flit that
       reaches the dev from 2, 8 or 14 cycles into its session, in three
       rounds on three counters and both exchange identifiers. It takes the dev's
       confirmations out on their way back, because the host never asked.
       The dev's opening turn must send the ten counters in order at their
       allotments, every confirmation must name the request's counter, type
       and identifier with a limit no higher than what may be kept, and at
       least one confirmation must fall inside a turn. Both partitions are
       then advertised whole and traffic on both VCs follows
   * - ``top_inv_cpl_func_reset``
     - Functions 0 to 2 translate and each has a cached page. The host
       shrinks its posted VC0 and shared headers to two, below the three a
       class needs, and invalidations of functions 1, 2, 1 and 0 are sent.
       None may complete while the credits are held. A thousand cycles after
       they arrive, VF 2 is reset (code 0) and must leave reset within 1,536
       cycles with the credits still held. When the host restores its
       partition, the three other completions must arrive in arrival order
       per function and VF 2's never. After it is enabled again, a new
       invalidation of VF 2 completes with its own tag and a translated write
       of VF 2 lands
   * - ``top_reclaim_in_init``
     - The host comes up alone, with the dev's link held down, and shrinks
       its idle posted VC1 headers from 48 to 24 in Init. A reclaim request
       for them must follow within 400 cycles. Then the dev comes up, and the
       new partition must be advertised whole and hold under traffic
   * - ``top_store_hold_completions``
     - The host commits a partition without a shared pool (48 headers and 24
       lines for each posted class, 48 and 8 for each non-posted class), and
       VF 1 streams strict 128-byte writes on VC0, up to 48 open. The PF and
       VF 2 run host reads of their BARs and DMA writes, both on VC1. After
       2,000 cycles the PHY model holds the host's posted VC0 updates. Two
       thousand cycles into the hold, with VF 1's writes stopped, the host
       resets VF 3 (idle, code 0). Completions are never credit-checked, so
       every host read of the PF and VF 2 must be answered within 1,024
       cycles. Within 1,024 cycles of its arrival the CfgWr must be completed
       or VF 3 seen in reset, and by 1,536 cycles the CfgWr must be completed
       and the reset over. After the hold VF 3 must read back its reset values
   * - ``top_straddle_write_512``
     - Aligned 512-byte DMA writes at full rate for 6,000 cycles, one MWr of
       132 DWs each. No TLP may reach a fourth flit, and at least 500 must
       span three flits, so that the placement is exercised
   * - ``top_devsts_pending``
     - DMA and host traffic of 4 to 256 bytes ends, and after 2,048 quiet
       cycles the host reads ``DEVSTS`` of the PF and VFs 1 and 2. Each must
       read 0, because the configuration read itself does not count. Then
       the host memory stalls reads while VF 1 has a DMA read outstanding,
       and ``DEVSTS`` must read 1 for VF 1 and 0 for VF 2
   * - ``top_msg_mwr_dma_writes_vc0``, ``top_msg_mwr_dma_writes_vc1``
     - The host's PF BAR sits at 0x1_3000_0000. The PF sends an MWr of four
       DWs to 0x1_3000_0100 on ``msg_tx`` (VC 0 in the first test, VC 1 in
       the second), and 100 cycles later 16 DMA writes of one to four lines,
       4 KB-aligned, on TC 0 or TC 4. Each DMA write must end OKAY within
       1,024 cycles of being offered and land within 1,024 cycles of its B.
       Then 15 MWrs and five messages of the PF on the same VC follow one at
       a time. Each must be taken within 1,024 cycles and reach the host
       (memory or ``msg_rx``, with its data) within 1,024 cycles after that
   * - ``top_msg_mixed_traffic``
     - For 6,000 cycles functions 0 to 2 send messages, MsgDs, MWrs and MRds
       of 1 to 16 DWs on both VCs through ``msg_tx``, one at a time, while
       each keeps two DMA writes and two DMA reads of 64 to 512 bytes open
       on any TC. Every DMA request must end OKAY within 1,024 cycles of
       being offered, every ``msg_tx`` TLP must be taken and reach the host
       within the bounds above, and every MRd's completion on ``msg_rx``
       must carry the host memory's data
   * - ``top_store_completion_room``
     - The partition of ``top_store_hold_completions``, with the host's
       posted VC0 updates held from cycle 1,000 while VF 1 streams strict
       128-byte writes on VC 0. From 800 cycles into the hold the host keeps
       up to 256 reads of 256 bytes of VF 1's BAR (1 MB here) open on VC 0
       for 1,500 cycles. Then the host resets VF 3 (idle, code 0) by a CfgWr
       on VC 1 and reads the BARs of the PF and VF 2 on VC 1, 16 reads of
       128 bytes. The reads must end OKAY within 1,024 cycles and the CfgWr
       must be completed and the reset over within 1,536 cycles. After the
       hold every request of VF 1 must end OKAY and every write land
   * - ``top_store_nonposted_room``
     - The same partition and hold. VF 1 and VF 2 stream strict 128-byte
       writes on VC 0 until the credits stop them, and then each issues 28
       reads of 2 KB on TC 0 (224 requests each), which wait behind their
       writes. The PF then issues 16 reads of 512 bytes, half on TC 0 and
       half on TC 4, which must send their requests and end OKAY within
       1,024 cycles. After the hold every request of VF 1 and VF 2 must end
       OKAY
   * - ``top_store_cfg_behind_read``
     - The same partition and hold with 16 functions. Fourteen VFs stream
       strict 128-byte writes on VC 0, six open each, until the credits stop
       them, and then each issues four reads of 2 KB on TC 0, 448 requests in
       all. The dev's ``msg_tx`` sends a CfgRd of the PF to the host, and 100
       cycles later the host resets VF 3 (idle, code 0). The CfgRd must be
       completed within 1,024 cycles of being taken, and the CfgWr completed
       and the reset over within 1,536 cycles. After the hold every request
       of the fourteen VFs must end OKAY
   * - ``top_held_vc0_cfg``
     - The partition and hold of ``top_store_completion_room``. Once VF 1's
       writes have stopped, the host opens 60 reads of 256 bytes of VF 1's BAR
       on VC 0. VF 1 is stalled on VC 0 by then and each completion takes two
       units, so exactly 32 reads may reach the dev's memory (the stalled
       functions' 64 units), and the host must see the dev's non-posted VC 0
       and shared headers short by the 28 that wait. Then the host sends
       16 reads of 128 bytes of the PF's and VF 2's BARs and a CfgWr of DEVCTL
       0x8000 to VF 3 (idle, code 0), all on VC 0. They are carried out at
       once, so each read must end OKAY and the CfgWr be completed within 1,024
       cycles, the completion timeout at code 0, and the reset must be over
       within 1,536 cycles. After the hold every request of VF 1 must end OKAY
   * - ``top_held_cfg_polls``
     - VF 1 at the stalled functions' 64 units as above, with a DMA read of VF 1 kept open in the
       host memory. The host reads VF 1's ``DEVSTS`` eight times on VC 0 and
       then resets VF 3 by a CfgWr on VC 0. The CfgWr must be completed and
       the reset over within the bounds above while no ``DEVSTS`` read is
       answered, and the host must see 36 header credits held. After the
       release every ``DEVSTS`` read must return 1, the model's value while
       the DMA read is open
   * - ``top_held_link_down``
     - VF 1 at the stalled functions' 64 units as above when the PHY drops the link for 200 cycles.
       Every host read of the old session must end with SLVERR on every
       beat, the dev must send no completion for any of them afterwards, and
       the host must see the dev's whole partition once the session is up.
       Four functions then run requests in both directions for 3,000 cycles,
       which must all end OKAY, and VF 1 must again have exactly 32 reads
       carried out
   * - ``top_held_reset``
     - VF 1 at the stalled functions' 64 units as above, while the PF and VF 2 run DMA writes on
       VC 1 and host reads on VC 0. The host writes DEVCTL 0x8000 to VF 1 on
       VC 0. A write that sets the reset bit passes the share, so the reset
       must be over within 1,536 cycles of the CfgWr's arrival with the
       credits still held, and the CfgWr must be completed. The hold is
       released once the reset is over. Every read of VF 1 must get exactly
       one completion on the link, good with the right data or UR, and every
       request of the PF and VF 2 must end OKAY within 1,024 cycles
   * - ``top_np_share_reset``
     - The same partition and hold. VFs 1, 2 and 3 stream strict 128-byte
       writes on VC 0, 32 open each, until the credits stop them, and then
       each issues 16 reads of 2 KB on TC 0 (128 requests each, twice what
       one function may keep in the transmit queues). None of these requests
       may reach the link. The host resets VF 2 by a CfgWr of DEVCTL 0x8000
       on VC 1. Every R beat of VF 2's reads must carry SLVERR within 1,536
       cycles, and the CfgWr must be completed and the reset over within
       that bound. The PF then issues 16 reads of 512 bytes, half on TC 0 and
       half on TC 4, which must end OKAY within 1,024 cycles. After the hold
       every request of VFs 1 and 3 must end OKAY
   * - ``top_msg_tx_cpl_held``
     - The dev commits the partition without a shared pool, and the PHY
       model holds its posted VC0 updates while the host PF streams strict
       128-byte writes on VC 0 to the dev's VFs 4 and 5 until they stop. VFs
       1 and 2 of the dev translate, and each reads eight fresh 4 KB pages.
       The host model holds its answers until all 16 requests are in and
       then releases one every 64 cycles, so the host's ``msg_tx`` is
       offered 16 translation completions, each a completion of the host PF
       on VC 0 behind its held writes, and each offered well after the one
       before has reached the transmit queues. A message of host function 1
       on VC 1 is queued in the agent after the last answer, which places it
       behind all 16 on ``msg_tx``. The port must take exactly ten
       completions (eight waiting in the transmit queues and two in its own
       registers), keep the eleventh offered for 1,024 cycles after the last
       answer and not take the message, and no read request may reach the
       host. After the release the completions still wait for the host PF's
       writes, which drain only as fast as the dev's 24 posted VC 0 lines
       come back. A class keeps three of its largest TLPs' worth (12 lines)
       in hand, so the queued one-line writes need a credit round trip for
       every 12 of them. Every such write must land within 80,000 cycles, and
       within 1,024 cycles of the later of the release and the last landing
       every completion must be taken and the message delivered. Every read
       must end OKAY
   * - ``top_dma_vc1_under_vc0_hold``
     - The host gives posted VC 0 16 lines and posted VC 1 224 lines, with no
       shared pool, and holds its posted VC 0 updates. VFs 1 to 12 stream
       strict 128-byte writes on VC 0, six open each, until the credits stop
       them. The PF and VFs 13 to 15 then stream 512-byte writes on TC 4 to
       7, eight open each. Over 20,000 cycles no VC 0 write may land, and
       the VC 1 writes must fill at least 95% of the TLP space, the target
       for sustained 512-byte writes. After the hold every write of VFs 1 to
       12 must land
   * - ``top_held_read_order``
     - VFs 1 to 3 stream 512-byte writes on TC 0 while the host reads the
       PF's BAR on VC 0 for 60,000 cycles with up to 400 reads open, every
       tenth of 256 bytes at a 256-byte boundary and the rest of one line.
       Every read must be answered with the model's data within 65,536
       cycles, and each completion must leave within 1,024 cycles of the
       later of its read's arrival and the completion of the last read of the
       PF that arrived before it
   * - ``top_held_read_idle``
     - The PF alone streams 256-byte reads with 256 open for 20,000 cycles.
       Each must be answered within 1,852 cycles of its issue (six turns of
       the 96-unit share and one round trip)
   * - ``top_stall_cpl_room``
     - The partition without a shared pool and the host's posted VC 0
       updates held. VF 1 and VF 2 stream strict 128-byte writes on VC 0;
       800 cycles into the hold the host keeps up to 256 reads of VF 1's and
       VF 2's BARs open on VC 0 for 1,500 cycles, and then reads the PF's BAR
       16 times on VC 1. The PF's reads must end OKAY within 3,000 cycles of
       the last, and after the hold every request must end OKAY
   * - ``top_stall_cpl_early``
     - As ``top_stall_cpl_room``, with 128 reads of VF 1 and VF 2 opened
       before the hold, and the PF's reads on both VCs
   * - ``top_reserve_cpl_three``
     - As ``top_stall_cpl_early`` with VFs 1 to 3 and 192 reads of 256 bytes
       open. The VFs have posted TLPs of VC 0 waiting, so their units stop at
       112, and each of the PF's 16 reads of 128 bytes on VC 0 and VC 1 must
       end OKAY within 3,000 cycles of its issue
   * - ``top_reserve_cpl_light``
     - No hold and no writes. The host keeps up to 200 reads of 256 bytes of
       each of the PF and VF 1 open on VC 0, which may fill all 128 units,
       and reads 128 bytes of VF 9 every 200 cycles on VC 0 and VC 1 in turn.
       Each read of VF 9 must end OKAY within 3,978 cycles, a sum of what may
       wait ahead of it with the waiting lists taken in turn, and the two
       streams' throughput is measured
   * - ``top_reserve_cpl_listed``
     - As ``top_reserve_cpl_light`` with 96 reads of each stream open, while
       the PF and VF 1 also stream strict 128-byte writes on VC 0. Their
       units stop at 112, so each read of VF 9 must end OKAY within 1,024
       cycles
   * - ``top_reserve_cpl_other_vc``
     - The partition without a shared pool. The PF, VF 1 and VF 2 stream
       strict 128-byte writes on VC 0, and as the host holds its posted VC 0
       updates it reads the PF twice (128 bytes) and VF 1 and VF 2 55 times
       (256 bytes) on VC 0, 112 units that wait behind the writes. The PF has
       no posted TLPs on VC 1, so each of its 16 reads of 128 bytes on VC 1
       must end OKAY within 3,000 cycles of its issue
   * - Units monitor of the four tests
     - A read counts from its AR on the dev's ``m_axi`` until 32 cycles
       before its completion's header leaves the dev. The reads so counted
       may never hold more than 128 units, or 96 of one function. A function
       surely has posted TLPs of a VC waiting from a write's B response until
       32 cycles before its last TLP leaves the dev. A read is listed when
       that holds for its function and VC over every cycle in which it can
       have been taken, from its MRd's arrival to its AR. The latest take
       among the open listed reads must not have found more than 112 units
       held, which counts the listed reads and every open read whose AR came
       before the latest of their arrivals
   * - ``top_stall_atc_port``, ``top_stall_atc_misses``
     - VF 1 (code 0) and VF 2 translate, the host answers after 40 cycles,
       VF 1's writes wait behind the held posted VC 0 credits and VF 1 then
       misses on 16 (or 48) new pages. No translation request of VF 1 may
       reach the host during the stall, its new-page writes end SLVERR no
       earlier than the timeout after their AW, and VF 2's eight writes on
       TC 4 to new pages must be translated and end OKAY within 3,000 cycles
   * - ``top_reserve_atc_early``
     - The partition without a shared pool. VF 1 and VF 2 translate (code 0)
       and stream strict 128-byte writes on VC 0 to translated pages while
       the host's posted VC 0 updates are held. Within 100 cycles of the
       hold, before a stall can be seen, each misses on 16 new pages whose
       answers the host keeps, so their translation requests wait behind the
       writes, and each of these misses must end SLVERR at its timeout with a
       completion timeout logged. Once stalled, both miss on 8 more pages.
       VF 3, with nothing queued, then writes 128 bytes on TC 4 to 8 new
       pages, and each write must be translated and end OKAY within 3,000
       cycles, which takes one of the last 8 places for translation requests
       in the transmit queues. No translation request of VF 1 or VF 2 may
       reach the host before the release
   * - ``top_stall_dma_reads``, ``top_stall_dma_early``,
       ``top_stall_dma_early_all``
     - VFs 1 to 8 stream strict 128-byte writes on VC 0 behind the held
       credits and issue 4 reads of 2 KB each on TC 0, during the hold, or
       before it for VFs 1 to 3, or for all eight. The PF then issues 16
       reads of 512 bytes on TC 0 and TC 4, which must send their requests
       and end OKAY within 3,000 cycles
   * - ``top_reserve_dma_early``
     - The partition without a shared pool and the host's posted VC 0
       updates held. VFs 1 to 6 stream strict 128-byte writes on VC 0, and
       within the first 100 cycles of the hold each issues four 4 KB reads on
       TC 0, one every four cycles in turn. The first two of each VF must be
       accepted before a stall can be seen, and no request of the VFs may
       reach the link during the hold. Taken in issue order, VF 1 and VF 2
       get a second read and the VFs hold 128 requests in the transmit
       queues, so the PF, which holds none, still takes reads up to 144. Its
       16 reads of 512 bytes on TC 0 and TC 4 must send both requests and end
       OKAY within 3,000 cycles of their issue, and after the hold every
       request of the VFs must end OKAY
   * - ``top_reserve_dma_light``
     - The partition without a shared pool and no writes. The PF and VF 1
       stream 4 KB reads on TC 0, 12 open each, while the PHY model holds the
       host's non-posted VC 0 header updates 256 of every 512 cycles, so
       their requests wait in the transmit queues. VF 9 reads 256 bytes every
       200 cycles, 60 times, and each read must end OKAY within 1,440 cycles
       of its issue. The streams' read rate and the requests they had waiting
       at VF 9's reads are printed
   * - ``top_reset_dev_core_ats``
     - ``top_reset_dev_core`` with translation on for half of the functions
   * - ``top_func_reset_ats``, ``top_reset_host_core_ats``
     - ``top_func_reset`` and ``top_reset_host_core`` with translation on for
       half of the functions
   * - ``top_session_phy_blip``
     - Functions 0 and 1 send writes of one to four beats and reads on every
       TC, one request every other cycle with up to 48 writes and 48 reads
       open. After 500 cycles the PHY drops ``phy_link_up_i`` for 64, 32, 16,
       12, 8, 6, 4, 3, 2 and finally 1 cycle, one length a round, and both
       sides start again from their link-up values. At the link down the test
       notes every dev read still open and every accepted write none of whose
       MWrs has left. No MRd of these reads and no first MWr of these writes
       may appear on the link afterwards (the rest of a write may, when the
       flit that the PHY dropped at the link down held its first MWr), every
       such read must end with SLVERR within 1,024 cycles, and the design's
       credit assertions must hold in the new session. Each round drains before
       the next, and the pages that the link down left in doubt go back to
       their pools
   * - ``top_session_software_pulse``
     - The traffic of ``top_session_phy_blip`` with one request a cycle and
       96 open per kind, and fourteen link downs made by two back-to-back
       APB writes of ``CTRL`` (1, then 0) on both sides while the PHY stays
       up. In odd rounds the host memory holds WREADY low for the last 250
       cycles before the pulse, so the posted queues are full when it comes.
       The checks are those of ``top_session_phy_blip``. The test runs the
       APB clock at 1.5 ns (``+apb_fast``), so a pulse takes the link down
       for about ten core cycles
   * - ``top_session_read_behind_writes``
     - Function 0 keeps AW and W busy with strict 512-byte writes on TC 0,
       and sixteen 512-byte reads on TC 0 follow at 400-cycle intervals on
       pages of their own. When a read's AR is taken, the test counts the
       MWrs that writes accepted before it still have to send and turns them
       into link cycles (59 DWs a flit, 25 slots in 48 cycles). The read's
       first MRd must leave within twice that plus 500 cycles, which comes
       to 1,200 to 1,900 cycles here
   * - ``top_session_read_behind_relaxed``
     - ``top_session_read_behind_writes`` with relaxed writes, which must
       not hold a later read any longer than strict ones
   * - ``top_session_reclaim_in_flight``
     - The host's partition gives posted VC0 200 lines and the shared pool
       28, applied during a link down, so the dev keeps unused posted VC0
       data credits while function 0 streams strict 512-byte writes on TC 0.
       In forty rounds, each starting one cycle later than the one before,
       the PHY model asks for posted VC0 data credits keeping none, with the
       identifier alternating, and holds the counter at the confirmed limit
       for 400 cycles. The confirmed limit must lie between what the dev had
       sent and its old limit, and no MWr may use a line beyond it
   * - ``top_session_reclaim_link_down``
     - With nothing in flight, the PHY model asks for one dev counter at a
       time, in ten rounds over all five counters, header and data, both
       identifiers and keep values of 0 to 18. The link drops 16 to 70
       cycles after the first request reaches the dev, while the
       confirmation is on its way or being repeated, and comes back 100
       cycles later. The dev must hand no flit to the PHY from the third
       cycle of a link down on, the design's credit assertions must hold,
       and each new session must advertise both partitions whole before
       mixed traffic runs both ways

The reset tests present a request on every port of the reset instance in the
first cycle after the reset ends. Each agent drives its request at the last
clock edge before the reset ends, with no random gap and even while its port is
held in reset, so that the first edge with the reset released samples it, and
the test checks at that edge that it is there. The requests are a DMA write (AW
and W) and a DMA read on ``s_axi``, a write and a read from the peer's
``s_axi`` toward the ``m_axi`` port of the reset instance, a configuration read
on the message port, and an APB access in the first APB cycle. After a core
reset the link is still down, so every AXI request must end with SLVERR and the
peer's requests never reach ``m_axi``. The first inbound requests that reach it
come with the traffic after link up. After an APB reset the core has kept
running, so every request must succeed as in normal operation.

Unit tests
----------

The units with the hardest rules also have testbenches of their own in
``dv/unit``, with a ``tests.list`` beside each. A unit testbench drives the
unit's ports and plays its neighbours, so it can set up counts and cycle
offsets that the top level reaches only by chance. These are the unit tests of
the reserves, the held lists and the completion port.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``atc_queue_share``
     - Functions 20 and 21 have 12 translation requests each waiting in the
       transmit queues, whose reports are held, and the host holds every
       answer. A miss of function 22, which has none waiting, must be sent
       with 24 waiting. With 25 waiting a miss of function 23 must be sent
       while new misses of functions 20 and 22 wait in their slots. Reports
       that bring the count to 23 must let exactly one of the two go within
       three cycles, and the next report the other. At most 26 may wait
   * - ``atc_queue_full``
     - Functions 24 to 55 each have one translation request waiting in the
       transmit queues, 32 in all. A miss of function 60 must then wait in
       its slot without being offered, an invalidation completion of function
       24 must still go out, and the miss must be sent within three cycles of
       one report. The count of waiting requests must be 0 once every report
       is in
   * - ``dma_read_np_reserve``
     - Every request stays in the non-posted store. Functions 1 to 7 take 16
       each, to 112. Function 1 must then take a read of one piece and
       function 2 wait at 113, and function 8, which holds none, must take
       16 and wait with its next read. Function 10 must take one at 144 and
       function 11 wait at 145. Once functions 8 to 10 are let go, the reads
       of functions 8 and 11 must be sent, and that of function 2 only once
       function 1 is let go too. Then functions 1 to 8 offer four 2 KB reads
       each, which stay in the store, and each of 16 reads of 512 bytes of
       function 9 must be sent within 40 cycles while functions 1 to 8 hold
       more than 112 requests and at most 136
   * - ``inbound_share_listed_vc``
     - Function 1 holds its share of 96 units. Function 2, with posted TLPs
       listed on VC 0 and none on VC 1, sends 16 two-unit reads on VC 0 and
       then 16 on VC 1, and no unit comes back. Exactly the first eight on
       VC 0 (to 112) and then the first eight on VC 1 (to 128) must be
       carried out, the latter while the VC 0 list waits. The held reads
       follow once the units come back
   * - ``inbound_share_held_units``
     - Function 1 holds its share of 96 units in one-unit reads, and reads of
       1, 2, 1, 1 and 2 units of it arrive one at a time and are held. Its
       units come back one at a time, and each read must be carried out once
       they leave room for its own units in the share, before the next unit
       comes back
   * - ``inbound_share_larger_head``
     - Function 1 holds its share of 96 units in one-unit reads. A two-unit
       read of it on VC 0 is held, then 16 one-unit reads on VC 1, and its
       units come back one at a time. The two-unit read must be carried out
       within three units back, with at most one one-unit read ahead of it,
       and the others after it. Listed as a known failure
   * - ``inbound_linkdown_held_cpl``
     - Random traffic with a link down of four cycles that cuts open TLPs,
       taken while the completion port is stopped with a completion on offer
       none of whose lines the transmit queues have taken. No completion of a
       request that arrived before the link down ended may be taken after it,
       and every credit and unit must come back by the end
   * - ``tx_queues_cpl_stream``
     - The random traffic of ``tx_queues_order`` (closed credits, a function
       reset, a link down and one backlogged queue) with the completion port
       driven like the AXI manager's output stage: four headers and three
       lines buffered, 35% of the completions without data, and the first
       line behind a completion without data offered only once the headers
       ahead of it are taken. No TLP may be sent twice or changed, pass
       another against the ordering rules or go without its credits
   * - ``tx_queues_cpl_nodata_held``
     - The completion commit register waits behind a write of function 0 on
       VC 0 at closed posted credits, while completions of 1, 0 and 1 lines
       (and three other patterns with one or two completions without data)
       stream in behind it. The credits open at offsets around the pattern's
       start until the held completion has committed in each of the first
       nine cycles after the pattern's first take. Each pattern must offer a
       header without data behind the held one, and every completion must be
       sent with its own lines

Results and known failures
--------------------------

Each run of a test leaves its log, a one-line result
(``build/test/<test>.<simulator>.result``, PASS or FAIL with the first error)
and every error line of the log (``<test>.<simulator>.errors``). An error
line is one that the simulator marks as an error or fatal message, or the
testbench's ``TEST FAILED`` line. A run passes when it exits with status 0,
has no error line and prints ``TEST PASSED: <test>``.

A test that fails today stays in the suite and is entered in
``dv/known_fail.list``, or in a ``known_fail.list`` beside the ``tests.list``
that holds it, with the failure it expects and the reason. An entry is one
line of three columns: the test name, an extended regular expression between
slashes, and the reason. For example::

    top_rx_dense  /(dev|host) dense mix TLP-space efficiency [0-9.]+% below 97%$|TEST FAILED: top_rx_dense with [0-9]+ errors$/  The side whose ...

The summary of ``make test`` counts a failed run of a listed test as its known
failure only when all of these hold:

* The run ended on the testbench's own failure, with exit status 0 or 1, and
  not by a time-out, a crash or a failed build.
* No error line comes from a watchdog.
* Every error line, the ``TEST FAILED`` line included, matches the
  expression.

The expression may match anywhere in the line, so one entry serves the
prefixes of both simulators (``%Error: ...`` in Verilator, ``ERROR: ...`` in
the event simulator). Verilator stops at the first error and reports the stop
as one more error (``Verilog $stop``), which the summary skips. A listed test
may fail in one simulator and pass in the other. Every other failure of a
listed test counts as failed, with the line that did not match.

.. list-table::
   :header-rows: 1

   * - Summary line
     - Meaning
   * - ``FAILED <test>``
     - A failure that is not listed, or not the listed one. The run fails
   * - ``KNOWN FAILURE <test> (in <simulators>): <reason>``
     - Every failed run is the listed failure. The simulators in which the
       test passed follow ``passes in``
   * - ``NOW PASSES <test>``
     - A listed test passed in every simulator, so its entry can go
   * - ``NOT LISTED <test>``
     - An entry names a test that no test list holds
   * - ``BAD ENTRY <test or line>``
     - An entry that cannot be read, or a test listed twice. The run fails

The last line gives the number of tests that passed, the known failures and
the failures, and ``make test`` fails when the last number is not 0.

Targets
-------

The targets are measured at the PHY from the flits themselves and printed on
``MEASURED`` lines. TLP space efficiency is the number of DWs that carry TLP
headers or payload divided by 59 DWs for every transmit slot of the window,
so an empty slot counts against it.

.. list-table::
   :header-rows: 1

   * - Target
     - Bound
     - Test
   * - TLP space under saturating random writes and reads of 64 to 512
       bytes, each direction, over 8,000 cycles
     - at least 97%
     - ``top_efficiency``
   * - TLP space under sustained 512-byte writes over 20,000 cycles
     - at least 95%
     - ``top_sustained_write``
   * - Receive gap from an uncorrectable flit to its good replacement,
       measured at the receiving PHY input
     - at most twice the one-way latency plus 40 cycles (168)
     - ``top_replay_gap``, ``top_fec_uncorrectable``, ``top_fec_miscorrect``
   * - Function reset of one VF, from the configuration write to the first
       successful configuration read, which adds up to one poll and a round
       trip
     - completion timeout (1,024 cycles at code 0) plus 512, plus 600 for
       the poll
     - ``top_func_reset``
   * - Function reset of one VF with 63 others under full traffic, from the
       configuration write reaching the dev PHY port to the end of the APB
       read of ``FUNC_RESET0`` or ``FUNC_RESET1`` that first shows it clear,
       less the time of one such read measured in the same test
     - completion timeout (8,192 cycles at code 3) plus 512
     - ``top_func_reset_target``
   * - Bytes moved by each of the other 63 functions during that reset
     - at least 90% of an equal window just before it
     - ``top_func_reset_target``
   * - Bytes each of the other 63 functions sends on the link in the
       3,000 cycles from the start of each of twelve resets of VF 33 (code
       2), summed, with every function offering 512-byte writes in turn, and
       each reset's time as above
     - at least 90% of the sum of the 3,000 cycles before each reset, and
       completion timeout (4,096 cycles at code 2) plus 512
     - ``top_func_reset_share``
   * - The same reset time with a held completion (code 0), or with borrowed
       shared credits and stalled memories (code 0)
     - 1,536 cycles
     - ``top_late_cpl_reset``, ``top_func_reset_shared``

Cover points
------------

A test fails when its cover point is not reached, so none of these can pass
unobserved. ``make coverage`` also measures them from cover properties of
``dv/top/fdl_tb_cover.sv``, which is bound into both instances, and fails when
one of them is never reached in any test. The property column names it, and
says where it sees less than the plan's wording.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
     - Cover property
   * - Dedicated posted credits left below one largest TLP
     - ``top_credit_stall``
     - ``DedicatedPostedLow``, on either VC while the link is up
   * - A TLP sent with ``sh`` set
     - ``top_shared_pool``
     - ``SharedTlpSent``, a debit taken from the shared pool
   * - Corrected group with no replay and no nak
     - ``top_fec_correctable``
     - ``CorrectedNoNak``, a flit with a corrected group judged good with no
       new nak in that cycle
   * - Selective nak with exactly one replayed flit and no go-back-N
     - ``top_replay_gap``, ``top_fec_uncorrectable``
     - ``SelectiveReplaced``, the replacement ends selective mode and returns
       the checker to acking
   * - Two bad flits in one window without a retrain
     - ``top_fec_uncorrectable``, ``top_fec_miscorrect``
     - ``SecondBadInWindow``, a go-back-N nak raised during a selective nak.
       The absence of a retrain is not seen
   * - Miscorrected flit caught by the CRC and replaced
     - ``top_fec_miscorrect``
     - ``MiscorrectCaught``, a CRC error without an uncorrectable flag. The
       replacement is not tied to it
   * - UR completion for a configuration request
     - ``top_link_config``
     - ``ConfigUr``
   * - SLVERR for each illegal burst and for an error completion
     - ``top_dma_errors``
     - ``WriteSlverr`` and ``ReadSlverr``, any SLVERR on B or R. The burst
       kinds are not told apart
   * - A strict write landing after an earlier write to the same bytes
     - ``top_ordering``
     - ``WriteAfterWriteSameLine``, a write burst on ``m_axi`` to the line of
       the previous burst of its AWID, which carries the posted writes of one
       function and VC. Strict and relaxed writes are not told apart there
   * - Completion held until a host write of its completer has landed
     - ``top_ordering``
     - ``CompletionHeldForWrite``, the tracker holds a good completion for
       its posted ticket
   * - PSLVERR for an APB access during core reset
     - ``top_reset_dev_core``, ``top_reset_host_core``
     - ``ApbErrorInCoreReset``
   * - Access in the first cycle after core reset, APB reset and link up
     - ``top_reset_dev_core``, ``top_reset_host_core``, ``top_reset_apb``,
       ``top_reset_dev_apb``, ``top_reset_host_apb``,
       ``top_link_up_first_cycle``
     - ``AccessAfterCoreReset``, ``AccessAfterApbReset`` and
       ``AccessAfterLinkUp`` (an AXI request in the first cycle the block's
       link state is up)
   * - APB access abandoned by an APB reset at four points of its round trip
     - ``top_reset_dev_apb``, ``top_reset_host_apb``
     - ``ApbAbandonedByReset``, ``preset_ni`` falling while an access is
       open. The four points are not told apart
   * - Function contained by an uncorrectable event, released by software
       and by a function reset
     - ``top_containment``
     - ``FunctionContained`` and ``ContainmentReleased``, a bit of the
       contained vector rising and falling. The two causes of a release are
       not told apart
   * - A translated DMA served without a translation request
     - ``top_ats_hits``
     - ``TranslationHit``, a lookup answered ok from the cache, which also
       counts a retried lookup after its fill
   * - Stale writes accepted and not yet in a flit when the invalidation is
       sent
     - ``top_ats_inv_race``
     - ``StaleUseHoldsCompletion``, a walked invalidation held back by
       uses of its epoch
   * - Stale read accepted and not yet sent when 32 invalidations are sent
     - ``top_ats_inv_burst``
     - ``StaleUseAtFullQueue``, the same with 32 invalidations outstanding
   * - Second translation request after an invalidation overtook the answer
     - ``top_ats_inv_overtake``
     - ``OvertakenAnswerDiscarded``, an answer discarded because an
       invalidation of its function crossed it

Line and branch coverage
------------------------

Every Verilator build of the test lists counts line, branch and user
coverage, and every Verilator run of a test leaves its data beside its result
(``build/test/<test>.verilator.dat``), so ``make test`` and ``make coverage``
share one build and one run of each test. ``make coverage`` (rules in
``dv/coverage.mk``) merges the data of the passing tests and reads the summary
that ``verilator_coverage`` prints (``scripts/coverage_report``). The merged
data and the annotated sources, with ``%`` on every place never reached, are
left in ``build/coverage/``. Only ``rtl/`` is measured, because
``dv/coverage.vlt`` turns coverage off in the testbench and leaves the cover
module on. The instance names are taken out of the data before the merge, so
a block or branch arm counts as covered when it ran in any instance of any
test.

The target fails when lines or branches of the whole RTL are below 90%, when a
test fails that is not on a known-failure list, when a passing test leaves no
data, when a cover point of the test plan is never reached, or when an
exclusion does not span the code it names. The tests on the known-failure
lists add no data, also where they pass in one simulator.

Exclusions are ``coverage_off`` line ranges in ``dv/coverage.vlt``, each with
its reason. They are the constant functions of the RAM wrapper and the CRC,
which run only at elaboration, and the ``ifndef SYNTHESIS`` blocks that keep
counters and delayed copies for assertions. Each range must open on its
``function automatic`` or ``ifndef SYNTHESIS`` line and close on its
``endfunction`` or ``endif``, so an edit that moves one makes the target fail
until the range is updated.

The last run, inside ``.ci/run`` on the RTL as it stands, counted 98.8% of
the lines (1,592 of 1,611 coverage points) and 99.0% of the branches (2,445 of
2,470), and reached all 22 cover points of the test plan. The tests that
failed in Verilator, all of them on the known-failure list, added no data.

Proofs
------

``make formal`` runs the SymbiYosys proofs of ``formal/``, whose harnesses and
properties are described in ``formal/README.rst``. A bounded task of depth N
checks every cycle from reset up to cycle N-1, and a cover task must reach its
cover statement within its depth. A time-out is a failure.

.. list-table::
   :header-rows: 1

   * - Proof and task
     - Depth
     - Result of the last ``make formal``
   * - ``credit`` bmc
     - 26
     - pass (272 s)
   * - ``credit`` cover
     - 34
     - pass (254 s)
   * - ``credit`` headroom fault, on a copy of the RTL
     - 26
     - the proof fails, as it must (82 s)
   * - ``cpl_tracker`` bmc
     - 13
     - pass (142 s)
   * - ``cpl_tracker`` cover
     - 13
     - pass (335 s)
   * - ``cpl_busy`` prove
     - unbounded
     - pass (38 s)
   * - ``cpl_busy`` cover
     - 40
     - pass (19 s)
   * - ``func_reset`` prove
     - unbounded
     - pass (5 s)
   * - ``func_reset`` cover
     - 56
     - pass (71 s)
   * - ``atc_inval`` bmc
     - 30
     - pass (185 s)
   * - ``atc_inval`` cover
     - 24
     - pass (93 s)
   * - ``atc_inval`` bmc_link
     - 14
     - pass (102 s)
   * - ``atc_inval`` cover_link
     - 24
     - pass (156 s)
   * - ``atc`` bmc
     - 32
     - pass (88 s)
   * - ``atc`` cover
     - 32
     - pass (449 s)
   * - ``atc`` bmc_link
     - 32
     - pass (96 s)
   * - ``link`` bmc
     - 22
     - pass (205 s)
   * - ``link`` bmc_wrap
     - 22
     - pass (197 s)
   * - ``link`` cover_wrap
     - 30
     - pass (47 s)

The run above was the formal target of one ``.ci/run``, under the job server
of the whole check on eight cores. Depths, sizes and abstractions are given in
``formal/README.rst``.

Assumptions
-----------

Where the interface specification is silent the testbench assumes the
following. A disagreement is settled against the specification.

* The AXI manager port carries the full TLP address (rounded down to 128
  bytes), with no BAR offset subtracted.
* Credit counters restart from zero in each link session, and the first
  advertisement of a session is a fresh cumulative limit.
* A NOP flit has ``first_start`` 63 and filler in DW 0.
* A core reset of either side takes the PHY link down on both sides until
  both cores are out of reset, as a PHY reset with its controller would.
* One uncorrectable or miscorrected flit is replaced by a selective replay of
  that flit alone.
* For a read whose completion fails, every beat of the failed 256-byte
  request must be SLVERR, and the other beats may be OKAY with correct data
  or SLVERR.
* A request of a function whose reset, VF count or VF enable change is in
  progress may succeed or fail until the change is applied, because the test
  cannot see the flit boundary at which it is applied.
* The tracker sweep answers requests open at a link down within 515 cycles
  (the figure in the known issues), so 1,024 cycles after the link went down
  every such request must have its response.

Not covered yet
---------------

The TC to VC map keeps its reset value in every test, so traffic classes other
than the default VC mapping are not exercised. The message-port request offered
in the first cycle after a core reset is only required to complete, although
the specification answers such a request at once with UR. Counterexamples 3 and
5 of the replay protocol depend on when the receiving end stamps a header
relative to its checker decision, which the PHY model cannot steer, so they run
only in the checker's own testbench. The translation tests leave out a link
down with translations or invalidations open and an invalidation beyond the
queue of 32 (the unit test ``atc_inval_burst`` has it).

The error status registers are checked in ``top_dma_errors``,
``top_error_irq``, ``top_containment``, ``top_reset_dev_apb``,
``top_reset_host_apb`` and the late completion tests.
