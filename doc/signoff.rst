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
out. The units are those of ``make pnr`` (``azr_intake``, ``azr_output``,
``azr_regs``, ``azr_buf_samples`` and ``azr_sched``), together with the
units that no layout of this build folder covers and that synthesis and the
proof handle whole (``azr_lms``, ``azr_sector_buffer``, ``azr_outer`` and
one window engine, ``azr_det_engine``). Every unit is synthesized alone,
from the build's file list, with ``syn/azr.sdc`` and the slow-corner
libraries and macros of ``make synth``, and with every register stored in
its own polarity.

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
``make gls-top-probe``   A changed netlist must fail the top-level case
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

A routed netlist is copied next to its reference and proved with the hints
of the unit's own synthesis in ``make equiv``.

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
under a wrapper of the RTL's name that ``dv/gls/azr_gls_gen.py`` writes. The
wrapper declares the type parameters that ``azr_top`` passes to the unit.
The cell models switch in zero time, so each wrapper delays its outputs by
10 ps.
Without that delay a register of the RTL could take the value that a cell
register sets on the same clock edge. The rest of the design stays RTL, on
the simulation models of the macros (``AZR_SYNTH_MACROS``), and the top-level
testbench and model run as in ``make test-top``. The case is ``smoke``
(``GLS_CASE``), three sectors at 30 dB with the register checks. The design
starts from unknown values in four states, where ``make test-top`` starts it
from a random two-state value.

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
``azr_lms``           17,853    5,387      41        2      Equivalent   110
``azr_sector_buffer`` 59,946    5,368      76        77     Equivalent   290
``azr_outer``         169,381   19,092     368       4      Equivalent   1,415
``azr_det_engine``    113,096   19,097     227       3      Equivalent   450
===================== ========= ========== ========= ====== ============ ==========

The cells of ``azr_buf_samples`` include its 48 sample macros (32
fakeram7_256x256 and 16 fakeram_256x128), and those of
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
``azr_lms``           81           Known               No layout
``azr_sector_buffer`` 20           Known               No layout
``azr_outer``         5            Known               No layout
``azr_det_engine``    6            Known               No layout
===================== ============ =================== ======================

Each run takes a few seconds.

2.4 Top-level case
------------------

The ``smoke`` case passed with two sets of unit netlists in place of their
RTL (``make gls-top``). The first run took the netlists of ``azr_regs``,
``azr_intake``, ``azr_output``, ``azr_sched``, ``azr_lms`` and
``azr_buf_samples`` (``GLS_TOP_UNITS`` set on the command line). The second
took those of ``azr_regs``, ``azr_intake``, ``azr_output``, ``azr_sched``,
``azr_lms``, ``azr_sector_buffer`` and ``azr_outer``, which is the default,
so only the detector and the LDPC decoder stayed RTL. The results are given
in the following table. In both runs every data beat, LLR beat and status
beat of the three sectors was equal to the model.

========== ========= ========== ========= =========
Run        Netlists  Result     Clocks    Time (s)
========== ========= ========== ========= =========
First      6         Pass       16,422    321
Second     7         Pass       16,422    583
========== ========= ========== ========= =========

2.5 Proofs on the present RTL
-----------------------------

The runs above were made before the last changes to the scheduler and the
window engine. On the present RTL, ``make equiv-azr_sched``,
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

``make equiv-azr_ldpc_vnu`` proved the synthesized variable nodes of one
circulant slot equivalent to their RTL (738 s, no open values). The
layouts of the variable nodes, the check memory and the Q store were
stopped before routing (Azumaya-RDC Layout Results, Section 2.4), so no
routed netlist of these units exists, and neither a routed proof nor a
reset run from unknown state (``make gls-reset-<unit>``) was made for
them. ``make equiv-azr_ldpc_cmem`` and ``make equiv-azr_ldpc_qstore``
proved the synthesized check memory and Q store equivalent (56 s and
23 s), and ``make equiv-azr_ldpc_pmem`` the synthesized posterior memory
(310 s). Their open values, 13, 7 and 9, are the read data of each RAM
instance and one index in the unit's own code, which was not traced, so
these proofs say nothing about the values that the reference leaves open.

2.6 Probes of the checks
------------------------

Three probes show that the checks can fail. ``make equiv-probe`` changes the
first NOR2 cell of the ``azr_regs`` netlist into an OR2 in a copy and passes
only if the checker then exits with 1 (not equivalent). It did after 30 s,
and named the changed cell as the suspect. ``make gls-reset-probe`` runs
the reset bench of ``azr_regs`` with ``rst_n`` held high from time 0 and
passes only if control outputs are then unknown. 453 of the 455 control
bits were unknown at every check. The two known bits are ``pready``, which
follows ``rst_n``, and ``pslverr``, which is low while ``psel`` is low.
``make gls-top-probe`` runs the ``smoke`` case with the changed ``azr_regs``
netlist of ``make equiv-probe`` in place of its RTL, ends the run at the
first error, and passes only if the testbench reports a mismatch. The
testbench reported a wrong register read in clock 6, and the run took 121 s.
No probe touches the design or the netlists that the other targets check.

3. Not run and known issues
===========================

The checks that were not run, and the limits of those that were, are listed
in the following table.

=========================================== ==================================================
Item                                        Reason or status
=========================================== ==================================================
Detector and LDPC decoder                   The detector has about 1.8 million cells and the
                                            LDPC decoder about 1.2 million (Azumaya-RDC
                                            Synthesis Results, Section 2.1), so neither is
                                            synthesized alone here, and both stay RTL in
                                            ``make gls-top``. One window engine is proved
                                            (Section 2.1). Of the LDPC decoder, the control,
                                            check nodes, end pass, run queue, preload and
                                            syndrome unit are proved (Section 2.5), and the
                                            memories, stores and shifter are not.
Routed netlists                             Only the units in Section 2.2 were laid out in
                                            this build folder and proved. ``azr_lms``,
                                            ``azr_sector_buffer``, ``azr_outer`` and
                                            ``azr_det_engine`` have no layout here.
Small build                                 Not run. Every check above is of the large build,
                                            which ``make pnr`` lays out. The targets take
                                            ``EQ_BUILD=small``, which has not been run.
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
Verilator at gate level                     Not run. The kit's cell models describe their
                                            registers by UDP tables, which Verilator does not
                                            take, and a start from unknown state needs four
                                            states. ``make gls-reset`` and ``make gls-top``
                                            run in the simulator alone.
Gate timing                                 The gate-level runs use zero-delay cell models
                                            without SDF, so they check function and reset, not
                                            timing. Timing is signed off by ``make pnr``.
Inputs of the reset bench                   The inputs are held at known idle values during
                                            and after reset. A control output that depends on
                                            an unknown data input is not checked.
One top-level case                          ``make gls-top`` runs ``smoke`` only. Other cases
                                            can be run with ``GLS_CASE``, and none was.
=========================================== ==================================================
