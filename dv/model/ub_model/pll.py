import numpy as np

FULL = (1 << 17) - 1


def detector(i, q):
    i = np.asarray(i)
    q = np.asarray(q)
    rail = np.where(q >= 0, FULL, -FULL)
    d = np.where(i >= 0, q, rail)
    return d.item() if d.ndim == 0 else d


class PllFilter:
    def __init__(self, kp, ki, corr_limit):
        self.kp = int(kp)
        self.ki = int(ki)
        self.limit = int(corr_limit) << 8
        self.reset()

    def reset(self):
        self.integrator = 0

    def step(self, d):
        d = int(d)
        raw = self.kp * d * 256 + self.integrator
        corr = min(max(raw, -self.limit), self.limit)
        increment = self.ki * d
        if raw > self.limit and increment > 0:
            increment = 0
        if raw < -self.limit and increment < 0:
            increment = 0
        self.integrator = min(max(self.integrator + increment, -self.limit), self.limit)
        return corr


# CLOSED LOOP AT THE FRAME RATE

def simulate_lock(kp, ki, corr_limit, amplitude, offset_hz, start_deg, threshold,
                  frames, fs=160e6, ratio=8):
    """Phase of the reference against P, one step per frame.

    Returns the detector trace, the phase error in degrees and the first frame
    at which the lock flag would set.
    """
    turn = float(1 << 48)
    offset_word = offset_hz / fs * turn
    filt = PllFilter(kp, ki, corr_limit)
    delta = start_deg / 360.0
    corr = 0
    run = 0
    locked_at = None
    trace = []
    errors = []
    for m in range(frames):
        delta += ratio * (offset_word - corr) / turn
        delta -= round(delta)
        i = 4 * amplitude * np.cos(2 * np.pi * delta)
        q = 4 * amplitude * np.sin(2 * np.pi * delta)
        d = detector(int(round(i)), int(round(q)))
        corr = filt.step(d)
        run = run + 1 if (i > 0 and abs(d) <= threshold) else 0
        if run >= 256 and locked_at is None:
            locked_at = m
        trace.append(d)
        errors.append(360.0 * delta)
    return np.array(trace), np.array(errors), locked_at
