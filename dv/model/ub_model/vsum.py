import json
import math
import os
from multiprocessing import Pool
from pathlib import Path

import numpy as np

from . import ctrl, ddc, ff, loop

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases" / "top_vsum.json"
TURN = 1 << 48
IQ_MAX = (1 << 17) - 1
IQ_MIN = -(1 << 17)
SUM_LIMIT = 1 << 20  # the sum of up to six members is held in 21 bits
FS_DEC = loop.FS / ddc.DECIMATION
G = ddc.cordic_gain()

# TIMING
SUM_CLOCK = 20  # y(m) of loop frame m comes in clock 4m + 20
TRIGGER_TO_DAC = (17, 16, 19, 18)  # input edge s to the first word of entry 0, by s mod 4
AP_DRIVE_LAG = 21  # amplitude/phase and SEL drives come in clock 4m + 50, I/Q drives in 4m + 29


def loop_frame0(t):
    """Loop frame m0 of a trigger accepted in clock t, where 4 m0 + 20 is the first clock at or after t with frame
    phase 0."""
    first = t + (-t) % 4
    return (first - SUM_CLOCK) // 4


def dac_clock():
    """The DAC word of loop frame m is loaded at edge 4m + dac_clock(), as the trigger table fixes it."""
    clocks = {s + TRIGGER_TO_DAC[s % 4] - 4 * loop_frame0(ff.input_accept(s)) for s in range(4000, 4004)}
    if len(clocks) != 1:
        raise ValueError(f"the trigger table gives DAC clocks {sorted(clocks)}")
    return clocks.pop()


LATENCY_IQ = dac_clock() - 3
LATENCY_AP = LATENCY_IQ + AP_DRIVE_LAG


# SUM

def shift_part(w, shift):
    """One component of y from the member sum w, and whether it saturated."""
    if not -SUM_LIMIT <= w < SUM_LIMIT:
        raise ValueError(f"member sum {w} does not fit 21 bits")
    r = (1 << (shift - 1)) if shift else 0
    y = (w + r) >> shift
    return min(max(y, IQ_MIN), IQ_MAX), not IQ_MIN <= y <= IQ_MAX


def sum_words(members, shift):
    """y and its overflow flag from the members' DDC words, each complex with integer parts."""
    y_i, over_i = shift_part(sum(int(z.real) for z in members), shift)
    y_q, over_q = shift_part(sum(int(z.imag) for z in members), shift)
    return complex(y_i, y_q), over_i or over_q


def ddc_word(z):
    """DDC output rounded half up and saturated to 18 bits."""
    def part(x):
        return min(max(math.floor(x + 0.5), IQ_MIN), IQ_MAX)
    return complex(part(z.real), part(z.imag))


# CALIBRATION

def calibration(rot_deg, gain):
    """Factor the host folds into the cavity taps to undo a pickup rotation and gain."""
    return np.exp(-1j * np.radians(rot_deg)) / gain


def member_tap_words(carrier_turns, rot_deg, gain):
    taps = [t * calibration(rot_deg, gain) for t in ddc.image_null_taps(carrier_turns * ddc.FS)]
    words = ddc.taps_to_int(taps)
    for (re, im), tap in zip(words, taps):
        if max(abs(re - tap.real * ddc.TAP_ONE), abs(im - tap.imag * ddc.TAP_ONE)) > 0.5:
            raise ValueError(f"calibrated tap {tap} does not fit the register")
    return words


def tap_sum(words):
    return sum(complex(re, im) for re, im in words) / ddc.TAP_ONE


def cavity_gain(half_bw_hz, detune_hz):
    """Envelope per drive phasor of the bench resonator at a carrier detune_hz below its resonance."""
    radius = math.exp(-2 * math.pi * half_bw_hz / loop.FS)
    return (1 - radius) / (1 - radius * np.exp(2j * np.pi * detune_hz / loop.FS))


def plant_gain(case):
    """y per drive at DC, through the DAC, the splitter, each cavity, its pickup and its calibrated DDC."""
    rotation = np.exp(2j * np.pi * loop.loop_phase_turns(case["carrier_turns"]))
    total = 0j
    for member in case["members"]:
        pickup = member["gain"] * np.exp(1j * np.radians(member["rot_deg"]))
        total += (member["split"] * cavity_gain(case["half_bw_hz"], member["detune_hz"]) * pickup
                  * tap_sum(member["tap_words"]))
    return loop.DAC_SCALE * rotation * 4.0 * total / 2 ** case["shift"]


# CASES

def load_spec(path=CASES):
    spec = json.loads(Path(path).read_text())
    spec["plant"] = json.loads((Path(path).parent / "top_loop.json").read_text())["common"]
    return spec


def carrier_of(plant):
    num, den = plant["carrier_turns_num"]
    return int(round(num * TURN / den)) / TURN


def group_case(spec, name):
    """Plant, calibration and I/Q loop of one group, with the register words the host writes."""
    common = spec["common"]
    plant = spec["plant"]
    group = spec["groups"][name]
    carrier = carrier_of(plant)
    members = []
    for k, member in enumerate(group["members"]):
        entry = dict(member)
        entry["channel"] = group["channels"][k]
        entry["tap_words"] = member_tap_words(carrier, member["rot_deg"], member["gain"])
        members.append(entry)
    case = {
        "name": name,
        "carrier_turns": carrier,
        "half_bw_hz": plant["half_bw_hz"],
        "adc_noise_lsb": plant["adc_noise_lsb"],
        "members": members,
        "channels": list(group["channels"]),
        "leader": group["channels"].index(group["leader"]),
        "shift": group["shift"],
        "loop_start_clock": common["loop_start_clock"],
        "int_limit": common["int_limit"],
        "out_limit": common["out_limit"],
        "sp_amp": int(round(G * 4.0 * group["sum_field"] / 2 ** group["shift"])),
        "sp_phase": group["sp_phase"],
    }
    inverse = 1.0 / plant_gain(case)
    kp = common["gain"] * inverse
    ki = common["gain"] * 2 * np.pi * common["int_corner_hz"] / FS_DEC * inverse
    case["kp_words"] = [int(round(kp.real * 1024)), int(round(kp.imag * 1024))]
    case["ki_words"] = [int(round(ki.real * 65536)), int(round(ki.imag * 65536))]
    case["kp"] = complex(*case["kp_words"]) / 1024
    case["ki"] = complex(*case["ki_words"]) / 65536
    return case


def loop_case(spec, name):
    case = group_case(spec, name)
    steps = spec["loop"]
    group = spec["groups"][name]
    events = [{"clock": steps["beam_clock"], "kind": "beam", "member": k, "amp": amp,
               "phase_deg": steps["beam_phase_deg"]} for k, amp in enumerate(group["beam_amp"]) if amp]
    events.append({"clock": steps["detune_clock"], "kind": "detune", "member": group["detune_member"],
                   "hz": group["detune_step_hz"]})
    case.update(clocks=steps["clocks"], ref_window=steps["ref_window"], events=events)
    return case


def ff_case(spec, beam=True):
    """Group a with the common bank of the feedforward learning cases on its leader."""
    case = group_case(spec, "a")
    pulses = spec["ff"]
    ff_spec = ff.load_cases()
    bank = dict(ff_spec["common"]["bank"])
    gain = bank["gain"] / plant_gain(case) * ff.GAIN_ONE
    bank["gain"] = complex(round(gain.real), round(gain.imag))
    edges = [pulses["first_edge"] + 4 * pulses["period"] * j for j in range(pulses["pulses"])]
    triggers = [ff.input_accept(e) for e in edges]
    case.update(bank=bank, edges=edges, triggers=triggers, beam_on=[beam] * len(edges),
                beam=dict(ff_spec["common"]["beam"], phase_deg=pulses["beam_phase_deg"]),
                pulse_beam_amp=list(spec["groups"]["a"]["ff_beam_amp"]),
                window_post=ff_spec["common"]["window_post"], ref_window=pulses["ref_window"],
                clocks=triggers[-1] + 4 * ff.pulse_frames(bank) + 64, events=[],
                peak_ratio=ff_spec["learn"]["peak_ratio"], rms_tolerance=ff_spec["learn"]["rms_tolerance"])
    return case


# CLOSED LOOP

def _pulse_mask(case, samples):
    """Beam samples of every pulse. Plant clock k steps samples 2k - 2 and 2k - 1."""
    mask = [False] * samples
    beam = case["beam"]
    for t, on in zip(case["triggers"], case["beam_on"]):
        if on:
            first = max(2 * (t + beam["offset"] - 1), 0)
            for s in range(first, min(first + 2 * beam["width"], samples)):
                mask[s] = True
    return mask


def simulate(case, latency, seed=1):
    """One group on one amplifier under the I/Q loop of its leader, sample by sample in floating point.

    y is formed from the rounded DDC words of the members as the sum stage forms it. With a bank and
    triggers in the case, the leader plays and learns its feedforward table on the loop frames of y.
    """
    rng = np.random.default_rng(seed)
    carrier = case["carrier_turns"]
    clocks = case["clocks"]
    samples = 2 * clocks
    frames = samples // 8
    members = case["members"]
    count = len(members)
    shift = case["shift"]

    index = np.arange(samples, dtype=np.int64)
    mix = np.exp(-2j * np.pi * np.mod(carrier * index, 1.0)).tolist()
    tx_phase = 2 * np.pi * np.mod(carrier * (index - loop.TX_LAG_SAMPLES), 1.0)
    tx_cos = (np.cos(tx_phase) * loop.DAC_SCALE).tolist()
    tx_sin = (np.sin(tx_phase) * loop.DAC_SCALE).tolist()
    noise_lsb = case.get("adc_noise_lsb", 0.0)
    if noise_lsb:
        noise = rng.normal(0.0, noise_lsb, (count, samples)).tolist()
    else:
        noise = [[0.0] * samples for _ in range(count)]

    radius = math.exp(-2 * math.pi * case["half_bw_hz"] / loop.FS)
    scale = 2.0 * (1.0 - radius)

    def pole(detune_hz):
        return radius * complex(math.cos(2 * math.pi * (carrier + detune_hz / loop.FS)),
                                math.sin(2 * math.pi * (carrier + detune_hz / loop.FS)))

    poles = [pole(m["detune_hz"]) for m in members]
    pickups = [scale * m["gain"] * np.exp(1j * math.radians(m["rot_deg"])) for m in members]
    splits = [m["split"] for m in members]
    taps = [[complex(re, im) / ddc.TAP_ONE for re, im in m["tap_words"]] for m in members]
    h = ddc.cic_impulse()[::-1]

    kp = case["kp"]
    ki = case["ki"]
    out_limit = float(case["out_limit"])
    int_limit = float(case["int_limit"])
    setpoint = complex(ctrl.polar_to_iq(case["sp_amp"], case["sp_phase"]))
    fixed = case.get("fixed_drive")
    start = case["loop_start_clock"]
    ref_start, ref_end = case["ref_window"]
    events = sorted(case.get("events", []), key=lambda e: e["clock"])

    # Feedforward pulses by loop frame
    bank = case.get("bank")
    starts = set()
    if bank:
        n = ff.frames_per_entry(bank)
        length, advance, delay = bank["length"], bank["advance"], bank["delay"]
        play_end = delay + length * n
        observe_end = delay + (length + advance + 1) * n
        previous_end = None
        for t in case["triggers"]:
            m0 = loop_frame0(t)
            if previous_end is not None and m0 < previous_end:
                raise ValueError(f"trigger at clock {t} falls inside the pulse before")
            starts.add(m0)
            previous_end = m0 + ff.pulse_frames(bank)
        pulse_on = _pulse_mask(case, samples)
        pulse_amp = case["pulse_beam_amp"]
    active = np.zeros(1024, dtype=complex)
    pending = None
    played = []
    pulse = None
    sums = None
    clamp_high = clamp_low = None

    state = [0j] * count
    x_in = [[0.0, 0.0] for _ in range(count)]
    mixed = [[0j] * samples for _ in range(count)]
    comb = [[0j, 0j, 0j] for _ in range(count)]
    beam_step = [0j] * count
    beam_pulse = [0j] * count
    integrator = 0j
    drive = 0j
    drive_queue = {}
    envelope = np.zeros((count, frames), dtype=complex)
    words = np.zeros((count, frames), dtype=complex)
    y_trace = np.zeros(frames, dtype=complex)
    overflow = np.zeros(frames, dtype=bool)
    drives = np.zeros(frames, dtype=complex)
    clamped = np.zeros(frames, dtype=bool)
    references = None

    for s in range(samples):
        clock = s >> 1

        # EVENTS AND DRIVE
        if not s & 1:
            while events and events[0]["clock"] == clock:
                event = events.pop(0)
                k = event["member"]
                if event["kind"] == "detune":
                    poles[k] = pole(event["hz"])
                else:
                    angle = np.angle(references[k]) + np.pi + np.radians(event["phase_deg"])
                    beam_step[k] = event["amp"] * np.exp(1j * angle)
            if clock in drive_queue:
                drive = drive_queue.pop(clock)

        # CAVITIES, PICKUPS AND ADCS
        for k in range(count):
            state[k] = poles[k] * state[k] + x_in[k][0]
            adc = round((pickups[k] * state[k]).real + noise[k][s])
            adc = 32767 if adc > 32767 else (-32768 if adc < -32768 else adc)
            mixed[k][s] = adc * mix[s]

        # FRAME
        if s & 7 == 7:
            m = s >> 3
            z = []
            for k in range(count):
                envelope[k, m] = scale * state[k] * mix[s]
                c = complex(np.dot(h, mixed[k][s - 21:s + 1])) if s >= 21 else 0j
                comb[k] = [c, comb[k][0], comb[k][1]]
                t = taps[k]
                z.append(ddc_word(8.0 * (t[0] * comb[k][0] + t[1] * comb[k][1] + t[2] * comb[k][2])))
                words[k, m] = z[-1]
            y, overflow[m] = sum_words(z, shift)
            y_trace[m] = y

            if bank and m in starts:
                if pending is not None:
                    active = pending
                    pending = None
                played.append(active.copy())
                pulse = m
                sums = np.zeros(length + advance + 1, dtype=complex)
                clamp_high = [[False, False] for _ in range(length)]
                clamp_low = [[False, False] for _ in range(length)]
            f = m - pulse if pulse is not None else -1
            value = active[(f - delay) // n] if pulse is not None and delay <= f < play_end else 0j

            if 4 * m + 3 >= start:
                e = setpoint - y
                u, raw, integrator = ctrl.iq_update(e, integrator, kp, ki, out_limit, int_limit, value)
                if fixed is not None:
                    u = complex(fixed)
                drive_queue[4 * m + 3 + latency] = u
                drives[m] = u
                clamped[m] = abs(raw.real) > out_limit or abs(raw.imag) > out_limit
                if pulse is not None and delay <= f < observe_end:
                    sums[(f - delay) // n] += e
                if pulse is not None and delay <= f < play_end:
                    k = (f - delay) // n
                    clamp_high[k][0] |= raw.real > out_limit
                    clamp_high[k][1] |= raw.imag > out_limit
                    clamp_low[k][0] |= raw.real < -out_limit
                    clamp_low[k][1] |= raw.imag < -out_limit
            if pulse is not None and f == observe_end - 1 and bank["learn"]:
                pending = ff.learn(active, sums / n, clamp_high, clamp_low, bank)
            if pulse is not None and f == ff.pulse_frames(bank) - 1:
                pulse = None

            if references is None and 4 * m + 3 >= ref_end - 4:
                references = envelope[:, ref_start // 4:m + 1].mean(axis=1)
                if bank:
                    phase = np.angle(references) + np.pi + np.radians(case["beam"]["phase_deg"])
                    beam_pulse = [amp * np.exp(1j * phase[k]) for k, amp in enumerate(pulse_amp)]

        # DAC AND PLANT INPUTS
        dac = round(drive.real * tx_cos[s] - drive.imag * tx_sin[s])
        dac = 32767 if dac > 32767 else (-32768 if dac < -32768 else dac)
        carrier_now = mix[s]
        pulsed = bank and pulse_on[s]
        for k in range(count):
            load = beam_step[k] + beam_pulse[k] if pulsed else beam_step[k]
            x = splits[k] * dac + ((load / carrier_now).real if load else 0.0)
            x_in[k] = [x_in[k][1], x]

    return {
        "envelope": envelope,
        "sum_envelope": envelope.sum(axis=0),
        "references": references,
        "sum_reference": references.sum(),
        "words": words,
        "y": y_trace,
        "overflow": overflow,
        "drive": drives,
        "clamped": clamped,
        "played": played,
    }


# STATISTICS

def frames_in(window, frames):
    start, end = window
    return np.array([m for m in range(frames) if start <= 4 * m + 3 < end], dtype=int)


def polar(z):
    return G * abs(z), float(np.degrees(np.angle(z)))


def loop_stats(result, spec):
    """Error of the regulated sum, each member's settled values and its transient peaks.

    Member values are those of its calibrated DDC output: window means as the detector reads them (detector
    units and degrees), deviations from the first window and transient peaks from it in DDC units.
    """
    steps = spec["loop"]
    frames = result["y"].shape[0]
    error = np.abs(result["sum_envelope"][frames_in(steps["error_window"], frames)] - result["sum_reference"])
    members = []
    for z in result["words"]:
        means = [z[frames_in(w, frames)].mean() for w in steps["windows"]]
        deviations = [G * abs(mean - means[0]) for mean in means[1:]]
        peaks = [float(np.abs(z[frames_in(w, frames)] - means[0]).max()) for w in steps["transients"]]
        members.append({
            "amp": [polar(mean)[0] for mean in means],
            "phase_deg": [polar(mean)[1] for mean in means],
            "deviation": deviations,
            "peak": peaks,
        })
    sums = [result["y"][frames_in(w, frames)].mean() for w in steps["windows"]]
    return {
        "rms_error": float(np.sqrt(np.mean(error ** 2))),
        "peak_error": float(error.max()),
        "sum_field": float(abs(result["sum_reference"])),
        "sum_amp": [polar(mean)[0] for mean in sums],
        "sum_phase_deg": [polar(mean)[1] for mean in sums],
        "members": members,
    }


def _run_loop(job):
    path, name, latency = job
    spec = load_spec(path)
    case = loop_case(spec, name)
    return loop_stats(simulate(case, latency, seed=11), spec)


def _run_ff(job):
    path, beam = job
    spec = load_spec(path)
    case = ff_case(spec, beam)
    result = simulate(case, LATENCY_IQ, seed=5)
    stats = ff.pulse_stats({"envelope": result["sum_envelope"], "reference": result["sum_reference"]}, case)
    return {"stats": stats, "played": result["played"], "clamped": int(result["clamped"].sum())}


# DETECTOR ON A FOLLOWER

def ratio_phase20(p, q, a):
    """Top 20 bits of a channel phase with the base accumulator and wrap count at zero."""
    return ((a * TURN) // q % TURN) >> 28


def detector_rounds(spec, channels):
    """Forced DC inputs and calibrated taps of every round, with the expected own and sum words.

    Without a synthesizer word every channel phase stays at its alignment, so the leader's carrier is a fixed
    phasor and a DC input gives a steady DDC output z = 8 A exp(-j theta) (t0 + t1 + t2).
    """
    det = spec["detector"]
    carrier = carrier_of(spec["plant"])
    null_words = ddc.taps_to_int(ddc.image_null_taps(carrier * ddc.FS))
    p, q, a = det["leader_ratio"]
    theta = 2 * np.pi * ratio_phase20(p, q, a) / (1 << 20)
    rotor = np.exp(-1j * theta)
    shift = det["shift"]["small" if channels == 3 else "large"]
    cases = det["cases"]
    rounds = []
    for r in range(len(cases)):
        entry = {"inputs": [], "taps": [], "z": [], "amp": [], "phase": []}
        for ch in range(channels):
            if ch == 0:
                words = null_words
                level = det["leader_level"]
            else:
                pick = cases[(r + ch - 1) % len(cases)]
                words = member_tap_words(carrier, pick["rot_deg"], pick["gain"])
                level = pick["level"]
            gain = 8.0 * tap_sum(words)
            value = int(round(level * (1 << 17) / abs(gain)))
            z = ddc_word(value * rotor * gain)
            amp, phase = ddc.detector_float(z)
            entry["inputs"].append(value)
            entry["taps"].append(words)
            entry["z"].append(z)
            entry["amp"].append(float(amp))
            entry["phase"].append(float(phase))
        y, over = sum_words(entry["z"], shift)
        if over:
            raise ValueError(f"detector round {r} saturates the sum")
        amp, phase = ddc.detector_float(y)
        entry.update(y=y, y_amp=float(amp), y_phase=float(phase))
        rounds.append(entry)
    return rounds, shift


def follower_phases(spec, channels):
    """Own carrier phase of each follower and of the leader, in 20-bit units."""
    det = spec["detector"]
    own = [ratio_phase20(1, det["follower_q"], 1 + ch % (det["follower_q"] - 1)) for ch in range(channels)]
    own[0] = ratio_phase20(*det["leader_ratio"])
    return own


# SHIFT AND SATURATION

PATTERN = {"+": 1, "-": -1}


def shift_cases(spec, build):
    """Member patterns of the shift cases with their exact sums. A member drives each component to a rail with
    the sign its pattern gives, or is zero."""
    rows = []
    for shift, pattern in spec["shift"][build]:
        members = []
        taps = []
        for code in pattern:
            if code == "0":
                members.append(0j)
                taps.append((0, 0))
            else:
                sign_i, sign_q = PATTERN[code[0]], PATTERN[code[1]]
                members.append(complex(IQ_MAX if sign_i > 0 else IQ_MIN, IQ_MAX if sign_q > 0 else IQ_MIN))
                value = int(round(spec["shift"]["tap"] * ddc.TAP_ONE))
                taps.append((sign_i * value, sign_q * value))
        y, over = sum_words(members, shift)
        rows.append({"shift": shift, "taps": taps, "y": y, "overflow": over})
    for before, after in zip(rows, rows[1:]):
        after["timed"] = after["overflow"] and not before["overflow"] and after["shift"] == before["shift"]
    rows[0]["timed"] = False
    return rows


# BENCH CONSTANTS

def _reals(values, digits=3):
    return "'{" + ", ".join(f"{v:.{digits}f}" for v in values) + "}"


def _ints(values):
    return "'{" + ", ".join(str(int(v)) for v in values) + "}"


def _nest(rows):
    return "'{" + ", ".join(rows) + "}"


def top_lines(path=CASES):
    """Bench constants of the vector-sum loop tests, a record of the model results and a summary line."""
    spec = load_spec(path)
    steps = spec["loop"]
    first, last = steps["latencies"]
    latencies = list(range(first, last + 1))
    names = ["a", "b"]
    jobs = [(path, name, latency) for name in names for latency in latencies]
    with Pool(min(len(jobs) + 2, os.cpu_count() or 1)) as pool:
        ff_runs = pool.map_async(_run_ff, [(path, True), (path, False)])
        loop_runs = pool.map(_run_loop, jobs)
        learn, floor = ff_runs.get()
    runs = {name: [loop_runs[k * len(latencies) + j] for j in range(len(latencies))] for k, name in enumerate(names)}
    cases = {name: loop_case(spec, name) for name in names}
    plant = spec["plant"]
    lines = [
        f"localparam int VSUM_LATENCY_IQ = {LATENCY_IQ};",
        f"localparam int VSUM_LATENCY_AP = {LATENCY_AP};",
        f"localparam int VSUM_LATENCY_SEL = {LATENCY_AP};",
    ]

    # Groups and their loops
    nominal = latencies.index(LATENCY_IQ)
    summary = []
    for name in names:
        case = cases[name]
        nominal_run = runs[name][nominal]
        for k, member in enumerate(nominal_run["members"]):
            amp = member["amp"][0]
            if min(member["deviation"]) < steps["least_deviation"] * amp:
                raise SystemExit(f"group {name} member {k} moves by {min(member['deviation']):.0f} only, "
                                 f"below {steps['least_deviation']:.0%} of its amplitude {amp:.0f}")
        summary.append(f"group {name}: rms {nominal_run['rms_error']:.1f} peak {nominal_run['peak_error']:.1f} "
                       f"at {LATENCY_IQ} clocks, sum {nominal_run['sum_amp'][0]:.0f} for {case['sp_amp']}")
    rows = len(latencies)
    lines += [
        "localparam int VSUM_GROUPS = 2;",
        "localparam int VSUM_MEMBERS = 3;",
        f"localparam int VSUM_GROUP_CHANNEL [2][3] = {_nest(_ints(cases[n]['channels']) for n in names)};",
        f"localparam int VSUM_GROUP_LEADER [2] = {_ints(cases[n]['channels'][cases[n]['leader']] for n in names)};",
        f"localparam int VSUM_GROUP_SHIFT [2] = {_ints(cases[n]['shift'] for n in names)};",
        f"localparam real VSUM_SPLIT [2][3] = "
        f"{_nest(_reals((m['split'] for m in cases[n]['members']), 4) for n in names)};",
        f"localparam real VSUM_PICKUP_GAIN [2][3] = "
        f"{_nest(_reals((m['gain'] for m in cases[n]['members']), 4) for n in names)};",
        f"localparam real VSUM_PICKUP_ROT_DEG [2][3] = "
        f"{_nest(_reals((m['rot_deg'] for m in cases[n]['members']), 4) for n in names)};",
        f"localparam real VSUM_DETUNE_HZ [2][3] = "
        f"{_nest(_reals((m['detune_hz'] for m in cases[n]['members']), 1) for n in names)};",
        f"localparam int VSUM_TAP [2][3][6] = "
        + _nest(_nest(_ints(v for word in m["tap_words"] for v in word) for m in cases[n]["members"]) for n in names)
        + ";",
        f"localparam int VSUM_KP_RE [2] = {_ints(cases[n]['kp_words'][0] for n in names)};",
        f"localparam int VSUM_KP_IM [2] = {_ints(cases[n]['kp_words'][1] for n in names)};",
        f"localparam int VSUM_KI_RE [2] = {_ints(cases[n]['ki_words'][0] for n in names)};",
        f"localparam int VSUM_KI_IM [2] = {_ints(cases[n]['ki_words'][1] for n in names)};",
        f"localparam int VSUM_SP_AMP [2] = {_ints(cases[n]['sp_amp'] for n in names)};",
        f"localparam int VSUM_SP_PHASE [2] = {_ints(cases[n]['sp_phase'] for n in names)};",
        f"localparam real VSUM_BEAM_AMP [2][3] = {_nest(_reals(spec['groups'][n]['beam_amp'], 1) for n in names)};",
        f"localparam int VSUM_DETUNE_MEMBER [2] = {_ints(spec['groups'][n]['detune_member'] for n in names)};",
        f"localparam real VSUM_DETUNE_STEP_HZ [2] = {_reals((spec['groups'][n]['detune_step_hz'] for n in names), 1)};",
        f"localparam int VSUM_LOOP_START = {spec['common']['loop_start_clock']};",
        f"localparam int VSUM_LOOP_CLOCKS = {steps['clocks']};",
        f"localparam int VSUM_REF_START = {steps['ref_window'][0]};",
        f"localparam int VSUM_REF_END = {steps['ref_window'][1]};",
        f"localparam int VSUM_ERR_START = {steps['error_window'][0]};",
        f"localparam int VSUM_ERR_END = {steps['error_window'][1]};",
        f"localparam int VSUM_WINDOW_START [3] = {_ints(w[0] for w in steps['windows'])};",
        f"localparam int VSUM_WINDOW_END [3] = {_ints(w[1] for w in steps['windows'])};",
        f"localparam int VSUM_TRANSIENT_START [2] = {_ints(w[0] for w in steps['transients'])};",
        f"localparam int VSUM_TRANSIENT_END [2] = {_ints(w[1] for w in steps['transients'])};",
        f"localparam int VSUM_BEAM_CLOCK = {steps['beam_clock']};",
        f"localparam real VSUM_BEAM_PHASE_DEG = {steps['beam_phase_deg']:.3f};",
        f"localparam int VSUM_DETUNE_CLOCK = {steps['detune_clock']};",
        f"localparam int VSUM_TABLE_FIRST = {first};",
        f"localparam int VSUM_TABLE_LAST = {last};",
        f"localparam real VSUM_RMS_TABLE [2][{rows}] = "
        + _nest(_reals(r["rms_error"] for r in runs[n]) for n in names) + ";",
        f"localparam real VSUM_PEAK_TABLE [2][{rows}] = "
        + _nest(_reals(r["peak_error"] for r in runs[n]) for n in names) + ";",
        f"localparam real VSUM_SUM_FIELD [2] = {_reals(runs[n][nominal]['sum_field'] for n in names)};",
        f"localparam real VSUM_SUM_AMP [2][{rows}][3] = "
        + _nest(_nest(_reals(r["sum_amp"], 2) for r in runs[n]) for n in names) + ";",
        f"localparam real VSUM_SUM_PHASE_DEG [2][{rows}][3] = "
        + _nest(_nest(_reals(r["sum_phase_deg"], 4) for r in runs[n]) for n in names) + ";",
    ]
    for key, size, digits in (("amp", 3, 2), ("phase_deg", 3, 4), ("deviation", 2, 2), ("peak", 2, 2)):
        label = {"amp": "AMP", "phase_deg": "PHASE_DEG", "deviation": "DEVIATION", "peak": "PEAK"}[key]
        lines.append(
            f"localparam real VSUM_MEMBER_{label} [2][{rows}][3][{size}] = "
            + _nest(_nest(_nest(_reals(member[key], digits) for member in run["members"]) for run in runs[n])
                    for n in names) + ";")

    # Detector on the followers' own streams
    det = spec["detector"]
    det_rounds = {}
    for build, channels in (("small", 3), ("large", 6)):
        rounds, shift = detector_rounds(spec, channels)
        own = follower_phases(spec, channels)
        leader = own[0]
        for ch in range(1, channels):
            gap = abs(((own[ch] - leader + (1 << 19)) % (1 << 20)) - (1 << 19)) * 360.0 / (1 << 20)
            if gap < 5.0:
                raise SystemExit(f"follower {ch}'s own carrier lies {gap:.2f} degrees from its leader's")
        det_rounds[build] = (rounds, shift)

    def pad(values, fill=0):
        values = list(values)
        return values + [fill] * (6 - len(values))

    count = len(det["cases"])
    builds = ("small", "large")
    p, q, a = det["leader_ratio"]
    lines += [
        f"localparam int VSUM_DET_ROUNDS = {count};",
        f"localparam int VSUM_DET_LEADER_RATIO = {p | q << 8 | a << 16};",
        f"localparam int VSUM_DET_FOLLOWER_Q = {det['follower_q']};",
        f"localparam int VSUM_DET_FORWARD = {det['forward_input']};",
        f"localparam int VSUM_DET_SHIFT [2] = {_ints(det_rounds[b][1] for b in builds)};",
        f"localparam int VSUM_DET_INPUT [2][{count}][6] = "
        + _nest(_nest(_ints(pad(r["inputs"])) for r in det_rounds[b][0]) for b in builds) + ";",
        f"localparam int VSUM_DET_TAP [2][{count}][6][6] = "
        + _nest(_nest(_nest(_ints(v for word in words for v in word) for words in pad(r["taps"], [(0, 0)] * 3))
                      for r in det_rounds[b][0]) for b in builds) + ";",
        f"localparam int VSUM_DET_Z_I [2][{count}][6] = "
        + _nest(_nest(_ints(pad(z.real for z in r["z"])) for r in det_rounds[b][0]) for b in builds) + ";",
        f"localparam int VSUM_DET_Z_Q [2][{count}][6] = "
        + _nest(_nest(_ints(pad(z.imag for z in r["z"])) for r in det_rounds[b][0]) for b in builds) + ";",
        f"localparam real VSUM_DET_AMP [2][{count}][6] = "
        + _nest(_nest(_reals(pad(r["amp"])) for r in det_rounds[b][0]) for b in builds) + ";",
        f"localparam real VSUM_DET_PHASE [2][{count}][6] = "
        + _nest(_nest(_reals(pad(r["phase"])) for r in det_rounds[b][0]) for b in builds) + ";",
        f"localparam int VSUM_DET_Y_I [2][{count}] = "
        + _nest(_ints(r["y"].real for r in det_rounds[b][0]) for b in builds) + ";",
        f"localparam int VSUM_DET_Y_Q [2][{count}] = "
        + _nest(_ints(r["y"].imag for r in det_rounds[b][0]) for b in builds) + ";",
        f"localparam real VSUM_DET_Y_AMP [2][{count}] = "
        + _nest(_reals(r["y_amp"] for r in det_rounds[b][0]) for b in builds) + ";",
        f"localparam real VSUM_DET_Y_PHASE [2][{count}] = "
        + _nest(_reals(r["y_phase"] for r in det_rounds[b][0]) for b in builds) + ";",
    ]

    # Shift, rounding and saturation
    shift_rows = {b: shift_cases(spec, b) for b in builds}
    most = max(len(table) for table in shift_rows.values())

    def fill(table, key, value=0):
        out = [row[key] for row in table]
        return out + [value] * (most - len(out))

    blank = {"shift": 0, "taps": [(0, 0)] * 6, "y": 0j, "overflow": False, "timed": False}
    lines += [
        f"localparam int VSUM_SHIFT_LEADER = {spec['shift']['leader']};",
        f"localparam int VSUM_SHIFT_INPUT = {spec['shift']['input']};",
        f"localparam int VSUM_SHIFT_CASES [2] = {_ints(len(shift_rows[b]) for b in builds)};",
        f"localparam int VSUM_SHIFT_VALUE [2][{most}] = {_nest(_ints(fill(shift_rows[b], 'shift')) for b in builds)};",
        f"localparam int VSUM_SHIFT_TAP [2][{most}][6][2] = "
        + _nest(_nest(_nest(_ints(word) for word in pad(row["taps"], (0, 0)))
                      for row in shift_rows[b] + [blank] * (most - len(shift_rows[b]))) for b in builds) + ";",
        f"localparam int VSUM_SHIFT_Y_I [2][{most}] = "
        + _nest(_ints(v.real for v in fill(shift_rows[b], "y", 0j)) for b in builds) + ";",
        f"localparam int VSUM_SHIFT_Y_Q [2][{most}] = "
        + _nest(_ints(v.imag for v in fill(shift_rows[b], "y", 0j)) for b in builds) + ";",
        f"localparam bit VSUM_SHIFT_OVERFLOW [2][{most}] = "
        + _nest(_ints(fill(shift_rows[b], "overflow", False)) for b in builds) + ";",
        f"localparam bit VSUM_SHIFT_TIMED [2][{most}] = "
        + _nest(_ints(fill(shift_rows[b], "timed", False)) for b in builds) + ";",
    ]
    for b in builds:
        rows_b = shift_rows[b]
        if not any(r["overflow"] for r in rows_b) or not any(r["timed"] for r in rows_b):
            raise SystemExit(f"the {b} shift cases lack an overflow or an overflow that follows a quiet case")

    # Feedforward on the leader
    case = ff_case(spec)
    bank = case["bank"]
    stats = learn["stats"]
    pulses = len(stats)
    amp_ratio = stats[-1]["peak_amp"] / stats[0]["peak_amp"]
    phase_ratio = stats[-1]["peak_phase_deg"] / stats[0]["peak_phase_deg"]
    if max(amp_ratio, phase_ratio) > case["peak_ratio"]:
        raise SystemExit(f"model learning on the leader leaves {amp_ratio:.2f} of the peak amplitude error and "
                         f"{phase_ratio:.2f} of the peak phase error")
    table = np.asarray(learn["played"][-1][:bank["length"]]) * ff.TABLE_ONE
    lines += [
        f"localparam int VSUM_FF_PULSES = {pulses};",
        f"localparam longint VSUM_FF_EDGES [{pulses}] = {_ints(case['edges'])};",
        f"localparam int VSUM_FF_REF_START = {case['ref_window'][0]};",
        f"localparam int VSUM_FF_REF_END = {case['ref_window'][1]};",
        f"localparam int VSUM_FF_END_CLOCK = {case['clocks']};",
        f"localparam real VSUM_FF_BEAM_AMP [3] = {_reals(case['pulse_beam_amp'], 1)};",
        f"localparam real VSUM_FF_BEAM_PHASE_DEG = {case['beam']['phase_deg']:.3f};",
        f"localparam int VSUM_FF_BEAM_OFFSET = {case['beam']['offset']};",
        f"localparam int VSUM_FF_BEAM_WIDTH = {case['beam']['width']};",
        f"localparam int VSUM_FF_WINDOW_POST = {case['window_post']};",
        f"localparam int VSUM_FF_ENTRY_LOG2 = {bank['entry_log2']};",
        f"localparam int VSUM_FF_LENGTH = {bank['length']};",
        f"localparam int VSUM_FF_DELAY = {bank['delay']};",
        f"localparam int VSUM_FF_ADVANCE = {bank['advance']};",
        f"localparam int VSUM_FF_GAIN_RE = {int(bank['gain'].real)};",
        f"localparam int VSUM_FF_GAIN_IM = {int(bank['gain'].imag)};",
        f"localparam int VSUM_FF_LIMIT = {int(bank['limit'])};",
        f"localparam real VSUM_FF_RMS [{pulses}] = {_reals(s['rms'] for s in stats)};",
        f"localparam real VSUM_FF_PEAK_AMP [{pulses}] = {_reals(s['peak_amp'] for s in stats)};",
        f"localparam real VSUM_FF_PEAK_PHASE [{pulses}] = {_reals((s['peak_phase_deg'] for s in stats), 4)};",
        f"localparam real VSUM_FF_FLOOR [{pulses}] = {_reals(s['rms'] for s in floor['stats'])};",
        f"localparam real VSUM_FF_PEAK_RATIO = {case['peak_ratio']:.3f};",
        f"localparam real VSUM_FF_RMS_TOLERANCE = {case['rms_tolerance']:.3f};",
        f"localparam int VSUM_FF_TABLE_I [{bank['length']}] = {_ints(np.round(table.real))};",
        f"localparam int VSUM_FF_TABLE_Q [{bank['length']}] = {_ints(np.round(table.imag))};",
    ]
    summary.append(f"ff on the leader leaves {amp_ratio:.3f} of the peak amplitude and {phase_ratio:.3f} of the peak "
                   f"phase error, rms {stats[0]['rms']:.0f} to {stats[-1]['rms']:.0f} "
                   f"(floor {floor['stats'][-1]['rms']:.0f})")

    record = {
        "latency_iq": LATENCY_IQ,
        "latency_ap": LATENCY_AP,
        "loop": {n: {str(lat): run for lat, run in zip(latencies, runs[n])} for n in names},
        "ff": {"stats": stats, "floor": floor["stats"]},
    }
    return lines, record, "vsum: " + "; ".join(summary)
