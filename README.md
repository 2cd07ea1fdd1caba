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

Word formats, timing and registers are in `doc/interface.rst`, the design in
`doc/spec.rst`, the review findings in `doc/design_review.rst` and the
synthesis flow in `doc/timing.rst`. Software uses `sw/brm_regs.h`. The
constant tables of the weight engine and the default weight tables are in
`rtl/brm_pu_tables.vh`, written by `rtl/brm_pu_tables.py`.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
GNU make and Python 3 with NumPy. CI runs `.ci/run`, which installs what is
missing and then runs:

```
make -k JOBS=$(nproc) lint test elab formal mutants
```

Every build and every test run is a make job, so `JOBS` (or `-j`) bounds the
whole load, and the C++ compiles of the testbenches take their slots from the
same jobserver. The default is two jobs. One target of a single test, such as
`make test-inst_corner` or `make test-regionizer`, builds only what it needs.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Weverything` on `brm_top` and `brm_instance` |
| `make test` | Every unit testbench in `dv/unit` and every test in `dv/top_tests.txt` |
| `make elab` | Yosys reads the whole chip and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proof of the crosspoint credit invariant at 2 links x 2 regions |
| `make mutants` | Applies each fault of `dv/mutants/mutants.tsv` to a copy and runs its unit test, and proves the rows of `dv/mutants/equivalent.txt` equivalent |
| `make soak` | Longer instance and chip random runs on other seeds (outside CI) |
| `make synth` | ASAP7 synthesis and timing of single units at 2.5 ns (outside CI) |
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

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, grid point to 48th beat at the chip ports | exactly 300 | 300 for every event (360 to 447 events per mode) | `make test` (`chip_random`, `chip_config`, `chip_errors`, `chip_reset`) |
| Latency at the instance ports | 300 - 3 - 2 = 295 | 295 for every event | `make test` (`inst_*`, `accuracy_*`) |
| Throughput per instance | over 3,000 consecutive events, one every 60 cycles | 3,200 consecutive events at full link occupancy, one every 60 cycles, every beat of every stream matched, weights in place | `make test` (`inst_random`) |
| Chip throughput | one event every 10 cycles | 360 events on six lanes, in order per lane | `make test` (`chip_random`) |
| Neutrals above 2 GeV with weighted pT within 3 % of the NumPy model | 99 % | 99.95 % of 41,713 at 20 pile-up vertices, 99.88 % of 101,762 at 120 (every link at its limit) | `make test` (`accuracy_low`, `accuracy_high`) |
| Track-cluster link decisions agreeing with the NumPy model | 99.5 % | 100.00 % of 134,018 and of 421,201 tracks | `make test` (`accuracy_low`, `accuracy_high`) |
| Regionizer, last store write for input within the link limits | at or before cycle 87 | cycle 74 (every object in one region, late arrivals, 50 events back to back) | `make test` (`regionizer`) |
| Crosspoint credits never negative or above depth | proof at small size | proved unbounded (abc pdr) at 2 links x 2 regions | `make formal` |
| Post-synthesis setup slack at 2.5 ns, slow corner | non-negative | no negative slack on the units measured, worst 314.6 ps (`brm_concentrator`), `brm_pu_weight` 510.4 ps, `brm_sorter` 743.2 ps. The full unit list has not finished (see known issues). | `make synth` |
| Layout at 2.5 ns, both corners (every net routed, no router DRC, no negative setup or hold slack) | every unit | 7 of the 11 smallest units pass, worst hold 3.2 ps (`brm_csr`). `brm_vtx_rx`, `brm_link_rx`, `brm_link_rx.mu` and `brm_crosspoint` fail on hold at their registered inputs in clock tree synthesis. The other 17 units of the list have not been run. | `make pnr` |
| Mutants killed | 30 drawn | 37 rows in the table. Rows 13, 32 and 40 are proved equivalent by `dv/mutants/equiv.sh`. A full `make mutants` on this version was stopped after 20 rows: rows 1 to 23 (6, 15 and 17 are retired) were all killed except 13, which survived and is one of the proved rows. | `make mutants` |
| CI time | ten minutes for `make lint test elab`, half an hour for the whole `.ci/run` | not measured end to end (see known issues) | `.ci/run` |

Every miss of the weighted-pT figure is a neutral whose alpha lies within a
few hundredths of the band's median, where its weight is below 0.02 and its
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
| Spy and playback memory is not verified at chip level | `brm_spy` is built and bound to its checker. The chip modes `chip_spy` and `chip_spy_reset` have not yet run to completion, and `brm_spy` has not been synthesized. |
| A playback into an event whose start comes after its grid point loses one row | The row of the start cycle cannot be read in time and is played empty. On the chip lanes the start always falls on the grid point. |
| `make coverage` does not exist | Line and branch coverage has not been measured. |
| `make pnr` fails on hold at registered inputs, and most of its list has not been run | `brm_vtx_rx`, `brm_link_rx`, `brm_link_rx.mu` and `brm_crosspoint` stop in clock tree synthesis when hold repair reaches its buffer cap. The SDC launches inputs at the ideal clock edge with a minimum delay of 0, so it credits none of the clock insertion delay of the driving flop. Units from `brm_min_tree` on have not been run, and `brm_pf_builder` has no reduced size. |
| Full-size synthesis of the whole design has not been run, and `make synth` has not finished its unit list | `brm_trunc_store` and `brm_region_out` ran past the 1800 s limit inside ABC on a loaded machine, and several units were not reached, so the cell roll-up per instance and chip has not been produced. `make synth` also reports `brm_spy` as missing and exits non-zero. |
| `brm_pu_weight` is large, 194,656 cells per pipeline and 36 pipelines on the chip | Most of it is the 24 lanes, each with a 16 x 17 multiply, two squares and two normalizers. Sharing the once-per-region pT squaring would save a few percent. |
| The time of `.ci/run` has not been measured end to end on this version, and it is over the half-hour aim | One run limited to six cores of an eight-core machine, with a second run on the other two, finished lint, elab and formal and both testbench builds in 47 minutes, then spent its job slots on the mutant rebuilds before the tests. The two-core run had finished only lint after 40 minutes and was stopped. Verilator lint of `brm_top` alone takes about 10 CPU-minutes and 5 GB, every mutant rebuilds its unit testbench, and the nested compiles of the testbench builds oversubscribe the job slots. On two cores the whole run will take several times as long. |
| The concentrator has a combinational path from the crosspoint heads through the round-robin pick to the crosspoint pops | It closes after synthesis with 314.6 ps to spare against the port budgets, but it crosses two modules and has not seen wires. `brm_region_out`, which times it inside one netlist, has not finished synthesis. |
| `chip_soft_window` and `chip_reset_first` fail on the SUBSTITUTED counter | The chip reads 5 and 1 more substituted events than the scoreboard counts (0x47 against 0x42, 7 against 6). Every event checked before the counter read matched, including the 10 unflagged events after each soft-reset release. The specification does not say which events around a soft reset the collector counts, and the difference has not been traced to the design or the scoreboard. Listed in `dv/known_failures.txt`. |
| The scoreboards accept a window of cycles for a configuration copy | The specification gives no delay from the COMMIT write to the copy, and does not say which epoch an event starting in the copy cycle takes, so the epoch predicted from the commit rule allows 1 to 5 cycles at chip level and 0 to 3 at instance level. |
| The instance generator always sends the vertex word with its valid bit set | The rule that tags every track primary when the bit is clear is tested only at unit level (`pf_front`). |
| The truncating store keeps at most three owed force-closes | A fourth force-close before the earlier events complete would count late objects against the wrong event's counters. They are still counted. This needs input far outside the link limits, and a bound checker asserts that it never happens. |
| A vertex word that arrives before a late event start is dropped | This happens only when the earliest header is missing, and that event is flagged anyway. |
| The chip testbench binds only the distributor, collector and CSR checkers | The instance tests bind them all. With the instance now a hierarchical block of its own, binding them at chip level again has not been tried. |
| Ingress queues hold about 64,000 flops per instance, over the 48,000 of the storage budget | Each entry also carries the region mask and core region computed at the filter. |
