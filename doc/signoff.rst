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
Section 2), together with ``azr_sector_buffer``, whose four array units
are laid out one by one and which synthesis and the proof also handle
whole, and the whole Q store, whose slice is laid out. Every unit is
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

The references of most units leave some values open (Section 2.1), mostly
because a few arrays are indexed by values wider than their depth needs,
and a read past the end has no defined value. Every such read is listed with its index in Azumaya-RDC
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
``azr_outer``   3,600   The synthesized netlist has taken up to 1,415 s
                        of 1,800 s (``make equiv-azr_outer``) on a loaded
                        machine, which leaves too little margin for a
                        slower run.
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
do not fail the check. The units are those of ``make equiv`` less the
variable nodes, the check memory, the Q store and the posterior memory of
the LDPC decoder (``GLS_NO_CONTROL`` in ``dv/gls/gls.mk``). These four have
no control output, only data that stays unknown until its first write, so
they are left out of the bench.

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

All figures below were measured on the shared 8-core machine while other
layouts, simulations and synthesis runs shared it, so the times are
wall-clock times of a loaded machine. They are of the large build unless a
row names the small one.

2.1 Synthesized netlists
------------------------

The proofs of the synthesized netlists are given in the following table
(``make equiv JOBS=2``, which runs ``make equiv-<unit>`` for every unit of
``EQ_UNITS``, two at a time). After the Q store was cut into slices and the
LDPC port selection moved into ``azr_ldpc_ports``, ``make equiv`` was run
again on the present RTL: every unit was proved equal, the Q store
(``azr_ldpc_qstore``, row below), its slice (607 cells, 7 open values, 3 s)
and ``azr_ldpc_ports`` (0 open values, 6 s) among them, except the
posterior memory, whose proof had not ended when these figures were
written. The other rows keep the figures of the earlier run, whose RTL
for these units is unchanged. The outer decoder's explanation scan has
since changed (``azr_outer_explain`` and three constants of
``azr_outer_pkg``), and its row is of ``make equiv-azr_outer``, run again
on that RTL alone. No other unit was proved again, because no other RTL
changed. The outer decoder includes the explanation scan of the closed
form, and the scheduler and the LDPC
control the large build's RUN_OVERHEAD of 380 clocks. Cells and registers
are those that synthesis reports for the unit alone, and the open values
are those of Section 1.1.

===================== ========= ========== ========= ====== ============ ==========
Unit                  Cells     Registers  Synthesis Open   Result       Proof
                                           time (s)  values              time (s)
===================== ========= ========== ========= ====== ============ ==========
``azr_regs``          3,087     727        0         0      Equivalent   1
``azr_intake``        24,440    5,450      3         0      Equivalent   17
``azr_output``        19,304    6,301      3         2      Equivalent   6
``azr_sched``         14,493    3,810      4         2      Equivalent   10
``azr_buf_samples``   7,935     674        1         17     Equivalent   5
``azr_buf_led``       24,718    2,774      2         21     Equivalent   10
``azr_buf_lel``       23,578    1,622      3         21     Equivalent   9
``azr_buf_data``      3,672     298        1         21     Equivalent   1
``azr_lms``           17,892    5,396      3         2      Equivalent   17
``azr_sector_buffer`` 59,943    5,368      8         77     Equivalent   24
``azr_outer``         246,768   24,720     171       4      Equivalent   413
``azr_det_engine``    116,340   19,920     17        3      Equivalent   95
``azr_det_dispatch``  12,071    1,464      3         0      Equivalent   34
``azr_ldpc_ctrl``     5,773     820        1         1      Equivalent   5
``azr_ldpc_cnu``      81,707    13,573     11        0      Equivalent   36
``azr_ldpc_endpass``  34,216    9,297      4         1      Equivalent   22
``azr_ldpc_runs``     632       152        0         1      Equivalent   2
``azr_ldpc_preload``  2,684     40         1         0      Equivalent   1
``azr_ldpc_bch``      3,121     552        0         0      Equivalent   3
``azr_ldpc_vnu``      98,554    19,721     14        0      Equivalent   59
``azr_ldpc_cmem``     49,742    13,073     6         13     Equivalent   30
``azr_ldpc_qstore``   6,527     74         4         73     Equivalent   27
``azr_ldpc_pmem``     391,240   46,288     79        9      Equivalent   192
===================== ========= ========== ========= ====== ============ ==========

The cells of ``azr_buf_samples`` include its 48 sample macros (32
fakeram7_256x256 and 16 fakeram_256x128), those of ``azr_buf_led`` its 60
macros (20 each of fakeram7_256x256, fakeram_256x128 and fakeram_256x64),
those of ``azr_buf_lel`` its 40 fakeram7_256x256 and those of
``azr_buf_data`` its 20 fakeram_256x64. Those of ``azr_sector_buffer``
include its 168 macros, those of ``azr_det_engine`` (one window engine) its
four forward-metric macros (fakeregfile_64x64), and those of the check
memory, the Q store and the posterior memory their 76, 72 and 80
fakeram7_256x256. The proof compares every macro at its pins.

The open value of the end pass is the read of its three-entry write queue
by a two-bit pointer (Azumaya-RDC Synthesis Results, Section 4.1). The open
values of the LDPC control and the run queue are each a constant, not an
index, and where they arise in the RTL was not traced. The open values of
the check memory, the Q store and the posterior memory are the read data
of each RAM instance and one index in the unit's own code, which was not
traced, so these proofs say nothing about the values that the reference
leaves open.

2.2 Routed netlists
-------------------

The proofs of the routed netlists are given in the following table
(``make equiv-routed-<unit>``, after ``make pnr-<unit>`` in the same build
folder). The routed netlist is the flow's final Verilog, which holds the
clock tree, the reset and port buffers and the cells resized by timing
repair, and the proof takes its hints from the synthesis that was laid out
(Section 1.1). Cells are those of the routed unit as the layout reports
them (Azumaya-RDC Layout Results, Sections 2.2 and 3).

Every unit of the large build that passes its layout was laid out again
on the present RTL with the repair after routing (Azumaya-RDC Layout
Results, Section 1.5), and each routed netlist was proved against the
present RTL, one unit at a time with ``make equiv-routed-<unit>``. The
results are given in the following table. The proof times are those of a
machine shared with layouts and synthesis.

========================= ======== ============ ==========
Unit                      Cells    Result       Proof
                                                time (s)
========================= ======== ============ ==========
``azr_intake``            39,217   Equivalent   40
``azr_lms``               31,894   Equivalent   39
``azr_output``            51,414   Equivalent   18
``azr_regs``              4,451    Equivalent   5
``azr_buf_samples``       50,376   Equivalent   9
``azr_buf_led``           66,116   Equivalent   17
``azr_buf_lel``           95,235   Equivalent   19
``azr_buf_data``          12,296   Equivalent   3
``azr_sched``             23,056   Equivalent   28
``azr_det_engine``        173,021  Equivalent   155
``azr_det_dispatch``      49,885   Equivalent   65
``azr_outer``             303,332  Equivalent   408
``azr_ldpc_ctrl``         7,396    Equivalent   14
``azr_ldpc_cnu``          203,110  Equivalent   67
``azr_ldpc_endpass``      86,037   Equivalent   30
``azr_ldpc_runs``         982      Equivalent   2
``azr_ldpc_preload``      229      Equivalent   1
``azr_ldpc_ports``        26,709   Equivalent   6
``azr_ldpc_bch``          4,328    Equivalent   4
``azr_ldpc_vnu``          271,951  Equivalent   90
``azr_ldpc_qstore_slice`` 6,147    Equivalent   3
========================= ======== ============ ==========

The check memory and the posterior memory fail their layouts and have no
routed netlist of the present RTL. A routed netlist of the check memory
with falling-edge input registers, an RTL that was not kept, was also in
the build folder, and its proof against the present RTL failed, as it
must. The small build's routed netlists were not proved after their new
layouts. The open values of each routed proof are those of the unit's
synthesized proof.

The outer decoder's row is of ``make equiv-routed-azr_outer``, run on its
layout after the explanation scan changed, with the stages that the
laid-out synthesis kept. The proof had 4 open values in the reference and
took 408 s of its 3,600 s budget. The other rows were not run again,
because neither their RTL nor their layouts changed. The small build's outer decoder,
whose routed netlist is equal byte for byte to the large build's
(Azumaya-RDC Layout Results, Section 2.2), was proved against the small
build's RTL by ``make equiv-routed-azr_outer PNR_BUILD=small``, with 4
open values, in 390 s.

2.3 Reset from unknown state
----------------------------

The reset runs are given in the following table (``make gls-reset`` for the
synthesized netlists of the present RTL, ``make gls-reset-routed-<unit>``
for the routed ones). Every unit in it leaves reset with every control
output known, in its synthesized netlist and in its routed netlist of the
present layouts, and the small build's routed netlists of the units of
Layout Results Section 3 pass as well. The variable nodes, the check
memory, the Q store, its slice and the posterior memory have no control
output and are left out of both benches (Section 1.2). The LDPC ports
(``azr_ldpc_ports``) have 18 control bits and pass in both netlists.

After the outer decoder's explanation scan changed, ``make gls-reset`` was
run again in full on the synthesized netlists of all 20 units of the
table, and every one passed with the control bits of the table. The outer
decoder's routed netlist of that change passed ``make
gls-reset-routed-azr_outer`` in both builds, with its 5 control bits known
and 97 other output bits unknown. The routed runs of the other units were
not repeated, because their layouts did not change.

========================= ============ ==================== ================
Unit                      Control bits Synthesized netlist  Routed netlist
========================= ============ ==================== ================
``azr_regs``              463          Known                Known
``azr_intake``            29           Known                Known
``azr_output``            16           Known                Known
``azr_sched``             33           Known                Known
``azr_buf_samples``       2            Known                Known
``azr_buf_led``           7            Known                Known
``azr_buf_lel``           7            Known                Known
``azr_buf_data``          4            Known                Known
``azr_lms``               81           Known                Known
``azr_sector_buffer``     20           Known                No layout
``azr_outer``             5            Known                Known
``azr_det_engine``        6            Known                Known
``azr_det_dispatch``      101          Known                Known
``azr_ldpc_ctrl``         16           Known                Known
``azr_ldpc_cnu``          2            Known                Known
``azr_ldpc_endpass``      7            Known                Known
``azr_ldpc_runs``         9            Known                Known
``azr_ldpc_preload``      3            Known                Known
``azr_ldpc_ports``        18           Known                Known
``azr_ldpc_bch``          1            Known                Known
``azr_ldpc_vnu``          None         Left out             Left out
``azr_ldpc_cmem``         None         Left out             No layout
``azr_ldpc_qstore``       None         Left out             No layout
``azr_ldpc_qstore_slice`` None         Left out             Left out
``azr_ldpc_pmem``         None         Left out             No layout
========================= ============ ==================== ================

Each run takes a few seconds. The routed runs were made by
``make gls-reset-routed`` in the build folders of the layouts, in both
builds. The control bits
are those of the synthesized netlist. The scheduler's include ``alloc_cancel``.
The other outputs that stay unknown are payloads and addresses whose valid
is low: ``smp_wr`` of the intake, the read data of every array of the
sector buffer, the read addresses and write data of the outer decoder, the
write word ``wr`` of the window engine, the records of the check nodes, the
words ``lel_wr``, ``dat_wr`` and ``decision_bits`` of the end pass (2,576
bits), ``m_axis_tdata``, ``m_axis_tlast``, ``m_axis_tuser``,
``m_axis_tdest`` and ``set_free_tag`` of the output unit, and the three
buffer port payloads, ``job_done``, the ring references of the responses
and the ideal values of the detector dispatch, which take 64 clocks to fill
while jobs are held off.

2.4 Top-level case
------------------

The ``random`` case (seed 7, eight sectors at 19.4 dB with backpressure on
the output stream) was run with the synthesized netlists of 20 units in
place of their RTL (``make gls-top``, default units), and it passes (41,269
cycles, 879 s of wall clock, 4.5 GB). That run took the outer decoder's
netlist of the explanation scan before the present one, and it was not run
again after the scan changed, so the present outer decoder has not been
simulated in ``azr_top`` at gate level (Section 3). These are the units
of the following table and the LDPC ports (``azr_ldpc_ports``). The table
gives the figures of the run before the Q store was cut into slices and
the port selection left ``azr_ldpc``, which were not counted again. Every data beat and status beat of the eight
sectors is equal to the model. Sector 4 is retired for latency with its
LDPC run unconverged (RSN 3), and the outer decoder delivers it as
corrected (OUT 1, BCH 2) with the closed form, which stood in because no
candidate passed the LDPC test (Azumaya-RDC Interface Specification,
Section 5.7). The model delivers the sector in the same way, and the data
of the frame differ from the data written. The testbench counts such a
frame instead of failing it, and its summary line reads as follows::

  summary: 1 corrected frames whose data differ from the data written,
  each a closed form applied without passing the LDPC test

Every other clean or corrected sector gives back the data written. The
earlier explanation scan of the closed form is part of the outer
decoder's netlist in this run. The RTL alone (``make top-sim-large-random``) passes with the
same sector and summary lines, line for line.

The cells are those that synthesis reports for one instance of the unit,
with the macros among them, and the synthesis times are those of
``make equiv`` (Section 2.1). All instances of a unit run on one netlist,
so 3.43 million cells stood in for RTL in that run. Every unit of the detector and of
the LDPC decoder is a netlist, and ``azr_detector`` and ``azr_ldpc`` keep
only their instances and wiring.

===================== =========== ============ ============
Unit                  Instances   Cells        Synthesis
                                               time (s)
===================== =========== ============ ============
``azr_regs``          1           3,087        0
``azr_intake``        1           24,440       3
``azr_output``        1           19,304       3
``azr_sched``         1           14,493       4
``azr_lms``           1           17,892       3
``azr_sector_buffer`` 1           59,943       8
``azr_outer``         1           249,190      65
``azr_det_engine``    16          116,340      17
``azr_det_dispatch``  1           12,071       3
``azr_ldpc_ctrl``     1           5,773        1
``azr_ldpc_cnu``      1           81,707       11
``azr_ldpc_endpass``  1           34,216       4
``azr_ldpc_runs``     1           632          0
``azr_ldpc_preload``  1           2,684        1
``azr_ldpc_bch``      1           3,121        0
``azr_ldpc_vnu``      2           98,554       14
``azr_ldpc_cmem``     1           49,742       6
``azr_ldpc_qstore``   1           6,379        2
``azr_ldpc_pmem``     2           391,240      79
===================== =========== ============ ============

The figures of the run are given in the following table. The simulator
compiles and runs the case in one step, so the target first times the
elaboration alone on the same files. Wall time and peak memory are those of
one process.

================================== ==========================================
Figure                             ``make gls-top``
================================== ==========================================
Result                             Pass, 41,269 clocks
Elaboration alone                  4 s wall, 2.6 GB
Compile and run, wall time         517 s
Compile and run, CPU time          596 s
Compile and run, peak memory       4.6 GB
================================== ==========================================

The ``random`` case is the one that signs off, because the ``smoke`` case
(three sectors) missed two single-cell changes of the window engine's
netlist, the first NOR2 cell made an OR2 and the cell on bit 0 of the
extrinsic write word complemented, and ``random`` found the second (the
first was not run with it). The run stays well within 30 minutes and 6 GB,
so the four-state simulator runs the case.


2.5 Probes of the checks
------------------------

Three probe targets, with four runs, show that the checks can fail. They
were run before the outer decoder's present explanation scan and were not
run again after it. They change only the netlists of ``azr_regs`` and the
window engine, whose RTL is unchanged, and ``make gls-top-probe`` ran the
earlier outer decoder as RTL. ``make equiv-probe`` changes
the first NOR2 cell of the ``azr_regs`` netlist into an OR2 in a copy and
passes only if the checker then exits with 1 (not equivalent). It did
after 7 s, and named the changed cell as the suspect. ``make
gls-reset-probe`` runs the reset bench of ``azr_regs`` with ``rst_n`` held
high from time 0 and passes only if control outputs are then unknown. 461
of the 463 control bits were unknown at each of the 17 checks. The two
known bits are ``pready``, which follows ``rst_n``, and ``pslverr``, which
is low while ``psel`` is low. ``make gls-top-probe`` runs the case of
``make gls-top`` (``random``, seed 7) twice, each time with one changed
netlist in place of its unit's RTL and the rest of the design RTL. It ends
each run at the first error and passes only if the testbench reports a
mismatch. The first run takes the changed ``azr_regs`` netlist of ``make
equiv-probe``. The testbench reported a wrong ``PSLVERR`` on a register
write in clock 5, and the run took 2 s. The second takes a copy of the
window engine's netlist, in which the cell that drives bit 0 of the sample
read address (``smp_addr``) is made its complement, and which stands in
for all 16 engines. The testbench reported sector 0 as failed where the
model had it clean (OUT 2 against 0), and the run took 19 s. The case passes with the RTL
alone and with every netlist (Section 2.4), so each of these mismatches
comes from the changed netlist.

The same target was also run, on the same RTL, with the cell that drives
bit 0 of the engine's extrinsic write word (``wr``) made its complement (an
OAI22xp33 made an OA22x2), by ``make gls-top-probe-azr_det_engine
GLS_PROBE_NET_azr_det_engine=wr[0]``. Sectors 0 to 3 were equal to the
model, and the testbench reported sector 4 with another correction mask
than the model's (``CORR``). The run took 27 s.

The runs below were made on the netlists of the RTL before the scheduling
rework and were not repeated. With ``GLS_CASE=smoke`` both probes of
``make gls-top-probe`` were caught as well (5 s and 89 s). Two other
single-cell changes of the engine's netlist were not caught by ``smoke``:
the first NOR2 cell made an OR2, and the change on bit 0 of ``wr`` above.
With either, all three sectors were equal to the model. The case therefore
shows that the engines' netlist is the one simulated and that a fault on
its sample addressing is seen, but not that every cell of the netlist is
observed. Section 3 lists this limit. No probe touches the design or the
netlists that the other targets check.

3. Not run and known issues
===========================

The checks that were not run, and the limits of those that were, are listed
in the following table.

=========================================== ==================================================
Item                                        Reason or status
=========================================== ==================================================
Detector and LDPC decoder                   Neither is synthesized whole here. The detector
                                            has about 1.9 million cells and the LDPC decoder
                                            about 1.2 million (Azumaya-RDC Synthesis Results,
                                            Section 2.1). In ``make gls-top`` every part of
                                            both is a netlist (Section 2.4). What stays RTL
                                            is the wiring of ``azr_detector`` and
                                            ``azr_ldpc``.
Routed netlists                             Every unit that passes its layout was laid out
                                            again and proved on the present RTL (Section
                                            2.2). The check memory and the posterior memory
                                            fail their layouts and have no routed netlist.
Reset of the LDPC stores                    The variable nodes, the check memory, the Q store
                                            with its slice and the posterior memory have no
                                            control output and are left out of
                                            ``make gls-reset`` (``GLS_NO_CONTROL``, Section
                                            1.2). Their reset from unknown state is not
                                            checked.
Small build                                 The routed netlists of the small build's eleven
                                            laid-out units were proved and pass the reset
                                            run. The synthesized proofs and ``make gls-top``
                                            are of the large build only.
Outer decoder after the scan change         ``make equiv-azr_outer``,
                                            ``make equiv-routed-azr_outer``, ``make
                                            gls-reset`` and ``make
                                            gls-reset-routed-azr_outer`` were run on the
                                            present explanation scan. ``make gls-top``,
                                            ``make gls-top-probe``, ``make gls-top-vlt``,
                                            ``make equiv-probe`` and ``make
                                            gls-reset-probe`` were not run again, so the
                                            top-level case with unit netlists and the
                                            probes are of the earlier scan. The present
                                            outer decoder has not run in ``azr_top`` as a
                                            netlist.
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
                                            only (``GLS_VLT_UNITS``), on the RTL before the
                                            scheduling rework, and was not run again. It
                                            passed, 16,422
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
                                            netlist passed ``smoke`` (Section 2.5), one on
                                            the least significant bit of its extrinsic
                                            output, which ``random`` found. No other case
                                            was run with every netlist.
=========================================== ==================================================
