Build, lint and test flow
=========================

Everything runs from the repository root through the ``Makefile``; the scripts in
``scripts/`` are short wrappers around the standard tools. Tool output goes to ``build/``
(never committed). The project's test command, the one CI runs, is::

   make lint test elab

.. contents::
   :local:

Tools
-----

Verilator 5.052, slang 11, Yosys 0.69 with the ``read_slang`` front end, Verible
(``verible-verilog-format``, ``verible-verilog-lint``), SymbiYosys with the ``abc pdr``
engine, GNU make, Python 3 (standard library only). ``.ci/run`` checks that each is present
and installs from Debian the ones Debian packages; slang, Verible, SymbiYosys and a Yosys
with ``read_slang`` have no Debian package and must be installed beforehand, or CI fails.

File lists and configurations
-----------------------------

* ``rtl/jice.f`` is the whole design: ``+incdir+rtl/common``, the packages
  ``rtl/pkg/jice_pkg.sv`` and ``rtl/pkg/jice_reg_pkg.sv``, then ``-f rtl/common/common.f``
  and ``-f rtl/<unit>/<unit>.f`` for aes, ghash, tag, sched, rdma, wdma, fmt, ctx, regs and
  top. All paths in every file list are relative to the repository root; a list may hold
  ``//`` comment lines (Verilator, slang and Yosys's ``read_slang`` accept them), and a unit
  whose list has only a comment contributes nothing.
* ``rtl/common/asap7/asap7.f`` lists the simulation models of the ASAP7 macros; it is read
  only together with ``+define+JICE_ASAP7`` by simulation and lint, never by synthesis.
* A configuration is a set of ``jice_top`` parameter values: ``cfg/zonal-gateway.cfg`` and
  ``cfg/body-controller.cfg`` hold ``NAME=VALUE`` lines and ``#`` comments.
  ``scripts/cfg_params.sh`` turns one into ``-GNAME=VALUE`` (Verilator, slang) or
  ``-G NAME=VALUE`` (Yosys ``read_slang``); a line it cannot parse, a missing file or an
  empty configuration stops the build. Verilator rejects a parameter name that the top
  does not declare.

Targets
-------

Each target takes ``CONFIG=zonal-gateway`` or ``CONFIG=body-controller`` and runs every
shipped configuration when ``CONFIG`` is not given. Other variables: ``TESTS=<regex>``
(select tests by name), ``JOBS`` (parallel jobs, default ``nproc``), ``TIMEOUT`` (seconds per
test, default 600), ``BUILD`` (output folder, default ``build``), ``RTL_F`` and ``TOP``
(file list and top module, default ``rtl/jice.f`` and ``jice_top``).

``make lint``
  #. Format: every ``.sv`` and ``.svh`` under ``rtl/`` and ``dv/`` must be as
     ``verible-verilog-format`` writes it with the settings of ``.verible-format``
     (``--indentation_spaces=2 --column_limit=100``); ``make format`` rewrites them.
  #. ``verible-verilog-lint`` with ``lint/verible.rules`` on the same files.
  #. Each common cell alone (several parameter sets, and the RAM wrappers as tiled from the
     ASAP7 macro models): Verilator ``--lint-only -Wall`` with assertions, again with
     ``SYNTHESIS`` defined (assertions removed), and slang.
  #. Software (``lint-sw``): ``python3 sw/gen_regs_h.py --check`` fails when
     ``sw/jice_regs.h`` differs from what the generator makes of ``rtl/pkg/jice_reg_pkg.sv``;
     ``gcc -std=c11 -Wall -Wextra -Werror -fsyntax-only`` on every ``sw/*.c`` fails on any
     warning. Either failure fails ``make lint``.
  #. Per configuration, ``rtl/jice.f`` with top ``jice_top`` and the configuration's
     parameters: Verilator ``--lint-only -Wall`` with assertions; again with ``SYNTHESIS``
     defined; again with ``JICE_ASAP7`` and the macro models (the RAM tiling at the real
     sizes); and ``slang -Wextra -Werror`` (every slang warning is an error).

``make elab``
  Per configuration, ``scripts/elab.sh`` runs Yosys (``TMPDIR=/tmp``):
  ``read_slang -D SYNTHESIS -f rtl/jice.f --top jice_top`` with the configuration's
  parameters, ``hierarchy -check``, ``proc``, ``flatten``, ``opt_expr``, then ``check``,
  ``scc`` and a dump of the buffers, and fails, naming the net or cell, on: a latch outside
  ``jice_clk_gate.sv``; a combinational loop (``check``'s "found logic loop" or a non-zero
  SCC count); a net with several drivers; a net used without a driver; a net that the front
  end drives with x because nothing assigns it (an undriven variable, output or unconnected
  input); a Yosys error or a missing report. Reports and the Yosys log are in
  ``build/<config>/elab/``. The ``read_slang`` front end turns an incomplete
  ``always_comb`` into a combinational loop rather than a latch, so it is caught as a loop.

``make test``
  ``scripts/run_tests.py`` builds each testbench a selected test needs, once per
  configuration, and runs the tests in parallel; details below.

``make formal``
  ``scripts/formal.sh`` runs every ``dv/formal/*.sby`` with SymbiYosys; every task must end
  in PASS. A failed, undecided, timed-out or crashed task fails the target. Not part of
  ``make lint test elab``.

``make format``, ``make clean``
  Rewrite every source with Verible; remove the build output of the configurations and of
  the proofs.

Testbenches and the suite
-------------------------

Benches (``dv/benches.txt``)
  One bench a line: ``<bench> <file list> <top module> <params>``. The file list (usually
  ``dv/<...>/<bench>.f``) names every file of the bench, RTL included, with paths relative
  to the repository root; the top module is ``tb_<bench>``. ``<params>`` is ``cfg`` (the
  configuration's ``jice_top`` parameters are passed to the top as ``-GNAME=VALUE``, so the
  top declares all of them) or ``none``.

Build
  ``verilator --binary --timing --assert --timescale 1ns/1ps --x-initial unique
  --x-assign unique -j <JOBS>`` with ``lint/verilator.vlt`` and
  ``lint/verilator_assert.vlt``, into ``build/<config>/<bench>/obj``, log
  ``build/<config>/<bench>/build.log``. Warnings stop the build (Verilator's default
  warning set). The runner fails a build whose generated makefiles contain
  ``-march=native`` (Verilator's own flags do not add it).

Suite (``dv/tests/suite.txt``)
  One test a line: ``<test-name> <bench> <configs> <seed> <plusargs...>``; ``#`` starts a
  comment. ``<configs>`` is ``zonal-gateway``, ``body-controller``, ``both`` or a
  comma-separated list; ``<seed>`` a positive integer; each plusarg starts with ``+``. A
  test runs as ``build/<config>/<bench>/obj/sim +verilator+rand+reset+2
  +verilator+seed+<seed> <plusargs>`` (random initial state, fixed seed); its log is
  ``build/<config>/<bench>/<test-name>.log``. An unknown bench, a bad seed, a duplicate name
  or a malformed line stops the run.

Pass criteria
  A test passes when the simulator exits with status 0, its output has a line starting
  with ``TEST PASSED``, and it has none of ``TEST FAILED``, ``%Error``, ``%Fatal``,
  ``Assertion failed`` or ``$fatal``. Each testbench has a watchdog (a cycle limit, usually
  ``+max_cycles``) that prints ``TEST FAILED`` and calls ``$fatal``; the runner adds a
  wall-clock limit per test (``TIMEOUT``) that counts as a failure. A bench that fails to
  build fails all its tests.

Output
  One line per test, ``PASS <test> <config>: <time>`` or ``FAIL <test> <config>: <reason>
  [<log>]``; then the known-failure lines; then exactly one closing line
  ``N passed, N failed``. The exit status is non-zero if any test failed or no test was
  selected.

Known failures (``dv/tests/known_failures.txt``)
  One entry a line: ``<test-name> <config|both> <reason...>``. A listed test that fails is
  reported on the line ``expected failures (N, not counted): ...`` before the closing line
  and is not counted in "failed". A listed test that passes is counted as passed and
  reported as ``UNEXPECTED PASS <test> <config>: remove it from
  dv/tests/known_failures.txt``. An entry naming no test of the suite is reported as a
  warning.

Waivers
-------

Every waiver is in ``lint/`` with its reason:

``lint/verilator.vlt`` (all Verilator runs and test builds)
  * ``UNUSEDPARAM`` in ``rtl/pkg/``: the shared packages define every width and field of
    the specification; a unit uses only the constants it needs.
  * ``PINCONNECTEMPTY``: an output port left open on purpose is connected as ``.port()``;
    inputs are never left open (an open input is driven by x and fails ``make elab``).
  * ``ZERODLY`` in ``dv/unit/common/tb_common_misc.sv``: the testbench places reset and
    enable changes at random delays inside the clock period.

``lint/verilator_assert.vlt`` (the Verilator runs with assertions compiled in)
  * ``SYNCASYNCNET``: the concurrent assertions are disabled by ``!rst_ni``, which Verilator
    counts as a synchronous use of the asynchronous reset; the run with ``SYNTHESIS``
    defined (no assertion) keeps the rule on for the logic.
  * ``PROCASSINIT`` in ``jice_rst_sync.sv`` for the simulation-only flag that arms the
    reset assertion after the first clock edge.

``lint/slang.args`` (slang)
  * ``useless-cast``: parameterized code casts to a width that equals the operand's own
    width for some parameter values (``CW'(push)`` when ``CW`` is 1); the cast is needed for
    the others.

``lint/verible.rules`` (Verible lint)
  * ``parameter-name-style``: constants are upper case with underscores (``BLK_W``), the
    project's naming, where the default asks CamelCase for localparams.

``scripts/elab.sh``
  * The latch of ``jice_clk_gate.sv``: the behavioral model of the integrated clock gate
    cell (with ``JICE_ASAP7`` the cell itself is used). No module instantiates the wrapper,
    so the elaborated ``jice_top`` has no latch at all; the waiver keeps the check right
    for a gate placed in the RTL. The wrapper alone is linted by ``lint-common``.

CI
--

``.ci/run`` (bash, ``set -euo pipefail``) checks the tools, installs missing ones that
Debian packages, runs ``make lint test elab``, and prints the suite's closing line
``N passed, N failed`` again as its last line. It needs no file in ``HOME`` and no Python
package. The exit status is that of make.
