Message output (``gft_feed_out``)
---------------------------------

The output unit turns packets into the strategy's message stream. The decision
unit tells it, one command at a time, where the next packet comes from (a live
line or a chain in the store) and from which sequence number on to deliver.
The unit copies the packet's UDP payload into a 2 KiB elastic FIFO, walks its
MoldUDP64 message blocks and sends every message at or above the threshold as
its own group of 128-bit transfers, first byte in lane 0. Gap and session-end
markers come out between packets, in command order.

.. code-block:: text

    decide_out_cmd -> command queue -> source mux -> elastic FIFO -> intake -> ring
                                         ^    ^                                |
                              parse_out A/B   store_out_word        block walker -> descriptors
                                                                                    |
                                                    strategy <- stream master <------+

The unit is split into five files: the command queue and source mux
(``gft_feed_out_source``), the FIFO (``gft_feed_out_fifo``), the front half
of the splitter with the intake, ring and block walker
(``gft_feed_out_split``), and the back half with the stream master
(``gft_feed_out_stream``). Their shared types are in ``gft_feed_out_pkg``.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Direction
     - Use
   * - ``decide_out_cmd``, ``out_decide_cmd_ready``
     - in, out
     - Output commands, valid and ready, carried out in the order taken.
   * - ``out_decide_status``
     - out
     - ``cut_ready`` and ``fifo_free``, registered.
   * - ``decide_out_flush``
     - in
     - Flush of a feed by a host command, with the count of its CHAIN and GAP
       commands still queued in the decision unit.
   * - ``out_decide_flush_done``, ``out_decide_resume``
     - out
     - Flush answer per feed, and where the feed's stream stopped, registered.
   * - ``parse_out_valid``, ``parse_out_word``
     - in
     - Live payload words of lines A and B, no backpressure.
   * - ``out_store_read``, ``store_out_read_ready``
     - out, in
     - Chain read request, valid and ready.
   * - ``store_out_valid``, ``store_out_word``, ``out_store_ready``
     - in, in, out
     - Stored payload words, valid and ready.
   * - ``out_store_drop``
     - out
     - The chain being read stops here, registered pulse.
   * - ``out_stg_*``
     - out
     - The message stream, AXI4-Stream master with ``gft_feed_user_t`` in
       ``tuser``.
   * - ``out_regs_events``
     - out
     - ``out_message``, ``out_cancel``, ``out_malformed`` and
       ``out_gap_marker``, one-cycle pulses. The other fields are zero.

Commands and sources
~~~~~~~~~~~~~~~~~~~~

Commands wait in a queue of four. A command that finds the queue empty and
the source idle runs in the cycle it is taken, so the first word of a live
packet may come in the very next cycle. Every command leaves one job for the
splitter in a job queue of four, which keeps GAP and END behind the packets
given before them.

A CUT sets the source to its line and reserves ``words`` FIFO words. Live words
go straight into the FIFO, each one releasing a reserved word, and the
packet's ``eop`` word ends the CUT and drops whatever reservation is left (a
truncated frame sends fewer words than were reserved). A CHAIN holds
``out_store_read`` until the store takes it and then takes stored words
whenever the FIFO has room. The store does not mark the end of a chain, so we
count cells. A packet of n words fills ceil(n / 16) cells, and the chain ends
at the ``eop`` word that uses up the command's ``cells``. GAP and END only
leave their job.

``out_decide_status`` is registered from the next-cycle values, so in cycle
t + 1 it already counts every command taken and every word moved in cycle t.

Flushes
~~~~~~~

A flush makes the feed's CHAIN and GAP commands stale: those in our command
queue, which we count per feed as they are taken and run, and the ``queued``
ones still in the decision unit, which come next. A stale GAP leaves no job. A
stale CHAIN is asked for as usual and stopped before its first word. The
chain being read, if it is the feed's and not stale itself, stops at its next
packet boundary: after the ``eop`` of the packet it is in, or at once when it
is between packets. Its last word then carries the end-of-job flag, or, when
that word has already gone into the FIFO, a close entry with no data ends the
job. A pulse on ``out_store_drop`` after the last word taken tells the store
to free the rest. CHAIN and GAP commands (never a CUT) wait out the cycle of
a flush, so each one is counted either as queued or as run.

While a chain is read we keep its reach, the highest end ``S + C`` of the
packets taken so far and at least the command's ``seq``. The end is formed
from header words 1 and 2 as the splitter does, and compared a cycle later.
The flush answer for the feed comes one cycle after the flush when there is
nothing to wait for, the cycle after the stopped chain is over with its reach,
or when the first stale command that is new since the feed's previous flush
runs, with that command's ``seq``. For example, a chain from ``seq`` 1000 of
packets [1000, 1007), [1006, 1013) and [1012, 1019), flushed while its second
packet is read, delivers up to 1012 and answers 1013.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``cut_ready``
     - The command queue is empty, the source is idle (no live packet expected
       or under way, no chain read) and the job queue has room. A CUT given now
       runs at once, so a live packet never waits.
   * - ``fifo_free``
     - 256 less the FIFO level less the words still reserved for the live
       packet.

A live word on a line with no CUT of that line running is a contract
violation. The checker flags it and the unit drops the word.

Elastic FIFO
~~~~~~~~~~~~

The FIFO holds 256 words. The 64 data bits sit in a ``gft_fifo`` built on
the 1R1W RAM wrapper (two 128 x 64 macros), and the eight sideband bits
(``sop``, ``eop``, ``last_lane``, ``good``, the end-of-job flag and the close
flag) in a second ``gft_fifo`` of flops, pushed and popped together with the
first. A word
pushed into an empty FIFO can be popped in the next cycle.

Splitter
~~~~~~~~

The intake pops one FIFO word per cycle into a ring of eight words. On the
way it reads the MoldUDP64 header, so that the packet's sequence number S,
its count C and its skip count are ready when word 2 lands in the ring. For
a threshold T the skip count is clamp(T - S, 0, C), the number of leading
messages below T. We compare the upper 48 bits of T and S when word 1 passes,
and in the word 2 cycle only a 16-bit subtract and a 16-bit compare are left.
For a CHAIN the threshold of the next packet is max(T, S + C), which is the
same as rising past every message delivered. The intake lets the first word of
a packet into the ring only after the walker has closed the packet before it,
so the ring never holds words of a later packet while an earlier one is still
being walked. A close entry is popped without entering the ring and ends its
job.

The block walker follows the length fields through the ring, one block per
cycle. It reads the two length bytes at its position (from one or two ring
words), and in the same cycle it moves on by 2 + L and counts the message off.
The first block of a packet is walked in the cycle the header arrives. Each
message to deliver becomes a descriptor (first byte, length, sequence
number, first word in the ring, packet start, last message of the packet).
Skipped messages leave no descriptor. Once the count is used up, or the
packet's data ends before the next length field, the walker waits for the
packet's end and sends a close descriptor with the verdict, the packet's
byte count and whether it was well formed.

The stream master takes one descriptor at a time. A message of length L goes
out as ceil(L / 16) transfers (one transfer with ``tkeep`` zero for L = 0).
Each transfer reads three ring words and rotates them by the first byte's lane,
so every transfer is one 16-lane byte mux. A transfer waits until the ring
holds its last byte. While it sends the last transfer of one message it loads
the next descriptor, so back-to-back messages leave on consecutive cycles.

The ring words are released behind the stream master, or behind the walker
when the stream master has nothing to do, which lets skipped messages and
trailing bytes flow through without filling the ring.

Message stream
~~~~~~~~~~~~~~

Every transfer carries ``feed``, ``seq`` (the message's own sequence number)
and ``kind`` in ``tuser``. ``tkeep`` is contiguous from lane 0 and all ones
except on a message's last transfer, which has ``tlast``. Bytes outside
``tkeep`` are zero.

``packet_start`` is set on the first transfer of the first message delivered
from a packet and ``packet_end`` on the last transfer of the packet's last
message. That last transfer is loaded into the output register but not shown
(``tvalid`` low) until the walker's close arrives, because only the close
knows the verdict and whether bytes follow the last message. For a live packet
this is the wait for the ``eop`` word.

For example, a good packet with S = 100 and messages of 3, 20 and 0 bytes,
delivered from T = 101, gives three transfers: message 101 with 16 bytes, then
4 bytes with ``tlast``, then message 102 with ``tkeep`` zero, ``tlast`` and
``packet_end``. The first of them has ``packet_start``.

Cancels and malformed packets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A packet is cancelled when its verdict is bad or it is malformed. The
strategy sees ``packet_end`` and ``packet_bad`` on one transfer, and then
drops every message of that packet. The transfer is chosen as follows:

* When the packet's last message was delivered whole, its last transfer
  carries ``packet_bad`` with its data.
* When the data ends inside a message being delivered, the first transfer that
  would need a missing byte is replaced by one with ``tkeep`` zero, ``tlast``,
  ``packet_end`` and ``packet_bad`` and the message's own sequence number.
* Otherwise one transfer is added with ``tkeep`` zero, ``tlast``,
  ``packet_end``, ``packet_bad`` and ``packet_start`` if nothing of the packet
  was delivered. Its sequence number is S plus the number of length fields
  that were in the packet.

A packet is malformed when its verdict is good but its blocks do not match its
length and count: a length field or block that runs past the payload end, or
bytes left after C messages. After the cancel comes one GAP marker for
[max(T, S), S + C), left out when that range is empty, and ``out_malformed``
pulses. A stored packet's length comes from the store, so the next packet of
the chain starts where it should, with the threshold at max(T, S + C).

Markers
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 22 16 48

   * - Marker
     - ``tuser``
     - ``tkeep``
     - ``tdata``
   * - GAP
     - ``kind`` GAP, ``seq`` first lost
     - ``16'h00ff``
     - ``tdata[63:0]`` is the count.
   * - END
     - ``kind`` END, ``seq`` from the command
     - zero
     - zero

Both have ``tlast`` and no packet flags. ``out_gap_marker`` pulses for every
GAP transfer taken, from a command or from a malformed packet.
``out_message`` pulses for every message's last transfer taken, cancelled
messages included, and ``out_cancel`` once per cancelled packet.

Timing
~~~~~~

A live word reaches the stream in at most five cycles when the FIFO is empty
and ``tready`` is high: the FIFO, the ring, the walker's descriptor, the
stream master's message register and the output register each take one. Only a
short message whose length field sits in the same word as its last byte takes
all five. When the walker has read the length field earlier, the transfer
leaves three cycles after the word that holds its last byte.

The splitter moves one message boundary and 16 bytes per cycle, which keeps
up with one 64-bit word per cycle for every message of 6 bytes or more.
Shorter messages back up into the FIFO. Between packets the intake loses one
or two cycles while the walker closes the packet, which the Ethernet, IP and
UDP headers and the inter-frame gap of a live line cover.

The walker's position loop (ring word select, length byte select and a
16-bit add with saturation) closes on itself in one cycle. In synthesis the
longest register path runs from the FIFO head through the word 2 header
arithmetic to the chain threshold.

Verification
~~~~~~~~~~~~

The unit test (``dv/feed/unit/out``) drives commands, both live lines and the
store from Python and compares every transfer and every event count with a
reference model written from the rules above. ``gft_feed_out_checker`` holds
the assertions: CUT only when ``cut_ready`` and the FIFO has room, live words
only for a running CUT, no FIFO overflow, the read request held until taken,
the AXI4-Stream stall rule, ``tkeep`` shape, packet flags, marker shape, and
sequence numbers that follow on within a packet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - ``test_every_message_length``
     - Every length 0 to 40 and long ones to 1400, live and stored, with
       ``tready`` high and then random.
   * - ``test_full_rate``
     - 12, 17 and 25-byte messages in full packets, one word per cycle with
       8 idle cycles between packets, ``tready`` high.
   * - ``test_live_latency``
     - Isolated live packets, ``tready`` high, every message checked against
       the five-cycle bound.
   * - ``test_backpressure``
     - Random mixes at three ``tready`` rates with 10G-like gaps on the lines
       and store stalls.
   * - ``test_live_verdicts``
     - Live packets ending good and bad, thresholds inside and past them.
   * - ``test_truncated``
     - One live packet cut at every byte after the header.
   * - ``test_chain_overlap``
     - Chains with overlapping packets, stale copies and other boundaries.
   * - ``test_malformed``
     - Every kind of malformed packet, live and stored, followed by a good one.
   * - ``test_markers_in_order``
     - GAP and END behind live packets and chains, including 64-bit extremes.
   * - ``test_reset_mid_traffic``
     - Reset at random points of a random run, then a command in the first
       cycle after it.
   * - ``test_random``
     - 300 random commands of every kind with stalls everywhere.
   * - ``test_short_messages_back_up``
     - Messages of 0 to 5 bytes at full rate, then a long chain behind a
       stalled stream that fills the FIFO and holds the store.
   * - ``test_flush_stops_chain``
     - A feed flushed while its six-packet chain is read, with ``tready`` at
       one in four: before the first word, at the end of the second packet
       and inside the third, with CHAIN and GAP commands of the feed queued
       in the unit and counted as queued in the decision unit. Then a flush
       while another feed's chain is read, answered when the first new stale
       command runs, one with only older stale commands and one with none.
       The stream, the drops and the answers with their reach are checked.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Run
     - Result
   * - Unit tests on the simulator
     - 13 of 13 pass.
   * - Unit tests under Verilator, from zero and from random state (seed 1)
     - 24 of 24 pass, assertions on. Not run again since the flush was
       added, so ``test_flush_stops_chain`` and the flush logic are not in
       this row or the coverage row below.
   * - Line and branch coverage of the unit's RTL (both Verilator runs)
     - 97.0 % of lines (65 of 67) and 98.1 % of branches (106 of 108). The
       misses are the state machines' ``default`` arms and two saturation
       guards for packets over 2 KiB, which no legal input reaches.
   * - Live latency, isolated packets, ``tready`` high
     - 3 to 5 cycles over 357 messages.
   * - Full rate, 12, 17 and 25-byte messages
     - Every message 3 or 4 cycles after its last word, FIFO level at most
       1 word. The last transfer leaves 4 cycles after the line's last word.
   * - Full rate, 0 to 5-byte messages
     - FIFO level up to 151 words, every message delivered.
   * - Synthesis of the unit alone, ASAP7 slow corner, before layout
     - Register-to-register slack 1.48 ns at 2.56 ns, 5,890 registers. Not
       run again since the flush was added, which adds about 300 registers
       (the reach, the header end and the per-feed counts).
