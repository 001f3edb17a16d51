akeley-tm interface specification
==================================

akeley-tm is a trigger matcher for the off-detector readout of a hybrid pixel
tracker. It takes hits from up to 16 links, keeps every hit for the last
RING_DEPTH bunch crossings, and for each trigger accept on its command stream
sends one fragment with the hits of the accept's crossing window. Physics
accepts leave on one AXI4-Stream port and spy accepts on another.

The rules below are those seen at the ports and registers, and the testbench
and the reference model follow them. Internal structure is described in
``doc/architecture.rst`` and matters here only where it shows at the ports.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Default
     - Meaning
   * - NUM_LINKS
     - 4, 8, 16
     - 16
     - Links, and banks of 2048 hits each (total cells = 2048 x NUM_LINKS)
   * - RING_DEPTH
     - 64 to 1024, a power of two
     - 512
     - Crossings the buffer can hold
   * - MAX_TRIG
     - 2 to 16
     - 16
     - Triggers in flight

Ports
-----

Every port is synchronous to ``clk``. The links, the command stream, the
register port and both fragment ports are in this one clock domain.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk
     - in
     - 1
     - Core clock, 400 MHz
   * - rst
     - in
     - 1
     - Synchronous reset, active high
   * - xing_strobe
     - in
     - 1
     - One-cycle pulse at the start of each bunch crossing
   * - xing_bc0
     - in
     - 1
     - With xing_strobe, marks the crossing as bcid 0 (orbit start)
   * - link_valid
     - in
     - NUM_LINKS
     - A link word is present
   * - link_header
     - in
     - NUM_LINKS
     - The word is a header
   * - link_error
     - in
     - NUM_LINKS
     - The link reports a decoding error for this word
   * - link_data
     - in
     - NUM_LINKS x 32
     - The word. Link l uses bits ``32*l+31`` to ``32*l``
   * - cmd_tvalid, cmd_tready, cmd_tdata
     - in, out, in
     - 1, 1, 64
     - Command stream (AXI4-Stream slave, no tlast or tkeep)
   * - s_axil_*
     - 
     - 
     - AXI4-Lite slave, 16-bit byte address, 32-bit data. awprot and arprot
       are ignored
   * - phys_tvalid, phys_tready, phys_tdata, phys_tkeep, phys_tlast
     - out, in, out, out, out
     - 1, 1, 64, 8, 1
     - Physics fragments (AXI4-Stream master)
   * - spy_tvalid, spy_tready, spy_tdata, spy_tkeep, spy_tlast
     - out, in, out, out, out
     - 1, 1, 64, 8, 1
     - Spy fragments (AXI4-Stream master)
   * - busy
     - out
     - 1
     - Throttle request to the central trigger

Reset
-----

The block has one clock domain, so a reset of the domain is a reset of the
whole block. While ``rst`` is high every ready and valid output is low, no
port accepts a transfer, link words are ignored and ``busy`` is low. Reset
clears every register to its reset value, every counter to zero, and drops the
crossing counter's lock on BC0 (``STATUS.LOADED`` = 0). RAM contents are not
initialized, and no RAM word is used before it is written.

Reset also frees every mask entry and clears its count, marks every region
of every occupancy map as unwritten, so that OCC reads 0, and frees every
hot-pixel candidate (see Hot-pixel masking and occupancy maps). Nothing else
clears the mask tables, and only ``MAP_CLEAR`` clears a map.

In the first cycle after ``rst`` falls, the register port accepts an access
and the block is idle (``STATUS.IDLE`` = 1). The links and the command stream
wait for ``CTRL.ENABLE`` (see Enable and the disable drain).

Crossing numbering
------------------

The block counts crossings from ``xing_strobe``. Its pulses must come at least
3 cycles apart, and they come every 10 cycles at nominal rates. Pulses 2
cycles apart outrun the closes of a silent link and the collector, which
moves g at most once in two cycles, so the ring fills.

``NOW`` is a 32-bit linear count of strobes since reset. It increments at the
clock edge that samples ``xing_strobe`` high, wraps modulo 2\ :sup:`32`, and
every crossing comparison in the block is modular (crossing a is before b when
``a - b``, read as a signed 32-bit number, is negative). Such a comparison is
only right while the two crossings lie less than 2\ :sup:`31` apart. g can
trail NOW by any number of crossings while a port is stalled, so the
collector never compares g with NOW. It counts the distance instead (see
Buffer retention and collection), and the block expires a trigger whose
window could lie that far from g (see Commands).

The crossing also has a bcid (0 to ORBIT_LEN - 1) and an orbit number.
``STATUS.LOADED`` tells whether they are valid. A strobe with ``xing_bc0``
loads bcid 0 when the counter is not loaded or when ``CTRL.ENABLE`` is clear.
The orbit number is then set to 0 if the counter was not loaded, and
incremented otherwise. While loaded, the bcid increments at every strobe,
enabled or not, and wraps from ORBIT_LEN - 1 to 0 with the orbit number
incremented. A BC0 that arrives while loaded and enabled but not at the wrap
is counted in ``ORBIT_ERRORS`` and changes nothing. A write to ORBIT_LEN
clears LOADED, so the counter waits for the next BC0.

For example, with ORBIT_LEN 3000 the bcids run ..., 2998, 2999, 0, 1, ... and
the orbit number increments at the step to 0.

Enable crossing
   Setting ``CTRL.ENABLE`` captures the enable crossing e, which is defined
   in Enable and the disable drain. No crossing before e is stored, and a
   trigger whose window starts before e is expired (see Commands).
   ``ENABLE_XING`` reads e.

Link words
----------

A link delivers decoded words in the core clock domain, at most one per cycle,
with no flow control. A header word (``link_header`` = 1) starts a crossing.
Its bits 7:0 are the low eight bits of the crossing's bcid, and bits 31:8 are
ignored. The hits that follow belong to that crossing, until the next header.
A hit is 32 bits and is stored and delivered unchanged, unless the link's
mask removes it (see Hot-pixel masking and occupancy maps), a bank finds an
uncorrectable error in it (see Bank errors) or the link is clustered, in
which case its lists hold cluster words instead (see Clustering).

.. list-table:: Hit word
   :header-rows: 1

   * - Bits
     - Field
   * - 31:28
     - chip
   * - 27:19
     - column
   * - 18:9
     - row
   * - 8:5
     - time over threshold
   * - 4:0
     - flags

Every link word with ``link_error`` set is dropped, counted in the link's
``ERRORS`` counter, and unlocks the link (below). Link words are ignored and
not counted while ``CTRL.ENABLE`` is clear or ``rst`` is high.

Lock and header extension
~~~~~~~~~~~~~~~~~~~~~~~~~

Each link is locked or unlocked, as ``LOCKED`` shows. Every link is unlocked
after enable. An unlocked link drops every hit and counts it in
``UNLOCKED_DROPS`` (except late hits, below), and tries to lock on each
header.

Locking extension
   An unlocked link's header is extended to the latest crossing, not after
   NOW, whose bcid has the header's low eight bits. The link locks on it when
   the counter is loaded, the crossing is not before e, not before the close
   horizon h (below), after every crossing the link has already closed, and
   not ambiguous. Otherwise the header is dropped like a hit.

Ambiguity
   At a non-power-of-two orbit the low bits can match two crossings close
   together. Let r = ORBIT_LEN mod 256 and let cb be the candidate's bcid. The
   previous crossing with the same low bits is 256 crossings back when
   cb >= 256, r back when cb < r, and r + 256 back otherwise. When that
   previous crossing is not before h, or lies within LATE_MARGIN crossings of
   NOW, the header is ambiguous and the link stays unlocked. The second test
   matters just after enable, when h sits at e and a late link's headers of
   the previous orbit could otherwise lock one orbit ahead. For example, with
   ORBIT_LEN 2820 (r = 4) and h at bcid 2812, a header with low bits 1 at
   bcid 4 matches both bcid 1 and bcid 2817, and is refused.

Successor extension
   A locked link's header is extended to the first crossing after the link's
   current crossing whose bcid has the header's low bits, stepping into the
   next orbit past ORBIT_LEN - 1. With ORBIT_LEN 3000 a link at bcid 2999
   that sends low bits 0 moves to bcid 0 of the next orbit, and one at bcid
   2990 that sends 0 also moves there, skipping nine crossings. Skipped
   crossings are empty lists.

Order error
   A locked link's header whose successor extension is after NOW is an order
   error. It is counted in ``ERRORS`` and unlocks the link.

Resync
   Writing 1 to bit l of ``RESYNC`` unlocks link l. The write acts from cycle
   B, as a CTRL write does (see Enable and the disable drain), so a hit
   presented in cycle B is dropped as unlocked and one presented in cycle
   B - 1 is not.

The close horizon
~~~~~~~~~~~~~~~~~

The close horizon h is the oldest crossing that can still receive hits. It is
computed as the maximum of e, NOW - LATE_MARGIN, and the minimum over the links
of their current crossing, where an unlocked link (every link while
``CTRL.ENABLE`` is clear or the counter is not loaded) counts as
NOW - LATE_MARGIN. The computation is pipelined, so h lags the links and NOW
by a few cycles (at most 8 cycles behind the strobe or header that moves it),
and h never moves back. ``HORIZON`` reads it.

Every crossing before h is closed. With all links locked and skew below
LATE_MARGIN crossings, h is the crossing of the slowest link, so a crossing
closes once every link has sent its next header.

Closes, late hits and list flags
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each link keeps one list per crossing from e on, and every list is closed
exactly once. A list has a stored count, a dropped count (12 bits, saturating
at 4095) and five flags.

.. list-table:: List flags
   :header-rows: 1

   * - Flag
     - Set when
   * - truncated
     - A hit of the list was dropped (policer, full queue or buffer quota),
       the list lies in the run that a relock closes, or the list takes a
       carried count (below)
   * - late
     - The list was closed by the horizon while the link was locked
   * - error
     - The list was closed while the link was unlocked (link error, order
       error, resync, silence, or not yet locked), or the list takes a
       carried count
   * - lost
     - The list's close was merged with others while the link's queue was
       full, so its dropped count is not exact
   * - masked
     - The link's mask removed a hit of the list's crossing (see Mask). It
       is the only flag that does not make the dropped count or the stored
       hits inexact

Closes happen in these ways:

* The link's next header moves past the list's crossing. This is the normal
  close. Crossings that the header skips are closed as empty lists with no
  flags.
* h passes the crossing of a locked link. The list is closed with the late
  flag and the link unlocks. Hits that follow before the link's next header
  are late. They are counted in ``LATE_HITS`` and stored nowhere. A header
  that arrives within the horizon's lag of the strobe that makes this close
  due can still find the link locked. It then closes the list normally and
  the crossings it skips as empty lists with no flags, as in the first case,
  and no late close takes place. Either outcome is allowed.
* h passes a crossing that an unlocked link has not closed. The list is
  closed with the error flag. It is empty, except for the crossing the link
  was in when it unlocked, which keeps the hits stored before.
* An unlocked link locks on crossing L. Every crossing below L that it has not
  closed is closed, empty, with the error and truncated flags.

While a link is unlocked, each list it closes takes as its dropped count the
hits dropped since its previous close (since the unlock, for the first of
them). Closes go in crossing order, so when h passes several crossings at once
the first of them takes the count. A hit dropped while h is moving past a
crossing (within the lag given in The close horizon) can go to either of the
two closes around it. When the link locks on crossing L, every hit dropped
before the locking header goes to the first crossing of the run that the lock
closes, and after a disable the closes of the drain take what is left.

A lock on L closes no crossing when h has already passed every crossing below
L that the link had not closed. The hits dropped since the link's last close
are then carried to the link's next close. That is the close of the link's
list of L, whether by its next header, by h, or by the closes of a disable's
drain. If the link unlocks again before L is closed, the carried count goes
to whichever close comes first under the rules for an unlocked link, together
with the hits dropped after that unlock. A list that takes a carried count
gets the truncated and error flags, and its dropped count is the carried
count plus the list's own drops, saturating at 4095. The carried count does
not start the sticky truncation of the list, so the list's own hits are
stored as usual. When no hit was dropped since the last close, the count is
zero, nothing is carried and the list of L gets no flag from the lock. A
reset, or the end of a disable's drain, clears the carried count with the
rest of the link's state.

A lock on the crossing that the link was in when it unlocked, before h has
passed it, also closes no crossing. That list stays open, keeps the hits
stored before the unlock and the error flag that the unlock set, and takes
the carried count like any other list of L.

A link carries the count once it has locked or closed a crossing since the
enable. Before that, a lock that closes no crossing clears the count, and
those hits are counted in ``UNLOCKED_DROPS`` alone. We clear them because the
hits a link drops before its first lock after the enable belong to crossings
before e, which are never stored. A link that is in the middle of a crossing
at the enable thus drops the rest of that crossing's hits, locks on e with its
first header and still gets a clean list of e.

Only that first lock clears. A link that has locked on e, unlocks and relocks
on e before the list of e is closed carries the hits dropped since the unlock
to the list of e, which keeps the error flag of the unlock, gets the
truncated flag and takes the carried count with its own drops. For example,
a link locks on e with its first header, stores three hits, takes a
link_error word, drops two hits while unlocked and relocks with a header of
e before h reaches e. The list of e then holds the three stored hits, any
hits stored after the relock, both flags, and a dropped count of 2.

Every hit dropped while the link is unlocked is counted in ``UNLOCKED_DROPS``
whether or not it is carried, and so is every refused header, which goes to
no list. Once the link has locked or closed a crossing since the enable, each hit
dropped while unlocked is thus in the dropped count of exactly one list that
the link closes from the unlock on, whether or not the relock closes a
crossing. Summed over those lists, the dropped counts equal the hits dropped
while unlocked plus the lists' own drops, up to the saturation at 4095 and
apart from what a reset or the end of a drain clears.

For example, with LATE_MARGIN 16, a link with little skew that takes a
link_error word in crossing 140 and then sends two hits a crossing with no
header keeps crossing 140 open until h passes it, about 16 crossings later.
That close keeps the hits of 140 stored before the error and takes the 31 or
so hits dropped by then. Each later close by h takes the two hits dropped
since the close before it. When the link relocks on 160, the first crossing of
the run takes the hits dropped after the last close by h, and the others carry
none. If instead the link's header of 157 arrives just after h has reached
157, the lock closes no crossing. The list of 157 then takes the hits dropped
since the last close by h, with the truncated and error flags, and still
stores its own hits.

We give the count to the next close rather than keep it for the relock, so
that it is never held for a relock that may not come (a disable, or a link
that stays down), and it lands in a list closed at about the time of the drop,
which a trigger over those crossings reads. The hits belong to crossings up to
LATE_MARGIN after the list that counts them, so the dropped count of a list
with the error flag is not that of its own crossing. The error flag says so,
and the stored hits are still a prefix.

When one word meets several rules in a locked link, a link_error word or an
order error acts first, then a header (a normal close, even when h has already
passed the open crossing), then the late close (so a hit in that cycle is
late), then a hit. A resync, or ENABLE cleared, acts before the word of the
same cycle and sets the error flag of the open crossing. Late hits stop at
the next header, error word, resync or disable. When ORBIT_LEN is below 256,
header low bits at or above ORBIT_LEN match no crossing, which is an order
error for a locked link.

Only the order at one point inside the block decides between a hit and the
close of its crossing, so a hit presented in the same cycle as the strobe or
header that closes its crossing is either stored in its list or counted late,
never both, and is never stored after its list was closed.

Truncation is sticky. After the first dropped hit of a list, for any of the
reasons below, every later hit of that list is dropped and counted under the
same reason. The stored hits of a list are therefore always a prefix of the
unmasked hits that the link sent for that crossing, and when no late, error
or lost flag is set, stored + dropped equals the unmasked hits sent. A clustered link stores words instead,
by the rule in Clustering.

Policer
   Each link has a token bucket, which gains POLICE_RATE / 256 tokens every
   cycle, up to POLICE_BURST tokens. A hit is tested against the tokens held
   before its cycle's gain. It takes one token when it finds one or more, and
   otherwise it is dropped and counted in ``POLICE_DROPS``. A hit dropped
   because its list is already truncated takes no token, and neither does a
   header. The bucket is full after enable, and at the reset rate (256) every
   hit gets a token. A write of POLICE_RATE or POLICE_BURST applies from the
   gain of cycle B - 2 on, with B as for a CTRL write.

Queue overflow
   Each link has a queue of 128 words ahead of the buffer. The words of a
   crossing after h wait in it until h reaches that crossing, so a link holds
   at most 128 words ahead of h. A hit that finds the queue full is dropped
   and counted in ``OVERFLOW_DROPS``. The queue fills only when the buffer
   is blocked (see Buffer retention) or under sustained overload. Closes are
   never lost. When several closes meet a full queue they are merged, and
   the merged lists carry the lost flag. The first of the merged lists also
   carries the masked flag when any of them had it. On a clustered link the
   two words of a cluster are taken or dropped together (see Clustering).

Buffer quota
   Each bank of 2048 cells gives each link a reserve of LINK_RESERVE /
   NUM_LINKS cells and a cap of LINK_CAP / NUM_LINKS cells, both rounded
   down. A hit of link l that reaches its bank is stored when the link holds
   fewer cells in that bank than its reserve, or fewer than its cap while
   the bank's shared pool (2048 less the sum of the reserves in that bank)
   has a free cell.
   Otherwise it is dropped and counted in ``QUOTA_DROPS``. A hit of link l at
   crossing c lives in bank (c + l) mod NUM_LINKS. On a clustered link the
   two words of a cluster are stored or dropped together (see Clustering).

Clustering
~~~~~~~~~~

A link whose bit is set in ``CLUSTER_ENABLE`` is clustered. Its hits, once
they have passed the lock, the order check, the mask, the policer and the
late check,
go through a cluster finder that merges the touching hits of one crossing and
one chip into clusters. The link's lists then hold cluster words instead of
hits, and everything after the finder acts on those words: queue overflow,
the buffer quota, truncation, bank errors, region-of-interest masks and the
link word. A link that is not clustered sends its hits unchanged and with the
same timing, so with ``CLUSTER_ENABLE`` at its reset value of 0 the block
behaves as it did before clustering was added.

``CLUSTER_ENABLE`` is a geometry register, so the set of clustered links can
only change while the block is idle, and it holds from an enable to the end
of the next drain.

Each clustered link holds at most four clusters of its open crossing, in the
order they were opened. A cluster has a chip, a box (its lowest and highest
column and row), a pixel count, a ToT sum and the OR of its hits' flags. It
is open while it has fewer than 63 pixels and full once it has 63. The hits
of a crossing are taken in arrival order, and each one either joins a
cluster or opens one:

Join
   When an open cluster of the hit's chip has a box that, grown by one pixel
   on each side, contains the hit (column from lowest - 1 to highest + 1,
   row from lowest - 1 to highest + 1), the hit joins the oldest such
   cluster. The box grows to take the hit in, the count goes up by one, the
   hit's ToT is added to the sum, which saturates at 255, and its flags are
   ORed in. A cluster that reaches 63 pixels is full. It gets the split flag
   and counts in ``SPLITS_SIZE``.

Open
   Otherwise the hit opens a new cluster with a box of its own pixel, a count
   of 1, and its ToT and flags. When four clusters are held already, the
   oldest of them leaves first. If that cluster was open, it gets the split
   flag and counts in ``SPLITS_FULL``. A one-pixel cluster that leaves this
   way is still sent as its hit word, which has no split flag, so only the
   counter shows its split.

After either step, while the oldest held cluster is full, it leaves. A close
of the link's list of the crossing (any of the closes in Closes, late hits
and list flags) makes every held cluster leave, oldest first, and the close
follows them.

So clusters leave in the order they were opened, all the clusters of a
crossing leave before its close, and hits of different crossings never share
a cluster. A hit joins one cluster at most. A hit that would bridge two open
clusters joins the older, and the two stay apart. Boxes of held clusters can
overlap, and a hit on a pixel that a cluster already has joins it and counts
again. Note that a full cluster still counts among the four held until it
leaves, so it can make a new cluster push out the oldest one. The pixel
counts of the clusters a link sends for a crossing add up to the hits of
that crossing that reached the finder.

For example, a crossing brings four hits of chip 2 at (column, row) (10, 20),
(11, 21), (13, 20) and (12, 20), with ToT 3, 4, 2 and 5 and no flags. The
first opens cluster A with columns 10 to 10 and rows 20 to 20. The second
lies in A's grown box (columns 9 to 11, rows 19 to 21) and joins it, so A
spans columns 10 to 11 and rows 20 to 21. The third lies outside A's grown
box and opens B. The fourth lies in both grown boxes and joins A, the older,
which now spans columns 10 to 12 with three pixels. At the close, A leaves
as its origin word 0x205029FF and its size word 0x00303081 (ToT sum 12,
count 3, column span 2, row span 1), then B as its hit word 0x20682840, and
then the close.

Cluster words
   A cluster of one pixel leaves as its hit word, unchanged, except that a
   lone hit whose bits 8:0 are all ones (ToT 15 and all five flags set) is
   sent with ToT 14. A cluster of two or more pixels leaves as two words, its
   origin word and then its size word, which are adjacent in the link's
   stream. A link therefore never sends more words than it took hits.

.. list-table:: Origin word
   :header-rows: 1

   * - Bits
     - Field
   * - 31:28
     - chip
   * - 27:19
     - lowest column of the box
   * - 18:9
     - lowest row of the box
   * - 8:0
     - cluster code, 0x1FF

.. list-table:: Size word
   :header-rows: 1

   * - Bits
     - Field
   * - 31:27
     - OR of the hits' flags
   * - 26
     - split
   * - 25:18
     - ToT sum, saturating at 255
   * - 17:12
     - pixel count (2 to 63)
   * - 11:6
     - column span, highest column - lowest column (0 to 62)
   * - 5:0
     - row span, highest row - lowest row (0 to 62)

A box never spans more pixels than its cluster has, so both spans are at
most 62. A size word's bits 8:0 therefore never equal the cluster code, and
on a clustered link the code tells an origin word from a hit or a size word
exactly. The only thing a hit loses to the code is the ToT of the lone-hit
case above, because inside a larger cluster its ToT counts as 15 in the sum
and its flags are kept. The queue, the bank and the matcher still take a
cluster's second word as its size word by its place after the origin word,
never by its code.

Reading a clustered part
   The cluster mask word of the fragment (see Fragments) names the clustered
   links. A reader takes the words of such a link's part as follows:

   #. When the link's bit is set in the error trailer, every 0xFFFFFFFF word
      of the part is a filler word in place and is set aside.
   #. The remaining words are taken in order. A word whose bits 8:0 are all
      ones is an origin word, and the word after it is its size word. Any
      other word is a hit.

   The filler words that follow the last link's part are found from the
   counts, as on any link (see Fragments with bank errors).

The words of a cluster downstream
   The two words of a cluster are queued, stored, dropped and delivered
   together:

   * An origin word is taken into the link's queue only when the queue has
     room for both words. Otherwise both are dropped and counted in
     ``OVERFLOW_DROPS``.
   * An origin word is stored only when its bank would grant it a cell and
     then grant its size word another under the rule of Buffer quota, and the
     bank has two free cells for them. Otherwise both are dropped and counted
     in ``QUOTA_DROPS``.
   * A size word is taken and stored exactly when its origin word was.
   * A link's part of a fragment is cut only between clusters (see Fragments
     and Fragments with bank errors).

Stored and dropped words
   Truncation stays sticky on both sides of the finder. The hits of a
   crossing that reach the finder are therefore the first k of the n
   unmasked hits that the link sent for it, and the stored words of the list are the first
   s words that the finder sent for those k hits, ending between two
   clusters. The drops before the finder (lock, policer and late check)
   count hits, and the drops after it (queue overflow and buffer quota)
   count words, one or two a cluster. A list's dropped count adds both.
   With W(k) the words of the clusters of the first k hits, a list with no
   late, error or lost flag has a dropped count of (n - k) + (W(k) - s).

   For example, a crossing brings the touching hits (10, 20), (11, 20) and
   (12, 20) of one chip, and the policer drops the third. The finder sees
   k = 2 hits and sends an origin word and a size word with a count of 2,
   both are stored, and the list's dropped count is (3 - 2) + (2 - 2) = 1.

   A model that does not follow the policer cycle by cycle accepts a
   truncated clustered list when some k gives the stored words as the first
   s words of the clusters of the first k hits and gives its dropped count.
   A testbench that accounts for every hit takes the pixels of dropped words
   from the model, because the pixel count of a dropped cluster is not seen
   at the ports.

Counts
   On a clustered link ``UNLOCKED_DROPS``, ``POLICE_DROPS``, ``LATE_HITS``
   and ``ERRORS`` count hits, as on any link. ``HITS_STORED``,
   ``QUOTA_DROPS`` and ``OVERFLOW_DROPS`` count words, and so do the stored
   count of a list, the link word's counts and header word 3.
   ``CLUSTERS_SENT`` counts every cluster, of one pixel or more, as it
   leaves the finder.

The finder sees only the hits and closes that the link ingress passes on, so
a change of the link's state acts on clusters through the closes alone:

* An unlock (a link error word, an order error or a resync) ends no cluster.
  The held clusters wait for the close of their crossing, which every list
  gets.
* A relock that closes a run of crossings closes the crossing that holds the
  clusters, and they leave before that close.
* A relock on the crossing the link was in when it unlocked closes nothing.
  The hits after it are taken by the rule as if they had followed the hits
  before the unlock, and they can join the held clusters.
* Late hits and hits dropped while the link is unlocked never reach the
  finder.
* A disable closes every list in its drain, and the clusters leave with
  those closes. Clusters and words still in the finder when the data path
  returns to reset at the end of the drain are discarded and counted in no
  counter, like the words still held in the queues.
* A reset discards them as well.

The finder takes one word a cycle per link, at any load, with no
backpressure on the link and without dropping anything. A clustered link's
close reaches the link's queue at most 11 cycles later than it would on a
link that is not clustered, and the crossing's clusters reach the queue
before it.

Its registers are ``CLUSTER_ENABLE`` and the cluster counters of each link
(see Registers and Counters).

Hot-pixel masking and occupancy maps
------------------------------------

Each link has a pixel monitor beside its lane. It holds a mask table of 16
pixels whose hits the lane removes, an occupancy map that counts the link's
hits in 128 regions, and a detector that finds hot pixels and adds them to
the mask table. With every monitor register at its reset value nothing is
masked or detected, and the fragments and the counters of the
other sections are exactly as they would be without the monitors. The map
counts in any case.

Pixels and regions
~~~~~~~~~~~~~~~~~~

A pixel is bits 31:9 of a hit, 23 bits holding the chip (pixel bits 22:19),
the column (18:10) and the row (9:0). A region is one half of a chip's
columns and one quarter of its rows, 256 x 256 pixels. Its 7-bit number is
{chip, column bit 8, row bits 9:8}, which is pixel bits 22:18 followed by
pixel bits 9:8, so a link has 128 regions. For example, the hit 0x59657800
(chip 5, column 300, row 700) has the pixel 0x2CB2BC and lies in region
8 x 5 + 4 + 2 = 46.

Mask
~~~~

Each link has a mask table of 16 entries. An entry is free or holds a
pixel. A held entry has an automatic bit, set when the detector added it,
and a count of the hits it removed, which saturates at 65,535. No pixel is
ever held by two entries of one link. A free entry reads as zero, count
included.

A hit is masked when the link is locked as the word is presented, the link's
bit in ``MASK_LINKS`` is set, and the hit's pixel is held by an entry of the
link's table. Headers, ``link_error`` words and the words of an unlocked link
are never masked. The compare comes after the lock and order checks and
before the policer, the late check and the cluster finder. It adds no cycle
to any word, so every rule of Link words acts on the same cycles as without
it. A masked hit:

* is counted in the link's ``MASKED_HITS`` and in its entry's count
* sets the masked flag of the link's open list
* takes no policer token, is neither late nor dropped, starts no truncation
  and is counted in no other counter
* reaches neither the cluster finder nor the map, and is stored nowhere.

A hit that is not masked goes on as in Link words. The stored hits of a list
are therefore a prefix of the unmasked hits that the link sent for its
crossing, and on a clustered link the finder sees only unmasked hits.

A list's masked flag says that the link's mask removed at least one hit of
its crossing. It goes with the list's close into the buffer, like the other
flags, but it does not end the link's part of a fragment and is not shown in
the link word. The fragment names the links instead (see Fragments). A hit
masked in the cycle in which h closes its crossing (see Closes, late hits
and list flags) sets the masked flag of that list or of none, and never that
of another list.

Software sets and frees entries through ``MASK`` (see Monitor registers),
the detector adds entries with the automatic bit set, and writing 1 to bit l
of ``HOT_CLEAR`` frees every automatic entry of link l. Freeing an entry
clears its pixel, its automatic bit and its count. The table is cleared by
reset only. It holds through a disable, the drain and the time the block is
idle, and it is applied only while the link's ``MASK_LINKS`` bit is set.

Occupancy map
~~~~~~~~~~~~~

Every hit that reaches the compare of a locked link and is not masked is
tapped for the map, whatever the link's ``MASK_LINKS`` bit and whatever
happens to the hit afterwards (stored, policed, late, dropped at a full
queue or by the quota, or merged into a cluster). So the map counts what the
link sent, less what the mask removed. Headers, ``link_error`` words and the
words of an unlocked link are not tapped. The map of link l holds for each
region r the number of tapped hits since reset or the link's last
``MAP_CLEAR``, saturating at 2\ :sup:`32` - 1, and ``OCC[l][r]`` reads it.

The map takes a hit every cycle on every link, never holds a link back, and
loses a count only in the one case of Reading the map, below, which
``MAP_MISSED`` counts. Summed over a link's regions, the counts therefore
equal the hits tapped since the last clear less the hits missed since then.

Writing 1 to bit l of ``MAP_CLEAR`` clears link l's map. The clear is exact
at the write. Afterwards the map counts every tapped hit of a word presented
in cycle B of the write or later (see When a change applies), and no hit of
an earlier word, whatever was inside the block at the time. It also restarts
the link's interval counts (see Hot-pixel detection) for the words of cycle B
on. A hit of an earlier word adds to the interval count it found and can
nominate its pixel, even when it is still inside the block at the clear.

Reading the map
   The map has one read port, which the link's taps use first. An OCC read
   waits for a cycle in which the link's taps leave the port free. A hit of
   a region that already has a hit in flight shares that hit's read, so the
   port is normally free within a few cycles. After MapReadWait = 16 cycles
   of waiting the read takes the port, and the hit that needed the port in
   that cycle is not counted in its region. Neither its count nor its
   interval count changes, and the link's ``MAP_MISSED`` counts the hit
   instead. The hit still counts for a candidate of its pixel.

   An OCC read therefore adds at most one to ``MAP_MISSED``, and only when
   the link tapped a hit in each of 16 cycles in a row after the read's
   address was taken. A link that taps a hit in every cycle, with no two
   hits of one region less than 8 cycles apart, keeps the port busy, and
   every OCC read of that link then adds exactly one.

   The value returned includes every counted hit of a word presented 16
   cycles or more before the read's address was taken, and may include
   later ones. A read and a hit of the same region in one cycle can be in
   either order. ``RVALID`` of an OCC read rises at most MapReadWait + 8 =
   24 cycles after its address is taken, when no earlier read response is
   still waiting for ``RREADY``. Responses stay in request order, so reads
   after an OCC read wait for it.

Hot-pixel detection
~~~~~~~~~~~~~~~~~~~

Detection runs on the tapped hits of each link whose ``AUTO_LINKS`` bit is
set, in two steps. The counts of a region pick out a pixel that may be hot,
which is called a nomination, and an exact count of that one pixel over an
interval confirms it. The region counts are only a filter, because they
cannot say which pixel is hot. A busy region can delay the masking of a hot
pixel, but only a pixel's own count puts it in the mask table.

Intervals
   The interval is 2\ :sup:`HOT_INTERVAL` crossings, aligned to NOW. A word
   has the NOW of the cycle in which it is presented (a strobe in that cycle
   counts after it), and a tapped hit's interval number is its NOW shifted
   right by HOT_INTERVAL bits. At HOT_INTERVAL 12, for example, interval 2
   holds the words with NOW from 8192 to 12287.

Nomination
   Each region has an interval count beside its count, stored with the low
   8 bits of the interval number it belongs to. A tapped hit adds one to
   its region's interval count, which first starts again from 0 when the
   stored bits differ from the low 8 bits of the hit's interval number. When
   a hit brings the interval count to HOT_NOMINATE or above, the count
   restarts at 0 and the hit's pixel is nominated, unless a candidate or a
   mask entry of the link already holds it. The nominated pixel takes a free
   candidate, of the 4 that each link has, and is counted in
   ``NOMINATIONS``. When all 4 are held, the nominating hit is counted in
   ``NOMINATIONS_LOST`` instead. A pixel that is not nominated because it is
   held already counts nowhere. A hit sees a candidate taken by the hit of
   the cycle before, so two hits of one pixel in consecutive cycles take one
   candidate at most, unless the second is presented in cycle B of a restart
   (below), which frees the first one's candidate.

   The interval counts run on every tapped hit, whatever the link's
   ``AUTO_LINKS`` bit, and only the nomination needs the bit. An invalid
   row, after reset or ``MAP_CLEAR``, has an interval count of 0.

Confirmation
   A candidate holds its pixel, a count and an end crossing E, which is
   the nominating hit's NOW + 2\ :sup:`HOT_INTERVAL`. The nominating hit
   counts 1, and every later tapped hit of the pixel whose NOW is before E
   adds one, up to 65,535. When NOW reaches E, the candidate is freed. If its
   count is HOT_THRESHOLD or more, its pixel takes the lowest free entry of
   the mask table, with the automatic bit set, and is counted in
   ``HOT_MASKED``. When no entry is free, ``MASK_FULL`` counts it instead.
   When an entry holds the pixel by then, the candidate is freed and
   nothing is counted.

   The confirmation is made within 16 cycles after the strobe that brings
   NOW to E. The new entry applies to every word presented 16 cycles or more
   after that strobe, and to no word presented before it. In between, a hit
   of the pixel can be masked or not, and a nomination can find the
   candidate still held or already freed.

Restart
   A write of HOT_INTERVAL, HOT_NOMINATE or HOT_THRESHOLD restarts the
   candidates of every link, and a write of ``MASK_LINKS`` or
   ``AUTO_LINKS`` restarts those of the links whose bit it changes. A
   restart frees the candidates in cycle B of the write with no
   confirmation and no count. A candidate whose E was reached in the 16
   cycles before B may have been confirmed already. The region counts and
   interval counts are kept.

A disable does not stop detection at once. Candidates whose E is reached
during the drain are confirmed as usual, and every candidate still held is
freed when the data path returns to its reset state at the end of the drain.
Reset frees them too.

When a change applies
~~~~~~~~~~~~~~~~~~~~~

A write to HOT_INTERVAL, HOT_NOMINATE, HOT_THRESHOLD, ``MASK_LINKS``,
``AUTO_LINKS``, ``HOT_CLEAR``, ``MAP_CLEAR`` or ``MASK`` takes effect at the
clock edge that raises its ``BVALID``, and B is the first cycle in which that
``BVALID`` is high. It applies to every link word presented in cycle B or later and to no
word presented before, whatever is inside the block:

* A ``MASK`` write, ``MASK_LINKS`` and ``HOT_CLEAR`` decide whether those
  words are masked, and a ``MASK`` write and ``HOT_CLEAR`` also whether the
  table holds their hits' pixels when a nomination is tested. After a write
  to an entry, its count holds exactly the hits of those words that the
  entry removed.
* ``MAP_CLEAR`` makes the map count those words' hits and none of earlier
  words.
* HOT_INTERVAL, HOT_NOMINATE, HOT_THRESHOLD and ``AUTO_LINKS`` act, with
  their restart, on the taps of those words.

Reads see earlier writes in request order, as everywhere on the register
port. These registers can be written at any time, idle or not.

Example
~~~~~~~

Link 3 runs with its bits set in ``MASK_LINKS`` and ``AUTO_LINKS``, the
detection registers at their reset values (HOT_INTERVAL 12, HOT_NOMINATE 128,
HOT_THRESHOLD 64) and an empty mask table. From NOW = 8192, the start of
interval 2, the pixel 0x2CB2BC (region 46) fires in every 20th crossing, which
is 5 % of them, and no other hit of region 46 comes.

* The pixel's 128th hit, at NOW = 10732, brings the region's interval count
  to 128. The pixel takes a candidate, ``NOMINATIONS`` counts 1, and E is
  10732 + 4096 = 14828.
* The candidate counts the 205 hits from 10732 to 14812. The region's
  interval count restarts at 10732 and reaches 77 by the end of interval 2,
  then 127 at 14812 in interval 3, so there is no second nomination.
* At the strobe that brings NOW to 14828 the count of 205 is above 64. The
  pixel takes entry 0, ``MASK[3][0]`` reads 0xC02CB2BC and ``HOT_MASKED``
  counts 1.
* The next hit, at 14832, comes 40 cycles after that strobe at the nominal
  period and is masked, as is every later one. Each counts in
  ``MASKED_HITS`` and ``MASK_COUNT[3][0]``, and every list that loses one
  has the masked flag. ``OCC[3][46]`` stays at the 332 hits tapped before.

The pixel was masked 6,636 crossings after it started to fire, within two
intervals. A pixel firing in 1 % of crossings gets about 41 hits in its
interval as a candidate, below HOT_THRESHOLD, and is not masked.

Buffer retention and collection
-------------------------------

A crossing c is collected, and its cells freed, once three things hold:

* NOW has reached c + R, where R = LATENCY + WINDOW + LATE_MARGIN is the
  retention
* the crossing is sealed, meaning every link has closed it and its lists are
  in the buffer
* no trigger in flight has it in its window

Crossings are collected in order. ``COLLECT`` reads the oldest crossing not
yet collected (g) and ``SEALED`` the oldest crossing not yet sealed (S).

The buffer holds at most RING_DEPTH crossings, so a link holds words of
crossing c in its queue until c - g < RING_DEPTH. A port stalled for a long
time keeps its trigger's crossings, holds g, and after about RING_DEPTH - R
crossings stops all storage. The queues fill and hits are dropped and
flagged, with ``busy`` rising first (see busy). When the stall ends,
collection and storage resume in order. At full link rate the queues can go
on dropping hits, flagged, until the collector has caught up, because its
splices share the banks with storage. No stall, however long, frees a
crossing that a trigger in flight has in its window.

The lag
~~~~~~~

The age test uses the lag, the number of crossings by which g trails NOW,
with NOW as it stood a cycle before. The block counts the lag from the
strobes and the steps of g and never forms it from the 32-bit values, so it
stays exact past the wrap of NOW, up to its stop. The first condition above
reads lag ≥ R.

The lag stops for good when it reaches 2\ :sup:`32` - 1, which a stall of
about 107 s at one crossing every 10 cycles takes it to. From then until the
next disable or reset:

* the age test always passes, so each crossing is collected as soon as it is
  sealed and no trigger in flight has it in its window
* every trigger is expired (see Commands)

A disable or reset starts the count again.

For example, take a physics port stalled for 60 s at one crossing every 10
cycles, which holds g for 2.4 x 10\ :sup:`9` crossings. A spy trigger taken
10 s into the stall waits for room in the ring, and is pinned and read once
the port has taken its fragment and g has caught up. A spy trigger taken 55 s
into the stall, when the lag has passed 2\ :sup:`31` - 16, is expired. The
lag has not stopped, so triggers taken once g is back within
2\ :sup:`31` - 16 crossings of NOW are handled as before.

Commands
--------

A command is one or two 64-bit beats. ``cmd_tready`` is high while the block
is enabled, out of reset, and fewer than MAX_TRIG triggers are in flight, and
the same rule holds for every beat.

.. list-table:: Command word
   :header-rows: 1

   * - Bits
     - Field
   * - 63:60
     - opcode, 1 = accept, 2 = region-of-interest accept
   * - 59
     - class, 0 = physics, 1 = spy
   * - 58:44
     - ignored
   * - 43:32
     - bcid
   * - 31:0
     - trigger id

An accept is one beat and reads every link. A region-of-interest accept is
the command word followed by a mask beat, and reads only the links named in
the mask. Bit l of the mask beat names link l. The mask beat is always taken
as a mask, whatever it holds, and the mask is erroneous when it is zero or
when any bit at NUM_LINKS or above (up to bit 63) is set. A command word with
a non-zero opcode sent where a mask beat belongs therefore makes the mask
erroneous. A sender must finish a command it has started, because the block
keeps the command word until the mask beat comes.

A command with another opcode is dropped and counted in ``CMD_UNKNOWN``. It
takes no place in trigger order.

A command is taken at the transfer of its last beat: the beat of an accept,
or the mask beat of a region-of-interest accept. Everything below happens at
that transfer, as if the command were one beat taken in that cycle. The
command word of a region-of-interest accept is only kept until then, and is
neither counted nor checked. ``STATUS.CMD_HELD`` is set while it is kept,
from the cycle after its transfer to the cycle of the mask beat's transfer.
So the crossing NOW and the loaded counter that the extension and the expiry
tests use are those of the mask beat's transfer. The stall rule below also
counts the time the command word waited, as given there.

Between the two beats of a region-of-interest accept:

* Only a command adds a trigger, so the number in flight cannot rise between
  the beats, and ``cmd_tready`` is high for the mask beat whenever it was for
  the command word, unless a disable or reset falls between them. A full set
  of triggers in flight therefore holds the command word back, never the mask
  beat.
* A disable keeps the command word. ``cmd_tready`` is low from cycle B as for
  any disable, and the drain runs as usual and does not discard it. The mask
  beat taken after the next enable completes the command, which is then
  taken in that cycle and is always expired, because a BC0 or an ORBIT_LEN
  write while the block is disabled can move the bcid of every crossing.
* ``rst`` discards the command word, and the first beat taken after it is a
  command word.

Every accept, of either kind, is counted in ``ACCEPTS`` and becomes a
trigger, which is in flight from the cycle after its transfer to the cycle
after its fragment's last beat. A region-of-interest accept is also counted
in ``ROI_ACCEPTS``, erroneous mask or not. Its bcid is extended to t, the
latest crossing not after NOW whose bcid equals it. The orbit number of t
is the current orbit, or the previous one if the bcid is above the current
bcid. The window is the WINDOW crossings from t - OFFSET to
t - OFFSET + WINDOW - 1.

A trigger is expired, and its fragment carries the expired flag and no data,
when any of these holds:

* the counter was not loaded when it was taken
* its bcid is not below ORBIT_LEN, or its mask is erroneous (it also carries
  the command-error flag and counts once in ``CMD_ERRORS``)
* it was taken after ``cmd_tready`` had been low for at least
  ORBIT_LEN - LATENCY strobes in a row, so its extension could pick a
  crossing of the next orbit. The count goes on while ENABLE is clear, and
  only ``rst`` and a cycle with ``cmd_tready`` high clear it, so an accept
  held across a disable and the next enable is caught too. For a
  region-of-interest accept the count is the one at the transfer of its
  command word plus every strobe from the cycle of that transfer to the cycle
  before the transfer of its mask beat, whatever ``cmd_tready`` does in
  between
* it is a region-of-interest accept whose command word was kept through any
  cycle in which the block was disabled
* its window's first crossing was collected, or is before e, at its
  transfer
* the lag in the cycle after its transfer is 2\ :sup:`31` - 16 or more, or
  the lag has stopped (see Buffer retention and collection). That lag is NOW
  at the transfer less g as it stands right after it. Such a window could lie
  half the crossing range or more from g, where crossing comparisons alias.

The test against collection is made at the transfer, in the same place and
cycle as the collector's decision, so a trigger whose window starts at or
before the crossing being collected in the cycle of its transfer is expired.
From its transfer until its window is pinned, a trigger that passed the test
keeps the collector off its first crossing. A trigger whose first crossing f
satisfies f + R > NOW at its transfer is therefore never expired by
collection, with the one exception below.

Triggers pin their windows in trigger order. A trigger is admitted, and pins
its window, as soon as the older ones have pinned theirs and its window's
last crossing is less than g + RING_DEPTH, so that the window fits in the
buffer. While the oldest trigger not yet admitted waits for room, the
collector may pass the first crossing f of a younger trigger, because the
wait ends only when g moves on, and that trigger is expired when it is
admitted. This is the exception above. It needs an older trigger whose window
ends at or after f + RING_DEPTH. For a trigger with f + R > NOW at its
transfer, that takes a WINDOW of at least OFFSET + 10 and an older accept
that came at most WINDOW - OFFSET - 10 crossings after its own crossing t.

Every expired trigger is counted in ``EXPIRED``.

Two triggers may share crossings, and each gets every hit of its window on
the links it reads, whatever links the other reads. A region-of-interest
trigger pins its whole window on every link, as any trigger does, and its
expiry, its place in trigger order, busy and the spy share are as for an
accept. The
order in which their fragments are built is free across the two ports, and
each port keeps its own order (see Fragments).

Window-complete and readout time
--------------------------------

A trigger's window is complete when its last crossing is sealed. In port
terms, this is no later than the first strobe at which NOW - LATE_MARGIN
passes the window's last crossing, plus the time for the link queues to
deliver their closes, which takes longer on a clustered link (see
Clustering). For measurement, the readout time of a trigger is the
number of cycles from the later of its accept's transfer and that strobe to
the transfer of its fragment's last beat. With LATENCY above LATE_MARGIN +
WINDOW, which every consistent configuration of the shipped tests has, the
accept comes later, so the readout time runs from the accept.

Fragments
---------

Each trigger gives exactly one fragment, on the physics port for a physics
trigger and on the spy port for a spy trigger. Each port carries its
fragments in trigger order. A fragment is a sequence of 32-bit words. Four
header words come first, and then for each link from 0 to NUM_LINKS - 1 one
link word followed by that link's hits. A fragment with uncorrectable bank
errors can end with filler words and an error trailer (see Bank errors). An
expired fragment is the header words only.

The fragment of a region-of-interest accept has a fifth header word, the
mask word, and then holds the link words and hits of the links in its mask
only, still in link order. Its mask word holds the mask's bits NUM_LINKS - 1
to 0, with the bits above zero. When the mask is erroneous, the fragment is
the five header words with the command-error and expired flags, and the mask
word holds bits NUM_LINKS - 1 to 0 of the mask beat as taken, which can be
zero. A region-of-interest accept whose mask names every link gives the same
fragment as an accept, apart from the flag and the mask word.

For example, on 16 links the beats 0x2000_00AB_0000_0007 and
0x0000_0000_0000_0012 are a physics region-of-interest accept of bcid 0xAB,
trigger id 7, for links 1 and 4. Its fragment is header words 0 to 3 with
bit 23 of word 0 set, the mask word 0x00000012, the link word of link 1 and
its hits, and the link word of link 4 and its hits. Had the mask beat been
0x0000_0000_0001_0012, the mask would be erroneous and the fragment would be
the five header words with the mask word 0x00000012.

When any link whose part the fragment carries is clustered (see
Clustering), bit 24 of header word 0 is set and a cluster mask word follows
header word 3, after the mask word when there is one. It holds bits
NUM_LINKS - 1 to 0 of ``CLUSTER_ENABLE`` as in force, with the bits above
zero, and tells a reader which parts hold cluster words. Header word 3 still
counts the words of the link parts and filler words only. An expired
fragment carries no part, so it has bit 24 clear and no cluster mask word.
For example, with ``CLUSTER_ENABLE`` at 0x0010 the region-of-interest accept
above gives header word 0 with bits 23 and 24 set, header words 1 to 3, the
mask word 0x00000012, the cluster mask word 0x00000010, and then the parts
of links 1 and 4, with link 4's part in cluster words. With
``CLUSTER_ENABLE`` at 0x0005 neither link is clustered, so bit 24 is clear
and the cluster mask word is left out.

When any list of the window on a link whose part the fragment carries has
the masked flag (see Mask), bit 25 of header word 0 is set and a
masked-links word follows the other extra header words, after the mask word
and the cluster mask word when they are there. Its bit l is set for each
such link, and its bits at NUM_LINKS and above are zero. A link's bit is set
even when its part ends before the masked list. Header word 3 does not count
the masked-links word, and an expired fragment carries no part, so it has
bit 25 clear and no masked-links word. For the part of a link whose bit is
set, with no late, error or lost flag in its lists, stored + dropped +
masked equals the hits the link sent in the window, where masked counts the
hits that the mask removed from the window's lists. For every other part
without those flags, stored + dropped equals the hits sent, as before. On a
clustered link the rule of Stored and dropped words applies to the unmasked
hits.

For example, take a physics accept of trigger 812 at bcid 1907 on 16
links, with WINDOW 3, OFFSET 1 and no link clustered. Link 5 holds the pixel
of hit P in entry 2 of its mask table, has its ``MASK_LINKS`` bit set, and
sends the hits A, P and B in crossing 1906 and nothing in 1907 and 1908. The
fragment starts with header word 0xA2013773, which has bit 25 set, then
header words 1 to 3 and the masked-links word 0x00000020. Link 5's part is
the link word 0x50000002 followed by A and B, and stored 2 + dropped 0 +
masked 1 equals the 3 hits sent. ``MASKED_HITS`` of link 5 and
``MASK_COUNT[5][2]`` each count 1. Had the region-of-interest accept above
been taken with ``CLUSTER_ENABLE`` at 0x0010 and a hit of link 4 masked in
its window, header word 0 would have bits 23, 24 and 25 set, and the mask
word 0x00000012, the cluster mask word 0x00000010 and the masked-links word
0x00000010 would follow header word 3 in that order.

.. list-table:: Header word 0
   :header-rows: 1

   * - Bits
     - Field
   * - 31:28
     - 0xA
   * - 27:26
     - zero
   * - 25
     - masked (a masked-links word follows, see above)
   * - 24
     - clustered (a cluster mask word follows, see below)
   * - 23
     - region of interest (a mask word follows header word 3)
   * - 22
     - command error
   * - 21
     - expired
   * - 20
     - class (0 physics, 1 spy)
   * - 19:16
     - OFFSET
   * - 15:12
     - WINDOW
   * - 11:0
     - bcid of t

Header word 1 is the trigger id. Header word 2 is the orbit number of t.
Header word 3 holds the number of hit and filler words in the fragment in
bits 15:0 and NUM_LINKS in bits 23:16, with bits 31:24 zero. In a
region-of-interest fragment the hit count covers the links in the mask only. The window, offset and bcid
are the values in force when the trigger was accepted. When the counter was
not loaded, or the bcid is not below ORBIT_LEN, the bcid field carries the
accept's bcid and the orbit word is zero.

.. list-table:: Link word
   :header-rows: 1

   * - Bits
     - Field
   * - 31:28
     - link number
   * - 27
     - lost
   * - 26
     - error
   * - 25
     - late
   * - 24
     - truncated
   * - 23
     - data error (see Bank errors)
   * - 22:12
     - dropped count
   * - 11:0
     - stored count, the number of words that follow

The hits of a link are its lists' stored hits in window order (first crossing
first) and, within a crossing, in arrival order. So that they are always a
prefix of the unmasked hits that the link sent in the window, a link's part
ends after the first of its lists that carries any flag other than masked.
The stored counts of the lists after it are added to the dropped count. A link's part also ends at 4095
hits, with the rest added to the dropped count. On a clustered link the
counts count words (see Clustering), and the part ends instead after the last
list whose words all fit in 4095, with the later lists added to the dropped
count. We cut at a list there because the matcher knows only the lists'
counts when it makes the link word, and a cut inside a list could separate a
cluster's two words. The link word's dropped
count is the sum of its lists' dropped counts and these additions, saturating
at 2047. Its flags are the OR of its lists' flags, and truncated is also set
when anything was added this way. The masked flag is shown in the
masked-links word, not in the link word.

For example, a window of three crossings in which link 4 sent 3, 2 and 5 hits,
and the second list lost one hit to the quota, gives link word
``{link 4, truncated, dropped 1 + 5 = 6, count 3 + 1 = 4}`` followed by the
three hits of the first crossing and the first hit of the second.

Packing
~~~~~~~

Two words make a 64-bit beat, the earlier word in bits 31:0. ``tkeep`` is
0xFF on every beat except a last beat that holds one word, where it is 0x0F.
``tlast`` marks the fragment's last beat. While ``tvalid`` is high and
``tready`` low, the beat stays unchanged. A stall on one port stalls only that
port in the short term.

Bank errors
-----------

Every hit and every pointer that a bank keeps in RAM is stored with check
bits. A single flipped bit is corrected where the bank reads it, and the
fragment is then the same as without the error. Two flipped bits are detected
and change the fragment as given below. Every detection is counted (see
Counters) and the first one is held in ``ECC_CAPTURE``. Nothing is written
back, so a cell with an error reports it again at every read. The other RAMs
of the block (ingress queues, crossing directory and the matcher's tables and
hit RAMs) are not protected, and an error in them is neither corrected nor
reported.

Codes
~~~~~

Both codes are Hsiao codes with the data bits in place and the check bits
above them. Check bit j is the XOR of the data bits whose column has bit j
set, the column of check bit j itself is 1 << j, and the syndrome of a word
is its stored check bits XOR the check bits computed from its data bits.

.. list-table::
   :header-rows: 1

   * - RAM
     - Word
     - Columns of data bits 0, 1, 2, ...
   * - Data
     - 39 bits: 31:0 the hit, 32 + j check bit j (j = 0 to 6)
     - 0x07, 0x0B, 0x0D, 0x0E, 0x13, 0x15, 0x16, 0x19, 0x1A, 0x1C, 0x23,
       0x25, 0x26, 0x29, 0x2A, 0x2C, 0x31, 0x32, 0x34, 0x38, 0x43, 0x45,
       0x46, 0x49, 0x4A, 0x4C, 0x51, 0x52, 0x54, 0x58, 0x61, 0x62 (the 32
       smallest 7-bit values of weight 3)
   * - Pointer
     - 16 bits: 10:0 the next cell, 11 + j check bit j (j = 0 to 4)
     - 0x07, 0x0B, 0x0D, 0x0E, 0x13, 0x15, 0x16, 0x19, 0x1A, 0x1C, 0x1F

A zero syndrome is clean. A syndrome equal to the column of one bit is a
corrected error in that bit (a check bit included). Any other syndrome is
uncorrectable. For example, the hit 0x00000001 is stored with check bits
0x07, and a read of it with bits 0 and 1 flipped has the syndrome
0x07 XOR 0x0B = 0x0C, which is uncorrectable.

A bank writes the data RAM once for every stored hit, and the pointer RAM for
every hit appended behind another in its list, for every close of a non-empty
list (the last cell's link points at itself) and for every list returned to
the free list. It reads both RAMs when the matcher walks a list and the
pointer RAM when it takes a free cell.

Fragments with bank errors
~~~~~~~~~~~~~~~~~~~~~~~~~~

Below, the part of link l is the one given by Fragments: its link word and
the words that follow it, taken in order from the link's lists. A word's
place is its position among those words, counting from 0, and an error is
early when it is found in the cell of a word at place 0 to 47 and late
otherwise. A pointer error is one found in the link of a cell that is not the
last cell the fragment takes from its list. An error in the link of that last
cell is counted and changes nothing.

Uncorrectable hit
   The hit is delivered as read. When it is early, the link word's data-error
   flag is set.

Uncorrectable pointer, early
   The part ends after the hit of that cell, which is delivered. The link
   word's stored count is the number of words that follow it. The hits left
   out, those the fragment would have taken from the rest of that list and
   from the link's later lists, are added to the dropped count, and the
   truncated and data-error flags are set. So that the fragment keeps its
   length, as many filler words (``0xFFFFFFFF``) as hits were left out follow
   the last link's part.

Uncorrectable pointer, late
   The link word is not changed. The words that the fragment would have taken
   from that list after the cell are filler words in place, and the link's
   later lists are delivered as usual.

Error trailer
   A fragment in which any link had an uncorrectable hit or pointer that the
   rules above act on ends with one more word, after the filler words: bits
   31:28 are 0xE, bits 27:16 zero, and bit l of bits 15:0 is set for every
   such link l, early or late.

Only errors in cells that the fragment delivers, or in the link that ends an
early part, act on it. An error in a cell that is left out or replaced by
filler has no effect on the fragment. Header word 3 counts filler words as
hit words and does not count the trailer. An expired fragment has no
trailer. Without uncorrectable errors a fragment is exactly as given by
Fragments.

On a clustered link a cluster's two words are early or late together, by
the place of the origin word, and a pointer error never separates them:

* An early uncorrectable pointer in the cell of an origin word ends the part
  before that word. The origin word is left out with the rest.
* A late uncorrectable pointer in the cell of an origin word makes that word
  a filler word in place as well.
* An error in the cell of a size word acts as in any other cell, and the
  part keeps the whole cluster.

The matcher frames each list from its first word. A word right after an
origin word is that origin's size word, whatever it holds. Any other word is
an origin word when its bits 8:0 are all ones, as corrected, or as read when
the word is uncorrectable, and a hit otherwise. A double error in bits 8:0
of an origin word or a hit therefore changes how the rest of that list is
framed (see Limits of the specification).

So a late error shows only in the trailer and, for a pointer, in the filler
words. The link word has left by the time a late error can be found, and
the block does not hold a part longer than its first 48 words. Note that the
filler word is also a legal hit (chip 15, column 511, row 1023, time over
threshold 15, flags 31), so software must take the filler words of a link
from the trailer's mask and the rules above, not from their value.

The data-error flag takes bit 23 of the link word, which was the top bit of
the dropped count, so that count is now 11 bits wide and saturates at 2047.
Header word 0 is unchanged, because it leaves before any list is read, and
software finds the trailer as a word left over after the last link's part.

For example, link 2 has lists of 5 and 100 hits in a window of two crossings,
and the pointer in the link of the fourth cell of the first list (place 3)
is uncorrectable. The link word is {link 2, data error, truncated, dropped
1 + 100 = 101, count 4}, followed by the first four hits. After the last
link's part come 101 filler words, then the trailer 0xE0000004. Had the
error been in the link of the cell at index 70 of the second list instead
(place 75), the link word would be unchanged with count 105, the second
list's hits 71 to 99 would be 29 filler words in place, and the trailer
would follow the last link's part.

A link word leaves the block only after the cells of its first 48 words
(all of them, when the part is shorter, and 49 on a clustered link when the
word at place 47 is an origin word) have been read, or the part has
stopped at an early pointer error. Without errors this is the only change
seen at the ports, and it delays a link's part by at most the time the
banks take to read those cells.

Free cells and retired cells
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bank never hands out a cell whose place in the free list it learned from a
pointer with an uncorrectable error, nor a cell whose own link it read as
uncorrectable. When a pop finds an uncorrectable link, the bank retires the
popped cell and every cell chained in its free list in the cycle the
outcome is known, including every list spliced in up to that cycle. Cells
never used since the data path last reset are not in the chain and are not
retired, and a splice in that same cycle starts the new free list. A retired cell stores no hit until the data path
next resets, at the end of a drain or at reset, which returns every retired
cell. ``RETIRED_CELLS[b]`` reads the count of bank b. For every bank,
free + allocated + in flight + retired cells equal 2048 at all times, and
once traffic stops after a drain every cell is free.

While cells are retired the bank has fewer to give. A hit that then finds no
free cell is dropped and counted in ``QUOTA_DROPS``, like any hit that the
buffer quota refuses, and its list is truncated. ``USED_CELLS`` does not count
retired cells.

Error injection
~~~~~~~~~~~~~~~

Software can make the next write of one RAM of one bank store one or two
flipped bits (see ``ECC_INJECT``). The flip is applied to the whole stored
word, check bits included, so bit positions 0 to 38 of a data word and 0 to
15 of a pointer word can be chosen. A write to ECC_INJECT takes effect at the
clock edge that raises its BVALID, with B defined as in Enable and the
disable drain. An arm applies to the first write to that RAM of that bank in
cycle B + 1 or later, and to no other write. A cancel (a write with ARM 0)
stops it for writes in cycle B + 1 or later. ARM reads 1 from B until the
injection is used or cancelled, and reads 0 at most two cycles after the
write that used it. A second arm whose write is taken in those two cycles
can get either SLVERR or OKAY, and with OKAY it arms a new injection.
A drain does not cancel or repeat an injection: the write that uses it is
the only one, even when it falls in the last cycles before the data path
resets.

A pending injection is kept while the block is idle and through a drain, and
it waits for the bank's next write however long that takes. Reset clears it.
One injection can be pending in the block at a time.

busy
----

``busy`` is high while any of these holds:

* triggers in flight reach TRIG_BUSY_LEVEL
* used cells (``USED_CELLS``) reach BUF_BUSY_LEVEL
* a trigger's pin holds g while g + R is before NOW, which means that a
  stalled port is holding the buffer past its retention

While ``STATUS.IDLE`` is set, ``busy`` is low whatever TRIG_BUSY_LEVEL and
BUF_BUSY_LEVEL hold, except in the first such cycle after a drain, which can
still show the state of the cycle before.

Registers
---------

The registers are 32 bits wide at 4-byte aligned addresses, and the low two
address bits are ignored. A write with any of its four strobes clear gets
SLVERR. Reserved bits read 0. A write that sets a bit outside the register's
fields, or an out-of-range value, gets SLVERR. A read or write of an unmapped
address gets SLVERR, and a read returns 0 with it. Writes to read-only
registers get SLVERR. Geometry registers can be written only while
``STATUS.IDLE`` is set, and a write at any other time gets SLVERR. A write
that gets SLVERR changes nothing at all, so a refused CTRL write with
COUNTER_CLEAR set clears no counter. Responses come in request order. A read
samples its register in the cycle after its address is taken, or in the first
cycle in which the read before it has RVALID high when that comes later, so
it can see a write taken after its own address. Its RVALID rises three
cycles after its address is taken, or two cycles after the response of the
read before it is taken, when that comes later.
``MASK`` writes and the reads of ``MASK``, ``MASK_COUNT`` and ``OCC`` take
longer (see Monitor registers).
When a write and a read meet in one cycle, the order between them is free,
and the read sees the register either before or after the write.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and range
   * - 0x000
     - ID
     - RO
     - 0x414B5401
     - Block identifier
   * - 0x004
     - BUILD
     - RO
     - build
     - 7:0 NUM_LINKS, 15:8 MAX_TRIG, 31:16 RING_DEPTH
   * - 0x008
     - CTRL
     - RW
     - 0
     - 0 ENABLE. 1 COUNTER_CLEAR, write 1 to clear every counter, reads 0
   * - 0x00C
     - RESYNC
     - WO
     - 0
     - Bit l unlocks link l. Reads 0
   * - 0x010
     - STATUS
     - RO
     - 0x1
     - 0 IDLE, 1 LOADED, 2 BUSY, 3 DRAINING, 4 CMD_HELD
   * - 0x014
     - LOCKED
     - RO
     - 0
     - Bit l set while link l is locked
   * - 0x018
     - BCID
     - RO
     - 0
     - Current bcid
   * - 0x01C
     - ORBIT
     - RO
     - 0
     - Current orbit number
   * - 0x020
     - NOW
     - RO
     - 0
     - Linear crossing count
   * - 0x024
     - HORIZON
     - RO
     - 0
     - h
   * - 0x028
     - SEALED
     - RO
     - 0
     - S
   * - 0x02C
     - COLLECT
     - RO
     - 0
     - g
   * - 0x030
     - USED_CELLS
     - RO
     - 0
     - Cells holding hits
   * - 0x034
     - IN_FLIGHT
     - RO
     - 0
     - Triggers in flight
   * - 0x038
     - ENABLE_XING
     - RO
     - 0
     - e
   * - 0x040
     - ORBIT_LEN
     - geometry
     - 3564
     - 1 to 4095
   * - 0x044
     - LATENCY
     - geometry
     - 400
     - 1 to 4095
   * - 0x048
     - WINDOW
     - geometry
     - 0x103
     - 3:0 WINDOW, 1 to 15. 11:8 OFFSET, 0 to 15
   * - 0x04C
     - LATE_MARGIN
     - geometry
     - 16
     - 0 to 24
   * - 0x050
     - SPY_WEIGHT
     - RW
     - 2
     - 0 to 16, spy share in sixteenths, in force from cycle B + 1 of its
       write
   * - 0x054
     - POLICE_RATE
     - RW
     - 256
     - 0 to 256, tokens per cycle in 1/256
   * - 0x058
     - POLICE_BURST
     - RW
     - 64
     - 1 to 4095 tokens
   * - 0x05C
     - TRIG_BUSY_LEVEL
     - RW
     - MAX_TRIG
     - 0 to MAX_TRIG
   * - 0x060
     - BUF_BUSY_LEVEL
     - RW
     - 1536 x NUM_LINKS
     - 0 to 2048 x NUM_LINKS
   * - 0x064
     - ECC_INJECT
     - RW, self-clearing
     - 0
     - See Error registers
   * - 0x068
     - ECC_CAPTURE
     - RO, W1C (VALID)
     - 0
     - See Error registers
   * - 0x06C
     - CLUSTER_ENABLE
     - geometry
     - 0
     - Bits NUM_LINKS - 1 to 0. Bit l clusters link l (see Clustering)
   * - 0x080 + 4l
     - LINK_RESERVE[l]
     - geometry
     - 1024
     - 0 to 32768, cells over all banks
   * - 0x0C0 + 4l
     - LINK_CAP[l]
     - geometry
     - 4096
     - 0 to 32768, cells over all banks
   * - 0x100 + 4k
     - global counter k
     - RO
     - 0
     - See below
   * - 0x200 + 32l + 4k
     - link l counter k
     - RO
     - 0
     - See below
   * - 0x400 + 32b + 4k
     - bank b counter k, k = 0 to 3
     - RO
     - 0
     - See below
   * - 0x410 + 32b
     - RETIRED_CELLS[b]
     - RO
     - 0
     - 0 to 2048, cells retired in bank b (see Free cells and retired cells)
   * - 0x600 + 32l + 4k
     - link l cluster counter k, k = 0 to 2
     - RO
     - 0
     - See below
   * - 0x800 + 32l + 4k
     - link l monitor counter k, k = 0 to 5
     - RO
     - 0
     - See below
   * - 0xF00
     - HOT_INTERVAL
     - RW
     - 12
     - 4:0, 8 to 20. The interval is 2\ :sup:`HOT_INTERVAL` crossings
   * - 0xF04
     - HOT_NOMINATE
     - RW
     - 128
     - 15:0, 1 to 65535. Region hits in an interval that nominate a pixel
   * - 0xF08
     - HOT_THRESHOLD
     - RW
     - 64
     - 15:0, 1 to 65535. Candidate hits that confirm a pixel
   * - 0xF0C
     - MASK_LINKS
     - RW
     - 0
     - Bits NUM_LINKS - 1 to 0. Bit l applies link l's mask table
   * - 0xF10
     - AUTO_LINKS
     - RW
     - 0
     - Bits NUM_LINKS - 1 to 0. Bit l runs hot-pixel detection on link l
   * - 0xF14
     - HOT_CLEAR
     - WO
     - 0
     - Bits NUM_LINKS - 1 to 0. Bit l frees every automatic mask entry of
       link l. Reads 0
   * - 0xF18
     - MAP_CLEAR
     - WO
     - 0
     - Bits NUM_LINKS - 1 to 0. Bit l clears link l's occupancy map. Reads 0
   * - 0x1000 + 128l + 8k
     - MASK[l][k], k = 0 to 15
     - RW
     - 0
     - See Monitor registers
   * - 0x1004 + 128l + 8k
     - MASK_COUNT[l][k], k = 0 to 15
     - RO
     - 0
     - 15:0, hits removed by the entry, saturating at 65535
   * - 0x8000 + 512l + 4r
     - OCC[l][r], r = 0 to 127
     - RO
     - 0
     - Tapped hits of region r since reset or the link's last MAP_CLEAR,
       saturating at 2\ :sup:`32` - 1

The LINK_RESERVE and LINK_CAP words of links at or above NUM_LINKS are
unmapped.

LATE_MARGIN is limited to 24 because a lane at full rate must hold
LATE_MARGIN + 1 crossings of hits in its queue (see Queue overflow) while a
silent link holds h back.

Setting ENABLE while IDLE checks the geometry as a set. When any of these
holds, the write gets SLVERR and the block stays disabled:

* OFFSET >= WINDOW
* LATENCY < WINDOW
* LATENCY + WINDOW + LATE_MARGIN > RING_DEPTH - 8
* ORBIT_LEN <= LATENCY + WINDOW + LATE_MARGIN
* the sum of LINK_RESERVE over the build's links is above 2048 x NUM_LINKS.

Writing ENABLE = 1 while DRAINING gets SLVERR. Writing ENABLE = 1 while
already enabled, or 0 while idle, is accepted and changes nothing.

Error registers
~~~~~~~~~~~~~~~

Bank numbers b run from 0 to NUM_LINKS - 1. The blocks of banks at or above
NUM_LINKS, and the words 0x414 + 32b to 0x41C + 32b, are unmapped. ECC_INJECT and
ECC_CAPTURE can be written at any time, idle or not.

.. list-table:: ECC_INJECT (0x064)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 5:0
     - BIT0
     - Bit to flip, 0 to 38 in the data RAM, 0 to 15 in the pointer RAM
   * - 13:8
     - BIT1
     - Second bit to flip when DOUBLE is set, in the same range, not BIT0
   * - 16
     - DOUBLE
     - Flip BIT1 as well
   * - 20
     - RAM
     - 0 data RAM, 1 pointer RAM
   * - 27:24
     - BANK
     - Bank, below NUM_LINKS
   * - 31
     - ARM
     - Write 1 to arm, 0 to cancel. Reads 1 while an injection is pending

A write gets SLVERR and changes nothing when BANK, BIT0 or, with DOUBLE
set, BIT1 is out of its range, or when DOUBLE is set and BIT1 equals BIT0,
whatever its ARM bit. A write with ARM 1 also gets SLVERR and changes
nothing while ARM reads 1. A write with ARM 0 and fields in range is
accepted at any time and cancels a pending injection. The other fields read back as last written, and
ARM clears itself once the injection is used (see Error injection).

.. list-table:: ECC_CAPTURE (0x068)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 6:0
     - SYNDROME
     - Syndrome, 7 bits for the data RAM, bits 4:0 for the pointer RAM
   * - 18:8
     - CELL
     - Cell read. For a pointer, the cell whose link was read
   * - 23:20
     - BANK
     - Bank
   * - 24
     - RAM
     - 0 data RAM, 1 pointer RAM
   * - 25
     - UNCORRECTABLE
     - 1 when the error was uncorrectable, 0 when it was corrected
   * - 31
     - VALID
     - Set when the fields hold an error. Write 1 to clear

ECC_CAPTURE takes the first error detected while VALID is clear, corrected
or not, and holds it until software writes 1 to VALID. The clear sets every field
to 0. When several are
detected in one cycle, the lowest bank wins and, within a bank, the data RAM.
A read shows the errors detected up to two cycles before it samples the
register. The clear takes effect at the clock edge that
raises its BVALID, and an error that would be captured at that same edge is captured after the
clear, so VALID reads 1 with that error. An error detected while VALID is
set is only counted. A write that sets any bit other than VALID gets SLVERR, and a write
of 0 is accepted and changes nothing. Neither COUNTER_CLEAR nor a drain
clears ECC_CAPTURE. Reset does.

Monitor registers
~~~~~~~~~~~~~~~~~

Link numbers l run from 0 to NUM_LINKS - 1, and the blocks of ``MASK``,
``MASK_COUNT``, ``OCC`` and the monitor counters of links at or above
NUM_LINKS are unmapped. The rules of Registers hold for every word here, and
the write rules of When a change applies give the cycle from which a write
acts.

.. list-table:: MASK[l][k] (0x1000 + 128l + 8k)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31
     - VALID
     - Reads 1 while the entry holds a pixel. Write 1 to set the entry to
       PIXEL, 0 to free it
   * - 30
     - AUTOMATIC
     - Reads 1 for an entry that the detector added. Read-only, and ignored
       on a write
   * - 29:23
     - 
     - Zero. A write that sets any of them gets SLVERR
   * - 22:0
     - PIXEL
     - The pixel (see Pixels and regions). Must be 0 in a write with VALID 0

A write with VALID 1 sets the entry to PIXEL, clears its automatic bit and
clears its count. Writing the pixel that the entry already holds is accepted
and does the same. A write with VALID 1 whose pixel another entry of the
link holds gets SLVERR and changes nothing. That test is made against the
table as it stands when the write takes effect, so an automatic entry added
a cycle earlier makes the write fail. A write with VALID 0 frees the entry
and clears its count, and with any PIXEL bit set it gets SLVERR.

A software write wins against the detector. When a confirmation would take
the entry that a write sets in the same cycle, it takes the next free entry,
in that cycle or a later one, or counts in ``MASK_FULL`` when there is none.
A confirmation whose pixel the write sets is dropped and counts nowhere, as
for a pixel held already. An entry added by a confirmation in cycle B of a
``HOT_CLEAR`` write may be freed by it or kept.

``MASK_COUNT[l][k]`` (0x1004 + 128l + 8k) holds the hits that entry k of
link l removed since it was last set, in bits 15:0, saturating at 65,535.

The responses of the monitor registers come later than others. ``BVALID`` of
a ``MASK`` write rises at most 8 cycles after both its address and its data
are taken, and ``RVALID`` of a ``MASK`` or ``MASK_COUNT`` read at most 8
cycles after its address is taken, when no earlier response is still
waiting. An OCC read takes up to 24 cycles (see Reading the map). The other
registers of this section answer as in Registers.

An entry's count and the map show every hit of a word presented 16 cycles or
more before a read's address is taken. The monitor counters show those hits
too, and they and ``MASK`` show every confirmation due at a strobe 32
cycles or more before it.

Counters
~~~~~~~~

Counters are 32 bits and saturate at 0xFFFFFFFF. COUNTER_CLEAR sets every
counter to 0.

The events of ACCEPTS, ROI_ACCEPTS and CMD_UNKNOWN are command transfers,
those of FRAGMENTS_PHYS and FRAGMENTS_SPY the transfers of last beats, and
those of ORBIT_ERRORS strobes. CMD_ERRORS counts a command two cycles after
its transfer. A read shows these events up to three cycles before it samples
the counter. A clear takes away the events up to cycle B - 2 of its CTRL
write and counts those from cycle B - 1 on, so no event is lost. For the
other counters, the cycles at which a clear or a read meets their events
are not given.

The counts of one command are not made in one cycle. EXPIRED counts it when
the trigger is found expired, which can be as late as its admission. A clear
or a read between the counts sees some of a command's counts and not the
others. For example, a clear whose cycle B - 3 holds the transfer of an
accept with an erroneous mask takes away its ACCEPTS count and keeps its
CMD_ERRORS count.

.. list-table:: Global counters (0x100 + 4k)
   :header-rows: 1

   * - k
     - Name
     - Counts
   * - 0
     - ACCEPTS
     - Accepts taken, of either kind
   * - 1
     - FRAGMENTS_PHYS
     - Physics fragments sent (last beat transferred)
   * - 2
     - FRAGMENTS_SPY
     - Spy fragments sent
   * - 3
     - EXPIRED
     - Expired triggers
   * - 4
     - CMD_ERRORS
     - Accepts with bcid not below ORBIT_LEN or an erroneous mask
   * - 5
     - CMD_UNKNOWN
     - Commands with an unknown opcode
   * - 6
     - ORBIT_ERRORS
     - BC0 not at the orbit wrap
   * - 7
     - ROI_ACCEPTS
     - Region-of-interest accepts taken

.. list-table:: Per-link counters (0x200 + 32l + 4k)
   :header-rows: 1

   * - k
     - Name
     - Counts
   * - 0
     - HITS_STORED
     - Hits stored in the buffer
   * - 1
     - QUOTA_DROPS
     - Hits dropped by the buffer quota
   * - 2
     - POLICE_DROPS
     - Hits dropped by the policer
   * - 3
     - OVERFLOW_DROPS
     - Hits dropped at a full queue
   * - 4
     - LATE_HITS
     - Hits of a crossing already closed
   * - 5
     - ERRORS
     - Words with link_error set, and order errors
   * - 6
     - UNLOCKED_DROPS
     - Words dropped while unlocked

The words 0x21C + 32l, and the blocks of links at or above NUM_LINKS, are
unmapped.

.. list-table:: Cluster counters (0x600 + 32l + 4k)
   :header-rows: 1

   * - k
     - Name
     - Counts
   * - 0
     - CLUSTERS_SENT
     - Clusters of one pixel or more that left link l's finder
   * - 1
     - SPLITS_FULL
     - Open clusters pushed out by a new cluster while four were held
   * - 2
     - SPLITS_SIZE
     - Clusters that reached 63 pixels

The words 0x60C + 32l to 0x61C + 32l, and the blocks of links at or above
NUM_LINKS, are unmapped. A link that is not clustered counts nothing in its
cluster counters.

.. list-table:: Monitor counters (0x800 + 32l + 4k)
   :header-rows: 1

   * - k
     - Name
     - Counts
   * - 0
     - MASKED_HITS
     - Hits removed by link l's mask
   * - 1
     - NOMINATIONS
     - Nominations that took a candidate
   * - 2
     - NOMINATIONS_LOST
     - Nominations that found all four candidates held
   * - 3
     - HOT_MASKED
     - Confirmed pixels added to the mask table
   * - 4
     - MASK_FULL
     - Confirmed pixels that found the mask table full
   * - 5
     - MAP_MISSED
     - Tapped hits left out of the map by an OCC read

The words 0x818 + 32l and 0x81C + 32l, and the blocks of links at or above
NUM_LINKS, are unmapped. COUNTER_CLEAR clears the monitor counters like
every other counter. It does not change the entries' counts or the maps,
which only reset, a write to the entry and ``MAP_CLEAR`` clear.

.. list-table:: Bank counters (0x400 + 32b + 4k)
   :header-rows: 1

   * - k
     - Name
     - Counts
   * - 0
     - DATA_CORRECTED
     - Hits read with a corrected error
   * - 1
     - DATA_UNCORRECTABLE
     - Hits read with an uncorrectable error
   * - 2
     - POINTER_CORRECTED
     - Pointers read with a corrected error
   * - 3
     - POINTER_UNCORRECTABLE
     - Pointers read with an uncorrectable error

The bank counters count reads, not cells, so a cell read by two triggers
counts twice. A read made from a pointer that had just failed its check is
not counted, and a free-list pointer is read once, when its cell is taken.
After an early pointer error the matcher may or may not have read the lists
that the part leaves out, depending on timing, so their errors may or may not
be counted. RETIRED_CELLS is a level and not a counter, so COUNTER_CLEAR does
not change it.

Not every value here is fixed by the traffic alone. The fragments are exact
once it is known which stored word holds which flipped bits. An injection
armed while the block is idle lands on the first write to that RAM of that
bank after enable, which is the bank's first stored hit for the data RAM and
its first link written (an append behind a hit, or the close of a non-empty
list) for the pointer RAM, so a test that sends one link's hits into one
bank knows the word. Once several lists are written and freed, which write
comes next depends on cycle timing. The data counters are exact for reads
of a known word. The pointer counters of pops, RETIRED_CELLS (at most the
cells chained in the free list, plus the popped cell) and ECC_CAPTURE when
more than one bad word is read in the run depend on the order in which
cells are popped and read, and are bounds for a model rather than exact
values.

Enable and the disable drain
----------------------------

The block leaves reset idle. Software writes the geometry, then sets
``CTRL.ENABLE``. A CTRL write takes effect at the clock edge that raises its
BVALID. Below, B is the first cycle in which BVALID is high for that write.

The enable crossing e is NOW + 1, with NOW as it stands in the cycle in which
both the address and the data of the write have been taken (the later of the
two handshakes). BVALID normally rises two cycles after that cycle. It rises
later when the write is held, by the consistency check right after a
geometry write or by an earlier write response not yet taken, and e does not
depend on that. For example, with NOW = 623 in the handshake cycle and a
strobe in that same cycle, e is 624.

After an enable, link words and commands are taken from cycle B + 1 on. A
link word in cycle B or earlier is ignored and not counted, and
``cmd_tready`` is low in cycle B and can be high from cycle B + 1.

Clearing ENABLE drains the block rather than cutting it. Link words and
commands up to cycle B - 1 are still taken. From cycle B, ``cmd_tready`` is
low and link words are ignored. Every link counts as unlocked, so h moves on
with NOW and every pending window seals. Triggers in flight finish, expired
where their window cannot complete, and each port stops after a ``tlast``.
``STATUS.DRAINING`` is set from cycle B until the last fragment has left, and
then the data path returns to its reset state and ``STATUS.IDLE`` is set.
The drain does not wait for the link queues. Hits still held in a queue or in
the network when the data path returns to reset are discarded and counted in
no counter. After a long output stall this can be up to a full queue per link.
A geometry write during the drain gets SLVERR. A stalled port keeps the block
draining until it takes its last beat. The drain also needs the strobe. A
window completes only as NOW moves on, so while ``xing_strobe`` is stopped a
trigger whose window is not complete keeps the block draining until the
strobes resume.

The return of the data path to its reset state also returns every retired
cell, so RETIRED_CELLS reads 0 at most two cycles after STATUS.IDLE is set. A
pending injection, ECC_CAPTURE and the bank counters are kept.

The mask tables with their counts and the occupancy maps hold through the
disable, the drain and the idle time, and software can write, clear and read
them throughout. No word is masked or tapped while link words are ignored.
The hot-pixel candidates are confirmed as usual during the drain and freed
when the data path returns to its reset state (see Hot-pixel detection).

Where requests meet
-------------------

The rule for each of these cases is given in the section named.

.. list-table::
   :header-rows: 1

   * - Case
     - Section
   * - A hit in the cycle of the strobe or header that closes its crossing
     - Closes, late hits and list flags
   * - An accept in the cycle the collector frees its first crossing
     - Commands
   * - A counter clear and an increment in one cycle
     - Counters
   * - A geometry write during the drain
     - Enable and the disable drain
   * - Two accepts whose windows share crossings
     - Commands
   * - A write and a read on the register port in one cycle
     - Registers
   * - Fragments of the two ports
     - Commands and Fragments
   * - A disable, reset or full set of triggers between the two beats of a
       region-of-interest accept
     - Commands
   * - An ECC_CAPTURE clear and a new error in one cycle
     - Error registers
   * - An injection armed or cancelled in the cycle of a write to its RAM
     - Error injection
   * - A second arm while an injection is pending
     - Error registers
   * - An injection pending across a drain or reset
     - Error injection
   * - A link word and a pointer error found after it would have left
     - Fragments with bank errors
   * - A second arm in the two cycles after the injected write
     - Error injection (either outcome)
   * - A relock, resync, unlock, disable or reset while clusters are held
     - Clustering
   * - A hit masked in the cycle in which h closes its crossing
     - Mask (that list's flag or none)
   * - A mask change, ``MAP_CLEAR`` or detection register write and the link
       words in flight
     - When a change applies
   * - A ``MASK`` write and a confirmation into the same entry in one cycle,
       or of the same pixel
     - Monitor registers
   * - A ``MASK`` write of a pixel that another entry holds, the detector's
       among them
     - Monitor registers
   * - ``HOT_CLEAR`` and a confirmation in one cycle
     - Monitor registers (either outcome)
   * - An OCC read and a hit of its region in one cycle
     - Occupancy map (either order)
   * - An OCC read while the link taps a hit every cycle
     - Occupancy map
   * - Two hits of one pixel in consecutive cycles that reach the nomination
       count
     - Hot-pixel detection
   * - A write of HOT_INTERVAL, HOT_NOMINATE, HOT_THRESHOLD, ``MASK_LINKS``
       or ``AUTO_LINKS`` in the middle of an interval
     - Hot-pixel detection
   * - A confirmation in the cycles after its strobe and the hits and
       nominations of its pixel
     - Hot-pixel detection
   * - A disable or reset while candidates are held
     - Hot-pixel detection

Limits of the specification
---------------------------

* ORBIT_LEN is limited to the range of its register (see Registers).
* A header every crossing is expected. A link that skips crossings across the
  orbit end at an ORBIT_LEN whose low byte is under 25 can be extended to the
  wrong crossing.
* The link queues compare crossings with g modulo 2\ :sup:`32` (see Buffer
  retention and collection). After a stall of 2\ :sup:`32` crossings or
  more they can let words of new crossings into the lists of crossings
  2\ :sup:`32` earlier, so the block is specified again only after the
  next disable or reset.
* The 12-bit stored and dropped counts saturate at 4095, and the link word's
  11-bit dropped count at 2047.
* Only the bank RAMs are protected (see Bank errors). A double error in a
  bank's free list retires every free cell of that bank until the next drain
  or reset, and the bank then drops hits as quota drops while the collector
  returns cells. Three or more flipped bits in one word can be taken for a
  single error and wrongly corrected, or for no error.
* On a clustered link a lone hit with ToT 15 and all five flags set is sent
  with ToT 14, a cluster's ToT sum saturates at 255, and a cluster of more
  than 63 pixels leaves as several clusters with the split flag.
* On a clustered link a part that reaches 4095 words loses the whole list
  that would cross that count, not only the words past it.
* On a clustered link whose trailer bit is set, the origin word 0xFFFFFFFF
  (chip 15 and box origin (511, 1023), which takes one pixel hit twice in
  one crossing) cannot be told from a filler word.
* On a clustered link an uncorrectable error in a cluster's word or in a
  hit can make a reader, and the matcher, frame the rest of that list
  wrongly, because a double error in bits 8:0 can add or remove the cluster
  code. The link's trailer bit is then set.
* The interval numbers of the regions are kept to 8 bits, so a region last
  counted 256 intervals earlier, or a multiple of that, carries its interval
  count on. A change of HOT_INTERVAL can do the same. Either can only bring a
  spurious nomination, because a pixel is masked only on its own count.
* A link's mask table holds 16 pixels and it has 4 candidates. Entry counts
  and candidate counts saturate at 65,535 and the map's counts at
  2\ :sup:`32` - 1. An OCC read can cost the map one count, which
  ``MAP_MISSED`` shows.
