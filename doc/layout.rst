.. ============================================================================
.. layout.rst : unit by unit layout results on ASAP7
.. ============================================================================

==========================
Azumaya-RDC Layout Results
==========================

1. Design
=========

The block has over three million cells (``doc/synthesis.rst``, Section 2),
far past the 40,000 at which it is laid out unit by unit or at reduced
size. ``make pnr`` lays it out unit by unit, each unit at full size from
the large build's file list (``rtl/azr_large.f``). Each unit is synthesized alone as its own
top module, at the ASAP7 slow corner (SS, RVT cells) and with the
platform's dont-use cells left out. The netlist is handed to the stock
OpenROAD flow with the ASAP7 platform as its synthesis result, and the flow
runs floorplan, placement, clock tree synthesis, global and detailed
routing, fill and the GDS merge. The router stands in as the flow's
``OPENROAD_EXE`` (``tools/README.rst``). The flow is told that its own
synthesis outputs are up to date, so it never synthesizes the unit again.

Every unit is read with the same settings (``syn/config.mk``) and the same
constraints (``syn/azr.sdc``), which also serve ``make synth`` of the whole
design. The unit is chosen by ``AZR_UNIT``. Netlists, layouts and reports
are written to ``build/pnr-<unit>/`` and are never committed.
``PNR_BUILD=small`` lays out the small build instead, from
``rtl/azr_small.f`` and into ``build/pnr-small-<unit>/``.

``make pnr`` is not part of CI. It lays out the units one after the other
with ``NUM_CORES=2``, and ``make pnr-<unit>`` lays out one unit. A unit
fails when synthesis or any stage of the flow stops, or when the report
check of Section 1.3 fails. ``make pnr`` goes on to the next unit after a
failure, prints a pass or fail line for every unit at the end, and fails
when any unit failed.

1.1 Settings
------------

The settings of ``syn/config.mk`` that layout uses are listed in the
following table. The rest are the platform's defaults.

============================== ============================================
Setting                        Value
============================== ============================================
Platform                       ``asap7``, RVT cells
Corners                        ``WC`` (slow, SS) and ``BC`` (fast, FF), each
                               with the macro libraries
Core utilization               50 %, 40 % for units with macros, lower
                               for units whose pins set the die
Core aspect ratio, margin      1, 2 um
Placement density              0.60
Setup slack margin             0 ps
Hold slack margin              10 ps
Macro halo                     2 um by 2 um
Stage hooks                    ``PRE_CTS_TCL`` (``syn/pnr_reset.tcl``),
                               ``POST_CTS_TCL`` (``syn/pnr_hold.tcl``),
                               ``POST_DETAIL_ROUTE_TCL``
                               (``tools/pnr_route.tcl``),
                               ``POST_FINAL_REPORT_TCL``
                               (``syn/pnr_report.tcl``)
============================== ============================================

1.2 Constraints
---------------

The constraints are those of the whole design (``doc/synthesis.rst``,
Section 1.1), applied at the ports of the unit. Every data input has a
maximum input delay of 700 ps and a minimum of 50 ps, every output a
maximum output delay of 700 ps and a minimum of 50 ps, against the clock
``clk`` of 2,778 ps (360 MHz) with 50 ps of uncertainty. A path from an
input to a register of the unit therefore has about 2,000 ps, and a path
from an input straight to an output 1,328 ps. Inside ``azr_top`` most unit
ports are driven by registers, so the maximum budgets are the tighter
case.

The false path from ``rst_n`` is the only timing exception. Before
placement the reset net has no buffers, and one unbuffered net to every
register would set the worst slack, so synthesis, floorplan and placement
leave recovery and removal untimed. The hook ``syn/pnr_reset.tcl`` removes
the exception at the start of clock tree synthesis, after placement has
built the reset tree. The constraints that the flow writes from that stage
on no longer hold it, and clock tree synthesis, routing and the final
report time recovery, removal and every other path from ``rst_n``.

1.3 Report check
----------------

The hook ``syn/pnr_report.tcl`` runs at the end of the final report stage,
on the routed and extracted unit, and writes ``azr_pnr.rpt`` (one figure a
line), the five worst setup and hold paths of each corner, and the worst
paths from ``rst_n``. ``scripts/azr_pnr_check.py`` then reads these
reports, the router's DRC report, the synthesis results and the run time,
and fails the unit on any of the following:

* a report that is missing, a figure that is missing, or a line that it
  cannot parse,
* a flow that did not finish,
* a router DRC violation,
* a signal net with two or more pins and no wire,
* negative setup or hold slack at either corner,
* no recovery or no removal check from ``rst_n``, or a negative slack on
  either.

A unit without a reset port, such as the lane shifter
(``azr_ldpc_shift``), has no path from ``rst_n`` to time. The check accepts
this only when neither the routed unit nor its synthesis netlist has an
input ``rst_n`` and no register of the routed unit has an asynchronous set
or reset pin. The hook counts both in ``azr_pnr.rpt`` (``reset_ports``,
``async_registers``), and the summary line of the check says which case
applied (``reset=timed`` or ``reset=no_rst_n_port``). A unit with
``rst_n`` and without reset checks still fails. The lane shifter was laid
out once to try this case, with its core utilization set to 25 % from the
environment, and its check passed with ``reset=no_rst_n_port``.

Cells are the logic cells of the routed unit, buffers and clock tree
included, with fill, tap and other physical-only cells left out.
Utilization is the area of these cells and the macros over the core area.

1.4 Reset delay and hold repair
-------------------------------

The reset tree of a unit is built by placement, which buffers ``rst_n``
for its fanout only. Where the unit resets few registers, the net is a
single port buffer, and the reset reaches the registers about 100 ps after
the ideal clock edge, while the clock reaches them through the whole
insertion delay of the tree. Removal then fails by about that delay. The
stage's hold repair mends it in some runs and not in others, and in the
first layout of the end pass it left the miss as it was after 53,115
buffers (Section 2.2). The hook ``syn/pnr_hold.tcl`` therefore puts
buffers (BUFx2) in after the ``rst_n`` port one at a time, after clock tree
synthesis, until the worst removal slack at both corners reaches the hold
margin, and marks them so that later repairs keep them. It stops after 64
buffers, and the report check then fails on removal. A unit whose removal
meets the margin after clock tree synthesis gets no buffer. The flow log
gives the count (``azr_reset_delay``). With this step in the flow,
``make pnr-azr_regs`` and ``make pnr-azr_intake``, whose removal slacks
are the two lowest of Section 3, were run again. Neither got a buffer, and
both passed with the figures of Section 3, apart from the run times (295 s
and 374 s).

A unit input arrives 50 ps after the ideal clock edge, while the registers
behind it see the insertion delay of the unit's clock tree. Where one input
feeds every entry of a queue, as the frame requests of ``azr_output`` do,
thousands of ends miss hold after clock tree synthesis, and the stage's own
hold repair stops at its default cap of buffers (20 % of the cells). After
the reset delay, the hook runs hold repair again with a cap of 60 %,
followed by detailed placement. Inside ``azr_top`` the registers that drive these inputs see the same tree, so
most of these buffers guard against a launch earlier than the real one.

1.5 Repair after routing
------------------------

The stock flow repairs setup and hold last on global routes. Detailed
routing then changes the wires, and on the sample arrays it moved the worst
hold slack at BC from the 10 ps margin to -3.5 ps (an input ``smp_wr`` into
the address pin of a bank macro). After detailed routing the hook
``tools/pnr_route.tcl`` therefore extracts the routed unit with the
platform's extraction rules, repairs setup and hold to the same margins as
the earlier repairs, routes the changed nets again and extracts once more.
A round that does not gain is undone. The last routing pass writes the
router's DRC report again, so the report check of Section 1.3 reads the
DRC of the final wires. The hook uses a command of the router's own
(``tools/README.rst``).

2. Units
========

The units that ``make pnr`` lays out are listed in the following table.
The detector, the LDPC decoder and the outer decoder are laid out by their
parts (Section 2.1).

=================== ======================== ==================================================
Unit                Top module               Contents
=================== ======================== ==================================================
Intake              ``azr_intake``           Whole unit with its equalizer FIR (``azr_fir``)
Output              ``azr_output``           Whole unit with ``azr_output_beat``
LMS taps            ``azr_lms``              Whole unit
Registers           ``azr_regs``             Whole unit
Sector buffer slice ``azr_buf_samples``      The four sample arrays of the sector buffer, each
                                             of four sub-banks with its arbiter
                                             (``azr_buf_array``, ``azr_buf_arb``), and the
                                             detector's response path (``azr_buf_rsp``)
Le_det arrays       ``azr_buf_led``          The five Le_det arrays of the result sets, with
                                             the response paths of the LDPC preload, the
                                             output and the outer decoder
Le_ldpc arrays      ``azr_buf_lel``          The five Le_ldpc arrays, with the response paths
                                             of the detector, the output and the outer decoder
Data areas          ``azr_buf_data``         The five data areas, with the output's response
                                             path
Scheduler           ``azr_sched``            Whole unit with its sector table (``azr_sched_table``)
=================== ======================== ==================================================

The sector buffer is laid out by its four array units at full size rather
than whole at reduced size, because the buffer takes its sizes from the
package and has no parameter that shrinks it. Each array unit is built from
the same array and response modules (``azr_buf_array``, ``azr_buf_arb``,
``azr_buf_rsp``), with its own widths and agents. ``azr_sector_buffer``
itself holds only the four instances and its assertions, and no signal
passes from one array unit to another, so the four layouts time every path
of the buffer. The sample arrays are the slice laid out first. A trial of
the whole buffer is described in Section 2.4.

2.1 Detector, LDPC decoder and outer decoder
--------------------------------------------

The three largest units are laid out by their parts, as listed in the
following table. Each part is a module of the unit at the size that the
large build instantiates. None of the three has a parameter that shrinks
it without changing its function, because the code, the trellis and the
lane count come from the package.

=================== ========================= ==================================================
Unit                Top module                Contents
=================== ========================= ==================================================
Window engine       ``azr_det_engine``        One of the 16 engines of the detector, with its
                                              four fakeregfile_64x64 forward-metric stores
Outer decoder       ``azr_outer``             Whole unit
LDPC control        ``azr_ldpc_ctrl``         Layered schedule, interlocks and run control,
                                              with the write-back queue
                                              (``azr_ldpc_writeback``)
LDPC check nodes    ``azr_ldpc_cnu``          The check-node units of one layer, for both
                                              circulant slots
LDPC end pass       ``azr_ldpc_endpass``      Extrinsic output and hard decisions
Detector dispatch   ``azr_det_dispatch``      Job dispatch, ideal table (``azr_det_ideal``),
                                              target sums, the three buffer port arbiters
                                              (``azr_det_arb``) and response routing
LDPC run queue      ``azr_ldpc_runs``         Run acceptance, memory assignment and end-pass
                                              hand-off
LDPC preload        ``azr_ldpc_preload``      Le_det load of the idle posterior memory
LDPC syndromes      ``azr_ldpc_bch``          BCH syndromes s1 and s3 of the end pass
LDPC ports          ``azr_ldpc_ports``        Le_det port between the preload and the end pass,
                                              and the port selection of the two posterior
                                              memories
LDPC variable nodes ``azr_ldpc_vnu``          Read path (memory select, lane shifter, Q) and
                                              write-back path (new posterior, inverse lane
                                              shifter) of one circulant slot
LDPC check memory   ``azr_ldpc_cmem``         Sign RAMs and layer records, with 76
                                              fakeram7_256x256 macros
LDPC Q store slice  ``azr_ldpc_qstore_slice`` One of the twelve slices of the Q store, 256 bits
                                              of each of its six buffers, with six
                                              fakeram7_256x256 macros
Posterior memory    ``azr_ldpc_pmem``         One of the two posterior memories, with its 80
                                              fakeram7_256x256 bank macros and write buffer
=================== ========================= ==================================================

The window engine and the detector dispatch together hold all the logic of
the detector, whose top module ``azr_detector`` only wires 16 engines to
one dispatch. The lane shifters (``azr_ldpc_shift``) sit inside the
variable nodes and are laid out with them. The Q store is laid out by one
of its twelve slices, which are the same module with the same parameters
and share no logic, so one layout times every path of the store. The
slices share their control inputs and the clock, and the fanout of these
inputs to the twelve slices is timed only by the port budgets of the
slice. ``azr_ldpc`` holds only the instances of its parts and its
checkers, and ``azr_top`` holds only the instances of its units, two gates
and wiring. These gates (``idle`` and ``events``) are in no layout.

The variable nodes have 21,531 pins, the ports 25,840, the dispatch 12,207
and the preload 4,384, so their dies are sized for the pins. The check
memory, the Q store slice and the posterior memory are sized for their
macros.

The LDPC parts default to the two circulant slots of the large build, so
``make pnr PNR_BUILD=small`` lays out only the window engine, the outer
decoder and the detector dispatch of these parts, and no part of the small
build's LDPC decoder is laid out.

2.2 Results of the large units
------------------------------

Every part was laid out on the present RTL by its own
``make pnr-<module> NUM_CORES=2``, the command that ``make pnr`` runs for
it, and every part but the check memory and the posterior memory passed
the report check with every net routed and no router DRC violation
(Section 2.5). The outer decoder was laid out again after its explanation
scan changed (``azr_outer_explain`` and three constants of
``azr_outer_pkg``), as one new layout by ``make pnr-azr_outer
NUM_CORES=3``, and its rows below are of that run. Its unit synthesis
gave 240,515 cells, and its layout took 1,224 s where that of the earlier
scan took 1,949 s. The figures, as printed by the report check, are given
in the following table. Slacks are in picoseconds, areas in square micrometres
and run times in seconds of the flow's wall clock on a shared machine.
Cells are counted after routing, as defined in Section 1.3, and area is
that of the logic cells without the macros.

========================= ======= ====== ======== ======== ======== ======== ======== ======== ======== =====
Top module                Cells   Macros Area     Setup WC Hold WC  Setup BC Hold BC  Recovery Removal  Run
========================= ======= ====== ======== ======== ======== ======== ======== ======== ======== =====
``azr_det_engine``        173,021 4      21,887.1 +471.5   +86.5    +926.3   +14.6    +1145.1  +82.6    966
``azr_outer``             303,332 0      37,425.7 +593.3   +74.7    +1248.2  +11.5    +703.8   +93.6    1,224
``azr_det_dispatch``      49,885  0      4,596.7  +94.7    +85.8    +758.7   +15.6    +488.6   +132.8   354
``azr_ldpc_ctrl``         7,396   0      911.6    +760.3   +64.3    +1154.7  +15.3    +1670.8  +43.7    86
``azr_ldpc_cnu``          203,110 0      21,648.0 +1.4     +81.8    +1007.5  +10.5    +1704.6  +86.4    1,223
``azr_ldpc_endpass``      86,037  0      9,760.3  +1051.7  +87.7    +1583.5  +13.6    +1324.0  +57.5    336
``azr_ldpc_runs``         982     0      129.9    +1114.0  +38.3    +1224.4  +10.1    +1905.1  +29.7    55
``azr_ldpc_preload``      229     0      29.2     +1268.8  +49.7    +1300.5  +15.1    +1847.3  +24.3    75
``azr_ldpc_bch``          4,328   0      611.5    +1534.5  +45.9    +1795.2  +13.9    +1837.0  +22.2    71
``azr_ldpc_ports``        26,709  0      2,290.2  +660.4   +27.1    +985.6   +10.6    +1979.6  +12.2    275
``azr_ldpc_vnu``          271,951 0      29,452.3 +45.9    +83.2    +1101.6  +10.1    +1807.8  +50.0    1,164
``azr_ldpc_cmem``         100,423 76     13,028.8 +103.8   +82.1    +421.6   +15.2    +103.8   +227.5   802
``azr_ldpc_qstore_slice`` 6,147   6      571.9    +1229.0  +113.0   +1599.2  +29.9    +1879.1  +38.5    97
``azr_ldpc_pmem``         Fail    80
========================= ======= ====== ======== ======== ======== ======== ======== ======== ======== =====

The total negative slack of setup and hold was zero at both corners in
every part. The check nodes keep the least setup slack, +1.4 ps at WC.
After detailed routing they had -43.2 ps on paths from the input
``in_valid`` into the enables of the ``acc_m2`` registers, which the
repair of Section 1.5 closed. The cores, utilizations and clock insertion
delays of the parts are given in the following table. The insertion delay
is the range over the registers and macros after clock tree synthesis at
WC, as the flow log gives it.

========================= ========== ===== ===================
Top module                Core area  Util. Insertion delay
                          (um^2)     (%)   (ps)
========================= ========== ===== ===================
``azr_det_engine``        35,751.6   63.8  195 to 300
``azr_outer``             63,812.8   58.6  330 to 336
``azr_det_dispatch``      148,761.0  3.1   416 to 424
``azr_ldpc_ctrl``         1,562.5    58.3  94 to 95
``azr_ldpc_cnu``          98,009.7   22.1  445 to 451
``azr_ldpc_endpass``      30,942.6   31.5  275 to 282
``azr_ldpc_runs``         206.3      62.9  73 to 74
``azr_ldpc_preload``      13,877.1   0.2   31 to 32
``azr_ldpc_bch``          950.7      64.3  96 to 97
``azr_ldpc_ports``        92,001.8   2.5   17
``azr_ldpc_vnu``          74,438.9   39.6  340 to 355
``azr_ldpc_cmem``         341,762.0  65.9  558 to 580
``azr_ldpc_qstore_slice`` 42,040.6   41.2  114 to 257
``azr_ldpc_pmem``                          Fail
========================= ========== ===== ===================

Most of the cells that layout adds are hold buffers on the paths from the
unit's inputs (Section 1.4). The variable nodes carry 129,238 of them,
more than the 109,483 cells of their synthesis. The repair of Section 1.5
added 1,770 hold buffers in the check nodes, 1,562 in the window engine
and fewer in the other parts, 249 of them in the present layout of the
outer decoder. The outer decoder's hold at BC ends 1.5 ps above the 10 ps
margin.

The preload passes each Le_det word to a posterior write port with only a
sign extension. Synthesis puts a buffer on each of the 2,560 bits of the
write word, which layout removes, so 229 of its 2,697 synthesis cells
remain. The ports unit is almost all multiplexers from its inputs straight
to its outputs, and its only registers are the two of the Le_det grant.
Its slot-1 write words pass through it unchanged to both memories.

The outer decoder takes no size from the build. After its explanation
scan changed, the small build's outer decoder was laid out by ``make
pnr-azr_outer PNR_BUILD=small NUM_CORES=3``. Its unit synthesis wrote a
netlist equal byte for byte to that of the large build, and its layout
passed the report check with the same figures as the large build's row
above and the same final netlist, byte for byte, in 858 s of flow run
time. The detector dispatch of the small
build has eight engines and 6,815 port bits, and its figures are given in
Section 3.

2.3 Timing fixes in the RTL
---------------------------

The end pass was changed so that only one register set is loaded from its
input ports. Both changes below keep the block bit-exact with the model.

* The posterior read trails the Le_det request by one clock, so both words
  arrive in the same clock. The extrinsic word and the hard decisions are
  formed from the ports and held in one stage register of 2,312 bits, which
  writes to the Le_ldpc and data ports while the write queue is empty. The
  posterior register and one queue entry are gone, the registers drop from
  11,854 to 9,297, and four credits cover the stage, three queue entries
  and the two reads in flight, so the end pass still takes one column a
  clock. The shortest end pass of the LDPC unit test, from start to done,
  took 149 clocks before and after the change.
* As first written, the stage word went to the queue only when the ports
  had not taken it, so every queue register was enabled through the ready
  inputs. The free tail entry of the queue now takes the stage word in
  every clock in which the stage holds one and the queue has room, and
  only the tail pointer follows the ready inputs. A stage word that meets
  a full queue stays in the stage, which the credits allow. This change
  did not lower the hold repair. A layout with the first change alone
  passed clock tree synthesis with 9,318 hold ends and 34,262 hold buffers
  and was stopped in global routing, and the layout with both changes
  counted 9,329 ends and 33,410 buffers up to the same stage (34,665 in
  all). A path between two registers with little logic between
  them misses hold by up to the 50 ps clock uncertainty and the 10 ps
  margin, so most of these ends are taken to be such paths. The split of
  the ends by start point was not measured.

With both changes, the LDPC unit tests of both builds in both simulators
(``make test-ldpc-sim-large``, ``make test-ldpc-vlt-large`` and their
small forms, two seeds each), ``top-sim-large-smoke``,
``top-sim-large-random``, ``top-sim-small-small_smoke``, their Verilator
forms (``top-vlt-...``) and ``make lint`` passed. The stage held a word
at a full queue in 135 clocks of seed 1, counted in a copy of the module
with a counter added.

Two changes to the window engine came out of its layout. The first
layout run, stopped after global routing, had +7 ps of setup slack after
clock tree synthesis at the slow corner. Both changes keep the engine
bit-exact with the model.

* The next state of the window buffer ring, the loader and the a priori
  pointer no longer depends on the cancel tag compare. The flush already
  overrides every state update, so only the request ports keep the flush
  term. The unit tests of the detector (``make test-det``, both builds,
  both simulators, three seeds each) passed with this change.
* The NP coefficients, the ideal values and the targets are registered at
  the engine's inputs. Their path from the port ran through the hold
  buffers of the port and the branch-metric multiply in one clock. The
  configuration is locked while the block runs (Azumaya-RDC Interface
  Specification, Section 7.1), so the added clock is not visible. With
  both changes, ``det-sim-large-seed1``, ``det-sim-small-seed1``,
  ``det-vlt-large-seed1``, ``top-vlt-large-smoke``,
  ``top-sim-large-smoke``, ``top-sim-large-random`` and
  ``top-sim-small-small_smoke`` passed.

2.4 Sector buffer
-----------------

The whole sector buffer (``azr_sector_buffer``) was taken to global
routing first, to see whether it can be laid out as one unit on this
machine. Its synthesis gives 50,452 cells with 168 macros among them, and
5,368 registers, and at 40 % utilization its die is 930 um on a side.
``make pnr-azr_sector_buffer PNR_TARGET=grt NUM_CORES=2`` took the flow
2,443 s to the end of global routing, with a peak of 4.8 GB in that
stage. The clock tree reaches the response registers about 1.2 ns after
the clock port, and every path from a port pays this insertion delay as
hold (Section 1.4). At the end of global routing, hold repair had stopped
with misses of up to 734 ps at WC on paths from the read ports, removal
from ``rst_n`` missed by 572 ps, and setup missed by 42 ps on a path from
the detector's write port to a Le_det macro. The flow then had no repair
after global routing (Section 1.5), so a full layout would have failed its
report check, and the whole buffer was not laid out further.

The four array units were laid out instead, each by its own
``make pnr-<unit> NUM_CORES=2``, and their cores are 190 um to 535 um on a
side. The sample arrays, the Le_ldpc arrays and the data areas pass their
report checks. The first layout of the Le_det arrays met setup at both
corners and hold at BC, but one end missed hold at WC by 4.2 ps after
detailed routing. The path runs from a fakeram7_256x256 macro through one
AND-OR cell and one hold buffer into a register of the LDPC's wide
response. The macro takes the clock 260 ps earlier than that register, and
the wide response selects one of five arrays, where a narrow response
selects one of twenty, so its path is the shortest of the response paths.
Hold repair after global routing left every end at least 10 ps of margin
(``HOLD_SLACK_MARGIN``), which detailed routing took away at this end,
and the flow had no repair after detailed routing then (Section 1.5). A second run
of the Le_det arrays at 45 % utilization missed hold at five ends, by up
to 10.8 ps with a skew of 478 ps, so that setting was not kept. No change
to the RTL was made, because the path has one cell and the miss comes
from the clock tree. The Le_det arrays now repair hold with a margin of
30 ps (``syn/config.mk``), which is a tighter check and leaves room for
what detailed routing takes. Laid out again this way
(``make pnr-azr_buf_led NUM_CORES=4``), they pass the report check with
+23.2 ps of hold at WC and +25.5 ps at BC, and the added hold buffers
leave +43.7 ps of setup at WC.
2.5 LDPC variable nodes, stores and posterior memory
----------------------------------------------------

These four parts failed in every earlier layout for one cause. Their dies
were sized for their pins or macros, 711 um to 834 um a side at the
settings of that time, and on such a die the clock tree took 690 ps to
980 ps to reach the registers and macros. The port budgets of Section 1.2
are measured from the ideal clock edge, so every input that reached a
register or a macro pin missed hold by about the insertion delay, and hold
repair ran into its buffer caps with tens of thousands of ends still
failing. Every path from a register or macro to an output lost the same
delay from its budget, and setup missed by up to 614 ps on the read data
of the stores. Each part is now mended as follows, and none of the
constraints of Section 1.2 changed. Two parts still fail.

* Variable nodes. The pins sit on two layers each way, M4 and M6 for the
  horizontal edges and M5 and M7 for the vertical ones, one track apart
  (``IO_PLACER_H``, ``IO_PLACER_V``, ``PLACE_PINS_ARGS``), so the die
  shrinks from 772 um to 277 um a side at 20 % core utilization. The clock
  tree is built from BUFx12f, BUFx16f and BUFx24 cells with clusters of up
  to 64 registers within 60 um (``CTS_BUF_LIST``, ``CTS_CLUSTER_SIZE``,
  ``CTS_CLUSTER_DIAMETER``), which gives six levels where the default gave
  eight. After routing, the insertion delay is 282 ps to 338 ps at WC and
  172 ps to 214 ps at BC. No RTL changed.
* Check memory. Not mended, and ``make pnr-azr_ldpc_cmem`` fails. Its
  layout on the present RTL, at 40 % utilization on a die of 739 um a
  side, was stopped at the start of global routing with setup -221.9 ps on
  the outputs ``old_magnitude`` and 17,660 ends missing hold, the worst by
  387.6 ps at the data pins of the record macros. At 65 % utilization (a
  die of 587 um) setup closed in clock tree synthesis, but hold still
  missed by up to 695 ps at 32,659 ends. A version of the RTL that takes
  every input into a register on the falling edge passed its own layout
  (setup +103.8 ps at WC, hold +15.2 ps at BC, 100,423 cells at 65 %
  utilization), but in ``make synth`` the whole large build grew by
  111,417 cells and its estimate missed the clock by 15 ps, on a path from
  the scheduler's cancel tag into a window engine's sample memory. That
  RTL was therefore not kept.
* Q store. The store is cut into twelve slices one macro wide (Section
  2.1), each on a die of 209 um a side with six macros, where the tree
  reaches the macros in 114 ps to 257 ps at WC. A layout of the whole
  store at 65 % utilization, on a die of 561 um with the pins on two
  layers each way, still had 614 ps to 1,035 ps of insertion delay, and
  hold repair stopped at its cap with 17,206 ends failing. That layout
  was stopped in clock tree synthesis and is not part of the flow.
* Posterior memory. Not mended, and ``make pnr-azr_ldpc_pmem`` fails. Its last layout on
  the present RTL, at 40 % utilization on a die of 834 um a side, was
  stopped in the hold repair of clock tree synthesis with 45,476 ends
  missing hold, the worst by 1,093.7 ps at a write-buffer register behind
  an input, and setup at -613.9 ps on the outputs ``rd_data``. A trial
  with falling-edge registers on its inputs and bank heads, as tried for
  the check memory, at 65 % utilization was routed but failed: setup missed by
  171.9 ps at WC at 2,243 ends, from the valid registers of the write
  buffer into the falling-edge copies of the bank heads, the router's
  report held violations, and extraction found 181 shorts. The RTL of that
  trial was not taken into the design, because its tests were not
  completed. The part is therefore listed in Section 5 with these figures.

3. Results
==========

Every unit of the first table of Section 2 was laid out on the present RTL
by its own ``make pnr-<unit> NUM_CORES=2`` run with the settings and
constraints of Section 1, and every one passed the report check. The
parts of the larger units are given in Section 2.2. ``make pnr`` was not
run as one call, so its run time was not measured, and the units were
laid out two to four at a time on the shared machine.

Size, routing and run time are given in the following table. Synthesis
cells are those of the unit's own synthesis, and cells after layout include
the buffers, clock tree and hold cells that layout added. Area is that of
the logic cells and the macros. Run time is the wall time of the stock flow
alone on a shared machine.

=================== ========== ======== ======== ========== ========== ===== ===== ======== ========
Unit                Synthesis  Cells    Macros   Area       Core area  Util. DRC   Unrouted Run time
                    cells                        (um^2)     (um^2)     (%)         nets     (s)
=================== ========== ======== ======== ========== ========== ===== ===== ======== ========
Intake              28,678     39,217   0        4,902      8,094      60.6  0     0        161
LMS taps            21,751     31,894   0        4,077      6,535      62.4  0     0        213
Output              23,270     51,414   0        5,600      6,844      81.8  0     0        157
Registers           2,795      4,451    0        613        952        64.4  0     0        72
Sector buffer slice 7,935      50,376   48       116,718    281,942    41.4  0     0        462
Le_det arrays       20,288     66,116   60       104,785    252,286    41.5  0     0        758
Le_ldpc arrays      19,096     95,235   40       121,150    285,970    42.4  0     0        1,077
Data areas          3,124      12,296   20       15,210     35,966     42.3  0     0        134
Scheduler           15,070     23,056   0        3,169      5,016      63.2  0     0        127
=================== ========== ======== ======== ========== ========== ===== ===== ======== ========

The worst setup and hold slack (WNS) of both corners are given in the
following table, in picoseconds, after routing and extraction. The total
negative slack (TNS) was 0 for setup and hold at both corners in every
unit. The recovery and removal slacks are the worst of the checks from
``rst_n`` over both corners.

=================== ========= ========= ========= ========= ========= =========
Unit                Setup WC  Hold WC   Setup BC  Hold BC   Recovery  Removal
=================== ========= ========= ========= ========= ========= =========
Intake              +907.2    +76.5     +1212.4   +12.2     +1736.3   +45.1
LMS taps            +550.7    +84.9     +1320.4   +13.3     +1482.5   +41.2
Output              +1195.9   +82.8     +1645.3   +15.2     +1658.3   +67.3
Registers           +455.9    +66.7     +910.9    +14.1     +1681.2   +36.1
Sector buffer slice +309.3    +20.0     +1220.2   +12.5     +1047.8   +188.1
Le_det arrays       +42.0     +37.1     +916.5    +32.4     +1202.1   +183.4
Le_ldpc arrays      +210.3    +11.1     +851.8    +10.0     +761.1    +103.4
Data areas          +335.7    +47.6     +861.8    +14.9     +1117.1   +87.8
Scheduler           +368.2    +82.2     +874.4    +13.1     +1414.3   +37.8
=================== ========= ========= ========= ========= ========= =========

The small build was laid out by ``make pnr-<unit> PNR_BUILD=small
NUM_CORES=2`` for the units of the following table, and every one passed
the report check with no router DRC violation, no unrouted net and a TNS
of 0. Slacks are in picoseconds. The output unit, the window engine, the
outer decoder and the arrays of the sector buffer take no size from the
build, so their figures equal those of the large build except for the run
time, and they are not repeated. The LMS taps were not laid out in the
small build.

=================== ========== ======== ========= ========= ========= ========= ========= ========= ========
Unit                Synthesis  Cells    Setup WC  Hold WC   Setup BC  Hold BC   Recovery  Removal   Run time
                    cells                                                                           (s)
=================== ========== ======== ========= ========= ========= ========= ========= ========= ========
Intake              20,784     29,521   +892.6    +81.5     +1238.6   +13.5     +1716.6   +39.8     143
Registers           2,790      4,494    +452.5    +60.0     +909.9    +12.4     +1731.1   +39.7     57
Scheduler           14,980     22,767   +485.9    +80.8     +920.9    +12.6     +1551.9   +42.4     109
Detector dispatch   7,225      26,057   +511.3    +81.1     +966.1    +15.4     +1251.7   +73.7     142
=================== ========== ======== ========= ========= ========= ========= ========= ========= ========

Most of the cells that layout added are hold buffers on the paths from the
unit's inputs and from ``rst_n`` (Section 1.4), and they are the main
weakness of these results (Section 5). Every unit and part ends with at
least the 10 ps hold margin at BC, most of them after the repair of
Section 1.5. The sector buffer slice is the unit whose hold failed before
that repair (-4.3 ps at BC after detailed routing, +12.5 ps after it).

4. Adding a unit
================

A unit is added to the layout as follows.

1. The unit is a module of ``rtl/azr_large.f`` whose parameters default to
   the large build, with the clock ``clk`` and, where it has reset state,
   the reset ``rst_n`` as ports. No wrapper for layout is written inside
   ``rtl/``.
2. Its module name is added to ``PNR_UNITS`` in ``syn/pnr.mk``. One unit is
   laid out with ``make pnr-<module> NUM_CORES=2``, without editing the
   list.
3. A unit with macros, or with more pins than the perimeter of its die at
   50 % holds, gets its core utilization in ``syn/config.mk``, under a test
   of ``AZR_UNIT`` as ``azr_buf_samples`` and ``azr_ldpc_endpass`` have.
   The end pass and the preload were laid out with about ten pins to a
   micrometre of core perimeter. Where the die would then be large enough
   to slow the clock tree, the pins go on two layers each way at one track
   apart, as for the variable nodes and the ports. Every other
   setting and the SDC stay shared, and a macro that the RAM wrappers can
   place is already in ``AZR_MACROS``.
4. The unit passes when ``make pnr-<module>`` ends without error, which
   includes the report check of Section 1.3. Its figures go into the table
   of Section 3 from the summary line that the check prints, and a unit
   that fails is listed there with its figures and in Section 5.

``PNR_TARGET`` names the last target of the stock flow (``finish`` by
default). A large unit can first be taken to global routing with
``make pnr-<module> PNR_TARGET=grt``, to see whether it fits the machine's
memory and time. The report check then fails, because no routed figures
exist.

5. Known issues
===============

The open items of layout are listed in the following table.

=============================================== ==================================================
Issue                                           Reason or status
=============================================== ==================================================
Hold buffers on the unit inputs                 Port delays are measured from the ideal clock
                                                edge, while the registers of a laid-out unit see
                                                the insertion delay of its tree, so every path
                                                from an input pays that delay as hold. Inside
                                                ``azr_top`` the registers that drive these inputs
                                                sit on the same tree, so most of these buffers
                                                would not be needed there. The variable nodes
                                                carry 129,238 of them.
Check memory and posterior memory fail          ``make pnr-azr_ldpc_cmem`` and
                                                ``make pnr-azr_ldpc_pmem`` fail, so
                                                ``make pnr`` fails. Best figures on the present
                                                RTL (Section 2.5): check memory setup -221.9 ps
                                                and hold -387.6 ps, posterior memory setup
                                                -613.9 ps and hold -1,093.7 ps, both stopped
                                                before routing. Falling-edge input registers
                                                passed the check memory's layout but broke the
                                                synthesis estimate of ``make synth``.
Unit ports timed by budget only                 The paths between units are timed against the
                                                port budgets of Section 1.2 on each side, never
                                                whole. No layout of ``azr_top`` was made. A path
                                                from the variable nodes through the ports unit
                                                into a posterior memory crosses three budgets.
Units not laid out                              The detector and the LDPC decoder as whole units,
                                                in both builds. Of the detector only one window
                                                engine and the dispatch, of the LDPC decoder only
                                                the parts of Section 2.1, and of the Q store one
                                                slice were laid out. No LDPC part and no LMS
                                                taps were laid out in the small build. The whole
                                                sector buffer was taken to global routing only
                                                (Section 2.4). The two gates of ``azr_top`` are
                                                in no layout.
Thin setup of the check nodes                   +1.4 ps at WC after the repair of Section 1.5,
                                                from -43.2 ps after detailed routing, on paths
                                                from ``in_valid`` (Section 2.2).
Reset delay buffers                             The reset of some units passes through buffers
                                                that the hook of Section 1.4 added. Inside
                                                ``azr_top`` the reset of every unit comes from
                                                one net, and its removal there is timed by no
                                                layout.
Hold margin of the Le_det arrays                The Le_det arrays repair hold with a margin of
                                                30 ps instead of 10 ps, because detailed
                                                routing took 14 ps from one end at their
                                                first layout (Section 2.4).
Clock skew of the array units                   The macros take the clock earlier than the
                                                response registers behind them. The flow log
                                                gives insertion delays of 482 ps to 808 ps in
                                                the sample arrays, 413 ps to 697 ps in the
                                                Le_det arrays, 390 ps to 772 ps in the Le_ldpc
                                                arrays and 167 ps to 386 ps in the data areas.
Run times                                       Measured on a machine shared with other layout
                                                and simulation runs, so they vary from run to
                                                run.
=============================================== ==================================================
