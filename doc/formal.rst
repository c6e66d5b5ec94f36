.. ============================================================================
.. formal.rst : formal proofs of buffer, scheduler and framer units
.. ============================================================================

=========================
Azumaya-RDC Formal Proofs
=========================

1. Scope
========

Formal proofs cover the units whose faults random simulation finds late: the
generic FIFO, the array arbiter, the read response path of the sector buffer,
the ownership of sample arrays and the stop times in the scheduler, and the
output framer. Each proof runs
SymbiYosys on the RTL as it is, read by Yosys with ``read_slang``, inside a
wrapper in ``dv/formal``. The wrappers add a reference model and the
properties and leave the RTL unchanged. ``SYNTHESIS`` is defined for the
proofs, so the assertion sections of the RTL are not read by Yosys.

Every proof starts in reset. Reset may be asserted again in any later clock,
and the properties are checked in every clock with reset released. The
inputs of each wrapper are free, except for the limits listed with each unit.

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

2.4 Scheduler
-------------

``azr_sched`` at its full size (5 result sets, 4 sample arrays), with the
checker ``azr_sched_own`` bound into it. Set returns, every ready, the
configuration, the erasure count and the output busy flag are free. The other
inputs follow the units that drive them, as listed below.

* A marker truncates exactly when a sector is being received, and ``done``
  comes only while one is.
* The word count stays below the sector length until the clock of ``done``.
* A job completion names a sector with a job taken and not yet completed. A
  cancel clears them one clock late, so a completion may still arrive in the
  clock after the cancel.
* A run completion comes only while a run is taken and not yet completed.

==================== ==========================================================
Property             Statement
==================== ==========================================================
a_exclusive          No sample array is held by two sectors.
a_rx_owner           While a sector is received, the array the intake writes
                     is held by that sector.
==================== ==========================================================

2.5 Output framer
-----------------

``azr_output`` at its full size, with the frame lengths of the package
(260-beat sector frames, 2,065-beat LLR frames), since the framer has no
parameter to shorten them. The wrapper drives the requests and stands in for
the sector buffer, as listed below.

* Requests carry consecutive sequence numbers from 0 after reset. The other
  fields are free, except that a status-only request asks for no LLR frame.
* A request other than a status-only one holds a result set until the framer
  frees it, and at most 5 are held at a time.
* Every read taken is answered 2 clocks later, with free data. The read
  readies and TREADY are free.

One request, chosen by a free input among all accepted ones, is followed
through the framer. Because any request may be chosen, a property of the
chosen request holds for every request. The frame lengths are counted where
the beats are made, ahead of the two-entry stream queue, which is an
``azr_fifo`` of depth 2 (Section 2.1).

The following table lists the properties of the ``order`` and ``length``
tasks.

==================== ==========================================================
Property             Statement
==================== ==========================================================
a_axis_hold          While TVALID is high and TREADY low, TVALID stays high and
                     TDATA, TLAST, TUSER and TDEST hold in the next clock.
a_sector_seq         Each TDEST 0 frame starts with the sequence number of the
                     oldest request without one, so every request makes
                     exactly one TDEST 0 frame, in request order.
a_tracked_last       The chosen request's TDEST 0 frame ends on its first beat
                     exactly when the request is status-only.
a_llr_tracked        An LLR frame of the chosen request starts only if it asked
                     for one, only after its TDEST 0 frame started, and once.
a_llr_no_skip        While the chosen request's LLR frame is owed and its
                     TDEST 0 frame has started, no LLR frame of a later request
                     starts.
a_llr_order          LLR frames start in increasing sequence order.
a_llr_requested      An LLR frame carries the sequence number of an accepted
                     request.
a_no_interleave      TDEST does not change within a frame.
a_first_user         The first beat of every frame has TUSER set.
a_free_held          A result set is freed only while one is held.
a_made_length        A TDEST 1 frame is made with TLAST exactly on beat 2,064.
                     A TDEST 0 frame is made with TLAST on beat 0 or 259 and no
                     later beat.
a_made_count         Lemma: the count of beats made agrees with the beat
                     maker's own count.
a_made_frame         Lemma: a frame in progress has its descriptor at the head
                     of the descriptor queue.
a_desc_queue         Lemma: the descriptor queue's count agrees with its
                     pointers.
==================== ==========================================================

The ``reach`` task covers a stalled beat, the status-only frame of the
chosen request and the first beat of its full sector frame.

2.6 Stop time
-------------

``azr_sched_stop`` alone at its full size (5 result sets), with every input
free, and the checker ``azr_sched_stop_check`` bound into it. A candidate's
stop time is an absolute clock, held in the unit as the clocks left to it.

==================== ==========================================================
Property             Statement
==================== ==========================================================
a_candidate          While a sector stays a candidate, the clocks left to its
                     stop time fall by one per clock at most, so the stop time
                     never moves earlier once set.
==================== ==========================================================

The stop time the candidate sets for an older sector is its own, earlier by
the cost of the frames between the two. The checker states that it never
moves earlier while that cost holds (``a_older``), in simulation only,
because the bit-level induction of the subtraction did not finish within
three minutes. The ``reach`` task covers a candidate whose stop time is
kept, one whose stop time moves later and a stop.

3. Results
==========

``make formal`` runs every task of every ``.sby`` file in ``dv/formal`` and
fails unless each ends in PASS. A failed, undecided or timed-out task fails
it, and so does a task without a status.

=============== ===================== ============= ========================= ======
Job             Task                  Engine        Kind                      Result
=============== ===================== ============= ========================= ======
azr_fifo        depth2, depth3,       abc pdr       unbounded proof           PASS
                depth4
azr_buf_arb     agents2, agents3      abc pdr       unbounded proof           PASS
azr_buf_rsp     sets_narrow,          abc pdr       unbounded proof           PASS
                sets_wide,
                samples_narrow
azr_sched       exclusive             smtbmc yices  bounded, 14 clocks        PASS
azr_sched       rx_owner              smtbmc yices  bounded, 14 clocks        PASS
azr_sched_stop  prove                 smtbmc yices  unbounded, 2-induction    PASS
azr_sched_stop  reach                 smtbmc yices  cover, 8 clocks           PASS
azr_output      order                 abc bmc3      bounded, 14 clocks        PASS
azr_output      length                smtbmc yices  unbounded, 2-induction    PASS
azr_output      reach                 smtbmc yices  cover, 7 clocks           PASS
=============== ===================== ============= ========================= ======

The framer's order properties are proved to a bound of 14 clocks after
reset only. That bound holds status-only frames and the first beats of full
frames, but no whole full frame, which needs 260 beats, and no LLR frame.
An unbounded proof with abc pdr was stopped undecided after ten minutes with
2 of its 10 properties proved, and the bounded steps take longer each time
(87 s for step 13), so the bound was set at 14 clocks. The frame lengths
are proved without bound by the ``length`` task, and random simulation runs
the order properties over whole frames (Section 4). A steady stream of
status-only frames can hold back an LLR frame without limit, since a sector
frame starts first. Past 2,048 requests the 12-bit sequence numbers of
``a_llr_order`` and ``a_llr_requested`` would then wrap, which is one more
reason why the order properties are not stated without bound.

The first run of ``rx_owner`` on the reworked scheduler failed at step 13.
A marker with no free result set had given the set of an overrun victim to
the new sector in the same clock, and a stop computed in the stop-time
pipeline for the victim then stopped the new sector, the one being
received, which gave back its array. Each stage of that pipeline now drops
the entries that a marker reallocates, and the task passes.

Two properties of the stop time and of ownership are not proved. That a
sector stopped in mid-pass carries in its hand-off the mask of the segments
whose jobs completed in that pass needs the whole scheduler, and no job for
it was written. The ownership of result sets and of sample arrays at a
reduced size, by induction, was not attempted, and the ``azr_sched`` bound
of 14 clocks above stands.

The scheduler's two properties are proved to a bound of 14 clocks after
reset, which covers every input sequence of that length, including markers
that take every sample array and truncated sectors, but not the 32 job
completions after which a sector leaves its first pass. The scheduler gained
its credit pool and latency guard after the first proofs. On it, the
unbounded proof of ``a_exclusive`` with abc pdr was stopped undecided after
five minutes, and the time of each further bounded step doubles (91 s at
step 15), so the bound was cut from 25 to 14 clocks. Both figures are listed
as known issues.

Each job was run once against a planted fault on a copy of the RTL, and none
ended in PASS. The arbiter that grants several agents, the response one clock
early, the free-array search that picks a taken array (``a_exclusive``) and
the intake's array loaded from that search on a truncation (``a_rx_owner``,
step 3) gave counterexamples. The FIFO read pointer that does not wrap gave one at depth 3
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
  Verilator and in the simulator. It drives the framer wrapper too, reset
  only at the start and halfway, so that whole sector and LLR frames leave
  and the stream-side lengths (``a_sector_last``, ``a_llr_last``, in
  simulation only) are checked on them. It fails unless frames
  end and a chosen request leaves whole.
* ``azr_sched_own`` and ``azr_sched_stop_check`` are bound into the
  scheduler of the top-level testbench, which runs the ``truncation`` and
  ``random`` cases in the simulator.

The RTL's own assertions state part of the same rules and run in every test:
``a_no_overflow`` and ``a_no_underflow`` (``azr_fifo``), ``a_one_grant`` and
``a_grant_when_asked`` (``azr_buf_array``), ``a_latency`` and ``a_no_stray``
(``azr_buf_rsp``) and ``a_alloc_free_array`` (``azr_sched``).
