Registers
---------

The register file sits on the APB4 port and runs on the block clock. Every register is 32 bits wide at a
word-aligned byte offset. Bits not listed are reserved, read as 0 and ignore writes. Configuration that
shapes the datapath is shadowed: software writes the shadow registers, which the datapath never sees, and
then sets ``CTRL.COMMIT`` to hand the whole set over in one epoch. Controller registers and
``IRQ_ENABLE`` act directly. Reading a shadow register returns the shadow value, not the one in force.
``sw/bgm_regs.h`` gives every offset, field mask, shift and reset value for software.

Access types used in the tables:

- RW: read and write, byte strobes honoured.
- RWS: as RW, but a shadow register that takes effect at the next commit.
- RO: read only. A write gets ``PSLVERR`` and changes nothing.
- W1S: write 1 to start an operation, writing 0 has no effect. The bit reads back the operation's
  progress.
- W1P: write 1 for a one-cycle pulse. Reads 0.
- W1C: write 1 to clear, with byte strobes.

Bus behaviour
~~~~~~~~~~~~~

``o_pready`` is high in every access cycle once reset has finished, so every transfer takes exactly the
setup and one access cycle. It is low while ``i_rst_n`` is low and in the first cycle after it rises, so
an access presented then waits and completes in the first cycle with ``o_pready`` high. A transfer whose
access cycle meets a reset does not complete. A read returns the value held in its setup cycle (see the
APB section of the interface). The only read with a side effect is a read of ``FREQ``, which latches
``FREQ_FRAC`` as described with the readbacks. A write takes effect at the end of its access cycle.
``PPROT`` is ignored.

``o_pslverr`` is raised in the access cycle, and the write is then dropped, for:

- an address that is not in the map, including any address with ``PADDR[1:0]`` not zero,
- a write to an RO register,
- a write with ``PSTRB[0]`` set and ``CTRL.COMMIT`` = 1 while a commit is pending in the setup cycle.
  The whole write is dropped, including ``ENABLE``, ``SOFT_RESET``, ``EST_REQUEST`` and
  ``CLEAR_COUNTERS``,
- a write to ``TIM_LOCK_CFG`` with ``PSTRB[2]`` set and ``WINDOW`` below 8. The whole write is dropped,
  including ``ON`` and ``OFF``.

The ``CTRL`` bits all sit in byte 0, so a ``CTRL`` write with ``PSTRB[0]`` low does nothing. A write to a
counter clears it whatever the data and strobes. ``C0_DATA`` reads and writes the shadow C0 tap selected
by ``C0_ADDR``. The filter is symmetric, so only taps 0 to 10 are held and tap 20 − k repeats tap k.
With ``C0_ADDR`` at 11 or above ``C0_DATA`` reads 0 and a write is ignored without an error.
``C0_ADDR`` is an ordinary RW register and does not advance on its own.

Register map
~~~~~~~~~~~~

The reset values set up the block for 10 Mbps at D = 8 (45 MS/s into the ring, 4.5 samples per bit into
the Farrow) and are explained after the tables.

.. list-table:: Control and status
   :header-rows: 1
   :widths: 10 18 8 16 8 12 28

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ``ID``
     - 31:0
     - ID
     - RO
     - 0x42474D4B
     - Block identifier
   * - 0x004
     - ``CTRL``
     - 0
     - ENABLE
     - RW
     - 0
     - Datapath enable. Clearing it while running starts the close sequence.
   * -
     -
     - 1
     - SOFT_RESET
     - W1S
     - 0
     - Write 1 to start the close sequence. Reads 1 while any close sequence runs.
   * -
     -
     - 2
     - COMMIT
     - W1S
     - 0
     - Write 1 to commit the shadow registers. Reads 1 while the commit is pending.
   * -
     -
     - 3
     - EST_REQUEST
     - W1P
     - 0
     - Write 1 to rerun the estimator in TRACK. Reads 0.
   * -
     -
     - 4
     - CLEAR_COUNTERS
     - W1P
     - 0
     - Write 1 to clear every counter. Reads 0.
   * - 0x008
     - ``STATUS``
     - 2:0
     - STATE
     - RO
     - 0
     - Controller state, 0 IDLE to 7 REACQUIRE
   * -
     -
     - 3
     - PRESENCE
     - RO
     - 0
     - Signal presence
   * -
     -
     - 4
     - CAR_LOCK
     - RO
     - 0
     - Carrier lock, 0 in IDLE, PRESENCE and ESTIMATE
   * -
     -
     - 5
     - TIM_LOCK
     - RO
     - 0
     - Timing lock
   * -
     -
     - 6
     - FRAME_LOCK
     - RO
     - 0
     - Frame synchronizer locked
   * -
     -
     - 7
     - BUSY
     - RO
     - 0
     - Close sequence or clear step running
   * -
     -
     - 8
     - COMMIT_BUSY
     - RO
     - 0
     - Commit pending, same as ``CTRL.COMMIT``
   * -
     -
     - 9
     - REWIND
     - RO
     - 0
     - Ring rewind in progress
   * -
     -
     - 11:10
     - ROT
     - RO
     - 0
     - Marker rotation, 0 to 3
   * -
     -
     - 12
     - BURST
     - RO
     - 0
     - Saturation burst in progress
   * - 0x00C
     - ``IRQ_STATUS``
     - 14:0
     - see below
     - W1C
     - 0
     - Interrupt status
   * - 0x010
     - ``IRQ_ENABLE``
     - 14:0
     - see below
     - RW
     - 0
     - Interrupt enables

.. list-table:: Interrupt bits (``IRQ_STATUS`` W1C, ``IRQ_ENABLE`` RW, reset 0)
   :header-rows: 1
   :widths: 8 20 72

   * - Bit
     - Name
     - Set by
   * - 0
     - ``LOCK``
     - VERIFY to TRACK
   * - 1
     - ``LOCK_LOSS``
     - TRACK to HOLD
   * - 2
     - ``SLIP``
     - Cycle slip at a marker
   * - 3
     - ``OVERFLOW``
     - Ring overrun
   * - 4
     - ``OVR_BURST``
     - Saturation burst begins
   * - 5
     - ``FRAME_LOCK``
     - Frame synchronizer locks
   * - 6
     - ``FRAME_LOSS``
     - Frame synchronizer loses lock
   * - 7
     - ``FALSE_LOCK``
     - False lock found in TRACK
   * - 8
     - ``EST_FAIL``
     - Estimate without a valid peak in ESTIMATE
   * - 9
     - ``TIMEOUT``
     - Any controller timeout
   * - 10
     - ``EST_DONE``
     - Estimator done
   * - 11
     - ``HEAD_LOST``
     - A rewind started past undelivered samples after its mark (see ``CNT_HEAD_LOST``)
   * - 12
     - ``COMMIT_DONE``
     - Commit completed
   * - 13
     - ``CLOSE_DONE``
     - Close sequence completed
   * - 14
     - ``FRAME_SKIP``
     - A frame synchronizer search passed its limit (see ``CNT_FRAME_SKIP``)

A readback returns the datapath value of the setup cycle. The NCO frequency word F_ext is 56 bits wide
and is read as two registers, ``FREQ`` (F_ext[55:24]) and ``FREQ_FRAC`` (F_ext[23:0]). The carrier loop
can change F_ext in every cycle, so the two halves are captured together:

- A read of ``FREQ`` returns the live value and, at the clock edge that ends its setup cycle, copies the
  fraction of the same cycle into a snapshot register.
- A read of ``FREQ_FRAC`` returns the snapshot, never the live fraction. Software that needs the whole
  word must read ``FREQ`` first and ``FREQ_FRAC`` second. Other transfers may come between the two.
- A ``FREQ_FRAC`` read without a ``FREQ`` read before it returns the fraction latched by the most recent
  ``FREQ`` read, or 0 if there was none since hardware reset. Reading ``FREQ_FRAC`` again returns the
  same value.
- A write to either register gets ``PSLVERR`` and leaves the snapshot unchanged.
- Hardware reset clears the snapshot to 0. ``CTRL.SOFT_RESET`` and clearing ``CTRL.ENABLE`` leave it
  as it is, like the rest of the register file.
- A ``FREQ`` read that waits through reset takes both the value and the snapshot in the first cycle after
  reset.

``FREQ`` is the only readback split over two registers (``RAMP`` carries R_ext[39:8] in one word).
Different readbacks, for example ``FREQ`` and ``RAMP``, are sampled in their own transfers.

.. list-table:: Readbacks
   :header-rows: 1
   :widths: 10 18 8 16 8 12 28

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x020
     - ``FREQ``
     - 31:0
     - VALUE
     - RO
     - 0
     - NCO frequency word F, phase step per 4-sps sample, one turn = 2^32
   * - 0x024
     - ``FREQ_FRAC``
     - 23:0
     - VALUE
     - RO
     - 0
     - F_ext[23:0], latched by the last ``FREQ`` read
   * - 0x028
     - ``RAMP``
     - 31:0
     - VALUE
     - RO
     - 0
     - Ramp word R_ext[39:8], F_ext LSB per sample
   * - 0x02C
     - ``TIM_RATE``
     - 31:0
     - VALUE
     - RO
     - 0x48000000
     - Timing loop rate (the committed ``FARROW_RATIO`` at reset)
   * - 0x030
     - ``AGC_GAIN``
     - 15:0
     - VALUE
     - RO
     - 0x0400
     - AGC gain (1.0 at reset)
   * - 0x034
     - ``EBN0``
     - 15:0
     - VALUE
     - RO
     - 0
     - Running Eb/N0 estimate of the detector
   * - 0x038
     - ``EST_FREQ``
     - 31:0
     - VALUE
     - RO
     - 0
     - Last estimate, f = EST_FREQ · 300 kHz / 2^31
   * - 0x03C
     - ``EST_PEAK``
     - 31:0
     - VALUE
     - RO
     - 0
     - Peak magnitude of the last estimate
   * - 0x040
     - ``EST_MEAN``
     - 31:0
     - VALUE
     - RO
     - 0
     - Mean magnitude of the last estimate
   * - 0x044
     - ``DOPPLER_RATE``
     - 31:0
     - VALUE
     - RO
     - 0
     - Frequency-word change between the last two in-track estimates
   * - 0x048
     - ``RING_LEVEL``
     - 16:0
     - VALUE
     - RO
     - 0
     - Ring fill, samples written and not yet read

.. list-table:: Counters (write of any value clears, reset 0)
   :header-rows: 1
   :widths: 10 26 64

   * - Offset
     - Register
     - Counts
   * - 0x080
     - ``CNT_SLIP``
     - Cycle slips
   * - 0x084
     - ``CNT_LOCK_LOSS``
     - TRACK to HOLD transitions
   * - 0x088
     - ``CNT_FRAME_GOOD``
     - Frames delivered with TUSER bits 8:0 and 12 clear
   * - 0x08C
     - ``CNT_FRAME_FLAGGED``
     - Frames delivered with any of TUSER bits 8:0 or 12 set
   * - 0x090
     - ``CNT_OVERFLOW``
     - Ring overruns
   * - 0x094
     - ``CNT_HEAD_LOST``
     - Rewinds that lost their head. The mark had been overwritten by the writer, or a commit
       applied between the presence decision and TRACK had skipped the samples of the old
       configuration after the mark. Each loss counts once.
   * - 0x098
     - ``CNT_FALSE_LOCK``
     - False locks
   * - 0x09C
     - ``CNT_EST_FAIL``
     - Estimate failures in ESTIMATE
   * - 0x0A0
     - ``CNT_TIMEOUT``
     - Controller timeouts
   * - 0x0A4
     - ``CNT_OVR_BURST``
     - Saturation bursts
   * - 0x0A8
     - ``CNT_FRAME_SKIP``
     - Frame searches that passed over more delivered bits than the search limit, each once when it
       passes it and only while no SKIP is pending. The next frame delivered carries SKIP. A soft reset or a disable drops a SKIP that
       has not reached a frame yet, and ``CLEAR_COUNTERS`` leaves it to reach one (see the interface
       section on frames missed in search)

.. list-table:: Writer-side shadow registers
   :header-rows: 1
   :widths: 10 18 8 16 8 12 28

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x100
     - ``DECIM``
     - 2:0
     - DLOG2
     - RWS
     - 3
     - D = 2^DLOG2
   * -
     -
     - 8
     - REPLAY_EN
     - RWS
     - 1
     - Rewind to the mark at the first lock
   * - 0x104
     - ``DC_CFG``
     - 3:0
     - DC_SHIFT
     - RWS
     - 14
     - DC tracker gain 2^-DC_SHIFT after a clear, made slower by D/4 above D = 8
   * -
     -
     - 8
     - DC_BYPASS
     - RWS
     - 0
     - DC removal off
   * - 0x108
     - ``BURST_CFG``
     - 15:0
     - COUNT
     - RWS
     - 0x40
     - Flagged samples that make a saturation burst
   * -
     -
     - 31:16
     - WINDOW
     - RWS
     - 0x100
     - Burst window, input samples
   * - 0x10C
     - ``AGC_TARGET``
     - 11:0
     - TARGET
     - RWS
     - 0x200
     - Complex RMS target, output LSB
   * - 0x110
     - ``AGC_RATE``
     - 3:0
     - ATTACK
     - RWS
     - 2
     - Loop shift above twice the target power
   * -
     -
     - 11:8
     - DECAY
     - RWS
     - 4
     - Loop shift below it
   * -
     -
     - 16
     - HOLD
     - RWS
     - 0
     - Gain frozen
   * - 0x114
     - ``PRES_CFG``
     - 7:0
     - THRESH
     - RWS
     - 0x16
     - On ratio, UQ4.4
   * -
     -
     - 15:8
     - HYST
     - RWS
     - 0x3
     - Hysteresis, UQ4.4
   * -
     -
     - 19:16
     - WINDOW
     - RWS
     - 10
     - Window of 2^WINDOW samples
   * -
     -
     - 27:24
     - FLOOR
     - RWS
     - 4
     - Noise floor time constant, 2^FLOOR windows
   * - 0x118
     - ``EST_CFG``
     - 1:0
     - SIZE
     - RWS
     - 1
     - N = 1,024, 2,048 or 4,096
   * -
     -
     - 31:16
     - LEAD
     - RWS
     - 0x80
     - Window start before the start pulse, samples at 1.2 MS/s
   * - 0x11C
     - ``EST_SHIFT``
     - 31:0
     - SHIFT
     - RWS
     - 0x38E38E4
     - Half-bit-rate shift, round(R·2^31/360e6)
   * - 0x120
     - ``EST_BINS``
     - 12:0
     - BIN_LO
     - RWS
     - 0x1D55
     - Lowest bin searched, signed
   * -
     -
     - 28:16
     - BIN_HI
     - RWS
     - 0x2AB
     - Highest bin searched, signed
   * - 0x124
     - ``EST_THRESH``
     - 15:0
     - THRESH
     - RWS
     - 0x503
     - Peak-to-mean validity threshold, UQ8.8

.. list-table:: Reader-side shadow registers
   :header-rows: 1
   :widths: 10 18 8 16 8 12 28

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x140
     - ``FARROW_RATIO``
     - 31:0
     - RATIO
     - RWS
     - 0x48000000
     - Input samples per output sample, UQ2.30
   * - 0x144
     - ``NCO_SCALE``
     - 31:0
     - SCALE
     - RWS
     - 0x3D70A
     - round(2^24 · 150e3 / R)
   * - 0x148
     - ``RATE_RATIO``
     - 31:0
     - RATIO
     - RWS
     - 0x40000000
     - R_old / R_new, UQ2.30
   * - 0x14C
     - ``CAR_GAIN_PULL``
     - 7:0
     - KP_MANT
     - RWS
     - 0xC9
     - Proportional gain mantissa
   * -
     -
     - 12:8
     - KP_SHIFT
     - RWS
     - 0x16
     - Proportional gain shift
   * -
     -
     - 23:16
     - KI_MANT
     - RWS
     - 0xA4
     - Integral gain mantissa
   * -
     -
     - 28:24
     - KI_SHIFT
     - RWS
     - 0x7
     - Integral gain shift
   * - 0x150
     - ``CAR_GAIN_TRACK``
     - 7:0
     - KP_MANT
     - RWS
     - 0xFA
     - Proportional gain mantissa
   * -
     -
     - 12:8
     - KP_SHIFT
     - RWS
     - 0x16
     - Proportional gain shift
   * -
     -
     - 23:16
     - KI_MANT
     - RWS
     - 0xD5
     - Integral gain mantissa
   * -
     -
     - 28:24
     - KI_SHIFT
     - RWS
     - 0x7
     - Integral gain shift
   * - 0x154
     - ``CAR_GAIN_RAMP``
     - 7:0
     - K3_MANT
     - RWS
     - 0
     - Ramp path gain mantissa
   * -
     -
     - 12:8
     - K3_SHIFT
     - RWS
     - 0
     - Ramp path gain shift
   * -
     -
     - 16
     - RAMP_EN
     - RWS
     - 0
     - Ramp path on
   * - 0x158
     - ``TIM_GAIN_PULL``
     - 7:0
     - KP_MANT
     - RWS
     - 0x80
     - Proportional gain mantissa
   * -
     -
     - 12:8
     - KP_SHIFT
     - RWS
     - 0xA
     - Proportional gain shift
   * -
     -
     - 23:16
     - KI_MANT
     - RWS
     - 0x80
     - Integral gain mantissa
   * -
     -
     - 28:24
     - KI_SHIFT
     - RWS
     - 0x12
     - Integral gain shift
   * - 0x15C
     - ``TIM_GAIN_TRACK``
     - 7:0
     - KP_MANT
     - RWS
     - 0x80
     - Proportional gain mantissa
   * -
     -
     - 12:8
     - KP_SHIFT
     - RWS
     - 0xC
     - Proportional gain shift
   * -
     -
     - 23:16
     - KI_MANT
     - RWS
     - 0x80
     - Integral gain mantissa
   * -
     -
     - 28:24
     - KI_SHIFT
     - RWS
     - 0x16
     - Integral gain shift
   * - 0x160
     - ``CAR_LOCK_CFG``
     - 7:0
     - ON
     - RWS
     - 0x20
     - Lock-on threshold
   * -
     -
     - 15:8
     - OFF
     - RWS
     - 0x10
     - Lock-off threshold
   * -
     -
     - 19:16
     - WINDOW
     - RWS
     - 6
     - Average over 2^WINDOW bits
   * - 0x164
     - ``TIM_LOCK_CFG``
     - 7:0
     - ON
     - RWS
     - 0xC0
     - Lock-on threshold
   * -
     -
     - 15:8
     - OFF
     - RWS
     - 0x80
     - Lock-off threshold
   * -
     -
     - 19:16
     - WINDOW
     - RWS
     - 8
     - Window of 2^WINDOW bits, 8 to 15. A write of 0 to 7 is refused with ``PSLVERR``.
   * - 0x168
     - ``EXCURSION_CFG``
     - 15:0
     - THRESH
     - RWS
     - 0x1B00
     - Excursion threshold, 2^-16 turn
   * -
     -
     - 19:16
     - SHIFT
     - RWS
     - 12
     - Average time constant, 2^SHIFT samples
   * - 0x16C
     - ``C0_ADDR``
     - 4:0
     - INDEX
     - RW
     - 0
     - Tap index for ``C0_DATA``, 0 to 10 (not shadowed)
   * - 0x170
     - ``C0_DATA``
     - 15:0
     - TAP
     - RWS
     - 0
     - Shadow C0 tap at ``C0_ADDR``, Q1.15
   * - 0x178
     - ``WIENER_W0``
     - 15:0
     - TAP
     - RWS
     - 0xFA7F
     - Outer tap, earlier symbol, Q2.14
   * - 0x17C
     - ``WIENER_W1``
     - 15:0
     - TAP
     - RWS
     - 0x40BF
     - Centre tap, Q2.14
   * - 0x180
     - ``WIENER_W2``
     - 15:0
     - TAP
     - RWS
     - 0xFA7F
     - Outer tap, later symbol, Q2.14
   * - 0x184
     - ``DET_CFG``
     - 7:0
     - Q_THRESH
     - RWS
     - 0x9A
     - Low-quality threshold, UQ0.8
   * -
     -
     - 11:8
     - EBN0_SHIFT
     - RWS
     - 8
     - Eb/N0 average over 2^EBN0_SHIFT bits
   * -
     -
     - 16
     - SOFT_FIXED
     - RWS
     - 0
     - Soft bits without Eb/N0 scaling
   * - 0x188
     - ``QUAL_CFG``
     - 7:0
     - FLOOR
     - RWS
     - 0x43
     - Signal-to-noise floor of the quality flag, UQ3.5 ratio of mean amplitude to mean deviation. 0 turns the test off.
   * -
     -
     - 15:8
     - HYST
     - RWS
     - 0x18
     - Added to FLOOR for the ratio that clears the flag, UQ3.5
   * -
     -
     - 19:16
     - WINDOW
     - RWS
     - 6
     - Signal-to-noise averages over 2^WINDOW bits

.. list-table:: Frame-level shadow registers
   :header-rows: 1
   :widths: 10 18 8 16 8 12 28

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x1A0
     - ``MARKER_LO``
     - 31:0
     - MARKER
     - RWS
     - 0x1ACFFC1D
     - Marker bits 31:0
   * - 0x1A4
     - ``MARKER_HI``
     - 31:0
     - MARKER
     - RWS
     - 0
     - Marker bits 63:32
   * - 0x1A8
     - ``FRAME_CFG``
     - 6:0
     - MARKER_LEN
     - RWS
     - 0x20
     - Marker length, bits, multiple of 8
   * -
     -
     - 31:16
     - FRAME_LEN
     - RWS
     - 0x22F8
     - Marker-to-marker period, bits
   * - 0x1AC
     - ``FS_THRESH``
     - 5:0
     - TOLERANCE
     - RWS
     - 0x3
     - Bit errors accepted in a marker
   * -
     -
     - 11:8
     - CHECK_COUNT
     - RWS
     - 2
     - Markers to confirm lock
   * -
     -
     - 15:12
     - FLYWHEEL
     - RWS
     - 3
     - Missed markers before loss
   * - 0x1B0
     - ``OUT_CFG``
     - 0
     - RAW_MODE
     - RWS
     - 0
     - Raw output, no framing

.. list-table:: Controller registers
   :header-rows: 1
   :widths: 10 18 8 16 8 12 28

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x1C0
     - ``TICK_DIV``
     - 15:0
     - DIV
     - RW
     - 0x168
     - Clocks per controller microsecond
   * - 0x1C4
     - ``TO_PRESENCE``
     - 15:0
     - TIME
     - RW
     - 0x1388
     - Blind-retry timeout, us
   * - 0x1C8
     - ``TO_ESTIMATE``
     - 15:0
     - TIME
     - RW
     - 0xFA0
     - Estimate timeout, us
   * - 0x1CC
     - ``TO_PULLIN``
     - 15:0
     - TIME
     - RW
     - 0x3E8
     - Pull-in timeout, us
   * - 0x1D0
     - ``TO_VERIFY``
     - 15:0
     - TIME
     - RW
     - 0x1F4
     - Verify timeout, us
   * - 0x1D4
     - ``TO_HOLD``
     - 15:0
     - TIME
     - RW
     - 0x12C
     - Hold timeout, us, restarted by a present rise at most twice per HOLD
   * - 0x1D8
     - ``TO_REACQ``
     - 15:0
     - TIME
     - RW
     - 0x1F4
     - Reacquire timeout, us
   * - 0x1DC
     - ``VERIFY_WINDOW``
     - 15:0
     - TIME
     - RW
     - 0x64
     - Lock time required in VERIFY, us
   * - 0x1E0
     - ``FALSE_LOCK_THRESH``
     - 31:0
     - THRESH
     - RW
     - 0x20C49C
     - False-lock threshold, frequency-word LSB
   * - 0x1E4
     - ``SETTLE_LEN``
     - 15:0
     - LEN
     - RW
     - 0x1194
     - Settle pass of a rewind, ring samples
   * - 0x1E8
     - ``EST_PERIOD``
     - 31:0
     - PERIOD
     - RW
     - 0x2000
     - In-track estimate period, us
   * - 0x1EC
     - ``ACQ_CFG``
     - 0
     - EST_PERIODIC
     - RW
     - 0
     - Rerun the estimator every ``EST_PERIOD`` in TRACK
   * -
     -
     - 1
     - RAMP_PRELOAD
     - RW
     - 0
     - Preload the NCO ramp from the Doppler rate

Reset values
~~~~~~~~~~~~

The reset values follow from R = 10 Mbps and D = 8, with the formulas of the unit sections:

- ``FARROW_RATIO`` = 4.5 / 4 = 1.125 in UQ2.30, ``RATE_RATIO`` = 1.0.
- ``NCO_SCALE`` = round(2^24 · 150e3 / 10e6) = 251,658.
- ``EST_SHIFT`` = round(10e6 · 2^31 / 360e6) = 59,652,324. ``EST_BINS`` is ±683, which covers ±200 kHz
  (±400 kHz after squaring) with N = 2,048. ``EST_THRESH`` is 1,283 (14.0 dB), and ``EST_CFG.LEAD`` of
  128 samples (107 µs at 1.2 MS/s) covers the presence decision latency.
- The carrier gains are the values suggested in the carrier section: pull-in for B_L·T = 0.008 and
  ζ = 1 with the every-sample detector (Kp mant 201, shift 22, Ki mant 164, shift 7) and track for
  B_L·T = 0.005 with the per-bit detector (Kp 250, 22, Ki 213, 7). The ramp path is off because its gain has no design equation yet.
  The carrier lock detector uses window 6, on 32 and off 16, the timing lock detector window 8, on 192
  and off 128, and the excursion detector 38° (0x1B00) with an average over 2^12 samples.
- The timing gains (``TIM_GAIN_PULL`` 128·2^-10 and 128·2^-18, ``TIM_GAIN_TRACK`` 128·2^-12 and
  128·2^-22) are provisional until the timing section gives design values.
- The C0 taps are the carrier section's table, the Laurent C0 pulse for BT = 0.25 at four samples per
  bit with a centre tap of 0.5 in Q1.15: 0, 5, 49, 265, 978, 2639, 5476, 9155, 12807, 15438, 16384 for
  taps 0 to 10. The filter mirrors them onto taps 20 to 11. The Wiener taps are w0 = w2 = -0.0859984 (0xFA7F) and
  w1 = 1.0116342 (0x40BF) in Q2.14.
- The front end uses the settings recommended in its section: ``AGC_TARGET`` 512, attack 2, decay 4,
  presence window 2^10, floor 2^4, on ratio 22/16 and hysteresis 3/16. ``DC_SHIFT`` of 14 gives a time
  constant of 46 µs at 360 MS/s for D up to 8 and of 182 µs to 728 µs at D = 16 to 64, and a saturation burst is 64 flagged samples in 256.
- ``DET_CFG`` uses the detector defaults (quality threshold 154, Eb/N0 average over 2^8 bits).
- ``QUAL_CFG`` sets the signal-to-noise floor at a ratio of 67/32, about 0.4 dB Eb/N0, and clears the
  flag at 91/32, about 4 dB, with averages over 64 bits. A steady link at 5 dB stays clear of it.
- The marker is the 32-bit CCSDS attached sync marker 0x1ACFFC1D and the frame is 8,952 bits from
  marker to marker (an 8,920-bit, 1,115-byte payload). Three bit errors are accepted in a marker, two
  markers confirm lock and the third missed marker drops it.
- ``TICK_DIV`` = 360 gives microsecond ticks at 360 MHz. ``TO_ESTIMATE`` of 4 ms covers a 4,096-point
  collection (3.41 ms) and its FFT. ``VERIFY_WINDOW`` is 100 µs, ``TO_PULLIN`` 1 ms, ``TO_VERIFY`` 500 µs,
  ``TO_HOLD`` 300 µs (longer than a 100 µs dropout), ``TO_REACQ`` 500 µs and ``TO_PRESENCE`` 5 ms.
- ``FALSE_LOCK_THRESH`` = 2,147,484 is 20 kHz in frequency-word units (one LSB is 4R / 2^32 = 9.3 mHz).
  ``SETTLE_LEN`` = 4,500 ring samples is 0.1 ms at 45 MS/s. ``EST_PERIOD`` = 8,192 µs is a power of two,
  as the ramp preload needs.


Commit and configuration epochs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A commit moves the shadow registers into the datapath in three steps. The cycle numbers below count from
the access cycle t of the accepted ``COMMIT`` write.

- At the end of cycle t the shadow is copied into the pending set. From t+1 ``o_rcfg_pend`` and
  ``o_fcfg_pend`` carry the new reader-side and frame-level fields, and the writer-side fields wait in a
  pending copy inside the register file. ``CTRL.COMMIT`` and ``STATUS.COMMIT_BUSY`` read 1. Shadow writes
  from t+1 on stay in the shadow and belong to the next commit.
- ``rcfg_pend.rate_change`` is set when ``DECIM.DLOG2`` or ``FARROW_RATIO`` differs from the previous
  committed set, and cleared otherwise. After reset the previous set is the reset values.
- The apply instant is the first cycle a at or after t+1 in which ``i_boundary`` is high or
  ``i_frame_locked`` is low. A boundary in cycle t itself is not used. In cycle a+1 ``o_wcfg`` shows the
  pending writer-side fields and ``o_epoch_mark`` is high for that one cycle, so the decimator flags its
  next sample as the first of the epoch.
- The commit completes in the first cycle after a in which ``i_fcfg_done`` is high. From the next cycle
  ``COMMIT`` reads 0 and ``IRQ_STATUS.COMMIT_DONE`` is set. A ``i_fcfg_done`` before the apply instant
  is ignored.

While the datapath is held clear (``o_dp_clear`` high, see below) every unit loads its configuration at
once. ``o_cfg_load`` is high exactly when ``o_dp_clear`` is high. A commit that is pending in such a
cycle, applied or not, takes effect in full: ``o_wcfg`` takes the pending writer-side fields at the end
of that cycle, no epoch mark is sent, and the commit completes as above. A commit written while the block
is disabled therefore reads back 1 for one cycle only.

Enable, disable and soft reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``o_enable`` follows ``CTRL.ENABLE`` from the cycle after the write. After reset the datapath is held
clear (``o_dp_clear`` high) until ``ENABLE`` is set, and the clear is released in the same cycle as
``o_enable`` rises.

Writing ``SOFT_RESET`` = 1, or clearing ``ENABLE`` while the datapath runs, starts the close sequence:

- From the cycle after the write ``o_close_req`` is high and ``STATUS.BUSY`` and ``CTRL.SOFT_RESET``
  read 1. The output stage finishes the beat in flight and the frame synchronizer closes any open frame.
- In the first cycle c in which ``i_out_drained`` is high and either ``i_fs_closed`` is high or
  ``o_dp_clear`` is high (a soft reset while disabled: the cleared frame synchronizer has no frame to
  close and holds ``i_fs_closed`` low), the request ends. In cycle c+1 ``o_close_req`` is low and
  ``o_dp_clear`` is high for the clear step.
- From c+2 ``BUSY`` reads 0 and ``IRQ_STATUS.CLOSE_DONE`` is set. ``o_dp_clear`` stays high from here if
  ``ENABLE`` is 0, and is low otherwise.

On a disable ``o_enable`` falls at once, so the controller drops to IDLE and stops delivery while the
output closes. A soft reset keeps ``o_enable`` high. The register file, the counters and the interrupt
status are never touched by either. A soft reset while disabled runs the same sequence with the
datapath held clear throughout.

Counters and interrupt
~~~~~~~~~~~~~~~~~~~~~~

Each event input pulse adds 1 to its counter. Counters are 32 bits and stop at 2^32 − 1. A read returns
the count of its setup cycle. Event pulses also set their ``IRQ_STATUS`` bit,
and the commit and close sequences set ``COMMIT_DONE`` and ``CLOSE_DONE``. ``o_irq`` is a register
holding the OR of ``IRQ_STATUS & IRQ_ENABLE`` of the cycle before, so it follows both registers one cycle
later, and it is low during reset.


Requests in the same cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests meeting in one cycle
     - Outcome
   * - Counter event and a write to that counter
     - The counter reads 1 afterwards
   * - Counter event and ``CLEAR_COUNTERS``
     - That counter reads 1, the others 0
   * - Counter event at 2^32 − 1
     - The counter stays at 2^32 − 1
   * - ``IRQ_STATUS`` W1C of a bit and a new event on that bit
     - The bit stays set
   * - Read of a counter or ``IRQ_STATUS`` and an event, at the end of the setup cycle or in the access
       cycle
     - The read returns the value without the event, and the next read includes it
   * - ``IRQ_ENABLE`` write and a new event
     - Both take effect, and ``o_irq`` shows the result one cycle later
   * - ``COMMIT`` access and ``i_boundary``
     - The boundary is not used. The apply waits for the next boundary, or happens in the next cycle if
       the frame synchronizer is unlocked.
   * - ``COMMIT`` while a commit is pending in the setup cycle
     - ``PSLVERR``. The whole ``CTRL`` write is dropped, even if the pending commit completes at the end
       of the setup cycle.
   * - Shadow write and ``COMMIT``
     - Cannot meet, as they are separate transfers. A shadow write after the ``COMMIT`` transfer is not in
       the pending set.
   * - Shadow write in the cycle the commit is applied
     - The write reaches the shadow only and waits for the next commit
   * - ``i_fcfg_done`` before or in the apply cycle
     - Ignored, the commit waits for a later one
   * - ``COMMIT`` while the datapath is held clear
     - Applied at once through ``o_cfg_load``, completed one cycle later
   * - Clear step while a commit is pending
     - The commit takes effect in full and completes
   * - ``SOFT_RESET`` while a close sequence or clear step runs
     - Ignored. The running sequence completes.
   * - ``ENABLE`` cleared while a soft-reset close runs
     - The close continues and the datapath is held clear at its end
   * - ``ENABLE`` set while a disable close runs
     - The close continues, then a one-cycle clear step, then the datapath runs
   * - ``ENABLE`` and ``SOFT_RESET`` both set while disabled
     - The close runs with the datapath held clear, and the clear is released after the clear step
   * - ``EST_REQUEST`` while the estimator is busy or the controller is not in TRACK
     - Ignored by the controller
   * - ``C0_DATA`` write with ``C0_ADDR`` of 11 or more
     - Dropped without an error
   * - Access in reset or in the first cycle after it
     - Waits with ``PREADY`` low

Verification
~~~~~~~~~~~~

``make unit-regs`` runs the register file against a cycle model written from this section. The model is
checked every cycle on ``PREADY``, ``PSLVERR``, read data, every configuration output, the enable, clear,
close, epoch and interrupt lines. The bench reads every reset value from a table built from the
documented fields and the carrier section's C0 table, writes every field with all byte strobes, checks
each error case (``TIM_LOCK_CFG`` with every ``WINDOW`` value, and with byte 2 written alone and left out),
each collision above, a commit at a boundary, unlocked and disabled, the close sequence, a soft reset
while disabled after a disable close and with ``ENABLE`` from reset, an access waiting through reset,
and 120,000 cycles of random traffic with random events and resets in mid-traffic. Wherever
``o_dp_clear`` is high the bench holds ``i_fs_closed`` low, as the frame synchronizer does. The
``FREQ`` pair is read while F_ext steps every cycle by 0x123 in ``FREQ`` and 0x9E3779 in ``FREQ_FRAC``,
zero to five idle cycles apart and with other accesses between, and each pair is checked
against the F_ext of the ``FREQ`` setup cycle. The same case checks the snapshot after hardware reset, a
soft reset, a disable and a ``FREQ`` read waiting through reset. ``make unit-regs_header`` checks
``sw/bgm_regs.h`` against the package and the documented fields, and rejects a header with one value
changed. Counter saturation is tested by forcing a counter to 2^32 − 3 and sending four events, since no
test counts to 2^32.

