Architecture
============

Everything runs on one 480 MHz core clock except the APB half of the register
bridge. A flit is 2,048 bits wide inside the block, and the PHY offers a slot
25 times in every 48 cycles, so the link carries about 123 bytes of TLP space a
cycle in each direction. Each unit below sits in its own file under ``rtl/``
(with its helpers) and is wired in ``fdl_top``. Shared types are in
``fdl_pkg``, and a unit with types of its own has a small package beside it.

Transmit path
-------------

``fdl_dma_bridge`` takes AW, AR and one W beat a cycle. Writes are cut into
memory writes at 512-byte boundaries, and their lines go into the transmit
payload store, header last. Reads are cut at 256-byte boundaries and each
piece takes a tag and a generation from ``fdl_cpl_tracker``, in AXI
acceptance order.

DMA write parking
~~~~~~~~~~~~~~~~~

The W channel has no ID, so a write that waits for its translation must not
sit in front of W. We therefore take every beat as it arrives and park it in a
RAM of 512 lines (``fdl_dma_park``, an ``fdl_ram_1r1w`` of 512 words of 1,152
bits, data and strobes). Each accepted AW takes an entry of the write table
(``fdl_dma_write_table``), which holds up to 128 writes from AW until their B
response. Entries and lines are both freed out of order, so a write that
misses holds only its own entry and lines, and everything taken after it comes
and goes around it.

The parking RAM is managed in 128 blocks of four lines
(``fdl_dma_park_lines``). At AW a write only reserves its blocks, one per four
beats rounded up whatever its alignment, so a one-beat write reserves a whole
block and a 32-beat write eight. The blocks themselves are taken from a free
list as the beats arrive, and each block names the next one of its write in a
small link table in flops. The reader walks the same chain and puts each block
back on the free list as soon as it has read the block's last line. A write
that fails at pick reads nothing and walks its chain one block a cycle to free
it. A burst of unsupported shape reserves nothing and its beats are dropped as
they arrive. The free list is a FIFO of block numbers in flops, and after a
reset a counter hands out blocks 0 to 127 before the FIFO is used.

No function may take every resource, because one VF that misses every
translation against a slow host would otherwise hold the port. Each function
may hold at most 64 write entries, 320 parked lines (80 blocks) and 16 of the
32 write lookup ids. We sized the limits from the round trip of a miss and from
what the other functions need. The translation request and its completion are
TLPs of about 106 cycles each across the link and both blocks, the host takes
up to 120 cycles and the fill and retry about 10, so a miss takes about 343
cycles, or about 397 with a saturated link. A write that hits or does not
translate holds its entry for about 30 cycles from AW to B and its lines for
about 20 cycles from AW until they are read, so at one line a cycle the other
functions need about 40 entries and well under 128 lines, with the 32 lines
that AWREADY keeps in reserve. A hit holds a lookup id for about 8 cycles, so
one lookup a cycle needs about 10 ids. The limits leave the others 64 entries,
192 lines and 16 ids, which covers that with margin. The missing VF keeps up to
64 writes or 320 lines in flight over its round trip.

Note that AXI has one AW channel. An AW of a function at its limit waits in the
input register and holds AWREADY low for every function until one of that
function's writes frees what it needs. The limits therefore protect the others
only while the missing function is offered no more writes than its limits
hold. A function that misses every translation is served at most 32 misses per
round trip by the cache's slots, about one every 18 cycles with a 570-cycle
round trip, so a manager that offers it more will bring it to its limit
sooner or later.

Lookups no longer go in AW order (``fdl_dma_write_lookups``). A write that
needs one sets a waiting bit, and a round-robin arbiter over the waiting bits of functions below their id
limit picks one a cycle while an id is free. A lookup that joins a miss already
outstanding in the cache (same function and page) still holds its id until the
shared answer is back, but only one of its own function's 16, so a write of
another function that would hit always finds an id.

A write is ready to leave when all its W beats are parked, its translation is
back (or it needs none) and, without relaxed ordering, when every earlier
write of its function and VC has left. The beats come first on every path, also
for a write that will fail. Each entry keeps a pointer to the latest earlier
entry of its function and VC, and an entry is "settled" once it has left and
its pointed-to entry is settled. A strict write waits for its pointer to
settle. A relaxed write goes at once but settles only behind its pointer, so a
strict write behind it still waits for everything earlier. A strict write that
has left counts as settled at once, because it could only leave after
everything before it. These are the writes blocked at pick, which read no
lines and send one empty beat down the stages to be answered SLVERR:

* its function is in reset, contained or without bus mastering,
* the link is down, or went down at any time while the write waited,
* its translation failed,
* a reset of its function met it before it was picked,
* it is a burst of unsupported shape, which owns no lines and reads none.

B responses keep AW order per ID in the same way. Each entry points to the
latest earlier entry with its AWID, and its B response may go once the write
is done in the stages and that entry has sent its own. An entry is freed once
it has sent its B response and has settled. A relaxed write that left ahead of
a miss therefore keeps its entry, but not its lines, until the writes before
it of its function and VC have left.

Freed entries are taken again in any order, so a pointer can name an entry
that has since been freed and reused. Every wait on an entry ends in the cycle
after it has settled and sent its B response, which is before it can be
freed, and a freed entry is taken again at the earliest one cycle later. At AW a
pointer is used only while its entry is valid and still has the new write's
function and VC (or AWID), so a reused target is never waited on.

Only control bits are in flops: per entry the valid, filled, picked, settled,
done and B-sent bits, the two pointers and their wait bits, the translation's
needed, done and ok bits, the reset and link-down marks, the unsupported-shape
bit, the response, and the ordering keys (function, VC, relaxed bit and AWID),
which the order tables, the limits and the reset marks read every cycle. The
address and length sit in a request RAM and the translated page and epoch in a
translation RAM, both read at pick, and the page to look up in a third RAM read
when the lookup is picked. Each is an ``fdl_ram_1r1w`` of 128 words.

Every step that used to look at all 128 entries in one cycle has a register in
front of it now:

.. list-table::
   :header-rows: 1

   * - Step
     - Pipeline
     - Cost
   * - AW intake
     - input register, order-table read, entry write
     - one cycle more from AW to entry, AW still one a cycle
   * - Lookups
     - registered request vector, arbiter, whose grant takes an id and starts
       the page RAM read, three-deep lookup FIFO, and the function's id count
       a cycle later
     - two cycles more before the cache sees a lookup, and at most one lookup
       of a function in three cycles, because a function granted in one cycle
       is passed over in the next two until its count has caught up
   * - Pick
     - registered ready vector, arbiter, whose grant starts the request and
       translation RAM reads, three-deep pick FIFO, reader
     - two cycles more from ready to the first line read, one pick a cycle
   * - Settle
     - settled bits registered, one step along a chain a cycle
     - as before
   * - B order
     - registered B-ready vector, arbiter, B register
     - one cycle more from done to BVALID, one B a cycle
   * - Freeing
     - registered choice of one entry to free a cycle, registered choice of
       the next free entry
     - an entry is taken again at the earliest three cycles after its B
       response

The arbiter's grant is passed straight to the entry that points to it, so the
next strict write of the same function and VC, or the next B of the same
AWID, can be picked in the following cycle without waiting for the registered
vector. A stream of strict one-line writes of one function and VC therefore
still leaves one write a cycle, and B responses of one AWID still go one a
cycle.

For example, VF 9 misses on a 512-byte write with AWID 4 while the PF streams
64-byte writes with AWID 4 and VF 9 sends a relaxed write. The PF writes leave
a few cycles after their beats arrive, and their lines go back to the free
list as soon as they have been read. Their B responses wait behind the miss,
so they keep their entries. The relaxed write of VF 9 leaves and frees its
lines, but keeps its entry until the miss has left. After 300 cycles the miss
answers, its B response goes and the held B responses follow at one a cycle.
Meanwhile the PF has used about 300 lines, but never more than a few dozen at
a time. Its entries are another matter. After 64 writes behind the miss the PF
is at its entry limit and AWREADY stays low until the miss answers, so
functions that must not wait for each other should use AXI IDs of their own.

A function's writes count as busy from AW until the write is done in the
stages, not until its B response, because that response can wait behind a
write of another function with the same AWID. A write that arrives while its
function is in reset, or that a reset of its function meets before it is
picked, fails when it is picked even if the reset has ended, and it does not
count as busy. It can still wait for a lookup id, but only behind its own
function's lookups, which the cache fails at the reset, or behind a pool that
other functions have emptied, which must not hold the reset up either. At link
down every write that has not been picked is marked to fail, also one that
waits for a lookup id, and it fails when it is picked whatever the link state
is by then. Without the mark, a write parked with a translation from before
the link down could leave in the next link session behind a strict write of
its function and VC that looked up after link up. A write whose translation is
back keeps its epoch while parked. It marks its last TLP with the epoch, or
gives the epoch back on ``xlat_release_o`` when it queues nothing, so an
invalidation of its page waits until the write has left or failed.

Reads wait in a table of 32 (``fdl_dma_read_table``), so with 32 write lookup
ids the 32 translation slots of the cache can be filled from reads and writes
mixed while further misses wait in the cache. A read whose function is in
reset at any time while it waits is marked to fail. It stops counting as busy,
still takes its failed tag in ARID order, and fails when its turn comes, also
after the reset has ended.

Translation epochs
~~~~~~~~~~~~~~~~~~

A translated request counts under its invalidation epoch until its last TLP is
placed in a flit. The bridge therefore marks the last TLP that it queues for
the request with the epoch, and gives the epoch back on ``xlat_release_o`` only
when the request queues nothing. A write whose strobes break ends with the TLP
before the broken beat. When that TLP ends at a 512-byte cut, its mark depends
on the strobes of the next beat, so the bridge holds it until that beat has
been checked.

Queues, packer and framer
~~~~~~~~~~~~~~~~~~~~~~~~~

``fdl_tx_queues`` keeps four queues (strict posted, relaxed posted,
non-posted, completion) for each function and VC as linked lists in banked
one-port RAM. Only the heads, the tails and a count of unpicked entries per
queue are in flops. Its parts are the input registers (``fdl_tx_input``), the
header and payload stores (``fdl_tx_store`` with its allocator
``fdl_tx_bank_alloc``), the scheduler (``fdl_tx_sched``, which holds the lists
in ``fdl_tx_lists`` and the eligibility and arbiters in ``fdl_tx_pick``) and
the chunk streamer (``fdl_tx_stream``). Two round-robin arbiters pick up to one posted or
completion TLP and one non-posted TLP a cycle. A non-posted head is eligible
only when no earlier posted TLP of its function and VC is queued. A pop reads
the head pointer in the cycle after the pick and the link RAM in the cycle
after that. A queue picked in one cycle can be picked again in the next when
its count shows an entry behind the first, and that pick takes its pointer
from the link read of the first. One function and VC streaming one-line TLPs
therefore gets one TLP a cycle.

The credit check is off the pick loop. ``fdl_credit_manager`` registers one
eligible bit per class and VC, and the scheduler registers it again together
with its order checks, so a bit computed in cycle t governs the picks of
cycles t, t+1 and t+2 before any of their debits reach the credit manager. The
bit is therefore set only when the credits left cover three of the largest TLPs
of the class (three headers and 12 data lines for posted TLPs, three headers
and three lines for non-posted ones). The shared pool must cover three picks
of each lane. The second register adds one cycle to the credit loop, which is
described under "Credits" below.

The picked posted or completion TLP streams as chunks (the header, then one
chunk per payload line), two a cycle, and the header of the next TLP may share
a pair with the last line of the one before. A TLP of a header and one line
therefore takes a cycle, so a stream of 64-byte writes carries at most 20 DWs
a cycle against the link's 30.7 DWs of TLP space. The payload reads of the next
pair are worked out a cycle ahead, and their banks are kept free of writes.
A write always takes the free entry that its bank picked a cycle ahead, in a
bank set aside for its writer, so the address of each bank comes from a
register and the write requests only drive the enables. The header stores are
read from a register one cycle after the pop, and that register names its bank
as blocked to the allocator, the same way the streamer names the payload banks
it may read. No read request therefore reaches a bank choice in the cycle it
is made.

Every enqueue port is registered on entry, so no port input reaches a store
in the cycle it arrives. The DMA write and completion ports each have a line
register and a header register, the DMA read port has one register, and the
four single-line ports (UR and configuration completions, messages,
translation requests) share two slots behind their arbiter. A register
takes a new entry in the cycle it empties, so the line ports still take one
line a cycle. The single-line ports are taken only while a slot is free at the
start of the cycle, so their ready signals come from registers and not from
the store choices of the TLP leaving the older slot. The second slot keeps
them at one TLP a cycle. Lines are written from their register, and a header commits its
TLP in the cycle after its last line is written. The first line of the next
TLP may be written in that same cycle, because a writer hands over the lines
of a TLP only after the header of the one before. A header is taken only with
or after its last line, since the DMA bridge counts a write as queued once its
last header is taken. A TLP waiting in a register already counts as queued for
its function, so a function reset also waits for it.

The registers keep the order in which the ports handed the TLPs over. When a
register is loaded, it notes which other registers still hold a TLP of the
same function and VC, and it commits only after those have. For example, a
completion taken the cycle after a posted write of its function and VC waits
until the write's last line is written and its header has committed. TLPs
taken in the same cycle are not ordered, except that a misc slot waits for
the others, which keeps two enqueues into one queue out of a single cycle.
The two misc slots leave in the order they were loaded. The single-line ports
arrive late in the cycle, so each of them is compared with the other registers
beside the port arbiter, and the grant only selects one of the four results.

Every queued TLP keeps its translation epoch tag. The tag rides on the last
chunk of a posted or completion TLP and on the non-posted lane beside the
TLP, and every other chunk carries zero. A TLP that the queues drop (function
reset purge or link down) returns its tag on ``xlat_release_o``, two a cycle
at most. Chunks drained at link down go first, then the TLP dropped by the
chunk engine, then the non-posted lane, and a drop that finds both slots taken
waits a cycle.

``fdl_flit_packer`` places chunks into the 59-DW TLP space at DW granularity
and keeps up to two finished flits ahead. ``fdl_flit_framer`` chooses a
replayed, new or NOP flit for each slot, stamps a fresh header (sequence, ack
or nak, one credit update), runs the CRC over two stages
(``fdl_crc64``) and interleaves the bytes into the three FEC groups.
``fdl_replay_buffer`` keeps every sent payload flit until it is acknowledged
and runs the selective and go-back-N replay of ``replay_protocol.rst``.

Receive path
------------

``fdl_rx_flit_checker`` takes one flit a cycle with no backpressure,
deinterleaves it, checks the FEC flags and the CRC, and decides ack, selective
nak or go-back-N. Good payload flits go into the hold buffer, two one-port
banks by sequence parity, which releases them strictly in order and doubles as
the elastic buffer in front of ``fdl_tlp_unpacker``.

The unpacker never chains TLP lengths from one start to the next inside a
cycle. Every flit is decoded at each of its 59 DW positions (type, length,
destination and the position of the TLP that would follow), and the start
finder (``fdl_tlp_start_find``) follows those pointers from the header's
first-start field, two a stage over three stages and one more beside the
list. Each flit then reaches the planner as a list of up to eight starts in
link order. Because every flit names its own first start, a long or malformed
TLP never delays the start search of the flits after it.

The planner (``fdl_tlp_plan``) works on a window of two flits with two beat
engines. An engine holding an open TLP sends its next 128-byte line as soon as
the window has all of its DWs, and a free engine takes the next start from the
list, so two TLPs can be open at once and two can start in one cycle. For
example, while one engine moves a 512-byte write through three flits a line a
cycle, the other starts the one-DW TLPs packed behind it. A TLP keeps its lane
from first beat to last, a lane never interleaves two TLPs, and when both
request lanes start a TLP in the same cycle the one on lane 0 is earlier on
the link. A header that straddles two flits is decoded from the second flit's
first DWs and waits one cycle for that decode. The extract stage
(``fdl_tlp_extract``) runs one cycle behind on its own copy of the window and
cuts out headers and address-aligned lines. ``fdl_tlp_unpacker`` wires these
parts and keeps the error log and the statistics.
Requests leave through a queue of lane pairs to ``fdl_rx_buffer``,
completions go to their owner by tag range (DMA tags, the translation range
512 to 543 and the message-port range 544 to 575), and malformed TLPs are
dropped with their credits returned. Every completion carries the count of
posted requests of its VC that came before it on the link.

Both request lanes carry payload lines, so request payload can move two lines
a cycle. A completion without data to a DMA tag takes a second completion lane
when the first is busy or taken in the same cycle, so two completions can
start together. The completion tracker takes that lane on an intake of its
own, which keeps a copy of each tag's function, ends the read with SLVERR on
a match and logs on its own error source. When both lanes carry the same tag,
the first lane's completion is the earlier one on the link and wins.

``fdl_rx_buffer`` holds 384 headers and 256 lines in queues per class and VC,
decodes BARs and dispatches memory requests to ``fdl_axi_mgr``, configuration
requests to ``fdl_func_manager``, messages to ``fdl_msg_port`` and UR
completions back to the transmit queues. Its parts are the input lanes and BAR
decode (``fdl_rx_input``), allocation (``fdl_rx_alloc``), the queues
(``fdl_rx_queues``), the header and line stores (``fdl_rx_hdr_store``,
``fdl_rx_line_store``), the reset marks (``fdl_rx_stale``), the two engines
(``fdl_rx_engine``) and the dispatch (``fdl_rx_dispatch``). Each lane goes
into its own two-entry FIFO, and the two FIFOs are pushed and popped together,
so a pair of beats stays a pair. Headers are allocated and linked in link
order, lane 0 first, and each lane keeps its own open TLP and the chain of its
lines.

A request TLP whose first beat is in the buffer when the link goes down never
gets the rest of its beats, because the unpacker flushes them. Once the lane
FIFO holds none of its beats, allocation closes the lane and writes the
TLP's record again with a cut-off mark and the number of lines that arrived.
Nothing is allocated in that cycle, so the rewrite has its header bank to
itself. The engine walks only those lines and routes the TLP to a drop, which
frees them, and the departure returns the full credits that the TLP took as
it entered. For example, a 512-byte write cut after two of its four lines
holds one header and two lines until it reaches its queue head, and then
gives back one header and four data credits. The unpacker has already logged
the cut, so the buffer logs nothing.

The 256 lines sit in four one-port banks of 64. A posted and a non-posted
engine each send one line or one header-only TLP a cycle, and the non-posted
engine wins when both want the same bank. We register each granted read
before it reaches its bank, so in every cycle the banks being read are known
from flops. The lines arriving in that cycle are then allocated in two other
banks that still have free lines, from a rotating start. Two reads and two
writes always fit in four banks, so the buffer takes two arriving lines and
sends two departing lines a cycle. A lane waits a cycle only when every bank
with free lines is being read, which happens when few lines are left. For
example, with reads in banks 0 and 2, the lines of lanes 0 and 1 go to banks
1 and 3. A line is freed in the cycle its registered read reaches the bank.
The extra cycle of read latency is covered by the engines' three-entry output
queues, which count a beat leaving in the same cycle as room. The oldest beat
of each queue sits in a register of its own in front of a two-entry FIFO, so
the dispatch and the consumers behind it (AXI manager, function manager,
message port, transmit queues) see flops and not a FIFO's read multiplexer. A
beat goes straight into an empty head register, in the cycle it would have
entered the FIFO, so this adds no cycle to the credit loop and the headroom
figures below are unchanged.

An invalidation goes to the translation
cache's port as soon as it is allocated and leaves a placeholder in the posted
queue, so posted traffic never waits on it and the posted count stays in link
order. Every TLP counts toward its function's busy bit from the cycle it
enters the buffer.

A function reset must not wait for the queue ahead of its TLPs, which may be
stuck behind a write that the memory does not take. Each record is therefore
numbered per function as it is written, and each function keeps the number of
its first record queued after its latest reset, which follows the next number
while the reset lasts. The dispatch compares the head TLP's number with it: a
TLP queued before or during a reset of its function is dropped, or answered
UR, whenever it reaches the head, and is logged only while the reset lasts.
The numbers are ten bits: a function never holds more TLPs than the 384 header
credits, fewer than half of 1,024 numbers, and the mark lags at most 512
behind. While a function is in reset the buffer shows it busy
only for TLPs between the input and their record write, and for a
configuration request on offer to the function manager. A TLP on offer to its
consumer when it becomes stale stays on offer: the AXI manager keeps a mark of
a reset seen while a write or read waits at its input, and per AW queue entry
until the AW is presented. A dropped write leaves the AW queue without going
out, its beats are taken and discarded in their turn on W, and its retirement
slot finishes then. A write whose AW is presented goes out whole, and the
manager counts no function in reset as busy. For example, in
``top_func_reset_shared`` the VF's write at the head of the AW queue waits
through the whole reset with AWVALID high, the receive buffer drops the 31
writes queued behind it after the reset, once the memory takes the first one,
and the reset takes 206 cycles against its bound of 1,536.

The AXI manager issues a read only
after the posted TLPs of its VC that arrived before it have finished, and it
reports that progress as a per-VC count. It keeps read data by slot and line
in a RAM with separate write and read ports and sends each completion to the
transmit queues one line a cycle, with the header offered beside the first
line. The queues take the header together with its last line, so a two-line
completion takes two cycles and completions keep up with an R channel that
delivers a beat every cycle. Its 32 slots cover the read latency that the
interface specification sets for the memory (24 cycles), because a slot is
held for that latency plus six cycles. A finished read waits in a FIFO of
slot numbers and then in the done register, which keeps its own copy of the
slot's stale, reset and status bits and updates it like the slot does, so the
decision to pop the next slot never reads a slot through the done slot number.
Completions for DMA reads carry the
same count as a ticket, so ``fdl_cpl_tracker`` returns read data only after
the host writes that preceded it on the link.

The tracker's parts are the completion intake of both ports
(``fdl_cpl_intake``), the pick of ready list heads and the ARID list handoff
(``fdl_cpl_pick``), the completion buffer (``fdl_cpl_buffer``), the R reader
(``fdl_cpl_reader``), the ticket queues (``fdl_cpl_ticket_queue``) and the
sweep (``fdl_cpl_sweep``). ``fdl_cpl_tracker`` keeps the allocation and the
per-tag state.

The completion buffer holds two lines a tag in four one-port banks, chosen by
the tag's lowest bit and the line's slot. The R reader must read one line every
cycle, so a read always wins its bank. A completion write that loses waits in a
two-entry held queue and is written as soon as its bank is free, oldest first,
so two writes of one line never swap. When both entries are full the oldest is
written even if that costs a read, so the next completion line always has room.
A read of a line that is still held waits for its write. This cannot happen in
normal operation, because a tag is released no earlier than the cycle of its
last write and read at least three cycles later.

A picked tag's successor normally becomes its list head a cycle later and is
picked a cycle after that, so one ARID of one-beat chunks would get half a beat
a cycle. The pick therefore also takes the successor straight away when it is
ready (a chained pick). A chained pick uses the cycle of the round robin, and
two chained picks never follow each other while another head is waiting, to
keep every ARID moving. Each tag has a tail bit, set when it joins its list and
cleared when a successor joins behind it. The handoff reads this bit instead of
comparing the list tails after the route RAM, which kept the pick within the
clock.

The free-tag search uses the same two priority trees as the pick, one over the
free tags above the last candidate and one over all of them.

The R rate tests (``cpl_tracker_rate`` and ``cpl_tracker_rate_mixed``) count a
cycle as waiting when the oldest chunk of any ARID got the last beat of its
completion at least 8 cycles earlier, and expect an R beat in every such cycle
with RREADY held high.

Credits
-------

The credit counters, the shared pool and the reclaim exchange are specified in
``interface.rst``. Here we follow one data credit around its loop and show how
the reset partition was sized from it.

The transmitter debits a TLP's credits a cycle after the pick. The receiver
returns them when the TLP leaves the receive buffer, which for a memory write
is the cycle its last line is taken by the AXI manager, and the return reaches
the transmitter in the header of a flit going the other way. The table gives
the average time of each step for the posted TLPs of ``top_sustained_write``
(``make test``), taken in the simulator with a monitor of the credit, queue and
link signals that was written for the measurement and is not kept in the
project. Rows marked fixed are register stages counted from the RTL. The PHY
model adds 64 cycles each way. The first column is the block before the
receive buffer, packer and credit changes, the second the block as it stands.

.. list-table::
   :header-rows: 1

   * - Step
     - Before (cycles)
     - Now (cycles)
   * - Eligible bit to pick and debit (two registers and the pick)
     - 3 (fixed)
     - 3 (fixed)
   * - Transmit queues, packer ring and unpacker
     - 28
     - 54
   * - Framer, from the flit taken to the PHY
     - 3.8
     - 3.8
   * - PHY and the checker's CRC stages, up to the hold buffer
     - 69.0
     - 69.0
   * - Hold buffer, to the unpacker
     - 3.0
     - 3.0
   * - Receive buffer and AXI manager write, to the credit return
     - 104.6
     - 10.0
   * - Return to the advertised limit (two registers)
     - 2.0
     - 2.0
   * - Advertised limit to the flit header that carries it
     - 3.2
     - 2.9
   * - Header to the transmitter's credit manager (framer, PHY, checker)
     - 72.8
     - 72.8
   * - New limit to the eligible bit (two registers)
     - 2 (fixed)
     - 2 (fixed)
   * - Loop
     - 291
     - 223

Before the change most of the loop was spent in the receive buffer. Arriving
lines won the line banks, so the posted engine lost its bank on 29% of the
cycles, sent only 0.71 lines a cycle against the link's 0.93, and TLPs queued
for about 100 cycles. Reads now win the banks (see "Receive path"). The rest of
the loop is the PHY model, the queues on both sides of it that keep the link
busy, and the register stages of the pipelines. The header choice takes only a
few cycles, because a flit leaves every 1.92 cycles and only a handful of
counters change at a time.

Each flit header carries one update. The receiver sends the counter whose
advertised limit is furthest ahead of the value it last sent, and every eighth
header sends the next counter in turn, so an update lost with a bad flit is
repeated within 80 headers even while other counters keep changing. The
search over the ten counters takes a register stage of its own.

The loop now takes about 223 cycles, but about 27 of them are TLPs queued
ahead of a full link, which only happens while credits are not short. A class
that runs short of credits sees a loop of about 196 cycles. At the link rate a
stream of 512-byte writes moves 0.93 lines a cycle, so it has about 182 lines
in flight. The eligible bit keeps three of the largest TLPs (12 lines) in
reserve and up to two picks (8 lines) are in flight, so one posted class
streaming alone needs about 202 lines. The reset partition therefore gives
every class a small dedicated share and lets any one class borrow the whole
shared pool. The borrow counters are summed before the shared decision
selects one, which adds no cycle, so these figures hold as they are.

.. list-table:: Reset partition
   :header-rows: 1

   * - Counter
     - Headers
     - Data lines
   * - Posted VC0
     - 48
     - 24
   * - Non-posted VC0
     - 48
     - 8
   * - Posted VC1
     - 48
     - 24
   * - Non-posted VC1
     - 48
     - 8
   * - Shared pool
     - 192
     - 192
   * - Borrow cap of each class
     - 192
     - 192

One posted class alone can then hold 216 lines and 240 headers, and the
others keep their dedicated share, which is enough for them to make progress.
Two posted VCs streaming together split the pool, about 120 lines each, which
covers half the link rate each. Sixty-four-byte writes are one header and one
line each, and the transmit queues stream at most one of them a cycle, which
needs about 190 headers over the loop. The 256-line, 384-header receive
buffer is therefore big enough for the measured loop and was not resized.

Translation
-----------

``fdl_atc`` translates the DMA bridge's lookups, one a cycle from its two ports
(writes and reads) taken in turn. The cache holds 512 entries in 64 sets of 8
ways. The set index is the XOR of the two lowest 6-bit fields of the 4 KB page
number and the function, so a function's pages spread over the sets and two
functions using the same addresses do not collide. An entry holds the
function, the 4 KB page that missed, the page size (4 KB to 1 GB) and, in the
data RAM, the translated page and the read and write permissions. A 2 MB page
is stored in the set of the 4 KB page that missed, and the tag compare ignores
the nine page bits below its size, so another 4 KB page of the same 2 MB page
hits only if it maps to the same set. Otherwise it misses and gets its own
copy. Replacement takes the first empty way, else a round-robin pointer per
set.

A lookup runs through a four-stage pipeline. Stage 1 reads the set's tags,
which sit in flops (``fdl_atc_tags``), stage 2 compares the eight ways, stage
3 reads the hit way from the one-port data RAM (``fdl_ram_1p``, 512 words of
54 bits), and stage 4 checks the permission and returns the result. A fill
uses the same pipeline: it picks its way in stage 1, writes the tag a cycle
later and the data RAM in stage 3, so the RAM never sees a read and a write in
one cycle. The lookup right behind a fill reads the new tag through a bypass,
so every lookup behind the fill sees the new entry. Function state and link
down are registered where they enter the cache, so they take effect a cycle
late. A lookup in stage 4 in the cycle that a function reset, a translation
disable or a link down begins still returns ok. No request leaves with such a
result during a reset or while the link is down, because the bridge checks the
function and the link itself whenever it uses a result.

A miss is matched in stage 3 against the 32 request slots
(``fdl_atc_slots``). A lookup of the same function and 4 KB page joins the
slot that is already waiting for that page, otherwise it takes a free slot,
and if all 32 are busy it waits for one. The waiting lookups sit in
``fdl_atc_waiters``, indexed by port and id. A slot sends one translation
request, tag 512 plus the slot number, with a generation that changes each
time the slot is reused. When the completion arrives the slot is answered, and
the answer goes down the pipeline like a lookup: a good translation is
installed and its waiters are sent back in as retries, which then hit. A
failure or a timeout sends the waiters back as failures, which give ``ok=0``.
The slot is free once its answer has left stage 4.

Invalidations go into a queue of 32 as soon as they arrive
(``fdl_atc_inval``). A walker takes the head and visits one set a cycle,
reading a set in one cycle and clearing the matching ways in the next, while
lookups go on. Every ok result is counted under the current epoch until the
packer or the queues release it. When the walk has cleared its last set the
current epoch is closed and the next one starts. The invalidation completion
leaves once no lookup stamped with the closed epoch is left in the pipeline
and the epoch's count has drained to zero. Epochs close in order, so the
completions leave in arrival order, and with two epoch bits at most three
closed epochs can wait for their releases. A fourth walk waits until the
oldest has drained. The queue depth of 32 counts every invalidation not yet
completed, including the one being walked and those waiting on their epoch.

For example, a DMA write hits a page of function 5 just before an
invalidation of that page arrives, and another hits it 20 cycles later while
the walk is still on earlier sets. Both results carry epoch 1. The walk clears
the entry in its 40th cycle and closes epoch 1 in its 64th. The completion
leaves only after both writes have been released, which happens when the
packer has placed their last bytes in a flit.

A translation whose request was sent before an invalidation of its function
arrived is marked crossed. It is never installed, its waiters retry and send a
new request, and no later miss joins it. A function reset fails the
function's waiting lookups, discards its queued invalidations and starts a
walk that clears its entries. Its slots with a request already on its way are
orphaned and keep their tag until the late completion arrives or the timeout
expires, so that answer can never be taken for another request. A request
that still waits in the register toward the transmit queues when its slot is
orphaned leaves as usual, and its timer starts only then. The function
counts as busy until its lookups have their results, its queued invalidations
are discarded and the walk is done. Link down fails every slot and every
waiting lookup, empties the cache at once and discards the queued
invalidations.

The set and way counts, the number of slots, the lookup ids per port and the
invalidation queue depth are parameters of ``fdl_atc``. The block uses the
package sizes, and the whole-cache proof runs it with two sets of two ways.

Control
-------

``fdl_link_ctrl`` runs the link states, ``fdl_func_manager`` holds the
configuration space and sequences function resets from the busy vectors of
every unit, which it registers before use, and ``fdl_err_unit`` holds the registers, the error logs and the
APB bridge. A reset that a configuration write asks for starts in the cycle
after the write's completion was taken by the transmit queues, because their
ready comes late in the cycle and only goes into a register. A reset therefore
ends one cycle later than it would if it started with the take, which costs
one cycle of the 512 that the reset bound allows beyond the completion
timeout. No credit or eligibility loop gains a cycle from this.

Memories
--------

Every array over 4,096 bits is an ``fdl_ram_1p`` or ``fdl_ram_1r1w``, which map
to the ASAP7 fakeram macros in synthesis and to behavioral models in
simulation.

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Organization
   * - Replay buffer
     - 256 flits
     - one-port, one access per framed flit
   * - Hold buffer
     - 128 flits
     - two one-port banks by sequence parity
   * - Completion buffer
     - 1,024 lines of 128 bytes
     - four one-port banks by line index
   * - Receive buffer
     - 256 lines and 384 headers
     - four line banks and four header banks
   * - Transmit payload store
     - 512 lines
     - eight one-port banks
   * - Translation data
     - 512 entries of 54 bits
     - one-port, the tags beside it in flops
   * - DMA write parking
     - 512 lines of 128 bytes and their strobes
     - one write and one read port, 128 blocks of four lines on a free list
   * - DMA write requests, translations and lookup pages
     - 128 entries each
     - one write and one read port each

Verification
------------

The plan, the reference model and the test list are in
``verification.rst``. The hardest units have their own testbenches under
``dv/unit``, and the block is tested back to back through a PHY model under
``dv/top``.
