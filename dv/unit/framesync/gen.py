#!/usr/bin/env python3
import os
import sys

import numpy as np

FLAG_LAG = 256
BITS_PER_BEAT = 8
SKIP_MARGIN = 96
RAW_WAIT_BEATS = FLAG_LAG // BITS_PER_BEAT

# Flag bits of bgm_flags_t, LSB first
OVR, GAP, EPOCH, DLV, NOTRACK, SETTLE, REWIND, STROBE, ARM, LOWQ, PARITY, EXCURSION = (
    1 << k for k in range(12))

# TUSER bits
U_ABORT, U_SLIP, U_MISSED, U_OVR, U_GAP, U_LOWQ, U_PARITY, U_EXC, U_NOTRACK = (
    1 << k for k in range(9))
U_ROT_LSB = 9
U_RAW = 1 << 11
U_SKIP = 1 << 12
FAULT_MASK = ((1 << 9) - 1) | U_SKIP
SEARCH_MAX = (1 << 18) - 1


def flag_user(flags):
    user = 0
    for flag, bit in ((OVR, U_OVR), (GAP, U_GAP), (LOWQ, U_LOWQ), (PARITY, U_PARITY),
                      (EXCURSION, U_EXC), (NOTRACK, U_NOTRACK)):
        if flags & flag:
            user |= bit
    return user


def negate(soft):
    return 7 if soft == -8 else -soft


class Cfg:
    def __init__(self, marker, length, frame, tol=0, check=2, fly=3, raw=0):
        self.marker, self.length, self.frame = marker, length, frame
        self.tol, self.check, self.fly, self.raw = tol, check, fly, raw

    def packed(self):
        return ((self.marker << 38) | (self.length << 31) | (self.frame << 15) | (self.tol << 9)
                | (self.check << 5) | (self.fly << 1) | self.raw)

    def frame_key(self):
        return (self.marker, self.length, self.frame, self.raw)


class Model:
    """Bit-serial reference of the frame synchronizer."""

    def __init__(self, cfg, margin):
        self.cfg = cfg
        self.pend = cfg
        self.margin = margin
        self.out = []  # beats as [data, last, user]
        self.events = dict(lock=0, loss=0, slip=0, done=0, boundary=0, skip=0)
        self.restart_all()

    def restart_all(self):
        self.state = 'SEARCH'
        self.rot = 0
        self.pos = 0
        self.hits = 0
        self.misses = 0
        self.hist = []
        self.fhist = []
        self.epoch_pend = False
        self.open = False
        self.nibbles = []
        self.user = 0
        self.held = None
        self.waiting = []  # raw beats still taking the flags of later bits
        self.gap_pend = False  # a gap with no frame open, reported on the next frame
        self.skip_pend = False  # a search passed the limit, reported on the next frame found
        self.lead = False  # first search after a settle pass, which may pass the replay lead
        self.late = False  # the next bit ends a recovery window or a wide check
        self.wide = False  # a hold indication since the last marker, the next check is wide
        self.stopped = False  # the last bit was not delivered
        self.resume = 0  # position before the first bit that a rewind delivers
        self.replayed = False  # a settle pass has run since the stop
        self.recoveries = 0
        self.wide_moves = 0
        self.restart_search()
        self.restart = False

    def restart_search(self):
        self.search = 0  # delivered framed bits since the search count restarted
        self.skip_done = False

    # Output helpers
    def push(self, nibbles, last, user):
        data = 0
        for k, soft in enumerate(nibbles):
            data |= (soft & 0xF) << (4 * k)
        self.out.append([data, last, user])
        return len(self.out) - 1

    def close_open(self):
        if self.open:
            mode = U_RAW if self.cfg.raw else (self.rot << U_ROT_LSB)
            self.push(self.nibbles, 1, self.user | U_ABORT | mode)
            self.open = False
        self.nibbles = []
        self.user = 0

    def release(self, extra=0):
        index = self.held['index']
        self.out[index][2] = self.held['user'] | extra
        self.held = None

    def locked(self):
        return self.state in ('LOCK', 'FLYWHEEL')

    def break_stream(self):
        self.state = 'SEARCH'
        self.late = False
        self.hist = []
        self.fhist = []

    def step_pos(self):
        self.pos += 1
        if self.pos == self.cfg.frame:
            self.pos = 0

    def marker_user(self):
        user = 0
        for flags in self.fhist[-self.cfg.length:]:
            user |= flags
        return user

    def uncheck_missed(self):
        if self.held is not None and not self.held['checked']:
            self.held['user'] |= U_MISSED
            self.held['checked'] = True

    # Configuration
    def switch_now(self):
        self.events['done'] += 1
        self.epoch_pend = False
        keep_raw = self.cfg.raw and self.pend.raw
        if not keep_raw:
            self.restart_search()
            self.waiting = []
            self.close_open()
            self.uncheck_missed()
            if self.pend.raw and self.held is not None:
                self.release(U_ABORT)
            self.break_stream()
        self.cfg = self.pend

    def cfg_load(self):
        self.switch_now()

    # Stream stop (close request or a bit that may not be delivered)
    def stop(self, loss, settle=False):
        self.restart_search()
        self.waiting = []
        self.close_open()
        if self.held is not None:
            self.release(U_ABORT)
        if loss and self.locked():
            self.events['loss'] += 1
        # A bit without dlv still counts toward the flywheel position after a loss of lock. A
        # settle pass puts it back to the first undelivered bit, and the lead bits replayed
        # without dlv after it keep it there.
        recover = loss and (self.locked() or (self.state == 'RECOVER' and not self.late))
        self.break_stream()
        if recover:
            self.state = 'RECOVER'
            if settle or self.replayed:
                if self.stopped:
                    self.pos = self.resume
                self.replayed = True
            else:
                if not self.stopped:
                    self.resume = self.pos
                self.step_pos()
        self.stopped = True

    def close(self):
        self.stop(loss=False)
        self.lead = False
        if self.epoch_pend:
            self.switch_now()

    def drop_blocked(self):
        blocked = [self.held['index']] if self.held is not None else []
        blocked += self.waiting[:1]
        if blocked:
            del self.out[min(blocked):]

    def clear(self):
        self.drop_blocked()
        self.restart_all()

    def reset(self):
        self.drop_blocked()
        self.restart_all()
        self.cfg = self.pend

    # Correlation by the definition of the four forms
    def best_form(self):
        length = self.cfg.length
        if len(self.hist) < length:
            return None
        window = self.hist[-length:]
        sent = [(self.cfg.marker >> (length - 1 - i)) & 1 for i in range(length)]
        for form in range(4):
            dist = 0
            for i in range(length):
                flip = form == 1 or (form == 2 and i % 2 == 1) or (form == 3 and i % 2 == 0)
                dist += window[i] != (sent[i] ^ flip)
            if dist <= self.cfg.tol:
                return form
        return None

    def bit(self, soft, flags):
        epoch = bool(flags & EPOCH)
        user = flag_user(flags)
        if not flags & DLV:
            self.stop(loss=True, settle=bool(flags & SETTLE))
            self.lead = bool(flags & SETTLE)
            if epoch or self.epoch_pend:
                self.switch_now()
            return
        self.stopped = False
        self.replayed = False
        switched = False
        if epoch and not self.locked():
            self.switch_now()
            switched = True
        held_before = self.held
        check = False
        late_payload = False
        cfg = self.cfg
        self.restart = False
        framed = not cfg.raw
        count = min(self.search + 1, SEARCH_MAX)
        margin = self.margin if self.lead else 0
        over = framed and not self.skip_done and count > cfg.frame + cfg.length + margin
        if cfg.raw:
            for index in self.waiting:
                self.out[index][2] |= user
            self.nibbles.append(soft)
            self.user |= user
            self.open = True
            if len(self.nibbles) == BITS_PER_BEAT:
                if len(self.waiting) == RAW_WAIT_BEATS:
                    self.waiting.pop(0)
                self.waiting.append(self.push(self.nibbles, 0, self.user | U_RAW))
                self.nibbles = []
                self.user = 0
        elif flags & GAP:
            if self.open:
                self.push(self.nibbles, 1,
                          self.user | user | U_ABORT | (self.rot << U_ROT_LSB))
                self.open = False
            else:
                self.gap_pend = True
            self.nibbles = []
            self.user = 0
            self.uncheck_missed()
            if self.locked():
                self.events['loss'] += 1
            self.break_stream()
            self.restart = True
        else:
            self.hist.append(1 if soft < 0 else 0)
            self.hist = self.hist[-64:]
            self.fhist.append(user)
            self.fhist = self.fhist[-64:]
            notrack = bool(user & U_NOTRACK)
            if self.state == 'SEARCH':
                form = self.best_form()
                self.wide = self.wide or notrack
                if form is not None:
                    self.wide = notrack
                    self.rot = form
                    self.pos = 0
                    self.hits = 0
                    self.misses = 0
                    # The pending flags stay until the frame opens with its first payload bit.
                    self.user = self.marker_user() | (U_GAP if self.gap_pend else 0)
                    if self.skip_pend or over:
                        self.user |= U_SKIP
                    if over:
                        self.events['skip'] += 0 if self.skip_pend else 1
                        self.skip_done = True
                        self.skip_pend = True
                    if cfg.check == 0:
                        self.state = 'LOCK'
                        self.events['lock'] += 1
                    else:
                        self.state = 'CHECK'
            elif self.state == 'RECOVER':
                self.wide = self.wide or notrack
                if self.recover_bit(over):
                    self.wide = notrack
            else:
                # After a hold indication the marker is also looked for one bit either side of
                # its position, earliest first. A late end that misses is the first payload bit.
                form = self.best_form()
                wide = self.wide and self.locked()
                late = self.late
                self.late = False
                self.pos += 1
                early_hit = wide and self.pos == cfg.frame - 1 and form is not None
                on_time = self.pos == cfg.frame
                defer = wide and on_time and form is None
                if defer:
                    self.pos = 0
                    self.late = True
                late_payload = late and form is None
                if 1 <= self.pos <= cfg.frame - cfg.length and not late:
                    self.payload_bit(soft, user)
                self.wide = self.wide or notrack
                if early_hit or (on_time and not defer) or late:
                    check = True
                    self.check_marker(held_before, wide, early_hit or (late and form is not None))
                    if form is not None:
                        self.wide = notrack
                    if late_payload:
                        self.pos = 1
        if epoch and not switched:
            self.epoch_pend = True
        if self.epoch_pend and (check or self.state in ('SEARCH', 'RECOVER')):
            restart = self.pend.frame_key() != self.cfg.frame_key()
            self.events['done'] += 1
            self.epoch_pend = False
            self.cfg = self.pend
            if restart:
                self.break_stream()
                self.restart = True
        if late_payload and self.state in ('LOCK', 'FLYWHEEL'):
            self.payload_bit(soft, user)
        if framed:
            self.search = count
        if self.restart or self.cfg.raw:
            self.restart_search()
        elif framed and over and not self.skip_done and self.state in ('SEARCH', 'RECOVER'):
            self.events['skip'] += 0 if self.skip_pend else 1
            self.skip_done = True
            self.skip_pend = True
        if held_before is not None and self.held is held_before:
            held_before['user'] |= user
            held_before['lag'] += 1
            if held_before['lag'] == FLAG_LAG and held_before['checked']:
                self.release()

    def payload_bit(self, soft, user):
        payload_len = self.cfg.frame - self.cfg.length
        j = self.pos - 1
        flip = (self.rot == 1 or (self.rot == 2 and j % 2 == 1)
                or (self.rot == 3 and j % 2 == 0))
        self.nibbles.append(negate(soft) if flip else soft)
        self.user |= user
        self.open = True
        self.gap_pend = False
        self.skip_pend = False
        if self.pos == payload_len:
            index = self.push(self.nibbles, 1, 0)
            self.held = dict(index=index, user=self.user | (self.rot << U_ROT_LSB),
                             lag=0, checked=False)
            self.open = False
            self.nibbles = []
            self.user = 0
        elif len(self.nibbles) == BITS_PER_BEAT:
            self.push(self.nibbles, 0, 0)
            self.nibbles = []

    def recover_bit(self, over):
        """Look for the marker one bit either side of the flywheel position, earliest first."""
        cfg = self.cfg
        self.step_pos()
        early = self.pos == cfg.frame - 1
        on_time = self.pos == 0
        late = self.late
        self.late = False
        form = self.best_form()
        if form is not None and (early or on_time or late):
            moved = not on_time or form != self.rot
            if moved:
                self.events['slip'] += 1
            self.recoveries += 1
            self.rot = form
            self.pos = 0
            self.hits = 0
            self.misses = 0
            self.user = self.marker_user() | (U_GAP if self.gap_pend else 0)
            if moved:
                self.user |= U_SLIP
            if self.skip_pend or over:
                self.user |= U_SKIP
            if over:
                self.events['skip'] += 0 if self.skip_pend else 1
                self.skip_done = True
                self.skip_pend = True
            self.state = 'LOCK'
            self.events['lock'] += 1
            return True
        if late:
            self.state = 'SEARCH'
        elif on_time and len(self.hist) >= cfg.length:
            self.late = True
        return False

    def check_marker(self, held, wide=False, shifted=False):
        was_locked = self.locked()
        if was_locked:
            self.events['boundary'] += 1
        first_check = held is not None and not held['checked']
        if first_check:
            held['checked'] = True
        # A CHECK that fails at its first marker leaves its bits in the search count.
        self.restart = self.best_form() is not None or self.state != 'CHECK' or self.hits != 0
        if self.restart:
            self.lead = False
        self.user = self.marker_user()
        form = self.best_form()
        if form is not None:
            if form != self.rot or shifted:
                self.events['slip'] += 1
                if first_check:
                    held['user'] |= U_SLIP
                if wide:
                    self.user |= U_SLIP
                    self.wide_moves += 1
            self.rot = form
            self.misses = 0
            if self.state == 'CHECK':
                if self.hits + 1 >= self.cfg.check:
                    self.state = 'LOCK'
                    self.events['lock'] += 1
                else:
                    self.hits += 1
            else:
                self.state = 'LOCK'
        else:
            if first_check:
                held['user'] |= U_MISSED
            if self.state == 'CHECK':
                self.state = 'SEARCH'
            elif self.misses + 1 >= self.cfg.fly:
                self.state = 'RECOVER'
                self.events['loss'] += 1
            else:
                self.state = 'FLYWHEEL'
                self.misses += 1
            if self.state in ('SEARCH', 'RECOVER') and first_check:
                held['user'] |= U_ABORT
            # A frame that a false marker started hands its SKIP back to the search.
            if not self.restart and first_check and held['user'] & U_SKIP:
                held['user'] &= ~U_SKIP
                self.skip_pend = True
        self.pos = 0


class Stream:
    """Transmitted bits with channel effects, written out as test operations."""

    def __init__(self, rng):
        self.rng = rng
        self.ops = []
        self.rotation = 0  # 0 none, 1 all, 2 odd absolute index, 3 even absolute index
        self.index = 0
        self.burst = 0

    def spacing(self):
        if self.burst > 0:
            self.burst -= 1
            return 0
        if self.rng.random() < 0.01:
            self.burst = int(self.rng.integers(16, 120))
        return int(self.rng.integers(2, 7))

    def send(self, hard, flags=DLV, marker=False):
        # Soft 0 stays 0 under rotation, so marker bits never use it.
        low = 1 if marker else 0
        mag = int(self.rng.integers(1, 9)) if hard else int(self.rng.integers(low, 8))
        soft = -mag if hard else mag
        flip = (self.rotation == 1 or (self.rotation == 2 and self.index % 2 == 1)
                or (self.rotation == 3 and self.index % 2 == 0))
        if flip:
            soft = negate(soft)
        self.index += 1
        self.ops.append(('B', ((soft & 0xF) << 16) | flags, self.spacing()))

    def noise(self, count, flags=DLV):
        for _ in range(count):
            self.send(int(self.rng.integers(0, 2)), flags)

    def frame(self, cfg, marker_errors=(), flags_at=None, rot_at=None, no_dlv=(), lost=(),
              marker_flags=None):
        """Marker then random payload.

        flags_at and rot_at map a payload bit to extra flags or a new rotation, and marker_flags
        maps a marker bit to extra flags. Payload bits in no_dlv are sent without dlv, and bits in
        lost are never sent.
        """
        for i in range(cfg.length):
            hard = (cfg.marker >> (cfg.length - 1 - i)) & 1
            flags = DLV | (marker_flags.get(i, 0) if marker_flags else 0)
            self.send(hard ^ (1 if i in marker_errors else 0), flags, marker=True)
        for j in range(cfg.frame - cfg.length):
            if rot_at and j in rot_at:
                self.rotation = rot_at[j]
            hard = int(self.rng.integers(0, 2))
            if j in lost:
                self.index += 1
                continue
            flags = 0 if j in no_dlv else DLV
            flags |= flags_at.get(j, 0) if flags_at else 0
            self.send(hard, flags)

    def rewind_frame(self, cfg, stop, live, settle, target, lead=0):
        """Frame whose delivery stops at payload bit stop and resumes after a rewind.

        The live pass reads on without dlv up to payload bit live. A settle pass of settle bits
        then replays from bit target, the delivery pass replays lead bits before target without
        dlv, and delivery resumes at target. The slip mark is set after the frame aborted by the
        stop.
        """
        payload = [int(self.rng.integers(0, 2)) for _ in range(cfg.frame - cfg.length)]
        for i in range(cfg.length):
            self.send((cfg.marker >> (cfg.length - 1 - i)) & 1, marker=True)
        base = self.index
        for j in range(stop):
            self.send(payload[j])
        for j in range(stop, live):
            self.send(payload[j], 0)
        self.index = base + target
        for j in range(settle):
            self.send(payload[target + j], SETTLE)
        self.control('S', None)
        self.index = base + target - lead
        for j in range(target - lead, target):
            self.send(payload[j], 0)
        for j in range(target, len(payload)):
            self.send(payload[j])

    def control(self, op, value=0):
        self.ops.append((op, value, 0))


def build(rng):
    cfg1 = Cfg(0x1ACFFC1D, 32, 32 + 512, tol=2, check=2, fly=3)
    cfg2 = Cfg(0x0123456789ABCDEF, 64, 64 + 640, tol=4, check=1, fly=2)
    cfg3 = Cfg(0x1ACFFC1D, 32, 32 + 512, raw=1)
    cfg4 = Cfg(0xF0E1, 16, 16 + 256, tol=0, check=0, fly=1)
    s = Stream(rng)

    s.control('P', cfg1.packed())
    s.control('M', SKIP_MARGIN)
    s.control('R')
    s.noise(100)

    # Lock, then rotation all-inverted from frame 4 and alternate from the middle of frame 6
    # Markers of frames 2 and 5 sit exactly at the tolerance.
    for k in range(12):
        rot_at = {300: 2} if k == 6 else None
        errors = (3, 17) if k in (2, 5) else ()
        if k == 4:
            s.rotation = 1
        s.frame(cfg1, rot_at=rot_at, marker_errors=errors)

    # Tolerance and flywheel: two errors hit, three errors miss
    s.frame(cfg1, marker_errors=(0, 9))
    s.frame(cfg1, marker_errors=(1, 5, 30))
    s.frame(cfg1)

    # Flags inside a frame, late flags inside and outside the lag window
    s.frame(cfg1, flags_at={17: LOWQ})
    s.frame(cfg1)
    s.frame(cfg1)
    s.frame(cfg1, flags_at={199 - cfg1.length: PARITY})
    s.frame(cfg1, flags_at={299 - cfg1.length: EXCURSION, 400: OVR | NOTRACK})
    s.frame(cfg1, flags_at={255 - cfg1.length: LOWQ})
    s.frame(cfg1, flags_at={256 - cfg1.length: OVR})

    # Slip pair inside one frame, flagged by arm parity
    s.frame(cfg1, rot_at={100: 3, 300: 2}, flags_at={100: PARITY, 300: PARITY})
    s.frame(cfg1)

    # Flags on marker bits reach the frame the marker ends and the frame it starts. A flag on the
    # last payload bit before a marker stays with the frame before it.
    s.frame(cfg1, marker_flags={0: LOWQ})
    s.frame(cfg1, marker_flags={31: NOTRACK})
    s.frame(cfg1, marker_flags={5: PARITY, 6: OVR}, marker_errors=(9,))
    s.frame(cfg1, flags_at={cfg1.frame - cfg1.length - 1: EXCURSION})
    s.frame(cfg1)
    s.frame(cfg1, marker_flags={0: LOWQ}, marker_errors=range(0, 32, 3))
    s.frame(cfg1)

    # Three missed markers end the lock
    s.frame(cfg1, marker_errors=range(0, 32, 3))
    s.frame(cfg1, marker_errors=range(1, 32, 3))
    s.frame(cfg1, marker_errors=range(2, 32, 3))
    for _ in range(4):
        s.frame(cfg1)

    # Deliverable drops in the middle of a frame
    s.frame(cfg1, no_dlv=range(150, 170))
    for _ in range(4):
        s.frame(cfg1)

    # A marker split by a deliverable drop must not be found
    s.send((cfg1.marker >> (cfg1.length - 1)) & 1, marker=True)
    s.noise(5, 0)
    s.frame(Cfg(cfg1.marker & ((1 << 31) - 1), 31, 31 + 512))
    for _ in range(3):
        s.frame(cfg1)

    # Epoch while locked with the same framing, switched at the boundary without a restart
    cfg1b = Cfg(cfg1.marker, 32, 32 + 512, tol=3, check=2, fly=3)
    s.control('P', cfg1b.packed())
    s.frame(cfg1, flags_at={10: EPOCH})
    s.frame(cfg1)

    # Gap in the middle of a frame, samples lost before it, with an epoch still pending
    cfg1c = Cfg(0x35E7A2C9, 32, 32 + 512, tol=2, check=2, fly=3)
    s.control('P', cfg1c.packed())
    s.frame(cfg1, lost=range(150, 200), flags_at={100: EPOCH, 200: GAP, 201: GAP})
    for _ in range(4):
        s.frame(cfg1c)

    # Epoch while locked with a new marker, switched at the next boundary
    s.control('P', cfg2.packed())
    s.frame(cfg1c, flags_at={60: EPOCH})
    s.frame(cfg1c)
    s.noise(76)
    s.noise(1, DLV | LOWQ)
    for errors in ((), (), (0, 1, 2, 63), (5, 6, 7, 8, 9), ()):
        s.frame(cfg2, marker_errors=errors)
    s.frame(cfg2, marker_flags={0: EXCURSION})
    s.frame(cfg2, marker_flags={63: OVR})
    s.frame(cfg2)

    # Close request in the middle of a frame
    s.frame(cfg2)
    for i in range(cfg2.length):
        s.send((cfg2.marker >> (cfg2.length - 1 - i)) & 1, marker=True)
    s.noise(333)
    s.control('C')

    # Epoch in check, not locked, aborts the open frame
    cfg2b = Cfg(cfg2.marker, 64, 64 + 640, tol=4, check=3, fly=2)
    s.control('P', cfg2b.packed())
    s.frame(cfg2, flags_at={100: EPOCH})

    # Epoch in check right after a frame ends, to raw mode
    s.control('P', cfg3.packed())
    s.frame(cfg2)
    s.noise(1, DLV | EPOCH)
    s.noise(13)
    s.noise(40, DLV | LOWQ)
    s.noise(21)
    s.noise(5, DLV | OVR | GAP)
    s.noise(300)
    s.noise(6, 0)
    s.noise(91)

    # Raw beats take the flags of the 256 bits after them. The flag on bit 96 + 256 reaches the beat
    # that ends with bit 96 and not the one before it. A close delivers the waiting beats first.
    s.noise(5)
    s.noise(255)
    s.noise(1, DLV | PARITY)
    s.noise(40)
    s.noise(1, DLV | EXCURSION)
    s.noise(100)
    s.noise(3, DLV | NOTRACK)
    s.noise(20)
    s.control('C')
    s.noise(200)

    # Epoch in raw mode to a 16-bit marker with the shortest payload
    s.control('P', cfg4.packed())
    s.noise(9)
    s.noise(1, DLV | EPOCH)
    s.rotation = 3
    for k in range(8):
        marker_flags = {0: NOTRACK} if k == 0 else {15: OVR} if k == 5 else None
        s.frame(cfg4, flags_at={255: LOWQ} if k == 3 else None, marker_flags=marker_flags)
    s.control('C')

    # Load at once, reset and clear in mid traffic
    s.control('P', cfg1.packed())
    s.control('L')
    s.rotation = 0
    s.noise(40)
    for _ in range(4):
        s.frame(cfg1)
    s.frame(cfg1)  # reset falls inside the next frame
    for i in range(cfg1.length):
        s.send((cfg1.marker >> (cfg1.length - 1 - i)) & 1, marker=True)
    s.noise(123)
    s.control('R')
    s.noise(50)
    for _ in range(4):
        s.frame(cfg1)
    s.noise(200)
    s.control('K')
    for _ in range(3):
        s.frame(cfg1)

    # Searches against the limit of frame_len + margin bits before a marker start, each after a
    # settle pass. The first marker starts exactly at the limit and raises nothing, the second
    # one bit past it.
    limit = cfg1.frame + SKIP_MARGIN
    s.control('Q', (0, 0))
    s.noise(3, SETTLE)
    s.noise(limit)
    for _ in range(4):
        s.frame(cfg1)
    s.control('Q', (0, 0))
    s.noise(3, SETTLE)
    s.noise(limit + 1)
    for _ in range(4):
        s.frame(cfg1)
    s.control('Q', (1, 1))

    # A missed first marker after delivery starts
    s.noise(3, 0)
    s.noise(200)
    s.frame(cfg1, marker_errors=range(0, 32, 3))
    for _ in range(4):
        s.frame(cfg1)
    s.control('Q', (1, 1))

    # A marker missed after the loss of lock. The frame before the loss carries ABORT for the
    # frame after it, and the next one lost is reported by SKIP.
    for k in range(5):
        s.frame(cfg1, marker_errors=range(k % 3, 32, 3) if k < 4 else ())
    for _ in range(3):
        s.frame(cfg1)
    s.control('Q', (1, 1))

    # A CHECK that fails at its first marker keeps its bits in the count, so the frame after it
    # is reported.
    s.noise(3, 0)
    s.noise(50)
    s.frame(cfg1)
    s.frame(cfg1, marker_errors=range(0, 32, 3))
    for _ in range(4):
        s.frame(cfg1)
    s.control('Q', (1, 1))

    # SKIP is kept across a stop of delivery and goes on the next frame found
    s.noise(3, 0)
    s.noise(limit + cfg1.length + 200)
    s.noise(20, 0)
    s.noise(70)
    for _ in range(4):
        s.frame(cfg1)
    s.control('Q', (1, 1))

    # A second search past the limit while a SKIP is pending adds no count
    for _ in range(2):
        s.noise(3, 0)
        s.noise(limit + cfg1.length + 10)
    s.noise(3, 0)
    for _ in range(4):
        s.frame(cfg1)
    s.control('Q', (1, 1))
    s.noise(3, 0)
    s.noise(limit + cfg1.length + 10)
    s.noise(3, 0)
    s.noise(limit + 1)
    for _ in range(4):
        s.frame(cfg1)
    s.control('Q', (1, 1))

    # A pending SKIP is dropped by a close and a clear
    s.noise(3, 0)
    s.noise(limit + cfg1.length + 50)
    s.control('C')
    s.noise(30)
    for _ in range(4):
        s.frame(cfg1)
    s.control('Q', (1, 0))
    s.control('M', 2 * SKIP_MARGIN)
    s.noise(3, SETTLE)
    s.noise(limit + SKIP_MARGIN)
    for _ in range(3):
        s.frame(cfg1)
    s.control('Q', (0, 0))
    s.control('M', SKIP_MARGIN)

    # Lost replay head: a settle pass, then gap on the first delivered bits. The first frame found
    # carries GAP wherever its marker falls, within the search limit of the gap or past it, and
    # when the gap cuts its marker.
    for lead, gap_bits, marker_gap in ((0, 1, ()), (0, 4, ()), (297, 3, ()), (limit, 2, ()),
                                       (limit + 41, 2, ()), (0, 1, (0, 1, 2)), (9, 1, (30, 31))):
        s.frame(cfg1)
        s.control('G', 0)
        s.noise(60, SETTLE)
        s.noise(gap_bits, DLV | GAP)
        s.noise(lead)
        s.frame(cfg1, marker_flags={i: GAP for i in marker_gap})
        for _ in range(3):
            s.frame(cfg1)
        s.control('G', 1)
    s.control('Q', (1, 1))

    # Recovery at the flywheel position after three missed markers: a bit inserted, a bit
    # dropped, a 90 degree rotation, no change, and a shift of five bits that leaves it to the
    # search. Each case checks slips, recoveries and SLIP on the first frame after the loss.
    s.rotation = 0
    for insert, drop, rot_at, expect in ((1, (), None, (1, 1, True)), (0, (511,), None, (1, 1, True)),
                                         (0, (), {100: 2}, (1, 1, True)), (0, (), None, (0, 1, False)),
                                         (5, (), None, (0, 0, False))):
        for _ in range(3):
            s.frame(cfg1)
        for k in range(2):
            s.frame(cfg1, marker_errors=range(k, 32, 3))
        s.frame(cfg1, marker_errors=range(2, 32, 3), lost=drop, rot_at=rot_at)
        s.control('S', None)
        s.noise(insert)
        for _ in range(4):
            s.frame(cfg1)
        s.control('S', expect)
        s.rotation = 0
        s.frame(cfg1)

    # A stop of delivery while locked keeps the flywheel position. The marker after the first
    # stop is whole and is found there. The second stop cuts the marker, so that position is
    # passed and the next one is found.
    for _ in range(3):
        s.frame(cfg1)
    s.frame(cfg1, no_dlv=range(300, 512))
    s.control('S', None)
    for _ in range(3):
        s.frame(cfg1)
    s.control('S', (0, 1, False))
    s.frame(cfg1, no_dlv=range(300, 512))
    s.control('S', None)
    for i in range(cfg1.length):
        s.send((cfg1.marker >> (cfg1.length - 1 - i)) & 1, DLV if i >= 20 else 0, marker=True)
    s.noise(cfg1.frame - cfg1.length)
    for _ in range(3):
        s.frame(cfg1)
    s.control('S', (0, 1, False))
    s.control('Q', (0, 0))

    # A settle pass puts the position back to the first undelivered bit. Delivery from there
    # finds the next marker on time, also after 7 lead bits replayed without dlv, and from one
    # bit later finds it one bit early, a slip. Delivery that resumes 50 or 200 bits past the
    # stop, from a mark set after it, misses the position, and the search that follows has lost
    # the frame after the stop. The ABORT of the stopped frame reports it, and SKIP as well where
    # the search count passes its limit.
    for live, target, lead, expect, skips in ((420, 300, 0, (0, 1, False), 0),
                                              (420, 300, 7, (0, 1, False), 0),
                                              (420, 301, 0, (1, 1, True), 0),
                                              (420, 350, 0, (0, 0, False), 1)):
        for _ in range(3):
            s.frame(cfg1)
        s.rewind_frame(cfg1, 300, live, 30, target, lead)
        for _ in range(4):
            s.frame(cfg1)
        s.control('S', expect)
        s.control('Q', (skips, skips))
    s.control('S', None)
    s.frame(cfg1, no_dlv=range(300, 500), flags_at={j: SETTLE for j in range(488, 500)})
    for _ in range(4):
        s.frame(cfg1)
    s.control('S', (0, 0, False))
    s.control('Q', (0, 0))

    # After a hold indication (NOTRACK) while locked, the next marker is looked for one bit
    # either side of its position in every form. A dropped bit, a repeated bit and a rotation
    # inside the hold are found there at once without a loss, and SLIP goes on the frame
    # before the marker and the frame after it. A clean hold raises nothing, a marker missed
    # after the hold keeps the window open for the next one, and a shift of three bits runs
    # the flywheel out into the search.
    hold = {j: NOTRACK for j in range(200, 320)}
    for drop, insert, rot_at, errors, expect in (
            ((250,), 0, None, (), (1, 0, True, True)),
            ((), 1, None, (), (1, 0, True, True)),
            ((), 0, {250: 2}, (), (1, 0, True, True)),
            ((), 0, None, (), (0, 0, False, False)),
            ((250,), 0, None, range(0, 32, 3), (1, 0, False, True)),
            ((), 1, None, range(1, 32, 3), (1, 0, False, True)),
            ((), 3, None, (), (0, 1, False, False))):
        for _ in range(3):
            s.frame(cfg1)
        s.control('H', None)
        s.frame(cfg1, flags_at=hold, lost=drop, rot_at=rot_at)
        s.noise(insert)
        s.frame(cfg1, marker_errors=errors)
        for _ in range(4):
            s.frame(cfg1)
        s.control('H', expect)
        s.rotation = 0
        s.frame(cfg1)

    # Shortest frame with the longest marker and a margin longer than the payload. The first
    # search after a settle pass takes the margin, so its noise lead raises nothing. After a
    # loss of lock the flywheel position and the next marker are both missed, and the frame
    # found after them carries SKIP for the second frame lost.
    cfg5 = Cfg(0x0123456789ABCDEF, 64, 64 + 256, tol=4, check=1, fly=1)
    s.control('P', cfg5.packed())
    s.control('L')
    s.control('M', 260)
    s.noise(3, SETTLE)
    s.noise(cfg5.frame + 250)
    for _ in range(4):
        s.frame(cfg5)
    s.control('Q', (0, 0))
    for _ in range(2):
        s.frame(cfg5, marker_errors=range(0, 64, 5))
    for _ in range(4):
        s.frame(cfg5)
    s.control('Q', (1, 1))
    s.control('M', SKIP_MARGIN)
    s.control('P', cfg1.packed())
    s.control('L')
    s.noise(40)
    for _ in range(3):
        s.frame(cfg1)

    # Random soak on one framing: marker errors, rotations, flags, drops, gaps and switches
    cfg1d = Cfg(cfg1.marker, 32, 32 + 512, tol=1, check=0, fly=1)
    choices = (cfg1, cfg1b, cfg1d, cfg3)
    fault_flags = (LOWQ, PARITY, OVR, EXCURSION, NOTRACK)
    payload = cfg1.frame - cfg1.length
    for _ in range(120):
        errors = rng.choice(32, size=int(rng.choice([0, 0, 0, 0, 0, 1, 2, 3, 5])), replace=False)
        rot_at = None
        if rng.random() < 0.15:
            rot_at = {int(rng.integers(0, payload)): int(rng.integers(0, 4))}
        flags_at = {}
        for _ in range(int(rng.integers(0, 3))):
            flags_at[int(rng.integers(0, payload))] = int(rng.choice(fault_flags))
        no_dlv = ()
        if rng.random() < 0.04:
            start = int(rng.integers(0, payload - 10))
            no_dlv = range(start, start + int(rng.integers(1, 10)))
        lost = ()
        if rng.random() < 0.04:
            start = int(rng.integers(0, payload - 40))
            lost = range(start, start + 30)
            flags_at[start + 30] = GAP
        if rng.random() < 0.08:
            s.control('P', choices[int(rng.integers(0, len(choices)))].packed())
            flags_at[int(rng.integers(0, payload))] = EPOCH
        s.frame(cfg1, marker_errors=set(int(e) for e in errors), rot_at=rot_at,
                flags_at=flags_at, no_dlv=no_dlv, lost=lost)
    s.noise(100)
    s.control('C')
    s.control('E')
    return s.ops


def run_model(ops):
    model = None
    pending = None
    margin = 0
    skips = 0
    skip_frames = 0
    gap_from = 0
    marks = (0, 0, 0)
    hold_marks = (0, 0, 0)
    for op, value, _ in ops:
        if op == 'M':
            margin = value
            if model is not None:
                model.margin = value
        elif op == 'Q':
            # Directed SKIP counts since the last mark, as the search rule gives them
            got = model.events['skip'] - skips
            got_frames = sum(1 for _, last, user in model.out if last and user & U_SKIP) - skip_frames
            if (got, got_frames) != value:
                sys.exit(f'gen: {got} SKIP events and {got_frames} SKIP frames where {value} belong')
            skips += got
            skip_frames += got_frames
        elif op == 'S':
            # Slips, recoveries and SLIP on the first frame closed since the mark
            if value is None:
                marks = (model.events['slip'], model.recoveries, len(model.out))
            else:
                closing = [user for _, last, user in model.out[marks[2]:] if last]
                got = (model.events['slip'] - marks[0], model.recoveries - marks[1],
                       bool(closing and closing[0] & U_SLIP))
                if got != value:
                    sys.exit(f'gen: slips, recoveries and SLIP {got} where {value} belong')
        elif op == 'H':
            # Slips, losses and SLIP on the first two frames closed since the mark
            if value is None:
                hold_marks = (model.events['slip'], model.events['loss'], len(model.out))
            else:
                closing = [user for _, last, user in model.out[hold_marks[2]:] if last]
                got = (model.events['slip'] - hold_marks[0], model.events['loss'] - hold_marks[1],
                       bool(closing[0] & U_SLIP), bool(closing[1] & U_SLIP))
                if got != value:
                    sys.exit(f'gen: slips, losses and SLIP {got} after a hold where {value} belong')
        elif op == 'G':
            # The first frame closed after the lost head must carry GAP
            if value == 0:
                gap_from = len(model.out)
            else:
                closing = [user for _, last, user in model.out[gap_from:] if last]
                if not closing or not closing[0] & U_GAP:
                    sys.exit('gen: the first frame after a lost head has no GAP')
        elif op == 'P':
            fields = Cfg(value >> 38, (value >> 31) & 0x7F, (value >> 15) & 0xFFFF,
                         (value >> 9) & 0x3F, (value >> 5) & 0xF, (value >> 1) & 0xF, value & 1)
            pending = fields
            if model is not None:
                model.pend = fields
        elif op == 'R':
            if model is None:
                model = Model(pending, margin)
            else:
                model.reset()
        elif op == 'L':
            model.cfg_load()
        elif op == 'C':
            model.close()
            model.clear()
        elif op == 'K':
            model.clear()
        elif op == 'B':
            soft = (value >> 16) & 0xF
            soft = soft - 16 if soft >= 8 else soft
            model.bit(soft, value & 0x1FFF)
    return model


def main():
    folder = sys.argv[1] if len(sys.argv) > 1 else '.'
    os.makedirs(folder, exist_ok=True)
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 20261220
    rng = np.random.default_rng(seed)
    ops = build(rng)
    model = run_model(ops)

    with open(os.path.join(folder, 'stim.txt'), 'w') as f:
        for op, value, spacing in ops:
            if op not in ('Q', 'G', 'S', 'H'):
                f.write(f'{op} {value:x} {spacing:x}\n')
    with open(os.path.join(folder, 'expect.txt'), 'w') as f:
        for data, last, user in model.out:
            f.write(f'{data:08x} {last:x} {user:04x}\n')
    good = sum(1 for _, last, user in model.out
               if last and not user & U_RAW and not user & FAULT_MASK)
    flagged = sum(1 for _, last, user in model.out
                  if last and not user & U_RAW and user & FAULT_MASK)
    ev = model.events
    with open(os.path.join(folder, 'events.txt'), 'w') as f:
        f.write(f"{len(model.out):x} {ev['lock']:x} {ev['loss']:x} {ev['slip']:x} {ev['done']:x} "
                f"{ev['boundary']:x} {good:x} {flagged:x} {ev['skip']:x}\n")
    frames = sum(1 for b in model.out if b[1])
    print(f'gen: {len(ops)} ops, {len(model.out)} beats, {frames} closing beats, '
          f'good {good}, flagged {flagged}, events {ev}')


if __name__ == '__main__':
    main()
