Known issues
============

This list holds every test that fails, every target that is missed, every
feature that is not built yet and every weakness found by a probe or by
reasoning, one row each with its reason. ``make test`` reads it: a failing test
named here in double backquotes (``test_name`` or ``module.test_name``) is
reported as a known failure and does not fail the run, and a listed test that
passes is reported so that its row can be removed. ``make mutants`` reads it in
the same way for surviving faults, named by their id.

Failing tests and surviving faults
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - ``test_range_rx_scale14_drained``
     - At receive scale 14 with ``RX_WINDOW`` 32,768 the strategy drains
       6,000 bytes. The engine sends a window update about every 1,500 bytes
       drained, each with window field 1, and none after the last bytes
       leave, so the peer is told 16,384 bytes while 32,768 are free until
       new data arrives. The specification judges the opening on the window
       in bytes before scaling, and the test expects it judged on the field
       the peer is told. Judging it on the rounded window made this test
       pass but made test_rx_window_update see a pure ACK before the word
       that made the update due, which was not explained in time, so that
       change was taken back.

Targets and checks not met or not run
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Units not laid out
     - ``make pnr`` has not laid out the retransmit pool (``gft_tx_pool``,
       eight RAM and sixteen register-file macros) in its final form, nor
       the frame builder's own logic outside its six parts. The transmit
       TCP unit (51,322 cells) and the receive buffer (43,098 cells) are
       past the 40,000-cell limit of one run and are still laid out whole.
   * - Layout timing of the transmit TCP unit and the receive buffer
     - In ``make pnr`` the transmit TCP unit misses hold by 211.7 ps and the
       receive buffer by 20.8 ps, both on paths from an input port. The
       unit SDC gives a port 20 ps of minimum delay against an ideal clock,
       while the clock tree of these large units reaches their registers
       230 to 470 ps later. The transmit TCP unit also misses setup by
       63.8 ps from ``stg_tcptx_arm_session`` into the arm stage, on a path
       that the unit SDC gives 2,048 ps because each side of a path between
       units gets a fifth of the period. Neither is a path inside the unit.
   * - Full-range RTO run
     - The transmit control unit test that counts a base RTO and
       ``RTO_MAX`` of 2,000,000 µs with the µs tick in every cycle takes 64
       million cycles, about an hour on the simulator. It is registered only
       when the environment sets GFT_LONG_RUNS=1, so ``make test`` does not
       run it. It has not yet run to its end: one run was stopped by a
       50-minute time-out on a loaded machine and a second was stopped after
       14 minutes, so its result is unknown. A test with the same checks at
       5,000 µs runs every time and passes.
   * - Pool proof, list side
     - The pool's session lists are checked formally only to 15 cycles from
       reset (``whole`` task of ``make formal``), which reaches the first
       reclaim but not a reclaimed cell being reserved again. The free side
       is proved by induction with the lists' guarantee assumed. The harness
       states the list-side invariants, but their k-induction did not finish
       within 15 minutes.
   * - Frame proof without the builder
     - The frame-termination proof covers the MAC and PCS with free
       pre-blocks. The frame builder has no maximum-frame parameter, so it is
       outside the proof.

Features not built and weaknesses
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Late field on the last message byte
     - A late field cannot end on the last byte of a message, because the
       template commit requires the compensation field after the last late
       field. The compensation value is accumulated as each late word
       arrives, so a field in the same block after the compensation field
       could be served, but the frame builder and the template check do not
       allow it yet. The range tests cover the latest legal position.
   * - Window of a duplicate ACK
     - A duplicate ACK carries the current receive window. If the strategy
       drained bytes since the last ACK, the first duplicate carries another
       window, and a peer that follows RFC 5681 does not count it, so the
       peer may need a fourth out-of-order segment before it retransmits. The
       duplicate-ACK tests settle the window first.
   * - Reaction to a link fault
     - The specification bounds neither the cycles from a fault's rise or
       clear to the transmitter's reaction nor the time until a cut message
       goes out again. The tests allow 40 cycles and ``RETRANS_BOUND`` plus
       200 cycles, and measured 5 to 9 and 2 to 3 cycles.
   * - Start block after an error block
     - The transmitter may send a start block in lane 4 right after the error
       block that ends an aborted frame. The Clause 49 receive state machine
       (ours included) replaces a start that follows an E block with error
       characters, so a receiver drops that frame, and a committed order in it
       is sent again only on its RTO.
   * - Link fault with a committed order waiting
     - A committed order that waits to start when a link fault appears stays
       waiting and starts once the fault clears. No unit test of the frame
       builder or the transmit control covers that case.
   * - Retransmission after a cut order
     - An order frame cut by a link fault retransmits its session's first
       unacknowledged message. When earlier messages are still unacknowledged,
       the cut one waits for recovery or its RTO. The frame end report does
       not say whether the order was committed, so an uncommitted order cut by
       a fault also retransmits the session's head when data is outstanding.
   * - Owed duplicate ACKs
     - At most 15 duplicate ACKs are owed per session. Out-of-order segments
       beyond that, while 15 are owed, get no duplicate ACK of their own.
   * - Order behind a starting frame
     - An order that arrives in the cycle a waiting non-order frame loads its
       start block is taken at t+3, inside the limit of 3 cycles but later
       than on an idle line.
   * - Order armed in the cycle of an abort
     - An order armed in the cycle a waiting order is aborted, when that
       order was due to start in the cycle the abort reaches the frame
       builder, is taken at t+3 at 25G, inside the limit of 3 cycles but
       later than on an idle line.
   * - Timing under a balanced synthesis goal
     - ``make synth`` meets the 2.56 ns clock because it builds for speed. A
       build for balanced area and speed, which spends all slack that the
       synthesis tool's layout estimate leaves, misses it in the same reports
       by 230 to 260 ps on several hundred endpoints (Goldfield-TOE design, Timing).
       No layout has been run, so neither build is confirmed after placement
       and routing.
   * - Cycles the random runs leave out
     - The random strategy places no arm within two cycles after an abort
       and no command of an earlier order in the arm cycle or the next. Both
       cases failed when the runs were written (a stray late word taken by
       the next order, a ``BUSY`` refusal after an abort). The first now
       passes in test_corner_early_late_word, the second in
       test_corner_arm_after_abort, and the random runs have not been rerun with those
       cycles. The fault runs also arm only after the committed order ahead
       has ended, because a retransmission's start block cannot be told from
       the order's until the frame ends.
   * - Throughput test on 32 sessions
     - The throughput test arms the 32 sessions in turn, one a cycle, but
       the accepted arms fall into step with the frame period, so orders go
       out on 18 of the 32 sessions only. Its cover point "orders on 32
       sessions" is missed in ``make coverage``.
   * - Assertions in the coverage runs
     - The Verilator builds of ``make coverage`` leave assertions out,
       because Verilator 5.052 fails ``a_snd_nxt_moves`` and
       ``a_snd_nxt_step`` in every cycle on every session while the
       simulator passes them. The runs from random initial state are
       therefore judged by the testbench checks alone.
   * - Random initial state of the units
     - Only the top-level tests run from random initial state. The unit
       tests start from zero.
