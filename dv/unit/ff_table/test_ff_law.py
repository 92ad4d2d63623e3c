#!/usr/bin/env python3
import sys
import unittest
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from ub_model import ff_law  # noqa: E402
from ub_model.ff_law import Bank, Channel, Inputs  # noqa: E402

UNITY = 1 << ff_law.GAIN_FRAC


class LearningLaw(unittest.TestCase):
    def test_leak_rounds_halves_away_from_zero(self):
        cases = [(3, 1, 2), (-3, 1, -2), (1, 1, 1), (-1, 1, -1), (5, 2, 1), (6, 2, 2), (-6, 2, -2),
                 (-5, 2, -1), (1 << 13, 14, 1), (-(1 << 13), 14, -1), ((1 << 13) - 1, 14, 0),
                 (12345, 0, 0), (-(1 << 31), 14, -(1 << 17))]
        for value, leak, expected in cases:
            self.assertEqual(ff_law.leak_of(value, leak), expected, (value, leak))

    def test_average_takes_the_floor(self):
        self.assertEqual(ff_law.entry_average([(-1, 3), (0, 4)]), (-1, 3))
        self.assertEqual(ff_law.entry_average([(3, -3), (4, -4), (5, -5), (5, -5)]), (4, -5))

    def test_smoothing_repeats_the_first_entry(self):
        averages = [(4, -4), (8, 1), (0, 2)]
        self.assertEqual(ff_law.entry_error(averages, 0, 1), (5, -3))
        self.assertEqual(ff_law.entry_error(averages, 1, 1), (5, 0))
        self.assertEqual(ff_law.entry_error(averages, 1, 0), (8, 1))

    def test_unit_gain_adds_the_error_in_drive_lsb(self):
        bank = Bank(gain_re=UNITY, gain_im=0)
        self.assertEqual(ff_law.update_entry((10, -10), (1, -2), bank, 0), (10 + 16384, -10 - 32768))
        turned = Bank(gain_re=0, gain_im=UNITY)
        self.assertEqual(ff_law.update_entry((0, 0), (1, -2), turned, 0), (32768, 16384))

    def test_extreme_gain_and_error_exceed_32_bits_before_the_limit(self):
        bank = Bank(gain_re=-32768, gain_im=-32768)
        bound = 0x1FFFF << 14
        self.assertEqual(ff_law.update_entry((0, 0), (-(1 << 18), 0), bank, 0), (bound, bound))

    def test_clamp_flags_hold_the_entry_in_their_direction(self):
        bank = Bank(gain_re=UNITY)
        up = (1, 1)
        self.assertEqual(ff_law.update_entry((100, 100), up, bank, ff_law.CLAMP_I_HIGH),
                         (100, 100 + 16384))
        self.assertEqual(ff_law.update_entry((100, 100), up, bank, ff_law.CLAMP_I_LOW),
                         (100 + 16384, 100 + 16384))
        down = (-1, -1)
        self.assertEqual(ff_law.update_entry((100, 100), down, bank, ff_law.CLAMP_Q_LOW),
                         (100 - 16384, 100))

    def test_limit_bounds_each_component(self):
        bank = Bank(gain_re=UNITY, limit=1)
        self.assertEqual(ff_law.update_entry((0, 0), (2, -2), bank, 0), (16384, -16384))
        self.assertEqual(ff_law.update_entry((5, -5), (0, 0), Bank(limit=0), 0), (0, 0))

    def test_small_table(self):
        # L = 2, A = 1, two frames per entry, no smoothing: entry k takes a_(k+1)
        bank = Bank(length=2, advance=1, entry_log2=1, gain_re=UNITY, leak=1)
        errors = [(9, 9), (9, 9), (1, 2), (2, 3), (-3, 0), (-4, 1), (0, 0), (0, 0)]
        entries, over = ff_law.learn([(10, -11), (0, 7)], errors, [0, 0], bank)
        # a_1 = (1, 2), a_2 = (-4, 0), and a leak of 5 and -6 for entry 0, 0 and 4 for entry 1
        self.assertEqual(entries, [(10 - 5 + 16384, -11 + 6 + 32768), (0 - 0 - 65536, 7 - 4)])
        self.assertIsNone(over)
        _, over = ff_law.learn([(0, 0), (0, 0)], errors, [0, 0], bank.but(err_limit=3))
        self.assertEqual(over, 2)


class PulseTiming(unittest.TestCase):
    def test_frame_zero_is_the_first_phase_3_clock_at_or_after_the_trigger(self):
        for m0 in (0, 5):
            for t in range(4 * m0 + 16, 4 * m0 + 20):
                self.assertEqual(ff_law.first_frame(t), m0)

    def test_phases(self):
        bank = Bank(delay=2, length=3, advance=1, entry_log2=1)
        self.assertEqual(ff_law.pulse_frames(bank), 2 + 5 * 2 + 8)
        phases = [ff_law.phase_of(bank, f) for f in range(ff_law.pulse_frames(bank))]
        self.assertEqual(phases, [ff_law.DELAY] * 2 + [ff_law.PLAY] * 6 + [ff_law.OBSERVE] * 4
                         + [ff_law.TAIL] * 8)

    def test_clean_pulse_timing(self):
        bank = Bank(enable=1, learn=1, length=1, gain_re=UNITY)
        channel = Channel()
        outputs = []
        for clock in range(ff_law.CLEAR_CLOCKS + 200):
            trigger = int(clock == ff_law.CLEAR_CLOCKS + 10)
            error = (7, -7) if clock % 4 == 0 else None
            outputs.append(channel.step(Inputs(trigger=trigger, bank=bank, error=error, clamp=0)))
        t = ff_law.CLEAR_CLOCKS + 10
        m0 = (t - 16) // 4
        frames = 1 + 1 + 8
        last = 4 * (m0 + frames) + 15
        learned = [c for c, out in enumerate(outputs)
                   if any(kind == ff_law.EVENT_LEARNED for kind, _, _ in out.events)]
        self.assertEqual(learned, [last])
        states = [out.status[0] for out in outputs]
        self.assertEqual(states[t], ff_law.IDLE)
        self.assertEqual(states[t + 1], ff_law.PLAY)
        self.assertEqual(states[last], ff_law.TAIL)
        self.assertEqual(states[last + 1], ff_law.IDLE)
        self.assertEqual(outputs[last + 1].status[2], 1)
        self.assertEqual(channel.table[1][0], (7 * 16384, -7 * 16384))
        self.assertEqual([c for c, out in enumerate(outputs) if out.stop], [])


class PulsedOperation(unittest.TestCase):
    START = ff_law.CLEAR_CLOCKS + 10

    def run_channel(self, clocks, inputs_of):
        channel = Channel()
        outputs = [channel.step(inputs_of(clock)) for clock in range(clocks)]
        return channel, outputs

    @staticmethod
    def events(outputs, kind):
        return [c for c, out in enumerate(outputs) if any(e[0] == kind for e in out.events)]

    def test_trigger_needs_the_sequencer(self):
        bank = Bank(enable=1, length=1)
        t = self.START

        def inputs_of(clock):
            return Inputs(trigger=int(clock in (t, t + 100)), pulsed=1,
                          pulse_accept=int(clock == t + 100), bank=bank)
        _, outputs = self.run_channel(t + 110, inputs_of)
        self.assertEqual(self.events(outputs, ff_law.EVENT_REFUSED), [t])
        self.assertEqual(outputs[t + 1].status[4], 0)
        self.assertEqual(outputs[t + 101].status[0], ff_law.PLAY)

    def test_disabled_feedforward_ignores_a_refused_trigger(self):
        t = self.START
        _, outputs = self.run_channel(t + 10, lambda clock: Inputs(
            trigger=int(clock == t), pulsed=1, bank=Bank(enable=0)))
        self.assertEqual(self.events(outputs, ff_law.EVENT_REFUSED), [])

    def test_accept_without_a_trigger_is_no_scenario(self):
        with self.assertRaises(ff_law.ScenarioError):
            Channel().step(Inputs(pulsed=1, pulse_accept=1))

    def test_rf_pulse_timing(self):
        # s mod 4 = 0 gives b = s + 4 and S0 = s + 9 + 4 D, with t = s + 3, one clock later here
        for s in range(4 * 50, 4 * 50 + 4):
            t = s + 3 - 1
            b = s + {0: 4, 1: 3, 2: 6, 3: 5}[s % 4] - 1
            self.assertEqual(ff_law.rf_pulse_end(t, 7, 30), b + 4 * 7 + 5 + 4 * 30 - 1)

    def learning_pulse(self, rf_duration):
        bank = Bank(enable=1, learn=1, length=2, delay=1, advance=1, gain_re=UNITY)
        rf_delay = 2
        t = self.START
        end = ff_law.rf_pulse_end(t, rf_delay, rf_duration)

        def inputs_of(clock):
            return Inputs(trigger=int(clock == t), pulsed=1, pulse_accept=int(clock == t),
                          pulse_end=int(clock == end), bank=bank,
                          error=(5, 5) if clock % 4 == 0 else None, clamp=0)
        channel, outputs = self.run_channel(end + 20, inputs_of)
        fits = ff_law.fits_rf_pulse(bank, rf_delay, rf_duration)
        return channel, outputs, end, fits

    def test_pulse_that_fits_keeps_its_pending_half(self):
        # N = 1 + 4 + 8 = 13 frames against D + sum(d) + 1 = 2 + 10 + 1
        channel, outputs, end, fits = self.learning_pulse(10)
        self.assertTrue(fits)
        self.assertEqual(outputs[end + 1].status[6], 0)
        self.assertEqual(outputs[end + 1].status[2], 1)
        self.assertEqual(self.events(outputs, ff_law.EVENT_DROPPED), [])
        self.assertEqual(len(self.events(outputs, ff_law.EVENT_LEARNED)), 1)

    def test_pulse_one_frame_too_long_is_dropped_in_its_last_clock(self):
        channel, outputs, end, fits = self.learning_pulse(9)
        self.assertFalse(fits)
        self.assertEqual(channel.pulse.end, end)
        self.assertEqual(outputs[end].status[0], ff_law.TAIL)
        self.assertEqual(outputs[end + 1].status[0], ff_law.IDLE)
        self.assertEqual(outputs[end + 1].status[6], ff_law.CAUSE_PULSE)
        self.assertEqual(outputs[end + 1].status[2], 0)
        self.assertEqual(self.events(outputs, ff_law.EVENT_DROPPED), [end])
        self.assertEqual(self.events(outputs, ff_law.EVENT_LEARNED), [])

    def test_rf_pulse_end_stops_play(self):
        bank = Bank(enable=1, length=4, delay=0)
        t = self.START
        m0 = ff_law.first_frame(t)
        end = 4 * m0 + ff_law.VALUE_FIRST + 5
        channel = Channel()
        for clock in range(t):
            channel.step(Inputs(bank=bank))
        channel.table[0][:4] = [(1, 2), (3, 4), (5, 6), (7, 8)]
        outputs = [channel.step(Inputs(trigger=int(c == t), pulsed=1, pulse_accept=int(c == t),
                                       pulse_end=int(c == end), bank=bank))
                   for c in range(t, end + 10)]
        values = [out.value for out in outputs]
        self.assertEqual(values[end - t], (3, 4))
        self.assertEqual(values[end - t + 1:], [(0, 0)] * 9)
        self.assertEqual(channel.cause, ff_law.CAUSE_PULSE)
        self.assertEqual([t + i for i, out in enumerate(outputs) if out.stop], [end])
        self.assertEqual(outputs[end - t].stop, ff_law.CAUSE_PULSE)

    def test_stop_needs_a_running_pulse(self):
        # a trip in the tail's last clock stops the pulse, and one clock later finds it idle
        bank = Bank(enable=1, length=1)
        t = self.START
        for offset in (0, 1):
            channel = Channel()
            for clock in range(t):
                channel.step(Inputs(bank=bank))
            channel.step(Inputs(trigger=1, bank=bank))
            last = channel.pulse.end
            outputs = [channel.step(Inputs(bank=bank, trip=int(c >= last + offset)))
                       for c in range(t + 1, last + 4)]
            stops = [t + 1 + i for i, out in enumerate(outputs) if out.stop]
            self.assertEqual(stops, [] if offset else [last])


if __name__ == "__main__":
    unittest.main()
