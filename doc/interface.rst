Fundao-TL interface specification
=================================

Fundao-TL is one port of the accelerator's I/O die. On one side it has an AXI4
subordinate that takes DMA from the accelerator and an AXI4 manager that
carries host requests into the accelerator. On the other side it exchanges
256-byte flits with a x8 PHY at 250 million flits a second each way. Between
the two it runs a transaction layer borrowed from the PCIe model (posted,
non-posted and completion classes, header and data credits, requester IDs,
virtual functions, translation requests and invalidations) over a link layer
of our own with per-flit CRC and replay. This link is not PCI Express and
claims no conformance to it.

This document says what is seen at the ports and in the registers. It is
written so that a testbench can be built from it alone. The replay protocol
has its own document (``replay_protocol.rst``) and so does the register map
(``registers.rst``).

Clocks and resets
-----------------

Everything runs on ``clk_i`` (480 MHz) except the APB slave, which runs on
``pclk_i``. The two clocks are asynchronous.

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - ``rst_ni`` low
     - The whole core is reset: link down, queues empty, tags free, every
       function's configuration at its reset value. No port accepts a transfer
       (every ready output is low) and ``phy_tx_valid_o`` is low. An APB
       access made while ``rst_ni`` is low completes with ``pslverr_o``.
   * - ``preset_ni`` low
     - Only the APB half of the register bridge is reset. An APB access in
       flight is abandoned. The core keeps running and keeps every register
       value.
   * - Link down
     - See "Link down" below. No chip reset is involved.
   * - Function reset
     - See "Function reset" below. Only the function being reset is
       affected.

Both resets are asserted asynchronously and released synchronously to their
own clock by the integrator. The first cycle after a reset ends is an ordinary
cycle: a transfer offered then is handled normally.

Ports
-----

Parameters
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_FUNCTIONS``
     - 64
     - Function 0 is the PF, functions 1 to 63 its VFs
   * - ``REPLAY_DEPTH``
     - 256
     - Flits held for replay
   * - ``NUM_TAGS``
     - 512
     - Outstanding DMA read requests

PHY
~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``phy_tx_ready_i``
     - in
     - 1
     - Transmit slot. High for one cycle, 25 times in every 48 cycles
   * - ``phy_tx_valid_o``
     - out
     - 1
     - A flit is handed to the PHY in this slot. Only high together with
       ``phy_tx_ready_i``
   * - ``phy_tx_flit_o``
     - out
     - 2048
     - The flit in FEC group order (see "Flit format")
   * - ``phy_retrain_o``
     - out
     - 1
     - Request to retrain the link. Held until ``phy_link_up_i`` falls
   * - ``phy_link_up_i``
     - in
     - 1
     - The PHY link is up
   * - ``phy_rx_valid_i``
     - in
     - 1
     - A received flit. There is no backpressure
   * - ``phy_rx_flit_i``
     - in
     - 2048
     - The received flit in FEC group order
   * - ``phy_rx_fec_corrected_i``
     - in
     - 3
     - Per group, the FEC decoder corrected errors
   * - ``phy_rx_fec_uncorrectable_i``
     - in
     - 3
     - Per group, the FEC decoder found errors it could not correct

AXI subordinate (``s_axi_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This is a full AXI4 subordinate with 64-bit addresses, 1,024-bit data and
8-bit IDs. The signal names follow the AXI4 specification with an ``_i`` or
``_o`` suffix (``s_axi_awaddr_i``, ``s_axi_rdata_o`` and so on). The user
fields carry our own information.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``AxUSER[5:0]``
     - 6
     - Function that issues the request
   * - ``AxUSER[8:6]``
     - 3
     - Traffic class. The TC to VC map register gives the VC
   * - ``AWUSER[9]``
     - 1
     - Relaxed ordering for this write. ``ARUSER[9]`` is ignored

``AxLOCK``, ``AxCACHE``, ``AxPROT`` and ``AxQOS`` are accepted and ignored.

AXI manager (``m_axi_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~

The same signal set as a manager. ``AxUSER[5:0]`` is the target function and
``AxUSER[8:6]`` the BAR number, which is always 0 because each function has one
BAR. ``AxUSER[9]`` is 0. Bursts are INCR with ``AxSIZE`` 7 (128 bytes).
``AxLOCK``, ``AxCACHE``, ``AxPROT`` and ``AxQOS`` are 0 on every AW and AR.

Message port
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``msg_tx_valid_i``, ``msg_tx_ready_o``
     - in, out
     - 1
     - A TLP to send
   * - ``msg_tx_hdr_i``
     - in
     - 128
     - Its 16-byte header (layout under "TLP format")
   * - ``msg_tx_data_i``
     - in
     - 512
     - Up to 64 bytes of payload, DW 0 in bits 31:0
   * - ``msg_rx_valid_o``, ``msg_rx_ready_i``
     - out, in
     - 1
     - A received TLP that the block does not terminate, or a completion for
       a request sent through the port
   * - ``msg_rx_hdr_o``
     - out
     - 128
     - Its header
   * - ``msg_rx_data_o``
     - out
     - 512
     - Its payload, DW 0 in bits 31:0

APB and interrupt
~~~~~~~~~~~~~~~~~

``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i[15:0]``, ``pwdata_i[31:0]``,
``pstrb_i[3:0]``, ``pprot_i[2:0]``, ``prdata_o[31:0]``, ``pready_o`` and
``pslverr_o`` form an APB4 slave on ``pclk_i``. ``irq_o`` is a level
interrupt in the core clock domain.

Flit format
-----------

A flit is 256 bytes. We number the bytes of the logical flit 0 to 255, byte
``b`` sitting at bits ``8b+7:8b``.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Content
   * - 0 to 5
     - Flit header (48 bits)
   * - 6 to 241
     - TLP space (59 DWs, DW ``k`` in bytes ``6+4k`` to ``9+4k``, little
       endian)
   * - 242 to 249
     - CRC
   * - 250 to 255
     - FEC parity, filled by the PHY. The block sends zeros here

Header bit ``i`` is bit ``i mod 8`` of byte ``i/8``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 9:0
     - ``seq``
     - Sequence number of a payload flit. A NOP flit carries the next
       sequence number the transmitter will use
   * - 19:10
     - ``ack_seq``
     - The receiver's next expected sequence number. It acknowledges every
       flit before it, and a nak asks for it again
   * - 21:20
     - ``ack_type``
     - 0 ack, 1 selective nak, 2 go-back-N nak
   * - 22
     - ``nak_id``
     - Toggles with a new nak once a header has carried the current value
       (see the replay protocol)
   * - 24:23
     - ``flit_type``
     - 0 NOP flit, 1 payload flit
   * - 30:25
     - ``first_start``
     - DW index (0 to 58) of the first TLP that starts in this flit, or 63
       when none starts
   * - 31
     - ``cu_valid``
     - The credit update field is valid
   * - 35:32
     - ``cu_sel``
     - Which counter the update is for (table below)
   * - 47:36
     - ``cu_value``
     - Cumulative value of that counter, modulo 4096

.. list-table::
   :header-rows: 1

   * - ``cu_sel``
     - Counter
   * - 0, 1
     - Posted header and data, VC0
   * - 2, 3
     - Non-posted header and data, VC0
   * - 4, 5
     - Posted header and data, VC1
   * - 6, 7
     - Non-posted header and data, VC1
   * - 8, 9
     - Shared pool header and data
   * - 10 to 15
     - Credit reclaim exchange (see "Credits")

CRC
~~~

The CRC is CRC-64 with the ECMA-182 polynomial ``0x42F0E1EBA9EA3693``, not
reflected, initial value all ones and final XOR all ones. It covers bytes 0 to
241 in increasing order, each byte most significant bit first. The 64-bit
result is stored most significant byte first, bits 63:56 in byte 242 and bits
7:0 in byte 249.

FEC interleave
~~~~~~~~~~~~~~

Byte ``b`` (0 to 249) of the logical flit belongs to FEC group ``b mod 3`` at
position ``b/3`` within the group. On the PHY bus group 0 takes bytes 0 to 85
(84 data bytes then 2 parity bytes), group 1 bytes 86 to 170 (83 data bytes
then 2 parity bytes) and group 2 bytes 171 to 255 (83 data bytes then 2 parity
bytes).

A flit is bad if any group is flagged uncorrectable or the CRC fails. A bad
flit's header is ignored whole. Corrected groups are only counted.

Packing
~~~~~~~

TLPs are placed back to back in the TLP space at DW granularity. A TLP may
straddle up to three flits and at most eight TLPs start in one flit. DWs
before ``first_start`` continue the TLP of the previous flits. Where a TLP
header would start, a DW whose low byte is 0 (``TLP_NOP``) is NOP filler and
the filler runs to the end of the flit. A NOP flit carries only filler and is
never stored for replay.

The transmitter fills a flit as long as any TLP is eligible to send. It closes
a partly filled flit with filler only when a transmit slot comes, no finished
flit is waiting, and no TLP is offered. Two placement rules also leave filler
while a TLP is offered. A TLP that would start after the eighth start of a
flit starts at DW 0 of the next flit, and so does a TLP that would end beyond
the second flit after the one it starts in. A 512-byte write (132 DWs), for
example, starts no later than DW 45 of a flit, and a non-posted TLP that fits
may be placed in front of it. When nothing at all is waiting, the
slot carries a NOP flit. Every flit, NOP flits included, carries the current
ack or nak and one credit update.

TLP format
----------

Every TLP starts with a 16-byte header (four DWs, header bits 31:0 in DW 0).
A TLP whose type has bit 6 set carries ``len_dw`` payload DWs after the
header.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``tlp_type``
     - Table below
   * - 17:8
     - ``len_dw``
     - Payload length in DWs (1 to 128), or the requested length of a read
   * - 18
     - ``vc``
     - Virtual channel
   * - 19
     - ``ro``
     - Relaxed ordering
   * - 20
     - ``sh``
     - The TLP used shared-pool credits
   * - 21
     - ``ep``
     - Poisoned
   * - 25:22
     - ``gen``
     - Tag generation, echoed in the completion
   * - 29:26
     - ``last_be``
     - Byte enables of the last DW (0 when ``len_dw`` is 1)
   * - 31:30
     - reserved
     - 0
   * - 47:32
     - ``req_id``
     - Requester ID. Bits 5:0 are the requesting function, the rest 0
   * - 57:48
     - ``tag``
     - Tag
   * - 61:58
     - ``first_be``
     - Byte enables of the first DW
   * - 63:62
     - reserved
     - 0
   * - 127:64
     - ``info``
     - Depends on the type (table after next)

.. list-table::
   :header-rows: 1

   * - Type
     - Code
     - Class
     - Payload
   * - NOP filler
     - 0x00
     - none
     - no
   * - Memory read (MRd)
     - 0x01
     - non-posted
     - no
   * - Configuration read (CfgRd)
     - 0x04
     - non-posted
     - no
   * - Completion without data (Cpl)
     - 0x0A
     - completion
     - no
   * - Translation request
     - 0x10
     - non-posted
     - no
   * - Message (Msg)
     - 0x30
     - posted
     - no
   * - Invalidation request
     - 0x31
     - posted
     - no
   * - Invalidation completion
     - 0x32
     - posted
     - no
   * - Memory write (MWr)
     - 0x41
     - posted
     - yes
   * - Configuration write (CfgWr)
     - 0x44
     - non-posted
     - yes, 1 DW
   * - Completion with data (CplD)
     - 0x4A
     - completion
     - yes
   * - Message with data (MsgD)
     - 0x70
     - posted
     - yes, up to 16 DWs

.. list-table::
   :header-rows: 1

   * - Types
     - ``info`` bits
     - Fields
   * - MRd, MWr, translation request
     - 1:0, 63:2
     - address type (0 untranslated, 2 translated), address bits 63:2
   * - Cpl, CplD
     - 2:0, 8:3, 15:9, 28:16
     - status (0 successful, 1 unsupported request, 2 completer abort),
       completer function, lower address (byte address bits 6:0 of the first
       returned byte), byte count
   * - CfgRd, CfgWr
     - 5:0, 15:6
     - target function, register number (DW index)
   * - Invalidation request
     - 5:0, 11:6, 63:12
     - target function, log2 of the range size in bytes (12 or more), range
       address bits 63:12
   * - Invalidation completion
     - 5:0
     - function. The tag field carries the invalidation's tag
   * - Msg, MsgD
     - 7:0, 13:8, 63:14
     - message code, target function, message-specific

The byte count of a completion is the number of bytes its request asked for,
from ``len_dw`` and the byte enables. That is ``4 * len_dw`` less the bytes
before the first enabled byte of ``first_be`` and after the last enabled byte
of ``last_be``, and for a one-DW request the bytes from the first to the last
enabled byte of ``first_be`` (1 when ``first_be`` is 0). For example, a
three-DW read with ``first_be`` 0xC and ``last_be`` 0x3 asks for 2 + 4 + 2 = 8
bytes. A configuration completion carries byte count 4 and lower address 0.

Payload DW ``k`` of a memory write is the DW at address ``(addr & ~3) + 4k``.
A completion with data carries exactly the DWs the read asked for, in address
order. A memory write never crosses a 512-byte address boundary and a memory
read never asks for more than 256 bytes or crosses a 256-byte boundary. A
translation completion is a CplD to a tag in the translation range with two
payload DWs: bits 0 read allowed, 1 write allowed, 2 fault, 11:6 log2 of the
page size, 63:12 translated page address.

Tags
~~~~

.. list-table::
   :header-rows: 1

   * - Tags
     - Owner
   * - 0 to 511
     - DMA reads of the AXI subordinate
   * - 512 to 543
     - Translation requests
   * - 544 to 575
     - Non-posted requests sent through the message port

A DMA read tag is taken when its read is accepted and may wait for the read's
translation before its request is sent. A tag's generation changes every time
the tag is reused. A completion whose
tag is not outstanding, or whose generation, requester or function does not
match the outstanding request, is dropped and logged as unexpected. When two
completions for one outstanding request arrive back to back, the earlier one
on the link ends the request and the later one is logged as unexpected.

A completion to a DMA tag that matches its request ends the read whatever its
status and shape. A completion without data with successful status ends it
with SLVERR and is logged as unexpected, and one with UR, CA or a reserved
status ends it with SLVERR and is logged as a completion status error.

A DMA read that a function reset or a link down answers with SLVERR keeps its
tag until its completion arrives or the completion timeout it was sent with
expires. That completion is still matched, but it only frees the tag. It is
logged as its status says (a completion status error for UR, CA or a reserved
status, nothing for a successful CplD) and not as unexpected.

A DMA read takes its tag when the AXI subordinate splits it, and its
completion timeout runs from the cycle its request is sent. A tag whose
request is never sent never times out (see "Checks and failures" under "DMA
from the accelerator"). The timeout is ``T = 2^(10+code)`` cycles, with the
timeout code that the function has in the cycle the request is sent (DEVCTL).
A later change of the code or a reset of the function does not change it.
The timeout is detected no earlier than ``T`` and no later than
``T + 1,025`` cycles after the request was sent. When the check of the tag falls in a
cycle in which a completion error is logged, the timeout waits for the next
check, 512 cycles later. A read whose timeout is detected before it was
answered ends with SLVERR and is logged as a completion timeout.

A read keeps its tag until its completion has arrived or its timeout has been
detected, and until its last R beat has been taken, whichever comes last. So
the tag of a read that timed out is never given to another read within ``T``
cycles of its request being sent. The tracker offers every free tag at least once in
every 1,024 cycles, and a read that takes a tag takes the one on offer, so
while reads take a tag in every cycle a free tag is taken again within 1,024
cycles. For example, a read of a function at code 0 that sent its request with tag 17
at cycle 1,000 and got no completion is answered with SLVERR between cycles 2,024 and
3,049, and if its R beats are taken at once, tag 17 is offered again by cycle
4,100 at the latest.

The generation of a read that timed out stays reserved for that tag until a
completion with the tag and that generation arrives. The generation of a tag
advances by one each time the tag is given out, and a tag whose next
generation is reserved is not offered until the tracker has moved its
generation on by one, which skips the reserved generation. That takes up to
512 cycles for each reserved generation in a row. Therefore a completion to a read that timed out, carrying that read's
generation or the generation of an earlier read of the tag that also timed
out, is dropped and logged as unexpected whenever it arrives, whether or not
the tag has been given to a new read since. A generation whose completion
never arrives stays reserved until the block is reset, and a tag with all 16
generations reserved is not given out again. The peer sends at most one
completion for a request, so a second completion for a read that was
answered is not covered by this rule. It is dropped only if its generation
differs from that of the read then outstanding on the tag.

Malformed TLPs
~~~~~~~~~~~~~~

The receiver drops a malformed TLP and logs it on its function when the
requester ID names one. The unpacker drops a malformed TLP before it reaches
the receive buffer and returns its credits at once while the link is in Init
or Up. A TLP of a type that is not in the table returns no credits. A peer
that reaches Up first may send TLPs that arrive in our Init, and a malformed
one among them has its credits returned like any other. A TLP cut
off by a link down returns nothing, also when the drain that logs it runs on
into Init. A TLP
is malformed when its type is not in the table, a type with payload has
``len_dw`` 0, a memory write is longer than 512 bytes or crosses a 512-byte
boundary, a read asks for more than 256 bytes or crosses a 256-byte boundary,
a CfgWr is not exactly one DW, a completion's tag is above 575, a CplD is
longer than 64 DWs, a MsgD is longer than 16 DWs, or the TLP is cut off by a
link down.

A TLP is cut off when the link goes down after the receiver has taken the
flit that holds its first DW from the hold buffer and before the receiver has
handed on its last beat (to the receive buffer or to the owner of a
completion). This includes a TLP of which only the header has arrived. For
example, a memory write whose four header DWs end the last flit taken is cut
off, although none of its payload arrived. A TLP that starts after the eighth
start of its flit is never cut off, because it is dropped with its flit's
overflow (see below). Every cut-off TLP is logged as
``MALFORMED`` on the function of its requester ID, with its header, and is
counted as a TLP dropped by link down (id 13), not as a malformed TLP (id 12).
No byte of it reaches ``m_axi`` or any other port. A link down can cut off
several TLPs at once, and their events are logged one a cycle after it, in no particular order. For
example, a link down that meets a 512-byte host write after its second line
and a two-line CplD after its first logs two events and adds 2 to id 13.
A cut TLP whose header is split between the last flit taken and a flit that
was never taken is logged without a function and with a zero header, because
its requester ID may not have arrived. A TLP that was to be dropped as
malformed and is still in the receiver when the link goes down counts as cut
off (id 13), not as malformed.

A cut TLP whose first beat had already left the unpacker is also counted as
received (id 11), because that count is taken as a first beat leaves. A
cut-off TLP is logged on the function that the low six bits of its requester
ID name, whatever the state of that function of ours, and like any malformed
TLP it contains that function when the function's containment mask bit is
set and the function is not in reset. For an inbound host request this is the host's requester function
number, not the function that the request targets.

The ports do not show when a flit leaves the hold buffer, so at a link down a
TLP of the last flits delivered can be cut off (logged, id 13) or lost with
its flit (nothing logged). The count is exact when no flit arrived in the 200
cycles before the link down and the receive buffer took every beat offered.
Then every flit delivered was taken, and the TLPs cut off are exactly those
that started in a delivered flit and ended in a lost one.

Credits of a TLP are taken whole (one header and every line its length
covers) when its first beat enters the receive buffer, from the dedicated or
the shared counter as ``sh`` says. A cut TLP keeps them until it reaches the
head of its queue, where it is dropped with the lines that arrived and
returns exactly what it took to the same counter. This holds whatever its
function's state, so a cut non-posted TLP of a function in reset is dropped,
not answered UR, and the receive buffer logs nothing for it. For example, a
512-byte posted write on VC0 cut after two of its four lines holds one header
and four lines of the posted VC0 counters until it leaves, also across the
start of the next session (see "Credits"). The receive buffer hands a TLP to
its consumer only once all of its lines are in, so no part of a cut TLP
reaches ``m_axi`` or any other port. A cut TLP whose first beat had not entered the receive buffer took no credits
there, and the link down initializes the counters again.

A flit in which more than eight TLPs start is malformed. Our packer never
builds one, so a flit like that passing its CRC means that the peer is broken,
and the receiver treats it as a fatal link error. The flit is not replayed.
The first eight TLPs that start in it are received as usual, and so is a TLP
that began in the flit before, which is not among the eight. No TLP that
starts after the eighth is delivered. Those TLPs are not logged one by one,
return no credits, are counted neither as received nor as cut off, and do not
count as posted TLPs that a later completion must wait for. The receiver logs
the flit once as ``MALFORMED`` without a function (in ``GLOBAL_ERR_STATUS``),
with a zero header, and counts it once as a malformed TLP (id 12).

The receiver takes no flit behind the overfull one until the flit's first
eight TLPs have all been handed on (to the receive buffer or to the owner of
a completion). Then ``phy_retrain_o`` rises within three cycles and stays high
until ``phy_link_up_i`` falls, and flits are taken again. The wait is the time
the receiver needs to plan the flit's starts, two a cycle, plus the time the
receive buffer needs to take them, so it has no fixed bound. For example, a
flit of eleven one-DW memory writes delivers the first eight to ``m_axi``,
drops the other three, and raises ``phy_retrain_o`` 23 cycles after it
reaches the PHY input when the receive buffer takes every beat offered. The
PHY may drop the link at any time after ``phy_retrain_o`` rises, because the
flit's TLPs have already left the unpacker. From then on the rules under
"Link down" apply to them as to every request in flight. Writes among them
are delivered, and a non-posted request is answered or dropped depending on
how far it got before the link went down (a CfgWr that is already offered to
the function manager is carried out), so that outcome is left to the PHY's
timing. Credits start again as described under "Credits".

A link down that comes before the retrain request rises cancels it. A flit
that is still waiting for its TLPs at the link down asks for no retrain, and
nothing of it reaches the next session. The flit is still logged and counted
once. An overfull flit in the hold buffer at the link down is lost with the
hold buffer and is neither logged nor counted. Once taken from the hold
buffer it is logged and counted, and its first eight TLPs that had not been
handed on are cut off.

Software cannot tell an overfull flit from other events in the log. A
``MALFORMED`` entry in ``GLOBAL_ERR_STATUS`` is also made by a cut-off TLP
whose header was split, and by a malformed TLP whose header ends in a flit
that is not yet there when the TLP must be dropped. Id 12 counts overfull
flits together with malformed TLPs.

Credits
-------

The receiver advertises header credits (one per TLP) and data credits (one per
128-byte address-aligned line that the payload touches) for posted and
non-posted traffic on each VC, and one shared pool of header and data credits.
Completions are never credit-checked, because the requester reserved their
space when it sent the request. The receive buffer holds 384 headers and 256
lines, and the advertised total never exceeds that.

Credit updates carry cumulative limits modulo 4096, so a lost or repeated
update does no harm. A transmitter may send a TLP needing ``n`` credits of a
counter when ``(limit - consumed - n) mod 4096 < 2048``. A TLP takes its
header and data credits either both from its class's dedicated counters or
both from the shared pool, and in the second case it is sent with ``sh`` set.
The receiver returns the credits of an ``sh`` TLP to the shared counters when
it frees the TLP. The transmitter borrows from the shared pool only up to the
borrow cap of the class and VC. A class is eligible to send only while its
credits cover three of its largest TLPs plus the picks in flight, so a
partition must give posted traffic at least 3 headers and 12 lines and
non-posted traffic 3 headers and 3 lines, or leave a shared pool of at least 6
headers and 15 lines with borrow caps of at least 3 headers and 12 lines, or
that class stalls.

Every flit header carries one update. The receiver sends the counter whose
advertised limit is furthest ahead of the value it last sent for it, and every
eighth header sends the next counter in a fixed rotation instead, so every
counter is sent at least once in 80 headers. The first turn of a session
differs (see below).

The partition (dedicated sizes per class and VC, the shared pool and the
borrow caps) is written into shadow registers and applied at the next flit
boundary after software commits it. The rotation then takes every header until
it has gone once around all ten counters, so every counter is sent within 11
headers of the flit boundary at which the partition applies, once every
counter is ready (a standing reclaim request goes in place of its counter).
A reclaim confirmation for the peer takes a header ahead of any update, so
each confirmation sent during a turn adds one header to it. A partition
committed while the link is Down applies at once, so the next session starts
from it. A
limit raised under the old partition thus never reaches the peer long after
the change. Credits already advertised are never withdrawn without the peer's
consent. A shrinking allotment takes effect by holding back returns, and a
growing one is raised only by space that a shrinking one has freed. When the
shrinking class is idle, the receiver asks the peer through the reclaim
exchange to give up its unused credits above the new limit, and advertises
that space elsewhere only after the peer confirms.

.. list-table:: Reclaim exchange in the credit update field
   :header-rows: 1

   * - ``cu_sel``
     - Meaning
     - ``cu_value``
   * - 10, 11
     - Reclaim request for a header (10) or data (11) counter
     - bits 11:9 the counter (0 posted VC0, 1 non-posted VC0, 2 posted VC1,
       3 non-posted VC1, 4 shared), bit 8 the exchange identifier, bits 7:0
       how many unused credits the transmitter may keep
   * - 12, 13
     - Confirmation of exchange 0 for a header (12) or data (13) counter
     - bits 11:9 the counter, bits 8:0 the low nine bits of the transmitter's
       new limit
   * - 14, 15
     - The same for exchange 1
     - as above

The receiver repeats the request, and sends no limit for that counter, until
a confirmation with the same identifier arrives. The transmitter stops picking
that class, lowers its limit at the next flit boundary to what it has consumed
plus at most the amount it may keep, and confirms. A repeated request gives up
nothing more.

The receiver keeps, for every counter, what the TLPs in the receive buffer
hold, from the cycle a TLP's first beat enters until the TLP leaves. While the
link is down nothing is advertised and only this count is kept. A new link
session starts when the link leaves Down. Every TLP of the old session has
taken its credits by then, because the unpacker passes nothing on from the
first cycle of the link down. A TLP still in the receive buffer's lane FIFOs,
or cut off, counts with its whole length.

At the start of a session every counter is at 0 and is not yet ready to be
sent. The receiver visits one counter index (its header and data counters
together) every two cycles, starting with posted VC0 in the first cycle out of
Down, and at its first visit raises each counter to its allotment minus what
the old TLPs hold at that moment. The raise never exceeds the space that no
counter has committed, which can be smaller when old TLPs hold more than their
counter's allotment, and the rest then follows as those TLPs leave. Counting
the first cycle out of Down as cycle 0, counter index k (0 posted VC0 to 4
shared) is ready from cycle 2k + 2. A counter is never sent before it is
ready, so its first update of the session carries this value.

A session opens with one whole turn of the rotation. The first ten headers
that carry an update send the counters in ``cu_sel`` order, from posted VC0
headers (0) to shared data (9), and the counter with ``cu_sel`` s can go into
a header from cycle s + 3. A header carries no update (``cu_valid`` low) while
the next counter of the turn is not ready. These cycles count inside the
block, where a header is chosen a few cycles before its flit reaches
``phy_tx_flit_o``. With a header chosen every two cycles from cycle 2 the turn
ends at cycle 21, and a slot that falls the other way can move each update by
a cycle. After it the counters are chosen as described above.
The rest of each allotment is advertised as the old TLPs leave. For example,
after a retrain with eight one-DW posted writes on VC0 still in the receive
buffer, posted VC0 is first sent as its allotment less at most eight headers
and eight lines, and every other counter at its full allotment.

Link states
-----------

.. list-table::
   :header-rows: 1

   * - State
     - Entered when
     - Behaviour
   * - Down
     - reset, ``phy_link_up_i`` low, or the software link-down bit
     - Nothing is sent. Every unit flushes (see "Link down")
   * - Init
     - ``phy_link_up_i`` is high and the software bit is clear, so a clear of
       the software bit while the PHY stays up starts Init in the next cycle
     - NOP flits carry credit updates. No TLP is sent
   * - Up
     - every peer credit limit has been received in Init
     - Normal operation
   * - Retrain
     - four replay timer expiries without ack progress, a received flit with
       more than eight TLP starts, or the software retrain bit, each taken
       only in Init or Up
     - ``phy_retrain_o`` is high until ``phy_link_up_i`` falls. NOP flits are
       sent and no TLP is sent or replayed. Received flits and their TLPs are
       taken as in Up, but the credits of a malformed TLP are not returned,
       because the link down that follows initializes them. The link is not
       up for new DMA requests. There is no time-out, and a PHY that keeps
       ``phy_link_up_i`` high holds the link here until software sets and
       clears the link-down bit

Transaction rules
-----------------

Transmit ordering
~~~~~~~~~~~~~~~~~

The transmitter keeps, for each function and VC, a strict posted, a relaxed
posted, a non-posted and a completion queue.

* A strict posted TLP never passes an earlier posted TLP of its function and
  VC. A relaxed one may pass earlier posted TLPs.
* Non-posted and completion TLPs never pass an earlier posted TLP of their
  function and VC.
* Posted TLPs may pass non-posted and completion TLPs.
* Any other order is free, including the order between functions, between VCs
  and between a non-posted request and a completion.

A completion's function for these rules is the completer function on this
side.

DMA from the accelerator
~~~~~~~~~~~~~~~~~~~~~~~~~

The subordinate accepts one AW, one AR and one W beat a cycle. A write is cut
into memory writes of at most 512 bytes at 512-byte address boundaries. Byte
enables come from the strobes. A read is split into requests at 256-byte
address boundaries, each with one tag. The read data returns in AXI ID order,
one R beat for each beat of the burst, with RLAST on the last.

Write side
^^^^^^^^^^

W beats do not wait for translation. Every beat of a write of supported shape
is parked in the bridge's parking store as it arrives, and the write leaves the
store once its translation is back (or at once when its function does not
translate). Parking space is counted in blocks of four beats. A write of ``n``
beats reserves ``ceil(n / 4)`` blocks when its AW is taken, whatever its
address, and a burst of unsupported shape reserves none. Writes and their space
are freed out of order:

* a block is freed once the write's beats in it have been read out to leave,
  or once the write has been picked to fail,
* a write entry is freed once the write's own B response has been taken and
  every earlier write of its function and VC has left.

The bridge's resources are shared by all functions, and each function may hold
only part of them:

.. list-table::
   :header-rows: 1

   * - Resource
     - Total
     - Limit per function
   * - Write entries, from AW until freed
     - 128
     - 64
   * - Parking store, in beats (blocks of four)
     - 512 (128)
     - 320 (80)
   * - Write lookup ids, from lookup until the cache answers
     - 32
     - 16

The AW is taken into an input register and takes its entry from there. AWREADY
is low while that register holds an AW that cannot take an entry, which is the
case when the table holds 128 writes, when fewer than 8 blocks are unreserved,
when the AW's function holds 64 entries, or when it holds more than 72 blocks.
So a function can have one AW accepted beyond its limits, and that AW holds
the AW channel for every function until one of its function's writes frees an
entry or blocks. Up to three W beats are taken ahead of their AW, and after
that W waits only for its AW, so W is never held by a write that waits for its
translation.

A write that needs a translation takes a lookup id once an id is free and its
function holds fewer than 16. Lookups of waiting writes are made in any order,
also within a function, and a lookup that shares a miss already outstanding in
the cache holds its own id. A write of a function at its id limit waits, and
writes of other functions pass it.

With a translation round trip of about 400 cycles, a function that misses
every translation keeps up to 64 writes or 320 beats in flight, while a write
that hits or does not translate frees its blocks about 20 cycles and its entry
about 30 cycles after its AW.

A write leaves the store (its TLPs are queued for the link) when all its W
beats have been taken, its translation is back and these rules allow it:

* A write without relaxed ordering leaves only after every earlier write of
  its function and VC has left.
* A write with relaxed ordering may pass earlier writes of its function and VC.
* Writes of other functions, or of the same function on the other VC, are not
  ordered against it.

For example, function 5 misses on a write on VC 0. A later write of function 6
and a later relaxed write of function 5 on VC 0 leave as soon as their
translations hit, and so does a write of function 5 on VC 1. A later strict
write of function 5 on VC 0 waits for the miss. The blocks of the writes that
left are free again a few cycles later, and so are their entries once their B
responses have been taken, except for the relaxed write of function 5, whose
entry stays until the miss has left.

A write receives its B response once all its TLPs are queued for the link, or
once it has failed, and B responses keep AW order per ID. In every case the
response comes only after the last W beat of the write has been taken. This
holds for an SLVERR too, whether the function is in reset or contained, the
link is down, the translation failed or the burst is of unsupported shape. A
write that left early waits for its B response behind an earlier write with
the same AWID, and it keeps its write entry until then. So a function whose
writes share an AWID with a write that misses reaches its entry limit after 64
such writes. A DMA read is ordered after a DMA write only once the write has
its B response.

Read side
^^^^^^^^^

A read is split when the subordinate accepts it, and each piece takes its tag
then, so tags follow acceptance order. Up to 128 reads wait in the bridge for
their translation. One function may have at most 48 of them, hold at most 24
of the 32 read lookups, and hold at most 256 tags with pieces not yet sent. A
read that would pass a limit, or finds the table full, waits in the queue of
two behind ARREADY, and AXI then holds every later AR as well. A read waits for
its own translation and for room in the transmit queues, and for nothing else.
The requests of one function that the bridge has picked to send and that have
not yet left the transmit queues' non-posted store are at most 64, and those of
all functions at most 192. A function that holds more than 16 of them takes no
new read, no function takes one while all functions hold more than 144, and a
function that holds any of them takes none while all functions hold more than
112. Functions whose requests wait behind held posted TLPs therefore stop
taking reads at 112, while a function that holds none still takes reads up to
144. Each of these limits is judged without the reads taken in the two cycles
before, so a function can pass it by up to three reads.
A read of a function that is stalled on the read's VC (see "Host requests into
the accelerator") is not picked until the stall ends. A read
that would pass a limit or is stalled waits in the bridge, and reads of other
functions go past it. A read that will fail (a reset, containment, a
bus master clear or a link down met it, or its translation failed) never waits
for this room, so its SLVERR does not depend on the transmit queues. For
example, when eight functions stream posted writes on VC 0, the peer keeps
the VC 0 posted credits and the eight then issue reads on VC 0, their reads
wait in the bridge, and the reads of a ninth function on either VC are sent.

A read's requests may reach the link before those of any earlier read, also
one of its own function and ARID, and R still returns in ARID order. For example, a read of function 5 with ARID 3 misses in
the translation cache. A later read of function 6 with ARID 3 and a later read
of function 5 with ARID 4 both send their requests as soon as they hit. The R
beats of function 6 follow those of function 5, and those of ARID 4 are not
held.

Checks and failures
^^^^^^^^^^^^^^^^^^^

A read's completion timeout runs from the cycle its request is sent, with its
function's timeout code of that cycle. A piece that is never sent never times
out.

A write is checked when it leaves the parking store. A write that waits for
its translation fails when its result comes back if its function is blocked
by then. A write that a reset of its function meets while it waits fails, even
when the reset has ended before its turn, and the same holds for a link down
that meets it. A write that has started to leave is finished.

A read is checked when it is accepted and before each of its requests. A read
whose function is blocked at acceptance sends nothing. A function reset,
containment, a bus master enable clear or a link down that meets a read before
its last request has been sent fails every piece not yet sent, also when the
read still waits for its translation and when the reset has ended before the
read's turn. The pieces already sent keep their tags. The R beats of a failed
piece carry SLVERR and keep their place in ARID order.

.. list-table::
   :header-rows: 1

   * - Request
     - Response
   * - FIXED or WRAP burst, a burst crossing 4 KB, or a multi-beat burst with
       ``AxSIZE`` below 7
     - SLVERR, logged. The write's data is accepted and dropped
   * - Write strobes that are not one contiguous run over the burst, or a
       beat with no strobe set
     - SLVERR, logged. The lines before the broken beat, the first beat that
       is empty or in which the run is interrupted (at its end included), are
       still sent, as one memory write per 512-byte block, and the rest of the
       data is dropped
   * - Function in reset or contained, bus master enable clear, or link not up
     - SLVERR
   * - Translation failure or missing permission (see "Translation")
     - SLVERR, logged once as a translation fault
   * - Completion with UR, CA or a reserved status, poisoned completion,
       completion without data with successful status, completion timeout
     - SLVERR on every R beat of the affected request, logged

A read split into several requests answers each of them on its own. When one
request fails, only its own R beats carry SLVERR, and the beats of the other
requests carry OKAY if their completions were good. For example, a 512-byte
burst whose second 256-byte request gets a Cpl with UR status returns its
first two beats with OKAY and its last two with SLVERR.

Host requests into the accelerator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A memory request that hits an enabled BAR of an existing function with memory
enable set goes out of the AXI manager. The PF's BAR0 decodes ``2^pf_bar_log2``
bytes at its base. The VF aperture starts at the PF's VF BAR0 and holds one BAR
of ``2^vf_bar_log2`` bytes per enabled VF, VF ``n`` at ``base + (n-1) *
2^vf_bar_log2``.

Posted writes of one function and VC use one AWID, ``{0, vc, function}``, so
the interconnect keeps them in order. Reads use ARIDs 0 to 31, one for each
read in flight. ``AxADDR`` is the TLP address rounded down to 128 bytes, and
the strobes select the bytes. At most 64 posted TLPs of each VC and 32 reads
are in flight on the manager. A read is issued only after every posted TLP of its VC that
arrived before it has finished (a memory write finishes with its B response).
Configuration requests are carried out at once and are not ordered behind
earlier host memory writes. Each read gets exactly one completion. An AXI
SLVERR becomes a CA completion and a DECERR an UR completion. When the R beats
of one read carry both SLVERR and DECERR, the first error beat decides the
completion status. The ep bit of a request from the host is ignored. The
request is carried out as usual and nothing is logged.

The manager is sized for a read latency of 24 cycles (50 ns): the memory
behind ``m_axi`` returns the first R beat of a read at most 24 cycles after it
accepts the AR, and the beats of one read back to back after that. A read holds its slot
from the cycle the manager accepts it until its completion has left, which is
the memory latency plus six cycles when nothing waits, so 32 slots keep R busy
even with one-line reads offered one a cycle. Each slot holds up to two lines
of read data, so the read data RAM holds 64 lines of 128 bytes (8 KB). With a
slower memory every read is still answered, but reads wait for a free slot
and the R channel is not kept busy.

The completions of one function wait on the link behind its posted TLPs of
the same VC, and the block bounds what they hold. Count as held by a function
the units of its completions that are not yet on the link and of its requests
that have been taken and not yet answered. A unit is one header with one
128-byte line, and a completion takes as many units as the lines its data
spans, at least one. A non-posted request (memory read, configuration request,
or any request that is answered UR) is carried out only while its own units
leave its function at most 96 units and every function together at most
128, and, when its function has posted TLPs of the request's VC waiting to be
sent, every function together at most 112. The last 16 units thus serve only
requests of functions with no posted TLPs waiting on that VC, whose
completions do not wait behind posted TLPs of their own, so functions whose
completions wait behind held posted TLPs cannot take them from the others.
Whether posted TLPs wait is judged when the request is carried out, so the
completion of a request carried out just before its function's posted TLPs
arrive can still wait behind them.
A configuration write that sets the function-reset bit of ``DEVCTL`` is the
exception: it waits only while every function's completions hold 136 units, so
a function whose completions wait can still be reset. A request that would
pass these limits waits in the receive buffer until its function's
completions move, and later requests of other functions, on either
VC, are carried out before it. Once a request of a function on a VC waits, the later
requests of that function on that VC wait behind it, and they are carried out
in the order in which they arrived, so room that its completions give back
goes to the oldest of them. While a request waits only for room in the total
of 128, later requests of every function wait too, and while one waits only
for room in the 112, later requests of every function with posted TLPs
waiting on their VC wait too. The waiting requests of the functions are
carried out in turn, and requests of functions with no posted TLPs waiting on
their VC are still carried out within the last 16.

A VC is stalled while it has posted TLPs waiting to be sent and none of them
has been sent for 256 cycles, as when the peer keeps its posted credits, and a
function is stalled on the VC while the VC is stalled and the function has
posted TLPs of that VC waiting. A non-posted request of a
stalled function and VC is carried out only while the completions of every
function together hold at most 64 units with its own, and otherwise waits in
the receive buffer until the stall ends, so the completions of stalled
functions leave at least 64 units to the others. A configuration write that sets the
function-reset bit never waits for a stall. For example, the host keeps 256 reads of 256 bytes of VF 1's BAR open on VC
0 while VF 1's DMA writes on VC 0 flow. The 49th and later reads of VF 1 wait in
the receive buffer and are carried out in order as VF 1's completions leave,
and a read of the PF or a configuration write to VF 3 that arrives after them is
answered at once. If the peer then keeps VC 0 posted credits, VF 1's later
reads wait until it returns them, and the PF's reads are still answered. The
reads of VF 1 that were carried out before the stall was seen keep their
units until it ends.
Note that the waiting reads hold the receive buffer's non-posted credits of
their VC, so the host cannot send more non-posted requests on that VC once
they fill them.

A memory or configuration request that hits no BAR or targets a function
that is in reset, contained or absent is answered with an UR completion when
it is non-posted and dropped when it is posted. Both are logged. Msg and MsgD
go to ``msg_rx`` whatever the state of their target function, with nothing
logged.

A request that arrived before or during a reset of its function is handled the
same way whenever it reaches the head of its queue, also after the reset has
ended: a memory write is dropped, and a memory read or configuration request
is answered UR. It is logged only if that happens while the reset lasts. A
write whose AW the manager presented before the reset began goes out whole,
AW and every W beat, even when the memory takes them after the reset has
ended, because AXI does not let AWVALID fall. No other AW of the function is
presented from the first cycle of its reset on, and no AR after that first
cycle.

A completion with data for a DMA read never passes a posted TLP of the same VC
that arrived on the link before it. Its data stays in the completion buffer
until every such posted TLP has finished.

Configuration space
~~~~~~~~~~~~~~~~~~~

Configuration requests name the target function and a DW register number. Write
data and read data are payload DW 0, and the write's ``first_be`` selects the
bytes.

.. list-table::
   :header-rows: 1

   * - Register
     - Name
     - Access
     - Content
   * - 0x000
     - ID
     - RO
     - bits 15:0 vendor 0x1DF0, bits 31:16 device 0x0001 (PF) or 0x0002 (VF)
   * - 0x001
     - COMMAND
     - RW
     - bit 1 memory enable, bit 2 bus master enable
   * - 0x004
     - BAR0_LO
     - RW, PF only
     - bits 3:0 read 0xC (64-bit prefetchable memory). Address bits below the
       BAR size read 0
   * - 0x005
     - BAR0_HI
     - RW, PF only
     - upper address bits
   * - 0x010
     - DEVCTL
     - RW
     - bits 3:0 completion timeout code, ``2^(10+code)`` cycles, reset value
       6. Writing 1 to bit 15 starts a function reset. Bit 15 reads 0
   * - 0x011
     - DEVSTS
     - RO
     - bit 0 transactions pending, bit 1 function in reset
   * - 0x020
     - SRIOV_CTL
     - RW, PF only
     - bit 0 VF enable. Clearing it resets every VF
   * - 0x021
     - SRIOV_NUMVF
     - RW, PF only
     - bits 5:0 number of VFs, applied at the next flit boundary. VFs above a
       reduced count are reset
   * - 0x022
     - SRIOV_TOTAL
     - RO, PF only
     - 63
   * - 0x024
     - VF_BAR0_LO
     - RW, PF only
     - base of the VF aperture. Bits 3:0 read 0xC, bits below
       ``6 + vf_bar_log2`` read 0
   * - 0x025
     - VF_BAR0_HI
     - RW, PF only
     - upper address bits
   * - 0x030
     - ATS_CTL
     - RW
     - bit 0 translation enable, reset value 0. Bits 31:1 read 0
   * - 0x031
     - ATS_CAP
     - RO
     - bits 5:0 invalidation queue depth, 32

DEVSTS bit 0 is set while any unit holds a request or TLP of the function,
other than the configuration request that reads it. It clears at most 1,028
core cycles after the last one ends, because the completion tracker's sweep
visits one of its 512 tags a cycle and needs two rounds to see a function idle.

Other registers read 0 and ignore writes. A configuration request to a
function that does not exist or is in reset is answered UR. A function's
registers return to their reset values when its reset ends. A PF reset also
resets every VF and the SR-IOV registers. The BAR sizes come from APB
registers, with reset values of 20 (1 MB) and 16 (64 KB).

Function reset
~~~~~~~~~~~~~~

A function reset starts when a configuration write that sets DEVCTL bit 15 is
carried out, when VF enable is cleared (every VF) or when the VF count is
reduced (the VFs above the new count). From that cycle the function is in
reset:

* New AXI requests of the function are answered SLVERR.
* Inbound memory and configuration requests to it are dropped (posted) or
  answered UR (non-posted). Msg and MsgD still go to ``msg_rx``.
* Its queued posted and non-posted TLPs are dropped from the transmit queues.
  Its completions, including the one for the configuration write that
  started the reset and UR completions made during the reset, are still
  sent.
* Its DMA writes in the parking store are dropped with their data and
  answered SLVERR, in AW order per ID, also when their B response waits
  behind a write of another function after the reset has ended. A write that
  has started to leave is finished (see "DMA from the accelerator").
* The pieces of its DMA reads that the bridge has not sent are answered SLVERR
  in ARID order and send nothing. Their R beats can follow the reset when they
  wait behind an earlier read of another function with the same ARID.
* Its outstanding DMA reads are answered SLVERR when the completion
  tracker's sweep of the tags reaches them, within 515 cycles of the first
  cycle of the reset. The tracker does not look at the reset when a
  completion arrives, so a completion that ends such a read before the sweep
  answers it is taken as usual, also in the first cycle of the reset. The
  read then returns its data with OKAY if its R beats start before the sweep
  reaches its tag. Their tags stay allocated until the completion arrives (see
  "Tags") or the completion timeout that the read was sent with expires.
* Its memory and configuration requests in the receive buffer, those that
  were there when the reset began and those that arrive during it, are dropped
  (writes) or answered UR (reads and configuration requests) when they reach
  the head of their queue, even if that is after the reset has ended. Each TLP's credits, shared
  credits to the shared pool, are returned once, when it leaves the buffer.
* Its inbound reads in the AXI manager are completed with UR, after their read
  data if the AR was already issued. Its inbound writes are dropped unless
  their AW was already presented on ``m_axi``; such a write goes out whole and
  finishes without effect on the completion stream (see "Host requests into
  the accelerator").

The reset ends when every unit holds nothing of the function, and at the latest
its completion timeout plus 512 cycles after it began. The bound uses the
timeout code that DEVCTL holds after the write that starts the reset. Every
other function runs on throughout. During the reset the receive buffer waits only for the
function's TLPs still on their way from its input to its queues and for a
configuration request of the function that the function manager has not yet
taken, the DMA bridge waits only for the function's writes that had started
to leave and its reads that had started to send their requests, the message
port waits as described under "Message port", and the AXI manager
waits for nothing of the function, so a stalled memory or another function's
translation never holds a reset: what they still hold of the function is finished as above after the
reset if need be, in its turn, without slowing or reordering other functions.
Until it has, the function's transactions pending bit (DEVSTS bit 0) stays
set.

Link down
~~~~~~~~~

The link goes down when ``phy_link_up_i`` falls or software sets the
link-down bit. A retrain, whatever asked for it, ends in a link down, because
the PHY drops ``phy_link_up_i`` for it. ``phy_link_up_i`` may stay low for as
little as one cycle, and every rule of this section holds for any length of
link down.

When the link goes down the replay buffer is flushed and sequence numbers
restart at 0 in the next session. Credits are initialized again as described
under "Credits". Register contents and configuration space are kept.

On the transmit side, every outstanding and queued non-posted request of the
port fails (DMA reads with SLVERR). Every DMA write that has been accepted but
has not started to leave is dropped with its data and answered SLVERR in AW
order per ID, also when the link is up again by the time its turn comes.
Posted TLPs and completions in the transmit queues are dropped and counted.
After a short link down the rest of a DMA write that had started to leave is
sent in the new session, like a completion that has begun. A DMA write has
started to leave once the first line of its first TLP has been handed to the
transmit queues, and a TLP counts as queued there once its header has been
taken, so a TLP whose header the queues take after the link down has ended is
sent in the new session.
A completion that arrives for a request made before the link went down is
never used (see "Tags" for DMA reads). A completion to a translation tag is
logged as unexpected, because link down frees every translation request slot
at once. While the link is not up, new DMA requests are answered SLVERR.

On the receive side, a TLP whose last beat had not arrived is cut off and
dropped (see "Malformed TLPs"). TLPs of flits that are still in the hold buffer are lost,
because the link down empties it (see the replay protocol document). Every memory write that the receive buffer
took whole before the link went down is delivered on ``m_axi`` as if the link
had stayed up, with its AW, all its W beats and the same strobes and order.
This holds wherever the write is when the link goes down: still queued in the
receive buffer, taken by the AXI manager with its AW not yet presented, or
with its AW presented and part of its W beats sent. The flits that carried
these writes were acked, so the sender counts them as done, and a user expects
them in memory. Posted messages other than invalidations are delivered to the
message port in the same way. Invalidation requests and completions are
dropped (see "Resets and link down" under the translation rules).

A non-posted request still in the receive buffer when the link goes down is
dropped without a completion. A configuration request or message that the
buffer is already offering to the function manager or the message port stays
offered and is carried out, and a completion made for it is handled like the
completions in the transmit queues. For a memory read, what happens depends on
how far it got in the AXI manager:

.. list-table::
   :header-rows: 1

   * - Read at the link down
     - Outcome
   * - Offered to the AXI manager, waiting for a read slot
     - Taken when a slot frees, also after the link is up again. No AR, no
       completion
   * - In a read slot, AR not yet presented
     - No AR, no completion
   * - AR presented on ``m_axi`` and not yet accepted
     - The AR stays presented, unchanged, until ARREADY, because AXI does not
       let ARVALID fall. Its R beats are taken (RREADY stays high) and
       discarded, and no completion is sent, in this session or the next
   * - AR accepted, R beats still to come
     - R beats taken and discarded, no completion
   * - All R beats in, completion not yet begun
     - No completion
   * - Completion begun, some of its lines handed to the transmit queues
     - The rest of it is handed over, and the transmit queues drop it if the
       link is still down when it is queued there a few cycles later. After a
       shorter link down it is sent in the new session, and the peer drops it
       as a completion for a request made before the link down

An AR can first appear on ``m_axi`` in the first cycle of a link down,
because AR is registered, but no AR of a read received before the link down
first appears after that cycle. The read's slot is free again once its last R beat is in, so a
memory that stalls R holds slots, and the reads of the new session wait for
them. Nothing of these reads is logged.

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - Bad flit (uncorrectable group, CRC failure)
     - Replayed and counted. Corrected groups are only counted
   * - Malformed TLP
     - Dropped, credits returned, logged on the function if known
   * - TLP cut off by a link down
     - Dropped with its credits returned when it leaves the receive buffer,
       logged as malformed, counted as dropped by link down
   * - Flit with more than eight TLP starts
     - TLPs after the eighth dropped without credit return, flit logged once
       without a function, link retrained
   * - Memory or configuration request that hits no enabled BAR, or to a
       function in reset, contained or absent
     - UR for non-posted, dropped for posted, logged
   * - Unexpected completion
     - Dropped, logged
   * - Completion with UR or CA status, poisoned completion, completion
       timeout
     - SLVERR for the DMA read, logged on the function
   * - AXI manager SLVERR or DECERR
     - CA or UR completion for reads, logged for writes
   * - Unsupported AXI subordinate burst
     - SLVERR, logged

An uncorrectable error of a function contains it when its containment mask
bit is set. A contained function's new requests fail and the others go on,
until software clears the containment or resets the function.

Translation
-----------

A function whose ATS_CTL enable bit is set has every DMA request translated
before it is sent. The block keeps a translation cache of 512 entries (64
sets of 8 ways) tagged by function and page, and asks the host for a
translation on a miss. With the enable bit clear, DMA addresses go out as they
are, with address type 0. An AXI burst never crosses 4 KB, so each AXI request
is looked up once, by its 4 KB page.

A translated memory write or read carries address type 2 and the translated
address: the page address of the translation, and the bits of the DMA address
below the page size. Pages are 4 KB to 1 GB (``size_log2`` 12 to 30). The
cache may evict an entry at any time, so a page can be requested again at any
time, and the host answers every request.

.. list-table::
   :header-rows: 1

   * - TLP
     - Fields
   * - Translation request (0x10, non-posted)
     - ``len_dw`` 2, ``first_be`` and ``last_be`` 0xF, tag 512 plus the
       request slot (0 to 31), a new generation at each use of the slot,
       requester function, VC 0, address type 0 and the untranslated 4 KB
       page address in ``info`` (address bits 11:2 zero)
   * - Translation completion (CplD)
     - To the request's tag, generation and requester, two payload DWs as
       given under "TLP format", byte count 8 and lower address 0
   * - Invalidation request (0x31, posted)
     - Target function, ``size_log2`` of 12 or more and the range address
       bits 63:12 (aligned to the size) in ``info``, and a tag of the host's
       choosing
   * - Invalidation completion (0x32, posted)
     - The invalidation's tag, requester and ``info`` function equal to the
       target function, VC 0

A translation completion is a failure when its status is not successful, it
is poisoned, its fault bit is set, its ``size_log2`` is outside 12 to 30, or
it has other than two payload DWs. A failure installs nothing and ends every
DMA request waiting on it with SLVERR. A DMA write whose page lacks write
permission, or a read whose page lacks read permission, ends with SLVERR too.
Both are logged on the function as a translation fault. A translation request
that gets no completion within the function's completion timeout ends its
waiting requests with SLVERR and is logged as a completion timeout. The
timeout runs from the cycle of the miss that made the request. A translation
request of a function that is stalled on VC 0 (see "Host requests into the
accelerator") is not sent while the stall lasts, and the requests of other
functions are sent. At most 32 translation requests wait in the transmit
queues at once, also those whose own timeout has passed, and a function that
has any of them waiting there sends no new one while 24 or more wait. The
last 8 places thus serve only functions that have none waiting, so requests
that were sent before their function's stall was seen cannot keep the others'
requests from the link.

A completion to a translation tag whose lower address is not 0 is malformed.
It is dropped and logged once, as malformed, on its requester function, and
it is not logged as a translation fault or as unexpected. When its tag,
generation and requester match an outstanding translation request, that
request fails at once as for a failed completion, so its waiting DMA requests
end with SLVERR without waiting for the timeout. For example, a CplD to tag
515 with lower address 8 installs nothing and ends every request waiting on
slot 3.

Misses to the same function and 4 KB page share one outstanding request. Up
to 32 requests are outstanding, and one function holds at most 16 of them, so
a function that misses on every page against a slow host leaves 16 slots to
the others. A request orphaned by a function reset, or sent before an
invalidation of its function arrived, is never shared: a later miss of the
same page sends a request of its own, with another tag. A miss shares no
request of its function while an invalidation of that function is queued or
in progress.

A miss that finds no free slot, or whose function already holds 16, leaves
the lookup pipeline and waits in the cache's table of waiting lookups, which
has one entry for every lookup id of each port. It goes back into the
pipeline when a slot is free and its function holds fewer than 16. While it
waits it takes no pipeline cycles, the lookups behind it go on, and answers
still free their slots, so a waiting miss can never hold the slot it waits
for. For example, VF 9 misses on 40 different pages while
the host holds every answer. Sixteen requests go out and the other 24 lookups
wait in the table. A miss of the PF in the meantime sends its request at once,
and hits of other functions are not slowed.

A read waiting for its translation holds back only its own requests. Later
reads send theirs as their translations come back, and only the R beats of later reads
with its ARID wait for its data. A write waiting for its translation keeps its
data in the parking store and holds only the later strict writes of its
function and VC, and the B responses of later writes with its AWID.

Translation enable
~~~~~~~~~~~~~~~~~~

Whether an AXI request is translated is decided once, when the subordinate
accepts it, from its function's ATS_CTL enable bit at that cycle. A request
accepted with the bit clear goes out with address type 0 and its own address,
whatever the bit does later. A request accepted with the bit set never goes
out with its untranslated address. Every TLP of it carries address type 2 and
a translated address, or the request ends with SLVERR.

When software clears the bit, every lookup of the function that is still
waiting for its translation fails without waiting for the answer, and its
request ends with SLVERR. This also holds when software sets the bit again
before the answer comes back, because the lookup fails on the clear and is
not retried. A lookup made while the bit is clear fails at once and sends no
translation request, whether it would hit or miss. A request whose translation
came back before the clear goes out translated in full, including the rest of
a read that is being split, and an invalidation waits for it as for any other
use. The cache registers the bit on its way in, so a lookup result given in
the cycle in which its enable input falls, or in the next, may still be ok.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - Logged by the cache
   * - Lookup waiting for its translation when the bit is cleared, also if the
       bit is set again before the answer
     - ok=0, the request ends with SLVERR
     - One translation fault
   * - Lookup made while the bit is clear
     - ok=0 at once, no translation request
     - One translation fault
   * - Translation request outstanding at the clear, answered
     - The translation is installed, and lookups made after the bit is set
       again can hit it
     - Nothing
   * - Translation request outstanding at the clear, not answered
     - Times out as usual
     - One completion timeout

Each lookup ended by the bit is logged once, as a translation fault, so there
is one event per DMA request. A timeout is logged once per translation
request. Both carry the header of a translation request (type 0x10,
``len_dw`` 2, the function as requester and the 4 KB page address in
``info``). Its tag is 512 plus the slot for a timeout, and 0 for a lookup
ended by the bit, because such a lookup may have no request of its own. A
lookup ended by the bit also logs generation 0 and both byte enables 0. A
permission fault is logged with the same header and tag 0. A lookup of a
function in reset, or during link down, ends without a log.

For example, a read of function 9 misses, and software clears the bit while
the translation request is out. The read ends with SLVERR on every R beat
without waiting for the completion, and function 9 logs one translation
fault. When the completion arrives, the translation is installed. A read of
function 9 accepted after the clear goes out untranslated.

Invalidations
~~~~~~~~~~~~~

Each function advertises an invalidation queue depth of 32 in ATS_CAP. The
host keeps at most that many invalidations outstanding across all functions
of the port. An invalidation request is taken from the receive buffer at
once, so posted traffic never waits on it. It removes every entry of its
function whose page overlaps the range. A request beyond the 32 queued is
dropped and logged as unsupported.

An invalidation completion is sent only after every DMA request that used a
translation the invalidation removes has placed the last byte of its last TLP
in a flit, or has been dropped. A parked write whose translation came back
before the invalidation keeps that translation. It leaves with it and the
completion waits for it, so the completion can wait for an earlier strict
write of the same function and VC that is still missing. The cache hands the
completions to the transmit queues in the order the invalidations arrived,
each once every use stamped with its epoch or an earlier one has been
released, whatever function made that use. A completion can therefore wait
for another function's traffic there. In the transmit queues each completion
is a posted TLP of its own function, so completions of one function leave in
arrival order, while a completion of one function may pass another
function's completion that waits for posted credits. A translation completion whose request was sent before
an invalidation of the same function arrived is never installed and never
used: the requests waiting on it send a new translation request. A miss
arriving after such an invalidation never merges into the older request.

Resets and link down
~~~~~~~~~~~~~~~~~~~~

A function reset removes the function's entries and ends its waiting DMA
requests with SLVERR. Its outstanding translation requests keep their slots
until their completion arrives, which is then dropped, or until the
translation timeout, so a late completion can never be taken for another
function's request. The orphaned slots still count against the function's 16
until then, so after a reset with 16 requests outstanding the function's first
miss can wait up to its completion timeout for a slot, while the other
functions keep theirs. Invalidations of the function that are queued when its
reset begins, or that arrive during it, are discarded without a completion,
because the reset removes every translation of the function. A completion
that the cache has already handed to the transmit queues is a posted TLP of
the function and is dropped with its other posted TLPs if it has not left. The reset does
not wait for orphaned slots.

At link down every outstanding translation request fails (its waiting DMA
requests end with SLVERR), the cache is emptied, and queued invalidations are
discarded without a completion, because no invalidation can reach the block
while the link is down and the peer sees the same link down. The invalidation
being walked and those whose completion waits for their epoch to drain are
discarded too, and so is one that reaches the cache in the first cycle of
the link down. A translation
request or invalidation completion that the transmit queues have not taken
when the link goes down is withdrawn in that cycle and never sent, so nothing
of one session reaches the next.
On the receive side, an invalidation request or completion that is still in
the receive buffer at link down is dropped when it reaches the head of its
queue, with its credits returned and nothing logged. An invalidation request
of the old session never reaches the cache after the first cycle of a link
down, also when the link is up again before the receive buffer would have
handed it over. Memory writes received
before the link down are still delivered.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two DMA writes of one function and VC to the same address, strict
       ordering
     - Reach the AXI manager of the peer in acceptance order
   * - The same with relaxed ordering on the later write
     - Order is free
   * - DMA writes of different functions or VCs to one address
     - Order is free
   * - A DMA read and an earlier DMA write of the same function and VC to one
       address
     - The read is sent after the write, so it returns the written data
   * - A DMA read and an earlier write of another function or VC
     - Order is free
   * - Host writes to a BAR and then returns a completion for a DMA read
       through the same VC
     - The read data is returned on R only after the host's write has its B
       response
   * - A completion and a function reset of its function
     - Used as usual until the tracker has answered the read (see "Function
       reset"), dropped after that
   * - A configuration write that starts a function reset
     - Its completion is sent
   * - A partition commit and a flit boundary
     - The new partition applies from the next flit boundary after the commit
   * - Link down and a DMA read in flight
     - The read gets SLVERR. A completion for it in a later session is dropped
   * - Link down and a host read whose AR is presented on ``m_axi``
     - The AR stays until it is accepted, its R data is discarded and no
       completion is sent
   * - Link down and host writes received before it
     - Every one is written to memory in order, also one that has sent part
       of its W beats
   * - A strict DMA write and an earlier write of the same function and VC that
       waits for its translation
     - The later write waits in the parking store and leaves after the earlier
       one
   * - Two DMA writes with one AWID, the earlier one waiting for its
       translation
     - The later write may leave first. Its B response follows the earlier
       write's
   * - A DMA read and a parked write of the same function and VC, the read
       issued before the write's B response
     - Order is free
   * - An AW of a function at its entry or parking limit and a later AW of
       another function
     - The later AW waits on the AW channel until the earlier one has been
       taken
   * - A DMA read that waits for its translation and a later DMA read with
       the same ARID, of any function
     - The later read's requests may reach the link first. Its R beats follow
       the earlier read's
   * - A miss and an outstanding translation request of the same function
       and 4 KB page
     - The miss waits on that request, unless the function has been reset
       since the request was made or the request was sent before an
       invalidation of the function arrived. Then the miss sends its own
       request
   * - A function's miss while it holds 16 translation requests, or while all
       32 are outstanding
     - The miss waits outside the lookup pipeline, and other lookups go on
   * - ATS_CTL cleared and set again while a lookup waits for its translation
     - The lookup fails and its request ends with SLVERR
   * - A function reset and a DMA read of the function behind another
       function's missing read with the same ARID
     - The read does not hold the reset. Its unsent pieces end with SLVERR,
       and its R beats follow the earlier read's

Message port
~~~~~~~~~~~~

A TLP offered on ``msg_tx`` is sent as it is. A non-posted request must carry
a tag from 544 to 575 that is not outstanding. A request with another tag, an
MRd of more than 16 DWs, a payload of 0 or more than 16 DWs or one that
crosses a 128-byte line, or an unknown type is accepted, dropped and logged as
unsupported on the requester function. The port keeps room for the completion
of every outstanding request, so completions are always accepted. A completion
leaves on ``msg_rx`` with its received header and with its first returned DW
in bits 31:0. A tag is free again once its completion has left ``msg_rx``.

``msg_tx`` takes a completion whenever fewer than 8 completions that it took
earlier wait in the transmit queues, and only then, and a non-posted request
whenever fewer than 32 of its requests wait there, and only then. The port
itself holds up to two TLPs on their way to the queues, an input register and
an output register, so while 8 of its completions wait in the queues
``msg_tx`` has taken exactly two more. A completion or request waits there behind the
posted TLPs of its function and VC. ``msg_tx`` is taken in order, so a TLP that
waits for this holds every later TLP on ``msg_tx``.

On a link down, or a reset of the requester function, every open request is
answered on ``msg_rx`` with a Cpl carrying UR status, the request's requester
ID, tag, generation and VC, and byte count 0. A completion already buffered is
delivered instead, and a completion that arrives later is dropped and logged
as unexpected. A completion whose first beat arrived before the request failed
and whose last beat arrives after the failure is dropped too, without a log. A
second completion for a tag whose completion is already buffered, even one
that starts right after the last beat of the first, is dropped and logged as
unexpected. A received request leaves in one beat with payload DWs 0 to 15.

While the link is not up, a non-posted request offered on ``msg_tx`` is
answered at once with a UR completion on ``msg_rx``, and a posted TLP is
dropped without a log.

A function reset waits for the port while it holds a TLP of the function that
``msg_tx`` has handed over and that has not reached the transmit queues, and
while a completion of the function is buffered and has not left on
``msg_rx``. The consumer on ``msg_rx`` must therefore never hold
``msg_rx_ready_i`` low for more than two cycles in a row, or a function reset
can outlast its bound. With that rule the port holds a function in reset for at
most 315 cycles after the later of the start of the reset and the last TLP of
the function taken on ``msg_tx``, provided that the transmit queues take each
TLP from the port within two cycles and that no two completions to message
tags start in consecutive cycles. Neither of the two is guaranteed, because a
link short of credits can fill the queues and one flit can carry several small
completions. TLPs of a function in reset are still taken on ``msg_tx`` and go
to the transmit queues as usual (a non-posted request is answered UR at once).
Each of them extends the port's hold on the reset, so the accelerator should
stop sending a function's TLPs while ``FUNC_RESET0`` or ``FUNC_RESET1`` shows
it in reset.
