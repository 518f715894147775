Design review
=============

The plan was reviewed before any RTL was written by reviewers who had no part
in it and saw only the requirements and the plan. Each row below is a case
they worked through that broke the plan, with the fix that the design now
carries. A second reading of the plan later added the rows marked R2. The last
column names the tests and runs that show the case. Every test named there is
in the test lists and off the known-failure list, and where a case has no
direct check the row says so.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - With one TLP picked a cycle, the random 64 to 512 byte mix (about 100
       bytes a TLP, read requests being 16 bytes) fills at most about 84% of
       the TLP space, and filler goes in while TLPs wait.
     - high
     - Two arbiters side by side (posted and completion heads, non-posted
       heads) and a packer that takes two chunks and one non-posted TLP a
       cycle.
     - ``flit_packer`` (filler never placed while a TLP is offered) and
       ``top_efficiency`` (99.98% and 99.95% of TLP space, with no filler
       placed while an eligible TLP waits).
   * - 2
     - An invalidation at the head of the receive posted queue waits for an
       earlier epoch whose stale read needs non-posted credits, while the
       peer's completions wait behind its posted writes. Both directions hang.
     - high
     - Invalidations leave the posted queue at once for the translation
       cache's own queue of 32.
     - ``atc_inval_burst`` (33 invalidations taken at once while their
       completions wait for unreleased uses, the last logged as
       unsupported), and ``top_ats_inv_burst`` (32 invalidations while the
       host keeps posting writes and a stale write is held behind an earlier
       strict write of its function and VC that misses, completion order
       checked). The stale request is a write held by that order, not a read
       held by exhausted credits (see the known issues).
   * - 3
     - The epoch closes when the invalidation arrives, but the walk reaches
       the stale entry's set 40 cycles later, and a DMA hitting it meanwhile
       is counted in the new epoch.
     - high
     - The epoch closes only after the walk has cleared its last set and
       every lookup that read the array before that has been counted.
     - ``atc_inval_walk`` (lookups hit the stale entry during the walk and
       the completion waits for their release), the assertions of
       ``fdl_atc_inval``, and the ``atc_inval`` formal proof of the epoch
       drain on ``fdl_atc_inval`` alone, bounded at 30 cycles. The walk and
       the stamping of lookups are not part of that proof.
       ``top_ats_inv_walk`` runs the same case between the two instances
       (83 of 96 requests used the old translation during the walk, and no
       memory TLP with a removed translation followed the completion on the
       link).
   * - 4
     - A repartition moves 32 lines from the shared pool to posted VC0 while
       every line is held, and the peer is allowed 288 lines in a 256-line
       buffer.
     - high
     - Two-phase change: shrinks hold back returns, growth comes only from
       freed space. An assertion bounds advertised and not returned credits
       by the buffer.
     - ``credit_partition``, ``top_partition_full``,
       ``top_link_down_partition``.
   * - 5
     - Link down while the receive buffer holds 154 lines behind a stalled
       WREADY. The new session advertises the full partition and the buffer
       overflows.
     - high
     - The first advertisement of a session is each allotment minus what the
       old session still holds.
     - ``credit_partition`` (session starts with TLPs still held).
       ``top_link_down_phy``, ``top_link_down_software`` and
       ``top_link_down_retrain`` (link down from the PHY, software and a
       retrain with a full receive buffer and WREADY low, the first
       advertisement staying below the buffer).
   * - 6
     - Two uncorrectable flits cause a go-back-N nak repeated in about 73
       headers, each rewinding the transmitter, until the retrain rule takes
       the link down.
     - high
     - A nak identifier that toggles with each new nak. The transmitter acts
       once per identifier, and a replay timer recovers a lost replacement.
     - ``make model`` (both replay models), ``top_replay_two_errors``,
       ``top_replay_lost_replacement``.
   * - 7
     - A VF reset frees its pending translation slot, another VF reuses slot
       and tag, and the late answer is installed as the other VF's
       translation.
     - high
     - A reset function's translation slots stay allocated and orphaned until
       their completion arrives or times out.
     - ``atc_func_reset`` (unit level) and ``top_ats_vf_reset`` (a VF reset
       with a translation outstanding, another VF missing, the late
       completion arriving).
   * - 8
     - A sweep of one tag a cycle finds the reset VF's last timed-out tag up
       to 511 cycles late, and a read still being split issues tags after the
       reset starts.
     - medium
     - The DMA bridge stops splitting a reset function's reads. The tracker
       reports the function clean from its count of held tags or once its
       completion timeout has passed since the reset began.
     - ``cpl_tracker``, ``cpl_tracker_small``, ``top_late_cpl_reset``,
       ``top_func_reset_target``.
   * - 9
     - Pick, credit compare, round robin and debit form a loop of about 3.3 ns
       against 2.083 ns.
     - high
     - Registered eligible bits per class and VC with headroom for the largest
       TLP over the picks in flight, and the debit a cycle after the pick.
     - ``make synth-fdl_tx_sched`` and ``make synth-fdl_credit_manager``
       (both meet alone). The whole block still misses the clock elsewhere:
       see the known issues.
   * - 10
     - After one uncorrectable flit at saturation about 83 flits are held. One
       port cannot take arrivals and release in the same cycle, so the
       backlog ends in go-back-N.
     - high
     - Hold buffer in two one-port banks by sequence parity, also serving as
       the elastic buffer in front of the unpacker.
     - ``checker_error_burst``, ``checker_overload``, ``top_replay_gap``,
       ``top_replay_middle_flit``.
   * - 11
     - Each TLP start is the previous start plus its length, so eight starts
       chain across 4.5 cycles and into the next flit.
     - medium
     - The flit header carries the first TLP start, and lengths are decoded at
       every DW position in parallel.
     - ``unpacker_mix``, ``unpacker_tiny_tlps``.
   * - 12
     - At about 1.3 TLPs a cycle over the 180-cycle credit loop, 232 receive
       headers are in flight, so 256 leaves no margin.
     - medium
     - The receive buffer holds 384 headers.
     - ``top_efficiency`` fills 99.98% of TLP space, so header credits did
       not hold the link back. No test reads the header credits directly.
   * - R2-1
     - A translation completion crosses an invalidation of its function. The
       plan still uses it for the request that asked for it, so a DMA lands
       in a page the host has already given away.
     - high
     - A translation whose request was issued before an invalidation of its
       function is discarded, the requests waiting on it send a new
       translation request, and no later miss merges into the old one.
     - ``atc_inval_overtake`` (unit level) and ``top_ats_inv_overtake``
       (the held completion arrives after the invalidation, and a second
       translation request is seen).
   * - R2-2
     - A late completion arrives after its orphaned tag was timed out and
       reused by a new read of the same length, and is returned as the new
       read's data.
     - high
     - A 4-bit tag generation in the request header, changed at each reuse
       and echoed in the completion. A mismatch is dropped as unexpected.
     - ``cpl_tracker`` (late completions to reused tags),
       ``top_late_cpl_timeout``, ``top_late_cpl_reset``.
   * - R2-3
     - A read held without a tag and later reads with the same ARID but other
       functions take all 512 tags, whose data cannot be returned before the
       held read. All DMA reads stop.
     - high
     - Every piece of a read takes its tag when the read is accepted, before
       its translation, so tags follow acceptance order within each ARID. A
       read that misses holds back only its own requests. Later reads of any
       ARID are sent, and the tracker holds their R beats behind the miss's.
     - ``cpl_tracker`` (per-ID order with shared ARIDs across functions),
       ``dma_held_arid`` and ``dma_read_pass_miss`` (DMA bridge unit) and
       ``top_ats_shared_arid`` (shared ARIDs across functions with one held
       miss).
   * - R2-4
     - DMA read data overtakes an earlier host write that waits in the
       receive buffer behind a stalled AXI manager, so the accelerator sees a
       flag before its data.
     - high
     - Completions carry a per-VC posted ticket from the unpacker, and the
       tracker returns data only when the posted TLPs before it have
       finished.
     - ``cpl_tracker`` (ticket hold), ``inbound_normal``.
   * - R2-5
     - A function reset started by a configuration write purges that write's
       completion and the UR completions made during the reset.
     - high
     - A function reset purges posted and non-posted TLPs but never
       completions.
     - ``tx_queues_order``, ``tx_queues_order_64``, and
       ``top_func_reset_shared`` (the completion of the write that starts
       the reset is sent, and the reset ends within its bound while both
       memories stall writes).
   * - R2-6
     - A partition change that shrinks an idle class never takes effect,
       because there are no returns to hold back.
     - medium
     - A reclaim exchange in the credit update field: the peer gives up
       unused credits and confirms before the space is advertised elsewhere.
     - ``credit_partition`` (reclaim of an idle class),
       ``top_partition_idle_shrink``.

DMA write parking
-----------------

The documents of the DMA write parking were read later by a reviewer who had
no part in it and saw only the requirements, the architecture and the
interface description. Where the RTL already did the right thing, only the
documents were corrected. These rows were found against the parking
ring, which the redesign below replaced with out-of-order freeing.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - P-1
     - The documents do not say that a write leaves, and its B response goes,
       only after its last W beat is in. A manager could expect an SLVERR for
       a blocked write before it has sent the data.
     - high
     - None needed in the RTL. A write is picked only once it is filled, on
       every path (normal, function in reset, contained, link down, failed
       translation, unsupported shape), and B follows the pick. The
       architecture and interface documents now state the rule.
     - Every test of the DMA bridge testbench checks that each B response
       comes after the last W beat of its write, among them ``dma_faults``,
       ``dma_func_reset``, ``dma_park_reset`` and ``dma_park_link_down``.
       Picking a write of unsupported shape before its beats are in makes
       ``dma_faults`` fail.
   * - P-2
     - A write of VF 3 waits in the lookup queue for one of the 32 lookup ids
       behind 32 misses of VF 2 that the host never answers. A reset of VF 3
       stays busy until those translations time out, far past its bound.
     - high
     - Already fixed in the RTL before the review. A reset marks every
       unpicked write of its function to fail, including those waiting for
       a lookup id, and such a write stops counting as busy and fails in its
       turn. The documents describe it.
     - ``dma_reset_write_behind_vf`` (this case, VF 3 stops counting as busy
       one cycle into its reset and its write fails after the misses are
       answered), ``dma_reset_write_behind`` (the same with misses of two
       functions), ``top_func_reset_ats``.
   * - P-3
     - Link down is checked only at pick. A write parked with a translation
       from before a link down, behind a strict write of its function and VC
       that looks up after link up, leaves in the new link session with the
       old translation.
     - medium
     - At link down every unpicked write entry, including those in the
       lookup queue and the registered AW, is marked to fail and fails at
       pick whatever the link state is by then. Waiting reads were already
       marked by the read table.
     - ``dma_link_stale`` (fails without the mark), the ``LinkLossMarked``
       and ``LinkLostFails`` assertions, ``top_link_down``.
   * - P-4
     - An order pointer (same function and VC, or same AWID) can name an
       entry that was freed and reused, so two entries wait on each other.
     - medium
     - None needed in the RTL. Entries are freed in ring order and only
       after they have settled and sent B, and every wait on a freed entry
       clears in the cycle it is freed, so a freed target counts as settled
       and B-sent. The architecture document states the rule.
     - ``dma_table_wrap`` (500 short writes of three functions on two AWIDs
       wrap the table while a miss holds it).
   * - P-5
     - A burst of unsupported shape reserves no lines and could read lines it
       does not own when it is picked.
     - low
     - None needed in the RTL. Such a burst is sent down the stages as one
       empty beat and reads nothing. The list of writes blocked at pick in
       the architecture document now names it.
     - ``dma_faults``, the ``BadShapeReadsNothing`` assertion.
   * - P-6
     - The 128-entry write table, not the 512-line ring, limits short writes
       behind a miss, and the sizing text understates the translation round
       trip.
     - medium
     - No RTL change. The figures are corrected (about 343 cycles, about 397
       with a saturated link, break-even about 2.7 lines a write) and the
       limit is listed as a weakness in the known issues.
     - ``top_ats_short_writes_behind_miss`` checks order, completion and
       the other function's limits while 63 short writes wait behind a miss,
       and prints the stall. The miss took 273 cycles from AW to B on an
       idle link and 300 with host writes filling 84% of the TLP space in
       the direction of the answer, and the short writes waited as long.
   * - P-7
     - Lookups that join an outstanding miss each hold one of the 32 lookup
       ids, so 32 writes to one missing page take every id and a hit of
       another function waits a round trip.
     - medium
     - No redesign now. The documents state it and the known issues list it
       as a weakness with its figure.
     - ``top_ats_one_page_misses`` (one translation request for the 32
       writes, another function's hits finish while the answer is held,
       and the writes land in AW order).

Receive path changes
--------------------

These rows come from a later reading of three receive-path changes (the
cut-off mark of a request TLP open at link down, the second completion lane of
the unpacker and the tracker, and the drop of invalidations held in the
receive buffer across a link down) by a reviewer who saw only the
requirements, the architecture and the interface description. Where the RTL
already did the right thing, only the documents were corrected.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - L-1
     - A 512-byte posted write on VC0 is cut after two of its four lines and
       waits behind a write that the memory does not take. If the next
       session started from 24 - 2 lines and the write then gave back four,
       the posted VC0 counter would promise 26 lines against 24 (past 256 in
       all with ``sh`` set). The interface said instead that a cut TLP
       returns nothing, which would lose its credits for the session.
     - high
     - None needed in the RTL. The receive buffer takes the credits of the
       whole TLP when its first beat enters and returns exactly those, to
       the counter that ``sh`` names, when it drops the cut TLP, and the new
       session subtracts what is held in the cycle the link leaves Down. The
       interface (Malformed TLPs, Credits, Errors) and the architecture now
       say so.
     - ``inbound_linkdown_cut`` and ``inbound_lanes_linkdown_cut`` (every
       TLP, cut ones included, is freed once with the lines its length
       covers). ``top_rx_cut_link_down`` cuts host writes in six link downs
       under the ``DataCreditsWithinBuffer`` assertion, which fails when the
       sender's credits and the receiver's held credits pass the buffer.
   * - L-2
     - The rewrite of a cut record meets the header-store read of a queue
       head in the same bank (case A), or both lanes close in one cycle and
       two rewrites hit one bank (case B). A lost cut mark leaves the engine
       waiting for lines that never come, and the VC's queue hangs.
     - high
     - None needed in the RTL. The bank of the rewrite is marked as written in
       the rewrite cycle, so no queue head is read from it, and lanes close
       one a cycle, lane 0 first, with the slot and line count kept per lane.
       An open record is never read. The architecture now says so.
     - ``inbound_lanes_linkdown_cut`` (the link goes down with both lanes
       open where the traffic allows),
       ``top_rx_cut_link_down``, and the ``PatchAlone``, ``ReadAvoidsWrite``
       and ``OneWritePerBank`` assertions of ``fdl_rx_hdr_store`` and
       ``CutShort`` of ``fdl_rx_engine``.
   * - L-3
     - The second-lane intake was described with only a copy of each tag's
       function. A late Cpl UR on lane 2 after a function reset (case A), one
       of an older generation to a tag reused after a link down (case B), or
       one in the cycle that a reset, link down or timeout answers its tag
       (case C) would end a read a second time or end the wrong read.
     - high
     - None needed in the RTL. Lane 2 checks the same tag state as lane 1
       (allocated, outstanding, generation, requester function), and a read
       is answered once through its tag's ready bit, whichever event sets
       it, so a late match only frees the tag. The architecture and the
       interface (Tags) now say so.
     - ``cpl_tracker_bare_late`` and ``cpl_tracker_small_bare_late`` send
       the completions of reads orphaned by a function reset, of reads open
       at a link down and of timed-out reads (many to reused tags) on the
       second port, and check every R beat, and the error counts except
       after the link down. Taking the generation out of the lane-2 match
       makes ``cpl_tracker_bare_late`` fail. No test aims at case C.
   * - L-4
     - In session 2, lane 1 carries a stale CplD for tag 7 of generation g and
       lane 2 a Cpl UR for tag 7 of generation g+1 in the same cycle. If lane
       1 won the tie without matching, both would be dropped and the read
       would wait for its timeout. A duplicate one or two cycles behind a
       lane-1 CplD could also end the read again.
     - medium
     - None needed in the RTL. Lane 2 loses only to a lane-1 completion that
       matched, or is still open, for the same tag, and each intake leaves out
       a tag that the other ended in the cycle before. The architecture and
       the interface (Tags) now say so.
     - ``cpl_tracker_bare_late`` and ``cpl_tracker_bare`` (two completions in
       one cycle on many cycles) and the ``OneEndPerTag`` assertion. No test
       builds the exact stale-pair case of the row.
   * - L-5
     - The link goes down at cycle t while lane 1's FIFO holds an invalidation
       for function 3, tag 9, paired with a line of an open write on lane 0.
       After a short link down it is allocated, handed to the cache after
       the cache has discarded its queue, walked in the new session and
       completed there, where the host may have reused tag 9.
     - high
     - Fixed in the receive buffer. Allocation counts the pairs in the lane
       FIFOs at the end of every link-down cycle and drops an invalidation
       of those pairs, and link down empties the FIFO toward the cache. The
       cache already ignores its input while it sees the link down and
       discards its queue, its walk and its waiting completions, and the
       transmit queues withdraw an invalidation completion at link down.
     - ``inbound_linkdown_inv`` (a link down of four cycles while an
       invalidation waits on the port, held until two cycles after it, and
       every invalidation of the old session checked against the port),
       which fails without the fix, and the ``NoOldInvalidation`` and
       ``OldPairsQueued`` assertions of ``fdl_rx_alloc``.
   * - L-6
     - Lane 2 logs on an error source of its own, and which lane a Cpl takes
       depends on whether lane 1 is busy, so the same stimulus could log
       differently.
     - low
     - None needed in the RTL. Both intakes log the same code for the same
       completion, and the first intake's source comes first in the error
       log, so in a same-cycle pair the first lane's header is kept. The
       architecture now says so.
     - ``cpl_tracker_bare`` and ``cpl_tracker_bare_late`` count the error
       codes of both ports together against the expected ones.

Retrain and cut-off rules
-------------------------

These rows come from a reading of the retrain after an overfull flit and the
logging of TLPs cut off at a link down, by a reviewer who saw only the
requirements, the architecture and the interface description. The RTL already
behaved as the fixed documents describe, so only the documents changed. The
one exception is the first credit updates of a session in T-3, which its test
found short and which were then fixed in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - T-1
     - The flit of eleven one-DW writes is taken, its first eight writes
       reach the receive buffer and the link drops. The cut-off definition
       made writes 9 to 11 cut off (three logs, +3 on id 13), while the
       overfull rule logs the flit once (+1 on id 12).
     - medium
     - Documents only. The start finder lists eight starts at most, so the
       RTL never cuts or logs a TLP after the eighth. The cut-off definition
       now leaves those TLPs out.
     - ``unpacker_overfull_cut_decode``, ``unpacker_overfull_cut_wait``
   * - T-2
     - The link drops while an overfull flit waits for its own TLPs, or
       while a second overfull flit waits after the first one's request. A
       request raised after the drain would retrain the next session.
       Read literally, the wait could also never end after a drain.
     - medium
     - Documents only. A link down already clears the wait and the request
       while the count still to log survives, a flit that enters the window
       during the drain sets no wait, and link control takes a request only
       in Init and Up. The wait is now stated as the window and the pair
       queue being empty.
     - ``unpacker_overfull_cut_wait``, ``unpacker_overfull_twice_cut``
       (both fail with the clear of the wait at link down removed)
   * - T-3
     - Eight 64-byte posted writes of an overfull flit are still in the
       receive buffer at the link down. The overfull rule said credits
       start from their initial values, which lets a testbench expect 48
       headers and 24 lines instead of 40 and 16.
     - low
     - The overfull rule now refers to "Credits", which subtracts what the
       old session's TLPs still hold. A receive counter is sent in a new
       session only after its first raise, so its first update already
       carries that value.
     - ``top_retrain_held_credits`` holds eight one-DW writes of an
       overfull flit behind a stalled memory across the retrain. Posted VC0
       comes short by as many headers as lines (5 of each in its run),
       the host fills the new session's credits while the writes are still
       held, and every write lands once. ``top_rx_too_many_starts``
       checks the whole partitions after a retrain that found the receive
       buffer empty.
   * - T-4
     - Software cannot tell an overfull flit from a cut TLP with a split
       header in ``GLOBAL_ERR_STATUS``, and id 12 counts both overfull flits
       and malformed TLPs.
     - low
     - None in the RTL. A status code of its own would change the error
       unit, the register map and the header file for an event that only a
       broken peer causes. The interface description states the limit and
       the known issues list it.
     - None, because nothing changed that a test could see. The limit is
       stated in the interface description.

DMA bridge redesign
-------------------

The documents of the DMA bridge redesign (write entries and parked lines freed
out of order, per-function limits, read tags taken at acceptance, request
fields in RAM) were read before the RTL was finished by a reviewer who had no
part in them and saw only the requirements, the architecture and the interface
description. Rows D-4 and D-8 were taken up in the translation cache.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - D-1
     - VF 9 misses with AWID 4 while the PF streams 64-byte writes on AWID 4.
       Each PF entry waits for its B response, which waits behind the miss,
       so after 64 writes the PF is at its entry limit and its next AW holds
       AWREADY low for every function until the miss answers.
     - high
     - None in the RTL. AXI orders B per ID, so a write that shares its AWID
       with a miss keeps its entry until the miss has its B response. The
       interface description now says so, and the architecture tells
       functions that must not wait for each other to use AXI IDs of their
       own. A separate B-order store that frees the entry earlier was not
       built.
     - ``top_ats_slow_vf_shared_ids`` (order and completion checked, figure
       printed)
   * - D-2
     - The per-function tag limit counts only tags of reads not yet sent. A
       function whose misses all come back at once sends 256 pieces, takes
       256 more tags and ends up holding nearly all 512 while its data drains.
     - medium
     - None. The limit of 256 covers unsent tags only. Tags of sent reads
       that wait on R behind a miss have no per-function limit, which the
       known issues list.
     - ``top_dma_function_limits`` covers the limit of unsent tags
   * - D-3
     - With a host answering in 400 cycles, the lookup ids, not the entries,
       bound the missing function, and the figures given for the entries did
       not hold. Above the rate its translations can be served, its entries
       fill and its AW or AR at the limit holds the channel for every
       function.
     - medium
     - Documents corrected. The architecture now states that the cache's
       slots serve a function that misses every translation at most 32 misses
       a round trip, and that a manager that offers it more brings it to its
       limit, where AXI's single AW and AR channels stop every function.
     - ``top_ats_slow_vf`` shows it and fails (known issues)
   * - D-4
     - One function missing on distinct pages takes all 32 translation
       request slots, so another function's first miss waits a slow-host
       round trip for a slot.
     - medium
     - At most 16 request slots per function, orphans included. A miss over
       the cap waits outside the lookup pipeline, and hits go on.
     - ``atc_slot_cap``
   * - D-5
     - Every per-function limit is half or more of its pool, so two
       functions that miss every translation together take every entry,
       line and lookup id and stop the others.
     - medium
     - None. The limits protect the other functions against one function's
       misses, which is what the requirements ask. Two or more such
       functions can still fill a pool, which the known issues list.
     - None, because the case is a stall that the design keeps by choice,
       and a test of it could only show the stall.
   * - D-6
     - An invalidation of a page that a parked write holds waits for that
       write, which waits behind an earlier strict write of its function that
       misses. Invalidation completions leave in arrival order, so the
       completions of other functions wait behind it.
     - medium
     - None. A parked write keeps its translation and holds the epoch until
       it leaves. Giving the epoch back and looking up again was not built.
       The known issues list it.
     - ``dma_epoch_parked`` (the epoch is held and released once)
   * - D-7
     - A write marked to fail by a reset or a link down can still wait for,
       and make, a lookup, which after link up sends a translation request
       into the new session.
     - low
     - None in the RTL. The write fails when it is picked whatever its lookup
       returns. The known issues list the lookup it may still make.
     - ``top_ats_marked_lookup_link_down`` (every write of the function
       fails with SLVERR and sends nothing). In its run the waiting write
       made no translation request in either session, so the request into
       the new session was not reached
   * - D-8
     - After a function reset, a new miss to a page whose request the reset
       orphaned joins that request.
     - medium
     - Documents only. Orphaned and crossed requests are never joined, which
       the interface description now states.
     - ``atc_reset_rejoin``
   * - D-9
     - The write limits were sized for a round trip of 343 cycles and the
       read limits for 620.
     - low
     - Documents only. Both sides now give the round trip they were sized
       for, and the architecture gives both figures.
     - None, because only the documents changed. The limits themselves are
       tested by ``top_dma_function_limits``.

Credit start, malformed credits, invalidation order and lookup picks
--------------------------------------------------------------------

These rows come from a reading of later changes to the architecture and the
interface description (the first credit updates of a session and after a
partition change, the credits of a malformed TLP taken in Init, the order of
invalidation completions of different functions, and the lookup picks of the
DMA bridge) by a reviewer who had no part in them and saw only the
requirements and the two documents. The RTL already did what rows V-1 and V-3
ask, so only the documents changed.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - V-1
     - A function holds 22 read lookup ids and its entries are picked in
       three cycles running. If each entry's copy of the limit bit were taken
       from the registered count, it would lag the picks by two cycles and the
       function would hold 25 ids.
     - medium
     - Documents only. The copies are written from the count with the pick
       in flight added, so only the pick of the cycle before is unseen, and
       the bit is set one id short of 24.
     - The ``LookupsWithinLimit`` assertion in every test with DMA reads,
       ``dma_read_limits``, ``top_dma_function_limits``.
   * - V-2
     - VF 5's invalidation waits for a parked write behind a missing strict
       write, and VF 7's invalidation, with no traffic of its own, is handed
       over after it. The text said each completion waits only for its own
       function's traffic.
     - medium
     - Documents only. The interface now says that the cache hands
       completions over in arrival order once every use of their epoch or an
       earlier one is released, whatever its function, and that only the
       transmit queues let a later function's completion pass.
     - ``top_ats_inv_traffic``, ``top_ats_four_state`` (completion order
       checked per function).
   * - V-3
     - A link down of two cycles cuts six TLPs whose drop runs on into Init.
       If their credits were returned, posted VC0 would be advertised six
       headers and six lines over its allotment.
     - medium
     - Documents only. A cut drop returns no credits whatever the link state,
       and the interface now says so next to the Init rule.
     - ``top_malformed_in_init``, ``top_link_down_cut_off``,
       ``top_rx_cut_link_down``.
   * - V-4
     - A partition that shrinks posted VC0 is committed while the link is
       Down. Whether the next session starts from the old or the new one was
       not stated.
     - low
     - Documents only. A partition committed in Down applies at once.
     - ``top_partition_commit_down`` (posted VC0 shrunk to 16 headers and
       12 lines in Down, every counter first sent at the new partition in the
       next session, and no limit above it while the dev memory holds every
       host write).
   * - V-5
     - The peer's reclaim request arrives during a turn that takes every
       header, and the confirmation and the turn both want the header.
     - low
     - Documents only. The confirmation goes first and lengthens the turn
       by a header.
     - ``credit_partition`` (reclaim during a partition change) and
       ``top_reclaim_opening_turn`` (a request from the PHY model reaches the
       dev 2, 8 and 15 cycles into its opening turn. In the first two rounds
       the confirmation went inside the turn, which still sent the ten
       counters in order at their allotments and took 13 headers instead of
       12). The request cannot come from the host instance, because the block
       asks only once it is Up (see the known issues).
   * - V-6
     - The cycles of the session's first turn count inside the block and
       depend on where the slots fall, not on what is seen at the port.
     - low
     - Documents only. The interface says where the cycles are counted and
       that a slot can move an update by a cycle.
     - ``top_retrain_held_credits`` (first update of every counter).
   * - V-7
     - An invalidation completion already in the function's posted queue
       meets a reset of that function, and whether it is sent was not stated.
     - low
     - Documents only. It is a posted TLP of the function and is dropped
       with the others if it has not left.
     - ``top_inv_cpl_func_reset`` (VF 2 reset while its completion and
       those of functions 0 and 1 wait for posted VC0 credits that the host
       holds back. The reset ends within its bound with the credits still
       held, VF 2's completion is never sent, and the three others follow in
       arrival order per function once the credits return).

Packer placement and the read splitter's reset mark
----------------------------------------------------

These rows come from a reading of the packer's rule for a non-posted TLP
against posted chunks already waiting, and of the read splitter's reset mark,
by a reviewer who had no part in them and saw only the requirements and the
architecture. The reviewer worked cases cycle by cycle (a posted write whose
header the packer takes while two flits wait, a read of its function and VC
one or two cycles later, completions, relaxed writes, link down and replays
around them, and resets and link downs around queued and half-split reads).
Where the RTL already did what the row asks, only the architecture changed and
the row names the assertion and test that show it. Rows Q-7, Q-8 and Q-9 were
faults in the RTL, fixed with a test that fails on the RTL before the fix.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - Q-1
     - A strict write of function 3 VC0 waits on posted credits, and a
       completion of function 3 commits behind it. Completions are never
       held by credits, and the plan ordered only non-posted heads against
       posted TLPs, so the completion could leave first.
     - high
     - Documents only. A completion head carries the posted sequence number
       as a ticket, like a non-posted head, and is eligible only when no
       earlier posted TLP of its function and VC is queued.
     - ``CplAfterPosted`` assertion, ``tx_queues_order`` (an 800-cycle phase
       with posted and non-posted credits closed), ``top_order_completions``
   * - Q-2
     - A non-posted queue picked again in the next cycle takes its pointer
       from the link read of the first pick, so its order check was computed
       for the previous head, and a write committed between the two reads
       could be passed.
     - high
     - Documents only. The pick in the next cycle is allowed only while both
       posted queues of the function and VC are empty and no posted TLP is
       between pick and packer. Otherwise the new head waits for its own
       check.
     - ``NpAfterPosted`` assertion, ``tx_queues_order``
   * - Q-3
     - Strict and relaxed writes sit in separate queues, so a strict write
       could leave before an earlier relaxed write of its function and VC.
     - medium
     - Documents only. The strict head waits for any earlier relaxed head.
     - ``StrictInOrder`` assertion, ``tx_queues_order``,
       ``top_order_write_read``
   * - Q-4
     - A read arrives while lines 2 and 3 of a 4-line write are the posted
       chunks of the cycle, which hold no TLP boundary.
     - medium
     - Documents only. A non-posted TLP goes in only after a chunk that ends
       a TLP, so it waits for line 4.
     - ``a_np_at_boundary`` assertion and ``c_np_waits_mid_tlp`` cover in
       the packer, ``flit_packer``, ``flit_packer_seed5``
   * - Q-5
     - A function reset purges the function while the packer holds the
       header and first line of its write. If the rest were dropped, the flit
       would claim lines that never come.
     - high
     - Documents only. The purge is decided at the pick, and the streamer
       drops only TLPs that have not started.
     - ``PurgeOnlyUnstarted`` and ``StartedNeedsLinkDown`` assertions,
       ``tx_queues_order`` (reset phase)
   * - Q-6
     - Finished and partly filled flits in the packer at link down could
       carry TLPs of the old session into the new one.
     - medium
     - Documents only. Link down clears the lane registers and the ring,
       and the translation uses in the ring were released when placed.
     - ``a_down_empties`` assertion, ``flit_packer`` (link-down phase)
   * - Q-7
     - A link down of one cycle left the rest of a cut TLP in the chunk
       streamer's output stage, and it reached the packer in the next
       session.
     - high
     - The streamer takes link down from a register and drains its output
       stage a cycle longer.
     - ``tx_queues_link_blips`` (fails on the RTL before the fix with a TLP
       that does not start with a header chunk)
   * - Q-8
     - Reads waiting in the splitter's queue of two were marked only by a
       function reset, and the sender's one-bit session stamp repeats after
       two link downs, so a read taken in one session could be sent two
       sessions later.
     - medium
     - A link down, containment or a cleared bus master enable marks the
       queued reads as a reset does, and the sender keeps a session count in
       place of the bit.
     - ``dma_read_link_queued``, ``dma_read_link_twice`` (each fails on the
       RTL before the fix)
   * - Q-9
     - A piece judged sent as its function's reset starts waits in the
       sender's output queue behind other functions' pieces. Marked entries
       stopped counting busy, so the reset could end first and the read then
       leave with a translation from before it.
     - medium
     - Requests in the sender's output queue keep their function busy.
     - ``RequestKeepsBusy`` assertion, ``dma_read_reset_port`` (fails on
       the RTL before the fix)
   * - Q-10
     - An entry marked while it is still being split could be picked for
       sending before its last piece is cut.
     - high
     - Documents only. The send pick takes only entries whose last piece is
       cut.
     - ``SendPickAfterSplit`` assertion, ``dma_func_reset``
   * - Q-11
     - A lookup of an entry marked before its lookup went out reaches the
       cache after the function's waiting lookups were failed.
     - low
     - Documents only. The late lookup finds its function in reset, or
       translation off once the reset ends, and opens no slot.
     - ``SlotOnlyForLiveFunction`` assertion. No directed test, because the
       cycle in which the lookup leaves cannot be chosen from the ports.
   * - Q-12
     - An AR taken in the cycle a reset starts, or a read moving to the
       splitter's head in that cycle, escapes both the check at acceptance
       and the mark. A marked head read waits for the function's limits.
     - low
     - Documents only. Acceptance, the queue mark, the check at the head and
       the table mark cover every cycle, the sender uses the entry's mark,
       and a failed head takes its tag without the limit checks.
     - ``FailSkipsLimits`` assertion, ``dma_read_marked_at_limit``, and the
       DMA testbench's check that no piece of a read taken before a reset is
       sent after it

The DMA write table's intake
----------------------------

These rows come from a paper reading, against the requirements and the
architecture text alone, of a change to the DMA write table: a flag that marks
an AW which a reset meets while it waits in the intake register. The flag is
not in the RTL, because the bridge with it missed the clock
(``doc/known_issues.rst``). Four of the five cases concern marks, counts and
grants that the RTL has without the flag, and none of them was a fault there.
The architecture now describes them, and every row but W-2 names a directed
test that drives the case and passes in both simulators.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - W-1
     - An AW accepted in the last cycle of its function's reset, or one that
       takes its entry in the first cycle of a short reset, escapes every
       mark and writes after the reset.
     - high
     - No fault. The AW is marked at acceptance (``aw_in_reset_q``), and the
       second stage ORs that mark with the in-reset bit of the take's cycle
       and of its own cycle. Plan text added.
     - ``dma_reset_edge_last``, ``dma_reset_edge_first`` (resets of 1 to 4
       cycles placed on the acceptance and on the take, with and without
       the AW waiting for an entry)
   * - W-2
     - The register takes the next AW in the cycle that a flagged AW takes
       its entry, which clears the flag before a second stage that samples
       it a cycle later, or passes it to the next AW.
     - low
     - Concerns the flag, which is not in the RTL. An AW that a reset meets
       while it waits is a known issue. ``dma_reset_intake`` and
       ``dma_reset_intake_others`` drive that case and fail, as listed.
     - none that passes, for the reason given
   * - W-3
     - Two AWs of one function in consecutive cycles, with the function one
       entry or one burst below its limit, both read a count without the
       first, so the function goes over its entry or block limit.
     - medium
     - No fault. The entry count and the block count add a take in its own
       cycle, and the room flags are registered from those sums. Plan text
       added.
     - ``dma_entry_limit_pair``, ``dma_block_limit_pair``
   * - W-4
     - A grant while the pick FIFO is full is passed to the strict successor,
       which is then picked first, and the same for a B grant while the B
       register is full.
     - high
     - No fault. Only a pick (grant and room) or a B register load is
       passed along. Plan text added.
     - ``StrictInOrder`` assertion, ``dma_pick_full_order`` (one address per
       function with the write port and B held)
   * - W-5
     - A link down does not mark an AW waiting in the intake register with
       the table full, so it is written in the next link session.
     - low
     - No fault. ``aw_link_lost_q`` is set in every cycle that the AW waits
       while the link is down, and the second stage carries it into the
       entry. Plan text added.
     - ``dma_intake_link_full``

Link sessions, store room, flit placement and status reads
----------------------------------------------------------

These rows come from a reading of five changes to the architecture by a
reviewer who had no part in them and saw only the requirements, the
architecture and the interface description: the transmit queues' drop of
everything a link down finds in them and the read hold of posted picks, the
posted room of the transmit stores and the DMA write pick's gate, the credit
transmitter's reclaim drain and confirmation, the packer's three-flit rule, and
the DEVSTS read and clock crossing bounds. Rows marked open are in
``doc/known_issues.rst``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S-1
     - A queue holds one unpicked write, the link goes down for one cycle and
       that cycle's pick takes it. If the stale count loads the unpicked
       entries before the pick, it stays at 1 after the link down and the
       first write of the new session is purged. An enqueue in the last link
       down cycle that the load misses is sent in the new session.
     - high
     - No fault. The count loads the value after the cycle's picks and
       enqueues, in every link down cycle and the cycle after. Plan text
       added, and ``StaleLoadExact`` and ``StaleWithinCount`` assert it.
     - ``tx_queues_link_down_edges`` (180 link downs of 1 to 8 cycles, every
       TLP taken after the last link down cycle must leave and none before),
       ``tx_queues_short_link_downs``, ``top_session_phy_blip``
   * - S-2
     - A read whose function streams posted writes on its VC holds back those
       writes. If the hold stays on while the VC's non-posted credits are
       closed, posted writes wait behind a non-posted TLP. If it drops, round
       robin lets other functions' reads take the credits each time and the
       read starves.
     - high
     - The hold applies only while the non-posted credit bit is set
       (``HoldNeedsCredit``), its wait keeps counting through credit gaps, a
       read that has waited three ticks goes first in the non-posted arbiter
       (``HeldReadWins``), and the other reads of the VC wait while it is
       held.
     - ``tx_queues_reads_behind_rivals``, ``tx_queues_reads_behind_writes``,
       ``top_session_read_behind_writes``,
       ``top_session_read_behind_relaxed``
   * - S-3
     - With posted VC0 credits held, the host keeps reads of the held
       function's BAR outstanding. Their completions wait behind its writes
       and fill the room left to completions, so every function's completions
       and a reset begun by a CfgWr wait.
     - high
     - Open. Bounding completions in the store needs the AXI manager to stop
       taking a function's host requests while many of its completions are
       queued.
     - none
   * - S-4
     - With posted credits held, one function's DMA reads behind its writes
       fill the 256-header non-posted store, and every function's DMA reads
       stop at the in-order read port.
     - medium
     - Open. Needs a per-function cap of non-posted headers at the read
       sender.
     - none
   * - S-5
     - With the non-posted store full, a translation request in misc slot 1
       waits for a header, a configuration completion in slot 2 waits behind
       it, and configuration requests of every function stop.
     - high
     - Open. Needs a header kept for each misc port, or misc slots that leave
       out of order across classes.
     - none
   * - S-6
     - ``msg_tx`` is in order, so a posted TLP at a VC's misc posted limit
       holds every later TLP of the port.
     - medium
     - Open, listed.
     - none
   * - S-7
     - Gated DMA writes of a VC whose credits are held fill the write table,
       and AW stops for every function, VC1 writes included.
     - medium
     - Open, listed. AXI has one AW channel.
     - none
   * - S-8
     - A function is reset while its VC sits at the write pick's open limit.
       Its writes, marked to fail, are never picked, so their SLVERR
       responses never come and the function stays busy.
     - medium
     - Writes whose function is in reset, met by a link down or bad pass the
       gate, because they send no lines. Writes that fail at the pick for
       other reasons (a failed translation, a contained function, bus
       mastering off) still wait for the VC to open, and are listed.
     - ``dma_reset_closed_vc`` (fails on the RTL before the fix),
       ``top_iso_posted_hold``
   * - S-9
     - A link down three cycles after a reclaim request reaches the credit
       transmitter lowers the limit in the next session and sends the old
       confirmation in its Init.
     - medium
     - No fault. The session clear drops the exchange and the pending
       confirmation in every Down cycle, so neither the lowering nor the
       confirmation can follow. The drain counter is now cleared too. A debit
       of a pick made before a link down could land in the next session's
       counters, and debits are now taken only once the session has lasted
       two cycles.
     - ``credit_reclaim_link_down``, ``credit_debit_link_down``,
       ``credit_conf_link_down``, ``top_session_reclaim_link_down``
   * - S-10
     - The three-flit rule places filler while a TLP is offered, which the
       specification's packing rule did not allow, and a completion held in a
       port register at a short link down was described as both sent and
       dropped.
     - low
     - The interface now states the three-flit and eight-start exceptions to
       the filler rule, and that a TLP counts as taken when its header is
       taken.
     - ``flit_packer_dma512``, ``top_straddle_write_512``, the link
       monitor's three-flit check in every top-level test,
       ``tx_queues_link_down_edges``
   * - S-11
     - An asynchronous APB reset changes the bridge's held command while the
       core samples it, and a core reset its held response.
     - medium
     - No fault. The held command (``cmd_*_q``) and the held response
       (``rsp_rdata_q``, ``rsp_error_q``) are flops without a reset, so a
       reset of their own side leaves them as they are while the other side
       samples them.
     - none, by reading ``fdl_apb_bridge``

Completion shares and held requests
-----------------------------------

These rows come from a reading of the completion shares, the held requests of
the receive buffer, the non-posted shares of DMA reads, the misc ports' counts
and the lower DMA write limits, by a reviewer who had no part in them and saw
only the requirements and the architecture. The reviewer worked the three
faults that the change was made for through the text. The host's reads of the
PF and VF 2 and its configuration write to VF 3 on VC 1 go through while VF 1's
completions wait, the PF's DMA reads go through while VF 1's and VF 2's wait,
and a configuration completion never waits in a misc slot behind a non-posted
TLP. The configuration write on VC 0 fails as H-1 shows. Rows marked open are
in ``doc/known_issues.rst``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - H-1
     - Held requests keep their non-posted credits. With 48 non-posted VC 0
       headers and no shared pool, the host that keeps 256 reads of VF 1 open
       has 48 dispatched and 48 held once its credits are gone, and a
       configuration write or a read of another function on VC 0 then waits
       in the host.
     - high
     - Open. Handing a held request's credit back early needs header room
       that the partition does not advertise, and the partition registers
       keep none. Requests that reach the block on either VC go past the held
       ones.
     - ``top_held_vc0_cfg`` (the host's credits short by exactly the reads
       held)
   * - H-2
     - A function whose completions fill its share behind posted TLPs that
       the peer holds cannot be reset, because its function-reset write is
       held for the share and only the reset would purge those posted TLPs.
     - high
     - A configuration write that sets the function-reset bit of ``DEVCTL``
       is marked ``flr`` on entry and checked against a total of 136 alone.
       The stores keep 136 + 8 units for completions, so the DMA write
       limits are 132 and 236 lines at the pick.
     - ``top_held_reset``, ``inbound_share_flr``
   * - H-3
     - A request that comes back from its list waits in its VC queue behind
       a read that the memory does not take. A reset of its function, or a
       link down, meets it there, and with the held bits alone it would be
       carried out after the reset or answered in the new session.
     - high
     - A request that comes back takes a new record number and counts in
       its VC's link-down count again, so the usual rules judge it from then
       on.
     - ``inbound_share_restamp_reset``, ``inbound_share_restamp_down``
   * - H-4
     - A stale request bound for UR either skips the share, and 240 UR
       completions then need more store room than is left, or waits at the
       head for room and stops every function's non-posted requests of its
       VC.
     - high
     - The engine holds by room alone. The dispatch appends a stale request
       with its ``down`` or ``reset`` bit set, a ``down`` one comes back at
       once and is dropped, and a ``reset`` one waits for room and is
       answered UR.
     - ``inbound_share_linkdown``, ``inbound_share_reset``,
       ``top_held_link_down``
   * - H-5
     - A DMA read that will fail adds nothing to its function's non-posted
       count, but the sender's cancels of its pieces give places back, so the
       count falls below the truth and the total can pass 192.
     - high
     - Only a read picked without its fail mark is counted, and the sender
       gives back the cancelled pieces of counted reads alone
       (``NpShareReturned`` asserts that no count goes below zero).
     - ``dma_read_np_reset_held``, ``dma_read_np_reset_other``,
       ``dma_read_np_link_down``
   * - H-6
     - The units that a request takes are worked out from the request, and
       those given back from the completion header, so a rule that differs
       between the two leaves a function's count off for good.
     - medium
     - Both sides use ``cpl_units`` of the completion header. The receive
       buffer works the units out once, as the record is written, from the
       header the completion will carry, with data or UR alike, and the
       counts assert that they never go below zero.
     - ``tx_queues_cpl_shares`` (each report against the testbench's own
       units), every ``inbound_share_*`` test (all counts zero at the end)

Stalled functions
-----------------

These rows come from a reading of the posted stall report, the held lists in
arrival order and the first form of the shares' reserves, by a reviewer who
had no part in them and saw only the requirements and the architecture. The
first form judged a stall from the credit manager's eligible bit after 32
cycles, kept one held list per function, and kept reserves of 24 completion
units and 48 DMA read places for functions that held little. Row S-9 was
found by ``top_held_vc0_cfg`` on the design after these fixes. Rows marked
open are in ``doc/known_issues.rst``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S-1
     - VF 1 is stalled on VC 0 and one of its VC 0 reads is held. Its later
       VC 1 requests are held behind it in the function's one list, which
       gives back nothing until the stall ends, and they fill the VC 1
       non-posted credits, so the host can send no VC 1 request to any
       function, the function-reset write included.
     - high
     - One held list and one count of held requests per function and VC, so
       a function's requests on one VC never wait for its stall on the other.
     - ``inbound_share_vc_lists``
   * - S-2
     - A slot whose function is stalled is not sent, and its timeout ran
       from the send, so it never timed out. Two stalled functions took all
       32 slots and, through their waiting lookups, the lookup ids, and the
       PF's hits waited until the stall ended.
     - high
     - A slot's timeout runs from the miss that took it, sent or not.
     - ``atc_stall_timeout``, ``top_stall_atc_port``
   * - S-3
     - The eligible bit needs room for three of the largest TLPs. A peer that
       takes one 512-byte write in 40 cycles leaves it high on about one cycle
       in 120, so the stall was reported although the peer returns its
       credits.
     - medium
     - A VC is stalled when it has posted TLPs listed and none of them has
       been picked for 256 cycles. Any posted pick ends the stall.
     - ``tx_queues_posted_stall`` (slow peer phase)
   * - S-4
     - Every function with posted TLPs on the held VC is stalled at once. Eight
       of them each take 3 units of the completion reserve before their
       stall is seen, and one function whose stall is not seen yet takes the
       DMA reserve of 48 with three picks in the two cycles of the count's
       lag.
     - medium
     - The reserves are gone (96 and 128 units, 144 places for every
       function). What was admitted before a stall is seen keeps its room
       until the stall ends. Open.
     - ``top_stall_cpl_early``, ``top_stall_dma_early_all`` (listed)
   * - S-5
     - With 128 stalled DMA read places the limit of 96 for functions that
       hold any cut an unstalled PF's 64-byte reads to about three in 13
       cycles.
     - medium
     - No reserve, so the PF's reads are limited by 144 alone.
     - ``top_stall_dma_reads``
   * - S-6
     - 43 functions stream 64-byte reads and keep the total at 128. A
       two-unit read of VF 1 is held, every later one joins it, and each unit
       that comes back is taken at once by a one-unit request of another
       function, so VF 1's list never finds three units.
     - medium
     - While a list that is not stalled waits for room in the total, the
       engine holds every new request that needs units, so the lists come
       back in turn.
     - ``inbound_share_lists_first``
   * - S-7
     - A list is picked in cycle n and the link goes down in cycle n. Its
       head is marked ``down``, takes no units at the engine, and the three
       units reserved at the pick are never given back.
     - medium
     - A ``reserved`` bit in the slot from the pick, so the three units are
       given back exactly once, also when the request is dropped.
     - ``inbound_share_down_reserved``
   * - S-8
     - With the total at 125, the engine takes three units in the cycle that
       the round robin picks a list from the vector of the cycle before, and
       the total reaches 131 without a function-reset write.
     - low
     - The list check allows for an engine take in the same cycle, and the
       bounds are asserted on the counts themselves.
     - ``fdl_rx_shares`` assertions in every inbound test
   * - S-9
     - With every new request of a stalled function held, VF 1 stalled on
       VC 0 and 60 host reads of VF 1 open, all 48 non-posted VC 0 headers
       (no shared pool) are held, and the host can send no VC 0 request of the
       PF or VF 2. Before the stall rule 48 were carried out and 12 held.
     - high
     - A request of a stalled function and VC is carried out while the
       total stays within 64 units with it, so stalled functions leave at
       least 64 units to the others and most of their credits come back.
     - ``inbound_share_stall_half``, ``top_held_vc0_cfg``

Reserves for functions that hold none
-------------------------------------

These rows come from two readings, by reviewers who had no part in the
changes and saw only the requirements and the architecture: one of the DMA
read table's limit for functions that hold places and of the translation
cache's limit of requests in the transmit queues, and one of the receive
buffer's own-unit reservations and its completion reserve. The first form of
the DMA limit was 96 and of the completion reserve 112 for every function
that held units. Both cost ``top_efficiency`` its 97% target, because in that traffic
every busy function holds some, and were changed as the rows say. Rows marked open are in
``doc/known_issues.rst``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P-1
     - Twelve VFs with writes held on VC 0 each have a 4 KB read picked in
       twelve cycles, each while its function holds none, and the total
       reaches 192 before any stall is reported. The PF's reads wait until
       the stall ends.
     - medium
     - Open. The holders' limit cannot see functions that hold none, and
       three picks are unseen at any pick. The architecture and the known
       issues state what the limit leaves and what it does not.
     - ``top_stall_dma_early_all``, ``top_reserve_dma_early`` (cases the
       limit does cover)
   * - P-2
     - While stuck pieces of other functions keep the total above the
       holders' limit, a function that is not stalled takes a read only once
       its own pieces have left, a few reads a round trip.
     - medium
     - The limit is 112 rather than 96, which ``top_efficiency`` passes with
       (99.08%/97.94%). Above it the slowdown stands, and the architecture
       says so.
     - ``top_efficiency``, ``top_reserve_dma_light``
   * - P-3
     - Ten functions each with requests in the transmit queues when their
       stalls begin fill the cache port's 32, and an eleventh function's
       request waits in the cache's output register for room, with every
       translation request and invalidation completion behind it.
     - medium
     - The send pick also passes over every slot while 32 are counted, so
       the register never holds a request that the queues cannot take.
     - ``atc_queue_full``, ``top_reserve_atc_early``
   * - P-4
     - Eight posted misc TLPs of VC 0 that wait for posted credits fill
       ``misc_posted`` of VC 0, and the cache's port, which is in order, holds
       its translation requests behind an invalidation completion it cannot
       place.
     - medium
     - Open, listed as a weakness.
     - none
   * - P-5
     - A request in the cache's output register at a link down is withdrawn.
       If it were counted, the counts would leak for good.
     - medium
     - No fault. The counts rise only when the queues take a request, and the
       queues report every request that they drop. The architecture says so
       and the cache's testbench checks the counts against the requests it
       holds every cycle.
     - ``atc_link_down_withdraw``
   * - P-6
     - The introduction of "Stalled functions" still said one function can
       hold the cache port's 32 places, and the parameter list did not name
       the limit of 24.
     - low
     - Text corrected. ``QUEUED_LIMIT`` is named, with its relation to the
       port's cap and the proof's sizes.
     - none
   * - P-7
     - The DMA table's assertion of the holders' bound did not say what
       "holds" means, and the example's VFs 7 and up were not covered by its
       claim.
     - low
     - Text corrected: a function holds pieces when its count with the take
       of the cycle is not zero, and the bound is the seen total plus the
       picks of the two cycles before and its own.
     - ``dma_read_np_reserve``
   * - P-8
     - The PF holds two units of VC 0 completions behind its own VC 0 writes
       during a VC 0 stall of VF 1 and VF 2, which hold 110. Judged per
       function, the PF holds units, so its VC 1 reads wait for the 112 that
       never comes, and its held VC 1 list holds every function's requests.
     - high
     - Whether a request may use the last 16 units is judged per function and
       VC, from the transmit queues' registered ``posted_listed`` bit of the
       request's VC, which is the condition under which its completion can
       wait behind posted TLPs of its own.
     - ``inbound_share_listed_vc``, ``top_reserve_cpl_other_vc``
   * - P-9
     - Eight functions that hold none and have VC 0 writes queued each get
       one read into the last 16 units in the 256 cycles before their stall
       is reported, and the total reaches 128.
     - medium
     - Fixed by P-8: functions with posted TLPs listed on the VC never take
       the last 16. A read carried out just before its function's writes
       arrive can still take them, as the interface says.
     - ``top_stall_cpl_early``, ``top_reserve_cpl_three``,
       ``top_reserve_cpl_listed``
   * - P-10
     - A held request of a function that must stay within 112 loses each
       returned unit to requests of functions that may use the last 16.
     - medium
     - While a list waits for the 112, new requests of every function with
       posted TLPs listed on their VC are held, so the lists of that kind come
       back in turn. Requests of the other kind use only the last 16 beyond
       it, so the wait is bounded by the completions of the listed functions.
     - none
   * - P-11
     - One-unit requests of a function on its other VC take each unit that
       comes back while a two-unit head of the same function waits at its
       share.
     - medium
     - Open. A rule that makes a function's lists wait for the larger of
       their two heads closed it, but ``top_efficiency`` then missed 97% at
       every reserve tried, so it was taken out.
     - ``inbound_share_larger_head`` (listed)
   * - P-12
     - The text assumed that a read takes at most two units without saying
       why, and a three-unit read would be reserved short.
     - medium
     - The architecture states that the unpacker drops a read that crosses a
       256-byte boundary as malformed, and the record write asserts at most
       two units.
     - assertion in every inbound and top-level test
   * - P-13
     - The worked examples of the lists (the 43 functions, the PF's first
       read, the 123/124 case) contradicted the pick arithmetic or the hold
       rule, and "fits" was not defined with the pick's allowances.
     - low
     - Examples and definitions corrected.
     - none
