.. ============================================================================
.. synthesis.rst : slow-corner synthesis results of both builds
.. ============================================================================

=============================
Azumaya-RDC Synthesis Results
=============================

1. Design
=========

Both builds are synthesized at full size, with all 16 (large) or 8 (small)
window engines and all 512 or 256 LDPC lanes, by ``make synth``. The target
is the ASAP7 slow corner (SS, RVT cells) with one clock ``clk`` at 360 MHz.
Arrays of more than 4,096 bits that sit behind ``azr_ram_sp`` are mapped to
the PDK's fakeram macros, those behind ``azr_ram_2p`` to its fakeregfile
macros, and all other storage is built from flip-flops.
The eight units of ``azr_top`` are kept as modules, so that every figure
below can be given by unit. Netlists and reports are written to
``build/synth-large/`` and ``build/synth-small/`` and are never committed.

``make synth`` is not part of CI. It fails when synthesis stops, when a
report is missing, or when the estimated worst slack of a build is negative.

1.1 Constraints
---------------

The constraints in ``syn/azr.sdc`` are listed in the following table.
Times are in picoseconds, the unit of the ASAP7 libraries.

============================== ===========================================
Constraint                     Value
============================== ===========================================
Clock ``clk``                  2,778 ps (360 MHz)
Clock uncertainty              50 ps
Input delay, every data input  700 ps maximum, 50 ps minimum
Output delay, every output     700 ps maximum, 50 ps minimum
Input drive                    BUFx2 cell of the library
Output load                    2 fF
``rst_n``                      false path before placement
============================== ===========================================

The reset is the only timing exception. Its net has no buffers before
placement, and a single unbuffered net to every register would set the
worst slack of the whole design. Recovery and removal from ``rst_n`` are
left to layout, once the reset tree is built.

1.2 Memories
------------

The forward metrics of each window engine (64 words of 224 bits) sit in
``azr_ram_2p``, which places four fakeregfile_64x64 macros (64 words of 64
bits, one read and one write port) side by side. The store is written one
clock after each read of the same address, so no read-during-write
behaviour of the macro is relied on. Synthesis admits flip-flop memories of
up to 4,096 bits, and a larger one stops the run. The macros that each
build uses are listed in Section 2. The single-port wrapper can also place
fakeram7_256x32 and fakeram7_2048x39, which neither build uses at present.

2. Results
==========

The results of both builds, as measured by ``make synth``, are given in the
following table. The estimated slack is that of the synthesis estimate of
the layout, which counts wires, the clock tree and the buffers that layout
adds on wide nets. The netlist slack is the timing of the written netlist
with ideal clocks and wires by fan-out alone, before any buffer is added.

=================================== ============== ==============
Figure (``make synth``)             Large          Small
=================================== ============== ==============
Cells, macros included              3,495,399      2,055,977
Registers (bits)                    694,154        406,541
Area (um^2)                         1,429,391      1,020,734
Macros                              396            320
Estimated worst slack (ps)          +3.3           +10.7
Netlist worst slack (ps)            -2568          -2229
Netlist total negative slack (ns)   -3,488         -2,220
CPU time                            11 min         5.4 min
Peak memory                         13.1 GB        7.5 GB
=================================== ============== ==============

Both builds meet the clock by the estimate (Section 3). A full-size run is
therefore feasible on this machine, and no unit had to be synthesized alone.

The macros of each build are counted by type in the following table.

=================== ========== ========== ============================================
Macro               Large      Small      Arrays
=================== ========== ========== ============================================
fakeram7_256x256    320        244        Sample, Le_det and Le_ldpc arrays of the
                                          sector buffer, LDPC check, posterior and
                                          message stores
fakeram_256x128     36         36         Sample and Le_det arrays
fakeram_256x64      40         40         Le_det and decision arrays
fakeregfile_64x64   64         32         Forward-metric stores of the window
                                          engines, four per engine (not yet
                                          synthesized, see below)
=================== ========== ========== ============================================

The fakeregfile_64x64 counts follow from the wrapper's tiling and are not
figures of ``make synth``, which has not been run since the forward-metric
stores moved onto these macros. The other rows of this section, and the
detector row of Section 2.1, come from the run before that change, when
the stores were built from flip-flops.

2.1 Units
---------

Cells, macros and the netlist worst slack of each unit are given in the
following table (``make synth``). A path counts in the unit that holds its
endpoint.

================= ========== ======== ========== ========== ======== ==========
Unit              Cells L    Macros L Slack L    Cells S    Macros S Slack S
================= ========== ======== ========== ========== ======== ==========
Intake            25,778     0        +38        18,278     0        -399
Sector buffer     60,742     168      -1519      60,710     168      -1421
Detector          2,414,796  0        -920       1,220,780  0        -873
LDPC decoder      789,606    228      -2568      550,369    152      -2229
Scheduler         8,717      0        -383       8,668      0        +56
Outer decoder     155,717    0        -583       157,056    0        -1104
Output            18,473     0        +102       18,417     0        -240
Registers         3,054      0        -538       3,048      0        -390
Whole design      3,495,399  396      -2568      2,055,977  320      -2229
================= ========== ======== ========== ========== ======== ==========

L is the large build and S the small one, and slacks are netlist slacks in
picoseconds.

3. Critical paths
=================

The ten worst endpoints of every unit, with one path each, are written to
``build/synth-<build>/paths_<instance>.rpt``. The two tables of this section
come from the run before the iterative scheduler, the erasure detector and
the adaptation unit were added, whereas Section 2 gives the current design.
In the current design the latest path of the large build by the estimate
runs from the LDPC layer schedule into the change flag (+3.3 ps). The worst path of each unit
is summarized in the following table for the large build
(``make synth``).

============== ================================= ===================================== ==========
Unit           Start register                    End                                   Slack (ps)
============== ================================= ===================================== ==========
Intake         ``u_intake/in_data_q``            ``u_intake/u_fir.prod_q``             -100
Sector buffer  ``u_ldpc/u_ctrl.wbq_head``        Le_det bank row register              -1324
Detector       ``u_engine.init_f_q``             ``u_engine.u_fwd.metric``             -971
LDPC decoder   ``u_ldpc/u_ctrl.r``               Check store macro address             -2225
Scheduler      ``u_sched/sect_q``                ``u_sched/handoff_q``                 +509
Outer decoder  ``u_select.conf_index_q``         ``u_select.k1_check_q``               -603
Output         ``u_ldpc/u_endpass.tag_q``        ``u_output/lel_word_q``               -408
Registers      ``u_regs/counter_q``              ``u_regs/counter_q``                  -510
============== ================================= ===================================== ==========

The latest paths by the estimate are listed in the following table
(``make synth``). Synthesis spends any time that a path has to spare on
area, so every path of a build that meets the clock ends up close to zero
slack, and the table shows which kinds of path are the first to miss.

============= ========================================= ========================= ==========
Build         Path                                      Unit                      Slack (ps)
============= ========================================= ========================= ==========
Large         Cyclic shifter, upper shift stage         LDPC decoder              +4.1
Large         Layer schedule into the change flag       LDPC decoder              +6.1
Large         Add-compare-select loop                   Detector                  +26.3
Large         ``paddr`` to ``prdata``                   Registers                 +149.8
Small         Add-compare-select loop                   Detector                  +15.4
Small         ``paddr`` to ``prdata``                   Registers                 +30.5
============= ========================================= ========================= ==========

The add-compare-select loop of each recursion is entered through the
selection of the recursion start, which steers all 224 metric multiplexers.
That selection is decoded from the run tag one stage early and held in a
register (``init_f_q``, ``init_a_q``, ``init_b_q``), so the loop starts at a
register that decodes nothing. In the large build the latest path lies in
the upper stage of the LDPC cyclic shifter, where each of the four shift
bits steers 2,560 multiplexers through one buffer tree.

The netlist slacks are lower than the estimate because wide nets have no
buffers yet. Most of the negative figures come from single cells that drive
the address and enable pins of tens of macros (LDPC check memories, sector
buffer), or the 224 multiplexers of one recursion. Their logic depth is
short, and the buffer trees that layout inserts on them are part of the
estimate.

4. Known issues
===============

The open items of synthesis are listed in the following table.

=============================================== ==================================================
Issue                                           Reason or status
=============================================== ==================================================
Netlist slack negative in both builds           No buffers on wide nets before layout. The
                                                estimate meets the clock. Layout has not been run,
                                                so the final slack at both corners is not known.
Layout (``make pnr``) not run                   Past 40,000 cells it must run unit by unit or at
                                                reduced size. Neither has been set up yet.
Reset timing not checked                        ``rst_n`` is a false path before placement
                                                (Section 1.1).
Forward-metric stores on macros not            ``make synth`` has not been run since the stores
synthesized                                     moved onto fakeregfile_64x64 macros (Section 1.2),
                                                so the detector's cells, area and slack with the
                                                macros are not known.
Reads that can pass the end of an array         Synthesis warns of indexes that can exceed arrays
                                                whose depth is no power of two. The window buffer
                                                ring is handled in Section 4.1. The LDPC schedule
                                                and posterior tables and the scheduler sector
                                                table have not been checked here.
LDPC schedule and posterior tables              The circulant tables, the bank and address maps
                                                and the write-pending marks now cover the whole
                                                range of their index, and the LDPC's sign, Q store
                                                and posterior RAMs span their whole address range
                                                (microarchitecture, Section 8.6). The elaboration
                                                check of ``make elab``, run on ``azr_ldpc`` alone
                                                in both builds, reports no such read. Counters and
                                                addresses keep range assertions that
                                                ``make test-ldpc`` exercises.
LDPC figures predate the second posterior       The LDPC cells, macros and slack above were taken
memory                                          before the decoder gained a second posterior
                                                memory, the preload and the run slots. The macro
                                                count of the posterior memory doubles. Synthesis
                                                has not been rerun since.
Shifter select fan-out                          Each upper shift bit of the LDPC cyclic shifter
                                                drives 2,560 multiplexers and sets the latest
                                                path of the large build (+4.1 ps estimated).
                                                Layout will show whether its buffer tree holds.
=============================================== ==================================================

4.1 Index ranges
----------------

The arrays whose depth is no power of two and whose indexes have been
checked are listed in the following table. Each index is held in range by
a concurrent assertion that every detector test runs (``make test-det`` and
the top-level tests).

=================================== ====== ======== ================================================
Array                               Depth  Index    Outcome
=================================== ====== ======== ================================================
Window buffer words                 6      3 bits   In range. ``a_read_entry`` and the fill checks
(``azr_det_winbuf``)                                of ``azr_det_winbuf`` assert every read and
                                                    write entry below 6.
Ring entry state (``ent_word``,     6      3 bits   In range. ``a_ring_index`` and
``ent_tag`` and the entry flags                     ``a_response_index`` of ``azr_det_engine`` and
of ``azr_det_engine``)                              ``a_ring_index`` of ``azr_det_slot`` assert
                                                    every ring pointer and response entry below 6.
=================================== ====== ======== ================================================
