Goldfield-TOE design
====================

Goldfield-TOE is one port of order-entry TCP in a single 390.625 MHz clock
domain. At 25G the gearbox takes or delivers one 66-bit block every cycle, and
at 10G it does so on two cycles in five. We keep 32 established sessions, build
order frames from templates and per-session header images, and hold every
committed message in a 64 KiB retransmit pool until the peer acknowledges it.

The transmit side is built for latency. When the strategy arms a frame, the
start block goes out in the next block slot while the strategy is still
deciding. The TCP checksum is written early against a declared sum for the late
fields, and a 16-bit compensation field near the end of the message absorbs the
difference. An aborted frame ends in an error block, so no receiver accepts it,
and it never touches sequence state.

Block diagram
-------------

::

   strategy --arm/late/commit/abort--> gft_tcp_tx --> gft_tx_arb --> gft_tx_frame --> gft_mac_tx --> gft_pcs_tx --> gearbox TX
                                          |    ^                       ^   ^    ^
                                          v    |                       |   |    +-- template RAM, header image RAM
                                     gft_tx_pool ----------------------+   |
   host <--AXIS-- gft_slowpath <-----------------------------------------+--+ (host frames to send)
                      ^
   gearbox RX --> gft_pcs_rx --> gft_mac_rx --> gft_tcp_rx --> gft_rx_buffer --AXIS--> strategy
   AXI4-Lite <--> gft_regs <--> gft_session_table (contexts, activation, teardown)

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Unit
     - Job
     - State and RAM
   * - ``gft_pcs_tx``
     - Clause 49 encoder and transmit state machine, scrambler, output
       register loaded only in request cycles
     - scrambler state
   * - ``gft_mac_tx``
     - start character, CRC-32 at 8 bytes per cycle, FCS and terminate, gap
       rule, error block, fault signaling
     - CRC state, gap count
   * - ``gft_tx_frame``
     - frame builder for orders, retransmissions, pure ACKs and host frames:
       templates (``gft_tx_template``), header images and checksums
       (``gft_tx_header``), late banks (``gft_tx_late``), payload fetch
       (``gft_tx_fetch``), pre-blocks (``gft_tx_block``), pool copy
       (``gft_tx_pool_copy``), and start selection, pre-block FIFO and the
       merge (``gft_tx_frame_control``)
     - header image RAM, template RAM
   * - ``gft_tcp_tx``
     - strategy port, arm decision, commit point and ``snd_nxt``
       (``gft_tcp_tx_arm``), RTO, probes, fast retransmit and ACK scheduling
       (``gft_tcp_tx_timer``), window room, ACK numbers and busy sessions
       (``gft_tcp_tx_status``)
     - per-session flops
   * - ``gft_tx_pool``
     - cell RAM and its port, free list and prefetch queue, reservation,
       quotas and write tags (``gft_tx_pool_cells``), session lists and
       reclaimer (``gft_tx_pool_lists``)
     - pool RAM, link and message tables
   * - ``gft_tx_arb``
     - picks the next frame at each frame boundary
     - request ages
   * - ``gft_pcs_rx``
     - block lock and slip, BER monitor (``gft_pcs_rx_lock``), descrambler,
       decoder and receive state machine (``gft_pcs_rx_decode``), received
       link faults (``gft_pcs_rx_fault``)
     - descrambler, one block of look-ahead
   * - ``gft_mac_rx``
     - start and preamble check, realignment, CRC check, runt, oversize and
       code-error marking
     -
   * - ``gft_tcp_rx``
     - parser, tuple match, checksums, ACK processing, segment decision
     - per-session flops
   * - ``gft_rx_buffer``
     - receive cells, out-of-order table and payload stream
       (``gft_rx_store``), receive windows (``gft_rx_window``)
     - receive RAM
   * - ``gft_slowpath``
     - packet FIFO with rollback to the host, store-and-forward FIFO from it
     - two FIFOs
   * - ``gft_session_table``
     - session states, staging record, atomic activation, teardown
     - flops
   * - ``gft_regs``
     - AXI4-Lite, registers, counters, interrupt, µs tick, snapshot
     - flops

Common parts are the package ``gft_pkg`` of shared types and constants, the RAM
wrappers ``gft_ram_sp`` and ``gft_ram_1r1w`` (arrays over 4,096 bits map to the
ASAP7 fakeram and fakeregfile macros, smaller ones to flops), the FIFO
``gft_fifo`` and the reset synchronizer. Types shared by only one group of
units live in that group's package (``gft_txc_pkg``, ``gft_rxp_pkg``,
``gft_ctl_pkg``), so the top level names them without depending on their
fields.

Transmit pipeline
-----------------

The frame builder runs ahead of the wire. It fetches header image, template,
pool or host words, fills in the dynamic fields, computes the checksums and
pushes lane-aligned pre-blocks into a FIFO of four entries. A pre-block
(``gft_preblock_t``) holds the bytes in their wire lanes, the lanes the CRC
covers, the start lane and the position of the last byte before the FCS.

The block builder pushes a frame's start block and the block after it in the
cycle its build starts. For a frame with a TCP header, that second block
holds the first header bytes (the destination address and the start of the
source address), which depend on the session of the command that arrives in
the same cycle. We push the block with those bytes left zero, and the frame
control fills them in from the header unit's register when the block reaches
the FIFO head. The block is loaded a cycle after the start at the earliest,
and a start never leaves a block of an older frame in the FIFO, so the
register holds the right frame's bytes by then. This keeps the 32-way session
mux of the header out of the start cycle, where it used to run from the frame
control through the header unit and the block builder into the FIFO.

The last stage is one cycle with no register between units. In a cycle in
which the gearbox requests a block, the frame builder merges the late and
compensation bytes into the head pre-block, the MAC updates the CRC and inserts
the FCS and terminate, the PCS encodes and scrambles, and the output register
is loaded. Every piece of transmit state advances on that load, and the load of
a frame's start block is its point of no return.

A host frame is ready to start two cycles after the frame builder takes it at
the earliest, once its first word is in the fetch register. Its start lane is
therefore left open until the block builder takes that word, and follows the
gap state of the MAC until then, so it starts in lane 0 whenever the gap
allows lane 0 by the time it is ready. With the lane fixed at the grant, a host
frame behind an error block at 25G started in lane 4 of the third block after
it, where lane 0 was already allowed. Orders, retransmissions and pure ACKs
fix their lane at the grant as before.

Once ready, a host frame stays ready until its start block is loaded or the
frame is stopped. The block builder can take a frame of up to three words
whole before that load, for example at 10G while the start block waits for a
request, and the slow path offers the words of a longer frame without a gap,
so the fetch register running empty never holds the start back. A
retransmission is ready once its first pool lines are in. It cannot lose them
before its start, because its first payload chunk lies in block 7 or later,
beyond the four pre-blocks of the FIFO. The frame builder checker asserts that
no frame loses its ready state before its start block is loaded.

The MAC counts the blocks of the frame on the wire. Pre-block 191, the 192nd
counting the start, must be the frame's last. If it is not, the MAC loads an
error block instead, ends the frame and counts ``mac_tx_oversize``. The frame
builder never builds such a frame, but the guard makes the frame-termination
proof hold for any pre-blocks, so the bound on the wire no longer rests on
the builder.

The MAC keeps the block order that a Clause 49 receiver needs, and that
receiver looks one block ahead. For the gap rule an error block counts as a
terminate in lane 7, so at least one idle block separates it from the next
start. An error pre-block that would open a frame ends it with no block on the
wire, because an error block there could follow a terminate block and make the
receiver discard the frame before it. The frame builder drops such an order
before it reaches the MAC, so only the unit testbench presents one. The
testbench in ``dv/unit/tx_link`` runs every transmitted block through the
Clause 49 receive state machine of the receive PCS model.

Arm to start block
~~~~~~~~~~~~~~~~~~

Take an arm presented in cycle t on an idle 25G line.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - What happens
   * - t
     - The port's indices select the armed session's registered window and
       quota rooms (saturated narrow values), its state and MSS, and the
       template's summary (valid, length, lane). The state, template, pool
       and quota checks are registered as flags at the end of the cycle. The
       window room, the MSS and the message length, alone and with the
       length of an order committing now or just before, are registered as
       they are.
   * - t+1
     - Two 11-bit compares give the MSS and window checks, and the reply code
       is a priority mux over them and the flags. On accept, the order
       command goes through the arbiter to the frame builder, which raises
       the start bypass. The MAC passes the start and its lane to the PCS,
       whose output register picks one of the two start blocks that were
       scrambled in advance.
   * - t+2
     - The gearbox takes the start block. The reply is on the strategy port.
       The header image read issued from the registered accept returns in time
       for block 3.

At 10G the load waits for the first request at or after t+1, so the take is at
most three cycles after the first block slot at or after t. Adding a stage
would still pass at 25G but fail at 10G when slots fall at t and t+2.

Both the room registers and the start bypass keep the wide logic out of the
two cycles on which the latency rests. The window room of every session
(``snd_una + snd_wnd - snd_nxt``, saturated to 11 bits) and its quota room
(saturated to two messages) are registered every cycle, so cycle t holds only
a 32-way mux and, for the quota, a narrow compare behind the late strategy
inputs. The registers are a cycle old, and we correct for what that misses:

* A commit in cycle t-1 is not yet in the window room, so the arm compares its
  length plus the committed length as well (a commit in cycle t is handled
  the same way, as before). Only one order is undecided at a time, so the two
  never meet.
* A reservation in cycle t-1 is not yet in the quota room, so the arm also
  compares its cell count plus the reserved count. A reservation in cycle t
  cannot matter, because that order is undecided when the arm is decided.
* Right after an activation the rooms still hold the old session's values,
  so an arm in the cycle after its session's activation is refused
  ``SESSION``, as one in the activation cycle already was.
* The cells of an abort count as free from the cycle after it. The arm
  registers the release, so the pool applies it in that cycle and shows it in
  its counts a cycle later, and the quota room a cycle after that. An arm in
  either of the two cycles after an abort therefore adds the released cells
  to the quota room when the session matches, and an arm in the first of them
  adds them to the pool's free and ready counts as well. The release, its
  session and its count come from registers, so the arm path gains no depth.
  No order is undecided in the cycle after an abort, so two releases never
  overlap. ACKs, and the cells that the reclaimer returns on them, show a
  cycle later, which only refuses early.

The window and MSS compares wait for cycle t+1. When the transmit TCP unit is
laid out on its own, the session index comes from an input port that has
already used a fifth of the period, and the 32-way mux, the length sum and the
compare in series after it missed setup there by 63.8 ps. In t+1 they start
from registers. The cycle t+1 then holds these two compares, a mux of
registered flags and the accept. The start
block carries only the preamble, so the PCS scrambles the lane 0 and lane 4
start blocks from its scrambler state every cycle, beside the block that the
MAC builds from the pre-block FIFO. The start decision, late in the cycle,
only picks one of them at the output register and the matching next
scrambler, MAC and gap state. The FIFO head has nothing to send while the
bypass shows a start, which the MAC and frame builder checkers assert. The
unit tests ``window_for_one_message_after_commit``,
``quota_arm_next_to_reservation``, ``quota_arm_after_commit``,
``quota_arm_after_abort``, ``quota_arm_two_after_abort`` and
``pool_arm_after_abort`` in ``dv/unit/tcp_tx`` cover the corrections, and the
checker of the transmit TCP unit asserts that every ``POOL`` and ``QUOTA``
refusal holds against the pool's own counts with an abort's cells counted
free (``a_pool_refusal_counts_abort``, ``a_quota_refusal_counts_abort``).

Late words
~~~~~~~~~~

A late word presented in cycle c is rotated into its wire lanes on the way into
its register, and its one's complement sum is folded into the compensation
register of the same bank. It is merged on a load in c+1 and is on the gearbox
interface in c+2. There are two banks of late and compensation registers, one
for the order on the wire and one for the accepted order waiting to start,
because a committed order can still have late bytes ahead of it on the wire
when the next order is armed. A bank is freed after its frame's compensation
block is loaded.

The merge also decides whether the block is replaced by an error block: a late
field due in this block and not yet received (late miss), a terminate due
before the commit point (no commit), or an abort. These are registered flags,
so the merge is a mux in front of the CRC. The block builder marks each
pre-block with the fields due in it. The block holding the first compensation
byte is marked with every field of the template, because the compensation
value is complete only once all late words are in. That is what lets the
compensation field sit ahead of a late field, for example ahead of a field that
ends on the last message byte.

Templates
~~~~~~~~~

The template store (``gft_tx_template``) keeps the message lines of all 16
templates in one RAM, and per template a staged descriptor, the live
descriptor that the frame builder reads and the summary that the arm reads
(valid, length, lanes and payload sum). A commit copies the staged descriptor
to the live one and sums the lines, so the sum and the live descriptor always
belong to the same commit. A line write goes straight into the RAM, where the
orders read it, so it makes the template invalid until the next commit.

A register command for a template waits while an accepted order of it has not
read it yet. The arm sees the summary a cycle before its order reaches the
frame builder, though, so a command taken in the cycle of an arm would slip in
under that order. A line write or commit of a valid template therefore first
clears the valid bit and acts a cycle later at the earliest. By then an arm
that saw the template valid is accepted and holds the command off until its
frame has read the old content. An invalidate changes no content and acts at
once. The unit tests ``test_line_write_beside_order`` and
``test_commit_beside_order`` in ``dv/unit/tx_frame`` cover both cases, and the
template checker asserts that no line is written and no live descriptor
changes while the template is valid or in use (``a_line_write_idle``,
``a_desc_idle``).

Order frames and speculation
----------------------------

An accepted arm reserves the frame's pool cells and becomes the undecided
order. Its commit point comes when the commit and every late field have been
received. Only there does ``snd_nxt`` advance and do the cells join the session
list. Before it the order can be aborted by the strategy, by a late miss, by a
missing commit, by a link fault, or by a drain or freeze of its session. Abort
and commit in the same cycle count as an abort.

After the commit point every byte of the message is known and the message must
reach the peer. A committed order cut by a link fault runs on with its output
muted so that the pool copy completes, and is retransmitted. A committed order
that is still waiting to start when its session is drained or frozen is sent
normally and the session stays busy until it has ended. The plan first aborted
every waiting order of the session. That lost a committed message whose pool
copy was never written, and a drain never completed.

The ACK state a frame carries (ACK number, right edge, delayed-ACK timer)
counts as sent only when the frame's terminate block is loaded, so an aborted
order leaves its pending ACK due.

The frame builder reports the load of each order's start block to the
strategy port, matched by late bank. That ends ``BUSY`` for the next arm, so a
second order can be accepted while the first is on the wire. The bank for a
new order is the one the oldest live order does not hold, because an order
dropped before its start frees its bank early.

An order aborted before its start block is loaded gives up its place at the
abort, so an arm in the next cycle is not refused ``BUSY`` for it, and the
frame builder's later flush report of that order is passed over.

An arm in the abort cycle itself is accepted too, and its order command
reaches the frame builder in the cycle the registered abort does. The frame
builder drops the waiting order and puts the new one in its place in that same
cycle. An order still waiting behind the frame on the wire is replaced in the
waiting slot. An order that already holds the current slot, with its start
block in the FIFO waiting for the gap or a 10G request, is replaced there, the
way an order replaces a yielding non-order frame: the FIFO is cleared, the new
start block is pushed, and the start bypass can show it in the same cycle. The
new order therefore starts at the block the dropped one would have used. Only a
frame granted past its bound and waiting behind the dropped order goes first.
The new order may get the dropped order's late bank, which is safe because no
block of the dropped order was loaded and any pre-blocks it built are cleared.
The frame builder checker allows exactly this meeting, asserts that the new
order holds the waiting or the current slot in the next cycle, and that it
takes the start in the cycle of the drop when it replaces the current order.

Note that the pool copy tells orders apart by a one-bit tag that flips at each
order start, so the replacing order gets the tag of the committed order before
the dropped one. The last chunks of that order leave the copy queue by the end
of the third cycle after its terminate block is loaded, and the replacing order
cannot be flushed before the fourth (the dropped order enters the current slot
one cycle after it, is dropped a cycle later at the earliest, and an abort of
the new order reaches the frame builder two cycles after its command), so the
flush never takes a chunk of the committed order.

Retransmit pool
---------------

The pool has 512 cells of 128 bytes in a single-port RAM of 2048 words of 256
bits. A message takes one to four whole cells. The merged bytes of an order are
realigned to message offsets, gathered into 256-bit words and written as the
frame goes out, so a write never needs a byte mask. A link table holds each
cell's next pointer, and the message record at a message's first cell holds its
sequence number, length, payload sum and start lane. A prefetch queue of at
least eight free cell indices lets an accept reserve four cells in one cycle.

Cells released by an abort go straight back into the prefetch queue, which
has room for them beyond its refill level, so back-to-back arm and abort
rounds never starve it. The ``POOL`` check compares against the free list plus
the prefetch queue, and in the cycle after an abort adds the cells on their
way back (`Arm to start block`_). The arm-pipeline model found both problems
in the plan, which refilled one cell a cycle and checked the prefetch queue
alone.

Every write names the reservation it belongs to. The pool gives each
reservation the next value of a 4-bit tag (``generation`` in the pool status),
the order command carries it to the pool copy, and every pool write carries it
back. Each cell keeps an owned bit and the tag of its reservation from the
reserve until it is released or reclaimed. A write lands only in an owned cell
whose tag matches, and is dropped otherwise. A cell that is released or
reclaimed in the cycle of a write already counts as not owned.

For example, an order aborted while its last block was being loaded can still
have a word in the pool copy when its cells go back to the prefetch queue. If
the next order takes those cells two cycles later and writes its first word,
the stale word arrives with the aborted order's tag and goes nowhere, however
late it comes. The frame builder also drops its queued words at the abort, so
such words are rare.

The tag repeats after 16 reservations, which take at least 16 cycles. A stale
write would have to come that long after its cell was released to meet its own
tag on a new owner. The pool checker asserts that every dropped write comes
within 8 cycles of its cell's release (``a_late_write_recent``), and that
every write that reaches the RAM goes to a cell reserved or listed under its
own tag (``a_write_owner``).

A read waits only behind a write, and writes come at most two in a row, so
read data is back at most three cycles after the read is first asked for
(``a_read_wait`` and ``a_read_data`` in the pool checker). A retransmission
starts once two 32-byte lines are in the frame builder. The fetch asks for line
k+4 once the last chunk of line k is taken, and the block builder needs its
first chunk after the 12 chunks of lines k+1 to k+3, which is about 12 cycles
at 25G, so three cycles leave a wide margin. The fetch asks for a line from its
own registers alone, even in the cycle in which the frame stops, because the
stop settles late in the cycle and the request must cross the pool to the RAM
macros in the same cycle. A line read in that cycle is dropped when it comes
back, like every read still outstanding at a stop.

Each cell is at every moment in exactly one of the free list, the prefetch
queue, a reservation, a session list or the reclaimer. ACKs free cells and need
none, so the pool cannot deadlock. The reclaimer walks a session list from its
head and frees each message that ``snd_una`` covers completely, one cell per
cycle, but never a message under a retransmission lock. The lock is taken at
the retransmission's grant and released when its frame ends for any reason.
A probe of a list head, for the reclaimer or for a retransmission lookup,
reads the message record and the link, registers both, and decides in the
next cycle, so the table read never reaches the list registers in one cycle.
One probe is in flight at a time and takes three cycles.

Retransmission and probes
-------------------------

Each session has an RTO timer in µs with backoff up to ``RTO_MAX``, fast
retransmit on the third duplicate ACK, and recovery until ``snd_una`` reaches
the recovery point. There is no congestion window. When nothing is outstanding
and the usable window is below the longest valid template, the timer runs with
backoff and sends window probes.

The frame end report of an order says whether the order had reached its
commit point and names the first cell of its message. When a committed order
ends in an error block, the pool keeps that cell as the session's cut message
and the arbiter sets a second retransmission request for the session, beside
the one the timers set for the head. A lookup for the cut request reads the
cut message's record instead of the head's, and it is answered like a head
lookup: hold while its muted run is still writing the last cell, present once
it is written, and nothing once an ACK covers it. The frame builder keeps the
granted retransmission until the link is back. So the cut message goes out as
soon as the link is back, even behind unacknowledged messages, and an order
cut before its commit point asks for nothing.

The first design set the head request on every cut order frame, because the
report did not carry the commit state. A committed order behind two
unacknowledged messages then waited for recovery or its RTO, and every cut of
an uncommitted order sent the session's head again, a retransmission the
peer did not need.

The pool keeps one cut message per session, the oldest. It forgets it when a
retransmission of it ends with its terminate block, when the reclaimer frees
it, and when the session is removed. The retransmission lock then covers the
cut message instead of the head, which keeps the reclaimer off the whole
session while it is on the wire, as before. A committed order still waiting
for its start block when a fault appears is not aborted and starts once the
fault clears, ahead of the cut message's retransmission.

Every unit reads the same fault bits from the receive PCS, in the cycle in
which they change in ``STATUS``, and none registers them first. The arm logic
puts the link fault among its abort causes of that cycle, below the strategy
abort, a late miss and a missing commit, so a commit in the same cycle loses.
The MAC turns the block it loads in any fault cycle into an error block (or an
ordered set between frames), and the frame builder shows no start block in such
a cycle. That is one load earlier than a strategy abort, which reaches the
frame builder through the registered abort event. A terminate block can
therefore only be loaded for an order whose commit point came before the
fault, and the frame end that a fault cuts is always reported with the fault
(or its registered copy) still high, so the arbiter requests the
retransmission.

Probe expiries are counted apart from retransmission expiries and cleared by
any ACK from the peer. The plan counted every expiry towards the freeze limit,
so a peer that kept its window closed for a few milliseconds froze a healthy
session even though it answered every probe.

Transmit arbiter
----------------

The arbiter picks the next frame while the current one ends. Orders go first,
any class that has waited past its bound goes ahead of orders, and below that
ACKs, retransmissions and host frames follow in that order, round-robin across
sessions. A granted non-order frame yields to an accepted order until its start
block is loaded, unless it was granted past its bound. So a due ACK waits at
most its bound plus one frame.

A frame that yields keeps its wait age, because each age runs until its frame
is sent and not only until its grant. Once past its bound, the yielded frame
is therefore granted bounded and goes ahead of the next order. The host FIFO
shows a frame as pending only while none of it has been read, so its flag
falls once the frame builder reads a granted frame and rises again when a
yield rewinds it. We hold the host age while our own host frame is in flight
and clear it when the frame has been sent.

Every held or dropped out-of-order segment is owed a pure ACK of its own, so
that the peer sees one duplicate per segment and can fast-retransmit after
three. The timer keeps a 4-bit count of owed duplicates per session next to
the ordinary due flag. Any frame that carries the ACK number clears the due
flag, but only a pure ACK frame that ends with the owed ACK number takes one
off the count, and a request that finds ``rcv_nxt`` moved clears it. The
timer also counts the pure ACK frames of each session granted and not yet
ended, and asks the arbiter for a pure ACK only while more are owed than that.
So the arbiter can grant the next owed duplicate while the one before it is on
the wire, and a grant mask of one cycle covers the lag of the timer's count.
The arbiter's wait age restarts only when nothing is due or in flight, so once
the first of a run is past ``ACK_BOUND`` the rest are granted past it too and
follow back to back. With one request per session until the frame ended, the
arbiter granted the next duplicate only after its terminate block, and a
waiting order always took the line first. Before, all segments that
arrived while one ACK was due shared that ACK, and the peer saw too few
duplicates to retransmit.

A pure ACK carries ``snd_nxt``, except while a committed order of its session
waits for its start block. It then carries that order's sequence number, since
``snd_nxt`` already includes the order and an ACK ahead of it would look like a
sequence hole.

Receive path
------------

The receive PCS registers each block, tests its sync header and descrambles it
in the first stage. Lock follows the Clause 49 lock diagram: without lock the
first bad header slips the gearbox, and the next four valid blocks are skipped
so that the gearbox has settled before we test again. With lock we keep
counting in windows of 64 headers and give up on the 16th bad one. The BER
window timer counts down and flags its last cycle a cycle early, and the BER
count saturates at its limit, so neither puts a wide compare in front of a
flop.

The decoder sorts every block into C, S, D, T or E and parks it in a
look-ahead register. When the next valid block has been decoded, the receive
state machine steps the parked block, knowing whether the block after it is a
start or control block, which is what the terminate rule needs. That costs one
block of latency (one cycle at 25G, two or three at 10G), and the MAC sees the
same valid pattern as before, only one block later. The longest path is the
descrambler, the code lookups, the type of the new block and the state step
into the output select.

Fault detection reads the PCS output word, two columns per block, as the
reconciliation sublayer would. It keeps one open count (kind, sets, column
offset) and one quiet counter for the declared fault, all of them seven bits
at most, and runs the two columns of a block through the same small function
in one cycle. A declared received local fault joins loss of lock and high BER
in ``local_fault``, so the transmit side needed no change to send remote fault
and refuse arms on it.

The bound checker ``gft_pcs_rx_checker`` follows each of these machines. It
asserts that an invalid header without lock slips in the next cycle, that lock
rises only on the 64th good header of a window and falls only on the 16th bad
one, that no header is tested while settling, that data outside a frame, a
start inside one and a frame ended by a control block all go to state E, that a
terminate is passed on only ahead of a start or control block, that the
illegal-sequence count matches the state steps, that high BER never stands
without lock, and that a received fault rises only on a set of its kind and
never together with the other kind.

The MAC realigns frames to lane 0 and checks the CRC at 8 bytes per cycle.
No receive stage applies backpressure, so everything downstream keeps line
rate or drops with a counter.

The TCP receiver parses at line rate, matches the tuple against the 32 sessions
in parallel and checks both checksums. Payload is written to the receive buffer
while the frame arrives. A bad frame can end every two blocks, so it is
discarded in a one-cycle end-of-frame path that restores the write pointers.
Good frames of at least 64 bytes come at most once every nine blocks and enter
the segment decision, which accepts one frame every eight cycles.

The receive buffer holds 16 KiB in 128 cells. Up to eight out-of-order segments
are held across sessions. The advertised window of a session is the window size
less the in-order bytes not yet drained by the strategy. Held out-of-order
bytes count only once ``rcv_nxt`` passes them. The plan subtracted every held
byte, which pulled the right edge back while a gap was open and made the peer's
later segments look out of window.

A window update is judged against the right edge that the last sent frame
carried. The frame end report carries that edge, and the buffer keeps it per
session as a base against the current ``rcv_nxt``, so an advance of
``rcv_nxt`` moves the base with the window and the gain is a plain subtract in
the existing check stage. An update that fires moves the base to the window of
that moment, and the base never moves left, so a frame built earlier and
ending later does not fire it again. The first design reset the base at every
data arrival, which sent needless updates when the ACK for the data carried a
larger window and missed updates when it carried a smaller one.

Updates are judged on the window rounded down to the receive scale, because at
scale 14 a gain in bytes often leaves the field unchanged and the update is
wasted. The base is then off the unit grid after an arrival, so the rounded
gain can be negative by up to one unit, and its compare must be signed. An
unsigned compare took such a gain for a large one and sent an update on the
first word taken.

The window field follows every drained word, so a duplicate ACK would carry
a larger window than the ACK before it whenever the strategy drained in
between, and the peer would not count it. The window accounting
(``gft_rx_window``) therefore keeps, per session, the field of the last frame
that ended with the current ``rcv_nxt``, taken from the frame end report. A
segment that is owed a duplicate ACK sets a hold, which switches the field to
the kept one and stops the update judgement until ``rcv_nxt`` moves. The
frame builder reports a frame's end before it builds the next one, so a frame
that was on the wire when the hold began still sets the field before the first
duplicate is built. The kept fields took the receive buffer past the cell
limit of one layout run, so it now only connects two children that are laid
out apart, the cell store (``gft_rx_store``) and the window accounting.

Session teardown
----------------

Drain refuses new arms and lets the session's data be acknowledged. Remove
waits until nothing of the session is in flight and until its queued receive
payload has been taken from the payload stream. Without that last wait a slot
reused at once delivered the old connection's bytes under the new connection's
session number.

A remove completes at the register port as soon as it is accepted and waits
in the session table as one pending bit per session. In each cycle with no
other command op, the lowest pending session that is quiet is removed. The
first design held ``SESSION_CMD`` busy for the whole wait, so a strategy that
left payload on the stream blocked the activation of every other session.

Timing
------

``make synth`` synthesizes the whole design at the ASAP7 slow corner against
the 2.56 ns clock. ``syn/gft_toe.sdc`` gives every data port a maximum and a
minimum delay: 1.1 ns and 20 ps on the strategy port's arm, late word, commit
and abort inputs, 512 ps and 20 ps on all other ports. The synthesis script
builds for speed and times every report against that clock (``tools/``
explains why). The netlist it writes, ``build/synth/gft_toe.v``, is the
starting point for layout.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Build
     - Worst setup slack
     - Failing endpoints
     - Cells
   * - ``make synth``, this design (the pool in two parts, the fetch's
       read request from its registers, the first header word from the
       header register)
     - +339.4 ps
     - 0
     - 291,224
   * - ``make synth``, the design before those three changes, with 50 ps of
       setup uncertainty in ``syn/gft_toe.sdc`` and a yielded host frame
       keeping its wait age
     - +401.5 ps
     - 0
     - 291,456
   * - ``make synth``, the design with an abort's cells in the arm's pool
       and quota checks from the cycle after the abort, before the clock
       uncertainty
     - +407.2 ps
     - 0
     - 291,757
   * - ``make synth``, the design just before that change
     - +392.7 ps
     - 0
     - 294,026
   * - ``make synth``, the merged design with the window and MSS compares
       in the arm's decision cycle
     - +405.9 ps
     - 0
     - 288,119
   * - ``make synth``, the merged design before that change
     - +362.0 ps
     - 0
     - 282,773
   * - ``make synth``, this design before the receive, pool and receive
       buffer changes were merged
     - +378.5 ps
     - 0
     - 276,625
   * - Speed build of the design before this redesign (and before the
       pool's last changes)
     - +389.3 ps
     - 0
     - 263,146
   * - Balanced build, this design before the SDC change and the release
       correction of the quota check
     - -261.7 ps
     - 1,003
     - 241,061
   * - Balanced build of the design before this redesign
     - -232.9 ps
     - 443
     - 242,385

The balanced builds are what ``make synth`` ran before, with the SDC as it
was then (every ``stg_toe_*`` input at 1.1 ns). That goal spends all
slack left by the synthesis tool's own layout estimate on area, and by that
estimate both balanced builds met the clock (by 4 ps and 22 ps). The
reports, which take ideal clocks and leave high fan-out nets unbuffered, then
miss by 230 to 260 ps on whichever paths were trimmed last, so the failing
paths moved with every edit, and the figure of -118.8 ps on 76 endpoints
recorded earlier was not reproduced. Two runs of the synthesis script on the
same inputs gave byte-identical netlists, so the run-to-run spread we measured
is 0 ps. With the speed goal both the estimate (a period of 1,479 ps) and
the reports meet the clock with room, which is what layout needs.

The redesign of the arm and start chains did not decide that outcome: the
speed build of the earlier chains meets the clock as well. What it changes is
which logic sits in the two latency cycles. The table gives the worst path
into each group of registers in the two speed builds.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Path
     - Earlier chains
     - Current chains, before the pool, fetch and header changes
   * - Strategy port into the window flags (``window_bad_s0`` and its
       commit variants)
     - +412.4 ps
     - +466.8 ps
   * - Strategy port into the quota flag (``quota_bad_s0``)
     - +465.4 ps
     - +663.9 ps
   * - Into the PCS output register (earlier: from the accept through the
       start decision; now: from the current frame through the last stage)
     - +863.9 ps
     - +897.1 ps
   * - Gearbox request through the frame end into the ACK schedule
     - +947.6 ps
     - +948.4 ps

The window flags of the table have since given way to compares in the
decision cycle. The next table gives the worst path into each register of
the decision stage in the second to fourth ``make synth`` runs of the first
table; the first run was not read this way.
The speed goal restructures the whole arm logic on every run, so a path
moves by some tens of picoseconds either way with no change of its own.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Path from the strategy port
     - Before the release change
     - With the release change
     - With the host wait age kept
   * - Registered window room (``window_room_s0``)
     - +734.9 ps
     - +704.2 ps
     - +724.5 ps
   * - Registered MSS (``mss_s0``)
     - +802.3 ps
     - +743.8 ps
     - +722.7 ps
   * - Message length plus a committing order's (``length_after_s0``)
     - +545.3 ps
     - +523.1 ps
     - +527.1 ps
   * - Quota flag (``quota_bad_s0``)
     - +629.6 ps
     - +573.7 ps
     - +604.3 ps
   * - Pool flags (``pool_bad_s0``, ``pool_short_s0``)
     - +763.2 ps, +646.6 ps
     - +729.2 ps, +715.4 ps
     - +655.4 ps, +617.9 ps
   * - Decision into the undecided order's valid bit
     - +934.4 ps
     - +1,010.5 ps
     - +790.9 ps

The worst paths of ``make synth`` run from the late word port into the
compensation register (+339.4 ps in this design), and its log
gives the worst path into each of the groups above. The latest path by the
layout estimate is the last transmit stage, from the frame builder's current
frame through the merge, CRC and FCS, MAC and PCS into the output register.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Budget
   * - Clock
     - 2.56 ns at the ASAP7 slow corner (a 32-bit add stage is about 1.1 ns)
   * - Arm to start block taken, idle line
     - 2 cycles at 25G (limit 3), at most 3 after the first slot at 10G
   * - Late word to its block on the interface
     - 2 cycles
   * - Transmit last stage
     - merge, CRC and FCS, encode, scramble in one cycle
   * - Receive PCS, block to MAC
     - 3 cycles at 25G, 4 or 5 at 10G (two after the next valid block)
   * - Receive frame decision
     - one good frame every 8 cycles
   * - Throughput
     - 32 sessions of 128-byte messages at 10 µs round trip fill at least 95%
       of the line, counted against back-to-back frames at minimum gap
   * - Messages in flight for that case
     - about 152, so 152 of the 512 cells and about 5 per session
