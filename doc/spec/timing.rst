Symbol timing
~~~~~~~~~~~~~

The timing unit resamples the ring output (4 to 8 samples per bit) to exactly four samples per bit with
a cubic Farrow interpolator, and marks every fourth output as the on-time bit instant
(``flags.strobe``). Its loop reads the C0 filter output of the carrier unit and moves the output
instants until the strobe lands on the C0 peak. Everything after the Farrow (NCO, C0 filter, both
loops) therefore runs in one sample domain, and the loop gains depend only on B_L·T.

The unit is ``bgm_timing``. It contains the resampler control (``bgm_farrow``), the interpolator
(``bgm_farrow_interp``), the two error detectors (``bgm_ted``), the primed error FIFO
(``bgm_timing_fifo``, also used by the NCO), the loop gains (``bgm_timing_loop``) and the lock detector
(``bgm_timing_lock``).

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
   * - ``i_rd_count``, ``i_rd_smp0``, ``i_rd_smp1``
     - in
     - 0 to 2 ring samples presented this clock, ``i_rd_smp0`` the older
   * - ``o_rd_take``
     - out
     - samples consumed this clock, never more than ``i_rd_count``. Combinational from
       ``i_rd_count`` and the two presented samples' flags.
   * - ``o_valid``, ``o_smp``
     - out
     - resampled stream, four samples per bit, at most one per clock
   * - ``i_c0_valid``, ``i_c0``
     - in
     - C0 filter output of the carrier unit, one per ``o_smp`` sample, with the strobe flag of the
       sample at its centre tap
   * - ``i_gear``
     - in
     - 0: square-law detector and pull-in gains. 1: track gear, in which the loop moves to the
       active-arm detector and track gains (see Error detectors). The controller sets it in
       VERIFY, TRACK and HOLD, and in PULLIN and REACQUIRE while carrier lock holds.
   * - ``i_freeze``
     - in
     - integrator held (IDLE, PRESENCE, ESTIMATE and HOLD), except on samples with signal in HOLD
   * - ``i_hold``
     - in
     - controller in HOLD (see Hold). It is only high with ``i_freeze``.
   * - ``i_replay_hold``
     - in
     - integrator held and lock level kept, while a replay is before the presence decision point
   * - ``i_rate_reset``
     - in
     - integrator set to zero, so the rate returns to FARROW_RATIO (pulse with each estimate load)
   * - ``o_lock``
     - out
     - timing lock level, set only while the loop runs on the active-arm detector and ``i_gear`` is
       high. The controller keeps ``i_gear`` low in IDLE, PRESENCE and ESTIMATE, so
       ``STATUS.TIM_LOCK`` reads 0 in every state before PULLIN.
   * - ``o_rate``
     - out
     - FARROW_RATIO plus the loop integrator, UQ2.30 input samples per output sample
   * - ``o_lead``
     - out
     - ``bgm_lead_t``, the outputs by which the last delivery pass started into the settle-pass
       timing (0 to 7, see Rewind), for the NCO. Set at the delivery restart and held until the next one.
   * - ``o_epoch``
     - out
     - one-clock pulse when an epoch sample has loaded a new configuration

``i_clear`` empties the history, the interpolator and detector pipelines, the error FIFO (which is
primed again with K − 4 zeros) and the gain pipeline, zeroes the integrator and drops lock. It keeps the configuration. After
reset or ``i_clear`` the first output is placed on the fifth sample taken.

Resampler
^^^^^^^^^

The output instant is tracked as a base sample index b and a fraction mu, in units of input samples
with 30 fraction bits. After each output mu advances by the step

   step = rate + p,   rate = FARROW_RATIO + ν

where p is the proportional correction popped for this output and ν the loop integrator. The
interpolated value at b + mu uses the four samples around the interval that contains the instant, so
the fraction always lies in [0, 1). With x(−1) to x(2) those samples and f that fraction (16 bits):

   y = x0 + f·(c1 + f·(c2 + f·c3))

   6·c1 = −2·x(−1) − 3·x0 + 6·x1 − x2,   6·c2 = 3·x(−1) − 6·x0 + 3·x1,   6·c3 = −x(−1) + 3·x0 − 3·x1 + x2

which is cubic Lagrange interpolation. ``o_smp`` carries 8·y, rounded and saturated to 16 bits.

Base index and intake rules:

- mu may lie anywhere in [−0.5, 1.5). After each output the base moves by round(rate) samples, plus
  one if mu would reach 1.5, minus one if it would fall below −0.5. This is a window of one sample of
  hysteresis: jitter of the step near a sample boundary leaves the base pattern unchanged, and the base
  only slips after mu has drifted a whole sample.
- The unit takes up to two samples per clock, as many as the next output still needs. A clock with
  an output instant and no new sample needed (base advance 0) takes nothing. That is the read stall.
- It never takes ``i_rd_smp1`` in the same clock when that sample carries ``flags.rewind`` or
  ``flags.epoch``.
- At most one output per clock. At ratio 1.0 with one ring sample per clock it makes one output per
  clock and the ring backlog stays constant. At ratio 2.0 with two samples presented per clock it also
  makes one output per clock.

Output flags: ``ovr``, ``gap``, ``lowq``, ``parity`` and ``excursion`` are ORed over the four taps,
``dlv``, ``notrack`` and ``settle`` come from the tap nearest to the instant, ``arm`` is zero. ``strobe``
is set on every fourth output. ``rewind`` is set on the first output after a rewind sample. ``epoch``
is set on the first output made after an epoch sample was taken, exactly once per epoch.

Loop corrections
^^^^^^^^^^^^^^^^

Every C0 sample pushes one 19-bit entry into a FIFO: the detector error e (16 bits), the strobe flag,
the detector in use (``i_gear`` when the sample reached the detector) and a hold flag (``i_freeze``,
``i_replay_hold`` or ``flags.settle``, with the exception for HOLD given under Hold). Every output
pops one entry. The gains are applied after the FIFO in a pipeline of
four stages, which moves only when an output is made, so the FIFO is primed with K − 4 zero entries
for a total delay of K = TIM_LOOP_DELAY = 64 outputs at any output spacing. The correction from C0
sample n is used when output n + K is made. Its proportional part p moves output n + K + 1 and its
integral part is added to ν from output n + K + 2 on. Both are zero except on strobe samples.

.. list-table::
   :header-rows: 1

   * - field
     - value
     - unit
   * - p
     - −e·Kp_mant·ratio·2^(16 − Kp_shift), limited to ±2^29
     - 2^-30 input sample
   * - Δν
     - −e·Ki_mant·ratio·2^(16 − Ki_shift), zero when the entry's hold flag is set
     - 2^-38 input sample per output sample

e is the detector output and ratio is the top 16 bits of FARROW_RATIO (UQ2.14). Scaling by the ratio
makes the gains count in output samples:

   Kp = Kp_mant·2^−(14 + Kp_shift) output samples per LSB of e

   Ki = Ki_mant·2^−(22 + Ki_shift) output samples per output sample per LSB of e

An entry takes the pull-in or the track gains by its own detector flag, so each error is scaled by
the gains designed for its detector. The first stage selects the gains and multiplies e by the
ratio, the second multiplies that product by each mantissa, the third shifts, and the fourth negates
and limits. The gains and the ratio are those held when the entry leaves the FIFO, four outputs
before it is used.

``i_rate_reset`` zeroes ν at the next clock edge, and corrections used after that still add to it.
The controller pulses it on entry to PULLIN, after the integrator has been held, so every entry then
in flight carries the hold flag.

The unit also zeroes ν itself at the handover to the track detector, in the clock in which the
first entry made by the active-arm detector leaves the FIFO after one made by the square-law
detector. At 5 dB the pull-in integrator carries the pattern noise of the square-law detector. In
``make top-acq`` the strobe ran 455 to 585 ppm off the bit rate in VERIFY in three seeds, far
more than the rate offsets of the signal, and the track loop at B_L·T = 0.001 needs about a
thousand bits to remove such an offset while the strobe leaves the settled band. A real rate
offset is learned again by the track loop. The 200 ppm offset of the unit test leaves the strobe
within about 0.03 bit of its place while it does so. Up to four pull-in entries already in the
gain stages still add to ν after the restart.

The C0 filter is outside the unit, so the loop must have at most K − 4 samples in flight from an
``o_smp`` sample to its push. At one sample per clock that is 8 clocks in this unit (from
``i_c0_valid`` to the push), the NCO latency of 5 and the carrier's C0 latency of 9, 22 in all.

Carrying the error instead of the two 32-bit corrections cuts the FIFO from 64 × 64 to 64 × 19 bits.

Error detectors
^^^^^^^^^^^^^^^

``bgm_ted`` runs two detectors on every C0 sample and passes on the error of the one selected by
the unit with that sample. The square-law detector serves pull-in, before the carrier is locked.
The active-arm detector serves the loop from the handover on, and through VERIFY, TRACK and HOLD.
Both keep their histories and the square-law average running whichever is selected, and both have
their zero at the C0 peak (in the NumPy replica of the unit test the two zeros agree within
0.0001 bit), so a change of detector does not step the fraction. The integrator restarts at the
handover (see Loop corrections).

The handover takes place in the first clock in which ``i_gear`` is high and the lock detector
holds lock, which it has then judged on the square-law loop. The lock detector is cleared in the
next clock, and the unit stays on the active-arm detector until ``i_gear`` falls. ``o_lock`` is the
lock level of the detector while the unit runs on the active-arm detector and low otherwise, so
timing lock is set only by a full window judged on that detector. The square-law loop at 5 dB
wanders by up to 0.2 bit within a window, so a window mean that passes the phase test says little
about the strobe at its end. In ``make top-acq`` seeds 7 and 13 set lock on that loop at −0.278
and −0.155 bit. Its verdict is still needed before the handover. The track loop is slow, and a
handover at the first carrier lock let it start 0.49 bit off in ``make top-doppler_1m``, where the
strobe had rested at the half-bit point through ESTIMATE, and VERIFY then came 979 µs after the
start of PULLIN.

Both the window that starts the handover and the fresh window are half windows (see First lock),
so the handover costs 128 bits (128 µs at 1 Mbps) before timing lock. Even so, a pull-in that
starts near the half-bit point cannot afford to wait for the square-law loop to leave it (see
Hang-up escape).

The three products of a bit (the active-arm term and the two parts of the square-law term) are made
by one multiplier one, three and four clocks after the strobe sample enters. Strobes are at least
four clocks apart, so the products never meet. The errors of other samples are not defined.

Hang-up escape
""""""""""""""

The square-law detector has an unstable zero half a bit from the C0 peak. A loop that starts there
sees an error that averages to almost nothing and leaves only by noise. In ``make top-doppler_1m``
the strobe rested at that point through ESTIMATE, and the loop needed about 600 µs of PULLIN to
leave it, after which the square-law window and the fresh active-arm window did not fit in the 1 ms
of ``TO_PULLIN``. The unit therefore checks where the strobe sits while the loop runs on the
square-law detector and moves it when it is nearer the half-bit point than the peak.

The half-bit-rate line of r changes sign from bit to bit at the C0 peak and passes through zero at
mid-bit. Two coherent sums are formed over eight bits, one of the strobe samples and one of the
mid-bit samples, each with the sign (−1)^k of bit k:

   S_on = Σ (−1)^k·r[n_k],   S_off = Σ (−1)^k·r[n_k − 2]

Eight such pairs form a block of 64 bits, summed as abs(Re S) + abs(Im S). The carrier phase is
the same for both sums, so the test needs no carrier lock. On the C0 output of the unit test's
NumPy replica the ratio of the mid-bit block sum to the strobe block sum is 0.62 at the stable zero,
1.0 a quarter bit from it and 1.67 at the unstable zero. A block whose mid-bit sum exceeds 1.25
times its strobe sum starts a jump towards the bit centre.

With τ the strobe error in bits, S_on goes as cos(πτ) and S_off as sin(πτ), with the same phase, so
Re{S_off·conj(S_on)} has the sign of τ. The unit sums it over the block, on the line sums cut to
their top 12 bits, and moves the strobe earlier when the sum is positive and later otherwise. A
block over the ratio has its strobe at least 0.29 bit off. Where the mid-bit sum also exceeds
twice the strobe sum (0.35 bit or more) the jump is 7/16 bit (1.75·FARROW_RATIO input samples),
otherwise 5/16 bit (1.25·FARROW_RATIO), which leaves the strobe within about 0.09 bit of the
centre. The jump used to be half a bit, always earlier. From 0.3 bit off that left the strobe
0.2 bit off on the other side, and in ``top-acq_pullin_1m`` the pull-in loop then needed three
more half windows (384 µs) to pass the phase test. The jump is added to the correction p of
successive outputs in steps of 2^27 (an eighth of an input sample), within the ±2^29 limit of p,
so that the Farrow never takes more than three samples for one output. The loop integrator is not
changed.

The check runs only while the loop uses the square-law detector, ``i_freeze`` and
``i_replay_hold`` are low, the lock detector does not hold lock and no jump is in progress.
Otherwise its sums are cleared.
The lock detector is cleared in the clock of the last jump step, so its next window is judged on
the new strobe position.

A rewind needs the same check on the track loop. The settle pass starts at the Farrow phase that
the reader's jump leaves, which bears no relation to the bits at the target, and at 1 Mbps only
``SETTLE_LEN`` (about 100 bits) of it follows the presence decision point. The track loop needs
about 600 bits to leave the half-bit point. In ``top-clean_1m`` the delivery pass started 0.43 bit
off, timing lock fell on the first window after the decision point and returned 512 bits later,
and frames 1 and 2 came out flagged NOTRACK. So each time ``i_replay_hold`` falls, the unit arms a
replay check, which judges blocks on the pass then read whatever the detector and lock level.
Because the replay check can act on a locked loop, its jump needs two blocks in a row over the
ratio, and the check ends with the second block, with the first one under it, or with the last
sample of a settle pass. A jump in the settle pass is part of its net correction, so the delivery
pass starts from the corrected strobe, and its own check then finds the strobe centred. The check
needs two blocks (128 bits) after the hold. In ``top-acq_pullin_1m`` the settle pass ended about
40 bits after its hold and started 0.38 bit off, mostly on noise before the onset, so the delivery
pass started 0.25 bit off and the marker of frame 1, 31 bits after the onset and still under the
hold, was missed. A replay jump leaves the lock detector as it is, and the window that spans it is
judged as usual. In ``top-clean_1m`` that window still failed the phase test, so lock returned one
window later and frame 1 came out flagged NOTRACK, while frames 2 to 4 were good. A mark at the
oldest sample has no replay hold and gets no replay check.

.. list-table:: Block ratio over 64 bits, NumPy replica of the C0 output at 5.6 samples per bit
   :header-rows: 1

   * - Eb/N0
     - strobe error (bit)
     - one block over 1.25
     - two blocks in a row over 1.25
   * - 5 dB
     - 0
     - 1.0 %
     - below 0.2 %
   * - 5 dB
     - 0.5
     - 49 %
     - 24 %
   * - 10 dB
     - 0.5
     - 76 %
     - 58 %
   * - 30 dB
     - 0
     - 0
     - 0
   * - 30 dB
     - 0.5
     - 95 %
     - 90 %

At 5 dB one block over the ratio is too common at a centred strobe for a locked loop, and the
half-bit point is caught in only a quarter of the checks. The replay check therefore helps mostly
at 10 dB and above. A delivery pass that starts 0.25 to 0.4 bit off is seldom moved and is left to
the track loop, which at B_L·T = 0.001 needs several hundred bits to remove it.

Square-law detector
"""""""""""""""""""

This detector must work before carrier lock. A Gardner detector on the complex C0 output, with or
without derotation by j^k per bit, has a flat S-curve for GMSK: the I and Q arms alternate every bit and
their terms cancel. The squared signal does carry the bit timing. Squaring GMSK produces a line at
half the bit rate around twice the carrier, which the square loop of "Carrier Recovery and Timing
Synchronization of GMSK Signals for Space Communications" (section 2.1) uses for clock recovery, and
the delay-line multiplier of "Design of a Fully Digital GMSK Demodulator for Telemetry Space Link"
(section 2.6) raises the same component with its nonlinearity. We therefore apply the Gardner detector
to the squared C0 output r = y²:

   r[n] = (y[n]² ) / 2^15  (I² − Q² and 2·I·Q, saturated to 16 bits)

   g[k] = Re{ conj(r[n − 2])·(r[n] − r[n − 4]) } / 2^8,   n the strobe sample of bit k

   e[k] = (g[k] + g[k − 1] + … + g[k − 7]) / 8

At the strobe, r alternates in sign from bit to bit and the mid-bit sample r[n − 2] passes through zero,
so g has a zero with positive slope at the C0 peak (e > 0 when the strobe is late). The carrier phase
θ multiplies every r by exp(2jθ) and cancels in g, so the detector needs neither carrier phase nor the
sense of the GMSK phase rotation. It has strong pattern noise, about 6.7 bits of equivalent timing
error per bit, but the noise is differenced (its spectrum is zero at DC), so an average over eight bits
removes most of it at a cost of 3.5 bits of delay. The history and the average restart at every rewind
sample.

A term g[k] is set to zero when any of r[n], r[n − 2] and r[n − 4] comes from a C0 sample flagged
``ovr`` or has abs(Re r) + abs(Im r) ≥ 2^14. A clean signal at the AGC target keeps abs(Re r) + abs(Im r) below
6,600, so the limit is reached only at about twice the normal C0 peak. The AGC overshoots by up to four
times for a few microseconds at a signal onset, and because g grows with the fourth power of the level,
a handful of such terms would drive the average to full scale in one direction and kick the rate
integrator. The zero terms stay in the average, which only lowers the detector gain for eight bits.

g is kept at its full width of 26 bits through the sum, and only e is saturated to 16 bits. A clean
signal at the AGC target drives g to about ±50,000. Clipping g to 16 bits there cuts a third of
the bits or more, and the clipped average then has the opposite sign, so the loop settles half a bit
off.

The detector gain grows with the square of the C0 output power P = E[abs(y)²] (LSB²):

   K_D ≈ 0.0166·P²/2^38 LSB of e per output sample of timing error

The S-curve is sinusoidal with period one bit. Software must take K_D at the C0 output power of the
receiver, which is set by the AGC target, the Farrow gain of 8 and the C0 taps:

.. list-table:: Detector gain, found from the S-curve of the NumPy replica of this section
   :header-rows: 1

   * - signal
     - P (LSB²)
     - C0 output rms
     - K_D (LSB per output sample)
     - S-curve peak
   * - clean, ``AGC_TARGET`` 512, default C0 taps (the receiver)
     - 1.36e8
     - 11,650 LSB
     - 1,110
     - 700 LSB
   * - unit test signal (ring amplitude 1,400, unit-gain C0 taps)
     - 9.01e7
     - 9,490 LSB
     - 490
     - 312 LSB

With noise, P is the signal part plus the noise power at the Farrow output times 1.226, the white-noise
power gain of the default C0 taps.

Active-arm detector
"""""""""""""""""""

Once the carrier is locked, the bit at strobe n lies on the arm named by ``flags.arm`` (I when set,
Q otherwise), and the same arm carries the bits two bits apart. With x that arm,

   e[k] = x[n − 4]·(x[n] − x[n − 8]) / 2^15,   floored and saturated to 16 bits

which is the Gardner detector on one arm at its symbol rate of half the bit rate, as used for
offset-QPSK. It is positive when the strobe is late, has no pattern noise at the zero on a clean
signal and needs no average. The float model uses the same detector in track.

A term is set to zero when any of the three samples is flagged ``ovr`` or has an arm value of
magnitude 24,576 or more (about twice the clean peak of 11,400 at the AGC target), and when the strobe
sample is flagged ``parity``. A term on the wrong arm has a zero at the mid-bit point with a negative
slope, so the strobes just after a parity change push the timing away. The history restarts at
every rewind sample, and a term needs eight earlier samples after it.

The gain is proportional to the signal power P_s at the C0 output:

   K_D ≈ 0.1416·P_s/2^15 LSB of e per output sample of timing error

With noise, P_s is the C0 output power times the signal share of the AGC output. The S-curve has a
period of two bits.

The slope depends on the carrier phase error φ as cos 2φ: the replica gives 0.94, 0.77, 0.50, 0 and
−0.50 of the full slope at 10°, 20°, 30°, 45° and 60°. The detector therefore holds the timing only
while the carrier is locked. A carrier that is still settling in VERIFY, or a wrong arm parity,
leaves the timing loop with little or no restoring force, while the square-law detector does not
depend on the carrier at all.

.. list-table:: Active-arm detector gain, from the S-curve of the NumPy replica in ``dv/unit/timing/gen.py``
   :header-rows: 1

   * - signal
     - P_s (LSB²)
     - K_D, I arm
     - K_D, Q arm
   * - clean, ``AGC_TARGET`` 512, default C0 taps (the receiver)
     - 1.36e8
     - 599
     - 576
   * - unit test signal (ring amplitude 1,400, unit-gain C0 taps)
     - 9.01e7
     - 398
     - 383

The two arms differ by about 4 % because the precoded data pattern differs. The design uses their
mean.

Loop filter and design
^^^^^^^^^^^^^^^^^^^^^^

Per bit k, with τ the strobe timing error in output samples:

   τ[k+1] = τ[k] − Kp·e[k] − 4·ν[k],   ν[k] = ν[k−1] + Ki·e[k]

since ν acts on all four outputs of a bit. The normalized gains are K_P = Kp·K_D and K_I = 4·Ki·K_D.
Software designs each gear with the bilinear transform of the analog second-order loop, as in
"Carrier Recovery and Timing Synchronization of GMSK Signals for Space Communications" (section
2.2.1), with T the bit period, the update once per bit and K_D the slope of the detector of that gear:

   θ = B_L·T / (ζ + 1/(4ζ)),   D = 1 + 2ζθ + θ²

   K_P = 4ζθ/D,   K_I = 4θ²/D

   Kp = K_P/K_D,   Ki = K_I/(4·K_D)

mant and shift follow from the formats above with mant in 128 to 255. ``dv/model/program.py`` and
``dv/unit/timing/gen.py`` do the sums, and the float model designs its loops the same way from its
own measured slopes.

.. list-table:: Worked examples for the receiver, ζ = 0.707, clean signal
   :header-rows: 1

   * - gear and detector
     - K_D
     - B_L·T
     - K_P
     - K_I
     - Kp mant, shift
     - Ki mant, shift
   * - pull-in, square-law
     - 1,110
     - 0.005
     - 0.01324
     - 8.83e-5
     - 200, 10
     - 171, 11
   * - pull-in, square-law
     - 1,110
     - 0.02
     - 0.0519
     - 1.39e-3
     - 196, 8
     - 167, 7
   * - track, active arm
     - 587
     - 0.001
     - 0.00266
     - 3.55e-6
     - 152, 11
     - 208, 15
   * - track, active arm
     - 587
     - 0.0025
     - 0.00664
     - 2.22e-5
     - 190, 10
     - 162, 12

The receiver programs B_L·T = 0.002 in pull-in and 0.001 in track. The equations leave out the loop
delay: K = 64 samples, the 10-sample group delay of C0 and, in pull-in, the 3.5-bit average, about 22
bits in all. K is longer than the carrier loop's 32 samples because at one sample per clock the path
through the NCO, the C0 filter and the detector takes more than 32 clocks. At B_L·T = 0.005 the delay
costs about 17° of phase margin. With a 32-sample delay the loop at 0.02 already lost about 43° and
showed 0.15 to 0.2 bit rms from pattern noise alone, so we keep the timing bandwidth at or below 0.01
in both gears.

Lock detector
^^^^^^^^^^^^^

Over a window of 2^window bits the detector sums the squared samples turned to the two lines at ±1/(2T):

   U = Σ r[n]·exp(−jπn/4),   L = Σ r[n]·exp(+jπn/4)

with n counted from a strobe (n ≡ 0 mod 4 at every strobe, the top bit toggling with each bit). The
carrier phase cancels in U·conj(L), whose angle is 2π times the strobe error in bits. At the end of a
window

   m = 256·Re{U·conj(L)} / ((abs(U)² + abs(L)²)/2)

is the cosine of that angle, scaled to the 8-bit thresholds. On its own it cannot tell a line from
noise, because it ignores the size of the lines: on noise alone m is spread over its whole range.
The detector therefore also sums A = Σ abs(r[n]) over the window (abs(r) = abs(y)²/2^15, supplied by
``bgm_ted``) and forms the line strength

   λ = N·((abs(U)² + abs(L)²)/2) / A²

with N = 4·2^window samples. On noise λ does not depend on the window. The share of the lines in a
signal's squared power is fixed, so on a signal λ grows in proportion to N. The decision at the end of
each window is:

- Unlocked, lock is set when m ≥ on and λ > 6.
- Locked, lock is dropped when m < off, or when λ ≤ 3 in this window and in the window before it.

A sample flagged ``ovr`` or with abs(Re r) + abs(Im r) ≥ 2^14 enters U, L and A as zero. The AGC
overshoot after an onset reaches up to about 30 bits past the presence decision point at 1 Mbps
(``make top-margins``, loop_late_onset_1m), so the first window of a settle pass starts on it, and
its clipped squares, ten times the normal level, would set the phase of the lines. A window that
is all zeros counts as weak, so a long overdriven stretch drops lock after two windows as a dropout
does.

The levels are the parameters ``STRENGTH_ON`` (6) and ``STRENGTH_HOLD`` (3). The sums are shifted down
by window + 2 bits before the products, and the strength tests are made as
(abs(U)² + abs(L)²) > 2·STRENGTH_ON·A²/N and (abs(U)² + abs(L)²) ≤ 2·STRENGTH_HOLD·A²/N on the reduced
sums. The RTL squares S = U + L and D = U − L of the reduced sums, since
abs(S)² + abs(D)² = 2·(abs(U)² + abs(L)²) and abs(S)² − abs(D)² = 4·Re{U·conj(L)} hold exactly,
and it forms only the phase level of the test that the current lock state makes. A window of zeros
passes the phase test, which is why the set level is strict and the hold level is not: such a window
never sets lock and counts as weak.

One weak window is let through because a dropout fails the strength test while the lines keep their
phase. The noise of the dropout adds to A, while U and L keep the lines of the rest of the window.
With a drop on the first window at or below 3, a 100 µs dropout at 1 Mbps dropped timing lock, the
next window that could set it ended after ``TO_HOLD``, and HOLD went to REACQUIRE. Two weak windows in
a row need a dropout that takes a large share of the signal out of both. A 100 µs dropout at 1 Mbps
is 39 % of one window. The window that holds most of it can fall to λ ≤ 3, as above, while the other
holds at most half of it and keeps at least 80 % of its signal, which puts λ near 9.5·0.8² = 6 at
5 dB. No top-level case at 1 Mbps has been run for it. On noise alone a window keeps lock with probability 0.25 after
a strong window and 0.026 after a weak one. The memory of the last window is dropped by
a reset, a clear and a hold. The lock of the controller also needs carrier lock.

A clean signal at the correct timing gives m = 250 and, at window 8, λ = 14.7. A strobe a quarter bit
off gives m = 0 and half a bit off gives m = −250. We suggest window 8, on 192 and off 128.

The phase test at on = 192 passes when the mean strobe error of the window is within
acos(192/256)/2π = 0.115 bit. The settled band of the timing loop is a strobe error within
±0.125 bit, half a sample at four samples per bit, and timing lock should be set only inside it.
The error is measured from ``probe_tim_index`` and ``probe_tim_frac`` against the model's bit
timing. The detector judges the mean over a window, while the pull-in loop at 5 dB still wanders,
so the error at the instant of lock can lie outside the band. In ``make top-acq`` the error at a
window end moved by up to 0.18 bit from one window to the next in PULLIN. Measured against the strobe
line fitted over the same run's TRACK, seed 8 set lock at +0.098 bit and seed 10 at +0.174 bit, so
the band is not met in every seed. Setting lock only on the second passing window in a row was
tried and did not help: seed 8 then locked at −0.140 bit, and three seeds missed the acquisition
time, so it was taken out.

.. list-table:: Lock statistics of a signal at 5 dB over 256-bit windows, NumPy replica of the C0 output
   :header-rows: 1

   * - samples per bit at the Farrow input
     - λ mean
     - λ below 6
     - λ below 3
     - m below 192
     - m below 128
   * - 4
     - 10.5
     - 1.5 %
     - 0
     - 1.5 %
     - 0
   * - 5.6 (4 Mbps)
     - 9.5
     - 4.6 %
     - 0
     - 2.6 %
     - 0
   * - 8
     - 8.1
     - 19 %
     - 1.0 %
     - 4.1 %
     - 0

The noise at the Farrow output carries the power of the whole decimated band, so its share grows
with the samples per bit at the Farrow input, and at 8 samples per bit one window in five fails to
set lock at 5 dB. The hold on m alone fails in none of these windows, while a hold level of 3 on λ
would drop lock in one window of a hundred at 8 samples per bit.

On noise alone (16,000 windows of 256 bits) λ has mean 1.56 and follows close to a gamma law of shape
2, and m has mean −0.4 and standard deviation 147. The probability that one window sets lock is:

.. list-table:: False set on noise alone, per 256-bit window (``make unit-timing_lock`` prints these and the signal statistics)
   :header-rows: 1

   * - test
     - probability
   * - m ≥ 192 alone (the phase test only)
     - 0.12
   * - λ ≥ 6 (gamma law with mean 1.56)
     - 4.4e-3 (3.9e-3)
   * - m ≥ 192 and λ ≥ 6 (the decision)
     - 5.6e-4

Over 2 ms of noise at 4 Mbps (31 windows) that is a chance of 1.7 % that timing lock is set once.
A false lock of the controller also needs carrier lock in the same window. ``o_lock`` changes ten
clocks after the last strobe of a window enters ``i_c0``.

While ``i_replay_hold`` is high (``i_hold`` of ``bgm_timing_lock``) the sums are set to zero and no
window ends, so ``o_lock`` keeps its level. The first window after the hold starts with the first
sample that enters ``i_c0`` after it.

Every decision judges a full window. After a reset or ``i_clear`` the first window ends at the
2^window-th strobe (2^(window − 1) before the first lock, see First lock). A hold and a change of the window length both empty the sums, restart the count
and drop the memory of the last window without a decision, so the next decision again judges
2^window bits taken after them. Before the restart on a change was added, a count already past a
shorter window never ended it, and lock kept its level until the 16-bit count wrapped.

No input without the two lines can set or hold timing lock:

- Exact zeros give U = L = 0 and A = 0. The window passes the phase test (0 ≥ 0) but is weak and
  never strong.
- A constant r cancels over every two bits, because the rotations of samples n and n + 4 are exact
  negatives of each other in the RTL. The lines are zero while A is not, so the window is weak.
- A constant C0 output gives a constant r, and so does a tone at ``o_c0`` well away from a quarter
  of the bit rate, within the resolution of one window.

On such an input lock falls at the end of the second window that lies wholly inside it, which ends
at most three windows after the input starts to reach ``i_c0``.

First lock
""""""""""

From the time ``i_gear`` rises (or from reset or ``i_clear`` while it is high) until ``o_lock`` is
first set, the detector judges half windows of 2^(window − 1) bits, and sets lock when
m ≥ on and λ > ``STRENGTH_HOLD`` (3). This covers the square-law window that starts the handover and
the first window on the active-arm detector. Once ``o_lock`` is set the window returns to its full
length, which restarts it as a change of the window length does, and the decisions are those
given above. When ``i_gear`` falls the half windows apply again. A HOLD therefore relocks on full
windows. The window register is not changed, and ``TIM_LOCK_CFG.WINDOW`` keeps its lower limit of 8.

On noise, λ has the same law at any window, so a half window sets lock as often as a full window
would at the hold strength. On a signal, λ of a half window is half that of a full one, so a set
level of 3 there asks as much of the lines as 6 does over a full window. ``o_lock`` needs two half
windows in a row to pass, one before and one after the handover, and the second on the
active-arm loop. The active-arm loop is slow and smooth, so 128 bits measure its strobe well enough.

.. list-table:: Half windows of 128 bits, NumPy replica (``make unit-timing_lock`` prints these)
   :header-rows: 1

   * - input
     - half window sets lock
   * - noise alone, one window
     - 1.15e-2
   * - noise alone, two in a row (``o_lock`` set)
     - 1.3e-4
   * - 5 dB, 4 samples per bit at the Farrow input
     - 0.872
   * - 5 dB, 5.6 samples per bit (1 and 4 Mbps)
     - 0.781
   * - 5 dB, 8 samples per bit
     - 0.623

Two passing half windows in a row on noise (1.3e-4 per pair, about 2.6e-4 per 256 bits) are
rarer than one passing full window before this change (5.6e-4 per 256 bits), which was then enough
to start the handover. A false lock of the controller also needs carrier lock. On a signal at
5.6 samples per bit a half window fails one time in five, against one in twenty for a full window,
but it costs half as much, so the expected time to a passing window falls from about 275 to
about 165 bits.

Lock-loss timing
""""""""""""""""

We bound the time from a loss to three events, at the default and documented configuration
(``TIM_LOCK_CFG`` window 8, on 192, off 128, ``CAR_LOCK_CFG`` window 6, on 32, off 16, ``TO_HOLD``
300 µs, detector defaults). Times count from the cycle in which the first sample of the loss reaches
the loops, and a timing window is 256 bits. In live operation that cycle follows the sample's arrival
at ``i_smp`` by the fixed latency of the front end and the ring. While the reader drains a backlog or
is held back by output backpressure, the sample also waits in the ring, up to 182 µs during a drain
(controller section, Lock loss while the reader lags). The events are observed as follows:

- Lock-loss event: ``CNT_LOCK_LOSS`` counts and ``IRQ_STATUS.LOCK_LOSS`` is set, in the same clock as
  ``STATUS.STATE`` goes from TRACK (5) to HOLD (6).
- HOLD entry: the same clock. The controller leaves TRACK one clock after the first of carrier lock
  and ``probe_tim_lock`` falls, except while the reader replays after a rewind, when it waits for
  the live point (controller section).
- First flagged bit: the first delivered bit after the loss whose flags hold ``lowq`` or
  ``notrack`` (the LOWQ or NOTRACK bit of its frame status, and in raw mode of its beat).

The lock-loss event and the HOLD entry are bounded by the timing detector alone, because its
statistics on noise do not depend on the level. The window that holds the start of the loss may keep
lock. Each later window holds noise alone, and lock is still held after n such windows with
probability 0.25, 1.2e-2, 1.8e-3, 1.2e-4, 1.3e-5 and 1.0e-6 for n = 1 to 6 (``make unit-timing_lock``
prints them). The bound takes that window, four windows of noise and one more window for the path
from ``i_smp`` to the detector and its ten clocks of decision, six windows in all. A loss exceeds it
with probability 1.2e-4. Carrier lock, a 64-bit average, usually falls sooner.

.. list-table:: Bounds from a loss of signal (a dropout longer than the bound)
   :header-rows: 1

   * - rate
     - timing window
     - lock-loss event and HOLD entry, at most
     - first flagged bit
   * - 1 Mbps
     - 256 µs
     - 1,536 µs
     - at or before the first bit of the loss
   * - 10 Mbps
     - 25.6 µs
     - 153.6 µs
     - at or before the first bit of the loss
   * - 90 Mbps
     - 2.84 µs
     - 17.1 µs
     - at or before the first bit of the loss

A blanked input, where the down-converter sends exact zeros to ``i_smp``, is a loss of signal, and
the table applies to it. Both detectors fall sooner on it than on noise. The DC tracker leaves at
most its own small estimate at the output, which the AGC raises by at most its top gain and the NCO
turns into a tone, so the C0 output carries no lines and no arm contrast.

- Timing lock falls at the end of the second window wholly inside the blanking, as stated above.
  With one window for the path, the lock-loss event and the HOLD entry come at most four windows
  after the first zero sample (1,024 µs at 1 Mbps, 102.4 µs at 10 Mbps and 11.4 µs at 90 Mbps).
- Carrier lock falls by its level floor when the C0 output is exact zeros, at the latest
  5.55·2^window strobes after they reach ``o_c0`` (355 bits at the default window), and otherwise by
  its contrast once the locked content has left the average (carrier section, Lock detector).
- A blanking shorter than these times need not drop either lock. Its bits are flagged by ``lowq``.
- Once the signal returns, carrier lock comes back as soon as its ratio passes the on level,
  because its count since the clear is kept. Timing lock needs a window that passes both tests,
  so it cannot return before the end of the first window that holds signal.

The first flagged bit comes from the detector's ``lowq``. A dropout is judged low quality within
about 10 bits and the flag reaches 32 bits back (detector section), so the flag starts before the
first wrong bit. It stays while the detector holds its long-term mean, for up to 2^8 bits, and
``notrack`` takes over from the lock-loss event. Where carrier lock holds on noise for longer than that, bits between the two can
go out with neither flag. The six-window bound does not exclude this. It needs carrier lock held on
noise for over 256 bits, which the noise readings of the carrier section (−23 to +21 against an off
level of 16) make rare but possible. On exact zeros the amplitude test keeps firing while the long
mean M/2^s is at least 1, and in the detector's model at 5 dB it flagged the first 2,640 bits of
3,000 bits of zeros without a break (``make unit-detector``), which is longer than the four-window
bound at the default window.

A broken carrier (a frequency step the carrier loop cannot follow) leaves the lines of the squared
signal in place while the step is well below 1/512 of the bit rate, so timing lock can stay. The
carrier detector then decides. Once the phase error turns faster than its 64-bit average follows, the
contrast falls from at most 71/256 of the level by 1/64 per bit and crosses the off level of 16/256
after 64·ln(71/16) = 95 bits. We bound the lock-loss event and the HOLD entry at 128 bits from the
first bit at which the carrier phase error passes 45° (128 µs at 1 Mbps, 12.8 µs at 10 Mbps and
1.42 µs at 90 Mbps), assuming the error keeps turning. The first flagged bit is the first bit read
after that event (``notrack``) unless ``excursion`` or ``parity`` comes sooner. The bits in between
can be wrong and unflagged, since the detector's amplitude test does not see a turning phase. Framed
output still marks their frame, because its status reaches ``FLAG_LAG`` = 256 bits beyond it. These
bounds are derived and were not measured.

Rewind
^^^^^^

The ring sends a settle pass (``flags.settle``, first sample with ``flags.rewind``) and then the
delivery pass from the same mark (first sample with ``flags.rewind``, the sample before it with
``flags.settle``).

- At the settle-pass rewind sample the history restarts, the first output is placed on the fifth sample
  taken plus the current mu, and mu, the rate and the bit counter carry on. The unit records the start
  position and from then on sums, for each output, p + (rate − rate at the start).
- At the delivery-pass rewind sample the history restarts again and the first output is placed at the
  settle-pass start position plus that sum, which is the net timing correction of the settle pass
  (its end position less N·rate for its N outputs). The bit counter is not reset, so strobes never come
  closer than four outputs. Instead the start moves on by k·rate, where k (0 to 3) is the number of
  outputs the counter has moved on modulo 4, and the delivery strobes fall on the settle-pass strobe
  instants.
- The integrator is frozen during the settle pass (the carrier's ``flags.settle`` on the C0 samples),
  so the rate is the live-lock rate. Corrections from samples before the settle pass that are still in
  the FIFO are applied and counted.

The start position is kept with two integer bits more than mu (−32 to +31 input samples). The
settle-pass start, its net correction and three outputs of lead can together pass 8 samples at a
ratio near 2, and a position held as wide as mu wrapped there (row R5 of the design review). A start
later than 23 samples, the most that the restart's sample count holds, is clamped there.

The delivery pass can start at most four input samples earlier than the settle pass did, which puts
its first output on the mark itself. When the first output would lie more than half a sample before
the rewind sample, the start is moved on by four outputs (4·rate input samples, one bit), so the
delivery strobes stay on the settle-pass instants and the pass begins with the first bit after the
mark. A start that is still too early after the move (a settle pass that slid back by more than a bit
and four samples) is clamped at the mark, where mu lies below its window and ``a_mu_window`` fires.

Such a slide was seen in ``top-drain_farrow_window_25m`` (25 Mbps, ratio 1.8). Carrier lock fell
within 460 clocks of the start of the settle pass and stayed low for about 4,400 clocks. The
active-arm slope goes as cos 2φ (see Error detectors), so the loop had little or no restoring force
there. The strobe started 0.13 bit early and
moved 0.83 bit further the same way, through the half-bit point, before it settled on the next bit.
The net correction was −6.01 samples, which put the first delivery output 2.28 samples before the
rewind sample. The clamp that was used before kept that instant with mu at −2.28, outside its window,
and stopped the run on ``a_mu_window``. The move puts the first output 4.92 samples after the rewind
sample, with mu at −0.08.

The unit reports the lead on ``o_lead``, k when the start was kept and k + 4 after a move, and the NCO
adds the increments of that many settle samples to its restart phase (NCO section, Rewind). Before the
move was counted there, the NCO phase started four increments of its frequency word short of the
settle-pass phase at that instant (1.0° in the 25 Mbps case, 72° at 1 Mbps with a 200 kHz
residual). The top-level runs at low rates have not produced a move, so the path from ``o_lead`` to
the NCO after a move is checked only by the two unit benches.

Hold
^^^^

In HOLD (``i_hold`` high) the unit acts on the ``present`` flag of each C0 sample, which the ring
sets where the signal was present and which travels with the sample like the other flags:

- On a sample without signal the entry is pushed as a plain sample (strobe flag clear), so it moves
  neither the position nor the integrator, and the Farrow coasts on its rate. The lock detector
  treats the sample as held (``i_hold`` of ``bgm_timing_lock``): the window restarts, no decision is
  made and ``o_lock`` keeps its level.
- On a sample with signal the hold flag is clear, and the loop runs from where it is with the
  detector and gains of its gear (the active-arm detector and track gains after a TRACK). The lock
  detector judges full windows as in TRACK.

So the timing relocks in HOLD after a dropout. The first decision after a stretch without signal
judges a full window of samples with signal. The hang-up escape stays off in HOLD. In IDLE,
PRESENCE and ESTIMATE ``i_freeze`` holds the integrator whatever the flag.

Configuration
^^^^^^^^^^^^^

The unit keeps ``farrow_ratio``, the four timing gains and ``tim_lock``. The copy is loaded during reset,
on ``i_cfg_load`` and when a sample with ``flags.epoch`` is taken. A new ratio applies to steps
computed from the next clock on.

A load that changes the ratio keeps the relative rate correction ν/ratio, which is what the loop
learned about the signal (code Doppler and clock error in ppm). A second integrator sums the same
integral corrections formed at a ratio of 1.0 (the Δν formula with ratio = 2^14), and three clocks
after the load ν is set to that relative rate times the new ratio:

   ν ← sat24(ν_rel / 2^8) · ratio16 / 2^6

with ratio16 the top 16 bits of the new FARROW_RATIO and sat24 a saturation to 24 bits (±0.78 % of
the ratio). Integral corrections made during those three clocks are dropped. A load that keeps the
ratio leaves ν alone, and ``i_rate_reset`` and the handover zero both integrators. After a rate change
committed in TRACK or in HOLD, the loop therefore starts REACQUIRE at the learned rate offset. Kept in
input samples instead, the offset would be wrong by the ratio of the two Farrow ratios.

Latency
^^^^^^^

.. list-table::
   :header-rows: 1

   * - path
     - clocks
   * - output instant (samples taken) to ``o_valid``
     - 9
   * - ``i_c0_valid`` to error push
     - 8
   * - error FIFO pop to use by the Farrow
     - 4 outputs
   * - end of lock window at ``i_c0`` to ``o_lock``
     - 10
   * - epoch sample taken to ``o_epoch``
     - 1

Verification
^^^^^^^^^^^^

``make unit-timing`` runs ``dv/unit/timing``. ``gen.py`` builds the stimulus and the expected values
with NumPy and SciPy: a band-limited complex test signal with cubic Lagrange outputs at the exact
positions, and a precoded GMSK signal (BT = 0.25, Laurent C0 filter, carrier phase 0.9 rad) at
4.6 samples per bit with a 200 ppm rate error. The bench models the ring (all presented, one per clock,
or a pattern with gaps) and the C0 filter, and closes the loop through the unit. Its C0 model stands in
for the locked carrier unit from sample 3,000 on: it removes the carrier phase and sets ``flags.arm``
from the true bit index of each strobe. The loop pulls in on the square-law detector, and the track
gear is set at sample 6,000. The unit then moves to the active-arm detector and its gains, and the
rate must be back at FARROW_RATIO 24 strobes later, after the first active-arm entry has passed the
loop delay. The loop also runs with the ring at the AGC
target and the default C0 taps, the level of the full receiver. A square-law detector that clips g to
16 bits settles half a bit off in that run. In the same run 1,000 input samples carry ``ovr`` and a
later stretch is played 2.5 times louder, and a detector without either rule moves the rate there and
fails. The bench's C0 model saturates to 16 bits like the filter.

Five more loop runs use the track bandwidth of the receiver (B_L·T = 0.001) and drive
``i_replay_hold`` over the first 1,000 reads of both passes, with zeros up to 100 reads before its
end, as before an onset. In four of them the settle pass is only 8 reads longer than the hold, so
the delivery pass starts where the settle pass started. The bench requires an escape jump on the
pass that starts beyond 0.4 bit off and none within 0.2 bit of the centre, and every jump must
leave the strobe within 0.15 bit of the centre twelve strobes after it starts. In the fifth the
settle pass runs 800 reads past its hold. It must jump once in the settle pass, and the delivery
strobes over the 200 reads after the hold must lie within 0.1 bit of the centre on average.

A last loop run covers HOLD and a rate change. After the handover the unit is put in HOLD with
signal present for 2,000 reads, where the loop must keep correcting and the rate must move. Then
5,000 reads are flagged without signal, the last 4,500 of them zeros (more than three lock
windows). From 150 reads into that stretch every output must come with zero corrections, the rate
must not move, consecutive strobes must lie exactly four steps of the rate apart, and ``o_lock``
must keep its level. A detector that ran on the zeros would drop lock within three windows. With
signal back in HOLD the loop must correct again, and the mean strobe error 1,000 reads after the
stretch must stay within 0.06 bit with lock still set. Last, HOLD is left with the integrator held,
and an epoch loads a ratio 1.25 times larger. The rate offset relative to the ratio must be the
same before and after within 1e-7. Kept in input samples, it would change by a fifth (4e-5). Copies
of the RTL without the coasting, without the lock hold on samples without signal, with the loop
held on samples with signal, without the rescale, and with the replay check ended at once in a
settle pass each made the bench fail. So did a copy that takes overdriven samples into the lock window, on a
settle pass whose first 37 bits after the hold run at four times the receiver level and saturate
the C0 output.

Three further checks stand apart from the loop:

- A second ``bgm_ted`` in track takes derotated C0 samples of the replica at timing offsets of −0.1, 0
  and +0.1 bit, with gaps, seven samples flagged ``ovr``, ten strobes flagged ``parity`` and a rewind
  in each offset. Every term must equal the NumPy replica bit for bit, and the slope at each arm, from
  the mean terms at ±0.1 bit without the zeroed ones, must be positive and within 5 % of the float
  replica.
- At every output the bench forms the correction of the gains formula above from the entry pushed K
  entries earlier, with the gains held when the entry leaves the FIFO, and requires the unit's step
  and rate to match exactly. A FIFO primed one entry long fails at the first nonzero correction.
- A second ``bgm_farrow_control`` at ratio 1.8 runs eight rewinds (settle passes of 600 to 607
  samples) for each of three slides, 0, 64 and 88 corrections of −1/8 sample, so the start lies
  before the mark for some counter leads and after it for others. The bench measures every output
  instant from the samples taken and mu. Settle outputs must lie rate + p apart, the first delivery
  output must lie at the start of the rule above (moved on by 4·rate when it is more than half a
  sample before the rewind sample), every delivery strobe must lie a whole number of bits from the
  last settle strobe, and every delivery mu must lie in its window. ``o_lead`` must be the counter
  lead, plus 4 after a move, and every lead from 0 to 7 must occur. The RTL before the move fails on
  the first start before the mark, and an ``o_lead`` without the 4 fails at the first move.

.. list-table:: Results of the last run
   :header-rows: 1

   * - check
     - limit
     - result
   * - active-arm terms equal to the replica
     - all
     - 1,770 of 1,770
   * - active-arm slope, I and Q arm, against the float replica (391.6 and 376.5 LSB per output sample)
     - 5 %
     - 388.9 and 372.9 (−0.7 % and −1.0 %)
   * - corrections equal to the formula with a delay of K outputs
     - all
     - 168,535 of 168,535, 37,953 of them nonzero
   * - interpolation error, ratios 1.0, 1.37, 2.0, 0.93
     - 3 LSB
     - 1.03 LSB worst
   * - outputs per clock at ratios 1.0 (one input per clock), 2.0 and 0.93
     - 1
     - 1499 in 1500 clocks
   * - ring backlog at ratio 1.0, one input per clock
     - 4
     - 1
   * - read stalls at ratio 0.93
     - at least one
     - 176
   * - epoch pulses and epoch outputs per epoch
     - 1
     - 1 and 1
   * - detector switch: change of the mean strobe error (300 bits before, 300 bits from 100 bits
       after), while the track loop learns the 200 ppm again
     - 0.05 bit
     - 0.021 bit (0.0043 to −0.0166)
   * - rate before the switch, relative to FARROW_RATIO
     - at least 1e-4
     - 1.83e-4 to 1.85e-4
   * - rate 24 strobes after the switch, relative to FARROW_RATIO
     - 5e-5
     - 2.8e-5 worst
   * - closed loop from a 0.25-bit start error, in track: mean and rms strobe error
     - 0.04 and 0.06 bit
     - −0.0026 and 0.0043 bit worst of four runs
   * - the same at the AGC target through the default C0 taps
     - 0.04 and 0.06 bit
     - −0.0012 and 0.0044 bit
   * - relative rate error after 3,500 bits
     - 3e-4
     - −4.7e-6 worst
   * - timing lock at the end of the first segment
     - set
     - set
   * - rate while ``i_freeze`` is held
     - unchanged
     - unchanged
   * - rate while 750 input samples flagged ``ovr`` pass (AGC-target run)
     - unchanged
     - unchanged
   * - rate change over 500 input samples at 2.5 times the AGC target, unflagged
     - 2^18 LSB
     - 35,338 LSB
   * - rate after an ``i_rate_reset`` pulse
     - FARROW_RATIO
     - FARROW_RATIO
   * - HOLD with signal present: outputs corrected, of all
     - at least 100
     - 331 of 1,391, rate moved by 6,524 LSB
   * - HOLD without signal: outputs corrected, strobe spacing against four steps, lock changes
     - 0, 1e-6 sample, 0
     - 0 of 4,173, 0, 0
   * - HOLD with signal back: outputs corrected, mean strobe error, lock
     - at least 100, 0.06 bit, set
     - 507 of 2,217, −0.0016 bit, set
   * - rate offset relative to the ratio across an epoch from ratio 1.15 to 1.4375
     - 1e-7
     - 1.988e-4 before and after
   * - delivery pass after settle passes starting 0.04 to 0.48 bit off, all four counter leads:
       mean of the first 40 strobe errors
     - 0.06 bit
     - 0.015 bit worst
   * - delivery starts before and after the mark, ratio 1.8: first delivery output against the
       rule, delivery strobes on the settle strobe grid, ``o_lead``
     - 1e-6 sample, lead exact
     - 12 moved on by a bit (first outputs at −6.8 to −1.4 before the move), 12 kept (−0.2 to
       9.6), all exact, leads 0 to 7 each reported
   * - replay check: both passes under a replay hold of 1,000 reads (zeros up to 100 reads before
       its end), track loop at B_L·T = 0.001, delivery passes starting −0.48, −0.05, +0.17 and
       −0.18 bit off: escape jumps
     - one, from the start beyond 0.4 bit
     - one, from −0.361 to +0.081 bit
   * - settle pass 800 reads past its hold, starting −0.48 bit off: jumps in the settle pass, mean
       error of the delivery strobes over 200 reads after the hold
     - one, 0.1 bit
     - one (−0.382 to +0.060 bit), 0.056 bit
   * - the same, mean and worst of 40 strobe errors from 1,000 reads after the hold
     - 0.15 and 0.25 bit
     - 0.081 bit mean worst (after the jump)

The strobe error in track fell from 0.02 bit rms with the square-law detector to 0.001 bit, because
the active-arm detector has no pattern noise at its zero on a clean signal. Reset and ``i_clear`` are
applied while the ring presents samples, between the interpolation cases.

``make unit-timing_lock`` runs ``dv/unit/timing_lock``. Its segments hold pure lines of set amplitude
and phase, with gaps, a reset and a clear, a short burst of energy off the lines, four segments of
squared noise through the C0 taps, and lines under energy off the lines in every window.
``gen.py`` finds the lock state at every segment end with the model of this section for every window
placement, and redraws the noise (in a fixed order of seeds) until no window lies within 12 of an m
threshold or 10 % of a strength level where that level decides. In every placement at least one
noise window passes the phase test alone, so the bench, which fails on any rise of the lock inside a
noise segment, fails on a detector without the strength test. In every placement the 40-sample burst
takes λ of one window below 2.7 and never takes two windows in a row to 3 or below (with a 10 %
margin), while m stays above off. The bench fails on any fall of the lock in that segment, so it fails on a detector that drops
on one weak window. In the last segment every window has λ near 1.4 with m above off, and the lock
must have fallen by its end, so the bench fails on a detector that holds on the phase test alone.
Six more segments lock on lines and then carry exact zeros, lock again and carry a constant r,
and lock again before squared noise that starts with a clear. None of the zero, constant and noise
segments may set lock, and lock must have fallen by the end of each. The model takes a window
without lines as passing the phase test, as the RTL does. After the segments and the hold check,
the bench locks on lines at window 4, shrinks the window to 3 twelve bits into a window and drives
lines that fail the phase test, on which lock must fall. It passes with the end states of all 27
segments as expected, no set on noise and no fall in the burst. A copy of the RTL that drops on one
weak window and one that holds on the phase test alone both made the bench fail, and the RTL
without the restart on a window change fails the window check (its window count assertion fires).
Last, lines after a clear must set lock at the end of the first window, after 16 strobes at window 4
and after 8 with ``i_short`` (17 and 9 strobes counted with the decision latency).

Receiver results
""""""""""""""""

These runs were made on the full receiver with the RTL of this section and the gains of
``dv/model/program.py``.

.. list-table::
   :header-rows: 1

   * - measure
     - requirement
     - result
     - target
   * - phase-error variance over the bound at 5, 7 and 10 dB
     - at most 2
     - 1.57, 1.63 and 1.50
     - ``make top-jitter``
   * - acquisition at 4 Mbps and 5 dB, 16 seeds
     - 15 within 2.5 ms
     - 16, TRACK 1.90 to 2.45 ms after the onset
     - ``make top-acq``
   * - false lock in 2 ms of noise, 16 seeds
     - none
     - none
     - ``make top-falselock``
   * - Eb/N0 at BER 1e-3, 10 and 90 Mbps, against the float model (7.29 and 7.14 dB)
     - within 0.5 dB
     - 7.46 and 7.41 dB, every point over 200,000 bits
     - ``make top-ber``
   * - float model with the same detectors, phase-error variance over the bound at 5, 7 and 10 dB
     - yardstick
     - 1.56, 1.40 and 1.35
     - ``make model-yardstick``

With the square-law detector in track the jitter was 17.2 times the bound at 5 dB, from timing slips.
The acquisition and false-lock rows are from the RTL with the hold on two weak windows in a row.
In acquisition seed 8 both loops lock 115 µs into PULLIN, two windows after its start, with the
strobe 0.098 bit off. Timing lock drops in the first window of VERIFY, where the strobe has moved to
0.18 bit, and the seed reaches TRACK 2.2 ms after the onset through REACQUIRE.

First lock at 1 Mbps
""

At 1 Mbps every bit of PULLIN costs a microsecond. In ``top-acq_pullin_1m`` (10 dB, the strobe
0.3 bit off at the start of PULLIN) the steps were:

.. list-table:: PULLIN of ``top-acq_pullin_1m``, µs from its start
   :header-rows: 1

   * - step
     - full windows, half-bit jump
     - half windows, half-bit jump
     - half windows, aimed jump
   * - escape jump (third block)
     - 188
     - 188
     - 188
   * - handover, windows failed after the jump
     - 704, one full window
     - 704, three half windows
     - not probed
   * - timing lock on the active-arm loop (VERIFY)
     - 964
     - 833
     - 447
   * - TRACK after the onset (required 2,500)
     - 2,882
     - 2,752
     - 2,365

The case still fails, because frame 1 is lost (reported by SKIP on frame 2). Its marker lies
31 bits after the onset, under the replay hold, where the delivery pass runs 0.25 bit off (see
Hang-up escape). The seeded 1 Mbps cases of ``make top-margins`` passed 5 of 16 runs against 1 of
16 before (3 of 8 ``corner_quarter_rate_1m`` and 2 of 8 ``loop_late_onset_1m``). Each
``loop_late_onset_1m`` failure delivers frame 1 flagged with no bit error, and the
``corner_quarter_rate_1m`` failures relock late after their 300 µs dropout through REACQUIRE and
a new estimate. ``make top-falselock`` gave 14 of 16, with timing lock never set and the same two
seeds failing on carrier lock in ESTIMATE as before. ``make top-jitter`` passed 9 of 9 with the ratios of
before within 0.01 (1.79, 1.54 and 1.59 at 1 Mbps, 1.58, 1.53 and 1.47 at 10 Mbps, 1.55, 1.26 and
1.31 at 90 Mbps, at 5, 7 and 10 dB). The rate changes of ``top-hold_commit_rate_change_4m``,
``top-corner_rate_change_4m`` and ``top-corner_commit_rate_change_4m`` relock through REACQUIRE
without an estimate, VERIFY coming 102, 171 and 241 µs after REACQUIRE is entered. ``make top-acq
ACQ_SEEDS=1`` passed 16 of 16 against 14 of 16 before, with TRACK 1.95 to 2.46 ms after the onset
and a timing error of at most 0.084 bit at the first lock.

The ``present`` flag still reads 0 at the top level, because the ring does not set it yet. Until it
does, the timing loop coasts through every HOLD and the lock detector keeps its level there.

Not run yet: signals with noise through ``bgm_timing`` at the unit level, the clamp of the
delivery-pass start after a move by one bit, HOLD at the top level with the ``present`` flag set, and synthesis timing.
