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
  rewind from one target, handing over to live samples without a gap. The settle pass runs one
  timing-lock window past the later of the target and the presence decision point, and the lock
  detectors are held only from the target to that point, so every delivered bit is judged by lock
  levels measured on the signal it was read from. Presence travels with the samples as a flag,
  backdated as the mark is.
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
  pull-in resting at the half-bit point is moved half a bit, and so is a delivery pass after a
  rewind that two checks in a row find there.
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
- A lost replay head is counted in `CNT_HEAD_LOST` and reported by GAP on the first frame delivered
  after it, and the ring's epoch carry is correct at any age of the block.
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
`make top-random SEEDS=N` sit outside `make ci`, and `make top-acq ACQ_SEEDS=1` runs a second set of
acquisition seeds, drawn apart from the reference set.

`make ci` runs lint, elaboration and the document check first. The suite then runs once on coverage
builds, which serve both `make test` and `make coverage`, while the formal proofs run beside it at
normal priority, and the mutants run last. Unit benches are compiled at -O1 and through ccache where
it is installed, because at -Os the replay bench alone took 495 s of CPU to compile (162 s at -O1).
`.ci/run` on a clean clone of commit dcfff86, whose RTL and tests are those of this README, ran on 8
cores shared with layout and target runs. The suite of 160 tests with coverage took 55 minutes, and
beside it the unbounded proof of the controller's bounds (`acq_ctrl`) reached the time-out of 900 s
that each proof then had, with too little of a core, so that run failed. The time-out is now 1,800
s. `make formal` and `make mutants` on the same clone then passed, the proofs in 6 minutes (the
controller proof in 347 s) and the mutants in 4 minutes. The run after the last landing, with 122
tests, took 45 minutes, and the CI run of commit f0e2923, with 85 tests and on a machine of its own,
took 15 minutes. On a shared machine we measured the CPU time of single runs on the coverage builds:
579 s for `top-random-1` and 500 s for `top-random-10`, the two longest tests, 68 s for
`top-clean_4m`, 50 s for `top-noise_2ms`, and 479 s for the build of the coverage top bench.

`make synth` takes the full-size
design, while `make pnr` lays out every unit of `bgm_top` one by one, or by its sub-units, from the
same configuration and SDC in `syn/`, because the full design is far past 40,000 cells (see `syn/README.rst`). The bench's constraint solver needs `z3` at run time,
which `.ci/run` installs with the other tools.

## Measured results

Each figure names the make target that measured it and comes from this RTL, except where a row says
otherwise. This RTL differs from that of commit c66cc9c only in the Farrow control, whose delivery
restart position is two integer bits wider (design review R5). The targets, synthesis and gate-level
runs ran from frozen copies on a machine that also ran layouts, CI and other simulations. Layout
results name their own copies in `syn/README.rst`.

| Measure | Requirement | Result | Target |
| --- | --- | --- | --- |
| Acquisition, 4 Mbps, 5 dB, 2,048 points, reference set of 16 seeds | 15 of 16 within 2.5 ms, no bit lost, timing error at the first timing lock within ±0.125 bit (timing section) | 16 of 16 (met). TRACK 2.03 to 2.33 ms after the onset, worst timing error at the first lock 0.104 bit. Every log, strobe record and output stream is identical to that of the RTL of c66cc9c | `make top-acq` |
| The same on a second set of 16 seeds, drawn apart from the first | as above | 14 of 16 (not met). TRACK 1.99 to 2.70 ms after the onset. Seed 4 lost frame 1, reported by SKIP on frame 2, and seed 15 reached TRACK 2.70 ms after the onset with a timing error of 0.131 bit at the first lock | `make top-acq ACQ_SEEDS=1` |
| False lock, 2 ms of noise, 16 seeds | no lock | The controller declares no lock on any seed, but `STATUS.CAR_LOCK` reads 1 in ESTIMATE in seeds 10 and 11 (1 and 3 of 612 reads), so 14 of 16 pass (not met). Every log is identical to that of the RTL of c66cc9c | `make top-falselock` |
| Lock and frame sync after a 100 µs dropout, 16 seeds per rate | within 0.5 ms, spanning frames flagged | 64 of 64 (met). Worst returns 78.5, 68.4, 147.9 and 363.8 µs at 1, 4, 10 and 90 Mbps, and every seed was locked when the dropout began | `make top-recovery` |
| Phase jitter in TRACK, 1, 10 and 90 Mbps at 5, 7 and 10 dB | within a factor of two of the bound | 9 of 9 (met). Ratios of the phase-error variance to the bound 1.79, 1.54 and 1.59 at 1 Mbps, 1.58, 1.53 and 1.47 at 10 Mbps, 1.55, 1.27 and 1.31 at 90 Mbps (5, 7 and 10 dB) | `make top-jitter` |
| BER 10^-3 at 10 and 90 Mbps, 200 kHz and 3 kHz/s, 200,000 bits per point | within 0.5 dB of the float model | met. Eb/N0 at 10^-3 of 7.45 dB against the model's 7.29 dB at 10 Mbps and 7.41 dB against 7.14 dB at 90 Mbps, 229,824 to 293,760 bits per point | `make top-ber` |
| Two 1 Mbps cases on 8 further seeds each | all 16 pass | 1 of 16 (not met). Every `loop_late_onset_1m` seed delivers frame 1 flagged, and seven `corner_quarter_rate_1m` seeds reach TRACK late, lose frames after the onset (reported by SKIP) or deliver too few good frames (see 1 Mbps pull-in under Known issues) | `make top-margins` |
| Default test suite | all pass | 152 of 160 pass (17 unit tests, 131 directed and 12 random top-level cases). The 8 failing cases are listed in `dv/known_issues.txt` | `make test` |
| Hand-written RTL line and branch coverage | 90 % | 98.5 % of lines and 97.3 % of branches, with the three generated constant tables excluded (each with its reason in `dv/coverage/exclusions.txt`). All 32 cover points of the test plan hit | `make coverage` |
| Formal proofs | all proved | All 9 tasks pass: acq_ctrl bounds proved unbounded (19 assertions), NCO continuity by induction at depth 4, ring order by induction at depth 3 (38 assertions) and bounded at depth 32, ring data bounded at depth 24, epoch carry at 4-bit indices proved unbounded and bounded at depth 24, covers reached. In the CI run beside the suite on the shared machine the acq_ctrl proof timed out, and it passed in 347 s when run again on the same clone (see Running) | `make formal` |
| Mutants | 30, at most two waived | 29 killed, 1 waived (M07, equivalent after reset, `dv/mutants/waivers.tsv`). The row of M18 was pointed at the line that the wider Farrow restart moved it to before the run | `make mutants` |
| Synthesis of the full block | no negative setup slack at WC and BC, about 470,000 cells | 399,734 cells and 34 macros. Worst setup slack +872.8 ps at WC and +1,033.4 ps at BC, no failing endpoint (see `syn/README.rst`) | `make synth` |
| Netlist from X | control outputs known after reset | passes: `o_pready`, `o_pslverr`, `o_tvalid`, `o_tlast` and `o_irq` known at the release of reset and for 64 cycles after it | `make gate-xreset` |
| Netlist, one top-level case | passes | not run on this RTL | `make gate-top` |
| Unit layouts | every net routed, no DRC violation, no negative slack at WC and BC | 23 of 31 layout units pass (not met). `bgm_c0_sum`, `bgm_decim_hb2` and `bgm_farrow_control`, the last on this RTL, passed this round. Eight units were stopped unfinished (see `syn/README.rst`) | `make pnr` |

Every seeded target ran on both this RTL and that of commit c66cc9c, and on all 145 runs (16 for
each acquisition set, 16 on noise, 64 dropouts, 9 jitter points, 8 BER points and 16 margin runs)
every log line was the same. `make gate-top` ran only on the netlist of c66cc9c, whose case states
came at the same samples as the RTL's (see `syn/README.rst`).

## Limits

- The highest received bit rate at D = 1, Doppler and transmitter clock error included, is
  f_clk/4 = 90.000 Mbps. A link planned at exactly 90 Mbps with +24 ppm of code Doppler overflows the
  ring after about 7.5 s. The overflow is detected, counted and aborts the frame that spans it.
- Two pure 180-degree channel phase steps inside one frame leave the marker form unchanged and are not
  detected. They are left to the decoder's own check.

## Known issues

Each item is a missed target, a weakness found by a test, a probe, a review or by reading, or a part not
yet built. Failing test cases are listed with their reasons in `dv/known_issues.txt`, and the review
and later cases are in `doc/design_review.rst`. The block is not ready for release: 8 of its 31
layout units have not passed, lock status on noise and the second acquisition set miss their
targets, the CI takes longer than aimed at, the netlist case ran only on the netlist before the last
change, and `acq_commit_head_lost_1m` delivers no good frame after its replay.

Data integrity

- A settle pass that starts at the half-bit point of the timing loop can leave the delivery pass
  far off in timing. In `acq_commit_head_lost_1m` (target past the decision point after a commit in
  PULLIN) the settle pass starts 0.48 bit off, and pass 2 starts 0.35 bit off. Those bits are now
  flagged NOTRACK, but the loop passes through the half-bit point and timing lock returns only some
  1,300 bits later, so HOLD at the live point times out and no good frame is delivered. The ring
  before this change started pass 2 0.38 bit off in the same case and delivered those bits under
  held lock levels without a flag. In `clean_1m` frame 1 is flagged NOTRACK with no wrong bit.
- After a lost replay head the frames between the mark and the start of delivery are lost, though
  reported. In `acq_verify_fallback_estimate_4m` two VERIFY failures lead to a new estimate and TRACK
  4.25 ms after the onset. Frames 1 to 6 are not delivered, `CNT_HEAD_LOST` counts 1 and frame 7, the
  first delivered, carries GAP.
- SKIP reports a frame passed over in search only when the search runs past FRAME_LEN plus the
  margin of 2^(PRES_CFG.WINDOW − 2) + 4 bits (260 at reset). A single frame lost right after the onset
  is therefore reported only when the noise delivered before the onset and the distance from the
  onset to its marker together exceed the margin. With a margin above FRAME_LEN − MARKER_LEN, the
  second frame lost after a loss of lock can go unreported. The margin rests on the front end's bound
  of one presence window on the mark lead, and a decision taken on a partial window could raise a false
  SKIP at a clean start (none was seen).
- At 1 Mbps frames after the onset are still lost, though now reported by SKIP: frame 1 in
  `acq_pullin_1m` and frames 1 to 4 in `corner_quarter_rate_1m`. This breaks the ring's "no bit lost"
  in those cases.
- A frame that a missed marker leaves undelivered (a miss in CHECK, or the last miss of the flywheel)
  is reported by ABORT on the frame before it, but its bits are not delivered. ABORT then also marks a
  complete frame.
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
  cover only through their 256-bit late-flag reach. In the `los_level_*` cases, where noise of the
  same input level replaces the signal for 0.3 to 3 ms, HOLD came within 116 µs at 1 Mbps, 16 µs
  at 10 Mbps and 2 µs at 90 Mbps, and no unflagged wrong bit or beat came out. In `los_level_3ms_10m` the
  controller went back from HOLD to TRACK 27 µs into the noise for about 6 µs, on a carrier lock
  set again by the noise while timing lock was still held. The frames over it were flagged. HOLD now
  returns to TRACK only with the present flag high as well (controller section).
- In the slow fades of `fade_slow_10m` and `fade_slow_90m`, frames whose residual Eb/N0 falls from
  9 to 4 dB come out good with wrong bits, within the channel bound. The worst is frame 27 of
  `fade_slow_90m`, with 65 wrong bits in 8,160 at 5.9 to 4.2 dB. The detector section allows this,
  because the signal-to-noise test must flag only at or below −3 dB and may stay quiet up to 6 dB.
  Such frames carry the channel's own errors and are left to the decoder.
- The signal-to-noise test has little margin near 1 dB of residual Eb/N0, where the specification
  allows either outcome: `top-random-16` passed only after its hysteresis was widened to 24. Once set
  near 5 dB the flag clears only at about 4 dB. Clipped bits enter its averages, and a fade already
  present at reset or clear is judged only after 256 bits. Its thresholds come from unit-model runs
  with an ideal AGC.
- Two pure 180-degree channel phase steps inside one frame are not detected (see Limits).

Missed targets and checks

- Lock status on noise (`make top-falselock`): 14 of 16. On settled noise the carrier lock ratio
  passes its on level in short excursions, and `STATUS.CAR_LOCK` read 1 in ESTIMATE in seeds 10 and
  11. The on level of 32 lies three to four standard deviations of the noise reading above zero. On
  an intermediate RTL (commit 51af2b1) a default window of 7 and an on level of 40 each gave 16 of 16
  here and 15 of 16 acquisition seeds, but the window broke `detect_carrier_90m` and the on level
  broke `dropout_markers_10m`, whose frozen loop in HOLD must relock on one pass above the on level.
  A rule that sets lock only after a whole window above the on level slowed acquisition and broke
  the same case. Holding carrier lock low before PULLIN (IDLE, PRESENCE and ESTIMATE) gave 16 of 16
  here and 16 of 16 acquisition seeds on the RTL of commit 51fe098, but there `blank_raw_1m` passed
  a raw beat with a wrong bit and no flag (see Data integrity). None of these is in the design.
- Acquisition on the second seed set (`make top-acq ACQ_SEEDS=1`): 14 of 16 against 15. Seed 4
  reached TRACK in time but lost frame 1, reported by SKIP on frame 2, and seed 15 reached TRACK
  2.70 ms after the onset with a timing error of 0.131 bit at the first lock. The RTL of commit
  c66cc9c gave the same logs.
- 1 Mbps pull-in: `acq_pullin_1m` reaches TRACK 2.39 ms after the onset, within 2.5 ms, but loses
  frame 1 (reported by SKIP),
  `loop_residual_1m` gets only 2 of 3 good frames in its run, and `corner_quarter_rate_1m` reaches
  TRACK 3.78 ms after the onset through a reacquisition. `make top-margins` passes only 1 of its
  16 runs. The programmed estimate lead now applies (design review A1) and shortens ESTIMATE by about
  110 µs, but `doppler_1m` then fails: its first estimate, which starts shortly after the onset at
  30 dB, is judged invalid, and the estimate restarted at once brings TRACK 2.46 ms after the onset
  against the 2 ms of the case. The staged loop handover adds one
  256-bit timing window to PULLIN, which costs 256 µs at 1 Mbps. Timing lock is judged only every
  256 bits, and carrier lock and arm parity take fixed bit counts, which cost four times as long at
  1 Mbps as at 4 Mbps. A confirming window of 128 bits on the active-arm detector took 128 µs off
  PULLIN (`acq_pullin_1m` reached TRACK 2.75 ms after the onset), but it moved VERIFY of
  `acq_verify_fallback_4m` 33 µs earlier, and that case then failed (design review A8). It is not
  in the design.
- Recovery after compound events. HOLD zeroes every loop correction, so a carrier that moved during
  a dropout cannot relock in HOLD, and the controller waits for `TO_HOLD` and REACQUIRE. With 5 kHz
  of carrier movement in a 100 µs dropout at 4 Mbps, TRACK came 421 µs and frame lock about 1 ms
  after the return. After REACQUIRE, frame lock needs three markers at the default `CHECK_COUNT` of 2,
  which is 410 to 614 µs at 10 Mbps alone, so the 0.5 ms of the recovery target cannot be met on that
  path. A second dropout 20 µs after the first, while still in HOLD, ends the same way, because
  `TO_HOLD` counts from the first HOLD entry.
- Lock loss right after TRACK is entered: a loss is not acted on until the reader passes the write
  index of the VERIFY to TRACK step, up to one full-ring drain after the loss reaches the loops
  (controller section, Lock loss while the reader lags). In `raw_handover_dropout_track_29m` HOLD came 112 µs after a
  dropout that began 10 µs into TRACK, against the six windows (53 µs) of the bound. The bits were
  flagged.
- Layout (`make pnr`): 23 of the 31 layout units pass (see `syn/README.rst`). `bgm_c0_sum`,
  `bgm_decim_hb2` and `bgm_farrow_control` passed this round, the last on this RTL. The other eight
  were stopped unfinished on a machine shared with the target runs, other simulations and CI, most
  of them for the second time. Best figures: `bgm_timing_lock` ended its first detailed routing pass
  with 1,737 violations and `bgm_framesync` with 2,603, `bgm_est_front` reached 861 violations 70 %
  into its first pass and `bgm_carrier_loop` 495 at 50 % (first attempts), and `bgm_detector`,
  `bgm_fft`, `bgm_replay` and `bgm_regs` were stopped before detailed routing or at its start.
- CI time: `.ci/run` takes longer than the half hour aimed at. The run after the last landing took
  45 minutes with 122 tests, and a schedule of the CPU times measured for single runs puts that suite
  alone at 38 to 39 minutes on 8 free cores. The suite now holds 160 tests. About 85 % of its CPU
  goes to the top-level simulations themselves, so compiler options cannot close the gap, and on
  2 cores the suite would pass CI's limit of 2 hours. Under load the formal time-out of 900 s was
  too short for the controller proof, which failed the CI run of this README's commit on the shared
  machine (see Running). It is now 1,800 s, and the CI has not been run again with it.

Failing cases (`dv/known_issues.txt`)

- `acq_pullin_1m`, `corner_quarter_rate_1m` and `loop_residual_1m`: the 1 Mbps pull-in and the
  frames lost after the onset above.
- `los_level_300us_10m`: frame lock returns 525 µs after a 300 µs loss of signal that outlasts
  `TO_HOLD`, against the bench's bound of 500 µs.
- `dropout_freq_return_4m`, `hold_freq_step_10m` and `dropout_hold_return_10m`: the recovery after
  compound events above. No frame goes out unflagged in any of them.
- `raw_handover_dropout_track_29m`: the late HOLD right after TRACK is entered, above.

Weaknesses found by review, probes and reading

- The held state is not loaded yet. The controller takes the NCO words and the timing rate at every
  step from TRACK to HOLD or REACQUIRE and pulses `o_nco_held_load` and `o_tim_rate_load` at a step
  from HOLD to REACQUIRE, but the NCO and timing units have no inputs for them. Only the ramp word
  is loaded back, on the path of the ramp preload. A REACQUIRE after loops that followed a false
  presence in HOLD therefore starts from the moved words (design review row 13).

- A read of every RTL file found these, none of which fails a test or a timing check. They were not
  changed, because the sign-off runs of this RTL were under way.
  - Wide adds in series on feedback paths in `bgm_nco_phase` (two 32-bit adds, and a three-input
    56-bit add), `bgm_farrow_control` (three adds of 34 bits or more chained from the rate integrator),
    `bgm_ted` and `bgm_costas` (three-input adds). The layouts of `bgm_nco_phase` and
    `bgm_farrow_control` meet timing with +278.8 ps and +166.1 ps of setup slack at WC.
  - Control registers without reset that reload every clock, so they are clean only when reset lasts
    two cycles or more: `window_r` of `bgm_timing_lock`, `skip_limit_r` of `bgm_framesync` and
    `o_latency` of `bgm_presence`.
  - No assertion section in `bgm_top`, `bgm_farrow`, `bgm_farrow_arm`, `bgm_c0_arm`,
    `bgm_c0_products`, `bgm_sincos` and `bgm_derotator`, and several modules drive outputs straight
    from registers not named `_r`. The types `words_t`, `addrs_t`, `taps_t` and `ripple_t` lack the
    prefix.
  - `bgm_mul` keeps its own ripple-carry loop beside `bgm_arith_pkg::ripple_sum`, the C0 fold and sum
    each wrap that function in the same way, and `bgm_ted` and `bgm_timing_lock` hold the same square
    function. `bgm_decim_comp` and `bgm_halfband` share a block of 14 lines.
  - Registers that nothing reads (`mul_r[8]` of `bgm_agc`, `frac_r[5..7]` of `bgm_farrow_interp`,
    `c2_r[2]` of `bgm_farrow_arm`, `meta2_r.first` of `bgm_fft`), the unused `RING_AW`, and a second
    subtract in series in the replay mark index. Synthesis removes the dead registers.
  - `syn/fakeram_stubs.sv` has three lint waivers without a reason.
- The relock check of the recovery cases accepts one poll in TRACK with frame lock, so
  `hold_freq_step_10m` would have passed on a TRACK of 7 µs while the flywheel still held frame lock
  from before the dropout, had it not also counted good frames. In the link of `dropout_4m` without
  its dropout, good frame 7 has one wrong bit at 10 dB, so that case's exact-bits check holds only
  because frame 7 is flagged there. A rate change committed in HOLD took 1.57 ms to frame lock, and
  the specification gives no bound for it.
- Each new handover case is placed from one noise draw of one seed, so a shift of the acquisition
  timeline can move its event out of the state it aims at.
- The settle pass of a mark at the oldest sample gets no replay hold (replay section). The NCO restart
  of the delivery pass leaves out the Farrow's head start of up to three outputs, about 40° at
  150 kHz and 1 Mbps. A fix was built but made the frames after the second lock of
  `corner_quarter_rate_1m` come out flagged EXCURSION, and it is not in the design.
- The half-bit escape of the square-law pull-in was tuned on the noise-free unit model, so at low
  Eb/N0 it may not fire. On noise it can jump at random. With the 128-bit confirming window (not in
  the design) it jumped on the dropout noise of `acq_verify_fallback_4m` in REACQUIRE, left the
  strobe at the half-bit point when the signal returned, and the carrier did not relock before
  `TO_REACQ`. No unit test starts the square-law loop at the half-bit point, and only
  `top-doppler_1m` exercises it. Its logic sits in `bgm_timing`, which is in no layout unit.
- The replay check needs two 64-bit blocks in a row over the ratio, so at 5 dB it catches a delivery
  pass at the half-bit point in only about a quarter of the rewinds. A pass that starts 0.25 to
  0.4 bit off is left to the track loop, which needs several hundred bits. A mark at the oldest
  sample has no replay hold and gets no check. The pass-1 start phase itself is arbitrary, because
  the reader's jump is not a whole number of bits.
- A carrier lock held while the carrier slips is not caught before VERIFY, and the estimate after a
  second VERIFY loss is not shortened. After two immediate estimate restarts with presence high the
  controller waits for a presence rise or the `TO_PRESENCE` retry.
- Timing lock on noise: a 256-bit window sets lock falsely with a probability of about 5.6e-4 in the
  unit model, about once in 5 ms of noise at 90 Mbps. A window that is mostly exact zeros with a little
  noise inflates the strength figure by about the inverse of the non-zero fraction, so noise next to a
  blank could set timing lock (by reading).
- With the DC tracker on, exact zeros at the input reach the C0 output as a small residual tone, so
  carrier lock falls through its contrast test, and the level floor is reached only with the DC
  tracker bypassed.
- The timing lock's hold on two weak windows drops lock on a good signal about once in 10^4 windows at
  8 samples per bit and 5 dB.
- A frame synchronizer tolerance of a quarter of the marker length or more makes the rotation
  ambiguous. The lowest matching form wins.
- The specification gives no tolerance for the soft-bit scaling, no exact counter increments after an
  event, no bound on commit completion and no relock time after a reset, so the random bench checks only
  what is fixed (signs, at least one, monotone). Whether a raw-mode close beat counts in
  `CNT_FRAME_FLAGGED` is not specified, and a soft value of 0 counts as data 0.
- The scoreboard places a frame whose number fails its check on the frame of its length, from four
  before the expected one to 64 after it, that its payload matches best, and a frame with more wrong
  bits than a fifth of its length matches none. A flagged frame that matches none may stand for any
  missing frame, so a loss beside such frames passes when some order of them leaves every missing run
  reported. A frame more than 64 frames after the expected one is not placed. A wrong raw beat is
  reported twice. The lock-loss cases take lock loss at the first 1 µs poll (0.2 µs at 90 Mbps) where
  either lock is low. The long blanks of the blank cases must return within 4 ms at 1 Mbps and 2 ms at
  10 and 90 Mbps, bounds that the bench sets and the specification does not give.
- The directed fallback cases place their dropouts in VERIFY by time, from the acquisition timeline of
  this RTL. A shift of a whole timing window moves them out of VERIFY, and the case then fails its
  state check.
- The presence detector learns its noise floor after a clear, so a signal already present at enable is
  not detected as an onset. The blind-retry timeout of PRESENCE covers this.
- The estimator combines only one of the two spectral lines of the squared signal. A 1,024-point
  estimate has no margin at 1 Mbps (11.7 dB with signal against 11.3 dB on noise, `make model-margin`
  with size 10), so software must use 2,048 or 4,096 points below 4 Mbps.
- The saturation-burst detector opens its window at a flagged sample rather than sliding it, so a
  pattern that only just meets the count across two windows can be missed.
- The detector's Eb/N0 estimate reads 0.3 to 0.6 dB low because residual intersymbol interference
  counts as noise.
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
