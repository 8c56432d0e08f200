Feed handler design review
==========================

The feed handler's plan was reviewed before design work by a reviewer who had
no part in it, working concrete cases through it in ordinary operation, at
limits, errors and mode changes, and against its budgets. Rows FD-01 to FD-05
are that review's findings. Rows RM-1 to RM-4 are counterexamples that the
route and link model found in the rules as first written (see the feed
handler's protocol models document), rows DP-1 and DP-2 come from the
decision-pipeline model, and row DP-3 from the decision unit's event budget at
the line rate. Rows FS-1 and FS-2 are faults of the plan that came up while
the store and parser were designed, and row HC-1 is a fault of the host
commands that a top-level test found once the units were built. The fixes of
DP-3 and HC-1 change the architecture. Decisions on one feed are two cycles
apart, and a host command flushes the output unit. These two changes then got
the same review, and rows HC-2 to HC-4 are its findings, each with a unit
test that failed before its fix. Row SE-1 is a fault of the plan's session
end, which stopped the feed at once, found after the design was built.
Top-level
tests are in ``dv/feed/top`` and unit tests in ``dv/feed/unit``.

.. list-table::
   :header-rows: 1
   :widths: 7 38 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FD-01
     - Line A's copy of [10,20) is cut through, B's good copy arrives 3
       cycles later and is dropped as a duplicate of the claimed range, and
       A's FCS then fails. The range is lost although B delivered it.
     - high
     - A copy that overlaps only the range in flight is stored as the
       feed's standby copy, freed if the copy in flight ends good and made
       deliverable if it ends bad.
     - ``test_fd01.test_fcs_error_25g``, ``_10g`` and ``test_fd01.test_truncated_25g``, ``_10g``
   * - FD-02
     - With a 64-bit aligned output, 17-byte messages need 3 output words per
       19 line bytes, so at line rate the FIFO and then the store fill and
       gaps are declared with no loss on either line.
     - high
     - Message stream, elastic FIFO and splitter are 128 bits wide.
     - ``test_fd02`` (12-, 17- and 25-byte messages and the mix), ``test_targets.test_throughput_25g``; unit test ``test_out.test_full_rate``
   * - FD-03
     - A loses [10,15) and [15,20), A's [20,25) is held, and B's [10,15)
       arrives stored while the output serves another feed. It is neither
       appended nor prepended to the held chain, so it is freed and
       requested again although B delivered everything.
     - high
     - A front chain that starts at or below ``expected`` beside the held
       chain above the gap, joined in one step when they meet.
     - ``test_fd03.test_late_b_25g``, ``_10g``, ``test_fd03.test_server_boundaries_25g``, ``_10g``
   * - FD-04
     - Route requests for copies of one range from both lines in consecutive
       cycles. B's 64-bit compare runs before A's state write, so both are cut
       through and the range is delivered twice.
     - medium
     - An interlock: a decision on a feed that an earlier decision in the
       pipeline has touched waits until that state is written.
     - Decision-pipeline model; ``test_fd04.test_offsets_25g``, ``_10g``; unit test of the
       decision unit at every offset 0 to 4
   * - FD-05
     - Requests go to line A and A's receive fibre is cut. A sends remote
       fault and lets no frame out, so every request for a loss on B is
       stuck until the gap is declared.
     - medium
     - A request uses the configured line only while it has no local or
       remote fault, retries alternate lines, and frames queued for a
       faulted line are flushed and counted.
     - ``test_fd05`` (local and remote fault, 25G and 10G); unit tests
       ``test_request.test_line_choice``,
       ``test_tx_faults.test_local_fault_flush``
   * - RM-1
     - B's [1,2) is held while A's [0,1) is in flight. A's copy ends good and
       moves ``expected`` to ``held_start`` with no front chain, so the feed
       opens an empty gap and after the wait requests zero messages.
     - medium
     - When ``expected`` reaches ``held_start`` with no front chain, the held
       chain becomes the front chain, or is freed if it ends at or below
       ``expected``.
     - Route model; ``test_rm_cases`` (RM-1 to RM-4, 25G and 10G)
   * - RM-2
     - A stored packet that continues the front chain but does not cover
       ``expected`` is freed as not adjacent, and is requested again or
       marked lost.
     - medium
     - A stored packet with ``seq <= front_end < seq + count`` is appended to
       the front chain whether or not it covers ``expected``.
     - Route model; ``test_rm_cases`` (RM-1 to RM-4, 25G and 10G)
   * - RM-3
     - A server answer [0,2) is cut through, B's [1,2) becomes the standby
       copy, and the answer ends bad. The standby copy becomes the front
       chain and message 1 is delivered with no marker for message 0.
     - high
     - A copy in the range in flight is the standby copy only if it covers
       ``expected``. At a bad end the standby copy becomes the front chain,
       or is freed if a front chain has formed.
     - Route model; ``test_rm_cases`` (RM-1 to RM-4, 25G and 10G)
   * - RM-4
     - A cut-through copy ends bad and a stored copy of the same range
       follows. If the splitter counted the cancelled messages as delivered,
       it would skip the good copy.
     - high
     - A chain's skip point moves only with messages of packets that are not
       cancelled, and a cut-through packet's messages never move it.
     - Route model; unit test ``test_out.test_live_verdicts``;
       ``test_rm_cases.test_rm4_standby_25g`` and ``test_rm4_front_25g``
   * - FS-1
     - The store's slot scheme gave each writer one RAM slot in four. A
       packet's partial last RAM word and back-to-back short packets fill RAM
       words faster than that, and the reader cannot send a word a cycle for
       short packets.
     - medium
     - Each slot is lent to another claimant when its own is idle, the spare
       slot goes first to a writer with two words queued, and each writer
       queues up to four RAM words.
     - Unit tests ``test_store.test_random_25g_back_to_back``,
       ``test_store.test_random_25g``
   * - FS-2
     - A UDP length above 1480 wraps the 11-bit payload length, so a short
       frame with a UDP length of 2100 asks for a 52-byte packet and the
       store's reserve no longer covers one packet.
     - low
     - A UDP length above 1480 is a length error and the frame is dropped
       and counted.
     - Unit test ``test_parse.test_reject_reasons``
   * - DP-1
     - A standby copy that becomes the front chain at a bad verdict can end
       at or past the held chain's start, and left alone the two chains
       would wait side by side with the held one never delivered.
     - medium
     - The join check runs after every decision, not only after a stored
       pulse.
     - Decision-pipeline model; unit test
       ``test_decide.test_standby_joins_held``
   * - DP-2
     - A stored pulse of a packet that ended bad left its line's store
       record in place, so the line's next stored packet was judged with
       the wrong range.
     - high
     - Every stored pulse, good or bad, closes its line's record.
     - Decision-pipeline model; unit tests of the decision unit
   * - DP-3
     - One feed carries short packets on both lines at 25G with a skew of a
       few cycles, so both copies of each range reach the decision unit.
       The feed needs up to five decisions per packet time of 10.75 cycles,
       but decisions on one feed were three cycles apart (3.6 per packet
       time). A line's next verdict or stored pulse then came while the one
       before it still waited in a single register, and replaced it. That
       packet was neither linked nor freed, a message was skipped without a
       gap marker and its cells were lost.
     - high
     - Each line keeps its verdicts in its two route records and its STORE
       packets in four store records that take the stored pulses in order.
       Stage 1 takes the entry that stage 3 writes into the stage 2
       register, so decisions on one feed are two cycles apart (5.4 per
       packet time), and stored pulses wait while a delivery waits for the
       chain queue. The checker asserts that the store records never
       overflow.
     - ``test_short_packets``; unit tests
       ``test_decide.test_line_rate_short_packets_25g``,
       ``test_line_rate_short_packets_10g`` and
       ``test_line_rate_damaged_cut_copy``; decision-pipeline model
   * - HC-1
     - The strategy reads one transfer in four while the output reads a
       front chain of about 120 cells, and the host sends ``DISABLE``,
       ``SET_EXPECTED`` or ``LEARN`` once 12 of its messages are out. The
       command freed only the chains still in the feed table. The chain
       that a delivery had already handed to the output unit was read to its
       end, so about 14 KB of the feed reached the strategy after
       ``FEED_STATE`` showed the command applied, with messages below the
       new ``expected`` after ``SET_EXPECTED``, and ``FEED_CELLS`` stayed
       up until the chain had drained.
     - high
     - The command also flushes the output unit. The feed's chain being
       read stops at its next packet boundary and the store frees the rest
       of it, and the feed's CHAIN and GAP commands that still wait in
       either unit are dropped unread. ``COMMAND_PENDING`` stays set until
       the output unit answers. After ``DISABLE``, ``expected`` is the
       first message the output did not deliver.
     - ``test_chain_stop``, ``test_command_chain``; unit tests
       ``test_out.test_flush_stops_chain``,
       ``test_decide.test_host_command_flushes_output`` and
       ``test_host_command_flushes_gap``, ``test_store.test_drop_mid_chain``
   * - HC-2
     - The host writes ``DISABLE`` for feed 0 while its front chain waits in
       the output queue and the strategy takes nothing, then ``ENABLE`` for
       feed 0 and ``ENABLE`` for feed 2. ``DISABLE`` stays pending until the
       output answers the flush, and the decision unit takes no command for
       a feed with one pending, so ``ENABLE`` for feed 0 waits in the one
       command register and feed 2's command waits behind it. The
       testbench let the output go on after 300 cycles, and the two
       commands were taken 308 and 309 cycles after the first write. The
       interface specification takes every command within four cycles.
     - medium
     - The decision unit takes every command in the cycle it comes. Each
       feed has a waiting record behind its current one, and every command
       is merged into it as if applied right after the commands before it,
       so the commands of a feed are applied in order once the current one
       is done. A record that starts with ``DISABLE`` takes two passes, the
       second with the resume point, so a merged ``ENABLE`` enables the
       feed only after that.
     - Unit tests ``test_decide_commands.test_second_command_taken_in_four_cycles``
       and ``test_commands_merged_behind_flush``
   * - HC-3
     - Feed 0's front chain waits behind a full output queue and a packet
       above ``expected`` is refused at the quota, which marks the feed's
       gap to be declared lost. ``SET_EXPECTED`` 100 frees the chains and
       closes the gap, and [105, +2) is then stored as the held chain. Once
       the output queue has room, the old mark declares the new gap
       [100, 105) lost at once, with no ``GAP_WAIT`` and no request. The
       same happens when the marked gap is filled while a copy is cut
       through and the delivery of the held chain opens a gap up to a
       heartbeat: [12, 30) is declared lost at once. Messages that either
       line or the server could still deliver get a gap marker.
     - medium
     - The mark ends with the gap it was set for. Every decision that ends
       that gap drops it: a fill that closes it, its declaration as lost,
       the session-end marker and ``DISABLE``, ``SET_EXPECTED`` or
       ``LEARN``. A refusal answered in the cycle of that decision was
       routed before it and marks nothing.
     - Unit tests ``test_decide_commands.test_command_clears_lost_mark`` and
       ``test_filled_gap_clears_lost_mark``
   * - HC-4
     - Line A's [12, +2) is routed to the store, then ``LEARN`` is applied
       and line B's [10, +2) is learned and stored, which ends learning.
       Line A's packet then ends good and is judged against ``expected``
       of 10, so messages 12 and 13 reach the strategy. The LEARN row frees
       packets still being stored when the command is applied. Every
       message delivered is still the exchange's own, in order.
     - low
     - An applied ``LEARN`` marks the route and store records of every
       packet of its feed still on its way to the store, and a marked
       packet is freed at its stored pulse. The learning bit no longer
       decides it, so a learned packet that is cut through or stored makes
       no difference.
     - Unit test ``test_decide_commands.test_learn_frees_packet_being_stored``
   * - SE-1
     - One feed, ``GAP_WAIT`` longer than the skew. Line A carries [1, +2)
       and the session end at 7, line B 60 cycles behind carries [1, +2),
       [3, +2), [5, +2) and its copy of the end. The plan ends the feed at
       the end's packet, so the gap [3, 7) is declared lost at once with no
       wait and no request, and B's copies of [3, +2) and [5, +2) are
       dropped. With the same messages lost on both lines no request goes
       to the server. Messages that a line or the server still brings get
       a gap marker.
     - high
     - Until the session-end marker is sent, the feed takes data packets
       that end at or below the end's sequence number, and the gap below
       the end waits ``GAP_WAIT``, is requested and is declared lost like
       any other gap. The marker follows once nothing below the end is
       missing.
     - Top-level ``test_end_skew.test_end_a_lead_25g`` and ``_10g`` (the
       case above) and ``test_end_request.test_answered_25g`` and ``_10g``
       (the same messages lost on both lines), with the other tests of both
       modules and ``test_end_corners``. Unit tests
       ``test_decide_end.test_end_copies_below_taken`` and
       ``test_end_gap_waits_then_requests``
