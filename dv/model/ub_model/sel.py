import json
import math
import os
from multiprocessing import Pool
from pathlib import Path

import numpy as np

from . import ctrl, ddc, loop, vsum

TURN = 1 << 18
FREQ_SCALE = 1 << 32  # SEL_FREQ LSB per turn per frame
FRAME_RATE = ddc.FS_DEC
FRAME_CLOCKS = 4
# Clock offsets within the frame timing of the specification
FREQ_SHOW_CLOCK = 37  # a window whose last frame is m shows in clock 4m + 37
DELAY_SAMPLE_CLOCK = 31  # SEL_FREQ and SEL_DELAY of frame m are those of clock 4m + 31
# The model takes the mode and bank values of frame m from clock 4m + 31 as well. The
# specification takes the bank of an amplitude/phase or SEL frame from that clock too, but
# it runs the first frame of a new mode on the bank before the commit, one frame before
# the model's first frame of that mode.
BANK_SAMPLE_CLOCK = 31
CASES = Path(__file__).resolve().parents[2] / "tests" / "cases" / "top_sel.json"
LATENCY_LIMIT = 64
LATENCY_TABLE = range(36, LATENCY_LIMIT + 1)


# UNITS

def hz_to_freq(hz):
    return hz / FRAME_RATE * FREQ_SCALE


def freq_to_hz(freq):
    return freq * FRAME_RATE / FREQ_SCALE


def loop_delay_frames(latency):
    """Loop delay seen by a phasor turning at the cavity offset, in frames.

    The detector phase of frame m belongs to sample 8m - 11.5 (CIC 10.5 samples, taps one
    frame), and its drive acts on the resonator over samples 8m + 8 + 2L to 8m + 15 + 2L
    (DAC word at edge 4m + 3 + L, held one frame, two samples of plant delay).
    """
    return (23 + 2 * latency) / 8.0


def sel_delay_word(latency):
    return int(round(256 * loop_delay_frames(latency)))


def sel_phase_word(carrier_turns):
    # Cancels the carrier rotation of the transmit lag and the plant delay
    return int(round(-loop.loop_phase_turns(carrier_turns) * TURN)) % TURN


def delay_term(sel_freq, sel_delay):
    # Python's // floors negative products, as the specification does
    return (int(sel_freq) * int(sel_delay) // (1 << 22)) % TURN


def phase_step_towards(value, target, step):
    # Shorter way round, half a turn moving negative, as the setpoint ramp
    diff = ctrl.wrap_phase(int(target) - int(value))
    if step:
        diff = max(-step, min(step, diff))
    return (int(value) + diff) % TURN


# FREQUENCY TRACKER

class Tracker:
    """Window sum of wrapped frame phase differences, as the frequency tracker forms it."""

    def __init__(self, min_amp, avg_log2):
        self.min_amp = min_amp
        self.avg_log2 = avg_log2
        self.freq = 0
        self.valid = False
        self.clear()

    def clear(self):
        self.previous = None
        self.total = 0.0
        self.count = 0
        self.window_log2 = None
        self.valid = False

    def frame(self, amp, phase):
        """Takes one detector output. Returns the new SEL_FREQ when a window completes."""
        if not amp > self.min_amp:
            self.clear()
            return None
        if self.previous is None:
            self.previous = phase
            return None
        if self.count == 0:
            self.window_log2 = self.avg_log2
        self.total += ctrl.wrap_phase(phase - self.previous)
        self.previous = phase
        self.count += 1
        if self.count < 1 << self.window_log2:
            return None
        self.freq = math.floor(self.total * (1 << 14) / (1 << self.window_log2))
        self.valid = True
        self.total = 0.0
        self.count = 0
        return self.freq


class TunerView:
    """What a tuner hook sees in one clock: the register values of that clock."""

    def __init__(self):
        self.clock = 0
        self.freq = 0
        self.valid = False
        self.done = False
        self.cav_amp = 0.0
        self.mode = "iq"
        self.detune_hz = 0.0


# CLOSED LOOP

def _amp_step(ap, ea):
    # Amplitude half of amplitude/phase mode, the same clamps and anti-windup
    raw = ap.kp_amp * ea + ap.int_amp
    ua = min(max(raw, 0.0), ap.out_limit)
    increment = ap.ki_amp * ea
    if (raw > ap.out_limit and increment > 0) or (raw < 0.0 and increment < 0):
        increment = 0.0
    ap.int_amp = min(max(ap.int_amp + increment, 0.0), ap.int_limit)
    return ua


def simulate(case, latency, seed=1, tuner=None):
    """Closed loop of one channel in floating point, clock by clock, with SEL.

    case holds the plant and the channel bank:
      carrier_turns     channel and bench carrier, turns per sample
      half_bw_hz        cavity half-bandwidth
      detune_hz         resonance minus channel frequency at clock 0
      taps              three complex cavity taps, unity 1.0
      adc_noise_lsb     rms ADC noise (0 for none)
      clocks            length of the run
      loop_start_clock  slot boundary from which the bank below is active. Before it the
                        channel runs I/Q mode with zero gains and forms zero drives
      mode              "iq", "ap" or "sel" from loop_start_clock
      switches          optional [{"clock": c, "mode": m}], a mode commit landing at the slot
                        boundary c
      fresh             optional, True starts as after a re-arm: no drive was formed before
                        the loop starts, so a SEL start takes o and h from SEL_PHASE
      sp_amp, sp_phase, ramp_amp_step, ramp_phase_step
      kp, ki            I/Q gains as register words [re, im] (2^-10, 2^-16)
      ap_kp, ap_ki      [amplitude, phase] register words
      int_limit, out_limit
      sel_phase, sel_delay, sel_min_amp, sel_avg_log2   SEL bank words
      events            optional [{"clock": c, "kind": k, ...}]:
                        "detune" (hz) and "beam" (amp, phase_rad against the bench carrier)
                        act on the plant from the first sample of clock c, "bank" (any bank
                        key above) and "setpoint" (amp, phase) land at the slot boundary c
      drive_gain        optional DAC-to-resonator gain, 1.0 by default
    latency: {"iq": L, "ap": L, "sel": L}, clocks from edge 4m + 3 to the DAC word that
      carries the drive of frame m, for each mode that runs.
    seed: seed of the ADC noise.
    tuner: optional hook tuner(clock, view), called at the start of every clock before the
      plant steps the two samples of that clock. view is a TunerView with SEL_FREQ, the valid
      bit and the latest cavity amplitude as the registers show them in that clock, done
      set in the first clock that shows a completed window, the active mode and the present
      detuning. It returns a new detuning in Hz, applied from that clock on, or None.

    Frame m uses the bank, the mode, SEL_FREQ, the valid bit and SEL_DELAY of clock 4m + 30.
    A mode change landing at c (the start from I/Q mode included) clears the tracker at edge
    c, drops a frame taking effect at that edge and clears the valid bit from clock c + 1.

    Returns a dict of per-frame arrays: clock (4m + 3), envelope (the bench's envelope at
    sample 8m + 7), field (4 G |envelope|, in detector units), amp and phase (detector
    output), measured (DDC output), drive, mode, live, sel_freq and valid (as shown in clock
    4m + 3), delay (the delay term of a SEL frame, 0 in other modes) and detune_hz; and
    windows, a list of (last frame, show clock, SEL_FREQ).
    """
    rng = np.random.default_rng(seed)
    carrier = case["carrier_turns"]
    cavity = loop.Cavity(carrier, case["half_bw_hz"], case.get("detune_hz", 0.0))
    taps = [complex(t) for t in case.get("taps", [1.0, 0.0, 0.0])]
    clocks = int(case["clocks"])
    samples = 2 * clocks
    start = int(case["loop_start_clock"])
    drive_gain = case.get("drive_gain", 1.0)

    # BANK SCHEDULE
    bank = {key: case[key] for key in BANK_KEYS}
    schedule = [(start, {"mode": case["mode"], "setpoint": (case["sp_amp"], case["sp_phase"])})]
    schedule += [(s["clock"], {"mode": s["mode"]}) for s in case.get("switches", [])]
    for event in case.get("events", []):
        if event["kind"] == "bank":
            schedule.append((event["clock"], {k: v for k, v in event.items() if k not in ("clock", "kind")}))
        elif event["kind"] == "setpoint":
            schedule.append((event["clock"], {"setpoint": (event["amp"], event["phase"])}))
    schedule.sort(key=lambda item: item[0])
    plant_events = sorted((e for e in case.get("events", []) if e["kind"] in ("detune", "beam")),
                          key=lambda e: e["clock"])
    mode_changes = []
    active = "iq"
    for landing, values in schedule:
        if values.get("mode", active) != active:
            active = values["mode"]
            mode_changes.append(landing)

    iq, ap = _controllers(bank)
    ramp = ctrl.Ramp(bank["ramp_amp_step"], bank["ramp_phase_step"])
    tracker = Tracker(bank["sel_min_amp"], bank["sel_avg_log2"])

    # CARRIER TABLES AND NOISE
    n = np.arange(samples)
    rx = np.exp(-2j * np.pi * ((carrier * n) % 1.0)).tolist()
    tx = (np.exp(2j * np.pi * ((carrier * (n - loop.TX_LAG_SAMPLES)) % 1.0)) * loop.DAC_SCALE).tolist()
    noise_lsb = case.get("adc_noise_lsb", 0.0)
    noise = (rng.normal(0.0, noise_lsb, samples) if noise_lsb else np.zeros(samples)).tolist()
    h = ddc.cic_impulse().tolist()
    mixed = [0j] * samples
    comb = [0j, 0j, 0j]
    x_delay = [0.0] * loop.PLANT_DELAY_SAMPLES
    beam_amp = 0.0
    beam_phase = 0.0

    # LOOP STATE
    mode = None  # active mode of the running loop, None before the start
    frame_mode_before = "iq"
    fresh = bool(case.get("fresh", False))
    queue = []  # [apply clock, mode tag, drive]
    drive = 0j
    last_drive = 0j
    offset = 0
    up_before = 0
    freq_shown = 0
    valid_shown = False
    pending = []  # [show clock, SEL_FREQ or None, valid]
    cav_amp_shown = 0.0
    done = False
    view = TunerView()

    out = {key: [] for key in ("clock", "envelope", "amp", "phase", "measured", "drive", "mode", "live",
                               "sel_freq", "valid", "delay", "detune_hz")}
    windows = []

    for sample in range(samples):
        clock = sample >> 1

        if not sample & 1:
            # PLANT EVENTS
            while plant_events and plant_events[0]["clock"] <= clock:
                event = plant_events.pop(0)
                if event["kind"] == "detune":
                    cavity.set_detune(event["hz"])
                else:
                    beam_amp = event["amp"]
                    beam_phase = event.get("phase_rad", 0.0)

            # REGISTERS OF THIS CLOCK
            while pending and pending[0][0] <= clock:
                _, value, valid = pending.pop(0)
                if value is not None:
                    freq_shown = value
                    done = True
                valid_shown = valid
            if tuner is not None:
                view.clock = clock
                view.freq = freq_shown
                view.valid = valid_shown
                view.done = done
                view.cav_amp = cav_amp_shown
                view.mode = mode or "iq"
                view.detune_hz = cavity.detune_hz
                new_detune = tuner(clock, view)
                if new_detune is not None:
                    cavity.set_detune(new_detune)
            done = False

            # DRIVE
            while queue and queue[0][0] <= clock:
                drive = queue.pop(0)[2]

        # PICKUP AND ADC
        value = cavity.step(x_delay[0]) + noise[sample]
        mixed[sample] = min(max(math.floor(value + 0.5), -32768), 32767) * rx[sample]

        # FRAME
        if sample & 7 == 7:
            frame = sample >> 3
            bank_clock = 4 * frame + BANK_SAMPLE_CLOCK
            out["clock"].append(4 * frame + 3)
            out["envelope"].append(cavity.envelope(sample))
            out["detune_hz"].append(cavity.detune_hz)

            # Bank, mode and setpoint as the frame's controller sees them
            while schedule and schedule[0][0] <= bank_clock:
                landing, values = schedule.pop(0)
                if "mode" in values:
                    mode = values["mode"]
                if "setpoint" in values:
                    ramp.target(*values["setpoint"])
                for key in BANK_KEYS:
                    if key in values:
                        bank[key] = values[key]
                if any(key in values for key in GAIN_KEYS):
                    iq, ap = _controllers(bank, iq, ap)
                ramp.step_amp = int(bank["ramp_amp_step"])
                ramp.step_phase = int(bank["ramp_phase_step"])
                tracker.min_amp = bank["sel_min_amp"]
                tracker.avg_log2 = bank["sel_avg_log2"]

            # DDC AND DETECTOR
            c = 0j
            if sample >= 21:
                for k in range(22):
                    c += h[k] * mixed[sample - k]
            comb = [c, comb[0], comb[1]]
            z = 8.0 * (taps[0] * comb[0] + taps[1] * comb[1] + taps[2] * comb[2])
            amp = ctrl.G * abs(z)
            phase = (math.atan2(z.imag, z.real) / (2 * math.pi) * TURN) % TURN
            live = amp > bank["sel_min_amp"]
            out["measured"].append(z)
            out["amp"].append(amp)
            out["phase"].append(phase)
            out["live"].append(live)
            out["sel_freq"].append(freq_shown)
            out["valid"].append(valid_shown)
            cav_amp_shown = amp

            # Frequency tracker, in every mode
            effect = 4 * frame + FREQ_SHOW_CLOCK - 1
            dropped = False
            while mode_changes and mode_changes[0] <= effect:
                change = mode_changes.pop(0)
                tracker.clear()
                pending.append([change + 1, None, False])
                dropped = change == effect
            result = None if dropped else tracker.frame(amp, phase)
            if result is not None:
                pending.append([4 * frame + FREQ_SHOW_CLOCK, result, True])
                windows.append((frame, 4 * frame + FREQ_SHOW_CLOCK, result))
            elif not live and not dropped:
                pending.append([4 * frame + FREQ_SHOW_CLOCK, None, False])
            pending.sort(key=lambda item: item[0])

            # Controller
            delay = 0
            if mode is None:
                u = 0j
                out["mode"].append("iq")
            else:
                entry = mode != frame_mode_before
                phase_before = ramp.phase
                ramp_amp, ramp_phase = ramp.step()
                if mode == "iq":
                    if entry:
                        iq.load(last_drive)
                    u = iq.step(ctrl.polar_to_iq(ramp_amp, ramp_phase) - z)
                elif mode == "ap":
                    if entry:
                        ap.load(*ctrl.iq_to_polar(last_drive))
                    ua, up = ap.step(ramp_amp - amp, ctrl.wrap_phase(ramp_phase - phase))
                    u = ctrl.polar_to_iq(ua, up)
                else:
                    ramp.phase = int(round(phase)) % TURN if live else phase_before
                    if entry:
                        ap.int_amp = float(ctrl.iq_to_polar(last_drive)[0])
                    if fresh or (entry and not live):
                        offset = int(bank["sel_phase"])
                        held = offset
                    elif entry:
                        drive_phase = ctrl.iq_to_polar(last_drive)[1]
                        offset = int(round(drive_phase - phase)) % TURN
                        held = int(round(drive_phase)) % TURN
                    else:
                        held = up_before
                        offset = phase_step_towards(offset, bank["sel_phase"], int(bank["ramp_phase_step"]))
                    ua = _amp_step(ap, ramp_amp - amp)
                    if live:
                        sel_freq, valid = _estimate_in_clock(pending, freq_shown, valid_shown,
                                                             4 * frame + DELAY_SAMPLE_CLOCK)
                        delay = delay_term(sel_freq, bank["sel_delay"]) if valid else 0
                        up = (phase + offset + delay) % TURN
                    else:
                        up = held
                    up_before = int(round(up)) % TURN
                    u = ctrl.polar_to_iq(ua, up)
                fresh = False
                frame_mode_before = mode
                out["mode"].append(mode)

                # Drives of another mode that would land after this one are dropped.
                apply = 4 * frame + 3 + latency[mode]
                queue = [item for item in queue if item[1] == mode or item[0] < apply]
                queue.append([apply, mode, u])
                queue.sort(key=lambda item: item[0])
            last_drive = u
            out["drive"].append(u)
            out["delay"].append(delay)

        # DAC AND PLANT INPUT
        dac = min(max(math.floor((drive * tx[sample]).real + 0.5), -32768), 32767)
        x = drive_gain * dac
        if beam_amp:
            x += beam_amp * math.cos(2 * math.pi * ((carrier * sample) % 1.0) + beam_phase)
        x_delay = x_delay[1:] + [x]

    result = {key: np.array(value) for key, value in out.items()}
    result["field"] = 4 * ctrl.G * np.abs(result["envelope"])
    result["windows"] = windows
    return result


BANK_KEYS = ("sp_amp", "sp_phase", "ramp_amp_step", "ramp_phase_step", "kp", "ki", "ap_kp", "ap_ki",
             "int_limit", "out_limit", "sel_phase", "sel_delay", "sel_min_amp", "sel_avg_log2")
GAIN_KEYS = ("kp", "ki", "ap_kp", "ap_ki", "int_limit", "out_limit")


def _controllers(bank, iq_before=None, ap_before=None):
    kp = complex(*bank["kp"]) / 1024.0
    ki = complex(*bank["ki"]) / 65536.0
    iq = ctrl.IqController(kp, ki, bank["int_limit"], bank["out_limit"])
    ap = ctrl.ApController(bank["ap_kp"][0] / 1024.0, bank["ap_kp"][1] / 1024.0,
                           bank["ap_ki"][0] / 65536.0, bank["ap_ki"][1] / 65536.0,
                           bank["int_limit"], bank["out_limit"])
    if iq_before is not None:
        iq.integrator = iq_before.integrator
        ap.int_amp = ap_before.int_amp
        ap.int_phase = ap_before.int_phase
    return iq, ap


def _estimate_in_clock(pending, freq, valid, clock):
    # SEL_FREQ and the valid bit as they will read in a later clock, from the updates already due
    for show, new, new_valid in pending:
        if show <= clock:
            if new is not None:
                freq = new
            valid = new_valid
    return freq, valid


# BENCH CASES

def load_cases(path=CASES):
    spec = json.loads(Path(path).read_text())
    loop_common = json.loads((Path(path).parent / "top_loop.json").read_text())["common"]
    num, den = loop_common["carrier_turns_num"]
    word = int(round(num * (1 << 48) / den))
    spec["freq_word"] = word
    spec["carrier_turns"] = word / float(1 << 48)
    spec["tap_words"] = ddc.taps_to_int(ddc.image_null_taps(spec["carrier_turns"] * ddc.FS))
    return spec


def gain_words(spec):
    common = spec["common"]
    rotation = np.exp(-2j * np.pi * loop.loop_phase_turns(spec["carrier_turns"]))
    kp = common["iq_gain"] * rotation
    ki = common["iq_gain"] * 2 * np.pi * common["iq_corner_hz"] / FRAME_RATE * rotation
    ap_kp = int(round(common["amp_gain"] * 1024))
    ap_ki = int(round(common["amp_gain"] * 2 * np.pi * common["amp_corner_hz"] / FRAME_RATE * 65536))
    return {
        "kp": [int(round(kp.real * 1024)), int(round(kp.imag * 1024))],
        "ki": [int(round(ki.real * 65536)), int(round(ki.imag * 65536))],
        "ap_kp": [ap_kp, ap_kp],
        "ap_ki": [ap_ki, ap_ki],
    }


def base_case(spec, latency, detune_hz, avg_log2, clocks, mode="sel"):
    common = spec["common"]
    case = {
        "carrier_turns": spec["carrier_turns"],
        "half_bw_hz": common["half_bw_hz"],
        "detune_hz": detune_hz,
        "taps": [complex(re, im) / ddc.TAP_ONE for re, im in spec["tap_words"]],
        "adc_noise_lsb": common["adc_noise_lsb"],
        "clocks": clocks,
        "loop_start_clock": common["loop_start_clock"],
        "mode": mode,
        "sel_phase": sel_phase_word(spec["carrier_turns"]),
        "sel_delay": sel_delay_word(latency),
        "sel_avg_log2": avg_log2,
        "events": [],
    }
    for key in ("sp_amp", "sp_phase", "ramp_amp_step", "ramp_phase_step", "int_limit", "out_limit",
                "sel_min_amp"):
        case[key] = common[key]
    case.update(gain_words(spec))
    return case


def oscillation(result, first, last):
    """Mean turn rate of the bench envelope from frame first to frame last, in SEL_FREQ LSB."""
    phase = np.unwrap(np.angle(result["envelope"][first:last + 1]))
    return (phase[-1] - phase[0]) / (2 * np.pi) / (last - first) * FREQ_SCALE


def shown_at(result, clock):
    """SEL_FREQ as read in a clock: the last window shown at or before it."""
    shown = [w for w in result["windows"] if w[1] <= clock]
    return shown[-1] if shown else None


def _latencies(latency):
    return {"iq": latency, "ap": latency, "sel": latency}


def run_start(spec, latency, sign):
    part = spec["start"]
    case = base_case(spec, latency, sign * part["detune_hz"], part["sel_avg_log2"], part["clocks"])
    result = simulate(case, _latencies(latency), seed=11)
    reach = result["field"] > 0.9 * spec["common"]["sp_amp"]
    if not reach.any():
        raise SystemExit(f"model SEL start at {sign * part['detune_hz']:.0f} Hz never reaches 90%")
    return {"reach": int(result["clock"][np.argmax(reach)]), "end_field": float(result["field"][-64:].mean())}


def run_iq_start(spec, latency, sign):
    part = spec["start"]
    case = base_case(spec, latency, sign * part["detune_hz"], part["sel_avg_log2"], part["clocks"], mode="iq")
    result = simulate(case, _latencies(latency), seed=11)
    return {"peak": float(result["field"].max())}


def run_error(spec, latency, beam_phase):
    part = spec["error"]
    case = base_case(spec, latency, part["detune_hz"], part["sel_avg_log2"], part["clocks"])
    case["events"] = [{"clock": part["beam_clock"], "kind": "beam", "amp": part["beam_amp"],
                       "phase_rad": beam_phase}]
    result = simulate(case, _latencies(latency), seed=12)
    clock = result["clock"]
    window = result["field"][(clock >= part["window"][0]) & (clock < part["window"][1])]
    return {"rms": float(np.sqrt(np.mean((window - window.mean()) ** 2))), "mean": float(window.mean())}


def freq_read_clock(spec):
    part = spec["freq"]
    return part["switch_clock"] + FRAME_CLOCKS * ((1 << part["sel_avg_log2"]) + (1 << part["avg_log2"])) \
        + part["read_margin"]


def run_freq(spec, latency, detune_hz):
    part = spec["freq"]
    read = freq_read_clock(spec)
    case = base_case(spec, latency, detune_hz, part["sel_avg_log2"], read + 8)
    case["events"] = [{"clock": part["switch_clock"], "kind": "bank", "sel_avg_log2": part["avg_log2"]}]
    result = simulate(case, _latencies(latency), seed=13)
    last, show, value = shown_at(result, read)
    first = last - (1 << part["avg_log2"])
    before = shown_at(result, part["switch_clock"])
    # The read must see the first long window whatever the alignment of the short ones.
    if not (first > before[0] and read - show >= part["read_margin"] // 2
            and read - show < FRAME_CLOCKS * (1 << part["avg_log2"]) - part["read_margin"] // 2):
        raise SystemExit(f"SEL_FREQ read at clock {read} does not see one whole long window")
    return {"estimate": value, "oscillation": float(oscillation(result, first, last)), "show": show}


def step_read_clocks(spec, result):
    """Read clocks of the last window before the step and the next three, half a window after each."""
    part = spec["step"]
    size = FRAME_CLOCKS * (1 << part["sel_avg_log2"])
    shows = [w[1] for w in result["windows"]]
    before = [s for s in shows if s - 37 < part["step_clock"]][-1]
    return [before + size // 2 + k * size for k in range(4)]


def run_step(spec, latency):
    part = spec["step"]
    size = FRAME_CLOCKS * (1 << part["sel_avg_log2"])
    clocks = part["step_clock"] + 4 * size
    case = base_case(spec, latency, part["detune_hz"], part["sel_avg_log2"], clocks)
    case["events"] = [{"clock": part["step_clock"], "kind": "detune", "hz": part["detune_hz"] + part["step_hz"]}]
    result = simulate(case, _latencies(latency), seed=14)
    reads = step_read_clocks(spec, result)
    values = [shown_at(result, read)[2] for read in reads]
    last, _, _ = shown_at(result, reads[-1])
    final = oscillation(result, last - (1 << part["sel_avg_log2"]), last)
    clock = result["clock"]
    field = result["field"]
    settled = field[(clock >= part["settled_window"][0]) & (clock < part["settled_window"][1])].mean()
    after = (clock >= part["step_clock"]) & (clock < reads[-1])
    tolerance = max(0.01 * abs(final), hz_to_freq(10.0))
    if abs(values[-1] - final) > tolerance:
        raise SystemExit(f"model SEL_FREQ {values[-1]} not settled on {final:.0f} two windows after the step")
    return {"reads": reads, "values": values, "final": float(final), "settled": float(settled),
            "dip": float(field[after].min()), "end_field": float(field[-64:].mean())}


def _run_job(job):
    kind, args = job
    return {"start": run_start, "iq_start": run_iq_start, "error": run_error, "freq": run_freq,
            "step": run_step}[kind](*args)


def _real_array(values, digits=3):
    return "'{" + ", ".join(f"{v:.{digits}f}" for v in values) + "}"


def _int_array(values):
    return "'{" + ", ".join(str(int(v)) for v in values) + "}"


def top_lines(path=CASES):
    """Bench constants of the SEL loop tests and a summary line."""
    spec = load_cases(path)
    common = spec["common"]
    latencies = list(LATENCY_TABLE)
    phases = [np.pi * k / spec["error"]["beam_phases"] for k in range(spec["error"]["beam_phases"])]
    detunes = spec["freq"]["detune_hz"]
    jobs = []
    for latency in latencies:
        jobs += [("start", (spec, latency, 1)), ("start", (spec, latency, -1)), ("step", (spec, latency))]
        jobs += [("error", (spec, latency, phase)) for phase in phases]
        jobs += [("freq", (spec, latency, detune)) for detune in detunes]
    iq_jobs = [("iq_start", (spec, latency, sign)) for latency in spec["start"]["iq_latencies"] for sign in (1, -1)]
    with Pool(os.cpu_count() or 1) as pool:
        results = pool.map(_run_job, jobs + iq_jobs)
    runs = dict(zip([(kind, args[1:]) for kind, args in jobs + iq_jobs], results))

    def row(kind, *args):
        return runs[(kind, args)]

    iq_peak = max(r["peak"] for (kind, _), r in runs.items() if kind == "iq_start")
    if iq_peak >= 0.1 * common["sp_amp"]:
        raise SystemExit(f"model I/Q field {iq_peak:.0f} reaches 10% of SP_AMP, the start cases cannot tell SEL")
    words = gain_words(spec)
    start = common["loop_start_clock"]
    count = len(latencies)
    lines = [
        f"localparam real SEL_HALF_BW_HZ = {common['half_bw_hz']:.1f};",
        f"localparam int SEL_LOOP_START_CLOCK = {start};",
        f"localparam int SEL_SP_AMP = {common['sp_amp']};",
        f"localparam int SEL_OUT_LIMIT = {common['out_limit']};",
        f"localparam int SEL_INT_LIMIT = {common['int_limit']};",
        f"localparam int SEL_AP_KP_AMP = {words['ap_kp'][0]};",
        f"localparam int SEL_AP_KI_AMP = {words['ap_ki'][0]};",
        f"localparam int SEL_KP_RE = {words['kp'][0]};",
        f"localparam int SEL_KP_IM = {words['kp'][1]};",
        f"localparam int SEL_KI_RE = {words['ki'][0]};",
        f"localparam int SEL_KI_IM = {words['ki'][1]};",
        f"localparam int SEL_PHASE_WORD = {sel_phase_word(spec['carrier_turns'])};",
        f"localparam int SEL_MIN_AMP_WORD = {common['sel_min_amp']};",
        f"localparam int SEL_LATENCY_LIMIT = {LATENCY_LIMIT};",
        f"localparam int SEL_TABLE_FIRST = {latencies[0]};",
        f"localparam int SEL_TABLE_LAST = {latencies[-1]};",
        f"localparam int SEL_DELAY_TABLE [{count}] = {_int_array(sel_delay_word(l) for l in latencies)};",
        # Start from zero field
        f"localparam real SEL_START_DETUNE_HZ = {spec['start']['detune_hz']:.1f};",
        f"localparam int SEL_START_AVG_LOG2 = {spec['start']['sel_avg_log2']};",
        f"localparam int SEL_START_CLOCKS = {spec['start']['clocks']};",
        f"localparam int SEL_START_UP_REACH_TABLE [{count}] = "
        + _int_array(row("start", l, 1)["reach"] for l in latencies) + ";",
        f"localparam int SEL_START_DOWN_REACH_TABLE [{count}] = "
        + _int_array(row("start", l, -1)["reach"] for l in latencies) + ";",
        f"localparam real SEL_START_UP_FIELD_TABLE [{count}] = "
        + _real_array(row("start", l, 1)["end_field"] for l in latencies) + ";",
        f"localparam real SEL_START_DOWN_FIELD_TABLE [{count}] = "
        + _real_array(row("start", l, -1)["end_field"] for l in latencies) + ";",
        f"localparam real SEL_START_IQ_PEAK = {iq_peak:.1f};",
        # Amplitude error under a beam
        f"localparam real SEL_ERROR_DETUNE_HZ = {spec['error']['detune_hz']:.1f};",
        f"localparam int SEL_ERROR_AVG_LOG2 = {spec['error']['sel_avg_log2']};",
        f"localparam int SEL_ERROR_BEAM_CLOCK = {spec['error']['beam_clock']};",
        f"localparam real SEL_ERROR_BEAM_AMP = {spec['error']['beam_amp']:.1f};",
        f"localparam int SEL_ERROR_START = {spec['error']['window'][0]};",
        f"localparam int SEL_ERROR_END = {spec['error']['window'][1]};",
        f"localparam real SEL_ERROR_RMS_LOW_TABLE [{count}] = "
        + _real_array(min(row("error", l, p)["rms"] for p in phases) for l in latencies) + ";",
        f"localparam real SEL_ERROR_RMS_HIGH_TABLE [{count}] = "
        + _real_array(max(row("error", l, p)["rms"] for p in phases) for l in latencies) + ";",
        f"localparam real SEL_ERROR_FIELD_TABLE [{count}] = "
        + _real_array(np.mean([row("error", l, p)["mean"] for p in phases]) for l in latencies) + ";",
        # Frequency estimate over the whole range
        f"localparam int SEL_FREQ_CASES = {len(detunes)};",
        f"localparam real SEL_FREQ_DETUNE_HZ [{len(detunes)}] = {_real_array(detunes, 1)};",
        f"localparam int SEL_FREQ_START_AVG_LOG2 = {spec['freq']['sel_avg_log2']};",
        f"localparam int SEL_FREQ_AVG_LOG2 = {spec['freq']['avg_log2']};",
        f"localparam int SEL_FREQ_SWITCH_CLOCK = {spec['freq']['switch_clock']};",
        f"localparam int SEL_FREQ_READ_CLOCK = {freq_read_clock(spec)};",
        f"localparam real SEL_FREQ_MODEL_TABLE [{count}][{len(detunes)}] = '{{"
        + ", ".join(_real_array((row("freq", l, d)["oscillation"] for d in detunes), 1) for l in latencies) + "};",
        f"localparam real SEL_FREQ_TEN_HZ = {hz_to_freq(10.0):.1f};",
        # Detuning step
        f"localparam real SEL_STEP_DETUNE_HZ = {spec['step']['detune_hz']:.1f};",
        f"localparam real SEL_STEP_HZ = {spec['step']['step_hz']:.1f};",
        f"localparam int SEL_STEP_CLOCK = {spec['step']['step_clock']};",
        f"localparam int SEL_STEP_AVG_LOG2 = {spec['step']['sel_avg_log2']};",
        f"localparam int SEL_STEP_SETTLED_START = {spec['step']['settled_window'][0]};",
        f"localparam int SEL_STEP_SETTLED_END = {spec['step']['settled_window'][1]};",
        f"localparam int SEL_STEP_READ_TABLE [{count}][4] = '{{"
        + ", ".join(_int_array(row("step", l)["reads"]) for l in latencies) + "};",
        f"localparam real SEL_STEP_VALUE_TABLE [{count}][4] = '{{"
        + ", ".join(_real_array(row("step", l)["values"], 1) for l in latencies) + "};",
        f"localparam real SEL_STEP_FINAL_TABLE [{count}] = "
        + _real_array((row("step", l)["final"] for l in latencies), 1) + ";",
        f"localparam real SEL_STEP_SETTLED_TABLE [{count}] = "
        + _real_array(row("step", l)["settled"] for l in latencies) + ";",
        f"localparam real SEL_STEP_DIP_TABLE [{count}] = "
        + _real_array(row("step", l)["dip"] for l in latencies) + ";",
        f"localparam real SEL_STEP_END_FIELD_TABLE [{count}] = "
        + _real_array(row("step", l)["end_field"] for l in latencies) + ";",
    ]
    nominal = vsum.LATENCY_AP
    summary = ("sel: 90%% of SP_AMP at clock %d (+) and %d (-) at latency %d, I/Q peak %.1f%% of SP_AMP, "
               "error rms %.0f..%.0f, step dip to %.0f" % (
                   row("start", nominal, 1)["reach"], row("start", nominal, -1)["reach"], nominal,
                   100 * iq_peak / common["sp_amp"], min(row("error", nominal, p)["rms"] for p in phases),
                   max(row("error", nominal, p)["rms"] for p in phases), row("step", nominal)["dip"]))
    return lines, summary
