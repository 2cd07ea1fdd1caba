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
platform (SS, 0.63 V, 100 C). Each unit is built in ``build/synth/<unit>/``.
At most three units run at a time (``SYNTH_JOBS``), and a unit is started only
when 3 GB of memory are free. Units can be named on the command line
(``syn/synth.sh brm_linker brm_sorter``).

Every module of ``rtl/`` is timed except the tops (``brm_top``,
``brm_instance``), the containers whose own logic is wiring and a few flops
(``brm_regionizer``, ``brm_pf_front``, ``brm_region_pipe``) and the RAM
wrapper ``brm_ram_sp``. Small units that also sit inside a larger one
(``brm_crosspoint`` inside ``brm_region_out``, for example) are timed on their
own as well. ``brm_region_out`` holds the crosspoints, the concentrator and
the store of one region and type, so the path from a crosspoint's head
through the concentrator's pick back to the crosspoint's pop is timed inside
one netlist rather than against the port budgets. A module file in ``rtl/``
that the table does not list is timed too, with its default parameters.

The script prints one line per unit with the cell count, the worst setup slack
and the start and end point of the worst path. The 20 worst paths of a unit,
one per endpoint, are in ``paths.rpt`` and the 50 worst endpoints in
``endpoints.rpt`` of its folder. A unit that the table marks as planned and
whose file does not exist yet (``brm_pu_weight``, ``brm_spy``) is reported as
``MISSING``, not synthesized. Vertex association is part of
``brm_pipe_load`` and has no unit of its own.

After a full run the script adds the cells of every unit times its copies per
instance, and the chip total as six instances plus the distributor, collector
and CSR block. Units that are counted inside a larger one have no copies of
their own. ``brm_weight_slot`` leaves the roll-up once ``brm_pu_weight``
exists. The roll-up is marked incomplete when a counted unit has no cell
figure, or when a module is missing from the table.

The script exits non-zero when a unit fails to synthesize, times out, has no
timing report or no constrained path, has negative slack or is missing, and
when the roll-up is incomplete.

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
     - 0
     - 20% of the period is left to the driving unit and the top-level wiring.
       For hold we credit no clock-to-output delay.
   * - Outputs
     - 500
     - −25
     - The receiving unit gets the same 20%. For hold the port must cover the
       hold time of a flop placed right behind it.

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

Every figure below was measured by ``make synth`` (``syn/synth.sh``). Slack
is the worst setup slack at the slow corner.

The full unit list was started with ``SYNTH_JOBS=2`` on a machine shared with
other builds, and it did not finish. ``brm_trunc_store`` and
``brm_region_out`` both hit the 1800 s time-out inside the ABC mapping, so
they count as failed, and the units after ``brm_min_tree`` in
``syn/units.txt`` had not finished when the run was stopped. The roll-up was therefore not produced.
``brm_sorter`` was run on its own (``syn/synth.sh brm_sorter``), and so were
``brm_pu_weight``, ``brm_pipe_load`` (now with vertex association) and
``brm_inst_regs`` (now with the weight tables), in one run of
``syn/synth.sh brm_pu_weight brm_pipe_load brm_inst_regs``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Slack (ps)
     - Worst path
   * - ``brm_link_rx``
     - 1,141
     - 778.0
     - ``rx_start`` to ``crc_reg[12]``
   * - ``brm_link_rx.mu``
     - 1,175
     - 778.2
     - ``rx_start`` to ``crc_reg[24]``
   * - ``brm_vtx_rx``
     - 334
     - 1705.4
     - ``beat_data_reg[55]`` to ``m_err_crc``
   * - ``brm_event_seq``
     - 2,929
     - 1615.9
     - ``s_evt_offset[2]`` to ``ctx_epoch_reg[3]``
   * - ``brm_region_filter``
     - 212
     - 1044.2
     - ``s_phi[7]`` to ``m_core[1]``
   * - ``brm_ingress``
     - 18,475
     - 1248.8
     - queue register to ``m_xp_data[0]``
   * - ``brm_ingress.mu``
     - 8,164
     - 1312.7
     - queue register to ``m_xp_data[2]``
   * - ``brm_crosspoint``
     - 1,154
     - 1703.7
     - ``m_pop`` to ``entry_reg[107]``
   * - ``brm_concentrator``
     - 4,256
     - 314.6
     - ``s_head_valid[10]`` to ``m_pop[11]``
   * - ``brm_trunc_store``
     - none
     - none
     - timed out
   * - ``brm_region_out``
     - none
     - none
     - timed out
   * - ``brm_region_out.mu``
     - 6,978
     - 1403.8
     - ``s_close`` to ``u_store.arrivals_reg[2]``
   * - ``brm_pipe_load``
     - 30,173
     - 1257.9
     - ``in_slot[1]`` to ``m_bank_pop[0]``
   * - ``brm_link_lane``
     - 1,763
     - 1466.1
     - ``a_eta[0]`` to ``deta_reg[10]``
   * - ``brm_min_tree``
     - 2,770
     - 1590.0
     - ``s_key[214]`` to ``g_node[12].key_reg[14]``
   * - ``brm_sorter``
     - 45,346
     - 743.2
     - ``s_wcand[827]`` to ``sort1_reg[306]``
   * - ``brm_pu_weight``
     - 194,656
     - 510.4
     - ``s_cand[888]`` to ``g_lane[14].u_lane.sq_pt_reg[27]``
   * - ``brm_inst_regs``
     - 61,485
     - 1252.1
     - ``ev_link_valid`` to a link counter (``count[30]``)

No unit that finished has negative slack, and only ``brm_concentrator`` is
under 200 ps. ``brm_region_out.clu``, ``brm_linker`` and the later units of the
list have no figure from this run. Earlier runs of the former
twelve-unit list, on the same RTL, measured ``brm_trunc_store`` at 33,403
cells and 568.2 ps, ``brm_linker`` at 78,751 cells and 1013.1 ps,
``brm_pf_builder`` at 63,697 cells and 813.5 ps, ``brm_inst_regs`` at 34,654
cells and 1293.9 ps, ``brm_tm_slot`` at 1,237 cells and 1208.4 ps,
``brm_tm_collector`` at 31,765 cells and 1654.3 ps and ``brm_csr`` at 1,531
cells and 1579.5 ps. ``brm_packer`` has changed since its earlier figure.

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
pick and the rotation back to ``pick``, and leave as ``m_pop``. The
crosspoint drives ``s_head_valid`` from its count register and takes
``m_pop`` back as its pop. ``brm_region_out`` times that loop inside one
netlist, but its run timed out, so the loop is still known only against the
500 ps port budgets.

``brm_pu_weight`` (510.4 ps) starts at its input port, which carries the
500 ps budget, and goes through the 14 x 14 square of a lane's charged pT
into ``sq_pt_reg``. Its worst register-to-register path, the lane's 16 x 17
product, has more than 800 ps of slack.

``brm_link_rx`` (778.0 ps) goes from ``rx_start`` through ``state_cur`` into
the CRC update (``crc_base``, ``crc32_word`` over the 64-bit beat) and
``crc_next`` to ``crc_reg``.

Limits
------

These are pre-placement figures. Nets have pin load only, with no wire load,
and clocks are ideal, so the slacks are optimistic. ``brm_sorter``,
``brm_linker`` and ``brm_pf_builder`` are above 40,000 cells, and so will be
the track ``brm_region_out`` (a store, a concentrator and twelve crosspoints),
so placement and routing must take them at reduced sizes. Hold
is not checked at this stage. Units are synthesized with one parameter set
each, so the 18 ``brm_ingress`` copies are counted with the defaults of link
0.
