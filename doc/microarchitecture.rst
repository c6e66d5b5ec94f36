.. ============================================================================
.. microarchitecture.rst : units, storage and internal ports
.. ============================================================================

===============================
Azumaya-RDC Microarchitecture
===============================

1. Units
========

The block is built from the units in the following table. Every unit takes
``clk``, ``rst_n`` and the configuration struct ``azr_cfg_t`` from
``azr_regs``. Port types are defined in ``azr_pkg``.

================== ======================= ==================================================
Unit               Top module              Contents
================== ======================= ==================================================
Intake             azr_intake              FIR, erasure detector and delay line, word
                                           packing, marker handling
Adaptation         azr_lms                 Working taps, per-sector gradient sums,
                                           updates at markers, LMSV and LMSSRC
Sector buffer      azr_sector_buffer       4 sample arrays, 5 result sets, arbiters, one
                                           unit per array kind (azr_buf_samples,
                                           azr_buf_led, azr_buf_lel, azr_buf_data)
Detector           azr_detector            E window engines, job dispatch and port
                                           arbiters (azr_det_dispatch)
LDPC               azr_ldpc                Layered decoder, end pass, syndrome unit
Scheduler          azr_sched               Sector table, grants, retirement, hand-off
Outer decoder      azr_outer               Read pass, least-reliable list, BCH candidates,
                                           LDPC confirmation, sector decision
Output             azr_output              AXI4-Stream framer, beats formed in
                                           azr_output_beat
Registers          azr_regs                APB4 slave, ``azr_cfg_t``, counters, interrupt
================== ======================= ==================================================

2. Conventions
==============

Every request port is a valid and ready pair with a payload struct. A
transfer happens in a clock where both are high. A payload holds while valid
is high and ready low. Event ports (``*_valid`` without ready) are single
clock pulses that the receiver must take.

A buffer read returns its data on the matching response port exactly
``BUF_RD_LAT`` (2) clocks after the request transfer, with a one-clock
response valid pulse. Responses never stall.

3. Storage
==========

Every array of the sector buffer is organized as 145 block columns by four
sub-banks of 64 positions. Position n lies in block column n / 256, sub-bank
(n / 64) mod 4, lane n mod 64. Lane i of a narrow word occupies bits
[W(i+1)-1:Wi] for a field width W. A wide word is the four sub-bank words of
one block column, sub-bank 0 in the least significant bits. A sample array
field is {raw sign, erasure, sample[7:0]}, sample in the low bits.

Each sub-bank is an ``azr_ram_sp`` instance, a single-port RAM with one
clock read latency, no write mask, and no reset of its contents. The array
arbiter grants one access per clock, either one narrow access or one wide
access, with fixed priority in the order of the following table.

============== ====================================== ==========================================
Array          Agents, highest priority first         Port types
============== ====================================== ==========================================
Sample         Intake write, detector read            azr_smp_wr_t, azr_smp_addr_t
Le_det         LDPC wide read, detector write,        azr_set_wide_addr_t, azr_led_wr_t,
               output narrow read, outer narrow read  azr_set_addr_t, azr_set_addr_t
Le_ldpc        LDPC wide write, detector read,        azr_lel_wrw_t, azr_set_addr_t,
               output narrow read, outer narrow read  azr_set_addr_t, azr_set_addr_t
Data area      LDPC wide write, outer narrow write,   azr_dat_wrw_t, azr_set_addr_t with a
               output wide read                       64-bit word, azr_set_wide_addr_t
============== ====================================== ==========================================

The intake write has no ready. It is always granted, and the intake issues
at most one write every 64 / P clocks. The data area holds the 129
information columns only. The outer decoder and the output have read ports
of their own, so the output's LLR frame of one sector never waits for the
read pass of the next. They meet on one array only when both work on the
same result set, which the hand-off order rules out for the read pass.

4. Internal ports
=================

4.1 Intake and scheduler
------------------------

``azr_intake`` reports ``azr_intake_evt_t`` every clock. ``start`` pulses
when a marker is accepted (with ``trunc`` set in the same clock if the
previous sector was short). ``done`` pulses when the sector's 580th word has
been written. ``words`` counts the words of the current sector already
written and is valid from the clock after ``start``. The scheduler answers a
``start`` with ``smp_sel`` for the new sector in the next clock and holds it
until the next ``start``. The intake reads ``smp_sel`` when it writes a
sector's first word, which is at least 64 / P clocks after ``start``.

Samples reach the sample array through the erasure detector's delay line, so
``evt`` follows the equalizer input by that delay. ``in_beat`` and ``in_mark``
show a beat and an accepted marker at the equalizer input, where ``azr_lms``
switches the working taps (``taps``). ``mark_pending`` is set while an
accepted marker is still in the delay line, and STATUS.IDLE waits for it.
The scheduler reports each new sector's tag (``alloc_valid``, ``alloc_tag``)
so that ``azr_lms`` can follow its first-pass jobs, and copies ``lms_valid``
and ``lms_source`` into the sector's entry at its marker. ``alloc_cancel``
is set with ``alloc_valid`` when the set's previous occupant gets a
``cancel`` after the marker clock: an overrun victim in any detector pass,
first or later, begun or not, and a truncated or stopped occupant whose
cancel has not been sent yet. ``azr_lms`` then takes the next ``cancel``
of that tag for the previous occupant and not as the end of the new
sector's first pass. Without ``alloc_cancel`` the previous occupant's first
pass has completed, and when its last ``job_done`` is still being summed,
that occupant keeps the set's sums for one more clock and gives its update.

The scheduler takes a marker in the clock of ``evt.start``, and every
decision of the marker (truncation, result set, sample array, the victims
of Section 4.3) is written into the sector table at that clock's edge. The
marker leaves the input register after one clock, the equalizer after four
more and the guard delay line after B = ceil(``GUARD_BEFORE`` / P) further
sample beats, and ``evt.start`` follows one clock later. The scheduler
therefore takes a marker 6 + B clocks after the clock of its beat at the
port when a sample beat arrives in every clock, or 6 clocks after the Bth
sample beat that follows the marker's beat in general.

4.2 Scheduler and detector
--------------------------

``job`` (``azr_job_t``, valid and ready) asks the detector to run one
segment. The detector takes a job when an engine is free. ``job_done``
(``azr_job_done_t``, event) reports the job's last Le_det word written.
``cancel`` with ``cancel_tag`` (event) stops every queued or running job of
that sector. No write of a cancelled job reaches the buffer after the clock
that follows ``cancel``, and no ``job_done`` is reported for it. An a priori
read of a cancelled job that is waiting for ``lel_rd_ready`` is withdrawn in
the ``cancel`` clock, and no new read is issued for the job after it. Every
cancelled job leaves its engine within the bound of Section 7.3.
``job_done`` of a first-pass job carries the job's gradient sums and the
terms at its segment boundary, which ``azr_lms`` combines.
The detector reads the result set whose index equals the job's tag.
The scheduler withdraws an offered job (``job_valid`` falls without a
transfer) when its sector has been stopped, retired or cancelled, so a job
that has not started is never started afterwards. A job of a sector that a
marker truncates, or whose result set or sample array the marker gives to
the new sector, is no longer offered in the clock after the marker, so it
cannot start once the array or set has changed hands. A job taken in the
marker clock itself is cancelled as a started job. A sector that a marker
retires because it takes the last free result set (Section 4.3) has its
offered job withdrawn from the clock after the marker, like a stopped
sector, and its started jobs run to their ``job_done``.

A first-pass job for segment j is issued when the sector's words up to
segment end + 32 positions (or the sector end) are written.

4.3 Scheduler and LDPC
----------------------

``run`` (``azr_run_t``, valid and ready) commits a run on the result set
``tag``, with ``first`` set for the sector's first run. The decoder takes a
run while the previous one still iterates and loads its Le_det into the
idle posterior memory, so from the scheduler's view the run has started
once it is taken. The scheduler offers a first run whenever it is ready,
and a later run only while the decoder holds ``later_ok`` (level) high.
``later_ok`` high implies that a run offered in that clock is taken in that
clock, and it stays high until a run is taken (Section 8.1). A later run
that is iterating while a first run waits ends with its end pass after at
least ``YIELD_ITERS`` (2) iterations and at most two iterations past the
one it was reading, and ``run_done`` reports it with ``yielded`` set
(Section 8.2). The scheduler treats a yielded run like any other
unconverged run. ``run_done`` (``azr_run_done_t``, event) follows the run's
end pass. ``syndrome`` (``azr_syndrome_t``, event) carries s1 and s3 of the
end pass to the outer decoder no later than ``run_done``. ``stop`` with
``stop_tag`` (event) asks the run of that tag, whether it iterates or waits
for the lanes, to end after its current iteration. At least one iteration
is made, the end pass follows as usual, and ``run_done`` reports the
iterations made with ``stopped`` set and ``converged`` set when that
iteration was clean. A stop for a run whose outcome is already decided, or
for a tag with no run, is ignored.

A run is offered only while its sector is not stopped and no stop for it
is due in that clock. A sector whose stop takes effect before its run is
offered is retired with RSN 3 and no run, so a stop in its first pass leaves
ITERS at 0 and the sector without an end pass. An offered run is never
withdrawn. When its sector is stopped or loses its sample array before the
decoder has taken it, the scheduler sends the stop two clocks after the
transfer.

A later run that yields to a first run (Interface Specification, Section
6.3) reports ``run_done`` unconverged below its cap with ``stopped`` clear.
The scheduler treats it as any run that ended unconverged. Its iterations
are recorded, the decoder part of the credit pool is charged its
``clocks``, and the sector is decided ``DECIDE_LAT`` clocks later by the
global iteration limit and the credit pool. Only first runs make a sector a
candidate for stop times, so a yield does not change the candidates. The
cover point ``c_later_run_yield`` of ``azr_sched_run`` counts such runs.

A marker that takes the last free result set, leaving none free, retires
the oldest sector that is still decoding, other than the sector that the
marker truncates. A sector already stopped, a buffer-full victim and one
retired by an earlier such marker are no longer decoding. The entry is
marked ``overflow`` and winds down as a stopped sector does, with RSN 4 and
no stop clock. An offered job is withdrawn, started jobs run to their
``job_done`` and a cut pass is reported by its completed segments. A ready
run that has not been offered is dropped, and the sector is retired at
once. A run that is offered or iterating is stopped once taken, and the
sector is retired at its ``run_done``, with RSN 0 when the run converged.
A sector whose unconverged run has reported and waits for its decision is
retired by that decision, with RSN 1 or 2 when those rules apply and RSN 4
otherwise. The sample array goes back in the marker clock unless the
sector is in a pass, in which case it goes back when its started jobs have
reported. When the same marker finds every sample array taken, the oldest
holder of an array is retired by the buffer rule as well, unless it is the
sector just chosen, which then follows the buffer rule alone.

A marker that finds no free result set overruns the oldest sector that
holds a set and whose status beat has not been presented (Interface
Specification, Section 6.2). Each entry has a ``presented`` flag, which
``present_valid`` with the entry's tag sets while the entry has been handed
off. The marker decision takes the flags and the ``present_valid`` of its
own clock, so it sees every status beat presented in a clock up to the
marker clock less the delay from the port to ``present_valid``. With
``present_valid`` in the clock of the first TVALID of the status beat, that
is the clock m + PRESENT_LAG of the specification, where m is the clock of
the marker's beat. When every holder has been presented, the new sector is
its own victim and leaves as status only with GI 0.

The victim may be in any state. One that is still decoding has its queued
and running jobs cancelled as for a truncated sector. When it has a run
offered or taken, that run goes on without a table entry (an orphan run).
It is stopped once taken, and its ``run_done`` is dropped. Its end pass
still writes Le_ldpc and the data area of the set, so the new sector
offers no detector job until that ``run_done`` has arrived. The wait ends
after the runs the decoder took before the orphan run and one iteration and
the end pass of the orphan run itself. The new sector's samples are written
into its own sample array meanwhile, so the input never stalls, and its
first-pass jobs then start in segment order with every segment whose words
are stored. A first-pass job of that sector is therefore ready later than
Section 6.3 of the specification states, by the length of the wait.

A victim that has not been handed off leaves through the status queue with
the GI and ITERS that its entry holds at the marker. A victim that has been
handed off is abandoned. ``abandon_valid`` with its tag goes to the outer
decoder and the output in the clock after the marker, and they send its
frame as status only in its place. A victim that still waits in the
hand-off register is abandoned in the clock after the outer decoder takes
it, so the abandon never comes ahead of the sector. The victim therefore
leaves exactly once and in sequence order.

4.3.1 Scheduler structure
~~~~~~~~~~~~~~~~~~~~~~~~~

``azr_sched`` connects the units of the scheduler. The sector table
(``sect_q``, one entry per result set) and every state change of an entry
are held in ``azr_sched_table``. The submodules are listed in the
following table.

===================== =================================================================
Module                Work
===================== =================================================================
azr_sched_table       Sector table and ages, entry classes, the buffer rule, segment
                      readiness, the decision on another global iteration, the
                      presented flags and the clock stamps
azr_sched_arrival     Marker decisions (truncation, overrun, buffer-full and last-set
                      victims, sample array of the new sector), the sector being
                      received
azr_sched_dispatch    Job order (urgent later pass, first passes, later passes),
                      withdrawal of offered jobs, later-pass jobs held back near a
                      stop time, cancels and live job reports
azr_sched_run         Run order (first runs, then later runs), outstanding runs and
                      stop requests
azr_sched_stop        Deadlines, the stop time of every candidate, the stop of every
                      older sector whose earliest stop time is reached and the
                      sectors whose earliest stop time is within a job
azr_sched_credit      Credit pool and the buffer time of an urgent later pass
azr_sched_handoff     Status queue, the in-order hand-off register and the abandon of
                      a handed-off overrun victim
===================== =================================================================

The stop unit holds for each entry the clocks left to its own stop time
A_Y - STOP_BASE (Interface Specification, Section 6.5), which falls by one
each clock. A marker sets it for a sector whose last word is a whole sector
away. While the sector is received, each word count that the intake reports
proves the beats of the counted words and the guard beats behind them, which
were on ``adc_data`` 7 clocks before the count is read. The unit takes the
deadline from those beats alone, so it is never earlier than the deadline at
the ports and later by at most 7 + WORD_CLOCKS - 1 clocks. The count rises
by one word at a time, so the value of the next count is formed before it
arrives. The clock in which the last word is stored gives the deadline
exactly. The unit keeps the latest value, so the clocks left fall by one per
clock at most and a stop time never moves earlier.

Three further stages hold for each pair of an older sector and a younger
entry the distance d of their sequence numbers, d times OUTER_CLOCKS, and
that cost plus JOB_CLOCKS and a margin. In each clock every older
sector is compared with every candidate younger than it. ``stop_due`` is
set in the next clock when the clocks left of some candidate are at most
the cost of the pair, and ``stop_near`` when they are at most the cost plus
JOB_CLOCKS plus 10 + WORD_CLOCKS clocks. That margin covers the lead of
the deadline and the clocks from the comparison to a job offer, so
``stop_near`` rises no later than the specification's rule requires. A new
entry is compared only two clocks after its marker, when its costs are
ready, and counts as near for every older sector until then. Each stage
holds one subtraction or comparison of 21 bits. The stop takes effect in
the clock in which ``stop_due`` is set. The clocks from the specification's
stop time to that clock are given in the following table.

=================================================== ========== ==========
Term                                                Large      Small
=================================================== ========== ==========
Lead of the deadline held over the one at the ports 0 to 14    0 to 22
Comparison to ``stop_due``                          1          1
Longest delay from the stop time to the stop        15         23
=================================================== ========== ==========

The lead holds at any beat rate, and the delay holds at full rate. Each
clock without a beat between the stop time and the stop adds one clock,
because until the word count moves the unit cannot tell a missing beat from
one still in the intake. A candidate whose
stop time is already due at its marker, which needs a distance of at least
5 (large) or 10 (small) at ``LATENCY_ALLOW`` 0, stops the older sector 3
clocks after its marker reaches the scheduler, which is INTAKE_DELAY - 1
clocks after the marker on ``adc_data``.

The dispatch offers a job of a later pass only while its sector's
``stop_near`` is clear. An offered later-pass job whose sector's
``stop_near`` rises is withdrawn and parked. The table has already counted
its segment, so the parked job is offered again before any other job of its
sector once ``stop_near`` is clear, without being counted again
(``job_count_oh``), and it is dropped with its sector's pass. First-pass
jobs are not held back. Assertions check that no later-pass job is offered
in the clock after ``stop_near`` was set for its sector and that no
later-pass job of a sector has started without its ``job_done`` in the
clock in which the sector's stop takes effect.

The decision on another global iteration waits ``DECIDE_LAT`` (3) clocks
after ``run_done`` so that the credit pool has taken the run's charge.

Table reads by tag go through a view of eight entries, the tag's range,
whose entries 5 to 7 are zero. An assertion checks that no tag beyond the
table reaches the scheduler. The selection functions (the oldest entry of a
mask by the age order, the lowest entry of a mask and the index of a one-hot
mask) are defined once in ``azr_sched_pkg`` over the same range of eight
entries. Each unit widens its masks and age order to that range and cuts
the result back to its own table size.

The scheduler and each of its submodules take the size parameters in the
following table, with the build's values as defaults. The tag, array and
word selects are as wide as these sizes need. The table entries and the
request and response structs keep the build's field widths, and an
elaboration error is raised for a size that does not fit them.

============== ================= ============================================
Parameter      Default           Meaning
============== ================= ============================================
ARRAYS         ``SAMPLE_ARRAYS`` Sample arrays of the sector buffer
SETS           ``RESULT_SETS``   Result sets, one table entry each
SECTOR_LEN     ``SECTOR_CLOCKS`` Clocks of a sector at line rate
============== ================= ============================================

The clocks of a sector's stages (segment jobs, LDPC iterations and run
overhead, outer decoding, frames, credits and the urgent pass time) are
given for a full sector and scaled by ``SECTOR_LEN`` over
``SECTOR_CLOCKS``, so a scheduler built for short sectors keeps the
proportions of its bounds. The sector has ``SECTOR_LEN`` over
``WORD_CLOCKS`` words, which are divided among the 32 segments as evenly
as whole words allow. At the defaults every constant equals the value of
the Interface Specification, Section 6.4, and the behaviour is that of the
build.

4.4 Scheduler, outer decoder and output
---------------------------------------

``handoff`` (``azr_handoff_t``, valid and ready) passes retired sectors in
sequence order to ``azr_outer``, which completes OUT, BCH and CORR and issues
``frame`` (``azr_frame_req_t``, valid and ready) to ``azr_output``. The
scheduler loads its hand-off register only while the register is empty and
``handoff_ready`` is high, and the entry counts as handed off from the
load. The outer decoder keeps ``handoff_ready`` high until it takes a
hand-off, so a sector is taken in the clock after its load and an overrun
victim found in the register is abandoned at once. Both records carry the
sector's segment mask and clock stamps, which the output sends in the
schedule beat, and the ``end_pass`` flag. When ``end_pass`` is 0 the outer
decoder and the output take every Le_ldpc value they read as 0. The output
flips the CORR positions of an OUT 1 frame as it makes the data beats.
``set_free`` with ``set_free_tag`` (event) returns a result set when the
last beat of the sector's frames has been taken. The output reads the data
area by wide reads and the LLR arrays by narrow reads.

4.4.1 Presentation and abandon
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The output reports each status beat of a full sector frame, the only frames
that hold a result set, when it first appears on the stream. ``present``
with ``present_tag`` (event) is high in the first clock in which
``m_axis_tvalid`` is high with that status beat on the bus, and in no other
clock. The beat and the event are loaded by the same edge, so the scheduler
samples the event at the edge that would first transfer the beat. A status
beat that waits for TREADY is reported once. Status-only frames are never
reported.

``present_hold`` (input) holds presentation back. While it is high in a
clock, no status beat of a full sector frame is loaded for the next clock,
so none is presented for the first time in the clock after a clock with
``present_hold`` high. Beats of frames already on the stream, status-only
frames and LLR frames go on. With the hold raised, the reports received up
to and including the clock in which it was raised name every status beat
that has been presented.

``abandon`` with ``abandon_tag`` (event) goes to both the outer decoder and
the output, and gives up the sector that holds that result set, because a
marker has given the set to a new sector. The unit that holds the sector
turns it into a status-only frame with OUT 3, RSN 6, BCH 0 and every CORR
position 0xFFFF, keeping SEQ, GI, ITERS, ERASED, LMSV and LMSSRC, with no
LLR frame and no ``set_free``. The following table lists where an abandon in
clock a takes effect.

=============================================== ==============================================
Sector at clock a                               Effect
=============================================== ==============================================
Hand-off offered and taken in clock a           The outer decoder takes it as abandoned and
                                                issues no read
Outer decoder, read pass or candidate search    Reads and data-area writes stop, words in
                                                flight are dropped, status-only request issued
Outer decoder, decision or request waiting      Status-only request issued
Request taken by the output in clock a          The output turns the request as it takes it
Output, request queued, or frame selected and   Request turned, data-area reads stop, words
its status beat not yet made                    already read are dropped
Output, status beat on the bus in clock a or    No effect, the frame goes out whole
before
Sector not held by either unit                  No effect
=============================================== ==============================================

Neither unit issues a read or write of the set in any clock after clock a.
A read or write may still be taken in clock a itself, and the words that
answer reads taken up to clock a are dropped when they arrive.
``a_abandon_no_read`` in ``azr_output`` and ``a_abandon_no_access`` in
``azr_outer`` assert it.

The scheduler chooses the victim in the marker clock from the presentations
reported up to and including that clock, and ``azr_top`` raises
``present_hold`` in that clock from the marker event. No status beat of a
full frame is therefore presented for the first time in the clock after the
marker, which is the clock in which the abandon of a victim held by the
outer decoder or the output arrives (Section 4.3). That victim's status
beat is not on the stream in that clock, so the abandon takes effect, and
no read of its set is taken later than the clock after the marker clock
m + PRESENT_LAG of the Interface Specification (Section 6.2), within its
ABANDON_CLOCKS. A victim that still waits in the hand-off register is
abandoned after the outer decoder has taken it, and the outer decoder's
rows of the table then apply.

The scheduler counts clocks in a 32-bit register that holds 1 at the first
edge with ``rst_n`` high and rises by one at every edge. An entry stamps the
clocks of the following table, each the clock whose edge writes the event
into the sector table. They are 0 in a new entry and reach the schedule
beat through the hand-off.

=========== ==================================================================
Stamp       Clock written
=========== ==================================================================
RUN0CLK     The clock of the ``run_done`` of the sector's first run, which
            is also the clock in which an unconverged first run ends the
            sector's candidacy for stop times
STOPCLK     The clock in which ``stop_due`` first reaches the entry while it
            decodes, from which no job or run is offered to it. A sector
            retired by a marker that takes the last free set, a buffer-full
            victim and a truncated sector keep 0.
RETCLK      The clock in which the entry is marked retired. With RSN 0 it is
            the clock of ``run_done``. With RSN 1 and 2 it is also the clock
            of ``run_done``, although the entry is marked ``DECIDE_LAT``
            clocks later. After a stop it is the clock after the last
            started job has reported, the clock of the stopped run's
            ``run_done``, or the clock after the stop when no job or run was
            left. A sector that a last-set marker retires keeps the marker
            clock while it winds down. A buffer-full victim is stamped with
            the marker clock, also when its run goes on and is reported
            later (with RSN 0 when that run converges), unless an earlier
            last-set marker has stamped it.
=========== ==================================================================

4.5 Counters
------------

``azr_output`` raises ``azr_events_t`` pulses when a status beat is taken,
and ``azr_sched`` raises ``sector_in`` and ``lost``. ``azr_regs`` ORs the
event structs and counts.

5. Module ports
===============

The unit top modules have exactly the ports below, in addition to ``clk``,
``rst_n`` and ``cfg`` (``azr_cfg_t``, input). In the sector buffer, the outer
decoder and the output every request and record type is a type parameter,
and the type given is its default. A request port ``x`` is the
signal triple ``x_valid``, ``x_ready`` and ``x`` (payload). A response port
``x_rsp`` is ``x_rsp_valid`` and ``x_rsp_data``. An event ``x`` is
``x_valid`` and ``x`` (payload).

5.1 azr_intake
--------------

============== ===== ======================== ===================================
Port           Dir   Type                     Notes
============== ===== ======================== ===================================
adc_valid      in    logic                    top-level port
adc_start      in    logic                    top-level port
adc_data       in    logic [6*P-1:0]          top-level port
smp_sel        in    logic [SMP_SEL_W-1:0]    from the scheduler
taps           in    FIR_TAPS x TAP_W         working taps from azr_lms
evt            out   azr_intake_evt_t         to the scheduler
in_beat        out   logic                    beat at the equalizer input
in_mark        out   logic                    accepted marker there
mark_pending   out   logic                    marker in the delay line
smp_wr_valid   out   logic                    always granted
smp_wr         out   azr_smp_wr_t
============== ===== ======================== ===================================

5.2 azr_sector_buffer
---------------------

============================== ===== ==================================== ======================
Port                           Dir   Type                                 Agent
============================== ===== ==================================== ======================
smp_wr_valid, smp_wr           in    azr_smp_wr_t                         intake
det_smp_rd (request)           in    azr_smp_addr_t                       detector
det_smp_rsp                    out   logic [SMP_WORD_W-1:0]               detector
det_led_wr (request)           in    azr_led_wr_t                         detector
det_lel_rd (request)           in    azr_set_addr_t                       detector
det_lel_rsp                    out   logic [LEL_WORD_W-1:0]               detector
ldpc_led_rd (request)          in    azr_set_wide_addr_t                  LDPC
ldpc_led_rsp                   out   logic [LED_WIDE_W-1:0]               LDPC
ldpc_lel_wr (request)          in    azr_lel_wrw_t                        LDPC
ldpc_dat_wr (request)          in    azr_dat_wrw_t                        LDPC
out_led_rd (request)           in    azr_set_addr_t                       output
out_led_rsp                    out   logic [LED_WORD_W-1:0]               output
out_lel_rd (request)           in    azr_set_addr_t                       output
out_lel_rsp                    out   logic [LEL_WORD_W-1:0]               output
out_dat_rd (request)           in    azr_set_wide_addr_t                  output
out_dat_rsp                    out   logic [DAT_WIDE_W-1:0]               output
outer_led_rd (request)         in    azr_set_addr_t                       outer decoder
outer_led_rsp                  out   logic [LED_WORD_W-1:0]               outer decoder
outer_lel_rd (request)         in    azr_set_addr_t                       outer decoder
outer_lel_rsp                  out   logic [LEL_WORD_W-1:0]               outer decoder
outer_dat_wr (request)         in    azr_set_addr_t, outer_dat_wr_data    outer decoder
                                     logic [WORD_POS-1:0]
============================== ===== ==================================== ======================

5.3 azr_detector
----------------

========================= ===== ==================================
Port                      Dir   Type
========================= ===== ==================================
job (request)             in    azr_job_t
job_done (event)          out   azr_job_done_t
cancel (event)            in    logic [SET_SEL_W-1:0] (cancel_valid, cancel_tag)
smp_rd (request)          out   azr_smp_addr_t
smp_rsp                   in    logic [SMP_WORD_W-1:0]
led_wr (request)          out   azr_led_wr_t
lel_rd (request)          out   azr_set_addr_t
lel_rsp                   in    logic [LEL_WORD_W-1:0]
========================= ===== ==================================

5.4 azr_ldpc
------------

========================= ===== ==================================
Port                      Dir   Type
========================= ===== ==================================
run (request)             in    run_t, default azr_run_t
run_done (event)          out   run_done_t, default azr_run_done_t
stop (event)              in    stop_valid, stop_tag
later_ok                  out   logic, a later run may be offered
syn (event)               out   syndrome_t, default azr_syndrome_t
led_rd (request)          out   led_rd_t, default azr_set_wide_addr_t
led_rsp                   in    logic [LED_WIDE_W-1:0]
lel_wr (request)          out   lel_wr_t, default azr_lel_wrw_t
dat_wr (request)          out   dat_wr_t, default azr_dat_wrw_t
========================= ===== ==================================

The request and response types are type parameters of ``azr_ldpc``, with
the package structs as defaults.

5.5 azr_sched
-------------

========================= ===== ==================================
Port                      Dir   Type
========================= ===== ==================================
evt                       in    azr_intake_evt_t
smp_sel                   out   logic [ARRAY_W-1:0]
job (request)             out   azr_job_t
job_done (event)          in    azr_job_done_t
cancel (event)            out   cancel_valid, cancel_tag
run (request)             out   azr_run_t
later_ok                  in    logic, from the LDPC
run_done (event)          in    azr_run_done_t
stop (event)              out   stop_valid, stop_tag
handoff (request)         out   azr_handoff_t
set_free (event)          in    set_free_valid, set_free_tag
present (event)           in    present_valid, present_tag
abandon (event)           out   abandon_valid, abandon_tag
idle                      out   logic, no sector held and output idle
receiving                 out   logic
held                      out   logic [3:0]
events                    out   azr_events_t, sector_in and lost only
output_busy               in    logic
alloc_valid, alloc_tag    out   new sector's tag, to azr_lms
alloc_cancel              out   logic, with alloc_valid: a cancel of
                                the set's previous occupant follows,
                                to azr_lms
lms_valid, lms_source     in    from azr_lms
========================= ===== ==================================

5.6 azr_outer
-------------

========================= ===== ==================================
Port                      Dir   Type
========================= ===== ==================================
syn (event)               in    azr_syndrome_t
handoff (request)         in    azr_handoff_t
abandon (event)           in    abandon_valid, abandon_tag
frame (request)           out   azr_frame_req_t
led_rd (request)          out   azr_set_addr_t
led_rsp                   in    logic [LED_WORD_W-1:0]
lel_rd (request)          out   azr_set_addr_t
lel_rsp                   in    logic [LEL_WORD_W-1:0]
dat_wr (request)          out   azr_set_addr_t, dat_wr_data logic [WORD_POS-1:0]
========================= ===== ==================================

5.7 azr_output
--------------

========================= ===== ==================================
Port                      Dir   Type
========================= ===== ==================================
frame (request)           in    azr_frame_req_t
abandon (event)           in    abandon_valid, abandon_tag
present_hold              in    logic, no new status beat of a full frame
dat_rd (request)          out   azr_set_wide_addr_t
dat_rsp                   in    logic [DAT_WIDE_W-1:0]
led_rd (request)          out   azr_set_addr_t
led_rsp                   in    logic [LED_WORD_W-1:0]
lel_rd (request)          out   azr_set_addr_t
lel_rsp                   in    logic [LEL_WORD_W-1:0]
m_axis_tvalid ... tdest   out   top-level ports, tready in
present (event)           out   present_valid, present_tag
set_free (event)          out   set_free_valid, set_free_tag
events                    out   azr_events_t
busy                      out   logic, a frame is being sent or queued
========================= ===== ==================================

5.8 azr_regs
------------

========================= ===== ==================================
Port                      Dir   Type
========================= ===== ==================================
paddr ... pslverr         -     top-level APB ports
cfg                       out   azr_cfg_t
idle, receiving, held     in    from the scheduler
events                    in    azr_events_t, OR of scheduler and output
irq                       out   logic
========================= ===== ==================================

6. Outer decoder
================

``azr_outer`` takes one sector at a time in hand-off order. A status-only
or converged sector is decided from the syndromes of its end pass and
leaves two clocks after the hand-off. An unconverged sector goes through
the steps below, each pipelined at one word or one candidate per clock.

================== ====================== ===================================================
Step               Module                 Work
================== ====================== ===================================================
Read pass          azr_outer_read,        580 paired narrow reads of Le_det and Le_ldpc,
                   azr_outer_fetch        r = sat(Le_det + Le_ldpc, 127) per lane, hard
                                          decisions written back to the data area, s1 and
                                          s3 per block column, and the check vector U
Check count        azr_outer_read         \|U\| counted one 64-bit chunk per clock
Least reliable     azr_outer_lrp          Rank of each lane in its word by 64 x 64
                                          comparisons, the word's 16 least by rank, and a
                                          merge with the list by rank
Solve              azr_outer_solve,       The closed form and 16 trials: element of the
                   azr_gf_exp,            list entry, s1^3, inverse, c, trace, the quadratic
                   azr_gf_inv,            root by a constant matrix, and positions by two
                   azr_gf_log             discrete logarithms
Select             azr_outer_select       Reads of \|r\| at the roots, look-up of each
                                          position's four checks in U, score, count of
                                          unsatisfied checks after the flips, support of
                                          each position, syndromes of the flipped
                                          positions, least (score, entry)
Explanation        azr_outer_explain      Checks R left by the closed form in 4,096 flops,
                                          three passes of one parity block column per
                                          clock: four rows of R rotated into position
                                          order, parity positions with two checks in R
                                          flipped, the rows written back, and a reduction
                                          of R
================== ====================== ===================================================

Every word of column c adds to U, for each circulant (r, s) of the column,
its bits rotated by s - 64 sb into block row r. U stays in flops (4,096 bits)
until the next sector. While the root reads run, the select unit looks up the
four checks of each candidate position in U, one position per clock through
four 4,096-to-1 multiplexers, and keeps the membership bits per candidate.
The confirmation pipeline then cancels checks that occur an even number of
times among the candidate's 12 and counts the remaining checks outside U (a)
and inside U (b). Alongside the cancellation, it marks the candidate
supported when every position it holds has at least three of its four
checks in U. A candidate passes when the sums of its elements and their
cubes equal s1 and s3 and either \|U\| + a <= CHECK_LIMIT + b, or it is
supported with \|U\| + a <= 24 + b (SUPPORT_LIMIT). Every candidate goes
through the confirmation, and the passing one of least (score, entry) is the
one that the ranked search of the specification applies, so no sort is
needed. The entry is 0 for the closed form and 1 + t for trial t. The
closed form retires first, so when its syndromes match but it does not
pass, it is held as a stand-in and the first passing trial replaces it
whatever their scores.

The explanation scan (``azr_outer_explain``) decides whether the closed form
is explained, as defined in the Azumaya-RDC Interface Specification, Section
5.7. It starts in the clock after the closed form is collected and runs the
three passes as 48 steps, one parity block column per clock in the order
``EXPLAIN_ORDER`` of ``azr_outer_pkg``. The left set R is held in 4,096
flops, one row of 256 checks per block row. A row is taken from U, with the
closed form's check in it flipped by a decoder per position, the first time
a step reaches it, and from the held set after that. Every block row has a
parity circulant, so the first pass takes every row.

Each step has two stages. The first reads the column's four rows through
16-to-1 multiplexers and rotates them by their circulant shifts, so that
lane j holds the check of position j. The second marks the positions with at
least two of their four checks in R, flips those lanes in all four rows,
rotates the rows back and writes them to the held set. The write of one step
and the read of the next fall in the same clock. Neighbours in
``EXPLAIN_ORDER`` have no block row in common, so the read never needs the
write, and every step sees R after the flips of the one before, as the
specification requires. The package order is checked at elaboration, and the
assertion ``a_read_write_apart`` checks the rows in simulation.

The held set is reduced to 64 chunk flags and then to the result, so the
result is ready 54 clocks after the closed form is collected. The score
phase cannot end sooner than 69 clocks after that clock, so the scan adds no
clock to the outer decoding. The confirmation still waits for a result that
is not ready, and the assertion ``a_explain_ahead`` checks in simulation
that it never has to. An explained closed form passes the LDPC test and
settles the choice, and no trial that retires after it replaces it.

The read pass uses the syndrome unit of the LDPC end pass
(``azr_ldpc_bch``), which adds the coset syndromes ``BCH_COSET_S1`` and
``BCH_COSET_S3`` of ``azr_gf_pkg`` to its result, so s1 and s3 are those of
the word minus the coset in both places. The hand-off's ``end_pass``
flag gates the Le_ldpc half of every sum, in the read pass and in the root
reads alike.

The read pass takes about 600 clocks and the rest about 170, well inside
one sector time. Converged sectors behind an unconverged one wait for it,
which keeps the hand-off order.

An abandon of the sector in hand (Section 4.4.1) during the read pass or the
candidate search withdraws the read pass or the root reads, clears the data
writes still queued, and sets the paired-read unit (``azr_outer_fetch``) to
drain. The drain issues no read, takes every word that arrives for the reads
already taken, Le_det and Le_ldpc halves alike, and ends when no read is in
flight. The decoder then waits until the candidates still coming from the
solver have been collected, so the next sector's syndromes never meet an old
candidate, decides the sector as status only and issues its request. This
takes a few clocks after the read pass and up to about 170 clocks in the
candidate search. In the decision clock and while the request waits, the
abandon changes the request in place, which is the one case in which a
waiting request changes.

7. Detector
===========

``azr_detector`` passes each job to one of its E engines
(``azr_det_engine``) and arbitrates the engines' sample reads, a priori
reads and Le_det writes round robin. Its job, completion and buffer port
types are the type parameters ``job_t``, ``job_done_t``, ``smp_rd_t``,
``lel_rd_t`` and ``led_wr_t``, which default to the package structs of
Section 5.3. An idle engine is preferred. Otherwise a job goes to an engine
whose running job is in its last four windows, and waits there as the
engine's second job.

``azr_detector`` holds the engines and one module for the rest of the unit,
``azr_det_dispatch``. That module picks the engine of each job, holds jobs
off for 64 clocks after reset while the ideal table (``azr_det_ideal``)
fills, forms the target sums, and turns the two fields of ``SCALE`` into
factors of 1 to 8 (Section 7.5). It arbitrates the three buffer ports
with one ``azr_det_arb`` each, routes each read response to its engine
``BUF_RD_LAT`` clocks after the request, and reports a job done in the
clock after its last Le_det write is taken, unless the job is cancelled in
that clock. Its engine-side ports carry the prefix ``eng_`` and are packed
arrays of E entries.

7.1 Engine
----------

An engine holds two job contexts and a ring of six window buffer words. A
loader reads each job's words into the ring in order, one word before the
segment for the forward acquisition and one after it for the last backward
acquisition, and requests the a priori word of each later-pass word. The
slot sequencer (``azr_det_slot``) starts a slot of 64 clocks when the words
it needs are present. In one slot the forward run takes one window, the
backward run takes the window forwarded in the slot before, and the
acquisition unit runs the backward acquisition of the forwarded window in
the first 32 clocks and the next job's forward acquisition in the last 32.
The next job's first window therefore follows the last window of the
running job in the next slot, and back-to-back jobs leave no idle slot.

The modules of an engine are listed in the following table.

=================== =========================================================
Module              Contents
=================== =========================================================
azr_det_engine      Job contexts, ring state, loader, cancel and drop
azr_det_slot        Slot sequencer
azr_det_datapath    Window buffer, branch metric units, four recursions,
                    forward-metric store, extrinsic output with its scale
azr_det_alpha_mem   Forward-metric store with its write stage and bypass
azr_det_writer      Output words, Le_det writes, tap gradient sums
=================== =========================================================

7.2 Forward-metric store
------------------------

The forward metrics of a window (64 positions of 16 metrics of 14 bits)
are kept in ``azr_ram_2p``, a two-port RAM with one read and one write port
and one clock of read latency. Windows alternate between rising and falling
addresses, so the backward run of a window reads each address just before
the forward run of the next window needs it. The store is read one clock
ahead of the backward step, and each forward metric is written one clock
after it is formed. A read therefore precedes the write of its address by
two clocks, and a read and a write never meet on one address in one clock,
which the wrapper asserts.

The metrics of a window's last position are formed in the clock before the
backward run starts on them. They are held in a bypass register, which the
backward run takes in place of a read, and they are never written to the
store.

With ``AZR_SYNTH_MACROS`` defined, ``azr_ram_2p`` maps arrays of more than
4,096 bits onto fakeregfile_64x64 macros, four side by side for one
engine's store of 224 bits. Otherwise it is a behavioural array. The macro
model used in simulation is ``dv/ram/fakeregfile_64x64.sv``.

7.3 Cancel
----------

A cancel that leaves an engine with no live job flushes it in the
``cancel`` clock. The engine then takes no job for 16 clocks, while its
pipeline drains, and values that leave the pipeline in that time are
dropped.

A cancelled job that shares its engine with a live job is dropped at the
next slot boundary. Its remaining forward windows and its pending backward
run are not issued, its ring words are freed, and its context is released.
The ring words of one job are contiguous, so they are taken from the head
of the ring when they come before the live job's words and from the tail
otherwise. Output words that the job still holds are marked and discarded,
and the mark stays with the word after the context holds a new job. The
live job continues unchanged, and a waiting live job starts in the slot that
follows the drop.

A cancelled job's context is released at most 64 clocks after the clock
that follows ``cancel``, which ``a_cancel_bound`` in ``azr_det_engine``
asserts.

Every read carries its ring entry and the parity of that entry's
allocation. A response whose parity differs from the entry's, or that
arrives while its entry is allocated again, is ignored, so a response to a
dropped or flushed job never reaches a new job's words, and no drop or
flush waits for outstanding reads. An a priori read of a cancelled job is
withdrawn in the ``cancel`` clock, but a sample read that waits in the
arbiter's output register for the sample array is not, so its response can
come after its entry has been allocated to the next job. The detector unit
test reaches this with the sample port held low across a flush, which hits
the cover point ``c_stale_response`` of the engine. At the top level the
sample port waits at most one clock behind an intake write, and no
top-level case has reached it.

7.4 Job charge
--------------

``job_done.clocks`` counts the clocks in which the engine holds a job, from
the write of the last word of the job before to the write of the job's own
last word. A job that an idle engine takes is charged from the clock in
which it is taken. When a cancelled job is dropped while it is the older
of the jobs that the engine holds, the count starts again at the drop, so
the job behind it is charged from the drop, and a flush clears the count.
The discarded last word of a cancelled job ends no count. Summed over
back-to-back jobs the charges equal the clocks in which the engine holds a
job, and the clocks of a cancelled job are charged to no job.

Two assertions of ``azr_det_engine`` check each charge at the job's last
write. ``a_charge_taken`` bounds it by the clocks since the job was taken.
``a_charge_bound`` bounds it by the job's windows and two more slots, for
the acquisition of its first window and the backward run of its last, the
datapath latency of Section 7.5, the write, and the clocks in which the
engine held a job with no slot running or with a write waiting for its
port. The detector unit test checks every charge against the clocks from
the job's transfer to the clock before its ``job_done``, counted at the
ports, and it runs jobs behind and after cancelled jobs on one engine
(``make test-det``).

7.5 Extrinsic scales
--------------------

Each engine keeps a registered copy of the two factors. The a priori value
is scaled as (LDPC_SCALE * Le_ldpc + 4) >>> 3 by shifts and adds in the
first stage after the window buffer read, once in each branch metric unit
and once for the extrinsic unit. The extrinsic unit (``azr_det_app``) takes
La off the difference of the two least sums and clamps the result to
[-511, 511], which changes no output, because a difference beyond 500 in
magnitude saturates Le_det at every factor. Its next stage multiplies the
clamped value by DET_SCALE by shifts and adds and adds the rounding
constant, and its last stage shifts and saturates. A value therefore
leaves the datapath 14 clocks after its read of the window buffer, within
the 16 clocks in which a flushed engine drops values (Section 7.3).

8. LDPC decoder
===============

``azr_ldpc`` decodes with two posterior memories and one set of lanes. A
run is taken into a waiting slot, its Le_det is loaded into the posterior
memory that no run holds, and it goes to the lanes as soon as the run
before it has issued its last read. The earlier run drains and reaches its
outcome under the new run's first iteration, and its end pass then reads
its own memory while the new run iterates in the other. A later run gives
the lanes to a waiting first run (Section 8.2), and ``later_ok`` tells the
scheduler when a later run may be offered (Section 8.1). The modules are
listed in the following table.

================== ======================= ==================================================
Module             Role                    Work
================== ======================= ==================================================
azr_ldpc_runs      Run slots               Waiting slot, one lane slot per memory, end-pass
                                           slot, memory choice, stop and yield requests,
                                           ``later_ok``, ``run_done``
azr_ldpc_preload   Preload                 145 wide Le_det reads into the idle memory,
                                           one block column per clock
azr_ldpc_ctrl      Read schedule           Layer schedule, write-pending marks, read
                                           pipeline tags, layer records, one run context
                                           per memory with its outcome
azr_ldpc_writeback Write-back              Queue of finished layers, update pipeline
                                           tags, write-buffer credit per memory
azr_ldpc_pmem      Posterior memory        Banked RAM, write buffer with read bypass,
                                           two instances
azr_ldpc_ports     Port selection          Le_det port between the preload and the end
                                           pass, reserve, read and write ports of the two
                                           posterior memories
azr_ldpc_vnu       Variable nodes          Posterior select and shift, Q = L - R, new
                                           L = Q + R with saturation, inverse shift,
                                           one instance per circulant slot
azr_ldpc_cnu,      Check nodes             min1, min2, index and signs of each check,
azr_ldpc_cmem                              compressed check memory
azr_ldpc_qstore    Q store                 Q of the three layers in flight, twelve slices
                                           (``azr_ldpc_qstore_slice``) one macro wide
azr_ldpc_endpass,  End pass                Le_ldpc = L - Le_det, hard decisions and
azr_ldpc_bch                               syndromes of the word less the BCH coset
================== ======================= ==================================================

8.1 Runs and memories
---------------------

A run is taken when the waiting slot is empty and the memory after the
last one used is free, which means no run iterates or drains in it, no end
pass reads it and its write buffer is empty. The preload then reads the
run's Le_det one block column per clock and writes it into that memory,
sign extended to the posterior width. The Le_det port is shared with the
end pass. The preload goes first, so the lanes never wait for the end pass
of the run they have left. The end pass of a stopped run goes first
instead, because it is part of the stop time's drain (Interface
Specification, Section 6.5). A request that is not taken keeps the port.

The scheduler offers a later run only while ``later_ok`` is high.
``later_ok`` is high when a run offered now would be taken and the run at
the lanes, if any, has at most ``LATER_LEAD`` read beats left. That run
then reads its last iteration, at its cap or at the cap lowered by a yield,
and its schedule has reached the last ``LATER_LEAD`` beats of that
iteration, or it has reached its outcome. ``LATER_LEAD`` is 161 beats, the
145 clocks of the preload and 16 clocks for the offer register of the
scheduler, the read latency and the start of the next run. A later run is
therefore taken in the clock of its offer, and its preload ends about when
the run at the lanes issues its last read. Neither condition can fall
before a run is taken, so ``later_ok`` stays high until then. The waiting
slot never holds a later run while more than ``LATER_LEAD`` beats remain of
the run before it, which bounds the wait of a first run (Section 8.2).

Each memory has a run context in ``azr_ldpc_ctrl`` with the states in the
following table.

=========== ==========================================================================
State       Meaning
=========== ==========================================================================
IDLE        No run holds the memory.
ISSUE       The run issues reads. Only one context issues at a time.
DRAIN       The run has issued every read up to its cap, and the lanes are free.
FINISH      The outcome is decided. The context leaves for the end pass once no read,
            queued layer or write of the run is left in the pipelines.
=========== ==========================================================================

The waiting run goes to the lanes when its preload has ended, no context
issues and its own context is idle. Its first iteration takes old check
messages as zero and reads L from its memory like any other. Every read
and write-back tag carries its memory, so the layers of the draining run
update its own context, memory and outcome while the new run issues.

Layer sequence numbers, the Q store buffers and the write-back queue run
on from one run to the next, so the rule that a layer starts only after
the write-back of the layer two before it has ended holds across runs and
keeps the check-node and Q store buffers of the two runs apart. The
sequence numbers wrap, and distances are taken modulo their width. When an
outcome ends a run while reads of its next iteration are in flight, those
layers still pass the check nodes, and the write-back drops them whole,
one a clock, without writing. A layer left part-read gives its sequence
number to the next run's first layer. The check memory is shared, because
the new run's first iteration writes every sign and record that its second
iteration reads.

8.2 Stop requests and yields
----------------------------

A stop for the waiting run is kept in its slot and passed to the lanes
with it, so the run ends after its first iteration. A stop for a run at
the lanes is held in its context until the next outcome decision, which
then ends the run whether or not the iteration was clean. ``stopped`` is
set whenever a stop was held at the deciding outcome, also when the cap
was reached in the same iteration. The reported iterations are those whose
updates are in the posterior memory, so the model replays a stopped run
with that count as its cap.

A first run waits from its offer (``run_valid`` with ``first``) until it
goes to the lanes. While one waits, a later run that issues yields once.
It lowers its cap to the iteration after the one it is reading, or to the
second iteration after it when at most ``YIELD_LEAD`` read beats of the
current iteration are left, and to no less than ``YIELD_ITERS`` (2). It
then ends after that iteration with its end pass, exactly as a run of that
cap. A cap at or below the lowered one is kept. ``YIELD_LEAD`` is
``YIELD_WAIT`` less two iterations and 24 clocks, but at most two beats
short of an iteration, which is 288 beats in the large build and 426 in
the small build. The 24 clocks cover the hand-over of the lanes and the
interlock stalls of the two iterations. The limit, which sets the value
in the large build, keeps the first read of an iteration outside
``YIELD_LEAD``, so a later run that reaches the lanes while a first run already waits yields
after ``YIELD_ITERS`` iterations, because that first run has already waited
for the last ``LATER_LEAD`` beats of the run before it. The
first run, preloaded meanwhile into the other memory, takes the lanes at
the usual run boundary while the yielded run drains and makes its end
pass. ``run_done`` reports the iterations, ``converged`` when the last
iteration was clean, ``stopped`` 0 and ``yielded`` 1, and the model
replays the run with that count as its cap. First runs never yield. A stop
held at the deciding outcome takes precedence, and the run then reports
``stopped`` 1 and ``yielded`` 0. A run that converges before the lowered
cap ends on its zero syndrome and reports ``yielded`` 0.

A first run offered just after a later run was taken under ``later_ok``
waits for the rest of the run at the lanes, at most ``LATER_LEAD`` beats,
and for ``YIELD_ITERS`` iterations of the later run. One offered while a
later run issues waits for the rest of the current iteration and one more,
or for at most ``YIELD_LEAD`` beats and two more. The second case is the
longest. When no other first run is outstanding and the buffer takes every
request of the decoder at once, as its arbiters do for the decoder, the
wait from the offer to the first read is at most ``YIELD_WAIT`` = 2 *
``ITER_CLOCKS`` + ``RUN_OVERHEAD`` clocks (960 large, 1,610 small), which
``a_first_run_wait`` in ``azr_ldpc`` asserts.

8.3 Run charge
--------------

``run_done.clocks`` counts the clocks in which no run issues while the run
is offered and not yet taken, or taken and waiting for the lanes, and the
clocks in which it issues. The drain, the outcome and the end pass run
under the next run and are not charged. Summed over back-to-back runs the
charges equal the clocks in which the lanes issue or stand idle with a run
offered.

8.4 Measured run boundary
-------------------------

``make test-ldpc`` runs back-to-back runs against the model and prints the
figures in the following table (seed 1, measured by the simulator). The
first two are means over its unconverged later runs at a cap of 8, each
offered under ``later_ok``, without stalls. The third is the longest wait
of a first run over its cases without stalls, among them a first run
offered just inside the last ``YIELD_LEAD`` beats of an iteration of a
later run. The last two are the longest over runs that no other run keeps
waiting, with stops in the clock of the take and up to 450 clocks after it.
A run is taken in the clock of ``run_valid`` and ``run_ready``.

=============================================== ============ ============
Quantity                                        Large        Small
=============================================== ============ ============
Iteration, start to start                       291 clocks   581 clocks
Last read of a run to first read of the next    4 clocks     4 clocks
First run, offer to first read, longest         878 clocks   1,580 clocks
One-iteration run, take to ``run_done``         641 clocks   950 clocks
Stopped run, stop to ``run_done``               641 clocks   950 clocks
=============================================== ============ ============

The 4 clocks are the detection that the cap is reached, the context
change and the first read of the next run. A run that ends early on a
zero syndrome hands over at its outcome, and the reads of its next
iteration issued until then are dropped.

A run stopped in the clock of its take by an idle decoder has its
``run_done`` 627 clocks later in the large build. The preload takes 151
clocks up to the first read, the reads of the iteration 290, the outcome
and the drain of the reads issued meanwhile 36, and the end pass with
``run_done`` 150. A later run taken under ``later_ok`` waits for up to
``LATER_LEAD`` beats of the run before it instead of its preload, which
gives the 641 clocks (950 in the small build). ``RUN_DRAIN`` is 29 clocks
above it in the large build and 80 in the small build. Unstopped runs take
about 2 clocks more per iteration than ``ITER_CLOCKS``, so at a cap of 15
taken under ``later_ok`` they end 374 clocks past their iterations, 6
clocks within ``RUN(15)``. ``a_stopped_run_within_drain`` and
``a_run_within_take_budget`` in ``azr_ldpc`` assert both bounds. The
scheduler passes a stop to the decoder two clocks after STOPCLK, once the
run is taken, and stamps RUN0CLK in the clock of ``run_done``. For a run
taken no later than STOPCLK, RUN0CLK less STOPCLK is therefore at most the
clocks from the take to ``run_done`` of a run stopped in the clock of its
take.

Those assertions leave out runs that another run keeps waiting. A run whose
preload waits for the end pass of a stopped run ended 770 clocks after a
stop at its take (1,079 small), and a first run behind a yielding later
run waits for that run's iterations. Neither arrangement meets a stop by
stop time, because the sector of the other run is stopped at least
``OUTER_CLOCKS`` - ``STOP_LAT`` clocks before this one or after it. The
end pass of an unstopped run can also wait for the preload of the next
run, and that run then ends after ``RUN(c)``.

At full load with early stopping off, ``make test-throughput`` measured
2.00 detector passes and 13.00 LDPC iterations per sector time in the large
build and 2.00 and 14.00 in the small build, against 16, over sectors 8 to
39 of 48. The later runs of those sectors made five iterations in the large
build and six in the small build (ITERS of their status beats) and ended on
a yield. After each first run the lanes stood idle until the next later
pass had ended, because a later pass shares the engines with the first pass
of the sector being received and takes more than a sector time from its
first job to its run. Both builds stay below the 16 iterations per sector
time that the decoder credit of a sector stands for (Interface
Specification, Section 6.4).

8.5 Write buffer
----------------

Each bank retires its head, the valid entry of that bank with the lowest
index, whenever no read reserves the bank. The head and its data are taken
from the buffer's registers alone, so a reservation that arrives late in
the clock only gates the write enable. A column sits in at most one entry,
and both the retirement and the read bypass select their entry by an
AND-OR of one-hot terms.

The write buffer merges a second write to a column into the entry that
still holds the first. The decoder's unit test counts such merges in both
memories and has seen none, and the preload waits for an empty buffer. The merge is kept and is
reached by the posterior-memory testbench, which writes recently written
columns again while their banks are held by reads and compares every read
with a plain array (``make test-ldpc``).

8.6 Index ranges
----------------

The lookups of the layer schedule (column and shift per circulant), the
bank and address maps of the posterior memory and the write-pending marks
cover the full range of their index, with zeros past the last circulant or
column. The sign memories, the Q store and the posterior banks span the
whole range of their address, of which the schedule uses the first words.
The circulant counters, the sign-memory and Q store addresses and every
posterior column also carry assertions that they stay in the range the
schedule uses, and the unit tests exercise them.

8.7 End pass
------------

The end pass requests Le_det one block column a clock and reads the same
column of the posterior memory one clock later, so both words arrive two
clocks after the request. The extrinsic word, saturated to the Le_ldpc
width, and the hard decisions are formed from these inputs and held in a
stage register, which also sends the decisions of the information columns
to the syndrome unit. The stage writes to the Le_ldpc and data ports while
the write queue behind it is empty. A word that a port does not take moves
to the queue (three entries), or stays in the stage while the queue is
full. A column is requested only while fewer than four columns are held
or on their way, which keeps one column a clock when the ports take every
write. Only the stage register is loaded from the input ports, and no
register of the queue is enabled through a ready input (Azumaya-RDC Layout
Results, Section 2.3).

8.8 Q store slices and port selection
-------------------------------------

The Q store is built from twelve slices, each one macro wide, with its own
copy of the read buffer register. Every path of the store lies inside one
slice, so a slice is laid out on a die small enough for a short clock tree
(Azumaya-RDC Layout Results, Section 2.5).

The Le_det port and the port selection of the two posterior memories sit
in ``azr_ldpc_ports``, so that ``azr_ldpc`` holds only instances, wiring
and its checkers.

9. Output
=========

``azr_output`` sends sector frames and LLR frames on two paths that meet at
one output register. The modules are listed in the following table.

=================== =========================================================
Module              Contents
=================== =========================================================
azr_output          Request queue, sector descriptors, data-area reads and
                    response FIFO, output register, presentation, abandon,
                    ``set_free`` and events
azr_output_llr      LLR job queue, LLR descriptors, Le_det and Le_ldpc reads
                    and response FIFOs
azr_output_beat     Beats of a frame from its descriptor and FIFO heads, one
                    instance on each path
=================== =========================================================

9.1 Sector path
---------------

Frame requests wait in a queue of two. A request is selected into a
descriptor queue of two once every data-area read of the frame before it has
been issued, so the reads of the next frame overlap the last beats of the
current one and frames follow one another without a gap. A full sector frame
is the status beat, the schedule beat with the stamps and segment mask, and
258 data beats from wide reads with the CORR flips applied. The response
FIFO has four entries and a credit count of reads in flight and words held,
because responses cannot be stalled. When the last beat of a frame that asks
for an LLR frame is made, an LLR job with its sequence number, set and
``end_pass`` flag goes to the LLR path, so an LLR frame always starts after
the last beat of its own sector frame.

An abandon turns a queued request into a status-only one in place. A
selected frame can be abandoned only until its status beat is made, and the
read credits keep such a frame within four words of its first read, so only
the frame whose reads are being issued can be in that state. Its reads stop
in the next clock, and it keeps the count of words it has read. When it
leaves the descriptor queue as a one-beat status-only frame, that count is
added to a drop count, and the FIFO drops that many words from its head
before the next frame takes a data word.

9.2 LLR path
------------

LLR jobs wait in a queue of five, one per result set. A job is selected
into a descriptor queue of two once every read of the LLR frame before it
has been issued. An LLR frame is the header and 2,064 beats of sixteen
reported LLRs, from paired narrow reads of Le_det and Le_ldpc, in which the
Le_ldpc half is 0 for a sector without an end pass. ``set_free`` follows the
last beat of the LLR frame when the sector has one and the last beat of the
sector frame otherwise.

9.3 Stream
----------

The output register drives the stream ports. It loads a beat when it is
empty or its beat is taken in that clock. A sector beat that its path offers
is loaded first, and an LLR beat is loaded when no sector beat is offered,
so a ready sector beat waits at most for the beat on the bus, also in the
middle of an LLR frame. Each path makes a beat only in a clock in which the
register loads it, so a beat on the bus holds until it is taken and each
path keeps one beat per clock while the sink is ready. The TREADY input
therefore reaches the load enables of both paths within the clock.
``present_valid`` is loaded with the status beat it reports, and
``set_free`` and the events are registered from the beat taken.
