import json
import math
import os
from multiprocessing import Pool
from pathlib import Path

import numpy as np

from . import ctrl, ddc, loop

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases" / "top_ff.json"
TURN = 1 << 48
TABLE_ONE = 1 << 14  # table LSB per drive LSB
GAIN_ONE = 1 << 12
TAIL_FRAMES = 8

# TIMING
SYNC_CLOCKS = 2  # an input edge met at edge s is seen in clock s + 2
SOFT_CLOCKS = 1  # a trigger write completing in clock w is seen in clock w + 1
DDC_CLOCK = 20  # vector-sum output of loop frame m in clock 4m + 20
DAC_CLOCK = 33  # the drive of loop frame m is loaded into the DAC at edge 4m + 33
LATENCY_IQ = DAC_CLOCK - 3


def input_accept(s):
    """Accepting clock of an input edge that first meets setup at edge s."""
    return s + SYNC_CLOCKS + 1


def soft_accept(w):
    """Accepting clock of an FF_TRIGGER write that completes in clock w."""
    return w + SOFT_CLOCKS + 1


def frame0(t):
    """Loop frame m0 of a trigger accepted in clock t."""
    first = t + (DDC_CLOCK - t) % 4
    return (first - DDC_CLOCK) // 4


def dac_edge(m):
    return 4 * m + DAC_CLOCK


def frames_per_entry(bank):
    return 1 << bank["entry_log2"]


def pulse_frames(bank):
    n = frames_per_entry(bank)
    return bank["delay"] + (bank["length"] + bank["advance"] + 1) * n + TAIL_FRAMES


def entry_edge(t, bank, k):
    """Edge that loads the first DAC word carrying entry k of a pulse accepted in clock t."""
    return dac_edge(frame0(t) + bank["delay"] + k * frames_per_entry(bank))


def trigger_to_dac(s):
    return entry_edge(input_accept(s), {"delay": 0, "entry_log2": 0}, 0) - s


def soft_trigger_to_dac(w):
    return entry_edge(soft_accept(w), {"delay": 0, "entry_log2": 0}, 0) - w


# LEARNING LAW

def learn(active, averages, clamp_high, clamp_low, bank, clamp_rule=True):
    """New table from the entry averages of one pulse, in floating point.

    active holds T_k in drive LSB, averages a_j for j from 0 to L + A, and the clamp
    flags are per entry played and per component (I, Q).
    """
    length = bank["length"]
    advance = bank["advance"]
    a = np.asarray(averages, dtype=complex)
    if bank["smooth"]:
        before = np.concatenate([a[:1], a[:-1]])
        after = np.concatenate([a[1:], a[-1:]])
        g = (before + 2 * a + after) / 4
    else:
        g = a
    gain = complex(bank["gain"]) / GAIN_ONE
    new = np.array(active[:length], dtype=complex)
    limit = float(bank["limit"])
    for k in range(length):
        t = new[k]
        inc = gain * g[k + advance]
        leak = t / 2 ** bank["leak"] if bank["leak"] else 0j
        x = t - leak + inc
        parts = []
        for part_t, part_x, high, low in ((t.real, x.real, clamp_high[k][0], clamp_low[k][0]),
                                          (t.imag, x.imag, clamp_high[k][1], clamp_low[k][1])):
            if clamp_rule and ((high and part_x > part_t) or (low and part_x < part_t)):
                part_x = part_t
            parts.append(min(max(part_x, -limit), limit))
        new[k] = complex(*parts)
    table = np.array(active, dtype=complex)
    table[:length] = new
    return table


# CLOSED LOOP WITH FEEDFORWARD

def _beam_mask(case, samples):
    """Beam samples of every pulse. A beam clock k steps samples 2k - 2 and 2k - 1."""
    mask = np.zeros(samples, dtype=bool)
    beam = case["beam"]
    for t, on in zip(case["triggers"], case["beam_on"]):
        if not on:
            continue
        first = 2 * (t + beam["offset"] - 1)
        mask[max(first, 0):max(first + 2 * beam["width"], 0)] = True
    return mask


def simulate(case, seed=1):
    """I/Q loop of one channel with the feedforward table, sample by sample in floating point.

    case["triggers"] holds the accepting clocks. The beam of a pulse starts at the clock
    beam offset after its accepting clock and lasts beam width clocks, at beam phase
    against the field of the reference window plus the given angle.
    """
    rng = np.random.default_rng(seed)
    carrier = case["carrier_turns"]
    clocks = case["clocks"]
    samples = 2 * clocks
    bank = dict(case["bank"])
    n = frames_per_entry(bank)
    length = bank["length"]
    advance = bank["advance"]
    delay = bank["delay"]
    play_end = delay + length * n
    observe_end = delay + (length + advance + 1) * n

    # Stimulus arrays
    index = np.arange(samples, dtype=np.int64)
    carrier_phase = 2 * np.pi * np.mod(carrier * index, 1.0)
    mix = np.exp(-1j * carrier_phase).tolist()
    tx_phase = 2 * np.pi * np.mod(carrier * (index - loop.TX_LAG_SAMPLES), 1.0)
    tx_cos = (np.cos(tx_phase) * loop.DAC_SCALE).tolist()
    tx_sin = (np.sin(tx_phase) * loop.DAC_SCALE).tolist()
    noise_lsb = case.get("adc_noise_lsb", 0.0)
    noise = (rng.normal(0.0, noise_lsb, samples) if noise_lsb else np.zeros(samples)).tolist()
    beam = case["beam"]
    beam_on = _beam_mask(case, samples).tolist()

    radius = math.exp(-2 * math.pi * case["half_bw_hz"] / loop.FS)
    pole = radius * complex(math.cos(2 * math.pi * carrier), math.sin(2 * math.pi * carrier))
    pickup_scale = 2.0 * (1.0 - radius)
    taps = [complex(t) for t in case["taps"]]
    h = ddc.cic_impulse()[::-1]

    kp = complex(case["kp"]) / 1024.0
    ki = complex(case["ki"]) / 65536.0
    out_limit = float(case["out_limit"])
    int_limit = float(case["int_limit"])
    setpoint = complex(ctrl.polar_to_iq(case["sp_amp"], case["sp_phase"]))
    start = case["loop_start_clock"]
    ref_start, ref_end = case["ref_window"]

    # Pulses by loop frame
    frame_count = clocks // 4
    starts = set()
    previous_end = None
    for j, t in enumerate(case["triggers"]):
        m0 = frame0(t)
        if previous_end is not None and m0 < previous_end:
            raise ValueError(f"trigger {j} at clock {t} falls inside the pulse before")
        starts.add(m0)
        previous_end = m0 + pulse_frames(bank)

    active = np.zeros(1024, dtype=complex)
    pending = None
    played = []
    pulse = None  # loop frame m0 of the pulse under way
    sums = None
    clamp_high = clamp_low = None

    integrator = 0j
    state = 0j
    mixed = [0j] * samples
    comb = [0j, 0j, 0j]
    drive = 0j
    drive_queue = {}
    x_delay = [0.0, 0.0]
    envelope = np.zeros(frame_count, dtype=complex)
    clamped = np.zeros(frame_count, dtype=bool)
    reference = None
    beam_phasor = 0j

    for s in range(samples):
        clock = s >> 1
        if not s & 1 and clock in drive_queue:
            drive = drive_queue.pop(clock)

        # Plant
        state = pole * state + x_delay[0]
        pickup = pickup_scale * state.real
        adc = int(round(pickup + noise[s]))
        adc = 32767 if adc > 32767 else (-32768 if adc < -32768 else adc)
        mixed[s] = adc * mix[s]

        # Frame
        if s & 7 == 7:
            m = s >> 3
            envelope[m] = pickup_scale * state * mix[s]
            if s >= 21:
                c = complex(np.dot(h, mixed[s - 21:s + 1]))
            else:
                c = 0j
            comb = [c, comb[0], comb[1]]
            z = 8.0 * (taps[0] * comb[0] + taps[1] * comb[1] + taps[2] * comb[2])
            if m in starts:
                if pending is not None:
                    active = pending
                    pending = None
                played.append(active.copy())
                pulse = m
                sums = np.zeros(length + advance + 1, dtype=complex)
                clamp_high = [[False, False] for _ in range(length)]
                clamp_low = [[False, False] for _ in range(length)]
            value = 0j
            f = m - pulse if pulse is not None else -1
            if pulse is not None and delay <= f < play_end:
                value = active[(f - delay) // n]
            if 4 * m + 3 >= start:
                e = setpoint - z
                u, raw, integrator = ctrl.iq_update(e, integrator, kp, ki, out_limit, int_limit, value)
                drive_queue[dac_edge(m)] = u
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
                pending = learn(active, sums / n, clamp_high, clamp_low, bank, case.get("clamp_rule", True))
            if pulse is not None and f == pulse_frames(bank) - 1:
                pulse = None
            if 4 * m + 3 >= ref_end - 4 and reference is None and ref_end > 0:
                first = ref_start // 4
                reference = envelope[first:m + 1].mean()
                beam_phasor = beam["amp"] * np.exp(1j * (np.angle(reference) + np.pi + np.radians(beam["phase_deg"])))

        # DAC and beam into the plant input
        dac = round(drive.real * tx_cos[s] - drive.imag * tx_sin[s])
        dac = 32767 if dac > 32767 else (-32768 if dac < -32768 else dac)
        beam_wave = (beam_phasor / mix[s]).real if beam_on[s] else 0.0
        x_delay = [x_delay[1], dac + beam_wave]

    return {
        "envelope": envelope,
        "clamped": clamped,
        "reference": reference,
        "played": played,
    }


# PULSE STATISTICS

def window_frames(t, case):
    """Frames whose envelope clock 4m + 3 lies in the beam window of the pulse accepted in clock t."""
    first = t + case["beam"]["offset"]
    last = first + case["beam"]["width"] + case["window_post"]
    return np.array([m for m in range(first // 4, last // 4 + 1) if first <= 4 * m + 3 < last])


def pulse_stats(result, case):
    ref = result["reference"]
    rows = []
    for t in case["triggers"]:
        env = result["envelope"][window_frames(t, case)]
        dev = env - ref
        rows.append({
            "rms": float(np.sqrt(np.mean(np.abs(dev) ** 2))),
            "peak_amp": float(np.max(np.abs(np.abs(env) - abs(ref)))),
            "peak_phase_deg": float(np.degrees(np.max(np.abs(np.angle(env / ref))))),
        })
    return rows


# BENCH CASES

def load_cases(path=CASES):
    spec = json.loads(Path(path).read_text())
    loop_spec = json.loads((Path(path).parent / "top_loop.json").read_text())
    spec["loop"] = loop_spec["common"]
    spec["hold_iq"] = loop_spec["cases"]["hold_iq"]
    return spec


def loop_case(spec):
    """Plant and I/Q loop of the hold test, with its register words."""
    common = spec["loop"]
    hold = spec["hold_iq"]
    num, den = common["carrier_turns_num"]
    word = int(round(num * TURN / den))
    carrier = word / TURN
    tap_words = ddc.taps_to_int(ddc.image_null_taps(carrier * ddc.FS))
    rotation = np.exp(-2j * np.pi * loop.loop_phase_turns(carrier))
    kp = hold["gain"] * rotation
    ki = hold["gain"] * 2 * np.pi * hold["int_corner_hz"] / 20e6 * rotation
    return {
        "carrier_turns": carrier,
        "half_bw_hz": common["half_bw_hz"],
        "taps": [complex(re, im) / ddc.TAP_ONE for re, im in tap_words],
        "adc_noise_lsb": common["adc_noise_lsb"],
        "loop_start_clock": common["loop_start_clock"],
        "kp": complex(round(kp.real * 1024), round(kp.imag * 1024)),
        "ki": complex(round(ki.real * 65536), round(ki.imag * 65536)),
        "int_limit": common["int_limit"],
        "out_limit": common["out_limit"],
        "sp_amp": common["sp_amp"],
        "sp_phase": common["sp_phase"],
        "ref_window": spec["common"]["ref_window"],
        "rotation": rotation,
    }


def base_bank(spec, rotation, **changes):
    bank = dict(spec["common"]["bank"])
    bank.update(changes)
    gain = bank["gain"] * rotation * GAIN_ONE
    bank["gain"] = complex(round(gain.real), round(gain.imag))
    return bank


def pulse_case(spec, name, **changes):
    """A train of input triggers with a beam pulse after each, at a fixed period in frames."""
    group = spec[name]
    case = loop_case(spec)
    bank_changes = {k: group[k] for k in ("leak", "smooth", "limit") if k in group}
    if name == "learn_off":
        bank_changes["learn"] = 0
    case["bank"] = base_bank(spec, case.pop("rotation"), **bank_changes)
    if name == "clamp":
        case["out_limit"] = group["out_limit"]
    pulses = group["pulses"] if "pulses" in group else group["beam_pulses"] + group["quiet_pulses"]
    edges = [spec["common"]["first_edge"] + 4 * group["period"] * j for j in range(pulses)]
    beam = dict(spec["common"]["beam"])
    beam_on = [True] * pulses
    if name == "clamp":
        beam["amp"] = group["beam_amp"]
        beam_on = [j < group["beam_pulses"] for j in range(pulses)]
        # The table is read between the first pulse without beam and the next.
        edges = [e + (group["read_gap"] if j > group["beam_pulses"] else 0) for j, e in enumerate(edges)]
    case.update(edges=edges, triggers=[input_accept(e) for e in edges], beam=beam, beam_on=beam_on,
                window_post=spec["common"]["window_post"])
    case["clocks"] = case["triggers"][-1] + 4 * pulse_frames(case["bank"]) + 64
    case.update(changes)
    return case


def run_pulses(spec, name, seed=1, **changes):
    case = pulse_case(spec, name, **changes)
    result = simulate(case, seed)
    return case, result, pulse_stats(result, case)


def _run_job(job):
    name, changes = job
    case, result, stats = run_pulses(load_cases(), name, **changes)
    return {"case": case, "stats": stats, "played": result["played"], "clamped": result["clamped"]}


def _real_array(values, digits=3):
    return "'{" + ", ".join(f"{v:.{digits}f}" for v in values) + "}"


def _int_array(values):
    return "'{" + ", ".join(str(int(v)) for v in values) + "}"


def _table_words(table, length):
    words = np.asarray(table[:length]) * TABLE_ONE
    return [int(round(v)) for v in words.real], [int(round(v)) for v in words.imag]


def impulse_rows(spec):
    """Entry start offsets of every impulse case, counted in clocks from the input edge s."""
    rows = []
    for case in spec["trigger"]["impulses"]:
        bank = {"delay": case["delay"], "entry_log2": case["entry_log2"], "length": len(case["entries"]),
                "advance": 0}
        s = 4 * 1000 + case["edge_phase"]
        t = input_accept(s)
        starts = [entry_edge(t, bank, k) - s for k in range(len(case["entries"]) + 1)]
        rows.append({"bank": bank, "starts": starts, "frames": pulse_frames(bank)})
    return rows


def top_lines(path=CASES):
    """Bench constants of the feedforward loop tests and a summary line."""
    spec = load_cases(path)
    jobs = [("learn", {}), ("learn", {"beam_on": [False] * spec["learn"]["pulses"]}),
            ("learn_off", {}), ("stability", {}), ("clamp", {}),
            ("clamp", {"beam_on": [False] * (spec["clamp"]["beam_pulses"] + spec["clamp"]["quiet_pulses"])}),
            ("clamp", {"clamp_rule": False})]
    # A clamp flag that only just sets in one entry changes its whole history, so the held
    # table is bracketed by runs at OUT_LIMIT moved by the margin either way.
    margin = spec["clamp"]["out_limit_margin"]
    jobs += [("clamp", {"out_limit": round(spec["clamp"]["out_limit"] * (1 + sign * margin))}) for sign in (-1, 1)]
    with Pool(min(len(jobs), os.cpu_count() or 1)) as pool:
        runs = pool.map(_run_job, jobs)
    learn, learn_free, learn_off, stability, clamp, clamp_free, clamp_free_rule = runs[:7]
    clamp_brackets = [clamp] + runs[7:]
    bank = learn["case"]["bank"]
    lines = [
        f"localparam int FF_LATENCY_IQ = {LATENCY_IQ};",
        f"localparam int FF_TRIGGER_TO_DAC [4] = {_int_array(trigger_to_dac(4 * 1000 + p) for p in range(4))};",
        f"localparam int FF_SOFT_TO_DAC [4] = {_int_array(soft_trigger_to_dac(4 * 1000 + p) for p in range(4))};",
        f"localparam int FF_SYNC_TO_ACCEPT = {input_accept(0)};",
        f"localparam int FF_SOFT_TO_ACCEPT = {soft_accept(0)};",
        f"localparam real FF_BEAM_PHASE_DEG = {spec['common']['beam']['phase_deg']:.3f};",
        f"localparam int FF_BEAM_OFFSET = {spec['common']['beam']['offset']};",
        f"localparam int FF_BEAM_WIDTH = {spec['common']['beam']['width']};",
        f"localparam int FF_WINDOW_POST = {spec['common']['window_post']};",
        f"localparam int FF_REF_START = {spec['common']['ref_window'][0]};",
        f"localparam int FF_REF_END = {spec['common']['ref_window'][1]};",
        f"localparam int FF_ENTRY_LOG2_LOOP = {bank['entry_log2']};",
        f"localparam int FF_LENGTH_LOOP = {bank['length']};",
        f"localparam int FF_DELAY_LOOP = {bank['delay']};",
        f"localparam int FF_ADVANCE_LOOP = {bank['advance']};",
        f"localparam int FF_GAIN_RE_LOOP = {int(bank['gain'].real)};",
        f"localparam int FF_GAIN_IM_LOOP = {int(bank['gain'].imag)};",
        f"localparam int FF_PULSE_FRAMES_LOOP = {pulse_frames(bank)};",
    ]

    # Learning on and off
    group = spec["learn"]
    pulses = group["pulses"]
    rows = {"LEARN": learn, "LEARN_OFF": learn_off, "STAB": stability, "CLAMP": clamp}
    for prefix, run in rows.items():
        stats = run["stats"]
        case = run["case"]
        lines += [
            f"localparam int FF_{prefix}_PULSES = {len(case['edges'])};",
            f"localparam longint FF_{prefix}_EDGES [{len(case['edges'])}] = {_int_array(case['edges'])};",
            f"localparam int FF_{prefix}_LEARN = {case['bank']['learn']};",
            f"localparam int FF_{prefix}_SMOOTH = {case['bank']['smooth']};",
            f"localparam int FF_{prefix}_LEAK = {case['bank']['leak']};",
            f"localparam int FF_{prefix}_LIMIT = {int(case['bank']['limit'])};",
            f"localparam int FF_{prefix}_OUT_LIMIT = {int(case['out_limit'])};",
            f"localparam real FF_{prefix}_BEAM_AMP = {case['beam']['amp']:.3f};",
            f"localparam bit FF_{prefix}_BEAM_ON [{len(case['edges'])}] = {_int_array(case['beam_on'])};",
            f"localparam real FF_{prefix}_RMS [{len(stats)}] = {_real_array(s['rms'] for s in stats)};",
            f"localparam real FF_{prefix}_PEAK_AMP [{len(stats)}] = {_real_array(s['peak_amp'] for s in stats)};",
            f"localparam real FF_{prefix}_PEAK_PHASE [{len(stats)}] = "
            f"{_real_array((s['peak_phase_deg'] for s in stats), 4)};",
            f"localparam int FF_{prefix}_END_CLOCK = {case['clocks']};",
        ]
        table_i, table_q = _table_words(run["played"][-1], case["bank"]["length"])
        lines += [f"localparam int FF_{prefix}_TABLE_I [{len(table_i)}] = {_int_array(table_i)};",
                  f"localparam int FF_{prefix}_TABLE_Q [{len(table_q)}] = {_int_array(table_q)};"]
    for prefix, run in (("LEARN", learn_free), ("CLAMP", clamp_free)):
        lines.append(f"localparam real FF_{prefix}_FLOOR [{len(run['stats'])}] = "
                     f"{_real_array(s['rms'] for s in run['stats'])};")
        lines.append(f"localparam real FF_{prefix}_FLOOR_PEAK [{len(run['stats'])}] = "
                     f"{_real_array(s['peak_amp'] for s in run['stats'])};")

    first, last = learn["stats"][0], learn["stats"][pulses - 1]
    amp_ratio = last["peak_amp"] / first["peak_amp"]
    phase_ratio = last["peak_phase_deg"] / first["peak_phase_deg"]
    if max(amp_ratio, phase_ratio) > group["peak_ratio"]:
        raise SystemExit(f"model learning leaves {amp_ratio:.2f} of the peak amplitude error and "
                         f"{phase_ratio:.2f} of the peak phase error")
    off_first, off_last = learn_off["stats"][0], learn_off["stats"][-1]
    off_ratio = min(off_last[k] / off_first[k] for k in off_first)
    if off_ratio < 1 - spec["learn_off"]["margin"]:
        raise SystemExit(f"model pulses without learning improve to {off_ratio:.2f}")
    lines += [f"localparam real FF_LEARN_PEAK_RATIO = {group['peak_ratio']:.3f};",
              f"localparam real FF_LEARN_RMS_TOLERANCE = {group['rms_tolerance']:.3f};",
              f"localparam real FF_LEARN_OFF_MARGIN = {spec['learn_off']['margin']:.3f};"]

    # Long run with leak and smoothing
    group = spec["stability"]
    rms = np.array([s["rms"] for s in stability["stats"]])
    reference = group["reference_pulse"] - 1
    stab_rise = rms[reference + 1:].max() / rms[reference]
    if stab_rise > 1 + group["rise"]:
        raise SystemExit(f"model error rises to {stab_rise:.3f} of pulse {group['reference_pulse']}")
    lines += [f"localparam int FF_STAB_REFERENCE = {reference};",
              f"localparam real FF_STAB_MODEL_RISE = {stab_rise:.4f};",
              f"localparam real FF_STAB_RISE = {group['rise']:.3f};"]

    # Clamped drive and the pulses after the beam
    group = spec["clamp"]
    quiet = group["beam_pulses"]
    recover = quiet + group["recover_pulses"]
    table_i, table_q = _table_words(clamp["played"][quiet], clamp["case"]["bank"]["length"])
    held = np.array([_table_words(run["played"][quiet], clamp["case"]["bank"]["length"]) for run in clamp_brackets])
    wound_i, _ = _table_words(clamp_free_rule["played"][quiet], clamp["case"]["bank"]["length"])
    bound = group["recover_factor"] * clamp["stats"][recover]["rms"]
    if clamp_free_rule["stats"][recover]["rms"] <= bound:
        raise SystemExit("the clamp case does not tell a table held by the clamp flags from one that winds up")
    lines += [
        f"localparam int FF_CLAMP_QUIET = {quiet};",
        f"localparam int FF_CLAMP_RECOVER = {recover};",
        f"localparam real FF_CLAMP_RECOVER_BOUND = {bound:.3f};",
        f"localparam int FF_CLAMP_HELD_I [{len(table_i)}] = {_int_array(table_i)};",
        f"localparam int FF_CLAMP_HELD_Q [{len(table_q)}] = {_int_array(table_q)};",
        f"localparam int FF_CLAMP_HELD_LOW_I [{len(table_i)}] = {_int_array(held[:, 0].min(axis=0))};",
        f"localparam int FF_CLAMP_HELD_LOW_Q [{len(table_q)}] = {_int_array(held[:, 1].min(axis=0))};",
        f"localparam int FF_CLAMP_HELD_HIGH_I [{len(table_i)}] = {_int_array(held[:, 0].max(axis=0))};",
        f"localparam int FF_CLAMP_HELD_HIGH_Q [{len(table_q)}] = {_int_array(held[:, 1].max(axis=0))};",
        f"localparam int FF_CLAMP_BEAM_CLAMPED = {int(clamp['clamped'].sum())};",
        f"localparam real FF_CLAMP_WOUND_I_MAX = {max(wound_i) / TABLE_ONE:.1f};",
    ]

    # Trigger timing and impulse tables
    trig = spec["trigger"]
    lines += [
        f"localparam longint FF_TRIG_FIRST_EDGE = {trig['first_edge']};",
        f"localparam int FF_TRIG_SPACING = {trig['spacing']};",
        f"localparam int FF_TRIG_ENTRY_I [2] = {_int_array(e[0] * TABLE_ONE for e in trig['entries'])};",
        f"localparam int FF_TRIG_ENTRY_Q [2] = {_int_array(e[1] * TABLE_ONE for e in trig['entries'])};",
    ]
    impulses = impulse_rows(spec)
    count = len(impulses)
    width = max(len(c["entries"]) for c in trig["impulses"])
    pad = [list(c["entries"]) + [[0, 0]] * (width - len(c["entries"])) for c in trig["impulses"]]
    lines += [
        f"localparam int FF_IMP_CASES = {count};",
        f"localparam int FF_IMP_WIDTH = {width};",
        f"localparam int FF_IMP_LOG2 [{count}] = {_int_array(c['entry_log2'] for c in trig['impulses'])};",
        f"localparam int FF_IMP_DELAY [{count}] = {_int_array(c['delay'] for c in trig['impulses'])};",
        f"localparam int FF_IMP_LENGTH [{count}] = {_int_array(len(c['entries']) for c in trig['impulses'])};",
        f"localparam int FF_IMP_PHASE [{count}] = {_int_array(c['edge_phase'] for c in trig['impulses'])};",
        f"localparam int FF_IMP_FRAMES [{count}] = {_int_array(r['frames'] for r in impulses)};",
        f"localparam int FF_IMP_I [{count}][{width}] = '{{"
        + ", ".join(_int_array(e[0] * TABLE_ONE for e in row) for row in pad) + "};",
        f"localparam int FF_IMP_Q [{count}][{width}] = '{{"
        + ", ".join(_int_array(e[1] * TABLE_ONE for e in row) for row in pad) + "};",
        f"localparam int FF_IMP_START [{count}][{width + 1}] = '{{"
        + ", ".join(_int_array(r["starts"] + [r["starts"][-1]] * (width - len(r["starts"]) + 1)) for r in impulses)
        + "};",
    ]

    # Open-loop latency with a table playing
    lat = spec["latency"]
    t = input_accept(lat["first_edge"])
    step_edge = 4 * (frame0(t) + lat["step_frame"]) + 3
    lines += [
        f"localparam longint FF_LAT_EDGE = {lat['first_edge']};",
        f"localparam longint FF_LAT_STEP_EDGE = {step_edge};",
        f"localparam int FF_LAT_LENGTH = {lat['length']};",
        f"localparam int FF_LAT_ENTRY_LOG2 = {lat['entry_log2']};",
        f"localparam int FF_LAT_ENTRY_I = {lat['entry'][0] * TABLE_ONE};",
        f"localparam int FF_LAT_ENTRY_Q = {lat['entry'][1] * TABLE_ONE};",
    ]

    summary = (f"ff: learning leaves {amp_ratio:.3f} of the peak amplitude and {phase_ratio:.3f} of the peak phase"
               f" error after {pulses - 1} pulses, rms {learn['stats'][0]['rms']:.0f} to {last['rms']:.0f}"
               f" (floor {learn_free['stats'][-1]['rms']:.0f}); without learning {off_ratio:.3f};"
               f" long run rises to {stab_rise:.3f}; clamp holds I at {max(map(abs, table_i)) / TABLE_ONE:.0f}"
               f" against {max(map(abs, wound_i)) / TABLE_ONE:.0f} without the flags")
    return lines, summary

