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
- Laurent C0 matched filter with 11 programmable symmetric coefficients, Costas loop with an
  every-sample detector in pull-in and a per-bit active-arm detector in track, optional third-order
  ramp path, phase lock and excursion detectors.
- Timing loop on the C0 output: a squared-signal Gardner detector in pull-in and an active-arm Gardner
  detector from verify on, with a lock detector that sets lock on the timing phase and line strength
  and drops it on a failed phase test or on two weak windows in a row. A `TIM_LOCK_CFG` write with a
  window below 8 is refused with PSLVERR.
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
  any frame is reported on the next one.
- Raw mode with the same late-flag reach as framed mode: each beat waits for the 256 bits after it
  and carries every flag raised on them.
- A replay head lost to a commit during acquisition is counted in `CNT_HEAD_LOST`, and the ring's
  epoch carry is correct at any age of the block.
- Acquisition controller (presence, estimate, pull-in, verify, track, hold, reacquire), every state
  bounded by a programmable timeout, with one fallback from VERIFY to REACQUIRE per estimate, two per
  rate change, and a verify frequency check rescaled at a rate change.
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
`make top-ber`, `make top-jitter`, `make top-recovery` and `make top-random SEEDS=N` sit outside
`make ci`. `make synth` takes the full-size design, while `make pnr` lays out every unit of `bgm_top`
one by one, or by its sub-units, from the same configuration and SDC in `syn/`, because the full design
is far past 40,000 cells (see `syn/README.rst`). The bench's constraint solver needs `z3` at run time,
which `.ci/run` installs with the other tools.

## Measured results

Each figure names the make target that measured it. Unless a row says otherwise, the figure is from
the RTL of this release (commit 568f37f, whose RTL is unchanged in the final commit). The target runs
shared the machine with layout runs and other simulations.

| Measure | Requirement | Result | Target |
| --- | --- | --- | --- |
| Acquisition, 4 Mbps, 5 dB, 2,048 points, 16 seeds | 15 of 16 within 2.5 ms, no bit lost | 16 of 16, TRACK 1.90 to 2.45 ms after the onset (met) | `make top-acq` |
| False lock, 2 ms of noise, 16 seeds | no lock | 16 of 16 (met) | `make top-falselock` |
| Phase-error variance over the bound at 5 / 7 / 10 dB, 1 Mbps | at most 2 | 1.88 / 1.70 / 1.87 (met) | `make top-jitter` |
| The same at 10 Mbps | at most 2 | 1.57 / 1.58 / 1.50 (met) | `make top-jitter` |
| The same at 90 Mbps | at most 2 | 1.55 / 1.26 / 1.31 (met) | `make top-jitter` |
| Lock and frame sync after a 100 µs dropout, 16 seeds per rate | within 0.5 ms, spanning frames flagged | 63 of 64 (not met). Worst return 38.3, 83.5, 147.9 and 363.8 µs at 1, 4, 10 and 90 Mbps. At 1 Mbps seed 15 returns 18 µs after the dropout, but frame 7, which starts two marker bits before the end of the dropout, is delivered unflagged. Not rerun on this release: the run predates the timing lock change of review case C2, the controller and replay fixes, the excursion restart, the shared multipliers and the fast DC corner at D = 16 | `make top-recovery` |
| Eb/N0 at BER 1e-3, 10 Mbps, 200,000 bits or more per point | within 0.5 dB of the float model | 7.46 dB against 7.29 dB (met). Not rerun on this release, see below | `make top-ber` |
| Eb/N0 at BER 1e-3, 90 Mbps, 200,000 bits or more per point | within 0.5 dB of the float model | 7.41 dB against 7.14 dB (met). Not rerun on this release, see below | `make top-ber` |
| Float model BER 1e-3, 10 / 90 Mbps | yardstick | 7.29 / 7.14 dB | `make model-yardstick` |
| Float model phase-error variance over the bound, 10 Mbps, 5 / 7 / 10 dB | yardstick | 1.61 / 1.40 / 1.35 | `make model-yardstick` |
| Default test suite | all pass | 59 of 63 pass (17 unit tests, 34 directed and 12 random top-level cases); the 4 failing cases are listed in `dv/known_issues.txt` | `make test` |
| RTL line and branch coverage | 90 % | 99.1 % of lines, 98.8 % of branches; all 32 cover points of the test plan hit | `make coverage` |
| Formal proofs | all proved | acq_ctrl bounds proved unbounded, NCO continuity by induction at depth 4, ring order by induction at depth 3 (34 assertions) and bounded at depth 32, ring data bounded at depth 24, ring covers reached | `make formal` |
| Mutants | 30, at most two waived | 29 killed, 1 waived (M07, equivalent after reset, `dv/mutants/waivers.tsv`). M18's line moved by two with the Farrow fix, so its row now gives the new line number, and it was rerun alone (killed) | `make mutants` |
| Setup slack before placement, 2,777 ps, WC / BC | no negative slack | +926.3 / +1,033.4 ps, no failing endpoint | `make synth` |
| Cell count, full size | below 470,000 (area aim) | 382,593 cells and 34 RAM macros (met; 587,519 two releases ago, 487,347 in the last) | `make synth` |
| Unit layouts | every net routed, no DRC violation, no negative slack at WC and BC | 10 of 28 layout units pass on this release's sources: `bgm_output`, `bgm_costas`, `bgm_cond_front`, `bgm_sincos`, `bgm_cic`, `bgm_timing_loop`, `bgm_decim_hb1`, `bgm_presence`, `bgm_framesync` and `bgm_agc` (2,241 to 13,287 cells). Five were stopped unfinished and 13 not started (not met, see `syn/README.rst`) | `make pnr` |
| Gate-level reset from X | control outputs known after reset | passes on the netlist of this release | `make gate-xreset` |
| Gate-level top-level case | one case passes on the netlist | passes on the netlist of this release: `clean_90m_short` reaches TRACK at sample 386,693 as the RTL does and delivers 4 good frames with no bit error | `make gate-top` |

`make top-ber` ran on the release before this one. Since then the DC tracker is unchanged at 10 and
90 Mbps (D = 1 to 8), the shared multipliers and the area changes of the timing unit are bit-exact,
the timing lock change of review case C2 only alters when lock is held, and the controller, replay
and excursion changes act outside the live stretch that the BER runs measure. The
run was not repeated, so the figures stand for the earlier RTL only.

## Limits

- The highest received bit rate at D = 1, Doppler and transmitter clock error included, is
  f_clk/4 = 90.000 Mbps. A link planned at exactly 90 Mbps with +24 ppm of code Doppler overflows the
  ring after about 7.5 s. The overflow is detected, counted and aborts the frame that spans it.
- Two pure 180-degree channel phase steps inside one frame leave the marker form unchanged and are not
  detected. They are left to the decoder's own check.

## Known issues

Each item is a missed target, a weakness found by a test, a probe, a review or by reading, or a part not
yet built. Failing test cases are listed with their reasons in `dv/known_issues.txt`, and the review
cases C1 to C7 are in `doc/design_review.rst`.

Missed targets and checks

- Recovery after a 100 µs dropout: 63 of 64 seeds (`make top-recovery`, on RTL before the last changes
  of this release, see the table). At 1 Mbps seed 15 returns 18 µs after the dropout, but frame 7,
  whose marker starts 1.9 µs before the end of the dropout, is delivered good. Its bits were correct.
  Why frame 7 carries no flag has not been looked into.
- Layout (`make pnr`): 10 of the 28 layout units pass on this release's sources, after two rounds of
  runs. `bgm_c0_filter`, `bgm_ted`, `bgm_timing_lock`, `bgm_acq_ctrl` and `bgm_timing_fifo_19` were
  stopped in detailed routing, the C0 filter at 11.6 GB of memory, and 13 units were not started.
  `syn/README.rst` lists each. Timing after placement is therefore known for those 10 units only.

Failing cases (`dv/known_issues.txt`)

- `loop_residual_1m`: with the slow DC corner at D = 64, pull-in at 1 Mbps lasts 431 µs instead of
  181 µs, so frame sync comes late and only 2 of the 3 good frames that the case requires after 3.6 ms
  arrive in the run. No frame is flagged and no bit is wrong.
- `acq_pullin_1m`: at 1 Mbps and 10 dB, PULLIN lasts 688 µs before carrier and timing lock hold
  together, so TRACK comes 2.61 ms after the onset where the case asks for 2.5 ms. The acquisition
  target is stated at 4 Mbps, and applying it at 1 Mbps is the case's own reading.
- `random-6`: a 12 dB fade of 42 µs with 10 µs ramps leaves 9.4 dB and is not flagged, because the
  AGC follows it. Its bits were correct, and the specification flags slow fades only below about 3 to
  6 dB. The bench expects a flag at every fade onset, whatever is left. Longer deep fades gave good
  frames with wrong bits on earlier draws, and wrong raw beats with no flag, so fade flagging remains a
  data-integrity weakness.

Weaknesses found by review, probes and reading

- Review case C3 (`doc/design_review.rst`) is open: with `TIM_LOCK_CFG.WINDOW` below 8 a clean signal
  never sets timing lock. C1, C2, C4, C5, C6 and C7 are fixed.
- The fix of C2 holds timing lock on the phase test alone, so on noise a window keeps lock with
  probability 0.25 (0.03 before), and lock outlasts a real loss by about a third of a window on average.
- The acquisition samples before a commit applied between the presence decision and TRACK are not
  delivered, because the rewind never replays samples of the old configuration.
- Acquisition seed 8 of `make top-acq` locks early in PULLIN, and `loop_late_onset_1m` and
  `corner_quarter_rate_1m` pass or fail with small changes of the DC corner at D = 64 (both failed
  with a slow shift of 17, both pass with the built 18). The timing lock can be declared before the
  timing loop has settled, and the margins at 1 Mbps are small.
- The slang front end sign-extended a size cast of a single bit of a signed vector, where simulation
  zero-extends it. In the Farrow this made the netlist take two samples where the RTL took one; the
  line is now written with a concatenation. Only the plain form of that construct was searched for in
  the other units.
- The top-level bench built at `OPT_FAST=-O2` (gcc 12.4) crashed in its first clock for some layouts
  of the model's members: gcc loaded a `VlWide` member of the root class with an aligned SSE load at an
  offset that is 8 modulo 16. The Makefile builds the bench with `-fno-tree-slp-vectorize`, with which
  the same sources run.
- The timing unit's `o_epoch` output is no longer used at the top, because the controller takes a rate
  epoch where the flagged sample enters the NCO. It stays for the unit bench.
- The active-arm timing detector's slope falls as cos 2φ of the carrier phase error, so a large carrier
  error pushes the timing away. The parity rule zeroes only the terms after a parity change.
- A slip in the first 512 bits after the excursion references restart is flagged for the 64-bit hold
  and again each time the fresh references are exceeded, rather than for as long as it lasts.
- In raw mode a flag raised late cannot reach a beat already sent. A random draw delivered 3 wrong bits
  after a 90-degree jump with no flag.
- The estimate lead is not used: ESTIMATE lasts the whole collection plus the FFT, about 107 µs more
  than needed at 2,048 points.
- The replay's epoch-carry compare can carry an epoch wrongly when an epoch sample is exactly 2^40
  samples old.
- At 1 Mbps and a quarter of the bit rate the first two frames after the onset are flagged NOTRACK
  (`corner_quarter_rate_1m` passes on the frames after them). A mark taken at the oldest sample gets no
  replay hold.
- The specification gives no tolerance for the soft-bit scaling, no exact counter increments after an
  event, no bound on commit completion and no relock time after a reset, so the random bench checks only
  what is fixed (signs, at least one, monotone). Whether a raw-mode close beat counts in
  `CNT_FRAME_FLAGGED` is not specified, and a soft value of 0 counts as data 0.
- The random bench's initial reset allows a gap, so "no bit lost from the onset" is checked only where a
  case asks for the first frame after the onset. The recovery cases do not ask for it, so frames lost
  before a flagged first frame are not caught there.
- The presence detector learns its noise floor after a clear, so a signal already present at enable is
  not detected as an onset. The blind-retry timeout of PRESENCE covers this.
- The estimator combines only one of the two spectral lines of the squared signal. A 1,024-point
  estimate has no margin at 1 Mbps (11.7 dB with signal against 11.3 dB on noise, `make model-margin`
  with size 10), so software must use 2,048 or 4,096 points below 4 Mbps.
- The saturation-burst detector opens its window at a flagged sample rather than sliding it, so a
  pattern that only just meets the count across two windows can be missed.
- A frame synchronizer tolerance of a quarter of the marker length or more makes the rotation
  ambiguous. The lowest matching form wins.
- The detector's Eb/N0 estimate reads 0.3 to 0.6 dB low because residual intersymbol interference
  counts as noise.
- The replay data proof is bounded at depth 24. The NCO proof's induction depth of 4 is shorter than an
  estimator load, so a fault on that load shows as an undecided proof (which fails the target).
- The float model still slips timing 3 times in 200,000 bits at 10 Mbps and 5 dB.
- The coverage totals count the three generated constant tables (sine, twiddle and droop), which make
  up about half of the counted lines.
- Verilator 5.052 accepts selects past the end of a vector, so the mutant runner checks every mutant with
  slang first. M16, M26 and M32 did not build that way and M17's line went with the folded C0 filter;
  the four rows are in `dv/mutants/retired.tsv` and later draws replaced them. M05 is caught by a check
  inside the decimator bench.
- `make synth` times the whole block before placement with ideal clocks. Timing after placement is
  known only for the units that have been laid out.
