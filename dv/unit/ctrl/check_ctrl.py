#!/usr/bin/env python3
import argparse
import copy
import sys
from bisect import bisect_right
from collections import defaultdict
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from ub_model import ctrl  # noqa: E402

TURN = 1 << 18
HALF = 1 << 15
FRAC = 1 << 16
FULL_SCALE = (1 << 17) - 1
IQ_LATENCY = 9
AP_LATENCY = 7
# A/P and SEL drive of frame m in clock 4m + 50, its detector output in 4m + 35
# and the loop's output in 4m + 42
POLAR_TO_IQ_LATENCY = 8
UPCONV_DEPTH = 4  # clocks from a drive to the DAC record that shows it
# Clocks after the input in which a frame's own integrators I(m) can be read
IQ_INTEGRATOR_OFFSET = 7
AP_INTEGRATOR_OFFSET = 6
ROUND_BOUND = 0.5 + 1e-6  # drive against the unrounded model
CONVERT_BOUND = 3.0  # polar to I/Q against the float model, per component
BUMPLESS_MARGIN = 0.001 * FULL_SCALE
# The specification's 32 clocks in I/Q mode, and our budget of 51 in
# amplitude/phase mode and SEL, less the clocks before the controller's input
# and the upconverter's 4. The input is the sum y in I/Q mode (17 clocks), its
# detector output in amplitude/phase mode (32) and the own cavity's detector
# output in SEL (31).
IQ_LATENCY_LIMIT = 11
AP_LATENCY_LIMIT = 15
SEL_LATENCY_LIMIT = 16
OWN_LEAD = 1  # the own cavity's detector output comes one clock before the sum's

BANK_NAMES = ["mode", "sp_amp", "sp_phase", "ramp_amp_step", "ramp_phase_step", "kp_re",
              "kp_im", "ki_re", "ki_im", "ap_kp_amp", "ap_kp_phase", "ap_ki_amp",
              "ap_ki_phase", "int_limit", "out_limit", "sel_phase", "sel_delay", "sel_min_amp"]
MODE_NAMES = {0: "I/Q", 1: "A/P", 2: "SEL"}
# SEL_FREQ and every bank field of an A/P or SEL frame are taken in clock 4m + 31,
# four clocks before its detector output
SAMPLE_OFFSET = 4
SAMPLE_CLOCK = 31
# Bank fields of an A/P or SEL frame and the model attributes that hold them
AP_FIELDS = {"ap_kp_amp": "kp_amp", "ap_kp_phase": "kp_phase", "ap_ki_amp": "ki_amp",
             "ap_ki_phase": "ki_phase", "int_limit": "int_limit", "out_limit": "out_limit"}
AP_SCALES = {"ap_kp_amp": 1024, "ap_kp_phase": 1024, "ap_ki_amp": 65536, "ap_ki_phase": 65536,
             "int_limit": 1, "out_limit": 1}
SEL_AMP_FIELDS = ("ap_kp_amp", "ap_ki_amp", "int_limit", "out_limit")
SEL_PHASE_FIELDS = ("sel_phase", "ramp_phase_step", "sel_delay", "sel_min_amp")
SEL_DELAY_SHIFT = 22
TABLE_UNIT = 1 << 14  # feedforward table LSB is 2^-14 drive LSB
ERROR_OFFSET = 1  # loop error of a frame in the clock after its cavity sample
FRAME_CLOCKS = 4


def loop_phase(clock):
    # The controller's frame phase, one clock behind the true timing
    return (clock - 1) % 4


def _clamp(value, limit):
    return min(max(value, -limit), limit)


class TableIqController(ctrl.IqController):
    # The I/Q loop with the feedforward table value added before the output
    # clamp. The clamp and the anti-windup act on the sum.
    def step(self, e, table=0j):
        e = complex(e)
        raw = self.kp * e + self.integrator + complex(table)
        self.raw = raw
        u = complex(_clamp(raw.real, self.out_limit), _clamp(raw.imag, self.out_limit))
        increment = self.ki * e
        self.steps = (increment.real, increment.imag)
        self.before = (self.integrator.real, self.integrator.imag)
        self.sums = []
        parts = []
        for integrator, step, total in ((self.integrator.real, increment.real, raw.real),
                                        (self.integrator.imag, increment.imag, raw.imag)):
            if (total > self.out_limit and step > 0) or (total < -self.out_limit and step < 0):
                step = 0.0
            self.sums.append(integrator + step)
            parts.append(_clamp(integrator + step, self.int_limit))
        self.integrator = complex(*parts)
        return u


class Dump:
    # A follower's loop, and a pulsed one that the sequencer holds, is held
    # exactly as a tripped one, so trips, the follower role and the pulse hold
    # join in one hold, which self.trips lists by its edges
    def __init__(self, path):
        self.records = defaultdict(dict)
        self.banks = []
        self.trip_inputs = []
        self.followers = []
        self.pulse_holds = []
        self.pulsed_levels = []
        for line in Path(path).read_text().splitlines():
            fields = line.split()
            kind, clock, values = fields[0], int(fields[1]), [int(v) for v in fields[2:]]
            if kind == "B":
                self.banks.append((clock, dict(zip(BANK_NAMES, values))))
            elif kind == "T":
                self.trip_inputs.append((clock, values[0]))
            elif kind == "W":
                self.followers.append((clock, values[0]))
            elif kind == "H":
                self.pulse_holds.append((clock, values[0]))
            elif kind == "N":
                self.pulsed_levels.append((clock, values[0]))
            else:
                self.records[kind][clock] = values
        self.bank_clocks = [clock for clock, _ in self.banks]
        self.trips = self.hold_edges()

    def hold_edges(self):
        changes = defaultdict(dict)
        for clock, level in self.trip_inputs:
            changes[clock]["trip"] = level
        for clock, level in self.followers:
            changes[clock]["follower"] = level
        for clock, level in self.pulse_holds:
            changes[clock]["pulse"] = level
        levels = {"trip": 0, "follower": 0, "pulse": 0}
        hold = 0
        edges = []
        for clock in sorted(changes):
            levels.update(changes[clock])
            level = int(levels["trip"] or levels["follower"] or levels["pulse"])
            if level != hold:
                edges.append((clock, level))
                hold = level
        return edges

    @staticmethod
    def level_at(changes, clock):
        level = 0
        for edge, value in changes:
            if edge <= clock:
                level = value
        return level

    def follower(self, clock):
        return self.level_at(self.followers, clock)

    def pulse_held(self, clock):
        return self.level_at(self.pulse_holds, clock)

    def pulsed(self, clock):
        return self.level_at(self.pulsed_levels, clock)

    def pulsed_change_between(self, first, last):
        return any(first <= clock <= last for clock, _ in self.pulsed_levels)

    def setpoint(self, clock):
        # The targets and steps that the ramp step of the frame starting in this
        # clock takes: the playing segment's, and the bank's when none plays
        frame = self.records["U"].get(clock)
        if frame is not None and frame[0]:
            return {"sp_amp": frame[1], "sp_phase": frame[2], "ramp_amp_step": frame[3],
                    "ramp_phase_step": frame[4], "segment": True}
        return {**self.bank(clock), "segment": False}

    def own(self, clock):
        # The own cavity's detector output of the frame whose sum output is in this clock
        return self.records["O"].get(clock - OWN_LEAD)

    def bank(self, clock):
        return self.banks[bisect_right(self.bank_clocks, clock) - 1][1]

    def tripped(self, clock):
        level = 0
        for edge, value in self.trips:
            if edge <= clock:
                level = value
        return level

    def trip_between(self, first, last):
        return any(self.tripped(clock) for clock in range(first, last + 1)) or any(
            first <= edge <= last for edge, _ in self.trips)

    def tripped_between(self, first, last):
        # Whether the trip input is high in any clock from first to last
        return any(self.tripped(clock) for clock in range(first, last + 1))

    def last_tripped(self, clock):
        # The latest clock before this one with the trip input high, -1 for the reset
        latest = -1
        high_from = None
        for edge, value in self.trips:
            if edge >= clock:
                break
            if value:
                high_from = edge
            else:
                if high_from is not None:
                    latest = edge - 1
                high_from = None
        if high_from is not None:
            latest = clock - 1
        return latest

    def freq(self, clock):
        clocks = sorted(self.records["F"])
        index = bisect_right(clocks, clock) - 1
        return self.records["F"][clocks[index]][0] if index >= 0 else 0

    def mode_switches(self):
        # (clock, old mode, new mode) of every commit that changes the mode
        return [(clock, self.banks[index - 1][1]["mode"], bank["mode"])
                for index, (clock, bank) in enumerate(self.banks)
                if index > 0 and bank["mode"] != self.banks[index - 1][1]["mode"]]

    def mode_change_between(self, first, last):
        return any(first <= clock <= last and index > 0
                   and bank["mode"] != self.banks[index - 1][1]["mode"]
                   for index, (clock, bank) in enumerate(self.banks))


def verdict(failures, counts, minimum):
    """Adds a failure for every count below its minimum, prints the failures and returns the
    exit status."""
    for key, count in minimum.items():
        if counts.get(key, 0) < count:
            failures.append(f"only {counts.get(key, 0)} {key}, expected at least {count}")
    for message in failures[:40]:
        print("FAIL:", message)
    if failures:
        print(f"{len(failures)} failures")
        return 1
    print("TEST PASSED")
    return 0


class Checker:
    def __init__(self, dump, segments):
        self.dump = dump
        self.segments = segments
        self.failures = []
        self.counts = defaultdict(int)
        self.last_clock = max(max(records) for records in dump.records.values() if records)
        self.rearm_phases = set()

    def fail(self, message):
        self.failures.append(message)

    def segment_clocks(self, label):
        names = list(self.segments)
        start = self.segments[label]
        later = [self.segments[name] for name in names if self.segments[name] > start]
        end = min(later) if later else None
        return start * 16, (end * 16 if end is not None else 1 << 62)

    # RAMP
    def check_ramp(self):
        ramp = None
        previous = None
        for clock in sorted(self.dump.records["R"]):
            amp, phase = self.dump.records["R"][clock]
            if ramp is None or self.dump.trip_between(previous + 1, clock):
                bank = self.dump.setpoint(clock - 3)
                ramp = ctrl.Ramp(bank["ramp_amp_step"], bank["ramp_phase_step"])
                if self.dump.trip_between(clock - 3, clock):
                    previous = clock
                    ramp = None
                    continue
                if previous is not None:
                    prior = self.dump.records["R"][previous]
                    ramp.amp, ramp.phase = (0, 0) if self.dump.trip_between(previous, clock) else prior
            bank = self.dump.setpoint(clock - 3)
            ramp.step_amp = bank["ramp_amp_step"]
            ramp.step_phase = bank["ramp_phase_step"]
            ramp.target(bank["sp_amp"], bank["sp_phase"])
            if bank["segment"]:
                self.counts["ramp steps from a segment"] += 1
            held = ramp.phase
            expected = ramp.step()
            apply_bank = self.dump.bank(clock - 1)
            if apply_bank["mode"] == 2:
                # SEL: the phase takes the phase of the sum in a frame that the own
                # cavity makes live, and holds otherwise
                frame = self.dump.records["P"].get(clock - 1)
                own = self.dump.own(clock - 1)
                min_amp = self.dump.bank(clock - 1 - SAMPLE_OFFSET)["sel_min_amp"]
                live = frame is not None and own is not None and own[0] > min_amp
                ramp.phase = frame[1] if live else held
                expected = (expected[0], ramp.phase)
                self.counts["SEL ramp loads" if live else "SEL ramp holds"] += 1
                if live and own[1] != frame[1]:
                    self.counts["SEL ramp loads with the own phase apart"] += 1
            if (amp, phase) != expected:
                self.fail(f"ramp at clock {clock}: {(amp, phase)}, model {expected}")
                ramp.amp, ramp.phase = amp, phase
            self.counts["ramp steps"] += 1
            previous = clock

    def ramp_at(self, clock):
        clocks = [c for c in self.dump.records["R"] if c <= clock]
        if not clocks:
            return 0, 0
        return tuple(self.dump.records["R"][max(clocks)])

    # SETTLED AMPLITUDE
    # The flag of clock c tells whether the ramped amplitude of clock c - 1 was
    # the bank's SP_AMP. The ramp takes its value in the clock of each step, and a
    # hold clears it for the clock after.
    def check_settled(self):
        levels = sorted(self.dump.records["G"].items())
        if not levels or levels[0][0] != 0:
            self.fail("the dump has no settled flag from clock 0")
            return
        steps = self.dump.records["R"]
        holds = self.dump.trips
        level_index = hold_index = 0
        level = hold = amp = 0
        before = None
        for clock in range(self.last_clock + 1):
            while level_index < len(levels) and levels[level_index][0] <= clock:
                level = levels[level_index][1][0]
                level_index += 1
            while hold_index < len(holds) and holds[hold_index][0] <= clock:
                hold = holds[hold_index][1]
                hold_index += 1
            if before is not None:
                self.counts["settled flags compared"] += 1
                self.counts["settled flags high"] += int(before)
                if level != int(before):
                    self.fail(f"settled flag {level} in clock {clock}, model {int(before)}")
            if clock in steps:
                amp = steps[clock][0]
            before = amp == self.dump.bank(clock)["sp_amp"]
            if hold:
                amp = 0
        self.counts["settled flag rises"] = sum(
            1 for (_, (old,)), (_, (new,)) in zip(levels, levels[1:]) if new and not old)

    # SETPOINT CONVERSION
    def check_setpoint(self):
        for clock, (zi, zq, si, sq, mode) in self.dump.records["Z"].items():
            request = clock - 8  # phase 3 request, loaded two clocks before use
            if self.dump.trip_between(request - 4, clock) or request < 8:
                continue
            amp, phase = self.ramp_at(request)
            expected = ctrl.polar_to_iq(amp, phase)
            error = max(abs(si - expected.real), abs(sq - expected.imag))
            self.counts["setpoints converted"] += 1
            self.worst("setpoint conversion error", error)
            if error > CONVERT_BOUND:
                self.fail(f"setpoint at clock {clock}: {(si, sq)}, model {expected:.2f}")

    def worst(self, name, value):
        key = "worst " + name
        self.counts[key] = max(self.counts.get(key, 0.0), value)

    # I/Q LOOP
    def check_iq(self):
        model = None
        previous = None
        for clock in sorted(self.dump.records["Z"]):
            zi, zq, si, sq, mode = self.dump.records["Z"][clock]
            if mode != 0:
                previous = None
                continue
            # Every part of a frame, both components, takes the bank active in the
            # clock that reads y(m). A bank landing in that clock is the frame's
            # own, and the frame before keeps the old bank whole.
            bank = self.dump.bank(clock)
            out_limit = bank["out_limit"]
            int_limit = bank["int_limit"]
            kp = complex(bank["kp_re"], bank["kp_im"]) / 1024
            ki = complex(bank["ki_re"], bank["ki_im"]) / 65536
            hardware = self.dump.records["I"].get(clock + IQ_INTEGRATOR_OFFSET)
            if hardware is None:
                continue
            integrator = complex((hardware[0] - HALF) / FRAC, (hardware[1] - HALF) / FRAC)
            resync = (model is None or previous is None
                      or self.dump.trip_between(previous, clock + IQ_LATENCY + 2)
                      or self.dump.mode_change_between(previous, clock + IQ_LATENCY + 2)
                      or self.dump.pulsed_change_between(previous, clock + IQ_LATENCY + 2))
            if resync:
                model = TableIqController(kp, ki, int_limit, out_limit)
                model.load(integrator)
            else:
                model.kp, model.ki = kp, ki
                model.int_limit, model.out_limit = float(int_limit), float(out_limit)
                if abs(model.integrator - integrator) > 1e-9:
                    self.fail(f"I/Q integrator at clock {clock}: {integrator}, model {model.integrator}")
                    model.load(integrator)
            previous = clock
            table_i, table_q = self.dump.records["X"].get(clock, (0, 0))
            expected = model.step(complex(si - zi, sq - zq), complex(table_i, table_q) / TABLE_UNIT)
            drive = self.dump.records["D"].get(clock + IQ_LATENCY)
            if self.dump.trip_between(clock, clock + IQ_LATENCY):
                tripped = any(self.dump.tripped(c) for c in range(clock, clock + IQ_LATENCY + 1))
                if tripped and drive is not None and (drive[1], drive[2]) != (0, 0):
                    self.fail(f"drive at clock {clock + IQ_LATENCY} not zero while tripped")
                continue
            if clock + IQ_LATENCY > self.last_clock:
                continue
            if self.dump.bank(clock + IQ_LATENCY)["mode"] != 0:
                # Caught by a switch away from I/Q mode, which lands in a clock of an
                # I/Q input, so its drive and the one of the frame before must be dropped
                self.counts["I/Q frames caught by a switch"] += 1
                if drive is not None and drive[0] == 0:
                    self.fail(f"I/Q drive in clock {clock + IQ_LATENCY} after the switch "
                              "away from I/Q mode")
                continue
            if drive is None or drive[0] != 0:
                self.fail(f"no I/Q drive in clock {clock + IQ_LATENCY} for the sample of {clock}")
                continue
            error = max(abs(drive[1] - expected.real), abs(drive[2] - expected.imag))
            self.counts["I/Q drives compared"] += 1
            if (table_i, table_q) != (0, 0):
                self.counts["I/Q drives with a table value"] += 1
            self.worst("I/Q drive error", error)
            if error > ROUND_BOUND:
                self.fail(f"I/Q drive at clock {clock + IQ_LATENCY}: {drive[1:]}, model {expected:.3f}")
            self.check_clamp_flags(clock + IQ_LATENCY, model.raw, model.out_limit)
            self.count_landing(clock, bank, model)

    # A bank that lands in the clock of the next frame's input must not reach this
    # frame. Count the frames in which it would show, by a changed KI or by a
    # component over a changed limit.
    def count_landing(self, clock, bank, model):
        following = self.dump.bank(clock + FRAME_CLOCKS)
        if following is bank:
            return
        if (following["ki_re"], following["ki_im"]) != (bank["ki_re"], bank["ki_im"]):
            self.counts["I/Q frames before a landing that changes KI"] += 1
        parts = zip("IQ", (model.raw.real, model.raw.imag), model.steps, model.before,
                    model.sums)
        for name, raw, step, before, total in parts:
            side = "high" if raw > 0 else "low"
            limits = (bank["out_limit"], following["out_limit"])
            if limits[0] != limits[1] and abs(raw) > min(limits):
                self.counts[f"I/Q frames before a landing, {name} {side} over a changed "
                            "OUT_LIMIT"] += 1
                # Only an increment that the integrator clamp keeps tells the gates apart
                outward = step > 0 if raw > 0 else step < 0
                kept = _clamp(before + step, model.int_limit) != _clamp(before, model.int_limit)
                if abs(raw) <= max(limits) and outward and kept:
                    self.counts[f"I/Q frames before a landing, {name} anti-windup decided "
                                "by OUT_LIMIT"] += 1
            limits = (bank["int_limit"], following["int_limit"])
            if limits[0] != limits[1] and abs(total) > min(limits):
                self.counts[f"I/Q frames before a landing, {name} over a changed "
                            "INT_LIMIT"] += 1

    # FEEDFORWARD OUTPUTS
    def check_clamp_flags(self, clock, raw, limit):
        # High and low flags of I, then of Q, come with the I/Q drive
        flags = self.dump.records["C"].get(clock)
        expected = [int(raw.real > limit), int(raw.real < -limit),
                    int(raw.imag > limit), int(raw.imag < -limit)]
        self.counts["clamp flags compared"] += 1
        self.counts["clamped high"] += expected[0] + expected[2]
        self.counts["clamped low"] += expected[1] + expected[3]
        if flags != expected:
            self.fail(f"clamp flags at clock {clock}: {flags}, model {expected} for the sum {raw:.3f}")

    def check_loop_error(self):
        # Every cavity sample gives its loop error in the next clock, in every mode
        expected = {clock + ERROR_OFFSET: [si - zi, sq - zq]
                    for clock, (zi, zq, si, sq, _) in self.dump.records["Z"].items()}
        errors = self.dump.records["E"]
        for clock in sorted(set(expected) | set(errors)):
            if clock > self.last_clock:
                continue
            if errors.get(clock) != expected.get(clock):
                self.fail(f"loop error at clock {clock}: {errors.get(clock)}, model {expected.get(clock)}")
            self.counts["loop errors compared"] += 1
        # Flags come with every I/Q loop output, also one that a mode switch drops
        for clock in self.dump.records["C"]:
            frame = self.dump.records["Z"].get(clock - IQ_LATENCY)
            if frame is None or frame[4] != 0:
                self.fail(f"clamp flags at clock {clock} without an I/Q frame")

    # AMPLITUDE/PHASE LOOP
    # Every field of a frame's bank, gains and both limits, comes from the bank
    # active in the frame's clock 4m + 31, whatever lands while it is in flight
    def check_ap(self):
        model = None
        previous = None
        for clock in sorted(self.dump.records["P"]):
            amp, phase, ramp_amp, ramp_phase, mode = self.dump.records["P"][clock]
            if mode not in (1, 2):
                previous = None
                continue
            bank = self.dump.bank(clock - SAMPLE_OFFSET)
            out_limit = bank["out_limit"]
            int_limit = bank["int_limit"]
            hardware = self.dump.records["I"].get(clock + AP_INTEGRATOR_OFFSET)
            if hardware is None:
                continue
            int_amp = (hardware[2] - HALF) / FRAC
            int_phase = ((hardware[3] - HALF) % (TURN * FRAC)) / FRAC
            resync = (model is None or previous is None
                      or self.dump.trip_between(previous, clock + AP_LATENCY + 2)
                      or self.dump.mode_change_between(previous, clock + AP_LATENCY + 2)
                      or self.dump.pulsed_change_between(previous, clock + AP_LATENCY + 2))
            gains = (bank["ap_kp_amp"] / 1024, bank["ap_kp_phase"] / 1024,
                     bank["ap_ki_amp"] / 65536, bank["ap_ki_phase"] / 65536)
            if resync:
                model = ctrl.ApController(*gains, int_limit, out_limit)
                model.load(int_amp, int_phase)
            else:
                model.kp_amp, model.kp_phase, model.ki_amp, model.ki_phase = gains
                model.int_limit, model.out_limit = float(int_limit), float(out_limit)
                # SEL leaves the phase integrator to follow the drive
                phase_gap = abs(ctrl.wrap_phase(model.int_phase - int_phase)) if mode == 1 else 0.0
                if abs(model.int_amp - int_amp) > 1e-9 or phase_gap > 1e-6:
                    self.fail(f"A/P integrators at clock {clock}: {(int_amp, int_phase)}, "
                              f"model {(model.int_amp, model.int_phase)}")
                    model.load(int_amp, int_phase)
            previous = clock
            own = self.dump.own(clock)
            if own is not None and own[0] != amp:
                self.counts[f"{MODE_NAMES[mode]} frames with the own amplitude apart"] += 1
            before = copy.copy(model)
            errors = (ramp_amp - amp, ctrl.wrap_phase(ramp_phase - phase))
            ua, up = model.step(*errors)
            self.count_ap_landings(clock, mode, bank, before, errors, (ua, up, model))
            out = self.dump.records["A"].get(clock + AP_LATENCY)
            if self.dump.trip_between(clock, clock + AP_LATENCY + POLAR_TO_IQ_LATENCY):
                continue
            name = MODE_NAMES[mode]
            if self.dump.pulsed_change_between(clock + 1, clock + AP_LATENCY):
                # The strobe of leaving pulsed operation stops the frames still in the
                # loop, as a mode switch does, and the integrators take the load
                self.counts[f"{name} frames stopped by a change of pulsed operation"] += 1
                if self.dump.pulsed_change_between(clock + 1, clock + AP_LATENCY - 2) and out:
                    self.fail(f"{name} output in clock {clock + AP_LATENCY} after a change of "
                              "pulsed operation")
                continue
            if self.dump.mode_change_between(clock + 1, clock + AP_LATENCY + POLAR_TO_IQ_LATENCY):
                # Caught by a switch away from this mode, so its drive must be dropped. A
                # switch stops the frame unless its output is already on the way.
                drive = self.dump.records["D"].get(clock + AP_LATENCY + POLAR_TO_IQ_LATENCY)
                self.counts[f"{name} frames caught by a switch"] += 1
                stopped = self.dump.mode_change_between(clock + 1, clock + AP_LATENCY - 2)
                if stopped and out is not None:
                    self.fail(f"{name} output in clock {clock + AP_LATENCY} after a switch")
                if drive is not None and drive[0] == mode:
                    self.fail(f"{name} drive in clock {clock + AP_LATENCY + POLAR_TO_IQ_LATENCY} "
                              f"after the switch away from {name} mode")
                continue
            if out is None:
                self.fail(f"no {name} output in clock {clock + AP_LATENCY}")
                continue
            if out[2] != (mode == 2):
                self.fail(f"{name} output in clock {clock + AP_LATENCY} carries SEL flag {out[2]}")
            amp_error = abs(out[0] - ua)
            phase_error = abs(ctrl.wrap_phase(out[1] - up)) if mode == 1 else 0.0
            self.counts[f"{name} outputs compared"] += 1
            self.worst(f"{name} amplitude error", amp_error)
            if mode == 1:
                self.worst("A/P phase error", phase_error)
            if amp_error > ROUND_BOUND or phase_error > ROUND_BOUND:
                self.fail(f"{name} output at clock {clock + AP_LATENCY}: {out[:2]}, model {(ua, up)}")
            drive_clock = clock + AP_LATENCY + POLAR_TO_IQ_LATENCY
            if drive_clock > self.last_clock:
                continue
            drive = self.dump.records["D"].get(drive_clock)
            if drive is None or drive[0] != mode:
                self.fail(f"no {name} drive in clock {drive_clock}")
                continue
            expected = ctrl.polar_to_iq(out[0], out[1])
            expected = complex(np.clip(expected.real, -(1 << 17), FULL_SCALE),
                               np.clip(expected.imag, -(1 << 17), FULL_SCALE))
            error = max(abs(drive[1] - expected.real), abs(drive[2] - expected.imag))
            self.counts[f"{name} drives compared"] += 1
            self.worst(f"{name} drive conversion error", error)
            if error > CONVERT_BOUND:
                self.fail(f"{name} drive at clock {drive_clock}: {drive[1:]}, model {expected:.2f}")

    # Landings between a frame's clock 4m + 31 and its drive, by the clock of the
    # frame they fall in. A field counts as decisive for a frame when the landing
    # bank's value in its place moves the frame's drive or its integrators by more
    # than the rounding, so a loop that read it late would be caught.
    def landings_in_flight(self, clock):
        sample = clock - SAMPLE_OFFSET
        last = clock + AP_LATENCY + POLAR_TO_IQ_LATENCY
        return [(landing, landing - sample + SAMPLE_CLOCK, self.dump.bank(landing))
                for landing in self.dump.bank_clocks if sample < landing <= last]

    def count_ap_landings(self, clock, mode, bank, before, errors, result):
        name = MODE_NAMES[mode]
        fields = AP_FIELDS if mode == 1 else SEL_AMP_FIELDS
        for landing, offset, other in self.landings_in_flight(clock):
            self.counts[f"{name} frames with a landing in clock 4m + {offset}"] += 1
            for field in fields:
                if other[field] == bank[field]:
                    continue
                mixed = copy.copy(before)
                setattr(mixed, AP_FIELDS[field], float(other[field]) / AP_SCALES[field])
                ua, up = mixed.step(*errors)
                moved = (abs(ua - result[0]) > 2 * ROUND_BOUND
                         or abs(mixed.int_amp - result[2].int_amp) > 1e-6)
                if mode == 1:
                    moved = (moved or abs(ctrl.wrap_phase(up - result[1])) > 2 * ROUND_BOUND
                             or abs(ctrl.wrap_phase(mixed.int_phase - result[2].int_phase)) > 1e-6)
                if moved:
                    self.counts[f"{name} frames with a landing in clock 4m + {offset}, "
                                f"{field.upper()} decisive"] += 1

    # Every drive presented carries the mode that is active in its clock
    def check_drive_tags(self):
        for clock, drive in sorted(self.dump.records["D"].items()):
            mode = self.dump.bank(clock)["mode"]
            self.counts["drive tags compared"] += 1
            if drive[0] != mode:
                self.fail(f"{MODE_NAMES[drive[0]]} drive in clock {clock} "
                          f"in {MODE_NAMES[mode]} mode")

    # MODE SWITCHES
    def check_bumpless(self):
        drives = sorted(self.dump.records["D"].items())
        for index, (clock, bank) in enumerate(self.dump.banks):
            if index == 0 or bank["mode"] == self.dump.banks[index - 1][1]["mode"]:
                continue
            if self.dump.trip_between(clock - 64, clock + 64):
                continue
            before = [d for c, d in drives if c < clock]
            after = [(c, d) for c, d in drives if c >= clock]
            last = complex(before[-1][1], before[-1][2])
            first_clock, first_drive = after[0]
            first = complex(first_drive[1], first_drive[2])
            if bank["mode"] == 0:
                # I/Q: the proportional term is the drive minus the loaded integrator
                sample = first_clock - IQ_LATENCY
                hardware = self.dump.records["I"][sample + IQ_INTEGRATOR_OFFSET]
                loaded = complex((hardware[0] - HALF) / FRAC, (hardware[1] - HALF) / FRAC)
            elif bank["mode"] == 1:
                sample = first_clock - AP_LATENCY - POLAR_TO_IQ_LATENCY
                hardware = self.dump.records["I"][sample + AP_INTEGRATOR_OFFSET]
                loaded = ctrl.polar_to_iq((hardware[2] - HALF) / FRAC, (hardware[3] - HALF) / FRAC)
            else:
                # SEL has only the amplitude term, at the phase the first drive takes
                sample = first_clock - AP_LATENCY - POLAR_TO_IQ_LATENCY
                hardware = self.dump.records["I"][sample + AP_INTEGRATOR_OFFSET]
                out = self.dump.records["A"][sample + AP_LATENCY]
                loaded = ctrl.polar_to_iq((hardware[2] - HALF) / FRAC, out[1])
                entry = self.dump.own(sample)
                if entry[0] <= self.dump.bank(sample - SAMPLE_OFFSET)["sel_min_amp"] and first:
                    # An entry without field turns to SEL_PHASE, so only the amplitude carries over
                    last = abs(last) * first / abs(first)
                    self.counts["bumpless switches into SEL without field"] += 1
            proportional = abs(first - loaded)
            step = abs(first - last)
            bound = proportional + BUMPLESS_MARGIN
            name = f"{MODE_NAMES[self.dump.banks[index - 1][1]['mode']]} to {MODE_NAMES[bank['mode']]}"
            print(f"switch {name} at clock {clock}: drive step {step:.1f}, "
                  f"proportional term {proportional:.1f}, bound {bound:.1f}")
            self.counts["bumpless switches"] += 1
            self.counts[f"bumpless switches {name}"] += 1
            if step > bound:
                self.fail(f"switch at clock {clock}: step {step:.1f} over {bound:.1f}")

    # TRIP
    def check_trip(self):
        trip_edges = [c for c, v in self.dump.trips if v == 1]
        clear_edges = [c for c, v in self.dump.trips if v == 0]
        for clock, values in self.dump.records["I"].items():
            if self.dump.tripped(clock) and self.dump.tripped(clock - 1):
                self.counts["tripped integrator samples"] += 1
                if values != [HALF, HALF, HALF, HALF]:
                    self.fail(f"integrators not zero while tripped at clock {clock}: {values}")
        for edge in trip_edges:
            bank = self.dump.bank(edge)
            commit = any(c == edge for c, _ in self.dump.banks)
            cause = ("follower" if self.dump.follower(edge)
                     else "pulse" if self.dump.pulse_held(edge) else "trip")
            print(f"hold ({cause}) from clock {edge}, commit in the same clock: {commit}, "
                  f"mode {bank['mode']}")
        for edge in clear_edges:
            later = [c for c in trip_edges if c > edge]
            end = min(later) if later else 1 << 62
            start = max(c for c in trip_edges if c < edge)
            self.check_rearm(edge, end)
            self.check_first_drive(start, edge, end)
            self.rearm_phases.add(loop_phase(edge))

    # From the trip to the first drive formed from a frame measured after the
    # re-arm, no drive is presented but the zero of the trip clock, and the DAC
    # stays at zero until that drive reaches it
    def check_first_drive(self, trip, edge, end):
        mode = self.dump.bank(edge)["mode"]
        if mode == 0:
            kind, delay = "Z", IQ_LATENCY
        else:
            kind, delay = "P", AP_LATENCY + POLAR_TO_IQ_LATENCY
        inputs = [c for c in sorted(self.dump.records[kind]) if edge <= c < end]
        if not inputs:
            self.fail(f"no frame after the re-arm in clock {edge}")
            return
        first = inputs[0] + delay
        for clock, drive in sorted(self.dump.records["D"].items()):
            if clock == trip and drive[1:] != [0, 0]:
                self.fail(f"drive {drive[1:]} presented in the trip clock {trip}")
            if trip < clock < first:
                self.fail(f"drive {drive[1:]} in clock {clock}, after the trip in clock {trip} "
                          f"and before the first drive after the re-arm in clock {first}")
        drive = self.dump.records["D"].get(first)
        if first < end and (drive is None or drive[0] != mode):
            self.fail(f"no drive in clock {first}, from the first frame after the re-arm in clock {edge}")
        for clock in range(trip, min(first, end) + UPCONV_DEPTH):
            values = self.dump.records["V"].get(clock)
            if values is None:
                self.fail(f"no DAC record in clock {clock}")
                return
            self.counts["DAC words zero after trips"] += 1
            if values != [0, 0]:
                self.fail(f"DAC {values} in clock {clock}, between the trip in clock {trip} "
                          f"and the first drive after the re-arm in clock {first}")
        if edge - trip == 1:
            self.counts[f"trips of one clock, mode {mode}"] += 1

    # A re-arm in clock edge (the first clock with the trip low) may fall in any
    # phase of the frame. A ramp step that began before it moves nothing, and the
    # first step that begins after it starts from zero. The integrators of the
    # selected mode stay at zero until the first frame measured after the re-arm.
    def check_rearm(self, edge, end):
        bank = self.dump.bank(edge)
        self.counts["re-arms"] += 1
        steps = [r for r in sorted(self.dump.records["R"]) if edge < r < end]
        for r in steps:
            if r - 3 < edge and self.dump.records["R"][r] != [0, self.sel_ramp_phase(r, 0)]:
                self.fail(f"ramp step ending in clock {r} began before the re-arm in clock {edge} "
                          f"and moved to {self.dump.records['R'][r]}")
        full = [r for r in steps if r - 3 >= edge]
        if not full:
            self.fail(f"no ramp step after the re-arm in clock {edge}")
            return
        first = full[0]
        step_bank = self.dump.setpoint(first - 3)
        ramp = ctrl.Ramp(step_bank["ramp_amp_step"], step_bank["ramp_phase_step"])
        ramp.target(step_bank["sp_amp"], step_bank["sp_phase"])
        expected = ramp.step()
        expected = (expected[0], self.sel_ramp_phase(first, expected[1]))
        measured = tuple(self.dump.records["R"][first])
        if step_bank["ramp_amp_step"] == 0:
            self.counts["re-arms with a zero ramp step"] += 1
        if step_bank["segment"]:
            self.counts[f"pulse releases, mode {bank['mode']}, first step from a segment"] += 1
        if measured != expected:
            self.fail(f"first ramp step after the re-arm in clock {edge} "
                      f"(loop phase {loop_phase(edge)}) reached {measured}, a step from zero "
                      f"gives {expected}")
        if bank["mode"] == 0:
            kind, offset, parts, name = "Z", IQ_INTEGRATOR_OFFSET, (0, 1), "I/Q"
        elif bank["mode"] == 1:
            kind, offset, parts, name = "P", AP_INTEGRATOR_OFFSET, (2, 3), "A/P"
        else:
            # The phase integrator follows the drive detector output in SEL
            kind, offset, parts, name = "P", AP_INTEGRATOR_OFFSET, (2,), "SEL amplitude"
        inputs = [c for c in sorted(self.dump.records[kind]) if edge <= c < end]
        if not inputs:
            self.fail(f"no {name} frame after the re-arm in clock {edge}")
            return
        for clock in range(edge, inputs[0] + offset + 1):
            values = self.dump.records["I"].get(clock)
            if values is None:
                self.fail(f"no integrator record in clock {clock}")
                return
            self.counts["integrator samples after re-arms"] += 1
            if any(values[k] != HALF for k in parts):
                self.fail(f"{name} integrators {values} in clock {clock} after the re-arm in clock "
                          f"{edge}, before the first frame after it could update them")
        print(f"re-arm in clock {edge} (loop phase {loop_phase(edge)}, mode {bank['mode']}): "
              f"first full ramp step {measured}, {name} integrators zero through clock "
              f"{inputs[0] + offset}")

    # A ramp step that applies in SEL loads the phase of a live frame and holds
    # the phase otherwise, from zero after a re-arm
    def sel_ramp_phase(self, update, stepped):
        if self.dump.bank(update - 1)["mode"] != 2:
            return stepped
        frame = self.dump.records["P"].get(update - 1)
        own = self.dump.own(update - 1)
        min_amp = self.dump.bank(update - 1 - SAMPLE_OFFSET)["sel_min_amp"]
        if (frame is None or own is None or self.dump.tripped(update - 1)
                or own[0] <= min_amp):
            return 0
        return frame[1]

    # FOLLOWER
    # A follower's loop is held as a tripped one: no drive is presented, the
    # integrators, the ramped setpoint and its I/Q form stay at zero and the DAC
    # is zero. The role changes without a commit. Leaving the group starts the
    # loop as a re-arm does, which check_trip judges on the joined hold.
    def check_follower(self):
        records = self.dump.records
        for rise, level in self.dump.followers:
            if not level:
                continue
            falls = [c for c, v in self.dump.followers if c > rise and not v]
            fall = min(falls) if falls else self.last_clock + 1
            self.counts[f"follower entries, mode {self.dump.bank(rise)['mode']}"] += 1
            for edge in [rise] + falls[:1]:
                if edge not in self.dump.bank_clocks:
                    self.counts["role changes without a commit"] += 1
            if falls:
                self.counts[f"follower exits, mode {self.dump.bank(fall)['mode']}"] += 1
            for clock in range(rise + 1, min(fall, self.last_clock) + 1):
                self.counts["follower clocks held"] += 1
                if clock in records["D"]:
                    self.fail(f"drive {records['D'][clock]} in clock {clock} of a follower")
                if records["I"].get(clock) != [HALF] * 4:
                    self.fail(f"integrators {records['I'].get(clock)} in clock {clock} "
                              "of a follower")
                if clock in records["R"] and records["R"][clock] != [0, 0]:
                    self.fail(f"ramp {records['R'][clock]} in clock {clock} of a follower")
                if clock in records["P"] and records["P"][clock][2:4] != [0, 0]:
                    self.fail(f"ramp {records['P'][clock][2:4]} in clock {clock} of a follower")
                if clock in records["Z"] and records["Z"][clock][2:4] != [0, 0]:
                    self.fail(f"setpoint {records['Z'][clock][2:4]} in clock {clock} "
                              "of a follower")
            for clock in range(rise, min(fall, self.last_clock + 1)):
                if records["V"].get(clock) != [0, 0]:
                    self.fail(f"DAC {records['V'].get(clock)} after clock {clock} of a follower")

    # PULSED OPERATION
    # Outside its segments the sequencer holds a pulsed loop as a follower's:
    # no drive is presented, the integrators, the ramped setpoint and its I/Q
    # form stay at zero and the DAC is zero. Each release starts the loop as a
    # re-arm does, which check_trip judges on the joined hold.
    def pulse_hold_spans(self):
        spans = []
        rise = None
        for clock, level in self.dump.pulse_holds:
            if level and rise is None:
                rise = clock
            elif not level and rise is not None:
                spans.append((rise, clock))
                rise = None
        if rise is not None:
            spans.append((rise, self.last_clock + 1))
        return spans

    def check_pulse_hold(self):
        records = self.dump.records
        for rise, fall in self.pulse_hold_spans():
            mode = self.dump.bank(rise)["mode"]
            self.counts[f"pulse holds, mode {mode}"] += 1
            if any(clock == rise for clock, level in self.dump.pulsed_levels if level):
                self.counts["pulse holds from the first clock of pulsed operation"] += 1
            for clock in range(rise + 1, min(fall, self.last_clock) + 1):
                self.counts["pulse hold clocks checked"] += 1
                if clock in records["D"]:
                    self.fail(f"drive {records['D'][clock]} in clock {clock} of a pulse hold")
                if records["I"].get(clock) != [HALF] * 4:
                    self.fail(f"integrators {records['I'].get(clock)} in clock {clock} "
                              "of a pulse hold")
                if clock in records["R"] and records["R"][clock] != [0, 0]:
                    self.fail(f"ramp {records['R'][clock]} in clock {clock} of a pulse hold")
                if clock in records["P"] and records["P"][clock][2:4] != [0, 0]:
                    self.fail(f"ramp {records['P'][clock][2:4]} in clock {clock} of a pulse hold")
                if clock in records["Z"] and records["Z"][clock][2:4] != [0, 0]:
                    self.fail(f"setpoint {records['Z'][clock][2:4]} in clock {clock} "
                              "of a pulse hold")
            for clock in range(rise, min(fall, self.last_clock + 1)):
                if records["V"].get(clock) != [0, 0]:
                    self.fail(f"DAC {records['V'].get(clock)} after clock {clock} of a pulse hold")
        # A stopping cause holds the loop in its own clock while pulsed operation
        # stays on, and leaving pulsed operation lets the loop run on
        for clock, by_trip in sorted(self.dump.records["S"].items()):
            held = self.dump.pulse_held(clock)
            if by_trip[0]:
                self.counts["pulse stops by a trip"] += 1
            elif self.dump.pulsed(clock):
                self.counts["pulse stops by a mode change"] += 1
                if not held:
                    self.fail(f"loop not held in clock {clock}, where a mode change stops the pulse")
            elif held:
                self.fail(f"loop held in clock {clock}, where pulsed operation ends during a segment")
        # Segments start and pulses end in every loop frame of a slot
        frames = self.dump.records["U"]
        for clock in sorted(frames):
            before = frames.get(clock - FRAME_CLOCKS)
            if before is None:
                continue
            mode = self.dump.bank(clock)["mode"]
            position = (clock % 16) // FRAME_CLOCKS
            if frames[clock][0] and not before[0]:
                self.counts[f"pulse starts in loop frame {position} of a slot, mode {mode}"] += 1
            elif before[0] and not frames[clock][0]:
                self.counts[f"pulse ends in loop frame {(position - 1) % 4} of a slot, "
                            f"mode {mode}"] += 1

    # Leaving pulsed operation while a segment plays loads the integrators as a
    # mode switch does, and the first drive formed after it steps by no more
    # than its proportional term plus 0.1% of full scale from the loaded drive.
    # In I/Q mode the frames in flight run on. The frame whose drive is
    # presented at the edge ending the landing clock gives the last drive
    # before the load, the first drive formed after the load is that of the
    # first frame that reads its integrators after it, and that frame must
    # read the load in both components.
    def check_pulsed_exits(self):
        drives = sorted(self.dump.records["D"].items())
        for clock, level in self.dump.pulsed_levels:
            if level:
                continue
            if self.dump.tripped(clock - 1):
                self.counts["pulsed exits from a held loop"] += 1
                continue
            mode = self.dump.bank(clock)["mode"]
            name = MODE_NAMES[mode]
            self.counts[f"pulsed exits while a segment plays, mode {mode}"] += 1
            if self.dump.trip_between(clock - 64, clock + 64):
                self.fail(f"loop held around the exit from pulsed operation in clock {clock}")
                continue
            last_clock = clock + 1 if mode == 0 else clock
            before = [d for c, d in drives if c <= last_clock]
            last = complex(before[-1][1], before[-1][2])
            values = self.dump.records["I"].get(clock + 1)
            if mode == 0:
                expected = [before[-1][1] * FRAC + HALF, before[-1][2] * FRAC + HALF]
                loaded = values[:2] if values else None
                kind, delay = "Z", IQ_LATENCY
            else:
                amp, phase = self.drive_detected(clock)
                expected = [amp * FRAC + HALF, phase * FRAC + HALF]
                loaded = values[2:] if values else None
                kind, delay = "P", AP_LATENCY + POLAR_TO_IQ_LATENCY
            if loaded != expected:
                self.fail(f"exit from pulsed operation in clock {clock}: {name} integrators "
                          f"{loaded}, expected the load {expected}")
            read_offset = IQ_INTEGRATOR_OFFSET if mode == 0 else 0
            inputs = [c for c in sorted(self.dump.records[kind]) if c + read_offset > clock]
            first_clock = inputs[0] + delay
            first_drive = self.dump.records["D"].get(first_clock)
            if first_drive is None or first_drive[0] != mode:
                self.fail(f"no {name} drive in clock {first_clock} after the exit from pulsed "
                          f"operation in clock {clock}")
                continue
            first = complex(first_drive[1], first_drive[2])
            if mode == 0:
                hardware = self.dump.records["I"][inputs[0] + IQ_INTEGRATOR_OFFSET]
                integrator = complex((hardware[0] - HALF) / FRAC, (hardware[1] - HALF) / FRAC)
                if loaded is not None and hardware[:2] != loaded:
                    self.fail(f"exit from pulsed operation in clock {clock}: the frame of clock "
                              f"{inputs[0]} reads integrators {hardware[:2]}, not the load "
                              f"{loaded}")
            else:
                hardware = self.dump.records["I"][inputs[0] + AP_INTEGRATOR_OFFSET]
                integrator = ctrl.polar_to_iq((hardware[2] - HALF) / FRAC,
                                              (hardware[3] - HALF) / FRAC)
            proportional = abs(first - integrator)
            step = abs(first - last)
            bound = proportional + BUMPLESS_MARGIN
            print(f"exit from pulsed operation in {name} mode at clock {clock}: drive step "
                  f"{step:.1f}, proportional term {proportional:.1f}, bound {bound:.1f}")
            if step > bound:
                self.fail(f"exit from pulsed operation at clock {clock}: step {step:.1f} over "
                          f"{bound:.1f}")

    # HALF TURN
    def check_half_turn(self):
        start, end = self.segment_clocks("iq_half_turn")
        bank = self.dump.bank(start)
        magnitudes = []
        phases = []
        for clock, (zi, zq, si, sq, mode) in sorted(self.dump.records["Z"].items()):
            if start + 32 <= clock < end:
                magnitudes.append(abs(complex(si, sq)))
                phases.append(self.ramp_at(clock)[1])
        nominal = bank["sp_amp"] / ctrl.G
        spread = max(abs(m - nominal) for m in magnitudes) / nominal
        steps = np.diff(np.array(phases, dtype=np.int64))
        steps = (steps + TURN // 2) % TURN - TURN // 2
        print(f"half turn: |s| within {100 * spread:.4f}% of {nominal:.0f} over "
              f"{len(magnitudes)} frames, phase steps from {steps.min()} to {steps.max()}")
        self.counts["half turn frames"] = len(magnitudes)
        if spread > 0.001:
            self.fail(f"setpoint magnitude moved by {100 * spread:.3f}% during the half turn")
        if steps.max() > 0 or steps.min() >= 0:
            self.fail("half-turn move did not go the negative way")

    # ANTI-WINDUP
    def check_windup(self):
        start, end = self.segment_clocks("windup")
        unwind_start, unwind_end = self.segment_clocks("unwind")
        bank = self.dump.bank(start)
        limit = bank["out_limit"]
        clamped = [c for c, d in sorted(self.dump.records["D"].items())
                   if start <= c < end and d[0] == 0 and (abs(d[1]) >= limit or abs(d[2]) >= limit)]
        if not clamped:
            self.fail("the windup segment never clamped the output")
            return
        ki = complex(bank["ki_re"], bank["ki_im"]) / 65536
        first = clamped[0]
        base = self.integrator_iq(first - IQ_LATENCY + IQ_INTEGRATOR_OFFSET)
        max_increment = abs(ki) * 2 ** 19
        worst = 0.0
        for c in clamped:
            value = self.integrator_iq(c - IQ_LATENCY + IQ_INTEGRATOR_OFFSET)
            worst = max(worst, abs(value.real) - abs(base.real), abs(value.imag) - abs(base.imag))
        increments = []
        previous = None
        for clock in sorted(self.dump.records["Z"]):
            if start <= clock < end:
                value = self.integrator_iq(clock + IQ_INTEGRATOR_OFFSET)
                if previous is not None:
                    increments.append(abs(value - previous))
                previous = value
        frame_increment = max(increments) if increments else max_increment
        print(f"anti-windup: {len(clamped)} clamped frames, integrator growth {worst:.1f} "
              f"(one frame's increment {frame_increment:.1f})")
        if worst > frame_increment + 1e-6:
            self.fail(f"integrator grew by {worst:.1f} while clamped")
        # Per clamped component: frames from the error reversal to the output leaving the clamp
        last_windup = [d for c, d in sorted(self.dump.records["D"].items()) if c < end and d[0] == 0][-1]
        for part in (0, 1):
            direction = np.sign(last_windup[1 + part]) if abs(last_windup[1 + part]) >= limit else 0
            if direction == 0:
                continue
            reversal = min(c for c, z in self.dump.records["Z"].items()
                           if c >= unwind_start and np.sign(z[2 + part] - z[part]) == -direction)
            release = min((c for c, d in self.dump.records["D"].items()
                           if c > reversal and d[0] == 0 and abs(d[1 + part]) < limit), default=None)
            frames = None if release is None else (release - reversal - IQ_LATENCY) // 4
            print(f"anti-windup: component {'IQ'[part]} error reversed in clock {reversal}, "
                  f"output left the clamp in clock {release} ({frames} frames later)")
            self.counts["released components"] += 1
            if release is None or frames > 1:
                self.fail(f"component {part} did not leave the clamp within one frame of the reversal")

    def integrator_iq(self, clock):
        values = self.dump.records["I"][clock]
        return complex((values[0] - HALF) / FRAC, (values[1] - HALF) / FRAC)

    # LATENCY
    def check_latency(self):
        for label, kind, limit in (("latency_iq_step", "Z", IQ_LATENCY_LIMIT),
                                   ("latency_ap_step", "P", AP_LATENCY_LIMIT),
                                   ("latency_sel_step", "O", SEL_LATENCY_LIMIT)):
            start, end = self.segment_clocks(label)
            inputs = sorted(c for c in self.dump.records[kind] if c >= start)
            before = self.dump.records[kind][max(c for c in self.dump.records[kind] if c < start)]
            step_clock = next(c for c in inputs if self.dump.records[kind][c][:2] != before[:2])
            drives = sorted((c, d) for c, d in self.dump.records["D"].items())
            settled = [d for c, d in drives if c <= step_clock][-1]
            changed = next(c for c, d in drives if c > step_clock and d[1:] != settled[1:])
            latency = changed - step_clock
            print(f"latency {label[8:-5].upper()}: input valid in clock {step_clock}, "
                  f"first changed drive valid in clock {changed}, {latency} clocks (limit {limit})")
            self.counts[f"latency {label}"] = latency
            if latency > limit:
                self.fail(f"{label}: latency {latency} over {limit}")

    # SEL PHASE
    # The drive phase of every SEL frame from the specification's equations: the
    # delay term from SEL_FREQ and the bank of the sample clock, the offset and
    # held phase from the fresh, entry or running rule, and the live test.
    def formed_frames(self):
        formed = [c for c, z in self.dump.records["Z"].items()
                  if self.dump.bank(c)["mode"] == 0 and not self.dump.tripped(c)]
        formed += [c for c, p in self.dump.records["P"].items()
                   if self.dump.bank(c)["mode"] in (1, 2) and not self.dump.tripped(c)]
        return sorted(formed)

    def drive_detected(self, clock):
        # The drive detector output held in the controller during this clock
        clocks = [c for c in self.dump.records["Q"] if c < clock]
        if not clocks:
            return 0, 0
        latest = max(clocks)
        if self.dump.tripped_between(latest, clock - 1):
            return 0, 0
        return tuple(self.dump.records["Q"][latest])

    # The phase and the live test come from the own cavity, held one clock to the
    # clock of the sum's detector output. SEL_PHASE, RAMP_PHASE_STEP, SEL_DELAY and
    # SEL_MIN_AMP come from the bank of clock 4m + 31, as SEL_FREQ does.
    def sel_frame(self, kind, fields, freq, own, state):
        # Offset and drive phase of one frame from the fields it reads and the
        # offset and drive phase of the frame before
        amp, phase = own
        offset, previous_up, drive_phase = state
        target, step = fields["sel_phase"], fields["ramp_phase_step"]
        delay = ((freq * fields["sel_delay"]) >> SEL_DELAY_SHIFT) % TURN
        live = amp > fields["sel_min_amp"]
        if kind == "fresh" or (kind == "entry" and not live):
            offset, held = target, target
        elif kind == "entry":
            offset, held = (drive_phase - phase) % TURN, drive_phase
        else:
            move = ctrl.wrap_phase(target - offset)
            if step:
                move = max(-step, min(step, move))
            offset, held = (offset + move) % TURN, previous_up
        up = (phase + offset + delay) % TURN if live else held
        return offset, up, live, delay

    def check_sel(self):
        formed = self.formed_frames()
        switches = self.dump.mode_switches()
        offset = None
        previous_up = None
        last_sel_frame = -1
        for clock in sorted(self.dump.records["P"]):
            sum_amp, sum_phase, _, _, mode = self.dump.records["P"][clock]
            if mode != 2:
                continue
            own = self.dump.own(clock)
            if own is None:
                self.fail(f"SEL frame in clock {clock} has no own cavity output")
                continue
            amp, phase = own
            sample = clock - SAMPLE_OFFSET
            bank = self.dump.bank(sample)
            min_amp = bank["sel_min_amp"]
            if (amp, phase) != (sum_amp, sum_phase):
                self.counts["SEL frames with the own cavity apart"] += 1
            if (amp > min_amp) != (sum_amp > min_amp):
                self.counts["SEL frames live by the own cavity only" if amp > min_amp
                            else "SEL frames live by the sum only"] += 1
            sel_frame_before = last_sel_frame
            last_sel_frame = clock
            if self.dump.tripped(clock):
                continue
            # The bench ties the valid bit high, so the delay term is never gated off here
            freq = self.dump.freq(sample)
            last_trip = self.dump.last_tripped(clock)
            fresh = bisect_right(formed, last_trip) == bisect_right(formed, clock - 1)
            switch = max(c for c, _, new in switches if c <= clock)
            first_sel = sel_frame_before < switch
            entry = not fresh and first_sel and not self.dump.tripped_between(switch, clock - 1)
            kind = "fresh" if fresh else "entry" if entry else "running"
            if kind == "running" and (offset is None or previous_up is None):
                self.fail(f"SEL frame in clock {clock} has no frame before it")
                continue
            state = (offset, previous_up, self.drive_detected(switch)[1] if entry else None)
            offset, up, live, delay = self.sel_frame(kind, bank, freq, own, state)
            if kind == "running" and offset != state[0]:
                self.counts["SEL frames with a moving offset"] += 1
            previous_up = up
            self.counts[f"SEL {kind} frames"] += 1
            if kind == "entry":
                self.counts["SEL entry frames live" if live else "SEL entry frames not live"] += 1
            self.counts["SEL live frames" if live else "SEL frames not live"] += 1
            if live and delay:
                self.counts["SEL frames with a nonzero delay term"] += 1
            for landing, landing_offset, other in self.landings_in_flight(clock):
                for field in SEL_PHASE_FIELDS:
                    if other[field] == bank[field]:
                        continue
                    mixed = dict(bank)
                    mixed[field] = other[field]
                    moved_offset, moved_up, _, _ = self.sel_frame(kind, mixed, freq, own, state)
                    if (moved_offset, moved_up) != (offset, up):
                        self.counts[f"SEL {kind} frames with a landing in clock 4m + "
                                     f"{landing_offset}, {field.upper()} decisive"] += 1
            out = self.dump.records["A"].get(clock + AP_LATENCY)
            if (self.dump.tripped_between(clock, clock + AP_LATENCY)
                    or self.dump.mode_change_between(clock + 1, clock + AP_LATENCY)):
                continue
            if out is None:
                continue  # reported by the amplitude check
            self.counts["SEL phases compared"] += 1
            if out[1] != up:
                self.fail(f"SEL {kind} frame in clock {clock} ({'live' if live else 'not live'}): "
                          f"drive phase {out[1]}, model {up} (offset {offset}, delay term {delay})")

    # Every switch into amplitude/phase mode or SEL loads the amplitude/phase
    # integrators with the drive detector output held in the switch clock
    def check_switch_loads(self):
        for clock, old, new in self.dump.mode_switches():
            if new == 0 or self.dump.tripped_between(clock - 1, clock):
                continue
            amp, phase = self.drive_detected(clock)
            values = self.dump.records["I"].get(clock + 1)
            expected = [amp * FRAC + HALF, phase * FRAC + HALF]
            self.counts["switch loads"] += 1
            if values is None or values[2:] != expected:
                self.fail(f"switch to {MODE_NAMES[new]} at clock {clock}: amplitude/phase "
                          f"integrators {values[2:] if values else None}, expected {expected}")

    def run(self):
        for check in (self.check_ramp, self.check_settled, self.check_setpoint, self.check_iq,
                      self.check_ap, self.check_bumpless, self.check_trip, self.check_half_turn,
                      self.check_windup, self.check_latency, self.check_sel,
                      self.check_switch_loads, self.check_loop_error, self.check_follower,
                      self.check_drive_tags, self.check_pulse_hold, self.check_pulsed_exits):
            try:
                check()
            except Exception as error:  # a crash in a check is a failure
                self.fail(f"{check.__name__} crashed: {error!r}")
        if self.rearm_phases != {0, 1, 2, 3}:
            self.fail(f"re-arms only in loop phases {sorted(self.rearm_phases)}")
        for key in sorted(self.counts):
            value = self.counts[key]
            print(f"{key}: {value:.3f}" if isinstance(value, float) else f"{key}: {value}")
        minimum = {"ramp steps": 100, "I/Q drives compared": 100, "A/P outputs compared": 100,
                   "A/P drives compared": 100, "bumpless switches": 3, "re-arms": 6,
                   "re-arms with a zero ramp step": 4,
                   "trips of one clock, mode 0": 4, "trips of one clock, mode 1": 6,
                   "trips of one clock, mode 2": 6, "SEL outputs compared": 500,
                   "SEL drives compared": 500, "SEL phases compared": 500,
                   "SEL live frames": 200, "SEL frames not live": 40, "SEL entry frames": 4,
                   "SEL entry frames live": 3, "SEL entry frames not live": 1,
                   "bumpless switches into SEL without field": 1,
                   "SEL fresh frames": 1, "SEL frames with a moving offset": 30,
                   "SEL frames with a nonzero delay term": 100, "SEL ramp loads": 200,
                   "SEL ramp holds": 40, "switch loads": 6,
                   "bumpless switches A/P to SEL": 2, "bumpless switches I/Q to SEL": 1,
                   "bumpless switches SEL to I/Q": 2, "bumpless switches SEL to A/P": 1,
                   "tripped integrator samples": 10, "setpoints converted": 100,
                   "I/Q drives with a table value": 200, "clamp flags compared": 500,
                   "clamped high": 40, "clamped low": 40, "loop errors compared": 1000,
                   "SEL frames with the own cavity apart": 100,
                   "SEL frames live by the own cavity only": 20,
                   "SEL frames live by the sum only": 20,
                   "SEL ramp loads with the own phase apart": 50,
                   "SEL frames with the own amplitude apart": 50,
                   "A/P frames with the own amplitude apart": 50,
                   "follower entries, mode 0": 2, "follower entries, mode 1": 1,
                   "follower entries, mode 2": 2, "follower exits, mode 0": 2,
                   "follower exits, mode 1": 1, "follower exits, mode 2": 3,
                   "role changes without a commit": 8, "follower clocks held": 400,
                   "I/Q frames caught by a switch": 6, "drive tags compared": 5000,
                   "I/Q frames before a landing that changes KI": 8,
                   "ramp steps from a segment": 300,
                   "pulse holds, mode 0": 8, "pulse holds, mode 1": 8,
                   "pulse holds from the first clock of pulsed operation": 4,
                   "pulse hold clocks checked": 1000,
                   "pulse releases, mode 0, first step from a segment": 6,
                   "pulse releases, mode 1, first step from a segment": 6,
                   "pulse stops by a trip": 2, "pulse stops by a mode change": 1,
                   "pulsed exits while a segment plays, mode 0": 1,
                   "pulsed exits while a segment plays, mode 1": 1,
                   "pulsed exits from a held loop": 3, "settled flags compared": 10000,
                   "settled flags high": 1000, "settled flag rises": 10}
        # A bank lands in each clock of an A/P or SEL frame that can split it, and
        # every field it changes decides some frames' drive or integrators
        for offset in (32, 36, 40):
            for name, fields in (("A/P", AP_FIELDS), ("SEL", SEL_AMP_FIELDS),
                                 ("SEL running", SEL_PHASE_FIELDS)):
                for field in fields:
                    minimum[f"{name} frames with a landing in clock 4m + {offset}, "
                            f"{field.upper()} decisive"] = 2
        for mode in (0, 1):
            for position in range(4):
                minimum[f"pulse starts in loop frame {position} of a slot, mode {mode}"] = 1
                minimum[f"pulse ends in loop frame {position} of a slot, mode {mode}"] = 1
        for field in ("sel_phase", "sel_min_amp"):
            minimum[f"SEL fresh frames with a landing in clock 4m + 32, {field.upper()} "
                    "decisive"] = 1
        for part in "IQ":
            for side in ("high", "low"):
                minimum[f"I/Q frames before a landing, {part} {side} over a changed "
                        "OUT_LIMIT"] = 4
            minimum[f"I/Q frames before a landing, {part} anti-windup decided by OUT_LIMIT"] = 2
            minimum[f"I/Q frames before a landing, {part} over a changed INT_LIMIT"] = 2
        return verdict(self.failures, self.counts, minimum)


def main():
    parser = argparse.ArgumentParser(description="Compare the controller dump with the model.")
    parser.add_argument("dump", type=Path)
    parser.add_argument("segments", type=Path)
    args = parser.parse_args()
    segments = {}
    for line in args.segments.read_text().splitlines():
        slot, label = line.split()
        segments[label] = int(slot)
    return Checker(Dump(args.dump), segments).run()


if __name__ == "__main__":
    sys.exit(main())
