import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
from ub_model import pll  # noqa: E402

IQ_MAX = (1 << 17) - 1
IQ_MIN = -(1 << 17)
FRAMES_PER_SLOT = 4
DETECTOR_AMPLITUDES = (IQ_MAX, 1 << 16, 1000, 40)


def detector_lines():
    lines = []
    for amplitude in DETECTOR_AMPLITUDES:
        for degree in range(360):
            angle = np.deg2rad(degree)
            i = int(np.rint(amplitude * np.cos(angle)))
            q = int(np.rint(amplitude * np.sin(angle)))
            d = int(pll.detector(i, q))
            lines.append(f"{amplitude} {degree} {i} {q} {d}")
    return lines


def frame_for(rng, d, rail):
    if rail:
        i = int(rng.integers(IQ_MIN, 0))
        q = int(rng.integers(0, IQ_MAX + 1)) if d > 0 else int(rng.integers(IQ_MIN, 0))
        return i, q
    i = int(rng.integers(0, IQ_MAX + 1))
    if rng.random() < 0.05:
        i = 0
    return i, int(d)


def segment(rng, kind, groups):
    frames = groups * FRAMES_PER_SLOT
    out = []
    for n in range(frames):
        rail = False
        if kind == "random":
            d = int(rng.integers(IQ_MIN, IQ_MAX + 1))
            rail = rng.random() < 0.1
        elif kind == "small":
            d = int(rng.integers(-5000, 5001))
        elif kind == "swing":
            # push one way long enough to clamp, then back out of the clamp
            sign = 1 if n < frames // 2 else -1
            d = sign * int(rng.integers(0, 40000))
            if rng.random() < 0.1:
                d = -d
        elif kind == "rise":
            d = int(rng.integers(1000, 30000))
        elif kind == "rails":
            choice = rng.integers(0, 4)
            if choice == 0:
                d, rail = IQ_MAX, True
            elif choice == 1:
                d, rail = -IQ_MAX, True
            elif choice == 2:
                d = IQ_MIN
            else:
                d = IQ_MAX
        else:
            raise ValueError(kind)
        if rail:
            d = IQ_MAX if d >= 0 else -IQ_MAX
        out.append(frame_for(rng, d, rail))
    return out


# kp, ki, PLL_CORR_LIMIT, stimulus, slots, disabled slots after the segment
SEGMENTS = (
    (37, 5, 0xFFFFFFFF, "random", 50, 2),
    (0, 1234, 0x00100000, "swing", 60, 2),
    (-3000, 0, 0x00010000, "random", 30, 2),
    (500, 2000, 0x00004000, "swing", 40, 2),
    (-32768, -32768, 0xFFFFFFFF, "rails", 30, 2),
    (32767, 32767, 0xFFFFFFFF, "rails", 30, 2),
    (32767, 32767, 0, "random", 10, 2),
    (200, 100, 0x00012345, "small", 50, 2),
    (-1, 1, 0x00000001, "small", 20, 2),
    # gains and limit change while the loop runs, the last limit below the integrator
    (300, 800, 0xFFFFFFFF, "swing", 20, 0),
    (1000, -400, 0x00400000, "swing", 20, 0),
    (50, 3000, 0x00000800, "swing", 20, 0),
    (-700, 90, 0x00100000, "random", 20, 2),
    (300, 800, 0xFFFFFFFF, "rise", 20, 0),
    (20, 500, 0x00000800, "rise", 10, 2),
)

def filter_lines(rng):
    slots = []
    for kp, ki, limit, kind, groups, gap in SEGMENTS:
        frames = segment(rng, kind, groups)
        for g in range(groups):
            slots.append((True, kp, ki, limit, frames[g * 4:(g + 1) * 4]))
        for _ in range(gap):
            idle = [frame_for(rng, int(rng.integers(-2000, 2001)), False) for _ in range(4)]
            slots.append((False, kp, ki, limit, idle))

    lines = []
    model = None
    for index, (enable, kp, ki, limit, frames) in enumerate(slots):
        next_enable = slots[index + 1][0] if index + 1 < len(slots) else False
        if not enable:
            model = None
        elif model is None:
            model = pll.PllFilter(kp, ki, limit)
        elif (model.kp, model.ki, model.limit) != (kp, ki, limit << 8):
            # new settings for a running loop keep its integrator
            running = model.integrator
            model = pll.PllFilter(kp, ki, limit)
            model.integrator = running
        for position, (i, q) in enumerate(frames):
            d = int(pll.detector(i, q))
            corr = 0
            if enable:
                corr = int(model.step(d))
                # the last two frames of a slot update in the next slot
                if position >= 2 and not next_enable:
                    corr = 0
            lines.append(f"{int(enable)} {kp} {ki} {limit} {i} {q} {d} {corr}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    detector = detector_lines()
    (args.out / "detector_vectors.txt").write_text("\n".join(detector) + "\n")
    filters = filter_lines(rng)
    (args.out / "filter_vectors.txt").write_text("\n".join(filters) + "\n")
    print(f"{len(detector)} detector frames, {len(filters)} filter frames in {args.out}")


if __name__ == "__main__":
    main()
