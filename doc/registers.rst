Fundao-TL register map
======================

The registers sit behind a 32-bit APB4 slave on ``pclk_i``. The register file
itself runs on the core clock, and a bridge carries one access at a time
across. Every register is 32 bits wide at a word-aligned byte offset, and the
whole map fits in ``paddr_i[15:0]``. The C header ``sw/fdl_regs.h`` carries
the same offsets, fields and reset values.

APB access
----------

An access takes a few cycles of each clock, because the request and its
answer each pass a two-flop synchronizer. The rules seen from the bus are:

* ``pstrb_i`` selects the bytes a write changes. A field is written only where
  its bytes are enabled, and a write-1-to-clear or write-1-to-pulse bit acts
  only where its byte is enabled.
* ``pprot_i`` is ignored.
* An access to an offset that is not in the map, or to an address that is not
  word aligned, ends with ``pslverr_o`` and reads 0. A write to a read-only
  register is ignored without an error.
* While the core is in reset (``rst_ni`` low) an access ends with
  ``pslverr_o`` and reads 0. The bridge waits three APB cycles before it
  decides this, so an access in the first APB cycle after ``rst_ni`` rises is
  carried out normally.
* An APB reset alone (``preset_ni`` low) abandons the access in flight. The
  core keeps running and every register keeps its value. A write that was
  abandoned this way may or may not have taken effect. The next access waits
  until the bridge has cleared the abandoned one on the core side too, which
  takes a few cycles of each clock, and then goes through normally.
* An access that is in flight when the core reset is asserted either
  completes normally or ends with ``pslverr_o``. A write in flight then may or
  may not take effect. It never hangs.

Reads have no side effects anywhere in the map.

Register summary
----------------

Access types are RO (read only), RW (read and write), W1C (write 1 to clear),
W1P (write 1 to pulse, reads 0) and WC (any write clears).

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 14 42

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ``ID``
     - RO
     - 0x0F10_1DF0
     - Vendor 0x1DF0 in bits 15:0, block 0x0F10 in bits 31:16
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x0000_0100
     - Minor version in bits 7:0, major version in bits 15:8
   * - 0x0008
     - ``CTRL``
     - RW, W1P
     - 0
     - Link down and retrain controls
   * - 0x000C
     - ``LINK_STATUS``
     - RO
     - 0
     - Link state
   * - 0x0010
     - ``TC_VC_MAP``
     - RW
     - 0x0000_00F0
     - Bit ``t`` is the VC of traffic class ``t``
   * - 0x0014
     - ``BAR_SIZE``
     - RW
     - 0x0000_1014
     - PF BAR and VF BAR sizes
   * - 0x0020
     - ``PART_SHARED``
     - RW
     - 0x00C0_00C0
     - Shared pool, headers and data lines
   * - 0x0024
     - ``PART_P0``
     - RW
     - 0x0018_0030
     - Dedicated posted credits of VC0
   * - 0x0028
     - ``PART_NP0``
     - RW
     - 0x0008_0030
     - Dedicated non-posted credits of VC0
   * - 0x002C
     - ``PART_P1``
     - RW
     - 0x0018_0030
     - Dedicated posted credits of VC1
   * - 0x0030
     - ``PART_NP1``
     - RW
     - 0x0008_0030
     - Dedicated non-posted credits of VC1
   * - 0x0034
     - ``PART_CAP``
     - RW
     - 0x00C0_00C0
     - Borrow caps on the peer's shared pool per class and VC
   * - 0x0038
     - ``PART_COMMIT``
     - W1P
     - 0
     - Bit 0 commits the six partition registers
   * - 0x0040
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Interrupt causes
   * - 0x0044
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt enables, one per cause
   * - 0x0048
     - ``GLOBAL_ERR_STATUS``
     - W1C
     - 0
     - Error codes logged without a known function
   * - 0x0050
     - ``FIRST_ERR_INFO``
     - RO, W1C
     - 0
     - First error since the log was cleared
   * - 0x0054 to 0x0060
     - ``FIRST_ERR_HDR0`` to ``FIRST_ERR_HDR3``
     - RO
     - 0
     - Header of the first error, bits 31:0 in ``HDR0``
   * - 0x0080 to 0x00BC
     - ``STAT_COUNT[0..15]``
     - RO, WC
     - 0
     - Event counters, one per event, at ``0x0080 + 4*id``
   * - 0x0100
     - ``CONTAIN_EN0``
     - RW
     - 0
     - Containment enable of functions 0 to 31
   * - 0x0104
     - ``CONTAIN_EN1``
     - RW
     - 0
     - Containment enable of functions 32 to 63
   * - 0x0108
     - ``CONTAINED0``
     - RO, W1C
     - 0
     - Functions 0 to 31 that are contained
   * - 0x010C
     - ``CONTAINED1``
     - RO, W1C
     - 0
     - Functions 32 to 63 that are contained
   * - 0x0110
     - ``FUNC_RESET0``
     - RO
     - 0
     - Functions 0 to 31 that are in reset
   * - 0x0114
     - ``FUNC_RESET1``
     - RO
     - 0
     - Functions 32 to 63 that are in reset
   * - 0x0118
     - ``ERR_PENDING0``
     - RO
     - 0
     - Functions 0 to 31 with any error status bit set
   * - 0x011C
     - ``ERR_PENDING1``
     - RO
     - 0
     - Functions 32 to 63 with any error status bit set
   * - 0x0400 to 0x04FC
     - ``FUNC_ERR_STATUS[0..63]``
     - W1C
     - 0
     - Error status of function ``f`` at ``0x0400 + 4*f``

Every other offset ends with ``pslverr_o``. In a build with fewer than 64
functions the status words of the missing functions read 0.

Control and link
----------------

.. list-table:: ``CTRL``
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Description
   * - 0
     - ``LINK_DOWN``
     - RW
     - Holds the link down while set. The link trains again once it is
       cleared
   * - 1
     - ``RETRAIN``
     - W1P
     - Writing 1 requests a retrain of the link. Reads 0

.. list-table:: ``LINK_STATUS``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 1:0
     - ``STATE``
     - 0 down, 1 credit initialization, 2 up, 3 retrain

.. list-table:: ``BAR_SIZE``
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Description
   * - 5:0
     - ``PF_LOG2``
     - 20
     - log2 of the PF BAR size in bytes (20 is 1 MB)
   * - 13:8
     - ``VF_LOG2``
     - 16
     - log2 of each VF BAR size in bytes (16 is 64 KB). The VF aperture is
       64 times this size

The BAR sizes must be changed only while memory enable is clear in every
function, because the BAR decode of inbound requests follows them at once.
Sizes below 12 (4 KB) are not supported.

Credit partition
----------------

Each partition register holds a header count in bits 8:0 and a data line count
in bits 24:16. The six registers are shadows. Software writes them in any
order and then writes 1 to ``PART_COMMIT`` bit 0, and the credit manager
applies the whole set at the next flit boundary. The reset values are the
partition the credit manager starts with, so a commit of unchanged registers
changes nothing.

.. list-table::
   :header-rows: 1

   * - Register
     - Headers (bits 8:0)
     - Data lines (bits 24:16)
   * - ``PART_SHARED``
     - 192
     - 192
   * - ``PART_P0``
     - 48
     - 24
   * - ``PART_NP0``
     - 48
     - 8
   * - ``PART_P1``
     - 48
     - 24
   * - ``PART_NP1``
     - 48
     - 8
   * - ``PART_CAP``
     - 192
     - 192

The dedicated and shared header counts must add up to at most 384, and the
data line counts to at most 256, the size of the receive buffer. The defaults
use exactly that. ``PART_CAP`` limits what this block's transmitter borrows
from the peer's shared pool, per class and VC. It does not limit the peer. Its
reset value lets one class borrow the whole of a pool of the reset size.

Errors and interrupts
---------------------

Every unit reports errors as events. All events of all sources are logged in
the cycle after they arrive, so none is ever lost. An event sets the bit of
its code in the status word of its function, or in ``GLOBAL_ERR_STATUS`` when
the function is not known.

.. list-table:: Error codes (bit ``n`` of a status word is code ``n``)
   :header-rows: 1

   * - Code
     - Name
     - Meaning
     - Uncorrectable
   * - 1
     - ``MALFORMED``
     - Malformed TLP received
     - yes
   * - 2
     - ``UNSUPPORTED``
     - Request answered UR or dropped (no BAR hit, function absent, in reset
       or contained), or a message-port request refused
     - no
   * - 3
     - ``UNEXPECTED_CPL``
     - Completion that matches no outstanding request
     - no
   * - 4
     - ``CPL_STATUS``
     - Completion with UR or CA status
     - yes
   * - 5
     - ``POISONED``
     - Poisoned completion
     - yes
   * - 6
     - ``CPL_TIMEOUT``
     - Completion timeout
     - yes
   * - 7
     - ``TRANS_FAULT``
     - Translation fault
     - yes
   * - 8
     - ``AXI_MGR_RESP``
     - SLVERR or DECERR on the AXI manager port
     - yes
   * - 9
     - ``AXI_SUB_BURST``
     - Unsupported burst on the AXI subordinate port
     - no
   * - 10
     - ``LINK_DOWN``
     - Not used, never set
     - no
   * - 11
     - ``FUNC_RESET``
     - Not used, never set
     - no

Bit 0 of the status words is never set. Writing 1 to a status bit clears it.
An event that arrives in the same cycle as the clear of its bit leaves the bit
set.

.. list-table:: ``FIRST_ERR_INFO``
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Description
   * - 0
     - ``VALID``
     - RO, W1C
     - The log holds an event. Writing 1 clears the log, and the next event
       fills it again
   * - 1
     - ``FUNC_KNOWN``
     - RO
     - ``FUNC`` is valid
   * - 2
     - ``UNCORRECTABLE``
     - RO
     - The event was uncorrectable
   * - 7:4
     - ``CODE``
     - RO
     - Error code
   * - 13:8
     - ``FUNC``
     - RO
     - Function

The header words hold the header of the TLP that the event concerns. An AXI
manager write error is reported from the write's B response, for which the
manager keeps only the AWID, so its header words hold the type (memory write)
and the VC and read 0 in every other field.

When several sources report in the same cycle, the log keeps the event of
the lowest-numbered source. The whole word and the four header words read 0
while ``VALID`` is clear.

An event is uncorrectable when its code is marked so in the table of error
codes, whichever unit reports it, and ``FIRST_ERR_INFO.UNCORRECTABLE`` shows
that mark. A function is contained when an uncorrectable event of that
function is logged while its ``CONTAIN_EN`` bit is set, and events logged
without a known function contain nothing. The function's bit in ``CONTAINED0``
or ``CONTAINED1`` stays set until software writes 1 to it or the function is
reset, and it is held clear for as long as the function is in reset. The same
vector drives ``func_contained_o`` to the rest of the block.

.. list-table:: ``IRQ_STATUS`` and ``IRQ_ENABLE``
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - ``ERROR``: an error event was logged
   * - 1
     - ``CONTAIN``: a function became contained
   * - 2
     - ``FIRST``: the first-error log was filled

``irq_o`` is high while any cause is set together with its enable. It is a
level in the core clock domain and follows the status one core cycle later.

Event counters
--------------

``STAT_COUNT[id]`` counts the events of ``id``. A counter can take up to 15
events in one core cycle, which the TLP counters need because the packer can
place up to three TLP starts in a cycle and the receiver can hand on up to
four. The counters saturate at
0xFFFF_FFFF. A write of any value clears the counter, and the events of the
cycle of the clear are counted after it, so a counter cleared in a cycle with
two events then reads 2.

The flit counters (ids 0 to 2) count flits handed to the PHY. The TLPs-sent
counter (id 10) counts TLPs as the packer places their first DW in a flit, so
a TLP in a flit that a link down discards before it is sent is counted too.

The TLPs-received counter (id 11) counts a TLP when the receiver hands on its
header (to the receive buffer or to the owner of a completion). A malformed
TLP is counted in id 12 instead, and so is a flit with more than eight TLP
starts, once. A TLP that a link down cuts off has been counted in id 11 and
is counted again in id 13. Id 13 also counts every TLP that a link down drops
from the transmit queues. Without a link down, id 11 of one side equals id 10
of the other once the link is idle.

.. list-table::
   :header-rows: 1

   * - Id
     - Offset
     - Event
   * - 0
     - 0x0080
     - Flit sent
   * - 1
     - 0x0084
     - NOP flit sent
   * - 2
     - 0x0088
     - Replayed flit sent
   * - 3
     - 0x008C
     - Flit received
   * - 4
     - 0x0090
     - Bad flit received (uncorrectable group or CRC)
   * - 5
     - 0x0094
     - Flit with a corrected FEC group
   * - 6
     - 0x0098
     - CRC error
   * - 7
     - 0x009C
     - Selective nak sent
   * - 8
     - 0x00A0
     - Go-back-N nak sent
   * - 9
     - 0x00A4
     - Replay timer expiry
   * - 10
     - 0x00A8
     - TLP sent
   * - 11
     - 0x00AC
     - TLP received
   * - 12
     - 0x00B0
     - Malformed TLP
   * - 13
     - 0x00B4
     - TLP dropped by link down
   * - 14
     - 0x00B8
     - Flit lost to a full hold buffer
   * - 15
     - 0x00BC
     - Duplicate flit dropped

Example
-------

To move 16 lines from the shared pool to posted VC0 and enable containment of
function 5:

#. Read ``PART_SHARED`` (0x00C0_00C0) and write 0x00B0_00C0.
#. Read ``PART_P0`` (0x0018_0030) and write 0x0028_0030.
#. Write 0x1 to ``PART_COMMIT``.
#. Write 0x0000_0020 to ``CONTAIN_EN0``.
