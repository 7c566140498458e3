Output
~~~~~~

The output unit turns the frame synchronizer's beats into an AXI4-Stream master. Beats are stored in a
FIFO of ``OUT_FIFO_DEPTH`` = 256 beats in single-port RAM, and the unit tells the ring reader through a
credit when the FIFO is close to full, so a stalled consumer backs up into the ring and cannot overflow
the FIFO. There is no backpressure towards the frame synchronizer.

The unit is ``bgm_output``. It contains a two-beat staging buffer and a four-beat read landing buffer
(``bgm_output_fifo_reg``), and the RAM FIFO (``bgm_output_fifo_ram``) built on ``bgm_spram``.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - port
     - dir
     - meaning
   * - ``i_beat_valid``, ``i_beat``
     - in
     - one beat per clock at most (``bgm_beat_t``: data, last, user)
   * - ``o_credit``
     - out
     - level, high while at least ``OUT_CREDIT_BEATS`` = 48 beats are free
   * - ``o_drained``
     - out
     - level, high while no beat is stored anywhere in the unit
   * - ``o_tvalid``, ``i_tready``, ``o_tdata``, ``o_tlast``, ``o_tuser``
     -
     - AXI4-Stream master, 32-bit data and 16-bit user

The unit has no ``i_clear``. Soft reset and disable drain it through the frame synchronizer's close
path, so beats already accepted always go out.

Data path
^^^^^^^^^

A beat goes into the staging buffer in the cycle it arrives. The RAM port serves one access per clock and
gives a staged beat priority over a read, so the staging buffer never holds more than one beat at a clock
edge. A flush from the frame synchronizer, at most 33 beats when a raw stream closes with 32 beats
waiting, therefore holds off reads for up to 33 cycles, which the landing buffer and the average rate of
one beat per 32 clocks easily absorb.

A read is issued when the RAM holds a beat, no write wants the port, and the landing buffer has room for
the data of this read and of the one still in flight. The RAM data is written straight into the landing
buffer, which registers it before use. The AXI output register loads from the landing buffer whenever it
is empty or its beat is taken in the same cycle, so beats leave at one per clock while ``i_tready`` stays
high, except after a cycle in which a new beat takes the RAM port. The read held off in that cycle
leaves one idle cycle on the bus, never more than one in a row.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - path
     - cycles
   * - ``i_beat_valid`` to ``o_tvalid``, empty unit
     - 5
   * - handshake to the next beat on the bus, beats waiting
     - 0, or 1 after a cycle in which a new beat takes the RAM port

AXI4-Stream rules
^^^^^^^^^^^^^^^^^

- Once ``o_tvalid`` is high it stays high, with ``o_tdata``, ``o_tlast`` and ``o_tuser`` unchanged, until a
  cycle with ``i_tready`` high.
- ``o_tvalid`` is the output register gated by ``i_rst_n``, so it falls in the first cycle of a hardware
  reset and stays low in the first cycle after it. A hardware reset loses all stored beats.

Occupancy and credit
^^^^^^^^^^^^^^^^^^^^

One counter holds the number of beats anywhere in the unit (staging, RAM, read in flight, landing and
the output register). It rises on each beat accepted and falls on each handshake. Counting all beats
against the 256 RAM entries means the RAM always has room for the staged beat.

``o_credit`` is registered and equals (count ≤ 208) for the count after the previous clock edge.
``o_drained`` is registered the same way and equals (count = 0). Both are high after reset. A beat that
arrives with 256 beats stored is dropped, and an assertion fires.

The credit margin of 48 beats covers what can still arrive after ``o_credit`` falls:

- up to 32 beats from the frame synchronizer's queue, released in one burst when a held frame closes or
  a raw stream ends (raw mode keeps the queue full),
- one partial beat in its packer,
- 15 beats (120 bits, 480 samples at four samples per bit) in flight between the ring read and the
  frame synchronizer.

The last figure is a requirement on the demodulator pipeline and its credit response, and must be
checked at the top level.

Assertions
^^^^^^^^^^

The unit carries concurrent assertions on AXI stability while waiting, ``o_tvalid`` low after reset, no
beat arriving at a full unit, conservation of the beat count across all buffers, staging occupancy of at
most one beat, one RAM access per clock, RAM pointer and count agreement, and no push to a full or pop
from an empty register FIFO.

Verification
^^^^^^^^^^^^

``make unit-output`` sends 15,000 beats in single beats and back-to-back bursts of 2 to 34, obeying the
credit with 40 beats of allowance after it falls, into a consumer that alternates between full rate, 50%,
6% and long stalls. A queue model checks the beats in order, checks ``o_credit`` and ``o_drained`` in
each cycle against the model count, checks AXI stability, and applies a hardware reset while a beat waits
on the bus. The peak occupancy reached 250 beats and the credit was low for about 18,700 cycles. The test
passes, and faults injected in the credit limit, the load condition, the reset gating of ``o_tvalid``, the
port arbitration and a FIFO pointer were each caught.
