NCO and derotator
~~~~~~~~~~~~~~~~~

The NCO sits between the Farrow and the carrier unit, at four samples per bit. It keeps a 32-bit phase,
the frequency word F_ext and the ramp word R_ext, applies the loop correction that the carrier unit
presents with every sample, and turns each sample by exp(−j·2π·phase/2^32) with 16-bit sine and cosine
from a quarter-wave table. A positive carrier offset therefore needs a positive F.

The unit is ``bgm_nco``. It contains the phase accumulator with the frequency and ramp words
(``bgm_nco_phase``) with a sequential multiplier for word loads (``bgm_nco_mul``), the sine and cosine
lookup (``bgm_sincos`` with the generated table
``bgm_sincos_table``) and the complex multiplier (``bgm_derotator``). The loop delay line sits in the
carrier unit.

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
     - Farrow output, at most one sample per clock
   * - ``o_valid``, ``o_smp``
     - out
     - derotated samples, flags passed through unchanged
   * - ``i_corr``
     - in
     - the ``bgm_car_corr_t`` for the sample on ``i_valid``, from the carrier unit
   * - ``i_lead``
     - in
     - ``bgm_lead_t``, the Farrow's head start k of the delivery pass (0 to 7 outputs), from the
       timing unit. It must hold its value from the Farrow's delivery restart to the delivery-pass
       rewind sample.
   * - ``i_est_load``, ``i_est_freq``
     - in
     - load F_ext from the estimator result, R_ext = 0
   * - ``i_rescale``
     - in
     - multiply F_ext by RATE_RATIO and R_ext by its square
   * - ``i_ramp_load``, ``i_ramp``
     - in
     - load the RAMP word
   * - ``o_freq``, ``o_freq_frac``
     - out
     - F_ext[55:24] and F_ext[23:0]
   * - ``o_ramp``
     - out
     - R_ext[39:8]
   * - ``o_phase``, ``o_phase_valid``
     - out
     - phase applied to each ``o_smp`` sample, aligned with ``o_valid`` (verification probe)

``i_clear`` and reset set the phase, F_ext and R_ext to zero and empty the pipeline. ``i_clear`` keeps
the configuration. The carrier unit must see the same ``i_clear``, because it primes its delay line
there.

Phase and frequency
^^^^^^^^^^^^^^^^^^^

F_ext is 56 bits signed (Q32.24, one turn per sample = 2^56). R_ext is 40 bits signed with its LSB
2^-8 of the F_ext LSB. For input sample m with correction c popped by that sample:

   phase[m] = phase[m−1] + F_ext[55:24] + c.phase   (modulo 2^32)

   then F_ext += (R_ext >>> 8) + c.dfreq,   R_ext += c.dramp

F_ext[55:24] is the word as it stands when sample m arrives, so a change of F_ext or R_ext, from a
correction or from a load, alters only the increments of later samples. The phase never changes except
by this step. ``bgm_nco_phase`` carries the property as a one-expression assertion (phase of a sample
equals the phase of the previous sample plus the increment then due plus the correction), and
``formal/nco`` proves it by k-induction with SymbiYosys on free inputs.

Every input sample takes the correction on ``i_corr``. The carrier unit advances its loop delay line
with the same ``i_valid`` and presents the correction it computed from derotated sample n with input
sample n + K (K = LOOP_DELAY = 32). Its phase step is part of the phase of that sample, and its
``dfreq`` and ``dramp`` change the increments from sample n + K + 1 on. ``i_corr`` comes straight from
a register in the carrier unit.

Loads
^^^^^

.. list-table::
   :header-rows: 1

   * - pulse
     - new value
     - written
   * - ``i_est_load``
     - F_ext = low 56 bits of EST_FREQ × NCO_SCALE (signed by unsigned), R_ext = 0
     - 15 clocks after the pulse
   * - ``i_rescale``
     - F_ext = (F_ext × RATE_RATIO) >>> 30, R_ext = (R_ext × Q) >>> 30 with Q = (RATE_RATIO²) >> 30
       (UQ4.30), from the words at the pulse
     - 43 clocks after the pulse
   * - ``i_ramp_load``
     - R_ext[39:8] = RAMP, R_ext[7:0] = 0
     - at the clock edge that samples the pulse

Loads are rare, so one multiplier forms a 17 by 17 bit chunk product per clock and sums the result
column by column. Sample updates made between a pulse and its write are overwritten, so the controller
issues loads while the loop integrators are held. An ``i_est_load`` or ``i_rescale`` pulse must not
arrive while the previous one is still being multiplied, which an assertion checks. When writes meet on
one edge, an estimate load wins over a rescale, which wins over ``i_ramp_load``, which wins over the
sample update.

Coast
^^^^^

In HOLD the carrier unit marks each correction made from a sample without signal (``coast``), and the
NCO coasts on F_ext and R_ext from the first such sample on. F_ext as the loop leaves it is a poor word
to coast on at high bit rates. In track at 90 Mbit/s and 10 dB the loop integrator wanders by about
2 kHz RMS, and after a loss the loop keeps running on noise until the present flag falls, 0.7 to 1.8
presence windows later (up to about 460 bits). In the 90 Mbit/s cases of ``make top-recovery`` F_ext
at the first coasting sample was up to 15 kHz off the channel, and 1.25 kHz alone turns the carrier by
45° over a 100 µs dropout.

The NCO therefore keeps block means of F_ext over 4,096 input samples (1,024 bits). A block mean is the
sum of F_ext >>> 16 over the block, shifted right by 12. At the first sample whose correction has
``coast`` set after one without it, and with three blocks complete since the last restart, F_ext[55:16]
is written with (M2 + M3) >>> 1 and F_ext[15:0] with zeros, where M2 and M3 are the means of the two
blocks before the newest complete one. They end at least 1,024 bits before the coast starts, ahead of
the noise. Otherwise F_ext is kept. The write replaces the sample's own F_ext update, and the phase is
untouched. Reset, ``i_clear``, every write of F_ext by a load and the coast write itself restart the
blocks, so a coast less than three blocks after one of them keeps F_ext.

Over the 2,048 bits the mean lies within 131 Hz RMS of the channel (473 Hz at most) in the same cases,
against 2.1 kHz for F_ext. A Doppler ramp moves the mean by the ramp times the age of the blocks, about
6 Hz at 3 kHz/s and 1 Mbit/s, which turns the carrier by 0.2° over 100 µs. The lag of 1,024 bits
assumes that the present flag falls within that many bits of the loss, which holds for the presence
windows of the detector section. The means cost about 190 flip-flops, a 52-bit adder and a 41-bit adder.

NCO_SCALE = round(2^24·150e3/R) for bit rate R, for example 629,146 at 4 Mbps and 251,658 at 10 Mbps.
NCO_SCALE and RATE_RATIO are loaded during reset, on ``i_cfg_load`` and when an input sample carries
``flags.epoch``.

Rewind
^^^^^^

The settle pass starts at a sample with ``flags.rewind`` whose predecessor had no ``flags.settle``. The
unit records that sample's phase and adds to it the phase step of every correction popped during the
settle pass. It also keeps H1 to H7, where H_j is the sum of the increments F_ext[55:24] that settle
samples 1 to j received (sample 0 being the rewind sample). At the delivery-pass rewind sample
(``flags.rewind`` after a ``flags.settle`` sample) the phase is

   phase = record + H_k + c.phase   (H_0 = 0, k = ``i_lead``)

instead of the previous phase plus F_ext[55:24].

The Farrow does not start the delivery pass at the settle-pass start. Its bit counter runs on across
both passes, so it starts k outputs into the settle-pass timing, where k is the number of settle
outputs modulo 4, and the delivery strobes fall on the settle strobe instants (timing section,
Rewind). Delivery sample j is therefore read at the instant of settle sample j + k, and its phase
must be the phase of that settle sample with the loop's settle corrections added. Without H_k the
delivery pass started k·F behind, which is 54° at 1 Mbps and 200 kHz with k = 3.

When the settle pass slid back so far that the first delivery output would lie more than half a
sample before the rewind sample, the Farrow moves the start on by one bit, four outputs, and reports
k + 4. The head start thus runs from 0 to 7, and H_4 to H_7 cover the moved starts. At 1 Mbps and
200 kHz the four added increments are 72°.

When the settle pass made more than 4,096 corrections, the record holds the estimate that takes the
held frequency error out of the corrections (specification, Acquisition and recovery) instead of
their plain sum, and H_k is added to it in the same way. H_k is summed from the held word, so the
restart lacks k times that word's error (0.03° for k = 7 and 1.2 kHz at 28.925 Mbps).

Against the phase that the delivery rewind sample would have had without the restart, the phase
steps back by the increments F_ext[55:24] of settle samples k + 1 to N − 1 and of the rewind sample
itself, N − k increments in all. With the frequency word held, as the carrier unit does during
settle, n increments sum to n·F + n(n−1)/2·R, with F the first of them and R = R_ext >>> 8. The
hardware adds the truncated words, so it needs no multiplier and differs from the closed form by
less than n LSB of phase (2^-32 turn each). The delivery pass thus starts with the carrier phase
reached at the end of the settle pass, minus nothing that the loop did not correct.

``i_lead`` is at most the number of settle samples after the first, which an assertion checks.

The delivery pass now starts with exactly the carrier phase that the settle pass reached, and that
phase was reached under the settle pass's own timing. A settle pass starts at an arbitrary bit phase,
and in ``make top-doppler_1m`` its strobes ran 0.26 to 0.30 bit early, as did the first strobes of the
delivery pass (0.31 bit). The apparent carrier phase of GMSK moves with the timing error, so the
carrier settled about 45° from the phase it takes once the track timing loop has removed the error.
When that happens in the delivery pass, the carrier loop moves by about 45° after the replay hold
ends. The excursion references restart at the first delivery sample, so they see this move as a
departure (38° at its peak, past the threshold), and the lock contrast dips. Frame 1 then carries
EXCURSION and LOWQ and frame 2 NOTRACK, and the case fails with 2 good frames against 3. Without the
head start, the delivery pass started 54° behind, which put it near the phase it would settle at by
chance, and the case passed. The cure is a delivery pass that starts on time (timing section), not
a phase error in the NCO. In ``make top-corner_quarter_rate_1m`` the deviation of the delivery pass after
the second lock reaches 40.5° about 9,200 samples in, and only frame 5, which is flagged NOTRACK and
SKIP anyway, carries EXCURSION. The three frames after it are good, as before the head start.

Sine, cosine and derotation
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The phase is rounded to a 12-bit angle a = round(phase/2^20) modulo 4096. A table of 1,025 entries
T[k] = round(32767·sin(πk/2048)), k = 0 to 1024, gives sin(2πa/4096) by quadrant folding (T[i], T[1024 − i],
−T[i], −T[1024 − i] for quadrants 0 to 3, i the low 10 bits), and the cosine is the sine of a + 1024.
The table is ``rtl/bgm_sincos_table.sv``, written by ``dv/unit/nco/gen_sincos_table.py``.

   I' = round((I·cos + Q·sin) / 2^15),   Q' = round((Q·cos − I·sin) / 2^15)

both saturated to 16 bits. The 12-bit angle limits spurs to about −72 dBc.

Latency
^^^^^^^

.. list-table::
   :header-rows: 1

   * - path
     - clocks
   * - ``i_valid`` to ``o_valid``, ``o_phase_valid``
     - 5
   * - ``i_est_load`` to new ``o_freq``
     - 15
   * - ``i_rescale`` to new ``o_freq`` and ``o_ramp``
     - 43
   * - ``i_ramp_load`` to new ``o_ramp``
     - 1

Verification
^^^^^^^^^^^^

``make unit-nco`` runs ``dv/unit/nco``. The bench holds its own model of the phase, F_ext, R_ext and
the coast means, written from this section, drives a new random correction on every clock and checks
the phase of every sample exactly and every derotated value against floating point. ``gen.py`` computes the expected rewind step-back with an
integer model of F_ext and R_ext, and the phase of every sample around 32 delivery restarts (head
starts 0 to 7 at four rates) with a NumPy model of the restart rule above. The proof runs with
``sby -f -d build/formal_nco formal/nco/nco.sby`` from the repository root. Its harness counts up
to seven settle samples itself and keeps ``i_lead`` within them.

.. list-table:: Results of the last run
   :header-rows: 1

   * - check
     - limit
     - result
   * - phase of 3,200 samples with random gaps and a random correction on every clock, across an
       estimate load, a ramp load and rescales by 1.5 and 2/3
     - exact
     - exact
   * - frequency and ramp words after each load
     - exact
     - exact
   * - derotation against floating point at the 12-bit angle
     - 3 LSB
     - 2 LSB
   * - reset and ``i_clear`` in mid traffic, then 200 samples each
     - exact
     - exact
   * - rewind step-back for N = 300, 1,000 and 4,000 with ramps of 5,000, −70,000 and 123,456
     - integer model
     - equal
   * - step-back against N·F + N(N−1)/2·R
     - N LSB
     - within N
   * - phase of every sample around a delivery restart, 1, 4, 10 and 28.925 Mbps at 200 kHz and
       3 kHz/s (signs mixed), head starts 0 to 7 (126° at most), settle passes of about 0.1 ms,
       random corrections
     - NumPy model
     - equal on 144,240 samples
   * - delivery restart with the held frequency 1.2 kHz off at 28.925 Mbps, 30° pulled in over
       11,570 settle samples, head starts 0 and 7
     - 1°
     - 0.00° for both
   * - coast after 9,000 samples (fewer than three blocks), after 13,000 more, and 6,000 samples
       after that coast, with F_ext pulled to a fixed word under random corrections and random gaps
     - model
     - F_ext kept, mean loaded, F_ext kept, phase of every sample exact
   * - SFDR, 4,096-point Blackman-Harris DFT of a full-scale tone
     - 70 dBc
     - 72.2 dBc
   * - phase continuity and the load sequencing invariants, k-induction
     - proof
     - passed (depth 4)

At the floorplan step of the unit flow that ``make pnr`` runs (ORFS for ASAP7), before placement and
without wires, the minimum clock period of ``bgm_nco`` was 1,453 ps against the 2,777 ps of 360 MHz,
with 30 % of the period taken by the port budget on ``i_corr`` and ``i_smp``. Synthesis gave 29,425
cells (3,326 µm²). Not run yet: timing after placement. The F_ext update, a three-operand 56-bit add in
one clock, is the path most likely to need splitting there.
