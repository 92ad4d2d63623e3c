import numpy as np

from . import ctrl, ddc

FS = 160e6
TX_LAG_SAMPLES = 18
PLANT_DELAY_SAMPLES = 2  # DAC sample n reaches the resonator input as sample n + 2
DAC_SCALE = ((1 << 17) - 1) / float(1 << 19)


def loop_phase_turns(carrier_turns):
    # Rotation from the drive to the cavity DDC output at resonance
    return -carrier_turns * (TX_LAG_SAMPLES + PLANT_DELAY_SAMPLES)


class Cavity:
    """Resonator at the sample rate, one complex pole of a real second-order section.

    The pickup is 2 (1 - r) Re(s), which gives unity gain at resonance, and the
    envelope is the same quantity taken against the bench carrier.
    """

    def __init__(self, carrier_turns, half_bw_hz, detune_hz=0.0):
        self.carrier_turns = carrier_turns
        self.radius = np.exp(-2 * np.pi * half_bw_hz / FS)
        self.state = 0j
        self.set_detune(detune_hz)

    def set_detune(self, detune_hz):
        self.detune_hz = detune_hz
        angle = 2 * np.pi * (self.carrier_turns + detune_hz / FS)
        self.pole = self.radius * np.exp(1j * angle)

    def step(self, x):
        self.state = self.pole * self.state + x
        return 2.0 * (1.0 - self.radius) * self.state.real

    def envelope(self, n):
        return 2.0 * (1.0 - self.radius) * self.state * np.exp(-2j * np.pi * self.carrier_turns * n)


def adc_quantize(value, noise):
    return int(np.clip(np.round(value + noise), -32768, 32767))


def dac_sample(u, theta_turns):
    value = (u.real * np.cos(2 * np.pi * theta_turns) - u.imag * np.sin(2 * np.pi * theta_turns))
    value = np.round(value * DAC_SCALE)
    return int(np.clip(value, -32768, 32767))


def simulate(case, latency_iq, latency_ap, seed=1):
    """Closed loop of one channel, clock by clock, in floating point.

    Returns per-frame traces and the error statistics the testbench checks.
    """
    rng = np.random.default_rng(seed)
    carrier = case["carrier_turns"]
    cavity = Cavity(carrier, case["half_bw_hz"], case.get("detune_hz", 0.0))
    taps = [complex(t) for t in case.get("taps", [1.0, 0.0, 0.0])]
    noise_lsb = case.get("adc_noise_lsb", 0.0)
    clocks = case["clocks"]
    start = case["loop_start_clock"]
    switch = case.get("switch_clock", start if case["mode"] == "ap" else clocks)

    kp = complex(*case["kp"]) / 1024.0
    ki = complex(*case["ki"]) / 65536.0
    iq = ctrl.IqController(kp, ki, case["int_limit"], case["out_limit"])
    ap = ctrl.ApController(case["ap_kp"][0] / 1024.0, case["ap_kp"][1] / 1024.0,
                           case["ap_ki"][0] / 65536.0, case["ap_ki"][1] / 65536.0,
                           case["int_limit"], case["out_limit"])
    ramp = ctrl.Ramp(case["ramp_amp_step"], case["ramp_phase_step"])
    ramp.target(case["sp_amp"], case["sp_phase"])

    h = ddc.cic_impulse()
    samples = 2 * clocks
    mixed = np.zeros(samples, dtype=complex)
    comb = [0j, 0j, 0j]
    drive_queue = {}
    drive = 0j
    x_delay = [0.0] * PLANT_DELAY_SAMPLES
    beam_amp = 0.0
    beam_phase = 0.0
    reference = None
    ap_running = False
    envelope = []
    measured = []
    drives = []

    ref_start, ref_end = case["ref_window"]
    events = sorted(case.get("events", []), key=lambda e: e["clock"])

    for n in range(samples):
        clock = n // 2

        # EVENTS
        if n % 2 == 0:
            while events and events[0]["clock"] == clock:
                event = events.pop(0)
                if event["kind"] == "detune":
                    cavity.set_detune(event["hz"])
                elif event["kind"] == "setpoint":
                    ramp.target(event["amp"], event["phase"])
                elif event["kind"] == "beam":
                    beam_amp = event["amp"]
                    beam_phase = np.angle(reference) + np.pi + np.radians(event["phase_deg"])
            if clock in drive_queue:
                drive = drive_queue.pop(clock)

        # PICKUP AND ADC
        pickup = cavity.step(x_delay[0])
        adc = adc_quantize(pickup, rng.normal(0.0, noise_lsb) if noise_lsb else 0.0)
        mixed[n] = adc * np.exp(-2j * np.pi * carrier * n)

        # FRAME
        if n % 8 == 7:
            frame = n // 8
            env = cavity.envelope(n)
            envelope.append(env)
            if n >= 21:
                c = np.dot(h, mixed[n - np.arange(22)])
            else:
                c = 0j
            comb = [c, comb[0], comb[1]]
            z = 8.0 * (taps[0] * comb[0] + taps[1] * comb[1] + taps[2] * comb[2])
            measured.append(z)
            if clock >= start:
                amp, phase = ramp.step()
                if clock < switch:
                    u = iq.step(ctrl.polar_to_iq(amp, phase) - z)
                    latency = latency_iq
                else:
                    if not ap_running:
                        # Bumpless entry from the drive of the frame before
                        ap.load(*ctrl.iq_to_polar(drives[-1]))
                        ap_running = True
                    a_meas, p_meas = ddc.detector_float(z)
                    ua, up = ap.step(amp - a_meas, ctrl.wrap_phase(phase - p_meas))
                    u = ctrl.polar_to_iq(ua, up)
                    latency = latency_ap
                drive_queue[4 * frame + 3 + latency] = u
                drives.append(u)
            else:
                drives.append(0j)
            if frame == ref_end // 4 - 1 and ref_end > 0:
                first = ref_start // 4
                reference = np.mean(envelope[first:])

        # DAC AND PLANT INPUT
        dac = dac_sample(drive, carrier * (n - TX_LAG_SAMPLES))
        beam = beam_amp * np.cos(2 * np.pi * carrier * n + beam_phase) if beam_amp else 0.0
        x_delay = x_delay[1:] + [case.get("drive_gain", 1.0) * dac + beam]

    envelope = np.array(envelope)
    if reference is None:
        return {"envelope": envelope, "measured": np.array(measured), "drive": np.array(drives)}
    win_start, win_end = case["error_window"]
    window = envelope[win_start // 4:win_end // 4]
    error = np.abs(window - reference)
    return {
        "envelope": envelope,
        "measured": np.array(measured),
        "drive": np.array(drives),
        "reference": reference,
        "rms_error": float(np.sqrt(np.mean(error ** 2))),
        "peak_error": float(error.max()),
    }
