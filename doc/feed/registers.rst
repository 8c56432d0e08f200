The register port is AXI4-Lite with 16-bit byte addresses and 32-bit data.
One read and one write may be outstanding at a time. Every write is a full
word, so ``wstrb`` is ignored, and the two low address bits are ignored too.
Addresses not in the map read as zero and ignore writes. Every response is
OKAY. The port takes no transfer while ``rst_n`` is low. ``awready``,
``wready`` and ``arready`` rise at the third rising edge of ``clk`` at which
``rst_n`` is high, without waiting for ``INIT_DONE``, so software can set up the feed
table while the store initializes.

A write takes effect in the cycle after both its address and its data have
been taken. A read returns the register values of the cycle after its
address is taken, so it sees every write that took effect up to the cycle of
its address. Its data is valid 3 cycles after the address is taken. The
order of a read and a write that are outstanding together is free.

Access types:

* RW: read-write. Bits outside the fields read as zero.
* RO: read-only. Writes are ignored.
* W1C: a write of one clears the bit, a write of zero leaves it.
* C: command. A write triggers it, reads return zero.

Block and request settings
~~~~~~~~~~~~~~~~~~~~~~~~~~

MAC and IPv4 addresses are held with their first byte on the wire in the
most significant bits used.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x47464401
     - Block identifier.
   * - 0x0004
     - ``STATUS``
     - RO
     - see fields
     - 0 ``INIT_DONE`` (the store's initialization sweep has ended),
       1 ``SPEED_25G`` (the speed strap sampled after reset), and per line
       l (0 for A, 1 for B) at bit 8 + 8l: 0 ``BLOCK_LOCK``, 1 ``HI_BER``,
       2 ``LOCAL_FAULT``, 3 ``REMOTE_FAULT``, 4 ``RX_LOCAL_FAULT``. The
       line bits show the receive PCS of that line in the cycle of the read.
   * - 0x0008
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 7:0 interrupt causes (`Interrupt`_).
   * - 0x000C
     - ``IRQ_MASK``
     - RW
     - 0
     - 7:0, a one enables the cause of the same bit.
   * - 0x0010
     - ``TICK_PERIOD``
     - RW
     - 3125
     - 15:0 period of the 1 µs tick in eighths of a clock cycle. A value
       under 8 counts as 8 (one tick a cycle). Tests may shorten it to speed
       up the gap timers.
   * - 0x0014
     - ``US_COUNT``
     - RO
     - 0
     - Free-running count of 1 µs ticks, wrapping.
   * - 0x0018
     - ``STORE_FREE``
     - RO
     - 0
     - 9:0 free store cells, 0 until ``INIT_DONE``.
   * - 0x001C
     - ``SESSION_MISMATCH``
     - W1C
     - 0
     - Bit f is set when feed f drops a packet whose session is not the
       feed's.
   * - 0x0020
     - ``LOCAL_MAC_LO``
     - RW
     - 0
     - Our MAC address, bytes 2 to 5, byte 5 in bits 7:0.
   * - 0x0024
     - ``LOCAL_MAC_HI``
     - RW
     - 0
     - 15:0 our MAC address, bytes 0 and 1, byte 0 in bits 15:8.
   * - 0x0028
     - ``LOCAL_IP``
     - RW
     - 0
     - Our unicast IPv4 address.
   * - 0x002C
     - ``LOCAL_PORT``
     - RW
     - 0
     - 15:0 our UDP port, the source of requests and the destination of
       the server's answers.
   * - 0x0030
     - ``SERVER_MAC_LO``
     - RW
     - 0
     - Retransmission server's MAC address, bytes 2 to 5.
   * - 0x0034
     - ``SERVER_MAC_HI``
     - RW
     - 0
     - 15:0 server MAC address, bytes 0 and 1.
   * - 0x0038
     - ``SERVER_IP``
     - RW
     - 0
     - Server IPv4 address.
   * - 0x003C
     - ``SERVER_PORT``
     - RW
     - 0
     - 15:0 server UDP port.
   * - 0x0040
     - ``VLAN``
     - RW
     - 0
     - 11:0 VLAN ID of request frames, 16 ``ENABLE`` (send requests with an
       802.1Q tag, priority 0).
   * - 0x0044
     - ``REQUEST``
     - RW
     - 0x300
     - 0 ``LINE_B`` (the first request of a gap goes on line B, else on
       line A), 11:8 ``TRIES`` (requests per gap before it is declared
       lost). With ``TRIES`` 0 no request is sent and the gap is declared
       lost when ``GAP_WAIT`` ends.
   * - 0x0048
     - ``REQUEST_MAX``
     - RW
     - 1000
     - 15:0 most messages asked for in one request.
   * - 0x004C
     - ``GAP_WAIT``
     - RW
     - 20
     - 15:0 wait for the other line before the first request, in µs.
   * - 0x0050
     - ``REQUEST_WAIT``
     - RW
     - 100
     - 15:0 wait for an answer before the next request, in µs.
   * - 0x0060
     - ``CMD``
     - C
     - 0
     - 2:0 command (1 ``ENABLE``, 2 ``DISABLE``, 3 ``SET_EXPECTED``,
       4 ``LEARN``), 10:8 feed (`Feed commands`_).
   * - 0x0064
     - ``CMD_VALUE_LO``
     - RW
     - 0
     - Bits 31:0 of the value of ``SET_EXPECTED``.
   * - 0x0068
     - ``CMD_VALUE_HI``
     - RW
     - 0
     - Bits 63:32 of the value.
   * - 0x006C
     - ``CMD_STATUS``
     - RO
     - 0
     - 0 ``BUSY``.

Feed table
~~~~~~~~~~

Each feed f from 0 to 7 has a block of 16 words at 0x0100 + 0x40 f. Offsets
+0x38 and +0x3C of a block are not mapped.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - +0x00
     - ``FEED_GROUP_A``
     - RW
     - 0
     - Multicast group of the feed on line A.
   * - +0x04
     - ``FEED_PORT_A``
     - RW
     - 0
     - 15:0 UDP port of the feed on line A.
   * - +0x08
     - ``FEED_GROUP_B``
     - RW
     - 0
     - Multicast group on line B.
   * - +0x0C
     - ``FEED_PORT_B``
     - RW
     - 0
     - 15:0 UDP port on line B.
   * - +0x10
     - ``FEED_SESSION_0``
     - RW
     - 0
     - MoldUDP64 session, bytes 0 to 3, byte 0 in bits 31:24.
   * - +0x14
     - ``FEED_SESSION_1``
     - RW
     - 0
     - Session bytes 4 to 7, byte 4 in bits 31:24.
   * - +0x18
     - ``FEED_SESSION_2``
     - RW
     - 0
     - 15:0 session bytes 8 and 9, byte 8 in bits 15:8.
   * - +0x1C
     - ``FEED_QUOTA``
     - RW
     - 128
     - 8:0 most store cells the feed may hold.
   * - +0x20
     - ``FEED_STATE``
     - RO
     - \-
     - The feed's state, see below.
   * - +0x24
     - ``FEED_EXPECTED_LO``
     - RO
     - \-
     - Bits 31:0 of ``expected``. The read also latches bits 63:32.
   * - +0x28
     - ``FEED_EXPECTED_HI``
     - RO
     - 0
     - Bits 63:32 of ``expected`` as latched by the last read of the
       feed's ``FEED_EXPECTED_LO``.
   * - +0x2C
     - ``FEED_GAP_END_LO``
     - RO
     - \-
     - Bits 31:0 of ``gap_end``. The read also latches bits 63:32.
   * - +0x30
     - ``FEED_GAP_END_HI``
     - RO
     - 0
     - Bits 63:32 of ``gap_end`` as latched by the last read of the feed's
       ``FEED_GAP_END_LO``.
   * - +0x34
     - ``FEED_CELLS``
     - RO
     - \-
     - 9:0 store cells the feed holds, reserved ones included.

A dash in the reset column marks a value that comes from the decision unit
or the store, so ``FEED_EXPECTED_LO`` reads 1 after reset. A 64-bit value is read as ``_LO`` first and then
``_HI``. Each feed has its own two latches, so reads of other registers or
feeds may come between the two halves. For example, with ``expected`` at
0x0000_0001_FFFF_FFFF, a read of ``FEED_EXPECTED_LO`` returns 0xFFFF_FFFF.
If the feed then delivers one message, a read of ``FEED_EXPECTED_HI`` still
returns 1, the half that belongs with the value already read.

.. list-table:: ``FEED_STATE`` fields
   :header-rows: 1
   :widths: 10 22 68

   * - Bits
     - Field
     - Set while
   * - 0
     - ``ENABLED``
     - the feed takes packets.
   * - 1
     - ``ENDED``
     - the feed has seen its session end.
   * - 2
     - ``LEARNING``
     - a ``LEARN`` command has been applied and learning has not ended
       (see ``LEARN`` under Host commands).
   * - 3
     - ``COMMAND_PENDING``
     - a command has been taken and not yet applied.
   * - 4
     - ``IN_FLIGHT``
     - a packet of the feed is being cut through.
   * - 5
     - ``FRONT``
     - the feed has a front chain.
   * - 6
     - ``HELD``
     - the feed has a held chain.
   * - 7
     - ``STANDBY``
     - the feed has a standby copy.
   * - 9:8
     - ``GAP``
     - 0 no gap, 1 waiting for the other line, 2 a request is out.
   * - 15:12
     - ``TRIES``
     - requests sent for the open gap.

Counters
~~~~~~~~

Every counter is 32 bits wide, read-only, starts at zero after reset and
wraps. Line counter i of line l (0 for A, 1 for B) is at
0x0400 + 0x80 l + 4 i, and block counter i is at 0x0600 + 4 i. Indexes past
the last counter read as zero. A read sees an event when its address is taken
in a later cycle than the event.

.. list-table:: Line counters
   :header-rows: 1
   :widths: 6 34 60

   * - i
     - Name
     - Counted when
   * - 0
     - ``TX_FAULT_FLUSH``
     - a frame queued for the line was discarded during a fault.
   * - 1
     - ``TX_HOST_FRAME``
     - a host frame was sent on the line.
   * - 2
     - ``TX_REQUEST_FRAME``
     - a request frame was sent on the line.
   * - 3
     - ``HOST_RX_DROP``
     - a received frame for the host did not fit in its FIFO.
   * - 4
     - ``PARSE_TO_HOST``
     - a received frame was passed to the host.
   * - 5
     - ``PARSE_LENGTH_ERROR``
     - a frame matching a feed had an inconsistent UDP length.
   * - 6
     - ``PARSE_UDP_CHECKSUM_ERROR``
     - a feed packet had a bad UDP checksum.
   * - 7
     - ``PARSE_IP_CHECKSUM_ERROR``
     - a frame matching a feed had a bad IPv4 header checksum.
   * - 8
     - ``PARSE_FEED_PACKET``
     - a feed packet was recognized.
   * - 9
     - ``MAC_RX_CODE_ERROR``
     - a received frame had a code error.
   * - 10
     - ``MAC_RX_OVERSIZE``
     - a received frame was oversize.
   * - 11
     - ``MAC_RX_RUNT``
     - a received frame was under 64 bytes.
   * - 12
     - ``MAC_RX_CRC_ERROR``
     - a received frame had a bad FCS.
   * - 13
     - ``MAC_RX_GOOD``
     - a good frame was received.
   * - 14
     - ``PCS_RX_LOCAL_FAULT``
     - a received local fault was declared.
   * - 15
     - ``PCS_ERRORED_BLOCK``
     - a received block was malformed while block lock was held.
   * - 16
     - ``PCS_HI_BER``
     - high BER was declared.
   * - 17
     - ``PCS_LOCK_LOST``
     - block lock was lost.

.. list-table:: Block counters
   :header-rows: 1
   :widths: 6 34 60

   * - i
     - Name
     - Counted when
   * - 0
     - ``HOST_TX_DROP``
     - a host frame over 1518 bytes was dropped.
   * - 1
     - ``OUT_GAP_MARKER``
     - a gap marker was sent to the strategy.
   * - 2
     - ``OUT_MALFORMED``
     - a good packet's message blocks did not match its length and count.
   * - 3
     - ``OUT_CANCEL``
     - a packet was cancelled on the message stream.
   * - 4
     - ``OUT_MESSAGE``
     - a message was sent to the strategy.
   * - 5
     - ``DECIDE_REQUEST``
     - a retransmission request was sent.
   * - 6
     - ``DECIDE_GAP_LOST``
     - a gap was declared lost.
   * - 7
     - ``DECIDE_GAP_FILLED``
     - a gap closed without loss.
   * - 8
     - ``DECIDE_GAP_OPEN``
     - a gap opened.
   * - 9
     - ``DECIDE_CHAIN_JOIN``
     - a front chain reached its held chain and the two joined.
   * - 10
     - ``DECIDE_NOT_ADJACENT``
     - a good stored packet was freed because it fitted no chain.
   * - 11
     - ``DECIDE_STANDBY_USED``
     - a standby copy took the place of a bad cut-through packet.
   * - 12
     - ``DECIDE_BAD_PACKET``
     - a cut-through packet ended bad.
   * - 13
     - ``DECIDE_HEARTBEAT``
     - a heartbeat was received.
   * - 14
     - ``DECIDE_SESSION_END``
     - a session-end packet ended its feed.
   * - 15
     - ``DECIDE_SESSION_MISMATCH``
     - a packet was dropped because its session was not its feed's.
   * - 16
     - ``DECIDE_DISABLED``
     - a packet of a disabled or ended feed was dropped.
   * - 17
     - ``DECIDE_NO_CELLS``
     - a packet was dropped because the store refused its cells.
   * - 18
     - ``DECIDE_DUPLICATE``
     - a packet with nothing new was dropped at its header, or a stored
       packet with nothing new was freed at its end (a standby copy freed
       when its cut-through copy ends good counts here too).
   * - 19
     - ``DECIDE_STORE``
     - a packet was routed to the store.
   * - 20
     - ``DECIDE_CUT``
     - a packet was routed to cut through.

Interrupt
~~~~~~~~~

A cause sets its bit in ``IRQ_STATUS``, where it stays until software writes
a one to it. A cause that fires in the cycle its bit is cleared leaves the bit
set, so no cause is lost to a clear. ``feed_host_irq`` is registered and is
high in the cycle after a cycle in which any bit is set in both
``IRQ_STATUS`` and ``IRQ_MASK``.

.. list-table::
   :header-rows: 1
   :widths: 6 22 72

   * - Bit
     - Name
     - Set by
   * - 0
     - ``GAP_LOST``
     - a gap declared lost (``DECIDE_GAP_LOST``).
   * - 1
     - ``SESSION_MISMATCH``
     - a bit of ``SESSION_MISMATCH`` becoming set, so a write of 1 clears it
       while that bit stays set.
   * - 2
     - ``SESSION_END``
     - a session end (``DECIDE_SESSION_END``).
   * - 3
     - ``LINK_A``
     - any change of line A's bits in ``STATUS``.
   * - 4
     - ``LINK_B``
     - any change of line B's bits in ``STATUS``.
   * - 5
     - ``HOST_RX_DROP``
     - ``HOST_RX_DROP`` of either line.
   * - 6
     - ``STORE_FULL``
     - a store refusal (``DECIDE_NO_CELLS``).
   * - 7
     - ``MALFORMED``
     - a malformed packet (``OUT_MALFORMED``).

A read sees the bit of an event, like its count, when its address is taken
in a later cycle than the event, and the bit of a link change when its
address is taken in the cycle of the change or later. The line state in the
first cycle after reset is the starting point and is not a change. An event
in the cycle before a W1C write of its bit takes effect, or later, leaves the
bit set, and so does a link change in the cycle the write takes effect.

Feed commands
~~~~~~~~~~~~~

A write to ``CMD`` with a code from 1 to 4 copies the code, the feed number and
the 64-bit ``CMD_VALUE`` into a command for the decision unit and sets
``BUSY``. ``BUSY`` clears in the cycle after the decision unit takes the
command. Since the value is copied at the write, ``CMD_VALUE`` may be written
for the next command while ``BUSY`` is set.

A write to ``CMD`` while ``BUSY`` is set is ignored, and its command is lost.
Software must therefore read ``CMD_STATUS`` and wait for ``BUSY`` to clear
before it writes ``CMD``. Codes 0, 5, 6 and 7 are ignored and leave ``BUSY``
clear.
