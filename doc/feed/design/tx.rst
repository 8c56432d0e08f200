Line transmitter
----------------

Each line has its own ``gft_feed_tx``. It sends the request unit's
retransmission requests and the host's frames (ARP replies, IGMP reports) on
that line, and idle or Clause 46 fault signaling the rest of the time. The
unit has three parts: a source picker with a two-word fetch buffer, the MAC
framing, and the engine's transmit PCS (``gft_pcs_tx``), which encodes and
scrambles one XGMII-like word per gearbox request.

We reuse ``gft_pcs_tx`` unchanged. Its word input takes exactly what a plain
MAC produces, and its start bypass exists only for the engine's early start
blocks, so we tie it off and give every start block through the word path.
The engine's MAC (``gft_mac_tx``) is not reused, because it is built around
the frame builder's pre-blocks, lane-4 starts and aborts, none of which the
feed handler has.

Sources
~~~~~~~

Both sources offer whole frames only. The host unit stores a frame before it
offers it, and the request unit builds its frame before it raises valid, so
once the first word of a frame has been taken every later word is there in
the cycle the transmitter asks for it. The unit relies on this and does not
store frames itself. An assertion in the bound checker fails if a word is
missing at a gearbox load.

A source is picked only between frames. When both have a frame waiting, the
one that did not send last goes next, so neither can hold the line for more
than one frame while the other waits. Until ``store_tx_init_done`` rises
neither source is picked, and the line sends idle.

The picked source's words go into a two-entry FIFO (``gft_fifo``), whose
ready is simply "not full". At 25G a frame therefore streams at one word per
cycle with the FIFO holding one word, and at 10G the FIFO fills and the
source is throttled to the gearbox rate. The next frame is picked while the
last block of the current one is still going out, so it is fetched in time
for the earliest start the gap allows.

Framing
~~~~~~~

Every frame starts in lane 0. The start block holds the start character, six
preamble bytes and the SFD, and the frame words follow as data blocks with the
destination MAC in lane 0 of the first one. Frames shorter than 60 bytes are
padded with zero bytes, and bytes beyond ``keep`` in the last word are sent as
zero. The CRC-32 is advanced over eight bytes per data block with the XOR
matrices of ``gft_crc32_pkg``. For the last word it is taken over that word's
bytes only, and the FCS follows the last byte directly.

.. list-table:: End of a frame, last frame byte in lane k
   :header-rows: 1
   :widths: 20 40 40

   * - k
     - Blocks sent
     - Idle blocks before the next start
   * - 0 to 2
     - one terminate block with the last bytes, the FCS and the terminate
       character in lane k+5
     - 2
   * - 3 to 7
     - one data block with the last bytes and the first 7-k FCS bytes, then a
       terminate block with the remaining k-3 FCS bytes and the terminate
       character in lane k-3
     - 1

The idle counts come from the 12-byte gap rule with lane-0 starts. A terminate
character in lane t followed by one idle block leaves 16 - t bytes to the next
start, which is enough for t up to 4. For t of 5 to 7 a second idle block is
needed. At 25G the gap on the wire is therefore 12 to 16 bytes after a frame
whose last byte is in lane 3 or above, and 17 to 19 bytes otherwise. Starting
in lane 4 would save up to four bytes per frame, which the feed handler's
transmit load does not need.

After reset the unit owes two idle blocks before its first start, because the
reset may have cut a frame and a Clause 49 receiver needs that much to leave
its error state. The unit never sends an error block, so the two rules about
error blocks in the gearbox interface of the engine always hold.

Link faults
~~~~~~~~~~~

The unit reads the fault bits of its own line's receive PCS
(``pcsrx_tx_link``) and acts between frames only. A frame whose start block
has gone out is always finished.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Receive side
     - Sent between frames
     - Frames offered
   * - no fault
     - idle
     - sent
   * - ``local_fault`` (loss of lock, high BER, received local fault)
     - remote fault ordered sets (sequence ordered set 0x9C, 0x00, 0x00, 0x02)
     - taken and discarded
   * - ``remote_fault`` only
     - idle
     - taken and discarded

A frame is discarded when a fault is present in the cycle it is picked, or in
any cycle before its start block is loaded. The unit then drops what the fetch
buffer holds and takes the rest of the frame from its source at one word per
cycle, whatever the gearbox rate, so nothing upstream waits for the fault to
clear. Every discarded frame raises ``tx_fault_flush`` once.

Events
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Pulse
   * - ``tx_request_frame``
     - one cycle after the terminate block of a request frame is loaded into
       the PCS
   * - ``tx_host_frame``
     - the same for a host frame
   * - ``tx_fault_flush``
     - one cycle after a frame is picked for discarding

A request or host frame event and a flush event can fall in the same cycle,
because the next frame can be picked while the last block of the previous one
is loaded.

Timing
~~~~~~

At 25G on an idle line a frame offered in cycle t is picked in t, its first
word is taken in t+1, and the start block is loaded in t+2 and taken by the
gearbox at the end of t+3, as ``test_idle_latency_25g`` measures. Every block the unit loads comes from flops through
the lane muxes and the CRC trees, and the PCS registers the scrambled block, so
no path crosses the unit boundary unregistered except the source words into
the FIFO. Synthesized alone at the ASAP7 slow corner, with 512 ps of input
delay on every port, the unit met the 2.56 ns clock with 1.24 ns of slack, its
worst path running from the fault bits through the block decision into the
PCS register.

Verification
~~~~~~~~~~~~

The unit tests (``dv/feed/unit/tx``) run both transmitters with the request
unit, as in the top level. A Python receiver descrambles and decodes every
block taken by the gearbox with the engine's Clause 49 model, checks the
transmit block order and a Clause 49 receive state machine, measures every gap,
and checks every frame's FCS with ``zlib.crc32``. Received frames are matched
in order against the frames each line took from its sources, and request frames
are compared byte for byte with frames built by scapy and dissected again for
both checksums. Each line's frame events and flush events must equal what the
receiver saw.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus
   * - ``test_mixed_25g``, ``test_mixed_10g`` and their ``_vlan`` twins
     - random host frames of 1 to 1,514 bytes on both lines and random
       requests, VLAN tag off and on
   * - ``test_every_short_length``
     - host frames of 1 to 72 bytes back to back, at 25G and 10G
   * - ``test_back_to_back_gap``
     - back-to-back frames of every last-word length, gap bounds at 25G
   * - ``test_idle_latency_25g``
     - single host frames on an idle 25G line, start block three cycles after
       the offer
   * - ``test_contention_25g``, ``test_contention_10g``
     - a host frame always waiting and 20 requests for the same line; frames
       must alternate
   * - ``test_local_fault_flush``, ``test_remote_fault_flush``
     - a held fault on one line, with host frames and requests for it; the
       requests must leave on the other line
   * - ``test_both_lines_in_fault``
     - both lines in fault; requests follow the attempt parity and are flushed
   * - ``test_fault_mid_frame``
     - a local or remote fault rising inside a 600-byte frame
   * - ``test_random_faults``
     - faults rising and falling at random under traffic
   * - ``test_idle_until_init``
     - frames waiting from reset while the initialization sweep runs
   * - ``test_reset_mid_frame``
     - 12 resets at random points of traffic per speed, with traffic waiting
       in the first cycle after reset
