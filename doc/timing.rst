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

``make synth`` runs ``syn/synth.sh``. For each unit the script takes the
sources from the block file list that names the unit (``rtl/brm_tm.f`` for
``brm_tm_slot``, for example), runs the OpenROAD flow from ``$FLOW_HOME`` up to
its ``synth`` step with ``syn/config.mk`` and ``syn/constraint.sdc``, and then
times the netlist in OpenSTA with the slow-corner liberty files of the
platform (SS, 0.63 V, 100 C). Each unit is built in ``build/synth/<unit>/``.
At most three units run at a time, and a unit is started only when 3 GB of
memory are free. Units can be named on the command line
(``syn/synth.sh brm_linker brm_sorter``).

The script prints one line per unit with the cell count, the worst setup slack
and the start and end point of the worst path. It exits non-zero when a unit
fails to synthesize, times out, has no timing report or no constrained path,
or has negative slack. The 20 worst paths of a unit, one per endpoint, are in
``paths.rpt`` and the 50 worst endpoints in ``endpoints.rpt`` of its folder.

Flow settings
~~~~~~~~~~~~~

The design is read by the slang front end with ``-Irtl`` for
``brm_defs.vh``. ``ADDER_MAP_FILE`` is left empty, so adders are not mapped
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

Every figure below was measured by ``syn/synth.sh`` with its default unit
list, which is what ``make synth`` runs. Slack is the worst setup slack at the
slow corner.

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
   * - ``brm_event_seq``
     - 2,856
     - 1593.9
     - ``s_evt_offset[2]`` to ``timer_reg[41]``
   * - ``brm_tm_slot``
     - 1,237
     - 1208.4
     - ``s_request[1]`` to ``m_grant[5]``
   * - ``brm_tm_collector``
     - 31,765
     - 1654.3
     - ``s_sched_offset[3]`` to ``g_lane[1].fifo_due_reg[0][6]``
   * - ``brm_concentrator``
     - 4,256
     - 314.6
     - ``s_head_valid[10]`` to ``m_pop[11]``
   * - ``brm_trunc_store``
     - 33,403
     - 568.2
     - ``s_data[9]`` to ``list_reg[200]``
   * - ``brm_linker``
     - 78,751
     - 1013.1
     - ``in_start`` to ``g_lane[8].u_lane.diff_valid_reg``
   * - ``brm_pf_builder``
     - 63,697
     - 813.5
     - ``in_tok[5]`` to ``min_prod_reg[2][42]``
   * - ``brm_sorter``
     - 202,232
     - 1404.2
     - ``stage3_reg[285]`` to ``stage4_reg[367]``
   * - ``brm_packer``
     - 18,775
     - 1570.0
     - ``out_start`` to ``m_axis_tdata[51]``
   * - ``brm_inst_regs``
     - 34,654
     - 1293.9
     - ``ev_link_valid`` to ``g_link[11].g_kind[2].u_count.count[10]``
   * - ``brm_csr``
     - 1,531
     - 1579.5
     - ``ev_order_error`` to ``u_order_errors.count[10]``

No unit has negative slack, and none is under 200 ps. The whole list takes
about 17 minutes, most of it in ``brm_sorter`` and ``brm_trunc_store``.

Worst paths
-----------

The four tightest units are worth watching once wire delay is added.

``brm_concentrator`` (314.6 ps) has a path from input to output with no flop
on it. The crosspoint head flags ``s_head_valid`` go through ``eligible``,
the rotation by ``ptr_reg``, the running count ``taken`` of the round-robin
pick and the rotation back to ``pick``, and leave as ``m_pop``. That is
1185 ps of logic in one cycle. The crosspoint drives ``s_head_valid`` from its
count register and takes ``m_pop`` back as its pop, so this path closes
only if the 500 ps port budgets hold at the top level.

``brm_trunc_store`` (568.2 ps) goes from ``s_data`` through the ``rank_key``
comparisons ``new_above``, the rank count ``new_rank`` and the placement mux
into ``list_reg``.

``brm_link_rx`` (778.0 ps) goes from ``rx_start`` through ``state_cur`` into
the CRC update (``crc_base``, ``crc32_word`` over the 64-bit beat) and
``crc_next`` to ``crc_reg``.

``brm_pf_builder`` (813.5 ps) goes from the epoch bit of ``in_tok`` through
the bank select of ``cfg`` to ``ep_min`` and the multiply by ``trk_pt`` into
``min_prod_reg``.

Limits
------

These are pre-placement figures. Nets have pin load only, with no wire load,
and clocks are ideal, so the slacks are optimistic. ``brm_sorter``,
``brm_linker`` and ``brm_pf_builder`` are above 40,000 cells, and
``brm_sorter`` alone is about 200,000, so placement and routing must take
them at reduced sizes. Hold is not checked at this stage.
