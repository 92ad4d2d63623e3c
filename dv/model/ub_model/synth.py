TURN = 1 << 48
SLOT_SAMPLES = 32


def theta(p, q, a, B, W):
    return ((p * (B + (W % q) * TURN) + a * TURN) // q) % TURN


def rotator_delta(rot_step, rot_count):
    sign = 1 if rot_count > 0 else -1 if rot_count < 0 else 0
    return sign * int(rot_step) * (1 << 16)


# ACCUMULATORS

class Synth:
    """P, B and the wrap count W, advanced one sample at a time.

    The word given to slot() is applied to every increment inside that slot,
    and its rotator step is added to B at the boundary that opens the slot.
    """

    def __init__(self):
        self.P = 0
        self.B = 0
        self.W = 0
        self.F = 0
        self.n = 0

    def _add_base(self, delta):
        wraps, self.B = divmod(self.B + delta, TURN)
        self.W += wraps

    def boundary(self, word, rot_step=0):
        assert 0 <= word < (1 << 47)
        self.F = int(word)
        if rot_step:
            self._add_base(int(rot_step))

    def advance(self):
        self.P = (self.P + self.F) % TURN
        self._add_base(self.F)
        self.n += 1

    def slot(self, word, rot_step=0):
        self.boundary(word, rot_step)
        samples = []
        for _ in range(SLOT_SAMPLES):
            samples.append((self.n, self.P, self.B, self.W))
            self.advance()
        return samples

    def theta(self, p, q, a):
        return theta(p, q, a, self.B, self.W)


# RATIO NCO

class RatioNco:
    """Channel phase kept as a quotient and remainder, with no per-sample divide."""

    def __init__(self, p, q, a, B, W):
        self.load(p, q, a, B, W)

    def load(self, p, q, a, B, W):
        self.p, self.q, self.a = int(p), int(q), int(a)
        numerator = self.numerator(B, W)
        self.theta = (numerator // self.q) % TURN
        self.remainder = numerator % self.q

    def numerator(self, B, W):
        return self.p * (B + (W % self.q) * TURN) + self.a * TURN

    def advance(self, delta):
        step, rho = divmod(self.p * int(delta), self.q)
        self.remainder += rho
        if self.remainder >= self.q:
            self.remainder -= self.q
            step += 1
        self.theta = (self.theta + step) % TURN

    def invariant_holds(self, B, W):
        modulus = self.q * TURN
        return (self.q * self.theta + self.remainder) % modulus == self.numerator(B, W) % modulus
