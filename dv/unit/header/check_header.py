#!/usr/bin/env python3

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))

SIZED = re.compile(r"^(\d+)?'([hdbo])([0-9a-fA-F_xz]+)$")
LOCALPARAM = re.compile(r"^\s*localparam\s+(?:int\s+unsigned|int|logic(?:\s*\[[^\]]+\])?)\s+"
                        r"(\w+)\s*=\s*([^;]+);")
ENUM_ITEM = re.compile(r"^\s*((?:CAUSE|MODE|FF|VS|CAPTURE|PULSE)_\w+)\s*=\s*([^,\s]+)\s*,?")
STRUCT_FIELD = re.compile(r"^\s*logic\s+(\w+)\s*;")
STRUCT_VECTOR = re.compile(r"^\s*logic\s*(?:\[([^:\]]+):([^\]]+)\])?\s*(\w+)\s*;")
OTHER_PACKAGE = re.compile(r"^ub_pkg::(\w+)$")
DEFINE = re.compile(r"^#define\s+(\w+)(\((\w)\))?\s+(.+?)\s*$")

# e, h, j and w take the package's entry, half, segment and word counts
ARG_RANGE = {"k": 6, "t": 3, "i": 13, "e": 0, "h": 0, "j": 0, "w": 0}

# Header names of the feedforward states (ff_state_e) and causes (ff_cause_t fields)
FF_STATES = {"IDLE": "FF_IDLE", "DELAY": "FF_DELAY", "PLAY": "FF_PLAY", "OBSERVE": "FF_OBSERVE",
             "TAIL": "FF_TAIL"}
FF_CAUSES = {"trip": "TRIP", "mode": "MODE", "hold": "HOLD", "err_limit": "ERR_LIMIT",
             "clear": "CLEAR", "disabled": "DISABLE", "ratio": "RATIO", "pulse": "PULSE"}

# Header names of the pulse sequencer states (pulse_state_e)
PULSE_STATES = {"IDLE": "PULSE_IDLE", "DELAY": "PULSE_DELAY", "SEGMENT": "PULSE_SEGMENT"}

# Header names of the vector-sum roles (vs_role_e), capture sources (capture_source_e) and
# trip causes (trip_cause_e)
VS_ROLES = {"STANDALONE": "VS_STANDALONE", "LEADER": "VS_LEADER", "FOLLOWER": "VS_FOLLOWER",
            "INVALID": "VS_INVALID"}
CAPTURE_SOURCES = {"CAVITY": "CAPTURE_CAVITY", "FORWARD": "CAPTURE_FORWARD",
                   "DRIVE": "CAPTURE_DRIVE", "SUM": "CAPTURE_SUM"}
TRIP_CAUSES = ("INTERLOCK", "COLLAPSE", "FORWARD", "GROUP")


class Failure(Exception):
    pass


def literal(text, known, other=None):
    text = text.strip().split("//")[0].strip()
    match = OTHER_PACKAGE.match(text)
    if match and other is not None:
        return other.get(match.group(1))
    match = SIZED.match(text)
    if match:
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2)]
        return int(match.group(3).replace("_", ""), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    # small integer expressions of earlier parameters
    if re.fullmatch(r"[\w\s+\-*()]+", text):
        names = re.findall(r"[A-Za-z_]\w*", text)
        if all(n in known for n in names):
            return eval(text, {"__builtins__": {}}, dict(known))
    return None


def parse_package(path, strict, other=None):
    values = {}
    unparsed = []
    in_function = False
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            stripped = line.strip()
            if stripped.startswith("function"):
                in_function = True
            if in_function:
                if stripped.startswith("endfunction"):
                    in_function = False
                continue
            if "localparam" in stripped:
                match = LOCALPARAM.match(line)
                value = literal(match.group(2), values, other) if match else None
                if value is None:
                    unparsed.append(f"{path}:{number}: {stripped}")
                    continue
                values[match.group(1)] = value
                continue
            match = ENUM_ITEM.match(line)
            if match:
                value = literal(match.group(2), values)
                if value is not None:
                    values[match.group(1)] = value
    if strict and unparsed:
        raise Failure("unparsed package lines:\n  " + "\n  ".join(unparsed))
    return values


def struct_lines(path, name):
    """The field lines of a packed struct, without comments and blank lines."""
    with open(path) as handle:
        text = handle.read()
    match = re.search(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*" + name + r"\s*;", text)
    if not match:
        raise Failure(f"struct {name} not found in {path}")
    lines = (line.split("//")[0] for line in match.group(1).splitlines())
    return [line for line in lines if line.strip()]


def struct_bits(path, name):
    """Bit position of every single-bit field of a packed struct, the last field at bit 0."""
    fields = []
    for line in struct_lines(path, name):
        field_match = STRUCT_FIELD.match(line)
        if not field_match:
            raise Failure(f"{name}: field is not a single bit: {line.strip()}")
        fields.append(field_match.group(1))
    return {field: len(fields) - 1 - n for n, field in enumerate(fields)}


def struct_layout(path, name, values):
    """(lsb, width) of every logic field of a packed struct, and the struct width."""
    fields = []
    for line in struct_lines(path, name):
        field_match = STRUCT_VECTOR.match(line)
        if not field_match:
            raise Failure(f"{name}: field is not a logic vector: {line.strip()}")
        high, low, field_name = field_match.groups()
        width = 1
        if high is not None:
            high_value, low_value = literal(high, values), literal(low, values)
            if high_value is None or low_value is None:
                raise Failure(f"{name}: unparsed range of {field_name}")
            width = high_value - low_value + 1
        fields.append((field_name, width))
    layout = {}
    lsb = 0
    for field_name, width in reversed(fields):
        layout[field_name] = (lsb, width)
        lsb += width
    return layout, lsb


class Tracker:
    """Parameter lookup that records which names were used."""

    def __init__(self, values, label):
        self.values = values
        self.label = label
        self.used = set()

    def __getitem__(self, name):
        if name not in self.values:
            raise Failure(f"{self.label} has no parameter {name}")
        self.used.add(name)
        return self.values[name]


def parse_header(path):
    macros = []
    with open(path) as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    for number, line in enumerate(text.splitlines(), 1):
        line = line.strip()
        if not line or line in ("#endif",) or line.startswith("#ifndef"):
            continue
        if re.fullmatch(r"#define\s+UB_LLRF_REGS_H", line):
            continue
        match = DEFINE.match(line)
        if not match:
            raise Failure(f"{path}:{number}: unparsed line: {line}")
        macros.append((match.group(1), match.group(3)))
    return macros


# The header is compiled and every macro printed, so the values are the ones a C compiler sees
def evaluate_header(path, macros, build, compiler):
    names = []
    lines = ["#include <stdio.h>", f'#include "{path}"', "int main(void) {"]
    for name, arg in macros:
        uses = [f"{name}({n})" for n in range(ARG_RANGE[arg])] if arg else [name]
        for use in uses:
            names.append(use)
            lines.append(f'  printf("%s %lu\\n", "{use}", (unsigned long)({use}));')
    lines += ["  return 0;", "}"]
    source = os.path.join(build, "print_regs.c")
    program = os.path.join(build, "print_regs")
    with open(source, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", "-O0",
                    "-o", program, source], check=True)
    output = subprocess.run([program], check=True, capture_output=True, text=True).stdout
    values = {}
    for line in output.splitlines():
        name, value = line.rsplit(" ", 1)
        values[name] = int(value)
    if set(values) != set(names):
        raise Failure("the header program did not print every macro")
    return values


def bit(n):
    return 1 << n


def field(lsb, width):
    return ((1 << width) - 1) << lsb


def expected_values(reg, base):
    """Header value of every macro, derived from the packages."""
    e = {}
    max_channels = base["MAX_CHANNELS"]
    max_inputs = base["MAX_INPUTS"]
    word = reg["DATA_W"] // 8

    e["UB_ID_VALUE"] = reg["ID_VALUE"]
    e["UB_REVISION"] = reg["REVISION"]
    e["UB_CAPTURE_WAIT_STATES"] = reg["CAPTURE_WAIT_STATES"]
    e["UB_CAPTURE_WORDS"] = base["CAPTURE_DEPTH"]
    e["UB_FF_TABLE_WAIT_STATES"] = reg["FF_TABLE_WAIT_STATES"]
    e["UB_FF_TABLE_ENTRIES"] = base["FF_ENTRIES"]
    e["UB_PULSE_TABLE_WAIT_STATES"] = reg["PULSE_TABLE_WAIT_STATES"]
    e["UB_PULSE_SEGMENTS"] = base["PULSE_SEGMENTS"]

    e["UB_GLOBAL_BASE"] = reg["GLOBAL_BASE"]
    e["UB_CTRL_BASE"] = reg["CTRL_BANK_BASE"]
    e["UB_SYNTH_BASE"] = reg["SYNTH_BANK_BASE"]
    e["UB_CHAN_STRIDE"] = reg["CHAN_STRIDE"]
    e["UB_CHAN_LOCAL"] = reg["CHAN_LOCAL_BASE"]
    e["UB_CAPTURE_STRIDE"] = reg["CAPTURE_STRIDE"]
    e["UB_FF_TABLE_STRIDE"] = reg["FF_TABLE_STRIDE"]
    e["UB_PULSE_TABLE_STRIDE"] = reg["PULSE_TABLE_STRIDE"]
    for k in range(ARG_RANGE["k"]):
        e[f"UB_CHAN_BASE({k})"] = reg["CHAN_BASE"] + k * reg["CHAN_STRIDE"]
        e[f"UB_CAPTURE_BASE({k})"] = reg["CAPTURE_BASE"] + k * reg["CAPTURE_STRIDE"]
        e[f"UB_FF_TABLE_BASE({k})"] = reg["FF_TABLE_BASE"] + k * reg["FF_TABLE_STRIDE"]
        e[f"UB_PULSE_TABLE_BASE({k})"] = reg["PULSE_TABLE_BASE"] + k * reg["PULSE_TABLE_STRIDE"]
        e[f"UB_COMMIT_CHAN({k})"] = bit(reg["COMMIT_CHAN_BIT"] + k)
    for entry in range(ARG_RANGE["e"]):
        e[f"UB_FF_TABLE_I({entry})"] = entry * reg["FF_TABLE_ENTRY_STRIDE"]
        e[f"UB_FF_TABLE_Q({entry})"] = entry * reg["FF_TABLE_ENTRY_STRIDE"] + word
    for half in range(ARG_RANGE["h"]):
        e[f"UB_PULSE_TABLE_HALF({half})"] = half * reg["PULSE_TABLE_HALF_STRIDE"]
    for segment in range(ARG_RANGE["j"]):
        e[f"UB_PULSE_TABLE_SEGMENT({segment})"] = segment * reg["PULSE_TABLE_SEGMENT_STRIDE"]
    for w in range(ARG_RANGE["w"]):
        e[f"UB_PULSE_TABLE_WORD({w})"] = w * word
    e["UB_PULSE_WORDS"] = reg["PULSE_WORDS"]
    e["UB_PULSE_LAST_WORD"] = reg["PULSE_LAST_WORD"]

    # register offsets share their names with the package
    grouped = {"REG_REF_TAP", "REG_FE_TRIM", "REG_CAV_TAP", "REG_FWD_TAP"}
    for name in reg.values:
        if name.startswith("REG_") and name not in grouped:
            e["UB_" + name] = reg[name]
    for tap in ("REF_TAP", "CAV_TAP", "FWD_TAP"):
        for t in range(ARG_RANGE["t"]):
            start = reg["REG_" + tap] + t * reg["TAP_STRIDE"]
            e[f"UB_REG_{tap}_RE({t})"] = start
            e[f"UB_REG_{tap}_IM({t})"] = start + reg["TAP_IM_OFFSET"]
    for i in range(ARG_RANGE["i"]):
        e[f"UB_REG_FE_TRIM({i})"] = reg["REG_FE_TRIM"] + word * i

    e["UB_BUILD_CHANNELS_SHIFT"] = reg["BUILD_CHANNELS_LSB"]
    e["UB_BUILD_CHANNELS_MASK"] = field(reg["BUILD_CHANNELS_LSB"], reg["BUILD_COUNT_W"])
    e["UB_BUILD_INPUTS_SHIFT"] = reg["BUILD_INPUTS_LSB"]
    e["UB_BUILD_INPUTS_MASK"] = field(reg["BUILD_INPUTS_LSB"], reg["BUILD_COUNT_W"])
    e["UB_BUILD_REVISION_SHIFT"] = reg["BUILD_REVISION_LSB"]
    e["UB_BUILD_REVISION_MASK"] = field(reg["BUILD_REVISION_LSB"],
                                        reg["DATA_W"] - reg["BUILD_REVISION_LSB"])

    e["UB_COMMIT_CTRL"] = bit(reg["COMMIT_CTRL_BIT"])
    e["UB_COMMIT_SYNTH"] = bit(reg["COMMIT_SYNTH_BIT"])

    for name in ("PLL_UNLOCK", "REF_LOSS", "REF_RETURN", "ROT_DONE", "ROT_REFUSED"):
        e["UB_STATUS_" + name] = bit(reg["STATUS_" + name])
    for name in ("LOCKED", "HOLD", "REF_PRESENT", "ENABLED"):
        e["UB_PLL_STATE_" + name] = bit(reg["PLL_STATE_" + name])
    e["UB_ROT_STATE_BUSY"] = bit(reg["ROT_STATE_BUSY"])
    e["UB_ROT_STATE_REMAINING_SHIFT"] = reg["ROT_REMAINING_LSB"]
    e["UB_ROT_STATE_REMAINING_MASK"] = field(reg["ROT_REMAINING_LSB"], reg["ROT_REMAINING_W"])
    e["UB_FF_TRIGGER"] = bit(reg["FF_TRIGGER_BIT"])

    e["UB_CTRL_PLL_ENABLE"] = bit(reg["CTRL_PLL_ENABLE"])
    e["UB_FE_TRIM_OFFSET_SHIFT"] = 0
    e["UB_FE_TRIM_OFFSET_MASK"] = field(0, reg["FE_OFFSET_W"])
    e["UB_FE_TRIM_GAIN_SHIFT"] = reg["FE_GAIN_LSB"]
    e["UB_FE_TRIM_GAIN_MASK"] = field(reg["FE_GAIN_LSB"], reg["FE_GAIN_W"])

    e["UB_FREQ_HI_MASK"] = field(0, base["ACC_W"] - reg["DATA_W"])
    e["UB_ROT_START"] = bit(reg["ROT_START_BIT"])

    e["UB_CH_CTRL_MODE_SHIFT"] = reg["CH_CTRL_MODE"]
    e["UB_CH_CTRL_MODE_MASK"] = field(reg["CH_CTRL_MODE"], reg["CH_CTRL_MODE_W"])
    for name in ("IQ", "AP", "SEL"):
        e["UB_CH_CTRL_MODE_" + name] = base["MODE_" + name]
    for name in ("P", "Q", "ALIGN"):
        e[f"UB_RATIO_{name}_SHIFT"] = reg[f"RATIO_{name}_LSB"]
        e[f"UB_RATIO_{name}_MASK"] = field(reg[f"RATIO_{name}_LSB"], base["RATIO_W"])
    e["UB_TUNER_CTRL_ENABLE"] = bit(reg["TUNER_ENABLE_BIT"])
    e["UB_TUNER_CTRL_AVG_SHIFT"] = reg["TUNER_AVG_LSB"]
    e["UB_TUNER_CTRL_AVG_MASK"] = field(reg["TUNER_AVG_LSB"], reg["TUNER_AVG_W"])
    e["UB_TUNER_PULSE_WIDTH_SHIFT"] = 0
    e["UB_TUNER_PULSE_WIDTH_MASK"] = field(0, reg["TUNER_PULSE_W"])
    e["UB_TUNER_PULSE_INTERVAL_SHIFT"] = reg["TUNER_INTERVAL_LSB"]
    e["UB_TUNER_PULSE_INTERVAL_MASK"] = field(reg["TUNER_INTERVAL_LSB"], reg["TUNER_PULSE_W"])
    e["UB_CAPTURE_CTRL_SOURCE_SHIFT"] = reg["CAPTURE_SOURCE_LSB"]
    e["UB_CAPTURE_CTRL_SOURCE_MASK"] = field(reg["CAPTURE_SOURCE_LSB"], reg["CAPTURE_SOURCE_W"])
    for name, source in CAPTURE_SOURCES.items():
        e["UB_CAPTURE_CTRL_SOURCE_" + name] = base[source]
    e["UB_CAPTURE_CTRL_DECIM_SHIFT"] = reg["CAPTURE_DECIM_LSB"]
    e["UB_CAPTURE_CTRL_DECIM_MASK"] = field(reg["CAPTURE_DECIM_LSB"], reg["CAPTURE_DECIM_W"])
    e["UB_CAPTURE_CTRL_POST_SHIFT"] = reg["CAPTURE_POST_LSB"]
    e["UB_CAPTURE_CTRL_POST_MASK"] = field(reg["CAPTURE_POST_LSB"], base["CAPTURE_ADDR_W"])
    for name in ("ENABLE", "LEARN", "SMOOTH"):
        e["UB_FF_CTRL_" + name] = bit(reg["FF_CTRL_" + name])
    e["UB_FF_ENTRY_LOG2_MAX"] = reg["FF_ENTRY_LOG2_MAX"]
    e["UB_FF_LENGTH_MIN"] = reg["FF_LENGTH_MIN"]
    e["UB_FF_LENGTH_MAX"] = reg["FF_LENGTH_MAX"]
    e["UB_FF_ADVANCE_MAX"] = reg["FF_ADVANCE_MAX"]
    e["UB_FF_LEAK_MAX"] = base["FF_MAX_LEAK"]
    e["UB_VS_CTRL_LEADER_SHIFT"] = reg["VS_LEADER_LSB"]
    e["UB_VS_CTRL_LEADER_MASK"] = field(reg["VS_LEADER_LSB"], base["CHAN_INDEX_W"])
    e["UB_VS_CTRL_SHIFT_SHIFT"] = reg["VS_SHIFT_LSB"]
    e["UB_VS_CTRL_SHIFT_MASK"] = field(reg["VS_SHIFT_LSB"], base["VS_SHIFT_W"])
    e["UB_PULSE_CTRL_ENABLE"] = bit(reg["PULSE_CTRL_ENABLE"])
    e["UB_PULSE_CTRL_CAPTURE"] = bit(reg["PULSE_CTRL_CAPTURE"])
    e["UB_PULSE_DELAY_MASK"] = field(0, base["PULSE_DELAY_W"])

    for name in ("TRIP", "REARM_REFUSED", "RATIO_REFUSED", "CAPTURE_FROZEN", "TUNER_LIMIT",
                 "SEL_IN_WINDOW", "FF_LEARNED", "FF_DROPPED", "FF_REFUSED", "VS_OVERFLOW",
                 "GROUP_TRIP", "REARM_GROUP", "PULSE_ENDED", "PULSE_STOPPED", "PULSE_REFUSED",
                 "CAPTURE_REPLACED"):
        e["UB_CH_STATUS_" + name] = bit(reg["CH_STATUS_" + name])
    for name in ("TRIPPED", "ESTABLISHED", "MODE", "CAPTURE_FROZEN", "TUNER_MOVING",
                 "RATIO_PENDING", "MODE_HIGH", "SEL_VALID", "SEL_IN_WINDOW"):
        e["UB_CH_STATE_" + name] = bit(reg["CH_STATE_" + name])
    e["UB_CH_STATE_ROLE_SHIFT"] = reg["CH_STATE_ROLE_LSB"]
    e["UB_CH_STATE_ROLE_MASK"] = field(reg["CH_STATE_ROLE_LSB"], reg["CH_STATE_ROLE_W"])
    for name, role in VS_ROLES.items():
        e["UB_CH_STATE_ROLE_" + name] = base[role]
    e["UB_TRIP_CAUSE_FIRST_SHIFT"] = reg["TRIP_CAUSE_FIRST_LSB"]
    e["UB_TRIP_CAUSE_FIRST_MASK"] = field(reg["TRIP_CAUSE_FIRST_LSB"], reg["TRIP_CAUSE_W"])
    e["UB_TRIP_CAUSE_ALL_SHIFT"] = reg["TRIP_CAUSE_ALL_LSB"]
    e["UB_TRIP_CAUSE_ALL_MASK"] = field(reg["TRIP_CAUSE_ALL_LSB"], reg["TRIP_CAUSE_W"])
    for name in TRIP_CAUSES:
        e["UB_TRIP_CAUSE_" + name] = base["CAUSE_" + name]
    e["UB_REARM"] = bit(reg["REARM_BIT"])
    e["UB_CAPTURE_CMD_TRIGGER"] = bit(reg["CAPTURE_CMD_TRIGGER"])
    e["UB_CAPTURE_CMD_REARM"] = bit(reg["CAPTURE_CMD_REARM"])
    e["UB_CAPTURE_POINTER_MASK"] = field(0, base["CAPTURE_ADDR_W"])
    e["UB_FF_CMD_CLEAR"] = bit(reg["FF_CMD_CLEAR"])
    e["UB_FF_STATE_SHIFT"] = reg["FF_STATE_LSB"]
    e["UB_FF_STATE_MASK"] = field(reg["FF_STATE_LSB"], reg["FF_STATE_W"])
    for name, state in FF_STATES.items():
        e["UB_FF_STATE_" + name] = base[state]
    for name in ("ACTIVE_HALF", "PENDING", "BUSY"):
        e["UB_FF_STATE_" + name] = bit(reg["FF_STATE_" + name])
    for name in ("PULSES", "LEARNED"):
        e[f"UB_FF_COUNT_{name}_SHIFT"] = reg[f"FF_COUNT_{name}_LSB"]
        e[f"UB_FF_COUNT_{name}_MASK"] = field(reg[f"FF_COUNT_{name}_LSB"], base["FF_COUNT_W"])
    for name in FF_CAUSES.values():
        e["UB_FF_CAUSE_" + name] = bit(reg["FF_CAUSE_" + name])
    e["UB_PULSE_CMD_SWAP"] = bit(reg["PULSE_CMD_SWAP"])
    e["UB_PULSE_STATE_SHIFT"] = reg["PULSE_STATE_LSB"]
    e["UB_PULSE_STATE_MASK"] = field(reg["PULSE_STATE_LSB"], reg["PULSE_STATE_W"])
    for name, state in PULSE_STATES.items():
        e["UB_PULSE_STATE_" + name] = base[state]
    e["UB_PULSE_STATE_SEGMENT_SHIFT"] = reg["PULSE_STATE_SEGMENT_LSB"]
    e["UB_PULSE_STATE_SEGMENT_MASK"] = field(reg["PULSE_STATE_SEGMENT_LSB"],
                                             base["PULSE_SEGMENT_W"])
    for name in ("ACTIVE_HALF", "VALID", "PENDING", "BUSY"):
        e["UB_PULSE_STATE_" + name] = bit(reg["PULSE_STATE_" + name])

    # one value mask serves targets and steps, amplitude and phase alike
    e["UB_PULSE_VALUE_SHIFT"] = reg["PULSE_VALUE_LSB"]
    e["UB_PULSE_VALUE_MASK"] = field(reg["PULSE_VALUE_LSB"], base["AMP_W"])
    e["UB_PULSE_DURATION_SHIFT"] = reg["PULSE_DURATION_LSB"]
    e["UB_PULSE_DURATION_LOW_BITS"] = base["PULSE_DURATION_LOW_W"]
    e["UB_PULSE_DURATION_LOW_MASK"] = field(reg["PULSE_DURATION_LSB"], base["PULSE_DURATION_LOW_W"])
    e["UB_PULSE_DURATION_HIGH_MASK"] = field(reg["PULSE_DURATION_LSB"],
                                             base["PULSE_DURATION_HIGH_W"])
    e["UB_PULSE_DURATION_MAX"] = (1 << base["PULSE_DURATION_W"]) - 1
    e["UB_PULSE_COLLAPSE"] = bit(reg["PULSE_COLLAPSE_BIT"])
    e["UB_PULSE_TUNER"] = bit(reg["PULSE_TUNER_BIT"])
    e["UB_PULSE_LAST"] = bit(reg["PULSE_LAST_BIT"])

    e["UB_MON_DEBOUNCE_RESET"] = reg["MON_DEBOUNCE_RESET"]
    e["UB_HOLD_HISTORY_RESET"] = reg["HOLD_HISTORY_RESET"]
    e["UB_TAP_RE0_RESET"] = reg["TAP_UNITY"]
    e["UB_FE_TRIM_RESET"] = reg["FE_TRIM_RESET"]
    e["UB_ROT_INTERVAL_RESET"] = reg["ROT_INTERVAL_RESET"]
    e["UB_INT_LIMIT_RESET"] = reg["LIMIT_MAX"]
    e["UB_OUT_LIMIT_RESET"] = reg["LIMIT_MAX"]
    e["UB_RATIO_RESET"] = reg["RATIO_RESET"]
    e["UB_FWD_THRESHOLD_RESET"] = reg["FWD_THRESHOLD_RESET"]
    e["UB_FF_LENGTH_RESET"] = reg["FF_LENGTH_RESET"]
    e["UB_FF_LIMIT_RESET"] = reg["LIMIT_MAX"]
    # chan_bank_reset gives channel k the leader k
    for k in range(ARG_RANGE["k"]):
        e[f"UB_VS_CTRL_RESET({k})"] = k << reg["VS_LEADER_LSB"]
    return e


def package_self_checks(reg, base, causes, words):
    """Package constants that must agree with each other."""
    problems = []
    if reg["FE_TRIM_RESET"] != reg["FE_GAIN_UNITY"] << reg["FE_GAIN_LSB"]:
        problems.append("FE_TRIM_RESET is not unity gain")
    if reg["RATIO_RESET"] != (1 << reg["RATIO_P_LSB"]) | (1 << reg["RATIO_Q_LSB"]):
        problems.append("RATIO_RESET is not 1/1")
    for prefix in ("STATUS_", "CH_STATUS_", "FF_CAUSE_"):
        bits = sorted(value for name, value in reg.values.items()
                      if name.startswith(prefix) and name != prefix + "W")
        if bits != list(range(reg[prefix + "W"])):
            problems.append(f"{prefix}W differs from its bit list")
    modes = [base[name] for name in ("MODE_IQ", "MODE_AP", "MODE_SEL", "MODE_RESERVED")]
    if modes != list(range(1 << reg["CH_CTRL_MODE_W"])):
        problems.append("CH_CTRL_MODE_W does not hold exactly the loop modes")
    if reg["CH_STATE_MODE_HIGH"] in (reg["CH_STATE_MODE"], reg["CH_STATE_RATIO_PENDING"]):
        problems.append("CH_STATE mode bits overlap")

    # vector sum
    roles = [base[name] for name in VS_ROLES.values()]
    if roles != list(range(1 << reg["CH_STATE_ROLE_W"])):
        problems.append("CH_STATE_ROLE_W does not hold exactly the vector-sum roles")
    role_bits = range(reg["CH_STATE_ROLE_LSB"], reg["CH_STATE_ROLE_LSB"] + reg["CH_STATE_ROLE_W"])
    for name, value in reg.values.items():
        if name.startswith("CH_STATE_") and not name.startswith("CH_STATE_ROLE_") \
                and value in role_bits:
            problems.append(f"{name} overlaps the role field")
    sources = [base[name] for name in CAPTURE_SOURCES.values()]
    if sources != list(range(1 << reg["CAPTURE_SOURCE_W"])):
        problems.append("CAPTURE_SOURCE_W does not hold exactly the capture sources")
    if base["MAX_CHANNELS"] > 1 << base["CHAN_INDEX_W"]:
        problems.append("CHAN_INDEX_W does not hold every channel")
    if reg["VS_LEADER_LSB"] + base["CHAN_INDEX_W"] > reg["VS_SHIFT_LSB"]:
        problems.append("VS_CTRL leader and shift fields overlap")
    causes_all = 0
    for name in TRIP_CAUSES:
        causes_all |= base["CAUSE_" + name]
    if causes_all != (1 << reg["TRIP_CAUSE_W"]) - 1 or \
            bin(causes_all).count("1") != len(TRIP_CAUSES):
        problems.append("TRIP_CAUSE_W does not hold exactly one bit per trip cause")
    if reg["TRIP_CAUSE_FIRST_LSB"] + reg["TRIP_CAUSE_W"] > reg["TRIP_CAUSE_ALL_LSB"]:
        problems.append("TRIP_CAUSE fields overlap")
    if reg["CHAN_LOCAL_BASE"] >= reg["CHAN_STRIDE"]:
        problems.append("channel local registers outside the channel")
    for name in ("GLOBAL_BASE", "CTRL_BANK_BASE", "SYNTH_BANK_BASE", "CHAN_BASE", "FF_TABLE_BASE",
                 "CAPTURE_BASE"):
        if reg[name] >= 1 << reg["ADDR_W"]:
            problems.append(f"{name} beyond the address width")
    top = reg["CAPTURE_BASE"] + base["MAX_CHANNELS"] * reg["CAPTURE_STRIDE"]
    if top > 1 << reg["ADDR_W"]:
        problems.append("capture windows beyond the address width")
    if reg["COMMIT_CHAN_BIT"] + base["MAX_CHANNELS"] > reg["DATA_W"]:
        problems.append("commit bits beyond the data width")

    # feedforward
    if reg["CHAN_BASE"] + base["MAX_CHANNELS"] * reg["CHAN_STRIDE"] > reg["FF_TABLE_BASE"]:
        problems.append("channel registers overlap the table windows")
    if reg["FF_TABLE_BASE"] + base["MAX_CHANNELS"] * reg["FF_TABLE_STRIDE"] > reg["CAPTURE_BASE"]:
        problems.append("table windows overlap the capture windows")
    if reg["FF_TABLE_ENTRY_STRIDE"] != 2 * (reg["DATA_W"] // 8):
        problems.append("a table entry is not two words")
    if base["FF_ENTRIES"] * reg["FF_TABLE_ENTRY_STRIDE"] > reg["FF_TABLE_STRIDE"]:
        problems.append("a table window is smaller than its entries")
    if base["FF_ENTRIES"] != 1 << base["FF_ENTRY_W"]:
        problems.append("FF_ENTRY_W does not address FF_ENTRIES")
    limits = (("FF_ENTRY_LOG2_MAX", "FF_LOG2_W"), ("FF_LENGTH_MAX", "FF_LENGTH_W"),
              ("FF_ADVANCE_MAX", "FF_ADVANCE_W"))
    for limit, width in limits:
        if reg[limit] >= 1 << base[width]:
            problems.append(f"{limit} does not fit {width}")
    if base["FF_MAX_LEAK"] >= 1 << base["FF_LEAK_W"]:
        problems.append("FF_MAX_LEAK does not fit FF_LEAK_W")
    if reg["FF_LENGTH_MAX"] != base["FF_ENTRIES"]:
        problems.append("FF_LENGTH_MAX differs from the entries of a half")
    if not 0 < reg["FF_LENGTH_MIN"] <= reg["FF_LENGTH_RESET"] <= reg["FF_LENGTH_MAX"]:
        problems.append("FF_LENGTH_RESET outside the accepted lengths")
    states = [base[name] for name in FF_STATES.values()]
    if states != list(range(len(states))) or len(states) > 1 << reg["FF_STATE_W"]:
        problems.append("FF_STATE_W does not hold the feedforward states")
    for name in ("ACTIVE_HALF", "PENDING", "BUSY"):
        if reg["FF_STATE_" + name] < reg["FF_STATE_LSB"] + reg["FF_STATE_W"]:
            problems.append(f"FF_STATE_{name} overlaps the state field")
    if reg["FF_COUNT_LEARNED_LSB"] < reg["FF_COUNT_PULSES_LSB"] + base["FF_COUNT_W"] or \
            reg["FF_COUNT_LEARNED_LSB"] + base["FF_COUNT_W"] > reg["DATA_W"]:
        problems.append("FF_COUNT fields overlap or leave the word")
    # the register file copies ff_cause_t into FF_CAUSE unchanged
    if sorted(causes) != sorted(FF_CAUSES):
        problems.append("ff_cause_t fields differ from the known causes")
    for field_name, position in causes.items():
        name = "FF_CAUSE_" + FF_CAUSES.get(field_name, field_name.upper())
        if name in reg.values and reg[name] != position:
            problems.append(f"{name} is bit {reg[name]}, ff_cause_t bit {position}")
    problems += pulse_self_checks(reg, base, words)
    return problems


def pulse_self_checks(reg, base, words):
    """Pulse window, state word and table word layout against each other and the RAM words."""
    problems = []
    word = reg["DATA_W"] // 8
    if reg["FF_TABLE_BASE"] + base["MAX_CHANNELS"] * reg["FF_TABLE_STRIDE"] > \
            reg["PULSE_TABLE_BASE"]:
        problems.append("table windows overlap the pulse windows")
    if reg["PULSE_TABLE_BASE"] + base["MAX_CHANNELS"] * reg["PULSE_TABLE_STRIDE"] > \
            reg["CAPTURE_BASE"]:
        problems.append("pulse windows overlap the capture windows")
    if 2 * reg["PULSE_TABLE_HALF_STRIDE"] != reg["PULSE_TABLE_STRIDE"]:
        problems.append("a pulse window is not two halves")
    if base["PULSE_SEGMENTS"] * reg["PULSE_TABLE_SEGMENT_STRIDE"] > reg["PULSE_TABLE_HALF_STRIDE"]:
        problems.append("a pulse half is smaller than its segments")
    if reg["PULSE_TABLE_SEGMENT_STRIDE"] != reg["PULSE_WORDS"] * word:
        problems.append("a segment is not PULSE_WORDS words")
    if reg["PULSE_LAST_WORD"] != reg["PULSE_WORDS"] - 1:
        problems.append("the landing word is not the last word of a segment")
    if base["PULSE_SEGMENTS"] != 1 << base["PULSE_SEGMENT_W"]:
        problems.append("PULSE_SEGMENT_W does not address PULSE_SEGMENTS")
    if base["PULSE_RAM_DEPTH"] * base["PULSE_RAM_W"] != \
            2 * base["PULSE_SEGMENTS"] * reg["PULSE_WORDS"] * reg["DATA_W"]:
        problems.append("the pulse RAM does not hold two halves of whole segments")
    states = [base[name] for name in PULSE_STATES.values()]
    if states != list(range(len(states))) or len(states) > 1 << reg["PULSE_STATE_W"]:
        problems.append("PULSE_STATE_W does not hold the sequencer states")
    segment_low = reg["PULSE_STATE_SEGMENT_LSB"]
    segment_high = segment_low + base["PULSE_SEGMENT_W"]
    if segment_low < reg["PULSE_STATE_LSB"] + reg["PULSE_STATE_W"]:
        problems.append("PULSE_STATE segment overlaps the state field")
    for name in ("ACTIVE_HALF", "VALID", "PENDING", "BUSY"):
        if reg["PULSE_STATE_" + name] < segment_high:
            problems.append(f"PULSE_STATE_{name} overlaps the state or segment field")
    if base["AMP_W"] != base["PHASE_W"]:
        problems.append("targets and steps of amplitude and phase differ in width")
    if reg["PULSE_DURATION_LSB"] + base["PULSE_DURATION_LOW_W"] != reg["DATA_W"]:
        problems.append("duration bits 13:0 do not fill word 0 above the target")
    if reg["PULSE_VALUE_LSB"] + base["AMP_W"] > reg["PULSE_DURATION_LSB"]:
        problems.append("the target overlaps the duration")
    flags = sorted((reg["PULSE_COLLAPSE_BIT"], reg["PULSE_TUNER_BIT"], reg["PULSE_LAST_BIT"]))
    if flags[0] < reg["PULSE_DURATION_LSB"] + base["PULSE_DURATION_HIGH_W"] or \
            len(set(flags)) != 3 or flags[-1] >= reg["DATA_W"]:
        problems.append("the segment flags overlap the duration or leave word 1")

    # host word w is half w mod 2 of RAM word w / 2, as pulse_word0_t and pulse_word1_t lay out
    (word0, width0), (word1, width1) = words
    if width0 != base["PULSE_RAM_W"] or width1 != base["PULSE_RAM_W"]:
        problems.append("a pulse RAM word struct is not PULSE_RAM_W wide")
    high = reg["DATA_W"]
    placed = (
        (word0, "amp", reg["PULSE_VALUE_LSB"], base["AMP_W"]),
        (word0, "duration_low", reg["PULSE_DURATION_LSB"], base["PULSE_DURATION_LOW_W"]),
        (word0, "phase", high + reg["PULSE_VALUE_LSB"], base["PHASE_W"]),
        (word0, "duration_high", high + reg["PULSE_DURATION_LSB"], base["PULSE_DURATION_HIGH_W"]),
        (word0, "collapse", high + reg["PULSE_COLLAPSE_BIT"], 1),
        (word0, "tuner", high + reg["PULSE_TUNER_BIT"], 1),
        (word0, "last", high + reg["PULSE_LAST_BIT"], 1),
        (word1, "amp_step", reg["PULSE_VALUE_LSB"], base["AMP_W"]),
        (word1, "phase_step", high + reg["PULSE_VALUE_LSB"], base["PHASE_W"]),
    )
    for layout, name, lsb, width in placed:
        if layout.get(name) != (lsb, width):
            problems.append(f"RAM field {name} is at {layout.get(name)}, the host words give "
                            f"{(lsb, width)}")
    return problems


# SPECIFICATION TABLES
def list_tables(path):
    """Yield (title, rows) for every list-table, each row a list of cell strings."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    n = 0
    while n < len(lines):
        match = re.match(r"^\.\. list-table::\s*(.*)$", lines[n])
        if not match:
            n += 1
            continue
        title = match.group(1).strip()
        rows = []
        n += 1
        while n < len(lines) and (lines[n].startswith("   ") or not lines[n].strip()):
            line = lines[n]
            if re.match(r"^   \* - ", line):
                rows.append([line[7:].strip()])
            elif re.match(r"^     - ", line) and rows:
                rows[-1].append(line[7:].strip())
            elif line.startswith("       ") and rows:
                rows[-1][-1] += " " + line.strip()
            n += 1
        yield title, rows


def offsets_of(cell):
    parts = [p.strip() for p in cell.split(",")]
    result = []
    for part in parts:
        match = re.fullmatch(r"0x([0-9A-Fa-f]+)(?:\s*\+\s*(0x[0-9A-Fa-f]+|\d+)\s*([kti]))?", part)
        if not match:
            raise Failure(f"unparsed offset: {cell}")
        result.append((int(match.group(1), 16), int(match.group(2) or "0", 0), match.group(3)))
    return result


def names_of(cell):
    names = re.findall(r"``(\w+)(\((\w)\))?``", cell)
    if not names:
        raise Failure(f"unparsed name: {cell}")
    return [(n, a or None) for n, _, a in names]


def check_spec(path, header):
    problems = []
    checked = 0
    seen = set()
    resets_used = set()
    all_tables = list(list_tables(path))
    tables = {title: rows for title, rows in all_tables if title}
    layouts = {
        "Global registers (0x00000)": (1, 3),
        "Control bank (0x01000), type BANK": (1, 2),
        "Synthesizer bank (0x02000), type BANK": (1, 2),
        "Channel bank (0x04000 + 0x400 k), type BANK": (1, 2),
        "Channel local registers (0x04100 + 0x400 k)": (1, None),
    }
    for title, (name_column, reset_column) in layouts.items():
        if title not in tables:
            raise Failure(f"specification table missing: {title}")
        rows = tables[title][1:]
        if not rows:
            raise Failure(f"specification table empty: {title}")
        for row in rows:
            offsets = offsets_of(row[0])
            names = names_of(row[name_column])
            if len(offsets) != len(names):
                raise Failure(f"offsets and names differ in count: {row}")
            reset = row[reset_column] if reset_column is not None else "0"
            for (start, step, var), (name, arg) in zip(offsets, names):
                if arg is not None and arg != var:
                    raise Failure(f"argument mismatch in {row}")
                macro = "UB_REG_" + name
                seen.add(macro)
                uses = range(ARG_RANGE[arg]) if arg else [None]
                for use in uses:
                    key = f"{macro}({use})" if arg else macro
                    want = start + step * (use or 0)
                    if key not in header:
                        problems.append(f"{key} missing from the header")
                    elif header[key] != want:
                        problems.append(f"{key} is {header[key]:#x}, specification {want:#x}")
                    checked += 1
                problems += check_reset(name, reset, header, resets_used)

    # region table
    regions = tables.get("Regions")
    if not regions:
        raise Failure("specification region table missing")
    bases = {"global registers": "UB_GLOBAL_BASE", "control bank": "UB_CTRL_BASE",
             "synthesizer bank": "UB_SYNTH_BASE"}
    for row in regions[1:]:
        region = row[2]
        offsets = offsets_of(row[0])
        start, step, var = offsets[0]
        if region in bases:
            macro = bases[region]
            if header[macro] != start:
                problems.append(f"{macro} differs from the specification")
        elif region.startswith("channel k"):
            for k in range(ARG_RANGE["k"]):
                if header[f"UB_CHAN_BASE({k})"] != start + step * k:
                    problems.append("UB_CHAN_BASE differs from the specification")
            local = re.search(r"local registers at \+0x([0-9A-Fa-f]+)", region)
            if not local or header["UB_CHAN_LOCAL"] != int(local.group(1), 16):
                problems.append("UB_CHAN_LOCAL differs from the specification")
        elif region.startswith("capture window"):
            for k in range(ARG_RANGE["k"]):
                if header[f"UB_CAPTURE_BASE({k})"] != start + step * k:
                    problems.append("UB_CAPTURE_BASE differs from the specification")
            words = re.search(r"([\d,]+) words", region)
            if not words or header["UB_CAPTURE_WORDS"] != int(words.group(1).replace(",", "")):
                problems.append("UB_CAPTURE_WORDS differs from the specification")
        elif region.startswith("feedforward table window"):
            for k in range(ARG_RANGE["k"]):
                if header[f"UB_FF_TABLE_BASE({k})"] != start + step * k:
                    problems.append("UB_FF_TABLE_BASE differs from the specification")
            entries = re.search(r"([\d,]+) entries of two words", region)
            if not entries or \
                    header["UB_FF_TABLE_ENTRIES"] != int(entries.group(1).replace(",", "")):
                problems.append("UB_FF_TABLE_ENTRIES differs from the specification")
            for entry in range(ARG_RANGE["e"]):
                if header[f"UB_FF_TABLE_Q({entry})"] != header[f"UB_FF_TABLE_I({entry})"] + 4 or \
                        header[f"UB_FF_TABLE_I({entry})"] + 8 > step:
                    problems.append(f"table entry {entry} outside its window")
        elif region.startswith("pulse table window"):
            for k in range(ARG_RANGE["k"]):
                if header[f"UB_PULSE_TABLE_BASE({k})"] != start + step * k:
                    problems.append("UB_PULSE_TABLE_BASE differs from the specification")
            shape = re.search(r"(\w+) halves of ([\d,]+) segments of (\w+) words, "
                              r"half 1 at \+0x([0-9A-Fa-f]+)", region)
            if not shape or shape.group(1) not in NUMBER_WORDS or \
                    shape.group(3) not in NUMBER_WORDS:
                raise Failure(f"unparsed pulse window region: {region}")
            if header["UB_PULSE_SEGMENTS"] != int(shape.group(2).replace(",", "")):
                problems.append("UB_PULSE_SEGMENTS differs from the specification")
            if header["UB_PULSE_WORDS"] != NUMBER_WORDS[shape.group(3)]:
                problems.append("UB_PULSE_WORDS differs from the specification")
            if header["UB_PULSE_TABLE_HALF(1)"] != int(shape.group(4), 16) or \
                    NUMBER_WORDS[shape.group(1)] * header["UB_PULSE_TABLE_HALF(1)"] != step:
                problems.append("UB_PULSE_TABLE_HALF differs from the specification")
        else:
            raise Failure(f"unknown region: {region}")
        checked += 1

    field_problems, field_count = check_fields(tables, header)
    problems += field_problems
    checked += field_count
    ff_problems, ff_count = check_feedforward(path, all_tables, tables, header)
    problems += ff_problems
    checked += ff_count
    pulse_problems, pulse_count = check_pulse(path, all_tables, tables, header)
    problems += pulse_problems
    checked += pulse_count

    header_registers = {re.sub(r"\(\d+\)$", "", name) for name in header
                        if name.startswith("UB_REG_")}
    for macro in sorted(header_registers - seen):
        problems.append(f"{macro} is not a register of the specification")
    resets = {name for name in header if name.endswith("_RESET")}
    for macro in sorted(resets - resets_used):
        problems.append(f"{macro} has no non-zero reset in the specification")
    return problems, checked


# Bit positions in the field cells, by register and field text
CH_STATE_FIELDS = {
    "tripped": "UB_CH_STATE_TRIPPED",
    "established": "UB_CH_STATE_ESTABLISHED",
    "active mode bit 0": "UB_CH_STATE_MODE",
    "capture frozen": "UB_CH_STATE_CAPTURE_FROZEN",
    "tuner moving": "UB_CH_STATE_TUNER_MOVING",
    "ratio load pending": "UB_CH_STATE_RATIO_PENDING",
    "active mode bit 1": "UB_CH_STATE_MODE_HIGH",
    "sel_valid": "UB_CH_STATE_SEL_VALID",
    "sel_in_window": "UB_CH_STATE_SEL_IN_WINDOW",
}
CH_CTRL_MODES = {"I/Q": "UB_CH_CTRL_MODE_IQ", "amplitude/phase": "UB_CH_CTRL_MODE_AP",
                 "SEL": "UB_CH_CTRL_MODE_SEL"}


def register_cells(tables, titles):
    """The field cell of every register named in the given specification tables."""
    rows = {}
    for title in titles:
        for row in tables[title][1:]:
            for name, _ in names_of(row[1]):
                rows[name] = row[-1]
    return rows


class Comparison:
    """Header macros compared with values from the specification, and the mismatches."""

    def __init__(self, header):
        self.header = header
        self.problems = []
        self.checked = 0

    def compare(self, macro, want, what):
        self.checked += 1
        if macro not in self.header:
            self.problems.append(f"{macro} missing for {what}")
        elif self.header[macro] != want:
            self.problems.append(f"{macro} is {self.header[macro]:#x}, specification {want:#x}")


BANK_TABLES = ("Channel bank (0x04000 + 0x400 k), type BANK",
               "Channel local registers (0x04100 + 0x400 k)")
REGISTER_TABLES = ("Global registers (0x00000)",) + BANK_TABLES


def bit_fields(cell):
    """(bit, text) for every single-bit field of a cell such as "[0] trip, [1] hold"."""
    return [(int(n), text.strip()) for n, text in re.findall(r"\[(\d+)\]\s*([^,\[]+)", cell)]


def check_fields(tables, header):
    """Compare the field cells of the status, state, mode and build registers."""
    problems = []
    checked = 0
    rows = register_cells(tables, REGISTER_TABLES)

    revision = re.search(r"revision \((\d+)\)", rows.get("BUILD", ""))
    if not revision:
        raise Failure("BUILD revision not found in the specification")
    if header["UB_REVISION"] != int(revision.group(1)):
        problems.append(f"UB_REVISION is {header['UB_REVISION']}, "
                        f"specification {revision.group(1)}")
    checked += 1

    for register, prefix in (("STATUS", "UB_STATUS_"), ("CH_STATUS", "UB_CH_STATUS_")):
        fields = bit_fields(rows.get(register, ""))
        if not fields:
            raise Failure(f"{register} fields not found in the specification")
        for position, text in fields:
            macro = prefix + text.upper()
            if macro not in header:
                problems.append(f"{macro} missing for {register} bit {position}")
            elif header[macro] != bit(position):
                problems.append(f"{macro} is {header[macro]:#x}, specification bit {position}")
            checked += 1
        defined = {name for name in header if name.startswith(prefix)}
        named = {prefix + text.upper() for _, text in fields}
        for macro in sorted(defined - named):
            problems.append(f"{macro} is not a {register} field of the specification")

    fields = bit_fields(rows.get("CH_STATE", ""))
    if len(fields) != len(CH_STATE_FIELDS):
        raise Failure("CH_STATE fields in the specification differ from the known list")
    for position, text in fields:
        macro = CH_STATE_FIELDS.get(text)
        if macro is None:
            raise Failure(f"unknown CH_STATE field: {text}")
        if header[macro] != bit(position):
            problems.append(f"{macro} is {header[macro]:#x}, specification bit {position}")
        checked += 1

    role = re.search(r"\[(\d+):(\d+)\] vector-sum role \(([^)]*)\)", rows.get("CH_STATE", ""))
    if not role:
        raise Failure("CH_STATE role field not found in the specification")
    high, low = int(role.group(1)), int(role.group(2))
    if header["UB_CH_STATE_ROLE_SHIFT"] != low or \
            header["UB_CH_STATE_ROLE_MASK"] != field(low, high - low + 1):
        problems.append("UB_CH_STATE_ROLE field differs from the specification")
    values = dict((text.strip(), int(n)) for n, text in re.findall(r"(\d+) (\w+)", role.group(3)))
    if sorted(values) != sorted(name.lower() for name in VS_ROLES):
        raise Failure("CH_STATE roles in the specification differ from the known list")
    for text, value in values.items():
        macro = "UB_CH_STATE_ROLE_" + text.upper()
        if header[macro] != value:
            problems.append(f"{macro} is {header[macro]}, specification {value}")
        checked += 1

    causes = re.fullmatch(r"\[(\d+):(\d+)\] first cause, \[(\d+):(\d+)\] all causes, bit (.+)",
                          rows.get("TRIP_CAUSE", ""))
    if not causes:
        raise Failure("TRIP_CAUSE fields not found in the specification")
    for macro, high, low in (("UB_TRIP_CAUSE_FIRST", causes.group(1), causes.group(2)),
                             ("UB_TRIP_CAUSE_ALL", causes.group(3), causes.group(4))):
        high, low = int(high), int(low)
        if header[macro + "_SHIFT"] != low or header[macro + "_MASK"] != field(low, high - low + 1):
            problems.append(f"{macro} field differs from the specification")
        checked += 1
    values = dict((text.strip(), int(n)) for n, text in re.findall(r"(\d+) (\w+)", causes.group(5)))
    if sorted(values) != sorted(name.lower() for name in TRIP_CAUSES):
        raise Failure("TRIP_CAUSE causes in the specification differ from the known list")
    for text, position in values.items():
        macro = "UB_TRIP_CAUSE_" + text.upper()
        if header[macro] != bit(position):
            problems.append(f"{macro} is {header[macro]:#x}, specification bit {position}")
        checked += 1

    leader = re.search(r"\[(\d+):(\d+)\] leader", rows.get("VS_CTRL", ""))
    shift = re.search(r"\[(\d+):(\d+)\] shift, 0 to (\d+)", rows.get("VS_CTRL", ""))
    if not leader or not shift:
        raise Failure("VS_CTRL fields not found in the specification")
    for macro, match in (("UB_VS_CTRL_LEADER", leader), ("UB_VS_CTRL_SHIFT", shift)):
        high, low = int(match.group(1)), int(match.group(2))
        if header[macro + "_SHIFT"] != low or header[macro + "_MASK"] != field(low, high - low + 1):
            problems.append(f"{macro} field differs from the specification")
        checked += 1
    if int(shift.group(3)) != header["UB_VS_CTRL_SHIFT_MASK"] >> header["UB_VS_CTRL_SHIFT_SHIFT"]:
        problems.append("VS_CTRL shift range is not the whole field")

    source = re.search(r"\[(\d+):(\d+)\] source \(([^)]*)\)", rows.get("CAPTURE_CTRL", ""))
    if not source:
        raise Failure("CAPTURE_CTRL source field not found in the specification")
    high, low = int(source.group(1)), int(source.group(2))
    if header["UB_CAPTURE_CTRL_SOURCE_SHIFT"] != low or \
            header["UB_CAPTURE_CTRL_SOURCE_MASK"] != field(low, high - low + 1):
        problems.append("UB_CAPTURE_CTRL_SOURCE field differs from the specification")
    values = dict((text.strip(), int(n))
                  for n, text in re.findall(r"(\d+) ([^,]+)", source.group(3)))
    source_names = {"cavity": "CAVITY", "forward": "FORWARD", "drive": "DRIVE", "vector sum": "SUM"}
    if sorted(values) != sorted(source_names):
        raise Failure("CAPTURE_CTRL sources in the specification differ from the known list")
    for text, value in values.items():
        macro = "UB_CAPTURE_CTRL_SOURCE_" + source_names[text]
        if header[macro] != value:
            problems.append(f"{macro} is {header[macro]}, specification {value}")
        checked += 1

    mode = re.fullmatch(r"\[(\d+):(\d+)\] mode, (.+)", rows.get("CH_CTRL", ""))
    if not mode:
        raise Failure("CH_CTRL mode field not found in the specification")
    high, low = int(mode.group(1)), int(mode.group(2))
    if header["UB_CH_CTRL_MODE_SHIFT"] != low or \
            header["UB_CH_CTRL_MODE_MASK"] != field(low, high - low + 1):
        problems.append("UB_CH_CTRL_MODE field differs from the specification")
    values = dict((text.strip(), int(n)) for n, text in re.findall(r"(\d+) ([^,]+)", mode.group(3)))
    for text, macro in CH_CTRL_MODES.items():
        if values.get(text) != header[macro]:
            problems.append(f"{macro} is {header[macro]}, specification {values.get(text)}")
        checked += 1
    if values.get("reserved") != (1 << (high - low + 1)) - 1:
        problems.append("the reserved mode is not the last value of the field")
    return problems, checked


def table_by_header(all_tables, first_cell):
    for _, rows in all_tables:
        if rows and rows[0][0] == first_cell:
            return rows[1:]
    raise Failure(f"specification table with column {first_cell} missing")


FF_STATE_NAMES = {"idle": "IDLE", "delay": "DELAY", "play": "PLAY", "observation": "OBSERVE",
                  "tail": "TAIL"}
FF_CAUSE_NAMES = {"trip": "TRIP", "mode": "MODE", "hold": "HOLD", "error limit": "ERR_LIMIT",
                  "clear": "CLEAR", "disable": "DISABLE", "ratio": "RATIO", "pulse": "PULSE"}


def check_feedforward(path, all_tables, tables, header):
    """Compare the feedforward fields, causes, limits and wait states with the specification."""
    comparison = Comparison(header)
    compare = comparison.compare
    problems = comparison.problems
    rows = register_cells(tables, REGISTER_TABLES)

    # single-bit fields
    for register, prefix in (("FF_CTRL", "UB_FF_CTRL_"), ("FF_STATE", "UB_FF_STATE_")):
        fields = bit_fields(rows.get(register, ""))
        if not fields:
            raise Failure(f"{register} fields not found in the specification")
        for position, text in fields:
            compare(prefix + text.upper().replace(" ", "_"), bit(position), register)
    for register, macro in (("FF_TRIGGER", "UB_FF_TRIGGER"), ("FF_CMD", "UB_FF_CMD_CLEAR")):
        fields = bit_fields(rows.get(register, ""))
        if len(fields) != 1:
            raise Failure(f"{register} field not found in the specification")
        compare(macro, bit(fields[0][0]), register)

    # state field and its values
    state = re.search(r"\[(\d+):(\d+)\] state \(([^)]*)\)", rows.get("FF_STATE", ""))
    if not state:
        raise Failure("FF_STATE state field not found in the specification")
    high, low = int(state.group(1)), int(state.group(2))
    compare("UB_FF_STATE_SHIFT", low, "FF_STATE")
    compare("UB_FF_STATE_MASK", field(low, high - low + 1), "FF_STATE")
    values = re.findall(r"(\d+) (\w+)", state.group(3))
    if sorted(text for _, text in values) != sorted(FF_STATE_NAMES):
        raise Failure("FF_STATE values in the specification differ from the known list")
    for value, text in values:
        compare("UB_FF_STATE_" + FF_STATE_NAMES[text], int(value), "FF_STATE")

    # counters
    counts = dict((text, (int(high), int(low))) for high, low, text in
                  re.findall(r"\[(\d+):(\d+)\] (\w+) pulses", rows.get("FF_COUNT", "")))
    for text, name in (("accepted", "PULSES"), ("learned", "LEARNED")):
        if text not in counts:
            raise Failure(f"FF_COUNT {text} field not found in the specification")
        high, low = counts[text]
        compare(f"UB_FF_COUNT_{name}_SHIFT", low, "FF_COUNT")
        compare(f"UB_FF_COUNT_{name}_MASK", field(low, high - low + 1), "FF_COUNT")

    # causes
    named = set()
    for row in table_by_header(all_tables, "``FF_CAUSE`` bit"):
        match = re.fullmatch(r"(\d+) (.+)", row[0])
        if not match or match.group(2) not in FF_CAUSE_NAMES:
            raise Failure(f"unparsed FF_CAUSE row: {row[0]}")
        macro = "UB_FF_CAUSE_" + FF_CAUSE_NAMES[match.group(2)]
        named.add(macro)
        compare(macro, bit(int(match.group(1))), "FF_CAUSE")
    for macro in sorted({name for name in header if name.startswith("UB_FF_CAUSE_")} - named):
        problems.append(f"{macro} is not a feedforward cause of the specification")

    # accepted values
    named = set()
    for row in table_by_header(all_tables, "register"):
        name = names_of(row[0])[0][0]
        limits = re.fullmatch(r"([\d,]+) to ([\d,]+)", row[1])
        if not limits:
            raise Failure(f"unparsed range of {name}: {row[1]}")
        low, high = (int(value.replace(",", "")) for value in limits.groups())
        named.add(f"UB_{name}_MAX")
        compare(f"UB_{name}_MAX", high, name)
        if low != 0 or f"UB_{name}_MIN" in header:
            named.add(f"UB_{name}_MIN")
            compare(f"UB_{name}_MIN", low, name)
    limits = {name for name in header if re.fullmatch(r"UB_FF_\w+_(MIN|MAX)", name)}
    for macro in sorted(limits - named):
        problems.append(f"{macro} is not a range of the specification")

    # window wait states under Access rules
    waits = re.search(r"Capture windows answer with (\d+), feedforward table windows with (\d+) "
                      r"and pulse table windows with (\d+)", section_text(path, "Access rules"))
    if not waits:
        raise Failure("window wait states not found under Access rules")
    compare("UB_CAPTURE_WAIT_STATES", int(waits.group(1)), "capture windows")
    compare("UB_FF_TABLE_WAIT_STATES", int(waits.group(2)), "table windows")
    compare("UB_PULSE_TABLE_WAIT_STATES", int(waits.group(3)), "pulse table windows")
    return problems, comparison.checked


NUMBER_WORDS = {"two": 2, "three": 3, "four": 4}
PULSE_STATE_NAMES = {"idle": "IDLE", "delay": "DELAY", "segment": "SEGMENT"}
PULSE_STATE_BITS = {"active half": "ACTIVE_HALF", "valid": "VALID", "pending": "PENDING",
                    "busy": "BUSY"}
PULSE_WORD_FIELDS = {"amplitude target": "VALUE", "phase target": "VALUE",
                     "amplitude step": "VALUE", "phase step": "VALUE",
                     "duration bits 13:0": "DURATION_LOW", "duration bits 19:14": "DURATION_HIGH",
                     "``collapse``": "COLLAPSE", "``tuner``": "TUNER", "``last``": "LAST"}


def section_text(path, title):
    """Text of one titled section up to the next title, on one line."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    underline = re.compile(r"^([=~\-^*])\1{3,}$")
    for n in range(len(lines) - 1):
        if lines[n] == title and underline.match(lines[n + 1]):
            end = n + 2
            while end < len(lines) - 1 and not (lines[end].strip() and
                                                underline.match(lines[end + 1])):
                end += 1
            return " ".join(" ".join(lines[n + 2:end]).split())
    raise Failure(f"specification section missing: {title}")


def check_pulse(path, all_tables, tables, header):
    """Compare the pulsed-operation registers, the table window and its words with the
    specification."""
    comparison = Comparison(header)
    compare = comparison.compare
    problems = comparison.problems
    rows = register_cells(tables, BANK_TABLES)

    # registers
    fields = bit_fields(rows.get("PULSE_CTRL", ""))
    if [text.split()[0] for _, text in fields] != ["enable", "capture"]:
        raise Failure("PULSE_CTRL fields not found in the specification")
    for position, text in fields:
        compare("UB_PULSE_CTRL_" + text.split()[0].upper(), bit(position), "PULSE_CTRL")
    delay = re.match(r"\[(\d+):(\d+)\] frames", rows.get("PULSE_DELAY", ""))
    if not delay:
        raise Failure("PULSE_DELAY field not found in the specification")
    compare("UB_PULSE_DELAY_MASK", field(int(delay.group(2)),
                                         int(delay.group(1)) - int(delay.group(2)) + 1),
            "PULSE_DELAY")
    fields = bit_fields(rows.get("PULSE_CMD", ""))
    if len(fields) != 1 or not fields[0][1].startswith("swap"):
        raise Failure("PULSE_CMD field not found in the specification")
    compare("UB_PULSE_CMD_SWAP", bit(fields[0][0]), "PULSE_CMD")

    state_text = rows.get("PULSE_STATE", "")
    state = re.search(r"\[(\d+):(\d+)\] state \(([^)]*)\)", state_text)
    segment = re.search(r"\[(\d+):(\d+)\] segment", state_text)
    if not state or not segment:
        raise Failure("PULSE_STATE fields not found in the specification")
    high, low = int(state.group(1)), int(state.group(2))
    compare("UB_PULSE_STATE_SHIFT", low, "PULSE_STATE")
    compare("UB_PULSE_STATE_MASK", field(low, high - low + 1), "PULSE_STATE")
    values = re.findall(r"(\d+) (\w+)", state.group(3))
    if sorted(text for _, text in values) != sorted(PULSE_STATE_NAMES):
        raise Failure("PULSE_STATE values in the specification differ from the known list")
    for value, text in values:
        compare("UB_PULSE_STATE_" + PULSE_STATE_NAMES[text], int(value), "PULSE_STATE")
    high, low = int(segment.group(1)), int(segment.group(2))
    compare("UB_PULSE_STATE_SEGMENT_SHIFT", low, "PULSE_STATE")
    compare("UB_PULSE_STATE_SEGMENT_MASK", field(low, high - low + 1), "PULSE_STATE")
    named = sorted(text for _, text in bit_fields(state_text))
    if named != sorted(PULSE_STATE_BITS):
        raise Failure("PULSE_STATE bits in the specification differ from the known list")
    for position, text in bit_fields(state_text):
        compare("UB_PULSE_STATE_" + PULSE_STATE_BITS[text], bit(position), "PULSE_STATE")

    # window address and words
    text = section_text(path, "Pulse table access")
    address = re.search(r"Word w \(0 to (\d+)\) of segment j of half h of channel k is at "
                        r"``0x([0-9A-Fa-f]+) \+ 0x([0-9A-Fa-f]+) k \+ 0x([0-9A-Fa-f]+) h "
                        r"\+ 0x([0-9A-Fa-f]+) j \+ (\d+) w``", text)
    if not address:
        raise Failure("pulse table address not found in the specification")
    compare("UB_PULSE_LAST_WORD", int(address.group(1)), "pulse table words")
    for k in range(ARG_RANGE["k"]):
        compare(f"UB_PULSE_TABLE_BASE({k})", int(address.group(2), 16)
                + k * int(address.group(3), 16), "pulse table address")
    for half in range(ARG_RANGE["h"]):
        compare(f"UB_PULSE_TABLE_HALF({half})", half * int(address.group(4), 16),
                "pulse table address")
    for segment in range(ARG_RANGE["j"]):
        compare(f"UB_PULSE_TABLE_SEGMENT({segment})", segment * int(address.group(5), 16),
                "pulse table address")
    for w in range(ARG_RANGE["w"]):
        compare(f"UB_PULSE_TABLE_WORD({w})", w * int(address.group(6)), "pulse table address")
    duration = re.search(r"a duration of 1 to 2\^(\d+) - 1 frames", section_text(path, "Segments"))
    if not duration:
        raise Failure("segment duration range not found in the specification")
    compare("UB_PULSE_DURATION_MAX", (1 << int(duration.group(1))) - 1, "segment duration")

    words = table_by_header(all_tables, "word")
    if [int(row[0]) for row in words] != list(range(header["UB_PULSE_WORDS"])):
        raise Failure("pulse table words in the specification differ from UB_PULSE_WORDS")
    masks = {"VALUE": header["UB_PULSE_VALUE_MASK"],
             "DURATION_LOW": header["UB_PULSE_DURATION_LOW_MASK"],
             "DURATION_HIGH": header["UB_PULSE_DURATION_HIGH_MASK"],
             "COLLAPSE": header["UB_PULSE_COLLAPSE"], "TUNER": header["UB_PULSE_TUNER"],
             "LAST": header["UB_PULSE_LAST"]}
    for row in words:
        w = int(row[0])
        compare(f"UB_PULSE_TABLE_WORD({w})", int(row[1], 16), f"pulse table word {w}")
        cells = re.findall(r"\[(\d+)(?::(\d+))?\]\s*([^,\[]+)", row[2])
        if not cells:
            raise Failure(f"unparsed fields of pulse table word {w}: {row[2]}")
        for high, low, name in cells:
            name = name.strip()
            if name not in PULSE_WORD_FIELDS:
                raise Failure(f"unknown field of pulse table word {w}: {name}")
            low = int(low) if low else int(high)
            comparison.checked += 1
            if masks[PULSE_WORD_FIELDS[name]] != field(low, int(high) - low + 1):
                problems.append(f"pulse table word {w} field {name} is [{high}:{low}] in the "
                                f"specification, the header mask is "
                                f"{masks[PULSE_WORD_FIELDS[name]]:#x}")
            bits = re.fullmatch(r"duration bits (\d+):(\d+)", name)
            if bits and int(bits.group(2)) == 0:
                compare("UB_PULSE_DURATION_LOW_BITS", int(bits.group(1)) + 1, "duration bits")
        if "written last" in row[2]:
            compare("UB_PULSE_LAST_WORD", w, "the landing word")
    return problems, comparison.checked


def check_reset(name, text, header, used):
    """Compare one reset cell with the header's reset macros."""
    text = text.strip()
    problems = []
    if name in ("BUILD",):
        return problems
    if name == "ID":
        want = int(text, 16)
        if header["UB_ID_VALUE"] != want:
            problems.append("UB_ID_VALUE differs from the specification")
        return problems
    if re.match(r"^(REF|CAV|FWD)_TAP_(RE|IM)$", name):
        if name.endswith("_IM"):
            if text != "0" and not text.startswith("as ``REF_TAP``"):
                problems.append(f"{name} reset is not zero")
            return problems
        if text.startswith("as ``REF_TAP``"):
            return problems
        match = re.fullmatch(r"0x([0-9A-Fa-f]+) for t = 0, else 0", text)
        if not match:
            raise Failure(f"unparsed reset for {name}: {text}")
        used.add("UB_TAP_RE0_RESET")
        if header["UB_TAP_RE0_RESET"] != int(match.group(1), 16):
            problems.append("UB_TAP_RE0_RESET differs from the specification")
        return problems
    # a reset that names the channel index holds it in the leader field
    if text == "k":
        for k in range(ARG_RANGE["k"]):
            macro = f"UB_{name}_RESET({k})"
            if macro not in header:
                problems.append(f"{macro} missing for the reset of channel {k}")
            elif header[macro] != k << header["UB_VS_CTRL_LEADER_SHIFT"]:
                problems.append(f"{macro} is {header[macro]:#x}, specification leader {k}")
        return problems
    if re.fullmatch(r"0x[0-9A-Fa-f]+", text):
        want = int(text, 16)
    elif re.fullmatch(r"\d+", text):
        want = int(text)
    else:
        raise Failure(f"unparsed reset for {name}: {text}")
    macro = f"UB_{name}_RESET"
    if want == 0:
        if macro in header:
            problems.append(f"{macro} defined for a register that resets to zero")
    elif macro not in header:
        problems.append(f"{macro} missing for reset {want:#x}")
    else:
        used.add(macro)
        if header[macro] != want:
            problems.append(f"{macro} is {header[macro]:#x}, specification {want:#x}")
    return problems


def main():
    parser = argparse.ArgumentParser(
        description="Compare the C register header with the register package and the specification")
    parser.add_argument("--header", default=os.path.join(ROOT, "sw", "ub_llrf_regs.h"))
    parser.add_argument("--package", default=os.path.join(ROOT, "rtl", "ub_reg_pkg.sv"))
    parser.add_argument("--base-package", default=os.path.join(ROOT, "rtl", "ub_pkg.sv"))
    parser.add_argument("--spec", default=os.path.join(ROOT, "doc", "interface.rst"))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "header"))
    parser.add_argument("--cc", default=os.environ.get("CC", "cc"))
    args = parser.parse_args()

    try:
        os.makedirs(args.build, exist_ok=True)
        base_values = parse_package(args.base_package, strict=False)
        reg = Tracker(parse_package(args.package, strict=True, other=base_values), "ub_reg_pkg")
        base = Tracker(base_values, "ub_pkg")
        causes = struct_bits(args.base_package, "ff_cause_t")
        words = (struct_layout(args.base_package, "pulse_word0_t", base_values),
                 struct_layout(args.base_package, "pulse_word1_t", base_values))
        ARG_RANGE["e"] = base["FF_ENTRIES"]
        ARG_RANGE["h"] = reg["PULSE_TABLE_STRIDE"] // reg["PULSE_TABLE_HALF_STRIDE"]
        ARG_RANGE["j"] = base["PULSE_SEGMENTS"]
        ARG_RANGE["w"] = reg["PULSE_WORDS"]
        macros = parse_header(args.header)
        header = evaluate_header(os.path.abspath(args.header), macros, args.build, args.cc)

        problems = []
        expected = expected_values(reg, base)
        for name in sorted(set(header) | set(expected)):
            if name not in expected:
                problems.append(f"{name} is in the header but not derived from the package")
            elif name not in header:
                problems.append(f"{name} is missing from the header")
            elif header[name] != expected[name]:
                problems.append(f"{name} is {header[name]:#x}, package gives {expected[name]:#x}")
        problems += package_self_checks(reg, base, causes, words)
        unused = sorted(set(reg.values) - reg.used)
        for name in unused:
            problems.append(f"package parameter {name} is not compared with the header")

        spec_problems, spec_rows = check_spec(args.spec, header)
        problems += spec_problems
    except (Failure, subprocess.CalledProcessError, OSError) as error:
        print(f"header check failed: {error}")
        return 1

    for problem in problems:
        print("MISMATCH:", problem)
    print(f"{len(header)} header values against the package, {spec_rows} against the specification")
    if problems:
        print(f"header check failed: {len(problems)} mismatches")
        return 1
    print("header check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
