Packet store
------------

``gft_feed_store`` holds the UDP payloads of stored packets in 512 cells of
128 bytes. The data sits in one single-port RAM of 2048 words of 256 bits
(``gft_ram_sp``), so a cell is four RAM words. Each line has a writer that
gathers four 64-bit payload words into one RAM word, and one reader sends
whole chains to the output unit. The three share the RAM port in fixed slots.
Cell links, the free list and the counts live in flops beside the RAM, and a
packet's length is kept in a descriptor register file indexed by the packet's
first cell.

The unit is split into parts that ``gft_feed_store`` only connects, so that
each can be laid out alone:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Module
     - Contents
   * - ``gft_feed_store_ram``
     - RAM slots, the data RAM and the descriptors
   * - ``gft_feed_store_writer``
     - one line's writer, two instances (``LINE`` 0 and 1)
   * - ``gft_feed_store_reader``
     - the chain reader
   * - ``gft_feed_store_count``
     - grants and counts
   * - ``gft_feed_store_list``
     - links and free list, which again only connects the two parts below
   * - ``gft_feed_store_list_control``
     - the free list's head, tail and count, the sweep, the joins and the pops
   * - ``gft_feed_store_list_bank``
     - the link flops of a quarter of the cells, four instances (``BANK`` 0
       to 3)

The parameter ``CELLS`` (default 512) sets the number of cells for proofs and
small tests, and every internal width follows from it. The ports keep the
package widths.

RAM slots
~~~~~~~~~

A two-bit slot counter runs from reset. Each slot has a first claimant and
lends itself in a fixed order when that claimant has nothing to do.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Slot
     - Order of claim
   * - 0
     - writer A, reader, writer B
   * - 1
     - writer B, reader, writer A
   * - 2
     - reader, writer A, writer B
   * - 3
     - a writer with two or more RAM words waiting (A first), reader, writer A,
       writer B

Within a packet a writer at 25G fills one RAM word every four cycles, which
its own slot takes. Because every packet starts in a new cell, its last RAM
word is usually partial, and a short packet can complete two RAM words in two
cycles (for example a 40-byte packet). Slot 3 drains such a backlog. Each
writer queues up to four RAM words, and the checker flags a push into a full
queue.

Writers
~~~~~~~

A grant for line L reserves cells for the next STORE packet of that line. The
writer keeps up to four grants in a queue and takes the oldest one at the
packet's ``sop``, so a grant for the next packet can arrive while the current
one is still being written.

A cell is taken off the free list when a word starts one, that is on word 0,
16, 32 and so on of the packet. When both writers take a cell in the same
cycle, writer A takes the head and writer B the cell after it. The writer links
its previous cell to the new one in the same cycle. A packet that needs more
cells than it was granted keeps the cells it has, drops its remaining words
and ends bad, so a length error upstream never takes a cell the packet does
not own.

The eop word goes into a RAM word like any other, partial or not. The packet
end is acted on when that last RAM word is written to the RAM:

* a good packet's length in bytes is written to the descriptor of its first
  cell;
* a bad packet's cells join the free list;
* reserved cells that the packet did not use go back to the counts;
* ``store_decide_stored`` pulses in the next cycle, with the first and last
  cell and the number of cells used.

So when the pulse comes, the eop word and the descriptor are readable, and a
bad packet's cells are already free. A bad packet with no cell (one that came
without a grant) pulses with ``cells`` zero.

Grants and counts
~~~~~~~~~~~~~~~~~

Each feed has a count of the cells it holds or has reserved, and the store has
an ``available`` count of cells that are neither held nor reserved. These are
``store_regs_feed_cells`` and ``store_regs_free_cells``. A grant adds the
request to the feed's count and takes it from ``available``. Taking a cell
off the free list changes neither, because the cell was already counted as
reserved. The counts fall when cells are freed (FREE, the end of a chain
read, a bad packet) and when a packet returns the reserved cells it did not
use.

A request of ``cells`` cells for feed f is answered one cycle later from a
register, using the counts of the request cycle:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Answer bit
     - Set when
   * - ``refuse_quota``
     - feed_cells[f] + cells > quota[f]
   * - ``refuse_full``
     - available < cells + 12 for a packet that does not cover ``expected``,
       available < cells for one that does, the line already has four grants
       waiting, or the initialization sweep has not ended
   * - ``grant``
     - neither refusal applies

Both refusal bits can be set in one answer. For example, with 17 cells
available and none held by the feed, a request of 5 cells that does not cover
``expected`` is granted and leaves exactly the reserve of 12, and a request of
6 is refused. A packet that covers ``expected`` may then take the last 12.

Free list and links
~~~~~~~~~~~~~~~~~~~

The free list is a linked list with a head, a tail and a count. The links are
512 flops of 9 bits, so the writers, the decision unit's LINK and FREE, the
joins and the reader's walk all use them in the same cycle and never wait for
each other. A LINK written in cycle t is seen by the reader from cycle t+1.

Up to four chains can join the free list in one cycle, always in this order:
the decision unit's FREE (or the initialization sweep), the chain that the
reader has finished, writer A's bad packet and writer B's bad packet. The list
tail is linked to the first chain's head, each chain's tail to the next
chain's head, and the last chain's tail becomes the list tail. When the pops
of the same cycle empty the list, the first joining chain's head becomes the
new head. The link of the last free cell is never used, because the count
runs out first.

The links are kept in four banks of 128 cells, by the upper two bits of the
cell number. Each bank decodes every write port for its own cells, and has
three read ports: the list head, the cell after it and the reader's cell. A
bank answers zero for a cell of another bank, so the list control ORs the
four answers for the head and the next cell, and the reader ORs those for its
walk. The write ports are, from lowest to highest precedence, writer A's and
writer B's links, LINK, the links between joining chains in list order, and
the link of the old list tail.

Both writers taking a cell in one cycle read two links in a row (the head's
link and the link after it). This is the longest path through the link
flops: two reads of 128-to-1 multiplexers of 9 bits in the banks, each
followed by the OR of the four banks in the list control.

Reader
~~~~~~

``out_store_read`` is taken when the walker is idle and fewer than two chains
are waiting to be freed. The walker reads the descriptor of the packet's first
cell, takes its length in the next cycle and then asks for one RAM word per
slot, following the links every four RAM words. After a packet's last RAM
word, it goes on to the cell that the last cell links to, unless the last cell
is the chain's ``tail``. The RAM words go into a buffer of three words, and a
read is only asked for when the buffer has room for its data.

The output side sends each buffered RAM word as up to four words, with
``sop`` on a packet's first word and ``eop`` and ``last_lane`` from the
descriptor length on its last. ``good`` is set on every word. When the last
word of the chain has been taken, the chain (``head``, ``tail``, ``cells`` and
``feed`` of the request) joins the free list and leaves the feed's count.

A pulse on ``out_store_drop`` stops the chain early. In that cycle the
walker goes idle without asking for a RAM word and the output side offers
nothing. A chain that the walker had not finished goes into the closing queue
at once. The buffer is then emptied one RAM word a cycle, including the word
of a read still in flight, and the chain joins the free list with its full
``head``, ``tail`` and ``cells`` when its end-of-chain word is dropped, or
when the buffer is empty and nothing is in flight. The cells already read
were never freed, so the chain is still linked from ``head`` to ``tail`` and
the counts fall by its whole ``cells``, as at a normal end. No read is taken
while the drop lasts.

With the output always ready, the reader sends one word a cycle as long as it
gets a slot every four cycles, which slot 2 alone gives when the packets fill
whole RAM words. A short last RAM word and the descriptor cycle of each packet
cost reader slots, which the slots that the writers leave free make up.

Initialization and reset
~~~~~~~~~~~~~~~~~~~~~~~~

After reset the sweep appends one cell per cycle to the free list through the
first join port, and ``store_all_init_done`` rises after the 512th cell. Until
then every grant request is refused as full and no chain read is taken. A
reset in mid-traffic drops every packet, chain and count. The link,
descriptor and data contents are not reset, because nothing reads them before
the sweep and the writers have written them again.

Verification
~~~~~~~~~~~~

``gft_feed_store_checker`` is bound to the store and checks:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``a_conservation``
     - available plus every feed's count equals ``CELLS``
   * - ``a_free_list_count``
     - the free list's count equals available plus the cells reserved by both
       writers
   * - ``a_pop_free``, ``a_join_held``, ``a_join_length``, ``a_free_model``
     - a cell is taken only when free and freed only when held, a joining
       chain walks from its first to its last cell in exactly ``cells`` cells,
       and the free cells counted this way equal the list's count
   * - ``a_grant_quota``, ``a_answer_once``, ``a_grant_exclusive``
     - the grant rule above, one answer per request one cycle later
   * - ``a_word_held``, ``a_read_request_held``, ``a_sop_first``
     - valid and ready handshakes (a word offered may be withdrawn only by a
       drop), and sop and eop order on each line
   * - ``a_slot_exclusive``, ``a_slot_requested``, ``a_write_owner``
     - one owner per RAM cycle, and only a writer writes
   * - ``a_read_written``
     - the reader reads only RAM words written since their cell was taken

The unit tests in ``dv/feed/unit/store`` run the store against a Python model
of cells, grants, chains and counts. The model predicts every grant answer and
both counts in every cycle, checks each stored pulse, links or frees each good
packet at random, reads chains with random backpressure and compares every
byte read with the bytes written. Every test ends with the store empty and all
512 cells available.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - ``test_single_packets``
     - packets of 20 to 1472 bytes around the RAM word and cell edges
   * - ``test_random_25g``
     - both lines at one word a cycle, good, bad and truncated packets
   * - ``test_random_25g_back_to_back``
     - no gap between packets on either line
   * - ``test_random_10g``
     - both lines at two words in five cycles, output ready 30% of cycles
   * - ``test_store_pressure``
     - long output stalls, small quotas, full store and reserve refusals
   * - ``test_quota_and_reserve``
     - exact quota and reserve edges, both refusals at once, a full grant
       queue
   * - ``test_overlong_packet``
     - a packet longer than its grant on each line
   * - ``test_reset_mid_traffic``
     - three resets of one to three cycles under traffic, each followed by a
       request in the first cycle out of reset
   * - ``test_drop_mid_chain``
     - chains of up to ten packets stopped by a drop after a random packet
       end, with the counts checked in every cycle until the chain is freed
