Goldfield feed handler interface specification
==============================================

The feed handler receives one set of up to 8 MoldUDP64 market-data feeds that
the exchange sends twice, on two redundant lines A and B. It takes the first
good copy of every message, recovers what both lines lost from the exchange's
retransmission server, and gives the strategy one stream of messages, each
feed in order and each message once, or a gap marker where a message could
not be recovered. Packets that arrive in order go straight to the output while
they are still arriving (cut through), so the strategy can act on a message
before its packet's FCS has been checked, and must be ready to undo that if
the packet turns out bad.

The block runs in one clock domain, ``clk`` at 390.625 MHz, and is reset as a
whole by ``rst_n``. Each line is a full-duplex SerDes port with a 66-bit block
interface at 10G or 25G, the same speed on both lines, chosen by
``cfg_speed_25g`` at reset. This document says what is seen at the ports and
registers. The feed handler design document describes how it is built.

Ports
-----

Lines are indexed 0 (A) and 1 (B) in every two-entry port.

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 390.625 MHz.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, released synchronously to ``clk``.
   * - ``cfg_speed_25g``
     - in
     - 1
     - 1 for 25GBASE-R, 0 for 10GBASE-R. Must be stable while ``rst_n`` is
       high.
   * - ``gbx_feed_tx_request``
     - in
     - 2
     - Per line, the gearbox asks for the next transmit block.
   * - ``feed_gbx_tx_block``
     - out
     - 2 x 66
     - Per line, transmit block.
   * - ``gbx_feed_rx_valid``
     - in
     - 2
     - Per line, a receive block is presented.
   * - ``gbx_feed_rx_block``
     - in
     - 2 x 66
     - Per line, receive block.
   * - ``feed_gbx_rx_slip``
     - out
     - 2
     - Per line, slip the receive block boundary by one bit.
   * - ``feed_stg_tvalid``, ``stg_feed_tready``
     - out, in
     - 1, 1
     - Message stream handshake.
   * - ``feed_stg_tdata``
     - out
     - 128
     - Message bytes, first byte in bits 7:0.
   * - ``feed_stg_tkeep``
     - out
     - 16
     - Byte enables.
   * - ``feed_stg_tlast``
     - out
     - 1
     - Last transfer of a message or marker.
   * - ``feed_stg_tuser``
     - out
     - 72
     - ``gft_feed_user_t``, see `Message stream`_.
   * - ``feed_host_rx_t*``
     - out
     - 64
     - Received frames to the host: ``tvalid``, ``tready`` (in), ``tdata``,
       ``tkeep`` (8), ``tlast``, ``tuser`` (1, the line).
   * - ``host_feed_tx_t*``
     - in
     - 64
     - Frames from the host to send: ``tvalid``, ``tready`` (out),
       ``tdata``, ``tkeep`` (8), ``tlast``, ``tuser`` (1, the line).
   * - ``host_feed_aw*``, ``w*``, ``b*``, ``ar*``, ``r*``
     -
     - 32
     - AXI4-Lite register port, 16-bit addresses, 32-bit data.
   * - ``feed_host_irq``
     - out
     - 1
     - Interrupt, level, high while a masked-in ``IRQ_STATUS`` bit is set.

Reset and initialization
------------------------

While ``rst_n`` is low every output is idle: no ``tvalid``, no ``awready``,
``wready`` or ``arready``, no slip, and idle blocks on both transmit ports. No
port accepts a transfer in reset. After reset the store runs an
initialization sweep of 512 cycles. Until ``STATUS.INIT_DONE`` rises no packet
is stored or routed, the host ports accept nothing, frames received on the
lines are dropped without a count, and both lines send idle. The register
port works from the third clock edge at which ``rst_n`` is high.

After reset every feed is disabled, with ``expected`` equal to 1. The host
configures the feed table and the request settings, then sets ``expected``
(``SET_EXPECTED``) or lets the feed learn it (``LEARN``), and enables the
feed.

Gearbox interface
-----------------

Each line's gearbox interface follows the Goldfield-TOE interface
specification, section Gearbox interface, with the block format, the request
rule of the transmit side, the slip rule and block lock of the receive side,
the Clause 49 decoding and receive state machine, the BER monitor and the
Clause 46 link fault rules given there. The two lines are independent.

A line shows a local fault while it has no block lock, while its BER monitor
shows high BER, or while it receives local-fault ordered sets. It shows a
remote fault while it receives remote-fault ordered sets. Both are in
``STATUS``.

Feed packets
------------

A received frame is a feed packet when it is an IPv4 frame, with at most one
802.1Q tag, of version 4 and header length 5, not a fragment, with protocol
UDP and a UDP length that fits the IPv4 total length and holds at least the
20-byte MoldUDP64 header, sent to one of these:

* the group (``FEED_GROUP_A`` or ``_B``) and UDP port (``FEED_PORT_A`` or
  ``_B``) of a feed on that line,
* the unicast response address (``LOCAL_IP``, ``LOCAL_PORT``) with the
  MoldUDP64 session of a feed (an answer from the retransmission server).

The lowest-numbered matching feed takes the packet, and a group match is
taken before a match on the unicast response address. The destination MAC
address, the VLAN identifier and the IPv4 flags other than the fragment bits
are not checked. A UDP length above 1480 bytes, whose payload could not fit a
standard frame, counts as a length error. The UDP payload is the MoldUDP64 packet:

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bytes
     - Meaning
   * - Session
     - 10
     - Session name, compared with the feed's ``FEED_SESSION``.
   * - Sequence number
     - 8
     - Big-endian sequence number of the first message.
   * - Count
     - 2
     - Big-endian message count. 0 is a heartbeat, 0xFFFF ends the session.
   * - Message blocks
     - rest
     - Count blocks, each a 2-byte big-endian length L and L bytes.

Message k of a packet (from 0) has sequence number seq + k. A heartbeat's
sequence number is the next one the exchange will send.

A packet is good when the MAC found no FCS, code, runt or oversize error,
the IPv4 header checksum is good, the UDP checksum is good or zero, and the
frame holds the whole UDP length. Bytes after the UDP length are ignored. A
frame that matches a feed but has a bad IPv4 header checksum or an
inconsistent UDP length is dropped and counted (``PARSE_IP_CHECKSUM_ERROR``,
``PARSE_LENGTH_ERROR``). A matching frame that ends before the count field of
the MoldUDP64 header is a length error, and one that holds the header but ends
before the UDP length is a feed packet that ends bad. Every other frame that
is not a feed packet goes to the host.

Packets of a disabled or ended feed are dropped, and each is counted once
(``DECIDE_DISABLED``). A packet whose header comes while the feed is disabled
or ended counts at its header, whether it then ends good or bad. A heartbeat,
a session-end copy or a stored data packet whose header came before is judged
at its end. If it ends good on a feed that is disabled, or ended and not
taking it (Session end), it is dropped and counts then. One that ends bad is
not counted here.
A packet whose session is not its feed's is dropped
(``DECIDE_SESSION_MISMATCH``), sets the feed's bit in ``SESSION_MISMATCH`` and
raises ``IRQ_STATUS.SESSION_MISMATCH``.

Message stream
--------------

The strategy receives messages and markers on a 128-bit AXI4-Stream. Each
message or marker is one group of transfers ending with ``tlast``, and groups
never interleave. ``tuser`` is valid on every transfer:

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 63:0
     - ``seq``
     - Sequence number of the message, or of the first lost message of a gap
       marker, or of the session-end packet.
   * - 66:64
     - ``feed``
     - Feed number.
   * - 68:67
     - ``kind``
     - 0 message, 1 gap marker, 2 session end.
   * - 69
     - ``packet_start``
     - First transfer of the first message delivered from a packet.
   * - 70
     - ``packet_end``
     - Last transfer of the last message delivered from a packet.
   * - 71
     - ``packet_bad``
     - With ``packet_end`` only: the packet was bad, cancel it.

A message of L bytes takes ceil(L / 16) transfers, with its first byte in
byte lane 0 of the first transfer. ``tkeep`` is contiguous from lane 0 and all
ones except on the last transfer. A message of zero bytes is one transfer with
``tkeep`` zero. The message's length block is not sent.

A gap marker is one transfer with ``kind`` 1, ``tdata[63:0]`` the number of
lost messages, ``tkeep`` 0x00FF and ``tlast``. A session-end marker is one
transfer with ``kind`` 2, ``tkeep`` zero and ``tlast``. Markers never carry
``packet_start``, ``packet_end`` or ``packet_bad``.

The messages of one packet are delivered together, framed by one transfer with
``packet_start`` and one with ``packet_end``. When ``packet_end`` comes with
``packet_bad``, every message from that packet's ``packet_start`` transfer to
this transfer is cancelled and the strategy must undo what it did on them.
When no message is open at the point the packet is found bad, the
``packet_end`` and ``packet_bad`` flags come on one extra transfer with
``tkeep`` zero and ``tlast``, which carries no message. It has ``kind`` 0,
the packet's feed, and as ``seq`` the packet's sequence number plus the number
of message blocks whose length field had arrived. When a packet's data ends
inside a message (a frame cut short), that message's next transfer is replaced
by a closing transfer with ``tkeep`` zero, ``tlast``, ``packet_end``,
``packet_bad`` and the message's own ``seq``, and ``packet_start`` too if no
earlier transfer of the packet was delivered. A cancelled packet's messages
come again later from another copy, or are covered by a gap marker.

Per feed, once cancelled packets are removed, the stream holds every message
from ``expected`` on exactly once and in sequence order, except those covered
by gap markers, and every gap marker covers exactly the messages that are
missing just before the next message of that feed. Streams of different feeds
interleave at packet and marker boundaries. Markers and messages of one feed
are in order with each other.

A packet that is cut through holds its last message's last transfer until its
FCS and UDP checksum are checked, so ``packet_end`` comes with the verdict.

A good packet whose message blocks do not match its UDP length and count (a
block that runs past the payload, fewer bytes than the count needs, or bytes
left after the last message) is an exchange-side fault that both copies
share. It is cancelled like a bad packet, followed by a gap marker for the
messages it should have delivered, counted (``OUT_MALFORMED``) and raises
``IRQ_STATUS.MALFORMED``. The feed then moves on, and a later packet of the
same front chain delivers only messages above the malformed packet's range.

Arbitration and recovery
------------------------

Every feed has a sequence number ``expected``, the first message it has not
yet delivered. The handler keeps, per feed, a packet being cut through (at
most one), a chain of stored packets that continue ``expected`` (the front
chain), a chain of stored packets above a gap (the held chain), and one
standby copy of the range being cut through. The rules below decide what the
strategy sees. They are stated for a packet covering messages
``[seq, seq + count)``.

Route at the header
~~~~~~~~~~~~~~~~~~~

A data packet is routed once its MoldUDP64 header is in:

#. A packet with nothing new (``seq + count <= expected``, or wholly inside
   the front or held chain's range) is dropped and counted
   (``DECIDE_DUPLICATE``). A copy that overlaps only the range being cut
   through is not dropped, because that copy may still end bad.
#. A packet that covers ``expected`` (``seq <= expected < seq + count``) is
   cut through when nothing of the feed is being cut through or waiting as a
   front chain or standby copy, the output takes no other packet at that
   moment, and the output FIFO has room for the whole packet. Its messages
   below ``expected`` are not delivered (``DECIDE_CUT``).
#. Otherwise it is stored if the store grants cells for it (``DECIDE_STORE``,
   see `Store and quotas`_), and judged again at its end.
#. Otherwise it is dropped (``DECIDE_NO_CELLS``).

End of a cut-through packet
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A good cut-through packet moves ``expected`` past its last message, and its
standby copy, if any, is freed. A bad one is cancelled on the stream
(``DECIDE_BAD_PACKET``), ``expected`` stays, and the standby copy takes its
place as the front chain, or is freed if a front chain has formed in the
meantime. With neither the feed waits for the other line or a request as for
any gap.

End of a stored packet
~~~~~~~~~~~~~~~~~~~~~~

A stored packet that ends bad is freed. One that ends good is judged against
the feed's state at that time:

The cases are tried in this order:

#. It overlaps only the range being cut through (``expected < seq + count <=
   claim_end``): it becomes the standby copy if it covers ``expected`` and
   there is no standby copy yet, and is freed otherwise.
#. It has nothing new: it is freed.
#. It covers ``expected`` and there is no front chain: it starts the front
   chain.
#. It continues the front chain (``seq <= front_end < seq + count``), whether
   or not it covers ``expected``: it is appended to it.
#. It lies above ``expected``: it starts the held chain, is appended to it
   (``seq <= held_end < seq + count``) or put in front of it
   (``seq < held_start <= seq + count``, and the held chain then ends at the
   larger end).
#. Anything else is freed and counted (``DECIDE_NOT_ADJACENT``), and the gap
   request later covers it.

When the front chain reaches ``held_start``, the held chain is joined behind
it and the front chain ends at the larger of the two ends
(``DECIDE_CHAIN_JOIN``). When ``expected`` reaches ``held_start`` with no
front chain, the held chain becomes the front chain, or is freed if it ends at
or below ``expected``. A front chain is delivered as soon as nothing of the
feed is being cut through, ahead of later live packets of that feed. Its
messages below ``expected`` are skipped, and so are those at or below the
highest message already delivered from the chain by a packet that was not
cancelled. So overlapping packets, server answers with other boundaries and
late copies all come out once.

Gaps and requests
~~~~~~~~~~~~~~~~~

A feed has a gap when it has a held chain or has seen a good heartbeat above
``expected``, and has no front chain and nothing being cut through. The gap
ends at the held chain's start, or, with no held chain, at the highest
heartbeat sequence number seen (``gap_end``). The feed then waits ``GAP_WAIT`` µs for the other
line. If the gap is still open, a request for ``[expected, gap_end)``, cut to
``REQUEST_MAX`` messages, goes to the retransmission server and the feed waits
``REQUEST_WAIT`` µs. Each wait that ends without progress sends the next
request, up to ``REQUEST_TRIES`` requests. When the last wait ends without
progress, the gap is declared lost: a gap marker for ``[expected, gap_end)``
is sent, ``expected`` moves to ``gap_end``, ``DECIDE_GAP_LOST`` counts, and
``IRQ_STATUS.GAP_LOST`` is raised, and the held chain becomes the front
chain. Only a rise of ``expected`` restarts the wait from ``GAP_WAIT`` and
clears the count of requests. A copy in flight or a front chain that closes
the gap for a time keeps both, so a line that keeps delivering bad copies of
the missing range cannot hold off the declaration. A gap that closes counts
``DECIDE_GAP_FILLED``. A request is never sent for an empty range, and a
feed has at most one request outstanding. A heartbeat changes the feed only
at its good end, and the range of a packet that ends bad never sets a gap's
end.

A request is a MoldUDP64 request packet: the feed's session, the first
sequence number and the count, sent by UDP from ``LOCAL_IP``:``LOCAL_PORT`` to
``SERVER_IP``:``SERVER_PORT``, from ``LOCAL_MAC`` to ``SERVER_MAC``, with an
802.1Q tag when ``VLAN.ENABLE`` is set, IPv4 TTL 64, DF set, identification 0,
and valid IPv4 and UDP checksums. The first request of a gap goes out on the
line of ``REQUEST.LINE`` and each retry alternates lines. A line with a local
or remote fault is not used while the other line has neither. The server's
answers are ordinary feed packets to the unicast response address and take
the routes above.

Store and quotas
~~~~~~~~~~~~~~~~

The store holds 512 cells of 128 bytes of UDP payload. A packet needs
ceil(length / 128) cells. It is refused when the feed's stored and reserved
cells plus its own would pass ``FEED_QUOTA``, or when it does not cover
``expected`` and would leave fewer than 12 free cells (one maximum-length
packet, kept for packets that fill a gap), or when too few cells are free.
A refusal at the quota or for too few free cells, while the feed has a gap,
declares that gap lost as soon as the gap is open (nothing of the feed in
flight and no front chain). A refusal with no gap only drops the packet,
because no gap end is known yet, and the loss is found and recovered like any
other. A refusal that only keeps the reserve declares nothing, because the
reserve is there for the packet that fills the gap. ``IRQ_STATUS.STORE_FULL``
is raised by every refusal. The store covers about 20 µs of a full 25G line,
which bounds the skew between lines that is absorbed at full load.

Session end
~~~~~~~~~~~

A good session-end packet (count 0xFFFF) puts the feed in its ended state,
sends a session-end marker with the packet's sequence number
(``DECIDE_SESSION_END``) and raises ``IRQ_STATUS.SESSION_END``. Once the
marker is sent, the feed takes no more packets until the host enables it
again.

Every message below the session end's sequence number is delivered or covered
by a gap marker before the session-end marker. Until the marker is sent, the
feed still takes data packets that end at or below the end's sequence number,
from either line or from the server, and the messages missing below the end
form a gap that waits, is requested and is declared lost by the rules of
Gaps and requests like any other. The marker follows as soon as nothing below
the end is missing. For example, with messages 1 and 2 delivered and [3, +2)
and [5, +2) lost on line A, a session end at 7 on line A opens the gap
[3, 7). Line B's copies of [3, +2) and [5, +2) that come within ``GAP_WAIT``
are delivered as messages 3 to 6 and the marker follows them. If neither line
brings them, a request for [3, +4) goes to the server after ``GAP_WAIT``, and
only when the last request's wait ends without progress does a gap marker
for 3 to 6 come ahead of the session-end marker. A data packet that reaches
past the end's sequence number, a heartbeat and a second copy of the session
end are dropped (``DECIDE_DISABLED``). A packet that is stored only after the
marker is freed (``DECIDE_DISABLED``). A feed that is still learning sends the
marker alone. A host command waits until the marker has been sent.

Host commands
-------------

The host controls each feed through ``CMD`` with these commands. A command is
taken within four cycles, shown as ``COMMAND_PENDING`` in ``FEED_STATE``, and
applied between packets, once nothing of the feed is being cut through.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Command
     - Effect
   * - ``ENABLE``
     - The feed takes packets. Clears the ended state.
   * - ``DISABLE``
     - The feed takes no packets. Its stored packets are freed and its gap
       closed without a marker. A packet still being stored is freed at its
       end (``DECIDE_DISABLED``) if the feed is still disabled then, and is
       judged as usual otherwise. A
       ``LEARN`` that waits stays in force, so after ``ENABLE`` the first
       data packet still sets ``expected``.
   * - ``SET_EXPECTED``
     - ``expected`` takes the value of ``CMD_VALUE``. Stored packets are freed
       and the gap closed without a marker. It ends a ``LEARN`` that waits.
   * - ``LEARN``
     - The next data packet that comes while nothing of the feed is being
       cut through sets ``expected`` to its sequence number. Learning ends
       when a packet of the feed is routed to the store, whether or not it
       gets cells, or when a cut-through packet ends good. So only a packet
       cut through that ends bad lets the next one set ``expected`` again.
       Stored packets, and packets still being stored when the command is
       applied, are freed and the gap closed without a marker.

``DISABLE``, ``SET_EXPECTED`` and ``LEARN`` also free the stored packets that
the output has been given for the feed. A chain of them being read stops at
the end of the packet being read, and the feed's chains and gap markers still
waiting for the output are dropped. From then on the strategy gets only what
had left the store, at most the 2 KiB output FIFO and that packet. The stored
packets that a command frees count in no counter, and so do the packets
still being stored when a ``LEARN`` is applied, even where the feed is
disabled or ended by the time they end.
``COMMAND_PENDING`` stays set until the output has stopped the chain or has
reached the first of the feed's waiting chains and markers. After ``DISABLE``,
``expected`` is the first message the output did not deliver, so a feed that
is enabled again goes on from there.

Host ports
----------

Received frames that are not feed packets and have no MAC error appear on
``feed_host_rx_t*`` from the destination MAC to the last byte before the FCS,
with ``tuser`` the line. Each line has a 2 KiB store-and-forward FIFO, and a
frame that does not fit is dropped whole and counted (``HOST_RX_DROP`` of its
line, ``IRQ_STATUS.HOST_RX_DROP``). Each FIFO holds 256 words of 8 bytes, and
up to five words already read for the host port do not count. Frames of the two lines alternate at frame
boundaries.

Frames from the host arrive on ``host_feed_tx_t*`` without FCS, with
``tuser`` the line on every transfer, ``tkeep`` contiguous from lane 0 and all
ones except on the last transfer. Each line has a 2 KiB store-and-forward
FIFO, and a frame is sent only once it is complete. Frames under 60 bytes are
padded with zeros. A frame over 1518 bytes is dropped and counted
(``HOST_TX_DROP``), and a frame of zero bytes is dropped without a count.

Transmit side
-------------

Each line sends idle, request frames and host frames, with preamble, FCS and
the minimum gap of the gearbox rules. While a line shows a local fault it
sends remote-fault ordered sets, and while it receives a remote fault it sends
idle. In both cases it starts no frame, finishes a frame already started, and
takes every frame queued for it and discards it, counting each once
(``TX_FAULT_FLUSH``). Requests and host frames on a line alternate at frame
boundaries when both wait.

Registers
---------

.. include:: registers.rst

Latency and throughput
----------------------

These are the block's targets. The measured figures are in the README with
the tests that measured them.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Target
   * - Latency, 25G, packet in order, output idle, ``tready`` high
     - A message's last transfer at most 16 cycles after the gearbox block
       that holds its last byte. A packet's last message at most 16 cycles
       after the block that holds the last byte of the FCS. It holds for
       messages of 6 bytes or more. Shorter messages back up and are not
       held to it.
   * - Throughput, 25G, both lines carrying the same back-to-back packets
       for 8 feeds, messages of 12 to 512 bytes, ``tready`` high
     - Every message delivered once and in order. Nothing stored or
       requested beyond what the skew between the lines needs.
   * - Skew, 25G, B 10 µs behind A at full load, 1% of packets lost on A alone
     - Every lost packet filled from B with no request.

The output keeps up with a 25G line for every message of 6 bytes or more.
Shorter messages back up into the output FIFO and then the store.

Meeting points
--------------

These cases meet on one feed, packet or resource, and their outcome is fixed:

* Both lines present copies of one range in the same or nearby cycles. The
  first to be routed is cut through, the other is stored as the standby copy
  and freed when the first ends good. Which line goes first is free when the
  route requests come in the same cycle.
* A copy from the other line ends good while the cut-through copy is still
  arriving: it waits as the standby copy until the verdict.
* A host command while a packet of the feed is being cut through waits for
  the packet's verdict.
* A request answer arrives while a line's copy of the same range is being
  cut through: the answer overlaps only the range in flight and becomes the
  standby copy, or is freed.
* ``GAP_WAIT`` ends in the cycle that a filling packet's route is decided:
  the request goes out. The answer then has nothing new and is dropped.
* A gap is declared lost while a packet above the gap is being stored: the
  stored packet is judged at its end against the new ``expected``.
* A store refusal and a heartbeat for the same feed: the refusal declares the
  open gap lost and the heartbeat then opens a new one if it is still above
  ``expected``.
