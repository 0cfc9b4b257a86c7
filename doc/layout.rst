Albany-PTR layout notes
=======================

We lay the gate out with the stock OpenROAD flow scripts on ASAP7 at 360 MHz
(2,777 ps), from one flow configuration (syn/config.mk) and one constraint
file (syn/constraints.sdc). The small build (4 accounts, 256 instruments, 512
open orders) has about 74,000 cells after synthesis and about 91,000 after hold
repair, more than detailed routing can hold in the 23 GB of our machines. The
sign-off layout is therefore made unit by unit, each unit at the sizes of the
small build. The default build (16, 1,024, 4,096) is synthesized and timed
whole, and taken through placement.

.. list-table::
   :header-rows: 1

   * - Run
     - Sizes
     - Stages
     - Make target
   * - sign-off layout
     - the eight units at 4, 256, 512
     - synthesis to finish for each unit, then timing with the extracted
       parasitics
     - ``make pnr``
   * - default placement
     - whole gate at 16, 1,024, 4,096
     - synthesis to detailed placement, then timing with placement parasitics
     - ``make pnr-default-place``
   * - timing between units
     - 4, 256, 512
     - prg_top assembled from the routed units with their parasitics, timed
       in OpenSTA
     - ``make pnr-cross``
   * - gate-level test
     - 4, 256, 512
     - prg_top with every unit replaced by its routed netlist, in Icarus
     - ``make gls``
   * - gate-level test with routed delays
     - 4, 256, 512
     - as above, with each unit's delays at the slow or fast corner, at 2,777 ps
     - ``make gls-sdf-slow``, ``make gls-sdf-fast``

These targets take hours and are not part of CI. ``make -j2 pnr`` lays out
two units at a time, which fits in 23 GB, because detailed routing of
prg_ledger and prg_oot takes up to 8.1 and 7.2 GB. ``make pnr-report`` repeats
the sign-off checks on finished layouts, and ``make pnr-cross`` repeats the
timing between units.

Units
-----

``PRG_UNIT`` selects the top module of a run, and the configuration passes each
unit the size parameters it has. Everything prg_top contains besides the units
is one AND gate (``init_done``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Flops
     - Macros
   * - prg_ingress
     - 3,170
     - 824
     - none
   * - prg_ref
     - 9,976
     - 1,598
     - 10 fakeram7_256x32, 2 fakeregfile_128x64
   * - prg_check
     - 11,261
     - 1,090
     - none
   * - prg_oot
     - 17,565
     - 2,468
     - 6 fakeregfile_128x64
   * - prg_ledger
     - 8,875
     - 795
     - 24 fakeregfile_128x64
   * - prg_rate
     - 8,018
     - 962
     - none
   * - prg_egress
     - 5,441
     - 1,578
     - none
   * - prg_csr
     - 13,950
     - 2,172
     - none

Flow settings
-------------

- Synthesis reads the RTL through slang with ``PRG_ASAP7_MACROS`` defined, so
  arrays of more than 4,096 bits map to fakeram7 and fakeregfile macros.
- The core is sized for 35% utilization with an aspect ratio of 1, and global
  placement aims at a density of 0.58. Macros keep a 2 um halo. prg_ref gets
  25%, because its twelve macros and their halos took 44% of a core sized for
  35% and detailed placement found no site for 26 cells between them.
- The flow times the slow corner (WC, SS libraries) and the fast corner (BC,
  FF libraries).
- Timing repair after clock tree synthesis must keep 150 ps of setup slack
  while it repairs hold, and leaves 10 ps of hold margin. It runs from
  syn/cts_repair.tcl instead of the flow's own step, with a budget of 50%
  added buffers instead of 20%, because prg_csr needed more than 3,000 hold
  buffers and the flow's step stopped 4 ps short.
- The macro placer of the flow places the macros of every unit but
  prg_ledger. It packed prg_ledger's 24 tiles into one block, and clock tree
  synthesis then put a leaf buffer for their clock pins inside it, further
  from a legal site than detailed placement may move a cell. At the default
  size it ran for over half an hour on 480 macros without a result. In both
  cases syn/macro_grid.tcl places the macros in fixed rows at the bottom of
  the core, in dictionary order of their names, with a channel of 40
  standard-cell rows under every row of macros. The
  default build also skips the floorplan's timing repair, which works on
  wire-load estimates. There the ledger's address and strobe nets, each
  reaching 384 macros before buffering, missed by 4.5 ns, and the repair made
  no progress in 40 minutes.

Unit port budgets
-----------------

A unit laid out on its own gets the budgets of the gate's ports on its own
ports: 1,100 ps of input delay and 1,100 ps of output delay, with a 50 ps
minimum input delay. The constraint file makes three exceptions, each for a
port that starts or ends at a register in the neighbouring unit.

.. list-table::
   :header-rows: 1

   * - Ports
     - Budget
     - Reason
   * - ``i_event_s4`` to ``i_event_s7``
     - 600 ps input delay
     - driven straight from prg_ingress's pipeline registers
   * - ``i_s7_long_room``, ``i_s7_short_room``
     - 600 ps input delay
     - driven straight from prg_check's stage-7 registers
   * - ``o_saturation_event``
     - 300 ps output delay
     - only sets a sticky status flop in prg_csr, through one gate

At the gate's own ports, ``o_order_tready`` is formed from ``i_fwd_tready``
and ``i_rej_tready`` through one gate and is budgeted with the ordinary
1,100 ps output delay, so whatever drives the gate must take it as late as
1,677 ps after the edge.

600 ps covers up to 300 ps of clock tree latency at the launching register,
its 150 ps clock-to-output and the wire. With the uniform budgets the
open-order table's stage-7 report match (about 650 ps of logic from the event
slot to its outputs) missed by 60 ps, and the ledger's limit compares and
saturation event missed by 38 to 191 ps.

Paths that cross units, such as the stage-7 chain from the open-order table
through the ledger to the final verdict, are not timed by the unit layouts.
They are timed on the assembled units, as described under Timing between
units, and ``make synth`` times them in the whole default build, without
wires. The whole small build was last timed with global-route wires before
the register block gained write strobes, and that figure is given under
Results.

Hold repair and the port-to-port paths
--------------------------------------

The constraints give every input a minimum delay of 50 ps from the ideal
clock, while the clock trees have 100 to 300 ps of latency in the units and
320 to 770 ps in the whole small build. Every path from an input to a flop
therefore needs added delay, and units that capture many inputs straight into
flops need thousands of hold buffers (prg_csr captures the open-order debug
row and the write data). In the whole gate three inputs also reach outputs
through logic alone (``i_rst_n`` gates the ready and valid outputs, and the
output treadys make ``o_order_tready``). With the flow's default setting the
hold buffers went onto the trunk that these paths share with the flop
branches, and ``o_fwd_tvalid`` failed setup by 4.7 ps after clock tree
synthesis. With 150 ps of setup margin required during hold repair, the same
placement gave +46.7 ps at the slow corner and +6.6 ps of hold slack at the
fast corner.

Sign-off checks
---------------

``make pnr`` lays out each unit and then runs syn/pnr_report.py, which times
every routed unit in OpenSTA with the parasitics that OpenRCX extracted at the
finish step and reads its detailed-route log. It prints a column per unit and
the worst and total figures, and it fails when a unit has no layout, when a
report or log line is missing or cannot be parsed, and when any of the
following holds for a unit:

- setup or hold slack is negative at either corner,
- the detailed router leaves a DRC violation,
- a signal net with more than one pin has no wire.

``make gls`` builds prg_top from its RTL with every unit replaced by its
routed netlist (6_final.v), the ASAP7 cell models of the flow and our own
macro models from rtl/asap7, and runs two tests in Icarus. Every flop and
macro output starts at X. The reset check (dv/tests/test_gate_reset.py) holds
reset for four cycles with idle inputs and then requires every ready and valid
output to be known in each of the next 64 cycles. The smoke test
(dv/tests/test_smoke.py) runs unchanged with the reference model, with
``PRG_GATE_LEVEL=1`` set so that the environment does not look inside the
netlist.

``make gls`` runs without delays at the testbench's 4 ns clock. The unit clock
trees are three to six buffers deep, so in that run a flop whose clock passes
more buffers than its launching flop's clock can capture new data where
silicon would not.

``make gls-sdf-slow`` and ``make gls-sdf-fast`` run the same two tests with
the routed delays of every unit. For each unit, OpenROAD (syn/sdf.tcl) reads
6_final.odb, 6_final.sdc and the extracted parasitics and writes an SDF file
at the slow (WC) or the fast (BC) corner, and dv/gls.py annotates it on the
unit's instance in prg_top. The clock then runs at 2,777 ps, the period the
layouts were timed for.

- The slow view takes the larger delay of every arc. It shows whether the
  paths that the tests exercise settle within the cycle, including the paths
  between units that no layout times.
- The fast view takes the smaller delay. Hold margins are smallest there, so
  it is the view for races between clock trees of unequal depth.

The SDF reader of Icarus 13 cannot take the file as OpenSTA writes it, so
dv/gls.py writes a copy in its build folder with these changes:

- Delays are in ns, because Icarus ignores TIMESCALE and takes each value in
  the time unit of the cell model.
- Escaped instance names are made plain, in the SDF file and in the netlist
  copy, because the reader takes no escapes.
- The COND entries of a pin pair, whose expressions the reader cannot parse,
  become one IOPATH with the larger value (slow view) or the smaller (fast
  view).
- Timing checks are dropped, because Icarus does not run them.
- The clock-to-output delay of each RAM macro is added to the wires that
  leave its outputs, because our macro models have no specify block.

The cell models are copied with a precision of 1 ps instead of their 10 ps.
Icarus rounds every delay to that precision, so wires under 0.5 ps are left
out, which halves the annotation time. Any SDF message from Icarus fails the
run.

Two parts of the testbench assume zero delay. It changes its inputs exactly at
the clock edge, while the layouts were made for inputs that change at least
50 ps after it, so the wires from prg_top's inputs get the minimum input delay
of each unit's constraints. The cycle monitor samples the ports in the
read-only phase of the clock edge, where a netlist without delays already
shows the new outputs. With delays they change only after the clock tree
latency and the clock-to-output delay, so the monitor samples 1,677 ps after
the edge instead (the period less the 1,100 ps output budget).

Annotation takes about 14 minutes, so the two tests share one simulation, with
the reset check first.

Timing between units
--------------------

A path that leaves one unit and enters another is timed in the unit layouts
only against the two port budgets. ``make pnr-cross``, which ``make pnr`` also
runs after the unit checks, times prg_top assembled from the routed units
instead. It is built in three steps:

- The flow synthesizes prg_top at the small build's sizes with the eight
  units as black boxes (``SYNTH_BLACKBOXES``), which leaves prg_top's own
  ``init_done`` gate.
- OpenSTA reads the libraries of both corners, this netlist and the routed
  netlist of every unit (6_final.v), and reads each unit's extracted
  parasitics (6_final.spef) under its instance name, for example
  ``u_ledger``.
- The gate is timed with propagated clocks against syn/constraints.sdc, whose
  port constraints now apply to prg_top's own ports only.

syn/pnr_cross.py prints the setup and hold WNS and TNS of the whole gate and
of the paths between units at each corner, the clock latency range of every
unit, and the worst path of each route between units with its launch and
capture latency. It fails when a unit has no routed netlist or parasitics,
when a net inside a unit has no parasitics, when a report line is missing or
cannot be parsed, and when any slack is negative. The full reports of the
worst paths are written to prg_cross_paths.rpt in the reports folder of
``PNR_BUILD/cross``.

The figure leaves out the following:

- prg_top's nets have no layout. They are timed with zero wire and no
  buffers, so every path between units is optimistic by the wire between
  the units.
- OpenSTA ties the parasitics of a net to its driver, so the wire from a
  unit's input pin to its first cell would be lost when the driver is in
  another unit. Its extracted capacitance is added to prg_top's net as a
  lumped load, and its resistance is left out.
- The clock port is ideal, so every unit's clock tree starts at the same
  time, as it would behind a top-level tree balanced to the unit pins. The
  wire from each unit's clock pin to its tree roots is lumped as above, so
  paths inside a unit can differ a little from its own sign-off. prg_oot's
  worst hold slack at the fast corner is +14.7 ps here against +17.5 ps there.

On the unit layouts of the results below, every path meets timing at both
corners with a TNS of 0. 11,653 endpoints are reached from another unit.

.. list-table::
   :header-rows: 1

   * - Paths
     - Setup WNS, WC / BC (ps)
     - Hold WNS, WC / BC (ps)
   * - between units
     - +246.4 / +594.6
     - +133.1 / +80.8
   * - whole gate
     - +246.4 / +594.6
     - +22.6 / +14.7

The worst setup path runs from ``i_rej_tready`` through prg_egress's advance
logic and prg_ingress to ``o_order_tready``. The advance enable also reaches
the read address of the ledger's register files with +367.5 ps and the limit
banks of prg_ref with +448.6 ps. On an earlier prg_ledger layout, with its
tiles packed by the macro placer, that path kept only +55.1 ps, and a trial
with 20 fF more on the advance net made it negative, so the enable is the path
a top-level layout is most likely to break. The worst path between registers
of two units runs from prg_oot's report match through the ledger's saturation
event to prg_csr (+286.6 ps). The tightest hold path between units takes
``i_order_tdata`` through prg_ingress into prg_egress's delay line (+80.8 ps at
the fast corner).

The clock latency of each unit runs from prg_top's clock port to the clock
pins of its registers and macros.

.. list-table::
   :header-rows: 1

   * - Unit
     - Clock latency, WC (ps)
     - Clock latency, BC (ps)
   * - prg_ingress
     - 132.0 to 137.2
     - 65.4 to 69.4
   * - prg_ref
     - 139.3 to 199.6
     - 83.4 to 134.9
   * - prg_check
     - 113.2 to 125.7
     - 60.2 to 71.6
   * - prg_oot
     - 165.2 to 202.9
     - 93.1 to 129.8
   * - prg_ledger
     - 151.2 to 204.0
     - 83.4 to 126.9
   * - prg_rate
     - 113.3 to 122.6
     - 59.4 to 68.0
   * - prg_egress
     - 113.9 to 122.3
     - 59.0 to 63.3
   * - prg_csr
     - 139.3 to 151.1
     - 75.1 to 83.5

The run takes about 2 minutes and 1.4 GB of memory.

Results
-------

Sign-off layout
~~~~~~~~~~~~~~~

All eight units are routed and pass every sign-off check at both corners:
the worst setup slack is +164.0 ps at the slow corner and +401.9 ps at the
fast corner (prg_oot), the worst hold slack +20.0 ps (prg_ingress, slow) and
+17.5 ps (prg_oot, fast), with no negative TNS, no router DRC violation and no
unrouted net. Over the eight units there are 97,232 cells, 11,498 flops and 42
macros on 72,187 um2 of core, at 91.7 mW (slow corner, default activity).

The figures below are from ``make pnr-report`` on the finished layouts, timed
with the extracted parasitics at both corners. Cells count every standard cell
after repair, hold buffers included, and leave out tap and filler cells.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup WNS, WC / BC (ps)
     - Hold WNS, WC / BC (ps)
     - Cells
     - Macros
     - Core (um2)
     - Utilization
     - DRC
     - Power, WC (mW)
   * - prg_ingress
     - +276.5 / +437.1
     - +20.0 / +31.0
     - 4,178
     - 0
     - 1,435
     - 41.5%
     - 0
     - 0.615
   * - prg_ref
     - +243.3 / +425.5
     - +87.6 / +28.4
     - 16,031
     - 12
     - 21,613
     - 27.4%
     - 0
     - 16.651
   * - prg_check
     - +239.9 / +421.3
     - +49.6 / +34.2
     - 12,191
     - 0
     - 4,279
     - 37.5%
     - 0
     - 3.458
   * - prg_oot
     - +164.0 / +401.9
     - +100.6 / +17.5
     - 18,624
     - 6
     - 11,333
     - 36.4%
     - 0
     - 14.473
   * - prg_ledger
     - +279.8 / +730.8
     - +102.9 / +49.1
     - 14,110
     - 24
     - 22,333
     - 36.8%
     - 0
     - 50.959
   * - prg_rate
     - +771.6 / +1006.8
     - +33.4 / +27.8
     - 8,173
     - 0
     - 3,081
     - 36.6%
     - 0
     - 2.426
   * - prg_egress
     - +467.4 / +705.3
     - +31.4 / +29.8
     - 5,891
     - 0
     - 2,620
     - 37.8%
     - 0
     - 1.170
   * - prg_csr
     - +646.2 / +1016.0
     - +41.1 / +26.7
     - 18,034
     - 0
     - 5,489
     - 41.7%
     - 0
     - 1.961

prg_csr was laid out again after its read address became a register captured
at the AR handshake, and prg_ledger and prg_ref were laid out again beside it
from the same tree. prg_oot and prg_check come from runs after the read select
of the RAM wrappers, the limit-bank copy and the last change to their
constraints and timing repair, and prg_ingress, prg_rate and prg_egress from
earlier runs. Every unit's RTL, constraint file and repair script are the same
as in the final tree. Their configuration differed from the final one only
in prg_ledger's macro placement, which does not apply to them. The unit
layouts took 38 to 91 minutes each on an 8-core machine shared by up to four
layouts and a CI run, with a peak of 2.0 to 8.1 GB per stage (prg_ledger in
detailed routing). Memory allowed only two detailed routes at a time, so
prg_ledger and prg_oot were stopped when they reached detailed routing and
resumed from their global routes later. Their run times count each stage once.

Earlier runs of the whole small build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the layout was split into units, the whole small build was taken to
global routing on the tree before the register block gained write strobes
and word decoding (``syn/pnr.sh BUILD small grt``, the flow's global-route
reports). It had 91,625 instances with tap cells and 42 macros on a 64,195 um2
core (37.2% utilization), no routing overflow, and with the repair margins now
in syn/config.mk a setup WNS of +119.4 ps and a hold WNS of +27.2 ps, both
with TNS 0, worst over the two corners, with global-route parasitics. This is
the latest figure with wires for the paths that cross units. Its detailed
routing ran out of memory twice: with four threads it was stopped at 24.0 GB
after 41 minutes, 40% through its first pass, and with two threads at 46
minutes, 10% through, when less than 4 GB of the machine was left.

Default build
~~~~~~~~~~~~~

``make pnr-default-place`` takes the default build through synthesis,
floorplan, global placement with its timing-driven buffering, the resizer and
detailed placement, and then times it at the slow corner with placement
parasitics and an ideal clock (syn/place_report.tcl). The flow repairs setup
timing only from clock tree synthesis on, so this figure comes before any
setup repair. Routing the default build would need far more than 23 GB, so
the target stops at placement.

The first run, with a single registered row number on each RAM's read
multiplexer, failed by 4,068.7 ps after the resizer (TNS -11.75 us) on the
path from the ledger's row select through the read multiplexer of its 384
register-file tiles, which the select reached through a chain of about
twenty buffers across the 667 um die. Its detailed placement found no legal
site for 386 of 337,072 cells, most of them buffers that the resizer had put
among the rows of macros, where the halos left no free row.

Two changes followed. Every row of tiles now has its own select flop and the
rows meet in an AND-OR tree (see the design notes), and the macro grid keeps
a channel of 40 standard-cell rows under every row of macros and places the
tiles in dictionary order, so that the rows of one select group sit side by
side. This second attempt was placed twice, first on the tree just before
the limit-bank copy gained its data register and then on the final tree.

.. list-table::
   :header-rows: 1

   * - Figure
     - First attempt
     - Second, before the copy register
     - Second, 1.0
   * - Cells after synthesis
     - 139,832
     - 106,331
     - 107,699
   * - Setup WNS after the resizer (ps)
     - -4,068.7
     - -42.2
     - -19.7
   * - Setup TNS after the resizer (ps)
     - -11,752,200
     - -107.7
     - -35.5
   * - Detailed placement
     - failed, 386 cells without a site
     - legal, 190,802 cells and 480 macros
     - legal, 194,401 cells and 480 macros
   * - Setup WNS after detailed placement (ps)
     - not reached
     - -58.5 (TNS -1,374.2, 87 endpoints)
     - -7.1 (TNS -11.3, 2 endpoints)

On the 1.0 tree the core is 434,444 um2 and the macro grid fills it up to
494 um of its 663 um height. The run took just under two hours, with a peak
of 4.5 GB in global placement.

The two failing endpoints of the 1.0 tree are bits of the register block's
read data register (``u_csr.o_csr_rdata``), reached from ``i_csr_araddr``
after its 1,100 ps of input delay through the register decode and the read
multiplexer. On the earlier tree every failing path instead started at
``i_rej_tready`` and ended at a read address or enable pin of a ledger tile.
The output treadys set the advance enable of the whole gate, and in the
ledger the advance decides whether the read port takes the pipeline's key or
a debug read's, so the enable reaches all 384 tiles within the cycle. The
resizer built that address tree from chains of BUFx2 cells of about 125 ps
each, and the two runs differ mainly in where placement put them. Setup
repair, which the flow runs only from clock tree synthesis on, would upsize
such chains, but the default build is not taken that far, so the miss stands
as measured. The advance enable also has the least slack between the units
of the small build (see Timing between units).

In 1.0.1 the register block captures the read address at the AR handshake,
and ``make synth`` times the path from ``i_csr_araddr`` into the address
register at +1,600.4 ps. The default build of this tree was placed twice, and
global placement converged neither time, so there is no figure after
placement for it. Both runs reached an overflow of 0.099 before the
routability passes began. In the sixth routability pass the inflated cell area
grew by 48.7% and the estimated congestion rose from 1.30 to 2.24, the placer
went back to its snapshot with more inflation, and from then on the overflow
stayed between 0.42 and 0.55. The first run was stopped after about three
hours at iteration 4,210 with three other layouts on the machine, and the
second after 2 hours 50 minutes at iteration 6,470 with four threads. We
did not try the placement without the routability passes.

Gate-level test
~~~~~~~~~~~~~~~

``make gls`` passed on the routed netlists of all eight units of the results
above: the reset check and the smoke test (7.3 us simulated, 43 s). In the
reset check the ready and valid outputs and 41 control nets between the units
are known in every cycle after reset. Earlier runs with every unit synthesized, and with
some units taken after global routing, passed as well.

With the routed delays of all eight units, both tests pass at both corners
with the clock at 2,777 ps, and each of the smoke test's 14 orders leaves
exactly 12 ready cycles after its first beat, as it does without delays.

.. list-table::
   :header-rows: 1

   * - View
     - Reset check
     - Smoke test
     - Wall time
   * - slow (WC)
     - pass, 276 s
     - pass, 5.1 us simulated, 125 s
     - 8.1 min
   * - fast (BC)
     - pass, 250 s
     - pass, 5.1 us simulated, 135 s
     - 7.8 min

The reset check's time is mostly annotation. These are the runs on the final
unit layouts. The runs described below were made on earlier layouts of
prg_ledger, prg_ref, prg_oot, prg_check and prg_csr.

Each run needs 2.0 GB. To check the annotation we compared one flop in
prg_ingress (``_4277_``) at the slow corner: its clock arrives 150 ps after the
edge in the simulation and 150.4 ps after it in OpenSTA.

A first slow run without the 50 ps input delay on the testbench's inputs did
not finish the smoke test. We stopped it after 21.8 us, more than four times
the test's length. At the slow corner, 225 flops that prg_ingress loads from
its inputs have less than 50 ps of hold slack (the smallest is 20.0 ps, from
``i_report_tvalid`` to ``report_beats_r[1]``), so an input that changes
exactly at the clock edge can be captured a cycle early. We did not trace
which of them stopped the test.

To see that the fast view catches a race between clock trees, we added 300 ps
to one leaf clock buffer of prg_ingress (``clkbuf_leaf_6_i_clk``, which clocks
19 flops) in a copy of its SDF file. The smoke test then had not finished
after 7.9 us and was stopped. Such a stall fails only at the test's own cycle
budget (234 us at 2,777 ps), which would take about three and a half hours at
the speed of these runs.

prg_top is built from its RTL, compiled with ``SYNTHESIS`` defined, because
Icarus cannot parse its three concurrent assertions. Icarus refuses parameter
overrides on a module that has no parameters, so dv/gls.py copies each unit
netlist into its build folder and adds the three size parameters to the
module header, with a check that stops elaboration on any value other than
the small build's. The run fails on a missing netlist, a port that the
netlist and prg_top's instance do not share, a file with more than one module
and any port-width warning.

Order-entry engine synthesis
----------------------------

We synthesize the order-entry engine (``prg_oe_top``) whole at its default
size, 8 connections with a 4,096-byte send buffer each, with
``make synth-oe``. It runs the flow from the gate's configuration, in which
``PRG_UNIT=prg_oe_top`` selects the engine's file list (rtl/prg_oe.f), its two
parameters and its own constraint file (syn/constraints_oe.sdc). As for the
gate, ``PRG_ASAP7_MACROS`` maps every RAM wrapper of more than 4,096 bits to
ASAP7 macros. syn/sta_oe.tcl times the netlist at the slow corner after the
pre-placement buffering, with an ideal clock and no wires, and reports the
worst path of each path class. The target fails when setup slack is negative
or when a class matches no path. The engine has not been placed or routed.

Constraints
~~~~~~~~~~~

The engine's ports get the gate's budgets, except where the table says
otherwise.

.. list-table::
   :header-rows: 1

   * - Ports
     - Budget
     - Reason
   * - every data input
     - 1,100 ps input delay, 50 ps minimum
     - launched from the neighbour's flops, as at the gate's ports
   * - ``i_mac_tx_tready``, ``i_app_tready``, ``i_host_rx_tready``
     - 800 ps input delay
     - the MAC's tready enables the output register and the frame builder's
       beat counter, slot pointers and payload queue, and the other two pop
       the receive output queues, so these trees keep about 1.9 ns
   * - ``i_rst_n``
     - 500 ps input delay
     - straight from the reset synchronizer, and reaches every control flop
   * - every output
     - 1,100 ps output delay, -20 ps minimum, 4 fF load
     - captured in a flop behind 1,100 ps of the receiver's logic
   * - ``o_mac_tx_tuser``
     - 1,777 ps output delay
     - the abort mark is one AND-OR level behind the verdict table, so the
       engine promises it 1,000 ps after the edge and the MAC keeps the rest
       of the cycle to corrupt the FCS
   * - ``o_msg_tready``
     - 1,977 ps output delay
     - with the gate in front it is the gate's ``i_fwd_tready``, which the
       gate's constraints take 800 ps after the edge because it drives the
       gate's advance enable

The MAC receive input has no ready, so the engine cannot hold a beat back.
Each beat goes into the parse's input register behind nothing more than the
beat counter, and the data inputs' budget applies.

Figures
~~~~~~~

``make synth-oe`` meets timing with a TNS of 0.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells after synthesis
     - 133,651 (32,016 um2)
   * - Flops
     - 17,180
   * - Macros
     - 52 fakeregfile_128x64
   * - Setup WNS, slow corner
     - +154.4 ps (``i_rst_n`` to ``o_msg_tready``)
   * - Hold WNS, fast corner
     - +7.2 ps (write data of the host transmit buffer from
       ``i_host_tx_tdata``)

The pre-placement repair adds 16,442 buffers, which the cell count leaves
out. Before retransmission, the timers and the lifecycle were added, the
engine had 98,987 cells and 13,561 flops. We did not break the growth down by
unit. Every array of more than 4,096 bits is a macro:

.. list-table::
   :header-rows: 1

   * - Memory
     - Words x bits
     - Macros
   * - send-buffer payload (prg_oe_txbuf)
     - 2,048 x 128
     - 32
   * - message descriptors (prg_oe_txbuf)
     - 512 x 58
     - 4
   * - message lengths (prg_oe_txbuf)
     - 512 x 9
     - 4
   * - app receive FIFO (prg_oe_rxparse)
     - 256 x 134
     - 6
   * - host receive FIFO (prg_oe_rxparse)
     - 128 x 145
     - 3
   * - host transmit buffer (prg_oe_txframe_host)
     - 128 x 144
     - 3

The largest arrays left in flops are the connection setup registers of
prg_oe_csr (1,024 bits), its counters and the decision queue of
prg_oe_rxout (896 bits each).

Worst paths
~~~~~~~~~~~

Slack is at the slow corner, from ``make synth-oe``. The abort mark is timed
against its own 1,000 ps and ``o_msg_tready`` against its own 800 ps.

.. list-table::
   :header-rows: 1

   * - Path class
     - Slack (ps)
     - Worst path
   * - checksum fold into beat 3
     - +1,554.8
     - header sum of checksum stage C through the end-around add into the
       frame slot's TCP checksum
   * - four-tuple match
     - +1,936.2
     - the parse's beat register through the IP compare into the match
       register
   * - abort-mark multiplexer
     - +324.7
     - the timer's registered retry count of the tick through the
       retry-limit compare and the close of the cycle to ``o_mac_tx_tuser``
   * - message ready
     - +154.4
     - ``i_rst_n`` through the ready gate to ``o_msg_tready``; from a flop
       (a verdict table entry) +270.0
   * - grant capture
     - +1,324.3
     - payload sum of the message end event into a frame slot's early sum
   * - window check and arbitration
     - +1,152.6
     - the granted pointer into the scheduler's window room register
   * - message input to send-buffer push
     - +449.3
     - ``i_msg_tuser`` through the first-beat checks into a head register
   * - input ports to registers
     - +449.3
     - the push into a head register, as above
   * - registers to outputs
     - +270.0
     - a verdict table entry through the table's full flag to
       ``o_msg_tready``
   * - into RAM macros
     - +935.6
     - ``i_msg_tuser`` to the write enable of the length RAM
   * - out of RAM macros
     - +1,419.7
     - descriptor RAM read into a retransmission walk's end register
   * - reset
     - +154.4
     - ``i_rst_n`` to ``o_msg_tready``, as above
   * - register to register
     - +1,107.8
     - connection state into the receive decision queue of prg_oe_rxout

The first run of ``make synth-oe`` had +113.4 ps from ``i_msg_tuser`` into
the running payload sum of prg_oe_txin, and 10 endpoints of the sum under
150 ps. The length field sets the byte mask of a one-beat message, and the
masked beat then passed four carry-save rows and a 16-bit end-around add
before its register. The sum now stays a carry-save pair from beat to beat,
and the add follows the end register, in front of its readers (the
descriptor write, the head register, the grant and the frame slot). The end
event still follows the last beat by one cycle, so no port sees a change.

The abort mark's worst path now starts at the timer's tick state, because a
failure and a drain end join the close of the cycle. The run before that
change gave the mark +385.8 ps, from the verdict table. A "retries past k"
vector registered a cycle ahead, or a registered retry limit, would take the
compare out of the path.

These figures have no wires and no clock tree, and hold is not repaired at
this step. Apart from ``o_msg_tready`` and the abort mark, the tightest paths
start at ``i_msg_tuser``, in the push into the send buffer.

Order-entry engine layout
-------------------------

``make pnr-oe`` lays the engine out whole at its smallest tested size (4
connections of 2,048 bytes), with the engine's constraints and the flow
settings above. This size is already past the 40,000 cells of a whole-block
layout: synthesis gives 106,709 cells (20,371 um²) and 22 macros, so most of
the engine does not scale with the connection count. Two runs were made, on
the RTL before the owed ACK, the exact resend-owed flag and the host receive
marks, and neither reached routing.

.. list-table::
   :header-rows: 1

   * - Run
     - Macro placement
     - Where it stopped
   * - first
     - the flow's macro placer
     - detailed placement after clock tree synthesis found no site for the
       leaf clock buffer ``clkbuf_leaf_7_i_clk`` between the macros
   * - second
     - the fixed grid of syn/macro_grid.tcl, as for prg_ledger
     - detailed placement after the timing repair that follows clock tree
       synthesis failed on 1,153 cells

In the second run, placement ended with +113.0 ps of setup slack on an ideal
clock. With the clock tree in place, o_mac_tx_tuser failed by 306.1 ps, and
setup repair brought it to -183.3 ps. The path runs from a verdict register of
prg_oe_txin through the scheduler's verdict table multiplexer to the port,
which the constraints give 1,000 ps after the edge (see Constraints). Hold
repair then found 8,353 endpoints below the hold margin, the worst -613 ps on
the MAC receive input register of prg_oe_rxparse and on the write data of the
host transmit buffer's macros, and inserted 17,587 buffers (6.1% of the
area). These inputs are captured straight into flops and macro pins, and
their 50 ps minimum input delay is short of the clock tree latency. The
buffers crowded the rows next to the macro grid, and legalization failed.

So the engine has no routed layout. Its best figure is -183.3 ps of setup at
the slow corner after clock tree synthesis, with placement parasitics, at
o_mac_tx_tuser. Two changes are needed before a third run: the abort mark
must be formed from a register that holds the selected verdict of the
frame's last beat, so that the port sees one gate after a flop, and the
inputs that go straight into flops or macro pins need a register stage or a
minimum input delay that states the neighbour's own clock tree latency, with
its reason.
