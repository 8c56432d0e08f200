Decision unit
-------------

``gft_feed_decide`` owns the state of all eight feeds and makes every routing
decision. Route requests, verdicts, stored pulses, gap timers, deliveries and
host commands wait as pending events, and one of them a cycle enters a
four-stage pipeline. The pipeline reads the feed's entry, runs the 64-bit
arithmetic, applies the rules of the architecture's "Packet routes" and "Gaps
and recovery" sections and writes the entry back. Results leave as route
answers, cell requests, chain operations, output commands, retransmission
requests and event pulses.

The unit is split into the top level (pending events, line records, stage 0,
cell answers, host commands, output registers), the pipeline and feed table
(``gft_feed_decide_pipe``), the microsecond tick and gap timers
(``gft_feed_decide_timers``) and a small multi-push queue
(``gft_feed_decide_queue``) used for output commands and chain operations.
Its types are in ``gft_feed_decide_pkg``.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 0
     - Picks one pending event (below) and registers it.
   * - 1
     - Reads the feed's table entry through an 8:1 mux and adds ``seq`` and
       ``count`` of a route request. Both results are registered.
   * - 2
     - Runs 29 compares, of the event's ``seq`` and end against the entry's
       ``expected``, ``claim_end``, chain ends, ``gap_end`` and
       ``heartbeat_end``, and of ``heartbeat_end`` against the entry's other
       ends. It also takes the difference ``gap_end - expected``. Only the
       compare bits and the difference are registered.
   * - 3
     - Applies the rules on those bits, writes the whole entry back and
       drives the results into their output registers and queues.

No stage-3 result is bypassed into an earlier stage. Instead stage 0 does not
pick an event for a feed that stage 1 or 2 still carries, because stage 1 of
such an event would read the entry before the older event writes it. An event
picked while its feed is in stage 3 is safe, since that write lands before
the new event's stage 1. Two decisions on one feed are therefore at least
three cycles apart, and decisions on different feeds follow each other every
cycle. Feed events (host command, lost gap, timer, delivery) also wait while
their feed is in stage 3, so that the same event is not picked twice.

Stage 0 serves route requests first, alternating between the lines when both
wait, then CUT and heartbeat or session-end verdicts (line A first), then good
stored pulses, then feed events round-robin over the feeds. The round-robin
goes upward from the feed whose event was picked last and wraps from 7 to 0,
and that feed itself comes last. For example, with feed 0 served last and
feeds 1 and 7 waiting, feed 1 goes first. Within a feed the order is host
command, lost gap, timer, delivery. An event is picked only if
the output queue (4 commands) and the chain queue (8 operations) have room
for the most it can push, counting what the events already in stages 1 to 3
may push.

.. list-table::
   :header-rows: 1
   :widths: 24 14 14 48

   * - Event
     - Output commands
     - Chain operations
     - Picked when
   * - Route request
     - 0 or 1
     - 0
     - always (a CUT needs an empty output queue at stage 3)
   * - Verdict
     - 1 (session end), else 0
     - 3
     - its route was CUT, or a good heartbeat or session end
   * - Stored pulse
     - 0
     - 2
     - good, and the line's store record is there
   * - Host command
     - 0
     - 3
     - nothing of the feed in flight and no session-end marker due
   * - Lost gap
     - 1
     - 0
     - nothing in flight and no front chain
   * - Timer
     - 1
     - 0
     - timer at zero, gap open, nothing in flight, no front chain, request
       register free and no other timer event in the pipeline
   * - Delivery
     - 1
     - 0
     - front chain, nothing in flight, chain queue empty and no LINK on
       ``decide_store_chain``

Stage 3 checks the condition of a feed event again on its own entry and does
nothing if it no longer holds. A host command that finds a packet in flight
stays pending.

Line records and answer time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each line keeps the record of its packet from the route decision to the
verdict: feed, ``seq``, end, kind, route, and whether it was ignored (wrong
session, disabled or ended feed). A STORE packet's record moves at its verdict
to a store record that waits for the stored pulse. Verdicts of STORE and DROP
packets, and stored pulses of bad packets, are taken outside the pipeline.

A line holds two route records, oldest first. The parser holds a packet's
last word until its verdict and a packet's payload until its route is known,
so the next packet's header can come before or with the verdict of the packet
ahead. For example, two server answers sent back to back at 25G gave the
route request of the second in the same cycle as the verdict of the first,
which was being cut through. The request is picked first and its record goes
behind the one still waiting for its verdict. A verdict always belongs to the
older record, and a cell answer to the older record whose route is still open.

A non-STORE answer leaves four cycles after stage 0 picks the request. A STORE
decision registers its cell request at the end of stage 3, the store answers
in the next cycle, and the route answer (STORE, or DROP if refused) is
registered from it. In the worst case a request waits two cycles behind an
earlier event of its feed and three more behind the other line's request for
the same feed, and then goes to the store, so its answer leaves 12 cycles
after the request, which is the parser's limit. The checker asserts it.

We rely on the frame gap for two orderings, and the checker asserts both: a
line never has more than two route records, and a line's next verdict comes
after its previous stored packet is placed.

Feed table
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Reset
     - Meaning
   * - ``enabled``, ``ended``, ``learning``, ``end_due``
     - 0
     - Host and session-end state. ``end_due`` is set from a session end
       until its marker is pushed.
   * - ``expected``, ``claim_end``
     - 1
     - First message not yet delivered, end of the range being cut through.
   * - ``in_flight``, ``flight_line``
     - 0
     - A cut-through packet of the feed waits for its verdict.
   * - front chain
     - empty
     - head, tail, cells, end. Starts at or below ``expected``.
   * - held chain
     - empty
     - head, tail, cells, start, end. Lies above a gap.
   * - standby copy
     - empty
     - head, tail, cells, end.
   * - ``gap``, ``gap_end``, ``tries``
     - NONE, 0, 0
     - Gap state, end of the missing range, requests sent.
   * - ``heartbeat_end``
     - 0
     - Highest good heartbeat ``seq`` seen since the last host command or
       session end. While ``end_due`` is set it holds the session end's
       ``seq``.

The gap timers and the pending host commands and lost-gap marks sit beside
the table, so the tick and the register port never write an entry.

Rules as built
~~~~~~~~~~~~~~

The rules are those of the feed handler architecture, sections "Packet
routes" and "Gaps and recovery", made exact as follows.

* Route request. A wrong session drops the packet, counts a mismatch and
  pulses ``mismatch`` in the feed's readback for one cycle. A disabled or
  ended feed drops it and counts ``decide_disabled``. A heartbeat or session
  end is dropped and acted on at its good verdict. A data packet is then a
  duplicate, cut through, or offered to the store, in that order. A CUT needs
  nothing of the feed in flight, no front chain, no standby, ``seq <=
  claim_end < seq + count``, ``cut_ready``, ``fifo_free`` of at least
  ``ceil(length / 8)`` and an empty output queue in this unit, because the
  status does not yet count a command queued here.
* Learning. While learning with nothing in flight, a data packet sets
  ``expected`` and ``claim_end`` to its ``seq`` and then takes the rules
  without the duplicate check. Learning ends at the first rise of
  ``expected`` (good CUT verdict, delivery or lost gap) and in every route
  decision that asks the store for cells. A stored packet is judged at its
  stored pulse against the ``expected`` in force then, so no later header
  may move it. For example, with the output full, [3, +2) learns 3 and is
  stored, and [5, +3) is then stored behind it. Had [5, +3) learned again,
  [3, +2) would have been freed as a duplicate at its end. A cut-through
  packet that ends bad keeps the feed learning only if nothing of the feed
  went to the store while it was in flight.
* Store refusal. The packet is dropped and counts ``decide_no_cells``. If the
  feed had a gap open or the packet lay above ``expected``, and the store
  refused at the quota or for too few free cells (``refuse_quota`` or
  ``refuse_full``), the feed is marked. A refusal that only keeps the reserve
  marks nothing. Once nothing of the feed is in flight and it has no front
  chain, a marked feed with an open gap has the gap declared lost. Without an
  open gap there is no known gap end, so the mark is dropped and the range is
  found later like any other loss.
* Before the store's initialization ends, a packet that would be stored is
  dropped without asking and counts ``decide_no_cells``.
* Stored pulse, in this order: a disabled feed, an ended one with no marker
  due, or a learning one frees the packet. A learning feed has asked the
  store for nothing since its LEARN, so the packet was routed before the
  command, and judged against the old ``expected`` it could form a held
  chain that the next learned header leaves below ``expected``. A
  duplicate is freed. A packet that covers ``expected`` and ends inside the
  range in flight becomes the standby (freed if one exists). A packet inside
  the range in flight that does not cover ``expected`` is freed and counted
  as not adjacent. Then append to the front chain, start of the front chain,
  and above ``expected`` start, prepend to or append to the held chain.
  Prepend is tried before append, so a packet that covers the whole held chain
  and more goes in front of it.
* Join. Whenever a decision leaves a front chain whose end reaches
  ``held_start``, the held chain is linked behind it. This also happens when a
  standby copy becomes the front chain at a bad verdict.
* CUT verdict. Good sets ``expected = claim_end`` and frees the standby, a
  front chain that ends at or below ``claim_end``, and a held chain that ends
  there. A held chain reached by ``claim_end`` becomes the front chain. Bad
  sets ``claim_end = expected`` and makes the standby the front chain, or
  frees it when a front chain exists.
* Heartbeat (good, feed enabled). Every one counts ``decide_heartbeat`` and
  raises ``heartbeat_end`` to its ``seq``. One above ``expected`` widens an
  open gap that has no held chain. A heartbeat that comes while the feed has
  a packet in flight or a front or held chain is not lost: once the feed gets
  there, the gap rule below opens the gap to ``heartbeat_end``. For example,
  with a front chain up to 15 waiting for the output and a heartbeat at 20,
  the delivery of the chain opens the gap ``[15, 20)`` in the same decision.
* Session end (good, feed enabled). The feed is marked ended, so routes
  drop from now on, and ``end_due`` is set with the end's ``seq`` in
  ``heartbeat_end``. When nothing is in flight, there is no front or held
  chain and ``expected`` has reached the end (or the feed is learning), END
  is pushed at once and ``end_due`` cleared. Otherwise the feed drains
  through its ordinary events, which keep every chain: the verdict of the
  packet in flight, deliveries of the front chain and gap timer events. While
  ``end_due`` is set the timer is loaded with 0 wherever it would be loaded,
  an open gap without a held chain runs to the end's ``seq``, and the gap
  rule below also opens an empty gap at the end, so the timer event comes
  next. Such a timer event, or a lost-gap event, sends no request. It
  declares the gap lost when ``expected`` is below ``gap_end``, and otherwise
  pushes END and clears ``end_due``, the gap and ``heartbeat_end``. A learning feed
  owes nothing below the end, so its gap goes straight to END. For example,
  with [3, +2) missing, [5, +2) held and the end at 7, the end's decision
  only reloads the timer, the timer event sends GAP for 3 and 4 and makes
  the held chain the front chain, the delivery sends CHAIN and opens the
  empty gap at 7, and the next timer event sends END. Each of these pushes
  one output command, so no event needs more room than before. Host
  commands wait while ``end_due`` is set, because a command that freed the
  chains and cleared ``heartbeat_end`` would lose the end's ``seq``.
* Gaps. A gap opens when a decision leaves no gap, no front chain and
  nothing in flight, and either a held chain (``gap_end = held_start``) or
  ``heartbeat_end`` above ``expected`` (``gap_end = heartbeat_end``). Stage 2
  compares ``heartbeat_end`` with each value that ``expected`` can take in
  stage 3, so stage 3 only selects a bit. With ``end_due`` set an empty gap
  also opens (see the session end), and it does not count
  ``decide_gap_open``. While a held chain
  exists, ``gap_end`` follows its start. The timer counts only while the feed
  has a gap, nothing in flight and no front chain. A rise of ``expected``
  closes a gap it reaches (``decide_gap_filled``) or puts it back to WAIT with
  ``tries`` cleared and the wait reloaded. ``decide_gap_open`` counts each
  opening, ``decide_request`` each request.
* Timer expiry. WAIT sends attempt 0 and goes to REQUEST. REQUEST sends the
  next attempt while ``tries < REQUEST_TRIES`` and otherwise declares the gap
  lost. With ``REQUEST_TRIES`` of 0 the gap is lost at the end of the wait.
  The request count is ``min(gap_end - expected, REQUEST_MAX)``. With a
  session-end marker due the expiry acts as the session end describes.
* Lost gap. GAP command from ``expected`` for ``gap_end - expected``
  messages, ``expected = claim_end = gap_end``, and a held chain becomes the
  front chain.
* Host commands. One command per feed waits, ``decide_regs_cmd_ready`` is low
  while that feed's command waits, and a NONE command is taken and ignored.
  A command is applied once nothing of the feed is in flight and no
  session-end marker is due.
  ENABLE sets ``enabled`` and clears ``ended`` and leaves the chains.
  DISABLE, SET_EXPECTED and LEARN free all three chains and clear the gap and
  ``heartbeat_end``. ``enabled`` is 0 after reset.

Chain operations and output commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A decision pushes up to three chain operations and two output commands. The
chain queue sends one operation a cycle on a registered port. A chain read
must start two or more cycles after its last LINK, so a delivery waits until
the chain queue is empty and the port does not carry a LINK. The CHAIN
command then reaches the output unit a cycle after stage 3 at the earliest.

Tick
~~~~

The tick is a fractional divider like the engine's: it adds 8 eighths of a
cycle each cycle and ticks when the sum reaches ``tick_period`` (3125 gives
1 µs at 390.625 MHz). A timer loaded with N expires between N - 1 and N ticks
later.

Pipeline model
~~~~~~~~~~~~~~

The Murphi model ``model/gft_feed_pipeline.m`` follows the pipeline cycle by
cycle with one rule firing per cycle. Its inputs each cycle are both lines
(route request, verdict or stored pulse), a store refusal and a timer
expiry. It holds the feed entry, both lines' pending events and records,
stages 1 to 3, the cell request and answer, the chain queue with its port,
the output queue and an output unit that takes commands in order, and the
strategy's next expected message. It has one feed, sequence numbers 0 to 3,
data packets of one or two messages (five shapes), two packets per line, two
cells, one request try, and the stored pulse in the cycle after a STORE
verdict.

It checks:

* ownership: every cell is in exactly one place (free, reserved for a line,
  pending, in a stage, standby, front, held, queued FREE, being read);
* data: a decision errors if the entry was written after its stage 1 read it;
* order: every CUT, CHAIN and GAP starts at the strategy's next message, a
  chain starts at or below its delivery point, and a chain is read at least
  two cycles after its last LINK;
* the table invariants of the checker, and that no message arrives unexpected
  (a verdict without an answered route, an answer nobody asked for, a cell
  answer with no route waiting);
* deadlock: once both lines have sent their packets and everything has
  drained, the model starts over, so any state that can no longer move is
  reported.

It leaves out heartbeats, session ends, learning, host commands, a second
feed, quotas other than a refusal input, and the route answer limit, which
the checker and the testbench check instead.

The model is run from the repository root with::

    mkdir -p build/model
    rumur --threads 2 --colour off --pack-state off \
        --output build/model/gft_feed_pipeline.c model/gft_feed_pipeline.m
    cc -std=gnu11 -O2 -mcx16 -o build/model/gft_feed_pipeline \
        build/model/gft_feed_pipeline.c -lpthread
    build/model/gft_feed_pipeline

With two threads it explores 1,364,233 states in 110 s and finds no error.
Three constants at the top turn a decision off, and each then fails:

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Constant set false
     - Failure
     - Unit test
   * - ``INTERLOCK``
     - Both lines ask for one range in consecutive cycles and the second
       decision reads the entry before the first writes it (after 153
       states).
     - ``test_interlock_offsets``
   * - ``STANDBY_COVERS``
     - A copy inside the range in flight that starts above ``expected``
       becomes the standby, the cut copy ends bad, and the front chain starts
       above ``expected`` (after 89,875 states).
     - ``test_standby_must_cover_expected``
   * - ``DELIVER_LINK_GUARD``
     - None with one feed. The empty chain queue at stage 0 already spaces
       the LINK and the read, so we keep the port check for LINKs queued
       behind other feeds' operations.
     - ``test_front_and_held_chains``

Writing the model also found that a standby copy made the front chain at a bad
verdict must join a held chain it reaches (``test_standby_joins_held``), and
that a bad stored pulse must still close its line's store record.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/feed/unit/decide``) drives both parser lines, the
store, the output unit, the request unit and the register port from small
Python models. The store model owns every cell and fails on a LINK or FREE
of a cell the unit does not own, and on a chain whose length differs from its
cell count. It grants as the store does, keeping the reserve of 12 cells for
a request with ``covers_expected`` set. The output model takes commands in order, reads chains through
the store model's links and checks, per feed, that every CUT, CHAIN and GAP
starts at the strategy's next message and that a chain has no hole. Directed
tests run one event at a time through the unit and through a rule model
(``decide_model.py``) and compare route answers, cell requests with their
``covers_expected`` bit, output commands, requests, event counts and
readback.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Covers
   * - ``test_cut_and_duplicates``
     - Cut-through, duplicates on both lines.
   * - ``test_standby_copy``
     - Standby freed at a good verdict, used at a bad one, no request.
   * - ``test_interlock_offsets``
     - Route requests for one range on both lines at offsets 0 to 4, either
       line first, cut copy good and bad.
   * - ``test_front_and_held_chains``
     - Held chain, front chain from the other line while the output is busy,
       join, no request.
   * - ``test_prepend_append_and_not_adjacent``
     - Held append and prepend, a packet that is not adjacent, a duplicate of
       the held range, a fill that reaches the held chain.
   * - ``test_gap_requests_and_loss``
     - Gap wait, three requests, lost gap, held chain flows.
   * - ``test_gap_filled_by_answer``
     - Server answers with other boundaries fill a gap.
   * - ``test_request_cap``
     - ``REQUEST_MAX`` on the request count.
   * - ``test_store_refusal``
     - Refusal without a gap only drops, refusal with a gap open loses it.
   * - ``test_store_reserve``
     - With 12 cells free, a packet above ``expected`` is refused and the
       packet at ``expected`` is stored through the reserve.
   * - ``test_reserve_refusal_keeps_gap``
     - A packet above an open gap refused for the reserve alone, then the
       fill stored through the reserve. Fails, see the store refusal rule.
   * - ``test_feed_round_robin``
     - Timer events of feeds 7 and 1 wait together behind a request of feed 0
       and are served in the order 1, 7.
   * - ``test_heartbeat_gap``
     - Heartbeat at and above ``expected``, gap widened and lost.
   * - ``test_session_checks``
     - Session mismatch with its pulse, disabled feed.
   * - ``test_session_end``
     - End marker after the gap marker and the held chain, ended feed drops,
       enable again.
   * - ``test_session_end_over_gap``
     - A session end over an open gap with a held chain, no request.
   * - ``test_session_end_drains``
     - A session end with a standby copy used after it, with a packet in
       flight, front and held chains and a loss just below the end while a
       host command waits, and on a learning feed.
   * - ``test_host_commands``
     - Every command with a packet in flight, with a waiting gap and with a
       request out.
   * - ``test_learn``
     - Learning through a bad and a good packet.
   * - ``test_learn_stored``, ``test_learn_refused``,
       ``test_learn_stored_behind_cut``
     - The learned packet stored with the next header before its stored
       pulse, refused by the store, and cut through with a later packet
       stored before it ends bad.
   * - ``test_learn_with_packet_being_stored``
     - A packet routed to the store before a LEARN and stored after it is
       freed.
   * - ``test_standby_must_cover_expected``, ``test_standby_joins_held``
     - The two model findings.
   * - ``test_chains_while_in_flight``
     - Front chain built and grown behind a packet in flight, a second standby
       copy, a bad cut beside a front chain, a cut covering the held chain,
       session ends with a front chain and with a stored packet to come.
   * - ``test_random_traffic``, ``test_random_traffic_tight_store``
     - Three feeds on both lines with loss, bad packets, heartbeats, skew,
       refusals and backpressure on the output and request ports. The store
       ends empty.
   * - ``test_heartbeat_behind_front_chain``
     - A heartbeat while a front chain waits behind a packet in flight opens
       its gap when the chain is delivered, and the answer fills it.
   * - ``test_heartbeat_behind_held_chain``
     - A heartbeat above a held chain and a freed packet that is not
       adjacent. The gap behind the held chain opens once it flows and is
       filled.
   * - ``test_route_before_previous_verdict``
     - A line's route request two cycles before, one cycle before and in the
       same cycle as the verdict of its cut packet, for the same and another
       feed.
