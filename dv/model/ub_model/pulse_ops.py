import math
import os
from multiprocessing import Pool

import numpy as np

from . import ff, loop, pulse, pulse_seq, vsum

Segment = pulse_seq.Segment

# PULSE TABLE
# Fill, settle, flat top, flagged decay to half the field, unflagged decay to zero.
# Every test of this group plays it, scaled to its own flat-top setpoint.
DELAY = 2
SEGMENT_FRAMES = (48, 32, 90, 16, 40)
FILL_STEP = 2000
DECAY_STEP = 2000
COLLAPSE_FRAMES = 32
COLLAPSE_RATIO = 0.15  # threshold against the flat-top setpoint, as the CW trip tests use
PERIOD_FRAMES = 280

# Windows in clocks from S0: the reference before the beam, then the beam and what follows it
BEAM_OFFSET = 400
BEAM_WIDTH = 96
REF_WINDOW = (240, 384)
ERROR_WINDOW = (BEAM_OFFSET, BEAM_OFFSET + BEAM_WIDTH + 64)
DECAY_CLOCKS = 256

# Feedforward over the settle and the flat top. Its delay D + 2 + f adds entry 0 to
# the drive of segment frame f, and the observation ends inside the flat top.
FF_FIRST_FRAME = 56
FF_BANK = {"enable": 1, "learn": 1, "smooth": 0, "entry_log2": 1, "length": 48, "advance": 6, "gain": 1.0,
           "leak": 0, "limit": 131071, "err_limit": 0, "delay": DELAY + 2 + FF_FIRST_FRAME}
FF_PULSES = 20
FF_FIRST_EDGE = 3200
VS_PULSES = 6
VS_FIRST_EDGE = 1600
# Detector amplitude of the cavity DDC output over the first pulse, from this many
# frames before the frame of S0, as a capture of the pulse holds it
CAPTURE_LEAD = 8
CAPTURE_FRAMES = 256


def pulse_table(amp, phase):
    fill, settle, top, decay, tail = SEGMENT_FRAMES
    return [
        Segment(amp=amp, phase=phase, amp_step=FILL_STEP, duration=fill, collapse=1),
        Segment(amp=amp, phase=phase, duration=settle, collapse=1),
        Segment(amp=amp, phase=phase, duration=top, collapse=1, tuner=1),
        Segment(amp=amp // 2, phase=phase, amp_step=DECAY_STEP, duration=decay, collapse=1),
        Segment(amp=0, phase=phase, amp_step=DECAY_STEP, duration=tail, last=1),
    ]


def windows():
    return {"ref_window": list(REF_WINDOW), "error_window": list(ERROR_WINDOW), "decay_clocks": DECAY_CLOCKS}


def train(first_edge, pulses):
    edges = [first_edge + pulse.FRAME * PERIOD_FRAMES * j for j in range(pulses)]
    return edges, [pulse.input_accept(e) for e in edges]


# CASES

def channel_case(spec, pulses, first_edge, learn=True, beam=True):
    """One channel on the pulsed cases' plant and I/Q gains with the feedforward bank on the flat top."""
    edges, triggers = train(first_edge, pulses)
    table = pulse_table(spec["plant"]["sp_amp"], spec["plant"]["sp_phase"])
    case = pulse.channel_case(spec, "iq", table, DELAY, triggers)
    bank = dict(FF_BANK, learn=int(learn))
    rotation = np.exp(-2j * np.pi * loop.loop_phase_turns(case["carrier_turns"]))
    gain = bank["gain"] * rotation * ff.GAIN_ONE
    bank["gain"] = complex(round(gain.real), round(gain.imag))
    case.update(ff=bank, edges=edges, clocks=triggers[-1] + pulse.FRAME * PERIOD_FRAMES + DECAY_CLOCKS,
                beam_on=[beam] * pulses)
    case["beam"].update(amp=[ff.load_cases()["common"]["beam"]["amp"]], offset=BEAM_OFFSET, width=BEAM_WIDTH)
    return case


def group_case(name, pulses, beam=True):
    """A group of the vector-sum cases on one amplifier, its leader pulsed from the table."""
    vs_spec = vsum.load_spec()
    base = vsum.group_case(vs_spec, name)
    edges, triggers = train(VS_FIRST_EDGE, pulses)
    return {
        "mode": "iq",
        "carrier_turns": base["carrier_turns"],
        "half_bw_hz": base["half_bw_hz"],
        "adc_noise_lsb": base["adc_noise_lsb"],
        "members": base["members"],
        "shift": base["shift"],
        "int_limit": base["int_limit"],
        "out_limit": base["out_limit"],
        "kp": complex(*base["kp_words"]),
        "ki": complex(*base["ki_words"]),
        "ap_kp": [0, 0],
        "ap_ki": [0, 0],
        "table": pulse_table(base["sp_amp"], base["sp_phase"]),
        "delay": DELAY,
        "triggers": triggers,
        "edges": edges,
        "clocks": triggers[-1] + pulse.FRAME * PERIOD_FRAMES + DECAY_CLOCKS,
        "beam_on": [beam] * pulses,
        "beam": {"amp": list(vs_spec["groups"][name]["beam_amp"]), "phase": 0.0, "offset": BEAM_OFFSET,
                 "width": BEAM_WIDTH},
    }


def beam_phase(case):
    """Beam phase against the bench carrier: the flat-top field of the first pulse without beam, turned by
    half a turn and the loop cases' angle."""
    single = dict(case, triggers=case["triggers"][:1], beam_on=[False],
                  clocks=case["triggers"][0] + pulse.FRAME * PERIOD_FRAMES + DECAY_CLOCKS)
    single.pop("ff", None)
    result = pulse.simulate(single, pulse.LATENCY["iq"], seed=3)
    phase = pulse.pulse_stats(result, windows())[0]["phase"]
    return phase + math.pi + math.radians(vsum.load_spec()["loop"]["beam_phase_deg"])


def fill_frames(result, case, threshold):
    """Flagged frames of segment 0 below the collapse threshold, counted as the collapse source
    counts them on the detector output that goes with each flag (clock 4n + 34 for the segment
    playing in clock 4n + 1)."""
    amplitude = pulse.G * np.abs(result["y"])
    counts = []
    for s0, _ in result["pulses"]:
        n0 = (s0 - 1) // pulse.FRAME
        below = 0
        while below < SEGMENT_FRAMES[0] and amplitude[n0 + below] < threshold:
            below += 1
        counts.append(below)
    return counts


def _run(job):
    kind, name, learn, beam, phase = job
    if kind == "ff":
        spec = pulse.load_spec()
        case = channel_case(spec, FF_PULSES, FF_FIRST_EDGE, learn, beam)
        seed = 5
    else:
        case = group_case(name, VS_PULSES, beam)
        seed = 11
    case["beam"]["phase"] = phase
    result = pulse.simulate(case, pulse.LATENCY["iq"], seed=seed)
    stats = pulse.pulse_stats(result, windows())
    threshold = COLLAPSE_RATIO * case["table"][2].amp
    n0 = (result["pulses"][0][0] - 1) // pulse.FRAME
    trace = pulse.G * np.abs(result["y"][n0 - CAPTURE_LEAD:n0 - CAPTURE_LEAD + CAPTURE_FRAMES])
    return {"case": case, "stats": stats, "fill": fill_frames(result, case, threshold) if kind == "ff" else [],
            "trace": trace}


# BENCH CONSTANTS

def _reals(values, digits=3):
    return "'{" + ", ".join(f"{v:.{digits}f}" for v in values) + "}"


def _ints(values):
    return "'{" + ", ".join(str(int(v)) for v in values) + "}"


def _pair(rows):
    return "'{" + ", ".join(rows) + "}"


def top_lines():
    """Bench constants of the pulsed trip, feedforward, tuner, capture and group tests, and a summary line."""
    spec = pulse.load_spec()
    ff_case = channel_case(spec, FF_PULSES, FF_FIRST_EDGE)
    phase_ff = beam_phase(ff_case)
    phase_vs = [beam_phase(group_case(name, 1)) for name in ("a", "b")]
    jobs = [("ff", "", True, True, phase_ff), ("ff", "", True, False, phase_ff), ("ff", "", False, True, phase_ff)]
    jobs += [("vs", name, True, True, phase_vs[k]) for k, name in enumerate(("a", "b"))]
    with Pool(min(len(jobs), os.cpu_count() or 1)) as pool:
        learn, floor, frozen, group_a, group_b = pool.map(_run, jobs)
    case = learn["case"]
    table = case["table"]
    threshold = int(round(COLLAPSE_RATIO * table[2].amp))

    # The flagged fill must leave the threshold well inside the run
    worst_fill = max(learn["fill"] + floor["fill"] + frozen["fill"])
    if worst_fill > COLLAPSE_FRAMES - 8:
        raise SystemExit(f"the fill spends {worst_fill} flagged frames below the collapse threshold, "
                         f"too near the run of {COLLAPSE_FRAMES}")
    if SEGMENT_FRAMES[4] <= COLLAPSE_FRAMES:
        raise SystemExit("the unflagged decay is too short for a run that starts in the flagged decay")

    stats = learn["stats"]
    first, last = stats[0], stats[-1]
    ratios = (last["peak_amp"] / first["peak_amp"], last["peak_phase_deg"] / first["peak_phase_deg"])
    peak_ratio = ff.load_cases()["learn"]["peak_ratio"]
    if max(ratios) > peak_ratio:
        raise SystemExit(f"pulsed learning leaves {ratios[0]:.2f} of the peak amplitude error and "
                         f"{ratios[1]:.2f} of the peak phase error")
    bank = case["ff"]
    fields = ("amp", "phase", "amp_step", "phase_step", "duration", "collapse", "tuner", "last")
    lines = [f"localparam int OPS_SEGMENTS = {len(table)};"]
    lines += [f"localparam int OPS_{name.upper()} [{len(table)}] = {_ints(getattr(s, name) for s in table)};"
              for name in fields]
    lines += [
        f"localparam int OPS_DELAY = {DELAY};",
        f"localparam int OPS_PERIOD_FRAMES = {PERIOD_FRAMES};",
        f"localparam real OPS_DETUNE_HZ = {case['members'][0]['detune_hz']:.3f};",
        f"localparam int OPS_KP_RE = {int(case['kp'].real)};",
        f"localparam int OPS_KP_IM = {int(case['kp'].imag)};",
        f"localparam int OPS_KI_RE = {int(case['ki'].real)};",
        f"localparam int OPS_KI_IM = {int(case['ki'].imag)};",
        f"localparam int OPS_COLLAPSE_THRESHOLD = {threshold};",
        f"localparam int OPS_COLLAPSE_FRAMES = {COLLAPSE_FRAMES};",
        f"localparam int OPS_BEAM_OFFSET = {BEAM_OFFSET};",
        f"localparam int OPS_BEAM_WIDTH = {BEAM_WIDTH};",
        f"localparam int OPS_REF_START = {REF_WINDOW[0]};",
        f"localparam int OPS_REF_END = {REF_WINDOW[1]};",
        f"localparam int OPS_ERR_START = {ERROR_WINDOW[0]};",
        f"localparam int OPS_ERR_END = {ERROR_WINDOW[1]};",
        f"localparam real OPS_FF_BEAM_AMP = {case['beam']['amp'][0]:.3f};",
        f"localparam real OPS_BEAM_PHASE_DEG = {vsum.load_spec()['loop']['beam_phase_deg']:.3f};",
        f"localparam int OPS_FF_PULSES = {FF_PULSES};",
        f"localparam longint OPS_FF_EDGES [{FF_PULSES}] = {_ints(case['edges'])};",
        f"localparam int OPS_FF_DELAY = {bank['delay']};",
        f"localparam int OPS_FF_ENTRY_LOG2 = {bank['entry_log2']};",
        f"localparam int OPS_FF_LENGTH = {bank['length']};",
        f"localparam int OPS_FF_ADVANCE = {bank['advance']};",
        f"localparam int OPS_FF_GAIN_RE = {int(bank['gain'].real)};",
        f"localparam int OPS_FF_GAIN_IM = {int(bank['gain'].imag)};",
        f"localparam int OPS_FF_PULSE_FRAMES = {ff.pulse_frames(bank)};",
        f"localparam longint OPS_FF_END_CLOCK = {case['clocks']};",
        f"localparam real OPS_FF_PEAK_RATIO = {peak_ratio:.3f};",
        f"localparam real OPS_FF_RMS [{FF_PULSES}] = {_reals(s['rms'] for s in stats)};",
        f"localparam real OPS_FF_PEAK_AMP [{FF_PULSES}] = {_reals(s['peak_amp'] for s in stats)};",
        f"localparam real OPS_FF_PEAK_PHASE [{FF_PULSES}] = {_reals((s['peak_phase_deg'] for s in stats), 4)};",
        f"localparam real OPS_FF_FLOOR [{FF_PULSES}] = {_reals(s['rms'] for s in floor['stats'])};",
        f"localparam int OPS_CAPTURE_LEAD = {CAPTURE_LEAD};",
        f"localparam real OPS_CAPTURE_AMP [{CAPTURE_FRAMES}] = {_reals(floor['trace'], 1)};",
    ]

    # Groups
    groups = (group_a, group_b)
    lines += [
        f"localparam int OPS_VS_PULSES = {VS_PULSES};",
        f"localparam longint OPS_VS_EDGES [{VS_PULSES}] = {_ints(group_a['case']['edges'])};",
        f"localparam longint OPS_VS_END_CLOCK = {group_a['case']['clocks']};",
        f"localparam int OPS_VS_AMP [2][{len(table)}] = {_pair(_ints(s.amp for s in g['case']['table']) for g in groups)};",
        f"localparam int OPS_VS_PHASE [2] = {_ints(g['case']['table'][2].phase for g in groups)};",
        f"localparam real OPS_VS_BEAM_AMP [2][3] = {_pair(_reals(g['case']['beam']['amp'], 1) for g in groups)};",
        f"localparam real OPS_VS_RMS [2][{VS_PULSES}] = {_pair(_reals(s['rms'] for s in g['stats']) for g in groups)};",
        f"localparam real OPS_VS_PEAK [2][{VS_PULSES}] = "
        f"{_pair(_reals(s['peak'] for s in g['stats']) for g in groups)};",
    ]

    summary = (f"pulse_ops: the flagged fill is below the collapse threshold for {worst_fill} of {COLLAPSE_FRAMES}"
               f" frames; learning on pulses leaves {ratios[0]:.3f} of the peak amplitude and {ratios[1]:.3f} of the"
               f" peak phase error, rms {first['rms']:.0f} to {last['rms']:.0f} (floor {floor['stats'][-1]['rms']:.0f},"
               f" without learning {frozen['stats'][-1]['rms']:.0f}); flat-top sum of group a rms"
               f" {np.mean([s['rms'] for s in group_a['stats']]):.0f} peak"
               f" {np.mean([s['peak'] for s in group_a['stats']]):.0f}, group b rms"
               f" {np.mean([s['rms'] for s in group_b['stats']]):.0f} peak"
               f" {np.mean([s['peak'] for s in group_b['stats']]):.0f}")
    return lines, summary
