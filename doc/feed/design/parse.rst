Line parser
-----------

``gft_feed_parse`` sits behind the receive MAC of one line (parameter
``LINE``, 0 for line A). It follows every frame beat by beat, decides whether
the frame is feed traffic, asks the decision unit for a route while the
payload is still arriving, and sends the UDP payload on to the output or the
store once the route is known. It also tells the host unit which frames to
keep.

We count beats from the start of the frame (beat 0 holds frame bytes 0 to 7).
Because the MAC realigns every frame to lane 0, each header field sits at a
fixed beat and lane, shifted by four bytes when the frame carries an 802.1Q
tag. Beats 1 to 5 are kept in a header buffer, and the checks and address
compares are registered from it every cycle. The MoldUDP64 session is compared
on beat 6, and the count is in beat 7 (beat 8 with a tag). In the cycle after
that beat the route request goes out.

.. list-table:: Where the fields are
   :header-rows: 1
   :widths: 40 30 30

   * - Field
     - Untagged (bytes)
     - Tagged (bytes)
   * - IPv4 header
     - 14 to 33
     - 18 to 37
   * - UDP header
     - 34 to 41
     - 38 to 45
   * - MoldUDP64 session
     - 42 to 51
     - 46 to 55
   * - Sequence number
     - 52 to 59
     - 56 to 63
   * - Message count
     - 60 to 61 (beat 7)
     - 64 to 65 (beat 8)
   * - First message block
     - 62
     - 66

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Direction
     - Use
   * - ``regs_parse_cfg``
     - in
     - ``local_ip`` and ``local_port`` (the unicast response address)
   * - ``regs_parse_feed_cfg``
     - in
     - Per feed ``group[LINE]``, ``port[LINE]`` and ``session``
   * - ``macrx_parse_valid``, ``macrx_parse_beat``
     - in
     - MAC beats of this line
   * - ``parse_decide_route_req``
     - out
     - Route request, one cycle pulse
   * - ``decide_parse_route``
     - in
     - Route answer, one cycle pulse
   * - ``parse_decide_verdict``
     - out
     - Verdict, one cycle pulse with the packet's last word
   * - ``parse_out_valid``, ``parse_out_word``
     - out
     - Payload words of a CUT packet
   * - ``parse_store_valid``, ``parse_store_word``
     - out
     - Payload words of a STORE packet
   * - ``parse_host_valid``, ``parse_host_keep``
     - out
     - Host decision, one per frame end
   * - ``parse_regs_events``
     - out
     - The ``parse_*`` event bits, all others are zero

Feed match
~~~~~~~~~~

A frame is a candidate when it is IPv4 (ethertype 0x0800 after at most one
0x8100 tag) with version 4, header length 5, MF clear, fragment offset 0 and
protocol 17. DF and the reserved flag are not looked at, and neither are the
destination MAC nor the VLAN ID. A candidate matches feed ``f`` when its
destination address and UDP port equal ``group[LINE]`` and ``port[LINE]`` of
``f``. If no feed matches that way, a candidate sent to ``local_ip`` and
``local_port`` matches the lowest feed whose session equals the packet's
session, and the request is flagged ``answer``. A group match is always
preferred over a unicast match, and among several group matches the lowest
feed wins. For a group match ``session_ok`` tells whether the session equals
that feed's own. For an answer it is always set.

The session is compared in wire order. The first session byte on the wire is
bit 79:72 of the ``session`` field, so a session of ``ABCDEFGHIJ`` is
0x4142_4344_4546_4748_494A.

A matching frame gets a route request only when three more things hold: the
IPv4 header checksum is good, the UDP length lies between 28 and 1480 and is
at most the IPv4 total length less 20, and the frame reaches the last byte of
the count. The upper limit of 1480 keeps ``length`` within 11 bits and the
payload within 12 store cells, which is all a 1500-byte IPv4 packet can carry.
A frame that ends before byte 57 never matches. Every such frame is a runt, so
the MAC flags it anyway.

Frame outcomes
~~~~~~~~~~~~~~

Each frame is judged once, at its decision point, which is the count beat or
the frame end if that comes first. The table gives what follows for a frame
without a MAC error. A frame with a MAC error on its last beat is never kept
for the host and counts in no parse counter, since the MAC has already counted
it. It still gets its route request if it matched before the error was known,
and that packet's verdict is bad.

.. list-table::
   :header-rows: 1
   :widths: 46 14 14 26

   * - Frame
     - Request
     - Host keep
     - Event
   * - Matching, checks pass
     - yes
     - no
     - ``parse_feed_packet``
   * - Matching, bad IPv4 header checksum
     - no
     - no
     - ``parse_ip_checksum_error``
   * - Matching, good IPv4 checksum, bad UDP length or no count
     - no
     - no
     - ``parse_length_error``
   * - Anything else (ARP, IGMP, other UDP, options, fragments, answers with an
       unknown session, a non-matching frame with a bad IPv4 checksum)
     - no
     - yes
     - ``parse_to_host``

``parse_udp_checksum_error`` counts requested packets without a MAC error
that hold their whole UDP length and fail a non-zero UDP checksum.

Checksums
~~~~~~~~~

Both checks sum 16-bit words as they pass. Lane pair 2i, 2i+1 of a beat is
one word, because the IPv4 header always starts on an even byte. A beat's
masked words are added in a small tree in the cycle the beat arrives, and the
accumulator adds the beat sum one cycle later. Instead of folding the carries
back in, we check that the low 16 bits of the total equal the complement of
its upper bits, which holds exactly when the one's-complement sum is 0xffff.

The UDP sum covers the bytes from the IPv4 source address up to the end of the
UDP length, so the addresses of the pseudo-header come for free. The protocol
and the UDP length are added as a constant from the header registers. The
IPv4 result is registered and settles two cycles after beat 4, well before
the count beat. The UDP result is read one cycle after the frame's last beat.

Payload words
~~~~~~~~~~~~~

The UDP payload starts at beat 5, lane 2 (lane 6 with a tag). Payload word n
is the upper lanes of beat 5 + n and the lower lanes of beat 6 + n, so a word
is built and written into the delay FIFO in the cycle its second beat
arrives. The count of payload bytes still to come decides where the packet
ends. When the last byte is in the upper lanes of a beat, that beat closes
two words, and the second one is written in the next cycle. Bytes after the
UDP length are not sent, and the bytes above ``last_lane`` of the last word
are zero.

If the frame ends before its UDP length, the packet ends at the frame end with
the bytes that arrived, and its verdict is bad. For example, an untagged
packet with a UDP length of 108 whose frame stops after 120 bytes sends
payload bytes 0 to 77 in ten words, the last one with ``last_lane`` 5.

Delay FIFO
~~~~~~~~~~

Words are written as soon as they are built, from beat 6 on, for every
candidate frame. Until the frame's decision point they are hidden from the
reader. A request makes them visible, and a frame without one is taken back
by setting the write pointer to its first word. The reader sends a packet at
one word per cycle once its route is known (the answer is used in the cycle it
arrives when no earlier answer is queued), and it holds the last word until
the verdict is in. For a DROP it still steps through the words at the same
pace without sending them, so the verdict comes in the cycle the last word
would have gone.

Answers and verdicts are queued four deep, in packet order. The FIFO holds 16
words. At 25G with every answer 12 cycles after its request, a tagged packet
has built 15 words by the time its answer arrives, because its first word is
ready two beats before the count. Words of the packet ahead drain at one per
cycle while new ones come in, so the level does not grow past that. The 25G
tests reach a level of 15, and at 10G the level stays at 8 or below.

Verdict
~~~~~~~

The verdict is good when the last beat has no MAC error flag, the whole UDP
length is present and the UDP checksum is zero or good. A good IPv4 header
checksum is already needed for the request. The verdict is queued one cycle
after the last beat and can leave with the last word one cycle later.

Timing
~~~~~~

Cycle T is the cycle in which a beat is on ``macrx_parse_valid``.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Event
     - Cycle
   * - Route request, count in the beat of cycle T
     - T + 1
   * - Host decision, last beat in cycle T
     - T + 1
   * - Payload word, completed by the beat of cycle T, route known and
       nothing ahead of it
     - T + 2
   * - Last word and verdict, last beat in cycle T
     - T + 3 or later
   * - IP checksum and length events
     - T + 1 after the last beat
   * - UDP checksum event
     - T + 2 after the last beat

So a message's last byte leaves two cycles after the beat that carries it
when that beat completes the word, and three cycles after it at 25G when the
word is completed by the next beat, plus whatever the packet waits for its
route. The packet's last word leaves three cycles after the frame's last beat.

Reset
~~~~~

``rst_n`` clears the frame state, the FIFO pointers, the answer and verdict
queues and every output valid. Beats after reset are ignored until a beat with
``sof``. A frame end without its start still gets a host decision, with keep
clear, because the host unit pairs decisions with every frame end.

Verification
~~~~~~~~~~~~

The unit test drives both line instances of a harness with MAC beats of
frames built with scapy, at the 25G rhythm (a beat every cycle) and the 10G
rhythm (beats in two cycles of every five). A model written from the rules
above gives each frame's request, payload, verdict, host decision and
events. The bench answers every request after 1 to 12 cycles, in order, with
DROP for heartbeats and session ends and a random route otherwise. It checks
every output in order, the request cycle, the host decision delay, and an
upper bound on every word's cycle from the timing table. The checker
(``gft_feed_parse_checker``) asserts the word framing, verdict and answer
pairing, the 12-cycle answer limit, the FIFO level and the host decision delay.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - ``test_feed_packets``
     - Every feed, heartbeats, session ends and full-size packets, tagged and
       untagged, on both lines
   * - ``test_match_rules``
     - Two feeds on one group, two feeds with one session, answers by session,
       session mismatch, the other line's group, wrong unicast port
   * - ``test_reject_reasons``
     - Every reject reason, ARP, IGMP, ICMP, TCP, a double tag, every MAC error
       flag, runts, an empty frame and an oversize frame past beat 255
   * - ``test_udp_checksum``
     - UDP checksum zero, good, bad and 0xffff, with padding inside and after
       the IPv4 packet
   * - ``test_truncated``
     - A frame cut at every length from 60 bytes to past the count
   * - ``test_back_to_back_25g``, ``test_back_to_back_10g``
     - Frames with no gap and every answer 12 cycles late
   * - ``test_random_25g``, ``test_random_10g``
     - 500 and 200 frames of a random mix per line
   * - ``test_reset_mid_frame``
     - Resets inside frames and packets, and a frame right after each reset

The unit was also synthesized alone at the ASAP7 slow corner, with 512 ps
of input and output delay on every data port. It meets the 2.56 ns clock
with 1.36 ns of slack at about 10,100 cells, 1,869 of them registers. The
longest path runs from the beat index through the UDP sum mask and tree.
