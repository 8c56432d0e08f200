Goldfield-TOE interface specification
=====================================

Goldfield-TOE is one port of order-entry TCP. It runs in a single clock
domain, ``clk`` at 390.625 MHz, and sits between a SerDes gearbox and four
digital ports: the strategy port, the receive payload stream, the slow path to
and from the host, and the AXI4-Lite registers. This document says what is
seen at those ports. A reference model and the top-level tests are written
from it alone.

All signals are sampled on the rising edge of ``clk``. "Cycle t" is the clock
period that ends with the edge at which an input is sampled; an output "in
cycle t" is the value held during that period. Multi-byte fields on the wire
are big-endian. In every 64-bit bus, byte lane ``i`` is bits ``8i+7:8i`` and
lane 0 is the first byte on the wire or in the stream.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 390.625 MHz.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low. Released synchronously inside.
   * - ``cfg_speed_25g``
     - in
     - 1
     - Speed strap, 1 for 25GBASE-R, 0 for 10GBASE-R. Sampled when reset is
       released and held until the next reset.
   * - ``gbx_toe_tx_request``
     - in
     - 1
     - Gearbox transmit request.
   * - ``toe_gbx_tx_block``
     - out
     - 66
     - Transmit block.
   * - ``gbx_toe_rx_valid``
     - in
     - 1
     - Receive block valid.
   * - ``gbx_toe_rx_block``
     - in
     - 66
     - Receive block.
   * - ``toe_gbx_rx_slip``
     - out
     - 1
     - One-cycle pulse: move the receive block boundary by one bit.
   * - ``stg_toe_arm_valid``
     - in
     - 1
     - Arm an order frame.
   * - ``stg_toe_arm_session``
     - in
     - 5
     - Session of the order.
   * - ``stg_toe_arm_template``
     - in
     - 4
     - Template of the order.
   * - ``stg_toe_arm_tag``
     - in
     - 8
     - Tag returned with the reply and the done.
   * - ``toe_stg_reply_valid``
     - out
     - 1
     - Reply to an arm.
   * - ``toe_stg_reply_tag``
     - out
     - 8
     - Tag of the arm.
   * - ``toe_stg_reply_code``
     - out
     - 4
     - Accept or refusal code.
   * - ``stg_toe_late_valid``
     - in
     - 1
     - Late-field word.
   * - ``stg_toe_late_index``
     - in
     - 2
     - Late field number, 0 to 3.
   * - ``stg_toe_late_value``
     - in
     - 64
     - Field value, right-justified.
   * - ``stg_toe_commit``
     - in
     - 1
     - Commit the undecided order.
   * - ``stg_toe_abort``
     - in
     - 1
     - Abort the undecided order.
   * - ``toe_stg_done_valid``
     - out
     - 1
     - Final outcome of an accepted order.
   * - ``toe_stg_done_tag``
     - out
     - 8
     - Tag of the order.
   * - ``toe_stg_done_outcome``
     - out
     - 3
     - Outcome code.
   * - ``toe_stg_rx_t*``
     - out
     - 64
     - Receive payload, AXI4-Stream master: ``tvalid``, ``tdata[63:0]``,
       ``tkeep[7:0]``, ``tlast``, ``tuser[4:0]`` (session), with
       ``stg_toe_rx_tready`` in.
   * - ``toe_host_rx_t*``
     - out
     - 64
     - Frames to the host, AXI4-Stream master: ``tvalid``, ``tdata``,
       ``tkeep``, ``tlast``, ``tuser[7:0]``, with ``host_toe_rx_tready`` in.
   * - ``host_toe_tx_t*``
     - in
     - 64
     - Frames from the host, AXI4-Stream slave: ``tvalid``, ``tdata``,
       ``tkeep``, ``tlast``, with ``toe_host_tx_tready`` out.
   * - ``host_toe_aw*``, ``w*``, ``b*``, ``ar*``, ``r*``
     - 
     - 32
     - AXI4-Lite slave, 16-bit byte address, 32-bit data.
   * - ``toe_host_irq``
     - out
     - 1
     - Interrupt, active high level.

Reset and initialization
------------------------

While ``rst_n`` is low every valid and ready output is low, the transmit block
is an idle block and ``toe_host_irq`` is low. ``rst_n`` is released through a
two-stage synchronizer, so the engine leaves reset at the third rising edge of
``clk`` at which ``rst_n`` is high. Inputs sampled at the first two of those
edges are ignored (an arm there gets no reply), and the outputs stay as in
reset. After that the engine runs an initialization sweep of at most 1,024 cycles that fills the
free lists of the retransmit pool and the receive buffer. ``STATUS.INIT_DONE``
rises when it ends.

Until ``INIT_DONE``:

* every arm is refused with ``NOT_READY``;
* ``toe_host_awready``, ``toe_host_wready``, ``toe_host_arready`` and
  ``toe_host_tx_tready`` are low, so no register access or host frame is
  accepted;
* the transmitter sends idle blocks, or remote fault ordered sets while the
  receiver has a local fault.

An access presented in the first cycle after ``INIT_DONE`` rises is accepted
normally. All registers return to their reset values, every session returns to
FREE, and all templates become invalid. There is one clock domain and one
reset, so no part of the block can be reset alone.

Gearbox interface
-----------------

A 66-bit block holds the sync header in bits 1:0 and the payload in bits
65:2. Bit 0 is the first bit on the wire. A data block has bit 0 = 0 and
bit 1 = 1 (value ``2'b10``), a control block has bit 0 = 1 and bit 1 = 0
(value ``2'b01``). The payload is the IEEE 802.3 Clause 49 block with its bit
0 in block bit 2, scrambled with the self-synchronizing scrambler
x^58 + x^39 + 1. In a data block, payload bits 8i+7:8i are lane i. In a
control block, payload bits 7:0 are the block type field.

At 25G ``clk`` runs at least as fast as the faster of our own and the link
partner's block rate, and the gearbox leaves ``gbx_toe_tx_request`` and
``gbx_toe_rx_valid`` low in a cycle in which it has no block, so at most one
block is taken or presented a cycle. A 25G timing in cycles then moves with
the take cycles, as at 10G.

Transmit
~~~~~~~~

A request in cycle k means that the block presented on ``toe_gbx_tx_block`` in
cycle k+1 is taken at the end of cycle k+1. At 25G the request is high every
cycle. At 10G it is high on two cycles in five, in a fixed pattern of period
five in any phase, so two take cycles are never more than three cycles apart.
The block output only changes in the cycle after a request, so every block
presented is taken exactly once.

The transmitted block-type sequence always obeys the Clause 49 transmit state
diagram: a start block follows idle, ordered-set or terminate blocks; a frame
holds data blocks between its start block and either a terminate block or an
error block; nothing else appears. Start blocks put the start character in
lane 0 (type 0x78) or lane 4 (type 0x33). A frame ended by an error block is
never accepted by a receiver. The engine never leaves a frame open.

Two more rules come from the Clause 49 receive state diagram, which looks one
block ahead. The block after a terminate block is an idle, ordered-set or
start block, never an error block, because the receiver would otherwise
discard the frame that the terminate closes. The block after an error block
is never a start block, because the receiver turns that start into error
characters and drops its frame. An error block is only ever sent inside a
frame, so a frame that is aborted before its start block leaves no block on
the wire.

Between frames the gap from the terminate character to the next start
character is at least 12 bytes, counting the terminate character and the idle
characters. With the last FCS byte in wire lane k of block n, a start in lane s
of block m is allowed if ``8m + s - (8n + k + 1) >= 12``. An error block that
ends a frame counts as a terminate character in lane 7, so at least one idle
block follows it. With the error block in block n, the earliest start is in
lane 4 of block n+2 or in lane 0 of block n+3. A non-order frame starts in the
earliest lane this allows at the block in which it is ready to start. An
order frame starts in the lane its template chooses (see `Templates`_), at the
earliest block that allows it.

The last byte before the FCS of every frame is in one of its first 192
blocks, counting the start block. The longest frame the engine builds, a
tagged frame of 1522 bytes with FCS after a lane 4 start, has it in the 192nd
block, together with the FCS and the terminate character. If the 192nd block
of a frame would not hold its last byte before the FCS, an error block is sent
in its place, the frame ends there and ``mac_tx_oversize`` counts it. The
frame builder never makes such a frame, so this only guards against a fault
in it.

Receive
~~~~~~~

``gbx_toe_rx_valid`` marks a block in the cycle it is presented. The receive
PCS follows Clause 49 for block lock, descrambling, decoding, the receive
state machine and the BER monitor, and the reconciliation sublayer's link
fault signaling of Clause 46. In the timings below a block is presented in
cycle t.

Block lock
^^^^^^^^^^

The engine tests the sync header of every valid block. Headers ``2'b01`` and
``2'b10`` are valid, ``2'b00`` and ``2'b11`` are invalid.

* Without lock, an invalid header slips at once. Lock is declared on 64
  consecutive valid headers.
* With lock, the headers are taken in consecutive windows of 64, the first
  starting with the header after the one that declared lock. The 16th invalid
  header of a window loses lock and slips at once. A window that ends with
  fewer invalid headers is forgotten.

A slip is a pulse on ``toe_gbx_rx_slip`` for one cycle, in cycle t+2 for the
header presented in cycle t. The gearbox moves the block boundary by one bit.
The headers of the next four valid blocks after the one that slipped are not
tested, so the gearbox must present the new boundary from the fifth valid
block on. A gearbox that applies the slip to every block presented after the
pulse meets this at both speeds. From a boundary that is wrong by some bits,
lock therefore takes one slip per wrong bit position, each on the first
invalid header tested there, and then 64 valid headers. Block lock rises or
falls in cycle t+2 for the header presented in cycle t that changed it.

Decoding and the receive state machine
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each block is descrambled and sorted into one of five types, as in Clause 49.
The valid 7-bit control codes are 0x00 (idle), 0x1E (error) and the reserved
codes 0x2D, 0x33, 0x4B, 0x55, 0x66 and 0x78. The valid O codes are 0x0
(sequence, character 0x9C) and 0xF (signal, character 0x5C).

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Type
     - Blocks
   * - D
     - Sync header ``2'b10``.
   * - S
     - Block type 0x78; 0x33 with valid control codes in lanes 0 to 3; 0x66
       with a valid O code in lane 0.
   * - C
     - Block type 0x1E with eight valid control codes, none of them error;
       0x2D with valid control codes in lanes 0 to 3 and a valid O code;
       0x4B with a valid O code and valid control codes in lanes 4 to 7;
       0x55 with two valid O codes.
   * - T
     - Block types 0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1 and 0xFF
       (terminate in lane 0 to 7) with valid control codes in every lane after
       the terminate.
   * - E
     - Every other block: an invalid sync header, an unknown block type, an
       invalid control code or O code, or a 0x1E block holding an error code.

The receive state machine then decides what each block becomes. Its state
moves on every block as in the table below, where "T, next S or C" means a T
block whose next valid block is of type S or C. In states C, D and T the block
is passed on decoded. In state E it is replaced by eight error characters
(control 0xFF, every lane 0xFE).

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 18 18 12

   * - State
     - C
     - S
     - D
     - T, next S or C
     - T, next D, T or E
     - E
   * - INIT, C, T
     - C
     - D
     - E
     - E
     - E
     - E
   * - D
     - E
     - E
     - D
     - T
     - E
     - E
   * - E
     - C
     - E
     - D
     - T
     - E
     - E

While block lock is absent or high BER is declared (both as they stand after
the block's own header), the state is INIT and every block is replaced by a
local fault ordered set (control 0xF1, lanes 0x9C, 0x00, 0x00, 0x01 and four
idles). The state machine starts in INIT after reset.

Some examples, with idle blocks written I:

* I, D1, D2, T, I is passed on as I, E, D2, T, I. The stray data block becomes
  error characters. The MAC finds no start and drops the rest.
* S, D, S, D, T, I is passed on as S, D, E, D, T, I. The first frame ends in
  error characters and the second start is lost.
* S, D, T, D, I is passed on as S, D, E, D, E. The terminate is not followed by
  a control or start block, and the control block after data is out of order.
* S, D, E, S, D, T is passed on as S, D, E, E, D, T. A start right after an E
  block is replaced too.

Every block of type C, S, D or T that the state machine replaces with error
characters is counted in ``pcs_illegal_sequence``. Blocks of type E are
counted in ``pcs_errored_block`` when they are malformed, that is every E block
except a 0x1E block of valid control codes, the block whose header loses lock
included. Neither counter runs without lock,
and ``pcs_illegal_sequence`` does not run during high BER.

Receive latency
^^^^^^^^^^^^^^^

The terminate rule needs the type of the next block, so the PCS holds each
block until the next valid block has been presented. The decoded block
presented in cycle t goes on to the MAC in cycle u+2, where u is the cycle in
which the next valid block is presented. That is cycle t+3 at 25G and t+4 or
t+5 at 10G, one block later than a decoder without the look-ahead. The
receive figures given elsewhere in this document include this stage.

BER monitor
^^^^^^^^^^^

While block lock is held, the bit error rate monitor counts invalid sync
headers in consecutive windows of 48,828 cycles of ``clk`` at 10G (125 µs)
and 781,250 cycles at 25G (2 ms). The first window covers the headers
presented from the cycle after the one that declared lock. High BER is
declared on the 16th invalid header of a window at 10G and the 97th at 25G,
in cycle t+2 for that header. It is cleared at the end of the first later
window with fewer invalid headers, two cycles after that window's last
cycle. The window in which high BER was declared never clears it. Without
lock the monitor is idle and high BER is not declared. The rise of high BER
is counted in ``pcs_hi_ber``. A header that loses lock declares no high BER
and is not counted in ``pcs_hi_ber``.

Link faults from the line
^^^^^^^^^^^^^^^^^^^^^^^^^

Every block that leaves the state machine while lock is held without high
BER gives two columns, lanes 0 to 3 and then lanes 4 to 7. A local fault set
is a column holding the sequence control character 0x9C in its first lane
and data 0x00, 0x00, 0x01 in the other three. A remote fault set is the same
with 0x02. A block replaced by error characters gives two columns without
sets. Sets of either kind are counted as follows, one column after another:

* A set opens a count of its kind when no count is open or the open count is
  of the other kind. It is the first set of the count.
* The column of the first set and the 127 columns after it are the count's
  window. The fourth set of the count's kind inside the window declares that
  fault and closes the count. A count that reaches the end of its window
  closes without effect.
* A declared fault clears after 128 consecutive columns without a set of its
  kind. While it lasts, sets of the other kind are counted as above, and four
  of them inside a window replace it with the other fault.

At most one of the two faults is declared at a time. Loss of lock or high BER
clears both and any open count, in the cycle after block lock falls or high
BER rises. A declared fault rises or falls in cycle u+3
for the block holding the deciding column, with u as in `Receive latency`_
(t+4 at 25G). A received local fault is counted in ``pcs_rx_local_fault`` when
it is declared, including when it replaces a remote fault.

Link state
^^^^^^^^^^

Loss of lock, high BER or a received local fault is a local fault
(``STATUS.LOCAL_FAULT``). On a local fault the transmitter sends remote fault
ordered sets, and on a received remote fault without a local fault it sends
idle blocks. In either fault state arms are refused with ``LINK_FAULT`` and a
frame in progress is handled as in `Link faults`_.

Strategy port
-------------

The strategy arms an order frame before it has decided, then supplies late
fields and commits or aborts. There is no backpressure. Every arm gets one
reply, and every accepted arm gets exactly one done.

Arm and reply
~~~~~~~~~~~~~

An arm presented in cycle t gets its reply in cycle t+2, with the arm's tag and
a code. The checks run in this order and the first that fails gives the code.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Name
     - Refused when
   * - 0
     - ``ACCEPT``
     - Every check passed.
   * - 1
     - ``BUSY``
     - An accepted order is undecided, or a committed order has not yet had its
       start block loaded. An order aborted before its start block is loaded
       no longer counts from the cycle of the abort.
   * - 2
     - ``NOT_READY``
     - The initialization sweep has not ended.
   * - 3
     - ``LINK_FAULT``
     - A local fault (loss of lock, high BER or a received local fault) or a
       received remote fault is present.
   * - 4
     - ``SESSION``
     - The session is not ACTIVE.
   * - 5
     - ``TEMPLATE``
     - The template is not valid.
   * - 6
     - ``MSS``
     - The template length exceeds the session MSS.
   * - 7
     - ``WINDOW``
     - ``snd_nxt + length`` lies beyond ``snd_una + snd_wnd`` in 32-bit serial
       arithmetic. ``snd_nxt`` here includes the length of an order of the
       session that reaches its commit point in cycle t.
   * - 8
     - ``POOL``
     - The pool has fewer free cells (``POOL_FREE``) than the message needs
       (``ceil(length / 128)``). Cells released by an abort count as free from
       the cycle after the abort. The cells of an acknowledged message return
       to the pool one cell a cycle, never while the message is under
       retransmission.
   * - 9
     - ``QUOTA``
     - The session would hold more cells than its quota.

The checks see the state of the end of cycle t, except where noted below. An
arm in the cycle of its session's activation, or in the cycle after it, is
refused ``SESSION``. An arm in the cycle in which
the previous order reaches its commit point is therefore not refused ``BUSY``
for that order, unless that order's start block has not been loaded. ACK
processing in cycle t is seen by the arm in cycle t+2, so the window check can
be two cycles conservative, never optimistic. The quota check sees the
session's cells as they stood in cycle t-1, corrected for a reservation and
an abort's release in that cycle, so only cells that an ACK returns count one
cycle longer. An ACK reaches the arm checks at most 25 cycles after the last
block of its frame is presented on ``gbx_toe_rx_block``. A refused arm changes no state.

An accepted arm reserves the message's pool cells and becomes the undecided
order. Late words, commit and abort apply to the undecided order and are
accepted from cycle t+2 on. Earlier ones, and any given while no order is
undecided, are ignored and counted: a commit or abort as ``stray_command``, a
late word as ``late_duplicate``. A commit, abort or late word presented in the
cycle its order settles for another cause may or may not be counted.

Start latency
~~~~~~~~~~~~~

On an idle line the start block of an order armed in cycle t is taken by the
gearbox at the end of cycle t+2 at 25G, which is two cycles (limit 3). At 10G
it is taken in the first take cycle at or after t+2, and so no later than three
cycles after the first take cycle at or after t (limit 3), in every phase of
the request pattern. "Idle line" means no frame is on the wire and the gap
rule allows a start in the order's lane in that block. Behind a frame on the
wire the order starts at the first block the gap rule allows. The same holds
behind an aborted frame. With its error block in block n, the order starts no
earlier than lane 4 of block n+2 or lane 0 of block n+3 (see `Transmit`_), so
an order armed right after an abort can be taken later than on an idle line.
An order armed in the cycle the frame before it loads its terminate block is
taken at t+3 at 25G.

Late fields
~~~~~~~~~~~

A late word carries field ``stg_toe_late_index`` of the undecided order in
``stg_toe_late_value``, right-justified: a field of ``n`` bytes occupies bits
``8n-1:0`` and its most significant byte is the first on the wire. A word
presented in cycle c is placed in its wire lanes and is on the gearbox
interface in the block loaded in cycle c+1 (taken in c+2) if that block holds
the field. That is two cycles from late word to block (limit 2).

A field is due for the first block that holds it, and every field is also due
for the first block that holds a compensation byte, because the compensation
value needs every late word. The word makes its frame if the earlier of these
two blocks is loaded in cycle c+1 or later. Otherwise that block is replaced by
an error block, the frame ends, and the order's done outcome is ``LATE_MISS``.
A late miss and a missing commit are settled in the load cycle of the error
block. A field that still crosses a block boundary is due for the first of its
two blocks. A field that lies after the compensation field, in its block or a
later one, is therefore served only if its word arrives before the compensation
block is loaded. At 10G the deadlines move with the take cycles. A second word
for a field already received, or a word for a field the template does not
have, is ignored and counted (``late_duplicate``).

For example, take a 64-byte message with a 4-byte field at payload offset 60,
which ends on the last message byte, and the compensation field at offset 0,
sent in start lane 0 with no VLAN tag and no timestamps. The field lies in
lanes 2 to 5 of block 15 and the compensation field in lanes 6 and 7 of block
7 (`Start lane`_), so the field's word must be presented before the cycle in
which block 7 is loaded.

Commit point and abort
~~~~~~~~~~~~~~~~~~~~~~

A commit or abort presented in cycle c takes effect on blocks loaded in cycle
c+1 or later. An order reaches its commit point in the first cycle in which its
commit has been received and every late field of its template has been
received. At the commit point ``snd_nxt`` of the session advances by the
message length and the message joins the session's retransmit list. After it
the message is delivered to the peer exactly once in sequence space, if need be
by retransmission.

Before its commit point an order is aborted by any of the following, and the
first cause in time gives the outcome. Abort and commit presented in the same
cycle count as an abort. So does an abort in the cycle of the last late word
after the commit. A strategy abort presented in the same cycle as
another cause wins.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Outcome
     - Cause
   * - 0
     - ``COMMITTED``
     - The commit point was reached.
   * - 1
     - ``ABORTED``
     - ``stg_toe_abort``.
   * - 2
     - ``LATE_MISS``
     - A late field missed the block it is due for (`Late fields`_).
   * - 3
     - ``NO_COMMIT``
     - The block holding the terminate character was due and the commit had
       not been received. It is replaced by an error block.
   * - 4
     - ``LINK_FAULT``
     - A local or remote fault.
   * - 5
     - ``SESSION``
     - The session was drained or frozen.

If the order's start block has not been loaded when the abort takes effect, the
order is dropped with no wire activity. Otherwise the next loaded block is an
error block and the frame ends there. The load of the start block is the point
of no return, so an abort in the cycle between the load and the take still ends
the frame with an error block. Either way ``snd_nxt`` is unchanged and the
cells return to the free list.

The done for an order comes at most four cycles after its outcome is settled,
and dones come in the order of the arms.

Busy rules and back-to-back orders
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At most one order is undecided. A second arm is accepted while a committed
order is still on the wire, so long as that order's start block has been
loaded. It waits and starts at the first block the gap rule allows after that
frame. Each order is one TCP segment with PSH and ACK set.

Templates
---------

A template holds a message of 32 to 512 bytes, up to four late fields and
exactly one 16-bit compensation field, which it has even with no late fields. Late field ``i`` has an offset in the payload and a
size of 1 to 8 bytes. Fields do not overlap. The compensation field is two
bytes at any offset inside the message that no late field overlaps. It may lie
before, between or after the late fields and share a block with any of them,
and a late field may end on the last byte of the message. Where it lies sets
the deadline of every late field (`Late fields`_). The usual place is the
message trailer, after the last late field or in the block of the last one,
where every field keeps the deadline of its own block. A compensation field in
an earlier block than a late field pulls that field's deadline forward to the
compensation block, so the strategy has less time for its word.

When a template is committed, the engine computes its template sum: the 16-bit
one's complement sum of the message as big-endian 16-bit words from payload
offset 0, with the late and compensation bytes taken as zero (an odd length is
padded with a zero byte). The descriptor's declared sum ``D`` stands for the
late and compensation bytes together. The TCP checksum of an order is computed
at arm time over the pseudo-header, the TCP header, the template sum and ``D``.

As late words arrive the engine forms the actual late sum ``L``: the one's
complement sum of the late bytes, each byte weighted by the parity of its
payload offset (high byte at even offsets, low byte at odd). The compensation
value is ``C = D - L`` in one's complement, that is ``D + ~L``. At an even
offset the field carries ``C[15:8], C[7:0]``. At an odd offset it carries
``C[7:0], C[15:8]``. The checksum then holds for the bytes sent. Where ``C``
is zero it may be sent as 0x0000 or as 0xFFFF, which are the same value in
one's complement, so a checker compares the field modulo 0xFFFF.

Example: a template with one 4-byte price at payload offset 10 and the
compensation field at offset 60, ``D = 0x0000``. The price ``0x00012345``
gives ``L = 0x0001 + 0x2345 = 0x2346`` and ``C = 0x0000 + 0xdcb9 = 0xdcb9``,
sent as ``0xdc, 0xb9``.

Start lane
~~~~~~~~~~

An order starts in lane 0 or lane 4 of its start block. With start lane ``s``,
frame byte ``f`` (``f = 0`` is the first destination MAC byte) lies in block
``(s + 8 + f) div 8`` counted from the start block, at lane
``(s + 8 + f) mod 8``. With a TCP header of length ``H`` (54 bytes; plus 4
with a VLAN tag; plus 12 with timestamps), payload byte ``p`` is frame byte
``H + p``. The engine picks the lane that leaves fewer late fields crossing a
block boundary, with ties going to lane 0. A field of up to four bytes can
always be kept inside one block. The choice depends only on the template and
the session's layout, and the reference model computes it the same way.

Order frames on the wire
------------------------

Every frame the engine builds has this layout.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - Destination and source MAC
     - Session peer MAC, ``LOCAL_MAC``.
   * - 802.1Q tag
     - 0x8100 and the session TCI, if the session has VLAN enabled.
   * - EtherType
     - 0x0800.
   * - IPv4
     - Version 4, IHL 5, DSCP and ECN 0, total length, identification from a
       16-bit counter that increments on every IPv4 frame the engine starts to
       build, including frames dropped before their start block (so the
       values on the wire increase but may skip),
       DF set, fragment offset 0, TTL from ``IP_TTL``, protocol 6, header
       checksum, ``LOCAL_IP``, session peer IP.
   * - TCP
     - Session local and peer ports, sequence number, ACK number ``rcv_nxt``,
       data offset 5 (8 with timestamps), flags ACK (plus PSH with payload),
       window, checksum, urgent pointer 0.
   * - TCP options
     - With timestamps: NOP, NOP, kind 8 length 10, TSval, TSecr.
   * - Payload
     - The message, then zero padding to a 60-byte frame for pure ACKs.
   * - FCS
     - CRC-32 over the frame.

The window field is the session's advertised window (`Receive window`_)
shifted right by its receive scale. TSval is the free-running µs counter
(``US_COUNT``), and TSecr is the session's ``ts_recent``. Frames from the host
are sent as given, padded with zeros to 60 bytes, with the FCS appended.

Sequence numbers: an order carries ``snd_nxt`` as it was at the accept; a
retransmission carries the stored sequence number of its message; a pure ACK
carries ``snd_nxt``, except that while a committed order of the session waits
for its start block it carries that order's sequence number; a window probe
carries ``snd_nxt - 1`` and no payload.

The ACK number, window and timestamps of a frame are those of the cycle its
headers are built. The ACK state a frame carries counts as sent only when the
frame's terminate block is loaded. A frame that ends in an error block leaves
any pending ACK due.

Transmit scheduling
-------------------

The arbiter picks the next frame while the current one ends. An order goes
first. A pure ACK, retransmission or host frame that has waited longer than its
bound (``ACK_BOUND``, ``RETRANS_BOUND``, ``HOST_BOUND``, in cycles) goes ahead
of orders. Below that the order is ACK, then retransmission, then host frame,
round-robin across sessions within a class. A frame on the wire is never
preempted. A non-order frame that has been granted but whose start block has
not been loaded yields to an accepted order, unless it was granted past its
bound. A yielded frame is requested again, and a yielded retransmission whose
message is acknowledged in the meantime is dropped.

A due ACK therefore waits at most its bound plus one frame. A pure ACK is due
when a second unacknowledged in-order segment arrives, when ``ACK_DELAY_US``
has passed since the first unacknowledged segment, at once for an
out-of-order, duplicate or out-of-window segment and when data at ``rcv_nxt``
arrives while a later segment is held (it fills all or part of the gap), and
for a window update. A segment arrives when the engine processes it, at most
32 cycles after its last block. A pure ACK whose terminate block is loaded
before then acknowledges the first segment, and the second then waits as a
first one. An ACK that is due at once becomes due at most 32 cycles after the
last block of the segment's frame is presented on ``gbx_toe_rx_block``.

Any frame whose terminate block is loaded sends the ACK number it carries, so
an order or retransmission also settles a due ACK. Duplicate ACKs are the
exception. Every segment with data beyond ``rcv_nxt`` inside the window that
is held, or dropped because it cannot be held (`Receive processing`_), makes
one duplicate ACK due, and each is settled only by its own pure ACK frame that
carries that ``rcv_nxt``, so that the peer can count three of them and
retransmit at once. A window probe counts as a pure ACK here. For example,
three held segments that arrive back to back give three pure ACKs with the
same ACK number, even when an order goes out between them. Up to 15 duplicate
ACKs are kept due per session and further ones are lost. When ``rcv_nxt``
advances, the session's due duplicate ACKs are dropped, and the ACK due for
the advance goes out as usual. The next duplicate ACK of a session can be
granted while the one before it is on the wire. The wait bound of a session
runs from the first of its ACKs that became due and restarts only when none is
due or on the wire, so once it has passed ``ACK_BOUND`` the rest of the
session's duplicate ACKs go ahead of orders and follow each other with no
order frame between them. An ACK is due from the cycle it becomes due until
the terminate block of a frame that settles it is loaded, and a pure ACK is on
the wire from its grant to its terminate block.

Retransmission
--------------

Each session has an RTO timer in µs, from the µs tick (``TICK_PERIOD``). The
timer runs while data is outstanding and restarts on an ACK of new data. On
expiry the message at the head of the retransmit list is sent again, the RTO
doubles up to ``RTO_MAX``, and the session enters recovery with the recovery
point at ``snd_nxt``. An ACK of new data returns the RTO to the session's base
value. The ``EXPIRY_LIMIT``-th consecutive retransmission
expiry without an ACK of new data freezes the session instead of sending again.
A limit of 0 disables the freeze. The third duplicate ACK sends
the head message again and enters recovery. In recovery each ACK that advances
``snd_una`` short of the recovery point sends the new head message.

When nothing is outstanding and the usable window is smaller than the longest
valid template (of all valid templates, whatever the session's MSS), the timer runs with backoff and each expiry sends a window
probe. Probe expiries are counted apart from retransmission expiries, and any
ACK from the peer clears that count. The expiry after ``PROBE_LIMIT``
consecutive unanswered probes freezes the session (0 disables it). Probe expiries never count towards ``EXPIRY_LIMIT``.

A retransmission sends the first message that ``snd_una`` does not cover
completely, or a cut message (`Link faults`_), and only once its pool copy is
complete. It rebuilds the headers
with the current ACK number, window and timestamps and keeps the stored
sequence number and payload. If the peer moves the right edge of its window
left, an order accepted against the older window can be sent past the new edge.
The peer then drops it and it is retransmitted. An ACK that
covers a message while it is being retransmitted frees it when that frame
ends. The retransmission still goes out.

Receive processing
------------------

A received frame is checked at line rate. Frames with a bad FCS, a code error,
under 64 bytes or over 1518 bytes (1522 with a VLAN tag) are dropped and
counted. A good frame goes to the slow path when it is not IPv4 TCP, has IP
options or fragmentation, has a bad IP or TCP checksum (dropped and counted
instead), matches no ACTIVE, DRAINING or DRAINED session's tuple, or is for a
FROZEN session. On a session that is not FROZEN, a segment with RST, SYN, FIN
or URG set, without ACK, or acknowledging beyond ``snd_nxt`` freezes the
session, raises the interrupt and goes to the slow path.

The checks run in the order given, so a frame that matches no session goes to
the slow path with reason 3 whatever its flags. Otherwise the ACK is processed
first: ``snd_una`` advances to an ACK number
inside ``(snd_una, snd_nxt]``, ``snd_wnd`` is the window field shifted left by
the session's send scale, an ACK with no data, no window change and
``snd_una < snd_nxt`` that does not advance ``snd_una`` is a duplicate, and
``ts_recent`` is updated from the TSval of a segment whose sequence number is
``rcv_nxt`` (with or without data). Then the data:

* data starting at ``rcv_nxt`` is delivered and ``rcv_nxt`` advances, and
  data that starts before ``rcv_nxt`` and runs past it is delivered with its
  old bytes trimmed;
* data beyond ``rcv_nxt`` inside the window is held if fewer than eight
  segments are held in the whole engine and it overlaps none of them, else it
  is dropped with an immediate duplicate ACK;
* old, duplicate or out-of-window data is dropped with an immediate ACK;
* if no receive cell is free the segment is dropped without an ACK.

When ``rcv_nxt`` advances, a held segment that now starts at or before it is
delivered next, trimmed at the front where it overlaps.

Receive window
~~~~~~~~~~~~~~

The advertised window of a session is ``RX_WINDOW`` less the in-order bytes
that have been delivered into the buffer and not yet drained by the strategy.
Held out-of-order bytes start to count when ``rcv_nxt`` passes them, so the
right edge ``rcv_nxt + window`` never moves left except by the rounding of the
receive scale, which is less than one scale unit. The windows of all sessions
together may exceed the 16 KiB buffer.

A window update is judged each time the strategy takes a word from the payload
stream. It is judged on the right edge the peer can be told, ``rcv_nxt`` plus
the window rounded down to whole units of the receive scale (the window field
shifted left by the scale). The update is due when that edge lies at least the
smaller of the MSS and half of ``RX_WINDOW`` beyond the right edge carried by
the session's last frame whose terminate block was loaded (ACK number plus the
window field shifted left by the receive scale). Until the session's first
frame ends, that reference is ``STG_RCV_NXT`` plus ``RX_WINDOW`` rounded down
the same way, as of the activation. A frame that ends in an error block does
not move the reference. Because the window is rounded down, the carried edge
can lie left of the reference, and it then moves the reference left. When an
update becomes due, the rounded right edge of that moment becomes the
reference, so the words taken while it waits for its frame do not make a
second update due. Until a frame ends whose edge is greater than that
reference less one scale unit, a frame carrying an edge further left leaves
the reference. A frame built at or after that moment always
carries such an edge, because the unrounded edge never moves left. A frame
built before it and ending after it can carry an edge further left, which then
leaves the reference where it is. The update is a
pure ACK granted after it became due, and it becomes due at most 16 cycles
after the transfer of the word. For example, with ``RX_WINDOW`` 8192 and MSS
1460, a peer fills the window while ``stg_toe_rx_tready`` is low and gets an
ACK carrying a window of 0. When the strategy then takes three packets of 500
bytes, the update becomes due with the word that brings the bytes taken to
1,460 or more, in the third packet. At receive scale 14 with ``RX_WINDOW``
32,768 the edge moves in steps of 16,384 bytes. After 6,000 bytes have arrived
the frames carry a window field of 1, and the update becomes due with the word
that frees the whole window, carrying a field of 2. At receive scale 13 with
``RX_WINDOW`` 8192, a segment of 100 bytes that the strategy has not taken
makes the ACK carry a field of 0, which puts the reference 8,092 bytes left of
the one at activation. The word that takes the last of those bytes makes an
update due, carrying a field of 1.

A peer counts an ACK as a duplicate only if its window equals that of the ACK
before it (RFC 5681, section 2). From a segment that makes a duplicate ACK due
(`Transmit scheduling`_) until ``rcv_nxt`` next advances, every frame of the
session carries the window field of the session's last frame whose terminate
block was loaded, and no window update is judged, so the right edge stays
where the peer last saw it. A frame built before the segment and ending after
it sets the field for the frames built later, because it reaches the peer
first. When that last frame carried an older ACK number, the first duplicate
ACK is a new ACK to the peer anyway, and the frames carry the window field of
the cycle the duplicate ACK became due. A window update that became due before
the segment and has not gone out yet carries the held field too, and counts as
a duplicate ACK. The bytes taken meanwhile are advertised by the ACK of the
advance. A write that changes ``RX_WINDOW`` ends the hold. For example, with
``RX_WINDOW`` 8192, a session whose last ACK carried a window of 4192 gets a
segment past a hole after the strategy has taken 1,000 bytes. The duplicate
ACKs carry 4192, not 5192, however many bytes the strategy takes, and the ACK
that follows the filled hole carries the whole opening.

Receive payload stream
----------------------

Each delivered segment appears on ``toe_stg_rx_t*`` as one packet: payload
bytes in order from lane 0, ``tkeep`` contiguous from lane 0, ``tlast`` on the
segment's last word and ``tuser`` the session. The stream is in order per
session. Packets of different sessions are not interleaved. ``tvalid`` never
falls before the transfer, and the data does not change while it waits for
``tready``.

Slow path
---------

Frames for the host appear on ``toe_host_rx_t*`` from the destination MAC to
the last byte before the FCS, with ``tuser[7:5]`` the reason and
``tuser[4:0]`` the session where one matched (otherwise 0). Reasons: 0 other,
1 ARP, 2 ICMP, 3 unknown tuple, 4 SYN, FIN or RST, 5 frozen session,
6 unexpected segment. A frame that does not fit in the 4 KiB FIFO is dropped
whole and counted (``host_rx_rollback``). The FIFO holds 512 words of 8 bytes
and 64 frames. A frame fits when its words fit beside those of the frames kept
and not yet read, and up to five words already read for the stream do not
count. Frames are delivered whole.

Frames from the host arrive on ``host_toe_tx_t*`` without FCS, up to 1518
bytes. A frame is sent only once it is complete in the 2 KiB FIFO. Frames under
60 bytes are padded with zeros. ``tkeep`` must be contiguous from lane 0 and
all ones except on the last word. A frame longer than 1518 bytes is dropped and
counted (``host_tx_drop``). A frame of zero bytes is dropped without a count.

Registers
---------

The register port is AXI4-Lite with 32-bit data. One read and one write may be
outstanding. ``wstrb`` is ignored (every write is a full word). Addresses not
in the map read as zero and ignore writes, with response OKAY. Writes to
read-only registers are ignored. Access types: RW read-write, RO read-only,
W1C write one to clear, C command (a write triggers it, reads return zero).
A write takes effect in the cycle after both its address and data have been
taken, and a snapshot or command sees the state of that cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 14 48

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x47465401
     - Block identifier.
   * - 0x0004
     - ``STATUS``
     - RO
     - 0
     - 0 ``INIT_DONE``, 1 ``BLOCK_LOCK``, 2 ``HI_BER``, 3 ``LOCAL_FAULT``
       (loss of lock, high BER or a received local fault), 4
       ``REMOTE_FAULT`` (received), 5 ``SPEED_25G``, 6 ``RX_LOCAL_FAULT``
       (received local fault).
   * - 0x0010
     - ``LOCAL_MAC_LO``
     - RW
     - 0
     - MAC bytes 2 to 5; byte 5 (last on the wire) in bits 7:0.
   * - 0x0014
     - ``LOCAL_MAC_HI``
     - RW
     - 0
     - 15:0 MAC bytes 0 and 1; byte 0 in bits 15:8.
   * - 0x0018
     - ``LOCAL_IP``
     - RW
     - 0
     - IPv4 address, first byte on the wire in bits 31:24.
   * - 0x001C
     - ``IP_TTL``
     - RW
     - 64
     - 7:0 TTL.
   * - 0x0020
     - ``TICK_PERIOD``
     - RW
     - 3125
     - 15:0 µs tick period in eighths of a clock cycle, at least 256 (32
       cycles). Tests may shorten it to speed up the timers.
   * - 0x0024
     - ``RX_WINDOW``
     - RW
     - 8192
     - 15:0 receive window size in bytes, per session.
   * - 0x0028
     - ``ACK_DELAY_US``
     - RW
     - 40
     - 15:0 delayed-ACK timeout in µs.
   * - 0x002C
     - ``ACK_BOUND``
     - RW
     - 1024
     - 15:0 wait bound of a due pure ACK, in cycles.
   * - 0x0030
     - ``RETRANS_BOUND``
     - RW
     - 4096
     - 15:0 wait bound of a retransmission, in cycles.
   * - 0x0034
     - ``HOST_BOUND``
     - RW
     - 8192
     - 15:0 wait bound of a host frame, in cycles.
   * - 0x0038
     - ``LIMITS``
     - RW
     - 0x0000_0F08
     - 3:0 ``EXPIRY_LIMIT``, 11:8 ``PROBE_LIMIT``.
   * - 0x003C
     - ``RTO_MAX``
     - RW
     - 2000000
     - 20:0 largest RTO in µs.
   * - 0x0040
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 session frozen, 1 ``LOCAL_FAULT``, ``REMOTE_FAULT`` or
       ``RX_LOCAL_FAULT`` changed (the state at reset is not a change), 2 host
       frame dropped.
   * - 0x0044
     - ``IRQ_MASK``
     - RW
     - 0
     - Same bits; 1 enables the cause. ``toe_host_irq`` is the OR of enabled
       status bits.
   * - 0x0048
     - ``FROZEN``
     - W1C
     - 0
     - Bit ``s`` set when session ``s`` enters FROZEN for any reason, the
       ``FREEZE`` command included. ``IRQ_STATUS`` bit 0 is set with it.
   * - 0x004C
     - ``US_COUNT``
     - RO
     - 0
     - Free-running µs counter.
   * - 0x0050
     - ``POOL_FREE``
     - RO
     - 512
     - 9:0 free pool cells (0 until ``INIT_DONE``). A cell counts as free from
       its return to the pool until an accepted arm reserves it.
   * - 0x0054
     - ``HOST_LEVEL``
     - RO
     - 0
     - 12:0 bytes of frames kept for the host and not yet taken, 27:16 bytes
       accepted from the host and not yet sent.
   * - 0x0060 + 4j
     - ``COUNT[32+j]``
     - RO
     - 0
     - Event counters 32 to 39, as ``COUNT[i]``. Counters 36 to 39 are
       reserved and read as zero.
   * - 0x0080 + 4i
     - ``COUNT[i]``
     - RO
     - 0
     - Event counters 0 to 31, 32-bit, wrapping (`Counters`_).
   * - 0x0100
     - ``STG_PEER_MAC_LO``
     - RW
     - 0
     - Staging record: peer MAC bytes 2 to 5.
   * - 0x0104
     - ``STG_PEER_MAC_HI``
     - RW
     - 0
     - 15:0 peer MAC bytes 0 and 1.
   * - 0x0108
     - ``STG_PEER_IP``
     - RW
     - 0
     - Peer IPv4 address.
   * - 0x010C
     - ``STG_PORTS``
     - RW
     - 0
     - 31:16 local port, 15:0 peer port.
   * - 0x0110
     - ``STG_VLAN``
     - RW
     - 0
     - 16 VLAN enable, 15:0 TCI.
   * - 0x0114
     - ``STG_OPTIONS``
     - RW
     - 0
     - 0 timestamps enable, 7:4 send scale (peer's), 11:8 receive scale
       (ours), 26:16 MSS.
   * - 0x0118
     - ``STG_SND_NXT``
     - RW
     - 0
     - First sequence number to send (``snd_una = snd_nxt`` at activation).
   * - 0x011C
     - ``STG_RCV_NXT``
     - RW
     - 0
     - Next sequence number expected from the peer.
   * - 0x0120
     - ``STG_SND_WND``
     - RW
     - 0
     - Peer's window in bytes, already scaled.
   * - 0x0124
     - ``STG_TS_RECENT``
     - RW
     - 0
     - Initial ``ts_recent``.
   * - 0x0128
     - ``STG_RTO``
     - RW
     - 0
     - 20:0 base RTO in µs (20 to 2,000,000).
   * - 0x012C
     - ``STG_QUOTA``
     - RW
     - 0
     - 9:0 pool cell quota.
   * - 0x0140
     - ``SESSION_CMD``
     - C
     - 0
     - 2:0 command (1 activate, 2 drain, 3 freeze, 4 remove, 5 snapshot),
       12:8 session.
   * - 0x0144
     - ``SESSION_CMD_STATUS``
     - RO
     - 0
     - 0 busy, 1 last command refused.
   * - 0x0180 + 4s
     - ``SESSION_STATE[s]``
     - RO
     - 0
     - 2:0 state (0 FREE, 1 ACTIVE, 2 DRAINING, 3 DRAINED, 4 FROZEN),
       11:8 generation.
   * - 0x0200
     - ``SNAP_SESSION``
     - RO
     - 0
     - 4:0 session of the last snapshot.
   * - 0x0204
     - ``SNAP_SND_UNA``
     - RO
     - 0
     - ``snd_una``.
   * - 0x0208
     - ``SNAP_SND_NXT``
     - RO
     - 0
     - ``snd_nxt``.
   * - 0x020C
     - ``SNAP_SND_WND``
     - RO
     - 0
     - ``snd_wnd`` in bytes.
   * - 0x0210
     - ``SNAP_RCV_NXT``
     - RO
     - 0
     - ``rcv_nxt``.
   * - 0x0214
     - ``SNAP_TS_RECENT``
     - RO
     - 0
     - ``ts_recent``.
   * - 0x0218
     - ``SNAP_CELLS``
     - RO
     - 0
     - 9:0 pool cells held by the session, counted from the accept that
       reserves them until each is back in the pool.
   * - 0x0300 + 4k
     - ``TMPL_LINE[k]``
     - RW
     - 0
     - Line buffer, k = 0 to 7: message bytes 4k to 4k+3 of a 32-byte line,
       byte 4k in bits 7:0.
   * - 0x0320
     - ``TMPL_LENGTH``
     - RW
     - 0
     - 9:0 message length.
   * - 0x0324
     - ``TMPL_LATE_EN``
     - RW
     - 0
     - 3:0 late field enables.
   * - 0x0328 + 4i
     - ``TMPL_LATE[i]``
     - RW
     - 0
     - Late field i: 8:0 payload offset, 19:16 size in bytes.
   * - 0x0338
     - ``TMPL_COMP``
     - RW
     - 0
     - 8:0 compensation field offset.
   * - 0x033C
     - ``TMPL_DECLARED``
     - RW
     - 0
     - 15:0 declared late sum ``D``.
   * - 0x0340
     - ``TMPL_CMD``
     - C
     - 0
     - 1:0 op (0 write line, 1 write descriptor, 2 commit, 3 invalidate),
       7:4 template, 11:8 line (write line only).
   * - 0x0344
     - ``TMPL_STATUS``
     - RO
     - 0
     - 0 busy, 1 last commit refused, 31:16 template sum of the last commit.
   * - 0x0348
     - ``TMPL_VALID``
     - RO
     - 0
     - 15:0 valid bit per template.

A read returns its data at most 4 cycles after its address is taken. A write
to ``SESSION_CMD`` or ``TMPL_CMD`` while its busy bit is set is ignored. Every
session command completes within 64 cycles of its write, and a template
command within 2,000 cycles when no order holds the template. A command that
completes clears busy. Software polls busy. No session command waits for
another session. A drain or remove completes once it is accepted, and the
session reaches DRAINED or FREE later (`Session commands`_), which software
sees in ``SESSION_STATE``. Session command codes 0, 6 and 7 are refused at
once without setting busy. The sum in ``TMPL_STATUS`` changes only on a commit
that is not refused.

Session commands
~~~~~~~~~~~~~~~~

``ACTIVATE`` from FREE copies the staging record into the session in one cycle,
bumps its generation and makes it ACTIVE. From any other state it is refused.
``DRAIN`` from ACTIVE makes the session DRAINING: new arms are refused, an
order of the session that has not reached its commit point is aborted
(outcome ``SESSION``), and a committed order of the session waiting for its
start block is sent normally. Retransmission and ACK processing go on. The
session becomes DRAINED when ``snd_una = snd_nxt`` and no frame, pool write,
retransmission read or reclaim of the session is in flight. ``FREEZE`` from
ACTIVE, DRAINING or DRAINED makes it FROZEN: an uncommitted order is aborted,
a committed order is sent, a frame whose start block is loaded finishes, and no
new frame of the session starts after those. ``REMOVE`` from DRAINED or
FROZEN is accepted at once and completes. The session keeps its state while
the remove waits until nothing of the session is in flight and until its
queued in-order receive payload has left the payload stream (held out-of-order
segments do not hold it up). Then the engine returns its pool cells,
frees its held out-of-order segments, clears its tuple and makes it FREE.
Removes of several sessions may wait at once, and commands for other sessions
complete meanwhile. The wait has no bound of its own, because it lasts until
the strategy takes the payload. While a remove waits, ``ACTIVATE`` and
``DRAIN`` of its session are refused (the state is not FREE or ACTIVE),
``FREEZE`` of a DRAINED session makes it FROZEN and the remove still follows,
and a second ``REMOVE`` is accepted and changes nothing.
``SNAPSHOT`` copies the session's sequence state and cell count into the
``SNAP_*`` registers in one cycle. A snapshot in a cycle in which the state
changes reads the value from before the change.

Template commands
~~~~~~~~~~~~~~~~~

Write line stores the line buffer as line 0 to 15 of the template and makes the
template invalid until it is committed again, so arms of it are refused
``TEMPLATE`` and its ``TMPL_VALID`` bit is clear. Write descriptor stores the
``TMPL_*`` descriptor registers, which take effect at the next commit. Commit
checks the descriptor (length 32 to 512, field sizes 1 to 8, fields inside the
message and not overlapping, compensation field inside the message and
overlapping no late field), sums the template and makes it valid, or refuses it
and leaves it invalid. The template memory is not cleared at reset, so a line
that has not been written since reset holds unknown bytes. A commit that covers
such a line is not refused, but its sum and the bytes its orders send are
unknown. Invalidate makes it invalid. Arms after an invalidate are refused
``TEMPLATE``. A write, commit or invalidate of a template that an accepted
order uses waits (busy) until that frame has read the template, so every
accepted order goes out with the content it was armed with, even one armed in
the cycle the command is taken.

Counters
~~~~~~~~

``COUNT[i]`` counts event ``i`` of this list. Counters 0 to 31 are at
0x0080 + 4i and counters 32 and up at 0x0060 + 4(i - 32).

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - i
     - Event
     - Counted when
   * - 0
     - ``host_tx_drop``
     - A host frame over 1518 bytes was dropped.
   * - 1
     - ``tcp_tx_freeze``
     - A session froze on retransmission or probe expiries.
   * - 2
     - ``pure_ack_frame``
     - A pure ACK or window probe frame ended with its terminate block.
   * - 3
     - ``retransmit_frame``
     - A retransmission ended with its terminate block.
   * - 4
     - ``window_probe``
     - A window probe was scheduled.
   * - 5
     - ``fast_retransmit``
     - A third duplicate ACK scheduled a retransmission.
   * - 6
     - ``rto_expiry``
     - An RTO expired with data outstanding.
   * - 7
     - ``late_duplicate``
     - A late word was ignored.
   * - 8
     - ``stray_command``
     - A commit or abort was ignored.
   * - 9
     - ``order_late_miss``
     - An order ended ``LATE_MISS``.
   * - 10
     - ``order_abort``
     - An order ended with any outcome other than ``COMMITTED``.
   * - 11
     - ``order_commit``
     - An order reached its commit point.
   * - 12
     - ``arm_refuse``
     - An arm was refused.
   * - 13
     - ``arm_accept``
     - An arm was accepted.
   * - 14
     - ``host_tx_frame``
     - A host frame was sent.
   * - 15
     - ``host_rx_rollback``
     - A frame for the host was dropped.
   * - 16
     - ``rx_delivered_segment``
     - A segment was delivered in order.
   * - 17
     - ``tcp_rx_freeze``
     - A received segment froze a session.
   * - 18
     - ``tcp_rx_old_drop``
     - Old, duplicate or out-of-window data was dropped.
   * - 19
     - ``tcp_rx_no_cell_drop``
     - A segment found no free receive cell.
   * - 20
     - ``tcp_rx_ooo_drop``
     - An out-of-order segment could not be held.
   * - 21
     - ``tcp_rx_slow_frame``
     - A good frame went to the slow path.
   * - 22
     - ``tcp_rx_checksum_error``
     - A frame had a bad IP or TCP checksum.
   * - 23
     - ``mac_tx_error_block``
     - An error block was sent.
   * - 24
     - ``mac_tx_frame``
     - A frame ended with its terminate block.
   * - 25
     - ``mac_rx_code_error``
     - A received frame had a code error.
   * - 26
     - ``mac_rx_oversize``
     - A received frame was oversize.
   * - 27
     - ``mac_rx_runt``
     - A received frame was under 64 bytes.
   * - 28
     - ``mac_rx_crc_error``
     - A received frame had a bad FCS.
   * - 29
     - ``mac_rx_good``
     - A good frame was received.
   * - 30
     - ``pcs_lock_lost``
     - Block lock was lost.
   * - 31
     - ``pcs_errored_block``
     - A received block was malformed (bad sync header, bad block type or bad
       control or O code) while block lock was held. A 0x1E block of valid
       control codes is not counted, even when it holds error codes.
   * - 32
     - ``pcs_illegal_sequence``
     - The receive state machine replaced a block of type C, S, D or T with
       error characters (`Decoding and the receive state machine`_).
   * - 33
     - ``pcs_hi_ber``
     - High BER was declared.
   * - 34
     - ``pcs_rx_local_fault``
     - A received local fault was declared.
   * - 35
     - ``mac_tx_oversize``
     - A frame was cut by an error block at its 192nd block, because it did
       not end there (`Transmit`_).

Link faults
-----------

A local fault is a loss of lock, high BER or a received local fault, and a
remote fault is a received remote fault (`Receive`_). When a local or remote
fault appears, an order that has not reached its commit
point is aborted (outcome ``LINK_FAULT``). A committed frame on the wire ends
in an error block, then runs on with its output muted so that its pool copy is
completed. It is due for retransmission as soon as that muted run ends, and
goes out once the link is back. Other frames on the wire
end in an error block and are requested again.

More exactly, an order frame that ends in an error block after its commit
point makes that message due for retransmission, with no backoff and no expiry
counted, whether or not earlier messages of the session are still
unacknowledged. The retransmission waits until its pool copy is complete and
the fault has cleared, and is then scheduled as in `Transmit scheduling`_. It
goes ahead of a retransmission of the session's first message that is due at
the same time. An order cut before its commit point sent nothing that the
peer can hold, so it makes nothing due.

For example, take a session with messages A and B sent and not yet
acknowledged, and order C committed and cut by a fault. Once the link is back C
goes out, and A and B are not sent again unless their RTO expires or the peer
asks for them with duplicate ACKs. If the next order D is cut before its
commit point, nothing is sent again for it.

A session keeps one cut message at a time. If a second committed order of the
session is cut while the first still waits for its retransmission, the second
is sent again only by the usual rules of `Retransmission`_. A cut message
stops waiting when a retransmission of it ends with its terminate block, or
when an ACK covers it.

The transmitter follows ``STATUS`` with no delay. Take a fault that rises in
``STATUS`` in cycle f. For the undecided order it acts as a strategy abort
presented in cycle f would. An order whose commit point is in cycle f-1 or
earlier is committed, and an order still undecided in cycle f ends
``LINK_FAULT``, so a commit presented in cycle f loses to the fault, as it
would to an abort. A strategy abort presented in cycle f, or a late miss or
missing commit settled in cycle f, gives its own outcome instead. An order
armed in cycle f-2 or f-1 is accepted and ends ``LINK_FAULT``, because its
commit can come in cycle f at the earliest.

On the wire the fault acts one load earlier than that abort would. In every
cycle in which ``STATUS`` shows a fault, the block loaded is an error block if
a frame is in progress, and otherwise a remote fault ordered set (local fault)
or an idle block (remote fault). No start block is loaded in such a cycle. A
frame in progress therefore ends with the first block loaded in cycle f or
later, and a frame whose terminate block was loaded in cycle f-1 or earlier is
complete and is not sent again. An order that ends ``LINK_FAULT`` never has its
terminate block loaded, because its commit point would have to lie before the
load, in cycle f or later, and every load from f on carries the error block.

For example, at 25G take an order whose terminate block would be loaded in
cycle L, and a fault that rises in ``STATUS`` in cycle L-4. A commit presented
in cycle L-5 commits the order. Block L-4 is an error block, so the frame is
cut and the message is retransmitted once the link is back. A commit presented
in cycle L-4 or later ends the order ``LINK_FAULT`` with the same error block.
If the fault rises in cycle L+1 instead, a commit presented by cycle L-1 lets
the terminate block go in cycle L, and the message is sent once.

The fall is followed in the same way. Take a fault that falls in ``STATUS`` in
cycle g, the first cycle without it. An arm presented in cycle g-1 is refused
``LINK_FAULT`` and an arm presented in cycle g is checked as usual. The blocks
loaded from cycle g on are idle blocks unless a frame starts, and a start block can be loaded from
cycle g on. A retransmission that a cut frame made due becomes eligible once
its pool copy is complete and the fault has cleared. It then waits as any
retransmission does, at most ``RETRANS_BOUND`` cycles plus one frame.

A committed order still waiting for its start block when a fault appears is
not aborted. It stays waiting and is sent as a normal order frame at the
first block that the gap rule allows once the fault has cleared and, if the
fault cut a committed order frame, that frame has finished its muted run. It
therefore goes out exactly once unless its RTO expires before that. In that
case the retransmission request waits for the order's pool copy and follows
it. The muted run takes the block slots that the cut frame's remaining blocks
would have taken, up to and including the block that holds its last message
byte, so it ends no later than that frame would have ended without the fault.
For example, a 512-byte order in start lane 0 with no VLAN tag and no
timestamps has its last message byte in block 71. If a fault cuts it early and
clears before its muted run ends, an order waiting behind it starts in the
first block after the one that block 71 would have taken that the gap rule
allows. If the fault falls in cycle g after the muted run has ended, the
waiting order starts in the first block loaded in cycle g or later that the
gap rule allows.

Meeting points
--------------

This section gives the outcome wherever two requests meet on one address or
resource.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Abort and commit in one cycle.
     - Abort.
   * - Commit presented in the cycle a fault rises in ``STATUS``.
     - ``LINK_FAULT`` (`Link faults`_).
   * - Arm in the cycle the previous order reaches its commit point.
     - Not refused ``BUSY`` for it if its start block is loaded; otherwise
       ``BUSY``.
   * - Arm in the cycle the undecided order is aborted.
     - Not refused ``BUSY`` for that order, whether or not its start block
       has been loaded.
   * - Abort before the start block is loaded.
     - Dropped, no wire activity.
   * - Abort from the cycle of the start block's load to the terminate.
     - Error block in the next loaded block.
   * - Abort after the commit point.
     - Ignored and counted (``stray_command``): nothing is undecided.
   * - Order accepted while a non-order frame is granted but its start block
       is not loaded.
     - The non-order frame yields, unless granted past its bound, and is
       requested again. An order counts as accepted in the cycle after its
       arm.
   * - Order accepted in the cycle a non-order frame's start block is loaded.
     - That frame goes out; the order follows after the gap.
   * - ACK covering a message under retransmission.
     - The retransmission goes out whole; the cells are freed when its frame
       ends.
   * - Template write, commit or invalidate while an order of it is armed or
       on the wire.
     - Waits until the frame has read the template.
   * - Drain or freeze with an uncommitted order of the session.
     - The order is aborted, outcome ``SESSION``.
   * - Drain or freeze with a committed order of the session not yet started.
     - The order is sent; the session is busy until it ends.
   * - Activation while a segment for the slot is being received.
     - The tuple is looked up once per frame, early in the frame. A frame
       whose slot is activated after its lookup goes to the slow path with
       reason 3 (unknown tuple) and session 0.
   * - Remove while the session's payload is queued on the stream.
     - Remove waits until the payload has been taken. ``SESSION_CMD`` is not
       busy meanwhile, and commands for other sessions complete.
   * - Snapshot in a cycle sequence state changes.
     - The snapshot holds the values from before the change.
   * - Register access to the template or header image RAM while the
       datapath uses it.
     - The register access waits; the datapath is never stalled by it.
   * - Pure ACK due while a committed order of the session waits to start.
     - The ACK carries the order's sequence number.
   * - Order or retransmission of a session that is owed duplicate ACKs.
     - It settles the ordinary due ACK but no duplicate. Each owed duplicate
       still goes out as its own pure ACK.
   * - Link fault while a committed order waits for its start block.
     - The order is not aborted. It starts after the fault clears.
   * - Link fault that ends an order frame after its commit point.
     - That message is due for retransmission at once and goes out once its
       pool copy is complete and the fault has cleared.
   * - Link fault that ends an order frame before its commit point.
     - Nothing is due for retransmission.
   * - Remove waiting while a command for another session is written.
     - The command completes within its bound, and the remove still waits
       for its own session.
