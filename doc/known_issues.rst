Known issues
============

This list holds every test that fails, every target that is missed, every
feature that is not built yet and every weakness found by a probe or by
reasoning, one row each with its reason. ``make test`` reads it: a failing test
named here in double backquotes (``test_name`` or ``module.test_name``) is
reported as a known failure and does not fail the run, and a listed test that
passes is reported so that its row can be removed. ``make mutants`` reads it in
the same way for surviving faults, named by their id, and ``make coverage``
for test-plan cover points that were not hit, named as ``name`` or
``module: name``. A missed point that is not named here fails the report.

Failing tests and surviving faults
----------------------------------

No planted fault survived the last mutation run, and no test is known to fail.

Targets and checks not met or not run
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Long runs outside ``make test``
     - Two tests run only when the environment sets GFT_LONG_RUNS=1, so
       ``make test`` and CI do not run them. The transmit control unit test
       ``rto_range_top_every_cycle_tick`` counts a base RTO and ``RTO_MAX``
       of 2,000,000 µs with the µs tick in every cycle (64 million cycles).
       It ran to its end once under Verilator and passed, in 48 minutes,
       with the RTO timer and the test as they are now; it has not run to its
       end on the simulator. A test with the same checks at 5,000 µs runs in
       every ``make test``. The top-level test ``fault_hi_ber_25g_clear``
       (1,564,384 cycles, about 20 minutes) passed twice on the simulator.
   * - CI time
     - ``.ci/run`` with both blocks took 29 minutes (1,761 s) in its last
       clean-clone run, on eight cores of an otherwise idle machine, on
       commit e3ae22a, which holds this design (later commits change
       documents alone). That is within the 30 minutes that it aims at, but
       with little margin, and other jobs on the machine lengthen it.
       Coverage takes the most, 16 minutes, with every test module run again
       from random initial state and the engine's top level from three
       states. Its runs are already spread over every core.
   * - Pool proof time under load
     - The bounded ``tx_pool_whole`` task of ``make formal`` takes about
       200 to 500 s on a quiet machine (183 s in its last run, beside one
       other pool task at a load of about 4). With the machine at a load of
       25 to 30 it did not finish its last step within the 30-minute limit of
       the pool tasks and failed, and passed when run again at a load of
       about 20.
   * - Layouts of three units under the current port budgets
     - ``make pnr`` fails. Against the budgets generated from this design
       (with the pool in two parts, the fetch's read request from its
       registers and the first header word from the header register), the
       receive TCP unit (``gft_tcp_rx``) misses setup at the slow corner by
       107.8 ps, and the transmit timer (``gft_tcp_tx_timer``) and the pool's
       session lists (``gft_tx_pool_lists``) miss hold at the fast corner by
       3.6 ps and 2.5 ps. Against the budgets generated before the header
       change the same three met every check (+83.1 ps setup; +3.7 ps and
       +10.9 ps hold at the fast corner), so the regenerated budgets moved
       their ports. The failing paths were not read, and no layout was run
       after these results. The other 20 engine units and all 25 feed units
       met every check.
   * - Timing of the assembled engine
     - ``make pnr`` lays out the units one by one, each against port budgets
       that come from timing the synthesized engine with an ideal clock, no
       wire delay and a fixed 100 ps for each net between units. The engine
       is not assembled from the routed units, so a path between units is
       checked only as the sum of its shares in the unit layouts, never as
       one path with the routed netlists and their parasitics.
   * - Reset distribution between units
     - Each unit layout times the release of its reset against 1,280 ps for
       the distribution from the synchronizer to the unit. That distribution
       is not laid out. ``make synth`` times the release from the synchronizer
       to every flop, but its netlist drives the 43,801 reset pins from one
       inverter with no buffer tree, so it checks the logic on the way and not
       the tree.
   * - Pool proof, list side
     - The pool's session lists are proved by k-induction at 4 cells
       (``whole_small`` task of ``make formal``). At 8 cells, the size of the
       free-side proof, they are checked only to 15 cycles from reset
       (``whole`` task), which reaches the first reclaim but not a reclaimed
       cell being reserved again. With four more whole-pool invariants the
       k-induction at 8 cells and depth 1 still did not decide its step
       within 30 minutes, the limit of a pool task, with either solver, and
       PDR did not converge in 20 minutes (Formal proofs, Pool ownership).

Features not built and weaknesses
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Second cut order of a session
     - The pool keeps one cut message per session. If a second committed
       order of the session is cut by a fault before the first cut one has
       gone out again, the second waits for recovery or its RTO, as any lost
       message does.
   * - Owed duplicate ACKs
     - At most 15 duplicate ACKs are owed per session. Out-of-order segments
       beyond that, while 15 are owed, get no duplicate ACK of their own.
   * - Order behind a starting frame
     - An order that arrives in the cycle a waiting non-order frame loads its
       start block is taken at t+3, inside the limit of 3 cycles but later
       than on an idle line.
   * - Timing under a balanced synthesis goal
     - ``make synth`` meets the 2.56 ns clock because it builds for speed. A
       build for balanced area and speed, which spends all slack that the
       synthesis tool's layout estimate leaves, misses it in the same reports
       by 230 to 260 ps on several hundred endpoints (Goldfield-TOE design, Timing).
       The layouts of ``make pnr`` synthesize each unit alone; in the last
       run all but the receive TCP unit met setup after routing (README,
       Layout). The whole-engine builds have no layout.
   * - Arms behind a committed order in the fault runs
     - The random fault runs arm only after the committed order ahead has
       ended, because the testbench cannot tell a retransmission's start
       block from the order's until the frame ends. The loss-free random
       runs arm as soon as the order's start block is loaded.
   * - ``TMPL_VALID`` while a template command is busy
     - The register keeps its own copy of the valid bits and updates it when
       a template command completes. A line write, commit or invalidate makes
       the template invalid for arms when the frame builder takes it, which
       can be cycles earlier if an order of the template is still being sent,
       so while ``TMPL_STATUS`` shows busy the bit can read 1 for a template
       whose arms are already refused ``TEMPLATE``.
   * - Interrupt on a dropped host frame
     - The specification names ``IRQ_STATUS`` bit 2 "host frame dropped"
       and does not say whether a frame from the host dropped for its
       length sets it. The engine sets it for a frame for the host dropped
       at the FIFO and not for ``host_tx_drop``. test_rules_host checks the
       first and records the second.
   * - Wait of a host frame behind another
     - The host frame's wait age starts when the frame before it ends on
       the line, not when the frame is complete in the FIFO. The
       specification does not say when a host frame's wait starts.
       test_bound_yield_host measures it behind back-to-back orders with
       ``HOST_BOUND`` 512: a 100-byte frame queued behind a 1500-byte one
       started 1,240 cycles after it was complete at 25G and 1,513 at 10G,
       and 523 and 525 cycles after the first frame ended. The test holds
       the second frame to the later of the two starting points and records
       the wait from completion.
   * - Release cycle of a late miss or missing commit
     - The specification gives the cycle from which cells released by an
       abort count as free, but not for the cells of an order aborted by a
       late miss (``LATE_MISS``) or a missing commit (``NO_COMMIT``). The
       engine releases them in the same way: test_arm_after_miss_release
       holds arms from the cycle before the error block's load to two
       cycles after it to the abort rule, at both speeds, and passes.
   * - Order tag of the pool copy after a replaced order
     - The pool copy unit tells the blocks of two orders apart by a one-bit
       tag. When a dropped order is replaced by the next one in the same
       cycle, two orders follow each other with no cycle between them, and
       the tag holds with no margin: a third order in flight would alias the
       first. This comes from reading the code, and no test or assertion
       shows that a third order can never be in flight.
   * - Flush report of a dropped frame beside a yield
     - When the current frame is dropped in the cycle another frame yields,
       the flush report of the dropped order is not sent. Every unit that
       reads frame-end reports skips a flushed order report, so no state
       depends on it. This comes from reading the code, and no test reaches
       the case.
