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

RESULTS_TABLE

The synthesis figures are post-synthesis only, with an ideal clock and no wire
load (see `doc/timing.rst`). Layout has not been run.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a known
weakness.

KNOWN_ISSUES
