Design review
=============

The plan was reviewed before any design work by reviewers who had no part in it and saw only the
requirements and the plan. They worked concrete cases through it and recomputed its budgets. A second
reading of the plan and the requirements later added the cases marked B1 to B5. Each row gives the
failing case, its severity, the fix now in the design and the test or run that covers it.

Four later changes to the plan were reviewed the same way, by a reviewer who had no part in them and
read only the requirements and the specification: the fallback from VERIFY to REACQUIRE, the replay
hold before the presence decision point, the active-arm timing detector with the lock strength test
and the narrow loop delays, and the rescaled verify reference with one shared multiplier. Its cases
are C1 to C7. A row whose fix is built names it and the test that covers it. The other rows give the
fix proposed, and the README lists them as known issues. Rows L1 and L2 record later changes to the
timing lock detector that came from measurements rather than from a review.

A later change to the plan was reviewed the same way: HOLD relocks with running loops, the frame
synchronizer tries its flywheel position after a loss, every delivered bit is judged by lock levels
measured where it was read, and the lock bits of STATUS stay 0 before PULLIN. Its cases are rows 10
to 13.

The rows after C7 did not come from a review. They record faults found by top-level runs, random
draws and measurements, and the changes made for them: Q1 in the detector, L1 and L2 in the timing
lock detector, FS1 to FS4 in the frame synchronizer, R1 to R6 in the replay ring, and A1 and A2 in
acquisition at 1 Mbps.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - At 4 Mbps the presence decision comes about 0.1 ms (400 bits) after the onset. Delivery starting
       at that mark loses every bit before it, so a frame whose marker falls there is lost whole.
     - high
     - The mark is backdated by the presence detector's fixed latency. Two-pass rewind: a settle pass
       with delivery off and frozen integrators, a phase step-back, then delivery from the mark.
     - ``make top-clean_4m`` and ``make top-doppler_4m`` (scoreboard checks the first frame after the true onset), ``make unit-replay``; the 16-seed ``make top-acq`` target run
   * - 2
     - A lock after REACQUIRE rewound to a stale mark and delivered up to 9,000 bits a second time with
       good status.
     - high
     - Only the first lock after a fresh mark rewinds. The mark is cleared at enable, soft reset, commit
       and on leaving TRACK or HOLD. The rewind target is clamped to the latest of the mark, the oldest
       sample in the ring, the first sample since the clear and a lead of 40 samples ahead of the first
       undelivered sample, which the delivery pass replays without dlv (a target at that sample itself
       lost the first undelivered bit in ``los_level_300us_10m``).
     - ``make unit-replay`` (stale marks, clamps, lost heads), formal ``replay_order`` (delivered indices strictly increase), ``make unit-acq_ctrl`` (mark cleared on leaving TRACK and HOLD), ``make top-dropout_4m``
   * - 3
     - A +90 degree slip and a -90 degree slip inside one 8,920-bit frame leave both markers in the same
       form, so about 2,000 wrong bits went out with good status.
     - high
     - Bits are flagged on any arm-parity change and when the loop's accumulated phase correction leaves
       its slow reference by more than the excursion threshold (38 degrees by default). A pair of pure 180 degree channel steps inside one frame
       is stated as undetectable without data aid.
     - ``make unit-framesync`` (slip pair flagged by PARITY), ``make unit-carrier`` (60 and 90 degree steps flag EXCURSION), ``make top-corner_phase_jump_10m``
   * - 4
     - Soft reset with beat 601 of 1,115 waiting under TREADY low dropped TVALID without a handshake. The
       frame never got TLAST and merged with the next one, which was marked good.
     - high
     - The output keeps the pending beat until accepted, the frame synchronizer closes the open frame
       with TLAST and ABORT, then the datapath is cleared. A busy bit covers the sequence. Ring overrun
       and loss of delivery use the same close path.
     - ``make top-soft_reset_10m``, ``make unit-framesync`` (close request mid-frame), ``make unit-output``, ``make unit-regs`` (close sequence)
   * - 5
     - A 4 to 2 Mbps commit with 45,000 old-rate samples in the ring resampled them at the new ratio and
       kept the held frequency in old units, so REACQUIRE started 100 kHz off.
     - high
     - Configuration epochs travel with the data. The held frequency and ramp are rescaled by the
       programmed rate ratio and its square.
     - ``make top-corner_rate_change_4m``, ``make unit-nco`` (rescale), ``make unit-acq_ctrl`` (rate change to REACQUIRE)
   * - 6
     - The every-sample Costas detector leaves the phase variance at 4 to 5 times the bound at every loop
       bandwidth, which misses the target of two times.
     - high
     - The every-sample detector runs in PULLIN only. VERIFY, TRACK and HOLD use the per-bit detector on
       the active arm with its own gains.
     - ``make top-jitter`` target run against the bound; the float check in ``dv/unit/carrier/jitter_check.py``
   * - 7
     - At D = 1 the Farrow's stalls added backlog that a one-sample-per-clock reader could never drain,
       so the ring overran within seconds.
     - medium
     - The ring hands the Farrow up to two samples per clock, and the Farrow's base index has a
       one-sample hysteresis window. The received-rate ceiling at D = 1 is a stated limit.
     - ``make unit-timing`` (ratio 1.0 with no backlog growth, two inputs per clock), ``make unit-replay`` (two-per-clock drain), ``make top-clean_90m``
   * - 8
     - The plan stated one butterfly per clock for the FFT, which two single-port banks cannot give.
     - low
     - Half a butterfly per clock, 22,528 clocks for 2,048 points. The acquisition budget already used it.
     - ``make unit-estimator`` (22,706 clocks from the last window value to done at 2,048 points)
   * - 9
     - At the plus or minus 200 kHz edge at a bin midpoint and 5 dB the estimator's peak-to-mean is
       14.0 dB with signal against 11.6 dB on noise alone.
     - medium
     - The validity threshold is programmable, 14 dB by default. With the half-bin search of row B2 the
       16-seed model (``make model-margin``) gives 21.9 dB with signal against 12.2 dB on noise at 4 Mbps.
     - ``make unit-estimator`` (noise-only rejection), ``make top-noise_2ms``, ``make top-corner_bin_edge_4m``, the ``make top-falselock`` target run
   * - B1
     - Shadow writes made after a commit reached samples of the committed epoch still waiting in the
       ring, so they were processed with a mixture of two configurations.
     - high
     - At commit the shadow is copied into a pending set from which every unit loads. A second commit is
       refused until the frame-level fields have switched.
     - ``make unit-regs`` (a shadow write after the commit stays out of the pending set, second commit refused)
   * - B2
     - At 1 Mbps the estimator's single-line peak-to-mean falls to about 8.5 dB, below the worst
       noise-only peak, so no threshold separates signal from noise.
     - high
     - Half-bin positions are searched and the CIC droop is equalized before the peak-to-mean test. The 16-seed model (``make model-margin``) gives 16.1 dB with signal against 11.0 dB on noise at 1 Mbps. Combining both lines was not built, because the second transform misses the 4 Mbps budget.
     - ``make unit-estimator`` (1 Mbps at both 200 kHz edges at a bin midpoint under a 3 kHz/s ramp); 16-seed model margin from ``make model-margin``
   * - B3
     - A frame left open by a lock loss that ended in reacquisition continued into the next pass's frame,
       whose last beat reported good status.
     - high
     - When delivery stops with a frame open, the frame synchronizer ends it at once with TLAST and
       ABORT, in stream order.
     - ``make unit-framesync`` (dlv drop mid-frame ends the frame with ABORT), ``make top-dropout_4m``
   * - B4
     - After a failed reacquisition the estimate started without a presence event, so no mark was set and
       about 8,000 bits before lock were discarded although the ring still held them.
     - high
     - Presence sets the mark in every state without lock. An estimate that starts without a presence
       event marks the oldest undelivered sample.
     - ``make unit-acq_ctrl`` (presence in unlocked states sets the mark, an estimate without presence marks the oldest undelivered sample)
   * - B5
     - A commit accepted while frame-locked was followed by a fade that sent the synchronizer to search
       before the epoch bit arrived. It then searched for the old marker for ever.
     - medium
     - When the epoch bit arrives and the synchronizer is not locked, the frame-level fields switch at
       that bit and any open frame is aborted.
     - ``make unit-framesync`` (marker change switched at the epoch bit while unlocked)
   * - C1
     - A commit that changes the rate while the controller is in PULLIN, VERIFY or REACQUIRE leaves the mark before the epoch sample. The rewind at TRACK replays old-rate samples through the new configuration with the rescaled NCO word, the epoch sample is taken a second time and rescales the NCO again, and REACQUIRE then times out into a full estimate.
     - high
     - The ring raises its first undelivered sample past every epoch sample taken outside the settle
       pass. The rewind target is never before that sample, so no rewind replays a sample written
       before the newest epoch sample the reader has taken, and that epoch sample is taken once. The
       settle pass ends short of an epoch sample it has not yet taken, so pass 2 takes it for the
       first time, after the older samples. The samples before such a commit are not delivered.
       Running this case showed a second fault: the rescale reached the NCO before the epoch sample
       and scaled the held words by the old ratio. The controller now takes the rate epoch as the
       flagged sample enters the NCO, which loads the new ratio from it.
     - ``make top-corner_commit_rate_change_4m`` (relocks from the rescaled NCO without an estimate), ``make unit-replay`` (epoch read live before a rewind, epoch written while the settle pass waits for the writer, both required in every run), formal ``replay_order`` and ``replay_prove``, ``make top-review_commit_pullin_4m`` and ``make top-review_commit_verify_4m`` (a commit in PULLIN and in VERIFY, relock without an estimate)
   * - C2
     - At 1 Mbps a 100 µs dropout can drop timing lock through the strength test, because a 256-bit window then holds the whole dropout. The next window that can set lock ends about 400 µs later, after ``TO_HOLD``, so HOLD goes to REACQUIRE, the open frame is aborted and frame sync needs two more markers.
     - high
     - The strength test only sets timing lock. Lock is held on the phase test alone (m at or above its
       hold level), so a window that holds a dropout no longer drops it. The cost is a slower release
       on noise: a window keeps lock on noise alone with probability 0.25 instead of 0.03, so lock
       outlasts a real loss by about a third of a window on average.
     - ``make unit-timing_lock`` (a burst of energy off the spectral lines with the strength below its old hold level in some window for every placement, no fall of lock). No top-level ``dropout_1m`` case yet, and the 1 Mbps seeds of ``make top-recovery`` do not reach this case.
   * - C3
     - The strength levels (6 to set, 3 to hold) are fixed while lambda on a signal grows with the lock window. At 8 samples per bit and 5 dB about 1 % of windows fall below the hold level, so a locked loop drops to HOLD hundreds of times a second, and with ``TIM_LOCK_CFG.WINDOW`` of 6 a clean signal never sets lock.
     - medium
     - ``TIM_LOCK_CFG.WINDOW`` is restricted to 8 to 15. A write that sets it to 0 to 7 is refused with
       ``PSLVERR`` and changes nothing, ``ON`` and ``OFF`` included. Scaling the set level with the
       window was not done, because on noise lambda does not depend on the window. The hold needs two
       weak windows in a row (row L1), which at 8 samples per bit and 5 dB happens in about one window
       in 10^4 rather than one in 100.
     - ``make unit-regs`` (every ``WINDOW`` value, byte 2 written alone and left out, random traffic
       against the model with the rule)
   * - C4
     - A presence rise in REACQUIRE, which the VERIFY fallback now puts on the first acquisition path, moves a valid mark past a fade, so the bits before the fade are never delivered although the ring still holds them.
     - medium
     - A presence rise sets the mark in ESTIMATE, PULLIN and REACQUIRE only while the controller holds
       no valid mark. The mark becomes free again at enable, soft reset and clear, when a rewind has
       used it and when TRACK or HOLD is left. A rise in PRESENCE, which follows a failed estimate,
       starts a new acquisition and always sets the mark.
     - ``make unit-acq_ctrl`` (rises after a fade in ESTIMATE and, after a verify fallback, in REACQUIRE keep the mark and the decision point), ``make top-loop_fade_replay_4m`` (the same loss through ESTIMATE), ``make top-review_reacquire_dropout_4m`` (a dropout in VERIFY, every frame from the onset delivered)
   * - C5
     - A rate epoch within 15 cycles of an estimate load rescales the word from before the load, so the estimate is lost and VERIFY checks against the stray word.
     - low
     - A rate epoch within 15 cycles of an estimate load decision is held until the NCO shows the
       loaded word, 16 cycles after the decision, and is then taken as usual. ``formal/acq_ctrl``
       proves that no rescale decision comes sooner.
     - ``make unit-acq_ctrl`` (rate epoch four cycles after the load, VERIFY against the rescaled estimate), ``make formal`` (``ap_rescale_after_load``)
   * - C6
     - A rate epoch during an in-track check takes the shared multiplier from the check, whose ramp load can then write a wrong ramp word.
     - low
     - The check is dropped on any state change and in any cycle with a reference start.
       ``formal/acq_ctrl`` proves that a ramp load comes only in TRACK and with no reference start
       since the check's last start. A rate epoch in TRACK always left TRACK, which already dropped
       the check, so the case was not reached in the RTL before this change.
     - ``make unit-acq_ctrl`` (rate epoch while the ramp is formed, no ramp load after it), ``make formal`` (``ap_ramp_in_track``, ``ap_ramp_own_product``)
   * - C7
     - The controller's presence decision point is never raised to the oldest ring sample, so after 2^39 samples at D = 1 with presence held it can wrap and hold the loops for a whole replay.
     - low
     - The controller drops the decision point once the writer is two 65,536-sample blocks past it
       (bits 39 to 16 of the write index less those of the point). The ring's clamp keeps every
       rewind target above that, so the drop never removes a hold a replay could use.
     - ``make unit-acq_ctrl`` (a point 2^39 samples old holds no replay, one a ring length old still does)
   * - Q1
     - A slow deep fade is followed by the AGC, so the amplitude test of the quality flag never fires.
       Random draws delivered good frames with wrong bits in an 18 dB fade of 133 µs.
     - high
     - A second quality test compares a 64-bit mean of the detector magnitude with its mean deviation
       against a floor with hysteresis (``QUAL_CFG``), and shares the 32-bit delay and hangover of the
       amplitude test. The specification gives the fades that must and must not be flagged.
     - ``make unit-detector`` (bit-true stream with two −3 dB stretches, model checks on 20 dB and 6 dB
       fades), ``make top-random-16`` (the 18 dB fade that failed), ``make top-fade_deep_10m`` and
       ``make top-fade_shallow_10m``
   * - L1
     - Since the fix of C2 timing lock is held on the phase test alone, so on noise a window keeps
       lock with probability 0.25 and a lock-loss event can come several windows after the signal
       has gone.
     - medium
     - Lock falls on a window that fails the phase test or on the second window in a row with
       lambda at or below 3. One weak window is let through, which keeps the C2 dropout from
       dropping lock. On noise lock is still held after four windows with probability 1.2e-4, and the
       timing section states the bounds per rate.
     - ``make unit-timing_lock`` (lines under energy off the lines in every window must lose lock, a
       40-sample burst that weakens one window must not), ``make top-detect_los_10m``,
       ``make top-detect_los_90m`` and the carrier cases at the same rates
   * - L2
     - Seed 8 of ``make top-acq`` sets timing lock in PULLIN before the timing loop has settled.
     - medium
     - Not fixed. Setting lock on the second passing window in a row was built and run, and
       ``make top-acq`` fell to 13 of 16: in PULLIN at 5 dB the windows pass and fail in turn for a
       whole millisecond in seed 10, and the strobe error at a window end still reached 0.14 bit after
       two passing windows in seed 8. The rule was taken out again. ``probe_tim_index`` and
       ``probe_tim_frac`` give the strobe instant, and ``make top-acq`` now scores the error at the
       first timing lock against the settled band of the timing section.
     - ``make top-acq``
   * - FS1
     - At 1 Mbps the marker of frame 7 starts 1.9 µs before the end of a 100 µs dropout. LOWQ ends on
       bit 18 of that 32-bit marker and NOTRACK covers bits 2 to 14, so frame 6 was flagged and frame 7
       went out good. Its bits happened to be correct.
     - high
     - Flags raised on a marker's bits now reach both frames that the marker bounds. The frame
       synchronizer counts the bits since each fault flag was last seen, and a marker found in SEARCH
       or checked in the frame timing starts the next frame's status with the flags on its bits.
     - ``make unit-framesync`` (flags on the first and last bits of 16, 32 and 64-bit markers, in
       LOCK, on a missed marker and in SEARCH, and on the bit before a marker),
       ``make top-dropout_markers_1m``, ``make top-dropout_markers_10m``, ``make top-recovery``
   * - FS2
     - In raw mode a beat carried only its own bits' flags, so a flag raised up to ``FLAG_LAG`` bits late
       could not reach it. A random draw delivered 3 wrong bits after a -90 degree jump with no flag.
     - high
     - Raw beats wait in the frame synchronizer's queue until the 256 bits after them have arrived, and
       each takes the flags of those bits. The oldest leaves as the newest enters, so a beat still
       leaves for every 8 bits. A stream stop or a switch to framed mode sends the waiting beats first
       with the flags seen so far, then the close beat.
     - ``make unit-framesync`` (late flags on bits 256 and 257 after a raw beat, a close, a ``dlv`` drop
       and a switch with beats waiting), ``make top-raw_jump_dropout_10m``, the carrier cases of the
       lock-loss set
   * - FS3
     - A gap that reaches the frame synchronizer while no frame is open (a lost replay head, row R1)
       was dropped with the search state, so no frame reported the loss.
     - medium
     - The gap is kept and set on the status of the next frame that the search finds.
     - ``make unit-framesync`` (the model keeps the gap for the next frame in every gap outside a
       frame of the soak)
   * - FS4
     - A frame whose marker the search misses is dropped with no report when the search began at the
       start of delivery or is the second one after a loss of frame lock. At 1 Mbps
       ``acq_pullin_1m`` delivered frame 2 as the first frame and nothing reported frame 1.
     - medium
     - The frame synchronizer counts the delivered bits of each search. More than ``frame_len``
       plus a margin of 2^(``pres_window`` - 2) + 4 bits (the replay noise ahead of the onset) before
       the start of the next marker found counts once in ``CNT_FRAME_SKIP``, sets
       ``IRQ_STATUS.FRAME_SKIP`` and puts SKIP (TUSER bit 12, a flag) on the next frame delivered,
       across any stop of delivery. The bits of a CHECK that fails at its first marker count as passed
       over, and a SKIP that such a frame took moves on to the next one. A search that passes the
       limit while a SKIP is pending adds no count, so the count runs at most one ahead of the
       frames delivered with SKIP. A pending SKIP, and now also a pending gap (row FS3), is dropped
       only when the frame opens with its first payload bit, so a stream break right after the
       marker no longer loses it. This reports the loss and does not prevent it.
     - ``make unit-framesync`` (a marker found exactly at the limit and one bit past it, a missed first
       marker, a marker missed after a loss, a failed CHECK, SKIP kept across a stop and dropped by a
       close, and the count of SKIP events against SKIP frames), ``make unit-regs``,
       ``make unit-regs_header``, ``make top-acq_pullin_1m`` (frame 2 carries SKIP, and the case is
       listed as failing), the clean cases at 1, 4, 10 and 90 Mbps (no SKIP)
   * - R1
     - A commit applied between the presence decision and TRACK moves the rewind past the samples of
       the old configuration after the mark (row C1). Their bits were lost without any report.
     - medium
     - The ring keeps the end of the newest stretch passed over at an epoch sample taken without
       delivery. A rewind from a mark before that end reports a lost head: ``o_head_lost``, which
       counts in ``CNT_HEAD_LOST`` and sets ``HEAD_LOST``, and gap on the first sample of pass 2.
       That gap was then lost in the Farrow, whose restart for pass 2 takes several samples before
       its first output and pushes the first of them out of its window unread, so no delivered
       frame carried GAP (``acq_verify_fallback_estimate_4m``). The Farrow now holds a gap taken
       since its last output for the next one, the first delivered bit carries it, and row FS3
       puts it on the first frame delivered.
     - ``make unit-replay`` (a lost head required in the phase that reads an epoch sample before a
       rewind, and checked in every random rewind), ``make unit-timing`` (gap on the first output
       of each delivery pass, fails on the Farrow without the hold), ``make unit-framesync`` (GAP on
       the first frame after a settle pass and a gap, with the marker at the gap, inside the search
       limit, past it and cut by the gap), ``make top-acq_verify_fallback_estimate_4m``,
       ``make top-review_commit_pullin_4m`` and ``make top-review_commit_verify_4m``
       (``CNT_HEAD_LOST`` = 1)
   * - R2
     - An epoch sample written exactly 2^40 samples before the start of a range dropped by an overrun
       (51 minutes at D = 1) matched the modulo range test, and its epoch was carried onto the
       sample after the overrun.
     - low
     - The epoch carry (``bgm_replay_epoch``) forgets an epoch sample once 65,564 samples have been
       written after it, which is past every range start, so the compare never sees an age near
       the wrap.
     - ``make formal`` (``replay_epoch`` at reduced index width; without the age limit the bounded
       task fails at step 21), ``make unit-replay``
   * - R3
     - At 1 Mbps with the onset near a quarter of the bit rate (``corner_quarter_rate_1m``) the first
       two frames after the onset are flagged NOTRACK, which was put down to a mark at the oldest
       sample getting no replay hold.
     - low
     - Not changed. Those frames follow the first lock, whose mark comes from the presence rise and
       is held up to the decision point. A mark at the oldest sample has no decision point, and the
       replay section states why it gets no hold.
     - ``make top-corner_quarter_rate_1m``
   * - R4
     - At 1 Mbps a frame whose leading marker started within about 100 bits of the onset was lost
       with no flag (``acq_pullin_1m``, seeds 0 and 15 of the 1 Mbps recovery set). The settle pass
       of 562 samples lay wholly in the noise before the onset, so pass 2 restarted the loops with
       the state of the live lock and met the onset with a carrier error of 44° and a timing error
       of −0.32 bit.
     - high
     - The ring runs a settle pass from a presence mark that would end before the decision point
       on past it by the settle length, and the controller holds both lock detectors through the
       whole settle pass. Lengthening every such pass, also where it already reached the point,
       lost frame 1 with no flag in seed 1 of ``make top-acq``. Pass 2
       then restarts from a state reached on signal. Frame 1 is now delivered, flagged where its
       bits are wrong. ``corner_quarter_rate_1m`` fails after the change, in its second lock, whose
       rewind the change does not touch (replay section).
     - ``make unit-replay`` (fails on the ring without the extension), ``make unit-acq_ctrl``,
       ``make top-recovery`` (1 Mbps seeds 0 and 15 pass), ``make top-acq`` (14 of 16 as before),
       ``make top-acq_pullin_1m`` (listed as failing)
   * - R5
     - The Farrow control held the delivery restart position (settle-pass start, its net
       correction and up to three outputs of lead) in the width of mu, −8 to +8 input samples. At a
       ratio near 2 it reached 9.5 to 9.8 samples and wrapped to about −6. The clamp at −4 then left
       mu below its window, and ``a_mu_window`` stopped ``top-random-10`` on an RTL with carrier lock
       held low before PULLIN, ``replay_restart_wrap_22m`` (22.6 Mbps) and six 28.9 Mbps cases of the
       seed-10 link. Without assertions the delivery pass would start 16 input samples early.
     - high
     - The restart position, the rate times three and the lead offset are two integer bits wider
       than mu, and the restart shift is clamped to −4 to +23 samples, the most its sample count
       holds. Below the old range every result is unchanged. The clamp at −4 is now reached only
       after the move of row R6. Timing section.
     - ``make top-replay_restart_wrap_22m``, ``make top-farrow_window_29m`` and ``_s2``,
       ``make top-blank_raw_50us_29m`` with ``_s2`` and ``_s3``, ``make top-blank_raw_jump_29m``
       (all failed before), ``make unit-timing``, ``make top-random-10``. Every seeded target (145 runs) gave
       logs identical to those of the RTL before the change, and the 16 seeds of ``make top-acq``
       also identical strobe records and output streams.
   * - R6
     - A settle pass can slide back by more than four input samples. In
       ``drain_farrow_window_25m`` (25 Mbps, ratio 1.8) carrier lock was low for about 4,400 clocks
       at its start, and the strobe moved 0.83 bit the wrong way through the half-bit point, a net
       correction of −6.01 samples. The first delivery output fell 2.28 samples before the rewind
       sample, the restart shift was clamped at −4, which left mu at −2.28, and ``a_mu_window``
       stopped the run before the first delivery strobe.
     - high
     - A start more than half a sample before the rewind sample is moved on by four outputs
       (4·rate, one bit), which keeps the strobes on the settle-pass instants and drops the bit
       before the mark. The lead sent to the NCO is then k + 4, so its phase restarts on the moved
       start as well. Timing and NCO sections.
     - ``make unit-timing`` (fails on the RTL before the change), ``make
       top-drain_farrow_window_25m`` (failed before), ``make unit-nco`` (leads 4 to 7)
   * - A1
     - The programmed estimate lead never applies. The controller sends ``o_est_start`` in the first
       cycle of ESTIMATE, when ``o_est_collect`` has already fallen, and the estimator clears its fill
       in that cycle. ESTIMATE therefore lasts a full collection plus the FFT (1.77 ms at 2,048 points
       and 1 Mbps), and ``loop_residual_1m`` reaches TRACK too late for its third good frame.
     - medium
     - The controller keeps ``o_est_collect`` high through the cycle of the start that ends PRESENCE,
       so the window begins ``EST_CFG.LEAD`` values before the presence decision. ESTIMATE of
       ``acq_pullin_1m`` now lasts 1,661 µs instead of about 1,770 µs, and TRACK comes 2.39 ms after
       the onset. An earlier fix that kept the fill in the estimator made ``doppler_1m``,
       ``review_reacquire_dropout_4m`` and ``review_commit_pullin_4m`` fail. With this one the last
       two pass. The estimator leaves samples flagged ``ovr`` out, so the first estimate of
       ``doppler_1m`` is valid even though its lead covers the clipping of the AGC after the onset.
       That case still fails, on a lock-detector drop just after TRACK that flags frames 1 and 2.
       Controller and estimator sections.
     - ``make unit-acq_ctrl`` (collection with the start that ends PRESENCE, none with a delayed
       start), ``make top-acq_pullin_1m`` and ``make top-loop_residual_1m`` (passing), and
       ``make top-doppler_1m`` (failing)
   * - A2
     - ``loop_late_onset_1m`` and ``corner_quarter_rate_1m`` passed or failed with one step of the DC
       corner, and each ran on its own seed only.
     - medium
     - ``make top-margins`` reruns both cases on 8 further seeds each, and every run must pass. It
       fails on most seeds, on this RTL and on the RTL before it (verification plan). No fix is
       built.
     - ``make top-margins``
   * - A3
     - ``make top-acq`` gave 14 of 16. Seeds 7 and 8 lost lock in VERIFY and never reached TRACK. At
       the PULLIN to VERIFY step both loops changed detector at once, and the timing loop kept the
       pull-in integrator, which carried the pattern noise of the square-law detector: the strobe
       ran 455 to 585 ppm off the bit rate in VERIFY in seeds 7, 8 and 13. Seed 8 entered VERIFY at
       +0.06 bit and lost timing lock at +0.20 bit one window later. Seed 7 entered at −0.25 bit
       after a pull-in that ran 1,000 ppm slow, and carrier lock fell after 21 µs while the carrier
       phase error stayed within 6°.
     - high
     - The loops move to their track detectors one after the other. ``o_gear`` is also high in
       PULLIN and REACQUIRE while carrier lock holds. The timing loop then takes the active-arm
       detector once a window of its square-law loop has passed the lock tests, while the carrier
       keeps the every-sample detector, and the carrier takes the per-bit detector at VERIFY. The
       timing integrator restarts from the nominal rate when the first active-arm entry leaves its
       FIFO. Controller and timing sections.
     - ``make top-acq`` (16 of 16, TRACK 2.02 to 2.29 ms after the onset, none through REACQUIRE),
       ``make unit-acq_ctrl`` (``o_gear`` in every cycle, track gear seen in PULLIN and
       REACQUIRE), ``make unit-timing`` (rate back at nominal 24 strobes after the switch, strobe
       moved by 0.021 bit). ``make top-doppler_1m`` then failed, until the half-bit escape of row A6,
       ``make top-clean_1m`` fails (``dv/known_issues.txt``), and the dropouts of
       ``make top-review_reacquire_dropout_4m`` and the two verify fallback cases were placed anew
       for the later VERIFY.
   * - A4
     - Timing lock was set while the loop ran on the square-law detector, which wanders by up to
       0.2 bit within a window at 5 dB. In ``make top-acq`` seed 7 set lock at −0.278 bit and seed
       13 at −0.155 bit, outside the ±0.125 bit settled band of the timing section.
     - medium
     - The lock detector is cleared at the handover to the active-arm detector, and ``o_lock`` of
       the timing unit is low until then, so lock is set only by a full window judged on that
       detector. Timing lock is no longer reported in PRESENCE or ESTIMATE. Timing section.
     - ``make top-acq`` (worst error at the first timing lock 0.104 bit), the assertions
       ``a_lock_track_only`` and ``a_fresh_window`` in ``bgm_timing``. The fresh window adds up
       to 256 bits before timing lock, which costs ``make top-doppler_1m`` its 2 ms bound (timing
       section).
   * - A5
     - After the verify fallback, REACQUIRE did not reach TRACK. In seed 7 the timing integrator
       that the failed pull-in had wound up was kept, and the strobe ran 1,700 ppm slow for all of
       REACQUIRE (426 µs), which the pull-in loop did not undo. Both lock levels of the
       failed VERIFY were still set, so REACQUIRE went back to VERIFY on them: seed 7 on the old
       timing lock as soon as the carrier relocked, seed 8 on the old carrier lock while the
       carrier phase error passed 45°. Each then lost lock within 15 µs and started an estimate, which
       takes 1.77 ms at 2,048 points and ends after the run.
     - high
     - A loss of carrier lock takes the timing loop back to the square-law detector and clears
       timing lock, and the next carrier lock restarts the timing integrator and needs a fresh
       timing window (rows A3 and A4). A carrier lock that is held while the carrier slips is not
       caught before VERIFY, and the estimate after a second loss is not shortened.
     - ``make unit-acq_ctrl``. In ``make top-acq`` no seed takes the fallback any more. In
       ``make top-review_reacquire_dropout_4m`` (30 dB) lock is lost in the dropout, and REACQUIRE
       reaches VERIFY at 1,732 µs and TRACK at 2,033 µs. With its dropout placed anew for the
       later VERIFY the case passes, and so does ``make top-acq_verify_fallback_4m``.
   * - L3
     - ``STATUS.CAR_LOCK`` could read 1 on noise in PRESENCE after an enable or a soft reset. Both
       carrier lock averages start at zero, so the first strobes of noise give a contrast ratio
       anywhere between −1 and 1, and the on level was passed before the average had settled. With
       a wait of one window, a probe of ``make top-falselock`` still saw carrier lock about 70 bits
       after the reset in one of 16 runs.
     - medium
     - The carrier lock detector sets lock only after 4·2^window strobes since the last reset or
       clear (carrier section, Lock detector). The timing detector already judged only full
       windows. Carrier lock on settled noise is not excluded: two of the 16 runs still set it in
       ESTIMATE. A rule that needs the set test to hold for a window in a row kept it out, but
       slowed acquisition and failed ``make top-dropout_markers_10m``, so it was taken out. This
       is open.
     - ``make unit-carrier`` (600 bits of noise straight after a clear, on which the set and clear
       tests without the wait set lock), ``make top-falselock``, ``make top-noise_2ms``
   * - L4
     - A run of exact zeros at the C0 output kept carrier lock for as long as it lasted. The
       contrast and level averages decay at the same rate, so their ratio keeps its locked value
       until the leak rounds to zero and both freeze.
     - high
     - Carrier lock is refused and dropped while the level mean is below a floor of 256 LSB, 35 dB
       under a clean signal at the AGC target. On exact zeros lock falls within 5.55·2^window bits
       (355 at the default window). The timing detector already dropped lock on zeros and on a
       constant input, whose windows are weak. The bounds for a blanked input are in the timing
       section (Lock-loss timing).
     - ``make unit-carrier`` (exact zeros after a lock, where the rule without the floor keeps it,
       and a constant input), ``make unit-timing_lock`` (zeros and a constant input after a lock),
       ``make unit-detector`` (zeros and a constant input in the bit-true stream, and the flag
       cover of 3,000 bits of zeros in the model)
   * - L5
     - A shorter timing lock window, applied at an epoch while the window count was past its new
       end, never ended a window, so timing lock kept its level until the 16-bit count wrapped.
     - low
     - A change of the window length empties the sums and restarts the count without a decision,
       like a hold.
     - ``make unit-timing_lock`` (the window shrinks past the count while locked, and lines that
       fail the phase test must then drop lock, which fails on the RTL without the restart)
   * - A6
     - ``make top-doppler_1m`` failed after rows A3 and A4. The strobe rested at the half-bit point
       through ESTIMATE, the square-law loop needed about 600 µs of PULLIN to leave the unstable zero of
       its detector, and with the fresh active-arm window PULLIN reached its 1 ms timeout with carrier
       lock and no timing lock.
     - high
     - While the loop runs on the square-law detector, the timing unit compares eight-bit coherent
       sums of the half-bit-rate line at the strobe and at mid-bit over 64 bits, and moves the strobe
       half a bit earlier when the mid-bit sum exceeds 1.25 times the strobe sum. Timing section.
     - ``make top-doppler_1m``: VERIFY 582 µs after the start of PULLIN and TRACK 1,682 µs after the
       onset, 3 good frames. ``make unit-timing`` checks the loop corrections with the jump as a
       loop input and that no jump starts within 0.2 bit of the bit centre. No unit test starts a
       loop at the half-bit point. In ``make top-acq`` every seed reached TRACK 2,025 to 2,326 µs
       after the onset with the timing error at the first lock within 0.104 bit, but every run of
       that target and of ``make top-doppler_1m`` also failed the bench's ``CNT_FRAME_SKIP`` read,
       which the register file of this design answers with PSLVERR.
   * - A7
     - ``make top-blank_raw_1m``: the estimate after the HOLD timeout and REACQUIRE ran over the end
       of a 1,900 µs blank and failed. The controller then waited in PRESENCE with presence high for
       a rise that could not come, and the blind retry of ``TO_PRESENCE`` came only after 5 ms.
     - medium
     - After an estimate fails or times out with presence still high, the controller starts a new
       estimate at once, up to two times in a row. The allowance returns when presence falls or an
       estimate is loaded. Controller section.
     - ``make unit-acq_ctrl`` (restarts with presence high, the limit of two, then the blind retry,
       and the model in every cycle of the random run), the formal bounds of the controller.
       ``make top-blank_raw_1m``: the estimate that ran over the end of the blank failed, the next
       one started at once, and locks and frame sync were back 2,989 µs after the blank.
   * - A8
     - ``make top-clean_1m`` failed after row A3 with 2 good frames of 3. Frames 1 and 2 came out
       flagged NOTRACK. The settle pass of the rewind started at the Farrow phase left by the
       reader's jump, 0.43 bit off, only about 100 bits of it followed the presence decision point,
       and the delivery pass started at the same error. Timing lock fell on the first window after
       the decision point and returned 512 bits later. The later TRACK of row A3 only changed the
       phase at which the passes started.
     - high
     - When the replay hold falls, the timing unit judges up to two escape blocks on the delivery
       pass, whatever the detector and lock level, and moves the strobe half a bit when both are
       over the ratio. The jump leaves the lock detector alone. A 128-bit confirming window on the
       active-arm detector after the handover was also built. It took 128 µs off PULLIN at 1 Mbps,
       but in ``make top-acq_verify_fallback_4m`` VERIFY came 33 µs earlier, the half-bit escape
       jumped on the dropout noise in REACQUIRE, and the carrier did not relock. It was taken out.
       Timing section.
     - ``make top-clean_1m``: the replay jump moved the delivery strobe from −0.50 to −0.07 bit
       about 80 bits before frame 1. Timing lock still fell on the window that spanned the jump
       and returned one window later, so frame 1 came out flagged NOTRACK and frames 2 to 4 good
       (3 required). ``make unit-timing`` runs delivery passes after a replay hold and needs a jump
       from a start beyond 0.4 bit and none within 0.2 bit.
   * - 10
     - The settle pass could end before it starts, and the second jump could land on overwritten
       slots. At 10 Mbps and D = 8 the ring holds 1.456 ms and lock comes about 1.9 ms after the
       onset, so the target is clamped to the oldest sample, past the presence decision point. A
       settle that ends one window past that point is empty or wraps. Even with a settle of 4,000
       clocks the writer overwrites 500 of the oldest samples, so the second pass starts 500 samples
       late or reads slots written 1.46 ms later.
     - high
     - Both passes use one target, clamped to the oldest sample plus two RAM words plus the settle
       length that the unclamped target would need. The settle pass lasts the longest of
       ``SETTLE_LEN``, one timing-lock window and the span from the target to one window past the
       decision point, so a target clamped past that point still gets one window. The replay hold
       keeps the live lock levels only from the target to the decision point. Replay section.
     - ``make unit-replay`` (target clamp, settle end, head lost past the decision point), the
       read-slot property in ``make formal`` (replay prove task) and as SVA in the ring,
       ``make top-acq_head_lost_4m``, ``_10m`` and ``_90m`` (no duplicate, head counted),
       ``make top-blank_raw_1m_s842`` with the delivered-band judge
   * - 11
     - HOLD judged presence at the writer and lock at the reader. At 90 Mbps with the reader 150 µs
       behind after a consumer stall, dropouts at writer time 0 to 100 µs and 300 to 400 µs: HOLD is
       entered with presence already high, the loops run on noise through the first dropout and then
       freeze on good signal while presence is low for the second.
     - medium
     - Presence travels with the samples as a flag, backdated by its latency. HOLD freezes the loops,
       returns to TRACK and restarts its timer on the flag as the loops see it (``i_present``). HOLD
       returns to TRACK only with both locks and the flag high, and the timer restarts at most twice
       per entry. Controller section, Hold.
     - ``make unit-acq_ctrl`` (return on both locks with the flag only, two restarts and a third
       rise ignored, HOLD length checked to the cycle), the HOLD bound of three timeouts in
       ``make formal``, ``make top-dropout_hold_return_10m``
   * - 12
     - Noise in a dropout raised slips, which barred the flywheel shortcut and inflated the counters.
       At 10 Mbps a 100 µs dropout gives 1,000 noise bits, the arm-parity decision becomes a coin toss,
       and nearly every HOLD counts slips, so the synchronizer always searches (410 to 614 µs).
     - medium
     - In HOLD the arm-parity statistic and the excursion references stop on samples without
       signal, and the detector drops their parity flag. After a loss the synchronizer checks the
       flywheel position in all four rotations and one bit either side (RECOVER), reports any change
       there as a slip and searches only when nothing is found. Carrier, detector and frame
       synchronizer sections.
     - ``make unit-carrier``, ``make unit-detector``, ``make unit-framesync`` (one bit early and late,
       a 90-degree rotation, five bits off leading to a search), ``make top-dropout_slip_count_10m``,
       ``make top-hold_rotation_10m``, ``make top-hold_bit_slip_10m``,
       ``make top-hold_bit_repeat_10m``, ``make top-recovery`` (``CNT_SLIP`` unchanged)
   * - 13
     - REACQUIRE after a rate change had no held state, and the timing rate was not rescaled. With a
       10 to 4 Mbps commit in HOLD, a held Farrow step of 1.125 against the 1.406 that the new rate
       needs leaves timing unlocked, REACQUIRE times out and a full estimate follows.
     - low
     - Every step from TRACK to HOLD or REACQUIRE takes the NCO frequency, ramp and timing rate as the
       held state, and every step from HOLD to REACQUIRE loads it back, with the rescale one cycle
       after the load on a rate epoch. The Farrow takes the new ratio and keeps its relative
       correction. The NCO writes the held frequency word on ``o_nco_held_load``, and the timing unit
       sets its rate integrator to the held rate on ``o_tim_rate_load``. Controller section, Held
       state.
     - ``make unit-acq_ctrl`` (held words taken at HOLD entry and at a rate epoch in TRACK, loaded at
       a hold timeout and before the rescale of an epoch in HOLD, verify reference at the held word),
       ``make top-corner_rate_change_4m``, ``make top-hold_commit_rate_change_4m``,
       ``make top-rate_change_track_10m``, ``make top-rate_change_hold_10m`` (10 to 4 Mbps, no
       estimate). No unit bench drives the held loads of the NCO and the timing unit
