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

The top level ``gft_feed_decide`` only connects three parts, each small
enough to be laid out alone. ``gft_feed_decide_events`` holds the pending
events, the line queues, stage 0, the cell answers, the host commands, the
output and chain queues and the output registers. ``gft_feed_decide_pipe``
holds stages 1 to 3 and the feed table, of which it shows stage 0 and the
readback only the flags, ``tries``, ``expected`` and ``gap_end`` of each feed.
``gft_feed_decide_timers`` holds the microsecond tick and the gap timers. Both
queues are a small multi-push queue (``gft_feed_decide_queue``). The types
are in ``gft_feed_decide_pkg``.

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
     - Reads the feed's table entry through an 8:1 mux, or takes the entry
       that stage 3 is writing for the same feed, and adds ``seq`` and
       ``count`` of a route request. Both results are registered.
   * - 2
     - Runs 30 compares, of the event's ``seq`` and end against the entry's
       ``expected``, ``claim_end``, chain ends, ``gap_end`` and
       ``heartbeat_end``, and of ``heartbeat_end`` against the entry's other
       ends. It also takes the difference ``gap_end - expected``. Only the
       compare bits and the difference are registered.
   * - 3
     - Applies the rules on those bits, writes the whole entry back and
       drives the results into their output registers and queues.

Stage 0 does not pick an event for a feed that stage 1 carries. An event
picked while its feed is in stage 2 reaches stage 1 while the older event is
in stage 3, and stage 1 then registers the entry that stage 3 is about to
write (``next_state``) instead of the table's. This bypass ends in the stage 2
register, so it adds one 2:1 mux behind the rules of stage 3 and nothing in
front of the 64-bit compares. A bypass straight into the compares would not
fit the cycle. The gap timer's zero flag is taken the same way when stage 3
loads the timer of the feed in stage 1. Two decisions on one feed are
therefore at least two cycles apart, and decisions on different feeds follow
each other every cycle.

A feed event (host command, lost gap, timer, delivery) also waits while a
feed event of its feed is in stage 2 or 3, because its pending mark clears
only at stage 3 and it would otherwise be picked twice. It may follow a line
event of its feed two cycles behind, like any other event.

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

A delivery needs an idle chain queue, and every stored pulse pushes a LINK
or FREE into it, so stored pulses wait while any feed has a front chain to
deliver (nothing in flight and room in the output queue). Without this hold,
stored pulses coming every five cycles or so on both lines would keep the
chain queue busy, and the front chain would grow while its delivery was
never picked. The delivery itself waits until no event in stages 1 to 3 may
push a chain operation, so that stage 3 finds the queue still idle.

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
     - 0
     - 3
     - its route was CUT, or a good heartbeat or session end
   * - Stored pulse
     - 0
     - 2
     - good, at the head of its line's store records, and no delivery
       waiting
   * - Host command
     - 0
     - 3
     - nothing of the feed in flight, no session-end marker due and no flush
       of the feed waiting for its answer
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
     - front chain, nothing in flight, chain queue empty, no LINK on
       ``decide_store_chain`` and no chain operation reserved by stages 1
       to 3

Stage 3 checks the condition of a feed event again on its own entry and does
nothing if it no longer holds, because a line event two cycles ahead may have
changed the entry after stage 0 looked at it. A host command that finds a
packet in flight or a session-end marker due stays pending, and so does a
lost mark whose gap is still there but closed for a time by a packet in
flight or a front chain.

Line queues and answer time
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each line keeps the record of its packet from the route decision to the
verdict: feed, ``seq``, end, kind, route, whether it was ignored (wrong
session, disabled or ended feed), whether a LEARN of its feed was applied
after its route, and the verdict with its good bit once it has come.
Verdicts of STORE packets, of dropped data packets, of ignored packets and of
bad heartbeats and session ends, and stored pulses of bad packets, are taken
outside the pipeline. So a packet counted at its route never reaches a verdict
decision.

A line holds two route records, oldest first. The parser holds a packet's
last word until its verdict and a packet's payload until its route is known,
so the next packet's header can come before or with the verdict of the packet
ahead. For example, two server answers sent back to back at 25G gave the
route request of the second in the same cycle as the verdict of the first,
which was being cut through. The request is picked first and its record goes
behind the one still waiting for its verdict. A cell answer belongs to the
older record whose route is still open, and a verdict to the older record
that has no verdict yet. The head record leaves when its verdict is taken.

A STORE packet's verdict also opens a store record at once, with the packet's
feed and range. Each line keeps four store records in order. A stored pulse
is written into the oldest record still waiting for one, which can be the
record its verdict opens in the same cycle, and the head record leaves when
its pulse is taken. So a verdict or stored pulse can come while the line's
previous one still waits, and nothing is written over.

A non-STORE answer leaves four cycles after stage 0 picks the request. A STORE
decision registers its cell request at the end of stage 3, the store answers
in the next cycle, and the route answer (STORE, or DROP if refused) is
registered from it, six cycles after the pick. A request waits at most one
cycle behind a decision of its feed in stage 1 and two more behind the other
line's request for the same feed, so its answer leaves at most 10 cycles
after the request, two inside the parser's limit of 12. The checker asserts
10.

We rely on the frame gap for two limits, and the checker asserts both: a line
never has more than two route records, and a STORE verdict never finds its
line's four store records full. The next section gives the budget behind the
second.

Event rate and queue depth
~~~~~~~~~~~~~~~~~~~~~~~~~~

The shortest feed packet is a heartbeat frame of 66 bytes (68 with one empty
message). With preamble and the average gap of 12 bytes it takes 86 bytes of
the line, which is 10.75 cycles at 25G and 26.9 cycles at 10G. Gaps
shortened by the deficit idle count bring two frames of one line about 10.4
cycles apart at 25G, while the average stays at 10.75.

The worst load is one feed that carries every packet on both lines, with
short skew so that both copies of a range reach the unit. Each copy then
needs at most two decisions: its route request, and either its verdict
(CUT, heartbeat or session end) or its good stored pulse. On top of that the
feed can need one delivery per packet time, since a delivery needs a front
chain that covers ``expected`` and a new range comes only once a packet time.
Timers, lost marks and host commands only come with loss or from the host.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Figure, one feed on both lines
     - 25G
     - 10G
   * - Packet time of the shortest packet
     - 10.75 cycles
     - 26.9 cycles
   * - Decisions needed per packet time, at most
     - 5
     - 5
   * - Decisions the feed can get per packet time, one every two cycles
     - 5.4
     - 13.4

With three cycles between decisions on one feed, the feed would get 3.6
decisions per packet time at 25G, fewer than the four line events alone, and
no depth of queue would hold.

The store records set the depth. A record lives from its STORE verdict until
its stored pulse's decision leaves stage 3. The pulse comes 1 to 5 cycles
after the verdict, while the writer's last RAM word waits for its slot. It
then waits at stage 0 behind at most both lines' route requests, a verdict
and the other line's stored pulse (two cycles each) and one delivery, which
holds it until the chain queue has drained its eight operations (about 12
cycles), and takes three cycles in the pipeline: about 28 cycles in all. A
line's verdicts come one per packet time but can come two within three
cycles after a late route answer, so at most three records live at once,
and four leave one for the pair. The longest wait needs all of these at once
on one line. The line-rate unit tests (below) run these patterns with skews
of -60 to 60 cycles and the checker's ``a_store_room`` on.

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
  pulses ``mismatch`` in the feed's readback for one cycle. A disabled feed
  drops it and counts ``decide_disabled``, and so does an ended one, except
  for a data packet that ends at or below the end while its marker is due
  (see the session end). A heartbeat or session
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
  found later like any other loss. The mark belongs to the gap it was set
  for, so every decision that ends that gap drops it: a fill that closes it,
  its declaration as lost, the session-end marker and a DISABLE,
  SET_EXPECTED or LEARN. A gap that opens later waits and is requested like
  any other. A refusal while the gap below a session end is open declares
  that gap lost in the same way, and a lost-gap event that finds only the
  empty gap at the end (see the session end) declares nothing. For example, with the gap ``[5, 10)`` marked and then filled by
  a cut-through copy, the delivery of the held chain behind it opens
  ``[12, 30)`` up to a heartbeat, and that gap waits ``GAP_WAIT``. The refusal's
  answer comes two cycles after its route decision, while a decision that
  ends the gap can already be in stage 3, so in that cycle the end wins.
* Before the store's initialization ends, a packet that would be stored is
  dropped without asking and counts ``decide_no_cells``.
* Stored pulse, in this order: a packet routed to the store before a LEARN
  is freed with no count. A packet of a disabled feed or of an ended one is
  freed and counts ``decide_disabled``, unless the marker is still due and
  the packet ends at or below the end. An
  applied LEARN marks every route record and store record of its feed, and
  the stored pulse in stage 3 reads the mark of its line's head store
  record. We cannot use the learning bit here, because a learned packet that
  is stored ends learning at its route. For example, with [12, +2) routed
  to the store before LEARN and the learned [10, +2) stored after it, the
  later stored pulse of [12, +2) would otherwise be judged against the
  learned ``expected`` of 10 and delivered. A duplicate is freed. A packet
  that covers ``expected`` and ends inside the range in flight becomes the
  standby (freed if one exists). A packet inside the range in flight that
  does not cover ``expected`` is freed and counted as not adjacent. Then append to the front chain, start of the front chain,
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
* Session end (good, feed enabled). The feed is marked ended and ``end_due``
  is set, with the end's ``seq`` in ``heartbeat_end``. Until the marker is
  sent, the feed still takes data packets that end at or below the end, from
  either line or the server, and takes them by the ordinary routes. Packets
  that reach past the end, heartbeats and a second session end are dropped
  (``decide_disabled``). The readback's ``enabled`` bit stays 1 while the
  marker is due and reads 0 from the marker until the next ENABLE.

  The messages missing below the end form a gap that follows the gap rules
  below. The end's decision lets an open gap run to the end, or to the held
  chain's start, and leaves its state, its tries and its running wait alone.
  A feed that has nothing in flight and no front chain but misses messages
  below the end opens the gap in the end's own decision and waits
  ``GAP_WAIT``. Otherwise the gap opens once the packet in flight or the
  front chain has gone, as it would for a heartbeat. Once nothing below the
  end is missing, an empty gap at the end opens with the timer loaded with
  0, and the timer event that follows pushes END and clears ``end_due``, the
  gap and ``heartbeat_end``. The verdict itself never pushes END, so it
  needs no room in the output queue and never holds up its line's later
  records while other feeds' chains fill that queue.

  For example, with messages 1 and 2 delivered, [3, +2) missing, [5, +2)
  held and the end at 7, the end's decision leaves the gap [3, 5) waiting.
  If line B's copy of [3, +2) comes, it is cut through, the held chain
  becomes the front chain and is delivered, the empty gap at 7 opens and the
  next timer event sends END. If no copy comes, the gap is requested
  ``REQUEST_TRIES`` times and declared lost (GAP for 3 and 4), the held chain
  is delivered and END follows in the same way.

  A learning feed owes nothing below the end, so its gap is empty at once
  and it sends END alone. While it has nothing in flight it takes no data
  packet after the end, because that packet would only be learned. With its
  learned packet in flight it takes the packets behind it, and a packet
  routed to the store ends learning as usual, so the feed may owe messages
  below the end after all. The end's decision therefore leaves the running
  wait of such a feed's open gap alone. Host commands wait while ``end_due``
  is set, through all of the gap's waits and requests, because a command
  that freed the chains and cleared ``heartbeat_end`` would lose the end's
  ``seq``. A packet routed to the store before the end is judged at its
  stored pulse in the same way, so one that reaches past the end is freed
  and leaves the gap below the end open, and one stored after the marker is
  freed. Both count ``decide_disabled``.

  The checker asserts that END is pushed only with nothing of the feed in
  flight, no front or held chain and, unless the feed is learning,
  ``expected`` at or above the end, that a data packet of an ended feed is
  taken only while its marker is due and up to the end, and that a gap below
  the end is loaded with ``GAP_WAIT`` or ``REQUEST_WAIT`` until it is empty.
* Heartbeat or session end routed before the feed was disabled or ended. A
  good one whose verdict finds the feed disabled or ended is dropped there and
  counts ``decide_disabled``. For example, line B's copy of a session end
  routed while line A's end still waits for its verdict is judged after it,
  on an ended feed.
* Gaps. A gap opens when a decision leaves no gap, no front chain and
  nothing in flight, and either a held chain (``gap_end = held_start``) or
  ``heartbeat_end`` above ``expected`` (``gap_end = heartbeat_end``). Stage 2
  compares ``heartbeat_end`` with each value that ``expected`` can take in
  stage 3, so stage 3 only selects a bit. With ``end_due`` set an empty gap
  also opens once nothing below the end is missing (see the session end). It
  does not count ``decide_gap_open``, and it is the only gap whose timer is
  loaded with 0. While a held chain exists, ``gap_end`` follows its start.
  The timer counts only while the feed has a gap, nothing in flight and no
  front chain. A rise of ``expected``
  closes a gap it reaches (``decide_gap_filled``) or puts it back to WAIT with
  ``tries`` cleared and the wait reloaded. ``decide_gap_open`` counts each
  opening, ``decide_request`` each request.
* Timer expiry. WAIT sends attempt 0 and goes to REQUEST. REQUEST sends the
  next attempt while ``tries < REQUEST_TRIES`` and otherwise declares the gap
  lost. With ``REQUEST_TRIES`` of 0 the gap is lost at the end of the wait.
  The request count is ``min(gap_end - expected, REQUEST_MAX)``. A gap
  below a session end expires in the same way. Only the expiry of the empty
  gap at the end (no held chain, and ``gap_end`` at or below ``expected`` or
  the feed learning) pushes END instead and sends no request.
* Lost gap. GAP command from ``expected`` for ``gap_end - expected``
  messages, ``expected = claim_end = gap_end``, and a held chain becomes the
  front chain.
* Host commands. ``decide_regs_cmd_ready`` is always high, so every command
  is taken in the cycle it comes, and a NONE command is taken and ignored.
  Each feed has a current record, which goes through the pipeline, and a
  waiting record, into which every command of the feed is merged as if it
  were applied right after the ones before it. The waiting record becomes
  the current one in the cycle after the current one is done, so the
  commands of a feed are applied in order, and a command never waits at the
  port for the output unit. ``COMMAND_PENDING`` is set while either record
  holds a command. A record is a set of bits: flush (free all three chains,
  clear the gap and ``heartbeat_end``, flush the output unit), enable on or
  off, clear the end, set ``expected`` to the record's value, learning on or
  off, and the LEARN mark of packets still being stored (see the stored
  pulse above). ENABLE sets enable on and the end clear, and leaves the
  chains. DISABLE sets flush and enable off, SET_EXPECTED sets flush, the
  value and learning off, and LEARN sets flush, learning on and the mark,
  which a later SET_EXPECTED in the record leaves set. A record is applied
  once nothing of the feed is in flight and no session-end marker is due.
  ``enabled`` is 0 after reset.
* Flush. The pipeline counts, per feed, the CHAIN and GAP commands in the
  output queue (pushed at stage 3, less those the output unit takes), and the
  flush carries the count of the cycle it leaves in. The record stays
  current, and is not picked again, until ``out_decide_flush_done`` answers
  for its feed. A record whose first flushing command is a DISABLE goes
  through the pipeline twice. The first pass applies only the DISABLE and its
  flush, so the feed takes no packet until the output has answered. The
  second pass applies the rest of the record, with ``expected`` and
  ``claim_end`` set to the resume point of ``out_decide_resume`` when the
  output sends one and no later SET_EXPECTED in the record gives its own
  value. We move ``expected`` back only after DISABLE, because SET_EXPECTED
  and LEARN set their own. For example, while a DISABLE waits for its flush
  answer, ENABLE and SET_EXPECTED 500 are merged into one waiting record and
  applied together once the DISABLE is done. DISABLE and ENABLE merged into
  one record run the second pass with the resume point and enable the feed
  only then. A DISABLE merged behind an earlier SET_EXPECTED or LEARN of the
  same record finds nothing of the feed left in the output after that
  command's flush, so its resume point is not needed.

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
(route request or verdict), a stored pulse of each line, a store refusal and
a timer expiry. It holds the feed entry, both lines' route records and store
records (two a line), stages 1 to 3 with the bypass from stage 3 to stage 1,
the cell request and answer, the chain queue with its port, the output queue
and an output unit that takes commands in order, and the strategy's next
expected message. It has one feed, sequence numbers 0 to 3, data packets of
one or two messages, two packets per line, two cells and one request try.

It runs in three configurations, because one with everything takes more
than five minutes:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Run
     - Environment
   * - ``late``
     - A stored pulse comes in any cycle after its verdict, also after the
       line's next verdict. Three request shapes, (0,1), (2,2) and (0,2),
       and no store refusal.
   * - ``refusals``
     - A stored pulse comes in the cycle after its verdict. The same three
       shapes, and the store may refuse any cell request.
   * - ``shapes``
     - A stored pulse comes in the cycle after its verdict. All five request
       shapes (also (1,1) and (1,2)) and no store refusal.

It checks:

* ownership: every cell is in exactly one place (free, reserved for a line,
  in a store record, in a stage, standby, front, held, queued FREE, being
  read);
* data: a decision errors if the entry was written after its stage 1 read it
  and the bypass did not give it the new entry;
* order: every CUT, CHAIN and GAP starts at the strategy's next message, a
  chain starts at or below its delivery point, and a chain is read at least
  two cycles after its last LINK;
* the table invariants of the checker, and that no message arrives unexpected
  (a verdict without an answered route, an answer nobody asked for, a cell
  answer with no route waiting, a stored pulse without its verdict);
* deadlock: once both lines have sent their packets and everything has
  drained, the model starts over, so any state that can no longer move is
  reported.

It leaves out heartbeats, session ends, learning, host commands, a second
feed, quotas other than a refusal input, the route answer limit, a line's
second route record, and the line rate itself. A line asks for its next
route only after its previous verdict has been taken, and sends a verdict
only while its store records have room, so the model shows that the queues
keep order and ownership, while the depth they need at the line rate comes
from the budget above and the checker. ``make model`` runs all three
configurations.

Each run finds no error:

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Run
     - States
     - Time, two threads
   * - ``late``
     - 662,506
     - 283 s
   * - ``refusals``
     - 196,769
     - 94 s
   * - ``shapes``
     - 1,164,696
     - 727 s, run again alone after ``make model`` stopped it at its limit
       of 600 s on a machine with a load of about 25 on eight cores

The constant ``BYPASS`` at the top of the model turns the bypass off while
stage 0 still lets decisions on one feed come two cycles apart. The
``refusals`` configuration then stops after 150 states with ``decision read
stale feed state``, where both lines ask for routes of the feed two cycles
apart.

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
starts at the strategy's next message and that a chain has no hole. On a
flush it frees the feed's chains being read at once and the counted queued
commands as it takes them, and answers after ``flush_delay`` cycles. Directed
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
       fill stored through the reserve.
   * - ``test_refusal_meets_cut_fill``, ``test_refusal_meets_stored_fill``
     - A packet above an open gap refused at the quota, with a fill of the
       gap routed -3 to 11 cycles after it and cut through, or -10 to 9
       cycles after it and stored, so that it is the front chain at once.
       The lost event reaches stage 3 before the fill, two or three cycles
       behind the fill's route or stored pulse, and after its verdict or
       delivery. The rule model takes both packets in the order stage 3
       decided them and gives the gap marker, which is the whole gap or what
       the fill left of it.
   * - ``test_feed_round_robin``
     - Timer events of feeds 7 and 1 wait together behind a request of feed 0
       and are served in the order 1, 7.
   * - ``test_heartbeat_gap``
     - Heartbeat at and above ``expected``, gap widened and lost.
   * - ``test_session_checks``
     - Session mismatch with its pulse, disabled feed.
   * - ``test_session_end``
     - A session end over a gap below a held chain: three requests, the gap
       marker, the held chain and the end marker, then the ended feed drops
       and is enabled again.
   * - ``test_session_end_behind_full_output``
     - A session end whose verdict comes while four feeds' chains fill the
       output queue, followed on its line by three heartbeats: no record is
       lost, and the marker follows once the output takes commands.
   * - ``test_ended_feed_readback``
     - An ended feed reads ended and not enabled once its marker is sent,
       also after DISABLE, and enabled once ENABLE has cleared the end.
   * - ``test_session_end_over_gap``
     - A session end over a waiting gap with a held chain keeps the wait,
       and the gap is requested three times and declared lost before the
       held chain and the marker.
   * - ``test_session_end_drains``
     - A session end with a standby copy used after it, with a packet in
       flight, front and held chains and a loss just below the end, whose two
       gaps are requested and declared lost while a host command waits, and
       on a learning feed.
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
       session ends with a front chain and with a stored packet to come,
       whose gaps are requested and declared lost.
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
   * - ``test_line_rate_short_packets_25g``, ``test_line_rate_short_packets_10g``
     - One feed on both lines at the line rate with frames back to back,
       packets of one message of 0 to 40 bytes or of one to seven messages
       of 40 bytes, line B -60 to 60 cycles behind line A. Each line's
       parser is modelled: route request after the count beat, words one a
       cycle behind the answer and the packet ahead, verdict with the last
       word, stored pulse one to four cycles later. Every message comes out
       once with no gap marker, and the store ends empty.
   * - ``test_line_rate_damaged_cut_copy``
     - The same at 25G, where line A's cut copy of a range ends bad with line
       B's copy one cycle behind, and more of line A's copies end bad among
       the short packets that follow.
   * - ``test_host_command_flushes_output``
     - SET_EXPECTED and DISABLE with three CHAIN commands of the feed waiting
       in the output queue: the flush counts three, the command stays pending
       until the output answers, the three chains are freed unread, and
       DISABLE moves ``expected`` back to the first chain's ``seq``.
   * - ``test_host_command_flushes_gap``
     - A lost gap's GAP command and the CHAIN of the held chain behind it
       wait in the output queue at SET_EXPECTED: the flush counts both and
       neither reaches the strategy.
   * - ``test_end_copies_below_taken``
     - Line B's copies below a session end on line A, one stored above the
       gap and one cut through, with no request and no gap marker. B's copy
       of the end is dropped.
   * - ``test_end_straddling_copies_dropped``
     - Copies past the end, a heartbeat and a second end dropped while the
       marker is due, the gap left as it was, then filled.
   * - ``test_end_gap_waits_then_requests``
     - The gap below an end waits ``GAP_WAIT`` and is requested. The
       server's answer is followed by the marker, and with no answer the
       requests come ``REQUEST_WAIT`` apart before the gap marker.
   * - ``test_end_empty_gap_marker``
     - The empty gap at the end gives its marker within a few cycles of the
       fill. A copy in flight at the end's verdict leaves a gap that waits
       the whole ``GAP_WAIT``.
   * - ``test_end_over_request_gap``
     - An end over a gap whose first request is out keeps ``tries`` and the
       running ``REQUEST_WAIT``, with a held chain and with a heartbeat.
   * - ``test_end_refusal_marks``
     - A refusal below the end loses the end's gap at once. A mark held back
       by a full output finds the empty gap at the end and sends no gap
       marker.
   * - ``test_end_learning_feed``
     - A learning feed's marker alone and at once, and a learning feed that
       takes line B's copy behind its learned packet in flight.
   * - ``test_end_command_waits_for_recovery``
     - SET_EXPECTED stays pending through the waits, requests, a partial
       answer and the loss of the end's gap, and is applied after the
       marker.
   * - ``test_end_copy_routed_before_end_verdict``
     - A second session end routed before the first end's verdict and judged
       0 to 8 cycles after it, or asked for 2 cycles before to 6 after it, on
       either line: one marker, ``decide_disabled`` +1.
   * - ``test_heartbeat_routed_before_end_verdict``
     - The same with a heartbeat judged 3 cycles before to 8 after the end:
       ``decide_heartbeat`` +1 ahead of the end and ``decide_disabled`` +1
       behind it, then the heartbeat line's own end copy counts
       ``decide_disabled``.
   * - ``test_routed_before_disable``
     - A heartbeat and a session end routed before DISABLE and judged after
       it count ``decide_disabled`` once, and the end sends no marker.
   * - ``test_stored_after_end_marker``, ``test_stored_past_end_while_marker_due``,
       ``test_stored_while_disabled``
     - A packet routed to the store before the end or DISABLE and stored
       after the marker, past the end while the marker is due, or while
       disabled: ``decide_disabled`` +1 if good, +0 if bad, and judged as
       usual once ENABLE is applied. The gap below the end stays open until
       it is filled.
