#!/usr/bin/env python3
import argparse
import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from gen_ctrl_stim import (GROUP_DEFAULTS, PULSE_DEFAULTS, SEL_DEFAULTS, TABLE_DEFAULTS,  # noqa: E402
                           expand, write_stimulus)

TURN = 1 << 18
HALF_SCALE = 1 << 16
PLANT_GAIN = 0.8
PATH_SHIFTS = (0.0, 170.0)  # degrees, one run each
MOVES_UP = 5
MOVES_DOWN = 7
MOVE_DEGREES = 120.0
START_SLOTS = 40
MOVE_SLOTS = 40
TRIP_SLOTS = 8
RAMP_PHASE_STEP = 2048


def base_slot():
    return {
        "mode": 1, "sp_amp": 50000, "sp_phase": 0, "ramp_amp_step": 1500,
        "ramp_phase_step": RAMP_PHASE_STEP,
        "kp_re": 512, "kp_im": 96, "ki_re": 3000, "ki_im": 500,
        "ap_kp_amp": 384, "ap_kp_phase": 300, "ap_ki_amp": 5700, "ap_ki_phase": 4600,
        "int_limit": HALF_SCALE, "out_limit": HALF_SCALE,
        "trip_set": -1, "trip_clear": -1,
        "gain_re": PLANT_GAIN, "gain_im": 0.0, "rate": 0.3, "open_loop": 0,
        "value_re": 0, "value_im": 0,
        **SEL_DEFAULTS,
        **TABLE_DEFAULTS,
        **GROUP_DEFAULTS,
        **PULSE_DEFAULTS,
    }


def plant_gain(degrees):
    angle = math.radians(degrees)
    return PLANT_GAIN * math.cos(angle), PLANT_GAIN * math.sin(angle)


def setpoint_phase(moves):
    return round(moves * MOVE_DEGREES * TURN / 360.0) % TURN


def scenario():
    # Each segment is (label, number of slots, changes from the previous slot)
    segments = []
    for run, shift in enumerate(PATH_SHIFTS):
        name = f"path{shift:.0f}"
        gain_re, gain_im = plant_gain(shift)
        if run > 0:
            # A trip between runs restarts the loop from zero, as after a re-arm
            segments.append((f"{name}_trip", 1, {"trip_set": 0, "sp_phase": 0,
                                                 "gain_re": gain_re, "gain_im": gain_im}))
            segments.append((f"{name}_tripped", TRIP_SLOTS - 2, {}))
            segments.append((f"{name}_rearm", 1, {"trip_clear": 5}))
        segments.append((f"{name}_start", START_SLOTS, {"sp_phase": 0, "gain_re": gain_re,
                                                        "gain_im": gain_im,
                                                        "ramp_phase_step": RAMP_PHASE_STEP}))
        moves = 0
        for index in range(MOVES_UP):
            moves += 1
            segments.append((f"{name}_up{index + 1}", MOVE_SLOTS,
                             {"sp_phase": setpoint_phase(moves)}))
        # Moves down jump at once, so only the wrapped error picks the way round
        for index in range(MOVES_DOWN):
            moves -= 1
            segments.append((f"{name}_down{index + 1}", MOVE_SLOTS,
                             {"sp_phase": setpoint_phase(moves), "ramp_phase_step": 0}))
    return expand(segments, base_slot())


def main():
    parser = argparse.ArgumentParser(description="Write the phase wrap stimulus.")
    parser.add_argument("-o", "--output", type=Path, required=True)
    args = parser.parse_args()
    write_stimulus(args.output, *scenario())


if __name__ == "__main__":
    main()
