.. ============================================================================
.. design_review.rst : review findings and the tests that cover them
.. ============================================================================

=============
Design Review
=============

1. Findings on the architecture
===============================

The plan was reviewed before design work by reviewers who had no part in it.
Each finding below was shown with a failing case. The table gives the case,
its severity, the fix now in the design and the test that covers it. A finding
whose test fails or whose target is missed stays open in the known-issues
list of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 7 32 32 23

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test
   * - DR-1
     - high
     - The fifth marker retires the oldest of four held sectors, whose LLR array is then overwritten by the new sector's first pass while its LLR frame is still being sent.
     - Soft values, decisions and syndromes live in five result sets, allocated apart from the four sample arrays and freed after the last beat. A marker that finds no free set turns the oldest sector not yet sending into a status-only overrun.
     - Top cases ``dr1_ready`` and ``dr1_stall`` (buffer full of maximum-iteration sectors, sink ready and stalled) and ``full_reset``, bit-exact with the model. The victim of each marker is checked against the model in ``overrun_first`` and ``overrun_new``, which pass, and in ``overrun_victim``, ``overrun_waiting``, ``overrun_later``, ``overrun_run`` and ``small_overrun``, which are known issues of the model's hand-off reading (README)
   * - DR-2
     - high
     - Weight-3 trials run only when the closed forms give nothing, so about half of all weight-3 patterns are lost or miscorrected.
     - The 16 trials run for every syndrome but an in-range single error, and the least summed \|LLR\| wins.
     - ``make test-outer``, weight-3 sweeps with one position in the list and with all three weak
   * - DR-3
     - high
     - A hard sector gets a second global iteration because the guard only looked at converged younger sectors, and an easy sector behind it misses its deadline.
     - The guard checks every younger sector still in its first global iteration, LLR frames use their own TDEST, and the oldest sector's later pass goes first.
     - Top case ``hard_easy``. ``make test-long`` measures the 200-sector targets, which are missed (README, known issues)
   * - DR-4
     - high
     - Two passes at 1,192 clocks per job and two LDPC runs with a read-modify-write end pass exceed one sector time.
     - Next job's acquisition hidden in the last window, separate Le_det and Le_ldpc arrays, credit pool charging real clocks.
     - ``make test-throughput``: 1.44 passes and 10.0 LDPC iterations per sector time in the large build, below the plan (README, known issues)
   * - DR-5
     - high
     - A younger sector converges first and its end pass must wait for the older one, which needs the decoder (deadlock).
     - Syndromes kept per result set, written by whichever end pass runs.
     - Top cases ``hard_easy`` and ``small_hard_easy``
   * - DR-6
     - medium
     - Segments of 1,160 positions start mid-word, so two engines rewrite one Le_det word.
     - Word-aligned segments, 28 of 1,152 and 4 of 1,216 positions, whole-word writes.
     - ``make test-det``, staggered jobs on several engines compared with the model
   * - DR-7
     - medium
     - After a truncated sector the tap update lands at a time that depends on engine timing.
     - Update of sector N at the first marker at least 37,120 samples after N's last sample, none from a truncated sector.
     - Top case ``adapt_trunc``
   * - DR-8
     - medium
     - An early marker both truncates the arriving sector and retires the oldest, whose jobs are still reading the array that is overwritten.
     - The truncated sector's array goes to the new sector and its jobs are cancelled. A pass starts only if it can end before the sector being received ends.
     - Top case ``dr8``, bit-exact with the model
   * - DR-9
     - medium
     - A compare-exchange chain merging 64 candidates per clock into the least-reliable list misses the clock.
     - Rank-based merge.
     - ``make synth``: the outer decoder meets 360 MHz by the synthesis estimate of the layout; layout not run

2. Second review
================

A second reading of the plan against the requirements found the cases in the
following table. Each held for the plan as written.

.. list-table::
   :header-rows: 1
   :widths: 6 7 32 32 23

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test
   * - DR-10
     - high
     - An unconverged sector with many wrong bits has effectively random syndromes, and one of the 17 solution attempts lands in range for about 90% of such sectors. Every candidate zeroes both syndromes, so the sector would leave as good with about 50 wrong bits.
     - A BCH correction of an unconverged sector is accepted only if the LDPC syndrome of the corrected hard decisions is zero as well. Otherwise the sector leaves as failed with its LLRs.
     - ``make test-outer``, hopeless sectors with 30 to 70 wrong bits; top case ``outer``
   * - DR-11
     - high
     - With input back to back, a younger sector is always arriving, and the plain sum of its own path and the older sector's pass, end pass, outer decoding and frame already exceeds the allowance, so no second iteration is ever granted.
     - The guard is computed from a timeline in which the younger sector's reception and decoding overlap the older sector's pass, and the older sector's run is capped by the time left.
     - ``make test-long``: the guard now grants half of the sectors a second global iteration at cap 1, and 189 of 200 sectors are still retired for budget, so the target is missed (README, known issues)
   * - DR-12
     - high
     - A weight-2 pattern at strong positions loses to a false weight-3 candidate at weak ones unless the bias is large, and a large bias loses the weight-3 patterns that share a syndrome with an in-range pair.
     - Candidates are tried in order of summed \|LLR\| and the first one whose corrected word also satisfies the LDPC checks is taken, so no single bias has to serve both targets.
     - ``make test-outer``, weight-2 sweep at \|LLR\| 127 over a bias sweep
   * - DR-13
     - medium
     - After an overflow retires a sector whose run has just started, its result set stays busy long enough that the next overflow also takes a result set and turns a decodable sector into a status-only overrun.
     - A run of a sector retired for a full buffer is stopped unless its end pass has begun, and the LLRs already stored are reported.
     - Top cases ``full_reset``, ``dr1_ready`` and ``dr1_stall``
   * - DR-14
     - medium
     - Sixteen layered iterations with per-run overhead take about 5,170 clocks against a sector time of 4,640, so the LDPC delivers about 14 iterations per sector time.
     - Layers hold an even number of circulants, so an iteration takes 290 clocks. Overlapping one sector's end pass with the next run needs a second posterior memory, which is not built.
     - ``make test-ldpc`` (292 clocks per iteration) and ``make test-throughput``. The second posterior memory of Section 3 closes the per-run overhead (DR-18)
   * - DR-15
     - low
     - With column weight 4 the rows of H sum to zero, so full rank is impossible and the parity part cannot be inverted.
     - H is required to have rank 4,095, and so are the parity columns. The encoder sets one specified parity position to zero.
     - ``make gen``, which checks both ranks

3. Review of the line-rate rework
=================================

The stop time that replaced the latency guard, the second posterior memory,
the forward-metric stores on register-file macros, the BCH coset with the
check count, and the operating point chosen by a model sweep were reviewed in
the same way before their design. The findings are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 6 7 32 32 23

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test
   * - DR-16
     - high
     - With the oldest sector's later pass ahead of first-pass jobs, an arriving sector's last segments wait for 32 later jobs, its first pass ends late, and the stop time it sets cuts the older sector's second run after about one iteration whether or not it converges.
     - First-pass jobs and first runs go ahead of later work, and the older sector's later pass runs on the spare engines.
     - Top cases ``line_rate``, ``small_line_rate``, ``line_rate_pair`` and ``stop_hard``, which check that the hard sector gets its second global iteration at the full later cap unless the sector behind it converges, and that every first-iteration sector leaves within 1.5 sector times
   * - DR-17
     - high
     - A cut in mid-pass leaves Le_det mixed between two passes at positions set by dispatch timing, so the model cannot replay the sector.
     - Started jobs finish, the rest are dropped, and the schedule beat carries the mask of the segments the cut pass completed. A stopped run ends after its current iteration with its end pass. A later pass starts only if it ends before its sector can lose its sample array, so a buffer-full marker never cuts a pass.
     - Top cases ``stop_pass``, ``stop_run`` and ``buffer_passes``, every beat bit-exact with the model's replay; the scheduler's assertion that no job reads a sample array after its hand-over
   * - DR-18
     - high
     - The mean demand of 4.4 global iterations against 2.00 passes per sector time needs most sectors to converge in their first global iteration, and first-touch stalls put two runs of 8 iterations above one sector time.
     - The operating point is chosen from a model sweep (Performance, Section 5), and the idle posterior memory is preloaded so runs start without first-touch stalls.
     - ``make perf-sweep`` and ``make perf`` (no swept point meets the premise, Performance, Section 1), ``make test-ldpc`` (4 clocks between runs), ``make test-throughput`` and ``make test-long``
   * - DR-19
     - medium
     - The count of unsatisfied checks that confirms a BCH candidate cannot be set from first principles.
     - The count is a validity test like the range test, and its default comes from the model over unconverged sectors.
     - ``make test-outer`` (1,000 unconverged sectors, correct corrections rejected and false ones admitted printed) and ``make test-outer-limit``
   * - DR-20
     - medium
     - A forward store written one clock after each read cannot serve a window's last position in the clock after it is formed without a read during write or a bubble.
     - The last position's metrics reach the backward recursion through a bypass register.
     - ``make test-det``, back-to-back windows and jobs bit-exact; the wrapper's assertion that no read and write meet on one address in one clock

4. Review of the scheduling rework
==================================

Later runs that yield to first runs, stop times computed along the
pipeline, sector and LLR frames interleaved beat by beat, retirement at the
last free result set with the overrun victim defined at the ports, and the
extrinsic scales were reviewed in the same way before their design. The
findings are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 7 32 32 23

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test
   * - DR-21
     - high
     - An easy sector converges early and sets the stop time of a hard sector ahead of it, whose third pass starts jobs just before that stop time. At the stop they run to their end, so the hard sector's values are final about 1,250 clocks late and the easy sector leaves after 1.5 sector times.
     - A later-pass job starts only if it ends before its sector's earliest stop time (Interface Specification, Section 6.5), so a stop never waits for a detector job.
     - Top cases ``dr21`` and ``dr21_gap`` (STOPCLK checked from both sides, easy sectors within 1.5 sector times); the stop unit's assertion that no job of a sector runs in the clock of its stop
   * - DR-22
     - high
     - A hard sector is kept while younger sectors converge and wait behind it, until a marker finds every result set taken and overruns the hard sector, which then leaves status only without the LLRs that a sector retired on overflow must carry.
     - A marker that takes the last free result set retires the oldest decoding sector past its first run with RSN 4 and its LLRs. The victim of a marker that finds no free set is the oldest holder whose status beat has not been presented at the marker clock, and the outer decoder and output abandon it.
     - Top cases ``dr22_ready`` (ready sink) and ``dr22_stall`` (stalled sink), every frame bit-exact, and ``overrun_outer`` (victim held by the outer decoder)
   * - DR-23
     - medium
     - With Le_ldpc scaled as it is stored, a bit that the LDPC decoder overruled is reported with the detector's sign, so the outer decoder undoes the correction and the LLR frame disagrees with the data beats.
     - Le_det is scaled as the detector stores it and Le_ldpc where the detector reads it as a priori, so the reported LLR after a run is the decoder's L.
     - ``make test-model`` (reported sign equals the sign of L at every scale from 4/8 to 8/8); top cases ``scales`` and ``small_scales`` bit-exact at non-unit scales
   * - DR-24
     - medium
     - A rule that starts a later run only if two iterations fit before the next first run can be ready leaves the decoder idle after an early convergence.
     - Any ready later run starts when the decoder is free for it, and yields to a ready first run after two iterations, so a first run waits at most YIELD_WAIT.
     - ``make test-throughput`` and ``make test-long`` report the iterations used per sector time; the LDPC assertion ``a_first_run_wait`` and ``make test-ldpc`` (longest wait printed)
   * - DR-25
     - medium
     - An access table that gives the output narrow reads of the data area makes a sector frame take about 517 clocks instead of the 259 that every latency term assumes.
     - The output reads the data area wide, one 128-bit beat per clock, as the access table of the microarchitecture states.
     - ``make test-long`` measures the latency of every sector that converges in its first global iteration; ``make test-output-unit`` checks full-rate frames

The acceptance rule of outer decoding was changed so that wrong LDPC parity
bits no longer veto a right correction, by a support test on the
candidate's own positions beside the count test (Interface Specification,
Section 5.7). The rule was reviewed in the same way before its RTL was
final. The findings are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 7 32 32 23

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test
   * - DR-26
     - high
     - A sector retired before any end pass reports Le_det alone, with about 600 wrong information bits and 1,600 unsatisfied checks. Many correct positions then have three of their four checks unsatisfied, and a pair candidate of two such positions that zeroes both syndromes is accepted by support, so the sector leaves with OUT 1 and 659 wrong bits (2.3 % of such states at 14.79 dB).
     - The support test passes a candidate only while its unsatisfied count is at most SUPPORT_LIMIT (24). Every false pass seen had at least 860 checks left. A closed form that does not pass is still applied when no trial passes (DR-31), so such a state with an in-range closed form leaves with OUT 1 (DR-32).
     - ``make test-outer`` and ``make test-outer-limit`` (states of Le_det alone and after a one-iteration run, false trials and false closed forms counted apart); hopeless sectors of 30 to 70 and of 300 to 3,000 wrong bits, no trial delivered
   * - DR-27
     - high
     - A first run cut after one iteration leaves about 570 wrong information bits and 830 unsatisfied checks, and a trial of three supported positions is accepted (about 7 in 10,000 such states).
     - As DR-26.
     - As DR-26
   * - DR-28
     - low
     - Three correct bits at \|LLR\| 1 form a trial ranked ahead of the right strong pair at \|LLR\| 127, and nine wrong parity bits, one on a check of each trial position, make the trial supported with 38 checks left, so it is applied.
     - As DR-26. With 38 checks left the trial does not pass, and the pair, which leaves 36, is applied as the closed form.
     - ``make test-outer``, directed case
   * - DR-29
     - low
     - Five wrong information bits that form a word of the BCH code give zero syndromes and 20 unsatisfied checks, so the empty candidate is accepted and the sector leaves with OUT 1 and five wrong bits.
     - None. Zero syndromes by chance occur in about 2^-32 of such sectors, the floor that a converged wrong codeword has as well (README, known issues).
     - ``make test-outer``, directed case, outcome printed
   * - DR-30
     - high
     - A wrong information bit that shares two or more of its checks with wrong parity bits has those checks satisfied, so its right correction is not supported and fails with BCH 3 when more than ``CHECK_LIMIT`` checks are left (8 checks at weight one, 16 at weight two, with two shared checks of each wrong bit).
     - The closed form is applied when no candidate passes the LDPC test (DR-31), whatever its own checks. A trial's positions are supported only by checks in U, so weight three with two shared checks is corrected only within ``CHECK_LIMIT`` (README, known issues).
     - ``make test-outer`` (sweeps with two to four shared checks, directed sectors {29748} and {3838, 23453}), ``make test-outer-unit`` (directed sectors)

Wrong parity bits still vetoed a right correction of weight two or less
when more than six of them were wrong, because every candidate had to pass
the LDPC test. The closed form was then taken on its syndromes alone, and
this was reviewed in the same way. The findings and the rule that followed
(Interface Specification, Section 5.7) are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 7 32 32 23

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test
   * - DR-31
     - high
     - Information bit 20,504 and seven LDPC parity bits on other checks are wrong. U has 32 checks and the right single leaves 28, above SUPPORT_LIMIT, so the sector fails with BCH 3. Seven wrong parity bits alone (s1 = s3 = 0) and weight two with its eight checks shared with eight wrong parity bits fail in the same way.
     - In rank order the first candidate that passes the LDPC test is applied, and when none passes, the closed form is applied. Wrong parity bits make no trial pass, so the right closed form is applied however many of them there are.
     - ``make test-outer`` (sweeps of weight zero to two with 7 to 8 and 16 to 64 wrong parity bits, the three sectors as directed cases), ``make test-outer-unit`` (sectors 316 to 324), top cases ``parity_bits`` and ``small_parity_bits``
   * - DR-32
     - high
     - 12.7 % of all syndrome pairs have an in-range closed form. A hopeless sector in which no trial passes is then delivered with OUT 1 and its wrong bits, for example 1,183 wrong information bits with \|U\| 936 at 14.0 dB. So is a word one bit away from a wrong LDPC codeword (\|U\| 4), which leaves with OUT 1 and 43 wrong bits where its converged form fails with RSN 7.
     - None. An LDPC test on the closed form that stops these sectors also rejects right corrections whose checks are shared with wrong parity bits, or more than a bounded number of wrong parity bits, which the requirement to correct every pattern of weight two or less rules out. The rate is measured and listed (README, known issues).
     - ``make test-outer`` (hopeless sectors and states at 14.79 dB, closed-form deliveries counted apart from trials), ``make test-outer-limit``
   * - DR-33
     - high
     - With the closed form applied outright, a wrong in-range pair of a weight-three pattern (12.7 % of them) that ranks ahead of the right trial is applied. The weight-three sweeps reach 83.67 % to 88.33 % at ``BCH_BIAS`` 192 and stay below 95 % at every bias in three of the four.
     - The closed form stands in only when no candidate passes the LDPC test, so the right trial, which passes, is applied ahead of a wrong pair that does not.
     - ``make test-outer`` (weight-three sweeps, 95 % target), ``make test-outer-unit`` (sectors 325 and 326), top cases ``pair_first`` and ``small_pair_first``
   * - DR-34
     - medium
     - Two wrong bits at \|r\| 127 together with the 1,908 wrong parity bits of another codeword, five information bits away: a trial of three weak bits leaves no check unsatisfied and is applied, so five wrong bits are delivered.
     - The word is closer to that other codeword. Section 5.7 now applies an explained closed form ahead of every trial (DR-36). Whether these 1,908 wrong parity bits leave the closed form explained was not run again.
     - No test holds this case (README, known issues). The sweeps with 16 to 64 wrong parity bits of ``make test-outer`` show that random wrong parity bits make no trial pass.
   * - DR-35
     - low
     - The specification stated that a weight-three correction leaving more than 24 checks is never applied, while a trial within a ``CHECK_LIMIT`` above 24 is applied.
     - Section 5.7 gives one test for every candidate: the count within ``CHECK_LIMIT``, or support and the count within SUPPORT_LIMIT.
     - ``make test-outer`` (directed trial accepted at ``CHECK_LIMIT`` 24 and rejected at 23)
   * - DR-36
     - high
     - Two wrong information bits with seven wrong LDPC parity bits on three checks of each position of a weight-3 trial with the same syndromes: the trial passes by support and leaves 24 checks, the right closed form leaves 28, and the trial is applied, so five wrong bits leave with OUT 1.
     - An explained closed form passes the LDPC test and is applied ahead of every trial (Section 5.7). The explanation is that of DR-38.
     - ``make test-outer`` (sectors of the case and the search's constructions), ``make test-outer-unit`` (sectors 328 to 332), top cases ``closed_pair`` and ``small_closed_pair``, ``make test-outer-displace``
   * - DR-37
     - medium
     - In the large build a run stopped in its first clocks ended up to 38 clocks after RUN_DRAIN, because a run of one iteration takes about 627 clocks from its take, 335 of them preload, drain and end pass, against the RUN_OVERHEAD of 300 that the large build had then.
     - RUN_OVERHEAD of the large build is 380, and RUN_DRAIN, STOP_BASE, YIELD_WAIT and RUN(c) are derived from it.
     - Top case ``stop_drain`` (RUN0CLK against STOPCLK at the ports), assertions ``a_stopped_run_within_drain`` and ``a_run_within_take_budget`` of ``azr_ldpc``, ``make test-ldpc``
   * - DR-38
     - high
     - Two wrong information bits with eight wrong LDPC parity bits, one of which has its other three checks cancelled by three more of them: the check-by-check explanation of DR-36 leaves that bit's one check unexplained, a weight-3 trial passes by support with 24 checks left, and five wrong bits leave with OUT 1 in both builds.
     - The closed form is explained when three passes over the parity block columns, each flipping the parity positions with two or more of their checks left, empty its left checks (Section 5.7). A wrong bit whose checks are cancelled is flipped once the others have put them back. Three passes do not empty every arrangement, which is measured and listed (README, known issues).
     - ``make test-outer`` (the sector and constructions with two or three cancelled checks and chains reached in later passes), ``make test-outer-unit`` (sectors 333 to 338), top cases ``parity_chain`` and ``small_parity_chain``, ``make test-outer-displace``
