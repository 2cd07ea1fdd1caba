# Broome-PFC

Broome-PFC is a particle-flow and pile-up correlator for a Level-1 trigger
ASIC. Six correlator instances sit behind a time-multiplex distributor and
collector on one 400 MHz clock. Each instance takes one event every 60 cycles
on 20 object links and a vertex link, sorts the objects into 18 overlapping
eta-phi regions through a 20 x 18 credit-based crosspoint crossbar, links
tracks, clusters and muons into particle-flow candidates, and sends the 16
highest weighted-pT candidates per region on six output streams, exactly 300
cycles after the event's first input word. The links are never stalled.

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
   |  brm_region_pipe x6: load, linker (32 lanes), PF builder,     |
   |  weight slot, bitonic sorter, packer --> 6 streams x 48 beats |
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
  phi wrap, truncation by pT with drop counts.
- Linker with 32 distance lanes, particle-flow builder with E/p window and a
  programmable residual threshold table, bitonic top-16 sorter on core
  candidates only.
- Distributor with a per-slot 60-cycle grid, event-id sequence and relock,
  collector that substitutes flagged null events at fixed latency.
- APB4 control with shadow configuration and configuration epochs, so every
  event sees one configuration, and saturating counters.

Word formats, timing and registers are in `doc/interface.rst`, the design in
`doc/spec.rst`, the review findings in `doc/design_review.rst`. Software uses
`sw/brm_regs.h`.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys and
GNU make. The test command is:

```
make lint test elab mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Weverything` on `brm_top` and `brm_instance` |
| `make test` | Every unit testbench in `dv/unit`, then the instance and chip testbenches in `dv/tb` |
| `make elab` | Yosys reads the whole chip and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | Applies each fault of `dv/mutants/mutants.tsv` to a copy and runs its unit test |
| `make formal` | SymbiYosys proof of the crosspoint credit invariant at 2 links x 2 regions |
| `make synth` | ASAP7 synthesis and timing of single units at 2.5 ns (outside CI) |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, grid point to 48th beat at the chip ports | exactly 300 | 300 for every event (360 to 447 events per mode) | `make test` (`chip_random`, `chip_config`, `chip_errors`, `chip_reset`) |
| Latency at the instance ports | 300 - 3 - 2 = 295 | 295 for every event | `make test` (`inst_*`) |
| Throughput per instance | over 3,000 consecutive events, one every 60 cycles | 3,200 consecutive events at full link occupancy, one every 60 cycles, all 153,600 beats per stream matched | `make test` (`inst_random`) |
| Chip throughput | one event every 10 cycles | 360 events on six lanes, in order per lane | `make test` (`chip_random`) |
| Regionizer, last store write for input within the link limits | at or before cycle 87 | cycle 74 (every object in one region, late arrivals, 50 events back to back) | `make test` (`regionizer_smoke`, `regionizer`) |
| Crosspoint credits never negative or above depth | proof at small size | proved unbounded (abc pdr) at 2 links x 2 regions | `make formal` |
| Post-synthesis setup slack at 2.5 ns, slow corner, 12 units | non-negative | worst 314.6 ps (`brm_concentrator`), no wires | `make synth` |
| Mutants killed | 30 drawn | 28 killed, 2 equivalent and waived | `make mutants` |

The synthesis figures are post-synthesis only, with an ideal clock and no wire
load (see `doc/timing.rst`). Layout has not been run.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a known
weakness.

| Item | Reason |
|---|---|
| Vertex association and the pile-up weight engine are not built | Every candidate carries weight 1.0. The vertex word is received, checked and held per event, and the load and weight stages have their final latencies. |
| Physics accuracy targets (weighted pT within 3 %, link agreement 99.5 %) are not measured | They need the weight engine and a double-precision NumPy model, neither of which exists yet. |
| Spy and playback memory is not verified at chip level | `brm_spy` is built and bound to its checker. The chip modes `chip_spy` and `chip_spy_reset` have not yet run to completion, and `brm_spy` has not been synthesized. |
| A playback into an event whose start comes after its grid point loses one row | The row of the start cycle cannot be read in time and is played empty. On the chip lanes the start always falls on the grid point. |
| `make coverage` and `make pnr` do not exist | Line and branch coverage has not been measured, and no unit has been placed and routed. |
| Full-size synthesis of the whole design has not been run | Only single units were synthesized. `brm_sorter` maps to about 202,000 cells per pipeline, most of it the record fetch after the key sort. |
| CI takes about 35 minutes on eight cores, over the ten-minute aim | The instance and chip testbenches each take several minutes to compile, and so does the regionizer testbench. |
| Not tested: soft reset released in every cycle of a header window, soft reset at the first, a middle and the last output beat at chip level | The collector behaviour for a mid-event stop is tested at unit level only. |
| The concentrator has a combinational path from the crosspoint heads through the round-robin pick to the crosspoint pops | It closes after synthesis with 314.6 ps to spare, but it crosses two modules and has not seen wires. |
| Late objects of a force-closed event are dropped but not counted | The overrun flag and the OVERRUNS counter record the event. Overruns never occurred within the link limits. |
| The packer matches ring entries to an event by region slot and epoch parity, not by event context | A region missing through an error inside the pipeline could be replaced by an older one of the same parity. No such error path exists today. |
| A vertex word that arrives before a late event start is dropped | This happens only when the earliest header is missing, and that event is flagged anyway. |
| The chip testbench binds only the distributor, collector and CSR checkers | Binding every instance checker six times made the chip testbench too large to compile in reasonable time. The instance tests bind them all. |
| Ingress queues hold about 64,000 flops per instance, over the 48,000 of the storage budget | Each entry also carries the region mask and core region computed at the filter. |
