Eltanin-TSU implementation
==========================

We take the block to ASAP7 in three steps. Synthesis (``make synth``) maps
the default, minimal and extended builds to the RVT cells at the slow corner
and counts cells, flip-flops, macros and area per unit. Layout (``make pnr``)
places and routes each build under the stock OpenROAD-flow-scripts, whole or
unit by unit, checks every layout at the slow and fast corners and proves
each routed netlist equal to its RTL. Gate-level simulation (``make gate``,
also run by ``make pnr``) runs the synthesized netlist of each build in the
top-level testbench. The tools behind each step are listed in
``tools/README.rst``.

Synthesis
---------

Each build is synthesized with its units kept apart, so every unit reports
its own cells and flip-flops. These runs give the figures that the
specification's limits apply to: 35,000 standard cells for the default
build without the macros, and 1,800 flip-flops for each ``elt_port``
instance in every build. ``make synth`` fails when a limit is missed, when a
report or one of its sections is missing, and on any line of a report that
it cannot parse.

The macros are the log buffer's two fakeram7_256x256 and the register files
(fakeregfile 32x46, 64x64 and 128x64) behind the RAM wrappers. They are not
cells. For every unit the summary gives the cells, the flip-flops, the cell
area, the number of macros, their area from the Liberty files, and the total
area of cells and macros. Moving storage from flip-flops into register files
must lower the total area, not only the cell count, so the default build's
total is printed beside that of release 1.0, which ``make synth`` gave on the
release commit (71e4121):

=============  ======  ==========  ================  =================  ================
Default build  Cells   Flip-flops  Cell area (um2)   Macro area (um2)   Total area (um2)
=============  ======  ==========  ================  =================  ================
release 1.0    61,850  17,988      10,180            5,504 (2 macros)   15,684
=============  ======  ==========  ================  =================  ================

The area that the synthesis tool prints at the end of a run already holds the
macros. The release's 15,684 um2 is therefore cells and macros together, and
its cells alone are 10,180 um2.

Units that a build does not have are simply missing from its table. The
minimal build has no servo, and only the extended build has the histogram
unit (``elt_hist``), which is kept apart like the other units once it is in
the file list. A last table puts the cells and flip-flops of every unit in
the three builds side by side.

The default build is synthesized a fourth time with every module kept apart
except the packages and the clock gate. That run costs some cells, because
nothing is optimized across the kept boundaries, so its figures are used
only to show where the cells of a unit are. The summary lists each
instance with everything below it, and adds up the instances that repeat
per port (``g_port[*]``).

The cell share and flip-flop budget of each part are kept in
``syn/budgets.tsv``, with the builds each part applies to. The summary
compares each part of every build with them and marks a part that is over.
A part over its budget does not fail the run, because the budgets divide the
limit among the units and only the limit is the specification's. The servo
and the reference I/O share one flip-flop budget. In the extended build the
histogram unit and its crossing have a share of 2,500 cells, and the total
share grows by the same amount.

Beside the port limit, the summary gives each port's flip-flops together with
its own event writers and FIFOs in the merger, taken from the parts run.
The parts run counts cells only. Its timing is not judged, because with
every submodule kept apart no logic moves across a boundary, and paths
that cross one are slower than in the unit's own synthesis. For example,
the PHC's carry into the step unit's landing registers shows -143.4 ps in
the parts run of ``make synth`` on commit 60e63ec, while the laid-out PHC
meets it with its setup slack given below.

Layout
------

We lay out a build whole when ``make synth`` gives it 40,000 cells or fewer,
and one unit at a time when it is larger. The builds laid out whole are
listed in ``PNR_WHOLE_BUILDS`` in the Makefile. Today that is the minimal
build (38,933 cells), while the default build (47,582 cells) and the
extended build (52,299 cells) are laid out unit by unit. ``make pnr`` reads
each build's cell count from ``build/synth/BUILD/units.tsv`` and fails when
a build at or under 40,000 cells is not in the list, so a build that shrinks
below the limit must be moved to a whole layout. Every layout uses the same
configuration (``syn/config.mk``) and the same constraints
(``syn/elt_tsu.sdc``), with only ``UNIT`` changed.

=============  =========================================================
Build          Layouts
=============  =========================================================
default        the eight units below
minimal        ``elt_tsu`` whole, with its 13 macros
extended       ``elt_hist``, ``elt_port`` and ``elt_regs``, and the other
               six units from the default build
=============  =========================================================

The default build's units are the eight that the top level instantiates:

========================  =======================================  ==========
Unit                      Contents                                 Clocks
========================  =======================================  ==========
``elt_regs``              register block, completion FIFOs (two    core
                          fakeregfile_32x46)
``elt_phc``               accumulator, rate and step units         core
``elt_ref_io``            reference input and periodic output      core
``elt_servo``             PI servo                                 core
``elt_port_time_core``    core half of the port time units, port   core
                          state (one fakeregfile_32x46)
``elt_port``              one port, laid out once for all four     core, port
``elt_merger``            event FIFOs (16 fakeregfile_32x46),      core, 4 ports
                          writers, readers, release
``elt_log_dma``           log buffer (two fakeram7_256x256) and    core
                          DMA
========================  =======================================  ==========

In a unit-by-unit layout the top level's own logic (the core reset
synchronizer, five cells) and the wiring between units are not laid out.
The four ``elt_port`` instances come from the same RTL with the same
parameters, so one layout stands for all four. The whole layout of the
minimal build has neither gap, and there the block's own ports are the only
ports that the constraints budget.

The extended build adds the latency histograms to the default
configuration, and nothing else. The flag (``HasHist``) is read by the
histogram unit, by the port (in its TX and RX stamp units, which feed the
histogram samples) and by the registers (the histogram window and the
feature bits of the ``BUILD`` register). No other unit reads it, so the other six
units elaborate exactly as in the default build and keep the default build's
layouts. We found this in the RTL, and ``make pnr`` checks it on every run.
``pnr-shared-extended`` elaborates each of the six with the default and
with the extended defines, every module kept, and fails unless the two texts
are identical. ``elt_port`` and ``elt_regs`` do differ there, which is why
they get layouts of their own.

A unit's configuration parameter (``Cfg``) defaults to the default build's
configuration, so a unit synthesized alone comes out as in the default
build, whatever the defines. Every layout therefore sets ``Cfg`` to
``elt_pkg::BuildCfg``, which is the configuration that the build's define
selects.

A layout is synthesized alone from the shipped file list with its build's
defines, with register polarity kept for the equivalence check. The flow
then takes that netlist as it is and runs floorplan, placement, clock tree,
global and detailed routing and the final report. A check script
(``syn/pnr_check.tcl``) loads the final database with the extracted
parasitics and writes the worst and total negative slack for setup and hold
at each corner, and the number of nets with two or more pins and no routed
wire. The setup and hold figures take in every check. Recovery and removal,
the checks at the asynchronous clears, are also written apart for each
corner, and the worst path of each goes to ``pnr_reset.txt``. Every layout
has clears driven by a timed reset, so a layout or corner without these
checks fails. The failing paths of each corner, if any, go to
``pnr_paths.txt``.

The same script checks the final constraints themselves, because a
layout can only meet the clock it was given:

* Every clock is written with its period and source pin. The clock on
  ``clk`` must be 2,777 ps, the clock on each port clock pin 2,560 ps, and a
  clock on any other pin, or a second clock on ``clk``, fails.
* The constraints are written out (``pnr_final.sdc`` in the flow's reports)
  and read back. Every data input and output must have both a minimum and a
  maximum delay, on rising and falling edges. A port that lacks one is
  listed in ``pnr_constraints.txt``.
* Every endpoint must have a timing check (``check_setup
  -unconstrained_endpoints``), and the endpoints without one are listed in
  ``pnr_constraints.txt``.

Clock pins are not data ports. The ports below are exempt from the delay
check where the SDC cuts them, and an endpoint whose only start is one of
them is counted apart from the unconstrained endpoints:

===============  ==============================================================
Port             Reason
===============  ==============================================================
``rst_n``        chip reset at the top level, into the core reset synchronizer
``port_rst_n``   chip reset of each port, into the port's reset synchronizer
``ref_in``       reference pulse, asynchronous to every clock, into a bit
                 synchronizer whose first stage has no timing check
===============  ==============================================================

Today these ports still carry delays, so the exemption only changes the
endpoint count, by one (the first stage of the reference synchronizer in
``elt_ref_io`` and in the whole layout). Last, the routed netlist is proved
equal to the RTL. ``scripts/pnr_summary.sh`` reads these reports, the
router's DRC count and the exit status of every step, and fails on a missing
report, a line it cannot parse, a failed step or any violation.

``make pnr`` synthesizes every build as ``make synth`` does, runs every
layout and the comparison of the shared units, then ``make gate``, and last
the summary (``build/pnr/report.txt``). Each layout runs on three threads
(``PNR_CORES``) and needs a few GB of memory, so ``make -j2 pnr`` runs two
at once. A single layout is rerun with ``make pnr-UNIT`` for the default
build (``make pnr-elt_merger``, for example) and with ``make pnr-BUILD-UNIT``
for any build (``make pnr-minimal-elt_tsu``, ``make pnr-extended-elt_hist``).
Everything lands in ``build/pnr/BUILD/UNIT``.

Settings
~~~~~~~~

The platform is the stock ASAP7 RVT library. The configuration reads the
fast and slow corners (``CORNERS = WC BC``) and adds the LEF and Liberty
views of the macros: fakeram7_256x256 for the log buffer and the three
register files (fakeregfile_32x46, fakeregfile_64x64 and
fakeregfile_128x64). The Liberty views are read at both corners. The flow's
macro placer puts the macros of a layout before the standard cells, each
with a 2 um halo. The whole layout of the minimal build places its 13 macros
(two fakeram7_256x256 and eleven fakeregfile_32x46) with the same settings. The configuration also lets the flow use the integrated clock
gate, which the platform lists as don't-use, because the clock gate wrapper
maps to it. The platform sets its don't-use list after the design's
configuration is read, so the list is overridden. The core is sized for 40%
utilization with a placement density of 0.6, and hold is repaired with a
20 ps margin.

A register file has a clock pin for each port (``wclk`` for writes and
``rclk`` for reads). The clock tree reaches both from the unit's clock
ports, so a register file written in a port clock and read in the core clock
is timed against each clock at its own pins, and no constraint names a macro
pin. The Liberty views have no arc from one clock pin to the other. The
crossing through the array is guarded by the FIFO's Gray pointers, as it is
for a FIFO in flip-flops.

Constraints
~~~~~~~~~~~

The same SDC constrains the whole block and each unit. Ports are sorted into
clock domains by name, so a unit gets the constraints of the ports it has.

===================================  ==========================================
Constraint                           Value and reason
===================================  ==========================================
``clk``                              2,777 ps (360 MHz)
``port_clk[p]``                      2,560 ps (390.625 MHz) each, named
                                     ``port_clkp`` after its pin, or one
                                     clock ``port_clk0`` for the single
                                     port of ``elt_port``
input delay                          30% of the period at the latest, 5% at
                                     the earliest, on every data input
output delay                         30% of the period at the latest, -5% at
                                     the earliest, on every data output
port streams                         timed against their own port's clock
chip resets                          false path, because each enters a
                                     reset synchronizer (``port_rst_n``
                                     everywhere, ``rst_n`` at the top level)
``rst_n`` of a unit                  core input delay, because it is the
                                     core reset synchronizer's output
``ref_in``                           false path, because it is asynchronous
                                     and enters through a bit synchronizer
core to port, port to core           setup bounded to 2,560 ps, the shorter
                                     of the two periods, hold cut
===================================  ==========================================

The core reset synchronizer sits in the top level and drives the ``rst_n``
pin of every unit. Inside a unit that pin clears
registers asynchronously, so it is timed like any core input and the layout
checks the recovery and removal of each clear it reaches. The chip pins
themselves are cut. The top level is the only design with a bus of port
resets, and the SDC takes that as the sign that ``rst_n`` is a chip pin.
``elt_port`` takes its port's reset straight from the chip pin, so it is cut
there as well. The merger's ``event_rst_n`` comes from a synchronizer in the
port and is timed as part of its port's stream.

Every crossing between the core and a port goes through a synchronizer, a
Gray-coded pointer or a handshake register, so hold between the two
asynchronous clocks means nothing. Setup is bounded rather than cut, and the
bound is the shorter period (the port's 2,560 ps) in both directions. A
pointer steps at most once per cycle of its source clock. With every bit
settled within one source cycle, a bit that changes at one edge arrives
before a bit that changes at the next, so a sample can only see a value that
the pointer really held. For example a port write pointer that goes from 0
through 1 to 2 (Gray 000, 001, 011) on two port edges can be sampled as 000,
001 or 011, never as 010, which is Gray for 3 and a row ahead. The same
bound lets FIFO or handshake data settle before the pointer or acknowledge
that guards it.

A unit's inputs and outputs get the same budget as the block's ports, which
leaves 40% of the period for a path that crosses from one unit into the
next. This is an assumption of the unit-by-unit layout. In the default and
extended builds such paths are timed whole only by ``make synth``, with
ideal clocks and estimated wires. The whole layout of the minimal build
times them after routing, like any other path.

Equivalence
~~~~~~~~~~~

The routed netlist of each layout (fill and tap cells left out) is proved
equal to a reference written from the RTL by the synthesis tool, with the
synthesis stages as hints. Registers may be merged or duplicated, so they
are compared as free registers from a common reset state. Macros are black
boxes in the reference and are compared at their pins, with their Liberty
views given to the check. Layouts with port clocks list every clock and
leave glitches on clocks and resets to the timing constraints. The minimal
build is proved whole, with its 13 macros as boxes. A proof that ends
undecided fails.

Where the RTL has an x, the netlist may hold any value. The merger needs
this, because its elaborated reference holds an x constant. A check that
requires the netlist to agree with every value of such an x ended
undecided in release 1.0, and with any value allowed there the merger's
check is decided in under a minute. The reference lists every such x in
its findings, and only a unit with findings of this kind is checked this
way.

A unit too large to prove whole can be checked part by part. Its submodules
are listed in ``pnr_parts_UNIT`` in the Makefile (``pnr_parts_elt_merger``
for example), and synthesis then keeps them as modules with the ports of
their RTL. The check proves the routed netlist equal to the synthesized
netlist, which differs only by the layout's buffers and sizing. It then
proves each module of the synthesized netlist equal to its own RTL, with the
kept modules below it as black boxes on both sides. The unit's own logic is
the top module of that set, so nothing is left out. The RTL of each module
is the synthesis tool's elaboration with every module kept, so a module
that is instantiated with different parameters is checked against each of
its elaborations.

Gate level
----------

``make gate`` runs the netlist of every build from ``make synth``. The top
module of each netlist is given the RTL's configuration parameter, which the
netlist does not use, so the top-level testbench runs unchanged with the
build's define. A small module bound into the netlist's top stops the run if
the bench asks for another build. Cells come from the platform's functional
models without timing. Every register starts unknown.

Each build runs its own main test of the top-level test plan, with that
test's seed and plusargs, and the reset bench:

=========  ========================  ========================  ==========================
Build      Main run                  Top-level test            Reset run
=========  ========================  ========================  ==========================
default    ``gate.main``             ``top.main``              ``gate.reset``
minimal    ``gate.main_minimal``     ``top.main_minimal``      ``gate.reset_minimal``
extended   ``gate.main_extended``    ``top.main_extended``     ``gate.reset_extended``
=========  ========================  ========================  ==========================

The reset bench (``dv/gate/tb_gate_reset.sv``) holds the resets for 32 core
cycles with every input idle. In each of the next 2,000 core cycles every
control output must be known (AXI ``aw_valid``, ``w_valid`` and
``b_ready``, ``pready``, ``pslverr``, ``irq``, ``pps_out``, and per port TX
``tvalid``, TX client ``tready`` and RX client ``tvalid``), and the valids,
``irq`` and ``pps_out`` must be low. Last, a read of the ID register must be
answered without error and with known data.

These runs take the netlists of ``make synth``, so they are not part of the
per-landing CI. ``make pnr`` runs them beside the layouts.

Results
-------

The synthesis figures below were measured by ``make synth`` on commit
60e63ec. It gives these parts of the default build with its units kept
apart:

=========================================  ======  ======  ==========  ======
Part                                       Cells   Share   Flip-flops  Budget
=========================================  ======  ======  ==========  ======
each ``elt_port``                          2,732   2,000   755         450
merger, with writers and event FIFOs       15,010  13,500  3,396       6,300
port time core half                        5,029   2,200   822         600
registers, with the completion FIFOs       3,915   3,200   1,337       2,300
PHC                                        5,251   2,200   1,071       400
servo                                      1,511   1,300   284         450 for
reference input and periodic output        1,702   1,100   269         both
log buffer logic and DMA                   4,302   2,400   910         500
total, default build                       47,582  33,900  11,111      12,350
=========================================  ======  ======  ==========  ======

The port row is the largest of the four ports. With its own event writer
and FIFOs a port has 979 flip-flops. The default build's total area is
7,397.1 um2 of cells and 7,069.6 um2 of macros (the two log macros and 21
register files), 14,466.7 um2 in all against 15,684 um2 at release 1.0.
The minimal build has 38,933 cells and 431 flip-flops in each port. The
extended build has 52,299 cells, of which the histogram unit with its
crossing has 3,574 (share 2,500) beside 14 register files, and 834
flip-flops in each port.

Against commit 90ba375 (47,505 cells, 10,973 flip-flops), the PHC grew by
239 cells and 138 flip-flops for its slew delay line: the three-entry queue
of ended segments (123 flip-flops), the cycle counter and the stamps of the
open and the running segment, less the old lead and ending counters. No
other unit's RTL changed, and their counts moved by up to 107 cells (the
merger), which is how far the synthesis of an unchanged unit moves between
runs of the whole block. The figures of the area round before that follow.

Against commit 27af234 (51,174 cells), the default build lost 3,669 cells
and 690 flip-flops. The merger gave 2,354 of them (a FIFO write port per
stream in place of the writer's RX register and shared write multiplexer,
a pre-merge successor chosen by one select, and a release that hands each
record straight to a three-entry output queue), the four ports about 1,050
(stamp registers and synchronizer stages held as their complement, so that
the inverted-output flip-flops need no inverter), and the servo and the
reference unit 289. The PHC, the port time core, the registers and the log
and DMA logic did not change, and their counts moved by up to 16 cells.

The whole-block synthesis estimates the worst slow-corner slack at
+188.4 ps in the default build, +193.9 ps in the minimal build and
+124.3 ps in the extended build, with ideal clocks and estimated wires, and
no endpoint of any build has less than 100 ps
(``endpoints_under_100ps.txt`` of each build's run; the parts run is not
judged, as said above). The estimate of one path moves
by up to 100 ps between runs of unrelated changes, which is why every path
under that margin was pipelined or restructured in the RTL.

``make -j2 pnr`` was run from a clean clone of commit 60e63ec in 23 min on
a shared machine. It passed: every layout met its slack,
routing, clock, port delay, constraint and equivalence checks, and all six
gate-level runs passed. Slacks are in picoseconds after detailed routing,
with extracted parasitics and propagated clocks, and the setup and hold
columns are the worst of all checks, recovery and removal included. Cells
are the standard cells of the layout's own synthesis, and macros are
counted apart. Utilization is the area of the standard cells and macros
over the core area at the end of the flow. Every layout had 0 unrouted
nets, 0 router DRC violations after the last iteration and 0 antenna
violations.

================================  ======  ======  =========  =====  ========  =======  ========  =======  ===========
Layout                            Cells   Macros  Die (um2)  Util.  WC setup  WC hold  BC setup  BC hold  Equivalence
================================  ======  ======  =========  =====  ========  =======  ========  =======  ===========
default ``elt_regs``              3,843   2       2,626      52%    1,330.3   32.2     1,580.3   12.8     proved
default ``elt_phc``               5,320   0       2,165      48%    131.5     35.9     1,057.3   11.9     proved
default ``elt_ref_io``            1,698   0       708        50%    123.8     29.8     1,046.7   16.8     proved
default ``elt_servo``             1,516   0       651        51%    896.4     41.2     1,011.7   16.3     proved
default ``elt_port_time_core``    4,942   1       2,199      46%    298.9     26.0     842.2     17.4     proved
default ``elt_port``              2,804   0       1,217      56%    538.4     37.6     791.1     14.7     proved
default ``elt_log_dma``           4,293   2       16,068     42%    282.3     54.9     1,149.3   22.6     proved
default ``elt_merger``            15,168  16      10,291     45%    558.8     26.2     1,000.1   20.5     proved
minimal ``elt_tsu``               36,466  13      31,728     43%    587.6     16.0     915.1     18.6     proved
extended ``elt_hist``             3,613   14      6,092      43%    640.5     28.5     876.8     20.0     proved
extended ``elt_port``             3,037   0       1,321      56%    553.0     36.4     802.0     10.1     proved
extended ``elt_regs``             3,842   2       2,630      53%    1,322.5   27.7     1,588.5   14.3     proved
================================  ======  ======  =========  =====  ========  =======  ========  =======  ===========

Since the layouts of commit 90ba375 only the PHC's RTL changed, so only
the default build's PHC and the minimal build's whole layout were new, and
the other ten layouts came out figure for figure as there. The PHC's WC
setup slack went from 162.1 ps to 131.5 ps. Its worst path runs from the
addend register through the accumulator's sum to the ``time_next`` output,
whose logic did not change, and it moved with the placement of the larger
unit. The whole minimal build took
about 4 minutes alone (synthesis, flow, check and equivalence) in an
earlier run on the same flow, with 1.9 GB at its largest process, and its
equivalence check compares the 13 macros at their pins. No floorplan or
flow setting had to change for it. The reference unit's WC setup slack fell
from 208.1 ps to 123.8 ps with its smaller second-boundary logic.

Recovery and removal of the resets are met at both corners:

================================  ===========  ==========  ===========  ==========
Layout                            WC recovery  WC removal  BC recovery  BC removal
================================  ===========  ==========  ===========  ==========
default ``elt_regs``              1,739.7      44.9        1,843.5      95.7
default ``elt_phc``               1,781.5      60.4        1,878.5      94.1
default ``elt_ref_io``            1,883.6      29.8        1,918.7      82.7
default ``elt_servo``             1,901.1      42.1        1,927.3      92.3
default ``elt_port_time_core``    1,823.2      63.4        1,895.0      92.0
default ``elt_port``              1,474.5      58.3        1,602.1      26.9
default ``elt_log_dma``           1,622.1      71.7        1,804.2      90.8
default ``elt_merger``            1,380.2      33.0        1,551.1      20.7
minimal ``elt_tsu``               1,717.4      41.2        2,154.8      20.6
extended ``elt_hist``             1,552.5      84.5        1,635.6      40.1
extended ``elt_port``             1,566.0      46.7        1,645.0      21.4
extended ``elt_regs``             1,718.4      73.0        1,841.9      102.7
================================  ===========  ==========  ===========  ==========

Every clock was at its stated period and every data port had both delays.
The table gives the data ports checked, the asynchronous ports exempted and
the endpoints without a timing check:

================================  ==========  ============  =============  =================
Layout                            Data ports  Asynchronous  Unconstrained  Behind ``ref_in``
================================  ==========  ============  =============  =================
default ``elt_regs``              1,778       0             0              0
default ``elt_phc``               836         0             0              0
default ``elt_ref_io``            478         1             0              1
default ``elt_servo``             422         0             0              0
default ``elt_port_time_core``    596         0             0              0
default ``elt_port``              1,030       1             0              0
default ``elt_log_dma``           694         0             0              0
default ``elt_merger``            1,831       0             0              0
minimal ``elt_tsu``               2,635       6             0              1
extended ``elt_hist``             218         0             0              0
extended ``elt_port``             1,030       1             0              0
extended ``elt_regs``             1,778       0             0              0
================================  ==========  ============  =============  =================

The unconstrained-endpoint check found one fault in the whole layout of the
minimal build. That build has no RX stream, so the clock gates of each
merger reader's RX next-time and RX payload registers never opened, and
synthesis kept the four ports' 308 such registers with an undriven clock.
The readers now build those registers only when the build has an RX
stream, and the count is 0.

``make gate`` on the netlists of ``make synth`` in the same run gave:

=========================  =========================================  ======
Run                        Result                                     Time
=========================  =========================================  ======
``gate.main``              pass, 197,412 checks, no failure           350 s
``gate.reset``             pass, 62,002 checks, no failure            3 s
``gate.main_minimal``      pass, 199,424 checks, no failure           262 s
``gate.reset_minimal``     pass, 62,002 checks, no failure            5 s
``gate.main_extended``     pass, 242,991 checks, no failure           464 s
``gate.reset_extended``    pass, 62,002 checks, no failure            6 s
=========================  =========================================  ======

The unit-by-unit layouts do not cover the top level's own five cells or
the wiring and timing between units, and none of these runs checks DRC
beyond the router's own checks.
