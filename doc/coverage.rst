Coverage and mutation targets
=============================

Two sign-off targets measure how much of the design the test suite exercises and whether
its checks catch faults: ``make coverage`` (line, branch and functional coverage) and
``make mutants`` (one-line RTL faults). The requirement adds them to CI once every unit runs
at the top level. That is not yet the case (the inline stream port is not built), so
neither target is part of CI's ``make lint test elab``; both are run by hand, and their
figures below say which run measured them.

.. contents::
   :local:

``make coverage``
-----------------

Usage: ``make coverage [CONFIG=...] [TESTS=<regex>] [COV_UNITS="<unit> ..."]
[BUILD=<folder>] [JOBS=N]``. ``scripts/coverage.py`` does the following.

#. Runs ``scripts/run_tests.py --coverage`` on ``dv/tests/suite.txt``: the same benches,
   build flags, seeds, plusargs and pass criteria as ``make test`` (:doc:`build`), with
   Verilator's ``--coverage-line --coverage-user`` added to each bench build, into
   ``$(BUILD)/coverage/<config>/<bench>/``, and ``+verilator+coverage+file+<test>.dat`` added
   to each test run, so every test writes its own coverage data file beside its log.
#. Merges the data files of the tests that passed with ``verilator_coverage --write``, per
   configuration (``$(BUILD)/coverage/<config>/merged.dat``) and over both
   (``$(BUILD)/coverage/merged.dat``). A known failure (``dv/tests/known_failures.txt``)
   contributes no data and is reported; any other failed test fails the target.
#. Counts the code points of the design: the files reached from ``rtl/jice.f``, per unit
   (``rtl/<unit>/``) and overall. Testbench, model and agent files under ``dv/`` and the
   ASAP7 macro models (``rtl/common/asap7/``, not part of ``rtl/jice.f``) do not count.
#. Applies the exclusions of ``dv/coverage/exclusions.txt`` and judges the cover points of
   ``dv/coverage/cover_points.txt``.
#. Prints a table of line and branch points hit per unit and overall, writes the points
   never hit to ``$(BUILD)/coverage/uncovered.txt`` (``file:line:column type kind``) and
   every functional point with its hit count to ``$(BUILD)/coverage/cover_points.txt``.

What is counted
  A *line point* is one of Verilator's statement-block points (the statements of an
  ``always`` block, of an ``if`` or ``else`` arm, of a ``case`` item); a *branch point* is
  one arm of an ``if``, of a ``case`` or of a ``?:``. A source point is the file, line,
  column, type and kind of a point; it is hit when any instance of its module, in any test
  and in either configuration, hit it. Code that only one configuration elaborates (the
  unrolled AES pipeline in zonal-gateway, for example) counts once, hit or not in that
  configuration.

What is not counted
  Verilator's line coverage instruments procedural code only: continuous assignments
  (``assign``), generate conditions and the bodies of package functions have no point.
  Their logic is seen only through the procedural code that uses it and through the
  tests' checks, so a module written mostly as continuous assignments shows fewer points
  than it has logic. Toggle and expression coverage are not run.

Exclusions (``dv/coverage/exclusions.txt``)
  One a line: ``<file>[:<first>[-<last>]] <line|branch|all|none> <reason>``. The points of
  that file on those lines (the whole file without a range) and of that type leave the
  total and the hit count and are counted in the table's ``excluded`` column. ``none`` says
  that a whole design file has no point at all (packages; structural modules of instances,
  generate blocks and continuous assignments); the target fails if such a file gains a
  point, and fails on any other design file that has no data. Every line has its reason.
  The present list holds only ``none`` lines: no point of procedural code is excluded.

Cover points (``dv/coverage/cover_points.txt``)
  One a line: ``<point> <configs> <test plan item>``. A point is
  ``<covergroup>.<coverpoint or cross>.<bin>`` for a bin of a covergroup of
  ``dv/env/jice_coverage.sv``, or ``<module>.<label>`` for a ``JICE_COVER`` property of the
  RTL (summed over the module's instances); ``*`` matches any text. Every point a line
  matches must be hit at least once in each listed configuration; a line that matches no
  point of the data file fails. Bins that a configuration cannot reach (AES-192 and block
  residues 2 and 3 in body-controller, queues above ``NUM_QUEUES - 1``) are listed only for
  the configuration that has them. Covergroup coverage is read from the data file because
  Verilator's ``get_coverage()`` returns 0.

Verdict
  The target fails when a test fails, the test runner prints no closing line, a passed test
  has no data file, ``verilator_coverage`` fails, a unit or a design file has no data (other
  than a ``none`` exclusion), a listed cover point is missing or never hit, or the overall
  line or branch figure is below the requirement's 90%. Per-unit figures below 90% are
  reported in the table and listed below as shortfalls.

Partial runs
  ``TESTS``, ``COV_UNITS`` or a single ``CONFIG`` make a partial run, which the report says
  on its last lines; ``COV_SKIP_POINTS=1`` (partial runs only) leaves the cover points out.
  Only a run with neither, on both configurations, measures the target.

``make mutants``
----------------

Usage: ``make mutants [MUTANTS="M01 M02 ..."] [MUTANTS_UPDATE=1] [BUILD=<folder>]
[JOBS=N]``. The faults are in ``dv/mutants/mutants.tsv``, one a row: id, file, line, class
(``control`` or ``data``), old text, new text, the suite test that should catch the fault,
the configuration, and the result.

The draw
  The lines were drawn once, with the command and seed in the table's header:
  ``scripts/mutants.py candidates`` lists the candidate lines of the design files of
  ``rtl/jice.f`` at a fixed commit, and ``shuf`` with a random source seeded by a pass
  phrase (``openssl enc -aes-256-ctr`` over zeros) orders them. A candidate line is a
  statement or condition of logic: a line with an assignment, an ``if``, a ``case`` or a
  ``?:``, outside comments, declarations, module headers, port connections, enumerations,
  assertion macros and ``ifndef SYNTHESIS`` blocks, and not the assignment of a bare name or
  a constant (register copies, reset values, defaults). The elaboration-only constant
  functions of ``rtl/common/jice_ram_macro_pkg.sv`` are left out. The drawn lines were
  taken in draw order, 15 in control logic and 15 in the datapath; the table's header lists
  every line passed over and why. Each fault is a meaningful one-line change: an inverted
  condition, an off-by-one compare, a wrong index or field, a dropped term, a wrong next
  state.

Each fault
  ``scripts/mutants.py run`` first runs every (test, configuration) of the selection on an
  unmutated copy of the working tree (tracked and untracked files, without ``build/`` and
  ``.git``). Then for each fault it copies the working tree to ``$(BUILD)/mutants/<id>/``,
  checks that the old text is once on the given line (if the line has moved, the one line
  of the file that holds the old text, reported), replaces it, and runs
  ``scripts/run_tests.py --filter '^<test>$'`` in the copy, in the fault's configuration.
  The product files are never changed.

Results
  ``killed`` when the test fails (a check, an assertion, a simulator error or the bench's
  cycle watchdog); ``survived`` when it passes; ``error: the mutant does not build`` and
  ``timeout (not a kill)`` for a build failure or the wall-clock limit (the larger of
  ``TIMEOUT`` and ten times the unmutated run); ``not run: <test> fails on the unmutated
  RTL`` when the baseline fails (or the test is not in the suite); ``stale`` when the old
  text is not found. Results go to ``$(BUILD)/mutants/results.tsv``; ``MUTANTS_UPDATE=1``
  also writes them into the table's result column.

Verdict
  The target fails unless every selected fault is killed, or survived and waived in
  ``dv/mutants/waivers.txt`` (at most two, each with its reason). A survivor needs a new test
  or a proof of equivalence with eqy; none of the latter has been made.
