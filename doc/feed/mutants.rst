Feed handler mutation run
=========================

We measure how well the feed handler's unit tests find bugs in the same way
as for the engine. Each fault changes one line of a unit's RTL, and the
unit's own tests must fail on it. These are deliberate test bugs: every fault
is applied to a temporary copy of the repository and run there. The shipped
RTL has no switch, define or parameter that turns a fault on.

The feed handler has a table of its own, ``dv/mutants/feed_mutants.csv``, with
30 drawn faults, half of them in control logic, and 19 more placed on the
logic of later mends of the decision unit, the output unit and the store. Its
rows are named ``F01`` and up, so they never share a name with the engine's
``M`` rows. The table is committed before any run. A row whose old text is no
longer in its file, or whose fault does not build, fails the run and stays in
the table until it is moved to the line that now holds the same code or is
retired with ``draw.py --retire``, which puts it on the retired list that both
blocks share.

Drawing the faults
------------------

``python3 dv/mutants/draw.py --block feed`` collects the candidate lines from
the unit RTL, ``rtl/feed/gft_feed_*.sv``. Packages, the top level
``gft_feed.sv``, the shared parts in ``rtl/common`` and ``rtl/tx`` and the
checkers are left out. The lines skipped, the fixed operator list and the
split into control and data lines are those of the engine (Mutation run,
Drawing the faults). ``shuf`` picks 15 control and 15 data lines across all
units, with a fixed random source made from the seed
``goldfield-feed-mutants-1``.

Each row is named after the unit test folder under ``dv/feed/unit`` that runs
it. When several folders list a file, the folder named after the file wins,
then the one that lists the fewest feed handler files. For example,
``gft_feed_request.sv`` is also built into the transmitter tests, but its rows
run in ``request``.

Running
-------

``make mutants`` runs the engine's table and then the feed handler's::

   python3 dv/mutants/run.py --block feed

The rows of chosen units run alone when their test folders are named::

   python3 dv/mutants/run.py --block feed store decide

The run works as for the engine. Each unit first runs unchanged (the
baseline). Then every fault gets its own copy, in which ``make test
TESTS="dv/feed/unit/<unit> --jobs 1"`` runs until a test that passes on the baseline
fails or fires a checker assertion. The outcomes and the exit status are
those of the engine's run, and a survivor may be listed by its id in the feed
handler's known-issues list. ``make mutants`` fails when either table fails.

A survivor gets a new unit test that kills it, or a proof that it is
equivalent to the original line, made with eqy on the unit::

   python3 dv/mutants/equivalence.py --block feed F14

Results
-------

The table was drawn once every unit, the decision unit included, had passing
unit tests. Its first run, ``python3 dv/mutants/run.py --block feed`` with
four jobs on eight cores shared with other work, took 463 s. Every baseline
passed, no row failed to build and no line was gone.

.. list-table:: First run of the drawn table
   :header-rows: 1
   :widths: 25 15 15 45

   * - Unit
     - Rows
     - Killed
     - Survivors
   * - ``decide``
     - 5
     - 3
     - F02, F26
   * - ``host``
     - 1
     - 1
     -
   * - ``out``
     - 3
     - 3
     -
   * - ``parse``
     - 5
     - 5
     -
   * - ``request``
     - 5
     - 4
     - F14
   * - ``store``
     - 9
     - 9
     -
   * - ``tx``
     - 2
     - 2
     -
   * - Total
     - 30
     - 27
     - 3

The draw gave no row to ``regs``. Four kills came from a checker assertion
before any test failed (F11, F23, F24 and F29). The killing test of every row
is in the table.

Survivors
---------

The first run left three survivors, and each now has a unit test that kills
it.

F02 turns the ``&&`` in ``alloc.covers_expected`` of ``gft_feed_decide_pipe``
into ``||``, so a stored packet that lies wholly above ``expected`` is also
marked as covering it and may take the store's reserve. The fault is real,
but the decision unit's store model granted from its free cells alone and no
test looked at the bit. The store model now keeps the reserve of 12 cells as
the store does, and every cell request of a directed test is compared with
the rule model, which sets ``covers_expected`` while learning or when the
packet's first sequence number is at or below ``expected`` and its end above
it. ``test_store_reserve`` leaves 12 cells free, sends a packet above
``expected``, which must be refused, and then stores the packet at
``expected`` through the reserve. The fault now fails the first directed test
that stores a packet above ``expected`` (``test_front_and_held_chains``), and
``test_store_reserve`` also fails on it when run alone.

F26 turns the round-robin over the feeds in ``gft_feed_decide_events`` from
upward (the feed after the last one served first) to downward. Both orders serve
every waiting feed within eight picks, so no test noticed, but the order of
decisions between feeds changes at the unit's ports. The decision unit's
description now states the upward order. ``test_feed_round_robin`` holds a
request of feed 0 at the request port while the gap timers of feeds 7 and 1
run out, then releases the port and checks that feed 1 is served before
feed 7.

F14 fills the unused end of the untagged request frame image in
``gft_feed_request`` with ones instead of zeros. Those bytes reach the port
only in the two lanes past ``keep`` of the last word, and the line
transmitter zeroes every lane outside ``keep`` before it encodes a block, so
the fault changes nothing at the ports of the feed handler.
``python3 dv/mutants/equivalence.py --block feed F14`` proved 1,984 of the
1,985 partitions of ``gft_feed_request`` equal and failed the one of the frame
image, as expected, in 508 s. Rather than waive the row, we now require the
lanes outside ``keep`` in the last word of a request frame to be zero (Feed
handler design, Requests). The request tests compare every frame word whole,
so ``test_frames_random`` fails on the fault.

The rows of both units were then run again with::

   python3 dv/mutants/run.py --block feed --jobs 4 decide request

The run took 64 s, and all ten rows were killed, the seven that the first
run killed by the same tests as before. The decision unit's baseline then had one
failing test, ``test_reserve_refusal_keeps_gap``, which checked a refusal rule
that the unit did not meet yet (Feed handler design, Decision unit). It killed
no row, and it passes on the current design.

.. list-table:: Former survivors in the second run
   :header-rows: 1
   :widths: 15 25 60

   * - Row
     - Unit
     - Killed by
   * - F02
     - ``decide``
     - ``test_decide.test_front_and_held_chains``
   * - F14
     - ``request``
     - ``test_request.test_frames_random``
   * - F26
     - ``decide``
     - ``test_decide.test_feed_round_robin``

Every row of the table then had a killing test and none was waived.

Rows moved by the mends
-----------------------

Mends rewrote the lines of five rows. Each row now names the new line and
makes the same fault there.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Row
     - File
     - Fault on the new line
   * - F01
     - ``gft_feed_store_reader.sv``
     - The reader's ``store_out_valid``, which now also falls during a drop,
       loses the ``!`` of ``!buffer_empty``.
   * - F07
     - ``gft_feed_decide_events.sv``
     - ``verdict_to_pipe`` takes the good verdict from the line's route
       record, and its ``!=`` against a data packet becomes ``==``.
   * - F39
     - ``gft_feed_decide_pipe.sv``
     - ``end_taken`` now tests the packet kind on its second line, and the
       ``==`` against a data packet becomes ``!=`` there.
   * - F40
     - ``gft_feed_decide_pipe.sv``
     - On the same second line of ``end_taken``, the ``&&`` before
       ``compare.end_le_heartbeat`` becomes ``||``.
   * - F42
     - ``gft_feed_decide_pipe.sv``
     - The session end's ``timer_load`` now spans two lines, and the ``&&``
       that starts the second becomes ``||``.

Rows for the mends
------------------

A draw reaches new logic only by chance, so rows F31 to F51 were placed on
chosen lines of six mends with ``python3 dv/mutants/draw.py --block feed
--line FILE:LINE``, which gives each line the first operator of the fixed
list that changes it, as a draw would. Where that first change is not the
bug we want, the row names an operator of the list and, if needed, which of
its matches on the line it changes (``--line FILE:LINE:and-or:2`` for F41).
The lines of F38, F47 and F50 have the same text as other lines of their
file, so ``draw.py`` does not take them. Their rows were written into the
table with the operator a draw would give them, and the run finds them by
their line numbers alone. After any edit above them their numbers must be
brought up to date. Until then the run fails such a row as line gone, or
applies its fault to another copy of the text if the shift lands on one.
All of these rows are listed in ``dv/mutants/chosen.csv``, so a later
draw does not count them in the 15 control and 15 data rows of the drawn
share.

F31 and F32 were placed on a session-end drain that the decision unit no
longer has, so their lines are gone. They were retired with ``draw.py
--retire`` after a run found them line gone. F41 and F43 are placed on the
code that now decides when the session-end marker goes. F47 to F51 are placed
on the drops that count ``DECIDE_DISABLED`` after a packet's route was
answered: the verdict of a heartbeat or session-end copy on a feed that was
disabled or ended meanwhile, and the end of a stored packet of such a feed or
of one that reaches past the end. F48, F49 and F51 name their operators
(``or-and``, and ``drop-not`` with the match for the ``!`` of
``!state.end_due`` and of ``!compare.end_le_heartbeat``), because the first
change of their line, ``&&`` to ``||``, would free every stored packet of an
ended feed.

.. list-table::
   :header-rows: 1
   :widths: 8 10 42 40

   * - Row
     - Unit
     - Fault
     - Killed by
   * - F33
     - ``decide``
     - A line's older route record takes every verdict and one that never
       came, so the next packet's verdict overwrites the one before it.
     - ``test_decide.test_cut_and_duplicates``
   * - F34
     - ``decide``
     - A line's oldest store record that waits for its stored pulse is
       marked in every cycle, pulse or not.
     - ``test_decide.test_standby_copy``
   * - F35
     - ``decide``
     - ``DISABLE``, ``SET_EXPECTED`` and ``LEARN`` no longer send their
       flush to the output unit, so a chain being read runs on.
     - ``test_decide_commands.test_command_in_every_phase_of_a_delivery``
   * - F36
     - ``out``
     - The output unit stops every chain read as if its feed had been
       flushed.
     - ``test_out.test_every_message_length`` (assertion)
   * - F37
     - ``store``
     - A drop while a chain is walked no longer puts that chain in the
       closing queue, so its cells are never freed.
     - ``test_store.test_drop_mid_chain``
   * - F38
     - ``decide``
     - A packet routed to the store sets learning instead of ending it.
     - ``test_decide_commands.test_command_in_every_phase_of_a_delivery``
   * - F39
     - ``decide``
     - While the session-end marker is due, data packets below the end are
       dropped as disabled, as if the feed had ended.
     - ``test_decide_end.test_end_copies_below_taken``
   * - F40
     - ``decide``
     - While the session-end marker is due, a data packet that reaches past
       the end is taken as well.
     - ``test_decide_end.test_end_straddling_copies_dropped``
   * - F41
     - ``decide``
     - With no chain held, the marker goes when the gap timer runs out
       although messages below the end are still missing, and a learning
       feed's gap timer sends a marker with no session end.
     - ``test_decide_end.test_end_gap_waits_then_requests``
   * - F42
     - ``decide``
     - The session-end verdict restarts the timer of an open gap with no
       chain held above it.
     - ``test_decide_end.test_end_over_request_gap``
   * - F43
     - ``decide``
     - When the timer runs out with nothing missing below the end, no
       marker is sent.
     - ``test_decide_disabled.test_end_copy_routed_before_end_verdict``
   * - F44
     - ``decide``
     - A store refusal declares its gap lost only when that gap is the empty
       one before a session-end marker.
     - ``test_decide_refusal.test_refusal_meets_cut_fill``
   * - F45
     - ``decide``
     - A store refusal whose lost event meets a cut-through packet of the
       feed in flight, with no front chain, is dropped instead of retried,
       so its gap is never declared lost.
     - ``test_decide_refusal.test_refusal_meets_cut_fill``
   * - F46
     - ``decide``
     - At a session end an open gap with no chain held gets no wait, and the
       empty gap waits ``GAP_WAIT`` for its marker.
     - ``test_decide_disabled.test_end_copy_routed_before_end_verdict``
   * - F47
     - ``decide``
     - A heartbeat or session-end copy dropped at its verdict because the
       feed was disabled or ended after its route was answered is counted
       in no counter.
     - ``test_decide_disabled.test_end_copy_routed_before_end_verdict``
   * - F48
     - ``decide``
     - A stored packet is freed as disabled at its end only when its feed is
       disabled and also ended with its marker sent, so a packet of a feed
       that is only disabled, or only ended, goes on to the chain rules.
     - ``test_decide_disabled.test_stored_after_end_marker``
   * - F49
     - ``decide``
     - A stored packet of an ended feed is freed as disabled while its
       session-end marker is still due, and goes on to the chain rules once
       the marker has gone unless it reaches past the end.
     - ``test_decide_end.test_end_copies_below_taken``
   * - F50
     - ``decide``
     - A stored packet freed at its end because its feed is disabled or
       ended counts no ``DECIDE_DISABLED``.
     - ``test_decide_disabled.test_stored_after_end_marker``
   * - F51
     - ``decide``
     - While the session-end marker is due, a stored packet that ends at or
       below the end is freed as disabled, and one that reaches past the end
       goes on to the chain rules.
     - ``test_decide_end.test_end_copies_below_taken``

Run on the merged design
------------------------

``python3 dv/mutants/run.py --block feed --jobs 2`` ran all 38 rows on the
design after the merge of the line queues, the host-command flush and the
session-end marker from a timer event. It took 683 s on the shared machine.
Every unit's baseline passed, every row applied at its line, and all 38 rows
were killed, five of them by a checker assertion before any test failed (F11,
F23, F24, F29 and F36). None is waived or proved equivalent. The killing test
of every row is in the table. F15 is now caught first by
``test_tx_reset.test_idle_until_init``, the others of the first 30 by the
same tests as before.

The table was run again on this design, after three later mends of the
decision unit (the lost mark of a store refusal, LEARN on packets still being
stored, and host commands merged per feed). Rows whose lines moved were set to
their new lines first. All 38 rows applied and were killed, in 671 s. F33,
F35 and F38 were caught first by
``test_decide_commands.test_command_in_every_phase_of_a_delivery`` in that
run.

The mend that leaves the gap below a session end to the gap rules removed
the lines of F31 and F32 and moved the other rows of the decision pipeline.
The moved rows were set to their lines, F39 to F46 were added, and
``python3 dv/mutants/run.py --block feed --jobs 2 --build build/mutants`` ran
the table on the mend before its unit tests were merged. It took 954 s.
F31 and F32 were line gone and were retired. The decision unit's baseline
failed five tests written for the old session-end rule, and F39 to F42 and
F45 survived, so that run failed.

The same command then ran all 44 rows on the design after the merge of the
decision unit's session-end tests, its checker assertions and two further
mends of the rule, with F39, F40 and F42 moved to their rewritten lines. It
took 789 s. Every unit's baseline passed, every row applied at its line, and
43 rows were killed, six of them by a checker assertion before any test
failed (F11, F12, F23, F24, F29 and F36). None is waived or proved
equivalent. F39 to F44 and F46 are killed by the tests named in the table
above, mostly those of ``test_decide_end``.

F45 survived that run. No decision unit test had a lost event reach stage 3
while a cut-through packet of its feed was in flight. The tests of
``test_decide_refusal`` were added for it. They sweep the offset between a
refused packet and a fill of its gap, so that the lost event meets the fill in
flight and the fill made the front chain, and compare the gap markers with the
rule model. ``python3 dv/mutants/run.py --block feed --jobs 4 --build
build/lead-mutants`` then ran all 44 rows on the design with those tests in
721 s. Every unit's baseline passed, every row applied at its line, and all 44
rows were killed. None is waived or proved equivalent. F44 and F45 are killed
first by ``test_decide_refusal.test_refusal_meets_cut_fill``, the other rows
by the tests named in the table.

The mends that count ``DECIDE_DISABLED`` where a heartbeat, a session-end
copy or a stored packet of a disabled or ended feed is dropped after its route,
and that drop a stored packet reaching past a session end, moved F04, F35 and
F43 to F46 further down ``gft_feed_decide_pipe.sv`` with the same text. They
were set to their new lines, and F38 above the mends kept its number. F47 to
F51 were added, F48, F49 and F51 on the stored event's new condition line. ``python3 dv/mutants/run.py --block feed --jobs 4 --build
build/mutfull`` then ran all 49 rows on this design with the decision unit's
tests of these drops (``test_decide_disabled``) in 674 s. Every unit's
baseline passed, every row applied at its line, and all 49 rows were killed,
five of them by a checker assertion before any test failed (F11, F23, F24,
F29 and F36). None is waived or proved equivalent. The killing test of every
row is in the feed table.

``make mutants`` on this design, with each row's tests run one module after
another, then ran the engine's table and this one. All 49 feed rows were
killed in 599 s, F37 after 304 s, the longest. The first test to fail is now
often one of ``test_decide``, which runs first, so the feed table, which
records the first failing test of the last run, names other tests for some
rows than the tables above, which name the test that killed each row when it
was placed. In the run before that change,
in which every row ran its folder's modules in parallel, F37 reached the
480 s limit under the load of the other rows and the run failed.
