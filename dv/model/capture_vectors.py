#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
from ub_model import ctrl, ddc  # noqa: E402

# The stimulus repeats every FRAMES frames. A prime period longer than the ring
# makes every window of 4,096 consecutive words unique.
FRAMES = 5003
SAMPLES = FRAMES * ddc.DECIMATION
SEED = 20261

# The channel runs on a zero frequency word, so its carrier phase is zero at
# every sample and the DDC is the CIC and compensator alone. Imaginary taps
# give each input a Q component that differs from its I.
CAVITY_TAPS = [(0x10000, 0), (0, 0xC000), (0, 0)]
FORWARD_TAPS = [(0x10000, 0), (0, 0), (0, -0x8000)]

CAVITY_LEVEL = (3000, 9000)
CAVITY_JITTER = 400
FORWARD_LEVEL = (1500, 5000)
FORWARD_JITTER = 300

# Once a period the cavity dips and the forward input bursts
DIP_START = 1000
DIP_FRAMES = 24
DIP_LEVEL = 100
BURST_START = 3000
BURST_FRAMES = 24
BURST_LEVEL = 13500

COLLAPSE_THRESHOLD = 8000
FORWARD_THRESHOLD = 70000
TRIP_FRAMES = 3

# Open loop with a zero setpoint and no integral gain. A proportional gain of
# -1 gives a drive close to the cavity DDC output in both loop modes.
DRIVE_KP = -1024


def levels(rng, low, high, jitter):
    frame_level = rng.integers(low, high + 1, FRAMES)
    samples = np.repeat(frame_level, ddc.DECIMATION)
    return samples + rng.integers(-jitter, jitter + 1, SAMPLES)


def segment(words, start, frames, level, jitter, rng):
    first = start * ddc.DECIMATION
    last = (start + frames) * ddc.DECIMATION
    words[first:last] = level + rng.integers(-jitter, jitter + 1, last - first)


def periodic_ddc(words, taps):
    # Three periods give every frame of the middle one its full history.
    y, _ = ddc.frontend(np.tile(words, 3), 0, 0x8000)
    z = ddc.ddc_float(y, np.zeros(len(y)), taps)
    return z[FRAMES:2 * FRAMES]


def drive_iq(z):
    controller = ctrl.IqController(DRIVE_KP / 1024.0, 0.0)
    return np.array([controller.step(0j - v) for v in z])


# The detector output is rounded to whole units before the loop uses it.
def drive_ap(z):
    controller = ctrl.ApController(DRIVE_KP / 1024.0, DRIVE_KP / 1024.0, 0.0, 0.0)
    amp, phase = ddc.detector_float(z)
    drive = []
    for a, p in zip(np.round(amp), np.round(phase) % ctrl.TURN):
        ua, up = controller.step(0 - a, ctrl.wrap_phase(0 - int(p)))
        drive.append(ctrl.polar_to_iq(ua, up))
    return np.array(drive)


def runs(mask):
    longest = 0
    count = 0
    for flag in np.concatenate([mask, mask]):
        count = count + 1 if flag else 0
        longest = max(longest, count)
    return longest


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    args = parser.parse_args()

    rng = np.random.default_rng(SEED)
    cavity = levels(rng, *CAVITY_LEVEL, CAVITY_JITTER)
    forward = levels(rng, *FORWARD_LEVEL, FORWARD_JITTER)
    segment(cavity, DIP_START, DIP_FRAMES, DIP_LEVEL, 50, rng)
    segment(forward, BURST_START, BURST_FRAMES, BURST_LEVEL, 200, rng)

    z_cavity = periodic_ddc(cavity, CAVITY_TAPS)
    z_forward = periodic_ddc(forward, FORWARD_TAPS)
    for z in (z_cavity, z_forward):
        assert np.all(np.abs(z.real) < 120000) and np.all(np.abs(z.imag) < 120000)
    z_words = np.round(z_cavity.real) + 1j * np.round(z_cavity.imag)
    u_iq = drive_iq(z_words)
    u_ap = drive_ap(z_words)

    # Thresholds must trip only in the dip and the burst, and there for at least
    # the run length.
    amp_cavity, _ = ddc.detector_float(z_cavity)
    amp_forward, _ = ddc.detector_float(z_forward)
    frame = np.arange(FRAMES)
    in_dip = (frame >= DIP_START) & (frame < DIP_START + DIP_FRAMES + 3)
    in_burst = (frame >= BURST_START) & (frame < BURST_START + BURST_FRAMES + 3)
    assert np.all(amp_cavity[~in_dip] > 1.5 * COLLAPSE_THRESHOLD)
    assert runs(amp_cavity < 0.5 * COLLAPSE_THRESHOLD) >= DIP_FRAMES - 3
    assert np.all(amp_forward[~in_burst] < FORWARD_THRESHOLD / 1.3)
    assert runs(amp_forward > 1.3 * FORWARD_THRESHOLD) >= BURST_FRAMES - 3

    # Neighbouring words must differ by far more than the check tolerance.
    step = np.abs(np.diff(np.concatenate([z_cavity, z_cavity[:1]])))
    assert np.mean(step > 400) > 0.9

    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    lines = [
        f"frames {FRAMES}",
        "cavity_taps " + " ".join(f"{re} {im}" for re, im in CAVITY_TAPS),
        "forward_taps " + " ".join(f"{re} {im}" for re, im in FORWARD_TAPS),
        f"dip {DIP_START} {DIP_FRAMES}",
        f"burst {BURST_START} {BURST_FRAMES}",
        f"thresholds {COLLAPSE_THRESHOLD} {FORWARD_THRESHOLD} {TRIP_FRAMES}",
        f"drive_kp {DRIVE_KP}",
    ]
    for m in range(FRAMES):
        span = slice(ddc.DECIMATION * m, ddc.DECIMATION * (m + 1))
        fields = [*cavity[span], *forward[span],
                  round(z_cavity[m].real), round(z_cavity[m].imag),
                  round(z_forward[m].real), round(z_forward[m].imag),
                  round(u_iq[m].real), round(u_iq[m].imag),
                  round(u_ap[m].real), round(u_ap[m].imag)]
        lines.append(" ".join(str(int(v)) for v in fields))
    out.write_text("\n".join(lines) + "\n")
    print(f"wrote {FRAMES} frames of capture stimulus and model DDC output to {out}")


if __name__ == "__main__":
    main()
