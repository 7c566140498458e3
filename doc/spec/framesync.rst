Frame synchronizer
~~~~~~~~~~~~~~~~~~

The frame synchronizer takes the detector's soft bits, finds the attached sync marker in any of the four
rotations left by the carrier loop's phase ambiguity, and cuts the stream into frames. It corrects the
soft bits of each frame for the rotation of its leading marker, packs them eight to a beat and hands
the beats to the output. A frame's last beat waits until its trailing marker has been checked and the
late flags that may still arrive for its bits have been seen, and then carries the frame status.

The unit is ``bgm_framesync``. It keeps the search, lock, flywheel and recovery state, the
configuration switch and the search count, and it contains the marker correlator
(``bgm_framesync_corr``) and the frame side (``bgm_framesync_frame``). The frame side corrects and
packs the payload, keeps the status of the open and the held frame, and owns the beat queue that
holds a frame's last beat, and in raw mode every beat, back (``bgm_framesync_queue``). The state
logic tells the frame side in the same clock what each bit is (a frame start, a payload bit, a marker
check with its outcome, a raw bit, a stream stop or a configuration switch). Everything runs at one
bit per clock, so a burst of bits at the full clock rate is taken without loss.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - port
     - dir
     - meaning
   * - ``i_fcfg``, ``i_cfg_load``
     - in
     - pending frame-level configuration and its immediate-load pulse
   * - ``i_valid``, ``i_bit``
     - in
     - one soft bit with its flags, at most one per clock
   * - ``i_close_req``
     - in
     - level from the register file during soft reset and disable
   * - ``i_search_margin``
     - in
     - margin of the search limit after a settle pass, in delivered bits, from
       ``bgm_framesync_margin``
   * - ``o_closed``
     - out
     - level, high while ``i_close_req`` is high and nothing is open, held or queued
   * - ``o_beat_valid``, ``o_beat``
     - out
     - at most one beat per clock, no backpressure
   * - ``o_locked``
     - out
     - high in LOCK and FLYWHEEL
   * - ``o_rotation``
     - out
     - rotation of the last marker found, 0 to 3
   * - ``o_boundary``
     - out
     - pulse at each expected marker position while locked
   * - ``o_fcfg_done``
     - out
     - pulse when the pending configuration becomes active
   * - ``o_slip``
     - out
     - pulse when a marker is found at its expected position in a new rotation, when a check after a
       hold indication finds it one bit off the position, or when lock is recovered off the flywheel
       position or in a new rotation
   * - ``o_frame_good``, ``o_frame_flagged``
     - out
     - pulse with the last beat of each framed packet, good or flagged
   * - ``o_lock_event``, ``o_loss_event``
     - out
     - pulse on entering LOCK, pulse on losing it to a stream fault or to missed markers
   * - ``o_skip_event``
     - out
     - pulse when a search passes the limit (see frames passed over in search)

Every pulse is registered. A beat leaves 8 cycles after its last bit enters when the queue is empty
(6 cycles of correlator, one of frame logic, one of queue). A raw beat leaves 8 cycles after the bit
that closes its flag window. The events follow their bit by 7 cycles.

Bit stream
^^^^^^^^^^

Only bits with ``flags.dlv`` set are delivered or correlated. A bit with ``dlv`` clear ends the stream, as
described under stream breaks, and otherwise only takes part in the configuration switch and the
position count of RECOVER. A bit with
``flags.gap`` follows a ring overrun, so the bits before it and after it are not contiguous. It breaks
the stream in framed mode and is delivered with its flags in raw mode.

The hard decision of a soft bit is its sign bit. Soft 0 counts as data bit 0.

Marker correlation
^^^^^^^^^^^^^^^^^^

The marker is ``marker_len`` bits (16 to 64, a multiple of 8), sent first from ``marker[marker_len-1]``
down to ``marker[0]``. We index the marker bits in the order sent, starting at 0. The correlator compares
the last ``marker_len`` hard bits against four forms:

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - form
     - marker bits inverted
     - payload bits negated (``j`` = 0 is the first payload bit)
   * - 0
     - none
     - none
   * - 1
     - all
     - all
   * - 2
     - odd indices
     - odd ``j``
   * - 3
     - even indices
     - even ``j``

A form matches when its Hamming distance is at most ``tolerance``. The forms differ from each other in at
least ``marker_len/2`` bits, so ``tolerance`` below ``marker_len/4`` makes the match unique. With a larger
tolerance the lowest matching form wins. The correlator counts mismatches against the plain marker
separately at even and odd positions of the bit history (sums A and B). The four distances are then A + B,
L - A - B, L/2 - A + B and L/2 + A - B. The sums are taken over whole bytes of history enabled by
``marker_len``.

A marker is only accepted in SEARCH and RECOVER when all of its bits arrived after the last stream break. The
frame logic counts bits since the break for this, so a marker split by a dropped ``dlv`` or a gap, or one
partly correlated with an old marker after a configuration switch, is never found.

Frame timing
^^^^^^^^^^^^

Frame positions count delivered bits from the last bit of the marker. Position 0 is that bit, the
payload is positions 1 to P with P = ``frame_len - marker_len``, and the next marker ends at position
``frame_len``, the expected marker position. A check at that position finds a hit (any form within
tolerance) or a miss.

.. list-table::
   :header-rows: 1
   :widths: 14 38 48

   * - state
     - hit at the expected position
     - miss at the expected position
   * - SEARCH
     - a marker anywhere opens a frame and enters CHECK, or LOCK at once when ``check_count`` is 0
     -
   * - CHECK
     - LOCK after ``check_count`` consecutive hits, counting the hit that entered CHECK as none
     - SEARCH
   * - LOCK
     - stay (after a hold indication, also on a marker one bit either side)
     - FLYWHEEL, or RECOVER with ``o_loss_event`` when ``flywheel`` is 0 or 1
   * - FLYWHEEL
     - LOCK (after a hold indication, also on a marker one bit either side)
     - RECOVER after ``flywheel`` consecutive misses, with ``o_loss_event``
   * - RECOVER
     - LOCK on a marker one bit either side of the position, in any form
     - SEARCH

In CHECK, LOCK and FLYWHEEL the frame timing runs on, so a frame follows each expected marker position,
hit or miss, until the state leaves them. A hit takes the rotation of the form found, and a hit in
a new rotation pulses ``o_slip``. A miss keeps the rotation. ``o_lock_event`` pulses on each entry to
LOCK from CHECK, SEARCH or RECOVER, and ``o_boundary`` at each check made while locked.

Delivery begins with the first marker found in SEARCH. The frame is confirmed or flagged by its trailing
marker like any other.

A miss that leaves the frame timing (in CHECK, or the last miss that the flywheel allows) starts no
frame at that position, so the frames up to the next marker found are not delivered. The frame that the miss
ends is marked ABORT as well as MISSED, so the consumer sees the loss. Without it a frame lost after
the first marker found, for instance to a fade over the next marker during the replay, would be
reported by nothing more than MISSED, which a frame followed by a flywheel frame also carries.

Check after a hold indication
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A 100 us dropout in TRACK sends the controller to HOLD, which relocks on the returning signal, and the
flywheel holds frame lock over it. A bit that the transmitter drops or sends twice inside the dropout
moves every later marker by one bit, and a check at the exact position would miss them until the
flywheel runs out, which takes ``flywheel`` frames plus the RECOVER window. We therefore widen the first
check after the loops saw the signal again.

The hold indication is a delivered bit with ``notrack`` set. The ring sets it on every sample that it
reads while the controller is not in TRACK or a lock detector is low, so it covers a HOLD entry, any
other exit from TRACK and a lock that fell for a few bits. The unit keeps one flag for it:

- Any delivered framed bit with ``notrack`` sets it.
- A marker found in SEARCH or RECOVER and a check that hits clear it, and it then takes the
  ``notrack`` of the last marker bit alone.
- A check that misses keeps it, so a marker lost inside the dropout hands the wide check to the next
  marker.

With the flag set in LOCK or FLYWHEEL, the check looks for the marker in any of the four forms ending
at position ``frame_len`` - 1, ``frame_len`` or ``frame_len`` + 1 and takes the earliest match, as
RECOVER does. The check is made at the bit where the marker ends:

- A match one bit early is checked at that bit.
- When nothing matches on time, the decision waits one bit. A match there is checked at that bit.
  When that bit misses as well, it counts as a miss at the position, and it is also the first payload
  bit of the next frame, so the frame timing stays where it was.
- A match off the position or in a new rotation keeps the lock, moves the frame timing to the marker
  found and pulses ``o_slip``. SLIP goes on the held frame, which ends at that marker and spans the
  dropout, and on the frame that the marker starts, as after RECOVER. ``CNT_SLIP`` therefore counts
  one slip and no loss of lock.
- A match on time in the old rotation is an ordinary hit, so a clean dropout counts no slip.
- A miss counts toward ``flywheel`` like any other miss.

``o_boundary`` and a pending boundary switch of the configuration go with the bit at which the check is
made. The false match rates of RECOVER below apply to each widened check.

Recovery after a loss of lock
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A dropout usually ends with the data where the flywheel expects it, so after a loss of lock we look
at the next expected marker position before searching. A new search needs ``check_count`` + 1 markers
(three at the reset value, 410 to 614 us at 10 Mbps), while the flywheel position comes within one
frame.

RECOVER is entered on the miss that loses lock and on a stream stop while locked. In RECOVER no frame is
open and nothing is delivered. The position keeps counting bit by bit, and through a stream stop every
arriving bit counts, delivered or not, because the bits keep their spacing while delivery is off. The
unit looks for the marker, in any of the four forms, ending at position ``frame_len`` - 1, ``frame_len``
or ``frame_len`` + 1, and takes the earliest match. The marker must have been delivered whole since the
last stream break, as in SEARCH.

- A match enters LOCK at once and starts a frame, with ``o_lock_event``. When it lies off the position
  or in a rotation other than the last one, ``o_slip`` pulses and the frame it starts carries SLIP. A
  one-bit timing slip or a 90-degree rotation across a dropout is therefore counted and flagged, and
  the first frame after it is never good.
- A match exactly at the position in the old rotation restores the frame timing without a slip. That
  frame is judged like any other.
- When the marker at the position was delivered whole and none of the three ends matches, the state
  goes to SEARCH, which then works as after any other stream break. The bits counted so far stay in the
  search count.
- A position that falls in a stream stop, or whose marker was cut by one, is passed over and the next
  one is tried.

RECOVER ends in SEARCH on a gap, on a configuration switch that restarts the search and on a close
request. A presence rise in REACQUIRE sets a fresh mark and the next lock rewinds the replay, so the
bits of the live pass are followed by a settle pass (bits with ``flags.settle``) and then by delivery
from the rewind target. A mark that lies before the first sample not yet delivered is clamped to a
lead of 40 samples ahead of that sample, and the delivery pass replays the lead without ``dlv``. The
unit therefore keeps the position of the last delivered bit when a stop begins, returns to it at every
settle bit, holds it over the lead bits that follow the settle pass and counts the delivery pass from
the first delivered bit, so with a clamped target the marker comes at the position as it would without
the rewind. A target at a
mark set after the stop starts delivery later by a number of bits that the unit cannot know. The window
then misses, and the search follows once the window has passed.

One match suffices because the position is known. A 32-bit marker at a tolerance of 3 is at
least 11 bits from any one-bit shift of itself in all four forms, so the earliest match cannot be the
shifted copy of a marker at the position. On noise the three ends and four forms give a false match
with a probability of about 1.5e-5 per position at the reset values, and the frame that such a match
starts is flagged MISSED at its trailing marker.

Frames passed over in search
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A search that misses a marker drops the frame behind it. When the search began at the start of
delivery, or when the frame is the second one lost after a loss of lock (the first is covered by
ABORT on the frame that the loss ends), no other flag reports it. We therefore count the delivered
framed bits of each search and raise SKIP when the count shows that more than one frame went by.

The search count restarts at 0 at every stream break (a stream stop, a gap, a configuration switch
that restarts SEARCH) and at every expected marker position while the frame timing runs, hit or miss,
with one exception. It runs on through RECOVER, whose positions start no frame, and a marker found
there takes a SKIP as one found in SEARCH does. A miss in CHECK before any hit leaves the count running from the value it had
before the marker was found in SEARCH, so the bits of a frame that a false marker started count as
passed over. The bit that carries an immediate configuration switch is the first bit counted after
it. A gap bit, a bit at a marker position and a bit that switches at a boundary are counted before
their restart. Raw mode holds the count at 0.

The search passes the limit on the delivered bit that brings the count above

::

   limit = frame_len + marker_len + margin

so a marker found at that bit or later starts more than ``frame_len + margin`` bits after the
restart. The margin is the noise that a replay can deliver ahead of the signal onset, so it applies
only to the first search after a settle pass, which is the search that starts with delivery from a
replay mark. A bit with ``flags.settle`` arms the margin, and it is dropped again by a stream stop
without ``settle``, a close request, ``i_clear`` and the first count restart at a checked marker
position. A gap and a configuration switch keep it, because the noise ahead of the onset may still
follow them. Every other search has a margin of 0, so it passes the limit as soon as more than
``frame_len`` delivered bits go by before the marker that it finds starts. The margin is the bound of
the noise lead in ring samples, one presence window and the 16-sample pipeline allowance (Front end,
Signal presence), converted to bits at the active rate. A bit takes 4 · ``FARROW_RATIO`` / 2^30 ring
samples, so

::

   margin = (2^pres_window + 16) · 2^28 / FARROW_RATIO = (o_latency + 16) · 2^27 / FARROW_RATIO bits

truncated and limited to 65,535, with ``pres_window`` as the presence detector clamps it (4 to 14).
``bgm_framesync_margin`` forms it from the presence latency and the pending ``FARROW_RATIO`` by a
restoring division, one quotient bit per clock, and registers a new value every 17 clocks. At the
suggested window of 2^10 the margin is 260 bits at 4 samples per bit, 231 at the reset ratio of 1.125
and 184 at 5.625 samples per bit (1 and 4 Mbps). The ratio changes only with a commit, so the margin
has settled long before the bits of the new rate reach the frame synchronizer.

The bound holds when the presence decision comes at least one window after the onset. A window that
is only partly filled with a strong signal can raise presence sooner (81 samples after the onset in
``make top-loop_late_onset_1m``), and the replay then leads with up to 2^(pres_window + 1) + 16 samples of
noise. A good first frame whose marker lies late in its frame then carries SKIP. We accept this,
because a margin above the lead actually delivered hides a lost frame, which is worse than a false
SKIP.

The limit register follows the active lengths, the margin input and the lead
flag one clock late, and it is reset to its largest value. Each of them changes only where the count
restarts, so the lag never decides a bit.

A search passes the limit once. For that bit ``o_skip_event`` pulses and SKIP becomes pending. The next
marker found in SEARCH takes the pending SKIP into the status of the frame it starts, and a marker
found in the bit that passes the limit takes it directly. A count that passes the limit during a CHECK
before any hit pulses with the miss that returns the search to SEARCH, and not at all if the check
hits. The frame that the false marker started goes out with MISSED and ABORT. When it had taken a
pending SKIP, the miss clears SKIP from its status and makes it pending again, so the SKIP goes out
once, on the next frame found. Without this the count could run two ahead while that frame waits out
its flag window. A search that passes the limit while a SKIP is still pending does not pulse, since the pending
SKIP reports its frames as well. The number of pulses since ``i_clear``, less the number of delivered
frames with SKIP, is therefore always 0 or 1.

The pending SKIP, like a pending gap, is dropped only when the frame opens with its first payload
bit. A stream break in the bit after the marker ends that frame before it opens, so nothing is
delivered for it, and the flag then waits for the next frame found.

A pending SKIP is kept across stream stops, gaps and configuration switches, so after a loss of
delivery (HOLD to REACQUIRE) it goes on the next frame found, as a pending gap does. ``i_clear`` drops it
with the rest of the state, so a soft reset or a disable that clears the datapath loses a pending SKIP,
while ``CTRL.CLEAR_COUNTERS`` does not touch it. A single frame lost at the start of delivery from a
replay mark is reported only when the noise before it and the distance from the onset to its marker
add up to more than the margin. After a loss of lock the first frame lost is covered by the ABORT of
the frame before it, and the second one by SKIP whatever the margin, since the count restarts at the
missed marker that loses lock.

Frame format
^^^^^^^^^^^^

A frame is delivered as its P payload bits, eight per beat with the first bit in ``TDATA[3:0]``, so a
complete frame is P/8 beats. The marker is not delivered. Each payload bit is negated as the rotation of
the leading marker requires (table above). Marker and frame lengths are multiples of 8, so the parity of
``j`` equals the parity of the bit index counted from the marker start, and the nibble position in the
beat gives it directly. Negation saturates, so -8 becomes +7. A soft 0 stays 0.

TUSER is zero on all beats but the last of a packet. The last beat carries:

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - bit
     - name
     - set by the frame synchronizer when
   * - 0
     - ABORT
     - the frame was cut short, its status window was cut short by a stream stop, or a miss at its
       trailing marker returned to SEARCH
   * - 1
     - SLIP
     - the trailing marker was found in a rotation other than the leading one, or one bit off its
       position by a check after a hold indication, or the leading marker was found off the flywheel
       position or in a new rotation by such a check or after a loss of lock
   * - 2
     - MISSED
     - the trailing marker was not found, or the search restarted before it was checked
   * - 3 to 8
     - OVR, GAP, LOWQ, PARITY, EXCURSION, NOTRACK
     - the bit flag of the same name was set on a bit of the status window
   * - 10:9
     - ROT
     - rotation used to correct the frame
   * - 11
     - RAW
     - 0 on framed beats
   * - 12
     - SKIP
     - the search before the frame passed the limit, or a SKIP from an earlier search was pending

Bits 8:0 and bit 12 decide between ``o_frame_good`` and ``o_frame_flagged``.

Status window and the hold rule
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The status of a frame is the OR of the flags over its leading marker, its payload bits and the
``FLAG_LAG`` = 256 delivered bits that follow its last payload bit, because the detector and the carrier
may raise a flag up to 256 bits after the bit it describes. The first bit after the payload counts as 1,
so a flag on bit 256 after the frame still flags it and a flag on bit 257 does not. The window overlaps
the next frame, so one flag can mark two frames.

A flag raised on a marker bit reaches both frames that the marker bounds. The frame it ends sees it
through its window, which always covers the trailing marker because ``marker_len`` is at most 64. The
frame it starts sees it through its leading marker. This matters at the end of a dropout, where the
detector's LOWQ and the controller's NOTRACK can stop on the bits of the next marker, so the frame after
it would otherwise go out good.

For the leading marker the unit keeps, for each of the six fault flags, the number of delivered bits
since the flag was last seen, saturating at 64. When a marker is found in SEARCH, and at every check
while the frame timing runs, each flag whose count is below ``marker_len - 1``, or that is set on the
current bit, starts the status of the next frame. This holds for a check that misses too, because the
next frame still starts at that position. A marker found in SEARCH lies wholly after the last stream
break, so no flag from before a break reaches it.

The last beat of a frame is queued with a hold mark. The queue stops at that entry until the window has
closed and the trailing marker has been checked, and the entry then leaves with its final status. The
marker check comes first in any legal configuration because ``marker_len`` is at most 64. Beats of the
next frame queue up behind the held one in the meantime.

We keep this bound on the queue: while a frame is held, at most 256 - ``marker_len`` of the bits in its
window can be delivered, because the trailing marker or a new search takes the first ``marker_len``. With
the 16-bit minimum that is 30 beats, and the queue holds 32 entries. Raw mode fills all 32 (see below).
Two events would break the bound and are handled apart:

- A switch into raw mode while not locked releases the held frame at once with ABORT (and MISSED when
  the trailing marker was not checked), because raw bits start immediately.
- A frame ending within 256 bits of the previous one would need a second hold. ``frame_len -
  marker_len`` must be at least ``MIN_PAYLOAD_BITS`` = 256, which rules it out.

Stream breaks and the close path
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

All aborts go through one path. An open frame is closed by queueing its partial beat, padded with soft
0, with TLAST and ABORT, the flags so far and its rotation. The beat is queued even when no bit of it is
filled yet, so a frame that has started always ends with TLAST. A held frame is released with its status
so far plus ABORT.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - event
     - action
   * - bit with ``dlv`` clear
     - close the open frame and release the held one with ABORT. If locked, loss event and RECOVER,
       else SEARCH. RECOVER stays in RECOVER, and a settle bit, or any bit after one before the next
       delivered bit, returns its position to the one kept at the stop.
   * - ``i_close_req``
     - the same, without a loss event, and no further bit is taken while the request is high
   * - bit with ``gap`` (framed)
     - close the open frame with ABORT and GAP, mark an unchecked held frame MISSED, return to SEARCH,
       loss event if locked. The held frame keeps its window and gets GAP. With no frame open, the gap
       is kept and set on the status of the next frame that the search finds.
   * - configuration switch while not locked
     - close the open frame with ABORT, mark an unchecked held frame MISSED, return to SEARCH
   * - ``i_clear``
     - drop everything, including held and queued beats, and return to SEARCH. Configuration is kept.

The bits of a frame after a gap are therefore not delivered. Delivery resumes with the next marker the
search finds. ``o_closed`` is registered. It rises once the request is high, no frame is open or held,
and the queue and the beat register are empty, and it stays high while the request does. The register
file must see ``o_closed`` before it raises ``i_clear``, since a clear without a close drops a held last
beat and the consumer then sees two frames run together.

Raw mode
^^^^^^^^

With ``raw_mode`` set, all delivered bits go out uncorrected, eight per beat, with no marker
processing. Each beat waits in the queue until the ``FLAG_LAG`` = 256 delivered bits after its last bit
have arrived, and its TUSER is the OR of the flags on its own bits and on those 256 bits, with RAW set.
As in framed mode, a flag on bit 256 after the beat still reaches it and a flag on bit 257 does not.

The bit that closes the window of one beat also completes the beat 32 beats later. In steady state the
queue therefore holds 32 waiting beats, and the oldest leaves in the same cycle as the new one enters,
so the queue never needs a 33rd entry. A beat still leaves for every 8 bits, and raw mode gains 256 bits
of latency. Each queue entry has its own copy of the six fault flags, into which the flags of every later
raw bit are ORed while the entry waits.

TLAST appears only on a close beat, which has ABORT and RAW set. A raw stream is closed by a stream stop
and by a switch to framed mode. The close lets every waiting beat go with the flags seen so far, and they
leave ahead of the close beat, one per clock. The oldest leaves in the cycle of the close, which keeps a
full queue within its 32 entries. The waiting beats keep ABORT clear, because in raw mode ABORT goes
with TLAST only, so the close beat also tells the consumer that the 32 beats before it may lack late
flags. ``i_clear`` drops waiting beats like held ones, so the register file
must see ``o_closed`` first. The state stays SEARCH, so ``o_locked`` is low.

Configuration switch
^^^^^^^^^^^^^^^^^^^^

The unit keeps its own active copy of ``bgm_fcfg_t`` and loads ``i_fcfg`` into it:

- at the next expected marker position after a bit with ``flags.epoch``, when that bit arrives in LOCK
  or FLYWHEEL. The boundary bit is checked with the old marker, and the new fields apply from the next
  bit. If lock is lost first, the switch happens at the bit that loses it.
- at the epoch bit itself when not locked (SEARCH, CHECK or raw mode). The new fields apply to that
  bit.
- at once on ``i_cfg_load``.

Each switch pulses ``o_fcfg_done``. A boundary switch that changes the marker, ``marker_len``,
``frame_len`` or ``raw_mode`` returns to SEARCH without a loss event, and a held frame finishes its window
normally. A boundary switch that changes only ``tolerance``, ``check_count`` or ``flywheel`` keeps the
lock. A switch while not locked always restarts SEARCH, except from raw mode to raw mode, which just
carries on. Hardware reset loads ``i_fcfg`` as well.

Limits
^^^^^^

- ``marker_len`` 16 to 64 in steps of 8, ``frame_len`` a multiple of 8, ``frame_len - marker_len`` at
  least 256.
- ``tolerance`` below ``marker_len/4`` for an unambiguous rotation.
- Two rotation changes inside one frame leave both markers in the same form, so SLIP cannot see them.
  The frame is flagged only if the detector's PARITY or the carrier's EXCURSION flag fires. A pair of
  pure 180-degree channel steps inside one frame is not detected.

Verification
^^^^^^^^^^^^

``make unit-framesync`` runs a bit-serial Python model (``gen.py``) over one stream of about 212,000
bits, sent with gaps of 2 to 6 clocks and in bursts at one bit per clock, and compares each beat, its
TLAST and TUSER, and the counts of all event pulses. The stream covers all four forms, markers at exactly
the tolerance and one bit beyond it for two tolerances, slips and a slip pair flagged by PARITY, check
and flywheel thresholds with a loss of lock, late flags on bits 200, 256, 257 and 300 after a frame,
flags on the first and last bits of leading and trailing markers of 16, 32 and 64 bits (in LOCK, on a
missed marker and on a marker found in SEARCH), a flag on the bit just before a marker, a
``dlv`` drop and a gap in mid-frame, a marker split by a ``dlv`` drop, raw mode with a ``dlv`` drop,
raw beats with late flags on bits 256 and 257 after them and a close with raw beats waiting,
switches while locked (marker change and threshold change), in CHECK, at a gap with an epoch pending and
from and to raw mode, an immediate load, close requests in mid-frame and with a frame held, ``i_clear``
and hardware reset in mid-traffic. It ends with 120 frames of random marker errors, rotation changes,
flags, ``dlv`` drops, gaps and configuration switches. Result: 21,210 beats and all event counts match.
Seeds 1 to 20 of ``gen.py`` also pass (20,915 to 22,469 beats each). Injected faults in the saturation,
the tolerance compare, the lag count, the alternate-form parity, the thresholds, the slip flag, the
switch rules, the stream-break count, the hold gate, the release on a switch to raw mode, the abort
status, the close handshake, the boundary pulse and the loss event were each caught before the marker
and raw-mode changes. After them, faults in the marker flag compare (one bit long and one bit short),
the marker flags on a search hit and on a check, the raw release count, the release bit's own flags, the
late-flag OR and the raw release at a stream stop and at a switch were each caught. The runs with the
random events several times as frequent were not repeated.

A pre-placement timing run of the unit (Yosys mapping to ASAP7 RVT cells at the slow corner, OpenROAD
fanout repair, ideal clock, no wire load) gave a worst register-to-register path of 0.94 ns against the
2.78 ns period, before the marker and raw-mode changes, and has not been repeated since. Without the
fanout repair the 32-entry queue read pointer dominates, so placement must buffer it. The raw release
now reaches the queue's pop in the same cycle, which lengthens the path from the frame logic to the
read pointer.

Top-level runs on this RTL: ``make top-clean_10m``, ``make top-backpressure_10m``, ``make
top-disable_10m``, ``make top-soft_reset_10m`` and ``make top-corner_phase_jump_10m`` pass. Four cases
of ``make top-recovery`` were written by ``dv/model/targets.py`` and run alone (1 Mbps seeds 3 and 15,
4 and 10 Mbps seed 15), and all pass. At 1 Mbps seed 15 the frame whose marker starts 1.9 us before the
end of the dropout is now flagged (LOWQ and NOTRACK), where it was good before. The first frames after
the lock now carry NOTRACK from their leading markers as well, so that run has 2 good frames instead of
4. The raw-mode draws ``make top-random-1`` and ``make top-random-14`` pass. Seed 14 also passes on the
RTL before the change, so it no longer shows the late raw flag, and the raw hold is covered by the unit
test alone. ``make top-random-16`` fails
as it did on the RTL before the change: inside an 18 dB fade of 133 us at 16.4 Mbps the raw bits stop
matching for more than 48 beats with no flag, which is longer than any lag window can reach. Formal
proofs and the full recovery target have not been run.

With ABORT on the frame before a loss to a missed marker, ``make unit-framesync`` matches all
11,811 beats, and fails at beat 2,111 (ABORT missing) when the model lacks the rule. The top cases
``loop_fade_replay_4m``, ``loop_rate_change_verify_4m``, ``dropout_4m``, ``clean_4m`` and
``dropout_markers_10m`` pass. In ``loop_fade_replay_4m`` the 30 dB fade covers the leading marker
of frame 2 during the replay, frame 1 (the first found) comes out with MISSED and ABORT, and frame 2
is not delivered. ``review_reacquire_dropout_4m`` fails as it does without the change, with TRACK
never reached. The other top cases have not been run on this change.

The search limit was checked with ``make unit-framesync``. The model counts the delivered bits of
each search from the rules above, and the bench drives ``i_search_margin`` (96 bits in that stream),
compares SKIP on every last beat and the count of ``o_skip_event`` pulses, and fails when the pulses
run more than one ahead of the frames delivered with SKIP. The stream above contains directed
sections for this, each after a stream break, and the bits of that break carry ``settle`` where a
section tests the margin. They check that a marker starting exactly ``frame_len`` + margin bits after the break raises nothing
and that one starting one bit later is flagged, and they cover a missed first marker after delivery
starts, a marker missed after a loss of lock, a CHECK that fails at its first marker, SKIP kept across a
``dlv`` stop, SKIP dropped by a close, a larger margin that absorbs the same search, and a second
search past the limit while a SKIP is pending, once in the middle of a search and once in the bit
of a marker. The generator stops when the model gives a section another number of SKIP pulses or
SKIP frames than the section expects. The default stream has 12 SKIP pulses, and it and seeds 1 to
20 pass. Before the SKIP of a false-marker frame went back to the search, seed 1 failed on two
pulses ahead of the SKIP frames, and before a pending SKIP covered later searches, seed 6 failed the
same way. Injected faults in the limit compare (one bit late), in the count restart at a failed
CHECK, in the pending flag and in the pulse while a SKIP is pending (in the bit of a marker and
elsewhere) were each caught.

The recovery at the flywheel position has its own directed sections. After three missed markers
lose lock, the next marker comes one bit late, one bit early, in a 90-degree rotation, unchanged, and
five bits late. A stop of delivery while locked is followed once by a whole marker at the position,
once by a marker that the stop cuts, so that the next position is taken, and once by a stop that
ends in a settle pass with delivery resuming 200 bits past the stop. ``gen.py`` stops unless the model
counts the slips and recoveries that each section expects and puts SLIP on the first frame after it:
a slip, a recovery and SLIP for the three moved markers, a recovery alone for the unchanged one and
both plain stops, and neither for the shift of five bits and the late resumption. The margin
rule is checked at the shortest frame with the longest marker (``frame_len`` 320, a 64-bit marker)
and a margin of 260 bits. A settle pass and 570 bits of noise before the first marker raise nothing,
and after a loss of lock with the flywheel position and the next marker both missed, one SKIP is
counted and the frame found carries it. With the margin applied to every search the model counts none
there and stops.

Top-level runs with the search limit: ``clean_1m``, ``clean_4m``, ``clean_10m``, ``clean_90m``,
``dropout_markers_1m``, ``dropout_markers_10m``, ``backpressure_10m``,
``corner_commit_rate_change_4m``, ``soft_reset_10m`` and ``make top-random-1`` to ``-4`` pass, and
none of them counts a SKIP. In ``acq_pullin_1m`` and in 1 Mbps seeds 0 and 15 of ``make
top-recovery`` (run alone) frame 1 is still not delivered. Frame 2, the first delivered, now carries
SKIP and ``CNT_FRAME_SKIP`` reads 1. In ``acq_pullin_1m`` the first marker found ended 897 bits after
delivery began, against a limit of 512 + 32 + 260 = 804. All three runs still fail, because the
scoreboard does not yet accept SKIP as the report of a lost frame, and ``acq_pullin_1m`` also fails on
its pull-in time. The full ``make top-recovery`` target has not been run.

Top-level runs with the recovery at the flywheel position and the margin after a settle pass:

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - case
     - result
     - notes
   * - ``clean_10m``, ``clean_90m``, ``backpressure_10m``, ``dropout_4m``, ``dropout_markers_1m``,
       ``dropout_markers_10m``, ``corner_phase_jump_10m``, ``loop_late_onset_1m``, ``blank_raw_10m``,
       ``los_level_raw_1ms_10m``
     - pass
     - Frame lock holds through every dropout of these cases, so none of them enters RECOVER.
       ``CNT_SLIP`` reads 1 in ``dropout_markers_10m`` and ``corner_phase_jump_10m``.
   * - ``dropout_hold_return_10m``
     - pass
     - The stop of delivery at REACQUIRE enters RECOVER, and with no presence rise in REACQUIRE the
       stream is not rewound. Frame lock returns on the marker at the flywheel position 79 us after
       TRACK, without a slip, where a search took 489 us before.
   * - ``los_level_300us_90m``
     - pass
     - Frame lock is lost in HOLD after three missed markers. At 90 Mbps the replay is not used, so
       nothing rewinds, and RECOVER finds the marker at the flywheel position 32 us after TRACK in a
       new rotation. ``CNT_SLIP`` reads 1 and the frame after it carries SLIP alone, with no bit error.
   * - ``acq_head_lost_4m``, ``acq_head_lost_10m``, ``los_level_300us_1m``, ``detect_los_10m``,
       ``backpressure_lock_loss_10m``, ``clean_1m``, ``clean_4m``
     - pass
     -
   * - ``acq_pullin_1m``
     - fails
     - as before. Frame 2, the first delivered, carries SKIP from the first search after the settle
       pass, and TRACK comes late.
   * - ``los_level_300us_10m``
     - pass
     - The rewind target lies 40 samples ahead of the first undelivered sample, and RECOVER holds the
       kept position over the settle pass and the lead bits after it. The marker is found at the
       position with one slip counted, and TRACK with all locks on the new marker comes 149.7 us after
       the return (525 us through a search before).
   * - ``handover_dropout_track_45m``
     - fails
     - as before. Frame lock had not been reached when the dropout came, so there is no position to
       check, and a new search needs three markers after the return, 540 us.

The rest of the top-level suite, the random seeds, the coverage build and the mutants were not run on
this change. No mutant row points at ``bgm_framesync.sv``.

``make unit-framesync_margin`` compares the margin with the division above for every window from 4
to 14 at six ratios from 1.0 to just under 4.0, for a saturating and a zero ratio, and for 300 random
pairs changed in mid-division, each held for 20 clocks after it has settled. All 369 settings match.
With the margin at 184 bits, seed 1 of ``make top-acq`` reports its lost frame 1 by SKIP on frame 2.
The replay led with 124 bits of noise there, frame 1's marker started 98 bits after the onset and
was missed, and frame 2's marker was found 222 bits into the search, inside the earlier margin of
260 bits. The seed still fails, because frame 1 is not delivered.
