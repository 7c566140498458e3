# Bilby-GMSK

Bilby-GMSK is a coherent demodulator for precoded GMSK (BT = 0.25) telemetry at 1 to 90 Mbps, written in
SystemVerilog. One instance takes 12-bit complex baseband at 360 MS/s on a single 360 MHz clock, recovers
carrier and symbol timing, and delivers 4-bit soft bits and framed data on AXI4-Stream. Software sees it
through an APB4 register port and one level interrupt. Four instances are meant to share a die.

```
 i_smp ─► cond_front ─► decim ─► agc ─┬─► replay ring ─► timing ─► nco ─► carrier ─┬─► detector ─► framesync ─► output ─► AXI4-Stream
 360 MS/s   DC, clip    CIC+HB  presence│   (SRAM)        Farrow   derot  C0, Costas│
                                       └─► estimator (square, CIC ÷300, FFT)        └─► timing error detector
             acq_ctrl ◄── presence, estimate, lock detectors          regs (APB4) ──► every unit
```

## Features

- Decimation by 1 to 64 in powers of two to 4 to 8 samples per bit, then a cubic Farrow to exactly four.
- Square-and-DFT coarse frequency estimate (1,024 to 4,096 points in SRAM) that sets the NCO before
  pull-in, with half-bin search and droop equalization.
- 65,536-sample replay ring, written from signal presence and replayed at the first lock with a two-pass
  rewind, handing over to live samples without a gap.
- Laurent C0 matched filter, Costas loop with an every-sample detector in pull-in and a per-bit
  active-arm detector in track, optional third-order ramp path, phase lock and excursion detectors.
- Timing loop on the C0 output, independent of the carrier phase.
- Three-tap Wiener equalizer, hard and soft decisions scaled by a running Eb/N0 estimate.
- Frame synchronizer with a 16- to 64-bit marker in four rotations, flywheel, slip detection and
  per-frame status.
- Acquisition controller (presence, estimate, pull-in, verify, track, hold, reacquire), every state
  bounded by a programmable timeout.
- Shadowed configuration applied at a frame boundary and carried through the datapath as epochs.
- 32-bit saturating counters, W1C interrupt status and a clean close path for soft reset and disable.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file; `bgm_top.f` lists the build |
| `sw/` | `bgm_regs.h` register header |
| `doc/` | Specification, interface, register map, design review, verification plan (reStructuredText) |
| `dv/unit/` | Unit benches with their NumPy models |
| `dv/model/`, `dv/tb/`, `dv/tests/cases/` | Reference model, top-level bench and its cases |
| `dv/mutants/` | Deliberate test bugs: the mutant table, its draw script and its runner |
| `formal/` | SymbiYosys proofs |
| `syn/` | ORFS configuration and constraints for ASAP7 |

## Running

The CI entry point is `.ci/run`, which installs what it needs and runs

```
make ci
```

Individual targets: `make lint`, `make elab`, `make test`, `make unit-<name>`, `make top-<case>`,
`make formal`, `make coverage`, `make mutants`, `make synth`, `make pnr`. The target runs `make top-acq`,
`make top-falselock`, `make top-ber` and `make top-jitter` sit outside `make ci`. `make synth` takes the
full-size design, while `make pnr` lays out sub-units one by one from the same configuration and SDC in
`syn/`, because the full design is far past 40,000 cells (see `syn/README.rst`).

## Measured results

Each figure names the make target that measured it. The target runs were made once on the RTL before
the last controller, ring and decimator changes, and the synthesis run on the RTL before the last timing fixes.

| Measure | Requirement | Result | Target |
| --- | --- | --- | --- |
| Acquisition, 4 Mbps, 5 dB, 2,048 points, 16 seeds | 15 of 16 within 2.5 ms, no bit lost | 14 of 16 (not met) | `make top-acq` |
| False lock, 2 ms of noise, 16 seeds | no lock | 16 of 16 | `make top-falselock` |
| Eb/N0 at BER 1e-3, 10 Mbps | within 0.5 dB of the float model | 7.49 dB against 7.30 dB | `make top-ber` |
| Eb/N0 at BER 1e-3, 90 Mbps | within 0.5 dB of the float model | 7.45 dB against 7.22 dB | `make top-ber` |
| Phase-error variance over the bound, 5 / 7 / 10 dB | at most 2 | 17.2 / 1.71 / 1.58 (5 dB not met) | `make top-jitter` |
| Float model BER 1e-3, 10 / 90 Mbps | yardstick | 7.30 / 7.22 dB | `make model-yardstick` |
| Default test suite | all pass | 34 of 34 (16 unit tests, 18 top-level cases) | `make test` |
| RTL line and branch coverage, unit and top-level runs | 90 % | 99.3 % of lines, 98.7 % of branches; 26 of 31 cover points hit, 5 listed in `dv/coverage/unhit.txt` | `make coverage` |
| Formal proofs | all proved | 5 of 5: controller bounds unbounded, NCO phase continuity by induction at depth 4, ring order and data bounded at depths 32 and 24, ring covers reached | `make formal` |
| Mutants | 30, at most two waived | 28 killed, 2 waived (`dv/mutants/waivers.tsv`) | `make mutants` |
| Worst setup slack at the slow corner, 2.777 ns | no negative slack | -415 ps in the Eb/N0 reciprocal, since replaced by a constant table and not rerun | `make synth` |
| Cell count, full size | none stated | 606,523 cells and 34 RAM macros | `make synth` |

`make top-ber` itself reports the target as not met, because two of its 5 dB points fall short of
200,000 bits (at 90 Mbps the 5 dB run delivered nothing, at 10 Mbps it counted 195,552 bits). The
1e-3 crossings above come from the 6 to 8 dB points.

## Limits

- The highest received bit rate at D = 1, Doppler and transmitter clock error included, is
  f_clk/4 = 90.000 Mbps. A link planned at exactly 90 Mbps with +24 ppm of code Doppler overflows the
  ring after about 7.5 s. The overflow is detected, counted and aborts the frame that spans it.
- Two pure 180-degree channel phase steps inside one frame leave the marker form unchanged and are not
  detected. They are left to the decoder's own check.

## Known issues

Each item is a missed target, a weakness found by a test, a probe or by reading, or a part not yet
built. Failing test cases, if any, are listed with their reasons in `dv/known_issues.txt`.

- Acquisition target missed: 14 of 16 seeds (`make top-acq`). In the two failing seeds the loops lock
  quickly in pull-in at 5 dB, lose lock in VERIFY and fall back to a full estimate, which costs 1.7 ms.
  The timing lock metric cannot reject noise on its own (it spans nearly its whole range on noise), so
  a premature timing lock in pull-in is possible.
- Phase-jitter target missed at 5 dB: 17.2 times the bound (`make top-jitter`), from timing slips of the
  squared-signal timing detector. The float model improves to 1.56 times with a Gardner detector on the
  active arm in track, which is not built.
- At 90 Mbps and 5 dB the `make top-ber` run delivered no bits.
- VERIFY has no frequency check after a rate change, because the NCO rescales after the controller has
  moved to REACQUIRE.
- Two cover points of the top bench never fire although their cases pass (`c_rate_change_commit_applied`
  and `c_clean_rewind_frame`). Both are bench faults not yet found and are listed in
  `dv/coverage/unhit.txt`.
- The coverage totals count the three generated constant tables (sine, twiddle and droop), which make up
  about half of the counted lines. Without them an earlier unit-only run gave 98.6 % of lines and 96.1 %
  of branches.
- Synthesis and timing were not rerun after the Eb/N0 reciprocal became a constant table and the loop
  correction FIFOs were cut to their primed depth.
- Area: the full design synthesizes to about 606,000 cells (`make synth`, RTL before the last timing
  fixes), too large for four instances per die as it stands. The C0 filter alone is about 148,000
  cells because its 21 taps stay independently programmable, so they are not folded. The timing and NCO
  units are the next largest.
- APB read data is a combinational mux from `i_paddr` to `o_prdata`. It met the period before placement
  with 315 ps to spare under the 30 % port budgets and was not checked after placement.
- Layout (`make pnr`) ran unit by unit on four sub-units of about 12,000 cells each. `bgm_timing_loop`
  routed with no DRC violation and positive setup slack at both corners, and missed hold at BC by
  0.5 ps. The hold margin has since been raised and the run was not repeated. The other three units had
  not finished routing. No gate-level simulation was run.
- The settle pass of a rewind starts at the mark, which can lie up to one presence window before the
  onset. At 1 Mbps the whole settle pass can then be noise, and pass 2 re-acquires on the replayed onset
  with track gains.
- The presence detector learns its noise floor after a clear, so a signal already present at enable is
  not detected as an onset. The blind-retry timeout of PRESENCE covers this.
- The carrier loop's every-sample pull-in gains did not settle reliably on residuals of 500 Hz to 1 kHz at
  1 Mbps in the carrier unit bench.
- In the float model the squared-signal timing detector slips about once every 16,000 bits at 5 dB,
  which puts the model's phase-error variance at 4.65 times the bound there (`make model-yardstick`).
- The estimator combines only one of the two spectral lines of the squared signal. A 1,024-point
  estimate has no margin at 1 Mbps (11.7 dB with signal against 11.3 dB on noise, `make model-margin`
  with size 10), so software must use 2,048 or 4,096 points below 4 Mbps.
- The saturation-burst detector opens its window at a flagged sample rather than sliding it, so a
  pattern that only just meets the count across two windows can be missed.
- A frame synchronizer tolerance of a quarter of the marker length or more makes the rotation
  ambiguous. The lowest matching form wins.
- The detector's Eb/N0 estimate reads 0.3 to 0.6 dB low because residual intersymbol interference
  counts as noise.
- `FREQ` and `FREQ_FRAC` are separate registers and are not captured together.
- The replay proofs are bounded (order at depth 32, data at depth 24). The NCO proof's induction depth of
  4 is shorter than an estimator load, so a fault on that load shows as an undecided proof (which fails
  the target) rather than a trace.
- Verilator 5.052 accepts array indices past the end of an array without a warning, so two mutants
  (M05 and M16) could not be told apart by simulation alone. M05 is caught by a check inside the
  decimator bench, M16 is waived because slang rejects the line.
