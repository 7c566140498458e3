Bilby-GMSK specification
========================

Bilby-GMSK is one instance of a coherent demodulator for precoded GMSK with BT = 0.25 at 1 to 90 Mbps.
It runs on one 360 MHz clock, which is also the input sample rate, and takes one complex 12-bit sample
per clock. It recovers carrier and symbol timing, makes hard and soft decisions, finds frames and hands
them to a decoder over AXI4-Stream. Four instances share a die. The ports and registers are specified in
the interface document. This document describes the design as built and gives the numbers that
verification needs.

The receiver is the Laurent linear receiver of "Design of a Fully Digital GMSK Demodulator for Telemetry
Space Link" (section on the Laurent decomposition and the C0 matched filter): derotate, C0 matched
filter, decision-directed Costas loop, symbol timing, three-tap Wiener equalizer and sign decisions.
Acquisition uses the square-and-DFT estimator of the same paper and of "Carrier Recovery and Timing
Synchronization of GMSK Signals for Space Communications".

Datapath
--------

::

   i_smp -> cond_front -> decim -> agc -+-> replay ring -> timing -> nco -> carrier -+-> detector -> framesync -> output -> AXI4-Stream
            DC, clip      CIC+HB   pres |   (SRAM)        Farrow   derot   C0, Costas |
                                        +-> estimator                                  +-> timing TED
            acq_ctrl <- presence, estimate, lock detectors          regs (APB4) -> every unit

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - Unit
     - Rate
     - Job
   * - cond_front
     - 360 MS/s
     - DC removal, overrange and clip flag, saturation-burst detection
   * - decim
     - 360 MS/s in, 360/D out
     - CIC and two halfbands, D = 1 to 64 in powers of two
   * - agc, presence
     - 360/D
     - In-band AGC to a programmed RMS, signal-presence detector
   * - estimator
     - 360/D in, 1.2 MS/s inside
     - Square, shift by half the bit rate, CIC by 300, FFT of 1,024 to 4,096 points, peak search
   * - replay
     - 360/D in, up to 2 per clock out
     - 65,536-sample ring, always in the path, rewinds at the first lock
   * - timing
     - 4 to 8 sps in, 4 sps out
     - Cubic Farrow, timing-error detector, loop filter, lock detector
   * - nco
     - 4 sps
     - Phase accumulator with frequency and ramp words, sine and cosine, derotation
   * - carrier
     - 4 sps
     - C0 filter, arm parity, Costas detector, loop filter, phase lock and excursion detectors
   * - detector
     - 1 per bit
     - Wiener equalizer, hard and soft decisions, Eb/N0 estimate, low-quality flag
   * - framesync
     - 1 per bit
     - Marker search in four forms, frame lock, slips, frame status, close path
   * - output
     - beats
     - Output FIFO, AXI4-Stream master, credit to the ring read
   * - acq_ctrl
     - events
     - Acquisition and recovery state machine
   * - regs
     - APB4
     - Register file, shadowed configuration, counters, interrupt

The NCO and derotator sit after the Farrow, so both loops, the C0 filter and every loop constant live in
one domain of exactly four samples per bit. Loop gains then depend only on B_L·T and not on the
decimation or the input rate.

Rates
-----

Software chooses the decimation D so that the decimator output has 4 to 8 samples per bit, and sets the
Farrow ratio to the input samples per output sample.

.. list-table::
   :header-rows: 1

   * - Bit rate
     - D
     - Decimated rate
     - Samples per bit in
     - ``FARROW_RATIO``
   * - 90 Mbps
     - 1
     - 360 MS/s
     - 4.0
     - 1.0
   * - 45 Mbps
     - 1
     - 360 MS/s
     - 8.0
     - 2.0
   * - 10 Mbps
     - 8
     - 45 MS/s
     - 4.5
     - 1.125
   * - 4 Mbps
     - 16
     - 22.5 MS/s
     - 5.625
     - 1.40625
   * - 1 Mbps
     - 64
     - 5.625 MS/s
     - 5.625
     - 1.40625

The chain after the Farrow runs at up to one sample per clock. The highest received bit rate at D = 1,
Doppler and transmitter clock error included, is therefore f_clk/4 = 90.000 Mbps. This is a limit of the
specification. A link planned at exactly 90 Mbps with +24 ppm of approaching code Doppler fills the ring
at about 8,800 samples per second and overflows after about 7.5 s. The overflow is detected, counted and
aborts the frame that spans it.

Formats at unit boundaries
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Boundary
     - Format
   * - Input
     - 12-bit two's complement I and Q, overrange flag
   * - cond_front to decim, decim to agc
     - 16-bit I and Q (input scaled by 2^4 after DC removal), flags
   * - agc to ring, ring to Farrow
     - 12-bit I and Q, RMS set by ``AGC_TARGET``, flags
   * - Farrow, derotator and C0 outputs
     - 16-bit I and Q, flags. The Farrow output is its interpolated input times 8.
   * - detector to framesync
     - 4-bit soft bit (negative means 1) and flags
   * - framesync to output
     - 32-bit beat of eight soft bits, last flag, 16-bit status

Sample and bit flags
--------------------

Every sample and bit carries a set of flags (``bgm_flags_t``). A filter ORs the fault flags (``ovr``,
``gap``, ``lowq``, ``parity``, ``excursion``) over its span and takes the others from the sample at its
group delay. The Farrow also puts a gap taken since its last output on its next output, because a
restart takes samples that never reach its taps. The frame synchronizer ORs the fault flags over each
frame and the ``FLAG_LAG`` bits that follow it.

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Flag
     - Set by
     - Meaning
   * - ovr
     - cond_front, agc
     - Input overrange, full-scale clip or AGC output clip within the span
   * - gap
     - replay
     - Samples were dropped just before this one, by a ring overrun or a lost replay head
   * - epoch
     - decim
     - First sample of a new configuration epoch
   * - dlv
     - replay
     - Bits of this sample may be delivered (controller in TRACK or HOLD, not a settle pass)
   * - notrack
     - replay
     - The controller was not in TRACK, or the carrier or timing lock detector was low, when the ring
       read this sample
   * - settle, rewind
     - replay
     - Settle pass of a rewind, and first sample after a reader jump
   * - strobe
     - timing
     - On-time bit instant, every fourth Farrow output
   * - arm
     - carrier
     - The strobe sample carries an I-arm bit
   * - parity, excursion
     - carrier
     - Arm parity changed, or the loop phase correction left its average
   * - present
     - replay
     - Presence, backdated by its decision latency, at the sample that the ring read
   * - lowq
     - detector
     - Low signal quality, or a bit read without ``present`` once a present bit has been seen

Loops
-----

Both loops have a fixed feedback delay of K = 32 samples (``LOOP_DELAY``). A correction computed from
sample n is applied at sample n + K, whatever the spacing of the samples. The corrected unit holds a FIFO
primed with K zero corrections. Each sample entering it pops one and each sample leaving the loop pushes
one. Replay at one sample per clock and live operation at one sample per 16 clocks then behave the same,
and the model can mirror the hardware exactly.

The carrier loop is second order with an optional third-order path. The NCO holds both integrators: the
frequency word F (32 bits with 24 more fraction bits, in units of 4R/2^32 per sample, R being the bit
rate) and the ramp word. Each sample the carrier unit sends a proportional phase step, a frequency
increment and a ramp increment. HOLD freezes the integrators by zeroing the increments, so the NCO coasts
on frequency plus ramp. The timing loop is second order with its integrator on the Farrow rate. Its
integrator is also held before PULLIN and is reset to the nominal rate with every estimate load, so
noise and the AGC transient at the onset do not wind it up. Gains are
given as mantissa and shift, K = M·2^-S. The error and correction units and the bilinear-transform design
equations that software uses are given in the unit sections below.

Acquisition and recovery
------------------------

.. list-table::
   :header-rows: 1
   :widths: 14 22 40 24

   * - State
     - Entered from
     - Leaves when
     - Bound
   * - PRESENCE
     - enable, estimate failure
     - presence detected, or blind-retry timeout
     - ``TO_PRESENCE``
   * - ESTIMATE
     - presence, timeouts
     - estimate done: valid to PULLIN, invalid to PRESENCE
     - ``TO_ESTIMATE``
   * - PULLIN
     - ESTIMATE
     - carrier and timing lock both held
     - ``TO_PULLIN``, then ESTIMATE
   * - VERIFY
     - PULLIN, REACQUIRE
     - lock held for ``VERIFY_WINDOW`` and the frequency check passed. The first loss of lock after an
       estimate load and the first two after a rate epoch go to REACQUIRE, a later one to ESTIMATE
     - ``TO_VERIFY``, then ESTIMATE
   * - TRACK
     - VERIFY, HOLD
     - loss of lock, false lock, rate change
     - reacts within one cycle of the condition
   * - HOLD
     - TRACK
     - lock returns (to TRACK)
     - ``TO_HOLD``, then REACQUIRE
   * - REACQUIRE
     - HOLD, TRACK, VERIFY (loss of lock after an estimate or a rate epoch), PULLIN (rate epoch)
     - lock (to VERIFY)
     - ``TO_REACQ``, then ESTIMATE

The ring is written continuously and every sample has a 40-bit absolute index. When presence is declared
in a state without lock and no mark is held, the ring's mark is set to the write index less the presence
detector's fixed decision latency, so it falls near the signal onset. A later presence rise in the same
acquisition, after a fade for example, leaves the mark where it is. When an estimate starts without a presence event (a
blind retry, or a pull-in timeout with no mark), the mark is set to the oldest undelivered sample. The
mark is cleared at enable, soft reset, commit and whenever TRACK or HOLD is left.

Only the first lock after a fresh mark rewinds, and only with ``DECIM.REPLAY_EN`` set and D of 2 or more.
The rewind runs when TRACK is entered and has two passes:

- The reader jumps to the target and replays ``SETTLE_LEN`` samples with delivery off and both loop
  integrators frozen, so phase and timing settle on the real signal.
- The reader jumps to the target again. At the first sample of this pass the NCO phase steps back by
  N·F + N(N-1)/2·R for the N samples it saw in the settle pass, and the Farrow restarts at its settle-pass
  start position plus the net timing correction of that pass. Bits are delivered from here.

The step-back returns the NCO to its settle-pass start phase plus the phase corrections of that pass.
Because F is held, every correction after the loop has settled also makes up the error of F, and the
whole sum would start the delivery pass that error times the pass length off. When the pass makes more
than 4,096 corrections, the sum over the first P corrections less twice the sum over the last P/2 of
them is taken instead, with P the largest power of two below their count, so only the pull-in of the
settle pass remains.

In both passes the controller holds the loop integrators and both lock detectors while the reader is
before the presence decision point, the write index at which the mark was set. That stretch starts with
noise before the onset, and the loops coast through it on the frequency and rate of the live lock.

The target is the latest of the mark, the oldest sample that stays in the ring through the settle pass,
the first sample written since the clear, and a lead of 40 samples ahead of the first sample not yet
delivered, never before one past the last epoch sample read (see configuration epochs below). The
interpolator needs the sample before an output instant, so a target at the first undelivered sample
itself would lose the first undelivered bit. The delivery pass presents the samples of the lead
without dlv, and an output is delivered only when its nearest sample is at or past the first
undelivered sample. Delivered sample indices therefore strictly increase. If the ring overwrote the mark, the head is lost and counted, and the
first sample of the delivery pass carries gap, so the first frame delivered has GAP. The reader then
drains at up to one sample per clock after the Farrow and reaches the writer, from where it is live.
The handover has no gap and no duplicate by construction.

At 4 Mbps the ring holds 2.91 ms, which covers the onset, a 2,048-point estimate (1.71 ms), pull-in,
verify and the settle pass. A 4,096-point estimate (3.41 ms) overruns the ring at that rate, and the lost
head is counted and flagged.

Configuration epochs
--------------------

Configuration that shapes the datapath is shadowed. Software writes the shadow registers and sets
``CTRL.COMMIT``. At that moment the shadow is copied into a pending set, so later shadow writes never
reach samples of the committed epoch. The commit is applied at the next frame boundary, or at once when
the frame synchronizer is not locked. Because the ring can hold 65,536 samples between its writer and the
Farrow, the new configuration travels with the data:

- Writer-side fields (D, DC removal, burst, AGC, presence, estimator) switch at the apply instant, and
  the first sample written afterwards carries the epoch flag.
- Reader-side fields (Farrow ratio, NCO scale, rate ratio, loop gains, lock detectors, C0 and Wiener
  taps, detector settings) switch in each unit as the flagged sample reaches it.
- Frame-level fields (marker, frame length, thresholds, output mode) switch at the first frame boundary
  after the flagged bit, or at that bit when the synchronizer is not locked.
- A change of D or Farrow ratio sends the controller to REACQUIRE when the flagged sample leaves the
  Farrow for the NCO. The held frequency word is multiplied by ``RATE_RATIO`` (R_old/R_new) and the
  ramp word by its square.

A rewind never starts before an epoch sample that the reader has taken, and the settle pass stops
short of one it has not, so samples written before a commit are never replayed through the new
configuration and no epoch sample reaches the Farrow twice. The acquisition samples before a commit
applied between the presence decision and TRACK are therefore not delivered.

The commit stays pending until the frame-level fields have switched. A second commit before then is
refused. When the datapath is disabled, a commit applies everything at once.

Resets
------

Hardware reset (``i_rst_n``) resets the whole block, which has one clock domain. Soft reset and disable
clear the controller and the datapath and leave the register file alone. The output first keeps a
pending beat valid until it is accepted, then closes any open frame with TLAST and ABORT, and only then
is the datapath cleared. ``STATUS.BUSY`` is set until this completes. A ring overrun and a loss of
delivery end the open frame through the same close path in the frame synchronizer. A slip does not cut a
frame short. It sets SLIP in the status of the frame before the marker whose form changed.

Error handling
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 24 54

   * - Event
     - Detected by
     - Action
   * - Overrange or clip burst
     - cond_front
     - Flag samples, freeze AGC, count, interrupt
   * - Ring overrun
     - replay
     - Drop oldest samples, gap flag, abort frame, count, interrupt
   * - Loss of lock
     - lock detectors
     - HOLD, flag bits, count, interrupt
   * - Dropout, or a fade that is fast or leaves less than about 5 dB Eb/N0
     - detector quality flag, lock detectors
     - Flag frames, HOLD if lock drops
   * - False lock
     - in-track estimate
     - Reacquire from the new estimate, count, interrupt
   * - Cycle slip
     - framesync, arm parity, phase excursion
     - Flag frame, correct rotation, count, interrupt
   * - Marker missed
     - framesync
     - Flywheel, flag frame, loss after threshold
   * - State timeout
     - acq_ctrl
     - Fall back as in the state table, count, interrupt

A pure 180-degree channel phase step changes neither the arm parity nor the loop. A single one is caught
at the next marker. A pair inside one frame cannot be seen without data aid and is left to the decoder's
own check.

Counters are 32 bits and saturate. They count slips, lock losses, good frames, flagged frames, ring
overruns, lost replay heads, false locks, estimate failures, state timeouts and overrange bursts.

Units
-----

.. include:: spec/frontend.rst
.. include:: spec/estimator.rst
.. include:: spec/replay.rst
.. include:: spec/timing.rst
.. include:: spec/nco.rst
.. include:: spec/carrier.rst
.. include:: spec/detector.rst
.. include:: spec/framesync.rst
.. include:: spec/output.rst
.. include:: spec/controller.rst
