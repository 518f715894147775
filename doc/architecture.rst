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
payload store, header last. Reads are cut at 256-byte boundaries when they
are accepted, and each piece takes a tag and a generation from
``fdl_cpl_tracker`` there and then, in AXI acceptance order.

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

Lookups do not go in AW order (``fdl_dma_write_lookups``). A write that
needs one sets a waiting bit, and a round-robin arbiter over the waiting bits of functions below their id
limit picks one a cycle while an id is free. A lookup that joins a miss already
outstanding in the cache (same function and page) still holds its id until the
shared answer is back, but only one of its own function's 16, so a write of
another function that would hit always finds an id.

A write is ready to leave when all its W beats are parked, its translation is
back (or it needs none) and, without relaxed ordering, when every earlier
write of its function and VC has left. The pick of ready writes for the
parking reader sits in ``fdl_dma_write_pick``. The beats come first on every
path, also for a write that will fail. Each entry keeps a pointer to the latest earlier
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
it has sent its B response and has settled. The B order, the freeing and the
choice of the next free entry sit in ``fdl_dma_write_retire``. A relaxed
write that left ahead of a miss therefore keeps its entry, but not its lines,
until the writes before it of its function and VC have left.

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

Every step that would look at all 128 entries in one cycle has a register in
front of it:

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
     - two cycles more before the cache sees a lookup, still one lookup a
       cycle, also of one function, but a function's last id waits a cycle
       after a grant that took a last id
   * - Pick
     - registered ready vector, arbiter, whose grant starts the request and
       translation RAM reads, three-deep pick FIFO, lookup of the write's
       first block at the FIFO's output, reader
     - two cycles more from ready to the first line read, one pick a cycle
   * - Settle
     - settled bits registered, one step along a chain a cycle
     - as before
   * - B order
     - registered B-ready vector, arbiter, B register
     - one cycle more from done to BVALID, one B a cycle
   * - Freeing
     - registered free candidates, arbiter, registered choice of one entry to
       free a cycle, and a registered choice of the lowest free entry through
       a balanced tree, made both with and without the AW in hand taking the
       current one
     - an entry is taken again at the earliest four cycles after its B
       response

The arbiter's grant is passed straight to the entry that points to it, so the
next strict write of the same function and VC, or the next B of the same
AWID, can be picked in the following cycle without waiting for the registered
vector. A stream of strict one-line writes of one function and VC therefore
still leaves one write a cycle, and B responses of one AWID still go one a
cycle. The fields of a granted entry are taken from the arbiter's one-hot
grant, not through its index. The pick, B and free arbiters work out the
granted entry's number from lowest-set trees of their own, beside the one-hot
grant, so the successors' pointer compares and the freed entry's register do
not wait for an encoder.

Every round robin over the 128 entries of the write and read tables searches
in two levels, 16 groups of 8 entries. The first group with a request after
the pointer, or else the first group with any request, is found from the ORs
of the groups, while each group finds its own first request at the same time.
The grant is the AND of the two. A group that has a request after the pointer
searches only those, and a group without one searches all of its requests. No
level looks at more than 16 bits, so the depth does not depend on how
synthesis builds the prefixes. One prefix over all 128 entries came out as a
chain of about 25 AND4 gates and missed the clock. Say the pointer stands after
entry 37 and entries 12, 35, 39 and 90 request. Group 4 (entries 32 to 39)
has entry 39 after the pointer, so it is the chosen group, and it grants 39,
not 35. The pointer then moves past 39, and the next grant is 90.

The free candidates are registered without the grant of their own cycle, so
the free arbiter can grant the entry it freed in the cycle before once more.
That second grant is dropped at the end of the path. It costs no free, because
the pointer has just moved past that entry, so it is granted again only while
it is the one candidate.

The lookup request vector is made while the grant of the same cycle is still
unknown, because matching the granted entry's function against all 128
entries in that cycle did not fit the clock. The vector therefore counts every
grant up to the cycle before, and leaves room for one more. A function with
two or more ids left asks every cycle. A function with one id left asks only
if the grant of this cycle did not take the last id of any function, since
that grant may have been its own. Its count is known by the next cycle, so it
is held back only in a cycle after a grant that took a last id, and it never
holds more than its 16 ids. Say VF 3 and VF 5 hold 15 ids each, and VF 5 is
granted its last id in cycle 10. VF 3 then does not ask for cycle 11, and asks
again for cycle 12.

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

A write has started to leave once its first line has passed the TLP cut into
the output register toward the transmit queues. A link down fails every write
that has not started by then, wherever it is, and a write that has started is
finished. A picked write is out of the table's reach, so each step behind the
pick marks what it holds during the link down. The table counts the picks on
their way to the reader, and that many picks fail as they arrive there, since
the pick FIFO keeps order. The reader marks the first beat of the write it
holds, the parking store counts the beats in its output FIFO and marks the
first beats among that many as they leave, and stages 1 and 2 mark a first
beat that they hold. The TLP cut drops a first beat that reaches it while the
link is down. A marked first beat is dropped like a blocked one, so the rest
of its write is dropped behind it and the write is answered SLVERR. Later
beats are never marked, because a write whose first line has passed the cut
must be finished. Say the link is down for one cycle while a one-beat write
sits in stage 2 and the first of four beats of an earlier write is already in
the output register. The one-beat write fails and sends nothing, and the
earlier write is finished.

The intake register marks an AW as it accepts it. Its reset mark
(``aw_in_reset_q``) is set when the function is in reset in the acceptance
cycle, and its link mark (``aw_link_lost_q``) when the link is down in that
cycle. The link mark is set again in every cycle that the AW waits while the
link is down, so an AW that waits through a link down fails like a write that
already has its entry. When the AW takes its entry, the second stage loads
both marks with the AW and ORs in the function's in-reset bit and the link
state of that cycle. It ORs them in once more in its own cycle as it writes
the entry, and from then on the entry's own marks take over. An AW at either
edge of a reset is therefore caught. Say VF 7's reset ends in cycle 100 and an
AW of VF 7 is accepted in cycle 100 while VF 7 is at its entry limit. It
carries the acceptance mark, gets its entry many cycles later and fails with
SLVERR, and it writes nothing. A reset that starts while an AW already waits
in the register does not mark it (``doc/known_issues.rst``).

The limits count an AW in the cycle that it takes its entry. The retire's
count of entries per function and the parking store's count of blocks per
function both add the take in that cycle, and the registered room flags that
the intake reads in the next cycle are formed from those sums. If VF 7 holds
63 entries and two of its AWs arrive in consecutive cycles, the first takes
the 64th entry and the second waits in the intake register until a write of
VF 7 is freed. The block limit works the same way with the blocks that each
AW reserves.

The grant that is passed to the next strict write, or to the next B of the
same AWID, is the pick itself. A pick grant counts only when the pick FIFO has
room (``pick_read``), and a B grant only when the B register is loaded. A
grant without room leaves the granted entry ready and its successor waiting,
so the successor can never be picked ahead of it, and the ``StrictInOrder``
assertion checks the pick order.

DMA reads
~~~~~~~~~

We split a read when it is accepted, not when it is sent. The AR goes into a
queue of two. The splitter (``fdl_dma_read_split``) takes the head, gives it an
entry of the read table (``fdl_dma_read_table``) and cuts it at 256-byte
boundaries, one piece a cycle. Each piece takes its tag and generation from
``fdl_cpl_tracker`` in the cycle it is cut, so tags follow acceptance order in
every ARID before any translation is known, and the tracker's lists return R in
ARID order whatever order the requests leave in. The cut does not depend on the
translation, because a translated page keeps the address bits below 4 KB. The
tags go into the chunk RAM, four to a word, under the entry's number.

An entry then waits for its translation, if its function translates, and for
room in its function's non-posted share (see "Non-posted shares" under the
transmit stores), and for nothing else. A ready entry is picked by a round
robin over the 128 entries. Its
fields and translation are read from RAM, and the sender
(``fdl_dma_read_send``) walks its pieces one a cycle, each with the tag it took
at acceptance. A miss therefore holds back only its own requests. For example,
function 5 misses on a read with ARID 3, and a read of function 6 with ARID 3
follows and hits. Function 6's request crosses the link a few cycles later and
its completion waits in the tracker. Once function 5's translation is back, its
request is sent, its data arrives and goes out on R, and function 6's beats
follow. A read of function 5 with ARID 4 is not held either.

Lookups go out in their own pick. An entry that needs one takes a free id of
the 32 on the cache's read port, and the id maps back to the entry when the
result comes. An id is held from the lookup until its result, which is about
nine cycles for a hit and a translation round trip for a miss or for a lookup
that joins a miss already outstanding.

Every resource that a waiting read holds has a per-function limit, checked from
counters of their own, so no search over the entries is needed:

.. list-table::
   :header-rows: 1

   * - Resource
     - Size
     - Per function
   * - Read table entries
     - 128
     - 48
   * - Read lookup ids
     - 32
     - 24
   * - Tags of reads not yet sent
     - 512 (the tracker's)
     - 256
   * - Requests picked and not yet read back from the transmit queues'
       non-posted store
     - 192
     - 64

The limits were sized from the translation round trip. It is about 343 cycles
with a host that answers within 120 cycles, and about 620 with a host that
takes 400 (``top_ats_slow_vf``). A function that misses every translation holds
one entry and one id for each of its reads over that time, so 48 entries cover
a read every 13 cycles even against the slow host. A read that hits holds its
entry for about 15 cycles (a cycle for each piece at the split, about nine for
the lookup, three for the pick and the RAM reads, and a cycle for each piece at
the sender), so 16 entries would carry the one AR a cycle that the port takes.

The table has 128 entries and not 64, because its entries also hold the reads
that wait for a lookup id while several functions miss at once, and those can
stop AR for everyone. In ``top_efficiency_ats`` a 64-entry table was full in
about 4,700 of 12,000 cycles, and with 128 entries in 76 (counted by a monitor
that is not kept in the project). One function at its limit leaves the others
80 entries.

The others also keep 8 lookup ids, and at about nine cycles a hit, 8 ids carry
close to a lookup a cycle, more than the read port gets from the cache while
writes look up too. A lookup that joins an outstanding miss only ever holds an
id of its own function's 24. The 256 tags left to the
others cover a tag loop of about 530 cycles at the 0.48 completions of 256
bytes a cycle that the link carries. A function over one of its limits waits
at the head of the queue, and ARREADY falls when the queue is full. Note that
AXI then holds every later AR too, so the limits keep the table for the other
functions only while the manager does not offer reads of a function at its
limit.

The completion timeout starts when the request is sent, not when the tag is
taken. The sender gives the tracker a sent strobe with the tag and function,
and the tracker stamps the tag then, with the function's timeout code of that
cycle. A tag that will never be sent is ended by a cancel strobe. The tracker
answers it with SLVERR in its place in the ARID list, and frees it as soon as
its R beats are out, because no completion can come for it. An unsent tag never
times out. These are the fates of a read that fails:

.. list-table::
   :header-rows: 1

   * - Case
     - Fate
   * - Function in reset, contained or without bus mastering, link not up, or
       a burst of unsupported shape, at acceptance
     - One failed tag for the whole burst, no entry. An unsupported burst is
       logged
   * - Translation failed
     - Every piece is cancelled. The cache logs the fault, the bridge does not
   * - Function reset, containment, bus master clear or link down while the
       read waits
     - The entry is marked to fail and stops counting as busy. It is picked
       without waiting for its translation and every piece is cancelled
   * - The same while its pieces are being sent
     - The remaining pieces are cancelled. The sent ones keep their tags and
       the tracker answers them

The splitter marks a read that waits in its queue of two whenever its function
is blocked (a reset, containment, a bus master clear or a link down). The read
fails at the head with one failed tag, also when the block has ended by its
turn, and it does not count as busy while it waits for that tag. This matters
for a read whose head waits for a tag while R backpressure holds the tags. For
example, a read of function 2 accepted just before a link down may reach the
head only after the link is up again, and it must still fail. An entry that is
marked while it is still being split stops counting as busy too, and the
splitter then leaves its head out of its own busy bits.

The start of a block is caught whichever cycle it falls in. An AR handshake
sees the function state of its own cycle. A read still queued a cycle later is
marked from the state of the cycle before. A read that reaches the splitter
head in between is failed at its first piece from the same delayed state, and
one that took its first piece a cycle earlier has its entry marked by the
table. The table hands the mark to the sender with the read, and the sender
checks the function state again at every piece, so a read caught by any of
these fails whatever the state at its turn.

A marked entry is picked for sending only after its last piece is cut, because
the send pick takes entries in the wait state alone (the table's
``SendPickAfterSplit`` assertion). A read whose splitter stalls for a tag in
mid-read therefore stays in the split state, and the sender never reads chunk
words that are not written yet or cancels the tags of another read. A marked
read at the splitter head takes its one failed tag without the per-function
limit checks, which only admit new entries, so the read behind it does not
wait for the function's tags to come back (``FailSkipsLimits``).

A lookup that was picked before its entry was marked still goes to the cache.
If it arrives after the cache has failed the function's waiting lookups, it
finds the function either still in reset, and is failed, or with its
translation enable cleared at the end of the reset, and is answered disabled.
It never opens a slot (the cache's ``SlotOnlyForLiveFunction`` assertion), and
the marked entry only waits for the answer to free its id.

A marked entry whose lookup is still out keeps its entry and id, without
counting as busy, until the result has come back, so an id is never reused
early. A translated read that ends without sending its last piece gives its
epoch back on ``xlat_release_o`` before its entry is freed. The cancels take
one cycle a piece through the sender and need no room in its output queue, so
the transmit queues never hold them up, and the tracker's own answers at link
down do not wait for them. While the link is not up, and for one cycle after,
the sender counts the reads in its queue of four together with the one that
is loading, and that many reads fail as they reach its head. Its queue keeps
its order, so the reads a link down met are always the oldest, and a read that
waited across any number of link downs fails even when the link is up again by
its turn. A one-bit session stamp is not enough, because two link downs while
a read waits bring the bit back to the value it was stamped with.

A piece that the sender has judged sent waits in its output queue of four until
the transmit queues take it, and it keeps its function busy there. The read's
entry is freed as soon as its last piece is judged, so without this a reset
could end while the request still waits behind other functions' requests (for
example under non-posted credit starvation), and the request would leave after
the reset with a translation from before it. Once the transmit queues take it,
their own input register keeps the function busy and their purge drops it.

Each entry keeps only control bits in flops: its state, function, the fail
mark, whether a lookup is wanted, out or back, the result's ok bit and its
epoch. The read's page, its first and last byte within 4 KB and its traffic
class are in the request RAM (128 words), a copy of the page for the lookup
pick in a RAM of its own, the translated page in the translation RAM (128
words) and the tags with their generations in the chunk RAM (512 words of
four). All four are ``fdl_ram_1r1w``.

The splitter checks the limits from its head register and the counters, and
the tracker offers its tag from a register, so a piece is cut every cycle. The
lookup pick and the send pick are round robins over ready bits held in flops,
searched in two levels like those of the write table.
The send pick's ready bits are registered from the entries' state, less the
entry just picked, which costs a read one cycle.
Each entry keeps a copy of its function's id limit bit, and the lookup pick
reads no per-function state. The pick gives only an entry number. The entry's
function and lookup page are read in the next cycle, and the function's lookup
count takes the pick then. The copies are written in that same cycle from the
count with the pick in flight already added, so a pick sees every earlier pick
but the one in the cycle before it. The bit is set at one id short of the
limit, so a function reaches its 24 ids only when its last two picks come back
to back, and never a 25th (the ``LookupsWithinLimit`` assertion). None of this
costs a cycle, and a lookup can still be picked every cycle. The send pick reads the entry's control
bits a cycle after the pick, beside its RAM words. The sender reads a chunk
word a cycle and, in the next stage, builds the request and decides from the
function state whether the piece is sent or cancelled.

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
the chunk streamer (``fdl_tx_stream``). Two round-robin arbiters pick up to
one posted or completion TLP and one non-posted TLP a cycle. A pop reads the
head pointer in the cycle after the pick and the link RAM in the cycle after
that. A queue picked in one cycle can be picked again in the next when
its count shows an entry behind the first, and that pick takes its pointer
from the link read of the first. One function and VC streaming one-line TLPs
therefore gets one TLP a cycle.

Order between the queues of one function and VC comes from a posted sequence
number. Every posted TLP takes the next number as it is enqueued, and a
non-posted TLP or a completion keeps the number of the next posted TLP as its
ticket. A head is eligible only when these hold:

.. list-table::
   :header-rows: 1

   * - Queue
     - Eligible when
   * - Strict posted
     - The relaxed queue is empty or its head is later
   * - Relaxed posted
     - Always
   * - Non-posted
     - Neither posted head is earlier than its ticket, and no posted TLP of
       its function and VC is between the pick and the packer
   * - Completion
     - Neither posted head is earlier than its ticket

A completion needs no check of the posted TLPs between the pick and the
packer, because it streams in the same lane behind them.

The count of posted TLPs between the pick and the packer does not tell the
ones taken before a non-posted TLP from those taken after it. A function that
keeps streaming writes on one VC would keep that count above zero, and its
reads would never leave. So when a non-posted head has waited for 33 to 48
cycles with no earlier posted TLP queued, and posted TLPs are still in flight,
we hold back the posted picks of its function and VC while its non-posted
credit bit is set. The wait is counted in ticks of 16 cycles, and the hold
starts at the third tick. A clear credit bit lifts the hold but does not
restart the wait, because the peer may need those posted TLPs before it
returns non-posted credits. A head that has waited three ticks also goes first
in the non-posted arbiter from the cycle after it becomes eligible, so a lone
such head is picked in the first or second cycle in which it is eligible. The
arbiter learns of these heads a cycle late to keep the grant out of the timing
path of that flag. Because the flag lags, the cycle after the last of them is
picked can go by without a non-posted pick. While the hold is on, the other
reads of that VC wait too, which costs them the few cycles in which the posted
lane drains. Otherwise reads of other functions could use up the credits each
time before the held read becomes eligible. For example, function 0 streams
512-byte writes on VC0 and a read R0 is enqueued behind the write W9. Once W9
is picked, R0 waits for the count. About 40 cycles later no further write is
picked, and R0 goes a few cycles after the last write in flight reaches the
packer, even when functions 1 to 3 offer reads on VC0 in every cycle. Posted TLPs may pass a non-posted
one, so the hold breaks no order rule. The delay before the hold lets a read
use the gaps of ordinary traffic, so that the hold costs a posted stream only
the cycles in which the posted lane drains, once per read. The hold never
applies to a purge (``tx_queues_reads_behind_rivals`` and the pick's
``HeldReadWins`` assertion).

Completions have unlimited credits, so they are the case to watch. For
example, a strict write W3 of function 3 on VC0 waits for posted credits, and
a completion C3 of the same function and VC is enqueued after it. C3's ticket
is later than W3's number, so C3 waits until W3 is picked, although its own
credit bit is set. The same holds for a strict write behind a relaxed one
(separate queues, so the order must come from the numbers). TLPs enqueued in
the same cycle share a number and are not ordered.

The compare with a head's number is only valid once the head is known. In the
two cycles of a pop, and for a queue picked again in the next cycle, the new
head comes from the link read, so the eligibility then uses only whether the
posted queues that could block it are empty (and, for non-posted TLPs, whether
any posted TLP is still between the pick and the packer). This is stricter
than the compare, never looser. For example, take reads Ra and Rb of function
3 with a write W3 enqueued between them. When Ra is picked, W3 is either still
queued or between the pick and the packer, so Rb is not picked in the next
cycle and waits for the compare on its own ticket. Only a W3 that has already
reached the packer lets Rb follow Ra at once. The scheduler's
``StrictInOrder``, ``CplAfterPosted`` and ``NpAfterPosted`` assertions check
each pick against the heads of that cycle, and the order check of
``tx_queues_order`` checks every TLP leaving the queues against the enqueue
order.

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
a cycle against the link's 30.7 DWs of TLP space.

The stores choose their banks a cycle ahead. In every cycle the allocator sets
aside one bank for each writer for the next cycle and keeps that choice in a
register, and a write simply takes the free entry that its bank picked a cycle
ahead. The address and data of every bank therefore come from registers, and a
write request only drives the enables and the free bitmap. A bank can be set
aside when none of the reads of the next cycle can use it. The streamer names
those banks from its registers: the banks of the pair it holds, while that
pair may still wait behind a full output stage, and the banks of the pair that
follows, taken from the rest of the current TLP or from the first two lines of
the TLP at the head of its queue. The streamer works these banks out with the
reads of its pair, a cycle ahead, and every TLP notes the banks of its first two
lines as it enters the streamer's queue, so no pointer or line count is decoded
on the way to the choice. That queue keeps its oldest TLP in a register of its
own, apart from the other seven, so the choice starts at flops and not behind
the queue's read multiplexer, whose select would otherwise drive some 180 loads
first. A TLP that enters the empty queue goes straight into that register, and
at its ports the queue behaves as a plain FIFO of eight entries. The header
stores are read from the register that the pop loads, so the pop names the bank
of the next header read.

Each bank hands out one registered candidate entry and keeps a bitmap of its
other free entries. When the candidate is taken, the lowest entry of that
bitmap becomes the next candidate and leaves the bitmap, so the search over the
entries starts at flops. The flag that a bank has a second free entry is formed
from parts registered a cycle before: whether the bitmap held one or two
entries, whether the candidate stayed, and how many of the bank's entries were
freed. The line frees depend on the packer's ready in the same cycle, so they
pass only a few gates before a register, and the reduction over the entries
never waits for them.

The choice a cycle ahead is a little more cautious than a choice in the cycle
itself. A bank that was set aside in this cycle is set aside again only if it
has a second free entry, because its candidate may be taken now. A DMA write or
completion writer never gets the same payload bank in two cycles running, so
consecutive lines of one TLP still land in different banks and a pair can
read them together. While a pair may wait, up to four payload banks are kept
from the writers instead of two. A writer can therefore wait a cycle although
a bank would be free by the time it writes. No cycle is added anywhere, so the
credit loop and the eligibility headroom below stay as they are.

Every enqueue port is registered on entry, so no port input reaches a store
in the cycle it arrives. The DMA write and completion ports each have a line
register and two header registers, the DMA read port has one register, and the
four single-line ports (UR and configuration completions, messages,
translation requests) share two slots behind their arbiter. A register
takes a new entry in the cycle it empties, so the line ports still take one
line a cycle. The single-line ports are taken only while a slot is free at the
start of the cycle, so their ready signals come from registers and not from
the store choices of the TLP leaving the older slot. The second slot keeps
them at one TLP a cycle. Lines are written from their register. Each line
writer has two header registers: one that gathers the pointers of the lines
being written, and a commit register that writes the header store and
enqueues the TLP. A header moves to the commit register in the cycle its last
line is written, or later once the commit register is free, and commits from
there in the next cycle. The next header can be taken in the cycle the one
before moves on, so a stream of one-line DMA writes, each header offered
beside its line, is taken at one TLP a cycle. For example, a write taken in
cycle 0 has its line written in cycle 1, moves to the commit register at the
end of that cycle and commits in cycle 2, while the next write is taken in
cycle 1 and commits in cycle 3. The queues count lines to headers in order,
so a line taken while the header register holds a complete header belongs to
the next header they take, and a writer must hand over the lines of a TLP only
after the header of the one before. A header is taken only with or
after its last line, since the DMA bridge counts a write as queued once its
last header is taken. A TLP waiting in a register already counts as queued for
its function, so a function reset also waits for it.

The registers keep the order in which the ports handed the TLPs over. When a
register is loaded, it notes which other registers still hold a TLP of the
same function and VC, and it commits only after those have. A header that
moves to its commit register takes these bits along, and a bit that waits for
the moving header then waits for the commit register. For example, a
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

A function reset purge is decided at the pick. The streamer drops a TLP picked
with its purge bit whole, before any chunk of it leaves, and streams a TLP
picked without it to its end, also when the reset starts meanwhile. The packer
therefore never holds a TLP that a purge cut short, and only the lines of TLPs
that have not started are freed early. Only a link down cuts a started TLP, and
then the packer drops what it holds as well (the streamer's
``PurgeOnlyUnstarted`` and ``StartedNeedsLinkDown`` assertions).

A link down drops every TLP that the transmit queues hold when it starts, and
every TLP they take while it lasts, however short it is. A link down can last
a single cycle, and a purge of one TLP a cycle per arbiter cannot empty the
queues in that time, so the purge goes on in the new session. For every queue
``fdl_tx_pick`` keeps a stale count of entries that are not picked yet. In
each cycle of the link down, and in the cycle after it, the stale count is
loaded with the number of entries left unpicked at the end of that cycle: the
count from the lists, less the picks of that cycle and the one before, plus
the entries enqueued in it. The count from the lists lags a cycle, so the
extra cycle takes in the last entries to arrive. Afterwards each pick of the
queue takes one off while it is above zero. For example, if the strict queue
of function 2 on VC0 holds one write and the link goes down for one cycle in
which that write is picked, the count is loaded with zero, and the next write
of that queue is sent. The ``StaleWithinCount`` assertion checks that a stale
count never exceeds the unpicked entries, and ``StaleLoadExact`` that it
equals them after a load. The stale entries are always the first ones of their
queue, so a queue with a nonzero stale count has a stale head. A registered
bit per queue tells the arbiters so, and that head is a purge candidate
whatever its order and credits. Purges go ahead of other picks, and new TLPs
queue behind the stale ones. For example, if function 2 has 30 writes in its
strict queue on VC0 when the link drops for one cycle, the first 30 picks of
that queue in the new session are purges, and the write taken after the link
down is the 31st pick.

A TLP that is in an input register when the link goes down reaches its queue a
few cycles later. The input stage enqueues each port's TLPs in the order it
took them, so we count the TLPs that each port holds when the link goes down,
and that many of its next enqueues join the stale count. The port count is
loaded in every cycle of the link down after that cycle's takes and enqueues,
so a TLP taken in the last cycle of the link down is counted. Every enqueue
during the link down is stale as well, and it does not use up the count. The
input registers of one function and VC enqueue in port order, so a stale
enqueue never lands behind a new TLP. A TLP is taken with its header, and
lines written without their header do not count. A completion that has begun,
with lines taken before the link down and its header taken after it, is
therefore sent in the new session, as the specification's link-down table
says. One whose header was taken before the link down ended is dropped, also
while it still waits in its input register.

A pick made in the first cycle of a link down comes from eligible bits of the
cycle before. It is made a purge all the same, and no pick sends a debit while
the link is down. The picks of the first two cycles after a link down still
use eligible and credit bits from the link down or before it. Every entry that
can be picked then is counted as stale, so such a pick is a purge and sends no
debit. A TLP enqueued after the link down queues behind the stale ones and is
first picked once the stale count of its queue is zero. The pop and the two
stages of the header read mark what passes them during the link down as
purged. The streamer counts the descriptors in its two queues when the link
goes down, together with one that the header read moves in during that cycle,
and drops that many at their heads afterwards. A descriptor that moves in
during the next cycle was in the read stage while the link was down and
carries the purge bit. The streamer also drops the TLP it is cutting once that TLP's tag
has a release slot, also when the link is up again by then. A posted TLP or
completion that any of these drop is counted as dropped by link down
(statistics counter 13). A purge of a function reset alone is not counted.

The chunk streamer also drains its output stage for one cycle more than the
link down lasts, so at least two cycles. The packer takes nothing while the
link is down, so the late start loses nothing, and it keeps the port off the
streamer's line frees. The extra cycle catches the pair that the read stage
moves into the output stage meanwhile, which may be the middle of a TLP whose
header has already gone. After a link down of a single cycle
(``phy_link_up_i`` low for one cycle) that pair would otherwise be offered to
the packer, which would place it in the next session as if a TLP started
there.

``fdl_flit_packer`` places chunks into the 59-DW TLP space at DW granularity
and keeps up to two finished flits ahead. A non-posted TLP goes in at the first
TLP boundary of the posted chunks placed in the same cycle, but never ahead of
posted chunks that were already waiting in their lane register when it
arrived. The queues count a posted TLP as sent once the packer takes its
header, and may release a non-posted TLP of the same function and VC from then
on. For example, when two complete flits wait and a posted write waits in the
lane register behind them, a memory read of its function that arrives next is
placed after the write, not before it. A cycle whose posted chunks hold no
TLP boundary places no non-posted TLP at all. For example, when the chunks of a
cycle are lines 2 and 3 of a four-line write, the read waits for the cycle that
brings line 4, and goes in right after it (the packer's ``a_np_at_boundary``
assertion).

Two rules can move a TLP start to the next flit, and the rest of the current
flit is then filler. A ninth start in one flit moves, and so does a TLP that
would end beyond the second flit after the one it starts in. A TLP of L DWs
that starts at DW o of a flit ends within three flits when o + L <= 177. Only
TLPs of 120 DWs or more can break this, so in practice it is a write or
completion with 464 bytes or more of payload that starts late in a flit. For
example, back-to-back 512-byte writes (132 DWs each) start at DWs 0, 14, 28
and 42 of successive flits, and the fifth, which would start at DW 56, moves
to DW 0 of the next flit behind three DWs of filler. That costs 3 DWs in 531,
so a stream of such writes still fills 99.4% of the TLP space. When other
TLPs shift the start offsets at random, a 132-DW TLP moves in about one case
in five (start offsets 46 to 58) and leaves 7 DWs of filler on average, which
costs a stream of 512-byte writes about 1.2% of the TLP space.

A non-posted TLP in its lane register that may go ahead of the moved TLP is
placed in front of it in the same cycle, as it would be anyway, so the filler
only covers space that nothing in the lane registers may take. Note that the
non-posted TLP can also be what pushes the long TLP past the limit, and up to
13 DWs of filler then follow where none would have been needed. The packer
checks the rule with ``a_tlp_in_three_flits``, which follows every TLP from
the flit it starts in to the flit its last DW lands in, and the packer
testbench checks where every TLP ends (``flit_packer_dma512`` runs
back-to-back 512-byte writes). The receiver needs no change, because a flit
that holds only the end of a TLP and filler looks like a partly filled flit
that was closed early.

At link down the packer empties its lane registers and its ring, finished and
partly filled flits alike, and the next session starts outside any TLP. The
tags of TLPs still in the lane registers are given back then. A TLP in the ring
gave its tag back when its last piece was placed, so the flits that are thrown
away hold no tag that is still counted (``flit_packer`` checks every release).

``fdl_flit_framer`` chooses a
replayed, new or NOP flit for each slot, stamps a fresh header (sequence, ack
or nak, one credit update), runs the CRC over two stages
(``fdl_crc64``) and interleaves the bytes into the three FEC groups.
``fdl_replay_buffer`` keeps every sent payload flit until it is acknowledged
and runs the selective and go-back-N replay of ``replay_protocol.rst``.

Room in the transmit stores
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The header store (512 entries) and the payload store (512 lines) are shared by
every function, VC and class, and entries are taken and given back out of
order. What matters is which TLPs can stay in them for ever. A posted TLP
waits for posted credits of its VC, and a peer whose memory stalls may hold
those as long as it likes. A completion or a non-posted TLP waits only behind
posted TLPs of its own function and VC. Everything else leaves in bounded time,
because the packer always drains the streamer and completions need no credit.
We therefore bound the room that posted TLPs of each VC can hold, and leave the
rest to completions, so a completion that can leave always finds an entry
once the ones ahead of it have gone.

Posted TLPs are counted per VC in lines, and a posted TLP without data counts
as one line. Every DMA write TLP has at least one line and every misc posted
TLP has one header and at most one line, so the count bounds headers as well as
lines. A TLP is counted from the moment it is committed (DMA writes) or loaded
into a misc slot (messages, and memory writes offered on ``msg_tx``) until its
header is read back at the pop. The lines of a popped TLP stay in the store
until the streamer sends them, but they no longer wait for credits.

A misc port may send a memory write, so the type of a TLP does not tell which
count holds it. Every header store entry therefore carries a ``dma_room`` bit,
set only by the DMA write port, and the header read gives the room back to
``dma_lines`` or to ``misc_posted`` as that bit says. The bit costs no memory,
because the entry's 169 bits (with the ``cpl_share`` bit below) still fit in
the 192 columns of the three macros that make up each header bank. For
example, a 4-DW memory write of VC 0 from ``msg_tx`` counts one TLP in
``misc_posted`` of VC 0 and takes nothing from ``dma_lines``, and when it is
popped it gives that TLP back.

A message reaches ``misc_posted`` in the cycle after its slot load. The load is
first kept in ``misc_loaded``, one bit per VC, because the misc arbiter and the
counter's adder do not both fit in what is left of the cycle after the misc
ports' input delay. The misc check therefore adds that bit to the count. For
example, with ``misc_posted`` of VC 0 at 7 and a message of VC 0 loaded in
cycle n, a second message of VC 0 is refused in cycle n + 1, when the count
still reads 7.

.. list-table::
   :header-rows: 1

   * - Writer
     - Counted in
     - Check and place
     - Most a VC can hold
   * - DMA writes
     - ``dma_lines``, per VC
     - The DMA bridge's write pick takes a write of VC v only while its own
       lines of v picked but not yet started, plus ``dma_lines`` of v, are
       below 132, and the same sum over both VCs is below 236
     - 248 lines, and 352 for both VCs (a backstop at the commit register
       holds a DMA header that would pass either)
   * - Misc posted (messages and ``msg_tx`` memory writes)
     - ``misc_posted``, per VC
     - The misc arbiter masks a port that offers a posted TLP of VC v while
       ``misc_posted`` plus ``misc_loaded`` of v has reached 8
     - 8 TLPs
   * - Completions of requests that the receive buffer dispatched (AXI
       manager, function manager and UR)
     - Completion shares of the receive buffer, per function
     - The receive buffer dispatches a request only while its function's
       share and the total have room for its completion (see "Completion
       shares" below)
     - 136 units (headers and lines), 96 of one function, and the last 8
       only for function resets
   * - Completions from ``msg_tx``
     - ``misc_cpl``
     - The misc arbiter masks the message port while it offers a completion
       and ``misc_cpl`` plus its load of the cycle before has reached 8
     - 8 TLPs
   * - DMA reads
     - Shares of the DMA read table, per function
     - The read table's send pick takes a read only while its function's
       share and the total have room for it (see "Non-posted shares" below)
     - 192 headers of the non-posted store, 64 of one function
   * - Misc non-posted TLPs (translation and ``msg_tx`` requests)
     - ``misc_np``, per port
     - The misc arbiter masks the translation cache's port or the message
       port while it offers a non-posted TLP and that port's ``misc_np`` plus
       its load of the cycle before has reached 32
     - 64 headers of the non-posted store

The backstops come from the pick's delays. The pick's open bits and its ready
vector are registered. A write counts as 32 lines of both VCs in the cycle of
its grant, as 32 lines of its own VC in the next cycle, and by its length from
then on, so a grant misses only the grant of the cycle before. That is two
writes of up to 32 lines on top of the 131 (or 235) that the check lets
through. Another 52 lines can be missed by both counts: the rest of the write
being read, the parking reader's output FIFO, the stages, the DMA writer's
input, gathering and commit registers, and the last TLP committed, because the
pick registers ``dma_lines`` on entry. One VC therefore holds at most 247 lines
and both at most 351, so the backstops never hold a write in the full block.
They keep the bound when the DMA write port is driven without the pick, as in
the unit testbench. A DMA header that a backstop holds keeps the DMA write port
waiting, which is why the pick has to stop first.

A write that will fail at pick (its function's reset or a link down met it, or
its burst is of unsupported shape) is picked whether its VC is open or not,
because it sends no line to the queues. If we held it, a peer that keeps VC 0's
posted credits would also keep the failed writes of a VF in reset, with their
entries and their SLVERR responses, and the reset would miss its bound. The
pick still counts such a write by its length until the reader takes it, which
only makes the count more cautious.

Such a write is granted without moving the round-robin pointer while every
request is a write that will fail. With VC 0 closed, the failed writes of a VF
in reset are the only requests, and a pointer moved to just past each of them
would skip the gated writes in the entries between, which the next grants
after the VC opens would then pass over. For example, with the pointer at entry
10, gated writes in entries 12 to 40 and a failed write in entry 41, the next
grants would go to entries 42 and up, and the functions with writes in 12 to 40
would lose a turn for every failed write. Every 16th such grant in a row moves
the pointer anyway, so failed writes that keep taking the entries ahead of an
older write cannot hold that one back for ever. A failed write granted beside
other requests moves the pointer as any grant does, since no request lies
between the pointer and the grant.

Posted TLPs hold at most 352 + 16 = 368 header entries and 351 + 16 = 367
payload lines. The other 144 headers and 145 lines are kept for completions,
which the completion shares and ``misc_cpl`` bound to 136 + 8 = 144 units, so
a completion that reaches the completion port or a misc slot always finds an
entry and its lines. Without the pick, as in the unit testbench, the backstops
let posted TLPs reach 352 + 16 = 368 lines, which still leaves the 144 that
completions need, and the transmit queues assert this bound on their counts.
When VC 0 is held, its lines seen by the pick stay below
132 + 64, so VC 1 can still pick while its own are below 236 - 196 = 40,
which always lets one more write of up to 32 lines through. The per-VC limit
of 132 lines seen by the pick still covers the posted credit loop of one VC
(about 198 lines in flight against the peer's credits, most of them already
popped from the stores).

The limits are high because fairness between functions comes from the queues'
round robin over function and VC, which works only while every busy function
has TLPs queued. For example, 63 functions writing 256 bytes each need about
250 lines queued to keep two writes of each in the queues. The pick's round
robin is over write table entries, so a function with more entries ready would
get more of the link if the pick made that choice instead.

Why no writer waits for ever
''''''''''''''''''''''''''''

The writers that share a port in order are the DMA write port (every
function's writes on both VCs), the completion port (every function's
completions), the DMA read port and the two misc slots behind the misc arbiter.
Each in-order point must only ever hold a TLP that will be taken:

* A DMA write reaches the DMA write port only after the pick counted it, so its
  commit never meets the backstops. It may wait for a free entry, but posted
  TLPs hold at most 368 headers and 367 lines, and the rest drains.
* A completion at the completion port or in a misc slot was counted in a
  completion share, or in ``misc_cpl``, before it was made, and the counted
  completions never need more than the 144 headers and 145 lines that posted
  TLPs leave, so it never waits for room.
* A DMA read at the DMA read port was counted in its function's non-posted
  share before the read table picked it, and a misc slot takes a non-posted
  TLP only while its port's ``misc_np`` is below 32, so the non-posted store
  always has a header for either.
* A posted misc TLP is taken into a slot only while its VC's count, with the
  load of the cycle before added, is below 8. Both terms are registers that
  every load updates, so a slot never holds a message that its VC has no room
  for. No room is set aside at the load, so a slot keeps nothing that can go
  stale.
* The input registers wait for earlier registers of their function and VC only
  (see above). The earliest register of each function and VC waits for room
  alone, so the order never closes a loop.

A DMA write of VC 0 that the pick skips waits in the write table, where other
functions and VC 1 go past it, so a VC whose credits are held stops only its own
posted writes. Once a VC has reached its limit, the pick's round robin shares
the room that frees up between functions. A function reset purges its posted
TLPs at the pick without credits, which gives their lines back to the count.

The counts are per VC and not per function. Posted TLPs only ever wait for the
credits of their VC, which every function shares, so a function never holds
posted room that another function's TLPs of the same VC could have used to
leave. A per-function reserve and cap in the stores runs into four problems
that the per-VC counts avoid:

* TLPs of one function charged in another order than the input registers
  release them can wait on each other for good. Here a TLP is counted only at
  the commit or the slot load, which are already in that order.
* A misc slot that sets room aside at the load keeps it after the room has
  changed. Here the check is made before the slot and nothing is set aside.
* The store's writer order can starve one function's DMA writes. Here the
  store's writers are unchanged.
* A DMA write at its function's cap holds the DMA write port and so every other
  function's writes, which cuts their throughput below the 90% of the function
  reset target. Here the DMA write port never holds a write that has no room.

Completion shares
'''''''''''''''''

A completion waits in the stores behind the posted TLPs of its function and
VC. If the peer holds VC 0 posted credits and VF 1's writes wait, every
completion of VF 1 on VC 0 waits too, and their number is set by the host's
outstanding reads to VF 1, not by the queues. We therefore bound per function
what its completions can hold, at the one place that decides how many there
will be: the receive buffer's dispatch of non-posted requests.

A completion share is counted in units. A unit is one header with one line,
and a completion takes as many units as the lines its data spans, at least
one. The count is ``cpl_units`` of ``fdl_pkg``, taken from the lower address
and byte count of the completion header, so a memory read of 256 bytes at a
line boundary takes 2, one of 64 bytes at byte 96 takes 2 as well, and a
configuration or UR completion takes 1. A memory read never takes more than
2, because one that crosses a 256-byte boundary is malformed and the unpacker
drops it. The units of a memory read are those of its completion
header, with data or UR alike, so they are worked out once, from the request
with the same function, as its record is written (``share_units`` of
``fdl_rx_pkg``, kept in the record). The non-posted engine takes a request's
units from its function's share when it sends the request on to the dispatch,
which hands it to the AXI manager or the function manager or answers it UR.
The units come back when the transmit queues read the completion's header back
at its pop, or drop it at a link down. The header store entry of a counted
completion carries a ``cpl_share`` bit for that, set by the completion port
and by the function manager's and the receive buffer's misc ports, like
``dma_room``. A request that ends without a completion gives its units back
where it ends: the dispatch gives back a request that it drops after a link
down, and the AXI manager a read that a link down meets there
(``rd_units_back``). The function manager answers every request it takes, so
it gives nothing back itself.

A request whose own units would take its function past its share (96 units)
or all functions past the total (128 units) is not dispatched. A request
whose function has posted TLPs of the request's VC listed in the transmit
queues is not dispatched either while it would take the total past 112. The
last 16 units (``CPL_RESERVE`` of ``fdl_rx_buffer``) thus serve only requests
whose completions cannot wait behind posted TLPs of their own (see "Last units
of the total" below). There is one exception. A configuration write that sets
the function-reset bit of ``DEVCTL`` is marked when it enters the buffer
(``flr`` in its record) and is checked against a total of 136 alone, so the
last 8 units serve only such writes. Without it a function whose completions
fill its share behind posted TLPs that the peer holds could not be reset,
because the reset is what purges those posted TLPs and lets the completions
go. A function reset leaves its function's completions free to go within the
reset, so at most a few such writes wait in the stores at once. A request that
does not fit is held (see "Held requests" under the receive path), and
requests of other functions go past it. For example, with VC 0 posted credits
held, the host reads 256 bytes of VF 1's BAR on VC 0, 256 reads at a time.
After 48 reads VF 1 holds 96 units, the following reads of VF 1 wait in the
receive buffer, and a read of the PF or a configuration write to VF 3 arriving
behind them on either VC is dispatched at once. Once VF 1's writes leave, its
completions leave after them and its held reads follow.

Allocation sets the ``flr`` mark as it builds the record, from the header and
the first line, with the function manager's decode: a CfgWr of register 0x010
whose byte enable 1 is set and whose payload DW 0 has bit 15 set. The line goes
into the line store at that point, so this is the last place where the data is
at hand without a read. The mark costs no memory, because the record's 172
bits still fit in the 192 columns of the three macros that make up each header
bank. An ``flr`` write's unit counts in its function's share and in the total
like any other, so a function's count can pass 96 and the total 128, but only
by such writes, and the total never passes 136. A function's count is
therefore seven bits wide.

An ``flr`` write is never held. It waits at the head of its queue while the
total of 136 is full, the way a read waits for its ticket, and the head of the
other VC may go first. Its function's held list brings a request back only
while the function's share has room, so an ``flr`` write held there would wait
for the completions that its own reset is meant to free. The requests behind
it on its VC wait too, but with the total above 128 none of them could be
carried out anyway. For example, with VF 1 at 96 units and VF 2 at 32, eight
``flr`` writes to VF 1 are carried out at once and take the total to 136, and
a ninth waits at its head until a unit comes back. A configuration write to
VF 3 that arrived before them is held throughout (``inbound_share_flr``).

The engine takes at most one request a cycle, and its take is counted in the
cycle after. The check reads registered bits that say which numbers of units,
one to nine, still fit after the updates of the cycle in each function's
share, in the total and in the total of 136, and which numbers, one to
twelve, fit in the total of 112. Before it looks up the request's
own units it adds the units of the take not yet counted, the units of a held
request whose reservation enters the counts in this cycle, and, in the
function's share, three units when a held list of the same function may be
picked in this cycle. All of these are registered, so the check does not wait
for the round robin. A pick in turn allows for a take of up to three units of
any function in its own cycle (see "Held requests" under the receive path).
A request whose function has posted TLPs listed on its VC is checked against
112 as well, with three more units when any list may be picked in this cycle.
A list without posted TLPs listed checks itself against 128 only, and without
the three units its pick could land in the same cycle as the take and leave
the total past 112. For example, with the total at 109, a one-unit read of
VF 2, which has writes listed on the read's VC, is taken when no list may be
picked in its cycle (110), and held when one may (113). A request other than
an ``flr`` write therefore never takes its function past 96 or the total past
128, one whose function has posted TLPs listed on its VC never takes the total
past 112, and an ``flr`` write never takes the total past 136. The shares
assert the 112 at every such take (``ListedWithinTotal``), with the
reservation of its cycle counted.
Requests held are looked up the same way: registered bits say which functions
and VCs have any held and which exactly one, and the engine adds the hold or
the return of the cycle before.

The shares assert the bounds on the counts themselves, every cycle, with the
reservations of held requests on their way back included. They cannot tell
which units given back were those of an ``flr`` write, so each function keeps
a bound on its units of such writes, the writes taken but never more than its
count, and the checks of 96 and 128 leave these bounds out. Without ``flr``
writes the bounds are zero and the checks are exact. The inbound testbench,
which plays the transmit queues, keeps the ``flr`` units apart and checks the
bounds on both counts.

A unit is held for the memory's read latency (24 cycles), the AXI manager's
six, and the completion's wait in the transmit queues. On an idle link that
wait is some ten cycles, but when the link is full a function's completions
wait for its turn among the busy functions and VCs, behind its own posted
writes, for some hundreds of cycles. In ``top_rx_dense`` the PF answers most
of the host's reads, and its completions wait about 390 cycles in the
queues, so a share of 48 units would stay nearly full and hold back the
host's reads, and with them the host's whole stream. The share is therefore
96 units. One function at its share leaves 32 units of the total to the
others, of which requests of functions with posted TLPs listed on their VC
may take 16.

Last units of the total
'''''''''''''''''''''''

A completion waits only behind posted TLPs of its own function and VC, so the
limit of 112 looks at the request's function and VC, not at what the function
holds. The transmit scheduler registers one bit per function and VC that is
set while the function has posted TLPs of that VC in its strict or relaxed
list (``posted_listed``), next to ``posted_stall``, and the shares register
the bits again as they enter the receive buffer. A function with writes
listed on VC 0 and none on VC 1 is thus held to 112 with its reads on VC 0,
and its reads on VC 1, whose completions pass nothing of its own, may take
the last units. For example, VF 1 holds its 96 units, and VF 2, with writes
listed on VC 0 only, sends sixteen two-unit reads on VC 0 and then sixteen on
VC 1. Eight of the reads on VC 0 are carried out, which takes the total to
112, and the others are held. Eight of the reads on VC 1 are then carried out
while VF 2's list on VC 0 still waits, which takes the total to 128
(``inbound_share_listed_vc``).

The bits are judged when a request is carried out, two cycles after the
scheduler's lists change. A read carried out just before its function's
writes are listed can still take one of the last units and then wait behind
them. Functions that have writes listed are held to 112 from the moment
their writes are listed, not from the stall report, so functions whose writes
wait cannot take the last units in the 256 cycles before their stall is seen
(``top_reserve_cpl_three``), and a function whose writes wait on VC 0 still
reads on VC 1 (``top_reserve_cpl_other_vc``).

The reserve is 16 units. In the traffic of ``top_efficiency`` most busy
functions have writes listed most of the time, so their reads work against
the 112 less the allowances for picks, and more of them go through the held
lists. The test passes with its own seed at this reserve. Its figures move by
several points between seeds, with or without the reserve, so one run does
not tell nearby values apart.

Held requests keep their header slots and the credits that cover them. The
credits are per class and VC, so when a function's held requests fill its
VC's non-posted allotment (and the shared pool it may borrow), the peer can
send no more non-posted requests on that VC, for any function, until some of
them leave. For example, with 48 non-posted VC 0 headers and no shared pool,
the host that keeps 256 reads of VF 1 open on VC 0 fills them after 48
dispatched and 48 held reads, and a configuration write on VC 0 then waits in
the host. Handing the credits of held requests back early needs header room
that the partition does not advertise, which the partition registers do not
keep today.

Non-posted shares
'''''''''''''''''

The non-posted store (256 headers) is split between the DMA reads (192) and
the misc ports (64). The misc ports that send non-posted TLPs are the
translation cache and the message port, and each has at most 32 non-posted
TLPs in the store, counted in ``misc_np`` per port and checked at the misc
arbiter like ``misc_posted``. A bit in each non-posted store entry tells the
translation cache's requests from the message port's, so the header read gives
the place back to the right count. A translation request or a configuration
request from ``msg_tx`` therefore always finds a header, and a misc slot never
holds one that waits for room. When 32 requests of the message port wait
behind their functions' held posted TLPs, its next non-posted TLP, and
everything behind it on the port, waits until one of them leaves. The
translation cache counts its own requests in the store and offers none while
32 are counted, so nothing on its port waits for a non-posted place. One
function holds at most 24 of them, and a stall holds all 32 only when requests
of at least nine functions were sent before their stalls were seen (see
"Translation").

The DMA read table counts, for every function, the pieces of the reads that
its send pick took and that have not yet been read back from the non-posted
store or cancelled. Each entry keeps its piece count (1 to 16). The count takes
a picked read two cycles after the pick, once the table has read its control
bits and registered the take. The mask used by a pick in cycle n is formed in
cycle n - 1 from the counts and the take of that cycle, which hold every read
picked up to cycle n - 3. The picks of cycles n - 2 to n, three reads of up to
16 pieces, are therefore unseen, and the send pick masks an entry while any of
these holds:

* Its function's count passes 16, so the function holds at most 64.
* The total passes 144, so all functions hold at most 192.
* Its function holds pieces and the total passes 112
  (``DMA_READ_NP_HOLDER_OPEN``).

A function holds pieces when its count plus the take of the cycle is not zero.
A read of such a function is picked only while the total is 112 or less, so
once the picks of cycles n - 2 to n are counted the functions that hold pieces
hold at most 160 between them. The table asserts at every pick of a function
that holds pieces that the total, with the picks of cycles n - 2 to n, is at
most 160. A function that holds none is picked while the total is 144 or less,
and it can take three reads in a row before its count shows them.

The last rule leaves places to the functions that hold none, and the guarantee
is narrower than it looks. Functions that hold pieces and then stall leave
every other function its reads only if they stop at 144 or less. That is
certain when no three reads picked in a row carry more than 32 pieces, for
example with reads of 2 KB or less. With 4 KB reads it is not, because three
of them picked back to back at a total of 97 to 112 take the total past 144,
and then no function takes a read until the total falls back to 144. The rule
does nothing against functions that held none when they picked. Twelve
functions with one 4 KB read each fill the 192 places, and if they stall
before their requests leave, every other function waits. We keep the limit at
112 and not at 96, which would bound the functions that hold pieces by 144 in
every case, because at 96 the reads that wait behind their own function's
posted writes in ordinary traffic pass the limit often enough to mask every
function, and the TLP-space efficiency falls below the 97% target.

For example, VFs 1 to 6 hold 16 pieces each behind their held writes, 96 in
all, and the PF holds none. 4 KB reads of VFs 1 to 4 are picked in cycles n to
n + 3, since the picks of n to n + 2 see 96 and that of n + 3 sees 112. The
pick of cycle n + 4 sees 128, and from then on no read of VFs 1 to 6 is picked,
so the VFs hold 160. The PF's reads are picked in cycles n + 4 and n + 5, which
see 128 and 144, and the store then holds 192. The PF's 32 pieces leave at the
link rate, but the total stays at 160 until the VFs' stall ends, so the PF
takes no more reads. Had the VFs' reads been 2 KB, five of them would have been
picked (in cycles n to n + 4, seeing 96 to 112) and the VFs would hold 136. The
PF would then take three reads in cycles n + 5 to n + 7, and three again each
time its count is back at zero.

The mask is a registered bit per entry, so the pick reads no per-function
state. The count of the function whose read is taken in that cycle is compared
with 16 (144 and 112 for the total) less the read's pieces, a difference
registered a cycle ahead, so no adder stands in front of the mask. A masked
read waits in the table, and reads of other functions pass it. A read that
will fail is never masked and adds nothing to the count, so a reset does not
wait for the share. Each picked read carries a ``counted`` bit to the sender,
and only a piece of a counted read gives its place back, when the sender
cancels it, or when the transmit queues read its request back at the pop
(``np_done``), because the non-posted store marks requests of the DMA read
port with a bit of their own, as the header store does for DMA writes. The
table registers ``np_done`` before it counts it, and the mask is formed from
the count before the returns of its own cycle, which keeps both off the mask's
path. A place given back on ``np_done`` in cycle n can therefore be taken by a
pick in cycle n + 3, and one given back by a cancel in cycle n + 2.

Taking reads while it holds 16 pieces keeps one function at the link rate
while the total stays at 112 or less, because a piece spends only some ten
cycles between the pick and the header read while credits allow. For example,
VF 1 and VF 2 each have 224 requests of 2 KB reads waiting behind their held
writes. Each holds at most 40 in the non-posted store (16 and three unseen
reads), the rest wait in the read table, and the PF keeps the link rate on
either VC, because with its own 16 the total it sees is at most 96. Above 112
a function that is not stalled is slowed. While stalled functions keep the
total above 112, it takes up to three reads each time its count is back at
zero and then waits until its own requests have all left the store, so it
gets about three reads per trip through the store. Requests that wait behind
held writes no longer come in once their functions are seen as stalled (see
below).

The table registers ``posted_stall`` where it enters and closes the same mask
bit with it, so a stall that rises in cycle n holds the picks from cycle n + 2,
and one that falls in cycle n frees them from cycle n + 2. Each entry keeps one
bit for its VC, taken from the TC to VC map when its read is accepted, while
the sender maps the TC again at each piece. A map changed while a read waits
therefore only makes the mask look at the VC that the read had.

Stalled functions
'''''''''''''''''

The shares bound what one function can hold, but a TLP that waits behind its
function's posted TLPs on a VC whose posted credits the peer keeps holds its
room for as long as the peer likes. Without more, two functions can hold 112
of the 128 completion units that way and a few functions the DMA reads' 192 places,
and then every other function waits. Of the 32 non-posted places of the
translation cache's port one function takes at most 24, and filling all 32
takes requests of at least nine functions (see "Translation"). We therefore
keep such TLPs out of the stores: the unit that would put a TLP of a stalled
function and VC into them keeps it, and the TLPs of other functions go past
it.

The transmit queues report ``posted_stall``, one registered bit per function
and VC. A VC is stalled while it has posted TLPs queued and none of its posted
TLPs has been picked in the last 256 cycles, and a function is stalled on it
while the VC is stalled and the function has posted TLPs of that VC in its
strict or relaxed list. Any posted pick of the VC, or a link down, ends the
stall. We look at picks rather than at the credit manager's eligible bit,
because that bit needs room for three of the largest TLPs and stays low most
of the time when the peer returns its credits slowly (one 512-byte write in
40 cycles leaves it high on about one cycle in 120), while such a peer still
lets a posted TLP through every few dozen cycles. Under a full link every
busy queue gets a posted turn well within 256 cycles, so the window only
delays the report of a real stall.

The 256 cycles count only while the VC has posted TLPs listed, and neither a
picked completion nor the purge of a function reset counts as a posted pick.
For example, when the peer keeps the VC 0 posted credits and the last posted
debit of VC 0 is in cycle n, the bit of every function with posted TLPs listed
on VC 0 rises in cycle n + 257. A write listed from cycle m on a VC that had
nothing listed is reported in cycle m + 256 at the earliest, so a write that
arrives after a quiet spell is not reported while it waits for the next credit
update. After a link down whose last cycle is k, the bit rises in cycle k + 257
at the earliest.

* The receive buffer's non-posted engine holds a new request of a stalled
  function and VC only when its units would take the total of all functions
  past 64, and otherwise treats it like any other request, so stalled
  functions never take more than 64 units after their stall is seen and at
  least 64 stay for the others. A held list gives back its head only
  while the list's function and VC are not stalled (see "Held requests"). A
  configuration write marked ``flr`` is never held for this, because the reset
  is what purges the posted TLPs.
* The DMA read table masks a read of a stalled function and VC like one without
  room, and reads of other functions go past it. A read that will fail is
  never masked. The function's own reads on its other VC still count against
  its 16 pieces, so they wait too once its stalled reads hold them.
* The translation cache offers no translation request of a function stalled
  on VC 0, on which translation requests travel. The slot waits with its
  request unsent. Its timeout runs from the miss that took it, so the DMA
  requests waiting on it end with SLVERR at the function's completion
  timeout, as they would have if the request had waited in the transmit
  queues, and the slot and its lookup ids are freed.

What entered the stores before the stall was seen stays there until it ends,
and the shares bound it. A request dispatched or a read picked in the 256
cycles before the report, or still outstanding when the stall began, keeps its
units or places. For example, when the host has 128 units of reads to VF 1
and VF 2 open as the peer starts to keep the VC 0 posted credits, and VF 1 and
VF 2 have writes queued on VC 0, their reads were carried out against 112,
and their completions hold at most 112 units until the stall ends. The last
16 units serve the requests of the other functions meanwhile, more slowly
(``top_stall_cpl_early``). Only the requests
that arrive after the report are kept out of the stores. A stall that begins
while few requests of the stalled functions are outstanding, which the peer
usually cannot arrange, costs the others nothing.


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
own. It keeps its own copy of each tag's requester function and checks the
same tag state as the first intake. The tag must be allocated and still
outstanding, and the generation and the requester function must match. A
match ends the read with SLVERR. The tracker keeps an answered bit per tag,
so a read already answered by a function reset, a link down or a timeout is
never answered again, and a later match only frees the tag.

When both lanes carry the same tag, the first lane's completion is the earlier
one on the link. The tie is decided after each lane's own match: lane 2 loses
only to a first-lane completion that matched, or that is still open, for the
same tag. A stale first-lane completion of an older generation therefore does
not hide a matching lane-2 completion. Each intake also leaves out a tag that
the other intake ended in the cycle before, because the tag state is updated a
cycle after the end. For example, a CplD for tag 7 on lane 1 ends the read in
cycle t, and a duplicate Cpl for tag 7 on lane 2 one cycle behind finds the
tag already ended and is logged as unexpected.

A CplD cut off by a link down never ends its read in the intake. The link
down has already answered the read with SLVERR, and the lines that the CplD
wrote into the buffer are not used. The first intake keeps the cut CplD's tag
as its open completion until the next completion on the first lane starts, so
the sweep does not time that tag out before then, and the tag is freed at its
first timeout visit after that.

Both intakes log the same code for the same completion. The second intake
reports on an error source of its own, which comes after the first intake's
in the error log's order, so in a same-cycle pair the first lane's event is
the one kept as the first error.

The unpacker reports one error event a cycle. A planned drop cannot wait, so
it goes first. The TLPs-received counter gets a count every cycle of the first
beats that left the ports (up to four), and the register file adds it.

A link down cuts off every TLP whose first DW is in a flit that the unpacker
has taken and whose last beat it has not handed on. From the first cycle of
the link down the unpacker takes no flit and hands nothing on, but it keeps
its pipeline running so that it can log each of these TLPs. We do this in
three steps:

1. A port with an open TLP copies its header into a cut-off register of its
   own. These are logged one a cycle, lowest port first.
2. The request pair queue and the completion registers discard their beats,
   a pair at a time, and each first beat among them is logged the same way.
3. Once the ports and the queue are empty, the start window drops its
   remaining starts one a cycle as cut drops, including the starts of the
   flits still in the decode stage and the start finder.

For example, a write whose four header DWs end the last flit taken waits in
the window for its payload flit. At the link down it is the window's only
start, so it is logged as a cut drop a few cycles later. A header split
across that flit and one that was never taken is logged without a function
and with a zero header, because its requester ID may not have arrived. Cut
drops return no credits, because the link down initializes the counters. The
drain ends when the link is out of Down and the pipeline is empty. A quick
link up only holds back the first flit of the next session, which waits in
the hold buffer, so no TLP of the next session can meet a cut-off register
that is still in use.

The start finder marks a flit with a ninth start as overfull and lists only
its first eight starts, so the TLPs after the eighth are never planned, cut or
logged. Such a flit is counted as it enters the window and logged in a cycle
with no other event. Its first eight TLPs end inside it, because its ninth
start follows them. The window loads no flit behind it, and the unpacker takes
none from the hold buffer, until the window and the pair queue are empty. The
retrain request toward ``fdl_link_ctrl`` rises in the next cycle and holds
until the link goes down. By then the flit's eight TLPs are in the receive
buffer or with their owner, and the link-down rules for a write in the
receive buffer deliver them. Flits flow again once the request is up, because
the link down may come late.

A link down clears the wait and the request together, whether the window and
the pair queue were emptied by the receive buffer or by the drain. A flit
still waiting at that point therefore asks for no retrain, and a flit that
enters the window during the drain sets no wait, so no request can reach the
next session. For example, if the link drops four cycles after an overfull
flit enters the window, the drain logs its unfinished TLPs as cut drops and
the new session starts with the request low. The count of overfull flits still
to log is kept across the link down, so the flit is logged even when the
retrain is quick. Link control takes a retrain request only in Init and Up.
The TLPs of the flits taken after an overfull flit are delivered, or cut off
by the link down, like any others.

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
Each lane keeps its open TLP's slot and line count in registers until then,
and only one lane is closed a cycle, lane 0 first. Nothing is allocated in
the closing cycle. The rewrite goes into its bank in the next cycle, and that
bank is marked as written in the same cycle, so the header store reads no
queue head from it then. An open record is never read, so no engine can start
a TLP whose lines are still missing.

The engine walks only the lines that arrived and routes the TLP to a drop,
which frees them. Credits are taken for the whole TLP when its first beat
enters the buffer (one header and every line its length covers), and the
departure returns exactly that, to the dedicated or the shared counter as
``sh`` says. For example, a 512-byte posted write on VC0 cut after two of its
four lines is counted as holding one header and four lines. If it is still
queued when the next session starts, that session advertises 48 - 1 headers
and 24 - 4 lines of the posted VC0 allotment and adds the header and the four
lines when the write leaves, which makes 48 and 24 again. The unpacker has
already logged the cut, so the buffer logs nothing.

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
queues, which count a beat leaving in the same cycle as room. The dispatch
reports that pop to the engine before its reset and link-down checks, so it
counts a beat as leaving only when the consumer of every route that the checks
may still choose is ready (for a read, the AXI manager and the UR port). A beat
that leaves otherwise frees its place a cycle later. Each queue ends
in two output registers that take turns, behind one 2:1 select, so the
dispatch and the consumers behind it (AXI manager, function manager, message
port, transmit queues) see flops and not a FIFO's read multiplexer. The
dispatch's pop only moves the read side, and a register is refilled at the
earliest in the cycle after it was popped. This keeps the pop, which depends
on the head beat's own fields, off the load enables of the wide beats. With a
single head register that path missed the clock at medium effort. Beats that
find no empty register wait in a two-entry FIFO. A beat goes straight into an
empty register, in the cycle it would have entered the FIFO, so this adds no
cycle to the credit loop and the headroom figures below are unchanged. The
read side's valid and every field of its beat but the line data are kept once
more in a head register, loaded with the read side of the next cycle, where
the pop selects last between the two registers' next values. The dispatch's
decisions and the consumers' valids therefore start at flops, and only the
line data passes the 2:1 select, whose select drives more than a thousand
bits.

Each queue keeps the slot behind its head in a register as well as the head.
A dequeue moves that register into the head, and the lookup of the following
link starts from a register, so the link lookup does not follow the header
read choice in the same cycle. The head and the slot behind it are formed for
both outcomes of the choice, which only steers the last select.

An invalidation goes to the translation
cache's port as soon as it is allocated and leaves a placeholder in the posted
queue, so posted traffic never waits on it and the posted count stays in link
order. The lane FIFOs keep draining after a link down (the cut-off close
waits for them), and a short link down can be over before the last pairs are
allocated. Allocation therefore counts the pairs that are in the lane FIFOs
at the end of every link-down cycle and drops an invalidation of such a pair
instead of handing it over, and link down empties the two-entry FIFO toward
the cache. The cache discards what it took only when it sees the link down,
so without this an invalidation of the old session could be walked in the
new one and its completion sent there. Every TLP counts toward its
function's busy bit from the cycle it enters the buffer.

A function reset must not wait for the queue ahead of its TLPs, which may be
stuck behind a write that the memory does not take. Each record is therefore
numbered per function as it is written, and each function keeps the number of
its first record queued after its latest reset, which follows the next number
while the reset lasts. The dispatch compares the head TLP's number with it: a
TLP queued before or during a reset of its function is dropped, or answered
UR, whenever it reaches the head, and is logged only while the reset lasts.
The number lookup is made a cycle ahead, for the beat that the next pop would
bring to the engine's output (or that loads into an empty output). A TLP once
queued before a reset stays so while it is queued, so the head keeps that
mark, adds each cycle whether its function is in reset, and needs no lookup
of its own at the dispatch.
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

Held requests
'''''''''''''

A non-posted request whose completion would pass its function's completion
share, or the total (112 while its function has posted TLPs listed on the
request's VC), or 64 in the total while its function and VC are stalled,
leaves its VC queue and waits in a list of its own
function and VC, so the requests behind it go on. The lists are kept in
``fdl_rx_held``: a head, a tail and a length per function and VC in flops,
and a link per header slot.

Once a function and VC has a request held, its later requests are held behind
it without a look at the room, until every held request of that function and
VC has reached the engine again. Its requests therefore come back in the
order they were first held, and units that come back go to the oldest of
them. Without this a later one-unit read that reaches the head first takes
each unit as it comes back, and a two-unit read can be held again and again
past its requester's completion timeout. The lists and this rule are per VC
because a stall is, so that a function's requests on one VC never wait for
its stall on the other, nor hold that VC's non-posted credits meanwhile.
The order is kept per VC only. While a function is at its share, one-unit
requests of it on one VC can take each unit that comes back to it while a
two-unit head of its other VC waits (see "Known issues").
``fdl_rx_shares`` counts per function and VC the requests held and not yet
back, from the engine's hold to the returned request's arrival at the engine,
also when a link down met it and it takes nothing.

Units that come back also go to the lists before new requests of other
functions, and to the lists in the order of their round robin. A list wants
room in the total while its function and VC are not stalled and its head's
units fit in its function's share. The total is 112 for a list whose function
has posted TLPs listed on the list's VC and 128 for the others, and the
largest head is kept for each of the two kinds. While the largest head of the
lists without posted TLPs listed does not fit in 128, with the allowances
given below, no list is picked, and the engine holds every new request that
needs units, of any function. While the largest head of the lists with posted
TLPs listed does not fit in 112, no such list is picked, and the engine holds
the new requests of functions with posted TLPs listed on their VC, while the
others still go against 128. Without this a stream of one-unit
requests of many functions takes each unit of the total as it comes back,
first as new requests and then as the heads of their own lists, and a list
whose head needs two never gets them. For example, 43 functions keep the
total full with one-unit reads, and VF 1's list has a two-unit read at its
head. Room for one unit picks no list. Room for two lets every list be
picked, the round robin takes the next list in its turn, and VF 1's read
comes back within one round of the lists (``inbound_share_lists_first``).
Say instead that the total is 112 and VF 2, with writes listed on VC 0, has a
one-unit read at the head of its VC 0 list. A new read of VF 4, which has
nothing listed, is carried out while the total stays within 128, and a new
read of VF 3, which has writes listed on its VC, is held too. VF 2's read
comes back once the total is 108 or less, and VF 3's list follows in its
turn.

The non-posted engine makes the choice at the head, before it reads any line,
because a configuration write's line must stay in the store while it is held.
A memory read or a configuration request, also one that will be answered UR,
is held when its own units do not fit, when its function and VC have
requests held, or are stalled and its units would take the total past 64
(past 61 for a configuration write, because a pick in its decision cycle
lands before its take), or while a list of either kind waits for its total
and the request's function is of that kind or the list waits for 128,
except a configuration write marked
``flr``, whose unit is checked against the total of 136 alone and which waits
at the head instead (see "Completion shares" above). A request whose function is not known
is answered UR as the PF's, so it is counted and held as the PF's. A memory
read is held only once the posted TLPs ahead of it have finished (its ticket
is reached), so a held read never needs its ticket again. Until then it waits
at the head, as it would in the AXI manager's issue queue, and the head of the
other VC may go first. The engine sends a held request to the dispatch as one
beat with the route ``HOLD`` and no data, and keeps its header slot. The
header store frees a posted slot as soon as its record is read, but a
non-posted slot only when the engine is done with the request. The dispatch
appends the slot to its function's list, returns no credit and counts it out
of its VC's live requests, as if it had left.

The room lookup is too slow to gate a line request, so a configuration write
that is counted takes its decision in a cycle of its own, in which the engine
sends nothing, and goes first in the next cycle, before another take can
change the room. No held list is picked while a decision to take waits, and a
take or hold of the other VC's head clears a decision that has not been used.
A configuration write that came back needs no decision cycle. The VC choice
likewise sees a read that waits for its ticket only from the cycle after, so
a read that starts to wait costs its VC a cycle.
An ``flr`` write that does not fit in its decision cycle takes no decision.
Its VC is passed over from the next cycle like that of a waiting read, and in
the cycle after the total has room again its decision cycle follows. A line
that the line store grants is freed by the read, so the engine asserts that
every granted line leaves with its beat.

The engine cannot tell whether a request is stale, because the link-down
counts and the reset numbers are checked at the dispatch, so it holds by room,
stall, held requests and waiting lists alone, and the dispatch appends the
request with what it finds. A request that
a link down met goes straight back to its queue marked ``down``, without
waiting for room, and is dropped when it reaches the dispatch again. Its line
stays in the store until then. A request queued before a reset of its
function is appended marked ``reset``, comes back with room like any other
and is answered UR.

Each cycle a round robin over the lists picks one whose function has
room for one more request to come back, and whose function and VC are
not stalled, or whose head is marked ``down``, and links its head slot back in
at the tail of its VC's non-posted queue, as a third enqueue beside the two
lanes. It counts as an arrival of its VC again. A list has that room while
the units of its head fit in its function's share and in the total, and the
largest head of the lists that want room in the total fits as well (see
above). The units are those of the request's record, one or two, and each
slot keeps the units of the slot that its link names, so a list knows the
units of its head in flops. A request on its way back takes its own units
from its function's count and the total when its list is picked, so nothing
can take them before it reaches the engine, and the check allows for an
engine take in the same cycle. There it is never held again: its take gives
the reserved units back and takes the same units anew. The slot keeps the
units that it reserved from the pick, so they are given back exactly once,
also when a link down marks the request ``down`` on its way and it is
dropped. The slot carries these marks in flops beside its link, which the
header store reads out with the record:

* ``held``: the request came back. Its ticket counts as reached, so the AXI
  manager gets the posted count of its VC at the time the request leaves the
  engine.
* ``down``: a link down met it while it was held or on its way there. It is
  dropped, as every request of the old session is.
* ``reset``: a reset of its function began while it was held or before it was
  appended. It is answered UR, as a request queued before the reset is.
* ``reserved``: the units that it reserved on its way back, none when its
  pick found it marked ``down``.

A request that comes back also takes a new record number from
``fdl_rx_stale``, which is kept in its slot's link word, no longer needed, and
which the header store puts into the record as it reads it. After a long hold
the old number can be more than 512 behind the function's later TLPs and no
longer tells where it stands. From then on the request is treated like one
that has just arrived: a link down is counted in its VC's link-down count and
a reset shows in its number. For example, a read comes back and waits in its
VC queue behind a read that the memory does not take, while a reset of its
function begins and ends. Its new number is behind the function's mark, so it
is answered UR. In ``inbound_share_restamp_reset`` the function first writes
600 TLPs, so the held reads' first numbers are too far behind to show the
reset, and in ``inbound_share_restamp_down`` a link down comes instead and the
reads are dropped.

Each list keeps a count of the entries at its head that a link down met, and
one of those that a reset met. A link down sets every list's first count to
its length, and a cycle of a function's reset sets that function's second
count to its length, because the list only grows behind the entries that are
already there. For example, VF 1 holds 96 units and has 20 reads held when the
link goes down. Its 20 slots come back marked ``down`` one every other cycle
whatever the room, and are dropped with their credits returned, so the new session's
advertisement grows by them as they leave.

The round robin reads two registered vectors of the lists that may be picked,
those whose head is marked ``down`` and those whose head's units have room
in the share and the total while the list's function and VC are not
stalled. It thus starts from flops behind one gate. A decision to take that
waits in the engine (``block_pick_q``) and a request that comes straight back
to be dropped keep the pick back only at the grant, and the round robin does
not move on then. Each pick updates the vectors for the next cycle, and the
picked list's head slot, its units and its down mark are registered with the
pick, from the grant. The cycle after the pick looks up the slot behind it,
moves the list's head and its units on and sets the slot's marks and number,
and the enqueue follows in the cycle after that from registers. The vectors
for the cycle after the lookup are formed with the new head's units, which
the lookup reads beside the link. A request is
therefore back in its VC queue three cycles after its list is picked. A list
is not picked in the cycle after its pick, because its head has not moved on
yet, and neither is the other list of its function, because the function's
share bits do not hold the pick's units yet. So one function gives back
at most a request every other cycle, and the round robin still takes one list
a cycle.

The lookup cycle enters the units of the request in the counts and keeps
them in the slot's ``reserved`` mark, unless its pick found the head marked
``down``. A link down in the cycle of the pick or of the lookup marks the
request ``down`` all the same, and the engine gives the reserved units back
as the request leaves it, as it does at the take of a request that was not
marked. For example, a list is picked in cycle n and the link goes down in
cycle n. The lookup in cycle n + 1 reserves the request's two units and marks
the slot ``down``. The request reaches the engine a few cycles later, takes
nothing, gives its two units back and is dropped at the dispatch
(``inbound_share_down_reserved``).

The room bits for the next pick are formed after the updates of the cycle,
and the counts do not yet hold a reservation of this cycle's pick or this
cycle's take. The total's bits therefore add three units for a pick in this
cycle, whose units are not known there, the units of the new request at the
engine's head, whether it is taken or not, because the take itself comes too
late for this path, and three units for a take in the cycle of the next pick,
since the engine's check of the total does not look at the pick. The shares
form the total's bits with and without a pick in this cycle, and each list
selects between them last with the pick itself, which keeps the round robin
off the comparisons. With nothing else on its way, a list whose head needs u
units is thus picked while the total is 125 - u or less. For example, when
the total is 123 after cycle n - 1 and the only list's head needs two units, the list is picked in cycle
n, and a take of two units of VF 3 in the same cycle brings the total to 127
with the list's units. At 124 the list is not picked. A list with posted TLPs
listed on its function and VC is checked against 112 with the same
allowances, so it is picked while the total is 109 - u or less. A function's
share bits add the new request at the head when it is of that function. The
engine allows for a pick of its request's own function, so the share needs
no allowance for a take in the cycle of the pick.

The largest head of the lists that want room in the total is registered as
the lists are updated, so it lags their contents by a cycle but is compared
with the total of the cycle. Two registered bits, one per kind, tell the
engine that the lists wait for their total. Each is set while the largest
head of its kind does not fit in its total, and the engine holds the new
requests that the bit applies to from the cycle after. This bit leaves the pick out, so a list that was just picked
may keep new requests back for a cycle more. The ready bits of a function's two lists, registered together,
tell the engine whether the function may have a list picked in the cycle of
its check, and their OR whether any list may. The list that an append joins
is decoded before its register. The ``posted_stall`` and ``posted_listed``
bits are registered as they enter the buffer, so the buffer sees a stall one
cycle after the transmit queues report it, and a change of the scheduler's
lists two cycles after it.

A held request keeps its header slot and lines, so the credits still cover
it, and it keeps its function busy like any queued TLP. During a reset of its
function that is not at all, so a reset never waits for room. A request of a
function in reset waits for room like any other, because its UR completion
takes a unit. The reset purges the function's posted TLPs in the transmit
queues, so its completions leave without credits and its units come back
within the reset.

The AXI manager issues a read only
after the posted TLPs of its VC that arrived before it have finished, and it
reports that progress as a per-VC count. It keeps read data by slot and line
in a RAM with separate write and read ports and sends each completion to the
transmit queues one line a cycle, with the header offered beside the first
line. The queues take the header together with its last line, so a two-line
completion takes two cycles and completions keep up with an R channel that
delivers a beat every cycle. A completion without data has no line to carry
its header, and the queues would count the first line of the completion after
it to it while it waits. The first line of a completion that follows one
without data is therefore marked in the line FIFO and offered only once every
header ahead of it has been taken or its own header is at the head of the
header FIFO (``tx_queues_cpl_nodata_held``). Other first lines are offered as
soon as they are written. The queues take a header only as the one before
it commits, two cycles after that one's last line, so a run of one-line
completions keeps four headers waiting against three lines. The header FIFO
therefore has four entries and the line FIFO three. With three header entries
the emit stalled on every fourth one-line completion, and in
``top_single_read`` R carried 0.975 beats a cycle instead of one. Its 32 slots cover the read latency that the
interface specification sets for the memory (24 cycles), because a slot is
held for that latency plus six cycles. A finished read waits in a FIFO of
slot numbers and then in the done register, which keeps its own copy of the
slot's stale, reset and status bits and updates it like the slot does, so the
decision to pop the next slot never reads a slot through the done slot number.
Completions for DMA reads carry the
same count as a ticket, so ``fdl_cpl_tracker`` returns read data only after
the host writes that preceded it on the link.

A link down leaves the write side alone, so every host write that reached the
receive buffer goes out as usual. On the read side every live slot is marked
stale. A stale read that has not issued its AR skips it, one whose AR is out
waits for its R beats and drops them, and neither makes a completion. Either
gives the units of its completion back to the receive buffer's share
(``rd_units_back``) as it leaves. The AR register is never withdrawn, because
AXI does not let ARVALID fall. A read
that the receive buffer is offering while the link is down keeps a mark until
it gets a slot, so it is stale even when a stalled memory holds every slot
until after the link is up again (``inbound_linkdown_held_reads``). For
example, with R held and all 32 slots waiting, the read on offer gets its slot
only after link up, once R resumes, and leaves without an AR.

A completion in the output stage counts as begun once the transmit queues have
taken one of its lines or its header. At a link down the stage hands over the
begun completions as usual and drops the others with their lines. The queues
take lines in order, and the lines of a completion only after the header of the
one before, so only the completion whose header is at the head of the header
FIFO can have begun, besides the lines of a header that the queues took first.
A small signed count of lines taken less the lines of the headers taken tells
which. Above zero the head has begun, and below zero that many lines at the
head of the line FIFO belong to a header already taken. Every line carries a
bit that marks the first line of its completion.

The stage registers ``link_down_i`` as it enters, so it decides a cycle after
the link went down, from its state after that cycle's takes. Whatever the
queues take in the first cycle of the link down counts as begun, and the
queues drop it because they see the link down in that cycle. In the cycle of
the decision the stage offers only the begun head, and only lines that are not
the first of their completion or whose header has gone. It then loads two
counts for each FIFO, the entries to hand over and the entries to drop behind
them. The lines to drop include the second line of a completion that the done
register has not yet moved in. A dropped completion leaves one header a cycle
and gives its units back on ``rd_units_back``. Its read slot and its busy
count were freed as it moved into the stage, so the units are all it holds. In
a cycle that drops a header, a stale read in the done register waits, because
``rd_units_back`` carries one read a cycle. A header or line on offer that is
dropped is withdrawn, so in the cycle after a cycle of link down the port's
valid may fall without a take.

For example, with the port stopped, a two-line completion whose first line was
taken waits with a one-line completion behind it, and the link goes down for
one cycle. The first completion is handed over whole, in the new session, and
the peer drops it. The second is dropped and its units go back to its
function's share.

The tracker's parts are the completion intake of both ports
(``fdl_cpl_intake``), the pick of ready list heads and the ARID list handoff
(``fdl_cpl_pick``), the completion buffer (``fdl_cpl_buffer``), the R reader
(``fdl_cpl_reader``), the ticket queues (``fdl_cpl_ticket_queue``) and the
sweep (``fdl_cpl_sweep``). ``fdl_cpl_tracker`` keeps the allocation and the
per-tag state.

The sweep answers a reset function's reads one tag a cycle, so a completion
can arrive before its read has been answered. The intake therefore looks up
whether the completion's function is in reset, and if so it ends the read with
SLVERR, writes no data and logs nothing.

The completion buffer holds two lines a tag in four one-port banks. Line
``slot`` of tag ``t`` sits in bank ``(t + slot) mod 4``, at word
``{t / 4, slot}``, so a run of one-line chunks with consecutive tags walks
through all four banks and the two lines of a tag are never in the same bank.
The R reader must read one line every cycle, so a read always wins its bank.
A completion write that loses waits in a held queue of four entries. Every bank
takes the oldest held write that the read does not block, so held writes to
different banks leave in the same cycle and two writes of one line never swap.
Only when all four entries are full is the oldest written over the read, which
keeps room for the next completion line. A tag can be picked two cycles after
its last completion line arrived, while that line still waits for a busy bank.
Such a read takes the line from the held entry and leaves the bank to the
writes.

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
free tags above the last candidate and one over all of them. The mask above the
last candidate is decoded a cycle late, so the search runs as two interleaved
walks over the free tags, each moving one free tag every other cycle. A tag
that stays free is therefore offered within 1,024 cycles, not 512.

A read that times out reserves its generation. The intake keeps a bit for
every generation of every tag (8,192 flops), sets it when the sweep times a
read out and clears it when a completion with that tag and generation comes
in, since that completion is dropped as unexpected. When a tag is given out,
the intake looks up whether its next generation is reserved and, if so, keeps
the tag from the free-tag search. The sweep visits every tag once in 512
cycles, and when it finds such a tag free it moves the tag's generation on by
one without giving it out. A reserved generation is thus never the one in the
header of a new read, however often the four-bit generation wraps. For
example, tag 9 times out at generation 5, its completion does not come, and
the tag is given out 15 more times with generations 6 to 15 and 0 to 4. Before
the next use the sweep moves it from 4 to 5, and the tag goes out with 6, so
the late completion with generation 5 still finds no match.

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
model adds 64 cycles each way.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Eligible bit to pick and debit (two registers and the pick)
     - 3 (fixed)
   * - Transmit queues, packer ring and unpacker
     - 54
   * - Framer, from the flit taken to the PHY
     - 3.8
   * - PHY and the checker's CRC stages, up to the hold buffer
     - 69.0
   * - Hold buffer, to the unpacker
     - 3.0
   * - Receive buffer and AXI manager write, to the credit return
     - 10.0
   * - Return to the advertised limit (two registers)
     - 2.0
   * - Advertised limit to the flit header that carries it
     - 2.9
   * - Header to the transmitter's credit manager (framer, PHY, checker)
     - 72.8
   * - New limit to the eligible bit (two registers)
     - 2 (fixed)
   * - Loop
     - 223

The receive buffer takes little of the loop because reads win its line banks
(see "Receive path"). If arriving lines won them, the posted engine would lose
its bank on about a third of the cycles and TLPs would queue there for about
100 cycles. The rest of the loop is the PHY model, the queues on both sides of
it that keep the link busy, and the register stages of the pipelines. The header choice takes only a
few cycles, because a flit leaves every 1.92 cycles and only a handful of
counters change at a time.

Each flit header carries one update. The receiver sends the counter whose
advertised limit is furthest ahead of the value it last sent, and every eighth
header sends the next counter in turn, so an update lost with a bad flit is
repeated within 80 headers even while other counters keep changing. The
search over the ten counters takes a register stage of its own. Right after a
partition change the rotation takes ten headers in a row, so that no limit
raised under the old partition lingers. Every session opens with such a turn
too. The grow pass starts at posted VC0 in the first cycle of the session and
raises one counter index every two cycles, and the turn waits at a counter
until it has been raised, so the first value the peer gets for a counter is
its allotment less what the old TLPs hold. The turn and the grow pass run in
the same order, so the wait is short.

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

Reclaim
~~~~~~~

When a reclaim request arrives, ``fdl_credit_tx`` clears the eligible bit of
the class and waits for the picks that the bit had already allowed before it
lowers the limit. The wait has to cover the whole way from the eligible bit to
the debit. Take a request that reaches the manager in cycle t. The first
cleared bit is registered at t+2, so the scheduler may still pick the class at
t+2 on the bit of t+1, and that pick sits in ``debit_q`` at t+4. We therefore
count four drain cycles (``DrainCycles``) and lower the limit at the first flit
boundary from t+5 on, when ``consumed_q`` holds every debit of the class. The
new limit is ``consumed_q`` plus the kept amount, or the old limit if fewer
credits than that are left. A lowering one cycle earlier would leave out the
debit of t+4, which is still charged to the dedicated counter against the old
limit and so lands beyond the confirmed one. The same wait applies to a
reclaim of the shared pool.

The confirmation waits in ``conf_q`` until a flit header takes it, and it
goes ahead of the receive side's updates in ``cu_o``. It is offered only
during a session (Init or Up). The register clears a cycle after the session
ends, and the gate keeps the confirmation out of the first Down cycle, in
which nothing may be sent. A confirmation dropped at a link down is not
missed, because the next session starts every counter and exchange afresh.

A link down also cancels a reclaim in progress. The first Down cycle clears
the blocked class, the drain count and the pending confirmation, and the
receive path passes no update on from that cycle, so a session only ever
confirms a request that it received itself. For example, with a request at t
and a one-cycle link down at t+3, no limit is lowered and nothing is
confirmed, and the peer asks again in the new session if it still needs the
space.

Debits across a link down follow the same rule. A pick made in the first two
cycles after the link goes down (the second can already be in Init) can still
come from an eligible bit of the old session, and the transmit queues drop its
TLP. We therefore take a debit into ``debit_q`` only once the session has
lasted two cycles. No pick of the new session can come earlier, because every
eligible bit stays low in Init.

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
54 bits), and stage 4 (``fdl_atc_result``) checks the permission and returns
the result. A fill uses the same pipeline: it picks its way in stage 1, writes
the tag a cycle later and the data RAM in stage 3, so the RAM never sees a read
and a write in one cycle. The lookup right behind a fill reads the new tag through a bypass,
so every lookup behind the fill sees the new entry. Function state and link
down are registered where they enter the cache, so they take effect a cycle
late. A lookup in stage 4 in the cycle that a function reset, a translation
disable or a link down begins still returns ok. No request leaves with such a
result during a reset or while the link is down, because the bridge checks the
function and the link itself whenever it uses a result.

A miss is matched in stage 3 against the 32 request slots
(``fdl_atc_slots``). A lookup of the same function and 4 KB page joins the
slot that is already waiting for that page, otherwise it takes a free slot.
Only slots that are waiting or answered and not crossed can be joined, so an
orphaned or crossed slot never matches. The waiting lookups sit in
``fdl_atc_waiters``, indexed by port and id. A slot sends one translation
request, tag 512 plus the slot number, with a generation that changes each
time the slot is reused. When the completion arrives the slot is answered, and
the answer goes down the pipeline like a lookup: a good translation is
installed and its waiters are sent back in as retries, which then hit. A
failure or a timeout sends the waiters back as failures, which give ``ok=0``.
The slot is free once its answer has left stage 4.

The send pick passes over a slot whose function is stalled on VC 0 (see
"Stalled functions" under the transmit path), so a request that would wait
behind its function's posted TLPs waits in its slot instead. Each slot registers
the stall bit of its function as it enters the cache, so a request can still be
taken into the output register in the cycle in which its bit rises, and one
already there is sent.

The transmit queues take at most 32 translation requests (``misc_np`` of the
cache's port), and a request that waits there behind its function's posted
TLPs keeps its place after its slot has timed out. Requests sent before their
function's stall was seen could therefore fill the 32, and a request in the
output register would then wait for a place with every request and
invalidation completion behind it. We count, per function and in total, the
requests that the queues have taken and not yet reported as read back from the
non-posted store. The send pick passes over a slot while its function has any
counted and the total is 24 or more (``QUEUED_LIMIT``), so the last 8 places
go to functions with none waiting, one request each. It also passes over every
slot while the total has reached 32, the queues' cap of the port
(``MISC_NP_CAP``). The output register therefore never holds a translation
request that the queues cannot take, and an invalidation completion never
waits behind one.

The counts rise only when the queues take a request. A request that a link
down withdraws from the output register was never taken and never counted, so
a link down leaves nothing counted behind it. The transmit queues report every
translation request whose header they read back (``atc_np_done``, with its
function on ``np_done_func``), and also every one that they drop at a
function reset or a link down. The counts therefore drain after a link down as
the queues drop their requests, and nothing clears them. The cache registers
the report where it enters, and a request counts until the cycle after its
report. Both rules add the request in the output register to its function and
to the total, because that request can only go to the queues and nothing else
is sent before it. In cycle n a slot is passed over while its function's count
is not 0 and the total is at least 24, or while the total is at least 32, all
as they stand in cycle n. The pick reads a registered bit per slot
(``crowded_q``), like the stall bit. The bit is formed in the cycle before from
the counts, the request in the register, the registered report and the take of
that cycle, so no adder stands in front of the pick. The bit is exact in the
cycle it is read, except in the cycle after a link down has withdrawn the
request in the register, when nothing is picked anyway. A place reported in
cycle n can be taken by a pick in cycle n + 2. The counts never read fewer
requests than wait in the queues, so no request is sent against either rule.
The cache asserts the rule of 24 at every send, and that fewer than 32 are
counted while a request waits in the output register. The unit testbench
plays the queues and checks in every cycle that the counted total equals the
requests it holds plus a report on its way in, through link downs and resets.

For example, VF 1 and VF 2 each have 12 requests in the queues behind their
held posted writes, so the total is 24 and their slots wait. A miss of VF 3 is
sent, which makes 25, and the next miss of VF 3 waits in its slot until its
first request has been read back or the total has dropped below 24. Misses of
VF 4 to VF 10 are sent in the same way and fill the 32. A miss of VF 11 then
waits in its slot, like every other miss, until one of the 32 has been read
back, and invalidation completions go out meanwhile. If VF 3 to VF 10 stall as
well, the 32 stay until the peer returns the posted VC 0 credits, and every
slot that waits times out as a stalled function's does.

A slot's timeout runs from the miss that took it, whether its request has been
sent or not, and uses the timeout code that its function had in that cycle. A
slot can therefore time out while its request still waits in the output
register for the transmit queues. Its waiters end at once, but the slot is not
taken by another miss until the request has left, because the send marks the
slot that the register names. The host's answer to that request then arrives
for a free slot and is logged as unexpected.

Each function holds at most 16 slots (``SLOTS_PER_FUNCTION``), so one function
that misses on every page against a slow host cannot take the slots that the
others need for their own misses. We keep a count of held slots per function,
and stage 4 only gives a new slot to a function below its cap. A miss that
finds no free slot, or whose function is at its cap, is parked in the waiter
table as having no slot. Such waiters are sent back in only when a slot is
free and their function is below its cap. Without the second condition a
capped function's waiters would loop through the pipeline and take every
other issue cycle from the ports. The waiters sit outside the pipeline, and
hits of other functions go on beside them. Answers keep their priority at
stage 0, and a slot is freed even when every lookup id is waiting, which rules
out a deadlock on the slots.

Orphaned slots count against their function until they are freed. A function
reset can free many slots in one cycle (every slot whose request was not yet
offered), while a counter takes one decrement a cycle. A freed slot therefore
stays counted until its count is given back, one slot a cycle, and can only
then be taken again. This delays the reuse of a slot by a cycle, which does
not matter against a round trip of hundreds of cycles.

When the ATS_CTL enable bit of a function is cleared, its waiting lookups are
marked disabled and go down the pipeline as failures, each logging one
translation fault, so they do not wait for their answers. A waiter that has
been marked stays marked if the bit is set again before its turn.

Invalidations go into a queue of 32 as soon as they arrive
(``fdl_atc_inval``). A walker takes the head and visits one set a cycle,
reading a set in one cycle and clearing the matching ways in the next, while
lookups go on. Every ok result is counted under the current epoch until the
packer or the queues release it. When the walk has cleared its last set the
current epoch is closed and the next one starts. The invalidation completion
leaves once no lookup stamped with the closed epoch is left in the pipeline
and the epoch's count has drained to zero. Epochs close in order, so the
cache hands the completions to the transmit queues in arrival order, and with two epoch bits at most three
closed epochs can wait for their releases. A fourth walk waits until the
oldest has drained. The queue depth of 32 counts every invalidation not yet
completed, including the one being walked and those waiting on their epoch.

Each completion is a posted TLP in the transmit queue of its own function, so
completions of one function cross the link in arrival order, while those of
different functions may pass each other there. We do not hold one function's
completion until another's has been sent, because that one may wait for the
posted credits of its own function's writes, and a function would then wait
for another function's traffic. The host matches completions by tag.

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
invalidations. An invalidation taken in the first cycle of a link down is
queued and discarded with the rest a cycle later, because the cache registers
the link down on its way in. The walk in progress runs to its last set and
closes its epoch as usual, and its completion and those of the closed epochs
that still wait are discarded instead of sent. The epoch counts are not
cleared. They drain as the queues and the DMA bridge release the old uses
(the transmit queues release every TLP they drop at link down), and a
discarded epoch leaves the closed list only when its count is zero, as a
sent one does. An epoch number is therefore never reused while an old use
still counts under it, and a late release of an old parked write cannot
drain an epoch of the new session.

The set and way counts, the number of slots, the slots per function
(``SLOTS_PER_FUNCTION``), the limit of requests in the transmit queues
(``QUEUED_LIMIT``), the lookup ids per port and the invalidation queue depth
are parameters of ``fdl_atc``. ``QUEUED_LIMIT`` must be below the port's cap
of 32, which an assertion checks. The block uses the package sizes, with a
limit of 24. The whole-cache proofs run it with four functions, two sets of
two ways, two slots (one of them per function), two lookup ids per port, an
invalidation queue of 4 and the limit of 24. Their harnesses tie the report
inputs to 0, so the proofs do not cover the counts.

Control
-------

``fdl_link_ctrl`` runs the link states, ``fdl_func_manager`` holds the
configuration space and sequences function resets, and ``fdl_err_unit`` holds
the registers, the error logs and the APB bridge.

Function manager
~~~~~~~~~~~~~~~~

The function manager takes one configuration request at a time from the
receive buffer. It registers the request, runs the access in the next cycle
and keeps the completion in a register until the transmit queues take it.

The busy vectors of every unit are ORed at the top and registered here before
any use. The reset sequencer waits on that register, and so does the
transactions pending bit of ``DEVSTS``. The receive buffer still counts a
configuration request as busy in the cycle after we take it, and our register
adds one more cycle, so a ``DEVSTS`` read waits two cycles before it runs.
Without that wait the read would see itself and bit 0 would read 1 on every
idle function. Other reads and all writes run without the wait.

The pending bit follows the units with some lag, because most of them count
their requests and drop the count a cycle after the request leaves. The
completion tracker lags the most. Its sweep visits one of the 512 tags a cycle
and keeps the functions it saw over the last full round, so a function can stay
busy there for two rounds after its last tag is freed, plus the three cycles
by which a tag allocated at the end of a round is carried into the next. From
the last cycle in which any unit holds a request or TLP of the function, bit 0
can therefore stay set for up to 1,028 cycles (1,027 in the tracker and one in
our register).

A reset that a configuration write asks for starts in the cycle after the
write's completion was taken by the transmit queues, because their ready comes
late in the cycle and only goes into a register. A reset therefore ends one
cycle later than it would if it started with the take, which costs one cycle
of the 512 that the reset bound allows beyond the completion timeout. No credit
or eligibility loop gains a cycle from this.

APB bridge
~~~~~~~~~~

``fdl_apb_bridge`` carries one APB access at a time into the core clock with a
four-phase handshake. The APB half holds the command in ``cmd_write_q``,
``cmd_addr_q``, ``cmd_wdata_q`` and ``cmd_strb_q`` and raises ``request_q``.
The core half sees the request through a two-flop synchronizer, samples the
held command without one, runs the access on the register file and raises
``ack_q`` with the response held in ``rsp_rdata_q`` and ``rsp_error_q``. The
APB half samples the response, again without a synchronizer, once the
acknowledge has crossed. After an APB reset the APB half runs an abort
handshake (``abort_q`` and ``abort_ack_q``) before it takes another access.

The held bits are safe only if they arrive within the synchronizer's depth of
the level that goes with them. A held bit is sampled at least two cycles of
the receiving clock after its level reaches the first synchronizer stage, so
every path between the clocks, the levels into the first stages included, is
bounded by one period of the receiving clock. The constraints give these
bounds in both synthesis and layout (see "Constraints" in "Synthesis and
timing"), and hold is not checked across the clocks.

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
   * - DMA read chunks
     - 2,048 tags with their generations
     - one write and one read port, four tags a word

Verification
------------

The plan, the reference model and the test list are in
``verification.rst``. The hardest units have their own testbenches under
``dv/unit``, and the block is tested back to back through a PHY model under
``dv/top``.
