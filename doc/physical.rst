Gersau-FAU physical design
==========================

The block is taken from RTL to routed layout by the OpenROAD flow scripts
(``$FLOW_HOME``) on the ASAP7 platform. One ``syn/config.mk`` and one
``syn/constraint.sdc`` serve synthesis, layout and every run of ``make pnr``.
Results and the make targets that measured them are in ``README.md``.

Constraints
-----------

``clk`` has a period of 2.5 ns. Every input and output port except the clock
carries a maximum and a minimum external delay.

==========================  ========
Constraint                  Value
==========================  ========
clock period                2500 ps
input delay, maximum        500 ps
input delay, minimum        40 ps
output delay, maximum       500 ps
output delay, minimum       -40 ps
==========================  ========

The only timing exception is a false path from ``rst_n``. The reset is
asserted asynchronously and released through ``fau_reset_sync``, so the port
itself has no timed path. Before placement ``make synth`` also turns off
recovery and removal checks, because the synchronized reset is not yet
buffered. The layout runs keep them.

Timing is checked at two corners. WC uses the slow (SS) Liberty files and BC
the fast (FF) ones, and both corners are checked for setup and for hold.

Synthesis
---------

The RTL is read by the slang front end with ``SYNTHESIS`` defined, which
selects the macro branch of ``fau_ram_1p`` and ``fau_ram_1r1w``. Arrays over
4,096 bits become fakeram and fakeregfile macros, smaller ones stay in flops.
The design is mapped module by module (``SYNTH_HIERARCHICAL``), because ABC
did not finish on the flattened full-size netlist. ``FAU_REDUCED=1`` on the
make command line passes ``-DFAU_REDUCED`` to the front end.

Layout runs
-----------

The full-size block synthesizes to about 438,000 cells and the reduced-size
block to about 172,000, both far beyond what the flow routes in an hour on the
project's machines. ``make pnr`` therefore lays out the reduced-size build one
module at a time, and the store one submodule at a time, because its line-wide
paths do not shrink with the table sizes. Each module is a run of its own,
with its ports on the die edge and the external delays of
``syn/constraint.sdc`` on every port.

A module run budgets 500 ps on each side of every port. Paths that cross
units are timed whole only in ``make synth`` at the top level, before
placement.

The minimum external delays are measured from the ideal clock edge at the
port, while the flops and macros of a module sit behind its clock tree. A port
that is captured with little logic in between therefore fails hold by about
the insertion delay of the tree, and hold repair buffers it. In the block the
same port is driven by a flop of the same tree, so this repair is an artifact
of the cut and makes the module runs pessimistic in area. Where a module has
more than about a thousand such ports (ingress, egress, the ALU, the agent and the store's tags
and banks), the repair needs more buffers than the resizer's default limit of
20% of the cells and stops with RSZ-0060. ``syn/hold_repair.tcl``, sourced
before clock tree synthesis and before global routing, therefore raises that
limit to 100%. The SDC is unchanged.

``fau_store_partial`` has more port bits than the edge of a 40% core holds,
so its run uses a core utilization of 35%. The eight macros of
``fau_store_banks`` take most of its core, and at 40% detailed placement
found no site for two wire buffers between them, so its run uses 30%.

===========================  ======================================================
Setting                      Reason
===========================  ======================================================
``CORE_UTILIZATION = 40``    room for buffers, hold repair and routing
``PLACE_DENSITY = 0.55``     spreads the cells over the core
``MACRO_PLACE_HALO = 2 2``   keeps standard cells off the macro pins
``HOLD_SLACK_MARGIN = 10``   covers the step from global to detailed routing
buffer limit 100%            hold repair on the ports of a module run
incremental repair on        the repair after global routing sees routed
                             parasitics
===========================  ======================================================

``repair_timing`` runs over both corners after clock tree synthesis and again
after global routing. Setup is repaired where it is worst (WC) and hold where
it is worst (BC).

``syn/pnr_figures.tcl`` reads each finished run with the parasitics extracted
by the flow and writes cells, macros, core area, utilization, unrouted nets
and the worst and total negative slack for setup and hold at each corner.
``syn/pnr_report.py`` prints them together with the last violation count of
the detailed router, and fails on a missing report, on a figure it cannot
read, and on a run that is not clean. A run is clean when every net is routed,
the router reports no violation and neither corner has negative setup or hold
slack.

Gate-level simulation
---------------------

``make gates`` synthesizes the reduced-size top level and runs its netlist
twice.

* Verilator runs ``directed_amoadd`` and ``rand_amoadd_few_lines`` of the
  top-level testbench against the testbench's own reference model. Yosys
  first reads the typical-corner Liberty files, flattens the netlist and
  writes it out, and the macros stay instances of the models in ``dv/gates``.
  The checkers of ``rtl/chk`` are not bound, because the netlist has none of
  the signals they watch.
* Icarus starts the netlist from unknown values, with the platform's cell
  models and the macro models of ``dv/gates``. ``fau_gates_reset_tb`` drives
  the valid inputs low and the payloads unknown, releases ``rst_n`` and checks
  on every cycle that ``fau_ready``, the request credit, the response valid,
  every home channel valid and ready, ``fau_apb_pready``,
  ``fau_apb_pslverr`` and ``fau_soc_irq`` are known, and that ``fau_ready``
  is set by the end of the run.

The macro models hold their read data until the next read, as the RAM
wrappers do. An unknown enable or address makes the read data unknown or
spoils the whole array, so an unknown state is never hidden by the models.
