Carrier recovery
~~~~~~~~~~~~~~~~

The carrier unit sits behind the derotator at exactly four samples per bit. It filters the derotated
stream with the C0 matched filter of the Laurent decomposition, decides which arm carries each bit, runs
the decision-directed Costas detector e = Qc·sgn(Ic) − Ic·sgn(Qc) and turns the error into one phase,
frequency and ramp correction per sample for the NCO. A lock detector and a phase-excursion detector
watch the loop. The receiver follows "Design of a Fully Digital GMSK Demodulator for Telemetry Space
Link" (section 2, Functional architecture of the GMSK demodulator).

The unit is ``bgm_carrier``. It contains the filter (``bgm_c0_filter``), the arm selection and phase
detector (``bgm_costas``), the loop delay line with the gain stages and the excursion detector
(``bgm_carrier_loop``) and the lock detector (``bgm_phase_lock``).

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``i_rcfg``, ``i_cfg_load``
     - in
     - reader-side configuration and its immediate-load pulse
   * - ``i_valid``, ``i_smp``
     - in
     - derotated samples, four per bit, at most one per clock. ``flags.strobe`` marks the on-time bit
       instant and must be at least three samples from the previous strobe.
   * - ``o_c0_valid``, ``o_c0``
     - out
     - C0 filter output, one per input sample, with ``flags.arm``, ``flags.parity`` and
       ``flags.excursion`` added
   * - ``i_nco_valid``
     - in
     - a sample enters the NCO, which takes ``o_corr`` with it
   * - ``o_corr``
     - out
     - the ``bgm_car_corr_t`` for the sample on ``i_nco_valid``, zero where no error was computed
   * - ``i_mode``
     - in
     - 0: every-sample detector (PULLIN, REACQUIRE). 1: per-bit detector at the strobe (VERIFY,
       TRACK, HOLD).
   * - ``i_gear``
     - in
     - 0: pull-in gains. 1: track gains. The controller also sets it in PULLIN and REACQUIRE while
       carrier lock holds, with the every-sample detector.
   * - ``i_freeze``
     - in
     - HOLD. The loop, the arm parity and the excursion references stop on samples without signal
       and run on the others (see Hold).
   * - ``i_replay_hold``
     - in
     - frequency and ramp corrections are zero and the lock detector ignores strobes, so it keeps its
       level (a replay before the presence decision point)
   * - ``i_lock_en``
     - in
     - carrier lock enable. ``o_lock`` is 0 while it is low (IDLE, PRESENCE and ESTIMATE).
   * - ``o_lock``
     - out
     - phase lock level
   * - ``o_err_valid``, ``o_err``
     - out
     - per-bit detector output in track mode, a probe for phase jitter

``i_mode``, ``i_gear``, ``i_freeze``, ``i_replay_hold`` and ``i_lock_en`` are levels sampled as each
sample passes the stage that uses them, so a change applies from a sample boundary that depends on traffic. The
controller changes ``i_mode``, ``i_gear``, ``i_freeze`` and ``i_lock_en`` only at state changes, where one or two samples either way do not
matter. ``i_replay_hold`` follows the ring read index a few clocks ahead of the samples it applies to.

``i_clear`` empties every pipeline, zeroes the filter delay line and the detector averages, primes
the loop delay line again and drops lock. It keeps the configuration. The NCO must be cleared on the
same ``i_clear``, because the unit counts NCO samples from there.

Configuration
^^^^^^^^^^^^^

The unit keeps its own copy of the fields below. The copy is loaded during reset, on ``i_cfg_load`` and
when a sample with ``flags.epoch`` enters. The C0 taps apply from the epoch sample's own filter output.
The loop gains apply from the correction of that output sample, and the lock settings from its strobe.
Epochs must be at least 32 samples apart. The loop and lock copies follow ``i_cfg_load`` one clock later.

.. list-table::
   :header-rows: 1

   * - field
     - format
     - use
   * - ``c0_taps[0..10]``
     - Q1.15 signed
     - C0 filter, tap k multiplies the samples k and 20 − k samples before the newest
   * - ``car_kp_pull``, ``car_ki_pull``
     - mant, shift
     - proportional and integral gains with ``i_gear`` = 0
   * - ``car_kp_track``, ``car_ki_track``
     - mant, shift
     - the same with ``i_gear`` = 1
   * - ``car_k3``, ``car_ramp_en``
     - mant, shift, bit
     - ramp path, used only when ``car_ramp_en`` is set
   * - ``car_lock``
     - window, on, off
     - lock detector averaging and thresholds
   * - ``exc_thresh``, ``exc_shift``
     - 2^-16 turn, 2 to 15
     - excursion threshold, and the longest reference time constant as 2^exc_shift samples

We suggest these reset values for the register file: the C0 table below, ``car_kp_pull`` (201, 22)
and ``car_ki_pull`` (164, 7) for B_L·T = 0.008 and ζ = 1 with the every-sample detector,
``car_kp_track`` (250, 22) and ``car_ki_track`` (213, 7) for B_L·T = 0.005 with the per-bit detector, ``car_k3`` (0, 0)
with ``car_ramp_en`` clear, ``car_lock`` window 6, on 32 and off 16, ``exc_thresh`` 0x1B00 and
``exc_shift`` 12. The gains assume a clean signal at the AGC target (K_D = 9,050 LSB). The excursion
settings depend on the track bandwidth and are given by the rule under Phase excursion.

C0 filter
^^^^^^^^^

The filter is a symmetric 21-tap FIR on each arm with 11 programmable taps. With x[n] the input and
c[k] the taps as integers, and c[20−k] = c[k],

   o_c0[n] = sat16(floor((Σ c[k]·x[n−k] + 2^14) / 2^15))

A pre-adder forms x[n−k] + x[n−20+k] for k = 0 to 9 in 17 bits and is registered with the delay line.
Each arm then has 11 products (17 × 16 bits) and a four-level adder tree. Every sum is exact, and the
output equals that of the direct form. Seven stages follow the delay line: product, four adder levels,
rounding and saturation.

The delay line is zeroed by reset and by ``i_clear``. The group delay is 10 samples. The output carries
``ovr``, ``gap``, ``lowq``, ``parity`` and ``excursion`` ORed over the 21 input samples, and the other
flags of sample n−10.

The default taps are the Laurent C0 pulse for BT = 0.25 (phase pulse truncated to 4T) sampled at T/4
and scaled to a centre tap of 0.5. ``dv/unit/carrier/gen_c0.py`` prints them. The register file uses
taps 0 to 10 of this table as reset values.

.. list-table::
   :header-rows: 1

   * - taps
     - value
     - hex
   * - 0, 20
     - 0
     - 0000
   * - 1, 19
     - 5
     - 0005
   * - 2, 18
     - 49
     - 0031
   * - 3, 17
     - 265
     - 0109
   * - 4, 16
     - 978
     - 03D2
   * - 5, 15
     - 2639
     - 0A4F
   * - 6, 14
     - 5476
     - 1564
   * - 7, 13
     - 9155
     - 23C3
   * - 8, 12
     - 12807
     - 3207
   * - 9, 11
     - 15438
     - 3C4E
   * - 10
     - 16384
     - 4000

Output scale. For a constant envelope of A LSB at the input, the arm carrying a bit reaches a mean of
2.21·A at the strobe with the default taps, and the other arm a mean of 1.30·A from its neighbouring
symbols. With the AGC target of 512 LSB and the Farrow gain of 8, a clean signal has A = 4096, the
strobe value is about 9,050 LSB and the largest output is about 12,300 LSB. At 5 dB the envelope drops
to about 2,700 LSB and noise takes the place of the rest, which leaves more than 6σ of headroom. Full-
scale input saturates the output, which is then flagged ``ovr`` by the stage before.

Area. The pre-adder halves the multipliers to 11 per arm, 22 in all, at the cost of 22 adders of
17 bits. The table must be symmetric for this, so the register map holds taps 0 to 10 only and an
asymmetric table cannot be loaded.

Arm parity
^^^^^^^^^^

A bit phase b toggles on every strobe, starting at 0 after reset or ``i_clear``. The parity register p
says which bit phase carries the I arm (p = 0 for b = 0). On every strobe sample of ``o_c0``,
``flags.arm`` = 1 when b = p, else 0. Other samples have ``flags.arm`` = 0.

At each strobe the unit forms d = abs(Ic) − abs(Qc) (negated when b = 1) and s = abs(Ic) + abs(Qc) and updates
two averages over 128 bits: S += d − S/128 and M += s − M/128 (arithmetic shifts). Before the update,
and only after the first 128 strobes, p changes to 1 when S < −M/16 and back to 0 when S > M/16. The new
parity applies from the next strobe.

After a change, ``flags.parity`` is set on the next 16 strobe samples and on every sample between them.

The threshold must lie well below the contrast S/M of a locked signal at the lowest Eb/N0. That contrast
is 0.28 on a clean signal and only 0.13 to 0.17 at 5 dB, because noise adds to M and not to S. An
earlier threshold of M/4 was reached only on noise peaks at 5 dB, so a pull-in that settled with the
arms swapped (half of them, since the every-sample detector has four stable points) kept a negative lock
contrast and never declared carrier lock. We estimate the spread of S/M over the 128-bit average at
about 0.03, which puts M/16 some six standard deviations from the locked value at 5 dB. From the
averaging time constant, a 90° phase step moves the parity about 120 bits later on a clean signal and
about 160 bits later at 5 dB, inside FLAG_LAG.


Phase detector
^^^^^^^^^^^^^^

With sgn(x) = −1 for x < 0 and +1 otherwise:

.. list-table::
   :header-rows: 1

   * - ``i_mode``
     - sample
     - error e
   * - 0
     - every sample
     - Qc·sgn(Ic) − Ic·sgn(Qc)
   * - 1
     - strobe with ``arm`` = 1
     - Qc·sgn(Ic)
   * - 1
     - strobe with ``arm`` = 0
     - −Ic·sgn(Qc)
   * - 1
     - other samples
     - 0

The error is 18 bits signed, in ``o_c0`` LSB, and lies in −2^15 to 2^15 in both modes. For a small
phase error φ in radians, the per-bit detector gives e ≈ K_D·φ with K_D = 2.21·A (9,050 LSB for a clean
signal at the AGC target, about 6,000 at 5 dB).
The every-sample detector is far from linear. The C0 samples between strobes sit close to its 45°
switching points, so on a clean signal its mean error turns slightly negative just beside zero and is
steep from 5° to 20°, and the loop holds a few degrees either side of zero. Noise smooths the curve.
``every_slope.py`` fits the mean error against a fixed phase error:

.. list-table:: Every-sample slope per sample, as a share of the per-bit K_D
   :header-rows: 1

   * - Eb/N0
     - fit over ±8°
     - between ±2°
   * - clean
     - 0.56
     - −0.28
   * - 30 dB
     - 0.53
     - −0.13
   * - 20 dB
     - 0.62
     - 0.43
   * - 10 dB
     - 0.66
     - 0.65
   * - 5 dB
     - 0.54
     - 0.57

The loop design takes 0.60·K_D. An earlier design took 0.30·K_D, close to the clean slope at 3° that
the float model measures (0.26), which about doubled the real pull-in bandwidth.

``o_err`` carries e of the per-bit detector, saturated to 16 bits, with ``o_err_valid`` on every strobe
in mode 1. Verification estimates the phase error of bit k as o_err[k]/K_D, with K_D taken as the mean
the absolute arm value at the strobes.

Corrections
^^^^^^^^^^^

Each gain is K = mant·2^(24 − shift). For every input sample the unit emits

.. list-table::
   :header-rows: 1

   * - field
     - value
     - unit
   * - ``phase``
     - sat32(floor(e·Kp))
     - 2^-32 turn, added once to the NCO phase
   * - ``dfreq``
     - sat48(floor(e·Ki))
     - 2^-56 turn per sample (the F_ext LSB), added to F_ext
   * - ``dramp``
     - sat40(floor(e·K3))
     - R_ext LSB (2^-64 turn per sample per sample), added to R_ext
   * - ``coast``
     - 1 on an absent sample in HOLD, else 0
     - flag

Kp and Ki are the pull-in or track pair chosen by ``i_gear``. ``dramp`` is zero unless ``car_ramp_en``
is set. On a sample with ``flags.settle`` ``dfreq`` and ``dramp`` are zero and ``phase`` is kept. On an
absent sample in HOLD all three are zero. While ``i_replay_hold`` is high ``dfreq`` and ``dramp`` are
zero, as on a settle sample. The NCO holds the integrators F_ext and R_ext, so freezing the
corrections freezes the loop.

Hold
^^^^

In HOLD the loop keeps running wherever the signal is there, so that a carrier that moved or stepped
during a dropout relocks in HOLD with the track detector and the track gains that the controller
selects there. A sample is absent when

   absent = ``i_freeze`` and (not ``flags.present`` or Q)

where ``flags.present`` is the flag of the C0 output sample (its centre tap) and Q is the level-floor
verdict of the lock detector (L/2^window < 256, see Lock detector). On an absent sample:

- the correction is zero and carries ``coast``, so the NCO coasts on R_ext and on a mean of F_ext
  taken before the loss (NCO section),
- the arm parity statistic S, M and the warm-up count are left as they are and the parity does not
  change,
- the excursion references (E, D, a, b and n) are left as they are. The verdict compares the held D
  as usual.

Assertions check that the parity statistic and the excursion references do not move on an absent
sample.

The first correction on a present sample after an absent one restarts the excursion references, as
mode 0 does. The loop then relocks from wherever the carrier went, and the warm-up rules of Phase
excursion handle its transient. A reference kept through the return holds the frequency change in
its slope for several τ. In the 4 Mbit/s run of the unit test (5 kHz of carrier movement in a 100 µs
dropout) the relock is flagged over 130 bits and nothing after. The model that keeps the references
flags 1,419 bits, 944 of them in the last 1,200 bits of the run, with the deviation reaching 180°.

HOLD relocks only a carrier that moved by far less than the pull-in range of the track loop. A step
that leaves the held frequency a quarter of the bit rate from the carrier puts the loop on the
false-lock point of the Costas detector, and neither the track detector in HOLD nor the pull-in
detector in REACQUIRE leaves it. In ``corner_quarter_rate_1m`` (250 kHz at 1 Mbit/s, inside a 300 µs
dropout) the NCO stayed within 300 Hz of the held −49,989 Hz from the return through HOLD and
REACQUIRE, with carrier lock low, until the estimate after ``TO_REACQ`` loaded 200 kHz. Only an
estimate finds such a step.

The ``coast`` flag passes the two gain stages beside the gates of the fields, but it is cleared by reset and
``i_clear`` where the gates start closed, so the primed corrections never carry it.

``flags.present`` travels with the samples, so the rule acts on the presence of the sample the loop
works on, however far the reader lags the writer. Q covers a signal that is gone while the flag is
still high. Noise in a dropout then moves no loop state and raises no excursion or parity flag.

Q reaches the loop at a fixed lag in strobes. Each lock update pushes its verdict into a four-entry
FIFO that reset and ``i_clear`` prime with two verdicts of 1. Each strobe that the lock detector judged
pops one verdict as its error enters the loop, and the popped value is Q from the next sample on. The
samples after strobe s up to and including strobe s + 1 therefore use the verdict of strobe s − 2 at
any spacing of the samples. The lock pipeline takes at most 5 clocks, and strobes are at least three
samples apart, so the verdict is always there when it is popped, which assertions check.

Loop delay
^^^^^^^^^^

The corrections are formed behind the loop delay line, so that the line holds narrow entries. Every
detector output pushes one 22-bit entry:

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - content
   * - ``err``
     - 17
     - detector error e
   * - ``gear``
     - 1
     - ``i_gear``
   * - ``reload``
     - 1
     - set on the epoch sample and on the first entry after ``i_cfg_load``
   * - ``hold_phase``
     - 1
     - absent (see Hold)
   * - ``hold_integ``
     - 1
     - absent, ``i_replay_hold`` or ``flags.settle``
   * - ``hold_ramp``
     - 1
     - absent, ``i_replay_hold``, ``flags.settle`` or ``car_ramp_en`` clear

Every ``i_nco_valid`` pops one entry into three gain stages (product, shift, saturation) that advance
only with ``i_nco_valid``. The line is primed with K − 3 = 29 zero entries and the three stages start
at zero after reset and ``i_clear``, so the correction computed from input sample n is ``o_corr`` for
NCO sample n + K at any spacing of the samples. The excursion detector needs the corrections as soon as
they are computed, so the ``phase`` and ``dfreq`` products are also formed ahead of the line.

The gain stages keep their own copy of the five gains. A popped entry marked ``reload`` uses the active
set and copies it, and later entries use the copy. This gives each correction exactly the gains it
would have had ahead of the line, provided the active set does not change again while a reload entry
waits in the line, which an assertion checks. Epochs at least 32 samples apart meet this. At the top
level ``i_cfg_load`` comes with ``i_clear``, which empties the line and also copies the active set.

At one sample per clock the NCO reads entry n with its sample n + 29. The line therefore never runs dry
while the NCO and this unit together take at most 29 clocks from an NCO input sample to the push of its
entry. They take 15 (5 in the NCO and 10 here).

The line is a ``bgm_timing_fifo`` of 32 entries, of which 29 are used. Its 704 bits replace the
3,840 bits of the correction FIFO that the NCO held before, and the second pair of gain products ahead
of the line takes back part of the saving. The synthesis step of the unit flow that ``make pnr`` runs
(ORFS for ASAP7) gave:

.. list-table::
   :header-rows: 1

   * - unit
     - FIFO in the NCO, cells (µm²)
     - delay line in the carrier unit, cells (µm²)
   * - ``bgm_carrier_loop``
     - 12,505 (1,416)
     - 18,991 (2,128), of which the line 4,473 (602)
   * - ``bgm_nco``
     - 56,137 (6,795), of which the FIFO 26,524 (3,443)
     - 29,425 (3,326)
   * - both
     - 68,642 (8,211)
     - 48,416 (5,454)

At the floorplan step of the same flow, before placement and without wires, the minimum clock period
of ``bgm_carrier_loop`` was 1,778 ps against the 2,777 ps of 360 MHz.

Loop design
^^^^^^^^^^^

The loop is a second-order loop designed through the bilinear transform, with an optional ramp path.
Software chooses B_L·T (T the bit period) and the damping ζ (0.707 in the defaults) and computes, with
T_u the update interval (T for the per-bit detector, T/4 for the every-sample detector):

   θ = (B_L·T · T_u/T) / (ζ + 1/(4ζ)),   D = 1 + 2ζθ + θ²

   Kp·K_D = 4ζθ/D,   Ki,u·K_D = 4θ²/D

Kp·K_D is in radians of phase per radian of error, and Ki,u·K_D in radians per update per radian. The
NCO integrates every sample, so the integral gain per sample is Ki = Ki,u/4 for the per-bit detector and
Ki = Ki,u for the every-sample detector. In register units:

   Kp = (Kp·K_D)·2^32 / (2π·K_D),   Ki = (Ki·K_D)·2^56 / (2π·K_D)

Then mant and shift are chosen with mant in 128 to 255 where possible. ``dv/unit/carrier/loop_gains.py``
does the sums.

.. list-table:: Worked examples, ζ = 0.707 unless stated
   :header-rows: 1

   * - detector
     - K_D (LSB/rad)
     - B_L·T
     - Kp
     - mant, shift
     - Ki
     - mant, shift
   * - per bit
     - 9,050
     - 0.005
     - 1,000
     - 250, 22
     - 2.797e7
     - 213, 7
   * - per bit
     - 9,050
     - 0.02
     - 3,922
     - 245, 20
     - 4.387e8
     - 209, 3
   * - every sample
     - 5,430
     - 0.005
     - 503
     - 251, 23
     - 8.431e6
     - 129, 8
   * - every sample, ζ = 1
     - 5,430
     - 0.008
     - 803
     - 201, 22
     - 2.156e7
     - 164, 7

The loop delay is K = 32 samples from the correction of sample n to sample n+K, plus the 10-sample group
delay of the filter, 42 samples or 10.5 bits in all. The equations leave it out. It costs about 8° of
phase margin at B_L·T = 0.005 and about 32° at 0.02. It also widens the true noise bandwidth of the
linear loop. For a 10-bit delay ``loop_gains.py`` gives 1.18 times the design value at B_L·T = 0.005,
1.42 times at 0.01 and 2.27 times at 0.02, and a damping of 1 instead of 0.707 does not reduce it.
We keep the track bandwidth at or below 0.01.

Pull-in uses the every-sample detector at B_L·T = 0.008 with ζ = 1 (``program.py``). Once the carrier
is locked in PULLIN or REACQUIRE, the controller selects the track gains while the every-sample
detector stays in use, so that the timing loop can move to its active-arm detector first
(controller section). The detector then updates four times a bit at 0.60·K_D, and the track gains
of the reset values give 1.24 times the proportional and 1.30 times the integral gain of the
pull-in gains, so the loop stays near its pull-in design until VERIFY. We tried other
settings in ``loop_gains.py`` with the pull-in and Doppler runs of ``gen.py``. Designed on the
0.60·K_D slope, B_L·T = 0.02 does not settle reliably at 10 dB and below. With ζ = 0.707 at B_L·T = 0.01 the
loop frequency overshoots further, and at 1 Mbit/s it is still moving when track starts 150 bits in,
so that the excursion detector flags the Doppler run below (peak deviation 44°).

For the ramp path we use the common third-order filter Kp + Ki/s + K3/s² with ω0 = B_L/0.7845 and, per
bit, Kp·K_D = 2.4·ω0·T, Ki,u·K_D = 1.1·(ω0·T)², K3·K_D = (ω0·T)³. The ramp word acts on the frequency
every sample, so in register units K3 = (K3·K_D)·2^64 / (2π·16·K_D). At B_L·T = 0.002 and K_D = 9,050
this gives Kp (231, 23), Ki (138, 10) and K3 (164, 13).

Saturation. ``phase`` is 32 bits, ``dfreq`` 48 bits and ``dramp`` 40 bits wide. The error magnitude is
at most 2^15 LSB, so each field can only saturate for large gains:

* ``phase`` for Kp above 2^16, far beyond any loop design.
* ``dfreq`` never, because Ki is below 2^32.
* ``dramp`` for K3 above 2^24. With the third-order gains of the ramp path at B_L·T = 0.005 (K3 of
  160, 9) the field never saturates, at 0.01 (160, 6) only for errors near 90°, and at 0.02 (160, 3)
  for errors above about 10°.

Saturation slows the response to large steps but keeps the sign.

Lock detector
^^^^^^^^^^^^^

At every strobe of ``o_c0`` the unit forms c = abs(Ic) − abs(Qc) on an I-arm bit (abs(Qc) − abs(Ic) on a Q-arm bit)
and s = abs(Ic) + abs(Qc), and averages both over 2^window bits: C += c − C/2^window, L += s − L/2^window.
It also counts the strobes averaged since the last reset or ``i_clear``, saturating at 2^17. After
each update:

- Unlocked, lock is set when at least 4·2^window strobes have been averaged since the clear,
  L/2^window ≥ 256 and 256·C > on·L.
- Locked, lock is cleared when 256·C < off·L or L/2^window < 256.
- While ``i_lock_en`` is low, lock is cleared on every clock and ``o_lock`` is 0 in the same clock.
  The averages and the strobe count run on, so lock can be set at the first strobe after the enable.

A clean locked signal gives C/L = 0.28 (71/256) and noise alone gives 0. Defaults are window 6, on 32
and off 16. ``o_lock`` changes six clocks after the strobe sample leaves ``o_c0``, and drops in the
clock after ``i_clear``. The level floor of 256 is the parameter ``LEVEL_MIN``, and the shifts are
arithmetic.

The thresholds are set from the lowest Eb/N0 the link must hold and from noise alone:

- ``on`` at about three quarters of the locked contrast at 5 dB, and ``off`` at half of ``on``.
- The noise spread at the chosen window must stay well below ``on``.

Measured at the top level with the defaults, 256·C/L read every 64 bits:

.. list-table::
   :header-rows: 1

   * - condition
     - 256·C/L
   * - locked, 4 Mbit/s, 5 dB
     - 35 to 44
   * - noise alone, 2 ms at 4 Mbit/s (125 readings)
     - −23 to +21

On 32 and off 16 hold lock at 5 dB, but the on level lies only three to four standard deviations
of the noise reading above zero.

Both averages start at zero after a clear, so the first strobes of noise give a ratio anywhere
between −1 and 1. For an average over 2^window strobes that started from zero, the spread of the
ratio on noise is 1.47 times its settled value after one window and within 5 % of it after four.
With a wait of one window, noise still set lock in one of the 16 runs of ``make top-falselock``,
about 70 bits after the reset. The wait is therefore four windows. The clear is only applied at an
enable, a soft reset and a disable, so the wait does not delay an acquisition.

On settled noise the ratio still passes the on level in short excursions. In the same 16 runs two
set lock in ESTIMATE, for 15 and 56 bits, and ``STATUS.CAR_LOCK`` read 1 there. The controller now
holds ``i_lock_en`` low in IDLE, PRESENCE and ESTIMATE, so the lock bit reads 0 in every state before
PULLIN, and a lock set on noise there is not carried into PULLIN. A model of the
averages on independent Gaussian arm samples at the strobes, whose ratio spreads wider (standard
deviation 12 against about 8 at the top level), gave 8.2e-4 excursions above 32 per strobe, of
which 1.5e-5 lasted 32 strobes and 1.1e-6 lasted 64. We built a rule that sets lock only after the
set test has held for 2^window strobes in a row. It kept lock low in all 16 runs, but it delayed the
set at 5 dB, where the ratio dips below the on level (87 strobes on average and up to 361 in the
float model with perfect phase), the slowest seed of ``make top-acq`` reached TRACK 2.34 ms after
the onset against 2.17 ms, and ``make top-dropout_markers_10m`` failed. In that case the carrier
loop is frozen in HOLD after a dropout with a small frequency error, the ratio drifts between 26
and −9, and only a single pass above the on level brings lock back before ``TO_HOLD``. A run of 16
strobes failed the same case. The rule was taken out, and ``make top-acq`` then gave 14 of 16 seeds in TRACK 1.90 to
2.17 ms after the onset, as before the change. Carrier lock on settled noise is therefore not
excluded. It needs the on level further above the noise spread, for example a longer default
window, or a run rule that does not apply in HOLD, which the detector cannot see.

The ratio does not depend on the input level, so a falling level alone never moves it. On exact
zeros at ``o_c0`` both averages decay at the same rate and keep the locked ratio, until the leak
C/2^window rounds to zero and both freeze. Such an input held lock for as long as it lasted. The
level floor drops lock instead. With the AGC at its target of 512 LSB, s is about 14,000 LSB on a
clean signal (the arm means of the C0 filter above), so the floor lies 35 dB below it, and far below
noise at the same power. Lock falls on any input whose level mean stays below the floor,
and at the latest 2^window·ln(65,536/256) = 5.55·2^window strobes after such an input starts (355
bits at the default window), since s never exceeds 65,536. A clean signal falls to the floor in
about 2^window·ln(14,000/256) = 4.0·2^window strobes. A constant value at ``o_c0`` gives contrasts of
alternating sign on the two arms, which average to at most 2/256 of the level, below any useful off
level. Once the level is back above the floor, lock is set again by the ratio alone, because the count
since the clear is kept.

Carrier lock is the detector that rejects noise. After the phase error starts to turn faster than
the average follows, C falls by 1/64 per bit, so a clean contrast of 71/256 reaches the off level
after 64·ln(71/16) = 95 bits. The timing section (Lock-loss timing) states the bounds from a loss to
the lock-loss event that follow from this and from the timing lock detector. On noise the readings
reach +21 against the off level, so the fall after a loss of signal to noise is not bounded by this
detector alone. The timing metric on noise is spread over nearly its whole range (we saw −250 to
+241), since the two spectral lines are then independent, and a longer window does not narrow it.

``make unit-carrier`` checks the lock level after every strobe against the model. Its open-loop
stimulus ends with a stretch at the default taps and window 5: 600 bits of noise straight after an
``i_clear``, 600 bits of signal, 600 bits of exact zeros, the signal again and 600 bits of a
constant input (5,000, −3,000), with the signal at 20 dB. The generator fails unless lock stays
low on the noise (where the set and clear tests without the wait set it), is set on both signal parts, falls
within 5.55·2^window bits of the zeros (where the rule without the floor keeps it) and falls on the
constant input. Lock fell 121 bits into the zeros against a bound of 178.

Phase excursion
^^^^^^^^^^^^^^^

A loop slip moves the NCO phase through 90° or more within about 1/B_L. We watch the phase that the
loop itself adds to the NCO, which is the NCO phase less what the loaded frequency and the ramp word
would have given, and compare it with a slow reference that follows a steady frequency. Bits are
flagged when the two part by more than ``exc_thresh``.

The loop phase P gains each correction's ``phase`` at once and the integral G of its ``dfreq`` from the
next sample on, as in the NCO. The ramp word counts as prediction, so ``dramp`` is left out. The
reference has a phase and a slope. The slope is a first-order average of G, and the phase advances by
the slope on every sample and closes 1/τ of its distance to P. We keep only the differences, the
frequency residual E (G less its average) and the deviation D (P less its reference). For correction
m with fields p[m] and f[m]:

   a[m] = (f[m] >>> 16) − (E[m−1] >>> s[m]),   E[m] = E[m−1] + a[m−1]

   w[m] = p[m] + (E[m] >>> 8),   b[m] = w[m] − (D[m−1] >>> s[m]),   D[m] = D[m−1] + b[m−1]

E is 40 bits in units of 2^-40 turn per sample, D and w are 32 bits in 2^-32 turn, and all wrap. Each
leak is taken from the value one sample older, so that every pipeline stage holds one wide add. This
is why the shift must be 2 or more (at 0 the recursion does not decay). Correction m is excessive
when abs(D[m]) > ``exc_thresh``·2^16.

The shift grows with the age of the references. With n[m] the number of mode-1 corrections since the
last restart, before correction m and saturating at 2^15 − 1, and bitlen(n) the position of the
highest set bit of n plus one (0 for n = 0),

   s[m] = min(``exc_shift``, max(2, bitlen(n[m])))

so τ = 2^s[m] lies between the age and twice the age until it reaches 2^``exc_shift``. The references
then start from the mean loop frequency since the restart and not from its first value.

* While ``i_mode`` is 0, and on every sample with ``flags.settle``, the unit clears E, D, a, b and n.
  Reset and ``i_clear`` do the same. The reference then restarts at the next sample in mode 1
  without ``settle``. The settle pass of a rewind re-acquires phase on purpose after the reader jump,
  and delivery starts right after it, so the reference starts with delivery.
* ``exc_shift`` and ``exc_thresh`` follow the epoch of the corrected sample, like the gains.
* The verdict of correction m is applied to C0 output sample m + 16 (4 bits later), through a
  16-entry FIFO primed with zeros that every correction pushes and every C0 output sample pops. The
  flag is then the same at any spacing of the samples. ``flags.excursion`` is set on C0 output sample
  n when any correction from n − 271 to n − 16 was excessive, which holds the flag for 256 samples
  (64 bits) after the last one. Reset and ``i_clear`` prime the FIFO again and drop the hold.

The growing time constant has a price. A transient in the loop frequency soon after a restart enters
the reference slope with a weight of about 1/n, and τ grows as fast as that weight falls, so the
deviation it leaves does not decay until the shift stops growing, and then only with τ. In
``make top-corner_commit_rate_change_4m`` the delivery pass after the rate change starts on such a
stretch. The loop frequency rose by 1.7 kHz and came back within 250 µs at 2 Mbit/s, and the flag
stayed on for more than two frames after the loop had settled. The references therefore restart once
more when a correction is excessive during this warm-up.

* Correction m is young when bitlen(n[m]) < ``exc_shift``, that is while its shift still grows. If
  correction m is young and excessive, correction m + 5 is treated as a restart (E, D, a, b and n
  cleared, as in mode 0). The excessive verdicts still flag their samples as usual. The verdicts of
  corrections m + 1 to m + 4, made before the restart, can each restart once more, so a warm-up
  excess restarts the references up to five times in a row.
* The offset of five corrections is the pipeline depth from the reference age to the verdict. The
  unit keeps the young verdicts of the last five corrections and takes the one five corrections
  back, whatever the number of samples still in the pipeline, so the restart does not depend on the
  sample spacing.
* A slip after the shift has stopped growing keeps the flag for as long as the deviation lasts. A
  slip in warm-up is flagged from its first excessive verdict for the hold time (64 bits), and again
  whenever the restarted references are exceeded.

Software sets both fields from the track bandwidth:

   ``exc_shift`` = min(14, ceil(log2(20 / B_L·T))),   ``exc_thresh`` = 0x1B00 (38°)

The shift makes τ at least five times 1/B_L (20/B_L·T samples). It is 10 for B_L·T = 0.02, 11 for
0.01, 12 for 0.005 and 14 for 0.002. The rule comes from three cases.

* A channel phase step moves P by the step plus the loop's overshoot, and the reference must be slow
  against the loop to see it. The peak of abs(D) is about 0.7 to 0.9 times the step once the detector
  has settled. It is lower when an earlier step of the same sign lies less than about 2τ before,
  because the reference slope then undershoots.
* A steady residual frequency leaves no deviation. A Doppler ramp of ρ turn per sample² leaves about
  ρ·τ², with the ramp path on or off. The lowest bit rate is the worst case. At 1 Mbit/s a ramp of
  3 kHz/s is 3.0e-9 turn per bit², or ρ = 1.9e-10 turn per sample², which gives 1.1° with
  ``exc_shift`` 12, 18° with 14 and 72° with 15. This is why the shift is capped at 14. At 10 Mbit/s
  and above the term stays below 0.02°.
* The controller leaves PULLIN once lock holds, and the loop frequency is then often still settling
  from the initial phase error. The reference restarts there. A loop frequency that still moves by
  Δf (turn per sample) after the restart would give a deviation of about Δf·τ with a fixed τ. The
  growing time constant limits it to the mean of the settling. For a settling from the initial phase
  error this depends on the loop and not on the bit rate. In the 1 Mbit/s Doppler run of the unit test the loop switches to track 150 bits
  after it starts from a 37° phase error, and the deviation peaks at 35°. A fixed τ of 2^12 samples
  gives 79° there and flags most of the run.

The threshold lies between the last case and a 60° step, and the margins are small (about 3° in the
unit test runs). A switch to track less than about 0.5/B_L after the start of pull-in can still be
flagged.

.. list-table:: Peak deviation on channel phase steps, 20 dB, ``exc_shift`` 12
   :header-rows: 1

   * - B_L·T
     - steps at bits
     - 30° step
     - 60° step
     - 90° step
   * - 0.005
     - 600, 2,000, 4,000
     - 19°
     - 41°
     - 71°
   * - 0.02
     - 600, 1,400, 2,800
     - 28°
     - 55°
     - 134°

With the steps 2,400 bits apart at B_L·T = 0.005, the 60° step reaches 52° to 53° on three seeds. At
B_L·T = 0.02 the 10.5-bit loop delay raises the overshoot of the linear loop to 56 %. This is one more
reason to keep the track bandwidth at or below 0.01.

Latency
^^^^^^^

.. list-table::
   :header-rows: 1

   * - path
     - clocks
   * - ``i_valid`` to ``o_c0_valid``
     - 9
   * - ``i_valid`` to ``o_err_valid``
     - 10
   * - ``i_valid`` to the push into the loop delay line
     - 10
   * - ``i_nco_valid`` to the next ``o_corr``
     - 1
   * - strobe on ``o_c0`` to ``o_lock``
     - 6
   * - correction to the C0 sample its excursion verdict flags
     - 16 samples

The loop delay in samples does not depend on these latencies (see Loop delay).

Verification
^^^^^^^^^^^^

``make unit-carrier`` runs ``dv/unit/carrier``. ``gen.py`` writes stimulus and expected values from the
bit-true NumPy model in ``carrier_model.py``, written from this section.

* Open loop (12,000 samples at 7 dB with a 90° step, a noise-only stretch and a full-scale burst):
  ``o_c0`` with all its flags, every ``o_err`` and the lock level after every strobe match the model
  exactly. ``i_nco_valid`` follows ``i_valid``, the first K corrections after reset and every
  ``i_clear`` must be zero, and every later ``o_corr``, ``coast`` included, must equal the model's
  correction of the sample K samples before. About 1,900 of them carry ``coast``, and the bench fails
  without one. After the stimulus 29 more NCO samples empty the line, which leaves the
  corrections of the last three samples in the gain stages. Modes, gears, freeze, settle, the ramp path, saturation, an epoch with new
  taps, gains and excursion settings, ``i_cfg_load``, a reset in mid-traffic and two ``i_clear``
  pulses are covered, one of them while lock is held. The second and third tap tables are a modified
  and a random table, each mirrored about tap 10. The model filters with all 21 taps, so the fold is
  checked against the direct form. Random idle gaps between samples. The three
  configurations use random gains, so about 2,700 samples carry the excursion flag.
  ``flags.present`` is low on a dropout inside a HOLD stretch and on six random stretches. The
  generator fails unless the model makes corrections on present samples in HOLD and none on absent
  ones there.
* The lock stretch also holds ``i_lock_en`` low over the first 400 bits of its signal part, where
  the contrast passes the on level on most strobes. The generator fails unless lock stays low there
  and is set within four strobes of the enable. It ends with 600 bits in HOLD of a present signal at
  1 % of the level, below the floor. The generator fails unless the last 300 bits have non-zero
  detector outputs and no correction.
* Closed loop: a second instance runs behind a behavioural NCO that takes ``o_corr`` with each of its
  samples, while the model keeps a K-deep FIFO. On every
  sample of every run the NCO phase and the C0 flags match the closed-loop model exactly. The runs are
  at 20 dB and start from reset in track mode unless stated. Every excursion run uses ``exc_shift`` 12
  and ``exc_thresh`` 0x1B00.

.. list-table::
   :header-rows: 1

   * - run
     - samples
     - loop
     - checked beyond the exact match
   * - phase steps of 30°, 60° and 90° at bits 600, 1,400 and 2,800
     - 14,400
     - B_L·T = 0.02
     - the 30° response follows the linear loop from the design equations to 1.9° RMS after smoothing.
       No flag before the first step, flags after the 60° step, and the 90° step flagged or
       parity-flagged.
   * - the same steps at bits 600, 2,000 and 4,000
     - 20,800
     - B_L·T = 0.005
     - no flag through the 30° step, flags after the 60° step
   * - ramp of 2.5e-6 rad/bit² from bit 500
     - 24,000
     - third order, B_L·T = 0.002
     - phase error settles to 1.3°, R_ext within 10 % of the ramp, and the second-order loop lags by
       9.95° against 10.1° predicted. The ramp is about 130 times the 3 kHz/s requirement at 1 Mbit/s
       and is flagged (about 5,700 samples).
   * - 500 Hz residual at 1 Mbit/s, then 3 kHz/s from bit 2,500
     - 20,000
     - B_L·T = 0.005, ramp path off
     - eight samples of mode 0 at bit 1,500 restart the detector, and no flag after. Peak deviation 3°.
   * - the same
     - 20,000
     - third order, B_L·T = 0.005, ramp path on
     - the same, peak deviation 17°
   * - 1 Mbit/s at 20 dB, 150 bits of pull-in, then a carrier 1.6 kHz high for the first 150 bits
       of track (the channel phase moves by 86°)
     - 16,000
     - pull-in gains (B_L·T = 0.008, ζ = 1) in mode 0, then B_L·T = 0.005 in track
     - the transient is flagged (129 bits before bit 800) and nothing is flagged from bit 800 on.
       The model without the warm-up restart flags 2,585 bits after bit 800.
   * - 1 Mbit/s case at 30 dB: 37° phase error, 2 Hz residual, −3 kHz/s ramp
     - 16,000
     - pull-in gains (B_L·T = 0.008, ζ = 1) and mode 0 for 150 bits, then B_L·T = 0.005 in track
     - no flag anywhere. Peak deviation 34°.
   * - 5 dB, 100 Hz residual at 1 Mbit/s, channel phase 0.3 rad plus 90° so that the loop settles with
       the arms swapped, default lock settings
     - 9,600
     - pull-in at B_L·T = 0.002 and ζ = 1 in mode 0 for 800 bits, then B_L·T = 0.005 in track, gains
       for K_D = 5,430
     - the parity moves (16 flagged bits) and lock holds from bit 263 to the end. The bench fails
       without a parity change or without lock at the end, and the generator fails unless lock is
       declared before bit 400 and held. With the earlier M/4 rule and 32-bit average the model first
       locked at bit 445 and dropped lock later.
   * - HOLD over a 100 µs dropout of noise alone (``flags.present`` low) at 10 Mbit/s, carrier
       unchanged
     - 16,800
     - B_L·T = 0.005, track gains, HOLD from the dropout on
     - every correction from an absent sample is zero with ``coast`` set (4,000 checked by the bench),
       ``coast`` clear outside HOLD, no excursion or
       parity flag, lock at the end, loop frequency within 200 Hz and the phase error within 30° over
       the last 1,200 bits (16 Hz and 2.8°)
   * - the same at 4 Mbit/s with the carrier moving by 5 kHz over the dropout
     - 14,400
     - the same
     - corrections from absent samples zero (1,600), relock in HOLD to 4,987 Hz and 5.1°, lock at the
       end, no excursion flag over the last 1,200 bits (130 bits flagged at the relock). With the loop
       stopped for all of HOLD the model ends unlocked, and without the restart on the return it
       flags 944 bits over the last 1,200.
   * - 10 dB, residuals of 500 Hz, 1 kHz and −1 kHz at 1 Mbit/s, three runs from reset
     - 4,000 each
     - pull-in gains for K_D = 7,240 in mode 0 throughout
     - over the last 400 bits the mean loop frequency is within 150 Hz of the residual and the phase
       error spans less than 60° (no slip). We measured −13, 12 and 27 Hz and 20°, 18° and 21°. With
       the earlier every-sample gains for B_L·T = 0.02 on the 0.30·K_D slope the loop frequency runs
       away (−7.8 kHz on the first run) and the generator stops.

Before the growing shift was added, a copy of the unit that left the frequency term out of w[m]
failed the closed-loop flag check. That copy has not been run since. The model with a fixed τ of 2^12
samples reaches 79° on the 1 Mbit/s run and flags 10,594 of its samples.

``jitter_check.py`` closes the float loop with the per-bit detector on a GMSK signal through the C0
filter, with K = 32, and compares the phase variance with B_L·T/(Eb/N0) (40,000 bits per point):

.. list-table::
   :header-rows: 1

   * - Eb/N0
     - B_L·T = 0.005
     - 0.01
     - 0.02
   * - 5 dB
     - 1.56
     - 1.76
     - 3.09
   * - 7 dB
     - 1.37
     - 1.59
     - 2.58
   * - 10 dB
     - 1.40
     - 1.66
     - 2.71

The per-bit detector stays within twice the bound up to B_L·T = 0.01. At 0.02 the 10.5-bit loop delay
widens the true noise bandwidth beyond the design value and the ratio reaches about 3.

At the top level, ``make top-jitter`` measures the phase variance in track against B_L·T/(Eb/N0) with
B_L·T = 0.005, 60,000 bits per point, at 1, 10 and 90 Mbit/s.

.. list-table:: Results of the last run of ``make top-jitter`` (limit 2)
   :header-rows: 1

   * - Eb/N0
     - 1 Mbit/s
     - 10 Mbit/s
     - 90 Mbit/s
   * - 5 dB
     - 1.88
     - 1.57
     - 1.55
   * - 7 dB
     - 1.70
     - 1.58
     - 1.26
   * - 10 dB
     - 1.87
     - 1.50
     - 1.31

The float loop alone with perfect timing (``jitter_check.py`` above) stays at 1.37 to 1.56, and the
loop delay accounts for a factor of 1.18 of that. Other track gains move the variance and the bound
together, and more damping widens the noise bandwidth slightly, so we keep the track design.

Excess at 1 Mbit/s
^^^^^^^^^^^^^^^^^^

Before the slow gear of the DC tracker was built (front-end section), the 1 Mbit/s points missed the
limit (2.31, 2.16 and 2.44) for two reasons, neither of them in the carrier loop.

- The DC tracker of ``bgm_cond_front`` runs at the 360 MHz input rate, so its high-pass corner is
  fixed in hertz, about 3.5 kHz at the reset value of ``dc_shift`` (14), which ``program.py`` leaves in
  place. At 1 Mbit/s that notch is ten times wider against the bit rate than at 10 Mbit/s, and it takes
  out the centre of the signal spectrum. The loss shows in the bit errors as well as in the phase.
- The phase record is stamped with the ring read index, which moves in steps of four decimated
  samples. At D = 64 a step lasts 0.71 µs, over which the 10 kHz carrier of the jitter cases turns by
  0.045 rad. The stamp alone then adds about 1.7e-4 rad² to the measured variance, which is 0.33 of the
  bound at 10 dB, 0.17 at 7 dB and 0.10 at 5 dB. At 10 Mbit/s a step lasts 89 ns and the effect is
  below 0.05.

The gain design is not the cause. ``program.py`` takes K_D from the signal share of the AGC output, and
the per-bit detector output recovered from the NCO steps in the phase record has the same spread
against that K_D at both rates (0.95, 0.90 and 0.85 rad at 5, 7 and 10 dB). A fit of the detector
output against the phase error gives 0.80 of the design K_D at 1 Mbit/s and 0.87 at 10 Mbit/s, each to
about 20 %, so the loop is not wider at 1 Mbit/s. The float receiver of ``dv/model``, which has no DC
tracker, gives 1.79, 1.44 and 1.42 at 5, 7 and 10 dB at 1 Mbit/s (two seeds of 40,000 bits with the
10 kHz carrier of the jitter cases) and 1.34 at 7 dB at 10 Mbit/s.

We checked the DC tracker by rerunning the 1 Mbit/s cases of the jitter set on the bench with
``DC_CFG`` written ahead of the other registers, first cut to 24 ms and then at full length. The
same stimulus was used in every run.

.. list-table:: 1 Mbit/s cases cut to 24 ms, ratio to the bound (limit 2) and bit error rate
   :header-rows: 1

   * - Eb/N0
     - ``dc_shift`` 14
     - ``dc_shift`` 15
     - ``dc_bypass``
   * - 5 dB
     - 2.91, 1.5e-2
     - 1.74, 1.3e-2
     - not run
   * - 7 dB
     - not run
     - not run
     - 1.55, 1.6e-3
   * - 10 dB
     - 2.18, 3.9e-4
     - 1.97, 2.4e-4
     - 1.74, 9.7e-5

The 5 dB run at ``dc_shift`` 14 fell back from PULLIN to ESTIMATE once and entered TRACK 0.8 ms later
than the others, so its measured stretch begins while the loop settles (6.9 times the bound over its
first 10,000 samples).

At full length with ``dc_bypass`` set, the judge of ``targets.py`` gives the 1 Mbit/s points within the
limit, and the bit error rates match those of the 10 Mbit/s run.

.. list-table:: 1 Mbit/s cases at full length with ``dc_bypass``, against the last ``make top-jitter``
   :header-rows: 1

   * - Eb/N0
     - ratio, ``dc_shift`` 14
     - ratio, ``dc_bypass``
     - BER, ``dc_shift`` 14
     - BER, ``dc_bypass``
   * - 5 dB
     - 2.31
     - 1.90
     - 1.4e-2
     - 8.7e-3
   * - 7 dB
     - 2.16
     - 1.64
     - 4.0e-3
     - 1.8e-3
   * - 10 dB
     - 2.44
     - 1.83
     - 2.9e-4
     - 0 in 58,080 bits

With the index stamp replaced by a straight-line fit, the bypassed runs give 1.80, 1.48 and 1.50,
against 1.55, 1.54 and 1.46 at 10 Mbit/s.

Note that ``dc_shift`` 15 is the slowest setting and only halves the excess. The tracker needs a time
constant that scales with D (for example by stepping it once per decimated sample), and the phase
record needs the sample position of each NCO phase rather than the ring read index. Neither change has
been made.

Not run yet: the every-sample detector in closed loop against the bound, the pull-in range beyond
1 kHz, a loop slip at low signal-to-noise ratio, and a gate-level check.
