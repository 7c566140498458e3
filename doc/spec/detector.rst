Bit detector
~~~~~~~~~~~~

The detector turns the C0 filter output into one soft bit per strobe. It equalizes the active arm with
the three-tap Wiener filter of "Design of a Fully Digital GMSK Demodulator for Telemetry Space Link",
takes the sign as the hard decision, scales a 4-bit soft decision by a running Eb/N0 estimate and flags
dropouts and fades. Bits leave 32 bits late so that the quality flag also covers the start of a fade.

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
     - ``o_c0`` of the carrier unit, with ``flags.strobe`` and ``flags.arm``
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

Equalizer
^^^^^^^^^

The unit holds the last 17 samples. When the sample eight places back (the centre) is a strobe, it
takes the arm that ``flags.arm`` names for that centre and forms

   a[j] = Ic[j] on an I-arm bit, −Qc[j] on a Q-arm bit

   y = sat18(floor((w0·a[n−8] + w1·a[n] + w2·a[n+8] + 2^13) / 2^14))

with n the centre. The taps sit at the arm's symbol spacing of two bits. The bit takes the flags of the
centre sample with ``ovr``, ``gap``, ``lowq``, ``parity`` and ``excursion`` ORed over all 17. An epoch
sample that is not a strobe passes its ``epoch`` flag to the next bit, because the frame synchronizer
finishes a commit only on a bit that carries it.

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

After the update for bit k, the bit is judged low quality when 256·(F/8) < ``q_thresh``·(M/2^s), that
is when the mean amplitude of the last eight bits or so falls below 0.6 of the long-term mean. A dropout
at 5 dB brings the ratio to about 0.45 within about 10 bits. Holding M and Q meanwhile keeps the
reference at the signal level.

Bits pass a 32-bit delay. Output bit k gets ``flags.lowq`` when any bit from k−16 to k+32 was judged low
quality, so the flag covers the whole fade, its onset and 16 bits after it. The first 32 bits after
reset or ``i_clear`` fill the delay and come out when later bits arrive.

The detector sees the signal after the AGC, so a fade counts only as far as the AGC has not taken it
out. The AGC follows with a time constant of about 256 samples, 32 to 64 bits. A dropout, and a fade
that is deep and faster than that, drops F far below M and is flagged. A slower fade is followed by the AGC, which keeps the
total power at its target, so what reaches the detector is the lower share of the signal in that
power. The mean amplitude falls with the square root of that share. With the signal well above the
noise before the fade, the ratio reaches 0.6 when the signal is about 35 % of the power, which is
−2.7 dB per sample, or an Eb/N0 of about 3 dB at 4 samples per bit and 6 dB at 8 at the AGC. A fade
slower than the 2^``ebn0_shift``-bit reference needs less still, because M follows it too.

A fade is therefore flagged when it is fast or when it takes the link down to the lowest Eb/N0 the link
is specified for (5 dB). A slow fade that leaves more is not a dropout and is not flagged. Its bits
are as good as those of a steady signal at the same Eb/N0, and flagging them would throw away frames
that the decoder can use. For example, at 68.9 Mbit/s (5.2 samples per bit, D = 1) a 12 dB fade
with 10 µs ramps (689 bits each) on a 21.4 dB signal leaves 9.4 dB. The signal share falls from 96 %
to 62 %, which leaves F/M at about 0.8, so the bits are not flagged. In ``make top-random-6``
frame 33 spans the onset of this fade and comes out good with every bit right.

Latency
^^^^^^^

A bit is computed when the input sample eight samples after its centre arrives. ``o_valid`` follows 11
clocks after that sample for the bit that entered the 32-bit delay 32 bits earlier.

The equalizer forms its three products on one multiplier in the three clocks after the strobe, and
the estimate chain forms m², m·r and S·m on one multiplier between bits. Bits must therefore be at
least three clocks apart. The timing unit never places strobes closer than four samples, so this
holds at any bit rate.

Verification
^^^^^^^^^^^^

``make unit-detector`` runs ``dv/unit/detector``. ``gen.py`` draws random bits, precodes them, builds
GMSK with the Gaussian BT = 0.25 phase pulse at four samples per bit, adds noise with AGC-style
normalization to an RMS of 4,096 LSB, filters with the float C0 and quantizes. The bench streams it with
random idle gaps and compares every bit (soft value and all flags) with the bit-true model in
``detector_model.py``, and ``o_ebn0`` at idle points. The stream has stretches at 8, 10, 5 and 7 dB, a
400-bit dropout, an epoch with new Wiener taps on a sample between strobes, ``i_cfg_load`` with
``soft_fixed``, a reset in mid-traffic and ``i_clear``.

The model itself is checked against the transmitted data on 4,000 bits per point:

.. list-table::
   :header-rows: 1

   * - Eb/N0
     - ``o_ebn0`` mean
     - bit error rate
   * - 5 dB
     - 4.72 dB
     - 8.4e-3
   * - 7 dB
     - 6.69 dB
     - 1.7e-3
   * - 10 dB
     - 9.39 dB
     - 0

On a 400-bit dropout at 5 dB every dropout bit is flagged and none of the good bits outside the flag
window. The estimate reads low by 0.3 to 0.6 dB because the residual intersymbol interference after the
equalizer counts as noise.

Not run yet: bits from the closed carrier loop with phase jitter, a fade (as opposed to a dropout), and
a gate-level check.
