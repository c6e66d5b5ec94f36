.. ============================================================================
.. signoff.rst : equivalence and gate-level checks of the unit netlists
.. ============================================================================

================================
Azumaya-RDC Gate-Level Sign-Off
================================

1. Equivalence and gate level
=============================

The netlists of the units are checked in three ways. Each unit netlist is
proved equal to its RTL, both as synthesized and, once layout has run, as
routed. Each unit netlist is started from unknown state in the simulator and
must leave reset with every control output known. Finally the unit netlists
stand in for their RTL inside ``azr_top``, and one top-level case must still
be bit-exact with the model. None of these targets is part of CI, and each
fails unless every one of its checks passes.

The checks run on the large build, which is the build that ``make pnr`` lays
out. The units are those of ``make pnr`` (Azumaya-RDC Layout Results,
Section 2), together with ``azr_lms`` and ``azr_sector_buffer``, which no
layout covers and which synthesis and the proof handle whole. Every unit is
synthesized alone, from the build's file list, with ``syn/azr.sdc`` and the
slow-corner libraries and macros of ``make synth``, and with every register
stored in its own polarity.

The make targets are listed in the following table.

======================== ====================================================
Target                   Check
======================== ====================================================
``make equiv``           Each unit's synthesized netlist against its RTL
``make equiv-routed``    Each routed netlist of ``make pnr`` in this build
                         folder against its RTL
``make gls-reset``       Each unit netlist from unknown state through reset
``make gls-top``         One top-level case with the unit netlists in
                         ``azr_top``
``make equiv-probe``     A changed netlist must be found unequal
``make gls-reset-probe`` A netlist without reset must show unknown outputs
``make gls-top-vlt``     The top-level case with unit netlists in Verilator
``make gls-cells``       The cell models of ``make gls-top-vlt`` against the
                         kit's cells
``make gls-top-probe``   A changed netlist of ``azr_regs`` and of the window
                         engine must each fail the top-level case
======================== ====================================================

1.1 Equivalence proofs
----------------------

Synthesis writes the design at its inner stages next to each netlist, and the
reference is the RTL written flat in word-level cells by synthesis' own
reader. The equivalence checker then proves the netlist against the
reference with the stages as hints. Registers are free, so they need not pair
one to one, and the netlist must act as the RTL does for each of its power-up
states. The one clock is ``clk``. Macros are compared at their pins. A proof
passes only when the checker exits with 0, and it has a wall-clock budget of
1,800 s (``EQ_WALL``). A proof that ends without an answer fails.

The references of every unit but ``azr_regs`` and ``azr_intake`` leave some
values open, because a few arrays are
indexed by values wider than their depth needs, and a read past the end has
no defined value. Every such read is listed with its index in Azumaya-RDC
Synthesis Results, Section 4.1, where each index is held in range by an
assertion or by construction. For these units the proof lets an open value
of the reference take whatever value serves, so the proof says nothing
about reads past the end. The result line of each proof gives the count of
open values.

A routed netlist is copied next to its reference and proved with the
stages of the synthesis that it was laid out from as hints. The unit
synthesis of ``make pnr`` keeps these stages beside its netlist. For a
layout whose synthesis kept none, ``make equiv-routed-<unit>`` first runs
that synthesis again (``make equiv-layout-stages-<unit>``) and goes on only
if the run writes the laid-out netlist byte for byte. The stages of ``make
equiv`` are not used for a routed netlist, because ``make equiv``
synthesizes with every cell of the libraries and so builds another netlist.
The checker takes nothing in the hints as given, so they change the time
of a proof and not its result.

A unit can be given a budget of its own (``EQ_WALL_<unit>`` in
``syn/equiv.mk``). The units with such a budget are listed in the following
table with the reason.

=============== ======= ==================================================
Unit            Budget  Reason
                (s)
=============== ======= ==================================================
``azr_outer``   3,600   The synthesized netlist took 1,169 s of 1,800 s
                        (Section 2.6) and 1,415 s in an earlier run
                        (Section 2.1) on the loaded machine, which leaves
                        too little margin for a slower run.
=============== ======= ==================================================

1.2 Reset from unknown state
----------------------------

A testbench is written from the port list of each netlist by
``dv/gls/azr_gls_gen.py``. The netlist runs on the kit's cell models with
timing checks and path delays off, in four states, so every register starts
unknown. Ready inputs are held high and all other inputs low. ``rst_n`` is
low from time 0 for four clocks and then high for 16 more. Every control
output must be 0 or 1 at the fourth falling clock edge in reset and at each
of the 16 falling edges after it. The control outputs are all outputs named
after valid or ready, ``pready``, ``pslverr`` and ``irq``, and those listed
by unit in ``dv/gls/gls.mk`` (the configuration of ``azr_regs``, the event
and status outputs of the intake, output and scheduler, the taps of
``azr_lms``, and the request, idle and acceptance outputs of the window
engine). Unknown bits of the other outputs are counted and named, but
do not fail the check.

1.3 Top-level case with unit netlists
-------------------------------------

The netlist of each unit in ``GLS_TOP_UNITS`` replaces the unit's RTL file,
under a wrapper of the RTL's name that ``dv/gls/azr_gls_gen.py`` writes. One
netlist serves every instance of its unit, so the netlist of one window
engine stands in for all 16 engines of the detector. The wrapper declares
the package imports and parameters of the RTL module with the RTL's
defaults, which are the values the unit was synthesized with. The run stops
at its start where an instance sets another value, or a type of another
width. The cell models switch in zero time, so each wrapper delays its
outputs by 10 ps. Without that delay a register of the RTL could take the
value that a cell register sets on the same clock edge. The rest of the
design stays RTL, on the simulation models of the macros
(``AZR_SYNTH_MACROS``), and the top-level testbench and model run as in
``make test-top``. The case is ``random`` with seed 7 (``GLS_CASE``,
``GLS_SEED``), eight sectors at 19.4 dB with backpressure on the output
stream. The design starts from unknown values in four
states, where ``make test-top`` starts it from a random two-state value.

The units are named in four make variables, given in the following table.
A unit is added by its module name, which must also name its file in
``rtl/``, and its netlist is synthesized alone as for ``make equiv``.

=================== =========================================================
Variable            Units by default
=================== =========================================================
``GLS_OTHER_UNITS`` ``azr_regs``, ``azr_intake``, ``azr_output``,
                    ``azr_sched``, ``azr_lms``, ``azr_sector_buffer``,
                    ``azr_outer``
``GLS_DET_UNITS``   ``azr_det_engine``, ``azr_det_dispatch``
``GLS_LDPC_UNITS``  ``azr_ldpc_ctrl`` (with its write-back queue),
                    ``azr_ldpc_cnu``, ``azr_ldpc_endpass``,
                    ``azr_ldpc_runs``, ``azr_ldpc_preload``,
                    ``azr_ldpc_bch``, ``azr_ldpc_vnu`` (with its lane
                    shifters), ``azr_ldpc_cmem``, ``azr_ldpc_qstore``,
                    ``azr_ldpc_pmem``
``GLS_EXTRA_UNITS`` None, for modules added on the command line
=================== =========================================================

``make gls-top-vlt`` runs the same case in Verilator, which takes no UDP
tables. There the cells run on two-state models that
``dv/gls/azr_gls_cells.py`` writes from the Liberty files of synthesis, the
wrappers add no delay, and the design starts from a random two-state value
as in ``make test-top-vlt-large``. Its units are those of
``GLS_VLT_UNITS``, by default ``azr_regs`` and ``azr_ldpc_ctrl`` (Section
3). ``make gls-cells`` compares each model with the kit's cell in the
four-state simulator, over every input pattern of a gate and 64 random
clocks of a register, with the asynchronous controls asserted in about one
clock in eight.

2. Results
==========

All figures below were measured on the large build, on the shared 8-core
machine while other layouts and simulations ran on it (load average about
25), so the times are wall-clock times of a loaded machine.

2.1 Synthesized netlists
------------------------

The proofs of the synthesized netlists are given in the following table
(``make equiv``). Cells and registers are those that synthesis reports for
the unit alone, and the open values are those of Section 1.1.

===================== ========= ========== ========= ====== ============ ==========
Unit                  Cells     Registers  Synthesis Open   Result       Proof
                                           time (s)  values              time (s)
===================== ========= ========== ========= ====== ============ ==========
``azr_regs``          3,042     719        11        0      Equivalent   15
``azr_intake``        24,429    5,450      40        0      Equivalent   163
``azr_output``        19,063    6,002      31        2      Equivalent   51
``azr_sched``         13,467    3,442      38        2      Equivalent   66
``azr_buf_samples``   7,935     674        15        17     Equivalent   45
``azr_buf_led``       24,718    2,774      11        21     Equivalent   37
``azr_buf_lel``       23,578    1,622      9         21     Equivalent   37
``azr_buf_data``      3,672     298        5         21     Equivalent   17
``azr_lms``           17,853    5,387      41        2      Equivalent   110
``azr_sector_buffer`` 59,946    5,368      76        77     Equivalent   290
``azr_outer``         169,381   19,092     368       4      Equivalent   1,415
``azr_det_engine``    113,096   19,097     227       3      Equivalent   450
===================== ========= ========== ========= ====== ============ ==========

The cells of ``azr_buf_samples`` include its 48 sample macros (32
fakeram7_256x256 and 16 fakeram_256x128), those of ``azr_buf_led`` its 60
macros (20 each of fakeram7_256x256, fakeram_256x128 and fakeram_256x64),
those of ``azr_buf_lel`` its 40 fakeram7_256x256 and those of
``azr_buf_data`` its 20 fakeram_256x64, and those of
``azr_sector_buffer`` its 168 macros, and those of ``azr_det_engine`` (one
window engine) its four forward-metric macros (fakeregfile_64x64). The proof
compares every macro at its pins. The proof of ``azr_outer`` used 1,415 s of its 1,800 s budget on the
loaded machine, so a slower run can end without an answer and fail.

2.2 Routed netlists
-------------------

The proofs of the routed netlists are given in the following table
(``make equiv-routed``, after ``make pnr`` of the unit in the same build
folder). The routed netlist is the flow's final Verilog, which holds the
clock tree, the reset and port buffers and the cells resized by timing
repair.

=================== ======== ============ ==========
Unit                Cells    Result       Proof
                                          time (s)
=================== ======== ============ ==========
``azr_regs``        4,334    Equivalent   14
``azr_intake``      39,106   Equivalent   93
``azr_output``      36,453   Equivalent   44
``azr_sched``       20,850   Equivalent   32
``azr_buf_samples`` 38,650   Equivalent   24
=================== ======== ============ ==========

The cells are those of the routed unit as the layout reports them, with the
48 macros of ``azr_buf_samples`` among them. These layouts were made before
the hold repair after clock tree synthesis was added to the flow, and their
report checks of ``azr_output`` and ``azr_buf_samples`` failed on hold slack
at both corners. The layouts of Azumaya-RDC Layout Results, which pass, and
the parts that it adds were proved later (Section 2.5).

2.3 Reset from unknown state
----------------------------

Every unit netlist leaves reset with its control outputs known, as the
following table shows (``make gls-reset`` for the synthesized netlists,
``make gls-reset-routed`` for the routed ones). The other outputs that stay
unknown are payloads and addresses whose valid is low: ``smp_wr`` of the
intake, the read data of every array of the sector buffer, the read
addresses and write data of the outer decoder, the write word ``wr`` of the
window engine, and ``m_axis_tdata``,
``m_axis_tlast``, ``m_axis_tuser``, ``m_axis_tdest`` and ``set_free_tag``
of the output unit.

===================== ============ =================== ======================
Unit                  Control bits Synthesized netlist Routed netlist
===================== ============ =================== ======================
``azr_regs``          455          Known               Known
``azr_intake``        29           Known               Known
``azr_output``        15           Known               Known
``azr_sched``         31           Known               Known
``azr_buf_samples``   2            Known               Known
``azr_buf_led``       7            Known               Known
``azr_buf_lel``       7            Known               Known
``azr_buf_data``      4            Known               Known
``azr_lms``           81           Known               No layout
``azr_sector_buffer`` 20           Known               No layout
``azr_outer``         5            Known               Known
``azr_det_engine``    6            Known               Known
``azr_ldpc_ctrl``     16           Known               Not run
``azr_ldpc_cnu``      2            Known               Not run
``azr_ldpc_endpass``  7            Known               Known
``azr_ldpc_runs``     9            Known               Known
``azr_ldpc_preload``  3            Known               Known
``azr_ldpc_bch``      1            Known               Known
===================== ============ =================== ======================

Each run takes a few seconds. The LDPC rows were run on the present RTL with
the netlists of Section 2.4. The control outputs of the check nodes are
``layer_done`` and ``layer_unsatisfied``, and that of the syndrome unit is
``done``. The records of the check nodes and the words ``lel_wr``,
``dat_wr`` and ``decision_bits`` of the end pass stay unknown while their
valid is low. The check and Q stores have data outputs only and the lane
shifter has no reset, so the check does not apply to them and was not run.

2.4 Top-level case
------------------

The ``random`` case (seed 7, eight sectors at 19.4 dB with backpressure on
the output stream) passed on the present RTL with the netlists of the
following table in place of their RTL (``make gls-top``, default units).
Every data beat and status beat of the eight sectors was equal to the
model. The cells are those that synthesis reports for one instance of the
unit, with the macros among them. All instances of a unit run on one
netlist, so 3.35 million cells stood in for RTL. Every unit of the
detector and of the LDPC decoder is a netlist, and ``azr_detector`` and
``azr_ldpc`` keep only their instances and wiring, with the Le_det port and
the port selection of the posterior memories in ``azr_ldpc``.

===================== =========== ============ ============
Unit                  Instances   Cells        Synthesis
                                               time (s)
===================== =========== ============ ============
``azr_regs``          1           3,042        1
``azr_intake``        1           24,429       6
``azr_output``        1           19,063       7
``azr_sched``         1           13,467       5
``azr_lms``           1           17,853       6
``azr_sector_buffer`` 1           59,946       17
``azr_outer``         1           169,381      92
``azr_det_engine``    16          116,788      43
``azr_det_dispatch``  1           12,016       5
``azr_ldpc_ctrl``     1           5,710        2
``azr_ldpc_cnu``      1           81,707       23
``azr_ldpc_endpass``  1           34,216       8
``azr_ldpc_runs``     1           613          1
``azr_ldpc_preload``  1           2,684        0
``azr_ldpc_bch``      1           3,121        1
``azr_ldpc_vnu``      2           98,554       28
``azr_ldpc_cmem``     1           49,742       13
``azr_ldpc_qstore``   1           6,379        4
``azr_ldpc_pmem``     2           391,240      249
===================== =========== ============ ============

The figures of the run are given in the following table. The simulator
compiles and runs the case in one step, so the target first times the
elaboration alone on the same files. Wall time and peak memory are those of
one process. The synthesis times are those of ``make equiv`` for each unit,
on a machine with a load average of about 5.

================================== ==========================================
Figure                             ``make gls-top``
================================== ==========================================
Result                             Pass, 41,266 clocks
Elaboration alone                  7 s wall, 2.4 GB
Compile and run, wall time         905 s
Compile and run, CPU time          850 s
Compile and run, peak memory       4.6 GB
================================== ==========================================

The ``random`` case is the one that signs off, because the ``smoke`` case
(three sectors) missed two single-cell changes of the window engine's
netlist, the first NOR2 cell made an OR2 and the cell on bit 0 of the
extrinsic write word complemented, and ``random`` found the second (the
first was not run with it). Before the detector dispatch, the variable nodes
and the posterior memory were netlists, ``smoke`` passed with the other 17
units (289 s wall, 264 s CPU time, 3.1 GB at peak) and ``random`` with the
same 17 (497 s wall, 464 s CPU time, 3.1 GB), and ``make gls-top`` had
passed ``smoke`` with six and with seven netlists before that. Each run
stayed within 30 minutes and 6 GB, so the four-state simulator runs the
case.

2.5 Proofs on the present RTL
-----------------------------

The runs of Sections 2.1 to 2.3 were made before the last changes to the
scheduler and the window engine. On the present RTL, ``make equiv-azr_sched``,
``make equiv-azr_det_engine`` and ``make equiv-azr_ldpc_ctrl`` proved these
units equivalent (24 s, 369 s and 15 s, with 2, 3 and 0 open values), ``make
gls-reset`` of the same three units found every control output known, and
``make gls-top`` passed again with the seven netlists of the second run
(16,422 clocks, 146 s). The assertions added later to
``azr_sched_dispatch`` and ``azr_det_alpha_mem`` are not read by
synthesis. The routed netlists of the layouts in Azumaya-RDC Layout Results, which
pass their report checks, were proved equivalent to the present RTL by
``make equiv-routed-<unit>`` with the final Verilog of each layout copied
into the build folder: ``azr_regs`` (8 s), ``azr_intake`` (59 s),
``azr_output`` (24 s), ``azr_buf_samples`` (15 s) and ``azr_ldpc_ctrl``
(27 s). The RTL of these units is the one they were laid out from. The
scheduler was laid out again from the present RTL and its routed netlist
proved equivalent (73 s). ``make equiv-azr_ldpc_cnu`` proved the
synthesized check nodes equivalent (148 s) and
``make equiv-routed-azr_ldpc_cnu`` their routed netlist (163 s). The proof
of the window engine's routed netlist (``make equiv-routed-azr_det_engine``)
ended without an answer when its budget ran out after 1,794 s, which counts
as a failure, and the outer decoder's routed netlist was not tried.

The four LDPC parts laid out last (Azumaya-RDC Layout Results, Section
2.2) were proved on the present RTL, both as synthesized
(``make equiv-<unit>``) and as routed (``make equiv-routed-<unit>``), and
each netlist passed ``make gls-reset-<unit>`` and
``make gls-reset-routed-<unit>``. The results are given in the following
table, with the proof times in seconds.

===================== ============ ============ ====== ============ ============
Unit                  Synthesized  Routed       Open   Control bits Reset
                      proof (s)    proof (s)    values known        from X
===================== ============ ============ ====== ============ ============
``azr_ldpc_endpass``  143          138          1      7            Pass, both
``azr_ldpc_runs``     29           16           1      9            Pass, both
``azr_ldpc_preload``  12           7            0      3            Pass, both
``azr_ldpc_bch``      20           29           0      1            Pass, both
===================== ============ ============ ====== ============ ============

The open value of the end pass is the read of its three-entry write queue
by a two-bit pointer (Azumaya-RDC Synthesis Results, Section 4.1). The open
value of the run queue is a constant, not an index, and where it arises in
the RTL was not traced. The 2,576 output bits of the end pass that stay
unknown after reset are the write words, addresses and hard decisions,
whose valid outputs are low. The synthesized proof of the end pass ran
before its queue index assertion was added, which synthesis does not read.

``make equiv-routed-azr_ldpc_cnu`` their routed netlist (163 s). The
window engine and the outer decoder are given in Section 2.6.

2.6 Window engine and outer decoder
-----------------------------------

The window engine and the outer decoder were laid out again from the
present RTL (Azumaya-RDC Layout Results, Section 2.2). Their synthesized
netlists (``make equiv-<unit>``) and routed netlists
(``make equiv-routed-<unit>``) were proved as given in the following
table. Cells are those that synthesis reports and those of the routed unit
as the layout reports them. The load average of the machine was about 40
during these runs.

==================== =========== ======== ============ =========== ========
Unit                 Netlist     Cells    Result       Proof time  Budget
                                                       (s)         (s)
==================== =========== ======== ============ =========== ========
``azr_det_engine``   Synthesized 116,788  Equivalent   242         1,800
``azr_det_engine``   Routed      167,755  Equivalent   301         1,800
``azr_outer``        Synthesized 169,381  Equivalent   1,169       1,800
``azr_outer``        Routed      219,460  Equivalent   630         3,600
==================== =========== ======== ============ =========== ========

The synthesized netlists took 81 s (window engine) and 197 s (outer
decoder) to synthesize, and the references leave 3 and 4 values open. The
routed proofs took their hints from the synthesis that was laid out
(Section 1.1). The layouts were started before the unit synthesis kept its
stages, so ``make equiv-layout-stages-<unit>`` ran that synthesis again,
and both runs wrote the laid-out netlist byte for byte. An earlier proof of
the window engine's routed netlist, with the stages of ``make equiv`` as
hints, ended without an answer when its budget ran out after 1,794 s.
``make gls-reset-routed-azr_det_engine`` and
``make gls-reset-routed-azr_outer`` found every control output of both
routed netlists known (Section 2.3).

The registers were laid out once more after the unit synthesis began to
keep its stages (``make pnr-azr_regs NUM_CORES=2``). The layout passed its
report check with the figures of Azumaya-RDC Layout Results, Section 3, and
``make equiv-routed-azr_regs`` proved its routed netlist equivalent in
10 s with the stages that the layout kept.

The Le_det, Le_ldpc and data arrays of the sector buffer were laid out from
the present RTL (Azumaya-RDC Layout Results, Section 2.4), and their
routed netlists were proved equivalent in the same build folder by
``make equiv-routed-azr_buf_led`` (38 s), ``make
equiv-routed-azr_buf_lel`` (47 s) and ``make equiv-routed-azr_buf_data``
(20 s), each with 21 open values. ``make gls-reset-routed-<unit>`` found
every control output of the three known. The Le_det arrays were laid out
again with a wider hold margin (Azumaya-RDC Layout Results, Section 2.4),
and the routed netlist of that passing layout was proved equivalent by
``make equiv-routed-azr_buf_led`` (16 s, 21 open values), with every
control output known after reset (``make gls-reset-routed-azr_buf_led``).

``make equiv-azr_ldpc_vnu`` proved the synthesized variable nodes of one
circulant slot equivalent to their RTL (738 s, no open values). The
layouts of the variable nodes, the check memory and the Q store were
stopped before routing (Azumaya-RDC Layout Results, Section 2.5), so no
routed netlist of these units exists, and neither a routed proof nor a
reset run from unknown state (``make gls-reset-<unit>``) was made for
them. ``make equiv-azr_ldpc_cmem`` and ``make equiv-azr_ldpc_qstore``
proved the synthesized check memory and Q store equivalent (56 s and
23 s), and ``make equiv-azr_ldpc_pmem`` the synthesized posterior memory
(310 s). Their open values, 13, 7 and 9, are the read data of each RAM
instance and one index in the unit's own code, which was not traced, so
these proofs say nothing about the values that the reference leaves open.

2.7 Probes of the checks
------------------------

Three probe targets, with four runs, show that the checks can fail. ``make
equiv-probe`` changes the first NOR2 cell of the ``azr_regs`` netlist into
an OR2 in a copy and passes
only if the checker then exits with 1 (not equivalent). It did after 30 s,
and named the changed cell as the suspect. ``make gls-reset-probe`` runs
the reset bench of ``azr_regs`` with ``rst_n`` held high from time 0 and
passes only if control outputs are then unknown. 453 of the 455 control
bits were unknown at every check. The two known bits are ``pready``, which
follows ``rst_n``, and ``pslverr``, which is low while ``psel`` is low.
``make gls-top-probe`` runs the case of ``make gls-top`` (``random``, seed
7) twice, each time with one changed netlist in place of its unit's RTL and
the rest of the design RTL. It ends each run at the first error and passes
only if the testbench reports a mismatch. The first run takes the changed
``azr_regs`` netlist of ``make equiv-probe``. The testbench reported a
wrong register read in clock 42, and the run took 3 s. The second takes a
copy of the window engine's netlist, in which the cell that drives bit 0 of
the sample read address (``smp_addr``) is made its complement (an INVxp33
made a BUFx2), and which stands in for all 16 engines. The testbench
reported sector 0 as failed where the model had it clean, and the run took
28 s. With ``GLS_CASE=smoke`` both probes were caught as well (5 s and 89 s).

Two other single-cell changes of the engine's netlist were not caught by
``smoke``: the first NOR2 cell made an OR2, and the cell that drives bit 0
of the extrinsic write word (``wr``) made its complement (an OAI22xp33 made
an OA22x2). With either, all three sectors were equal to the model. The case
therefore shows that the engines' netlist is the one simulated and that a
fault on its sample addressing is seen, but not that every cell of the
netlist is observed. The change on bit 0 of ``wr`` was also run in the
``random`` case (eight sectors at 19.4 dB, ``GLS_CASE=random GLS_SEED=7``
and ``GLS_PROBE_NET_azr_det_engine=wr[0]``), where the testbench reported a
wrong data beat in sector 4 after 184 s. Section 3 lists this limit. No
probe touches the design or the netlists that the other targets check.

2.8 Detector dispatch
---------------------

The detector dispatch (``azr_det_dispatch``) holds all the logic of the
detector beside its window engines. It was checked on the present RTL in
both builds by ``make equiv-azr_det_dispatch``,
``make equiv-routed-azr_det_dispatch``, ``make gls-reset-azr_det_dispatch``
and ``make gls-reset-routed-azr_det_dispatch``, with ``PNR_BUILD=small``
added for the small build. The routed netlists are those of the layouts in
Azumaya-RDC Layout Results, Section 2.2. The results are given in the
following table, with the proof times in seconds.

===== ======= ========== ========= ====== ============ ============ ======= ==============
Build Cells   Registers  Synthesis Open   Synthesized  Routed       Control Reset, both
                         time (s)  values proof        proof        bits    netlists
===== ======= ========== ========= ====== ============ ============ ======= ==============
Large 12,016  1,456      39        0      Equivalent,  Equivalent,  101     Known
                                          768          340
Small 7,936   1,447      22        0      Equivalent,  Equivalent,  53      Known
                                          239          238
===== ======= ========== ========= ====== ============ ============ ======= ==============

The control bits are the valid and ready outputs and the acceptance and
grant outputs to the engines (``dv/gls/gls.mk``). The outputs that stay
unknown through the 16 clocks after reset are data whose valid is low: the
three buffer port payloads, ``job_done``, the ring references of the
responses, and the ideal values, which take 64 clocks to fill while jobs
are held off.

3. Not run and known issues
===========================

The checks that were not run, and the limits of those that were, are listed
in the following table.

=========================================== ==================================================
Item                                        Reason or status
=========================================== ==================================================
Detector and LDPC decoder                   Neither is synthesized whole here. The detector
                                            has about 1.8 million cells and the LDPC decoder
                                            about 1.2 million (Azumaya-RDC Synthesis Results,
                                            Section 2.1). In ``make gls-top`` every part of
                                            both is a netlist (Section 2.4). What stays RTL
                                            is the wiring of ``azr_detector`` and the
                                            instances, Le_det port and posterior memory port
                                            selection of ``azr_ldpc``.
Routed netlists                             Only the layouts of Sections 2.2, 2.5, 2.6 and
                                            2.8 were proved. ``azr_lms`` and
                                            ``azr_sector_buffer`` have no layout of their own
                                            (the sector buffer is laid out and proved by
                                            its four array units).
Small build                                 Run for the detector dispatch alone (Section
                                            2.8). Every other check above is of the large
                                            build, which ``make pnr`` lays out. The targets
                                            take ``EQ_BUILD=small``, which has not been run
                                            for any other unit.
Netlists of ``make equiv`` and ``make pnr`` ``make equiv`` synthesizes each unit itself, with
                                            its stages and every cell of the libraries,
                                            where ``make pnr`` keeps some cells out
                                            (``PNR_DONT_USE``), so its netlists are not
                                            those that ``make pnr`` lays out. The routed
                                            proofs close that gap for every unit that has
                                            been laid out. ``make gls-top`` runs the netlists
                                            of ``make equiv``.
Open values of the reference                Where the RTL reads past the end of an array, the
                                            proof lets the value take whatever serves
                                            (Section 1.1), so a netlist that differs only
                                            there is not caught. The ranges rest on the
                                            assertions and reasons of Azumaya-RDC Synthesis
                                            Results, Section 4.1.
Verilator at gate level                     ``make gls-top-vlt GLS_CASE=smoke`` ran with the
                                            netlists of ``azr_regs`` and ``azr_ldpc_ctrl``
                                            only (``GLS_VLT_UNITS``). It passed, 16,422
                                            clocks in 12 s and 22 MB after a build of
                                            157 s verilation and 739 s C++ compile (wall
                                            times). A verilation with every netlist of
                                            ``make gls-top`` grew past 9 GB and was
                                            stopped, and one with eight netlists (about
                                            210,000 cells) had not ended after 15 minutes
                                            of CPU time, so the full set runs in the
                                            four-state simulator alone. No probe was run in
                                            Verilator. ``make gls-cells`` found all 186
                                            models equal to the kit's cells, and a copy of
                                            the models with one gate and one register
                                            changed by hand failed it. The 16 latch and
                                            clock-gate cells have no model. The start from unknown state needs
                                            four states, so ``make gls-reset`` runs in the
                                            simulator alone.
Gate timing                                 The gate-level runs use zero-delay cell models
                                            without SDF, so they check function and reset, not
                                            timing. Timing is signed off by ``make pnr``.
Inputs of the reset bench                   The inputs are held at known idle values during
                                            and after reset. A control output that depends on
                                            an unknown data input is not checked.
One top-level case                          ``make gls-top`` runs ``random`` with seed 7.
                                            Two single-cell changes of the window engine's
                                            netlist passed ``smoke`` (Section 2.6), one on
                                            the least significant bit of its extrinsic
                                            output, which ``random`` found. No other case
                                            was run with every netlist.
=========================================== ==================================================
