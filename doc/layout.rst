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

=================== ======================== ==================================================
Unit                Top module               Contents
=================== ======================== ==================================================
Window engine       ``azr_det_engine``       One of the 16 engines of the detector, with its
                                             four fakeregfile_64x64 forward-metric stores
Outer decoder       ``azr_outer``            Whole unit
LDPC control        ``azr_ldpc_ctrl``        Layered schedule, interlocks and run control,
                                             with the write-back queue
                                             (``azr_ldpc_writeback``)
LDPC check nodes    ``azr_ldpc_cnu``         The check-node units of one layer, for both
                                             circulant slots
LDPC end pass       ``azr_ldpc_endpass``     Extrinsic output and hard decisions
Detector dispatch   ``azr_det_dispatch``     Job dispatch, ideal table (``azr_det_ideal``),
                                             target sums, the three buffer port arbiters
                                             (``azr_det_arb``) and response routing
LDPC run queue      ``azr_ldpc_runs``        Run acceptance, memory assignment and end-pass
                                             hand-off
LDPC preload        ``azr_ldpc_preload``     Le_det load of the idle posterior memory
LDPC syndromes      ``azr_ldpc_bch``         BCH syndromes s1 and s3 of the end pass
LDPC variable nodes ``azr_ldpc_vnu``         Read path (memory select, lane shifter, Q) and
                                             write-back path (new posterior, inverse lane
                                             shifter) of one circulant slot
LDPC check memory   ``azr_ldpc_cmem``        Sign RAMs and layer records, with 76
                                             fakeram7_256x256 macros
LDPC Q store        ``azr_ldpc_qstore``      Three Q buffers of each circulant slot, with 72
                                             fakeram7_256x256 macros
Posterior memory    ``azr_ldpc_pmem``        One of the two posterior memories, with its 80
                                             fakeram7_256x256 bank macros and write buffer
=================== ======================== ==================================================

The window engine and the detector dispatch together hold all the logic of
the detector, whose top module ``azr_detector`` only wires 16 engines to
one dispatch. Of the LDPC decoder,
the variable nodes, the stores and the posterior memory fail (Section 2.5).
The lane shifters (``azr_ldpc_shift``) sit inside the variable nodes and
are laid out with them, and ``azr_ldpc`` itself holds only the instances of
its parts, the Le_det port and the port selection of the two posterior
memories.

The variable nodes have 21,531 pins for 109,483 cells (synthesis of
``make pnr-azr_ldpc_vnu``), so their die is sized for the pins (2.5 %
utilization). The check memory, the Q store and the posterior memory are
sized for their macros (40 %).

The LDPC parts default to the two circulant slots of the large build, so
``make pnr PNR_BUILD=small`` lays out only the window engine, the outer
decoder and the detector dispatch of these parts. Of these, the detector
dispatch was laid out in the small build, and the outer decoder on an
earlier RTL (Section 2.2).

2.2 Results of the large units
------------------------------

The figures of each part, as printed by the report check of
``make pnr-<module>``, are given in the following table. Slacks are in
picoseconds, areas in square micrometres and run times in minutes of wall
clock on the shared machine. Cells are counted after routing, as defined in
Section 1.3.

==================== ======= ====== ======== ======== ======== ======== ======== === ======== ====== =====
Top module           Cells   Macros Area     Setup WC Hold WC  Setup BC Hold BC  DRC Unrouted Result Run
==================== ======= ====== ======== ======== ======== ======== ======== === ======== ====== =====
``azr_det_engine``   167,755 4      21,538.1 +392.4   +56.8    +882.8   +4.2     0   0        Pass   32.2
``azr_outer``        307,987 0      37,892.4 +587.9   +58.3    +1247.5  +5.0     0   0        Pass   9.2
``azr_ldpc_ctrl``    7,276   0      910.7    +867.1   +67.8    +1152.6  +9.9     0   0        Pass   11.8
``azr_ldpc_cnu``     202,928 0      21,291.0 +61.2    +75.7    +989.0   +8.3     0   0        Pass   44.9
``azr_det_dispatch`` 48,096  0      4,451.0  +170.1   +67.0    +794.9   +9.2     0   0        Pass   44.7
``azr_ldpc_endpass`` 85,310  0      9,764.4  +1052.1  +80.4    +1583.6  +9.7     0   0        Pass   14.0
``azr_ldpc_runs``    929     0      123.9    +1115.4  +30.9    +1224.2  +9.9     0   0        Pass   6.5
``azr_ldpc_preload`` 220     0      29.1     +1268.8  +42.3    +1300.5  +9.9     0   0        Pass   4.4
``azr_ldpc_bch``     4,328   0      611.5    +1534.5  +45.9    +1795.2  +13.9    0   0        Pass   5.0
``azr_ldpc_vnu``     109,483 0                                                                 Fail
``azr_ldpc_cmem``    40,697  76                                                                Fail
``azr_ldpc_qstore``  6,369   72                                                                Fail
``azr_ldpc_pmem``    377,818 80                                                                Fail
==================== ======= ====== ======== ======== ======== ======== ======== === ======== ====== =====

Setup and hold are the worst slacks, and the total negative slack of each
is zero wherever the worst slack is positive. Area is the area of the
logic cells, without the macros. The window engine and the outer decoder
ran with ``NUM_CORES=2``, the LDPC parts with ``NUM_CORES=1``, and two or
three layouts ran at once on a machine loaded far past its eight cores, so
the run times are long and vary from run to run. Recovery and removal from
``rst_n`` have positive slack in every unit that was routed. The worst
removal slack is +70.2 ps in the window engine, +51.6 ps in the outer
decoder, +55.6 ps in the LDPC control and +70.7 ps in the check nodes. The
flow log of the check nodes counts over 100,000 hold buffers inserted over
its repairs, against 89,832 cells after synthesis.

The outer decoder was laid out on the present RTL, with the explanation
scan of the closed form (Azumaya-RDC Microarchitecture, Section 6), by
``make pnr-azr_outer NUM_CORES=2``. The other parts of the table were laid
out before the scheduling rework, and those whose RTL has changed since
are listed in Section 3. The further figures of the window engine and the
outer decoder, from the same summary lines, are given in the following
table.

==================== ========== ===== ========= ========
Top module           Core area  Util. Recovery  Removal
                     (um^2)     (%)   (ps)      (ps)
==================== ========== ===== ========= ========
``azr_det_engine``   35,578.2   63.2  +1294.2   +70.2
``azr_outer``        64,867.5   58.4  +922.3    +51.6
==================== ========== ===== ========= ========

The outer decoder's own synthesis gives 244,860 cells and 25,023
registers, with a worst slack of -205.6 ps before repair. Without the
explanation scan the same synthesis gives 172,125 cells and 19,205
registers, and the layout 223,250 cells, so the scan costs 72,735 cells
(42 %) in synthesis and 84,737 after layout. The flow log counts 38,931 hold buffers inserted (37,159
in clock tree synthesis and 1,772 in global routing), and the hook of
Section 1.4 added no reset delay buffer. The worst setup path at WC
(+587.9 ps) runs from the input ``led_rsp_valid`` into an entry of the
Le_det queue of the fetch stage (``u_fetch.u_led_fifo.mem``), and the ten
worst setup paths of the final report all start at that input. The worst
hold path at BC (+5.0 ps) runs from the hard-decision register of the read
pass into its next stage (``u_read.w1_hard_q`` to ``u_read.w2_hard_q``).
The worst hold path at WC (+58.3 ps) is the same path, and the next one
runs inside the explanation scan (``u_select.u_explain.closed_lane_q`` to
``pick_lane_q``, +60.8 ps). Where
synthesis has negative slack it adds a note to its results, which the unit
synthesis script writes as a comment line, so the report check reads the
results without an unparsed line.

The end pass, the run queue, the preload and the syndrome unit were laid
out one at a time with ``NUM_CORES=2`` and the reset delay of Section 1.4,
the end pass on the RTL of Section 2.3. Their removal slacks are +57.5 ps,
+24.5 ps, +20.0 ps and +22.2 ps, and their recovery slacks +1,324.0 ps,
+1,841.9 ps, +1,860.1 ps and +1,837.0 ps. The end pass got 17 reset delay
buffers and the other three none. The flow log of the end pass counts
34,665 hold buffers over its repairs, against 42,010 cells after
synthesis. Its core utilization is 19 % (31.6 % after layout), which keeps
the die of its first layout (about 176 um on a side) for the same 6,970
pins on a smaller cell area.

The preload passes each Le_det word to a posterior write port with only a
sign extension. Synthesis puts a buffer (BUFx2) on each of the 2,560 bits
of the write word, which layout removes, so 220 of its 2,697 synthesis
cells remain. Its 4,384 pins set a core of 13,877 um^2 at 1.5 % utilization
(``syn/config.mk``), 0.2 % after layout.

The first layout of the end pass, on the RTL before Section 2.3, stopped in
clock tree synthesis. Its flow log counts 11,700 ends that missed hold
after the tree was built, with an insertion delay of about 297 ps. Only 46
of them were removal checks, those of the registers that ``rst_n``
resets. The others were data ends that the input ports loaded: the 2,560
bits of the posterior register behind ``rd_data`` and the four 2,312-bit
write queue entries, each loaded through the extrinsic arithmetic from
``led_rsp_data``. Hold repair spent its
buffer cap on these ends (11,544 buffers in the stage and 41,571 in the
hook) and left the worst removal miss (-284.7 ps at ``tag_q``) as it was.
The reset net was one port buffer driving the 46 registers, so the reset
reached them about 110 ps after the clock edge at WC, while the clock
reached them 299 ps after it. The die, sized for the pins, sets the long
tree, and the few reset registers give the reset no tree of its own, so
the reset misses removal by about the whole insertion delay in any unit
built this way.

The detector dispatch takes the Le_det write of every engine, so the large
build's dispatch has 12,207 port bits on 1,486 um^2 of cells after
synthesis. Its die is sized for the pins at 1 % utilization
(``syn/config.mk``), a core of 148,490 um^2 of which its cells fill 3 %.
Its registers spread over that die, and the clock tree has an insertion
delay of 459 to 468 ps, so after clock tree synthesis 1,475 ends missed
hold by up to 401 ps on paths from the inputs. The flow log counts 24,009
hold buffers inserted (22,764 at clock tree synthesis and its hook, 1,245
at global routing), against 9,871 cells after synthesis. The worst setup
paths at WC run from the write requests of the engines through the
round-robin choice and the select of the write word into the output
register of the write arbiter. Removal from ``rst_n`` has +137.2 ps of
slack and recovery +741.8 ps. No path needed a fix in the RTL.

The detector dispatch was also laid out in the small build, by
``make pnr-azr_det_dispatch PNR_BUILD=small NUM_CORES=2``, and passed the
report check with the figures of the following table, with no router DRC
violation and no unrouted net. The small build's dispatch has eight
engines and 6,815 port bits, its clock tree has an insertion delay of 352
to 359 ps, and the flow log counts 11,792 hold buffers inserted.

==================== ======= ======== ======== ======== ======== ======== ======== ======= ======
Top module           Cells   Area     Setup WC Hold WC  Setup BC Hold BC  Removal  Util.   Run
                             (um^2)                                                (%)
==================== ======= ======== ======== ======== ======== ======== ======== ======= ======
``azr_det_dispatch`` 26,541  2,731.7  +606.7   +48.1    +971.3   +1.8     +59.5    2.5     29.3
==================== ======= ======== ======== ======== ======== ======== ======== ======= ======

The outer decoder takes no size from the build, and its small build was
not laid out on the present RTL. Its unit synthesis, the first step of
``make pnr-azr_outer PNR_BUILD=small`` run alone with the same command
and one thread, writes the netlist of the large build byte for byte. On
the earlier RTL, in which the closed form was taken on its syndromes
alone, the same held, and the flow then wrote the same routed netlist in
both builds. The figures of the large build are therefore expected to
hold for the small build, but no layout of the small build checks this.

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
the detector's write port to a Le_det macro. The flow repairs no timing
after global routing, so a full layout would fail its report check, and
the whole buffer was not laid out further.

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
and the stock flow repairs no timing after detailed routing. A second run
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

The layouts of the variable nodes, the check memory and the Q store ran
with the hooks as they were before the reset delay of Section 1.4 was
added, and none of them was run again with it. The posterior memory ran
with the present hooks.

The layout of the variable nodes (``make pnr-azr_ldpc_vnu``) was stopped
at the start of global routing, after clock tree synthesis had failed on
hold. Its die of 772 um a side is sized for 21,531 pins, and the clock
tree has an insertion delay of 691 ps to 753 ps, while every input is
timed to arrive 50 ps after the ideal edge (Section 1.2). Every path from
an input to a register therefore missed hold, by up to 733 ps. Setup had
no failing end after placement. The hold repair of clock tree synthesis
inserted 40,811 buffers up to its cap, and the hook of Section 1.4 a
further 115,433, after which 7,148 ends still missed hold, the worst by
397.1 ps. The hold cells also moved other cells, so the worst setup slack
fell from +2.9 ps to -38.2 ps. The cells in the table of Section 2.2 are
those of synthesis. Neither of the two remedies was tried: timing the
ports against a clock that carries the insertion delay of the tree
(Section 5), or splitting the slot into its read and write-back paths so
that each half needs a die of half the side.

The first layout of the check memory (``make pnr-azr_ldpc_cmem``) was
stopped during the setup repair of clock tree synthesis, at a worst setup
slack of -620.7 ps at WC with 1,979 ends failing. Every failing end was an
output ``old_magnitude`` or ``old_sign``. The path ran from the input
``old_layer_parity`` through the selection of a bank of old records
(4,352 bits) and the compare with ``old_index`` to the output, so it had
only the budget of an input straight to an output (1,328 ps, Section 1.2),
on a die of 739 um a side that is sized for its 76 macros. The cells in the
table of Section 2.2 are those of its synthesis.

The check memory now selects that bank one clock ahead, from the layer
parity of the sign read (``sign_rd_layer_parity``), and registers the
selected record. The read schedule gives the sign read one clock before
the old messages of the same layer, and an assertion in ``azr_ldpc``
checks that ``old_layer_parity`` equals the sign read's parity of the clock
before. The inputs ``old_index`` and ``old_zero`` still reach the outputs
in the same clock.

The second layout, from the present RTL, was stopped at the start of
global routing. Before repair in clock tree synthesis the worst setup
slack was -630.3 ps against -1,035.1 ps in the first layout, and after
repair -205.6 ps at 49 ends. The worst path then ran from the registered
record (``old_rec_selected``) to an output ``old_magnitude``, because the
clock tree has an insertion delay of 783 ps to 976 ps on this die and the
output budget is measured from the ideal edge. Hold repair inserted 29,529
buffers up to its cap and the hook of Section 1.4 a further 88,588, after
which 17,660 ends still missed hold, the worst by 387.6 ps at the data pins
of the record macros, and the worst setup slack was -221.9 ps.

The layout of the Q store (``make pnr-azr_ldpc_qstore``) was stopped in
clock tree synthesis. Setup repair left 6,144 ends at a worst slack of
-575.7 ps at WC, every one an output ``rd_data``, whose path runs from the
clock of a macro through the selection of one of three buffers to the
output within the output budget of 700 ps. Hold repair then found 18,624
ends failing, with a worst hold slack of -761.6 ps at the data pins of the
macros, whose clock arrives late on a die of 711 um a side (72 macros at
40 % utilization). Registering ``rd_data`` would clear the setup paths but
adds a clock to the read, so the read schedule in ``azr_ldpc_ctrl`` would
have to issue the Q store read one clock earlier. This change was not
made.

The layout of the posterior memory (``make pnr-azr_ldpc_pmem``), on a die
of 834 um a side, was stopped in the hold repair of clock tree synthesis.
Setup repair had left 5,190 ends at a worst slack of -613.9 ps at WC,
every one an output ``rd_data``, the worst from the bypass flag
(``bypass_q``) through the selection of the bank or bypass word to the
output. Hold repair inserted 117,534 buffers and left 45,476 ends failing,
the worst by 1,093.7 ps at a write-buffer register behind an input. As in
the Q store, a registered ``rd_data`` would need the read one clock
earlier from the read schedule.

The unit synthesis of the posterior memory, the first step of
``make pnr-azr_ldpc_pmem`` run alone with the same command, was run on
the RTL before and after the change to its write buffer described in
Azumaya-RDC Microarchitecture, Section 8.5. The figures are given in the
following table. Slacks are those of synthesis with ideal clocks, before
any repair. The run times are of a machine loaded far past its eight
cores, so the CPU time is the better guide.

================================== ============ ============
Figure                             Before       After
================================== ============ ============
Cells                              372,004      377,818
Registers                          46,288       46,288
Worst slack (ps)                   -445.4       +288.1
Total negative slack (ps)          -66,286.2    0
CPU time (s)                       199          136
Wall time (s)                      523          206
================================== ============ ============

Later, on a machine less loaded, the synthesis step of
``make pnr-azr_ldpc_pmem`` took 55 s of wall clock and 91 s of CPU time on
the present RTL, with the cells, registers and slacks of the After column.
Synthesis is not held up by one construct. Its own progress notes count
the gates of the selection of a 2,560-bit buffer entry for each of the 8
banks, of the 40,960 register bits of the write buffer and of the read
bypass as 46 %, 16 % and 11 % before the change and 38 %, 19 % and 9 %
after it. Before the change the worst path
ran from ``reserve_col`` through the choice of the retiring entry to the
address of a bank macro. Each bank's head now comes from registers alone,
and a reservation only gates the write. The retirement and the bypass
select their entry by an AND-OR of one-hot terms.

3. Results
==========

Every unit of the first table of Section 2 was laid out by its own
``make pnr-<unit> NUM_CORES=2`` run with the settings and constraints of
Section 1, and every one passed the report check. The Le_det arrays
passed at their second layout, with a wider hold margin (Section 2.4). The parts
of the larger units are given in Section 2.2. ``make pnr`` was not run as
one call.

The scheduler was laid out in both builds on the present RTL, with the
large build's RUN_OVERHEAD of 380 clocks, by
``make pnr-azr_sched NUM_CORES=2`` and
``make pnr-azr_sched PNR_BUILD=small NUM_CORES=2``, and its rows below are
from those runs. The small build's constants did not change, and its unit
synthesis wrote the same netlist byte for byte as from the RTL before the
change, so its figures are those of the earlier layout except for the run
time. The outer decoder was laid out on the present RTL as
well, in the large build (Section 2.2). The other units were laid out on
earlier RTL. The window engine, the detector dispatch, the LDPC control,
the LDPC run queue, the output and the registers have changed in the
scheduling rework since their layouts and were not laid out again, so
their figures describe the RTL before that rework. The RTL of the intake, of the four array units of the
sector buffer and of the other LDPC parts has not changed since their
layouts, apart from the shared packages.

Size, routing and run time are given in the following table. Synthesis
cells are those of the unit's own synthesis, and cells after layout include
the buffers, clock tree and hold cells that layout added. Run time is the
wall time of the stock flow alone on a shared machine. The unit's own
synthesis reported under 10 s of CPU time for each unit.

=================== ========== ======== ======== ========== ========== ===== ===== ======== ========
Unit                Synthesis  Cells    Macros   Area       Core area  Util. DRC   Unrouted Run time
                    cells                        (um^2)     (um^2)     (%)         nets     (s)
=================== ========== ======== ======== ========== ========== ===== ===== ======== ========
Intake              28,674     39,062   0        4,927      8,094      60.9  0     0        306
Output              22,456     47,487   0        5,286      6,574      80.4  0     0        477
Registers           2,811      4,327    0        601        941        63.9  0     0        119
Sector buffer slice 7,935      55,676   48       117,237    281,942    41.6  0     0        1,149
Le_det arrays       20,288     64,498   60       104,698    252,286    41.5  0     0        430
Le_ldpc arrays      19,096     94,845   40       121,140    285,970    42.4  0     0        1,940
Data areas          3,124      12,828   20       15,256     35,966     42.4  0     0        333
Scheduler           15,070     22,817   0        3,174      5,016      63.3  0     0        93
=================== ========== ======== ======== ========== ========== ===== ===== ======== ========

The worst setup and hold slack (WNS) of both corners are given in the
following table, in picoseconds, after routing and extraction. The total
negative slack (TNS) was 0 for setup and hold at both corners in every
unit. The recovery
and removal slacks are the worst of the checks from ``rst_n`` over both
corners.

=================== ========= ========= ========= ========= ========= =========
Unit                Setup WC  Hold WC   Setup BC  Hold BC   Recovery  Removal
=================== ========= ========= ========= ========= ========= =========
Intake              +909.8    +74.6     +1217.1   +7.8      +1450.9   +33.9
Output              +1279.9   +71.2     +1670.4   +8.0      +1779.2   +41.8
Registers           +391.1    +50.4     +881.7    +9.5      +1706.0   +19.1
Sector buffer slice +376.9    +23.7     +1085.3   +5.0      +1028.9   +302.4
Le_det arrays       +43.7     +23.2     +919.0    +25.5     +1202.4   +183.4
Le_ldpc arrays      +211.9    +16.8     +852.0    +6.1      +761.0    +103.3
Data areas          +323.1    +31.8     +859.6    +9.2      +1281.6   +103.6
Scheduler           +368.2    +75.9     +874.4    +7.3      +1414.5   +37.8
=================== ========= ========= ========= ========= ========= =========

The small build was laid out by ``make pnr-<unit> PNR_BUILD=small
NUM_CORES=2`` for the seven units of the following table, and every one
passed the report check with no router DRC violation, no unrouted net and
a TNS of 0. Slacks are in picoseconds. The output unit and the arrays of
the sector buffer take no size from the build, so their netlists and
figures equal those of the large build, except for the run time.

=================== ========== ======== ========= ========= ========= ========= ========= ========= ========
Unit                Synthesis  Cells    Setup WC  Hold WC   Setup BC  Hold BC   Recovery  Removal   Run time
                    cells                                                                           (s)
=================== ========== ======== ========= ========= ========= ========= ========= ========= ========
Intake              20,781     28,936   +950.8    +72.2     +1198.1   +7.9      +1703.4   +41.3     245
Output              22,456     47,487   +1279.9   +71.2     +1670.4   +8.0      +1779.2   +41.8     272
Registers           2,802      4,342    +516.6    +42.8     +931.6    +9.8      +1692.1   +34.0     103
Sector buffer slice 7,935      55,676   +376.9    +23.7     +1085.3   +5.0      +1028.9   +302.4    693
Le_ldpc arrays      19,096     94,845   +211.9    +16.8     +852.0    +6.1      +761.0    +103.3    726
Data areas          3,124      12,828   +323.1    +31.8     +859.6    +9.2      +1281.6   +103.6    86
Scheduler           14,980     22,482   +485.9    +73.4     +920.9    +9.4      +1573.8   +33.1     66
=================== ========== ======== ========= ========= ========= ========= ========= ========= ========

The Le_det arrays were laid out in the large build only. No RTL change
was made for these units, and the hold margin of the Le_det arrays is
described in Section 2.4. Most of the cells that layout added are hold
buffers. The flow log of each ``make pnr-<unit>`` run
counts 7,962 of them inserted in the intake, 22,499 in the output unit, 878
in the registers, 54,098 in the sector buffer slice, 38,400 in the Le_det
arrays, 69,700 in the Le_ldpc arrays, 6,996 in the data areas and 6,609 in
the scheduler (6,309 in the small build), summed over the repairs of clock
tree synthesis, the hook of Section 1.4 and global routing. They sit on the
paths from the unit's inputs and from ``rst_n`` (Section 1.4), and they are the main weakness of these results
(Section 5).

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
   micrometre of core perimeter. Every other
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
                                                would not be needed there. Timing the ports
                                                against a virtual clock that carries the
                                                insertion delay of the tree was not tried.
Unit ports timed by budget only                 The paths between units are timed against the
                                                port budgets of Section 1.2 on each side, never
                                                whole. No layout of ``azr_top`` was made.
Units not laid out                              The detector and the LDPC decoder as whole units,
                                                in both builds. Of the detector only one window
                                                engine and the dispatch, and of the LDPC decoder
                                                only the parts of Section 2.1, were laid out.
                                                All parts but the dispatch were laid out in the
                                                large build alone. The small build's outer
                                                decoder was laid out on an earlier RTL only,
                                                and its unit netlist on the present RTL equals
                                                that of the large build byte for byte (Section
                                                2.2). The Le_det
                                                arrays of the sector buffer were not laid out in
                                                the small build, and the whole sector buffer was
                                                taken to global routing only (Section 2.4).
Units laid out on earlier RTL                   The window engine, the detector dispatch, the
                                                LDPC control, the LDPC run queue, the output and
                                                the registers changed in the scheduling rework
                                                and were not laid out again, so their layout
                                                figures are those of the RTL before it. Only
                                                the outer decoder (large build) and the
                                                scheduler (both builds) were laid out on the
                                                present RTL (Section 3).
LDPC variable nodes fail hold                   Stopped after clock tree synthesis with 7,148
                                                ends missing hold on a die sized for 21,531
                                                pins (Section 2.5).
LDPC check memory and Q store fail              Both layouts were stopped in clock tree
                                                synthesis with negative setup and hold slack
                                                (Section 2.5).
LDPC posterior memory fails                     Stopped in clock tree synthesis with negative
                                                setup and hold slack (Section 2.5).
Dies sized for pins or macros                   On dies of 710 um to 830 um a side the clock
                                                tree takes 690 ps to 980 ps (variable nodes
                                                and check memory), which the port budgets of
                                                Section 1.2 do not allow for, so every LDPC
                                                part of Section 2.5 fails at its ports.
Reset delay buffers                             The reset of the end pass passes through 17
                                                buffers that the hook of Section 1.4 added.
                                                Inside ``azr_top`` the reset of every unit comes
                                                from one net, and its removal there is timed by
                                                no layout.
Hold below the repair margin                    Hold is repaired with a margin of 10 ps up to
                                                global routing, and the flow repairs no timing
                                                after detailed routing. At BC most units end
                                                between +1.8 ps and +9.9 ps of hold, the outer
                                                decoder at +5.0 ps (Sections 2.2 and 3). No end
                                                is negative, but these ends keep less margin
                                                than the repair asked for.
Hold margin of the Le_det arrays                The Le_det arrays repair hold with a margin of
                                                30 ps instead of 10 ps, because detailed
                                                routing took 14 ps from one end at their
                                                first layout (Section 2.4).
Clock skew of the sector buffer slice           The macros take the clock about 290 ps earlier
                                                than the response registers behind them (clock
                                                skew in the final report of
                                                ``make pnr-azr_buf_samples``). Setup still has
                                                377 ps to spare at WC. The final reports of the
                                                other array units give 145 ps in the data
                                                areas, 245 ps in the Le_det arrays and 358 ps
                                                in the Le_ldpc arrays.
Equivalence and gate-level simulation           The routed netlists of the outer decoder
                                                (large build) and the scheduler (both builds)
                                                are proved equal to the present RTL. Those of
                                                the other units that pass their report check
                                                were proved equal to the RTL that they were
                                                laid out from (Azumaya-RDC Gate-Level Sign-Off,
                                                Section 2.2).
Run times                                       Measured on a machine shared with other layout
                                                and simulation runs, so they vary from run to
                                                run.
=============================================== ==================================================

``make pnr`` stops at the first unit that fails. ``make -k pnr`` lays out
the remaining units as well.
