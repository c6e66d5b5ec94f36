.. ============================================================================
.. interface.rst : Azumaya-RDC interface specification
.. ============================================================================

===================================
Azumaya-RDC Interface Specification
===================================

1. Design
=========

Azumaya-RDC decodes 4 KiB hard-disk sectors. It takes 6-bit ADC samples,
equalizes them, buffers whole sectors, and decodes each sector by alternating
a 16-state pattern-dependent noise-predictive max-log-MAP detector with a
layered min-sum LDPC decoder. A double-error-correcting BCH code over
GF(2^16) protects the information word. Decoded sectors leave on a 128-bit
AXI4-Stream in the order in which they arrived. An APB4 slave holds the
configuration, status, counters and the interrupt.

The block has one clock ``clk`` and one active-low asynchronous reset
``rst_n``. Everything in this document is defined on ``clk``.

1.1 Builds
----------

One package parameter selects the build. The two builds differ as shown in
the following table and are otherwise identical, so every result in this
document holds for both.

============================== =========== ===========
Quantity                       Large       Small
============================== =========== ===========
Samples per clock (P)          8           4
Window engines (E)             16          8
LDPC circulants per clock      2           1
Sector time, full line rate    4,640 clk   9,280 clk
Latency allowance default      6,960 clk   13,920 clk
============================== =========== ===========

1.2 Operating point
-------------------

The block is specified for a Lorentzian read channel at a user density of
1.75, with branch metrics programmed at 4 units per nat. The reset values of
``LDPC`` and ``ADAPT`` (Section 7) are chosen for that point, at which the
fixed-point decoder reaches a sector failure rate of 1e-2 at about 14.8 dB
with the full schedule (Azumaya-RDC Performance, Section 1).

2. Ports
========

The top level ``azr_top`` has the ports listed in the following table.

=================== ===== ======= ==============================================
Port                Dir   Width   Description
=================== ===== ======= ==============================================
clk                 in    1       Clock, 360 MHz
rst_n               in    1       Reset, active low, asynchronous assertion,
                                  deassertion synchronous to ``clk``
adc_valid           in    1       A beat of P samples is present
adc_start           in    1       Lane 0 of this beat is sample 0 of a sector
adc_data            in    6P      Lane i in bits [6i+5:6i], two's complement,
                                  lane 0 is the earliest sample
m_axis_tvalid       out   1       AXI4-Stream valid
m_axis_tready       in    1       AXI4-Stream ready
m_axis_tdata        out   128     AXI4-Stream data
m_axis_tlast        out   1       Last beat of a frame
m_axis_tuser        out   1       Status beat or LLR header beat
m_axis_tdest        out   1       0 sector frame, 1 LLR frame
paddr               in    12      APB address, byte address of a 32-bit word
psel                in    1       APB select
penable             in    1       APB enable
pwrite              in    1       APB write
pwdata              in    32      APB write data
pstrb               in    4       Ignored, every write covers the whole word
pprot               in    3       Ignored
prdata              out   32      APB read data
pready              out   1       APB ready
pslverr             out   1       APB error
irq                 out   1       Interrupt, level, active high
=================== ===== ======= ==============================================

3. Sample input
===============

3.1 Stream
----------

The sample input has no backpressure. A beat with ``adc_valid`` high carries
P samples, and a clock with ``adc_valid`` low carries none. Samples are
numbered in stream order, and the index advances only on valid beats.
Every sample feeds the equalizer, including samples outside sectors and
samples that arrive while the block is disabled.

``adc_start`` is sampled only with ``adc_valid``. When it is high, the
sample on lane 0 of that beat is sample 0 of a new sector. A sector is
37,120 samples long (4,640 beats large, 9,280 beats small). Samples after
the end of a sector and before the next marker belong to no sector and are
not stored.

A marker is accepted only while ``CTRL.ENABLE`` is set. ENABLE is judged in
the clock of the marker's beat, with its value before any write that
completes in that clock. A marker that is not accepted has no effect. A
sector being received continues to its end, and when none is, the samples
after the marker belong to no sector.

3.2 Truncation
--------------

A marker accepted before the current sector has received 37,120 samples
ends that sector as truncated and starts a new one at once. The truncated
sector leaves as a status-only frame with reason truncated (Section 6).

4. Output stream
================

4.1 Frames
----------

Every accepted sector produces exactly one sector frame on TDEST 0, unless
a reset discards it or it is lost from a full status queue (Section 6.3).
Sector frames leave in sequence order, and only the number of a lost
sector is skipped.
A sector frame is one of the following.

* A full frame of 260 beats. Beat 0 is the status beat (TUSER 1) of
  Section 4.2. Beat 1 is the schedule beat (TUSER 1) of Section 4.3. Beats
  2 to 259 carry the 33,024 information bits (TUSER 0). Information bit j
  is in beat 2 + j / 128, bit j mod 128 of TDATA. TLAST is set on beat 259.
  TUSER is set on both the status and the schedule beat, so the status beat
  is told apart by its place as the first beat of the frame.
* A status-only frame of one beat, the status beat, with TUSER and TLAST
  set. Truncated and overrun sectors leave this way.

A failed sector also produces an LLR frame on TDEST 1 when ``CTRL.LLR_MODE``
is 1, and every sector with a full frame produces one when it is 2. An LLR
frame has 2,065 beats. Beat 0 is the header (TUSER 1) with the sequence
number in TDATA[11:0] and zeros above. Beat 1 + b carries the reported LLRs
of information bits 16b to 16b + 15, bit 16b + i in TDATA[8i+7:8i], as
two's complement. TLAST is set on beat 2,064.

LLR frames leave in sequence order among themselves. The LLR frame of a
sector starts after the last beat of its own sector frame, and it may
follow the sector frames of later sectors.

Sector frames and LLR frames are interleaved beat by beat, as AXI4-Stream
allows for transfers with different TDEST values. At every beat boundary a
beat of a sector frame that is ready goes first, also in the middle of an
LLR frame, and the LLR frame continues when no beat of a sector frame is
waiting. Frames of one TDEST are never interleaved with each other, so the
beats of a frame are consecutive among the beats of its own TDEST. A
failed sector's LLRs therefore never delay the sector frames behind it.

The stream follows AXI4-Stream rules. Once TVALID is high, TDATA, TLAST,
TUSER and TDEST hold until the beat is taken with TREADY. TREADY may stay
low for any time. Backpressure never stalls sample input.

4.2 Status beat
---------------

The status beat carries the fields in the following table. Bit 0 is the
least significant bit of TDATA.

=========== ====== ==========================================================
Bits        Name   Meaning
=========== ====== ==========================================================
[11:0]      SEQ    Sequence number, 0 for the first sector after reset,
                   then one more per accepted marker, modulo 4,096
[13:12]     OUT    0 clean, 1 corrected by BCH, 2 failed, 3 status only
[16:14]     RSN    0 none, 1 global iteration limit, 2 credit,
                   3 latency, 4 buffer full, 5 truncated,
                   6 overrun, 7 wrong codeword
[18:17]     BCH    0 not run, 1 syndrome zero, 2 corrected,
                   3 uncorrectable
[22:19]     GI     Detector passes begun, 0 to 8, a pass cut by a stop
                   time included
[54:23]     ITERS  LDPC iterations of global iteration g in bits
                   [23+4g+3:23+4g], 0 when that global iteration had no
                   LDPC run
[102:55]    CORR   Three corrected positions, 16 bits each from bit 55,
                   0xFFFF where unused
[114:103]   ERASED Erased samples of the sector, saturating at 4,095
[115]       LMSV   An equalizer update has been applied since reset
[127:116]   LMSSRC Sequence number of the sector whose update was applied last
=========== ====== ==========================================================

The outcome and reason combine as follows. A sector that converged in its
last LDPC run with both BCH syndromes zero is clean (OUT 0, RSN 0, BCH 1).
One that converged with a nonzero syndrome failed as a wrong codeword
(OUT 2, RSN 7, BCH 0) and is not corrected. A sector that did not converge
carries the reason it stopped iterating (RSN 1 to 4) and the outer decoder's
result (OUT 1 with BCH 1 or 2, or OUT 2 with BCH 3, Section 5.7). A
status-only frame has OUT 3 and RSN 5 or 6.

4.3 Schedule beat
-----------------

The schedule beat carries the fields in the following table.

=========== ======== ========================================================
Bits        Name     Meaning
=========== ======== ========================================================
[31:0]      SEGMASK  Bit j set when segment j (Section 5.2) of the sector's
                     last detector pass completed
[63:32]     STOPCLK  Clock at which the sector was stopped (Section 6.5),
                     0 when it was not stopped
[95:64]     RUN0CLK  Clock at which the sector's first LDPC run ended
                     (``run_done``), 0 when it had no run
[127:96]    RETCLK   Clock at which the sector was retired (Section 6.3),
                     the marker clock for a sector retired by the
                     buffer rules of a marker (Section 6.6)
=========== ======== ========================================================

SEGMASK is 0xFFFFFFFF unless the last pass was cut (Section 6). The clock
fields count rising edges of ``clk`` modulo 2^32. Clock 1 is the first
rising edge at which ``rst_n`` is high, and an event is in clock c when the
register that records it is written at edge c. A beat on the ports is in
the clock of the edge that transfers it. The status and schedule beats
together let the sector's values be replayed. For g from 0 to GI - 1 the detector pass g runs, the last
one only over the segments in SEGMASK while every other segment keeps the
Le_det of the pass before, and then, when ITERS[g] is nonzero, an LDPC run
with ITERS[g] as its cap.

4.4 Information word
--------------------

The 33,024 information bits are 32,768 user data bits (positions 0 to
32,767), 224 metadata bits (32,768 to 32,991) and 32 BCH parity bits
(32,992 to 33,023). They are LDPC codeword positions 0 to 33,023. LDPC
parity occupies positions 33,024 to 37,119. Codeword position n is sample n
of the sector.

5. Processing
=============

This section defines every value the block computes, as integer arithmetic.
Intermediate values are exact unless a saturation or clamp is stated.
``a >>> s`` is an arithmetic right shift (floor division by 2^s).
``sat(x, m)`` limits x to [-m, m]. A bit b maps to the symbol a = 2b - 1,
so bit 1 is +1. A log-likelihood ratio is positive when bit 0 is more
likely, and the hard decision of an LLR is its sign bit (1 when negative,
0 when zero or positive).

5.1 Equalizer
-------------

The equalizer is a 10-tap FIR over the sample stream. For stream sample n
with raw value x_n (6-bit signed), the equalized sample is

``y_n = max(-127, min(127, (sum_{i=0..9} h_i * x_{n-i} + 32) >>> 6))``

where h_i is the working tap i (8-bit signed). Samples before the first one
after reset are zero. Sector position k holds y and the sign of x of the
stream sample with index k after the sector's sample 0, and that sample's
erasure flag (Section 5.8).

The working taps are loaded from ``FIR_TAP`` at reset and whenever
``CTRL.ENABLE`` is set from 0 to 1. Adaptation (Section 5.9) changes them
afterwards, and ``FIR0`` to ``FIR2`` keep reading the programmed values.

5.2 Detector
------------

**Scales.** ``SCALE`` holds two fields, DET_SCALE and LDPC_SCALE. A field
value k from 1 to 8 is the factor k/8, and 0 and values above 8 act as 8.
In the formulas of this section DET_SCALE and LDPC_SCALE stand for the
integers 1 to 8 taken this way. At the reset value both are 8, and La_k and
Le_det_k below are then the unscaled values.

**Trellis.** The state after position k is (b_k, b_{k-1}, b_{k-2}, b_{k-3})
with index 8 b_k + 4 b_{k-1} + 2 b_{k-2} + b_{k-3}. A branch at position k
goes from the state after k-1 with new bit b_k, so it spans the five bits
b_k to b_{k-4}. Its pattern is p = 4 b_k + 2 b_{k-1} + b_{k-2}.

**Ideal values.** With target g0, g1, g2 (``TARGET``, 8-bit signed),
s(u, v, w) = g0 a_u + g1 a_v + g2 a_w for three bits u, v, w (newest first).
For a branch with pattern p and NP coefficients a1_p, a2_p (8-bit signed,
``NP[p]``), the ideal value is

``c = s_k - ((a1_p * s_{k-1} + a2_p * s_{k-2} + 64) >>> 7)``

with s_k = s(b_k, b_{k-1}, b_{k-2}), s_{k-1} = s(b_{k-1}, b_{k-2}, b_{k-3})
and s_{k-2} = s(b_{k-2}, b_{k-3}, b_{k-4}).

**Branch metric.** The filtered sample of pattern p at position k is

``z_p = y_k - ((a1_p * y_{k-1} + a2_p * y_{k-2} + 64) >>> 7)``

where y at a position before 0 is 0. With e = min(\|z_p - c\|, 255), weight
w_p and offset d_p (8-bit unsigned, ``NP[p]``), the channel term is

``gamma_ch = min(((w_p * e * e) >> 10) + d_p, 1023)``

and 0 at an erased position. The a priori value of position k is

``La_k = (LDPC_SCALE * Le_ldpc_k + 4) >>> 3``

where Le_ldpc_k is the stored Le_ldpc value of position k (Section 5.4),
taken as 0 on a sector's first pass. The a priori term is max(La_k, 0) for
b_k = 1 and max(-La_k, 0) for b_k = 0, and the branch metric gamma is the
sum of the channel term and the a priori term. Every La_k in this section
is this scaled value.

**Recursions.** Metrics are costs, and the smaller wins. The forward metric
alpha_k(s) belongs to the state before position k:

``alpha_{k+1}(t) = min over branches s->t of (alpha_k(s) + gamma_k(s,t)) - alpha_k(0)``

The backward metric beta_k(s) also belongs to the state before position k:

``beta_k(s) = min over branches s->t of (gamma_k(s,t) + beta_{k+1}(t)) - beta_{k+1}(0)``

Subtracting state 0's metric keeps every metric in [-4,600, 5,750], so any
width that holds this range gives the same results.

**Segments and windows.** A sector is split into 32 segments that start on
64-position boundaries. Segments 0 to 27 are 1,152 positions long and
segments 28 to 31 are 1,216, so segment j starts at 1,152 j for j < 28 and
at 32,256 + 1,216 (j - 28) otherwise. For a segment starting at S, alpha is
0 for every state at position S - 32, and the forward recursion runs from
there through the segment. At S = 0 it starts at position 0 with all zeros.
The segment is divided into windows of 64 positions from its start. For a
window [a, a + 64), beta is 0 for every state at position
e = min(a + 96, 37,120), and the backward recursion runs from e - 1 down to
a. The acquisition positions before S and after a + 64 use their own samples
and a priori values.

**Extrinsic output.** For position k, M_b is the least
alpha_k(s) + gamma_k(s,t) + beta_{k+1}(t) over the 16 branches with
b_k = b. Then APP = M_1 - M_0 and

``Le_det_k = sat((DET_SCALE * (APP - La_k) + 4) >>> 3, 63)``

which is forced to 0 at an erased position. The scales apply only inside
the detector. The LDPC decoder takes Le_det_k as written, stores Le_ldpc
unscaled, and the reported LLR of Section 5.6 adds the two as stored.

5.3 LDPC code
-------------

The parity-check matrix has 16 block rows (layers) and 145 block columns of
256 x 256 circulant permutation matrices. Block (r, c) with shift s has a
one in row 256 r + i and column 256 c + ((i + s) mod 256) for i = 0 to 255.
The circulants, their shifts and the order of layers and of the circulants
within each layer are the constant tables of ``azr_ldpc_code_pkg``. Every
block column has four circulants, and no block column appears in two
consecutive layers, counting layer 15 and layer 0 as consecutive. The rank
of H is 4,095. The LDPC encoder sets parity position ``FREE_PARITY_POS`` of
that package to zero and solves the other 4,095 parity bits.

5.4 LDPC decoding
-----------------

A run decodes one sector from its channel values lambda_v = Le_det_v. Each
iteration visits the layers in table order. For each of the layer's 256
checks and each circulant of the layer in table order, with v the column of
that check in the circulant:

#. L_read is lambda_v if this is the run's first read of v, else L_v.
#. R_old is 0 in the run's first iteration, else the check's message to v
   from the previous iteration.
#. Q_v = L_read - R_old and Qs_v = sat(Q_v, 31).

For each check, P is the XOR of the sign bits of Qs over its columns, m1 and
m2 are the smallest and second smallest \|Qs\| (m2 = m1 when the smallest
occurs twice), and i1 is the first column in table order with \|Qs\| = m1.
The new message to column v has magnitude
min(31, ((v = i1 ? m2 : m1) * ``NORM``) >> 3) and a sign bit equal to P XOR
the sign bit of Qs_v. Then
L_v = sat(Q_v + R_new, 511). The result is that of visiting layers one
after another, whatever the decoder's pipeline.

A check is satisfied in an iteration when the XOR of the hard decisions of
its L_read values is 0. An iteration is clean when every check is satisfied
and no update in it changed the hard decision of L_v from its L_read. The
run stops after a clean iteration or after ``cap`` iterations, whichever is
first (a cap of 0 acts as 1), and reports the iterations done and whether
the last one was clean (converged). When ``NO_EARLY_STOP`` is set, a run
always does ``cap`` iterations and reports converged when its last iteration
was clean.

The end pass follows. For every position v it writes
Le_ldpc_v = sat(L_v - lambda_v, 127), and for every information position the
hard decision of L_v.

5.5 BCH code
------------

GF(2^16) is built on the primitive polynomial x^16 + x^12 + x^3 + x + 1
with alpha = x. Information position j corresponds to alpha^(33,023 - j).
The generator polynomial is m1(x) m3(x), the product of the minimal
polynomials of alpha and alpha^3, of degree 32.

The stored word is a fixed coset of the code. The encoder takes the 32,992
user and metadata bits as the coefficients of x^33,023 down to x^32, places
the remainder of that polynomial modulo the generator at positions 32,992 to
33,023 (x^31 down to x^0), and then inverts the parity bits where the coset
constant 0x9E3779B9 has a one. Bit i of the constant applies to x^i, which is
information position 33,023 - i.

The syndromes of a word with hard decisions d_j are those of the word minus
the coset constant:

``s1 = C1 + sum of alpha^(33,023 - j) over d_j = 1``, and
``s3 = C3 + sum of alpha^(3 (33,023 - j)) over d_j = 1``,

where C1 = 0x1A43 and C3 = 0x2E4B are the syndromes of the coset constant
(the sums of alpha^i and alpha^(3i) over the ones of bit i). Field elements
are written as polynomials in alpha, bit k holding the coefficient of
alpha^k. A correctly encoded word therefore has s1 = s3 = 0, and the all-zero
word has s1 = C1 and s3 = C3. Every syndrome that the block uses or reports
is defined this way, at the end pass and in the outer decoder alike.

5.6 Reported LLR
----------------

The reported LLR of position v is sat(Le_det_v + Le_ldpc_v, 127). Le_ldpc_v
is that of the sector's last completed end pass, and it is 0 when no end pass
of the sector has completed. Such a sector's data beats are therefore the
hard decisions of Le_det, and its LLR frame carries Le_det alone. The hard
decisions of a converged sector's frame are those of its last end pass.
Those of an unconverged sector are the hard decisions of its reported LLRs,
with the outer decoder's corrections applied.

5.7 Outer decoding
------------------

A converged sector is not decoded further. Its syndromes come from its last
end pass, and a nonzero syndrome fails it as a wrong codeword (OUT 2, RSN 7,
BCH 0). A fully erased or signal-free sector converges to the all-zero word
and fails in this way.

For an unconverged sector the outer decoder reads the reported LLRs r_v of
all 37,120 positions (Section 5.6) and forms the hard decisions d_v. It
computes s1 and s3 over the information positions (Section 5.5) and the set
U of LDPC checks that d does not satisfy. The reliability of an information
position is \|r_v\|. The list holds the 16 information positions of least
reliability, ordered by reliability and then by position, so ties go to the
lower position. Positions and field elements correspond as in Section 5.5,
so the position of a nonzero element x is 33,023 - log(x), which is in
range when log(x) is at most 33,023. Tr is the absolute trace of GF(2^16).

Candidates are sets of one to three information positions, collected as
follows.

#. With s1 = s3 = 0 the empty set is the only candidate.
#. With s1 nonzero, s3 = s1^3 and pos(s1) in range, the set {pos(s1)} is the
   only candidate and no trial is run. When pos(s1) is out of range, the
   trials below are run.
#. Otherwise, with s1 nonzero and c = (s3 + s1^3) / s1^3, if Tr(c) = 0 the
   two roots s1 y and s1 (y + 1) of y^2 + y = c give the pair candidate.
#. Then each list entry x in list order is a trial, with s1' = s1 + x and
   s3' = s3 + x^3. With s1' nonzero and s3' = s1'^3, the trial gives
   {x, pos(s1')}. With s1' nonzero, s3' different from s1'^3 and
   c' = (s3' + s1'^3) / s1'^3 of trace 0, it gives {x} and the two roots
   of the quadratic as above.

A candidate is dropped when a position is out of range, two of its
positions are equal, or a root is zero. The score of a candidate is the
sum of \|r_v\| over its positions, plus ``BCH_BIAS`` for a candidate of three
positions. Candidates are ranked by score, then the pair (and the empty or
single candidate) ahead of trials, then trials in list order.

The unsatisfied count of a candidate is the number of LDPC checks that d
with the candidate's positions flipped leaves unsatisfied. It equals \|U\|
plus a term for every check that an odd number of the candidate's
positions touch, which is +1 when the check is not in U and -1 when it is.
A position is supported when at least three of its four checks are in U. A
candidate passes the LDPC test when it zeroes both BCH syndromes and either
its unsatisfied count is at most ``CHECK_LIMIT``, or every one of its
positions is supported and its unsatisfied count is at most SUPPORT_LIMIT
(24).

The left set R of the closed-form candidate is the set of checks that d
with its positions flipped leaves unsatisfied. The explanation takes R
through three passes over the 16 parity block columns, each pass in the
order 129, 136, 142, 130, 137, 133, 140, 143, 131, 139, 135, 144, 132,
141, 134, 138 (no two neighbours in this order, the last and the first
included, have a block row in common). At each block column, every parity
position of the column with at least two of its four checks in R is
flipped: its four checks are toggled in R. Positions of one block column
share no check, so they are flipped together, and the next block column
sees R after those flips. The closed-form candidate is explained when R is
empty after the three passes. An empty left set is explained. An explained
closed form passes the LDPC test.

An explained closed form is applied whatever its rank. Otherwise, in rank
order, the first candidate that passes the LDPC test is applied. When none
passes, the closed-form candidate (empty, single or pair) is applied if
there is one. The sector then leaves with OUT 1 and BCH 2 (BCH 1
for the empty candidate), and its corrected positions in CORR in ascending
order. When nothing is applied, it leaves as failed with OUT 2 and BCH 3,
uncorrected.

The closed form is the only pattern of weight two or less with the word's
syndromes. Wrong LDPC parity bits are not covered by the BCH code and keep
their checks unsatisfied whatever candidate is applied, so the closed form
does not need the LDPC test, and it is applied however many parity bits are
wrong unless it is not explained and a trial passes the test.

A right closed form leaves exactly the checks of the wrong parity bits. A
wrong parity bit with two or more of its checks in R is flipped when the
explanation reaches its block column, and its flip puts back into R the
checks that it shares with other wrong bits, so a wrong bit whose checks are
cancelled by further wrong bits is flipped in a later column or pass. When R
ends empty, it is exactly the set of checks of the parity positions flipped
an odd number of times, so the closed form and those positions account for
every unsatisfied check, and a trial whose positions are supported only by
the checks of wrong parity bits cannot displace it. Three passes do not
empty R for every arrangement of wrong parity bits, and a right closed form
that stays unexplained can still be displaced by a trial that passes the
test. A flip never enlarges R, and a block column flips at most half of R,
so the passes flip at most 24 \|R\| positions.

A wrong closed form of a weight-three pattern also leaves the checks of the
wrong information bits. The passes empty such an R only when the five wrong
information bits, the wrong parity bits and the flipped positions together
form an LDPC codeword. Short of such a codeword the closed form is not
explained, and it is set aside when the right trial passes the test, even
when it ranks first. An unconverged sector with many wrong information bits,
in which no trial passes, is delivered with OUT 1 when its syndromes happen
to be those of an in-range pattern of weight two or less.

5.8 Erasure detection
---------------------

The erasure detector runs on the raw sample stream across sector boundaries.
With m_n the sum of x over samples n - 15 to n and a_n the sum of \|x\| over
the same samples (samples before the first one after reset count as 0),
sample n is flagged when

* ``TA_THRESHOLD`` is nonzero and \|m_n\| >= 4 ``TA_THRESHOLD`` (thermal
  asperity), or
* ``DROPOUT_THRESHOLD`` is nonzero and a_n < 4 ``DROPOUT_THRESHOLD``
  (drop-out).

Sample n is erased when any sample from n - ``GUARD_AFTER`` to n +
``GUARD_BEFORE`` is flagged. Samples are flagged as they arrive, so the
erasure flags of the first 16 + 2 x 255 samples after a write to ``ERASURE``
are not defined. The erasure flag travels with the sample into the sample
array. ERASED in the status beat counts the erased positions of the sector.
The detector treats an erased position as Section 5.2 states.

A sample is stored once the ``GUARD_BEFORE`` samples that follow it have
arrived, so the last samples of a sector wait for that many further samples
of the stream. While an accepted marker waits in this way, the block is not
idle (``STATUS.IDLE`` is clear).

5.9 Equalizer adaptation
------------------------

The equalizer adapts by block sign-sign LMS toward the target. On a sector's
first detector pass, with d_k the hard decision of Le_det at position k
(a_k = 2 d_k - 1) and sg(v) = -1 for v < 0 and +1 otherwise, the error is

``e_k = y_k - (g0 a_k + g1 a_{k-1} + g2 a_{k-2})``

and the gradient of tap i is

``G_i = sum over k = 9 .. 37,119 of sg(e_k) * sg(x_{k-i})``

where x_{k-i} is the raw sample of position k - i (its stored sign) and
positions k, k - 1 or k - 2 that are erased are left out of the sum. When
``LMS_STEP`` is nonzero, the update of sector N sets every working tap to
``max(-128, min(127, h_i - LMS_STEP * sgn(G_i)))``, with sgn(0) = 0. It is
applied at the first accepted marker that comes at least 37,120 samples after
the last sample of N, before that marker's sector is equalized, with the
``LMS_STEP`` value of that moment. The first pass of a sector always ends
before that marker, because first-pass jobs are dispatched ahead of every
later pass but the oldest sector's, so the taps depend on the input alone.
When two updates are due at one marker, they are applied one after the other
in sequence order.

A truncated sector gives no update, and neither does a sector whose first
pass does not run to its end (a sector whose first pass is stopped because
it is retired or overrun). An update that
is due while ``LMS_STEP`` is zero is dropped and counts as not applied. The
updates still due when ``CTRL.ENABLE`` is set from 0 to 1 are kept, and they
apply to the reloaded taps at their markers. The reload takes effect from the
first sample beat whose marker would be accepted, and when that beat carries
an accepted marker, the updates due there follow the reload.

The status beat of every sector, status-only frames included, reports the
adaptation state at the sector's own marker, after the updates applied at
that marker. LMSV is 1 when an update has been applied since reset, and
LMSSRC is then the sequence number of the sector whose update was applied
last (0 while LMSV is 0). A status beat therefore names the update whose taps
equalized the sector's sample 0, and the fields follow from the input alone,
whatever the decoding and output timing.

6. Scheduling and outcomes
==========================

6.1 Sector life
---------------

The block holds four sample arrays and five result sets. An accepted marker
takes a sample array and a result set and assigns the next sequence number. The first detector pass streams as the sector arrives.
A global iteration is one detector pass followed by one LDPC run, whose cap
is ``CAP_FIRST`` in the first global iteration and ``CAP_LATER`` afterwards
(0 acts as 1 for both). A later pass takes Le_ldpc of the sector's last end
pass as its a priori input. A sector whose run ends unconverged starts
another global iteration when rules 1 and 2 of Section 6.4 hold, and is
retired otherwise. A retired sector gives back its sample array at once and
is handed to the outer decoder and output in sequence order. Its result set
is free again for a marker taken two clocks after the last beat of its
frames has been taken (both frames when it has an LLR frame). A truncated
sector frees its set when it is handed off, which is not seen at the ports
and lies between the marker that truncated it and its status beat.

A detector job is started when the detector accepts it (``job_valid`` and
``job_ready`` in one clock), and a pass has begun when its first job has
started. A run is started when the LDPC accepts it, which can happen while
another run is still iterating. GI counts the passes completed and a pass
cut by a stop time, which are the passes begun for every sector that does
not leave as status only. ITERS of a global iteration whose run did not
start is 0. SEGMASK (beat 1 of the sector
frame) is 0xFFFFFFFF unless the sector's last pass begun was cut by a stop
time (Section 6.5), in which case bit j is set when the job of segment j
completed.

6.2 Error outcomes
------------------

The following table lists every error event and its outcome.

============================================== =================================================
Event                                          Outcome
============================================== =================================================
Marker before 37,120 samples of the current    That sector leaves as status only, RSN 5, with
sector                                         GI 0, ITERS 0, BCH 0 and every CORR 0xFFFF
Marker while every sample array is taken       Oldest holder of a sample array retired, RSN 4,
                                               in the marker clock, its run in progress ending
                                               after its current iteration (Section 6.6)
Marker that takes the last free result set     Oldest sector still decoding retired, RSN 4,
                                               as at a stop (Section 6.6)
Marker while no result set is free             Oldest sector whose status beat has not been
                                               presented leaves as status only, RSN 6
Stop time of a younger sector reached          Started jobs finish, the run in progress ends
                                               after its current iteration with its end pass,
                                               and the sector is retired, RSN 3
LDPC converged, BCH syndrome nonzero           OUT 2, RSN 7, no correction
Status queue full when a victim's status is    Sector counted in ``CNT_LOST``, ``ERROR.LOST``
due                                            set, interrupt source LOST raised, no frame
APB write to a locked, read-only or unmapped   PSLVERR, nothing changes
address
============================================== =================================================

The outer decoder takes the next retired sector in sequence order whenever
it is idle and passes it on to the output, whose request queue holds it
while older frames still wait on the stream.

**Overrun victim.** The victim of a marker that finds no free result set is
defined at the ports. Let m be the clock of the beat that carries the
marker. A sector's status beat is presented once ``m_axis_tvalid`` has been
high with that beat on the bus in some clock. The victim is the oldest
sector holding a result set whose status beat was not presented in any clock
up to and including m + PRESENT_LAG (Section 6.4). With B =
ceil(``GUARD_BEFORE`` / P), PRESENT_LAG is 6 + B when a sample beat arrives
in each of the B clocks after m, which is the delay from the marker's beat
to the clock in which the block takes the marker. Every clock without a
sample beat before the Bth beat after the marker's beat adds one clock to
PRESENT_LAG. The block takes the marker, and applies every rule of this
section that a marker triggers, in clock m + PRESENT_LAG. The victim leaves
as a status-only frame with RSN 6 in its place in sequence order, and its
result set goes to the new sector. A truncated sector holds its result set
until its hand-off and can be the victim, and it then keeps RSN 5. If the
outer decoder or the output had taken the victim, it abandons it and reads
no word of the set later than ABANDON_CLOCKS clocks after m + PRESENT_LAG.
If the victim's LDPC run or end pass is still in progress, the run ends
after its current iteration, and the new sector's first-pass jobs wait until
its end pass has completed, while the new sector's samples are stored in its
own sample array. Its first-pass jobs are then late by that wait, and no two
sectors write one set. When every sector holding a result set has had its
status beat presented by that clock, the new sector itself is the victim. It
leaves as a status-only frame with RSN 6, GI 0 and ERASED 0, and its
samples are not stored. The status beat of a victim carries the GI and ITERS of the passes
and runs that it completed before the marker, BCH 0 and every CORR position
0xFFFF.

With a ready sink, a marker finds no free result set only when markers
come closer together than frames can leave, because the rule of Section
6.6 retires the oldest decoding sector one marker earlier.

6.3 Dispatch and retirement
---------------------------

Detector jobs are dispatched one per clock at most, in the following order.
Within a pass, segments go in increasing order.

#. Jobs of an urgent later pass (Section 6.6).
#. First-pass jobs, oldest sector first. The job of segment j is ready when
   the sector's words up to the end of segment j plus 32 positions (the
   whole sector for segment 31) are stored.
#. Jobs of other later passes, oldest sector first.

A sector's run is ready once its pass has reported its 32nd ``job_done``.
Runs start in the following order.

#. First runs, oldest sector first.
#. Later runs, oldest sector first. A later run starts only when the
   decoder is free for it, which means that no other run is waiting in the
   decoder and the run that is iterating, if any, has begun its last
   iteration.

A first run is never cut short by another run. A later run that is
iterating when a first run becomes ready yields once. It ends, with its end
pass, as an ordinary run of fewer iterations, after the iteration that
follows the one it is reading at that time, or after the second iteration
that follows when at most YIELD_LEAD clocks of reads of its current
iteration are left. It never ends before it has completed YIELD_ITERS
iterations, and a run whose cap comes first ends at its cap. ITERS reports
the iterations it made, and the sector is not retired for it. It is then decided like any
run that ended unconverged (Section 6.4). The first run starts while the
yielding run's end pass drains. When no other first run is ahead of it, a
first run starts its first iteration at most YIELD_WAIT clocks after it is
ready.

A sector is retired for the reasons in the following table. RSN 1 and 2 are
decided when an unconverged run ends, in that order of precedence, and take
effect at once, because the run has already ended. A run that converges is
RSN 0 even when it was stopped.

==== ======================================================================
RSN  Retirement
==== ======================================================================
0    The run converged
1    GI after the run has reached ``GI_LIMIT`` (0 acts as 1, above 8 as 8)
2    The credit pool fails rule 2 of Section 6.4
3    Latency, the sector was stopped by a younger sector's stop time
     (Section 6.5)
4    Buffer full, a marker found every sample array taken and the sector
     was the oldest holder (Section 6.6)
5    Truncated (Section 3.2)
6    Overrun, no free result set at a marker
==== ======================================================================

A sector that has no completed end pass when it is retired reports Le_ldpc
as 0 at every position, so its data beats are the signs of Le_det and its
LLRs are Le_det alone. A retired sector's jobs are never cut part way,
except those of a truncated sector and of an overrun victim, both of which
leave as status only.

The status of an overrun victim that has not been handed off waits in a
queue of 16 entries. A truncated sector keeps its result set until its
hand-off, so its status does not use the queue, and it can become a victim
itself. When the queue is full, the victim is lost as described in Section
6.2. The input never stalls.

6.4 Credit pool and global iteration limit
------------------------------------------

A sector whose run ends unconverged starts another global iteration only if
rules 1 and 2 hold at the clock of ``run_done``, and it has not been stopped
(Section 6.5). The constants of Sections 6.4 to 6.6 are listed in the
following table, in clocks of ``clk``.

================ ======= ======= =========================================================
Constant         Large   Small   Meaning
================ ======= ======= =========================================================
WORD_CLOCKS      8       16      One word of 64 samples at line rate
SECTOR_BEATS     4,640   9,280   Beats of one sector on ``adc_data``
ITER_CLOCKS      290     580     Budget value of one LDPC iteration
RUN_OVERHEAD     380     450     Preload, drain and end pass of one run
RUN_DRAIN        670     1,030   ITER_CLOCKS + RUN_OVERHEAD, a stopped run's end
YIELD_ITERS      2       2       Iterations a later run completes before it yields
YIELD_LEAD       288     426     The lesser of YIELD_WAIT - 2 * ITER_CLOCKS - 24 and
                                 ITER_CLOCKS - 2, the reads left below which a
                                 yielding run makes one more iteration
YIELD_WAIT       960     1,610   2 * ITER_CLOCKS + RUN_OVERHEAD, longest wait of a
                                 ready first run with no first run ahead of it
JOB_CLOCKS       1,700   1,700   Longest segment job, from its start to ``job_done``
OUTER_CLOCKS     800     800     Hand-off and outer decoding of an unconverged sector
FRAME_CLOCKS     260     260     Sector frame at full rate
STOP_BASE        1,190   1,550   RUN_DRAIN + 2 * FRAME_CLOCKS
STOP_LAT         24      24      Longest delay from a stop time to the stop
INTAKE_DELAY     7 + B   7 + B   Last beat of a sector on ``adc_data`` to its last word
                                 stored, B = ceil(``GUARD_BEFORE`` / P) (Section 6.5)
PRESENT_LAG      6 + B   6 + B   Marker beat to the clock at which presentation is
                                 judged, with a sample beat in every clock (Section 6.2)
ABANDON_CLOCKS   2       2       Longest read of an abandoned set after that clock
PASS_TIME        4,200   8,400   Longest urgent later pass, first job to last
                                 ``job_done``
ENGINE_CREDIT    74,240  74,240  Engine clocks of two passes at one position per clock
DECODER_CREDIT   4,640   9,280   16 * ITER_CLOCKS
PASS_COST        42,000  42,000  Engine clocks of one pass with job overheads
================ ======= ======= =========================================================

RUN(c) = c * ITER_CLOCKS + RUN_OVERHEAD is the budget value of a run at
cap c.

**Rule 1, limit.** GI after the run is below ``GI_LIMIT``.

**Rule 2, credit.** The pool has an engine part and a decoder part, both
signed and 0 after reset. Every accepted marker adds ENGINE_CREDIT to the
engine part and DECODER_CREDIT to the decoder part, and each part is then
limited to ``POOL_SECTORS`` times its own addition. Every ``job_done``
subtracts its ``clocks`` from the engine part, and every ``run_done``
(stopped runs included) subtracts its ``clocks`` from the decoder part. The
rule holds when the engine part is at least PASS_COST and the decoder part
is at least RUN(``CAP_LATER``). Because the charges include every overhead,
the pool never promises more than the engines and the decoder deliver.

6.5 Stop time
-------------

Latency is kept by stopping older sectors at a deadline, and work is never
refused in advance. A younger sector Y sets a stop time for every older
sector O that is still decoding (not retired) while Y is a candidate. Y is
a candidate from its marker until it is handed off, as long as it can still
leave converged in its first global iteration. It leaves the candidates in
the clock in which its first run ends unconverged (RUN0CLK), and it never
becomes a candidate again. A truncated sector and an overrun victim are
never candidates.

**Deadline.** L_Y is the clock in which Y's last word is stored, which is
INTAKE_DELAY = 7 + ceil(``GUARD_BEFORE`` / P) clocks after the clock of Y's
last beat on ``adc_data`` when the beats after it follow in the next clocks.
While Y is being received, with b of its beats taken up to clock t, L_Y is
taken as the earliest clock it can have, t + (SECTOR_BEATS - b) +
INTAKE_DELAY. Y's deadline is A_Y = L_Y + ``LATENCY_ALLOW``.

**Stop time.** Let d be the number of sequence numbers from O up to Y, O
included and Y excluded (seq(Y) - seq(O) modulo 4,096, taken as 31 when
larger). The stop time that Y sets for O is

T(O, Y) = A_Y - STOP_BASE - d * OUTER_CLOCKS.

S_O(t), the earliest stop time of O at clock t, is the least T(O, Y) over
the candidates Y at t that are younger than O, or none when there is no
such candidate. S_O(t) never moves earlier while the same candidates
remain, because L_Y only moves later. A new candidate's stop time lies at
least a sector time after its marker, and a candidate that leaves can take
S_O back.

O is stopped in a clock s (STOPCLK) only when some clock t from s -
STOP_LAT to s had t >= S_O(t), and it is stopped no later than STOP_LAT
clocks after the first clock t at which O is decoding and t >= S_O(t). This
bound holds while Y's beats arrive in consecutive clocks. Each clock without
a beat of Y after the stop time delays the stop by one clock, and Y's
deadline moves by the same clock. A sector that is retired for another
reason first is not stopped, and the stop is final. A stop time whose
candidate leaves the candidates within STOP_LAT clocks after it is reached
may be dropped.

**Later-pass jobs.** A job of a later pass of O is offered (``job_valid``)
only in a clock t at which S_O(t) is none or t + JOB_CLOCKS <= S_O(t). A
job that starts therefore ends before O's stop time, and a stop never waits
for a detector job.

At the stop, the following happens to O, and it is then retired with RSN 3
unless the sample-array rule of Section 6.6 retires it first.

* Jobs of O that have not started are dropped, and started jobs run to
  their ``job_done``. If O's current pass has begun and not completed,
  SEGMASK holds the segments whose jobs completed and GI includes that
  pass. A pass granted but not begun does not count.
* A run of O that is ready but not yet offered (``run_valid``) is dropped,
  and its ITERS is 0. An offered run is never withdrawn. It starts when the
  LDPC takes it and is then stopped like a run that had started.
* A run of O that has started ends after its current iteration, with at
  least one iteration, and still performs its end pass. ITERS reports the
  iterations done. When that run converges, O is retired with RSN 0.

The bound assumes that the sink keeps TREADY high. After the stop, O's run
ends within RUN_DRAIN. The outer decoder then takes each sector from O up
to Y within OUTER_CLOCKS of the one before, and a sector frame takes
FRAME_CLOCKS and overlaps the outer decoding of the sector after it. The
frame of the sector before Y therefore ends by T(O, Y) + STOP_BASE -
FRAME_CLOCKS + d * OUTER_CLOCKS, and Y's frame ends by A_Y, provided Y's
own path also fits. That path runs on the detector and the LDPC beside the
older sectors' outer decoding and frames: Y's first pass, the first runs of
older sectors ahead of its own, at most YIELD_WAIT for a yielding later run,
its own run at ``CAP_FIRST`` with its end pass, and the outer check of a
converged sector. A stop time cannot shorten that path. LLR frames never
delay a sector frame (Section 4.1), so they are not charged.

6.6 Buffer rule
---------------

The holders of sample arrays are ranked by age, rank 0 the oldest. With f
sample arrays free, a holder of rank r can lose its array no earlier than
the (f + r + 1)th marker that finds no free array, and such markers are at
least one sector time apart. The earliest clock at which it can lose its
array is therefore B + (f + r) * SECTOR_CLOCKS, where B is the earliest
clock at which the sector being received can end (t + 1 + (579 - w) *
WORD_CLOCKS), or the present clock when no sector is being received.
SECTOR_CLOCKS is 4,640 (large) or 9,280 (small).

A later pass begins only if it ends before the earliest clock at which its
sector can lose its array. The rule is applied when the pass's first job is
offered (``job_valid``). Only the oldest holder with every array taken
(f + r = 0) can lose it within PASS_TIME, so the rule holds back only that
sector's later pass. That pass begins only while a sector is being received
and at least PASS_TIME clocks remain before that sector can end, and it is
urgent from then on. A later pass in progress also becomes urgent when its
sector becomes the oldest holder with every array taken, which happens only
at a marker and leaves at least one sector time. An urgent pass's jobs go
ahead of first-pass jobs, so it ends within PASS_TIME and a marker never
cuts a pass. A sector held back waits, and it is retired by the next marker
(RSN 4) unless an array is freed first or it is stopped.

A marker that finds every sample array taken retires the oldest holder with
RSN 4 and gives its array to the new sector in the same clock, which is its
RETCLK. No job of that sector is then in flight. A sector that was stopped
and still holds its array, because its run has not ended, is retired by this
rule as well, with RSN 4, and keeps its STOPCLK. Its run, if started, ends
after its current iteration with its end pass and is reported. A run that is
ready but not yet offered is dropped, and an offered run is stopped once
taken. When that run converges, the sector is retired with RSN 0.

Result sets follow a similar rule. A marker that takes the last free
result set, leaving none free, retires the oldest sector other than the new
one that is still decoding (neither retired nor stopped) and whose first
LDPC run has ended (RUN0CLK before the marker clock), with RSN 4, so a hard sector is not kept while
finished sectors wait behind it. A first pass is never cut by this rule. Its jobs that have not started are
dropped, its started jobs run to their ``job_done``, and its run ends as at
a stop (Section 6.5). It gives back its sample array once its started jobs
have ended. SEGMASK, GI and ITERS are those of a stopped sector, STOPCLK is 0, and
RETCLK is the marker clock m + PRESENT_LAG (Section 6.2). Like every failed sector, it has an LLR frame when
``LLR_MODE`` asks for one. When no such sector exists, nothing is
retired. A marker that finds every sample array taken and takes the last
free result set retires one sector by the rule above and, if that sector
is not the oldest holder of a sample array, the oldest holder as well. When
the two are one sector, it is retired by the sample-array rule alone, with
STOPCLK 0.

A holder that is retired for another reason in the clock of that marker
keeps its reason, GI and SEGMASK. This happens to a sector stopped in mid-pass
whose last started job reports in that clock, which leaves with RSN 3 and the
segments of its cut pass. A holder whose run ends unconverged in that clock,
and that is not retired for another reason, is retired with RSN 4 and starts
no further global iteration.

7. Registers
============

7.1 Access
----------

The APB slave has no wait states. PREADY is high except in reset. PSTRB and
PPROT are ignored. A read returns PRDATA in the access phase. A read of an
unmapped address returns zero with PSLVERR. A write to a read-only or
unmapped address returns PSLVERR and changes nothing.

Accesses may follow one another with no idle clock between them, a setup
phase directly after an access phase. A write takes effect at the end of its
access phase, so a read of the same register in the next access returns the
written value. A write that returns PSLVERR leaves no trace, and a write
that follows it at once completes normally.

The configuration registers are ``FIR0`` to ``FIR2``, ``TARGET``, ``NP0``
to ``NP7``, ``LDPC``, ``BUDGET``, ``ERASURE``, ``ADAPT`` and ``SCALE``. The
configuration is locked while ``CTRL.ENABLE`` is set or the block is not
idle (``STATUS.IDLE`` clear). A write to a configuration register while
locked returns PSLVERR and changes nothing. ``CTRL`` is special. Its ENABLE
bit can always be written, and a write while locked that would change
``LLR_MODE`` returns PSLVERR and changes nothing, ENABLE included.

7.2 Map
-------

The registers are listed in the following table. Offsets are byte
addresses. Reset values apply to both builds unless two are given.

======= ============== ====== ============= ===============================================
Offset  Name           Access Reset         Fields
======= ============== ====== ============= ===============================================
0x000   CTRL           RW     0x00000002    [0] ENABLE, [2:1] LLR_MODE (0 none, 1 failed,
                                            2 all, 3 acts as 0)
0x004   STATUS         RO     0x00000001    [0] IDLE, [1] RECEIVING, [5:2] result sets held
0x008   IRQ_STATUS     W1C    0             [0] FAILED, [1] LOST, [2] OVERRUN,
                                            [3] TRUNCATED, [4] FRAME
0x00C   IRQ_ENABLE     RW     0             Same bits as IRQ_STATUS, always writable
0x010   ERROR          W1C    0             [0] LOST, sticky
0x020   FIR0           RW     0x00000040    FIR_TAP[0] to FIR_TAP[3], 8 bits each from bit 0
0x024   FIR1           RW     0             FIR_TAP[4] to FIR_TAP[7]
0x028   FIR2           RW     0             FIR_TAP[8] in [7:0], FIR_TAP[9] in [15:8]
0x030   TARGET         RW     0x00102010    [7:0] g0, [15:8] g1, [23:16] g2
0x040   NP0 to NP7     RW     0x00400000    One word per pattern p at 0x040 + 4p: [7:0] a1,
                                            [15:8] a2, [23:16] weight, [31:24] offset
0x060   LDPC           RW     0x00008986    [3:0] NORM, [7:4] CAP_FIRST, [11:8] CAP_LATER,
                                            [15:12] GI_LIMIT, [16] NO_EARLY_STOP
0x064   BUDGET         RW     0x1B300004    [3:0] POOL_SECTORS, [31:16] LATENCY_ALLOW
                              0x36600004    (small build)
0x068   ERASURE        RW     0             [7:0] TA_THRESHOLD, [15:8] DROPOUT_THRESHOLD,
                                            [23:16] GUARD_BEFORE, [31:24] GUARD_AFTER
0x06C   ADAPT          RW     0x0004C000    [3:0] LMS_STEP, [15:8] BCH_BIAS,
                                            [23:16] CHECK_LIMIT
0x070   SCALE          RW     0x00000808    [3:0] DET_SCALE, [11:8] LDPC_SCALE
                                            (Section 5.2)
0x080   CNT_IN         RO     0             Accepted markers
0x084   CNT_OUT        RO     0             Sector frames sent
0x088   CNT_CLEAN      RO     0             Frames with OUT 0
0x08C   CNT_CORRECTED  RO     0             Frames with OUT 1
0x090   CNT_FAILED     RO     0             Frames with OUT 2
0x094   CNT_TRUNCATED  RO     0             Frames with RSN 5
0x098   CNT_OVERRUN    RO     0             Frames with RSN 6
0x09C   CNT_LOST       RO     0             Sectors lost from a full status queue
0x0FC   ID             RO     0x415A5200    [0] is 1 in the small build
                              0x415A5201
======= ============== ====== ============= ===============================================

Unlisted bits read as zero and ignore writes. Counters are 32 bits and wrap.
A counter counts a frame when its status beat is taken, ``CNT_IN`` a marker
when it is taken and ``CNT_LOST`` a sector when it is lost, and the count
changes in the clock after that event. The IRQ_STATUS bits are set in the
same clock as the counters. FRAME is set by the status beat of every sector
frame, status-only frames included, and FAILED by that of a frame with
OUT 2. TRUNCATED and OVERRUN are set by the status beat of such a frame,
and LOST with ``CNT_LOST``. An event that sets a bit in the clock of a
W1C write to that bit leaves the bit set. ``irq`` is high while any bit of
IRQ_STATUS AND IRQ_ENABLE is set. STATUS.IDLE is set when no sector is
held and no frame is being sent, two clocks after the clock in which the
last beat of the last frame is taken, so a configuration write in the
third clock after that beat is accepted.

The register header ``sw/azr_regs.h`` gives the same map.

8. Reset and enable
===================

While ``rst_n`` is low, ``m_axis_tvalid``, ``pready``, ``pslverr`` and
``irq`` are low, sample input is ignored, and no APB access completes. A
reset discards every sector in flight without a frame, returns every
register to its reset value, clears the counters and restarts sequence
numbers at 0. The equalizer history is cleared. After reset the block is
disabled, so no sample is stored until ``CTRL.ENABLE`` is set and a marker
arrives. Samples after reset still feed the equalizer (Section 3.1). An APB access and a sample beat are both taken in the first
clock after ``rst_n`` rises.

Clearing ``CTRL.ENABLE`` stops markers from being accepted. A sector being
received continues to its end, every sector in flight completes and leaves
with its frames, and ``STATUS.IDLE`` is then set.
