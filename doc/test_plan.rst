Test plan
=========

The block is verified at the top level against the reference model. The
top-level testbench (``dv/top``) drives every port of ``akt_top`` with cocotb,
runs the same stimulus through the reference model (``dv/model``) and compares
every fragment, every counter and the register reads. Each unit also has a
testbench of its own (``dv/unit/NAME``) with a small model of that unit, which
reaches cases the top level can only reach slowly or not at all. The
assertions in the bound checker modules run in every test. Formal proofs, most
of them on a build cut down in size, cover the network's delivery bound
(``formal/network``), the cell ownership of one bank front end and its
allocator (``formal/bank``), both bank codes (``formal/secded``), one ingress
lane queue (``formal/queue``), the fragment builder's beat order
(``formal/fragment``), the bank closes against the collector and the pin
rules, hand-off order and hand-off progress of the trigger unit
(``formal/directory``), the trigger unit's framing of one- and two-beat
commands for any command stream and its expiry of a held command word
(``formal/trigger``), the cluster finder's pixel count and close order
(``formal/cluster``), and the pixel monitor's unique entries and map counts
(``formal/monitor``). The crossing lifecycle and the link-RAM pipeline, with
the matcher's pointer chase, are checked as Murphi models (``model/``).

Where each set runs:

.. list-table::
   :header-rows: 1

   * - Set
     - Written as
     - Run by
   * - Top-level tests
     - (top), in ``dv/top/runs.txt``
     - ``make test`` on the simulator and ``make coverage`` on Verilator
   * - Unit tests
     - (NAME unit), in ``dv/unit/NAME/runs.txt``
     - ``make test``, and for the bank, cluster, directory, matcher,
       monitor, network, queues and regs units also ``make coverage`` (the
       runs in ``dv/coverage/runs.txt``)
   * - Reference model checks
     - (model), ``dv/model/test_*.py``
     - ``make test``
   * - Long runs
     - (long), in ``dv/top/long/runs.txt``
     - ``make test-long``, outside CI
   * - Proofs (network, bank cells, bank codes and others)
     - (formal)
     - ``make formal``
   * - Protocol models
     - (Murphi)
     - ``make model``, outside CI

Watchdogs
---------

Every wait on the design is bounded in clock cycles, so a hang fails the
test that met it with a message naming the wait, and the tests after it
still run. The runner's wall-clock limit (``TEST_TIMEOUT``, 600 s) is only a
last resort. Most bounds are set from the test's own traffic:

.. list-table::
   :header-rows: 1

   * - Testbench
     - Bound
   * - Top level (``akt_env.py``), also on Verilator and the netlist
     - The test's cycle budget, by default its stimulus plus 2,000 cycles
       and 600 per command beat. A wait fails at its next poll after the
       budget, and the cycle loop itself ends a test still running 256
       cycles later, such as one stuck in a register access.
   * - Matcher unit
     - 1,000 cycles with work due and no accept, walk read, beat or
       read_done. Also a traffic budget: 100 cycles plus four directory
       latencies per fragment, and the cycles to read and send each hit of
       its window at the env's ready rates, counted as if fragments ran one
       after another from their release, with 1,000 cycles on top.
   * - Bank unit
     - 2,000 cycles with traffic pending and no word, walk read or splice
       taken, besides each wait's own limit. In the error tests a walk read
       must be taken within 100 cycles and a splice within 1,000.
   * - Register unit
     - 500 cycles an access, multiplied by the accesses queued when several
       are in flight.
   * - Directory unit
     - The final drain: one retention age in cycles, plus 2,000 cycles and
       500 for each trigger or command still to go. The other waits keep
       their own limits, set from the orbit or up to 40,000 cycles. A test
       stops 1,000 cycles after its first error.
   * - Network and queue units
     - The ports are checked against a cycle model in every cycle, so a
       stall mostly shows as a mismatch at once. A wait for a backlog to
       leave is bounded by the size of the backlog, and the final drain by
       a fixed 500 cycles (network) or 20,000 (queues).

The ingress unit runs in lock step with its model, and the gate-level reset
test runs for a fixed count of cycles, so neither waits on the design.

The runners note each test's result as cocotb logs it. When the wall-clock
limit ends a run, or the simulator stops, the tests that failed before it
are still reported by name, and the time-out counts as one more failure.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the project and runs the row's test there. Each row ends in one of these
outcomes:

.. list-table::
   :header-rows: 1

   * - Outcome
     - When
   * - killed
     - A test failed, a watchdog or a bound assertion included, whatever
       came after it (a time-out or a crash)
   * - survived
     - Every test passed
   * - survived (wall-clock time-out)
     - The run reached its wall-clock limit with no test failed
   * - survived (simulator stopped)
     - The simulator stopped in a test with no test failed
   * - does not build
     - No test started
   * - line gone
     - The row's text is not in its file exactly once

Only a kill passes. A survivor that no test can kill is waived in
``dv/mutants/waivers.txt`` with its reason, and an equivalent one is proved
so by ``make formal-mutants`` (``formal/mutants/prove.py``) at 4, 8 and 16
links. The proof elaborates the RTL and the mutant side by side, takes the
RAM macros out so that both read the same data and their inputs are
compared, pairs every net of the same name and proves all pairs equal by
induction from equal states. A net that the mutant changes on purpose is
left unpaired, and what the block can see of it is paired instead. For
M39 that is a bank's armed injection (match and not used).

Cover points
------------

Each unit has a cover module (``akt_*_cover``) that is bound like its checker
and listed in the unit's ``checkers.f``. Its cover points sit on the unit's
ports and interfaces, so they stay valid while the unit's internals change.
The register block's points also read its write decode. A few older points
live in the checkers themselves. Every point is a ``cover property``, which
Verilator counts with ``--coverage-user``. We do not use covergroups, because
Verilator records their bins but its ``get_coverage()`` returns 0.

``make coverage`` runs the list in ``dv/coverage/runs.txt``. It takes the
top-level runs with the most directed tests, and the unit testbenches that
reach what the top level does not (command errors, register-port timing,
network backpressure and a bank holding off the network). The bank unit
testbench reads the frontend's link write enable rather than the same signal
on the allocator's interface port, because Verilator cannot resolve a
reference into an interface inside a generate loop.

It fails when any cover point of ``rtl/`` is never hit, when this document
names a point that the model does not have, and when a point of a cover module
is missing from this document. It also fails below 90 % of the lines or 90 %
of the branches of the shipped RTL (``rtl/akt.f``). Exclusions are kept in
``dv/coverage/exclusions.txt``, one place and its reason a line.

In the tables a cover point is written as module and label. An item with no
test says so.

Features
--------

The top-level tests of hot-pixel masking and occupancy maps run at 16, 8
and 4 links (runs mask16a to mask16h, mask8a to mask8h and mask4a to
mask4h), except the two shortened target tests, which run at 16 links in
targets_mask. The monitor unit testbench (``dv/unit/monitor``) drives a
monitor's interfaces directly and sets NOW itself, so that intervals of
2\ :sup:`16` and 2\ :sup:`20` crossings run in reasonable time. A second
testbench there (the monitors unit) drives every monitor of a 4- or 16-link
build, and the register unit's monitor tests run at 16, 8 and 4 links.

.. list-table::
   :header-rows: 1
   :widths: 4 30 40 26

   * - #
     - Feature
     - Tests
     - Cover points
   * - F1
     - Reset, with ports quiet in reset, the block idle after it and an access
       in the first cycle after reset taken
     - ``test_reset_in_mid_traffic_and_first_cycle_access`` (top);
       ``test_short_reset_clears_every_counter``,
       ``test_short_reset_while_a_bank_reads_an_error``,
       ``test_masked_pixel_through_a_short_reset`` (top, rst of 1 to 3
       cycles, fault16c, fault16d, fault16f, fault4a and fault4b);
       ``reset_in_mid_access`` (regs unit); ``reset_drops_events_in_flight``
       (regs unit, regs_reset_16 and regs_reset_4);
       ``short_reset_while_the_lane_masks`` (monitor unit); the reset tests
       of the ingress, queues, network, bank and matcher units;
       ``akt_regs_checker.a_zero_after_reset`` (counters and ECC capture at
       zero after the event reset until an event, in every run with the
       register block)
     - ``akt_regs_cover.c_address_before_data``
   * - F2
     - Crossing counter. NOW counts strobes, BC0 loads bcid 0, the bcid wraps
       at ORBIT_LEN and the orbit number steps
     - ``test_orbit_wrap_non_power_of_two``,
       ``test_bc0_and_enable_at_any_orbit_phase`` (top);
       ``test_counter_orbit``, ``test_orbit_wrap_3000`` (ingress unit)
     - ``akt_link_ingress_cover.c_bc0_first_load``,
       ``akt_link_ingress_cover.c_orbit_wrap``
   * - F3
     - BC0 reloads bcid 0 while ENABLE is clear, and a write to ORBIT_LEN
       clears LOADED
     - ``test_orbit_len_written_after_first_bc0``,
       ``test_bc0_and_enable_at_any_orbit_phase`` (top)
     - ``akt_link_ingress_cover.c_bc0_reload_while_disabled``,
       ``akt_link_ingress_cover.c_orbit_len_write_unloads``
   * - F4
     - Enable crossing e = NOW + 1 at the write's handshake, read in
       ENABLE_XING, with nothing before e stored
     - ``test_enable_and_disable_take_effect_at_bvalid`` (top);
       ``enable_crossing_and_pulses``, ``enable_crossing_of_a_held_write``
       (regs unit); ``test_enable_crossing_and_bcid_extension`` (model)
     - ``akt_regs_cover.c_enable``
   * - F5
     - Link words and commands taken from B + 1 after an enable and up to
       B - 1 before a disable
     - ``test_enable_and_disable_take_effect_at_bvalid`` (top, hits);
       ``test_accept_in_the_last_cycle_before_a_disable`` (top, accepts
       offered in every cycle across B); ``test_ctrl_takes_effect_at_bvalid``,
       ``test_command_in_cycle_b_is_an_error`` (model)
     - ``akt_trigger_unit_cover.c_accept_in_last_enabled_cycle``
   * - F6
     - Locking extension. An unlocked link locks on the latest crossing with
       the header's low bits, not before e or h
     - ``test_main_path_skew_backpressure`` (top);
       ``test_lock_at_enable_with_skew``, ``test_header_in_strobe_cycle``
       (ingress unit)
     - ``akt_link_ingress_cover.c_link_locks``
   * - F7
     - Ambiguous low bits at a non-power-of-two orbit refuse the lock
     - ``test_lock_refused_while_header_bits_are_ambiguous``,
       ``test_lock_refused_on_an_alias_near_now_after_enable`` (top);
       ``test_orbit_wrap_2820_ambiguous``, ``test_stale_header_short_wrap``
       (ingress unit)
     - ``akt_link_ingress_cover.c_link_locks``
   * - F8
     - Successor extension across the orbit end, with skipped crossings closed
       as empty lists
     - ``test_orbit_wrap_non_power_of_two`` (top); ``test_orbit_wrap_3000``
       (ingress unit); the seven tests of ``test_lane_successor`` (ingress
       unit, successor_16 and successor_4), whose links step their headers
       by random amounts within a page, across pages and into the next
       orbit at ORBIT_LEN 200 to 4095, send them back to back and around the
       strobe, and mix in order errors, error words, resyncs and late closes
     - ``akt_link_ingress_cover.c_close_skips_crossings``
   * - F9
     - An order error is counted in ERRORS and unlocks the link
     - ``test_link_relock_while_others_run``,
       ``test_relock_refused_on_a_closed_crossing`` (top);
       ``test_cluster_order_error_in_strobe_cycle`` (top, cluster16, cluster8
       and cluster4, a header in the cycle of a strobe); ``test_order_error``,
       ``test_order_error_into_next_orbit`` (a successor in the next orbit,
       ahead of NOW), ``test_header_in_strobe_cycle``,
       ``test_order_errors_relock`` (ingress unit)
     - ``akt_link_ingress_cover.c_link_unlocks_running``
   * - F10
     - link_error words dropped, counted in ERRORS, unlock the link
     - ``test_link_relock_while_others_run``,
       ``test_relock_after_link_error_carries_dropped_count`` (top);
       ``test_link_error_relock`` (ingress unit)
     - ``akt_link_ingress_cover.c_link_error_word``,
       ``akt_link_ingress_cover.c_error_on_header``
   * - F11
     - RESYNC unlocks a link, which relocks on a later header
     - ``test_link_relock_while_others_run``,
       ``test_lock_refused_while_header_bits_are_ambiguous`` (top);
       ``test_resync_relock`` (ingress unit)
     - ``akt_link_ingress_cover.c_resync_locked_link``,
       ``akt_regs_cover.c_resync``
   * - F12
     - Unlocked links drop hits and count them in UNLOCKED_DROPS
     - ``test_relock_after_link_error_carries_dropped_count`` (top);
       ``test_link_error_relock``, ``test_relock_on_horizon_carries_drops``
       (ingress unit)
     - ``akt_link_ingress_cover.c_unlocked_drop``
   * - F13
     - Close horizon as the maximum of e, NOW - LATE_MARGIN and the slowest
       locked link, never moving back
     - ``test_relock_of_the_slowest_link_at_every_strobe_phase``,
       ``test_late_margin_24_with_silent_link`` (top);
       ``test_relock_slowest_every_phase`` (ingress unit)
     - ``akt_link_ingress_cover.c_horizon_at_margin``
   * - F14
     - Late close. When h passes a locked link's crossing, the list gets the
       late flag, and later hits count in LATE_HITS
     - ``test_hit_after_its_crossing_was_read_is_late`` (top);
       ``test_relock_after_late_close_across_the_orbit_wrap`` (top,
       relock4), with headers one and three cycles after the strobe that
       takes h past the crossing, which may come before or after the late
       close; ``test_late_closes_in_a_row_raced_by_headers`` (top,
       links16c, each race of a window won either way);
       ``test_late_closes_in_one_window_race_their_headers_apart``,
       ``test_header_in_the_lag_of_a_late_close_may_come_first``,
       ``test_header_after_the_lag_of_a_late_close_relocks`` (model);
       ``test_late_close_and_silence`` (ingress unit)
     - ``akt_link_ingress_checker.c_late_close``,
       ``akt_link_ingress_cover.c_late_hit``
   * - F15
     - Error close, where h passes a crossing that an unlocked link has not
       closed
     - ``test_unlocked_hits_with_crossings_closed_by_h`` (top);
       ``test_late_close_and_silence`` (ingress unit)
     - ``akt_link_ingress_checker.c_forced_run``
   * - F16
     - Relock close. The run below the locking crossing closes with error and
       truncated, and the first list carries the dropped count. A lock that
       closes no crossing carries the count to the list of the locking
       crossing, unless it is the link's first lock since the enable. A
       relock on e before the list of e is closed carries the hits dropped
       since the unlock to that list, and the sum with the list's own drops
       saturates at 4095
     - ``test_relock_after_link_error_carries_dropped_count``,
       ``test_clean_start_with_skew_keeps_first_lists_clean``,
       ``test_relock_on_e_carries_the_drops_since_the_unlock`` (top,
       links16b and links16c, links8, links4 and small4_links);
       ``test_relock_on_e_carries_the_drops_since_the_unlock``,
       ``test_first_lock_clears_and_relock_on_e_carries`` (model);
       ``test_link_error_relock``, ``test_relock_on_horizon_carries_drops``,
       ``test_relock_on_the_first_lock_carries_drops``,
       ``test_carried_count_saturates``,
       ``test_lock_at_enable_with_skew`` (ingress unit)
     - ``akt_link_ingress_checker.c_relock_run``,
       ``akt_link_ingress_checker.c_run_dropped``,
       ``akt_link_ingress_checker.c_carried_drops``,
       ``akt_link_ingress_checker.c_lock_clears_drops``
   * - F17
     - Policer, a token bucket per link, with drops counted in POLICE_DROPS
     - ``test_policer_drops_counted_and_flagged`` (top);
       ``test_policer_truncation`` (ingress unit)
     - ``akt_link_ingress_cover.c_police_drop``,
       ``akt_link_ingress_checker.c_police_truncated``,
       ``akt_link_ingress_cover.c_close_truncated_with_count``
   * - F18
     - Queue overflow. Hits are dropped at a full queue, and closes are merged
       with the lost flag and never lost
     - ``test_stalled_port_with_triggers_arriving``,
       ``test_spy_stall_alone`` (top, ring64); ``overflow_and_pending_close``
       (queues unit)
     - ``akt_ingress_queues_cover.c_overflow_drop``,
       ``akt_ingress_queues_cover.c_marker_lost``,
       ``akt_ingress_queue_checker.c_overflow``,
       ``akt_ingress_queue_checker.c_pending_merge``,
       ``akt_ingress_queue_checker.c_pending_replaced``
   * - F19
     - Deskew, markers in crossing order and steering of a queue pair
     - Every top-level test; ``random_traffic``, ``pair_alternates``,
       ``look_ahead``, ``latency`` (queues unit)
     - ``akt_ingress_queues_checker.c_marker_sent``,
       ``akt_ingress_queues_checker.c_marker_out_of_crossing_order``,
       ``akt_ingress_queues_checker.c_pair_both``,
       ``akt_ingress_queue_checker.c_look_ahead``,
       ``akt_ingress_queue_checker.c_hit_past_marker``,
       ``akt_ingress_queues_cover.c_marker_flagged``,
       ``akt_ingress_queues_cover.c_marker_with_dropped_count``
   * - F20
     - Self-routing delivery through the network, registered backpressure,
       blocked counts and priority
     - Every top-level test; all tests of the network unit; the delivery
       bound (formal, 4x4)
     - ``akt_network_cover.c_input_held``,
       ``akt_ingress_queues_cover.c_net_held``,
       ``akt_network_cover.c_output_held``,
       ``akt_network_cover.c_blocked_count_saturated``,
       ``akt_network_cover.c_marker_delivered``,
       ``akt_network_checker.c_tracked_word``,
       ``akt_switch_element_checker.c_tie``,
       ``akt_switch_element_checker.c_saturated_contest``
   * - F21
     - Buffer quota with reserve, cap and shared pool per bank, and drops
       counted in QUOTA_DROPS
     - ``test_quota_drops_counted_and_flagged`` (top); ``test_quota``,
       ``test_shared_pool`` (bank unit)
     - ``akt_banks_cover.c_quota_drop``,
       ``akt_banks_cover.c_acquire_refused``
   * - F22
     - Truncation is sticky and stored hits are a prefix of what was sent
     - ``test_policer_drops_counted_and_flagged``,
       ``test_quota_drops_counted_and_flagged`` (top);
       ``test_sticky_truncation`` (bank unit);
       ``test_loose_link_keeps_prefix_rule`` (model)
     - ``akt_banks_cover.c_close_flagged_list``
   * - F23
     - Storage in linked lists per link and crossing, list closes to the
       directory
     - Every top-level test; ``test_random_traffic``,
       ``test_free_list_corners`` (bank unit, which reaches a bank holding
       off the network), ``test_burst_backpressure`` (bank unit)
     - ``akt_banks_cover.c_hit_stored``,
       ``akt_banks_cover.c_close_empty_list``,
       ``akt_banks_cover.c_close_long_list``,
       ``akt_banks_cover.c_net_held``
   * - F24
     - Collection in order once a crossing is retained, sealed and unpinned,
       read in SEALED and COLLECT
     - Every top-level test, which ends with USED_CELLS 0; ``smoke``
       (directory unit)
     - ``akt_banks_cover.c_splice_held``,
       ``akt_banks_cover.c_store_with_splice``
   * - F25
     - Ring guard. A link's words wait until c - g < RING_DEPTH, so a long
       stall stops storage and then resumes in order
     - ``test_stalled_port_with_triggers_arriving``,
       ``test_spy_stall_alone``, ``test_stalled_trigger_keeps_its_crossings``
       (top, ring64 and small4_ring); ``frontiers_hold``,
       ``ring_guard_hold_accounting`` (queues unit)
     - ``akt_ingress_queues_cover.c_close_past_ring``
   * - F26
     - cmd_tready high while enabled with fewer than MAX_TRIG in flight
     - ``test_back_to_back_triggers_sharing_crossings`` (top, also trig2)
     - ``akt_trigger_unit_cover.c_cmd_held_while_full``
   * - F27
     - Accepts of both classes, counted in ACCEPTS, and unknown opcodes
       dropped and counted in CMD_UNKNOWN
     - ``test_main_path_skew_backpressure``, ``test_register_map_rules``
       (top)
     - ``akt_trigger_unit_cover.c_accept_physics``,
       ``akt_trigger_unit_cover.c_accept_spy``,
       ``akt_trigger_unit_cover.c_accept_counted``,
       ``akt_trigger_unit_cover.c_cmd_unknown``
   * - F28
     - Bcid extension to t and the window t - OFFSET on, across the orbit end
     - ``test_orbit_wrap_non_power_of_two`` (top);
       ``test_enable_crossing_and_bcid_extension`` (model)
     - ``akt_matcher_cover.c_take_window_after_trigger``
   * - F29
     - Expiry when the counter was not loaded
     - ``test_bc0_and_enable_at_any_orbit_phase`` (top); ``smoke``
       (directory unit)
     - ``akt_trigger_unit_cover.c_accept_unloaded``
   * - F30
     - Expiry and command error for a bcid not below ORBIT_LEN, counted in
       CMD_ERRORS, whether the counter is loaded or not
     - ``test_bcid_past_the_orbit_before_the_counter_loads`` (top, roi16, roi8 and roi4);
       ``test_command_errors_before_the_counter_loads`` (model); ``smoke``
       (directory unit)
     - ``akt_trigger_unit_cover.c_cmd_error``
   * - F31
     - Expiry after cmd_tready was low for ORBIT_LEN - LATENCY strobes,
       also across a disable, each strobe taken with cmd_tready of its own
       cycle
     - ``test_accept_after_long_backpressure_expires``,
       ``test_stall_count_at_the_limit_across_an_enable``,
       ``test_stall_count_edges_in_plain_traffic`` (top, fault16a, fault16b
       and fault4a); ``smoke``,
       ``stall_through_datapath_reset``, ``stall_strobes_by_their_own_cycle``,
       ``stall_strobes_by_their_own_cycle_short_orbit`` (directory unit);
       ``test_stall_limit_is_exact_for_an_accept`` (model); ``trigger-held``
       (formal)
     - ``akt_trigger_unit_cover.c_expired``,
       ``akt_trigger_intake_cover.c_limit_by_the_last_strobe``,
       ``akt_trigger_intake_cover.c_strobe_before_the_run``
   * - F32
     - Expiry when the window's first crossing was collected or is before e,
       or when the accept came at a lag of 2\ :sup:`31` - 16 or more or after
       the lag stopped
     - ``test_trigger_after_collection_expires`` (top, also ring64);
       ``smoke`` (directory unit); ``stall_past_the_lag_limit`` and
       ``stall_past_the_crossing_wrap`` (directory unit, run stall_wrap, the
       lag limit one crossing short and at the limit, scaled to 16-bit
       crossings)
     - ``akt_trigger_unit_cover.c_expired_at_admission``,
       ``akt_matcher_cover.c_take_expired``,
       ``akt_trigger_intake_cover.c_expired_by_lag``
   * - F33
     - Pinning in trigger order when the window fits below g + RING_DEPTH,
       and a younger trigger passed by g expiring at admission
     - ``smoke`` (directory unit, pin wait and ring wait past the guard);
       ``test_stalled_port_with_triggers_arriving`` (top)
     - ``akt_trigger_unit_cover.c_admitted``,
       ``akt_trigger_unit_cover.c_guard_hold``,
       ``akt_trigger_unit_cover.c_pin_and_unpin``
   * - F34
     - Fragment format, with header words, link words in link order, hits in
       window and arrival order, and expired fragments of four words
     - Every top-level test; ``test_random_traffic`` (matcher unit);
       ``test_hand_case`` (model)
     - ``akt_matcher_cover.c_take_physics``,
       ``akt_matcher_cover.c_take_spy``,
       ``akt_matcher_cover.c_read_done``,
       ``akt_matcher_cover.c_walk_held``, ``akt_banks_cover.c_walk_held``,
       ``akt_matcher_cover.c_list_longer_than_eight``,
       ``akt_trigger_unit_cover.c_trigger_waits_for_matcher``
   * - F35
     - A link's part ends after its first flagged list, and at 4095 hits,
       with the rest added to the dropped count
     - ``test_truncation_cases``, ``test_hit_cap`` (matcher unit);
       ``test_truncated_link_example`` (model)
     - ``akt_matcher_cover.c_list_flagged``
   * - F36
     - Packing of two words a beat, tkeep 0x0F on a last beat of one word,
       tlast, and beats held while tready is low
     - Every top-level test (the port checker); ``test_packing`` (model)
     - ``akt_fragment_builder_cover.c_physics_last_half_beat``,
       ``akt_fragment_builder_cover.c_physics_last_full_beat``,
       ``akt_fragment_builder_cover.c_spy_last_half_beat``,
       ``akt_fragment_builder_cover.c_spy_last_full_beat``,
       ``akt_matcher_cover.c_single_word_end``,
       ``akt_matcher_cover.c_pair_end``
   * - F37
     - Each port in trigger order, and a stall of one port stalling only that
       port
     - ``test_spy_stall_alone`` (top, ring64),
       ``test_main_path_skew_backpressure`` (top)
     - ``akt_fragment_builder_cover.c_physics_stalled``,
       ``akt_fragment_builder_cover.c_spy_stalled``,
       ``akt_fragment_builder_cover.c_spy_stalled_physics_moves``,
       ``akt_matcher_cover.c_builder_held``
   * - F38
     - Spy share of the matcher set by SPY_WEIGHT
     - ``test_spy_weight``, ``test_spy_weight_lowered`` (matcher unit);
       ``test_spy_weight_lowered_while_both_contexts_read`` (top, fault16g
       and fault4c)
     - ``akt_matcher_cover.c_both_contexts_busy``,
       ``akt_trigger_unit_cover.c_both_classes_ready``
   * - F39
     - busy from triggers in flight, from used cells, and from a pin holding g
       past its retention
     - ``test_back_to_back_triggers_sharing_crossings``,
       ``test_busy_from_buffer_level``,
       ``test_stalled_port_with_triggers_arriving`` (top)
     - ``akt_trigger_unit_cover.c_busy_triggers``,
       ``akt_trigger_unit_cover.c_busy_cells``,
       ``akt_trigger_unit_cover.c_busy_held``, ``akt_regs_cover.c_busy``
   * - F40
     - Register map, with reset values, read back, read-only and reserved bits
     - ``test_register_map_rules`` (top); ``header_offsets_and_reset_values``,
       ``writable_fields_round_trip``, ``status_fields`` (regs unit)
     - ``akt_regs_cover.c_write_error``, ``akt_regs_cover.c_read_error``
   * - F41
     - Responses in request order, a read three cycles after its address
     - ``back_to_back_accesses``, ``random_accesses``, ``reads_in_a_row``,
       ``reset_in_mid_access`` (regs unit); ``akt_regs_checker.a_read_latency``
     - ``akt_regs_cover.c_write_response_held``,
       ``akt_regs_cover.c_read_response_held``,
       ``akt_regs_cover.c_data_before_address``
   * - F42
     - Counters, 32-bit and saturating, a read showing events up to three
       cycles before it samples the counter, and COUNTER_CLEAR
     - ``test_register_map_rules`` (top); ``counters_follow_events``,
       ``counters_saturate``, ``counter_clear_wins``, ``counter_read_sample``
       (regs unit)
     - ``akt_regs_cover.c_counter_clear``
   * - F43
     - Disable drain. Commands stop, triggers finish, ports stop after tlast,
       and DRAINING is followed by IDLE
     - ``test_disable_drains_fragments_in_flight``,
       ``test_bc0_and_enable_at_any_orbit_phase`` (top);
       ``test_disable_and_enable_again`` (model)
     - ``akt_regs_cover.c_disable``, ``akt_regs_checker.c_drain``,
       ``akt_trigger_unit_cover.c_drain_with_triggers``
   * - F44
     - Hits still queued when the drain ends are discarded and counted
       nowhere
     - ``test_hits_queued_when_a_drain_ends_are_discarded`` (top, ring64 and
       small4_ring), with a disable while a stalled port holds the ring,
       counters still while idle and no discarded hit in a later fragment
     - None
   * - F45
     - Build parameters: NUM_LINKS 4, 8 and 16, RING_DEPTH 64 to 1024,
       MAX_TRIG 2 to 16, read in BUILD
     - Top-level runs links16, links8, links4, ring64, ring1024, trig2, and
       small4_ring and small4_links (4 links, 64 crossings);
       ``test_register_map_rules`` (top)
     - ``akt_network_cover.c_every_output_moves``,
       ``akt_ingress_queues_cover.c_net_all_ports``
   * - F46
     - Lossless matching and readout time at 75 % load
     - ``test_lossless_100k_cycles_readout_time`` (long)
     - None
   * - F47
     - Isolation of a babbling link and fair sharing of the pool. With the
       link babbling on recent crossings or on headers of random low bits,
       every part of it without the lost, error, late and truncated flags has
       a dropped count of 0 and holds, in order, all the hits sent after each
       header whose hits it carries
     - ``test_isolation_babbling_link``, ``test_fair_sharing_pool_exhausted``
       (long); ``test_lossless_and_isolation_shortened`` (top, targets,
       10,000 cycles an epoch)
     - None
   * - F63
     - Lossless matching and readout time at the load of F46 with half of the
       accepts region-of-interest accepts, each mask drawn uniformly from the
       non-empty sets of links
     - ``test_roi_accepts_100k_cycles_readout_time`` (long, roi100k);
       ``test_roi_accepts_readout_time_shortened`` (top, targets_roi, 20,000
       cycles)
     - None
   * - F48
     - SECDED on the bank RAMs: a single flipped bit in a hit or a pointer
       is corrected, two are flagged, and an injection flips the first write
       of its RAM only. Encode, syndrome and correction of both codes for
       every single and double error on corner and random words
     - ``test_data_code``, ``test_pointer_code``, ``test_triple_errors``
       (secded unit, against a codec written from the tables of Bank
       errors); ``test_data_errors_single_and_double``,
       ``test_pointer_errors_single_and_double`` (bank unit); the proof of
       both codes for every word and error position (formal,
       ``formal/secded``), and the same properties in
       ``akt_secded_checker`` on every word a bank writes;
       ``test_every_single_and_double_error`` (model)
     - ``akt_banks_cover.c_ecc_data_clean``,
       ``akt_banks_cover.c_ecc_pointer_clean``,
       ``akt_banks_cover.c_ecc_inject_used``
   * - F49
     - A single error in a hit or a list pointer is corrected, counted in
       DATA_CORRECTED or POINTER_CORRECTED, and leaves the fragment unchanged
     - ``test_bank_errors_in_hits_and_list_pointers`` (top, ecc16);
       ``test_single_errors_change_nothing`` (model)
     - ``akt_banks_cover.c_ecc_data_corrected``,
       ``akt_banks_cover.c_ecc_pointer_corrected``,
       ``akt_banks_cover.c_ecc_void_read``
   * - F50
     - An uncorrectable hit is delivered as read, sets the data-error flag
       when early (its word at place 0 to 47 of the link's part) and the
       link's trailer bit early or late
     - ``test_bank_errors_in_hits_and_list_pointers`` (top, hit 0 and hit 66);
       ``test_data_errors_early_and_late``,
       ``test_early_and_late_by_place_in_the_part`` (model)
     - ``akt_banks_cover.c_ecc_data_uncorrectable``,
       ``akt_match_walker_checker.c_early_hit_error``,
       ``akt_match_walker_checker.c_late_hit_error``
   * - F51
     - An early uncorrectable pointer ends the link's part after its cell,
       adds the left-out hits to the dropped count, sets truncated and data
       error, and appends as many filler words
     - ``test_bank_errors_in_hits_and_list_pointers`` (top, the
       specification's lists of 5 and 100 hits, read by both ports);
       ``test_free_list_pointer_retires_cells`` (top, ecc4, index 0);
       ``test_early_pointer_example``, ``test_fragment_words_of_the_example``
       (model); ``test_bank_errors`` (matcher unit, random errors with
       banks refusing reads)
     - ``akt_banks_cover.c_ecc_pointer_uncorrectable``,
       ``akt_match_walker_checker.c_early_cut``,
       ``akt_match_output_checker.c_link_cut``,
       ``akt_match_output_checker.c_row_dropped``
   * - F52
     - A late uncorrectable pointer replaces the rest of its list with filler
       words in place and leaves the link word unchanged
     - ``test_bank_errors_in_hits_and_list_pointers`` (top, cell 70 of 100);
       ``test_late_pointer_example`` (model); ``test_bank_errors`` (matcher
       unit)
     - ``akt_match_walker_checker.c_late_cut``
   * - F53
     - An uncorrectable link of the last cell a fragment takes from its list is
       counted and changes nothing
     - ``test_bank_errors_in_hits_and_list_pointers`` (top, written by the
       list's close); ``test_last_cell_pointer_changes_nothing`` (model)
     - ``akt_match_walker_checker.c_last_cell_pointer_error``
   * - F54
     - Error trailer after the filler words, one bit per link with an error
       that acted, header word 3 counting filler words and not the trailer
     - ``test_bank_errors_in_hits_and_list_pointers`` (top);
       ``test_fragment_words_of_the_example``,
       ``test_fragment_without_errors_has_no_tail`` (model)
     - ``akt_match_output_checker.c_trailer``
   * - F55
     - Link word with the data-error flag in bit 23 and an 11-bit dropped
       count saturating at 2047, and no other change without errors
     - Every top-level run; ``test_dropped_count_saturates_at_2047`` (model)
     - None. The saturation is checked on the model only
   * - F56
     - An uncorrectable link found by a pop retires the popped cell and every
       cell chained in the bank's free list, read in RETIRED_CELLS, until the
       drain returns them, with used plus retired cells within the block and
       every cell free after the drain
     - ``test_free_list_pointer_retires_cells`` (top, ecc4);
       ``test_free_list_pointer_corrected`` (top, ecc16, a single error
       corrected at the walk and at the pop); ``test_free_list_plan``,
       ``test_free_list_single_error_is_popped_once`` (model)
     - ``akt_banks_cover.c_ecc_retire``
   * - F57
     - ECC_INJECT arms one write of one RAM of one bank, reads ARM until it is
       used, and a cancel stops it
     - ``test_bank_errors_in_hits_and_list_pointers``,
       ``test_inject_register_rules`` (top); ``test_second_arm_is_refused_while_pending``,
       ``test_arm_while_idle_takes_the_first_write`` (model)
     - ``akt_ecc_regs_checker.c_inject_used``,
       ``akt_ecc_regs_checker.c_inject_double``,
       ``akt_ecc_regs_checker.c_arm_refused``,
       ``akt_banks_cover.c_ecc_inject_used``
   * - F58
     - ECC_CAPTURE holds the first error, corrected or not, until VALID is
       written, and keeps it through COUNTER_CLEAR and a drain
     - ``test_bank_errors_in_hits_and_list_pointers``,
       ``test_inject_register_rules`` (top)
     - ``akt_ecc_regs_checker.c_capture_first``,
       ``akt_ecc_regs_checker.c_capture_clear_with_error``
   * - F59
     - Bank counters count reads, a cell read by two triggers twice, are
       cleared by COUNTER_CLEAR and kept through a drain
     - ``test_bank_errors_in_hits_and_list_pointers`` (top, the early pointer
       read by both ports); ``test_inject_register_rules`` (top);
       ``test_ecc_bank_counters_and_retired`` (regs unit)
     - ``akt_banks_cover.c_ecc_data_corrected``,
       ``akt_banks_cover.c_ecc_pointer_uncorrectable``
   * - F60
     - A region-of-interest accept is taken at its mask beat and reads the
       masked links only: header bit 23, the mask word as the fifth header
       word, the link parts of the mask in link order and header word 3's hit
       count over them, with ACCEPTS and ROI_ACCEPTS counted
     - ``test_roi_random_masks_mixed_with_accepts``,
       ``test_roi_one_link_and_every_link``,
       ``test_roi_overlapping_windows_different_masks`` (top, roi16, roi8 and
       roi4, the fragment of a mask of every link also compared word by word
       with an accept's); ``test_roi_fragments_from_hand_cases``,
       ``test_mask_word_example`` (model); ``roi_accepts``,
       ``roi_random_traffic`` (directory unit); ``test_roi_mixed``,
       ``test_roi_masks``, ``test_roi_bank_errors``,
       ``test_roi_reset_in_traffic`` (matcher unit, a walk read outside the
       fragment's lists fails every matcher test); ``trigger-framing``,
       ``trigger-links16`` (formal, the trigger record and counts for any
       command stream)
     - ``akt_trigger_unit_cover.c_roi_accept``,
       ``akt_trigger_unit_cover.c_roi_accept_counted``,
       ``akt_match_frontend_checker.c_roi_fragment``,
       ``akt_match_frontend_checker.c_roi_one_link``,
       ``akt_match_frontend_checker.c_roi_every_link``,
       ``akt_match_frontend_checker.c_roi_lists_left_out``,
       ``akt_match_frontend_checker.c_roi_last_link_alone``,
       ``akt_match_frontend_checker.c_link_words_skip``
   * - F61
     - A region-of-interest accept expires as an accept does, with its mask
       word: counter not loaded, window collected, and a window collected
       while the master held the mask beat back
     - ``test_roi_expired``, ``test_roi_mask_beat_held_back`` (top, roi16,
       roi8 and roi4); ``roi_word_before_first_bc0``,
       ``roi_mask_beat_held_back`` (directory unit); ``test_roi_masks``
       (matcher unit)
     - ``akt_trigger_unit_cover.c_roi_mask_held_back``,
       ``akt_match_frontend_checker.c_roi_expired``
   * - F62
     - The stall count of a region-of-interest accept is the count at its
       command word plus the strobes from the command word's cycle to the
       cycle before the mask beat's, and STATUS.CMD_HELD is set while the
       word is kept
     - ``test_roi_command_word_after_long_stall``,
       ``test_roi_mask_beat_held_back`` (top, roi16, roi8 and roi4);
       ``test_stall_count_runs_from_the_command_word``,
       ``test_strobe_of_the_word_cycle_counts`` (model);
       ``roi_word_held_back_by_full_slots``, ``roi_gap_at_stall_limit``,
       ``stall_strobes_by_their_own_cycle`` (directory unit);
       ``cmd_held_read_sample``, ``status_fields`` (regs unit);
       ``trigger-held`` (formal)
     - ``akt_trigger_intake_cover.c_roi_word_after_long_stall``,
       ``akt_trigger_intake_cover.c_roi_hold_count_at_limit``,
       ``akt_trigger_intake_cover.c_roi_hold_count_below_limit``
   * - F63
     - Clustering rule on one link: a hit joins the oldest open cluster of
       its chip whose grown box contains it, or opens one, a bridging hit
       joins the older cluster, and a close sends every held cluster before
       it, in opening order
     - ``single_pixels``, ``pairs_l_shapes_and_diagonals``,
       ``bridging_hit``, ``same_pixel``, ``random_streams``,
       ``random_streams_with_gaps`` (cluster unit, with 4 and 2 open clusters
       and with a size limit of 3); ``test_example_of_the_rule``,
       ``test_bridging_hit_joins_the_older_cluster``,
       ``test_same_pixel_in_adjacent_crossings`` (model);
       ``cluster-conserve``, ``cluster-order`` (formal)
     - ``akt_cluster_finder_cover.c_join``,
       ``akt_cluster_finder_cover.c_open``,
       ``akt_cluster_finder_cover.c_bridge``,
       ``akt_cluster_finder_cover.c_join_back_to_back``,
       ``akt_cluster_finder_cover.c_close_full_table``,
       ``akt_cluster_finder_cover.c_close_ring_empty``
   * - F64
     - Cluster words: a one-pixel cluster as its hit word, a larger one as an
       origin word and an adjacent size word, with the box at the chip edges,
       the ToT sum saturating at 255 and a lone hit with the code sent with
       ToT 14
     - ``chip_edges``, ``tot_saturation_and_lone_code`` (cluster unit);
       ``test_edges_join_without_wrapping``,
       ``test_lone_hit_with_the_code_is_sent_with_tot_14``,
       ``test_tot_sum_saturates``, ``test_size_word_never_carries_the_code``
       (model)
     - ``akt_cluster_finder_cover.c_pair_out``,
       ``akt_cluster_finder_cover.c_edge_low``,
       ``akt_cluster_finder_cover.c_edge_high``,
       ``akt_cluster_finder_cover.c_tot_saturates``,
       ``akt_cluster_finder_cover.c_lone_hit_with_code``
   * - F65
     - Splits: a new cluster with four held pushes out the oldest, with the
       split flag and SPLITS_FULL when it was open, and a cluster that
       reaches the size limit is full, flagged, counted in SPLITS_SIZE and
       leaves once it is the oldest
     - ``full_table``, ``size_limit`` (cluster unit);
       ``test_full_table_pushes_out_the_oldest``, ``test_size_limit``,
       ``test_full_cluster_waits_behind_an_open_oldest`` (model);
       ``cluster-reach`` (formal)
     - ``akt_cluster_finder_cover.c_split_full``,
       ``akt_cluster_finder_cover.c_split_full_lone``,
       ``akt_cluster_finder_cover.c_split_size``,
       ``akt_cluster_finder_cover.c_full_behind_oldest``,
       ``akt_cluster_finder_cover.c_open_behind_full_oldest``
   * - F66
     - The finder takes an entry every cycle with no backpressure, sends a
       crossing's words while the next crossing's hits come in, keeps at
       most nine words in its ring and delays a close by 11 cycles at most
     - ``back_to_back_one_cluster``, ``ring_peak``, ``random_streams``,
       ``babbling_link`` (cluster unit, every word checked against its
       latency bound); ``a_ring_bound``, ``a_close_latency`` (cluster finder
       checker)
     - ``akt_cluster_finder_cover.c_words_while_hits``,
       ``akt_cluster_finder_cover.c_ring_peak``
   * - F67
     - A link whose enable bit is clear passes its lane entries unchanged and
       in the same cycle, beside clustered links
     - ``bypass_beside_clustered_links``, ``every_link_clustered``,
       ``no_link_clustered``, ``enable_changed_in_reset`` (cluster unit, at
       16 and 4 links); ``a_enable_stable`` (cluster finders checker)
     - ``akt_cluster_finders_checker.c_bypass_beside_cluster``
   * - F68
     - In a bank, a clustered link's origin word and its size word are
       stored in two cells granted together or both dropped, the quota
       tests both cells, and the cells of pair registers are counted as in
       flight
     - ``test_pairs_stored_together``, ``test_pair_refused_with_one_cell_left``,
       ``test_pair_quota_against_model``, ``test_pair_waits_for_second_cell``,
       ``test_pairs_across_closes``, ``test_reset_in_clustered_traffic``,
       ``test_pair_errors`` (bank unit); ``a_pair_confirmed``,
       ``a_pair_cells_placed`` (allocator checker); ``bank-cells`` (formal)
     - ``akt_banks_cover.c_pair_granted``,
       ``akt_banks_cover.c_pair_refused``
   * - F69
     - Clustered links at the top level: cluster words beside plain hits in
       fragments of accepts and region-of-interest accepts, header bit 24 and
       the cluster mask word, a cluster's two words kept together by the
       quota, a full queue and bank errors, CLUSTER_ENABLE as a geometry
       register, the three cluster counters of every link, and for every
       clustered list the delivered pixels plus the pixels of its dropped
       words plus the hits dropped before the finder equal the hits it took
     - ``test_cluster_mixed_links_with_roi_accepts``,
       ``test_cluster_quota_drops_and_truncation``,
       ``test_cluster_queue_overflow_behind_stalled_port``,
       ``test_cluster_babbling_link``, ``test_cluster_bank_errors_on_pairs``,
       ``test_cluster_reset_in_mid_traffic_and_first_cycle``,
       ``test_cluster_disable_with_clusters_open``,
       ``test_cluster_counters_and_register``,
       ``test_cluster_order_error_in_strobe_cycle`` (top, cluster16, cluster8
       and cluster4);
       ``test_akt_model_cluster_top.py`` (model)
     - None, because the cluster runs are not among the coverage runs
   * - F70
     - With every link clustered and clusters of 1 to 6 pixels (mean 2.58)
       at the lossless run's load, nothing is lost and the readout time's
       99.9th percentile stays under 600 cycles
     - ``test_cluster_readout_shortened`` (top, targets_cluster, about
       10,000 cycles), ``test_cluster_readout_100k_cycles`` (long,
       cluster100k). The links hold back the hits that would put their next
       header more than LATE_MARGIN - 2 crossings behind NOW, because h would
       close that crossing late
     - None
   * - F71
     - Ingress queue on a clustered lane: an origin word is taken only with
       room for two words, its size word is taken exactly when it was, and a
       dropped origin word truncates the list so that its size word is
       dropped and counted too. The word after an origin word is never an
       origin word, whatever its code
     - ``clustered_random_traffic``, ``clustered_overflow`` (queues unit,
       against the lane model); ``a_room_two_flag``,
       ``a_origin_taken_with_room``, ``a_size_word_taken``,
       ``a_size_word_dropped`` (ingress queue checker); ``queue-behind``
       (formal, the room flag and the state after a taken origin word)
     - ``akt_ingress_queue_checker.c_origin_without_room``,
       ``akt_ingress_queue_checker.c_pair_at_last_room``
   * - F72
     - ``CLUSTER_ENABLE`` at 0x06C, reset 0, refused while not idle and held
       from the enable to the end of the drain, and the three cluster
       counters of each link at 0x600 + 32l, counted, saturated and cleared
       like the link counters
     - ``cluster_enable_through_a_disable``, ``counters_follow_events``,
       ``counters_saturate``, ``reads_in_a_row``,
       ``geometry_blocked_while_not_idle``, ``error_responses`` (regs unit,
       from the header's register table); ``test_register_map_rules`` (top);
       ``a_cluster_enable_held`` (regs checker)
     - None
   * - F73
     - The matcher marks a fragment that carries a clustered link's part with
       header word 0 bit 24 and the cluster mask word, after the mask word
       when there is one, and leaves both out of an expired fragment. A
       clustered list that would take the part past 4095 words is left out
       whole
     - ``test_cluster_mask_word``, ``test_cluster_list_boundary`` (matcher
       unit, at 16 and 4 links); ``a_clustered_flag``,
       ``a_cluster_mask_word``, ``a_clustered_list_whole`` (matcher front end
       checker)
     - ``akt_match_frontend_checker.c_clustered_fragment``,
       ``akt_match_frontend_checker.c_clustered_roi_fragment``,
       ``akt_match_frontend_checker.c_clustered_list_left_out``
   * - F74
     - Bank errors on a clustered link keep a cluster's two words together:
       the size word is early or late with its origin word, the link word
       waits for the size word of an origin word at place 47, an early bad
       pointer in an origin word's cell ends the part before it (a list cut
       before its first word is dropped whole), and a late one makes the
       origin word a filler word in place
     - ``test_cluster_pointer_errors``, ``test_cluster_random_errors``,
       ``test_cluster_first_origin_pointer_errors`` (matcher unit, at 16
       and 4 links, size words that carry the code among them, and bad
       pointers in the cell of an origin word that opens its list at places
       0, 47 and 48); ``test_cluster_bank_errors_on_pairs`` (top, cluster4,
       cluster8 and cluster16); ``a_size_after_origin``, ``a_origin_filler_late``,
       ``a_hold_waits_for_size`` (matcher walker checker)
     - ``akt_match_walker_checker.c_origin_at_last_held_place``,
       ``akt_match_walker_checker.c_origin_early_cut``,
       ``akt_match_walker_checker.c_origin_late_cut``,
       ``akt_match_walker_checker.c_cut_empty``

   * - F75
     - On a locked link whose ``MASK_LINKS`` bit is set, a hit whose pixel
       an entry holds is counted in MASKED_HITS and the entry's
       count, takes no policer token, is neither late nor dropped and
       reaches neither the finder nor the map, while headers, error words
       and the words of an unlocked link are never masked
     - ``test_mask_software_entries`` (top, pixels at the corners of
       regions, entries written while traffic runs, and links with entries
       but no ``MASK_LINKS`` bit); ``test_masking_with_quota_drops``,
       ``test_map_counts_and_clear`` (top); ``test_mask_hot_pixels``,
       ``test_mask_random`` (ingress unit, every outcome and ``tap_held``
       against the lane model, with resyncs, late links and a tight
       policer);
       ``masked_hit_counts``, ``masked_count_saturates`` (monitor unit);
       ``a_masked_hit``, ``a_masked_not_tapped`` (ingress checker)
     - ``akt_pixel_monitor_cover.c_masked_hit``,
       ``akt_pixel_monitor_cover.c_entry_count_saturated``
   * - F76
     - The masked flag of a list, bit 25 of header word 0 and the
       masked-links word after the mask word and the cluster mask word, the
       flag not ending a part, stored + dropped + masked equal to the hits
       sent, and no word in an expired fragment
     - ``test_mask_hot_pixel_mid_window``,
       ``test_mask_roi_and_cluster_fragments``,
       ``test_masking_with_quota_drops``, ``test_masking_with_bank_errors``
       (top); ``test_masked_links_word``, ``test_masked_with_cluster_words``,
       ``test_masked_random`` (matcher unit); ``test_masked_lists``,
       ``test_masked_random`` (bank unit); ``masked_markers`` (queues unit,
       merged closes among them); ``test_masked_list_then_a_truncated_one``,
       ``test_roi_cluster_and_masked_words_in_order``,
       ``test_link_left_out_of_the_roi_is_not_named`` (model);
       ``a_close_masked`` (ingress checker); ``a_masked_flag``,
       ``a_masked_links_word``, ``a_masked_links_carried`` (matcher front
       end checker)
     - ``akt_match_frontend_checker.c_masked_fragment``,
       ``akt_match_frontend_checker.c_masked_roi_clustered_fragment``,
       ``akt_match_frontend_checker.c_masked_link_left_out``
   * - F77
     - The occupancy map counts every unmasked hit of a locked link in its
       region, whether it is then stored, policed, late or dropped, hits of
       one region in consecutive cycles count exactly, and COUNTER_CLEAR
       leaves the map alone. The saturation at 2\ :sup:`32` - 1 is not
       tested
     - ``test_map_counts_and_clear`` (top, with a policed link, a masked
       link and COUNTER_CLEAR in mid-traffic); ``test_mask_random`` (ingress
       unit, the tap of policed and late hits against the lane model);
       ``forwarding_distances`` (monitor unit, hits of one region 1 to 6
       cycles apart); ``map_count_beyond_sixteen_bits`` (monitor unit, a
       count past 2\ :sup:`17`); ``random_traffic_every_link`` (monitors
       unit); ``a_map_write_conserved``, ``a_map_read_conserved`` (monitor
       checker)
     - ``akt_pixel_monitor_cover.c_forward_one``,
       ``akt_pixel_monitor_cover.c_forward_two``,
       ``akt_pixel_monitor_cover.c_forward_ram``
   * - F78
     - ``MAP_CLEAR`` counts exactly the hits of words presented from its
       ``BVALID`` cycle on, and restarts the interval counts
     - ``map_clear_every_phase`` (monitor unit, the clear at every cycle
       phase of a burst on one region, and in the cycle in which a read
       takes the port); ``nomination_across_map_clear`` (monitor unit, the
       second hit of a pixel in the words of B - 2 to B, the first 1 to 8
       words ahead of it); ``test_map_clear_mid_burst`` (top, with the
       nominations that the restart moves);
       ``test_map_clear_meets_a_nominating_hit`` (top, fault16e and fault4a,
       the second hit in B - 2, B - 1 and B, BREADY high and held);
       ``test_map_counts_and_clear``
       (top); ``test_map_clear_is_exact`` (model)
     - ``akt_pixel_monitor_cover.c_clear_at_tap``,
       ``akt_pixel_monitor_cover.c_clear_in_add``,
       ``akt_pixel_monitor_cover.c_clear_in_write``,
       ``akt_pixel_monitor_cover.c_clear_after_write``,
       ``akt_pixel_monitor_cover.c_clear_meets_read``,
       ``akt_pixel_monitor_cover.c_clear_at_tap_forward``,
       ``akt_pixel_monitor_cover.c_clear_at_tap_nominates``,
       ``akt_regs_monitor_checker.c_map_clear``
   * - F79
     - An OCC read waits for a free read port, takes it after 16 cycles,
       costs at most one count, counted in MAP_MISSED, and answers within 24
       cycles of its address, in request order
     - ``test_map_read_bound_no_strobe`` (top); ``read_waits_for_a_free_port``,
       ``read_bound_under_full_load`` (monitor unit);
       ``monitor_read_cycles``, ``monitor_reads_in_order`` (regs unit,
       against a monitor answering in 1 to 20 cycles);
       ``test_occ_read_may_cost_one_hit`` (model); ``a_read_bound``,
       ``a_missed_forced`` (monitor checker)
     - ``akt_pixel_monitor_cover.c_read_free_port``,
       ``akt_pixel_monitor_cover.c_read_bound_idle``,
       ``akt_pixel_monitor_cover.c_map_missed``,
       ``akt_regs_monitor_checker.c_slow_monitor_read``,
       ``akt_regs_monitor_checker.c_read_behind_monitor_read``
   * - F80
     - Intervals aligned to NOW, an interval count that starts again at a new
       interval number, nomination at HOT_NOMINATE unless a candidate or an
       entry holds the pixel, NOMINATIONS and NOMINATIONS_LOST
     - ``nomination_once_for_consecutive_hits``, ``lost_nominations``,
       ``candidate_end_at_every_strobe_rate``,
       ``end_crossing_across_the_wrap_of_now``,
       ``random_traffic_short_intervals``, ``random_traffic_busy_regions``,
       ``random_traffic_guarded`` (monitor unit); ``every_link_detects``
       (monitors unit); ``test_hot_pixels_masked_automatically`` (top);
       ``test_region_count_restarts_at_nomination`` (model);
       ``a_candidates_unique`` (monitor checker)
     - ``akt_pixel_monitor_cover.c_nomination``,
       ``akt_pixel_monitor_cover.c_nomination_blocked``,
       ``akt_pixel_monitor_cover.c_interval_restart``
   * - F81
     - Confirmation, with a candidate's count saturating at 65,535, the lowest
       free entry with the automatic bit, HOT_MASKED, MASK_FULL, a pixel
       already held dropped, the entry in place within 16 cycles of the
       strobe, and HOT_CLEAR freeing the automatic entries
     - ``candidate_count_saturates``, ``mask_full``, ``hot_clear``,
       ``stuck_pixel_at_interval_16`` (monitor unit);
       ``stuck_pixel_at_interval_20`` (monitor unit, long);
       ``test_hot_pixels_masked_automatically``,
       ``test_full_mask_table_and_candidates``,
       ``test_hot_clear_and_freed_entries``,
       ``test_hot_clear_applies_from_bvalid``,
       ``test_mask_hot_pixel_mid_window`` (top);
       ``test_hot_pixel_confirmed_and_masked``,
       ``test_hot_clear_frees_automatic_entries`` (model)
     - ``akt_pixel_monitor_cover.c_confirmation``,
       ``akt_pixel_monitor_cover.c_candidate_saturated``,
       ``akt_pixel_monitor_cover.c_insert_dropped``,
       ``akt_pixel_monitor_cover.c_hot_clear_automatic``,
       ``akt_regs_monitor_checker.c_hot_clear``
   * - F82
     - A write of HOT_INTERVAL, HOT_NOMINATE or HOT_THRESHOLD restarts every
       candidate, and one of ``MASK_LINKS`` or ``AUTO_LINKS`` the candidates
       of the links whose bit changed, with the region counts kept
     - ``register_changes_mid_interval``, ``restart_and_datapath_reset``
       (monitor unit); ``pulses_meet_the_response`` (regs unit, the restart
       bits in the ``BVALID`` cycle); ``test_detection_registers_written_mid_interval``,
       ``test_detection_writes_apply_from_bvalid`` (top);
       ``test_restart_on_a_register_write`` (model)
     - ``akt_pixel_monitor_cover.c_restart_held``,
       ``akt_regs_monitor_checker.c_restart_some_links``
   * - F83
     - The mask tables and maps hold through a disable, the drain and the
       idle time, and candidates are confirmed during the drain and freed at
       its end
     - ``test_monitor_disable_drain`` (top);
       ``test_candidates_confirm_in_the_drain_and_go_at_its_end`` (model)
     - None
   * - F84
     - Reset frees every entry and candidate and empties every map, and an
       access in the first cycle after reset is taken
     - ``test_monitor_reset_in_mid_traffic_and_first_cycle`` (top);
       ``reset_in_mid_traffic``, ``datapath_reset_in_mid_traffic`` (monitor
       unit); ``reset_with_every_link_busy`` (monitors unit);
       ``reset_with_requests_open`` (regs unit)
     - None
   * - F85
     - The monitor registers at their offsets with their reset values, the
       16-bit register address, MASK reads and writes, MASK_COUNT, OCC,
       and the six monitor counters of each link, saturating and cleared by
       COUNTER_CLEAR, which leaves the entries' counts and the map alone
     - ``test_mask_register_rules`` (top); ``header_matches_the_map``,
       ``settings_ranges_and_outputs``, ``mask_writes``,
       ``monitor_counters``, ``random_monitor_accesses`` (regs unit); ``table_writes_and_reads`` (monitor unit);
       ``link_selection`` (monitors unit); ``test_register_reads_and_ranges``,
       ``test_counter_clear_and_model_without_monitors`` (model)
     - ``akt_regs_monitor_checker.c_mask_free``,
       ``akt_regs_monitor_checker.c_mask_write_held_response``,
       ``akt_regs_monitor_checker.c_mask_response_taken_at_once``,
       ``akt_regs_monitor_checker.c_read_and_write_at_monitors``
   * - F86
     - With every monitor register at its reset value, fragments and
       counters are as without the monitors
     - Every top-level test that leaves the monitor registers at reset;
       ``test_monitors_at_reset_change_nothing`` (top, hot pixels and a
       stuck pixel at 75 % load against the model without the monitors);
       ``test_hand_cases_unchanged_with_the_monitors_at_reset`` (model)
     - None
   * - F87
     - At HOT_INTERVAL 12 and HOT_THRESHOLD 64, every pixel firing in 5 % of
       crossings or more is masked within three intervals of starting to
       fire, and no pixel firing in under 1 % of crossings is ever masked
     - ``test_hot_pixel_targets`` (long, hotpixel160k);
       ``test_hot_pixel_targets_shortened`` (top, targets_mask, at
       HOT_INTERVAL 8, which holds the pixels at 5 % or more to being masked
       by the end of the run and reports their delays)
     - None
   * - F88
     - A link whose stuck pixel was being policed has no policer drops once
       the pixel is masked
     - ``test_stuck_pixel_policer_drops_stop`` (top, targets_mask, at
       HOT_INTERVAL 8); ``test_stuck_pixel_policer_drops_stop_at_interval_12``
       (long, policer60k)
     - None
   * - F89
     - With masking and detection on for every link, at the load of F46,
       nothing is lost and the readout time's 99.9th percentile stays under
       600 cycles
     - ``test_lossless_with_monitors_100k_cycles`` (long, monitors100k)
     - None
   * - F90
     - On a clustered link masked hits never reach the finder, and the rule
       of Stored and dropped words holds for the unmasked hits
     - ``test_mask_clustered_links``, ``test_mask_roi_and_cluster_fragments``
       (top); ``test_masked_with_cluster_words`` (matcher unit)
     - None

Error cases
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 30 40 26

   * - #
     - Error case
     - Tests
     - Cover points
   * - E1
     - A write without all four strobes gets SLVERR and changes nothing
     - ``test_register_map_rules`` (top); ``error_responses`` (regs unit)
     - ``akt_regs_cover.c_partial_strobe``
   * - E2
     - Out-of-range values and bits outside a register's fields get SLVERR
     - ``test_register_map_rules`` (top); ``error_responses`` (regs unit)
     - ``akt_regs_cover.c_value_refused``
   * - E3
     - Unmapped addresses and writes to read-only registers get SLVERR, an
       unmapped read returns 0
     - ``test_register_map_rules`` (top); ``error_responses`` (regs unit)
     - ``akt_regs_cover.c_read_error``
   * - E4
     - Geometry writes while not idle get SLVERR
     - ``test_register_map_rules``,
       ``test_disable_drains_fragments_in_flight`` (top);
       ``geometry_blocked_while_not_idle`` (regs unit)
     - ``akt_regs_cover.c_geometry_while_active``
   * - E5
     - ENABLE with OFFSET >= WINDOW or LATENCY < WINDOW gets SLVERR
     - ``test_register_map_rules`` (top); ``consistency_check_at_enable``
       (regs unit)
     - ``akt_regs_cover.c_enable_refused_order``
   * - E6
     - ENABLE with LATENCY + WINDOW + LATE_MARGIN > RING_DEPTH - 8 gets SLVERR
     - ``test_register_map_rules`` (top); ``consistency_check_at_enable``
       (regs unit)
     - ``akt_regs_cover.c_enable_refused_retention``
   * - E7
     - ENABLE with ORBIT_LEN <= LATENCY + WINDOW + LATE_MARGIN gets SLVERR
     - ``test_register_map_rules`` (top); ``consistency_check_at_enable``
       (regs unit)
     - ``akt_regs_cover.c_enable_refused_orbit``
   * - E8
     - ENABLE with the reserves above 2048 x NUM_LINKS gets SLVERR
     - ``test_register_map_rules`` (top); ``consistency_check_at_enable``
       (regs unit)
     - ``akt_regs_cover.c_enable_refused_reserves``
   * - E9
     - ENABLE = 1 while DRAINING gets SLVERR
     - ``test_disable_drains_fragments_in_flight`` (top)
     - ``akt_regs_cover.c_enable_while_draining``
   * - E10
     - A refused CTRL write with COUNTER_CLEAR clears nothing
     - ``test_register_map_rules`` (top)
     - ``akt_regs_cover.c_refused_clear``
   * - E11
     - A misplaced BC0 while loaded and enabled is counted in ORBIT_ERRORS
     - ``test_bc0_and_enable_at_any_orbit_phase`` (top);
       ``test_counter_orbit`` (ingress unit)
     - ``akt_link_ingress_cover.c_bc0_misplaced``
   * - E12
     - At ORBIT_LEN below 256, header low bits at or above ORBIT_LEN are an
       order error for a locked link
     - ``test_header_bits_past_a_short_orbit_are_order_errors`` (top, with low
       bits 100, 200 and 255 at ORBIT_LEN 100, and 150 at the orbit wrap)
     - ``akt_link_ingress_cover.c_orbit_below_256``
   * - E13
     - A link that falls silent is unlocked by h and relocks by the locking
       rule
     - ``test_hit_after_its_crossing_was_read_is_late``,
       ``test_late_margin_24_with_silent_link`` (top);
       ``test_late_close_and_silence`` (ingress unit)
     - ``akt_link_ingress_cover.c_link_unlocks_running``
   * - E14
     - A write of ECC_INJECT, arm or cancel, with a bit out of its RAM's
       range, BIT1 equal to BIT0, a bank at or above NUM_LINKS or a bit
       outside the fields gets SLVERR and changes nothing
     - ``test_inject_register_rules`` (top, ecc16 and ecc4);
       ``test_inject_refusals`` (model)
     - None. The refusals are seen at the port only
   * - E15
     - A write of ECC_CAPTURE that sets a bit other than VALID gets SLVERR, and
       a write of 0 changes nothing
     - ``test_bank_errors_in_hits_and_list_pointers`` (top)
     - None. The refusal is seen at the port only
   * - E16
     - The bank words past RETIRED_CELLS and the blocks of banks at or above
       NUM_LINKS are unmapped, and the bank registers are read-only
     - ``test_inject_register_rules`` (top, ecc16 and ecc4)
     - ``akt_regs_cover.c_read_error``
   * - E17
     - An erroneous mask (zero, a bit at NUM_LINKS or above up to bit 63, or a
       command word in the mask beat's place) gives the five header words
       with the command-error and expired flags in trigger order, counted
       once in CMD_ERRORS and in EXPIRED. Header word 2 is the orbit of t
     - ``test_roi_erroneous_masks`` (top, roi16, roi8 and roi4);
       ``test_bcid_past_the_orbit_before_the_counter_loads`` (top, roi16, roi8 and roi4);
       ``test_erroneous_mask_with_bad_bcid_counts_once``,
       ``test_erroneous_mask_carries_the_orbit_of_t``,
       ``test_framing_of_beats`` (model); ``roi_accepts`` (directory unit);
       ``trigger-framing``, ``trigger-links16`` (formal, any mask beat)
     - ``akt_trigger_unit_cover.c_roi_mask_empty``,
       ``akt_trigger_unit_cover.c_roi_mask_beyond_links``

   * - E18
     - A MASK write with any of bits 29:23 set, with VALID 0 and a pixel
       bit set, or with a pixel that another entry of the link holds gets
       SLVERR and changes nothing
     - ``test_mask_register_rules``, ``test_duplicate_mask_write_refused``
       (top, duplicates of automatic and of software entries);
       ``duplicate_write_refused`` (monitor unit); ``mask_writes``,
       ``random_monitor_accesses`` (regs unit);
       ``test_duplicate_pixel_refused``, ``test_table_rules`` (model)
     - ``akt_pixel_monitor_cover.c_write_refused``,
       ``akt_regs_monitor_checker.c_mask_write_refused``
   * - E19
     - HOT_INTERVAL outside 8 to 20, HOT_NOMINATE or HOT_THRESHOLD of 0, and
       bits at or above NUM_LINKS in ``MASK_LINKS``, ``AUTO_LINKS``,
       ``HOT_CLEAR`` or ``MAP_CLEAR`` get SLVERR
     - ``test_mask_register_rules`` (top); ``settings_ranges_and_outputs``,
       ``pulses_meet_the_response`` (regs unit);
       ``test_register_reads_and_ranges`` (model)
     - None. The refusals are seen at the port only
   * - E20
     - Writes to MASK_COUNT, OCC and the monitor counters, the words 0x818
       and 0x81C + 32l, the monitor blocks of links at or above NUM_LINKS and
       every other unmapped 16-bit address get SLVERR, and reads of them
       return 0
     - ``test_mask_register_rules`` (top); ``wide_map_errors`` (regs unit)
     - None. The refusals are seen at the port only
   * - E21
     - A confirmation into a full mask table counts in MASK_FULL, and a
       nomination with every candidate held in NOMINATIONS_LOST
     - ``mask_full``, ``lost_nominations`` (monitor unit);
       ``test_full_mask_table_and_candidates`` (top);
       ``test_mask_full``, ``test_nomination_lost_with_four_candidates``
       (model)
     - ``akt_pixel_monitor_cover.c_mask_full``,
       ``akt_pixel_monitor_cover.c_nomination_lost``

Corner cases
------------

These rows cover the sections Where requests meet and Limits of the
specification of ``doc/interface.rst``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 40 26

   * - #
     - Corner case
     - Tests
     - Cover points
   * - C1
     - A hit in the cycle of the strobe or header that closes its crossing
     - ``test_hits_in_the_cycle_before_a_closing_strobe`` (top);
       ``test_strobe_meets_hit`` (ingress unit)
     - ``akt_link_ingress_cover.c_hit_with_strobe``
   * - C2
     - An accept in the cycle the collector frees its first crossing is
       expired
     - ``smoke`` (directory unit, accepts timed against the commit)
     - None on the interfaces
   * - C3
     - A counter clear takes away the events up to cycle B - 2 and counts
       those from B - 1 on
     - ``counter_clear_wins`` (regs unit)
     - ``akt_regs_cover.c_clear_with_event``
   * - C4
     - A geometry write during the drain
     - ``test_disable_drains_fragments_in_flight`` (top)
     - ``akt_regs_cover.c_geometry_while_active``
   * - C5
     - Two accepts whose windows share crossings both get every hit
     - ``test_back_to_back_triggers_sharing_crossings`` (top, also trig2);
       ``test_both_classes_wait_for_one_window`` (top, ring64 and
       small4_ring), where a physics and a spy trigger of one window are
       handed to the matcher in the same cycle
     - ``akt_matcher_cover.c_take_both``
   * - C6
     - A write and a read on the register port in one cycle
     - ``random_accesses`` (regs unit); the register master of every top-level
       test
     - ``akt_regs_cover.c_write_and_read_together``
   * - C7
     - Fragments of the two ports in any order between them
     - ``test_main_path_skew_backpressure`` (top)
     - ``akt_fragment_builder_cover.c_both_ports_move``,
       ``akt_fragment_builder_cover.c_fragments_in_one_cycle``
   * - C8
     - ORBIT_LEN up to 4095
     - ``test_stalled_port_with_triggers_arriving`` (top, ORBIT_LEN 4000);
       ``test_random_faults`` (ingress unit)
     - None
   * - C9
     - Skips across the end of an orbit whose low byte is under 25 can be
       extended to the wrong crossing
     - ``test_skip_across_short_wrap`` (ingress unit, a listed known failure
       that records the limit)
     - None
   * - C10
     - Crossings compared modulo 2\ :sup:`32`
     - ``test_now_wraps`` (ingress unit); ``full_rate`` (queues unit)
     - None
   * - C11
     - Stored and dropped counts of a list saturate at 4095, and the link
       word's dropped count at 2047
     - ``test_drop_saturation`` (bank unit); ``test_hit_cap`` (matcher unit);
       ``test_dropped_count_saturates_at_2047`` (model)
     - None
   * - C12
     - An ECC_CAPTURE clear and a new error in one cycle, and errors of two
       banks in one cycle
     - No test at the top, where the cycle cannot be aimed at from the ports;
       ``test_ecc_capture_holds_first_error`` (regs unit), with an error held
       through the clear and errors of several banks in one cycle
     - ``akt_ecc_regs_checker.c_capture_clear_with_error``
   * - C13
     - An injection armed or cancelled in the cycle of a write to its RAM
     - No test. The top-level tests arm only between two planned writes, and
       the model refuses an arm within 48 cycles of one
     - None
   * - C14
     - A second arm while an injection is pending gets SLVERR
     - ``test_inject_register_rules`` (top);
       ``test_second_arm_is_refused_while_pending`` (model);
       ``test_ecc_inject_register_rules`` (regs unit)
     - ``akt_ecc_regs_checker.c_arm_refused``
   * - C15
     - An injection pending across a drain is kept and used after the next
       enable, and reset clears it
     - ``test_inject_register_rules`` (top)
     - None
   * - C16
     - A link word and a pointer error found after it would have left: the
       link word waits for the early cells of its lists
     - ``test_bank_errors_in_hits_and_list_pointers`` (top, a 100-hit list
       behind the cut list)
     - ``akt_match_output_checker.c_link_held``
   * - C17
     - Three flipped bits can be taken for a single error or none
     - ``test_triple_errors`` (secded unit, the decoder against the column
       tables); not at the top level
     - None
   * - C18
     - A disable, reset or full set of triggers between the two beats of a
       region-of-interest accept. The drain keeps the command word and the
       mask beat after the next enable completes an expired command, reset
       discards it, and the mask beat is taken with MAX_TRIG - 1 triggers in
       flight, after which cmd_tready stays low
     - ``test_roi_disable_between_beats``, ``test_roi_reset_between_beats``,
       ``test_roi_at_the_trigger_limit`` (top, roi16, roi8 and roi4);
       ``test_disable_between_beats_keeps_the_command_word``,
       ``test_reset_discards_the_command_word`` (model);
       ``roi_word_one_slot_left``, ``roi_word_through_resets`` (directory
       unit); ``geometry_blocked_while_not_idle`` (regs unit);
       ``trigger-framing``, ``trigger-held`` (formal)
     - ``akt_trigger_unit_cover.c_roi_disable_between_beats``,
       ``akt_trigger_unit_cover.c_roi_word_near_full``,
       ``akt_trigger_intake_cover.c_roi_stale_word``,
       ``akt_trigger_unit_cover.c_roi_word_held_through_drain``,
       ``akt_regs_cover.c_cmd_held_draining``
   * - C19
     - A relock, resync, unlock, disable or reset while clusters are held.
       Only closes end clusters, and a reset or the end of a drain discards
       what the finder holds
     - ``relock_closing_a_run``, ``relock_on_the_same_crossing``,
       ``unlock_and_closes_by_horizon``, ``late_close``,
       ``disable_and_drain``, ``reset_in_mid_crossing``,
       ``entry_in_the_first_cycle_after_reset`` (cluster unit, each as it
       reaches the finder); ``test_cluster_disable_with_clusters_open`` (top,
       cluster16, cluster8 and cluster4, a disable in mid-crossing planned
       with clusters held on every clustered link, and the cluster counters
       and both enables' fragments exact against the model);
       ``test_cluster_reset_in_mid_traffic_and_first_cycle`` (top, the same
       runs, a reset in clustered traffic with fragments in flight, and the
       next enable's fragments and cluster counters against the model). An
       unlock, relock or resync with clusters held is not covered at the top
       level. ``test_cluster_babbling_link`` unlocks and relocks a clustered
       link, but the lists that its unlocks close carry the error flag, which
       the model checks for their framing only, the clustered link of
       ``test_cluster_order_error_in_strobe_cycle`` sends no hits, and no
       top-level test resyncs a clustered link
     - ``akt_cluster_finder_cover.c_reset_with_words``
   * - C20
     - On a clustered link a lone hit with the code is sent with ToT 14, the
       ToT sum saturates and a cluster past the size limit leaves as several
     - ``tot_saturation_and_lone_code``, ``size_limit`` (cluster unit)
     - ``akt_cluster_finder_cover.c_lone_hit_with_code``,
       ``akt_cluster_finder_cover.c_tot_saturates``,
       ``akt_cluster_finder_cover.c_split_size``

   * - C21
     - A hit masked in the cycle in which h closes its crossing sets that
       list's masked flag or none, and never another list's
     - ``test_masked_hits_in_the_cycle_of_a_closing_strobe`` (top, the
       closing strobe at every phase); ``a_close_masked`` (ingress checker)
     - None
   * - C22
     - A mask write, ``MASK_LINKS``, ``HOT_CLEAR``, ``MAP_CLEAR`` or a
       detection register write applies exactly to the words presented from
       its ``BVALID`` cycle on
     - ``test_mask_write_applies_from_bvalid`` (top, hits in every cycle
       around the write), ``test_hot_clear_applies_from_bvalid`` (top, the
       clear at a different cycle of each link's burst, the freed pixel
       nominated and confirmed again), ``test_detection_writes_apply_from_bvalid``
       (top, HOT_NOMINATE, HOT_THRESHOLD and HOT_INTERVAL written in bursts),
       ``test_map_clear_mid_burst`` (top);
       ``test_mask_change_around_word`` (ingress unit);
       ``masked_hit_counts``, ``map_clear_every_phase``,
       ``hot_nominate_at_every_tap_offset``,
       ``auto_links_at_every_tap_offset``,
       ``hot_interval_at_every_tap_offset``,
       ``nomination_sees_the_table_of_its_word``,
       ``write_of_a_nominated_pixel_while_a_candidate_ends`` (monitor unit);
       ``pulses_meet_the_response`` (regs unit);
       ``test_masking_from_the_bvalid_cycle_of_the_write``,
       ``test_hot_clear_unmasks_from_its_bvalid_cycle`` (model)
     - None
   * - C23
     - A MASK write and a confirmation into the same entry, or of the same
       pixel, in one cycle, and a write of a pixel that a confirmation has
       just put in another entry
     - ``write_against_insert`` (monitor unit, the write in every cycle
       around the insert); ``test_mask_write_meets_confirmation`` (top);
       ``test_write_wins_over_an_insert_of_the_same_cycle``,
       ``test_write_in_the_span_of_an_insert`` (model)
     - ``akt_pixel_monitor_cover.c_write_meets_insert``,
       ``akt_pixel_monitor_cover.c_insert_beside_claim``
   * - C24
     - HOT_CLEAR and a confirmation in one cycle, either outcome
     - ``hot_clear_against_insert`` (monitor unit, the clear in every cycle
       around the insert); ``test_hot_clear_or_restart_just_after_a_confirming_strobe``
       (model)
     - ``akt_pixel_monitor_cover.c_hot_clear_meets_insert``
   * - C25
     - An OCC read and a hit of its region in one cycle, either order
     - ``read_waits_for_a_free_port`` (monitor unit, each read presented
       with a hit of its region); ``forwarding_distances``, and the random
       runs of the monitor unit
     - ``akt_pixel_monitor_cover.c_read_forward``
   * - C26
     - An OCC read while the link taps a hit of a new region in every cycle
     - ``test_map_read_bound_no_strobe`` (top); ``read_bound_under_full_load``
       (monitor unit); ``test_occ_read_with_the_port_held_costs_exactly_one``
       (model)
     - ``akt_pixel_monitor_cover.c_read_bound``
   * - C27
     - Two hits of one pixel in consecutive cycles that reach the nomination
       count take one candidate
     - ``nomination_once_for_consecutive_hits`` (monitor unit, hits 1 to 4
       cycles apart); ``test_two_hits_of_one_pixel_nominate_once`` (model)
     - ``akt_pixel_monitor_cover.c_nomination_blocked``
   * - C28
     - Detection register, ``MASK_LINKS`` and ``AUTO_LINKS`` writes in the
       middle of an interval
     - ``register_changes_mid_interval`` (monitor unit);
       ``test_detection_registers_written_mid_interval`` (top)
     - ``akt_pixel_monitor_cover.c_restart_held``
   * - C29
     - Hits and nominations of a pixel in the 16 cycles after the strobe
       that ends its candidate's interval
     - ``stuck_pixel_at_interval_16`` (monitor unit, hits in every cycle
       after the strobe, none of them nominating),
       ``nomination_around_a_confirmation_that_finds_the_table_full``
       (monitor unit, one hit in each cycle from before the end to past
       the 16 cycles), and the random runs of the monitor unit
     - None
   * - C30
     - A disable or reset while candidates are held
     - ``test_monitor_disable_drain``,
       ``test_monitor_reset_in_mid_traffic_and_first_cycle`` (top);
       ``restart_and_datapath_reset``, ``reset_in_mid_traffic``,
       ``datapath_reset_in_mid_traffic`` (monitor unit)
     - None
   * - C31
     - A region counted again 256 intervals later carries its interval count
       on, and a change of HOT_INTERVAL does the same, which only brings a
       spurious nomination
     - ``interval_number_wrap`` (monitor unit, 255, 256, 257 and 512
       intervals later); ``test_interval_number_wraps_after_256_intervals``
       (model). A test of the change of HOT_INTERVAL is not written
     - None

Design review
-------------

Row R1 maps case 1 of ``doc/design_review.rst``, R2 maps case 2, and so on.

.. list-table::
   :header-rows: 1
   :widths: 4 30 40 26

   * - #
     - Case
     - Tests
     - Cover points
   * - R1
     - A slow link that unlocks relocks
     - ``test_link_relock_while_others_run``,
       ``test_hit_after_its_crossing_was_read_is_late`` (top)
     - ``akt_link_ingress_cover.c_link_locks``
   * - R2
     - No relock on a crossing already closed
     - ``test_relock_refused_on_a_closed_crossing`` (top);
       ``test_no_relock_behind_close`` (ingress unit)
     - ``akt_link_ingress_cover.c_close_skips_crossings``
   * - R3
     - Pins wait for g + RING_DEPTH, and an accept with a bcid out of the
       orbit is a command error
     - ``test_stalled_port_with_triggers_arriving`` (top, ring64; stall650 in
       the long runs); ``smoke`` (directory unit)
     - ``akt_trigger_unit_cover.c_guard_hold``,
       ``akt_trigger_unit_cover.c_cmd_error``
   * - R4
     - No lock and every accept expired before the first BC0
     - ``test_bc0_and_enable_at_any_orbit_phase`` (top)
     - ``akt_trigger_unit_cover.c_accept_unloaded``
   * - R5
     - Disable drains fragments in flight
     - ``test_disable_drains_fragments_in_flight`` (top)
     - ``akt_trigger_unit_cover.c_drain_with_triggers``
   * - R6
     - The registered h never moves back
     - ``test_relock_of_the_slowest_link_at_every_strobe_phase`` (top); the
       ingress checker in every test
     - ``akt_link_ingress_cover.c_horizon_at_margin``
   * - R7
     - A stalled spy port stops physics once the collector is held
     - ``test_spy_stall_alone`` (top, ring64; spystall512 in the long runs)
     - ``akt_fragment_builder_cover.c_spy_stalled_physics_moves``,
       ``akt_trigger_unit_cover.c_busy_held``
   * - R8
     - Link RAM of four register files with a same-row bypass
     - ``test_lanes_and_bypass`` (bank unit, link RAM);
       ``test_free_list_corners`` (bank unit); link-RAM pipeline (Murphi)
     - ``akt_banks_cover.c_walk_held``
   * - R9
     - No crossing before e is stored, so no cell leaks
     - Every top-level test, which ends with USED_CELLS 0 after the drain
     - None
   * - R10
     - Markers of empty crossings do not overtake hits at 4 and 8 links
     - Top-level runs links8 and links4
     - ``akt_ingress_queues_checker.c_marker_out_of_crossing_order``
   * - R11
     - A close does not overtake a hit inside the ingress
     - ``test_hits_in_the_cycle_before_a_closing_strobe`` (top)
     - ``akt_link_ingress_cover.c_hit_with_strobe``
   * - R12
     - A link's part ends at its first flagged list
     - ``test_link_relock_while_others_run``,
       ``test_hit_after_its_crossing_was_read_is_late`` (top);
       ``test_truncation_cases`` (matcher unit)
     - ``akt_matcher_cover.c_list_flagged``
   * - R13
     - LATE_MARGIN at most 24
     - ``test_late_margin_24_with_silent_link`` (top)
     - ``akt_regs_cover.c_value_refused``
   * - R14
     - BC0 reloads while disabled, and ORBIT_LEN clears LOADED
     - ``test_orbit_len_written_after_first_bc0`` (top)
     - ``akt_link_ingress_cover.c_bc0_reload_while_disabled``,
       ``akt_link_ingress_cover.c_orbit_len_write_unloads``
   * - R15
     - The relock run carries the hits dropped while unlocked
     - ``test_link_relock_while_others_run``,
       ``test_relock_after_link_error_carries_dropped_count`` (top)
     - ``akt_link_ingress_checker.c_run_dropped``
   * - R16
     - A close meeting a full queue waits in one pending close and merges
     - ``test_stalled_port_with_triggers_arriving`` (top, ring64);
       ``overflow_and_pending_close`` (queues unit)
     - ``akt_ingress_queues_cover.c_marker_lost``
   * - R17
     - An accept after long backpressure is expired
     - ``test_accept_after_long_backpressure_expires`` (top)
     - ``akt_trigger_unit_cover.c_expired``
   * - R18
     - 32-bit crossing counts, and a lag of g behind NOW that is counted
       rather than compared
     - ``test_now_wraps`` (ingress unit) and ``full_rate`` (queues unit) run
       the 32-bit wrap. ``stall_past_two_to_the_16`` (directory unit, run
       stall_16bit) holds g for 65,581 crossings. The long runs stall65k
       (``test_stall_past_16_bit_crossing_counts``) and xing65k
       (``test_crossings_past_two_to_the_16``) take the whole block past
       crossing 65,536. Run stall_wrap builds the directory unit with 16-bit
       crossings: ``stall_past_the_lag_limit`` holds g to a lag of
       2\ :sup:`15` - 16 and ``stall_past_the_crossing_wrap`` past the wrap,
       where the lag stops; ``strobe_in_the_first_cycles_after_reset``
       (directory unit) strobes in each of the first three cycles out of
       reset; ``pins`` (formal) holds for any lag. Run lag16
       (top) builds the whole block with 16-bit crossings and stalls the
       physics port to a lag of 2\ :sup:`15` - 16, which also takes NOW more
       than 2\ :sup:`15` crossings past e
     - ``akt_garbage_collector_cover.c_lag_far_with_strobe``,
       ``akt_garbage_collector_cover.c_commit_while_far``,
       ``akt_garbage_collector_cover.c_lag_stopped``
   * - R19
     - No lock on low bits that match two crossings between h and NOW
     - ``test_lock_refused_while_header_bits_are_ambiguous``,
       ``test_lock_refused_on_an_alias_near_now_after_enable`` (top);
       ``test_stale_header_short_wrap`` (ingress unit)
     - ``akt_link_ingress_cover.c_link_locks``
   * - R20
     - Expiry against the committed collector pointer
     - Crossing lifecycle (Murphi); ``smoke`` and
       ``admission_while_the_collector_frees`` (directory unit, accepts timed
       against the commit). No top-level test
     - ``akt_trigger_unit_cover.c_expired_at_admission``
   * - R21
     - The collector holds its commit for two cycles after an admission
     - Crossing lifecycle (Murphi); ``smoke`` (directory unit)
     - ``akt_trigger_unit_cover.c_admitted``
   * - R22
     - A new marker takes slot g while g's old lists are spliced
     - Crossing lifecycle (Murphi); ``slot_reused_while_the_collector_frees``
       (directory unit). No top-level test
     - ``akt_ingress_queues_cover.c_close_past_ring``,
       ``akt_banks_cover.c_store_with_splice``
   * - R23
     - One list alone in its bank is read at one hit a cycle
     - ``test_single_list_rate``, ``test_lists_past_credit`` (matcher unit);
       the walk assertions of the bank front end checker
     - None
   * - R24
     - Link words hold a stored and a dropped count up to 4095 each
     - ``test_hit_cap``, ``test_truncation_cases`` (matcher unit)
     - None
   * - R25
     - The entry table's size
     - A figure only, no test
     - None
   * - R26
     - read_done rises for a fragment with no reads
     - ``test_empty_fragment``, ``test_random_traffic`` (matcher unit)
     - None
   * - R27
     - read_done waits until the trigger's last list has a slot
     - ``test_spy_stall_alone``, ``test_stalled_port_with_triggers_arriving``
       (top, ring64)
     - ``akt_fragment_builder_cover.c_spy_stalled_physics_moves``
   * - R28
     - The fetch never reads a hit RAM row in the cycle it is written
     - ``a_no_read_of_written_row`` and ``a_fetch_arrived`` (walker checker,
       every matcher and top-level test)
     - None
   * - R29
     - A window stays pinned until its fragment's last beat, also when its
       fragment is short enough to be read ahead in full, and the unpins are
       queued in the order the fragments end, two a cycle
     - ``test_stalled_trigger_keeps_its_crossings``,
       ``test_spy_stall_alone``,
       ``test_stalled_port_with_triggers_arriving`` (top, small4_ring);
       ``test_stalled_port_narrow_trigger_keeps_its_window`` (top, ring64 and
       small4_ring), with hits on links 0 and 1 only and each port stalled in
       turn for RING_DEPTH + 60 crossings; ``smoke`` (directory unit)
     - ``akt_trigger_unit_cover.c_fragments_end_together``,
       ``akt_trigger_unit_cover.c_fragment_ends_during_unpin``
   * - R30
     - A relock that closes no crossing carries the hits dropped since the
       link's last close to its next close. A link's first lock after an
       enable clears them instead when it closes no crossing, and a relock
       on e before the list of e is closed carries them to that list
     - ``test_relock_on_h_carries_unlocked_drops`` (top, links16c, links8,
       links4 and small4_links), with relocks on h
       and on h + 1 after a link_error word and after an order error, and at
       8 and 16 links a relock crossing closed by h after a new link_error
       word and one closed late;
       ``test_relock_on_h_carries_the_drops_to_its_own_close``,
       ``test_relock_one_past_h_closes_h_with_the_drops``,
       ``test_carried_count_goes_to_the_first_close_after_a_new_unlock``,
       ``test_carried_count_goes_to_a_close_of_the_drain``,
       ``test_first_lock_after_enable_clears_the_drops_before_it``,
       ``test_first_lock_after_closes_by_h_carries_the_drops`` (model);
       ``test_clean_start_with_skew_keeps_first_lists_clean`` (top, the same
       runs), with links skewed by up to 8 crossings
       and most of them in the middle of a crossing at the enable;
       ``test_relock_on_the_first_lock_carries_drops`` and
       ``test_carried_count_saturates`` (ingress unit)
     - None
   * - R31
     - A chase from rsp_link is void unless the bank took a read of the same
       context and slot in the cycle before
     - ``test_chase_after_refused_offer_is_void`` (bank unit);
       ``a_chase_after_refused_void`` (bank front end checker)
     - ``akt_banks_cover.c_ecc_void_read``
   * - R32
     - A stuck double error in one free cell's link retires that cell and
       the chain behind it once
     - ``test_stuck_pointer_error_retires_cell_once`` (bank unit)
     - ``akt_banks_cover.c_ecc_retire``
   * - R34
     - The retired count takes every splice written before the outcome, and
       a splice in that cycle starts the new free list
     - ``test_retire_count_with_splice_pending`` (bank unit);
       ``a_cell_invariant`` and ``a_retired_count`` (allocator checker)
     - ``akt_banks_cover.c_ecc_retire``
   * - R40
     - A void read's data and status reach no register, counter or answer
     - ``a_void_read_gated`` (bank front end checker, every bank and
       top-level test)
     - ``akt_banks_cover.c_ecc_void_read``
   * - R41
     - A region-of-interest command word held back by full slots keeps its
       stall count through its own transfer
     - ``test_roi_command_word_after_long_stall`` (top, roi16, roi8 and
       roi4); ``roi_word_held_back_by_full_slots`` (directory unit);
       ``trigger-held`` (formal)
     - None
   * - R42
     - A command word held across a disable gives an expired trigger, and
       STATUS.CMD_HELD shows it
     - ``test_roi_disable_between_beats``, ``test_roi_reset_between_beats``
       (top, roi16, roi8 and roi4); ``roi_word_through_resets`` (directory
       unit); ``trigger-held`` (formal)
     - None
   * - R43
     - A long gap between the two beats with cmd_tready high counts in the
       stall test
     - ``test_roi_mask_beat_held_back`` (top, roi16, roi8 and roi4, holds of
       just over and just under the limit); ``roi_gap_at_stall_limit``
       (directory unit); ``test_stall_count_runs_from_the_command_word``
       (model); ``trigger-held`` (formal)
     - None
   * - R44
     - The time per trigger of one-link accepts is set by the sequencer
     - ``test_roi_one_link_rate`` (matcher unit)
     - None
   * - R45
     - Only a command word with a non-zero opcode in the mask beat's place
       makes the mask erroneous
     - ``test_roi_erroneous_masks`` (top, an accept's and a
       region-of-interest command word as mask beats);
       ``test_framing_of_beats`` (model); ``roi_accepts`` (directory unit);
       ``trigger-framing`` (formal, any mask beat)
     - None
   * - R46
     - An expired region-of-interest trigger gives the five header words only
     - ``test_roi_expired``, ``test_roi_erroneous_masks`` (top);
       ``test_roi_masks`` (matcher unit)
     - None
   * - R47
     - A counter clear between a command's transfer and its command-error
       check splits its counts
     - No test checks the split
     - None
   * - R48
     - A size word never carries the cluster code, and a cluster's second
       word is taken by its place
     - ``a_size_word_without_code`` (cluster finder checker, in the cluster
       unit tests and every top-level test with a clustered link);
       ``test_size_word_never_carries_the_code`` (model);
       ``clustered_random_traffic`` (queues unit, one size word in twenty
       with the code, against the lane model); ``test_cluster_pointer_errors``,
       ``test_cluster_random_errors`` (matcher unit, a third of the size
       words with the code, against the fragment model). The place rule is
       tested in these units only, because no size word with the code
       reaches the queues, banks or matcher at the top level. The bank
       unit's size words never carry the code
     - None
   * - R49
     - The stored words of a clustered list are a whole-cluster prefix of the
       clusters of the hits that reached the finder
     - ``test_policed_third_hit_leaves_a_pair``,
       ``test_part_of_whole_and_truncated_lists`` (model);
       ``test_cluster_quota_drops_and_truncation``,
       ``test_cluster_queue_overflow_behind_stalled_port`` (top, cluster16,
       cluster8 and cluster4, quota and overflow drops after the finder,
       every clustered part checked as a whole-cluster prefix of its lists
       and by the pixel accounting). Drops before the finder are not covered
       at the top level, because the cluster tests leave the policer at its
       reset rate and hold back late hits, and the model checks the
       babbling link's lists with the error flag for their framing only
     - None
   * - R50
     - Filler words of a clustered link are set aside by the trailer bit
       before the code is read
     - ``test_cluster_bank_errors_on_pairs`` (top, cluster16, cluster8 and
       cluster4, where a late pointer error in an origin word's cell leaves
       that word, its size word and the next hit as three filler words in
       place, with the link's trailer bit, checked word for word against the
       model); ``test_cluster_first_origin_pointer_errors`` (matcher unit,
       a bad pointer in an origin word that opens its list at place 48,
       which leaves the list as filler words in place);
       ``test_late_pointer_error_in_an_origin_cell_fills_from_the_origin``
       (model). No testbench decodes a part by the reader's rule itself
     - None
   * - R51
     - A fragment with a clustered link carries the cluster mask word
     - ``test_cluster_mixed_links_with_roi_accepts`` (top, cluster16,
       cluster8 and cluster4, fragments with and without header bit 24,
       every cluster mask word equal to CLUSTER_ENABLE, and
       region-of-interest masks of plain links only, clustered links only
       and both); ``test_cluster_mask_word`` (matcher unit);
       ``a_cluster_mask_word`` (matcher front end checker)
     - None
   * - R52
     - A double error in bits 8:0 of a cluster's word changes its framing
     - ``test_cluster_pointer_errors``, ``test_cluster_random_errors``
       (matcher unit, size words that carry the code framed by place). No
       test changes a word's kind with a double error, in a unit or at the
       top level, where ``test_cluster_bank_errors_on_pairs`` flips bit 12
       or 20 of an origin word's data with a check bit and leaves bits 8:0
       alone
     - None
   * - R53
     - Hits at column 0, row 0, column 511 and row 1023 join clusters
     - ``chip_edges`` (cluster unit); ``test_edges_join_without_wrapping``
       (model)
     - ``akt_cluster_finder_cover.c_edge_low``,
       ``akt_cluster_finder_cover.c_edge_high``
   * - R54
     - The finder adds up to 11 cycles to readout only where the window
       completes after the accept
     - ``a_close_latency`` (cluster finder checker, in the cluster unit
       tests and every top-level test with a clustered link) holds the
       finder's delay of a close to 11 cycles. The readout this adds is not
       covered at the top level. ``test_cluster_readout_shortened`` (top,
       targets_cluster) runs at LATENCY 400, where every window completes
       before its accept, and no run compares the readout of clustered and
       plain links where the window completes after the accept
     - None
   * - R55
     - A pair grant moves the link count, pool and used total by two
     - ``test_pair_quota_against_model``,
       ``test_pair_refused_with_one_cell_left`` (bank unit, USED_CELLS
       checked in every cycle); the buffer manager checker, in every
       top-level test with a clustered link, among them
       ``test_cluster_quota_drops_and_truncation`` (top, cluster16, cluster8
       and cluster4, pairs taken from the reserve and the pool and dropped
       by the quota). In every cycle it holds USED_CELLS and the sum of each
       bank's link counts, the grant being written back included, to the
       grants less the releases with a pair counted as two, and each bank's
       pool to the cells over the links' reserves while no release is under
       way. Every top-level test also ends with USED_CELLS 0 after the drain
     - None
   * - R56
     - A lone hit with the code is sent with ToT 14
     - ``tot_saturation_and_lone_code`` (cluster unit);
       ``test_lone_hit_with_the_code_is_sent_with_tot_14`` (model)
     - ``akt_cluster_finder_cover.c_lone_hit_with_code``
   * - R57
     - The boundary moves past the oldest held cluster and the run of full
       clusters directly behind it, a cycle after a join fills the oldest
     - ``full_table``, ``size_limit`` (cluster unit);
       ``test_full_cluster_waits_behind_an_open_oldest`` (model);
       ``cluster-conserve``, ``cluster-reach`` (formal)
     - ``akt_cluster_finder_cover.c_full_behind_oldest``,
       ``akt_cluster_finder_cover.c_open_behind_full_oldest``
   * - R58
     - Masked lists are flagged and named in the masked-links word, and the
       accounting holds with the masked hits
     - ``test_mask_hot_pixel_mid_window``, ``test_masking_with_quota_drops``
       (top); ``test_masked_links_word`` (matcher unit)
     - ``akt_match_frontend_checker.c_masked_fragment``
   * - R59
     - MAP_CLEAR does not bring back the count of a hit in flight
     - ``map_clear_every_phase`` (monitor unit);
       ``test_map_clear_mid_burst`` (top)
     - ``akt_pixel_monitor_cover.c_clear_in_add``,
       ``akt_pixel_monitor_cover.c_clear_in_write``
   * - R60
     - A pixel firing in every crossing at HOT_INTERVAL 16 and 20 is masked
     - ``stuck_pixel_at_interval_16`` (monitor unit);
       ``stuck_pixel_at_interval_20`` (monitor unit, long);
       ``candidate_count_saturates`` (monitor unit)
     - ``akt_pixel_monitor_cover.c_candidate_saturated``
   * - R61
     - Masking moves no enable, disable or resync by a cycle
     - ``test_mask_enable_disable_resync_cycles``,
       ``test_enable_and_disable_take_effect_at_bvalid_masked``,
       ``test_relock_on_e_carries_the_drops_since_the_unlock_masked`` (top)
     - None
   * - R62
     - No pixel is held by two mask entries
     - ``duplicate_write_refused``, ``write_against_insert`` (monitor unit);
       ``test_duplicate_mask_write_refused``,
       ``test_mask_write_meets_confirmation`` (top); ``a_mask_unique``
       (monitor checker)
     - ``akt_pixel_monitor_cover.c_write_meets_insert``
   * - R63
     - A map read answers within 24 cycles when the strobe stops
     - ``test_map_read_bound_no_strobe`` (top); ``monitor_read_cycles``
       (regs unit)
     - ``akt_pixel_monitor_cover.c_read_bound``
