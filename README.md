# Azumaya-RDC

Azumaya-RDC is the read-path detector of a nearline hard-disk SoC. It takes
6-bit ADC samples, equalizes them, holds whole 4 KiB sectors in SRAM, and
decodes each sector with a 16-state pattern-dependent noise-predictive
max-log-MAP detector and a layered QC-LDPC decoder, checked by a
double-error-correcting BCH code over GF(2^16). Sectors leave in arrival
order on a 128-bit AXI4-Stream. Registers sit behind APB4. The large build
takes 8 samples per clock (2.88 Gb/s at 360 MHz) and the small build 4.

```
 adc_*  ──► INTAKE ─────────────► SECTOR BUFFER ◄──────────────────────────┐
            10-tap FIR,            4 sample arrays, 5 result sets           │
            sector framing           │ narrow             │ wide            │
                                     ▼                    ▼                 │
                                 DETECTOR ──Le_det──►   LDPC ──► OUTER ─────┴──► OUTPUT ──► m_axis_*
                                 E window engines     2 circulants   s1, s3       sector and
                                     ▲                per clock       decision     LLR frames
                                     └─────────── SCHEDULER ─────────────────────────┘
 APB ──► REGISTERS (azr_cfg_t, counters, interrupt) ──► every unit
```

## Features

The following are built and run in the top-level tests.

* Intake with the 10-tap FIR on P samples per clock, rounding and
  saturation to 8 bits, marker acceptance while enabled, truncation on an
  early marker, and 64-position word writes into the sample array.
* Sector buffer of single-port RAMs behind `azr_ram_sp`, four sample arrays
  and five result sets (Le_det, Le_ldpc, data area), narrow and wide
  accesses, fixed-priority arbiters. With `AZR_SYNTH_MACROS` the wrapper
  tiles arrays over 4,096 bits onto the ASAP7 fakeram macros, whose
  simulation models are in `dv/ram/`.
* Detector with E window engines (16 large, 8 small): PDNP branch metrics
  with 8 pattern filters and 32 ideal values, forward recursion with 32-step
  acquisition, per-window backward recursion with 32-step acquisition,
  normalized path metrics, 7-bit saturated extrinsic, word-aligned segment
  jobs, the next job's acquisition hidden in the current job's last window,
  job cancel, and first-pass jobs that stream as the sector arrives.
* LDPC decoder, layered normalized min-sum with 6-bit messages, two
  circulants per clock (one small), banked posterior memory with a write
  buffer and bypass, a write-pending interlock, compressed check memory,
  first-touch reads of Le_det, early stop on a clean iteration, iteration
  cap, and an end pass writing Le_ldpc, hard decisions and the BCH
  syndromes.
* Code of 16 x 145 circulants of 256 with column weight 4 and girth 8,
  designed and proved by `scripts/azr_gen_ldpc.py` (`doc/ldpc_code.rst`).
* Scheduler with the sector table, sequence numbers, sample-array and
  result-set allocation, truncation, buffer-full and overrun handling, a
  16-entry status queue, and hand-off in sequence order. Every sector gets
  one global iteration.
* Outer decision for converged sectors (clean, or failed as a wrong
  codeword).
* Output framer with sector frames on TDEST 0 and LLR frames on TDEST 1, in
  sequence order, under backpressure.
* APB4 register block holding `azr_cfg_t`, with locking, PSLVERR, counters
  and a level interrupt. The C header is `sw/azr_regs.h`.

The specification is `doc/interface.rst`. The units and their ports are in
`doc/microarchitecture.rst`, and the review findings in
`doc/design_review.rst`.

## Running

The test command, which CI runs through `.ci/run`, is

```
make lint test elab mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds, with the
waivers and their reasons in `rtl/azr_lint.vlt`. `make test` runs the model
self-test, the detector and LDPC unit testbenches, and the top-level cases of
`dv/tests/cases` in the simulator and in Verilator for both builds. `make
elab` reads the whole design through synthesis with latches, combinational
loops, undriven and multiply driven nets refused. `make mutants` runs the
mutant table of `dv/mutants`. `make gen` regenerates the constant tables.
`make synth`, outside CI, synthesizes both builds whole and at full size at
the ASAP7 slow corner and 360 MHz, with the constraints of `syn/azr.sdc`,
and writes its reports to `build/synth-large` and `build/synth-small`. The
results are in `doc/synthesis.rst`. The tools behind each target and their
versions are listed in `tools/README.rst`.

## Measured results

The figures in the following table were measured on this repository by the
make target named with each.

| Result | Figure | Target |
|---|---|---|
| Lint, both builds | no warning beyond the waivers | `make lint` |
| Synthesis read, both builds | no latch, loop, undriven or multiply driven net | `make elab` |
| Model self-test | 118 checks pass | `make test-model` |
| Detector unit, both builds, both simulators | every Le_det equal to the model, 3 seeds | `make test-det` |
| LDPC unit, both builds, both simulators | iterations, Le_ldpc, decisions and syndromes equal to the model, 2 seeds | `make test-ldpc` |
| LDPC clocks per iteration | 292 large, 582 small | `make test-ldpc` |
| Top level, both builds, both simulators | status, data and LLR beats of every sector equal to the model | `make test-top` |
| LDPC code | girth 8, rank 4,095 | `make gen` |
| Synthesis, large build, slow corner, 360 MHz | 3,470,466 cells, 396 macros, +4.1 ps estimated worst slack | `make synth` |
| Synthesis, small build, slow corner, 360 MHz | 1,947,348 cells, 320 macros, +15.4 ps estimated worst slack | `make synth` |
| Mutants | see `dv/mutants/README.rst` | `make mutants` |

## Known issues

* Later global iterations, the credit pool and the latency guard are not
  built. Every sector gets one detector pass and one LDPC run, and the
  200-sector latency and budget targets have not been measured.
* The soft-aided BCH decoder is not built. An unconverged sector leaves as
  failed with BCH 0 and its LLRs.
* The erasure detector and equalizer adaptation are not built. Erasure
  flags are 0, and the taps are those programmed.
* Layout and equivalence checks have not been run. Synthesis meets 360 MHz
  by its estimate of the layout only, and the netlist before buffering has
  negative slack (`doc/synthesis.rst`). The fixed-point performance target (within
  0.3 dB of floating point at a sector failure rate of 1e-2) has not been
  measured. Coverage and formal targets do not exist yet.
* The scheduler's mutant share (M24 to M26, M28) is not in the suite,
  because M26 (STATUS.IDLE reset value, visible only in the first clock
  after reset) and M28 (buffer-full detection) survive until tests of an
  access in the first clock after reset and of a full buffer exist.
* With four circulants per column and a per-run overhead of about 250
  clocks, the LDPC delivers about 14 iterations per sector time against 16
  nominal (DR-14).
* A cancelled detector job stops writing at once, but its engine stays busy
  until the job's natural end.
* Each window engine keeps its window buffers and forward metrics in flops,
  about 20 Kb per engine.
* `azr_det_engine.sv`, `azr_sched.sv` and `azr_ldpc_ctrl.sv` are longer than
  the 600-line guide.
* The LDPC write buffer's merge of a second write to one column is never
  exercised by the unit test.
* A sector whose samples carry no information (Le_det all zero) decodes to
  the all-zero codeword, which both syndromes accept, so it leaves as clean.
