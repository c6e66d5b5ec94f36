# Azumaya-RDC

Azumaya-RDC is the read-path detector of a nearline hard-disk SoC. It takes
6-bit ADC samples, equalizes them, holds whole 4 KiB sectors in SRAM, and
decodes each sector by alternating a 16-state pattern-dependent
noise-predictive max-log-MAP detector with a layered QC-LDPC decoder over up
to eight global iterations. A soft-aided double-error-correcting BCH decoder
over GF(2^16) cleans up what remains. Sectors leave in arrival order on a
128-bit AXI4-Stream, and registers sit behind APB4. The large build takes 8
samples per clock (2.88 Gb/s at 360 MHz) and the small build 4.

```
 adc_* ──► INTAKE ─────────────────► SECTOR BUFFER ◄─────────────────────────────┐
           FIR, erasure detector,     4 sample arrays, 5 result sets             │
           LMS taps (azr_lms)           │ narrow              │ wide             │
                                        ▼                     ▼                  │
                                    DETECTOR ◄──Le_ldpc──  LDPC ──s1,s3──► OUTER ─┴──► OUTPUT ──► m_axis_*
                                    E window   ──Le_det──► 2 circulants    BCH        sector and
                                    engines                per clock       decoder    LLR frames
                                        ▲                     ▲              ▲           ▲
                                        └──────────────── SCHEDULER ─────────┴───────────┘
 APB ──► REGISTERS (azr_cfg_t, counters, interrupt) ──► every unit
```

## Features

* Intake: 10-tap FIR on P samples per clock with working taps adapted by
  block sign-sign LMS toward the programmable 3-tap target, a thermal-asperity
  and drop-out detector with guards before and after a span, marker
  acceptance, truncation, and 64-position word writes.
* Sector buffer of single-port RAMs behind `azr_ram_sp`: four sample arrays
  and five result sets (Le_det, Le_ldpc, data area), one unit per array
  kind, narrow and wide accesses, fixed-priority arbiters. With
  `AZR_SYNTH_MACROS` the wrappers tile arrays over 4,096 bits onto the ASAP7
  fakeram and fakeregfile macros, whose simulation models are in `dv/ram/`.
* Detector with E window engines (16 large, 8 small): PDNP branch metrics
  with 8 pattern filters and 32 ideal values, forward recursion and
  per-window backward recursion with 32-step acquisition, normalized path
  metrics, forward metrics in two-port register files behind `azr_ram_2p`
  with a bypass for each window's last position, 7-bit extrinsic,
  word-aligned segment jobs, hidden acquisition of the next job, job cancel
  that frees the engine within 65 clocks, first-pass streaming, a priori
  input on later passes, erasures, and the LMS gradient sums.
* LDPC decoder, layered normalized min-sum with 6-bit messages, two
  circulants per clock (one small), two banked posterior memories used by
  consecutive runs, the next run's Le_det preloaded into the idle one, end
  pass and drain overlapped with the next run, write buffer and bypass,
  write-pending interlock, compressed check memory, early stop, iteration
  caps, stop after the current iteration, and an end pass writing Le_ldpc,
  hard decisions and the BCH syndromes of the word less the coset.
* Code of 16 x 145 circulants of 256, column weight 4, girth 8, designed and
  proved by `scripts/azr_gen_ldpc.py` (`doc/ldpc_code.rst`).
* Global scheduler: sector table, first-pass jobs and first runs ahead of
  later work, separate first and later caps, credit pool, global iteration
  limit, stop times set by younger sectors from guaranteed clock bounds,
  cut passes reported by their segment mask, a per-sector buffer rule, and
  every retirement and error outcome of the specification, with a 16-entry
  status queue.
* Outer decoder: 64-position read pass with syndromes, the set of
  unsatisfied LDPC checks and an exact rank-based 16-least-reliable list,
  closed forms and 16 trials, pipelined GF(2^16) inverse and discrete
  logarithm, the BCH word stored as a fixed coset, the first ranked candidate
  that leaves at most `CHECK_LIMIT` unsatisfied LDPC checks applied in the
  sector frame.
* Output framer with sector frames (status, schedule and data beats) on
  TDEST 0 and LLR frames on TDEST 1, in sequence order, under backpressure.
* APB4 register block with locking, PSLVERR, counters and a level interrupt.
  The C header is `sw/azr_regs.h`.

The specification is `doc/interface.rst`. The units and their ports are in
`doc/microarchitecture.rst`, and the review findings with the tests that
cover them in `doc/design_review.rst`.

## Running

The test command, which CI runs through `.ci/run`, is

```
make lint test elab mutants coverage formal
```

`make lint` runs Verilator `-Wall` and slang on both builds, with the waivers
and their reasons in `rtl/azr_lint.vlt`. `make test` runs the model
self-tests, the galois check of GF(2^16) and BCH decoding, the detector,
LDPC and outer decoder unit testbenches, and the top-level cases of
`dv/tests/cases` in the simulator and in Verilator for both builds
(`dv/tests/README.rst`). `make
elab` reads the whole design through synthesis with latches, combinational
loops, undriven and multiply driven nets refused. `make mutants` runs the
mutant table of `dv/mutants`, `make coverage` measures line and branch
coverage (`doc/coverage.rst`) and `make formal` runs the proofs
(`doc/formal.rst`). Outside CI, `make synth` synthesizes both builds
(`doc/synthesis.rst`), `make perf` compares the fixed-point and
floating-point decoders (`doc/performance.rst`), and `make test-long` and
`make test-throughput` run the 200-sector and full-load measurements. `make
gen` regenerates the constant tables. The tools behind each target and their
versions are listed in `tools/README.rst`.

## Measured results

The figures in the following table were measured on this repository by the
make target named with each. Targets that the requirements set are given
beside the figure.

| Result | Figure | Target | Make target |
|---|---|---|---|
| Lint, both builds | clean beyond the waivers | | `make lint` |
| Synthesis read, both builds | no latch, loop, undriven or multiply driven net | | `make elab` |
| Top level, both builds, both simulators | status, data and LLR beats of every sector equal to the model in every case | bit-exact | `make test-top` |
| Detector and LDPC units, both builds, both simulators | every output equal to the model | bit-exact | `make test-det`, `make test-ldpc` |
| Outer decoder unit, both simulators | OUT, BCH, CORR and every decision word equal to the model, 300 sectors per seed | bit-exact | `make test-outer-unit` |
| LDPC clocks per iteration | 292 large, 582 small | about 290 | `make test-ldpc` |
| LDPC code | girth 8, rank 4,095 | girth 8 | `make gen` |
| BCH, weight 2 or less | 910 of 910 corrected | all | `make test-outer` |
| BCH, weight 3 with a position among the 16 least reliable | 600 of 600 corrected | 95 % | `make test-outer` |
| BCH, hopeless sectors delivered as corrected | 0 of 400 | | `make test-outer` |
| Fixed-point model against floating point at SFR 1e-2, up to 8 global iterations | 0.11 dB (18.86 against 18.74 dB) | 0.3 dB | `make perf` |
| 200 sectors at 18.85 dB, retired for budget and decodable with the full budget | 189 large (after the guard rework), 177 small (before it) | 0 | `make test-long` |
| 200 sectors, latency of sectors converging in their first global iteration | no such sector at 18.85 dB | 1.5 sector times | `make test-long` |
| Full load, early stop off, detector passes and LDPC iterations per sector time | 1.44 and 10.0 large, 1.47 and 11.0 small | 2 and 16 | `make test-throughput` |
| Line and branch coverage of the RTL | 98.5 % and 98.0 % | 90 % | `make coverage` |
| Proofs | FIFO, arbiter and response timing unbounded; scheduler ownership bounded at 14 clocks | | `make formal` |
| Synthesis, large build, slow corner, 360 MHz | 3,495,399 cells, 396 macros, +3.3 ps estimated, -2,568 ps before buffering | 360 MHz | `make synth` |
| Synthesis, small build, slow corner, 360 MHz | 2,055,977 cells, 320 macros, +10.7 ps estimated, -2,229 ps before buffering | 360 MHz | `make synth` |
| Mutants | see `dv/mutants/README.rst` | | `make mutants` |

`doc/synthesis.rst` gives the synthesis figures per unit and
`doc/coverage.rst` the coverage per file.

## Known issues

* The budget target of the 200-sector run is missed after two attempts at
  the latency guard. The guard now follows the overlapped timeline and grants
  half of the sectors a second global iteration at a cap of 1 in the large
  build, but 189 of 200 sectors are still retired for budget although the
  model decodes them with the full budget. A later pass takes about 3,620
  clocks at full line rate, because the younger sector's first-pass jobs
  share the engines, so no larger cap fits the younger sector's deadline. The
  small build was measured before the rework (177). At 18.85 dB no sector
  converged in its first global iteration, so the latency target was not
  measured, and the guard's constants come from back-to-back runs only. The
  SNR comes from a 400-sector sweep per point, and the failure rate varies
  with the channel instance.
* Full-load throughput is below the architecture's 2 passes and about 14
  LDPC iterations per sector time (table above). Most of the loss comes from
  the buffer rule, which retires the oldest sector (RSN 4) whenever its later
  pass could not end before the sector being received, and part from the
  start and end of the 12-sector run. The LDPC structure itself
  gives about 14 iterations per sector time against 16 nominal, because the
  end pass and first-touch stalls are not overlapped with another sector's
  run (DR-14). A second posterior memory is not built.
* Layout, equivalence checks and gate-level simulation have not been run.
  Synthesis meets 360 MHz by its estimate of the layout only, the netlist
  before buffering has negative slack on wide-fan-out nets, and recovery and
  removal of `rst_n` are unchecked. Synthesis warns of reads past the end of
  arrays whose depth is not a power of two, which have not been checked.
* The window engines keep their forward metrics in flip-flops (229 Kb in the
  large build), because the array is read in the clock it is rewritten.
* A cancelled detector job that shares an engine with a live job of another
  sector runs to its end with its writes dropped.
* The outer decoder handles one sector at a time, so a converged sector can
  wait about 750 clocks behind an unconverged one. A wrong LDPC parity bit
  makes a sector uncorrectable even when every information bit is right. A
  converged wrong codeword (RSN 7) and a nonzero BCH bias are exercised by the
  model tests only.
* The LLR frame of a sector whose later pass was cancelled part way, and the
  data beats of a sector with no completed end pass, are undefined by the
  specification.
* A sector whose samples carry no information (Le_det all zero, for example
  fully erased) decodes to the all-zero codeword, which both syndromes accept,
  so it leaves as clean.
* `azr_sched.sv`, `azr_ldpc_ctrl.sv`, `azr_sector_buffer.sv`,
  `azr_det_engine.sv` and `azr_output.sv` are longer than the 600-line guide.
* The LDPC write buffer's merge of a second write to one column is never
  exercised. The testbench leaves a clock between APB accesses, so
  back-to-back APB accesses are not tested.
* Mutants M34, M35 and M38 survive their tests and are listed in
  `dv/mutants/README.rst`. Each looks equivalent, but none is proved.
* The scheduler's ownership properties are proved only to 14 clocks after
  reset, because each further bounded step doubles in time on the scheduler
  with its credit pool and guard, and its unbounded proof did not finish. The
  output framer's ordering has no proof.
