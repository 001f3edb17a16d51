akeley-tm architecture
======================

We keep the hits of every link for the last RING_DEPTH crossings in 16 banks
and read each accepted window out as one fragment. Hits enter on the link
ports, get their full crossing number in the link ingress, are merged into
clusters on the links that ask for it, wait in a queue per link until every
link has reached the same crossing, and cross a banyan to their bank. The
bank of a link turns with the crossing (see Buffer quota in
``doc/interface.rst``), so the N lists of one crossing sit in N different
banks and one crossing can be read in a single pass.

.. code-block:: text

    link ports -> link ingress -> cluster finders -> ingress queues -> network -> banks (x N)
                  extend, lock,   open clusters,     deskew, markers,   omega,     data and link RAMs,
                  mask, police,   drain ring         steering           priority   allocator, quota
                  close   |
                          v taps and masked hits
                  pixel monitors (map, mask table, candidates) <--> registers
                                                                                        |
    command -----> trigger unit --> matcher <-- walk reads -----------------------------+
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
   * - Cluster finders
     - akt_cluster_finders, akt_cluster_finder
     - Held clusters of the open crossing and the records waiting to leave,
       per link
   * - Pixel monitors
     - akt_pixel_monitors, akt_pixel_monitor
     - Mask table and its counts, occupancy map and its valid vector,
       hot-pixel candidates, per link. The mask compare sits in the lane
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
     - akt_trigger_unit, akt_trigger_intake
     - Command stream, two-beat commands, extension, expiry, pins, slots in
       flight, busy
   * - Matcher
     - akt_matcher
     - Directory reads, list walks, physics and spy contexts, spy scheduler
   * - Fragment builder
     - akt_fragment_builder
     - Beat packing and both AXI4-Stream ports
   * - Registers
     - akt_regs, akt_regs_read
     - AXI4-Lite, configuration, status, counters, drain

Units talk through SystemVerilog interfaces with modports (``rtl/if``). The
top level has flat ports. RAMs sit behind ``akt_ram_1rw`` and
``akt_ram_1r1w``, which keep arrays of 4,096 bits or fewer in flops and map
larger ones to the platform's macros.

Resets
------

The block has two synchronous resets. The block reset is ``rst`` itself. The
data path's reset (``datapath_rst``) is a register in ``akt_top`` loaded
with ``rst || !cfg.active``, so it is held while the block is idle and rises
one cycle after ``rst`` or after ``cfg.active`` falls at the end of a disable
drain. The register block also derives an event reset from ``rst`` and its
registered copy, which is high while ``rst`` is high and in the cycle after.

.. list-table::
   :header-rows: 1

   * - Reset
     - Clears
   * - Block reset (``rst``)
     - Register block with its bank error counters, ``ECC_INJECT`` and
       ``ECC_CAPTURE``, pixel monitors, crossing counter, the trigger
       intake's held command word and stall count, the banks' injection
       match and used flag
   * - Event reset (``rst`` or ``rst`` a cycle before)
     - The register block's three event stages: the counters with their
       staged events, the staged bank error outcomes, and the monitor
       counters with their staged steps
   * - Data path reset (``datapath_rst``)
     - The control registers of the lanes, finders, queues, network, banks,
       buffer manager, directory, collector, trigger unit, matcher and
       fragment builder, and the pixel monitors' candidates. Data registers
       that travel beside a valid bit, such as the lane's ``masked_entry``
       and ``tap_data``, have no reset

In the first cycle of ``rst`` and the next, while ``datapath_rst`` takes
effect, the data path still runs from its state before the reset, and the
events it reports then belong before the reset. The event reset covers both
cycles, so no event from before a reset is counted or reaches
``ECC_CAPTURE``, whatever the length of ``rst``. For example, with ``rst``
high in cycle 100 alone, the data path resets at the end of cycle 101, and
the events of cycles 100 and 101 are dropped. The event reset follows
``rst`` alone, so the events of the last cycles of a drain, before
``datapath_rst`` rises after ``cfg.active`` falls, are all counted.

The top ignores the link ports while ``rst`` is high and holds the stream
ports and ``busy`` low on both resets, and the lanes take no word while the
data path is in reset.

The pixel monitors need nothing more, because a lane holds ``masked`` and
``tap_valid`` low while it is in reset. The lane's ``masked_entry`` register
has no reset and can keep its last compare from before the reset while
``masked`` is low, so the monitor's checker tests it only while the data
path is out of reset.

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

No running unit compares a crossing with the enable crossing e, because NOW
runs past e for as long as the block stays enabled, and a modular compare
with e turns over once NOW is 2\ :sup:`31` crossings past it (about 54 s at
a strobe every 10 cycles). The horizon is set to e by the reset and only
moves forward, so the horizon's floor is NOW - LATE_MARGIN alone and the
lock test needs only h, since a lock at or after h is never before e.

Link ingress
------------

A lane per link takes each word through three registered stages. The
sample stage holds the word as it came. The extension stage works out where
a header would lock (see Lock and header extension in the interface
specification). The check stage decides everything else against the
registered horizon h: lock, successor and order, policer, the closes of
every kind, and what leaves on the lane's entry register in the next cycle.

Every test of a word uses NOW as it stood in the cycle the word arrived,
before a strobe of that cycle counts. A link that sends the header of
crossing 32 in the cycle of the strobe that starts 32 thus sees NOW at 31,
and a locked link gets an order error for it, while the same header one
cycle later is in order. The extension stage runs a cycle after the word
arrived, so the crossing counter hands the lanes a copy of NOW, the bcid and
LOADED a cycle late (``word_now``, ``word_bcid``, ``word_loaded``), and the
extension terms with them. The check stage measures its distances from the
same copy, and each lane carries the strobe of the word's own cycle along
with the word to move them. The strobe reaches the block from its port with
30 % of the cycle already spent outside, so the counter keeps NOW + 1 in a
register of its own (``now_up``) and the strobe only selects it into NOW.

The locking extension has one add in its stage, and we get there by
registering everything that does not depend on the header. The crossing
counter registers, from its NOW and bcid of the cycle before, the low 13
bits of NOW less the bcid's low byte and less one page more
(``page_terms``), and the same two values less the span of the orbit's last
page, for a header that steps back into the previous orbit. The ORBIT_LEN
terms (``wrap_terms``) follow a cycle behind ``orbit_last``, which is safe
because ORBIT_LEN only changes while the block is idle. A header's compares with those terms are taken as it
arrives, and only its compare with the bcid's low byte is left for the
extension stage. That compare picks a base, and one 14-bit add of the
header's low byte gives the crossing. Its sign takes the high bits from
NOW or from NOW less one.

For example, with ORBIT_LEN 3000 the orbit's last page holds bcids 2816 to
2999, a span of 184. At bcid 5 a header with low bits 100 steps back into
the previous orbit and locks on bcid 2916, 89 crossings back, and one with
low bits 200 is past the last page's 183 and locks on bcid 2760, 245
crossings back. Both come out of the wrap base for zero and one page.

The alias test needs the crossing that the header's low bits would also
match (256, r or r + 256 crossings further back, with r = ORBIT_LEN mod
256). The extension stage selects that distance and adds it to the steps
back, and the check stage compares the sum with the distance of h and with
LATE_MARGIN.

The check stage holds no 32-bit compare, because its decision drives the
lane entry and the open crossing, and a 32-bit compare in front of it left
no time for the rest. The tests work in two ways.

* A header's crossing lies a known number of steps (below 2^13) back from
  the NOW it was extended against, the NOW of its own cycle. The close horizon registers how far h and
  e lie back from that same NOW, and the lane keeps the distance of its own
  open crossing at full width. Each lock test then compares the steps with
  the low bits of a distance, and the distance's high bits only decide what
  a borrow out of them does. The lane's distance (``open_back``) takes a
  successor's step in the cycle of the header, a sum that lies on the way
  into the register and not on the way to the decision.
  The distance of e is taken from the e of the cycle before, which is safe
  because e only changes while the datapath is in reset.
* Whether the open crossing is behind h is one compare of two registered
  distances back from the same NOW, that of h from the close horizon and
  that of the open crossing (``open_back``). Because a - b equals
  (NOW - b) - (NOW - a) in modular arithmetic, the sign of the difference of
  the distances is exactly the modular order of the two crossings, however
  far NOW has run. The horizon's candidates and selects never reach a lane.
  A close forced by h moves the open crossing to h and loads h's registered
  distance moved by the word's strobe, so no subtract of h from NOW reaches
  the lane either.
  The close horizon registers the distances of its two candidates (the
  lanes' minimum and the floor) in the stage that finds them, so its own
  distance register only selects among registers after its compares. The
  lanes' minimum is one of up to four group minimums, so we subtract each
  group's minimum from NOW beside the compares and let the compares pick
  one of the four distances. Each of these subtracts is summed in two
  16-bit halves, the upper one for either carry, and the halves are kept
  apart in synthesis, which would otherwise share one subtract behind the
  select.

For example, with e = 1000 and NOW = 1040 when a header arrived, the
close horizon holds 40 as the distance of e. A header that locks 30 steps
back (on 1010) is not before e, since 30 is not above 40. If the distance
of the open crossing is 25 (crossing 1015), the same header is refused as
already closed.

The successor of a header is one of three cases: later in the open page of
256 bcids, in the next page, or in the next orbit. Each case's crossing, the
crossing before it and the distance it leaves in ``open_back`` are formed
side by side, and the pick selects finished sums. Counted from the open
crossing, a case's step depends on the open bcid, which would put a subtract
ahead of every 13-bit add. The successor module (``akt_lane_successor``)
counts from the start of the open page and of the open orbit instead. Beside
the open crossing it keeps the crossings at which that page and that orbit
start (``page_xing``, ``orbit_xing``) and their distances back from NOW
(``page_back``, ``orbit_back``). From those starts a case's step depends on
the header alone: the low byte in the open page, a page more in the next
page, and ORBIT_LEN plus the low byte in the next orbit. The extension stage
registers the steps, the steps less one for the crossing before, and the
word's strobe less each step for the distances, so every case sum in the
check stage is one add of two registers. A case is in order when its step
from the start is not above the start's distance back from NOW, which is a
compare of two registers beside the sums.

The distances of the starts are kept in 14 bits. A locked lane's open
crossing is never behind h, and h trails NOW by at most LATE_MARGIN and the
horizon's lag of a few cycles, so the open crossing lies within about 30
crossings of NOW, and its page or orbit start within another 4,095. The lane
checker asserts that a locked lane's distance stays below 4,096.

A header that moves the open crossing moves the starts too: the page start by
a page in the next-page case, and both starts to the next orbit's start in
the next-orbit case. A lock loads them from the locking crossing, its bcid and
its distance. They are read only while the lane is locked, so they have no
reset.

For example, with ORBIT_LEN 3000 a lane open on bcid 2990 at crossing 9000
has its page start at crossing 8826 (bcid 2816) and its orbit start at
crossing 6010. A header with low byte 0 does not fit in the next page,
because bcid 3072 is past the orbit, so it takes the next-orbit case and
moves to crossing 6010 + 3000 + 0 = 9010, bcid 0, where both starts now lie.

A next-orbit step from an open bcid at or above ORBIT_LEN is refused as an
order error. Only an ORBIT_LEN write under a locked lane could leave such a
bcid, and ORBIT_LEN only changes while the block is idle.

A lane counts the hits it drops while unlocked and hands them to a close
(see Closes, late hits and list flags in the interface specification). One
bit a lane, set at its first lock or close after the enable, decides what a
lock that closes no crossing does with them. Before the bit is set the lock
clears them, since they belong to crossings before e. After it, the lock
adds them to the open list, which takes the truncated and error flags but
keeps storing its own hits, so a relock on e before the list of e is closed
carries them as well.

Lane stages
~~~~~~~~~~~

The check stage decides the lock, and its decision drives about eighty
loads of the open crossing's registers. No sum is formed in that cycle on
the way to the decision. Every operand of a lock test is a register, and the
check stage holds the compares, ``lock_ok`` and the selects alone. The
operands that depend on the header (the steps back of the alias and the
distance that a lock loads) are formed in the extension stage and
registered with the word. The distance of the open crossing (``open_back``)
is formed by the check stage of the word ahead, as the next state of the
open crossing. The moves are decoded once into one enable each
(``move_next``, ``move_step``, ``move_lock``, ``move_horizon``, all low for a
hold), and each enable drives the selects of the state registers directly.

The enables' fan-out takes about a quarter of the cycle in the timing report,
so whatever decides them must be short. A sum in the deciding cycle ahead of
the enables (a header's pending step added to the steps back), or a second
copy of the open crossing's distance that adds load to them, makes the stage
miss the clock in the full build. Synthesis also builds a sum whose result net
is kept (``keep``) as a ripple adder, since logic is not merged across it, so
the stage keeps no such net. A change to the lane should keep the enables'
inputs to compares of registers and the successor's order test, and add no
load to the enables beyond the registers in the table below.

Let a word be presented in cycle P. The lane's registers then hold the
following.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Registers
     - Contents
   * - P + 1 (sample and extension)
     - ``sample_valid``, ``sample_header``, ``sample_error``,
       ``sample_data``, ``sample_resync``, ``sample_run``
     - The word as presented, with RESYNC bit and ENABLE of cycle P
   * -
     - ``sample_above_last``, ``sample_below_remainder``
     - The header's low byte compared with the orbit's last low byte and
       with ORBIT_LEN mod 256
   * - P + 2 (check)
     - ``check_valid``, ``check_header``, ``check_error``, ``check_data``,
       ``check_resync``, ``check_run``
     - The sampled word, moved on
   * -
     - ``check_now_step``
     - The strobe of cycle P, which moved NOW after the word was presented
   * -
     - ``check_lock_found``, ``check_lock_bcid``, ``check_lock_xing``,
       ``check_lock_last``
     - The locking crossing of a header, its bcid and the crossing before it
   * -
     - ``check_lock_back``
     - Steps from NOW of cycle P back to the locking crossing
   * -
     - ``check_alias_back``
     - ``check_lock_back`` plus the step back to the alias
   * -
     - ``check_lock_distance``
     - ``check_lock_back`` plus ``check_now_step``, the distance that a lock
       loads
   * -
     - ``check_step``, ``check_span``, ``check_delta`` (successor)
     - Each case's step from its page or orbit start (the header's low byte,
       plus a page, or plus ORBIT_LEN), the step less one, and the strobe of
       cycle P less the step
   * -
     - ``check_orbit_len``, ``check_orbit_delta`` (successor)
     - ORBIT_LEN as the steps were formed, and the strobe less it, for the
       starts' move into the next orbit
   * - P + 3 (lane state)
     - ``locked``, ``late_mode``
     - Lock state after the word, and whether hits are late
   * -
     - ``open_xing``, ``open_bcid``
     - The open crossing and its bcid
   * -
     - ``open_back``
     - Distance of the open crossing back from NOW of the next word's cycle,
       for the lock and horizon tests
   * -
     - ``page_xing``, ``orbit_xing``, ``page_back``, ``orbit_back``
       (successor)
     - Starts of the open crossing's page and orbit, as crossings and as
       distances back from NOW, for the successor cases and the order test
   * -
     - ``list_dropped``, ``list_flags``, ``truncated``,
       ``unlocked_dropped``, ``carry_drops``, ``tokens``
     - The open list's drops and flags, the drops while unlocked, and the
       policer's bucket
   * -
     - ``entry_valid``, ``entry``, ``late_hit``, ``police_drop``,
       ``unlocked_drop``, ``link_fault``
     - The lane entry (a stored hit or a close) and the counter events of
       the word

The other input of the decision is whether the open crossing is before h.
It is the sign of the horizon's registered distance less ``open_back``, a
compare of two registers in the check cycle. The test is not registered a
cycle ahead from the horizon's next candidates, because that would put the
horizon's own 32-bit compares, the selects they drive and a subtract in
series from the lanes' minimum into every lane.

The checker bound to each lane (``akt_link_lane_checker``) checks the
registered operands against the sums they replace on every word, checks in
every cycle that ``open_back`` and the open crossing add up to the NOW that
the stage works against and that the horizon test equals the modular
compare of the open crossing with h, and checks that at most one move
enable is set. At every header that moves the open crossing it checks the
new crossing, the crossing before it and the distance against the open
crossing and its distance moved by the plain step, which the checker works
out from the open bcid. At every header of a locked lane it checks the
order test against the plain step and ``open_back``, and it checks that a
locked lane's distance stays below 4,096.

Mask compare and map tap
~~~~~~~~~~~~~~~~~~~~~~~~

Each lane compares a hit's pixel (bits 31:9) with the 16 entries of its link's
mask table in parallel, in the extension stage. That stage has nothing to do
for a hit, so the compare adds no cycle to the lane. The 16 matches, cleared
when the link's ``mask_on`` is low, are registered with the word
(``check_mask_match``), and the check stage decides with them.

A hit of a link that is locked in the check stage (not aborted by a resync
or a disable in that cycle) and whose match is not zero is masked. The
order is the lock and order checks, then the mask, then the late check and
the policer. A masked hit takes no token, truncates nothing, counts as no
late hit, and is neither stored nor passed on. It sets ``list_masked``, the
open list's masked flag, which the list's close carries as the ``masked``
bit of the close information whatever kind of close it is. In a late close
the hit of the same cycle belongs to the list being closed, so its flag
goes with that close. Every other hit of a locked lane is tapped for the
map, whether it is then stored, policed or late. Headers, error words and
the words of an unlocked or aborted lane are never masked or tapped.

For a word presented in cycle P the lane does the following.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Mask and tap
   * - P + 1
     - The lane reads ``mask_on`` and the entries of its link and compares
       the word's pixel with them
   * - P + 2
     - The check stage decides: masked, tapped or neither
   * - P + 3
     - ``masked`` with the one-hot ``masked_entry``, or ``tap_valid`` with
       ``tap_data`` and ``tap_held``, each for one cycle, together with the
       lane's entry.
       ``now`` holds NOW of cycle P in the same cycle

So a table change that is on the interface from cycle C on applies to every
word presented in cycle C - 1 and later, and to no word before. To meet When a
change applies in the interface specification, the monitors show a change from
cycle B + 1 on, with B the first cycle of the write's BVALID, and not earlier.
For example, with BVALID first high in cycle 100, the entry written is on the
interface in cycle 101, and the word of cycle 99 is compared in cycle 100 with
the table as it was before the write. The same holds for ``mask_on``
(MASK_LINKS) and for HOT_CLEAR.

``now`` is the crossing counter's copy for the lanes (``word_now``), two
cycles later, so a tap and the NOW that the monitor files it under come
together.

Ingress queues
--------------

Each link's queue (see Queue overflow in ``doc/interface.rst``) is a RAM FIFO
whose four oldest entries sit in a head window of flops. A hit entry is one
word, and a close entry is a run that leaves as one marker per crossing.
A queue word holds a hit (the low 16 crossing bits and the data) or a close
(the full crossing after its run and the close information), and is as wide
as the wider of the two. At 32-bit crossings that is the close, 49 bits. A
build with 16-bit crossings (``AKT_XING_W``) has the hit as the wider one,
with one spare bit. The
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

A lane builds its view from registers alone, in a module of its own
(akt_queue_candidates). Whether an entry joins the window in the next cycle
is itself registered a cycle ahead (the view load), from the same terms as
the load. The send of the cycle comes in last there, because a pop only
makes room in a full queue or a full window. For the same
reason the queue keeps its full flag and its pending close write in
registers instead of comparing the occupancy, and each window entry keeps a
flag that its next word is its last, so the send reaches the window select
without decoding a reach. Every slot of the view has its own copy of these
flags, because each flag selects a whole view. The wide write and load data
selects take registered copies of their select signals, which keeps their
fan-out off the decision.

The bank test of a view (whether an older entry still has a word for a
younger entry's bank) is not formed on the view's own slots. A view slot
holds one of nine entries: a present one, a stepped one or the arriving
one. The lane forms the test for every pair of these entries straight from
the window's registers, and each view slot names its entry, so the window
count and the last-word flags only pick among finished tests. A stepped
entry's bank is one up, which the tests fold into their own sums, so each
test is one 4-bit sum and one compare. For example, a present entry at bank
b with reach r holds back an entry of bank c that steps to c + 1 when
c - b (modulo 16) is 15 or less than r.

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

Each bank stores 2048 hits in one 2048x39 SRAM macro, each hit with its seven
check bits, and keeps one linked list per link and crossing. The next-cell
pointers live in a link RAM of four 128x64 register files, four 16-bit
pointer words to a row (an 11-bit pointer and five check bits), written
through the bit mask. Error correction on the banks describes the codes.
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
it is accepted, both corrected and with their error status. The link RAM's
read data also goes to the matcher one cycle after (``rsp_link``), raw and
before its check, so the matcher can chase a list at one read a cycle. A read
made from a raw pointer that then fails its check is void (see The replay).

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
the window fits in the ring ahead of g. The expiry test at the accept's
transfer and the hold on the collector until the window is pinned (see
Commands in ``doc/interface.rst``) make sure that a trigger never pins a
crossing that is being freed. The matcher reads the window's directory
entries, then walks the lists in fragment order, and the builder packs the
words into beats for each port.

The collector never subtracts g from NOW. It keeps the lag of g behind NOW in
a register one bit wider than a crossing, which goes up on a strobe and down
on a commit and stops at 2\ :sup:`32` - 1. Beside it sit the lag plus one and
the lag less one, so that the commit only picks among registers and never
feeds a carry chain. The age test compares the lag with R, which is summed
from the configuration into a register. A port stalled past 2\ :sup:`31`
crossings thus cannot wrap the age test.

The trigger unit's own distances are signed 32-bit differences, and we keep
them below 2\ :sup:`31` instead. Stage 1 of the intake reads the lag, which
at that point is NOW at the transfer less g right after it. That gives the
distance from g to the window's first crossing with one subtraction of
OFFSET, and an accept at a lag of 2\ :sup:`31` - 16 or more is expired there.
Every live window then starts less than 2\ :sup:`31` - 16 crossings ahead
of g and ends at most 14 further on, and g only moves towards it, so the ring
test, the admission and the hand-off compare without wrap. The formal pins
proof holds for any lag.

g reaches most of the block, so the trigger unit takes it from local copies a
cycle old, and a copy of g + 1 beside them. A commit is never followed by
another in the next cycle, so g moves at most one crossing in any two
cycles. The test for room registers the distance from the copy to the
window's last crossing, which is that of g two cycles back, and corrects it
by the one step g may have made since. The guard compares each waiting first
crossing with the copies of g and g + 1, which still covers g in the cycle
that the registered match is used.

The trigger unit has an intake (akt_trigger_intake), which decodes the
command stream, keeps the word of a region-of-interest accept and runs the
three stages that extend an accept to its window. The stage-3 record goes to
the rest of the unit, which makes the expiry test and holds the slots, the
pins and the hand-off to the matcher.

The intake's stall count takes each strobe with ``cmd_tready`` of the
strobe's own cycle. It sees the strobe a cycle late, from the crossing
counter's register, so it registers beside it whether ``cmd_tready`` was low
out of the block reset. The count register then holds the run up to the
cycle before last, and a transfer adds the strobe shown in its own cycle.
To keep an adder off that path, the stall test compares the register with
ORBIT_LEN - LATENCY and with one less, both kept in registers, and the strobe
picks between the two results.

A trigger is in flight until the builder's frag_done, which is registered
and comes in the cycle after the fragment's last beat. frag_done frees the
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
truncation rule per link as the answers come in. Each bank's entry is
checked against the crossing's tag before the rotation to links, and the
matcher registers the rotated entries once for both contexts, so that the
compare and the rotation do not share a cycle with the front ends' sums.
That register adds a cycle to every directory pass, which is hidden behind
the sequencing of the trigger before unless the context was idle. A part
that overflows holds 4095 hits, so the new count is either the sum or all
ones, and the flags and list mask are taken from the sum's carry. The
dropped count is summed and saturated for its three cases (part ended,
list cut, list taken whole) side by side, and the carry chooses one. Each
answer is written whole into the context's entry table, one row a
crossing, and after the last answer the 16 link words go into one more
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
``doc/interface.rst``), with 12 bits for the stored count, 11 for the dropped
count and five flags, so 28 bits hold everything but the link number. The
data-error flag is always 0 in the table and is set only when the output
stage patches the word. The list masks (one bit per link and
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

A link word leaves only once the cells of the first 48 words of its part
(all of them, when the part is shorter) have been answered, or the part has
stopped at a pointer error. Errors found by then change the link word,
and later ones go to the fragment's error trailer (see Bank errors in
``doc/interface.rst``). The hold needs no storage beyond a slot's 64-hit
credit, so it cannot deadlock. It ends 16 hits short of the credit, so that
a long list alone in its bank is still read while its link word and first
rows go out, and never waits for its own link word, and since slots are taken in fragment order it costs time
only where the output reaches a link before its lists have been read, which
is at the first link of a fragment after an idle matcher and at lists longer
than the credit.

A trigger's read_done is raised once the sequencer has handed out the
trigger's last list and no slot of the trigger has a read left or in flight.
This includes a fragment with no lists at all, so the packer never waits for
it on an empty or expired fragment. The trigger unit does not unpin on
read_done, which only lets the packer send a fragment's last word. This
ensures that every read of the window has finished before frag_done
releases the pins.

A hit counts for the fetch from the cycle after its hit RAM write, and the
fetch never reads a row in the cycle one of its hits is written, because the
register file returns undefined data for that row.

The spy scheduler shares the banks between the two contexts. In a cycle where
both contexts have reads ready, spy gets the banks only while it had fewer
than SPY_WEIGHT of the last 15 such cycles. The compare with SPY_WEIGHT is
made a cycle ahead on the count the history will hold, which keeps it out of
the walk offers. Each grant therefore uses the weight that the register held
in the cycle before, which gives a write of SPY_WEIGHT the timing that
Registers in ``doc/interface.rst`` states. For example, with SPY_WEIGHT 8
and spy at 7 of the last 15 such cycles, spy can still take the banks in the
first cycle in which the register holds a new weight of 4. The matcher's
checker holds each cycle to the weight in force in that cycle in the same way.

Region-of-interest accepts
--------------------------

A region-of-interest accept names the links to read in a mask beat that
follows its command word. We make it an ordinary trigger with a mask as early
as we can, so that the pins, expiry, slots and hand-off see one kind of
trigger, and apply the mask only where the matcher chooses the lists to walk.

The trigger unit keeps the command word of a region-of-interest accept in a
holding register (class, bcid and trigger id) with a pending flag, which only
the block reset clears, so the word survives a drain. While the flag is set,
the next beat taken is the mask beat. It completes the command, and the
first stage of the extension takes its fields from the holding register
instead of the stream. The mask check is an OR over bits 63 to NUM_LINKS of
the mask beat and a zero test of the rest, made at the transfer and
registered with the first stage. It joins the bcid check at the second stage
as the command error, which makes the trigger expired.

The held word has a strobe count of its own. It is loaded with the count
that the word's transfer takes and counts every strobe from that cycle to
the cycle before the mask beat's, the last of them added at the mask beat's
test as for the stall count, and a held word also gets a stale bit in any
cycle in which the block is not running. At the mask beat the stall test uses the held count instead of the
stall count, and a stale word makes the trigger expired. Without the held
count, a word held back by full slots would clear the stall count at its
own transfer and its mask beat would pass the test, so the extension could
pick a crossing of the next orbit. The pending flag is also
``STATUS.CMD_HELD``. An accept enters the
same pipeline with a mask of every link and the region-of-interest flag
clear. The trigger record carries the flag and a 16-bit mask, 17 bits more
per slot. Triggers only enter at a command's last beat, so the in-flight
count cannot rise between the two beats and a mask beat never meets a full
set of slots that its command word did not.

The matcher's front end reads the window from the directory as for any
trigger, one crossing a cycle with every link side by side, and builds the
entry table and link words for every link. The mask is applied where the list
masks and the hit total are made: a link outside the mask takes no list, so
none of its lists is handed to a slot and its banks see no reads, and its
stored count is left out of header word 3. The sequencer adds a header step
for the mask word after header word 3. Instead of stepping through every link
it keeps the masked links not yet sequenced in a register and goes to the
lowest of them, so the last link of the fragment is the one that empties the
register. For an expired trigger the register starts empty and the fragment
ends at its last header item. An accept's register starts with every link, so
its fragment holds every link, lowest first. The output stage and the builder
need nothing for the mask, because they handle items and words, and the mask
word is a header item with no lists.

A fragment of m links and L lists takes 3 + m + L - (links with lists)
sequencer steps, against 2 + NUM_LINKS + L - (links with lists) for an accept,
and the output sends m link words. The directory pass costs the same for
both, WINDOW + 1 cycles, and overlaps the sequencing of the trigger before.
A context's time per trigger is therefore the largest of the directory pass,
the sequencer steps, and half the fragment's words. For one-link masks with a
list in each of three crossings that is six cycles, set by the sequencer and
the output, against about 60 for a full fragment at the first target's load.

Error correction on the banks
-----------------------------

Every word a bank keeps in RAM carries a single-error-correcting,
double-error-detecting Hsiao code: the hits in the data RAM and every pointer
in the link RAM, which holds both the list links and the free list. We encode
where the bank writes and check where it reads, correct a single flipped bit
and report anything worse. Nothing is scrubbed or written back, so a corrected
error is found again at every read of that cell until the cell is written
anew. The other RAMs of the block (ingress queues, crossing directory, the
matcher's entry tables and hit RAMs) are not protected.

Codes and packing
~~~~~~~~~~~~~~~~~

Both codes are systematic Hsiao codes. The data bits keep their places and
the check bits sit above them, so a raw read already holds the hit or the
pointer. Their columns, packing and decoding are given in Bank errors in
``doc/interface.rst``, because the capture register shows the syndrome. One
encoder (akt_secded_encode) and one decoder (akt_secded_decode) serve both
codes, with the data width, the check width and the column table as
parameters.

The check bits fit the RAMs' own widths. The data macro is 39 bits wide and
holds a 32-bit hit with its seven check bits in bits 38:32, and each 16-bit
lane of a link-RAM row holds an 11-bit pointer with its five check bits in
bits 15:11. So the codes need no macro of their own: per bank one 2048x39
SRAM and four 128x64 register files, 80 macros over the 16 banks. The lane
write mask is 16 bits wide.

Where the code sits
~~~~~~~~~~~~~~~~~~~

The encoders sit in the RAM wrappers' write path inside the bank, after the
write-stage registers. The data encoder takes ``data_hit_q``. The pointer
encoder is in ``akt_link_ram`` and takes the one write of the cycle, whether
an append, a marker's tail or a splice. The injection mask (below) is XORed
in behind the encoder. The link RAM's same-cell bypass holds the stored
16-bit word, injected bits included, so a bypassed read sees exactly what the
RAM holds.

The decoders sit in the stage after the read, in the cycle the RAM's data
appears:

* The data decoder corrects the macro's read data on its way into
  ``walk_hit_q``, so ``rsp_hit`` keeps its two-cycle latency and carries the
  corrected hit, with ``rsp_hit_error`` set when the hit is uncorrectable and
  delivered as read.
* The pointer decoder works on the lane that ``akt_link_ram`` returns. The
  raw 11 bits still go straight out as ``rsp_link`` and as the allocator's
  ``link_rdata``, and the syndrome, the corrected pointer and the outcome are
  registered beside them. ``rsp_next`` and the allocator's ``link_fixed``
  are the corrected pointer, a cycle later, with their status.

Neither chase (the walker's from ``rsp_link`` and the allocator's pop chase
from ``link_rdata``) gets any deeper, because the check runs beside them and
is used only from a register, in the cycle after.

The replay
~~~~~~~~~~

A pointer that was chased raw and then shows a non-zero syndrome makes the
read chased from it void. The bank decides this itself, so no wrong cell is
ever taken as part of a list or of the free list.

Each walk request says where its cell came from (``req_source``): the slot's
own register, ``rsp_link`` of the read the bank accepted in the cycle before,
or ``rsp_next`` of the answer in this cycle. The bank marks the new read void
when its source is ``rsp_link`` and that earlier read was void or its pointer
was not clean, or when its source is ``rsp_next`` and that answer was void or
uncorrectable. A request whose source is ``rsp_link`` is also void when the
bank accepted no walk read of the same context and slot in the cycle before,
because ``rsp_link`` then carries the link of another read (a pop, or the
other context's walk). This is the case of an offer the bank refused, which
costs the slot a cycle (see Matcher), and the rule makes the bank itself
enforce it. A corrected ``rsp_next`` is a good pointer. A void read is
answered with ``rsp_void`` at the usual time, its hit and next cell are
meaningless, and it counts no error.

The walker drops a void answer and gives its read back to the slot's reads
left. A void answer never updates the slot's cell register, and only a
non-void answer can start what follows. When an answer that is not void
carries a corrected pointer, the slot takes the corrected pointer from
``rsp_next`` into its cell register and makes no offer in the second and
third cycles after that answer. Its offer in the first cycle was chosen
before the answer came, so it goes out and comes back void. The pause ends
the chain of void reads, and the next offer reads from the cell register,
because no read of the slot was accepted in the two cycles before it. For a
slot that reads cells c0 and c1 and finds a single error in the link of c0:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Bank
     - Walker
   * - T
     - accepts c0 (source slot)
     -
   * - T+1
     - raw link of c0 (a wrong cell c1') on ``rsp_link``, syndrome non-zero;
       accepts c1' (source ``rsp_link``), marked void
     -
   * - T+2
     - answers c0 with ``rsp_next`` = c1, corrected; accepts the read chased
       from c1', void
     - writes the hit of c0, takes c1 into the cell register
   * - T+3
     - answers c1', void; accepts the offer chosen in T+2, void
     - drops the answer
   * - T+4, T+5
     - answers the two other void reads
     - makes no offer, drops the answers
   * - T+6
     - accepts c1 (source slot)
     -

With no error nothing changes: the slot chases from ``rsp_link`` every cycle
and a list alone in a bank reads one hit a cycle. A corrected pointer costs
the slot five cycles when the bank takes every read.

An uncorrectable pointer stops the list. The hit of that cell is kept, its
link is never followed, the slot reads no more, and the reads still in flight
come back void. The slot retires only when none is left in flight. A pointer
error on the last cell the walk takes from a list changes nothing, because
that link is not followed.

The allocator's pop chase works the same way. A pop of head h reads
``link[h]`` and, in the next cycle, takes the raw pointer h' as the new head
and can pop it at once. h' goes into the prefetch queue unconfirmed, and an
append takes only confirmed cells (``free_valid`` counts confirmed ones,
and ``free_pending`` includes an unconfirmed one, so a hit waits for it
rather than being dropped).
A popped cell is confirmed only when both reads behind it are known: the
read that named it (``link`` of the cell popped before) must be clean, and
the read of its own link, made by its own pop, clean or corrected. A cell
popped without a read needs only the first. So a stuck double error in one
cell's link retires that cell once, rather than the whole free list at every
turn of the list. With pops in back-to-back cycles at most two entries, the
newest, are unconfirmed, which the four-entry prefetch queue covers. Each
entry carries its own confirmed flag, and ``free_valid`` is the flag of the
oldest entry.
When the registered status of the read of ``link[h]`` arrives:

* clean: h' is confirmed.
* corrected: h is confirmed, h' is taken out of the prefetch queue and given
  back to the free count, the corrected pointer becomes the free head, no pop
  is made in that cycle, and the read chased from h' is void. A splice waits
  out that cycle, so that it cannot take the list for empty while h' is
  being given back.
* uncorrectable: h' is taken out likewise, and h itself and every cell
  chained in the free list in that cycle are retired. The count retired is
  the chained free count of that cycle after h' has been given back, and it
  includes every splice written up to the cycle before. Never-used cells
  are not chained and are not retired, and a splice in that same cycle
  starts the new free list. The free list is then
  empty, and a pending or later splice starts a new one.

A splice only writes
``link[free tail]`` and never reads a pointer, so a bad link inside a spliced
list (or its tail's own link, which the next splice overwrites) is found by
the pop that reaches it. The last free cell is still popped without a read.

A pop chased from a wrong raw pointer can read another cell of a row that
is being written, which the row rules above otherwise exclude. Its data is
undefined and is discarded with the void read, so the checker's same-row
assertion must allow a read that is void. A void read can also read a word that was
never written, which is X in simulation. Its data and check status are
gated by the void flag before they reach any register, counter or the
matcher.

In the matcher
~~~~~~~~~~~~~~

The walker works out the place of each list's first word in its link's
part from the counts of the lists before it, which the sequencer hands over
in fragment order with a flag on a link's first list. Each slot keeps, from
its answers, whether it has an early uncorrectable hit, where its walk was
cut early, and whether the cells of its held words (those below place 48)
have all answered. A void answer gives its read back, a corrected pointer
pauses the slot as described in The replay, and an uncorrectable pointer
stops its reads. A slot that cuts its list in a cycle also drops the offer
it was given for the next cycle, because that offer can come from the
slot's own register and would read a cell past the cut for real.

After an early cut the slot's count shrinks to the hits it has. After a
late cut the slot writes filler words into its own hit RAM rows for the
rest of its count, in cycles where no answer of its slot group takes the
write port, so the output stage reads them like hits.

The output stage holds a link word until its lists have answered for their
held words or stopped. The patch is worked out in akt_match_patch in two
registered stages, first the item's slots rotated to list order and then a
scan up to the first list that reaches place 48 or cuts early, with the
patched count, dropped count and flags. It is worked out for the head item
and for the item behind it, so that a link word whose lists are read is
ready as soon as it becomes the head. The head item's first slot is kept
in a register, which steps past a link item's lists when the item is taken,
rather than added up from the oldest slot and the lists left in front of
every rotation. That register and the item queue's read pointer drive every
rotation, so they reach the rest of the stage late, behind long buffer
trees. The patch compares its item with the head of the next cycle instead,
once for each count of items the fetch can take (none, one or two), and the
fetch's count picks one of the three results into a match register. The
head item's link flag and its lists are registered in the same way, with
the items written in that cycle, so the fetch decision and the first slot of
the item behind the head (the head's first slot plus its lists) start from
registers and not from the item queue's read multiplexer. The lists after an early cut are walked as usual,
and the output stage fetches their rows and drops them, which frees their
slots in order. The stage adds each early cut's left-out hits to the
fragment's pad count and sets a link's trailer bit as each of its lists
with an acting error ends. After the fragment's last list it waits a cycle
for the pad count to settle, then sends the filler words and the trailer
instead of marking the last word. The packer still holds that last word
until read_done. The rules are in Bank errors in ``doc/interface.rst``.

Retired cells
~~~~~~~~~~~~~

A retired cell is one the bank can no longer reach without following an
untrusted pointer. It is never handed out again until the data path resets,
which makes every cell never-used again: at the end of a drain, and at reset.
The allocator keeps a 12-bit count of retired cells per bank, and the cell
invariant of the allocator's checker becomes free + held + in flight
(prefetch, confirmed or not, and the pending splice) + retired = 2048.

Retiring is coarse. Since the free list is one chain, an uncorrectable link in
it retires every free cell behind it, including cells spliced in later, which
can be most of a bank. The bank then stores hits only in cells that the
collector returns afterwards. A hit that finds no free cell at all is dropped
as a quota drop, so the bank never waits on a cell that will not come, and the
links are never stalled.

Injection
~~~~~~~~~

``ECC_INJECT`` (see Registers in ``doc/interface.rst``) holds one pending
injection: a bank, a RAM and one or two bit positions, turned into a 39-bit
XOR mask. The register block keeps it, because the banks are in reset while
the block is idle, and drives it to the banks as a level. Each bank registers
its match once and injects the first write of the chosen RAM that its write
port makes while the match is registered and its own used flag is clear.
It then sets the flag and returns a one-cycle ``inject_used``, and the
register block clears the pending bit. The used flag stays set until the
register block's pending bit has dropped, so one arm injects one write. The
pending bit must therefore be low for at least one cycle between two arms
of the same bank, which the front end checker asserts
(``a_inject_pending_drops``). The used flag and ``inject_used`` are
reset by the block reset only, not by the data path's reset at the end of a
drain, so a write injected in the last cycle before that reset is still
reported and the arm is not used twice.

Events, counters and capture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bank reports, per cycle, at most one data outcome (its one walk read) and
one pointer outcome (its one link-RAM read), each with the cell read and the
syndrome, on ``akt_ecc_if``. Void walk reads and the void pop read report
nothing. The register block stages them like the other events, counts them in
four 32-bit saturating counters per bank, and loads the capture register from
the staged events when it is empty, taking the lowest bank and, within a
bank, the data RAM first.

Cost
~~~~

Estimated before synthesis: per bank the data encoder and decoder are about
330 XOR2 equivalents plus 39 syndrome compares, the pointer code about 120,
and the injection, void and status stages some 20 flops. The register block
adds 64 counters of 32 bits (about 2,000 flops with their incrementers) and
the capture and injection registers, and the matcher a few flops per slot for
the stop, the void drops and the hold. Together this is about 15,000 to 20,000
cells, with no macro of its own.

In the full build (``make synth``) the 16 front ends come to 44,368 cells
with the banks' 80 macros, and the 16 allocators to 62,938 cells. The front
ends hold the codes and the void and status stages, and the allocators the
replay, the confirmation and the retired count.

Without errors the codes add no cycle, except the link word's hold, which
delays the first link of a fragment after an idle matcher by the time its
lists take to be read (a few cycles at the lossless load) and a long list's
link word until its first 48 hits have been read. The walk rates are those
given in Matcher. The codes lengthen two timing paths, the data decode
behind the 2048x39 macro's read data, and the void decision, which puts the
syndrome's non-zero test of the link RAM's read data in front of the bank's
void register.

Interfaces
~~~~~~~~~~

The bank, the matcher and the register block share these names for the
codes. Widths are from ``akt_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 18 30 18 34

   * - Where
     - Name
     - Width or type
     - Meaning
   * - akt_pkg
     - ``DataCheckW``, ``DataCodeW``
     - 7, 39
     - Data code
   * - akt_pkg
     - ``LinkCheckW``, ``LinkCodeW``
     - 5, 16
     - Pointer code (``akt_link_ram`` lane width)
   * - akt_pkg
     - ``data_code_t``, ``link_code_t``
     - logic [38:0], logic [15:0]
     - Stored words
   * - akt_pkg
     - ``ecc_status_e``
     - enum logic [1:0]
     - ``ECC_CLEAN``, ``ECC_CORRECTED``, ``ECC_UNCORRECTABLE``
   * - akt_pkg
     - ``ecc_ram_e``
     - enum logic
     - ``ECC_RAM_DATA`` = 0, ``ECC_RAM_POINTER`` = 1
   * - akt_pkg
     - ``walk_source_e``
     - enum logic [1:0]
     - ``WALK_FROM_SLOT``, ``WALK_FROM_LINK``, ``WALK_FROM_NEXT``
   * - akt_pkg
     - ``DataColumns``, ``LinkColumns``
     - 32 x 7 bits, 11 x 5 bits
     - Column tables of the two codes
   * - akt_secded_encode, akt_secded_decode
     - ``DATA_W``, ``CHECK_W``, ``COLUMNS`` (parameters)
     - int, int, column table
     - One encoder and one decoder for both codes. The decoder gives the
       corrected word with its check bits, the syndrome and the outcome
   * - akt_pkg
     - ``RetiredW``, ``EccBitW``, ``EarlyHits``
     - 12, 6, 64
     - Retired count (0 to 2048), injection bit index, link-word hold
   * - akt_pkg
     - ``link_word_t``
     - 32 bits
     - ``link``, ``data_error``, ``flags``, ``dropped`` (``LinkDropW`` = 11),
       ``count``
   * - akt_pkg
     - ``frag_trailer_t``, ``FragTrailerMagic``, ``FragFiller``
     - 32 bits, 4'hE, 32'hFFFF_FFFF
     - Error trailer (magic, 12 zero bits, link mask) and filler word
   * - akt_pkg
     - ``RegEccInject``, ``RegEccCapture``, ``RegBankCounterBase``,
       ``BankCounterStride``, ``bank_counter_e``, ``NumBankCounters``
     - 0x064, 0x068, 0x400, 32, 3 bits, 4
     - Register map
   * - akt_walk_if
     - ``req_source`` (matcher out)
     - walk_source_e per bank
     - Where the request's cell came from, registered with the offer
   * - akt_walk_if
     - ``rsp_void``, ``rsp_hit_error`` (bank out)
     - 1 per bank
     - With ``rsp_valid``: void read, hit uncorrectable
   * - akt_walk_if
     - ``rsp_next_status`` (bank out)
     - ecc_status_e per bank
     - Status of ``rsp_next``, which carries the corrected pointer
   * - akt_alloc_if
     - ``link_fixed``, ``link_status`` (frontend out)
     - cell_t, ecc_status_e
     - Corrected pointer and status of the read whose raw data was on
       ``link_rdata`` in the cycle before
   * - akt_alloc_if
     - ``link_read_void`` (allocator out)
     - 1
     - The pop read whose data is on ``link_rdata`` now was chased from a bad
       pointer
   * - akt_alloc_if
     - ``retired`` (allocator out)
     - logic [RetiredW-1:0]
     - Retired cells of the bank
   * - akt_ecc_if (modports ``regs`` and ``banks``)
     - ``inject_valid``, ``inject_bank``, ``inject_ram``, ``inject_mask``
       (regs out)
     - 1, link_idx_t, ecc_ram_e, data_code_t
     - Pending injection, a level. The pointer RAM uses mask bits 15:0
   * - akt_ecc_if
     - ``inject_used`` (banks out)
     - NUM_BANKS
     - One cycle, registered, after the injected write
   * - akt_ecc_if
     - ``data_status``, ``data_cell``, ``data_syndrome`` (banks out)
     - ecc_status_e, cell_t, logic [6:0] per bank
     - Outcome of the bank's walk read, registered
   * - akt_ecc_if
     - ``pointer_status``, ``pointer_cell``, ``pointer_syndrome`` (banks
       out)
     - ecc_status_e, cell_t, logic [4:0] per bank
     - Outcome of the bank's link-RAM read (walk or pop), registered
   * - akt_ecc_if
     - ``retired`` (banks out)
     - logic [RetiredW-1:0] per bank
     - For ``RETIRED_CELLS``
   * - akt_banks, akt_bank_frontend
     - ``block_rst`` (in)
     - 1
     - Block reset, for the injection match, used flag and ``inject_used``,
       which the data path's reset must not clear
   * - akt_link_ram
     - ``rdata`` (out), ``winject`` (in)
     - link_code_t
     - The stored 16-bit word of the cell read, raw, and the injection mask
       of the cycle's write
   * - akt_match_walker to akt_match_output and akt_match_patch
     - per slot: ``slot_settled``, ``slot_covers``, ``slot_early_cut``,
       ``slot_cut_place``, ``slot_early_hit``, ``slot_error``
     - 1, 1, 1, ListCountW, 1, 1
     - Hold, link-word patch, pad count and trailer mask (internal to the
       matcher)

The codes add nothing to ``list_flags_t``, the directory entry or the
marker. The bank top ``akt_banks`` and ``akt_top`` carry the ``akt_ecc_if``
connection to ``akt_regs``.

Clustering
----------

A clustered link sends clusters of touching pixels instead of single hits
(see Clustering in ``doc/interface.rst`` for the rule and the words). We put
one cluster finder per link (``akt_cluster_finder``, under
``akt_cluster_finders`` in ``rtl/cluster``) on the lane stream between the
link ingress and the ingress queues. It takes the lane's entries, which the
lane has already decided, and passes on entries of the same two kinds on a
second ``akt_lane_if``. A close is the lane's close entry, unchanged. A
cluster word is a ``LANE_HIT`` entry whose crossing field holds the low 16
bits of its list's crossing, with the upper bits zero, because the queue
keeps only those 16 bits of a hit's crossing. The lock, the order check, the
policer and the late check therefore act on hits, and the queues, markers,
directory and collector see the same kinds of entry, in the same crossing
order, as from a link that is not clustered.

The finders sit in ``akt_top`` between the link ingress and the ingress
queues, on two ``akt_lane_if`` instances (``ingress_lanes`` and
``queue_lanes``). The register block has ``CLUSTER_ENABLE`` and the cluster
counters, and the ingress queue keeps a cluster's two words together. The
banks, the buffer manager and the matcher keep them together further on (see
Downstream units).

A link that is not clustered bypasses its finder through a multiplexer with no
register. The entry comes from the lane's entry register and goes into the
queue's input register, so the bypass adds a select to that path and the link
keeps its timing. ``CLUSTER_ENABLE`` reaches the finders and queues as the
level ``cluster_enable`` on ``akt_cfg_if``, and the banks and matcher take it
from there too. It changes only while the block is idle, when the data path is
held in reset, so no unit has to handle a change in mid-stream. The finders'
checker asserts that the level is stable while the data path is out of reset.

Ports
~~~~~

.. list-table:: akt_cluster_finder (one link)
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port or parameter
     - Dir
     - Type
     - Meaning
   * - OPEN_CLUSTERS
     - param
     - int, default ``OpenClusters`` (4)
     - Held clusters. The ring has 2 x OPEN_CLUSTERS + 2 slots
   * - PIXELS_MAX
     - param
     - int, 2 to 63, default ``ClusterPixelsMax`` (63)
     - Size limit. A cluster with this many pixels is full
   * - clk, rst
     - in
     - 1, 1
     - Clock and the data path's synchronous reset
   * - in_valid, in_entry
     - in
     - 1, ``lane_entry_t``
     - Lane entry from the link ingress, at most one a cycle, taken into
       the finder's entry register
   * - out_valid, out_entry
     - out
     - 1, ``lane_entry_t``
     - Entry to the queue, registered, at most one a cycle
   * - cluster_sent
     - out
     - 1
     - Registered pulse with the first word of every cluster on ``out_*``
   * - split_full
     - out
     - 1
     - Registered pulse in the cycle after a hit whose open pushes out an
       open cluster
   * - split_size
     - out
     - 1
     - Registered pulse in the cycle after a hit that makes its cluster full

.. list-table:: akt_cluster_finders (every link)
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port or parameter
     - Dir
     - Type
     - Meaning
   * - NUM_LINKS, OPEN_CLUSTERS, PIXELS_MAX
     - param
     - int
     - Links, and the finders' parameters
   * - clk, rst
     - in
     - 1, 1
     - Clock and the data path's reset
   * - cfg
     - 
     - ``akt_cfg_if.unit``
     - ``cluster_enable`` alone is read, a level
   * - lane_in
     - 
     - ``akt_lane_if.sink``
     - Lanes from the link ingress
   * - lane_out
     - 
     - ``akt_lane_if.source``
     - Lanes to the ingress queues. A link whose enable bit is clear gets
       ``lane_in`` in the same cycle
   * - stat
     - 
     - ``akt_stat_if.clusters``
     - ``cluster_sent``, ``split_full`` and ``split_size``, the finders'
       events, zero for a link whose enable bit is clear

The finder relies on the lane's order. Every hit between two closes has the
same crossing, a close's last crossing is not before the crossing of the
hits ahead of it, and the hits after a close have a later crossing than its
last. The finder never compares crossings itself, but its checker asserts
all three, so that it can tell the runs of hits apart.

The ring
~~~~~~~~

Each finder keeps its clusters in a ring of ten slots (``ClusterSlots``,
twice ``OpenClusters`` plus two). A slot holds a cluster record or a close
record, and in ring order the slots are:

* records waiting to be sent, from the head: clusters of closed crossings,
  clusters that left early, and closes
* the held clusters of the open crossing, at most four, oldest first
* free slots, up to the tail

The held part is the open table and the part in front of it is the drain
table. Because both live in one ring, a close only moves the boundary between
them past its own record at the tail, and the next crossing's first hit, a
cycle later, opens its cluster in a free slot. Nothing is copied. A cluster
that leaves early is always the oldest held one, which sits right at the
boundary, so it also leaves by a move of the boundary. This is why the rule
keeps a full cluster among the held ones until it is the oldest: clusters
then leave in ring order.

.. list-table::
   :header-rows: 1

   * - Record
     - Fields
     - Bits
   * - Cluster
     - chip, lowest and highest column, lowest and highest row, pixel count,
       ToT sum, flags, split, full, low 16 bits of the crossing
     - 4 + 18 + 20 + 6 + 8 + 5 + 1 + 1 + 16 = 79
   * - Close
     - the close entry, its last crossing and its whole data word
     - 32 + 32 = 64

A slot is 80 bits with its kind, so the ring is 800 flops a link. A one-pixel
cluster's hit word is rebuilt from its record (lowest column and row, ToT sum
and flags), so the record does not keep the hit.

Matching a hit
~~~~~~~~~~~~~~

Each hit is compared with every slot at once. A slot matches when it is held,
open and of the hit's chip, and its grown box contains the hit. We form
column + 1 and row + 1 once per hit, and highest column + 1 and highest
row + 1 in each slot, one bit wider than the fields. The four compares are
then lowest column <= column + 1, highest column + 1 >= column, and the same
for rows, and none of them needs a signed value. For example, a cluster
holding (0, 5) takes a hit at (0, 6), because its columns pass 0 <= 0 + 1
and 0 + 1 >= 0, where a compare of highest column >= column - 1 would have
to form 0 - 1. A cluster holding (511, 1023) takes a hit at (510, 1022) in
the same way, with 511 + 1 and 1023 + 1 in the wider values. A hit inside the grown box moves each edge of the box by one
pixel at most. The oldest match is the first matching slot from the
boundary, a ten-bit rotating priority pick. Each slot works out its own
updated record from the hit beside the compares, and the pick only enables
the write.

The compare, the pick and the update of the chosen slot form a one-cycle
loop, because the next hit, a cycle later, can join the cluster this one has
just changed. The loop is a 10-bit compare, an AND of the slot's terms, the
pick and the select into the slot's register. We expect it to fit in the
2,500 ps cycle with room, since a 32-bit add takes about 1,100 ps. The full
flags are registered, so the run of full clusters at the boundary is known
before the hit arrives, and a boundary move needs no search in the loop.

Whether a hit opens a cluster is known only at the end of the compares, so
we keep it to the last gates. The new boundary, held count and held slots
are worked out from registers for each outcome of the entry (no open, an
open, an open that pushes out the oldest, a close). The held slots are
formed with gates and no adds. Each slot finds from the held flags whether
it lies in the run of full clusters at the boundary, or in the run right
behind the oldest held cluster. The slots of the first run come off the held
part when no push happens, and the oldest cluster with the second run when
one does, and an open adds the tail slot. A select between two held masks
would let synthesis turn them into one mask compare behind the select.
Every hit also writes its new cluster into the tail slot, which is free and
joins the ring only when the tail moves, so the tail's write does not wait
for the compares either.

A close writes its record at the tail and moves the boundary behind it. A hit
that opens a cluster while four are held moves the boundary past the oldest
held cluster, and past the run of full clusters directly behind it, in the
same cycle that writes the new cluster at the tail. A hit that joins the
oldest held cluster and makes it full moves the boundary in the next cycle,
once the cluster's full flag is registered, past that cluster and the run of
full clusters behind it. The next hit still sees the held clusters that the
rule gives, because a full cluster never matches, and pushing out a full
cluster has the same effect as its having left a cycle earlier.

Order and rate
~~~~~~~~~~~~~~

The head slot is sent one word a cycle into the finder's output register. A
close or a one-pixel cluster takes one cycle. A larger cluster's origin word
goes in one cycle and its size word in the next, so the two are always
adjacent. The split counts are made at the split and ``CLUSTERS_SENT`` at the
cluster's first word.

The finder takes at most one entry a cycle and sends at most one word a
cycle, and we can charge every word it sends to a different entry it took: a
close to its close entry, a one-pixel cluster to its hit, and a larger
cluster's two words to its first two hits. Let P be the words waiting in the
ring to be sent and D the words the held clusters will send (one for a
one-pixel cluster, two for a larger one), and let F = P + D. An entry raises F
by one at most (a close, a hit that opens a cluster, or a hit that brings a
cluster to two pixels), a cycle that starts with P > 0 sends a word and
lowers F by one, and a cluster that moves from held to waiting changes
neither. So F can only grow in a cycle that starts with P = 0, where
F = D <= 2 x 4 = 8, and F never exceeds 9.

Every used slot holds at least one word of F, because a waiting record has a
word not yet sent and a held cluster will send at least one. So at most 9
slots are in use and the ring of 10 never fills. The tenth slot keeps the
tail off the head, so the slot freed by a send is never written in the same
cycle. The finder's checker asserts the bound of 9.

For example, a crossing whose hits form clusters of 3, 3, 1 and 1 pixels has
F = 6 when its header arrives. The close makes P = 7 (four clusters and the
close), and the queue takes the close 9 cycles after it would have without
the finder.

Latency
~~~~~~~

A cluster's words wait in the ring until its crossing closes, which is at the
link's next header at the nominal rate. After that, the close taken in cycle
t is in the finder's entry register at the end of t and is written into the
ring at the end of t + 1, with at most P <= 9 words ahead of it and
including it. The output register takes one word a cycle from t + 2 on, so
the close is in it at the end of t + P + 1 and in the queue's input register
at the end of t + P + 2. Without the finder the queue would have taken it at
the end of t, so the finder adds at most P + 2 = 11 cycles to a close, and a
crossing's clusters are ahead of it. At the finder's ports, a close taken in
cycle t is on ``out_entry`` in cycle t + 11 at the latest.

The entry register costs one of those cycles. We need it because the lane's
entry reaches the finder through the lane's reset mask and then fans out to
the compare of every slot, which is too long for one cycle in the full build.
The register also holds column + 1 and row + 1 of the hit, so the compares
need no add. A link that is not clustered bypasses the finder with no
register and takes none of these cycles.

The finder adds up to 11 cycles to readout, and only where the window
completes after the accept. A window completes at the strobe at which
NOW - LATE_MARGIN passes its last crossing, plus up to 8 cycles of horizon
lag, the finder's 11 cycles and the queue's delivery. At the nominal strobe
period of 10 cycles the accept leads that strobe by at least
10 x (LATENCY - LATE_MARGIN - WINDOW + OFFSET) cycles, so with
LATENCY >= LATE_MARGIN + WINDOW - OFFSET + 3 the lead is 30 cycles or more.
That covers the 19 cycles of horizon lag and finder and leaves 11 for the
queue, so the window completes before the accept and the finder adds
nothing. The shipped reset values (LATENCY 400) are far inside this. With
LATENCY 20, WINDOW 3, OFFSET 0 and LATE_MARGIN 16 the lead is only 10
cycles, and the finder's delay shows in the readout time. A clustered link's
lists are shorter, which makes the walk and the output faster.

Downstream units
~~~~~~~~~~~~~~~~

The rule that a cluster's two words stay together reaches every place where
the block drops or cuts words. Every unit after the finder takes a cluster's
second word as its size word by its place after the origin word, and tests
the cluster code only on a word that is not in that place. The size word
never carries the code, so the two tests agree on words read without errors.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Cluster words
   * - Ingress queue
     - A registered flag says that the queue has room for two more words,
       worked out like ``full`` with the pop last. An origin word of a
       clustered lane is written only with that flag set, and a pair flag
       writes its size word in the next cycle. The pair flag, not the code,
       marks the size word. Both are dropped otherwise, and the sticky
       truncation drops the size word without a rule of its own. The pending
       close and its merge need nothing for clusters, because a close never
       comes between the two words. The origin flag is registered beside the
       input register, from the lane's word and the flag of the word before
       it, which acts as the pair flag. This keeps the code compare out of the
       admission.
   * - Network
     - None. The head window's same-bank rule keeps a link's words for one
       bank in stream order, and the two words go to the same bank.
   * - Bank front end and allocator
     - The decide stage takes an origin word of a clustered link as a pair.
       It asks for two cells, needs two confirmed cells in the prefetch queue
       (waiting, as a single hit does, while fewer are confirmed and more are
       coming), appends the origin word and keeps the second cell in the
       link's pair register (11 bits and a valid bit, 16 a bank). The next
       word of that link is the size word, whatever its code, and goes into
       that cell with no grant and no pop. When the bank cannot give two
       cells, both words are dropped and the list is truncated. The
       allocator gives two cells in one cycle from its four-entry prefetch
       queue. A cell in a pair register is in flight in the cell invariant,
       and retiring never reaches it, because it has left the free list.
   * - Buffer manager
     - A pair grant applies the quota test to the first cell and, side by
       side, to the second with the count and pool after the first. Both
       must pass. The link's count is written back plus two, the pool count
       moves by the cells the pool gave (0, 1 or 2), and the block's used
       total (``USED_CELLS`` and busy) moves by two. The write-back bypass
       carries the +2 to a grant of the same link in the next cycle. The
       release of a list counts cells, so its two cells come back as two.
       For example, in the case of Banks a link holding 6 cells that is
       granted a cell in cycle 10 and a pair in cycle 11, with a release of
       4 cells applied in cycle 11, holds 5 cells from cycle 12 on.
   * - Matcher front end
     - On a clustered link a list that would take the part past 4095 words
       is not taken at all (count taken 0 and the part ended), instead of
       being cut to the room left. The sequencer adds a header step for the
       cluster mask word after header word 3 and the mask word.
   * - Matcher walker
     - A slot frames its list from the first word, so it knows of each
       answer whether the word is an origin word of a clustered link. A size
       word takes the early or late of its origin word, so an error in the
       cell of a size word at place 48 acts as an early one. The hold of a
       slot whose word at place 47 is an origin word waits for place 48 as
       well. An uncorrectable pointer in an origin word's cell cuts before
       that word when it is early, and the slot's cut place leaves the word
       out. When it is late, the slot writes a filler word instead of the
       origin word at that same answer, so the output stage never fetches
       it. The front end gives each slot its link's enable bit with the
       list.
   * - Matcher output stage
     - The patch counts an origin word left out by an early cut in the
       dropped count and the pad count, through the cut place. An origin
       word cut before at the head of its list would leave the list with no
       words, which the fetch cannot end. The slot then writes the word as
       usual and the patch counts the list among the dropped lists, so the
       word is fetched and dropped, and the link's trailer bit is set as
       its link word leaves. When that list is the part's first, its row
       can be fetched in the cycle that takes the link word, before the
       dropped lists are loaded, so the patch also gives a registered flag
       that drops every list of the item and the fetch applies it to that
       row.
   * - Registers
     - ``CLUSTER_ENABLE`` (geometry) and three counters a link, fed by
       one-cycle events from the finders on ``akt_stat_if``.
   * - Directory, collector, trigger unit, fragment builder
     - None. The closes arrive in the same order, and a region-of-interest
       mask picks whole links.

The matcher's read-ahead credit counts words, on a clustered link as on any
other. A pair can straddle two hit RAM rows or the 64-word credit, because a
slot delivers its words in order. On a clustered link the hold can end 15
words short of the credit, when the word at place 47 is an origin word,
which still lets a long list alone in its bank be read while its link word
waits. The link word counts words, so the stored and dropped counts need no
hardware of their own.

Cost
~~~~

Estimated before synthesis: per link the ring is 800 flops, the compares and
updates of the ten slots about 3,500 cells, the head select about 600 and
the control about 300, so 4,000 to 5,500 cells a link and 65,000 to 90,000
over 16 links. The banks' pair registers are 3,072 flops over 16 banks, and
the 48 counters about 3,000 cells with their incrementers. The queue, buffer
manager and matcher parts are a few hundred cells each. Together this is
about 75,000 to 100,000 cells, with no macro of its own. The slot count
follows ``OpenClusters``, so the finder's cost grows with the number of open
clusters.

``make synth-cluster`` measured one finder at 5,366 cells with 988
flip-flops, inside the estimate. Every input goes into a register, so every
path is between registers. The worst, with 619.6 ps of slack in the 2,500 ps
cycle, runs from a row bit of the entry register, which has about 65 loads,
through a slot's compare, the match and the pick into the write select of a
slot. That run has no setup uncertainty, where the full build has 200 ps.
In the full build (``make synth``) the 16 finders come to 91,083 cells and
15,824 registers, and their worst path meets the clock with 126.8 ps to
spare, so the loop fits in one cycle.

Verification hooks
~~~~~~~~~~~~~~~~~~

``akt_cluster_finder`` takes ``OPEN_CLUSTERS`` and ``PIXELS_MAX`` as
parameters, with the package values as defaults, so that the proof of pixel
conservation and of the close order can run with two open clusters and a
size limit of three pixels. The checker asserts the ring bound, the stable
enable, the adjacency of a cluster's two words, that every crossing's
clusters leave before its close, and that the pixels a crossing's clusters
carry add up to its hits.

Interfaces
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 34 16 32

   * - Where
     - Name
     - Width or type
     - Meaning
   * - akt_pkg
     - ``OpenClusters``, ``ClusterSlots``
     - 4, 10
     - Held clusters per link, ring slots
   * - akt_pkg
     - ``ClusterSizeW``, ``ClusterPixelsMax``, ``ClusterTotW``
     - 6, 63, 8
     - Size word fields and the size limit
   * - akt_pkg
     - ``ClusterCodeW``, ``ClusterCode``, ``ClusterLoneTot``
     - 9, 9'h1FF, 14
     - Code in bits 8:0 of an origin word, and the ToT a lone hit with the
       code is sent with
   * - akt_pkg
     - ``cluster_origin_t``, ``cluster_size_t``, ``cluster_origin``
     - 32 bits, 32 bits, function
     - The two words, and the test of a word's code
   * - akt_pkg
     - ``RegClusterEnable``, ``RegClusterCounterBase``,
       ``ClusterCounterStride``, ``cluster_counter_e``,
       ``NumClusterCounters``
     - 0x06C, 0x600, 32, 2 bits, 3
     - Register map
   * - akt_lane_if
     - the lane stream, in two instances: link ingress to finders, and
       finders to queues
     - ``lane_entry_t``
     - The same entries on both
   * - akt_cfg_if
     - ``cluster_enable`` (regs out)
     - NUM_LINKS
     - ``CLUSTER_ENABLE``, a level
   * - akt_stat_if
     - ``cluster_sent``, ``split_full``, ``split_size`` (finders out, modport
       ``clusters``)
     - NUM_LINKS each
     - One-cycle events for the cluster counters
   * - akt_quota_if
     - ``acquire_pair`` (bank out)
     - 1 per bank
     - With ``acquire_valid``: the grant is for two cells
   * - akt_alloc_if
     - ``free_valid_pair`` (allocator out), ``append_pair`` (front end out)
     - 1, 1
     - Two confirmed cells are ready, and both are taken
   * - akt_alloc_if
     - ``free_pending_pair``, ``pair_valid``, ``pair_cell`` (allocator out),
       ``append_size`` (front end out)
     - 1, 1, cell_t, 1
     - A second cell can still come, so a pair waits. The link's pair
       register, and the size word written into its cell
   * - akt_banks, akt_bank_frontend
     - ``cfg`` (in), and the front end's ``NUM_LINKS`` parameter
     - ``akt_cfg_if.unit``
     - For ``cluster_enable``

Pixel monitors
--------------

Each link has a pixel monitor (``akt_pixel_monitor``, one per link under
``akt_pixel_monitors``) beside its lane. It keeps the link's mask table, its
occupancy map and its hot-pixel candidates, and the lane keeps the one piece
that has to sit in the word's path, the compare against the mask table. The
rules seen at the ports are in Hot-pixel masking and occupancy maps in
``doc/interface.rst``. The rest of the data path carries a masked flag per
list and nothing else for the monitors.

The compare in the lane
~~~~~~~~~~~~~~~~~~~~~~~

The lane's extension stage works out where a header would lock and has nothing
to do for a hit, so we put the mask compare there. The hit's pixel is compared
with the 16 entries of its link in parallel, and the result goes to the check
stage with the word. The compare adds no cycle to the lane. The check stage
treats a masked hit as taken. It takes no policer token, does not count as
late and does not reach the lane's entry register, and it sets the open list's
masked bit, which goes out with the list's close as the ``masked`` bit of
``close_info_t``. The bit belongs to the first crossing of a close's run, like
the dropped count. A hit that is not masked is tapped to the monitor
(``tap_valid``, ``tap_data``) in the same cycle as it goes on, with
``tap_held`` set when a valid entry held its pixel at the compare (an entry
can hold a pixel while MASK_LINKS is off).

The monitors drive the tables to the lanes on ``akt_mask_if`` as levels
(``mask_on`` and ``entry``), and the lanes return ``masked`` with the entry
that matched (``masked_entry``, one-hot) for the entry's count and
``MASKED_HITS``. A word presented in cycle t is compared in cycle t + 1, so
a write reaches the table registers at the end of cycle B, one cycle after
the edge that raises ``BVALID`` (see When a change applies in the interface
specification).

Should the compare not meet the clock in the extension stage, a stage may be
added in front of it only if every control that the lane samples (ENABLE,
RESYNC, LOADED, NOW and the register values) is delayed with the word, so
that the controls act on the same words as they do without the stage.

Inside the monitor
~~~~~~~~~~~~~~~~~~

The monitor is built from three parts: the table (``akt_pixel_mask``), the map
(``akt_pixel_map``) and the candidates (``akt_pixel_candidates``).

The table is 16 entries of flops that go to the lane as they are, so the
lane's compare sees every change from the cycle after the edge that makes
it. A software write is checked against the other entries in the cycle
after the register block hands it over, answered in that cycle, and applied
one cycle later. The register block raises BVALID in the apply cycle, which
is what makes the change reach exactly the words presented from BVALID on.
The masked pulses of the words compared before the change still arrive in
the two cycles after it, so an entry's count is held at zero for those two
cycles after a write, a HOT_CLEAR or an insert changes the entry. An insert of a confirmed pixel lands in the cycle it arrives. While a write
is between its answer and its apply edge, the insert keeps out of the
written entry and is dropped if the write sets the same pixel, so no pixel
is ever held twice, even for one cycle.

The map runs every tapped hit through three stages: the tap stage reads the
region's row from the register file, the add stage picks the newest copy of
the row and adds one, and the write stage writes it back. The newest copy is
the write stage's row when the hit just ahead has the same region, the row
written one cycle before when the hit two ahead has it, and otherwise the
register file's word, or zero when the row's valid bit is clear. The second
case matters because the register file gives an undefined word when a row is
read in the cycle it is written. The region compares are made one stage early
and registered. A clear zeroes the valid vector and keeps the hits in the tap,
add and write stages out of the register file, so none of the hits tapped up
to the clear's cycle reaches the map. Those hits still take part in the
interval counts and nominations as Occupancy map in the interface
specification asks. For this the write stage and the row written one cycle
before carry a second valid bit, which lets their row be forwarded to every
hit tapped up to the first clear from their own tap cycle on. The hit tapped
in the clear's cycle therefore still sees the two hits ahead of it, while the
first hit after the clear sees neither. The map sees MAP_CLEAR two cycles
after the register block presents it (see below).

A map read waits in a register until a cycle with no tap, and after 16
cycles of waiting it takes the port anyway, and the tap of that cycle is
dropped and counted in MAP_MISSED. The read then rides the pipeline like a
hit with nothing to write, so it sees the same forwarding and returns the
count of every hit tapped before its port cycle.

The candidates sit after the map's write stage, where each hit arrives with
its nomination decided. What a nomination depends on is taken in the hit's
tap cycle and travels with it: ``tap_held`` from the lane, which tells
whether the table held the pixel when the lane compared the hit's word, the
link's AUTO_LINKS bit and HOT_INTERVAL, from which the end crossing is
formed. At the write
stage the hit is compared with the four candidates, and once more with the
automatic entries, because a pixel confirmed while the hit was in the map
is in the table by then. A nomination takes the lowest free candidate at
once, and a second hit of the same pixel one cycle later already finds it.
A candidate counts the hits whose NOW is before its end crossing, and the
lowest candidate whose end NOW (two cycles late, to match the hits in
flight) has reached is freed each cycle. Its pixel goes to the table in the
next cycle when its count reached the threshold.

The register block presents a new HOT_INTERVAL, HOT_NOMINATE, HOT_THRESHOLD or
AUTO_LINKS value, with its restart, in the write's BVALID cycle B, and
MAP_CLEAR's pulse in the same cycle. The lane taps a word three cycles after
it is presented, so the taps of cycles B to B + 2 still carry words from
before B. The monitor therefore passes the settings through three registers,
and the tap of cycle B + 3, which carries the first word presented in B, is
the first to see them. MAP_CLEAR is delayed by two cycles and acts at the end
of B + 2, between the taps of the words presented in B - 1 and in B. A
nomination is made two cycles after its tap, so the restart is delayed by five
cycles and frees the candidates at the end of B + 5, after the nomination of
the word of B - 1 and at the same edge as that of the word of B, which is
applied after the free even when a freed candidate held its pixel. For
example, with BVALID first high in cycle 100, a MAP_CLEAR acts at the end of
cycle 102. The word of cycle 99 is tapped in cycle 102, the clear's own cycle,
and the word of cycle 100 in cycle 103, the first tap after the clear.

Synthesized alone at 2.5 ns (``make synth-monitor``), one monitor is 8,604
cells with 1,626 registers and one register-file macro, and its worst
register-to-register path has 590 ps of slack.

Downstream
~~~~~~~~~~

The masked flag travels with the list's close, the same way as the list's
dropped count. Say link 5 masks pixel P and sends A, P and B in crossing
100. The lane closes crossing 100 with ``masked`` set, and the ingress queue
writes the flag into the marker of crossing 100. The network carries the
marker like any other word, and bank 9, which holds that list, copies the
flag into the list's directory entry. A fragment whose window holds
crossing 100 then has bit 25 of header word 0 set and names link 5 in its
masked-links word, and its link word counts A and B as stored.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Masked flag
   * - Link ingress
     - The mask compare in the extension stage, the masked hit in the check
       stage, the tap, and the ``masked`` bit of ``close_info_t``
   * - Ingress queues
     - The marker carries the ``masked`` bit in the bit above its flags,
       taken from its reserved bits. A close that merges with the pending
       close ORs its masked bit into it, so the merged run has the flag on
       its first crossing. The later crossings of a run are sent with the
       masked bit clear, as their dropped count is
   * - Network
     - None. The bit rides in the marker's data
   * - Banks
     - A closing marker's masked bit goes into the list's directory entry
       unchanged. The bank's own drops never set it
   * - Crossing directory
     - A masked flag bit per list entry
   * - Matcher front end
     - ORs the masked bits of the lists of each carried link over the
       window into the masked-links word, also from the lists read after the
       link's part has ended. An expired fragment reads no list, so it is
       never marked. The sequencer adds a header step (``SEQ_MASKED``) for
       the word after the mask word and the cluster mask word, and sets
       bit 25 of header word 0. The masked bit does not end a part
   * - Registers
     - The detection registers, ``MASK_LINKS``, ``AUTO_LINKS``,
       ``HOT_CLEAR``, ``MAP_CLEAR``, the ``MASK``, ``MASK_COUNT`` and
       ``OCC`` windows on ``akt_mon_if``, and six counters a link stepped by
       ``counter_step``. The register address is 16 bits wide

Cost
~~~~

Estimated before synthesis:

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - RAM
     - One 128 x 64 register file per link, 16 macros at 16 links
   * - Flops per link
     - About 650 in the mask table, 250 in the candidates, 128 valid bits
       and 190 in the six counters and the pipelines, about 1,400 in all
       (22,000 at 16 links)
   * - Directory
     - A masked flag bit per list entry
   * - Compares per link word
     - 16 pixel compares in the lane's extension stage and 4 in the
       candidates
   * - Map rate
     - One hit a cycle per link, the register file's read and write ports
       each used at most once a cycle
   * - Latency
     - None added on any link word

Interfaces
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 34 16 32

   * - Where
     - Name
     - Width or type
     - Meaning
   * - akt_pkg
     - ``PixelW``, ``pixel_t``, ``RegionW``, ``region_t``,
       ``pixel_region``
     - 23, 7, function
     - A hit's pixel, and the region of a pixel
   * - akt_pkg
     - ``MaskEntries``, ``MaskCountW``, ``mask_entry_t``
     - 16, 16
     - Mask table entries (valid, automatic, pixel) and their counts
   * - akt_pkg
     - ``HotCandidates``, ``CandidateCountW``
     - 4, 16
     - Candidates per link and their count
   * - akt_pkg
     - ``MapRegions``, ``MapCountW``, ``IntervalCountW``,
       ``IntervalNumberW``, ``map_row_t``
     - 128, 32, 16, 8, 64 bits
     - Map rows
   * - akt_pkg
     - ``HotIntervalMin``, ``HotIntervalMax`` and the reset values,
       ``MapReadWait``
     - 8, 20, 16
     - Register limits, and the map read's wait
   * - akt_pkg
     - ``monitor_counter_e``, ``monitor_read_e``
     - 3 bits, 2 bits
     - Monitor counters and the kinds of monitor read
   * - akt_mask_if (modports ``monitor`` and ``lane``)
     - ``mask_on``, ``entry`` (monitor out); ``masked``, ``masked_entry``,
       ``tap_valid``, ``tap_data``, ``tap_held``, ``now`` (lane out)
     - per link
     - Tables to the lanes, compare outcomes and taps back
   * - akt_mon_if (modports ``regs`` and ``monitor``)
     - settings, ``restart``, ``hot_clear``, ``map_clear``, the entry write
       and its answer, one read at a time with ``read_done``,
       ``counter_step``
     - per link
     - Register block to monitors
   * - akt_pkg
     - ``close_info_t.masked``, ``marker_t.masked``, ``dir_entry_t.masked``
     - 1 each
     - The list's masked flag from the lane to the matcher

Protocol models
---------------

``model/`` holds the Murphi models of the crossing lifecycle and of the
bank's link-RAM pipeline, run by ``make model``. ``model/README.rst`` says
what each covers and leaves out.
