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
Assertion sections              Assertions, cover points and their helper logic
                                are checks and are not part of the design. Marked
                                in every RTL file that has an assertion section.
Elaboration-time tables         Constant functions that only compute localparams
                                (``seg_ready_table`` in the scheduler,
                                ``build_bank_map``, ``build_addr_map`` and
                                ``map_depth`` in the LDPC posterior memory,
                                ``build_sign_base`` and ``build_last_beat`` in the
                                LDPC control and write-back, ``build_circ_col``
                                and ``build_circ_shift`` in the LDPC table
                                package) have no logic of their own.
=============================== =================================================

The cover points of the assertion sections stay counted, because the
exclusion covers line and branch points only. One of them,
``c_stale_response`` of ``azr_det_engine``, is hit only in the detector unit
test (Azumaya-RDC Microarchitecture, Section 7.3), and its point in the
top-level hierarchy is listed in ``COV_KNOWN`` of ``dv/tests.mk``. The
script fails when the cover points never hit differ from that list.

3. Results
==========

The figures below were measured by ``make coverage`` in a clean-clone run of
``.ci/run`` on the present RTL, from every Verilator run of ``make
test``. The totals are 98.2 % of the line points (2,070 of 2,108), 96.9 % of
the branch points (2,863 of 2,956) and 34 of 36 cover points, the two never
hit being those listed in ``COV_KNOWN`` (``c_stale_response`` of the detector
engine and ``c_abandon_waiting`` of the hand-off, README, known issues).

The figures of each module, as the tool reports them, are given in the
following table.

======================================== ============= ======= ============= =======
Design unit                              Lines         %       Branches      %
======================================== ============= ======= ============= =======
azr_buf_arb__A3_Tz8                      4 / 4         100.0   2 / 2         100.0
azr_buf_arb__A4_Tz5                      4 / 4         100.0   2 / 2         100.0
azr_buf_arb__A4_Tz7                      4 / 4         100.0   2 / 2         100.0
azr_buf_arb__Tz4                         4 / 4         100.0   2 / 2         100.0
azr_buf_data\_                           6 / 6         100.0   8 / 8         100.0
azr_buf_led\_                            5 / 5         100.0   8 / 8         100.0
azr_buf_lel\_                            5 / 5         100.0   8 / 8         100.0
azr_buf_rsp__A4_S2_W280                  8 / 8         100.0   7 / 8         87.5
azr_buf_rsp__A5_S3_W1c0                  8 / 8         100.0   7 / 8         87.5
azr_buf_rsp__A5_S3_W1c0_WBz6             8 / 8         100.0   7 / 8         87.5
azr_buf_rsp__A5_S3_W200                  8 / 8         100.0   7 / 8         87.5
azr_buf_rsp__A5_S3_W40_WBz6              8 / 8         100.0   7 / 8         87.5
azr_buf_samples\_                        5 / 5         100.0   2 / 2         100.0
azr_det_acs                              16 / 16       100.0   10 / 12       83.3
azr_det_acs__Bz6                         16 / 16       100.0   10 / 12       83.3
azr_det_alpha_mem                        8 / 8         100.0   20 / 20       100.0
azr_det_app__Tz23                        19 / 19       100.0   4 / 4         100.0
azr_det_app__Tz7                         19 / 19       100.0   4 / 4         100.0
azr_det_arb__N8_I3_Tz11_TBz10            6 / 6         100.0   10 / 12       83.3
azr_det_arb__N8_I3_Tz12_TBz13            6 / 6         100.0   10 / 12       83.3
azr_det_arb__N8_I3_Tz1_TBz2              6 / 6         100.0   11 / 12       91.7
azr_det_arb__N8_I3_Tz3_TBz2              6 / 6         100.0   12 / 12       100.0
azr_det_arb__N8_I3_Tz4_TBz5              6 / 6         100.0   12 / 12       100.0
azr_det_arb__N8_I3_Tz9_TBz10             6 / 6         100.0   11 / 12       91.7
azr_det_arb__Tz11_TBz10                  6 / 6         100.0   10 / 12       83.3
azr_det_arb__Tz12_TBz13                  6 / 6         100.0   10 / 12       83.3
azr_det_arb__Tz1_TBz2                    6 / 6         100.0   11 / 12       91.7
azr_det_arb__Tz3_TBz2                    6 / 6         100.0   12 / 12       100.0
azr_det_arb__Tz4_TBz5                    6 / 6         100.0   12 / 12       100.0
azr_det_arb__Tz9_TBz10                   6 / 6         100.0   11 / 12       91.7
azr_det_bmu                              38 / 38       100.0   20 / 20       100.0
azr_det_datapath                         22 / 22       100.0   24 / 24       100.0
azr_det_dispatch\_                       28 / 28       100.0   36 / 36       100.0
azr_det_engine\_                         60 / 60       100.0   86 / 92       93.5
azr_det_ideal                            12 / 12       100.0   8 / 8         100.0
azr_det_slot                             22 / 22       100.0   48 / 48       100.0
azr_det_winbuf                           30 / 30       100.0   28 / 28       100.0
azr_det_writer\_                         48 / 48       100.0   68 / 72       94.4
azr_fifo__Tz14_D10                       3 / 3         100.0   12 / 14       85.7
azr_fifo__Tz15_D4                        3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz16_D4                        3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz17                           3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz1_D4                         6 / 6         100.0   28 / 28       100.0
azr_fifo__Tz21_D5                        3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz22                           3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz2_D4                         6 / 6         100.0   28 / 28       100.0
azr_fifo__Tz2_D5                         3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz3                            3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz3_D4                         6 / 6         100.0   28 / 28       100.0
azr_fifo__Tz4                            3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz4_D4                         3 / 3         100.0   14 / 14       100.0
azr_fifo__Tz5_D4                         3 / 3         100.0   14 / 14       100.0
azr_fir__S4_Tz1                          17 / 17       100.0   16 / 16       100.0
azr_fir__S8_Tz1                          17 / 17       100.0   16 / 16       100.0
azr_gf_exp__Tz18                         6 / 6         100.0   4 / 4         100.0
azr_gf_exp__Tz5                          6 / 6         100.0   4 / 4         100.0
azr_gf_inv__Tz19                         3 / 3         100.0   2 / 2         100.0
azr_gf_inv__Tz6                          3 / 3         100.0   2 / 2         100.0
azr_gf_log\_                             12 / 18       66.7    8 / 8         100.0
azr_gf_log__Tz20                         6 / 9         66.7    4 / 4         100.0
azr_gf_log__Tz7                          6 / 9         66.7    4 / 4         100.0
azr_gf_pkg                               8 / 8         100.0   6 / 6         100.0
azr_intake                               36 / 36       100.0   70 / 70       100.0
azr_ldpc_bch                             24 / 24       100.0   24 / 24       100.0
azr_ldpc_cmem                            14 / 14       100.0   26 / 28       92.9
azr_ldpc_cmem__S1_SB148                  14 / 14       100.0   26 / 28       92.9
azr_ldpc_cnu                             18 / 18       100.0   56 / 60       93.3
azr_ldpc_cnu__S1                         18 / 18       100.0   54 / 60       90.0
azr_ldpc_ctrl                            74 / 76       97.4    130 / 132     98.5
azr_ldpc_ctrl__S1_BB6                    74 / 76       97.4    130 / 132     98.5
azr_ldpc_endpass\_                       22 / 22       100.0   70 / 76       92.1
azr_ldpc_pmem                            93 / 93       100.0   71 / 72       98.6
azr_ldpc_pmem__S1                        93 / 93       100.0   71 / 72       98.6
azr_ldpc_ports__S1                       4 / 4         100.0   28 / 28       100.0
azr_ldpc_ports__S2                       4 / 4         100.0   28 / 28       100.0
azr_ldpc_preload\_                       8 / 8         100.0   20 / 20       100.0
azr_ldpc_qstore_slice                    8 / 8         100.0   12 / 12       100.0
azr_ldpc_qstore_slice__S1_D26            8 / 8         100.0   12 / 12       100.0
azr_ldpc_runs\_                          44 / 44       100.0   80 / 88       90.9
azr_ldpc_shift                           28 / 28       100.0   16 / 16       100.0
azr_ldpc_vnu                             60 / 60       100.0   40 / 40       100.0
azr_ldpc_writeback                       20 / 20       100.0   32 / 32       100.0
azr_ldpc_writeback__S1_BB6               20 / 20       100.0   32 / 32       100.0
azr_lms                                  20 / 21       95.2    93 / 100      93.0
azr_outer                                41 / 48       85.4    61 / 64       95.3
azr_outer_explain                        104 / 104     100.0   52 / 52       100.0
azr_outer_fetch__Tz1                     2 / 2         100.0   10 / 10       100.0
azr_outer_fetch__Tz2                     1 / 2         50.0    9 / 10        90.0
azr_outer_lrp                            46 / 46       100.0   28 / 28       100.0
azr_outer_read\_                         50 / 52       96.2    52 / 52       100.0
azr_outer_select\_                       91 / 94       96.8    130 / 132     98.5
azr_outer_solve                          44 / 44       100.0   52 / 52       100.0
azr_output                               42 / 42       100.0   84 / 84       100.0
azr_output_beat                          38 / 38       100.0   20 / 20       100.0
azr_output_llr\_                         12 / 12       100.0   12 / 12       100.0
azr_ram_2p__We0                          2 / 2         100.0   8 / 8         100.0
azr_ram_sp__D200_W100                    2 / 2         100.0   8 / 8         100.0
azr_ram_sp__D20_W100                     2 / 2         100.0   8 / 8         100.0
azr_ram_sp__D20_Wa00                     3 / 3         100.0   12 / 12       100.0
azr_ram_sp__D40_W100                     2 / 2         100.0   8 / 8         100.0
azr_ram_sp__D40_Wa00                     3 / 3         100.0   12 / 12       100.0
azr_ram_sp__D81                          1 / 1         100.0   4 / 4         100.0
azr_ram_sp__D8_W1100                     2 / 2         100.0   8 / 8         100.0
azr_ram_sp__D91_W1c0                     1 / 1         100.0   4 / 4         100.0
azr_ram_sp__D91_W200                     1 / 1         100.0   4 / 4         100.0
azr_ram_sp__D91_W280                     1 / 1         100.0   4 / 4         100.0
azr_ram_sp__W100                         2 / 2         100.0   8 / 8         100.0
azr_regs                                 80 / 82       97.6    21 / 22       95.5
azr_sched\_                              1 / 1         100.0   2 / 2         100.0
azr_sched_arrival__pi1                   15 / 15       100.0   24 / 24       100.0
azr_sched_credit__S1220                  4 / 4         100.0   12 / 12       100.0
azr_sched_credit__S2440                  4 / 4         100.0   12 / 12       100.0
azr_sched_dispatch__A4_S5                16 / 16       100.0   18 / 18       100.0
azr_sched_handoff__S5                    8 / 9         88.9    14 / 16       87.5
azr_sched_run__S5                        10 / 10       100.0   22 / 22       100.0
azr_sched_stop__S5_SB1220                24 / 24       100.0   19 / 20       95.0
azr_sched_stop__S5_SB2440                24 / 24       100.0   19 / 20       95.0
azr_sched_table__A4_S5_SB1220            36 / 37       97.3    72 / 74       97.3
azr_sched_table__A4_S5_SB2440            33 / 37       89.2    68 / 74       91.9
======================================== ============= ======= ============= =======

4. Least covered modules
========================

The modules below 90 % in either figure are listed in the following table. The code they miss has not been examined on these figures.

======================================== ======= =======
Module                                   Lines   Branches
======================================== ======= =======
azr_buf_rsp__A4_S2_W280                  100.0   87.5
azr_buf_rsp__A5_S3_W1c0                  100.0   87.5
azr_buf_rsp__A5_S3_W1c0_WBz6             100.0   87.5
azr_buf_rsp__A5_S3_W200                  100.0   87.5
azr_buf_rsp__A5_S3_W40_WBz6              100.0   87.5
azr_det_acs                              100.0   83.3
azr_det_acs__Bz6                         100.0   83.3
azr_det_arb__N8_I3_Tz11_TBz10            100.0   83.3
azr_det_arb__N8_I3_Tz12_TBz13            100.0   83.3
azr_det_arb__Tz11_TBz10                  100.0   83.3
azr_det_arb__Tz12_TBz13                  100.0   83.3
azr_fifo__Tz14_D10                       100.0   85.7
azr_gf_log\_                             66.7    100.0
azr_gf_log__Tz20                         66.7    100.0
azr_gf_log__Tz7                          66.7    100.0
azr_outer                                85.4    95.3
azr_outer_fetch__Tz2                     50.0    90.0
azr_sched_handoff__S5                    88.9    87.5
azr_sched_table__A4_S5_SB2440            89.2    91.9
======================================== ======= =======
