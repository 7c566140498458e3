Coarse frequency estimator
~~~~~~~~~~~~~~~~~~~~~~~~~~

The estimator finds the carrier offset before the carrier loop pulls in. It follows the square-and-DFT
method of "Design of a Fully Digital GMSK Demodulator for Telemetry Space Link" (section 2.4, Frequency
estimator). Squaring a GMSK signal with offset f_d gives spectral lines at 2·f_d ± R/2. We shift the
squared signal down by R/2 so that the upper line lands at 2·f_d, decimate it to 1.2 MS/s, transform a
window of N = 1,024, 2,048 or 4,096 samples and search the spectrum for the line as the last FFT pass
streams out. Neighbouring bins then give the fractional position of the line.

The unit is ``bgm_estimator``. It contains the front end (``bgm_est_front``), the FFT with its two RAM
banks (``bgm_fft``, ``bgm_fft_butterfly``), the streaming peak search (``bgm_est_peak``), two iterative
dividers (``bgm_est_divider``) and two generated constant tables (``bgm_twiddle_rom``,
``bgm_est_droop_rom``). Widths and types are in ``bgm_est_pkg``. The tables are written by
``dv/unit/estimator/gen_tables.py`` from the same functions that the NumPy model uses.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``i_cfg``
     - in
     - writer-side configuration. The unit reads ``dlog2``, ``est_size``, ``est_lead``, ``est_shift``,
       ``est_bin_lo``, ``est_bin_hi`` and ``est_thresh``.
   * - ``i_valid``, ``i_smp``
     - in
     - AGC output at 360/D MS/s, one sample every D clocks. Only ``i`` and ``q`` are used.
   * - ``i_collect``
     - in
     - while high and idle, every decimated value is written into the circular buffer
   * - ``i_start``
     - in
     - one-cycle pulse. Completes the window and transforms it. Ignored while ``o_busy`` is high (an
       assertion flags it in simulation).
   * - ``o_busy``
     - out
     - high from the cycle after ``i_start`` until ``o_done``
   * - ``o_done``
     - out
     - one-cycle pulse when the results below are updated
   * - ``o_valid``
     - out
     - the peak passed the validity test. Held until the next ``o_done``.
   * - ``o_freq``
     - out
     - EST_FREQ, signed. f_d = EST_FREQ · 300e3 / 2^31 Hz, positive for a positive carrier offset.
   * - ``o_peak``, ``o_mean``
     - out
     - the two metric values of the validity test, in equalized FFT magnitude units with 4 fraction bits

``i_clear`` returns the unit to idle, empties the buffer and restarts the front end. It does not touch
``i_cfg``. ``o_freq``, ``o_peak``, ``o_mean`` and ``o_valid`` go to zero on reset and on ``i_clear``.

Configuration
^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - field
     - format
     - meaning
   * - ``est_size``
     - 2 bits
     - N = 1,024, 2,048 or 4,096 for 0, 1 or 2. The reserved value 3 runs as 2.
   * - ``est_lead``
     - unsigned, samples at 1.2 MS/s
     - window start before the ``i_start`` pulse. Clamped to the samples collected so far and to N − 1.
   * - ``est_shift``
     - unsigned 32 bits
     - shift NCO phase step per 360 MHz clock, one turn = 2^32. Set round(R · 2^31 / 360e6) for bit
       rate R (5,965,232 at 1 Mbps, 23,860,929 at 4 Mbps, 59,652,324 at 10 Mbps). It does not depend on D.
   * - ``est_bin_lo``, ``est_bin_hi``
     - signed 13 bits
     - search range in bins of 1.2 MHz / N, negative for negative frequencies. Clamped to -N/2+1 and
       N/2-2. For ±200 kHz use ±ceil(400 kHz · N / 1.2 MHz): ±342, ±683, ±1,366. The mean is taken
       over the same range, so a range of a few bins around the line makes the line its own noise floor. With lo above hi
       after clamping there is no candidate, ``o_valid`` stays low and the other results read zero.
   * - ``est_thresh``
     - UQ8.8
     - linear peak-to-mean ratio for ``o_valid``. The recommended value is 1,283 (14.0 dB).
   * - ``dlog2``
     - 3 bits
     - D = 2^dlog2, used to normalize the CIC gain

The size, range and threshold are captured at ``i_start``. ``est_shift`` and ``dlog2`` act on the front
end at once, so a commit that changes them spoils an estimate in progress.

Front end
^^^^^^^^^

Every input sample z = I + jQ is squared and scaled to 16 bits: real part (I² − Q²) >> 9 and imaginary
part (2IQ) >> 9, with arithmetic shifts. With the AGC at a complex RMS of 512 LSB the squared signal has
a mean magnitude near 512, and the square of a full-scale input cannot exceed 16,384.

A sample flagged ``ovr`` enters the front end as a missing sample, so a zero goes into the integrators
in its place. A clipped sample squares to a point far from the square of the signal. After a strong
onset the AGC still holds the gain it set on noise and clips until its attack has taken the gain down.
In ``make top-doppler_1m`` that lasts about 12 µs, and the dumps of that time reach about 30 times the
usual magnitude. Left in, such values raise the mean far more than the line, and the first window of
that case fails the threshold at 30 dB. The dumps that lose samples this way only lose a little gain.

The shift NCO accumulates ``est_shift`` on every clock, valid or not, starting from zero after reset or
``i_clear``. The sample that arrives in clock t (counted from there) is multiplied by cos θ − j sin θ,
where θ is the top 8 bits of t · ``est_shift`` in units of 2π/256. The sine and cosine come from the
same quarter-wave table as the FFT twiddles (Q1.15, 32,767 for 1.0), of which the NCO uses every 16th
entry. The coarse phase left the model's peak-to-mean and error figures unchanged. The two product sums are shifted
right by 15 with truncation.

The decimator is a two-stage CIC by 300 that runs on the clock grid. Clocks without a valid sample feed
a zero into the integrators, so a dump falls every 300 clocks whatever D is. At D = 64 a dump interval
holds four or five samples. The two-stage response spans 600 clocks and its sum over samples taken every
D clocks is 90,000 / D to within the alias of the CIC at 360/D MHz, so the uneven count causes no gain
ripple. The dump value is shifted right by 17 − dlog2 and saturated to 16 bits, which gives a gain of
90,000 / 2^17 = 0.687 for every D. Integrators and combs are 33 bits wide and wrap. They are never
cleared, and the first two dumps after reset or ``i_clear`` are discarded (warm-up) because they carry
the start values.

The CIC passes the line at 2·f_d = ±400 kHz with a loss of 3.3 dB. The lower line, now at 2·f_d − R,
is attenuated by the CIC. At 1 Mbps it can alias into the search range about 14 dB below the wanted
line (at f_d near +100 kHz), and at 2 Mbps and above it stays at least 24 dB below it.

The dump of interval j (input clocks 300j to 300j+299) reaches the buffer in clock 300j + 308.

Collection and window
^^^^^^^^^^^^^^^^^^^^^

The buffer is bank 0 of the FFT, used as a circular buffer of N values. While idle with ``i_collect``
high, every dump is written and a fill count rises to N. The count drops to zero while ``i_collect`` is
low, when ``est_size`` changes and after every transform.

On ``i_start`` the window begins lead = min(``est_lead``, fill, N − 1) values before the first value
written in or after the cycle of the pulse, and the unit collects the remaining N − lead values. With
``i_collect`` low (an in-track rerun) the lead is zero and a fresh window of N values is collected.
Collection stops while the transform runs, because the FFT overwrites the buffer.

The lead covers the presence latency. The controller keeps ``i_collect`` high through the cycle of
the ``i_start`` that ends PRESENCE, so the window of an acquisition begins ``est_lead`` values before
the presence decision and overlaps it. The lead is counted in values at 1.2 MS/s, so a lead of 128
spans 107 µs at every rate. At 1 Mbps it can reach back past the onset into noise and into the
clipping of the AGC after the onset. The noise at the AGC target costs the window little, and the
clipped samples are left out by the front end.

FFT
^^^

The transform is a radix-2 decimation-in-time FFT over two single-port banks of 4,096 words of 2 × 20
bits. Pass p reads bank p mod 2 and writes the other bank. Every clock reads one word and writes one
word, so a butterfly takes two clocks. The butterfly reads its b operand first and shares two
multipliers over the two clocks (b.re·cos and b.im·sin, then b.im·cos and b.re·sin). Pass 0 reads the window in bit-reversed order starting at its
base address in the circular buffer, so the transform sees the window in time order. The last pass
writes nothing and streams bins b and b + N/2 together for b = 0 to N/2 − 1.

Butterflies use twiddles W = cos − j sin of 2π·j·2^(11−p)/4096 from the quarter-wave table. The product
b·W is rounded to 20 bits by adding 2^14 and shifting right by 15. Passes 0 to 4 keep full scale and
every later pass halves its outputs, rounding half up ((x + 1) >> 1). The gain is therefore 32 for a
line and 32/√N for white noise at every size.

The scaling keeps both extremes in range:

- A full-scale line gives at most 11,250 at the FFT input and 360,000 at the output, below the 20-bit
  limit of 524,287. An assertion in the butterfly checks every output.
- On noise alone at D = 1 the FFT input carries about 17 LSB RMS per component and the output about
  12 LSB, well above the rounding noise of the halving passes. At D = 64 the figures are near 130 and
  95 LSB.

Between passes the sequencer waits 11 clocks for the pipeline to drain.

.. list-table::
   :header-rows: 1

   * - N
     - collection at 1.2 MS/s
     - FFT alone, start to idle (clocks)
     - last window value to ``o_done``
   * - 1,024
     - 0.853 ms
     - 10,351
     - 10,407 clocks (28.9 µs)
   * - 2,048
     - 1.707 ms
     - 22,650
     - 22,706 clocks (63.1 µs)
   * - 4,096
     - 3.413 ms
     - 49,285
     - 49,341 clocks (137.1 µs)

The CIC adds its group delay of about 300 clocks between the last input sample of the window and the
last window value.

Peak search
^^^^^^^^^^^

The last pass gives bins b and b + N/2 together every second clock. The search takes the positive bin
in that clock and the negative one in the next, and keeps the running state (previous bin, history,
best candidate) separately for the two halves. Bins 0 and 1 are kept and fed again to the negative half
after its last bin, so the positions around zero are searched there. Each bin arrival goes through:

- the magnitude m = max(L, L − L/8 + S/2), with L and S the larger and smaller absolute component
  (within 3 % of the true magnitude);
- the half-bin metric h = (45/64) · mag(X(k) − X(k−1)) for position k − 1/2. For a line at a bin
  midpoint this recovers most of the 3.9 dB scalloping loss, and the factor brings the noise at half-bin
  positions to the level of the bins;
- the droop equalizer, which multiplies m and h by a gain g(abs(k)) from a 64-entry table (UQ1.8, 1.0 at
  DC, 1.73 at 600 kHz). g is 1/√P with P the noise floor shape of the two-stage CIC with all its
  aliases. It makes the noise floor flat, so each peak is compared with the noise level near it
  rather than with a band-wide mean that the droop pulls down.

Candidates are every bin in the range and every half-bin position between two bins in the range. The
largest metric wins, and on a tie the lowest position (so the negative half wins a tie between the
halves). The mean is the average of the equalized bin magnitudes over the range, o_mean = floor(16 · Σm
/ count), and o_peak = 16 · winning metric. The search runs as the last pass streams out. Nothing is
read back from the RAM.

Interpolation and result
^^^^^^^^^^^^^^^^^^^^^^^^

The interpolation starts from a centre bin kc and one side, towards kc + 1 or kc − 1:

- a bin winner is the centre, and the side is the one whose half-bin metric h is larger (the upper side
  on a tie);
- a half-bin winner takes the larger of its two bins as the centre (the lower one on a tie), and the
  other bin as the side.

With D the half-bin metric between the centre and its side and m45 = (45/64) · m(kc), the offset from
the centre is δ = floor(2^16 · max(D − m45, 0) / D), or zero when D is zero. For a noiseless line and a
rectangular window the neighbouring bin is in antiphase with the centre, so the magnitude of X(kc) −
X(kc±1) grows with the line's distance from the centre and δ is exact. Because D compares the two bins
in phase, noise in a small neighbour moves δ much less than in a ratio of magnitudes, and it rarely
picks the wrong side. A restoring divider gives one quotient bit per clock (38 clocks), and a second one
computes the mean at the same time.

EST_FREQ = (kc · 2^16 ± δ) · 2^(16 − log2 N), with the sign of the side. One bin is 585.9 Hz of 2·f_d
at N = 2,048, so f_d = (kc ± δ/2^16) · 600 kHz / N.

Validity is o_peak · 256 ≥ ``est_thresh`` · o_mean with o_peak above zero, evaluated with two partial
products and no divide. The second condition keeps an all-zero input (o_peak = o_mean = 0) from passing.

Peak-to-mean figures
^^^^^^^^^^^^^^^^^^^^

We ran the bit-true model (``make model-margin``, which runs ``dv/unit/estimator/margin.py``) at Eb/N0 = 5 dB, N = 2,048 and a range of
±683 bins. The signal cases put the line at the bin midpoint nearest +400 kHz or −400 kHz
(f_d = ±199,951 Hz), with a 3 kHz/s ramp, on 16 seeds alternating between the two edges. The noise cases
use 16 other seeds. The AGC output is modelled as white noise over the decimated band plus the GMSK
signal, scaled to a complex RMS of 512 LSB and rounded to 12 bits. The figures are 20·log10 of the
peak-to-mean ratio.

.. list-table::
   :header-rows: 1

   * - rate, D
     - search
     - signal minimum
     - noise maximum
     - margin
   * - 1 Mbps, 64
     - bins only
     - 11.5 dB
     - 11.2 dB
     - 0.3 dB
   * - 1 Mbps, 64
     - bins, half bins, equalizer (built)
     - 16.1 dB
     - 11.0 dB
     - 5.1 dB
   * - 4 Mbps, 16
     - bins only
     - 17.1 dB
     - 12.6 dB
     - 4.5 dB
   * - 4 Mbps, 16
     - bins, half bins, equalizer (built)
     - 21.9 dB
     - 12.2 dB
     - 9.8 dB
   * - 10 Mbps, 8
     - bins only
     - 22.9 dB
     - 12.3 dB
     - 10.6 dB
   * - 10 Mbps, 8
     - bins, half bins, equalizer (built)
     - 27.6 dB
     - 11.5 dB
     - 16.1 dB

The other sizes, with the built search (``margin.py 10`` and ``margin.py 12``, same conditions and
ranges of ±342 and ±1,366 bins):

.. list-table::
   :header-rows: 1

   * - N
     - rate
     - signal minimum
     - noise maximum
     - largest error, edge runs and sweep
   * - 1,024
     - 1 Mbps
     - 11.7 dB
     - 11.3 dB
     - 172 Hz
   * - 1,024
     - 4 Mbps
     - 19.5 dB
     - 10.9 dB
     - 56 Hz
   * - 1,024
     - 10 Mbps
     - 24.2 dB
     - 10.1 dB
     - 29 Hz
   * - 4,096
     - 1 Mbps
     - 19.5 dB
     - 11.9 dB
     - 14 Hz
   * - 4,096
     - 4 Mbps
     - 25.8 dB
     - 11.0 dB
     - 7 Hz
   * - 4,096
     - 10 Mbps
     - 30.5 dB
     - 12.0 dB
     - 5 Hz

The half-bin search and the equalizer each add about 2.5 dB at 1 Mbps. The largest frequency error over
these edge runs was 32 Hz at 1 Mbps, 16 Hz at 4 Mbps and 10 Hz at 10 Mbps.

A sweep over 21 offsets from −200 kHz to +200 kHz (3 kHz/s ramp, two seeds each) gave the accuracy
below. An interpolation on the ratio of neighbouring magnitudes, which we tried first, gave up to
156 Hz at 1 Mbps because noise in a small neighbour often picked the wrong side.

.. list-table::
   :header-rows: 1

   * - rate
     - largest error in f_d
     - lowest peak-to-mean
   * - 1 Mbps
     - 35 Hz
     - 15.4 dB
   * - 4 Mbps
     - 29 Hz
     - 22.8 dB
   * - 10 Mbps
     - 15 Hz
     - 27.8 dB

We also tried combining both lines of the squared signal, with a second transform shifted by +R/2 and
the two magnitude spectra added (floating point, bins only). At 1 Mbps this gave 12.2 dB with signal
against 9.2 dB on noise, so it adds about 2.8 dB of margin. It needs a second transform and twice the
buffer, which misses the 0.063 ms budget at 4 Mbps and does not fit at N = 4,096, so it is not built.

Threshold guidance
^^^^^^^^^^^^^^^^^^

The noise-only maximum does not depend much on N or the rate. Over the 48 noise runs at N = 2,048 it was
12.2 dB, against a lowest signal value of 16.1 dB (at 1 Mbps). We recommend 14.0 dB (``est_thresh`` =
1,283) and a range of 13 to 15 dB.

N = 1,024 leaves no margin at 1 Mbps (11.7 dB with signal, 11.3 dB on noise), so software must use
N = 2,048 or 4,096 below 4 Mbps.

Verification
^^^^^^^^^^^^

``make unit-estimator`` runs ``dv/unit/estimator``. ``gen.py`` writes stimulus and expected values from
the bit-true NumPy model ``est_model.py``, which was written from this section. The bench checks:

- the FFT on its own, bit-true against the model for all three sizes, with random data, a strong line
  and a random window base;
- twelve full estimates, bit-true on o_freq, o_peak, o_mean and o_valid, and within 100 Hz of the true
  offset at the window centre where there is a signal: 4 Mbps at both edges at a bin midpoint under a
  3 kHz/s ramp, 1 Mbps at both edges likewise, 10 Mbps at −73.1 kHz with N = 1,024 and at 151.3 kHz with
  N = 4,096, noise alone at 4 Mbps (with a search range past ±N/2 that must be clamped) and at 1 Mbps,
  both rejected, and an all-zero input, where every metric ties and the lowest bin must win;
- the search range: an 11-bin range around the line, a range that misses the line, and a range that
  clamping leaves empty;
- the lead: 256 values, a lead clamped to the 49 values collected with the start pulse in the cycle of a
  buffer write, a lead of 2,047 over a wrapped buffer, and in-track reruns with no lead;
- a 1 Mbps onset at 30 dB, 17 µs before the start, with a lead of 128 values that reaches 90 µs back
  into noise and an AGC gain that clips the first samples of the signal and then eases back. The case
  generator requires the model's estimate to be valid, and to be invalid with the clipped samples left
  in;
- reset in the middle of a transform, a start in the first cycle after reset, and ``i_clear`` in the
  middle of collection;
- the time from the last window value to ``o_done`` against the table above.

The run takes about 21 s of simulation. Only two noise seeds run in RTL. The 16-seed figures above come
from the model, which the RTL matches bit for bit on every case run.

A generic Yosys synthesis of the unit (flattened, with the banks mapped to fakeram macros) gives about
36,600 cells and eight 2,048 × 39 macros. The largest parts are the front end (about 13,600 cells, four
16 × 16 and three 12 × 12 multipliers at the full clock rate), the peak search and the butterfly.

Not run: N = 4,096 at 1 Mbps in RTL, a top-level acquisition with this unit, gate-level simulation,
ASAP7 mapping and timing closure. The butterfly multiplies 20 × 16 bits and adds 37 bits in one stage,
slightly more than the per-stage budget, and is the first place to look if timing fails.
