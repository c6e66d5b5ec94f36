.. ============================================================================
.. formal.rst : formal proofs of buffer, scheduler, framer and dispatch
.. ============================================================================

=========================
Azumaya-RDC Formal Proofs
=========================

1. Scope
========

Formal proofs cover the units whose faults random simulation finds late: the
generic FIFO, the array arbiter, the read response path of the sector buffer,
the output framer, in the scheduler the ownership of sample arrays and
result sets, the stop times and the segment mask of a cut pass, and the
engine choice of the detector's job dispatch. Each proof
runs SymbiYosys on the RTL as it is, read by Yosys with ``read_slang``, inside
a wrapper in ``dv/formal`` or, for the dispatch, with a checker bound into
the unit. The wrappers and checkers add a reference model, the properties
and the lemmas an induction needs, and leave the RTL unchanged. ``SYNTHESIS``
is defined for the proofs, so the assertion sections of the RTL are not read
by Yosys.

Every proof starts in reset. Reset may be asserted again in any later clock,
and the properties are checked in every clock with reset released. The
inputs of each wrapper are free, except for the limits listed with each unit.
An unbounded proof is a k-induction (smtbmc with yices) or a property directed
reachability proof (abc pdr). A bounded proof covers every input sequence of
the stated number of clocks after reset and nothing beyond.

2. Properties
=============

2.1 FIFO
--------

``azr_fifo`` with 2-bit entries at depths 2, 3 and 4, against a shift-register
reference. The wrapper masks a pop when empty and a push when full without a
pop, which the FIFO's own assertions forbid its users.

==================== ==========================================================
Property             Statement
==================== ==========================================================
a_count              The reference never holds more than the depth.
a_empty              ``empty`` is high exactly when the reference is empty.
a_full               ``full`` is high exactly when the reference holds the
                     depth.
a_order              When not empty, ``head`` is the oldest entry of the
                     reference, so entries leave in order, once each.
==================== ==========================================================

2.2 Array arbiter
-----------------

``azr_buf_arb`` with 2 and 3 agents and 3-bit requests, against a
fixed-priority reference.

==================== ==========================================================
Property             Statement
==================== ==========================================================
a_one_grant          At most one grant per clock.
a_no_idle_grant      No grant to an agent without a request.
a_granted_when_asked An access and a grant whenever any agent asks.
a_priority           The grant goes to the lowest-numbered requesting agent.
a_ready              Ready of agent i is high exactly when no agent below i asks.
a_payload            The access carries the granted agent's request.
==================== ==========================================================

2.3 Read response
-----------------

``azr_buf_rsp`` with 2-bit words, as a narrow read of 5 result sets, a wide
read of 5 result sets and a narrow read of 4 sample arrays. The read data of
every array is a free input in every clock. Requests name an existing array,
which the sector buffer checks.

==================== ==========================================================
Property             Statement
==================== ==========================================================
a_latency            A response is valid exactly 2 clocks after each request
                     and in no other clock.
a_data               The response holds the addressed sub-bank word (narrow)
                     or the four sub-bank words (wide) of the requested array,
                     as read in the clock after the request.
==================== ==========================================================

2.4 Output framer
-----------------

``azr_output`` at its full size, with the frame lengths of the package
(260-beat sector frames, 2,065-beat LLR frames), since the framer has no
parameter to shorten them. The wrapper drives the requests and stands in for
the sector buffer, as listed below.

* A request other than a status-only one holds a result set until the framer
  frees it, and at most 5 are held at a time. A status-only request asks for
  no LLR frame. The other fields are free.
* Every read taken is answered 2 clocks later, with free data. The read
  readies and TREADY are free.
* ``present_hold`` is free. No request is abandoned (``abandon_valid`` is
  held low), so the proofs do not cover abandoned requests, which the unit
  test and the assertions of ``azr_output`` cover in simulation.

Two requests, chosen by free inputs in request order, are followed through
the framer and called the first and the second. A third free input releases
the pair once both have left, so that another pair may be chosen. In the
proof the sequence number field of each request carries a mark (first,
second or none) in place of a count. The framer copies that field and never
compares it, so a proof over every choice of two marked requests among
unmarked ones orders every pair of requests, and the marks never wrap as a
12-bit count would. In simulation the field carries the count, and the pair
is recognised by its sequence numbers.

The following table lists the properties of the ``order`` task.

==================== ==========================================================
Property             Statement
==================== ==========================================================
a_sector_first       The TDEST 0 frame of the first request starts only after
                     the request was accepted, and once.
a_sector_second      The TDEST 0 frame of the second request starts once, and
                     only after that of the first.
a_llr_first          An LLR frame of the first request starts only if it asked
                     for one, after the last beat of its TDEST 0 frame was
                     taken, and once.
a_llr_second         The same for the second request, and only after the LLR
                     frame of the first if the first asked for one.
a_kind               The TDEST 0 frame of a tracked request ends on its first
                     beat exactly when the request is status-only.
a_drained            While the framer reports itself idle (``busy`` low), every
                     frame of a tracked request has started, so none is lost.
a_free_held          A result set is freed only while one is held.
a_slots              Lemma: each frame of a tracked request not yet started
                     sits in exactly one slot of its path with its kind, its
                     LLR frame exists once the last beat of its TDEST 0 frame
                     is made, and a TDEST 0 frame in progress is the one whose
                     descriptor the beat maker holds.
a_slot_order         Lemma: the slots of the first request come before those
                     of the second on each path.
a_held               Lemma: the held result sets equal the requests,
                     descriptors, LLR jobs, beat and event that hold one.
a_sector_map,        Lemmas of the ``length`` task below.
a_llr_map, a_queues
==================== ==========================================================

The following table lists the properties of the ``length`` task.

==================== ==========================================================
Property             Statement
==================== ==========================================================
a_axis_hold          While TVALID is high and TREADY low, TVALID stays high and
                     TDATA, TLAST, TUSER and TDEST hold in the next clock.
a_sector_last        Counted among the beats of TDEST 0, a frame ends with
                     TLAST on its beat 0 or 259 and has no later beat.
a_llr_last           Counted among the beats of TDEST 1, a frame ends with
                     TLAST exactly on its beat 2,064.
a_first_user         The first beat of every frame of either TDEST has TUSER
                     set.
a_sector_priority    A sector beat that its path offers at a beat boundary is
                     the next beat on the stream, so a waiting sector beat goes
                     before the next LLR beat.
a_llr_continues      An LLR beat that its path offers at a beat boundary with
                     no sector beat offered is the next beat on the stream.
a_present_hold       No presentation is reported in the clock after a clock
                     with ``present_hold`` high.
a_sector_map         Lemma: the sector beat maker's count agrees with the
                     TDEST 0 beats taken and the beat in the output register,
                     and a frame in progress has its descriptor at the head.
a_llr_map            Lemma: the same for the LLR beat maker and TDEST 1.
a_queues             Lemma: the count of each queue agrees with its pointers.
a_held               Lemma: as in the ``order`` task, which bounds the LLR job
                     queue.
==================== ==========================================================

Counting the beats of each TDEST apart, the two length properties also state
that frames of one TDEST are never interleaved with each other. The frame
counters run for thousands of clocks, so a bounded proof cannot reach the
end of an LLR frame. The lemmas of the ``order`` task map every frame in
flight to one slot of its path, which makes the order properties inductive
in 2 clocks. The ``reach`` task covers a stalled beat, a status-only frame of
the first request, the start of a full sector frame of the second and a
presentation report.

2.5 Scheduler ownership
-----------------------

``azr_sched`` at the smallest size at which requests collide: 2 sample
arrays, 3 result sets and a sector length of 256 clocks (32 words, one per
segment), set through its parameters ``ARRAYS``, ``SETS`` and
``SECTOR_LEN``. With 3 sets and 2 arrays a marker can find a free set without
a free array (a buffer-full victim) and no free set at all (an overrun
victim). The checkers ``azr_sched_own`` and ``azr_sched_mask`` are bound into
the scheduler. Set returns, every ready, the configuration, the erasure count
and the output busy flag are free. The other inputs follow the units that
drive them, as listed below.

* A marker truncates exactly when a sector is being received, and ``done``
  comes only while one is.
* The word count stays below the sector length until the clock of ``done``.
* A job completion names a set with a job taken and not yet completed, and
  its segment is free. A cancel clears the jobs of its set one clock late, so
  a completion may still arrive in the clock after the cancel.
* A run completion comes only while a run is taken and not yet completed.
* A status beat is presented only for a sector that has been handed off,
  and at most once.

The following table lists the properties of the ``exclusive`` task, which
is an unbounded proof by 2-induction.

==================== ==========================================================
Property             Statement
==================== ==========================================================
a_exclusive          No sample array is held by two sectors, and every array
                     held exists.
a_rx_owner           While a sector is received, the array the intake writes
                     is held by that sector.
a_table              Lemma: only an entry that decodes holds an array, a
                     buffer-full victim holds none and decodes only in
                     SECT_RUN, a sector retired by a last-set marker decodes
                     without an array only in SECT_RUN and SECT_DECIDE, and
                     every other entry that decodes holds one.
a_order              Lemma: the age order is strict, transitive and total over
                     the entries in use.
a_receiving          Lemma: the sector being received is in its first pass,
                     holds its array, is the youngest, is not retired by a
                     last-set marker, and no stop is computed for it.
l_jobs               Lemma, in the wrapper: the jobs the environment may still
                     report for a set are jobs the scheduler counts as started
                     and not done, except while a cancel of the set is on its
                     way, and the job counters stay in range.
==================== ==========================================================

A result set belongs to the sector in its table entry, so it has one owner
by construction. That no job or run touches a set or array that its sector
no longer holds is checked where a job or run starts (taken by the detector
or the LDPC decoder). The checker records the sequence number of the sector
a job or run was loaded for. The following table lists these properties.

==================== ==========================================================
Property             Statement
==================== ==========================================================
a_job_owner          A job starts only while its set is held, in its pass, by
                     the sector it was loaded for, with the same array.
a_run_owner          A run starts only while its set is held, in SECT_RUN, by
                     the sector it was loaded for.
a_job_offer          Lemma: the job offered belongs to the sector that holds
                     its set in its pass, with the same array.
a_job_cancelled      A job that starts for a sector no longer holding its set
                     or array has a cancel of its set pending.
a_run_orphan         A run that starts for a sector no longer holding its set
                     is an orphan, which the run unit stops.
a_offers             Lemma: the job and run offered belong to their set's
                     sector, or a cancel or stop of the set is on its way.
a_orphan_quiet       While a set has an orphan run, the sector that holds the
                     set has no job offered, issued or started, no run and no
                     end pass.
==================== ==========================================================

The ``jobs`` task proves ``a_job_owner`` by 3-induction, with the lemmas
of the ``exclusive`` task and ``a_job_offer``, which states that the job
offered belongs to the sector that holds its set in its pass, with the same
array. A marker that truncates a sector, or gives its set or array to the
new sector, withdraws that sector's offered job, which is no longer offered
in the clock after the marker and cannot start once the set or array has
changed hands. A job taken in the
marker clock itself still starts for its own sector and is cancelled. Before
that withdrawal, such a job could be taken in the clock after the marker and
counted as a started job of the new sector, whose completion was then
dropped. A stop that cut the new sector's first pass then left it waiting
for that completion, so it never retired. The ``jobs`` task failed at step
5 on that take.

``a_run_owner`` cannot hold for the run of an overrun victim. An offered
run is never withdrawn, so the decoder may take it after the marker has given
its set to the new sector, and the run goes on as an orphan. The ``runs``
task states ``a_run_owner`` to 8 clocks only. The weaker ``a_job_cancelled``
and ``a_run_orphan`` are proved without bound by the ``cancelled`` task, a
3-induction with the lemmas of the ``quiet`` task and the lemma ``l_runs``
of the wrapper, which states that the one run the environment's decoder
holds is the one the run unit counts, belongs to a set in SECT_RUN or with
an orphan run, and is never offered again while it runs. The
``quiet`` task proves by 3-induction, with the lemmas of the ``jobs`` task,
that the new sector leaves the set alone until the orphan run has reported
(``a_orphan_quiet``), so no job or run of the new sector writes the set
while the orphan's end pass still can. With the new sector's jobs not held
back on a copy of the RTL, the induction of the ``quiet`` task failed at
``a_orphan_quiet``. That counterexample is an induction step and not a
trace from reset. No cover task reaches an orphan run, because the victim
needs a whole pass of 32 jobs before its run, over 40 clocks after reset. A
cover run stopped after ten minutes at step 12.

Two further faults were found in the RTL by reasoning from an induction
counterexample, without a trace from reset. A run that ended unconverged in
the clock in which its sector was chosen as the buffer-full victim moved the
sector to SECT_DECIDE without its array, and the iteration decision could
then begin another pass on an array a new sector held. Such a sector is now
retired with reason buffer full in that clock. A stopped sector whose run
was loaded in the clock in which it retired went to SECT_RUN with its array
released. A stopped sector is now never offered a run, as Section 6.5 of the
interface specification states. The lemma ``a_table`` no longer allows
either state.

The ``sets`` task proves the marker rules for result sets by 3-induction,
with the lemmas of the ``exclusive`` task. The following table lists its
properties.

==================== ==========================================================
Property             Statement
==================== ==========================================================
a_victim             The overrun victim holds its set and has not been
                     presented, in the marker clock included, and no older
                     holder is unpresented. With every holder presented, the
                     new sector is its own victim.
a_victim_status      A marker queues a status-only frame exactly when its
                     victim was not handed off or the new sector is its own
                     victim.
a_abandon            The set of a handed-off victim is abandoned in the clock
                     after the marker, or waits in the hand-off unit for the
                     outer decoder to take the sector. Lemma: an abandon
                     names a set in range.
a_overflow           A marker that takes the last free set retires at most
                     one sector, which is decoding, neither truncated, the
                     buffer-full victim nor the new sector, and is the oldest
                     decoding sector that is not truncated.
==================== ==========================================================

The ``reach`` task measures a sector lifetime at this size. Its cover
``c_lifetime`` follows set 0 from reset through a marker, a stop of its
sector, the hand-off and the set's return, and is reached at step 15. It
covers also a hand-off that carries the mask of a cut pass
(``c_cut_pass``, step 8), a last-set retirement (``c_last_set``, step 4), an
overrun victim younger than a presented holder (``c_skip_presented``, step
7) and an abandon (``c_abandon``, step 8).

2.6 Stop time
-------------

``azr_sched_stop`` alone at its full size (5 result sets), with the checker
``azr_sched_stop_check`` bound into it, in an environment that keeps the
sector table consistent (``azr_sched_stop_formal``, whose assumptions are
written there, the main one being markers at least 4 clocks apart). The
checker builds a direct reference of the interface specification's rule
(Section 6.5) from the deadline that the scheduler sees: for every older
sector the least stop time over the candidates, each the candidate's
deadline less STOP_BASE and d times OUTER_CLOCKS.

==================== ==========================================================
Property             Statement
==================== ==========================================================
a_not_early          No sector is stopped before the clock at which the
                     reference's earliest stop time is reached.
a_latency            A decoding sector whose earliest stop time has been
                     reached is stopped within the unit's latency.
a_near               ``stop_near`` is set whenever the earliest stop time lies
                     within JOB_CLOCKS plus the unit's margin, so no
                     later-pass job is offered that could outlive a stop.
==================== ==========================================================

How the deadline that the scheduler sees relates to the port formula of the
specification (INTAKE_DELAY) is derived from the RTL and checked by the port
probe ``azr_sched_stop_port`` in simulation, not proved. The ``reach`` task
covers a stop, a stop time that moves later and a near flag.

2.7 Segment mask of a cut pass
------------------------------

``azr_sched`` at the size and with the environment of Section 2.5. The
checker ``azr_sched_mask`` follows each set's current pass: the segments whose
completions the scheduler took and their number, cleared when the set enters
SECT_PASS or is given to a new sector. When the hand-off takes an entry, the
checker computes the mask it must carry. A sector that leaves with reason
latency after the first completion of a pass it did not finish carries the
segments completed in that pass. Every other sector carries all ones, as
Sections 4.3 and 6.1 of the interface specification state.

==================== ==========================================================
Property             Statement
==================== ==========================================================
a_handoff_mask       A hand-off that is not status-only carries the mask
                     computed for the entry it took.
a_entry_mask         Lemma: an entry in its pass agrees with the completions
                     seen, an entry after its pass has completed it, and a
                     retired entry holds the mask it must carry.
==================== ==========================================================

A sector that a stop time cut in mid-pass retires with reason latency once
its started jobs have completed. A marker without a free array may choose it
as the buffer-full victim in that same clock. The sector then keeps reason
latency and the mask of its cut pass, and its array goes to the new sector,
as Section 6.6 of the interface specification states. Before this rule, the
buffer-full retirement overrode the reason, and the sector left with reason
buffer full and the partial mask, which the RTL's own assertion
``a_mask_of_complete_pass`` forbids. The ``prove`` task failed its induction
on that state. The ``fault`` task covers the coincidence
(``c_drain_buf_full``) and reaches it at step 13, so the state over which
the ``prove`` task now holds is reached from reset. In the other order, a sector stopped in
mid-pass and then chosen as the buffer-full victim before its jobs complete
leaves at once with reason buffer full and all ones.

2.8 Engine choice of the detector dispatch
------------------------------------------

``azr_det_dispatch`` alone, for both builds (16 and 8 engines), with the
checker ``azr_det_pick_check`` bound into it and no wrapper. Every input is
free after reset, including combinations of ``eng_can_accept`` and
``eng_idle`` that no engine produces. An engine is open when it asserts
``eng_can_accept``. When a busy engine asserts it (its running job in its
last four windows) is decided inside the engine and is not part of this
proof. The rule is that of the Azumaya-RDC Microarchitecture, Section 7.
The checker counts the 64 warm-up clocks after reset itself. Which of
several open engines takes a job is not part of the rule and is not
checked.

==================== ==========================================================
Property             Statement
==================== ==========================================================
a_pick_ready         ``job_ready`` is low for 64 clocks after reset, and
                     afterwards high exactly when an engine is open.
a_pick_count         A taken job (``job_valid`` and ``job_ready``) goes to
                     exactly one engine, and no engine is given a job in any
                     other clock.
a_pick_open          A job goes only to an engine that can take it.
a_pick_idle_first    When an idle engine can take the job, an idle engine
                     takes it.
==================== ==========================================================

The dispatch's own assertion ``a_pick_idle`` reads its ``pick_idle`` flag,
which a wrong choice can still set, so it does not state this rule.

3. Results
==========

``make formal`` runs every task of every ``.sby`` file in ``dv/formal`` and
fails unless each ends in PASS. A failed, undecided or timed-out task fails
it, and so does a task without a status. A task listed in ``FORMAL_KNOWN``
(``dv/tests.mk``) runs and reports its status without failing the target.
Three tasks are listed there. The induction of ``azr_sched_mask`` ``prove``
fails in ``a_entry_mask`` at depths 2 and 4 since the last-set rule
(Interface Specification, Section 6.6) and the held-back later-pass jobs of
the stop unit were merged, although each had passed alone, so the segment
mask of a cut pass is not proved on the present RTL. Its base case holds,
and the same checker runs as concurrent assertions in ``formal-top-random``
and ``formal-top-truncation`` and in the top-level cases that bind it. The
covers ``azr_sched_mask`` ``fault`` and ``azr_sched`` ``reach`` did not
reach their deeper steps within the 900-second limit and end undecided.

The following table lists each task with its size, its kind and its result.

=============== ============== ============== ========================== ===========
Job             Task           Size           Kind                       Result
=============== ============== ============== ========================== ===========
azr_fifo        depth2,        depths 2 to 4  unbounded, abc pdr         PASS
                depth3, depth4
azr_buf_arb     agents2,       2, 3 agents    unbounded, abc pdr         PASS
                agents3
azr_buf_rsp     sets_narrow,   5 sets,        unbounded, abc pdr         PASS
                sets_wide,     4 arrays
                samples_narrow
azr_output      order          full           unbounded, 2-induction     PASS
azr_output      length         full           unbounded, 2-induction     PASS
azr_output      reach          full           cover, 7 clocks            PASS
azr_sched       exclusive      2 arrays,      unbounded, 2-induction     PASS
                               3 sets
azr_sched       sets           2 arrays,      unbounded, 3-induction     PASS
                               3 sets
azr_sched       cancelled      2 arrays,      unbounded, 3-induction     PASS
                               3 sets
azr_sched       jobs           2 arrays,      unbounded, 3-induction     PASS
                               3 sets
azr_sched       runs           2 arrays,      bounded, 8 clocks          PASS
                               3 sets
azr_sched       quiet          2 arrays,      unbounded, 3-induction     PASS
                               3 sets
azr_sched       reach          2 arrays,      cover, 20 clocks           timeout
                               3 sets                                    (known)
azr_sched_mask  prove          2 arrays,      unbounded, 2-induction     failed
                               3 sets                                    induction
                                                                         (known)
azr_sched_mask  fault          2 arrays,      cover, 30 clocks           timeout
                               3 sets                                    (known)
azr_sched_stop  prove          5 sets         unbounded, 8-induction     PASS
azr_sched_stop  reach          5 sets         cover, 12 clocks           PASS
azr_det_pick    large, small   16, 8 engines  unbounded, abc pdr         PASS
=============== ============== ============== ========================== ===========

A cover task passes when every cover is reached within its depth, at the
step given in Sections 2.5 and 2.7. The ``azr_sched`` rows are those of
``make formal-prove-azr_sched`` after the last-set and overrun rules of the
interface specification, Sections 6.2 and 6.6. The run times below were
measured before those rules and were not measured again.

``make formal-prove JOBS=2`` took 10 min 1 s of wall time and 3 min 35 s of
CPU time (user and system), measured with ``time`` on this machine while other
work ran on it at a load average of about 30. That run came before the
dispatch job, whose two tasks take about 2 s of wall time together
(``make formal-prove-azr_det_pick``). ``make formal-sim JOBS=2``
was not measured again after the owner checks of Section 4 became
assertions. It took 6 min 0 s of wall time and 5 min 45 s of CPU time when
last measured, so ``make formal`` takes about 9 CPU minutes in all.
The longest tasks are the covers of ``azr_sched`` (``reach``, 136 s of
process time) and ``azr_sched_mask`` (``fault``, 39 s).

Each new proof was run against planted faults on a copy of the RTL. For the
framer with one stream queue, an LLR descriptor that takes its sequence
number from the request queue and an LLR frame queued for every request that
ended a pass both failed the ``order`` induction, with no counterexample
within its 2 clocks, since a wrong frame leaves only after a whole sector
frame. A status-only request left in the request queue gave a counterexample
at step 3 in a bounded run. A frame selected before the reads of the previous
one are issued passed ``order``, as it leaves the frame order unchanged. For
the framer with a sector path and an LLR path, an LLR job queued with the
status beat of its sector frame failed the ``order`` induction (``a_slots``
and ``a_held``), and an output register that prefers LLR beats failed the
``length`` induction (``a_sector_priority`` and ``a_sector_map``), in both
cases without a counterexample within 2 clocks. For the scheduler, a
free-array search that picks a taken array gave a counterexample to
``a_exclusive`` at step 4 in a bounded run of the ``exclusive`` task.
On the scheduler RTL before the fixes of Sections 2.5 and 2.7, the
``jobs`` task, then a bounded run of ``a_job_owner`` and ``a_run_owner`` to 8
clocks, failed, and the ``prove`` task of ``azr_sched_mask`` ended undecided
in its induction. The ``jobs`` task in its present form, an induction with
``a_job_offer``, was not run on that RTL.

The dispatch job was run against four planted faults on a copy of the
RTL, one task at a time (``sby -f dv/formal/azr_det_pick.sby large``, then
``small``), because ``make formal-prove`` runs the tasks of a job one after
the other and a task left behind a failed one can end in a time-out. Each
fault failed both tasks. Every engine that is idle or can take a job
treated as an idle one in the second choice loop (M72 of the mutant table)
and every engine that can take a job treated as an idle one both failed
``a_pick_idle_first``. ``job_ready`` without the warm-up, and ``job_ready``
only while an idle engine is open, both failed ``a_pick_ready``.

The FIFO, arbiter and response jobs were each run once against a planted
fault on a copy of the RTL when they were written, and none ended in PASS.
The arbiter that grants several agents and the response one clock early gave
counterexamples. The FIFO read pointer that does not wrap gave one at depth 3
(``a_order``, frame 5), whose trace conversion then failed, and passed at
depth 4, where the 2-bit pointer wraps by itself and the fault changes
nothing.

4. Simulation
=============

Every proved property is also written as a concurrent assertion, in the
``else`` branch of the ``FORMAL`` guard of its wrapper or checker. ``make
formal`` runs them as follows.

* ``azr_formal_tb`` drives the FIFO, arbiter and response wrappers with random
  stimulus and occasional resets for 20,000 clocks on seeds 1 to 3, in
  Verilator and in the simulator. It drives the framer wrapper too, with
  ``present_hold`` high in about one clock in ten, reset only at the start
  and halfway, so that whole sector and LLR frames leave and the lengths per
  TDEST are checked on them. It counts the framer's
  events at the clock edge and fails unless frames end and a tracked pair
  leaves whole.
* ``azr_sched_own``, ``azr_sched_stop_check`` and ``azr_sched_mask`` are bound
  into the scheduler of the top-level testbench, at the build's size, which
  runs the ``truncation`` and ``random`` cases in the simulator. There
  ``a_job_owner``, ``a_job_offer`` and ``a_orphan_quiet`` are assertions,
  and ``a_run_owner`` is
  a cover that counts the runs started for another sector, since the run of
  an overrun victim goes on as an orphan. The segment mask properties are
  assertions.

The properties of ``azr_det_pick_check`` run as concurrent assertions in
``make test`` rather than in ``make formal``. The checker is listed in
``dv/tb/azr_tb.f`` and ``dv/unit/det/azr_detector_tb.f``, so it is bound
into the job dispatch in every top-level case, in both builds and both
simulators, and in the detector unit test. Its cover points count the jobs
taken while an idle and a busy engine were both open
(``c_pick_idle_beside_busy``), the case in which a wrong choice differs from
the right one, and while only busy engines were open
(``c_pick_behind_busy``). They are simulation covers only, and the proof
has no cover task.

The lemma ``l_jobs`` relates the scheduler to the environment of the formal
wrapper and has no counterpart in simulation. The RTL's own assertions state
part of the same rules and run in every test: ``a_no_overflow`` and
``a_no_underflow`` (``azr_fifo``), ``a_one_grant`` and ``a_grant_when_asked``
(``azr_buf_array``), ``a_latency`` and ``a_no_stray`` (``azr_buf_rsp``),
``a_alloc_free_array`` (``azr_sched_arrival``) and
``a_mask_of_complete_pass`` (``azr_sched_handoff``).
