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

``make formal`` runs every SymbiYosys harness in ``dv/formal``, each task on
its own, and a task that ends in anything but a pass fails the target. The
regionizer slice (``brm_region_slice``) holds the filters, ingress queues,
crosspoints, concentrators and truncating stores of two links and two regions.
We use regions 0 and 1, which share sector 0, so an object can go to both and
the sector's halo crosses the phi wrap. The ingress queues and the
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
alone ran for minutes.

.. list-table::
   :header-rows: 1
   :widths: 22 18 12 22 26

   * - Property
     - Proof
     - Engine and depth
     - SVA
     - Test bug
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
as soon as a later object of the same link leaves for that region. The rule
that an object leaves its crosspoint ahead of its own close marker was tried
with a marker counter, but one task took about four CPU-minutes, so that rule
is checked only in simulation, by ``a_watch_delivered``.

In simulation the checker watches one object per crosspoint at a time, the
first one pushed after the previous watch ends, and counts the entries and
close markers ahead of it. Because an object is known by its key there, and a
key repeats from event to event, bundles are compared only while the watched
object's own event is current.
