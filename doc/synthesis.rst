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
up to 4,096 bits, and a larger one stops the run. No array of either build
exceeds that limit. The macros that each build uses are listed in Section 2.
The single-port wrapper can also place fakeram7_256x32 and fakeram7_2048x39,
which neither build uses at present.

2. Results
==========

The results of both builds, as measured by ``make synth``, are given in the
following table. The estimated slack is that of the synthesis estimate of
the layout, which counts wires, the clock tree and the buffers that layout
adds on wide nets. The netlist slack is the timing of the written netlist
with ideal clocks and wires by fan-out alone, before any buffer is added.
CPU time and peak memory are those that synthesis reports for its own run.

=================================== ============== ==============
Figure (``make synth``)             Large          Small
=================================== ============== ==============
Cells, macros included              3,470,782      2,076,402
Registers (bits)                    532,471        350,870
Area (um^2)                         1,633,456      1,130,893
Macros                              540            392
Estimated worst slack (ps)          +20.6          +21.1
Netlist worst slack (ps)            -2719          -2674
Netlist total negative slack (ns)   -3,769         -2,635
CPU time                            15.9 min       9.9 min
Peak memory                         12,384 MB      7,642 MB
=================================== ============== ==============

Both builds meet the clock by the estimate, so no path fails at 360 MHz
(Section 3). A full-size run is therefore feasible on this machine, and no
unit had to be synthesized alone. The figures are of the runs after the
outer decoder's explanation scan changed. The two builds ran one after the
other with eight threads each (``make synth-large`` and ``make
synth-small`` on eight cores), each beside a layout of the outer decoder on
the shared machine, and took 15 and 7 minutes of wall clock. The forward-metric stores sit on the register-file macros, and
the LDPC decoder's second posterior memory adds 80 fakeram7_256x256 macros
to the large build.

The macros of each build are counted by type in the following table
(``make synth``).

=================== ========== ========== ============================================
Macro               Large      Small      Arrays
=================== ========== ========== ============================================
fakeram7_256x256    400        284        Sample, Le_det and Le_ldpc arrays of the
                                          sector buffer, LDPC check store and both
                                          posterior memories
fakeram_256x128     36         36         Sample and Le_det arrays
fakeram_256x64      40         40         Le_det and decision arrays
fakeregfile_64x64   64         32         Forward-metric stores of the window
                                          engines, four per engine
=================== ========== ========== ============================================

2.1 Units
---------

Cells, macros and the netlist worst slack of each unit are given in the
following table (``make synth``). A path counts in the unit that holds its
endpoint.

================= ========== ======== ========== ========== ======== ==========
Unit              Cells L    Macros L Slack L    Cells S    Macros S Slack S
================= ========== ======== ========== ========== ======== ==========
Intake            25,833     0        +4         18,250     0        -184
Sector buffer     60,085     168      -1694      60,502     168      -1359
Detector          1,896,543  64       -769       933,129    32       -692
LDPC decoder      1,181,511  308      -2719      755,007    192      -2674
Scheduler         14,382     0        -692       14,382     0        -735
Outer decoder     251,007    0        -686       253,307    0        -819
Output            19,566     0        +232       19,952     0        -56
Registers         3,065      0        -122       3,105      0        -541
Whole design      3,470,782  540      -2719      2,076,402  392      -2674
================= ========== ======== ========== ========== ======== ==========

L is the large build and S the small one, and slacks are netlist slacks in
picoseconds. The LMS unit ``azr_lms`` is not kept as a module, so its cells
count in the whole design only. The explanation scan of the outer
decoder was not counted apart from the rest of the unit in these runs. The
cells and worst netlist path of a unit whose RTL is unchanged can differ
between runs of ``make synth`` by up to 2 % (the large build's registers
between a run with ``JOBS=2`` and one with ``JOBS=4``), and the cause was
not traced, so smaller differences between runs carry no meaning. In these
runs the detector of the large build grew by 2.4 % and the worst netlist
slack of several unchanged units moved by hundreds of picoseconds.

3. Critical paths
=================

No path fails at 360 MHz by the estimate in either build. The latest
path of the large build has 20.6 ps to spare and that of the small build
21.1 ps. The negative netlist slacks of Section 2 are timed without the
buffers that layout adds, and they are listed by unit at the end of this
section.

The latest path of each build by the estimate is given in the following
table (``make synth``). Synthesis spends any time that a path has to spare
on area, so every path of a build that meets the clock ends up close to
zero slack, and the table shows which kinds of path are the first to miss.

============= ============================================== ================ ==========
Build         Path                                           Unit             Slack (ps)
============= ============================================== ================ ==========
Large         Datapath register into the forward metric of   Detector         +20.6
              window engine 3 (``u_datapath.init_f_q`` to
              ``u_datapath.u_fwd.metric``)
Small         Datapath register into the acquisition         Detector         +21.1
              forward metric of window engine 2
              (``u_datapath.tag_q`` to
              ``u_datapath.u_acq_fwd.metric``)
============= ============================================== ================ ==========

The estimate depends on the size of the whole design. With falling-edge
input registers in the LDPC check memory (Azumaya-RDC Layout Results,
Section 2.5) the large build grew by 111,417 cells and its latest path, from
the scheduler's cancel tag into a window engine's sample memory, missed
the clock by 15 ps, so that change was not kept.

The worst netlist path of each unit is summarized in the following table
(``make synth``), with the slack of the netlist timing. The ten worst
endpoints of every unit, with one path each, are written to
``build/synth-<build>/paths_<instance>.rpt``.

+---------------+-------+------------------------------------+------------------------------------+------------+
| Unit          | Build | Start                              | End                                | Slack (ps) |
+===============+=======+====================================+====================================+============+
| Intake        | Large | ``u_intake/u_fir.hist``            | ``u_intake/u_fir.prod_q``          | +4         |
+---------------+-------+------------------------------------+------------------------------------+------------+
| Intake        | Small | ``u_intake/u_fir.hist``            | ``u_intake/u_fir.prod_q``          | -184       |
+---------------+-------+------------------------------------+------------------------------------+------------+
| Sector buffer | Large | ``u_intake/wr_addr_q``             | Address of a sample bank macro     | -1694      |
|               |       |                                    | (``u_samples``)                    |            |
+---------------+-------+------------------------------------+------------------------------------+------------+
| Sector buffer | Small | ``u_ldpc/u_endpass.issue_col``     | Row register of a Le_det bank      | -1359      |
|               |       |                                    | (``u_led``)                        |            |
+---------------+-------+------------------------------------+------------------------------------+------------+
| Detector      | Large | ``u_slot.f_id`` of engine 13       | ``lel_ptr`` of engine 13           | -769       |
+---------------+-------+------------------------------------+------------------------------------+------------+
| Detector      | Small | ``u_ldpc/u_endpass.count``         | ``lel_pending`` of engine 6        | -692       |
+---------------+-------+------------------------------------+------------------------------------+------------+
| LDPC decoder  | Large | ``u_ldpc/u_cnu.layer_done``        | Row register of a check-store      | -2719      |
|               |       |                                    | macro (``u_cmem``)                 |            |
+---------------+-------+------------------------------------+------------------------------------+------------+
| LDPC decoder  | Small | ``u_ldpc/u_cnu.layer_done``        | Address of a check-store macro     | -2674      |
|               |       |                                    | (``u_cmem``)                       |            |
+---------------+-------+------------------------------------+------------------------------------+------------+
| Scheduler     | Large | ``u_sched/u_table.now_q``          | ``u_sched/u_table.now_q``          | -692       |
+---------------+-------+------------------------------------+------------------------------------+------------+
| Scheduler     | Small | ``u_sched/u_table.now_q``          | ``u_sched/u_table.now_q``          | -735       |
+---------------+-------+------------------------------------+------------------------------------+------------+
| Outer decoder | Large | ``u_outer/u_select.conf_index_q``  | ``u_outer/u_select.k1_check_q``    | -686       |
+---------------+-------+------------------------------------+------------------------------------+------------+
| Outer decoder | Small | ``u_outer/u_select.conf_index_q``  | ``u_outer/u_select.k1_check_q``    | -819       |
+---------------+-------+------------------------------------+------------------------------------+------------+
| Output        | Large | ``u_output/u_sector_beat.beat_q``  | ``u_output/u_llr.lel_used_q``      | +232       |
+---------------+-------+------------------------------------+------------------------------------+------------+
| Output        | Small | ``u_ldpc/u_endpass.count``         | ``u_output/drop_q``                | -56        |
+---------------+-------+------------------------------------+------------------------------------+------------+
| Registers     | Large | ``paddr``                          | ``u_regs/cfg_q``                   | -122       |
+---------------+-------+------------------------------------+------------------------------------+------------+
| Registers     | Small | ``u_sched/events_q``               | ``u_regs/counter_q``               | -541       |
+---------------+-------+------------------------------------+------------------------------------+------------+

The netlist slacks are lower than the estimate because wide nets have no
buffers yet. The worst of them in both builds starts at the layer-done
flag of the LDPC check-node unit, which drives the address and row
registers of every check-store macro, and the sector buffer's worst paths
drive the address or row registers of tens of sample or Le_det macros.
Their logic depth is short, and the buffer trees that layout inserts on
them are part of the estimate.

4. Known issues
===============

The open items of synthesis are listed in the following table.

=============================================== ==================================================
Issue                                           Reason or status
=============================================== ==================================================
Netlist slack negative in both builds           No buffers on wide nets before layout. The
                                                estimate meets the clock. The units laid out so
                                                far meet it at both corners after routing
                                                (Azumaya-RDC Layout Results, Sections 2.2 and
                                                3), several of them on the RTL before the
                                                scheduling rework. The detector and the LDPC
                                                decoder have been laid out only by their parts,
                                                and four LDPC parts fail, so their final slack
                                                is not known.
Layout (``make pnr``) unit by unit              The design is laid out unit by unit, and the
                                                sector buffer as one slice (Azumaya-RDC Layout
                                                Results, Section 2).
Reset timing after placement only               ``rst_n`` is a false path before placement
                                                (Section 1.1). Layout times recovery and removal
                                                from clock tree synthesis on.
Small margin of the estimate                    The latest path has 20.6 ps to spare in the
                                                large build and 21.1 ps in the small one by the
                                                estimate (Section 3), both inside a window
                                                engine of the detector. The window engine met
                                                setup with +471.5 ps at WC in its own layout
                                                (Azumaya-RDC Layout Results, Section 2.2). In
                                                the run before the outer decoder's present
                                                explanation scan the latest paths were in the
                                                LDPC decoder, with 8.3 ps and 3.9 ps. The
                                                estimate moves with the size of the whole
                                                design, so a change elsewhere can take this
                                                margin (Section 3).
Reads that can pass the end of an array         Synthesis warns of 38 such reads in each build
                                                (``make synth``). Section 4.1 lists the arrays
                                                of an earlier listing of 34 with the assertion
                                                that holds each index in range, and names one
                                                read added since, which is held by an
                                                assertion. The other three were not listed.
                                                These assertions run in simulation only.
=============================================== ==================================================

4.1 Index ranges
----------------

Synthesis warns of every array whose depth is no power of two and whose
index has enough bits to pass its end. In the netlist such a read returns
any value, so each index must be held in range by the design. The log of
``make synth`` shows the first 20 of these warnings and counts the rest,
38 in each build. An earlier listing found 34, the same arrays in both
builds, by running the elaboration check of ``make elab`` on each unit
alone, with the macro define of synthesis and empty stand-ins for the
macros. That listing is not a make target, and it was not run on the
present RTL, so the table below may lack the arrays of four further
warnings. One of them is the read of ``handover_q`` in ``azr_lms``, which
is indexed by ``fin_tag_q``. ``a_tags_in_range`` of ``azr_lms`` asserts
that tag below 5 whenever ``fin_valid_q`` is set, and no test was run for
this read for this document.

The outcome for each warned array is given in the following table. Every
index is held by an assertion in the module that reads the array. An
assertion runs in every simulation that contains its module, the unit
tests of that unit and the top-level tests. Where a row names a make
target, that target was run with the assertion in place and passed. The
tests of the other rows were not run for this document. The assertions
check simulation only, so the netlist still holds the warned reads.

+--------------------------------+-------+------------------------+------------------------------------------------+
| Array (module)                 | Depth | Outcome                | How it is checked                              |
+================================+=======+========================+================================================+
| Window buffer words            | 6     | Held by an assertion   | ``a_read_entry`` of ``azr_det_winbuf`` asserts |
| (``sample_mem``,               |       |                        | every read entry below 6.                      |
| ``erased_mem``, ``la_mem``,    |       |                        |                                                |
| ``la_zero``, ``sign_mem`` of   |       |                        |                                                |
| ``azr_det_winbuf``)            |       |                        |                                                |
+--------------------------------+-------+------------------------+------------------------------------------------+
| Ring entry state (``ent_ctx``, | 6     | Held by an assertion   | ``a_ring_index`` of ``azr_det_engine`` asserts |
| ``ent_gen``, ``ent_first``,    |       |                        | ``head``, ``tail`` and ``lel_ptr`` below 6.    |
| ``ent_tag``, ``ent_word`` of   |       |                        |                                                |
| ``azr_det_engine``)            |       |                        |                                                |
+--------------------------------+-------+------------------------+------------------------------------------------+
| Entry ready flags (``ent_ok``  | 6     | Held by an assertion   | ``a_ring_index`` of ``azr_det_slot`` asserts   |
| of ``azr_det_slot``)           |       |                        | ``f_entry`` below 6.                           |
+--------------------------------+-------+------------------------+------------------------------------------------+
| Tile rows of ``azr_ram_2p``    | 1     | Held by an assertion   | ``a_rd_range`` asserts every read address      |
| (``row_data``, forward-metric  |       |                        | below the depth, which lies within one tile,   |
| stores)                        |       |                        | so the row index is 0.                         |
+--------------------------------+-------+------------------------+------------------------------------------------+
| Tile rows of ``azr_ram_sp``    | 1     | Held by an assertion   | ``a_addr_range`` asserts every address below   |
| (``row_data``, sector buffer   |       |                        | the depth, which lies within one tile, so the  |
| and LDPC stores of one tile    |       |                        | row index is 0.                                |
| row)                           |       |                        |                                                |
+--------------------------------+-------+------------------------+------------------------------------------------+
| Result-set state of            | 5     | Held by an assertion   | ``a_tags_in_range`` of ``azr_lms`` asserts the |
| ``azr_lms`` (``active_q``,     |       |                        | allocation, job-done and cancel tags and their |
| ``pend_cancel_q``, ``jobs_q``, |       |                        | registered copies below 5 whenever they index  |
| ``grad_q``, ``head_valid_q``,  |       |                        | the state. Run in ``make                       |
| ``head_mem_q``,                |       |                        | top-vlt-large-hard_easy``.                     |
| ``tail_valid_q``,              |       |                        |                                                |
| ``tail_mem_q``)                |       |                        |                                                |
+--------------------------------+-------+------------------------+------------------------------------------------+
| Dispatch flags (``withdraw``,  | 5     | Held by an assertion   | ``a_job_tag_range`` and                        |
| ``need_cancel_q`` of           |       |                        | ``a_job_done_tag_range`` of                    |
| ``azr_sched_dispatch``)        |       |                        | ``azr_sched_dispatch`` assert both tags below  |
|                                |       |                        | 5.                                             |
+--------------------------------+-------+------------------------+------------------------------------------------+
| Stop-time bounds               | 5     | Held by an assertion   | The index is the count of other sectors ahead  |
| (``in_run_q``,                 |       |                        | of a candidate. ``a_ahead_in_table`` of        |
| ``before_run_q`` of            |       |                        | ``azr_sched_stop`` asserts it below the number |
| ``azr_sched_stop``)            |       |                        | of result sets. Run in ``make                  |
|                                |       |                        | top-sim-large-hard_easy``.                     |
+--------------------------------+-------+------------------------+------------------------------------------------+
| Syndrome-zero flags            | 5     | Held by an assertion   | ``a_handoff_tag`` of ``azr_outer`` asserts the |
| (``syn_zero_q`` of             |       |                        | tag below 5 for every hand-off that is not     |
| ``azr_outer``)                 |       |                        | status-only, and only those read the flags.    |
+--------------------------------+-------+------------------------+------------------------------------------------+
| Candidate table (``table_q``,  | 17    | Held by an assertion   | Reads at 17 or above happen only in clocks     |
| ``live``, ``root_mag_q``,      |       |                        | whose value is dropped. ``a_candidate_rows``   |
| ``member_q`` of                |       |                        | of ``azr_outer_select`` asserts every row      |
| ``azr_outer_select``)          |       |                        | index below 17 in the clocks that use it. Run  |
|                                |       |                        | in ``make test-outer-unit-vlt``.               |
+--------------------------------+-------+------------------------+------------------------------------------------+
| Code tables (``COL_LAYERS``    | 145,  | Held by assertions     | The callers assert the block column below 145  |
| and ``CIRC_SHIFT``, read by    | 580   |                        | where the result is used: ``a_code_columns``   |
| ``circ_row`` and               |       |                        | of ``azr_outer_read`` for every placed word    |
| ``circ_shift`` of              |       |                        | and of ``azr_outer_select`` for every position |
| ``azr_outer_pkg``)             |       |                        | of a live candidate. Run in ``make             |
|                                |       |                        | test-outer-unit-vlt``.                         |
+--------------------------------+-------+------------------------+------------------------------------------------+
| FIFO words (``mem`` of         | 5     | Held by an assertion   | ``a_pointers_in_range`` of ``azr_fifo``        |
| ``azr_fifo``, LLR queue of     |       |                        | asserts both pointers below the depth in every |
| ``azr_output``)                |       |                        | instance. Run in ``make                        |
|                                |       |                        | test-output-vlt-unit``.                        |
+--------------------------------+-------+------------------------+------------------------------------------------+
| End-pass write queue           | 3     | Held by an assertion   | ``a_queue_index`` of ``azr_ldpc_endpass``      |
| (``queue_col``, ``queue_lel``, |       |                        | asserts both pointers below 3. Run in ``make   |
| ``queue_decision`` of          |       |                        | test-ldpc-sim-large``.                         |
| ``azr_ldpc_endpass``)          |       |                        |                                                |
+--------------------------------+-------+------------------------+------------------------------------------------+

The end-pass write queue came later than the listing above, and its read
past the end was found as the one open value of the reference in ``make
equiv-azr_ldpc_endpass``.

Arrays that are sized to the whole range of their index no longer appear
in the log. These are the LDPC schedule and posterior tables, whose
counters and addresses keep range assertions (Azumaya-RDC
Microarchitecture, Section 8.6), and the scheduler's sector table, which is
read through an eight-entry view whose entries 5 to 7 are zero, with its
tags asserted by ``a_tags_in_range`` and ``a_alloc_free_tag`` of
``azr_sched``.
