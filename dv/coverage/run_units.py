#!/usr/bin/env python3
import argparse
import shlex
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PYTHON = sys.executable
SEED = 1

# Unit benches, longest build first: name, top module, file list, build options, preparation,
# plusargs and a check of the log or dump. {run} is the run folder.
UNITS = [
    # Its bench writes one variable both blocking and non-blocking, which Verilator refuses
    # unless the tasks are inlined
    dict(name="synth", top="tb_synth", files="dv/unit/synth/files.f", inline=True,
         args=["+clocks=50000", f"+seed={SEED}"]),
    dict(name="regfile-large", top="tb_ub_regfile", files="dv/unit/regfile/files.f",
         build=["-GNUM_CHANNELS=6"]),
    dict(name="regfile-small", top="tb_ub_regfile", files="dv/unit/regfile/files.f",
         build=["-GNUM_CHANNELS=3"]),
    dict(name="pll", top="tb_ub_ref_pll", files="dv/unit/pll/files.f",
         prepare=[[PYTHON, "dv/unit/pll/gen_pll_vectors.py", "--out", "{run}", "--seed",
                   str(SEED)]],
         args=["+vectors={run}"]),
    dict(name="ctrl", top="tb_ub_chan_ctrl", files="dv/unit/ctrl/files.f",
         args=["+stim=dv/tests/cases/ctrl_unit.stim", "+dump={run}/dump.txt",
               f"+carrier_seed={SEED}"],
         check=[[PYTHON, "dv/unit/ctrl/check_ctrl.py", "{run}/dump.txt",
                 "dv/tests/cases/ctrl_unit.segments"]]),
    dict(name="ctrl-phase-wrap", top="tb_ub_chan_ctrl", files="dv/unit/ctrl/files.f",
         prepare=[[PYTHON, "dv/unit/ctrl/gen_ctrl_phase_wrap_stim.py", "-o",
                   "{run}/phase_wrap.stim"]],
         args=["+stim={run}/phase_wrap.stim", "+dump={run}/dump.txt", f"+carrier_seed={SEED}"],
         check=[[PYTHON, "dv/unit/ctrl/check_ctrl_phase_wrap.py", "{run}/dump.txt",
                 "{run}/phase_wrap.stim", "{run}/phase_wrap.segments"]]),
    dict(name="ddc", top="tb_ddc", files="dv/unit/ddc/files.f",
         prepare=[[PYTHON, "dv/unit/ddc/gen_stimulus.py", "--out", "{run}"]],
         args=["+stim_dir={run}"],
         check=[[PYTHON, "dv/unit/ddc/check_results.py", "--dir", "{run}"]]),
    dict(name="capture", top="tb_ub_capture", files="dv/unit/capture/files.f"),
    # Its bench presets a counter of the monitor through a hierarchical name, which Verilator
    # refuses unless the tasks are inlined
    dict(name="monitor", top="tb_ub_ref_monitor", files="dv/unit/monitor/files.f", inline=True),
    dict(name="sincos", top="tb_ub_sincos", files="dv/unit/sincos/files.f"),
    dict(name="fault", top="tb_ub_fault_mgr", files="dv/unit/fault/files.f"),
    dict(name="ram", top="tb_ub_ram_sp", files="dv/unit/ram/files.f"),
    dict(name="tuner", top="tb_ub_tuner", files="dv/unit/tuner/files.f", inline=True),
    dict(name="freq-track", top="tb_ub_freq_track", files="dv/unit/freq_track/files.f"),
    dict(name="ff-table", top="tb_ub_ff_table", files="dv/unit/ff_table/files.f",
         prepare=[[PYTHON, "dv/unit/ff_table/gen_ff_table.py", "--seed", str(SEED), "-o",
                   "{run}/vectors.txt"]],
         args=["+vectors={run}/vectors.txt"]),
    dict(name="pulse-seq", top="tb_ub_pulse_seq", files="dv/unit/pulse_seq/files.f",
         prepare=[[PYTHON, "dv/unit/pulse_seq/gen_pulse_seq.py", "--seed", str(SEED), "-o",
                   "{run}/vectors.txt"]],
         args=["+vectors={run}/vectors.txt"]),
]


def run_logged(command, log, timeout=None):
    with open(log, "w") as out:
        try:
            return subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\ntimed out after {timeout} s\n")
            return 124


def passed(log):
    # The bench's own last line, above the simulator's summary lines
    lines = [line for line in Path(log).read_text().splitlines() if not line.startswith("- ")]
    return bool(lines) and lines[-1].strip() == "TEST PASSED"


def runtime_flags(args, folder, makefile):
    result = subprocess.run([args.make, "--no-print-directory", "-s", "-C", str(folder), "-f",
                             makefile, "-f", str(ROOT / "dv/coverage/runtime.mk"),
                             "coverage-runtime-flags"], cwd=ROOT, capture_output=True, text=True)
    return result.stdout.split() if result.returncode == 0 else None


def take_runtime(args, obj, makefile):
    # Objects of another build are taken only if they were compiled with the same flags, and
    # a copy is newer than this build's makefile, so make keeps it
    if not args.runtime:
        return False
    theirs = runtime_flags(args, args.runtime.parent, args.runtime.name)
    ours = runtime_flags(args, obj, makefile)
    if not ours or ours != theirs:
        return False
    objects = [word for word in ours if word.endswith(".o")]
    if not all((args.runtime.parent / name).is_file() for name in objects):
        return False
    for name in objects:
        shutil.copyfile(args.runtime.parent / name, obj / name)
    return True


def build(unit, folder, args):
    obj = folder / "obj"
    inline = [] if unit.get("inline") else shlex.split(args.no_inline)
    verilate = [args.verilator, "--cc", "--exe", "--main", *shlex.split(args.options), *inline,
                *unit.get("build", []), "--Mdir", str(obj), "--top-module", unit["top"],
                "-F", unit["files"], "-o", unit["top"]]
    if run_logged(verilate, folder / "verilate.log") != 0:
        return f"Verilator failed, see {folder / 'verilate.log'}"
    makefile = f"V{unit['top']}.mk"
    if not take_runtime(args, obj, makefile):
        print(f"unit {unit['name']}: compiles its own run-time library")

    # The C++ is compiled by make, which takes its share of the calling make's jobs
    compile_command = [args.make, "-C", str(obj), "-f", makefile,
                       *shlex.split(args.compile_options)]
    if run_logged(compile_command, folder / "compile.log") != 0:
        return f"C++ compile failed, see {folder / 'compile.log'}"
    return None


def run_unit(unit, args):
    folder = args.build.resolve() / unit["name"]
    folder.mkdir(parents=True, exist_ok=True)
    data = folder / "coverage.dat"
    data.unlink(missing_ok=True)
    failure = build(unit, folder, args)
    if failure:
        return f"unit {unit['name']}: {failure}"

    fill = {"run": str(folder)}
    for step in unit.get("prepare", []):
        if run_logged([part.format(**fill) for part in step], folder / "prepare.log") != 0:
            return f"unit {unit['name']}: preparation failed, see {folder / 'prepare.log'}"

    log = folder / "sim.log"
    command = [str(folder / "obj" / unit["top"]), f"+verilator+seed+{SEED}",
               "+verilator+rand+reset+2", f"+verilator+coverage+file+{data}",
               *[arg.format(**fill) for arg in unit.get("args", [])]]
    status = run_logged(command, log, timeout=args.timeout)
    if status != 0 or not passed(log):
        data.unlink(missing_ok=True)
        return f"unit {unit['name']}: failed (exit {status}), see {log}"
    if not data.exists():
        return f"unit {unit['name']}: passed but wrote no coverage data"

    # A run that fails its check adds no coverage
    for step in unit.get("check", []):
        if run_logged([part.format(**fill) for part in step], folder / "check.log") != 0:
            data.unlink(missing_ok=True)
            return f"unit {unit['name']}: model check failed, see {folder / 'check.log'}"
    return None


def main():
    parser = argparse.ArgumentParser(description="Coverage runs of the unit benches.")
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--list", type=Path, required=True,
                        help="file that receives the coverage data of every passed run")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--options", required=True, help="Verilator options of every bench")
    parser.add_argument("--no-inline", default="", help="Verilator options that keep tasks whole")
    parser.add_argument("--runtime", type=Path,
                        help="Verilator makefile of a build whose run-time library is compiled")
    parser.add_argument("--make", default="make")
    parser.add_argument("--compile-options", default="", help="make variables of the C++ build")
    parser.add_argument("--units", default=" ".join(unit["name"] for unit in UNITS
                                                 if "skip" not in unit))
    parser.add_argument("--jobs", type=int, default=4, help="benches at a time")
    parser.add_argument("--timeout", type=int, default=900, help="seconds for one run")
    args = parser.parse_args()

    chosen = args.units.split()
    unknown = set(chosen) - {unit["name"] for unit in UNITS}
    if unknown:
        raise SystemExit(f"unknown units: {' '.join(sorted(unknown))}")
    args.list.unlink(missing_ok=True)
    for unit in UNITS:
        if unit["name"] not in chosen:
            print(f"unit {unit['name']}: not run, {unit.get('skip', 'not chosen')}")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        failures = [f for f in pool.map(lambda unit: run_unit(unit, args),
                                        [unit for unit in UNITS if unit["name"] in chosen]) if f]

    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        sys.exit(1)
    data = [str(args.build.resolve() / name / "coverage.dat") for name in chosen]
    args.list.write_text("\n".join(data) + "\n")
    print(f"{len(data)} unit benches passed")


if __name__ == "__main__":
    main()
