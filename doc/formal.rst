Formal proofs
=============

We prove two things with SymbiYosys: that the transmit MAC and PCS never leave
a frame open on the wire, and that the retransmit pool never loses or
duplicates a cell. Each proof lives in its own folder under ``formal/``. The
harness module ``gft_<name>_formal`` instantiates the unit unchanged, drives
its inputs as free variables, restricts them to legal traffic with ``assume``
statements, and states every property as a clocked ``assert property`` of one
expression, which is the form the Yosys front end accepts. The harnesses read
internal signals through hierarchical names and keep their own reference state
(a descrambler, a cell owner table), so the properties are not restatements of
the RTL.

Run every proof with ``make formal``, which calls::

    formal/run_formal.sh build/formal

The script runs each task of each ``.sby`` file in parallel, prints one line
per task and ``N passed, N failed`` last, and exits non-zero unless every
task reports PASS. Proof folders named after the build folder run alone, for
example the engine's two::

    formal/run_formal.sh build/formal frame_termination tx_pool

A name with no ``.sby`` file of that name in its folder fails the run. A time-out, an error or an undecided proof counts as a
failure. The frame tasks are limited to five minutes and the pool tasks to
thirty, which leaves room for a loaded machine.

Frame termination
-----------------

``formal/frame_termination`` connects ``gft_mac_tx`` to ``gft_pcs_tx`` as in
the top level and watches the 66-bit blocks at the gearbox interface. The
harness takes the block presented in the cycle after each request,
descrambles it with the last 58 bits of the block taken before it, and
classifies it by sync header and block type. It tracks whether a frame is
open on the wire and how many blocks it has had since its start block.

The frame builder is replaced by free inputs. Any pre-block may be presented,
valid or not, with any flags and data, in any cycle, including error and mute
pre-blocks, a missing pre-block in the middle of a frame and frames of any
length. The start bypass (``frame_mactx_start`` and its lane) is free as
well. The one assumption is the bypass contract of the frame builder, which
its checker asserts: the bypass asks for a start only in a cycle that presents
no pre-block.

The length of a frame is bounded by the MAC itself. It counts the blocks of
the frame on the wire, and pre-block ``MAX_BLOCKS`` - 1, counting the start as
pre-block 0, must be the frame's last or it goes out as an error block. The
harness passes its ``MAX_BLOCKS`` to the MAC, and the proof runs with 192,
the MAC's default and the pre-blocks of the longest frame the specification
allows. For example, a tagged frame of 1522 bytes with FCS that starts in
lane 4 has its preamble and SFD in wire bytes 5 to 11 of the start block and
the next block, and its last byte before the FCS in wire byte 1529, which is
in pre-block 191.

The gearbox request and both link fault bits are free in every cycle, so the
proof covers 25G, 10G and any other request pattern.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Statement
   * - ``a_frame_bound``
     - A terminate or error block is taken no later than block ``MAX_BLOCKS``
       after a start block. The FCS of a frame whose last byte is in
       pre-block ``MAX_BLOCKS`` - 1 can spill into block ``MAX_BLOCKS``.
   * - ``a_block_sequence``
     - Between frames only idle or ordered-set control blocks (type 0x1E or
       0x4B) and start blocks (0x78, 0x33) are taken. Inside a frame only data
       blocks, terminate blocks and all-/E/ error blocks are taken.
   * - ``a_no_start_after_error``
     - No start block is taken right after an error block. A Clause 49
       receiver replaces such a start with error characters.
   * - ``a_no_error_after_term``
     - No error block is taken right after a terminate block. A Clause 49
       receiver would discard the frame that the terminate ended.
   * - ``a_block_holds``
     - The block output changes only in the cycle after a request.
   * - ``a_scrambler_state``, ``a_history``, ``a_frame_state``,
       ``a_mac_state``, ``a_held_block``
     - Helper invariants that make the proof inductive: the scrambler state
       equals the last 58 payload bits on the output, the harness history
       matches the taken blocks, the harness frame state follows the PCS, the
       PCS frame state, MAC state and the MAC's block count agree, and the type of the
       block in the PCS register matches the wire. While that block is an
       error block the MAC is between frames with no gap counted and no start
       allowed, and while it is a terminate block the MAC is between frames.

The ``prove`` task proves all of them by k-induction at depth 4, so the result
is unbounded in time. The ``cover`` task runs with ``MAX_BLOCKS`` = 8, so that
the longest allowed frame (a terminate in the eighth block after the start) is
reached within a few cycles, and shows that it, an error block inside a
frame, a frame cut by the length guard and a start block two blocks after an
error block are all reachable.

Because the builder is free, the bound holds on the wire whatever the frame
builder does. What it leaves out: the CRC and FCS values, the data bytes, the
inter-frame gap rule and the content of ordered sets.

Pool ownership
--------------

``formal/tx_pool`` instantiates ``gft_tx_pool`` with ``NUM_CELLS`` = 8. The
harness keeps a reference owner for every cell (free, reserved, listed or
returning, with its session and its reservation tag) and reference counts of
free cells and of the cells listed for each session. Released cells go straight
back to the prefetch queue, and reclaimed cells pass through the return queue
and count against their session until they reach the free list. The reference
also keeps the session lists at the message level: every listed message is
named by its first cell and has a cell count, the next message of its session
and its place in the list. The reference follows the events at the pool's
ports (reserve, release, commit) and two internal ones, the reclaimer's output
(``reclaim_push`` with its cells) and the return queue's pop.

The inputs are legal but otherwise free:

* a reservation takes 1 to 4 cells, no more than ``ready``, only after the
  initialization sweep, and only while no other reservation is open unless
  that one ends in the same cycle;
* a commit or release ends the open reservation, never both at once, and a
  commit carries the reserved cells and a length of 32 to 512 bytes that
  needs exactly that many cells;
* a session is removed only while the pool reports it idle (``busy`` low) and
  it holds no reservation, and it is not reserved for again until its cells
  are back;
* pool writes come at most every second cycle, to any cell with any tag, and
  reads use any cell;
* at most one lookup is outstanding, and locks, frame ends and ``snd_una`` are
  free in every cycle.

Sessions are limited to 0 and 1, which is the smallest case in which two
lists compete for the reclaimer. The cell data RAM has no part in ownership,
so its macro is cut out and its read data is free.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Statement
   * - ``a_cell_count``
     - After the sweep, the free list, the prefetch queue and the cells held
       by all sessions (reserved, listed or in the return queue) add up to 8.
   * - ``a_free_count``
     - ``pool_all_free_count`` equals the reference count of free cells.
   * - ``a_held_count``
     - Each session's held count equals its reserved, listed and returning
       cells in the reference, and unused sessions hold nothing.
   * - ``a_free_unique``
     - No cell appears twice in the free list, prefetch queue and return
       queue together. A cell is in the free list or prefetch queue exactly
       when the reference calls it free, and in the return queue exactly when
       it calls it returning.
   * - ``a_reserve_free``
     - The cells handed to a reservation are free and distinct, so a reserved
       cell is never handed out again before its release or reclaim.
   * - ``a_reclaim_listed``
     - The cells that the reclaimer returns are distinct, listed for the
       reclaimed session, no more than that session has listed, and exactly
       the cells of that session's oldest message. So messages leave a list
       in the order they were committed.
   * - ``a_write_owner``
     - A write reaches the RAM only in a cell that is reserved or listed
       under the tag that the write carries.
   * - ``a_reference``, ``a_ready``, ``a_init``, ``a_free_list_pointers``,
       ``a_reservation``, ``a_owned``
     - Helper invariants of the free side: the reference counts stay within 8
       and add up to 8 with the return queue, the return queue keeps each
       cell's session, the sweep state, the queue bounds, the free-list
       pointers and the open reservation agree with the reference, and the
       owned bits and tags of the cells are those of the reference.
   * - ``a_lists``, ``a_messages``, ``a_table_read``
     - Helper invariants of the list side: the list heads, tails and flags
       agree with the reference, every message record and link in the tables
       holds the reference cells and next message, the places in a list run
       from 0 at the head to the tail, and the table read and decision in
       flight belong to the head of their session. A lookup of a session's
       cut message reads another cell and changes no list, so only its
       session is checked.
   * - ``a_partition``
     - After the sweep every cell is in exactly one place: the free list and
       prefetch queue, the return queue, the open reservation, or the cells
       that a listed message's record names. A cell is named by a record
       exactly when the reference calls it listed.
   * - ``a_list_lengths``
     - The cell counts of a session's messages add up to the session's listed
       cells, and a list has no more messages than cells.
   * - ``a_list_tails``
     - The pool's last cell of each list's tail message is the last cell its
       record names, and no two messages of a session hold the same place, so
       nothing follows the tail.
   * - ``a_message_chains``
     - Each message's cell count matches its length, and every cell of its
       chain belongs to its session.

The proof has five tasks. The ``free_side`` task cuts the session lists off
at the reclaimer's outputs and lets the reclaimer return any cells that
``a_reclaim_listed`` allows. It proves every property above except the
list-side ones by k-induction, so the free list, the prefetch queue, the
reservation, the listed cells and the return queue together never lose or
duplicate a cell, and no write lands in a cell that its writer does not own,
with no bound on time.

The ``whole_small`` task runs the whole pool, session lists included, at
``NUM_CELLS`` = 4 and proves every property, ``a_reclaim_listed`` and the
list-side invariants among them, by k-induction at depth 1. It leaves the
reclaimer's ``covered`` decision free, so the proof holds whatever
``snd_una`` does. This is the unbounded proof of the lists: messages leave a
list whole and in the order they were committed, their cells go back to the
free list and are reserved again, and no cell is lost or duplicated on the
way. Four cells still hold two sessions with lists of up to four messages,
a message of four cells and the prefetch queue's refill from the free list.

The ``whole`` task runs the same harness at 8 cells as a bounded check of 15
cycles from reset. The sweep takes the first nine cycles, so 15 cycles reach
the first reclaim (cycle 14) but not its cells' return to the free list.

The whole-pool invariants ``a_partition``, ``a_list_lengths``,
``a_list_tails`` and ``a_message_chains`` were added to keep an 8-cell
induction at depth 1. They hold in every task, so ``whole_small`` proves them
at 4 cells and ``whole`` checks them for 15 cycles at 8. With them, the
k-induction of ``whole_small`` at 8 cells was tried twice outside ``make
formal``, on the loaded machine of the results below:

* at depth 1 with bitwuzla and with yices, the base case passed in under a
  minute and neither solver had decided the induction step after 22 minutes.
  PDR (abc ``pdr``) on the same model reached frame 17 in 20 minutes without
  converging;
* with the harness's counters cut to the width they need, both solvers were
  still on the induction step when the 30-minute limit of the pool tasks
  stopped them.

Neither run returned a counterexample to the step. While the invariants were
written, each failing step at 8 cells came back within a minute, and at 4
cells the solvers decide the step in about 10 s. So what blocks the 8-cell
proof appears to be the size of the step problem rather than a missing
invariant, and at 8 cells the lists stay bounded.

The ``cover`` task (8 cells) and the ``cover_small`` task (4 cells) show that
a reclaim, the release of a four-cell reservation and a new reservation of a
reclaimed cell (``c_reuse``) are reachable, so the proofs are not vacuous.

What it leaves out: the rule that only covered and written messages are
reclaimed, retransmission locks and the data in the cells.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 28 22 22 14 14

   * - Task
     - Engine
     - Result
     - Depth
     - Run time
   * - ``frame_termination_prove``
     - smtbmc, yices
     - proved (k-induction)
     - 4
     - 20 s
   * - ``frame_termination_cover``
     - smtbmc, yices
     - all four covers reached
     - 16
     - 33 s
   * - ``tx_pool_free_side``
     - smtbmc, bitwuzla
     - proved (k-induction)
     - 2
     - 381 s
   * - ``tx_pool_whole``
     - smtbmc, bitwuzla
     - passed (bounded)
     - 15 cycles
     - 403 s (see below)
   * - ``tx_pool_whole_small``
     - smtbmc, bitwuzla
     - proved (k-induction)
     - 1
     - 236 s
   * - ``tx_pool_cover``
     - smtbmc, yices
     - all three covers reached (cycles 11, 14 and 16)
     - 17
     - 859 s
   * - ``tx_pool_cover_small``
     - smtbmc, yices
     - all three covers reached (cycles 7, 10 and 12)
     - 14
     - 244 s

The times are wall-clock times of ``formal/run_formal.sh build/formal
frame_termination tx_pool`` with ``FORMAL_JOBS=2``, on the RTL with the
transmit mends, while a coverage run kept the 8-core machine at a load of
about 25 to 30. In that run ``tx_pool_whole`` reached its last step (cycle
14) after 9 minutes and had not finished it when the 30-minute limit stopped
it, so the run ended 6 passed, 1 failed. The task was then run again alone
(``sby -f tx_pool.sby whole``) at a load of about 20 and passed in 403 s,
which is the row above. Earlier runs took 502 s for it at a load of about 18.
The mends did not touch the pool, so the time-out came from the load, and a
CI machine as loaded as this one can fail the task.

Three faulty copies were also run. A copy of the pool whose write check
ignores the tag fails the ``free_side`` induction on ``a_write_owner``. A copy
of the session lists whose head stays put when a message that is not the
last one is reclaimed fails ``a_lists`` at cycle 10 of a bounded run at 4
cells. The MAC from before it stopped sending an error block for a frame
aborted on its start pre-block fails ``a_no_error_after_term`` at cycle 6 of
a bounded run of the frame harness.

Simulation counterparts
-----------------------

Every proved property is also a concurrent assertion in a bound checker, so
it is checked in every simulation, the top-level tests included.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Proved property
     - Checker
     - Assertion
   * - ``a_frame_bound``
     - ``gft_pcs_tx_checker``, ``gft_mac_tx_checker``
     - ``a_frame_bound``, and ``a_frame_blocks`` and ``a_oversize_cut`` on
       the MAC's count and guard
   * - ``a_block_sequence``
     - ``gft_pcs_tx_checker``
     - ``a_frame_content``, ``a_between_frames``
   * - ``a_no_start_after_error``, ``a_no_error_after_term``
     - ``gft_pcs_tx_checker``, ``gft_mac_tx_checker``
     - the same names, on the coded block at each request and on the MAC's
       word and start bypass
   * - ``a_block_holds``
     - ``gft_pcs_tx_checker``
     - ``a_block_holds``
   * - ``a_cell_count``, ``a_free_count``, ``a_held_count``,
       ``a_free_unique``
     - ``gft_tx_pool_checker``
     - the same names
   * - ``a_reserve_free``, ``a_reclaim_listed``, ``a_write_owner``
     - ``gft_tx_pool_checker``
     - the same names
   * - ``a_partition``, ``a_list_lengths``, ``a_list_tails``,
       ``a_message_chains``
     - ``gft_tx_pool_checker``
     - the same names, on the checker's own owner and list model at 512
       cells, and the pool's list flags, tails and tail cells

The checker follows the owners, sessions and tags of the cells and the order
of the messages in each list from the pool's own transfers, as the harness
does. The checker's free-structure check follows the free list through its
pushes and pops, because at 512 cells the list sits in a RAM. The other
helper invariants of the proofs restate the pool's internal encoding and have
no checker counterpart.
