#!/usr/bin/env python3
import argparse
import itertools
import json
import sys
from pathlib import Path

import numpy as np
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from ub_model import ddc  # noqa: E402

FS = 160e6
CARRIERS = ("23.06 MHz", "46.12 MHz", "4.612 MHz")
FS_DEC = FS / 8
PHASE_TURN = 1 << 18
FULL_SCALE = 1 << 17
AMP_BOUND = 0.0002 * FULL_SCALE  # 0.02 % of full scale
PHASE_BOUND_DEG = 0.02
WEAK_LIMIT = FULL_SCALE / 10  # -20 dBFS
IDEAL_AMP_BOUND = 2.5 * AMP_BOUND
IDEAL_PHASE_BOUND_DEG = 2.5 * PHASE_BOUND_DEG
Z_BOUND = 3.0  # DDC output LSB against the model
CARRIER_LEAD = 5
DDC_VALID_CLOCK = 19  # frame m is valid in clock 4m + 19
CORDIC_LATENCY = 15
DDC_DEPTH_EDGES = 15  # last ADC word of frame m at edge 4m + 3, output at edge 4m + 18

COLUMNS = ["clock", "fe_s0", "fe_s1", "ovr_s0", "ovr_s1", "ovr_event", "ddc_valid", "i", "q",
           "chain_valid", "chain_amp", "chain_phase", "chain_stream", "direct_valid",
           "direct_amp", "direct_phase", "direct_stream"]


class Checks:
    def __init__(self):
        self.results = []

    def record(self, name, ok, detail):
        self.results.append((name, ok, detail))
        print(f"{'PASS' if ok else 'FAIL'}  {name}: {detail}")

    def summary(self):
        failed = sum(1 for _, ok, _ in self.results if not ok)
        passed = len(self.results) - failed
        print(f"ddc checks: {passed} passed, {failed} failed")
        return failed == 0


def load_log(path):
    rows = []
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split()
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{path}: cannot parse line: {line}")
        rows.append([int(f) if f.lstrip("-").isdigit() else -1 for f in fields])
    table = np.array(rows, dtype=np.int64)
    if not np.array_equal(table[:, 0], np.arange(len(table))):
        raise SystemExit(f"{path}: clocks are not consecutive from 0")
    return {name: table[:, k] for k, name in enumerate(COLUMNS)}


def sat18(z):
    clip = lambda x: np.clip(x, -(1 << 17), (1 << 17) - 1)  # noqa: E731
    return clip(np.round(z.real)) + 1j * clip(np.round(z.imag))


def phase_error_deg(measured, expected):
    diff = np.mod(np.asarray(measured, dtype=float) - expected + PHASE_TURN / 2, PHASE_TURN)
    return np.abs(diff - PHASE_TURN / 2) * 360.0 / PHASE_TURN


def frontend_model(stim):
    samples = stim["samples"]
    trim = np.repeat(stim["trim"], 2, axis=0)
    y = np.zeros_like(samples)
    flags = np.zeros(len(samples), dtype=bool)
    for offset, gain in {tuple(t) for t in trim.tolist()}:
        pick = (trim[:, 0] == offset) & (trim[:, 1] == gain)
        y[pick], flags[pick] = ddc.frontend(samples[pick], offset, gain)
    return y, flags


def check_frontend(checks, log, stim, y, flags):
    words = len(stim["samples"]) // 2
    clock = np.arange(words) + CARRIER_LEAD
    keep = clock < len(log["clock"])
    clock = clock[keep]
    model_y = y.reshape(-1, 2)[keep]
    model_f = flags.reshape(-1, 2)[keep]
    dut_y = np.stack([log["fe_s0"][clock], log["fe_s1"][clock]], axis=1)
    dut_f = np.stack([log["ovr_s0"][clock], log["ovr_s1"][clock]], axis=1).astype(bool)
    bad_y = np.argwhere(dut_y != model_y)
    bad_f = np.argwhere(dut_f != model_f)
    detail = f"{model_y.size} samples, {int(model_f.sum())} flagged, {int((np.abs(model_y) >= 32767).sum())} at the rails"
    for word, lane in bad_y[:5]:
        print(f"    word {word} s{lane}: data {dut_y[word, lane]}, model {model_y[word, lane]}")
    for word, lane in bad_f[:5]:
        print(f"    word {word} s{lane}: flag {dut_f[word, lane]}, model {model_f[word, lane]}")
    checks.record("front end data", len(bad_y) == 0, f"{len(bad_y)} mismatches in {detail}")
    checks.record("front end overrange flags", len(bad_f) == 0 and model_f.any() and (~model_f).any(),
                  f"{len(bad_f)} mismatches")


def segment_frames(seg, log):
    # Frames whose CIC and compensator history and taps all lie in the segment
    first = -(-(seg["start"] + 15) // 4)
    last = (seg["end"] - 18) // 4
    frames = np.arange(first, last + 1)
    frames = frames[4 * frames + DDC_VALID_CLOCK + CORDIC_LATENCY < len(log["clock"])]
    return frames


def model_z(seg, y, theta):
    start = max(0, 2 * seg["start"] - 64)
    start -= start % 8
    end = 2 * seg["end"]
    taps = [tuple(t) for t in seg["taps"]]
    z = ddc.ddc_float(y[start:end], theta[start:end], taps)
    return start // 8, z


def dut_z(log, frames):
    clock = 4 * frames + DDC_VALID_CLOCK
    if not np.all(log["ddc_valid"][clock] == 1):
        raise SystemExit("DDC valid missing at a frame output clock")
    return log["i"][clock] + 1j * log["q"][clock]


def dut_polar(log, frames):
    clock = 4 * frames + DDC_VALID_CLOCK + CORDIC_LATENCY
    if not np.all(log["chain_valid"][clock] == 1):
        raise SystemExit("detector valid missing at a frame output clock")
    return log["chain_amp"][clock], log["chain_phase"][clock]


def compare_segments(log, segments, y, theta, kinds):
    out = []
    for seg in segments:
        if seg["kind"] not in kinds:
            continue
        frames = segment_frames(seg, log)
        first_frame, z = model_z(seg, y, theta)
        expected = sat18(z[frames - first_frame])
        if np.isnan(expected).any():
            raise SystemExit(f"model gave no value for a checked frame of {seg}")
        out.append((seg, frames, expected, z[frames - first_frame], dut_z(log, frames)))
    return out


def check_accuracy(checks, log, segments, y, theta):
    worst = {}
    z_worst = 0.0
    for seg, frames, expected, raw, measured in compare_segments(log, segments, y, theta,
                                                                 {"accuracy"}):
        z_worst = max(z_worst, np.max(np.abs(measured.real - expected.real)),
                      np.max(np.abs(measured.imag - expected.imag)))
        amp_model, phase_model = ddc.detector_float(expected)
        amp, phase = dut_polar(log, frames)
        amp_err = np.abs(amp - amp_model)
        phase_err = phase_error_deg(phase, phase_model)
        entry = worst.setdefault(seg["carrier"], dict(amp=0.0, phase=0.0, frames=0, low=1e9,
                                                      amp_at=None, phase_at=None))
        entry["frames"] += len(frames)
        entry["low"] = min(entry["low"], float(np.min(amp_model)))
        k = int(np.argmax(amp_err))
        if amp_err[k] > entry["amp"]:
            entry["amp"] = float(amp_err[k])
            entry["amp_at"] = (seg["level_dbfs"], int(frames[k]), int(amp[k]), float(amp_model[k]))
        k = int(np.argmax(phase_err))
        if phase_err[k] > entry["phase"]:
            entry["phase"] = float(phase_err[k])
            entry["phase_at"] = (seg["level_dbfs"], int(frames[k]), int(phase[k]),
                                 float(phase_model[k]))
    checks.record("DDC output against the model (accuracy runs)", z_worst <= Z_BOUND and worst,
                  f"worst component error {z_worst:.2f} LSB (bound {Z_BOUND})")
    for carrier in CARRIERS:
        if carrier not in worst:
            checks.record(f"detector accuracy at {carrier}", False, "no frames checked")
            continue
        entry = worst[carrier]
        amp_pct = 100.0 * entry["amp"] / FULL_SCALE
        ok = entry["amp"] <= AMP_BOUND and entry["phase"] <= PHASE_BOUND_DEG and entry["frames"] > 0
        checks.record(f"detector accuracy at {carrier}", ok,
                      f"{entry['frames']} frames, worst amplitude error {amp_pct:.5f} % FS "
                      f"(level {entry['amp_at'][0]} dBFS, frame {entry['amp_at'][1]}), worst phase "
                      f"error {entry['phase']:.5f} deg (level {entry['phase_at'][0]} dBFS, frame "
                      f"{entry['phase_at'][1]}), smallest model amplitude {entry['low']:.0f}")


def check_image_rejection(checks, log, segments, y, theta):
    # Against the ideal rather than the model: a carrier exactly on frequency must give a
    # steady 4 A G and its own phase once the taps null the folded image. The stimulus noise
    # alone moves the ideal by up to about 0.015 degree at -20 dBFS, hence the wider bounds.
    amp_worst = 0.0
    phase_worst = 0.0
    steady = 0
    for seg, frames, expected, raw, measured in compare_segments(log, segments, y, theta,
                                                                 {"accuracy"}):
        if seg["offset_hz"] != 0.0:
            continue
        steady += len(frames)
        amp, phase = dut_polar(log, frames)
        amp_worst = max(amp_worst, float(np.max(np.abs(amp - 4 * seg["amplitude"] * ddc.cordic_gain()))))
        ideal = seg["phase_turns"] * PHASE_TURN
        phase_worst = max(phase_worst, float(np.max(phase_error_deg(phase, ideal))))
    checks.record("steady carrier against the ideal with image-nulling taps",
                  steady > 0 and amp_worst <= IDEAL_AMP_BOUND
                  and phase_worst <= IDEAL_PHASE_BOUND_DEG,
                  f"{steady} frames, worst amplitude error {100 * amp_worst / FULL_SCALE:.5f} % FS, phase "
                  f"{phase_worst:.5f} deg")

    ripple = 0.0
    z_worst = 0.0
    for seg, frames, expected, raw, measured in compare_segments(log, segments, y, theta,
                                                                 {"ripple"}):
        amp, _ = dut_polar(log, frames)
        ripple = max(ripple, float((amp.max() - amp.min()) / (amp.max() + amp.min())))
        z_worst = max(z_worst, float(np.max(np.abs(measured - expected))))
    checks.record("subharmonic image with taps (1, 0, 0)", ripple > 0.1 and z_worst <= Z_BOUND,
                  f"amplitude ripple {100 * ripple:.1f} % as the model predicts (worst DDC error "
                  f"{z_worst:.2f} LSB), so the taps above are what removes it")


def check_impulse(checks, log, segments, y, theta):
    worst = 0.0
    impulses = 0
    for seg, frames, expected, raw, measured in compare_segments(log, segments, y, theta,
                                                                 {"impulse"}):
        impulses += 1
        worst = max(worst, float(np.max(np.abs(measured - expected))))
    checks.record("impulse responses against the model", impulses > 0 and worst <= 1.0,
                  f"worst error {worst:.2f} LSB")

    # Unity taps give z = 8 A h(k), so the eight pulse positions read out every coefficient.
    h = np.full(22, np.nan)
    latencies = set()
    for seg in segments:
        if seg["kind"] != "impulse":
            continue
        pulse = seg["pulse_sample"]
        word = pulse // 2
        frame = pulse // 8
        clocks = np.arange(word, seg["end"] + 40)
        nonzero = clocks[(log["i"][clocks] != 0) | (log["q"][clocks] != 0)]
        if len(nonzero):
            latencies.add(int(nonzero[0]) - 1 - (4 * frame + 3))
        if seg["taps_name"] != "unity":
            continue
        for m in range(frame, frame + 3):
            k = 8 * m + 7 - pulse
            if 0 <= k < 22:
                h[k] = log["i"][4 * m + DDC_VALID_CLOCK] / (8.0 * seg["amplitude"])
    reference = ddc.cic_impulse()
    ok = not np.isnan(h).any() and np.max(np.abs(h - reference)) * 8 * 16384 < 0.5
    checks.record("CIC impulse response against the model coefficients", bool(ok),
                  f"measured 512 h = {np.round(h * 512, 3).tolist()}")
    checks.record("DDC timing", latencies == {DDC_DEPTH_EDGES},
                  f"first output edge minus the frame's last ADC edge: {sorted(latencies)} "
                  f"(want {DDC_DEPTH_EDGES}), valid in clock 4m + {DDC_VALID_CLOCK}")


def check_response(checks, log, segments, y, theta):
    h = ddc.cic_impulse()
    worst = 0.0
    worst_at = None
    tones = 0
    model_scipy = 0.0
    for seg, frames, expected, raw, measured in compare_segments(log, segments, y, theta,
                                                                 {"response"}):
        tone = seg["tone_hz"]
        taps = np.array([complex(re, im) for re, im in seg["taps"]]) / (1 << 16)
        _, cic = signal.freqz(h, 1, worN=[tone], fs=FS)
        _, comp = signal.freqz(taps, 1, worN=[tone], fs=FS_DEC)
        # Cross-check the model's own response functions with SciPy
        model_scipy = max(model_scipy, abs(ddc.cic_response(tone)[0] - cic[0]),
                          abs(ddc.comp_response(list(taps), tone)[0] - comp[0]))
        carrier = 8.0 * seg["amplitude"] * np.exp(2j * np.pi * tone * (8 * frames + 7) / FS)
        predicted = sat18(carrier * cic[0] * comp[0])
        err = np.max(np.maximum(np.abs(measured.real - predicted.real),
                                np.abs(measured.imag - predicted.imag)))
        tones += 1
        if err > worst:
            worst = float(err)
            worst_at = (seg["taps_name"], tone)
    checks.record("CIC and compensator response against scipy.signal.freqz",
                  tones > 0 and worst <= Z_BOUND,
                  f"{tones} tones, worst error {worst:.2f} LSB at {worst_at}")
    checks.record("model response functions against scipy.signal.freqz", model_scipy < 1e-9,
                  f"largest difference {model_scipy:.2e}")


def check_saturation(checks, log, segments, y, theta):
    worst = 0.0
    clipped = 0
    amp_worst = 0.0
    phase_worst = 0.0
    for seg, frames, expected, raw, measured in compare_segments(log, segments, y, theta,
                                                                 {"saturation", "overrange"}):
        worst = max(worst, float(np.max(np.maximum(np.abs(measured.real - expected.real),
                                                   np.abs(measured.imag - expected.imag)))))
        clipped += int(np.sum((np.abs(raw.real) > (1 << 17)) | (np.abs(raw.imag) > (1 << 17))))
        if seg["kind"] == "saturation":
            amp_model, phase_model = ddc.detector_float(expected)
            amp, phase = dut_polar(log, frames)
            amp_worst = max(amp_worst, float(np.max(np.abs(amp - amp_model))))
            phase_worst = max(phase_worst, float(np.max(phase_error_deg(phase, phase_model))))
    checks.record("DDC output saturation", worst <= Z_BOUND and clipped > 0,
                  f"{clipped} frames beyond 18 bits in the model, worst error against sat18 "
                  f"{worst:.2f} LSB")
    checks.record("detector on saturated outputs",
                  amp_worst <= AMP_BOUND and phase_worst <= PHASE_BOUND_DEG,
                  f"worst amplitude error {100 * amp_worst / FULL_SCALE:.5f} % FS, phase "
                  f"{phase_worst:.5f} deg")


def check_tap_switch(checks, log, segments, y, theta, taps_by_clock):
    # Each bank that lands at a slot boundary must reach the outputs whole, from the output the
    # model names on. The model is also set against every other old and new mix of the taps in
    # the two outputs around each boundary, so a mix would stand out by more than the bound.
    runs = [seg for seg in segments if seg["kind"] == "tap switch"]
    if not runs or not runs[0]["first_set"]:
        checks.record("tap banks landing at slot boundaries", False, "no tap switch segments")
        return
    start = runs[0]["start"]
    end = runs[-1]["end"]
    frames = np.arange(-(-(start + 15) // 4), (end - 18) // 4 + 1)
    frames = frames[4 * frames + DDC_VALID_CLOCK < len(log["clock"])]
    z = ddc.ddc_float_banked(y, theta, taps_by_clock)
    c = ddc.cic_frames(y, theta)
    expected = sat18(z[frames])
    measured = dut_z(log, frames)
    error = np.maximum(np.abs(measured.real - expected.real), np.abs(measured.imag - expected.imag))
    for k in np.flatnonzero(error > Z_BOUND)[:5]:
        print(f"    frame {frames[k]}: DDC {measured[k]}, model {expected[k]}")

    switches = 0
    offsets = set()
    separation = np.inf
    aligned = True
    for seg in runs[1:]:
        clock = seg["start"]
        aligned &= clock % 16 == 0
        first = ddc.first_output_of_bank(clock // 16)
        if first - 1 not in frames or first not in frames:
            continue
        switches += 1
        offsets.add(first - 4 * (clock // 16))
        old = np.array([complex(*t) for t in taps_by_clock[clock - 1]]) / ddc.TAP_ONE
        new = np.array([complex(*t) for t in taps_by_clock[clock]]) / ddc.TAP_ONE
        model = {m: sat18(z[m]) for m in (first - 1, first)}

        def gap(m, choice):
            t = [(old, new)[choice[k]][k] for k in range(3)]
            other = sat18(8.0 * (t[0] * c[m] + t[1] * c[m - 1] + t[2] * c[m - 2]))
            return max(abs(other.real - model[m].real), abs(other.imag - model[m].imag))

        mixes = list(itertools.product((0, 1), repeat=3))
        for before, after in itertools.product(mixes, repeat=2):
            if before == (0, 0, 0) and after == (1, 1, 1):
                continue
            separation = min(separation, max(gap(first - 1, before), gap(first, after)))
    ok = (aligned and switches == len(runs) - 1 and switches > 0 and error.max() <= Z_BOUND
          and separation > 10 * Z_BOUND)
    checks.record("tap banks landing at slot boundaries", ok,
                  f"{switches} banks, {len(frames)} outputs, worst component error "
                  f"{error.max():.2f} LSB (bound {Z_BOUND}), first used by "
                  f"{', '.join(f'z(4j - {-o})' for o in sorted(offsets))} for slot j; any "
                  f"other mix of old and new taps in the two outputs at a boundary lies "
                  f"{separation:.0f} LSB or more from the model")


def check_direct(checks, log, stim):
    clocks = len(stim["direct_i"])
    out = np.arange(clocks) + CORDIC_LATENCY
    keep = out < len(log["clock"])
    z = stim["direct_i"][keep] + 1j * stim["direct_q"][keep]
    out = out[keep]
    amp_model, phase_model = ddc.detector_float(z)
    amp_err = np.abs(log["direct_amp"][out] - amp_model)
    phase_err = phase_error_deg(log["direct_phase"][out], phase_model)
    strong = np.abs(z) >= WEAK_LIMIT
    k = int(np.argmax(np.where(strong, phase_err, 0)))
    checks.record("detector alone, one vector per clock",
                  amp_err.max() <= AMP_BOUND and phase_err[strong].max() <= PHASE_BOUND_DEG,
                  f"{len(z)} vectors, worst amplitude error {100 * amp_err.max() / FULL_SCALE:.5f} "
                  f"% FS, worst phase error {phase_err[strong].max():.5f} deg above -20 dBFS "
                  f"(at {z[k]}), {phase_err[~strong & (np.abs(z) > 0)].max():.4f} deg below")


def main():
    parser = argparse.ArgumentParser(description="Compare the DDC testbench log with the model.")
    parser.add_argument("--dir", type=Path, required=True)
    args = parser.parse_args()
    stim = dict(np.load(args.dir / "stim.npz"))
    segments = json.loads((args.dir / "segments.json").read_text())
    log = load_log(args.dir / "ddc_out.txt")
    if len(log["clock"]) < len(stim["direct_i"]) + 40:
        raise SystemExit("the log ends before the stimulus")

    checks = Checks()
    y, flags = frontend_model(stim)
    check_frontend(checks, log, stim, y, flags)
    check_impulse(checks, log, segments, y, stim["theta"])
    check_accuracy(checks, log, segments, y, stim["theta"])
    check_image_rejection(checks, log, segments, y, stim["theta"])
    check_response(checks, log, segments, y, stim["theta"])
    check_saturation(checks, log, segments, y, stim["theta"])
    check_tap_switch(checks, log, segments, y, stim["theta"], stim["taps"])
    check_direct(checks, log, stim)
    if not checks.summary():
        sys.exit(1)


if __name__ == "__main__":
    main()
