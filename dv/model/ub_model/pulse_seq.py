from bisect import bisect_right
from collections import deque
from dataclasses import dataclass, field, replace

SEGMENTS = 64
HALVES = 2
RAM_WORDS = 2 * SEGMENTS * HALVES
FRAME_CLOCKS = 4
CLEAR_LAST = 510  # busy falls at the edge ending this clock
WINDOW_WAITS = 5
DURATION_LOW_W = 14
DURATION_MAX = (1 << 20) - 1
DELAY_MAX = (1 << 16) - 1
COUNT_MASK = (1 << 32) - 1
WORD_MASK = (1 << 32) - 1
VALUE_MASK = (1 << 18) - 1
TURN = 1 << 18
HALF_TURN = 1 << 17

# Bits a host word keeps, the rest reads zero
HOST_WORD_MASKS = (WORD_MASK, (1 << 27) - 1, VALUE_MASK, VALUE_MASK)

# PULSE_STATE.state
IDLE, DELAY, SEGMENT = range(3)
STATE_NAMES = ["idle", "delay", "segment"]


@dataclass(frozen=True)
class Segment:
    amp: int = 0
    phase: int = 0
    amp_step: int = 0
    phase_step: int = 0
    duration: int = 1  # frames
    collapse: int = 0
    tuner: int = 0
    last: int = 0

    def but(self, **fields):
        return replace(self, **fields)

    def host_words(self):
        d = self.duration
        return (
            (self.amp & VALUE_MASK) | ((d & ((1 << DURATION_LOW_W) - 1)) << 18),
            (self.phase & VALUE_MASK) | ((d >> DURATION_LOW_W) << 18) | (self.collapse << 24)
            | (self.tuner << 25) | (self.last << 26),
            self.amp_step & VALUE_MASK,
            self.phase_step & VALUE_MASK,
        )

    @property
    def setpoint(self):
        """segment_o as (amplitude target, phase target, amplitude step, phase step)."""
        return (self.amp, self.phase, self.amp_step, self.phase_step)


def ram_words(words):
    """The two RAM words that host words 0 to 3 land as."""
    w = [value & mask for value, mask in zip(words, HOST_WORD_MASKS)]
    return (w[1] << 32) | w[0], (w[3] << 32) | w[2]


def segment_of(word0, word1):
    low, high = word0 & WORD_MASK, word0 >> 32
    return Segment(amp=low & VALUE_MASK, phase=high & VALUE_MASK, amp_step=word1 & VALUE_MASK,
                   phase_step=(word1 >> 32) & VALUE_MASK,
                   duration=(low >> 18) | (((high >> 18) & 0x3F) << DURATION_LOW_W),
                   collapse=(high >> 24) & 1, tuner=(high >> 25) & 1, last=(high >> 26) & 1)


def held_duration(held):
    return (held[0] >> 18) | (((held[1] >> 18) & 0x3F) << DURATION_LOW_W)


def ram_address(half, segment, word):
    return 128 * half + 2 * segment + word // 2


def frame_end(clock):
    """First clock at or after clock with frame phase 0, the last clock of its loop frame."""
    return clock + (-clock) % FRAME_CLOCKS


@dataclass
class Inputs:
    enable: int = 0
    capture: int = 0
    delay: int = 0
    follower: int = 0
    mode_change: int = 0
    trip: int = 0
    trigger: int = 0
    swap: int = 0
    access: tuple = None  # (write, half, segment, word, wdata) in the first clock of the access


@dataclass
class Status:
    state: int = IDLE
    segment: int = 0
    active_half: int = 0
    valid: int = 0
    pending: int = 0
    busy: int = 1
    count: int = 0

    def fields(self):
        return (self.state, self.segment, self.active_half, self.valid, self.pending, self.busy,
                self.count)


@dataclass
class Outputs:
    status: Status
    accept: int = 0
    end: int = 0
    hold: int = 0
    playing: int = 0
    segment: tuple = (0, 0, 0, 0)
    flags: tuple = (0, 0, 0, 0, 0)  # pulsed, playing, collapse, tuner, capture
    events: tuple = (0, 0, 0)  # refused, stopped, ended
    result: tuple = None  # ("read", data) or ("write", refused), from clock a + 5


class Pulse:
    """One accepted pulse: its schedule and the segments it will play."""

    def __init__(self, t, delay, capture, table):
        self.t = t
        self.delay = delay
        self.capture = capture
        self.b = frame_end(t)
        self.s0 = self.b + FRAME_CLOCKS * delay + 5
        self.segments = []
        for k in range(SEGMENTS):
            if table[k].duration == 0:
                break
            self.segments.append(table[k])
            if table[k].last:
                break
        self.starts = []
        start = self.s0
        for segment in self.segments:
            self.starts.append(start)
            start += FRAME_CLOCKS * segment.duration
        self.end = start - 1  # E, or S0 - 1 when segment 0 reads zero

    def state(self, clock):
        return SEGMENT if self.segments and clock >= self.s0 else DELAY

    def index(self, clock):
        return max(bisect_right(self.starts, clock) - 1, 0)

    @property
    def frames(self):
        return sum(segment.duration for segment in self.segments)


class PulseSeq:
    """The pulse sequencer of one channel, clock by clock from the release of reset."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.clock = 0
        self.ram = [0] * RAM_WORDS  # the clear is complete before anything reads it
        self.held = [0, 0, 0]
        self.active = 0
        self.valid = 0
        self.pending = 0
        self.count = 0
        self.pulse = None
        self.last_segment = 0
        self.segment_out = (0, 0, 0, 0)
        self.results = deque()
        self.history = []  # pulses accepted since reset, with how they ended

    def busy(self, clock=None):
        return int((self.clock if clock is None else clock) <= CLEAR_LAST)

    def half_table(self, half):
        return [segment_of(self.ram[128 * half + 2 * k], self.ram[128 * half + 2 * k + 1])
                for k in range(SEGMENTS)]

    def load(self, half, table):
        """Place a table as landed segments, as the host writes would leave it."""
        for k, segment in enumerate(table):
            words = ram_words(segment.host_words())
            self.ram[ram_address(half, k, 0)], self.ram[ram_address(half, k, 2)] = words

    def state(self, clock=None):
        clock = self.clock if clock is None else clock
        return IDLE if self.pulse is None else self.pulse.state(clock)

    def status(self):
        p, c = self.pulse, self.clock
        return Status(state=self.state(), segment=self.last_segment if p is None else p.index(c),
                      active_half=self.active, valid=self.valid, pending=self.pending,
                      busy=self.busy(), count=self.count)

    def step(self, inputs):
        c = self.clock
        p = self.pulse
        status = self.status()
        pulsed = int(bool(inputs.enable) and not inputs.follower)
        playing = int(status.state == SEGMENT)
        segment = p.segments[status.segment] if playing else None
        stop = int(p is not None and bool(inputs.trip or inputs.mode_change))
        ended = int(p is not None and not stop and c == p.end)

        accept = refuse = 0
        if inputs.trigger and pulsed:
            if p is not None or status.busy or inputs.trip or not (self.valid or self.pending):
                refuse = 1
            else:
                accept = 1

        out = Outputs(status=status, accept=accept, end=int(stop or ended),
                      hold=int(pulsed and (not playing or stop)), playing=playing,
                      segment=self.segment_out, events=(refuse, stop, ended))
        if playing:
            out.flags = (pulsed, 1, segment.collapse, segment.tuner,
                         int(bool(p.capture) and c == p.s0))
        else:
            out.flags = (pulsed, 0, 0, 0, 0)

        if inputs.access is not None:
            self.results.append((c + WINDOW_WAITS, self.access(inputs.access, status)))
        if self.results and self.results[0][0] == c:
            out.result = self.results.popleft()[1]

        # EDGE ENDING THIS CLOCK
        if stop or ended:
            self.last_segment = status.segment
            self.history.append((p, "stopped" if stop else "ended", c))
            self.pulse = None
        pending = self.pending
        if accept:
            self.count = (self.count + 1) & COUNT_MASK
            if pending:
                self.active ^= 1
                self.valid = 1
            self.pulse = Pulse(c, inputs.delay, inputs.capture, self.half_table(self.active))
            self.last_segment = 0
            self.pending = 0 if pending else int(bool(inputs.swap))
        else:
            self.pending = int(bool(pending or inputs.swap))
        if c % FRAME_CLOCKS == 0:
            after = self.pulse
            if after is not None and after.state(c + 1) == SEGMENT:
                self.segment_out = after.segments[after.index(c + 1)].setpoint
            else:
                self.segment_out = (0, 0, 0, 0)
        self.clock += 1
        return out

    def access(self, access, status):
        write, half, segment, word, wdata = access
        if not write:
            if status.busy:
                return ("read", 0)
            data = self.ram[ram_address(half, segment, word)]
            return ("read", (data >> (32 * (word % 2))) & WORD_MASK)
        refused = status.busy or half == status.active_half or status.pending
        if word == 3 and not refused:
            refused = held_duration(self.held) == 0
        if refused:
            return ("write", 1)
        if word < 3:
            self.held[word] = wdata & HOST_WORD_MASKS[word]
        else:
            words = ram_words((*self.held, wdata))
            self.ram[ram_address(half, segment, 0)], self.ram[ram_address(half, segment, 2)] = words
        return ("write", 0)


# SETPOINT RAMP

def wrap_phase(phase):
    return ((phase + HALF_TURN) % TURN) - HALF_TURN


def ramp_step(value, setpoint):
    """One frame of the setpoint ramp from value (amplitude, phase) towards setpoint."""
    amp, phase = value
    target_amp, target_phase, amp_step, phase_step = setpoint
    amp_diff = target_amp - amp
    if amp_step:
        amp_diff = min(max(amp_diff, -amp_step), amp_step)
    # Exactly half a turn wraps to -2^17, so it moves the negative way.
    phase_diff = wrap_phase(target_phase - phase)
    if phase_step:
        phase_diff = min(max(phase_diff, -phase_step), phase_step)
    return amp + amp_diff, (phase + phase_diff) % TURN


@dataclass(frozen=True)
class RampFrame:
    frame: int  # loop frame n, clocks 4n + 1 to 4n + 4
    edge: int  # the value is registered at the edge ending this clock, 4n + 3
    amp: int
    phase: int
    segment: int  # index of the segment that plays in clock 4n + 1, or -1
    stepped: bool  # False when a held clock kept the ramp at zero

    @property
    def clocks(self):
        """Clocks in which the controller's ramp register holds the value."""
        return range(self.edge + 1, self.edge + 1 + FRAME_CLOCKS)


class SetpointRamp:
    """The controller's ramped setpoint, held at zero in every held clock.

    A step is taken at the edge ending clock 4n + 3 only when clocks 4n + 1 to
    4n + 3 were all free, which is the re-arm rule with R the last held clock.
    """

    def __init__(self):
        self.value = (0, 0)
        self.free = 0  # clocks since the last held one

    def step(self, clock, held, setpoint):
        if held:
            self.value = (0, 0)
            self.free = 0
            return False
        self.free += 1
        if clock % FRAME_CLOCKS == 3 and self.free >= 3:
            self.value = ramp_step(self.value, setpoint)
            return True
        return False


@dataclass
class PulseBank:
    enable: int = 1
    capture: int = 0
    delay: int = 0


@dataclass
class CwSetpoint:
    amp: int = 0
    phase: int = 0
    amp_step: int = 0
    phase_step: int = 0

    @property
    def setpoint(self):
        return (self.amp, self.phase, self.amp_step, self.phase_step)


@dataclass
class SetpointRun:
    frames: list
    pulses: list  # (Pulse, "ended" or "stopped", clock of the event)
    refused: list  # trigger clocks refused
    outputs: dict = field(default_factory=dict)  # clock -> Outputs, when kept


def setpoint_sequence(table, triggers, bank=None, first=None, last=None, trips=(), cw=None,
                      half=0, keep_outputs=False):
    """Ramped setpoints of one channel playing table from its active half.

    triggers holds the accepting clocks t, trips the (first, last) clocks of
    each span in which the channel is tripped, and bank the active
    ``PULSE_CTRL`` and ``PULSE_DELAY`` throughout. The table is taken as
    written and swapped in before first, after the clear. Returns a frame for
    every step edge 4n + 3 from first to last, by default from the first
    trigger to two frames after the last pulse could end.
    """
    bank = bank or PulseBank()
    cw = cw or CwSetpoint()
    table = list(table) + [Segment(duration=0)] * (SEGMENTS - len(table))
    triggers = sorted(triggers)
    first = (triggers[0] if triggers else CLEAR_LAST + 1) if first is None else first
    if last is None:
        frames = sum(segment.duration for segment in table[:SEGMENTS])
        last = (triggers[-1] if triggers else first) + FRAME_CLOCKS * (bank.delay + frames) + 16
    if first <= CLEAR_LAST:
        raise ValueError("the sequence starts after the clear")

    seq = PulseSeq()
    seq.load(half, table[:SEGMENTS])
    seq.active, seq.valid, seq.clock = half, 1, first
    ramp = SetpointRamp()
    wanted = set(triggers)
    run = SetpointRun(frames=[], pulses=seq.history, refused=[])
    playing_at = {}
    stepped = False
    for c in range(first, last + 1):
        trip = int(any(low <= c <= high for low, high in trips))
        out = seq.step(Inputs(enable=bank.enable, capture=bank.capture, delay=bank.delay,
                              trip=trip, trigger=int(c in wanted)))
        if out.events[0]:
            run.refused.append(c)
        if keep_outputs:
            run.outputs[c] = out
        if c % FRAME_CLOCKS == 1:
            playing_at[c] = seq_segment(out)
        played = playing_at.get(c - 2) if c % FRAME_CLOCKS == 3 else None
        setpoint = out.segment if played is not None else cw.setpoint
        stepped = ramp.step(c, out.hold or trip, setpoint)
        if c % FRAME_CLOCKS == 3:
            run.frames.append(RampFrame(frame=(c - 3) // FRAME_CLOCKS, edge=c, amp=ramp.value[0],
                                        phase=ramp.value[1],
                                        segment=-1 if played is None else played,
                                        stepped=stepped))
    return run


def seq_segment(out):
    return out.status.segment if out.playing else None

