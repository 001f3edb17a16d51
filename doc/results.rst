Measured results
================

Figures
-------

Every figure below names the make target that measured it, and each
quantity gives its target where the block has one. The long runs
(``make test-long``) ran on the final RTL, up to four at a time on a loaded
machine, and every run passed and met its targets. Besides the runs named
below, these include stall650, spystall512, monitor_long and the bank runs
bank_16, bank_16r and bank_8. The eight-link layout, its equivalence check
and the gate-level tests (``make pnr``, ``make pnr-eq`` and ``make gls``)
and the full-size global route (``make pnr-full-grt``) ran on the final
tree.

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
       are in the window and free of an older entry of their bank. The send
       tests, spans and reaches, formed without 32-bit carry chains, equal
       the plain arithmetic. Proved unbounded (k-induction, depth 1, five
       groups of properties each from all of them a cycle before)
     - ``make formal``
   * - Both bank codes, (39,32) for hits and (16,11) for pointers, any data
       word and any error positions
     - The decoders return the word as written with no error or one flipped
       bit, and flag every two flipped bits as uncorrectable. Proved for all
       inputs
     - ``make formal`` (secded-codes)
   * - One cluster finder with two open clusters and a size limit of three
       pixels, coordinates free
     - The pixel count that leaves equals the hits taken, per crossing, and
       no cluster of a crossing leaves after that crossing's close. Both
       proved unbounded (k-induction, depth 1), with a full table and a
       size-limit split reached
     - ``make formal`` (cluster-conserve, cluster-order, cluster-reach)
   * - Cluster finder alone, 16-bit crossings in its records, entry taken
       from a register into its own
     - 5,366 cells, 988 registers, 745.2 um2, worst slack between registers
       +619.6 ps
     - ``make synth-cluster``
   * - Cluster finder against the model: shapes, edges, bridging, full
       table, size limit, back-to-back hits, random and babbling streams at
       one entry a cycle, every mode change in mid-crossing, at 4 and 2 open
       clusters and a size limit of 3
     - 71 cases pass, every word equal to the model's in value and order,
       closes at most 11 cycles after their entry
     - ``make test`` (cluster unit test)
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
       Proved unbounded (k-induction, depth 3) for any lag of g behind NOW,
       with every pin count proved equal to the windows pinned, being
       pinned or queued to be unpinned over its slot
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
   * - Trigger unit command framing, 4 and 16 links, 8-slot ring, 4
       triggers, package cut down to 12-bit crossings and 4-bit bcids and
       ids, every input free
     - For any command stream, each class hands off one trigger per command
       of that class and in command order, with the class, bcid and id of its
       command word and the links of its mask beat (every link for an
       accept). An erroneous mask gives the command-error and expired flags
       as a bcid not below ORBIT_LEN does, a mask beat is never counted as an
       unknown command, and the accept, region-of-interest accept, unknown
       command and command error events follow the same framing, the last
       once per command, as does the held flag for ``STATUS.CMD_HELD``. The held command word
       survives the data-path reset and goes with the block reset, and a mask
       beat finds ``cmd_tready`` high whenever its command word did, unless
       the block was disabled in between. Proved unbounded (k-induction,
       depth 4)
     - ``make formal`` (trigger-framing, trigger-links16)
   * - Trigger unit expiry of a held command word, 4 links, same build
     - A trigger is expired exactly when it is taken at or past the stall
       limit, each strobe counted with cmd_tready of its own cycle, where a
       region-of-interest accept adds to the stall count at its command
       word's transfer the strobes from that cycle to the cycle before its
       mask beat. So is a region-of-interest accept whose command word was
       held through a disable. Proved unbounded (k-induction, depth 4)
     - ``make formal`` (trigger-held)
   * - Formal proofs
     - All 31 tasks pass in the CI pre-check on a clean clone of the final
       tree (eight cores, the longest the pins proof at 170 s)
     - ``make formal``
   * - Pixel monitor table and candidates, one link, every input free
     - No pixel is held by two mask entries or by two candidates. Proved
       unbounded (k-induction, depth 2)
     - ``make formal`` (monitor-unique)
   * - Pixel monitor map, one link, one tracked region, every input free,
       the count below 2\ :sup:`32` - 2
     - Every write and read of the tracked row equals the hits tapped since
       the last clear less those missed. Proved unbounded (k-induction,
       depth 2)
     - ``make formal`` (monitor-conserve)
   * - Pixel monitor alone at 2,500 ps, its settings timed as register
       outputs
     - 8,604 cells with one register-file macro, 1,626 registers, +431 ps
       (+590 ps register to register)
     - ``make synth-monitor``
   * - OCC read with the strobe stopped and a hit every cycle on the link,
       16 and 4 links (bound 24 cycles)
     - Every read answered 22 cycles after its address, and MAP_MISSED rose
       by one for each read that had to take the port
     - ``make test`` (mask16d, mask4d)
   * - Network throughput, deskewed (cyclic-shift) traffic, 4 to 16 ports
     - 1.00 word per port per cycle, no blocking
     - ``make test`` (network unit test)
   * - Matcher walk, one list of 300 hits alone in its bank, bank taking a
       read every cycle (target one hit a cycle)
     - 1.00 hit per cycle
     - ``make test`` (matcher unit test)
   * - Matcher output, fragments of 48 lists of 20 hits (16 links, window 3),
       port always ready (target 1.8 words a cycle)
     - 2.00 words per cycle, and 1.99 with lists of 8 hits
     - ``make test`` (matcher unit test)
   * - Bank errors in the matcher: corrected and uncorrectable pointers and
       hits, early and late in a part, with banks refusing reads (60
       triggers, 4 % of cells with an error)
     - Every fragment matches the unit model, with 96 early cuts, 37 lists
       with filler words in place, 150 early hit errors and 57 trailers
     - ``make test`` (matcher unit test, test_bank_errors)
   * - Both bank codes against a codec written from the specification's
       tables, every single and double error position on corner and random
       words
     - Corrected word, flags and syndrome match for all 39 + 741 data and
       16 + 120 pointer positions
     - ``make test`` (secded unit test)
   * - Bank errors at the top level, 16 and 4 links: injected single and
       double errors in hits, list pointers and free-list pointers during
       traffic, the error registers, retired cells and the drain
     - Every fragment, counter, capture and RETIRED_CELLS read matches the
       model
     - ``make test`` (ecc16, ecc4)
   * - Crossing lifecycle model
     - 1,322,855 states, no error, both liveness properties hold
     - ``make model``
   * - Link-RAM pipeline model, with the matcher's chase from the link RAM's
       read data (two slots walking closed lists in order)
     - 465,499 states, no error, all 11 cover points reached, 63 s
     - ``make model``
   * - Mutants (deliberate one-line faults, 30 drawn across the units and
       the rest on the lines of each later feature and timing change, at
       most two survivors waived)
     - 112 rows. M39 and M50 are proved equivalent at 4, 8 and 16 links on
       their current lines, and M80 is waived as equivalent with its proof
       at 4, 8 and 16 links on the final lane. M109 is waived as equivalent
       with no proof. In the CI pre-check on a clean clone of the final
       tree, 108 killed and these 4 survived, none timed out or failed to
       build
     - ``make mutants``
   * - Full-size synthesis (16 links, 512 crossings, 16 triggers) at
       2,500 ps (target: no negative setup slack at the slow corner)
     - 814,219 cells (198 macros), 211,788.8 um2, 134,943 registers, of
       which the matcher holds 11,902. Worst slow-corner setup slack
       +7.1 ps in the timing report, in the trigger unit, and +21.4 ps in
       the link ingress. Every unit meets. Synthesis's layout estimate has
       +5 ps. The table by unit is below
     - ``make synth``
   * - Lossless matching: 16 links at 75 % load, skew up to 8 crossings,
       latency 400, window 3, Poisson triggers at 1 MHz, 100,000 cycles
     - 101,231 cycles, 232 fragments, no hit lost, no trigger expired, every
       fragment matches the model. The run takes about 15 minutes
     - ``make test-long`` (lossless100k)
   * - Readout time, 99.9th percentile from window-complete to last beat, at
       the same load (target under 600 cycles)
     - 223 cycles, the largest of the run (median 104). The RTL before the
       link word's hold for bank errors gave 206 cycles (median 98)
     - ``make test-long`` (lossless100k)
   * - Lossless matching and readout time with region-of-interest accepts:
       the same load over 100,000 cycles, half of the accepts masked with
       masks drawn uniformly from the non-empty sets of the 16 links (target
       under 600 cycles)
     - 101,214 cycles, 228 fragments, 126 of them masked. No hit lost, no
       trigger expired, every fragment matches the model. 99.9th percentile
       164 cycles, the largest of the run (median 95). Masked fragments alone
       have median 75 and largest 157, the others median 106 and largest 164.
       The run takes about 15 minutes
     - ``make test-long`` (roi100k)
   * - Isolation: the same run with link 5 babbling at full rate with random
       crossings (target: others lose nothing, their 99.9th percentile rises
       at most 10 %, every loss on the babbling link is flagged)
     - Other links lose nothing and no trigger expired. 99.9th percentile
       221 cycles without the babbling link (median 105), 206 with it
       babbling on recent crossings (-6.8 %) and 201 with random header bits
       (-9.0 %), 227 fragments in each epoch. The 63 hits lost in the last
       epoch are the babbling link's late hits. No part of link 5 lost a hit
       without a flag. On recent crossings 62 of its 227 parts carry no flag,
       and each holds, in order, every hit sent after each of its headers
       (558 hits) and every hit the model knows was sent in its window. With
       random header bits 226 of the 227 parts carry a flag, and the one
       without holds no hit and a dropped count of 0. The run takes about
       20 minutes
     - ``make test-long`` (isolation100k)
   * - The whole block past crossing 65,536, with no stall and after a
       stall of 65,600 crossings
     - With no stall, 334,459 cycles with 6 fragments, no hit lost and
       every fragment matches the model (xing65k, about 24 minutes). After
       the stall, 555,771 cycles with 16 fragments, every fragment matches
       the model (stall65k, about 30 minutes, and 61 minutes on a more
       heavily loaded machine, close to the 3,600 s limit that
       ``make test-long`` gives a run)
     - ``make test-long`` (xing65k, stall65k)
   * - Fair sharing: all links at full rate, shared pool exhausted (target:
       within 5 %)
     - Stored hits per link 4200 to 4200 (spread 0.00 %), measured from
       cycle 9,953 to 28,500 of 30,000 once the pool has run out, with
       1,364 quota drops on every link. The run takes about 5 minutes
     - ``make test-long`` (fairsharing)
   * - Lossless matching and readout time, shortened for CI to 10,000 cycles
       at the same load (12 fragments, so the 99.9th percentile is the
       largest)
     - No hit lost, every fragment matches the model. 99.9th percentile
       132 cycles (median 99)
     - ``make test`` (targets)
   * - Lossless matching and readout time with region-of-interest accepts,
       shortened for CI to 20,000 cycles at the same load, half of the
       accepts masked with random non-empty masks (target under 600 cycles)
     - 43 fragments, 23 of them masked, over 21,214 cycles. No hit lost,
       every fragment matches the model. 99.9th percentile 122 cycles, the
       largest of the run (median 91). Masked fragments alone have median 74
       and largest 120, the others median 102 and largest 122. The unmasked
       shortened run gives 132 cycles (median 99) on the same RTL. The run
       takes about 2 minutes
     - ``make test`` (targets_roi)
   * - Isolation, shortened for CI to 10,000 cycles an epoch, with link 5
       babbling on recent crossings and then with random header bits
     - Other links lose nothing, and no part of link 5 lost a hit without a
       flag. 99.9th percentile 132 cycles without the babbling link, 121
       with it on recent crossings (2 of 12 parts unflagged, 18 hits
       checked) and 132 with random header bits (all 12 parts flagged)
     - ``make test`` (targets)
   * - Fair sharing, shortened for CI to 20,000 cycles, measured from cycle
       9,953 to 18,500 once the pool has run out
     - Stored hits per link 1882 to 1882 (spread 0.00 %)
     - ``make test`` (fairshort)
   * - Lossless matching and readout time with every link clustered:
       16 links, clusters of 1 to 6 pixels (2.7 pixels a cluster), the same
       accept rate, shortened for CI to 10,000 cycles (target: no hit lost,
       99.9th percentile under 600 cycles)
     - 16 fragments, 47,084 pixels in 17,345 clusters, no hit lost, every
       fragment matches the model. 99.9th percentile 112 cycles, the
       largest of the run (median 80)
     - ``make test`` (targets_cluster)
   * - The same over 100,000 cycles
     - 105,244 cycles, 246 fragments, 334,524 pixels in 128,921 clusters
       (2.59 a cluster), no hit lost, no trigger expired, every fragment
       matches the model. 99.9th percentile 161 cycles, the largest of the
       run (median 85). The run takes about 11 minutes
     - ``make test-long`` (cluster100k)
   * - Hot-pixel masking at HOT_INTERVAL 12, HOT_NOMINATE 128 and
       HOT_THRESHOLD 64, masking and detection on every link, 160,000
       cycles at the lossless run's load with pixels planted at 0.5 % to
       100 % of crossings (target: every pixel at 5 % or more masked within
       three intervals of starting to fire, none under 1 % ever masked)
     - The four pixels at 5 % were masked 1.51, 1.71, 2.02 and 2.34
       intervals after they started, the pixels at 10 % and 20 % after 1.32
       and 1.14, and a pixel in every crossing after 1.05. The pixels at
       0.5 % and 0.9 % (two) were never masked, and the tables of the
       links with planted pixels held no other pixel at the end.
       The testbench polls the mask tables every 2,560 cycles, so a delay
       can read up to 1/16 of an interval late
     - ``make test-long`` (hotpixel160k)
   * - Lossless matching and readout time in the same run (target: no hit
       lost, 99.9th percentile under 600 cycles)
     - 161,786 cycles, 398 fragments, 25,388 hits masked, no hit lost, no
       trigger expired, every fragment matches the model. 99.9th percentile
       195 cycles, the largest of the run (median 103). The run takes about
       25 minutes
     - ``make test-long`` (hotpixel160k)
   * - Policer drops once a stuck pixel is masked, same settings: a pixel
       that adds two hits to every crossing of a link policed at
       POLICE_RATE 51, the other links at one hit a crossing, 60,000 cycles
       (target: no policer drop after the masking)
     - Masked by cycle 42,626 after 4,188 policer drops, and no drop after
       it. 3,134 hits masked, the other links lost nothing, no trigger
       expired. The run takes about 8 minutes
     - ``make test-long`` (policer60k)
   * - Lossless matching and readout time with masking and detection on
       every link at the detection registers' reset values (HOT_INTERVAL 12,
       HOT_NOMINATE 128, HOT_THRESHOLD 64), 100,000 cycles at the lossless
       run's load with the same planted pixels (target: no hit lost, 99.9th
       percentile under 600 cycles)
     - 102,275 cycles, 215 fragments, 10,525 hits masked, no hit lost, no
       trigger expired, every fragment matches the model. 99.9th percentile
       175 cycles, the largest of the run (median 103). The pixels at 10 %,
       20 % and 100 % and two of the four at 5 % were masked 1.05 to 1.45
       intervals after they started. The other two at 5 % were not yet
       masked when the run ended, less than three intervals after they
       started, and the pixels under 1 % were never masked. The run takes
       about 14 minutes
     - ``make test-long`` (monitors100k)
   * - The same targets shortened for CI: 11,000 cycles at HOT_INTERVAL 8,
       HOT_NOMINATE 10 and HOT_THRESHOLD 7, where every pixel at 5 % or more
       must be masked by the end of the run, and the policed stuck pixel at
       HOT_INTERVAL 8
     - Pixels at 5 % masked after 1.54 to 3.23 intervals, at 10 % to 100 %
       after 1.12 to 1.35, pixels at 0.5 % and 0.9 % never masked, no hit
       lost, readout 99.9th percentile 155 cycles over 18 fragments. The
       policed link had 259 policer drops before masking and none after.
       Both cases take about 4 minutes. The targets' own settings do not
       fit in the 600 s that ``make test`` gives a run, because three
       intervals of 4,096 crossings take about 123,000 cycles
     - ``make test`` (targets_mask)
   * - Clustering at the top level, 16, 8 and 4 links: clustered and plain
       links side by side with region-of-interest accepts, bank errors on
       cluster words, quota drops and truncation, queue overflow behind a
       stalled port, a babbling clustered link, a reset in mid-traffic with
       an access in the first cycle after it, a disable with clusters open,
       the counters and the register, and a header in a strobe cycle
     - All 9 cases pass at each size, every fragment and counter equal to
       the model's, and every hit of a clustered link accounted for as
       delivered or dropped pixels, list by list
     - ``make test`` (cluster16, cluster8, cluster4)
   * - The whole block at 16-bit crossings (4 links, 64-crossing ring), the
       physics port stalled until the lag of g passes 2^15 - 16, 100,772
       cycles
     - Passes. The accepts at the lag limit and past it are expired, g
       stays on the pinned window, whose fragment has every hit, and every
       counter equals the model's
     - ``make test`` (lag16)
   * - Coverage of the shipped RTL on Verilator, from random start values
       (target: 90 % of lines, 90 % of branches, every cover point of the
       test plan hit)
     - 98.9 % of lines (1,763 of 1,783), 99.2 % of branches (1,091 of
       1,100), 250 of 250 cover points hit, no exclusion, in the CI
       pre-check on a clean clone of the final tree. Of the 20 lines
       missed, 15 are the lines of three package functions
       (``cluster_origin``, ``xing_moved`` and ``dir_tag``), which the
       simulator counts in the package and does not see hit there,
       although the RTL calls them
     - ``make coverage``
   * - Synthesis of the layout build (8 links, 128 crossings, 16 triggers)
     - 413,098 cells (80 macros, 72 of them register files), 101,312.8 um2,
       68,087 registers, with the cluster finders and the pixel monitors.
       Worst slow-corner setup slack -81.9 ps in the timing report (in a
       lane's successor, from ORBIT_LEN through the pick into the page
       start, with the 200 ps setup uncertainty of the constraints), +23 ps
       in synthesis's layout estimate, on the final tree. Synthesis took
       778 s on four threads of a loaded machine
     - ``make pnr-synth``
   * - Layout of the same build at 2,500 ps, slow (WC) and fast (BC) corners
       (target: every net routed, no router DRC violation, no negative setup
       or hold slack at either corner)
     - Met on the final tree. All 487,604 signal nets routed, no router DRC
       violation. On extracted wires the worst setup slack is +257.9 ps at
       WC and +632.8 ps at BC, and the worst hold slack +44.5 ps at WC and
       +12.5 ps at BC. 505,944 standard cells and 80 macros, 108,124 um2 at
       37.1 % utilization. Layout took 1,227 s on four cores of a loaded
       machine, of which detailed routing took 124 s with a peak of 6.3 GB
     - ``make pnr``
   * - Equivalence of the routed netlist with the RTL
     - Equivalent on the final tree (registers not paired one to one, x in
       the RTL taken as don't care, the 80 macros compared at their pins),
       1,394 s on a loaded machine
     - ``make pnr-eq``
   * - Register-file macro test: four ``fakeregfile_128x64`` macros placed
       off the M5 track grid, with the block's pin-strip blockage
     - All 977 signal nets routed, no router DRC violation, positive slack
       at both corners. Without the blockage the router leaves 1,570
       violations
     - ``make pnr-macro-test``
   * - Full-size build (16 links, 512 crossings) through global routing,
       worst setup slack at WC on global-route wires (target: zero or more)
     - +8.6 ps at WC (+431.6 ps at BC), hold +45.8 ps at WC and +0.5 ps
       at BC, 1,078,811 instances (198 macros), 232,308 um2 at 38.1 %
       utilization (814,219 cells from synthesis). The worst path at WC
       runs port to port from the input ``rst``, through three hold
       buffers, a chain of 23 inverters across the die and an AND gate, to
       the output ``phys_tvalid``, in the 950 ps that the input and output
       delays and the clock uncertainty leave it. The global route leaves
       1,978 tracks over the router's derated capacity on 1,845 gcell
       edges (see the known issues). Detailed routing and extraction were
       not run. Synthesis took 116 s and layout 557 s on four cores of an
       otherwise idle machine
     - ``make pnr-full-grt``
   * - Gate-level main-path test, 8 links, 128 crossings, synthesized
       netlist from unknown values
     - Passes on the final tree: 33 fragments in 3,719 cycles, each
       matching the reference model, 4,639 hits stored, no hit lost. The
       simulation took 1,120 s on a loaded machine
     - ``make gls`` (gls-main)
   * - Reset from unknown values, synthesized netlist: ready and valid
       outputs, ``busy`` and AXI4-Lite handshakes
     - Low in reset and known in each of the 64 cycles after it, on the
       final tree
     - ``make gls`` (gls-reset)

Synthesis by unit
-----------------

``make synth`` prints this table for the full-size build. Registers and
macros belong to the unit named in their instance, and each gate is counted
with the unit of the register or macro it feeds. The slack is that of the
worst slow-corner path that ends in the unit, with ideal clocks and before
layout. The cells and registers are those of the final tree of this
release. The fifteen slack columns are the release before (its RTL and
constraints), that RTL under this release's design rules and a setup
uncertainty of 150 ps (one run while the constraints were chosen, where the final
constraints have 200 ps), this release's tree before its last three changes
(the tree of the release's first eight-link layout), the tree before the
lanes' check stage was rebuilt, the tree just after it, the tree once the
pixel monitors and the matcher's masked flag had joined the build, the tree
in which the close horizon and the matcher's output stage were reworked, the
tree in which the lanes form the open crossing's new distance once per
successor case and take the next-orbit sum from a register, that tree once
the pixel monitors' tap side had joined it, the tree in which the crossing
counter keeps NOW + 1 in a register, the tree in which the lanes also form
the lag that a header leaves once per successor case, the tree that mends
the trigger intake's stall count, the register block's event reset and the
pixel map's clear and leaves the lanes as they were, and three trees of the
lanes' successor rework. In the first of those the successor counts from
the open page and orbit starts, in the second the lane's lag is dropped and
the starts' distances are kept in 14 bits, and the third, the final tree,
also moves a close forced by h to h's registered distance. Only the link
ingress changed between the fourth and fifth columns, and only the close
horizon and the matcher's output stage between the sixth and seventh, and
only the lanes between the seventh and eighth. The same holds for the ninth
to eleventh columns, where only the crossing counter and then only the
lanes changed, for the twelfth and thirteenth, where only the trigger
intake, the register block and the pixel map changed, and for the last
four, where only the link ingress changed.

Synthesis draws its cells anew on any change of the RTL text, and it trades
the spare time that its own layout estimate shows for area, so a unit's
figure moves from one tree to the next even where its own RTL is unchanged.
The pixel monitors, unchanged through the successor rework, gave +235.5 ps,
-84.4 ps and +159.2 ps in its three trees. Their -84.4 ps came from ``rst``
through seven levels of its buffer tree into a mask table's counters, a
path that the report times before design-rule repair. The same tree gives
the same figures when it is synthesized again. The tree before the rework
gave -75.9 ps in two runs, and the final tree gave +7.1 ps in two runs. An
earlier record has a second run of the seventh column's tree at -126.5 ps in
the link ingress instead of -42.0 ps.

The constraints set design-rule limits on transition (250 ps) and
fan-out (16) and a setup uncertainty of 200 ps (150 ps of skew before the
clock tree and 50 ps of jitter). Once the clock tree exists, the layout
flow keeps only the jitter (``pnr/clock_tree_post.tcl``), so the global
route and every later stage use 50 ps, while the clock tree's own timing
repair and report use 200 ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Standard cells
     - Registers
     - Slack before (ps)
     - Constraints alone (ps)
     - Before the last changes (ps)
     - Before the lane change (ps)
     - After the lane change (ps)
     - With the monitors (ps)
     - Before the per-case distances (ps)
     - Per-case distances (ps)
     - With the monitors' tap change (ps)
     - Registered count (ps)
     - Before the fault mends (ps)
     - Fault mends (ps)
     - Successor starts (ps)
     - Starts in 14 bits (ps)
     - Final (ps)
   * - Link ingress
     - 64,507
     - 10,058
     - -194.2
     - -105.7
     - 8.5
     - -85.1
     - -38.8
     - -119.2
     - -42.0
     - -37.0
     - -45.6
     - 9.5
     - -14.3
     - -75.9
     - 29.1
     - 111.8
     - 21.4
   * - Cluster finders
     - 90,848
     - 15,824
     - not built
     - not built
     - 71.9
     - 38.4
     - 119.0
     - 116.7
     - 61.4
     - 146.1
     - 73.4
     - 132.0
     - 131.6
     - 126.8
     - 147.8
     - 81.5
     - 113.0
   * - Ingress queues
     - 116,034 and 16 macros
     - 12,378
     - 161.5
     - 19.5
     - 81.0
     - 91.5
     - 171.8
     - 155.6
     - 141.3
     - 116.8
     - 177.7
     - 212.0
     - 174.4
     - 226.7
     - 235.0
     - 161.4
     - 178.9
   * - Network
     - 32,298
     - 7,424
     - 544.3
     - 652.9
     - 791.8
     - 657.4
     - 679.6
     - 531.1
     - 676.3
     - 638.4
     - 424.3
     - 682.2
     - 597.3
     - 731.7
     - 615.2
     - 731.9
     - 752.6
   * - Bank front ends (16)
     - 44,293 and 80 macros
     - 5,913
     - 301.3
     - 335.9
     - 344.5
     - 322.6
     - 395.0
     - 257.3
     - 363.9
     - 390.1
     - 385.2
     - 334.1
     - 387.8
     - 251.2
     - 311.1
     - 467.9
     - 378.3
   * - Cell allocators (16)
     - 60,546
     - 17,552
     - 238.1
     - 59.9
     - 179.2
     - 164.9
     - 120.7
     - 99.3
     - 154.6
     - 63.2
     - 42.2
     - -2.1
     - 123.0
     - 78.2
     - 91.2
     - 111.9
     - 94.7
   * - Buffer manager
     - 36,170
     - 5,318
     - 260.3
     - 311.3
     - 119.2
     - 104.6
     - 108.9
     - 138.2
     - 201.9
     - 191.5
     - 192.8
     - 197.4
     - 83.2
     - 151.8
     - 162.4
     - 193.6
     - 243.0
   * - Crossing directory
     - 30,148 and 64 macros
     - 4,404
     - 143.7
     - 74.6
     - 167.8
     - 166.2
     - 37.0
     - 84.0
     - 221.3
     - 231.2
     - -3.1
     - 176.0
     - 222.2
     - 110.7
     - 42.9
     - 101.1
     - 34.5
   * - Garbage collector
     - 14,168
     - 3,956
     - -41.0
     - 151.6
     - 239.2
     - 192.9
     - 53.8
     - 136.6
     - 112.3
     - 228.2
     - 44.9
     - 207.7
     - 199.8
     - 132.3
     - 36.3
     - 217.3
     - 12.5
   * - Trigger unit
     - 19,422
     - 4,208
     - -27.5
     - 118.6
     - 173.1
     - 211.3
     - 128.0
     - -1.3
     - 82.2
     - 56.6
     - 163.7
     - 192.5
     - 155.0
     - 31.1
     - 206.7
     - 96.8
     - 7.1
   * - Matcher
     - 99,841 and 22 macros
     - 11,902
     - -108.4
     - -60.7
     - 131.3
     - 319.4
     - -72.7
     - 59.9
     - 276.2
     - 169.8
     - 241.1
     - 193.5
     - 200.0
     - 23.9
     - 152.4
     - 218.7
     - 183.7
   * - Fragment builder
     - 1,060
     - 272
     - 684.5
     - 689.3
     - 718.3
     - 729.3
     - 963.1
     - 710.3
     - 852.0
     - 746.0
     - 648.5
     - 791.1
     - 710.7
     - 925.3
     - 852.8
     - 885.3
     - 812.9
   * - Registers and counters
     - 66,708
     - 12,792
     - 413.4
     - 177.2
     - 216.1
     - 209.4
     - 273.8
     - 128.7
     - 248.1
     - 205.0
     - 207.2
     - 219.6
     - 205.3
     - 162.4
     - 208.8
     - 175.3
     - 157.9
   * - Pixel monitors
     - 137,976 and 16 macros
     - 22,941
     - not built
     - not built
     - not built
     - not built
     - not built
     - 721.3
     - 693.6
     - 213.2
     - 19.3
     - 268.5
     - 210.7
     - 267.8
     - 235.5
     - -84.4
     - 159.2
   * - Block
     - 814,021 and 198 macros
     - 134,943
     - -194.2
     - -105.7
     - 8.5
     - -85.1
     - -72.7
     - -119.2
     - -42.0
     - -37.0
     - -45.6
     - -2.1
     - -14.3
     - -75.9
     - 29.1
     - -84.4
     - 7.1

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
``dv/coverage/exclusions.txt``, which holds none.
The table per file, the lines of missed branches and the count of every
cover point are written to ``coverage/coverage.txt`` in the build folder.

Known issues in detail
----------------------

Each line gives the issue and its reason. Test cases that fail on the
design as it stands are also listed in ``dv/known_failures.txt``, which
``make test`` reports apart and does not count as new failures. Within the
limits of the specification, none of them hangs the block or corrupts data.

* The reference model cannot follow a nomination made in the 16 cycles
  around a confirmation, a ``MASK`` write within 16 cycles of a
  confirmation whose outcome depends on their order, or a hit that may or
  may not have been masked in a list whose truncation it cannot time, and
  it accepts a little more than the specification allows in a few places
  (possibly masked hits in different lists of one window are combined
  independently, and OCC lower bounds drop by one for each read that met a
  16-hit run). The top-level mask tests plan their stimulus through the
  model and keep planted pixels' hits out of those cycles.
* The monitor unit testbench's model times the confirmation's 16-cycle
  window from the testbench's NOW, and takes the NOW of a hit's tap cycle
  for the NOW of its word. At the top the monitor sees the lane's copy of
  NOW, three cycles behind, so the unit model may accept a nomination or a
  missing one up to three cycles outside the window that the specification
  gives (found by reading, not seen in a run).
* With random header bits the babbling link of the isolation runs is
  locked too seldom for a window's lists to close without a flag (226 of
  227 parts flagged over 100,000 cycles, 12 of 12 in the shortened run).
  The check that an unflagged part holds every hit sent after each of its
  headers needs no model of the link's crossings, so it runs there, but it
  judged one part with no hit. It also cannot see an unflagged part that
  lacks the whole run of a header with a dropped count of 0. On recent
  crossings the model follows the link, and each part is also compared
  with the hits sent in its window.
* Elaboration (``make elab``) warns that the lane successor's read of its
  per-case distance (``case_back[pick]``) can pass the end of its three
  entries. The pick never takes the fourth value, so the warning stands
  for a read that cannot happen. The array was left at three entries.
* Mutant M80 is waived as equivalent (``dv/mutants/waivers.txt``). It is
  proved equal to the RTL at 4, 8 and 16 links on the final lane
  (``make formal-mutants``, 351 s, 763 s and 795 s on a loaded machine),
  for every input sequence in which ORBIT_LEN changes only with its write
  strobe, as the register block has it.
* Mutant M109 is waived as equivalent, with no proof. It turns the
  decrement of the lane's distance high bits into an increment, which only
  a late close's step back of one reads when the distance's low 13 bits
  are zero. A late close needs h after the open crossing, and h is never
  after the NOW the distance counts from, so the distance is at least 1,
  and the lane checker asserts that a locked lane's distance stays below
  4,096. An induction would also need the close horizon's bound on h.
* Four of the rows drawn on the lanes' successor module (M127, M129, M130
  and M131) were retired with their lines, when the lane's lag and the
  full-width distances of the successor's starts were dropped. M127, M130
  and M131 had survived there, each on logic that no reachable state uses,
  which is what led to the simplification. Four rows were then drawn on the
  new lines, and M134, the next-orbit case's order test, survived until
  ``test_order_error_into_next_orbit`` was added.

* The full-size build (``make pnr-full-grt``) was taken through global
  routing only, where it gives +8.6 ps at WC on global-route wires, on the
  path from the input ``rst`` to the output ``phys_tvalid``, and +0.5 ps of
  hold at BC. Detailed routing and extracted timing of the full-size build
  have not been run, so whether those margins hold on routed wires is
  open. Its global route ends with 1,978 tracks of demand over the
  router's derated capacity on 1,845 gcell edges, every edge still within
  its raw track count. After the first route, before the router's repair
  passes, the tightest spot was at 108 % of what detailed routing can fill
  and most of the overflow was on M6 (1,720 of 2,361 tracks). The
  eight-link global route (``make pnr``) ends with 32 such tracks on 32
  edges, which detailed routing cleared, so whether the full-size build
  routes without DRC violations is open.
* A check of the final eight-link layout of the release before with the
  router's own DRC checker (``drt::check_drc``, not part of ``make pnr``)
  lists three M5 spacing markers, each between a VDD or VSS stripe and one
  of the M5 blockages that ``pnr/macro_pin_blockage.tcl`` places beside a
  register file. The blockages are routing blockages, not metal, and the
  flow deletes them before it writes the layout, so these are taken as
  false, but no sign-off DRC deck for ASAP7 was run to confirm it. The
  check was not repeated on this release's layout.
* The register-file macro (``fakeregfile_128x64``) has its M4 power stripes
  0.048 um inside its pin edge, in the strip that its M4 obstruction leaves
  open. ``pnr/macro_pin_blockage.tcl`` blocks M5 over that strip after the
  power grid is built, so the router reaches those pins along M4. Another
  macro whose abstract has the same fault needs the same blockage, and the
  script refuses a register file turned by 90 degrees.
* The fast corner's library arcs from A to Y of ``XOR2x1``, ``XOR2x2``,
  ``XNOR2x1`` and ``XNOR2x2`` are passed by in the layout's timing, with a
  warning that the linked slow-corner cell has no such timing group. How
  the BC corner then times those cells has not been checked, so the BC
  hold slack through them is not confirmed.
* ``test_skip_across_short_wrap`` (ingress unit test, three builds): a link
  that skips crossings across the end of an orbit whose length mod 256 is
  small is extended to the wrong crossing. Eight header bits cannot tell the
  cases apart, so the specification limits it and the test stays as a
  record.
* ``test_spy_stall_alone`` (top, small4_ring) expects at least five physics
  fragments to leave while the spy port is stalled. The spy window holds
  g until its last beat, so only physics windows below its first crossing +
  RING_DEPTH - 3 can leave during the stall. At RING_DEPTH 64 those are the
  accepts of about the first 600 cycles of the stall, about five at the
  scenario's mean spacing of 120 cycles, and this seed gives three. Its
  checks of busy, of storage stopping and of the physics windows that do
  leave pass.
* A list longer than the matcher's 64-hit read-ahead leaves at one word a
  cycle once its buffered hits are gone, because a list lives in one bank,
  which gives one read a cycle. Fragments of 16 lists of 200 hits leave at
  1.42 words a cycle, and fragments of 48 lists of 20 hits at 1.57 words a
  cycle when the banks take a walk read in only 60 % of the cycles (1.76
  before the link word's hold for bank errors) (``make test``, matcher unit
  test, where no assertion is made on that figure).
* A port stalled for 2^31 - 16 crossings (about 54 s) or more expires every
  accept taken until the collector has caught up, and a lag of NOW over g
  that reaches 2^32 - 1 crossings stops there, so that every crossing
  counts as old enough and every accept is expired until the next disable
  or reset. The ingress queues still compare a crossing with g modulo
  2^32, so after a stall of 2^32 crossings (about 107 s) new hits can reach
  the lists of crossings 2^32 earlier. The specification lists this as a
  limit. The reference model has the lag limit and the lag stop, with its
  own cases at both limits (``make test``, model/pytest). The directory
  unit testbench runs them at 16-bit crossings (run stall_wrap, also a
  coverage run). The top-level run lag16 (``make run/top/lag16``) builds
  the whole block with 16-bit crossings at 4 links and a 64-crossing ring
  and stalls the physics port until the lag passes 2^15 - 16 (100,772
  cycles), and passes with no assertion failure. It is not among the
  coverage runs.
* The network's delivery bound is proved for the 4x4 network only.
* The trigger proof runs at 4 triggers and an 8-slot ring, and
  leaves the time base, the collector and the matcher free, so it proves
  nothing about expiry beyond the command errors, the stall rule and a
  command word held through a disable. It proves that these expire a
  trigger, not that a trigger is expired only for a reason the
  specification gives.
* The queue proof drives h, g and S as free inputs, takes the lane's closes
  to span at most 65,536 crossings each and the lane to run at most 2^23
  crossings ahead of the window's tail. The order of two hits of one
  crossing is left to the queue checker in simulation. Its proof that the
  split sums equal the plain arithmetic covers the proof's parameters
  (RING_DEPTH 8, 4 links) only.
* The bank proof runs on four cells, with the pair registers of clustered
  links, and injects no errors. It proves that
  without errors nothing is replayed or retired. The replay, the void reads
  and the retire count are checked in simulation only (bank unit test, the
  allocator and front end checkers), and the link-RAM pipeline model does
  not include void reads or the replay.
* The directory proof takes the banks to close crossings inside their own
  records, once each, short of S + 32 and short of g + RING_DEPTH, and the
  matcher to read sealed crossings only. The progress proof takes the
  matcher to accept every offer within 4 cycles, and its start condition
  names the trigger unit's own admission.
* Bank errors found past the first 48 words of a link's part show only in
  the error trailer and, for a pointer, as filler words in place, because
  the link word has left by then. The filler word is also a legal hit.
* A double error in a bank's free list retires every free cell chained
  behind it until the next drain or reset, and the bank then drops hits as
  quota drops while the collector returns cells. Three or more flipped bits
  in one word can be taken for a single error and miscorrected. Only the
  bank RAMs are protected.
* The link word waits for the cells of the first 48 words of its part. At
  the first target's load the 100,000-cycle run (``make test-long``,
  lossless100k) gives a readout 99.9th percentile of 223 cycles (median
  104) on this release's RTL, against 206 cycles (median 98) on the RTL
  before the hold, and the shortened run gives 132 cycles against 118.
  The matcher holds 11,902 registers
  in the final full-size synthesis, over the 8,000 it was built to,
  because each list slot keeps its error state and its directory answer
  has a register stage.
* An append takes a popped free-list cell two cycles after its pop, once
  its checks are in. The walk and store rates with free-list pops under
  load were measured only by the long runs.
* The top-level bank-error tests arm an injection only where the write it
  takes is fixed (while idle, or in a planned pause). Injections into a
  splice write, the capture register's same-cycle cases and an arm in the
  cycle of a write to its RAM have no top-level test. ``ECC_CAPTURE.CELL``
  is not checked at the top, where the cell of a hit cannot be seen.
* Mutants M39 and M50 survive and are proved equivalent by
  ``make formal-mutants`` at 4, 8 and 16 links on the final RTL (a
  SymbiYosys induction on the RTL and the mutant side by side, every net of
  the same name asserted equal, the RAM macros cut out so that both copies
  read the same data). eqy was not used, because it starts each unpaired
  register from any state and cannot state M39's rule that the used flags
  may differ only while the match register is low. The proofs take both
  copies from the same start state, and run outside ``make formal``
  because, with M80's, they take over an hour. M39 took 165 s, 161 s and
  1,252 s at 4, 8 and 16 links, and M50 8 s, 42 s and 107 s, on a loaded
  machine.
* Mutant M72 (the queue's view of the next load) is caught by the view
  check of the 16-link queue run and not by the 4-link run.
* Region-of-interest accepts: the masked long and shortened runs draw masks
  uniformly from the non-empty sets of links, so masks average eight links
  and one-link masks are rare there (they are tested directly at 16, 8 and
  4 links). No test reads the counters between the counts of one command,
  which the specification allows to split (design-review row 47). The
  mutant draw has no fault for a conditional operator, so the record's
  selects from the held word have no mutant row.
* The trigger unit's split into the unit and its command intake was checked
  equivalent through a synthesized netlist (old RTL against the netlist of
  the new, and the new against the same netlist), not RTL to RTL, and with
  registers left free rather than paired. The walker's change for timing
  was checked equivalent to the walker before it at 16 links only, with
  the RAM wrapper as a black box.
* The register block's read answer comes three cycles after the address,
  and up to three reads can be open.
* The top-level tests check that busy rises with the triggers in flight
  and the buffer level, but not that it is low while ``STATUS.IDLE`` is
  set. The first idle cycle after a drain, where the specification lets
  busy show the level of the last active cycle, is therefore not checked at
  the ports (the register block's unit test drives ``STATUS.BUSY`` from its
  input only).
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
* In the readout runs with every link clustered, the testbench holds back
  the hits that would put a link's next header more than LATE_MARGIN - 2
  crossings behind NOW, because h would close that link's crossing late
  and its hits would be late hits. That was 3 pixels of 47,084 in the shortened run and 179 of 334,524
  over 100,000 cycles. The unclustered
  target runs need no such cap, because their hits fit the link's word
  rate.
* The top-level model writes every word of a clustered list at the list's
  close, while the block can write a cluster pushed out of a full table
  earlier, and it checks the quota of a clustered link by hits, not words,
  which only makes it more cautious. Bank errors in a cluster's size word
  have no top-level test, because an injection armed while the block is
  idle lands on a list's first word. The banks assert, and do not handle, a
  close between a cluster's two words, which the queue never sends.
* Some clustering cases have no top-level test. No top-level test resyncs
  a clustered link or relocks one on the crossing in which it unlocked, and
  the lists that the babbling clustered link's unlocks close carry the error
  flag, which the model checks for their framing only (test plan row C19).
  No top-level test drops a clustered link's hits before the finder in a
  list that the model follows, because the cluster tests leave the policer
  at its reset rate and hold back late hits (design-review row 49). No run
  measures the readout time that the finder adds where a window completes
  after its accept (row 54), and no test, in a unit or at the top, lets a
  double error change a cluster word's kind, which the specification lists
  as a limit (row 52).
* The changes of this release were checked for equivalence as follows.
  The queues' steering view was proved equal to the one before it
  (both reduced to generic gates, register by register). For the lane's
  check stage, the three arithmetic identities its new tests rest on were
  proved at full width by SymbiYosys, but the sequential check of the old
  link ingress against the new one gave no answer past step 8, and the
  lane's later change to NOW of the word's own cycle changes its behaviour
  on purpose. The matcher's registered head match is compared with the
  direct compare it replaces by a bound assertion in every simulation. The
  queue word's new width at 16-bit crossings leaves every bit of the 32-bit
  word in place, which was argued from the code and not proved. The
  equivalence scripts are not part of the project.
* CI (``bash .ci/run``) passed on a clean clone of the final tree on
  eight cores in 4,624 s, while the layout's equivalence check, the
  gate-level tests and the long runs shared the machine (925 test cases
  passed, 0 failed, 4 listed known failures, with coverage, 31 formal tasks
  and 112 mutant rows as above). CI aims at
  half an hour and misses it. On two cores of the same machine (the run
  held to them with ``taskset``), a tree a few test changes and the
  crossing counter's change before the final one took 89 minutes for the
  installation, lint, the tests and elaboration alone (832 test cases
  passed, 0 failed), and was stopped once coverage had started. A whole
  run on two cores therefore takes well over the 120 minutes that a
  two-core CI machine allows.
* stall65k (``make test-long``) took 3,336 s of simulation on the final
  tree, with four long runs at a time beside a CI run, and 1,767 s on the
  tree before with less load, against the 3,600 s wall-clock limit that
  ``make test-long`` gives each run, so it can time out on a heavily
  loaded machine.
