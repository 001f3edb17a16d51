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

Ingress queues
--------------

Each link has a 128-word queue, a RAM FIFO whose four oldest entries sit in
a head window of flops. A hit entry is one word, and a close entry is a run
that leaves as one marker per crossing. The window entry carries the crossing
and bank of its next word, and a word is eligible when no older entry of the
window has a word for the same bank and its crossing passes three send
tests: deskew (not after the horizon h), ring guard (less than RING_DEPTH
past the collector g) and seal span (less than 32 past the sealed frontier
S).

Lanes l and l + N/2 feed the same first-stage element, and a steering block
per pair picks the two words so that their bank MSBs differ. The oldest
eligible word of each lane goes when the MSBs already differ. Otherwise the
lane whose turn it is keeps its oldest word and the other offers its oldest
word of the other MSB, and the turn passes once the kept word has been sent.

The steering decides a cycle ahead and registers the offer and the slot it
takes from each window. A lane cannot know in time whether its current
offer will be taken, so it shows the steering the candidates of next cycle's
window twice, once with the offered word gone (or its run stepped one
crossing) and once with it still there. The steering makes the decision for
all four outcomes of the pair, and the two sends of the cycle pick one. So
no path runs from one lane's window through the pair decision into the
other lane's window, and the word on the network comes straight from the
window by a registered slot. A lane still sends a word in every cycle its
port is ready on deskewed traffic, because a refused offer stands again.

Every lane registers its own copy of h, g and S next to its compares, and
the window registers the send tests for the crossing each entry shows in the
next cycle and for the one after it, so a run steps one marker a cycle. The
steering's view uses the tests registered in the current cycle. Each copy is
one or two cycles older than the frontier, which is safe because the
frontiers only move forward: an older h, g or S can only fail a test that the
current value would pass, so a word waits longer and never leaves early. A
word held by the horizon is offered three cycles after h passes it, and an
entry into an empty lane two cycles after it is presented (queue unit test
``latency``, ``make test TEST_DIRS=dv/unit/queues/``).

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
