Bilby-GMSK interface
====================

One instance of ``bgm_top`` takes complex baseband at 360 MS/s on its own clock and delivers soft bits
and frames on AXI4-Stream. Software controls it through an APB4 register port and one level interrupt.
Everything here is seen at the ports of ``bgm_top`` and is enough to write tests from. The register map
follows in its own section.

Clock and reset
---------------

There is one clock, ``i_clk``, at 360 MHz. It is also the input sample rate. Every port is sampled or
driven on its rising edge.

``i_rst_n`` is a synchronous active-low reset. One cycle low is enough, and every control register
takes its reset value at that edge. While it is low and in the first cycle after it rises:

- ``o_pready`` is low, so no APB transfer completes.
- ``o_tvalid`` is low. A beat that was pending when reset was asserted is dropped without a handshake.
- ``o_tlast`` is low from the first clock edge of the reset until the first beat is loaded. ``o_tdata`` and
  ``o_tuser`` are not reset and carry no meaning while ``o_tvalid`` is low.
- Samples on ``i_smp_*`` are ignored.
- ``o_irq`` is low.

After reset every register holds its reset value, the datapath is held clear and the controller is idle
(``STATUS.STATE`` = 0). The block has one clock domain, so hardware reset always resets all of it. The
datapath alone is reset by ``CTRL.SOFT_RESET`` and by clearing ``CTRL.ENABLE`` (see the register section).
These leave the register file, the counters and the interrupt status as they are. The APB port keeps
working through them. The AXI port finishes the beat in flight and closes any open frame before the
datapath is cleared.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Block clock, 360 MHz
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_smp_valid``
     - in
     - 1
     - Sample qualifier. In normal use it is high every cycle.
   * - ``i_smp_i``, ``i_smp_q``
     - in
     - 12
     - Complex baseband sample, two's complement, full scale -2048 to +2047
   * - ``i_smp_ovr``
     - in
     - 1
     - Overrange from the down-converter, for this sample
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address. An access with bits 1:0 not zero is refused with PSLVERR.
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 byte strobes, honoured on read-write registers
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``o_pready``
     - out
     - 1
     - APB4 ready
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data
   * - ``o_pslverr``
     - out
     - 1
     - APB4 error response
   * - ``o_tvalid``
     - out
     - 1
     - AXI4-Stream valid
   * - ``i_tready``
     - in
     - 1
     - AXI4-Stream ready
   * - ``o_tdata``
     - out
     - 32
     - Eight soft bits
   * - ``o_tlast``
     - out
     - 1
     - Last beat of a frame
   * - ``o_tuser``
     - out
     - 16
     - Frame status on a last beat
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, active high

Sample input
------------

The input has no ready. A sample is taken in every cycle in which ``i_smp_valid`` is high. The rest of the
design assumes one sample per clock. Gaps in ``i_smp_valid`` are treated as missing samples and shift the
timing of the signal, so they are only useful in tests. ``i_smp_ovr`` and a sample at either full-scale
value (-2048 or +2047 on I or Q) both set the overrange flag of that sample, and the flag travels with the
data to the frame that contains it.

APB4 register port
------------------

The port follows AMBA APB4. A transfer takes the setup cycle and one access cycle. ``o_pready`` is high in
every access cycle once reset has finished, so there are no wait states.

The register file decodes ``i_paddr`` in the setup cycle and registers the read data and the error
response at the clock edge that ends it. In the access cycle ``o_prdata`` and ``o_pslverr`` come from
these registers, and no path runs from ``i_paddr`` to either port. ``i_paddr``, ``i_pwrite``,
``i_pwdata`` and ``i_pstrb`` must stay stable from the setup cycle to the end of the access cycle, as
APB4 requires. ``o_prdata`` is valid in the access cycle and is sampled with ``o_pready``.

A read returns the value that the register held in the setup cycle, which is the value sampled at the
clock edge that ends the setup phase. A change made at that edge or during the access cycle is not in
the value read and shows in the next read:

- A counter event at the edge that ends the setup phase, or in the access cycle, is not counted in the
  value read. The next read includes it.
- An ``IRQ_STATUS`` bit set by an event at that edge or later reads as before in this transfer and as
  set in the next.
- A W1C write and a read are always separate transfers. The clear takes effect at the end of the
  write's access cycle, before the setup cycle of any later read, so that read returns the bit cleared
  unless a new event has set it again.
- Readbacks such as ``FREQ`` and ``STATUS`` give the datapath value of the setup cycle.
- ``STATUS.STATE`` shows a new controller state one cycle before the counter and the ``IRQ_STATUS``
  bit of the event of that step (for example ``CNT_TIMEOUT`` and ``TIMEOUT`` at a PRESENCE to
  ESTIMATE timeout), so a read can show the new state without them. The next read shows both.
- ``FREQ_FRAC`` returns the fraction latched in the setup cycle of the last ``FREQ`` read, so
  reading ``FREQ`` and then ``FREQ_FRAC`` gives both halves of one F_ext sample. With no ``FREQ`` read
  since hardware reset it returns 0. A soft reset or a disable keeps the latched value.

When an access waits through reset, the read data and the error come from the cycle before the access
completes, which is the first cycle after reset.

``o_pslverr`` is raised in the access cycle in these cases, and the write then has no effect:

- the address is not in the register map,
- a write to a read-only register (a counter is the exception, see below),
- a write of 1 to ``CTRL.COMMIT`` while a commit is pending in the setup cycle. The whole write is
  dropped, including the other ``CTRL`` bits.
- a write to ``TIM_LOCK_CFG`` that writes byte 2 with ``WINDOW`` below 8, because a clean signal never
  sets timing lock over a shorter window. The whole write is dropped, including ``ON`` and ``OFF``.

A read of ``FREQ`` latches ``FREQ_FRAC``, and no other read has a side effect. Writes take effect at the
end of the access cycle, so a read in the next transfer returns the new value.

AXI4-Stream output
------------------

The output is an AXI4-Stream master with ``TVALID``, ``TREADY``, ``TDATA``, ``TLAST`` and ``TUSER``. Once
``o_tvalid`` is high it stays high, with ``o_tdata``, ``o_tlast`` and ``o_tuser`` unchanged, until a cycle
in which ``i_tready`` is high. Hardware reset is the only exception. The consumer may hold ``i_tready``
low for as long as it likes. The block then holds samples in its 65,536-sample ring, and when the ring
overruns, the oldest samples are dropped and the frame that spans the gap is ended with abort status.

Each beat carries eight soft bits. Bit ``k`` of the beat (``k`` = 0 is the earliest) sits in
``o_tdata[4k+3:4k]``. A soft bit is a 4-bit two's complement value from -7 to +7. A negative value means
data bit 1, so the hard decision is the sign bit ``o_tdata[4k+3]``. The magnitude is the confidence,
scaled by the running Eb/N0 estimate.

In framed mode (``OUT_CFG.RAW_MODE`` = 0) one AXI packet is one frame. It contains the payload bits of the
frame, that is ``FRAME_LEN - MARKER_LEN`` bits after the marker, so a complete frame is
``(FRAME_LEN - MARKER_LEN) / 8`` beats. The marker is not delivered. Bits are corrected for the carrier
loop's phase ambiguity, so the delivered bits equal the transmitted data bits. A frame cut short by an
abort is shorter, and its last beat is padded with soft value 0.

``o_tuser`` is zero on every beat except a last beat, where it holds the frame status:

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Bit
     - Name
     - Set when
   * - 0
     - ABORT
     - The frame was cut short: ring overrun, loss of delivery (lock loss ending in reacquisition), soft
       reset, disable, or a configuration switch while not locked. A complete frame has it, with
       MISSED, when its trailing marker was missed and the frame synchronizer returned to search, so
       the frames up to the next one delivered are lost
   * - 1
     - SLIP
     - The trailing marker was found in a different rotation than the leading one or, after a hold,
       one bit off its position, or the leading marker was found one bit off the flywheel position or
       in a new rotation after a hold or a loss of frame lock. Each such marker counts once in
       ``CNT_SLIP``
   * - 2
     - MISSED
     - The trailing marker was not found
   * - 3
     - OVR
     - A sample in the frame was overrange or clipped
   * - 4
     - GAP
     - Samples were dropped inside the frame by a ring overrun, or before it while no frame was
       open. A replay that starts past undelivered samples after its mark (a lost head, counted in
       ``CNT_HEAD_LOST``) sets gap on its first sample, which reaches the first bit delivered. The
       first frame delivered after it has GAP wherever its marker falls, and in raw mode the first
       beat has it
   * - 5
     - LOWQ
     - The detector flagged low signal quality (fade or dropout), or a bit was read from samples that
       the presence detector, backdated by its latency, judged to be without signal. The presence
       part applies once presence has been detected since the last reset, soft reset or disable
   * - 6
     - PARITY
     - The detector changed its arm parity near the frame
   * - 7
     - EXCURSION
     - The carrier loop's phase correction departed from its average by more than the excursion
       threshold
   * - 8
     - NOTRACK
     - The controller was not in TRACK (for example in HOLD), or the carrier or timing lock detector
       was low, for some bit of the frame
   * - 10:9
     - ROT
     - Rotation of the leading marker: 0 as sent, 1 inverted, 2 odd bits inverted, 3 even bits
       inverted
   * - 11
     - RAW
     - Beat of raw mode
   * - 12
     - SKIP
     - The frame synchronizer's search before this frame passed over more delivered bits than the
       search limit, so at least one frame before it was dropped without another report. Counted in
       ``CNT_FRAME_SKIP``
   * - 15:13
     - Reserved
     - Zero

A frame is *flagged* when any of bits 8:0 or bit 12 is set, and *good* otherwise. A good frame holds exactly the
transmitted payload. The status of a frame includes every flag raised on its bits and on the
``FLAG_LAG`` = 256 bits that follow it, because some detectors decide late. A frame's last beat is
therefore held back until 256 bits after its end have been demodulated. The bits of a frame here
include its leading marker, so a flag raised on a marker bit marks both the frame that the marker ends
and the frame that it starts.

In raw mode (``OUT_CFG.RAW_MODE`` = 1) every delivered bit goes out, eight per beat, with no marker
processing and no phase-ambiguity correction. ``o_tlast`` is set only on the beat that ends the stream at
a soft reset, disable or loss of delivery, and that beat has ABORT set. ``o_tuser`` on every raw beat is
the OR of the flags raised on its bits and on the 256 bits that follow it, with RAW set. Each raw beat is
therefore held back until 256 bits after it have been demodulated, and beats still leave at one per 8
bits. When the stream ends, the beats still held go out first with the flags known so far, followed by
the beat with TLAST. After a replay, up to 2^(``PRES_CFG.WINDOW`` - 2) + 4 bits of noise from before the
signal onset can lead the raw stream without a flag, because delivery starts at the backdated mark and
the lock levels that judge those bits were measured on the signal.

Bits are delivered only while the controller is in TRACK or HOLD. When delivery stops with a frame open,
the frame is ended at once with ABORT, in stream order, before any later frame starts.

Frames missed in search
~~~~~~~~~~~~~~~~~~~~~~~

In framed mode a frame whose leading marker the frame synchronizer does not find while it searches is
not delivered. Such a loss is reported by ABORT on the frame before it, by GAP, or by SKIP on the next
frame delivered, within the bounds given at the end of this section. SKIP follows a limit on the
delivered bits that a search may pass over:

::

   limit = FRAME_LEN + margin

The margin covers the noise that a replay delivers ahead of the signal onset, one presence window and
16 samples, at the samples per bit that ``FARROW_RATIO`` sets. It applies only to the search that starts with delivery from
the replay mark after a lock, and lasts until that search has found a frame whose trailing marker is
checked or delivery stops. It is

::

   margin = (2^PRES_CFG.WINDOW + 16) · 2^28 / FARROW_RATIO bits, truncated

with ``WINDOW`` clamped to 4 to 14 (231 bits at the reset values, 184 bits at 5.625 samples per bit).
Every other search has a margin
of 0. A search passes the limit when more than ``FRAME_LEN`` + margin delivered bits go by, from the
point where it started, before the first bit of a marker that it finds. This is judged bit by bit, so
a search that finds nothing passes the limit as well. A search starts when delivery
starts or restarts after a stop, a gap or a configuration switch, at the end of each frame whose
trailing marker is checked, and at a missed marker that loses frame lock. After a loss of frame lock
the frame synchronizer first looks for the marker within one bit of the position where the next one is
due, and the count runs on while it waits for that position. The frame bits after a
marker found in search whose very next marker is then missed count as passed over, because such a
marker is taken as false. That frame is delivered with MISSED and ABORT, and a SKIP it had taken
moves on to the next frame delivered.

When a search passes the limit, ``CNT_FRAME_SKIP`` counts once and ``IRQ_STATUS.FRAME_SKIP`` is set
at that moment, before the next frame is found, and SKIP goes on the last beat of the next frame
delivered. Between these two points the SKIP is pending, and a further search that passes the limit
adds no count, because the one SKIP reports all the frames lost before that frame. A pending SKIP
survives HOLD, REACQUIRE and any other stop of delivery and goes on the first frame after it. A soft
reset and a disable drop a pending SKIP, and ``CTRL.CLEAR_COUNTERS`` leaves it pending. Counted from
a counter clear made while no SKIP is pending, ``CNT_FRAME_SKIP`` less the number of frames delivered
with SKIP is therefore always 0 or 1.

A single frame lost right after the onset is reported only when the noise before the onset and the
distance from the onset to that frame's marker exceed the margin, since the limit cannot tell such a
search from a clean start. When a strong signal raises presence less than one window after the
onset, the noise before it exceeds the margin, and a complete first frame whose marker lies late in
its frame carries SKIP. After a loss of frame lock the first frame lost is reported by ABORT on the
frame before it and every later one by SKIP.

While frame lock holds, the first marker after bits flagged NOTRACK (a HOLD, any other exit from
TRACK, or a lock detector low) is looked for within one bit of the position where it is due, in any
rotation, and so is each later marker until one is found. A marker found there one bit off or in a new
rotation keeps frame lock, counts in ``CNT_SLIP``, sets ``IRQ_STATUS.SLIP`` and puts SLIP on the frame
before it and the frame after it. A marker found exactly at the position in the old rotation counts
nothing, so a dropout without a slip leaves ``CNT_SLIP`` unchanged.

After a loss of frame lock, ``STATUS.FRAME_LOCK`` returns, with ``IRQ_STATUS.FRAME_LOCK``, on a single
marker that ends within one bit of the position where the next marker is due, in any rotation.
Otherwise it returns only after a new search has found ``CHECK_COUNT`` + 1 markers. The position is
counted through a stop of delivery. A rewind of the replay delivers again from the first sample not yet
delivered, or from a later mark, and the position is taken up again from the last bit delivered, so it
holds when the rewind starts at that sample and misses when it starts at a later mark. A return one
bit off the position or in a new rotation counts in ``CNT_SLIP``, sets ``IRQ_STATUS.SLIP`` and puts SLIP
on the first frame after it.

Interrupt
---------

``o_irq`` is high while any bit of ``IRQ_STATUS`` is set together with the same bit of ``IRQ_ENABLE``. It
follows the registers with one cycle of delay.

Verification probes
-------------------

These nets of ``bgm_top`` carry internal values for the testbench. They are not ports and are removed by
synthesis.

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Net
     - Width
     - Meaning
   * - ``probe_nco_phase``
     - 32
     - NCO phase applied to the derotated sample, one turn = 2^32, valid with ``probe_nco_phase_valid``
   * - ``probe_ring_rd_index``
     - 40
     - Absolute index of the oldest sample the ring presents to the Farrow
   * - ``probe_ring_wr_index``
     - 40
     - Absolute index of the next sample the ring writes
   * - ``probe_car_err``
     - 16
     - Per-bit carrier phase detector output in track, valid with ``probe_car_err_valid``
   * - ``probe_tim_valid``
     - 1
     - High for one clock when the Farrow places a strobe (on-time bit) instant
   * - ``probe_tim_index``
     - 40
     - Absolute ring index of the sample at or just before that instant, valid with ``probe_tim_valid``
   * - ``probe_tim_frac``
     - 16
     - Position of the instant after that sample in 2^-16 ring samples, valid with ``probe_tim_valid``
   * - ``probe_tim_lock``
     - 1
     - Timing lock level (``o_lock`` of ``bgm_timing``), as ``STATUS.TIM_LOCK`` shows it

The strobe instant is ``probe_tim_index`` + ``probe_tim_frac``/2^16 in ring samples, on the same index
count as ``probe_ring_rd_index``, so a replayed strobe has the index of the sample it was taken from.
One ring sample is D input samples at 360 MS/s, and a bit is 4·``FARROW_RATIO``/2^30 ring samples at
the nominal rate. The instant is the interpolation position on the ring's time axis, so the group
delay of the decimator is a fixed offset against the model's bit timing.

.. include:: registers.rst
