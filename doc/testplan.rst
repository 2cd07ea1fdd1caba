Test plan
=========

We verify Broome-PFC at two levels. Every hard unit has a self-checking unit
testbench in ``dv/unit``, with a reference model written from the
specification, and the instance and chip testbenches run the tests of
``dv/top_tests.txt`` against the transaction-level model of ``brm_tb_pkg``.
The bound checkers in ``dv/checkers`` carry the assertions, and they also
carry the cover points that show each interesting case really happened. They
are bound in the unit testbenches and in the instance and chip testbenches,
and the chip testbench binds them inside each of its six instances and six
object lanes. The object lane's own checker (``brm_object_lane_chk``) is the
exception. It reads the state of the lane's units, which the lane's
hierarchical block in the chip build hides, so it is bound in the object
lane testbench only.

Features are listed in the order an event meets them, each with its unit
tests, top-level tests and cover points. A cover point is a ``cover
property`` named after its row, and it sits in the checker of the unit that
sees the condition.

The top-level column is read from each test's own coverage data of
``make test``, so it names the tests that hit the row's cover points when they
run alone. Where a test hits only some of them, the cell says which. "Every
test" means all 28 instance and chip tests of ``dv/top_tests.txt`` other than
the thirteen ``chip_tm_*`` tests, whose coverage data the column does not read. A
cover point that no top-level test hits alone is named in the unit column
together with the unit tests that hit it. ``make coverage`` still counts a
point as covered when any test, unit or top-level, hits it.

Link reception
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 22 26

   * - Feature
     - Unit tests
     - Top-level tests
     - Cover points
   * - Packets of up to 20 objects (8 on muon links) are forwarded with their
       positions, and a link that is still open at cycle 32 is closed then
     - ``link_rx``
     - ``inst_errors``. Every other test but ``inst_corner``, ``inst_config``
       and ``inst_reset`` hits ``c_link_full_packet`` only.
     - ``c_link_full_packet``, ``c_link_deadline_close``
   * - The object limit changes exactly at the type boundaries. One object
       past the limit on links 11, 12, 17, 18 or 19 flags framing on that link
       alone, and exactly the limit flags nothing.
     - ``link_rx`` checks both receiver variants but not which link gets
       which
     - ``inst_errors``, in ten directed events after its random ones. They
       check TUSER bits 32 to 38 of every event, the null words of the flagged
       ones, and EVENTS, FLAGGED, OVERRUNS and every LINK_ERR counter by value.
     - ``c_link_full_packet``, ``c_link_framing_error``
   * - CRC-32, framing and id errors set sticky flags for the event
     - ``link_rx``
     - ``inst_errors``. ``chip_errors`` hits ``c_link_crc_error`` and
       ``c_link_id_error``, and ``chip_reset``, ``chip_soft_window``,
       ``chip_soft_output``, ``chip_commit_soft``, ``chip_spy_reset`` and
       ``chip_soft_apb_reset`` hit ``c_link_framing_error``.
     - ``c_link_crc_error``, ``c_link_framing_error``, ``c_link_id_error``
   * - A late header that carries TLAST closes the link at once
     - ``link_rx``, the only test that hits ``c_link_late_header_last``
     -
     - ``c_link_late_header_last``
   * - Vertex word checks (TLAST, CRC-8, id, missing, repeated or late word)
     - ``vtx_rx``, ``event_seq``
     - ``inst_errors``
     - ``c_event_flag_vertex``
   * - Receiver flags reach TUSER of the event, which leaves as null words
     - ``event_seq``, ``link_rx``
     - ``inst_errors``. ``chip_errors`` hits ``c_event_flag_crc`` and
       ``c_event_flag_id``.
     - ``c_event_flag_crc``, ``c_event_flag_framing``, ``c_event_flag_id``
   * - Event starts from a header up to 7 cycles after the grid point
     - ``event_seq`` and ``link_rx``, the only tests that hit
       ``c_event_latest_offset``
     -
     - ``c_event_latest_offset``

The link receiver test checks the close marker of every event against the
time of its closing beat. For example, a late header with TLAST at cycle 20
must close the link at cycle 20, and a trailer that follows it at cycle 22
must neither close it again nor forward anything.

Regionizer and truncation
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 22 26

   * - Feature
     - Unit tests
     - Top-level tests
     - Cover points
   * - Duplication into up to four regions, including the phi wrap
     - ``regionizer``, ``pf_front``
     - Every test
     - ``c_object_four_regions``, ``c_object_corner_phi_wrap``
   * - Crosspoint buffers with credit backpressure, never negative or above
       depth
     - ``regionizer``, the only test that hits ``c_ingress_backlog``
     - ``inst_one_region`` hits all but ``c_ingress_backlog``. Every other test
       hits ``c_crosspoint_push_pop`` only.
     - ``c_crosspoint_full``, ``c_crosspoint_push_pop``,
       ``c_credit_exhausted``, ``c_ingress_backlog``
   * - Concentrator takes four objects a cycle from the waiting crosspoints
     - ``regionizer``
     - Every test
     - ``c_concentrator_all_outputs``, ``c_concentrator_contention``
   * - Truncation at the cap drops only the lowest pT and counts it
     - ``regionizer``
     - Every test
     - ``c_store_at_cap``, ``c_store_truncated``,
       ``c_event_flag_truncated``, ``c_packer_truncated``
   * - The muon cap keeps the four muons of highest pT, ties by key, and so
       decides which tracks leave as muons
     - ``regionizer``
     - ``inst_muon``
     -
   * - Force-close of a late region, with later objects counted as dropped
     - ``regionizer``, the only test that hits ``c_store_force_close`` and
       ``c_store_late_object``, and ``event_seq``, the only one that hits
       ``c_event_flag_overrun``
     - Every test hits ``c_store_two_banks`` only.
     - ``c_store_force_close``, ``c_store_late_object``,
       ``c_store_two_banks``, ``c_event_flag_overrun``
   * - A force-close of the track, cluster or muon store alone sets the
       region's ``rpt_overrun``, with drops and late drops matched per region
       and type in every event
     - ``regionizer``
     - None, because input within the link limits is never force-closed
     - None. The test counts the events, late drops and truncated objects of
       each late type and fails if any count is zero.
   * - The last objects of an event reach their store in the cycles around
       its close, so that the event completes in the cycle before the close,
       in the close cycle or in the cycle after it, for each type
     - ``regionizer``
     - None, because input within the link limits completes every event by
       cycle 74
     - None. The test counts each case at the store ports and fails if any
       count is zero.
   * - A force-close while the store holds a bundle that arrived in the
       cycle before, with the next event's first objects reaching the store
       within a cycle of the completion, for each type
     - ``regionizer``
     - None, because input within the link limits is never force-closed
     - None. The test counts each case at the store ports and fails if any
       count is zero.
   * - Events back to back into one region with objects in every cycle, up
       to and past the cap, and a close that finds the next event already in
       the second bank
     - ``regionizer``
     - Not counted. Only the unit testbench counts these cases.
     - None. The test counts closes with the second bank full for each type,
       and for tracks completions with objects in the cycles before, of and
       after them, and fails if any count is zero.

The ``regionizer`` test compares ``rpt_overrun``, ``rpt_drops`` and the late
drops of every region and type with its model in every event it checks. Late
drops are summed over the 44 cycles that follow the close, and a late drop
outside that window fails the test. In the late-type cases the close comes at
cycle 45, and every link sends a light load from cycle 1 (at most 6 tracks, 8
clusters or 8 muons), which every region completes long before the close. In
each late event the links of one type send their close markers after the
close, most of them behind more objects. That type is then force-closed in
every region while the other two complete, so each bit of ``rpt_overrun``
depends on that store's flag alone. Its bank must hold the ranked top of the
objects sent before the close, and every copy sent after the close must show
up as a late drop of its region and type. For example, in an event where only
the muon links close late, a report OR that leaves out the muon flag clears
every bit of ``rpt_overrun``.

The close-edge cases send one type into one region, with a light random load
on the other types. Each link of the type sends up to three objects (four for
clusters) from cycle 0 and closes. The last links of the type, as many as the
concentrator takes in a cycle, each send one more object and close after the
event window at cycle 59, one cycle (gap 1) or three cycles (gap 3) after that
object. Because these markers come late, the next event's first objects
already wait in the crosspoints when the event completes. We find the
earliest close ``C`` at which every event completes, and then run four events
at every close from ``C - gap - 3`` to ``C + 1``. For example, with ``C`` at
62 and gap 3 the close runs from 56 to 63, over the cycles in which the last
objects and then the close markers reach the store.

Which side of the close an object falls on depends on the latency inside the
regionizer, which its ports do not fix. In these cases the testbench watches
the input port of every store and gives the model the copies that reached the
store before its close. The model then gives the bank, the drops, the overrun
flag and the late drops, which are checked at the regionizer ports as in
every other case, and a copy at a store that its region does not hold fails
the test. At the store port we use the rules of ``brm_trunc_store_chk``.
Events are numbered by completions, a bundle that comes with the completion
belongs to the next event, and a bundle that arrives in the close cycle of an
event that has not completed is late.

The back-to-back cases send nine events into one region with the close at
88. The first links of the type (four, or two for muons) share one less than
the cap, the cap, one more than the cap or the most those links can carry, and
each sends one object a cycle from cycle 0. Each of these events completes
before the close of the event ahead of it, so that close finds the second bank
full. For tracks every third event fills the region from all 12 links (240
tracks), which drains for a whole period, so the next event's objects follow
its completion with no idle cycle. Clusters and muons cannot fill a period within
the link limits, so for them the objects run in every cycle only inside an
event. These cases are checked against the model of the stimulus alone.

The credit invariant is also proved at 2 links by 2 regions (Formal proofs,
Crosspoint credits).

A muon's pT reaches the output streams only through the muon cap, because a
muon candidate carries the pT of its track (Broome-PFC specification, section
Tie-break key and truncation). In random events the last muon kept and the
first muon dropped seldom differ by a single pT count, which is all that a
swap of the two lowest pT bits can change, so ``inst_random`` does not show
whether those bits arrive intact. ``inst_muon`` puts five to eight muons into
the core of one region per event, over a physics event, each next to a
primary track of its own with a higher pT than any jet track. The muons share
every pT bit above the lowest two, so those two bits and the key decide which
four the region keeps, and the tracks of the others leave as charged hadrons.
The test prints how many regions went over the muon cap and how many of those
were decided below pT bit 2.

In a copy of the RTL with the two lowest pT bits of the first muon into the
muon store swapped, every other instance test passes, ``inst_random`` over
3,200 events included, and ``inst_muon`` fails within its first five events on
seeds 1 to 5. The ``regionizer`` test also fails on that copy, because it
compares every stored muon with its model.

Region pipelines
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 22 26

   * - Feature
     - Unit tests
     - Top-level tests
     - Cover points
   * - Vertex association by dz cut, and every track primary when the vertex
       word is not valid
     - ``pf_front``
     - Every test but ``inst_one_region``, which hits ``c_vertex_primary`` and
       ``c_vertex_pileup`` only
     - ``c_vertex_primary``, ``c_vertex_pileup``, ``c_vertex_invalid``
   * - Track-cluster linking inside the cone, with clusters shared by tracks
     - ``linker``, ``pf_front``
     - Every test
     - ``c_linker_cluster_link``, ``c_linker_cluster_shared``,
       ``c_linker_full_region``
   * - Muon-track linking
     - ``linker``, ``pf_front``
     - Every test
     - ``c_linker_muon_link``
   * - Tie-breaking of equal distances and pairs exactly on the cone
     - ``linker``
     -
     -
   * - Particle-flow candidates of every type
     - ``pf_front``
     - Every test
     - ``c_pf_electron``, ``c_pf_muon``, ``c_pf_neutral``, ``c_pf_photon``
   * - Pile-up weights of neutrals with and without primary neighbours, over
       the whole weight range, and zero weight for pile-up charged
     - ``pu_weight``, ``sorter``
     - Every test but ``inst_corner``, which hits all but ``c_weight_zero`` and
       ``c_weight_partial``
     - ``c_weight_lone_neutral``, ``c_weight_neighbours``,
       ``c_weight_zero``, ``c_weight_partial``, ``c_weight_one``,
       ``c_weight_pileup_charged``
   * - Weight tables of both configuration epochs
     - ``pu_weight``
     - ``inst_config``, ``inst_corner``, ``inst_reset``, ``chip_config``,
       ``chip_reset``, ``chip_commit_soft``, ``chip_soft_apb_reset``
     - ``c_weight_odd_epoch``
   * - Top-16 sort by weighted pT, ties by lower index
     - ``sorter``
     - Every test but ``inst_one_region``, which hits all but
       ``c_sort_exactly_16``
     - ``c_sort_empty``, ``c_sort_exactly_16``, ``c_sort_over_16``,
       ``c_sort_tie``
   * - Packing of three regions into 48 beats, back to back events, null
       words for flagged events
     - ``packer``, ``sorter``
     - ``inst_errors``, ``chip_errors``. Every other test hits
       ``c_packer_ring_full`` and ``c_packer_back_to_back`` only.
     - ``c_packer_ring_full``, ``c_packer_back_to_back``,
       ``c_packer_flagged``

The linker checker sees only the link results, not the distances, so ties
have no cover point, and no top-level test is named for them. The linker test
drives equal-distance ties and pairs exactly on the cone in its directed cases
and prints how many it checked.

Time multiplexing
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 22 26

   * - Feature
     - Unit tests
     - Top-level tests
     - Cover points
   * - Slot lock, event starts after a missing earliest header, unlock after
       three off-grid headers and relock, the lock again at a late first
       claim after a lock on a lone header, and the early lock in the 7
       cycles before the header window, with its link record and the advance
       of its start, also when the slot's events change lanes
     - ``tm_distributor``
     - Not read from coverage data. The ``chip_tm_*`` tests make late
       claims, late locks and early locks by their stimulus.
     - ``c_tm_start_late_header``, ``c_tm_slot_unlock``,
       ``c_tm_slot_relock``, ``c_tm_early_lock``,
       ``c_tm_early_lock_other_lane``
   * - A start that only its advance lets in makes the newest event give way,
       which loads no region and starts no output while the rest of its
       schedule stays, and it still retires at its output cycle. The next
       output start comes 60 or more cycles after the last one. The spy ends
       a capture or playback that the start meets.
     - ``event_seq``, ``spy``
     - Not read from coverage data
     - ``c_event_advance_seven``, ``c_event_give_way``,
       ``c_event_give_way_twice``, ``c_event_retire_without_output``,
       ``c_event_output_soon_after_retire``,
       ``c_event_output_spacing_least``, ``c_spy_capture_cut``,
       ``c_spy_play_cut``
   * - Time-multiplex errors and words outside every window, and which beats
       are headers: packets that end at TLAST or with the lane's frame, beats
       after a trailer, stray words with and without the marker, discarded
       headers that open no packet, and packets cut by ``rst_n``
     - ``tm_distributor``
     - ``chip_errors``, ``chip_reset``, ``chip_reset_first``,
       ``chip_spy_reset``
     - ``c_tm_error``, ``c_tm_discard``
   * - Collector returns events in order at fixed latency, substitutes
       missing events and cuts short a stream that stops or changes its id.
       The instances' last beat after a one-cycle ``rst_n`` is no order
       error. A push compacts the queue, which moves queued events after an
       early lock, and an event due under 60 cycles after the last beat 0
       leaves no beat. Neither the beat 0 of a moved event nor instance
       beats that rise in the 7 cycles after it count as order errors.
     - ``tm_collector``
     - ``chip_order_errors`` hits all but ``c_collector_reset_in_output``.
       ``chip_irq_rst_short`` checks the one-cycle ``rst_n``.
       ``chip_soft_window``, ``chip_soft_output``, ``chip_reset_first``,
       ``chip_spy_reset`` and ``chip_soft_apb_reset`` hit all but
       ``c_collector_order_error`` and ``c_collector_id_change``.
       ``chip_reset`` and ``chip_commit_soft`` hit
       ``c_collector_substituted`` and ``c_collector_queue_deep``, and
       ``chip_random``, ``chip_config``, ``chip_errors`` and ``chip_spy`` hit
       ``c_collector_queue_deep`` only.
     - ``c_collector_substituted``, ``c_collector_cut_in_output``,
       ``c_collector_order_error``, ``c_collector_queue_deep``,
       ``c_collector_id_change``. The points of the moves and skips
       (``c_collector_moved``, ``c_collector_moved_some``,
       ``c_collector_skipped``, ``c_collector_moved_sent``,
       ``c_collector_moved_rise_quiet``, ``c_collector_moved_rise_counted``)
       are not read from coverage data.

The checkers hold the start spacing with the advance at every unit that sees
the starts. ``brm_tm_distributor_chk`` requires that a start without an
advance comes 60 or more cycles after the grid point of the slot's last start,
and that one with an advance comes 53 or more cycles after it, falls short of
a whole number of periods by exactly the advance and has offset 0
(``a_spacing``, ``a_advance_offset``). ``brm_event_seq_chk`` keeps the ages of
the events in flight and which of them gave way. It checks that every start
meets the start rule and that the sequencer accepts by it, that a new T0 lies
60 or more cycles after the newest event that still loads, and that the flag
sample, close, bank pops, loads, output start and retire strobe of every event
come at its T0. An event that gave way must have its bank pops and its retire
strobe but no loads and no output start, so it never counts in FLAGGED, and
output starts must be 60 or more cycles apart (``a_start_spacing``,
``a_start_rule``, ``a_advance_offset``, ``a_load_spacing``,
``a_link_on_schedule``, ``a_close_on_schedule``, ``a_pop_on_schedule``,
``a_load_on_schedule``, ``a_retire_on_schedule``, ``a_out_on_schedule``,
``a_out_spacing``, ``a_flagged``). ``brm_spy_chk`` checks the spy's copy of
the start rule (``a_start_rule``) and the end of a capture or playback at a
start (``a_capture_cut``, ``a_play_cut``, ``a_play_cut_live``,
``a_play_cut_left``). ``brm_tm_collect_lane_chk`` keeps its own image of the
queue and applies the compaction rule at each push. It checks that a push
meets the distributor's spacing, that a moved event stays 53 or more cycles
behind the one before it, that an event due under 60 cycles after the last
beat 0 leaves no beat, and that the lane's beat 0s are 60 or more cycles apart
(``a_sched_spacing``, ``a_sched_move``, ``a_skip_due``, ``a_start_spacing``,
``a_beat0_spacing``). Its reference of the counts holds off the order checks
of a moved or skipped event at its beat 0 and for the 7 cycles after it
(``a_subst_counted``, ``a_order_counted``).

Configuration, counters and resets
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 22 26

   * - Feature
     - Unit tests
     - Top-level tests
     - Cover points
   * - COMMIT copies the shadow once the previous epoch has drained, and
       events carry the epoch parity
     - ``inst_regs``, ``csr``, ``event_seq``
     - ``chip_config``, ``chip_reset``, ``chip_commit_soft``.
       ``chip_soft_apb_reset`` hits all but ``c_commit_waits_drain``, and
       ``inst_config``, ``inst_corner`` and ``inst_reset`` hit
       ``c_commit_copy`` and ``c_event_epoch_odd``.
     - ``c_commit_copy``, ``c_commit_waits_drain``, ``c_commit_done``,
       ``c_event_epoch_odd``
   * - APB writes during events, held while COMMIT is pending, byte strobes
       and PSLVERR
     - ``csr``
     - ``chip_config`` hits all but ``c_apb_error``. ``chip_reset``,
       ``chip_commit_soft`` and ``chip_soft_apb_reset`` hit
       ``c_config_broadcast`` and ``c_apb_error``, ``chip_spy`` hits
       ``c_apb_partial_strobe`` and ``c_apb_error``, ``chip_reset_first`` hits
       ``c_config_broadcast``, and ``chip_spy_reset`` hits ``c_apb_error``.
     - ``c_config_broadcast``, ``c_apb_wait_commit``,
       ``c_apb_partial_strobe``, ``c_apb_error``
   * - Saturating counters and CNT_CLEAR
     - ``inst_regs``, the only test that hits ``c_counter_saturated``, and
       ``csr``
     - Every ``inst_*`` and ``accuracy_*`` test hits ``c_counter_cleared``.
     - ``c_counter_saturated``, ``c_counter_cleared``
   * - IRQ_STATUS set by the counter strobes and commit done, W1C, IRQ_MASK
       and ``irq``, with reads, clears, soft resets, ``s_apb_presetn`` and
       ``rst_n`` placed on and next to the cycle in which a count lands
     - ``csr`` checks the bits, W1C, IRQ_MASK and ``irq`` under random
       counter strobes, but places no edge next to a landing
     - ``chip_soft_apb_reset`` (FLAGGED), ``chip_irq_tm`` (TM_ERRORS),
       ``chip_order_errors`` (ORDER_ERRORS), ``chip_irq_rst`` and
       ``chip_irq_rst_short`` (``rst_n``). ``chip_errors`` and
       ``chip_reset_first`` read IRQ_STATUS away from landings.
     - None. Each of these chip tests counts its own cases.
   * - ``rst_n`` inside a window and in the output window, with resync at the
       next header
     - ``link_rx``, ``event_seq``, ``tm_collector``, ``linker``,
       ``pf_front``, ``pu_weight``, ``sorter``
     - ``chip_reset``, ``chip_reset_first`` and ``chip_spy_reset`` hit all
       three points. ``inst_reset``, ``chip_soft_output``,
       ``chip_soft_window`` and the three ``chip_soft_apb_reset`` runs hit
       ``c_link_reset_open`` and ``c_event_reset_in_window``, and
       ``chip_commit_soft`` hits ``c_event_reset_in_window``.
     - ``c_link_reset_open``, ``c_event_reset_in_window``,
       ``c_collector_reset_in_output``
   * - Each reset of the instance alone, ``rst_n`` and ``presetn`` in
       mid-traffic and ``cfg_rst_n`` between events, with an event start, a
       spy access, a COMMIT request or a configuration write in the first
       cycle that takes one. Event starts in the first cycle of ``rst_n`` low
       and in the last cycle that the instance spends in reset are lost, and
       configuration reads are answered during the reset.
     - ``event_seq``, ``link_rx``, ``regionizer``, and ``inst_regs``, which
       also resets the link counters alone through their own reset copy
     - ``inst_reset``
     - None. The test checks each case itself.
   * - ``s_apb_presetn`` alone abandons COMMIT, and both resets together load
       the defaults
     - ``csr``, ``inst_regs``
     - ``chip_reset``. Every other test hits ``c_config_defaults`` only.
     - ``c_commit_abandoned``, ``c_config_defaults``
   * - ``s_apb_presetn`` that cuts short a spy access holds the next transfer
       until the spy has answered or ``rst_n`` is asserted, and the old answer
       ends no transfer
     - ``csr`` with answers held back as the spy does, and ``csr_spy`` with
       the spy itself, the only tests that hit ``c_abandoned_answer_dropped``
     - None
     - ``c_abandoned_answer_dropped``
   * - Soft reset of one instance, in a header window, during output and in
       the four cycles before beat 47 of an event that still leaves whole,
       and its release by ``s_apb_presetn``
     - ``csr``
     - ``chip_soft_window``, ``chip_soft_output``, ``chip_reset_first``,
       ``chip_spy_reset``, ``chip_soft_apb_reset``
     - ``c_collector_cut_in_output``
   * - Spy capture, playback, clear and STOP, and reset during them
     - ``spy``, with ``spy_small`` running it again at 5 links, the only
       tests that hit ``c_spy_capture_late`` and ``c_spy_play_late_start``,
       and ``ram_sp`` for the memory wrapper under the spy
     - ``chip_spy`` hits ``c_spy_play_rearmed``, ``c_spy_stop_armed``,
       ``c_spy_clear_done`` and ``c_spy_window_write``, and ``chip_spy_reset``
       hits ``c_spy_window_write`` and ``c_spy_reset_in_window``.
     - ``c_spy_capture_late``, ``c_spy_play_late_start``,
       ``c_spy_play_rearmed``, ``c_spy_stop_armed``, ``c_spy_clear_done``,
       ``c_spy_window_write``, ``c_spy_reset_in_window``

The ``packer``, ``pu_weight``, ``sorter``, ``linker`` and ``pf_front``
testbenches drive their inputs and check the outputs at the falling clock
edge. Their output checks go by the ``rst_n`` that the unit sampled at the
last rising edge, because the driver has already set the port for the next
cycle. The outputs of the cycle in which ``rst_n`` falls are therefore still
checked against the model, and the output start or TVALID must be low in
each cycle that follows a rising edge with ``rst_n`` low. The ``link_rx``
testbench checks that the error flags of both receivers read zero in the
first cycle after each reset and in the cycle after it, before any beat can
reach them.

The chip scoreboard keeps every count of the instance and chip counters with
the cycle in which the interface's counter timing table says it lands, and
with the resets that meet it, so a counter read is judged against the value
of its own cycle. These tests read counters in the cycle a count lands and in
the cycle before:

.. list-table::
   :header-rows: 1

   * - Test
     - Counters read next to a landing
   * - ``chip_random``
     - EVENTS and TRUNC
   * - ``chip_errors``
     - FLAGGED and LINK_ERR, and TM_ERRORS and DISCARDED of its two stray
       headers. A read that would fall within two cycles of an earlier one
       is left out, so seed 1 makes only one of the four stray-header reads.
   * - ``chip_soft_output``
     - SUBSTITUTED, around the first null beat of a cut or substituted event

These reads are judged after the drain, when the model has predicted every
event that counts by then. The TM_ERRORS of headers that the lock rule skips
after ``rst_n`` are compared as totals after the drain only. ORDER_ERRORS is
read next to its landings by ``chip_order_errors`` and TM_ERRORS by
``chip_irq_tm`` (below).

The chip tests draw the cycle of every SOFT_RESET write from the seed, except
in these cases, which set it themselves:

* the sets of ``chip_soft_output`` on chosen output beats,
* the sets of ``chip_soft_apb_reset`` next to a FLAGGED landing (below),
* the releases of ``chip_soft_window`` and ``chip_reset_first`` in the header
  window.

A drawn write that sets a bit goes into the four cycles before beat 47 of a
delivered event on a coin toss, and always for the first hold of the loop in
``chip_soft_apb_reset``. ``chip_soft_output`` has four such writes among its
beats. An event held in this way leaves whole but loses its counts.
``chip_soft_output`` and ``chip_soft_apb_reset`` fail when none of their
writes met that window, and each chip test that sets SOFT_RESET prints how
many did.

The chip scoreboard also keeps IRQ_STATUS, IRQ_MASK and the ``irq`` pin. A
bit is set in the cycle in which a count of its counter lands, and the counter
log decides, from the resets that meet the count, whether the count still
reaches the counter. A count that a reset removes in exactly the first cycle in
which the counter reads zero still sets its bit, as the interface's interrupt
timing gives it, and one removed later sets none. W1C writes, IRQ_MASK writes,
commit done and ``s_apb_presetn`` are kept with the cycles that the interface
gives them. After the drain every chip test judges each of its IRQ_STATUS
reads, and the ``irq`` pin in every cycle from cycle 2 on, against this model.

``chip_soft_apb_reset`` runs on three seeds (``chip_soft_apb_reset_s2`` and
``chip_soft_apb_reset_s3`` are the other two). After its loop of soft resets
it gives chosen events a CRC error, so that their instance flags them and
FLAGGED takes the count at ``G + 251``, and it places an edge one cycle before,
on or one cycle after that landing. The edge of each kind is the cycle in which
its rule takes effect:

.. list-table::
   :header-rows: 1

   * - Edge
     - Cycle compared with the landing
     - Outcome for the bit at offsets -1, 0, +1
   * - IRQ_STATUS read
     - First cycle of the access phase
     - Reads 0, 1, 1
   * - W1C write of every bit
     - Access phase + 1, the first cycle cleared
     - Set, set (the new event wins), cleared
   * - SOFT_RESET write that holds the flagged event's instance
     - Access phase + 3, the first cycle in which its counters read zero
     - Not set, set (removed in its landing cycle), set
   * - Fall of ``s_apb_presetn``
     - First low cycle
     - Lost, set for one cycle, set for two cycles
   * - Rise of ``s_apb_presetn``
     - First high cycle
     - Set, lost, lost

Every bit is cleared about 30 cycles before the landing, so the bit rises
there, and every edge but a read is followed by a read. A bit that
``s_apb_presetn`` clears one or two cycles after it rises shows only on the
``irq`` pin. A rise one cycle after the landing needs two or more low cycles,
so that the landing falls in a low cycle after the first. Each of two rounds
takes the fifteen cases once, in an order drawn from the seed, with the lane
of the flagged event and the length of the reset (one to three cycles) drawn
as well. After the drain the test counts, from the model, every edge that lies
within a cycle of a landing whose bit was clear in the cycle before. It prints
the fifteen counts and fails when any of them is zero. On seeds 1, 2 and 3
every case was met at least twice. A copy of the testbench whose model sets no
bit for a count removed in its landing cycle fails seed 1 at its two soft
resets with offset 0, where IRQ_STATUS reads ``0x410`` against the ``0x400``
of that model and ``irq`` is high.

``chip_irq_tm`` places the same fifteen edges next to a TM_ERRORS landing, two
rounds on seed 1. Each chosen event carries a stray header 45 cycles after its
grid point, naming the opposite slot outside its window, so TM_ERRORS takes
the count 4 cycles later and DISCARDED counts the header and its trailer. The
soft reset holds instance 4, which leaves the chip counters alone, so bit 8
must be set at all three offsets. Every read edge is followed three cycles
later by a read of TM_ERRORS, and the total is checked after the drain, so a
count that is lost or taken twice shows in a read or in the total. Every case
was met at least twice on seed 1.

``chip_irq_rst`` places ``rst_n`` next to a FLAGGED landing ``L`` of a flagged
event and next to a TM_ERRORS landing of a stray header, with every IRQ bit
unmasked. The offset of a fall is its first low cycle ``R`` less ``L``, and
that of a rise its first high cycle ``Y`` less ``L``. The instance counters
read zero from ``R + 2`` and the chip counters from ``R + 1``, so the bit
follows from where that first zero cycle falls:

.. list-table::
   :header-rows: 1

   * - Edge
     - Counter
     - Offsets
     - Bit at each offset
   * - Fall
     - FLAGGED
     - -3, -2, -1, 0, +1
     - Not set, set (removed in its landing cycle), set, set, set
   * - Rise, 2 or 3 cycles low
     - FLAGGED
     - -1
     - Not set
   * - Fall
     - TM_ERRORS
     - -2, -1, 0, +1
     - Not set, set (removed in its landing cycle), set, set
   * - Rise, 2 cycles low
     - TM_ERRORS
     - -1, 0, +1
     - Not set (the header was in flight at the reset), not set, set
       (removed in its landing cycle)
   * - Rise, 1 cycle low (``chip_irq_rst_short``)
     - TM_ERRORS
     - -1, 0, +1
     - Not set (in flight, due after the release), set (removed in its
       landing cycle), set

A release never falls in cycles 1 to 7 of a header window, because the later
headers of an event whose earliest header the reset removed name an unlocked
slot, and the chip model does not follow them. All lanes share their grid
phase modulo 10, and a FLAGGED landing lies in cycle 1 of the next lane's
window, so a rise next to it is placed one cycle before only. After each
pulse the test reads IRQ_STATUS, TM_ERRORS, ORDER_ERRORS and the FLAGGED of
the flagged instance, and the ``irq`` pin is judged in every cycle. The chip
model judges a chip count by the cycle of what it counts (a header, a
discarded word or an output beat), so a count whose source came before the
reset is lost even when it would land after a short reset has ended.
After each one-cycle ``rst_n`` of ``chip_irq_rst_short`` ORDER_ERRORS must
stay at zero, although the instances are in reset one cycle after the
collector and their last beat reaches it in its first cycle out of reset.
The ``tm_collector`` unit test has the same case at unit level.

``chip_order_errors`` raises ORDER_ERRORS. No stimulus at the chip ports can
do it, because an instance takes its event id and output timing from the
distributor, so the test forces the outputs of the lane 2 instance in front
of the collector (``cand_tvalid`` and ``cand_tuser`` inside ``brm_top``) for
one cycle, which stands for a faulty instance. Beat 0 of an event is due to
leave in cycle ``D``, and an instance beat ``b`` reaches the collector in
cycle ``D + b - 2``:

.. list-table::
   :header-rows: 1

   * - Fault at the instance outputs
     - Output of the event
     - SUBSTITUTED from
     - ORDER_ERRORS from
   * - No stream valid on beat 0, every stream from beat 1 on (output one
       cycle late)
     - Substituted
     - ``D + 1``
     - ``D + 2``
   * - Stream 3 shows the next id of the lane on beat 0
     - Substituted
     - ``D + 1``
     - ``D + 1``
   * - Stream 3 shows the next id on beat 17
     - Stream 3 null from beat 17, TUSER of the event plus bits 32 and 38
     - ``D + 18``
     - ``D + 18``
   * - No stream valid on beat 10
     - Every stream null from beat 10
     - ``D + 11``
     - ``D + 12``

Each fault runs twice. IRQ_STATUS and ORDER_ERRORS are read around every
landing, one of them in the landing cycle or the cycle before, and the totals
of both counters are checked after the drain.

Object lane
-----------

The ``object_lane`` testbench drives the six candidate streams of one output
lane and predicts the 16 jets and the 8 taus of every event with the bit-exact
jet and tau models, from the 288 words it sends, the OR of their flags and the
jet and tau configuration of the parity of beat 0. It checks every jet and tau
beat, its TUSER, TLAST and overflow strobe in its own cycle (jet beat ``k`` at
``J + 172 + k``, tau beat ``t`` at ``J + 110 + t``), and both streams all zero
in every other cycle. The rows below are those of the jets, and the tau rows
follow in Tau builder.

.. list-table::
   :header-rows: 1
   :widths: 30 22 22 26

   * - Feature
     - Unit tests
     - Top-level tests
     - Cover points
   * - Capture of an event into the bank of its turn, with its id, the OR of
       its flags and the configuration of its epoch parity, and the next
       capture into a bank while its rows still leave
     - ``object_lane`` parts ``random`` (two configurations, random parity) and
       ``spacing``
     - Every ``chip_*`` test. ``jet_accuracy`` hits all but
       ``c_jet_event_after_pause``.
     - ``c_object_capture_while_feeding0``, ``c_object_capture_while_feeding1``,
       ``c_jet_take_in_sum``, ``c_jet_event_after_pause``,
       ``c_object_capture_parity1``
   * - Seeds from the region heads, ties to the lower region, the seed
       threshold at JET_SEED - 1 and JET_SEED, steps without a seed, and more
       than 16 seeds
     - ``object_lane`` parts ``random`` and ``corner``
     - Every ``chip_*`` test and ``jet_accuracy``. ``chip_jet`` runs seed
       thresholds of 400, 1280 and 2000.
     - ``c_jet_cone_seed_tie``, ``c_jet_cone_step_without_seed``,
       ``c_jet_cone_overflow``, ``c_jet_cone_seed_at_threshold``,
       ``c_jet_cone_head_below_threshold``, ``c_jet_cone_empty_event``
   * - Cone test with the phi wrap and the 255 clip, a seed on a four-region
       corner at the wrap, every candidate in one cone, and JET_CONE at 0 and
       at 65535
     - ``object_lane`` part ``corner``, the only test that hits these points
     - ``chip_jet`` runs cones of 2000, 8403 and 20000
     - ``c_jet_cone_zero``, ``c_jet_cone_widest``,
       ``c_jet_cone_join_across_wrap``, ``c_jet_cone_join_at_clip``,
       ``c_jet_cone_past_clip``, ``c_jet_cone_corner_at_wrap``,
       ``c_jet_sum_all_lanes_one_jet``, ``c_jet_sum_every_candidate``,
       ``c_jet_out_every_candidate``
   * - Sums, reciprocal, axis offset, phi wrap of the axis and saturation of
       the jet word
     - ``object_lane`` part ``corner`` (candidates at the largest pT), the only
       test that hits ``c_jet_sum_pt_clamp`` and ``c_jet_out_saturated``
     - ``jet_accuracy`` and every ``chip_*`` test but ``chip_irq_rst_short``
       and ``chip_order_errors`` hit ``c_jet_out_axis_phi_wrap``
     - ``c_jet_sum_pt_clamp``, ``c_jet_out_saturated``,
       ``c_jet_out_axis_phi_wrap``
   * - Fixed jet latency at every event spacing, back-to-back events with 16
       seeds each, every seed at another candidate than the same step of the
       event before (review finding J1), one event alone after a pause and a
       61-cycle gap
     - ``object_lane`` parts ``random`` (300 or more such pairs) and
       ``spacing``
     - Every ``chip_*`` test checks 440 cycles from the grid point to jet
       beat 15 and counts its latency checks
     - ``c_jet_cone_back_to_back_full``, ``c_jet_event_after_pause``,
       ``c_object_capture_relock_gap``
   * - Flagged, substituted and cut-short events give 16 null jets with their
       flags, and the overflow bit with JET_OVERFLOW
     - ``object_lane`` parts ``random`` and ``corner`` (bit 32 on one later beat
       only)
     - Every ``chip_*`` test and ``jet_accuracy``. ``chip_jet`` adds a soft
       reset, the cut event of review finding J4, and the counters read next
       to their landings and cleared by CNT_CLEAR bit 8.
     - ``c_jet_out_overflow``, ``c_jet_cone_flag_blocks_seed``,
       ``c_object_capture_late_error``
   * - ``rst_n`` during the jet beats of an event and during the capture of
       the next
     - ``object_lane`` part ``reset``
     - ``chip_jet``, ``chip_reset``
     - ``c_jet_out_reset_in_beats``, ``c_object_capture_reset_in_capture``

The ``object_lane`` testbench also counts these corners over its events
(overflow, saturation, a phi wrap, a jet of all 288 candidates, a seed tie, an
empty and a flagged event, an event of parity 1, and 300 or more events with 14
or more seeds), and a run of all its parts fails when one of them was never
met. The tau corners of the next section are counted in the same way.

The J1 case is counted on its own. An event counts when it passed, found 16
seeds and started exactly 60 cycles after an event that also found 16, with
no reset between them, and when each of its 16 seeds is another candidate
than the seed of the same step in that event. A run of all parts fails with
fewer than 300 such events and prints the count in its closing line. The
``random`` part gives 353 of them on the fixed seed.

Tau builder
-----------

The random events of the ``object_lane`` testbench carry hadronic tau decays
among their jets (30 % of the jets): one prong, one prong with one or two
photons near the prong, and three prongs with a charge sum of +1 or -1, some
of them with a photon. The other candidates have random types and charges, so
most busy events have more than 8 tau seeds. The parts ``random``,
``spacing`` and ``reset`` use the default tau configuration on parity 0 and
another one on parity 1, and ``random`` rewrites both banks with random tau
settings as it does for the jets.

The physics events of the chip testbench carry hadronic taus too. In 40 % of
them one of the 1 to 4 jets is replaced by a tau decay, and two of them in a
quarter of those events with two or more jets. A tau has a visible pT of
20 GeV or more and decays into one prong (30 %), one prong with one or two
photons (45 %) or three prongs with a charge sum of +1 or -1 (25 %). Every
prong is a primary track with a hadronic cluster of 30 to 90 % of its pT
within one unit, so the track links to that cluster. The photons are EM
clusters up to 3 units off in eta and 6 to 20 units off in phi, inside the
default strip, and no track links to them, so they leave as photon
candidates with a weight from the prong beside them. The two other prongs of
a three-prong decay lie within 8 units of the leading one, which takes 40 %
or more of the pT. Each tau is placed 90 units or more in eta or in phi from
every jet axis, so that no jet particle reaches its signal cone or strip.
The instance tests draw no taus and keep their stimulus.

The chip tau scoreboard finds a generated tau by the eta and phi of its
leading prong among the tau words of its event, which that prong seeds. Every
chip test prints the tau words by decay mode and by prong count, and the
generated taus of each mode with the decay modes of the words they gave. A
chip test that sends physics events fails when no generated tau gives a
one-prong word, a one-prong word with neutral pions or a three-prong word, so
that a generator that stops making taus cannot go unnoticed.

.. list-table::
   :header-rows: 1
   :widths: 30 22 22 26

   * - Feature
     - Unit tests
     - Top-level tests
     - Cover points
   * - Seeds from the region heads of free charged candidates (types 1 and
       2) in beat order, behind muons and photons of higher pT, ties to the
       lower region within one half and across the halves, two equal seeds in
       one signal cone, the threshold at TAU_SEED - 1 and TAU_SEED, and
       TAU_SEED 0 with photons only and with charged candidates
     - ``object_lane`` parts ``random`` and ``corner``
     - ``chip_tau``, ``tau_accuracy``
     -
   * - Signal cone, strip and isolation cone by type: prongs on the boundary
       of a signal cone of 400 and one unit outside, strip photons on each
       edge and corner of the default strip and one unit outside, TAU_SIGNAL
       0, TAU_ISO 65535 and a strip of 255 at the 255 clip, and a tau across
       the phi wrap
     - ``object_lane`` part ``corner``, and ``random`` for the wrap
     - ``chip_tau``
     -
   * - Free bits of the taus apart from those of the jets (candidates in a
       jet and in a tau), and an isolation sum that counts the prongs of
       earlier taus and muons but never photons or neutral hadrons
     - ``object_lane`` parts ``random`` and ``corner``
     - ``chip_tau``
     -
   * - Decay mode of every prong and strip count (two-prong and four-prong
       taus), prong count clamped at 15, charge sum clamped to -8 and 7, and
       saturation of the pT and the isolation sum
     - ``object_lane`` parts ``random`` and ``corner`` (five prongs and a muon
       at the largest pT, 17 negative and 9 positive prongs)
     - ``tau_accuracy`` for the decay modes, and every ``chip_*`` test
       for the one-prong, one-prong with neutral pions and three-prong taus
       of its generator
     - ``c_tau_out_mode_other``, ``c_tau_out_mode_one``,
       ``c_tau_out_mode_one_pi0``, ``c_tau_out_mode_two``,
       ``c_tau_out_mode_three``, ``c_tau_out_mode_three_pi0``,
       ``c_tau_sum_many_prongs``, ``c_tau_out_many_prongs``,
       ``c_tau_sum_charge_clamp``, ``c_tau_out_charge_high``,
       ``c_tau_out_charge_low``, ``c_tau_sum_pt_clamp``,
       ``c_tau_out_pt_clamp``, ``c_tau_sum_iso_clamp``,
       ``c_tau_out_iso_clamp``
   * - Isolation decision on the full sums: ``256 x I`` equal to
       ``TAU_ISO_REL x P`` and one unit above, TAU_ISO_REL at 0 and 255, and
       three prongs of 4095.75 GeV with a muon of 2343.75 GeV, isolated, and
       the same tau on the boundary and one unit above it (review finding T3)
     - ``object_lane`` part ``corner``
     - ``tau_accuracy``
     - ``c_tau_out_isolated``, ``c_tau_out_not_isolated``,
       ``c_tau_out_isolated_wide_pt``
   * - More than 8 seeds, the overflow bit with ``ev_tau_overflow`` on tau
       beat 0, a leftover head at TAU_SEED and at TAU_SEED - 1, and a leftover
       muon that never counts
     - ``object_lane`` parts ``random`` and ``corner``
     - ``chip_tau``
     - ``c_tau_out_overflow``
   * - Fixed tau latency at every event spacing, TLAST on beat 7, TDATA and
       TUSER zero while TVALID is low, and back-to-back events with 8 seeds
       each, every seed at another candidate than the same step of the event
       before (review finding T1)
     - ``object_lane`` parts ``random`` (3,000 events at 60-cycle spacing),
       ``spacing`` and ``corner`` (25 events of moved seeds)
     - Every ``chip_*`` test checks tau beat ``t`` at ``G + 363 + t`` and
       the zero words, on the jet streams too, and counts its latency checks
     - ``c_object_lane_capture_in_tau_window``
   * - Flagged events give 8 null taus with their flags and bit 42 clear,
       also when the flag is on one later beat of one stream and the event
       would otherwise overflow
     - ``object_lane`` parts ``random`` and ``corner``
     - Every ``chip_*`` test
     - ``c_tau_out_flagged``
   * - Tau configuration of the parity of beat 0, with both banks rewritten
       in the cycle after beat 0 and parity 1 on later beats only
     - ``object_lane`` parts ``random`` and ``corner``
     - ``chip_tau``
     -
   * - ``rst_n`` during the tau beats of an event and during the capture of
       the next
     - ``object_lane`` part ``reset`` (one-cycle resets in tau beats 0, 3
       and 7), ``tau_sumout`` (one-cycle resets in tau beats 0, 5 and 7 and
       a long one from beat 3)
     - ``chip_tau`` (during tau beats 1 to 6), ``chip_reset``
     - ``c_tau_out_reset_in_beats``
   * - TAU_SEED, TAU_CONE, TAU_STRIP and TAU_ISO_REL: defaults, field widths,
       byte strobes, a write held by a pending COMMIT, and the taus of each
       event built with its own epoch
     -
     - ``chip_tau`` runs six settings that change every field, with the copy
       at an event start, in the capture, in the tau steps and on the tau
       beats of an event of the lane
     -
   * - TAU_OVERFLOW, counted in the cycle after tau beat 0 and cleared by
       CNT_CLEAR bit 8
     -
     - Every ``chip_*`` test reads it at the end. ``chip_tau`` reads it next
       to its landings and clears it next to a landing.
     -
   * - A soft reset, after which the lane goes on with the collector's null
       events, and an event of the older epoch cut short at its first beat
       after its bank was rewritten (review finding J4), which gives 8 null
       taus with its flags
     -
     - ``chip_tau``
     -
   * - Decay mode, prong count, pT and isolation decision against a
       double-precision model with cones in radians
     -
     - ``tau_accuracy``, ``tau_accuracy_alt``
     -

The testbench counts these tau corners over its checked events: the overflow
bit, a saturated pT and a saturated isolation sum, a tau across the phi wrap,
a seed tie and a tie across the halves, isolation exactly on the boundary,
isolated and non-isolated taus, each of the six decay modes, and 300 or more
events with 8 seeds that all moved from the event before. A run of all its
parts fails when one of them was never met.

The cone cover points of a join step compare each free candidate with the seed
of the step. ``c_jet_cone_join_across_wrap`` needs a constituent whose
``dphi`` was brought back by 1440, ``c_jet_cone_join_at_clip`` one at a
distance of exactly 255 in eta or phi, and ``c_jet_cone_past_clip`` a free
candidate left out at 256 to 511 in one coordinate and 0 in the other, which
the 8-bit magnitudes alone would put inside the cone.
``c_jet_cone_corner_at_wrap`` is a step whose constituents lie in four or more
regions with one of them across the wrap. ``c_jet_cone_back_to_back_full`` is
an event with 16 seeds that starts 60 cycles after another event with 16
seeds, and ``c_object_capture_relock_gap`` an event start 61 cycles after the one
before. The two reset points sample the cycle in which ``rst_n`` is low, so
they carry no ``disable iff``.

The new points of the cone, capture and output checkers were read from the
coverage data of the ``object_lane`` test alone.

Testbenches
-----------

Each unit testbench compares its unit with a model of its own and ends with
``$fatal`` on a mismatch or on a case that it never reached. The runner counts
a test as passed only when it exits cleanly and has printed a line that begins
with ``TEST PASSED``. A bound assertion
that fails stops the run in the same way. Some testbenches run a second part
after their unit cases, which is named in the table.

Most testbenches stop at their first failed check. ``object_lane``,
``tau_sumout`` and ``tm_collector`` list their mismatches and fail at the end
of the run or of the case, and ``linker``, ``pf_front``, ``pu_weight`` and
``sorter`` go on past the first one when ``+max_errors`` asks for more. With
``+stop_on_error`` these seven stop at their first failed check, after a line
that begins with ``ERROR`` or ``MISMATCH`` and gives the cycle. The mutant
runs pass it to every unit test.

The ``tau_sumout`` testbench holds the tau units to the reset rule of the
tau stream. The taus of an event whose candidate beat 0 left before
``rst_n`` are lost, and the first taus after the reset are those of the first
event whose beat 0 leaves after the release. The units are in reset from the
first cycle ``X`` in which ``rst_n`` is low, and their output registers still
hold their beat in ``X``. So every record and beat of a cut event up to ``X``
must be exactly the model's, TUSER included, and no beat of that event may
leave after ``X``, during the reset or after the release. The run checks 19
beats of cut events before their reset and 45 empty beat slots after it, and
fails when either count is zero.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Testbench
     - Unit
     - Checks
   * - ``link_rx``
     - ``brm_link_rx`` at 20 and at 8 objects
     - Forwarded objects, close time and error flags of every event against
       the receiver model, over clean events, CRC errors, missing, late and
       stray words, wrong ids and slots, late trailers, headers with TLAST and
       resets, and flags clear after each reset. A second part runs the
       receivers and ``brm_vtx_rx`` behind ``brm_event_seq``.
   * - ``vtx_rx``
     - ``brm_vtx_rx``
     - Error flags and the vertex of every event in every cycle from 36
       cycles after its grid point until the next event start reaches the
       receiver, and all flags zero after a reset late in the event.
   * - ``event_seq``
     - ``brm_event_seq``
     - Receiver starts and windows, region closes, bank pops and output starts
       with their id, context and flags against the event schedule, with
       random offsets, gaps, resets under traffic and starts closer than the
       period, which must be ignored. Starts with an advance must be accepted
       by the start rule, and the newest event must give way when only the
       advance lets the start in, with its bank pops and its retire strobe but
       no loads and no output start. Every event that no reset ends must have
       one flag sample, one close, three bank pops and one retire strobe, with
       three loads and one output start unless it gave way. The cases are
       early locks of every advance one period after a late lock, runs of one
       to four events on the late grid of which only the newest gives way, an
       early lock after an empty period where nothing gives way, two early
       locks in a row, early locks as the first start after a reset and one
       event after it, 800 events of random late and early locks, and seven
       starts whose age plus advance falls short of the rule, which must be
       ignored.
   * - ``regionizer``
     - ``brm_regionizer``
     - Banks, drops, overrun flags and late drops of every region and type
       against ``brm_region_model``, in the late-type, close-edge and
       back-to-back cases and at the earliest close of each load. A second part
       runs worst-case single-region loads, where the last store write of an
       event must come by cycle 87.
   * - ``linker``
     - ``brm_linker``
     - Link results of every region against the model, with directed ties,
       pairs on the cone, cone zero, the largest cone and resets.
   * - ``pf_front``
     - ``brm_pf_front``
     - Candidates of every region against the model, with resets. A second
       part runs sectors 0 and 5 side by side.
   * - ``pu_weight``
     - ``brm_pu_weight``
     - Weights of every neutral against the model, in both bank epochs, at the
       phi wrap and at field extremes, with resets.
   * - ``sorter``
     - ``brm_sorter``
     - Ranked candidates of every region against the model, under, at and
       over 16, with resets. A second part runs the weight engine, sorter and
       packer on the event schedule.
   * - ``packer``
     - ``brm_packer``
     - Every beat against the model, with missing and stale regions, flagged
       events and a reset during the beats.
   * - ``inst_regs``
     - ``brm_inst_regs``
     - Register reads, configuration writes, COMMIT and its drain, counters
       and both resets against a cycle model of the register map, and
       ``m_reg_ready`` in every cycle: one cycle after each strobe, and none
       for a strobe under ``presetn``.
   * - ``csr``
     - ``brm_csr`` with six ``brm_inst_regs``
     - APB transfers, byte strobes, PSLVERR, broadcast, COMMIT, interrupts,
       soft resets and slow answers of the register bus, against its model.
       The wait states of every transfer against the interface's table, with
       configuration writes held for 1 to about 300 cycles and answers
       delayed as by SPY_DATA and PLAY, PSLVERR and PRDATA zero while
       PREADY is low, and PRDATA zero for every write. While a second
       COMMIT waits for the drain of the first, reads and writes of instance
       registers of all six instances (SPY_ADDR of instance 3 among them)
       take 3 wait states, and each write strobes only the instance it
       addresses and leaves the shadow and active configuration unchanged.
       A configuration write that follows is held until COMMIT clears.
       Reads drive random
       PWDATA, so CNT_CLEAR reads zero and clears nothing even with its bits
       set, with PSLVERR under ``rst_n``.
       ``s_apb_presetn`` in the first and later cycles of chip, instance,
       unmapped and held transfers, with PREADY, PSLVERR and PRDATA zero
       from the second low cycle through the first high one, a CNT_CLEAR
       that takes effect only when begun before the reset, and a transfer
       set up in the first cycle after it. ``s_apb_presetn`` during spy
       accesses whose answer comes up to 8 cycles late, followed by chip,
       configuration and instance transfers that take the wait states of the
       table plus those up to the old answer, or up to the cycle after a
       ``rst_n`` pulse.
   * - ``csr_spy``
     - ``brm_csr`` with ``brm_spy`` and ``brm_inst_regs`` of instance 0
     - A PLAY write cut by ``s_apb_presetn`` in each of its access cycles and
       by longer resets, and cut STOP and SPY_DATA accesses, each followed in
       the first cycle after the rise by a SPY_STATUS, SPY_DATA, EVENTS or ID
       access. Wait states, PSLVERR and data against the interface, the
       longest hold of 8 cycles, and ``rst_n`` ending a hold. A SPY_CTRL
       read with every PWDATA bit set returns zero and leaves playback armed.
   * - ``spy``, ``spy_small``
     - ``brm_spy`` at 21 and at 5 links
     - Captured and played words, SPY_DATA accesses, refusals while armed, STOP
       and resets during a capture and a playback. Starts with an advance end a
       capture of a start 3 cycles late at its row 55, with rows 55 to 59 and 0
       to 2 written empty and a pattern in rows 60 to 63 left as it was, and a
       capture on the grid point at row 59. A start with an advance that falls
       short of the rule during a capture changes nothing. A playback of three
       events ends at row 56 of the second, the start runs live and
       SPY_PLAY_LEFT keeps one, a playback armed again plays the next two
       whole, and a single playback ends at row 59. Starts with an advance
       while armed are captured and played like any other. Every checked access
       is answered one cycle after its strobe, three for an accepted SPY_DATA
       access and nine for PLAY, and SPY_CTRL reads zero without an error.
   * - ``ram_sp``
     - ``brm_ram_sp`` at 64 x 256 and 24 x 12
     - Read data against a model, and exactly one ``fakeram7_64x256`` in the
       macro shape.
   * - ``tm_distributor``
     - ``brm_tm_distributor``
     - Event starts, steered words and discarded words per cycle and
       time-multiplex errors per case, with slot lock, relock, corrupt and
       jumping ids and stray words. Directed cases of the header rules on
       several lanes and links, which also check each time-multiplex error
       pulse by cycle: a packet without TLAST or with TLAST low on its
       trailer, a packet cut by its frame with a word carrying the marker in
       frame cycle 31, a beat after a trailer, lone words before the first
       event and before a locked slot's event, objects carrying the marker
       inside packets, and ``rst_n`` in mid-packet. Each start's advance is
       checked with it. Late locks on a first event without its earliest
       header or with marker ``0xA4``, after ``rst_n`` and after an unlock,
       and the early lock back with advance 1 to 7, after one and two late
       events, after a run of up to nine late events and after a grid point
       without an event. Late claims in a row that keep the grid, also right
       after a lock on a whole event and after an early lock, with another
       slot's event on the lane 32 cycles after the late claim's grid point.
       A fresh late lock after a lone stray header on another lane, and a
       stray on the lane of the next event, which joins it and leaves the
       slot not fresh. An early lock after a late or an early lock, a header
       at grid + 52 (an error) and at + 53 and + 59, one on a lane that
       carries another slot's event, and stray headers on the slot's idle
       lane and on other lanes that open no packet. The earliest link comes
       back on another lane than the slot's last event, and two lanes could
       lock a slot early in one cycle, where only the one with a link missing
       from the slot's record locks. Copies of an on-time header from a link
       in the record must be errors, on an idle lane, on a lane that the slot
       has left, and at the end of another slot's window and in the cycle
       after it. Random traffic runs over 30 grid points of every slot with
       lost or spoiled earliest headers.
   * - ``tm_collector``
     - ``brm_tm_collector``
     - Every output beat, substitutions and order errors per case, with
       missing, late, cut and id-changing streams and resets of one and more
       cycles in mid-event. Early locks 1 to 7 cycles early after one to
       four late events, where every other moved event comes from the
       instance at its old time and must be substituted without an order
       error. Moved events whose instance beats rise up to 7 cycles after
       the moved beat 0, or show another id at it, count no order error, and
       those that rise 8 or more cycles after it or change their id at beat
       3 count one each. Late runs longer than the queue and with empty
       periods, where only the queued events move, runs of five to eight
       events on a late grid whose oldest moved event leaves no beat and
       counts once (two lanes in one cycle, one lane twice), a reset with
       moved events queued, quiet times that wrap the 9-bit time base, and
       four rounds of random traffic as the distributor sends it.
   * - ``object_lane``
     - ``brm_object_lane``
     - Every jet and tau word, TUSER, TLAST, overflow strobe and latency
       against the class-based jet and tau models, in four parts: ``random``
       (3,000 consecutive events at 60-cycle spacing, half of them with 14 or
       more jet seeds and a third with 8 tau seeds), ``spacing`` (random
       spacing of 60 to 200 cycles, one event alone after a pause and a
       61-cycle gap), ``corner``
       (the directed cases of the Object lane and Tau builder tables) and
       ``reset``. A run of all parts also requires 300 or more events of
       review finding J1 and 300 of finding T1.
   * - ``tau_cone``
     - ``brm_tau_cone``
     - Seeds, prong, strip and isolation masks of both halves, found bits,
       the done strobe and the overflow bit of every step against a
       reference model, over directed corners worked out by hand and random
       events at 60 to 120 cycles, with resets inside an event. The bank
       carries noise outside its frozen window.
   * - ``tau_sumout``
     - ``brm_tau_sum`` and ``brm_tau_out``
     - Every tau record and every tau beat with its TUSER, TLAST and
       overflow strobe against a record and word model, over the isolation,
       clamp, decay mode and count corners, flagged events and random
       events, with resets that cut events in their mask beats and in their
       tau beats.

The top-level tests run the instance testbench (``inst_*`` and
``accuracy_*``) or the chip testbench (``chip_*``), and both compare every
output word, TUSER and TLAST with the transaction-level model. The instance
testbench also requires the last beat of every event exactly 295 cycles after
its T0, and beat 0 of each event as many cycles after beat 0 of the event
before as their T0s are apart, which is exactly 60 for events sent back to
back. The chip testbench requires the last beat exactly 300 cycles after the
grid point at the chip ports, except for the events around a lock on a header
other than the earliest, which must leave where the interface puts them. The
chip testbench also predicts the 16 jets of every event of
every lane with the jet model and checks each jet beat, its TUSER and the
jet beat 15 exactly 440 cycles after the grid point. In the same way it
predicts the 8 taus with the tau model and checks tau beat 7 exactly 370
cycles after the grid point. Every test counts these jet and tau latency
checks and fails unless each count equals the number of events that left the
candidate streams with a grid point and kept their jets or taus. An event
loses them when ``rst_n`` falls in the cycle of its candidate beat 47 or
later, before the cycle of its jet beat 15 or tau beat 7. Cut-short, substituted
and flagged events count like any other.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``inst_random``
     - 3,200 consecutive physics events at full link occupancy, one every 60
       cycles, and then the counters by value and CNT_CLEAR. Fails unless
       every event reached the outputs exactly 60 cycles after the one before
       it. ``inst_one_region``, ``inst_muon`` and the accuracy runs check the
       same spacing. A copy of the testbench that sends every 97th event one
       cycle late fails ``inst_random`` with 3,167 of 3,199 pairs 60 cycles
       apart.
   * - ``inst_one_region``
     - 50 events at full occupancy with every object in one region
   * - ``inst_muon``
     - 400 events in which the muon cap decides by the two lowest pT bits
   * - ``inst_corner``
     - Four-region corners at the phi wrap, every eta boundary and a halo jet,
       with flat weight tables, so that every listed object leaves exactly
       once
   * - ``inst_errors``
     - 400 events with link and vertex errors of every kind, then the link
       limit events
   * - ``inst_config``
     - 400 events with configuration writes and COMMIT under traffic
   * - ``inst_reset``
     - Each reset of the instance alone in mid-traffic, with an access in the
       first cycle after it
   * - ``accuracy_low``, ``accuracy_high``
     - 2,000 physics events at 20 and at 120 pile-up vertices, judged by the
       NumPy model: 99 % of the neutrals above 2 GeV within 3 % in weighted
       pT, and 99.5 % of the link decisions equal. Every miss is printed.
   * - ``jet_accuracy``
     - 2,000 random events of the ``object_lane`` testbench, judged by the NumPy
       jet model: every jet's constituent count and pT equal, and the axis
       within one unit of eta and of phi for 99 % of the jets above 20 GeV
   * - ``jet_accuracy_alt``
     - The same on 400 events at JET_SEED 2560 and JET_CONE 4728
   * - ``tau_accuracy``, ``tau_accuracy_alt``
     - 400 random events of the object lane testbench at the default tau
       configuration and at another value of every tau field, judged by the
       NumPy tau model: for 99 % of the taus above 20 GeV, decay mode and
       prong count equal, pT within 1 % and the isolation decision equal
   * - ``chip_random``
     - 360 events over the six lanes, in order per lane with their ids
   * - ``chip_config``
     - Configuration writes and COMMIT under traffic, with both epoch
       parities seen
   * - ``chip_errors``
     - CRC errors, corrupt ids and stray headers, with the counters read next
       to their landings
   * - ``chip_reset``
     - ``rst_n`` in a window, ``s_apb_presetn`` and the soft reset of one
       instance
   * - ``chip_soft_window``
     - A soft reset released in every cycle of a header window and around it
   * - ``chip_soft_output``
     - Soft resets written on chosen output beats of an event
   * - ``chip_commit_soft``
     - COMMIT while one instance is held in soft reset
   * - ``chip_reset_first``
     - Each reset alone in mid-traffic, then an APB access and a header in
       the first cycle after it
   * - ``chip_spy``
     - Capture, playback of one and of three events, a written event and STOP
   * - ``chip_spy_reset``
     - ``rst_n`` during a capture and a memory write, and a soft reset during
       a playback
   * - ``chip_soft_apb_reset``, ``chip_soft_apb_reset_s2``,
       ``chip_soft_apb_reset_s3``
     - Interrupt edges next to FLAGGED landings on seeds 1, 2 and 3
   * - ``chip_irq_tm``
     - Interrupt edges next to TM_ERRORS landings
   * - ``chip_irq_rst``, ``chip_irq_rst_short``
     - ``rst_n`` next to FLAGGED and TM_ERRORS landings, and a one-cycle
       ``rst_n`` with no order error
   * - ``chip_order_errors``
     - Forced faults at the outputs of one instance, with SUBSTITUTED and
       ORDER_ERRORS read next to their landings
   * - ``chip_jet``
     - Six COMMITs of JET_SEED and JET_CONE during traffic, each event's jets
       checked against its own epoch, a held write during a pending COMMIT,
       JET_OVERFLOW next to its landings and CNT_CLEAR bit 8, ``rst_n`` at a
       jet beat, a soft reset, and the event of review finding J4
   * - ``chip_tau``
     - Six COMMITs of the four tau registers during traffic, each event's taus
       checked against its own epoch, shadow writes inside events, a held
       write during a pending COMMIT, TAU_OVERFLOW next to its landings and
       CNT_CLEAR bit 8, ``rst_n`` at a tau beat, a soft reset, and the event
       of review finding J4 for taus
   * - ``chip_tm_packet``
     - Lane 0 carries slot 2, with link 3 its only link at offset 0, the
       other object links at 1 to 4 and the vertex word at 6. Link 3's next
       header must be found after a packet left without its trailer and
       after a beat sent behind a trailer (each in an event of slot 1 moved
       to lane 0, 40 cycles before), and after a lone word with TLAST low 20
       cycles before, once before the slot's first lock and once with the
       slot locked. Each event of slot 2 must leave whole at its grid point
       + 300, and the two events of slot 1 flagged for framing.
   * - ``chip_tm_relock``, ``chip_tm_relock_marker``
     - On the lanes of ``chip_tm_packet``, slot 2's first event after
       ``rst_n`` loses link 3's header, and so does its first event after
       stray headers at three grid points have unlocked it. One header is
       missing with its whole packet and the other carries marker ``0xA4``,
       in the other order in the second test. Each such event locks the slot
       late, the next event locks it early with advance 1, and the late
       event must leave as a substituted flagged null event at its grid point
       + 300. It counts once in SUBSTITUTED, and neither in ORDER_ERRORS nor
       in FLAGGED of instance 2, because it gave way. Every other event must
       leave whole.
   * - ``chip_tm_late_lock``, ``chip_tm_late_lock_marker``
     - The cases of ``chip_tm_relock`` with event ids from 200, as in the
       first example of the interface, and a third case after a second
       unlock in which two events in a row lose link 3, so that both leave
       as substituted flagged null events at their grid points + 300.
   * - ``chip_tm_late_lock_two``
     - Slot 2's first two events lose link 3, the first event after an
       unlock loses it, and the event right after an early lock loses it
       too. The early lock saw every link, so that event is claimed one
       cycle late, keeps its grid point and must leave flagged at grid point
       + 300. Every other late event must leave as a substituted flagged
       null event at its grid point + 300.
   * - ``chip_tm_late_lock_long``
     - Slot 2's first five events lose link 3. The first has sent its beat 0
       when the early lock comes and must leave flagged at its grid point +
       301, the second must leave no beat and count once in SUBSTITUTED, and
       the last three must leave as substituted flagged null events at their
       grid points + 300.
   * - ``chip_tm_two_missing``
     - Slot 2 runs on its grid, and events 212 and 218, and then three events
       in a row from 236, lose link 3. Each must be claimed one cycle late,
       keep its grid point and leave flagged at grid point + 300, with no
       lock and nothing moved, and the events after them must leave whole.
   * - ``chip_tm_stray_header``
     - The word ``0xA502_0000_0000_00C8`` with TLAST low on link 3 of lane 0
       at grid point + 40, + 55 and + 59 of three events of slot 2. Each must
       count once in TM_ERRORS and in DISCARDED, and the next event must be
       claimed on link 3 and leave whole.
   * - ``chip_tm_late_claim``
     - Lanes 0 to 2 share lane 0's timing. Slot 2 locks on its whole event
       200 on lane 0, and event 206 lacks link 3. It must be claimed one
       cycle late with offset 1, keep its grid point and leave as 48 flagged
       beats with its id at grid point + 300, and slot 3's event 312 on
       lane 0, 32 cycles after event 206's grid point, must be claimed there
       and leave whole.
   * - ``chip_tm_late_claim_run``
     - Slot 2 locks on its whole event 200, and events 206 to 230 lack link
       3. Each must leave as 48 flagged beats with its id at its grid point
       + 300, and every clean event whole.
   * - ``chip_tm_stray_copy``
     - Slot 2 runs whole on lane 0, and lane 1, idle since ``rst_n``, shows
       ``0xA502_0000_0000_00E6`` with TLAST high on link 3, 5 cycles before
       event 230's grid point. It must count once in TM_ERRORS and in
       DISCARDED, and every event must leave whole.
   * - ``chip_tm_copy_after``
     - Slot 1 runs on lane 1, 24 cycles behind slot 2 on lane 0. Link 7 of
       lane 1 sends ``0xA502_0000_0000_00E0`` with TLAST high in the last
       cycle of slot 1's window and again in the next cycle. The first goes
       to instance 1, which flags slot 1's event, and the second must count
       once in TM_ERRORS and in DISCARDED, with slot 2's events whole.

The ``chip_tm_*`` tests take their event starts from a model of the
distributor rules in the chip testbench (``brm_tm_model``), not from the
fixed lock of one slot per lane that the other chip tests use. The model
follows the packets and frames of every object link, opens no packet for a
discarded header, and follows the lock, header window, late and early locks
with the advance of their starts, the slot's record of links, the relock of
a fresh slot and unlock of every slot, and it gives TM_ERRORS and DISCARDED.
It does not keep the counts of the record, so the relock at a header that
differs from its link's count is modelled and tested in ``tm_distributor``
only. No chip test sends such a header. At each start the chip scoreboard applies the
sequencer's start rule, so that the newest event gives way where the interface
says, and compacts the lane's queue as the collector does. A moved event must
leave substituted, and an event due under 60 cycles after the lane's last
beat 0 must leave no beat. Each test also works out the starts of slot 2 and
the outcome of each of its events from the losses it injects, by the
interface's rules, and holds the model's starts, its lock counts and every
outcome to that plan, so a rule that the model and the design get wrong in
the same way still fails it. Every test reads TM_ERRORS, DISCARDED and
SUBSTITUTED against the plan and ORDER_ERRORS as zero. The late lock tests,
``chip_tm_two_missing`` and ``chip_tm_stray_header`` also hold EVENTS and
FLAGGED of instance 2 to the plan, where every event that lost link 3 is
flagged except those that gave way, which send nothing. A plusarg
``+tm_cases`` runs a subset of a test's cases (letters ``u``, ``c``, ``a`` and ``b`` of ``chip_tm_packet``,
``i``, ``u``, ``v``, ``c``, ``r`` and ``l`` of the late lock tests, ``a`` and
``b`` of ``chip_tm_two_missing`` and ``a``, ``b`` and ``c`` of
``chip_tm_stray_header``). The four tests of the link record check every
event of every slot, whole or flagged with its id.

Coverage
--------

The target is 90 % of the lines and of the branches of the RTL, both in total
and for ``brm_instance.v`` on its own, and every cover point of this plan hit
by at least one test. Verilator's line coverage has one point per block of
statements, and its branch coverage has one point per arm of every ``if``,
``case`` and ``?:`` in procedural code. Continuous assignments and instances
carry no points, so a purely structural file such as ``brm_region_pipe.v``
shows none. ``brm_top.v`` has no flop, because each instance registers its own
reset copies, so it counts as structural. A point counts once however many
testbenches and instances reach it. Exclusions are listed in
``dv/coverage/exclusions.txt``, one a line with the file, a source line or
range, and the reason. The verification flow document describes how the
data is taken and merged (Verification flow, Coverage).

Formal proofs
-------------

Each harness of ``dv/formal`` instantiates its unit, keeps the registered
history that the properties need, and states as ``assume`` only what the
interface promises at the unit's ports. A property is one expression over that
history, because Yosys reads no ``|->`` or ``##``. A proof by k-induction also
carries lemmas that tie the harness counters to the unit's own registers, so
the induction closes in a few steps although the properties span hundreds of
cycles. Every property is written a second time as concurrent SVA in the
unit's bound checker, which the unit, instance and chip tests run, except
where its table says otherwise.

Each test bug in the tables below was applied to a copy of the unit outside
the repository and run against a copy of the ``.sby`` file, so no make target
repeats it. "Not run" means that no test bug was tried for that property.

Regionizer slice
~~~~~~~~~~~~~~~~

The regionizer slice (``brm_region_slice``) holds the filters, ingress
queues, crosspoints, concentrators and truncating stores of two links and two
regions. We use regions 0 and 1, which share sector 0, so an object can go
to both and the sector's halo crosses the phi wrap. The ingress queues and the
crosspoints hold two items each, each concentrator has one output and each
store a cap of two. The two links then compete for the one concentrator
output, and the store overflows from the third object of an event. The
environment sends at most one item per link and cycle and never writes a full
ingress queue, which the link limits guarantee at full size.

We follow one watched object. A free input picks it on a given link as it
arrives, once per run, so the proof covers whichever object that is, and the
harness marks it in the charge bit, which nothing in the slice reads. The
order proof marks a second, later object of the same link for the same region
in the top z0 bit. The watched link and region are task parameters, and the
four tasks of a property cover every crosspoint of the slice, because abc pdr
did not converge within the time budget with both left free. For the same
reason the crosspoints are two deep rather than four, where one order task
alone runs for minutes.

.. list-table::
   :header-rows: 1
   :widths: 22 18 12 22 26

   * - Property
     - Proof
     - Engine and depth
     - SVA
     - Test bug and reported failure
   * - Every object accepted for a region reaches that region's store exactly
       once or is counted as a late drop. It never reaches a region outside
       its mask, and once popped from its crosspoint it is in the next
       bundle of the concentrator.
     - ``brm_region_slice.sby``, tasks ``delivery_link0_region0`` to
       ``delivery_link1_region1``
     - abc pdr, unbounded
     - ``brm_region_out_chk``: ``a_watch_once``, ``a_watch_next_bundle``,
       ``a_watch_delivered``. ``brm_ingress_chk``: ``send_once``,
       ``backlog_in_queue``. ``brm_trunc_store_chk``: ``late_counted``
     - ``brm_crosspoint.v``, ``write_index = count_reg`` in place of
       ``count_reg - pop``. A push during a pop then writes past the last
       valid entry, which loses the new object and repeats an old one.
       ``delivery_link0_region0`` fails at step 5, where the popped watched
       object is missing from the next bundle.
   * - The objects of one link for one region leave their crosspoint in
       arrival order.
     - ``brm_region_slice.sby``, tasks ``order_link0_region0`` to
       ``order_link1_region1``
     - abc pdr, unbounded
     - ``brm_region_out_chk``: ``a_watch_order``
     - The same ``brm_crosspoint.v`` change. ``order_link0_region0`` fails at
       step 7, where the later object leaves first.

The proof stops at the store input. The ranked merge and the count of objects
truncated at the cap are left to the ``regionizer`` unit test and its model. A
watched object that is lost before its crosspoint shows up in the order proof
as soon as a later object of the same link leaves for that region. A proof
that an object leaves its crosspoint ahead of its own close marker needs a
marker counter, and with it one task takes about four CPU-minutes, so that
rule is checked only in simulation, by ``a_watch_delivered``.

In simulation the checker watches one object per crosspoint at a time, the
first one pushed after the previous watch ends, and counts the entries and
close markers ahead of it. Because an object is known by its key there, and a
key repeats from event to event, bundles are compared only while the watched
object's own event is current.

Crosspoint credits
~~~~~~~~~~~~~~~~~~

The credit harness (``brm_credit_formal``) holds the ingress queues of two
links and their crosspoints for two regions, with the crosspoints four deep as
in the design. It counts, per crosspoint, the pushes of the dispatcher less
the pops, which is the occupancy that the credits stand for. The environment
starts in reset, never sends an object and a close marker in the same cycle,
sends every object with its core region in its mask, and pops only a valid
head, as the concentrator proof shows for the concentrator.

.. list-table::
   :header-rows: 1
   :widths: 24 16 12 22 26

   * - Property
     - Proof
     - Engine and depth
     - SVA
     - Test bug and reported failure
   * - A crosspoint never holds more than its depth, and the dispatcher never
       pushes into a full one, so a credit never goes negative or above the
       depth
     - ``brm_credit.sby``, ``prove`` (ingress queue of 6) and
       ``prove_queue`` (ingress queue of 42, as in the design)
     - abc pdr, unbounded
     - ``brm_credit_chk``: ``a_crosspoint_overflow``, ``a_credit_negative``,
       ``a_credit_above_depth``
     - ``brm_ingress.v``: ``CREDIT_INIT`` one above the crosspoint depth.
       pdr reports the ``prove`` task failed but writes no trace, because
       ``yosys-witness`` stops on the witness. ``smtbmc yices`` at depth 12
       on the same copy fails the assertion that no push meets a full
       crosspoint at step 6.
   * - A crosspoint head is valid exactly when the count is non-zero
     - ``brm_credit.sby``, ``prove`` and ``prove_queue``
     - abc pdr, unbounded
     - None for the head itself. ``brm_crosspoint_chk`` checks the
       crosspoint's own count (``no_overflow``, ``no_underflow``,
       ``count_in_range``).
     - Not run

``brm_ingress_chk`` also checks the dispatcher's own credit counters in
simulation (``credit_in_range``, ``send_needs_credit``,
``return_below_depth``).

Concentrator and truncating store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The concentrator is proved at its three real sizes. Its harness tracks which
crosspoints have popped their marker of the current event and counts the
cycles that a current head waits. It assumes only what the crosspoint FIFOs
guarantee, namely that a head stays valid and unchanged until it is popped.

The truncating store is proved at a cap of two with two inputs a cycle. The
``.sby`` file predefines ``BRM_DEFS_VH`` and gives pT and the key two bits
each, because PDR did not finish in five minutes with full-width fields at a
cap of three and four inputs, nor in 150 s with 3-bit fields. Two bits of pT
still give ties, and two key bits allow four objects an event, twice the cap.
Events are numbered by completions, a close belongs to the oldest event not
yet closed, and a watched event is picked by a free input at the completion
that starts it. Two more free inputs, held constant, give a watched key and
its pT. The harness assumes the following of its environment:

* keys are unique within an event, as link and position make them,
* ``s_complete`` is low in a cycle after one with ``m_full`` high, as the
  concentrator holds its completion,
* closes run at most two events ahead of completions, which is as many
  force-closed events as the 2-bit owed counter holds. The checker's
  ``owed_no_saturation`` watches this in simulation.

The store registers each bundle and merges it in the next cycle, while its
counts, hand-over and late drops stay in the arrival cycle (Broome-PFC
specification, Regionizer). At the ports this form equals a store that merges
in the arrival cycle. A miter of the two stores at a cap of three, with two
inputs and 2-bit fields and the same inputs from a reset with quiet inputs,
asserted equal counts, drop counts, overrun flags, full flags, late drops and
bank entries below the count, and abc pdr proved it unbounded. The miter and
the store that merges in the arrival cycle were built on a copy outside the
repository and are not kept, so no make target repeats this proof.

The checker applies the same rules at full size to every object instead of a
watched one. It keeps each event's entered objects, checks every one of them
against the reported bank, and checks the sums once the event has completed
and its late drops have shown on ``m_late_drops``.

The store's only overrun output is ``m_overrun_next``, the next value of the
head bank's flag, so the harness registers it and checks the register as the
flag. In simulation, ``brm_trunc_store_chk`` (``overrun_next``) checks that the
flag equals the next value of the cycle before, and ``brm_regionizer_chk``
(``a_overrun_is_store_or``) checks in every cycle out of reset that each
region's ``rpt_overrun`` equals the OR of its three store flags. The bank pops
that ``brm_event_seq`` registers are checked against the decode of
``load_start`` and ``load_slot`` by ``brm_event_seq_chk``
(``a_load_pop_decode``) and against the schedule by the ``event_seq`` test.

.. list-table::
   :header-rows: 1
   :widths: 24 16 12 18 30

   * - Property
     - Proof
     - Engine and depth
     - SVA
     - Test bug and reported failure
   * - No crosspoint is popped while its head is empty
     - ``brm_concentrator.sby``, ``track``, ``cluster``, ``muon``
     - abc pdr, unbounded
     - ``brm_concentrator_chk``, ``pop_only_valid_heads``
     - ``brm_concentrator.v``, ``s_head_valid & head_marker & ~done_reg``
       made ``head_marker & ~done_reg``. ``track`` fails ``no_empty_pop`` at
       step 1.
   * - At most ``N_SEL`` objects are popped a cycle
     - ``brm_concentrator.sby``, all tasks
     - abc pdr, unbounded
     - ``brm_concentrator_chk``, ``select_width``
     - ``brm_concentrator.v``, ``(taken < SEL_MAX)`` made
       ``(taken <= SEL_MAX)``. ``track`` fails ``select_width`` at step 1.
   * - ``m_complete`` follows the cycle in which the last marker pops with
       ``s_full`` low, and a parked crosspoint is popped only in that cycle
     - ``brm_concentrator.sby``, all tasks
     - abc pdr, unbounded
     - ``brm_concentrator_chk``, ``completion``
     - ``brm_concentrator.v``, ``all_done && !s_full`` made ``all_done``.
       ``track`` fails ``completion`` and ``g_progress[2].progress_bound`` at
       step 3.
   * - A current marker pops at once and a current object within
       ``ceil(N_XP / N_SEL)`` cycles
     - ``brm_concentrator.sby``, all tasks
     - abc pdr, unbounded
     - ``brm_concentrator_chk``, ``g_progress[x].progress_bound``
     - ``brm_concentrator.v``, ``{1'b0, ptr_reg} + last_rotated + 1'b1``
       made ``{1'b0, ptr_reg} + 1'b1``. ``track`` fails
       ``g_progress[10].progress_bound`` at step 3.
   * - An object with fewer than cap objects of its event ranked above it is
       kept at the place of its rank
     - ``brm_trunc_store.sby``, ``ranks``
     - abc pdr, unbounded
     - ``brm_trunc_store_chk``, ``keep_ranked``
     - ``brm_trunc_store.v``, ``rank_key = {pt, ~key}`` made
       ``{pt, key}``. ``ranks`` fails ``keep_ranked`` at step 3.
   * - An object that is not kept leaves cap entries that all rank above it
     - ``brm_trunc_store.sby``, ``ranks``
     - abc pdr, unbounded
     - ``brm_trunc_store_chk``, ``drop_lowest``
     - The same tie-break bug, with ``keep_ranked`` taken out of a copy of
       the harness. ``ranks`` fails ``drop_lowest`` at step 4.
   * - A report holds the lesser of the entered count and the cap, and its
       overrun flag is set exactly for a force-close
     - ``brm_trunc_store.sby``, ``counts``
     - abc pdr, unbounded
     - ``brm_trunc_store_chk``, ``kept_count``
     - ``brm_trunc_store.v``, ``? CAP_CNT :`` made ``? CAP_CNT - 1'b1 :`` in
       ``count_next``. ``counts`` fails ``kept_count`` at step 4.
   * - A close that reaches an event before its first object reports it
       empty with the overrun flag
     - ``brm_trunc_store.sby``, ``counts``
     - abc pdr, unbounded
     - ``brm_trunc_store_chk``, ``empty_force_close``
     - ``brm_trunc_store.v``, ``restart = s_complete || force_close`` made
       ``restart = s_complete``. ``counts`` fails ``empty_force_close`` at
       step 4.
   * - Kept plus ``m_drops`` plus the late drops of the event equal the
       objects that entered, also after a force-close
     - ``brm_trunc_store.sby``, ``counts``
     - abc pdr, unbounded
     - ``brm_trunc_store_chk``, ``conserved``
     - ``brm_trunc_store.v``, ``s_valid[n] && drop_bundle`` made
       ``s_valid[n] && force_close`` in ``late_next``. ``counts`` fails
       ``conserved`` at step 5.

The store proof does not cover bundles of
four objects, caps above two or events of more than four objects, which the
checker sees only in simulation. The ``regionizer`` unit test runs with these
checker properties, and the pointer and tie-break bugs were also simulated
against the checkers alone with random stimulus, where ``progress_bound`` and
``keep_ranked`` fired. The instance testbench binds the same checkers, but the
test bugs have not been run in it.

Configuration, spy and collector
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The configuration proof starts both resets low and leaves the instance reset,
the register bus and the event reports free. ``cfg_rst_n`` is low only while
``presetn`` is, the instance reset follows a low ``cfg_rst_n`` in the next
cycle, and COMMIT falls only after the acknowledge or with ``presetn``. We
check any one bank bit, chosen freely and held, which stands for all of them.

The spy proof replaces ``brm_ram_sp`` by an empty stand-in with free read
data, because it judges only the port activity of the six macros. The
register bus carries one access at a time of the spy group and none in reset.
Event starts and links are free. The owner of the memory is the SPY_STATUS
state.

The collector proof runs once per lane at the full size, since the unit has
no parameters. It drives the whole collector and reads the registers of the
chosen ``brm_tm_collect_lane`` instance for its lemmas. A grid point of a
slot lies at least 60 cycles after the one before it, or 53 to 59 cycles after
it with offset 0 for an early lock, and the first lies at least 8 cycles after
a reset. An instance stream is free, so an instance may stop at any beat,
start late or early or show any id. The harness keeps the events in flight
with their age and id, moves them at each push by the compaction rule, and
uses no counter of the unit.

.. list-table::
   :header-rows: 1
   :widths: 24 16 14 20 26

   * - Property
     - Proof
     - Engine and depth
     - SVA
     - Test bug and reported failure
   * - A bank is written only when no event of its epoch parity started in
       the last 304 cycles without a datapath reset since
     - ``brm_inst_regs.sby``, ``prove``
     - smtbmc yices, unbounded (k-induction, 2 steps)
     - ``brm_inst_regs_chk``: ``a_bank0_free``, ``a_bank1_free``
     - ``brm_inst_regs.v``: the copy picks the bank with ``!epoch_reg``, so it
       writes the bank in use. Induction fails at the bank assertion.
   * - No copy before the COMMIT request and the end of the drain
     - ``brm_inst_regs.sby``, ``prove``
     - smtbmc yices, unbounded (k-induction, 2 steps)
     - ``brm_inst_regs_chk``: ``a_copy_allowed``
     - ``brm_inst_regs.v``: ``DRAIN_LOAD`` one less. Induction fails at the
       lemma on the drain counter.
   * - The copy is made in the later of the first request cycle and the end
       of the drain
     - ``brm_inst_regs.sby``, ``prove``
     - smtbmc yices, unbounded (k-induction, 2 steps)
     - ``brm_inst_regs_chk``: ``a_copy_on_time``
     - ``brm_inst_regs.v``: ``DRAIN_LOAD`` one more. Induction fails at the
       lemma on the drain counter.
   * - ``m_commit_ack`` rises exactly in the cycle after a copy
     - ``brm_inst_regs.sby``, ``prove``
     - smtbmc yices, unbounded (k-induction, 2 steps)
     - ``brm_inst_regs_chk``: ``a_ack_after_copy``
     - Not run
   * - Each owner uses the macro port one way only: writes for capture and
       clear, reads for playback, nothing while armed except at the event
       start, and in idle only the window
     - ``brm_spy.sby``, ``prove``
     - abc pdr, unbounded
     - ``brm_spy_chk``: ``a_port_idle_read``, ``a_port_idle_write``,
       ``a_port_capture_armed``, ``a_port_capture``, ``a_port_play``,
       ``a_port_play_armed``
     - ``brm_spy.v``: ``data_ok`` without ``spy_idle``. A SPY_DATA read
       while a capture is armed reads the macro, and pdr reports the
       ``!ram_read`` assertion of the armed capture at step 4.
   * - A SPY_DATA access reads the word's macro in the cycle after the strobe
       and writes it back in the next, both in idle
     - ``brm_spy.sby``, ``prove``
     - abc pdr, unbounded
     - ``brm_spy_chk``: ``a_window_read``, ``a_window_write``
     - Not run
   * - A SPY_DATA access outside idle completes with an error
     - ``brm_spy.sby``, ``prove``
     - abc pdr, unbounded
     - ``brm_spy_chk``: ``a_window_refused``
     - Not run
   * - An accepted start that meets a capture ends it into capture
       finishing, one that meets a playback leaves the spy idle, and the
       live links reach the receivers from that start to the next
     - ``brm_spy.sby``, ``prove``
     - abc pdr, unbounded
     - ``brm_spy_chk``: ``a_capture_cut``, ``a_play_cut``,
       ``a_play_cut_live``, ``a_live_unless_replacing``
     - Not run
   * - Every event of a lane is 48 beats on all six streams, beat 0 at 250
       cycles after the schedule's start cycle less its offset or where a
       later push moved it, TLAST on beat 47, and TVALID on no other cycle,
       also for an instance that stops, except that an event due under 60
       cycles after the last beat 0 sends none
     - ``brm_tm_collector.sby``, ``lane0`` to ``lane5``
     - smtbmc bitwuzla, unbounded (k-induction, 3 steps)
     - ``brm_tm_collect_lane_chk``: ``a_event_beats``, ``a_event_last``
     - ``brm_tm_collect_lane.v``: output TVALID also needs the instance beat.
       Induction fails at the lane TVALID assertion in every task.
   * - Every beat carries the id of its event, in grid order
     - ``brm_tm_collector.sby``, ``lane0`` to ``lane5``
     - smtbmc bitwuzla, unbounded (k-induction, 3 steps)
     - ``brm_tm_collect_lane_chk``: ``a_event_id``
     - ``brm_tm_collect_lane.v``: the event id at the start is taken from the
       queue head after the pop. Induction fails at the id and TUSER assertions
       in every task.
   * - Every beat is the instance's own beat or, from the first beat whose id
       differs from the schedule, a null word with the stream's last flags
       and the substitution flags, and an event counts at most one
       substitution and one order error
     - ``brm_tm_collector.sby``, ``lane0`` to ``lane5``
     - smtbmc bitwuzla, unbounded (k-induction, 3 steps)
     - ``brm_tm_collect_lane_chk``: ``a_forwarded``, ``a_null``,
       ``a_subst_counted``, ``a_order_counted``
     - Not run
   * - Beat 0s of a lane are at least 60 cycles apart
     - ``brm_tm_collector.sby``, ``lane0`` to ``lane5``
     - smtbmc bitwuzla, unbounded (k-induction, 3 steps)
     - ``brm_tm_collect_lane_chk``: ``a_beat0_spacing``
     - Not run

A failed induction leaves sby with the status UNKNOWN, which ``make formal``
reports as a failure.

Jet cone
~~~~~~~~

The jet cone proof (``brm_jet_cone_formal``) runs ``brm_jet_cone`` at 12
candidates in three regions of four, with four jet steps, so the seeds leave
14 cycles after ``s_cone_start``. The harness plays the capture bank. It takes
pT, eta, phi, free bits, flags and the configuration from free inputs at
``s_cone_start`` and holds them to the next start, and it clears the free bits
of every join in the cycle after ``m_join_valid``, as ``brm_object_capture``
does. A new start comes no sooner than the cycle of the previous event's
seeds, which the lane's 60-cycle spacing leaves far behind. As the sorter and
the capture leave it, each region is in descending pT and no free candidate has
pT 0. The first cycle is in reset, and ``rst_n`` is free afterwards.

The ``steps`` task replaces the cone test of every lane (``in_cone``) by a free
value with ``cutpoint``, because its properties hold whichever free candidates
join. It also predefines ``BRM_DEFS_VH`` with 4-bit pT and JET_SEED fields,
because with 20 bits the solver did not finish the induction step in five
minutes. Four bits still give thresholds, ties and JET_SEED 0. The
``cone0`` to ``cone11`` tasks keep the arithmetic and the full widths and
watch one candidate each. The harness computes that candidate's ``deta``, its
``dphi`` brought into -720 to 719, the clip at 255 and
``deta^2 + dphi^2 <= JET_CONE`` with its own multipliers from the seed of the
step. Its lemmas tie the lane's magnitudes and squares to these values, which
splits the comparison of two square sums, which the solver did not finish in
five minutes as one step.

.. list-table::
   :header-rows: 1
   :widths: 24 16 14 20 26

   * - Property
     - Proof
     - Engine and depth
     - SVA
     - Test bug and reported failure
   * - A candidate joins at most one jet in an event
     - ``brm_jet_cone.sby``, every task (``join_once``)
     - smtbmc yices, unbounded (k-induction, 4 steps)
     - ``brm_jet_cone_chk``: ``a_join_once``
     - ``brm_jet_cone.v``: ``joined[c]`` without ``s_cone_free[c]``. The
       ``steps`` task fails ``join_once`` in induction, and bmc at depth 20
       on the same copy fails it at step 7, where a joined candidate joins
       the next jet again.
   * - Every constituent lies inside the cone of the seed that its jet
       reports
     - ``brm_jet_cone.sby``, ``cone0`` to ``cone11`` (``join_in_cone``)
     - smtbmc yices, unbounded (k-induction, 4 steps)
     - ``brm_jet_cone_chk``: ``a_join_in_cone``
     - ``brm_jet_cone.v``: ``in_cone`` without ``~outside_reg``, so the clip
       is lost. ``cone3`` fails the lemma ``join_inside`` in induction, and
       bmc at depth 16 fails it at step 4, the first join step. With
       ``join_inside`` and ``watch_table`` taken out of a copy of the
       harness, bmc fails ``join_in_cone`` at step 15, where the seeds
       leave.
   * - A candidate at or above JET_SEED (1 when JET_SEED is 0) that is still
       free after the last step sets the overflow bit, the bit is set in no
       other event, and never for a flagged event
     - ``brm_jet_cone.sby``, ``steps`` (``overflow_left``,
       ``overflow_only_left``, ``overflow_flagged``)
     - smtbmc yices, unbounded (k-induction, 4 steps)
     - ``brm_jet_cone_chk``: ``a_overflow_left``, ``a_overflow_only_left``,
       ``a_flagged_no_seed``
     - ``brm_jet_cone.v``: ``head_pt >= seed_min_reg`` made ``>``. The
       ``steps`` task fails ``overflow_left`` in induction, and bmc at depth
       20 fails it at step 15, where a head exactly at JET_SEED is left.
   * - The seeds leave exactly ``2 + 3 x N_JETS`` cycles after
       ``s_cone_start``, and the steps are busy up to then and not after
     - ``brm_jet_cone.sby``, every task (``seed_on_time``, ``steps_end``)
     - smtbmc yices, unbounded (k-induction, 4 steps)
     - ``brm_jet_cone_chk``: ``a_seed_valid_time``,
       ``a_seed_valid_after_start``, ``a_steps_end``
     - Not run

The proof covers one watched candidate per task and four jet steps. Ties
between regions and the choice of the seed are left to the ``object_lane`` test
and its model, because the properties hold for whichever seed the steps
pick. In simulation the checker applies the cone and overflow rules to every
candidate of the event, from its own copy of the bank taken at
``s_cone_start``.
