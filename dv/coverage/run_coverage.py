#!/usr/bin/env python3
import argparse
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PYTHON = sys.executable
SEED = 1
HOLD_TESTS = ("hold-iq", "hold-ap")

# Unit benches that run without the top level: name, top module, file list, extra build
# options, preparation, plusargs and a check of the log or dump. {run} is the run folder.
UNITS = [
    dict(name="ddc", top="tb_ddc", files="dv/unit/ddc/files.f",
         prepare=[[PYTHON, "dv/unit/ddc/gen_stimulus.py", "--out", "{run}"]],
         args=["+stim_dir={run}"],
         check=[[PYTHON, "dv/unit/ddc/check_results.py", "--dir", "{run}"]]),
    dict(name="fault", top="tb_ub_fault_mgr", files="dv/unit/fault/files.f"),
    dict(name="ram", top="tb_ub_ram_sp", files="dv/unit/ram/files.f"),
    dict(name="regfile-small", top="tb_ub_regfile", files="dv/unit/regfile/files.f",
         build=["-GNUM_CHANNELS=3"]),
    dict(name="regfile-large", top="tb_ub_regfile", files="dv/unit/regfile/files.f",
         build=["-GNUM_CHANNELS=6"]),
    dict(name="sincos", top="tb_ub_sincos", files="dv/unit/sincos/files.f"),
    dict(name="pll", top="tb_ub_ref_pll", files="dv/unit/pll/files.f",
         prepare=[[PYTHON, "dv/unit/pll/gen_pll_vectors.py", "--out", "{run}", "--seed",
                   str(SEED)]],
         args=["+vectors={run}"]),
    dict(name="synth", top="tb_synth", files="dv/unit/synth/files.f",
         args=["+clocks=50000", f"+seed={SEED}"]),
    dict(name="ctrl", top="tb_ub_chan_ctrl", files="dv/unit/ctrl/files.f",
         args=["+stim=dv/tests/cases/ctrl_unit.stim", "+dump={run}/dump.txt",
               f"+carrier_seed={SEED}"],
         check=[[PYTHON, "dv/unit/ctrl/check_ctrl.py", "{run}/dump.txt",
                 "dv/tests/cases/ctrl_unit.segments"]]),
]


def verilator_command(verilator, obj, top, files, extra):
    return [verilator, "--binary", "--timing", "--assert", "-O2", "-j", "2",
            "--timescale", "1ns/1ps", "-Wno-fatal", "-Wno-lint", "-Wno-style",
            "-Wno-TIMESCALEMOD", "--coverage-line", *extra, "--Mdir", str(obj),
            "--top-module", top, "-F", files, "-o", top]


def run_logged(command, log, cwd=ROOT):
    with open(log, "w") as out:
        return subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT).returncode


def passed(log):
    # The bench's last line of its own, below the simulator's summary lines
    lines = [line for line in Path(log).read_text().splitlines() if not line.startswith("- ")]
    return bool(lines) and lines[-1].strip() == "TEST PASSED"


def simulate(binary, run, name, args):
    run.mkdir(parents=True, exist_ok=True)
    data = run / "coverage.dat"
    data.unlink(missing_ok=True)
    log = run / "sim.log"
    status = run_logged([str(binary), f"+verilator+seed+{SEED}", "+verilator+rand+reset+2",
                         f"+verilator+coverage+file+{data}", *args], log)
    if status != 0 or not passed(log):
        data.unlink(missing_ok=True)
        return f"{name}: failed (exit {status}), see {log}"
    if not data.exists():
        return f"{name}: passed but wrote no coverage data"
    return None


def run_unit(unit, build, verilator):
    folder = build / "units" / unit["name"]
    folder.mkdir(parents=True, exist_ok=True)
    binary = folder / "obj" / unit["top"]
    command = verilator_command(verilator, folder / "obj", unit["top"], unit["files"],
                                unit.get("build", []))
    if run_logged(command, folder / "build.log") != 0:
        return f"unit {unit['name']}: Verilator build failed, see {folder / 'build.log'}"
    fill = {"run": str(folder)}
    for step in unit.get("prepare", []):
        if run_logged([part.format(**fill) for part in step], folder / "prepare.log") != 0:
            return f"unit {unit['name']}: preparation failed, see {folder / 'prepare.log'}"
    failure = simulate(binary, folder, f"unit {unit['name']}",
                       [arg.format(**fill) for arg in unit.get("args", [])])
    if failure:
        return failure
    # A run that fails its check adds no coverage
    for step in unit.get("check", []):
        if run_logged([part.format(**fill) for part in step], folder / "check.log") != 0:
            (folder / "coverage.dat").unlink(missing_ok=True)
            return f"unit {unit['name']}: model check failed, see {folder / 'check.log'}"
    return None


def run_top(binary, build, tests, jobs):
    runs = build / "top"
    failures = []
    latency_file = runs / "latency" / "latency.txt"
    first = ["latency"] if "latency" in tests else []
    if first:
        failure = simulate(binary, runs / "latency", "top latency",
                           ["+test=latency", f"+latency_out={latency_file}"])
        if failure:
            failures.append(failure)
    measured = latency_file.read_text().split() if latency_file.exists() else []

    # The capture tests read their vectors from the model, which no make prerequisite writes here
    vectors = runs / "capture_vectors.txt"
    runs.mkdir(parents=True, exist_ok=True)
    vectors_made = not any(test.startswith("capture-") for test in tests) or run_logged(
        [PYTHON, "dv/model/capture_vectors.py", str(vectors)], build / "capture_vectors.log") == 0

    def one(test):
        args = [f"+test={test}"]
        if test.startswith("capture-"):
            if not vectors_made:
                return f"top {test}: no capture vectors, see {build / 'capture_vectors.log'}"
            args.append(f"+capture_vectors={vectors}")
        if test in HOLD_TESTS:
            if len(measured) < 2:
                return f"top {test}: no measured latency, so the test cannot run"
            args += [f"+latency_iq={measured[0]}", f"+latency_ap={measured[1]}"]
        return simulate(binary, runs / test, f"top {test}", args)

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        failures += [f for f in pool.map(one, [t for t in tests if t != "latency"]) if f]
    return failures


def main():
    parser = argparse.ArgumentParser(description="Coverage runs of the top bench and units.")
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--top-binary", type=Path, required=True)
    parser.add_argument("--tests", required=True, help="top-level test names")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--units", default=" ".join(unit["name"] for unit in UNITS))
    parser.add_argument("--jobs", type=int, default=4, help="simulations at a time")
    parser.add_argument("--build-jobs", type=int, default=2, help="unit builds at a time")
    args = parser.parse_args()

    build = args.build.resolve()
    failures = run_top(args.top_binary.resolve(), build, args.tests.split(), args.jobs)
    chosen = set(args.units.split())
    unknown = chosen - {unit["name"] for unit in UNITS}
    if unknown:
        failures.append(f"unknown units: {' '.join(sorted(unknown))}")
    with ThreadPoolExecutor(max_workers=args.build_jobs) as pool:
        results = pool.map(lambda unit: run_unit(unit, build, args.verilator),
                           [unit for unit in UNITS if unit["name"] in chosen])
        failures += [f for f in results if f]

    data = sorted(str(path) for path in build.glob("*/*/coverage.dat"))
    listing = build / "runs.txt"
    listing.write_text("\n".join(data) + "\n")
    for failure in failures:
        print(f"FAIL: {failure}")
    print(f"{len(data)} coverage files, {len(failures)} failed runs")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
