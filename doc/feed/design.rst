Feed handler design
===================

The feed handler takes one MoldUDP64 feed set that the exchange sends twice,
on lines A and B, and gives the strategy every message once and in order. Each
line has its own receive PCS and MAC (the engine's, unchanged) and its own
parser. One decision unit owns the state of every feed and routes each packet
while its header is still arriving: straight to the output (cut through), into
the packet store, or nowhere. Packets that arrive above a gap wait in the
store, and messages that neither line delivered are asked for again from the
exchange's retransmission server.

.. code-block:: text

    gearbox RX A -> gft_pcs_rx -> gft_mac_rx -> gft_feed_parse A --+------------ live A ---+
    gearbox RX B -> gft_pcs_rx -> gft_mac_rx -> gft_feed_parse B --+------------ live B ---+
                                                  |     |          +-> gft_feed_store -----+
                                                  |     +- routes, verdicts -> gft_feed_decide
                                                  +-> gft_feed_host -AXIS-> host          |
                                                                                          v
                                    strategy <-AXIS- gft_feed_out (mux, FIFO, splitter)
    gft_feed_request -> gft_feed_tx A/B -> gearbox TX A/B
    AXI4-Lite <-> gft_feed_regs

Everything runs on ``clk``. The block is reset as a whole by ``rst_n``.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Job
   * - ``gft_pcs_rx``, ``gft_mac_rx``
     - The engine's receive PCS and MAC, one of each per line.
   * - ``gft_feed_parse``
     - Header parse, checksums, feed match, route request, delay FIFO,
       verdict, host decision.
   * - ``gft_feed_decide``
     - Feed state, route and link rules, gaps, timers, requests, host
       commands.
   * - ``gft_feed_store``
     - Packet store of 512 cells of 128 bytes, free list, chains, quotas.
   * - ``gft_feed_out``
     - Output commands, source mux, elastic FIFO, message splitter, stream
       master.
   * - ``gft_feed_request``
     - Request frames to the retransmission server, line choice.
   * - ``gft_feed_tx``
     - Per-line frame sender, MAC framing and Clause 49 transmit PCS.
   * - ``gft_feed_host``
     - Host receive and transmit FIFOs.
   * - ``gft_feed_regs``
     - AXI4-Lite register file, counters and interrupt.

Unit interfaces
---------------

The types are in ``gft_feed_pkg``. A struct with a ``valid`` field and no
ready signal is a one-cycle pulse that the receiver must take. Where a ready
signal exists, a transfer happens in a cycle with both valid and ready high.

Receive beats
~~~~~~~~~~~~~

The MAC gives each line's frames as ``gft_rx_beat_t`` beats, the frame from
the destination MAC on, realigned to lane 0, with the FCS removed and the
error flags on the ``eof`` beat. At 10G a beat comes at most two cycles in
five. The parser and the host unit both see every beat of their line.

Route request and answer
~~~~~~~~~~~~~~~~~~~~~~~~

The parser raises ``parse_decide_route_req`` once for every feed packet, in
the cycle after the MoldUDP64 message count is in. A feed packet is an IPv4
frame (after at most one 802.1Q tag) with version 4, header length 5, no
fragment, protocol UDP, a good header checksum and a UDP length that fits
the IPv4 length and holds the 20-byte MoldUDP64 header, sent to a feed's
group and port of this line or to the unicast response address
(``local_ip``, ``local_port``) with a feed's session. The lowest matching
feed wins. ``kind`` is a heartbeat for count 0 and a session end for count
0xFFFF. ``length`` is the UDP payload length in bytes.

The decision unit answers with ``decide_parse_route`` exactly once per
request, at most ``ROUTE_WAIT_MAX`` (12) cycles after it. Until the answer the
parser holds the payload words in its delay FIFO of 16 words. Heartbeats and
session ends are always answered DROP.

Payload words
~~~~~~~~~~~~~

After a CUT or STORE answer the parser sends the packet's UDP payload, the
MoldUDP64 header first, as ``gft_feed_word_t`` words on ``parse_out`` (CUT) or
``parse_store`` (STORE), at most one per cycle and without backpressure. The
first word has ``sop``. The last word has ``eop``, ``last_lane`` and ``good``,
and is sent only once the verdict is known. Bytes after the UDP length
(Ethernet padding) are not sent. A frame that ends before its UDP length
gives an ``eop`` word with ``good`` clear at the frame end. A DROP answer sends
no words.

Verdict
~~~~~~~

``parse_decide_verdict`` pulses once per route request, in the cycle of the
packet's ``eop`` word (or, for a DROP, the cycle that word would have been
sent). ``good`` is set when the MAC found no error, the IPv4 header checksum
is good, the UDP checksum is good or zero, and the frame holds the whole UDP
length.

Host decision
~~~~~~~~~~~~~

``parse_host_valid`` pulses once per MAC frame, in frame order, within four
cycles of its ``eof`` beat. ``parse_host_keep`` is set for a frame with no MAC
error that is not a feed packet and not an IPv4 frame that failed its header
checksum while matching a feed. The host unit keeps or drops the frame's beats
by it.

Cell grant
~~~~~~~~~~

Before it answers STORE, the decision unit asks the store for
``ceil(length / 128)`` cells with ``decide_store_alloc``. The store answers
with ``store_decide_alloc`` exactly one cycle later. A grant reserves the
cells for the next STORE packet of that line, which the line's writer takes
at one word per cycle with no backpressure. A grant for a line may be given
while that line's writer still finishes its previous packet. The store
refuses when the feed's cells, reserved ones included, plus the request
exceed the feed's quota (``refuse_quota``), or when the free cells less the
request would fall below the reserve of 12 cells and the packet does not
cover ``expected``, or when fewer cells than requested are free
(``refuse_full``).

Stored packets
~~~~~~~~~~~~~~

``store_decide_stored`` pulses for each line when a STORE packet's ``eop``
word is written and its descriptor is readable, with the first and last cell
and the number of cells used. A packet that ended bad has already gone back
to the free list when this pulse comes, with ``good`` clear. Cells reserved
and not used go back at the same time.

Chain operations
~~~~~~~~~~~~~~~~

``decide_store_chain`` takes one operation a cycle and has no ready. LINK
sets the link of cell ``first_cell``, the tail of one chain, to
``last_cell``, the head of another. FREE puts the chain from ``first_cell`` to
``last_cell`` (``cells`` cells of feed ``feed``) on the free list in one step.
A LINK is seen by every chain read that starts two or more cycles later.

Output commands
~~~~~~~~~~~~~~~

``decide_out_cmd`` is a valid and ready interface (``out_decide_cmd_ready``),
and the output unit carries commands out strictly in the order given.

* CUT: the next packet on ``parse_out`` of ``line`` is delivered from sequence
  number ``seq`` on, and ``words`` FIFO words are reserved for it. The
  decision unit gives CUT only in a cycle in which
  ``out_decide_status.cut_ready`` is high and ``fifo_free`` is at least
  ``words``. The status in cycle t+1 already counts every command taken in
  cycle t, so commands may be given back to back.
* CHAIN: when its turn comes, the output unit reads the chain from ``head`` to
  ``tail`` from the store and delivers its messages from ``seq`` on, skipping
  every message below the highest one delivered so far. The store frees the
  chain after its last word is read.
* GAP and END: one marker each.

``cut_ready`` is high when no command is queued, no chain is being read and no
live packet is expected or under way, so a live packet never waits.

Flushes
~~~~~~~

``decide_out_flush`` pulses when a ``DISABLE``, ``SET_EXPECTED`` or ``LEARN``
is applied, with the feed and the number of its CHAIN and GAP commands still
in the decision unit's output queue (``queued``). Those commands and the
feed's CHAIN and GAP commands in the output unit's own queue are stale. A stale
GAP is dropped, and a stale CHAIN is read as a chain that stops before its
first packet. A CHAIN of the feed being read stops at its next packet
boundary. No command but a CUT runs in the cycle of a flush, so every CHAIN
and GAP is either counted as queued or has run.

The output unit answers with a pulse on ``out_decide_flush_done`` for the
feed. It answers one cycle after the flush when no CHAIN of the feed is being
read and none of its stale commands is new since the feed's previous flush.
Otherwise the answer comes when the chain has stopped, or when the first new
stale command runs, and ``out_decide_resume`` then carries the first message
of the feed that the output did not deliver: the reach of the stopped chain
(the highest end of the packets it delivered, at least its ``seq``) or the
``seq`` of that command.

Chain reads
~~~~~~~~~~~

``out_store_read`` is a valid and ready request. The store then sends the
chain's packets on ``store_out_word`` (valid and ready), each from ``sop`` to
``eop`` by its descriptor length, with ``good`` set. After the last word of the
packet whose last cell is ``tail`` it frees the chain.

The output unit stops a chain early with a one-cycle pulse on
``out_store_drop`` after the last word it takes. The store then withdraws the
word it offers, drops what it has read ahead and frees the whole chain, from
``head`` to ``tail``, within a few cycles. It takes no new read until then.

Requests
~~~~~~~~

``decide_request`` is valid and ready. The request unit builds the request
frame and queues it for a line: the line of ``request_line`` for an even
``attempt`` and the other line for an odd one, except that a line with a
local or remote fault is never chosen while the other has none. The lanes
outside ``keep`` in the last word of a request frame are zero.

Host commands
~~~~~~~~~~~~~

``regs_decide_cmd`` is valid and ready. The decision unit takes a command
within four cycles, shows it as ``command_pending`` in the feed's state, and
applies it when nothing of the feed is in flight. A ``DISABLE``,
``SET_EXPECTED`` or ``LEARN`` then flushes the output unit and stays pending
until the output unit answers.

.. include:: design/parse.rst

.. include:: design/decide.rst

.. include:: design/store.rst

.. include:: design/out.rst

.. include:: design/request.rst

.. include:: design/tx.rst

.. include:: design/host.rst

.. include:: design/regs.rst
