Feed handler models
===================

The route and link rules of the decision unit are checked with a Murphi
model in rumur before the unit's RTL. ``model/gft_feed_routes.m`` follows one
feed at message level: the exchange, both lines, the route point, the verdict
and the link of every copy, the store's cells, the front and held chains, the
gap wait, the request and its answer, the splitter and the strategy.

Route model
-----------

The exchange has four messages (sequence numbers 0 to 3) and splits them into
packets of one or two messages. Every split is a start state, so a run covers
all five. Both lines carry the same packets in order, and the lines interleave
freely, so any skew between them is reached. Each copy can be lost on its line.
A copy that arrives asks for a route at its route point and later ends with a
good or bad verdict. A stored copy is linked in the same step as its good end.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Model item
     - Size or behaviour
   * - Lines
     - Two, each carrying one copy at a time between route point and end.
   * - Store
     - Three cells, one per stored packet, with a reserve of one cell that only
       a packet covering ``expected`` may take. The feed quota is the whole
       store.
   * - Heartbeats
     - On either line at any time, carrying the next sequence number that line
       has been sent. A heartbeat takes effect only at a good end, so a bad
       one is the same as a lost one.
   * - Requests
     - ``REQUEST_MAX`` is 2 messages and ``REQUEST_TRIES`` is 2. A request
       can be lost. A new request replaces one the server has not answered.
   * - Server answers
     - One answer per run (a second configuration allows two). It starts at
       the requested sequence number, holds one message or two but no more
       than the request, arrives on either line and can be lost, bad or late.
   * - Output
     - The output mux and FIFO are free or busy at each route point as the
       environment chooses, which stands for the other feeds.

The decision unit keeps ``expected``, ``claim_end``, the front chain with
``front_end``, the held chain with ``held_start`` and ``held_end``, the standby
copy, the highest heartbeat sequence number, the gap phase and the number of
requests sent. The timers are free to expire at any step in which the gap is
open. The front chain is delivered whole in one step whenever nothing of the
feed is in flight.

The strategy sees a cut-through packet's messages at its good end, because a
bad end cancels them. What the model compares is therefore the stream after
cancelled packets are removed. Chain packets are passed through the splitter's
skip rule, and every message and gap marker is checked against the next
message the strategy should see.

Properties
~~~~~~~~~~

A message that a state does not expect is an error. The model fails on:

* a message delivered twice, or a message after a hole with no gap marker;
* a gap marker that is empty, that does not start at the next message, or
  that covers a message of a good copy the feed had put in a chain or
  delivered;
* a request for an empty range;
* a cell freed twice, or a cell not free and not held by exactly one packet
  (a copy being written, the standby copy, the front chain or the held
  chain);
* ``expected`` moving back, or the strategy and the splitter not at
  ``expected``;
* more than one copy in flight, ``claim_end`` other than the end of the copy
  in flight, or other than ``expected`` with nothing in flight;
* a front chain that does not cover ``expected``, a held chain that is not
  above ``expected`` and the front chain, or a chain with a hole;
* a standby copy that does not cover ``expected`` or lies outside the range
  in flight;
* a good copy that continues the front chain being freed as not adjacent.

The liveness property asks that from every reachable state, a state can be
reached in which every message has been delivered or marked lost, the store is
empty and no gap is waited for. The exchange can go quiet at any step, after
which every later packet and answer is lost and only heartbeats get through,
so the property must hold with the decision unit working alone. It covers
leaked cells and gaps that are never filled or declared. Because a finished
exchange leaves a state with nothing to do, rumur's deadlock check is off for
this model and the liveness property takes its place. Cover statements show
that every link case, the standby copy in each outcome, the reserve, both
ways of declaring a gap, retries, short and late answers and the join of the
chains are all reached.

Results
-------

``make model`` runs the route model with one server answer and with two, next
to the engine's models. The figures were measured with that script on a shared
and busy machine, two threads per run, and the times are those of the
verifier, including the liveness proof. The whole target, with the engine's
models, took 7 minutes 44 seconds.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Run
     - States
     - Time (s)
   * - ``gft_feed_routes_answers_1``
     - 381,340
     - 13
   * - ``gft_feed_routes_answers_2``
     - 908,843
     - 37

A run with heartbeats only after the last packet (``HEARTBEATS`` false) found
no error in 99,797 states.

Findings
--------

Four faults of the route and link rules as first written showed up as
counterexamples. Each fix is in the model, and each case below must be a test
of the feed handler. In the cases every packet holds one message unless its
range says otherwise, ``[s, e)`` is the range of a packet, and A and B are the
lines.

Held chain reached without a front chain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The held chain joined only the front chain. When a cut-through copy ended good
and moved ``expected`` up to ``held_start``, with no front chain, the feed saw
a gap from ``expected`` to ``held_start``, which is empty. After the gap wait
it asked the server for zero messages, and after the last try it gave an empty
gap marker, so the held packets waited for the whole recovery time.

* Stimulus: B loses ``[0,1)``. A's ``[0,1)`` is cut through. B's ``[1,2)``
  arrives while A's copy is in flight, is stored and ends good (it becomes
  the held chain). A's ``[0,1)`` then ends good. Both lines then carry
  ``[2,3)`` and ``[3,4)``.
* Expected: messages 0, 1, 2 and 3 once each, with no request and no gap
  marker.

Fix: when ``expected`` reaches ``held_start`` and there is no front chain, the
held chain becomes the front chain, or is freed when ``held_end`` is not above
``expected`` (the copy in flight, for example a server answer ``[0,2)``,
covered all of it).

Front chain not extended above expected
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only a packet covering ``expected`` could join the front chain. While the
front chain waits for the output, a packet that continues it does not cover
``expected``, and unless it touches the held chain it was freed as not
adjacent. The lines had delivered it, and yet it was asked for again or marked
lost.

* Stimulus: both lines lose ``[0,1)``. A loses ``[1,2)`` and ``[2,3)`` and
  delivers ``[3,4)``, which is held. B's ``[1,2)`` is being stored. The
  server answers the request for ``[0,2)`` with ``[0,1)`` alone, which is
  stored while the output is busy and becomes the front chain. B's ``[1,2)``
  then ends good before the front chain is read, and B's ``[2,3)`` follows
  it.
* Expected: messages 0, 1, 2 and 3 once each, with no gap marker and no
  request after the one for ``[0,2)``.

Fix: a stored packet with ``seq <= front_end < seq + count`` is appended to
the front chain whether or not it covers ``expected``. This is checked before
the held chain's cases.

Standby copy above expected
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A copy that overlaps only the range in flight became the standby copy, and
after a bad end of the copy in flight it became the front chain. With a server
answer, whose boundaries differ from the lines', the standby copy need not
cover ``expected``. The front chain then started above ``expected`` and its
first message went out with no gap marker for those below it.

* Stimulus: both lines lose ``[0,1)``. B's ``[1,2)`` is being stored and
  every later copy is lost. A heartbeat gives 4. The request for ``[0,2)`` is
  answered with ``[0,2)``, which is cut through. B's ``[1,2)`` ends good
  while the answer is in flight. The answer ends bad.
* Expected: the answer's messages are cancelled, and the strategy sees
  message 0 or a gap marker that covers it before message 1.

Fix: a copy that overlaps only the range in flight is the standby copy only
if it covers ``expected`` and no standby copy exists. Otherwise it is freed,
and the gap's request covers it. At a bad end of the copy in flight, the
standby copy becomes the front chain, or is freed if a front chain has formed
in the meantime (a copy that covers ``expected`` and ends past ``claim_end``).

Splitter skip after a bad packet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The splitter skips chain messages below the highest one it has delivered. If
the messages of a cut-through packet that ends bad still count as delivered,
the good copy of the same range that follows from the store is skipped, and
the strategy never sees those messages.

* Stimulus: B's ``[0,1)`` is stored while the output is busy. A's ``[0,1)``
  is cut through and ends bad. A's ``[1,2)`` is stored. B's ``[0,1)`` ends
  good and becomes the front chain, and A's ``[1,2)`` joins it.
* Expected: message 0 with packet bad, then messages 0 and 1.

Fix: the splitter's skip point moves only with messages of packets that end
good, and a packet bad returns it to where it was at the packet's start.

Decisions
---------

These rules were needed to write the model, and the specification and the
decision unit must follow them.

* A copy's route is decided in this order: duplicate (``seq + count <=
  expected``, ``seq + count <= front_end`` with a front chain, or inside
  ``[held_start, held_end)``), cut through, stored, dropped. The range in
  flight never makes a copy a duplicate.
* A stored packet that ends good is linked in this order: the standby case,
  nothing new (freed), covering ``expected`` (starts or extends the front
  chain), continuing the front chain, starting the held chain, appended to the
  held chain, prepended to the held chain, and otherwise freed as not
  adjacent.
* When the front chain reaches ``held_start``, the held chain is joined behind
  it and ``front_end`` becomes the larger of ``front_end`` and ``held_end``.
  With packets of more than two messages the front chain can end past the held
  chain, which the model cannot reach.
* ``held_start`` is the first sequence number of the head packet of the held
  chain. An append never lowers it. A packet that reaches past both ends of
  the held chain (three messages or more, beyond the model) must be prepended,
  with ``held_end`` set to the larger end, so that the chain is read in order.
* A second copy for the standby place is freed. The standby copy is freed when
  the copy in flight ends good.
* A gap exists while the feed has a held chain or a heartbeat above
  ``expected``. It is open, and its timers run, only while the feed also has
  no front chain and nothing in flight. Its end is ``held_start``, or the
  highest heartbeat sequence number when there is no held chain. The range of
  a packet that ends bad never sets the gap's end, because its header may be
  what was damaged.
* The gap wait and the count of requests are kept while a copy in flight or a
  front chain closes the gap for a time. Only progress (a rise of
  ``expected``) restarts the wait and clears the count. A line that keeps
  delivering bad copies of the missing range therefore cannot hold off the
  declaration.
* A request asks for ``[expected, gap end)``, cut to ``REQUEST_MAX`` messages.
  It is never sent for an empty range. A newer request replaces an unanswered
  one, and a late answer is routed like any other packet.
* A gap is declared lost after ``REQUEST_TRIES`` requests without progress, or
  at once when a packet is refused because the store or the feed's quota is
  full while the gap is open. A refusal for the reserve alone declares
  nothing. A declaration gives one gap marker for ``[expected, gap end)``,
  moves ``expected`` and ``claim_end`` there, and makes the held chain the
  front chain.
* A heartbeat changes the feed state only at its good end.

What the model leaves out
-------------------------

* One feed only. The other feeds appear only as a busy output at a route
  point, and the quota equals the store.
* Every packet holds one cell, so packet lengths, cell counts and the reserve
  of one maximum-length packet are counted in packets.
* A stored copy is linked in the same step as its verdict, and a line's next
  route point comes after its previous copy ends. The cycle-by-cycle order of
  route, verdict, stored pulse and chain operations, the interlock and the
  store's own timing belong to the decision pipeline model.
* A chain is delivered and freed in one step, and an output command is carried
  out at once.
* Timer lengths, the line a request uses, line faults, session ends, host
  commands (``LEARN`` among them), a session other than the feed's, and
  packets whose message blocks do not match their length are not modelled.
* Packets of three messages or more are not reached, nor sequence numbers
  above 4 or their 64-bit wrap.
