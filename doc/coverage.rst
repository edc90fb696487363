Coverage and mutation targets
=============================

Two sign-off targets measure how much of the design the test suite exercises and whether
its checks catch faults: ``make coverage`` (line, branch and functional coverage) and
``make mutants`` (one-line RTL faults). The requirement adds them to CI once every unit runs
at the top level. Every unit, the inline stream unit included, now runs at the top level,
but neither target is yet part of CI's ``make lint test elab``; both are run by hand, and
their figures below say which run measured them.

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
  Besides the ``none`` lines, the list excludes three kinds of points, each line with its
  reason: arms of functions whose only statement is a ``return``, which Verilator 5.052
  never counts (a four-line function run through every value shows 0 for its return arms
  and the right counts for arms that assign; the functions' entry blocks count millions of
  times); arms that no shipped configuration reaches (AES-192 in the iterative pipeline,
  built only in body-controller; ``LANES`` = 1 in the H-power unit); and default arms of
  state machines whose unused encodings are never written. No point of the inline stream
  unit is excluded (its package is a ``none`` line like the others).

Cover points (``dv/coverage/cover_points.txt``)
  One a line: ``<point> <configs> <test plan item>``. A point is
  ``<covergroup>.<coverpoint or cross>.<bin>`` for a bin of a covergroup of
  ``dv/env/jice_coverage.sv``, or ``<module>.<label>`` for a ``JICE_COVER`` property of the
  RTL (summed over the module's instances); ``*`` matches any text. Every point a line
  matches must be hit at least once in each listed configuration; a line that matches no
  point of the data file fails. Bins and properties that a configuration cannot reach
  (AES-192, block residues 2 and 3 and frame length residues 8 to 15 of the 8-byte beat in
  body-controller, queues above ``NUM_QUEUES - 1``, contexts at or above ``NUM_CTX`` where
  the 8-bit index cannot exceed 255) are listed only for the configuration that has them.
  Covergroup coverage is read from the data file because Verilator's ``get_coverage()``
  returns 0.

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
  These are deliberate test faults: each is applied to a copy of the tree, never to the
  product files. ``scripts/mutants.py run`` first runs the tests of the selection on one
  unmutated copy per configuration (one build of each bench), the baseline. The copy is
  the working tree without ``build/`` and ``.git``: in a clone, its tracked and untracked
  files; in a tree exported from one commit (``git archive``, no ``.git``), every file.
  Then for each fault it copies the tree to ``$(BUILD)/mutants/<id>/``, checks that the old
  text is once on the given line (if the line has moved, the one line of the file that
  holds the old text, and the result says so), replaces it, and runs
  ``scripts/run_tests.py --filter '^<test>$'`` in the copy, in the fault's configuration.

Results
  ``killed`` when the test fails (a check, an assertion, a simulator error or the bench's
  cycle watchdog); ``survived`` when it passes; ``error: the mutant does not build`` and
  ``timeout (not a kill)`` for a build failure or the wall-clock limit (the larger of
  ``TIMEOUT`` and ten times the unmutated test run); ``error: no result line`` when the
  runner prints none for the test; ``not run: <test> fails on the unmutated RTL`` when the
  baseline fails (or the test is not in the suite); ``stale`` when the old text is neither
  once on its line nor on exactly one line of the file. A build error, a time-out, an
  error and a stale fault are not kills: each fails the target. Results go to
  ``$(BUILD)/mutants/results.tsv``; ``MUTANTS_UPDATE=1``
  also writes them into the table's result column.

Verdict
  The target fails unless every selected fault is killed, or survived and waived in
  ``dv/mutants/waivers.txt`` (at most two, each with its reason), or survived and proved
  equivalent. A survivor needs a new test or a proof of equivalence with eqy: for a fault
  with a file ``dv/mutants/<id>.eqy``, a survivor is handed to ``eqy`` in its copy, with
  the unmutated tree in ``gold/`` beside the mutated one; the result is ``survived;
  equivalent by eqy`` only when eqy ends in PASS, and any other end (a failed, undecided or
  timed-out proof) leaves it a survivor.

Measured results
----------------

Coverage on commit ``91fb8da`` (the design of this release)
  What was run: ``make coverage BUILD=<folder> JOBS=2``, twice, in a clone of commit
  ``91fb8da`` (the inline stream unit, the read DMA's reorder logic and the zeroize
  clearing), both configurations, every test of the suite, nothing partial. The figures are
  of the second run, with ``dv/coverage/`` and ``dv/env/jice_coverage.sv`` as they stand
  beside them; the first, with the lists as they were, gave the same data and failed also
  on three moved exclusions and the stream package's missing ``none`` row. 104 tests passed
  and 4 failed, so **the target fails**: ``top_iv_steal`` (the hash of a 55- to 64-byte IV
  behind a streaming job took no GHASH cycle while the streaming job's data entered GHASH)
  and ``top_key_latency`` (a zeroize of an idle context under traffic took 140 cycles in
  zonal-gateway and about 820 in body-controller against the specification's 11) fail in
  both configurations, and the same way in a body-controller build without coverage
  (``make test``); they are not known failures, and their data is not merged. Line and branch points hit, over both configurations, after
  the exclusions (the ``excluded`` column counts excluded points):

  ========  ===============  =======  ===================  =======  ========
  unit      lines hit/total  %        branches hit/total   %        excluded
  ========  ===============  =======  ===================  =======  ========
  aes       101/101          100.0    66/66                100.0    37
  common    74/74            100.0    128/128              100.0    0
  ctx       109/109          100.0    166/170              97.6     5
  fmt       98/98            100.0    107/108              99.1     11
  ghash     88/88            100.0    176/180              97.8     0
  rdma      164/165          99.4     340/342              99.4     6
  regs      140/141          99.3     76/76                100.0    2
  sched     110/110          100.0    114/114              100.0    0
  stream    217/217          100.0    400/400              100.0    0
  tag       18/18            100.0    24/24                100.0    0
  top       23/23            100.0    26/26                100.0    0
  wdma      72/73            98.6     166/170              97.6     0
  overall   1214/1217        99.8     1789/1804            99.2     61
  ========  ===============  =======  ===================  =======  ========

  Per configuration (each configuration's ``merged.dat`` of the same run, counted the same
  way; the AES pipeline the configuration does not build has no data there):
  zonal-gateway 1,189 of 1,193 lines (99.7%), 1,749 of 1,772 branches (98.7%);
  body-controller 1,192 of 1,201 lines (99.3%), 1,766 of 1,790 branches (98.7%), its
  lowest unit ``aes`` with 92.9% of lines (the AES-192 arms of the key expansion, which the
  iterative pipeline of body-controller, without AES-192, never takes). Overall and in each
  configuration, line and branch coverage are above the requirement's 90%, and so is every
  unit.

  Cover points: every one of the 98 lines of ``dv/coverage/cover_points.txt`` is hit in
  each configuration it lists (171 line and configuration pairs, 377 points), among them
  the cover properties of ``rtl/stream`` and ``jice_ghash.c_hpc_wait`` and the inline
  covergroup ``cg_il`` (one sample per checked inline frame: mode, direction and key size;
  offsets 0, 30, 50 and secure data shorter than the offset; frame length modulo the beat;
  len(A) and len(P) modulo 16). ``jice_hs_cdc.dst_drop_c`` is hit by
  ``top_domain_reset``. ``jice_stream_state.rx_full_wait_c`` is listed, as before, for
  zonal-gateway only; it is not hit in body-controller, and whether it can be reached there
  (four frames in flight, a log of four entries) is not shown.

  Points never hit (18):

  * SG lists that do not add up, cases no test builds (6): ``rtl/rdma/jice_rdma_plan.sv``
    196, 197 (two arms: a list that ends before its field's total),
    ``rtl/wdma/jice_wdma.sv`` 734, 736 (two arms: a job ended by a destination-list error
    or abort recorded by the write DMA).
  * Attribute window (3): ``rtl/ctx/jice_ctx_store.sv`` 255, 509 (attribute access to a
    context at or above ``NUM_CTX``), 239 (an inline PN write passing a pending attribute
    command).
  * Inline PN event FIFO full (1): ``rtl/regs/jice_regfile.sv`` 497 (an event dropped and
    OVERFLOW set; no test crosses more than 16 thresholds between reads).
  * Timing corners no test reaches (8): ``rtl/ctx/jice_ctx_hpow.sv`` 156 (multiplier slot
    busy), ``rtl/fmt/jice_fmt_iv.sv`` 143 (IV hash port busy),
    ``rtl/ghash/jice_ghash_chan.sv`` 222, 256, 257 (second entry of a channel's slot
    queue), ``rtl/ghash/jice_ghash_issue.sv`` 375 (lane 0 busy four cycles running),
    ``rtl/wdma/jice_wdma.sv`` 674 (second write error of one job),
    ``rtl/wdma/jice_wdma_wgen.sv`` 212 (a job's bytes ending on a burst's last beat).

  Exclusions: the three rows whose code had moved (``jice_regfile.sv`` 302,
  ``jice_ctx_store.sv`` 205, ``jice_fmt_la.sv`` 298) were brought to their lines, and the
  stream package has its ``none`` row; every row excludes at least one point.

The four survivors, with new tests, on the design of commit ``8f5bfeb``
  ``make mutants BUILD=build-f JOBS=2 MUTANTS="M01 M07 M28 M29"`` on the working tree of
  commit ``8f5bfeb`` (its RTL unchanged; the tests, agents and environment with the changes
  below). The other 26 faults were not run on this commit, so the table is not yet of one
  commit and does not measure the target.

  ``M01`` (control, ``jice_sched_jtab.sv`` 175: the drain query also counts jobs of other
    contexts taken in the cycle) is killed by ``top_key_latency``: installs and zeroizes of
    two contexts that never have a job, each given while jobs of six other contexts are
    being taken (a batch posted to an idle engine, the command 0..40 cycles after the first
    descriptor beat, a memory of 4 cycles' read latency), and every zeroize bounded by the
    specification's 11 cycles for an idle context ("Context store, key-load port and
    H-power unit", "Timing and latencies"; the install figure there is for the unrolled AES
    and is checked in zonal-gateway only). The unmutated design's worst zeroize is 10
    cycles; with the fault 3 of 40 zeroizes take 12, since a take of another context's job
    inside the drain wait restarts it.
  ``M07`` (control, ``jice_wdma_wgen.sv`` 220: pad and skip modes left at once) still
    survives. With the fault the mode register stays in its run mode; in that mode, once a
    job's bytes have ended, a beat takes no byte and a burst's first beat with no byte left
    drops the burst, which is what the pad and skip modes do, so the fault looks
    equivalent. An eqy proof over the module's ports was tried and did not pass: eqy's
    partitions carry no assumptions on the inputs, and its counterexamples use inputs the
    module's rules exclude (a block other than a job's end block with fewer than 16
    bytes). No proof file is committed; the row stays a survivor.
  ``M28`` (data, ``jice_rdma_fld.sv`` 270: the read DMA's byte mask) is killed by
    ``top_gcm_spec``: the AXI memory agent now answers every byte never written with a
    fixed pseudo-random value of its address instead of zero, so the bytes that follow a
    480-bit or 64-bit IV read through its pointer reach the IV hash unmasked and the tag
    and ciphertext differ from the published ones.
  ``M29`` (data, ``jice_sched.sv`` 184: every queue with queue 0's AxCACHE) is killed by
    ``top_gcm_spec``: the agent now checks AxCACHE and AxPROT of every AR and AW against the
    setting of the queue whose ring or job buffer the burst touches (regions registered by
    the queue sequences, dropped when the job's completion is taken; a burst outside every
    region is counted, not checked: ``top_malformed`` and ``top_flush`` have 36 and 9 such
    bursts in body-controller, not yet explained). ``top_random``, the row's earlier test, draws the same AxCACHE for
    both queues of body-controller with its seed, so the fault survives it.

Mutants run again on commit ``482cf21``
  ``make mutants MUTANTS="M01 M06 M07 M14 M16 M28 M29"`` on a ``git archive`` copy of the
  commit: M06 killed by
  ``top_install_hpow``, M16 killed at its statement's new place in ``jice_wrr_arb.sv``, M14
  equivalent by eqy, M01, M07, M28 and M29 survive, so the target fails (results in
  ``dv/mutants/mutants.tsv``). The other 23 faults were not run again on this commit.

The figures below are of the earlier run.

What was run
  ``make mutants`` was run on the design, tests and benches of commit
  ``76353984d8fa30270724cce58fd631e39ed0fa21``, exported with ``git archive`` into a folder
  of its own, with ``scripts/mutants.py`` and ``dv/mutants/`` as they stand beside these
  figures. Commands: ``make mutants BUILD=build/mutants JOBS=1`` (all 30);
  ``scripts/mutants.py run --table <copy of the table with another test>`` for survivors
  tried against a stronger test of the suite (below); ``make mutants MUTANTS=M14 JOBS=2``
  for the equivalence proof. Neither target is in CI yet; nothing here was run by CI.
  ``make accept`` (10,000 jobs) and ``make formal`` were not run.

Formal properties and their concurrent assertions
  Checked again against the cells as they stand with this document (commit ``8f5bfeb``):
  every ``assert`` of ``dv/formal/fv_*.sv`` has a concurrent assertion of the same
  condition in its cell, which ``tb_common`` runs in Verilator with assertions on (``make
  test``, the ``common_*`` tests). The six properties an earlier check listed as missing or
  weaker (the credit counter's ``avail_a`` and ``count_start_a``, the FIFO's
  ``valid_count_a``, ``ready_count_a`` and ``order_a``, the weighted arbiter's fairness
  bound) were added to the cells since; none is missing now.

  =============================  ==========================================================
  Proof (``dv/formal``)          Concurrent assertion in the cell
  =============================  ==========================================================
  ``fv_credit``                  ``jice_credit``: ``count_max_a``, ``avail_a``,
                                 ``count_start_a`` (the count is ``MAX`` in the first cycle
                                 after reset), ``count_track_a``
  ``fv_fifo`` (flop storage)     ``jice_fifo``: ``count_max_a``, ``valid_count_eq_a`` (flop
                                 storage; ``valid_count_a`` is the one direction that also
                                 holds with RAM storage), ``ready_count_a``,
                                 ``count_track_a``, ``out_hold_a`` with ``out_stable_a``;
                                 ``order_a`` and ``order_count_a`` against a shadow queue
                                 (simulation only), the run-time form of the proof's tracked
                                 word
  ``fv_rr_arb`` (RR and WRR)     ``jice_wrr_arb`` (``jice_rr_arb`` is its wrapper with unit
                                 weights): ``gnt_onehot_a``, ``gnt_valid_a``, ``gnt_idx_a``,
                                 ``gnt_requested_a``, ``gnt_work_a``, ``fair_a`` (takes of
                                 others against the sum of the other requesters' weights,
                                 each the largest since the wait began: with the proof's
                                 constant weights the proved bound, ``N - 1`` for unit
                                 weights)
  =============================  ==========================================================

  ``make formal`` was not run for this check.

Mutants (``make mutants``)
  The 30 rows of ``dv/mutants/mutants.tsv`` are deliberate test faults, each applied to a
  copy of the tree and run against its test in body-controller (the smallest shipped
  configuration; every drawn line is in it). Every baseline passed. 23 faults are killed
  (12 of the 15 in control logic, 11 of the 15 in the datapath), by a check, an assertion
  or the watchdog; no fault failed to build, timed out or was stale (M16's text had moved
  from the drawn line 64 to line 65, and the run says so). M15 survives ``top_gmac_empty`` and is
  killed by ``top_random``, which the table now names. Survivors, and what was done:

  ``M01`` (control, ``jice_sched_jtab.sv`` 175, drain query counts other contexts' jobs)
    survives ``top_keys``: the fault only delays an install or zeroize while other contexts'
    jobs are dispatched; no test bounds that latency. A check is requested.
  ``M06`` (control, ``jice_ctx_keyport.sv`` 315, install sets no hold) survives
    ``top_keys`` and ``top_install_hpow``: no test has a job of the context dispatched
    inside the install window. A test is requested.
  ``M07`` (control, ``jice_wdma_wgen.sv`` 220, pad and skip modes left at once) survives
    ``top_gcm_spec``, ``top_errors`` and ``top_err_last_beat``, which reach those modes
    (coverage data of a run on commit ``7635398``): the run mode's end-of-data handling
    gives the same beats, so the fault may be equivalent; not proved.
  ``M14`` (data, ``jice_sched_pf.sv`` 390, carry into the address bits above bit 31) survives
    ``top_random``: in body-controller those bits are above ``AXI_ADDR_W`` and unused.
    ``dv/mutants/M14.eqy`` states the proof with the wrapper ``eq_sched_pf.sv``. Run with
    ``make mutants MUTANTS=M14 JOBS=2``, eqy proved 3,631 of 3,663 partitions and failed on
    the 32 high bits of the unobserved 64-bit address, still matched under the port name
    ``u_pf.drd_req_addr_o``; that name is now also excluded from matching in the file, and
    the proof has not been run again. Until it passes, M14 is a survivor.
  ``M24`` (data, ``jice_route.sv`` 84, the route stage's byte mask) survives ``top_gcm_spec``:
    the read DMA already zeroes the bytes past a block's length; waived in
    ``dv/mutants/waivers.txt`` until the inline path, the other source of these tokens,
    exists.
  ``M28`` (data, ``jice_rdma_fld.sv`` 270, the read DMA's byte mask) survives
    ``top_gcm_spec`` and ``top_accept``: the route stage masks again, and the memory model
    reads unwritten bytes as zero, so the bytes past a buffer are zero anyway. A non-zero
    memory fill is requested.
  ``M29`` (data, ``jice_sched.sv`` 177, every queue with queue 0's AxCACHE) survives
    ``top_random``: no check compares AxCACHE or AxPROT with the queue's setting. A check is
    requested.

  ``make mutants`` therefore fails: survivors without a test or proof remain.
