#!/usr/bin/env python3
import argparse
import random
import sys
from collections import Counter, deque
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from ub_model import pulse_seq  # noqa: E402
from ub_model.pulse_seq import (CLEAR_LAST, DELAY, DELAY_MAX, DURATION_MAX,  # noqa: E402
                                FRAME_CLOCKS, IDLE, SEGMENT, SEGMENTS, STATE_NAMES, Inputs,
                                PulseSeq, Segment)

SLOT_CLOCKS = 16
ACCESS_SPACING = 7  # access phase with its 5 wait states, then the next setup phase
RESET_CLOCKS = 3
VALUE_MAX = (1 << 18) - 1


class ScenarioError(Exception):
    """Stimulus that a scenario expected to reach a case and did not."""


class Driver:
    """Plays the register file, fault manager and channel around the model and writes both sides."""

    def __init__(self, path, seed):
        self.path = path
        self.rng = random.Random(seed)
        self.lines = []
        self.model = PulseSeq()
        self.counts = Counter()
        self.coverage = Counter()
        self.total_clocks = 0
        self.reset_levels()

    def reset_levels(self):
        self.clock = 0
        self.bank = (0, 0, 0)  # enable, capture, delay
        self.follower = 0
        self.trip = 0
        self.queued_bank = None
        self.queued_follower = None
        self.queued_mode = False
        self.once = {}
        self.accesses = deque()
        self.access_free = 0
        self.swap_free = 0
        self.last_access = -100
        self.last = {}

    def line(self, *fields):
        self.lines.append(" ".join(str(f) for f in fields))

    # LEVELS AND STROBES

    def set_bank(self, enable=None, capture=None, delay=None):
        """Commit a bank, shown from the next slot boundary."""
        base = self.queued_bank or self.bank
        self.queued_bank = (base[0] if enable is None else enable,
                            base[1] if capture is None else capture,
                            base[2] if delay is None else delay)

    def set_follower(self, follower):
        self.queued_follower = follower

    def mode(self):
        """A new CH_CTRL.mode, shown from the next slot boundary."""
        self.queued_mode = True

    def commit(self):
        while self.queued_bank is not None or self.queued_follower is not None or self.queued_mode:
            self.step()

    def set_trip(self, level):
        if level != self.trip:
            self.trip = level
            self.line("P", self.clock, level)

    def trigger(self):
        self.once["trigger"] = 1

    def swap(self):
        """A swap command in the first clock that the APB traffic allows."""
        while self.clock < self.swap_free or self.accesses:
            self.step()
        self.once["swap"] = 1
        self.swap_free = self.clock + 2
        self.access_free = max(self.access_free, self.clock + 1)

    def access(self, write, half, segment, word, wdata=0):
        self.accesses.append((write, half, segment, word, wdata & 0xFFFFFFFF))

    def read(self, half, segment, word):
        self.access(0, half, segment, word)

    def write_segment(self, half, k, segment, order=None):
        words = segment.host_words()
        for w in order or (0, 1, 2):
            self.access(1, half, k, w, words[w] | self.unused_bits(w))
        self.access(1, half, k, 3, words[3] | self.unused_bits(3))

    def unused_bits(self, word):
        if self.rng.random() < 0.7:
            return 0
        return self.rng.getrandbits(32) & ~pulse_seq.HOST_WORD_MASKS[word] & 0xFFFFFFFF

    def write_table(self, half, table):
        for k, segment in enumerate(table):
            order = self.rng.sample((0, 1, 2), 3) if self.rng.random() < 0.3 else None
            self.write_segment(half, k, segment, order)

    def read_segments(self, half, segments):
        for k in segments:
            for w in range(4):
                self.read(half, k, w)

    # CLOCKS

    def tick(self, clocks=1):
        for _ in range(clocks):
            self.step()

    def run_to(self, clock):
        while self.clock < clock:
            self.step()

    def step(self):
        c = self.clock
        if c % SLOT_CLOCKS == 0:
            strobe = self.queued_mode
            if self.queued_bank is not None:
                if self.queued_bank != self.bank:
                    strobe |= self.queued_bank[0] != self.bank[0]
                    self.bank = self.queued_bank
                    self.line("K", c, *self.bank)
                self.queued_bank = None
            if self.queued_follower is not None:
                if self.queued_follower != self.follower:
                    strobe = True
                    self.follower = self.queued_follower
                    self.line("F", c, self.follower)
                self.queued_follower = None
            self.queued_mode = False
            if strobe:
                self.once["mode_change"] = 1
        if self.accesses and "access" not in self.once and "swap" not in self.once \
                and c >= self.access_free:
            self.once["access"] = self.accesses.popleft()
        access = self.once.get("access")
        if access is not None:
            if c < self.access_free:
                raise ScenarioError(f"clock {c}: window access before the last completed")
            self.access_free = c + ACCESS_SPACING
            self.swap_free = max(self.swap_free, c + ACCESS_SPACING + 1)
            self.last_access = c
            self.line("X", c, *access)
        for name, kind in (("trigger", "T"), ("swap", "W"), ("mode_change", "M")):
            if self.once.get(name):
                self.line(kind, c)

        inputs = Inputs(enable=self.bank[0], capture=self.bank[1], delay=self.bank[2],
                        follower=self.follower, mode_change=self.once.get("mode_change", 0),
                        trip=self.trip, trigger=self.once.get("trigger", 0),
                        swap=self.once.get("swap", 0), access=access)
        self.once = {}
        before = self.model.status()
        out = self.model.step(inputs)
        self.record(c, out, inputs, before)
        self.clock += 1
        self.total_clocks += 1
        return out

    def record(self, c, out, inputs, before):
        expected = {
            "S": out.status.fields(),
            "O": (out.accept, out.end, out.hold, out.playing, *out.flags, *out.events),
            "G": out.segment,
        }
        for kind, fields in expected.items():
            if self.last.get(kind) != fields:
                self.line(kind, c, *fields)
                self.last[kind] = fields
        if out.result is not None:
            kind, value = out.result
            self.line("R", c, int(kind == "write"), value)
            self.counts["reads" if kind == "read" else
                        "writes refused" if value else "writes accepted"] += 1
        refused, stopped, ended = out.events
        self.counts["accepted"] += out.accept
        self.counts["refused"] += refused
        self.counts["stopped"] += stopped
        self.counts["ended"] += ended
        self.counts["playing clocks"] += out.playing
        if stopped:
            self.note_stop(c, inputs, before)
        if refused:
            self.note_refusal(inputs, before)
        if inputs.trigger and not inputs.enable:
            self.coverage["trigger outside pulsed operation ignored"] += 1
        if inputs.trigger and inputs.enable and inputs.follower:
            self.coverage["trigger of a follower ignored"] += 1
        if inputs.swap:
            self.coverage["swap while pending" if before.pending else "swap"] += 1
            if inputs.trigger and out.accept:
                self.coverage[f"swap in an accepting clock, pending {before.pending}"] += 1
            if before.busy:
                self.coverage["swap while busy"] += 1
            if inputs.follower:
                self.coverage["swap on a follower"] += 1
        if out.accept and inputs.mode_change:
            self.coverage["accepted in the first clock that shows enable"] += 1
        if out.accept and before.pending:
            self.coverage["accepted with a swap"] += 1
        if out.accept and c == CLEAR_LAST + 1:
            self.coverage["accepted in clock 511"] += 1
        if ended and c == self.model.history[-1][0].s0 - 1:
            self.coverage["segment 0 of zero duration"] += 1
        if ended:
            p = self.model.history[-1][0]
            played = len(p.segments)
            if played and not p.segments[-1].last:
                self.coverage["ended at segment 63" if played == SEGMENTS
                              else "ended before a zero duration"] += 1
        if inputs.access is not None:
            self.note_access(c, inputs.access, before)

    def note_stop(self, c, inputs, before):
        p = self.model.history[-1][0]
        cause = "trip" if inputs.trip else "mode change"
        if before.state == DELAY:
            where = ("trigger frame" if c <= p.b else "fixed frame" if c <= p.b + 4
                     else "delay frames")
            if c == p.s0 - 1:
                where = "last delay clock"
        else:
            k = before.segment
            start = p.starts[k]
            end = start + FRAME_CLOCKS * p.segments[k].duration - 1
            where = ("clock E" if c == p.end else "first clock of a segment" if c == start
                     else "last clock of a segment" if c == end else "within a segment")
        self.coverage[f"{cause} stop in {where}"] += 1

    def note_refusal(self, inputs, before):
        reasons = []
        if before.state != IDLE:
            reasons.append(f"refused in {STATE_NAMES[before.state]}")
        if before.busy:
            reasons.append("refused while busy")
        if inputs.trip:
            reasons.append("refused while tripped")
        if not before.valid and not before.pending:
            reasons.append("refused without a valid half")
        for reason in reasons:
            self.coverage[reason] += 1

    def note_access(self, c, access, before):
        write, half, _, word, _ = access
        if c <= 1:
            self.coverage[f"access in clock {c} after reset"] += 1
        if not write:
            self.coverage["read while busy" if before.busy else
                          "read during a pulse" if before.state != IDLE else "read"] += 1
            self.coverage[f"read in loop frame phase {(c - 1) % FRAME_CLOCKS}"] += 1
            return
        if before.busy:
            self.coverage["write refused while busy"] += 1
        elif half == before.active_half:
            self.coverage["write to the active half refused"] += 1
        elif before.pending:
            self.coverage["write refused while pending"] += 1
        elif self.model.results[-1][1] == ("write", 1):
            self.coverage["word 3 refused for a zero duration"] += 1
        elif before.state != IDLE:
            self.coverage["write during a pulse"] += 1

    def reset(self, clocks=RESET_CLOCKS):
        self.line("Z", self.clock, clocks)
        self.model.reset()
        self.reset_levels()
        self.counts["resets"] += 1

    def finish(self):
        self.flush()
        self.tick(16)
        self.line("END", self.clock, self.counts["accepted"], self.counts["refused"],
                  self.counts["stopped"], self.counts["ended"], self.counts["reads"],
                  self.counts["writes accepted"] + self.counts["writes refused"])
        Path(self.path).write_text("\n".join(self.lines) + "\n")

    # WAITS

    def flush(self):
        """Run until every queued access has its result."""
        while self.accesses or self.clock <= self.last_access + pulse_seq.WINDOW_WAITS:
            self.step()

    def wait_clear(self):
        self.run_to(CLEAR_LAST + 1)

    def wait_idle(self):
        while self.model.pulse is not None:
            self.step()

    def to_phase(self, phase):
        """Run to the next clock whose clock number mod 4 is phase."""
        while self.clock % FRAME_CLOCKS != phase:
            self.step()

    def trigger_now(self):
        """Trigger in the coming clock and return the pulse it starts, or None."""
        self.trigger()
        out = self.step()
        return self.model.pulse if out.accept else None

    def expect(self, condition, what):
        if not condition:
            raise ScenarioError(f"clock {self.clock}: {what}")
        self.coverage[what] += 1

    def load(self, table, swap=True):
        """Write a table into the shadow half, read it back and command the swap."""
        self.wait_no_pending()
        half = self.model.active ^ 1
        self.write_table(half, table)
        self.read_segments(half, range(len(table)))
        self.flush()
        if swap:
            self.swap()
            self.step()
        return half

    def wait_no_pending(self):
        """Trigger until the pending swap is taken, so the shadow half takes writes."""
        limit = self.clock + 100000
        while self.model.pending:
            if self.model.pulse is None and self.bank[0] and not self.follower and not self.trip:
                self.trigger()
            self.step()
            if self.clock > limit:
                raise ScenarioError("swap still pending")


# TABLES

def value(rng):
    return rng.choice([0, 1, VALUE_MAX, VALUE_MAX - 1, 1 << 17, rng.getrandbits(18),
                       rng.getrandbits(18)])


def wrap_target(rng):
    return rng.choice([rng.randint(VALUE_MAX - 40, VALUE_MAX), rng.randint(0, 40), 1 << 17,
                       (1 << 17) - 1])


def random_segment(rng, duration=None, last=0):
    if duration is None:
        duration = rng.choice([1, 1, 1, 2, 3, rng.randint(1, 9)])
    return Segment(amp=value(rng), phase=rng.choice([value(rng), wrap_target(rng)]),
                   amp_step=rng.choice([0, 1, VALUE_MAX, value(rng)]),
                   phase_step=rng.choice([0, 1, VALUE_MAX, value(rng)]), duration=duration,
                   collapse=rng.randint(0, 1), tuner=rng.randint(0, 1), last=last)


def random_table(rng, length, last=True, duration=None):
    table = [random_segment(rng, duration) for _ in range(length)]
    if last:
        table[-1] = table[-1].but(last=1)
    return table


# SCENARIOS

def power_up(d):
    """Requests while the clear runs, its last clocks, and both halves zero afterwards."""
    d.read(d.rng.randint(0, 1), d.rng.randrange(SEGMENTS), d.rng.randrange(4))  # clock 0
    d.write_segment(1, 3, random_segment(d.rng))
    d.flush()
    d.expect(d.model.busy(), "requests while busy")
    d.set_bank(enable=1, delay=0)
    d.commit()
    d.trigger()
    d.tick(1)
    d.run_to(40)
    d.swap()
    d.tick(1)
    d.run_to(CLEAR_LAST + 1 - 2 * ACCESS_SPACING)
    d.read(0, 63, 1)
    d.read(1, 63, 3)
    d.read(0, 0, 0)  # in clock 511
    d.run_to(CLEAR_LAST)
    d.trigger()
    d.tick(1)
    d.trigger()
    p = d.model.pulse if d.step().accept else None
    d.expect(p is not None and p.t == CLEAR_LAST + 1, "trigger at 510 refused, at 511 accepted")
    d.wait_idle()
    d.expect(d.model.history[-1][1] == "ended" and not p.segments, "cleared table ends at S0 - 1")
    for half in (0, 1):
        d.read_segments(half, range(SEGMENTS))
    d.flush()


def first_clock_accesses(d):
    """An access in clock 0 and in clock 1 after a reset, a reset of one clock among them."""
    for clocks, first, write in ((1, 0, 1), (RESET_CLOCKS, 1, 0), (2, 0, 0), (1, 1, 1)):
        d.reset(clocks)
        d.tick(first)
        d.access(write, 1, d.rng.randrange(SEGMENTS), 3 if write else d.rng.randrange(4), 5)
        d.flush()
        d.tick(d.rng.randint(3, 30))
    # a write of word 0 in the last busy clock
    d.run_to(CLEAR_LAST - ACCESS_SPACING)
    d.read(0, 1, 0)
    d.write_segment(1, 2, random_segment(d.rng))
    d.flush()


def window_rules(d):
    """Held words, landings, masks and every refusal of a write."""
    r = d.rng
    d.write_segment(1, 7, random_segment(r))
    d.flush()
    d.reset()
    d.wait_clear()
    # held words are zero after reset, so word 3 alone is refused
    d.access(1, 1, 4, 3, 99)
    d.access(1, 1, 4, 0, Segment(duration=0).host_words()[0])
    d.access(1, 1, 4, 3, 99)
    # the active half refuses every word
    for w in range(4):
        d.access(1, 0, r.randrange(SEGMENTS), w, r.getrandbits(32))
    table = random_table(r, 6)
    d.write_table(1, table)
    d.read_segments(1, range(7))
    d.read_segments(0, range(2))
    # word 3 alone lands the held words again, in another segment
    d.access(1, 1, 40, 3, r.getrandbits(32))
    d.read_segments(1, [40])
    d.flush()
    d.set_bank(enable=1, delay=1)
    d.commit()
    d.expect(d.trigger_now() is None, "trigger refused without a valid half")
    d.swap()
    d.tick(1)
    d.swap()
    d.tick(1)
    # while pending every write is refused and the held words stay
    for w in range(4):
        d.access(1, 1, 9, w, r.getrandbits(32))
    d.read_segments(1, [9])
    d.flush()
    p = d.trigger_now()
    d.expect(p is not None and d.model.active == 1, "first swap makes half 1 active")
    d.access(1, 0, 11, 3, r.getrandbits(32))
    d.read_segments(0, [11])
    d.read_segments(1, range(2))
    d.flush()
    d.wait_idle()


def pulse_timing(d):
    """Each frame phase at several delays, the shortest period, and triggers at E and E + 1."""
    r = d.rng
    d.set_bank(enable=1)
    d.commit()
    d.load(random_table(r, 3, duration=2))
    for delay in (0, 1, 2, 7):
        for phase in range(4):
            d.set_bank(delay=delay, capture=phase % 2)
            d.commit()
            d.tick(r.randint(0, 3))
            d.to_phase(phase)
            p = d.trigger_now()
            d.expect(p is not None, "timing trigger accepted")
            period = FRAME_CLOCKS * (p.delay + p.frames + 2)
            if phase % 2:
                d.run_to(p.t + period - FRAME_CLOCKS)
                d.expect(d.trigger_now() is None, "trigger one frame before the shortest period")
                d.run_to(p.t + period)
                d.expect(d.trigger_now() is not None, "trigger at the shortest period")
            else:
                d.run_to(p.end)
                d.expect(d.trigger_now() is None, "trigger in clock E refused")
                d.expect(d.trigger_now() is not None, "trigger in clock E + 1 accepted")
            d.wait_idle()


def shortest_period_run(d):
    """Pulses back to back at the shortest period, one of each frame phase in turn."""
    r = d.rng
    d.load(random_table(r, 4))
    d.set_bank(delay=r.randint(0, 3))
    d.commit()
    p = d.trigger_now()
    for _ in range(40):
        period = FRAME_CLOCKS * (p.delay + p.frames + 2) + r.choice([0, 0, 1, 2, 3])
        d.run_to(p.t + period)
        p = d.trigger_now()
        d.expect(p is not None, "pulse at the shortest period")
    d.wait_idle()


def tables(d):
    """One-frame segments, 64 segments, zero-duration ends and the largest values."""
    r = d.rng
    d.reset()
    d.set_bank(enable=1, delay=0)
    d.wait_clear()
    # fresh halves end before the first segment the clear left
    for table in (random_table(r, 5, last=False), random_table(r, 1, last=False, duration=1)):
        d.load(table)
        d.expect(d.trigger_now() is not None, "zero-duration end pulse")
        d.wait_idle()
    # one-frame segments, the whole half without a last flag
    d.load(random_table(r, SEGMENTS, last=False, duration=1))
    d.expect(d.trigger_now() is not None, "64 one-frame segments")
    d.wait_idle()
    d.load([random_segment(r, duration=1, last=r.randint(0, 1)) for _ in range(SEGMENTS)])
    d.trigger_now()
    d.wait_idle()
    for _ in range(6):
        length = r.choice([1, 2, 5, 17, 63, 64])
        d.load(random_table(r, length, last=r.random() < 0.7))
        d.set_bank(delay=r.choice([0, 1, 5]))
        d.commit()
        d.trigger_now()
        d.wait_idle()
    # largest values in every field
    big = Segment(amp=VALUE_MAX, phase=VALUE_MAX, amp_step=VALUE_MAX, phase_step=VALUE_MAX,
                  duration=1, collapse=1, tuner=1)
    d.load([big, big.but(amp=0, phase=0, amp_step=0, phase_step=0, collapse=0, tuner=0),
            big.but(last=1, duration=2)])
    d.trigger_now()
    d.wait_idle()


def long_fields(d):
    """Durations with high bits set, the largest delay and the largest duration, cut by a trip."""
    r = d.rng
    d.load([random_segment(r, duration=(1 << 14) + 3), random_segment(r, duration=2, last=1)])
    d.set_bank(delay=r.randint(0, 3))
    d.commit()
    d.expect(d.trigger_now() is not None, "segment of 2^14 + 3 frames")
    d.wait_idle()
    d.load([random_segment(r, duration=DURATION_MAX, last=1)])
    d.set_bank(delay=DELAY_MAX)
    d.commit()
    p = d.trigger_now()
    d.expect(p is not None, "largest delay")
    d.run_to(p.s0 - 1 + FRAME_CLOCKS * 4)
    d.expect(d.model.state() == SEGMENT, "largest delay played out")
    d.run_to(d.clock + r.randint(1000, 3000))
    d.set_trip(1)
    d.tick(3)
    d.set_trip(0)
    d.expect(d.model.pulse is None, "largest duration cut by a trip")
    d.set_bank(delay=0)
    d.commit()


def trips(d):
    """A trip in every state and at every kind of segment boundary."""
    r = d.rng
    d.load([random_segment(r, duration=2), random_segment(r, duration=1),
            random_segment(r, duration=3, last=1)])
    places = ["idle", "t + 1", "trigger frame", "fixed frame", "delay frames", "last delay clock",
              "S0", "within", "last clock", "next first clock", "E", "E + 1"]
    for place in places * 2:
        d.set_bank(delay=r.choice([1, 2, 3]))
        d.commit()
        d.tick(r.randint(0, 3))
        p = d.trigger_now()
        if p is None:
            raise ScenarioError("trip scenario trigger refused")
        at = {
            "idle": None,
            "t + 1": p.t + 1,
            "trigger frame": p.b if p.b > p.t + 1 else p.t + 1,
            "fixed frame": p.b + r.randint(1, 4),
            "delay frames": p.b + 4 + r.randint(1, 4 * p.delay),
            "last delay clock": p.s0 - 1,
            "S0": p.s0,
            "within": p.starts[2] + r.randint(1, 10),
            "last clock": p.starts[1] - 1,
            "next first clock": p.starts[2],
            "E": p.end,
            "E + 1": p.end + 1,
        }[place]
        if at is None:
            d.wait_idle()
            at = d.clock + r.randint(1, 8)
        d.run_to(at)
        d.set_trip(1)
        length = r.choice([1, 1, 2, 5, 40])
        # a trigger while tripped is refused
        d.tick(length - 1)
        d.trigger()
        d.tick(1)
        d.set_trip(0)
        d.tick(r.choice([0, 1, 2]))
        d.expect(d.model.pulse is None, "idle after a trip")
        d.wait_idle()
    # a trigger in the trip clock is accepted, and the pulse stops in the next clock
    d.tick(3)
    d.trigger()
    d.step()
    d.set_trip(1)
    d.tick(2)
    d.set_trip(0)
    d.expect(d.model.history[-1][1] == "stopped", "trigger in the trip clock")


def mode_changes(d):
    """Stops by enable, follower and mode changes, and triggers at bank copies."""
    r = d.rng
    d.load(random_table(r, 4, duration=3))
    for change in ("enable", "follower", "mode", "mode") * 3:
        d.set_bank(enable=1, delay=r.choice([0, 4, 9]))
        d.set_follower(0)
        d.commit()
        d.tick(r.randint(0, 20))
        p = d.trigger_now()
        if p is None:
            raise ScenarioError("mode scenario trigger refused")
        d.tick(r.randint(0, 4 * (p.delay + p.frames)))
        if change == "enable":
            d.set_bank(enable=0)
        elif change == "follower":
            d.set_follower(1)
        else:
            d.mode()
        d.commit()
        d.wait_idle()
        d.tick(r.randint(0, 10))
        d.trigger_now()
        d.wait_idle()
    d.set_follower(0)
    d.set_bank(enable=0)
    d.commit()

    # enable shown in the clock of a trigger, and cleared in the clock of one
    for enable in (1, 0, 1, 0):
        d.tick(r.randint(1, 30))
        while d.clock % SLOT_CLOCKS:
            d.step()
        d.set_bank(enable=enable)
        d.trigger()
        d.step()
        d.wait_idle()
    # a trigger in the copy clock of a commit that clears enable
    d.set_bank(enable=1)
    d.commit()
    d.tick(r.randint(0, 16))
    while d.clock % SLOT_CLOCKS != SLOT_CLOCKS - 1:
        d.step()
    d.set_bank(enable=0)
    p = d.trigger_now()
    d.expect(p is not None, "trigger in the copy clock accepted")
    d.step()
    d.expect(d.model.pulse is None, "copy clearing enable stops the new pulse")
    # delay and capture committed during a pulse apply from the next trigger
    d.set_bank(enable=1, delay=1, capture=0)
    d.commit()
    p = d.trigger_now()
    d.set_bank(delay=5, capture=1)
    d.commit()
    d.wait_idle()
    d.expect(p.delay == 1, "delay kept through a commit")
    d.trigger_now()
    d.wait_idle()


def follower(d):
    """A follower ignores triggers, takes swaps and window accesses, and plays once it leaves."""
    r = d.rng
    d.set_bank(enable=1)
    d.set_follower(1)
    d.commit()
    half = d.load(random_table(r, 3))
    for _ in range(3):
        d.tick(r.randint(1, 9))
        d.expect(d.trigger_now() is None, "follower ignores a trigger")
    d.read_segments(half, [0])
    d.flush()
    d.set_follower(0)
    d.commit()
    d.expect(d.trigger_now() is not None, "table plays after leaving the group")
    d.wait_idle()


def swaps(d):
    """Tables of different lengths swapped in during pulses, and swaps in accepting clocks."""
    r = d.rng
    d.set_bank(enable=1, delay=120)
    d.commit()
    for _ in range(6):
        table = random_table(r, r.randint(1, 12))
        d.wait_no_pending()
        p = d.trigger_now()
        half = d.model.active ^ 1
        d.write_table(half, table)
        d.read_segments(half, [0])
        d.flush()
        d.swap()
        d.tick(1)
        if r.random() < 0.5:
            d.swap()
            d.tick(1)
        if p is not None and d.model.pulse is p:
            d.coverage["swap commanded during a pulse"] += 1
        d.wait_idle()
        d.tick(r.randint(0, 5))
        q = d.trigger_now()
        d.expect(q is not None and len(q.segments) == len(table), "pulse plays the swapped table")
        d.wait_idle()
    # swap in the clock of an accepted trigger, with and without a swap pending
    for pending in (1, 0, 1, 0):
        if d.model.pending != pending:
            if pending:
                d.swap()
                d.tick(2)
            else:
                d.trigger_now()
                d.wait_idle()
        d.tick(r.randint(0, 3))
        d.swap()
        d.trigger()
        d.step()
        d.wait_idle()
        d.tick(3)


def host_during_pulses(d):
    """Reads in every frame phase during pulses, and writes of both halves."""
    r = d.rng
    d.set_bank(enable=1, delay=2)
    d.commit()
    d.load(random_table(r, 8, duration=5))
    for _ in range(8):
        d.wait_idle()
        p = d.trigger_now()
        if p is None:
            raise ScenarioError("host scenario trigger refused")
        while d.model.pulse is p:
            if d.clock >= d.access_free and not d.accesses:
                d.tick(r.randint(0, 3))
                write = r.random() < 0.4
                half = r.randint(0, 1)
                k = r.randrange(SEGMENTS)
                if write:
                    d.write_segment(half, k, random_segment(r))
                else:
                    d.read(half, k, r.randrange(4))
            d.step()
        d.flush()


def reset_in_pulse(d):
    """Resets in the delay and in a segment, with a swap pending, and an access right after."""
    r = d.rng
    for place in ("delay", "segment", "pending"):
        d.set_bank(enable=1, delay=3)
        d.commit()
        d.wait_clear()
        d.load(random_table(r, 4, duration=2))
        p = d.trigger_now()
        if p is None:
            raise ScenarioError("reset scenario trigger refused")
        if place == "delay":
            d.run_to(p.t + r.randint(1, 15))
        elif place == "segment":
            d.run_to(p.s0 + r.randint(0, 20))
        else:
            d.run_to(p.s0 + 2)
            d.swap()
            d.tick(1)
        d.expect(d.model.pulse is not None, f"reset during a pulse, {place}")
        d.reset(r.randint(1, 4))
        d.access(r.randint(0, 1), r.randint(0, 1), r.randrange(SEGMENTS), r.randrange(4), 1)
        d.flush()
        d.wait_clear()


def soak(d, clocks):
    """Random triggers, swaps, trips, commits and window traffic."""
    r = d.rng
    end = d.clock + clocks
    d.set_bank(enable=1)
    d.commit()
    while d.clock < end:
        action = r.choice(["trigger"] * 6 + ["swap", "table", "trip", "bank", "mode", "follower",
                                              "access", "access", "wait"])
        if action == "trigger":
            d.trigger()
        elif action == "swap" and d.clock >= d.swap_free:
            d.swap()
        elif action == "table" and not d.accesses and not d.model.pending:
            half = d.model.active ^ 1
            length = r.randint(1, 10)
            start = r.choice([0, 0, r.randrange(SEGMENTS - length)])
            for k, segment in enumerate(random_table(r, length, last=r.random() < 0.8)):
                d.write_segment(half, start + k, segment)
        elif action == "trip":
            d.set_trip(1)
            d.tick(r.choice([1, 2, 7]))
            d.set_trip(0)
        elif action == "bank":
            d.set_bank(enable=int(r.random() < 0.85), delay=r.choice([0, 1, 2, 6]),
                       capture=r.randint(0, 1))
        elif action == "mode":
            d.mode()
        elif action == "follower":
            d.set_follower(int(r.random() < 0.15))
        elif action == "access" and not d.accesses:
            d.read(r.randint(0, 1), r.randrange(SEGMENTS), r.randrange(4))
        d.tick(r.choice([1, 2, 3, 5, 9, 17, 40]))
    d.flush()
    d.set_follower(0)
    d.commit()
    d.wait_idle()


SCENARIO_MINIMUMS = [
    "trip stop in " + where for where in
    ("trigger frame", "fixed frame", "delay frames", "last delay clock", "first clock of a segment",
     "within a segment", "last clock of a segment", "clock E")] + [
    "mode change stop in " + where for where in ("delay frames", "within a segment")] + [
    "refused in delay", "refused in segment", "refused while busy", "refused while tripped",
    "refused without a valid half", "read while busy", "read during a pulse",
    "write refused while busy", "write to the active half refused", "write refused while pending",
    "word 3 refused for a zero duration", "write during a pulse", "access in clock 0 after reset",
    "access in clock 1 after reset", "swap while pending", "swap in an accepting clock, pending 0",
    "swap in an accepting clock, pending 1", "swap while busy", "swap on a follower",
    "accepted in the first clock that shows enable", "accepted with a swap",
    "accepted in clock 511", "segment 0 of zero duration", "ended at segment 63",
    "ended before a zero duration", "trigger outside pulsed operation ignored",
    "trigger of a follower ignored", "swap commanded during a pulse"] + [
    f"read in loop frame phase {phase}" for phase in range(4)]
COUNT_MINIMUMS = {"accepted": 300, "refused": 80, "stopped": 60, "ended": 150, "reads": 1500,
                  "writes accepted": 600, "writes refused": 40, "resets": 8}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--soak", type=int, default=60000, help="clocks of random stimulus")
    args = parser.parse_args()

    d = Driver(args.output, args.seed)
    for scenario in (power_up, first_clock_accesses, window_rules, pulse_timing,
                     shortest_period_run, tables, long_fields, trips, mode_changes, follower,
                     swaps, host_during_pulses, reset_in_pulse):
        scenario(d)
        d.tick(20)
    soak(d, args.soak)
    d.finish()

    print("stimulus: " + ", ".join(f"{name} {count}" for name, count in sorted(d.counts.items())))
    print(f"clocks {d.total_clocks}, scenario cases {sum(d.coverage.values())} "
          f"in {len(d.coverage)} kinds")
    missing = [name for name in SCENARIO_MINIMUMS if not d.coverage[name]]
    missing += [name for name, least in COUNT_MINIMUMS.items() if d.counts[name] < least]
    if missing:
        sys.exit("stimulus falls short of: " + ", ".join(missing))


if __name__ == "__main__":
    main()
