#!/usr/bin/env python3
import argparse
import copy
import random
import sys
from collections import Counter, deque
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from ub_model import ff_law  # noqa: E402
from ub_model.ff_law import (ENTRIES, FRAME_CLOCKS, CLEAR_CLOCKS, Bank,  # noqa: E402
                             Channel, Inputs)

ERROR_MAX = (1 << 18) - 1
ERROR_MIN = -(1 << 18)
ACCESS_SPACING = 8  # setup and access phase of the window's 6 wait states
RESET_CLOCKS = 3


class Driver:
    """Plays the controller and register file around the model and writes both sides."""

    def __init__(self, path, seed):
        self.rng = random.Random(seed)
        self.path = path
        self.lines = []
        self.model = Channel()
        self.clock = 0
        self.bank = Bank()
        self.intended = Bank()
        self.iq = 1
        self.pulsed = 0
        self.rf_end_at = None  # last clock of the RF pulse that the sequencer plays
        self.trip = 0
        self.hold = 0
        self.once = {}
        self.error_source = lambda m: (0, 0)
        self.clamp_source = lambda m: 0
        self.churn = False
        self.access_free = 0
        self.reads = deque()
        self.last_value = None
        self.last_status = None
        self.counts = Counter()
        self.coverage = Counter()
        self.law = Counter()
        self.stops = Counter()

    def line(self, *fields):
        self.lines.append(" ".join(str(f) for f in fields))

    # LEVELS AND STROBES OF THE COMING CLOCK

    def set_bank(self, bank):
        self.intended = bank
        self.drive_bank(bank)

    def drive_bank(self, bank):
        if bank != self.bank:
            self.bank = bank
            b = bank
            self.line("K", self.clock, b.enable, b.learn, b.smooth, b.entry_log2, b.length, b.delay,
                      b.advance, b.gain_re, b.gain_im, b.leak, b.limit, b.err_limit)

    def set_enable(self, enable):
        self.set_bank(self.intended.but(enable=enable))

    def set_iq(self, iq):
        self.stop_rf()
        self.iq = iq
        self.once["mode_change"] = 1
        self.line("M", self.clock, iq, 1)

    def other_mode(self):
        assert not self.iq
        self.stop_rf()
        self.once["mode_change"] = 1
        self.line("M", self.clock, 0, 1)

    def set_pulsed(self, level):
        """Enter or leave pulsed operation, with the mode-change strobe of that clock."""
        self.pulsed = level
        self.line("Q", self.clock, level)
        self.set_iq(self.iq)

    def rf_end(self):
        if "pulse_end" not in self.once:
            self.once["pulse_end"] = 1
            self.line("J", self.clock)
            if self.model.running(self.clock):
                self.counts["RF pulse ends in a pulse"] += 1

    def stop_rf(self):
        """A stopping cause of the sequencer ends its running RF pulse in this clock."""
        if self.rf_end_at is not None:
            self.rf_end()
            self.rf_end_at = None

    def ratio(self):
        self.once["ratio_change"] = 1
        self.line("A", self.clock)

    def set_trip(self, level):
        if level:
            self.stop_rf()
        self.trip = level
        self.line("P", self.clock, level)

    def set_hold(self, level):
        self.hold = level
        self.line("H", self.clock, level)

    def clear(self):
        if self.clock < self.access_free + 1:
            raise ff_law.ScenarioError(f"clock {self.clock}: FF_CMD write over a window access")
        self.access_free = self.clock + 1
        self.once["clear"] = 1
        self.line("C", self.clock)

    def trigger(self, bank=None, sequencer=0):
        """A trigger, with the sequencer's accept when it is given in pulsed operation."""
        if bank is not None:
            self.set_bank(bank)
        elif self.bank != self.intended:
            self.drive_bank(self.intended)
        self.once["trigger"] = 1
        self.line("T", self.clock)
        if sequencer:
            if not self.pulsed:
                raise ff_law.ScenarioError(f"clock {self.clock}: sequencer accept outside pulsed operation")
            self.once["pulse_accept"] = 1
            self.line("G", self.clock)

    def access(self, write, entry, q_word, wdata=0):
        if self.clock < self.access_free:
            raise ff_law.ScenarioError(f"clock {self.clock}: window access before the last completed")
        self.access_free = self.clock + ACCESS_SPACING
        self.once["access"] = (write, entry, q_word, wdata & 0xFFFFFFFF)
        self.line("X", self.clock, write, entry, q_word, ff_law.signed(wdata, 32))

    def read(self, entry, q_word):
        self.access(0, entry, q_word)

    def write(self, entry, q_word, value):
        self.access(1, entry, q_word, value)

    # CLOCKS

    def tick(self, clocks=1):
        for _ in range(clocks):
            self.step()

    def run_to(self, clock):
        while self.clock < clock:
            self.step()

    def step(self):
        c = self.clock
        if self.rf_end_at == c:
            self.stop_rf()
        if self.reads and "access" not in self.once and c >= self.access_free:
            entry, q_word = self.reads.popleft()
            self.read(entry, q_word)
        if self.churn and self.rng.random() < 1 / 40 and "trigger" not in self.once:
            self.drive_bank(self.random_fields(self.bank))

        inputs = Inputs(trigger=self.once.get("trigger", 0), bank=self.bank, iq_mode=self.iq,
                        mode_change=self.once.get("mode_change", 0),
                        ratio_change=self.once.get("ratio_change", 0), pulsed=self.pulsed,
                        pulse_accept=self.once.get("pulse_accept", 0),
                        pulse_end=self.once.get("pulse_end", 0), trip=self.trip,
                        hold=self.hold, clear=self.once.get("clear", 0),
                        access=self.once.get("access"))
        if c % FRAME_CLOCKS == 0:
            error = self.error_source((c - ff_law.ERROR_CLOCK) // FRAME_CLOCKS)
            flags = self.clamp_source((c - ff_law.CLAMP_CLOCK) // FRAME_CLOCKS)
            inputs.error, inputs.clamp = error, flags
            if error != (0, 0):
                self.line("E", c, error[0], error[1])
            if flags:
                self.line("F", c, flags)
        self.once = {}

        out = self.model.step(inputs)

        if out.value != self.last_value:
            known = int(out.value is not None)
            value = out.value if known else (0, 0)
            self.line("V", c, known, value[0], value[1])
            self.last_value = out.value
        if out.status != self.last_status:
            self.line("S", c, *out.status)
            self.last_status = out.status
        if out.value is not None and out.value != (0, 0):
            self.counts["played"] += 1
        for kind, first, last in out.events:
            self.line("N", c, kind, first, last)
            self.counts[ff_law.EVENT_NAMES[kind]] += 1
            if kind == ff_law.EVENT_LEARNED:
                self.law_coverage(self.model.pulse)
        if out.value is None:
            self.counts["unknown values"] += 1
        for bits, first, last in out.cause_windows:
            self.line("U", c, first, last, bits)
            state = ff_law.STATE_NAMES[self.model.pulse.state(c)]
            self.coverage[f"error limit in {state}"] += 1
        if out.busy_window:
            self.line("B", c, *out.busy_window)
        if out.stop:
            self.line("D", c, out.stop)
            self.counts["stops"] += 1
            state = ff_law.STATE_NAMES[out.status[0]]
            for name, bit in STOP_BITS.items():
                if out.stop & bit:
                    self.stops[f"{name} in {state}"] += 1
        for result in out.results:
            if result[0] == "write":
                self.line("W", c, result[1])
                self.counts["writes refused" if result[1] else "writes accepted"] += 1
            else:
                _, v0, v1, group = result
                known = int(v0 is not None and v1 is not None)
                self.line("R", c, known, v0 if known else 0, v1 if known else 0, group)
                self.counts["reads"] += 1
                if not known:
                    self.counts["unknown reads"] += 1
                if v0 != v1:
                    self.counts["reads across a swap"] += 1
        self.clock += 1

    def reset(self):
        self.line("Z", self.clock, RESET_CLOCKS)
        self.model.reset()
        self.clock = 0
        self.rf_end_at = None
        self.access_free = 0
        self.reads.clear()
        self.once = {}
        self.last_value = None
        self.last_status = None
        self.counts["resets"] += 1

    def finish(self):
        self.tick(16)
        self.line("END", self.clock, self.counts["learned"], self.counts["dropped"],
                  self.counts["refused"], self.counts["reads"],
                  self.counts["writes accepted"] + self.counts["writes refused"],
                  self.counts["stops"])
        Path(self.path).write_text("\n".join(self.lines) + "\n")

    def law_coverage(self, p):
        """Count the corners of the learning law that a clean pulse reached."""
        bank = p.bank
        n = bank.frames_per_entry
        averages = [ff_law.entry_average(p.errors[j * n:(j + 1) * n])
                    for j in range(bank.length + bank.advance + 1)]
        free = bank.but(limit=1 << 40)
        bound = bank.limit << ff_law.TABLE_FRAC
        law = self.law
        law[f"entry_log2 {bank.entry_log2}"] += 1
        law[f"advance {bank.advance}"] += 1
        law[f"length {bank.length}"] += 1
        law[f"leak {bank.leak}"] += 1
        law[f"smooth {bank.smooth}"] += 1
        for gain in (bank.gain_re, bank.gain_im):
            if gain in (-32768, 32767):
                law[f"gain {gain}"] += 1
        for error in p.errors:
            law["extreme errors"] += sum(e in (ERROR_MIN, ERROR_MAX) for e in error)
        for k in range(bank.length):
            entry = p.table[k]
            if entry is None:
                continue
            error = ff_law.entry_error(averages, k + bank.advance, bank.smooth)
            unclamped = ff_law.update_entry(entry, error, free, 0)
            unheld = ff_law.update_entry(entry, error, bank, 0)
            held = ff_law.update_entry(entry, error, bank, p.clamps[k])
            for component in range(2):
                value = entry[component]
                if abs(unclamped[component]) > bound:
                    law["limit clamps"] += 1
                if abs(unclamped[component] - value + ff_law.leak_of(value, bank.leak)) >= 1 << 31:
                    law["increments beyond 32 bits"] += 1
                if held[component] != unheld[component]:
                    law["clamp-flag holds"] += 1
                if bank.leak and value % (1 << bank.leak) == 1 << (bank.leak - 1):
                    law["leak halves"] += 1
                if bank.leak and ff_law.leak_of(value, bank.leak):
                    law["leaks"] += 1

    # A step whose outcome the specification leaves open is taken back.
    SAVED = ["clock", "bank", "intended", "iq", "pulsed", "rf_end_at", "trip", "hold", "once",
             "access_free", "last_value", "last_status"]

    def save(self):
        state = {name: copy.copy(getattr(self, name)) for name in self.SAVED}
        state.update(model=copy_channel(self.model), lines=len(self.lines), reads=deque(self.reads),
                     counts=Counter(self.counts), coverage=Counter(self.coverage),
                     law=Counter(self.law), stops=Counter(self.stops))
        return state

    def restore(self, state):
        for name in self.SAVED:
            setattr(self, name, state[name])
        del self.lines[state["lines"]:]
        self.model, self.reads = state["model"], state["reads"]
        self.counts, self.coverage, self.law = state["counts"], state["coverage"], state["law"]
        self.stops = state["stops"]

    # HELPERS

    def random_fields(self, bank):
        r = self.rng
        return bank.but(learn=r.randint(0, 1), smooth=r.randint(0, 1), entry_log2=r.randint(0, 7),
                        length=r.randint(1, ENTRIES), delay=r.randint(0, 0xFFFF),
                        advance=r.randint(0, 63), gain_re=r.randint(-32768, 32767),
                        gain_im=r.randint(-32768, 32767), leak=r.randint(0, 14),
                        limit=r.randint(0, 0x1FFFF), err_limit=r.randint(0, ERROR_MAX))

    def pulse(self):
        return self.model.pulse

    def run_through(self):
        """Run to the first idle clock of the running pulse."""
        p = self.model.pulse
        self.run_to(p.end + 1)

    def wait_reads(self):
        while self.reads or self.clock < self.access_free + ff_law.WINDOW_WAITS:
            self.step()

    def wait_clear(self):
        self.run_to(self.model.busy_from + CLEAR_CLOCKS + 1)

    def to_phase(self, phase):
        while self.clock % FRAME_CLOCKS != phase:
            self.step()

    def readback(self, entries):
        for k in entries:
            self.reads.append((k, 0))
            self.reads.append((k, 1))

    def accepted(self):
        """True when the trigger of the last clock started a pulse."""
        p = self.model.pulse
        return p is not None and p.start == self.clock - 1

    def expect(self, condition, what):
        if not condition:
            raise ff_law.ScenarioError(f"clock {self.clock}: {what}")
        self.coverage[what] += 1


def copy_channel(model):
    """Copy of the model deep enough that stepping one leaves the other alone."""
    copied = copy.copy(model)
    copied.table = [list(half) for half in model.table]
    copied.reads = list(model.reads)
    copied.swaps = list(model.swaps)
    if model.pulse is not None:
        pulse = copy.copy(model.pulse)
        pulse.errors = list(pulse.errors)
        pulse.clamps = list(pulse.clamps)
        pulse.averages = list(pulse.averages)
        copied.pulse = pulse
    return copied


# ERROR AND CLAMP SOURCES

def uniform_errors(rng, span):
    return lambda m: (rng.randint(-span, span), rng.randint(-span, span))


def full_errors(rng):
    extremes = [ERROR_MIN, ERROR_MAX, ERROR_MIN + 1, ERROR_MAX - 1, -1, 0, 1]

    def source(m):
        return tuple(rng.choice(extremes) if rng.random() < 0.15 else rng.randint(ERROR_MIN, ERROR_MAX)
                     for _ in range(2))
    return source


def random_clamps(rng, odds):
    return lambda m: rng.randint(1, 15) if rng.random() < odds else 0


def table_value(rng, k):
    pick = rng.randrange(12)
    if pick == 0:
        return rng.choice([0x7FFFFFFF, -0x80000000, 0x1FFFF << 14, -(0x1FFFF << 14), 0, 1, -1])
    if pick <= 3:
        # halves of a leak step, rounded away from zero
        leak = rng.randint(1, 14)
        return rng.choice([-1, 1]) * (2 * rng.randint(0, 1 << (30 - leak)) + 1) * (1 << (leak - 1))
    if pick <= 6:
        return rng.randint(-(1 << 20), 1 << 20)
    return rng.randint(-0x80000000, 0x7FFFFFFF)


# SCENARIOS

# least that the stimulus must reach
LAW_MINIMUMS = {"entry_log2 0": 20, "entry_log2 7": 2, "advance 0": 5, "advance 63": 3,
                "length 1": 3, "length 1024": 5, "leak 0": 20, "leak 14": 3, "smooth 0": 20,
                "smooth 1": 5, "gain 32767": 3, "gain -32768": 3, "extreme errors": 300,
                "limit clamps": 1000, "increments beyond 32 bits": 200, "clamp-flag holds": 100,
                "leak halves": 50, "leaks": 2000}
SCENARIO_MINIMUMS = ["error limit in play", "error limit in observation", "error limit in tail"] + [
    f"{cause} in {situation}" for cause in ("trip", "mode", "hold", "clear", "disable", "ratio")
    for situation in ("delay", "play", "observation", "tail", "last", "after")] + [
    f"RF pulse end in {situation}" for situation in ("delay", "play", "observation", "tail", "last")
] + ["RF pulse end after a clean pulse keeps the pending half", "trigger refused without the sequencer",
     "feedforward pulse within its RF pulse", "feedforward pulse one frame too long",
     "soak sequencer accepts", "soak pulsed changes", "soak RF pulse end"]
COUNT_MINIMUMS = {"learned": 80, "dropped": 50, "refused": 30, "reads": 15000,
                  "reads across a swap": 8, "writes refused": 8, "resets": 3}

STOP_BITS = {"trip": ff_law.CAUSE_TRIP, "mode": ff_law.CAUSE_MODE, "clear": ff_law.CAUSE_CLEAR,
             "disable": ff_law.CAUSE_DISABLE, "RF pulse end": ff_law.CAUSE_PULSE}
STOP_MINIMUMS = [f"{cause} in {state}" for cause in STOP_BITS
                 for state in ff_law.STATE_NAMES[ff_law.DELAY:]]

CAUSE_BITS = {"trip": ff_law.CAUSE_TRIP, "mode": ff_law.CAUSE_MODE, "hold": ff_law.CAUSE_HOLD,
              "clear": ff_law.CAUSE_CLEAR, "disable": ff_law.CAUSE_DISABLE,
              "ratio": ff_law.CAUSE_RATIO}

BASE = Bank(enable=1, learn=1, smooth=0, entry_log2=0, length=8, delay=2, advance=1, gain_re=3000,
            gain_im=-1500, leak=0, limit=0x1FFFF, err_limit=0)


def power_up(d):
    """Clear after reset, requests while busy, and both halves read back whole."""
    d.set_bank(BASE.but(enable=0))
    d.read(7, 0)  # in the first clock after reset
    d.tick(2)
    d.set_enable(1)
    d.trigger()
    d.tick(8)
    d.write(3, 1, 0x1234)
    d.tick(8)
    d.trigger()
    d.tick(1)
    d.expect(not d.accepted(), "trigger refused while busy")
    for k in (5, 6):
        d.read(k, 1)
        d.tick(ACCESS_SPACING)
    d.set_enable(0)
    d.trigger()
    d.tick(1)
    d.wait_clear()

    d.readback(range(ENTRIES))
    d.wait_reads()

    # Entry 0 alone is learned, so the rest of the other half shows the clear.
    d.error_source = uniform_errors(d.rng, 3000)
    d.trigger(BASE.but(length=1, advance=0, delay=0, gain_re=32767, gain_im=32767))
    d.tick(1)
    d.run_through()
    d.expect(d.model.pending, "pending after a clean pulse of one entry")
    d.trigger(BASE.but(learn=0, length=1, advance=0, delay=0))
    d.tick(1)
    d.expect(d.model.active == 1, "half 1 active after the first swap")
    d.readback(range(ENTRIES))
    d.wait_reads()
    d.run_through()


def fill(d, values):
    """Host writes of every entry, I word then Q word, landing in both halves."""
    for k in range(ENTRIES):
        i, q = values[k]
        d.write(k, 0, i)
        d.tick(ACCESS_SPACING)
        if k % 97 == 5:
            # the I word alone is only held
            d.read(k, 0)
            d.tick(ACCESS_SPACING)
        d.write(k, 1, q)
        d.tick(ACCESS_SPACING)
    # a Q word write without an I word of its own takes the held one
    d.write(17, 1, -77)
    d.tick(ACCESS_SPACING)
    d.read(17, 0)
    d.tick(ACCESS_SPACING)
    d.read(17, 1)
    d.tick(ACCESS_SPACING)


def learning_chain(d):
    """Learning with every field at its extremes, each table played and read back."""
    r = d.rng
    chain = [
        (BASE.but(length=1024, advance=63, delay=2, smooth=1, leak=14, gain_re=32767,
                  gain_im=-32768), uniform_errors(r, 2000), random_clamps(r, 0.05)),
        (BASE.but(length=1024, advance=0, delay=0, smooth=0, leak=0, gain_re=-32768,
                  gain_im=32767, limit=0x0C000), full_errors(r), random_clamps(r, 0.02)),
        (BASE.but(length=200, entry_log2=1, advance=5, delay=7, smooth=1, leak=7, gain_re=-12345,
                  gain_im=23456), uniform_errors(r, 50000), random_clamps(r, 0.2)),
        (BASE.but(length=2, entry_log2=7, advance=1, delay=1, smooth=0, leak=3, gain_re=-32768,
                  gain_im=-32768), full_errors(r), random_clamps(r, 0.01)),
        (BASE.but(length=3, entry_log2=7, advance=0, delay=0, smooth=1, leak=14, gain_re=32767,
                  gain_im=32767), uniform_errors(r, 200), random_clamps(r, 0.005)),
        (BASE.but(length=700, advance=63, delay=3, smooth=0, leak=14, gain_re=20000,
                  gain_im=-9000, limit=0x0A5A5), uniform_errors(r, 100000), random_clamps(r, 0.3)),
        (BASE.but(length=512, entry_log2=1, advance=10, delay=0, smooth=1, leak=4, gain_re=-700,
                  gain_im=32767), full_errors(r), random_clamps(r, 0.1)),
        (BASE.but(length=1024, advance=1, delay=0, smooth=1, leak=1, gain_re=0, gain_im=0),
         full_errors(r), random_clamps(r, 0.1)),
        (BASE.but(length=1, advance=63, delay=0, smooth=1, leak=2, gain_re=32767, gain_im=-32768),
         full_errors(r), random_clamps(r, 0.1)),
        (BASE.but(length=64, advance=0, delay=1, leak=5, gain_re=1000, gain_im=1000, limit=0),
         uniform_errors(r, 5000), random_clamps(r, 0.1)),
        (BASE.but(length=1024, learn=0, advance=0, delay=0), uniform_errors(r, 5000),
         random_clamps(r, 0.1)),
    ]
    previous = 0
    d.churn = True
    for bank, errors, clamps in chain:
        d.error_source, d.clamp_source = errors, clamps
        d.trigger(bank)
        d.tick(1)
        d.expect(d.accepted(), "learning chain trigger accepted")
        d.readback(range(previous))
        d.run_through()
        d.wait_reads()
        if bank.learn:
            d.expect(d.model.pending, "learning chain pulse clean")
        previous = bank.length if bank.learn else 0
    d.churn = False
    d.clamp_source = lambda m: 0


def error_limits(d):
    """FF_ERR_LIMIT at zero, at the error's magnitude, above it, and in a pulse that does not learn."""
    r = d.rng
    small = uniform_errors(r, 900)

    def spike(frames, value):
        return lambda m: (value, r.randint(-900, 900)) if m in frames else small(m)

    # one frame far above the limit
    d.trigger(BASE.but(length=16, advance=2, delay=1, err_limit=1000))
    d.tick(1)
    m0 = d.pulse().m0
    d.error_source = spike({m0 + 1 + 12}, 50000)
    d.run_through()
    d.expect(d.model.cause == ff_law.CAUSE_ERR_LIMIT and not d.model.pending,
             "error limit drops the pulse")
    d.trigger(BASE.but(learn=0))
    d.tick(1)
    d.run_through()

    # -2^18 against the largest limit, smoothed over four-frame entries
    d.error_source = small
    d.trigger(BASE.but(length=6, entry_log2=2, advance=0, delay=0, smooth=1, err_limit=ERROR_MAX))
    d.tick(1)
    m0 = d.pulse().m0
    d.error_source = lambda m: ((ERROR_MIN, ERROR_MIN) if m0 + 8 <= m < m0 + 20 else small(m))
    d.run_through()
    d.expect(d.model.cause == ff_law.CAUSE_ERR_LIMIT, "error of -2^18 above the largest limit")

    # the largest error equal to the largest limit is not above it
    d.error_source = small
    d.trigger(BASE.but(length=16, entry_log2=2, advance=0, delay=0, smooth=1, err_limit=ERROR_MAX,
                       gain_re=1, gain_im=0))
    d.tick(1)
    m0 = d.pulse().m0
    d.error_source = lambda m: ((ERROR_MAX, ERROR_MAX) if m0 + 4 <= m < m0 + 20 else small(m))
    d.run_through()
    d.expect(d.model.pending, "error equal to the limit kept")

    # the last entry's smoothed error, complete only in the tail, and an entry of the observation
    for smooth, entry in ((1, 8 + 3), (0, 8 + 1)):
        d.error_source = small
        d.trigger(BASE.but(length=8, advance=3, delay=2, smooth=smooth, err_limit=2000))
        d.tick(1)
        p = d.pulse()
        d.error_source = spike({p.m0 + 2 + entry}, -30000)
        d.run_through()
        d.expect(d.model.cause == ff_law.CAUSE_ERR_LIMIT, "error limit from an observation entry")
        d.trigger(BASE.but(learn=0))
        d.tick(1)
        d.run_through()

    # a limit of zero, and a pulse that does not learn, never drop for the error
    d.trigger(BASE.but(length=16, err_limit=0))
    d.tick(1)
    d.error_source = full_errors(r)
    d.run_through()
    d.expect(d.model.pending, "no error limit at zero")
    d.trigger(BASE.but(length=16, learn=0, err_limit=5))
    d.tick(1)
    d.run_through()
    d.expect(d.model.cause == 0, "no error limit without learning")
    d.error_source = small


def pulse_timing(d):
    """Triggers in every frame phase, at the shortest period and one frame before it."""
    d.error_source = uniform_errors(d.rng, 3000)
    for phase in range(4):
        bank = BASE.but(length=5, advance=1, delay=[0, 1, 0, 3][phase], entry_log2=phase % 2)
        d.tick(7)
        d.to_phase(phase)
        d.trigger(bank)
        d.tick(1)
        d.expect(d.accepted(), "timing trigger accepted")
        p = d.pulse()
        d.run_to(p.start + FRAME_CLOCKS * (p.frames - 1))
        d.trigger(bank)
        d.tick(1)
        d.expect(not d.accepted(), "trigger one frame before the shortest period refused")
        if d.clock <= p.end:
            d.run_to(p.end)
            d.trigger(bank)
            d.tick(1)
            d.expect(not d.accepted(), "trigger in the last clock of the tail refused")
        d.run_to(p.start + FRAME_CLOCKS * p.frames)
        half = d.model.active
        d.trigger(bank)
        d.tick(1)
        d.expect(d.accepted() and d.model.active != half, "trigger at the shortest period swaps")
        d.run_through()
        d.expect(d.model.pending, "clean pulse pending")
        d.trigger(bank.but(learn=0))
        d.tick(1)
        d.expect(d.accepted(), "trigger in the clock after the tail accepted")
        d.run_through()


def cause_clock(d, situation):
    """Clock at which a cause lands in the given phase of the running pulse."""
    p = d.pulse()
    n = p.bank.frames_per_entry
    first = {"delay": 0, "play": p.bank.delay,
             "observation": p.bank.delay + p.bank.length * n,
             "tail": p.frames - ff_law.TAIL_FRAMES}[situation]
    frames = {"delay": p.bank.delay, "play": p.bank.length * n,
              "observation": (p.bank.advance + 1) * n, "tail": ff_law.TAIL_FRAMES}[situation]
    frame = first + d.rng.randrange(frames)
    return FRAME_CLOCKS * (p.m0 + frame) + ff_law.FRAME_START + d.rng.randrange(FRAME_CLOCKS)


def apply_cause(d, cause):
    if cause == "RF pulse end":
        d.stop_rf()
    elif cause == "trip":
        d.set_trip(1)
    elif cause == "mode":
        d.set_iq(0)
    elif cause == "hold":
        d.set_hold(1)
    elif cause == "clear":
        d.clear()
    elif cause == "disable":
        d.set_enable(0)
    elif cause == "ratio":
        d.ratio()


def release_cause(d, cause):
    if cause == "trip":
        d.set_trip(0)
    elif cause == "mode":
        d.set_iq(1)
    elif cause == "hold":
        d.set_hold(0)
    elif cause == "clear":
        d.wait_clear()
    elif cause == "disable":
        d.set_enable(1)
    d.tick(3)


def learned_pending(d):
    d.trigger(BASE)
    d.tick(1)
    d.expect(d.accepted(), "setup pulse accepted")
    d.run_through()
    d.expect(d.model.pending, "setup pulse pending")


def drop_causes(d):
    """Every cause during each phase, while pending and in the accepting clock."""
    d.error_source = uniform_errors(d.rng, 4000)
    d.clamp_source = random_clamps(d.rng, 0.05)
    causes = ["trip", "mode", "hold", "clear", "disable", "ratio"]
    for cause in causes:
        for situation in ["delay", "play", "observation", "tail", "last", "pending", "after"]:
            learned_pending(d)
            half = d.model.active
            if situation == "pending":
                d.tick(d.rng.randrange(1, 30))
                apply_cause(d, cause)
                d.tick(1)
                d.expect(not d.model.pending, f"{cause} drops the pending half")
                release_cause(d, cause)
            else:
                d.trigger(BASE)
                d.tick(1)
                d.expect(d.model.active != half, "swap before the cause")
                p = d.pulse()
                if situation == "last":
                    at = p.end
                elif situation == "after":
                    at = p.end + 1
                else:
                    at = cause_clock(d, situation)
                d.run_to(at)
                apply_cause(d, cause)
                d.tick(1)
                d.coverage[f"{cause} in {situation}"] += 1
                if cause == "clear":
                    release_cause(d, cause)
                else:
                    d.run_to(max(d.clock, p.end + 1))
                    release_cause(d, cause)
                d.expect(not d.model.pending, f"{cause} leaves nothing pending")
            # the next pulse plays the half that was active
            active = d.model.active
            d.trigger(BASE.but(learn=0))
            d.tick(1)
            d.expect(d.accepted() and d.model.active == active, "no swap after a drop")
            d.run_through()

    # causes in the accepting clock
    for cause in causes:
        learned_pending(d)
        half = d.model.active
        d.set_bank(BASE.but(learn=0))
        d.tick(5)
        apply_cause(d, cause)
        d.trigger()
        d.tick(1)
        if cause == "hold":
            d.set_hold(0)
        d.expect(not d.model.pending and d.model.active == half,
                 f"{cause} in the accepting clock drops the pending half")
        d.expect(d.accepted() == (cause in ("hold", "ratio")), f"{cause} in the accepting clock")
        if d.accepted():
            d.expect(d.model.cause == 0, "cause of the accepting clock not kept")
            d.run_through()
        else:
            d.run_to(d.pulse().end + 1)
        release_cause(d, cause)

    # a change into I/Q lets the trigger of its clock in, and is not kept
    d.set_iq(0)
    d.tick(3)
    d.set_iq(1)
    d.trigger(BASE.but(learn=0))
    d.tick(1)
    d.expect(d.accepted() and d.model.cause == 0, "change into I/Q in the accepting clock")
    d.run_through()

    # a hold of one clock at the accepting clock only
    learned_pending(d)
    d.set_hold(1)
    d.trigger(BASE.but(learn=0))
    d.tick(1)
    d.set_hold(0)
    d.expect(d.accepted() and d.model.cause == 0, "hold of the accepting clock alone")
    d.run_through()

    # a stop in the clock after a swap keeps the swapped table
    for cause in ["trip", "disable", "clear"]:
        learned_pending(d)
        half = d.model.active
        d.trigger(BASE)
        d.tick(1)
        apply_cause(d, cause)
        d.tick(1)
        d.expect(d.model.active != half and not d.model.running(d.clock),
                 f"{cause} after a swap stops the new pulse")
        if cause != "clear":
            d.run_to(d.pulse().end + 1)
        release_cause(d, cause)
        d.trigger(BASE.but(learn=0))
        d.tick(1)
        d.run_through()

    # a copy that clears enable in the clock after the trigger
    d.trigger(BASE.but(learn=0))
    d.tick(1)
    d.set_enable(0)
    d.tick(1)
    d.expect(d.model.cause == ff_law.CAUSE_DISABLE, "disable in the clock after the trigger")
    d.run_to(d.pulse().end + 1)
    d.set_enable(1)
    d.tick(2)

    # a pending half that a cause dropped still records causes up to the next accepted trigger
    for first, second in (("ratio", "trip"), ("hold", "disable"), ("mode", "ratio")):
        learned_pending(d)
        d.tick(6)
        apply_cause(d, first)
        d.tick(1)
        release_cause(d, first)
        d.tick(10)
        apply_cause(d, second)
        d.tick(1)
        release_cause(d, second)
        d.expect(d.model.cause == CAUSE_BITS[first] | CAUSE_BITS[second],
                 "causes after a dropped pending half")
        d.trigger(BASE.but(learn=0))
        d.tick(1)
        d.run_through()

    # a pulse without learning records a cause up to its last clock and none after it
    for offset in (0, 1):
        d.trigger(BASE.but(learn=0))
        d.tick(1)
        d.run_to(d.pulse().end + offset)
        d.ratio()
        d.tick(1)
        d.expect(d.model.cause == (0 if offset else ff_law.CAUSE_RATIO), "cause after the tail")
        d.tick(4)

    # causes while idle with nothing pending change nothing
    for cause in ["trip", "mode", "hold", "disable", "ratio"]:
        apply_cause(d, cause)
        d.tick(2)
        release_cause(d, cause)
    d.expect(d.model.cause == 0, "no cause recorded while idle")


def refusals(d):
    """Trigger refusals and ignores, write acceptance and the Q word latch."""
    d.error_source = uniform_errors(d.rng, 4000)

    # refused in every phase
    d.trigger(BASE.but(learn=0, length=6, delay=3, advance=1))
    d.tick(1)
    p = d.pulse()
    for situation in ["delay", "play", "observation", "tail"]:
        d.run_to(max(d.clock + 2, cause_clock(d, situation)))
        d.trigger()
        d.tick(1)
        d.expect(not d.accepted(), f"trigger refused in {situation}")
    d.run_through()

    # ignored without enable, refused while tripped or not in I/Q
    d.set_enable(0)
    d.tick(2)
    d.trigger()
    d.tick(3)
    d.set_trip(1)
    d.tick(3)
    d.trigger()
    d.tick(3)
    d.set_enable(1)
    d.tick(3)
    d.trigger()
    d.tick(3)
    d.set_trip(0)
    d.tick(3)
    d.set_iq(0)
    d.tick(3)
    d.trigger()
    d.tick(3)
    d.other_mode()
    d.tick(3)
    d.trigger()
    d.tick(3)
    d.set_iq(1)
    d.tick(3)

    # a trigger during a table write's wait states is refused, and after it accepted
    for offset in range(ff_law.WINDOW_WAITS + 2):
        d.write(40 + offset, 0, 1000 + offset)
        d.tick(offset)
        d.trigger(BASE.but(learn=0, length=2, advance=0, delay=0))
        d.tick(1)
        accepted = d.accepted()
        d.expect(accepted == (offset > ff_law.WINDOW_WAITS), "trigger against a table write")
        if accepted:
            d.run_through()
        d.run_to(d.access_free)
        d.write(40 + offset, 1, 2000 + offset)
        d.tick(ACCESS_SPACING)

    # writes refused in every phase, accepted while pending and landing in both halves
    d.trigger(BASE.but(length=8, delay=3))
    d.tick(1)
    p = d.pulse()
    for situation in ["delay", "play", "observation", "tail"]:
        d.run_to(max(d.access_free, cause_clock(d, situation)))
        d.write(300, d.rng.randint(0, 1), 0x5555)
        d.tick(1)
    d.run_through()
    d.expect(d.model.pending, "pending before the host write")
    d.run_to(d.access_free)
    d.write(900, 0, 0x0BADCAFE)
    d.tick(ACCESS_SPACING)
    d.write(900, 1, -0x0BADCAFE)
    d.tick(ACCESS_SPACING)
    d.write(3, 0, 0x13579)  # inside the pending half's length
    d.tick(ACCESS_SPACING)
    d.write(3, 1, -0x13579)
    d.tick(ACCESS_SPACING)
    d.trigger(BASE.but(learn=1, length=8))
    d.tick(1)
    d.readback([900, 3])
    d.run_through()
    d.wait_reads()
    d.trigger(BASE.but(learn=0, length=8))
    d.tick(1)
    d.readback([900, 3])
    d.wait_reads()
    d.run_through()

    # the latch across a swap, kept by a refused write
    learned_pending(d)
    d.run_to(d.access_free)
    d.read(5, 0)
    d.tick(ACCESS_SPACING)
    d.trigger(BASE.but(learn=0, length=200))
    d.tick(1)
    d.run_to(d.access_free)
    d.write(6, 1, 99)
    d.tick(ACCESS_SPACING)
    d.read(5, 1)  # the latched Q word of the old table
    d.tick(ACCESS_SPACING)
    d.read(5, 0)
    d.tick(ACCESS_SPACING)
    d.read(6, 0)
    d.tick(ACCESS_SPACING)
    d.read(5, 1)  # not the entry read last, so the RAM
    d.tick(ACCESS_SPACING)
    d.read(6, 1)
    d.tick(ACCESS_SPACING)
    d.read(6, 1)
    d.tick(ACCESS_SPACING)
    d.run_through()

    # an accepted write drops the latch
    learned_pending(d)
    d.run_to(d.access_free)
    d.read(7, 0)
    d.tick(ACCESS_SPACING)
    d.trigger(BASE.but(learn=0))
    d.tick(1)
    d.run_through()
    d.run_to(d.access_free)
    d.write(100, 0, 12)
    d.tick(ACCESS_SPACING)
    d.read(7, 1)
    d.tick(ACCESS_SPACING)

    # reads started in the clocks around a swap
    for delta in range(-2, 8):
        learned_pending(d)
        d.run_to(d.access_free + 10)
        k = d.rng.randrange(8)
        if delta < 0:
            d.trigger(BASE.but(learn=0))
            d.tick(-delta)
            d.read(k, 0)
        else:
            d.read(k, 0)
            d.tick(delta)
            d.trigger(BASE.but(learn=0))
        d.tick(1)
        d.run_to(d.access_free)
        d.read(k, 1)
        d.tick(ACCESS_SPACING)
        d.read(k, 0)
        d.tick(ACCESS_SPACING)
        d.read(k, 1)
        d.tick(ACCESS_SPACING)
        d.run_through()


def pulsed_learned_pending(d):
    d.trigger(BASE, sequencer=1)
    d.tick(1)
    d.expect(d.accepted(), "setup pulse accepted with the sequencer")
    d.run_through()
    d.expect(d.model.pending, "setup pulse pending in pulsed operation")


def pulsed_operation(d):
    """Triggers with and without the sequencer's accept, and RF pulse ends against every phase."""
    d.error_source = uniform_errors(d.rng, 4000)
    d.clamp_source = random_clamps(d.rng, 0.05)
    d.set_pulsed(1)
    d.tick(3)

    # refused unless the sequencer accepts, in every frame phase
    for phase in range(4):
        d.to_phase(phase)
        refused = d.counts["refused"]
        d.trigger(BASE.but(learn=0, length=3))
        d.tick(1)
        d.expect(not d.accepted() and d.counts["refused"] == refused + 1,
                 "trigger refused without the sequencer")
        d.tick(5)
        d.to_phase(phase)
        d.trigger(sequencer=1)
        d.tick(1)
        d.expect(d.accepted(), "trigger accepted with the sequencer")
        d.run_through()

    # a disabled feedforward ignores the trigger the sequencer refuses or takes
    d.set_enable(0)
    d.tick(2)
    for sequencer in (0, 1):
        refused = d.counts["refused"]
        d.trigger(sequencer=sequencer)
        d.tick(1)
        d.expect(not d.accepted() and d.counts["refused"] == refused, "disabled feedforward ignores")
        d.tick(3)
    d.set_enable(1)
    d.tick(3)

    # the sequencer accepts and the feedforward refuses on its own conditions
    d.trigger(BASE.but(learn=0, length=30), sequencer=1)
    d.tick(1)
    d.tick(d.rng.randrange(4, 60))
    d.trigger(sequencer=1)
    d.tick(1)
    d.expect(not d.accepted() and d.model.running(d.clock), "sequencer accept while a pulse runs")
    d.run_through()
    d.set_iq(0)
    d.tick(3)
    d.trigger(sequencer=1)
    d.tick(1)
    d.expect(not d.accepted(), "RF pulse without feedforward outside I/Q")
    d.set_iq(1)
    d.tick(3)
    d.run_to(d.access_free)
    d.write(60, 0, 321)
    d.tick(3)
    d.trigger(sequencer=1)
    d.tick(1)
    d.expect(not d.accepted(), "sequencer accept during a table write")
    d.run_to(d.access_free)
    d.write(60, 1, -321)
    d.tick(ACCESS_SPACING)

    # an RF pulse end drops a running pulse in every phase, after a swap
    for situation in ["delay", "play", "observation", "tail", "last", "after"]:
        pulsed_learned_pending(d)
        half = d.model.active
        d.trigger(BASE, sequencer=1)
        d.tick(1)
        d.expect(d.model.active != half, "swap before the RF pulse end")
        p = d.pulse()
        at = {"last": p.end, "after": p.end + 1}.get(situation) or cause_clock(d, situation)
        d.run_to(at)
        d.rf_end()
        d.tick(1)
        if situation == "after":
            d.expect(d.model.pending and d.model.cause == 0,
                     "RF pulse end after a clean pulse keeps the pending half")
        else:
            d.expect(d.model.cause == ff_law.CAUSE_PULSE and not d.model.pending
                     and not d.model.running(d.clock), f"RF pulse end in {situation}")
        d.run_to(max(d.clock, p.end + 1) + 3)
        active = d.model.active
        d.trigger(BASE.but(learn=0), sequencer=1)
        d.tick(1)
        d.expect(d.accepted() and d.model.active == active ^ (situation == "after"),
                 "swap only after a clean pulse")
        d.run_through()

    # The specification's length bound, with the RF pulse ending on its own. A
    # dropped pulse does not learn, because the lengths differ and it would leave
    # unknown entries beyond the next learned length.
    for phase in range(4):
        for spare in (0, 1):
            rf_delay = d.rng.randrange(4)
            bank = BASE.but(learn=spare, delay=d.rng.randrange(4), length=d.rng.randint(2, 12),
                            advance=d.rng.randrange(3), entry_log2=d.rng.randrange(2))
            duration = ff_law.pulse_frames(bank) - 1 - rf_delay - 1 + spare
            d.tick(5)
            d.to_phase(phase)
            d.trigger(bank, sequencer=1)
            d.tick(1)
            d.run_to(ff_law.rf_pulse_end(d.clock - 1, rf_delay, duration))
            d.expect(ff_law.fits_rf_pulse(bank, rf_delay, duration) == bool(spare)
                     and d.model.running(d.clock) != bool(spare), "length bound")
            d.rf_end()
            d.tick(1)
            d.expect(d.model.pending if spare else d.model.cause == ff_law.CAUSE_PULSE,
                     "feedforward pulse within its RF pulse" if spare
                     else "feedforward pulse one frame too long")
            d.tick(3)

    # a trip or a change out of pulsed operation in the clock of the RF pulse end
    for cause in ["trip", "leave"]:
        d.trigger(BASE.but(learn=0, length=20), sequencer=1)
        d.tick(1)
        d.run_to(cause_clock(d, "play"))
        if cause == "trip":
            d.set_trip(1)
        else:
            d.set_pulsed(0)
        d.rf_end()
        d.tick(1)
        both = (ff_law.CAUSE_TRIP if cause == "trip" else ff_law.CAUSE_MODE) | ff_law.CAUSE_PULSE
        d.expect(d.model.cause == both, f"RF pulse end with a {cause}")
        d.run_to(d.pulse().end + 1)
        if cause == "trip":
            d.set_trip(0)
        else:
            d.trigger(BASE.but(learn=0))
            d.tick(1)
            d.expect(d.accepted(), "trigger in CW without the sequencer")
            d.run_through()
            d.set_pulsed(1)
        d.tick(3)

    # an RF pulse end while idle, and in a pulse taken in the clock that leaves pulsed operation
    d.tick(3)
    d.rf_end()
    d.tick(1)
    d.expect(d.model.cause == 0, "RF pulse end while idle")
    d.set_pulsed(0)
    d.trigger(BASE.but(learn=0, length=10))
    d.tick(1)
    d.expect(d.accepted(), "trigger in the clock that leaves pulsed operation")
    d.run_to(cause_clock(d, "play"))
    d.rf_end()
    d.tick(1)
    d.expect(d.model.cause == ff_law.CAUSE_PULSE, "RF pulse end in a pulse started in CW")
    d.run_to(d.pulse().end + 1)
    d.tick(3)


def throughput(d):
    """One-frame entries over the whole table, triggers at the shortest period, reads every 8 clocks."""
    d.error_source = uniform_errors(d.rng, 6000)
    d.clamp_source = random_clamps(d.rng, 0.02)
    bank = BASE.but(length=1024, advance=0, delay=0, leak=3, gain_re=9000, gain_im=-4000, smooth=1)
    start = None
    for index in range(4):
        if start is not None:
            d.run_to(start + FRAME_CLOCKS * d.pulse().frames)
        d.trigger(bank)
        d.tick(1)
        d.expect(d.accepted(), "trigger at the shortest period accepted")
        start = d.clock - 1
        for _ in range(ff_law.pulse_frames(bank) // 2):
            k = d.rng.randrange(ENTRIES)
            d.reads.append((k, 0))
            d.reads.append((k, 1))
        d.coverage["full-table pulses"] += 1
    d.run_through()
    d.reads.clear()
    d.run_to(d.access_free)
    d.clamp_source = lambda m: 0


def clear_command(d):
    """A clear during learning, requests while busy, and both halves read back whole."""
    d.error_source = uniform_errors(d.rng, 6000)
    d.trigger(BASE.but(length=1024, advance=3, delay=0, gain_re=30000, gain_im=30000))
    d.tick(1)
    d.run_to(d.pulse().m0 * FRAME_CLOCKS + 2000)
    d.read(11, 0)
    d.tick(ACCESS_SPACING + 1)
    d.clear()
    d.trigger()  # in the command clock
    d.tick(1)
    d.expect(d.model.cause == ff_law.CAUSE_CLEAR, "clear stops the pulse")
    d.read(11, 1)
    d.tick(ACCESS_SPACING + 1)
    d.clear()  # ignored while busy
    d.trigger()
    d.tick(1)
    d.write(12, 0, 55)
    d.tick(ACCESS_SPACING)
    d.read(13, 0)
    d.tick(ACCESS_SPACING)
    d.trigger()
    d.tick(1)
    d.wait_clear()

    # the clear dropped the latch, and the read while busy latched nothing
    d.read(11, 1)
    d.tick(ACCESS_SPACING)
    d.read(13, 1)
    d.tick(ACCESS_SPACING)
    d.readback(range(ENTRIES))
    d.wait_reads()
    d.trigger(BASE.but(length=1, advance=0, delay=0))
    d.tick(1)
    d.run_through()
    d.trigger(BASE.but(learn=0, length=1, advance=0, delay=0))
    d.tick(1)
    d.readback(range(ENTRIES))
    d.wait_reads()
    d.run_through()

    # the held I word outlives the clear
    d.write(20, 1, 77)
    d.tick(ACCESS_SPACING)
    d.read(20, 0)
    d.tick(ACCESS_SPACING)


def to_half(d, half):
    """Leave the given half active with another pending."""
    learned_pending(d)
    if d.model.active != half:
        d.trigger(BASE)
        d.tick(1)
        d.run_through()
    d.expect(d.model.active == half and d.model.pending, "pending with the half active")


def reset_in_pulse(d):
    """Reset in a pulse or with a pending half, half 1 active, then a request at once."""
    d.error_source = uniform_errors(d.rng, 6000)
    for request in ["read", "write", "trigger"]:
        to_half(d, 0)
        if request == "write":
            d.trigger(BASE)
            d.tick(1)
            d.run_through()
            d.tick(d.rng.randrange(4, 40))
            d.expect(d.model.active == 1 and d.model.pending, "pending in half 1 before the reset")
        else:
            d.trigger(BASE.but(length=40))
            d.tick(1)
            d.run_to(d.pulse().m0 * FRAME_CLOCKS + 60 + d.rng.randrange(4))
            d.expect(d.model.active == 1 and d.model.running(d.clock), "pulse before the reset")
        d.reset()
        if request == "read":
            d.read(4, 0)
        elif request == "write":
            d.write(4, 1, 4444)
        else:
            d.trigger(BASE)
        d.tick(1)
        d.trigger(BASE)
        d.tick(1)
        d.wait_clear()
        d.readback(d.rng.sample(range(ENTRIES), 48) + list(range(9)))
        d.wait_reads()

    # the held I word is zero after reset
    d.write(9, 1, 999)
    d.tick(ACCESS_SPACING)
    d.read(9, 0)
    d.tick(ACCESS_SPACING)
    d.read(9, 1)
    d.tick(ACCESS_SPACING)

    # the other half after the reset
    d.trigger(BASE.but(length=1, advance=0, delay=0))
    d.tick(1)
    d.run_through()
    d.trigger(BASE.but(learn=0, length=1, advance=0, delay=0))
    d.tick(1)
    d.readback(d.rng.sample(range(1, ENTRIES), 48) + list(range(1, 9)))
    d.wait_reads()
    d.run_through()


def soak(d, clocks):
    """Random banks, triggers, causes and window accesses."""
    r = d.rng
    end = d.clock + clocks
    d.error_source = full_errors(r)
    d.clamp_source = random_clamps(r, 0.1)
    taken = Counter()
    while d.clock < end:
        state = d.save()
        # pulsed operation about a fifth of the time, so CW keeps most of the learning
        action = r.choices(["trigger", "cause", "access", "write", "pulsed"],
                           [6, 1, 4, 1, 0.4 if d.pulsed else 0.1])[0]
        reached = []
        # entries that a dropped pulse may have written are written again by the host
        unknown = [k for k in range(32) if None in (d.model.table[0][k], d.model.table[1][k])]
        if unknown and not d.model.running(d.clock) and d.model.busy(d.clock) is False:
            action = "repair"
        try:
            if action == "repair":
                d.run_to(d.access_free)
                d.write(unknown[0], 0, r.getrandbits(32))
                d.tick(ACCESS_SPACING)
                d.write(unknown[0], 1, r.getrandbits(32))
            elif action == "trigger":
                bank = BASE.but(learn=int(r.random() < 0.7), smooth=r.randint(0, 1),
                                entry_log2=r.choice([0, 0, 1, 2, 3]), length=r.randint(1, 24),
                                delay=r.randint(0, 9), advance=r.randint(0, 4),
                                gain_re=r.randint(-32768, 32767), gain_im=r.randint(-32768, 32767),
                                leak=r.randint(0, 14), limit=r.choice([0x1FFFF, r.randint(0, 0x1FFFF)]),
                                err_limit=r.choice([0, 0, 0, r.randint(1, ERROR_MAX)]))
                # An RF pulse around the length of the feedforward pulse, which may outlast
                # it. Its end comes after this step and cannot be taken back, so the pulse
                # has no error limit, whose cause clock the model leaves open.
                sequencer = d.pulsed and d.rf_end_at is None and not d.trip and r.random() < 0.9
                if sequencer:
                    bank = bank.but(err_limit=0)
                d.trigger(bank, sequencer=int(sequencer))
                if sequencer:
                    rf_delay = r.randrange(4)
                    duration = max(1, ff_law.pulse_frames(bank) - 1 - rf_delay + r.randint(-2, 4))
                    d.rf_end_at = ff_law.rf_pulse_end(d.clock, rf_delay, duration)
                    reached.append("sequencer accepts")
            elif action == "pulsed":
                d.set_pulsed(1 - d.pulsed)
                reached.append("pulsed changes")
            elif action == "cause":
                cause = r.choice(["trip", "mode", "hold", "disable", "ratio", "ratio", "clear",
                                  "RF pulse end"])
                if cause == "RF pulse end" and d.rf_end_at is None:
                    raise ff_law.ScenarioError("no RF pulse to stop")
                if cause == "clear" and r.random() > 0.1:
                    raise ff_law.ScenarioError("clears kept rare")
                apply_cause(d, cause)
                if r.random() < 0.5 and cause == "mode":
                    d.tick(r.randint(1, 6))
                    d.other_mode()
                d.tick(r.choice([1, 2, 5, 30]))
                if cause != "ratio":
                    release_cause(d, cause)
                taken[cause] += 1
            elif d.clock >= d.access_free:
                d.access(int(action == "write"), r.randrange(32), r.randint(0, 1), r.getrandbits(32))
            d.tick(r.choice([1, 2, 3, 5, 8, 20, 60, 150]))
            taken[action] += 1
            taken.update(reached)
        except ff_law.ScenarioError:
            d.restore(state)
            taken["taken back"] += 1
            d.tick(1)
    while d.model.running(d.clock) or d.model.busy(d.clock) is not False:
        d.tick(1)
    d.coverage.update({f"soak {name}": count for name, count in taken.items()})


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    d = Driver(args.output, args.seed)
    values = [(table_value(d.rng, k), table_value(d.rng, k)) for k in range(ENTRIES)]
    steps = [power_up, lambda d: fill(d, values), learning_chain, error_limits, pulse_timing,
             drop_causes, refusals, pulsed_operation, throughput, clear_command, reset_in_pulse]
    for run in steps:
        run(d)
        d.tick(20)
    directed = Counter(d.counts)
    soak(d, 160000)
    d.finish()

    soaked = d.counts - directed
    counts = ", ".join(f"{name} {count}" for name, count in sorted(directed.items()))
    print(f"stimulus: {counts}")
    print("soak: " + ", ".join(f"{name} {count}" for name, count in sorted(soaked.items())))
    print(f"scenario checks: {sum(d.coverage.values())} in {len(d.coverage)} kinds")
    law = ", ".join(f"{name} {count}" for name, count in sorted(d.law.items()))
    print(f"learning law: {law}")
    print("stops: " + ", ".join(f"{name} {d.stops[name]}" for name in STOP_MINIMUMS))
    missing = [name for name, least in LAW_MINIMUMS.items() if d.law[name] < least]
    missing += [name for name, least in COUNT_MINIMUMS.items() if directed[name] < least]
    missing += [name for name in SCENARIO_MINIMUMS if not d.coverage[name]]
    missing += [f"stop on {name}" for name in STOP_MINIMUMS if not d.stops[name]]
    if directed["unknown reads"] or directed["unknown values"]:
        missing.append("known table values")
    if soaked["learned"] < 80 or soaked["dropped"] < 80 or soaked["unknown values"] > soaked["played"] // 100:
        missing.append("soak")
    if soaked["RF pulse ends in a pulse"] < 10:
        missing.append("RF pulse ends in the soak")
    if missing:
        sys.exit("stimulus falls short of: " + ", ".join(missing))


if __name__ == "__main__":
    main()
