Feed handler top-level test plan
================================

The top-level tests drive ``gft_feed`` at its ports only. Every expected value
comes from the exchange model and a transaction-level reference model written
from the feed handler interface specification. The 64b/66b codec and the
scrambler are the engine's testbench models of IEEE 802.3 Clause 49, scapy
reads the request frames and checks their checksums, and ``zlib.crc32``
checks every FCS. Nothing is taken from the design's output.

Environment
-----------

The environment is the Python package ``dv/feed/top/env``. One coroutine
advances the clock and does all per-cycle work for both lines, the message
stream and the host ports.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Job
   * - Line driver
     - One per receive line. Frames wait in a queue with a due cycle and
       leave in order of it, back to back with the 12-byte minimum gap,
       starting in lane 0 or 4, so a server answer is not held behind
       traffic queued for later. Blocks are presented every cycle at 25G and on two cycles in five
       at 10G, cut from a bit stream at an offset that follows the slips, so
       lock is found from any start. Per line it injects bad sync headers,
       bit errors, random blocks (loss of lock), local- or remote-fault
       ordered sets, FCS errors, frames truncated with a good FCS and frames
       aborted with an error block. It notes the cycle in which each block of
       a frame is presented and whether the line damaged it.
   * - Line monitor
     - One per transmit line. Takes the block after each request,
       descrambles and decodes it, checks the block-type sequence and passes
       it through the Clause 49 receive state machine and a MAC that checks
       preamble and FCS. Counts the fault ordered sets sent. The block's
       scrambler state in reset cannot be seen at the port, and the
       self-synchronizing descrambler needs one block of the real stream, so
       after every reset the monitor skips blocks until the first clean
       control block (idle or a fault ordered set). A line that sends none
       within 16 blocks of the end of reset is an error.
   * - Exchange model
     - Eight feeds, each with its own session, groups and ports on both
       lines, sequence numbers from 1, and message contents that name feed
       and sequence number. It builds data packets, heartbeats and session
       ends, and the publisher sends each packet on both lines at its
       exchange time plus a per-line offset (the skew), with per-line rates of
       loss, FCS errors, truncation and aborts, at a set share of the line
       rate.
   * - Retransmission server
     - Answers each request frame with ordinary packets to our unicast
       address and port, on the line the request came on. Answers can have
       the requested boundaries or other ones (an earlier start and random
       splits), come after a set delay or late, or not at all, and a share of
       requests can be ignored.
   * - Message-stream monitor
     - Drives ``tready`` always, at random or in a fixed pattern, checks that
       a held transfer does not change and records every transfer.
   * - Host ports
     - A sender of host frames with their line and a receiver with its own
       ``tready`` policy that checks ``tkeep`` and the line tag.
   * - Registers
     - AXI4-Lite reads and writes, with the register map read from the
       register header.
   * - Reset helper
     - Resets the block in mid-traffic while the lines run on, checks that
       every output is idle in reset, and starts an access in the first
       cycle after it. At time zero it drives ``rst_n`` high for 1 ns and
       then low, before the clock starts, so that every asynchronous reset
       sees a falling edge. A reset that is low from time zero leaves the
       flops X in the simulator. The in-reset checks start at the first clock
       edge after ``rst_n`` falls.

Reference model and scoreboard
------------------------------

The scoreboard rebuilds messages and markers from the transfers, checking the
stream rules on the way: ``tkeep`` contiguous from lane 0 and full before the
last transfer, the first byte in lane 0, ``tuser`` constant inside a group,
gap markers of one transfer with ``tkeep`` 0x00FF and a non-zero count,
session-end markers with ``tkeep`` zero, no packet flags on markers, and
``packet_start`` and ``packet_end`` paired with messages only in between.
It then removes every packet whose ``packet_end`` transfer has
``packet_bad``, all its messages from its ``packet_start`` on.

Per feed the rest must walk the exchange's sequence numbers from the
feed's starting ``expected`` to the exchange's last one: each message once,
in order and byte-exact, each gap marker starting at the next sequence
number due, and a session-end marker exactly where the exchange ended the
session. A host command that moves ``expected`` is noted with its cycle, and
the walk accepts the jump once after it. Where a test knows the cycle by
which a ``LEARN`` was applied, the jump must land on the first good data
packet of the feed whose first block reached the block after that cycle.

A gap marker may only cover messages of which no good copy reached the block
from either line or the server well before the marker (2,000 cycles unless a
test says otherwise), taken from what the line drivers sent and whether the
line damaged it. Two rules drop good copies on purpose: a store refusal
(``DECIDE_NO_CELLS``) and a stored packet that fits no chain
(``DECIDE_NOT_ADJACENT``). Such a message is asked for again and is declared
lost if the server does not deliver it, so a random test accepts gap markers
over messages that came good only while one of the two counters is non-zero.
After ``DISABLE`` or a ``SET_EXPECTED`` that moves back, the messages the
feed now wants came good before the command and only the server sends them
again, so the arrival check is not applied there. Every request frame is checked for its
addresses, ports, TTL 64, checksums, VLAN tag, a known session and a count
from 1 to ``REQUEST_MAX``, and, unless one of the two counters above is
non-zero, for not asking for a message that came good well before it. Latency is the cycle of a message's last transfer less the
presentation cycle of the block that holds its last byte, and for a packet's
last message the block that holds the FCS's last byte.

Tests
-----

Every module runs at 25G and at 10G unless its name says one speed. Timers
are shortened through ``TICK_PERIOD`` (40 cycles a tick) where a test waits
on the gap timers.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - What it checks
   * - ``test_inorder``
     - Loss-free traffic of 1- to 300-byte messages, B 3 µs behind A: every
       packet cut through from A, no gap, request or cancel, latency at 25G.
   * - ``test_arbitration``
     - A ahead and B ahead by 4 µs, with loss and FCS errors on the leading
       line only: every message once, no gap marker and no request.
   * - ``test_fd01``
     - Both lines 2 to 5 cycles apart, FCS error or truncation on the copy cut
       through: the cancelled packet shows, then every message once, no
       request (FD-01).
   * - ``test_fd02``
     - 25G back-to-back packets of 12-, 17- and 25-byte messages and a 12 to
       512 mix on both lines: no store refusal, gap or request (FD-02).
   * - ``test_fd03``
     - A loses [10,15) and [15,20) with [20,25) held and B 10 µs behind: no
       request and no gap marker. Chain joins are recorded, not required,
       because a copy from B that arrives while the output is free is cut
       through and the held chain then becomes the front chain without a
       join. Both lines lose them and the server answers with other
       boundaries: no gap marker (FD-03).
   * - ``test_fd04``
     - Copies of one feed from both lines at offsets 0 to 4 cycles, either
       line first: no duplicate, no cancel, no request (FD-04).
   * - ``test_fd05``
     - Request line A with loss of lock, or receiving remote fault, and loss
       on B: every request goes out on B and the gaps fill. A sends
       remote-fault sets only for its local fault, counted from the start of
       the fault because a line also sends them before its first lock after
       reset (FD-05).
   * - ``test_chains``
     - Held packets above losses on A with a stray packet that fits no chain,
       filled from B: no request and no gap marker, with the chain joins
       recorded. Mixed losses on both lines with B ahead, with the gap timers
       shortened so that every gap is requested within the run.
   * - ``test_heartbeat``
     - A loss at a feed's tail shown only by heartbeats: requested and filled,
       or with a silent server a gap marker for exactly the lost range.
   * - ``test_requests``
     - A retry after an ignored request goes on the other line, a silent
       server gives one gap marker after three requests on lines A, B, A with
       ``GAP_LOST`` and the interrupt, ``REQUEST_MAX`` of 3 caps every
       request, and answers after the last try leave one gap marker.
   * - ``test_store``
     - A quota of 8 cells refuses packets of 9 cells and raises
       ``STORE_FULL``. A refusal while a heartbeat's gap is open declares
       exactly that gap lost, and later refusals with no gap only drop their
       packets, which the server then sends again. Four feeds holding packets fill the store while a
       fifth feed's gap is still filled through the reserve.
   * - ``test_session``
     - Packets of another session dropped and counted, ``SESSION_MISMATCH``
       and its interrupt and clear. A session end gives its marker, and the
       feed drops packets until it is enabled again. A session end on line A
       alone, 200 cycles after a packet held above a packet lost on both
       lines and before ``GAP_WAIT`` ends: ``FEED_STATE`` shows ``ENDED``
       with the gap waiting, one request goes out ``GAP_WAIT`` after the held
       packet (``FEED_STATE`` then shows the request and one try), and the
       server's answer, the held messages and the session-end marker follow
       with no gap marker. A session end on both lines with a gap below a
       held packet and the packet just below the end lost on both lines, at
       the reset timer values: each gap gets one request ``GAP_WAIT`` after
       it opens, the second only once the first is filled, and the answers
       fill both ahead of the marker. With a silent server and shortened
       timers each gap gets two tries, on lines A and B ``REQUEST_WAIT``
       apart, and its gap marker comes no sooner than one ``REQUEST_WAIT``
       after the second, so the stream holds a gap marker, the held
       messages, a second gap marker and the session-end marker, with
       ``GAP_LOST`` raised.
   * - ``test_commands``
     - ``DISABLE`` and ``ENABLE``, ``SET_EXPECTED`` forward and back, and
       ``LEARN`` in mid-traffic: the stream jumps once where the command
       says, and the feed ends at the exchange's next sequence number with
       no command pending and not learning. The state after ``DISABLE`` is
       read once ``COMMAND_PENDING`` has cleared, since ``BUSY`` clears when
       the command is taken and not when it is applied. A ``LEARN`` may land
       on the next due message, so its jump is accepted and not required.
   * - ``test_chain_stop``
     - ``DISABLE`` at 25G, ``SET_EXPECTED`` at 25G and ``LEARN`` at 10G while
       the output reads a front chain of about 120 cells at one transfer in
       four: at most the 2 KiB output FIFO and one packet of message bytes
       after the command is taken, at most the FIFO after
       ``COMMAND_PENDING`` clears, ``FEED_CELLS`` 0 within 2,000 cycles, and
       the feed goes on from where its stream stopped or from the new
       ``expected``.
   * - ``test_learn_stored``
     - Feed 1 fills the output with ``tready`` low, then ``LEARN`` on idle
       feed 0 (``FEED_STATE`` 0x5) and two packets of feed 0 above
       ``expected`` on both lines, B 0, 45 and 90 cycles behind, and in a
       last round B sending the second packet first. The output is full, so
       the learned packet is stored. The stream must jump to the learned
       packet's first message and deliver both packets once, with
       ``FEED_EXPECTED`` past them.
   * - ``test_command_chain``
     - With ``tready`` low, 16 packets of 6 messages of 150 to 200 bytes on
       line A fill the output and form a front chain of about 126 cells.
       The strategy then takes one transfer in four cycles, and once 12
       messages of the chain are out the host sends ``DISABLE``,
       ``SET_EXPECTED`` 1,000 ahead or ``LEARN``, followed by new packets
       above the chain except after ``DISABLE``. From the write of ``CMD``
       on, no more of the chain may come out than had left the store, the
       output FIFO of 2 KiB and the packet being read, ``FEED_CELLS`` is 0
       within 2,000 cycles, and the stream moves to the commanded or learned
       sequence number.
   * - ``test_malformed``
     - A good packet on both lines whose last block runs past the payload,
       whose last block is missing, or with bytes after its last block: the
       packet is cancelled, one gap marker covers its messages,
       ``OUT_MALFORMED`` counts and ``MALFORMED`` is raised.
   * - ``test_host``
     - Non-feed frames on both lines reach the host with their line, a bad
       frame does not, host frames go out on their line padded to 60 bytes,
       a 1,519-byte frame is dropped and counted and an empty one is dropped.
       A host that stops reading loses whole frames, counted.
   * - ``test_faults``
     - Loss of lock, high BER, received local fault and received remote fault
       on either line in mid-traffic: no gap and no request, the link
       interrupt, the line counters, remote-fault sets on a local fault, and
       the line comes back.
   * - ``test_reset``
     - Reset in mid-traffic, outputs idle in reset, an ID read started in the
       first cycle after it, a write right after it, reset values of the feed
       state, and a clean restart.
   * - ``test_rm_cases``
     - The route model's counterexamples RM-1 to RM-4, with each copy placed
       on its line by cycle: a held packet reached by ``expected`` with no
       front chain (and a server answer over it), a stored packet continuing
       the front chain above ``expected``, a copy above ``expected`` that ends
       good while the answer covering it is cut through and ends bad, and a
       cancelled cut-through copy followed by a stored copy of its range.
   * - ``test_short_packets``
     - One feed at the line rate on both lines, line B 0 to 60 cycles behind
       or ahead of A and drawn again every 60 packets, so that the trailing
       copy is often stored as the standby copy: packets of one message of
       0 to 40 bytes, and packets of 1 to 7 messages of 40 bytes. Then 100
       groups, each starting on an idle feed: A's copy of a packet with a
       bad UDP checksum and B's good copy one block behind, followed on both
       lines by packets of 4 and 1 messages of 40 bytes and 6 packets of one
       message of 0 to 40 bytes. Every message once, every bad copy cut
       through and cancelled, no gap marker, request or store refusal,
       ``STORE_FREE`` back to 512, and no assertion.
   * - ``test_backpressure``
     - Random and fixed ``tready`` patterns with losses on A.
   * - ``test_targets``
     - The latency, throughput and skew targets at 25G, each printed.
   * - ``test_random``, ``test_random_10g``
     - 20,000 packets per line over 8 feeds at 25G (4,000 at 10G), random loss,
       FCS errors, truncation and aborts per line, 2 µs skew, heartbeats, a
       server with other boundaries that ignores one request in five, a
       feed quota of 40 cells and random ``tready``: the stream equals the
       exchange's with gap markers only where no copy came, and the store
       ends empty.
   * - ``test_stress``
     - Random segments over the 8 feeds, 16 at 25G and 10 at 10G. Each
       segment draws line B's skew from -90 to +90 cycles, packet sizes
       (one message of 0 to 40 bytes, 1 to 7 of 40, 1 to 3 of 0 to 5, a 12
       to 512 mix, 200 to 1,400), a load up to back to back, the feeds it
       uses (mostly one or two for short packets), loss on A, B or both, FCS and
       UDP checksum damage per line, heartbeats, a server that ignores
       none, some or all requests, and ``tready`` always high, random, in a
       pattern or held low for up to 1,000 cycles (2,500 at 10G). At loads
       at or above the line rate both line queues grow, and losses and
       server answers on one line add to the skew, up to about 3,000 cycles
       in some seeds. Two feeds end their session, some over a loss on both
       lines just below the end. In the first end of each run and half of
       the others, the last packets that are not lost on both lines are lost
       on the leading line alone, and the other line sends its copies and its
       end 20 to 250 cycles behind, so they arrive after the session end,
       within ``GAP_WAIT`` or after it. The run must reach a cancelled
       packet, filled and lost gaps, requests, heartbeats, stored packets, a
       good copy below a session end that came after it and, at 25G, a used
       standby copy, with no store refusal.
   * - ``test_stress_commands``
     - The same with ``DISABLE`` (``ENABLE`` 500 to 6,000 cycles later),
       ``SET_EXPECTED`` up to 200 messages ahead or 60 back, ``LEARN`` and
       ``ENABLE`` on a random feed every 2,000 to 6,000 cycles (twice that
       at 10G) and in the middle of most ``tready`` stalls, each written as
       software does and followed until ``COMMAND_PENDING`` clears. At 10G
       every frame has an 802.1Q tag.
   * - ``test_stress_pressure``
     - The commands run with a feed quota of 24 cells, ``tready`` held low
       for up to 4,000 cycles, so that the store refuses packets and gaps
       are declared lost through refusals, and the first request of a gap
       on line B.
   * - ``test_stress_reset``
     - The commands run with ``REQUEST_MAX`` 8, cut by a reset of 2 to 40
       cycles at 40 to 80% of its traffic. The stream up to the reset must be a correct prefix,
       the packet the reset cuts counting as cancelled. A read of ``ID``,
       ``FEED_STATE`` or ``STORE_FREE`` starts in the first cycle after
       the reset, and every feed reads its reset state. At 10G a second
       reset comes during the store's initialization sweep, after a write of
       ``TICK_PERIOD``, which reads its reset value in the first cycle after
       it. ``STORE_FREE`` reads 0 until ``INIT_DONE`` and 512 after it, the
       counters read zero, and a second run with a session end follows,
       checked in full.
   * - ``test_end_behind_chains``
     - Front chains of feeds 0 to 3 wait behind a full output that is then
       read at one transfer in four, while feed 6 sends two short packets
       and its session end on both lines, B 83 cycles behind, followed by
       heartbeats of feeds 0 to 4 (and at 25G also by six packets of feed
       4). Every message once with the marker in place, and no assertion of
       the decision checker while the end waits for its marker.
   * - ``test_end_state``
     - A session end on both lines: ``FEED_STATE`` shows ``ENDED`` and not
       ``ENABLED``, since an ended feed takes no packets, and ``ENABLE``
       gives 0x1.
   * - ``test_end_request``
     - Feed 0 sends [1, +2) on both lines, loses [3, +2) and [5, +2) on both
       and ends its session at 7, B 60 cycles behind A. With a server that
       answers, one request for [3, +4) goes out on ``REQUEST.LINE`` one
       ``GAP_WAIT`` after the session end, with every field the request rules
       give, and the answer's messages 3 to 6 come ahead of the session-end
       marker. With a silent server three requests go out on alternating
       lines ``REQUEST_WAIT`` apart, then one gap marker for 3 to 6 and the
       session-end marker. Further runs answer only the retry (at 10G with an
       802.1Q tag), cut the request with ``REQUEST_MAX`` 3 so that [6, +1) is
       asked for one ``GAP_WAIT`` after the first answer, set
       ``REQUEST.TRIES`` to 0 so that the gap marker comes when ``GAP_WAIT``
       ends, and write ``DISABLE`` while the gap waits, which must keep
       ``COMMAND_PENDING`` set until the session-end marker. Each run reads
       ``FEED_STATE`` during the wait and after the marker (``ENDED``
       alone), the counters and the interrupts. A wait may end one tick
       early.
   * - ``test_end_skew``
     - One line of feed 0 loses [3, +2) and [5, +2) and then brings the
       session end at 7, while the other line carries every copy 60 cycles
       behind, with A or B leading. In a third input A also carries
       [5, +2), held above its loss, and B runs 120 cycles behind (240 at
       10G) so that the end still finds the gap open. ``GAP_WAIT`` is 800
       cycles. While the gap waits, ``FEED_STATE`` shows ``ENDED`` and the
       gap waiting, and ``FEED_GAP_END`` the end or the held start. Then
       messages 1 to 6 come out, the lost ones after their copies from the
       line behind, and the session-end marker follows with no gap marker
       and no request. The gap opens and fills, and the feed reads 0x2 with
       ``FEED_EXPECTED`` 7 and only ``SESSION_END`` among the interrupts.
       Before the last packet below the end, B's copies that reach past it
       ([5, +3) and [7, +2)), a heartbeat and B's copy of the end count
       ``DECIDE_DISABLED``. After the marker a line copy and a server answer
       below the end also count there, and after ``ENABLE`` the feed reads
       0x1, a copy below 7 is a duplicate and the next packet is delivered.
   * - ``test_end_corners``
     - Session ends that find messages missing below them, with each copy
       placed on its line by cycle and the gap timers shortened. A's end is
       decided while B's copy of the missing packet is cut through, ending
       good or with a bad FCS, or while a standby copy waits for the verdict.
       B brings a bad copy below the end and then a good one above it, fills
       a loss below a held chain, or alone carries the end. A's copy of the
       end is bad. A quota of 2 cells refuses a copy below the end after the
       end, which declares its gap lost at once, and before it, which only
       drops the copy. Four feeds end at once with losses on different
       lines, five feeds have their gaps requested at once (answered or
       ignored), and heartbeats, packets reaching past the end and second
       copies of the end are dropped. The end comes between a request and its
       retry, over a heartbeat's gap, with ``TRIES`` 0 and with
       ``REQUEST_MAX`` 3, before a late answer, behind a full output, on a
       learning feed, from the server and across sequence number 2^32. B's
       copy of a range being cut through is still being stored when the
       marker goes, B's copy below the end is malformed, and a second server
       answer is refused beside the first. A reset while the gap waits leaves
       nothing to send, and ``DISABLE``, ``SET_EXPECTED`` and ``LEARN``
       written while it waits take effect only after the marker, as do two
       commands written one after the other, while another feed's command is
       applied at once. Each case checks the exact stream, requests and
       counters, and request times within a tick of ``GAP_WAIT`` after the
       gap opened or ``expected`` last rose.
   * - ``test_end_copies``
     - Feed 0 delivers [1, +2) from both lines, and then, with both lines
       idle, one line brings the session end at 3 and the other its copy d
       cycles later, for d of 0, 1, 2, 4, 6, 8, 12 and 20 and either line
       first, each run from reset. The copy that does not end the feed is
       dropped, so ``DECIDE_SESSION_END`` and ``DECIDE_DISABLED`` move by 1
       and the marker comes at 3. In a second input the line behind brings a
       heartbeat at 3 in place of its copy and the copy 40 cycles after it.
       The heartbeat counts once, in ``DECIDE_HEARTBEAT`` or
       ``DECIDE_DISABLED``, so the two move by 2 together. No other decision
       or output counter moves over the end in either input.
   * - ``test_end_stored_past``
     - Feed 0 delivers [1, +2) and both lines lose [3, +2). Line A brings a
       long packet that is stored, either above ``expected`` or while B's copy
       of [1, +2) is cut through, and B's session end at 5 is decided while it
       is still arriving. A packet that reaches past the end ([4, +2),
       [5, +1) or [3, +3)) is dropped at its end with ``DECIDE_DISABLED``, so
       the gap [3, 5) waits ``GAP_WAIT`` with no held chain, and with
       ``TRIES`` 0 a gap marker for 3 and 4 comes ahead of the session-end
       marker. With a server that answers, one request for [3, +2) goes out
       and its answer comes ahead of the marker. A stored [3, +2), which ends
       at the end, is delivered as messages 3 and 4. Each run checks the
       stream, the requests, the decision counters, ``FEED_STATE`` while the
       gap waits and after the marker (``ENDED`` alone) and the interrupts.
   * - ``test_disabled_counts``
     - Packets of an ended or disabled feed that are dropped, each of which
       must count ``DECIDE_DISABLED`` once. Every other block counter is
       read too, exactly where the specification fixes it and within its
       bounds where the order of two events is free. Eight feeds each end at
       5 on A right behind A's long copy of [3, +2), while B's copy of that
       range or a server answer for it, started 6 to 160 cycles behind (15 to
       400 at 10G), is stored. A copy that ends after the marker counts
       ``DECIDE_DISABLED`` and one judged before it ``DECIDE_DUPLICATE``. A
       long copy of [5, +2) above ``expected``, from A or from the server, is
       being stored when ``DISABLE`` is applied. It counts once when it ends
       good, not at all when its FCS is bad (line A counts
       ``MAC_RX_CRC_ERROR``), and not when ``ENABLE`` is applied before it
       ends. With a held chain, which ``DISABLE`` frees without a count, a
       long copy of [7, +2) being stored counts once. A write of ``DISABLE``
       is swept cycle by cycle across a heartbeat at ``expected``, and each
       heartbeat counts once in ``DECIDE_HEARTBEAT`` or ``DECIDE_DISABLED``,
       in ``DECIDE_DISABLED`` whenever ``FEED_STATE`` showed the command
       applied before its first block. Line copies and server answers below
       the end come after the marker, and copies with a bad FCS, a bad UDP
       checksum or cut short, and a heartbeat, a copy of the end and an
       answer with a bad FCS come after the marker or while the feed is
       disabled. Each comes alone and moves ``DECIDE_DISABLED`` by one and
       no other block counter.
   * - ``test_gate`` (``dv/feed/gate``)
     - At 25G alone, on the synthesized netlist of make synth-feed with the
       cell and macro models, run by make gate-feed from unknown register
       values. The transmit blocks, slips, ``tvalid`` and ``tready`` outputs,
       AXI4-Lite handshake outputs and the interrupt must be known at every
       clock edge from the first one in reset to the end. The feed table is
       written while the store initializes, each line locks after one slip,
       and feeds 0 and 1 are enabled at 1. Four packets of 9 messages go out
       on A and 24 cycles later on B. Each message must come once and in
       order with no cancel, gap marker or request, ``MAC_RX_GOOD`` and
       ``PARSE_FEED_PACKET`` must read 4 on each line, ``OUT_MESSAGE`` 9,
       ``FEED_EXPECTED`` the next sequence number and ``STORE_FREE`` 512. It
       passed on the RTL (the list pointed at ``rtl/gft_feed_sim.f``) and on
       an earlier netlist of make synth-feed, where every one of those
       outputs was unknown before reset, in 1,020 cycles. In the last run of
       make gate-feed, on the 214,939-cell netlist of make synth of this
       design, it passed in 1,020 cycles and 268 s.

The four stress modules share their end checks. The walk above runs on every
feed. A jump of a host command is taken only where the stream leaves its own
order, because what the output held before the command may still follow it in
order, and a ``LEARN`` may only land on a copy whose MoldUDP64 header came in
after the write of ``CMD``, up to the first good copy after the command was
applied that did not come while the feed was disabled. A gap marker over a
copy that came good well before it is an error unless a host command on the
feed came after that copy, and for a server's copy unless the store refused a
packet, for a line's copy unless a packet was refused or freed as not
adjacent. With no store refusal, every gap marker, below a session end
too, must follow ``REQUEST.TRIES`` requests for its first message and come at
least one ``REQUEST_WAIT`` less one tick after the last of them, allowing for
the frame time of that request. Where a host command on the feed falls
between the first of them and the marker, only one request is required,
because a marker that waits in the output FIFO can pass a command that starts
a new gap at the same message. On a feed that ended its session a gap marker
may cover no message of which a good copy, from a line or the server, ended
before the last request's wait ran out, less 100 cycles for the copy's
verdict, unless the chain rules may have freed that copy. The reference model
finds those copies from the order in which good copies ended. A copy is taken
for sure when every message below it was settled (taken from such a copy, or
covered by a gap marker) 100 cycles before it ended, when it overlaps or
adjoins a copy taken for sure, or when no other copy lies above the first
unsettled message, so no held chain is there to miss. A copy that ends while
a damaged copy of the feed is on the line may be freed beside a standby copy,
so it is never taken for sure. The requests of one gap (the same first
message, no host command between them) start on ``REQUEST.LINE``, alternate,
number at most ``REQUEST.TRIES``, are at least one ``REQUEST_WAIT`` less one
tick apart and never reach past the exchange's last message. A cancelled packet must be
explained by a copy of its feed that a line damaged, begun before the packet's
first transfer and ended before its last (by time, since a bit flipped under a
bad FCS can change the range the header shows). The counters must agree with
the stream, the lines and the requests: ``OUT_GAP_MARKER`` with the markers,
``DECIDE_GAP_LOST`` with them and at most one more for each host command
(which drops the feed's markers that wait for the output), ``DECIDE_GAP_OPEN``
with the gaps filled or lost in the same way, ``OUT_CANCEL`` and
``DECIDE_BAD_PACKET`` with the cancelled packets, ``DECIDE_REQUEST`` and
``TX_REQUEST_FRAME`` with the request frames, ``MAC_RX_GOOD`` and
``MAC_RX_CRC_ERROR`` with the frames each line sent, the parser's counters
within what the damaged frames allow, and no count where nothing was sent. So
must the interrupt causes and ``feed_host_irq`` under three masks.
``DECIDE_DISABLED`` must count at least the copies that surely reached a feed
that had ended or was disabled, which are every good end copy after the first,
a heartbeat or end copy 100 cycles after the first end, a copy whose header
came after the session-end marker or while the feed was seen disabled, and a
good copy with something new at its header that ended after the marker or
while the feed was disabled, and at most every copy that ended from 100 cycles
before the first end or the write of ``DISABLE`` on. Every good heartbeat
counts once, there or in ``DECIDE_HEARTBEAT``, so the two counters together
must reach the good heartbeats and the other sure copies. At the end
``STORE_FREE`` is 512, every ``FEED_CELLS`` 0, and each feed reads
``FEED_STATE`` 0x1 and ``FEED_EXPECTED`` at the exchange's next sequence
number, or 0x2 (``ENDED`` alone) and the session end's. The cycle watchdog
stops a run 100,000 cycles after its last packet was due.
``GFT_STRESS_SEED_OFFSET`` moves every seed for runs outside CI.

Each test that measures a target prints one line for it that starts with
``target`` and names the target and the test, followed by its figures (for
the latency, the worst message and packet-end latency in cycles and the
number of messages measured).

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Where it is hit
   * - Cut-through packet cancelled, standby copy used
     - ``test_rm_cases``, RM-4 with an FCS error (``DECIDE_BAD_PACKET``,
       ``DECIDE_STANDBY_USED``)
   * - Cancel transfer with no open message
     - ``test_random``, ``test_faults``, ``test_malformed``
   * - Held chain joined by the front chain
     - ``test_fd03``, ``test_chains`` (``DECIDE_CHAIN_JOIN``)
   * - Stored packet fitting no chain
     - ``test_chains`` (``DECIDE_NOT_ADJACENT``)
   * - Request retry on the other line, gap declared lost
     - ``test_requests``
   * - Request line in local or remote fault
     - ``test_fd05``
   * - Store refusal by quota and by a full store
     - ``test_store``, ``test_random``
   * - Heartbeat above ``expected``
     - ``test_heartbeat``, ``test_random``
   * - Session mismatch, session end
     - ``test_session``
   * - Gap below a session end filled by an answer, on the second try or
       in parts, lost after every try or with no tries, and a host command
       held until the session-end marker
     - ``test_end_request``
   * - Malformed packet
     - ``test_malformed`` (``OUT_MALFORMED``)
   * - Every host command in mid-traffic
     - ``test_commands``
   * - ``tready`` low with a transfer waiting
     - ``test_backpressure``, ``test_random``
   * - Route requests for one feed 0 to 4 cycles apart
     - ``test_fd04``
   * - Held chain made the front chain, copy freed inside the range in
       flight, front chain extended above ``expected``
     - ``test_rm_cases``
   * - Session end over a loss on one line, filled from the other line,
       with and without a held chain
     - ``test_end_skew``
   * - Copies past a session end, a heartbeat and a second end dropped
       before its marker, a copy dropped after it, ``ENABLE`` after the end
     - ``test_end_skew`` (``DECIDE_DISABLED``)
   * - Session end with messages missing below it: copies in flight, bad,
       held, refused or late, several feeds, strays, timer settings, a
       reset and each host command while its gap waits
     - ``test_end_corners``
   * - A second copy of a session end 0 to 20 cycles behind the first, and
       a heartbeat at the end's sequence number between the two
     - ``test_end_copies`` (``DECIDE_DISABLED``)

The testbench counts these points while the tests run and writes the counts
beside each test's results, one name per point and case (for example
``copies of one packet offset by 3 cycles`` in ``test_fd04``). The rows of
``dv/coverage/cover_points.csv`` give each name with one module of the
table above, and make coverage fails on a point that this module did not hit
unless the known issues name it. A point shown by a counter is hit when the
counter has moved by the end of the test. A heartbeat was above ``expected``
when the message just below it was delivered or marked lost more than 200
cycles after the heartbeat's good copy ended. The route-model, end-skew and
end-copies cases count when their test ends with no error.
