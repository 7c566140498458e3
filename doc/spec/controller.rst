Acquisition controller
~~~~~~~~~~~~~~~~~~~~~~

The controller steps the demodulator through presence, estimate, pull-in, verify, track, hold and
reacquire. ``bgm_acq_ctrl`` holds the state machine, the marks and the events, and its parts hold the
rest:

- ``bgm_acq_ctrl_timer``: the microsecond tick, the state timeouts, the hold timer restarts, the wait
  for an estimate load before a rate epoch, and the retry and fallback budgets.
- ``bgm_acq_ctrl_est``: estimator starts, periodic reruns and collection.
- ``bgm_acq_ctrl_replay``: the replay hold-off and the presence decision point.
- ``bgm_acq_ctrl_held``: the held NCO and timing state, the verify frequency reference and its
  compare, with a shift-and-add 32 by 32 multiply in ``bgm_acq_ctrl_mul``.
- ``bgm_acq_ctrl_check``: the in-track estimate check, which shares that multiply.

The controller is event driven: its inputs are levels and pulses from the presence detector, the estimator, the two
lock detectors, the Farrow and the ring, and its outputs are mode levels and one-cycle pulses to those
units. Every state has a bound on the time it can hold, and a clear or a disable returns it to IDLE at
once.

Timing conventions
^^^^^^^^^^^^^^^^^^

The state register changes at the end of the cycle in which the controller sees the condition, so the
reaction time to any input is one cycle. Every pulse output is registered and high in the first cycle
of the new state (or, for a pulse without a state change, in the cycle after the condition). Mode
outputs are decoded from the state register, or registered from the next state, which gives the same
timing.

Time in a state is counted in microsecond ticks. A tick divider restarts at every state entry and
produces a tick every ``TICK_DIV`` clocks (0 acts as 1). The state timer counts ticks from 0 at entry
and saturates at 65,535. In HOLD the divider and the timer also restart at a present rise (see Hold). A timeout fires in the cycle in which the timer reaches the programmed value,
so a state with timeout T left by its timeout lasts exactly T · ``TICK_DIV`` + 1 cycles. The verify
window is measured on the same timer.

States and outputs
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 15 9 9 9 9 9 9 9 9 13

   * - State (code)
     - ``o_est_collect``
     - ``o_car_mode``
     - ``o_gear``
     - ``o_deliver``
     - ``o_track``
     - ``o_freeze``
     - ``o_tim_freeze``
     - ``o_lock_en``
     - Timeout
   * - IDLE (0)
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 1
     - 0
     - none
   * - PRESENCE (1)
     - 1
     - 0
     - 0
     - 0
     - 0
     - 0
     - 1
     - 0
     - ``TO_PRESENCE``
   * - ESTIMATE (2)
     - start
     - 0
     - 0
     - 0
     - 0
     - 0
     - 1
     - 0
     - ``TO_ESTIMATE``
   * - PULLIN (3)
     - 0
     - 0
     - lock
     - 0
     - 0
     - 0
     - 0
     - 1
     - ``TO_PULLIN``
   * - VERIFY (4)
     - 0
     - 1
     - 1
     - 0
     - 0
     - 0
     - 0
     - 1
     - ``TO_VERIFY``
   * - TRACK (5)
     - 0
     - 1
     - 1
     - 1
     - 1
     - 0
     - 0
     - 1
     - none
   * - HOLD (6)
     - 0
     - 1
     - 1
     - 1
     - 0
     - 1
     - 1
     - 1
     - ``TO_HOLD``, restarted
   * - REACQUIRE (7)
     - 0
     - 0
     - lock
     - 0
     - 0
     - 0
     - 0
     - 1
     - ``TO_REACQ``

``o_state`` carries the state code and is read back in ``STATUS.STATE``.

``o_lock_en`` and ``o_est_collect`` are registered from the next state, and ``o_gear`` from the
next state and ``i_car_lock``. Every other mode output is decoded from the state register.
``o_lock_en`` goes to the carrier unit, which holds carrier lock at 0 while it is low, so
``STATUS.CAR_LOCK`` reads 0 before PULLIN. The controller itself reads ``i_car_lock`` before PULLIN
only for ``o_gear`` at the ESTIMATE to PULLIN step. With carrier lock held at 0 there, the first
PULLIN cycle always has the pull-in gear. No state decision reads carrier lock before PULLIN.

``o_est_collect`` is high in PRESENCE and in the first ESTIMATE cycle when ``o_est_start`` goes out
there ("start" in the table). The estimator then takes its window ``EST_CFG.LEAD`` values before the
start, that is before the presence decision, as the acquisition budget assumes (estimator section).
When the estimator is still busy at the PRESENCE to ESTIMATE step, the start comes later with
``o_est_collect`` low and the window starts at the pulse.

``o_gear`` is high in VERIFY, TRACK and HOLD, and in PULLIN and
REACQUIRE while ``i_car_lock`` is high ("lock" in the table). It selects the track gains of both
loops and lets the timing unit move to its active-arm detector, while ``o_car_mode`` selects the
per-bit Costas detector.

The two loops therefore move to their track detectors one after the other. The active-arm timing
detector needs the carrier phase (its slope falls as cos 2φ of the carrier error), and the per-bit
Costas detector and the carrier lock detector need a settled strobe. The every-sample Costas
detector needs no strobe, and the square-law timing detector needs no carrier phase. Once the
carrier locks in PULLIN or REACQUIRE, the timing loop moves to the active-arm detector as soon as
a window of its square-law loop has passed the lock tests. Its integrator then restarts from the
nominal rate and its lock detector starts a fresh window (timing section). Timing lock, and with
it the step to VERIFY, comes only from a window judged on the active-arm detector, and the carrier
moves to its per-bit detector only at VERIFY. With the every-sample detector the track gains of the
carrier give 1.24 times the proportional and 1.30 times the integral gain of the pull-in gains at
the reset values, so the carrier loop stays close to its pull-in design until VERIFY. If carrier
lock falls in PULLIN or REACQUIRE, the timing loop returns to the square-law detector.

When both loops changed at the PULLIN to VERIFY step, the timing loop took over the pull-in
integrator, which at 5 dB carries several hundred ppm of pattern noise from the square-law
detector. The track loop could not remove it within the verify window, and the strobe ran out of
the settled band. In ``make top-acq`` seed 8 entered VERIFY at +0.06 bit with the strobe running
549 ppm fast and lost timing lock 64 µs later at +0.20 bit. Seed 7 entered at −0.25 bit after its
pull-in had run 1,000 ppm slow, and carrier lock fell 21 µs into VERIFY while the carrier phase
error stayed within 6°, so the contrast of the carrier lock detector fell with the strobe error.

``o_freeze`` goes to the carrier unit and ``o_tim_freeze`` to the timing unit. The timing integrator is
held from IDLE until PULLIN, so the Farrow runs at ``FARROW_RATIO`` while the controller waits for
presence and the estimate. Noise and the AGC transient at the signal onset then cannot wind the
integrator up. In the 10 Mbps top-level case a clipped onset had moved the rate by 0.7 %, and pull-in
needed more than 1 ms to undo it. ``o_nco_est_load`` also zeroes the timing integrator, so every pull-in from a new estimate
starts at the nominal rate. The carrier loop runs free before PULLIN, and the estimate load then sets
its frequency. Holding the carrier as well would delay its phase lock to PULLIN, and the frequency
transient of that late pull-in is still decaying in TRACK, where the excursion detector flags it.

Hold
^^^^

HOLD bridges a loss of lock without a new acquisition. Its decisions use ``i_present``, the present
flag of the last sample that the Farrow handed to the loops (``loop_present_r`` in ``bgm_top``). The
flag is presence backdated by its decision latency and carried with the samples, because the reader
can lag the writer after a rewind or under output backpressure. HOLD then judges presence and lock on
the same samples.

- ``o_freeze`` is high in HOLD. On samples whose present flag is low the loop updates, the arm-parity
  decision and the slip detectors are frozen, the NCO coasts on ramp plus a mean frequency taken
  before the loss (NCO section, Coast) and the Farrow on its rate. On samples with the flag high the loops run with their track detectors and gains, so a
  carrier that moved or stepped during a dropout can relock in HOLD.
- HOLD returns to TRACK only with both locks and ``i_present`` high. A carrier lock set again by noise
  therefore cannot take the controller back to TRACK.
- A present rise (``i_present`` high after a cycle with it low) in a HOLD cycle without a state change
  restarts the hold timer and its tick divider, at most twice per HOLD entry. A second dropout inside
  HOLD thus gets a whole hold time after it ends, and HOLD still ends within three hold timeouts. A
  rise in the cycle of the timeout does not restart it.
- A hold timeout or a rate epoch goes to REACQUIRE, which starts from the held state.

Held state
^^^^^^^^^^

The held state is the NCO frequency word with its fraction (``i_nco_freq`` and ``i_nco_freq_frac``),
the NCO ramp word (``i_nco_ramp``) and the timing rate (``i_tim_rate``). It is taken in the cycle of
every step from TRACK to HOLD or to REACQUIRE. Loops that run in HOLD on samples flagged present may
follow a false presence, so every step from HOLD to REACQUIRE loads the held state back:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Output
     - Meaning
   * - ``o_nco_held_load``
     - One-cycle pulse in the first REACQUIRE cycle after HOLD. The NCO writes its frequency word and
       fraction from ``o_nco_held_freq``.
   * - ``o_nco_held_freq``
     - Held frequency word and fraction, 56 bits in units of 2^-24 frequency-word LSB.
   * - ``o_nco_ramp_load``, ``o_nco_ramp``
     - Pulsed with ``o_nco_held_load``, carrying the held ramp word on the path of the ramp preload. The
       8 fraction bits below the ramp word are 0 after the load.
   * - ``o_tim_rate_load``
     - One-cycle pulse with ``o_nco_held_load`` after a hold timeout only. The timing unit sets its rate
       integrator so that its rate output equals ``o_tim_rate``.
   * - ``o_tim_rate``
     - Held timing rate, the timing unit's ``o_rate`` (UQ2.30 input samples per output sample) at the
       capture.

After a rate epoch in HOLD, ``o_nco_rescale`` follows the held load by one cycle, so the NCO rescales
the held words and not words moved in HOLD. The timing rate is not loaded then. The Farrow has taken
the new ratio from the flagged sample before the controller sees the epoch at the NCO input, and it
carries its relative rate correction across the epoch itself.

The load restores the frequency of the HOLD entry and so undoes the ramp that the NCO coasted on in
HOLD. At 3 kHz/s and three hold timeouts of 300 µs that is 2.7 Hz. The held word is F_ext at the step,
not the mean that the NCO coasts on. At 90 Mbit/s the loop has then often run on noise for a few
microseconds, so the word can be several kilohertz off. It is loaded back only at a hold timeout or a
rate epoch, and REACQUIRE pulls in from it with the pull-in gains.

A step from TRACK to REACQUIRE (rate epoch or false lock) takes the held state and loads nothing.
After a rate epoch the NCO rescales its own words, which are the held ones, and after a false lock it
loads the new estimate.

Replay hold
^^^^^^^^^^^

``o_replay_hold`` goes to both loops. While it is high the carrier holds its frequency and ramp
integrators, the timing unit holds its rate integrator, and both lock detectors keep their level.
The proportional paths keep running, so the loops still follow the phase of the replayed samples.
The carrier detector ignores strobes, and the timing detector empties its window and makes no
decision, so its first decision after the hold judges a full window read after it.

The controller records the presence decision point, which is ``i_wr_index`` in the cycle of
``o_mark_set``. It is the write index the ring backdates the mark from, so the samples between the
mark and this point are the presence window, which starts with noise before the onset. The point is
valid from ``o_mark_set`` until ``o_mark_clear``, ``o_mark_oldest``, ``i_clear`` or a disable, and
until a cycle in TRACK without ``o_rewind_req`` in which the replay hold-off does not apply. It
therefore serves one replay only. It is also dropped in any state once ``i_wr_index[39:16]`` less
the same bits of the point (24-bit wrap) is 2 or more, that is once the writer is more than one
ring length past it. The ring clamps every rewind target above its oldest sample, so no replay
can start before such a point and the drop never removes a hold. Without it, presence held for
2^39 samples (25 minutes at D = 1) before a lock would turn the modulo compare over and hold the
loops for a whole replay. A mark at the oldest sample has no decision point and no hold.

``o_replay_hold`` is registered. It is high in the cycle after one in which the controller stays in
TRACK, the replay hold-off applies (see the transitions below), the decision point is valid, and
either ``i_rd_index`` lies before the point (compared modulo 2^40) or ``i_rewind_busy`` has just
risen. The hold therefore covers the stretch from the rewind target to the decision point in both
passes, and ends as the reader passes the point, in pass 1 as in pass 2. A target at or past the
point has no such stretch. The ring runs the settle pass one lock window past the later of the
target and the point (see the replay section), so the lock levels that pass 2 carries over its
hold and takes on after it were measured on the signal that it delivers.

The cycle of hold after ``i_rewind_busy`` rises comes before any replayed sample is in flight. It
restarts the window of both lock detectors, so that the first level decided in the settle pass
covers replayed samples only, also when the target lies past the point.

Transitions
^^^^^^^^^^^

Lock below means ``i_car_lock`` and ``i_tim_lock`` both high. A rate epoch is ``i_tim_epoch`` with
``i_rate_change`` high. ``i_tim_epoch`` is high in the cycle in which the timing unit's output sample
that carries the epoch flag enters the NCO. The NCO loads ``RATE_RATIO`` from that sample, so
``o_nco_rescale`` in the next cycle scales the held words by the new ratio. The epoch was first
taken as the Farrow took the flagged sample from the ring. The rescale then reached the NCO before
the new ratio and scaled the held words by the old one (1.0 in ``make
top-loop_rate_change_verify_4m``), so REACQUIRE could not relock at the new rate. The NCO writes an estimate load 15 clocks after ``o_nco_est_load`` and cannot
take a rescale before then, so a rate epoch that arrives in the 15 cycles after the decision of an
``o_nco_est_load`` is held, and the state machine sees it 16 cycles after that decision. The NCO then
shows the estimate, and both the NCO and the verify reference rescale it. Without the hold the NCO
dropped the rescale and kept an old-rate word, and the reference was the rescaled word from before
the load. A presence rise is ``i_presence`` high after a cycle in which it was low. The
presence history is held low in IDLE, so a signal that is already present at enable counts as a rise in
the first PRESENCE cycle. An estimate result is ``i_est_done`` after the controller's own start (see
below). Within a state the rows are in priority order, and ``i_clear`` low with ``i_enable`` high is
assumed. When ``i_clear`` is high or ``i_enable`` is low the next state is IDLE, whatever the state.

.. list-table::
   :header-rows: 1
   :widths: 14 34 14 38

   * - State
     - Condition
     - Next
     - Pulses
   * - IDLE
     - always
     - PRESENCE
     -
   * - PRESENCE
     - presence rise
     - ESTIMATE
     - ``o_mark_set``, ``o_est_start``
   * -
     - ``i_presence`` high, estimate restart allowed (see below)
     - ESTIMATE
     - ``o_mark_set`` unless a mark from a presence rise is valid, ``o_est_start``
   * -
     - timeout (blind retry)
     - ESTIMATE
     - ``o_mark_oldest``, ``o_est_start``, ``o_ev_timeout``
   * - ESTIMATE
     - result with ``i_est_valid``
     - PULLIN
     - ``o_nco_est_load``
   * -
     - result without ``i_est_valid``
     - PRESENCE
     - ``o_ev_est_fail``
   * -
     - timeout
     - PRESENCE
     - ``o_ev_timeout``
   * - PULLIN
     - rate epoch
     - REACQUIRE
     - ``o_nco_rescale``
   * -
     - lock
     - VERIFY
     -
   * -
     - timeout
     - ESTIMATE
     - ``o_ev_timeout``, ``o_est_start``
   * - VERIFY
     - rate epoch
     - REACQUIRE
     - ``o_nco_rescale``
   * -
     - no lock, fallback allowed (see below)
     - REACQUIRE
     -
   * -
     - no lock
     - ESTIMATE
     - ``o_est_start``
   * -
     - timer at ``VERIFY_WINDOW``, frequency check passes
     - TRACK
     - ``o_ev_lock``, ``o_rewind_req``
   * -
     - timer at ``VERIFY_WINDOW``, frequency check fails
     - ESTIMATE
     - ``o_ev_false_lock``, ``o_est_start``
   * -
     - timeout
     - ESTIMATE
     - ``o_ev_timeout``, ``o_est_start``
   * - TRACK
     - rate epoch
     - REACQUIRE
     - ``o_nco_rescale``, ``o_mark_clear``
   * -
     - false lock (see below)
     - REACQUIRE
     - ``o_ev_false_lock``, ``o_nco_est_load``, ``o_mark_clear``
   * -
     - no lock and ``i_rewind_busy`` low
     - HOLD
     - ``o_ev_lock_loss``
   * - HOLD
     - rate epoch
     - REACQUIRE
     - ``o_nco_held_load``, ``o_nco_ramp_load``, ``o_mark_clear``, then ``o_nco_rescale``
   * -
     - lock and ``i_present``
     - TRACK
     -
   * -
     - timeout
     - REACQUIRE
     - ``o_ev_timeout``, ``o_mark_clear``, ``o_nco_held_load``, ``o_nco_ramp_load``,
       ``o_tim_rate_load``
   * - REACQUIRE
     - lock
     - VERIFY
     -
   * -
     - timeout
     - ESTIMATE
     - ``o_ev_timeout``, ``o_est_start``

Further rules:

- A presence rise in ESTIMATE, PULLIN or REACQUIRE pulses ``o_mark_set`` without a change of state,
  but only while the controller holds no valid mark. Replay is thus armed again after a failed
  reacquisition, while a fade between the onset and the lock, which makes presence fall and rise
  again, leaves the mark at the onset. Moving it would lose every bit before the fade although the
  ring still holds them. A presence rise in PRESENCE always pulses ``o_mark_set``, since PRESENCE is
  only reached after an estimate has failed or timed out and the next rise starts a new acquisition.
- PRESENCE is entered with ``i_presence`` high only after an estimate has failed or timed out on a
  signal that is still there, for example one that ran over the end of a blank. The controller then
  restarts the estimate at once, without waiting for a new presence rise or for the blind retry of
  ``TO_PRESENCE``. A valid mark taken at a presence rise is kept with its decision point, because the
  bits from the onset would otherwise be lost while the ring still holds them. Without one (no valid
  mark, or a mark at the oldest sample) the restart takes a new mark as at an onset. In
  ``make top-doppler_1m`` a restart that moved the mark began the replay 168 bits past the leading
  marker of frame 1, which was lost with no report. At most two such restarts are made in a
  row. The allowance returns to two in every cycle with ``i_presence`` low, with
  ``o_nco_est_load``, and on ``i_clear`` or a disable. A signal that never gives a valid estimate
  therefore costs at most three estimates back to back, each a full collection and FFT, before the
  controller waits in PRESENCE for a presence rise or its timeout again.
- Every entry to ESTIMATE without a valid mark pulses ``o_mark_oldest``. The controller counts a mark as
  valid from ``o_mark_set`` or ``o_mark_oldest`` until ``o_mark_clear``, ``i_rewind_done``, ``i_clear``
  or a disable. The blind retry from PRESENCE always pulses ``o_mark_oldest``.
- Leaving TRACK or HOLD for any state other than TRACK or HOLD pulses ``o_mark_clear``. This includes a
  clear or disable from those states. ``o_mark_clear`` never meets ``o_mark_set`` or ``o_mark_oldest``.
- A rate epoch in REACQUIRE pulses ``o_nco_rescale`` and stays in REACQUIRE without restarting its
  timer. A rate epoch in IDLE, PRESENCE or ESTIMATE is ignored, since no frequency is held there.
- ``o_rewind_req`` goes out at every VERIFY to TRACK step. The ring decides whether a fresh mark makes
  it rewind. A loss of lock in TRACK is not acted on while the loops run on replayed samples, which is
  while ``i_rewind_busy`` is high and afterwards until ``i_rd_index`` reaches the value ``i_wr_index``
  had in the cycle of the VERIFY to TRACK step (compared modulo 2^40). The replay starts at the mark,
  up to one presence window before the onset, so the lock detectors first see noise again. Without a
  rewind the reader is live and the hold-off lasts only the few samples of the ring level.
- ``o_deliver`` is low in the first cycle of TRACK after VERIFY, the cycle of ``o_rewind_req``. A
  sample taken with delivery on in that cycle would move the ring's first undelivered sample to the
  live point, and the rewind would then start there instead of at the mark.
- When VERIFY reaches its window with the frequency check ready in the same cycle as its timeout, the
  window wins. When an estimate
  result meets the ESTIMATE timeout, the result wins.

Lock loss while the reader lags
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The lock detectors judge the samples that the loops take, so the lock-loss bound (timing section)
counts from the cycle in which the first affected sample reaches the loops, not from its arrival at
``i_smp``. In live operation the two differ by a fixed latency. After a rewind the sample also waits in
the ring until the reader has read the backlog ahead of it.

The loops take at most one 4-sps sample per clock, which uses r = sps/4 ring samples, between 1 and
2 at every D from 2 to 64. A sample written with a backlog of B samples ahead of it is therefore read
B / (r · 360 MHz) later, and B is at most the ring of 65,536 samples. The largest drain lag is 182.0 µs
at 4 samples per bit and 91.0 µs at 8, at every D, because the reader pace does not depend on D. The
drain itself lasts longer, since the writer adds samples meanwhile:

.. list-table::
   :header-rows: 1
   :widths: 10 22 34 34

   * - D
     - Ring span
     - Largest drain lag (4 to 8 sps)
     - Full-ring drain (4 to 8 sps)
   * - 2
     - 364 µs
     - 182.0 to 91.0 µs
     - 364.1 to 121.4 µs
   * - 4
     - 728 µs
     - 182.0 to 91.0 µs
     - 242.7 to 104.0 µs
   * - 8
     - 1.46 ms
     - 182.0 to 91.0 µs
     - 208.1 to 97.1 µs
   * - 16
     - 2.91 ms
     - 182.0 to 91.0 µs
     - 194.2 to 94.0 µs
   * - 32
     - 5.83 ms
     - 182.0 to 91.0 µs
     - 187.9 to 92.5 µs
   * - 64
     - 11.65 ms
     - 182.0 to 91.0 µs
     - 184.9 to 91.7 µs

Output backpressure slows the reader further. The lag then grows up to the ring span before the ring
overruns, and at D = 1, where nothing drains, up to 182 µs.

The hold-off of the rule above still applies, so a loss that reaches the loops during a replay is acted
on when the reader reaches the live point, at most one full-ring drain later. The rule is kept because a
replay without a presence decision point (a mark at the oldest sample after a blind retry) starts on
whatever the ring holds, with the live lock levels and no replay hold. Presence never rose for such a
mark, so the present flag can stay low on the signal too, and a HOLD entered there would freeze the
loops on every sample and time out. Where a decision point applies, the replay hold already keeps both
lock levels up to the point, and the hold-off only delays a real loss between the point and the live
point. In ``raw_handover_dropout_track_29m`` that delay put HOLD 112 µs after the dropout against the
53 µs of the bound.

Verify fallback
^^^^^^^^^^^^^^^

At 5 dB the loops can lock early in PULLIN on a timing lock that noise has produced, and then lose
lock in VERIFY. A new estimate costs about 1.7 ms at 4 Mbps with 2,048 points, while the frequency
reached in PULLIN is usually still good. A loss of lock in VERIFY therefore goes back to REACQUIRE
when the estimate is recent. REACQUIRE loads nothing, so the loops pull in again from the frequency
and ramp words that the NCO holds, and the verify reference is kept. The next VERIFY checks the
frequency against the same estimate.

A rate epoch needs two fallbacks. Both lock detectors still hold the lock reached before the epoch,
so REACQUIRE passes to VERIFY in its first cycle. That VERIFY loses lock once the carrier detector
judges samples at the new rate (5 µs later in the 4 Mbps case), and the next one can lose it again
when the first timing window at the new rate ends (80 µs later in ``make
top-loop_rate_change_verify_4m``). The fallbacks let the loops relock from the rescaled NCO words
instead of running a full estimate.

The rule is kept in a count of the fallbacks left:

- Every ``o_nco_est_load``, that is the ESTIMATE to PULLIN step and an in-track false lock, sets it
  to 1, and every ``o_nco_rescale`` sets it to 2.
- Each fallback lowers it by 1, and any step to a state other than PULLIN, VERIFY or REACQUIRE (a
  clear or a disable included) sets it to 0.

A loss of lock in VERIFY takes the fallback only while the count is above 0, so there is at most one
fallback per estimate load and two per rate epoch. The estimate is then at most ``TO_PULLIN`` +
``TO_VERIFY`` old (or ``TO_REACQ`` + ``TO_VERIFY`` after an in-track false lock), and at most four
timed states pass between entering PULLIN, VERIFY or REACQUIRE from another state and leaving that
group, or six after a rate epoch. Without a rate epoch the controller reaches TRACK or starts a new
estimate within four state bounds, that is within 4 · (T · max(``TICK_DIV``, 1) + 1) cycles with T
the largest of ``TO_PULLIN``, ``TO_VERIFY`` and ``TO_REACQ``. A rate epoch restarts the count with a
bound of six state bounds. At the reset values one fallback adds at most ``TO_VERIFY`` + ``TO_REACQ``
= 1 ms before the new estimate.

Verify frequency check
^^^^^^^^^^^^^^^^^^^^^^

VERIFY goes to TRACK only when the NCO is still near the frequency it was started from. This catches a
Costas loop that has locked to a wrong frequency (for example a quarter of the bit rate away) before
any data is delivered. We keep a reference word R, in the same units as ``i_nco_freq``:

- On the ESTIMATE to PULLIN step, R = (EST_FREQ · NCO_SCALE)[55:24], with ``i_est_freq`` and
  ``i_nco_scale`` taken in the cycle of the decision. R is ready 34 cycles after that cycle. A new
  load before then replaces the pending one.
- On entry to REACQUIRE after an in-track false lock, R is the converted estimate that the NCO is
  loaded with.
- On entry to REACQUIRE from HOLD by its timeout, R is the held frequency word.
- On every rate epoch that pulses ``o_nco_rescale`` (in PULLIN, VERIFY, TRACK, HOLD or REACQUIRE),
  R = (F · RATE_RATIO)[61:30], with ``i_rate_ratio`` taken in the cycle of the decision. F is the held
  frequency word for an epoch in HOLD and ``i_nco_freq`` in that cycle otherwise. This is the rescale
  that the NCO applies to its word, so R is the held frequency in the units of the new rate. R is
  used from 48 cycles after the decision, because the NCO shows its rescaled word 44 cycles after
  the decision (one cycle to ``o_nco_rescale`` and 43 in the NCO), or 45 cycles after an epoch in
  HOLD. The NCO also scales its 24 fraction bits, so R can differ from the rescaled NCO word by up to
  4 LSB.
- A verify fallback keeps R, whether it is ready or still pending.
- A clear or a disable drops the reference.

``i_rate_ratio`` is ``RATE_RATIO`` (R_old / R_new, UQ2.30) from the pending configuration, as the NCO
loads it at the epoch. The controller's multiplier serves one load at a time, and a new load replaces
one still pending.

The compare is a three-stage pipeline, with one 32-bit add in each stage: D = ``i_nco_freq`` − R (32-bit
wrap), then abs(D), then abs(D) > ``FALSE_LOCK_THRESH``. It is valid once VERIFY has held for three
cycles with R ready (after a rate epoch, from 48 cycles after the decision), and it then judges
``i_nco_freq`` of three cycles earlier. At the window, VERIFY waits for a valid compare. If abs(D) is at
most ``FALSE_LOCK_THRESH`` it goes to TRACK as before. Otherwise it goes to ESTIMATE and pulses
``o_ev_false_lock``. When the reference was ready at entry, VERIFY therefore lasts at least four cycles,
which every window of one microsecond or more already gives.

A verify failure counts as a false lock. It moves ``CNT_FALSE_LOCK``, like the in-track check, and no
other counter. It is not a timeout and it does not load the NCO, because the estimate is rerun in
ESTIMATE.

``FALSE_LOCK_THRESH`` is in frequency-word units for both checks, so it scales with the bit rate. The
reset value, 2,147,484, is 20 kHz at 10 Mbps and 0.2 % of the bit rate at any rate. It must cover the
estimator error plus the pull of the carrier loop during PULLIN and VERIFY.

Estimator starts
^^^^^^^^^^^^^^^^

``o_est_start`` is a one-cycle pulse, sent only in a cycle after ``i_est_busy`` was low. On entry to
ESTIMATE the start goes out in the first cycle that finds the estimator idle, normally the first cycle of
the state. Only an ``i_est_done`` that follows the controller's own start is taken as a result, and any
state change drops an outstanding start, so a late result from an earlier run is ignored. The
ESTIMATE timeout runs from entry, including any wait for the estimator.

In TRACK the estimator reruns on ``i_est_request`` and, when ``ACQ_CFG.EST_PERIODIC`` is set, every
``EST_PERIOD`` microseconds. The period counter restarts at TRACK entry and at every rerun. A request or
a period slot that finds the estimator busy, or a run of its own still outstanding, is dropped. Requests
outside TRACK are ignored.

False lock, Doppler rate and ramp preload
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A valid in-track result is converted to frequency-word units exactly as the NCO loads it:
W = (EST_FREQ · NCO_SCALE)[55:24], with ``i_nco_scale`` taken in the cycle of ``i_est_done``. 33 cycles
after ``i_est_done`` the controller forms D = W − ``i_nco_freq`` (32-bit wrap), and 35 cycles after it
compares the magnitude of D with ``FALSE_LOCK_THRESH``. Above it, the loop has false-locked and the
controller enters REACQUIRE in the next cycle with ``o_nco_est_load``, so the NCO restarts from this
estimate. An invalid in-track result is ignored and not counted.

Otherwise W is kept, and when an earlier in-track result is kept as well, ``o_doppler_rate`` takes
W − W_previous from 36 cycles after ``i_est_done`` on. Its unit is one frequency-word LSB per estimate
interval, which is ``EST_PERIOD`` microseconds for periodic reruns. At 10 Mbps one LSB is 9.3 mHz, so
3 kHz/s over 8.192 ms reads about 2,640. The history is dropped on leaving TRACK, on an invalid result and
on a dropped period slot, and ``o_doppler_rate`` returns to 0 on ``i_clear``.

With ``ACQ_CFG.RAMP_PRELOAD`` set and a periodic result, the controller also preloads the NCO ramp. The
ramp in F_ext LSB per sample is Δ·2^24 / (samples per interval), and the 4-sps sample rate follows from
``NCO_SCALE`` as 0.6 · 2^24 / ``NCO_SCALE`` samples per microsecond. With ``EST_PERIOD`` = 2^P µs this
gives

   ramp = Δ · NCO_SCALE · 5/3 / 2^P

which needs no divider. The controller computes it as

   ramp = sat32(sat32((Δ · NCO_SCALE) >>> P) · 109,227 >>> 16)

with P the index of the highest set bit of ``EST_PERIOD`` and 109,227 = 5/3 in Q1.16 (relative error
3·10^-6). ``o_nco_ramp_load`` pulses with ``o_nco_ramp`` 103 cycles after ``i_est_done``. A period that is
not a power of two is rounded down to one, which overstates the ramp by up to a factor of two. A rerun
on request starts the next period count afresh, so a periodic result that follows it spans the same
interval to within one microsecond.

The check takes one result at a time. A valid result that arrives while it is still working (up to
103 cycles after the previous one) is ignored, which never happens with estimates that each take a
full collection.

Shared multiplier
^^^^^^^^^^^^^^^^^

``bgm_acq_ctrl_mul`` forms the signed-by-unsigned 64-bit product one multiplier bit per cycle, with a
single 33-bit add in each cycle, which is the one wide add that a 360 MHz stage allows. The result is
valid 33 cycles after the start. A start replaces a multiply in flight, and only the latest start
delivers a result.

The controller starts it for the reference on the ESTIMATE to PULLIN step and on a rate epoch. The
check starts it for W and twice for the ramp, and only in TRACK without a state change. The two
never start together, and the check never starts while a reference load is pending. A result goes
to whichever of the two made the latest start. A running check is dropped on any state change and
in any cycle with a reference start, so a rate epoch in the middle of the ramp sequence leaves no
ramp load behind. The formal proof covers all of this, and that ``o_nco_ramp_load`` comes only in
TRACK and with no reference start since the check's own last start.

Bounds
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Bound
   * - PRESENCE, ESTIMATE, PULLIN, VERIFY, REACQUIRE
     - Left within T · max(``TICK_DIV``, 1) + 1 cycles of entry, T the state's timeout. With the
       register widths this is at most 65,535 · 65,535 + 1 cycles, whatever the inputs and even if the
       registers change during the state. The frequency check does not change the VERIFY bound,
       because a VERIFY that waits for its compare is still left by its timeout.
   * - HOLD
     - Left within 3 · T · max(``TICK_DIV``, 1) + 1 cycles of entry, T = ``TO_HOLD``, because each of
       the two restarts comes before the timeout would fire. At most 3 · 65,535 · 65,535 + 1 cycles.
   * - TRACK
     - Left in the cycle after lock is seen missing outside the replay hold-off, after a rate epoch, or
       after a false-lock decision.
   * - IDLE
     - Left in the cycle after ``i_enable`` is high with ``i_clear`` low.
   * - PULLIN, VERIFY and REACQUIRE together
     - Left within four state bounds of entering the group, and within six state bounds of a rate
       epoch (see the verify fallback).

Each bound is an assertion in the RTL, written as a clocked ``assert property`` of one expression over a
cycles-in-state or cycles-in-group counter, so that both Verilator and the formal flow read it.
``formal/acq_ctrl`` proves all of them, that ``o_replay_hold`` is high only in TRACK, that no
rescale decision comes within 15 cycles of an ``o_nco_est_load``, that HOLD goes to TRACK only with
both locks and ``i_present``, that the held load comes only in REACQUIRE and that ``o_lock_en``
follows the state, with ``abc pdr`` (an unbounded proof) on the controller with 3-bit timeouts and a
2-bit tick divider. There a timed state is left within 7 · 3 + 1 = 22 cycles, HOLD within
3 · 21 + 1 = 64 cycles, and the group within 4 · 22 = 88 cycles, or 6 · 22 = 132 cycles after a
rescale. Lowering the VERIFY
bound or the group bound by one cycle made the proof fail, and so did a fallback that left its flag
set. Both were checked on the single fallback flag, before a rescale allowed two. Lowering the HOLD
bound by one cycle made the proof fail at step 108. The proof is run by
``make formal FORMAL_SBY=formal/acq_ctrl/acq_ctrl.sby`` (23 assertions, 363 s in the 2-core CI run of
commit 8d84595).

Verification
^^^^^^^^^^^^

``make unit-acq_ctrl`` compares the controller with a cycle model written from this section, on every
output in every cycle. A directed walk covers each transition with its pulses, the exact verify-window
and hold-timeout lengths, a loss of lock held off during a rewind and during the replay that follows
it (up to one sample before the live index), a replay hold in the first cycle of a rewind, none
in a settle pass past the presence decision point, a hold from the rewind target to one sample
before the point that ends at it, no hold in a second replay after the
reader was live, a false lock from a 40 kHz estimate
error at 10 Mbps, a rate epoch in TRACK and a periodic run with ramp preload, checked against
Δ · NCO_SCALE · 5/3 / 2^P. The verify frequency check has its own directed cases:

- NCO exactly ``FALSE_LOCK_THRESH`` from the loaded estimate, which passes to TRACK.
- NCO one word beyond it (below the estimate), which goes to ESTIMATE with ``o_ev_false_lock`` after
  the normal window and is counted once.
- Lock in PULLIN before the reference is ready with a zero window, where VERIFY waits for the compare.
- VERIFY from REACQUIRE after a hold timeout, with the NCO moved by one word over the threshold (fails)
  and by exactly the threshold (passes).
- VERIFY after a rate epoch to half the bit rate, with the NCO at the rescaled word plus the
  threshold and far from the old word, which passes.
- A zero window after a rate epoch, with the NCO showing its rescaled word 44 cycles after the
  decision, where VERIFY waits for the rescaled reference and passes.
- A rate epoch followed by a loss of lock in REACQUIRE, with the NCO pulled one word beyond the
  threshold from the rescaled word (fails, counted once) and exactly the threshold (passes).
- A rate epoch four cycles after ``o_nco_est_load`` in PULLIN, while the NCO still shows an unrelated
  word. The rescale must come 16 cycles after the load decision, and VERIFY must pass with the NCO
  at the rescaled estimate plus the threshold. The controller without the hold fails this case.

A decision point two ring lengths and then 2^39 samples behind the writer must not hold a
replay, while one a ring length behind still must. The controller without the drop fails this
case.

A fade has its own directed case. Presence falls and rises again in ESTIMATE and, after a verify
fallback, in REACQUIRE. Neither rise may move the mark, and the replay hold must end at the decision
point of the first rise. After TRACK is left, a rise in REACQUIRE must set the mark again. The
controller that moved the mark on every rise fails this case.

A rate epoch while the check forms a ramp (periodic estimates with ramp preload) must stop the
check. No ramp load may follow, also after the controller is back in TRACK, and VERIFY must pass
on the rescaled held word. The controller before the explicit drop on a reference start passes
this case too, because a rate epoch in TRACK always changes the state.

The verify fallback has four directed cases. A loss of lock in VERIFY after an estimate goes to
REACQUIRE without a pulse, and a second loss goes to ESTIMATE with ``o_est_start``. A fallback whose
REACQUIRE times out reaches ESTIMATE after exactly ``TO_REACQ`` ticks. A loss in VERIFY after a hold
timeout goes straight to ESTIMATE. After a rate epoch in TRACK with both lock levels still high,
VERIFY follows at once, and its loss of lock must go to REACQUIRE and then to TRACK, while after
the next epoch two losses must go to REACQUIRE and the third must run the estimate. The controller whose rate epoch cleared the flag
fails the bench.

``o_gear`` is checked in every cycle against the model, which registers it from the next state and
``i_car_lock``. The random inputs toggle carrier lock in every state, and the bench fails unless the
track gear is seen in PULLIN or REACQUIRE.

HOLD and the held state have their own directed cases, in which the NCO and timing inputs move in
HOLD as loops on a false presence would:

- The held words equal those of the HOLD entry and do not move in HOLD. Both locks without
  ``i_present``, and carrier lock alone with it, must leave the controller in HOLD, and both locks
  with it return to TRACK.
- A hold timeout pulses ``o_nco_held_load``, ``o_nco_ramp_load`` with the held ramp and
  ``o_tim_rate_load`` with the held rate, for one cycle and without ``o_nco_rescale``. VERIFY then
  fails with the NCO at the moved word (50,000,000 words away) and passes with it at the held word
  plus ``FALSE_LOCK_THRESH``. The controller that took the reference from ``i_nco_freq`` at the
  timeout fails the first.
- Three present rises in HOLD, 21 cycles apart: HOLD must end exactly ``TO_HOLD`` · ``TICK_DIV`` + 2
  cycles after the second, so the third restarts nothing. The controller with unlimited restarts
  fails this case.
- A rate epoch in HOLD pulses the held load without ``o_tim_rate_load``, then ``o_nco_rescale`` in
  the next cycle, and VERIFY passes with the NCO at the rescaled held word plus the threshold.
- A rate epoch in TRACK takes the held state and loads nothing.
- An estimate restart after a presence rise pulses neither ``o_mark_set`` nor ``o_mark_oldest``, and
  the replay after the lock is held up to the decision point of the rise. A restart after a mark at
  the oldest sample pulses ``o_mark_set``, and a second restart keeps that mark. The controller that
  took a new mark at every restart fails both.
- ``o_est_collect`` is high with the ``o_est_start`` that ends PRESENCE and low after it, and low with
  a start that a busy estimator delayed. The controller that dropped the collection at the end of
  PRESENCE fails the directed walk.

``o_lock_en`` is checked in every cycle against the model and against the state it reports.

The bench fails on the controller without the verify check, and on the controller without the
rescaled reference. Then 150,000 cycles of random inputs and 50,000 cycles of steady lock with
periodic estimates run with resets in mid-traffic and a random ``RATE_RATIO``, with the present flag
toggled and the NCO and timing inputs moved at random. The bench fails if any arc of the state table,
any clear arc, a false lock, ten ramp preloads, ten verify fallbacks, ten hold timer restarts or ten
held loads is missing.

The multiplier checks every product against the simulator's own 64-bit product in the bench runs.

.. list-table:: Results of the last runs
   :header-rows: 1
   :widths: 40 40 20

   * - Run
     - Result
     - Target
   * - Cycle model, directed walk and random inputs
     - passed, with 229 false locks, 32 ramp preloads, 584 verify fallbacks, 947 cycles of
       track gear in PULLIN or REACQUIRE, 48 hold timer restarts and 94 held loads
     - ``make unit-acq_ctrl``
   * - Bounds, group bound, multiplier ownership, replay hold, the rescale after a load, the ramp
       load, the HOLD return, the held load and the lock enable, 23 assertions
     - proved, unbounded
     - ``make formal``
   * - Acquisition at 4 Mbps and 5 dB, 16 seeds
     - 15 of 16 (target met), TRACK 1.85 to 2.19 ms after the onset, timing error at the first
       timing lock within ±0.092 bit. Seed 4, whose presence decision came 31 µs after the onset,
       reached TRACK after 1.96 ms but lost frame 1 (SKIP on frame 2). Without the estimate lead the
       same seeds gave 16 of 16 at 2.02 to 2.29 ms.
     - ``make top-acq``
   * - Top-level cases of HOLD, rate change and the estimate lead
     - ``clean_4m``, ``clean_1m``, ``los_level_3ms_10m``, ``corner_rate_change_4m``,
       ``hold_commit_rate_change_4m``, ``review_reacquire_dropout_4m`` and
       ``review_commit_pullin_4m`` pass. ``dropout_4m``, ``dropout_hold_return_10m``,
       ``dropout_freq_return_4m``, ``hold_freq_step_10m`` and ``los_level_300us_10m`` fail, because
       the ring does not set the present flag yet and the loops still freeze on every sample in HOLD.
       ``acq_pullin_1m``, ``loop_residual_1m`` and ``doppler_1m`` fail (README, Known issues).
     - ``make top-<case>``
   * - False lock, 2 ms of noise, 16 seeds
     - 16 of 16 without lock, on the RTL before HOLD used the present flag (not rerun)
     - ``make top-falselock``
   * - Phase-error variance over the bound at 10 Mbps, 5, 7 and 10 dB
     - 17.20, 1.87 and 1.58 (the 5 dB point misses its target of 2), on the RTL before HOLD used the
       present flag (not rerun)
     - ``make top-jitter``

Known limits:

- The NCO and timing units have no inputs for ``o_nco_held_load``, ``o_nco_held_freq``,
  ``o_tim_rate_load`` and ``o_tim_rate`` yet, so only the ramp word is loaded back.
- After a rate epoch in HOLD the timing rate is the one the Farrow carried across the epoch, which
  includes any correction made on a false presence in HOLD.
- The lead can reach back into the AGC transient at the onset. In ``doppler_1m`` (1 Mbps, 30 dB) the
  presence decision came 121 µs after the onset, so the window of ``EST_CFG.LEAD`` = 128 (107 µs)
  began 14 µs after it, and the first estimate was judged invalid. Copies of the case with a lead of
  64 and of 0 passed. A lead shorter than the presence latency less the AGC settling time avoids this.
- A signal that was acquired through the blind retry, without a presence rise, can keep the present
  flag low. Its HOLD then freezes the loops on every sample and cannot return to TRACK, so every loss
  of lock goes through REACQUIRE.
- The conversion uses the pending ``NCO_SCALE``. Between a commit that changes it and the epoch reaching
  the Farrow, an in-track estimate is converted with the new scale. In normal use the scale changes only
  with the bit rate, which also changes ``FARROW_RATIO`` or ``DLOG2``, and the rate epoch then sends the
  controller to REACQUIRE anyway.
- The ramp preload assumes a power-of-two ``EST_PERIOD``.
- A lock on noise that passes the estimator gets a second VERIFY through the fallback. The frequency
  check against the same estimate still applies to it.
- A third loss of lock after a rate epoch runs a full estimate.
- The 48-cycle wait for the rescaled reference follows the NCO's rescale latency of 43 clocks. A
  slower NCO rescale would let the compare judge the old word and fail a good lock.
- A VERIFY entered straight after an estimate load or a rate epoch waits for its reference, up to
  37 or 51 cycles after the decision. A ``TO_VERIFY`` shorter than that (a few ticks at a small
  ``TICK_DIV``) ends such a VERIFY by its timeout. The reset values leave a wide margin.
