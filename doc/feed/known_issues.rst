Feed handler known issues
=========================

This list holds every feed handler test that fails, every target that is
missed, every feature that is not built and every weakness found by a probe or
by reasoning, one row each with its reason. make test reads it the same way
as the engine's list: a failing test named here in double backquotes is
reported as a known failure and does not fail the run, and a listed test that
passes is reported so that its row can be removed. make mutants reads it
for the feed handler's surviving faults, named by their id, and make coverage
for the cover points that were not hit, a checker's named as ``label`` or
``checker: label`` and a test plan's as ``point`` or ``module: point``. A
missed point that is not named here fails the report.

Failing tests and surviving faults
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - ``test_inorder.test_inorder_25g``
     - The latency target is missed (see below). The test checks it and
       fails on it. Every message is delivered once and in order.
   * - ``test_targets.test_latency_25g``
     - The same latency miss, measured over a mix of message sizes on all 8
       feeds.

Targets and checks not met or not run
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Latency at 25G, target 16 cycles
     - A message's last transfer leaves 20 cycles after the gearbox block
       that holds its last byte, and a packet's last message 19 cycles after
       the block with the FCS's last byte (make test, test_inorder and
       test_targets.test_latency_25g). The receive PCS and MAC take
       about 5 cycles, the parser 2, the output unit 3 to 5, and the wait for
       the route decision 4. With a decision answered in one cycle the same
       bench measured 16 and 15. A second decision pipeline that took route
       requests in the cycle they arrive and answered one cycle sooner gave
       19 cycles, so two designs of the decision path missed the target.
       Meeting it needs about four cycles out of the parser and output unit
       as well, which has not been done.
   * - Timing of the assembled feed handler
     - make pnr lays out the feed handler's units one by one, each against
       port budgets that come from timing the synthesized feed handler with an
       ideal clock, no wire delay and a fixed 100 ps for each net between
       units. The feed handler is not assembled from the routed units, so a
       path between units, such as the output unit's path from the decision
       unit's flush to the store's ready, is checked only as the sum of its
       shares in the unit layouts. The reset distribution from the
       synchronizer to the units is not laid out either; each unit times its
       reset release against half the period.
   * - Random initial state at the feed top level
     - The feed top-level tests run from one random initial state (seed 1)
       in make coverage, not three.
   * - ``store refusal with the store full``
     - This test-plan cover point is missed. The full-store tests of
       test_store (25G and 10G) still have 146 and 256 free cells when their
       traffic is sent, because each of the four feeds reaches its quota of
       128 cells first, so their refusals come from the quota. No other
       top-level test refuses a packet for too few free cells.
   * - Store cell proof
     - The store's cell ownership is checked at 8 cells only to 15 or 16
       cycles after reset, and the reader's two properties to 18 (make
       formal, the feed_store tasks). That reaches the first grants, a
       bad-packet free and, for the reader, a drop in the middle of a chain,
       but not a LINK for the chain properties, a FREE or a chain read to
       its end. Induction did not decide its step within 10 minutes with
       either solver, and PDR did not converge. The simulation assertions of
       the same properties run in every store test.
   * - Protocol models and the later mends
     - The route model leaves out session ends and host commands, ``LEARN``
       among them (Feed handler models), and the decision-pipeline model
       leaves out these and heartbeats (Feed handler design, Pipeline model).
       The gap below a session end and its marker, a ``LEARN`` whose packet
       is stored and the flush of a chain being read are
       therefore checked only by the unit and top-level tests and the
       mutant rows on their lines.
   * - Output unit figures after the flush was added
     - The output unit's Verilator runs, its line and branch coverage and
       its synthesis alone (design document, Results) were not run again
       after the flush logic and its unit test test_flush_stops_chain were
       added. Only the simulator runs of make test were.
   * - make model on a loaded machine
     - The decision-pipeline model's ``shapes`` run explores 1,164,696
       states. With a load of about 25 on eight cores it took 727 s, past the
       limit of 600 s that make model gives each run, so make model failed
       there although the run, started again alone, ended with no error. The
       other two pipeline runs took 283 s and 94 s on the same machine. In
       another run at a load of 25 to 30 the ``late`` run also stopped at
       600 s, and at a load of about 16 ``late`` and ``shapes`` passed in
       270 s and 446 s.
   * - Per-feed delivery proof
     - The proof that a feed's good delivered sequence numbers never go
       backwards or skip without a gap marker is not written. The top-level
       scoreboard checks the same rule in every test.
   * - Random run, quota pressure and lost answers
     - The 20,000-packet random run (test_random.test_random_25g) ended
       with no store refusal and no gap marker, so it did not exercise a
       refusal or a declared gap. The stress modules do (test_stress and
       test_stress_commands declare gaps lost, test_stress_pressure through
       refusals too), with fewer packets.
   * - Stress checks where the store drops good copies
     - A gap marker over a message that a line brought good is accepted in
       a whole stress run once the store has refused a packet or freed one
       as not adjacent, and over a server's copy once it has refused one,
       since which copy was dropped cannot be seen at the ports. The check
       that no request asks for a message that came good is then off too.
       Copies are freed as not adjacent in most runs (172 to 369 in the 25G
       stress runs), so only the server's copies and the rule that every
       declared gap had its ``REQUEST.TRIES`` requests and their wait still
       hold there. On the feeds that end their session the markers are
       checked against each good copy instead, and only copies that the
       chain rules may have freed are excused (Feed handler top-level test
       plan, Tests). The other feeds keep the run-wide excuse.
       test_stress_pressure refuses packets on purpose and keeps neither.
   * - ``DECIDE_DISABLED`` bound in the stress runs
     - The stress checks bound ``DECIDE_DISABLED`` by counts of copies, with
       a slack of 100 cycles around each session end and ``DISABLE``, and do
       not follow each copy. On the design before the decision unit counted
       the copies judged after their feed ended, all 18 stress runs tried
       (six fixed seeds and twelve at seed offsets 1 to 3) met the bound,
       because their second end copies and heartbeats came too late to be
       missed. That fault is caught by the directed tests
       (test_end_copies, test_disabled_counts and the decision unit's
       test_decide_disabled), not by the stress runs.
   * - Stress runs outside the checks
     - The stress modules inject no line faults, truncated or aborted
       frames, malformed packets, session mismatches or host frames, give
       no host command to a feed that is about to end its session, and
       start no new session on an ended feed. Other modules cover those
       alone.

Features not built and weaknesses
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - A feed's last packet freed as not adjacent
     - A stored packet that fits neither chain is freed and found again only
       by a later packet, heartbeat or session end. If it is the last packet
       of a feed and none of these follows, the stream stops before it with
       no gap marker.
   * - Feed state before a session-end marker
     - The session-end marker goes out through an empty gap at the end's
       sequence number, whose timer is loaded with zero. ``FEED_STATE.GAP``
       therefore reads 1 and ``FEED_GAP_END`` the end's sequence number for
       the few cycles until the marker is pushed, and for as long as a full
       output holds it back, although the feed waits for no line.
   * - Host commands behind a session end
     - A host command waits until the session-end marker is sent. The marker
       follows the feed's held and front chains and every wait and request
       of the gap below the end, so ``COMMAND_PENDING`` stays set for up to
       ``GAP_WAIT`` plus ``REQUEST_TRIES`` times ``REQUEST_WAIT``, and longer
       while the strategy holds ``tready`` low with the output full, and a
       ``DISABLE`` does not stop the recovery or free the chains meanwhile.
   * - Decision budget at the line rate
     - One feed that carries every shortest packet on both lines at 25G
       needs up to five decisions per packet time of 10.75 cycles, and gets
       5.4 with decisions two cycles apart, a margin of about 8%. The depth
       of four store records a line comes from the wait budget in the
       decision unit's design, not from a proof. The checker asserts that
       they never overflow, and the line-rate unit tests reach the case with
       skews of -60 to 60 cycles, but other mixes (several feeds with chains
       and timers at once) are exercised only by the random tests.
   * - Stored pulses held for a delivery
     - While any feed has a front chain to deliver, the stored pulses of
       every feed wait until the chain queue has drained and the delivery
       has gone, about 12 cycles at most. This delays other feeds' stored
       packets by that much. The hold rests on reasoning: the line-rate unit
       tests also pass with it removed, so no test shows the delivery
       starving without it.
   * - A packet being stored when ``SET_EXPECTED`` is applied
     - A packet of the feed that was routed to the store before the command
       and ends after it is not freed with the feed's stored packets. It is
       judged at its end against the new ``expected`` like any stored packet,
       so it can start the front or held chain, and one above the new value
       opens a gap that is requested. Every message then delivered is still
       the exchange's message at its sequence number, in order.
   * - Session end below what was delivered
     - A good session-end packet whose sequence number is below ``expected``
       is sent as it is. The feed ends at once, and its marker carries that
       sequence number although the strategy already has messages at and
       above it, so markers and messages of the feed are out of order.
   * - Mutant rows at repeated lines
     - Rows F38, F47 and F50 of the feed mutant table sit on lines whose
       text also stands elsewhere in ``gft_feed_decide_pipe.sv``, so the
       mutation run finds them by their line numbers alone. After an edit
       above them the run fails such a row with line gone until its number
       is brought up to date, or applies its fault to another copy of the
       text if the shift lands on one.
   * - Heartbeats while learning
     - A heartbeat that arrives while a feed learns its ``expected`` is
       judged against the old value and can open a gap that the first good
       packet then closes.
   * - Host transmit head-of-line blocking
     - Both lines share one host transmit port, so a frame for line B waits
       behind a frame for line A while A's transmitter is stalled and its
       FIFO is full.
   * - Transmit start lane
     - Request and host frames start in lane 0 only, so the gap after a
       frame is 12 to 19 bytes, up to 4 bytes longer than lane-4 starts
       would give.
   * - Store writer queue
     - Each store writer queues up to four RAM words. Back-to-back packets of
       40 bytes on both lines at one word a cycle with no gap between them
       would need more than the writers' slots give. Frames on a line always
       have their headers and gap between payloads, so this cannot happen
       behind the parser, and the FIFO checker asserts it.
   * - Standby copies at zero skew
     - With both lines carrying each packet at the same time, every second
       copy overlaps only the range in flight and is stored as the standby
       copy, then freed at the first copy's good end (168 of 168 in
       test_targets.test_throughput_25g). The standby rule that fixes FD-01
       needs this. The plan's throughput target asks for nothing stored
       beyond what the skew needs, and these copies go beyond it.
   * - Gap marker over a copy freed as not adjacent
     - A good copy freed as not adjacent is recovered only by a later
       request. If the server ignores every try, the gap marker covers a
       message that a line delivered, where the plan's random-run target
       asks for markers only where neither line nor the server delivered.
   * - Stale chains behind another feed's chain
     - After ``DISABLE``, ``SET_EXPECTED`` or ``LEARN`` the feed's chains
       that still wait in the output's command queues are freed only when
       the output reaches them. Behind another feed's chain that the
       strategy reads slowly they keep their cells in ``FEED_CELLS`` and
       count against the quota, and when nothing of the feed was being read
       ``COMMAND_PENDING`` also stays set until then, because the first of
       them tells where the feed's stream stopped.
   * - Session end queued before a host command
     - A session-end marker of the feed that waits in the output queue when
       ``DISABLE``, ``SET_EXPECTED`` or ``LEARN`` is applied still reaches
       the strategy after the command. Only chains and gap markers are
       dropped.
   * - ``OUT_MESSAGE`` over a message cut short
     - The register map does not say whether ``OUT_MESSAGE`` counts a
       message whose packet's data ends inside it, which the strategy sees
       as its first transfers closed by an empty transfer with
       ``packet_bad``. An empty last message of a bad packet and the extra
       transfer that ends a bad packet with no message open also look the
       same on the stream, told apart only by ``seq``. The stress checks
       accept a count between the two readings (test_stress_reset at 10G
       saw 595 where its stream held 596 such groups).
   * - ``packet_start`` on the extra cancel transfer
     - The Message stream section gives ``packet_start`` to the closing
       transfer of a message cut short when nothing of its packet was
       delivered, but does not say it for the extra transfer that ends a bad
       packet with no message open. The design sets it there too (seed 2031
       of test_stress_25g: a copy with a bad FCS whose count field was hit
       looked like a longer packet, was cut through with all its messages
       below ``expected`` and ended in one empty transfer with
       ``packet_start``, ``packet_end`` and ``packet_bad``). The stress
       checks accept both.
   * - A gap closed by a host command
     - The register map does not say whether a gap that ``DISABLE``,
       ``SET_EXPECTED`` or ``LEARN`` closes without a marker counts as
       ``DECIDE_GAP_FILLED`` ("a gap closed without loss"). The design counts
       it in neither ``DECIDE_GAP_FILLED`` nor ``DECIDE_GAP_LOST``
       (``DECIDE_GAP_OPEN`` 37 with 36 filled or lost, test_stress_pressure
       at 10G with seed 1062), and the stress checks accept that.
   * - Timer resolution
     - ``GAP_WAIT`` and ``REQUEST_WAIT`` are given in µs, and the
       specification does not say that a wait counts ticks of the free
       running microsecond, so that it can end up to one tick early. A
       retry came 475 cycles after the try before it with a
       ``REQUEST_WAIT`` of 12 ticks of 40 cycles (test_stress_reset at 10G).
       The stress checks allow one tick less.
   * - ``expected`` after a session end
     - The specification does not say what ``expected`` is after a session
       end, nor what ``ENABLE`` of an ended feed starts from, although a
       new session of the exchange starts its own numbering. The feed
       reads the session end's sequence number (test_end_state), which the
       stress checks require.
   * - Stored messages at or above a session end
     - The specification assumes that the exchange sends no message at or
       above its session end's sequence number, and does not say what a
       feed does with a held chain that lies above the end when the end is
       decided, or with an end below ``expected`` while a held chain is
       stored. The gap below such a chain runs to its start, so its requests
       ask for messages past the end, a server answer that reaches past the
       end is dropped (``DECIDE_DISABLED``), those messages get a gap marker,
       and the held messages are delivered ahead of the session-end marker.
       A packet already being cut through when the end is decided is
       delivered whole. These were found by reading the decision pipeline
       and have not been run. A packet past the end that is still being
       stored when the end is decided is dropped at its end
       (test_end_stored_past).
   * - A late session-end copy after ``ENABLE``
     - A copy of a session end whose header came before the first copy's
       verdict is judged at its end. If the host has written ``ENABLE``
       after the marker by then, the copy ends the feed again, with a second
       marker, ``DECIDE_SESSION_END`` and ``IRQ_STATUS.SESSION_END``. This
       needs a copy whose frame ends long after the first copy's, for
       example one padded after its UDP length, and an ``ENABLE`` within
       that time. It was found by reading the decision unit and has not
       been run.
   * - Packets during the initialization sweep
     - The parser and the route stage do not wait for ``STATUS.INIT_DONE``.
       A feed packet that arrives after block lock and before the sweep ends
       counts ``PARSE_FEED_PACKET`` and ``DECIDE_DISABLED`` (or
       ``DECIDE_SESSION_MISMATCH``), where Reset and initialization drops
       such frames without a count. Host commands are also taken during the
       sweep, so an ``ENABLE`` written then lets a packet be cut through,
       or counted as ``DECIDE_NO_CELLS``, before ``INIT_DONE``. Found by
       reading the RTL and not run; the tests wait for ``INIT_DONE``.
   * - Standby copy freed at a good cut-through end
     - The register map counts a standby copy freed when its cut-through
       copy ends good as ``DECIDE_DUPLICATE``, but the decision unit frees
       it with no count. A second standby copy, freed at its own end, counts
       nothing either. Found by reading the decision pipeline and not run.
   * - Order of a session mismatch and a disabled feed
     - The specification does not say which counter a packet counts whose
       session is wrong and whose feed is disabled or ended. The design
       counts ``DECIDE_SESSION_MISMATCH``.
   * - Checker coverage of the queues, bypass and flush
     - ``gft_feed_decide_checker`` asserts the interlock, the record limits
       and the queue room, but not that stage 1 took the entry that stage 3
       wrote (only the decision-pipeline model checks that), and no bound
       on ``COMMAND_PENDING``. The output checker leaves the flush count
       and the resume point to the tests. The decision unit's tests of a
       command in each phase of a delivery, of a command beside another
       feed's chain read, of a reset during a flush and of a session end
       during a flush run against the testbench's output model, which
       delivers a chain whole. The output unit's own phases (the last
       cell, a stale chain being dropped) are run only by the output unit's
       test and the top-level command tests, and were checked here by
       reading the RTL alone.
   * - Store records with two feeds on separate lines
     - The line-rate unit tests put one feed on both lines. Two feeds, one
       a line, stored at the line rate while the output takes a command in
       a cycle with a chance of 1, 0.5 and 0.2, passed without an
       assertion, but the depth of four records a line still rests on the
       wait budget and not on a proof.
   * - Session mismatch on a damaged packet
     - The session is compared at the header, before the packet's verdict.
       A copy whose session bytes were damaged on the line counts as a
       session mismatch, sets the feed's sticky bit and raises the
       interrupt, although the packet then ends bad (27 in the random run).
