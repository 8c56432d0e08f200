Registers (``gft_feed_regs``)
-----------------------------

The register unit is the host's view of the feed handler. It holds the request
settings and the feed table and drives them to the other units as
``regs_all_cfg`` and ``regs_all_feed_cfg``, counts the events of every unit,
raises the interrupt, passes feed commands to the decision unit and reads
back each feed's state. The register map itself is in the interface
specification, section Registers, and in ``sw/gft_feed_regs.h``.

The unit is split into four files:

* ``gft_feed_regs``: the top level, the reset flag that opens the port, and
  the registers that take every event pulse once before it is counted.
* ``gft_feed_regs_axil``: the AXI4-Lite slave.
* ``gft_feed_regs_file``: the map, that is the settings, the feed table,
  status, interrupt, commands, the readback latches and the read mux of all
  of them.
* ``gft_feed_regs_counters``: 57 event counters and the 1 µs time base.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``host_regs_*``, ``regs_host_*``
     - in, out
     - AXI4-Lite
     - Register port, 16-bit addresses, 32-bit data.
   * - ``regs_host_irq``
     - out
     - 1
     - Interrupt, registered.
   * - ``regs_all_cfg``
     - out
     - ``gft_feed_cfg_t``
     - Request settings and the tick period, straight from the registers.
   * - ``regs_all_feed_cfg``
     - out
     - 8 x ``gft_feed_feed_cfg_t``
     - Feed table.
   * - ``store_regs_init_done``
     - in
     - 1
     - The store's initialization sweep has ended.
   * - ``pcsrx_regs_link``
     - in
     - 2 x ``gft_link_t``
     - Status of each line's receive PCS.
   * - ``regs_decide_cmd``, ``decide_regs_cmd_ready``
     - out, in
     - ``gft_feed_host_cmd_t``
     - Feed command, held until taken.
   * - ``decide_regs_state``
     - in
     - 8 x ``gft_feed_state_t``
     - Feed state for readback. Its ``mismatch`` field is a one-cycle pulse.
   * - ``store_regs_free_cells``, ``store_regs_feed_cells``
     - in
     - 10, 8 x 10
     - Free store cells and the cells of each feed.
   * - ``all_regs_line_events``, ``all_regs_events``
     - in
     - 2 x ``gft_feed_line_events_t``, ``gft_feed_events_t``
     - Event pulses of every unit, ORed at the top level.

AXI4-Lite slave
~~~~~~~~~~~~~~~

The slave takes a write address and write data in either order and holds
each until the response, so one write is in flight. The register file sees
one write pulse in the cycle after both are in, with the word address and the
data registered. A read is independent of the write and also one at a time.
The ready outputs are gated by a flag that is cleared by the synchronized
reset and set on the first clock edge after it ends, which is the third rising
edge of ``clk`` at which ``rst_n`` is high. The port takes nothing in reset and
opens without waiting for the store.

Reads
~~~~~

The map has 194 readable words, 57 of them counters, and a
single-cycle mux from the address register to ``rdata`` through all of them
is more than we want at 390.625 MHz. So a read takes three stages:

#. The address is taken and registered.
#. The register file and the counter block each register the value of the
   addressed word, or zero when the word is not theirs. The feed readback
   first selects the feed from address bits 7:4 and then the word.
#. The two values are ORed and registered into ``rdata``, and ``rvalid``
   rises in the next cycle.

The latches of the 64-bit readback values are loaded in stage 2. A read of
``FEED_EXPECTED_LO`` stores bits 63:32 of the same ``expected`` sample in the
feed's own latch, and ``FEED_EXPECTED_HI`` returns the latch. ``gap_end`` works
the same way. We keep a latch pair per feed (512 flops) rather than one shared
pair, so that software reading two feeds in an interleaved order, or an
interrupt handler that reads another feed between the halves, still gets
consistent values.

Events, counters and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit drives only its own fields of the event structs, and the top level
ORs them. The register unit registers the two structs and the per-feed
``mismatch`` pulses once, and both the counters and the interrupt logic work
from those registers. This keeps the OR tree and the 32-bit incrementers in
separate cycles. The counters are plain 32-bit incrementers, one per event,
and counter index i is bit i of the packed struct, so the struct's last field
is counter 0.

``IRQ_STATUS`` is set by its causes and cleared by W1C writes. The set is
applied after the clear, so a cause that meets a clear leaves its bit set.
The link causes compare each line's five status bits with their value one
cycle earlier, and a flag that is cleared in reset keeps the first cycle
after reset from counting as a change. ``regs_host_irq`` is the registered OR
of ``IRQ_STATUS & IRQ_MASK``.

Commands
~~~~~~~~

A write to ``CMD`` with a known code loads the command register with the
code, the feed and both halves of ``CMD_VALUE``, and its valid bit is
``BUSY``. The decision unit takes it with ``decide_regs_cmd_ready``, and the
valid bit clears. A ``CMD`` write while the register is valid, or with an
unknown code, changes nothing. We chose to drop such a write rather than
queue it, because software has to poll ``BUSY`` anyway to know a command was
taken, and a queue would only hide a lost command one level deeper.

Time base
~~~~~~~~~

``US_COUNT`` runs from a fractional divider that adds eight eighths of a
cycle per clock and ticks when the sum reaches ``TICK_PERIOD``. The
remainder is kept, so the reset period of 3125 gives a tick every 390 or 391
cycles and exactly 1 µs on average at 390.625 MHz. The period also goes out
in ``regs_all_cfg.tick_period`` for the units that keep their own timers.

Verification
~~~~~~~~~~~~

The checker ``gft_feed_regs_checker`` asserts the AXI4-Lite handshake rules,
that the port is closed in reset, one read and one write in flight, OKAY
responses, read data within four cycles, and that a command is held stable
until it is taken and has a known code.

The unit tests (``dv/feed/unit/regs``) read the map from ``sw/gft_feed_regs.h``
and keep a model of every register from the interface specification. The
model tracks the cycle in which each write takes effect and in which each
read samples, so every read is compared exactly, and the configuration and
command outputs and ``regs_host_irq`` are compared in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - ``test_reset_values``
     - Every register read after reset, before and after ``INIT_DONE``.
   * - ``test_access_types``
     - Every register written with random data and read back, addresses
       outside the map, and the low address bits.
   * - ``test_feed_table_and_settings``
     - 300 random writes to the settings and the feed table.
   * - ``test_status_and_readback``
     - Random link status, cell counts and feed state, at both speeds.
   * - ``test_latched_halves``
     - 64-bit values that change between the ``_LO`` and ``_HI`` reads,
       with reads of another feed in between.
   * - ``test_counters``
     - Random pulses on all 57 events at 30% per cycle, counters read while
       counting and at the end.
   * - ``test_interrupts``
     - Each cause, masked and unmasked, W1C clears, the link state at reset,
       a clear in every cycle offset from -3 to 3 around a cause, and random
       causes, masks and clears.
   * - ``test_commands``
     - Commands with random codes and values, decision-unit delays from
       none to forever, a ``CMD`` write while ``BUSY``.
   * - ``test_us_count``
     - ``TICK_PERIOD`` of 3125, 80, 12, 4 and 1000.
   * - ``test_axi_random``
     - 400 overlapping reads and writes with address, data and response
       stalls, events and commands running.
   * - ``test_reset_mid_access``
     - Reset with a read and a write in flight, then both presented in the
       first cycle after reset.

All eleven tests pass on the simulator, and under Verilator with coverage and
assertions both from zero and from random initial state. They reach every
line and branch of the four RTL files. Counter wrap at 2^32 is not reached in
simulation.
