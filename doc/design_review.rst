Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. Each row is a case that failed on the plan
as first written, the fix that is now in the design, and the test or run that
covers it. Rows DR-15 to DR-19 come from a second reading of the plan, and
rows DR-20 and DR-21 from the arm-pipeline model (doc/models.rst). Rows DR-22
to DR-29 are faults that later work found with tests, proofs and reading while
the receive PCS, the arm decision and the pool writes were redesigned. They
were not found by a separate review of those changes. Rows DR-30 to DR-33
come from a review of the rules of the specification that changed last (late
fields and the compensation field, transmit block sequences, the receive
window and link faults) by a reviewer who had no part in writing them.
Rows DR-34 to DR-36 are faults that tests and the frame proof found after the
release, fixed in the start-lane choice, the recovery after a cut order and
the transmit MAC. Top-level tests are in ``dv/top``, unit tests in
``dv/unit``.

.. list-table::
   :header-rows: 1
   :widths: 7 38 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - One set of late registers served two live orders. Order B's price
       overwrote order A's while A's late bytes were still ahead on the wire.
     - high
     - Two banks of late and compensation registers, freed after the frame's
       compensation block is loaded.
     - ``test_back_to_back_late``
   * - DR-02
     - An abort between the start block's load and its take dropped the frame
       silently, leaving a start block followed by idle.
     - high
     - The load of the start block is the point of no return. Loads happen only
       in request cycles.
     - ``test_abort_phases``
   * - DR-03
     - An ACK granted past its bound kept yielding to orders and never went
       out.
     - high
     - A frame granted past its bound never yields.
     - ``test_arb_bounded_never_yields``
   * - DR-04
     - A retransmission flushed before its start never released its lock and
       its session's cells leaked.
     - high
     - The lock is released when the frame ends for any reason. A flushed
       retransmission of an acknowledged message is dropped.
     - ``test_retransmit``
   * - DR-05
     - An aborted order that carried the pending ACK counted it as sent.
     - medium
     - ACK state counts as sent only at the terminate block's load.
     - ``test_abort_leaves_ack_due``
   * - DR-06
     - A committed order cut by a link fault never completed its pool copy and
       was never retransmitted.
     - high
     - The frame runs on muted to its end after a link fault and is then due
       for retransmission.
     - ``test_link_fault_committed``
   * - DR-07
     - Drain completed while an order was undecided, and Remove freed cells
       still being written.
     - high
     - Drain aborts the uncommitted order. DRAINED and Remove wait until
       nothing of the session is in flight.
     - ``test_drain_remove_phases``
   * - DR-08
     - A lost window update after a zero window left every arm refused for
       ever.
     - high
     - Persist timer with window probes.
     - ``test_zero_window_probe``
   * - DR-09
     - A host frame flushed by a yield lost its first words and went out short
       with a valid FCS.
     - medium
     - Speculative host FIFO read pointer, rewound on a flush.
     - ``test_host_frame_yield``
   * - DR-10
     - The one-cycle arm decision held a 32:1 mux, a shifter and a 32-bit
       compare, about 2.5 ns against 2.56 ns.
     - high
     - Session summaries are selected in the arm cycle and registered with the
       arm. The SDC states the strategy port's input delay.
     - ``make synth``
   * - DR-11
     - A compensation field 8 bytes past the last late field forbade late
       fields in the last 10 bytes of a message.
     - high
     - The compensation value is accumulated as each late word arrives and may
       share a block with the last late field.
     - ``test_back_to_back_late``
   * - DR-12
     - A speculative header image read on every arm could starve ACK frames and
       register access.
     - medium
     - Blocks 1 and 2 come from context flops. The header image is read only
       after an accept.
     - ``test_refused_arm_storm``
   * - DR-13
     - At receive scale 14 the window could never open, or keeping the edge
       promised more than the buffer.
     - medium
     - Rounded-down window, retraction below one unit allowed, sessions may
       overcommit the buffer, no-cell drops without ACK.
     - ``test_rx_window_scale``
   * - DR-14
     - Runts and code-error frames every two blocks outran the eight-cycle
       segment decision.
     - low
     - Bad frames are discarded in a one-cycle end-of-frame path.
     - ``test_rx_data``
   * - DR-15
     - Drain or freeze aborted a waiting order that had already reached its
       commit point. Its pool copy was never written, the peer never got it
       and the drain never completed.
     - high
     - Drain and freeze abort only an order before its commit point. A
       committed waiting order is sent and keeps the session busy.
     - ``test_drain_committed_waiting``
   * - DR-16
     - Remove freed a slot while its payload was still queued on the stream,
       so a new connection in the slot received the old bytes.
     - high
     - Remove also waits until the session's queued payload has left the
       stream.
     - ``test_remove_waits_payload``
   * - DR-17
     - Window probes counted towards the expiry limit and froze a session
       whose peer kept a zero window for a few milliseconds.
     - high
     - Probe expiries are counted apart and cleared by any ACK. Only
       retransmission expiries count towards ``EXPIRY_LIMIT``.
     - ``test_zero_window_long``
   * - DR-18
     - Held out-of-order bytes were subtracted from the window, pulling the
       right edge back while a gap was open.
     - medium
     - Only in-order bytes not yet drained are subtracted.
     - ``test_rx_window_edge``
   * - DR-19
     - An overdue pure ACK carried ``snd_nxt`` past a committed order that had
       not started, so the peer saw a hole.
     - medium
     - While a committed order of the session waits to start, its pure ACKs
       carry that order's sequence number.
     - ``test_ack_ahead_of_waiting_order``
   * - DR-20
     - An arm in the cycle of its session's commit point saw ``snd_nxt``
       before the commit, so the window check was one cycle optimistic and a
       second message could be accepted past the peer window.
     - medium
     - The arm compares the window room against both messages when the
       session's order commits in the arm cycle.
     - ``window_for_one_message_at_commit`` (``dv/unit/tcp_tx``)
   * - DR-21
     - Repeated arm and abort of 4-cell messages outran a prefetch queue that
       refilled one cell a cycle, so arms were refused ``POOL`` with 500 cells
       free.
     - medium
     - Aborted cells go straight back into the prefetch queue, and the
       ``POOL`` check compares against free list plus prefetch queue.
     - ``abort_rounds_refill_prefetch`` (``dv/unit/tx_pool``),
       ``abort_rounds_keep_prefetch`` (``dv/unit/txctl``)
   * - DR-22
     - An error block that ended an aborted frame could be followed at once by
       a start block in lane 4. A Clause 49 receiver replaces a start that
       follows an E block with error characters, so a committed order in that
       frame was lost until its RTO.
     - high
     - An error block counts as a terminate in lane 7, so an idle block
       always comes before the next start. The transmit MAC and PCS checkers
       assert that no start block follows an error block.
     - transmit MAC and PCS checkers in every top-level test,
       ``test_rxpcs_sequence``, ``test_start_after_error_25g`` and
       ``test_start_after_error_10g`` (``dv/unit/tx_link``)
   * - DR-23
     - A remove that waited for its session to become quiet kept
       ``SESSION_CMD`` busy, so a drain or freeze of another session waited
       behind it for as long as the first session stayed busy.
     - medium
     - A remove is a pending bit of its session. Every command completes in
       the next cycle and the session becomes FREE when it is quiet.
     - ``test_rx_remove_background``, ``dv/unit/session_table``
   * - DR-24
     - Out-of-order segments that arrived while an ACK was due shared one
       pure ACK, so the peer never counted three duplicates and waited for its
       RTO.
     - medium
     - Each held or dropped out-of-order segment is owed a pure ACK of its
       own (up to 15 per session), sent back to back once past
       ``ACK_BOUND``.
     - ``test_rx_dup_ack_25g``, ``test_rx_dup_ack_10g``,
       ``test_rx_ooo_limit``
   * - DR-25
     - A committed order cut by a link fault waited for its RTO, up to 2 s,
       although its pool copy was complete.
     - medium
     - The arbiter asks for the session's head message as soon as a fault
       ends an order frame, and it goes out once the link is up.
     - ``test_fault_retransmit_25g``, ``test_fault_retransmit_10g``
   * - DR-26
     - The pool dropped writes to a released cell for a fixed six cycles, a
       bound that was argued, not measured. A later word of an aborted order
       could land in a cell that the next order already owned.
     - high
     - Every reservation carries a tag, and a write lands only in a cell that
       is owned under its own tag.
     - ``late_write_to_taken_cell`` (``dv/unit/tx_pool``),
       ``tx_pool_free_side`` in ``make formal``
   * - DR-27
     - After a late miss, a late word in the cycle after the next arm was
       taken by the new order, whose frame went out with a wrong field and a
       bad TCP checksum.
     - high
     - A late word applies to the new order only from cycle t+2 of its arm,
       as the specification says. An earlier one is ignored and counted.
     - ``test_corner_early_late_word``
   * - DR-28
     - With the window and quota rooms registered for timing, an arm in the
       cycle after a reservation, a commit or an abort's release saw counts
       one cycle old, so abort rounds of 4-cell orders were refused
       ``QUOTA``.
     - medium
     - The arm adds back the reservation and commit of the previous cycle
       that the room registers have not seen, and the release of an abort in
       either of the two cycles before the arm, which the pool counts and the
       room registers have not seen.
     - ``abort_rounds_keep_prefetch`` (``dv/unit/txctl``),
       ``quota_arm_next_to_reservation``, ``quota_arm_after_abort``,
       ``pool_arm_after_abort``,
       ``window_for_one_message_after_commit`` (``dv/unit/tcp_tx``)
   * - DR-29
     - The BER monitor cleared high BER one cycle after block lock fell, so
       high BER stood for a cycle without lock.
     - low
     - The slip that loses lock clears the BER window, count and high BER at
       the same edge.
     - ``test_lock_loss_during_high_ber`` (``dv/unit/pcs_rx``),
       ``test_random_faults_10g``
   * - DR-30
     - At 25G a fault rises in ``STATUS`` four cycles before an order's
       terminate block is loaded and the commit comes a cycle later. The
       rule that the transmitter acts within 16 cycles of the change allowed
       both ``LINK_FAULT`` with the terminate block sent, so the peer kept an
       aborted message and later dropped the next order as a duplicate, and
       ``COMMITTED`` with the frame cut and nothing retransmitted.
     - high
     - The design already acts in the cycle of the change. The
       specification now says so: the fault acts on the undecided order as
       a strategy abort presented in that cycle, and on the wire from the
       first block loaded in that cycle. No RTL change.
     - ``test_fault_meets_commit``
   * - DR-31
     - After a fault clears, the cycle from which an arm is no longer
       refused ``LINK_FAULT``, ordered sets stop and a waiting order may
       start was only bounded by 16 cycles, so the start-latency target and
       the 512-byte example could not be checked.
     - medium
     - The specification gives the exact cycle: an arm in the cycle the
       fault falls in ``STATUS`` is checked as usual, and blocks loaded from
       that cycle on are idle or a start block.
     - ``test_fault_meets_commit``
   * - DR-32
     - At receive scale 13 with ``RX_WINDOW`` 8192, a segment of 100 bytes
       arrives while the strategy stalls and a pure ACK carries a window
       field of 0. Its right edge lies 8,092 bytes left of the activation's,
       and the reference only moved right, so once the strategy took the
       bytes the edge was only 100 beyond the reference. No window update
       became due, and the peer would sit at a zero window until its own
       persist probe. The same held at scale 14 with ``RX_WINDOW`` 16384.
     - medium
     - The reference is the edge carried by the last frame, which can move it
       left. Only while an update waits for its frame does a frame carrying
       an edge a whole scale unit or more left of the update's edge leave it.
     - ``test_window_update_rounded_left``,
       ``test_window_update_rounded_left_scale14``,
       ``test_window_update_rounded_left_scale0`` (``dv/unit/rx_buffer``)
   * - DR-33
     - A 64-byte message with a 4-byte field at offset 60 and the
       compensation field at offset 0 puts the compensation field eight
       blocks ahead of the field, so at 25G a word presented one cycle before
       its own block is a late miss, although it would reach that block in
       two cycles.
     - low
     - No change. The compensation block needs every late word, so where
       the template puts it sets the deadline, and the specification says
       so. It also names the message trailer, after the last late field or
       in its block, as the usual place, where each field keeps the deadline
       of its own block.
     - ``test_range_late_anywhere_25g``, ``test_range_late_anywhere_10g``
   * - DR-34
     - At 25G a host frame waits behind an order frame that ends in an error
       block in block n. Lane 4 of block n+2 is the earliest start, so the
       host frame's lane was fixed at lane 4 when it was granted. Its first
       word reaches the block builder two cycles later, so it started in
       lane 4 of block n+3, where lane 0 was allowed, 4 bytes late.
     - low
     - A host frame's lane follows the gap state until the block builder
       takes its first word, and the start pre-block is rewritten to match.
     - ``test_link_after_abort_host_25g``
   * - DR-35
     - A session has two messages sent and unacknowledged, and a committed
       order is cut by a link fault. The frame end report did not carry the
       commit state, so the arbiter asked for the session's head. The peer
       got the first message a second time, and the cut one waited for
       recovery or its RTO of up to 2 s. An order cut before its commit
       point sent the head again too.
     - medium
     - The frame end report carries the commit state and the message's
       first cell. The pool keeps it as the session's cut message, and the
       arbiter asks for it with a request of its own. A cut before the
       commit point asks for nothing.
     - ``test_fault_cut_recovery``, ``order_cut_by_fault_retransmits``
       (``dv/unit/tx_arb``), ``cut_message_lookup`` (``dv/unit/tx_pool``)
   * - DR-36
     - A frame builder fault that never presents an eof pre-block holds a
       frame open on the wire for ever. The frame-termination proof assumed
       that the builder ends every frame within 192 pre-blocks, and the
       builder was outside the proof.
     - low
     - The transmit MAC loads an error block at pre-block 191 unless it is
       the frame's last, and counts it. The proof now runs with any
       pre-blocks.
     - ``frame_termination_prove``, ``test_frame_length_guard``
       (``dv/unit/tx_link``)
