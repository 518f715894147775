Replay protocol
===============

Every payload flit carries a sequence number and stays in the transmitter's
replay buffer until the far end acknowledges it. The receiver takes flits in
sequence order, acknowledges them cumulatively in the header of every flit it
sends back, and asks for what it missed with a nak. When exactly one flit is
missing it asks for that flit alone (selective nak) and holds the good flits
behind it. Otherwise it asks for everything from the missing flit on
(go-back-N nak). A replay timer covers the naks and replays that are lost in
turn. The unpacker behind the receiver sees every flit exactly once and in
order.

This document is what the framer, the replay buffer and the flit checker are
built from, and what their tests check. The rules were model-checked in
rumur before the RTL was written (see `Models`_).

Header fields
-------------

Every flit, NOP flits included, carries these fields. A bad flit (an
uncorrectable FEC group or a CRC failure) is ignored entirely, header
included.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Field
     - Meaning
   * - ``seq``
     - A payload flit's own sequence number, the same on every transmission.
       A NOP flit carries the sequence number of the next payload flit the
       transmitter will send, which is the replay target while a replay is
       due and the next new number otherwise. NOP flits are never stored or
       replayed.
   * - ``ack_seq``
     - The receiver's next expected sequence number, for every ack type. It
       acknowledges every flit before it.
   * - ``ack_type``
     - 0 ACK, 1 selective nak (the flit ``ack_seq`` alone is wanted),
       2 go-back-N nak (every flit from ``ack_seq`` on is wanted). Type 3 is
       never sent. A good header with type 3 is counted as a protocol error
       and its ack fields are ignored.
   * - ``nak_id``
     - Identifier of the receiver's latest nak. It is carried in ACK headers
       too.
   * - ``flit_type``
     - NOP or payload.

Sequence numbers are 10 bits and wrap at 1,024. At most 256 flits are
unacknowledged. A sequence number ``s`` is *ahead of* a pointer ``p`` when
``(s - p) mod 1024 < 512`` and *behind* it otherwise. Because the window is
256, a good flit is never more than 256 away from the receiver's pointer, and
a difference of 256 or more is a protocol error that is asserted in
simulation and counted in silicon.

After link up both ends start from these values.

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - Register
     - Value
     - Notes
   * - Transmitter next sequence
     - 0
     -
   * - Transmitter oldest unacknowledged
     - 0
     - Nothing is outstanding
   * - Transmitter last header
     - ACK
     - So the first nak is always new
   * - Receiver next expected, release pointer
     - 0
     - The first header says ACK 0
   * - Receiver ``nak_id``
     - 0
     - Counted as already sent

Transmitter
-----------

On every slot the framer sends a replayed flit if a replay is due, else a new
flit if the packer has one and fewer than 256 flits are unacknowledged, else a
NOP flit. A new payload flit takes the next sequence number and is written
into the replay buffer as it is framed. The header is built fresh on every
transmission, so a replayed flit carries the current ack and credit update
and goes through the CRC again.

Two replays can be due at once. A selective replay is one pending sequence
number. A go-back-N replay is a pointer that runs from its start up to the
next new number. The selective flit goes first, and the go-back-N sweep then
continues where it was.

Every good header from the far end is handled the same way.

#. *Ack.* If ``ack_seq`` is ahead of the oldest unacknowledged flit and not
   beyond the next sequence number, every flit before it is freed. This is
   ack progress. A replay pointer left behind the new oldest flit moves up to
   it, and a pending selective replay of a freed flit is dropped. An
   ``ack_seq`` outside that range is a protocol error and is ignored.
#. *Nak.* A nak header is new when the previous good header was an ACK, or
   when its type, ``ack_seq`` or ``nak_id`` differs from the previous good
   header. Only a new nak is acted on. A go-back-N nak cancels any selective
   replay and points the replay at ``ack_seq``. A selective nak makes
   ``ack_seq`` the pending selective replay. Either does nothing more when
   ``ack_seq`` equals the next new number, because that flit has not been
   sent yet (a bad NOP flit causes such naks).
#. The header is remembered as the previous good header.

Note that a nak repeated in a hundred headers rewinds the transmitter once,
while every header still acknowledges.

Receiver
--------

The receiver keeps the next expected sequence number ``E``, a mode (acking,
selective or go-back-N), the current ``nak_id`` with a flag that says whether
a header has carried it yet, and, in selective mode, the next sequence number
to hold ``H``. Flits ``E+1`` up to ``H-1`` are then held in the hold buffer.

Each arriving flit is classified against ``E`` (and ``H``). A good payload
flit that is behind ``E`` is a duplicate and is dropped. Its header is still
taken. The table below gives the rest. "No room" means the hold buffer cannot
take the flit (see `Hold buffer`_). A flit that finds no room is treated as
lost.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Mode
     - Arriving flit
     - Action
   * - Acking
     - Payload ``E`` with room
     - Store, ``E`` moves on by one
   * -
     - Payload ``E+1`` with room
     - Store, raise a selective nak for ``E`` with ``H = E+2``
   * -
     - Any other payload ahead of ``E``, or one without room
     - Raise a go-back-N nak for ``E``
   * -
     - NOP carrying ``E+1``
     - Raise a selective nak for ``E`` with ``H = E+1``
   * -
     - NOP carrying ``E+2`` or more
     - Raise a go-back-N nak for ``E``
   * -
     - Bad flit
     - Raise a selective nak for ``E`` with ``H = E+1``
   * - Selective
     - Payload ``E`` with room
     - Store, ``E`` jumps to ``H``, back to acking
   * -
     - Payload between ``E+1`` and ``H-1``
     - Duplicate, drop
   * -
     - Payload ``H`` with room
     - Store, ``H`` moves on by one
   * -
     - Payload beyond ``H``, or ``E`` or ``H`` without room
     - Raise a go-back-N nak for ``E`` and drop the held flits
   * -
     - NOP carrying a number beyond ``H``
     - Raise a go-back-N nak for ``E`` and drop the held flits
   * -
     - Bad flit
     - Raise a go-back-N nak for ``E`` and drop the held flits
   * - Go-back-N
     - Payload ``E`` with room
     - Store, ``E`` moves on by one, back to acking
   * -
     - Payload ``E`` without room
     - Raise a new go-back-N nak for ``E``
   * -
     - Anything else
     - Nothing

A NOP flit that carries ``E`` or less (or ``H`` or less in selective mode)
tells the receiver nothing new. The NOP rule is what finds a lost payload flit
that only NOP flits follow.

Raising a nak toggles ``nak_id`` only if a header has already carried the
current value, and a header stamped in the same cycle counts. Otherwise the
new nak takes the place of the old one under the same identifier. For
example, two bad flits in consecutive cycles raise a selective nak and then a
go-back-N nak before the next header is stamped. The far end sees only the
go-back-N nak, so it must look new there. Toggling twice would have brought
back the identifier it saw last. The sent flag is set by every header stamp
and cleared by a new nak. When both happen in one cycle, the stamp carries
the old nak, the new nak toggles the identifier, and the flag ends clear.

Every header the receiver's end sends carries ``ack_seq = E``, the mode as
``ack_type`` (acking as ACK) and the current ``nak_id``.

Hold buffer
-----------

The hold buffer has 128 entries in two one-port banks by sequence parity
(``seq[0]`` selects the bank, ``seq[6:1]`` the entry). It holds the flits from
the release pointer ``R`` up to ``E-1``, which wait for the unpacker, and in
selective mode the held flits ``E+1`` to ``H-1``. Which entries are valid
follows from these pointers alone. A flit ``s`` has room when
``(s - R) mod 1024 < 128``. Dropping the held flits only resets ``H``.

The unpacker takes flit ``R`` whenever ``R`` differs from ``E``, its output
register is free and the bank of ``R`` is not being written. A write always
wins its bank, because arrivals cannot wait.

Replay timer and retrain
------------------------

The replay timer runs while flits are unacknowledged and no replay is due. It
restarts on ack progress and on each expiry. It expires after 1,024 cycles,
which is longer than the round trip (about 200 cycles at the PHY model's
default latency) plus the time the unpacker needs to empty a full hold buffer
(128 flits at one flit in four cycles). An expiry starts a go-back-N replay
from the oldest unacknowledged flit. This also recovers a lost nak and a lost
replacement. Four expiries in a row without ack progress request a retrain.
Only ack progress clears the count.

Link down
---------

Link down, from the PHY, a retrain or software, flushes both ends. The replay
buffer and the hold buffer are emptied, including flits that were already
acknowledged but not yet taken by the unpacker, and the unpacker drops a TLP
that was only partly received. Both ends start again from the link-up values
above.

Pipeline
--------

The protocol state is read and written in the same stage at each end, so
back-to-back flits never see stale state. The stages around it only carry
data. These are the timing rules that the pipeline model checks.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Where
     - Rule
   * - Checker decision
     - One stage after the CRC result. It reads and writes ``E``, ``H``, the
       mode and ``nak_id`` in one cycle and sees the release pointer of the
       start of the cycle.
   * - Hold buffer write
     - The cycle after the decision, into bank ``seq[0]``
   * - Hold buffer release
     - One read a cycle, on the bank not being written, data in the output
       register the next cycle
   * - Header stamp
     - Takes ``E``, the mode and ``nak_id`` as registered at the start of the
       cycle. The decision of the same cycle sees the stamp as sent. The sent
       flag ends set unless a nak was raised in that cycle.
   * - Replay read
     - One cycle ahead of the framer into a read register tagged with its
       sequence number. The framer sends from the register only when the tag
       equals the current replay target, so a nak that moves the target needs
       no flush. A read is never issued in a cycle that frames a new flit.
   * - Framer choice
     - From the state at the start of the cycle. A header taken in the same
       cycle acts after the framer.

With slots at most two cycles apart, a new nak is in a stamped header at most
2 cycles after the decision, and a requested flit leaves the framer at most 3
cycles after the nak was acted on. If the checker takes 3 cycles to the
decision (deinterleave and two CRC stages) and the framer 3 cycles from the
stamp to the PHY (two CRC stages and the interleave), the nak reaches the PHY
within 8 cycles of the bad flit (budget 12) and the replacement within 9
cycles of the nak's arrival (budget 16). Every extra stage in those paths
comes out of the margin.

Decisions
---------

We had to settle these points, which the plan left open.

* ``ack_seq`` means the next expected sequence number for all three types. A
  single meaning needs one comparator at the transmitter and no off-by-one
  between types. It also makes the first header after link up ACK 0 with no
  special case.
* A nak is recognized as new by its type, ``ack_seq`` and ``nak_id`` together,
  and any nak after an ACK is new. The single identifier bit aliases after two
  unseen toggles (see the counterexamples below). The three fields of one nak
  never change while it is outstanding, so a repeat is never taken for a new
  nak.
* ``nak_id`` toggles only once the current value has been sent, for the same
  reason.
* A bad flit in acking mode raises a selective nak for ``E``, because the bad
  flit was most likely ``E``. If it was a NOP or a duplicate, the nak costs at
  most one replayed flit, or nothing if ``E`` has not been sent.
* A second error while a selective nak is outstanding falls back to go-back-N,
  as the plan says. The message model shows this rule is only for latency.
  Without it the replay timer still recovers the lost replacement, but 1,024
  cycles later.
* A NOP carries the next payload sequence number the framer will send,
  replays included. With the next new number instead, a NOP stamped while
  the selective replacement is still being read would carry a number beyond
  the receiver's held flits, and the receiver would give up every selective
  nak.
* In go-back-N mode the receiver raises a new nak only when the replayed flit
  ``E`` itself finds no room. Any other loss waits for the timer, because the
  receiver cannot tell a flit sent before the rewind from one sent after it.
* The hold buffer is flushed on link down with everything in it, acknowledged
  flits included, because the queues of posted TLPs are dropped on link down
  too.

Models
------

``make model`` runs both models. For each it generates the checker with
rumur, compiles it with ``cc -O2 -mcx16 -pthread`` into ``build/model/``,
runs it, and fails on any error or on no verdict within 600 s. A model
state that the rules do not expect, such as a sequence number outside the
window, a release of an empty hold entry or an ack outside the window, is an
assertion failure.

The message model (``model/replay_link.m``) has one transmitter and one
receiver joined by a forward channel that loses or corrupts flits and a
reverse channel that loses headers. The transmitter sends new, replayed and
NOP flits in any order the framer allows, and the replay timer may expire at
any time. The pipeline model (``model/replay_pipe.m``) advances both ends one
clock cycle at a time with the pipeline above, the replay buffer and hold
buffer as RAMs, slots every one or two cycles at each end, and a link of two
stages forward and one back.

Both models check these properties.

* Every flit reaches the unpacker exactly once and in order. Each flit
  carries its identity modulo twice the sequence space, so a flit taken for
  one with the same sequence number is caught.
* No flit is freed before the receiver has it, and the window is never
  exceeded.
* From every reachable state, a state with everything delivered and
  acknowledged and the receiver back in acking mode can be reached (rumur's
  liveness).
* The transmitter never acts twice on one nak.
* Every counted timer expiry is paid for by a channel fault since the last
  ack progress, so with up to three faults (two in the pipeline model)
  between steps of ack progress the link never retrains. An expiry counts only once nothing in flight can
  move the ack, the hold buffer has drained and a NOP has told the receiver
  the next sequence number. A real timer expires only then, because it is
  longer than all of that. Earlier expiries are allowed too and must be safe,
  but they do not count.

The pipeline model also checks one access per bank and cycle on both RAMs,
that a replay never reads an overwritten replay buffer entry, the nak and
replay budgets above, and that a selective nak is given up only for a bad
flit, a full hold buffer or a flit that was really lost.

.. list-table:: Sizes and results of ``make model`` (2 threads, one model at a time)
   :header-rows: 1

   * - Model
     - Sequence space
     - Window
     - Hold buffer
     - In flight
     - Faults between ack steps
     - States
     - Time
   * - Message
     - 8
     - 3
     - 4
     - 1 flit, 1 header
     - 3
     - 8,803,136
     - 167 s
   * - Pipeline
     - 8
     - 2
     - 2 (2 banks)
     - 2 stages, 1 stage
     - 2
     - 4,921,249
     - 228 s

``make model`` measured these with 2 threads on an 8-core machine that other
jobs kept busy (a load average of about 25). About half of each time is
rumur's liveness pass, which runs on one thread.

What the models leave out:

* Credits, TLP contents and the unpacker's framing. A flit is only a
  sequence number and an identity.
* Deeper channels. The message model holds one flit and one header in flight
  each way. Two flits forward ran past the time limit (over 450 s of search
  before the liveness pass). In the pipeline model, two reverse stages give
  an ambiguous answer for the double-action check, which tells naks apart by
  their one-bit identifier, so the reverse link has one stage.
* Larger windows. The window is 3 and 2 flits, and the sequence space is 8,
  so both models wrap many times but never hold a window of 256 in 1,024.
  The ahead and behind split at half the space is the same rule at both
  sizes.
* Real timer values. The timer is a choice of the model (see above), and the
  message model has no cycles at all.
* Link down other than by retrain. The retrain restarts both ends from the
  link-up values.

We checked that the properties can fail. Each fault below was put into a copy
of a model, and the check named beside it failed. The copies are not kept.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Fault
     - Failed check
   * - Transmitter acts on every nak header
     - Acted twice on one nak
   * - Receiver toggles ``nak_id`` on every nak
     - Acted twice on one nak
   * - Transmitter compares only ``nak_id``
     - Every expiry is paid for by a fault
   * - NOP flits never raise a nak
     - Every expiry is paid for by a fault
   * - NOP carries the next new number during a replay
     - Selective nak given up for a flit still in flight
   * - Window of one more flit
     - Window never exceeded
   * - No room check on the hold buffer
     - Hold entry overwritten
   * - Duplicates taken as new
     - Payload flit beyond the window
   * - ``E`` does not jump over held flits
     - Hold entry overwritten
   * - No new nak when the replayed ``E`` finds no room
     - Every expiry is paid for by a fault
   * - Held flits kept on go-back-N
     - Hold entry overwritten
   * - Selective nak for a gap of two flits
     - Released an empty hold entry
   * - Ack does not move the replay pointer up
     - No replay due when all acked
   * - Release on the bank being written
     - Two accesses to one hold bank
   * - Framer sends the read register whatever its tag
     - Payload under the wrong sequence number
   * - Framer sends new flits before a due replay
     - Replay missed its budget
   * - Replay read of the entry after the target
     - Replay read an overwritten entry
   * - Release up to the new ``E`` of the same cycle
     - Released an empty hold entry
   * - Header stamp sets the sent flag after a new nak
     - Acted twice on one nak
   * - Decision ignores a header stamped in the same cycle
     - Acted twice on one nak

Two faults were not caught, and both are rules for latency. A bad flit that is
ignored in selective mode leaves the recovery to the timer. A receiver that
toggles ``nak_id`` on every nak is caught by the message model but not by the
pipeline model, whose slots always stamp the selective nak before a second
error.

Counterexamples as tests
------------------------

Each trace the models produced while we wrote them is a directed test for the
top-level testbench. "Bad" means the PHY model flags an uncorrectable group.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Test
     - Stimulus
     - Expected outcome
   * - 1
     - Two payload flits ``n`` and ``n+1`` arrive bad in consecutive cycles,
       with no header stamped at the receiving end between the two
       decisions.
     - Only a go-back-N nak for ``n`` reaches the transmitter, with a
       ``nak_id`` different from the last one it saw. It replays from ``n``
       once, before any timer expiry. No retrain.
   * - 2
     - Payload flit ``n`` bad. The reverse flit that carries the selective
       nak is bad. Flit ``n+1`` is bad too.
     - The go-back-N nak for ``n`` is acted on although its ``nak_id``
       equals the last one the transmitter saw, because the last good header
       was an ACK. Replay from ``n``, no timer expiry.
   * - 3
     - Flit ``n`` is bad and the transmitter acts on the selective nak. Flit
       ``n+1`` is bad too, and the replacement for ``n`` arrives before any
       header carries the go-back-N nak. The next ACK header is bad. Then
       flit ``n+2`` arrives good.
     - The selective nak for ``n+1`` has the same type and ``nak_id`` as the
       last nak the transmitter saw, but a different ``ack_seq``, so flit
       ``n+1`` is replayed at once, with no timer expiry.
   * - 4
     - The last payload flits of a burst are lost (bad, then only NOP flits
       follow). Once with one lost flit, once with two.
     - A selective nak (one flit) or a go-back-N nak (two flits) within the
       nak budget, raised by the NOP flits. No timer expiry.
   * - 5
     - A bad flit arrives in the cycle in which the receiving end stamps a
       header that carries its selective nak, then another error follows.
     - The stamp carries the selective nak. The go-back-N nak toggles
       ``nak_id`` and the next nak toggles it again. The transmitter acts on
       each nak exactly once.
   * - 6
     - Flit ``n`` bad and flit ``n+1`` lost before the selective nak for
       ``n`` is raised, then NOP flits.
     - The first NOP flit turns the selective nak into a go-back-N nak for
       ``n``, the held flits are dropped, and all flits arrive once and in
       order.
   * - 7
     - A selective replay is due while the replay read is still in flight,
       so the framer sends a NOP flit in the next slot.
     - The NOP carries the selective replay's sequence number, and the
       receiver stays in selective mode and keeps its held flits.

The two corner cases of the requirements are these tests.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Case
     - Stimulus
     - Expected outcome
   * - Three-flit TLP whose middle flit is replayed
     - A 512-byte write starts near the end of flit ``k`` so that it spans
       flits ``k`` to ``k+2``. Flit ``k+1`` arrives bad, at full load.
     - A selective nak for ``k+1``, ``k+2`` and later flits held, exactly one
       replayed flit and no go-back-N. The unpacker sees ``k``, ``k+1`` and
       ``k+2`` in order, and the write lands once with its data. The gap is
       within the round trip plus 40 cycles.
   * - Sequence wrap during a selective nak
     - Traffic runs until ``seq`` nears 1,023. Flit 1,023 arrives bad while
       flits 0 and 1 follow. A second run makes flit 0 bad instead.
     - A selective nak with ``ack_seq`` 1,023, flits 0 and 1 held, one
       replay of 1,023, then ``E`` jumps to 2 and acks continue from there.
       In the second run the nak has ``ack_seq`` 0 and acknowledges up to
       1,023. No duplicate and no go-back-N in either run.
