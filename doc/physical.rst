Gersau-FAU physical design
==========================

The block is taken from RTL to routed layout by the OpenROAD flow scripts
(``$FLOW_HOME``) on the ASAP7 platform. One ``syn/config.mk`` and one
``syn/constraint.sdc`` serve synthesis, layout and every run of ``make pnr``.
Results and the make targets that measured them are in ``README.md``.

Constraints
-----------

``clk`` has a period of 2.5 ns. Every input and output port except the clock
carries a maximum and a minimum external delay. The maximum delays split a
path between two units into a part in the driving unit, 100 ps of wire and a
part in the receiving unit, which add up to the period.

=====================================  =================  =================
Ports                                  input delay (max)  output delay (max)
=====================================  =================  =================
every port not listed below            1300 ps            1300 ps
bank requests, requester side          \-                 1700 ps
bank requests, banks side              900 ps             \-
bank grants, banks side                \-                 900 ps
bank grants, requester side            1700 ps            \-
APB4 (``apb_fau_*``, ``fau_apb_*``)    900 ps             900 ps
``ready`` of a unit                    400 ps             \-
=====================================  =================  =================

The minimum input delay is 40 ps and the minimum output delay -40 ps on every
port.

Most ports give 1200 ps to each side. A bank request and its grant cross the
arbiter of ``fau_store_banks`` in the same cycle, so that path is split in
three: 800 ps in the requester (the ALU, the fill buffer, the partial sums or
the outbound path), 700 ps in the arbiter and 800 ps back in the requester,
with 100 ps of wire each way. APB4 answers in the access phase and is split
the same way, with the register file in the middle. ``ready`` is a flop at the
top level, and its fan-out to the units is given 300 ps. The requests are
``alu_rd_valid``, ``alu_rd_addr``, ``alu_wr_valid``, ``alu_wr_addr``,
``snp_req``, ``fill_req``, ``fold_req``, ``wb_req`` and ``bank_req`` on the
banks and the requesters, and ``alu_store_rd_valid``, ``alu_store_rd_addr``,
``alu_store_wr_valid`` and ``alu_store_wr`` on the ALU. The grants are the
matching ``*_gnt`` ports and ``store_alu_rd_gnt``.

The external delays are counted from the clock pin of one of the design's
flops (``-reference_pin``), not from the ideal clock edge. In the block every
port of a unit is driven and captured by flops of the same clock tree, so the
flop at the far end of a port sees the same insertion delay as the flops
inside the unit. Counted from the ideal edge, the whole insertion delay of a
module run's tree would show up as a hold violation on every input that
reaches a flop or macro with little logic in between, and hold repair would
buffer each of them. Before clock tree synthesis the reference pin has no
latency, so synthesis and placement see the ideal edge. After it the port
delays move with the insertion delay of each corner. The reference is the
first flop that the timer lists, so the skew between it and the other flops
of the run is still seen by the port checks and repaired like any other skew.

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

Paths between units
-------------------

After the usual reports, ``make synth`` lists every connection between two
units that ``make pnr`` lays out alone: the units of ``fau_top``, with the
store split into its five submodules. For each connection it gives the number
of crossing pins, the worst slack through them with the part of that path on
each side of the boundary, and the largest part on each side over all
crossings. A second list gives, for each unit, the worst path of every chain
of units that enters and leaves it in the same cycle. The parts are measured
before placement, so the wire allowance is not yet spent.

A crossing fits when its part in the driving unit is within the driver's
budget and its part in the receiving unit within the receiver's. Measured on
the full-size netlist at WC (``make synth``), the sixteen connections below
do not fit. The default budget is 1200 ps on each side, and the bank requests
and grants have 800 ps in the requester.

========================  =============  ===============  ===========  ==========================================
Connection                driving part   receiving part   worst slack  Path
========================  =============  ===============  ===========  ==========================================
partial sums to outbound  536 ps         1720 ps          +262.7 ps    fold slot through the outbound path and
                                                                       the bank arbiter to the ALU stall and the
                                                                       scheduler's next-head update
outbound to banks         737 ps         1515 ps          +262.7 ps    same path
banks to ALU              913 ps         1324 ps          +262.7 ps    same path, from the grant
banks to scheduler        93 ps          2057 ps          +349.8 ps    bank hold through the issue pick into
                                                                       the next-head update
ALU to banks              456 ps         1645 ps          +477.9 ps    read request through the grant and the
                                                                       stall
fill to banks             974 ps         563 ps           +1085.7 ps   fill header through the tags to the
                                                                       fill request
scheduler to ingress      1355 ps        435 ps           +715.9 ps    stall through the issue stage to the
                                                                       free list of ingress
scheduler to sync         1572 ps        174 ps           +754.0 ps    stall to the recheck FIFO
scheduler to tags         1714 ps        1998 ps          +385.3 ps
agent to fill             1879 ps        352 ps           +407.9 ps
agent to outbound         1434 ps        448 ps           +617.7 ps
outbound to tags          1520 ps        610 ps           +617.7 ps
partial sums to tags      1766 ps        1063 ps          +312.0 ps    tag lookup through the partial sums and
                                                                       back into the tags
tags to partial sums      1131 ps        1433 ps          +312.0 ps    same path
ALU to tags               347 ps         1317 ps          +909.5 ps
fill to tags              539 ps         1289 ps          +1085.7 ps
========================  =============  ===============  ===========  ==========================================

Each of them needs a register at the boundary or logic moved across it,
which this release does not have, and a module run that holds one of its
ends cannot close setup on that port. The longest is the first: 2.23 ns
before placement across five layout runs, where the budgets leave 2.1 ns
once four wire allowances are taken off. The other connections fit.

Layout runs
-----------

The full-size block synthesizes to about 434,000 cells and the reduced-size
block to about 173,000, both far beyond what the flow routes in an hour on the
project's machines. ``make pnr`` therefore lays out the reduced-size build one
module at a time, and the store one submodule at a time, because its line-wide
paths do not shrink with the table sizes. Each module is a run of its own,
with its ports on the die edge and the external delays of
``syn/constraint.sdc`` on every port.

The budgets of ``syn/constraint.sdc`` let each run close its own part of a
path between units. They hold only where the parts add up, which
``make synth`` checks on the full-size netlist (see Paths between units).

Hold repair raises the resizer's buffer limit from 20% of the cells to 100%
(``syn/hold_repair.tcl``, sourced before clock tree synthesis and before
global routing). The clock of the eight macros of ``fau_store_banks`` arrives
about 130 ps after that of its flops, so the macro data pins that are driven
straight from ports still fail hold against the reference flop, and the run
needs buffers for about 45% of its cells.

``fau_store_partial`` has more port bits than the edge of a 40% core holds,
so its run uses a core utilization of 35%. The eight macros of
``fau_store_banks`` take most of its core. At 40% detailed placement found no
site for two wire buffers between them, and at 30% with 2 um halos the power
grid left an M2 channel above a macro unconnected (PDN-0179), so its run uses
30% and 4 um halos.

===========================  ======================================================
Setting                      Reason
===========================  ======================================================
``CORE_UTILIZATION = 40``    room for buffers, hold repair and routing
``PLACE_DENSITY = 0.55``     spreads the cells over the core
``MACRO_PLACE_HALO = 2 2``   keeps standard cells off the macro pins (4 4 for
                             ``fau_store_banks``)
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
the detailed router, one row per run, and fails on a missing report, on a
figure it cannot read, and on a run that is not clean. A run without figures
is printed with the last stage that has a log. A run is clean when every net is routed,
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
