import json
import math
import os
from multiprocessing import Pool
from pathlib import Path

import numpy as np

from . import ctrl, ddc, ff, loop, pulse_seq, vsum

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases" / "top_pulse.json"
TURN = 1 << 48
G = ddc.cordic_gain()
FRAME = pulse_seq.FRAME_CLOCKS
Segment = pulse_seq.Segment

# TIMING
INPUT_ACCEPT = 3  # an input edge that first meets setup at edge s is accepted in clock s + 3
# Clock in which the loop of each mode reads frame m, as an offset from 4m: y(m) in I/Q mode and
# its detector output in amplitude/phase mode
INPUT_CLOCK = {"iq": 20, "ap": 35}
# Clock whose ramped setpoint frame m uses. The I/Q loop converts the ramp of clock 4m + 12 to I/Q,
# and the amplitude/phase loop takes the ramp of the clock in which it reads the detector output.
SETPOINT_CLOCK = {"iq": 12, "ap": 35}
LATENCY = {"iq": 30, "ap": 51}  # edge 4m + 3 to the first DAC word of frame m


def input_accept(s):
    return s + INPUT_ACCEPT


def padded(table):
    return list(table) + [Segment(duration=0)] * (pulse_seq.SEGMENTS - len(table))


def schedule(t, delay, table):
    return pulse_seq.Pulse(t, delay, 0, padded(table))


def frames_of(table):
    return schedule(0, 0, table).frames


def shortest_period(delay, table):
    """Shortest trigger period of a pulse, in frames."""
    return delay + frames_of(table) + 2


def dac_edge(m, latency):
    return FRAME * m + 3 + latency


def first_frame(mode, clock):
    """First frame whose loop input comes in clock or later."""
    return -(-(clock - INPUT_CLOCK[mode]) // FRAME)


def setpoint_frame(mode, clock):
    """First frame that takes the ramped setpoint of clock or later."""
    return -(-(clock - SETPOINT_CLOCK[mode]) // FRAME)


def ramp_edge(clock):
    """Last ramp step edge (4n + 3) before clock, whose value the ramp holds in clock."""
    return clock - 1 - (clock - 4) % FRAME


def table_of(rows):
    return [Segment(**row) for row in rows]


def random_table(spec):
    """Random targets, steps and durations, each step 0 (to the target at once) in a third of
    the segments, ending on the last segment's flag."""
    rng = np.random.default_rng(spec["seed"])
    table = []
    for k in range(spec["segments"]):
        ramped = rng.random() < 2 / 3
        table.append(Segment(amp=int(rng.integers(0, spec["amp_max"] + 1)), phase=int(rng.integers(0, 1 << 18)),
                             amp_step=int(rng.integers(1, spec["step_max"] + 1)) if ramped else 0,
                             phase_step=int(rng.integers(1, spec["step_max"] + 1)) if ramped else 0,
                             duration=int(rng.integers(1, spec["duration_max"] + 1)),
                             last=int(k == spec["segments"] - 1)))
    return table


# SETPOINT SEQUENCE

def setpoint_run(table, triggers, delay, last=None):
    run = pulse_seq.setpoint_sequence(table, triggers, pulse_seq.PulseBank(delay=delay), last=last)
    if run.refused:
        raise ValueError(f"triggers refused in clocks {run.refused}")
    return run


def ramp_values(run):
    return {frame.edge: (frame.amp, frame.phase) for frame in run.frames}


def first_step_edge(run, pulse):
    """Edge of the first ramp step that takes segment 0 of the pulse."""
    for frame in run.frames:
        if frame.stepped and frame.edge >= pulse.s0:
            return frame.edge
    raise ValueError("no ramp step in the pulse")


def timing_row(s, delay, table, latency=None):
    """Clocks of a pulse from an input edge met at edge s, as offsets from s.

    b ends the trigger frame, s0 is the first clock of segment 0, step the edge of the first ramp
    step, and iq and ap the edges of the first DAC word that depends on segment 0 in an open loop.
    """
    latency = latency or LATENCY
    run = setpoint_run(table, [input_accept(s)], delay)
    pulse = run.pulses[0][0]
    step = first_step_edge(run, pulse)
    row = {"b": pulse.b - s, "s0": pulse.s0 - s, "step": step - s, "end": pulse.end - s}
    for mode in ("iq", "ap"):
        row[mode] = dac_edge(setpoint_frame(mode, step + 1), latency[mode]) - s
    return row


def open_loop_frames(mode, table, delay, latency=None):
    """Ramped setpoints carried by the DAC of one pulse in an open loop with unity gain.

    With no cavity input the I/Q drive with Kp = 1 and no integral gain is the converted setpoint,
    and the amplitude/phase drive with unity amplitude gain and no other gain has the setpoint's
    amplitude. Returns the offset from S0 of the first DAC edge of the first frame formed in the
    pulse, the offset of its last edge E, and the setpoint of every formed frame in order. Each
    frame's setpoint is carried by four DAC words, and the pulse's last frames are cut at E.
    """
    latency = (latency or LATENCY)[mode]
    t = 4 * 1000 + 1
    run = setpoint_run(table, [t], delay)
    pulse = run.pulses[0][0]
    ramp = ramp_values(run)
    first = first_frame(mode, pulse.s0)
    rows = []
    m = first
    while dac_edge(m, latency) <= pulse.end:
        rows.append(ramp.get(ramp_edge(FRAME * m + SETPOINT_CLOCK[mode]), (0, 0)))
        m += 1
    return dac_edge(first, latency) - pulse.s0, pulse.end - pulse.s0, rows


# CASES

def load_spec(path=CASES):
    spec = json.loads(Path(path).read_text())
    loop_spec = json.loads((Path(path).parent / "top_loop.json").read_text())
    spec["plant"] = loop_spec["common"]
    return spec


def carrier_of(plant):
    num, den = plant["carrier_turns_num"]
    return int(round(num * TURN / den)) / TURN


def loop_words(spec, carrier):
    """Register words of the loop gains of the pulsed cases in both modes."""
    gains = spec["common"]
    rotation = np.exp(-2j * np.pi * loop.loop_phase_turns(carrier))
    iq = gains["iq"]
    kp = iq["gain"] * rotation
    ki = iq["gain"] * 2 * np.pi * iq["int_corner_hz"] / ddc.FS_DEC * rotation
    ap = gains["ap"]
    return {
        "kp": complex(round(kp.real * 1024), round(kp.imag * 1024)),
        "ki": complex(round(ki.real * 65536), round(ki.imag * 65536)),
        "ap_kp": [ap["kp_amp"], ap["kp_phase"]],
        "ap_ki": [ap["ki"], ap["ki"]],
        "ap_limit": ap["limit"],
    }


def channel_case(spec, mode, table, delay, triggers):
    """One standalone channel on the bench's detuned cavity at the gains of the pulsed cases."""
    plant = spec["plant"]
    carrier = carrier_of(plant)
    taps = ddc.taps_to_int(ddc.image_null_taps(carrier * ddc.FS))
    case = {
        "mode": mode,
        "carrier_turns": carrier,
        "half_bw_hz": plant["half_bw_hz"],
        "adc_noise_lsb": plant["adc_noise_lsb"],
        "members": [{"split": 1.0, "gain": 1.0, "rot_deg": 0.0, "detune_hz": spec["common"]["detune_hz"],
                     "tap_words": taps}],
        "shift": 0,
        "int_limit": plant["int_limit"],
        "out_limit": plant["out_limit"],
        "table": table,
        "delay": delay,
        "triggers": list(triggers),
        "beam_on": [False] * len(triggers),
        "beam": {"amp": [0.0], "phase": 0.0, "offset": 0, "width": 0},
    }
    words = loop_words(spec, carrier)
    case.update(kp=words["kp"], ki=words["ki"], ap_kp=words["ap_kp"], ap_ki=words["ap_ki"])
    if mode == "ap":
        case["int_limit"] = case["out_limit"] = words["ap_limit"]
    return case


def loop_triggers(group):
    edges = [group["first_edge"] + FRAME * group["period"] * j for j in range(group["pulses"])]
    return edges, [input_accept(e) for e in edges]


def loop_case(spec, mode):
    group = spec["loop"]
    edges, triggers = loop_triggers(group)
    case = channel_case(spec, mode, table_of(group["table"]), group["delay"], triggers)
    case["edges"] = edges
    case["clocks"] = triggers[-1] + FRAME * group["period"]
    case["beam"] = relative_beam(spec, group["beam"], group["ref_window"])
    return case


def relative_beam(spec, beam, ref_window):
    return {"amp": [beam["amp"]], "phase_deg": spec["common"]["beam_phase_deg"], "ref_window": list(ref_window),
            "offset": beam["offset"], "width": beam["width"]}


# CLOSED LOOP OVER PULSES

def simulate(case, latency, seed=1):
    """Pulses of one channel or one vector-sum group, sample by sample in floating point.

    The loop of the channel (the group's leader) runs in the clocks S0 to E of every pulse and is
    held in every other clock: integrators and setpoints at zero, drives in flight dropped and the
    DAC words zero, so the cavities decay freely between pulses. The ramped setpoint of every
    clock comes from the integer model of the sequencer. A drive whose DAC edge falls after E is
    dropped. With a feedforward bank the I/Q loop plays and learns its table on the pulses.
    """
    rng = np.random.default_rng(seed)
    mode = case["mode"]
    carrier = case["carrier_turns"]
    clocks = case["clocks"]
    samples = 2 * clocks
    frames = samples // 8
    members = case["members"]
    count = len(members)
    shift = case["shift"]

    # Pulses and setpoints
    run = setpoint_run(case["table"], case["triggers"], case["delay"], last=clocks + 64)
    pulses = [(p.s0, p.end) for p, how, _ in run.pulses if how == "ended"]
    if len(pulses) != len(case["triggers"]):
        raise ValueError("a pulse does not end inside the run")
    running = np.full(clocks + 256, -1, dtype=np.int64)
    for j, (s0, end) in enumerate(pulses):
        running[s0:end + 1] = j
    running_list = running.tolist()
    ramp = ramp_values(run)

    # Stimulus arrays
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

    # Beam: plant clock k steps samples 2k - 2 and 2k - 1. A beam given with a reference window
    # takes, when it starts, each cavity's mean field over that window turned by half a turn and
    # the given angle, as the bench does, and otherwise a phase against the carrier.
    beam = case["beam"]
    beam_starts = {}
    beam_stops = set()
    for j, (s0, _) in enumerate(pulses):
        if case["beam_on"][j]:
            first = max(2 * (s0 + beam["offset"] - 1), 0)
            beam_starts[first] = s0
            beam_stops.add(first + 2 * beam["width"])
    relative = "ref_window" in beam
    if not relative:
        fixed_phasor = [amp * complex(math.cos(beam["phase"]), math.sin(beam["phase"])) for amp in beam["amp"]]
    beam_phasor = None

    radius = math.exp(-2 * math.pi * case["half_bw_hz"] / loop.FS)
    scale = 2.0 * (1.0 - radius)
    poles = [radius * complex(math.cos(2 * math.pi * (carrier + m["detune_hz"] / loop.FS)),
                              math.sin(2 * math.pi * (carrier + m["detune_hz"] / loop.FS))) for m in members]
    pickups = [scale * m["gain"] * complex(math.cos(math.radians(m["rot_deg"])), math.sin(math.radians(m["rot_deg"])))
               for m in members]
    splits = [m["split"] for m in members]
    taps = [[complex(re, im) / ddc.TAP_ONE for re, im in m["tap_words"]] for m in members]
    h = ddc.cic_impulse()[::-1]

    kp = complex(case["kp"]) / 1024.0
    ki = complex(case["ki"]) / 65536.0
    out_limit = float(case["out_limit"])
    int_limit = float(case["int_limit"])
    ap = ctrl.ApController(case["ap_kp"][0] / 1024.0, case["ap_kp"][1] / 1024.0,
                           case["ap_ki"][0] / 65536.0, case["ap_ki"][1] / 65536.0, int_limit, out_limit)

    # Feedforward pulses by loop frame, from the same triggers
    bank = case.get("ff")
    ff_starts = {}
    if bank:
        if mode != "iq":
            raise ValueError("feedforward plays in I/Q mode only")
        n = ff.frames_per_entry(bank)
        length, advance, ff_delay = bank["length"], bank["advance"], bank["delay"]
        play_end = ff_delay + length * n
        observe_end = ff_delay + (length + advance + 1) * n
        if ff.pulse_frames(bank) > case["delay"] + frames_of(case["table"]) + 1:
            raise ValueError("the feedforward pulse does not end before the last frame of its RF pulse")
        for t in case["triggers"]:
            ff_starts[ff.frame0(t)] = True
    active = np.zeros(1024, dtype=complex)
    pending = None
    played = []
    ff_pulse = None
    sums = None
    clamp_high = clamp_low = None

    state = [0j] * count
    x_in = [[0.0, 0.0] for _ in range(count)]
    mixed = [[0j] * samples for _ in range(count)]
    comb = [[0j, 0j, 0j] for _ in range(count)]
    integrator = 0j
    current = -1
    drive = 0j
    drive_queue = {}
    envelope = np.zeros((count, frames), dtype=complex)
    y_trace = np.zeros(frames, dtype=complex)
    drives = np.zeros(frames, dtype=complex)
    formed = np.zeros(frames, dtype=bool)
    dac_words = np.zeros(samples, dtype=np.int64)
    input_offset = INPUT_CLOCK[mode]
    setpoint_offset = SETPOINT_CLOCK[mode]

    for s in range(samples):
        clock = s >> 1

        # BEAM
        if s in beam_stops:
            beam_phasor = None
        if s in beam_starts:
            if relative:
                window = window_frames(beam_starts[s], beam["ref_window"], frames)
                if not window.size or 8 * window[-1] + 7 >= s:
                    raise ValueError("the beam starts before its reference window is complete")
                turn = math.pi + math.radians(beam["phase_deg"])
                beam_phasor = [amp * np.exp(1j * (np.angle(envelope[k, window].mean()) + turn))
                               for k, amp in enumerate(beam["amp"])]
            else:
                beam_phasor = fixed_phasor

        # DRIVE
        if not s & 1:
            if running_list[clock] < 0:
                drive = 0j
            elif clock in drive_queue:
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
                z.append(vsum.ddc_word(8.0 * (t[0] * comb[k][0] + t[1] * comb[k][1] + t[2] * comb[k][2])))
            y, _ = vsum.sum_words(z, shift)
            y_trace[m] = y

            if bank and m in ff_starts:
                if pending is not None:
                    active = pending
                    pending = None
                played.append(active.copy())
                ff_pulse = m
                sums = np.zeros(length + advance + 1, dtype=complex)
                clamp_high = [[False, False] for _ in range(length)]
                clamp_low = [[False, False] for _ in range(length)]
            f = m - ff_pulse if ff_pulse is not None else -1
            value = active[(f - ff_delay) // n] if ff_pulse is not None and ff_delay <= f < play_end else 0j

            input_clock = FRAME * m + input_offset
            j = running_list[input_clock] if input_clock < len(running_list) else -1
            if j >= 0:
                if j != current:
                    integrator = 0j
                    ap.reset()
                    current = j
                amp, phase = ramp.get(ramp_edge(FRAME * m + setpoint_offset), (0, 0))
                if mode == "iq":
                    e = complex(ctrl.polar_to_iq(amp, phase)) - y
                    u, raw, integrator = ctrl.iq_update(e, integrator, kp, ki, out_limit, int_limit, value)
                    if ff_pulse is not None and ff_delay <= f < observe_end:
                        sums[(f - ff_delay) // n] += e
                    if ff_pulse is not None and ff_delay <= f < play_end:
                        entry = (f - ff_delay) // n
                        clamp_high[entry][0] |= raw.real > out_limit
                        clamp_high[entry][1] |= raw.imag > out_limit
                        clamp_low[entry][0] |= raw.real < -out_limit
                        clamp_low[entry][1] |= raw.imag < -out_limit
                else:
                    a_meas, p_meas = ddc.detector_float(y)
                    ua, up = ap.step(amp - float(a_meas), ctrl.wrap_phase(phase - float(p_meas)))
                    u = complex(ctrl.polar_to_iq(ua, up))
                arrival = dac_edge(m, latency)
                if arrival < len(running_list) and running_list[arrival] == j:
                    drive_queue[arrival] = u
                drives[m] = u
                formed[m] = True
            if ff_pulse is not None and f == observe_end - 1 and bank["learn"]:
                pending = ff.learn(active, sums / n, clamp_high, clamp_low, bank)
            if ff_pulse is not None and f == ff.pulse_frames(bank) - 1:
                ff_pulse = None

        # DAC AND PLANT INPUTS
        dac = round(drive.real * tx_cos[s] - drive.imag * tx_sin[s])
        dac = 32767 if dac > 32767 else (-32768 if dac < -32768 else dac)
        dac_words[s] = dac
        for k in range(count):
            x = splits[k] * dac + ((beam_phasor[k] / mix[s]).real if beam_phasor else 0.0)
            x_in[k] = [x_in[k][1], x]

    return {
        "envelope": envelope,
        "sum_envelope": envelope.sum(axis=0),
        "y": y_trace,
        "drive": drives,
        "formed": formed,
        "dac": dac_words,
        "pulses": pulses,
        "running": running[:clocks],
        "played": played,
    }


# STATISTICS

def window_frames(s0, window, frames):
    """Frames whose field sample (clock 4m + 3) lies in a window of clocks counted from S0."""
    start, end = s0 + window[0], s0 + window[1]
    first = -(-(start - 3) // FRAME)
    return np.array([m for m in range(first, frames) if FRAME * m + 3 < end], dtype=int)


def field_frame(clock):
    """Frame whose field sample is the last at or before clock."""
    return (clock - 3) // FRAME


def pulse_stats(result, group):
    """Flat-top error of every pulse against the mean field of its own reference window."""
    env = result["sum_envelope"]
    frames = env.shape[0]
    rows = []
    for s0, end in result["pulses"]:
        reference = env[window_frames(s0, group["ref_window"], frames)].mean()
        window = env[window_frames(s0, group["error_window"], frames)]
        error = np.abs(window - reference)
        rows.append({
            "rms": float(np.sqrt(np.mean(error ** 2))),
            "peak": float(error.max()),
            "peak_amp": float(np.max(np.abs(np.abs(window) - abs(reference)))),
            "peak_phase_deg": float(np.degrees(np.max(np.abs(np.angle(window / reference))))),
            "field": float(abs(reference)),
            "phase": float(np.angle(reference)),
            "end_field": float(abs(env[field_frame(end)])),
            "decay_field": float(abs(env[field_frame(end + group["decay_clocks"])])),
        })
    return rows


def _run_loop(job):
    path, mode, latency = job
    spec = load_spec(path)
    case = loop_case(spec, mode)
    case["beam_on"] = [True] * len(case["triggers"])
    result = simulate(case, latency, seed=7)
    return pulse_stats(result, spec["loop"])


def nominal_traces(path=CASES):
    """Field of the closed-loop pulses of both modes at the latencies of the specification, for the record."""
    spec = load_spec(path)
    traces = {}
    for mode in ("iq", "ap"):
        case = loop_case(spec, mode)
        case["beam_on"] = [True] * len(case["triggers"])
        env = simulate(case, LATENCY[mode], seed=7)["sum_envelope"]
        traces[mode] = np.column_stack([FRAME * np.arange(len(env)) + 3, np.abs(env), np.angle(env, deg=True)])
    return traces


# FEEDFORWARD ON PULSES

def ff_case(spec, learn=True, beam=True):
    group = spec["ff"]
    loop_group = dict(spec["loop"], pulses=group["pulses"])
    edges, triggers = loop_triggers(loop_group)
    case = channel_case(spec, "iq", table_of(loop_group["table"]), loop_group["delay"], triggers)
    bank = dict(group["bank"], learn=int(learn))
    rotation = np.exp(-2j * np.pi * loop.loop_phase_turns(case["carrier_turns"]))
    gain = bank["gain"] * rotation * ff.GAIN_ONE
    bank["gain"] = complex(round(gain.real), round(gain.imag))
    case.update(ff=bank, edges=edges, clocks=triggers[-1] + FRAME * loop_group["period"],
                beam_on=[beam] * len(triggers))
    case["beam"] = relative_beam(spec, group["beam"], group["ref_window"])
    return case


def ff_window(spec):
    return dict(spec["loop"], ref_window=spec["ff"]["ref_window"], error_window=spec["ff"]["error_window"])


# PULSED GROUP

def group_case(spec):
    """A group of the vector-sum cases on one amplifier, its leader in pulsed operation."""
    vs_spec = vsum.load_spec()
    name = spec["group"]["name"]
    base = vsum.group_case(vs_spec, name)
    loop_group = dict(spec["loop"], pulses=spec["group"]["pulses"])
    edges, triggers = loop_triggers(loop_group)
    # The integrator of the pulsed cases, on the group's calibrated gain
    ki = base["kp"] * 2 * np.pi * spec["common"]["iq"]["int_corner_hz"] / ddc.FS_DEC
    flat = dict(loop_group["table"][1], amp=base["sp_amp"], phase=base["sp_phase"])
    fill = dict(loop_group["table"][0], amp=base["sp_amp"], phase=base["sp_phase"],
                amp_step=-(-base["sp_amp"] // loop_group["table"][0]["duration"]))
    case = {
        "mode": "iq",
        "carrier_turns": base["carrier_turns"],
        "half_bw_hz": base["half_bw_hz"],
        "adc_noise_lsb": base["adc_noise_lsb"],
        "members": base["members"],
        "shift": base["shift"],
        "int_limit": base["int_limit"],
        "out_limit": base["out_limit"],
        "kp": complex(*base["kp_words"]),
        "ki": complex(round(ki.real * 65536), round(ki.imag * 65536)),
        "ap_kp": [0, 0],
        "ap_ki": [0, 0],
        "table": table_of([fill, flat]),
        "delay": loop_group["delay"],
        "triggers": triggers,
        "edges": edges,
        "clocks": triggers[-1] + FRAME * loop_group["period"],
        "beam_on": [True] * len(triggers),
        "beam": dict(relative_beam(spec, loop_group["beam"], loop_group["ref_window"]),
                     amp=list(vs_spec["groups"][name]["beam_amp"])),
    }
    return case


# BENCH CONSTANTS

def _ints(values):
    return "'{" + ", ".join(str(int(v)) for v in values) + "}"


def _reals(values, digits=3):
    return "'{" + ", ".join(f"{v:.{digits}f}" for v in values) + "}"


def _nest(rows):
    return "'{" + ", ".join(rows) + "}"


def table_lines(prefix, table):
    """A table as the bench writes it, one array per field."""
    fields = ("amp", "phase", "amp_step", "phase_step", "duration", "collapse", "tuner", "last")
    lines = [f"localparam int {prefix}_SEGMENTS = {len(table)};"]
    for name in fields:
        lines.append(f"localparam int {prefix}_{name.upper()} [{len(table)}] = "
                     f"{_ints(getattr(segment, name) for segment in table)};")
    return lines


def padded_rows(rows, width):
    return list(rows) + [(0, 0)] * (width - len(rows))


def open_loop_lines(prefix, tables, delay, modes=("iq", "ap")):
    """Expected setpoints at the DAC of each table in the given modes, padded to one width."""
    lines = []
    results = {mode: [open_loop_frames(mode, table, delay) for table in tables] for mode in modes}
    width = max(len(rows) for mode in results for _, _, rows in results[mode])
    count = len(tables)
    for mode, runs in results.items():
        tag = mode.upper()
        lines += [
            f"localparam int {prefix}_FIRST_{tag} [{count}] = {_ints(first for first, _, _ in runs)};",
            f"localparam int {prefix}_END [{count}] = {_ints(end for _, end, _ in runs)};" if mode == "iq" else "",
            f"localparam int {prefix}_FRAMES_{tag} [{count}] = {_ints(len(rows) for _, _, rows in runs)};",
            f"localparam int {prefix}_SP_AMP_{tag} [{count}][{width}] = "
            + _nest(_ints(a for a, _ in padded_rows(rows, width)) for _, _, rows in runs) + ";",
            f"localparam int {prefix}_SP_PHASE_{tag} [{count}][{width}] = "
            + _nest(_ints(p for _, p in padded_rows(rows, width)) for _, _, rows in runs) + ";",
        ]
    return [line for line in lines if line]


def top_lines(path=CASES):
    """Bench constants of the pulsed-operation tests, results for the record and a summary line."""
    spec = load_spec(path)
    plant = spec["plant"]
    carrier = carrier_of(plant)
    words = loop_words(spec, carrier)
    lines = [
        f"localparam int PULSE_INPUT_TO_ACCEPT = {INPUT_ACCEPT};",
        f"localparam real PULSE_DETUNE_HZ = {spec['common']['detune_hz']:.3f};",
        f"localparam int PULSE_KP_RE = {int(words['kp'].real)};",
        f"localparam int PULSE_KP_IM = {int(words['kp'].imag)};",
        f"localparam int PULSE_KI_RE = {int(words['ki'].real)};",
        f"localparam int PULSE_KI_IM = {int(words['ki'].imag)};",
        f"localparam int PULSE_AP_KP_AMP = {words['ap_kp'][0]};",
        f"localparam int PULSE_AP_KP_PHASE = {words['ap_kp'][1]};",
        f"localparam int PULSE_AP_KI = {words['ap_ki'][0]};",
        f"localparam int PULSE_AP_LIMIT = {words['ap_limit']};",
    ]
    results = {}

    # Trigger to segment 0 and to the DAC, by frame phase of the edge
    timing = spec["timing"]
    table = table_of(timing["table"])
    rows = [timing_row(4 * 1000 + p, 0, table) for p in range(4)]
    lines += [
        f"localparam int PULSE_TIMING_S0 [4] = {_ints(r['s0'] for r in rows)};",
        f"localparam int PULSE_TIMING_DAC_IQ [4] = {_ints(r['iq'] for r in rows)};",
        f"localparam int PULSE_TIMING_DAC_AP [4] = {_ints(r['ap'] for r in rows)};",
        f"localparam longint PULSE_TIMING_FIRST_EDGE = {timing['first_edge']};",
        f"localparam int PULSE_TIMING_LONG_DELAY = {timing['long_delay']};",
    ]
    lines += table_lines("PULSE_TIMING_TABLE", table)
    lines += open_loop_lines("PULSE_TIMING_OPEN", [table], 0)
    results["timing"] = rows

    # Feedback latency inside a pulse
    lat = spec["latency"]
    lines += [f"localparam int PULSE_LAT_DELAY = {lat['delay']};",
              f"localparam int PULSE_LAT_STEP_FRAME = {lat['step_frame']};"]
    lines += table_lines("PULSE_LAT_TABLE", table_of(lat["table"]))

    # Open-loop setpoint sequences, the last table random
    open_spec = spec["open_loop"]
    tables = [table_of(rows) for rows in open_spec["tables"]] + [random_table(spec["open_random"])]
    lines.append(f"localparam int PULSE_OPEN_DELAY = {open_spec['delay']};")
    for k, table in enumerate(tables):
        lines += table_lines(f"PULSE_OPEN_TABLE{k}", table)
    lines += open_loop_lines("PULSE_OPEN", tables, open_spec["delay"])

    # Shortest period
    period = spec["period"]
    table = table_of(period["table"])
    lines += [f"localparam int PULSE_PERIOD_DELAY = {period['delay']};",
              f"localparam int PULSE_PERIOD_PULSES = {period['pulses']};",
              f"localparam longint PULSE_PERIOD_FIRST_EDGE = {period['first_edge']};",
              f"localparam int PULSE_PERIOD_FRAMES = {shortest_period(period['delay'], table)};"]
    lines += table_lines("PULSE_PERIOD_TABLE", table)
    lines += open_loop_lines("PULSE_PERIOD_OPEN", [table], period["delay"], ("iq",))

    # Swaps during running pulses
    swap = spec["swap"]
    tables = [table_of(rows) for rows in swap["tables"]]
    width = max(len(t) for t in tables)
    lines += [f"localparam int PULSE_SWAP_DELAY = {swap['delay']};",
              f"localparam longint PULSE_SWAP_FIRST_EDGE = {swap['first_edge']};",
              f"localparam int PULSE_SWAP_TABLES = {len(tables)};",
              f"localparam int PULSE_SWAP_PERIOD [{len(tables)}] = "
              f"{_ints(shortest_period(swap['delay'], t) for t in tables)};"]
    for name in ("amp", "phase", "amp_step", "phase_step", "duration", "last"):
        lines.append(f"localparam int PULSE_SWAP_{name.upper()} [{len(tables)}][{width}] = "
                     + _nest(_ints([getattr(s, name) for s in t] + [0] * (width - len(t))) for t in tables) + ";")
    lines.append(f"localparam int PULSE_SWAP_COUNT [{len(tables)}] = {_ints(len(t) for t in tables)};")
    lines += open_loop_lines("PULSE_SWAP_OPEN", tables, swap["delay"], ("iq",))

    # Mode changes, a dropout and a reset in a pulse of the loop table
    mode = spec["mode"]
    lines += [f"localparam int PULSE_MODE_OFF_FRAME = {mode['off_frame']};",
              f"localparam int PULSE_MODE_DROPOUT_FRAME = {mode['dropout_frame']};",
              f"localparam int PULSE_MODE_RESET_FRAME = {mode['reset_frame']};"]

    # Closed loop over whole pulses, a row for every latency of the range
    group = spec["loop"]
    loop_table = table_of(group["table"])
    edges, triggers = loop_triggers(group)
    jobs = []
    for mode in ("iq", "ap"):
        low, high = spec["common"]["latencies"][mode]
        jobs += [(str(path), mode, latency) for latency in range(low, high + 1)]
    with Pool(min(len(jobs), os.cpu_count() or 1)) as pool:
        loop_runs = pool.map(_run_loop, jobs)
    lines += [
        f"localparam int PULSE_LOOP_DELAY = {group['delay']};",
        f"localparam int PULSE_LOOP_PULSES = {group['pulses']};",
        f"localparam longint PULSE_LOOP_EDGES [{len(edges)}] = {_ints(edges)};",
        f"localparam int PULSE_LOOP_END_CLOCK = {triggers[-1] + FRAME * group['period']};",
        f"localparam real PULSE_LOOP_BEAM_AMP = {group['beam']['amp']:.3f};",
        f"localparam real PULSE_BEAM_PHASE_DEG = {spec['common']['beam_phase_deg']:.3f};",
        f"localparam int PULSE_LOOP_BEAM_OFFSET = {group['beam']['offset']};",
        f"localparam int PULSE_LOOP_BEAM_WIDTH = {group['beam']['width']};",
        f"localparam int PULSE_LOOP_REF_START = {group['ref_window'][0]};",
        f"localparam int PULSE_LOOP_REF_END = {group['ref_window'][1]};",
        f"localparam int PULSE_LOOP_ERR_START = {group['error_window'][0]};",
        f"localparam int PULSE_LOOP_ERR_END = {group['error_window'][1]};",
        f"localparam int PULSE_LOOP_DECAY_CLOCKS = {group['decay_clocks']};",
        f"localparam int PULSE_LOOP_FRAMES = {frames_of(loop_table)};",
    ]
    lines += table_lines("PULSE_LOOP_TABLE", loop_table)
    summary = []
    position = 0
    results["loop"] = {}
    for mode in ("iq", "ap"):
        tag = mode.upper()
        low, high = spec["common"]["latencies"][mode]
        latencies = list(range(low, high + 1))
        runs = loop_runs[position:position + len(latencies)]
        position += len(latencies)
        pulses = group["pulses"]
        nominal = runs[latencies.index(LATENCY[mode])]
        lines += [
            f"localparam int PULSE_LOOP_TABLE_FIRST_{tag} = {low};",
            f"localparam int PULSE_LOOP_TABLE_LAST_{tag} = {high};",
            f"localparam real PULSE_LOOP_RMS_{tag} [{len(latencies)}][{pulses}] = "
            + _nest(_reals(r["rms"] for r in run) for run in runs) + ";",
            f"localparam real PULSE_LOOP_PEAK_{tag} [{len(latencies)}][{pulses}] = "
            + _nest(_reals(r["peak"] for r in run) for run in runs) + ";",
            f"localparam real PULSE_LOOP_FIELD_{tag} [{len(latencies)}][{pulses}] = "
            + _nest(_reals(r["field"] for r in run) for run in runs) + ";",
            f"localparam real PULSE_LOOP_DECAY_{tag} [{len(latencies)}][{pulses}] = "
            + _nest(_reals(r["decay_field"] / r["end_field"] for r in run) for run in runs) + ";",
        ]
        results["loop"][mode] = {"latencies": latencies, "runs": runs}
        summary.append(f"{mode} flat top field {nominal[0]['field']:.0f}, rms {nominal[0]['rms']:.1f}"
                       f" peak {nominal[0]['peak']:.1f} at {LATENCY[mode]} clocks")

    return lines, results, "pulse: " + "; ".join(summary)
