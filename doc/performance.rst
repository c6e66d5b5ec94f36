.. ============================================================================
.. performance.rst : operating point and sector failure rate
.. ============================================================================

=============================
Azumaya-RDC Performance
=============================

1. Operating point
==================

The block is specified at a user density of 1.75 and with the register
defaults in the following table. They were chosen from the sweep of
Section 5 as the point closest to one at which the common sector converges
in its first global iteration and a hard sector is the exception. The
operating SNR is the SNR at which the fixed-point model with the full
schedule reaches a sector failure rate (SFR) of 1e-2.

============================ ============ =====================================
Setting                      Value        Register
============================ ============ =====================================
User density                 1.75         none, a property of the channel
Metric scale                 4 per nat    ``NP`` weights and offsets
``NORM``                     6 (6/8)      ``LDPC`` [3:0]
``CAP_FIRST``                8            ``LDPC`` [7:4]
``CAP_LATER``                9            ``LDPC`` [11:8]
``GI_LIMIT``                 8            ``LDPC`` [15:12]
``LDPC`` reset value         0x00008986   ``LDPC``
``DET_SCALE``                8 (8/8)      ``SCALE`` [3:0]
``LDPC_SCALE``               8 (8/8)      ``SCALE`` [11:8]
============================ ============ =====================================

The caps rest on the latency runs of Section 4. A first cap of 12 would
let more sectors converge in their first global iteration.

The operating SNR is 14.79 dB, as measured by ``make perf`` on 960 and 384
sectors at the two points that bracket it (Section 6). The premise of the
scheduling targets is not met there. Near the operating SNR the mean sector
needs 2.45 detector passes and 18.8 LDPC iterations against a supply of 2
and 16, only 4 % of sectors converge in their first global iteration, and
20 % fail the limited schedule that a hard sector gets behind an easy one
(Section 5.4). No point of the sweep meets the premise, and this point is
the best that it found within the bounds of Section 4. At 14.85 dB the
demand falls to 1.97 passes and 14.0 iterations per sector, but only 10 %
of sectors converge in their first global iteration. The extrinsic scales,
the first cap, lower densities and check messages kept from run to run
were swept later at 4 units per nat (Section 7), and none of them meets the
premise either.

2. Measurement
==============

The fixed-point model decodes sectors from the 6-bit samples through the
equalizer, the detector and the LDPC decoder of Section 5 of the Interface
Specification, with the block's own arithmetic. A floating-point reference
decodes the same samples with a full-sector log-MAP detector and a layered
sum-product LDPC decoder. Both run the same global-iteration schedule.

A sector fails when any of its 33,024 information bits is wrong after the
last global iteration. The outer BCH decoder is not applied, so the figures
cover the detector and the LDPC decoder. Every block of 16 or 32 sectors is
a new channel instance with its own seed, so its sampling phase, FIR, target
and NP design are fitted afresh, and the sectors of a block are written back
to back. The model is programmed with the designed ``FIR``, ``TARGET`` and
``NP`` values and the ``LDPC`` value of the run.

The SNR at an SFR of 1e-2 is interpolated linearly in log SFR between the
two points that bracket it. A point without failures is taken as half a
failure, so a crossing next to such a point is an upper bound. The other
figures at the crossing are interpolated linearly between the same two
points, and the limited SFR in log.

3. Channel
==========

The channel is the one the top-level testbench uses. It has the following
settings.

======================== ===================================================
Setting                  Value
======================== ===================================================
Transition response      Lorentzian
User density             1.75 (PW50 of 1.98 channel bit periods)
Code rate                32,768 / 37,120
Transition jitter        0.03 channel bit periods rms, Gaussian
Noise                    White Gaussian, added to every sample
SNR                      20 log10(Vp / sigma), Vp the peak of an isolated
                         transition, sigma the noise rms
ADC                      6 bits, 99.9th percentile of the noisy signal at
                         30 LSB
Asperities, drop-outs    None
======================== ===================================================

The channel designs the sampling phase, the FIR taps, the target and the NP
filters, weights and offsets for its own SNR, at the metric scale of the run
(Azumaya-RDC Top-Level Tests, Section 2).

The floating-point reference equalizes with the same FIR taps, without
rounding or clipping. It uses the same target, the NP predictors
a1 / 128 and a2 / 128, and the residual variance of each pattern that the
design measured. Its Jacobian logarithm uses a correction table that is
within 1e-5 of the exact value.

4. Latency bounds on the caps
=============================

The caps are bounded by the latency rules of the Interface Specification,
Section 6.5. This section reckons them with the constants of the table in
its Section 6.4 and gives the measured runs that support the reset caps.
Figures are those of the large build, with the small build's in parentheses, at
the reset ``LATENCY_ALLOW`` of 6,960 clocks (13,920). L_O is the clock in
which the last word of sector O is stored.

4.1 Stop time of an older sector
--------------------------------

A candidate Y sets for an older sector O the stop time T(O, Y) = A_Y -
STOP_BASE - d x OUTER_CLOCKS, with A_Y = L_Y + ``LATENCY_ALLOW``. When full
sectors follow O at line rate, the candidate d sequence numbers younger
than O stores its last word d x SECTOR_BEATS clocks after L_O, so

T(O, Y) = L_O + d x (SECTOR_BEATS - OUTER_CLOCKS) + ``LATENCY_ALLOW`` -
STOP_BASE.

SECTOR_BEATS is larger than OUTER_CLOCKS, so the next sector (d = 1) sets
the earliest stop time, L_O + 9,610 clocks (4,640 - 800 + 6,960 - 1,190)
in the large build and L_O + 20,850 (9,280 - 800 + 13,920 - 1,550) in the
small build. Idle clocks between the sectors move it later. Neither cap
enters T(O, Y), so the stop time bounds the total work of O before its
stop, not either cap. After the stop, O's run ends within RUN_DRAIN, 670
clocks (1,030).

4.2 First cap
-------------

A larger first cap lets more sectors converge in their first global
iteration, but it lengthens the path of every such sector, and Section 6.5
of the specification holds a sector's frame to its deadline A_Y only when
that path fits. The path is the sector's first pass, the first runs of
older sectors ahead of its own, at most YIELD_WAIT for a yielding later
run, its own run at ``CAP_FIRST`` with its end pass, the outer check and
the frame, and a stop time cannot shorten it. The following table gives
the parts that the constants bound at a first cap c, for a sector with no
older first run ahead of its own whose first-pass jobs start when they
become ready, the last of them at L_Y.

=============================================== ================= =================
Step after L_Y                                  Large             Small
=============================================== ================= =================
Last segment job, at most JOB_CLOCKS            1,700             1,700
Wait for a yielding later run, YIELD_WAIT       960               1,610
Own run with its end pass, RUN(c)               290 x c + 380     580 x c + 450
Sector frame, FRAME_CLOCKS                      260               260
Total                                           3,300 + 290 x c   4,020 + 580 x c
``LATENCY_ALLOW`` at reset                      6,960             13,920
=============================================== ================= =================

A converged sector leaves the outer decoder two clocks after its hand-off
(Azumaya-RDC Microarchitecture, Section 6), which the totals leave out. The
total is 6,780 clocks at a first cap of 12 and 7,070 at 13 in the large
build, so the constants allow a first cap of up to 12. In the small build
they allow 17, above the largest value of the field, so the large build
sets the bound. The reckoning leaves out what no constant bounds: the first
runs of older sectors ahead of the sector's own, a wait of the last segment
job for the dispatch, and a wait for the hand-off in sequence order.

The following table gives the worst latency of the sectors that
converged in their first global iteration, from the last sample beat to the
last beat of the sector frame, in the runs of 200 sectors at full line rate
of ``make test-long`` (Azumaya-RDC Top-Level Tests, Section 6), against 1.5
sector times.

========================== ======= ============================ ===========
Run                        Build   Worst latency (clocks)       Target
========================== ======= ============================ ===========
``long200``, 14.79 dB      Large   6,253, one such sector       6,960
``long200_hi``, 14.89 dB   Large   6,806 over 39 such sectors   6,960
``small_long200``,         Small   none such                    13,920
14.79 dB
``small_long200_hi``,      Small   13,405 over 5 such sectors   13,920
14.89 dB
========================== ======= ============================ ===========

At 14.89 dB the worst sector of the large build leaves 154 clocks before
its target, less than one LDPC iteration of 290 to 292 clocks (``make
test-ldpc``), so these runs show no margin for a larger first cap. The
reckoning gives 5,620 clocks after L_Y at a first cap of 8, and L_Y lies
INTAKE_DELAY, at most 39 clocks, after the last sample beat, so the
measured 6,806 clocks exceed it by more than 1,100. Where those clocks go
was not traced. The top-level cases ``line_rate``, ``small_line_rate``,
``stop_pass``, ``stop_run`` and ``dr21`` of ``make test-top`` check at the
reset caps that every first-iteration sector leaves within 1.5 sector times
of its last sample and by A_Y (Azumaya-RDC Top-Level Tests, Section 3). No
top-level case runs a first cap above 8. The reset ``CAP_FIRST`` of 8
rests on these runs.

4.3 Later cap
-------------

A hard sector O followed by an easy sector gets its second global
iteration on the spare engines, and the easy sector is a candidate until
its hand-off. O is stopped within STOP_LAT (24 clocks) after the stop time
of Section 4.1. A second run at a later cap c that takes no more than its
budget RUN(c) therefore ends before the stop time when it starts by L_O +
9,610 - RUN(c), which is L_O + 6,620 at a later cap of 9 and L_O + 5,750 at
12. When that run starts depends on O's first pass, its first run and its
second pass on the spare engines, which no constant bounds, so the
constants do not fix the later cap. The top-level cases ``line_rate``,
``small_line_rate`` and ``stop_hard`` of ``make test-top`` require O to converge or get a second global iteration
with a whole pass and a run, and that run to reach ``CAP_LATER`` unless
the sector behind O converged in its first global iteration, and
``line_rate_pair`` requires it to reach ``CAP_LATER``, converge or yield
when the sector behind O is not a candidate (Azumaya-RDC Top-Level Tests,
Section 3). No run measures whether a second run at ``CAP_LATER`` 9 ends
before the stop time of an easy sector. The later cap of 9 is chosen from
the model, where it lowers the limited SFR against 8 (Section 5.4).

The limited schedule of the sweep models a hard sector behind an easy one
by its first two global iterations, the first at ``CAP_FIRST`` and the
second at ``CAP_LATER``.

5. Operating-point sweep
========================

5.1 Method
----------

One decode with the full schedule gives every figure of a sector. The
limited schedule is the first two global iterations of the same decode, so
a sector fails it when its information bits are wrong after the second
global iteration. All settings at one SNR decode the same sectors. Each
point has up to 480 sectors in blocks of 16 (384 in the register
comparison), and a setting stops at a point after 24 failures, so the sector
counts differ between points. Mean passes and iterations count every
global iteration that the full schedule ran, failed sectors included.

5.2 Density
-----------

The following table gives the figures at the SNR where the full schedule
reaches an SFR of 1e-2, for each density and two ``LDPC`` values at 3 units
per nat. It was measured by ``make perf-sweep-registers``. The sectors are
those of the two points that bracket the crossing.

======= ========== ========= ====== ========== ======== ========== ===========
Density ``LDPC``   SNR (dB)  Passes Iterations First GI Limited    Sectors
                                                        SFR
======= ========== ========= ====== ========== ======== ========== ===========
1.5     0x8886     13.76     2.63   19.8       9 %      1.6e-1     288 + 480
1.5     0x89C6     13.75     2.28   21.8       31 %     1.3e-1     480 + 480
1.75    0x8886     14.82     2.61   19.3       6 %      1.8e-1     480 + 480
1.75    0x89C6     14.81     2.36   22.1       21 %     1.8e-1     480 + 480
2.0     0x8886     16.01     2.95   21.6       1 %      4.3e-1     480 + 480
2.0     0x89C6     16.01     2.82   26.0       4 %      4.3e-1     480 + 480
2.25    0x8886     17.34     2.90   21.0       0 %      4.6e-1     480 + 480
2.25    0x89C6     17.34     2.79   25.4       1 %      4.2e-1     480 + 480
2.5     0x8886     18.79     3.13   22.5       0 %      6.3e-1     240 + 480
2.5     0x89C6     18.80     2.92   26.1       0 %      5.7e-1     480 + 480
======= ========== ========= ====== ========== ======== ========== ===========

The waterfall is steep at every density. At 1.75 the SFR of the full
schedule falls from 1.5e-2 at 14.8 dB to none in 480 sectors at 14.9 dB,
while the mean demand at ``LDPC`` 0x89C6 falls from 2.53 to 1.33 passes and
the share converging in the first global iteration rises from 13 % to 68 %.
The operating SNR therefore lies just where the sectors stop needing later
global iterations, and every figure at the crossing is sensitive to a few
hundredths of a dB. Lower densities give a smaller gap between the full
schedule and the first global iteration, down to 1.75. Density 1.5 is
about equal to 1.75 at ``LDPC`` 0x8886 and slightly better at 0x89C6, by less
than the spread between samples of this size, so the higher density is
kept. At the former density of
2.5 almost no sector converges in its first global iteration at the
crossing, and more than half fail the limited schedule.

The histogram of global iterations at the grid point nearest the crossing
is given in the following table. A sector counts in the column of the global
iteration in which it converged.

======= ========== ====== ==== ==== ==== ==== ==== ==== ==== ==== =======
Density ``LDPC``   SNR    1    2    3    4    5    6    7    8    Never
======= ========== ====== ==== ==== ==== ==== ==== ==== ==== ==== =======
1.5     0x89C6     13.7   42   183  145  50   20   9    7    1    23
1.75    0x8886     14.8   4    241  164  25   20   8    5    4    9
1.75    0x89C6     14.8   64   236  124  18   18   4    8    1    7
2.0     0x89C6     16.0   9    194  182  57   20   5    4    2    7
2.25    0x89C6     17.3   1    184  196  55   14   6    4    1    19
2.5     0x8886     18.8   0    161  217  73   16   4    4    0    5
2.5     0x89C6     18.8   2    179  204  66   18   2    3    1    5
======= ========== ====== ==== ==== ==== ==== ==== ==== ==== ==== =======

5.3 Register defaults
---------------------

The following table compares the register settings at density 1.75 on the
same 384 sectors at each of two SNRs, as measured by ``make
perf-sweep-registers``. Only the setting named differs from the
reference, which is ``LDPC`` 0x89C6 (``CAP_FIRST`` 12) at 4 units per nat.
The SFR of the full schedule at 14.8 dB is 5.2e-3 or less except at 2 units per nat
(2.1e-2), ``NORM`` 5 (1.3e-2) and ``NORM`` 7 (7.1e-2). At 14.85 dB it is zero
except at ``NORM`` 7 (7.8e-3). The table therefore compares the demand and
the limited SFR. ``NORM`` 7 stopped at 14.8 dB after 336 sectors with 24
failures.

======================== ====== ====== ========== ======== ==========
Setting                  SNR    Passes Iterations First GI Limited
                         (dB)                              SFR
======================== ====== ====== ========== ======== ==========
Reference                14.8   2.16   20.2       20 %     2.0e-1
3 units per nat          14.8   2.31   21.8       15 %     2.6e-1
2 units per nat          14.8   2.92   27.4       5 %      5.0e-1
``CAP_FIRST`` 10, 3/nat  14.8   2.39   20.4       7 %      2.5e-1
``NORM`` 5, 3/nat        14.8   2.91   27.6       3 %      5.0e-1
``NORM`` 7, 3/nat        14.8   3.53   32.7       6 %      6.0e-1
Reference                14.85  1.53   14.2       54 %     4.2e-2
3 units per nat          14.85  1.63   15.3       44 %     4.4e-2
2 units per nat          14.85  2.07   19.4       19 %     1.5e-1
``CAP_FIRST`` 10, 3/nat  14.85  1.80   14.9       28 %     4.7e-2
``NORM`` 5, 3/nat        14.85  2.14   20.4       12 %     1.5e-1
``NORM`` 7, 3/nat        14.85  2.05   19.3       27 %     1.8e-1
======================== ====== ====== ========== ======== ==========

``NORM`` 6 is clearly better than 5 or 7. The metric scale matters more
than any cap. The NP weights at this density are small integers, and at 4
units per nat they are a third larger than at 3, so the branch metrics are
resolved more finely, and the extrinsic values are resolved more finely as
well. A ``CAP_FIRST`` of 12 rather than 10 doubles the share of sectors that
converge in their first global iteration at 14.8 dB and raises it by half at
14.85 dB. It also saves passes, at the cost of up to 1.4 more iterations per
sector. A ``CAP_LATER`` of 12 was tried at 3 units per nat in
the density sweep, where it halved the limited SFR at 14.8 dB (1.9e-1
against 3.7e-1), but behind an easy sector a second run at 12 must start
870 clocks earlier than one at 9 to end before the stop time (Section 4.3),
so it is not used.

5.4 Choice
----------

The density of 1.75 gives the smallest demand at the crossing among the
densities swept, together with 1.5, and the higher of the two is kept. The
defaults are those with the smallest demand within the bounds of Section 4.
The following table gives the figures of the chosen point and of two other
first caps on the same 480 sectors per SNR (192 at 14.7 dB), as measured by
``make perf-sweep-registers``.

========== ====== ========== ====== ========== ======== ==========
``LDPC``   SNR    SFR        Passes Iterations First GI Limited
           (dB)                                         SFR
========== ====== ========== ====== ========== ======== ==========
0x8986     14.7   1.4e-1     4.47   37.8       0 %      7.7e-1
0x8986     14.75  4.0e-2     3.07   24.7       0 %      4.6e-1
0x8986     14.8   1.5e-2     2.52   19.6       3 %      2.6e-1
0x8986     14.85  0          1.97   14.0       10 %     3.8e-2
0x8886     14.8   1.9e-2     2.67   19.8       3 %      3.3e-1
0x8886     14.85  0          2.00   14.1       10 %     6.0e-2
0x89C6     14.8   1.3e-2     2.35   22.2       19 %     2.7e-1
0x89C6     14.85  0          1.57   14.7       49 %     3.8e-2
========== ====== ========== ====== ========== ======== ==========

Interpolated at the crossing of this sample (14.81 dB or less), the chosen
point needs 2.45 passes and 18.8 iterations per sector, 4 % of sectors
converge in their first global iteration, and the limited SFR is 2.0e-1. A
``CAP_LATER`` of 9 rather than 8 lowers the limited SFR by about a fifth at
14.8 dB and by a third at 14.85 dB. A ``CAP_FIRST`` of 12 would raise the
share converging in the first global iteration from 3 % to 19 % at 14.8 dB
and from 10 % to 49 % at 14.85 dB, but the latency runs of Section 4.2
show no margin for it. The
histogram of global iterations of the chosen point at 14.8 dB is given in
the following table.

====== ==== ==== ==== ==== ==== ==== ==== ==== =======
SNR    1    2    3    4    5    6    7    8    Never
====== ==== ==== ==== ==== ==== ==== ==== ==== =======
14.8   12   310  112  22   9    3    3    2    7
====== ==== ==== ==== ==== ==== ==== ==== ==== =======

The premise is missed at every point of the sweep. At the crossing the mean
demand exceeds the supply of two passes and 16 iterations per sector, by
about 20 % in both at the chosen point, and almost no sector converges in
its first global iteration. About 0.05 to 0.1 dB above the crossing the
demand is close to or within the supply, because the waterfall of the full
schedule is only about 0.2 dB wide, but even there most sectors need a
second global iteration at a first cap of 8. The figures at the crossing
are sensitive to a few hundredths of a dB and to the sample of channel
instances. At 14.8 dB and 3 units per nat, two samples of 480 and 384
sectors gave an SFR of 1.5e-2 and 5.2e-3.

6. Fixed point against floating point
=====================================

Both models run the chosen schedule of Section 1, which is given in the
following table. A global iteration is a detector pass followed by an LDPC
run, and the detector takes the previous run's extrinsic output as its a
priori input.

============================ ====================== ======================
Quantity                     Fixed point            Floating point
============================ ====================== ======================
Global iterations            Up to 8 (GI_LIMIT)     Up to 8
LDPC iterations per run      Up to 8 in the first   Up to 8 in the first
                             (CAP_FIRST), then 9    then 9
                             (CAP_LATER)
Stop                         Converged run          Zero syndrome
Detector                     Max-log-MAP, windows   Log-MAP, whole sector
LDPC                         Min-sum, NORM 6/8      Sum-product
============================ ====================== ======================

The block grants later global iterations only as its credit pool and stop
times allow, so the figures show what the fixed-point arithmetic reaches
with the full schedule, not what the block delivers at full line rate.

The comparison runs each SNR point on up to 960 sectors in blocks of 32 with
fixed seeds. A model stops at a point once it has 50 failures there, so the
two models can have different sector counts at one point. The SFR in the
following table was measured by ``make perf``.

======== ======== ======== ========== ======== ======== ==========
SNR (dB) Floating point                Fixed point
-------- ---------------------------- ----------------------------
\        Sectors  Failed   SFR        Sectors  Failed   SFR
======== ======== ======== ========== ======== ======== ==========
14.5     96       94       9.8e-1     96       96       1.0
14.6     96       65       6.8e-1     96       77       8.0e-1
14.7     960      47       4.9e-2     384      54       1.4e-1
14.8     960      2        2.1e-3     960      8        8.3e-3
14.9     960      0        0          960      0        0
======== ======== ======== ========== ======== ======== ==========

The crossings and the gap are given in the following table.

============================================ ==========
Figure                                       Value
============================================ ==========
Floating point, SNR at SFR 1e-2              14.75 dB
Fixed point, SNR at SFR 1e-2                 14.79 dB
Gap at SFR 1e-2                              0.04 dB
Requirement                                  0.3 dB or less
============================================ ==========

The requirement is met at the operating point. No fixed-point sector
converged to a wrong codeword with zero BCH syndromes in the comparison.
The run took 467 s on three threads of a shared machine, and it gave the
same figures on the model before the scales were added. An earlier run with
``CAP_FIRST`` 12 gave the same crossings and gap.

7. Demand levers
================

7.1 Method
----------

Four levers on the demand at the crossing were swept at 4 metric units per
nat, each by a set of its own, with the program and the method of Section
5.1. Every set decodes blocks of 16 sectors on three threads with seed 11,
and a setting stops at a point after 24 failures. The SNR of the crossing
and the figures there are interpolated as in Section 2. The histogram is
that of the grid point nearest the crossing. The sets are given in the
following table with the sectors per point and the run time of each on a
shared machine. Every set was run whole by its make target. The run times
were estimated beforehand from the time per sector of runs of 48 sectors
per point.

=========================== ================================= ======= =========
Make target                 Lever                             Sectors Run time
=========================== ================================= ======= =========
``make perf-sweep-scales``  ``DET_SCALE`` and ``LDPC_SCALE``  240     22 min
                            from 4/8 to 8/8
``make perf-sweep-caps``    ``CAP_FIRST`` from 8 to 12 with   480     16 min
                            the later cap that fits
``make perf-sweep-density`` Density 1.0 to 1.75 at two        480     18 min
                            jitter values
``make perf-sweep-carry``   Check messages kept from run to   480     6 min
                            run
=========================== ================================= ======= =========

The register values are the reset values (``LDPC`` 0x00008986, ``SCALE``
0x00000808) except where a table names another. The figures of Sections 5
and 6 were not measured again. ``make perf-sweep-registers`` holds the sets
that gave Section 5. It was not run again after the sweep program gained
the settings of this section, which at their defaults do not change a
decode.

7.2 Extrinsic scales
--------------------

The following table gives the figures at the crossing for each pair of
scales at density 1.75. Every setting ran on the same 240 sectors per
point at 14.7, 14.75, 14.8 and 14.85 dB, or fewer where it stopped. The
crossing lies between 14.8 and 14.85 dB for
every pair, and no setting failed at 14.85 dB, so each SNR is an upper
bound. The last column counts the failures at 14.8 dB.

========= ========== ====== ====== ========== ======== ========== ==========
DET_SCALE LDPC_SCALE SNR    Passes Iterations First GI Limited    Failures
                     (dB)                              SFR
========= ========== ====== ====== ========== ======== ========== ==========
4/8       4/8        14.83  2.94   23.7       4 %      3.0e-01    30 of 192
4/8       5/8        14.83  2.74   21.8       4 %      2.7e-01    19 of 240
4/8       6/8        14.82  2.70   21.4       3 %      2.6e-01    10 of 240
4/8       7/8        14.82  2.62   20.6       3 %      2.4e-01    8 of 240
4/8       8/8        14.82  2.61   20.4       3 %      2.3e-01    6 of 240
5/8       4/8        14.82  2.63   20.7       5 %      2.5e-01    11 of 240
5/8       5/8        14.82  2.56   20.0       4 %      2.1e-01    6 of 240
5/8       6/8        14.82  2.50   19.4       3 %      2.0e-01    5 of 240
5/8       7/8        14.82  2.45   18.9       3 %      1.6e-01    5 of 240
5/8       8/8        14.82  2.42   18.6       3 %      1.3e-01    5 of 240
6/8       4/8        14.82  2.48   19.2       5 %      1.9e-01    8 of 240
6/8       5/8        14.81  2.50   19.4       3 %      2.1e-01    4 of 240
6/8       6/8        14.82  2.40   18.4       4 %      1.3e-01    5 of 240
6/8       7/8        14.81  2.47   19.2       2 %      1.9e-01    3 of 240
6/8       8/8        14.81  2.46   19.0       2 %      1.8e-01    3 of 240
7/8       4/8        14.82  2.47   19.1       4 %      1.8e-01    5 of 240
7/8       5/8        14.81  2.41   18.5       4 %      1.4e-01    4 of 240
7/8       6/8        14.81  2.43   18.8       2 %      1.8e-01    3 of 240
7/8       7/8        14.81  2.37   18.1       4 %      1.4e-01    4 of 240
7/8       8/8        14.81  2.38   18.2       4 %      1.3e-01    4 of 240
8/8       4/8        14.82  2.38   18.2       5 %      1.2e-01    5 of 240
8/8       5/8        14.81  2.34   18.0       4 %      1.2e-01    4 of 240
8/8       6/8        14.81  2.35   17.9       4 %      1.4e-01    4 of 240
8/8       7/8        14.81  2.38   18.2       4 %      1.3e-01    4 of 240
8/8       8/8        14.82  2.37   18.0       5 %      1.5e-01    5 of 240
========= ========== ====== ====== ========== ======== ========== ==========

A ``DET_SCALE`` below 7/8 raises the demand, and more so the lower
``LDPC_SCALE`` is. At a ``DET_SCALE`` of 8/8 every ``LDPC_SCALE`` from 4/8
to 8/8 gives 2.34 to 2.38 passes and 17.9 to 18.2 iterations, which is
within the spread between samples of this size. The same setting gave 2.37
passes and 18.0 iterations here, 2.42 and 18.6 in the caps set and 2.45 and
18.8 in Section 5.4. The limited SFR falls from 1.5e-1 at 8/8 to 1.2e-1 at
an ``LDPC_SCALE`` of 4/8 or 5/8. No pair moves the crossing by more than
the grid resolves, and none brings the common sector into its first global
iteration.

7.3 First cap
-------------

The stop time that an easy sector sets for the hard sector before it does
not depend on the caps (Section 4.1), and the hard sector's second run
starts one iteration later for every step of the first cap that its first
run uses. The set therefore pairs each first cap with a later cap one
lower for each step above 8, so that ``CAP_FIRST`` + ``CAP_LATER`` is 17,
the sum of the reset caps. No top-level case runs a first cap above 8
(Section 4.2), so these figures show what the model reaches, not what the
block delivers at line rate. The following table gives the figures at the
crossing on the same 480 sectors per point at 14.7, 14.75, 14.8, 14.825
and 14.85 dB, or fewer where a setting stopped. Every bracketing point had 480. ``SCALE`` 0x0508 is
``LDPC_SCALE`` 5/8 with ``DET_SCALE`` 8/8. The first row is an upper
bound, and the failures are those of the two points that bracket the
crossing.

=========== =========== ======== ====== ====== ========== ======== ======== ========
CAP_FIRST   CAP_LATER   SCALE    SNR    Passes Iterations First GI Limited  Failures
                                 (dB)                              SFR
=========== =========== ======== ====== ====== ========== ======== ======== ========
8           9           0x0808   14.80  2.42   18.6       3 %      2.1e-1   9 + 0
8           9           0x0508   14.80  2.37   18.2       3 %      1.9e-1   7 + 1
9           8           0x0808   14.81  2.47   19.2       8 %      2.6e-1   8 + 1
9           8           0x0508   14.80  2.48   19.4       8 %      2.6e-1   6 + 1
10          7           0x0808   14.81  2.56   20.0       14 %     3.2e-1   9 + 1
10          7           0x0508   14.81  2.57   20.1       14 %     3.2e-1   8 + 1
11          6           0x0808   14.81  2.87   21.7       19 %     4.2e-1   10 + 1
11          6           0x0508   14.81  2.82   21.3       20 %     3.9e-1   13 + 1
12          5           0x0808   14.83  3.26   22.6       35 %     4.1e-1   5 + 3
12          5           0x0508   14.83  3.24   22.4       36 %     4.0e-1   5 + 4
=========== =========== ======== ====== ====== ========== ======== ======== ========

The histogram of global iterations at unit scales is given in the following
table, at 14.8 dB for the first caps 8 to 11 and at 14.825 dB for 12.

=========== ====== ==== ==== ==== ==== ==== ==== ==== ==== =======
CAP_FIRST   SNR    1    2    3    4    5    6    7    8    Never
=========== ====== ==== ==== ==== ==== ==== ==== ==== ==== =======
8           14.8   10   308  113  31   7    1    0    0    10
9           14.8   35   236  154  31   11   2    1    2    8
10          14.8   56   176  164  44   25   4    1    0    10
11          14.8   74   92   176  72   22   15   3    0    26
12          14.825 162  56   113  53   5    1    0    0    90
=========== ====== ==== ==== ==== ==== ==== ==== ==== ==== =======

A larger first cap raises the share that converges in the first global
iteration from 3 % to 35 %, but the shorter later cap lengthens the tail,
so the mean demand at the crossing grows from 2.42 passes and 18.6
iterations to 3.26 and 22.6. At first caps of 11 and 12, many sectors
never converge within 8 global iterations although their information bits
are right (16 and 85 of 480 at the points above). The sweep counts them as
decoded, and the block would hand them to the outer decoder as
unconverged.

7.4 Density and jitter
----------------------

The channel of Section 3 was run at four densities and at two values of
its jitter parameter, 0.03 and 0.10 channel bit periods rms. The SNR counts
the white noise only, so jitter adds to the noise. By a first-order
estimate from the slope of the transition response, jitter of 0.03 is
about 1 % of the noise power at the crossing and 0.10 about 10 %, at every
density swept. The following table gives the figures at the crossing at
the reset values of ``LDPC`` and ``SCALE``. Each density and jitter ran on
its own grid of nine points 0.05 dB apart (six at 1.75 and 0.03), with 480
sectors per point or fewer where the setting stopped. The bracketing points
had 480 sectors each, except 432 below the crossing at 1.75 and 0.03. The
crossing at 1.0 and 0.03 is an upper bound.

======= ====== ====== ====== ========== ======== ======== ========
Density Jitter SNR    Passes Iterations First GI Limited  Failures
               (dB)                              SFR
======= ====== ====== ====== ========== ======== ======== ========
1.0     0.03   12.00  2.85   22.7       0 %      4.8e-1   5 + 0
1.0     0.10   12.47  2.91   23.4       0 %      4.1e-1   19 + 1
1.25    0.03   12.78  2.62   20.8       3 %      2.9e-1   16 + 2
1.25    0.10   13.28  2.34   18.3       7 %      1.5e-1   16 + 2
1.5     0.03   13.72  2.58   20.5       3 %      2.5e-1   12 + 1
1.5     0.10   14.29  2.26   17.4       8 %      1.3e-1   19 + 4
1.75    0.03   14.78  2.81   22.3       2 %      3.0e-1   26 + 1
1.75    0.10   15.41  2.49   19.4       2 %      2.4e-1   8 + 1
======= ====== ====== ====== ========== ======== ======== ========

The histogram of global iterations at the grid point nearest each crossing
is given in the following table.

======= ====== ====== ==== ==== ==== ==== ==== ==== ==== ==== =======
Density Jitter SNR    1    2    3    4    5    6    7    8    Never
======= ====== ====== ==== ==== ==== ==== ==== ==== ==== ==== =======
1.0     0.03   12.0   0    206  193  52   13   8    2    1    5
1.0     0.10   12.45  0    156  195  56   22   19   7    4    21
1.25    0.03   12.8   22   335  99   13   6    2    0    0    3
1.25    0.10   13.3   54   357  61   2    2    0    2    0    2
1.5     0.03   13.7   4    250  150  38   11   6    4    4    13
1.5     0.10   14.3   42   357  61   12   2    0    2    0    4
1.75    0.03   14.8   13   350  94   14   7    1    0    0    1
1.75    0.10   15.4   7    296  121  30   10   7    1    0    8
======= ====== ====== ==== ==== ==== ==== ==== ==== ==== ==== =======

No density below 1.75 brings the common sector into its first global
iteration. At a jitter of 0.03 the demand at the crossing is 2.6 to 2.9
passes and 20.5 to 22.7 iterations at every density, and 1.0 needs the
most, because its waterfall is the steepest. Its SFR falls from 7.5e-1 at
11.8 dB to none in 480 sectors at 12.05 dB. A jitter of 0.10 moves every
crossing up by 0.47 to 0.63 dB, and from 1.25 to 1.75 the demand there is
lower by about 0.3 passes and 2.5 to 3 iterations, because the waterfall
is wider. The least demand, 2.26 passes and 17.4 iterations at density 1.5
and jitter 0.10, still exceeds the supply. At 1.75 and 0.03 this sample
gave 2.81 passes and 22.3 iterations at 14.78 dB, against 2.42 and 18.6 at
14.80 dB in the caps set, whose grid draws other channel instances. The
spread between samples is therefore as large as the differences between
densities.

7.5 Kept check messages
-----------------------

With kept messages, a later run starts from L = Le_det + Le_ldpc and takes
the previous run's check messages as R_old in its first iteration. The
block does not build this, and the model does it only for the sweep. The
following table gives the figures at the crossing with ``SCALE`` 0x0508 on
the same 480 sectors per point at 14.6 to 14.9 dB in steps of 0.05 dB,
fewer where a setting stopped after 24 failures. The crossing of the first
cap of 12 without kept messages is an upper bound.

=========== =========== ====== ====== ====== ========== ======== ======== ==========
CAP_FIRST   CAP_LATER   Kept   SNR    Passes Iterations First GI Limited  Failures
                               (dB)                              SFR
=========== =========== ====== ====== ====== ========== ======== ======== ==========
8           9           no     14.80  2.46   19.0       3 %      2.4e-1   5 + 1
8           9           yes    14.75  2.80   20.4       0 %      4.3e-1   30 + 4
12          5           no     14.85  2.86   20.3       46 %     3.0e-1   5 + 0
12          5           yes    14.76  3.09   20.6       8 %      6.3e-1   6 + 2
=========== =========== ====== ====== ====== ========== ======== ======== ==========

The sectors below the crossing of the second row were 192, where that
setting stopped at 14.7 dB. Kept messages move the crossing about 0.05 dB
lower at the first cap of 8 and about 0.09 dB lower at 12, and the demand
at their own crossing is higher than without them at theirs. At one SNR
they save work. At 14.8 dB and the first cap of 8 they give 2.32 passes and
15.8 iterations against 2.47 and 19.1 without, and 2 failures in 480
against 5. At the first cap of 12 they give 2.59 passes and 18.0
iterations at 14.8 dB against 5.27 and 33.1 without (on 288 sectors, where
that setting stopped), because a later run of 5 iterations no longer
starts from zero messages.

7.6 Result
----------

No setting of the four sets brings the mean demand at the crossing within
two passes and 16 iterations per sector, and none lets the common sector
converge in its first global iteration. The following table gives the
least demand found for each lever at its crossing, with the setting it
differs from measured in the same set. Every row is at density 1.75 and
jitter 0.03 unless it names another.

================================= ====== ====== ========== ======== =========================
Setting                           SNR    Passes Iterations First GI Make target
                                  (dB)
================================= ====== ====== ========== ======== =========================
Reset values                      14.82  2.37   18.0       5 %      ``perf-sweep-scales``
``LDPC_SCALE`` 5/8                14.81  2.34   18.0       4 %      ``perf-sweep-scales``
Reset values                      14.80  2.42   18.6       3 %      ``perf-sweep-caps``
Reset values                      14.78  2.81   22.3       2 %      ``perf-sweep-density``
Density 1.5                       13.72  2.58   20.5       3 %      ``perf-sweep-density``
Density 1.5, jitter 0.10          14.29  2.26   17.4       8 %      ``perf-sweep-density``
``LDPC_SCALE`` 5/8                14.80  2.46   19.0       3 %      ``perf-sweep-carry``
``LDPC_SCALE`` 5/8, kept messages 14.75  2.80   20.4       0 %      ``perf-sweep-carry``
================================= ====== ====== ========== ======== =========================

The reset values gave 2.37 to 2.81 passes and 18.0 to 22.3 iterations on
the three samples, and ``LDPC_SCALE`` 5/8 gave 2.34 and 2.46 passes on two,
so at this sample size a lever must save more than about 0.4 passes to be
seen. The reset caps give the least demand of the first caps, and a first
cap of 12 buys its 35 % of sectors converging in the first global
iteration with 3.26 passes and 22.6 iterations. A ``DET_SCALE`` of 8/8
with an ``LDPC_SCALE`` from 4/8 to 8/8 gives the least demand of the
scales. Kept check messages bring the iterations at one SNR below 16 (15.8
at 14.8 dB) but not the passes (2.32), and because they also move the
crossing 0.05 dB lower, the demand at their own crossing is higher. About
0.05 dB above each crossing the demand is close to the supply, for example
2.02 passes and 14.6 iterations at 14.85 dB at density 1.75, because the
waterfall is 0.1 to 0.25 dB wide.

8. Running
==========

``make perf-sweep`` builds ``build/perf/azr_sweep`` from ``dv/perf`` and the
model sources and runs the sets of ``SWEEP_NAMES`` one after another on
three threads, by the targets ``make perf-sweep-registers``,
``perf-sweep-scales``, ``perf-sweep-caps``, ``perf-sweep-density`` and
``perf-sweep-carry``. Each set is the list ``SWEEP_SETS_<set>`` of
``dv/tests.mk`` and writes ``build/perf/perf-sweep-<set>.log``. A run prints
a line per setting and SNR, the run time of each point and a crossing line
per setting with the figures of Section 7 and the histogram. It exits
nonzero when a setting of a run without ``check=0`` does not bracket an SFR
of 1e-2. The figures of Section 5 come from the registers set, run one run
at a time, and those of Section 7 from the other four targets. The scales
and caps sets ran on a build of the program that printed SNRs to two
decimals, so 14.825 dB appears there as 14.82. ``make perf-sweep`` itself
has not been run from start to end, which takes about 40 minutes for the
registers set and about an hour for the others.

``make perf`` builds ``build/perf/azr_perf``, runs the comparison of
Section 6 on three threads and writes ``build/perf/perf.log`` in about 10
minutes on a shared machine. It ends with a
``PASS`` or ``FAIL`` line for the gap and exits nonzero on a failure, or when
the sweep does not bracket an SFR of 1e-2 for both models. ``make
perf-quick`` decodes 4 sectors at two SNRs to check that the program runs,
and checks no requirement.

Both programs take ``key=value`` settings. ``azr_perf`` takes ``snr`` (a
comma-separated list), ``sectors``, ``failures``, ``block``, ``threads``,
``seed``, ``ldpc`` (the ``LDPC`` register value), ``scale`` (the
``SCALE`` register value), ``llr_units``, ``density``, ``jitter``,
``models`` (``both``, ``fixed`` or ``float``), ``check`` and ``verbose``.
The floating-point reference applies the scales as the real factors k/8.
Sum-product decoding is not invariant to the scale of its input, so the
comparison of Section 6 is made at 8/8 only.
``azr_sweep`` takes ``density``, ``jitter``, ``llr_units``, ``ldpc``,
``scale``, ``carry`` (1 for kept check messages) and ``snr`` as
comma-separated lists, and ``sectors``, ``failures``, ``block``,
``threads``, ``seed``, ``limited`` and ``check``. It decodes every
combination of the ``ldpc``, ``scale`` and ``carry`` values on the same
sectors.
