Request unit
------------

``gft_feed_request`` turns a request from the decision unit into a MoldUDP64
request frame for the exchange's retransmission server and hands it to one
line's transmitter. When it takes a request it copies the request settings and
the feed's session into its own registers, so a register write in the middle
of a frame cannot tear it. The IPv4 header checksum and the UDP checksum are
then summed over four pipeline stages, and the frame is offered one word per
cycle until its last word is taken. The unit holds one request at a time and
raises ``request_decide_ready`` again in the cycle after the last word is
taken.

One request at a time is enough here. The decision unit keeps at most one
request outstanding per feed and spaces them by ``REQUEST_WAIT``, so even
eight feeds asking at once are served in about 8 x 14 cycles on a free line.

Frame
~~~~~

The frame is 62 bytes, or 66 with the 802.1Q tag. It needs no padding, and
the transmitter adds the preamble and the FCS. Multi-byte fields are sent most
significant byte first.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Offset
     - Field
     - Value
   * - 0
     - destination MAC
     - ``server_mac``
   * - 6
     - source MAC
     - ``local_mac``
   * - 12
     - 802.1Q tag, only with ``vlan_enable``
     - 0x8100, then priority 0, DEI 0 and ``vlan_id``
   * - 12 (16)
     - EtherType
     - 0x0800
   * - 14 (18)
     - IPv4 header
     - version 4, header length 5, DSCP and ECN 0, total length 48,
       identification 0, DF set, fragment offset 0, TTL 64, protocol 17,
       header checksum, ``local_ip``, ``server_ip``
   * - 34 (38)
     - UDP header
     - ``local_port``, ``server_port``, length 28, checksum over the
       pseudo-header, header and payload
   * - 42 (46)
     - MoldUDP64 session
     - the feed's ``session``, bits 79:72 first
   * - 52 (56)
     - sequence number
     - ``seq`` of the request
   * - 60 (64)
     - message count
     - ``count`` of the request

A UDP checksum that works out as zero is sent as 0xFFFF, since zero would
mean that no checksum was sent.

Checksums
~~~~~~~~~

The UDP sum covers 17 16-bit words: the two addresses, both ports, the
session, the sequence number, the count, and one constant word that folds
together the protocol and the two copies of the UDP length. No stage holds
more than two adders in series.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - 1
     - UDP words summed in groups of four (two adder levels), IPv4 address
       words and the constant header sum in two groups
   * - 2
     - UDP groups into two partial sums, IPv4 groups into one sum
   * - 3
     - UDP total, then the first end-around fold of both sums
   * - 4
     - last carry, complement, and the zero rule for UDP

The frame image is a fixed arrangement of the held registers and the two
checksums, and the word on offer is picked from it by a word counter.
Synthesized alone at the ASAP7 slow corner, with 512 ps of input delay on
every port, the unit met the 2.56 ns clock with 1.48 ns of slack.

Line choice
~~~~~~~~~~~

The line is chosen in the cycle the request is taken, from the fault bits of
both receive PCSs in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Condition
     - Line
   * - attempt even
     - ``request_line``
   * - attempt odd
     - the other line
   * - that line has a local or remote fault and the other has neither
     - the other line instead

With both lines in fault the request keeps the line its attempt gives, and
that line's transmitter discards it and counts a flush. The decision unit's
request timer then runs out as for a lost answer, and the next attempt goes
to the other line.

Verification
~~~~~~~~~~~~

The unit tests (``dv/feed/unit/request``) check every frame byte for byte
against a frame built by scapy, dissect it again to recompute both checksums,
and check the line against the rule above. They also run with random
backpressure on both lines.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Stimulus
   * - ``test_frames_random``
     - 152 requests with random settings, then 152 more with the VLAN tag,
       sequence numbers and counts at both ends of their ranges
   * - ``test_frames_checksum_corners``
     - addresses, ports, sessions, sequence numbers and counts all zero and
       all ones, tag off and on
   * - ``test_checksum_folds``
     - counts and source addresses searched so that each sum needs its last
       end-around carry, and so that the UDP checksum is zero and goes out as
       0xFFFF
   * - ``test_line_choice``
     - every request line, attempt from 0 to 15, and local and remote fault
       on each line (512 requests)
   * - ``test_reset_mid_request``
     - reset 1 to 20 cycles after a request is taken, with a request waiting
       in the first cycle after reset

The request frames also go through both transmitters in the line transmitter
tests, which decode them from the wire.
