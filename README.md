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
  rewind, handing over to live samples without a gap. Where the settle pass would end before the
  presence decision point (at 1 Mbps), it runs on past that point, and the lock detectors are held
  through it.
- Laurent C0 matched filter with 11 programmable symmetric coefficients, Costas loop with an
  every-sample detector in pull-in and a per-bit active-arm detector in track, optional third-order
  ramp path, phase lock and excursion detectors. Carrier lock is set only four windows after a
  clear, and a level floor drops it on exact zeros or any other input too weak to judge.
- Timing loop on the C0 output: a squared-signal Gardner detector in pull-in and an active-arm Gardner
  detector from verify on, with a lock detector that sets lock on the timing phase and line strength
  and drops it on a failed phase test or on two weak windows in a row. A `TIM_LOCK_CFG` write with a
  window below 8 is refused with PSLVERR.
- Staged loop handover: the carrier keeps its every-sample detector until VERIFY, and the timing loop
  moves to its active-arm detector, with its rate restarted from nominal, only after a pull-in window
  has passed the lock tests. Timing lock is reported only on the active-arm detector. A square-law
  pull-in resting at the half-bit point is moved half a bit.
- Loop delays that carry the narrow detector error, with the gains applied after the fixed delay.
- DC tracker with a fast gear after a clear and a slow corner that falls with D at 2 and 1 Mbps, so
  that it stays clear of the centre of a low-rate signal.
- Multipliers that run once per bit are shared over the clocks of a bit (Wiener equalizer, Eb/N0
  chain, timing detectors), and the wide products are built from radix-4 Booth rows with ripple-carry
  adds, which the flow maps far smaller than its default adders.
- Three-tap Wiener equalizer, hard and soft decisions scaled by a running Eb/N0 estimate.
- Two quality tests that flag low-quality bits: a fast amplitude test for dropouts and fast fades, and
  a signal-to-noise test against a programmable floor with hysteresis (`QUAL_CFG`), which the AGC
  cannot hide, for slow deep fades.
- Frame synchronizer with a 16- to 64-bit marker in four rotations, flywheel, slip detection and
  per-frame status. Flags on a marker's bits reach both frames that the marker bounds, a frame that
  a missed marker leaves undelivered is reported by ABORT on the frame before it, and a gap outside
  any frame is reported on the next one. A search that passes over more delivered bits than a frame
  and the replay's noise margin sets SKIP on the next frame, counts in `CNT_FRAME_SKIP` and raises
  the `FRAME_SKIP` interrupt.
- Raw mode with the same late-flag reach as framed mode: each beat waits for the 256 bits after it
  and carries every flag raised on them.
- A replay head lost to a commit during acquisition is counted in `CNT_HEAD_LOST`, and the ring's
  epoch carry is correct at any age of the block.
- Acquisition controller (presence, estimate, pull-in, verify, track, hold, reacquire), every state
  bounded by a programmable timeout, with one fallback from VERIFY to REACQUIRE per estimate, two per
  rate change, and a verify frequency check rescaled at a rate change. After a failed estimate with
  presence still high a new estimate starts at once, at most twice in a row.
- Shadowed configuration applied at a frame boundary and carried through the datapath as epochs.
- 32-bit saturating counters, W1C interrupt status and a clean close path for soft reset and disable.
- APB read data and error returned from registers, with FREQ_FRAC latched by the FREQ read.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file; `bgm_top.f` lists the build |
| `sw/` | `bgm_regs.h` register header |
| `doc/` | Specification, interface, register map, design review, verification plan (reStructuredText) |
| `dv/unit/` | Unit benches with their NumPy models |
| `dv/model/`, `dv/tb/`, `dv/tests/cases/` | Reference model, top-level bench and its cases |
| `dv/mutants/` | Deliberate test bugs: the mutant table, the rows retired from it, its draw script and its runner |
| `dv/gate/` | Gate-level benches: a short top-level case on the netlist and the reset check from X |
| `formal/` | SymbiYosys proofs |
| `syn/` | ORFS configuration and constraints for ASAP7 |

## Running

The CI entry point is `.ci/run`, which installs what it needs and runs

```
make ci
```

Individual targets: `make lint`, `make elab`, `make test`, `make unit-<name>`, `make top-<case>`,
`make top-random-<seed>`, `make formal`, `make coverage`, `make mutants`, `make synth`, `make pnr`,
`make gate-top` and `make gate-xreset`. The target runs `make top-acq`, `make top-falselock`,
`make top-ber`, `make top-jitter`, `make top-recovery`, `make top-margins` and
`make top-random SEEDS=N` sit outside `make ci`. In `make ci` the suite runs once on coverage
builds, which serve both `make test` and `make coverage`, while the formal proofs run beside it.
`.ci/run` on a clean clone took 35 minutes on 8 cores that it shared with the BER target and three
layout runs: 32 minutes for the suite with coverage, with the formal proofs (9 minutes) beside it,
and 2 minutes for the mutants. `make synth` takes the full-size design, while `make pnr` lays out every unit of `bgm_top`
one by one, or by its sub-units, from the same configuration and SDC in `syn/`, because the full design
is far past 40,000 cells (see `syn/README.rst`). The bench's constraint solver needs `z3` at run time,
which `.ci/run` installs with the other tools.

## Measured results

Each figure names the make target that measured it and comes from the RTL and testbench of commit
7bc8fed, which later commits change only in documents, the build and coverage scripts. The target
runs shared the machine with layout runs and other simulations. The testbench of this release numbers
every frame in its payload, so the stimulus of a seed differs from that of earlier releases.

| Measure | Requirement | Result | Target |
| --- | --- | --- | --- |
| Acquisition, 4 Mbps, 5 dB, 2,048 points, 16 seeds | 15 of 16 within 2.5 ms, no bit lost | 14 of 16 (not met). The 14 reach TRACK 1.90 to 2.17 ms after the onset. Seeds 7 and 8 lose carrier lock 21 µs into VERIFY, fall back to an estimate and never reach TRACK, and do the same on the RTL before this release with this testbench | `make top-acq` |
| Timing error at the first timing lock, same 16 seeds | within ±0.125 bit (timing section) | 14 of 16 (not met), seed 7 at −0.278 bit and seed 13 at −0.155 bit | `make top-acq` |
| False lock, 2 ms of noise, 16 seeds | no lock | 16 of 16 (met) | `make top-falselock` |
| Phase-error variance over the bound at 5 / 7 / 10 dB, 1 Mbps | at most 2 | 1.89 / 1.70 / 1.93 (met) | `make top-jitter` |
| The same at 10 Mbps | at most 2 | 1.60 / 1.56 / 1.50 (met) | `make top-jitter` |
| The same at 90 Mbps | at most 2 | 1.55 / 1.26 / 1.31 (met) | `make top-jitter` |
| Lock and frame sync after a 100 µs dropout, 16 seeds per rate | within 0.5 ms, spanning frames flagged | 61 of 64 (not met). 4, 10 and 90 Mbps pass every seed, with worst returns of 83.5, 147.9 and 363.8 µs. At 1 Mbps the worst return is 78.5 µs, but in seeds 0 and 15 the first frame after the onset is lost with no flag, and seed 3 is not locked when the dropout begins | `make top-recovery` |
| Eb/N0 at BER 1e-3, 10 Mbps, 200,000 bits or more per point | within 0.5 dB of the float model | 7.45 dB against 7.29 dB (met) | `make top-ber` |
| Eb/N0 at BER 1e-3, 90 Mbps, 200,000 bits or more per point | within 0.5 dB of the float model | 7.41 dB against 7.14 dB (met) | `make top-ber` |
| Default test suite | all pass | 71 of 75 pass (17 unit tests, 46 directed and 12 random top-level cases). The 4 failing cases are listed in `dv/known_issues.txt` | `make test` |
| Hand-written RTL line and branch coverage | 90 % | 98.3 % of lines and 97.3 % of branches, with the three generated constant tables excluded (each with its reason in `dv/coverage/exclusions.txt`). All 32 cover points of the test plan hit | `make coverage` |
| Formal proofs | all proved | acq_ctrl bounds proved unbounded (17 assertions), NCO continuity by induction at depth 4, ring order by induction at depth 3 (38 assertions) and bounded at depth 32, ring data bounded at depth 24, epoch carry at 4-bit indices proved unbounded and bounded at depth 24, covers reached | `make formal` |
| Mutants | 30, at most two waived | 29 killed, 1 waived (M07, equivalent after reset, `dv/mutants/waivers.tsv`). M18, M19 and M33 were reported "line gone" in the CI run because their lines had moved, so their rows now give the new line numbers and the three were rerun alone (all killed) | `make mutants` |
| Unit layouts | every net routed, no DRC violation, no negative slack at WC and BC | 11 of 28 layout units pass: `bgm_ted` (12,653 cells) and `bgm_timing_fifo_19` (7,667 cells) from this round, and nine from earlier releases whose sources this release changes in comments at most. The pass of `bgm_framesync` no longer stands, because its logic has changed (not met, see `syn/README.rst`) | `make pnr` |

`make synth`, `make gate-xreset` and `make gate-top` were not run on this RTL, so the cell count,
the slack before placement and both gate-level results are not given here. The last figures, for the
RTL of the release before this one, are in `syn/README.rst`.

## Limits

- The highest received bit rate at D = 1, Doppler and transmitter clock error included, is
  f_clk/4 = 90.000 Mbps. A link planned at exactly 90 Mbps with +24 ppm of code Doppler overflows the
  ring after about 7.5 s. The overflow is detected, counted and aborts the frame that spans it.
- Two pure 180-degree channel phase steps inside one frame leave the marker form unchanged and are not
  detected. They are left to the decoder's own check.

## Known issues

Each item is a missed target, a weakness found by a test, a probe, a review or by reading, or a part not
yet built. Failing test cases are listed with their reasons in `dv/known_issues.txt`, and the review
and later cases are in `doc/design_review.rst`. The block is not ready for release: it can lose a
frame with no flag at 1 Mbps, and several sign-off runs are missing.

Data integrity

- At 1 Mbps a frame whose leading marker starts within about 100 bits of the signal onset can be lost
  with no flag. The replay hold ends at the presence decision point, which can fall inside that
  marker, and the carrier loop then needs about 100 bits to settle in the second pass, so the marker
  comes out with more errors than the frame synchronizer accepts and the search finds the next one.
  The ring and the frame synchronizer behave as specified. This breaks "no bit lost" at the onset in
  `acq_pullin_1m` and in seeds 0 and 15 of the 1 Mbps recovery set. No fix has been found. Forcing
  pull-in gains during the hold was tried and did not help.
- A frame that a missed marker leaves undelivered (a miss in CHECK, or the last miss of the flywheel)
  is reported by ABORT on the frame before it, but its bits are not delivered. ABORT then also marks a
  complete frame.
- After a lost replay head at a commit during acquisition, `CNT_HEAD_LOST` counts the loss, but in
  `review_commit_pullin_4m` and `review_commit_verify_4m` no delivered frame carries GAP, because the
  bit that takes the gap is not a delivered one. No frame was missing in those cases.
- The late flags for a trailing marker's bits reach the frame that the marker ends only within 256 bits
  of that frame's payload end, so for the last marker bits the allowed lag is 256 less the marker
  length.
- In raw mode the up to 32 beats that wait for late flags leave at a close without ABORT, because in
  raw mode ABORT goes with TLAST. Raw mode adds 256 bits of latency, and with no close the waiting
  beats stay in the queue when bits stop.
- Loss of signal: `lowq` lasts only while the detector holds its long-term mean, up to 256 bits. If
  carrier lock holds on noise for longer, bits between the end of `lowq` and HOLD would go out
  unflagged. The six-window bound of the timing section does not exclude this. A broken carrier that
  turns fast gives wrong bits about 95 bits before carrier lock falls, which framed mode and raw mode
  cover only through their 256-bit late-flag reach.
- The signal-to-noise test has little margin near 1 dB of residual Eb/N0, where the specification
  allows either outcome: `top-random-16` passed only after its hysteresis was widened to 24. Once set
  near 5 dB the flag clears only at about 4 dB. Clipped bits enter its averages, and a fade already
  present at reset or clear is judged only after 256 bits. Its thresholds come from unit-model runs
  with an ideal AGC.
- Two pure 180-degree channel phase steps inside one frame are not detected (see Limits).

Missed targets and checks

- Acquisition (`make top-acq`): 14 of 16, against 15 of 16. Seeds 7 and 8 lose carrier lock 21 µs
  into VERIFY and never reach TRACK. The same seeds fail on the RTL before this round with this
  testbench, whose frame numbers changed the stimulus.
- Timing error at the first timing lock: 14 of 16 seeds within the ±0.125 bit band of the timing
  section, worst −0.278 bit (`make top-acq`). Two rules that wait for more passing windows were
  built and cost acquisition seeds, so timing lock can still be declared before the timing loop has
  settled. The band measurement assumes where the ring index starts, to within about 0.03 bit.
- Recovery after a 100 µs dropout: 61 of 64 (`make top-recovery`), the three misses at 1 Mbps, two of
  them the onset loss above.
- 1 Mbps pull-in: `acq_pullin_1m` reaches TRACK 2.61 ms after the onset against 2.5 ms, and
  `loop_residual_1m` gets only 2 of 3 good frames in its run. The programmed estimate lead never
  applies (design review A1). A fix was built and taken out again, because `doppler_1m`,
  `review_reacquire_dropout_4m` and `review_commit_pullin_4m` then failed. Timing lock is judged only
  every 256 bits, and carrier lock and arm parity take fixed bit counts, which cost four times as long
  at 1 Mbps as at 4 Mbps.
- `make top-margins` (8 further seeds of `loop_late_onset_1m` and `corner_quarter_rate_1m`): 0 of 16 on
  the RTL with the estimate lead fix, and 2 of 14 on the RTL before this round. It was not run on this
  RTL.
- Layout (`make pnr`): 11 of the 28 layout units pass (see the table and `syn/README.rst`). The other
  units were stopped unfinished or not started, and the C0 filter took 11.6 GB in detailed routing.
  `bgm_farrow` runs with two probe outputs fewer than this RTL.
- `make synth`, `make gate-xreset` and `make gate-top` were not run on this RTL.

Failing cases (`dv/known_issues.txt`)

- `loop_residual_1m` and `acq_pullin_1m`: see the 1 Mbps pull-in and the onset loss above.
- `detect_los_1m` and `detect_carrier_1m`: lock loss, HOLD and the first flag meet the timing
  section's bounds, but flags reach about 290 bits before the loss, while the case expects unflagged
  beats in the 290 µs before it. At 1 Mbps that window holds only 290 bits. Which flag reaches that far
  back has not been found, and the specification does not bound it.

Weaknesses found by review, probes and reading

- The replay of `loop_rate_change_verify_4m` slips timing by one bit after the replay hold ends, and
  the first frame after the onset comes out flagged with the slip.
- `STATUS.CAR_LOCK` can read 1 in PRESENCE on noise before the carrier lock window fills, and
  `STATUS.TIM_LOCK` sets during ESTIMATE at 10 and 90 Mbps, 9.9 µs after the onset at 90 Mbps.
- A run of exact zeros at the C0 output freezes the carrier detector's averages and keeps its lock.
- The timing lock's hold on two weak windows drops lock on a good signal about once in 10^4 windows at
  8 samples per bit and 5 dB.
- A frame synchronizer tolerance of a quarter of the marker length or more makes the rotation
  ambiguous. The lowest matching form wins.
- The specification gives no tolerance for the soft-bit scaling, no exact counter increments after an
  event, no bound on commit completion and no relock time after a reset, so the random bench checks only
  what is fixed (signs, at least one, monotone). Whether a raw-mode close beat counts in
  `CNT_FRAME_FLAGGED` is not specified, and a soft value of 0 counts as data 0.
- The scoreboard takes a good frame whose number fails its check to be the next expected frame, so a
  frame skipped as well is reported as bit errors rather than as a loss. A wrong raw beat is reported
  twice. The lock-loss cases take lock loss at the first 1 µs poll (0.2 µs at 90 Mbps) where either
  lock is low.
- The presence detector learns its noise floor after a clear, so a signal already present at enable is
  not detected as an onset. The blind-retry timeout of PRESENCE covers this.
- The estimator combines only one of the two spectral lines of the squared signal. A 1,024-point
  estimate has no margin at 1 Mbps (11.7 dB with signal against 11.3 dB on noise, `make model-margin`
  with size 10), so software must use 2,048 or 4,096 points below 4 Mbps.
- The saturation-burst detector opens its window at a flagged sample rather than sliding it, so a
  pattern that only just meets the count across two windows can be missed.
- The detector's Eb/N0 estimate reads 0.3 to 0.6 dB low because residual intersymbol interference
  counts as noise. The signal-to-noise test added about 2,084 cells and 220 flops to the detector in a
  generic Yosys synthesis, which `make synth` has not confirmed.
- The replay data proof is bounded at depth 24 and the epoch-carry proof runs at 4-bit indices. The
  NCO proof's induction depth of 4 is shorter than an estimator load, so a fault on that load shows as
  an undecided proof (which fails the target). Under a heavy load the replay proofs can pass their
  900 s time-out.
- The float model still slips timing 3 times in 200,000 bits at 10 Mbps and 5 dB.
- The active-arm timing detector's slope falls as cos 2φ of the carrier phase error, so a large carrier
  error pushes the timing away. The parity rule zeroes only the terms after a parity change.
- A slip in the first 512 bits after the excursion references restart is flagged for the 64-bit hold
  and again each time the fresh references are exceeded, rather than for as long as it lasts.
- The slang front end sign-extended a size cast of a single bit of a signed vector, where simulation
  zero-extends it. The Farrow line is written with a concatenation. Only the plain form of that
  construct was searched for in the other units.
- The top-level bench is built with `-fno-tree-slp-vectorize`, because gcc 12.4 at `-O2` loaded a
  `VlWide` member with an aligned SSE load at an offset of 8 modulo 16 and crashed in its first clock.
  Test builds use `-Wno-fatal`.
- Verilator 5.052 accepts selects past the end of a vector, so the mutant runner checks every mutant with
  slang first. The mutant runner writes into `build/` whatever `BUILD` says.
- `make synth` times the whole block before placement with ideal clocks. Timing after placement is
  known only for the units that have been laid out.
