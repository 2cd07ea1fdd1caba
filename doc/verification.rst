Verification flow
=================

Every check of Broome-PFC is a make target, and CI runs ``.ci/run`` on a clean
clone. The script installs what is missing and then runs one make:

.. code-block:: sh

   make -k JOBS=$(nproc) lint test coverage elab formal mutants

Every build and every test run is a job of that make, so ``JOBS`` (or ``-j``)
bounds the whole load, and the C++ compiles of the testbenches take their
slots from the same jobserver. The default is two jobs. With ``-k`` a failing
job does not stop the others, and make still exits non-zero. A target of a
single test, such as ``make test-inst_corner`` or ``make test-regionizer``,
builds only what it needs.

Builds
------

Most of the CI time goes into the C++ compiles of the verilated testbenches,
so every build of a run shares one ccache folder (``build/ccache``). Unit
testbenches are compiled without optimization, because most of them run for
seconds and the longest, the regionizer's, for about three minutes. The Verilator lint of ``brm_top`` reads the instance as a module of
ports only, written by Yosys from the RTL, because Verilator would otherwise
elaborate each of the six instances on its own. The instance itself is linted
whole.

A unit testbench is a folder ``dv/unit/NAME`` with a ``files.f`` and a top
module ``tb_NAME``, and it is picked up without further changes. A top-level
test is a line of ``dv/top_tests.txt`` with its name, its runner and the
runner's arguments. The instance and chip testbenches are built once, and
every test line runs from that build. ``make test`` ends with a count of
passed and failed tests. A test with no result, for example because its build
failed, counts as failed unless ``dv/known_failures.txt`` lists it with its
reason.

Accuracy runs
-------------

The accuracy tests (``accuracy_low`` and ``accuracy_high``) run the instance
testbench on 2,000 physics events with a dump of every input object and of
the weight engine's and linker's results, taken by a bound monitor. The
double-precision model ``dv/models/brm_pf_model.py`` then reads that dump and
prints every miss. The dump is written into the build folder.

The random and accuracy events of both testbenches clear the vertex valid bit
in one event of sixteen, drawn from the seeded stream, and every track of such
an event must be tagged primary. The summary of the instance testbench and the
model's listing count these events.

Formal proofs
-------------

``make formal`` runs one job per harness ``dv/formal/NAME.sby``, and
``dv/formal/run.sh`` runs every task of it. A task passes only when
SymbiYosys reports PASS. A bounded task prints its depth, and any other
status, a missing status file or a time-out fails the target. The properties,
their depths and the deliberate test bugs that each proof was shown to catch
are listed in the test plan.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line RTL faults, one a row with the unit
test that must catch it, the file and line, the class (control or data), the
old text and the new text. ``dv/mutants/draw.sh`` draws the lines with
``shuf`` and picks each fault from a fixed list of operators. Rows are only
added, and a row leaves the table only if its line is gone or it does not
build.

Each mutant is a make job that copies the tree, applies its row, rebuilds only
its unit testbench and runs it. A mutant starts after its unit's own build, so
the unit tests get the cores first. Mutants are built without coverage, which
Verilator translates about three times faster (106 s against 322 s for the
regionizer testbench), and the mutants of one unit differ in one or two
generated files, so most of their compiles come from the cache. A mutant that the test does not fail
survives. A survivor needs a new test, or a proof in ``dv/mutants/equiv.sh``
(Yosys ``equiv_make``, ``equiv_simple`` and ``equiv_induct``) that it is
equivalent to the original, listed with its reason in
``dv/mutants/equivalent.txt``. ``dv/mutants/waivers.txt`` lists at most two
waived rows, each with its reason.
