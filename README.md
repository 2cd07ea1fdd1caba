# Broome-PFC

Broome-PFC is a particle-flow and pile-up correlator for a Level-1 trigger
ASIC. Six correlator instances sit behind a time-multiplex distributor and
collector on one 400 MHz clock, and each instance takes one event every 60
cycles on 20 object links and a vertex link. An instance sorts the objects
into 18 overlapping eta-phi regions through a 20 x 18 crossbar of credited
crosspoint buffers, links tracks, clusters and muons into particle-flow
candidates and weights the neutrals for pile-up. It sends the 16 highest
weighted-pT candidates per region on six output streams, 300 cycles after the
event's first input word, and never stalls its links. An object lane on each
output lane finds up to 16 seeded-cone jets and builds up to 8 hadronic taus
in the candidates of every event as they leave. The taus leave on a tau
stream 370 cycles after the event's grid point, and the jets on a jet stream
440 cycles after it.

```
  6 input lanes x 21 links (s_axis)
              |
   +----------v---------+
   | brm_tm_distributor |  grid lock per slot, lane steering, event starts
   +----------+---------+
              |  one event every 60 cycles per instance
   +----------v------------------------------------------------------+
   | brm_instance (x6)                                               |
   |  brm_link_rx x20, brm_vtx_rx --> brm_regionizer --------------+ |
   |  brm_event_seq (T0, windows,     filters, ingress queues,     | |
   |  contexts, stage strobes)        20x18 crosspoints + credits, | |
   |  brm_inst_regs (shadow and       concentrators, truncating    | |
   |  active configuration, counters) stores (3 banks)             | |
   |  brm_spy (64-row capture and playback of the 21 links)        | |
   |                                                               v |
   |  brm_region_pipe x6: load and vertex association, linker        |
   |  (32 lanes), PF builder, pile-up weights (24 lanes), sorter,    |
   |  packer --> 6 streams x 48 beats                                |
   +----------+------------------------------------------------------+
              |
   +----------v---------+          +---------+
   | brm_tm_collector   |          | brm_csr | <-- APB4, irq
   +----------+---------+          +----^----+
              |                         | jet and tau overflow
  6 output lanes x 6 streams (m_axis, no TREADY)
              |                         |
   +----------v-------------------------+------------------------+
   | brm_object_lane (x6): capture (two banks of 288 candidates  |
   | with type and charge)                                       |
   |  jets: cone (288 lanes, 18 region heads, 16 steps of 3      |
   |        cycles), sum (6 lanes), out (reciprocal, axis, word) |
   |  taus: cone (144 lanes on two halves, own free bits, 8      |
   |        steps of 6 cycles), sum (reduction trees), out       |
   +----------+---------------------------------+----------------+
              |                                 |
  6 jet streams x 16 beats per event   6 tau streams x 8 beats per event
  (m_axis_jet, no TREADY)              (m_axis_tau, no TREADY)
```

## Features

- Full-size instances with 12 track, 6 calorimeter and 2 muon links, 18
  regions, caps of 24 tracks, 16 clusters and 4 muons per region, and six
  region pipelines.
- Link receivers with CRC-32, framing, event-id and window checks. An error
  flags the event, which still leaves at the fixed latency as null words.
- Regionizer after the knockout switch (filter, concentrator, shared buffer)
  with 4-deep crosspoint buffers and credit backpressure, a halo of 57 units
  with phi wrap, and truncation by pT with drop counts. Objects that arrive
  after a force-close are counted with the truncated ones.
- Vertex association by a dz cut per eta bin, a linker with 32 distance
  lanes, and a particle-flow builder with an E/p window and a programmable
  residual threshold table.
- Pile-up weight engine in the PUPPI style, with 24 distance lanes per
  pipeline, a reciprocal and a log from interpolated constant tables, and a
  programmable weight table per eta band. Pile-up charged candidates get
  weight 0.
- Bitonic top-16 sorter on core candidates only, and a packer that matches
  each region to its event by epoch, context and slot.
- Distributor with a 60-cycle grid per slot, event-id sequence and relock,
  and a collector that puts flagged null events in place of missing ones at
  the fixed latency.
- APB4 control with shadow configuration and configuration epochs, so that
  every event sees one configuration, and saturating counters.
- Seeded-cone jet finder on every output lane. Each lane takes the 288
  candidates of an event as they leave the chip, seeds from the region heads
  (ties to the lower region), tests 288 candidates per step against the cone
  with the phi wrap, and sends 16 jets with pT, a pT-weighted axis from a
  reciprocal table, the constituent count and a saturation bit. An overflow
  bit and counter report seeds left after the 16th jet, and flagged,
  substituted and cut-short events give null jets. JET_SEED and JET_CONE are
  part of the shadowed configuration, so every event uses those of its epoch.
- Hadronic tau builder in the same lanes. Each lane seeds from the highest
  free charged candidate (ties to the lower region), takes the charged
  candidates in a signal cone as prongs and the photons in an eta-phi strip,
  sums the isolation of charged hadrons, electrons and muons in an
  isolation cone, and sends 8 taus with pT, axis, decay mode, prong count,
  charge, isolation sum and an exact isolation decision on the full sums. A
  candidate can be in one jet and in one tau. An overflow bit and counter
  report seeds left after the 8th tau, and flagged, substituted and
  cut-short events give null taus. TAU_SEED, TAU_CONE, TAU_STRIP and
  TAU_ISO_REL are part of the shadowed configuration.
- Spy and playback memory per instance on six `fakeram7_64x256` macros. It
  captures the 21 links of one event window and plays it back in place of the
  next N live events, with the live id and the playback flag in TUSER. It
  counts the live words it discards, and software can read and write the
  memory while it is idle.

## Documents

| Document | File | Contents |
|---|---|---|
| Broome-PFC interface | `doc/interface.rst` | Ports, word formats, timing, resets and registers |
| Broome-PFC specification | `doc/spec.rst` | The design, unit by unit |
| Design review | `doc/design_review.rst` | Faults found in review and how each is covered |
| Test plan | `doc/testplan.rst` | Features against tests and cover points, coverage targets, formal proofs |
| Verification flow | `doc/verification.rst` | How CI, the builds, coverage, the accuracy runs, the mutants and the proofs run |
| Timing and layout | `doc/timing.rst` | Synthesis, full-size synthesis, gate-level runs and layout |
| Register header | `sw/brm_regs.h` | Register addresses and fields for software |

The constant tables of the weight engine are in `rtl/brm_pu_tables.vh`,
written by `rtl/brm_pu_tables.py`, and the reciprocal table of the jet axis is
in `rtl/brm_jet_recip.vh`, written by `rtl/brm_jet_recip.py`.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
eqy, GNU make, ccache and Python 3 with NumPy. Layout and the gate-level runs also
need OpenROAD-flow-scripts with ASAP7 (`FLOW_HOME`) and Icarus Verilog. CI
runs `.ci/run` on a clean clone, which installs what is missing and then runs

```
make -k JOBS=$(nproc) lint test coverage elab formal
```

A single test builds only what it needs, for example `make test-inst_corner`.

| Target | Runs | In CI |
|---|---|---|
| `make lint` | Verilator and slang on `brm_top` and `brm_instance`, the bound checkers in slang, and the register header check | yes |
| `make test` | Every unit testbench of `dv/unit` and every test of `dv/top_tests.txt` | yes |
| `make coverage` | Line, branch and cover point coverage of the `make test` runs | yes |
| `make elab` | Yosys on the whole chip, for latches, loops, undriven and multiply driven nets | yes |
| `make formal` | The SymbiYosys proofs of `dv/formal` | yes |
| `make mutants` | The unit-level faults of `dv/mutants/mutants.tsv`, each against its unit test, and the eqy proofs of the equivalent ones | no |
| `make mutants-top` | The faults on `brm_instance` and `brm_top`, each against its instance or chip test | no |
| `make soak` | Longer instance and chip random runs on other seeds | no |
| `make synth` | ASAP7 synthesis and timing of each unit at 2.5 ns | no |
| `make synth-full` | Full-size synthesis of `brm_top` with its hierarchy kept, and its timing | no |
| `make gate` (`gate-pipe`, `gate-regionizer`) | The instance test with a netlist in place of part of the RTL | no |
| `make gate-units` | The distributor, collector, register block and object lane unit tests on their netlists | no |
| `make xstart`, `make xstart-pipe` | Start from X of netlists in Icarus | no |
| `make pnr` | ASAP7 place and route of the units of `syn/pnr_units.txt` at both corners | no |

## Measured results

This tree is release 1.1 with the hadronic tau builder added: the jet lane
became the object lane, and its capture banks gained the candidates' type
and charge. Release 1.1 is release 1.0 with the seeded-cone jet finder, its
formal proof, the APB transfer rules of the interface and the hold of a
transfer behind a spy answer that `s_apb_presetn` abandoned. The rows of
`make test` and `make formal` come from one `.ci/run` of this tree on eight
cores, in which every test passed but `chip_irq_rst_short`, which stopped on an
assertion of the tau cone checker that was too strict in the cycle after a
one-cycle `rst_n`. With the checker corrected it passes (43 events, tau
latency 370 on every event), but the coverage report of that run was not
made. The coverage row is that of
the tree of the jet finder, and each other row names the tree it was
measured on. The layout and gate-level figures of the
jet finder were not completed (see Known issues).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, grid point to 48th beat at the chip ports | exactly 300 cycles from an event's first input word to its last output word, the same for every event, including errored and capped ones | 300 for every event of the 18 chip test runs (43 to 1,712 events per run), errored, substituted and played events included. Capped events are checked at the instance ports (`inst_one_region`) | `make test` (`chip_*`) |
| Latency at the instance ports | 300 - 3 - 2 = 295 | 295 for every event | `make test` (`inst_*`, `accuracy_*`) |
| Throughput per instance | over 3,000 consecutive random events at full link occupancy, one event every 60 cycles, no stalls and no loss other than counted truncation | 3,200 consecutive events at full link occupancy, one every 60 cycles, every beat matched | `make test` (`inst_random`) |
| Chip throughput | a new event every 25 ns (10 cycles) | 360 events on six lanes, in order per lane | `make test` (`chip_random`) |
| Jet latency, grid point to the 16th jet beat | the same for every event and no later than 480 cycles (Broome-PFC specification, Jet lane) | 440 for each of the 11,248 jet events of the 18 chip test runs, and jet beat 0 exactly 172 cycles after candidate beat 0 for each of the 3,447 events of the lane test | `make test` (`chip_*`, `object_lane`) |
| Jet lane throughput | one event every 60 cycles and at every longer spacing, no stall and no event lost | 3,200 consecutive events at 60-cycle spacing (1,787 with 14 or more seeds) and 184 at spacings of 60 to 200 cycles, with one event alone after a pause and a 61-cycle gap, every jet word matched | `make test` (`object_lane`) |
| Jets agreeing with a double-precision NumPy seeded-cone model | every jet's constituents and pT equal, and the axis within one unit of eta and phi for 99 % of jets above 20 GeV | count and pT equal on all 21,295 jets of 2,000 events and axis within one unit for 100.00 % of 14,286 jets above 20 GeV, and count and pT equal and axis within one unit for every one of the 2,224 jets above 20 GeV of 400 events at JET_SEED 2560 and JET_CONE 4728 | `make test` (`jet_accuracy`, `jet_accuracy_alt`) |
| Jet step | at most three cycles at 2.5 ns | three cycles, slack 429.4 ps on `brm_jet_cone` | `make synth` |
| Cells per jet lane | under 250,000 (Broome-PFC specification, Object lane) | 453,266 for the jet units with the object capture: `brm_object_capture` 136,741 (with the type, charge and tau configuration of every bank, timed on this tree), `brm_jet_cone` 206,815, `brm_jet_sum` 84,491, `brm_jet_out` 25,219 (timed on the tree of the jet finder). Missed, see Known issues | `make synth` |
| Tau latency, grid point to the 8th tau beat | the same for every event, before the next event's record copy and before the last jet beat (Broome-PFC specification, Object lane) | 370 for every event of `chip_random` (360 events), `chip_jet` (586) and `chip_tau` (589, nine tau configurations with COMMIT during traffic, `rst_n` during tau beats, a soft reset and the cut-short event of review finding J4), with tau beat `t` at grid point + 363 + `t`, and in the lane test tau beat `t` exactly 110 + `t` cycles after candidate beat 0 for every event. Every `chip_*` test checks it | `make test` (`chip_*`, `object_lane`) |
| Tau lane throughput | one event every 60 cycles and at every longer spacing, no stall and no event lost | 3,000 consecutive random events at 60-cycle spacing (366 of them with 8 seeds each placed differently from the event before) and 184 at spacings of 60 to 200 cycles, in 3,299 events of four parts with 26,352 tau beats and 52,639 jet beats checked against the bit-exact model | `make test` (`object_lane`) |
| Taus agreeing with a double-precision NumPy model with cones in radians | decay mode and prong count equal for 99 % of taus above 20 GeV, pT within 1 % and the isolation decision equal for 99 % (Broome-PFC specification, Tau builder) | 100 % in all three figures on 1,003 taus above 20 GeV of 400 events at the default configuration and on 1,043 at TAU_SEED 2560, TAU_SIGNAL 1200, TAU_ISO 4728, TAU_STRIP 8 by 30 and TAU_ISO_REL 96, with the word's pT read at the middle of its 0.25 GeV step. Read at the foot of the step, 95.91 % and 96.74 % are within 1 % (Verification flow, Accuracy runs) | `make test` (`tau_accuracy`, `tau_accuracy_alt`) |
| Tau step | at most six cycles at 2.5 ns, every bank read inside the frozen window | six cycles, slack 468.2 ps on `brm_tau_cone` (the 18-way maximum), the last bank reads in `J + 94` and `J + 97` against the window's end at `J + 98` | `make synth` |
| Cells of the tau units per lane | under 250,000 (Broome-PFC specification, Object lane) | 208,638: `brm_tau_cone` 132,628, `brm_tau_sum` 69,921 (slack 979 ps), `brm_tau_out` 6,089 (slack 1,038 ps) | `make synth` |
| Neutrals above 2 GeV with weighted pT within 3 % of a double-precision NumPy model | 99 % | 99.89 % of 41,991 at 20 pile-up vertices, 99.82 % of 102,095 at 120 (every link at its limit) | `make test` (`accuracy_low`, `accuracy_high`) |
| Track-cluster link decisions agreeing with that model | 99.5 % of tracks | 100.00 % of 134,089 and of 421,398 tracks | `make test` (`accuracy_low`, `accuracy_high`) |
| Regionizer, input within the link limits | no object lost before truncation | 13,248 banks of 736 events matched the model, and every region copy of an object was stored or counted as dropped. Every event was complete at its stores by cycle 74, and the schedule closes the regions at cycle 88 (every object in one region, late arrivals, 50 events back to back) | `make test` (`regionizer`) |
| Spy playback | played events leave as the model predicts from the captured input | every beat of 6 played events per run matched, the next live event unflagged, SPY_DISCARDED as counted | `make test` (`chip_spy`, `chip_spy_reset`, `spy`) |
| Formal proofs (ordering, ownership, nothing lost or duplicated, progress, credits) | proofs at small sizes, and credits never negative or above the depth | 36 tasks of 8 harnesses proved unbounded. The jet cone harness (13 tasks, 12 candidates in 3 regions, 4 jet steps, k-induction of depth 4) was run on this tree and proves that a candidate joins at most one jet, that every constituent lies inside its jet's cone, that a candidate at or above JET_SEED left after the last step sets the overflow bit and nothing else does, and that the steps end at their fixed cycle. Three deliberate test bugs on copies of `brm_jet_cone` failed it. All 36 tasks passed in the CI run of this tree. Every property is also concurrent SVA in a bound checker (Test plan, Formal proofs) | `make formal` |
| Line and branch coverage of the RTL | 90 % of each, every exclusion with a reason, and the test plan's cover points | On the tree of the jet finder: lines 99.8 % (827 of 829 points), branches 99.5 % (1,450 of 1,458), 77 points excluded, `brm_instance.v` 2 of 2 branches, all 99 cover points hit. Not measured on this tree, because the one CI run of this tree stopped before its coverage report | `make coverage` |
| Mutants killed | 30 one-line RTL faults, half in control logic, each killed by its test or proved equivalent by eqy or mcy, at most two waived | 88 rows (ids 1 to 70 and 79 to 102, six retired with their lines). The 8 rows of the tau units (95 to 102), drawn by `dv/mutants/draw.sh` once their unit tests passed, were run on this tree: 7 killed by `tau_cone` and `tau_sumout`, and row 95 waived, because the reset value it changes is never read (`dv/mutants/waivers.txt`). Of the 76 earlier unit-level rows, 71 killed and rows 13, 32, 40, 54 and 81 proved equivalent with eqy (`dv/mutants/equiv.sh`), the 8 rows of the jet units (87 to 94) all killed by `object_lane`, on the tree of the jet finder. Of the 4 rows on `brm_instance` and `brm_top`, 83 killed by `inst_errors`, 85 and 86 by `chip_reset`, and 84 waived as equivalent by reasoning (`dv/mutants/waivers.txt`). On this tree `make mutants-top` ran row 83, killed by `inst_errors`; rows 84 to 86 did not complete, and their last results are from the tree before the collector lanes (Verification flow, Mutants). | `make mutants`, `make mutants-top` |
| Post-synthesis setup slack at 2.5 ns, slow corner, per unit | non-negative | no negative slack on any of the 52 units. The 45 units of release 1.0 were timed on that tree, worst 314.6 ps (`brm_concentrator`, port to port), and the four jet units and `brm_inst_regs` on the tree of the jet finder, worst 429.4 ps (`brm_jet_cone`). On release 1.1 `brm_csr` has 2,932 cells and 1511.9 ps. On this tree the three tau units and the changed `brm_object_capture`, `brm_inst_regs` and `brm_csr` were timed, worst 468.2 ps (`brm_tau_cone`), and `brm_csr` has 4,105 cells and 1484.0 ps (Timing and layout, Results) | `make synth` |
| Full-size synthesis of `brm_top`, hierarchy kept | the full-size design synthesized and timed | On this tree the instance part (5,789 s) and the regionizer part (4,620 s) finished, and the top part with the six jet lanes had not finished after about 2.7 hours on a shared machine, so this tree has no chip netlist, cell count or timing from `make synth-full`. The figures of release 1.0, without the jet lanes: 29,768,085 cells for the chip and 4,938,537 per instance (586,967 flops), slow-corner slack 858.5 ps for the whole instance as one netlist and for the regionizer alone, 991.0 ps for the rest of the instance, 957.1 ps for the distributor, 1570.5 ps for the collector and 1573.6 ps for the CSR block (Timing and layout, Full-size synthesis) | `make synth-full` |
| Gate-level test of the netlist | the synthesized netlist passes one top-level test | On this tree, `inst_random` (300 events at full link occupancy, seed 1) passes with the regionizer netlist of this tree's `make synth-full` (2,078,042 cells) in place of its RTL, every word matched and latency 295 for every event. The region pipeline run, the `inst_muon` run and `make gate-units`, jet lane included, were not repeated on this tree: the pipeline netlist comes from the instance part, which finished, but its build did not fit beside the other runs, and the chip-level units need the top part, which did not finish. Their last results: `inst_random` with the netlist of region pipeline 0 (450,308 cells) on the tree before the collector lanes, and the `tm_collector`, `tm_distributor` and `csr` unit tests on their netlists of release 1.0 (33,588, 101,622 and 1,638 cells), the last without its chip counter preload (Timing and layout, Gate-level results) | `make gate` (`gate-pipe` and `gate-regionizer`), `make gate-units` |
| Start from X in Icarus | the netlist leaves reset with every control output known | pass on all four benches on the release 1.0 tree, with 3,984 control bits of the instance units, 18 of one region pipeline, 28 in every cycle and 123 at each of 3 reports of the regionizer at 3 of its 18 regions, and 865 of the distributor, collector and CSR known (Timing and layout, Start from X). The jet lane bench of `make xstart` was run on the lane's RTL only, where it passes and a copy without reset fails at all 181 samples. No netlist was run from X on this tree | `make xstart` |
| Layout at 2.5 ns, both corners | every net routed, no router DRC violation, no negative setup or hold slack, with separate minimum and maximum delays on all ports, for every unit of `syn/pnr_units.txt` | 31 of 31 units of release 1.0 pass (Timing and layout, Place and route, Results), worst setup 115.1 ps (`brm_concentrator`, slow corner), worst hold 10.8 ps (`brm_tm_lane`, fast corner). The jet units (`brm_jet_out` whole, `brm_object_capture.small`, `brm_jet_cone.small`, `brm_jet_sum.small`) were placed, clock-tree synthesized and globally routed with positive setup slack at the slow corner (770.4, 889.5, 816.4 and 1157.5 ps), but their detailed routing did not finish on this tree. Missed, see Known issues | `make pnr` |
| CI time, whole `.ci/run` of a clean clone | aims at half an hour | On the tree of the jet finder, 21.2 minutes and 137.9 CPU-minutes on eight cores, and 63.9 minutes and 126.1 CPU-minutes on two cores (`taskset -c 0-1`), both passing. This tree was run once on eight cores of a machine shared with other runs, and not on two cores (Known issues, Verification flow, Run time) | `.ci/run` |

`make pnr` lays out units up to 40,000 cells whole. The larger ones are
covered through their sub-units or at reduced size: `brm_region_out` by its
`.clu` and `.mu` variants, `brm_crosspoint`, `brm_concentrator` and
`brm_trunc_store`, `brm_linker` by `brm_link_lane` and `brm_min_tree`,
`brm_pu_weight` by `brm_pu_lane`, `brm_pu_sum`, `brm_pu_back` and
`brm_pu_normalize`, `brm_sorter` by `brm_sort_layer`, `brm_inst_regs` by
`brm_counter`, `brm_tm_distributor` by `brm_tm_lane`, `brm_tm_slot` and
`brm_tm_pulses`, `brm_tm_collector` (whose ports set a die too large for
the detailed router) by `brm_tm_collect_lane` and `brm_tm_pulses`,
`brm_pf_builder` by `brm_pf_builder.small` (4 tracks and
4 clusters), and `brm_spy` by `brm_spy.small` (5 links on two macros).
`brm_strobe_copy.pipe`, the widest strobe copy, stands for the others.

The table of every unit, with its cells, core area, utilization, setup and
hold at both corners, routed nets and DRC count, is in Timing and layout
(Place and route, Results). `brm_trunc_store`, `brm_region_out.mu`,
`brm_region_out.clu`, `brm_tm_collect_lane` and `brm_pipe_load` were laid
out on the release 1.0 tree. The RTL of every other unit had changed by then
since its layout only in comments, local names and the declaration of a
function as automatic. The jet units have not been laid out, and
`brm_counter`, which stands for `brm_inst_regs`, is unchanged.

## Known issues

The tree has every feature of the requirements, the seeded-cone jet finder and the hadronic tau builder included, except three items of their later work: missing transverse momentum and scalar sums, the displaced-muon path and track timing in vertex association. Each line below is a missed or unmeasured target, a
check that does not run, or a known weakness. None of them corrupts data or
hangs the block.

| Item | Reason |
|---|---|
| The jet units of an object lane have 453,266 cells, over their budget of 250,000 | The two candidate banks hold 27,253 flops, and with no enable flop in ASAP7 each carries a hold multiplexer (136,741 cells for `brm_object_capture`, which now also holds the type, charge and tau configuration). Each of the 288 cone lanes holds two differences, the phi wrap, two 8-bit squares and the cone compare, about 700 cells a lane, even with the squares summed as symmetric partial products in one carry-save tree (206,815 cells for `brm_jet_cone`). Clock gating of the banks or fewer cone lanes on more cycles per step would be needed to come under the budget (Timing and layout, Results). |
| The tau builder has not been laid out, run at gate level or proved formally | The tau units were synthesized and timed unit by unit (`make synth`) and are checked in simulation by their bound checkers (`brm_tau_cone_chk`, `brm_tau_sum_chk`, `brm_tau_out_chk`, `brm_object_lane_chk`). They are not in `syn/pnr_units.txt`, `make formal` has no tau harness, and no tau netlist has run in `make gate-units` or `make xstart`. |
| The object lane test runs about twice as long as before | The lane now simulates the 144 tau cone lanes beside the 288 jet cone lanes, and its random part was cut from 3,200 to 3,000 events, the figure the object lane needs. Each object-lane mutant stops at its first mismatch (`+stop_on_error`), so only the unit test itself pays the full run. |
| The jet finder has not been laid out or run at gate level | `make pnr` placed, clock-tree synthesized and globally routed `brm_jet_out` (25,219 cells) and the reduced-size `brm_object_capture.small` (11,459), `brm_jet_cone.small` (19,926) and `brm_jet_sum.small` (18,428) with positive setup and hold slack at both corners after global routing, but detailed routing, which needed 4 to 5 GB per unit, was stopped after about 2.5 hours, part of it by the memory of the shared build machine. No unit has a routed layout or sign-off figures. `make synth-full` did not finish its top part, so the jet lane has no full-size netlist, and `make gate-units` and `make xstart` have not run the jet lane at gate level. Its gate-level bench and start-from-X bench are in place, and the start-from-X bench passes on the lane's RTL. |
| The eta clamp of the jet axis cannot be reached from the lane's inputs | The axis is the seed's eta plus a pT-weighted mean offset of 11-bit eta values, and the reciprocal table errs by less than a quarter unit on the largest offset, so the rounded axis stays within -1024 to 1023. The clamp stays because the jet word defines it, and no test of the project reaches it. The `object_lane` test reaches the saturated bit through the pT clamp. |
| The start from X covers the instance in pieces | The whole instance and the whole regionizer need more memory in Icarus than we allow a run, so `make xstart` runs the sequencer, spy, instance registers and two receivers whole, one of the six region pipelines, and the regionizer at 3 of its 18 regions (Timing and layout, Start from X). The other five pipelines, the muon receiver variant, the other 18 object receivers and the instance's own level have not been run from X at gate level. |
| The instance test has run at gate level on two parts of the instance only | `make gate` runs it with the regionizer netlist and with the netlist of region pipeline 0, each with the rest of the instance in RTL. The other five region pipelines, the receivers, sequencer, spy and registers have not run it at gate level, and neither has the whole instance netlist. |
| The mutant rows of `brm_instance` and `brm_top` run outside CI | Each needs an instance or chip build, so `make mutants-top` runs them and `make mutants` does not. On this tree row 83 was killed by `inst_errors`. The builds of rows 84 and 85 were stopped by the memory of the shared machine and row 86 was not run, so their last results are those of the tree before the collector lanes. |
| `make synth-full` times the whole instance only on request | The whole instance needs about 17 GB in OpenSTA, over the 10 GB that the target allows by default, so the report prints a `SKIP` line for it. It was timed on the release 1.0 tree with `SYNTH_FULL_STA=brm_instance` and `SYNTH_FULL_MEMORY_GB=20` (Timing and layout, Whole instance). |
| The gate-level run of the register block skips chip counter saturation | The `csr` test preloads two chip counters through `count_reg` of the RTL, which synthesis renames, so `make gate-units` skips that step and its check and prints a `SKIP` line. Saturation is tested in the RTL run of the same test. |
| `.ci/run` takes more than half an hour on two cores | It took 63.9 minutes on two cores on the tree of the jet finder, well inside the 120-minute limit of a landing. Most of the time goes into the top-level test runs, the instance and chip testbench builds and the mutants (Verification flow, Run time). |
| Not every figure was measured again on this tree | `make synth` timed only the units whose RTL changed since their last run (`brm_csr`, `brm_inst_regs`, `brm_object_capture` and the three tau units), and the other units keep the figures of the trees named in their rows. `make synth-full`, `make gate` apart from `gate-regionizer`, `make gate-units`, `make xstart`, `make pnr` and `make mutants-top` apart from row 83 were not completed on release 1.1 or on this tree, as their rows say. The two-core time of `.ci/run` was not measured on release 1.1 or on this tree: a two-core run of release 1.1 was stopped when the memory of the shared build machine ran out during its chip testbench build, and this tree was run on eight cores only. |
| The tau pT agreement reads the word at the middle of its step | The tau word truncates pT to 0.25 GeV, 1.25 % of a 20 GeV tau, so the accuracy test compares the middle of the word's step with the NumPy pT. Read at the foot of the step, 95.91 % and 96.74 % of the taus above 20 GeV are within 1 %, below the 99 % of the target. |
| The mutant runner can count a row as killed when its build folder is not the default | `dv/mutants/run_mutants.sh` builds each copy under `build`, while the test runner reads `BUILD` from the environment, so with another `BUILD` the test finds no testbench and the row counts as killed. CI uses the default folder. A run with another folder must set `TB_BUILD` and `CHIP_BUILD` as well (Verification flow, Mutants). |
| The jet cone proof does not show that every candidate in the cone joins | The proof shows that a candidate joins at most one jet and that every constituent lies inside its jet's cone. A free candidate inside the cone that fails to join is caught only by the model in the `object_lane` test and the chip tests. |
| Formal proofs run at reduced sizes | The truncating store and the regionizer slice are proved at small sizes (Test plan, Formal proofs), because larger sizes did not finish within the time we allow `make formal`. That an object leaves its crosspoint before its close marker is checked in simulation only. |
| The truncating store keeps at most three owed force-closes | The link receivers cap every link at its object limit, and with that input the regionizer completes every event by cycle 74, before its close at 87, so no force-close happens at all. The store proof assumes at most two owed closes, and a bound checker asserts that the counter never saturates. |
| The instance reset is random for the first cycle after power-up | Every unit of an instance registers its own copy of the reset, so before the first clock edge a unit can run for one cycle from its random state. The collector is in reset then, so nothing leaves the chip, and the instance and chip testbenches turn their assertions on only after the reset has reached every unit. |
| A playback into an event that starts after its grid point is tested only at unit level | An event starts late only when the earliest header of its lane is missing, and the chip spy tests play back only into events that start on their grid point. The spy unit test plays one window into starts at every offset from 0 to 7. |
| `brm_spy` keeps rows 1 to 7 in 9,702 flops per instance | A playback into a late start must send row `n` in the start cycle, before the macro could be read. Predicting the start from the previous grid point would cost almost nothing but loses the row of the first event after a reset. |
| A vertex word that arrives before a late event start is dropped | This happens only when the earliest header is missing, and that event is flagged and leaves as null words anyway. |
| Area | `brm_pu_weight` is the largest unit, with 24 lanes that each hold a 16 x 17 multiply, two squares and two normalizers. The ingress queues hold about 64,000 flops per instance, because each entry carries its region mask and core region. |
| The concentrator has a combinational path from the crosspoint heads through the round-robin pick to the crosspoint pops | It closes inside `brm_region_out` after synthesis (Timing and layout, Worst paths), but `brm_region_out` has not been laid out at full size. |
| A gate-level run of one test does not see every bit of every object | A muon's pT reaches the outputs only through the cap of four muons per region, and in `inst_random` the muons at the cap seldom differ by a single pT count. A swap of the two lowest pT bits of the first muon at the muon store therefore passes `inst_random`, in RTL and at gate level. `inst_muon` makes those bits decide the cap and catches the swap in RTL and in `make gate-regionizer GATE_TEST=inst_muon` on the regionizer netlist of the tree before the store's bundle register (Timing and layout, Gate-level results). Other bits that reach the outputs only in rare cases can still go unseen by a gate-level run of one test. |
| The chip model does not follow a `rst_n` release inside a header window, nor DISCARDED after `rst_n` | `chip_irq_rst` places `rst_n` edges next to FLAGGED and TM_ERRORS landings, but a release next to a FLAGGED landing only one cycle before it, because a release inside a header window leaves headers that the chip model does not follow. DISCARDED after `rst_n` is not modelled. ORDER_ERRORS can only be raised by forcing instance outputs inside `brm_top` (`chip_order_errors`), since no stimulus at the chip ports makes an instance send out of order. |
