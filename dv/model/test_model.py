#!/usr/bin/env python3
import random
import sys
import unittest
from pathlib import Path

import numpy as np
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parent))
from ub_model import ctrl, ddc, ff, loop, pll, sel, synth, vsum  # noqa: E402
from ub_model import pulse_seq  # noqa: E402
from ub_model import pulse  # noqa: E402


class FrontendTest(unittest.TestCase):
    def test_unity_and_offset(self):
        x = np.array([0, 1, -1, 1000, -1000, 32766, -32767])
        y, flag = ddc.frontend(x, 0, 0x8000)
        np.testing.assert_array_equal(y, x)
        self.assertFalse(flag.any())
        y, _ = ddc.frontend(np.array([100]), 40, 0x8000)
        self.assertEqual(y[0], 60)

    def test_rounding_and_saturation(self):
        # 3 * 0.5 = 1.5 rounds up to 2, -3 * 0.5 = -1.5 rounds up to -1
        y, _ = ddc.frontend(np.array([3, -3]), 0, 0x4000)
        np.testing.assert_array_equal(y, [2, -1])
        y, flag = ddc.frontend(np.array([20000, -20000, 100]), 0, 0xFFFF)
        np.testing.assert_array_equal(y, [32767, -32768, 200])
        np.testing.assert_array_equal(flag, [True, True, False])

    def test_rail_words_flag(self):
        _, flag = ddc.frontend(np.array([32767, -32768, 32766]), 0, 0x4000)
        np.testing.assert_array_equal(flag, [True, True, False])


class CicTest(unittest.TestCase):
    def test_impulse(self):
        h = ddc.cic_impulse()
        self.assertEqual(len(h), 22)
        self.assertAlmostEqual(h.sum(), 1.0, places=12)
        self.assertAlmostEqual(h[0] * 512, 1.0)
        self.assertAlmostEqual(h.max() * 512, 48.0)

    def test_response_against_scipy(self):
        f = np.linspace(-80e6, 80e6, 401)
        _, expected = signal.freqz(ddc.cic_impulse(), 1, worN=2 * np.pi * f / 160e6)
        np.testing.assert_allclose(ddc.cic_response(f), expected, atol=1e-12)
        sinc_form = np.abs(np.sinc(8 * f / 160e6) / np.sinc(f / 160e6)) ** 3
        np.testing.assert_allclose(np.abs(ddc.cic_response(f)), sinc_form, atol=1e-9)

    def test_image_rejection_near_carrier(self):
        # The image of a 23.06 MHz carrier sits at -46.12 MHz.
        level = 20 * np.log10(abs(ddc.cic_response(-46.12e6)[0]))
        self.assertLess(level, -50.0)


class CompensatorTest(unittest.TestCase):
    def test_response_against_scipy(self):
        taps = [0.5 + 0.25j, -0.125j, 0.0625]
        f = np.linspace(-10e6, 10e6, 101)
        _, expected = signal.freqz(taps, 1, worN=2 * np.pi * f / 20e6)
        np.testing.assert_allclose(ddc.comp_response(taps, f), expected, atol=1e-12)

    def test_image_null(self):
        for carrier in (23.06e6, 23.06e6 * 2, 23.06e6 / 5):
            taps = ddc.image_null_taps(carrier)
            image = ddc.folded_image(carrier)
            self.assertAlmostEqual(abs(ddc.comp_response(taps, 0.0)[0]), 1.0, places=9)
            self.assertLess(abs(ddc.comp_response(taps, image)[0]), 1e-9)
            ints = ddc.taps_to_int(taps)
            quantized = ddc.comp_response(ints, [0.0, image])
            self.assertLess(abs(abs(quantized[0]) - 1.0), 1e-4)
            self.assertLess(abs(quantized[1]), 1e-4)

    def test_taps_to_int_saturates(self):
        self.assertEqual(ddc.taps_to_int([1.0, 2.5 - 3j, -0.5j]),
                         [(65536, 0), (131071, -131072), (0, -32768)])


class DdcTest(unittest.TestCase):
    def test_carrier_gives_four_amplitude(self):
        n = np.arange(8 * 64)
        carrier = 23.06e6 / 160e6
        theta = carrier * n
        amp, phi = 8000.0, 0.3
        y = amp * np.cos(2 * np.pi * theta + phi)
        z = ddc.ddc_float(y, theta, [1.0, 0.0, 0.0])
        settled = z[10:]
        self.assertTrue(np.isnan(z[0]) and np.isnan(z[1]))
        # The image is 53 dB down, so the ripple stays below 0.3%.
        np.testing.assert_allclose(np.abs(settled), 4 * amp, rtol=3e-3)
        np.testing.assert_allclose(np.angle(settled), phi, atol=3e-3)

    def test_image_null_removes_ripple(self):
        n = np.arange(8 * 64)
        carrier = 23.06e6 / 5 / 160e6
        theta = carrier * n
        y = 8000.0 * np.cos(2 * np.pi * theta)
        plain = ddc.ddc_float(y, theta, [1.0, 0.0, 0.0])[10:]
        nulled = ddc.ddc_float(y, theta, ddc.image_null_taps(23.06e6 / 5))[10:]
        self.assertGreater(np.ptp(np.abs(plain)) / 32000.0, 0.2)
        self.assertLess(np.ptp(np.abs(nulled)) / 32000.0, 1e-6)


class DetectorTest(unittest.TestCase):
    def test_gain_and_phase(self):
        k = np.prod([np.sqrt(1 + 2.0 ** (-2 * i)) for i in range(14)])
        self.assertAlmostEqual(ctrl.G, k / 2)
        self.assertAlmostEqual(ctrl.G, 0.82338, places=5)
        amp, phase = ddc.detector_float(np.array([1000 + 0j, -1000j, -1000 + 0j, 1000 + 1000j]))
        np.testing.assert_allclose(amp[:3], 1000 * ctrl.G)
        np.testing.assert_allclose(phase, [0, 3 * 2 ** 16, 2 ** 17, 2 ** 15])

    def test_polar_round_trip(self):
        u = ctrl.polar_to_iq(50000, 12345)
        amp, phase = ctrl.iq_to_polar(u)
        self.assertAlmostEqual(amp, 50000, places=6)
        self.assertAlmostEqual(phase, 12345, places=6)


class RampTest(unittest.TestCase):
    def test_amplitude_steps(self):
        ramp = ctrl.Ramp(100, 0)
        ramp.target(250, 0)
        self.assertEqual([ramp.step()[0] for _ in range(4)], [100, 200, 250, 250])

    def test_zero_step_jumps(self):
        ramp = ctrl.Ramp(0, 0)
        ramp.target(1000, 5000)
        self.assertEqual(ramp.step(), (1000, 5000))

    def test_shorter_way_and_half_turn(self):
        ramp = ctrl.Ramp(0, 1000)
        ramp.target(0, 2 ** 18 - 1500)
        self.assertEqual(ramp.step()[1], 2 ** 18 - 1000)
        self.assertEqual(ramp.step()[1], 2 ** 18 - 1500)
        ramp = ctrl.Ramp(0, 1000)
        ramp.target(0, 2 ** 17)
        self.assertEqual(ramp.step()[1], 2 ** 18 - 1000)

    def test_reset_starts_from_zero(self):
        ramp = ctrl.Ramp(10, 10)
        ramp.target(100, 100)
        ramp.step()
        ramp.reset()
        self.assertEqual((ramp.amp, ramp.phase), (0, 0))


class IqControllerTest(unittest.TestCase):
    def test_hand_worked(self):
        # Kp = 1024/2^10 = 1, Ki = 6553.6/2^16 = 0.1
        ctl = ctrl.IqController(1.0, 0.1, int_limit=1000, out_limit=2000)
        self.assertEqual(ctl.step(100 + 50j), 100 + 50j)
        self.assertAlmostEqual(ctl.step(100 + 50j), 110 + 55j)
        self.assertAlmostEqual(ctl.integrator, 20 + 10j)

    def test_complex_gain_rotates(self):
        ctl = ctrl.IqController(1j, 0, 1000, 1000)
        self.assertEqual(ctl.step(10 + 0j), 10j)

    def test_output_clamp_and_anti_windup(self):
        ctl = ctrl.IqController(2.0, 0.5, int_limit=800, out_limit=1000)
        self.assertEqual(ctl.step(600 - 100j), 1000 - 200j)
        # The real part was clamped high, so only the imaginary part integrates.
        self.assertEqual(ctl.integrator, 0 - 50j)
        ctl.load(700 + 0j)
        self.assertEqual(ctl.step(-1000 + 0j), -1000 + 0j)
        self.assertEqual(ctl.integrator, 700 + 0j)

    def test_integrator_clamp(self):
        ctl = ctrl.IqController(0.0, 1.0, int_limit=150, out_limit=1000)
        for _ in range(3):
            ctl.step(100 + 0j)
        self.assertEqual(ctl.integrator, 150 + 0j)


class ApControllerTest(unittest.TestCase):
    def test_hand_worked(self):
        ctl = ctrl.ApController(0.5, 2.0, 0.25, 0.0, int_limit=10000, out_limit=20000)
        ctl.load(1000, 100)
        ua, up = ctl.step(400, -30)
        self.assertEqual((ua, up), (1200, 40))
        self.assertEqual(ctl.int_amp, 1100)

    def test_phase_wraps_and_amp_floor(self):
        ctl = ctrl.ApController(1.0, 1.0, 0.0, 1.0, 1000, 1000)
        ctl.load(0, 2 ** 18 - 10)
        ua, up = ctl.step(-50, 2 ** 17 + 20)  # error wraps to -2^17 + 20
        self.assertEqual(ua, 0)
        self.assertEqual(up, (2 ** 18 - 10 - 2 ** 17 + 20) % 2 ** 18)
        self.assertEqual(ctl.int_amp, 0)


class PllTest(unittest.TestCase):
    def test_detector_rule(self):
        full = 2 ** 17 - 1
        self.assertEqual(pll.detector(10, -5), -5)
        self.assertEqual(pll.detector(0, 7), 7)
        self.assertEqual(pll.detector(-1, 0), full)
        self.assertEqual(pll.detector(-1, 3), full)
        self.assertEqual(pll.detector(-1, -3), -full)

    def test_detector_one_stable_zero(self):
        degrees = np.arange(360)
        d = pll.detector(np.round(1e4 * np.cos(np.radians(degrees))),
                         np.round(1e4 * np.sin(np.radians(degrees))))
        falling_zero = [k for k in range(360) if d[k - 1] < 0 <= d[k]]
        self.assertEqual(falling_zero, [0])
        self.assertTrue((d[91:270] != 0).all())

    def test_filter(self):
        filt = pll.PllFilter(kp=2, ki=3, corr_limit=10)
        self.assertEqual(filt.step(1), 512)
        self.assertEqual(filt.step(1), 515)
        self.assertEqual(filt.step(2000), 2560)
        self.assertEqual(filt.integrator, 6)


class SynthTest(unittest.TestCase):
    def test_theta_formula(self):
        turn = 2 ** 48
        self.assertEqual(synth.theta(1, 1, 0, 12345, 7), 12345)
        self.assertEqual(synth.theta(2, 1, 0, turn - 1, 0), turn - 2)
        self.assertEqual(synth.theta(1, 5, 3, 0, 0), 3 * turn // 5)
        self.assertEqual(synth.theta(1, 5, 0, 10, 6), (10 + turn) // 5)

    def test_nco_matches_formula_and_invariant(self):
        rng = random.Random(11)
        machine = synth.Synth()
        ratios = [(1, 1, 0), (2, 1, 0), (1, 5, 3), (7, 31, 30), (31, 29, 1)]
        machine.boundary(rng.randrange(1, 1 << 47))
        ncos = [synth.RatioNco(p, q, a, machine.B, machine.W) for p, q, a in ratios]
        for slot in range(300):
            word = rng.randrange(1 << 46, 1 << 47)
            step = rng.choice([0, 0, 0, synth.rotator_delta(rng.randrange(1 << 32), rng.choice([-1, 1]))])
            machine.boundary(word, step)
            for nco in ncos:
                nco.advance(step)
            for _ in range(synth.SLOT_SAMPLES):
                for nco, (p, q, a) in zip(ncos, ratios):
                    self.assertTrue(nco.invariant_holds(machine.B, machine.W))
                    self.assertEqual(nco.theta, machine.theta(p, q, a))
                machine.advance()
                for nco in ncos:
                    nco.advance(machine.F)
        self.assertNotEqual(machine.W, 0)

    def test_wrap_count_backwards(self):
        machine = synth.Synth()
        machine.boundary(0, -(1 << 16))
        self.assertEqual(machine.W, -1)
        self.assertEqual(machine.B, 2 ** 48 - (1 << 16))


class LoopTest(unittest.TestCase):
    def case(self, mode):
        carrier = 23.06e6 / 160e6
        rotation = np.exp(-2j * np.pi * loop.loop_phase_turns(carrier))
        kp = 2.0 * rotation
        ki = 0.05 * rotation
        return {
            "carrier_turns": carrier, "half_bw_hz": 100e3, "mode": mode, "clocks": 6000,
            "loop_start_clock": 100, "switch_clock": 100 if mode == "ap" else 6000,
            "kp": [kp.real * 1024, kp.imag * 1024], "ki": [ki.real * 65536, ki.imag * 65536],
            "ap_kp": [2048, 2048], "ap_ki": [3200, 3200], "int_limit": 131071, "out_limit": 131071,
            "sp_amp": 40000, "sp_phase": 30000, "ramp_amp_step": 0, "ramp_phase_step": 0,
            "ref_window": [5000, 5600], "error_window": [5600, 6000], "events": [],
            "taps": ddc.image_null_taps(23.06e6),
        }

    def test_iq_loop_settles_on_setpoint(self):
        result = loop.simulate(self.case("iq"), 26, 47)
        measured = result["measured"][-50:]
        target = ctrl.polar_to_iq(40000, 30000)
        self.assertLess(np.abs(measured - target).max(), 0.002 * abs(target))
        self.assertAlmostEqual(abs(result["reference"]), abs(target) / 4, delta=0.003 * abs(target) / 4)

    def test_ap_loop_settles_on_setpoint(self):
        result = loop.simulate(self.case("ap"), 26, 47)
        amp, phase = ddc.detector_float(result["measured"][-50:])
        self.assertLess(np.abs(amp - 40000).max(), 80)
        self.assertLess(np.abs(ctrl.wrap_phase(phase - 30000)).max(), 80)

    def test_loop_phase(self):
        # The transmit lag and the two-sample plant delay rotate the drive.
        self.assertAlmostEqual(loop.loop_phase_turns(0.25), -5.0)


class SelTrackerTest(unittest.TestCase):
    def feed(self, tracker, rate, frames, amp=1000.0, start=12345.0):
        values = []
        for m in range(frames):
            result = tracker.frame(amp, (start + rate * m * 2 ** 18) % 2 ** 18)
            if result is not None:
                values.append(result)
        return values

    def test_turning_phasor(self):
        # 0.05 turn per frame is 1 MHz at 20 MS/s, and the differences wrap
        for rate in (0.05, -0.05, 0.0213, -0.0001, 0.3):
            tracker = sel.Tracker(min_amp=100, avg_log2=6)
            values = self.feed(tracker, rate, 1 + 3 * 64)
            self.assertEqual(len(values), 3)
            for value in values:
                self.assertLessEqual(abs(value - rate * 2 ** 32), 1)
            self.assertTrue(tracker.valid)

    def test_floor_of_the_window_sum(self):
        tracker = sel.Tracker(min_amp=0, avg_log2=2)
        for phase in (0, 1, 2, 3, 3):
            result = tracker.frame(1.0, phase)
        self.assertEqual(result, 3 * 2 ** 14 // 4)
        tracker = sel.Tracker(min_amp=0, avg_log2=2)
        for phase in (5, 4, 4, 4, 4):
            result = tracker.frame(1.0, phase)
        self.assertEqual(result, -(2 ** 12))
        tracker = sel.Tracker(min_amp=0, avg_log2=3)
        for phase in (0, 0, 0, 0, 0, 0, 0, 0, 1):
            result = tracker.frame(1.0, phase)
        self.assertEqual(result, 2 ** 11)

    def test_clear_keeps_the_estimate(self):
        tracker = sel.Tracker(min_amp=100, avg_log2=3)
        self.feed(tracker, 0.01, 9)
        kept = tracker.freq
        self.assertIsNone(tracker.frame(100.0, 0.0))  # equal to the minimum is not live
        self.assertFalse(tracker.valid)
        self.assertEqual(tracker.freq, kept)
        # The first live frame after a clear only gives the previous phase.
        self.assertEqual(self.feed(tracker, -0.01, 8), [])
        self.assertEqual(len(self.feed(tracker, -0.01, 2)), 1)

    def test_window_size_from_its_first_difference(self):
        tracker = sel.Tracker(min_amp=0, avg_log2=2)
        tracker.frame(1.0, 0.0)
        tracker.frame(1.0, 10.0)
        tracker.avg_log2 = 4
        results = [tracker.frame(1.0, 10.0 * k) for k in range(2, 5)]
        self.assertEqual(results[-1], 10 * 2 ** 14)
        self.assertEqual(tracker.window_log2, 2)


class SelPhaseTest(unittest.TestCase):
    def test_delay_term(self):
        self.assertEqual(sel.delay_term(1 << 22, 1), 1)
        self.assertEqual(sel.delay_term(-1, 1), 2 ** 18 - 1)
        self.assertEqual(sel.delay_term(-(1 << 22), 3), 2 ** 18 - 3)
        # 0.02 turn per frame over 15.125 frames is 0.3025 turn
        freq = round(0.02 * 2 ** 32)
        self.assertAlmostEqual(sel.delay_term(freq, 3872) / 2 ** 18, 0.3025, places=5)
        self.assertEqual(sel.delay_term(2 ** 31 - 1, 65535), ((2 ** 31 - 1) * 65535 >> 22) % 2 ** 18)

    def test_offset_moves_like_the_ramp(self):
        self.assertEqual(sel.phase_step_towards(0, 5000, 1000), 1000)
        self.assertEqual(sel.phase_step_towards(100, 2 ** 18 - 1500, 1000), 2 ** 18 - 900)
        self.assertEqual(sel.phase_step_towards(0, 2 ** 17, 1000), 2 ** 18 - 1000)
        self.assertEqual(sel.phase_step_towards(700, 123456, 0), 123456)

    def test_loop_constants(self):
        self.assertEqual(sel.sel_phase_word(0.25), 0)
        self.assertEqual(sel.sel_phase_word(0.01), round(0.2 * 2 ** 18))
        self.assertEqual(sel.loop_delay_frames(49), 15.125)
        self.assertEqual(sel.sel_delay_word(49), 3872)
        self.assertAlmostEqual(sel.freq_to_hz(sel.hz_to_freq(-400e3)), -400e3)


class SelLoopTest(unittest.TestCase):
    spec = sel.load_cases()

    def run_case(self, detune, delay_error_frames=0.0, clocks=5000, **extra):
        case = sel.base_case(self.spec, 49, detune, 6, clocks)
        case["sel_delay"] += int(round(256 * delay_error_frames))
        case.update(extra)
        return case, sel.simulate(case, {"iq": 29, "ap": 49, "sel": 49}, seed=3)

    def test_settles_on_the_resonance(self):
        for detune in (-1e6, 400e3):
            _, result = self.run_case(detune)
            self.assertLess(abs(sel.freq_to_hz(result["windows"][-1][2]) - detune), 100.0)
            self.assertLess(abs(result["amp"][-50:] - 64000).max(), 0.005 * 64000)

    def test_delay_error_pulls_off_the_resonance(self):
        # With the delay term one frame too long the cavity must take up 2 pi f of
        # phase, so the loop settles at f0 + fh tan(2 pi f x 1 frame).
        detune = 400e3
        _, result = self.run_case(detune, delay_error_frames=1.0)
        rate = detune / sel.FRAME_RATE
        expected = detune + 10e3 * np.tan(2 * np.pi * rate)
        offset = sel.freq_to_hz(result["windows"][-1][2])
        self.assertLess(abs((offset - detune) / (expected - detune) - 1.0), 0.05)

    def test_start_is_bumpless_at_the_first_live_frame(self):
        # A field rising from zero is in phase with its drive, so phi + SEL_PHASE
        # continues the held phase.
        case, result = self.run_case(400e3, clocks=700)
        first = int(np.argmax(result["live"] & (result["clock"] > case["loop_start_clock"])))
        held = ctrl.iq_to_polar(result["drive"][first - 1])[1]
        live = ctrl.iq_to_polar(result["drive"][first])[1]
        self.assertLess(abs(ctrl.wrap_phase(live - held)), 2 ** 18 / 360)

    def test_fresh_and_entry_phases(self):
        # A fresh start and an entry from an empty cavity both hold SEL_PHASE.
        for fresh in (True, False):
            case, result = self.run_case(400e3, clocks=500, fresh=fresh)
            held = [ctrl.iq_to_polar(u)[1] for u, live, mode in
                    zip(result["drive"], result["live"], result["mode"]) if mode == "sel" and not live]
            self.assertGreater(len(held), 10)
            np.testing.assert_allclose(held, case["sel_phase"], atol=1e-6)

    def entry_from_iq(self, min_amp):
        # I/Q mode fills a cavity near resonance, then SEL takes over at a slot boundary.
        switch = 2400
        case, result = self.run_case(5e3, clocks=2800, mode="iq",
                                     switches=[{"clock": switch, "mode": "sel"}],
                                     events=[{"clock": switch, "kind": "bank", "sel_min_amp": min_amp}])
        entry = result["mode"].tolist().index("sel")
        return case, result, entry

    def test_entry_without_field_takes_sel_phase(self):
        case, result, entry = self.entry_from_iq(min_amp=10 ** 6)
        self.assertFalse(result["live"][entry])
        last_phase = ctrl.iq_to_polar(result["drive"][entry - 1])[1]
        self.assertGreater(abs(ctrl.wrap_phase(last_phase - case["sel_phase"])), 2 ** 18 / 36)
        held = [ctrl.iq_to_polar(u)[1] for u in result["drive"][entry:]]
        np.testing.assert_allclose(held, case["sel_phase"], atol=1e-6)

    def test_live_entry_continues_the_last_drive(self):
        case, result, entry = self.entry_from_iq(min_amp=self.spec["common"]["sel_min_amp"])
        self.assertTrue(result["live"][entry])
        self.assertEqual(result["delay"][entry], 0)
        last_phase = ctrl.iq_to_polar(result["drive"][entry - 1])[1]
        first_phase = ctrl.iq_to_polar(result["drive"][entry])[1]
        self.assertLess(abs(ctrl.wrap_phase(first_phase - last_phase)), 1.0)

    def test_delay_term_waits_for_a_valid_window(self):
        # SEL settles 400 kHz off, a short stretch of amplitude/phase mode clears the
        # estimate without a window of its own, and SEL comes back with SEL_FREQ stale.
        away, back = 3200, 3264
        case, result = self.run_case(400e3, clocks=4800,
                                     switches=[{"clock": away, "mode": "ap"}, {"clock": back, "mode": "sel"}])
        modes = result["mode"].tolist()
        entry = modes.index("sel", modes.index("ap"))
        stale = result["sel_freq"][entry]
        self.assertFalse(result["valid"][entry])
        self.assertGreater(abs(sel.freq_to_hz(stale)), 300e3)
        self.assertNotEqual(sel.delay_term(stale, case["sel_delay"]), 0)
        first_show, first_value = next((w[1], w[2]) for w in result["windows"] if w[1] > back)
        before = after = 0
        for frame in range(entry, len(modes)):
            if not result["live"][frame]:
                break
            if 4 * frame + sel.DELAY_SAMPLE_CLOCK < first_show:
                self.assertEqual(result["delay"][frame], 0)
                before += 1
            elif 4 * frame + sel.DELAY_SAMPLE_CLOCK < first_show + 4 * 2 ** 6:
                self.assertEqual(result["delay"][frame], sel.delay_term(first_value, case["sel_delay"]))
                after += 1
        self.assertGreater(before, 2 ** 6 - 4)
        self.assertGreater(after, 2 ** 6 - 4)

    def test_iq_mode_stays_low(self):
        case, result = self.run_case(400e3, clocks=3000, mode="iq")
        self.assertLess(result["field"].max(), 0.1 * case["sp_amp"])
        self.assertGreater(result["field"].max(), 0.02 * case["sp_amp"])


class FfTimingTest(unittest.TestCase):
    def test_trigger_to_dac_table(self):
        # Edge s at frame phase 0 to 3 gives 17, 16, 19 and 18 clocks to the first word of entry 0.
        for base in (4000, 4 * 12345):
            self.assertEqual([ff.trigger_to_dac(base + p) for p in range(4)], [17, 16, 19, 18])

    def test_pulse_frame_zero(self):
        for t in range(100, 140):
            m0 = ff.frame0(t)
            first = 4 * m0 + ff.DDC_CLOCK
            self.assertEqual(first % 4, 0)
            self.assertTrue(t <= first < t + 4)

    def test_software_trigger(self):
        for w in range(200, 208):
            self.assertEqual(ff.soft_accept(w), w + 2)
            self.assertEqual(ff.soft_trigger_to_dac(w), ff.dac_edge(ff.frame0(w + 2)) - w)

    def test_entries_and_length(self):
        bank = {"delay": 7, "entry_log2": 3, "length": 5, "advance": 2}
        t = 1003
        edges = [ff.entry_edge(t, bank, k) for k in range(4)]
        self.assertEqual(edges[0], ff.dac_edge(ff.frame0(t) + 7))
        self.assertEqual(np.diff(edges).tolist(), [32, 32, 32])
        self.assertEqual(ff.pulse_frames(bank), 7 + 8 * 8 + 8)
        self.assertEqual(ff.LATENCY_IQ, 30)


class FfLawTest(unittest.TestCase):
    def bank(self, **changes):
        bank = {"length": 3, "advance": 1, "smooth": 0, "gain": complex(4096, 0), "leak": 0, "limit": 1000}
        bank.update(changes)
        return bank

    def flags(self, high=(), low=()):
        return ([[k in high, False] for k in range(3)], [[k in low, False] for k in range(3)])

    def test_gain_and_advance(self):
        averages = [1 + 1j, 2, 3j, 4, -5]
        new = ff.learn(np.zeros(8, dtype=complex), averages, *self.flags(), self.bank())
        np.testing.assert_allclose(new[:3], [2, 3j, 4])
        new = ff.learn(np.zeros(8, dtype=complex), averages, *self.flags(), self.bank(gain=complex(0, 2048)))
        np.testing.assert_allclose(new[:3], [1j, -1.5, 2j])

    def test_smoothing_repeats_the_first_average(self):
        averages = [4, 8, 0, 4, 12]
        new = ff.learn(np.zeros(8, dtype=complex), averages, *self.flags(), self.bank(smooth=1, advance=0))
        np.testing.assert_allclose(new[:3], [5, 5, 3])

    def test_leak_clamp_rule_and_limit(self):
        active = np.array([512, -512, 900, 77, 0, 0, 0, 0], dtype=complex)
        new = ff.learn(active, [0, 0, 0, 0], *self.flags(), self.bank(leak=4, advance=0))
        np.testing.assert_allclose(new[:4], [480, -480, 843.75, 77])
        new = ff.learn(active, [100, 100, 500, -100], *self.flags(high=(0,), low=(1,)), self.bank(advance=0))
        np.testing.assert_allclose(new[:3], [512, -412, 1000])
        new = ff.learn(active, [100, 100, 500, -100], *self.flags(high=(0,)), self.bank(advance=0),
                       clamp_rule=False)
        self.assertEqual(new[0], 612)


class FfLoopTest(unittest.TestCase):
    spec = ff.load_cases()

    @staticmethod
    def rows(stats, key):
        return np.array([s[key] for s in stats])

    def test_learning_converges(self):
        _, _, stats = ff.run_pulses(self.spec, "learn")
        for key in ("peak_amp", "peak_phase_deg"):
            values = self.rows(stats, key)
            self.assertLess(values[-1], self.spec["learn"]["peak_ratio"] * values[0])
        rms = self.rows(stats, "rms")
        self.assertTrue((np.diff(rms[:10]) < 0).all())

    def test_learning_off_does_not_improve(self):
        case, result, stats = ff.run_pulses(self.spec, "learn_off")
        for key in ("rms", "peak_amp", "peak_phase_deg"):
            values = self.rows(stats, key)
            self.assertGreater(values[-1], (1 - self.spec["learn_off"]["margin"]) * values[0])
        self.assertFalse(np.abs(result["played"][-1]).any())

    def test_long_run_with_leak_stays(self):
        case, result, stats = ff.run_pulses(self.spec, "stability")
        rms = self.rows(stats, "rms")
        reference = self.spec["stability"]["reference_pulse"] - 1
        self.assertLessEqual(rms[reference + 1:].max(), (1 + self.spec["stability"]["rise"]) * rms[reference])
        limit = self.spec["stability"]["limit"]
        table = result["played"][-1]
        self.assertLessEqual(max(np.abs(table.real).max(), np.abs(table.imag).max()), limit)
        self.assertAlmostEqual(np.abs(table.imag).max(), limit)

    def test_clamp_flags_stop_the_wind_up(self):
        group = self.spec["clamp"]
        quiet = group["beam_pulses"]
        recover = quiet + group["recover_pulses"]
        _, held, held_stats = ff.run_pulses(self.spec, "clamp")
        _, wound, wound_stats = ff.run_pulses(self.spec, "clamp", clamp_rule=False)
        self.assertGreater(held["clamped"].sum(), 100)
        self.assertGreater(wound["played"][quiet].real.max(), 5 * held["played"][quiet].real.max())
        bound = group["recover_factor"] * held_stats[recover]["rms"]
        self.assertGreater(wound_stats[recover]["rms"], bound)
        self.assertLess(held_stats[recover]["rms"], 0.2 * held_stats[quiet]["rms"])


class VsumWordTest(unittest.TestCase):
    def test_shift_rounds_half_up(self):
        self.assertEqual(vsum.shift_part(5, 1), (3, False))
        self.assertEqual(vsum.shift_part(-5, 1), (-2, False))
        self.assertEqual(vsum.shift_part(12, 3), (2, False))
        self.assertEqual(vsum.shift_part(-12, 3), (-1, False))
        self.assertEqual(vsum.shift_part(11, 3), (1, False))
        self.assertEqual(vsum.shift_part(-13, 3), (-2, False))
        for w in range(-40, 40):
            for shift in range(4):
                self.assertEqual(vsum.shift_part(w, shift)[0], int(np.floor(w / 2 ** shift + 0.5)))

    def test_saturation_and_its_flag(self):
        rail_high, rail_low = (1 << 17) - 1, -(1 << 17)
        self.assertEqual(vsum.shift_part(rail_high, 0), (rail_high, False))
        self.assertEqual(vsum.shift_part(rail_low, 0), (rail_low, False))
        self.assertEqual(vsum.shift_part(rail_high + 1, 0), (rail_high, True))
        self.assertEqual(vsum.shift_part(rail_low - 1, 0), (rail_low, True))
        self.assertEqual(vsum.shift_part(2 * rail_high + 1, 1), (rail_high, True))
        # Six members at either rail fit 21 bits and never saturate a shift of 3.
        self.assertEqual(vsum.shift_part(6 * rail_low, 3), (-98304, False))
        self.assertEqual(vsum.shift_part(6 * rail_high, 3), (98303, False))
        with self.assertRaises(ValueError):
            vsum.shift_part(1 << 20, 0)

    def test_sum_of_words(self):
        y, over = vsum.sum_words([complex(131071, -131072), complex(131071, 131071), 0j], 0)
        self.assertEqual((y, over), (complex(131071, -1), True))
        y, over = vsum.sum_words([complex(131071, 7), complex(-131072, -3)], 1)
        self.assertEqual((y, over), (complex(0, 2), False))
        self.assertEqual(vsum.ddc_word(complex(2.5, -2.5)), complex(3, -2))
        self.assertEqual(vsum.ddc_word(complex(1e6, -1e6)), complex(131071, -131072))

    def test_shift_cases(self):
        # Every build has a shift of 3 whose capture word (bits 17:2) tells rounding half up from a
        # plain shift, and an overflow that follows a quiet case at the same shift.
        spec = vsum.load_spec()
        rail = {"+": vsum.IQ_MAX, "-": vsum.IQ_MIN}
        for build in ("small", "large"):
            rows = vsum.shift_cases(spec, build)
            telling = set()
            for (shift, pattern), row in zip(spec["shift"][build], rows):
                saturated = False
                for part, y in enumerate((row["y"].real, row["y"].imag)):
                    w = sum(rail[code[part]] for code in pattern if code != "0")
                    rounded = (w + (1 << shift >> 1)) >> shift
                    saturated |= not vsum.IQ_MIN <= rounded <= vsum.IQ_MAX
                    self.assertEqual(y, min(max(rounded, vsum.IQ_MIN), vsum.IQ_MAX))
                    if min(max(w >> shift, vsum.IQ_MIN), vsum.IQ_MAX) >> 2 != int(y) >> 2:
                        telling.add(shift)
                self.assertEqual(row["overflow"], saturated)
            self.assertIn(3, telling)
            self.assertTrue(any(row["timed"] for row in rows))


class VsumTimingTest(unittest.TestCase):
    def test_loop_frame_of_a_trigger(self):
        for t in range(100, 140):
            m0 = vsum.loop_frame0(t)
            first = 4 * m0 + vsum.SUM_CLOCK
            self.assertEqual(first % 4, 0)
            self.assertTrue(t <= first < t + 4)

    def test_trigger_table_fixes_the_latencies(self):
        # Every row of the trigger table puts the DAC word of loop frame m at edge 4m + 33.
        self.assertEqual(vsum.dac_clock(), 33)
        self.assertEqual((vsum.LATENCY_IQ, vsum.LATENCY_AP), (30, 51))
        for s in range(4000, 4016):
            t = ff.input_accept(s)
            self.assertEqual(4 * vsum.loop_frame0(t) + vsum.dac_clock() - s, vsum.TRIGGER_TO_DAC[s % 4])


class VsumCalibrationTest(unittest.TestCase):
    carrier = 23.06e6 / 160e6

    def test_taps_undo_the_pickup(self):
        for rot in (-180.0, -135.0, -35.0, 0.0, 37.5, 90.0, 120.0, 180.0):
            for gain in (0.6, 0.8, 1.0, 1.3, 1.6):
                words = vsum.member_tap_words(self.carrier, rot, gain)
                pickup = gain * np.exp(1j * np.radians(rot))
                self.assertAlmostEqual(abs(vsum.tap_sum(words) * pickup - 1.0), 0.0, delta=1e-4)
                # The image stays nulled after the calibration.
                image = ddc.folded_image(self.carrier * ddc.FS)
                self.assertLess(abs(ddc.comp_response(words, image)[0]), 2e-4)

    def test_cavity_gain(self):
        self.assertAlmostEqual(vsum.cavity_gain(100e3, 0.0), 1.0)
        half = vsum.cavity_gain(100e3, 100e3)
        self.assertAlmostEqual(abs(half), 2 ** -0.5, delta=0.002)
        self.assertAlmostEqual(np.degrees(np.angle(half)), 45.0, delta=0.2)
        self.assertAlmostEqual(np.angle(vsum.cavity_gain(100e3, -100e3)), -np.angle(half))

    def test_follower_phases_differ_from_the_leader(self):
        spec = vsum.load_spec()
        for channels in (3, 6):
            own = vsum.follower_phases(spec, channels)
            self.assertTrue(all(phase != own[0] for phase in own[1:]))


class VsumLoopTest(unittest.TestCase):
    def group_of_one(self):
        spec = vsum.load_spec()
        spec["groups"]["a"].update(members=[{"split": 1.0, "gain": 1.0, "rot_deg": 0.0, "detune_hz": 0.0}],
                                   channels=[0], leader=0, shift=0, sum_field=16000.0)
        case = vsum.group_case(spec, "a")
        case.update(clocks=3000, ref_window=[2000, 2800], events=[], adc_noise_lsb=0.0)
        return case

    def test_group_of_one_is_the_single_loop(self):
        # One member with unit splitter, pickup and shift 0 runs the loop model of one channel.
        case = self.group_of_one()
        single = {"carrier_turns": case["carrier_turns"], "half_bw_hz": case["half_bw_hz"], "mode": "iq",
                  "clocks": case["clocks"], "loop_start_clock": case["loop_start_clock"],
                  "kp": case["kp_words"], "ki": case["ki_words"], "ap_kp": [0, 0], "ap_ki": [0, 0],
                  "int_limit": case["int_limit"], "out_limit": case["out_limit"], "sp_amp": case["sp_amp"],
                  "sp_phase": case["sp_phase"], "ramp_amp_step": 0, "ramp_phase_step": 0,
                  "ref_window": case["ref_window"], "error_window": [2800, 3000], "events": [],
                  "taps": [complex(re, im) / ddc.TAP_ONE for re, im in case["members"][0]["tap_words"]]}
        expected = loop.simulate(single, 30, 50)["envelope"]
        group = vsum.simulate(case, 30)["envelope"][0]
        self.assertLess(np.abs(group - expected).max(), 0.002 * np.abs(expected).max())

    def test_plant_gain_from_a_fixed_drive(self):
        # A fixed drive gives the y that plant_gain predicts once the cavities settle.
        spec = vsum.load_spec()
        for name in ("a", "b"):
            case = vsum.loop_case(spec, name)
            drive = 60000 * np.exp(0.7j)
            case.update(events=[], adc_noise_lsb=0.0, clocks=2400, ref_window=[1600, 2400], fixed_drive=drive)
            y = vsum.simulate(case, 30)["y"][-50:].mean()
            self.assertLess(abs(y / (vsum.plant_gain(case) * drive) - 1), 0.003)

    def test_sum_settles_on_the_setpoint(self):
        spec = vsum.load_spec()
        for name in ("a", "b"):
            case = vsum.loop_case(spec, name)
            case.update(events=[], clocks=6000)
            y = vsum.simulate(case, 30, seed=3)["y"][-100:]
            target = ctrl.polar_to_iq(case["sp_amp"], case["sp_phase"])
            self.assertLess(abs(y.mean() - target), 0.002 * abs(target))

    def test_steps_move_every_member(self):
        spec = vsum.load_spec()
        stats = vsum.loop_stats(vsum.simulate(vsum.loop_case(spec, "a"), 30, seed=3), spec)
        for member in stats["members"]:
            self.assertGreater(min(member["deviation"]), spec["loop"]["least_deviation"] * member["amp"][0])
        self.assertLess(abs(stats["sum_amp"][2] / vsum.group_case(spec, "a")["sp_amp"] - 1), 0.005)


class VsumFfTest(unittest.TestCase):
    def test_learning_on_a_leader(self):
        spec = vsum.load_spec()
        case = vsum.ff_case(spec)
        result = vsum.simulate(case, vsum.LATENCY_IQ, seed=2)
        stats = ff.pulse_stats({"envelope": result["sum_envelope"], "reference": result["sum_reference"]}, case)
        for key in ("peak_amp", "peak_phase_deg"):
            self.assertLess(stats[-1][key], case["peak_ratio"] * stats[0][key])
        self.assertEqual(len(result["played"]), len(case["triggers"]))
        self.assertFalse(np.abs(result["played"][0]).any())


class PulseSeqTest(unittest.TestCase):
    Seg = pulse_seq.Segment

    def run_seq(self, seq, clocks, **levels):
        """Step clocks with fixed levels, strobes given as {clock: {name: value}}."""
        strobes = levels.pop("strobes", {})
        outputs = {}
        for _ in range(clocks):
            clock = seq.clock
            fields = dict(levels)
            fields.update(strobes.get(clock, {}))
            outputs[clock] = seq.step(pulse_seq.Inputs(**fields))
        return outputs

    def ready(self, table, half=1):
        seq = pulse_seq.PulseSeq()
        self.run_seq(seq, 600, enable=1)
        seq.load(half, table)
        seq.pending = 1
        return seq

    def test_trigger_to_segment_zero(self):
        # Pulse timing table: S0 and the first ramp step for each s mod 4
        table = [self.Seg(amp=1000, duration=2, last=1)]
        first_clock = {0: 9, 1: 8, 2: 11, 3: 10}
        first_step = {0: 11, 1: 10, 2: 13, 3: 12}
        for delay in (0, 3):
            for s in range(700, 704):
                t = s + 3
                run = pulse_seq.setpoint_sequence(table, [t], pulse_seq.PulseBank(delay=delay),
                                                  first=640, keep_outputs=True)
                s0 = s + first_clock[s % 4] + 4 * delay
                states = {c: out.status.state for c, out in run.outputs.items()}
                self.assertEqual(states[t + 1], pulse_seq.DELAY)
                self.assertEqual(states[s0 - 1], pulse_seq.DELAY)
                self.assertEqual(states[s0], pulse_seq.SEGMENT)
                self.assertEqual(states[s0 + 7], pulse_seq.SEGMENT)
                self.assertEqual(states[s0 + 8], pulse_seq.IDLE)
                self.assertEqual(run.outputs[s0 + 7].events, (0, 0, 1))
                self.assertEqual(run.outputs[t].accept, 1)
                steps = [f for f in run.frames if f.stepped and f.segment == 0]
                self.assertEqual(steps[0].edge, s + first_step[s % 4] + 4 * delay)
                self.assertEqual(len(steps), 2)
                self.assertTrue(run.outputs[s0 - 1].hold and not run.outputs[s0].hold)
                self.assertTrue(run.outputs[s0 + 8].hold)

    def test_segments_and_ends(self):
        seq = self.ready([self.Seg(duration=1), self.Seg(duration=2, collapse=1),
                          self.Seg(duration=1, last=1, tuner=1), self.Seg(duration=5)])
        out = self.run_seq(seq, 40, enable=1, strobes={601: {"trigger": 1}})
        s0 = 604 + 5
        self.assertEqual([out[c].status.segment for c in (s0, s0 + 4, s0 + 11, s0 + 12, s0 + 16)],
                         [0, 1, 1, 2, 2])
        self.assertEqual(out[s0 + 15].events, (0, 0, 1))
        self.assertEqual(out[s0 + 16].status.state, pulse_seq.IDLE)
        self.assertEqual(out[s0 + 4].flags, (1, 1, 1, 0, 0))
        self.assertEqual(out[s0 + 12].flags, (1, 1, 0, 1, 0))
        # segment_o changes only at edges ending a clock of frame phase 0
        self.assertEqual(out[s0 - 1].segment, (0, 0, 0, 0))
        self.assertEqual(out[s0 + 16].segment, (0, 0, 0, 0))

        # a zero duration ends the pulse before it, segment 63 ends it anyway
        seq = self.ready([self.Seg(duration=2), self.Seg(duration=1)])
        out = self.run_seq(seq, 40, enable=1, strobes={601: {"trigger": 1}})
        self.assertEqual(out[s0 + 11].events, (0, 0, 1))
        self.assertEqual(out[s0 + 20].status.segment, 1)
        seq = self.ready([self.Seg(duration=1)] * 64)
        out = self.run_seq(seq, 300, enable=1, strobes={601: {"trigger": 1}})
        self.assertEqual(out[s0 + 255].events, (0, 0, 1))
        self.assertEqual(out[s0 + 260].status.segment, 63)

        # segment 0 of zero duration: ended at S0 - 1, the loop never released
        seq = self.ready([])
        out = self.run_seq(seq, 30, enable=1, strobes={601: {"trigger": 1}})
        self.assertEqual(out[s0 - 1].events, (0, 0, 1))
        self.assertTrue(all(out[c].hold and not out[c].playing for c in out))

    def test_shortest_period(self):
        table = [self.Seg(duration=3, last=1)]
        for t in range(700, 704):
            period = 4 * (2 + 3 + 2)
            run = pulse_seq.setpoint_sequence(table, [t, t + period - 4, t + period],
                                              pulse_seq.PulseBank(delay=2), first=640)
            self.assertEqual(run.refused, [t + period - 4])
            self.assertEqual([how for _, how, _ in run.pulses], ["ended", "ended"])
            self.assertLessEqual(run.pulses[0][2] + 1, t + period)

    def test_stops(self):
        seq = self.ready([self.Seg(amp=9, duration=2), self.Seg(duration=2, last=1)])
        s0 = 609
        out = self.run_seq(seq, 40, enable=1, strobes={601: {"trigger": 1}, s0 + 5: {"trip": 1}})
        self.assertEqual(out[s0 + 5].events, (0, 1, 0))
        self.assertEqual((out[s0 + 5].end, out[s0 + 5].hold, out[s0 + 5].playing), (1, 1, 1))
        self.assertEqual(out[s0 + 6].status.fields()[:2], (pulse_seq.IDLE, 0))
        self.assertEqual((out[s0 + 6].playing, out[s0 + 6].flags), (0, (1, 0, 0, 0, 0)))
        # segment_o keeps segment 0 until the frame ends
        self.assertEqual(out[s0 + 7].segment, (9, 0, 0, 0))
        self.assertEqual(out[s0 + 8].segment, (0, 0, 0, 0))

        # a trigger while tripped is refused, in the clock before the trip accepted
        seq = self.ready([self.Seg(duration=2, last=1)])
        out = self.run_seq(seq, 20, enable=1,
                           strobes={601: {"trigger": 1, "trip": 1}, 602: {"trigger": 1},
                                    603: {"trip": 1}})
        self.assertEqual(out[601].events, (1, 0, 0))
        self.assertEqual(out[602].accept, 1)
        self.assertEqual(out[603].events, (0, 1, 0))
        self.assertEqual(seq.count, 1)

        # a mode change clearing enable while a segment plays releases the hold
        seq = self.ready([self.Seg(duration=2, last=1)])
        out = self.run_seq(seq, 16, enable=1, strobes={601: {"trigger": 1}})
        out = self.run_seq(seq, 2, enable=0, strobes={616: {"mode_change": 1}})
        self.assertEqual(out[616].events, (0, 1, 0))
        self.assertEqual((out[616].hold, out[617].hold, out[617].flags[0]), (0, 0, 0))

    def test_swap_rules(self):
        seq = self.ready([self.Seg(duration=1, last=1)])
        seq.pending = 0
        out = self.run_seq(seq, 30, enable=1, strobes={601: {"trigger": 1, "swap": 1},
                                                       602: {"trigger": 1}})
        self.assertEqual(out[601].events, (1, 0, 0))  # no valid half, no swap pending
        self.assertEqual(out[602].accept, 1)
        self.assertEqual((seq.active, seq.valid, seq.pending), (1, 1, 0))
        out = self.run_seq(seq, 40, enable=1, strobes={640: {"trigger": 1, "swap": 1}})
        self.assertEqual(out[640].accept, 1)
        self.assertEqual((seq.active, seq.pending), (1, 1))
        out = self.run_seq(seq, 40, enable=1, strobes={680: {"trigger": 1, "swap": 1}})
        self.assertEqual((seq.active, seq.pending, seq.count), (0, 0, 3))
        # a follower ignores triggers and still takes swaps
        out = self.run_seq(seq, 10, enable=1, follower=1, strobes={712: {"trigger": 1, "swap": 1}})
        self.assertEqual((out[712].events, out[712].accept), ((0, 0, 0), 0))
        self.assertEqual((seq.count, seq.pending), (3, 1))

    def test_clear_and_window(self):
        seq = pulse_seq.PulseSeq()
        out = self.run_seq(seq, 600, enable=1,
                           strobes={0: {"access": (0, 0, 0, 0, 0)}, 7: {"access": (1, 1, 0, 0, 5)},
                                    100: {"swap": 1}, 510: {"trigger": 1}, 511: {"trigger": 1}})
        self.assertEqual(out[5].result, ("read", 0))
        self.assertEqual(out[12].result, ("write", 1))
        self.assertEqual((out[510].status.busy, out[511].status.busy), (1, 0))
        self.assertEqual(out[510].events, (1, 0, 0))
        self.assertEqual(out[511].accept, 1)
        self.assertEqual(out[516].events, (0, 0, 1))  # table cleared, segment 0 reads zero

        seq = pulse_seq.PulseSeq()
        self.run_seq(seq, 520)
        words = self.Seg(amp=0x3FFFF, phase=0x20000, amp_step=7, phase_step=9, duration=0xABCDE,
                         collapse=1, last=1).host_words()
        accesses = [(1, 1, 5, 3, 1), (1, 0, 5, 0, words[0]), (1, 1, 5, 0, words[0]),
                    (1, 1, 9, 1, words[1] | 0xF8000000), (1, 1, 0, 2, words[2] | 0xFFFC0000),
                    (1, 1, 5, 3, words[3]), (0, 1, 5, 0, 0), (0, 1, 5, 1, 0), (0, 1, 5, 2, 0),
                    (0, 1, 5, 3, 0), (1, 1, 6, 3, 77), (0, 1, 6, 3, 0)]
        results = []
        for access in accesses:
            out = self.run_seq(seq, 7, strobes={seq.clock: {"access": access}})
            results += [o.result for o in out.values() if o.result]
        self.assertEqual(results, [("write", 1), ("write", 1)] + [("write", 0)] * 4
                         + [("read", w) for w in words] + [("write", 0), ("read", 77)])
        self.assertEqual(pulse_seq.segment_of(*pulse_seq.ram_words(words)).duration, 0xABCDE)
        self.run_seq(seq, 2, strobes={seq.clock: {"swap": 1}})
        out = self.run_seq(seq, 7, strobes={seq.clock: {"access": (1, 0, 0, 0, 1)}})
        self.assertIn(("write", 1), [o.result for o in out.values()])

    def test_ramp(self):
        step = pulse_seq.ramp_step
        value = (0, 0)
        amps = []
        for _ in range(4):
            value = step(value, (1000, 0, 300, 0))
            amps.append(value[0])
        self.assertEqual(amps, [300, 600, 900, 1000])
        self.assertEqual(step((0, 10), (0, (1 << 18) - 100, 0, 30)), (0, (1 << 18) - 20))
        self.assertEqual(step((0, 0), (0, 1 << 17, 0, 10)), (0, (1 << 18) - 10))
        self.assertEqual(step((0, 5), (0, 5 + (1 << 17), 0, 0)), (0, 5 + (1 << 17)))
        self.assertEqual(step((500, 3), (20, 7, 0, 0)), (20, 7))
        self.assertEqual(step((0, 0), (0x3FFFF, 0x3FFFF, 0x3FFFF, 0x3FFFF)), (0x3FFFF, 0x3FFFF))

        # frame by frame through two segments, then zero after the pulse
        table = [self.Seg(amp=100, phase=1000, amp_step=40, phase_step=0, duration=2),
                 self.Seg(amp=0, phase=(1 << 18) - 5, amp_step=0, phase_step=3, duration=2, last=1)]
        run = pulse_seq.setpoint_sequence(table, [701], first=640, last=760)
        played = [(f.edge, f.amp, f.phase) for f in run.frames if f.segment >= 0]
        self.assertEqual(played, [(711, 40, 1000), (715, 80, 1000), (719, 0, 997),
                                  (723, 0, 994)])
        self.assertEqual([(f.amp, f.phase) for f in run.frames if f.edge > 723], [(0, 0)] * 9)


class PulseLoopTest(unittest.TestCase):
    Seg = pulse_seq.Segment

    @classmethod
    def setUpClass(cls):
        cls.spec = pulse.load_spec()

    def test_timing_table(self):
        # Pulse timing table of the specification: b, S0, first ramp step and first DAC words
        table = [self.Seg(amp=40000, phase=30000, duration=3, last=1)]
        rows = {0: (4, 9, 11, 33, 34), 1: (3, 8, 10, 32, 33), 2: (6, 11, 13, 35, 36), 3: (5, 10, 12, 34, 35)}
        for delay in (0, 5):
            for s in range(2000, 2004):
                row = pulse.timing_row(s, delay, table)
                b, s0, step, iq, ap = rows[s % 4]
                self.assertEqual((row["b"], row["s0"], row["step"], row["iq"], row["ap"]),
                                 (b, s0 + 4 * delay, step + 4 * delay, iq + 4 * delay, ap + 4 * delay))
                self.assertEqual(row["end"], row["s0"] + 4 * 3 - 1)

    def test_dac_columns_follow_the_latencies(self):
        # The first DAC words of a pulse lie a CW latency after the frame that takes the first
        # ramp step, the vector-sum output of clock S0 + 11 and the detector output of S0 + 6.
        table = [self.Seg(amp=1000, duration=4, last=1)]
        row = pulse.timing_row(3001, 0, table)
        self.assertEqual(row["iq"] - row["s0"], 11 - 17 + pulse.LATENCY["iq"])
        self.assertEqual(row["ap"] - row["s0"], 6 - 32 + pulse.LATENCY["ap"])
        self.assertEqual(pulse.timing_row(3001, 0, table, {"iq": 30, "ap": 50})["ap"], row["ap"] - 1)

    def test_open_loop_setpoints(self):
        table = [self.Seg(amp=1000, phase=100, amp_step=300, phase_step=40, duration=3),
                 self.Seg(amp=0, phase=(1 << 18) - 20, duration=2, last=1)]
        first, end, rows = pulse.open_loop_frames("iq", table, 2)
        self.assertEqual((first, end), (16, 19))
        self.assertEqual(rows, [(0, 0)])
        table = [segment.but(duration=segment.duration + 10) for segment in table]
        first, end, rows = pulse.open_loop_frames("iq", table, 2)
        value = (0, 0)
        expected = [(0, 0), (0, 0)]
        for k in range(len(rows) - 2):
            value = pulse_seq.ramp_step(value, table[0 if k < 13 else 1].setpoint)
            expected.append(value)
        self.assertEqual(rows, expected)
        ap_first, ap_end, ap_rows = pulse.open_loop_frames("ap", table, 2)
        self.assertEqual((ap_first, ap_end), (21, end))
        self.assertEqual(ap_rows[1:], expected[2:2 + len(ap_rows) - 1])

    def short_case(self, mode, pulses=2, beam=False):
        case = pulse.loop_case(self.spec, mode)
        case["triggers"] = case["triggers"][:pulses]
        case["clocks"] = case["triggers"][-1] + 4 * self.spec["loop"]["period"]
        case["beam_on"] = [beam] * pulses
        return case

    def test_held_loop_gives_zero_drive(self):
        for mode in ("iq", "ap"):
            case = self.short_case(mode)
            result = pulse.simulate(case, pulse.LATENCY[mode], seed=3)
            held = result["running"] < 0
            dac = result["dac"].reshape(-1, 2)
            self.assertFalse(dac[held].any())
            self.assertTrue(dac[~held].any())
            for s0, end in result["pulses"]:
                first = pulse.dac_edge(pulse.first_frame(mode, s0), pulse.LATENCY[mode])
                self.assertFalse(dac[s0:first].any())
                self.assertTrue(dac[first:end + 1].any())
            # Frames read by the loop outside the pulses form no drive
            frames = np.arange(len(result["formed"]))
            inside = np.zeros(len(frames), dtype=bool)
            for s0, end in result["pulses"]:
                inside |= (4 * frames + pulse.INPUT_CLOCK[mode] >= s0) & (4 * frames + pulse.INPUT_CLOCK[mode] <= end)
            self.assertTrue(np.array_equal(result["formed"], inside))

    def test_pulse_without_beam_reaches_the_flat_top(self):
        group = self.spec["loop"]
        amp = group["table"][1]["amp"]
        radius = np.exp(-2 * np.pi * self.spec["plant"]["half_bw_hz"] / loop.FS)
        for mode in ("iq", "ap"):
            result = pulse.simulate(self.short_case(mode, pulses=1), pulse.LATENCY[mode], seed=3)
            s0, end = result["pulses"][0]
            frames = pulse.window_frames(s0, group["ref_window"], len(result["y"]))
            detected = ddc.cordic_gain() * abs(result["y"][frames].mean())
            self.assertLess(abs(detected - amp), 0.005 * amp, mode)
            stats = pulse.pulse_stats(result, group)[0]
            self.assertLess(stats["rms"], 0.01 * stats["field"])
            # The cavity decays freely after the pulse
            frames_after = (pulse.field_frame(end + group["decay_clocks"]) - pulse.field_frame(end))
            free = radius ** (8 * frames_after)
            self.assertLess(abs(stats["decay_field"] / stats["end_field"] - free), 0.03 * free)

    def test_beam_step_on_the_flat_top(self):
        group = self.spec["loop"]
        case = self.short_case("iq", pulses=1, beam=True)
        quiet = pulse.pulse_stats(pulse.simulate(self.short_case("iq", pulses=1), 30, seed=3), group)[0]
        loaded = pulse.pulse_stats(pulse.simulate(case, 30, seed=3), group)[0]
        self.assertGreater(loaded["peak"], 5 * quiet["peak"])
        self.assertLess(loaded["peak"], 0.1 * loaded["field"])
        # The beam takes its phase from a reference window that ends before it starts.
        case["beam"]["ref_window"] = [group["ref_window"][0], group["beam"]["offset"] + 4]
        with self.assertRaises(ValueError):
            pulse.simulate(case, 30, seed=3)

    def test_feedforward_learns_over_pulses(self):
        spec = dict(self.spec, ff=dict(self.spec["ff"], pulses=4))
        rows = {}
        for learn in (True, False):
            case = pulse.ff_case(spec, learn)
            result = pulse.simulate(case, pulse.LATENCY["iq"], seed=5)
            rows[learn] = [row["rms"] for row in pulse.pulse_stats(result, pulse.ff_window(spec))]
            if learn:
                self.assertEqual(len(result["played"]), 4)
                self.assertFalse(np.abs(result["played"][0]).any())
        self.assertTrue(all(b < 0.9 * a for a, b in zip(rows[True], rows[True][1:])))
        self.assertLess(max(rows[False]) - min(rows[False]), 0.02 * rows[False][0])
        case = pulse.ff_case(spec)
        case["ff"] = dict(case["ff"], delay=case["delay"] + pulse.frames_of(case["table"]))
        with self.assertRaises(ValueError):
            pulse.simulate(case, pulse.LATENCY["iq"])

    def test_group_holds_its_sum_and_followers_decay(self):
        case = pulse.group_case(self.spec)
        case["triggers"] = case["triggers"][:1]
        case["clocks"] = case["triggers"][0] + 4 * self.spec["loop"]["period"]
        case["beam_on"] = [False]
        result = pulse.simulate(case, pulse.LATENCY["iq"], seed=11)
        s0, end = result["pulses"][0]
        frames = pulse.window_frames(s0, self.spec["loop"]["ref_window"], len(result["y"]))
        detected = ddc.cordic_gain() * abs(result["y"][frames].mean())
        self.assertLess(abs(detected - case["table"][1].amp), 0.005 * case["table"][1].amp)
        after = pulse.field_frame(result["running"].shape[0] - 8)
        for k in range(len(case["members"])):
            peak = np.abs(result["envelope"][k]).max()
            self.assertLess(abs(result["envelope"][k, after]), 0.01 * peak)


if __name__ == "__main__":
    unittest.main()
