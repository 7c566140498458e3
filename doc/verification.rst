Verification
============

The demodulator is verified at the top level against one floating-point reference model. The model and
the testbench were written from the specification, the interface and the register map, without reading
the RTL. Where the design and the specification disagree, the specification decides, and the failure is
reported as a case with its stimulus, the expected result and the result seen.

Reference model
---------------

The model lives in ``dv/model`` (Python 3.11, NumPy and SciPy).

- ``gmsk.py`` is the transmitter. Frames are a marker of 16 to 64 bits followed by the payload, with the
  frame length a multiple of 8. The first 32 payload bits carry the frame number (16 bits) and its
  CRC-16 (CCITT, initial value 0xFFFF), XORed with 0x5A3C96E1. The rest of the payload is random. Data bits d[k] (bit 1 sent as -1) are precoded as
  a[k] = (-1)^k·d[k]·d[k-1] and modulated with h = 0.5 and a Gaussian frequency pulse of BT = 0.25.
  The phase is built from the closed-form Gaussian phase pulse, evaluated at every 360 MHz sample, so
  any bit rate from 1 to 90 Mbps works with a fractional number of samples per bit.
- ``channel.py`` adds the signal onset, carrier offset and ramp, frequency steps, ramp steps
  (``ramp_steps``, a change of the ramp in Hz/s from a given time), phase jumps, fades, dropouts
  (signal removed, noise kept, or with ``hold_level`` the noise raised to the total power of signal
  and noise, so that the input level does not move), saturating bursts (the whole input raised by a level in dB),
  AWGN from the first sample at a given Eb/N0, a static DC offset on I and Q (``dc_offset``, as
  fractions of full scale, added at the converter from the first sample) and the 12-bit ADC with its
  overrange flag. A blank (``blanks``, start and length) replaces the converter output with exact
  zeros on I and Q, without noise or DC and with the overrange flag low, as a down-converter sends
  when it loses its antenna chain.
- ``receiver.py`` is a float receiver of the same architecture: decimation to 4 to 8 samples per bit,
  the square-and-DFT coarse estimate, a cubic Farrow resampler to 4 samples per bit, derotation, the
  Laurent C0 matched filter, the Costas loop with the every-sample detector in pull-in and the per-bit
  active-arm detector in track, a timing loop, the three-tap Wiener equalizer and sign decisions. Both
  loops have the specified feedback delay of 32 samples.
- ``quality.py`` holds the float model's BER against Eb/N0 and derives from it the error bound of
  every frame and the stretches of a fade that must be flagged (see the scoreboard below).
- ``loops.py`` holds the bilinear-transform loop design and measures the slopes of the detectors on a
  clean signal. ``scenario.py`` builds the transmitted segments and the channel of a case.
- ``program.py`` turns a case into register writes: D, ``FARROW_RATIO``, ``NCO_SCALE``,
  ``EST_SHIFT``, the estimator window and threshold, the carrier and timing gains from the
  bilinear-transform equations of the carrier and timing sections, marker, frame length and controller
  timeouts. Every field position and unit conversion sits in this one file.
- ``case.py`` writes a case folder, ``yardstick.py`` runs the float receiver for the BER and jitter
  yardsticks, and ``targets.py`` writes the seeded case sets of the measured targets and judges their
  logs.

The input is scaled so that signal plus noise after the onset has an RMS of 256 LSB per component
(-18 dBFS). The clipping probability is then negligible at every Eb/N0 we use, and the signal alone
peaks at 362 LSB.

The float receiver uses an ideal AGC (the C0 output is scaled to unit symbol amplitude), an arm-parity
decision from leaky arm energies, and the timing detectors of the timing section: a Gardner detector on
the squared C0 output, averaged over eight bits, in pull-in, and a Gardner detector on the active arm in
verify, track and hold, as in the RTL. The squared detector can be kept in track for comparison
(``--track-ted squared``). The model is a yardstick for BER and carrier jitter, not a bit-true model of
any unit.

Case folders
------------

``case.py CASE.json FOLDER`` writes:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - File
     - Contents
   * - ``stim.bin``
     - One 32-bit big-endian word per clock: overrange at bit 24, I at 23:12, Q at 11:0
   * - ``frames.txt``, ``payload.bin``
     - Index (the frame number), first and last sample, payload length, completeness and error bound
       of every transmitted frame, and the payload bits packed first bit in the MSB
   * - ``writes.txt``
     - Register writes from reset to enable, as offset and value
   * - ``actions.txt``
     - Timed bench actions: APB writes and reads, soft and hardware resets, closes, backpressure
       changes and stalls
   * - ``events.txt``
     - True onset, dropouts, fades, bursts, phase jumps, frequency steps and rate changes
   * - ``expect.txt``
     - The checks the scoreboard applies to this case
   * - ``blank_checks.txt``
     - Start, end and checks of every blank (empty without one)
   * - ``triggers.txt``
     - Events placed by controller state and their checks (see below)
   * - ``noise.bin``, ``level.bin``
     - The noise of ``stim.bin`` without the signal, alone and raised to the input level, written only
       for a case with a dropout or noise trigger
   * - ``bench.txt``
     - Sample count, backpressure percentage, seed, drain time, status poll interval and, when the case
       sets one, the lock-bit poll interval

All times in the files are in samples, that is clocks from the first streamed sample. Nothing of the
folder is committed. The cases themselves are small JSON files in ``dv/tests/cases``.

The presence detector learns its noise floor over the first eight windows after enable (about 182 µs
at 10 Mbps and 1.46 ms at 1 Mbps), and a signal that is already there is never detected. Every case
therefore places the onset after that warm-up, and the reset cases set a short blind-retry timeout
(``TO_PRESENCE``) so that the block reacquires a signal that is already present.

Testbench
---------

The bench is ``dv/tb/tb_bgm_top.sv`` with the classes of ``dv/tb/bgm_tb_pkg.sv``. It uses plain
classes and one interface with a clocking block, and it reads the case folder given by ``+case=``.

- The sample driver streams ``stim.bin`` into ``i_smp_*``, one sample per clock.
- The APB driver performs setup and access phases and checks ``PSLVERR``. After every hardware reset
  it presents a read of ``ID`` in the first cycle after reset and then reads ``CTRL`` and
  ``IRQ_STATUS`` back to back, which must both read 0. After a soft reset it polls ``STATUS.BUSY``
  and reads ``ID`` right after it clears.
- The AXI4-Stream sink drives ``i_tready`` from ``$urandom`` with the case seed and a percentage,
  plus timed stalls, and collects beats into frames.
- A status monitor polls ``STATUS`` and ``IRQ_STATUS`` every 5 µs and records the controller state,
  and the estimate and NCO frequency at the first PULLIN and the first TRACK. The bench enables every
  interrupt and never clears one, so ``o_irq`` must be high once any status bit is.
- The log gets a ``STATUS`` line at the first poll and at every poll that changes one of its fields
  (state, ``PRESENCE``, ``CAR_LOCK``, ``TIM_LOCK`` and ``FRAME_LOCK``), with the sample index of the
  poll. The last line before a sample therefore gives every field at that sample to within one poll.
  The checks of the bench work on the record of every poll, and the judges after the bench read these
  lines.
- A case without a signal can set ``lock_poll_us`` under ``bench``. A second poller then reads
  ``STATUS`` at that interval through the whole run, and every ``STATUS`` read of either poller must
  show ``CAR_LOCK`` and ``TIM_LOCK`` clear. The run prints the first 20 reads that show a lock bit and
  fails at the end with their count. It also fails when the poller made no read.
- A case can list ``STATUS`` bits that must read clear at every poll of a stretch
  (``status_low``), for example ``TIM_LOCK`` while the signal is replaced by noise.
- When a case asks for it, the status monitor's record is also checked against the state bounds:
  no timed state may be seen in consecutive polls for longer than its timeout plus one poll
  interval. Since a poll can miss a short exit and re-entry, a run of polls only bounds the time in
  a state from below. A case that aims an event at a controller state also checks that the state
  was seen just before the event, so that it fails rather than testing something else when the
  timing of acquisition moves.
- The scoreboard takes the hard bit of each soft value (sign bit, negative is 1), matches every received
  frame against the transmitted payloads and checks order, loss, duplication, status and counters.

A frame is flagged when any of ``TUSER[8:0]`` or ``TUSER.SKIP`` (bit 12) on its last beat is set,
so a frame with SKIP is never good. Every received frame is identified by the number in its first
32 bits. A number that fails its CRC is not used. The frame is then placed by its payload on the
transmitted frame of its length, from four before the expected frame to 64 after it, that it matches
with the fewest wrong bits, and a tie goes to the expected frame or the nearest after it. A frame
with more wrong bits than a fifth of its length matches nothing. A good frame that matches nothing
fails, and a flagged one is left unplaced. Because the field has a Hamming distance of 4, up to three
wrong bits never turn one frame number into another. A good frame must have the length of its transmitted
frame and must not repeat a frame already delivered good or come before one already identified by its
number.

A good frame may carry no more wrong bits than the channel explains. ``quality.py`` gives each bit of
the frame the float model's BER at the bit's Eb/N0 after fades and dropouts, less a margin of 1 dB
(twice what ``make top-ber`` allows the design). Bits in a saturation burst and the 2 µs after it, and
the 64 bits after a phase jump, count 0.5. The bound is the upper quantile of a Poisson count with the
sum of these as its mean, at a probability of 1e-6 per frame. It is 0 for every frame at 30 dB and at
14 dB still 0 or 1. A case with ``exact_bits`` set holds every good frame to 0 instead. The BER is the
``make model-yardstick`` table from 5 to 8 dB and Q(sqrt(2·0.885·Eb/N0)) above it, which fits the 6 to
8 dB points within 4 %. Below 5 dB the factor is 0.77, fitted to the 5 dB point. The cases of
``make top-ber`` and ``make top-jitter`` set ``frame_bound`` false and only count the frames over
their bound, because a timing slip at 5 dB is part of what they measure.

A transmitted frame that is missing between two delivered frames, good or flagged, must be reported
in one of these ways:

- a hardware reset, a soft reset or a disable came between them,
- the later frame carries ``SKIP`` (a frame synchronizer search passed over it) or ``GAP`` (samples
  were dropped, for example the acquisition samples of the old configuration that a rewind never
  replays after a commit),
- the frame delivered just before the missing frames carries ``ABORT``.

Flagged frames left unplaced between the two delivered frames stand for any of the frames between
them, in order, and their own ``ABORT``, ``SKIP`` and ``GAP`` count where they stand. The check passes
when at least one such placement leaves every run of missing frames reported. An unplaced frame may
also stand for no frame, because a flagged frame can be noise.

A missing frame is found by the frame numbers in the payload. In a case whose onset lies in the run at
4 Mbps or below, the same rule covers the frames from the first after the onset up to the first
delivered frame. This is the ring's "no bit lost" at the onset. At higher rates matching starts at
the first frame received, since the ring holds less than the acquisition time (1.46 ms at 10 Mbps) or
is not used (D = 1). A case can still ask for the rule with ``align_onset``. The 10 Mbps acquisition
cases below do, because a 1,024-point estimate reaches TRACK about 1.03 ms after the onset, inside the
ring, and a head lost to a longer acquisition must be reported by ``GAP`` like any other loss.

At the end of every case the bench reads ``CNT_FRAME_SKIP``. It counts each search past its limit
once, and the SKIP of that search reaches the next delivered frame, so the count less the frames
delivered with ``SKIP`` since the last hardware reset must be 0 or 1. A nonzero count needs
``IRQ_STATUS.FRAME_SKIP`` set. A read answered with ``PSLVERR`` fails the case.

Assertions in the bench module check that a beat is held with ``TDATA``, ``TLAST`` and ``TUSER``
stable until ``TREADY`` and that ``TVALID``,
``PREADY`` and ``o_irq`` are low while reset is seen and in the first cycle after it. A watchdog stops
the run a fixed number of cycles after the stimulus and drain time. The sink also checks that
``TUSER`` is zero on every beat that is not last. The bench ends with ``TEST
PASSED`` or ``$fatal``.

The event bench (``dv/tb/bgm_tb_events.sv``, included in the package) reads ``event_checks.txt``,
which ``scenario.py`` writes from a case's ``event_checks``. It keeps every packet with the
transmitted frame it matches best (within a fifth of its bits) and every raw beat, and checks at the
end:

- A frame listed to be flagged must not come out good. A dropout lists every frame it overlaps and
  the frame whose trailing marker it touches.
- Every complete frame in a stretch must come out as a packet. Between two packets that match frames
  m1 and m2 there must be at least m2 − m1 − 1 packets that match nothing.
- After each dropout, TRACK with carrier, timing and frame lock must return on a marker found after
  the return (see relock below) within the bound, and hold up to the next dropout or the end of the
  run.
- Timed reads must return the value given.
- Detection times: from the ring read of an event (see below) to the first poll that shows carrier
  or timing lock low and to the first poll in HOLD, and from the event itself to the first flagged
  beat or packet. A poll every microsecond gives their resolution.
- The strict raw check places each run of unflagged beats on the transmitted bits in one of the four
  forms, carrying the bit position across flagged beats with a slip of up to 16 bits. A run of six or
  more beats may change form, a shorter one keeps the last. A beat of a run that does not fit is a
  wrong bit without a flag. Unlike the alignment above, it does not forgive wrong beats that follow a
  flagged one.

The blank bench (``dv/tb/bgm_tb_blank.sv``, also included in the package) reads
``blank_checks.txt`` and checks each blank at the end of the run:

- The poll before the blank shows TRACK with carrier, timing and frame lock.
- A blank at least as long as the loss-of-signal bound of the timing section (``blank_loss_us``)
  must show lock low and HOLD at a poll within the bound of its ring read. A shorter blank need not
  end the lock.
- Locks and frame sync must return within the case's bound (``blank_return_us``) of the end of the
  blank. The return is the first poll at or after the relock from which TRACK with carrier, timing
  and frame lock holds up to the next blank or the end of the run.
- Every delivered bit sent from the start of the blank until lock returns must be flagged. Lock
  returns at the first poll after the blank that shows TRACK with carrier and timing lock. The bits
  sent up to the poll before it, less 16 bits for the path from the input to the ring read, were
  read without lock. When a rewind is seen, the bits after the blank are replayed under lock, so
  then only the blank itself counts. In framed mode no frame holding such a bit, its trailing
  marker included, may come out good. In raw mode no unflagged beat placed by the strict raw check
  may hold such a bit, and an unflagged beat delivered within 320 bits of the stretch that the check
  could not place fails the case.
- ``CNT_LOCK_LOSS`` must be at least the number of blanks that outlast the bound, and at least the
  number of HOLD stretches seen in the polls. ``CNT_TIMEOUT`` must count a HOLD timeout for each
  blank that outlasts the bound plus ``TO_HOLD``. The matching ``IRQ_STATUS`` bits must have been
  seen.

Timed actions
~~~~~~~~~~~~~

A case lists its register accesses and resets under ``actions``, each at a time ``at_us`` from the
first streamed sample. The bench runs them in list order, one after the other, and fails when an
action has not started by the end of the run. ``startup_enable`` set to false leaves ``ENABLE`` out
of the startup writes, so that the case starts disabled.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - ``kind``
     - Action
   * - ``write``, ``refused``
     - ``reg`` (or ``offset``) written with ``value``, refused with ``PSLVERR`` for ``refused``
   * - ``read``
     - ``reg`` read and checked against ``value`` under ``mask`` (all bits)
   * - ``soft_reset``, ``disable_close``
     - A soft reset or a disable, then ``STATUS`` polled until ``BUSY`` clears and ``ID`` read at once
   * - ``close``
     - ``CTRL`` written with ``value`` while the datapath is held clear, see below
   * - ``hw_reset``
     - ``i_rst_n`` low for ``cycles`` clock edges, ``ID`` read in the first cycle after it and the
       startup writes again. With ``in_lock`` the bench first reads ``STATUS``, which must show
       TRACK with carrier, timing and frame lock, and a good frame must have come since the last
       reset.
   * - ``ready``, ``stall``
     - ``TREADY`` duty in percent, or ``TREADY`` low for ``length_us``

The ``close`` action checks the close sequence against the cycle steps of the register map. Nothing
is open while the datapath is held clear, so the registered ``o_closed`` of the frame synchronizer
rises in the second cycle after the write's access cycle t, the output is already drained, and
``BUSY`` reads 0 from t+4. The bench reads ``CTRL`` in cycle t+1, which must show ``SOFT_RESET``
and the written ``ENABLE``. It then reads ``STATUS`` set up in cycle t+``clear_cycles``, the first
cycle after the clear step, and ``IRQ_STATUS`` right after it. ``BUSY`` must read 0, the state IDLE
when ``ENABLE`` is 0, and ``CLOSE_DONE`` set. ``CLOSE_DONE`` must be clear before the write. A
close that is still busy is followed for 20 µs, so the log shows whether it ends at all. The cases
use ``clear_cycles`` 4.

Events placed by controller state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An event that is aimed at a controller state cannot be placed by time, because any change to
acquisition moves it out of that state. Such events are listed under ``triggers`` and started by the
injector (``dv/tb/bgm_tb_inject.sv``). It reads ``STATUS`` over APB at its own interval, as software
would, and starts the event a set time after the read that shows the state. The stimulus is rendered
beforehand, so the injector acts on the streamed samples:

- a dropout switches to the same noise without the signal (``noise.bin``),
- a noise replacement switches to that noise raised to the input level of signal and noise together
  (``level.bin``), so that the AGC sees no change,
- a blank drives exact zeros,
- a phase jump or a carrier step rotates every later sample, noise included, and rounds and clips
  the result to 12 bits, setting the overrange flag where it clips.

Both noise streams are drawn with the stimulus, sample for sample, and are written only for a case
with a dropout or noise trigger. Triggers are armed one at a time in list order, each when the one
before it has ended (or started, with ``anchor`` set to ``start``). A trigger that never fires fails
the case. Time placement stays where the time itself is tested, for example a fade, a burst, a
commit tied to a rendered rate change, or an event placed on a marker bit. Events in steady TRACK,
at least 300 µs after the first TRACK of the run without them, and the 1 Mbps acquisition-state
dropouts are still placed by time as well.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Key
     - Meaning
   * - ``kind``
     - ``dropout``, ``noise``, ``blank``, ``phase_jump`` or ``freq_step``
   * - ``state``
     - State of ``STATUS.STATE`` that fires the trigger. Without it the delay counts from arming.
   * - ``occurrence``
     - Entry into the state that fires it, counted from arming (1). A poll that shows the state after
       one that did not is an entry, and so is the first poll.
   * - ``after_us``
     - Delay from that poll to the first touched sample (0)
   * - ``poll_us``
     - ``STATUS`` read interval of the trigger (1)
   * - ``stay``
     - ``STATUS`` must still show the state at the first touched sample (true)
   * - ``anchor``
     - ``end`` or ``start`` of the trigger before, where this one is armed (``end``)
   * - ``length_us``, ``deg``, ``hz``
     - Length of a dropout, noise or blank, and the size of a phase or carrier step, which is kept to
       the end of the run
   * - ``expect``
     - Checks measured from this trigger, in the table below

The touched range runs from the first to the last touched sample, and for a phase or carrier step
over the 64 bits after it. Every check below is measured from that range:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - ``expect`` key
     - Check
   * - ``flag``
     - No frame whose samples, its trailing marker included, meet the range may come out good. It may
       be flagged, or lost if the loss is reported. In raw mode no unflagged beat placed by the strict
       raw check may hold a bit sent in the range. On by default.
   * - ``loss_us``, ``hold_us``
     - ``CAR_LOCK`` or ``TIM_LOCK`` low, and HOLD, read within the bound of the ring read of the
       first touched sample
   * - ``relock_us``
     - Relock within the bound of the end of the range
   * - ``good_after``, ``good_after_us``
     - At least that many good frames whose first sample is sent that long or more after the end
   * - ``state_within``, ``no_state_within``
     - Lists of a state and a time. The state must (or must not) be read from the first touched
       sample to that time after the end.

Good frames outside the range are held to their bound as in every case, so they must be exact where
``exact_bits`` is set. ``case.py`` writes the triggers to ``triggers.txt`` in samples.

The ring read of an event is the clock at which ``probe_ring_rd_index`` first reaches the value that
``probe_ring_wr_index`` held when the event's first sample was driven. The bench records both
probes every 16 clocks. During the drain after the first lock the loops see a sample up to the replay
lag after it was written, so every lock-loss bound (of a trigger, a blank or a detection time) counts
from the ring read, and only polls from the ring read on are taken. Since the write index is taken
as the sample enters the block, the ring read can come a few samples early, which only makes the
bound stricter. The flag checks still count from the send time, so every bit sent over the fault
must be flagged.

A relock must rest on a marker found after the signal returns. The flywheel of the frame
synchronizer can hold frame lock through a dropout, so one poll in TRACK with frame lock proves
nothing. The relock is the first poll in TRACK with carrier, timing and frame lock that comes

- after a poll that showed frame lock low once the fault reached the loops, and after the ring read
  of the return,
- after the ring read of the leading marker of the first good frame sent after the return, or
- after the ring read of the end of a trailing marker sent after the return, where the frame that
  this marker ends is delivered in TRACK with all three locks, without ``MISSED``, ``SLIP`` or
  ``ABORT``, and with the ``ROT`` of the last frame delivered before the fault.

The third form covers a flywheel that holds through the fault and then finds its next marker. The
frames around the return span the fault and are flagged, so the only sign of that marker is the
clear ``MISSED`` bit of the frame it ends, which is read ``FLAG_LAG`` bits later. A flywheel that
holds without finding its markers sets ``MISSED`` on those frames and meets none of the forms. The
trailing marker must be sent before the next loss of signal.

In raw mode there is no frame lock, so carrier and timing lock stand in for it, and where they never
fell the relock is the first poll in TRACK after the ring read of the return. The relock checks of
time-placed dropouts (``relock_within_us``, ``recovery_within_us`` and ``recover_within_us``) and
the return check of the blank bench use the same rule.

The verify fallback case shows the form:

.. code-block:: json

   "triggers": [{"kind": "dropout", "state": "VERIFY", "after_us": 40, "length_us": 100,
                 "expect": {"state_within": [["REACQUIRE", 100], ["TRACK", 2500]]}}]

``make top-relock-missed`` checks that the rule refuses a missed marker. ``dropout_markers_1m``
relocks only on the trailing marker of frame 9. The target runs it with ``+relock_missed``, which
makes the bench read every delivered frame as ``MISSED``, and the case must then fail on that relock
alone. It also runs ``dv/tests/selfcheck/dropout_bad_marker_1m.json``, the same case with that
marker corrupted by the model (``bad_markers`` lists frames whose leading marker is sent with half of
its bits inverted), which must fail on the relock as well.

With ``+phase_dump=FILE`` the bench writes the ring read index and NCO phase of every sample that
carries ``probe_nco_phase_valid``. The jitter target compares this phase with the true carrier phase of
the channel at the same ring index.

Random scenarios
----------------

The directed cases above are joined by seeded random scenarios. ``make top-random-<seed>`` runs one
seed in three steps, all in ``$(BUILD)/top/random-<seed>``:

- The bench is started with ``+draw=<seed>``. It randomizes a ``bgm_scenario`` object
  (``dv/tb/bgm_tb_scenario_pkg.sv``) seeded with the seed and writes it as a case JSON.
- ``case.py`` renders the JSON into a case folder like any directed case.
- The bench runs the folder. ``bench.txt`` carries ``random 1``, which turns on the stimulus the
  bench draws itself during the run.

``make top-random SEEDS=N`` runs seeds 1 to N in parallel outside the suite. The suite runs the
seeds listed in ``RANDOM_SEEDS`` in the Makefile.

The scenario object holds the link and the order of events as ``rand`` fields with constraints.
Verilator mishandles array size constraints, so only the counts are random variables and the event
list is built in ``post_randomize``. Verilator solves the constraints with ``z3`` at run time, so the
draw fails (and the seed with it) on a machine without ``z3``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Field
     - Range
   * - Bit rate and D
     - 1 to 90 Mbps, D a power of two with 4 to 8 samples per bit, so both choices are drawn at the
       boundary rates
   * - Carrier
     - offset within ±200 kHz, ramp within ±3 kHz/s, random phase and timing offset
   * - Eb/N0
     - 14 to 30 dB. Good frames are held to the channel's error bound, which is 0 or 1 outside a
       fade
   * - Onset
     - 50 to 300 µs after the presence warm-up of eight windows
   * - Estimate
     - 1,024 or 2,048 points, always 2,048 below 4 Mbps
   * - Marker
     - 16 to 64 bits in steps of 8, random value
   * - Frame length
     - multiple of 8, payload at least ``MIN_PAYLOAD_BITS``, 40 to 400 µs long and at most 16,384 bits
   * - Output mode
     - raw in one scenario of four
   * - Events
     - one to four of: a fade (10 to 20 dB, 30 to 150 µs), dropouts (100 to 200 µs), phase jumps
       (90°, -90° or 180°, only ±90° in raw mode), saturation bursts (+20 to +30 dB, 10 to 40 µs),
       bench slots, backpressure stalls (20 µs to 3 ms), and at most one reconfiguration, placed last
   * - Reconfiguration
     - the transmitter changes rate (within a factor of 4), framing or both, and the commit is written
       200 µs before to 100 µs after the change

A tolerance of 3 on a 16-bit marker accepts about one random 16-bit word in 23 in some form, so the
synchronizer keeps opening false frames and does not lock within a run. The tolerance is therefore
drawn from 0 to ``marker_len/8 - 2``, and a 16-bit marker only comes with frames of up to 2,048 bits.

The events are laid out after the first lock, each in a stretch long enough to recover and carry three
frames and the flag lag. Recovery allows a blind retry of 400 µs, the estimate and 1.5 ms for pull-in
and verify after resets, dropouts and reconfiguration, and 0.3 to 1 ms after the other events.

Stimulus drawn by the bench
~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``TREADY`` duty changes every 20 to 300 µs between 100, 90, 60, 30, 10 and 5 %, until the last
  stretch of the run, which is always ready.
- About every second status poll makes one more access of a random kind: a read of any readable
  register, a write and a read of an unmapped or misaligned address (``PSLVERR`` expected for both),
  a write to a read-only register (``PSLVERR``, ``ID`` unchanged), a write with no byte strobe to a
  read-write register (no error, value unchanged), ``C0_ADDR`` and ``C0_DATA`` including taps 21 and
  above, a write that clears ``CNT_FALSE_LOCK``, ``CNT_EST_FAIL`` or ``CNT_TIMEOUT``, and a read of
  every counter.
- A bench slot starts with one of: a soft reset, clearing ``CTRL.ENABLE``, a hardware reset of 2 to 20
  cycles, or a gains commit.
- A backpressure stall holds ``TREADY`` low for a drawn time. In half of them a gains commit is
  written halfway through the stall.
- A gains commit changes both carrier and timing gain mantissas by about 6 %, writes ``COMMIT`` and at
  once writes ``COMMIT`` again together with ``CLEAR_COUNTERS``.

Every reset is followed by an access in the first cycle after it ends: the ``ID`` read on the edge
that releases ``i_rst_n``, and after a soft reset or disable the ``STATUS`` poll that finds ``BUSY``
clear and the ``ID`` read right after it.

Random checks
~~~~~~~~~~~~~

On top of the checks of the directed cases:

- Every read of a read-write register returns the value last written under its field mask, starting
  from the reset values of the register package. Reserved bits of every register read as 0.
  ``RING_LEVEL`` never exceeds 65,536 and a counter never goes back except after a clear or a
  hardware reset.
- The second commit of a gains commit must get ``PSLVERR``, and ``CNT_FRAME_GOOD`` must not be
  cleared by it. The commit must then complete with ``COMMIT_DONE``.
- When ``BUSY`` clears after a soft reset or a disable, no frame may be open at the port, a close from
  frame lock in TRACK or HOLD must have ended a frame with ``ABORT`` (raw mode: a close beat),
  ``CLOSE_DONE`` must be set and, after a disable, the state must be IDLE.
- After a stall in TRACK whose ring samples exceed 1.2 times the ring plus what the output FIFO, the
  frame queue and the pipeline still take, ``CNT_OVERFLOW`` must have grown. A stall of less than half
  the ring must not overrun it.
- At least one good frame must have been sent between the end of each recovery and the end of its
  stretch. Frames spanning the start of a dropout, a phase jump or a burst must not be good.
- A fade must be flagged where its residual Eb/N0 (the case's Eb/N0 less the fade depth at each bit)
  stays below the quality floor for more than 64 bits. Every frame holding a bit of such a stretch
  after its first 64 bits must not be good. The floor is 0.4 dB, the ``QUAL_CFG`` reset value
  (ratio 67/32, averaged over 2^6 bits). Frames above the floor are judged by the error bound, which
  already follows the fade.
- At the end, each counter with an interrupt bit is nonzero exactly when the bit is set (unless the
  bench cleared the counter), ``LOCK`` is set when TRACK was seen, ``CNT_SLIP`` is at least half the
  number of frames with ``SLIP`` (a slip found after a hold marks the frame before it and the frame
  after it), ``CNT_LOCK_LOSS`` is nonzero when a frame had ``NOTRACK``, a frame with
  ``GAP`` needs an overrun or a lost head, and ``CNT_OVR_BURST`` is at least the number of bursts
  sent while the datapath ran.
- No soft value is -8.
- In raw mode every beat has ``RAW`` set and ``TLAST`` exactly with ``ABORT``. The bench aligns the
  bits to the transmitted stream (``stream.bin``) under the four forms from 96 clean bits and then
  follows it beat by beat under the rotation in force. Every unflagged beat that holds a wrong bit is
  an error. A new alignment (position or rotation) is accepted only after a flagged beat, a close, a
  commit or a reset, never goes back, and is also applied to the unflagged beats that came before it
  since the last flagged beat. Such beats that fall before the start of their segment are counted as
  unchecked. ``CNT_FRAME_GOOD`` must stay 0.

A reset or a disable may lose the frames in flight, so each lets the next frame skip transmitted
frames. A commit does not, unless a frame with ``GAP`` reports the loss. Random scenarios at 4 Mbps or
below set ``align_onset``.

Where the specification fixes no exact value we check only what it does fix. Counters are checked
for "at least one" and for never going back, not for an exact count after an event. The soft values
are only logged. Their scaling is given as a formula (y·m/var(y), clipped to ±7) without a tolerance,
so the bench prints the mean magnitude over good frames and the final ``EBN0`` reading.

Random seed results
~~~~~~~~~~~~~~~~~~~

Seeds 1 to 12 run in ``make test``. Each draws 11 to 24 ms of signal and takes about 200 s of CPU
time. The failing seeds stay in the suite and are listed in ``dv/known_issues.txt``. The notes below
record how each seed fared as the RTL changed. On the RTL of this release every seed passes.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Seed
     - Scenario
     - Result
   * - 1
     - raw, 1.76 Mbps, stall with a gains commit, two slots, rate change to 6.23 Mbps
     - Passes. It failed before the epoch flag was held in the Wiener equalizer (the gains commit never
       completed) and before the CIC range check allowed a lower D at a flush.
   * - 2
     - framed, 3.49 Mbps, two dropouts and a fade
     - Passes
   * - 3
     - framed, 88.5 Mbps at D = 1, gains commit in TRACK, two dropouts, a short stall
     - Passes. It failed on the same commit fault as seed 1.
   * - 4
     - framed, 1.60 Mbps, fade, two phase jumps, reconfiguration to 6.15 Mbps (D from 32 to 8)
     - Passes. It failed on the CIC range assertion when D was lowered, and on a bench check that still
       expected 21 programmable C0 taps.
   * - 5
     - framed, 37.4 Mbps, two dropouts, a disable and a hardware reset
     - Passes
   * - 6
     - framed, 68.9 Mbps, dropouts and a 12 dB fade of 42 µs
     - Passes since the fade rule follows the quality floor. The fade leaves 9.4 dB, above the floor,
       so frame 33, which spans its onset, may be good, and its bound is 7 wrong bits.
   * - 7 to 12
     - framed, 2.26 to 28.9 Mbps, with stalls, fades, dropouts, bursts, phase jumps, a disable and a
       soft reset (seed 9)
     - Pass

Seeds 13 to 16 run only with ``make top-random SEEDS=16``. The table below gives their results
before the commit, CIC and C0 bench faults above were fixed. Their results on this RTL follow it.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Seed
     - Scenario
     - Result when last run
   * - 13
     - framed, 4.79 Mbps, reconfiguration to 18.97 Mbps (D from 16 to 4)
     - Failed on the bench's ``C0_DATA`` check, since corrected.
   * - 14
     - raw, 1.32 Mbps, two phase jumps, a fade, gains commit
     - Failed. The gains commit never completed. A raw beat right after the -90° jump had 3 wrong bits
       and no flag.
   * - 15
     - framed, 65.2 Mbps at D = 1, stalls with overrun, two disables in TRACK
     - Failed on the gains commit and the bench's ``C0_DATA`` check.
   * - 16
     - raw, 16.4 Mbps, disable, two phase jumps, an 18 dB fade of 133 µs
     - Failed before the signal-to-noise quality test, when raw beats inside the fade carried wrong
       bits without a flag. Passes on the RTL of this release, run alone (it is not in the suite).

When seed 15 was first drawn it wrote a soft reset in TRACK, and the single-cycle clear of that soft
reset tripped the RTL assertion ``a_err_follows_c0`` in ``bgm_costas``. The assertion expected the
error of the C0 sample dropped by the clear, and has been corrected. ``make unit-carrier`` now clears
the carrier unit straight after back-to-back samples.

Seeds from 13 upward
~~~~~~~~~~~~~~~~~~~~

To look for the two faults of the neighbouring RTL (README, data integrity) on links that the suite
does not hold, we ran further seeds on the RTL of commit 72ad37b, two at a time beside layout and
other simulation runs, each on the built bench as ``make top-random-<seed>`` runs it. A seed passes
when the bench ends with ``TEST PASSED``.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Seeds
     - Passed
     - Failed
     - Not run
   * - 13 to 20
     - 6 (13 to 18)
     - 0
     - 2 (19 and 20, stopped unfinished)

Seeds 13 to 18 drew 1.32 to 65.2 Mbps with D from 1 to 64, two of them in raw mode, with phase
jumps, fades, dropouts, bursts, long stalls, bench slots and a reconfiguration. Seed 18
ran at 26.2 Mbps with D = 2 and a 2,048-point estimate. No seed stopped on an assertion, no good
frame carried more wrong bits than the channel's bound, and no unflagged raw beat carried a wrong bit.

The Farrow window stop of the neighbouring RTL was reached by the directed cases below instead.
At 28.9 Mbps with D = 2, 12 dB and a 1,024-point estimate, runs stop on the assertion ``a_mu_window`` of the Farrow
control at clock 468,724 or 468,725, within 32 µs of the first TRACK poll, in framed and raw mode,
at timing offsets of 0.27 and 0.616 and at carrier phases of 12°, 140° and 217°, before any blank.
Six of the nine runs with the carrier offset (−70,944 Hz), ramp and onset of seed 10 stopped there,
and which of them stop changes with the noise seed. The two runs with offsets of 132 and −188 kHz
passed. Seed 10 itself passes with its 2,048-point estimate, and so did its link with 2,048 points
at 30 dB and no event, which reached TRACK 0.9 ms later. The cause was the wrap of the Farrow's
delivery restart position (design review R5), which the RTL of this campaign still had.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Case
     - Result
     - Seen
   * - ``blank_raw_50us_1m``
     - pass
     - Lock held through the blank. 521 beats, 105 flagged, no wrong beat without a flag
   * - ``blank_raw_100us_1m``
     - pass
     - Lock held through the blank. 527 beats, 207 flagged, none wrong without a flag
   * - ``blank_raw_300us_1m``
     - pass
     - Lock lost 240 µs into the blank and back 16.5 µs after it. 552 beats, 208 flagged, none wrong
       without a flag
   * - ``blank_raw_1000us_1m``
     - pass
     - Not run in this campaign, because its 10 ms did not fit. It passed in the suite on the RTL of
       the README
   * - ``blank_raw_50us_4m``
     - pass
     - Lock lost 48 µs into the blank and back 68 µs after it. 1,156 beats, 205 flagged, none wrong
       without a flag
   * - ``blank_raw_100us_4m``
     - pass
     - Lock lost after 44 µs, back 2.1 µs after the blank. 1,181 beats, 258 flagged, none wrong without
       a flag
   * - ``blank_raw_300us_4m``
     - pass
     - Lock lost after 40 µs, back 11 µs after the blank. 1,281 beats, 265 flagged, none wrong without
       a flag
   * - ``blank_raw_1000us_4m``
     - pass
     - Lock lost after 49 µs, two HOLD timeouts, back 933 µs after the blank. 2,381 beats, 638 flagged,
       none wrong without a flag
   * - ``blank_raw_50us_29m``
     - fail
     - Stops on ``a_mu_window`` before the blank
   * - ``blank_raw_50us_29m_s2``
     - fail
     - Stops on ``a_mu_window`` before the blank
   * - ``blank_raw_50us_29m_s3``
     - fail
     - Stops on ``a_mu_window`` before the blank
   * - ``blank_raw_100us_29m``
     - pass
     - Lock lost after 10.5 µs, back 62 µs after the blank. 5,729 beats, 625 flagged, none wrong
       without a flag
   * - ``blank_raw_300us_29m``
     - pass
     - Lock lost after 8.5 µs, back 7.2 µs after the blank. 6,451 beats, 1,434 flagged, none wrong
       without a flag
   * - ``blank_raw_1000us_29m``
     - pass
     - Lock lost after 7.5 µs, two HOLD timeouts, back 833 µs after the blank. 9,941 beats, 1,214
       flagged, none wrong without a flag
   * - ``blank_raw_jump_1m``
     - fail
     - Lock lost 191 µs into the blank and back 274 µs after it, 552 beats, 151 flagged, none wrong
       without a flag. Only 1 beat is matched in its window before the blank, where it asks for 10,
       because that window ends 10 µs before the blank, inside the reach of the blank's flags
   * - ``blank_raw_jump_4m``
     - pass
     - Lock lost after 41 µs, back 83 µs after the blank. 1,231 beats, 237 flagged, none wrong without
       a flag
   * - ``blank_raw_jump_29m``
     - fail
     - Stops on ``a_mu_window`` before the blank
   * - ``blank_raw_jump_29m_s2``
     - pass
     - Lock lost after 6.5 µs, back 17.6 µs after the blank. 5,909 beats, 281 flagged, none wrong
       without a flag
   * - ``blank_raw_jump_29m_s3``
     - pass
     - Lock lost after 7.5 µs, back 17.6 µs after the blank. 5,909 beats, 331 flagged, none wrong
       without a flag
   * - ``farrow_window_29m``
     - fail
     - Framed, no event. Stops on ``a_mu_window`` at clock 468,725, no frame delivered
   * - ``farrow_window_29m_s2``
     - fail
     - As ``farrow_window_29m`` with a timing offset of 0.27. Stops on ``a_mu_window`` at clock 468,724

On the RTL of the README, with row R5, all six cases that stopped on ``a_mu_window`` pass, and so
does ``blank_raw_jump_1m`` with its stretch moved to end 300 bits before the blank, as in the other
1 Mbps blank cases.

In raw mode a beat carries only the flags of its own bits, so a flag that a detector raises late
(up to ``FLAG_LAG`` bits) cannot reach it. The specification does not say how raw mode reports such
bits, so we count seed 14 as a specification gap rather than a design fault.

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - Cover point
     - Case
     - What is checked
   * - Clean signal end to end at 1, 4, 10 and 90 Mbps
     - ``clean_1m``, ``clean_4m``, ``clean_10m``, ``clean_90m``
     - TRACK within 2 ms of onset (1,024-point estimate), bits and frames exact, first frame after the
       onset delivered at 1 and 4 Mbps, frame counters equal to the frames seen, estimate within
       500 Hz of the channel offset, NCO frequency in TRACK within 1 kHz plus 0.2 % of the bit rate
   * - Doppler ±200 kHz with a 3 kHz/s ramp
     - ``doppler_1m``, ``doppler_4m``, ``doppler_10m``, ``doppler_90m``
     - As the clean cases
   * - Random output backpressure with stalls
     - ``backpressure_10m``
     - 20 % ready, a 300 µs stall and 5 % ready. No loss or duplicate, AXI stability assertions
   * - Hardware reset in mid-traffic, access in the first cycle after it
     - ``hw_reset_10m``
     - Partial frame dropped, ``ID`` read in the first cycle after reset, reacquisition and good frames
       after the reset, counters from zero
   * - Hardware reset of one clock in mid-traffic, access in the first cycle after it
     - ``hw_reset_one_cycle_10m``
     - ``hw_reset_10m`` with ``i_rst_n`` low at exactly one clock edge. The ``ID`` read set up in the
       first cycle after reset completes without ``PSLVERR``, ``CTRL`` and ``IRQ_STATUS`` read 0 in the
       transfers right after it, and the block reacquires with good frames and counters from zero.
   * - One-clock hardware resets in TRACK at 90 Mbps under backpressure
     - ``hw_reset_one_cycle_90m``
     - D = 1, 60 % ready. Two resets of one clock edge at 1,450 and 3,050.37 µs, each in TRACK with
       every lock and a frame open at the port, with assertions on. The open frame is dropped,
       ``ID`` is read in the first cycle after each reset, and good frames follow each
       reacquisition.
   * - Soft reset while disabled
     - ``soft_reset_disabled_10m``
     - Disable in TRACK, ``IRQ_STATUS`` cleared with 0xFFFFFFFF and read back 0, then ``CTRL`` =
       0x2. The ``close`` checks (``BUSY`` clear and ``CLOSE_DONE`` set four cycles after the write,
       IDLE, ``CTRL`` 0 afterwards), then ``CTRL`` = 0x1 starts PRESENCE and good frames follow.
   * - ``ENABLE`` and ``SOFT_RESET`` together from hardware reset
     - ``enable_soft_reset_10m``
     - Starts disabled. ``CTRL`` = 0x3 at 20 µs with the ``close`` checks, then PRESENCE without a
       further write (never before the write), lock within 2 ms of the onset and good frames.
   * - Soft reset in mid-frame under backpressure, access right after it
     - ``soft_reset_10m``
     - Open frame closed with TLAST and ABORT, ``BUSY`` clears, ``ID`` read at once, good frames after
   * - FFT bin midpoint at the +200 kHz edge under full ramp
     - ``corner_bin_edge_4m``
     - 199,951.2 Hz, 3 kHz/s, 5 dB, 2,048 points: lock within 2.5 ms, no bit lost, BER below 2 %
   * - Residual offset near a quarter of the bit rate
     - ``corner_quarter_rate_1m``
     - 300 µs dropout started 50 µs after the first TRACK, during which the carrier steps by 250 kHz
       (R/4). Reacquisition from the held frequency meets an R/4 residual. No good frame with wrong
       bits, two good frames from 700 µs after the return
   * - 90° phase jump in track
     - ``corner_phase_jump_10m``
     - Frames spanning the jump flagged, ``CNT_SLIP`` 1 to 4, good frames afterwards
   * - AGC saturation burst
     - ``corner_agc_burst_10m``
     - +30 dB for 20 µs: frames spanning it flagged, ``CNT_OVR_BURST`` 1 to 2, good frames afterwards
   * - Rate change through shadow registers under backpressure
     - ``corner_rate_change_4m``
     - 4 to 2 Mbps, commit during a 150 µs stall and 60 % ready: no loss or duplicate outside flagged
       frames, good frames at the new rate, ``CNT_EST_FAIL`` zero
   * - Dropout of 100 µs
     - ``dropout_4m``
     - Every frame spanning the dropout flagged, relock on a marker found after the return within
       0.5 ms of its end, good frames afterwards
   * - Noise alone
     - ``noise_2ms``
     - No TRACK and no ``IRQ_STATUS.LOCK`` in 2 ms, with blind retries every 300 µs. ``STATUS`` is
       also read every 10 µs, and no read may show ``CAR_LOCK`` or ``TIM_LOCK``.
   * - Disable in mid-traffic, access in the first cycle after it
     - ``disable_10m``
     - ``CTRL`` read in the cycle after the write shows ``ENABLE`` clear and the close running, open
       frame closed with ABORT, ``BUSY`` clears with the controller in IDLE, ``ID`` read at once,
       ``CLOSE_DONE`` set, reacquisition and good frames after the block is enabled again
   * - Ring overrun under a long stall
     - ``backpressure_overrun_10m``
     - 2.2 ms stall in TRACK. A frame ends with ABORT and GAP, ``IRQ_STATUS.OVERFLOW`` is set and
       ``CNT_OVERFLOW`` reads 4 to 10, no unflagged loss, good frames afterwards. About seven overruns
       are expected, one when the ring and the output credit are used up and then one per 4,096
       samples.
   * - 60° phase step in track
     - ``corner_excursion_10m``
     - Frames spanning the step flagged, one of them with EXCURSION, good frames afterwards
   * - Refused register accesses
     - ``apb_refused_10m``
     - In TRACK a commit, then while it is pending a second ``CTRL`` write with ``COMMIT`` set and
       ``ENABLE`` clear, writes to ``STATUS`` and ``ID`` and to the unmapped offset 0x0FC. Each is
       answered with ``PSLVERR`` and dropped, so delivery goes on with good frames.
   * - Commit in traffic
     - ``corner_commit_track_10m``, ``corner_commit_rate_change_4m``
     - A commit in TRACK completes (``COMMIT_BUSY`` clear at the end, and a second commit 700 µs later
       is accepted), without and with a rate change
   * - Carrier residual at 1 Mbps
     - ``loop_residual_1m``
     - A 700 Hz frequency step between the end of the estimate window and pull-in, with replay off,
       so that the loop starts 700 Hz from the signal. Lock and good frames.
   * - Onset late in a presence window
     - ``loop_late_onset_1m``
     - 1 Mbps with the onset at 0.92 of a 182 µs presence window. The first frame after the onset is
       delivered good and no bit is lost.
   * - Rate change, then VERIFY after REACQUIRE
     - ``loop_rate_change_verify_4m``
     - 4 to 2 Mbps at a frame boundary, committed half a frame before. The block relocks from the
       rescaled NCO without an ESTIMATE, ``CNT_EST_FAIL`` stays zero, good frames at the new rate.
   * - Fade in the replayed stretch
     - ``loop_fade_replay_4m``
     - 4 Mbps, 12 dB, a 30 dB fade of 150 µs between onset and lock. No good frame with wrong bits and
       the first frame after the onset delivered.
   * - Static DC offset at the input
     - ``dc_offset_1m``, ``dc_offset_doppler_4m``
     - +3 % and -8 % of full scale on I and Q at 1 Mbps on the carrier, +8 % and -3 % at 4 Mbps with
       -170 kHz and 3 kHz/s (2,048-point estimate, 20 dB). TRACK within 2.5 ms of the onset, the
       first frame after the onset delivered, bits exact, estimate and NCO checks as the clean cases
   * - Rate change committed before TRACK
     - ``review_commit_pullin_4m``, ``review_commit_verify_4m``
     - 4 to 2 Mbps committed in PULLIN or in a 300 µs VERIFY, checked to land there. Relock from the
       rescaled NCO without an estimate or a timeout, good frames at the new rate, no loss,
       duplicate or wrong bit after the first delivered frame, every timed state within its bound.
       Frames sent before the commit need not arrive, because the commit clears the mark.
   * - Dropout in REACQUIRE after the verify fallback
     - ``review_reacquire_dropout_4m``
     - 4 Mbps, 30 dB, a 200 µs dropout started 115 µs after the first poll in a 300 µs VERIFY,
       so that the loops lose lock and the fallback enters REACQUIRE, where presence
       rises again, which must be read within 70 µs of the return. The first frame after the onset
       must still be delivered, frames spanning the dropout flagged, two good frames sent after it,
       every timed state within its bound.
   * - Acquisition at 1 Mbps and 10 dB
     - ``acq_pullin_1m``
     - The link of seed 15 of the 1 Mbps recovery set without its dropout: 151 kHz, -1.1 kHz/s,
       2,048-point estimate. TRACK within 2.5 ms of the onset, the first frame after the onset
       delivered, good frames, every timed state within its bound.
   * - Handover from PULLIN to VERIFY at 4 Mbps and 5 dB
     - ``acq_verify_handover_4m_s7``, ``acq_verify_handover_4m_s8``
     - The links of seeds 7 and 8 of the reference set of ``make top-acq``, each alone. TRACK within
       2.5 ms of the onset, the first frame after the onset delivered and no bit lost, BER below 5 %.
       After the bench, the strobe error at the first timing lock must lie in the settled band of
       ±0.125 bit (see the measured targets).
   * - Verify fallback at 4 Mbps and 5 dB
     - ``acq_verify_fallback_4m``
     - The link of seed 3 of the same set in a longer run, with a 100 µs dropout that the injector
       starts 40 µs after the first poll in VERIFY. VERIFY loses lock, and the fallback must show REACQUIRE
       by 100 µs after the end of the dropout. TRACK must then follow within 2.5 ms of the end of the dropout,
       whether through REACQUIRE or a new estimate. Every frame spanning the dropout flagged, no bit
       lost after the onset unless ``GAP`` reports it, every timed state within its bound.
   * - New estimate after the verify fallback at 4 Mbps and 5 dB
     - ``acq_verify_fallback_estimate_4m``
     - ``acq_verify_fallback_4m`` with a second 100 µs dropout 40 µs into the VERIFY that follows
       REACQUIRE, the next VERIFY the injector reads after the first dropout. No fallback is left, so the loss must start a new
       estimate within 100 µs of the end of the dropout, and TRACK must follow within 2.5 ms of that
       end. The other checks are those of ``acq_verify_fallback_4m``, so a lost replay head must be
       reported by ``GAP`` on the first frame delivered after it.
   * - Dropout or fade in each acquisition state
     - ``acq_dropout_estimate_1m``, ``acq_fade_pullin_1m``, ``acq_dropout_verify_1m``,
       ``acq_fade_estimate_10m``, ``acq_dropout_pullin_10m``, ``acq_dropout_verify_10m``,
       ``acq_dropout_estimate_90m``, ``acq_dropout_pullin_90m``, ``acq_fade_verify_90m``
     - 12 dB with a 100 µs dropout or a 30 dB fade in ESTIMATE, PULLIN or VERIFY. PULLIN lasts
       about 25 µs at 10 Mbps and 3 µs at 90 Mbps, so there the dropout starts 10 µs and 1.4 µs into
       it, and the 90 Mbps one lasts 50 µs. ``acq_fade_pullin_1m`` runs at 20 dB with a 1,024-point
       estimate, because at 12 dB with 2,048 points the fade cost a PULLIN timeout and the new
       estimate did not fit in a 6 ms run. The injector starts the dropouts at 10 and 90 Mbps from
       the first poll in their state: 10 µs into PULLIN and 16 µs into VERIFY at 10 Mbps, 400 µs into
       ESTIMATE and 1.4 µs into PULLIN at 90 Mbps, the last with a poll every 0.2 µs. The 1 Mbps
       dropout and the fades are placed by time from the run of the same link without them and
       checked to be seen in their state just before. Frames over a dropout, and over
       the stretch of a fade below the quality floor, must not be good. At 1 and 10 Mbps every frame
       from the first after the onset must be delivered or reported, and at 90 Mbps every frame after
       the first delivered one. Every timed state within its bound.
   * - Replay head lost
     - ``acq_head_lost_10m``, ``acq_head_lost_4m``, ``acq_commit_head_lost_1m``,
       ``acq_head_lost_90m``
     - At 10 Mbps a 2,048-point estimate (1.71 ms) outlasts the ring (1.46 ms), and at 4 Mbps a
       4,096-point estimate (3.41 ms) outlasts its 2.91 ms, so the head is lost. ``CNT_HEAD_LOST``
       must read 1 and every frame from the first after the onset must be delivered or reported. At 1 Mbps the ring holds 11.65 ms, more than a 6 ms case can wait, so the head is
       lost to a commit in PULLIN 2.08 ms after the onset instead (same counter and rule, and
       ``IRQ_STATUS.HEAD_LOST``). At 90 Mbps (D = 1) there is no rewind, so with a 2,048-point
       estimate ``CNT_HEAD_LOST`` must stay 0 and no frame may be lost after the first delivered one.
   * - Events in the delivery pass of the replay
     - ``replay_dropout_4m``, ``replay_phase_jump_4m``, ``replay_phase_jump_estimate_4m``
     - ``acq_verify_fallback_4m`` with a second 100 µs dropout that starts 10 µs after the first
       TRACK, and the link of ``dropout_4m`` without its dropout with a 90° jump 10 µs after the first
       TRACK or 544 µs after ESTIMATE is entered (570 µs after the onset), each started by the
       injector from its state. By the drain rate of the replay section the
       backlog at TRACK takes at least 50 µs to drain, so the first two reach the reader while it
       still replays, and the third is replayed. Frames over the event must not be good, and every
       frame from the first after the onset must be delivered or reported. The jump in TRACK must
       count 1 to 4 in ``CNT_SLIP``.
   * - Dropouts against marker positions
     - ``dropout_markers_1m``, ``dropout_markers_10m``
     - 12 dB, two 100 µs dropouts in TRACK, 0.8 to 1 ms apart. The first ends at bit 16 of a frame's
       leading marker and the second starts at bit 16 of a frame's trailing marker. Every frame that
       spans a dropout or has a marker bit in it is flagged, every frame of the stretch comes out as a
       packet, locks and frame sync return within 0.5 ms and hold, no REACQUIRE or ESTIMATE after the
       first dropout, good frames exact. At 1 Mbps this is the top-level case of review case C2.
   * - Slow fades at 10 Mbps
     - ``fade_deep_10m``, ``fade_shallow_10m``
     - Fades of 30 µs down, 40 µs at the bottom and 30 µs up, ``QUAL_CFG`` at its default. 20 dB from
       12 dB: every frame over the stretch below 5 dB, the lowest Eb/N0 of the link, is flagged. 6 dB
       from 15 dB: every frame over the fade is good, BER at most 1e-3.
   * - Raw mode across a phase jump and a dropout
     - ``raw_jump_dropout_10m``
     - ``OUT_CFG.RAW_MODE`` = 1, 15 dB, a 90° jump in TRACK and a 100 µs dropout 490 µs later. The
       strict raw check over the whole run, and at least 100 beats matched before the jump, between
       the events and after the dropout.
   * - Lock-loss detection time
     - ``detect_los_1m``, ``detect_los_10m``, ``detect_los_90m``, ``detect_carrier_1m``,
       ``detect_carrier_10m``, ``detect_carrier_90m``
     - Raw mode, 12 dB, ``STATUS`` polled every microsecond (every 0.2 µs at 90 Mbps). A dropout
       longer than the bound (1,700 µs at 1 Mbps, 400 µs at 10 and 90 Mbps), or a carrier step of 5 %
       of the bit rate, ten times the track loop's B_L. The bounds are those of the lock-loss timing
       subsection of the timing section of the specification. After a dropout, lock loss and HOLD
       must come within six timing windows (1,536, 153.6 and 17.1 µs) and the first flagged bit must
       be sent at or before the first bit of the loss. After a carrier step the phase error passes
       45° 2.5 bits later, so lock loss, HOLD and the send time of the first flagged bit must come
       within 130.5 bits of the step. No wrong beat may go out without a flag before the first flag.
       A stretch before the event must also hold a minimum of matched unflagged beats. At 1 Mbps the
       stretch ends 300 bits before the event, because the detector's 32-bit delay, the filter spans
       and the 256-bit late-flag reach of raw mode let flags start that far back. At 10 and 90 Mbps
       it ends 10 µs before the event, which is inside that reach and stricter than the design owes.
   * - Blanked input, exact zeros at the converter output
     - ``blank_framed_1m``, ``blank_raw_1m``, ``blank_framed_10m``, ``blank_raw_10m``,
       ``blank_framed_90m``, ``blank_raw_90m``
     - 12 dB, a 100 µs blank in TRACK and, once locks and frame sync are back, a blank longer than the
       loss-of-signal bound plus ``TO_HOLD`` (1,900 µs at 1 Mbps, 600 µs at 10 and 90 Mbps). Lock loss
       and HOLD within the bound wherever the blank outlasts it, every bit from the start of each
       blank until lock returns flagged, ``CNT_LOCK_LOSS`` and ``CNT_TIMEOUT``, locks and frame sync
       back within 0.5 ms of the short blank and within 4 ms (1 Mbps) or 2 ms of the long one
   * - Single blank in raw mode, 50 µs to 1 ms
     - ``blank_raw_50us_1m``, ``blank_raw_100us_1m``, ``blank_raw_300us_1m``,
       ``blank_raw_1000us_1m``, ``blank_raw_50us_4m``, ``blank_raw_100us_4m``,
       ``blank_raw_300us_4m``, ``blank_raw_1000us_4m``, ``blank_raw_50us_29m``,
       ``blank_raw_50us_29m_s2``, ``blank_raw_50us_29m_s3``, ``blank_raw_100us_29m``,
       ``blank_raw_300us_29m``, ``blank_raw_1000us_29m``
     - 12 dB, one blank in TRACK at 1, 4 and 28.9 Mbps (D = 64, 16 and 2). The blank checks above
       with the loss-of-signal bound of each rate (1,536, 384 and 53.1 µs), the strict raw check
       over the whole run and at least 10, 50 or 100 beats matched before the blank. Locks come back
       within 0.5 ms of a blank that ends before the bound plus ``TO_HOLD``, and otherwise within
       2 ms (4 ms at 1 Mbps, where the run is 10 ms long). The ``_s2`` and ``_s3`` cases have the
       link of ``blank_raw_50us_29m`` with a timing offset of 0.27 instead of 0.616, and the
       ``_s3`` cases a carrier phase of 12°.
   * - Phase jump just after a blank, raw mode
     - ``blank_raw_jump_1m``, ``blank_raw_jump_4m``, ``blank_raw_jump_29m``,
       ``blank_raw_jump_29m_s2``, ``blank_raw_jump_29m_s3``
     - As the single blanks, with a blank shorter than the loss-of-signal bound (300, 100 and
       50 µs) and a 90° jump 10 to 15 bits after it ends (−90° at 4 Mbps). No wrong beat may go
       out unflagged.
   * - Acquisition at 28.9 Mbps and D = 2 with a 1,024-point estimate
     - ``farrow_window_29m``, ``farrow_window_29m_s2``
     - Framed, 12 dB, the offset, ramp, phase and onset of random seed 10 and no event. TRACK within
       1.5 ms of the onset, three good frames and no Farrow window assertion.
   * - Loss of signal at a steady input level
     - ``los_level_300us_1m``, ``los_level_1ms_1m``, ``los_level_300us_10m``, ``los_level_1ms_10m``,
       ``los_level_3ms_10m``, ``los_level_300us_90m``, ``los_level_1ms_90m``, ``los_level_3ms_90m``
     - 12 dB. In TRACK the signal is replaced for 0.3, 1 or 3 ms by noise of the same total power, so
       the AGC keeps its gain and carrier lock may hold on noise beyond the 256-bit reach of ``lowq``.
       Every frame that spans the loss is flagged and good frames are exact. Where the loss outlasts
       the six-window bound of the timing section, no poll from the bound to the end of the loss may
       show TRACK or ``TIM_LOCK``. Where the run leaves room, the block relocks on a marker found
       after the return within 0.5 ms of a 0.3 ms loss and 2 ms of a longer one.
   * - Loss of signal at a steady input level, raw mode
     - ``los_level_raw_300us_1m``, ``los_level_raw_1ms_10m``, ``los_level_raw_3ms_10m``,
       ``los_level_raw_1ms_90m``
     - As above in raw mode, with the strict raw check over the whole run and at least 100 beats
       matched before the loss. A loss longer than the loss-of-signal bound must also meet the
       lock-loss, HOLD and first-flag bounds of the timing section and keep TRACK and ``TIM_LOCK``
       away after the bound.
   * - Slow deep fade
     - ``fade_slow_10m``, ``fade_slow_90m``
     - A 12 dB fade from 12 dB, with raised-cosine ramps of 1.1 ms and 1 ms at the bottom, where the
       float model's BER is about 0.1. Good frames are exact, every frame below the quality floor for
       more than 64 bits is flagged, and a good frame follows the fade.
   * - Carrier step just past the track loop's reach
     - ``step_outside_1m``, ``step_outside_10m``, ``step_outside_90m``
     - A frequency step of 0.003 of the bit rate in TRACK. The linear track loop with its 8-bit
       delay holds a step of 0.0024 of the bit rate within 45°, so this one costs a few 90° slips
       before the loop holds again. Good frames are exact, three good frames in the run.
   * - Ramp step past the track loop's reach
     - ``ramp_step_10m``, ``ramp_step_90m``
     - A ramp of 2·10^-5·R² Hz/s for 150 bits, twice the ramp that the linear track loop follows
       within 45°, leaving a step of 0.003 of the bit rate. Checked as the carrier step.
   * - Saturation burst followed by a 90° jump
     - ``burst_jump_10m``, ``burst_jump_90m``
     - 30 dB, a +30 dB burst of 20 µs with a 90° phase jump at its end. Frames that span either are
       flagged, ``CNT_OVR_BURST`` reads 1 to 2, good frames are exact, two good frames from 300 µs
       after the burst.
   * - Dropout at the handover to VERIFY and to TRACK
     - ``handover_dropout_verify_4m``, ``handover_dropout_track_4m``,
       ``handover_dropout_verify_29m``, ``handover_dropout_track_29m``,
       ``handover_dropout_verify_45m``, ``handover_dropout_track_45m``,
       ``raw_handover_dropout_track_29m``
     - A 100 µs dropout 10 µs after VERIFY or TRACK is entered, at 4 Mbps (10 dB), 29 Mbps with
       D = 2 and 45 Mbps with D = 1 (12 dB). The injector starts each 10 µs after the first poll
       in its state. After VERIFY, TRACK must
       follow within 700 µs of the end of the dropout, which is ``TO_REACQ`` and ``VERIFY_WINDOW``
       with room for the polls. After TRACK, the block must relock on a marker found after the
       return within 0.5 ms. Frames
       over the dropout must not be good, three good frames must follow, and every timed state must
       stay within its bound. At 4 Mbps every frame from the first after the onset must be delivered.
       At 29 Mbps the ring holds 364 µs, less than a 1,024-point estimate, so the head is lost and
       reported. The raw case adds the strict raw check, every bit sent in the dropout flagged, and
       the lock-loss and HOLD bounds of the timing section, six windows (53.0 µs) at 29 Mbps. Its
       dropout reaches the reader while it still drains the replay, so the bounds count from the
       ring read of the dropout.
   * - Events in HOLD at 10 Mbps
     - ``hold_phase_jump_10m``, ``hold_freq_step_10m``, ``dropout_hold_return_10m``
     - 12 dB and a 100 µs dropout that the injector starts 395 or 420 µs after the first TRACK. A
       90° phase jump or a 20 kHz carrier step follows 5 µs, or a second 100 µs dropout 20 µs, after
       the first poll in HOLD once the dropout has ended, and HOLD must still read when it starts.
       Frames over the dropouts and the jump must not be good, the block must relock on a marker
       found after the return within 0.5 ms of the end of the last dropout, and two good frames
       must follow.
   * - Carrier moved during a dropout
     - ``dropout_freq_return_4m``
     - The link of ``dropout_4m`` with a 5 kHz carrier step in the middle of its dropout, so the
       signal returns 0.00125 of the bit rate away from the frequency on which HOLD coasts. The
       injector starts the dropout 316 µs after the first TRACK and the step 50 µs into it. Checked
       as ``dropout_4m``, and the block must relock on a marker found after the return within
       0.5 ms.
   * - Second dropout after the return
     - ``dropout_second_10m``, ``dropout_second_90m``
     - 12 dB, two 100 µs dropouts in TRACK, the second 150 µs after the first ends. Frames over either
       must not be good, the block must relock on a marker found after the return within 0.5 ms of
       the end of each, and good frames must follow. The first relock may come after the second
       dropout.
   * - Backpressure across a loss of lock
     - ``backpressure_lock_loss_10m``
     - 12 dB, ``TREADY`` low for 200 µs from 50 µs before a 100 µs dropout in TRACK, so that HOLD is
       entered during the stall. No loss or duplicate, no ring overrun, ``CNT_LOCK_LOSS`` 1 to 4 and
       ``IRQ_STATUS.LOCK_LOSS`` set, relock on a marker found after the return within 0.5 ms of it.
   * - Rate change committed in HOLD
     - ``hold_commit_rate_change_4m``
     - 4 to 2 Mbps committed about 20 µs into HOLD during a dropout. The signal returns at 2 Mbps at the
       frame boundary that ends the dropout. Relock from the rescaled NCO without an estimate, two good
       frames at the new rate, ``CNT_EST_FAIL`` zero, ``COMMIT_BUSY`` clear at the end and every timed
       state within its bound.
   * - Rate change committed in VERIFY at 29 Mbps
     - ``commit_verify_rate_change_29m``
     - 29 to 14.5 Mbps (D = 2 to 4) committed 38 µs into VERIFY, with the new rate 2 µs later. As
       ``review_commit_verify_4m``: relock from the rescaled NCO without an estimate or a timeout,
       two good frames at the new rate, ``COMMIT_BUSY`` clear at the end and every timed state within
       its bound.
   * - Relock in HOLD after a clean dropout
     - ``hold_relock_1m``, ``hold_relock_4m``, ``hold_relock_10m``, ``hold_relock_90m``
     - The links of ``dropout_markers_1m``, ``dropout_4m``, ``hold_phase_jump_10m`` and
       ``dropout_second_90m`` with one 100 µs dropout in TRACK, checked to be seen in the 10 µs
       before it. No REACQUIRE or ESTIMATE from the dropout to the end of the run, TRACK with frame
       lock within 0.5 ms of its end, ``CNT_SLIP`` 0 at the end, frames over the dropout not good,
       two good frames after it and every timed state within its bound.
   * - Slip count over a clean dropout
     - ``dropout_slip_count_10m``
     - The link of ``hold_relock_10m`` with the same dropout, checking only that ``CNT_SLIP`` reads 0
       at the end, besides the flags and good frames, so that a slip counted on the noise of the
       dropout shows apart from the path the controller takes.
   * - Transmitter slip inside a dropout
     - ``hold_bit_slip_10m``, ``hold_bit_repeat_10m``, ``hold_rotation_10m``
     - As ``hold_relock_10m``, with the transmitter dropping one bit, sending one bit twice or
       rotating its carrier by 90° in the middle of the dropout. The change must be reported as a
       slip (``CNT_SLIP`` 1 to 4 and ``IRQ_STATUS.SLIP``), the frames over the dropout and the slip
       must not be good, and every frame lost after it must be reported.
   * - Dropout while the replay drains
     - ``drain_dropout_4m``, ``drain_dropout_state_4m``
     - 4 Mbps, 10 dB, a 100 µs dropout that reaches the writer 26 µs after the first TRACK, while the
       reader still drains the replay, so that the reader sees it later than the writer. No bit lost
       from the first frame after the onset, frames over the dropout not good, relock in HOLD
       (no REACQUIRE or ESTIMATE), TRACK with frame lock within 0.5 ms and ``CNT_SLIP`` 0. From 45 µs
       into the dropout, when the reader is live, no poll may show TRACK before the signal returns,
       because lock returns to TRACK only with presence high as the loops see it. The
       ``_state`` case places the dropout 20 µs after the first poll in TRACK through the event
       injector.
   * - Two dropouts behind an output backlog at 90 Mbps
     - ``backlog_dropouts_90m``
     - 12 dB, ``TREADY`` low for 150 µs in TRACK, which leaves the reader 120 to 150 µs behind the
       writer for the rest of the run (the output FIFO takes part of the stall, and at D = 1 a
       backlog never drains), then two 100 µs dropouts 200 µs apart. The reader therefore meets the
       second dropout while the writer is back on signal. Frames over either dropout not good, no
       TRACK while the reader is inside a dropout (from 15 µs after it reaches the reader to 5 µs
       before it ends there, for any backlog in that range), no REACQUIRE or ESTIMATE, no ring
       overrun, ``CNT_SLIP`` 0, TRACK with frame lock within 0.65 ms of the end of each dropout at
       the writer (0.5 ms behind the backlog) and two good frames after the second.
   * - Rate change from 10 to 4 Mbps in TRACK and in HOLD
     - ``rate_change_track_10m``, ``rate_change_hold_10m``
     - The link of ``hold_relock_10m``, with the transmitter moving to 4 Mbps at a frame boundary. The
       commit comes 18 µs before it in TRACK, or about 30 µs into HOLD during a 100 µs dropout that
       ends at the boundary. D goes from 8 to 16 and the Farrow step from 1.125 to 1.406, so the held
       timing rate must be rescaled. Relock without an estimate (no ESTIMATE after the commit and
       ``CNT_EST_FAIL`` 0), two good frames at the new rate, ``COMMIT_BUSY`` clear at the end and
       every timed state within its bound.
   * - Search margin at the shortest frame and the longest marker
     - ``search_margin_10m``
     - ``FRAME_LEN`` 320 and a 64-bit marker, so the payload of 256 bits is shorter than the search
       margin of 260 bits. A 102.5 µs dropout from bit 8 of one marker covers four markers, so
       the flywheel loses frame lock at the third, and the search misses the fourth and finds the
       fifth. Both frames lost after the loss must be reported by ``ABORT``, ``GAP`` or ``SKIP``,
       frames over the dropout not good and three good frames after it.
   * - Carrier lock held on noise past ``lowq``
     - ``lowq_carrier_noise_10m``
     - Raw mode, 12 dB. In TRACK ``CAR_LOCK_CFG`` is committed with window 10, on 32 and off 0, so
       that carrier lock stays up for a few thousand bits of noise. The signal is then replaced by
       noise of the same level for 1 ms, well past the 256 bits that ``lowq`` lasts. The strict raw
       check over the whole run, the first flagged bit at or before the first bit of the noise, and
       lock loss, HOLD and ``TIM_LOCK`` low within the six-window bound of the timing section.
   * - Noise past ``lowq`` with a low quality floor
     - ``lowq_floor_noise_10m``
     - As ``lowq_carrier_noise_10m``, with ``TIM_LOCK_CFG.WINDOW`` 11 and ``QUAL_CFG.FLOOR`` 32
       committed as well, so that timing lock holds for about 3,000 bits of noise and the
       signal-to-noise test does not cover it. A noise trigger of 1 ms at 2 ms. No unflagged beat may
       hold a bit sent in the noise, and the strict raw check covers the whole run. Without the
       presence rule of the detector 10 beats about 1,850 bits into the noise went out unflagged.
   * - Noise past ``lowq`` with the lock held to the return
     - ``lowq_floor_return_10m``
     - As ``lowq_floor_noise_10m`` with ``TIM_LOCK_CFG.WINDOW`` 12 and 200 µs of noise, so that the
       controller stays in TRACK through the noise and the signal returns under the held lock. No
       unflagged beat may hold a bit sent in the noise. Without the presence rule the bench stopped at
       its tenth error, with beats over the last 80 bits of the noise out with wrong bits and no flag.
   * - Delivered bits in the settled band
     - every raw blank case, ``blank_raw_1m_s842``, the four replay head cases
     - After the bench, ``targets.py delivered`` reads the strobe record. Every strobe delivered in
       TRACK on the signal, away from blanks, dropouts and fades and the 256 bits after them, whose
       own timing lock and that of the 256 bits delivered after it were high, must lie within
       ±0.125 bit of where the loop settles at the end of the run. A strobe read live counts as
       delivered in TRACK when the last ``STATUS`` line before its write time, and the last one 2 µs
       later, show TRACK with both locks. A replayed one is told from the settle pass by the reader's
       two jumps to one target. Strobes are placed with the D that the case sets in ``dlog2``, or
       the model's D for the rate, and fewer than 1,000 judged strobes fail the case. ``blank_raw_1m_s842`` is
       ``blank_raw_1m`` with seed 842, whose second rewind starts a delivery pass about 0.3 bit off
       under the held timing lock.
   * - Carrier phase at the start of a delivery pass
     - ``blank_raw_50us_29m_s2``, ``restart_phase_29m``, ``restart_phase_settle200_29m``
     - Raw mode at 28.9 Mbps, D = 2, with the head lost, so that the delivery pass starts about 50,000
       ring samples behind the writer. The held frequency is one draw from the loop's wander, and
       before the NCO took its error out of the restart phase, a draw about 1.2 kHz off started the
       delivery pass about 45° off in carrier phase, and bits 8 to 112 of the pass went out wrong
       without a flag. ``restart_phase_29m`` has onset 100 µs and seed 1606 (one wrong beat before the
       change), and ``restart_phase_settle200_29m`` has seed 1209 with ``SETTLE_LEN`` at 200 µs (ten or
       more wrong beats before the change). Strict raw check and the delivered-band judge.
   * - Frames passed over in a search
     - every framed case
     - Every missing frame reported by ``SKIP``, ``GAP`` or ``ABORT``, ``CNT_FRAME_SKIP`` at most one
       above the frames delivered with ``SKIP``
   * - ``TIM_LOCK_CFG.WINDOW`` below its range
     - ``tim_lock_window_10m``
     - In TRACK, writes of ``WINDOW`` 7 and 0 must get ``PSLVERR`` and read back unchanged, a write of
       9 must be taken and read back, and a commit of it keeps good frames coming.
   * - Random scenarios, bench-drawn accesses, resets, commits and backpressure
     - ``random-1`` to ``random-12``
     - The random checks above, with the checks of the directed cases

The cases that fail on the RTL as committed are listed with their reasons in ``dv/known_issues.txt``.

The loss-of-signal, slow fade, step and burst cases were run alone on the RTL of commit f0e2923, and
19 of the 21 pass. ``los_level_300us_10m`` misses the return bound that it sets, and
``fade_slow_90m`` fails on the scoreboard's numbering of unreadable flagged frames. In every
loss-of-signal case HOLD came within 116 µs at 1 Mbps, 16 µs at 10 Mbps and 2 µs at 90 Mbps,
``TIM_LOCK`` read clear from the six-window bound on, and no frame or beat with a wrong bit went out
unflagged. The strict raw check placed every beat, and the first flagged bit lay 286 or 287 bits
before the loss. The carrier and ramp steps dropped carrier lock within 90 µs at 1 Mbps, 18 µs at
10 Mbps and 2 µs at 90 Mbps. At 10 and 90 Mbps the controller then went through REACQUIRE and
VERIFY to a new estimate, which the 0.8 ms runs do not follow to the end.

With the scoreboard placing frames of an unreadable number by their payload, ``fade_slow_90m``
passes. Of the ten flagged frames of its 0 dB stretch, five are placed on frames 28, 29, 40, 45 and
46, and five match nothing, three of them with ``ABORT``. The ``make top-ber`` case ``r90_e05`` (seed
3140, 90 Mbps, 5 dB), run alone, passes with its first delivered frame placed on frame 21. We checked
the new rules on copies of these two cases. Inverting the expected payload of frame 21 after its
number fails the first good frame as matching nothing. Cutting the samples of frame 40 from the BER
stimulus gives a loss of frame 40 with one unplaced flagged frame between frames 39 and 42, and
cutting frame 52 from the fade stimulus gives a loss of frame 52. Both are reported as errors.

The acquisition cases and ``noise_2ms`` with its lock poll were run alone on the RTL of commit
5612975:

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Case
     - Result
     - Seen
   * - ``acq_verify_handover_4m_s7``
     - fail
     - As seed 7 of ``make top-acq``: no TRACK and no frame, timing lock set at −0.278 bit
   * - ``acq_verify_handover_4m_s8``
     - fail
     - As seed 8 of ``make top-acq``: no TRACK and no frame. Timing lock set at +0.097 bit, inside
       the band
   * - ``acq_verify_fallback_4m``
     - pass
     - REACQUIRE 22 µs after the dropout starts, VERIFY 136 µs and TRACK 236 µs after it ends
       without a new estimate. Frames 7 and 8 flagged, all 20 frames from the first after the onset
       delivered
   * - ``acq_verify_fallback_estimate_4m``
     - fail
     - The second VERIFY loses lock 20 µs into the second dropout and starts a new estimate. TRACK
       follows 1.96 ms after the end of that dropout and 4.19 ms after the onset. The replay head is
       lost (``CNT_HEAD_LOST`` reads 1) and frames 1 to 5 are missing, but frame 6, the first
       delivered, has no ``GAP``
   * - ``noise_2ms``
     - fail
     - ``CAR_LOCK`` reads 1 in PRESENCE in 4 of 612 ``STATUS`` reads, from 5 to 15 µs after the
       first sample

With the staged handover of commit 983bb6c, VERIFY comes one timing window later than before (64 µs
at 4 Mbps), so the dropouts of the fallback cases and of ``review_reacquire_dropout_4m`` were moved.
Each is placed from the VERIFY entry of the same link run without the dropout, and each case still
checks that VERIFY is seen just before the dropout starts. In the fallback cases VERIFY lasts 100 µs
and lock fell 25 µs after the dropout started, so a dropout 40 µs into VERIFY stays in the state
when VERIFY comes up to about 35 µs earlier or later. ``review_reacquire_dropout_4m`` has a 300 µs
VERIFY and lost lock 56 µs into its dropout, which leaves about 100 µs either way. A slip of a whole
timing window would take the fallback dropouts out of VERIFY, and the state check then fails the
case.

These cases were run alone on the RTL of commit 983bb6c, with the scoreboard's search of the next
frames for a frame whose number does not read. That RTL does not build ``CNT_FRAME_SKIP`` yet, so
every case also failed on the ``PSLVERR`` of that read, and the results below leave that read
aside. Times are from the ``STATUS`` poll.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Case
     - Result
     - Seen
   * - ``review_reacquire_dropout_4m``
     - pass
     - VERIFY at 1,476 µs, dropout at 1,590 µs, REACQUIRE 56 µs later, VERIFY at 1,988 µs and TRACK
       at 2,289 µs. Frames 9 to 11 flagged, the first frame after the onset delivered
   * - ``acq_verify_fallback_4m``
     - pass
     - VERIFY at 2,370 µs, dropout at 2,410 µs, REACQUIRE 25 µs later, VERIFY 116 µs and TRACK
       216 µs after the end of the dropout without a new estimate. Frames 7 and 8 flagged, all 20
       frames from the first after the onset delivered
   * - ``acq_verify_fallback_estimate_4m``
     - fail
     - The second VERIFY at 2,626 µs, the second dropout at 2,666 µs and ESTIMATE 25 µs later. TRACK
       follows 1.94 ms after the end of that dropout and 4.25 ms after the onset. The replay head is
       lost and frame 6, the first delivered, has no ``GAP`` (``dv/known_issues.txt``). Both
       dropouts cover a leading marker, and frames 8 and 9 are not delivered, which ``ABORT`` on
       frame 7 reports. The good frame 10 has a number that does not read. Taken by position for
       frame 8, it gave three false errors, which the scoreboard's search of the next frames removes
   * - ``acq_verify_handover_4m_s7``, ``acq_verify_handover_4m_s8``
     - pass
     - TRACK 2.29 and 2.15 ms after the onset, strobe error at the first timing lock +0.047 and
       +0.066 bit
   * - ``dropout_4m``, ``loop_fade_replay_4m``, ``clean_4m``
     - pass
     - Unchanged by the moved dropouts, run to check that nothing else moved

Frame integrity across acquisition and replay
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases of the three rows above were first run with their own targets, two at a time, on the RTL
of commit f0e2923, with ``STATUS`` polled every microsecond. Times are from the poll and from the onset
of each case. The three lost-head cases failed there and were run again after the Farrow was made to
hold the gap of the delivery pass for its first output. They pass on that RTL, which is the RTL of this
release, and the rows give both runs.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Case
     - Result
     - Seen
   * - ``acq_head_lost_10m``
     - pass
     - TRACK 1.92 ms after the onset, ``CNT_HEAD_LOST`` 1 and ``HEAD_LOST`` raised. Frames 1 to 3 are
       not delivered. On f0e2923 frame 4, the first delivered, was good with neither ``GAP`` nor
       ``SKIP``, and it now carries ``GAP``
   * - ``acq_head_lost_4m``
     - pass
     - TRACK 3.83 ms after the onset, ``CNT_HEAD_LOST`` 1 and ``HEAD_LOST`` raised. Frames 1 to 4 are
       not delivered. On f0e2923 frame 5, the first delivered, carried ``NOTRACK`` but neither
       ``GAP`` nor ``SKIP``, and it now carries ``GAP``
   * - ``acq_commit_head_lost_1m``
     - pass
     - The commit lands in PULLIN. TRACK 2.68 ms after the onset, HOLD 7 µs later with timing lock
       low and TRACK again 155 µs after that. ``CNT_HEAD_LOST`` 1, frames 1 to 4 not delivered. On
       f0e2923 frame 5, the first delivered, carried ``NOTRACK`` but neither ``GAP`` nor ``SKIP``, and
       the case now passes
   * - ``acq_head_lost_90m``
     - pass
     - TRACK 1.87 ms after the onset, ``CNT_HEAD_LOST`` 0, 9 good frames and none missing after
       the first
   * - ``acq_dropout_estimate_1m``
     - pass
     - The estimate survives the dropout and TRACK comes as without it. Frames 1 and 2 flagged, which
       they are without the dropout as well
   * - ``acq_fade_pullin_1m``
     - pass
     - Presence falls and rises again in PULLIN, TRACK comes as without the fade, frames 2 and 3
       flagged
   * - ``acq_dropout_verify_1m``
     - pass
     - VERIFY holds lock through the dropout and passes to TRACK 61 µs into it. Frame 5, which spans
       it, is flagged ``LOWQ``
   * - ``acq_fade_estimate_10m``
     - pass
     - Presence falls and rises in ESTIMATE, frame 2 over the fade flagged with ``ABORT``, all frames
       from the onset delivered
   * - ``acq_dropout_pullin_10m``
     - pass
     - PULLIN holds through the dropout, TRACK 1.24 ms after the onset, frames 4 and 5 flagged
   * - ``acq_dropout_verify_10m``
     - pass
     - REACQUIRE, VERIFY and TRACK 1.24 ms after the onset, inside the ring, frames 4 and 5 flagged
   * - ``acq_dropout_estimate_90m``, ``acq_dropout_pullin_90m``
     - pass
     - TRACK 0.99 and 1.04 ms after the onset, no frame lost after the first delivered one
   * - ``acq_fade_verify_90m``
     - pass
     - REACQUIRE, VERIFY and TRACK 1.08 ms after the onset, no frame lost after the first delivered one
   * - ``replay_dropout_4m``
     - pass
     - The second dropout starts 10 µs after TRACK. HOLD 98 µs after it starts and TRACK 96 µs
       after it ends, frames 7 to 9 flagged, all frames from the onset delivered
   * - ``replay_phase_jump_4m``
     - pass
     - HOLD 49 µs after the jump and TRACK 18 µs later. Frame 5 flagged with ``SLIP``, ``LOWQ``,
       ``PARITY`` and ``NOTRACK``, ``CNT_SLIP`` 1
   * - ``replay_phase_jump_estimate_4m``
     - pass
     - The estimate and TRACK come as without the jump. Frame 3, which holds the jump, is flagged
       ``SLIP`` and ``PARITY``, and frame 2 ``PARITY`` through the late-flag reach. All frames from
       the onset delivered

Event case results
~~~~~~~~~~~~~~~~~~

Each case was run alone on the RTL of commit 8c5d0f6, with ``STATUS`` polled every 5 µs in the
dropout and fade cases and every microsecond in the detection cases.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Case
     - Result
     - Seen
   * - ``dropout_markers_1m``
     - pass
     - Frames 8 to 11 flagged, 8 to 12 each a packet. Locks and frame sync back 18.7 and 4.0 µs after
       the signal returns, no REACQUIRE
   * - ``dropout_markers_10m``
     - pass
     - Frames 9, 10, 13 and 14 flagged, 9 to 16 each a packet. Back after 200.0 and 33.7 µs
   * - ``fade_deep_10m``
     - pass
     - Frames 10 and 11 over the stretch below 5 dB flagged, the controller in HOLD for about 65 µs
   * - ``fade_shallow_10m``
     - pass
     - Frame 10 over the fade good, no bit error in 24,192 bits
   * - ``raw_jump_dropout_10m``
     - pass
     - 3,739 beats, 434 flagged, no wrong beat without a flag, three alignments (forms 3, 1, 3)
   * - ``detect_los_1m``
     - fail
     - Lock loss and HOLD 117.6 µs after the dropout starts (bound 1,536 µs), first flagged bit 287 bits
       before the first bit of the loss. 1 beat checked in the 290 bits before the loss, 18 expected
   * - ``detect_los_10m``
     - pass
     - Lock loss and HOLD 15.4 µs (bound 153.6 µs), first flagged bit 286 bits before the loss
   * - ``detect_los_90m``
     - pass
     - Lock loss and HOLD 1.6 µs (bound 17.1 µs), first flagged bit 290 bits before the loss
   * - ``detect_carrier_1m``
     - fail
     - Lock loss and HOLD 100.3 µs (bound 130.5 µs), first flagged bit 289 bits before the bound, no
       wrong beat without a flag. 17 beats checked in the 290 bits before the step, 18 expected
   * - ``detect_carrier_10m``
     - pass
     - Lock loss and HOLD 8.3 µs (bound 13.05 µs), first flagged bit 368 bits before the bound, no wrong
       beat without a flag
   * - ``detect_carrier_90m``
     - pass
     - Lock loss and HOLD 1.2 µs (bound 1.45 µs), first flagged bit 308 bits before the bound, no wrong
       beat without a flag
   * - ``tim_lock_window_10m``
     - fail
     - ``WINDOW`` 7 and 0 taken without ``PSLVERR``. The commit of 0 trips ``a_bits_in_window``

The six detection cases were run again, each alone, on the RTL of commit f950e46, and the other rows
are from the earlier run. The detection times are poll times, so they are late by up to one poll.

The first flagged bit is judged by position rather than by time. Every unflagged beat delivered
after the loss and before the first flagged beat must hold only bits sent before the bound, so the
check needs the strict raw check to have placed those beats, and a case without placed raw beats
fails. A raw beat now takes a flag raised up to ``FLAG_LAG`` bits after it, so the flag of a loss
reaches about 290 bits back at every rate. At 1 Mbps that covers the whole window of 290 µs before
the loss in which the case expects 18 checked beats, which is why both 1 Mbps cases fail.

The six blank cases were run alone on the RTL of commit 5612975, which has no ``CNT_FRAME_SKIP``
yet, so every case also failed on the ``PSLVERR`` of that read. Apart from that read, five pass. Lock
fell within the loss-of-signal bound in every blank that outlasts it, and no bit from the start of a
blank went out unflagged. Times are from 1 µs polls (0.5 µs at 90 Mbps).

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Case
     - Result
     - Seen
   * - ``blank_framed_1m``
     - pass
     - 100 µs blank: lock held, one frame over it flagged, back at once. 1,900 µs blank: lock loss
       and HOLD after 207.3 µs (bound 1,536 µs), REACQUIRE, an estimate, back 1,187.2 µs after the
       blank
   * - ``blank_raw_1m``
     - fail
     - 100 µs blank: lock held, its bits flagged. 1,900 µs blank: lock loss and HOLD after 194.1 µs,
       but the estimate after REACQUIRE runs over the end of the blank and fails, and the controller
       stays in PRESENCE to the end of the run, 4.2 ms after the blank
   * - ``blank_framed_10m``
     - pass
     - Lock loss and HOLD after 18.7 and 20.0 µs (bound 153.6 µs), back after 11.5 and 453.7 µs
   * - ``blank_raw_10m``
     - pass
     - Lock loss and HOLD after 21.7 and 26.1 µs, back after 11.5 and 142.8 µs, 6,132 beats with no
       wrong one unflagged
   * - ``blank_framed_90m``
     - pass
     - Lock loss and HOLD after 3.5 and 2.9 µs (bound 17.1 µs), back after 27.7 and 1,269.8 µs, the
       second through an estimate
   * - ``blank_raw_90m``
     - pass
     - Lock loss and HOLD after 3.0 and 2.9 µs, back after 24.0 and 988.3 µs, 34,180 beats with no
       wrong one unflagged

On this RTL exact zeros at the input did not hold lock in any of these runs, so the cases do not
reproduce a frozen carrier detector. In ``blank_raw_1m`` the STATUS polls in PRESENCE after the
failed estimate show ``CAR_LOCK`` and ``TIM_LOCK`` set.

To see that the blank checks can fail, ``clean_10m`` and ``detect_los_10m`` were run with a check
of a 50 µs blank in TRACK that the stimulus does not hold, with a loss bound of 100 µs. Both failed
on the lock loss and HOLD, ``clean_10m`` also on its good frame over the stretch and on
``CNT_LOCK_LOSS``, and ``detect_los_10m`` on 64 unflagged beats in the stretch and on the return.

Handover case results
~~~~~~~~~~~~~~~~~~~~~

The cases of the handover, HOLD, second dropout, backpressure and commit rows above were run two at
a time on the RTL of commit 72ad37b, with ``STATUS`` polled every microsecond (0.5 µs at 90 Mbps).
Times are from the poll and from the start of the run. Twelve of the 16 pass, and the suite on the
RTL of the README, with row R5 of the design review, gave the same verdicts.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Case
     - Result
     - Seen
   * - ``handover_dropout_verify_4m``
     - pass
     - VERIFY at 1,474 µs, REACQUIRE 36 µs into the dropout, VERIFY at 1,652 µs and TRACK at
       1,752 µs. Frames 1, 4 and 5 flagged, every frame from the first after the onset delivered
   * - ``handover_dropout_track_4m``
     - pass
     - TRACK at 1,574 µs, HOLD 50 µs into the dropout, 5 µs of TRACK on the dropout noise at
       1,663 µs, TRACK again 51 µs after the return. Frames 1 and 5 flagged
   * - ``handover_dropout_verify_29m``
     - pass
     - REACQUIRE 5 µs into the dropout, TRACK at 1,367 µs and frame lock at 1,504 µs.
       ``CNT_HEAD_LOST`` 1
   * - ``handover_dropout_track_29m``
     - pass
     - TRACK at 1,242 µs, HOLD at 1,364 µs, 112 µs after the dropout starts, TRACK again at 1,457 µs
       and frame lock at 1,710 µs. Frames 6, 7 and 9 flagged, frame 8 reported by ``ABORT`` on 7
   * - ``raw_handover_dropout_track_29m``
     - fail
     - As ``handover_dropout_track_29m``. A lock reads low 22.3 µs into the dropout, but HOLD comes
       after 112.0 µs against the 53.0 µs bound. The first flag is within its bound, 5,121 beats
       placed and none wrong without a flag
   * - ``handover_dropout_verify_45m``
     - pass
     - REACQUIRE 4 µs into the dropout, TRACK at 1,203 µs and frame lock at 1,637 µs
   * - ``handover_dropout_track_45m``
     - pass
     - HOLD 4 µs into the dropout, TRACK 74 µs after the return
   * - ``hold_phase_jump_10m``
     - pass
     - HOLD at 1,713 µs, the jump at 1,805 µs in HOLD, TRACK at 1,827 µs. Frame 7 and one frame
       without a readable number flagged
   * - ``hold_freq_step_10m``
     - fail
     - After the step, 7 µs of TRACK on a carrier lock at 1,809 µs, HOLD until ``TO_HOLD``, TRACK
       501 µs after the return and no frame lock before the end of the run. One good frame sent
       after 2,100 µs, two required
   * - ``dropout_hold_return_10m``
     - fail
     - Carrier lock does not return after the second dropout, REACQUIRE at ``TO_HOLD`` (2,013 µs),
       TRACK at 2,146 µs and frame lock 715 µs after the signal returns
   * - ``dropout_freq_return_4m``
     - fail
     - No lock in HOLD after the moved carrier returns. REACQUIRE at ``TO_HOLD`` 225 µs and TRACK
       421 µs after the return, no frame lock by the end of the run, 1,000 µs after it. In a copy
       run for 3.8 ms frame lock came 1,044 µs after the return
   * - ``dropout_second_10m``
     - pass
     - TRACK 35 µs after the first return and 41 µs after the second. Frames 7 and 9 and one frame
       without a readable number flagged
   * - ``dropout_second_90m``
     - pass
     - TRACK 5 µs after the first return and 12 µs after the second
   * - ``backpressure_lock_loss_10m``
     - pass
     - HOLD 14 µs into the dropout and the stall, TRACK 101 µs after the return, ``CNT_OVERFLOW`` 0
   * - ``hold_commit_rate_change_4m``
     - pass
     - The commit 19 µs into HOLD, REACQUIRE at 2,011 µs, VERIFY at 2,356 µs, TRACK at 2,456 µs and
       frame lock at 3,564 µs at the new rate, without an estimate
   * - ``commit_verify_rate_change_29m``
     - pass
     - REACQUIRE 11 µs after the commit, VERIFY at 1,226 µs, TRACK at 1,326 µs and frame lock at
       2,035 µs. Frame 10, the first delivered, carries ``GAP``

No case passed a bad or missing frame without a flag. The failures come from three things that the
earlier cases did not reach:

- HOLD zeroes every loop correction, so a carrier that has moved during a dropout cannot bring lock
  back in HOLD, and recovery then waits for ``TO_HOLD``, a pass through REACQUIRE and VERIFY, and
  a fresh frame lock. With ``CHECK_COUNT`` at its reset value of 2 the frame synchronizer needs
  three markers for that, two to three frames (410 to 614 µs at 10 Mbps, 512 to 768 µs at
  4 Mbps), so the 0.5 ms recovery target cannot be met on this path.
- ``TO_HOLD`` counts from the first HOLD entry, and a return that brings back carrier lock but not
  timing lock does not restart it.
- A loss that the reader meets while it drains the replay after TRACK is held off until it passes
  the write index of the VERIFY to TRACK step. The lock-loss bounds of the timing section count from
  ``i_smp`` and do not name this exception. At D = 2 the hold-off lasted about 120 µs.

At the time of these runs the relock check took any poll in TRACK with frame lock, and in
``hold_freq_step_10m`` it passed on 7 µs of TRACK in which the flywheel still held frame lock from
before the dropout. It now needs a marker found after the return.

The trailing-marker form of the relock rule was run on the RTL of commit ff18000, on every case
with a relock or return check (31 framed, 23 raw), each alone or two at once. No verdict fell. Two
changed:

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Case
     - Result
     - Seen
   * - ``blank_framed_1m``
     - pass
     - Frame lock holds through the 100 µs blank. Frame 7, which spans it, is delivered with
       ``LOWQ`` and ``OVR`` but without ``MISSED``, and its trailing marker gives the relock
       133.6 µs after the blank. It failed before for want of evidence
   * - ``dropout_markers_1m``
     - fail
     - Frame 9, delivered without ``MISSED``, gives the relock 530.7 µs after the first dropout
       against 500 µs. Its trailing marker is the first one sent wholly after the return and ends
       527.5 µs after it, so no marker found after the return can meet the bound at 512-bit frames
       and 1 Mbps. It failed before for want of evidence

The form also gave the relock in ``dropout_4m`` (17.8 µs against 268.8 µs before),
``hold_relock_4m`` (14.2 against 267.1 µs) and ``hold_relock_10m`` (27.9 against 217.5 µs). The
earlier times were measured with ``+relock_missed``, which turns the form off. ``make
top-relock-missed`` passes. With the marker corrupted, frame 9 of ``dropout_bad_marker_1m`` carries
``MISSED``, frame lock holds on the flywheel, and the case fails on the relock of the first dropout.
It also fails because frame 11 is lost after the third missed marker, which ``ABORT`` on frame 10
reports but the stretch check of the case does not allow.

Results of the cases placed by state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each case below was moved from time placement to the injector and run on the same RTL before and
after the move. The verdict before is that of the time-placed case, either from our own run or, where
marked, from the suite run of the README. The checks after the move are those of the trigger, so the
relock of the recovery cases needs a marker found after the return.

.. list-table::
   :header-rows: 1
   :widths: 34 12 12 42

   * - Case
     - Before
     - After
     - Seen after the move
   * - ``acq_verify_fallback_4m``
     - pass
     - pass
     - VERIFY read at 2,370 µs, the dropout 40 µs later, REACQUIRE, VERIFY and TRACK at 2,726 µs
   * - ``acq_verify_fallback_estimate_4m``
     - pass (suite)
     - pass
     -
   * - ``review_reacquire_dropout_4m``
     - pass
     - pass
     - REACQUIRE 53 µs into the dropout, TRACK at 2,306 µs
   * - ``replay_dropout_4m``
     - pass (suite)
     - pass
     - The first dropout 40 µs into VERIFY, the second 10 µs after the TRACK that follows
   * - ``replay_phase_jump_4m``, ``replay_phase_jump_estimate_4m``
     - pass
     - pass
     -
   * - ``handover_dropout_track_4m``, ``_29m``, ``_45m``
     - pass
     - pass
     - At 4 Mbps the ring reads the dropout 48 µs after it was sent and HOLD follows 2 µs later.
       Frame lock never falls, and the relock rests on a good frame whose marker is sent after the
       return, 60 µs after it
   * - ``handover_dropout_verify_4m``, ``_29m``, ``_45m``
     - pass
     - pass
     -
   * - ``raw_handover_dropout_track_29m``
     - fail
     - pass
     - The ring reads the dropout 110 µs after it was sent, HOLD follows 2.1 µs later. Every bit of the
       dropout flagged, no wrong beat without a flag
   * - ``hold_phase_jump_10m``
     - pass
     - pass
     -
   * - ``hold_freq_step_10m``
     - fail
     - fail
     - 10 µs of TRACK after the step, then HOLD until ``TO_HOLD``, REACQUIRE 319 µs and TRACK 477 µs
       after the return, no frame lock by the end of the run. The relock check now fails as well
   * - ``dropout_hold_return_10m``
     - fail
     - pass
     - The second dropout starts 2 µs after the first poll in HOLD, relock on a new marker 115 µs
       after its end. At 20 µs, as before, the controller had left HOLD 9.6 µs after the return
   * - ``dropout_freq_return_4m``
     - fail
     - fail
     - REACQUIRE 225 µs and TRACK 421 µs after the return, no frame lock by the end of the run
   * - ``acq_dropout_pullin_10m``, ``acq_dropout_verify_10m``
     - pass
     - pass
     -
   * - ``acq_dropout_estimate_90m``, ``acq_dropout_pullin_90m``
     - pass (suite)
     - pass
     - PULLIN read at 973.2 µs, the dropout 1.4 µs later
   * - ``corner_quarter_rate_1m``
     - fail (suite)
     - pass
     - The dropout 50 µs after the first TRACK, REACQUIRE, a new estimate, TRACK at 6,033 µs

The time-placed cases whose relock, return or lock-loss checks changed were run again as well.

Cover points
------------

The cover points of the plan are ``cover property`` statements in ``dv/tb/bgm_tb_cover.sv``, which
the bench instantiates. They watch the ports, the STATUS and ``IRQ_STATUS`` reads the bench already
makes and the probe ``probe_ring_rd_index``. A controller state is seen only at the 5 µs poll, so a
state shorter than the poll interval can be missed, and a path between states is counted within one
hardware reset. The second word of each name is its plan row.

``make coverage`` builds the bench with coverage, runs every default case and reads each point's hit
count from the merged coverage data. The target fails when a point stays at zero, unless the point is
listed in ``dv/coverage/unhit.txt`` with its reason. A case that fails still adds its data, because the
coverage build writes the data file when a run ends in ``$fatal``.

.. list-table::
   :header-rows: 1
   :widths: 30 14 38 18

   * - Cover point
     - Plan row
     - Hit when
     - Case
   * - ``c_clean_state_presence``
     - Clean signal
     - A STATUS read shows PRESENCE
     - ``clean_10m``
   * - ``c_clean_state_estimate``
     - Clean signal
     - A STATUS read shows ESTIMATE
     - ``clean_10m``
   * - ``c_clean_state_pullin``
     - Clean signal
     - A STATUS read shows PULLIN
     - ``clean_10m``
   * - ``c_clean_state_verify``
     - Clean signal
     - A STATUS read shows VERIFY
     - ``clean_10m``
   * - ``c_clean_state_track``
     - Clean signal
     - A STATUS read shows TRACK
     - ``clean_10m``
   * - ``c_clean_rewind_status``
     - Clean signal
     - A STATUS read shows ``REWIND`` set
     - ``clean_4m``
   * - ``c_clean_rewind_frame``
     - Clean signal
     - A good frame ends while the ring reader is still behind the index from which it jumped back
       in VERIFY or TRACK, that is a frame sent before the lock
     - ``clean_4m``
   * - ``c_clean_rotation_0`` to ``c_clean_rotation_3``
     - Clean signal
     - A frame ends with ``TUSER.ROT`` 0, 1, 2 or 3
     - all cases together
   * - ``c_backpressure_tvalid_held``
     - Backpressure
     - ``TVALID`` stays high over two cycles of ``TREADY`` low
     - ``backpressure_10m``
   * - ``c_backpressure_user_gap``
     - Backpressure
     - A frame ends with ``TUSER.GAP``
     - ``backpressure_overrun_10m``
   * - ``c_hw_reset_first_cycle_access``
     - Hardware reset
     - ``PSEL`` is high in the first cycle after reset
     - every case
   * - ``c_soft_reset_state_idle``
     - Soft reset
     - A STATUS read shows IDLE
     - ``soft_reset_10m``
   * - ``c_soft_reset_user_abort``
     - Soft reset
     - A frame ends with ``TUSER.ABORT``
     - ``soft_reset_10m``
   * - ``c_soft_reset_close``
     - Soft reset
     - The first frame to end after a soft reset is written carries ``ABORT``
     - ``soft_reset_10m``
   * - ``c_phase_jump_user_slip``
     - Phase jump
     - A frame ends with ``TUSER.SLIP``
     - ``corner_phase_jump_10m``
   * - ``c_phase_jump_user_parity``
     - Phase jump
     - A frame ends with ``TUSER.PARITY``
     - ``corner_phase_jump_10m``
   * - ``c_phase_jump_user_excursion``
     - Phase jump
     - A frame ends with ``TUSER.EXCURSION``
     - ``corner_excursion_10m``
   * - ``c_agc_burst_user_ovr``
     - AGC burst
     - A frame ends with ``TUSER.OVR``
     - ``corner_agc_burst_10m``
   * - ``c_rate_change_commit_applied``
     - Rate change
     - A commit written after the first status poll is followed by a STATUS read with
       ``COMMIT_BUSY`` clear
     - none, see ``dv/coverage/unhit.txt``
   * - ``c_dropout_state_hold``
     - Dropout
     - A STATUS read shows HOLD
     - ``dropout_4m``
   * - ``c_dropout_track_hold_track``
     - Dropout
     - STATUS reads show TRACK, then HOLD, then TRACK
     - ``dropout_4m``
   * - ``c_dropout_user_missed``
     - Dropout
     - A frame ends with ``TUSER.MISSED``
     - ``dropout_4m``
   * - ``c_dropout_user_lowq``
     - Dropout
     - A frame ends with ``TUSER.LOWQ``
     - ``dropout_4m``
   * - ``c_dropout_user_notrack``
     - Dropout
     - A frame ends with ``TUSER.NOTRACK``
     - ``dropout_4m``
   * - ``c_quarter_rate_state_reacquire``
     - Quarter rate
     - A STATUS read shows REACQUIRE
     - ``corner_quarter_rate_1m``
   * - ``c_quarter_rate_hold_reacquire``
     - Quarter rate
     - STATUS reads show HOLD, then REACQUIRE
     - ``corner_quarter_rate_1m``
   * - ``c_noise_blind_retry``
     - Noise alone
     - An ``IRQ_STATUS`` read shows ``TIMEOUT`` (a blind retry)
     - ``noise_2ms``
   * - ``c_disable_first_cycle_access``
     - Disable
     - ``PSEL`` is high in the cycle after a write that clears ``ENABLE`` on a running block
     - ``disable_10m``
   * - ``c_apb_pslverr``
     - Refused accesses
     - An APB access ends with ``PSLVERR``
     - ``apb_refused_10m``

Measured targets
----------------

These targets run outside the default suite. Each writes its seeded cases under ``build/top``, runs
them in parallel and judges the logs.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - Measures
   * - ``make top-ber``
     - 10 and 90 Mbps with 200 kHz and 3 kHz/s at Eb/N0 of 5, 6, 7 and 8 dB, at least 200,000 bits per
       point. The Eb/N0 at BER 1e-3 is interpolated and must be within 0.5 dB of the float model's.
       Every point must come from a run that reached its final checks. The judge prints, beside each
       point, the flagged frames without a readable number, which the scoreboard leaves out of the count,
       and the good frames over their bound, which most likely were matched to the wrong frame.
   * - ``make top-acq``
     - 16 seeds at 4 Mbps and 5 dB, offsets uniform in ±200 kHz and ramps in ±3 kHz/s, random phase
       and timing offset, 2,048-point estimate, 1,024-bit frames. ``ACQ_SEEDS`` picks the seed set (see
       below). A seed passes when it meets all three conditions below, and a set passes at 15 of 16.
   * - ``make top-jitter``
     - 1, 10 and 90 Mbps at 5, 7 and 10 dB, 60,000 bits per point. The phase-error variance in track
       must lie between 0.5 and 2 times B_L·T/(Eb/N0), with B_L·T = 0.005 as programmed. A point fails
       when its run did not reach its final checks or left TRACK after its first TRACK.
   * - ``make top-falselock``
     - 16 seeds of 2 ms of noise with blind retries every 300 µs. All 16 must stay out of TRACK, and
       ``STATUS`` is read every 10 µs as well as by the status monitor. No read may show ``CAR_LOCK``
       or ``TIM_LOCK``, because software must never see a lock on noise.
   * - ``make top-recovery``
     - A 100 µs dropout in TRACK at 1, 4, 10 and 90 Mbps, 16 seeds each, at 10 dB with offsets
       uniform in ±200 kHz and ramps in ±3 kHz/s. Every seed must show TRACK with carrier, timing
       and frame lock within 0.5 ms of the signal's return, holding to the end of the run, every
       frame that spans the dropout must be flagged, and ``CNT_SLIP`` must read 0 at the end. The
       run reports the worst return time per rate.
   * - ``make top-margins``
     - ``loop_late_onset_1m`` and ``corner_quarter_rate_1m`` on 8 further seeds each (the case's seed
       plus k·7,919 for k = 1 to 8), with everything else as in the case file. All 16 runs must pass.
   * - ``make top-onset-probe``
     - The first frames after the signal onset at 1, 2 and 4 Mbps, in 48 runs written by
       ``dv/tests/onset_probe.py``. The first complete frame's leading marker follows the onset by 0,
       40, 120, 250, 300 or 450 bits, with 512- and 2,048-bit frames, Eb/N0 of 5 or 30 dB, offsets up
       to ±200 kHz and ramps up to ±3 kHz/s. The estimate has 2,048 points, and 1,024 in half of the
       4 Mbps runs. The onset moves through one presence window in seven steps, so the noise replayed
       ahead of it covers its range. Every run must pass the bench with the first frame after the onset
       as its first delivered frame. The judge writes ``table.txt`` with the first delivered frame and
       its status, the frames lost without a report, the ``SKIP`` and ``GAP`` reports, the state times
       from the ``STATUS`` polls and the replayed noise ahead of the onset, taken from the first poll
       in ESTIMATE. ``ONSET_SET=edge`` runs 17 runs at 4 Mbps and 5 dB instead, with 1,024-bit frames,
       the marker 0 to 120 bits after the onset and four noise seeds per offset, two of them at the
       Doppler edges, beside seed 1 of the reference acquisition set.
   * - ``make model-yardstick``
     - The float model's BER curves and jitter ratios, into ``build/model/yardstick.json``

``make top-margins`` does not meet its target. Its run on the RTL of commit c66cc9c is given under
Runs of this round below. Before that it was run on the RTL with the estimate lead fix of design
review row A1, which was later taken out, and on the RTL before that release. With the fix, 0 of the 16 runs passed. Seven ``loop_late_onset_1m`` seeds delivered the first
frame after the onset flagged NOTRACK with correct bits, and three of them (seeds 8,721, 32,478 and
64,154) also got an invalid first estimate and never reached TRACK. ``corner_quarter_rate_1m``
failed on every seed, either through a late first TRACK that left the first frame undelivered before
the dropout or through too few good frames after the 250 kHz step. On the RTL before this release,
with the same seeds, 1 of 8 ``loop_late_onset_1m`` runs passed (the other seven flag the first frame
as above) and 1 of the 6 ``corner_quarter_rate_1m`` runs that finished passed.

The recovery runs poll ``STATUS`` every 5 µs, which is the resolution of the return time. A seed
must also show TRACK with all three locks at the last poll before the dropout, so a seed that is still
acquiring fails rather than passing unmeasured. Each run goes on for twice the bound after the signal
returns, plus one frame and its flag lag, so that a late return is still measured.

Onset probe
~~~~~~~~~~~

Both sets of ``make top-onset-probe`` were run on the RTL of commit 4b0b505.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Set
     - Result
   * - ``sweep``
     - 47 of 48 passed, and no frame after the onset was lost. Every run delivered the first frame
       after the onset first, good in 15 runs and flagged in 33 (LOWQ in 25, NOTRACK in 23, OVR in 3).
       The failing run, 1 Mbps at 30 dB with 512-bit frames and
       the marker 300 bits after the onset, flagged frames 1 to 4 EXCURSION with correct bits and
       delivered 1 good frame against 2. It is now the case ``onset_excursion_1m``. TRACK came 977 to 5,012 µs after the onset, and 116 to 351
       bits of noise were replayed ahead of the onset.
   * - ``edge``
     - 14 of 17 passed. Frame 1 was lost in three runs, which are now the cases
       ``onset_marker40_4m``, ``onset_acq_seed1_4m`` and ``onset_skip_4m``. In the first two the
       replayed noise and the distance to the marker (185 plus 40 and 121 plus 99 bits) stay inside
       the search margin of 260 bits, so no SKIP reports the loss. In the third, 185 plus 99 bits
       pass it and frame 2 carries SKIP. 81 to 316 bits of noise were replayed ahead of the onset.

The frame synchronizer section bounds the replayed noise by one presence window and the 16-sample
allowance, which is 185 bits at the 5.6 samples per bit of these rates. The probe reads up to 351 bits,
because the presence decision can come less than one window after the onset while the mark lies two
windows and 16 samples before it. With that much noise a search that finds the first marker late in a
512-bit frame would pass the margin with nothing lost. No such run was made.

Acquisition seed sets
~~~~~~~~~~~~~~~~~~~~~

Set 0, the default, is the reference set of the README. Seed k (0 to 15) has the noise and payload
seed 1000 + k and its onset at 430 + 10·k µs. The offset, ramp, phase and timing offset are drawn in
that order from one NumPy generator seeded with 2024. ``make top-acq ACQ_SEEDS=n`` with n from 1 to 9
runs set n into ``build/top/top-acq-setn``. Its noise and payload seeds are 1000 + 100·n + k, its link
comes from a generator seeded with 2024 + n, and each onset is moved off the 10 µs grid of set 0 by
1 to 9 µs, drawn from a generator seeded with 2100 + n. No draw of a later set repeats one of set 0.
Set 1 is held back for the check of a design change: no change is tuned on it, and only the README
gives its result, for the RTL that the README names.

The judge reads each seed's folder and fails the seed unless all of these hold:

- The bench run ended with exit status 0 and ``TEST PASSED``. Each run writes its exit status to
  ``run.rc`` beside ``run.log``, so a missing log, a missing status (a run cut short by a kill or a
  time-out) or a crash fails the seed. The bench itself requires TRACK by 2.5 ms after the true
  onset and that every frame from the first after the onset is delivered, good or flagged, with no
  loss that ``GAP`` or ``ABORT`` does not report.
- The first poll in TRACK, from the bench log, lies within 2.5 ms of the onset. The judge prints this
  time for every seed.
- The strobe error at the first strobe under timing lock lies in the settled band of ±0.125 bit of
  the timing section, and so does the mean error of the last 1,000 strobes of the run, which checks
  the measurement itself. A seed without a strobe record, without timing lock or with too few strobes
  after it fails.

The strobe record is written by ``dv/tb/bgm_tb_timlock.sv``, which the bench binds into ``bgm_top``
under ``BGM_TIM_RECORD`` (set in ``dv/tb/files.f``). It holds ``probe_tim_index``, ``probe_tim_frac``
and ``probe_tim_lock`` for every strobe. The judge places each strobe on the input time axis as
(index + frac/2^16)·D + D − 1 − g, with D the case's decimation and g the group delay of the decimator from the frontend section
(66.5 input samples at D = 16), and takes its distance to the nearest bit centre of the model. The
convention that ring sample j is completed by input sample j·D + D − 1 is ours, and the specification
does not give the origin of the ring index. In the 14 seeds of set 0 that reached TRACK, the mean
error of the last 1,000 strobes was +0.020 to +0.077 bit, so a fixed offset of a few hundredths of a
bit may remain in every figure. A directed case that sets ``tim_lock_band`` in its expectations is
judged the same way after the bench, by ``targets.py band``, both in ``make top-<case>`` and in the
coverage runs of the suite.

In a copy of the set 0 run below we removed one seed's log, cut another's log to its first ten lines
and removed its exit status, removed the exit status of a third, wrote exit status 139 beside the
complete log of a fourth and removed the folder of a fifth. The judge failed exactly those five seeds,
and the other seeds kept their verdicts.

On the RTL of commit 511b46b, with the staged loop handover of the controller section, set 0 gave
16 of 16 seeds, TRACK 2.03 to 2.33 ms after the onset and a worst error at the first lock of
0.104 bit.

Before that change, set 0 was run on the RTL and testbench of commit 5612975, three seeds at a time
beside other simulations and layout runs. 13 of 16 seeds passed, so the target was not met there. The errors are in bits,
and a positive error is a late strobe.

.. list-table::
   :header-rows: 1
   :widths: 10 12 18 16 16 28

   * - Seed
     - Verdict
     - TRACK after the onset
     - Error at first lock
     - Mean of the last 1,000 strobes
     - Reason of a failure
   * - 0
     - pass
     - 2.17 ms
     - +0.010
     - +0.046
     -
   * - 1
     - pass
     - 2.09 ms
     - +0.113
     - +0.046
     -
   * - 2
     - pass
     - 2.08 ms
     - +0.037
     - +0.061
     -
   * - 3
     - pass
     - 2.07 ms
     - +0.017
     - +0.032
     -
   * - 4
     - pass
     - 2.00 ms
     - −0.035
     - +0.027
     -
   * - 5
     - pass
     - 1.99 ms
     - +0.109
     - +0.035
     -
   * - 6
     - pass
     - 1.98 ms
     - −0.046
     - +0.020
     -
   * - 7
     - fail
     - never
     - −0.278
     - −0.108
     - Carrier lock lost 21 µs into VERIFY. REACQUIRE for 426 µs, a second VERIFY lost after
       15 µs, and a new estimate from 2.52 ms after the onset, which the run of 3.6 ms cannot
       finish. No frame delivered. Timing error at lock outside the band
   * - 8
     - fail
     - never
     - +0.097
     - −0.037
     - Timing lock lost 64 µs into VERIFY. REACQUIRE for 64 µs, a second VERIFY lost after 13 µs,
       and a new estimate from 2.07 ms after the onset, which the run cannot finish. No frame
       delivered
   * - 9
     - pass
     - 1.90 ms
     - −0.055
     - +0.030
     -
   * - 10
     - pass
     - 1.94 ms
     - −0.098
     - +0.030
     -
   * - 11
     - pass
     - 2.12 ms
     - −0.054
     - +0.029
     -
   * - 12
     - pass
     - 1.98 ms
     - +0.095
     - +0.040
     -
   * - 13
     - fail
     - 2.10 ms
     - −0.155
     - +0.077
     - Timing error at lock outside the band
   * - 14
     - pass
     - 1.96 ms
     - +0.046
     - +0.045
     -
   * - 15
     - pass
     - 1.95 ms
     - +0.039
     - +0.042
     -

Lock bits on noise
~~~~~~~~~~~~~~~~~~

``make top-falselock`` with the lock poll was run on the RTL of commit 5612975. 13 of 16 seeds
passed, so the target is not met. No seed reached PULLIN or TRACK. Seed 3 read ``CAR_LOCK`` in
PRESENCE in 6 reads between 5 and 20 µs after the first sample. Seeds 10 and 11 read it in
ESTIMATE after the blind retry, at 532 µs (one read) and from 467 to 472 µs (three reads), that is
166 µs and more after ESTIMATE began and long after the carrier lock window had filled. ``TIM_LOCK``
was never read set.

On the RTL of commit 511b46b, where carrier lock waits four windows after a clear, 14 of 16 seeds
passed. Seed 3 no longer reads a lock bit. Seeds 10 and 11 still read ``CAR_LOCK`` in ESTIMATE (one
and three reads), and ``TIM_LOCK`` was never read set.

Runs of this round
~~~~~~~~~~~~~~~~~~

The RTL of the README differs from that of commit c66cc9c only in row R5 of the design review, the
wider delivery restart of the Farrow control. Every seeded target ran on both RTLs from frozen
copies, beside layouts and other simulations, and on all 145 runs every log line was the same, and so
were the strobe records and output streams of the 16 reference acquisition seeds, the only ones
compared.
``make gate-top`` ran only on the netlist of c66cc9c. The results below therefore hold for both RTLs,
and ``make top-acq ACQ_SEEDS=1`` is given in the README only.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Result
   * - ``make top-recovery``
     - 64 of 64 (met). Worst returns 78.5, 68.4, 147.9 and 363.8 µs at 1, 4, 10 and 90 Mbps, and every
       seed was locked when the dropout began.
   * - ``make top-jitter``
     - 9 of 9 (met). Ratios of the phase-error variance to the bound: 1.79, 1.54 and 1.59 at 1 Mbps,
       1.58, 1.53 and 1.47 at 10 Mbps, 1.55, 1.27 and 1.31 at 90 Mbps (5, 7 and 10 dB).
   * - ``make top-ber``
     - met. Eb/N0 at BER 1e-3 of 7.45 dB against the model's 7.29 dB at 10 Mbps and 7.41 dB against
       7.14 dB at 90 Mbps, from 229,824 to 293,760 bits per point, with no flagged frame left out of
       the count and no good frame over its bound.
   * - ``make top-margins``
     - 1 of 16 (not met). Every ``loop_late_onset_1m`` seed delivered frame 1 flagged rather than
       good, seed 16,640 also had only 2 good frames, and seed 56,235 did not deliver frame 1 at all.
       Five ``corner_quarter_rate_1m`` seeds reached TRACK at samples 1,881,088 to 2,018,420 against
       the case's 1,267,200, with frames 1 to 3 or 4 undelivered and reported. Seed 32,078 did not
       deliver frame 1, seeds 24,159, 32,078 and 39,997 had only 2 good frames, and seed 63,754
       passed.
   * - ``make gate-top``
     - passes on the netlist of ``make synth`` of that RTL. ``clean_90m_short`` entered VERIFY at
       sample 352,366 and TRACK at 388,506, the samples of the RTL bench on the same case, and
       delivered 4 good frames with no bit error (32,640 bits). The build took about 70 minutes and
       the case 26 minutes of CPU on the shared machine.

Float model results
-------------------

We ran ``yardstick.py`` (``make model-yardstick``) with 200,000 bits per BER point, a 200 kHz offset and
a 3 kHz/s ramp, and the active-arm timing detector in track. Loop bandwidths are B_L·T = 0.008 for the
carrier in pull-in and 0.005 in track, and 0.002 and 0.001 for timing in pull-in and track.

.. list-table::
   :header-rows: 1

   * - Eb/N0
     - BER at 10 Mbps
     - BER at 90 Mbps
   * - 5 dB
     - 1.37e-2 (3 timing slips)
     - 8.04e-3
   * - 6 dB
     - 3.84e-3
     - 3.43e-3
   * - 7 dB
     - 1.43e-3
     - 1.20e-3
   * - 8 dB
     - 4.2e-4
     - 3.4e-4

The BER reaches 1e-3 at 7.29 dB (10 Mbps) and 7.14 dB (90 Mbps). These are the reference values of
``make top-ber``. The carrier phase-error variance in track, four seeds of 60,000 bits at 10 Mbps, was
1.61, 1.40 and 1.35 times B_L·T/(Eb/N0) at 5, 7 and 10 dB.

With the squared-signal detector kept in track (``--track-ted squared``) the model slips timing once or
twice every 10,000 to 20,000 bits at 5 dB, and the carrier variance there rose to 4.65 times the bound
in an earlier run. This is why the active-arm detector takes over from VERIFY on.

The squared detector also needs B_L·T of 0.002 or less in pull-in at 5 dB. At 0.004 the timing did
not settle in any of the four runs tried (two seeds at 10 and 90 Mbps). ``program.py`` therefore
programs 0.002 and 0.001, which slows timing pull-in to about 0.4 ms at 4 Mbps.

The every-sample detector's slope near lock is about 0.60 times the per-bit slope once noise smooths
it, twice the figure that the first gain design assumed, so pull-in gains designed for B_L·T = 0.02
ran at about twice that and walked off on small residuals. ``program.py`` and the register reset values
now design pull-in for B_L·T = 0.008 and ζ = 1 on the measured slope (carrier section).

Formal proofs
-------------

``make formal`` runs every task of every setup in ``formal/``. A bmc task proves its properties
only up to the depth it states, counted in clocks from reset. The replay setups at reduced size
are the following.

.. list-table::
   :header-rows: 1

   * - Setup, task
     - Size
     - Mode and depth
   * - ``replay``, order
     - ring of 16 samples
     - bmc, 32
   * - ``replay``, data
     - ring of 16 samples
     - bmc, 24
   * - ``replay``, prove
     - ring of 16 samples
     - k-induction, 3
   * - ``replay_epoch``, prove
     - 4-bit indices
     - abc pdr, unbounded
   * - ``replay_epoch``, bmc
     - 4-bit indices
     - bmc, 24

The 40-bit index of the ring is not reduced in the ``replay`` setup. Its wrap is covered by the
induction of the prove task, and for the epoch carry by ``replay_epoch``, whose index width is a
parameter of ``bgm_replay_epoch``. The results are in the replay section of the specification.

Status
------

We ran the whole suite once on the integrated RTL before its last fixes. The cases that failed there
were then run alone on the RTL of commit 7bc8fed: ``doppler_1m``, ``loop_fade_replay_4m``,
``review_commit_pullin_4m``, ``review_reacquire_dropout_4m``, ``loop_rate_change_verify_4m``,
``tim_lock_window_10m`` and random seeds 2, 6 and 8 pass, and ``acq_pullin_1m``, ``loop_residual_1m``,
``detect_los_1m`` and ``detect_carrier_1m`` fail as listed in ``dv/known_issues.txt``. The measured
targets of the README were run on that RTL too, except ``make top-margins``, which was run on the RTL
with the estimate lead fix and on the RTL before this round only. ``make top-acq`` now fails seeds 7
and 8, which fail the same way on the RTL before this round with this testbench, because the frame
numbers in the payload changed the stimulus of every seed.

``.ci/run`` on a clean clone of commit c28852f, whose RTL and testbench are those of 7bc8fed, passed
lint, elaboration, the documents, the suite (71 of 75, with the four listed cases failing), coverage
and the formal proofs. Its mutant run reported M18, M19 and M33 as "line gone", because changes of
this release had moved their lines. Their rows were pointed at the new line numbers, and the three
were rerun alone and killed. The whole ``.ci/run`` was not repeated after that change to the table.

The missing-frame rule and the ``CNT_FRAME_SKIP`` check were run on the RTL of commit 5612975, which
does not build the counter or ``SKIP`` yet. ``clean_1m``, ``clean_4m``, ``clean_10m``, ``clean_90m``,
``dropout_markers_1m``, ``dropout_markers_10m``, ``dropout_4m``, ``backpressure_overrun_10m``,
``corner_rate_change_4m``, ``review_commit_pullin_4m``, ``review_commit_verify_4m``,
``loop_late_onset_1m``, ``soft_reset_10m``, ``hw_reset_10m`` and ``random-1`` to ``random-6`` failed
on the ``PSLVERR`` of that read alone. ``acq_pullin_1m`` also fails the missing-frame rule, because
frame 1 is lost with no report, besides its listed faults. Until the counter is built every case
fails on that read.
