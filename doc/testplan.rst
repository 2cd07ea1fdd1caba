Test plan
=========

We verify Broome-PFC at two levels. Every hard unit has a self-checking unit
testbench in ``dv/unit``, with a reference model written from the
specification, and the instance and chip testbenches run the tests of
``dv/top_tests.txt`` against the transaction-level model of ``brm_tb_pkg``.
The bound checkers in ``dv/checkers`` carry the assertions, and they also
carry the cover points that show each interesting case really happened. They
are bound in the unit testbenches and in the instance testbench.

The tables below list the block's features in the order an event meets them.
For each feature they name the unit tests, the top-level tests and the cover
points. A cover point is a ``cover property`` named after its row, and it sits
in the checker of the unit that sees the condition.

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
     - ``inst_random``, ``chip_random``
     - ``c_link_full_packet``, ``c_link_deadline_close``
   * - CRC-32, framing and id errors set sticky flags for the event
     - ``link_rx``
     - ``inst_errors``, ``chip_errors``
     - ``c_link_crc_error``, ``c_link_framing_error``, ``c_link_id_error``
   * - A late header that carries TLAST closes the link at once
     - ``link_rx``
     -
     - ``c_link_late_header_last``
   * - Vertex word checks (TLAST, CRC-8, id, missing, repeated or late word)
     - ``vtx_rx``, ``event_seq``
     - ``inst_errors``
     - ``c_event_flag_vertex``
   * - Receiver flags reach TUSER of the event, which leaves as null words
     - ``event_seq``, ``link_rx``
     - ``inst_errors``, ``chip_errors``
     - ``c_event_flag_crc``, ``c_event_flag_framing``, ``c_event_flag_id``
   * - Event starts from a header up to 7 cycles after the grid point
     - ``event_seq``
     - ``inst_random``, ``chip_random``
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
     - ``inst_corner``
     - ``c_object_four_regions``, ``c_object_corner_phi_wrap``
   * - Crosspoint buffers with credit backpressure, never negative or above
       depth
     - ``regionizer``
     - ``inst_one_region``
     - ``c_crosspoint_full``, ``c_crosspoint_push_pop``,
       ``c_credit_exhausted``, ``c_ingress_backlog``
   * - Concentrator takes four objects a cycle from the waiting crosspoints
     - ``regionizer``
     - ``inst_random``
     - ``c_concentrator_all_outputs``, ``c_concentrator_contention``
   * - Truncation at the cap drops only the lowest pT and counts it
     - ``regionizer``
     - ``inst_one_region``
     - ``c_store_at_cap``, ``c_store_truncated``,
       ``c_event_flag_truncated``, ``c_packer_truncated``
   * - Force-close of a late region, with later objects counted as dropped
     - ``regionizer``
     - ``inst_one_region``
     - ``c_store_force_close``, ``c_store_late_object``,
       ``c_store_two_banks``, ``c_event_flag_overrun``

The credit invariant is also proved by ``make formal`` at 2 links by 2
regions.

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
     - ``accuracy_low``, ``accuracy_high``
     - ``c_vertex_primary``, ``c_vertex_pileup``, ``c_vertex_invalid``
   * - Track-cluster linking inside the cone, with clusters shared by tracks
     - ``linker``, ``pf_front``
     - ``accuracy_low``, ``accuracy_high``
     - ``c_linker_cluster_link``, ``c_linker_cluster_shared``,
       ``c_linker_full_region``
   * - Muon-track linking
     - ``linker``, ``pf_front``
     - ``inst_random``
     - ``c_linker_muon_link``
   * - Tie-breaking of equal distances and pairs exactly on the cone
     - ``linker``
     - ``accuracy_low``, ``accuracy_high``
     -
   * - Particle-flow candidates of every type
     - ``pf_front``
     - ``accuracy_low``, ``accuracy_high``
     - ``c_pf_electron``, ``c_pf_muon``, ``c_pf_neutral``, ``c_pf_photon``
   * - Pile-up weights of neutrals with and without primary neighbours, over
       the whole weight range, and zero weight for pile-up charged
     - ``pu_weight``, ``sorter``
     - ``accuracy_low``, ``accuracy_high``
     - ``c_weight_lone_neutral``, ``c_weight_neighbours``,
       ``c_weight_zero``, ``c_weight_partial``, ``c_weight_one``,
       ``c_weight_pileup_charged``
   * - Weight tables of both configuration epochs
     - ``pu_weight``
     - ``inst_config``
     - ``c_weight_odd_epoch``
   * - Top-16 sort by weighted pT, ties by lower index
     - ``sorter``
     - ``inst_random``
     - ``c_sort_empty``, ``c_sort_exactly_16``, ``c_sort_over_16``,
       ``c_sort_tie``
   * - Packing of three regions into 48 beats, back to back events, null
       words for flagged events
     - ``packer``, ``sorter``
     - ``inst_random``, ``inst_errors``
     - ``c_packer_ring_full``, ``c_packer_back_to_back``,
       ``c_packer_flagged``

The linker checker sees only the link results, not the distances, so ties
have no cover point. The linker test drives equal-distance ties and pairs
exactly on the cone in its directed cases and prints how many it checked.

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
       three off-grid headers and relock
     - ``tm_distributor``
     - ``chip_random``, ``chip_errors``
     - ``c_tm_start_late_header``, ``c_tm_slot_unlock``,
       ``c_tm_slot_relock``
   * - Time-multiplex errors and words outside every window
     - ``tm_distributor``
     - ``chip_errors``
     - ``c_tm_error``, ``c_tm_discard``
   * - Collector returns events in order at fixed latency and substitutes
       missing or cut events
     - ``tm_collector``
     - ``chip_random``, ``chip_soft_output``
     - ``c_collector_substituted``, ``c_collector_cut_in_output``,
       ``c_collector_order_error``, ``c_collector_queue_deep``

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
     - ``inst_config``, ``chip_config``, ``chip_commit_soft``
     - ``c_commit_copy``, ``c_commit_waits_drain``, ``c_commit_done``,
       ``c_event_epoch_odd``
   * - APB writes during events, held while COMMIT is pending, byte strobes
       and PSLVERR
     - ``csr``
     - ``inst_config``, ``chip_config``
     - ``c_config_broadcast``, ``c_apb_wait_commit``,
       ``c_apb_partial_strobe``, ``c_apb_error``
   * - Saturating counters and CNT_CLEAR
     - ``inst_regs``, ``csr``
     - every ``inst_*`` test reads the counters at its end
     - ``c_counter_saturated``, ``c_counter_cleared``
   * - ``rst_n`` inside a window and in the output window, with resync at the
       next header
     - ``link_rx``, ``event_seq``, ``tm_collector``, ``linker``,
       ``pf_front``, ``pu_weight``, ``sorter``
     - ``inst_reset``, ``chip_reset``
     - ``c_link_reset_open``, ``c_event_reset_in_window``,
       ``c_collector_reset_in_output``
   * - ``s_apb_presetn`` alone abandons COMMIT, and both resets together load
       the defaults
     - ``csr``, ``inst_regs``
     - ``inst_reset``, ``chip_reset``
     - ``c_commit_abandoned``, ``c_config_defaults``
   * - Soft reset of one instance, in a header window and during output
     - ``csr``
     - ``chip_soft_window``, ``chip_soft_output``, ``chip_reset_first``
     - ``c_collector_cut_in_output``
   * - Spy capture, playback, clear and STOP, and reset during them
     - ``spy``, ``ram_sp``
     - ``chip_spy``, ``chip_spy_reset``
     - ``c_spy_capture_late``, ``c_spy_play_late_start``,
       ``c_spy_play_rearmed``, ``c_spy_stop_armed``, ``c_spy_clear_done``,
       ``c_spy_window_write``, ``c_spy_reset_in_window``

Cover points
------------

``make coverage`` builds every unit testbench with ``--coverage-user`` and
prints each cover point with its hit count after the line and branch figures.
A cover point that no unit test hits fails the target. The instance testbench
binds the same checkers, but it gives no coverage data (see the README), so
its hits are not counted.

Formal proofs
-------------

``make formal`` runs every harness of ``dv/formal`` with SymbiYosys, one job
per harness and every task of it. The harness instantiates the unit, keeps the
registered history that the properties need, and states as ``assume`` only
what the interface promises at the unit's ports. A proof by k-induction also
carries lemmas that tie the harness counters to the unit's own registers, so
the induction closes in a few steps although the properties span hundreds of
cycles. Every property is written a second time as concurrent SVA in the
unit's bound checker, which the unit tests run.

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
no parameters. Grid points of a slot are at least 60 cycles apart, the first
at least 8 cycles after a reset, and an instance stream keeps its TUSER id
while its beats are back to back. Instance beats are otherwise free, so an
instance may stop at any beat, start late or show a wrong id. The harness
keeps the events in flight with their age and id and no counter of the unit.

.. list-table::
   :header-rows: 1
   :widths: 24 16 14 20 26

   * - Property
     - Proof
     - Engine and depth
     - SVA
     - Deliberate test bug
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
   * - Every event of a lane is 48 beats on all six streams, beat 0 at 250
       cycles after the schedule's start cycle less its offset, TLAST on beat
       47, and TVALID on no other cycle, also for an instance that stops
     - ``brm_tm_collector.sby``, ``lane0`` to ``lane5``
     - smtbmc yices, unbounded (k-induction, 3 steps)
     - ``brm_tm_collector_chk``: ``a_event_beats``, ``a_event_last``
     - ``brm_tm_collector.v``: output TVALID also needs the instance beat.
       Induction fails at the lane TVALID assertion (``lane2``).
   * - Every beat carries the id of its event, in grid order
     - ``brm_tm_collector.sby``, ``lane0`` to ``lane5``
     - smtbmc yices, unbounded (k-induction, 3 steps)
     - ``brm_tm_collector_chk``: ``a_event_id``
     - ``brm_tm_collector.v``: the event id at the start is taken from the
       queue head after the pop. Induction fails at the id assertion
       (``lane4``).

A failed induction leaves sby with the status UNKNOWN, which ``make formal``
reports as a failure. The bugs were applied to copies of the units outside the
repository.
