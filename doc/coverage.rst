.. ============================================================================
.. coverage.rst : line and branch coverage of the RTL
.. ============================================================================

========================
Azumaya-RDC RTL Coverage
========================

1. Measurement
==============

``make coverage`` builds the top-level testbench in both builds and every unit
testbench under ``dv/unit`` in both builds with Verilator 5.052
(``--coverage-line --coverage-user``), runs the same cases and seeds as
``make test``, merges the data with ``verilator_coverage`` and reports the
files under ``rtl/``. The testbench, the model and the RAM models are not
counted.

A line counts as covered when a statement block that holds it has run at
least once. A branch is an if or else arm, a case item or an arm of the
conditional operator. Both are counted per source position, with all
instances and both builds taken together, so a generate branch that exists in
one build only is still counted. Continuous assignments carry no points in
Verilator. ``azr_buf_array``, ``azr_top``, ``azr_pkg``, ``azr_det_pkg``,
``azr_ldpc_code_pkg`` and ``azr_outer_pkg`` have no points and do not appear
in the results.

The requirement is 90 % of the lines and 90 % of the branches, together with
every cover point of the test plan. The target fails when either figure is
short, when a cover point was never hit, and when a coverage file, a section
of it or a line of it cannot be read.

2. Exclusions
=============

``dv/coverage/azr_cov_exclusions.tsv`` holds every exclusion, with its reason.
The report script checks each one against the sources and fails when it no
longer applies.

=============================== =================================================
Region                          Reason
=============================== =================================================
Assertion sections              Assertions and their helper logic are checks and
                                are not part of the design.
Constant functions              ``seg_ready_table`` (scheduler),
                                ``build_bank_map``, ``build_addr_map`` and
                                ``map_depth`` (LDPC posterior memory),
                                ``build_first_read``, ``build_sign_base`` and
                                ``build_last_beat`` (LDPC control) only compute
                                localparams. They run during elaboration and
                                generate no logic. The script accepts the
                                exclusion only while every call sets a
                                localparam.
=============================== =================================================

The exclusions remove 209 lines and 48 branches.

3. Results
==========

Measured by ``make coverage`` on the sources of this release.

========================== ============= ======= ============= =======
File                       Lines         %       Branches      %
========================== ============= ======= ============= =======
azr_buf_arb.sv             11 / 11       100.0   2 / 2         100.0
azr_buf_rsp.sv             25 / 25       100.0   8 / 8         100.0
azr_det_acs.sv             36 / 36       100.0   6 / 6         100.0
azr_det_alpha_mem.sv       3 / 3         100.0   2 / 2         100.0
azr_det_app.sv             31 / 31       100.0   4 / 4         100.0
azr_det_arb.sv             28 / 30       93.3    11 / 12       91.7
azr_det_bmu.sv             49 / 49       100.0   10 / 10       100.0
azr_det_datapath.sv        71 / 71       100.0   12 / 12       100.0
azr_det_engine.sv          227 / 227     100.0   52 / 52       100.0
azr_det_ideal.sv           28 / 28       100.0   4 / 4         100.0
azr_det_winbuf.sv          44 / 44       100.0   14 / 14       100.0
azr_det_writer.sv          119 / 121     98.3    28 / 30       93.3
azr_detector.sv            61 / 61       100.0   16 / 16       100.0
azr_fifo.sv                17 / 17       100.0   14 / 14       100.0
azr_fir.sv                 41 / 45       91.1    16 / 16       100.0
azr_gf_exp.sv              20 / 20       100.0   4 / 4         100.0
azr_gf_inv.sv              32 / 32       100.0   2 / 2         100.0
azr_gf_log.sv              33 / 39       84.6    4 / 4         100.0
azr_gf_pkg.sv              31 / 31       100.0   6 / 6         100.0
azr_intake.sv              173 / 173     100.0   69 / 70       98.6
azr_ldpc.sv                71 / 75       94.7    14 / 14       100.0
azr_ldpc_bch.sv            40 / 40       100.0   8 / 8         100.0
azr_ldpc_cmem.sv           30 / 30       100.0   12 / 12       100.0
azr_ldpc_cnu.sv            70 / 70       100.0   29 / 30       96.7
azr_ldpc_ctrl.sv           306 / 310     98.7    72 / 74       97.3
azr_ldpc_endpass.sv        77 / 77       100.0   24 / 24       100.0
azr_ldpc_pmem.sv           86 / 88       97.7    25 / 26       96.2
azr_ldpc_qstore.sv         11 / 11       100.0   6 / 6         100.0
azr_ldpc_shift.sv          19 / 19       100.0   4 / 4         100.0
azr_lms.sv                 186 / 190     97.9    93 / 96       96.9
azr_outer.sv               56 / 60       93.3    28 / 28       100.0
azr_outer_fetch.sv         11 / 11       100.0   2 / 2         100.0
azr_outer_lrp.sv           93 / 93       100.0   14 / 14       100.0
azr_outer_read.sv          112 / 112     100.0   26 / 26       100.0
azr_outer_select.sv        152 / 152     100.0   50 / 50       100.0
azr_outer_solve.sv         136 / 136     100.0   26 / 26       100.0
azr_output.sv              129 / 132     97.7    24 / 26       92.3
azr_ram_sp.sv              5 / 5         100.0   4 / 4         100.0
azr_regs.sv                174 / 177     98.3    21 / 22       95.5
azr_sched.sv               270 / 281     96.1    90 / 92       97.8
azr_sched_dispatch.sv      35 / 35       100.0   8 / 8         100.0
azr_sched_guard.sv         146 / 150     97.3    35 / 38       92.1
azr_sector_buffer.sv       117 / 117     100.0   26 / 26       100.0
**Total**                  3,412 / 3,465 98.5    925 / 944     98.0
========================== ============= ======= ============= =======

Both totals meet the 90 % requirement. Every cover point of the testbench was hit. Among them are a reset that
follows a clock with TVALID high, a stall, a status beat right after a
TLAST, an LLR header, retirements for a full buffer and for budget, and a
flush of a detector engine on cancel.

4. Least covered files
======================

The files below 95 % in either figure, and the code they miss, are listed in
the following table.

==================== ==================================================================
File                 Code not reached
==================== ==================================================================
azr_gf_log.sv        Lines 35 to 40, the return arms of ``garner_step``, count as
                     missed although all four branch points of the same if statement
                     are hit. The cause was not investigated.
azr_fir.sv           Equalizer saturation at -127 and 127.
azr_det_arb.sv       The flush of a pending result.
azr_sched_guard.sv   Two arms of the cap search and one of the budget count.
azr_output.sv        One arm of the LLR read issue.
azr_det_writer.sv    One write path after a flush.
azr_outer.sv         A converged sector with a nonzero BCH syndrome (wrong codeword).
==================== ==================================================================
