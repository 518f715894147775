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
memory writes at 512-byte boundaries, and their lines go straight into the
transmit payload store, header last. Reads are cut at 256-byte boundaries and
each piece takes a tag and a generation from ``fdl_cpl_tracker``, in AXI
acceptance order.

``fdl_tx_queues`` keeps four queues (strict posted, relaxed posted,
non-posted, completion) for each function and VC as linked lists in banked
one-port RAM, with only the heads in flops. Two round-robin arbiters pick up to
one posted or completion TLP and one non-posted TLP a cycle. A non-posted head
is eligible only when no earlier posted TLP of its function and VC is queued.
The credit check is off the pick loop: ``fdl_credit_manager`` registers one
eligible bit per class and VC with room for two of the largest TLPs, and the
debit lands a cycle after the pick. The picked posted TLP streams as chunks
(the header, then one chunk per payload line), two a cycle.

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
the elastic buffer in front of ``fdl_tlp_unpacker``. The unpacker finds TLP
starts from the header's first-start field and from lengths decoded at every
DW position, realigns payload to 128-byte address lines, drops malformed TLPs
and sends requests on two lanes to ``fdl_rx_buffer`` and completions to their
owner by tag range.

``fdl_rx_buffer`` holds 384 headers and 256 lines in queues per class and VC,
decodes BARs and dispatches memory requests to ``fdl_axi_mgr``, configuration
requests to ``fdl_func_manager``, messages to ``fdl_msg_port`` and UR
completions back to the transmit queues. A posted and a non-posted engine each
send one line or one header-only TLP a cycle. Their reads win the two one-port
line banks, and arriving lines wait in a three-entry write queue. Lines are
allocated to alternate banks, so the oldest queued line whose bank is not being
read can nearly always be written, and the buffer keeps up with one arriving
line and one departing line a cycle. An invalidation goes to the translation
cache's port as soon as it is allocated and leaves a placeholder in the posted
queue, so posted traffic never waits on it and the posted count stays in link
order. Every TLP counts toward its function's busy bit from the cycle it
enters the buffer. The AXI manager issues a read only
after the posted TLPs of its VC that arrived before it have finished, and it
reports that progress as a per-VC count. Completions for DMA reads carry the
same count as a ticket, so ``fdl_cpl_tracker`` returns read data only after
the host writes that preceded it on the link.

Control
-------

``fdl_link_ctrl`` runs the link states, ``fdl_func_manager`` holds the
configuration space and sequences function resets from the busy vectors of
every unit, and ``fdl_err_unit`` holds the registers, the error logs and the
APB bridge.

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
     - two line banks and four header banks
   * - Transmit payload store
     - 512 lines
     - eight one-port banks

Verification
------------

The plan, the reference model and the test list are in
``verification.rst``. The hardest units have their own testbenches under
``dv/unit``, and the block is tested back to back through a PHY model under
``dv/top``.
