Design review
=============

Before the RTL was written, the design was checked by working concrete cases
through it. These were operations that meet on the same state, full queues,
errors and resets in mid-operation, and the design's budgets. Cases 1 to 13
came from the first pass and cases 14 to 19 from a second one. The crossing
lifecycle model found cases 20 to 22 in the rules as first written, and a pass
over the matcher's RAM storage and list walk found cases 23 to 26. A second
pass over the changed walk, which chases a list from the link RAM's read data
and chooses its offers a cycle ahead, found cases 27 and 28. The top-level
stall tests of the 4-link build found case 29, and a relock on h found case
30. A pass over the plan for error correction on the banks found cases 31 to
40, a pass over the plan for region-of-interest accepts found cases 41
to 47, a pass over the plan for clustering found cases 48 to 57, and a
pass over the plan for hot-pixel masking and occupancy maps found cases 58
to 63. That pass also recounted the monitors' flops (about 1,400 a link)
and the margin of a quiet pixel below the confirmation count (over
4 x 10\ :sup:`4` times its rate), which the architecture now gives. Each
row gives the failing case, its severity, the fix, and the test or run that
covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A slow link that unlocks can never relock. The horizon moves to the
       slowest locked link and every later header of the unlocked link is
       older than h. A link silent for 256 crossings aliases.
     - high
     - An unlocked link counts as NOW - LATE_MARGIN in the horizon, and a
       locked link that h passes unlocks and relocks by the locking rule.
     - ``test_link_relock_while_others_run``,
       ``test_hit_after_its_crossing_was_read_is_late`` (top)
   * - 2
     - A relock goes back to a crossing already closed, so a second marker
       leaks a list or files hits under a later crossing.
     - high
     - A link relocks only on a crossing after every crossing it has closed.
     - ``test_relock_refused_on_a_closed_crossing`` (top)
   * - 3
     - Pin counts alias across laps while a stalled port holds the collector,
       and a later trigger waits for a crossing the ring guard never lets in.
     - high
     - A window is pinned only once its last crossing is below
       g + RING_DEPTH. The trigger waits unpinned in order and is tested for
       expiry when it pins. An accept with bcid not below ORBIT_LEN is a
       command error with an expired fragment.
     - ``test_stalled_port_with_triggers_arriving`` (top, ring64; stall650 in
       the long runs)
   * - 4
     - Without an orbit reference the bcid is unrelated to the machine's, so
       after a disable and enable no link locks.
     - high
     - BC0 with the strobe loads bcid 0, the counter runs through disable, a
       misplaced BC0 is counted, and before the first BC0 no link locks and
       every accept is expired.
     - ``test_bc0_and_enable_at_any_orbit_phase`` (top)
   * - 5
     - Disable in mid-traffic cuts a fragment without tlast and loses
       accepts.
     - medium
     - Disable drains the block. Commands stop, links close, triggers finish,
       ports stop after tlast, and then the data path resets. STATUS.IDLE gates
       geometry writes.
     - ``test_disable_drains_fragments_in_flight`` (top)
   * - 6
     - The pipelined horizon moves back when a link locks below a value it
       already published, so a hit reaches its bank after its marker.
     - high
     - The registered h only moves forward, and lock, late, deskew and close
       decisions use that one value.
     - ``test_relock_of_the_slowest_link_at_every_strobe_phase`` (top); the
       ingress checker's assertion that h never moves back, in every test
   * - 7
     - A stalled spy port stops physics once the collector is held.
     - medium
     - None in the architecture. The specification states the effect, and
       busy rises while a pin holds the collector past its retention.
     - ``test_spy_stall_alone`` (top, long runs)
   * - 8
     - The 2048 x 11 link RAM has no macro with two ports.
     - medium
     - Four pointers per 64-bit row of four 128x64 register files, written
       through the bit mask, with a same-row bypass.
     - ``test_link_ram`` and the free-list tests of the bank unit testbench
   * - 9
     - Crossings before enable are stored behind the collector and their
       cells leak.
     - medium
     - The horizon never falls below e, and headers before e do not lock.
     - Every top-level test, which ends with USED_CELLS 0 after the drain
   * - 10
     - At 4 and 8 links a marker for an empty crossing overtakes hits of an
       older crossing bound for the same bank.
     - high
     - Markers travel in the link's stream in crossing order, under the
       deskew test and the same-bank rule of the head window.
     - Top-level runs links8 and links4
   * - 11
     - A close races a hit still inside the ingress, so the hit reaches the
       queue after its marker.
     - high
     - The ingress decides every close at its late-check stage with the same
       h and passes it in order with the words.
     - ``test_hits_in_the_cycle_before_a_closing_strobe`` (top)
   * - 12
     - Per-list truncation breaks the prefix rule across a window.
     - medium
     - A link's part of a fragment ends at its first flagged list, and the
       later lists' stored counts go to its dropped count.
     - ``test_link_relock_while_others_run``,
       ``test_hit_after_its_crossing_was_read_is_late`` (top);
       ``test_truncation_cases`` (matcher unit)
   * - 13
     - A LATE_MARGIN above about 31 overflows the queues of healthy links
       while one link is silent.
     - medium
     - LATE_MARGIN is at most 24 and a larger write gets SLVERR.
     - ``test_late_margin_24_with_silent_link`` (top)
   * - 14
     - ORBIT_LEN written after the first BC0 leaves the counter out of phase
       for good, so no link locks and accepts expire.
     - high
     - While ENABLE is clear every BC0 reloads bcid 0, and a write to
       ORBIT_LEN clears LOADED until the next BC0.
     - ``test_orbit_len_written_after_first_bc0`` (top)
   * - 15
     - Hits lost between an unlock and a quick relock show as a clean empty
       crossing.
     - medium
     - On relock every crossing the link had not closed below the locking
       crossing is closed with the error and truncated flags. Each close while
       the link is unlocked, by h or by the relock, takes the hits dropped
       since the link's previous close.
     - ``test_link_relock_while_others_run``,
       ``test_relock_after_link_error_carries_dropped_count``,
       ``test_unlocked_hits_with_crossings_closed_by_h`` (top); model tests of
       unlocked drops
   * - 16
     - A long stall of a port needs unbounded storage for close records, or
       loses them.
     - high
     - A close that meets a full queue waits in one pending close per link,
       and later closes merge into it with the lost flag. Merged crossings
       still get one marker each.
     - ``test_stalled_port_with_triggers_arriving`` (top); overflow and
       pending-close tests of the queue unit testbench
   * - 17
     - An accept held for most of an orbit by a low cmd_tready extends to
       the next orbit's crossing and returns its hits.
     - medium
     - An accept taken after cmd_tready was low for ORBIT_LEN - LATENCY
       strobes in a row is expired.
     - ``test_accept_after_long_backpressure_expires`` (top)
   * - 18
     - 16-bit crossing counts alias after a stall of about 0.8 ms, and the
       block stores hits under crossings 65,536 later.
     - high
     - Crossing counts that are compared are 32 bits (NOW, h, S, g, link and
       trigger crossings). Queue and network words carry 16 bits, which only
       name a ring slot. The collector counts the lag of g behind NOW
       rather than comparing the two, and an accept at a lag of
       2\ :sup:`31` - 16 or more is expired, so no compare of the directory
       unit wraps in a stall of any length. The lag stops at
       2\ :sup:`32` - 1 (107 s), and the block then needs a disable.
       The directory tag is taken from the same 16 bits wherever it is
       written or compared, because the bank writes it from the marker's
       network word.
     - ``stall_past_two_to_the_16`` (directory unit, run stall_16bit), in
       which a pin holds g for 65,581 crossings across the 32-bit wrap and
       every crossing is then freed in order;
       ``test_crossings_past_two_to_the_16`` (long run xing65k) and
       ``test_stall_past_16_bit_crossing_counts`` (long run stall65k), which
       take the whole block past crossing 65,536; run stall_wrap (directory
       unit, 16-bit crossings), which stalls to the lag limit and past the
       wrap; ``pins`` (formal), for any lag
   * - 19
     - A link that locks near the end of an orbit whose length is close to a
       multiple of 256 stores hits under the wrong crossing.
     - high
     - A link does not lock on a header whose low bits match two crossings
       between h and NOW.
     - ``test_lock_refused_while_header_bits_are_ambiguous``,
       ``test_lock_refused_on_an_alias_near_now_after_enable`` (top);
       ``test_stale_header_short_wrap`` (ingress unit)
   * - 20
     - The collector has committed g and is still freeing it when a trigger
       with first crossing g is admitted. The same-cycle rule does not expire
       it, so it pins a crossing whose lists are being freed.
     - high
     - Expiry is tested against the committed pointer. The collector reads a
       crossing's directory entries ahead and moves g at the commit, before
       the splices, so g is that pointer.
     - Crossing lifecycle model; ``admission_while_the_collector_frees``
       (directory unit, four builds)
   * - 21
     - A trigger's first pin lands a cycle after its admission, so the
       collector sees the crossing unpinned and frees it under the pin.
     - high
     - The collector makes no commit in the cycles after an admission until
       the first pin is visible (the collector's commit is held for two
       cycles after an admission).
     - Crossing lifecycle model; directory unit test
   * - 22
     - A silent link holds h, and another link's marker of g + RING_DEPTH
       writes slot g while g's lists are still being freed.
     - high
     - The ring guard uses g, which moves only after the collector has read
       the crossing's directory entries, so a new marker can take the slot
       while the old lists are spliced from the values already read.
     - Crossing lifecycle model; ``slot_reused_while_the_collector_frees``
       (directory unit, four builds)
   * - 23
     - A slot that issues its next read only when the registered answer
       brings the pointer reads its list at one hit every two cycles. A
       fragment whose only list holds 100 hits leaves at about 0.56 words a
       cycle, and lists longer than the 64-hit read-ahead pull a fragment
       down to the same rate.
     - high
     - The bank passes its link RAM's read data to the matcher one cycle
       after a walk read (``rsp_link``), and a slot whose read was just
       accepted reads the next cell from it. A list is read at one hit a
       cycle, and the answers keep their fixed latency, so the hit RAM ports
       are still reserved at issue. A list longer than 64 hits still leaves
       at one word a cycle once its buffered hits are gone, because one bank
       gives one read a cycle. That is stated as a limit.
     - ``test_single_list_rate``, ``test_lists_past_credit`` (matcher unit);
       ``rsp_link`` assertions of the bank front end checker (bank unit, top)
   * - 24
     - The first matcher design stored link words in 24 bits, but the
       fragment's link word carries four flags, a dropped count saturating at
       4095 and a stored count up to 4095. A babbling link's counts would
       wrap.
     - medium
     - Link words are stored as 28 bits (flags, dropped, stored). The entry
       table is seven macros wide (448-bit rows) and keeps one row of 16
       link words a buffer.
     - ``test_hit_cap``, ``test_truncation_cases`` (matcher unit)
   * - 25
     - The flop figure quoted for the entry table left out the link-word
       rows.
     - low
     - The table holds 12,672 bits in use (32 entry rows of 368 bits and two
       link-word rows of 448).
     - A figure only, no test
   * - 26
     - The matcher's design did not say that read_done rises for a fragment
       with no reads, which the packer waits for, nor which RAM gives the next
       pointer and when.
     - low
     - No change to the design. Both are now stated in the architecture.
       read_done rises once no slot of the trigger has a read left or in
       flight, and the pointer comes from the bank's link RAM, read with the
       data RAM and answered at the same fixed latency.
     - ``test_empty_fragment``, ``test_random_traffic`` (matcher unit);
       walk latency assertions of the bank front end checker
   * - 27
     - The plan raised read_done once no slot of the trigger had a read left
       or in flight. With the port stalled during a fragment of 48 lists,
       16 slots read their lists in full and the other 32 lists wait for a
       slot, so read_done would unpin the window and the collector would
       free lists not yet read.
     - high
     - No change to the design, which enters a trigger for read_done only
       after the sequencer has handed out its last list. The plan now says
       so.
     - ``test_spy_stall_alone`` and ``test_stalled_port_with_triggers_arriving``
       (top, ring64), which check that COLLECT stays at the stalled
       trigger's window; stall650 and spystall512 in the long runs
   * - 28
     - The fetch could read a hit RAM row in the cycle its second hit is
       written, and the register file would return the old row.
     - medium
     - No change to the design, where a hit counts for the fetch from the
       cycle after its write. The plan now states the rule.
     - ``a_fetch_arrived`` and ``a_no_read_of_written_row`` of the walker
       checker, in every matcher unit and top-level test;
       ``test_single_list_rate`` (matcher unit)
   * - 29
     - The trigger unit unpinned a window on the matcher's read_done, once
       every list of the window had been read. With the trigger's port
       stalled, the fragment had not left, so the collector passed a crossing
       of a trigger still in flight. At 4 links a window's lists always fit
       in the matcher's 16 list slots, and at 16 links they do whenever the
       window has at most 16 lists, so COLLECT ran on at NOW - R, busy never
       rose and storage never stopped during the stall.
     - high
     - A window is unpinned on its fragment's last beat (frag_done), in every
       build. Unpins are queued in the order the fragments end, two a cycle
       with physics first, and run one window at a time in WINDOW cycles.
       read_done now only lets the packer send a fragment's last word.
     - ``test_stalled_trigger_keeps_its_crossings``,
       ``test_spy_stall_alone`` and
       ``test_stalled_port_with_triggers_arriving`` (top, small4_ring);
       ``test_stalled_port_narrow_trigger_keeps_its_window`` (top, 16
       links); ``a_window_held_to_last_beat`` of the trigger unit checker;
       ``smoke`` (directory unit, pin wait, fragments ending together and
       slot reuse)
   * - 30
     - A relock that lands on h closes no crossing, because h has already
       closed every crossing below the locking crossing. The hits the link
       dropped since its last close are then counted in UNLOCKED_DROPS and in
       no list, so a babbling link with random headers loses hits that no
       fragment flags.
     - high
     - The lock carries those drops into the link's next close, normally
       the list of the locking crossing, which gets the truncated and error
       flags and stores its own hits as usual. The link's first lock since
       the enable carries nothing when it closes no crossing, because its
       drops belong to crossings before e, so the first list after a skewed
       start stays clean. Every later lock carries them, also a relock on e
       before the list of e is closed. One bit a lane, set at its first lock
       or close, tells the two apart. Once a link has locked or closed a
       crossing, every dropped hit reaches exactly one close, which the
       checker asserts.
     - ``test_relock_on_horizon_carries_drops``,
       ``test_relock_on_the_first_lock_carries_drops``,
       ``test_carried_count_saturates``,
       ``test_lock_at_enable_with_skew`` (ingress unit);
       ``test_relock_on_h_carries_unlocked_drops`` (top); ``a_close_takes_drops``
       of the link ingress checker
   * - 31
     - A slot's offer is refused while the bank pops a free cell, and the
       slot's next request, already chosen with its cell from ``rsp_link``,
       takes the popped cell's free-list link and walks a free cell or
       another list into the fragment.
     - high
     - A request chained from ``rsp_link`` is void unless the bank accepted
       a walk read of the same context and slot in the cycle before.
     - ``test_chase_after_refused_offer_is_void`` (bank unit)
   * - 32
     - A stuck double error in one cell's link is found by every pop of
       that cell, and each time the free list behind it is retired, so a
       bank loses nearly all its cells within a few turns of the ring.
     - medium
     - A popped cell is confirmed only once its own link reads clean, and a
       cell whose link is uncorrectable is retired with the chain behind
       it, once.
     - ``test_stuck_pointer_error_retires_cell_once`` (bank unit)
   * - 33
     - A 100-hit list with an uncorrectable hit at index 80, or a pointer
       error at index 70, cannot change a link word that has already left,
       so the data-error flag and the delivered count the feature asks for
       cannot be given for every error.
     - medium
     - Errors in the first 48 words of a link's part change the link word.
       Later ones show in the error trailer and, for a pointer, as filler
       words in place. The specification states the rule and its limit.
     - ``test_ecc_early_pointer_error_cuts_part``,
       ``test_ecc_late_pointer_error_fills_in_place`` (top)
   * - 34
     - A pop finds an uncorrectable link while a 10-cell splice is written
       before the outcome arrives, and retiring only the free count of the
       pop's cycle leaves 10 cells neither free nor retired.
     - medium
     - The cells retired are those chained in the free list in the cycle the
       outcome arrives, every splice written before it included, never-used
       cells excluded. A splice in that cycle starts the new list.
     - ``test_retire_count_with_splice_pending`` (bank unit); the cell
       invariant assertion of the allocator checker
   * - 35
     - Which write an arm hits, RETIRED_CELLS, the pop counters and the
       capture register depend on cycle timing, so a reference model
       cannot compute them in general.
     - medium
     - The specification says which values are exact and which are bounds,
       and how an injection armed while idle lands on a known word.
     - ``test_ecc_data_single_and_double``,
       ``test_ecc_pointer_errors_and_retire`` (top)
   * - 36
     - With a window of 15 crossings and 20-hit lists, holding each link
       word until every list of the link has its first 64 hits read delays
       every link by about 13 cycles, an 8 % rate loss.
     - medium
     - The hold covers only the slots that hold the first 48 words of the
       part, and ends 16 hits short of a slot's credit so that a long list's
       walk never waits for its own link word.
     - ``test_rate_window15_lists20`` and the 48-list rate test (matcher
       unit)
   * - 37
     - A write in the last cycle before the data path resets at the end of a
       drain takes the injection, and its used pulse is lost in that reset,
       so the arm is used a second time after the next enable.
     - medium
     - The bank's used flag and ``inject_used`` are reset by the block reset
       only.
     - ``test_ecc_injection_across_drain`` (top)
   * - 38
     - A list with filler words in place from a late pointer error, followed
       by an early cut in a later list of the same link, gives a stored
       count of hits that does not match the words that follow the link
       word.
     - medium
     - The stored count is the number of words that follow the link word,
       and early is decided by place in the part, so an early cut always
       comes before any filler in place.
     - ``test_model_ecc_place_rules`` (model self-test)
   * - 39
     - A cancel with an out-of-range bank is accepted by one rule and
       refused by another, and a second arm just after the used write can
       get either answer.
     - low
     - Out-of-range fields get SLVERR on any write. A second arm in the two
       cycles after the used write may get either answer, and Where
       requests meet lists it.
     - ``test_ecc_inject_register_rules`` (regs unit)
   * - 40
     - The filler word is a legal hit, and a void read can read a word that
       was never written.
     - low
     - The specification tells software to find filler words from the
       trailer, and the bank gates a void read's data and status before any
       register or counter.
     - ``a_void_read_gated`` (bank front end checker)
   * - 41
     - A region-of-interest command word held back by full slots clears the
       stall count at its own transfer, so its mask beat passes the stall
       test and the extension picks a crossing of the next orbit. With
       ORBIT_LEN 600, LATENCY 400 and the word held 250 strobes, the
       fragment carries the next lap's data without the expired flag.
     - high
     - The held word has a strobe count of its own, loaded with the stall
       count at the word's transfer and counting every strobe until the mask
       beat, and the stall test at the mask beat uses it.
     - ``roi_word_held_back_by_full_slots`` (directory unit);
       ``test_roi_command_word_after_long_stall`` (top)
   * - 42
     - A command word held across a disable completes after the next enable
       as a live trigger. A BC0 or an ORBIT_LEN write while disabled moves
       the bcids, so the window is one no accept asked for.
     - medium
     - A word held in any cycle in which the block is not running is stale,
       and its trigger is expired. ``STATUS.CMD_HELD`` shows a held word.
     - ``roi_word_through_resets`` (directory unit);
       ``test_roi_disable_between_beats`` (top)
   * - 43
     - A long gap between the two beats with ``cmd_tready`` high picks the
       next lap, although the block knows when the command started.
     - low
     - The held count takes every strobe from the command word's cycle to
       the cycle before the mask beat's, whatever ``cmd_tready`` does.
     - ``roi_gap_at_stall_limit`` (directory unit);
       ``test_roi_mask_beat_held_back`` (top)
   * - 44
     - The plan's claim that one-link accepts are bound by the directory
       pass is wrong by its own step count: with three lists the sequencer
       takes six steps against four cycles of the pass.
     - low
     - The time per trigger is the largest of the directory pass, the
       sequencer steps and half the fragment's words.
     - ``test_roi_one_link_rate`` (matcher unit)
   * - 45
     - A command word with opcode 0 sent as a mask beat is a legal mask, so
       the rule "a command word there makes the mask erroneous" is wrong.
     - low
     - The rule names command words with a non-zero opcode.
     - ``roi_accepts`` (directory unit); ``test_roi_erroneous_masks`` (top)
   * - 46
     - The sequencer's register of links is not defined for an expired
       trigger, which must give the header words only.
     - low
     - For an expired trigger the register starts empty and the fragment
       ends at the mask word.
     - ``test_roi_masks`` (matcher unit); ``test_roi_expired`` (top)
   * - 47
     - A counter clear between the transfer and the command-error check
       splits one command's counts.
     - low
     - The specification gives the cycle of each count (Counters). The
       split is allowed, not removed.
     - No test checks the split
   * - 48
     - A size word can carry the cluster code in bits 8:0 (a split cluster
       with ToT sum 7 and all flags gives 0x081081FF, and so does any full
       cluster with a saturated sum and all flags), and the units classify
       words one at a time. The matcher then cuts before a size word, a bank
       takes it for a new origin and asks for two cells, and a reader sees a
       cluster that was never sent.
     - high
     - The size word carries the row span (0 to 62) in bits 5:0, so its bits
       8:0 are never all ones. The queue, the bank and the matcher take a
       cluster's second word by its place after the origin word, never by
       its code.
     - ``a_size_word_without_code`` (cluster finder checker, in every
       cluster unit test); ``test_size_word_never_carries_the_code``
       (model); ``test_cluster_pointer_errors`` (matcher unit, pointer and
       hit errors in a size word's cell, size words that carry the code).
       No size word with the code reaches the matcher at the top level
   * - 49
     - Policer, lock and late drops happen before the finder, so the stored
       words of a list are not a prefix of the clusters of the hits the link
       sent. Three touching hits with the third policed give a size word of
       two pixels that no prefix of the model's words has.
     - medium
     - The stored words are a whole-cluster prefix of the clusters of the
       hits that reached the finder. Drops before the finder count hits and
       drops after it count words, and the specification gives the model's
       rule for a truncated clustered list.
     - ``test_policed_third_hit_leaves_a_pair``,
       ``test_part_of_whole_and_truncated_lists`` (model);
       ``test_cluster_quota_drops_and_truncation`` (top, drops after the
       finder). Drops before the finder have no top-level test
   * - 50
     - A filler word in place reads as an origin word, and the trailer does
       not say where the fillers are, so an odd run of fillers takes the
       next list's first hit as a size word.
     - medium
     - On a link whose trailer bit is set, every 0xFFFFFFFF word is a filler
       and is set aside before the code is looked at. The origin word
       0xFFFFFFFF, which needs one pixel hit twice, is listed as a limit.
     - ``test_cluster_bank_errors_on_pairs`` (top, filler words in place
       of an origin word, its size word and the next hit);
       ``test_cluster_first_origin_pointer_errors`` (matcher unit)
   * - 51
     - Nothing in a fragment says which links are clustered, so a reader
       without a register dump cannot tell an origin word from a hit.
     - medium
     - Header word 0 bit 24 says that a cluster mask word with the
       ``CLUSTER_ENABLE`` bits in force follows header word 3 and the mask
       word.
     - ``test_cluster_mask_word`` (matcher unit);
       ``test_cluster_mixed_links_with_roi_accepts`` (top)
   * - 52
     - A double error in bits 8:0 of an origin word or a hit changes its
       kind, so one data error can spoil the framing of two or three words,
       and an early pointer error in the same cell can cut a pair.
     - low
     - Listed as a limit of the specification. The matcher frames by the
       pair's place, not by the code of an uncorrectable size word.
     - ``test_cluster_pointer_errors``, ``test_cluster_random_errors``
       (matcher unit, size words that carry the code are framed by place). A
       word whose kind a double error changes is not tested, and neither is
       the top level
   * - 53
     - The compare highest column >= column - 1 fails at column 0 and row 0
       when the wider value is unsigned, so no hit there would ever join a
       cluster.
     - low
     - The compares are lowest <= column + 1 and highest + 1 >= column, and
       the same for rows, with the + 1 one bit wider.
     - ``chip_edges`` (cluster unit, columns 0 and 511 and rows 0 and
       1023); ``test_edges_join_without_wrapping`` (model)
   * - 54
     - The claim that the finder adds nothing to readout fails at LATENCY
       20, WINDOW 3, OFFSET 0 and LATE_MARGIN 16, where the accept leads the
       window-complete strobe by only 10 cycles.
     - low
     - The finder adds up to 11 cycles where the window completes after the
       accept, and nothing when LATENCY >= LATE_MARGIN + WINDOW - OFFSET + 3.
     - ``a_close_latency`` (cluster finder checker, in the cluster unit
       tests and every top-level test with a clustered link). The readout
       this adds has no top-level test
   * - 55
     - A pair grant's effect on the link count, the pool count and
       ``USED_CELLS`` is not given, and a total that counts grant events
       drifts down by one at each pair's release.
     - low
     - A pair moves the link count, the block total and busy by two and the
       pool by the cells it gave, and the write-back bypass carries the +2.
     - ``test_pair_quota_against_model``,
       ``test_pair_refused_with_one_cell_left`` (bank unit, with
       ``used_cells`` checked every cycle); the buffer manager checker in
       every top-level test with a clustered link, among them
       ``test_cluster_quota_drops_and_truncation``
   * - 56
     - A lone hit with ToT 15 and all flags set is said to leave unchanged
       and also to leave with ToT 14.
     - low
     - A one-pixel cluster leaves as its hit word, unchanged, except that
       this hit is sent with ToT 14.
     - ``tot_saturation_and_lone_code`` (cluster unit);
       ``test_lone_hit_with_the_code_is_sent_with_tot_14`` (model)
   * - 57
     - The architecture moves the boundary past every full cluster behind
       the oldest, which can take a full cluster with an open one before
       it, and does not say when a join that fills the oldest cluster moves
       the boundary.
     - low
     - The boundary moves past the oldest held cluster and the run of full
       clusters directly behind it. A join that fills the oldest moves it in
       the next cycle.
     - ``full_table``, ``size_limit`` (cluster unit);
       ``test_full_cluster_waits_behind_an_open_oldest`` (model);
       ``cluster-conserve``, ``cluster-reach`` (formal)
   * - 58
     - Masked hits leave no trace in the fragment. Link 5 masks pixel P and
       sends A, P and B in one crossing, the list stores A and B with no
       flag, so stored + dropped is 2 against 3 sent, and nothing tells a
       reader that a mask was at work, while an automatic entry takes
       effect at a moment software does not see.
     - medium
     - A list gets a masked flag when its link's mask removed one of its
       hits, carried by the marker into the directory. A fragment with such
       lists has bit 25 of header word 0 set and a masked-links word, and
       for those parts stored + dropped + masked equals the hits sent. The
       flag does not end a part.
     - ``test_mask_hot_pixel_mid_window``, ``test_masking_with_quota_drops``
       (top); ``test_masked_links_word`` (matcher unit)
   * - 59
     - ``MAP_CLEAR`` brings back the old count of a hit in flight. A hit
       reads row r with a count of 10\ :sup:`6` a cycle before the clear
       and writes 10\ :sup:`6` + 1 after it, which also sets the row valid
       again.
     - medium
     - The clear also marks as invalid the row data that hits in flight
       have read, so the map counts exactly the hits of words presented
       from the write's ``BVALID`` cycle on.
     - ``map_clear_every_phase`` (monitor unit, the clear at every cycle
       phase of a burst on one region); ``test_map_clear_mid_burst`` (top)
   * - 60
     - A stuck pixel escapes through a wrapping candidate count. At
       HOT_INTERVAL 16 a pixel firing in every crossing brings a 16-bit count
       back to 0, below HOT_THRESHOLD, so it is nominated and dropped in
       every interval.
     - medium
     - The candidate count saturates at 65,535.
     - ``stuck_pixel_at_interval_16`` (monitor unit) and
       ``stuck_pixel_at_interval_20`` (monitor unit, long), a pixel firing
       in every cycle and in every crossing; ``candidate_count_saturates``
       (monitor unit)
   * - 61
     - A stage added for the mask moves enable, disable and resync by a
       cycle. With the word delayed and the controls not, the hit of the
       cycle before a disable is ignored, the word of the enable cycle is
       taken, and a resync also drops the word before it.
     - medium
     - The compare runs in the lane's extension stage and adds no cycle.
       Should a stage be added, every control that the lane samples is
       delayed with the word.
     - ``test_mask_enable_disable_resync_cycles``,
       ``test_enable_and_disable_take_effect_at_bvalid_masked``,
       ``test_relock_on_e_carries_the_drops_since_the_unlock_masked`` (top,
       the enable, disable and resync cycle checks with masking on)
   * - 62
     - One pixel can sit in two mask entries. Software writes P into entry 7
       while P is automatic entry 2, or a confirmation of P meets a software
       write of P. ``HOT_CLEAR`` or freeing one entry then leaves P masked,
       and a masked hit's count has no single home.
     - low
     - A write of a pixel that another valid entry holds gets SLVERR, and a
       confirmation whose pixel a write of the same cycle sets is dropped.
     - ``duplicate_write_refused``, ``write_against_insert`` (monitor
       unit, with the monitor checker's assertion that no pixel is held
       twice); ``test_duplicate_mask_write_refused``,
       ``test_mask_write_meets_confirmation`` (top)
   * - 63
     - A map read has no bound in cycles. When the strobe stops and a
       locked link sends a hit of a new region in every cycle, the read
       never finds the port free, and every later register response waits
       with it.
     - medium
     - After 16 cycles of waiting the read takes the port, and the one hit
       that loses its count is counted in ``MAP_MISSED``. The response comes
       at most 24 cycles after the address.
     - ``test_map_read_bound_no_strobe`` (top); ``read_bound_under_full_load``
       (monitor unit); ``monitor_read_cycles`` (regs unit)
