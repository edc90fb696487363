Synthesis and timing
====================

The design is synthesized for ASAP7 with the stock OpenROAD flow (ORFS) and timed with
OpenSTA at the slow corner against the specification's clocks: 500 MHz (2 ns) for the core
clock ``clk_i`` and 100 MHz (10 ns) for the APB clock ``pclk_i``. ``make synth`` does this for
the whole ``jice_top``, ``make synth-unit`` for one unit as top. Nothing the flow writes is
committed; it all goes to ``build/synth/``.

.. contents::
   :local:

What is run and what is not
---------------------------

Run:

* ORFS synthesis (the flow's ``synth`` step: Yosys with the slang front end, abc mapping to
  the ASAP7 RVT cells at the slow corner, the flow's netlist checks, ``1_synth.odb``).
* OpenSTA on the synthesized netlist: setup at the slow corner (WC: SS, 0.63 V, 100 C) and,
  for information, hold at the fast corner (BC: FF), both with ideal clocks.

Not run:

* No floorplan, placement, clock tree synthesis or routing (``make pnr``, the release
  check, is a separate target and is not part of this document's figures).
* No wire parasitics: the netlist is not placed, so every delay is a cell delay into pin
  loads. Wires add delay after placement; the slack figures below are therefore optimistic
  by the wire delay of each path, and a path with little slack here may fail after layout.
* No buffering beyond abc's own: high-fanout nets (the reset above all) exceed the Liberty
  slew and capacitance limits until the layout steps buffer them. The report lists them.
* No recovery or removal check: the synchronized resets fan out to every flop without a
  buffer tree before placement (the reset net's slew is several times the Liberty limit), so
  those checks are left to the layout steps.
* Hold at the fast corner is computed with ideal clocks (no skew) and is information only:
  hold is fixed by the layout steps after clock tree synthesis, and a hold figure before it
  does not sign anything off.
* No scan-mode timing: ``test_en_i`` is held low (functional mode).

Targets
-------

``make synth [CONFIG=zonal-gateway|body-controller]``
  ``jice_top`` with the configuration's parameters (default ``zonal-gateway``, the main
  configuration) and ``syn/jice_top.sdc``. Flow folder ``build/synth/<config>/jice_top/``.

``make synth-unit UNIT=<module> [CONFIG=...] [SDC=<file>]``
  One module as top (``syn/unit.sdc`` unless ``SDC`` names another file), with the
  configuration's values mapped onto the module's parameters:

  ==============  ===================================================================
  Module          Parameters from the configuration
  ==============  ===================================================================
  ``jice_top``    every line of ``cfg/<config>.cfg``
  ``jice_aes``    ``UNROLLED`` = ``AES_UNROLLED``, ``KS_MASK`` = ``AES_KS_MASK``
  ``jice_ghash``  ``LANES`` = ``GHASH_LANES``, ``MUL_STAGES`` = ``GF_MUL_STAGES``,
                  ``NUM_SLOTS`` = ``JOB_SLOTS + INLINE_FRAMES``
  any other       none: the module's defaults
  ==============  ===================================================================

  Flow folder ``build/synth/<config>/<module>/``.

Both run ``syn/synth.sh``, which:

#. reads the configuration through ``scripts/cfg_params.sh`` (a line it cannot parse stops
   the run);
#. flattens ``rtl/jice.f`` (``-f`` lists, ``+incdir+``, ``//`` comments; any other option
   or a missing file stops the run) into the flow's ``VERILOG_FILES`` and
   ``VERILOG_INCLUDE_DIRS``, writes them with the top, its parameters and its SDC into
   ``design.mk`` in the flow folder, and runs
   ``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk synth`` there, from an empty
   folder each time (log ``flow.log``);
#. runs OpenSTA (``syn/sta.tcl``) on ``results/asap7/<top>/base/1_2_yosys.v`` with the
   Liberty views of both corners as the flow lists them, writing ``sta/timing.rpt`` and
   ``sta/summary.txt``;
#. prints the parameters, the cell count and area (Yosys ``stat`` with the Liberty areas,
   before placement), the setup WNS, TNS and number of failing endpoints, the hold WNS, the
   number of unconstrained endpoints, and the five worst paths and the five worst
   register-to-register paths (slack, logic levels, of which buffers, kind, start and end).

The target fails (non-zero exit) when the flow fails; when the netlist, the cell report, the
timing report or any of its sections is missing or incomplete; when OpenSTA exits with an
error; when ``check_setup`` finds a port without a delay, a register without a clock, a
register with several clocks or a combinational loop; when a path between the two clocks is
timed outside the CDC limits of the SDC (an unintended crossing); and when any setup path
fails at the slow corner (exit status 2, after the reports are printed). A missing report is
never a pass.

Sections of ``sta/timing.rpt``: ``check_setup``; setup summary; the 20 worst paths, one per
endpoint, as one line each; the 20 worst register-to-register paths (flops and RAM macros at
both ends); the five worst of each in full (fanout, slew, capacitance per stage); clock
crossings (``jice_top`` only); hold summary; Liberty slew and capacitance violations (first
20); and a closing ``=== end``.

Register names in the reports are those of the synthesized netlist: the RTL hierarchy joined
by ``.``, with the cell suffix of Yosys (``$_DFFE_PP_`` and the like) removed. Yosys names a
register that drives a module output directly after that output (``dst_req_data_q`` of
``jice_hs_cdc`` appears as ``dst_req_data_o``).

Flow settings: ``syn/config.mk``
--------------------------------

``syn/config.mk`` is the flow's ``DESIGN_CONFIG``; it includes the ``design.mk`` that
``syn/synth.sh`` writes for the run.

==========================  =================================================================
Setting                     Value and reason
==========================  =================================================================
``PLATFORM``                ``asap7``
``SYNTH_HDL_FRONTEND``      ``slang``: the SystemVerilog front end (packages, structs,
                            interfaces of the design)
``VERILOG_DEFINES``         ``-DJICE_ASAP7 -DSYNTHESIS``: the wrappers map RAMs to the ASAP7
                            macros and the clock gate to ``ICGx1_ASAP7_75t_R``; assertions
                            are removed
``VERILOG_TOP_PARAMS``      the configuration's values (table above)
``SYNTH_ARGS``              ``-noabc``: skips Yosys's generic gate mapping inside ``synth``
                            (the flow's abc pass with the Liberty cells still maps the
                            logic); with it, adders become ripple-carry chains
``ADDER_MAP_FILE``          empty: no mapping of adders to the platform's full-adder cells,
                            which would also force ripple carry
``ABC_CLOCK_PERIOD_IN_PS``  2000: abc's delay target, the core clock period
``CORNER``                  ``WC`` (slow corner) for synthesis; ``CORNERS = WC BC`` with
                            ``WC_LIB_FILES`` and ``BC_LIB_FILES`` (the corner's cells plus the
                            macros) for the timing of later steps
``ADDITIONAL_LEFS/LIBS``    the nine ``fakeram7_*`` and three ``fakeregfile_*`` macros of
                            ``jice_ram_macro_pkg``; the front end treats them as black boxes
``MACRO_PLACE_HALO``        ``2 2`` (layout steps only)
``NUM_CORES``               4: the machine is shared with simulation runs
==========================  =================================================================

The flow's memory limit (``SYNTH_MEMORY_MAX_BITS``, 4,096 bits) is left at its default: an
array above it that is not behind a RAM wrapper stops the synthesis.

Constraints
-----------

ASAP7's Liberty views are in ps and fF, so the SDC files are too.

``syn/jice_top.sdc``
~~~~~~~~~~~~~~~~~~~~

* Clocks: ``clk`` on ``clk_i``, period 2000 ps; ``pclk`` on ``pclk_i``, period 10000 ps.
* Ports: every APB4 port (``psel_i`` .. ``pprot_i``, ``presetn_i``, ``prdata_o``,
  ``pready_o``, ``pslverr_o``) is timed against ``pclk``, every other port against ``clk``;
  input and output delays are 30% of the port's clock period (600 ps, 3000 ps), leaving 70%
  to the engine. Inputs are driven by a ``BUFx2`` cell, outputs loaded with 3.9 fF (about
  four cell inputs, the platform's synthesis load).

Exceptions, each with its reason:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Exception
     - Reason
   * - ``set_case_analysis 0`` on ``test_en_i``
     - Functional mode. ``test_en_i`` forces the clock gates open and routes the reset inputs
       around the reset synchronizers for scan; scan timing is not part of this flow.
   * - ``set_false_path -from {rst_ni presetn_i}``
     - The reset inputs are asserted asynchronously (no timing needed) and released through
       ``jice_rst_sync`` in each domain, whose two flops resolve the asynchronous release. The
       synchronized resets that leave ``jice_rst_sync`` are not excepted.
   * - ``set_max_delay 2000 -ignore_clock_latency`` from ``*src_req_data_q*`` and from
       ``*src_req_q*`` to clock ``clk``
     - ``jice_hs_cdc`` request word and request level (``pclk`` to ``clk``). The held bus is
       sampled by the destination only after the synchronized request level has risen, at
       least two destination cycles after the bus was loaded, and does not change until the
       level falls again. One destination period keeps the bus inside that window whatever
       the phase of the two clocks; the level gets the same limit so that it never arrives
       later than the bus it announces. A limit, not a false path.
   * - ``set_max_delay 10000 -ignore_clock_latency`` from ``*dst_rsp_data_q*`` and from
       ``*dst_ack_q*`` to clock ``pclk``
     - The same for the response word and the acknowledge level (``clk`` to ``pclk``).
   * - ``set_false_path -hold`` between ``clk`` and ``pclk``, both ways
     - The clocks are asynchronous, so hold between them has no defined edge relation; the
       handshake keeps each bus stable for several destination cycles around its sampling
       edge.

The CDC constraints start at the source registers of ``rtl/common/jice_hs_cdc.sv``, by name
pattern, and end at any register of the other clock: synthesis renames the destination
registers after the outputs they drive, and nothing else of the other domain reads these
registers. A pattern that matches no cell stops the SDC with an error, so a renamed register
cannot leave the crossing silently unconstrained.

The two clocks are not declared with ``set_clock_groups -asynchronous``, and the limits use
``-ignore_clock_latency`` rather than ``-datapath_only``: OpenSTA 3.1.0, the flow's timer,
rejects ``set_max_delay -datapath_only`` as an unknown option, and it gives a clock group
precedence over ``set_max_delay``, so with the clock groups declared the CDC buses would not
be timed at all (checked on a two-flop netlist: "No paths found"). Without the clock groups,
any other path between the clocks is timed at the closest edges in the capturing clock's
path group; ``syn/sta.tcl`` counts such paths and the target fails on any (an unintended
crossing). ``-ignore_clock_latency`` is the SDC form of a data-path-only limit; before clock
tree synthesis the two are the same.

``syn/unit.sdc``
~~~~~~~~~~~~~~~~

A unit synthesized alone: ``clk`` on ``clk_i``, 2000 ps; input and output delays of 30% of the
period on every other port (the neighbouring units inside ``jice_top`` are taken to use 30% of
the cycle on their side); the same driving cell and load; ``set_false_path -from rst_ni``
(inside ``jice_top`` the unit's reset comes from the core ``jice_rst_sync``, whose release is
timed there; alone, the reset port has no clock relation to time). A path that fails only
through the 30% port budget is shown with kind ``in-r`` or ``r-out`` and is a question of the
unit's boundary, not of its pipeline.

Measured results
----------------

RESULTS

Known weaknesses of these figures
---------------------------------

* No wire delay (above): the slacks are upper bounds on what layout will give.
* Path logic levels count every cell between the start and end points, buffers and
  inverters included; the buffer count is given beside it.
* The macros' Liberty views exist at one corner only and are used at both.
* The flow's fast-corner cell list mixes two releases of the ASAP7 SIMPLE library, and
  OpenSTA warns that some XOR/XNOR arcs of one are missing in the other; this affects only
  the information-only hold figure.
* The ``-noabc`` setting is taken from the tool notes of the project's machines; it was not
  measured again here.
