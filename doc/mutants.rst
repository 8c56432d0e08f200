Mutation run
============

We measure how well the unit tests find bugs by planting faults in the RTL
and checking that some test fails. Each fault changes exactly one line of a
unit's RTL. These are deliberate test bugs: every fault is applied to a
temporary copy of the repository and run there. The shipped RTL has no
switch, define or parameter that turns a fault on.

The run uses 30 drawn faults, half of them in control logic, and 14 more at
chosen lines of mended code (see Later runs). The 30 are drawn once, and the
table, ``dv/mutants/mutants.csv``, is committed before any run of its rows.

Drawing the faults
------------------

``dv/mutants/draw.py`` collects the candidate lines from the unit RTL in
``rtl/tx``, ``rtl/rx`` and ``rtl/ctrl``. Packages, the common parts in
``rtl/common`` and the checkers in ``rtl/checkers`` are left out, and so are
comments, declarations, ``for`` headers, assertions, system tasks and the
assignments inside reset branches. We skip reset values because a flop is
usually rewritten in the first cycle after reset, which makes such a fault
equivalent to the original line.

A line is a candidate when at least one operator of the fixed list below
changes it. The script then classifies it:

* A line is control when it is a condition (``if``, ``case``), when its fault
  swaps a comparison or a logic operator or flips a one-bit constant, when it
  assigns a signal whose name marks a state, handshake, count, enable or
  pointer, or when it steps a register by a constant (a counter).
* Every other line is data: sums, checksums, shifts, masks and offsets.

The 15 control and 15 data lines are picked by ``shuf`` from the sorted
candidate lists, with a fixed random source made from the seed by SHA-256 in
counter mode. For each drawn line the first operator of the list that
changes it gives the new text. Each row is named after the unit test folder
that runs it. When several folders list a file, the folder named after the
file wins, then the one that lists the fewest unit files.

.. list-table:: Operators, in the order they are tried
   :header-rows: 1
   :widths: 20 20 20

   * - Operator
     - Old
     - New
   * - ``eq-ne``
     - ``==``
     - ``!=``
   * - ``ne-eq``
     - ``!=``
     - ``==``
   * - ``and-or``
     - ``&&``
     - ``||``
   * - ``or-and``
     - ``||``
     - ``&&``
   * - ``const-flip1``
     - ``1'b1``
     - ``1'b0``
   * - ``const-flip0``
     - ``1'b0``
     - ``1'b1``
   * - ``drop-not``
     - ``!x``
     - ``x``
   * - ``drop-invert``
     - ``~x``
     - ``x``
   * - ``add-sub``
     - ``+``
     - ``-``
   * - ``sub-add``
     - ``-``
     - ``+``
   * - ``bitand-bitor``
     - ``&``
     - ``|``
   * - ``bitor-bitand``
     - ``|``
     - ``&``
   * - ``xor-or``
     - ``^``
     - ``|``
   * - ``ge-gt``
     - ``>=``
     - ``>``
   * - ``gt-ge``
     - ``>``
     - ``>=``
   * - ``lt-le``
     - ``<``
     - ``<=``

Only the first match on the line is replaced. A line is a candidate only when
its text occurs once in its file, because the run finds a row again by its
text after the lines above it have changed.

Later draws only add rows. Run ``draw.py`` again after rows have left the
table and it tops up each half to its share of 30. It skips every line that a
row already names, by line number or by text, and it numbers new rows past
every name used so far, those on the retired list included.

New logic that a draw would reach only by chance gets rows of its own at
chosen lines. ``draw.py --line FILE:LINE[:OPERATOR]`` adds a row at a
candidate line that no row names yet, with the named operator of the list
above or else the first one that changes the line, and numbers it like a drawn
row. We pick the operator that undoes what the new code does where the list
has one. Such rows come on top of the 30 drawn ones. Their names go to
``dv/mutants/chosen.csv``, so that a later draw tops up only the drawn rows
to their shares, and they are listed under Later runs.

The table
---------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Column
     - Meaning
   * - ``id``
     - Fault name (``M01`` and up), never reused
   * - ``unit``
     - Unit test folder under ``dv/unit`` that runs the fault
   * - ``file``, ``line``
     - RTL file and line number
   * - ``kind``
     - ``control`` or ``data``
   * - ``operator``
     - Operator from the list above
   * - ``old``, ``new``
     - The line before and after, without indentation
   * - ``test``
     - The test that caught the fault, empty until it is caught
   * - ``status``
     - Outcome of the last run, see below

A line that has moved but is still unique in its file keeps its row, and the
run updates the line number. A row whose old text is gone from its file, or
whose fault does not build, fails the run and stays in the table with that
status. Where the code moved or was rewritten, the row is then pointed at the
same fault in its new place. Otherwise it leaves the table with
``draw.py --retire ID``, which takes only a row whose last run gave one of
these two outcomes and moves it to ``dv/mutants/retired.csv`` with the outcome
as its reason, so that its name is never used again, and a new draw tops the
table up. RTL owners edit their lines freely: the table follows the code,
never the other way round.

Running
-------

``make mutants`` runs ``dv/mutants/run.py`` on the rows of the units that
have joined the run. To run chosen units by hand, name their test folders::

   python3 dv/mutants/run.py tx_link mac_rx

For each unit it first runs the unit tests on an unchanged copy (the
baseline), so that a test that already fails is never credited with a kill.
Then every fault gets its own copy, without ``.git`` and ``build``, where the
line is checked and changed and ``make test TESTS="dv/unit/<unit> --jobs 1"``
runs with a build folder of its own. Rows run in parallel, one per core, and
each runs its folder's test modules one after another, so the machine carries
one simulator per core. A run stops as soon as a test that passes on the
baseline fails or fires a checker assertion, so only survivors run their unit
tests to the end. One fault may take at most 480 s of wall-clock time, and at
most three times its unit's baseline plus 60 s.

.. list-table:: Outcomes
   :header-rows: 1
   :widths: 20 80

   * - Status
     - Meaning
   * - ``killed``
     - A test that passes on the baseline failed, a checker assertion fired
       in it, or its cycle watchdog ended it. The test is named in ``test``,
       with ``(assertion)`` when only an assertion caught the fault.
   * - ``survived``
     - Every test of the unit passed.
   * - ``equivalent: <reason>``
     - A survivor that eqy proved equivalent to the original line.
   * - ``waived: <reason>``
     - A survivor that we accept, with its reason. At most two rows may be
       waived.
   * - ``timeout``
     - The run hit the wall-clock limit. This is never a kill.
   * - ``error``
     - The tests built but gave no result. This is never a kill.
   * - ``not judged``
     - The unit's own tests fail on the baseline, so the row was not
       judged and keeps its earlier status.
   * - ``no build``, ``line gone``
     - The fault does not compile, or its old text is no longer found once
       in its file. The run fails, and the row stays until it is pointed at
       its code again or retired.

The script writes each outcome back into the table and ends with
``N passed, N failed``, where passed counts the killed faults and failed
counts all others that stayed in the table. It exits non-zero when a survivor
is not proved equivalent, not waived and not listed by its id in
``doc/known_issues.rst``, when any
row timed out, gave an error, was not judged, did not build or no longer
found its line, or when more than two rows are waived.

A survivor is resolved by a new unit test that kills it, or by a proof that
the fault is equivalent to the original line, made with eqy on the unit.
A survivor that is neither stays in the known-issues list.

``dv/mutants/equivalence.py`` makes that proof for named rows::

   python3 dv/mutants/equivalence.py M20

It reads the RTL of the row's unit test list without checkers and testbench,
with the RAM macros as black boxes, applies the fault to a copy of its file,
and runs eqy on the file's module with temporal induction on every partition
(the ``sat`` strategy, and sby with ``mode prove`` for partitions that hold a
memory). The proof is not bounded: a partition passes only when the
induction step holds.

Results
-------

The table was drawn at 30 rows (15 control, 15 data) and run once with
``python3 dv/mutants/run.py``, which is what ``make mutants`` runs, on eight
cores shared with other jobs. The run took 239 s. No row failed to build and
no line was gone.

.. list-table:: Run of the drawn table
   :header-rows: 1
   :widths: 25 15 15 45

   * - Unit
     - Rows
     - Killed
     - Survivors
   * - ``pcs_rx``
     - 2
     - 2
     -
   * - ``regs``
     - 2
     - 2
     -
   * - ``rx_buffer``
     - 3
     - 3
     - M05 killed by a later test
   * - ``session_table``
     - 2
     - 2
     -
   * - ``slowpath``
     - 1
     - 1
     -
   * - ``tcp_rx``
     - 6
     - 6
     -
   * - ``tcp_tx``
     - 4
     - 4
     -
   * - ``tx_arb``
     - 2
     - 2
     -
   * - ``tx_frame``
     - 6
     - 6
     -
   * - ``tx_pool``
     - 2
     - 1
     - M20 (equivalent)
   * - Total
     - 30
     - 29
     - 1 (equivalent)

The draw gave no row to ``mac_rx`` or ``tx_link``. Three kills came from a
checker assertion before any test failed (M04, M13 and M22). The killing
test of every row is in the table.

M20 narrows the cast of ``AVAIL_MAX`` in ``gft_tx_pool_cells`` from
``GFT_CELL_W + 1`` to ``GFT_CELL_W - 1`` bits. At the shipped sizes that is
8 bits, which still holds ``AVAIL_MAX`` (15), so the compare is unchanged.
``dv/mutants/equivalence.py M20`` proved ``gft_tx_pool_cells`` of the current
RTL with and without the fault equivalent: eqy split the two designs into 2,492
partitions and proved every one by temporal induction (``sat`` strategy,
induction length up to 4), so the proof has no depth bound. The run took
399 s of wall-clock time with two jobs. The cast depends on the package
constant ``GFT_CELL_W``, not on ``NUM_CELLS``, so the fault is equivalent at
every pool size as long as ``GFT_CELL_W`` is at least 5.

M05 survived the first run. It stops ``in_flight_q`` in ``gft_rx_ooo`` from
being set, so a second hand-back request can be raised while one is still in
flight, and no test looked at the request between a hand-back's grant and its
done. The ``rx_buffer`` harness now checks that the request stays low from the
cycle after each grant until the done, and ``test_hand_back_in_flight`` holds
a hand-back's done back for six cycles. The rerun of the ``rx_buffer`` rows
kills M05 (the first test to fail is ``test_random_segments``, which runs
first and goes through the same check).

Later runs
----------

After the RTL changed, the whole table was run again with ``make mutants``.
Two rows left the table because their lines were gone: M11 (its text now
stands on two lines of ``gft_tcp_tx_timer.sv``) and M19 (``gft_tx_pool_copy.sv``
was rewritten). Both are on the retired list. A later draw added M31 (control,
``gft_tx_frame.sv``) and M32 (data, ``gft_regs_counters.sv``), and both were
killed.

The last run, ``python3 dv/mutants/run.py --jobs 3`` (the command of ``make
mutants`` with three jobs), was made after the pool's write ownership and list
pipeline changes. Every row applied, three of them (M02, M15, M20) at moved
lines, and no row left the table. 29 rows were killed and M20 survived, in 334
s. After the receive PCS was rewritten, a second run on the merged RTL moved
M07 and M14 (``gft_pcs_rx.sv``) to the retired list because their lines are
gone. It killed the other 27 rows and M20 survived again, in 567 s. The table
now holds 28 rows, so the next draw tops it up to 30. That run ended
non-zero because ``test_tx_frame.test_random_orders_25g`` tripped the transmit
MAC checker on the unmutated RTL. The checker, not the RTL, was at fault (it
judged the gap rule on the pre-block head in a cycle in which the start bypass
was taken), and it was fixed.

The next draw added M33 (control, ``gft_session_table.sv``) and M34 (control,
``gft_tx_pool_lists.sv``), which brings the table back to 30 rows with 15 of
each kind. ``python3 dv/mutants/run.py --jobs 3 session_table tx_pool`` ran
the rows of those two units on the merged RTL: M33 was killed by
``test_session_table.test_command_matrix``, M34 by
``test_tx_pool.random_traffic_512``, the other four rows were killed again and
M20 survived as before. The whole table runs in CI with ``make mutants``, and
the README gives the figures of the last run.

Later, logic moved unchanged out of three files into new child modules, so
four rows now point at the new files (a moved line is not a new draw): M12
and M31 at ``gft_tx_frame_control.sv``, M17 at ``gft_tcp_tx_status.sv`` and
M22 at ``gft_rx_store.sv``. The line numbers of the rows whose lines moved
within their file were brought up to date as well. ``python3
dv/mutants/run.py --jobs 2`` on that RTL killed 29 rows and M20 survived as
before, so every row is killed or proved equivalent. It took 561 s.

The transmit mends for short host frames at 10G, an order armed beside a
dropped order, a line written into a valid template and the abort release in
the arm's checks changed the lines of M02, M12, M16 and M31, and lines above
M03, M06, M15 and M34 moved. Each of these rows still finds its old text once
in its file, so it keeps its fault at its new line. The mended code got 13
rows of its own at chosen lines (``draw.py --line``), all of kind control:

.. list-table:: Rows at the mended lines
   :header-rows: 1
   :widths: 12 28 60

   * - Rows
     - File
     - Fault
   * - M35, M36
     - ``gft_tx_fetch.sv``
     - a host frame is never primed, and the primed flags of host frames and
       of other frames swapped
   * - M37, M38, M39
     - ``gft_tx_frame_control.sv``
     - a dropped order is replaced only while another order waits, the FIFO
       is not cleared for the order that replaces it, and the start bypass is
       not shown for it
   * - M40, M41, M42
     - ``gft_tx_template.sv``
     - a write line or commit waits for a valid template instead of an
       invalid one, a write line, commit or invalidate sets the valid bit, and
       the arm's valid copy drops for a write descriptor instead of the other
       commands
   * - M43
     - ``gft_regs_file.sv``
     - the ``TMPL_VALID`` bit is cleared by a write descriptor instead of a
       write line or invalidate
   * - M44, M45, M46, M47
     - ``gft_tcp_tx_arm.sv``
     - the quota credit of an abort's release goes to other sessions, the
       credit is given only when an abort meets a release in flight, and the
       pool free and ready compares refuse an arm that needs exactly the
       cells there are

``python3 dv/mutants/run.py --jobs 2`` (the engine half of ``make mutants``
with two jobs) then ran all 43 rows on a machine at a load of about 25. Every
row applied, 42 were killed and M20 survived, as proved equivalent, so the run
passed (43 passed, 0 failed) in 622 s. The 30 drawn rows were all killed but
M20, and each of the 13 new rows was killed by a unit test of the mended unit,
five of them by the tests written for the mends (M37, M38 and M39 by
``test_order_on_drop``, M44 and M45 by ``quota_arm_after_abort``).

The arbiter then kept the age of a granted host frame while it is in flight,
and M48 (control, ``gft_tx_arb.sv``) was added at that line with
``drop-not``, so that a pending or in-flight host frame resets its age.
``python3 dv/mutants/run.py --jobs 1 tx_arb`` on that RTL killed M03, M06
(at a moved line) and M48 (by a checker assertion in
``test_tx_arb.class_priority_and_round_robin``) in 64 s. The arbiter is listed
only by the ``tx_arb`` and ``txctl`` unit folders, no row belongs to
``txctl``, and the other units' RTL and unit tests did not change, so the
other 41 rows were not run again then. The table now holds 44 rows: 30
drawn and 14 at chosen lines.

The last run, ``python3 dv/mutants/run.py --jobs 2`` on the RTL with every
mend including the arbiter's, applied every row at its line, killed 43 rows
with the same tests as above and left M20, proved equivalent, so it passed
(44 passed, 0 failed) in 621 s.
