#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from ub_model import ddc  # noqa: E402

FS = 160e6
CARRIERS = {"23.06 MHz": 23.06e6, "46.12 MHz": 46.12e6, "4.612 MHz": 4.612e6}
LEVELS_DBFS = [0.0, -0.5, -1.0, -3.0, -6.0, -10.0, -15.0, -20.0]
FULL_SCALE = 32767
CARRIER_AMPLITUDE = (1 << 17) - 1
UNITY_GAIN = 0x8000
UNITY_TAPS = [(1 << 16, 0), (0, 0), (0, 0)]

TRIG_MASK = (1 << 18) - 1
SAMPLE_MASK = (1 << 16) - 1


class Stimulus:
    """Per-clock ADC words, carrier phases, trims, taps and direct detector inputs."""

    def __init__(self):
        self.words = []      # (s0, s1) ADC words, registered at the edge of their clock
        self.theta = []      # carrier phase in turns, one per sample
        self.trim = []       # (offset, gain) of each word
        self.taps = []       # integer taps of each word
        self.segments = []

    @property
    def clocks(self):
        return len(self.words)

    def add(self, kind, samples, theta, taps, trim=(0, UNITY_GAIN), **info):
        samples = np.asarray(samples, dtype=np.int64)
        assert len(samples) % 8 == 0 and len(theta) == len(samples)
        start = self.clocks
        for k in range(0, len(samples), 2):
            self.words.append((int(samples[k]), int(samples[k + 1])))
            self.trim.append(trim)
            self.taps.append(taps)
        self.theta.extend(float(t) for t in theta)
        self.segments.append(dict(kind=kind, start=start, end=self.clocks,
                                  taps=[list(t) for t in taps], trim=list(trim), **info))


def quantize(x):
    return np.clip(np.round(x), -32768, 32767).astype(np.int64)


def accuracy_segments(stim, rng, frames):
    n_len = 8 * frames
    for name, carrier in CARRIERS.items():
        taps = ddc.taps_to_int(ddc.image_null_taps(carrier))
        for level in LEVELS_DBFS:
            for offset_hz in (0.0, rng.uniform(-300e3, 300e3)):
                amplitude = FULL_SCALE * 10 ** (level / 20)
                phase = rng.uniform(0, 1)
                n = stim.clocks * 2 + np.arange(n_len)
                theta = np.mod(carrier * n / FS, 1.0)
                signal = amplitude * np.cos(2 * np.pi * ((carrier + offset_hz) * n / FS + phase))
                samples = quantize(signal + rng.normal(0, 1.0, n_len))
                stim.add("accuracy", samples, theta, taps, carrier=name, level_dbfs=level,
                         offset_hz=offset_hz, amplitude=amplitude, phase_turns=phase)


def ripple_segment(stim, rng, frames):
    # The subharmonic carrier with taps (1, 0, 0) leaves its folded image in the output
    n_len = 8 * frames
    carrier = CARRIERS["4.612 MHz"]
    amplitude = FULL_SCALE * 10 ** (-1 / 20)
    phase = rng.uniform(0, 1)
    n = stim.clocks * 2 + np.arange(n_len)
    theta = np.mod(carrier * n / FS, 1.0)
    samples = quantize(amplitude * np.cos(2 * np.pi * (carrier * n / FS + phase)))
    stim.add("ripple", samples, theta, UNITY_TAPS, carrier="4.612 MHz", amplitude=amplitude,
             phase_turns=phase)


def trim_segments(stim, rng, frames):
    # Moderate trims on a strong carrier, still inside the accuracy range after the trim
    n_len = 8 * frames
    carrier = CARRIERS["23.06 MHz"]
    taps = ddc.taps_to_int(ddc.image_null_taps(carrier))
    for offset, gain in ((1500, 0x7000), (-2200, 0x9000)):
        n = stim.clocks * 2 + np.arange(n_len)
        theta = np.mod(carrier * n / FS, 1.0)
        signal = 20000 * np.cos(2 * np.pi * (carrier * n / FS + rng.uniform(0, 1))) + offset
        stim.add("accuracy", quantize(signal), theta, taps, trim=(offset, gain),
                 carrier="23.06 MHz", level_dbfs=-4.3, offset_hz=None)


def impulse_segments(stim, frames):
    taps_sets = {"unity": UNITY_TAPS,
                 "4.612 MHz": ddc.taps_to_int(ddc.image_null_taps(CARRIERS["4.612 MHz"]))}
    for taps_name, taps in taps_sets.items():
        for position in range(8):
            samples = np.zeros(8 * frames, dtype=np.int64)
            pulse = 8 * 6 + position
            samples[pulse] = 16384
            stim.add("impulse", samples, np.zeros(8 * frames), taps, taps_name=taps_name,
                     pulse_sample=stim.clocks * 2 + pulse, amplitude=16384)


def response_segments(stim, frames, tones):
    taps_sets = {"unity": UNITY_TAPS,
                 "4.612 MHz": ddc.taps_to_int(ddc.image_null_taps(CARRIERS["4.612 MHz"]))}
    amplitude = 8000
    for taps_name, taps in taps_sets.items():
        for tone in tones:
            n = stim.clocks * 2 + np.arange(8 * frames)
            # A constant input and a carrier turning at minus the tone give v(n) = A exp(j w n).
            theta = np.mod(-tone * n / FS, 1.0)
            stim.add("response", np.full(8 * frames, amplitude), theta, taps,
                     taps_name=taps_name, tone_hz=float(tone), amplitude=amplitude)


def overrange_segments(stim, rng, frames):
    n_len = 8 * frames
    trims = [(0, UNITY_GAIN), (0, 0xFFFF), (20000, 0xC000), (-20000, 0xC000), (-32768, 0xFFFF),
             (32767, 0x4000), (0, 0)]
    for offset, gain in trims:
        samples = rng.integers(-32768, 32768, n_len)
        rails = rng.random(n_len) < 0.1
        samples[rails] = rng.choice([-32768, 32767], rails.sum())
        stim.add("overrange", samples, rng.uniform(0, 1, n_len), UNITY_TAPS, trim=(offset, gain))

    # Words just inside the rails trimmed exactly onto them, which are in range
    for offset, word in ((1, -32767), (-1, 32766)):
        samples = np.full(n_len, word)
        samples[::3] = rng.integers(-1000, 1000, len(samples[::3]))
        stim.add("overrange", samples, rng.uniform(0, 1, n_len), UNITY_TAPS, trim=(offset, UNITY_GAIN))


def saturation_segments(stim, rng, frames):
    # Full-scale carrier through taps of about 1.9, so the DDC output clips
    n_len = 8 * frames
    carrier = CARRIERS["23.06 MHz"]
    taps = ddc.taps_to_int([1.9 * t for t in ddc.image_null_taps(carrier)])
    for gain in (UNITY_GAIN, 0xF000):
        n = stim.clocks * 2 + np.arange(n_len)
        theta = np.mod(carrier * n / FS, 1.0)
        offset_hz = 250e3
        signal = FULL_SCALE * np.cos(2 * np.pi * ((carrier + offset_hz) * n / FS
                                                  + rng.uniform(0, 1)))
        stim.add("saturation", quantize(signal), theta, taps, trim=(0, gain))


def tap_switch_segments(stim, rng):
    # One carrier runs on while tap banks land at slot boundaries, held for one to three slots.
    # Every set differs from the one before in t0, so an output with mixed taps stands out.
    pad = -stim.clocks % 16
    if pad:
        stim.add("idle", np.zeros(2 * pad, dtype=np.int64), np.zeros(2 * pad), UNITY_TAPS)
    carrier = CARRIERS["23.06 MHz"]
    offset_hz = 180e3
    amplitude = FULL_SCALE * 10 ** (-3 / 20)
    phase = rng.uniform(0, 1)
    nulling = ddc.image_null_taps(carrier)
    sets = [nulling, [0.6j * t for t in nulling], [1.0, 0.0, 0.0], [-0.5, 0.45 + 0.3j, 0.2j]]
    for _ in range(6):
        sets.append([complex(*rng.uniform(-0.45, 0.45, 2)) for _ in range(3)])
    slots = [3, 1, 2, 1, 1, 2, 1, 3, 1, 3]
    for number, (taps, length) in enumerate(zip(sets, slots)):
        n = stim.clocks * 2 + np.arange(32 * length)
        theta = np.mod(carrier * n / FS, 1.0)
        signal = amplitude * np.cos(2 * np.pi * ((carrier + offset_hz) * n / FS + phase))
        stim.add("tap switch", quantize(signal + rng.normal(0, 1.0, len(n))), theta,
                 ddc.taps_to_int(taps), set_number=number, first_set=number == 0)


def direct_inputs(rng, clocks):
    """Detector inputs for every clock: strong vectors, weak vectors and corners."""
    corners = [(0, 0), (-131072, 0), (0, -131072), (131071, 0), (0, 131071), (-131072, -131072),
               (131071, 131071), (-131072, 131071), (131071, -131072), (-1, 0), (1, -1),
               (-100000, 1), (-100000, -1), (13107, 0), (-13107, 0)]
    magnitude = np.exp(rng.uniform(np.log(13108), np.log(185000), clocks))
    angle = rng.uniform(0, 2 * np.pi, clocks)
    weak = rng.random(clocks) < 0.1
    magnitude[weak] = rng.uniform(0, 13107, weak.sum())
    i = np.clip(np.round(magnitude * np.cos(angle)), -131072, 131071).astype(np.int64)
    q = np.clip(np.round(magnitude * np.sin(angle)), -131072, 131071).astype(np.int64)
    for k, (ci, cq) in enumerate(corners):
        i[20 + k] = ci
        q[20 + k] = cq
    return i, q


def carrier_words(theta):
    turn = 2 * np.pi * np.asarray(theta)
    cos = np.round(CARRIER_AMPLITUDE * np.cos(turn)).astype(np.int64)
    sin = np.round(CARRIER_AMPLITUDE * np.sin(turn)).astype(np.int64)
    return cos, sin


def tap_bits(taps):
    value = 0
    for k, (re, im) in enumerate(taps):
        value |= (((int(im) & TRIG_MASK) << 18) | (int(re) & TRIG_MASK)) << (36 * k)
    return value


def write(stim, out, direct_i, direct_q):
    cos, sin = carrier_words(stim.theta)
    lines = []
    for c, (s0, s1) in enumerate(stim.words):
        offset, gain = stim.trim[c]
        carrier = 0
        for lane in range(2):
            n = 2 * c + lane
            carrier |= (((int(sin[n]) & TRIG_MASK) << 18) | (int(cos[n]) & TRIG_MASK)) << (36 * lane)
        direct = ((int(direct_q[c]) & TRIG_MASK) << 18) | (int(direct_i[c]) & TRIG_MASK)
        word = direct
        word = (word << 108) | tap_bits(stim.taps[c])
        word = (word << 32) | ((gain & 0xFFFF) << 16) | (offset & 0xFFFF)
        word = (word << 72) | carrier
        word = (word << 32) | ((s1 & SAMPLE_MASK) << 16) | (s0 & SAMPLE_MASK)
        lines.append(f"{word:070x}")
    (out / "stim.hex").write_text("\n".join(lines) + "\n")
    (out / "stim_clocks.txt").write_text(f"{stim.clocks}\n")
    np.savez(out / "stim.npz",
             samples=np.array(stim.words, dtype=np.int64).reshape(-1),
             theta=np.array(stim.theta),
             trim=np.array(stim.trim, dtype=np.int64),
             taps=np.array(stim.taps, dtype=np.int64),
             direct_i=direct_i, direct_q=direct_q)
    (out / "segments.json").write_text(json.dumps(stim.segments, indent=1))


def main():
    parser = argparse.ArgumentParser(description="Write the DDC and detector unit stimulus.")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--seed", type=int, default=20250)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    stim = Stimulus()
    # Quiet start so the pipeline and history fill with zeros
    stim.add("idle", np.zeros(64, dtype=np.int64), np.zeros(64), UNITY_TAPS)
    impulse_segments(stim, frames=12)
    accuracy_segments(stim, rng, frames=40)
    trim_segments(stim, rng, frames=40)
    ripple_segment(stim, rng, frames=40)
    tones = np.concatenate([np.linspace(-79e6, 79e6, 33),
                            [ddc.folded_image(f) for f in CARRIERS.values()],
                            [-2 * f for f in CARRIERS.values()], [1e6, -1e6, 2.5e6]])
    response_segments(stim, frames=12, tones=tones)
    overrange_segments(stim, rng, frames=16)
    saturation_segments(stim, rng, frames=40)
    tap_switch_segments(stim, np.random.default_rng([args.seed, 1]))
    stim.add("idle", np.zeros(64, dtype=np.int64), np.zeros(64), UNITY_TAPS)

    direct_i, direct_q = direct_inputs(rng, stim.clocks)
    write(stim, args.out, direct_i, direct_q)
    print(f"{stim.clocks} clocks, {len(stim.segments)} segments written to {args.out}")


if __name__ == "__main__":
    main()
