Feed handler formal checks
==========================

The packet store must never lose or duplicate a cell. We check this with
SymbiYosys on ``gft_feed_store`` at ``CELLS`` = 8, in ``formal/feed_store``,
and ``make formal`` runs it with the engine's proofs. The harness
``gft_feed_store_formal`` instantiates the store unchanged, plays the parsers,
the decision unit and the output unit with free inputs, and keeps its own
record of where every cell is. Every cycle, each cell is in
exactly one of these places:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Place
     - Cells
   * - free
     - on the free list, with their position counted from its head
   * - unswept
     - not yet appended by the initialization sweep
   * - writer A or B
     - taken by the line's packet in progress, or by a packet whose last RAM
       word waits in the write queue
   * - stored A or B
     - a good packet whose last RAM word was written in the previous cycle,
       named by this cycle's ``store_decide_stored`` pulse
   * - held
     - a chain that the decision unit holds, after the stored pulse
   * - read
     - the chain being walked by the reader, a chain whose last word is
       still buffered, or a chain that a drop stopped while its buffered words
       are dropped

Outside the free list the record keeps every cell's chain (its first cell),
its position in the chain and its feed, and for each chain its last cell and
length. Events move whole chains between places: a pop moves one cell from the
free list to a writer, a packet end moves the packet's chain to stored (good)
or back to the free list (bad), the stored pulse moves it to held, LINK joins
two held chains of the same feed, an accepted chain read moves it to read, and
FREE and the end of a read or of a drop put it back on the free list. The
record never walks the store's links. It is compared with the store's own
registers: the list head, tail and count, the links, the writers' packet
registers, the write and grant queues, the reader's walker and closing queue,
and the counts.

For example, after LINK from the tail of a held two-cell chain (cells 3, 5)
to the head of a held one-cell chain (cell 0), the record has cell 0 at
position 2 of the chain that starts at cell 3, which is three cells long and
ends at cell 0. The store must then hold ``link[5]`` = 0. A FREE of that chain
while the free list has four cells left after this cycle's pops places cells
3, 5 and 0 at positions 4, 5 and 6 of the free list, so the store must now
link the old tail to cell 3.

Environment
-----------

The free inputs follow the unit contracts in the feed handler design
description:

* a grant request asks for 1 to 12 cells of feed 0 or 1, on either line,
  covering ``expected`` or not, with any quota in every cycle;
* a line sends one packet at a time from ``sop`` to ``eop``, at most one word
  per cycle, of any length and verdict, and starts a packet only for a grant
  answered in an earlier cycle;
* LINK goes from the tail of one held chain to the head of another held
  chain of the same feed;
* FREE names a whole held chain with its first and last cell, its true length
  and its feed;
* a chain read names a whole held chain, stays unchanged until it is taken,
  and is asked for once; no LINK or FREE touches a chain whose read is
  waiting;
* ``out_store_ready`` and ``out_store_drop`` are free, so a drop may come in
  any cycle, reading or not.

The store is reset once at the start and then runs its sweep. Feeds are
limited to 0 and 1, which is the smallest case in which two per-feed counts
must be kept apart. The other six feeds' counts are checked to stay at zero.
Note that at 8 cells the reserve of 12 cells exceeds the store, so only
requests that cover ``expected`` are ever granted.

The harness also assumes that no RAM word is pushed into a full write queue.
The parser contract sets no gap between packets, so a line that sends short
packets back to back while the reader holds its slots could fill the queue of
four RAM words, and a lost last word would leave its packet's cells with the
writer for ever. The queue's own assertion (``a_push_when_full`` in
``gft_fifo_checker``) watches this in simulation.

The data RAM is a macro even at 8 cells, because 32 words of 256 bits are
over the wrapper's flop limit. Ownership never reads the data, so the macro
is cut out and its read data is free, and the unused data bits of the write
queues and the read buffer are split off before the check.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Statement
   * - ``a_free_list``
     - The number of free cells equals the list count. The head is the free
       cell at position 0, the tail the one at the last position, every free
       cell before the tail links to the cell at the next position, and no two
       free cells share a position.
   * - ``a_pop_free``
     - A writer takes a cell only during a packet that has a grant and has
       used fewer cells than granted, and the cell is free and at position 0,
       or 1 for line B when both lines take one.
   * - ``a_join_whole``
     - A chain that the reader or a writer puts on the free list is a whole
       chain of that place: its first and last cell, its length and its feed
       are those of the record.
   * - ``a_stored``
     - A good packet's stored pulse names a whole stored chain of its line
       with its length, and no other cell is stored.
   * - ``a_writer``
     - The writer's packet registers equal the record's packet in progress.
       Every packet whose last RAM word waits in the write queue names a
       whole chain of the writer, no two of them the same, and these chains
       and the packet in progress hold every cell of the writer.
   * - ``a_reader``
     - The walker's chain and the closing queue's chains are whole read
       chains and hold every cell being read. The closing queue has one entry
       for each chain end in the read buffer or in flight to it, and one for
       a chain that a drop stopped while it was walked, until the drop is
       over. The buffer never overflows.
   * - ``a_chains``
     - Outside the free list every cell's chain starts at a cell of the same
       place at position 0, all cells of a chain have one feed, positions are
       distinct and below the chain length, every cell before the last links
       to the next position, and the last is the recorded tail.
   * - ``a_feed_counts``
     - Each feed's count equals its cells outside the free list plus its
       cells granted and not yet taken (grants queued or in their answer
       cycle, and the unused part of packets in progress or waiting to end).
   * - ``a_totals``
     - The available count and the feed counts add up to 8, the unused
       feeds count zero, and after the sweep the list count equals the
       available count plus both writers' reserved cells.
   * - ``a_grants``, ``a_reserved``, ``a_sweep``, ``a_queues``
     - Helper invariants: the grant queues hold the record's grants, each
       writer's reserved count matches them, the sweep has appended exactly
       the cells below ``sweep_cell`` in order, and the queue pointers agree
       with their levels.

Together these say that every cell is in exactly one place at every cycle,
that the store's free list contains exactly the free cells, and that the
counts follow the cells.

Results
-------

``make formal`` runs the five tasks of ``formal/feed_store/feed_store.sby``.
The figures below come from ``bash formal/run_formal.sh build/formal
feed_store`` with ``FORMAL_JOBS=2`` on the shared machine, loaded to 20 to 30
on 8 cores by other jobs, so the wall times are several times the solver
times (one run of the owners task used 193 s of processor time in 1,465 s).
Each task has a limit of 2,400 s. Cycle 0 is the reset cycle, and the
sweep ends with ``init_done`` in cycle 9.

.. list-table::
   :header-rows: 1
   :widths: 22 20 30 14 14

   * - Task
     - Engine
     - Result
     - Depth
     - Wall time
   * - ``feed_store_free_list``
     - smtbmc, bitwuzla
     - pass (bounded): ``a_free_list``, ``a_totals``, ``a_sweep``,
       ``a_queues``
     - 16 cycles
     - 484 s
   * - ``feed_store_owners``
     - smtbmc, yices
     - pass (bounded): ``a_pop_free``, ``a_join_whole``, ``a_stored``,
       ``a_writer``, ``a_reader``, ``a_chains``, ``a_grants``,
       ``a_reserved``
     - 16 cycles
     - 1,279 s
   * - ``feed_store_counts``
     - smtbmc, bitwuzla
     - pass (bounded): ``a_feed_counts``
     - 15 cycles
     - 341 s
   * - ``feed_store_reader``
     - smtbmc, yices
     - pass (bounded): ``a_reader``, ``a_join_whole``
     - 18 cycles
     - 195 s
   * - ``feed_store_cover``
     - smtbmc, yices
     - all seven covers reached: both lines taking a cell and a bad packet
       freed (cycle 13), LINK and a drop while a chain is walked (16), the
       dropped chain freed (17), an empty free list (20)
     - 22
     - 199 s

The bounded tasks are limited by solver time. The counts task stalled at
cycle 15 with both solvers, so it stops one cycle earlier than the others.
The reader task checks only the reader's two properties, which lets it run
two cycles deeper than the owners task and reach a drop in the middle of a
chain and the free that follows it. With the drop left out of the record's
count of closing entries, this task fails ``a_reader`` in cycle 17, so the
drop is within its reach.

What is not proved
------------------

The checks are bounded. We set out to prove the properties above by
k-induction, with the helper invariants as strengthening, but the solver did
not finish the induction step in the time we gave it:

* k-induction at depth 2 with yices ran 10 minutes on its step 0 without an
  answer, first with eight feeds and then with two feeds and the counts
  split into two properties;
* ``abc pdr`` on the same model ran four minutes without converging before
  it was stopped.

So the properties hold only for the first 15 or 16 cycles after reset, and
the reader's for 18. That reaches the sweep, grants on both lines, cells
taken by both lines in one cycle, bad packets freed, the first stored pulses
and, for the reader alone, a drop in the middle of a chain and its free, but
not the first LINK (reachable in cycle 16) for the chain properties, a chain
read to its end or an empty free list (20), which the cover task shows only
as reachable. The bounded result says little about LINK, FREE and a whole
chain read, which the checker assertions below cover in simulation. Running
all properties in one bounded task also stalled at cycle 14, so the bounded
check is split into one task per group of properties.

The proof also leaves out:

* the write queue overflow described above;
* feeds 2 to 7 and the quota rule, which the unit tests cover;
* the data in the cells, the descriptors and the order of the words read;
* resets after the first.

Simulation counterparts
-----------------------

Every formal property that the store's own transfers can express is also a
concurrent assertion in ``gft_feed_store_checker``, which the unit tests and
the top-level tests run. The checker follows each cell from its pop to the
join that frees it and walks the store's links where the harness keeps
positions, which is cheap enough at 512 cells.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Formal property
     - Checker assertion
   * - ``a_free_list``
     - ``a_free_list`` (walks the free list from its head), ``a_free_model``
   * - ``a_pop_free``
     - ``a_pop_free``, ``a_pop_head``, ``a_pop_distinct``, ``a_pop_in_list``
   * - ``a_join_whole``
     - ``a_join_held``, ``a_join_length``, ``a_join_feed``
   * - ``a_stored``
     - ``a_stored_chain``
   * - ``a_feed_counts``
     - ``a_feed_count``
   * - ``a_totals``
     - ``a_conservation``, ``a_free_list_count``

``a_writer``, ``a_reader``, ``a_chains`` and the helper invariants restate the
harness's record against the queues' contents and have no checker
counterpart. Their effect is checked in simulation through the joins: a cell
that a writer or the reader lost or kept would fail ``a_join_length`` or
``a_free_model`` when its chain is freed, and the unit tests end with all 512
cells free.
