.. ============================================================================
.. coverage.rst : line and branch coverage of the RTL
.. ============================================================================

========================
Azumaya-RDC RTL Coverage
========================

1. Measurement
==============

The Verilator builds of ``make test`` count line and branch coverage
(``--coverage-line --coverage-user``), so every Verilator run of the top-level
testbench and of the unit testbenches under ``dv/unit``, in both builds,
writes its own coverage file. ``make coverage`` runs those tests where they
have not run yet, merges the files with ``verilator_coverage --write`` and
takes every figure from the tool's own summary (``verilator_coverage --report
summary,hier``). ``dv/coverage/azr_cov.vlt`` turns off line and branch
coverage in the testbench, the model and the RAM models, so the line and
branch totals are those of the RTL alone. The cover points of the test plan
stay in the testbench and are counted.

A line point is a block of statements and a branch point is an if or else arm,
a case item or an arm of the conditional operator, as Verilator defines them.
The tool reports a module once per parameter set, under the name Verilator
gives that set (``azr_buf_rsp__A5_S3_W200``, for example). Continuous
assignments carry no points.

The requirement is 90 % of the line points and 90 % of the branch points,
together with every cover point of the test plan. ``scripts/azr_cov_report.py``
compares the tool's totals with that figure and fails when either is short,
when a cover point was never hit, when a run that should have written a
coverage file did not, and when a line of the tool's summary cannot be read.
It prints the figures of every module, which section 3 repeats.

2. Exclusions
=============

Code is excluded where it stands, between ``// verilator coverage_off`` and
``// verilator coverage_on`` with its reason above, so the tool leaves it out
of every figure. The exclusions are listed in the following table.

=============================== =================================================
Region                          Reason
=============================== =================================================
Assertion sections              Assertions and their helper logic are checks and
                                are not part of the design. Marked in
                                ``azr_intake.sv``, ``azr_fir.sv``,
                                ``azr_lms.sv``, ``azr_gf_inv.sv`` and
                                ``azr_gf_log.sv``.
=============================== =================================================

The assertion sections of the other RTL files and the constant functions
that only compute localparams (``seg_ready_table`` in the scheduler,
``build_bank_map``, ``build_addr_map`` and ``map_depth`` in the LDPC posterior
memory, ``build_first_read``, ``build_sign_base`` and ``build_last_beat`` in
the LDPC control) are not marked yet, so the figures below still count them.

3. Results
==========

The figures below were measured by ``make coverage`` from 25 of the 36
Verilator runs of ``make test``. The other 11 runs stop at the first clock
edge or at the ``ADAPT`` reset value, as section 9 of the test plan
describes, and wrote no coverage data, so the target failed on them. The
totals of those 25 runs are 93.3 % of the line points (1,610 of 1,725),
94.4 % of the branch points (2,173 of 2,302) and 9 of 9 cover points.

The figures of each module, as the tool reports them, are given in the
following table.

======================================== ============= ======= ============= =======
Design unit                              Lines         %       Branches      %
======================================== ============= ======= ============= =======
azr_buf_arb__A3_Tz2                      4 / 4         100.0   2 / 2         100.0
azr_buf_arb__A4_Tz2                      4 / 4         100.0   2 / 2         100.0
azr_buf_arb__Tz2                         4 / 4         100.0   2 / 2         100.0
azr_buf_rsp__A4_S2_W280                  10 / 10       100.0   7 / 8         87.5
azr_buf_rsp__A5_S3_W1c0                  10 / 10       100.0   7 / 8         87.5
azr_buf_rsp__A5_S3_W1c0_WBz3             10 / 10       100.0   7 / 8         87.5
azr_buf_rsp__A5_S3_W200                  10 / 10       100.0   7 / 8         87.5
azr_buf_rsp__A5_S3_W40_WBz3              10 / 10       100.0   7 / 8         87.5
azr_det_acs                              16 / 16       100.0   10 / 12       83.3
azr_det_acs__Bz3                         8 / 8         100.0   5 / 6         83.3
azr_det_acs__Bz6                         8 / 8         100.0   5 / 6         83.3
azr_det_alpha_mem                        2 / 2         100.0   4 / 4         100.0
azr_det_app__Tz22                        14 / 14       100.0   4 / 4         100.0
azr_det_app__Tz7                         14 / 14       100.0   4 / 4         100.0
azr_det_arb__N8_I3_Tz1_TBz2              6 / 6         100.0   11 / 12       91.7
azr_det_arb__N8_I3_Tz3_TBz2              6 / 6         100.0   11 / 12       91.7
azr_det_arb__N8_I3_Tz4_TBz5              12 / 12       100.0   21 / 24       87.5
azr_det_arb__N8_I3_Tz6_TBz5              6 / 6         100.0   10 / 12       83.3
azr_det_arb__N8_I3_Tz7_TBz8              6 / 6         100.0   10 / 12       83.3
azr_det_arb__Tz1_TBz2                    6 / 6         100.0   11 / 12       91.7
azr_det_arb__Tz3_TBz2                    6 / 6         100.0   11 / 12       91.7
azr_det_arb__Tz4_TBz5                    12 / 12       100.0   22 / 24       91.7
azr_det_arb__Tz6_TBz5                    6 / 6         100.0   10 / 12       83.3
azr_det_arb__Tz7_TBz8                    6 / 6         100.0   10 / 12       83.3
azr_det_bmu                              38 / 38       100.0   20 / 20       100.0
azr_det_datapath                         22 / 22       100.0   24 / 24       100.0
azr_det_engine                           66 / 66       100.0   104 / 104     100.0
azr_det_ideal                            12 / 12       100.0   8 / 8         100.0
azr_det_winbuf                           30 / 30       100.0   28 / 28       100.0
azr_det_writer                           44 / 44       100.0   60 / 64       93.8
azr_detector                             30 / 30       100.0   44 / 44       100.0
azr_fifo__Tz10_D4                        3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz11                           3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz12_D5                        3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz13                           3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz14_D4                        3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz15_D4                        3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz16_D4                        3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz17                           3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz18                           3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz1_D4                         3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz2_D4                         3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz3_D4                         3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz4                            3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz9_D10                        3 / 3         100.0   12 / 14       85.7
azr_fir__S4_Tz1                          15 / 17       88.2    16 / 16       100.0
azr_fir__S8_Tz1                          15 / 17       88.2    16 / 16       100.0
azr_gf_exp__Tz19                         6 / 6         100.0   4 / 4         100.0
azr_gf_exp__Tz5                          6 / 6         100.0   4 / 4         100.0
azr_gf_inv__Tz20                         3 / 3         100.0   2 / 2         100.0
azr_gf_inv__Tz6                          3 / 3         100.0   2 / 2         100.0
azr_gf_log\_                             12 / 18       66.7    8 / 8         100.0
azr_gf_log__Tz21                         6 / 9         66.7    4 / 4         100.0
azr_gf_log__Tz7                          6 / 9         66.7    4 / 4         100.0
azr_gf_pkg                               8 / 8         100.0   6 / 6         100.0
azr_intake                               35 / 36       97.2    63 / 70       90.0
azr_ldpc                                 40 / 40       100.0   28 / 28       100.0
azr_ldpc_bch                             24 / 24       100.0   24 / 24       100.0
azr_ldpc_cmem__N1_S148                   14 / 14       100.0   24 / 24       100.0
azr_ldpc_cmem__Sa4                       14 / 14       100.0   24 / 24       100.0
azr_ldpc_cnu                             18 / 18       100.0   57 / 60       95.0
azr_ldpc_cnu__N1                         18 / 18       100.0   55 / 60       91.7
azr_ldpc_ctrl__N1_NB10_B6                108 / 124     87.1    143 / 152     94.1
azr_ldpc_ctrl__NB10                      109 / 124     87.9    145 / 152     95.4
azr_ldpc_endpass                         18 / 18       100.0   48 / 48       100.0
azr_ldpc_pmem__N1_NB10                   54 / 80       67.5    50 / 68       73.5
azr_ldpc_pmem__NB10                      54 / 80       67.5    50 / 68       73.5
azr_ldpc_qstore                          8 / 8         100.0   12 / 12       100.0
azr_ldpc_qstore__N1_D26                  8 / 8         100.0   12 / 12       100.0
azr_ldpc_shift                           28 / 28       100.0   16 / 16       100.0
azr_lms                                  20 / 21       95.2    89 / 96       92.7
azr_outer                                34 / 38       89.5    52 / 56       92.9
azr_outer_fetch__Tz1                     1 / 1         100.0   2 / 2         100.0
azr_outer_fetch__Tz10                    1 / 1         100.0   2 / 2         100.0
azr_outer_lrp                            50 / 50       100.0   32 / 32       100.0
azr_outer_read                           62 / 62       100.0   52 / 52       100.0
azr_outer_select                         70 / 70       100.0   107 / 108     99.1
azr_outer_solve                          44 / 44       100.0   51 / 52       98.1
azr_output                               28 / 28       100.0   29 / 30       96.7
azr_ram_sp__D13_Wa00                     2 / 2         100.0   8 / 8         100.0
azr_ram_sp__D13_Wc00                     2 / 2         100.0   8 / 8         100.0
azr_ram_sp__D148_W100                    2 / 2         100.0   8 / 8         100.0
azr_ram_sp__D25_Wa00                     2 / 2         100.0   8 / 8         100.0
azr_ram_sp__D26_Wc00                     2 / 2         100.0   8 / 8         100.0
azr_ram_sp__D81                          1 / 1         100.0   4 / 4         100.0
azr_ram_sp__D8_W1100                     2 / 2         100.0   8 / 8         100.0
azr_ram_sp__D91_W1c0                     1 / 1         100.0   4 / 4         100.0
azr_ram_sp__D91_W200                     1 / 1         100.0   4 / 4         100.0
azr_ram_sp__D91_W280                     1 / 1         100.0   4 / 4         100.0
azr_ram_sp__Da4_W100                     2 / 2         100.0   8 / 8         100.0
azr_regs                                 76 / 81       93.8    22 / 24       91.7
azr_sched                                42 / 47       89.4    95 / 104      91.3
azr_sched_dispatch                       7 / 7         100.0   8 / 8         100.0
azr_sched_guard                          24 / 24       100.0   35 / 40       87.5
azr_sector_buffer                        23 / 23       100.0   26 / 26       100.0
======================================== ============= ======= ============= =======

4. Least covered modules
========================

The modules below 90 % in either figure are ``azr_ldpc_pmem`` (67.5 % of
lines, 73.5 % of branches), whose three constant functions are not excluded
yet, ``azr_gf_log`` (66.7 % of lines), and
``azr_det_acs``, ``azr_det_arb``, ``azr_buf_rsp``, ``azr_fifo`` (one parameter
set), ``azr_sched_guard``, ``azr_fir``, ``azr_ldpc_ctrl``, ``azr_outer`` and
``azr_sched``, each between 83 % and 90 % in one figure. The code they miss
has not been examined on these figures.
