#!/usr/bin/env python3
import argparse
import math
from pathlib import Path

HALF_TURN = 1 << 17
TURN = 1 << 18
FULL = (1 << 17) - 1

# Columns in the order the testbench reads them
BANK_FIELDS = ["mode", "sp_amp", "sp_phase", "ramp_amp_step", "ramp_phase_step",
               "kp_re", "kp_im", "ki_re", "ki_im", "ap_kp_amp", "ap_kp_phase",
               "ap_ki_amp", "ap_ki_phase", "int_limit", "out_limit",
               "sel_phase", "sel_delay", "sel_min_amp"]
PLANT_FIELDS = ["trip_set", "trip_clear", "gain_re", "gain_im", "rate", "open_loop",
                "value_re", "value_im", "detune", "sel_freq", "freq_random",
                "table_i", "table_q", "table_spread", "follower", "own_gain", "own_turn",
                "pulsed", "play_mask", "seg_amp", "seg_phase", "seg_amp_step", "seg_phase_step"]
# Defaults of the fields that only SEL reads, shared with the other stimulus generators
SEL_DEFAULTS = {"sel_phase": 0, "sel_delay": 0, "sel_min_amp": 2000, "detune": 0.0,
                "sel_freq": 0, "freq_random": 0}
# The feedforward table value in 2^-14 drive LSB, off by default. A spread of
# -1 draws every 32-bit value. The table plays in I/Q mode only, as the unit
# that feeds it does.
TABLE_UNIT = 1 << 14
TABLE_DEFAULTS = {"table_i": 0, "table_q": 0, "table_spread": 0}
TABLE_OFF = dict(TABLE_DEFAULTS)
# A standalone channel: not a follower, and its own cavity is the sum (gain 1, no turn)
GROUP_DEFAULTS = {"follower": 0, "own_gain": 1.0, "own_turn": 0.0}
# CW: not in pulsed operation and no segment playing. Bit f of the mask plays the
# segment in the loop frame of clocks 16j + 4f + 1 to 16j + 4f + 4 of the slot.
PULSE_DEFAULTS = {"pulsed": 0, "play_mask": 0, "seg_amp": 0, "seg_phase": 0, "seg_amp_step": 0,
                  "seg_phase_step": 0}
ALL_FRAMES = 0b1111


def default_slot():
    return {
        "mode": 0, "sp_amp": 0, "sp_phase": 0, "ramp_amp_step": 1500, "ramp_phase_step": 800,
        "kp_re": 512, "kp_im": 96, "ki_re": 3000, "ki_im": 500,
        "ap_kp_amp": 400, "ap_kp_phase": 300, "ap_ki_amp": 2500, "ap_ki_phase": 2000,
        "int_limit": FULL, "out_limit": FULL,
        "trip_set": -1, "trip_clear": -1,
        "gain_re": 0.75, "gain_im": 0.25, "rate": 0.3, "open_loop": 0,
        "value_re": 0, "value_im": 0,
        **SEL_DEFAULTS,
        **TABLE_DEFAULTS,
        **GROUP_DEFAULTS,
        **PULSE_DEFAULTS,
    }


def rearm_segments():
    # Re-arms in I/Q mode in every loop frame phase (slot offset 9 is loop phase
    # 0), four with zero ramp steps and one with steps
    cases = [(8, 0, 0), (9, 0, 0), (10, 0, 0), (11, 0, 0), (11, 3000, 4000)]
    segments = []
    for index, (offset, amp_step, phase_step) in enumerate(cases):
        name = f"phase{(offset - 1) % 4}_{index}"
        segments += [
            (f"trip_{name}", 1, {"trip_set": 2, "ramp_amp_step": amp_step,
                                 "ramp_phase_step": phase_step}),
            (f"tripped_{name}", 2, {}),
            (f"rearm_{name}", 1, {"trip_clear": offset}),
            (f"after_{name}", 12, {}),
        ]
    # A trip of three clocks, shorter than a frame's way through the loop
    segments += [("short_trip", 1, {"trip_set": 2, "trip_clear": 5}), ("after_short_trip", 12, {})]
    return segments


def blip_segments():
    # Trips of one clock with the re-arm in the next, in every frame phase of
    # each mode. In amplitude/phase mode some fall while a drive is in the
    # polar to I/Q conversion.
    segments = []
    for mode, name, offsets in ((0, "iq", (3, 6, 9, 12)), (1, "ap", (3, 4, 5, 6, 8, 13))):
        segments.append((f"to_{name}_blips", 30, {"mode": mode}))
        for offset in offsets:
            segments += [
                (f"blip_{name}_{offset}", 1, {"trip_set": offset, "trip_clear": offset + 1}),
                (f"after_blip_{name}_{offset}", 8, {}),
            ]
    segments.append(("to_iq_after_blips", 25, {"mode": 0}))
    return segments


def sel_blip_segments():
    # Trips of one clock in SEL, some while a SEL drive is in the conversion
    segments = [("to_sel_blips", 30, {"mode": 2})]
    for offset in (3, 4, 5, 6, 8, 13):
        segments += [
            (f"blip_sel_{offset}", 1, {"trip_set": offset, "trip_clear": offset + 1}),
            (f"after_blip_sel_{offset}", 8, {}),
        ]
    return segments


def still_offset(own_turn=0.0):
    # The plant turns the phase by its gain's angle, and the own cavity by its
    # turn from the sum, so this offset holds the self-excited loop still
    return round(-(math.atan2(0.25, 0.75) + own_turn) * TURN / (2 * math.pi)) % TURN


def sel_segments():
    still = still_offset()
    return [
        # Open-loop phase step for the latency, as in the locked modes
        ("latency_sel", 8, {"mode": 2, "ramp_phase_step": 0, "sel_phase": 0}),
        ("latency_sel_step", 6, {"value_re": 5000, "value_im": 40000}),
        ("sel_prep_ap", 60, {"mode": 1, "open_loop": 0, "value_re": 0, "value_im": 0,
                             "ki_re": 3000, "ki_im": 500, "ap_ki_amp": 2500,
                             "ap_ki_phase": 2000, "sp_amp": 60000, "sp_phase": 20000,
                             "ramp_phase_step": 800, "sel_phase": still}),
        ("ap_to_sel", 40, {"mode": 2}),
        ("sel_offset_ramp", 30, {"sel_phase": (still + 30000) % TURN}),
        ("sel_delay_term", 20, {"sel_freq": 1234567, "sel_delay": 3000}),
        ("sel_negative_freq", 10, {"sel_freq": -987654321, "sel_delay": 65535}),
        ("sel_random_freq", 20, {"freq_random": 1, "sel_delay": 40000}),
        ("sel_not_live", 15, {"sel_min_amp": 250000}),
        ("sel_live_again", 30, {"sel_min_amp": 2000, "freq_random": 0, "sel_freq": 0,
                                "sel_delay": 0, "sel_phase": still}),
        ("sel_jump", 20, {"ramp_phase_step": 0, "sel_phase": (still - 5000) % TURN}),
        ("sel_back", 30, {"ramp_phase_step": 800, "sel_phase": still}),
        *sel_landing_segments(still),
        ("sel_to_iq", 60, {"mode": 0}),
        ("iq_to_sel", 30, {"mode": 2}),
        # The plant turns by 0.15 rad per frame, so the locked cavity sits about 27
        # degrees off resonance when SEL takes over
        ("sel_to_ap", 60, {"mode": 1, "detune": 0.15}),
        ("ap_to_sel_again", 30, {"mode": 2}),
        # A start from zero field after a trip, first below the live threshold
        ("sel_trip", 1, {"trip_set": 2, "sel_phase": 100000, "sel_min_amp": 20000,
                         "detune": 0.0}),
        ("sel_tripped", 6, {}),
        ("sel_rearm", 1, {"trip_clear": 9}),
        ("sel_after_rearm", 40, {}),
        *sel_blip_segments(),
        ("sel_to_iq_before_end", 59, {"mode": 0, "sel_phase": still, "sel_min_amp": 2000}),
        # An entry frame that is not live takes SEL_PHASE and holds it. The entry
        # frame reads the bank before the commit, so the threshold lands a slot ahead.
        ("iq_not_live_threshold", 1, {"sel_min_amp": 250000}),
        ("iq_to_sel_not_live", 10, {"mode": 2}),
        ("sel_live_end", 20, {"sel_min_amp": 2000}),
        ("sel_to_iq_end", 25, {"mode": 0}),
    ]


def table_segments():
    # The table joins the I/Q sum with its 14 fraction bits, first as a steady
    # offset, then new in every frame, then against a low output limit in
    # both directions and at the ends of its range. The table is switched off
    # before the next switch into I/Q mode, so the bumpless checks hold.
    return [
        ("iq_table", 15, {"table_i": 3000 * TABLE_UNIT + 5, "table_q": -2000 * TABLE_UNIT - 7}),
        ("iq_table_random", 20, {"table_spread": 400 * TABLE_UNIT}),
        ("iq_table_high", 15, {"out_limit": 40000, "int_limit": 40000,
                               "table_i": 60000 * TABLE_UNIT, "table_q": 30000 * TABLE_UNIT,
                               "table_spread": 20000 * TABLE_UNIT}),
        ("iq_table_low", 15, {"table_i": -60000 * TABLE_UNIT, "table_q": -30000 * TABLE_UNIT}),
        ("iq_table_full_range", 10, {"table_spread": -1}),
        ("iq_table_off", 20, {**TABLE_OFF, "out_limit": FULL, "int_limit": FULL}),
    ]


def landing_segments():
    # Open loop in I/Q mode, so the error and its increment hold steady. The
    # windup clamps both components against OUT_LIMIT from any start, with
    # INT_LIMIT bounding the integrator. OUT_LIMIT and KI then change in every
    # slot, and each bank lands in the clock that reads a frame's input. The
    # sum of the frame before a landing lies between the two limits, and before
    # every rise of the limit its increment pushes outwards, so the frame's own
    # limit decides the anti-windup. INT_LIMIT changes last, with the integrator
    # at its clamp. The first error pushes I high and Q low, the second I low
    # and Q high.
    segments = []
    for name, value in (("high", (20000, 30000)), ("low", (80000, -30000))):
        segments.append((f"landing_{name}_windup", 8,
                         {"open_loop": 1, "value_re": value[0], "value_im": value[1],
                          "sp_amp": 40000, "sp_phase": 0, "ramp_amp_step": 0,
                          "ramp_phase_step": 0, "out_limit": 40000, "int_limit": 30000,
                          "ki_re": 6000, "ki_im": 1000}))
        for index in range(4):
            segments += [
                (f"landing_{name}_out_up_{index}", 1,
                 {"out_limit": 50000, "int_limit": 36000, "ki_re": 1000, "ki_im": 170}),
                (f"landing_{name}_out_down_{index}", 1,
                 {"out_limit": 40000, "ki_re": -1000, "ki_im": -170}),
            ]
        segments.append((f"landing_{name}_int_start", 4,
                         {"out_limit": FULL, "int_limit": 20000, "ki_re": 3000, "ki_im": 500}))
        for index in range(3):
            segments += [
                (f"landing_{name}_int_up_{index}", 1, {"int_limit": 26000}),
                (f"landing_{name}_int_down_{index}", 1, {"int_limit": 20000}),
            ]
    segments.append(("landing_end", 25, {"open_loop": 0, "value_re": 0, "value_im": 0,
                                         "sp_amp": 60000, "sp_phase": 200000,
                                         "ramp_amp_step": 1500, "ramp_phase_step": 600,
                                         "int_limit": FULL}))
    return segments


def frame_landing_segments(mode, name, sel_fields=None):
    # Open loop in amplitude/phase mode or SEL, so the errors hold steady, and a
    # bank lands in every slot. A slot is four frames, so each landing falls in
    # clock 4m + 32, 4m + 36 and 4m + 40 of three frames in flight. The gains
    # alternate first with the limits out of reach, then OUT_LIMIT with the
    # amplitude above both values, then INT_LIMIT with the integrator at its
    # clamp. The phase gains alternate throughout, and in SEL so do the fields
    # of the drive phase, with SEL_MIN_AMP on either side of the cavity.
    gains = ({"ap_kp_amp": 400, "ap_kp_phase": 300, "ap_ki_amp": 2500, "ap_ki_phase": 2000},
             {"ap_kp_amp": 900, "ap_kp_phase": -700, "ap_ki_amp": 1000, "ap_ki_phase": -2500})
    sel_fields = sel_fields or ({}, {})
    segments = [(f"{name}_windup", 6,
                 {"mode": mode, "open_loop": 1, "value_re": 40000, "value_im": 0,
                  "sp_amp": 60000, "sp_phase": 20000, "ramp_amp_step": 0,
                  "ramp_phase_step": 0, "out_limit": FULL, "int_limit": 56000,
                  **gains[0], **sel_fields[0]})]
    parts = (("gains", 6, lambda k: {**gains[k % 2], "out_limit": FULL, "int_limit": FULL}),
             ("out", 8, lambda k: {**gains[0], "ap_kp_phase": gains[k % 2]["ap_kp_phase"],
                                   "ap_ki_phase": gains[k % 2]["ap_ki_phase"],
                                   "out_limit": (60000, 70000)[k % 2], "int_limit": 65000}),
             ("int", 8, lambda k: {"ap_kp_phase": gains[k % 2]["ap_kp_phase"],
                                   "ap_ki_phase": gains[k % 2]["ap_ki_phase"],
                                   "out_limit": FULL, "int_limit": (50000, 56000)[k % 2]}))
    for part, count, fields in parts:
        for index in range(count):
            changes = {**fields(index + 1), **sel_fields[(index + 1) % 2]}
            segments.append((f"{name}_{part}_{index}", 1, changes))
    return segments


def ap_landing_segments():
    return [*frame_landing_segments(1, "ap_landing"),
            ("ap_landing_end", 30, {"open_loop": 0, "value_re": 0, "value_im": 0,
                                    "sp_amp": 70000, "sp_phase": 200000, "ramp_amp_step": 1500,
                                    "ramp_phase_step": 800, "out_limit": FULL,
                                    "int_limit": FULL, "ap_kp_amp": 400, "ap_kp_phase": 300,
                                    "ap_ki_amp": 2500, "ap_ki_phase": 2000})]


def sel_landing_segments(still):
    # The cavity's detector amplitude is G 40000, about 32,935. A random SEL_FREQ
    # gives every frame its own delay term, so a live frame and a held one differ.
    # A trip ends with a re-arm in clock 1 of a slot, so the fresh frame after it
    # reads its bank in the clock before the landing.
    sel_fields = ({"sel_min_amp": 20000, "sel_phase": (still + 40000) % TURN,
                   "ramp_phase_step": 700, "sel_delay": 40000, "freq_random": 1},
                  {"sel_min_amp": 45000, "sel_phase": (still - 40000) % TURN,
                   "ramp_phase_step": 2000, "sel_delay": 15000, "freq_random": 1})
    return [*frame_landing_segments(2, "sel_landing", sel_fields),
            ("sel_landing_trip", 1, {"trip_set": 6, **sel_fields[1]}),
            ("sel_landing_tripped", 2, {**sel_fields[0]}),
            ("sel_landing_rearm", 1, {"trip_clear": 1, **sel_fields[1]}),
            ("sel_landing_after_rearm", 1, {**sel_fields[0]}),
            ("sel_landing_after_rearm_1", 1, {**sel_fields[1]}),
            ("sel_landing_end", 40, {"open_loop": 0, "value_re": 0, "value_im": 0,
                                     "sp_amp": 60000, "sp_phase": 20000, "ramp_amp_step": 1500,
                                     "ramp_phase_step": 800, "out_limit": FULL,
                                     "int_limit": FULL, "ap_kp_amp": 400, "ap_kp_phase": 300,
                                     "ap_ki_amp": 2500, "ap_ki_phase": 2000, "sel_min_amp": 2000,
                                     "freq_random": 0, "sel_freq": 0, "sel_delay": 0,
                                     "sel_phase": still})]


def group_segments():
    # The own cavity apart from the sum, in amplitude and phase, so that a loop
    # reading the wrong one is caught. The gains straddle SEL_MIN_AMP in turn, so
    # that the live test is caught too.
    turn = 0.35
    apart = {"own_gain": 0.7, "own_turn": turn}
    # A leader's drive holds a follower's sum up, so the plant has a value then
    leader = {"value_re": 30000, "value_im": 10000}
    alone = {"value_re": 0, "value_im": 0}
    return [
        ("iq_own_apart", 15, {"mode": 0, "sp_amp": 60000, "sp_phase": 20000, **apart}),
        ("ap_own_apart", 30, {"mode": 1}),
        ("sel_own_apart", 40, {"mode": 2, "sel_phase": still_offset(turn)}),
        ("sel_live_by_own", 15, {"own_gain": 1.5, "sel_min_amp": 75000}),
        ("sel_live_by_sum", 15, {"own_gain": 0.5, "sel_min_amp": 45000}),
        ("sel_own_apart_again", 20, {"own_gain": 0.7, "sel_min_amp": 2000}),
        # Followers in every mode, joining and leaving without a commit
        ("sel_follower", 6, {"follower": 1, **leader}),
        ("sel_leave_group", 40, {"follower": 0, **alone}),
        ("sel_to_ap_in_group", 30, {"mode": 1}),
        ("ap_follower", 6, {"follower": 1, **leader}),
        ("ap_leave_group", 40, {"follower": 0, **alone}),
        ("ap_to_iq_in_group", 30, {"mode": 0}),
        ("iq_follower", 6, {"follower": 1, **leader}),
        ("iq_leave_group", 30, {"follower": 0, **alone}),
        # The role and the mode change in one clock
        ("iq_follower_to_ap", 6, {"follower": 1, "mode": 1, **leader}),
        ("leave_group_to_sel", 40, {"follower": 0, "mode": 2, **alone}),
        # A trip across the role change: tripped, then a follower, the trip
        # cleared while a follower, and the loop starting when it leaves
        ("sel_trip_in_group", 1, {"trip_set": 4}),
        ("sel_tripped_follower", 4, {"follower": 1, **leader}),
        ("sel_follower_rearm", 1, {"trip_clear": 6}),
        ("sel_follower_after_rearm", 4, {}),
        ("sel_leave_group_again", 30, {"follower": 0, **alone}),
        # A follower that leaves while tripped starts on the re-arm
        ("iq_follower_again", 6, {"mode": 0, "follower": 1, **leader}),
        ("iq_follower_trip", 1, {"trip_set": 7}),
        ("iq_leave_group_tripped", 3, {"follower": 0, **alone}),
        ("iq_rearm_after_group", 1, {"trip_clear": 10}),
        ("group_end", 25, {"own_gain": 1.0, "own_turn": 0.0, "sel_phase": still_offset()}),
    ]


def pulse_segments():
    # Pulses seen by the controller: the loop held between them, each segment
    # starting and each pulse ending in every loop frame of a slot, a segment
    # whose steps follow the target at once and one half a turn from zero, a
    # trip and a mode change stopping a pulse, pulsed operation ending while a
    # segment plays and while idle, and a follower of a pulsed leader.
    first = {"seg_amp": 50000, "seg_phase": 100000, "seg_amp_step": 4000, "seg_phase_step": 3000}
    flat = {"seg_amp": 70000, "seg_phase": 90000, "seg_amp_step": 0, "seg_phase_step": 0}
    across = {"seg_amp": 30000, "seg_phase": 240000, "seg_amp_step": 2500, "seg_phase_step": 5000}
    half = {"seg_amp": 40000, "seg_phase": 1 << 17, "seg_amp_step": 0, "seg_phase_step": 2000}
    leader = {"value_re": 30000, "value_im": 10000}
    alone = {"value_re": 0, "value_im": 0}
    segments = [("pulse_iq_enable", 3, {"mode": 0, "pulsed": 1, "play_mask": 0, **first})]
    for mode, name in ((0, "iq"), (1, "ap")):
        if mode == 1:
            # A new mode with pulsed operation on stops the pulse and holds the loop
            segments += [(f"pulse_{name}_before_mode", 6, {"play_mask": ALL_FRAMES, **first}),
                         (f"pulse_{name}_mode_change", 3, {"mode": mode}),
                         (f"pulse_{name}_after_mode", 2, {"play_mask": 0})]
        segments += [
            (f"pulse_{name}_start_frame_2", 1, {"play_mask": 0b1100, **first}),
            (f"pulse_{name}_fill", 8, {"play_mask": ALL_FRAMES}),
            (f"pulse_{name}_flat", 12, flat),
            (f"pulse_{name}_end_frame_1", 1, {"play_mask": 0b0011, **across}),
            (f"pulse_{name}_idle_1", 4, {"play_mask": 0}),
            (f"pulse_{name}_start_frame_0", 6, {"play_mask": ALL_FRAMES, **half}),
            (f"pulse_{name}_end_frame_2", 1, {"play_mask": 0b0111}),
            (f"pulse_{name}_idle_2", 3, {"play_mask": 0}),
            (f"pulse_{name}_start_frame_1", 1, {"play_mask": 0b1110, **first}),
            (f"pulse_{name}_run_1", 6, {"play_mask": ALL_FRAMES}),
            (f"pulse_{name}_end_frame_0", 1, {"play_mask": 0b0001}),
            (f"pulse_{name}_idle_3", 3, {"play_mask": 0}),
            (f"pulse_{name}_start_frame_3", 1, {"play_mask": 0b1000, **across}),
            (f"pulse_{name}_run_3", 6, {"play_mask": ALL_FRAMES}),
            (f"pulse_{name}_end_frame_3", 3, {"play_mask": 0}),
            # A trip stops the pulse, and the re-arm leaves the loop held until a segment plays
            (f"pulse_{name}_before_trip", 6, {"play_mask": ALL_FRAMES, **first}),
            (f"pulse_{name}_trip", 1, {"trip_set": 6}),
            (f"pulse_{name}_tripped", 3, {"play_mask": 0}),
            (f"pulse_{name}_rearm", 1, {"trip_clear": 3}),
            (f"pulse_{name}_after_rearm", 3, {}),
            # A settled flat top, then pulsed operation ends while the segment plays
            (f"pulse_{name}_settle", 30, {"play_mask": ALL_FRAMES, **flat}),
            (f"pulse_{name}_exit_running", 40, {"pulsed": 0, "play_mask": 0}),
            # Held at once from CW, then started from zero as after a re-arm
            (f"pulse_{name}_enable_again", 4, {"pulsed": 1}),
            (f"pulse_{name}_exit_idle", 30, {"pulsed": 0}),
            (f"pulse_{name}_enable_last", 2, {"pulsed": 1}),
        ]
    segments += [
        # A follower of a pulsed leader is held as a follower, and once it leaves
        # the group its own pulsed operation holds it until a segment plays
        ("pulse_follower", 4, {"follower": 1, "play_mask": ALL_FRAMES, **first, **leader}),
        ("pulse_leave_group", 3, {"follower": 0, "play_mask": 0, **alone}),
        ("pulse_after_group", 8, {"play_mask": ALL_FRAMES}),
        ("pulse_after_group_idle", 2, {"play_mask": 0}),
        ("pulse_end", 20, {"pulsed": 0, "play_mask": 0}),
        ("pulse_end_iq", 25, {"mode": 0}),
    ]
    return segments


def scenario():
    # Each segment is (label, number of slots, changes from the previous slot)
    segments = [
        ("iq_start", 30, {"sp_amp": 60000, "sp_phase": 20000}),
        ("iq_step", 20, {"sp_amp": 80000}),
        ("iq_half_turn", 60, {"sp_phase": 20000 + HALF_TURN, "ramp_phase_step": 600}),
        ("to_ap", 30, {"mode": 1}),
        ("ap_step", 25, {"sp_amp": 70000, "sp_phase": 90000}),
        ("ap_wrap", 25, {"sp_phase": 200000}),
        *ap_landing_segments(),
        ("to_iq", 25, {"mode": 0}),
        ("windup", 25, {"gain_re": 0.15, "gain_im": 0.0, "out_limit": 40000, "int_limit": 40000,
                        "sp_amp": 90000}),
        ("unwind", 20, {"sp_amp": 5000, "ramp_amp_step": 0}),
        ("recover", 15, {"gain_re": 0.75, "gain_im": 0.25, "out_limit": FULL,
                         "int_limit": FULL, "sp_amp": 60000, "ramp_amp_step": 1500}),
        *table_segments(),
        *landing_segments(),
        # Trip in the clock of a commit that switches to amplitude/phase mode
        ("trip_switch", 1, {"mode": 1, "trip_set": 0}),
        ("tripped", 8, {"trip_set": -1}),
        ("rearm", 1, {"trip_clear": 5}),
        ("after_rearm", 30, {"trip_clear": -1}),
        ("to_iq_again", 20, {"mode": 0}),
        *rearm_segments(),
        *blip_segments(),
        # Open-loop steps for the latency, with the integrators off
        ("latency_iq", 6, {"ki_re": 0, "ki_im": 0, "open_loop": 1, "value_re": 20000,
                           "value_im": -5000}),
        ("latency_iq_step", 6, {"value_re": 30000}),
        ("latency_ap", 8, {"mode": 1, "ap_ki_amp": 0, "ap_ki_phase": 0}),
        ("latency_ap_step", 6, {"value_re": 40000}),
        *sel_segments(),
        *group_segments(),
        *pulse_segments(),
    ]
    return expand(segments, default_slot())


def expand(segments, slot):
    """One row a slot from segments of (label, number of slots, changes from the previous
    slot), and the label of the first row of each segment. A trip set or cleared in a
    segment's first slot is not repeated in the slots after it."""
    rows = []
    labels = []
    for label, count, changes in segments:
        slot = dict(slot)
        slot.update(changes)
        for index in range(count):
            row = dict(slot)
            if index > 0:
                row["trip_set"] = -1
                row["trip_clear"] = -1
            rows.append(row)
            labels.append(label if index == 0 else "")
        slot["trip_set"] = -1
        slot["trip_clear"] = -1
    return rows, labels


def column(value):
    # The testbench reads reals with %f, so never write an exponent
    return f"{value:.9f}" if isinstance(value, float) else str(value)


def write_stimulus(output, rows, labels):
    """The stimulus file, one line a slot, and beside it the first slot of every segment."""
    lines = [" ".join(column(row[name]) for name in BANK_FIELDS + PLANT_FIELDS) for row in rows]
    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text("\n".join(lines) + "\n")
    segments = output.with_suffix(".segments")
    segments.write_text("".join(f"{index} {label}\n" for index, label in enumerate(labels) if label))


def main():
    parser = argparse.ArgumentParser(description="Write the controller unit stimulus.")
    parser.add_argument("-o", "--output", type=Path, required=True)
    args = parser.parse_args()
    write_stimulus(args.output, *scenario())


if __name__ == "__main__":
    main()
