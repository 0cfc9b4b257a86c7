Albany-PTR layout notes
=======================

We lay the gate out with the stock OpenROAD flow scripts on ASAP7 at 360 MHz
(2,777 ps), from one flow configuration (syn/config.mk) and one constraint
file (syn/constraints.sdc). The constraint file is the same for every run and
has no timing exceptions.

Sizes
-----

The small build (4 accounts, 256 instruments, 512 open orders) already has
about 77,000 cells after synthesis, so the default build (16, 1,024, 4,096,
about 140,000 cells and 480 macros) does not route on our machines in a
working day. The layout that is signed off is the small build. We take the
default build through placement only, to see its slow-corner setup slack with
placement parasitics.

.. list-table::
   :header-rows: 1

   * - Run
     - Sizes
     - Stages
     - Make target
   * - sign-off layout
     - 4, 256, 512
     - synthesis to finish, then timing with the extracted parasitics
     - ``make pnr``
   * - default placement
     - 16, 1,024, 4,096
     - synthesis to detailed placement, then timing with placement parasitics
     - ``make pnr-default-place``
   * - gate-level test
     - 4, 256, 512
     - the routed netlist in Icarus
     - ``make gls``

These targets take hours and are not part of CI. ``make pnr-report`` repeats
the sign-off checks on a finished layout.

Flow settings
-------------

- Synthesis reads the RTL through slang with ``PRG_ASAP7_MACROS`` defined, so
  arrays of more than 4,096 bits map to fakeram7 and fakeregfile macros.
- The core is sized for 35% utilization with an aspect ratio of 1, and global
  placement aims at a density of 0.58. Macros keep a 2 um halo.
- The flow times the slow corner (WC, SS libraries) and the fast corner (BC,
  FF libraries).
- Hold repair must keep 150 ps of setup slack and leaves 10 ps of hold
  margin, as explained below.
- The macro placer of the flow places the small build's macros. At the
  default size it ran for over half an hour on 480 macros without a result,
  so syn/macro_grid.tcl places them in fixed rows at the bottom of the core.

Hold repair and the port-to-port paths
--------------------------------------

The clock tree of the small build has 320 to 770 ps of latency, while the
constraints give every input a minimum delay of 50 ps from the ideal clock.
Every path from an input to a flop therefore needs up to 510 ps of added
delay, about 9,000 hold buffers in all. Three inputs also reach outputs
through logic alone (``i_rst_n`` gates the ready and valid outputs, and the
output treadys make ``o_order_tready``). With the flow's default setting the
hold buffers went onto the trunk that these paths share with the flop
branches, and ``o_fwd_tvalid`` failed setup by 4.7 ps after clock tree
synthesis. With 150 ps of setup margin required during hold repair, the same
placement gave +46.7 ps at the slow corner and +6.6 ps of hold slack at the
fast corner after clock tree synthesis.

Sign-off checks
---------------

``make pnr`` runs the flow and then syn/pnr_report.py, which times the routed
design in OpenSTA with the parasitics that OpenRCX extracted at the finish
step and reads the detailed-route log. It fails when a report or log line is
missing or cannot be parsed, and when any of the following holds:

- setup or hold slack is negative at either corner,
- the detailed router leaves a DRC violation,
- a signal net with more than one pin has no wire.

``make gls`` runs two tests on the routed netlist (6_final.v) in Icarus, with
the ASAP7 cell models of the flow and our own macro models from rtl/asap7.
Every flop and macro output starts at X. The reset check
(dv/tests/test_gate_reset.py) holds reset for four cycles with idle inputs and
then requires every ready and valid output to be known in each of the next 64
cycles. The smoke test (dv/tests/test_smoke.py) runs unchanged with the
reference model, with ``PRG_GATE_LEVEL=1`` set so that the environment does
not look inside the netlist.

Results
-------

We have not yet finished a routed layout, so no sign-off figure exists and
``make pnr`` has not passed. The small build routes globally without overflow.
Detailed routing with four threads ran out of memory on a 23 GB machine. The
system stopped it after 41 minutes, at a peak of 24.0 GB, when it had covered
40% of its first pass. A second detailed route with two threads, on the
placement made with the margins below, was stopped after 46 minutes at 10% of
its first pass, when less than 4 GB of the machine was left. The figures
below come from the flow's own reports after global routing, with
global-routing parasitics and a propagated clock. One placement was made
without the two repair margins, and clock tree synthesis and global routing
then ran on it twice, once with the margins now in syn/config.mk (setup 150 ps
and hold 10 ps) and once with the flow's default of none. A run of
``make pnr`` from scratch also applies the setup margin in the floorplan
stage, so its figures can differ slightly.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - With the margins
     - Without
   * - setup WNS (slow corner)
     - 0 ps or more
     - +119.4 ps
     - +11.4 ps
   * - setup TNS
     - 0 ps
     - 0 ps
     - 0 ps
   * - hold WNS (fast corner)
     - 0 ps or more
     - +27.2 ps
     - +0.2 ps
   * - hold TNS
     - 0 ps
     - 0 ps
     - 0 ps
   * - global-route overflow
     - 0
     - 0 (14.4% of the track resources used)
     - 0
   * - standard-cell instances, with tap cells
     - none
     - 91,625
     - 91,001
   * - macros
     - none
     - 42 (32 fakeregfile_128x64 and 10 fakeram7_256x32)
     - 42
   * - core area
     - none
     - 64,195 um2 (die 257.6 um square)
     - 64,195 um2
   * - utilization (cells and macros over core)
     - none
     - 37.2%
     - 37.1%
   * - total power, default activity
     - none
     - 97.1 mW
     - 97.0 mW

The flow reports each figure as the worst over both corners. The tightest
setup paths are the port-to-port ones (``o_fwd_tvalid`` with the committed
margins, ``o_report_tready`` without), and the worst
register-to-register setup slack is +439.0 ps.
The flow took 31 minutes for global routing and 15 minutes for clock tree
synthesis with the committed settings, and no stage up to global routing
needed more than 2.7 GB.

Detailed routing, the DRC count, the extracted-parasitics timing at both
corners and the unrouted-net check of ``make pnr`` are still to be run to a
result. The routed netlist does not yet exist either, so ``make gls`` has
been run on two earlier netlists of the small build instead, and both tests
passed on each:

.. list-table::
   :header-rows: 1

   * - Netlist
     - Reset check from X
     - Smoke test
   * - after synthesis (1_2_yosys.v)
     - pass
     - pass (1,780 cycles, 105 s)
   * - after clock tree synthesis with hold buffers (written from 4_cts.odb)
     - pass
     - pass (1,780 cycles, 247 s)

Default build
~~~~~~~~~~~~~

The default build synthesized to 139,777 cells with 440 fakeregfile_128x64
and 40 fakeram7_256x32 macros, and the floorplan stage grew it to 174,002
cells on a 667 um square die. Global placement was stopped after 56 minutes,
in its second timing-driven pass, to free memory for the detailed routing
above (it had reached 4.7 GB). Its first pass inserted 39,490 buffers in
7,051 nets. We have no placement timing figure for the default
build yet.
