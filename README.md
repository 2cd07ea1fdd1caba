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

Word formats, timing and registers are in `doc/interface.rst`, the design in
`doc/spec.rst`, the review findings in `doc/design_review.rst`, the test plan
in `doc/testplan.rst` and the synthesis and layout flows in `doc/timing.rst`. Software uses `sw/brm_regs.h`. The
constant tables of the weight engine and the default weight tables are in
`rtl/brm_pu_tables.vh`, written by `rtl/brm_pu_tables.py`.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
GNU make, ccache and Python 3 with NumPy. CI runs `.ci/run`, which installs what is
missing and then runs:

```
make -k JOBS=$(nproc) lint test elab formal mutants
```

Every build and every test run is a make job, so `JOBS` (or `-j`) bounds the
whole load, and the C++ compiles of the testbenches take their slots from the
same jobserver. The default is two jobs. One target of a single test, such as
`make test-inst_corner` or `make test-regionizer`, builds only what it needs.

Most of the CI time goes into C++ compiles of the verilated testbenches, so
every build of a run shares one ccache folder (`build/ccache`). A mutant
starts only after its unit's own testbench is built, and its copy of the
testbench differs in one or two generated files, so the rest of its compile
comes from the cache. Unit testbenches are compiled without optimization,
because each of them runs for seconds. The Verilator lint of `brm_top` reads
the instance as a module of ports only, written by Yosys from the RTL, because
Verilator would otherwise elaborate each of the six instances on its own and
take six times the instance lint. The instance itself is linted whole.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Weverything` on `brm_top` and `brm_instance` |
| `make test` | Every unit testbench in `dv/unit` and every test in `dv/top_tests.txt` |
| `make elab` | Yosys reads the whole chip and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proof of the crosspoint credit invariant at 2 links x 2 regions |
| `make mutants` | Applies each fault of `dv/mutants/mutants.tsv` to a copy and runs its unit test, and proves the rows of `dv/mutants/equivalent.txt` equivalent |
| `make soak` | Longer instance and chip random runs on other seeds (outside CI) |
| `make synth` | ASAP7 synthesis and timing of single units at 2.5 ns (outside CI) |
| `make coverage` | Line, branch and cover-point coverage of the RTL from the unit testbenches, against 90 % (outside CI) |
| `make pnr` | ASAP7 place and route of single units at 2.5 ns, signed off at the slow and fast corners (outside CI) |

A unit testbench is a folder `dv/unit/NAME` with a `files.f` and a top module
`tb_NAME`, and it is picked up without further changes. A top-level test is a
line of `dv/top_tests.txt` with its name, its runner and the runner's
arguments. The instance and chip testbenches are built once, and every test
line runs from that build. They verilate `brm_instance`, `brm_linker` and
`brm_pf_builder` as hierarchical blocks (`dv/tb/brm_hier.vlt`), so the chip
testbench compiles one instance for all six. `make test` ends with a count of
passed and failed tests. A test with no result, for example because its build
failed, counts as failed unless `dv/known_failures.txt` lists it.

The accuracy tests (`accuracy_low` and `accuracy_high`) run the instance
testbench on 2,000 physics events with a dump of every input object and of the
weight engine's and linker's results, taken by a bound monitor, and then the
double-precision model `dv/models/brm_pf_model.py` on that dump. The dump is
written into the build folder.

Coverage comes from a second build of every unit testbench with Verilator's
`--coverage-line` and `--coverage-user`, placed in `build/coverage` so that it
never touches the normal builds. Each unit test runs once on the seeds of
`make test`, and `verilator_coverage` merges the data. We drop the instance
path from every point before the merge, so a module counts once however many
testbenches and instances reach it, and a point is covered when any of them hits
it. Verilator's line coverage has one point per block of statements, and its
branch coverage has one point per arm of every `if`, `case` and `?:`.
Continuous assignments and instances carry no points, so a purely structural
file such as `brm_region_pipe.v` shows none. The report gives both figures per
RTL file and in total, and `build/coverage/annotated` holds a copy of each RTL
file with the count of every point listed under its line (so the line numbers
of the copy differ from the source).

Only the unit testbenches feed the figure, so `brm_instance.v` and
`brm_top.v` are not measured. A coverage build of the instance testbench took
about half an hour on a loaded machine, and every run of it crashed in
Verilator's coverage writer at the end of the run (see known issues). The chip
testbench has no coverage build. Coverage is not in CI because its fourteen
extra testbench builds would add about an hour of CPU time to a CI run that is
already over its aim.

Exclusions are listed in `dv/coverage/exclusions.txt`, one a line with the
file, a source line or range, and the reason. The target fails when a unit
test fails or leaves no data, when a line of the data or of the exclusions
cannot be parsed, when an exclusion matches no point, when an RTL file is in no
coverage build or has procedural code but no point, when a cover point is never
hit, or when the builds hold no cover point at all. The report ends with every
cover point of the test plan (`doc/testplan.rst`) and its hit count, summed over
the parameter sets of its checker.

The random and accuracy events of both testbenches clear the vertex valid bit
in one event of sixteen, drawn from the seeded stream, and every track of such
an event must be tagged primary. The summary of the instance testbench and
the model's listing count these events. In the runs of this version they
were 198 of the 3,200 `inst_random` events, 122 of the 2,000 `accuracy_low`
events and 125 of the 2,000 `accuracy_high` events, all checked.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, grid point to 48th beat at the chip ports | exactly 300 | 300 for every event (360 to 447 events per mode) | `make test` (`chip_random`, `chip_config`, `chip_errors`, `chip_reset`) |
| Latency at the instance ports | 300 - 3 - 2 = 295 | 295 for every event | `make test` (`inst_*`, `accuracy_*`) |
| Throughput per instance | over 3,000 consecutive events, one every 60 cycles | 3,200 consecutive events at full link occupancy, one every 60 cycles, every beat of every stream matched, weights in place | `make test` (`inst_random`) |
| Chip throughput | one event every 10 cycles | 360 events on six lanes, in order per lane | `make test` (`chip_random`) |
| Neutrals above 2 GeV with weighted pT within 3 % of the NumPy model | 99 % | 99.89 % of 41,991 at 20 pile-up vertices, 99.82 % of 102,095 at 120 (every link at its limit) | `make test` (`accuracy_low`, `accuracy_high`) |
| Track-cluster link decisions agreeing with the NumPy model | 99.5 % | 100.00 % of 134,089 and of 421,398 tracks | `make test` (`accuracy_low`, `accuracy_high`) |
| Regionizer, last store write for input within the link limits | at or before cycle 87 | cycle 74 (every object in one region, late arrivals, 50 events back to back) | `make test` (`regionizer`) |
| Spy playback | played events leave as the model predicts from the captured input, with the live id and the playback flag | every beat of 6 played events per run matched (counts 1 and 3, a playback stopped early, and an event written over APB), the next live event unflagged, SPY_DISCARDED as counted | `make test` (`chip_spy`, `chip_spy_reset`, `spy`) |
| Crosspoint credits never negative or above depth | proof at small size | proved unbounded (abc pdr) at 2 links x 2 regions | `make formal` |
| Post-synthesis setup slack at 2.5 ns, slow corner | non-negative | no negative slack on any of the 35 units. Worst 314.6 ps (`brm_concentrator`, port to port). Inside `brm_region_out` the crosspoint-to-pop loop has 930.6 ps register to register. `brm_pu_weight` 510.4 ps, `brm_sorter` 743.2 ps, `brm_spy` 871.3 ps with its six macros as black boxes. | `make synth` |
| Cells, from the unit counts | none given | 4,715,336 per instance and 28,413,021 for the chip (each macro counts as one cell) | `make synth` |
| Layout at 2.5 ns, both corners (every net routed, no router DRC, no negative setup or hold slack) | every unit | 7 of the 11 smallest units pass, worst hold 3.2 ps (`brm_csr`). `brm_vtx_rx`, `brm_link_rx`, `brm_link_rx.mu` and `brm_crosspoint` fail on hold at their registered inputs in clock tree synthesis. The other 17 units of the list have not been run. | `make pnr` |
| Mutants killed | 30 drawn | 40 rows in the table (ids 1 to 44, four retired). A clean-clone `.ci/run` killed 37, and the three survivors, rows 13, 32 and 40, are proved equivalent by `dv/mutants/equiv.sh`. | `make mutants` |
| Line and branch coverage of the RTL | 90 % of each, every exclusion with a reason, and the test plan's cover points | The full run has not finished on this version. On the previous version, over the 34 RTL files that the unit testbenches reach, lines were 100.0 % (555 of 555 points) and branches 99.8 % (1,054 of 1,056), with 65 points excluded. The coverage builds of `link_rx`, `event_seq`, `csr`, `inst_regs`, `packer`, `linker` and `pu_weight` were run on their own and hit 41 of the 42 cover points they hold. `c_packer_truncated` is left to the `sorter` test, which had not run. In those runs `brm_link_rx.v` reaches all 32 branch points, and `brm_csr.v` misses 2 of 44. Not met: `brm_instance.v` and `brm_top.v` are not measured. | `make coverage` |
| CI time | ten minutes for `make lint test elab`, half an hour for the whole `.ci/run` | whole `.ci/run` of a clean clone: 25.6 minutes on six cores (148 CPU-minutes), 77.1 minutes on two cores (149 CPU-minutes), both passing. `make lint test elab` alone has not been timed. | `.ci/run` under `taskset` |

Every miss of the weighted-pT figure is a neutral whose alpha lies less than
0.13 above the band's median, where its weight is below 0.025 and its
weighted pT is a few LSBs of 1/256 GeV, so the rounding of the output word
alone exceeds 3 %. The model's listing prints each of them.

The synthesis figures are post-synthesis only, with an ideal clock and no wire
load (see `doc/timing.rst`). `make pnr` places and routes units up to 40,000
cells whole. The larger ones are covered unit by unit through their
sub-units (`brm_linker`, `brm_pu_weight`, `brm_sorter`, `brm_inst_regs`,
`brm_tm_distributor`) or at reduced size (`brm_region_out` as its `.clu` and
`.mu` variants and its sub-units). `brm_pf_builder` has neither and is not
covered.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a known
weakness.

| Item | Reason |
|---|---|
| `make pnr` fails on hold at registered inputs, and most of its list has not been run | `brm_vtx_rx`, `brm_link_rx`, `brm_link_rx.mu` and `brm_crosspoint` stop in clock tree synthesis when hold repair reaches its buffer cap. The SDC launches inputs at the ideal clock edge with a minimum delay of 0, so it credits none of the clock insertion delay of the driving flop. Units from `brm_min_tree` on have not been run, and `brm_pf_builder` has no reduced size. |
| `make coverage` fails its target | `brm_instance.v` and `brm_top.v` are reached only by the instance and chip testbenches, which give no coverage data (one register in `brm_top` and a parameter choice in `brm_instance`). The event counters that the instance testbench prints are not in the coverage data. |
| `brm_csr.v` misses two branch points of the register-bus wait | The unit test never sees an access aborted in `ST_BUS_ISSUE` or an instance answer that takes more than one cycle in `ST_BUS_WAIT`, which SPY_DATA gives. |
| Coverage of the instance testbench cannot be collected | Built with `--coverage-line --coverage-user`, every run of the instance testbench ends in a segmentation fault in `VerilatedCovImp::write` while the data is written. It is the only testbench with hierarchical blocks, which we suspect are the cause. A flat coverage build has not been tried. |
| Full-size synthesis of the whole design has not been run | `make synth` times every unit on its own and adds up the cells. The tops and containers are not synthesized, so their wiring flops are not counted. `brm_tm_collector` changed after the full run and has not been run again. |
| `brm_pu_weight` is large, 194,656 cells per pipeline and 36 pipelines on the chip | Most of it is the 24 lanes, each with a 16 x 17 multiply, two squares and two normalizers. Sharing the once-per-region pT squaring would save a few percent. |
| `make lint test elab` has not been timed on its own and is over the ten-minute aim | The whole `.ci/run` takes 148 CPU-minutes, most of it the C++ compiles of the testbenches (the instance and chip testbenches about 16 CPU-minutes each) and the mutant rebuilds. The runs were made on an eight-core machine, one limited to six cores and one to the other two at the same time, so neither is an eight-core figure. |
| The concentrator has a combinational path from the crosspoint heads through the round-robin pick to the crosspoint pops | It closes inside `brm_region_out` with 930.6 ps to spare register to register after synthesis, but it crosses two modules and has not seen wires. |
| A playback into an event that starts after its grid point is tested only at unit level | Chip lanes always start an event on its grid point. The spy unit test plays one window into starts at every offset from 0 to 7. |
| `brm_spy` keeps rows 1 to 7 in 9,702 flops per instance | A playback into a late start must send row `n` in the start cycle, before the macro could be read. `brm_spy` is 64,068 cells with them and was 14,844 without. Predicting the start from the previous grid point would cost almost nothing but loses the row of the first event after a reset. |
| An event that a soft reset cuts short in its output window is counted by no counter | SUBSTITUTED counts only events sent as nulls from their first beat (see the interface). The cut event's remaining beats are null words with bits 32 and 38 set in TUSER. |
| Release of a soft reset by `s_apb_presetn` is not tested | The interface gives it (SOFT_RESET clears with the APB reset), and no test asserts `s_apb_presetn` while an instance is held in soft reset. |
| The truncating store keeps at most three owed force-closes | A fourth force-close before the earlier events complete would count late objects against the wrong event's counters. They are still counted. This needs input far outside the link limits, and a bound checker asserts that it never happens. |
| A vertex word that arrives before a late event start is dropped | This happens only when the earliest header is missing, and that event is flagged anyway. |
| The chip testbench binds only the distributor, collector, CSR and spy checkers | The instance tests bind them all. With the instance now a hierarchical block of its own, binding them at chip level again has not been tried. |
| Ingress queues hold about 64,000 flops per instance, over the 48,000 of the storage budget | Each entry also carries the region mask and core region computed at the filter. |
