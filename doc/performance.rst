.. ============================================================================
.. performance.rst : sector failure rate of the fixed-point decoder
.. ============================================================================

=============================
Azumaya-RDC Performance
=============================

1. Measurement
==============

The fixed-point model decodes sectors from the 6-bit samples through the
equalizer, the detector and the LDPC decoder of Section 5 of the Interface
Specification, with the block's own arithmetic. A floating-point reference decodes
the same samples with a full-sector log-MAP detector and a layered
sum-product LDPC decoder. Both run the same global-iteration schedule, and
the gap between their sector failure rates (SFR) is measured at an SFR of
1e-2. The requirement is a gap of 0.3 dB or less.

A sector fails when any of its 33,024 information bits is wrong after the
last global iteration. The outer BCH decoder is not applied in either
model, so the comparison covers the detector and the LDPC decoder.

2. Channel
==========

The channel is the one the top-level testbench uses. It has the following
settings.

======================== ===================================================
Setting                  Value
======================== ===================================================
Transition response      Lorentzian
User density             2.5 (PW50 of 2.83 channel bit periods)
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
filters, weights and offsets for its own SNR, at 2 metric units per nat
(Azumaya-RDC Top-Level Tests, Section 2). Every block of 32 sectors is a new channel
instance with its own seed, so its design is fitted afresh, and the sectors
of a block are written back to back. The fixed-point model is programmed
with the designed ``FIR``, ``TARGET`` and ``NP`` values and the reset value
of ``LDPC``.

The floating-point reference equalizes with the same FIR taps, without
rounding or clipping. It uses the same target, the NP predictors
a1 / 128 and a2 / 128, and the residual variance of each pattern that the
design measured. Its Jacobian logarithm uses a correction table that is
within 1e-5 of the exact value.

3. Schedule
===========

Both models run the schedule in the following table, which the reset value
of ``LDPC`` (0x00008886) gives. A global iteration is a detector pass
followed by an LDPC run, and the detector takes the previous run's extrinsic
output as its a priori input.

============================ ====================== ======================
Quantity                     Fixed point            Floating point
============================ ====================== ======================
Global iterations            Up to 8 (GI_LIMIT)     Up to 8
LDPC iterations per run      Up to 8 (CAP_FIRST,    Up to 8
                             CAP_LATER)
Stop                         Converged run          Zero syndrome
Detector                     Max-log-MAP, windows   Log-MAP, whole sector
LDPC                         Min-sum, NORM 6/8      Sum-product
============================ ====================== ======================

The block grants later global iterations only as its credit pool and
latency guard allow (Interface Specification, Section 6.4), which at full
line rate is far fewer than eight. The figures below show what the
fixed-point arithmetic reaches with the full schedule, not what the block
delivers at full line rate.

4. Results
==========

The sweep runs each SNR point on up to 3,000 sectors with fixed seeds. A
model stops at a point once it has 50 failures there, so the two models can
have different sector counts at one point. The SFR in the following table
was measured by ``make perf``.

======== ======== ======== ========== ======== ======== ==========
SNR (dB) Floating point                Fixed point
-------- ---------------------------- ----------------------------
\        Sectors  Failed   SFR        Sectors  Failed   SFR
======== ======== ======== ========== ======== ======== ==========
18.6     384      51       1.3e-1     128      87       6.8e-1
18.7     1,728    53       3.1e-2     128      54       4.2e-1
18.8     3,000    7        2.3e-3     1,216    53       4.4e-2
18.9     3,000    0        < 3.3e-4   3,000    9        3.0e-3
19.0     3,000    0        < 3.3e-4   3,000    0        < 3.3e-4
======== ======== ======== ========== ======== ======== ==========

The SNR at an SFR of 1e-2 is interpolated linearly in log SFR between the
two points that bracket it.

============================================ ==========
Figure                                       Value
============================================ ==========
Floating point, SNR at SFR 1e-2              18.74 dB
Fixed point, SNR at SFR 1e-2                 18.86 dB
Gap at SFR 1e-2                              0.11 dB
Requirement                                  0.3 dB or less
============================================ ==========

The requirement is met. The fixed-point model reaches an SFR of 1e-2 at
18.86 dB, which is the operating SNR of the channel above for tests that
run at that rate. No fixed-point sector converged to a wrong codeword with
zero BCH syndromes in the sweep.

The sampling phase, FIR, target and NP design vary from one channel
instance to the next, and the SFR at one SNR varies with them by more than
the binomial spread of a few hundred sectors. A run of a few hundred
sectors, or of one channel instance, as in a top-level test, can therefore
land well away from this table at the same SNR.

5. Register defaults
====================

The fixed-point SFR depends on two register choices that the channel's
design leaves open: ``NORM`` and the metric scale, in units per nat, at
which the NP weights and offsets are programmed. The following table gives
the fixed-point SFR at 18.75 dB for each setting, on the same 960 sectors
(30 channel instances), as measured by ``make perf-registers``. Only the
setting named differs from the defaults above.

======================== ======== ========== ======================
Setting                  Failed   SFR        Mean global iterations
======================== ======== ========== ======================
Defaults (NORM 6, 2/nat) 80       8.3e-2     4.41
NORM 5                   77       8.0e-2     4.65
NORM 7                   201      2.1e-1     5.27
1.5 units per nat        170      1.8e-1     5.28
3 units per nat          43       4.5e-2     3.89
4 units per nat          41       4.3e-2     3.83
======================== ======== ========== ======================

``NORM`` 6 is as good as 5 and better than 7. Programming the NP weights
and offsets at 3 or 4 units per nat roughly halves the SFR and saves about
half a global iteration per sector against 2 units per nat, which the
figures in Section 4 use. The likely cause is the resolution of the
extrinsic values, which is half a nat at 2 units per nat. The gap in
Section 4 was measured at 2 units per nat only.

6. Running
==========

``make perf`` builds ``build/perf/azr_perf`` from ``dv/perf`` and the model
sources, runs the sweep above on two threads and writes
``build/perf/perf.log``. It took 2,310 s on a shared machine. It ends with a
``PASS`` or ``FAIL`` line for the gap and exits nonzero on a failure, or when
the sweep does not bracket an SFR of 1e-2 for both models. ``make
perf-quick`` decodes 4 sectors at two SNRs to check that the program runs,
and checks no requirement. ``make perf-registers`` runs the comparison of
Section 5 in about 10 minutes.

The program takes ``key=value`` settings: ``snr`` (a comma-separated list),
``sectors``, ``failures``, ``block``, ``threads``, ``seed``, ``ldpc`` (the
``LDPC`` register value), ``llr_units``, ``density``, ``jitter``, ``models``
(``both``, ``fixed`` or ``float``), ``check`` and ``verbose`` (a line per
block with its design and failures).
