import numpy as np

from .ddc import cordic_gain

G = cordic_gain()
TURN = 1 << 18
HALF_TURN = 1 << 17


def wrap_phase(phase):
    # Signed phase in [-2^17, 2^17)
    return ((phase + HALF_TURN) % TURN) - HALF_TURN


def polar_to_iq(amp, phase18):
    return amp / G * np.exp(2j * np.pi * np.asarray(phase18, dtype=float) / TURN)


def iq_to_polar(u):
    amp = G * np.abs(u)
    phase = np.mod(np.angle(u) * TURN / (2 * np.pi), TURN)
    return amp, phase


def _clamp(value, low, high):
    return min(max(value, low), high)


# SETPOINT RAMP

class Ramp:
    def __init__(self, step_amp, step_phase):
        self.step_amp = int(step_amp)
        self.step_phase = int(step_phase)
        self.reset()

    def reset(self):
        self.amp = 0
        self.phase = 0
        self.target_amp = 0
        self.target_phase = 0

    def target(self, amp, phase):
        self.target_amp = int(amp)
        self.target_phase = int(phase) % TURN

    def step(self):
        amp_diff = self.target_amp - self.amp
        if self.step_amp:
            amp_diff = _clamp(amp_diff, -self.step_amp, self.step_amp)
        self.amp += amp_diff

        # Exactly half a turn wraps to -2^17, so it moves the negative way.
        phase_diff = wrap_phase(self.target_phase - self.phase)
        if self.step_phase:
            phase_diff = _clamp(phase_diff, -self.step_phase, self.step_phase)
        self.phase = (self.phase + phase_diff) % TURN
        return self.amp, self.phase


# I/Q CONTROLLER

def _limit_part(integrator, increment, unclamped, out_limit, int_limit):
    if unclamped > out_limit and increment > 0:
        increment = 0.0
    if unclamped < -out_limit and increment < 0:
        increment = 0.0
    return _clamp(integrator + increment, -int_limit, int_limit)


def iq_update(e, integrator, kp, ki, out_limit, int_limit, feedforward=None):
    """One update of the I/Q controller, with a feedforward value added before the output
    clamp when one is given. Returns the drive, the sum before the clamp and the next
    integrator."""
    raw = kp * e + integrator
    if feedforward is not None:
        raw += feedforward
    u = complex(_clamp(raw.real, -out_limit, out_limit), _clamp(raw.imag, -out_limit, out_limit))
    increment = ki * e
    integrator = complex(_limit_part(integrator.real, increment.real, raw.real, out_limit, int_limit),
                         _limit_part(integrator.imag, increment.imag, raw.imag, out_limit, int_limit))
    return u, raw, integrator


class IqController:
    def __init__(self, kp, ki, int_limit=(1 << 17) - 1, out_limit=(1 << 17) - 1):
        self.kp = complex(kp)
        self.ki = complex(ki)
        self.int_limit = float(int_limit)
        self.out_limit = float(out_limit)
        self.reset()

    def reset(self):
        self.integrator = 0j

    def load(self, u):
        self.integrator = complex(u)

    def step(self, e):
        u, _, self.integrator = iq_update(complex(e), self.integrator, self.kp, self.ki,
                                          self.out_limit, self.int_limit)
        return u


# AMPLITUDE/PHASE CONTROLLER

class ApController:
    def __init__(self, kp_amp, kp_phase, ki_amp, ki_phase,
                 int_limit=(1 << 17) - 1, out_limit=(1 << 17) - 1):
        self.kp_amp = float(kp_amp)
        self.kp_phase = float(kp_phase)
        self.ki_amp = float(ki_amp)
        self.ki_phase = float(ki_phase)
        self.int_limit = float(int_limit)
        self.out_limit = float(out_limit)
        self.reset()

    def reset(self):
        self.int_amp = 0.0
        self.int_phase = 0.0

    def load(self, amp, phase):
        self.int_amp = float(amp)
        self.int_phase = float(phase) % TURN

    def step(self, ea, ep):
        ep = float(wrap_phase(ep))
        raw_amp = self.kp_amp * ea + self.int_amp
        ua = _clamp(raw_amp, 0.0, self.out_limit)
        up = (self.kp_phase * ep + self.int_phase) % TURN

        increment = self.ki_amp * ea
        if raw_amp > self.out_limit and increment > 0:
            increment = 0.0
        if raw_amp < 0.0 and increment < 0:
            increment = 0.0
        self.int_amp = _clamp(self.int_amp + increment, 0.0, self.int_limit)
        self.int_phase = (self.int_phase + self.ki_phase * ep) % TURN
        return ua, up
