Replay ring
===========

The replay ring (``bgm_replay``) stores the decimated AGC output in a 65,536-sample circular
buffer and hands it to the timing unit. It is always in the path. In live operation it is the
elastic store between the writer and a consumer that may be stalled by the output FIFO. At lock
it replays the acquisition samples from the mark, so bits received before lock are delivered.

Every sample written since the last clear or reset has an absolute index, counted from 0 in
``INDEX_W`` = 40 bits. The write index, the read index, the mark and the rewind target are all
absolute indices. They are compared modulo 2^40, which stays correct while all of them lie within
2^39 of each other. The counters wrap after 2^40 samples, which is 51 minutes at D = 1.

The first undelivered sample and the mark are raised to the oldest sample in the RAM whenever they
fall below it. Without this, a long run without delivery (25 minutes at D = 1) would leave them more
than 2^39 behind the writer, and the next rewind would compare them the wrong way round. The raise
changes no rewind, because the clamp floor already lies above the oldest sample. The first
undelivered sample is raised no further than the read index, because the queue can still hold
samples below the oldest sample, and those must be presented with dlv. Every index in
play then stays within 65,536 plus the level bound of the write index.

Ring organization
-----------------

We pack four samples into one RAM word, so one single-port RAM carries a write every four clocks
and reads of up to two samples per clock. Sample *n* is held in word *n*/4, slot *n* mod 4. The
word is stored at RAM address (*n*/4) mod 16,384. The ring has 16,384 words of 104 bits.

The ring is built from four parts below ``bgm_replay``: the writer with the RAM and its port
(``bgm_replay_writer``), the reader with the word queue and the two samples offered to the timing
unit (``bgm_replay_reader``), the mark and rewind control with the settle pass and its lock window
(``bgm_replay_rewind``), and the presence record (``bgm_replay_record``). The epoch carry below is a
fifth.

Only the fields that the reader side needs are stored. The other flag bits of ``i_wr_smp`` are
dropped and read back as zero.

.. list-table:: Ring word (slot *k* occupies bits 26k+25 to 26k)
   :header-rows: 1

   * - Bits in the slot
     - Field
   * - 11:0
     - I, two's complement
   * - 23:12
     - Q, two's complement
   * - 24
     - epoch
   * - 25
     - ovr

Write path
~~~~~~~~~~

``i_wr_valid`` may be asserted in every clock. The first three samples of a word are held in
flops. When the fourth arrives the word is complete and is written in the next clock. We call
that write the commit of the word. A write always wins the RAM port, and it needs the port at
most once every four clocks.

A sample can be read once its word is committed. The ring therefore delays a sample by up to
three later samples plus two clocks before it can be fetched. The writer never stalls.

Read path
~~~~~~~~~

The reader fetches whole words into a queue of four words. It fetches at most four words ahead
of the word that holds ``o_rd_index``, and only words that have been committed. A read takes the
port in any clock without a write, and the data is registered into the queue in the clock after
the read. After any reader jump the first sample is presented three clocks later at the
soonest (four when a write takes the port).

Read interface
--------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``o_rd_count``
     - out
     - Number of samples presented this clock (0, 1 or 2). It is 0 while ``i_credit`` is low,
       in the three clocks in which a rewind target is formed and its settle pass sized, and at
       the end of a settle pass.
   * - ``o_rd_smp0``, ``o_rd_smp1``
     - out
     - The oldest unread sample and the one after it. Valid when ``o_rd_count`` is at least 1
       and 2.
   * - ``i_rd_take``
     - in
     - Samples consumed this clock, 0 to ``o_rd_count``. The read index advances by it at the
       clock edge.
   * - ``i_credit``
     - in
     - Output FIFO room. Gates ``o_rd_count`` combinationally.
   * - ``o_rd_index``
     - out
     - Absolute index of ``o_rd_smp0``.
   * - ``o_wr_index``
     - out
     - Absolute index of the next sample to be written.
   * - ``o_level``
     - out
     - ``o_wr_index`` minus ``o_rd_index``, at most 65,560.

.. list-table:: Other inputs
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_presence``
     - Level of the presence detector. Its changes are recorded for the present flag.
   * - ``i_farrow_ratio``, ``i_lock_window``
     - ``FARROW_RATIO`` and the window field of ``TIM_LOCK_CFG`` as they are pending. The ring
       keeps a copy, loaded during reset, on ``i_cfg_load`` and in a clock that takes an epoch
       sample, as the timing unit does.
   * - ``i_cfg_load``
     - Load of the pending reader-side configuration.

``o_rd_count`` is never more than the number of committed samples from ``o_rd_index`` on. The
reader is never starved. While ``i_credit`` is high, no rewind is being formed and a committed
sample is waiting, ``o_rd_count`` becomes non-zero within eight clocks. At D = 1 with one sample
written per clock and both samples taken in every clock, the backlog drains by about one sample
per clock.

Flags at read
~~~~~~~~~~~~~

The flags of both presented samples are formed in the clock in which they are presented, from the
inputs of that clock. Flags marked "first" go on ``o_rd_smp0`` only, and are cleared once a
sample has been taken.

.. list-table::
   :header-rows: 1

   * - Flag
     - Value
   * - ovr
     - As stored.
   * - epoch
     - As stored, or (first) an epoch sample was dropped by an overrun since the last sample read.
   * - gap
     - (first) Samples were dropped by an overrun, or the head of a rewind was lost (to the
       writer or to samples skipped at an epoch sample).
   * - dlv
     - ``i_deliver``, not settle, and the sample's index at or past the first undelivered sample.
   * - notrack
     - ``i_track`` low, or ``i_car_lock`` or ``i_tim_lock`` low.
   * - settle
     - The sample belongs to the settle pass of a rewind.
   * - rewind
     - (first) First sample after a rewind jump, in pass 1 and in pass 2.
   * - present
     - The presence level at this sample's index, from the presence record below.
   * - others
     - Zero.

The first undelivered sample is one past the last sample taken with dlv set, or 0 if none has
been delivered since the clear. A clock that takes an epoch sample outside the settle pass also
raises it to one past the samples taken in that clock, with or without dlv. The ring keeps that
end (the epoch end) as well, because a rewind may start before the first undelivered sample but
never before the epoch end (see Rewind lead). Every rewind therefore
starts after the newest epoch sample the reader has taken. Samples written before a commit are
never replayed through the configuration that the epoch sample loaded, and the epoch sample is
never taken twice, which would make the controller rescale the NCO a second time. Note that when
the two samples of a clock are taken with the epoch on the first, the sample after it is skipped
by a later rewind as well.

A raise at an epoch sample taken without dlv passes over samples that were never delivered. This
happens when a commit is applied between the presence decision and TRACK, and the samples of the
old configuration after the mark are then lost. The ring reports the loss as a lost head. It
keeps the end of the newest such raise (one past the samples taken in that clock) with a valid
bit. A rewind whose mark lies before that end loses its head, with ``o_head_lost`` and gap as
below, and uses up the valid bit, so one loss is reported once. The valid bit is also cleared
once the end falls below the oldest sample in the RAM, because every mark then lies past it.

The controller ignores a loss of lock while the reader replays after a rewind, and stays in TRACK
until the reader is back at the live point. The ring therefore takes the two lock levels
(``i_car_lock``, ``i_tim_lock``) directly into notrack. A bit read with either detector low
flags its frame NOTRACK, as a bit read in HOLD does. We use NOTRACK rather than LOWQ because its
frame status already stands for loops that are not known to be locked, while LOWQ belongs to the
detector's quality measure. Outside replay a lock loss in TRACK moves the controller to HOLD one clock later,
so the lock terms change nothing there but that one clock.

Note that the lock levels judge samples read earlier. With the suggested settings the carrier detector
averages over 64 bits and the timing detector decides at the end of each 256-bit window, while the
frame status reaches back only ``FLAG_LAG`` = 256 bits. The first bits of a fade are therefore
left to LOWQ from the detector, and this flag covers the stretch in which the loops have lost
lock.

Every delivered bit is judged by lock levels measured where it was read. A rewind from a mark set
by a presence rise first replays the presence window, which begins with noise before the onset.
The controller therefore holds both lock detectors, along with the loop integrators, only while
the reader lies between the rewind target and the presence decision point (the write index when
the mark was set), in pass 1 and again in pass 2. The hold ends at the decision point, and from
there the detectors judge every sample. The settle pass runs on one lock window past the later of
the target and the decision point (see Settle length below), so the levels that pass 2 carries up
to the decision point and takes into notrack after it were measured on the first stretch of signal
that pass 2 delivers. A delivery pass that starts off in timing is then flagged from its first bit.
A target at or past the decision point has no hold span.

The controller also raises the hold in the first clock of every rewind from a presence mark, before
any replayed sample is in flight. This restarts the window of both detectors, so the first level
decided in the settle pass covers replayed samples only, also when the target lies past the
decision point.

A mark at the oldest sample has its own index as decision point, so it has no hold span and no
restart. Such a mark is taken when an estimate starts without a presence rise, after a blind retry
or when the controller returns to ESTIMATE with no mark, so no sample tells where the signal begins.
Its settle pass is still at least one lock window long.

Mark
----

The mark is an absolute index with a valid bit. It records where a rewind should start.

.. list-table::
   :header-rows: 1

   * - Request
     - Effect at the next clock edge
   * - ``i_mark_set``
     - mark = ``o_wr_index`` minus ``i_mark_backdate``, or 0 if that is negative. Valid. The
       decision point is ``o_wr_index``.
   * - ``i_mark_oldest``
     - mark = the later of the oldest sample in the RAM and the earliest target (see Rewind
       lead). Valid. The decision point is the mark.
   * - ``i_mark_clear``
     - Not valid.
   * - ``i_rewind_req`` with no rewind running
     - Not valid (the mark is consumed, whether a rewind follows or not).

When requests meet in one clock, ``i_mark_clear`` wins over ``i_mark_set``, which wins over
``i_mark_oldest``, which wins over the consumption by a rewind request. A rewind request always
uses the mark held before that clock. The decision point is raised to the oldest sample, as the
mark is. The oldest sample in the RAM is sample 4(*c* − 16,384),
where *c* is the number of committed words, or sample 0 while *c* is below 16,384.

Two-pass rewind
---------------

A rewind is started by an ``i_rewind_req`` pulse while no rewind is running. It takes place only
if the mark is valid, ``replay_en`` is set and ``dlog2`` is at least 1 (both from ``i_cfg``).
Otherwise ``o_rewind_done`` pulses in the next clock and nothing else happens. Requests made while
``o_rewind_busy`` is high are ignored. ``i_settle_len`` is sampled with the request.

With the request in clock *t*, the sequence is as follows:

#. Clock *t*\ +1: the target becomes the later of the mark and the earliest target (see Rewind
   lead).
   ``o_rewind_busy`` is high from here until pass 2 starts, and ``o_rd_count`` is 0 in this
   clock and the next two.
#. Clock *t*\ +2: the target is clamped to the floor. The floor is sample
   4(*c* − 16,384 + 2 + *L*), or 0 while that is negative, where *L* is the lift below
   divided by 4 and limited to 8,192 words (half the ring). If the target is below the floor it
   is raised to the floor and the head is lost. The head is also lost, with the target unchanged,
   when the mark lay before samples skipped at an epoch sample (tested in clock *t*\ +1). A lost
   head pulses ``o_head_lost`` in clock *t*\ +3. The reader jumps to the target. If an overrun
   moves the reader in this clock, the clamp is retried in the next clock.
#. Clock *t*\ +3: the settle length is formed from the clamped target (see Settle length). The
   queue is empty in this clock after the jump, so no sample waits for it. An overrun in this
   clock ends the rewind as in pass 1.
#. Pass 1 (settle): the reader presents the settle length of samples from the target, all with
   settle set and dlv clear, the first with rewind set. ``o_rd_count`` never runs past the end of
   the pass.
#. In the clock after the last settle sample is taken, the reader jumps to the target again.
   Pass 1 also ends, with the same jump, in a clock in which an epoch sample is the oldest
   sample in the queue. An epoch sample is never presented in pass 1. When it would be the
   second sample of a clock, only the first is presented. Pass 2 takes it for the first time, so
   the replay of the samples before it runs on the old configuration, as they were written.
#. Pass 2: ``o_rewind_done`` pulses and ``o_rewind_busy`` drops in the next clock. The first
   sample of pass 2 has rewind set, and gap set if the head was lost. From there the reader
   reads forward to the writer and continues live, so the handover has no gap and no duplicate.

Both passes start from the one target set in clock *t*\ +2. Pass 1 waits for the writer when the
settle span reaches past the write index, so a rewind only completes while samples keep arriving.
A settle span that does not fit in the ring behind the writer ends in the overrun described below.

With ``i_settle_len`` = 0, pass 1 is skipped. The jump in clock *t*\ +2 is then the pass-2 jump,
``o_rewind_done`` pulses in clock *t*\ +3, and nothing judges the replayed samples before the
decision point.

Settle length
~~~~~~~~~~~~~

The settle pass ends one lock window past the later of the target and the decision point, and it is
never shorter than ``i_settle_len``. With the target *T*, the decision point *P* and the window *W*,
its length is

   max(``i_settle_len``, *W*, *P* + *W* − *T*),

limited to 65,535 samples. *W* is the timing-lock window in ring samples plus a lag of 128 samples,
2^window · ``FARROW_RATIO``/2^28 + 128, limited to 65,535. The lag covers the clocks from the read
of a sample to the lock level of the window that ends with it (about 40 clocks at up to two samples
per clock), so the level of the last window is in place when pass 2 starts. A target past the
decision point gets a pass of one window, so the settle window of a target clamped to the oldest
sample still ends past its start. The length is formed in clock *t*\ +3 from the clamped target.
*P* + *W* is added up in every clock in which no rewind runs and is held while one is formed, so a
mark taken meanwhile does not change it.

The floor must lie above the oldest sample by what the writer adds during the settle pass, plus
one RAM word and the read latency (the two words of the floor). While the consumer takes at least
one sample for every one written, the writer adds at most the settle length. The floor is
therefore lifted by the settle length that the unclamped target would need, formed at the request
from the decision point ahead of the first undelivered sample plus the full lead and from the
mark. A clamped target
lies later and needs no longer a pass, so the writer cannot reach the target before pass 2 starts.
The lift is limited to half the ring, and a longer pass ends in an overrun if the writer reaches the
target.

We extended the pass because at 1 Mbps it was noise from end to end. The mark lies two presence
windows and 16 samples (2,064 samples, 367 bits at the suggested setting) before the decision
point, and the default settle pass of 100 µs is only 562 samples. In ``acq_pullin_1m`` the onset
came 1,820 samples after the mark and 244 before the decision point, and the leading marker of
frame 1 began 31 bits after the onset. A settle pass of noise ends with no useful net correction,
so pass 2 started the loops with the state carried over from the live lock. At the onset the
carrier phase error was 44° (the four stable points of the carrier detector lie 90° apart, so
this is close to the unstable point between two of them) and the timing error was −0.32 bit.
Both loops then needed some 100 bits to settle, the marker came out with more errors than the
frame synchronizer accepts, and frame 1 was lost with no flag.

With the extended pass, the loops pull in on signal in pass 1. Pass 2 restarts from the settle-pass
start plus the net correction, which maps the state reached at the end of pass 1 back to the
target with the held frequency and rate, so the loops reach the onset close to that state. The
error of the held frequency and rate still enters the restart once for every sample of pass 1.

An earlier design held the lock detectors through the whole settle pass and in pass 2 up to the
decision point, so the held levels of the live lock judged the delivery pass up to that point. With
noise seed 842, ``blank_raw_1m`` then sent 124 bits read 0.37 to 0.42 bit off in timing with no
flag.

The first undelivered sample never moves back, and no sample below it is presented with dlv, so
the indices of samples read with dlv set strictly increase across rewinds.

During pass 1 the target word is protected as if the reader were still on it. If the writer
reaches it, the overrun ends the rewind: ``o_rewind_done`` pulses together with ``o_overrun``,
the reader continues live from the restart point, and the next sample carries gap but not
rewind. No read of a rewind therefore lands on a slot written since its target was set.

The floor is added up in clock *t*\ +1 and then advanced with every commit, so the clamp
compare in clock *t*\ +2 has no adder in front of it. At the minimum depth of 16 samples the
limit of half the ring puts the floor on the word being filled, and pass 1 then waits for the
writer.

Rewind lead
~~~~~~~~~~~

A rewind after a delivery must hand over at the first bit that was not delivered. The timing unit
takes dlv for an output from the tap nearest to its instant, and it builds the output from the
sample before the instant to the second one after it. With *U* the first undelivered sample, the
first bit not delivered can lie up to half a sample before *U* and needs the samples from *U* − 2
on. After a rewind jump the timing unit also takes 8 samples before its first output, shifts the
delivery pass by up to 23 samples more (the most its restart holds), and the first strobe can
follow three outputs later. At a ratio of 2 the first strobe of the delivery pass can therefore lie
38.5 samples past the target. A target at *U* lost the first undelivered bit in
``los_level_300us_10m``, where the delivery pass began one bit late.

The earliest target is *U* − ``REPLAY_LEAD`` (40 samples), but never before the epoch end, so that
no epoch sample is taken twice. Below index 40 the subtraction wraps and the modulo compare picks
the epoch end, which is 0 after a clear. Every rewind target is at or past the earliest target.
The samples of the lead are presented with dlv clear, so every output whose nearest tap lies below
*U* is suppressed in pass 2. In both passes an output is delivered exactly when its nearest tap is
at or past *U*, so the delivery pass starts with the first bit that was not delivered and repeats
none, wherever the bit instant lies between two samples.

This needs the bit to lie at the same instant in both passes. The delivery pass takes its timing
from the settle pass, so a bit whose instant moved across *U* − 0.5 between the live pass and pass
2 is lost or delivered twice. Any boundary on the sample index has this limit.

We did not move the flag of the timing unit to the base sample (the tap before the instant). That
shifts the boundary to *U* itself, but a bit between *U* and *U* + 1 still needs sample *U* − 1,
and the delivery pass still places no strobe in the first 3.5 samples past the target, so a bit
is still lost. The lead covers both with no change to the timing unit.

A lead that reaches below the clamp floor raises the target to the floor and loses the head as
before. This also happens when the floor lies within the lead below *U*, because the first bit
may then not be rebuilt, so a lost head is reported where no undelivered sample was passed over.

Presence record
---------------

Every change of ``i_presence`` is recorded with its backdated index, the write index less
``i_mark_backdate`` (or 0), one clock after the change. The mark is backdated in the same way. The
present flag of a sample is the level below the oldest recorded change, inverted once for every
recorded change at or before the sample's index. A reader that lags the writer (the drain after the
first lock, or output backpressure at D = 1) thus sees each change at the sample it was backdated
to, and a reader at or near the writer sees a new change at once.

The record holds four changes. A change is retired into the level below once the read index has
passed it and either the earliest target or the oldest sample in the RAM has as well, because no
rewind can go back before both. When a fifth change arrives with the record full, the
oldest change is retired early, so it applies to every sample read from then on, even to those
before its index. Four changes cover a rise and a fall on each side of a dropout. Clear and reset
empty the record and set the level to absent.

Overrun
-------

An overrun is checked at every commit of word *c* once the ring is full. It occurs when the
reader still needs word *c* − 16,384, which the commit destroys. The word the reader needs is
the next word it would fetch, or the target word during pass 1. The reader then drops everything
it holds and jumps to sample 4(*c* − 16,384 + 1 + 1,024), leaving 1,024 words of room, so that a
stalled consumer sees one overrun per 4,096 samples instead of one per word. At depths below 256
samples the room is one word.

``o_overrun`` pulses in the next clock, once for every jump. The first sample read after the jump
carries gap. If one of the dropped samples carried epoch, epoch is carried onto that sample.
Dropped samples are those from the read index after the clock's take up to the restart point.
The ring remembers the two newest epoch samples written, so the carry is exact while epoch
samples lie more than half a ring apart, which holds for register commits. Each of them is
forgotten once 65,564 samples (the level bound plus one word) have been written after it. A
dropped range never starts further behind the writer than the level bound, so a forgotten
sample can no longer lie in one. The range test compares indices modulo 2^40, and without the
age limit an epoch sample written exactly 2^40 samples before the range start (51 minutes at
D = 1) would be carried again. The carry is a module of its own (``bgm_replay_epoch``), whose
index width is a parameter so that the proof can run it at four bits.

A consumer stall can hold the reader back by the whole ring plus the four queued words. The
read index then trails the write index by at most 65,560 samples.

Clear and reset
---------------

``i_clear`` and ``i_rst_n`` low have the same effect at the next clock edge: the indices return
to 0, the ring is empty, the mark is invalid, any rewind is dropped without ``o_rewind_done``, and
no pulse output is asserted in the following clock. RAM contents are not cleared and are never
read before they are written again. A write and a rewind request in the first clock after the
clear are accepted normally.

RAM wrapper
-----------

Every RAM of the design goes through ``bgm_spram`` (parameters ``WIDTH`` and ``DEPTH``). It is a
single-port RAM with one clock of read latency. In simulation it is a behavioural array. When
``BGM_ASAP7`` is defined, arrays of more than 4,096 bits are tiled onto the fakeram7 macros of the
ASAP7 platform, and smaller arrays stay in flops.

The macros have no write mask. ``ce_in`` and ``we_in`` are active high, as in the platform's
behavioural models. A read returns the word in ``rd_out`` one clock later. The macro output is
not held over a write or an idle clock, so ``o_rdata`` is defined only in the clock after a read.
Every user registers it in that clock.

The wrapper costs every macro by its footprint including the 2 µm placement halo, and takes the
one with the smallest total footprint for the array, with fewer tiles on a tie. The 64x256 cell
is not used because it costs twice the area per bit. Deep arrays are split into rows by the high
address bits. The row of the last read is registered and steers the output multiplexer.

.. list-table:: Macros considered
   :header-rows: 1

   * - Macro
     - Words x bits
     - Footprint with halo (µm²)
   * - fakeram7_2048x39
     - 2,048 x 39
     - 4,151
   * - fakeram7_256x256
     - 256 x 256
     - 3,278
   * - fakeram7_256x34
     - 256 x 34
     - 595
   * - fakeram7_256x32
     - 256 x 32
     - 569
   * - fakeram7_128x64
     - 128 x 64
     - 530
   * - fakeram7_64x28
     - 64 x 28
     - 186
   * - fakeram7_64x25
     - 64 x 25
     - 171
   * - fakeram7_64x21
     - 64 x 21
     - 145

The ring (16,384 x 104) maps onto 24 fakeram7_2048x39 tiles, three columns by eight rows, with 13
of the 117 bits unused. A 4,096 x 40 array maps onto four of the same tile, and a 256 x 49 array
onto two fakeram7_128x64.

Black boxes of the macros are in ``syn/fakeram_stubs.sv``. The ASAP7 branch is checked with
``slang -D BGM_ASAP7`` and ``verilator --lint-only -DBGM_ASAP7`` on the stubs, and Yosys reads
it with the ring mapped onto the 24 tiles.

Verification
------------

Unit test
~~~~~~~~~

``make unit-replay`` runs two instances side by side, one at the full depth of 65,536 samples and
one at 256 samples, where every event is frequent. The reference model in the testbench is
written from this specification. It tracks the write index, the commit of each word, the read
index, the mark, the first undelivered sample and the rewind sequence clock by clock. Every
written sample carries its own index in I and Q, so the data check is also a check on the index.
The model does not know how far the reader has prefetched. It reads the overrun decision from
``o_overrun`` and checks it against the window that the four-word prefetch allows: no overrun
unless the read word has been destroyed, and an overrun whenever a word within four of it has.
It reads the early end of a settle pass from ``o_rewind_done`` in the same way, and checks that
the reader took nothing in that clock and that an epoch sample is at its head.

Each clock the test checks ``o_rd_index``, ``o_wr_index``, ``o_level``, ``o_rewind_busy``,
``o_rewind_done`` and ``o_head_lost``, the data and flags of every presented sample, that nothing
uncommitted or beyond the settle length is presented, that dlv indices strictly increase, and
that the reader is never starved. The stimulus mixes random write spacing (D = 1 to 16), credit
drops, random takes, marks of all three kinds, rewinds at random times, carrier and timing lock
levels that drop for a few hundred clocks at a time, long stalls that cause overruns, rewinds with
the mark overwritten, D = 1 drains of a half-ring backlog with two samples taken per clock, and
clears and resets in mid-traffic.

One phase rewinds to an overwritten mark with a reader that is never held back, at D of 2 to 16
(2 or 4 at 256 samples) and a settle length of 1,600 samples (128 at 256 samples). It fails
unless the head is lost and pass 2 is reached with no overrun. A floor only two words above the
oldest word fails this phase, because the writer reaches it long before pass 1 ends. No random
epoch sample is written in this phase, since one read after the mark would move the rewind past it.

The model forms the settle length of every rewind from its own copy of the lock window, loaded as
the ring loads it, and from the clamped target, so a pass that ends before one window past the
later of the target and the decision point fails at once. It also fails when a clamped pass would be
longer than the pass that lifted its floor. The lost-head phase above also fails unless its target
lies past the decision point, where the pass must still be one window long.

A presence phase stalls the reader at D = 1 for longer than the backdate (1,000 samples, 40 at 256
samples), raises presence and drops it again, then releases the reader. It fails unless exactly the
samples from the backdated rise to the backdated fall are taken with present set. It then makes six
changes while the reader is stalled again and fails unless the record drops exactly two. The model
keeps the record as specified and checks the present flag of every presented sample.

Another phase reads an epoch sample live before a rewind, and writes a second one while the settle
pass waits for the writer. It fails unless the first undelivered sample is raised at the first
epoch, the rewind reports the samples skipped there as a lost head, pass 1 ends before the second
and pass 2 is reached. Any settle sample presented with a stored epoch fails the test at once. The
ring without the raise and the cut fails at clock 14,520 on the read index in a settle pass, and
the ring without the lost head at a skipped stretch fails at the same clock on ``o_head_lost``.

The port properties of the formal harness (``formal/replay/fv_replay_check.sv``) are instantiated
in the testbench, so each of them also runs in Verilator at both depths, next to the assertions
in the RTL.

.. list-table:: Unit test result (``make unit-replay``, seeds 11 and 5)
   :header-rows: 1

   * - Instance
     - Overruns
     - Rewinds
     - Head lost (of them to skipped samples)
     - Settle aborted
     - Epoch carries
     - Raised at an epoch
     - Settle cut at an epoch
     - Settle past one window (target past the decision point, shortened by the clamp)
     - Presence changes retired, dropped
     - Clears, resets
     - Rewinds with a lead, lead samples presented while delivering
   * - 65,536 samples
     - 9
     - 22
     - 8 (1)
     - 7
     - 1
     - 1
     - 2
     - 7 (6, 4)
     - 549, 1,678
     - 4, 1
     - 15, 47
   * - 256 samples
     - 732
     - 220
     - 139 (40)
     - 57
     - 51
     - 124
     - 24
     - 74 (81, 60)
     - 773, 37
     - 66, 12
     - 89, 976

The test fails unless every instance sees at least one overrun, lost head, pass-2 start, D = 1
drain, two-sample take, lost-head rewind with a free reader, first undelivered sample raised at an
epoch, head lost to samples skipped at an epoch, settle pass cut at an epoch, settle pass longer
than one window, target past the decision point, settle pass shortened by the clamp, retired and
dropped presence change, presence phase, rewind with a lead, lead sample presented while
``i_deliver`` is high, and sample presented in TRACK with a lock level low (33,006 and 11,922 in
this run). The table is from the ring with the rewind lead, and ``make cov-unit-replay`` passed on
it as well. The port properties include one that the first sample of pass 2
has the index of the first sample of pass 1, unless an overrun or a new rewind came between them.

The model starts every rewind at the later of the mark and the earliest target, and expects dlv
on a presented sample only when its index is at or past the first undelivered sample. It checks
the strict increase from the first sample of a clock taken with dlv, so a pair that straddles the
first undelivered sample is checked on its second sample. The ring with a lead of 0, which
rewinds to the first undelivered sample as before, fails the test at clock 2,180 of the 256-sample
instance on ``o_rd_index``, at the first rewind after a delivery. While the lead was added, the
test found that the raise to the oldest sample could lift the first undelivered sample past
samples still in the queue, which then lost dlv. The raise now stops at the read index.

While the ring was changed, the test found that the valid bit of skipped samples was cleared in
every clock in which the lost flag of an earlier rewind was still held, so a later stretch of
skipped samples could go unreported. Only the rewind being formed now uses up the valid bit.

Top level
~~~~~~~~~

The cases below were run on this ring and controller, with the hold from the target to the decision
point, the settle pass one lock window past the later of the two and the present flag. The frames
count those delivered as good and as flagged, aborted frames included. ``blank_raw_1m`` with noise
seed 842 is the case of seed 841 with only the seed changed, and is not in the suite.

.. list-table::
   :header-rows: 1

   * - Case
     - Good, flagged frames
     - ``CNT_HEAD_LOST``
     - Result
   * - ``acq_head_lost_4m``
     - 14, 1
     - 1
     - pass
   * - ``acq_head_lost_10m``
     - 10, 1
     - 1
     - pass
   * - ``acq_head_lost_90m``
     - 9, 0
     - 0
     - pass
   * - ``clean_1m``
     - 3, 1 (frame 1 NOTRACK, no bit wrong)
     - 0
     - pass
   * - ``clean_4m``
     - 8, 1
     - 0
     - pass
   * - ``loop_fade_replay_4m``
     - 5, 2
     - 0
     - pass
   * - ``blank_raw_1m``
     - raw, 204 of 1,091 beats flagged, none wrong without a flag
     - 0
     - pass
   * - ``blank_raw_1m``, noise seed 842
     - raw, 282 of 1,091 beats flagged, none wrong without a flag
     - 0
     - pass
   * - ``acq_commit_head_lost_1m``
     - 0, 4 (4 aborted)
     - 1
     - fail, no good frame

In ``acq_commit_head_lost_1m`` a commit in PULLIN leaves the target past the decision point, so the
settle pass is one lock window long and both detectors judge it from its first sample. The strobe
record shows the settle pass starting 0.48 bit off, at the half-bit point that the reader's jump
happened to leave, and pass 2 starting 0.35 bit off. Timing lock falls, and the bits of pass 2 are
flagged NOTRACK. The track loop then moves through the half-bit point, timing lock returns only some
1,300 bits later and falls again on a residual error of 0.15 bit, so HOLD at the live point times
out into REACQUIRE and no good frame is delivered. On the ring and controller before this change the
same case started pass 2 0.38 bit off under held lock levels, so those bits went out without a
flag. Its loop moved towards the bit centre, it relocked in HOLD within 155 µs and it delivered one
good frame.

In ``blank_raw_1m`` with noise seed 842 the second lock rewinds from a presence mark. On the ring
and controller before this change its pass 2 started 0.26 bit off and drifted to 0.43 bit, and 264
strobes more than 0.3 bit off were read under held lock levels, with no flag. On this one the settle
pass runs on past the decision point, pass 2 starts 0.16 bit off with timing lock low, so its first
bits are flagged, and no strobe of pass 2 is more than 0.3 bit off.

The results below were taken on earlier versions of the ring and controller.

.. list-table::
   :header-rows: 1

   * - Case
     - Good, flagged frames
     - Result
   * - ``clean_4m``
     - 8, 1 (NOTRACK)
     - pass
   * - ``doppler_4m``
     - 8, 1 (NOTRACK)
     - pass
   * - ``dropout_4m``
     - 6, 3
     - pass
   * - ``corner_rate_change_4m``
     - 7, 3
     - pass
   * - ``corner_bin_edge_4m``
     - 10, 2
     - pass
   * - ``clean_1m``
     - 4, 0
     - pass
   * - ``doppler_1m``
     - 4, 0
     - pass
   * - ``corner_quarter_rate_1m``
     - 4, 4
     - pass

Without the hold, ``doppler_1m`` delivered 1 good and 3 NOTRACK frames and
``corner_quarter_rate_1m`` 1 good and 7 flagged, and both failed. In ``corner_quarter_rate_1m`` the
first two frames after the onset are still flagged NOTRACK. Timing lock holds through the replay
until the decision point, but the first full window after it fails, and lock returns one window
later. The rewind after the reacquisition in that case starts from a mark at the oldest sample,
which has no decision point, and its frames are good.

With the lost head at a skipped stretch and the age limit of the epoch carry, we ran the cases
below again. The other cases of the table above were not run on this ring.

.. list-table::
   :header-rows: 1

   * - Case
     - Good, flagged frames
     - ``CNT_HEAD_LOST``
     - Result
   * - ``clean_4m``
     - 8, 1
     - 0
     - pass
   * - ``dropout_4m``
     - 6, 3
     - 0
     - pass
   * - ``review_commit_pullin_4m``
     - 7, 0
     - 1
     - pass
   * - ``review_commit_verify_4m``
     - 6, 1
     - 1
     - pass
   * - ``review_reacquire_dropout_4m``
     - 13, 5
     - 0
     - pass
   * - ``corner_commit_rate_change_4m``
     - 8, 3
     - 0
     - pass
   * - ``loop_rate_change_verify_4m``
     - 7, 3
     - 0
     - fail, first delivered frame matches no frame
   * - ``corner_quarter_rate_1m``
     - 4, 4
     - 0
     - pass

The two commit cases count the samples of the old configuration as a lost head, and no frame of
either carries GAP, because the frame synchronizer drops the flag while it searches.

In ``loop_rate_change_verify_4m`` the first delivered frame (status 0x764: MISSED, LOWQ, PARITY,
NOTRACK, ROT 3) is the replay of frame 0 with a timing slip. Its first 128 bits match frame 0 with
18 errors, and from about bit 130 on it is frame 0 advanced by one bit with every bit inverted,
so its trailing marker is missed. The presence decision point, where the replay hold ends, lies
near bit 107 of that frame, so the slip follows the end of the hold. The rate change comes 350 µs
later and plays no part. The ring delivered the samples in order, with its assertions on.

With the settle pass run on past the decision point and the lock detectors held through it, we ran
the cases below with ``make top-<case>``. At 4 Mbps the settle pass of 2,250 samples already
reaches the decision point and is not lengthened.

.. list-table::
   :header-rows: 1

   * - Case
     - Good, flagged frames
     - Result
   * - ``acq_pullin_1m``
     - 2, 3
     - fail, TRACK late and 2 good frames of 3 (listed as failing)
   * - ``loop_residual_1m``
     - 2, 0
     - fail, 2 good frames of 3 (listed as failing)
   * - ``corner_quarter_rate_1m``
     - 1, 7
     - fail, see below
   * - ``loop_late_onset_1m``
     - 4, 0
     - pass
   * - ``clean_1m``
     - 4, 0
     - pass
   * - ``doppler_1m``
     - 4, 0
     - pass
   * - ``dc_offset_1m``
     - 4, 0
     - pass
   * - ``dropout_markers_1m``
     - 8, 4
     - pass
   * - ``clean_4m``
     - 8, 1
     - pass
   * - ``doppler_4m``
     - 8, 1
     - pass
   * - ``loop_fade_replay_4m``
     - 5, 2
     - pass
   * - ``review_commit_pullin_4m``
     - 7, 0
     - pass
   * - ``review_reacquire_dropout_4m``
     - 13, 5
     - pass

In ``acq_pullin_1m`` frame 1, the first after the onset, is now delivered, flagged with NOTRACK and
LOWQ (status 0x320), where before it was lost with no flag. Its bits are not right. At the onset
in pass 2 the carrier phase error is now −8° (44° before), but the timing error is −0.44 bit. The live lock
reaches TRACK with the timing loop still moving (the strobe error crossed from +0.29 to −0.11 bit
over the last 480 bits before TRACK), so the held rate is some 700 ppm off and the timing error at
the end of pass 1 was close to half a bit. In seeds 0 and 15 of the 1 Mbps recovery set, frame 1 is
now delivered flagged and both seeds pass. The 1 Mbps seeds of ``make top-recovery`` pass 15 of 16
(13 before), with the worst return 78.5 µs. That run was made on a first version that lengthened
every pass from a presence mark, which at 1 Mbps runs the same passes as this one, and seeds 0 and
15 were rerun on this one. Seed 3 is not locked when the dropout begins, as
before. ``make top-acq`` passes 14 of 16 seeds, the same 14 as before the change.

``corner_quarter_rate_1m`` passes on the ring and controller before this change and fails on this
one. The first lock is as before (frame 1 flagged NOTRACK). The rewind after the reacquisition
starts from a mark at the oldest sample, which this change does not touch, but the timing lock
falls about 830 bits into its pass 2 and returns some 1,000 bits later, so frames 5 to 8 are
flagged NOTRACK where they were good. The loop state at that lock differs from the earlier run only
through the different first replay. This is the case whose verdict already moved with one step of
the DC corner, and the cause of the timing lock loss has not been found.

With the rewind lead we ran the cases below with ``make top-<case>``. For
``los_level_300us_10m``, ``los_level_1ms_10m``, ``los_level_raw_1ms_10m`` and
``acq_verify_fallback_estimate_4m`` we also ran the ring before the change, and the last three
gave the same figures there.

.. list-table::
   :header-rows: 1

   * - Case
     - Good, flagged frames
     - ``CNT_HEAD_LOST``
     - Result
   * - ``los_level_300us_10m``
     - 9, 3 (7, 4 before)
     - 0
     - fail, frame lock 524.9 µs after the return (listed as failing)
   * - ``los_level_300us_1m``
     - 4, 3
     - 0
     - pass
   * - ``los_level_300us_90m``
     - 14, 3
     - 0
     - pass
   * - ``los_level_1ms_10m``
     - 15, 4
     - 1
     - pass
   * - ``los_level_raw_1ms_10m``
     - raw, 1,323 of 4,881 beats flagged, none wrong without a flag
     - 1
     - pass
   * - ``acq_head_lost_4m``
     - 12, 1
     - 1
     - pass
   * - ``acq_head_lost_10m``
     - 9, 1
     - 1
     - pass
   * - ``acq_verify_fallback_estimate_4m``
     - 7, 3
     - 1
     - pass
   * - ``review_reacquire_dropout_4m``
     - 13, 5
     - 0
     - pass
   * - ``clean_4m``
     - 8, 1
     - 0
     - pass
   * - ``clean_10m``
     - 11, 0
     - 0
     - pass
   * - ``blank_raw_1m``
     - raw, 282 of 1,091 beats flagged, none wrong without a flag
     - 0
     - pass

In ``los_level_300us_10m`` the first undelivered sample is 104,080. Before the change the settle
pass started at 104,085.45 and the first delivery strobe lay at 104,090.51, so the live strobes at
104,081.76 and 104,086.26, whose nearest taps lie at or past the first undelivered sample, were
never delivered. With the lead the target is 104,040, the delivery strobes lie within 0.22 sample
of the live ones, the strobe at 104,077.04 is suppressed (its live copy at 104,077.26 was
delivered) and the first delivered strobe is at 104,081.54. Frame lock now comes 524.9 µs after
the signal returns, where before there was none by the end of the run. It still comes from a new
search, and the case stays listed. The frame synchronizer counts every undelivered bit outside a
settle pass as a bit of the stream stop, so the 7 suppressed bits at the start of the delivery
pass (strobes 104,050.04 to 104,077.04) move its kept position on by 7, and the window of one bit
either side misses. Those bits repeat bits at or before the kept position, so the frame
synchronizer must count no bit between the last settle bit and the first delivered bit. It was
written for a target never before the first undelivered sample, which no longer holds.
A scratch copy of the frame synchronizer that holds its kept position from a settle bit until
the next delivered bit, and is not part of this change, passed ``los_level_300us_10m`` with frame
lock 149.7 µs after the return and one slip counted (the count over the hold is one bit short),
and gave the figures of the table for ``los_level_300us_1m``, ``los_level_300us_90m`` and
``los_level_1ms_10m``.

Formal
~~~~~~

``formal/replay`` checks the ring at 16 samples (four words) with SymbiYosys, with a lead of 5
samples, so that the lead reaches past the ring and a pair of samples can straddle the first
undelivered sample in either slot. Inputs are free
apart from ``i_rd_take`` not exceeding ``o_rd_count``, a reset in the first clock, and each
written sample carrying the low bits of its index in I. All properties are clocked
single-expression assertions. The bounded tasks check the port properties, and the prove task
checks the ring's own assertions.

* data: a presented sample is the sample written with that index, so nothing stale, overwritten
  or never written is read.
* order: presented samples have been written, the indices of samples taken with dlv set strictly
  increase (either sample of a pair), the second sample of a pair carries dlv when the first does, every sample taken is the one after the previous sample taken unless it carries gap or
  rewind (nothing is lost or duplicated across the replay-to-live handover), the first sample of
  pass 2 has the index of the first sample of pass 1 unless an overrun or a new rewind came between
  them, no settle sample carries dlv, notrack follows the track and lock inputs, and the level bound holds.
* prove: the assertions at the end of the writer, reader, rewind, record and epoch carry modules,
  by k-induction. Among them are the same ordering rules as in the order task (dlv indices strictly
  increase, each sample taken follows the previous one unless it carries gap or rewind, pass 2
  reads in order from the target, no jump goes below the first undelivered sample, the level
  bound), no jump goes below the earliest target and no sample below the first undelivered
  sample is taken with dlv. The rest are the invariants
  that make them inductive: the commit, oldest, restart and floor words follow the write index,
  the fetch word is the read word plus the queue, no index in play is further behind the writer
  than the level bound (65,536 more for the mark and the target), the settle pass runs from the
  target and keeps its word alive, the last delivered sample lies below the first undelivered
  sample and less than the lead above the read index and the target, and the epoch end lies at
  or below the first undelivered sample, at most the lead apart from the earliest target.
* cover: an overrun, a lost head, a delivered pass-2 start, a delivered pass-2 start after an
  overrun, a delivered sample in TRACK with carrier lock low and a pair whose first sample lies in
  the lead and whose second is delivered are reached.

``formal/replay/replay_epoch.sby`` checks the epoch carry on its own at 4-bit indices (a wrap
every 16 samples), with dropped ranges that start and end up to 2 samples behind the writer and
an age limit of 3. Writes, epoch samples, checks and clears are free. The harness keeps the true
age of the two newest epoch samples, saturating above any range start, and requires the carry to
match the range test on those ages for every check (``ap_carry_exact``). The prove task uses
``abc pdr`` and therefore holds at any age. Without the age limit the bmc task fails at step 21,
on a check whose range starts exactly 16 samples after an epoch sample.

Strict increase is checked against the last delivered sample only while that sample is less
than the level bound behind the writer. An older one is behind every sample the reader can
reach, which the level bound covers, and a modulo compare over more than 2^39 samples would have
no meaning.

The prove task replaces the RAM wrapper by ``formal/replay/fv_spram_free.sv``, whose read data
are free, because none of the proved assertions reads sample data. It reads the RTL with
``--no-synthesis-define``, since the Yosys front end otherwise defines ``SYNTHESIS`` and drops
the assertion block. Each task is run with
``sby -f -d build/fv/<task> formal/replay/replay.sby <task>``, and likewise with
``replay_epoch.sby``. Run by ``make formal`` with all seven tasks at once on a machine loaded
about eight times over, the order, data and prove tasks ran past the 15-minute limit, so the
figures of those three are from a second run of the three tasks alone.

.. list-table:: Formal result (smtbmc with bitwuzla unless stated, ``sby`` per task, wall time with other jobs sharing the machine)
   :header-rows: 1

   * - Task
     - Mode
     - Depth (clocks from reset)
     - Result
     - Wall time
   * - order
     - bmc
     - 32
     - pass
     - 5.4 min
   * - data
     - bmc
     - 24
     - pass
     - 3.4 min
   * - prove
     - prove (k-induction)
     - 3
     - pass, 38 assertions
     - 4.1 min
   * - cover
     - cover
     - 40
     - all reached
     - 10.2 min
   * - replay_epoch prove
     - prove (abc pdr)
     - unbounded
     - pass, 5 assertions
     - 1.2 min
   * - replay_epoch bmc
     - bmc
     - 24
     - pass
     - 1.7 min
   * - replay_epoch cover
     - cover
     - 24
     - a check more than one index wrap after an epoch sample, reached at step 20
     - 6 s

On the ring with the extended settle pass, the prove task was run again alone and passed by
k-induction at depth 3 (5.8 min of wall time on a loaded machine). The bounded and cover tasks
were not rerun on it.

The ring with the settle pass sized from the clamped target and the presence record was run again
with the tasks below. ``replay_epoch`` was not rerun, because the carry module did not change.

.. list-table:: Formal result on this ring
   :header-rows: 1

   * - Task
     - Mode
     - Depth (clocks from reset)
     - Result
     - Wall time
   * - order
     - bmc
     - 32
     - pass, 7 assertions
     - 4.4 min
   * - data
     - bmc
     - 24
     - pass
     - 3.8 min
   * - prove
     - prove (k-induction)
     - 3
     - pass, 43 assertions
     - 2.1 min
   * - cover
     - cover
     - 40
     - all 6 reached, a pass-2 start after a settle pass at step 13
     - 2.1 min

Among the new assertions of the prove task, no RAM read of either pass lands on a word overwritten
since the target was set, the target of each jump is still in the RAM, and the settle pass covers
one lock window past the later of the target and the decision point. The order task adds that the
first sample of pass 2 has the index of the first sample of pass 1 unless an overrun or a new
rewind came between them. Its first version failed at step 16 on a rewind without a settle pass
that started before pass 2 of the last rewind was read, so the check now ends at every new rewind.
The data task ran before that change to the harness, which has no data property.

The cover task reaches a lost head at step 8, a delivered pass-2 start and a delivered sample in
TRACK with carrier lock low at step 9, an overrun at step 23 and a delivered pass-2 start after an
overrun at step 25. The induction does not close at depth 2. With the rewind target not merged
with the first undelivered sample, the order task fails on the dlv property and the prove task
does not close (its induction step fails on the invariant that the clamp target covers the first undelivered sample). Because the induction step starts from any state that meets the
invariants, the proof also holds after the 40-bit counters wrap, which no bounded run reaches.

The ring with the rewind lead was run again with every task, one at a time with ``sby -f -d
build/fv/<task>``, while two top-level simulations and other jobs shared the machine.

.. list-table:: Formal result with the rewind lead
   :header-rows: 1

   * - Task
     - Mode
     - Depth (clocks from reset)
     - Result
     - Wall time
   * - order
     - bmc
     - 32
     - pass, 8 assertions
     - 4.4 min
   * - data
     - bmc
     - 24
     - pass
     - 2.4 min
   * - prove
     - prove (k-induction)
     - 3
     - pass, 46 assertions
     - 5.6 min
   * - cover
     - cover
     - 40
     - all 7 reached, a pair straddling the first undelivered sample at step 14
     - 2.0 min
   * - replay_epoch prove
     - prove (abc pdr)
     - unbounded
     - pass, 5 assertions
     - 3 s
   * - replay_epoch bmc
     - bmc
     - 24
     - pass
     - 5 s
   * - replay_epoch cover
     - cover
     - 24
     - reached at step 20
     - 1 s

Two invariants of the prove task changed with the lead, and neither is a property of the ports.
The read index and the target may now lie up to the lead below the last delivered sample, where
before they had to lie above it, and the clamp and settle targets are held against the earliest
target instead of the first undelivered sample. The strict increase of delivered indices is
unchanged, and the order task now checks it on the second sample of a pair as well. The first
prove run failed in induction on ``a_undel_after_dlv``, because an epoch sample taken inside the
lead (free RAM data can place one there) moved the first undelivered sample back. The raise at an
epoch sample now never moves it back.

Not run
~~~~~~~

The data properties are proved only to depth 24. The induction covers the ordering and the RAM
access rules but not the data, because the RAM is free in that task. The ASAP7 branch has not been
through synthesis with the real macro libraries or through layout, and no timing report exists yet
for the ring.
