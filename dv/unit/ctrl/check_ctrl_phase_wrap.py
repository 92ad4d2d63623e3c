#!/usr/bin/env python3
import argparse
import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE))
from ub_model import ctrl  # noqa: E402
from check_ctrl import Checker, Dump, verdict  # noqa: E402
from gen_ctrl_stim import BANK_FIELDS, PLANT_FIELDS  # noqa: E402

TURN = 1 << 18
DEGREE = TURN / 360.0
PHASE_BOUND = 0.5 * DEGREE  # cavity phase against the setpoint once settled
AMP_BOUND = 0.005  # cavity amplitude against the setpoint, relative
SETTLE_FRAMES = 16  # frames checked at the end of every move
CONVERT_BOUND = 3.0  # polar to I/Q per component, as in the controller test
FULL_SCALE = (1 << 17) - 1
SLOT_CLOCKS = 16
FRAME_CLOCKS = 4
CAV_IQ_OFFSET = 20  # clock of the sum of frame m is 4m + 20
CAV_POLAR_OFFSET = 35  # and of its detector output 4m + 35
LOOP_DELAY = 7  # frames from a cavity sample to the first cavity sample its drive reaches
TRIP_REACH = 8  # clocks before a detector output in which a trip still clears the loop
REAL_FIELDS = {"gain_re", "gain_im", "rate", "detune", "own_gain", "own_turn"}


def read_stimulus(path):
    names = BANK_FIELDS + PLANT_FIELDS
    rows = []
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        fields = line.split()
        if not fields:
            continue
        if len(fields) != len(names):
            raise ValueError(f"stimulus line {number} has {len(fields)} fields")
        rows.append({name: float(value) if name in REAL_FIELDS else int(value)
                     for name, value in zip(names, fields)})
    return rows


def read_segments(path):
    segments = []
    for line in Path(path).read_text().splitlines():
        slot, label = line.split()
        segments.append((int(slot), label))
    return segments


def checkpoints(segments, rows):
    # Every start and move segment is judged over its last frames
    points = []
    for index, (slot, label) in enumerate(segments):
        run, _, step = label.partition("_")
        if not (step == "start" or step.startswith("up") or step.startswith("down")):
            continue
        end = segments[index + 1][0] if index + 1 < len(segments) else len(rows)
        points.append({"run": run, "label": label, "end_clock": end * SLOT_CLOCKS,
                       "sp_amp": rows[slot]["sp_amp"], "sp_phase": rows[slot]["sp_phase"]})
    return points


def in_window(clock, point):
    return point["end_clock"] - SETTLE_FRAMES * FRAME_CLOCKS <= clock < point["end_clock"]


def judge(samples, point):
    # samples: (clock, amplitude, phase) of the cavity detector output
    window = [(amp, phase) for clock, amp, phase in samples if in_window(clock, point)]
    if len(window) != SETTLE_FRAMES:
        return None
    phase_error = max(abs(ctrl.wrap_phase(phase - point["sp_phase"])) for _, phase in window)
    amp_error = max(abs(amp - point["sp_amp"]) for amp, _ in window) / point["sp_amp"]
    return phase_error, amp_error


def degrees(result):
    return "missing" if result is None else f"{result[0] / DEGREE:.3f}d"


def settled(result):
    return result is not None and result[0] <= PHASE_BOUND and result[1] <= AMP_BOUND


# MODEL LOOP
class ClampedPhaseController(ctrl.ApController):
    # The fault this test is for: the phase integrator and output clamped like the
    # amplitude, here symmetric about zero
    def low(self, limit):
        return -limit

    def reset(self):
        super().reset()
        self.signed_phase = 0.0

    def step(self, ea, ep):
        ua, _ = super().step(ea, ep)
        ep = float(ctrl.wrap_phase(ep))
        raw = self.kp_phase * ep + self.signed_phase
        up = float(np.clip(raw, self.low(self.out_limit), self.out_limit)) % TURN
        self.signed_phase = float(np.clip(self.signed_phase + self.ki_phase * ep,
                                          self.low(self.int_limit), self.int_limit))
        return ua, up


class PositivePhaseController(ClampedPhaseController):
    # The same fault with the amplitude's range from zero
    def low(self, limit):
        return 0.0


def trip_levels(rows):
    # Trip level of every clock, from the set and clear offsets of each slot
    levels = np.zeros(len(rows) * SLOT_CLOCKS, dtype=bool)
    level = False
    for clock in range(len(levels)):
        row = rows[clock // SLOT_CLOCKS]
        offset = clock % SLOT_CLOCKS
        if row["trip_set"] == offset:
            level = True
        if row["trip_clear"] == offset:
            level = False
        levels[clock] = level
    return levels


def detect(z):
    amp = int(math.floor(ctrl.G * abs(z) + 0.5))
    phase = int(math.floor(math.atan2(z.imag, z.real) * TURN / (2 * math.pi) + 0.5)) % TURN
    return amp, phase


def sat18(value):
    return min(max(int(math.floor(value + 0.5)), -(1 << 17)), FULL_SCALE)


def closed_loop(rows, controller_class):
    # Frame by frame, with the bench's plant and the controller's loop delay
    levels = trip_levels(rows)
    frames = (len(rows) * SLOT_CLOCKS - CAV_POLAR_OFFSET) // FRAME_CLOCKS + 1
    cavity = 0j
    pending = [0j] * LOOP_DELAY
    controller = None
    ramp = None
    samples = []
    for frame in range(frames):
        sample_clock = FRAME_CLOCKS * frame + CAV_IQ_OFFSET
        polar_clock = FRAME_CLOCKS * frame + CAV_POLAR_OFFSET
        row = rows[sample_clock // SLOT_CLOCKS]
        gain = complex(row["gain_re"], row["gain_im"])
        cavity += row["rate"] * (gain * pending.pop(0) - cavity)
        amp, phase = detect(complex(sat18(cavity.real), sat18(cavity.imag)))
        samples.append((polar_clock, amp, phase))
        bank = rows[polar_clock // SLOT_CLOCKS]
        if controller is None or levels[polar_clock - TRIP_REACH:polar_clock + 1].any():
            controller = controller_class(bank["ap_kp_amp"] / 1024, bank["ap_kp_phase"] / 1024,
                                          bank["ap_ki_amp"] / 65536, bank["ap_ki_phase"] / 65536,
                                          bank["int_limit"], bank["out_limit"])
            ramp = ctrl.Ramp(0, 0)
            pending.append(0j)
            continue
        ramp.step_amp = bank["ramp_amp_step"]
        ramp.step_phase = bank["ramp_phase_step"]
        ramp.target(bank["sp_amp"], bank["sp_phase"])
        setpoint_amp, setpoint_phase = ramp.step()
        ua, up = controller.step(setpoint_amp - amp, ctrl.wrap_phase(setpoint_phase - phase))
        drive = ctrl.polar_to_iq(ua, up)
        pending.append(complex(sat18(drive.real), sat18(drive.imag)))
    return samples


# DESIGN CHECKS
class PhaseWrapChecker:
    def __init__(self, dump, rows, segments):
        self.dump = dump
        self.rows = rows
        self.points = checkpoints(segments, rows)
        self.failures = []
        self.counts = {}

    def fail(self, message):
        self.failures.append(message)

    def cavity_samples(self):
        return [(clock, values[0], values[1])
                for clock, values in sorted(self.dump.records["P"].items())]

    def check_settling(self):
        samples = self.cavity_samples()
        model = closed_loop(self.rows, ctrl.ApController)
        faults = {"clamped": closed_loop(self.rows, ClampedPhaseController),
                  "from zero": closed_loop(self.rows, PositivePhaseController)}
        caught = {}
        print(f"{'move':<16} {'setpoint':>9} {'design':>16} {'model':>8} {'clamped':>8} "
              f"{'from zero':>9}")
        for point in self.points:
            result = judge(samples, point)
            expected = judge(model, point)
            wrong = {name: judge(samples_of_fault, point)
                     for name, samples_of_fault in faults.items()}
            setpoint = point["sp_phase"] / DEGREE
            shown = "missing" if result is None else \
                f"{result[0] / DEGREE:.3f}d {100 * result[1]:.3f}%"
            print(f"{point['label']:<16} {setpoint:8.2f}d {shown:>16} {degrees(expected):>8} "
                  f"{degrees(wrong['clamped']):>8} {degrees(wrong['from zero']):>9}")
            for name, result_of_fault in wrong.items():
                key = (point["run"], name)
                caught[key] = caught.get(key, False) or not settled(result_of_fault)
            if not settled(expected):
                self.fail(f"{point['label']}: the model loop itself is not settled, "
                          "so the scenario cannot judge the design")
            if result is None:
                self.fail(f"{point['label']}: {SETTLE_FRAMES} cavity samples expected before "
                          f"clock {point['end_clock']}")
                continue
            ramp = [self.dump.records["P"][clock][2:4] for clock in self.dump.records["P"]
                    if in_window(clock, point)]
            if any(tuple(values) != (point["sp_amp"], point["sp_phase"]) for values in ramp):
                self.fail(f"{point['label']}: ramped setpoint has not reached the target "
                          f"({point['sp_amp']}, {point['sp_phase']}) before the check")
            if result[0] > PHASE_BOUND:
                self.fail(f"{point['label']}: cavity phase is {result[0] / DEGREE:.3f} degree "
                          f"from the setpoint {setpoint:.2f} degree at the end of the move "
                          f"(bound {PHASE_BOUND / DEGREE} degree), so the phase loop stalled")
            if result[1] > AMP_BOUND:
                self.fail(f"{point['label']}: cavity amplitude is {100 * result[1]:.3f}% from "
                          f"the setpoint {point['sp_amp']} (bound {100 * AMP_BOUND}%)")
            self.counts["settled moves"] = self.counts.get("settled moves", 0) + 1
        for (run, name), seen in caught.items():
            if not seen:
                self.fail(f"run {run}: a phase integrator clamped {name} would pass "
                          "this scenario")

    def check_travel(self):
        # The cavity phase must follow each move the short way, not only end at the right angle
        samples = self.cavity_samples()
        clocks = [clock for clock, _, _ in samples]
        unwrapped = np.cumsum([0] + [ctrl.wrap_phase(b[2] - a[2])
                                     for a, b in zip(samples, samples[1:])])
        totals = {}
        for first, second in zip(self.points, self.points[1:]):
            if first["run"] != second["run"]:
                continue
            start = unwrapped[np.searchsorted(clocks, first["end_clock"]) - 1]
            end = unwrapped[np.searchsorted(clocks, second["end_clock"]) - 1]
            expected = ctrl.wrap_phase(second["sp_phase"] - first["sp_phase"])
            travel = end - start
            way = "up" if expected > 0 else "down"
            key = f"{second['run']} {way}"
            totals[key] = totals.get(key, 0) + travel
            if abs(travel - expected) > 2 * PHASE_BOUND:
                self.fail(f"{second['label']}: cavity phase travelled {travel / DEGREE:.2f} "
                          f"degree, expected {expected / DEGREE:.2f} degree")
        for key, travel in totals.items():
            print(f"{key}: cavity phase travelled {travel / DEGREE:.2f} degree in all")
            if abs(travel) < TURN:
                self.fail(f"{key}: the moves cover less than a full turn")

    def check_clamp(self):
        clamped = 0
        for clock, (amp, _, _) in sorted(self.dump.records["A"].items()):
            limit = self.dump.bank(clock)["out_limit"]
            clamped += amp == limit
            if amp > limit:
                self.fail(f"drive amplitude {amp} over OUT_LIMIT {limit} in clock {clock}")
        for clock, (mode, i, q) in sorted(self.dump.records["D"].items()):
            limit = self.dump.bank(clock)["out_limit"]
            magnitude = abs(complex(i, q))
            if mode == 1 and magnitude > limit / ctrl.G + CONVERT_BOUND * math.sqrt(2):
                self.fail(f"drive ({i}, {q}) in clock {clock} has amplitude "
                          f"{ctrl.G * magnitude:.1f} over OUT_LIMIT {limit}")
        self.counts["drive amplitudes checked"] = len(self.dump.records["A"])
        self.counts["drive amplitudes at OUT_LIMIT"] = clamped
        if clamped == 0:
            self.fail("the drive amplitude never reached OUT_LIMIT, so the clamp went untested")

    def run(self):
        frame_checker = Checker(self.dump, {})
        for check in (self.check_settling, self.check_travel, self.check_clamp,
                      frame_checker.check_ramp, frame_checker.check_ap, frame_checker.check_trip):
            try:
                check()
            except Exception as error:  # a crash in a check is a failure
                self.fail(f"{check.__name__} crashed: {error!r}")
        self.failures.extend(frame_checker.failures)
        self.counts.update(frame_checker.counts)
        for key in sorted(self.counts):
            value = self.counts[key]
            print(f"{key}: {value:.3f}" if isinstance(value, float) else f"{key}: {value}")
        minimum = {"settled moves": len(self.points), "A/P outputs compared": 1000,
                   "A/P drives compared": 1000, "ramp steps": 1000, "re-arms": 1}
        return verdict(self.failures, self.counts, minimum)


def main():
    parser = argparse.ArgumentParser(description="Judge repeated phase moves in A/P mode.")
    parser.add_argument("dump", type=Path)
    parser.add_argument("stimulus", type=Path)
    parser.add_argument("segments", type=Path)
    args = parser.parse_args()
    rows = read_stimulus(args.stimulus)
    segments = read_segments(args.segments)
    return PhaseWrapChecker(Dump(args.dump), rows, segments).run()


if __name__ == "__main__":
    sys.exit(main())
