from dataclasses import dataclass, replace

ENTRIES = 1024
HALVES = 2
TABLE_FRAC = 14
GAIN_FRAC = 12
TABLE_W = 32
COUNT_MASK = 0xFFFF
TAIL_FRAMES = 8
FRAME_CLOCKS = 4
CLEAR_FRAMES = 683
CLEAR_CLOCKS = CLEAR_FRAMES * FRAME_CLOCKS
WINDOW_WAITS = 6

# Clocks of loop frame m, as offsets from 4m
FRAME_START = 16  # first clock of pulse frame f of loop frame m
ERROR_CLOCK = 20
CLAMP_CLOCK = 28
VALUE_FIRST = 23  # frame m's value shows in clocks 4m + 23 to 4m + 26

# The clear writes at most three words per frame, so busy lasts far longer
# than this. Stimulus keeps to the first clocks of a clear or to after its
# latest end, and the clocks between are left to the clear.
BUSY_SURE = 64

# FF_CAUSE bits
CAUSE_TRIP = 1 << 0
CAUSE_MODE = 1 << 1
CAUSE_HOLD = 1 << 2
CAUSE_ERR_LIMIT = 1 << 3
CAUSE_CLEAR = 1 << 4
CAUSE_DISABLE = 1 << 5
CAUSE_RATIO = 1 << 6
CAUSE_PULSE = 1 << 7
STOPPING = CAUSE_TRIP | CAUSE_MODE | CAUSE_CLEAR | CAUSE_DISABLE | CAUSE_PULSE

# FF_STATE.state
IDLE, DELAY, PLAY, OBSERVE, TAIL = range(5)
STATE_NAMES = ["idle", "delay", "play", "observation", "tail"]

# ff_events_t bits
EVENT_LEARNED, EVENT_DROPPED, EVENT_REFUSED = range(3)
EVENT_NAMES = ["learned", "dropped", "refused"]

# ff_clamp_t bits
CLAMP_I_HIGH = 1 << 0
CLAMP_I_LOW = 1 << 1
CLAMP_Q_HIGH = 1 << 2
CLAMP_Q_LOW = 1 << 3


class ScenarioError(Exception):
    """Stimulus whose outcome the specification leaves open."""


@dataclass(frozen=True)
class Bank:
    enable: int = 0
    learn: int = 0
    smooth: int = 0
    entry_log2: int = 0
    length: int = 1
    delay: int = 0
    advance: int = 0
    gain_re: int = 0
    gain_im: int = 0
    leak: int = 0
    limit: int = 0x1FFFF
    err_limit: int = 0

    def but(self, **fields):
        return replace(self, **fields)

    @property
    def frames_per_entry(self):
        return 1 << self.entry_log2


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# LEARNING LAW

def entry_average(errors):
    count = len(errors)
    return (sum(e[0] for e in errors) // count, sum(e[1] for e in errors) // count)


def entry_error(averages, c, smooth):
    if not smooth:
        return averages[c]
    before = averages[c - 1] if c > 0 else averages[0]
    after = averages[c + 1]
    return tuple((before[i] + 2 * averages[c][i] + after[i]) // 4 for i in range(2))


def leak_of(value, leak):
    if leak == 0:
        return 0
    away = 1 if value < 0 else 0
    return (value + (1 << (leak - 1)) - away) >> leak


def error_over_limit(error, err_limit):
    return err_limit != 0 and (abs(error[0]) > err_limit or abs(error[1]) > err_limit)


def update_entry(entry, error, bank, clamped):
    """New entry from the active one, the entry's error g_c and its clamp flags."""
    gain_re, gain_im = bank.gain_re, bank.gain_im
    increments = (4 * (gain_re * error[0] - gain_im * error[1]),
                  4 * (gain_re * error[1] + gain_im * error[0]))
    highs = (clamped & CLAMP_I_HIGH, clamped & CLAMP_Q_HIGH)
    lows = (clamped & CLAMP_I_LOW, clamped & CLAMP_Q_LOW)
    bound = bank.limit << TABLE_FRAC
    result = []
    for value, increment, high, low in zip(entry, increments, highs, lows):
        x = value - leak_of(value, bank.leak) + increment
        if (high and x > value) or (low and x < value):
            x = value
        result.append(min(max(x, -bound), bound))
    return tuple(result)


def learn(table, errors, clamps, bank):
    """Learn one pulse.

    table holds the active half's entries, errors the loop error of every
    frame from entry 0 to entry L + A in order, and clamps the OR of the clamp
    flags over the frames of each played entry. Returns the new entries 0 to
    L - 1 (None where the active entry is unknown) and the first c whose error
    is above FF_ERR_LIMIT, or None.
    """
    n = bank.frames_per_entry
    averages = [entry_average(errors[j * n:(j + 1) * n])
                for j in range(bank.length + bank.advance + 1)]
    entries = []
    over = None
    for k in range(bank.length):
        c = k + bank.advance
        error = entry_error(averages, c, bank.smooth)
        if over is None and error_over_limit(error, bank.err_limit):
            over = c
        entries.append(None if table[k] is None else update_entry(table[k], error, bank, clamps[k]))
    return entries, over


# PULSE TIMING

def first_frame(trigger_clock):
    """Loop frame m0 of pulse frame 0: 4 m0 + 19 is the first phase-3 clock at or after t."""
    return (trigger_clock - FRAME_START) // FRAME_CLOCKS


def pulse_frames(bank):
    n = bank.frames_per_entry
    return bank.delay + (bank.length + bank.advance + 1) * n + TAIL_FRAMES


def phase_of(bank, f):
    n = bank.frames_per_entry
    play_end = bank.delay + bank.length * n
    if f < bank.delay:
        return DELAY
    if f < play_end:
        return PLAY
    if f < play_end + (bank.advance + 1) * n:
        return OBSERVE
    return TAIL


def rf_pulse_end(trigger_clock, delay, duration):
    """Clock E of an RF pulse taken in the same clock, ending after duration frames of segments.

    The trigger frame ends in clock b = 4 m0 + 19, segment 0 starts in clock
    b + 4 delay + 5 and the last segment ends 4 duration clocks later.
    """
    last_of_trigger_frame = FRAME_CLOCKS * first_frame(trigger_clock) + FRAME_START + 3
    return last_of_trigger_frame + FRAME_CLOCKS * (delay + duration) + 4


def fits_rf_pulse(bank, delay, duration):
    """A feedforward pulse that ends before the last frame of its RF pulse."""
    return pulse_frames(bank) <= delay + duration + 1


class Pulse:
    def __init__(self, clock, bank, table):
        self.start = clock
        self.bank = bank
        self.m0 = first_frame(clock)
        self.frames = pulse_frames(bank)
        self.end = FRAME_CLOCKS * (self.m0 + self.frames) + FRAME_START - 1
        self.stop = None
        self.table = list(table)
        n = bank.frames_per_entry
        self.error_frames = (bank.length + bank.advance + 1) * n
        self.errors = []
        self.clamps = [0] * bank.length
        self.averages = []
        self.over_limit = False

    def frame(self, clock):
        return (clock - FRAME_START) // FRAME_CLOCKS - self.m0

    def running(self, clock):
        return self.start < clock <= self.end and (self.stop is None or clock <= self.stop)

    def state(self, clock):
        return phase_of(self.bank, self.frame(clock)) if self.running(clock) else IDLE

    def value(self, m):
        """Table value of loop frame m, or zero outside play."""
        f = m - self.m0 - self.bank.delay
        if 0 <= f < self.bank.length * self.bank.frames_per_entry:
            return self.table[f >> self.bank.entry_log2]
        return (0, 0)

    def take_error(self, m, error):
        """Keep e(m) and return the first error above the limit that it completes."""
        if len(self.errors) >= self.error_frames or m - self.m0 - self.bank.delay != len(self.errors):
            return None
        self.errors.append(error)
        n = self.bank.frames_per_entry
        if len(self.errors) % n:
            return None
        self.averages.append(entry_average(self.errors[-n:]))
        j = len(self.averages) - 1
        c = j - 1 if self.bank.smooth else j
        if self.bank.advance <= c < self.bank.advance + self.bank.length:
            error = entry_error(self.averages, c, self.bank.smooth)
            if error_over_limit(error, self.bank.err_limit):
                return c
        return None

    def take_clamp(self, m, flags):
        f = m - self.m0 - self.bank.delay
        if 0 <= f < self.bank.length * self.bank.frames_per_entry:
            self.clamps[f >> self.bank.entry_log2] |= flags

    def learned(self):
        entries, _ = learn(self.table, self.errors, self.clamps, self.bank)
        return entries


@dataclass
class Inputs:
    trigger: int = 0
    bank: Bank = Bank()
    iq_mode: int = 1
    mode_change: int = 0
    ratio_change: int = 0
    pulsed: int = 0  # pulsed operation, level
    pulse_accept: int = 0  # the sequencer accepts the trigger
    pulse_end: int = 0  # the RF pulse ends or stops
    trip: int = 0
    hold: int = 0
    clear: int = 0
    error: tuple = None  # e(m) with its valid strobe
    clamp: int = None  # flags with their valid strobe
    access: tuple = None  # (write, entry, q_word, wdata) with req


@dataclass
class Outputs:
    value: tuple  # None where the table entry is unknown
    status: tuple  # state, active_half, pending, busy, pulses, learned, cause
    events: list  # (kind, first clock, last clock)
    results: list  # ("read", v0, v1, group) or ("write", refused) for this clock
    cause_windows: list  # (bits, first clock, last clock) in which the bits may rise
    busy_window: tuple = None  # (first busy clock, first clock it may fall, first clock it is low)
    stop: int = 0  # causes that stop the running pulse at the end of this clock


class Channel:
    """Feedforward of one channel, clock by clock, as the specification states it.

    Clock numbers count from the release of reset. Outputs of a clock are the
    registers after the edge before it, and events of a clock are those of its
    inputs.
    """

    def __init__(self):
        self.groups = 0
        self.reset()

    def reset(self):
        self.clock = 0
        self.table = [[(0, 0)] * ENTRIES for _ in range(HALVES)]
        self.active = 0
        self.pending = False
        self.pulses = 0
        self.learned = 0
        self.cause = 0
        self.busy_from = 0
        self.pulse = None
        self.window_open = False
        self.window_end = None  # last clock of the cause window, None until the next accept
        self.err_first = None  # (first, last) clocks in which a first error-limit cause may be seen
        self.latch = None  # (entry, q0, q1, group)
        self.held_i = 0
        self.write_until = -1
        self.refused_write_until = -1
        self.previous_enable = 0
        self.reads = []
        self.swaps = []

    # OUTPUT REGISTERS

    def busy(self, clock):
        """True, False, or None where the clear may or may not be over."""
        if self.busy_from is None or clock < self.busy_from:
            return False
        elapsed = clock - self.busy_from
        if elapsed < BUSY_SURE:
            return True
        if elapsed >= CLEAR_CLOCKS:
            return False
        return None

    def value(self, clock):
        p = self.pulse
        if p is None or clock < VALUE_FIRST or (p.stop is not None and clock > p.stop):
            return (0, 0)
        return p.value((clock - VALUE_FIRST) // FRAME_CLOCKS)

    def status(self, clock):
        state = self.pulse.state(clock) if self.pulse else IDLE
        busy = self.busy(clock)
        return (state, self.active, int(self.pending), int(busy is not False), self.pulses,
                self.learned, self.cause)

    def running(self, clock):
        return self.pulse is not None and self.pulse.running(clock)

    # ONE CLOCK

    def step(self, inputs):
        c = self.clock
        out = Outputs(value=self.value(c), status=self.status(c), events=[], results=[],
                      cause_windows=[])
        busy = self.busy(c)
        if c == 0 and self.busy_from == 0:
            out.busy_window = (0, BUSY_SURE, CLEAR_CLOCKS)
        if busy is False and self.busy_from is not None and c >= self.busy_from + CLEAR_CLOCKS:
            self.busy_from = None
        running = self.running(c)

        # causes seen in this clock
        clear = False
        if inputs.clear:
            if busy is None:
                raise ScenarioError(f"clock {c}: clear command while the clear may be ending")
            clear = not busy
        causes = 0
        if inputs.trip:
            causes |= CAUSE_TRIP
        if inputs.mode_change:
            causes |= CAUSE_MODE
        if inputs.hold:
            causes |= CAUSE_HOLD
        if clear:
            causes |= CAUSE_CLEAR
        if self.previous_enable and not inputs.bank.enable:
            causes |= CAUSE_DISABLE
        if inputs.ratio_change:
            causes |= CAUSE_RATIO
        if inputs.pulse_end and running:
            causes |= CAUSE_PULSE
        self.previous_enable = inputs.bank.enable

        # window access
        if inputs.access is not None:
            self.start_access(c, inputs.access, busy, running)

        # trigger
        accepted = False
        if inputs.pulse_accept and not (inputs.trigger and inputs.pulsed):
            raise ScenarioError(f"clock {c}: sequencer accept without a trigger in pulsed operation")
        if inputs.trigger and inputs.bank.enable:
            if busy is None:
                raise ScenarioError(f"clock {c}: trigger while the clear may be ending")
            blocked = (running or busy or inputs.trip or not inputs.iq_mode or clear
                       or c <= self.write_until or (inputs.pulsed and not inputs.pulse_accept))
            if not blocked and c <= self.refused_write_until:
                raise ScenarioError(f"clock {c}: trigger during a refused table write")
            if blocked:
                out.events.append((EVENT_REFUSED, c, c))
            else:
                accepted = True

        if accepted:
            self.accept(c, inputs.bank, causes, out)
        else:
            self.record(c, causes, out)
        p = self.pulse
        if p is not None and p.stop == c:
            out.stop = causes & STOPPING

        # loop error and clamp flags of a running pulse
        if p is not None and p.running(c) and p.bank.learn:
            if inputs.error is not None and c >= ERROR_CLOCK:
                m = (c - ERROR_CLOCK) // FRAME_CLOCKS
                over = p.take_error(m, inputs.error)
                if over is not None and not p.over_limit:
                    self.error_limit(c, p, out)
            if inputs.clamp is not None and c >= CLAMP_CLOCK:
                p.take_clamp((c - CLAMP_CLOCK) // FRAME_CLOCKS, inputs.clamp)

        # end of the tail
        if p is not None and p.running(c) and c == p.end:
            if p.bank.learn and self.cause == 0:
                learned = p.learned()
                other = self.table[1 - self.active]
                for k, entry in enumerate(learned):
                    other[k] = entry
                self.pending = True
                self.learned = (self.learned + 1) & COUNT_MASK
                out.events.append((EVENT_LEARNED, c, c))
                self.window_end = None
            else:
                self.window_end = c

        if clear:
            self.table = [[(0, 0)] * ENTRIES for _ in range(HALVES)]
            self.latch = None
            self.busy_from = c + 1
            out.busy_window = (c + 1, c + 1 + BUSY_SURE, c + 1 + CLEAR_CLOCKS)

        self.finish_reads(c, out)
        self.clock += 1
        return out

    def accept(self, c, bank, causes, out):
        if self.pending:
            self.pending = False
            if causes:
                out.events.append((EVENT_DROPPED, c, c))
            else:
                self.active ^= 1
                self.swaps.append(c)
        self.pulse = Pulse(c, bank, self.table[self.active])
        self.pulses = (self.pulses + 1) & COUNT_MASK
        self.cause = 0
        self.window_open = True
        self.window_end = self.pulse.end
        self.err_first = None

    def record(self, c, causes, out):
        if not self.window_open:
            return
        if self.window_end is not None and c > self.window_end:
            self.window_open = False
            return
        p = self.pulse
        new = causes & ~self.cause
        if new and p.stop is not None:
            raise ScenarioError(f"clock {c}: new cause after the pulse stopped at {p.stop}")
        if new and self.err_first is not None and self.err_first[0] <= c <= self.err_first[1]:
            raise ScenarioError(f"clock {c}: cause while a first error-limit cause may come")
        if not causes:
            return
        if self.cause == 0:
            out.events.append((EVENT_DROPPED, c, c))
        self.cause |= causes
        if p.running(c):
            if p.bank.learn:
                self.forget_learned(p)
            if causes & STOPPING:
                if p.over_limit:
                    raise ScenarioError(f"clock {c}: stop while an error-limit cause may be in flight")
                p.stop = c
        if self.pending:
            self.pending = False

    def error_limit(self, c, p, out):
        p.over_limit = True
        if not p.running(c) or self.cause & CAUSE_ERR_LIMIT:
            return
        if self.cause == 0:
            out.events.append((EVENT_DROPPED, c, p.end))
            self.err_first = (c, p.end)
        self.cause |= CAUSE_ERR_LIMIT
        out.cause_windows.append((CAUSE_ERR_LIMIT, c + 1, p.end))
        self.forget_learned(p)

    def forget_learned(self, p):
        # A dropped pulse may have written any of its entries
        other = self.table[1 - self.active]
        for k in range(p.bank.length):
            other[k] = None

    # WINDOW

    def start_access(self, c, access, busy, running):
        write, entry, q_word, wdata = access
        finish = c + WINDOW_WAITS
        if busy is None or (busy and finish >= self.busy_from + BUSY_SURE):
            raise ScenarioError(f"clock {c}: window access while the clear may be ending")
        if write:
            accepted = not busy and not running
            if accepted:
                self.write_until = finish
                self.latch = None
                if q_word:
                    for half in self.table:
                        half[entry] = (self.held_i, signed(wdata, TABLE_W))
                else:
                    self.held_i = signed(wdata, TABLE_W)
            else:
                self.refused_write_until = finish
            self.reads.append({"finish": finish, "write": True, "refused": not accepted})
            return
        read = {"finish": finish, "write": False, "start": c, "busy": busy, "entry": entry,
                "q_word": q_word, "half": self.active}
        self.reads.append(read)

    def finish_reads(self, c, out):
        for read in [r for r in self.reads if r["finish"] == c]:
            self.reads.remove(read)
            if read["write"]:
                out.results.append(("write", int(read["refused"])))
                continue
            if read["busy"]:
                out.results.append(("read", 0, 0, 0))
                continue
            # A swap edge within the clocks that may hold the RAM read leaves
            # either half's entry possible.
            start, half, entry = read["start"], read["half"], read["entry"]
            swapped = any(start <= s <= start + WINDOW_WAITS - 2 for s in self.swaps)
            old = self.table[half][entry]
            new = self.table[1 - half][entry] if swapped else old
            group = 0
            if old != new:
                self.groups += 1
                group = self.groups
            component = 1 if read["q_word"] else 0
            pick = (lambda e: None if e is None else e[component])
            if read["q_word"]:
                if self.latch is not None and self.latch[0] == entry:
                    _, q0, q1, latch_group = self.latch
                    out.results.append(("read", q0, q1, latch_group))
                else:
                    out.results.append(("read", pick(old), pick(new), group))
            else:
                out.results.append(("read", pick(old), pick(new), group))
                self.latch = (entry, None if old is None else old[1],
                              None if new is None else new[1], group)
        self.swaps = [s for s in self.swaps if s >= c - WINDOW_WAITS]
