Host frames (``gft_feed_host``)
-------------------------------

The host unit carries the frames that are not market data. On the receive
side it keeps the frames the parser passes to the host (ARP requests, IGMP
queries and the like), one store-and-forward FIFO per line, and sends them on
one AXI4-Stream master tagged with their line. On the transmit side it takes
the host's frames from one AXI4-Stream slave, steers each to its line's
store-and-forward FIFO by ``tuser``, and offers it to that line's transmitter
once the whole frame is in. Every FIFO holds 2 KiB (256 words of 64 bits) in a
``gft_ram_1r1w``, which maps to two 128 x 64 register-file macros.

The unit is split into the top level with the receive mux and the transmit
steering (``gft_feed_host``), the receive FIFO of one line
(``gft_feed_host_rx``) and the transmit FIFO of one line
(``gft_feed_host_tx``).

.. code-block:: text

    MAC beats A -> delay line -> RAM A -> read-ahead queue --+
    parser keep A --> decision queue --^                      +-> mux -> host_rx_t*
    MAC beats B -> delay line -> RAM B -> read-ahead queue --+

    host_tx_t* -> steering by tuser -+-> RAM A -> read-ahead queue -> transmitter A
                                     +-> RAM B -> read-ahead queue -> transmitter B

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 8 14 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``store_host_init_done``
     - in
     - 1
     - The store's initialization sweep has ended.
   * - ``macrx_host_valid``, ``macrx_host_beat``
     - in
     - 2 x ``gft_rx_beat_t``
     - Every MAC beat of each line.
   * - ``parse_host_valid``, ``parse_host_keep``
     - in
     - 2 x 1, 2 x 1
     - One keep or drop decision per frame, in frame order.
   * - ``host_rx_t*``
     - out
     - 64-bit AXI4-Stream
     - Frames to the host, ``tuser`` is the line.
   * - ``host_tx_t*``
     - in
     - 64-bit AXI4-Stream
     - Frames from the host, ``tuser`` is the line.
   * - ``host_tx_valid``, ``host_tx_word``, ``tx_host_ready``
     - out, out, in
     - 2 x ``gft_feed_frame_word_t``
     - Complete frames to each line's transmitter.
   * - ``host_regs_line_events``
     - out
     - 2 x ``gft_feed_line_events_t``
     - ``host_rx_drop`` only.
   * - ``host_regs_events``
     - out
     - ``gft_feed_events_t``
     - ``host_tx_drop`` only.

Receive FIFO
~~~~~~~~~~~~

Every beat of a line is written to the line's RAM, and the parser's decision
then keeps the frame or rolls it back. The decision for a frame can come up
to four cycles after its last beat, and by then the next frame may already
be arriving. Rolling the write pointer back at that point would also take the
first beats of the next frame with it. So we pass the beats through a
four-stage delay line before the RAM, and the last beat of a frame reaches
the RAM no earlier than its decision. A decision that comes sooner waits in
an 8-entry queue. Even with one-beat frames back to back, at most four
decisions wait at once, so the queue never fills.

When the last beat of a frame reaches the RAM, the frame is committed if the
parser kept it, it started after initialization, every beat found room, and
the 32-entry descriptor FIFO has a free entry. A commit pushes a descriptor
with the frame's end pointer and the ``tkeep`` of its last word. Anything
else moves the write pointer back to the end of the last committed frame.

A frame that the parser kept but that found no room is counted as
``host_rx_drop`` of its line, in the cycle after its last beat reached the
RAM (five cycles after the beat came from the MAC). A frame that does not fit
but was not for the host is not counted. For example, with the host stalled
and 200 words held, a kept 1000-byte frame (125 words) finds the RAM full at
its 57th word and is dropped and counted. A 400-byte feed packet in the same
situation is rolled back as it would have been anyway.

The read side issues one RAM read per cycle from committed frames into a
4-entry queue, as long as the queue has room for every read in flight. Words
leave the RAM when they are read, so a line holds up to 256 words in the RAM
plus five in the queue and the read stage while the host is stalled.

A frame is taken only if initialization has ended when its first beat reaches
the RAM. Frames that start before ``store_host_init_done`` rises are dropped
whole without a count, and their decisions are still taken from the queue.

Receive mux
~~~~~~~~~~~

The mux takes whole frames from the two lines. When both lines have a frame
waiting, the line that did not send the last frame goes next. Once a word has
been offered on ``host_rx_t*`` the mux stays on that line until the frame's
last word is taken, so a waiting word never changes under the host.

Transmit FIFO
~~~~~~~~~~~~~

The steering takes the line from ``tuser`` of a frame's first word and keeps
it to the frame's last word, so a frame never splits between lines, whatever
``tuser`` shows later in the frame. ``host_tx_tready`` is the ready of the
FIFO that the next word goes to. It is high once initialization has ended and
that FIFO has a free RAM word and a free descriptor. Note that a full FIFO
holds the host off even when its next frame is for the other line, since the
two lines share one slave port.

The FIFO counts the room left in the frame (1518 bytes to start). When a word
would pass it, the frame is rolled back, ``host_tx_drop`` pulses in the next
cycle, and the rest of the frame is taken and thrown away without
backpressure. A frame of zero bytes (one word with ``tkeep`` zero and
``tlast``) is rolled back without a count. A last word with ``tkeep`` zero
after some data ends the frame at the word before it, so the transmitter
never sees an empty word.

A committed frame is read ahead into a 4-entry queue, one RAM read per cycle,
and offered from the queue. Because the whole frame is in the RAM and the read
ahead runs one word per cycle, ``host_tx_valid`` stays high from a frame's
first word to its last word once it has been offered. The line transmitter
relies on this.

Reset
~~~~~

The whole unit is reset by ``rst_n``. A local flag keeps both slave sides
closed until the first edge after reset, whatever ``store_host_init_done``
shows, and frames that were in the FIFOs or half received are lost. Beats
that arrive in the first cycle after reset enter the delay line and are taken
if initialization has ended by the time they reach the RAM.

Verification
~~~~~~~~~~~~

The checker ``gft_feed_host_checker`` asserts the AXI4-Stream rules on both
host ports and on the words to the transmitters, that a frame to a
transmitter has no gap between its words, that ``tready`` is low before
initialization, that received frames of the two lines never interleave, and,
as an assumption on the parser, that every decision comes in its window of
zero to four cycles after its frame's last beat.

The unit tests (``dv/feed/unit/host``) model the FIFOs from this description.
For each kept frame the model works out, from the words the host has taken, a
bound above which the frame may not fit and a bound below which it must not
fit. A frame is then delivered, or dropped and counted, on the right side of
those bounds, and every delivered frame is compared byte for byte.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - ``test_rx_both_lines``
     - 60 frames per line at full rate, 60% kept, host ``tready`` 70%.
   * - ``test_rx_overflow``
     - Large frames, host ``tready`` 12%, at least five drops per line.
   * - ``test_rx_10g_short_frames``
     - Beats in 40% of cycles, runts between kept frames, then one-beat
       frames back to back so that four decisions wait at once.
   * - ``test_rx_alternate_lines``
     - Six frames per line held back, then released: the lines alternate.
   * - ``test_rx_before_init``
     - Frames before initialization are neither delivered nor counted.
   * - ``test_tx_frames``
     - 150 host frames to both lines, oversize and empty ones among them,
       backpressure on both sides.
   * - ``test_tx_full_and_edges``
     - Stalled transmitters fill both FIFOs; frames of 0, 1, 8, 9, 1517,
       1518, 1519, 1520, 1525 and 2000 bytes.
   * - ``test_tx_before_init``
     - ``tready`` stays low until initialization ends.
   * - ``test_reset_mid_frame``
     - Reset three times in the middle of frames both ways, then traffic
       driven from the first cycle after reset.

All nine tests pass on the simulator, and under Verilator with coverage and
assertions both from zero and from random initial state. They reach every
line and branch of the three RTL files.
