akeley-tm architecture
======================

We keep the hits of every link for the last RING_DEPTH crossings in 16 banks
and read each accepted window out as one fragment. Hits enter on the link
ports, get their full crossing number in the link ingress, wait in a queue per
link until every link has reached the same crossing, and cross a banyan to
their bank. A hit of link l at crossing c goes to bank (c + l) mod N, so the N
lists of one crossing sit in N different banks and one crossing can be read
in a single pass.

.. code-block:: text

    link ports -> link ingress -> ingress queues -> network -> banks (x N)
                  extend, lock,   deskew, markers,   omega,     data and link RAMs,
                  police, close   steering           priority   allocator, quota
                                                                     |
    command -----> trigger unit --> matcher <-- walk reads ----------+
                   expiry, pins       |  <-- directory reads -- crossing directory
                                      v                          garbage collector
                               fragment builder --> physics and spy streams
    AXI4-Lite ---> registers and counters

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Holds
   * - Link ingress
     - akt_link_ingress
     - Crossing counter, per-link extension, lock, order check, policer,
       late check, closes, close horizon
   * - Ingress queues
     - akt_ingress_queues
     - 128-word queue per link, head window, deskew, markers, ring guard,
       first-stage steering
   * - Network
     - akt_network, akt_switch_element
     - Omega stages of 2x2 elements, blocked counts, priority, backpressure
   * - Banks
     - akt_banks, akt_bank_frontend, akt_cell_allocator
     - Data and link RAMs, port arbitration, free list, open lists, walk
       reads, splices
   * - Buffer manager
     - akt_buffer_manager
     - Cells used per bank and link, reserves, caps, shared pools
   * - Crossing directory
     - akt_crossing_directory
     - List entries per bank and slot, closed crossings, sealed frontier,
       pin counts
   * - Garbage collector
     - akt_garbage_collector
     - Collector pointer, frees, admission
   * - Trigger unit
     - akt_trigger_unit
     - Command stream, extension, expiry, pins, slots in flight, busy
   * - Matcher
     - akt_matcher
     - Directory reads, list walks, physics and spy contexts, spy scheduler
   * - Fragment builder
     - akt_fragment_builder
     - Beat packing and both AXI4-Stream ports
   * - Registers
     - akt_regs
     - AXI4-Lite, configuration, status, counters, drain

Units talk through SystemVerilog interfaces with modports (``rtl/if``). The
top level has flat ports. RAMs sit behind ``akt_ram_1rw`` and
``akt_ram_1r1w``, which keep arrays of 4,096 bits or fewer in flops and map
larger ones to the platform's macros.

Crossing order
--------------

Every unit orders crossings by a 32-bit linear count with modular compares.
Queue and network words carry only the low 16 bits, which name a ring slot
and a directory tag. Each link ends every crossing from the enable crossing on
with exactly one marker, which carries the list's dropped count and flags.
The words for any one bank leave a link in crossing order, while words for
different banks may pass each other in the link's four-entry head window. A link releases words of crossing
c only when c is not after the close horizon h, so all links release the same
crossing together and each bank sees exactly one link's list per crossing.
Deskewed traffic is a cyclic shift, which an omega network passes without
internal conflict.

Network
-------

The network follows the first banyan study of the reference set (Banyan ATM
switch simulation study, sections 5.1 and 5.2): self-routing 2x2 elements,
a non-blocking first stage fed by two queues that offer words differing in
the destination MSB, and the enhanced priority in which a 3-bit saturating
blocked count decides and equal counts alternate. From the cost-performance
study (section 4.6.1) it takes link-capacity backpressure: an element sends
only into a buffer that showed space at the previous edge, so the network
never drops a word.

Banks
-----

Each bank stores 2048 hits in one 2048x39 SRAM macro and keeps one linked
list per link and crossing. The next-cell pointers live in a link RAM of four
128x64 register files, four pointers to a row, written through the bit mask.
The free list lives in the same RAM. A never-used pointer hands out cells
that were never written, so no RAM is initialized after reset. Freeing a list
is one splice, whatever its length.

The link RAM takes one read and one write per cycle. The write of an append
(or of the marker's tail pointer, which points the last cell at itself so
that no walk reads an unwritten word) has the write port, and a splice uses a
free cycle. Walk reads wait while the write stage is busy or a pop is urgent
(fewer than two cells prefetched, the never-used pointer spent, two or more
free cells), and otherwise go before pops. A read of the cell being written
is bypassed. A read of another cell of that row never happens, because the
pop waits for the write and the splice for the walk. The last free cell is
popped without a read unless a splice writes its link in that cycle.

The buffer manager counts the cells of each link in each bank in flops, one
12-bit count per bank and link (256 in the 16-link build). A bank reads one
count for its grant and one for a release in each cycle, and the arithmetic is
done once per bank on the selected counts rather than beside every count. A
grant's new count is written back in the next cycle. A grant of the same link
in that cycle reads the value being written back, and a release of the link
takes it in along with any grant of its own cycle, so no count is lost when
updates meet. For example, a link holding 6 cells that is granted in cycles 10
and 11, and whose release of 4 cells is applied in cycle 11, holds 4 cells
from cycle 12 on. The share of a release that came from the pool leaves the
pool count two cycles later. The used-cell count of the block is kept as one
total of grants less released cells, three cycles behind a grant and four
behind a release.

Collection and triggers
-----------------------

The collector frees the oldest crossing g once it is past the retention
(LATENCY + WINDOW + LATE_MARGIN), sealed and unpinned. A trigger pins its
window's slots, oldest first, once the window fits in the ring ahead of g.
The expiry test is made at the accept's transfer, in the same place and
cycle as the collector's decision, and from then until the trigger pins its
window it holds the collector off its first crossing. So a trigger never pins
a crossing that is being freed. The matcher reads the window's directory
entries, then walks the lists in fragment order, and the builder packs the
words into beats for each port.

Protocol models
---------------

``model/`` holds the Murphi models of the crossing lifecycle and of the
bank's link-RAM pipeline, run by ``make model``. ``model/README.rst`` says
what each covers and leaves out.
