import copy
import math
import sys
from pathlib import Path

from . import ctrl, sel

TURN = ctrl.TURN
G = ctrl.G
CHANNELS = 6
FRAME_CLOCKS = 4
SLOT_CLOCKS = 16
FULL_SCALE_IQ = (1 << 17) - 1

# FRAME TIMING
BANK_CLOCK = 31  # every bank field of frame m comes from the bank active in clock 4m + 31
SUM_CLOCK = 35  # the controller reads the sum's detector output of frame m
OWN_CLOCK = 34  # the frequency tracker takes the own cavity's output of frame m
VALID_CLEAR_CLOCK = 37  # a tracker clear by frame m shows from this clock on
PROBE_OFFSETS = (-13, -9, -5, -1, 3)  # clock 4m + 31 against the landing, for the frames it crosses
PROBE_SPAN = 4  # frames over which a mixed frame is followed
TRIP_LEAD = 12  # zero words checked before the first frame formed after a re-arm

# DRIVE TOLERANCE
# Polar to I/Q is within 3 LSB of the model per component, because each sincos
# output is within 2 LSB. The drive amplitude and phase may each be off by one
# LSB before it, and a capture word drops bits 1:0.
CONVERT_LSB = 3.0
WORD_STEP = 4

# SEL FREQUENCY
# Each channel turns at 1,000 phase LSB per frame while a window of 2^10
# differences completes. The window sum is the phase turned, so SEL_FREQ lies
# within twice the detector's 0.02 degree over 2^10 frames of the exact value.
TURN_WORD = 1000 << 27
TURN_LOG2 = 10
HOLD_LOG2 = 15
SEL_FREQ = -1000 << 14
SEL_FREQ_BOUND = math.ceil(2 * 0.02 / 360 * TURN * (1 << 14) / (1 << TURN_LOG2))

# STIMULUS
# A constant word on each cavity input and a zero frequency word give a
# constant detector output, set by the tap angle.
ADC_WORD = [8000 + 400 * k for k in range(CHANNELS)]
TAP_DEG = [20.0 + 53.0 * k for k in range(CHANNELS)]
AP_AMP_ERROR = [20000 + 1000 * k for k in range(CHANNELS)]
AP_PHASE_ERROR = [24000 - 3000 * k for k in range(CHANNELS)]
SEL_AMP_ERROR = [20000 + 1000 * k for k in range(CHANNELS)]
MIN_AMP_MARGIN = 5000

# REGISTERS
OFFSETS = {
    "ch_ctrl": 0x000, "sp_amp": 0x004, "sp_phase": 0x008, "ramp_amp_step": 0x00C,
    "ramp_phase_step": 0x010, "ap_kp_amp": 0x024, "ap_kp_phase": 0x028, "ap_ki_amp": 0x02C,
    "ap_ki_phase": 0x030, "int_limit": 0x034, "out_limit": 0x038, "capture_ctrl": 0x094,
    "sel_phase": 0x098, "sel_delay": 0x09C, "sel_min_amp": 0x0A0, "sel_avg_log2": 0x0A4,
}
# The bench writes the relative fields against the detector output that it
# reads back. SP_AMP and SEL_MIN_AMP add its amplitude and SP_PHASE adds its
# phase, and SEL_PHASE takes the phase off, so that a live SEL frame drives at
# the phase of the model.
ABSOLUTE, PLUS_AMP, PLUS_PHASE, MINUS_PHASE = 0, 1, 2, 3
KINDS = {"sp_amp": PLUS_AMP, "sel_min_amp": PLUS_AMP, "sp_phase": PLUS_PHASE, "sel_phase": MINUS_PHASE}
CAPTURE_DRIVE = 2
CAPTURE_POST = 4095

# Field groups that a mixed frame can take from the other bank
GROUPS = {
    "ap": {
        "gains": ("ap_kp_amp", "ap_kp_phase", "ap_ki_amp", "ap_ki_phase"),
        "limits": ("int_limit", "out_limit"),
        "OUT_LIMIT": ("out_limit",),
        "INT_LIMIT": ("int_limit",),
    },
    "sel": {
        "gains": ("ap_kp_amp", "ap_ki_amp"),
        "limits": ("int_limit", "out_limit"),
        "SEL_PHASE": ("sel_phase",),
        "RAMP_PHASE_STEP": ("ramp_phase_step",),
        "SEL_DELAY": ("sel_delay",),
        "SEL_MIN_AMP": ("sel_min_amp",),
    },
}
LOOP_FIELDS = {
    "ap": ("ap_kp_amp", "ap_kp_phase", "ap_ki_amp", "ap_ki_phase", "int_limit", "out_limit"),
    "sel": ("ap_kp_amp", "ap_ki_amp", "int_limit", "out_limit", "sel_phase", "ramp_phase_step",
            "sel_delay", "sel_min_amp"),
}


# BANKS
def _banks():
    p0 = {"ch_ctrl": 1, "ramp_amp_step": 0, "ramp_phase_step": 0, "ap_kp_amp": 1024,
          "ap_kp_phase": 1024, "ap_ki_amp": 4096, "ap_ki_phase": 0, "int_limit": 40000,
          "out_limit": 90000, "capture_ctrl": CAPTURE_DRIVE | (CAPTURE_POST << 16)}
    a = dict(p0, ap_ki_phase=2048)
    b = dict(a, ap_kp_amp=2048, ap_kp_phase=-2048, ap_ki_amp=2048, ap_ki_phase=512,
             int_limit=35000, out_limit=50000)
    s0 = dict(a, ch_ctrl=2, sel_phase=0, sel_delay=272, sel_min_amp=-MIN_AMP_MARGIN,
              sel_avg_log2=HOLD_LOG2)
    sa = dict(s0, sel_phase=30000)
    sb = dict(sa, ap_kp_amp=2048, ap_kp_phase=-2048, ap_ki_amp=2048, ap_ki_phase=512,
              int_limit=35000, out_limit=50000, sel_phase=90000, ramp_phase_step=2500,
              sel_delay=784)
    sc = dict(sa, sel_phase=130000, ramp_phase_step=1500)
    sc2 = dict(sc, ramp_phase_step=4000)
    sd = dict(sc2, sel_delay=0, sel_phase=(130000 + (1 << 17) - 1) % TURN, ramp_phase_step=3000)
    return {
        "P0": p0, "A": a, "B": b, "B2": dict(b, out_limit=65000), "C": dict(a, int_limit=25000),
        "D": dict(a, ap_kp_amp=1536, ap_ki_amp=12288),
        "S0": s0, "SA": sa, "SB": sb, "SB2": dict(sb, sel_delay=272), "SC": sc, "SC2": sc2,
        "SD": sd, "SE": dict(sd, sel_min_amp=MIN_AMP_MARGIN), "SF": dict(sd, ap_kp_amp=1536),
        # SEL_MIN_AMP at the detector amplitude and one below it
        "SG": dict(sd, sel_min_amp=0), "SH": dict(sd, sel_min_amp=-1),
        "F0": dict(sd, sel_phase=200000, ramp_phase_step=1500),
        "F1": dict(sd, sel_phase=140000, ramp_phase_step=1500),
    }


BANKS = _banks()

# PARTS
# Clocks are counted from the part's origin, a slot boundary that the bench
# picks. A landing is a slot boundary, and its bank is active from that clock on.
PARTS = [
    {
        "name": "ap", "mode": "ap", "start": "P0", "first_check": 40, "last": 232,
        "setpoint": {"sp_amp": AP_AMP_ERROR, "sp_phase": AP_PHASE_ERROR},
        "rearm_done": [1 + 2 * k for k in range(CHANNELS)],
        "landings": [(256, "A"), (384, "B"), (400, "B2"), (512, "A"), (640, "C"), (768, "A"),
                     (800, "D"), (896, "A")],
    },
    {
        "name": "sel", "mode": "sel", "start": "S0", "first_check": 8, "last": 232,
        "setpoint": {"sp_amp": SEL_AMP_ERROR},
        "landings": [(128, "SA"), (256, "SB"), (272, "SB2"), (384, "SA"), (512, "SC"),
                     (576, "SC2"), (704, "SD"), (768, "SE"), (800, "SD"), (832, "SG"), (848, "SH"),
                     (896, "SF")],
    },
    # A trip leaves every channel fresh. The re-arms place each channel's
    # first frame at its own clock against the landing, and the offset then
    # moves from the SEL_PHASE that frame took.
    {
        "name": "fresh", "mode": "sel", "start": "F0", "last": 64,
        "setpoint": {"sp_amp": SEL_AMP_ERROR},
        "rearm_done": [63 + 4 * k for k in range(CHANNELS)],
        "landings": [(64, "F1")],
    },
]


def bank_at(part, clock):
    name = part["start"]
    for boundary, label in part["landings"]:
        if boundary <= clock:
            name = label
    return name


def frame_bank(part, m):
    return bank_at(part, FRAME_CLOCKS * m + BANK_CLOCK)


# STIMULUS AND DETECTOR
def _round_half_up(value):
    return math.floor(value + 0.5)


def tap_words(k):
    angle = math.radians(TAP_DEG[k])
    return _round_half_up(65536 * math.cos(angle)), _round_half_up(65536 * math.sin(angle))


def detector(k):
    # A constant word passes the CIC at unity and the first tap alone, times 8
    re, im = tap_words(k)
    z = complex(_round_half_up(8 * ADC_WORD[k] * re / 65536), _round_half_up(8 * ADC_WORD[k] * im / 65536))
    return G * abs(z), (math.atan2(z.imag, z.real) * TURN / (2 * math.pi)) % TURN


# CONTROLLER
def tolerance(ua):
    return CONVERT_LSB + (1.0 + ua * 2 * math.pi / TURN) / G


def drive(ua, up):
    u = ctrl.polar_to_iq(ua, up)
    return (min(max(u.real, -(1 << 17)), FULL_SCALE_IQ), min(max(u.imag, -(1 << 17)), FULL_SCALE_IQ))


class State:
    def __init__(self, int_amp=0.0, offset=None):
        self.ctl = ctrl.ApController(0, 0, 0, 0)
        self.ctl.load(int_amp, 0.0)
        self.offset = offset
        self.previous_up = None


def _set_bank(ctl, bank):
    ctl.kp_amp = bank["ap_kp_amp"] / 1024
    ctl.kp_phase = bank["ap_kp_phase"] / 1024
    ctl.ki_amp = bank["ap_ki_amp"] / 65536
    ctl.ki_phase = bank["ap_ki_phase"] / 65536
    ctl.int_limit = float(bank["int_limit"])
    ctl.out_limit = float(bank["out_limit"])


def _zero_setpoint(state, bank, mode):
    # The ramp has not stepped since the re-arm and the detector reads a
    # positive amplitude. With both amplitude gains positive the drive
    # amplitude and the amplitude integrator stay at zero, and a zero
    # AP_KI_PHASE keeps the phase integrator at zero.
    assert bank["ap_kp_amp"] > 0 and bank["ap_ki_amp"] > 0 and state.ctl.int_amp == 0.0
    assert mode == "sel" or (bank["ap_ki_phase"] == 0 and state.ctl.int_phase == 0.0)
    return 0.0


def ap_frame(state, bank, k, zero_setpoint):
    _set_bank(state.ctl, bank)
    if zero_setpoint:
        return _zero_setpoint(state, bank, "ap"), 0.0
    return state.ctl.step(AP_AMP_ERROR[k], AP_PHASE_ERROR[k])


def sel_frame(state, bank, k, valid, fresh, zero_setpoint):
    _set_bank(state.ctl, bank)
    if zero_setpoint:
        ua = _zero_setpoint(state, bank, "sel")
    else:
        ua, _ = state.ctl.step(SEL_AMP_ERROR[k], 0)
    if fresh:
        state.offset = bank["sel_phase"]
        state.previous_up = bank["sel_phase"]
    else:
        state.offset = sel.phase_step_towards(state.offset, bank["sel_phase"], bank["ramp_phase_step"])
    delay = sel.delay_term(SEL_FREQ, bank["sel_delay"]) if valid else 0
    if bank["sel_min_amp"] < 0:
        up = (state.offset + delay) % TURN
    else:
        assert state.previous_up is not None, "a frame that is not live needs a frame before it"
        up = state.previous_up
    state.previous_up = up
    return ua, up


# PARTS
def rearm_timing(part, k):
    """First frame formed after the re-arm and first frame that sees the ramped setpoint."""
    rearm = part["rearm_done"][k] + 1  # the clock that ends with the edge clearing the trip
    formed = (rearm - SUM_CLOCK) // FRAME_CLOCKS + 1
    step_clock = rearm + 1 + (1 - (rearm + 1)) % FRAME_CLOCKS  # first clock after it of frame phase 1
    target = (step_clock + 6 - SUM_CLOCK) // FRAME_CLOCKS
    return formed, target


def tracker_valid(part):
    """Whether SEL_FREQ is valid in a clock. A trip clears it, and so does a frame that is not live."""
    if "rearm_done" in part:
        return lambda clock: False
    clears = [FRAME_CLOCKS * n + VALID_CLEAR_CLOCK for n in range(-16, part["last"] + 1)
              if BANKS[bank_at(part, FRAME_CLOCKS * n + OWN_CLOCK)]["sel_min_amp"] >= 0]
    first_clear = min(clears) if clears else None
    return lambda clock: first_clear is None or clock < first_clear


class Channel:
    """One channel through a part, frame by frame, from its first formed frame."""

    def __init__(self, part, k, target_shift=0):
        self.part = part
        self.k = k
        self.valid = tracker_valid(part)
        if "rearm_done" in part:
            self.formed, self.target = rearm_timing(part, k)
            self.target += target_shift
            self.start = State()
        else:
            # The offset and the amplitude integrator have settled on the start bank
            bank = BANKS[part["start"]]
            self.formed = -(BANK_CLOCK // FRAME_CLOCKS)  # first frame whose clock 4m + 31 is the origin or later
            self.target = self.formed
            self.start = State(int_amp=bank["int_limit"], offset=bank["sel_phase"])

    def step(self, state, m, bank):
        zero = m < self.target
        if self.part["mode"] == "ap":
            return ap_frame(state, bank, self.k, zero)
        fresh = "rearm_done" in self.part and m == self.formed
        return sel_frame(state, bank, self.k, self.valid(FRAME_CLOCKS * m + BANK_CLOCK), fresh, zero)

    def run(self):
        """{m: (ua, up, bank label)} and the state before each frame."""
        frames = {}
        states = {}
        state = copy.deepcopy(self.start)
        for m in range(self.formed, self.part["last"] + 1):
            label = frame_bank(self.part, m)
            states[m] = copy.deepcopy(state)
            ua, up = self.step(state, m, BANKS[label])
            frames[m] = (ua, up, label)
        return frames, states

    def follow(self, state, m, bank):
        """Frames m onwards from the state before frame m, with frame m on `bank`."""
        state = copy.deepcopy(state)
        out = {}
        for j in range(m, min(m + PROBE_SPAN, self.part["last"] + 1)):
            out[j] = self.step(state, j, bank if j == m else BANKS[frame_bank(self.part, j)])
        return out

    def first_checked(self):
        if "first_check" in self.part:
            return self.part["first_check"] + self.k
        return self.formed - TRIP_LEAD


def probes(channel, frames, states):
    """Mixed frames around every landing: (landing, m, offset, variant, frame, I, Q, distance, bound)."""
    part = channel.part
    rows = []
    for index, (boundary, label) in enumerate(part["landings"]):
        for offset in PROBE_OFFSETS:
            m = (boundary + offset - BANK_CLOCK) // FRAME_CLOCKS
            if m < channel.first_checked() or m not in frames:
                continue
            own = BANKS[frame_bank(part, m)]
            other = BANKS[bank_at(part, boundary)] if offset < 0 else BANKS[bank_at(part, boundary - 1)]
            variants = [("bank", LOOP_FIELDS[part["mode"]])] + list(GROUPS[part["mode"]].items())
            for name, fields in variants:
                if all(own[f] == other[f] for f in fields):
                    continue
                mixed = dict(own, **{f: other[f] for f in fields})
                worst = None
                for j, (ua, up) in channel.follow(states[m], m, mixed).items():
                    e_i, e_q = drive(frames[j][0], frames[j][1])
                    x_i, x_q = drive(ua, up)
                    distance = max(abs(x_i - e_i), abs(x_q - e_q))
                    bound = tolerance(frames[j][0]) + tolerance(ua) + WORD_STEP
                    if worst is None or distance - bound > worst[3] - worst[4]:
                        worst = (j, x_i, x_q, distance, bound)
                rows.append((index, m, offset, name) + worst)
    return rows


# SELF-CHECKS
def check_plan():
    problems = []
    for part in PARTS:
        for boundary, _ in part["landings"]:
            if boundary % SLOT_CLOCKS:
                problems.append(f"{part['name']}: landing at clock {boundary} is not a slot boundary")
    delays = {bank["sel_delay"] for bank in BANKS.values() if "sel_delay" in bank}
    for delay in delays:
        terms = {sel.delay_term(SEL_FREQ + e, delay) for e in (-SEL_FREQ_BOUND, 0, SEL_FREQ_BOUND)}
        if len(terms) != 1:
            problems.append(f"SEL_DELAY {delay}: the delay term moves within the SEL_FREQ bound")
    # The amplitude/phase part is checked from a frame where a first ramped
    # frame one earlier or later has left no trace in the integrators.
    ap = PARTS[0]
    for k in range(CHANNELS):
        m = Channel(ap, k).first_checked()
        held = set()
        for shift in (-1, 0, 1):
            state = Channel(ap, k, shift).run()[1][m]
            held.add((state.ctl.int_amp, state.ctl.int_phase))
        if len(held) != 1:
            problems.append(f"channel {k}: the integrators at frame {m} depend on the first ramped frame")
    return problems


def analyse():
    results = {}
    problems = check_plan()
    for part in PARTS:
        for k in range(CHANNELS):
            channel = Channel(part, k)
            frames, states = channel.run()
            rows = probes(channel, frames, states)
            results[(part["name"], k)] = (channel, frames, rows)
            for m, (ua, up, _) in frames.items():
                i, q = drive(ua, up)
                if max(abs(i), abs(q)) >= FULL_SCALE_IQ:
                    problems.append(f"{part['name']} channel {k} frame {m}: drive saturates")
            # Both neighbours of every landing reject the whole other bank and
            # at least one proper part of it.
            for index, (boundary, _) in enumerate(part["landings"]):
                for offset in (-1, 3):
                    m = (boundary + offset - BANK_CLOCK) // FRAME_CLOCKS
                    if m < channel.first_checked() or m not in frames:
                        continue
                    hits = [r for r in rows if r[0] == index and r[2] == offset and r[7] > r[8]]
                    if not any(r[3] == "bank" for r in hits) or not any(r[3] != "bank" for r in hits):
                        problems.append(f"{part['name']} channel {k} landing {index}: no mixed frame "
                                        f"rejected at clock L{offset:+d}")
    for mode in GROUPS:
        for name in GROUPS[mode]:
            for offset in (-1, 3):
                if not any(r[3] == name and r[2] == offset and r[7] > r[8]
                           for part in PARTS if part["mode"] == mode
                           for k in range(CHANNELS) for r in results[(part["name"], k)][2]):
                    problems.append(f"{mode}: {name} from the other bank never rejected at L{offset:+d}")
    return results, problems


# EXPECTATION FILE
def write_expect(path):
    results, problems = analyse()
    if problems:
        raise SystemExit("bank split plan: " + "; ".join(problems))
    lines = [f"channels {CHANNELS}",
             f"freq {SEL_FREQ} {SEL_FREQ_BOUND} {TURN_WORD} {TURN_LOG2} {HOLD_LOG2}"]
    for k in range(CHANNELS):
        re, im = tap_words(k)
        amp, phase = detector(k)
        lines.append(f"stimulus {k} {ADC_WORD[k]} {re} {im} {amp:.3f} {phase:.3f}")
    rejected = 0
    total = 0
    for p, part in enumerate(PARTS):
        lines.append(f"part {p} {part['name']} {part['last']}")
        start = BANKS[part["start"]]
        for field in sorted(list(start) + list(part["setpoint"]), key=lambda f: OFFSETS[f]):
            for k in range(CHANNELS):
                value = part["setpoint"][field][k] if field in part["setpoint"] else start[field]
                lines.append(f"write {p} -1 {k} {OFFSETS[field]} {KINDS.get(field, ABSOLUTE)} {value}")
        for k in range(CHANNELS):
            if "rearm_done" in part:
                lines.append(f"rearm {p} {k} {part['rearm_done'][k]}")
        previous = start
        for index, (boundary, label) in enumerate(part["landings"]):
            lines.append(f"landing {p} {index} {boundary} {bank_at(part, boundary - 1)} {label}")
            bank = BANKS[label]
            for field in sorted(bank, key=lambda f: OFFSETS[f]):
                if bank[field] != previous.get(field):
                    for k in range(CHANNELS):
                        lines.append(f"write {p} {index} {k} {OFFSETS[field]} {KINDS.get(field, ABSOLUTE)} "
                                     f"{bank[field]}")
            previous = bank
        for k in range(CHANNELS):
            channel, frames, rows = results[(part["name"], k)]
            lines.append(f"first {p} {k} {channel.first_checked()}")
            for m in range(channel.first_checked(), part["last"] + 1):
                if m < channel.formed:
                    # Tripped, and then waiting for the first new drive: the drive source presents zero
                    lines.append(f"frame {p} {k} {m} 0.000 0.000 0.000 0.000 0.000 trip")
                    continue
                ua, up, label = frames[m]
                i, q = drive(ua, up)
                lines.append(f"frame {p} {k} {m} {i:.3f} {q:.3f} {tolerance(ua):.3f} {ua:.3f} {up:.3f} {label}")
            for index, m, offset, name, j, x_i, x_q, distance, bound in rows:
                total += 1
                rejected += distance > bound
                lines.append(f"probe {p} {index} {k} {m} {offset} {name} {j} {x_i:.3f} {x_q:.3f} "
                             f"{distance:.1f} {bound:.1f}")
    lines.append("end")
    Path(path).parent.mkdir(parents=True, exist_ok=True)
    Path(path).write_text("\n".join(lines) + "\n")
    return (f"bank split: {len(PARTS)} parts, {sum(len(p['landings']) for p in PARTS)} landings, "
            f"{rejected} of {total} mixed frames rejected")


def main(argv):
    if len(argv) != 2:
        raise SystemExit("usage: python3 -m ub_model.bank_split OUT")
    print(write_expect(argv[1]))


if __name__ == "__main__":
    main(sys.argv)
