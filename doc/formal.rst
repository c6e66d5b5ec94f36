.. ============================================================================
.. formal.rst : formal proofs of the buffer and scheduler units
.. ============================================================================

=========================
Azumaya-RDC Formal Proofs
=========================

1. Scope
========

Formal proofs cover the units whose faults random simulation finds late: the
generic FIFO, the array arbiter, the read response path of the sector buffer
and the ownership of sample arrays in the scheduler. Each proof runs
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

``azr_fifo`` with 2-bit entries at depths 3 and 4, against a shift-register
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

3. Results
==========

``make formal`` runs every task of every ``.sby`` file in ``dv/formal`` and
fails unless each ends in PASS. A failed, undecided or timed-out task fails
it, and so does a task without a status.

=============== ===================== ============= ========================= ======
Job             Task                  Engine        Kind                      Result
=============== ===================== ============= ========================= ======
azr_fifo        depth3, depth4        abc pdr       unbounded proof           PASS
azr_buf_arb     agents2, agents3      abc pdr       unbounded proof           PASS
azr_buf_rsp     sets_narrow,          abc pdr       unbounded proof           PASS
                sets_wide,
                samples_narrow
azr_sched       exclusive             smtbmc yices  bounded, 14 clocks        PASS
azr_sched       rx_owner              smtbmc yices  bounded, 14 clocks        PASS
=============== ===================== ============= ========================= ======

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
  Verilator and in the simulator.
* ``azr_sched_own`` is bound into ``azr_sched`` of the top-level testbench,
  which runs the ``truncation`` and ``random`` cases in the simulator.

The RTL's own assertions state part of the same rules and run in every test:
``a_no_overflow`` and ``a_no_underflow`` (``azr_fifo``), ``a_one_grant`` and
``a_grant_when_asked`` (``azr_buf_array``), ``a_latency`` and ``a_no_stray``
(``azr_buf_rsp``) and ``a_alloc_free_array`` (``azr_sched``).
