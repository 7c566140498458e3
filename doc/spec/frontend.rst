Front end
~~~~~~~~~

The front end takes the 12-bit complex input at 360 MS/s and hands the replay ring, the estimator and
the controller a decimated, level-controlled stream with a presence decision. It is four units in a row:

- ``bgm_cond_front`` removes DC, flags overrange and full-scale clip, and detects saturation bursts.
- ``bgm_decim`` divides the rate by D = 2^dlog2 (1 to 64) with a CIC and two decimate-by-two stages.
- ``bgm_agc`` scales the decimated stream to a programmed RMS and narrows it to 12 bits.
- ``bgm_presence`` compares in-band power with a tracked noise floor and raises ``o_present``.

All four run on ``i_clk``, take at most one sample per clock, have no backpressure and read their
settings from the writer-side configuration ``bgm_wcfg_t`` directly, since those fields switch at the
commit instant. ``i_clear`` empties every pipeline and returns every loop and detector to its
post-reset state without touching configuration. Reset does the same.

.. list-table:: Configuration fields read by the front end
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Unit
     - Meaning
   * - ``dlog2``
     - decim, cond_front
     - D = 2^dlog2. Values 0 to 6, and 7 acts as 6. A change flushes the decimator. Above 3 it
       lengthens the slow gear of the DC tracker.
   * - ``dc_shift``
     - cond_front
     - DC tracker shift in the fast gear, gain 2^-dc_shift. Values 1 to 15, and 0 acts as 1.
   * - ``dc_bypass``
     - cond_front
     - DC removal off, tracker held at zero
   * - ``burst_count``, ``burst_window``
     - cond_front
     - Saturation burst: at least ``burst_count`` flagged samples in a window of ``burst_window``
       samples. Either one at zero disables the detector.
   * - ``agc_target``
     - agc
     - Target RMS of the complex output magnitude, in output LSB. 0 acts as 1.
   * - ``agc_attack``, ``agc_decay``
     - agc
     - Loop shifts used above and below twice the target power
   * - ``agc_hold``
     - agc
     - Gain frozen
   * - ``pres_window``
     - presence
     - Window of 2^pres_window samples. Values 4 to 14, others are clamped to that range.
   * - ``pres_floor``
     - presence
     - Noise floor time constant of 2^pres_floor windows
   * - ``pres_thresh``, ``pres_hyst``
     - presence
     - On ratio and hysteresis, UQ4.4. The off ratio is ``pres_thresh - pres_hyst`` (zero if negative).

Input conditioning
^^^^^^^^^^^^^^^^^^

Each rail has its own first-order DC tracker with shift s and gain k = 2^-s. The estimate ``dc`` is
held in Q13.18 (31 bits). The loop overshoots by at most 5/3 of the input's full scale (at k = 1/2), so
one integer bit of headroom is enough. With n counting valid samples, the tracker is

::

   inc[n]  = floor((x[n]·2^18 + 2^(s−1) − dc[n]) / 2^s)
   dc[n+1] = dc[n] + inc[n−1]
   y[n]    = sat16(x[n]·16 − floor(dc[n] / 2^14))

The increment is applied one sample late so that the loop has a single add per clock. The extra delay
makes the loop second order, which is stable for k below 1 and is why ``dc_shift`` 0 is treated as 1.
The increment is rounded, because a floor would bias the estimate by half an input LSB at the slowest
shift. The round bit lies below bit 18, where x·2^18 is zero, so it needs no adder. With ``dc_bypass``
set, ``y[n] = x[n]·16`` exactly.

The shift changes gear once. With f = ``dc_shift`` (0 acts as 1):

- For the first 2^(f+2) samples after reset, a clear or the end of a bypass, s = f. This is four time
  constants of the fast loop (182 µs at f = 14).
- From then on, s = f up to D = 16 and s = min(f + min(``dlog2``, 6) − 2, 18) from D = 32 up.

A tracker clocked at 360 MS/s has its corner fixed in hertz. At low bit rates a fixed corner cuts the
centre of the signal, which sits at the Doppler offset, and raises the phase jitter of the carrier loop.
The slow gear therefore lowers the corner for D = 32 and 64, where it would otherwise cut the
centre of a 1 or 2 Mbps signal. D = 16 keeps the fast corner, because the slower corner of 874 Hz there
made timing lock fall twice in VERIFY in ``make top-corner_bin_edge_4m`` (a 4 Mbps signal at the
200 kHz edge under full ramp), which passes with the fast corner. The extra step at D = 32 and 64
comes from the 1 Mbps runs of ``make top-jitter`` below. At the reset value of ``dc_shift`` (14):

.. list-table:: Slow gear at ``dc_shift`` 14
   :header-rows: 1
   :widths: 14 14 18 20 34

   * - D
     - s
     - Corner
     - Time constant
     - Corner at the lowest bit rate of the D
   * - 1 to 16
     - 14
     - 3.50 kHz
     - 45.5 µs
     - 8.7·10^-4 of 4 Mbps
   * - 32
     - 17
     - 437 Hz
     - 364 µs
     - 2.2·10^-4 of 2 Mbps
   * - 64
     - 18
     - 219 Hz
     - 728 µs
     - 2.2·10^-4 of 1 Mbps

A static offset present at enable is left at 1.8 % of its size at the end of the fast gear. It is
down to 1 % 622 µs after enable at D = 64, where the slow loop alone would take 3,353 µs (float loop
at ``dc_shift`` 14). A change of D at a commit keeps the estimate
and the gear, because the offset belongs to the ADC rather than to the rate. The shifts are registered
from the configuration, so a new ``dc_shift`` or ``dlog2`` reaches the loop two clocks after the apply
instant.

We chose the slow gear from the 1 Mbps cases of ``make top-jitter`` (60,000 bits at 5, 7 and 10 dB,
limit 2). The same stimulus was used in every run. The column for the fixed corner is the run before
the gear shift was built, and the bypass column comes from a run with ``dc_bypass`` set on earlier RTL.

.. list-table:: 1 Mbps phase-error variance over the bound, ``make top-jitter``
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Eb/N0
     - s = 14 (fixed)
     - s = 17
     - s = 18 (built)
     - ``dc_bypass``
   * - 5 dB
     - 2.31
     - 1.90
     - 1.88
     - 1.90
   * - 7 dB
     - 2.16
     - 1.70
     - 1.70
     - 1.64
   * - 10 dB
     - 2.44
     - 1.91
     - 1.87
     - 1.83

With s = 18 the bit error rates of the three cases are 8.9·10^-3, 1.8·10^-3 and 0 in 58,080 bits.

We also tried keeping the fast corner until the loops reach their track gains (VERIFY), since
``make top-loop_residual_1m`` had lost 250 µs of pull-in to the slow gear. It is not built. Both
versions below carry the estimate lead fix of the estimator section, and each case ran once on its
own seed.

.. list-table:: 1 Mbps cases with the fast corner held through pull-in
   :header-rows: 1
   :widths: 28 36 36

   * - Case
     - Slow gear as built
     - Fast corner until VERIFY
   * - ``loop_residual_1m``
     - passes, PULLIN 286 µs
     - passes, PULLIN 291 µs
   * - ``loop_late_onset_1m``
     - passes
     - fails, the first frame after the onset is flagged
   * - ``corner_quarter_rate_1m``
     - passes, PULLIN after the 250 kHz step 627 µs
     - fails, that PULLIN lasts 908 µs and only 2 good frames arrive

The lead alone brings ``loop_residual_1m`` into TRACK early enough, so the slow gear stays as it
was. The gain in PULLIN that the fixed corner had shown for that case did not carry over to the
other two.

The output is FE_W = 16 bits, the input scaled by 2^4, so the 12-bit input uses the full 16-bit range
and the four low bits carry the fractional part of the DC estimate. The difference is saturated to
±32767/−32768, which happens only when the input swings across most of full scale faster than the tracker.

``flags.ovr`` is set on a sample when ``i_ovr`` is set or either rail sits at +2047 or −2048. No other
flag is set. The latency from input to ``o_valid`` is two clocks.

The saturation-burst detector counts flagged samples in windows that open at a flagged sample and last
``burst_window`` samples. When the count within an open window reaches ``burst_count``, ``o_burst`` rises
together with the sample that completed the count, and ``o_burst_event`` pulses once with that sample.
Every further sample that still meets the count in its window reloads a hold of ``burst_window``
samples, and ``o_burst`` falls when the hold runs out. A burst therefore lasts while the condition lasts
and one window after. Because windows open at a flagged sample rather than sliding, a pattern that only
just meets the count across two windows can be missed, but any stretch at or above the programmed density
lasting two windows is caught. ``o_burst`` freezes the AGC directly and ``o_burst_event`` is counted and
can interrupt.

Decimator
^^^^^^^^^

.. list-table:: Stages at each D
   :header-rows: 1
   :widths: 10 14 40 36

   * - D
     - Output rate
     - Stages
     - Example use
   * - 1
     - 360 MS/s
     - bypass (one register)
     - 45 to 90 Mbps
   * - 2
     - 180 MS/s
     - HB2
     - 22.5 to 45 Mbps
   * - 4
     - 90 MS/s
     - HB1, HB2
     - 11.25 to 22.5 Mbps
   * - 8
     - 45 MS/s
     - CIC by 2, HB1, COMP
     - 10 Mbps at 4.5 sps
   * - 16
     - 22.5 MS/s
     - CIC by 4, HB1, COMP
     - 4 Mbps at 5.625 sps
   * - 32
     - 11.25 MS/s
     - CIC by 8, HB1, COMP
     - 2 Mbps at 5.625 sps
   * - 64
     - 5.625 MS/s
     - CIC by 16, HB1, COMP
     - 1 Mbps at 5.625 sps

Software picks D so that the output carries 4 to 8 samples per bit. The filters are sized for the
widest signal each D can see, which is 4 samples per bit at the top of its range: the passband edge is
f_p = f_out/8 + 200 kHz (half the bit rate plus Doppler), and everything that folds onto ±f_p must be
rejected. Against f_out the relative edge is widest at D = 64 (0.16), so the filters are designed at
that point and keep their margin at every other D.

The CIC (``bgm_cic``) is third order, 28 bits wide (16 + 3·4), with R = D/4. Each integrator adds the
previous stage's registered value, so every integrator is one 28-bit add per clock and the chain has two
samples of pure delay. Arithmetic wraps modulo 2^28. The combs run at the decimated rate. The output is
``(c + 2^(3·log2R − 1)) >> 3·log2R``, the gain R^3 being an exact power of two, so the CIC has unity DC
gain.

The second and third stages are symmetric FIRs decimating by two. Each keeps its last TAPS inputs and,
on every second input once the line is full, pre-adds symmetric pairs, multiplies by 16-bit coefficients
with 15 fractional bits, sums in 36 bits and rounds to 16 bits with saturation
(``sat16((acc + 2^14) >> 15)``). HB1 (7 taps) and HB2 (11 taps) are halfbands with constant
coefficients (``bgm_halfband``). Behind the CIC the last stage is COMP (``bgm_decim_comp``, 13 taps),
whose coefficients are designed by weighted least squares to 1/(H_CIC·H_HB1) across the passband, so it
does the halfband's job and flattens the CIC droop. One set is held per CIC ratio. COMP's input arrives
at most once every four clocks, so it issues one product per clock through a single multiplier per rail.
The tables are constants in ``bgm_decim.sv``, generated by ``dv/unit/decim/decim_coef.py``. Every set
sums to exactly 2^15, so the decimator has unity DC gain at every D. Coefficients from the centre tap
outwards:

.. list-table:: Coefficients (integer, divide by 2^15)
   :header-rows: 1
   :widths: 22 78

   * - Set
     - Centre, ±1, ±2, ...
   * - HB1
     - 16386, 9258, 0, −1067
   * - HB2
     - 16382, 9709, 0, −1773, 0, 257
   * - COMP, D = 8
     - 15112, 9792, 1061, −1878, −546, 278, 121
   * - COMP, D = 16
     - 15158, 9811, 1039, −1900, −549, 282, 122
   * - COMP, D = 32
     - 15170, 9816, 1033, −1905, −550, 283, 122
   * - COMP, D = 64
     - 15174, 9817, 1032, −1907, −550, 283, 122

.. list-table:: Response of the quantized chain (computed by the unit test's generator)
   :header-rows: 1
   :widths: 12 22 33 33

   * - D
     - f_p
     - Passband ripple, 0 to f_p
     - Worst alias onto ±f_p
   * - 2
     - 22.700 MHz
     - 0.0012 dB
     - −77.7 dB
   * - 4
     - 11.450 MHz
     - 0.0014 dB
     - −78.3 dB
   * - 8
     - 5.825 MHz
     - 0.0029 dB
     - −77.6 dB
   * - 16
     - 3.013 MHz
     - 0.0028 dB
     - −85.0 dB
   * - 32
     - 1.606 MHz
     - 0.0029 dB
     - −80.4 dB
   * - 64
     - 0.903 MHz
     - 0.0053 dB
     - −82.5 dB

The generator fails if the ripple exceeds 0.01 dB or an alias exceeds −75 dB, so these limits are the
specification's and the table shows the margin.

Flags follow the common rule. The fault flags (``ovr``, ``gap``, ``lowq``, ``parity``, ``excursion``)
are ORed over each filter's span: over the 7, 11 or 13 inputs of a FIR stage, and over the current and the
three previous decimation groups of the CIC. The decimator sets ``epoch`` itself and leaves the other
flags clear, since the input carries none. An ``i_epoch`` pulse in clock t marks the first output loaded
in clock t+1 or later, so exactly one output sample carries it.

A change of ``dlog2`` or ``i_clear`` flushes the decimator: integrators, combs and fill counters are
cleared in the next clock, outputs in flight are dropped, and samples that arrive during the flush clock
are discarded. Up to two outputs of the old ratio can still leave in the two clocks after the change.
Outputs then resume only once every stage is filled with new samples (the CIC drops its first three
outputs, and each FIR stage waits for its line to fill). The first output appears after 1, 12, 30, 74,
148, 296 and 592 input samples at D = 1 to 64.

.. list-table:: Delays
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Group delay in input samples
     - 0, 5, 13 at D = 1, 2, 4. Behind the CIC 16.5·R + 0.5 (33.5, 66.5, 132.5 and 264.5 at D = 8 to 64).
   * - Pipeline, input to output
     - 1 clock at D = 1. After the sample that completes an output, HB1 and HB2 take 7 clocks, COMP 11
       clocks and the CIC 6 clocks, and the output register adds one.

Automatic gain control
^^^^^^^^^^^^^^^^^^^^^^

The AGC multiplies both rails by one gain and rounds to RING_W = 12 bits:
``y = sat12((x·G + 2^9) >> 10)``, where G is the gain in UQ6.10. A sample clipped by the saturation sets
``flags.ovr``, and the other flags pass through. The latency from input to output is three clocks.

The gain is held in UQ6.18 (24 bits) and the top 16 bits (UQ6.10, 1.0 = 0x0400) are both the multiplier
and ``o_gain``, read back as ``AGC_GAIN``. The gain is limited to 2^-10 at the bottom and just under 64 at
the top, and a clear or reset sets it to 1.0.

The loop measures power over blocks of 32 output samples, so the gain is constant over each block.
With T = ``agc_target``, m the index of the top bit of T, P the block power
``floor(Σ(y_I² + y_Q²) / 32)`` and G16 the block's gain in UQ6.10, the correction in UQ6.18 LSB is

::

   r16 = clamp(floor((T² − P)·2^14 / 4^m), −2^14, 2^15 − 1)      (Q1.14)
   s   = agc_attack if P > 2·T², else agc_decay
   ΔG  = floor(G16 · r16 / 2^(6+s))
   G   ← clamp(G + ΔG, 2^8, 2^24 − 1)

In real terms ΔG = G·r·2^-s with r the relative power error.

The correction from block b is added to the gain after the last sample of block b+1, so the loop delay
is one block at any sample spacing and the RTL matches the model bit for bit. Scaling the error by 4^-m
instead of T^-2 avoids a divide, and the loop gain per block is ``2·2^-s·T²/4^m``, between 2·2^-s and
8·2^-s. Its time constant is about ``2^s·4^m/(2·T²)`` blocks (8 blocks for s = 4 at T = 512).

Using attack only above twice the target power is deliberate. An attack/decay pair chosen by the sign of
the error biases the settled level on noisy power estimates (20 % low on noise in our model of that
rule). Block power on a settled stream almost never exceeds 2·T², so the normal loop is symmetric and
unbiased, and attack acts on real overloads. The error is clamped at −1 so that the two corrections that
can be in flight take at most half the gain at ``agc_attack`` of 2.

- ``agc_attack`` from 2 and ``agc_decay`` from 4 keep the loop stable at any target.
- T = 512 leaves each rail's RMS 5.6 times below the 12-bit clip level on Gaussian noise.

A sample counts as frozen when ``agc_hold`` is set, or ``i_freeze`` (the saturation burst) is set in
its own clock or in any clock since the previous sample, so a short burst between two decimated samples
is not lost. If the sample that would apply a correction is frozen, the correction is dropped.
Corrections measured over a block that contained any frozen sample are dropped too, so a burst does not
leave a late gain step behind. The burst reaches the AGC through the decimator's group delay (up to 265
input samples at D = 64), so ``burst_window`` should be at least that long for the hold to cover it.

.. list-table:: Step response of the model, T = 512, attack 2, decay 4 (unit test stimulus)
   :header-rows: 1
   :widths: 30 20 25 25

   * - Input RMS (FE LSB)
     - Condition
     - Settled output RMS
     - Samples to within 1 dB
   * - 2000 (from gain 1.0)
     - free
     - 514.8
     - 190
   * - 200
     - free
     - 511.0
     - 1533
   * - 8000
     - free
     - 507.7
     - 321
   * - 20000
     - ``i_freeze``
     - gain held
     - not applicable
   * - 2000
     - free
     - 516.8
     - 931
   * - 600
     - ``agc_hold``
     - gain held
     - not applicable

Signal presence
^^^^^^^^^^^^^^^

The detector looks at the AGC output. The AGC normalizes total power, so a signal arriving on noise the
AGC had settled on leaves the total power where it was within a few hundred samples. At 5 dB Eb/N0 and
8 samples per bit the signal adds less than 2 dB to the total before the AGC takes it away. What the AGC
cannot normalize is the shape of the spectrum: noise fills the decimator's band (about ±0.42·f_out),
while the GMSK signal sits within about ±R/2, which is ±f_out/8 or less. We therefore measure the power
of a four-sample sum (a boxcar that passes the signal band and rejects most of the noise) and compare it
with a floor tracked on noise alone. The ratio of the two depends on the in-band fraction of the power,
not its level, and stays at 1.6 to 2.0 after the AGC has settled on signal plus noise (1.0 on noise).

::

   s[n]  = y[n] + y[n−1] + y[n−2] + y[n−3]               (per rail, 14 bits)
   p[n]  = floor((s_I² + s_Q²) / 2^10)                   (18 bits)
   A     = floor(Σ p over the window / 2^(w−4))          (UQ18.4, w = pres_window)
   on    : 16·A ≥ pres_thresh · F
   off   : 16·A < (pres_thresh − pres_hyst) · F
   floor : F ← F + floor((A − F) / 2^pres_floor)         (F in UQ18.16, compared at UQ18.4)

Windows of 2^w samples are back to back from the clear. The first 8 windows after a clear or reset set
the floor to the window power and make no decision, which lets the AGC settle. After that, each window
end decides: ``o_present`` rises on the on condition and, once set, falls on the off condition. The floor
moves only on windows that end with ``o_present`` low and did not raise it, so it is frozen while a signal
is present. ``o_present`` changes at most 6 clocks after the last sample of the window enters.

The decision latency from the first signal sample to the rise of ``o_present``, counted in samples at the
detector's input, is at most one partial and one full window plus the pipeline:

::

   o_latency = 2^(w+1) + 16 samples

The replay ring backdates its mark by ``o_latency``, so the mark falls up to one window before the
onset, never after it.

Settings. We recommend ``pres_window`` = 10 (W = 1,024), ``pres_floor`` = 4, ``pres_thresh`` = 22
(1.375) and ``pres_hyst`` = 3 (off below 1.1875). At 4 Mbps (D = 16, 22.5 MS/s) the latency bound is
2,064 samples (92 µs). The spread of the noise-only ratio falls as about 1.5/√W, so smaller windows need
a higher threshold.

The detector is blind to a signal that is already present when it is cleared, because the floor is then
learnt on the signal. The controller's blind-retry timeout covers that case.

Measured on the AGC and presence RTL together (T = 512, attack 2, decay 4, recommended presence
settings, 5 dB Eb/N0, noise band-limited to ±0.42·f_out):

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Result
   * - Detection, 4, 4.5, 5.625 and 8 samples per bit, 3 seeds each
     - 12 of 12 detected, 247 to 1,122 samples after the onset (bound 2,064). Lowest full-window ratio
       1.61.
   * - Noise only, 16 seeds of 45,000 samples after warm-up (2 ms at 22.5 MS/s)
     - No false alarm in 752 decisions. Ratio mean 1.006, standard deviation 0.046, highest 1.20. The
       threshold is 8.0 standard deviations above the mean.

Our stated false-alarm figure is therefore no alarm in 2 ms of noise on 16 seeds at the recommended
settings, the same criterion as the no-false-lock requirement. The Gaussian tail at 8 standard deviations
puts the per-window probability far below anything a test can measure, and we do not claim a number.

Verification
^^^^^^^^^^^^

Each unit has a self-checking bench in ``dv/unit/<name>``. The expected values come from NumPy models
written from this section (``decim_model.py``, ``agc_model.py``, ``presence_model.py`` and the model
in ``cond_front/gen.py``), and the benches run on fixed seeds with random gaps in ``i_valid``.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Bench
     - What it checks
   * - cond_front
     - Bit-true outputs, ``ovr``, ``o_burst`` and ``o_burst_event`` on every sample for nine settings
       (DC offset and tone, isolated and dense clips, overrange bursts, bypass at full scale, the fastest
       tracker on a full-scale square wave with saturation, a burst needing three windows, a tone at
       the slow corner at D = 16 and at D = 64, a static offset followed by a DC step at D = 64, the
       slowest shift, limited to 18, past its fast gear). Reset and ``i_clear`` in the middle of a burst.
   * - decim
     - Bit-true outputs and ``ovr`` at every D, at full rate and with gaps, on an impulse followed by
       tones, noise and a full-scale stretch that saturates the halfbands. Epoch marking, ratio
       changes in mid-traffic (including drops of D in the middle of a CIC group), reset and
       ``i_clear`` at D = 16, 64 and 1. The frequency response table above comes from the same
       coefficients.
   * - agc
     - Bit-true outputs and the final gain over seven level steps including a burst freeze,
       ``agc_hold`` and single freeze pulses between samples, gain constant while frozen, reset and
       ``i_clear`` in mid-traffic.
   * - presence
     - The AGC and presence RTL together against both models: every edge of ``o_present`` within 24
       samples of the model's window end, detection within ``o_latency`` of the onset, no alarm on the
       noise-only runs, ``o_latency`` value, reset and ``i_clear`` while present. One run holds the AGC
       and ramps the noise power by 4 % a window, so the decision instant depends on the floor's
       tracking.

The generator of the cond_front bench checks its fixed-point model against a float loop written from
the tracker equations, which must agree within 1.5 output LSB on every sample, and measures the model's
output on the new stimuli with ``dc_shift`` 6 and 5 (corner and settling scale with 2^s, so the small
shifts keep the bench short). It fails outside the limits below.

.. list-table:: DC tracker checks of ``make unit-cond_front``
   :header-rows: 1
   :widths: 40 30 30

   * - Check
     - Limit
     - Model
   * - Tone at 2^-8 rad per sample, D = 16 (s = 8)
     - within 0.1 dB of the transfer function (−2.985 dB), which must be within 0.3 dB of −3 dB
     - −2.985 dB
   * - Tone at 2^-10 rad per sample, D = 64 (s = 10)
     - the same (−3.004 dB)
     - −3.004 dB
   * - Static offset left after the fast gear (s = 5, 128 samples)
     - below 3 %
     - 1.6 %
   * - DC step left after 2^9 samples in the slow gear (s = 9)
     - 0.33 to 0.41 (e^-1 for a first-order loop)
     - 0.372

All four pass, Verilator lint, slang and the Yosys check are clean. Not run yet: synthesis timing at
360 MHz, the top-level tests and coverage. The pipeline is cut for one wide add or one 16x16 multiply
per clock, but the tightest paths (the AGC gain add with its clamp, the presence floor add) have not
been timed.
