Measured results
================

This page keeps the figures of the block in full, the synthesis table by
unit, the scope of every proof and the known issues with their reasons. The
README gives the short form of each.

Figures
-------

Every figure below names the make target that measured it, and each
quantity gives its target where the block has one.

.. list-table::
   :header-rows: 1

   * - Quantity and target
     - Figure
     - Measured by
   * - Network delivery, 4x4, outputs always ready
     - Every word within 32 cycles, proved (k-induction, four steps)
     - ``make formal``
   * - Cell ownership of one bank front end and its allocator, package cut
       down to 4 cells and 2 links
     - Every cell is in exactly one place (never used, free list, prefetch
       queue, an open list, a closed list or a splice in flight), free, held
       and in-flight cells add up to the bank, closes and splices move whole
       lists, and each directory entry names the list it closed. Proved
       unbounded (k-induction, depth 1)
     - ``make formal``
   * - Fragment builder, both classes
     - Every beat from the matcher leaves its port once, in order and
       unchanged, within two cycles of its transfer while the port is ready,
       and each last beat gives one completion. Proved unbounded (k-induction,
       depth 4)
     - ``make formal``
   * - One ingress lane queue, 4 links, 4-entry window, package queue cut
       down to 4 words
     - Every word a lane sends is of the crossing its bank has open, and only
       a marker moves that crossing on, so each bank sees every crossing of
       the lane closed once and in order, with the crossing's hits ahead of
       its marker. The candidates that the steering registers a cycle ahead
       are in the window and free of an older entry of their bank. Proved
       unbounded (k-induction, depth 1, four groups of properties each from
       all of them a cycle before)
     - ``make formal``
   * - Crossing directory and collector, 2 banks, 8-slot ring, package cut
       down to 12-bit crossings, trigger unit left out (any pins)
     - Every bank close lands on a crossing at or after g. Proved unbounded
       (k-induction, depth 2), with g, the collector's reads and every stage
       of the S pipeline proved to trail each bank frontier
     - ``make formal``
   * - Crossing directory, collector and trigger unit, 2 banks, 8-slot ring,
       2 triggers, same package cut
     - No commit of g while g is pinned or pinned in the same cycle, and no
       pin count is incremented at its maximum or decremented at zero.
       Proved unbounded (k-induction, depth 3) while g trails NOW by fewer
       than 1,984 crossings, with every pin count proved equal to the windows
       pinned, being pinned or queued to be unpinned over its slot
     - ``make formal``
   * - Trigger unit hand-off, same build
     - Each class hands its triggers to the matcher in accept order, each
       accept at most once and with its own id. Proved unbounded
       (k-induction, depth 3)
     - ``make formal``
   * - Trigger unit progress, same build, matcher taking each offer within
       4 cycles
     - An accept is handed off within 3 x WINDOW + 7 cycles of the first
       cycle in which the older accepts of its class are handed off, every
       older accept is admitted or expired, and it is expired or its window
       is complete and inside the ring. Proved unbounded (k-induction,
       depth 3)
     - ``make formal``
   * - Formal proofs, wall time on 2 jobs (target about 5 minutes)
     - 6 min 21 s, all 19 tasks pass (on an eight-core machine shared with
       other jobs, load average about 15)
     - ``make formal -j2``
   * - Network throughput, deskewed (cyclic-shift) traffic, 4 to 16 ports
     - 1.00 word per port per cycle, no blocking
     - ``make test`` (network unit test)
   * - Matcher walk, one list of 300 hits alone in its bank, bank taking a
       read every cycle (target one hit a cycle)
     - 1.00 hit per cycle
     - ``make test`` (matcher unit test)
   * - Matcher output, fragments of 48 lists of 20 hits (16 links, window 3),
       port always ready (target 1.8 words a cycle)
     - 2.00 words per cycle; lists of 8 hits also give 2.00
     - ``make test`` (matcher unit test)
   * - Crossing lifecycle model
     - 1,322,855 states, no error, both liveness properties hold
     - ``make model``
   * - Link-RAM pipeline model
     - 516,837 states, no error
     - ``make model``
   * - Mutants (30 deliberate one-line faults)
     - 29 killed, 1 waived with its reason
     - ``make mutants``
   * - Full-size synthesis (16 links, 512 crossings, 16 triggers) at
       2,500 ps (target: no negative setup slack at the slow corner, under
       8,000 matcher registers)
     - 404,722 cells (182 macros), 155,258 um2, 74,065 registers, of which
       the matcher holds 7,897. Worst slow-corner setup slack -205.4 ps in
       the timing report, +4 ps in synthesis's layout estimate. The table by
       unit is below
     - ``make synth``
   * - Lossless matching: 16 links at 75 % load, skew up to 8 crossings,
       latency 400, window 3, Poisson triggers at 1 MHz, 100,000 cycles
     - 100,697 cycles, 232 fragments, no hit lost, every fragment matches the
       model
     - ``make test-long`` (lossless100k)
   * - Readout time, 99.9th percentile from window-complete to last beat, at
       the same load (target under 600 cycles)
     - 214 cycles (median 96)
     - ``make test-long`` (lossless100k)
   * - Isolation: the same run with link 5 babbling at full rate with random
       crossings (target: others lose nothing, their 99.9th percentile rises
       at most 10 %)
     - Other links lose nothing; 99.9th percentile 195 cycles without the
       babbling link, 185 with it babbling on recent crossings and 197 with
       random header bits (+1.0 %)
     - ``make test-long`` (isolation100k)
   * - The whole block past crossing 65,536, with no stall and after a
       stall of 65,600 crossings
     - Every fragment matches the model (333,926 cycles with 6 fragments,
       and 557,028 cycles with 16 fragments)
     - ``make test-long`` (xing65k, stall65k)
   * - Fair sharing: all links at full rate, shared pool exhausted (target:
       within 5 %)
     - Stored hits per link 4193 to 4195 (spread 0.05 %)
     - ``make test-long`` (fairsharing)
   * - Lossless matching and readout time, shortened for CI to 10,000 cycles
       at the same load (12 fragments, so the 99.9th percentile is the
       largest)
     - No hit lost, every fragment matches the model. 99.9th percentile
       115 cycles (median 92)
     - ``make test`` (targets)
   * - Isolation, shortened for CI to 10,000 cycles with link 5 babbling on
       recent crossings (the random-header epoch runs only in the long run)
     - Other links lose nothing, and every loss of link 5 is flagged.
       99.9th percentile 115 cycles without the babbling link and 108 with
       it
     - ``make test`` (targets)
   * - Fair sharing, shortened for CI to 20,000 cycles, measured from cycle
       9,953 to 18,500 once the pool has run out
     - Stored hits per link 1878 to 1880 (spread 0.11 %)
     - ``make test`` (fairshort)
   * - Coverage of the shipped RTL on Verilator, from random start values
       (target: 90 % of lines, 90 % of branches, every cover point of the
       test plan hit)
     - 99.6 % of lines (940 of 944), 99.3 % of branches (667 of 672), 120 of
       120 cover points hit, no exclusion
     - ``make coverage``
   * - Synthesis of the layout build (8 links, 128 crossings, 16 triggers)
     - 196,273 cells (72 macros), 71,510 um2, 36,247 registers. Worst
       slow-corner setup slack -158.6 ps in the timing report, +5 ps in
       synthesis's layout estimate
     - ``make pnr-synth``
   * - Layout of the same build at 2,500 ps, slow (WC) and fast (BC) corners
       (target: every net routed, no router DRC violation, no negative setup
       or hold slack at either corner)
     - Not met. The router leaves 1,479 DRC violations, 1,419 of them on M4
       at the register-file macros. After global routing, with 249,290
       instances at 36.7 % utilization (75,472 um2), the estimated worst
       slack over both corners is +293.9 ps for setup and +16.6 ps for hold.
       Slack per corner on extracted wires is not reached, because
       extraction refuses the shorted layout
     - ``make pnr``
   * - Equivalence of the routed netlist with the RTL
     - Equivalent (registers not paired one to one, x in the RTL taken as
       don't care, the 72 macros compared at their pins), 140 s
     - ``make pnr-eq``
   * - Gate-level main-path test, 8 links, 128 crossings, synthesized
       netlist from unknown values
     - Passes: 33 fragments, each matching the reference model, no hit lost
     - ``make gls`` (gls-main)
   * - Reset from unknown values, synthesized netlist: ready and valid
       outputs, ``busy`` and AXI4-Lite handshakes
     - Low in reset and known in each of the 64 cycles after it
     - ``make gls`` (gls-reset)

Synthesis by unit
-----------------

``make synth`` prints this table for the full-size build. Registers and
macros belong to the unit named in their instance, and each gate is counted
with the unit of the register or macro it feeds. The slack is that of the
worst slow-corner path that ends in the unit, with ideal clocks and before
design-rule repair.

.. list-table::
   :header-rows: 1

   * - Unit
     - Standard cells
     - Macros
     - Registers
     - Area (um2)
     - Setup slack (ps)
   * - Link ingress
     - 43,510
     - 0
     - 6,223
     - 5,783.9
     - -200.9
   * - Ingress queues
     - 88,087
     - 16
     - 11,646
     - 15,986.3
     - -205.4
   * - Network
     - 30,300
     - 0
     - 7,380
     - 4,399.5
     - 388.1
   * - Bank front ends (16)
     - 28,508
     - 80
     - 4,640
     - 75,275.6
     - 491.2
   * - Cell allocators (16)
     - 45,080
     - 0
     - 14,176
     - 7,132.7
     - 281.3
   * - Buffer manager
     - 29,679
     - 0
     - 4,922
     - 4,152.6
     - 371.3
   * - Crossing directory
     - 28,605
     - 64
     - 4,388
     - 21,245.5
     - 137.8
   * - Garbage collector
     - 13,099
     - 0
     - 3,874
     - 2,032.7
     - 23.9
   * - Trigger unit
     - 15,964
     - 0
     - 3,695
     - 2,341.5
     - -121.7
   * - Matcher
     - 55,704
     - 22
     - 7,897
     - 13,388.4
     - -56.0
   * - Fragment builder
     - 1,000
     - 0
     - 272
     - 143.9
     - 859.0
   * - Registers and counters
     - 25,002
     - 0
     - 4,951
     - 3,375.3
     - 158.7
   * - Top level
     - 2
     - 0
     - 1
     - 0.4
     - 1553.7
   * - Block
     - 404,540
     - 182
     - 74,065
     - 155,258.5
     - -205.4

How coverage is counted
-----------------------

``make coverage`` runs the list in ``dv/coverage/runs.txt`` on Verilator:
the top-level runs, and the unit testbenches that reach cases the top level
does not. Every variable of the model starts from a random value. It reports
line and branch coverage of the shipped RTL (``rtl/akt.f``) and the hits of
every cover point named in the test plan (``doc/test_plan.rst``), and it
fails below 90 % of lines or of branches, when a cover point is never hit,
and when a run fails, crashes, times out or does not build. A run whose only
failures are listed in ``dv/known_failures.txt`` passes and counts, as in
``make test``. Exclusions, each with its reason, are kept in
``dv/coverage/exclusions.txt`` (none so far).
The table per file, the lines of missed branches and the count of every
cover point are written to ``coverage/coverage.txt`` in the build folder.

Known issues in detail
----------------------

Each line gives the issue and its reason. Test cases that fail on the
design as it stands are also listed in ``dv/known_failures.txt``, which
``make test`` reports apart and does not count as new failures. Within the
limits of the specification, none of them corrupts data or hangs the block.

* Full-size synthesis misses 400 MHz in its timing report by 205.4 ps
  (``make synth``), although synthesis's own layout estimate meets it by
  4 ps. The worst paths run from the registered pair choice of the queue
  steering into the head window of a lane (-205.4 ps), through the link
  lane's successor sums into its open crossing (-200.9 ps), and end in the
  trigger unit (-121.7 ps) and the matcher (-56.0 ps). The report times
  nets of up to 110 loads without the buffers that layout adds. Five
  synthesis runs of changes to the queue steering and the link lane moved
  the miss from -225.7 ps to this figure, and the RTL fix is not done.
* The eight-link, 128-crossing build does not route clean as a whole block
  (``make pnr``). The router leaves DRC violations on M4 at the pin edges of
  the ``fakeregfile_128x64`` macros, whose M4 power stripes in the platform's
  abstract start 0.048 um inside the pin edge, inside the strip that the
  abstract leaves open to the router. Two attempts at the block's earlier
  netlist (45 % utilization and density 0.60, then 35 % and 0.40) left 5,156
  and 3,854 violations, and the netlist of this release at 35 % and 0.40
  leaves 4,805. A hook after macro placement now shifts each register-file
  macro by less than half an M5 track, so that the nearest track runs just
  outside its pin edge. It clears the violations on a small test case of
  three and four macros and brings the block to 1,479, of which 1,419 are on
  M4. Layout unit by unit was not done, because the ingress queues, banks,
  crossing directory and matcher each hold register-file macros. Slack per
  corner on extracted wires is not reached, because extraction refuses the
  shorted layout.
* ``test_skip_across_short_wrap`` (ingress unit test, three builds): a link
  that skips crossings across the end of an orbit whose length mod 256 is
  small is extended to the wrong crossing. Eight header bits cannot tell the
  cases apart, so the specification limits it and the test stays as a
  record.
* ``test_stalled_trigger_keeps_its_crossings``, ``test_spy_stall_alone`` and
  ``test_stalled_port_with_triggers_arriving`` (top, small4_ring): in the
  4-link build the collector passes the window of a trigger whose fragment
  is held by a stalled port, so COLLECT runs on at NOW - R, busy never rises
  and storage never stops. The specification keeps a trigger's window until
  its fragment's last beat, while the matcher releases it once the window's
  lists have all been read. A 4-link window of three crossings has 12 lists,
  which all fit in the matcher's 16 list slots, so the reads finish before
  the port moves. The fragments still match the model, and the runs at 8
  and 16 links pass. Specification and design still have to be brought
  together.
* A relock that closes no crossing (h has already reached the locking
  crossing) puts the hits dropped since the link's last close in no list,
  as the specification states. They are counted in ``UNLOCKED_DROPS`` but
  flagged in no fragment, and no test covers the case.
* A list longer than the matcher's 64-hit read-ahead leaves at one word a
  cycle once its buffered hits are gone, because a list lives in one bank,
  which gives one read a cycle. Fragments of 16 lists of 200 hits leave at
  1.42 words a cycle, and fragments of 48 lists of 20 hits leave at 1.76
  words a cycle when the banks take a walk read in only 60 % of the cycles
  (``make test``, matcher unit test, where no assertion is made on that
  figure).
* The network's delivery bound is proved for the 4x4 network only.
* The queue proof drives h, g and S as free inputs, takes the lane's closes
  to span at most 65,536 crossings each and the lane to run at most 2^23
  crossings ahead of the window's tail. The order of two hits of one
  crossing is left to the queue checker in simulation.
* The bank proof runs on four cells, where the stand-in link RAM gives each
  cell a row of its own, so the rule that keeps a read off a row being
  written is checked in simulation only (the bank unit test counts row
  clashes). The collector is modelled as any environment that returns a
  closed list whole. An eight-cell run of the same proof did not finish in
  five minutes and is not part of ``make formal``.
* The directory proof takes the banks to close crossings inside their own
  records, once each, short of S + 32 and short of g + RING_DEPTH (a rule
  the proof takes of the ingress and does not check), and the matcher to
  read sealed crossings only, to finish a read once per hand-off and to
  complete fragments in hand-off order after their reads.
* Crossings are compared as signed distances, so they hold only while g
  trails NOW by less than half the crossing range, 2^31 crossings or about
  54 s at one crossing every 10 cycles. A port stalled that long leaves the
  collector's age test and the admission's ring test wrapped. An accept
  whose window's first crossing lies within WINDOW - 1 crossings of the
  wrap then passes the ring test and pins a window that covers g, and the
  collector can commit g in the cycle one of those pins lands. The pins
  proof therefore keeps g less than 2^(XingW-1) - 64 crossings behind NOW
  (1,984 with the proof's 12-bit crossings). The directory proof's wrap
  task drops that limit and fails, but it has not been shown by a trace
  of the full-width design.
* The progress proof takes the matcher to accept every offer within 4
  cycles, and its start condition names the trigger unit's own admission
  (every older accept admitted or expired). It has no twin in simulation,
  because the testbenches stall the ports.
* The link-RAM pipeline model (``make model``) does not include the
  matcher's chase from the link RAM's read data one cycle after a walk
  read. That read is checked by the ``rsp_link`` assertions of the bank
  front end checker in simulation.
* Design-review rows 20 and 22 are tested in the directory unit testbench
  only, where the collector's commit and splices can be seen and timed. From
  the top-level ports neither case can be timed or told apart.
* The run of the whole block past crossing 65,536 takes about 330,000 cycles
  and a stall past 2^16 crossings about 600,000, so both (xing65k and
  stall65k) are in ``make test-long``. CI runs the stall in the directory
  unit testbench (run stall_16bit).
* Hits still queued when a disable drain ends are discarded and counted in no
  counter, as the specification states
  (``test_hits_queued_when_a_drain_ends_are_discarded`` checks it).
* CI (``bash .ci/run``) took 18 minutes on eight cores. Its time on two
  cores, where it should take about half an hour, has not been measured.
  ``make test`` alone took 952 s on two jobs on a loaded machine.
* Mutant M14 is waived: at the two-trigger size of its run the fault cannot
  change a result (argued, not proved by a tool).
