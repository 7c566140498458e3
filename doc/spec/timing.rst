Symbol timing
~~~~~~~~~~~~~

The timing unit resamples the ring output (4 to 8 samples per bit) to exactly four samples per bit with
a cubic Farrow interpolator, and marks every fourth output as the on-time bit instant
(``flags.strobe``). Its loop reads the C0 filter output of the carrier unit and moves the output
instants until the strobe lands on the C0 peak. Everything after the Farrow (NCO, C0 filter, both
loops) therefore runs in one sample domain, and the loop gains depend only on B_L·T.

The unit is ``bgm_timing``. It contains the resampler control (``bgm_farrow``), the interpolator
(``bgm_farrow_interp``), the error detector (``bgm_ted``), the loop filter (``bgm_timing_loop``), the
lock detector (``bgm_timing_lock``) and the primed correction FIFO (``bgm_timing_fifo``, also used by
the NCO).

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
     - 0: pull-in gains. 1: track gains.
   * - ``i_freeze``
     - in
     - integrator held (IDLE, PRESENCE, ESTIMATE and HOLD)
   * - ``i_rate_reset``
     - in
     - integrator set to zero, so the rate returns to FARROW_RATIO (pulse with each estimate load)
   * - ``o_lock``
     - out
     - timing lock level
   * - ``o_rate``
     - out
     - FARROW_RATIO plus the loop integrator, UQ2.30 input samples per output sample
   * - ``o_epoch``
     - out
     - one-clock pulse when an epoch sample has loaded a new configuration

``i_clear`` empties the history, the interpolator and detector pipelines and the correction FIFO (which
is primed again with K zeros), zeroes the integrator and drops lock. It keeps the configuration. After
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

Every C0 sample pushes one correction into a FIFO primed with K = TIM_LOOP_DELAY = 64 zero entries, and
every output pops one. The correction from C0 sample n is popped when output n + K is made. Its
proportional part p moves output n + K + 1 and its integral part is added to ν from output n + K + 2
on. Both are zero except on strobe samples.

.. list-table::
   :header-rows: 1

   * - field
     - value
     - unit
   * - p
     - −e·Kp_mant·ratio·2^(16 − Kp_shift), limited to ±2^29
     - 2^-30 input sample
   * - Δν
     - −e·Ki_mant·ratio·2^(16 − Ki_shift), zero while ``i_freeze`` or ``flags.settle``
     - 2^-38 input sample per output sample

e is the detector output and ratio is the top 16 bits of FARROW_RATIO (UQ2.14). Scaling by the ratio
makes the gains count in output samples:

   Kp = Kp_mant·2^−(14 + Kp_shift) output samples per LSB of e

   Ki = Ki_mant·2^−(22 + Ki_shift) output samples per output sample per LSB of e

``i_rate_reset`` zeroes ν at the next clock edge, and corrections popped after that still add to it.
The controller pulses it on entry to PULLIN, after the integrator has been held, so no Δν is then
waiting in the FIFO.

The C0 filter is outside the unit, so the loop must have at most K samples in flight from an ``o_smp``
sample to its correction. At one sample per clock that is 10 clocks in this unit (from ``i_c0_valid`` to
the push), the NCO latency of 5 and the carrier's C0 latency of 9, 24 in all.

Error detector
^^^^^^^^^^^^^^

The detector must work before carrier lock. A Gardner detector on the complex C0 output, with or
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

Loop filter and design
^^^^^^^^^^^^^^^^^^^^^^

Per bit k, with τ the strobe timing error in output samples:

   τ[k+1] = τ[k] − Kp·e[k] − 4·ν[k],   ν[k] = ν[k−1] + Ki·e[k]

since ν acts on all four outputs of a bit. The normalized gains are K_P = Kp·K_D and K_I = 4·Ki·K_D.
Software designs the loop with the bilinear transform of the analog second-order loop, as in "Carrier
Recovery and Timing Synchronization of GMSK Signals for Space Communications" (section 2.2.1), with
T the bit period and the update once per bit:

   θ = B_L·T / (ζ + 1/(4ζ)),   D = 1 + 2ζθ + θ²

   K_P = 4ζθ/D,   K_I = 4θ²/D

   Kp = K_P/K_D,   Ki = K_I/(4·K_D)

mant and shift follow from the formats above with mant in 128 to 255. ``dv/unit/timing/gen.py`` does the
sums.

.. list-table:: Worked examples for the receiver, ζ = 0.707, K_D = 1,110 LSB per output sample
   :header-rows: 1

   * - B_L·T
     - θ
     - K_P
     - K_I
     - Kp mant, shift
     - Ki mant, shift
   * - 0.005
     - 0.004714
     - 0.01324
     - 8.83e-5
     - 200, 10
     - 171, 11
   * - 0.02
     - 0.018857
     - 0.0519
     - 1.39e-3
     - 196, 8
     - 167, 7

The equations leave out the loop delay: K = 64 samples, the 10-sample group delay of C0 and the
3.5-bit average, about 22 bits in all. K is longer than the carrier loop's 32 samples because at one
sample per clock the path through the NCO, the C0 filter, the detector and the loop filter takes more
than 32 clocks. At B_L·T = 0.005 the delay costs about 17° of phase margin, and the unit test
(``make unit-timing``) shows 0.02 bit rms with it. With a 32-sample delay the loop at 0.02 already lost
about 43° and showed 0.15 to 0.2 bit rms from pattern noise alone, so we keep the timing bandwidth at or
below 0.01 in both gears.

Lock detector
^^^^^^^^^^^^^

Over a window of 2^window bits the detector sums the squared samples turned to the two lines at ±1/(2T):

   U = Σ r[n]·exp(−jπn/4),   L = Σ r[n]·exp(+jπn/4)

with n counted from a strobe (n ≡ 0 mod 4 at every strobe, the top bit toggling with each bit). The
carrier phase cancels in U·conj(L), whose angle is 2π times the strobe error in bits. At the end of a
window

   m = 256·Re{U·conj(L)} / ((abs(U)² + abs(L)²)/2)

is compared with the thresholds. Lock is set when m ≥ on and cleared when m < off. The sums are shifted
down by window + 2 bits before the products. A clean signal at the correct timing gives m = 250, a
strobe a quarter bit off gives 0 and half a bit off gives −250. Noise alone gives m = −52 with a
standard deviation of 112 over 256-bit windows. We suggest window 8, on 192 and off 128. ``o_lock``
changes nine clocks after the last strobe of a window enters ``i_c0``.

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

The delivery pass can start at most four input samples earlier than the settle pass did, which puts
its first output on the mark itself. A larger negative net correction is clamped there, and the first
outputs may then use a sample from before the rewind. This needs a settle-pass timing error of about a
bit and has not been seen in simulation.

Configuration
^^^^^^^^^^^^^

The unit keeps ``farrow_ratio``, the four timing gains and ``tim_lock``. The copy is loaded during reset,
on ``i_cfg_load`` and when a sample with ``flags.epoch`` is taken. A new ratio applies to steps
computed from the next clock on. The integrator ν is kept across a load, and the controller handles a
rate change.

Latency
^^^^^^^

.. list-table::
   :header-rows: 1

   * - path
     - clocks
   * - output instant (samples taken) to ``o_valid``
     - 9
   * - ``i_c0_valid`` to correction push
     - 10
   * - end of lock window at ``i_c0`` to ``o_lock``
     - 9
   * - epoch sample taken to ``o_epoch``
     - 1

Verification
^^^^^^^^^^^^

``make unit-timing`` runs ``dv/unit/timing``. ``gen.py`` builds the stimulus and the expected values
with NumPy and SciPy: a band-limited complex test signal with cubic Lagrange outputs at the exact
positions, and a precoded GMSK signal (BT = 0.25, Laurent C0 filter, carrier phase 0.9 rad) at
4.6 samples per bit with a 200 ppm rate error. The bench models the ring (all presented, one per clock,
or a pattern with gaps) and the C0 filter, and closes the loop through the unit. The loop also runs
with the ring at the AGC target and the default C0 taps, the level of the full receiver. A detector
that clips g to 16 bits settles half a bit off in that run. In the same run 1,000 input samples carry
``ovr`` and a later stretch is played 2.5 times louder, and a detector without either rule moves the
rate there and fails. The bench's C0 model saturates to 16 bits like the filter.

.. list-table:: Results of the last run
   :header-rows: 1

   * - check
     - limit
     - result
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
   * - closed loop from a 0.25-bit start error, B_L·T = 0.005: mean and rms strobe error
     - 0.04 and 0.06 bit
     - −0.009 and 0.023 bit worst of four runs
   * - the same at the AGC target through the default C0 taps (K_D = 1,110)
     - 0.04 and 0.06 bit
     - −0.006 and 0.019 bit
   * - rate error after 3,500 bits
     - 3e-4
     - −1.4e-5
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
     - 63,000 LSB (1.6 to 3.9 million without the level limit)
   * - rate after an ``i_rate_reset`` pulse
     - FARROW_RATIO
     - FARROW_RATIO
   * - delivery pass after settle passes starting 0.05 to 0.48 bit off, all four counter leads:
       mean of the first 40 strobe errors
     - 0.06 bit
     - 0.024 bit worst

Reset and ``i_clear`` are applied while the ring presents samples, between the interpolation cases.
Not run yet: signals with noise, lock behaviour on noise alone, a rate change through an epoch, the
clamp of the delivery-pass start and synthesis timing.
