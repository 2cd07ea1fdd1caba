Verification flow
=================

Every check of Broome-PFC is a make target, and CI runs ``.ci/run`` on a clean
clone. The script installs the tools that are missing (Verilator, Yosys,
ccache and the compilers from the distribution, NumPy with pip), fails when
slang, SymbiYosys or another tool is still not found, and then runs one make
with a job per core:

.. code-block:: sh

   make -k JOBS=$(nproc) lint test coverage elab formal

Every build and every test run is a job of that make, so ``JOBS`` (or ``-j``)
bounds the whole load, and the C++ compiles of the testbenches take their
slots from the same jobserver. Outside CI the default is two jobs. With
``-k`` a failing job does not stop the others, and make still exits non-zero.
The script prints the core count and the wall and CPU time of the make.
``make mutants`` is not part of CI. Each of its rows rebuilds a unit
testbench, and on two cores the rows alone take about an hour, so they run
with the other release checks outside CI (see Mutants). A
target of a single test, such as ``make test-inst_corner`` or
``make test-regionizer``, builds only what it needs.

``make lint`` runs Verilator ``-Wall`` and slang ``-Weverything`` on the two
shipped builds (``brm_top`` and ``brm_instance``), slang on both with every
bound checker (see Bound checkers) and the register header check. ``make
elab`` reads the whole design in Yosys and fails on a latch, a combinational
loop, or an undriven or multiply driven net.

A unit testbench is a folder ``dv/unit/NAME`` with a ``files.f`` and a top
module ``tb_NAME``, and it is picked up without further changes. A folder can
also run another unit's testbench at other parameters. Its ``files.f`` sets
them with ``-G``, and the Makefile names the testbench it reuses in
``UNIT_BENCH_NAME``. ``spy_small`` runs the ``spy`` testbench in this way at
the 5 links of ``brm_spy.small``. A top-level test is a line of
``dv/top_tests.txt`` with its name, its runner and the runner's arguments.
``make test`` ends with a count of passed and failed tests. A test with no
result, for example because its build failed, counts as failed unless
``dv/known_failures.txt`` lists it with its reason.

Builds
------

Most of the CI time goes into Verilator and the C++ compiles of the
testbenches. Every testbench is built exactly once in a run. A unit testbench
has its own make rule, and the instance and chip testbenches are built by
``dv/tb/run_tb.sh --build`` and ``dv/tb/run_chip.sh --build``. Every line of
``dv/top_tests.txt`` runs from those two builds, the accuracy runs included.
All builds of a run share one ccache folder (``build/ccache``), and
``.ci/run`` prints its hits and misses at the end.

The instance and chip testbenches both verilate ``brm_instance``, the linker
and the particle-flow builder as hierarchical blocks, and the second build
takes those compiles from the cache, which works only when the blocks of the
two builds match. Verilator puts every package of the file list into every
block, and every checker bound inside a block becomes part of its code. Both
testbenches therefore read one list (``dv/tb/bench.f``) with both testbench
modules in it and run Verilator with the same options. The model class
reaches ``dv/tb/brm_main.cpp`` through the build's own makefile rather than
``-CFLAGS``, which would go into every compile.

The blocks of the two builds then differ only in a few setup files, which hold
a hash of each nested block's library and coverage points that name the build
folder. With a file list of its own, the chip build would compile its
``brm_instance`` block again (524 CPU-seconds in a two-core ``.ci/run`` on an
earlier tree) and its other two blocks (61 CPU-seconds). Note that the chip
testbench binds the same checkers as the instance testbench, the region output
checker and the accuracy monitor included.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Build
     - C++ split
     - Optimization
   * - Unit testbenches and mutants
     - 150,000
     - ``-O0``
   * - Regionizer testbench with coverage
     - 150,000
     - ``-O1``, setup code ``-O0``
   * - Instance and chip hierarchical blocks
     - 100,000
     - ``-O1``, setup code ``-O0``
   * - Instance and chip testbench modules
     - none
     - ``-O0``

The instance and chip builds keep a loop of more than four passes as a loop
(``--unroll-count 4``). Verilator unrolls loops of up to 64 passes by default,
and in the regionizer, with its many crosspoints and region outputs, the
unrolled loops make most of the generated code. On an earlier tree, the option
made the instance block 145 MB of C++ instead of 258 MB, and it verilated in
73 CPU-seconds instead of 184. The unit testbenches take the option too, and
on that tree the regionizer testbench with coverage was 117 MB of C++ instead
of 200 MB and verilated in about a minute instead of eight. Loops are slow
without optimization, which is why the regionizer testbench with coverage,
whose test runs for minutes, is compiled at ``-O1``. The other unit tests run
for seconds.

The testbench module of the instance and chip builds is one coroutine, because
Verilator inlines every task into its initial block, and no split can cut it.
It is compiled at ``-O0``. The chip's is about 480,000 lines and takes about
eight CPU-minutes, the longest single compile of a run.

The Verilator lint of ``brm_top`` reads the instance as a module of ports
only, written by Yosys from the RTL, because Verilator would otherwise
elaborate each of the six instances on its own. The instance itself is linted
whole.

Functions and the Yosys frontend
--------------------------------

Yosys reads the RTL through read_slang in lint, elaboration, the proofs and
the synthesis of ``make synth``, ``make synth-full`` and ``make pnr``.
read_slang gives a function that is not declared automatic one set of argument
nets for all its calls, and when two always blocks call it, the optimized
netlist connects one call's argument to the other's, so a register can be
loaded from an unrelated input. We therefore declare every RTL function that
is called from more than one process automatic (``rank_key`` of the store and
``fold_phi`` of the load stage). The other functions are called from one
process or only at elaboration. Note that ``equiv_make`` and a ``sat`` miter
both miss this fault, because they merge the tied inputs, while ``check``
after ``proc`` reports it as multiple drivers, which ``make elab`` turns into
a failure for ``brm_instance`` and ``brm_top``.

Register header
---------------

``make lint`` also checks the register header ``sw/brm_regs.h`` against the
design (``syn/check_header.py``). Every macro is evaluated with the C compiler
over its whole index range and compared with the register tables of Broome-PFC
interface, Registers, and the sizes and defaults in ``rtl/brm_defs.vh``. A
small Verilator bench (``dv/header/tb_header.sv``, ``brm_csr`` with six copies
of ``brm_inst_regs`` and ``brm_spy``) then reads every word address after
reset, tries the writable bits of each read-write register, and drives each
counter, interrupt and spy command over APB. An address, field, mask or
default that differs from the document or the RTL fails the lint, and so does
a header line or document table that the check cannot parse. The check reads
the wording of those tables, so a reworded row must still name its fields the
same way.

Bound checkers
--------------

A bound checker connects its inputs by name to ports and signals inside the
RTL module it is bound to. If one of those is renamed or removed, the name in
the bind would by default become a new one-bit net of the bind, and the build
would go through with the check reading an undriven net. To make that a build
error, every checker, testbench, proof harness and gate-level bench file of
``dv/`` starts with ```default_nettype none`` and ends with
```default_nettype wire``. The files of ``rtl/`` have no such directive, and
the trailing one keeps the Verilog default for whatever file follows in a
list.

The two front ends we use do not resolve the bind's net type the same way.
Verilator takes it from the file that holds the bind, so every Verilator
build (unit, mutant, instance, chip and gate-level) stops at the bind. slang
takes it from the bound module, where it stays ``wire``. ``make lint``
therefore also reads the RTL with every checker of ``dv/checkers`` in slang,
once with each of ``brm_top`` and ``brm_instance`` as top
(``lint-checkers-brm_top`` and ``lint-checkers-brm_instance``), and turns the
``unused-implicit-net`` warning into an error. A net made up by a bind is
used nowhere else in its module, so that warning always fires for it. These
two checks fail on errors only, because the checkers are not held to
``-Weverything``. The proof harnesses instantiate their units directly and
have no binds.

This was checked on a copy of the tree in which the output ``m_overrun`` of
``brm_trunc_store`` was renamed to ``m_overflow`` (in the module and in its
instance in ``brm_region_out``) and ``brm_trunc_store_chk`` was left as it
was. Without the directives and the lint checks, ``make lint`` passed and the
regionizer unit testbench built. With them, both failed as below. No make
target repeats this check.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Build
     - Result
   * - Regionizer unit testbench
     - ``%Error: dv/checkers/brm_trunc_store_chk.sv:270:22: Signal definition
       not found, and implicit disabled with `default_nettype: 'm_overrun'``
   * - ``make lint``
     - ``lint-checkers-brm_top`` fails with
       ``dv/checkers/brm_trunc_store_chk.sv:270:22: error: implicit net
       'm_overrun' is unused elsewhere [-Wunused-implicit-net]``, and
       ``lint-checkers-brm_instance`` with the same message. The Verilator
       and slang lint of the shipped builds pass, because they read no
       checker.

Run time
--------

The CI times in the measured results of the README were taken on clean
clones with an empty ``HOME``. The first four rows ran the steps of
``.ci/run`` without the mutants, the first on this tree beside a chip
testbench build and four chip tests on the other six cores, the second on
this tree alone, the third on the tree before it beside a gate-level and a
mutant run for its first ten minutes, and the fourth on an earlier tree
before the distributor repair. The earlier rows ran the mutants as well.

.. list-table::
   :header-rows: 1

   * - Cores
     - Wall
     - User and system
     - Tree
   * - two (``taskset -c 0-1``)
     - 2,846 s
     - 5,516 s and 107 s
     - this tree
   * - eight
     - 1,196 s
     - 5,495 s and 106 s
     - this tree
   * - eight
     - 1,506 s
     - 7,690 s and 204 s
     - the tree before this one
   * - two (``taskset -c 0-1``)
     - 3,250 s
     - 6,312 s and 171 s
     - an earlier tree, before the distributor repair
   * - eight
     - 1,271 s
     - 7,546 s and 732 s
     - the jet finder's first tree, before its proof
   * - two (``taskset -c 0-1``)
     - 3,831 s
     - 6,967 s and 598 s
     - the jet finder's first tree, before its proof
   * - six (``taskset -c 0-5``)
     - 1,388 s
     - 5,841 s and 651 s
     - release 1.0

The run on this tree passed 65 of 65 tests, 7 lint and 2 elaboration checks,
the coverage check and 36 proof tasks, the run on the tree before it 61 of 61
tests and the same checks, and the two-core run on an earlier tree its 52
tests and the same checks. On an earlier tree, ``make mutants``
with two jobs took 3,519 s. It killed 78 of the 84 unit-level rows of that
tree, proved rows 13, 32, 40, 54 and 81 equivalent with eqy and left row 95,
which is waived. On this tree the 11 rows on the distributor units (18 to
20, 55 to 58, 69, 70, 79 and 80) were run again and all were killed. The six
rows on the sequencer, spy and collector (5, 21, 22, 31, 42 and 44) were run
on the tree before it, whose RTL of those units is the same, and all were
killed, and row 43, whose line of ``brm_spy`` is gone, left the table there. Both runs
on the jet finder's first tree, before its proof, passed 45 of 45 tests, 7
lint and 2 elaboration checks, the coverage check, 71 killed and 5 proved
equivalent mutants and 23 proof tasks. The run on release 1.0 passed 42 of 42
tests, 63 killed and 5 proved equivalent mutants and the same checks and
proofs. The runs on the jet finder's first tree, before its proof, used 8,278
CPU-seconds on eight cores and 7,565 on two, against 6,492 for release 1.0 on six cores. The
jet finder adds the object lane test, the jet accuracy run, eight mutants that
each rebuild the object lane testbench, and six object lanes to the chip
testbench. On an earlier tree, the eqy proofs of the five equivalent rows took
330 s for row 13, 365 s for row 40 and 65 to 91 s for each of the other three.
On an earlier tree the largest costs of a run were the top-level test runs
(about 45 CPU-minutes, with the 3,200-event throughput run and the two
accuracy runs), the instance and chip testbench builds (about 30 CPU-minutes
together) and the mutants (about 33 CPU-minutes with their builds).

Random draws
------------

Verilator 5.052 can call ``$urandom`` more or fewer times than the source
says, so a testbench can draw different stimulus when only its loop options
change. It does so in these cases:

- A draw assigned straight to a field of a vector wider than 64 bits, where
  the field crosses a word boundary, calls ``$urandom`` once for each 32-bit
  word.
- Equal conditions of adjacent statements are evaluated once, even when they
  call ``$urandom``. An unrolled loop makes such statements, and Verilator can
  move such a condition past the draws of the next iteration (the cone
  override in the ``linker`` testbench).
- Two calls in one concatenation (``{$urandom, $urandom}``) become one 64-bit
  draw when the result goes to a 64-bit variable. Into a field of a wide
  vector the count depends on the loop options, because an unrolled loop over
  the fields makes one draw per word of the whole vector and a rolled loop
  one per field.

We therefore draw into a narrow variable and assign the field from it
(``ev_drops`` in the ``inst_regs`` testbench), and a field of a wide vector
that needs two calls takes each half from its own 32-bit variable
(``live_tdata`` in the ``spy`` testbench). A vector filled 32 bits at a time
on word boundaries gets exactly one draw per call, and ``$urandom_range`` is
not affected. The ``link_rx``, ``linker``, ``tm_distributor``,
``tm_collector`` and ``vtx_rx`` testbenches take a random 64-bit word from a
function (``random_word``) that draws each half in a statement of its own,
and the stray beats of the shared package draw their halves into two
variables.

Accuracy runs
-------------

The accuracy tests (``accuracy_low`` and ``accuracy_high``) run the instance
testbench on 2,000 physics events with a dump of every input object and of
the weight engine's and linker's results, taken by a bound monitor. The
double-precision model ``dv/models/brm_pf_model.py`` then reads that dump and
prints every miss. The dump is written into the build folder. The monitor
(``brm_pu_monitor``) is bound in the chip testbench too, but it writes only
when ``+dump`` names a folder. Only the accuracy runs of the instance
testbench do that, because the six instances of the chip would write the same
files.

The random and accuracy events of both testbenches clear the vertex valid bit
in one event of sixteen, drawn from the seeded stream, and every track of such
an event must be tagged primary. The summary of the instance testbench and the
model's listing count these events.

The jet accuracy test (``jet_accuracy``) runs the object lane testbench on
2,000 random events at 60-cycle spacing (``+test=accuracy``). Every jet word is
checked against the bit-exact model as in the other parts, and the testbench
writes each event's configuration, candidates and the 16 words the lane sent
to a dump in the build folder. ``dv/models/brm_jet_model.py`` then finds the
jets again in double precision with the same seeds, tie-break and integer
cone test, and compares each jet's constituent count, pT and axis with the
lane's word. A malformed or empty dump, an unparsed line or a run without
a jet above 20 GeV fails the test. ``jet_accuracy_alt`` repeats the run on
400 events with JET_SEED 2560 (10 GeV) and JET_CONE 4728 (dR below 0.3),
which the testbench takes as ``+jet_seed`` and ``+jet_cone``.

The tau accuracy tests (``tau_accuracy`` at the default tau configuration and
``tau_accuracy_alt`` at TAU_SEED 2560, TAU_SIGNAL 1200, TAU_ISO 4728,
TAU_STRIP_ETA 8, TAU_STRIP_PHI 30 and TAU_ISO_REL 96) run the object lane
testbench on 400 random events, with ``+tau_dump`` and the ``+tau_*``
settings. The dump holds each
event's id, flags and tau configuration, its candidates with type and charge
bit, and the 8 tau words. ``dv/models/brm_tau_model.py`` builds the taus again
in double precision, with positions and cones in radians (a signal cone of
``sqrt(TAU_SIGNAL)`` x pi/720 and so on), real-valued sums and the same seeds,
types, tie rule and step order. It matches each model tau above 20 GeV to the
lane's tau at the same seed and counts the taus with equal decay mode and
prong count, with pT within 1 % and with the same isolation decision. Each
figure must reach 99 %. A lane tau above 20 GeV that the model does not find
counts as a miss in all three, and so does a model tau that the lane lacks.
The run script checks that the dump shows every tau setting it asked for, so
a testbench that ignores a plusarg cannot pass with the defaults.

Two details of the tau model are worth knowing. The model takes the distance
as the difference of the two integer positions scaled by pi/720, not as the
difference of two scaled positions. Both are double precision, but the second
rounds a photon that sits exactly on a strip edge either way, and strip edges
are met often because positions are integers. TAU_SIGNAL and TAU_ISO of both
runs are not sums of two squares, so no candidate lies exactly on a cone edge.
The tau word truncates pT to 0.25 GeV, which is more than 1 % of a 20 GeV tau,
so we read the word's pT at the middle of its step. The model also prints the
figure with the word read at the foot of its step, for comparison.

On this tree both tau runs reach 100 % in all three figures, on 1,003 taus
above 20 GeV at the default configuration and 1,043 at the other, and the
lane and the model find the same taus. Read at the foot of its step, the
word's pT is within 1 % for only 95.91 % and 96.74 % of those taus. ``jet_accuracy_alt`` finds the axis within one
unit for every one of its 2,224 jets above 20 GeV.

In the accuracy runs of this tree, every miss of the weighted-pT target is a
neutral whose alpha lies less than 0.13 above its band's median. Its weight
there is below 0.025 and its weighted pT only a few LSBs of 1/256 GeV, so the
rounding of the output word alone exceeds 3 %.

Coverage
--------

Every testbench that ``make test`` builds, unit, instance and chip, is
verilated with ``--coverage-line`` and ``--coverage-user``, so each test run
leaves its own coverage data in the build folder, ``build/NAME/coverage.dat``
for a unit test and ``build/top_NAME.dat`` for a top-level test.
``dv/coverage/scope.vlt`` turns line and branch points off in the testbench,
checker and model sources, so only the RTL pays for counters. The cover
properties of the checkers stay in as user points. ``COVERAGE=0`` builds the
testbenches without coverage.

``make coverage`` merges the data of all test runs with
``verilator_coverage`` and prints the lines and branches of every RTL file and
in total, then every cover point of the checkers with its hit count. It
depends on the test runs, so in one make run with ``test``, as in CI, the
tests run once and the report reads their data. ``make coverage`` on its own
runs the tests first. We drop the instance path from every point before the
merge, so a module counts once however many testbenches and instances reach
it. A cover point's hits are summed over the parameter sets of its checker.
``build/coverage/annotated`` holds a copy of each RTL file with the count of
every point listed under its line, and a missed point is marked with ``%``
(the line numbers of the copy differ from the source).

The instance and chip testbenches run from their own main loop,
``dv/tb/brm_main.cpp``, instead of the one that ``--main`` generates. The
generated loop writes the coverage data after ``final()``, but ``final()``
deletes the models of the hierarchical blocks (``brm_instance``,
``brm_linker`` and ``brm_pf_builder``) and their counters with them, so the
write reads freed memory and the instance testbench ends in a segmentation
fault in ``VerilatedCovImp::write``. Our loop writes the data first. A small
design can survive the stale read and write plausible counts, but valgrind
reports it there too.

``make coverage`` fails when:

- a test did not pass or left no data, or a line of its data cannot be parsed
- a line of the exclusions cannot be parsed, or an exclusion matches no point
- an RTL file is read by no testbench, or has procedural code but no point
- a target of the test plan is missed
- a cover point of the checkers, or one named in the test plan, is never hit
  or is in no testbench
- ``verilator_coverage`` gives other totals than the report

Formal proofs
-------------

``make formal`` runs one job per harness ``dv/formal/NAME.sby``, and
``dv/formal/run.sh`` runs every task of it. A task passes only when
SymbiYosys reports PASS. A bounded task prints its depth, and any other
status, a missing status file or a time-out fails the target. The test plan
lists the properties, their depths and the deliberate test bugs that were run
against them.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line RTL faults, one a row with the unit
test that must catch it, the file and line, the class (control or data), the
old text and the new text. ``dv/mutants/draw.sh`` draws the lines with
``shuf`` and picks each fault from a fixed list of operators. A line that
already has a row is not drawn again, because the same operator would give the
same fault, so in ``brm_counter`` and ``brm_min_tree`` no line is left to
draw. Rows are only added, a row's line number follows its line when an edit
above it moves it, and a row leaves the table only if its line is gone or it
does not build. ``make mutants`` fails on such a row until it has
left. Eight rows have left the table, and ids 71 to 78 are not used:

.. list-table::
   :header-rows: 1

   * - Rows
     - Reason
   * - 7 and 61
     - The sequencer's start flop and the regionizer's close flop moved into
       the strobe copies.
   * - 6, 15, 17 and 24
     - Their lines were removed from the sequencer, the sorter, the packer
       and the instance registers.
   * - 100 and 103
     - The hand-written adder levels of the tau sum gave way to
       ``brm_add_tree``, and the width rule of its levels was removed when
       the pair sums took exact widths.

Four modules have no rows, because ``draw.sh`` finds no line in them that an
operator applies to. ``brm_pf_front``, ``brm_region_out`` and
``brm_region_pipe`` contain only instances of other units and their
connections, and ``brm_reset_copy`` is a single flop that copies its input.
Faults in the logic they connect are drawn in the modules they instantiate.
The rows of ``brm_instance`` and ``brm_top`` are reached only by the instance
and chip testbenches and run apart from the others (see below).

Each mutant is a make job that copies the tree, applies its row, rebuilds only
its unit testbench and runs it with ``+stop_on_error``. A mutant starts after
its unit's own build, so the unit tests get the cores first. Mutants are built
without coverage and at ``-O0``, because a killed mutant stops at its first
failed check. The mutants
of one unit run one after another, so that each rebuild finds in the cache
the compiled files that its change leaves alone.

How many files a row leaves alone depends on the module. Verilator inlines
small modules into their parents, so a fault in a module with many instances
changes most of the generated code of the regionizer testbench. The regionizer
mutants are therefore built with the modules that the table mutates kept out
of line (``dv/mutants/regionizer.vlt`` and ``MUTANT_VFLAGS_regionizer`` in the
Makefile). Each such module is then a class of its own, and a row changes only
the files of its module, unless Verilator can fold the fault through the
module boundary, as in the region filter rows. On an earlier tree, for
example, 26 of 175 files (17 of 100 MB) differed between an ingress row and a
concentrator row. These builds also skip Verilator's DFG optimization, which
took the regionizer on that tree from 60 to 44 CPU-seconds of Verilator time.

A mutant that its test does not fail survives. A survivor needs a new test,
or a proof by eqy that it is equivalent to the original, listed with its
reason in ``dv/mutants/equivalent.txt``. ``dv/mutants/waivers.txt`` lists at
most two waived rows, each with its reason.

``dv/mutants/equiv.sh ID`` writes the mutated copy of the row's module and an
eqy configuration into ``build/mutants/equiv-ID``. The gold design is the
module in ``rtl/`` and the gate design is the copy. Both are read with
``-Irtl``, take their submodules from ``rtl/`` and are flattened. Nets of the
same name are matched and become cut points, and the bits of one net are
proved together (``join *``), because eqy's default of one partition per
driving cell gives about 12,000 partitions on ``brm_pf_builder``. Every
partition is proved by eqy's sby strategy with smtbmc and yices, as a base
case and a k-induction step, both 4 cycles deep. Gold registers start
undefined and gate registers start at any value, and an undefined gold bit
matches any gate bit. Only a closed induction step passes, so a proof holds
for every cycle.

A mutant that changes an internal wire only for values that never reach the
ports fails the named match. The script then hides every internal name and
proves the module again with only the ports matched. Row 54, for example,
makes a compare-exchange swap equal keys, which changes its ``swap`` wire but
neither output. The script prints one line, which ``make mutants`` reads
through the ``proof-ID`` target (``proved ID`` or ``unproved ID``):

.. list-table::
   :header-rows: 1

   * - Line
     - Meaning
   * - ``PASS equiv ID (module)``
     - Proved with the named match
   * - ``PASS equiv ID (module, at the ports)``
     - Proved with only the ports matched
   * - ``FAIL equiv ID (module)``
     - Neither proof passed, exit status 1

An eqy error, an undecided induction and a run past 30 minutes all print
``FAIL``. Note that the induction at the ports closes only when a register
difference reaches a port within 4 cycles, so a survivor in a deeper pipeline
needs a larger depth in the script. We use the sby strategy rather than eqy's sat strategy, because the
sat strategy constrains the gate's ``$anyinit`` registers to be both defined
and undefined in its base case, which then holds vacuously.

Rows whose test is an instance or chip test (``dv/top_tests.txt``) are on
``brm_instance`` and ``brm_top``. Each of them needs a whole instance or chip
build, so ``make mutants`` leaves them out and ``make mutants-top`` runs them
one after another outside CI, with the same judgement.
``MUTANT_TOP_IDS`` on the make command line picks the rows to run (for
example ``make mutants-top MUTANT_TOP_IDS=83``). The copy of each row is
built with ``BUILD=build``, but its test runner reads ``BUILD`` from the
environment, so a run with another ``BUILD`` must also set
``TB_BUILD=build/tb`` and ``CHIP_BUILD=build/tb/chip``. Without them the
runner finds no testbench and the row is wrongly counted as killed.

The four rows are 83 to 86 (the default ``MUTANT_TOP_IDS``). ``make
mutants-top`` ran all four on this tree and passed with 3 of 4 killed:

.. list-table::
   :header-rows: 1

   * - Row
     - Unit and line
     - Test
     - Outcome on this tree
   * - 83
     - ``brm_instance``, line 331
     - ``inst_errors``
     - killed
   * - 84
     - ``brm_instance``, line 303
     - ``chip_spy``
     - survived, waived
   * - 85
     - ``brm_top``, line 114
     - ``chip_reset``
     - killed
   * - 86
     - ``brm_top``, line 110
     - ``chip_reset``
     - killed

Row 84 widens the zero fill of the playback flag before the shift, and the
assignment cuts the result back to ``BRM_FLAGS_W`` bits, which leaves the
event flags unchanged. ``brm_instance`` is too large for
``dv/mutants/equiv.sh``, and ``dv/mutants/waivers.txt`` waives the row with
this reason.

Row 83 gives the first muon link (link 18) the object limit of the track and
calorimeter links. The random ``too_many`` events of ``inst_errors`` pick
their link at random, so the test ends with ten directed events that send
exactly the limit and one object more on links 11, 12, 17, 18 and 19. The
row is killed on the event with nine objects on link 18, whose TUSER lacks
the error and framing bits.

Gate-level netlists
-------------------

The gate-level targets (``make gate``, ``make gate-pipe``, ``make
gate-regionizer``, ``make gate-units``, ``make xstart`` and ``make
xstart-pipe``) run outside CI and read the netlists below. By default make
cuts each unit out of the ``make synth-full`` result with
``syn/extract_netlist.py``, and does so again whenever that result or the
scripts are newer than the cut file. The small regionizer is synthesized on its
own by ``syn/synth.sh brm_regionizer.gate``.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Read by
   * - ``GATE_NETLIST``
     - ``build/synth_full/brm_instance.v``
     - the rules that cut out ``PIPE_NETLIST`` and ``INST_UNITS_NETLIST``
   * - ``REGIONIZER_SOURCE``
     - ``GATE_NETLIST``
     - the rule that cuts out ``REGIONIZER_NETLIST``
   * - ``CHIP_NETLIST``
     - ``build/synth_full/brm_top.v``
     - ``gate-units``, ``xstart``
   * - ``PIPE_NETLIST``
     - ``build/gate/brm_region_pipe.v``
     - ``gate-pipe``, ``xstart``, ``xstart-pipe``
   * - ``REGIONIZER_NETLIST``
     - ``build/gate/brm_regionizer.v``
     - ``gate-regionizer``
   * - ``INST_UNITS_NETLIST``
     - ``build/gate/inst_units.v``
     - ``xstart``
   * - ``SMALL_REGIONIZER_NETLIST``
     - the ``1_2_yosys.v`` of ``build/gate/synth/brm_regionizer.gate``
     - ``xstart``

The default paths follow ``BUILD``. A netlist named on the command line or in
the environment has no rule and is used as it is, even when it is older than
the scripts. For example, ``make gate-regionizer
REGIONIZER_NETLIST=regionizer.v`` runs the test on ``regionizer.v`` without
reading the ``make synth-full`` result. A named file that does not exist
stops make with ``No rule to make target``.
