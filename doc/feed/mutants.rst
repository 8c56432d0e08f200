Feed handler mutation run
=========================

We measure how well the feed handler's unit tests find bugs in the same way
as for the engine. Each fault changes one line of a unit's RTL, and the
unit's own tests must fail on it. These are deliberate test bugs: every fault
is applied to a temporary copy of the repository and run there. The shipped
RTL has no switch, define or parameter that turns a fault on.

The feed handler has a table of its own, ``dv/mutants/feed_mutants.csv``, with
30 faults, half of them in control logic. Its rows are named ``F01`` and up,
so they never share a name with the engine's ``M`` rows. The table is
committed before any run, and its rows leave and join it under the engine's
rules (Mutation run, The table). A row that leaves goes to the retired list
that both blocks share.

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
TESTS=dv/feed/unit/<unit>`` runs until a test that passes on the baseline
fails or fires a checker assertion. The outcomes and the exit status are
those of the engine's run, and a survivor may be listed by its id in the feed
handler's known-issues list. ``make mutants`` fails when either table fails.

A survivor gets a new unit test that kills it, or a proof that it is
equivalent to the original line, made with eqy on the unit::

   python3 dv/mutants/equivalence.py --block feed F14

Results
-------

The table was drawn once every unit, the decision unit included, had passing
unit tests, and run once with ``python3 dv/mutants/run.py --block feed`` with
four jobs on eight cores shared with other work. The run took 463 s. Every
baseline passed, no row failed to build and no line was gone.

.. list-table:: Run of the drawn table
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

F02 turns the ``&&`` in ``alloc.covers_expected`` of ``gft_feed_decide_pipe``
into ``||``, so a stored packet that lies wholly above ``expected`` is also
marked as covering it and may take the store's reserve. The fault is real.
The decision unit's store model grants from its free cells alone and no test
compares the bit, so the unit tests need a case of their own. Every
allocation should be checked against the model (``learn``, or the packet's
first sequence number at or below ``expected`` and its end above it), and a
directed test should leave the store model fewer than ``cells + 12`` free
cells, with the reserve rule of the store, and send a packet above
``expected``. It must be refused, and a packet that covers ``expected`` must
then still be granted.

F26 turns the round-robin over the feeds in ``gft_feed_decide`` from upward
(the feed after the last one served first) to downward. Both orders serve
every waiting feed within eight picks, so every test passes, but the order of
decisions between feeds changes at the unit's ports and the fault is not
equivalent. The decision unit's description says only that feed events go
round-robin. Once it names the direction, a test can make two feeds ready in
one cycle after reset (feeds 1 and 7, with feed 0 last served), for example
with two deliverable front chains, and check that feed 1 is served first.

F14 fills the unused end of the untagged request frame image in
``gft_feed_request`` with ones instead of zeros. Those bytes reach the port
only in the two lanes past ``keep`` of the last word, and the line
transmitter, the only consumer of request words, zeroes every lane outside
``keep`` before it encodes a block. The fault therefore changes nothing at the
ports of the feed handler, but the request unit's own output does change.
``python3 dv/mutants/equivalence.py --block feed F14`` proved 1,984 of the
1,985 partitions of ``gft_feed_request`` equal and failed the one of the frame
image, as expected, in 508 s. No unit test can kill the fault while the frame
word leaves the lanes outside ``keep`` undefined. It can be waived for that
reason, or the frame word can be required to carry zeros outside ``keep`` and
the request tests can compare the whole last word.

F02, F14 and F26 stay survivors until they are tested, proved or waived, so
the feed handler's table does not pass yet.
