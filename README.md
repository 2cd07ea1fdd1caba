# Broome-PFC

Broome-PFC is a particle-flow and pile-up correlator for a Level-1 trigger
ASIC. Six correlator instances sit behind a time-multiplex distributor and
collector on one 400 MHz clock. Each instance takes one event every 60 cycles
on 20 object links and a vertex link, sorts the objects into 18 overlapping
eta-phi regions through a 20 x 18 credit-based crosspoint crossbar, links
tracks, clusters and muons into particle-flow candidates, weights the neutrals
for pile-up, and sends the 16 highest weighted-pT candidates per region on six
output streams, exactly 300 cycles after the event's first input word. The
links are never stalled.

This tree is the candidate for release 1.0. It has every feature of the
requirements, but it does not yet pass `make pnr` on every unit (see the known
issues). Every figure below was measured on it unless its row says otherwise.

```
  6 input lanes x 21 links (s_axis)
            |
   +--------v---------+
   | brm_tm_distributor|  grid lock per slot, lane steering, event starts
   +--------+---------+
            | one event every 60 cycles per instance
   +--------v------------------------------------------------------+
   | brm_instance (x6)                                             |
   |  brm_link_rx x20, brm_vtx_rx --> brm_regionizer ------------+ |
   |  brm_event_seq (T0, windows,     filters, ingress queues,   | |
   |  contexts, stage strobes)        20x18 crosspoints + credits,| |
   |  brm_inst_regs (shadow and       concentrators, truncating  | |
   |  active configuration, counters) stores (3 banks)           | |
   |  brm_spy (64-row capture and playback of the 21 links)      | |
   |                                                              v |
   |  brm_region_pipe x6: load and vertex association, linker     |
   |  (32 lanes), PF builder, pile-up weights (24 lanes), sorter, |
   |  packer --> 6 streams x 48 beats                              |
   +--------+------------------------------------------------------+
            |
   +--------v---------+          +---------+
   | brm_tm_collector |          | brm_csr | <-- APB4, irq
   +--------+---------+          +---------+
            |
  6 output lanes x 6 streams (m_axis, no TREADY)
```

## Features

- Full-size instances: 12 track, 6 calorimeter and 2 muon links, 18 regions,
  caps of 24 tracks, 16 clusters and 4 muons per region, six region pipelines.
- Link receivers with CRC-32, framing, event-id and window checks. Errors flag
  the event, which still leaves at the fixed latency as null words.
- Regionizer after the knockout switch (filter, concentrator, shared buffer)
  with 4-deep crosspoint buffers and credit backpressure, halo of 57 units and
  phi wrap, truncation by pT with drop counts. Objects that arrive after a
  force-close are counted with the truncated ones.
- Vertex association by a dz cut per eta bin, linker with 32 distance lanes,
  particle-flow builder with E/p window and a programmable residual threshold
  table.
- Pile-up weight engine in the PUPPI style: 24 distance lanes per pipeline, a
  reciprocal and a log from interpolated constant tables, and a programmable
  weight table per eta band. Pile-up charged candidates get weight 0.
- Bitonic top-16 sorter on core candidates only, and a packer that matches each
  region to its event by epoch, context and slot.
- Distributor with a per-slot 60-cycle grid, event-id sequence and relock,
  collector that substitutes flagged null events at fixed latency.
- APB4 control with shadow configuration and configuration epochs, so every
  event sees one configuration, and saturating counters.
- Spy and playback memory per instance on six `fakeram7_64x256` macros: it
  captures the 21 links of one event window, plays it back in place of the
  next N live events with the live id and the playback flag in TUSER, counts
  the live words it discards, and gives software a read-modify-write window
  into the memory while idle.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, word formats, timing, resets and registers |
| `doc/spec.rst` | The design, unit by unit |
| `doc/design_review.rst` | Faults found in review and how each is covered |
| `doc/testplan.rst` | Features against tests and cover points, coverage, formal proofs |
| `doc/verification.rst` | How CI, the testbenches, the mutants and the proofs run |
| `doc/timing.rst` | Synthesis, full-size synthesis, gate-level runs and layout |
| `sw/brm_regs.h` | Register header for software |

The constant tables of the weight engine are in `rtl/brm_pu_tables.vh`,
written by `rtl/brm_pu_tables.py`.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
GNU make, ccache and Python 3 with NumPy. Layout and the gate-level runs also
need OpenROAD-flow-scripts with ASAP7 (`FLOW_HOME`) and Icarus Verilog. CI
runs `.ci/run`, which installs what is missing and then runs:

```
make -k JOBS=$(nproc) lint test coverage elab formal mutants
```

`JOBS` bounds every build and run of one make, and the default is two. A
single test builds only what it needs, for example `make test-inst_corner`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Weverything` on `brm_top` and `brm_instance` |
| `make test` | Every unit testbench in `dv/unit` and every test in `dv/top_tests.txt`, with coverage built in |
| `make coverage` | Merges the coverage of the `make test` runs and checks lines, branches and cover points |
| `make elab` | Yosys reads the whole chip and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | The SymbiYosys proofs of `dv/formal` |
| `make mutants` | Each fault of `dv/mutants/mutants.tsv` applied to a copy and run against its unit test |
| `make soak` | Longer instance and chip random runs on other seeds (outside CI) |
| `make synth` | ASAP7 synthesis and timing of each unit at 2.5 ns (outside CI) |
| `make synth-full` | Full-size hierarchical synthesis of `brm_top` and its timing (outside CI) |
| `make gate-units`, `make gate`, `make xstart`, `make xstart-pipe` | Gate-level unit and instance tests in Verilator, and the start from X in Icarus (outside CI) |
| `make pnr` | ASAP7 place and route of the units of `syn/pnr_units.txt` at both corners (outside CI) |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, grid point to 48th beat at the chip ports | exactly 300 | 300 for every event of every chip mode (151 to 1,226 events in each of the 11 modes) | `make test` (`chip_*`) |
| Latency at the instance ports | 300 - 3 - 2 = 295 | 295 for every event | `make test` (`inst_*`, `accuracy_*`) |
| Throughput per instance | over 3,000 consecutive events, one every 60 cycles | 3,200 consecutive events at full link occupancy, one every 60 cycles, every beat of every stream matched | `make test` (`inst_random`) |
| Chip throughput | one event every 10 cycles | 360 events on six lanes, in order per lane | `make test` (`chip_random`) |
| Neutrals above 2 GeV with weighted pT within 3 % of the NumPy model | 99 % | 99.89 % of 41,991 at 20 pile-up vertices, 99.82 % of 102,095 at 120 (every link at its limit) | `make test` (`accuracy_low`, `accuracy_high`) |
| Track-cluster link decisions agreeing with the NumPy model | 99.5 % | 100.00 % of 134,089 and of 421,398 tracks | `make test` (`accuracy_low`, `accuracy_high`) |
| Regionizer, last store write for input within the link limits | at or before cycle 87 | cycle 74 (every object in one region, late arrivals, 50 events back to back) | `make test` (`regionizer`) |
| Spy playback | played events leave as the model predicts from the captured input | every beat of 6 played events per run matched, the next live event unflagged, SPY_DISCARDED as counted | `make test` (`chip_spy`, `chip_spy_reset`, `spy`) |
| Formal proofs (ordering, ownership, nothing lost or duplicated, progress) | proofs at small size | 23 tasks of 7 harnesses proved unbounded: crosspoint credits, the regionizer slice (delivery once and order), the concentrator, the truncating store, the configuration epochs, the spy memory port and the collector lanes. Each was shown to fail on a deliberate test bug. | `make formal` |
| Line and branch coverage of the RTL | 90 % of each, every exclusion with a reason, and the test plan's cover points | lines 99.9 % (683 of 684 points) and branches 99.7 % (1,234 of 1,238) over the RTL, with the unit, instance and chip tests merged and 68 points excluded with their reasons. `brm_instance.v` 2 of 2 branches, `brm_top.v` 1 of 1 line. All 83 cover points of the test plan hit. | `make coverage` |
| Mutants killed | 30 drawn | 58 rows in the table (ids 1 to 62, four retired). 54 killed, and rows 13, 32, 40 and 54 proved equivalent by `dv/mutants/equiv.sh`. None waived. | `make mutants` |
| Post-synthesis setup slack at 2.5 ns, slow corner, per unit | non-negative | no negative slack on any of the 35 units, worst 314.6 ps (`brm_concentrator`, port to port), measured before `brm_pf_builder` took its size parameters | `make synth` |
| Full-size synthesis of `brm_top`, hierarchy kept | the chip synthesized and timed | 29,120,730 cells (4,831,021 per instance), 2.5 % above the per-unit roll-up. Slow-corner slack: 739.4 ps for the instance with the regionizer as a black box, 74.4 ps for the regionizer alone (unbuffered `close` fanout, see known issues), 1,071.2 ps distributor, 1,606.4 ps collector, 1,553.5 ps CSR. Longest part 2,956 s, peak 1.9 GB. | `make synth-full` |
| Gate-level test of the netlist | one top-level test | the `tm_distributor` and `tm_collector` unit tests pass on their netlists. The instance test was not run (see known issues). | `make gate-units` |
| Start from X in Icarus | every control output known after reset | the distributor, collector and CSR (865 control bits) and one region pipeline (449,464 cells, 21 control bits) pass. The instance was not run. | `make xstart-pipe`, `make xstart` (which fails on its instance bench, see known issues) |
| Layout at 2.5 ns, both corners (every net routed, no router DRC, no negative setup or hold slack) | every unit of `syn/pnr_units.txt` | 14 of 29 pass, worst hold 16.0 ps (`brm_link_rx`, slow corner). `brm_pf_builder.small` did not finish routing, and 14 units were not run to the end. | `make pnr` |
| CI time, whole `.ci/run` of a clean clone | half an hour, and under 100 minutes on two cores | 187 CPU-minutes (user and system) and 97 minutes on six of the eight cores of a machine shared with other jobs, passing. Measured on this tree before the collector proofs moved from yices to bitwuzla, which takes about 7.5 CPU-minutes off. Not yet measured on two cores on this tree (see known issues). | `.ci/run` |

`make pnr` places and routes units up to 40,000 cells whole. The larger ones
are covered through their sub-units or at reduced size: `brm_region_out` by
its `.clu` and `.mu` variants, `brm_crosspoint`, `brm_concentrator` and
`brm_trunc_store`, `brm_linker` by `brm_link_lane` and `brm_min_tree`,
`brm_pu_weight` by `brm_pu_lane`, `brm_pu_sum`, `brm_pu_back` and
`brm_pu_normalize`, `brm_sorter` by `brm_sort_layer`, `brm_inst_regs` by
`brm_counter`, `brm_tm_distributor` by `brm_tm_lane`, `brm_tm_slot` and
`brm_tm_pulses`, and `brm_pf_builder` by `brm_pf_builder.small` (4 tracks and
4 clusters). The per-unit layout figures are in `doc/timing.rst`.

The rows of `make synth`, `make synth-full`, the gate-level runs and `make pnr`
were measured on the RTL before two changes of this release, the size
parameters of `brm_pf_builder` (its default size is unchanged) and the
collector's count of cut events. `make pnr` had the first of them. Every other
row was measured on this tree.

Every miss of the weighted-pT figure is a neutral whose alpha lies less than
0.13 above the band's median, where its weight is below 0.025 and its
weighted pT is a few LSBs of 1/256 GeV, so the rounding of the output word
alone exceeds 3 %. The model's listing prints each of them.

## Known issues

Each line is a missed or unmeasured target, a check that does not run, or a
known weakness. None of them corrupts data or hangs the block.

| Item | Reason |
|---|---|
| `make pnr` has signed off 14 of the 29 units of its list | The port hold constraints now count from a clock leaf of the unit, and the four units that failed hold before pass. `brm_pf_builder.small` stopped in detailed routing with about 2,700 violations after its first pass, probably at the 4,932 pins around its edge. The 14 units from `brm_concentrator` on in the list were not run to the end. About 30,000 cells route in an hour here, and the list did not fit in the time it was given. |
| The whole instance is not timed as one netlist | OpenSTA ran out of its 10 GB at 10,224 MB. The regionizer is timed alone and the rest of the instance with the regionizer as a black box, so paths between the two are timed only against the port budgets. |
| Regionizer paths with 74.4 ps of slack after synthesis | Every such path starts at the `close` input, whose net reaches 217 pins per store and has no buffer tree before placement. Layout buffers that net. We would register `close` once per region if layout of the regionizer showed a problem, but the regionizer is too large to lay out here whole. |
| The instance netlist has no gate-level test and no start from X | The instance would need about 50 GB in Icarus and hours to build in Verilator. `make xstart` therefore fails on its instance bench. The chip-level units pass their unit tests at gate level, and they and one region pipeline (449,464 cells) leave an all-X start with every control output known. The region pipeline run checks reset only. |
| `brm_instance` and `brm_top` have no mutant rows | Their logic (the spy address decode, the flag OR, the registered instance resets) is reached only by the instance and chip testbenches, and a mutant of either would need one of those builds, about 20 CPU-minutes each. |
| The test plan's top-level column names more cover points than the top-level tests hit | The merged coverage counts a point hit by any test. Run alone, the top-level tests miss 15 points that the plan lists under them (for example `c_tm_slot_unlock` under `chip_errors` and `c_store_force_close` under `inst_one_region`), which their unit tests hit. |
| `.ci/run` needs about 180 CPU-minutes, and its two-core time is not yet measured on this tree | The measured run took 187 CPU-minutes, so two cores need at least 94 minutes. The mutants take 59 of them, 42 for the ten regionizer rows, because a fault in a module with many instances changes most of the regionizer's generated code and every rebuild verilates the whole testbench. The chip and instance testbench builds take 25 and 18, and the chip build spends about eight of its minutes on the testbench module, one coroutine compiled at `-O0`. `make lint test elab` alone takes about 106 CPU-minutes, which is more than its ten-minute aim even on eight cores. |
| Formal proofs run at reduced sizes | The truncating store is proved at a cap of two, two inputs a cycle and 2-bit pT and keys, and the regionizer slice with two-deep crosspoints and ingress queues, each crosspoint as its own task. Larger sizes did not finish within the time we allow `make formal`. That an object leaves its crosspoint before its close marker is checked in simulation only. |
| The truncating store keeps at most three owed force-closes | The link receivers cap every link at its object limit, and with that input the regionizer completes every event by cycle 74, before its close at 87, so no force-close happens at all. The store proof assumes at most two owed closes, and a bound checker asserts that the counter never saturates. |
| The collector compares an instance's event id on beat 0 only | The interface requires TUSER to stay the same over the 48 beats of an event, and the collector proof assumes it. A stream that changed its id later in an event would be passed through. |
| The chip scoreboard adds an event's TRUNC and FLAGGED counts at its last beat | The instance adds TRUNC a few cycles earlier, so a soft reset written up to 4 cycles before a delivered event's beat 47 would make the predicted counters differ. The soft reset modes place their writes clear of that window. `chip_soft_apb_reset` runs on one seed and does not check IRQ_STATUS after the APB reset. |
| The instance reset is random for the first cycle after power-up | `brm_top` registers each instance's reset, so before the first clock edge an instance can run for one cycle from its random state. The collector is in reset then, so nothing leaves the chip, and the chip testbench turns its assertions on after the reset. |
| A playback into an event that starts after its grid point is tested only at unit level | Chip lanes always start an event on its grid point. The spy unit test plays one window into starts at every offset from 0 to 7. |
| `brm_spy` keeps rows 1 to 7 in 9,702 flops per instance | A playback into a late start must send row `n` in the start cycle, before the macro could be read. Predicting the start from the previous grid point would cost almost nothing but loses the row of the first event after a reset. |
| A vertex word that arrives before a late event start is dropped | This happens only when the earliest header is missing, and that event is flagged and leaves as null words anyway. |
| Area | The chip is 29.1 million cells. `brm_pu_weight` is the largest unit, with 24 lanes that each hold a 16 x 17 multiply, two squares and two normalizers, and the ingress queues hold about 64,000 flops per instance because each entry carries its region mask and core region. |
| The concentrator has a combinational path from the crosspoint heads through the round-robin pick to the crosspoint pops | It closes inside `brm_region_out` with 930.6 ps to spare after synthesis, but `brm_region_out` has not been laid out at full size. |
