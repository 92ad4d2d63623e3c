import numpy as np

FS = 160e6
DECIMATION = 8
FS_DEC = FS / DECIMATION
TAP_ONE = 1 << 16
TAP_MAX = (1 << 17) - 1
TAP_MIN = -(1 << 17)


def _round_shift(value, shift):
    # Round half up, as an adder of half an LSB before the shift does.
    return (value + (1 << (shift - 1))) >> shift


def sat(value, bits):
    high = (1 << (bits - 1)) - 1
    low = -(1 << (bits - 1))
    return np.clip(value, low, high)


# FRONT END

def frontend(x_int16, offset, gain):
    x = np.asarray(x_int16, dtype=np.int64)
    product = (x - int(offset)) * int(gain)
    rounded = _round_shift(product, 15)
    y = sat(rounded, 16)
    overrange = (x == -32768) | (x == 32767) | (y != rounded)
    return y.astype(np.int64), overrange


# CIC AND COMPENSATOR

def cic_impulse():
    box = np.ones(DECIMATION)
    h = np.convolve(np.convolve(box, box), box)
    return h / 512.0


def cic_response(f_hz, fs=FS):
    f = np.atleast_1d(np.asarray(f_hz, dtype=float))
    k = np.arange(22)
    return np.exp(-2j * np.pi * np.outer(f / fs, k)) @ cic_impulse()


def _taps_complex(taps):
    out = []
    for tap in taps:
        if isinstance(tap, tuple):
            out.append(complex(tap[0], tap[1]) / TAP_ONE)
        else:
            out.append(complex(tap))
    return np.array(out)


def comp_response(taps, f_hz, fs_dec=FS_DEC):
    t = _taps_complex(taps)
    f = np.atleast_1d(np.asarray(f_hz, dtype=float))
    k = np.arange(len(t))
    return np.exp(-2j * np.pi * np.outer(f / fs_dec, k)) @ t


def folded_image(carrier_hz, fs=FS):
    image = (-2.0 * carrier_hz) % (fs / DECIMATION)
    if image >= fs / DECIMATION / 2:
        image -= fs / DECIMATION
    return image


def image_null_taps(carrier_hz, fs=FS):
    # Minimum-norm taps with unity response at DC and a zero at the folded image.
    fs_dec = fs / DECIMATION
    w = 2 * np.pi * folded_image(carrier_hz, fs) / fs_dec
    k = np.arange(3)
    rows = np.array([np.ones(3, dtype=complex), np.exp(-1j * w * k)])
    want = np.array([1.0 / cic_response(0.0, fs)[0], 0.0])
    taps = rows.conj().T @ np.linalg.solve(rows @ rows.conj().T, want)
    return [complex(t) for t in taps]


def taps_to_int(taps):
    out = []
    for tap in _taps_complex(taps):
        re = int(np.clip(round(tap.real * TAP_ONE), TAP_MIN, TAP_MAX))
        im = int(np.clip(round(tap.imag * TAP_ONE), TAP_MIN, TAP_MAX))
        out.append((re, im))
    return out


# DDC AND DETECTOR

def ddc_float(y, theta_turns, taps):
    y = np.asarray(y, dtype=float)
    theta = np.asarray(theta_turns, dtype=float)
    v = y * np.exp(-2j * np.pi * theta)
    h = cic_impulse()
    frames = len(v) // DECIMATION
    c = np.full(frames, np.nan + 0j)
    for m in range(frames):
        last = DECIMATION * m + 7
        if last - 21 >= 0:
            c[m] = np.dot(h, v[last - np.arange(22)])
    t = _taps_complex(taps)
    z = np.full(frames, np.nan + 0j)
    for m in range(2, frames):
        z[m] = 8.0 * (t[0] * c[m] + t[1] * c[m - 1] + t[2] * c[m - 2])
    return z


# TAP BANKS

FRAME_CLOCKS = 4
SLOT_CLOCKS = 16
# Output z(m) takes all three taps from the bank active in clock 4m + 9.
TAP_SAMPLE_CLOCK = 9


def tap_sample_clock(m):
    return FRAME_CLOCKS * m + TAP_SAMPLE_CLOCK


def first_output_of_bank(slot):
    """First output that uses a bank landing at the slot boundary of slot j."""
    return -(-(SLOT_CLOCKS * slot - TAP_SAMPLE_CLOCK) // FRAME_CLOCKS)


def cic_frames(y, theta_turns):
    """c(m) of every frame whose 22 samples lie in y, NaN before."""
    v = np.asarray(y, dtype=float) * np.exp(-2j * np.pi * np.asarray(theta_turns, dtype=float))
    h = cic_impulse()
    c = np.full(len(v) // DECIMATION, np.nan + 0j)
    for m in range(len(c)):
        last = DECIMATION * m + 7
        if last - 21 >= 0:
            c[m] = np.dot(h, v[last - np.arange(22)])
    return c


def ddc_float_banked(y, theta_turns, taps_by_clock):
    """DDC output with the taps of each output from the bank active in its sample clock.

    y and theta start at sample 0 of clock 0, and taps_by_clock[c] holds the integer taps
    active in clock c. Clocks past the end of the list keep the last taps.
    """
    c = cic_frames(y, theta_turns)
    z = np.full(len(c), np.nan + 0j)
    for m in range(2, len(c)):
        clock = min(tap_sample_clock(m), len(taps_by_clock) - 1)
        t = _taps_complex([tuple(tap) for tap in taps_by_clock[clock]])
        z[m] = 8.0 * (t[0] * c[m] + t[1] * c[m - 1] + t[2] * c[m - 2])
    return z


def cordic_gain():
    k = 1.0
    for i in range(14):
        k *= np.sqrt(1.0 + 2.0 ** (-2 * i))
    return k / 2.0


def detector_float(z):
    z = np.asarray(z, dtype=complex)
    amp = cordic_gain() * np.abs(z)
    phase = np.mod(np.angle(z) * (1 << 18) / (2 * np.pi), 1 << 18)
    return amp, phase
