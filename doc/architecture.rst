akeley-tm architecture
======================

We keep the hits of every link for the last RING_DEPTH crossings in 16 banks
and read each accepted window out as one fragment. Hits enter on the link
ports, get their full crossing number in the link ingress, wait in a queue per
link until every link has reached the same crossing, and cross a banyan to
their bank. The bank of a link turns with the crossing (see Buffer quota in
``doc/interface.rst``), so the N lists of one crossing sit in N different
banks and one crossing can be read in a single pass.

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
     - Queue per link, head window, deskew, markers, ring guard,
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
different banks may pass each other in the link's four-entry head window. A
link releases words of crossing c only when c is not after the close horizon
h, so all links release the same crossing together and each bank sees exactly
one link's list per crossing.
Deskewed traffic is a cyclic shift, which an omega network passes without
internal conflict.

Ingress queues
--------------

Each link's queue (see Queue overflow in ``doc/interface.rst``) is a RAM FIFO
whose four oldest entries sit in a head window of flops. A hit entry is one
word, and a close entry is a run that leaves as one marker per crossing. The
window entry carries the crossing and bank of its next word, and a word is
eligible when no older entry of the window has a word for the same bank and
its crossing passes three send tests: deskew (not after the horizon h), ring
guard (less than RING_DEPTH past the collector g) and seal span (less than 32
past the sealed frontier S).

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

A lane builds its view from registers alone. Whether an entry joins the
window in the next cycle is itself registered a cycle ahead (the view load),
from the same terms as the load. The send of the cycle comes in last there,
because a pop only makes room in a full queue or a full window. For the same
reason the queue keeps its full flag and its pending close write in
registers instead of comparing the occupancy, and each window entry keeps a
flag that its next word is its last, so the send reaches the window select
without decoding a reach. Every slot of the view has its own copy of these
flags, because each flag selects a whole view. The wide write and load data
selects take registered copies of their select signals, which keeps their
fan-out off the decision.

A queued close holds the crossing after its run (its stop) instead of the
run's last crossing. The stop becomes the window's tail when the close
loads, so the tail moves without an increment, and the run's span is
stop - tail - 1. Neither the load nor the send tests form a carry chain over
all 32 bits. The span is summed in two 16-bit halves, with the upper half
formed for both carries of the lower one. The reach of a loading run sums
only the low log2(N) bits of the span and tells from the operands whether
the upper bits of the sum are zero. The ring guard and seal span tests
subtract only the low bits that RING_DEPTH and 32 span and compare the upper
bits of c and the frontier for equality, and the deskew test compares c with
h in two halves. For example, c - g < 512 holds when c and g agree above bit
8 and c[8:0] is at least g[8:0], or when c is one above g there and
c[8:0] is below g[8:0].

Every lane registers its own copy of h, g and S next to its compares, and
the window registers the send tests for the crossing each entry shows in the
next cycle and for the one after it, so a run steps one marker a cycle. The
steering's view uses the tests registered in the current cycle. Each copy is
one or two cycles older than the frontier. This is safe because the
frontiers only move forward. An older h, g or S can only fail a test that the
current value would pass, so a word waits longer and never leaves early. A
word held by the horizon is offered three cycles after h passes it, and an
entry into an empty lane two cycles after it is presented (queue unit test
``latency``, ``make test TEST_DIRS=dv/unit/queues/``).

Network
-------

The network follows the Banyan ATM switch simulation study (sections 5.1 and
5.2). It is built of self-routing 2x2 elements, with a non-blocking first
stage fed by two queues that offer words differing in the destination MSB,
and it uses the enhanced priority in which a 3-bit saturating blocked count
decides and equal counts alternate. From the cost-performance study (section
4.6.1) it takes link-capacity backpressure. An element sends only into a
buffer that showed space at the previous edge, so the network never drops a
word.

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
A walk read answers the hit and the next cell, registered, two cycles after
it is accepted. The link RAM's read data also goes to the matcher one cycle
after (``rsp_link``), so the matcher can chase a list at one read a cycle.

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

The collector frees the oldest crossing g once it is past the retention,
sealed and unpinned (see Buffer retention and collection in
``doc/interface.rst``). A trigger pins its window's slots, oldest first, once
the window fits in the ring ahead of g. The test for room registers the
distance from g to the window's last crossing and corrects it in the next
cycle by the step of g, which is never more than one crossing a cycle. The
compare then sees g as of the cycle before, as a single-cycle compare would,
without a 32-bit subtract in series with it. The expiry test at the accept's
transfer and the hold on the collector until the window is pinned (see
Commands in ``doc/interface.rst``) make sure that a trigger never pins a
crossing that is being freed. The matcher reads the window's directory
entries, then walks the lists in fragment order, and the builder packs the
words into beats for each port.

A trigger is in flight until its fragment's last beat has left the port, and
its window stays pinned until then. The builder's frag_done frees the
trigger's slot and queues the window for unpinning. The unpins run one window
at a time in the order the fragments ended, one slot a cycle, so a window takes
WINDOW cycles. Both ports can end a fragment in the same cycle, so the queue
takes two entries a cycle, physics first. It never holds more than MAX_TRIG
windows, because a slot's next trigger is admitted only after the slot's old
window is unpinned. Pins are made at the same rate of one window per WINDOW
cycles, so the queue does not grow without bound. A stalled port therefore
keeps its trigger's crossings for as long as the stall lasts, even when the
matcher has read all of its lists, and g waits at the window's first crossing.

Matcher
-------

The matcher has a physics and a spy context, each with a front end that reads
a trigger's window from the directory, a walker that reads the lists from the
banks, and an output stage that sends the fragment words. Both contexts keep
their tables and hits in register-file RAMs behind ``akt_ram_1r1w``, so the
flops left are control state, counters and short queues.

The front end reads the window one crossing a cycle and applies the
truncation rule per link as the answers come in. The directory's answer is
registered, so the front ends take it without a register of their own. To
fit the cycle, each bank's entry is checked against the crossing's tag
before the rotation to links, and the dropped count is summed for its three
cases (part ended, list cut, list taken whole) side by side and chosen at
the end. Each answer is written whole into the context's entry table, one
row a crossing, and after the last answer the 16 link words go into one more
row. Two buffers let the directory pass of one trigger overlap the sequencing
of the one before. The sequencer reads the link-word row once a fragment into a
register and then one entry a list, and it gives every list to walk a slot in
fragment order, with its bank, head and the count it may take.

.. list-table::
   :header-rows: 1

   * - RAM (per context)
     - Shape
     - Row
     - Contents
   * - Entry table
     - seven 128 x 64 side by side (448-bit rows, 34 rows used)
     - buffer and crossing index, or buffer and the link-word row
     - 16 entries of head (11 bits) and count taken (12 bits), or 16 link
       words of four flags, dropped count and stored count (28 bits, the link
       number is added on output)
   * - Hit RAM
     - four 128 x 64, one per slot group (slot mod 4)
     - the slot's upper two bits and hit index bits 5 to 1
     - two hits, written one at a time through the bit mask

Only 34 rows of the table are in use (12,672 bits), but the crossing must be
written in one cycle, and 16 entries a row need the full width. The link
word's fields have the widths of the fragment format (see Fragments in
``doc/interface.rst``), with 12 bits for each count, so 28 bits hold
everything but the link number. The list masks (one bit per link and
crossing with hits to take) stay in flops, because the sequencer scans them
to find the next list.

A slot holds up to 64 hits and reads one cell a cycle. The bank reads the hit
and the next cell in the same cycle and answers them as described in Banks. A
slot whose read was accepted in the last cycle reads the next cell from
``rsp_link``, so one list alone in a bank is read at one hit a cycle. If that
read is not accepted, the slot takes the pointer from the registered answer a
cycle later, or from its own copy after that. A slot asks for a read only
while its buffered hits plus the reads in flight stay under 64, which is the
read-ahead credit. For every bank the oldest slot that wants that bank is
offered. At most one read per slot group is offered in a cycle, to the group's
oldest slot whose bank offers it, so each answer finds its hit RAM's write
port free two cycles later. A context can take up to four hits a cycle.

The offers are chosen a cycle ahead and held in registers. The bank then sees
a registered request, and only the cell passes through a multiplexer from
``rsp_link``. This keeps the slot arbitration out of the bank's port and
allocator logic. To keep the banks' answers out of the arbitration as well, a
slot that is offered now is taken as accepted. It is offered again only with
a second read left and room for a second hit. If the bank refuses, such a
slot loses a cycle. A new slot makes its first offer in the cycle after its
allocation, and the credit leaves out the hits fetched in the same cycle.

The output stage walks the items in order. An item is a header word or a link
word, with the number of lists that follow it. A fetch stage reads from the
item queue and the hit RAMs and places up to four words a cycle into an
eight-word queue. In one cycle it can take two segments, each an item word or
one RAM row of a list (one or two hits), for example the last row of a list
and the first row of the next, which sits in another slot group. The fetch
issues only when the queue has room for four more words after those in
flight and those the packer takes in that cycle. The packer takes two words a
cycle, or one word when it ends the fragment, and it holds a fragment's last
word until the trigger's read_done has gone. A slot is freed when its last
row has been fetched.

A list lives in one bank, so one hit a cycle is also the most it can get. A
list longer than the 64-hit credit therefore leaves at one word a cycle once
its buffered hits have gone, while the later slots are full and wait. Lists
of up to about 64 hits are read ahead in full and leave at two words a cycle.

A trigger's read_done is raised once the sequencer has handed out the
trigger's last list and no slot of the trigger has a read left or in flight.
This includes a fragment with no lists at all, so the packer never waits for
it on an empty or expired fragment. The trigger unit no longer unpins on
read_done. Its only purpose now is to let the packer send a fragment's last
word, which ensures every read of the window has finished before frag_done
releases the pins.

A hit counts for the fetch from the cycle after its hit RAM write, and the
fetch never reads a row in the cycle one of its hits is written, because the
register file returns undefined data for that row.

The spy scheduler shares the banks between the two contexts. In a cycle where
both contexts have reads ready, spy gets the banks only while it had fewer
than SPY_WEIGHT of the last 15 such cycles. The compare with SPY_WEIGHT is
made a cycle ahead on the count the history will hold, so a write of
SPY_WEIGHT takes effect a cycle later.

Protocol models
---------------

``model/`` holds the Murphi models of the crossing lifecycle and of the
bank's link-RAM pipeline, run by ``make model``. ``model/README.rst`` says
what each covers and leaves out.
