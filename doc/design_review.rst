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
its severity, the fix now in the design and the test that covers it. A test
marked *planned* does not exist yet, and the finding is then open in the
known-issues list of the README.

===== ======== =============================================== =============================================== ===========================
ID    Severity Failing case                                    Fix                                             Test
===== ======== =============================================== =============================================== ===========================
DR-1  high     The fifth marker retires the oldest of four     Soft values, decisions and syndromes live in    *planned*: buffer full of
               held sectors, whose LLR array is then           five result sets, allocated apart from the      maximum-iteration sectors,
               overwritten by the new sector's first pass      four sample arrays and freed after the last     sink ready and stalled
               while its LLR frame is still being sent.        beat. A marker that finds no free set turns
                                                               the oldest sector not yet sending into a
                                                               status-only overrun.
DR-2  high     Weight-3 trials run only when the closed forms  The 16 trials run for every syndrome but an     ``make test-outer``,
               give nothing, so about half of all weight-3     in-range single error, and the least summed     weight-3 sweeps with one
               patterns are lost or miscorrected.              \|LLR\| wins.                                   position in the list and
                                                                                                               with all three weak
DR-3  high     A hard sector gets a second global iteration    The guard checks every younger sector still in  *planned*: 200-sector
               because the guard only looked at converged      its first global iteration, LLR frames use      latency and budget run
               younger sectors, and an easy sector behind it   their own TDEST, and the oldest sector's later
               misses its deadline.                            pass goes first.
DR-4  high     Two passes at 1,192 clocks per job and two      Next job's acquisition hidden in the last       *planned*: full-load
               LDPC runs with a read-modify-write end pass     window, separate Le_det and Le_ldpc arrays,     throughput run with early
               exceed one sector time.                         credit pool charging real clocks.               stopping off
DR-5  high     A younger sector converges first and its end    Syndromes kept per result set, written by       *planned*: hard sector
               pass must wait for the older one, which needs   whichever end pass runs.                        followed by an easy one
               the decoder (deadlock).
DR-6  medium   Segments of 1,160 positions start mid-word, so  Word-aligned segments, 28 of 1,152 and 4 of     Detector unit test,
               two engines rewrite one Le_det word.            1,216 positions, whole-word writes.             staggered jobs on several
                                                                                                               engines compared with the
                                                                                                               model
DR-7  medium   After a truncated sector the tap update lands   Update of sector N at the first marker at       *planned*: truncated sector
               at a time that depends on engine timing.        least 37,120 samples after N's last sample,     between two full ones
                                                               none from a truncated sector.
DR-8  medium   An early marker both truncates the arriving     The truncated sector's array goes to the new    *planned*: directed top
               sector and retires the oldest, whose jobs are   sector and its jobs are cancelled. A pass
               still reading the array that is overwritten.    starts only if it can end before the sector
                                                               being received ends.
DR-9  medium   A compare-exchange chain merging 64 candidates  Rank-based merge.                               *planned*: synthesis of the
               per clock into the least-reliable list misses                                                   outer decoder at 360 MHz
               the clock.
===== ======== =============================================== =============================================== ===========================

2. Second review
================

A second reading of the plan against the requirements found the cases in the
following table. Each held for the plan as written.

====== ======== =============================================== =============================================== ===========================
ID     Severity Failing case                                    Fix                                             Test
====== ======== =============================================== =============================================== ===========================
DR-10  high     An unconverged sector with many wrong bits has  A BCH correction of an unconverged sector is    ``make test-outer``,
                effectively random syndromes, and one of the    accepted only if the LDPC syndrome of the       hopeless sectors with 30
                17 solution attempts lands in range for about   corrected hard decisions is zero as well.       to 70 wrong bits; top case
                                                                                                                ``outer``
                90% of such sectors. Every candidate zeroes     Otherwise the sector leaves as failed with its
                both syndromes, so the sector would leave as    LLRs.
                good with about 50 wrong bits.
DR-11  high     With input back to back, a younger sector is    The guard is computed from a timeline in which  *planned*: 200-sector run,
                always arriving, and the plain sum of its own   the younger sector's reception and decoding     sectors needing two global
                path and the older sector's pass, end pass,     overlap the older sector's pass, and the        iterations
                outer decoding and frame already exceeds the    older sector's run is capped by the time left.
                allowance, so no second iteration is ever
                granted.
DR-12  high     A weight-2 pattern at strong positions loses    Candidates are tried in order of summed         ``make test-outer``,
                to a false weight-3 candidate at weak ones      \|LLR\| and the first one whose corrected word  weight-2 sweep at \|LLR\|
                unless the bias is large, and a large bias      also satisfies the LDPC checks is taken, so     127 over a bias sweep
                loses the weight-3 patterns that share a        no single bias has to serve both targets.
                syndrome with an in-range pair.
DR-13  medium   After an overflow retires a sector whose run    A run of a sector retired for a full buffer is  *planned*: directed top
                has just started, its result set stays busy     stopped unless its end pass has begun, and the
                long enough that the next overflow also takes   LLRs already stored are reported.
                a result set and turns a decodable sector into
                a status-only overrun.
DR-14  medium   Sixteen layered iterations with per-run         Layers hold an even number of circulants, so    LDPC unit test measures
                overhead take about 5,170 clocks against a      an iteration takes 290 clocks. Overlapping one  clocks per iteration; the
                sector time of 4,640, so the LDPC delivers      sector's end pass with the next run needs a     per-run overhead remains
                about 14 iterations per sector time.            second posterior memory, which is not built.    open
DR-15  low      With column weight 4 the rows of H sum to zero, H is required to have rank 4,095, and so are    LDPC code generator checks
                so full rank is impossible and the parity part  the parity columns. The encoder sets one        both ranks
                cannot be inverted.                             specified parity position to zero.
====== ======== =============================================== =============================================== ===========================
