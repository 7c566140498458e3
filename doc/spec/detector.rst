Bit detector
~~~~~~~~~~~~

The detector turns the C0 filter output into one soft bit per strobe. It equalizes the active arm with
the three-tap Wiener filter of "Design of a Fully Digital GMSK Demodulator for Telemetry Space Link",
takes the sign as the hard decision, scales a 4-bit soft decision by a running Eb/N0 estimate and flags
dropouts, fast fades, stretches where too little signal is left and bits read without signal. Bits leave 32 bits late so that the quality flag also covers the start of a fade.

The unit is ``bgm_detector``. It contains the equalizer (``bgm_wiener``) and the estimator with the soft
scaling and quality detector (``bgm_ebn0``).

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
     - ``o_c0`` of the carrier unit, with ``flags.strobe``, ``flags.arm`` and ``flags.present``
   * - ``i_freeze``
     - in
     - level from the controller, high in HOLD, sampled with each input sample
   * - ``o_valid``, ``o_bit``
     - out
     - one bit per strobe, 32 bits late
   * - ``o_ebn0``
     - out
     - Eb/N0 estimate, UQ8.8 linear (256 is 0 dB), saturating at 0xFFFF

``i_clear`` and reset empty the delay lines and the bit delay, zero the averages and the estimate. Bits
still in the 32-bit delay are dropped. ``i_clear`` keeps the configuration.

Configuration
^^^^^^^^^^^^^

The copy is loaded during reset, on ``i_cfg_load`` and when a sample with ``flags.epoch`` enters. The
Wiener taps apply to every bit computed after the epoch sample enters, which includes the bit whose
centre lies up to eight samples before it. The other fields take effect within one bit of the epoch
sample, because the bit ahead of it may still be in the pipeline.

.. list-table::
   :header-rows: 1

   * - field
     - format
     - default
     - use
   * - ``wiener_w0``, ``wiener_w2``
     - Q2.14 signed
     - 0xFA7F (−0.0860)
     - outer taps, w0 on the earlier symbol
   * - ``wiener_w1``
     - Q2.14 signed
     - 0x40BF (1.0116)
     - centre tap
   * - ``ebn0_shift``
     - 0 to 15
     - 8
     - Eb/N0 averages over 2^ebn0_shift bits
   * - ``q_thresh``
     - UQ0.8
     - 154 (0.6)
     - low-quality threshold on the fast mean amplitude, relative to the slow one
   * - ``soft_fixed``
     - bit
     - 0
     - soft decisions without the Eb/N0 scaling
   * - ``qual_floor``
     - UQ3.5
     - 67 (2.09)
     - signal-to-noise floor, as a ratio of mean amplitude to mean deviation. 0 turns the test off.
   * - ``qual_hyst``
     - UQ3.5
     - 24 (0.75)
     - added to ``qual_floor`` for the ratio that clears the flag
   * - ``qual_window``
     - 0 to 15
     - 6
     - signal-to-noise averages over 2^qual_window bits

Equalizer
^^^^^^^^^

The unit holds the last 17 samples. When the sample eight places back (the centre) is a strobe, it
takes the arm that ``flags.arm`` names for that centre and forms

   a[j] = Ic[j] on an I-arm bit, −Qc[j] on a Q-arm bit

   y = sat18(floor((w0·a[n−8] + w1·a[n] + w2·a[n+8] + 2^13) / 2^14))

with n the centre. The taps sit at the arm's symbol spacing of two bits. The bit takes the flags of the
centre sample with ``ovr``, ``gap``, ``lowq``, ``parity`` and ``excursion`` ORed over all 17. An epoch
sample that is not a strobe passes its ``epoch`` flag to the next bit, because the frame synchronizer
finishes a commit only on a bit that carries it. The other flags, ``present`` among them, come from the
centre sample alone.

While ``i_freeze`` is high, a sample whose ``present`` flag is low enters with ``parity`` cleared. In a
dropout the carrier's arm-parity statistic runs on noise and can change the parity at random, and a
parity flag there would reach the frame status as a slip of the data. Every such bit still has
``notrack``, which the replay sets on every sample read in HOLD. Samples with ``present`` high keep
their ``parity`` in HOLD, so a change after the signal returns is flagged as before.

Negating the Q arm makes the output follow the data directly. With zero phase error and the precoding
a[k] = (−1)^k·d[k]·d[k−1], y has the sign of d[k]. A lock at 180° inverts every bit and a lock at ±90°
every other bit, which the frame synchronizer resolves.

Eb/N0 estimate
^^^^^^^^^^^^^^

Per bit, with s = ``ebn0_shift`` and all shifts arithmetic:

::

   M += |y| - M/2^s,   Q += floor(y^2/2^12) - Q/2^s,   F += |y| - F/8

M and Q hold while the previous bit was judged low quality, but for at most 2^s bits in a row, so a lasting level step cannot latch the flag. Bits flagged ``ovr`` never enter M and Q, because a clipped burst would otherwise raise the reference for a whole time constant. F never holds. From these the estimate is
formed in a chain that advances one stage per bit:

1. m = M/2^s, q = Q/2^s
2. m2 = floor(m²/2^12)
3. v = q − m2, or 1 if that is not positive (the variance of y in units of 4,096)
4. p = position of the leading one of v, f = the six bits below it
5. r = floor((2^23 + c)/(2c)) with c = 129 + 2f, which is 2^15/(1 + f/64) at the middle of the interval
6. S = floor(m·r/2^16)
7. E = S·m
8. ``o_ebn0`` = min(floor(E/2^(p+4)), 0xFFFF)

The estimate is m²/(2·var(y)) in UQ8.8, which is Eb/N0 when y is the matched-filter output of a
binary signal. The soft decision of bit k uses S and p of stage 6 as they stand before bit k enters the
chain, which reflects the statistics through bit k−7. Because the chain moves per bit, this lag does not
depend on how the bits are spaced in time.

Decisions
^^^^^^^^^

The hard decision is the sign of y, and the soft decision is

   soft = sat7(floor((y·S + 2^(10+p)) / 2^(11+p)))

which is y·m/var(y), half the log-likelihood ratio of a binary decision, clipped to −7..+7. With
``soft_fixed`` set, soft = sat7(floor((y + 512)/1024)), so that a clean strobe at the AGC target (about
9,000 LSB) gives ±7 and one at 5 dB (about 6,000 LSB) gives about ±6. The bit goes out as ``soft_value`` and
``flags`` of ``bgm_bit_t``, negative for data bit 1, and −8 never appears.

Quality flag
^^^^^^^^^^^^

Two tests judge every bit, and a bit is judged low quality when either of them fires. The amplitude
test catches dropouts and fades faster than the AGC. The signal-to-noise test catches a fade that the
AGC follows but that leaves too little signal, which the amplitude test cannot see. A third rule does
not look at the signal at all. It flags every bit read where the presence detector saw no signal, so
that noise after the signal ends is flagged whatever the tests and the lock detectors say.

Bits pass a 32-bit delay. Output bit k gets ``flags.lowq`` when any bit from k−16 to k+32 was judged low
quality, so the flag covers the whole fade, its onset and 16 bits after it. It also gets ``lowq`` when
its own ``present`` flag is low and some bit up to k+32 with ``present`` high has entered since reset
or ``i_clear`` (presence rule below). The first 32 bits after reset or ``i_clear`` fill the delay and
come out when later bits arrive.

Amplitude test
""""""""""""""

After the update for bit k, the amplitude test fires when 256·(F/8) < ``q_thresh``·(M/2^s), that is when
the mean amplitude of the last eight bits or so falls below 0.6 of the long-term mean. A dropout at 5 dB
brings the ratio to about 0.45 within about 10 bits. Holding M and Q meanwhile keeps the reference at the
signal level. The hold follows this test only.

The detector sees the signal after the AGC, so this test counts a fade only as far as the AGC has not
taken it out. The AGC follows with a time constant of about 256 samples, 32 to 64 bits. A dropout, and
a fade that is deep and faster than that, drops F far below M and fires the test. A slower fade is
followed by the AGC, which keeps the total power at its target, so what reaches the detector is the
lower share of the signal in that power, and the mean amplitude falls only with the square root of
that share.

Exact zeros at the input, as from a blanked down-converter, take F to zero within a few bits and fire
the test. M holds for 2^s bits and then decays by 1/2^s per bit, and the test keeps firing while
M/2^s is at least 1, so the flag lasts about 2^s·(1 + ln(m)) bits for a long-term mean m before the
zeros. In the model at 5 dB it covered the first 2,640 bits of a 3,000-bit stretch of zeros. The test
then stops, since both sides are zero, and longer stretches rely on ``notrack`` after the lock
detectors have fallen (timing section, Lock-loss timing). The signal-to-noise test also stops once
its means have decayed to zero.

Bits after the signal ends
""""""""""""""""""""""""""

The amplitude test alone covers only a few hundred bits after the signal ends. When the loops hold
lock on the noise that follows (lock thresholds set low, or a long timing-lock window) and the
controller stays in TRACK, nothing sets ``notrack``. On noise alone the ratio of the signal-to-noise
test settles at 53/32, below the ``qual_floor`` of 67, and once fired the test clears only at
(``qual_floor`` + ``qual_hyst``)/32 = 2.84, which noise does not reach. With the default configuration
the tests alone therefore flag every bit after the signal ends, the amplitude test taking the first 64
bits or so while the means of the other test move. With ``qual_floor`` set below about 56, or to 0,
they leave noise bits unflagged once the amplitude test stops, and those bits are flagged by the
presence rule. Exact zeros take both tests to zero, but they also take the carrier lock detector
below its fixed level floor, so those bits carry ``notrack`` as well.

Presence rule
"""""""""""""

``present`` is the presence decision of the front end as the replay ring stores it with each sample,
backdated by the bound of the presence latency (``o_latency`` = 2^(w+1) + 16 samples, w =
``pres_window``). The bit takes it from its centre sample, and ``lowq`` is added at the output of the
32-bit delay. The rule waits for a bit with ``present`` high, counting the 32 bits still in the
delay, and is reset with the rest of the unit. A signal that is already there when the presence
detector is cleared never raises its flag, and the controller then acquires it through the blind
retry with ``present`` low on every sample. The rule stays off for such a link, which relies on the
two tests and ``notrack`` as before, until presence rises for the first time.

The ring applies a presence edge to the samples it reads after the edge was decided, from the
backdated index on. A sample read before the decision, as in live operation with the reader near the
writer, takes the level that the presence detector showed at the time. With the signal ratio ρ of
the presence section (1.6 to 2.0) and the recommended thresholds, a window decides on when at least
0.375/(ρ−1) of it holds signal and off when less than 0.1875/(ρ−1) does. A window of 1,024 samples
is 228 bits at 10 Mbps (D = 8), 182 bits at 1 and 4 Mbps and 256 bits at 90 Mbps, and the latency
bound is twice that plus 16 samples. This gives four cases:

- The replay after a lock reads the onset long after the decision. The rise lands 0.4 to 1.6 windows
  before the onset and the replay mark lies at or after it, so no delivered bit of an acquisition is
  flagged by the rule.
- Read live, a loss of signal keeps ``present`` high until the fall is decided, 0.7 to 1.8 windows
  after the loss (up to about 410 bits at 10 Mbps and 460 at 90 Mbps). The amplitude test covers
  those bits, since it holds its long-term mean for 256 bits and then needs a few hundred more to
  let go (about 850 bits at 12 dB in the model).
- Read live, the signal after a return keeps ``present`` low until the rise is decided, 0.4 to 1.6
  windows after the return, so up to about 370 good bits at 10 Mbps carry ``lowq``. HOLD returns to
  TRACK only with ``present`` high, so this shows only where the loops held lock through the loss
  and the controller stayed in TRACK.
- Read more than the latency bound after the writer (a drain, or output backpressure), a fall lands
  0.2 to 1.3 windows before the signal ends, up to about 300 bits ahead of the loss at 10 Mbps. The
  bits from the loss to the backdated rise are flagged, and a frame that ends up to that far plus
  the 256 bits of ``FLAG_LAG`` ahead of the loss is flagged. Where frames are longer than that, this
  is at most one frame more than the tests alone flag.

A fade deep enough to take the presence ratio below its off threshold (19/16 at the recommended
settings, against 1.6 or more at 5 dB) is flagged by the rule as well.

Signal-to-noise test
""""""""""""""""""""

The test compares a short-term mean of the magnitude ``|y|`` with the mean deviation of ``|y|``
around it. Per bit, with w = ``qual_window``, and u = floor(U/2^w) and d = floor(D/2^w) cut to 18 bits
and taken before the update for bit k:

::

   U += |y| − u
   D  = D − d + ||y| − u|

Both sums are 33 bits wide, wrap and start at 0 after reset or ``i_clear``. Every bit enters them,
including ``ovr`` bits, and they never hold. D − d is formed just after the previous update, so it
uses the window in force for the previous bit. After the update, with u' and d' the new means:

::

   G = qual_floor + qual_hyst   if the test fired on bit k−1
   G = qual_floor               otherwise
   fire = qual_floor ≠ 0  and  n ≥ 2^(w+2)  and  32·u' < G·d'

where n counts the bits since reset or ``i_clear``, bit k included, and stops once it reaches
2^(w+2), so the test stays quiet while the means settle. The decision for bit k is ready at the same
point as the amplitude test's, so both share the delay and the hangover. The ratio u'/d' does not
depend on the gain in front of the detector, so the test judges a fade the same way whether or not
the AGC has followed it, apart from the gain change inside the window, which counts as deviation.

For a binary signal of amplitude A in Gaussian noise of deviation σ at the matched-filter output,
Eb/N0 = A²/(2σ²), and the expected ratio u/d follows the Eb/N0 as in the table below, which is
computed from that model. At high Eb/N0 it tends to sqrt(π·Eb/N0). On noise alone it settles at 1.65
(53/32), so a floor must sit well above 53 to fire on a dropout. ``qual_floor`` = round(32·ratio)
sets the floor, and once fired the test stops when the ratio reaches (``qual_floor`` +
``qual_hyst``)/32.

.. list-table::
   :header-rows: 1

   * - Eb/N0
     - u/d
     - 32·u/d
   * - −3 dB
     - 1.79
     - 57
   * - 0 dB
     - 2.04
     - 65
   * - 1 dB
     - 2.18
     - 70
   * - 2 dB
     - 2.36
     - 76
   * - 3 dB
     - 2.59
     - 83
   * - 4 dB
     - 2.86
     - 91
   * - 5 dB
     - 3.18
     - 102
   * - 6 dB
     - 3.55
     - 114

The defaults set the floor at about 0.4 dB (67) and clear the flag at about 4 dB (91), with means over
64 bits. The residual intersymbol interference after the equalizer counts as deviation, so the
detector reads a few tenths of a dB below the channel.

The wide hysteresis keeps the flag on through a fade that leaves 1 or 2 dB, where the estimate
wanders around the floor and bit errors are frequent. A steady 5 dB signal does not reach the floor.
Once the test has fired on such a link, for example on the poor bits before lock, it clears only when
the estimate passes about 4 dB, which can take a few hundred bits.

Fades that must be flagged
""""""""""""""""""""""""""

With the default ``QUAL_CFG`` and ``DET_CFG``, and the residual Eb/N0 taken as the channel's Eb/N0
reduced by the fade at the bit's centre:

- Every bit k for which the residual Eb/N0 is at or below −3 dB on bits k−63 to k is flagged,
  whatever the speed of the fade. A frame that holds such a bit is therefore flagged.
- The signal-to-noise test never flags bit k when the residual Eb/N0 is at or above 6 dB on every
  bit from k−191 to k+32.
- The amplitude test is not bound by this rule. It can still fire on a fade faster than the AGC
  whatever Eb/N0 is left, as described above.
- Between −3 dB and 6 dB either outcome is allowed. In 40,000-bit runs of the bit-true model, outside
  ``make unit-detector``, a steady 1 dB left 0.5 % of its bits unflagged and a steady 2 dB 8 %.

A 20 dB fade from 12 dB therefore flags every frame over its deepest part, and a 6 dB fade from 15 dB
leaves 9 dB and flags nothing. The 12 dB fade of ``make top-random-6`` (68.9 Mbit/s, 10 µs ramps of 689
bits, 21.4 dB down to 9.4 dB) is not flagged either, since its bits are as good as those of a steady
signal at 9.4 dB.

Latency
^^^^^^^

A bit is computed when the input sample eight samples after its centre arrives. ``o_valid`` follows 11
clocks after that sample for the bit that entered the 32-bit delay 32 bits earlier.

The equalizer forms its three products on one multiplier in the three clocks after the strobe, and
the estimate chain forms m², m·r and S·m on one multiplier between bits. Bits must therefore be at
least three clocks apart. The timing unit never places strobes closer than four samples, so this
holds at any bit rate.

The signal-to-noise test has its own small multiplier (19 by 10 bits) for G·d'. D − d is prepared
in the clocks after each update, which again needs bits three clocks apart.

Verification
^^^^^^^^^^^^

``make unit-detector`` runs ``dv/unit/detector``. ``gen.py`` draws random bits, precodes them, builds
GMSK with the Gaussian BT = 0.25 phase pulse at four samples per bit, adds noise with AGC-style
normalization to an RMS of 4,096 LSB, filters with the float C0 and quantizes. The bench streams it with
random idle gaps and compares every bit (soft value and all flags) with the bit-true model in
``detector_model.py``, and ``o_ebn0`` at idle points. The stream has stretches at 8, 10, 5 and 7 dB, a
400-bit dropout, two 500-bit and 400-bit stretches at −3 dB, an epoch with new Wiener taps and a
different ``QUAL_CFG`` on a sample between strobes, ``i_cfg_load`` with ``soft_fixed`` and the
signal-to-noise test off, a reset in mid-traffic and ``i_clear``. Its last 7 dB stretch holds 250
bits of exact zeros and then 100 bits of a constant input (5,000, −3,000). With the signal-to-noise test taken
out of the model, 325 of the first 6,493 expected bits change, so the bench sees the test.

The stream then returns to the first configuration through a second epoch sample and goes on with
1,000 bits at 12 dB and 3,000 bits of noise alone at the same level. A second ``i_cfg_load`` then
brings back the third configuration, whose signal-to-noise test is off, for the same again. Both tails
have their own draws, so the stream before them is unchanged. ``present`` is low on the samples of the
400-bit dropout and of both stretches of noise, and on the signal of bits 0 to 149 and 900 to 999,
which follow the power-on reset and the reset in mid-traffic, so that the presence rule has to wait.
``i_freeze`` is high from 100 bits before the dropout to 200 bits after it. ``parity`` is set at random
on 0.3 % of the samples with signal and 2 % of those without.

``gen.py`` runs two more copies of the model, one without the presence rule and one with the rule but
without its wait, and fails unless:

- without the rule, every bit of the dropout and of the first noise carries ``lowq`` (3,400 bits), so
  the default configuration covers noise with the two tests alone;
- the rule changes some bits, each without ``present`` and after a present bit (2,352, of which 2,288
  are noise of the third configuration that the amplitude test no longer covers);
- the wait changes some bits, each before the first present bit (180);
- the freeze changes some expected bits (113 of 14,493 lose ``parity``).

A detector without the rule fails the bench at the first bit that the rule flags, and so does one
whose rule does not wait. Both were run against the bench.

The model itself is checked against the transmitted data on 4,000 bits per point:

.. list-table::
   :header-rows: 1

   * - Eb/N0
     - ``o_ebn0`` mean
     - bit error rate
   * - 5 dB
     - 4.86 dB
     - 8.1e-3
   * - 7 dB
     - 6.59 dB
     - 1.4e-3
   * - 10 dB
     - 9.24 dB
     - 0

The estimate reads low by 0.3 to 0.8 dB because the residual intersymbol interference after the
equalizer counts as noise. On a 400-bit dropout at 5 dB every dropout bit is flagged and none of the
good bits outside the flag window, which the signal-to-noise test holds for 147 bits after the dropout.
On 3,000 bits of exact zeros at 5 dB the generator requires ``lowq`` on at least the first 1,000 zero
bits without a break and none later than 1,000 bits after the zeros. It flagged the first 2,640 zero
bits, and the signal-to-noise test flagged 282 good bits after them while its means settled.

The model checks the signal-to-noise test on its own (``q_thresh`` = 0) against the rule of the
quality flag section. The AGC is taken as ideal, so the whole fade appears as a change of Eb/N0. A
steady 5 dB signal over 20,000 bits is never flagged. For the fades below, the table gives the bits
that must be flagged (at or below −3 dB for 64 bits), those missed, the bits that must not be flagged
(at or above 6 dB from 192 bits before to 32 after) and those flagged, as ``make unit-detector``
prints them:

.. list-table::
   :header-rows: 1

   * - fade
     - ramps
     - must flag
     - missed
     - must not flag
     - flagged
   * - 20 dB from 12 dB, 1,000 bits
     - 600 bits
     - 1,345
     - 0
     - 1,346
     - 0
   * - 20 dB from 12 dB, 1,000 bits
     - 8 bits
     - 945
     - 0
     - 914
     - 0
   * - 12 dB from 9 dB, 300 bits
     - 150 bits
     - 245
     - 0
     - 1,008
     - 0
   * - 6 dB from 15 dB, 1,000 bits
     - 600 bits
     - 0
     - 0
     - 3,329
     - 0
   * - 6 dB from 15 dB, 1,000 bits
     - 8 bits
     - 0
     - 0
     - 2,145
     - 0

Top-level runs of the default ``QUAL_CFG``, with cases written to the build folder and run on the
top-level bench:

.. list-table::
   :header-rows: 1

   * - case
     - result
   * - 20 dB fade of 100 µs with 30 µs ramps from 12 dB, 10 Mbps
     - passes. Frames 14 to 16 span the fade and are flagged, 19 good frames with no bit error. The
       carrier lock drops in the fade, so these frames are flagged with the test off as well.
   * - 15 dB fade of 100 µs with 40 µs ramps from 12 dB, 10 Mbps
     - passes. Four frames around the fade are flagged, and again the carrier lock drops in the fade,
       so they are flagged with the test off as well.
   * - 6 dB fade of 100 µs with 30 µs ramps from 15 dB, 10 Mbps
     - passes. 25 good frames, none flagged.
   * - ``make top-random-16`` (raw, 16.4 Mbps, 18 dB fade from 19 dB)
     - passes, 359 of 25,966 beats flagged. With ``qual_hyst`` at 16 one raw beat in the fade still
       carried a wrong bit without a flag.
   * - ``make top-clean_10m``, ``make top-clean_90m``, ``make top-dropout_4m``,
       ``make top-loop_fade_replay_4m``, ``make top-corner_bin_edge_4m``
     - pass. At 5 dB (``corner_bin_edge_4m``) the test adds ``lowq`` only to the first frame after
       lock, which is flagged already.
   * - ``make top-random-2``, ``make top-random-4`` (fades leaving 11.7 dB and 7.1 dB)
     - pass
   * - ``make top-random-6`` (fade leaving 9.4 dB)
     - fails as before. Frame 33 spans the fade onset and is good with every bit right, which this
       section allows and the bench does not.

Top-level runs of the presence rule, each also run on the RTL without it:

.. list-table::
   :header-rows: 1

   * - case
     - result
   * - ``lowq_floor_noise_10m`` (raw, ``QUAL_CFG.FLOOR`` 32, long lock windows, 1 ms of noise)
     - passes, 913 of 3,003 beats flagged. Without the rule it fails with 10 unflagged beats of noise
       about 1,850 bits into it, 9 of them with wrong bits.
   * - ``lowq_floor_return_10m`` (as above, 200 µs of noise in TRACK)
     - passes. Without the rule it fails with unflagged noise beats over the last 80 bits of the
       noise, which the rule flags because the reader takes them before the rise is decided.
   * - ``lowq_carrier_noise_10m``, ``los_level_raw_1ms_10m``, ``los_level_raw_300us_1m``
     - pass, with the same flagged beats as without the rule (1,301, 1,323 and 166).
   * - ``clean_1m``, ``clean_4m``, ``clean_10m``, ``clean_90m``
     - pass, with the same 3, 8, 11 and 10 good frames.
   * - ``dropout_4m``, ``hold_relock_10m``, ``fade_deep_10m``, ``backlog_dropouts_90m`` (reader
       150 µs behind at both dropouts)
     - pass, with the same good and flagged frames (6 and 3, 9 and 2, 12 and 3, 15 and 4).
   * - ``los_level_300us_1m``, ``los_level_1ms_10m``, ``fade_shallow_10m``, ``fade_slow_10m``,
       ``hold_relock_4m``, ``hold_relock_90m``, ``dropout_second_10m``, ``corner_phase_jump_10m``
     - pass, with the same good and flagged frames as without the rule.
   * - ``blank_raw_1m``, ``blank_raw_1m_s842``, ``acq_head_lost_4m``, ``hw_reset_10m``,
       ``soft_reset_10m``, ``disable_10m``, ``backlog_dropouts_90m``, ``hold_relock_1m``,
       ``corner_agc_burst_10m``
     - pass. The reset cases reacquire through the blind retry, where the rule waits.

Not run yet: a fade at the top level that leaves between −3 dB and 1 dB while the loops hold lock,
the random seeds other than 2, 4, 6 and 16, and a gate-level check.
