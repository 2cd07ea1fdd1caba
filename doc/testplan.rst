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

Coverage
--------

Every testbench that ``make test`` builds, unit, instance and chip, is
verilated with ``--coverage-line`` and ``--coverage-user``, so each test run
leaves its own coverage data in the build folder, ``build/NAME/coverage.dat``
for a unit test and ``build/top_NAME.dat`` for a top-level test. ``make
coverage`` merges the data of all of them with ``verilator_coverage`` and
prints the lines and branches of every RTL file and in total, then every cover
point of the checkers with its hit count. It depends on the test runs, so in
one make run with ``test``, as in CI, the tests run once and the report reads
their data. ``make coverage`` on its own runs the tests first. ``COVERAGE=0``
builds the testbenches without coverage.

Verilator's line coverage has one point per block of statements, and its
branch coverage has one point per arm of every ``if``, ``case`` and ``?:`` in
procedural code. Continuous assignments and instances carry no points, so a
purely structural file such as ``brm_region_pipe.v`` shows none.
``dv/coverage/scope.vlt`` turns line and branch points off in the testbench,
checker and model sources, so only the RTL pays for counters. The cover
properties of the checkers stay in as user points.

We drop the instance path from every point before the merge, so a module
counts once however many testbenches and instances reach it, and a point is
covered when any test hits it. A cover point's hits are summed over the
parameter sets of its checker. ``build/coverage/annotated`` holds a copy of
each RTL file with the count of every point listed under its line, and a
missed point is marked with ``%`` (the line numbers of the copy differ from
the source).

The instance and chip testbenches run from their own main loop,
``dv/tb/brm_main.cpp``, instead of the one that ``--main`` generates. The
generated loop writes the coverage data after ``final()``, but ``final()``
deletes the models of the hierarchical blocks (``brm_instance``,
``brm_linker`` and ``brm_pf_builder``) and their counters with them, so the
write read freed memory and the instance testbench ended in a segmentation
fault in ``VerilatedCovImp::write``. Our loop writes the data first. A small
design can survive the stale read and write plausible counts, but valgrind
reports it there too.

The target is 90 % of the lines and of the branches, both in total and for
``brm_instance.v`` and ``brm_top.v`` on their own. Exclusions are listed in
``dv/coverage/exclusions.txt``, one a line with the file, a source line or
range, and the reason. ``make coverage`` fails when:

- a test did not pass or left no data, or a line of its data cannot be parsed
- a line of the exclusions cannot be parsed, or an exclusion matches no point
- an RTL file is read by no testbench, or has procedural code but no point
- a target is missed
- a cover point of the checkers, or one named in this plan, is never hit or
  is in no testbench
- ``verilator_coverage`` gives other totals than the report

