import json
import math
import os
from multiprocessing import Pool
from pathlib import Path

import numpy as np

from . import ddc, loop, sel, vsum

TURN = 1 << 18
LOOP_CASES = Path(__file__).resolve().parents[2] / "tests" / "cases" / "top_loop.json"
PREFIX = "SEL_PULL"

# Drive latencies the expectations are taken at, the I/Q budget of the hold
# tests and the specification's amplitude/phase latency, which SEL shares
# because its phase path runs through the amplitude/phase pipeline
LATENCY = {"iq": 27, "ap": vsum.LATENCY_AP, "sel": vsum.LATENCY_AP}
# The handover figures are also run at these, to report their spread
LATENCY_SPREAD = ({"iq": 20, "ap": 40, "sel": 40}, {"iq": 32, "ap": 64, "sel": 64})
SEED = 7

# TEST CAVITY AND LOOP
HALF_BW_HZ = 10e3
SP_AMP = 40000
LIMIT = 80000  # keeps a full drive at resonance below ADC full scale
GAIN = 4.0
INT_CORNER_HZ = 20e3
SEL_MIN_AMP = 800  # below the off-resonance response to a clamped drive at 40 half-bandwidths

# TRACKER AND TUNER
# A window of 16 frames gives two steps of 1 kHz per decision. The decision
# holds for a window and the estimate trails the resonance while the field
# follows it, so the tuner stops two to four steps inside the deadband, 4 kHz
# to 6 kHz from the channel frequency, and never crosses it.
AVG_LOG2 = 4
WINDOW_HZ = 10000.0
DEADBAND_HZ = 8000.0
PULSE_WIDTH = 8
PULSE_INTERVAL = 32
HZ_PER_STEP = -1000.0  # a step up lowers the resonance
PULL_DETUNE_HZ = 400e3
PULL_START = 400
PULL_QUIET = 2600  # clocks at the end with the tuner at rest, SEL_FREQ averaged over them
FREQ_READS = 32
FREQ_READ_CLOCKS = 64

# HANDOVER
HO_DETUNE_HZ = {"iq": 2000.0, "ap": -2000.0}  # the A/P case turns against its move
HO_MOVE = {"iq": 32768, "ap": 32768}  # setpoint 45 degrees from the phase read
HO_RAMP = 64
HO_START = 400
HO_SWITCH = 6400  # past the worst PLL settling of the lock test's gains
HO_READ_LEAD = 32  # last phase read ends this many clocks before the switch
HO_SETTLE = 2600
REF_CLOCKS = 800
SWITCH_SPAN = 100  # DAC words after the switch searched for the drive step

# ENTRY
ENTRY_DETUNE_HZ = HALF_BW_HZ * math.tan(math.radians(30.0))
ENTRY_SP_PHASE = 2400
ENTRY_RAMP = 24
ENTRY_START = 400
ENTRY_PRE = 2400  # amplitude/phase mode starts from a filled cavity, handed over from I/Q
ENTRY_SWITCH = 5200
ENTRY_END = 6200
DRIFT_FROM = 100


def hz_to_freq(hz):
    return int(round(sel.hz_to_freq(hz)))


def base_case():
    spec = json.loads(LOOP_CASES.read_text())["common"]
    num, den = spec["carrier_turns_num"]
    word = int(round(num * (1 << 48) / den))
    carrier = word / (1 << 48)
    tap_words = ddc.taps_to_int(ddc.image_null_taps(carrier * ddc.FS))
    rotation = np.exp(-2j * np.pi * loop.loop_phase_turns(carrier))
    kp = GAIN * rotation
    ki_mag = GAIN * 2 * np.pi * INT_CORNER_HZ / ddc.FS_DEC
    ki = ki_mag * rotation
    return {
        "carrier_turns": carrier,
        "half_bw_hz": HALF_BW_HZ,
        "taps": [complex(re, im) / ddc.TAP_ONE for re, im in tap_words],
        "adc_noise_lsb": spec["adc_noise_lsb"],
        "sp_amp": SP_AMP,
        "sp_phase": 0,
        "ramp_amp_step": 0,
        "ramp_phase_step": 0,
        "kp": [int(round(kp.real * 1024)), int(round(kp.imag * 1024))],
        "ki": [int(round(ki.real * 65536)), int(round(ki.imag * 65536))],
        "ap_kp": [int(round(GAIN * 1024))] * 2,
        "ap_ki": [int(round(ki_mag * 65536))] * 2,
        "int_limit": LIMIT,
        "out_limit": LIMIT,
        "sel_phase": sel.sel_phase_word(carrier),
        "sel_delay": sel.sel_delay_word(LATENCY["sel"]),
        "sel_min_amp": SEL_MIN_AMP,
        "sel_avg_log2": AVG_LOG2,
    }


# TUNER IN SEL
class SelTuner:
    """Tuner decisions on completed tracker windows and the motor they move.

    The decision of a window is taken in the clock after SEL_FREQ shows it and
    holds until the next window, a tracker clear or a window with too little
    field. Pulses repeat every interval, and a new direction is set one
    interval before its first pulse. Each pulse moves the resonance by
    HZ_PER_STEP from the clock in which it rises.
    """

    def __init__(self, base_hz, min_amp):
        self.base_hz = base_hz
        self.min_amp = min_amp
        self.position = 0
        self.direction = 0  # low after reset, counts as set
        self.decision = 0
        self.decide_at = None
        self.last_event = None  # last pulse start or direction change
        self.steps = []  # (clock, +1 up or -1 down, detuning before the step)
        self.in_window_clock = None
        self.freq_at_decision = 0
        self.amp_at_decision = 0.0

    def __call__(self, clock, view):
        if view.done:
            self.decide_at = clock + 1
            self.freq_at_decision = view.freq
            self.amp_at_decision = view.cav_amp
        if not view.valid:
            self.decision = 0
            self.decide_at = None
        if self.in_window_clock is None and view.valid and abs(view.freq) <= hz_to_freq(WINDOW_HZ):
            self.in_window_clock = clock + 1
        if self.decide_at == clock:
            self.decide_at = None
            freq = self.freq_at_decision
            if self.amp_at_decision < self.min_amp or abs(freq) <= hz_to_freq(DEADBAND_HZ):
                self.decision = 0
            else:
                self.decision = 1 if freq > 0 else -1
        if self.decision == 0:
            return None
        wanted = 1 if self.decision > 0 else 0
        ready = self.last_event is None or clock - self.last_event >= PULSE_INTERVAL
        if not ready:
            return None
        self.last_event = clock
        if wanted != self.direction:
            self.direction = wanted
            return None
        detune = self.detune()
        self.position += 1 if wanted else -1
        self.steps.append((clock, 1 if wanted else -1, detune))
        return self.detune()

    def detune(self):
        return self.base_hz + HZ_PER_STEP * self.position


def run_pull(sign):
    case = base_case()
    case.update(detune_hz=sign * PULL_DETUNE_HZ, mode="sel", loop_start_clock=PULL_START, clocks=20000)
    tuner = SelTuner(sign * PULL_DETUNE_HZ, SEL_MIN_AMP)
    result = sel.simulate(case, LATENCY, seed=SEED, tuner=tuner)
    if tuner.in_window_clock is None or not tuner.steps:
        raise SystemExit(f"sel_pull: the model does not pull the cavity in from {sign * PULL_DETUNE_HZ:.0f} Hz")
    wrong = sum(1 for _, step, before in tuner.steps if step * before <= 0)
    last_step = tuner.steps[-1][0]
    end = 16 * math.ceil((last_step + PULL_QUIET + 1400) / 16)
    # SEL_FREQ averaged as the bench reads it over the quiet stretch
    clocks = result["clock"]
    reads = [end - PULL_QUIET + 40 + FREQ_READ_CLOCKS * i for i in range(FREQ_READS)]
    if reads[-1] > clocks[-1]:
        raise SystemExit("sel_pull: the pull-in run is too short for its quiet stretch")
    freq = np.mean([result["sel_freq"][np.searchsorted(clocks, c)] for c in reads])
    final_hz = tuner.detune()
    return {
        "sign": sign,
        "in_window_clock": tuner.in_window_clock,
        "steps": len(tuner.steps),
        "wrong": wrong,
        "last_step": last_step,
        "final_hz": final_hz,
        "offset_hz": sel.freq_to_hz(freq) - final_hz,
        "end": end,
    }


# HANDOVER
# SEL starts on the empty cavity, so its entry frame is not live and starts
# from SEL_PHASE as a fresh frame does. SEL runs with a phase step of 0, and
# the ramp step comes with the handover commit.
def handover_case(mode, latency):
    case = base_case()
    end = HO_SWITCH + 4 * math.ceil(abs(HO_MOVE[mode]) / HO_RAMP) + HO_SETTLE
    end = 16 * math.ceil(end / 16)
    case.update(detune_hz=HO_DETUNE_HZ[mode], mode="sel", loop_start_clock=HO_START, clocks=HO_SWITCH)
    # The bench reads CAV_PHASE up to the read lead before the switch and sets
    # the setpoint a fixed move from it.
    before = sel.simulate(case, latency, seed=SEED)
    read_frame = (HO_SWITCH - HO_READ_LEAD - 34) // 4
    phase_read = int(before["phase"][read_frame]) % TURN
    amp_read = float(before["amp"][read_frame])
    sp_phase = (phase_read + HO_MOVE[mode]) % TURN
    case.update(clocks=end, switches=[{"clock": HO_SWITCH, "mode": mode}],
                events=[{"clock": HO_SWITCH, "kind": "setpoint", "amp": SP_AMP, "phase": sp_phase},
                        {"clock": HO_SWITCH, "kind": "bank", "ramp_phase_step": HO_RAMP}])
    result = sel.simulate(case, latency, seed=SEED)

    clocks = result["clock"]
    env = result["envelope"]
    angle = np.angle(env, deg=True)
    first = np.searchsorted(clocks, HO_SWITCH - 1)
    last = np.searchsorted(clocks, end)
    direction = 1.0 if HO_MOVE[mode] > 0 else -1.0
    step_deg = HO_RAMP * 360.0 / TURN
    moved = np.cumsum(wrap_deg(np.diff(angle[first:last])))
    frames = (clocks[first + 1:last] - HO_SWITCH + 1) / 4.0
    lead = float(np.max(direction * moved - frames * step_deg))
    back = float(max(0.0, np.max(-direction * moved)))

    ref_first = np.searchsorted(clocks, end - REF_CLOCKS)
    reference = env[ref_first:last].mean()
    error = np.abs(env[first + 1:ref_first] - reference)
    drive = result["drive"][ref_first:last].mean()
    drive_turns = (np.angle(drive) / (2 * np.pi) - sp_phase / TURN + 0.5) % 1.0 - 0.5
    return {
        "mode": mode,
        "end": end,
        "phase_read": phase_read,
        "amp": amp_read,
        "move_deg": float(moved[-1]),
        "lead_deg": lead,
        "back_deg": back,
        "rms": float(np.sqrt(np.mean(error ** 2))),
        "peak": float(error.max()),
        "field": float(abs(reference)),
        "drive_turns": float(drive_turns),
        "jump": largest_step(result, latency, HO_SWITCH - 8, HO_SWITCH + SWITCH_SPAN),
    }


# ENTRY
def entry_case(mode, sign):
    case = base_case()
    switches = [{"clock": ENTRY_SWITCH, "mode": "sel"}]
    if mode == "ap":
        switches.insert(0, {"clock": ENTRY_PRE, "mode": "ap"})
    case.update(detune_hz=sign * ENTRY_DETUNE_HZ, mode="iq", loop_start_clock=ENTRY_START, sp_phase=ENTRY_SP_PHASE,
                ramp_phase_step=ENTRY_RAMP, clocks=ENTRY_END, switches=switches)
    result = sel.simulate(case, LATENCY, seed=SEED)
    dac = dac_drives(result, LATENCY, 0, ENTRY_END)
    early = dac[ENTRY_SWITCH + DRIFT_FROM:ENTRY_SWITCH + DRIFT_FROM + 40].mean()
    late = dac[ENTRY_END - 40:ENTRY_END].mean()
    return {
        "mode": mode,
        "sign": sign,
        "jump": largest_step(result, LATENCY, ENTRY_SWITCH - 8, ENTRY_SWITCH + SWITCH_SPAN),
        "drift_deg": float(wrap_deg(np.degrees(np.angle(late) - np.angle(early)))),
    }


# DAC SEQUENCE
def dac_drives(result, latency, first, last):
    """Drive held by the DAC in each clock, indexed by the clock of the load edge.

    A drive of frame m applies from edge 4m + 3 + latency of its mode, and a
    drive of another mode queued to apply after it is dropped.
    """
    applied = []
    for frame, (mode, drive) in enumerate(zip(result["mode"], result["drive"])):
        apply = 4 * frame + 3 + latency[mode]
        applied = [item for item in applied if item[1] == mode or item[0] < apply]
        applied.append((apply, mode, drive))
    applied.sort(key=lambda item: item[0])
    held = np.zeros(last + 1, dtype=complex)
    index = 0
    value = 0j
    for clock in range(last + 1):
        while index < len(applied) and applied[index][0] <= clock:
            value = applied[index][2]
            index += 1
        held[clock] = value
    return held


def largest_step(result, latency, first, last):
    held = dac_drives(result, latency, first, last)
    return float(np.max(np.abs(np.diff(held[first:last + 1]))))


def wrap_deg(value):
    return (np.asarray(value) + 180.0) % 360.0 - 180.0


# BENCH CONSTANTS
def _job(job):
    kind, args = job
    if kind == "pull":
        return run_pull(*args)
    if kind == "handover":
        return handover_case(*args)
    return entry_case(*args)


def top_lines():
    """Bench constants of this group and a summary line."""
    jobs = [("pull", (1.0,)), ("pull", (-1.0,))]
    jobs += [("handover", (mode, LATENCY)) for mode in ("iq", "ap")]
    jobs += [("handover", (mode, lat)) for mode in ("iq", "ap") for lat in LATENCY_SPREAD]
    jobs += [("entry", (mode, sign)) for mode in ("iq", "ap") for sign in (1.0, -1.0)]
    with Pool(min(len(jobs), os.cpu_count() or 1)) as pool:
        results = pool.map(_job, jobs)
    pull = results[0:2]
    handover = dict(zip(("iq", "ap"), results[2:4]))
    spread = results[4:8]
    entry = results[8:12]

    for side in pull:
        if side["wrong"]:
            raise SystemExit(f"sel_pull: the model steps the wrong way {side['wrong']} times")
    case = base_case()
    p = PREFIX
    lines = [
        f"localparam real {p}_HALF_BW_HZ = {HALF_BW_HZ:.1f};",
        f"localparam int {p}_SP_AMP = {SP_AMP};",
        f"localparam int {p}_LIMIT = {LIMIT};",
        f"localparam int {p}_KP_RE = {case['kp'][0]};",
        f"localparam int {p}_KP_IM = {case['kp'][1]};",
        f"localparam int {p}_KI_RE = {case['ki'][0]};",
        f"localparam int {p}_KI_IM = {case['ki'][1]};",
        f"localparam int {p}_AP_KP = {case['ap_kp'][0]};",
        f"localparam int {p}_AP_KI = {case['ap_ki'][0]};",
        f"localparam int {p}_SEL_PHASE = {case['sel_phase']};",
        f"localparam int {p}_SEL_DELAY = {case['sel_delay']};",
        f"localparam int {p}_SEL_MIN_AMP = {SEL_MIN_AMP};",
        f"localparam int {p}_AVG_LOG2 = {AVG_LOG2};",
        f"localparam longint {p}_WINDOW = {hz_to_freq(WINDOW_HZ)};",
        f"localparam longint {p}_DEADBAND = {hz_to_freq(DEADBAND_HZ)};",
        f"localparam int {p}_SWITCH_SPAN = {SWITCH_SPAN};",
        f"localparam int {p}_REF_CLOCKS = {REF_CLOCKS};",
        # pull-in, index 0 above the channel frequency and 1 below
        f"localparam real {p}_DETUNE_HZ = {PULL_DETUNE_HZ:.1f};",
        f"localparam real {p}_HZ_PER_STEP = {HZ_PER_STEP:.1f};",
        f"localparam int {p}_PULSE_WIDTH = {PULSE_WIDTH};",
        f"localparam int {p}_PULSE_INTERVAL = {PULSE_INTERVAL};",
        f"localparam int {p}_START = {PULL_START};",
        f"localparam int {p}_END = {max(side['end'] for side in pull)};",
        f"localparam int {p}_QUIET = {PULL_QUIET};",
        f"localparam int {p}_FREQ_READS = {FREQ_READS};",
        f"localparam int {p}_FREQ_READ_CLOCKS = {FREQ_READ_CLOCKS};",
        f"localparam int {p}_MODEL_WINDOW_CLOCK [2] = '{{{pull[0]['in_window_clock']}, {pull[1]['in_window_clock']}}};",
        f"localparam int {p}_MODEL_STEPS [2] = '{{{pull[0]['steps']}, {pull[1]['steps']}}};",
        f"localparam real {p}_MODEL_FREQ_OFFSET_HZ [2] = '{{{pull[0]['offset_hz']:.2f}, {pull[1]['offset_hz']:.2f}}};",
        f"localparam int {p}_HO_READ_LEAD = {HO_READ_LEAD};",
    ]
    for mode, ho in handover.items():
        q = f"{p}_HO_{mode.upper()}"
        lines += [
            f"localparam real {q}_DETUNE_HZ = {HO_DETUNE_HZ[mode]:.1f};",
            f"localparam int {q}_START = {HO_START};",
            f"localparam int {q}_SWITCH = {HO_SWITCH};",
            f"localparam int {q}_END = {ho['end']};",
            f"localparam int {q}_RAMP = {HO_RAMP};",
            f"localparam int {q}_MOVE = {HO_MOVE[mode]};",
            f"localparam real {q}_AMP = {ho['amp']:.1f};",
            f"localparam real {q}_MOVE_DEG = {ho['move_deg']:.4f};",
            f"localparam real {q}_LEAD_DEG = {ho['lead_deg']:.4f};",
            f"localparam real {q}_BACK_DEG = {ho['back_deg']:.4f};",
            f"localparam real {q}_RMS = {ho['rms']:.3f};",
            f"localparam real {q}_PEAK = {ho['peak']:.3f};",
            f"localparam real {q}_FIELD = {ho['field']:.3f};",
            f"localparam real {q}_DRIVE_TURNS = {ho['drive_turns']:.6f};",
        ]
    for mode in ("iq", "ap"):
        q = f"{p}_ENTRY_{mode.upper()}"
        rows = [e for e in entry if e["mode"] == mode]
        lines += [
            f"localparam real {q}_DETUNE_HZ = {ENTRY_DETUNE_HZ:.3f};",
            f"localparam int {q}_START = {ENTRY_START};",
            f"localparam int {q}_SWITCH = {ENTRY_SWITCH};",
            f"localparam int {q}_END = {ENTRY_END};",
            f"localparam real {q}_JUMP [2] = '{{{rows[0]['jump']:.2f}, {rows[1]['jump']:.2f}}};",
            f"localparam real {q}_DRIFT_DEG [2] = '{{{rows[0]['drift_deg']:.4f}, {rows[1]['drift_deg']:.4f}}};",
        ]
    lines += [
        f"localparam int {p}_ENTRY_SP_PHASE = {ENTRY_SP_PHASE};",
        f"localparam int {p}_ENTRY_RAMP = {ENTRY_RAMP};",
        f"localparam int {p}_ENTRY_PRE = {ENTRY_PRE};",
        f"localparam int {p}_DRIFT_FROM = {DRIFT_FROM};",
    ]

    rms = {mode: [ho["rms"] for ho in spread if ho["mode"] == mode] + [handover[mode]["rms"]] for mode in handover}
    summary = [
        "sel_pull: pull-in %s" % ", ".join(
            f"{s['sign'] * PULL_DETUNE_HZ / 1e3:+.0f} kHz in {s['steps']} steps, window at clock {s['in_window_clock']},"
            f" rest {s['final_hz']:.0f} Hz" for s in pull),
        "sel_pull: handover %s" % ", ".join(
            f"{m} move {h['move_deg']:.1f} deg rms {h['rms']:.1f} ({min(rms[m]):.1f}..{max(rms[m]):.1f} over latency)"
            f" peak {h['peak']:.1f} step {h['jump']:.0f}" for m, h in handover.items()),
        "sel_pull: entry %s" % ", ".join(
            f"{e['mode']}{'+' if e['sign'] > 0 else '-'} step {e['jump']:.0f} drift {e['drift_deg']:.2f} deg" for e in entry),
    ]
    return lines, "\n".join(summary)
