Protocol models
===============

Two Murphi models check the order protocol of the transmit side with rumur.
``model/gft_protocol.m`` follows whole messages between the strategy, the
transmit path, the retransmit pool and a TCP peer. ``model/gft_pipeline.m``
follows the arm decision clock by clock, with the tables it reads at the arm
and writes at the accept, the commit point, the ACK and the reclaim. Both are
small on purpose: two sessions, a handful of cells, and sequence numbers
counted in cells.

Message protocol model
----------------------

The model has two sessions, four pool cells, a prefetch queue of two cells and
a quota of two cells per session. A message takes one or two cells, and its
template has one or two late fields. The peer window is two cells. Sequence
numbers are kept relative to ``snd_una``, so an ACK that advances it moves
every sequence field of the session down by the same amount.

The strategy arms with any session and template at any time. The refusals
are checked in the order of the interface (BUSY, LINK_FAULT, SESSION,
WINDOW, POOL, QUOTA), and a refusal changes nothing. An accepted arm takes its
cells from the prefetch queue and becomes the waiting order. Late fields and
the commit come in any interleaving with everything else, and the commit point
is the first step at which the commit and every late field have arrived. At
the commit point ``snd_nxt`` advances and the message joins the session list
with its pool copy still unwritten.

An order frame is loaded block by block. Block ``k`` holds late field ``k``
and the block after the last late field holds the terminate. A missing late
field at its block gives LATE_MISS, and a terminate without a commit gives
NO_COMMIT. The strategy can abort before or after the start block. The last
pool write lands with the terminate, and only then is the message eligible for
retransmission.

Retransmission is requested by the RTO (at any time while data is
outstanding), by a duplicate ACK taken as the third one, and by a partial ACK
in recovery. The grant takes the retransmission lock on the first message that
``snd_una`` does not cover. The reclaimer frees a covered message from the
head of a list one cell per step and never takes a locked message. A granted
retransmission that has not started yields to an order and goes back to its
request.

The peer accepts a frame only if it starts at its ``rcv_nxt``, and answers
every frame with a cumulative ACK. Frames and ACKs can be lost. A newer ACK
overtakes an older one, and the engine reads the ACK number and window of the
peer at the moment it processes the ACK.

The model runs in four configurations, because all environment events
together gave more than four million states. Each configuration switches on a
subset of the events through the constants at the top of the file.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Configuration
     - Events switched on
   * - ``retransmit``
     - Frame loss and ACK loss.
   * - ``link_drain``
     - Link faults (aborting the undecided order, cutting a frame on the wire)
       and drain.
   * - ``zero_window``
     - The peer application stalls so the window closes, and ACK loss, which
       includes a lost window update.
   * - ``freeze``
     - Drain and freeze, each followed by remove and a new connection in the
       slot.

Every configuration checks the same properties:

* every cell is in exactly one place (free list, prefetch queue, reservation,
  session list or reclaimer), so none is lost or duplicated;
* the free count and the cell count of each session equal the cells they
  summarize, and no session exceeds its quota;
* at most one order is undecided, and committed plus reserved data fit the
  window the peer advertised;
* an aborted order never advances ``snd_nxt``;
* the peer receives exactly the committed messages, in order, with no gap or
  duplicate (a ghost log of committed messages is compared at every frame the
  peer accepts);
* a retransmission reads a message that is still in its session list and
  fully written, and runs under its lock;
* from every reachable state, a state is reachable in which every committed
  message has reached the peer, every cell is back in the pool, and every
  active session sees the full peer window (rumur liveness).

A message that a state does not expect is an explicit error: an ACK beyond
``snd_nxt`` or behind ``snd_una``, a frame that overlaps ``rcv_nxt`` without
starting at it, a frame beyond the advertised window, a pool write or a
retransmission for a message not in its list, an acknowledged message that was
never written, and a drained session with undelivered messages. Deadlock
detection runs in rumur's default (stuttering) mode. Cover statements show that
every refusal, every abort outcome, a yield, an ACK covering a message under
retransmission, a partial ACK, a fast retransmission, a committed frame cut by
a link fault, a drain or freeze with a committed order waiting, and a closed
window whose update was lost are all reached. A cover that belongs to an event
a configuration switches off is written so that it is met trivially there.

Arm pipeline model
------------------

Each firing of the single rule ``clock`` is one clock cycle, and its
parameters are that cycle's inputs: an arm (session and length), a strategy
command on the undecided order (commit point or abort), a frame event (start
block load or frame end) and an ACK. Every register and table updates at the
end of the cycle from the values it held during the cycle. The model has two
sessions, six cells, messages of one or two cells, a prefetch queue of four
cells (twice the longest message, as in the architecture), a quota of three
cells and a window of two cells. Cells are counted in each place they can be.

The arm is registered at the end of cycle ``t`` with the session summaries:
window room, quota room and free count. The decision in ``t+1`` uses only
those registered values, except BUSY, which looks at the order registers
themselves. An accept reserves the cells from the prefetch queue and adds them
to the session count. The commit point writes ``snd_nxt`` and appends the
message to the session list. An abort, or a frame that ends before its commit,
releases the cells. The ACK path writes ``snd_una``, and the reclaimer takes an
acknowledged message from a list head and frees one cell per cycle. The
prefetch queue refills one cell per cycle from the free list.

The model checks that the registered summaries are never ahead of the tables
at the decision (an arm may be refused on a stale value, never accepted on
one), that the prefetch queue always holds the cells an accept reserves, that
the tables equal the cells they count, that no cell is lost, that no session
exceeds its window or quota, and, by liveness, that every cell can return to
the pool.

What the models leave out
-------------------------

* The protocol model counts cells instead of naming them, so a cell that is
  reused while another owner still holds it shows up only through the session
  list checks. Cell identity at eight cells is left to the formal proof of the
  pool.
* The protocol model does not count duplicate ACKs. Any duplicate ACK may be
  taken as the third one, which only adds behaviour.
* The recovery point is taken as the current ``snd_nxt``, not the value at
  the entry to recovery. This can only add retransmissions.
* Late fields come in template order, and the timing of the prefetch refill is
  left to the pipeline model (the protocol model refills at once).
* A window probe is sent and answered in one step, and the link only fails
  while a frame or an order is in progress.
* The peer never retracts the right edge of its window. Sequence wrap past
  2^32, template contents, checksums, the arbiter's wait bounds, the persist
  and RTO backoff, and the expiry limits are not modelled.
* The pipeline model has no retransmissions and no link faults, and its peer
  window is fixed.
* After a committed frame is cut, the protocol model retransmits the
  session's first unacknowledged message, as the plan did. The design now
  sends the cut message itself and sends nothing for an uncommitted cut
  order. That choice is covered by the pool and arbiter unit tests and the
  top-level test of the cut recovery, not by the model.

Running the models
------------------

``make model`` runs ``model/run_models.sh build/model``, which generates each
model's verifier with rumur, compiles it with ``cc -O2 -mcx16``, runs it on
two threads, and fails if a run exits non-zero, does not end, or lacks
rumur's ``No error found`` line. ``MODEL_THREADS`` and ``MODEL_TIME_LIMIT``
(seconds per run, 600 by default) change the defaults. The target is not part
of CI.

The figures below were measured with the script that ``make model`` runs, on
a shared and busy machine, two threads per run. Times are those of the
verifier and include the liveness proof. With generation and compilation the
whole target took six and a half minutes.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Run
     - States
     - Time (s)
   * - ``gft_protocol_retransmit``
     - 204,955
     - 28
   * - ``gft_protocol_link_drain``
     - 354,208
     - 50
   * - ``gft_protocol_zero_window``
     - 1,683,342
     - 198
   * - ``gft_protocol_freeze``
     - 269,899
     - 26
   * - ``gft_pipeline``
     - 27,019
     - 20

Findings
--------

Two faults of the plan showed up while the pipeline model was written. Both
are fixed in the model and need the same fix in the RTL.

The window room was registered from ``snd_nxt`` alone. The plan argues that
one-cycle-old summaries are exact for everything an arm reserves, but the
window is only consumed at the commit point, not at the accept. The interface
lets an arm in the cycle of the previous order's commit point through BUSY, so
that arm is decided on a window that does not yet hold the previous message.
In the model, a two-cell order fills a two-cell window, a one-cell arm of the
same session in its commit cycle is accepted, and the window is exceeded by
one cell. The fix takes the undecided order's length off the window room at
the summary mux.

The plan returns an aborted order's cells to the free list and leaves the
prefetch refill rate open. At one cell per cycle, arms and aborts at the
highest rate drain the prefetch queue while the free count still shows the
cells, and an accept then finds too few prefetched cells. At full size (eight
entries, four-cell messages, an accept every two cycles) this happens at the
fourth accept. The fix hands released cells back to the prefetch queue first.

A copy of the protocol model with the retransmission lock ignored by the
reclaimer fails with "retransmission of a message no longer in its session
list". A copy in which a committed frame cut by a link fault does not finish
its pool copy fails with "retransmission granted before the last pool write".
A copy without the persist probe, in the ``zero_window`` configuration, fails
the liveness property "a closed peer window reopens". These copies were run to show that the checks catch the cases of the design
review and are not part of ``make model``.

Decisions
---------

These choices were made for the models and belong in the interface
specification.

* The window check of an arm counts the length of the session's undecided
  order, so the window room is ``snd_una + snd_wnd - snd_nxt`` less that
  length.
* A cell reserved by an accept counts against its session's quota and cell
  count (``SNAP_CELLS``) from the accept, and is not counted in ``POOL_FREE``.
* ``POOL_FREE`` counts the cells in the free list and the prefetch queue.
* Cells released by an abort go back to the prefetch queue up to its depth,
  and the rest go to the free list.
* A cell being reclaimed stays counted against its session until it is back
  in the free list, so both counts change one cell per cycle.
* The reclaimer never takes a message whose retransmission lock is held, and
  the lock is held from the grant until the frame ends, is flushed or is cut by
  a fault.
* A retransmission sends the first message of the list that ``snd_una`` does
  not cover, and only once its last pool write is done.
* A committed frame cut by a link fault is requested for retransmission as
  soon as its muted run ends, without waiting for the RTO.
* Drain and freeze abort only an order before its commit point. A committed
  order waiting for its start block is sent, and the session is not DRAINED
  until that message is acknowledged.
