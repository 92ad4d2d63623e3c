import numpy as np

from . import ddc

HALF_TURN = 1 << 17
FULL_TURN = 1 << 18
FRAME_CLOCKS = 4
SAMPLES_PER_CLOCK = 2
# 0.02 degree, the detector's accuracy against the floating-point model, in phase LSB
DETECTOR_TOLERANCE = 0.02 * FULL_TURN / 360.0


# ERRORS AND DECISIONS

def wrap_error(value):
    return ((int(value) + HALF_TURN) % FULL_TURN) - HALF_TURN


def window_average(errors, avg_log2):
    # The shift of a negative sum rounds towards minus infinity.
    assert len(errors) == 1 << avg_log2
    return sum(errors) >> avg_log2


def decision(average, deadband):
    if average > deadband:
        return 1
    if average < -deadband:
        return -1
    return 0


def window_decisions(errors, avg_log2, deadband):
    size = 1 << avg_log2
    return [decision(window_average(errors[i:i + size], avg_log2), deadband)
            for i in range(0, len(errors) - size + 1, size)]


def steady_decision(pattern, avg_log2, deadband, windows=4):
    """Decision of every window over a periodic frame error pattern, at each alignment.

    Returns the one decision they share, or None when a window start changes it.
    """
    frames = (windows << avg_log2) + len(pattern)
    seen = set()
    for start in range(len(pattern)):
        errors = [pattern[(start + i) % len(pattern)] for i in range(frames)]
        seen.update(window_decisions(errors, avg_log2, deadband))
    return seen.pop() if len(seen) == 1 else None


# DETECTED PHASES OF HELD INPUTS

def held_input_phases(words, taps, frames=24):
    """Detector phase of every frame for a zero channel phase and a repeating ADC pattern.

    words holds one ADC word per clock and repeats. taps are three integer (re, im) pairs.
    Returns the float phases, in LSB, of the frames whose CIC and taps see only the pattern.
    """
    clocks = frames * FRAME_CLOCKS
    samples = np.repeat([words[k % len(words)] for k in range(clocks)], SAMPLES_PER_CLOCK)
    z = ddc.ddc_float(samples, np.zeros(len(samples)), taps)
    z = z[~np.isnan(z)]
    z = z[4:]
    limit = (1 << 17) - 1
    assert np.all(np.abs(z.real) < limit) and np.all(np.abs(z.imag) < limit), "DDC output saturates"
    _, phase = ddc.detector_float(z)
    return phase


def phase_pattern(phases, period):
    """The repeating values of a phase sequence, checked to repeat exactly with the period."""
    values = np.asarray(phases[:period])
    for start in range(period, len(phases) - period + 1, period):
        if np.max(np.abs(np.asarray(phases[start:start + period]) - values)) > 1e-6:
            raise ValueError("detected phase does not repeat with period %d" % period)
    return [float(v) for v in values]


# STEP PULSES

def channel_steps(cases, width, interval, decision_latency, stop_latency):
    """Pulse rises and direction changes of one channel over a run of cases.

    Each case is a dict with the clock its enable lands (enable), the clock its
    disable lands (disable), avg_log2 and its decision (+1, -1 or 0). The
    decision holds from the end of the first window plus decision_latency
    until the disable plus stop_latency. Returns per case the list of
    (clock, direction) rises and the direction at its end.
    """
    width = max(width, 1)
    interval = interval if interval > width else width + 1
    direction = 0  # low after reset, and counts as the set direction
    last_event = None
    results = []
    for case in cases:
        rises = []
        start = case["enable"] + (FRAME_CLOCKS << case["avg_log2"]) + decision_latency
        stop = case["disable"] + stop_latency
        want = 1 if case["decision"] > 0 else 0
        if case["decision"] != 0:
            clock = start if last_event is None else max(start, last_event + interval)
            if want != direction:
                if clock < stop:
                    direction = want
                    last_event = clock
                clock += interval
            while clock < stop:
                rises.append((clock, direction))
                last_event = clock
                clock += interval
        results.append({"rises": rises, "direction": direction})
    return results


def expected_steps(cases, width, interval, latencies, stop_latencies):
    """Steps of each case, the same for every latency in the ranges, or an error."""
    runs = [channel_steps(cases, width, interval, lat, stop)
            for lat in latencies for stop in stop_latencies]
    out = []
    for index in range(len(cases)):
        counts = {sum(1 if d else -1 for _, d in run[index]["rises"]) for run in runs}
        directions = {run[index]["direction"] for run in runs}
        if len(counts) != 1 or len(directions) != 1:
            raise ValueError("case %d: steps %s or direction %s depend on the latency"
                             % (index, sorted(counts), sorted(directions)))
        first = [run[index]["rises"][0][0] for run in runs if run[index]["rises"]]
        out.append({"steps": counts.pop(), "direction": directions.pop(),
                    "first_low": min(first) if first else -1, "first_high": max(first) if first else -1})
    return out


# TOP-LEVEL CASES
# Every channel runs its cases one after another on a common schedule: the
# enable of case j lands at FIRST_ENABLE + j CASE_CLOCKS and its disable a
# span later, taken from SPANS. The decision may come up to DECISION_LATENCY clocks after the
# window's last frame and a disable may stop pulses from STOP_LATENCY clocks
# around its landing, and the expected steps must not depend on either.
FIRST_ENABLE = 16000
CASE_CLOCKS = 1600
SPANS = range(1104, 1313, 16)  # multiples of the slot
DECISION_LATENCIES = range(0, 45)
STOP_LATENCIES = range(-4, 9)
ROUND_TRIES = 20
ROUND_TAP_STEP = 7
HALF = HALF_TURN

# Held errors at the deadband: cavity and forward tap angles (degrees), then
# per case a deadband and an error, both in phase LSB
EDGE_CHANNELS = [
    {"cav_deg": 40.0, "fwd_deg": 35.0, "avg_log2": 2, "width": 4, "interval": 150,
     "cases": [(1000, 1000), (1000, 1001), (1000, 999), (1000, -1000), (1000, -1001), (1000, -999)]},
    {"cav_deg": 178.0, "fwd_deg": -177.0, "avg_log2": 0, "width": 1, "interval": 170,
     "cases": [(3, -4), (3, -3), (3, 4), (3, -2), (3, 3), (3, 2)]},
    {"cav_deg": 10.0, "fwd_deg": 100.0, "avg_log2": 4, "width": 7, "interval": 130,
     "cases": [(40000, 39999), (40000, -40001), (40000, -40000), (40000, 40001), (40000, -39999), (40000, 40000)]},
    {"cav_deg": -60.0, "fwd_deg": -55.0, "avg_log2": 1, "width": 2, "interval": 190,
     "cases": [(0, 0), (0, 1), (0, -1), (1, 1), (1, -2), (1, -1)]},
    {"cav_deg": 120.0, "fwd_deg": -100.0, "avg_log2": 3, "width": 3, "interval": 160,
     "cases": [(HALF - 1, -HALF), (HALF - 1, HALF - 1), (HALF - 2, HALF - 1), (HALF - 1, 1 - HALF),
               (HALF - 2, 1 - HALF), ((1 << 18) - 1, -HALF)]},
    {"cav_deg": 0.0, "fwd_deg": 0.0, "avg_log2": 6, "width": 5, "interval": 140,
     "cases": [(700, -701), (700, -700), (700, 701), (700, 700), (700, 699), (700, -699)]},
]
EDGE_CAV_WORD = 6000
EDGE_FWD_WORD = 4000

# Alternating cavity frames: the ADC word is word_a for four clocks and word_b
# for four, so the detected cavity phase takes two values frame by frame. Each
# case gives a deadband and the error sum of two frames. The second cavity tap
# is imaginary and moves by ROUND_TAP_STEP a try until both parities of that
# sum are found.
ROUND_CHANNELS = [
    {"word_a": 7000, "word_b": 3000, "tap1_im": 640, "fwd_deg": 20.0, "avg_log2": 1, "width": 4, "interval": 150,
     "cases": [(1000, -2001), (1000, -2000), (1000, 2001), (1000, 2003), (1000, -1999), (1000, -2003)]},
    {"word_a": 2500, "word_b": 6500, "tap1_im": -900, "fwd_deg": -70.0, "avg_log2": 3, "width": 2, "interval": 170,
     "cases": [(25, 51), (25, -51), (25, 53), (25, -50), (25, 50), (25, -49)]},
    {"word_a": 5000, "word_b": 8000, "tap1_im": 1500, "fwd_deg": 160.0, "avg_log2": 5, "width": 6, "interval": 130,
     "cases": [(1000, -2000), (1000, -2001), (1000, 2002), (1000, 2001), (1000, -2003), (1000, 2003)]},
    {"word_a": 6000, "word_b": 2000, "tap1_im": 400, "fwd_deg": 90.0, "avg_log2": 1, "width": 1, "interval": 190,
     "cases": [(0, -1), (0, 1), (0, 0), (0, 2), (1, -3), (1, 3)]},
    {"word_a": 4000, "word_b": 7500, "tap1_im": -300, "fwd_deg": -150.0, "avg_log2": 2, "width": 3, "interval": 160,
     "cases": [(3000, -6001), (3000, 6001), (3000, 6003), (3000, -6000), (3000, -6003), (3000, 6000)]},
    {"word_a": 3500, "word_b": 5500, "tap1_im": 1100, "fwd_deg": 45.0, "avg_log2": 6, "width": 5, "interval": 140,
     "cases": [(1, -3), (1, 3), (1, -4), (1, 4), (1, 5), (1, -5)]},
]


def tap_words(degrees):
    angle = np.radians(degrees)
    return (int(np.floor(65536.0 * np.cos(angle) + 0.5)), int(np.floor(65536.0 * np.sin(angle) + 0.5)))


def plan_steps(channel, decisions):
    """Expected steps of each case, with a span for each that no latency in the ranges changes."""
    cases = []
    for index, d in enumerate(decisions):
        enable = FIRST_ENABLE + index * CASE_CLOCKS
        for span in SPANS:
            trial = cases + [{"enable": enable, "disable": enable + span, "avg_log2": channel["avg_log2"],
                              "decision": d, "span": span}]
            try:
                expected_steps(trial, channel["width"], channel["interval"], DECISION_LATENCIES, STOP_LATENCIES)
            except ValueError:
                continue
            cases = trial
            break
        else:
            raise ValueError("no span of %s makes case %d independent of the latency" % (list(SPANS), index))
    steps = expected_steps(cases, channel["width"], channel["interval"], DECISION_LATENCIES, STOP_LATENCIES)
    for step, case in zip(steps, cases):
        step["span"] = case["span"]
    return steps


def edge_plan():
    plan = []
    for channel in EDGE_CHANNELS:
        cav = phase_pattern(held_input_phases([EDGE_CAV_WORD], [tap_words(channel["cav_deg"]), (0, 0), (0, 0)]), 1)
        fwd = phase_pattern(held_input_phases([EDGE_FWD_WORD], [tap_words(channel["fwd_deg"]), (0, 0), (0, 0)]), 1)
        decisions = []
        for deadband, error in channel["cases"]:
            assert wrap_error(error) == error
            decisions.append(steady_decision([error], channel["avg_log2"], deadband))
        plan.append({"channel": channel, "cav": cav[0], "fwd": fwd[0], "decisions": decisions,
                     "steps": plan_steps(channel, decisions)})
    return plan


def round_plan():
    plan = []
    for channel in ROUND_CHANNELS:
        words = [channel["word_a"]] * 4 + [channel["word_b"]] * 4
        tries = []
        for step in range(ROUND_TRIES):
            taps = [(65536, 0), (0, channel["tap1_im"] + ROUND_TAP_STEP * step), (0, 0)]
            tries.append(phase_pattern(held_input_phases(words, taps), 2))
        fwd = phase_pattern(held_input_phases([EDGE_FWD_WORD], [tap_words(channel["fwd_deg"]), (0, 0), (0, 0)]), 1)
        # The detector may put each phase up to its tolerance off the model, so
        # the decision must hold for every split of the sum those allow.
        spread = 2 * int(np.ceil(DETECTOR_TOLERANCE)) + 1
        decisions = []
        for deadband, total in channel["cases"]:
            found = set()
            for cav_a, cav_b in tries:
                model_split = int(round(cav_a - cav_b))
                for split in range(model_split - spread, model_split + spread + 1):
                    if (total + split) % 2:
                        continue
                    pattern = [(total + split) // 2, (total - split) // 2]
                    found.add(steady_decision(pattern, channel["avg_log2"], deadband))
            if len(found) != 1 or None in found:
                raise ValueError("rounding case %s: decisions %s" % ((deadband, total), found))
            decisions.append(found.pop())
        plan.append({"channel": channel, "tries": tries, "fwd": fwd[0], "decisions": decisions,
                     "steps": plan_steps(channel, decisions)})
    return plan


def _array(values, kind="int"):
    if kind == "real":
        return "'{" + ", ".join("%.4f" % v for v in values) + "}"
    return "'{" + ", ".join(str(int(v)) for v in values) + "}"


def _grid(rows, kind="int"):
    return "'{" + ", ".join(_array(row, kind) for row in rows) + "}"


def _case_lines(prefix, plan):
    cases = len(plan[0]["decisions"])
    channels = len(plan)
    return [
        f"localparam int {prefix}_AVG_LOG2 [{channels}] = {_array([p['channel']['avg_log2'] for p in plan])};",
        f"localparam int {prefix}_WIDTH [{channels}] = {_array([p['channel']['width'] for p in plan])};",
        f"localparam int {prefix}_INTERVAL [{channels}] = {_array([p['channel']['interval'] for p in plan])};",
        f"localparam int {prefix}_DEADBAND [{channels}][{cases}] = "
        + _grid([[c[0] for c in p["channel"]["cases"]] for p in plan]) + ";",
        f"localparam int {prefix}_TARGET [{channels}][{cases}] = "
        + _grid([[c[1] for c in p["channel"]["cases"]] for p in plan]) + ";",
        f"localparam int {prefix}_DECISION [{channels}][{cases}] = " + _grid([p["decisions"] for p in plan]) + ";",
        f"localparam int {prefix}_STEPS [{channels}][{cases}] = "
        + _grid([[s["steps"] for s in p["steps"]] for p in plan]) + ";",
        f"localparam int {prefix}_END_DIR [{channels}][{cases}] = "
        + _grid([[s["direction"] for s in p["steps"]] for p in plan]) + ";",
        f"localparam int {prefix}_SPAN [{channels}][{cases}] = "
        + _grid([[s["span"] for s in p["steps"]] for p in plan]) + ";",
        f"localparam int {prefix}_FIRST_LOW [{channels}][{cases}] = "
        + _grid([[s["first_low"] for s in p["steps"]] for p in plan]) + ";",
        f"localparam int {prefix}_FIRST_HIGH [{channels}][{cases}] = "
        + _grid([[s["first_high"] for s in p["steps"]] for p in plan]) + ";",
    ]


def top_lines():
    """Bench constants of the deadband and rounding tests, and a summary line."""
    edge = edge_plan()
    rounding = round_plan()
    lines = [
        f"localparam int TUNER_CASES = {len(EDGE_CHANNELS[0]['cases'])};",
        f"localparam int TUNER_CASE_FIRST = {FIRST_ENABLE};",
        f"localparam int TUNER_CASE_CLOCKS = {CASE_CLOCKS};",
        f"localparam real TUNER_PHASE_TOLERANCE = {DETECTOR_TOLERANCE:.4f};",
        f"localparam int EDGE_CAV_WORD = {EDGE_CAV_WORD};",
        f"localparam int EDGE_FWD_WORD = {EDGE_FWD_WORD};",
        f"localparam int EDGE_CAV_TAP [6][2] = {_grid([tap_words(p['channel']['cav_deg']) for p in edge])};",
        f"localparam int EDGE_FWD_TAP [6][2] = {_grid([tap_words(p['channel']['fwd_deg']) for p in edge])};",
        f"localparam real EDGE_CAV_MODEL [6] = {_array([p['cav'] for p in edge], 'real')};",
        f"localparam real EDGE_FWD_MODEL [6] = {_array([p['fwd'] for p in edge], 'real')};",
    ]
    lines += _case_lines("EDGE", edge)
    lines += [
        f"localparam int ROUND_TRIES = {ROUND_TRIES};",
        f"localparam int ROUND_TAP_STEP = {ROUND_TAP_STEP};",
        f"localparam int ROUND_WORD [6][2] = "
        + _grid([(p['channel']['word_a'], p['channel']['word_b']) for p in rounding]) + ";",
        f"localparam int ROUND_TAP1_IM [6] = {_array([p['channel']['tap1_im'] for p in rounding])};",
        f"localparam int ROUND_FWD_TAP [6][2] = {_grid([tap_words(p['channel']['fwd_deg']) for p in rounding])};",
        f"localparam real ROUND_CAV_A_MODEL [6][{ROUND_TRIES}] = "
        + _grid([[t[0] for t in p["tries"]] for p in rounding], "real") + ";",
        f"localparam real ROUND_CAV_B_MODEL [6][{ROUND_TRIES}] = "
        + _grid([[t[1] for t in p["tries"]] for p in rounding], "real") + ";",
        f"localparam real ROUND_FWD_MODEL [6] = {_array([p['fwd'] for p in rounding], 'real')};",
    ]
    lines += _case_lines("ROUND", rounding)
    summary = "tuner: %d deadband and %d rounding cases, %d of them stepping" % (
        sum(len(p["decisions"]) for p in edge), sum(len(p["decisions"]) for p in rounding),
        sum(1 for p in edge + rounding for d in p["decisions"] if d))
    return lines, summary
