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
Intake             azr_intake              FIR, quantizer, word packing, marker handling
Sector buffer      azr_sector_buffer       4 sample arrays, 5 result sets, arbiters
Detector           azr_detector            Job dispatch, E window engines
LDPC               azr_ldpc                Layered decoder, end pass, syndrome unit
Scheduler          azr_sched               Sector table, grants, retirement, hand-off
Outer decoder      azr_outer               Syndrome store, sector decision
Output             azr_output              AXI4-Stream framer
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
               outer narrow read                      azr_set_addr_t
Le_ldpc        LDPC wide write, detector read,        azr_lel_wrw_t, azr_set_addr_t,
               outer narrow read                      azr_set_addr_t
Data area      LDPC wide write, output wide read      azr_dat_wrw_t, azr_set_wide_addr_t
============== ====================================== ==========================================

The intake write has no ready. It is always granted, and the intake issues
at most one write every 64 / P clocks. The data area holds the 129
information columns only.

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

4.2 Scheduler and detector
--------------------------

``job`` (``azr_job_t``, valid and ready) asks the detector to run one
segment. The detector takes a job when an engine is free. ``job_done``
(``azr_job_done_t``, event) reports the job's last Le_det word written.
``cancel`` with ``cancel_tag`` (event) stops every queued or running job of
that sector at once. No write of a cancelled job reaches the buffer after
the clock that follows ``cancel``, and no ``job_done`` is reported for it.
The detector reads the result set whose index equals the job's tag.

A first-pass job for segment j is issued when the sector's words up to
segment end + 32 positions (or the sector end) are written.

4.3 Scheduler and LDPC
----------------------

``run`` (``azr_run_t``, valid and ready) starts a run on the result set
``tag``. ``run_done`` (``azr_run_done_t``, event) follows the end pass.
``syndrome`` (``azr_syndrome_t``, event) carries s1 and s3 of the end pass
to the outer decoder no later than ``run_done``. The LDPC decodes one sector
at a time.

4.4 Scheduler, outer decoder and output
---------------------------------------

``handoff`` (``azr_handoff_t``, valid and ready) passes retired sectors in
sequence order to ``azr_outer``, which completes OUT and BCH and issues
``frame`` (``azr_frame_req_t``, valid and ready) to ``azr_output``.
``set_free`` with ``set_free_tag`` (event) returns a result set when the
last beat of the sector's frames has been taken. The output reads the data
area by wide reads and the LLR arrays by narrow reads.

4.5 Counters
------------

``azr_output`` raises ``azr_events_t`` pulses when a status beat is taken,
and ``azr_sched`` raises ``sector_in`` and ``lost``. ``azr_regs`` ORs the
event structs and counts.
