#!/usr/bin/env python3
"""Run every unit test in dv/unit under the simulator and report pass and fail counts."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from pathlib import Path

UNIT_DIR = Path("dv/unit")
KNOWN_FAILING = Path("dv/known_failing.txt")
PASS_LINE = re.compile(r"^\s*TEST PASSED\s*$", re.MULTILINE)
FAIL_MARK = "TEST FAILED"


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600.0, help="wall-clock seconds per run")
    parser.add_argument("--build-timeout", type=float, default=3600.0,
                        help="wall-clock seconds per Verilator model build")
    parser.add_argument("--simulator", choices=["poppy", "verilator"], default="poppy")
    parser.add_argument("--unit-dir", type=Path, default=UNIT_DIR)
    parser.add_argument("--known-failing", type=Path, default=KNOWN_FAILING)
    parser.add_argument("--coverage", action="store_true",
                        help="Verilator only: build with line and user coverage, each run writing "
                             "<test>.<seed>.dat beside its log")
    parser.add_argument("--add-files", type=Path, action="append", default=[],
                        help="Verilator only: a file list added to every build (may be repeated)")
    parser.add_argument("--seed", type=int, action="append",
                        help="run this seed in place of the seeds file (may be repeated)")
    parser.add_argument("tests", nargs="*", help="run only these tests")
    return parser.parse_args()


def read_seeds(test_dir):
    path = test_dir / "seeds"
    if not path.exists():
        return [1], None
    seeds = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        word = line.split("#", 1)[0].strip()
        if not word:
            continue
        if not re.fullmatch(r"\d+", word):
            return [], f"{path}:{number}: not a seed: {line!r}"
        seeds.append(int(word))
    if not seeds:
        return [], f"{path}: no seed"
    return seeds, None


def read_top(test_dir):
    """Top module: the name in dv/unit/<test>/top, else tb_<test>."""
    path = test_dir / "top"
    if not path.exists():
        return f"tb_{test_dir.name}", None
    words = path.read_text().split("#", 1)[0].split()
    if len(words) != 1:
        return None, f"{path}: expected one module name"
    return words[0], None


def read_plusargs(test_dir):
    """Plusargs of dv/unit/<test>/plusargs, one a line, passed to the simulator at run time."""
    path = test_dir / "plusargs"
    if not path.exists():
        return [], None
    plusargs = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        word = line.split("#", 1)[0].strip()
        if not word:
            continue
        if not re.fullmatch(r"\+[A-Za-z_][\w]*(=\S*)?", word):
            return [], f"{path}:{number}: not a plusarg: {line!r}"
        plusargs.append(word)
    return plusargs, None


def model_key(test_dir, top):
    """Tests with the same file list text and top share one compiled model."""
    text = (test_dir / "files.f").read_bytes()
    return f"{top}-{hashlib.sha1(text + top.encode()).hexdigest()[:10]}"


def read_known_failing(path, names):
    known = {}
    errors = []
    if not path.exists():
        return known, errors
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split(None, 1)
        if len(fields) < 2:
            errors.append(f"{path}:{number}: needs a test name and a reason")
            continue
        if fields[0] not in names:
            errors.append(f"{path}:{number}: no test named {fields[0]}")
            continue
        known[fields[0]] = fields[1]
    return known, errors


def read_random_state(test_dir):
    """Module and seed form of a test that starts a part of the design in a random state.

    The marker file dv/unit/<test>/random_state holds the module name and the seed form:
    "seed" draws the state from the run's seed, a number fixes it.
    """
    path = test_dir / "random_state"
    if not path.exists():
        return None, None
    words = path.read_text().split("#", 1)[0].split()
    if len(words) != 2 or not (words[1] == "seed" or words[1].isdigit()):
        return None, f"{path}: expected a module name and 'seed' or a number"
    return (words[0], words[1]), None


def random_state_options(state, seed):
    """Poppy runs the module in two states, each bit drawn from the seed."""
    if state is None:
        return []
    module, form = state
    draw = seed if form == "seed" else int(form)
    return [f"--two-state=random:{draw}", "--two-state-module", module]


def run_logged(command, log, timeout, header=""):
    """Run one command with its own process group, output to log; returns (exit code, timed out)."""
    with open(log, "w") as out:
        out.write(header + "$ " + shlex.join(command) + "\n")
        out.flush()
        proc = subprocess.Popen(
            command,
            stdout=out,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
        try:
            return proc.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            out.write(f"\nrunner: killed after {timeout:.0f} s\n")
            return None, True


def judge(log, code, timed_out):
    if timed_out:
        return "time-out"
    text = Path(log).read_text(errors="replace")
    if FAIL_MARK in text:
        line = next(l for l in text.splitlines() if FAIL_MARK in l)
        return line.strip()[:200]
    if code != 0:
        return f"exit code {code}"
    if not PASS_LINE.search(text):
        return "no TEST PASSED line"
    return None


def run_poppy(unit_dir, test, seed, timeout, log_dir, state, top, plusargs):
    log = log_dir / f"{test}.{seed}.log"
    command = ["poppy", "sim", *random_state_options(state, seed), "-f",
               str(unit_dir / test / "files.f"), "--top", top, "--seed", str(seed), *plusargs]
    started = time.monotonic()
    code, timed_out = run_logged(command, log, timeout)
    return judge(log, code, timed_out), log, time.monotonic() - started


def build_verilator(unit_dir, test, top, model, timeout, build_dir, coverage, add_files):
    """Builds the model of one file list and top, named for the first test that uses it.

    The options keep the shared top-level models small enough to build. Gate optimization
    took 966 of the 1,039 s that the small build's model needed to translate. Functions
    that touch no module variable stay out of line, and only loops of up to 200 statements
    are unrolled, which took the model from 101 MB to 64 MB of C++. The C++ is compiled
    at -O1 in place of -Os.
    """
    obj = build_dir / model
    log = build_dir / f"{model}.build.log"
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
               "-fno-gate", "-fno-inline-funcs-eager", "--unroll-stmts", "200",
               "-CFLAGS", "-O1",
               "-f", str(unit_dir / test / "files.f"), "--top-module", top,
               "-Mdir", str(obj), "-j", "2"]
    if coverage:
        command += ["--coverage-line", "--coverage-user"]
    for path in add_files:
        command += ["-f", str(path)]
    started = time.monotonic()
    code, timed_out = run_logged(command, log, timeout)
    seconds = time.monotonic() - started
    if timed_out:
        return "build time-out", log, seconds
    if code != 0:
        return f"build failed, exit code {code}", log, seconds
    return None, log, seconds


def run_verilator(test, seed, timeout, build_dir, state, top, model, plusargs, coverage):
    log = build_dir / f"{test}.{seed}.log"
    command = [str(build_dir / model / f"V{top}"), f"+verilator+seed+{seed}", *plusargs]

    # A passing run must leave its own coverage file, so an old one is removed first.
    data = build_dir / f"{test}.{seed}.dat"
    if coverage:
        data.unlink(missing_ok=True)
        command.append(f"+verilator+coverage+file+{data}")

    # Verilator draws every variable without an initializer from its own seed, the
    # testbench's included; the module name and seed form do not apply.
    if state is not None:
        command.append("+verilator+rand+reset+2")
    started = time.monotonic()
    code, timed_out = run_logged(command, log, timeout)
    error = judge(log, code, timed_out)
    if error is None and coverage and not data.is_file():
        error = f"no coverage file {data}"
    return error, log, time.monotonic() - started


def main():
    args = parse_args()
    os.chdir(Path(__file__).resolve().parent.parent)

    if args.simulator != "verilator" and (args.coverage or args.add_files):
        print("--coverage and --add-files need --simulator verilator")
        return 1
    for path in args.add_files:
        if not path.is_file():
            print(f"{path}: no such file list")
            return 1
    if args.simulator == "poppy":
        log_dir = Path("build/test")
    elif args.coverage:
        log_dir = Path("build/vcov")
    else:
        log_dir = Path("build/vtest")
    log_dir.mkdir(parents=True, exist_ok=True)

    # DISCOVERY
    problems = []
    tests = {}
    states = {}
    tops = {}
    plusargs = {}
    for test_dir in sorted(p for p in args.unit_dir.glob("*") if p.is_dir()):
        name = test_dir.name
        if args.tests and name not in args.tests:
            continue
        if not (test_dir / "files.f").is_file():
            if any(test_dir.glob("*.sv")):
                problems.append((name, "-", f"{test_dir}/files.f missing"))
            else:
                print(f"note: {test_dir} has no files.f yet, not a test")
            continue
        seeds, error = read_seeds(test_dir)
        if args.seed:
            seeds = args.seed
        if error and not args.seed:
            problems.append((name, "-", error))
            continue
        state, error = read_random_state(test_dir)
        if error:
            problems.append((name, "-", error))
            continue
        top, error = read_top(test_dir)
        if error:
            problems.append((name, "-", error))
            continue
        plusargs[name], error = read_plusargs(test_dir)
        if error:
            problems.append((name, "-", error))
            continue
        tests[name] = seeds
        states[name] = state
        tops[name] = top
    for name in args.tests:
        if not (args.unit_dir / name).is_dir():
            problems.append((name, "-", "no such test"))

    all_names = {p.name for p in args.unit_dir.glob("*") if (p / "files.f").is_file()}
    known, known_errors = read_known_failing(args.known_failing, all_names)
    problems += [("known_failing", "-", e) for e in known_errors]

    # BUILD (Verilator only)
    # One model per file list text and top, so tests that differ only in plusargs share it.
    runnable = dict(tests)
    models = {}
    if args.simulator == "verilator" and tests:
        users = {}
        for test in tests:
            models[test] = model_key(args.unit_dir / test, tops[test])
            users.setdefault(models[test], []).append(test)
        started = time.monotonic()
        with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs // 2)) as pool:
            builds = {m: pool.submit(build_verilator, args.unit_dir, names[0], tops[names[0]], m,
                                     args.build_timeout, log_dir, args.coverage, args.add_files)
                      for m, names in users.items()}
            for model, future in builds.items():
                error, log, seconds = future.result()
                print(f"{'BUILT' if error is None else 'FAIL':5} {model} for {len(users[model])} "
                      f"tests {seconds:.1f} s" + ("" if error is None else f": {error} ({log})"),
                      flush=True)
                if error:
                    for test in users[model]:
                        del runnable[test]
                        problems.append((test, "-", f"{error} ({log})"))
        print(f"build time {time.monotonic() - started:.1f} s, {len(users)} models", flush=True)

    # RUNS
    results = {}
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        futures = {}
        for test, seeds in runnable.items():
            for seed in seeds:
                if args.simulator == "poppy":
                    future = pool.submit(run_poppy, args.unit_dir, test, seed, args.timeout, log_dir,
                                         states[test], tops[test], plusargs[test])
                else:
                    future = pool.submit(run_verilator, test, seed, args.timeout, log_dir,
                                         states[test], tops[test], models[test], plusargs[test],
                                         args.coverage)
                futures[future] = (test, seed)
        for future in concurrent.futures.as_completed(futures):
            test, seed = futures[future]
            error, log, seconds = future.result()
            results[(test, seed)] = (error, log)
            state = "PASS" if error is None else "FAIL"
            if error is not None and test in known:
                state = "KNOWN"
            print(f"{state:5} {test} seed {seed} {seconds:.1f} s"
                  + ("" if error is None else f": {error} ({log})"), flush=True)

    # SUMMARY
    passed = 0
    failed = []
    known_failing = []
    for test in sorted(runnable):
        runs = [(seed, *results[(test, seed)]) for seed in runnable[test]]
        errors = [(seed, error, log) for seed, error, log in runs if error is not None]
        if test in known:
            if errors:
                known_failing.append(f"{test} ({known[test]})")
                passed += len(runs) - len(errors)
            else:
                failed.append(f"{test}: passes now, take it off {args.known_failing}")
            continue
        passed += len(runs) - len(errors)
        failed += [f"{test} seed {seed}: {error} ({log})" for seed, error, log in errors]
    failed += [f"{name}: {error}" for name, _, error in problems]

    print(f"time {time.monotonic() - started:.1f} s, logs in {log_dir}")
    for line in failed:
        print(f"FAILED {line}")
    if known_failing:
        print("known failing: " + ", ".join(known_failing))
    if not results and not failed:
        print("no test ran")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
