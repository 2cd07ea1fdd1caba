Post-synthesis timing
=====================

Broome-PFC runs on one 400 MHz clock (2.5 ns), and every unit must close at
that period at the slow corner of ASAP7. The whole ``brm_instance`` is far too
large to synthesize and time in one piece, so we synthesize and time the units
one by one as their own tops, with default parameters. The results below are
post-synthesis figures, so they are meant to find the long paths early, before
any unit goes to placement.

How it is run
-------------

``make synth`` runs ``syn/synth.sh``. The units and their copy counts are
listed in ``syn/units.txt``. A unit is a module, or a module with a second
set of top-level parameters (``brm_region_out.clu`` is the store of the
cluster type, for example). For each unit the script takes the sources from
the block file list that names the module (``rtl/brm_tm.f`` for
``brm_tm_slot``, for example), runs the OpenROAD flow from ``$FLOW_HOME`` up
to its ``synth`` step with ``syn/config.mk`` and ``syn/constraint.sdc``, and
then times the netlist in OpenSTA with the slow-corner liberty files of the
platform (SS, 0.63 V, 100 C). Each unit is built in ``synth/<unit>/`` of the
build folder (``BUILD``, ``build`` by default), or in ``<unit>/`` of
``SYNTH_BUILD`` when that is set. A relative folder is taken from the top of
the tree. Units can be named on the command line (``syn/synth.sh brm_linker
brm_sorter``).

Every module of ``rtl/`` is timed except the tops (``brm_top``,
``brm_instance``), the containers whose own logic is wiring and a few flops
(``brm_regionizer``, ``brm_pf_front``, ``brm_region_pipe``) and the RAM
wrapper ``brm_ram_sp``. Small units that also sit inside a larger one
(``brm_crosspoint`` inside ``brm_region_out``, for example) are timed on their
own as well. ``brm_region_out`` holds the twelve crosspoints, the
concentrator and the store of one region and type, and the flow flattens it,
so the path from a crosspoint head through the concentrator pick back to the
crosspoint pop is timed inside one netlist rather than against the port
budgets. ``brm_spy`` is synthesized with its six ``fakeram7_64x256`` macros
as black boxes from their liberty view, and each macro counts as one cell.
Vertex association is part of ``brm_pipe_load`` and has no unit of its own.
A module file in ``rtl/`` that the table does not list is timed too, with
its default parameters.

Each unit has a time-out and a memory figure in the table. The time-out
applies to synthesis and again to timing. It is three times the run time
measured on a loaded machine, rounded up to ten minutes and never under
1800 s, because ABC runs single-threaded and slows down in step with the
load. The merge network of ``brm_trunc_store`` takes ABC far longer than its
cell count suggests, so the store gets 3000 s, ``brm_region_out`` 3600 s
and ``brm_pu_weight`` 4200 s. The memory figure is twice the measured peak,
rounded up to a whole GB.

The script runs at most ``SYNTH_JOBS`` units at a time (two by default) and
starts a unit only while the memory figures of the running units and its own
stay within ``SYNTH_MEMORY_GB`` (8 by default) and the machine has that much
memory available. The units with the longest time-out start first, so they
do not hold up the end of the run. ``SYNTH_TIMEOUT`` overrides every
time-out of the table. Results of an earlier run are cleared before the first
unit starts, so a unit that is not reached counts as failed.

The script prints one line per unit with the cell count, the worst setup
slack, the start and end point of the worst path and the run time of
synthesis and timing together. The 20 worst paths of a unit, one per
endpoint, are in ``paths.rpt`` and the 50 worst endpoints in
``endpoints.rpt`` of its folder.

After a full run the script adds the cells of every unit times its copies per
instance, and the chip total as six instances plus the distributor, collector
and CSR block. Units that are counted inside a larger one have no copies of
their own. The roll-up is marked incomplete when a counted unit has no cell
figure, or when a module is missing from the table. The containers and tops
are not counted, so the roll-up leaves out their wiring flops.

The script exits non-zero when a unit fails to synthesize, times out, has no
timing report or no constrained path, has negative slack or has no result,
and when the roll-up is incomplete.

Flow settings
~~~~~~~~~~~~~

The design is read by the slang front end with ``-Irtl`` for
``brm_defs.vh``. Top-level parameters of a unit are passed as
``VERILOG_TOP_PARAMS``. A unit whose sources include ``brm_ram_sp`` gets the
``fakeram7_64x256`` LEF and liberty views. ``ADDER_MAP_FILE`` is left empty, so adders are not mapped
onto the platform's full-adder cells (which form a ripple carry) and are built
by the flow's Kogge-Stone carry map instead.

We keep ``SYNTH_ARGS = -noabc``. In this flow the option only drops the quick
generic ABC pass inside Yosys's ``synth`` script, and the flow's own ABC
mapping against the liberty files still runs. We synthesized two arithmetic
units both ways and timed the adder and multiplier endpoints:

.. list-table::
   :header-rows: 1

   * - Unit and endpoints
     - Slack with ``-noabc`` (ps)
     - Slack without (ps)
   * - ``brm_linker`` lane sums (``key_reg``)
     - 1426.5
     - 1381.0
   * - ``brm_linker`` lane squares (``sq_eta_reg``)
     - 1296.8
     - 1280.4
   * - ``brm_linker`` lane differences (``deta_reg``)
     - 1014.2
     - 961.1
   * - ``brm_pf_builder`` products (``min_prod_reg``, ``max_prod_reg``)
     - 813.5
     - 786.1
   * - ``brm_linker`` cells
     - 78,751
     - 75,263
   * - ``brm_pf_builder`` cells
     - 63,697
     - 64,967

Every arithmetic endpoint is 16 ps to 53 ps better with ``-noabc``, and the
cell count moves by under 5% either way, so we kept it.

Constraints
~~~~~~~~~~~

The clock ``clk`` has a period of 2500 ps (ASAP7 time units are picoseconds).
Every other port has an input or output delay against it:

.. list-table::
   :header-rows: 1

   * - Ports
     - Max (ps)
     - Min (ps)
     - Reason
   * - Inputs
     - 500
     - 30
     - 20% of the period is left to the driving unit and the top-level wiring.
       For hold the driving flop gives at least its clock-to-output delay.
   * - Outputs
     - 500
     - −28
     - The receiving unit gets the same 20%. For hold the port must cover the
       hold time of a flop placed right behind it.

Every port delay counts from the clock pin of one flop of the unit (see Hold
constraints below). Before placement the clock is ideal, so for ``make
synth`` this is the ideal clock edge.

Inputs are driven by ``BUFx2`` and outputs carry 4 fF, as the flow assumes
for its ABC mapping.

Resets are synchronous, so a reset port reaches the ``D`` pins through logic.
It can fan out to thousands of flops and gets no buffer tree until placement. We
therefore time data paths only: the timing step (not the sign-off SDC) sets a
false path from ``rst_n``, ``cfg_rst_n`` and ``presetn``. The reset paths
were checked once on ``brm_tm_collector``, ``brm_inst_regs`` and
``brm_linker`` and have more than 1.6 ns of slack there in any case.

Results
-------

Every figure below comes from one full ``make synth`` run of the whole unit
list with ``SYNTH_JOBS=2``, on a machine shared with other builds at a load
of about 15 on eight cores. Every unit finished, none has negative slack, and
the roll-up is complete. Slack is the worst setup slack at the slow corner.
The run time covers synthesis and timing of the unit, and the whole list
took about 62 minutes. Three units changed after that run. ``brm_spy``
gained flop copies of its first rows and ``brm_pipe_load`` lost its bank pop
outputs. Both were run again on their own (``syn/synth.sh brm_spy`` and
``syn/synth.sh brm_pipe_load``), and their rows and the roll-up below carry
those figures. ``brm_tm_collector`` lost one flop per lane and has not been
run again.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Slack (ps)
     - Run time (s)
     - Worst path
   * - ``brm_link_rx``
     - 1,141
     - 778.0
     - 29
     - ``rx_start`` to ``crc_reg[12]``
   * - ``brm_link_rx.mu``
     - 1,175
     - 778.2
     - 29
     - ``rx_start`` to ``crc_reg[24]``
   * - ``brm_vtx_rx``
     - 334
     - 1705.4
     - 20
     - ``beat_data_reg[55]`` to ``m_err_crc``
   * - ``brm_event_seq``
     - 2,929
     - 1615.9
     - 26
     - ``s_evt_offset[2]`` to ``ctx_epoch_reg[3]``
   * - ``brm_region_filter``
     - 212
     - 1044.2
     - 20
     - ``s_phi[7]`` to ``m_core[1]``
   * - ``brm_ingress``
     - 18,475
     - 1248.8
     - 57
     - queue register to ``m_xp_data[0]``
   * - ``brm_ingress.mu``
     - 8,164
     - 1312.7
     - 35
     - queue register to ``m_xp_data[2]``
   * - ``brm_crosspoint``
     - 1,154
     - 1703.7
     - 21
     - ``m_pop`` to ``entry_reg[107]``
   * - ``brm_concentrator``
     - 4,256
     - 314.6
     - 60
     - ``s_head_valid[10]`` to ``m_pop[11]``
   * - ``brm_trunc_store``
     - 34,191
     - 490.0
     - 974
     - ``s_data[2]`` to ``list_reg[1161]``
   * - ``brm_region_out``
     - 50,825
     - 509.6
     - 1091
     - ``g_xp[6].u_xp.count_reg[1]`` to ``m_xp_pop[4]``
   * - ``brm_region_out.clu``
     - 31,810
     - 769.7
     - 337
     - ``s_close`` to ``u_store.list_reg[580]``
   * - ``brm_region_out.mu``
     - 6,926
     - 1376.1
     - 40
     - ``s_close`` to ``u_store.list_reg[221]``
   * - ``brm_pipe_load``
     - 30,282
     - 1665.7
     - 151
     - ``in_slot[1]`` to ``trk_bank_reg[1315]``
   * - ``brm_link_lane``
     - 1,763
     - 1466.1
     - 33
     - ``a_eta[0]`` to ``deta_reg[10]``
   * - ``brm_min_tree``
     - 2,770
     - 1590.0
     - 30
     - ``s_key[214]`` to ``g_node[12].key_reg[14]``
   * - ``brm_linker``
     - 78,751
     - 1013.1
     - 447
     - ``in_start`` to ``g_lane[8].u_lane.diff_valid_reg``
   * - ``brm_pf_builder``
     - 63,697
     - 813.5
     - 382
     - ``in_tok[5]`` to ``min_prod_reg[2][42]``
   * - ``brm_pu_weight``
     - 194,656
     - 510.4
     - 1319
     - ``s_cand[888]`` to ``g_lane[14].u_lane.sq_pt_reg[27]``
   * - ``brm_pu_normalize``
     - 222
     - 962.4
     - 25
     - ``value[14]`` to ``m_norm[3]``
   * - ``brm_pu_lane``
     - 6,755
     - 933.7
     - 77
     - ``c_pt[6]`` to ``sq_pt_reg[25]``
   * - ``brm_pu_sum``
     - 4,915
     - 1616.9
     - 55
     - ``s_term[1010]`` to ``g_level[3].g_reg.next_reg[109]``
   * - ``brm_pu_back``
     - 17,967
     - 678.4
     - 117
     - ``tag_reg[0][94]`` to ``m_wpt[10]``
   * - ``brm_sort_layer``
     - 7,639
     - 1011.1
     - 54
     - ``s_key[121]`` to ``m_key[104]``
   * - ``brm_sorter``
     - 45,346
     - 743.2
     - 181
     - ``s_wcand[827]`` to ``sort1_reg[306]``
   * - ``brm_packer``
     - 20,458
     - 1548.7
     - 69
     - ``out_start`` to ``m_axis_tdata[11]``
   * - ``brm_counter``
     - 166
     - 1686.7
     - 22
     - ``add`` to ``count[23]``
   * - ``brm_inst_regs``
     - 61,415
     - 1259.1
     - 236
     - ``ev_link_valid`` to ``g_link[11].g_kind[2].u_count.count[10]``
   * - ``brm_spy``
     - 64,068
     - 871.3
     - not recorded
     - ``s_evt_offset`` to ``m_axis_obj_tdata``
   * - ``brm_tm_pulses``
     - 110
     - 1553.8
     - 23
     - ``s_events[3]`` to ``pending_reg[2]``
   * - ``brm_tm_lane``
     - 8,241
     - 1876.4
     - 85
     - ``in_data_reg[48]`` to ``m_ids[65]``
   * - ``brm_tm_slot``
     - 1,237
     - 1208.4
     - 26
     - ``s_request[1]`` to ``m_grant[5]``
   * - ``brm_tm_distributor``
     - 87,646
     - 1525.7
     - 553
     - ``g_slot[4].u_slot.count_reg[3]`` to ``u_tm_error_pulses.pending_reg[0]``
   * - ``brm_tm_collector``
     - 31,765
     - 1654.3
     - 87
     - ``s_sched_offset[3]`` to ``g_lane[1].fifo_due_reg[0][6]``
   * - ``brm_csr``
     - 1,594
     - 1524.7
     - 36
     - ``ev_order_error`` to ``u_order_errors.count[28]``

The worst slack of the list is 314.6 ps on ``brm_concentrator``, and no unit
has a path under 200 ps. ``brm_trunc_store`` and ``brm_region_out``, which
earlier ran past a 1800 s time-out on a more heavily loaded machine, took
974 s and 1091 s here. Both spend nearly all of it in ABC, while
``brm_pipe_load``, of about the same size, takes 151 s. The largest peak
memory of any unit was 0.83 GB (``brm_pu_weight``).

Cell roll-up
~~~~~~~~~~~~

The roll-up multiplies the cells of each unit by its copies in
``syn/units.txt``. Units that sit inside a larger one (the crosspoints inside
``brm_region_out``, for example) are counted only in that unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Copies per instance
     - Copies at chip level
     - Cells per instance
   * - ``brm_link_rx``
     - 1,141
     - 18
     - 0
     - 20,538
   * - ``brm_link_rx.mu``
     - 1,175
     - 2
     - 0
     - 2,350
   * - ``brm_vtx_rx``
     - 334
     - 1
     - 0
     - 334
   * - ``brm_event_seq``
     - 2,929
     - 1
     - 0
     - 2,929
   * - ``brm_region_filter``
     - 212
     - 20
     - 0
     - 4,240
   * - ``brm_ingress``
     - 18,475
     - 18
     - 0
     - 332,550
   * - ``brm_ingress.mu``
     - 8,164
     - 2
     - 0
     - 16,328
   * - ``brm_region_out``
     - 50,825
     - 18
     - 0
     - 914,850
   * - ``brm_region_out.clu``
     - 31,810
     - 18
     - 0
     - 572,580
   * - ``brm_region_out.mu``
     - 6,926
     - 18
     - 0
     - 124,668
   * - ``brm_pipe_load``
     - 30,282
     - 6
     - 0
     - 181,692
   * - ``brm_linker``
     - 78,751
     - 6
     - 0
     - 472,506
   * - ``brm_pf_builder``
     - 63,697
     - 6
     - 0
     - 382,182
   * - ``brm_pu_weight``
     - 194,656
     - 6
     - 0
     - 1,167,936
   * - ``brm_sorter``
     - 45,346
     - 6
     - 0
     - 272,076
   * - ``brm_packer``
     - 20,458
     - 6
     - 0
     - 122,748
   * - ``brm_inst_regs``
     - 61,415
     - 1
     - 0
     - 61,415
   * - ``brm_spy``
     - 64,068
     - 1
     - 0
     - 64,068
   * - ``brm_tm_distributor``
     - 87,646
     - 0
     - 1
     - 0
   * - ``brm_tm_collector``
     - 31,765
     - 0
     - 1
     - 0
   * - ``brm_csr``
     - 1,594
     - 0
     - 1
     - 0

One instance comes to 4,715,990 cells, and the distributor, collector and
CSR block add 121,005 at chip level, so the chip is 6 x 4,715,990 + 121,005
= 28,416,945 cells. The regionizer stores are the largest share, with the
three ``brm_region_out`` variants at 1,612,098 cells (34% of an instance),
followed by the weight engines at 1,167,936 cells (25%). The macros of
``brm_spy`` count as six cells, and the wiring flops of the containers and
tops are not counted.

Sorter area
-----------

``brm_sorter`` was 202,232 cells with 1404.2 ps of slack, most of it the
record fetch, 16 parallel 64-to-1 multiplexers of 93-bit records. It is now
45,346 cells with 743.2 ps, about 4.5 times smaller. One sort of 16 is shared
by the three candidate groups and by both merge passes, and the records are
fetched by two multiplexers over eight cycles into staging registers. Its
worst path starts at the weight stage's output register (``s_wcand``) and goes
through the key, the group select and the first two layers.

Worst paths
-----------

``brm_concentrator`` (314.6 ps) has a path from input to output with no flop
on it. The crosspoint head flags ``s_head_valid`` go through ``eligible``,
the rotation by ``ptr_reg``, the running count ``taken`` of the round-robin
pick and the rotation back to ``pick``, and leave as ``m_pop``. On its own
the unit is timed against both 500 ps port budgets. Inside
``brm_region_out`` the loop runs from a crosspoint count register through
the pick to the crosspoint entries (``g_xp[6].u_xp.count_reg[1]`` to
``g_xp[4].u_xp.entry_reg[225]``) and has 930.6 ps of slack. The worst path of
``brm_region_out`` (509.6 ps) is the same pick leaving as ``m_xp_pop``, which
carries the output budget because it returns to the ingress as a credit.

``brm_trunc_store`` (490.0 ps) goes from its bundle input through the
compares, the ranks and the place multiplexers of the one-cycle merge into
``list_reg``. Inside ``brm_region_out`` the bundle comes from the
concentrator, and every path into the list there has at least 551.7 ps.

``brm_pu_weight`` (510.4 ps) starts at its input port, which carries the
500 ps budget, and goes through the 14 x 14 square of a lane's charged pT
into ``sq_pt_reg``. Its worst register-to-register path, the lane's 16 x 17
product, has more than 800 ps of slack.

``brm_link_rx`` (778.0 ps) goes from ``rx_start`` through ``state_cur`` into
the CRC update (``crc_base``, ``crc32_word`` over the 64-bit beat) and
``crc_next`` to ``crc_reg``.

``brm_spy`` (871.3 ps) has a path from ``s_evt_offset`` to
``m_axis_obj_tdata`` with no flop on it, so it is timed against both port
budgets.

Limits
------

These are pre-placement figures. Nets have pin load only, with no wire load,
and clocks are ideal, so the slacks are optimistic. ``brm_region_out``,
``brm_linker``, ``brm_pf_builder``, ``brm_sorter``, ``brm_inst_regs``,
``brm_tm_distributor`` and ``brm_pu_weight`` are above 40,000 cells, so
placement and routing must take them at reduced sizes. Hold is not checked at
this stage. Units are synthesized with one parameter set each, so the 18
``brm_ingress`` copies are counted with the defaults of link 0. The whole
instance and the chip are synthesized whole only with their hierarchy kept,
as described below.

Full-size synthesis
-------------------

A flat netlist of the chip would hold about 28 million cells and does not
fit in the memory of our build machines, so ``make synth-full``
(``syn/synth_full.sh``) synthesizes ``brm_top`` with its hierarchy kept. Each
module is synthesized once for each of its parameter sets, and its copies all
use that one netlist. The flow is the same ORFS synthesis as ``make synth``,
with ``syn/config.mk`` and ``syn/constraint.sdc``, the slang front end,
``-noabc`` and the ``fakeram7_64x256`` macros as black boxes, plus
``SYNTH_HIERARCHICAL=1`` and ``SYNTH_MINIMUM_KEEP_SIZE=0``, so that no
module is flattened into its parent.

``read_slang --keep-hierarchy`` writes one module per instance, not per
parameter set (the regionizer alone comes out as 563 modules). The
canonicalize hook of the flow (``syn/share_modules.tcl``) therefore hands the
elaborated design to ``syn/share_modules.py``, which merges modules whose text
is the same once source locations are dropped and generated names are
renumbered. A second parameter set of a module is named with a suffix
(``brm_ingress_p2`` to ``brm_ingress_p20``, for example).

Reading ``brm_top`` whole still elaborates the six instances one by one. That
took over 5 GB before the front end had finished, and we stopped it. The
script therefore synthesizes three parts:

.. list-table::
   :header-rows: 1

   * - Part
     - Top
     - Black box
     - Modules after merging
   * - ``regionizer``
     - ``brm_regionizer``
     - none
     - 32
   * - ``instance``
     - ``brm_instance``
     - ``brm_regionizer``
     - 52
   * - ``top``
     - ``brm_top``
     - ``brm_instance``
     - 9

The instance and the regionizer run side by side, and the top follows the
regionizer. Each part is built in ``build/synth_full/<part>/``.
``syn/merge_netlists.py`` then joins the three netlists into
``build/synth_full/brm_top.v`` (and the first two into ``brm_instance.v``).
It drops the parameter list that a part gives to the black box of the next
one, because the synthesized module has no parameters left, and it renames a
module that two parts synthesized differently (``brm_counter`` is used both
by the CSR block and by the instance registers).

The script stops the run when the resident memory of all its processes
together passes ``SYNTH_FULL_MEMORY_GB`` (10 by default), and each part has
a time-out of ``SYNTH_FULL_TIMEOUT`` (3 hours). Parts can be named on the
command line (``syn/synth_full.sh instance regionizer``). After synthesis,
``syn/synth_full_report.sh`` counts the cells and runs the timing.

Parameter sets
~~~~~~~~~~~~~~

Most modules have one parameter set. These have more:

.. list-table::
   :header-rows: 1

   * - Module
     - Sets
     - Why
   * - ``brm_ingress``
     - 20
     - one per object link
   * - ``brm_sort_layer``
     - 10
     - one per compare layer of the sorter
   * - ``brm_region_pipe``, ``brm_pf_front``, ``brm_pipe_load``
     - 6
     - one per region pipeline
   * - ``brm_region_out``, ``brm_trunc_store``, ``brm_concentrator``
     - 3
     - tracks, clusters and muons
   * - ``brm_pu_normalize``
     - 3
     - one per use in the weight lane and back end, each with its own width
   * - ``brm_counter``
     - 3 in the instance, 2 at chip level
     - counter widths
   * - ``brm_link_rx``
     - 2
     - object and muon links

Cell count
~~~~~~~~~~

``syn/count_cells.py`` counts the cells placed in each module and multiplies
them by the copies of that module under the top, so the wiring flops of the
containers (``brm_regionizer``, ``brm_pf_front``, ``brm_region_pipe``,
``brm_instance`` and ``brm_top``) are counted too. Each macro counts as one
cell, as in the roll-up of ``make synth``. The per-module counts are in
``build/synth_full/cells.txt``.

Timing
~~~~~~

``syn/sta_full.sh`` links one module of the merged netlist as the top, reads
``syn/constraint.sdc`` and times it in OpenSTA at the slow corner, with the
paths from the reset ports left out as in ``make synth``. We time the whole
``brm_instance``, the regionizer inside it and the three chip-level units.
Because the hierarchy is kept, a path through several modules is timed as one
path, but logic is not optimized across a module boundary, so the slack of a
unit can differ from its figure in ``make synth``. Every endpoint with less
than 200 ps of slack is listed in ``paths.rpt`` of
``build/synth_full/sta_<module>/``. The run of each module is limited to
``SYNTH_FULL_MEMORY_GB`` of address space. ``SYNTH_FULL_STA`` can name the
modules to time (``SYNTH_FULL_STA=brm_regionizer``), and the report can be
run alone on the parts that were built
(``syn/synth_full_report.sh instance regionizer``).

Fanout
~~~~~~

Before placement a net has no buffer tree, so a flop that drives thousands of
pins shows up as a slow path in the timing above and as a long wire later.
``syn/fanout.py`` lists the 20 largest fanouts of flop-driven nets in one
``brm_instance`` (``fanout_instance.txt``). It counts the input pins of cells
and macros on each net driven by a flop output, and it follows the net
through module ports in both directions. For example, ``rgn_close`` leaves
``brm_event_seq`` through an output port, crosses ``brm_instance`` and
``brm_regionizer`` and enters the strobe copy of every region output, and
every pin it reaches on the way counts towards the one flop that drives it. A count per
module would show only the few pins inside ``brm_event_seq``. Buffers that
synthesis inserted are looked through, and their own input pins are not
counted, because timing-driven placement removes them and builds its own
trees. Without this, ABC's buffering would hide most large nets inside a
module (an ingress read pointer comes out as a flop driving a few buffers,
where it selects 3,000 pins). Copies of a
module whose flop has the same fanout are listed once, with the number of
copies. The report also gives the pins reached from the ``rst_n`` port of
``brm_instance``, which feeds the unit copies of the reset. The pin directions
and the flop cells are read from the liberty files of the slow corner, and a
netlist line that the script cannot read, or a cell that is neither a module
nor a liberty cell, fails the report.

Because the regionizer and the rest of the instance are timed apart, a path
between them is safe only if one side of the port is a flop.
``syn/boundary.py`` reads ``brm_instance.v`` and checks every port bit of
``u_regionizer`` but the clock. On the regionizer side it asks whether an
output is driven by a flop, or an input reaches flops only. On the instance
side it asks the same of each unit that the bit connects to. Buffers,
assigns and module ports are looked through, a tie cell drives no path, and
every other cell counts as logic, inverters included. A bit with logic on
both sides is listed in ``boundary_regionizer.txt`` and fails the report.

Gate-level runs
~~~~~~~~~~~~~~~

``make gate`` runs the instance testbench twice, once with the netlist of one
region pipeline in place of its RTL (``make gate-pipe``) and once with the
netlist of the regionizer (``make gate-regionizer``). Every other unit of the
instance stays in RTL with its bound checkers and assertions on. The test is
``inst_random`` (``GATE_TEST``) on seed 1 for 300 events (``GATE_EVENTS``) at
full link occupancy, and the scoreboard checks every output word and the
295-cycle latency at the instance ports, as in ``make test``.

The pipeline of sector 0 is ``brm_region_pipe`` cut out of the instance
netlist (``GATE_NETLIST``) by ``syn/extract_netlist.py``, and the regionizer
is ``brm_regionizer`` cut out of ``REGIONIZER_SOURCE``, which is the same file
by default. ``dv/gate/run_gate.sh`` gives every netlist module a ``gate_``
prefix, so that none meets an RTL module or a bound checker of the same name.
For the pipeline it renames the RTL module to ``brm_region_pipe_rtl``, and
``dv/gate/region_pipe_swap.v`` then picks one of the two by ``SECTOR``. The
pile-up monitor is left out, because it only writes the accuracy dump and
reads nets inside the pipeline. For the regionizer the netlist top keeps its
name, and the RTL below it and the six checkers bound there are left out.

In the pipeline run, each netlist module of more than 20,000 lines is
verilated once as a hierarchical block of its own. That does not work for the
regionizer netlist (53 MB), because Verilator reads every source again for
each hierarchical block, and its top-level run alone took 8.5 GB. We
therefore cut the regionizer netlist below its top with
``dv/gate/split_netlist.py``. Every module under ``brm_regionizer`` that
flattens to more than 20,000 lines is written to a file of its own with the
modules below it. These are the 20 ingress variants (51,000 to 118,000 lines
each) and the three region output variants (48,000 to 363,000 lines). Each of
them is verilated alone with ``--lib-create`` into a library, and the 18
copies of a region output share one library. The top-level build then reads
the RTL, the 9,923 lines left at the top of the netlist and the library
wrappers only. The libraries draw their random initial state from the seed
of the run, like the rest of the model.

With the RTL files of the pipeline or of the regionizer passed in place of a
netlist, both runs passed, so the swap alone changes nothing that the test
sees. That was before the regionizer netlist was cut, and the cut has not
been run on RTL.

``make gate-units`` runs the unit tests of ``brm_tm_collector`` and
``brm_tm_distributor`` on their netlists from ``brm_top.v``. Any unit testbench
of ``dv/unit`` can be run this way (``dv/gate/run_gate.sh regionizer
build/synth_full/brm_instance.v``), with the testbench files only and no bound
checker, since the checkers read RTL registers that synthesis renames.
``dv/gate/run_gate.sh instance`` takes the whole instance netlist.

Verilator does not take the UDP tables of the platform's flop models, so
``run_gate.sh`` builds with cell models that Yosys writes from the liberty
functions, and with the project's macro model. The resident memory of the
whole build is watched, and a build past ``GATE_MEMORY_GB`` (10 GB by default)
is stopped and fails. The regionizer libraries are built ``GATE_JOBS`` at a
time (2 by default).

``make xstart`` runs ``dv/gate/run_xstart.sh`` in Icarus with the platform's
own ``*RVT*.v`` cell models, in which every flop starts at X. The benches in
``dv/gate`` hold every reset low for 10 cycles with the inputs idle, then
release them and watch the outputs for three event periods (180 cycles). A
control output that is X or Z at the end of reset or at any edge after it
fails the run, and so does a run that does not print its result line or a
port whose width differs from the netlist's. The whole instance would need
about 45 GB in Icarus, over the 10 GB we allow a run, so ``make xstart`` takes
it in pieces:

.. list-table::
   :header-rows: 1

   * - Bench
     - Netlist
     - Control outputs
   * - ``chip_units``
     - ``brm_tm_distributor``, ``brm_tm_collector`` and ``brm_csr``
       (``CHIP_NETLIST``)
     - distributor: every TREADY, the TVALID and TLAST to the instances, the
       event and schedule strobes, ``ev_tm_error`` and ``ev_discard_cnt``.
       Collector: TVALID, TLAST and TUSER bits 41:32 of the 36 streams,
       ``ev_subst``, ``ev_order_error``. CSR: PREADY, PSLVERR, irq and the
       register, commit, soft reset and counter clear strobes
   * - ``inst_units``
     - ``brm_link_rx``, ``brm_vtx_rx``, ``brm_event_seq``, ``brm_spy`` and
       ``brm_inst_regs`` from the instance netlist (``GATE_NETLIST``)
     - sequencer: the receiver start, window and deadline strobes,
       ``ev_event``, ``ev_link_valid``, ``rgn_close``, ``ev_overrun``,
       ``load_start``, ``load_zpv_valid``, ``out_start``, ``ev_flagged``.
       Receivers: the object, end-of-event, error and vertex strobes. Spy:
       TVALID and TLAST of the 21 links to the receivers, ``m_out_playback``,
       ``m_reg_ready``, ``m_reg_error``. Registers: ``m_reg_ready``,
       ``m_commit_ack``, ``cfg_epoch`` and both configuration banks, which
       load their defaults while all three resets are low
   * - ``regionizer``
     - ``brm_regionizer`` at three regions, synthesized by ``syn/synth.sh
       brm_regionizer.gate``
     - ``rpt_valid`` and the late drop counts in every cycle, and the
       overrun flags, drop counts and bank counts in the cycle after each
       report strobe
   * - ``region_pipe``
     - ``brm_region_pipe`` (sector 0) from the instance netlist
     - TVALID, TLAST and TUSER bits 47:32 of the output stream

Ids, slots, contexts, per-link error bits and other fields that travel with a
strobe count as data, and so do the banks of the regionizer. The ``inst_units``
and ``region_pipe`` netlists are cut out of the instance netlist by
``syn/extract_netlist.py``. ``make xstart-pipe`` runs the region pipeline alone.

The whole regionizer (1,976,545 cells) would need about 18 GB in Icarus, so
the ``regionizer`` bench runs the same RTL with ``N_REGIONS`` set to 3. The
three regions are sector 0 in its three eta bands, and all 20 links, their
ingress queues with a crosspoint for each region, and the three region
outputs of each region are there at full size. An object whose regions all lie
outside those three leaves at its ingress. Here we drive no objects. After
reset the bench sends three events of close markers on every link, closes the
regions 30 cycles after the markers and pops their banks 10 cycles later, so
that every region output completes, hands over and pops a bank, and each of
the three report strobes must be followed by known report fields.

Icarus gets an address space of ``XSTART_MEMORY_GB`` (10 GB by default) for the
build and again for the run, and a netlist that needs more fails the build.
Each bench is checked against a copy that never asserts its resets. On the
netlists above the copies of ``chip_units``, ``inst_units`` and
``region_pipe`` fail at all of their 181 samples, and the copy of
``regionizer`` at all 181 samples, with the late drop counts at X, and at each
of its three reports.

Results of the full-size run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below come from ``make synth-full`` on the design before the
registered reset and strobe copies, on a machine shared with other builds at a
load of 16 to 20 on eight cores. The instance and regionizer figures of this
tree are under `Register copies`_ below. An earlier run was ended by
a signal from outside the script after 30 minutes, so the instance and
regionizer figures come from a second run of those two parts
(``syn/synth_full.sh instance regionizer``).

.. list-table::
   :header-rows: 1

   * - Part
     - Run time (s)
     - Peak memory (MB)
     - Result
   * - ``top``
     - 142
     - 1,166
     - netlist written
   * - ``instance``
     - 2,811
     - 1,921
     - netlist written
   * - ``regionizer``
     - 2,956
     - 861
     - netlist written

The two parts that ran side by side held at most 2,862 MB together.

Cells
^^^^^

The chip comes to 29,120,730 cells, 3,488,318 of them flops, and one
instance to 4,831,021 cells with 574,906 flops. Both are 2.5% above the
roll-up of ``make synth``. The table compares the cells per instance (per chip
for the chip-level units) with that roll-up. The count in parentheses is the
number of copies in an instance.

.. list-table::
   :header-rows: 1

   * - Unit
     - Roll-up of ``make synth``
     - ``make synth-full``
   * - ``brm_link_rx`` (18)
     - 20,538
     - 20,988
   * - ``brm_link_rx.mu`` (2)
     - 2,350
     - 2,322
   * - ``brm_vtx_rx``
     - 334
     - 347
   * - ``brm_event_seq``
     - 2,929
     - 2,860
   * - ``brm_region_filter`` (20)
     - 4,240
     - 4,240
   * - ``brm_ingress`` (20)
     - 348,878
     - 349,418
   * - ``brm_region_out`` (18)
     - 914,850
     - 930,150
   * - ``brm_region_out.clu`` (18)
     - 572,580
     - 567,810
   * - ``brm_region_out.mu`` (18)
     - 124,668
     - 123,822
   * - ``brm_pipe_load`` (6)
     - 181,038
     - 182,487
   * - ``brm_linker`` (6)
     - 472,506
     - 486,576
   * - ``brm_pf_builder`` (6)
     - 382,182
     - 381,804
   * - ``brm_pu_weight`` (6)
     - 1,167,936
     - 1,251,552
   * - ``brm_sorter`` (6)
     - 272,076
     - 275,364
   * - ``brm_packer`` (6)
     - 122,748
     - 120,330
   * - ``brm_inst_regs``
     - 61,415
     - 64,078
   * - ``brm_spy``
     - 64,068
     - 66,624
   * - containers of the instance
     - not counted
     - 249
   * - one instance
     - 4,715,336
     - 4,831,021
   * - ``brm_tm_distributor``
     - 87,646
     - 100,928
   * - ``brm_tm_collector``
     - 31,765
     - 32,080
   * - ``brm_csr``
     - 1,594
     - 1,575
   * - ``brm_top`` itself
     - not counted
     - 21
   * - chip
     - 28,413,021
     - 29,120,730

Most of the difference is in the weight engines (83,616 more cells per
instance) and the linkers (14,070 more). Their lanes and trees are kept as
modules of their own here, so logic is no longer shared or simplified across
the lane boundary. ``brm_tm_distributor`` gains 13,282 cells for the same
reason. The 20 ingress queues differ by 540 cells from the roll-up, which
counted 18 of them with the defaults of link 0. The wiring of the containers
adds 249 cells per instance and 21 at the top.

Timing
^^^^^^

.. list-table::
   :header-rows: 1

   * - Module
     - Slack (ps)
     - Worst path
     - Endpoints under 200 ps
     - Run time, peak memory
   * - ``brm_tm_distributor``
     - 1071.2
     - ``g_slot[0].u_slot/since_reg[4]`` to ``u_tm_error_pulses/pending_reg[2]``
     - 0
     - 33 s, 749 MB
   * - ``brm_tm_collector``
     - 1606.4
     - ``g_lane[0].match_reg[1]`` to ``u_subst_pulses/pending_reg[2]``
     - 0
     - 17 s, 665 MB
   * - ``brm_csr``
     - 1553.5
     - ``s_apb_paddr[5]`` to ``s_apb_pslverr``
     - 0
     - 12 s, 628 MB
   * - ``brm_regionizer``
     - 74.4
     - ``close`` to ``g_region[0].u_trk/u_store/list_reg[519]``
     - 1,000 listed (the report's limit)
     - 208 s, 7,296 MB
   * - ``brm_instance`` with the regionizer as a black box
     - 739.4
     - ``u_event_seq/ev_event`` to ``g_rx[0].u_link_rx/crc_reg[14]``
     - 0
     - 217 s, 9,342 MB
   * - ``brm_instance`` whole
     - none
     - out of memory at the 10 GB limit after 83 s (10,224 MB resident)
     - not known
     - 83 s, 10,224 MB

The whole instance did not fit in 10 GB, so we timed it a second time from
the ``top`` and ``instance`` netlists joined
(``build/synth_full/instance_boxed.v``), where OpenSTA links
``brm_regionizer`` as a black box, and timed the regionizer on its own.
Paths between the regionizer and the rest of the instance are timed in
neither run.

No chip-level unit has an endpoint under 200 ps, and neither has the instance
outside the regionizer. The distributor has 454 ps less than in ``make
synth``, because its worst path runs from a slot's
``since_reg`` through the slot's error logic into the error pulse counter in
another module, and the flattened unit was optimized across that boundary.

The regionizer has paths under 200 ps, and every one listed starts at its
``close`` input. ``close`` reaches 217 pins in the whole regionizer (four in
each of the 54 stores and the report flop) and is driven by the port's
``BUFx2`` with no buffer tree before placement, so it arrives 415 ps after
its 500 ps input budget. The one-cycle merge of ``brm_trunc_store`` then takes
about 1.5 ns into ``list_reg``. In ``make synth`` the worst path of the store
on its own has 490 ps.

Gate-level results
^^^^^^^^^^^^^^^^^^

The unit tests of the chip-level units ran on the netlist of the ``top`` part
of an earlier run, whose modules are the same in ``brm_top.v``, and none of
the three units has changed since. Every other run used the RTL of this
release. The ``instance`` and ``regionizer`` parts of its full-size run
(``syn/synth_full.sh instance regionizer``) were passed as ``GATE_NETLIST``
and ``REGIONIZER_SOURCE``, and the regionizer netlist that ``make
synth-full`` wrote from them was passed to ``make gate`` as
``REGIONIZER_NETLIST``. No ``top`` part was synthesized for this release,
so the ``chip_units`` bench ran on the flat netlists of ``make synth`` for its
three units (``syn/synth.sh brm_tm_distributor brm_tm_collector brm_csr``),
joined into one file and passed as ``CHIP_NETLIST``. The four Icarus rows
come from one run of ``make xstart``, which passed. Build and run figures are
wall time and the peak resident set of the largest process.

.. list-table::
   :header-rows: 1

   * - Run
     - Netlist
     - Result
     - Build, run
   * - ``tm_collector`` unit test (``make gate-units``)
     - ``brm_tm_collector``, 32,080 cells
     - pass, 3 cases, 216 events, 3 substituted
     - 195 s and 965 MB, 1 s
   * - ``tm_distributor`` unit test (``make gate-units``)
     - ``brm_tm_distributor``, 100,928 cells
     - pass, 8 cases, 436 event starts, 99,043 steered words
     - 881 s and 2,205 MB, 1 s
   * - ``chip_units`` reset from X
     - distributor, collector and CSR, 122,071 cells
     - pass, 865 control bits known
     - 32 s and 1,453 MB, 30 s and 500 MB
   * - ``inst_units`` reset from X
     - both receivers, event sequencer, spy and instance registers, 133,839
       cells
     - pass, 3,981 control bits known
     - 20 s and 1,297 MB, 21 s and 458 MB
   * - ``regionizer`` reset from X
     - ``brm_regionizer`` at three regions, 548,991 cells
     - pass, 28 control bits known in every cycle and 123 report bits at each
       of 3 reports
     - 95 s and 4,956 MB, 280 s and 1,873 MB
   * - ``region_pipe`` reset from X
     - ``brm_region_pipe`` (sector 0), 448,528 cells
     - pass, 21 control bits known
     - 218 s and 4,313 MB, 64 s and 1,653 MB
   * - ``inst_random`` with the pipeline netlist (``make gate-pipe``)
     - ``brm_region_pipe`` (sector 0), 448,528 cells, in Verilator
     - pass, 300 events checked, latency 295 cycles for every event, 122
       register checks
     - 2,621 s and 2,986 MB (7,151 MB for the whole build), 156 s and 55 MB
   * - ``inst_random`` with the regionizer netlist (``make gate-regionizer``)
     - ``brm_regionizer``, 1,976,545 cells, in Verilator as 23 libraries and
       the top of the netlist
     - pass, 300 events checked, latency 295 cycles for every event, 122
       register checks
     - 2,584 s and 1,791 MB (2,095 MB for the whole build), 161 s and 42 MB

The regionizer at three regions was synthesized with its hierarchy and one
module per parameter set, as in the full-size run (35 modules), in 2,021 s and
2.1 GB. A flat synthesis of it did not get through ABC within its hour.

The regionizer row is the first build of ``make gate-regionizer`` on this
tree, which started with an empty compiler cache. Its 23 libraries took 34
minutes, two at a time, and the largest of them, the track region output
(363,468 lines), took 1,022 MB in Verilator. ``make gate`` then passed both
of its runs in one call, and the pipeline row comes from that call. In it the
regionizer run rebuilt in 679 s from the compiler cache (1,737 MB for the
whole build) and ran in 157 s. Every build here had ``GATE_JOBS`` at 2 and
``GATE_MEMORY_GB`` at 9. After the instance and chip testbenches moved to one
shared file list, ``make gate-regionizer`` was run once more on this tree and
passed with the same figures of the test, rebuilt in 829 s from the compiler
cache (1,915 MB for the whole build) and run in 144 s. ``make gate-pipe`` was
also run again with that file list and passed, rebuilt in 1,217 s, partly from
the compiler cache (7,176 MB for the whole build), and run in 169 s.

To check that the libraries are what runs, we rebuilt the library of the muon
region output from a copy of its netlist with one line changed, so that the
second valid bit into its store copied the first, and relinked the regionizer
run with it. The scoreboard stopped the run at its first mismatch (stream 2,
beat 18). A swap of the two lowest pT bits of the first muon at the same
point was not seen by the test.

Register copies
~~~~~~~~~~~~~~~

Every unit of an instance now registers its own copy of the instance reset
(``brm_reset_copy``) and of the sequencer strobes it takes
(``brm_strobe_copy``), and every region output of the regionizer has its own
copy of the close and of its bank pop (Broome-PFC specification, section
Strobes and resets). We measured the effect with the ``instance`` and
``regionizer`` parts of ``make synth-full`` (``syn/synth_full.sh instance
regionizer``), run twice side by side: once on the design without the copies
and once on this tree. In each run the instance part took about 9,100 s and
the regionizer about 9,400 s at a load of about 20 on eight cores, and no
part passed 1.9 GB. The kernel stopped several timing runs of the report when
other jobs had taken the machine's memory (the regionizer and the whole
instance in both runs, and the boxed instance on this tree), so the
regionizer and boxed runs were repeated one at a time with
``syn/synth_full_report.sh instance regionizer`` and ``SYNTH_FULL_STA``.

The 20 largest flop-driven fanouts of one instance without the copies
(``fanout_instance.txt``) were these. A row with several nets gives the pins
of each, and ``g_pipe[*]`` stands for the six region pipelines.

.. list-table::
   :header-rows: 1

   * - Net
     - Driving flop
     - Pins
     - Nets
   * - ``u_event_seq/load_start``
     - ``load_start``
     - 12,879
     - 1
   * - ``u_event_seq/load_slot[1]``
     - ``load_slot[1]``
     - 12,768
     - 1
   * - ``g_pipe[*].u_region_pipe/u_weight/u_back/t_reg[0]``
     - ``t_reg[0]``
     - 3,943
     - 6
   * - ``g_pipe[*].u_region_pipe/u_sorter/tag_reg[0]``
     - ``tag_reg[0]``
     - 3,720
     - 6
   * - ``g_pipe[*].u_region_pipe/u_sorter/tag_reg[7]``
     - ``tag_reg[7]``
     - 3,720
     - 6
   * - ``u_regionizer/g_link[9]`` to ``[14]``, ``u_ingress/_00000_``
     - ``_30025_``
     - 3,000
     - 6
   * - ``u_regionizer/g_link[0].u_ingress/_00000_``
     - ``_30102_``
     - 2,967
     - 1
   * - ``u_regionizer/g_link[15].u_ingress/_00001_``
     - ``_30210_``
     - 2,878
     - 1
   * - ``u_regionizer/g_link[1]`` to ``[5]``, ``[16]`` and ``[17]``,
       ``u_ingress/_00001_``
     - ``_30320_``
     - 2,780
     - 7

With the copies, the same report on this tree gives:

.. list-table::
   :header-rows: 1

   * - Net
     - Driving flop
     - Pins
     - Nets
   * - ``g_pipe[*].u_region_pipe/u_weight/u_back/t_reg[0]``
     - ``t_reg[0]``
     - 3,943
     - 6
   * - ``g_pipe[*].u_region_pipe/u_sorter/tag_reg[0]``
     - ``tag_reg[0]``
     - 3,720
     - 6
   * - ``g_pipe[*].u_region_pipe/u_sorter/tag_reg[7]``
     - ``tag_reg[7]``
     - 3,720
     - 6
   * - ``u_regionizer/g_link[9]`` to ``[14]``, ``u_ingress/_00000_``
     - ``_30025_``
     - 3,000
     - 6
   * - ``u_regionizer/g_link[0].u_ingress/_00000_``
     - ``_30102_``
     - 2,967
     - 1
   * - ``u_regionizer/g_link[15].u_ingress/_00001_``
     - ``_30070_``
     - 2,818
     - 1
   * - ``u_regionizer/g_link[1]`` to ``[7]``, ``[16]`` and ``[17]``,
       ``u_ingress/_00001_``
     - ``_30320_``
     - 2,780
     - 9

Flop names are given without the suffix that Yosys adds for the flop type
(``$_SDFF_PN0_``, for example). The two sequencer strobes that reached every
load stage and all 54 region outputs in one cycle are gone, and the
``rst_n`` port of the instance now reaches the D pins of its 106 reset copies
alone, where it reached 7,787 pins before. The instance has 4,825,590 cells
and 575,624 flops, against 4,831,021 and 574,906 without the copies.

At the slow corner the regionizer has 908.2 ps of slack
(``u_conc/m_data[179]`` to ``u_store/list_reg[114]`` of the track output of
region 0), against 74.4 ps without the copies, when every path under 200 ps
started at ``close`` and the report listed 1,000 of them, its limit. The
instance with the regionizer as a black box has 1,078.6 ps of slack
(``u_sorter/sort5_reg[202]`` to ``sort4_reg[14]`` in ``g_pipe[0]``), against
739.4 ps before, when its worst path ran from the sequencer's ``ev_event`` to
``crc_reg[14]`` of a link receiver. Neither run has an endpoint under 200 ps
on this tree.

Nets over 2,000 pins
^^^^^^^^^^^^^^^^^^^^

On this tree the largest reset copy (a pipeline's) reaches 337 pins and the
largest strobe copy 2,147. The nets of the instance that still reach more than 2,000 pins are selects of
wide multiplexers and load enables of wide registers, each inside one unit,
so their paths are timed whole in ``make synth`` and in the runs above, and
placement builds a buffer tree for each of them. The list comes from
``syn/fanout.py`` with a count of 300 on the netlist of this tree.

.. list-table::
   :header-rows: 1

   * - Net (driving flop)
     - Pins
     - Nets
     - Reason
   * - ``u_weight/u_back/t_reg[0]`` in every pipeline
     - 3,943
     - 6
     - Low bit of the weight-table index. It selects entries ``t`` and
       ``t + 1`` of the constant table for all eight table sets.
   * - ``u_sorter/tag_reg[0]`` and ``tag_reg[7]`` in every pipeline
     - 3,720
     - 12
     - Low index bit of each of the two fetch lanes, which pick one of 64
       candidate records.
   * - ``u_ingress`` copies of ``rd_ptr_reg[0]`` or ``rd_ptr_reg[1]``
       (links 0 to 17)
     - 2,780 to 3,000
     - 18
     - Read pointer of the ingress queue, which selects the head entry.
       Synthesis made these copies of the pointer flops itself.
   * - ``u_weight/delay_reg[30]`` and ``delay_reg[18]`` in every pipeline
     - 2,543 and 2,528
     - 12
     - Load enables of the weight engine's output and hold registers
       (``out_load``, ``hold_load``).
   * - ``u_front/u_linker/start_dly_reg[22]`` and ``start_dly_reg[18]`` in
       every pipeline
     - 2,536 and 2,392
     - 12
     - Load enables of the linker's output and copy registers
       (``out_load``, ``copy_load``).
   * - ``u_front/u_load/start_dly_reg[2]`` in every pipeline
     - 2,412 to 2,486
     - 6
     - Load enable of the load stage's output registers (``out_load``).
   * - ``g_pipe[*].u_strobes/m_data[69]`` and ``m_data[68]``
     - 2,146 and 2,128
     - 12
     - The pipeline's copies of ``load_start`` and ``load_slot[1]``, which
       enable the bank capture of the load stage.

Boundary of the regionizer
^^^^^^^^^^^^^^^^^^^^^^^^^^

``syn/boundary.py`` on the netlist of this tree (``boundary_regionizer.txt``)
finds every bit from the regionizer to the region pipelines driven by a flop
through buffers only. These are ``m_bank_trk``,
``m_bank_clu``, ``m_bank_mu`` and their counts, 6,375 bits per pipeline, so
every path from the regionizer into a pipeline starts at a flop on the
boundary and the two 500 ps port budgets add up to well under one period. The
pipelines send nothing back to the regionizer. The link receivers drive
``s_obj_*`` and ``s_eoe`` from flops, the sequencer drives ``close`` from a
flop, and ``rpt_valid``, ``rpt_drops`` and ``rpt_late_drops`` leave the
regionizer from flops (18 bits of ``rpt_late_drops`` are constant).

Two ports have logic on both sides, 36 bits in all, so the check fails. Neither
is a path to or from a pipeline. Their regionizer side is timed against the
500 ps port budget, but their instance side is not timed at all, because
OpenSTA has no timing arcs for the pins of the black box.

.. list-table::
   :header-rows: 1

   * - Port
     - Bits
     - Outside the regionizer
     - Inside the regionizer
   * - ``s_bank_pop``
     - 18
     - decode of ``load_start`` and ``load_slot`` in ``brm_instance``, from
       sequencer flops
     - the ``AND2`` of the synchronous reset in each of the three strobe
       copies of the region
   * - ``rpt_overrun``
     - 18
     - OR over the 18 regions and an AND in ``brm_event_seq``, into a flop
     - ``OR3`` of the three store overrun flags of the region

Chip reset
^^^^^^^^^^

Only the instances register copies of the reset. The ``rst_n`` port of the
chip drives the distributor, the collector and the CSR block with no register
in between, and it reaches the six instances through the soft-reset AND
(``inst_rst_n``) and the OR with ``s_apb_presetn`` (``cfg_rst_n``). We counted
its flops at RTL in Yosys: ``read_slang --keep-hierarchy`` of ``brm_top`` with
``brm_instance`` as a black box, then ``proc``, ``opt`` and ``flatten``, and
from ``rst_n`` we followed every bit through the combinational cells to the
flop inputs it reaches. Yosys's own synchronous-reset flops (``$sdff``) are
not a good count here, because ``opt`` also turns a register that is cleared
by a data condition into one, and the 2,304 output data bits of the collector
(cleared when a stream fails its check) would count as reset flops.

.. list-table::
   :header-rows: 1

   * - Unit
     - Flop bits reached by ``rst_n``
     - Of them with ``rst_n`` behind their synchronous reset
     - All ``$sdff`` bits
   * - ``brm_tm_distributor``
     - 1,286
     - 1,285
     - 1,303
   * - ``brm_tm_collector``
     - 295
     - 295
     - 2,599
   * - ``brm_csr``
     - 217
     - 147
     - 211

The chip ``rst_n`` net is therefore not copied and reaches about 1,800 flops
plus the six instances. This count was made by hand and is not part of a
make target. How the net fans out after synthesis depends on the reset logic
that synthesis builds, and its timing on the buffer tree that layout builds
from the port. The chip top was not synthesized in these runs.

Whole instance
^^^^^^^^^^^^^^

We ran OpenSTA once more on the whole instance of this tree (``syn/sta_full.sh``
on ``brm_instance.v``) with ``SYNTH_FULL_MEMORY_GB=20``, when ``free`` showed
16 GB available. Other jobs were running on the machine, and the kernel
stopped the run after 4 minutes 17 seconds at 11,478 MB resident, when the
machine ran out of memory. It had linked the netlist and read the
constraints but had not written a path, so the whole instance has still not
been timed as one netlist.

Place and route
---------------

``make pnr`` takes single units through the stock OpenROAD flow on ASAP7
and signs each of them off at both corners. It runs outside CI and takes
several minutes even for the smallest unit, so units can be named on the
command line (``syn/pnr.sh brm_link_rx brm_vtx_rx``).

How it is run
~~~~~~~~~~~~~

``syn/pnr.sh`` runs the flow from ``$FLOW_HOME`` up to its ``route`` step for
every unit of ``syn/pnr_units.txt``, smallest first. That covers synthesis,
floorplan, placement, clock tree synthesis with its setup and hold repair,
global routing and detailed routing. A unit variant such as
``brm_link_rx.mu`` takes its parameters from ``syn/units.txt``, so the two
lists cannot disagree. Each unit is built in ``pnr/<unit>/`` of the build
folder (``BUILD``, ``build`` by default), or in ``<unit>/`` of ``PNR_BUILD``
when that is set. As in ``make synth``, a relative folder is taken from the
top of the tree.

Layout uses the same ``syn/config.mk`` and ``syn/constraint.sdc`` as
``make synth``. The config also names the fast corner (``CORNERS = WC BC``),
so the repair steps see both corners, and the halo of the spy macros. The
core utilization is 40% and the placement density 0.60. Unlike the
post-synthesis timing step we set no false path on the reset ports, because
placement buffers them.

A few units have so many port bits that the pins do not fit around a die at
40% utilization (the placer needs two routing tracks per pin on M4 and M5).
These get a lower core utilization in the third column of the list, so the
die grows until the pins fit. For example, the configuration banks alone give
``brm_pf_builder.small`` 3,912 of its 4,932 port bits. ``brm_reset_copy`` gets
4% for another reason, because its one flop is wider than a core at 40%.

The pin placer of the flow puts each pin near the cells it connects to. On a
unit whose connected pins outnumber the tracks near those cells, it fills
stretches of edge at every other track and leaves the router no way out. A
unit with ``spread`` in the fourth column of the list has its pins placed by
``syn/spread_pins.tcl`` instead. That script deals the pins out evenly over
the four edges, alternating between two layers per edge (M5 and M7 at the
bottom and top, M4 and M6 at the sides), with the connected pins interleaved
among the unconnected ones. It stops the flow when a layer would need pins
closer than two tracks apart.

A unit whose wiring is too dense for the detailed router gets a lower
placement density in the fifth column. The placer packs the cells to that
density whatever the die size, so a lower core utilization alone leaves them
as close together as before and only adds empty core around them.

Each unit runs with ``PNR_JOBS`` threads (two by default) and has a time-out
in the list, which ``PNR_TIMEOUT`` overrides. Units run one after the other,
and two lists can be run side by side with separate calls. The flow is run
with the job server of a calling make removed, because its rules for the
floorplan files break under parallel make.

``syn/pnr.sh --report`` followed by unit names only reads the reports of
units that were built earlier and prints their result lines, so a long run
can be checked while it goes on or after it ends.

Sign-off
~~~~~~~~

After routing, ``syn/signoff.tcl`` loads the routed database with the flow's
own loader, extracts parasitics with OpenRCX and the platform's rules, and times
the layout with propagated clocks at the slow corner (SS, 0.63 V, 100 C) and
the fast corner (FF, 0.77 V, 0 C). A unit passes when every check below
holds:

.. list-table::
   :header-rows: 1

   * - Check
     - Pass
     - Source
   * - Routing
     - every net routed
     - ``design_is_routed`` on the routed database
   * - Router DRC
     - no violation
     - ``5_route_drc.rpt`` of the detailed router
   * - Setup
     - no negative slack at either corner
     - OpenSTA on extracted parasitics
   * - Hold
     - no negative slack at either corner
     - OpenSTA on extracted parasitics

A unit fails when the flow fails or runs past its time-out, and when the
routed database, the DRC report or a line of the sign-off log (``SIZE`` and
one ``SLACK`` line per corner and check) is missing or cannot be parsed. A
corner with no constrained path has no ``SLACK`` line, so it fails too.
``make pnr`` exits non-zero when any unit fails. The reports folder of each
unit holds the ten worst setup and hold paths per corner
(``signoff_max_WC.rpt``, ``signoff_min_BC.rpt`` and so on) and the clock
latency per corner (``signoff_latency_BC.rpt``).

The cell count is taken after routing. It includes the clock tree and the
buffers that the flow adds for repair and hold, and leaves out tap and filler
cells. Utilization is that cell area over the core area. Routed nets are the
signal nets that have a wire.

Hold constraints
~~~~~~~~~~~~~~~~

A unit is timed alone, but in the chip every port faces a flop of a
neighbouring unit on the same clock tree. With delays counted from the ideal
clock edge and a minimum input delay of 0, a path from an input straight
into a flop had to cover the whole insertion delay of the unit's own tree,
and the hold repair of the flow ran out of buffers (RSZ-0060) in clock tree
synthesis on ``brm_vtx_rx``, ``brm_link_rx``, ``brm_link_rx.mu`` and
``brm_crosspoint``.

We first gave the inputs a fixed credit taken from a routed unit: the
earliest clock leaf of ``brm_tm_pulses`` at the fast corner (23.6 ps) plus the
fastest clock-to-output delay of the flop (46.2 ps), 69 ps in all. That
fixes the fast corner but not the slow one, where the tree of ``brm_vtx_rx``
alone is 93 ps to 101 ps deep and the flop needs 27.6 ps of hold. Its input
registers were still 30.9 ps short at the slow corner after clock tree
synthesis, and the repair stopped at its buffer cap again. One SDC figure
cannot follow the tree through both corners.

The SDC therefore counts every port delay from the clock pin of the first flop
of the unit (``-reference_pin``), so the neighbour's flop is clocked exactly
when that leaf is, at each corner. What is left for hold is the figures of
the flop itself, from the ASAP7 liberty of the sequential cells (RVT). Every
flop of the mapped netlists is ``DFFHQx4_ASAP7_75t_R``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value (ps)
     - Source
   * - Clock to ``Q``, fastest entry
     - 46.2
     - ``DFFHQx4`` at the fast corner, 5 ps clock slew, 0.72 fF load
   * - Skew allowed between two leaves
     - 16
     - our margin, see the measured spread in the results
   * - Minimum input delay
     - 30
     - 46.2 − 16, rounded down
   * - Hold time
     - 27.6
     - ``DFFHQx4`` at the slow corner, as timed on ``brm_vtx_rx``
   * - Minimum output delay
     - −28
     - −27.6, rounded away from zero

For example, ``s_axis_tdata[1]`` of ``brm_vtx_rx`` goes through one input
buffer into ``beat_data_reg[1]``. After clock tree synthesis at the slow
corner the input counts from the reference leaf at 93.4 ps, so the data
arrives at 152.0 ps. The capturing flop is clocked at 101.0 ps and needs the
data until 128.6 ps, so hold has 23.4 ps of slack, where the fixed 69 ps
credit left it 30.9 ps short.

Note that the maximum delays keep their value of 500 ps but now count from
the same leaf. An input therefore no longer gets the insertion delay of the
unit's tree as free setup time, and an output gets it back, which is what
the chip gives.

Units above 40,000 cells
~~~~~~~~~~~~~~~~~~~~~~~~

The units above 40,000 cells after synthesis are not placed whole. They are
covered unit by unit through the modules they are built from, or at a reduced
size through a parameter set of their own:

.. list-table::
   :header-rows: 1

   * - Unit
     - Stood for by
   * - ``brm_region_out``
     - ``brm_region_out.clu`` and ``brm_region_out.mu`` (fewer crosspoints
       and a smaller store), ``brm_crosspoint``, ``brm_concentrator``,
       ``brm_trunc_store``
   * - ``brm_linker``
     - ``brm_link_lane``, ``brm_min_tree``
   * - ``brm_pu_weight``
     - ``brm_pu_lane``, ``brm_pu_sum``, ``brm_pu_back``,
       ``brm_pu_normalize``
   * - ``brm_sorter``
     - ``brm_sort_layer``
   * - ``brm_inst_regs``
     - ``brm_counter``
   * - ``brm_tm_distributor``
     - ``brm_tm_lane``, ``brm_tm_slot``, ``brm_tm_pulses``
   * - ``brm_pf_builder``
     - ``brm_pf_builder.small`` (4 tracks and 4 clusters)

``brm_pf_builder`` takes its track and cluster counts as parameters
(``N_TRK``, ``N_CLU``), which default to the region capacities of 24 and 16.
Every track has its own E/p test and every cluster its own sum, residual and
threshold, so a smaller count keeps every path of the builder and only
narrows the selects and fans out the configuration less. At 4 tracks and 4
clusters it has 11,880 cells after synthesis (8 and 8 give 22,477, 12 and 8
give 29,792). Paths that cross from one of these modules into its neighbour
inside the larger unit are timed only against the port budgets of the SDC.

Results
~~~~~~~

The figures below come from ``make pnr`` runs of ``syn/pnr.sh`` with this
SDC and config, in three rounds. ``brm_tm_pulses`` to ``brm_link_rx.mu`` were
run first, one after the other with ``PNR_JOBS=1``, on a machine shared with
other builds at a load of about 17 on eight cores. ``brm_tm_slot`` to
``brm_min_tree`` and ``brm_pu_sum`` were run next, four at a time on an
otherwise idle machine. The copies, ``brm_event_seq`` and the units from
``brm_concentrator`` on were run later, two at a time with ``PNR_JOBS`` at 2
or 3, at a load of 20 to 27. ``brm_ingress``, ``brm_region_out.clu``,
``brm_trunc_store`` and the second runs of ``brm_pipe_load``,
``brm_tm_lane``, ``brm_pf_builder.small`` and ``brm_pu_back`` were run last,
three or four at a time with ``PNR_JOBS`` at 2 to 4, at a load of 7 to 13.
Since these runs the RTL of every unit has changed only in comments, apart
from ``brm_pipe_load``, whose second run was made after its bank pop outputs
were removed. Setup and hold are the worst slack at the slow (WC) and
fast (BC) corner on extracted parasitics, core area is in square
micrometres, and DRC is the count of the detailed router. No unit that
reached routing had an unrouted net.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Core area
     - Utilization
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Routed nets
     - DRC
     - Result
   * - ``brm_reset_copy``
     - 3
     - 8.0
     - 6%
     - 1862.9 / 1937.3
     - 42.5 / 33.1
     - 5
     - 0
     - pass
   * - ``brm_strobe_copy.pipe``
     - 298
     - 77.0
     - 56%
     - 1748.5 / 1894.2
     - 44.4 / 36.8
     - 363
     - 0
     - pass
   * - ``brm_tm_pulses``
     - 113
     - 30.0
     - 42%
     - 1535.4 / 1785.4
     - 64.6 / 35.5
     - 120
     - 0
     - pass
   * - ``brm_counter``
     - 193
     - 63.4
     - 44%
     - 1597.8 / 1821.9
     - 95.4 / 38.6
     - 195
     - 0
     - pass
   * - ``brm_region_filter``
     - 248
     - 54.3
     - 46%
     - 944.1 / 1249.6
     - 147.7 / 69.6
     - 270
     - 0
     - pass
   * - ``brm_pu_normalize``
     - 233
     - 51.2
     - 43%
     - 796.9 / 1188.7
     - 100.3 / 47.2
     - 253
     - 0
     - pass
   * - ``brm_vtx_rx``
     - 439
     - 162.4
     - 46%
     - 1667.6 / 1861.6
     - 23.7 / 27.5
     - 511
     - 0
     - pass
   * - ``brm_link_rx``
     - 1,311
     - 484.2
     - 44%
     - 625.1 / 1371.5
     - 16.0 / 27.3
     - 1,403
     - 0
     - pass
   * - ``brm_crosspoint``
     - 1,182
     - 434.5
     - 42%
     - 1476.1 / 1754.0
     - 52.1 / 35.8
     - 1,220
     - 0
     - pass
   * - ``brm_link_rx.mu``
     - 1,348
     - 496.2
     - 45%
     - 606.0 / 1354.8
     - 18.7 / 24.5
     - 1,440
     - 0
     - pass
   * - ``brm_tm_slot``
     - 1,426
     - 422.2
     - 44%
     - 1202.3 / 1365.7
     - 75.2 / 37.2
     - 1,614
     - 0
     - pass
   * - ``brm_csr``
     - 1,872
     - 582.6
     - 44%
     - 1391.6 / 1721.2
     - 58.8 / 36.1
     - 2,146
     - 0
     - pass
   * - ``brm_link_lane``
     - 1,752
     - 542.9
     - 41%
     - 1345.4 / 1734.8
     - 57.1 / 34.6
     - 1,790
     - 0
     - pass
   * - ``brm_min_tree``
     - 3,097
     - 950.7
     - 43%
     - 1408.1 / 1744.7
     - 51.2 / 35.6
     - 3,462
     - 0
     - pass
   * - ``brm_event_seq``
     - 2,858
     - 1021.9
     - 42%
     - 1022.5 / 1287.9
     - 50.2 / 32.1
     - 2,966
     - 0
     - pass
   * - ``brm_concentrator``
     - 4,860
     - 2587.5
     - 22%
     - 115.1 / 859.6
     - 72.4 / 36.5
     - 5,568
     - 0
     - pass
   * - ``brm_pu_sum``
     - 6,063
     - 1899.0
     - 45%
     - 1562.3 / 1795.6
     - 66.4 / 36.0
     - 7,191
     - 0
     - pass
   * - ``brm_pu_lane``
     - 6,598
     - 2016.1
     - 40%
     - 699.3 / 1398.8
     - 62.9 / 35.4
     - 6,681
     - 0
     - pass
   * - ``brm_region_out.mu``
     - 6,892
     - 2532.9
     - 42%
     - 1151.3 / 1611.9
     - 54.2 / 36.4
     - 6,949
     - 0
     - pass
   * - ``brm_sort_layer``
     - 10,569
     - 5251.6
     - 18%
     - 685.5 / 1133.5
     - 131.9 / 63.0
     - 12,233
     - 0
     - pass
   * - ``brm_ingress.mu``
     - 7,898
     - 2780.6
     - 41%
     - 854.0 / 1479.0
     - 47.1 / 39.0
     - 7,917
     - 0
     - pass
   * - ``brm_tm_lane``
     - 11,593
     - 9042.9
     - 22%
     - 1449.7 / 1814.2
     - 13.7 / 10.8
     - 12,821
     - 0
     - pass
   * - ``brm_pf_builder.small``
     - 12,840
     - 7629.1
     - 21%
     - 444.9 / 1231.4
     - 48.7 / 29.6
     - 13,734
     - 0
     - pass
   * - ``brm_spy``
     - –
     - –
     - –
     - –
     - –
     - –
     - –
     - not run
   * - ``brm_pu_back``
     - 20,088
     - 8108.1
     - 24%
     - 478.0 / 1284.8
     - 24.7 / 24.0
     - 23,339
     - 0
     - pass
   * - ``brm_ingress``
     - 17,644
     - 6237.0
     - 41%
     - 778.6 / 1454.4
     - 44.8 / 34.4
     - 17,582
     - 0
     - pass
   * - ``brm_packer``
     - 20,459
     - 7201.4
     - 42%
     - 1004.8 / 1496.1
     - 71.4 / 32.0
     - 21,413
     - 0
     - pass
   * - ``brm_pipe_load``
     - –
     - –
     - –
     - –
     - –
     - –
     - –
     - stopped after placement
   * - ``brm_tm_collector``
     - –
     - –
     - –
     - –
     - –
     - –
     - –
     - not run
   * - ``brm_region_out.clu``
     - –
     - –
     - –
     - –
     - –
     - –
     - –
     - stopped in detailed routing
   * - ``brm_trunc_store``
     - –
     - –
     - –
     - –
     - –
     - –
     - –
     - stopped in detailed routing

``brm_event_seq`` took two runs. The first reached the stubborn-tile passes of
the detailed router with two M1 spacing violations left and stopped at its
time-out of 1800 s. With 3600 s the router cleared them, after 37 minutes of
detailed routing at this load. ``brm_reset_copy`` first stopped in the
floorplan, because its flop did not fit a core at 40%.

``brm_concentrator`` took three runs to route. Its cells carry about three and
a half times the wire per unit of cell area of ``brm_event_seq`` (49 mm over
571 µm² of cells at 40% utilization), nearly all of it on M2 and M3, because
each selection slot can take the head of any crosspoint. Every run had spread
pins:

.. list-table::
   :header-rows: 1

   * - Utilization
     - Placement density
     - Violations after each pass of the detailed router
     - End
   * - 40%
     - 0.60
     - 4,555
     - stopped during the second pass
   * - 25%
     - 0.60
     - 4,750
     - stopped during the second pass
   * - 20%
     - 0.30
     - 3,331, 817, 900, 21, 0
     - routed after 77 minutes of detailed routing, passes

About 60% of the violations of the first pass were end-of-line rules on M2.
The second run showed that a larger die alone does not help, because the
placer still packs the cells to the placement density. The port-to-port path
of the concentrator (``s_head_data`` to ``m_pop``) has 115.1 ps left at the
slow corner, against 314.6 ps after synthesis.

``brm_region_out.mu`` needed five passes of the detailed router (2,175, 355,
272, 7 and 0 violations) and finished about a minute inside its time-out of
4800 s. The first pass had 81 spacing violations on M1, which the later passes
cleared.

``brm_packer`` needed six passes of the detailed router (5,736, 774, 441, 11,
3 and 0 violations), in 2 hours 15 minutes of detailed routing at a load of 6
to 22. Most violations of the first pass were end-of-line rules on M2, as on
``brm_concentrator``. The whole flow up to routing took 186 minutes, well past
the time-out of 3600 s that the list gave it then, so it was run without one.
The list now gives it 14,400 s. Global routing spent 27 of its 34 minutes on
pin access, and the detailed router reached 7.3 GB. The clock leaves of
``brm_packer`` spread over 18.8 ps at the fast corner, more than the 16 ps
that the minimum input delay allows for, but its worst hold path at that
corner (a flop of ``m_axis_tuser`` to its port) still has 32.0 ps left.

``brm_pipe_load`` was stopped in global placement after 91 minutes of flow,
when the detailed router of ``brm_packer`` beside it had passed 5 GB and the
two runs together the 6 GB we allow layout on the shared machine. Its 30,173
instances (4,267 µm² after synthesis) sit on a die 379 µm on a side at
3% utilization. The first timing-driven pass of global placement reported a
worst setup slack of −500 ps on its estimated wires, and the placer had
started its third routability pass with 0.55% of its routing tiles still
overflowed. After the floorplan, with no wire delay yet, the worst setup path
runs straight from port to port (``in_slot`` to ``m_bank_pop``) with
1,257.9 ps left.

That path had only 1,500 ps between the two port budgets, and ``in_slot``
also selects the bank of every capture flop, so even after synthesis the
decode sat three buffers deep in the tree of that net (242 ps with no wire
load). The bank pop outputs
had no receiver, because the instance decodes the regionizer's pops itself
from the sequencer's load strobe, a cycle ahead of the pipeline's copy
(Broome-PFC specification, section Strobes and resets). We therefore removed
them from the load stage and its containers, so the unit now has no path from
port to port, and no cycle of the schedule moves. After synthesis its worst
path runs from ``in_slot[1]`` into the bank capture (``trk_bank_reg[1315]``)
with 1665.7 ps left (``syn/synth.sh brm_pipe_load``).

The die size is set by the pins. The unit has 14,254 port bits, and 9,102 of
them are connected. The configuration banks alone bring 3,912 bits, of which
the load stage reads 80, and the 1,320 key bits of the three banks are
overwritten. Pins placed by wire length take two tracks of M4 or M5 each and
need 1,368 µm of die perimeter, so at 4,275 µm² of cells 3% was the highest
utilization that fits. Spread pins put half of each edge on M6 or M7 instead,
whose 64 nm pitch is the limit. Each of those layers then holds 1,782 pins
per edge, which needs 228.1 µm of core edge and allows up to 8%. The list now
gives the unit 7% with spread pins, a die of about 249 µm on a side against
379 µm, and a time-out of 21,600 s, because the earlier run was still in
global placement after 91 minutes and ``brm_packer``, with two thirds of its
cells, took 186 minutes up to routing.

The second run, at 7% with spread pins and without the bank pop outputs,
was stopped after detailed placement for time, about 95 minutes into the flow
(global placement 40 minutes, its repair step 35 minutes). The pins fit.
Global placement ended with 0.62% of its routing tiles overflowed, and its
first timing-driven pass again reported −500 ps on its virtual estimate. On
the placed design with estimated parasitics the worst setup slack is
+435.0 ps (``in_slot[1]`` into ``trk_bank_reg[726]``) and no path fails
hold. Clock tree synthesis and routing have not been run in this setting.

``brm_region_out.clu`` ran once with the settings of the list (40%). The
flow up to global routing took about 40 minutes for its 4,506 µm² of cells.
Global routing left no overflow, with 19.1% of the routing resources in use
(40.8% on M2), and on global-routing parasitics the worst setup slack was
+243.1 ps. Its detailed routing was stopped in the first pass together with
other runs, and then run again from the global routing result with four
threads. Its passes ended with 14,674 and 3,519 violations, and the third
pass was at 2,936 when the run was stopped for time, 63 minutes into
detailed routing, with the router at 11.0 GB.

``brm_trunc_store`` ran once with the settings of the list (40%). The flow up
to global routing took 60 minutes for its 4,883 µm² of cells. Global routing
left no overflow, with 23.0% of the routing resources in use (48.8% on M2,
the most of any unit so far), and on global-routing parasitics the worst
setup slack was +42.3 ps with no hold violation. The margin is thin, so the
unit may need work before its sign-off on extracted parasitics. Its detailed
routing was stopped at its start together with other runs, then run again
from the global routing result with two threads, and stopped for time 46
minutes in, at 80% of the first pass with 13,455 violations and the router at
10.7 GB. The limits of both units in the list are now 10,800 s.

``brm_tm_collector`` and ``brm_spy`` have not been run on this tree. A run of
``brm_tm_collector`` was started and stopped in global placement, to leave
the machine's memory to the units above. ``brm_spy`` has 64,068 cells after
synthesis, over the 40,000 up to which the list lays out units whole, and has
no reduced size.

``brm_sort_layer`` took two runs. The first stopped at pin placement, because
its 3,328 port bits need a die perimeter of 319.5 µm at every other track of
M4 and M5 and the die at 14% has 298.6 µm. The second run kept 14% and had
spread pins, which use four layers. It routed after 76 minutes of detailed
routing in five passes (4,125, 532, 444, 6 and 0 violations). Of the first
pass, 1,503 violations were end-of-line keep-outs on M2. The flow up to
routing took 6,543 s, so its limit is now 7,200 s. Like the run of
``brm_ingress.mu`` below, it ran past its old time-out, which was lifted
while it ran, and its sign-off was run afterwards with the command that
``syn/pnr.sh`` uses, so its pass line comes from ``syn/pnr.sh --report``. The layer has no flop, so
its port delays count from the ideal clock edge and every path runs from
port to port.

``brm_ingress.mu`` routed in one run with the settings of the list. The flow
up to routing took 6,685 s at a load of 13 to 23 on six cores, more than the
5,400 s that the list gave it, so its limit is now 10,800 s. Detailed routing
took 84 minutes over six passes (1,556, 150, 50, 1, 1 and 0 violations) and
peaked at 3.5 GB.

``brm_ingress`` routed in one run with the settings of the list. The flow up
to routing took 96 minutes at a load of 7 to 13 on eight cores, inside its
limit of 7,200 s. Global routing left no overflow, with 13.2% of the routing
resources in use (32.7% on M2), and detailed routing took 72 minutes over
five passes (3,976, 429, 185, 2 and 0 violations) with two threads, peaking
at 6.3 GB.

``brm_tm_lane`` passes with the settings of the list (18% and pins placed by
wire length). Global routing left no overflow, with 14.7% of the routing
resources in use (26.6% on M2). In the first run, detailed routing started
after 26 minutes, and its first pass ended after 60 minutes with 5,553
violations, 2,541 of them end-of-line keep-outs on M2. The router then held
6.3 GB, more than that run could have beside the other jobs of the machine,
so it was stopped at the start of the second pass. Its detailed routing was
then run again from the global routing result of that run, with the same
RTL, list and flow, and took seven passes (5,553, 1,402, 1,272, 68, 1, 1 and
0 violations) in 85 minutes with two threads, peaking at 7.2 GB. Its hold
slack, 10.8 ps at the fast corner, is the lowest of the units that pass. Its
old limit of 2,400 s would have ended the run during pin access, so the
limit is now 10,800 s.

On an earlier tree ``brm_pf_builder.small`` failed detailed routing with
about 2,700 violations at 10% utilization and pins placed by wire length. On
this tree it runs at its listed 20% with spread pins, and passes. Its 4,932
port bits fit, and global routing left no overflow, with 14.4% of the
routing resources in use (26.7% on M2) for 12,840 cells. A first run in this
setting was stopped in global routing, because it shared its memory with
``brm_tm_lane``. The second was stopped for time in the third pass of
detailed routing, at 263 violations. Its detailed routing was then run again
from the global routing result of that run, with the same RTL, list and
flow, and took five passes (2,552, 287, 211, 2 and 0 violations) in 43
minutes with three threads, peaking at 6.6 GB. The first two passes match
those of the stopped run, because the router is deterministic.

``brm_pu_back`` has 4,019 port bits. At its listed 22% the die has room for
about 3,770 of them at every other track of M4 and M5, so it is listed with
spread pins, and it passes in that setting. The pins were placed, and global
routing left no overflow, with 14.1% of the routing resources in use (28.6%
on M2) for 20,088 cells. The first run was stopped 2 minutes into the first
pass of detailed routing, when the router had grown to 5.1 GB beside the run
of ``brm_pf_builder.small``. Its detailed routing was then run again from the
global routing result of that run, with the same RTL, list and flow, and took
four passes (5,577, 712, 440 and 0 violations) in 59 minutes with three
threads, peaking at 7.7 GB.

The rows marked "not run" have no layout on this tree. They were left out
for time, at about an hour per 6,000 cells under the load of these runs. At a
load of 13 to 23 on six cores, units of 8,000 to 10,000 cells took close to
two hours up to routing.

The spread of the clock leaves within a unit is within the 16 ps that the
minimum input delay allows for at the fast corner on every unit but
``brm_packer``, where it reaches 18.8 ps and its worst hold path still has
32.0 ps left. At the slow corner it reaches 20.9 ps on ``brm_region_out.mu``,
more than the allowance, but there the flop's clock-to-output delay is far
above the fast-corner figure that the 30 ps rests on. Every unit routed so far
meets hold at both corners.

``brm_region_filter`` and ``brm_pu_normalize`` have no flop, so their port
delays count from the ideal clock edge.

Note that OpenSTA warns (STA-1111) that the XOR, XNOR and half-adder cells
of the fast-corner liberty files have an arc that the slow-corner files lack.
We have not checked how this affects the fast-corner figures.
