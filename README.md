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
  has passed the lock tests. Until the first timing lock both windows are half windows. Timing lock
  is reported only on the active-arm detector. A square-law pull-in resting at the half-bit point is
  moved toward the bit centre, and so is a settle or delivery pass that two checks in a row find
  there.
- The delivery pass restarts the NCO phase at the Farrow's head start, and a rate change keeps the
  timing loop's rate relative to nominal.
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
  sets SKIP on the next frame, counts in `CNT_FRAME_SKIP` and raises the `FRAME_SKIP` interrupt. The
  replay's noise margin is added only to the first search after a settle pass.
- Raw mode with the same late-flag reach as framed mode: each beat waits for the 256 bits after it
  and carries every flag raised on them.
- A lost replay head is counted in `CNT_HEAD_LOST` and reported by GAP on the first frame delivered
  after it, and the ring's epoch carry is correct at any age of the block.
- Acquisition controller (presence, estimate, pull-in, verify, track, hold, reacquire), every state
  bounded by a programmable timeout, with one fallback from VERIFY to REACQUIRE per estimate, two per
  rate change, and a verify frequency check rescaled at a rate change. After a failed estimate with
  presence still high a new estimate starts at once, at most twice in a row. The estimate window
  begins its programmed lead before the presence decision.
- HOLD with running loops. The frequency, ramp and timing rate of the HOLD entry are kept as the held
  state. On samples without signal both loops, the arm-parity decision and the excursion references
  stop, and the NCO and the Farrow coast. On samples with signal the loops run with their track
  detectors, so a carrier that moved or stepped during a dropout relocks in HOLD. HOLD returns to
  TRACK only with both locks and the present flag, its timer restarts at a presence rise at most
  twice, and a hold that does not relock enters REACQUIRE from the held state.
- After a loss of frame lock the synchronizer first checks the flywheel position in all four
  rotations and one bit either side, and reports any change found there as a slip.
- `STATUS.CAR_LOCK` and `STATUS.TIM_LOCK` read 0 in every state before PULLIN, and timing lock is
  not reported over samples without signal in HOLD.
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

`.ci/run` on a clean clone of commit 5b6dab4 with an empty HOME passed in 12 minutes on 8 otherwise
idle cores (test and coverage 664 s, formal 105 s beside it, mutants 38 s). On commit a066fd4, which
adds only the present flag to the sample flags, the same run on 2 cores (`taskset -c 0,1`, the other
six cores busy with other work) took 1 h 47 min, of which test and coverage took 6,402 s, and it
failed because two unit benches did not yet carry the new flag. The mutants did not run. That is
past the 90 minutes at which the cases that run longer than their checks need must be shortened,
and the suite has since grown from 131 to 148 top-level cases (see Known issues).

`.ci/run` on a clean clone of commit f140b15, whose RTL and tests are those of this README, on 8
otherwise idle cores with an empty HOME: test and coverage took 1,887 s, formal 296 s beside them,
and the mutants ran after in 66 s. The whole run passed in 33 minutes, against the half hour aimed
at.

`make synth` takes the full-size
design, while `make pnr` lays out every unit of `bgm_top` one by one, or by its sub-units, from the
same configuration and SDC in `syn/`, because the full design is far past 40,000 cells (see `syn/README.rst`). The bench's constraint solver needs `z3` at run time,
which `.ci/run` installs with the other tools.

## Measured results

Each figure names the make target that measured it and comes from the RTL of this README. Figures of
earlier RTL are not repeated here. Layout results name their own copies in `syn/README.rst`.

| Measure | Requirement | Result | Target |
| --- | --- | --- | --- |
| Lock status on 2 ms of noise, 16 seeds, with the `STATUS` poll | no lock declared | 16 of 16 (met). No lock declared, and `STATUS.CAR_LOCK` and `STATUS.TIM_LOCK` read 0 in every poll | `make top-falselock` |
| Default test suite | all pass | 168 of 177 pass (17 unit tests, 148 directed and 12 random top-level cases). The 9 failing cases are listed in `dv/known_issues.txt` | `make test` |
| Hand-written RTL line and branch coverage | 90 % | 98.2 % of lines and 97.5 % of branches, with the three generated constant tables excluded (each with its reason in `dv/coverage/exclusions.txt`). All cover points of the test plan hit | `make coverage` |
| Formal proofs | all proved | All 9 tasks pass: acq_ctrl bounds proved unbounded (23 assertions, HOLD within three hold timeouts), NCO continuity by induction at depth 4 (11 assertions), ring order by induction at depth 3 (43 assertions, the read-slot property among them) and bounded at depth 32, ring data bounded at depth 24, epoch carry at 4-bit indices proved unbounded and bounded at depth 24, covers reached | `make formal` |
| Mutants | 30, at most two waived | 29 killed, 1 waived (M07, equivalent after reset, `dv/mutants/waivers.tsv`). Rows whose lines moved were pointed at the moved lines before the run | `make mutants` |
| Unit layouts | every net routed, no DRC violation, no negative slack at WC and BC | `bgm_agc` and `bgm_farrow_arm` pass on this RTL. The other units were laid out on earlier RTL or not at all (not met, see `syn/README.rst`) | `make pnr` |
| Acquisition (both seed sets), recovery, phase jitter, BER, margins, synthesis and the gate-level checks | as in the requirements | not run on this RTL | `make top-acq`, `make top-recovery`, `make top-jitter`, `make top-ber`, `make top-margins`, `make synth`, `make gate-xreset`, `make gate-top` |

## Limits

- The highest received bit rate at D = 1, Doppler and transmitter clock error included, is
  f_clk/4 = 90.000 Mbps. A link planned at exactly 90 Mbps with +24 ppm of code Doppler overflows the
  ring after about 7.5 s. The overflow is detected, counted and aborts the frame that spans it.
- Two pure 180-degree channel phase steps inside one frame leave the marker form unchanged and are not
  detected. They are left to the decoder's own check.

## Known issues

Each item is a missed target, a weakness found by a test, a probe, a review or by reading, or a part not
yet built. Failing test cases are listed with their reasons in `dv/known_issues.txt`, and the review
and later cases are in `doc/design_review.rst`. The block is not ready for release: most layout units must be rerun on this RTL, the estimate lead
costs `doppler_1m` its first frame, and the CI on 2 cores runs past its aim.

Data integrity

- In `doppler_1m` frame 1 is lost inside the search margin after the replay mark, so no SKIP reports
  it. SKIP reports a frame passed over in the first search after a settle pass only when the search
  runs past FRAME_LEN plus the margin of 2^(PRES_CFG.WINDOW − 2) + 4 bits (260 at reset). Every other
  search reports any pass over FRAME_LEN.
- After a lost replay head the frames between the mark and the start of delivery are lost, though
  reported. In `acq_verify_fallback_estimate_4m` two VERIFY failures lead to a new estimate, frames 1
  to 6 are not delivered, `CNT_HEAD_LOST` counts 1 and frame 7, the first delivered, carries GAP.
- A frame that a missed marker leaves undelivered (a miss in CHECK, or the last miss of the flywheel)
  is reported by ABORT on the frame before it, but its bits are not delivered. ABORT then also marks a
  complete frame.
- The late flags for a trailing marker's bits reach the frame that the marker ends only within 256 bits
  of that frame's payload end, so for the last marker bits the allowed lag is 256 less the marker
  length.
- In raw mode the up to 32 beats that wait for late flags leave at a close without ABORT, because in
  raw mode ABORT goes with TLAST. Raw mode adds 256 bits of latency, and with no close the waiting
  beats stay in the queue when bits stop.
- Bits after the signal ends: the two quality tests alone cover noise after the signal only with the
  default `QUAL_CFG`. The detector therefore also sets `lowq` on every bit read where the present flag
  is low, once presence has been seen since reset, soft reset or disable (`lowq_floor_noise_10m`, floor
  32 and long lock windows, passes with it and fails without). Read live, the flag follows the
  presence decision, so up to about 370 good bits at 10 Mbps after a return carry `lowq` where the
  controller stayed in TRACK through the loss. Read more than the presence latency behind the writer,
  the backdated fall lands up to 1.3 presence windows (about 300 bits at 10 Mbps) ahead of the loss.
  No top-level case changed its good frames.
- In the slow fades of `fade_slow_10m` and `fade_slow_90m`, frames whose residual Eb/N0 falls from
  9 to 4 dB come out good with wrong bits, within the channel bound. The worst is frame 27 of
  `fade_slow_90m`, with 65 wrong bits in 8,160 at 5.9 to 4.2 dB. The detector section allows this.
- The signal-to-noise test has little margin near 1 dB of residual Eb/N0, where the specification
  allows either outcome. Its thresholds come from unit-model runs with an ideal AGC.
- A signal already present at enable is acquired through the blind retry of PRESENCE with the presence
  detector low, so the present flag stays low. A HOLD on such a link freezes its loops and ends in
  REACQUIRE (seen in `top-random-9`, which passes), and the presence rule of `lowq` stays off.
- Two pure 180-degree channel phase steps inside one frame are not detected (see Limits).

Missed targets and checks

- Estimate lead (design review A1): the lead now applies, and `review_reacquire_dropout_4m` and
  `review_commit_pullin_4m` pass with it, but `doppler_1m` fails (above). This was the second attempt
  at the lead.
- 1 Mbps recovery: `corner_quarter_rate_1m` does not relock in HOLD after its 300 µs dropout at a
  residual of a quarter of the bit rate, and TRACK returns through a new estimate with too few good
  frames in the run.
- A one-bit slip inside a dropout (`hold_bit_slip_10m`, `hold_bit_repeat_10m`) is found only after the
  flywheel misses its markers, because frame lock holds through the dropout. The slip is then
  reported, but frame lock returns about 630 µs after the signal, against 500 µs. A check of the
  flywheel position at every HOLD, not only after a loss of frame lock, would close this.
- `los_level_300us_10m`: frame lock returns 525 µs after a 300 µs loss of signal that outlasts
  `TO_HOLD`, because the rewind after REACQUIRE voids the flywheel position.
- `handover_dropout_track_45m`: a dropout 10 µs into TRACK, before the first frame lock, relocks on a
  new marker 540 µs after the return against 500 µs.
- `dropout_markers_1m`: frame lock holds through the first dropout, which ends inside marker 9, and
  the relock is shown by the trailing marker of frame 9, found without `MISSED`. With 512-bit frames
  at 1 Mbps that marker ends 527.5 µs after the return, so the relock is read at 530.7 µs against
  500 µs. No marker sent wholly after the return can end sooner. No frame is passed on bad or missing
  without a flag.
- Lock loss while the reader drains: the lock-loss bound counts from the clock at which the first
  affected sample reaches the loops (controller and timing sections), and a loss is acted on only
  once the reader passes the write index of the VERIFY to TRACK step.
- Layout (`make pnr`): on this RTL only `bgm_agc` and `bgm_farrow_arm` have passed (see
  `syn/README.rst`). The shared flag type gained a field and most units changed, so the earlier passes
  of the other units no longer stand. `bgm_est_front` (second attempt) reached 1,467 violations 60 %
  into its first detailed routing pass and `bgm_regs` was in the same pass when both were stopped by
  the kernel's memory killer, after 69 and 72 minutes of routing.
- `make synth`, `make gate-xreset`, `make gate-top`, `make top-jitter`, `make top-ber` and
  `make top-margins` were not run on this RTL.
- CI time: 33 minutes on 8 idle cores for this RTL, past the half hour aimed at, and 1 h 47 min on
  2 cores for commit a066fd4 (see Running), past the 90 minutes at which long cases must be
  shortened. The suite has grown since, and no case was shortened.

Failing cases (`dv/known_issues.txt`)

- `doppler_1m`, `corner_quarter_rate_1m`, `los_level_300us_10m`, `handover_dropout_track_45m` and
  `dropout_markers_1m`, each above.

Weaknesses found by review, probes and reading

- Wide adds in series on feedback paths in `bgm_nco_phase` (two 32-bit adds, and a three-input
  56-bit add), `bgm_farrow_control` (three adds of 34 bits or more chained from the rate integrator),
  `bgm_ted` and `bgm_costas` (three-input adds), found by reading. Synthesis meets timing, and the
  layouts of these units on earlier RTL met it.
- The Farrow starts the delivery pass at its settle-pass start position plus the net timing
  correction of that pass. With the rate held, that correction also holds the rate error times the
  pass length, as the NCO phase step-back did before it took out the frequency error (found by
  reading). The delivered strobes of the 28.9 Mbps blank cases are within the settled band, but the
  start error of the delivery pass is not measured.
- No flag covers a carrier phase error at the start of a delivery pass (found by a probe in
  `blank_raw_50us_29m_s2`, where the NCO restart was 44 degrees off). The phase lock average still
  holds the settle pass there, and the excursion detector restarts its references on the new pass,
  so a pull-back in its warm-up restarts them again instead of raising a flag. The NCO restart keeps
  the plain correction sum up to 4,096 settle corrections, which leaves the held frequency error
  times that length (about 7 degrees at the spread of 580 Hz rms that the frequency word showed in
  TRACK at 28.9 Mbps), and the split sum assumes the loop has pulled in within the first quarter of
  the settle pass.
- Duplicates left after a run of `duplicates` on `rtl/` and `dv/`: module headers and instance
  wiring, reset blocks, the ripple-add wrappers of `bgm_wiener` and `bgm_ebn0`, and bench headers.
- No unit bench drives the held-state loads of the NCO and the timing unit. The timing loop restarts
  its rate from nominal at the handover to VERIFY, so after REACQUIRE the held timing rate lasts only
  through REACQUIRE.
- The presence record of the ring keeps four changes. During the first ring fill with no delivery, a
  fifth change drops the oldest one early.
- Each directed case places its events from one noise draw of one seed. Events that the bench cannot
  inject by state (fades, bursts, commits tied to a rendered rate change) are still placed by time
  from the acquisition timeline of this RTL.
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
- Timing lock on noise: two half windows in a row set lock falsely with a probability of about
  2.6e-4 per 256 bits in the unit model before the first lock, and a full window about 5.6e-4 after it. A window that is mostly exact zeros with a little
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
- The estimator combines only one of the two spectral lines of the squared signal. A 1,024-point
  estimate has no margin at 1 Mbps (11.7 dB with signal against 11.3 dB on noise, `make model-margin`
  with size 10), so software must use 2,048 or 4,096 points below 4 Mbps.
- The saturation-burst detector opens its window at a flagged sample rather than sliding it, so a
  pattern that only just meets the count across two windows can be missed.
- The detector's Eb/N0 estimate reads 0.3 to 0.6 dB low because residual intersymbol interference
  counts as noise.
- The replay data proof is bounded at depth 24 and the epoch-carry proof runs at 4-bit indices. The
  NCO proof's induction depth of 4 is shorter than an estimator load, so a fault on that load shows as
  an undecided proof (which fails the target).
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
