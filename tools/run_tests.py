#!/usr/bin/env python3
"""Run every unit test in dv/unit under the simulator and report pass and fail counts."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import resource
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

# A run is limited in processor seconds, so a loaded machine does not end a
# passing run. The wall clock only catches a run that waits without computing.
WALL_FACTOR = 4
SHELL_KILLED = (128 + signal.SIGXCPU, 128 + signal.SIGKILL)
CPU_KILLED = (-signal.SIGXCPU, -signal.SIGKILL, *SHELL_KILLED)


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600.0, help="processor seconds per run (the wall clock allows four times as much)")
    parser.add_argument("--build-timeout", type=float, default=3600.0,
                        help="wall-clock seconds per Verilator model build")
    parser.add_argument("--simulator", choices=["poppy", "verilator"], default="poppy")
    parser.add_argument("--unit-dir", type=Path, default=UNIT_DIR)
    parser.add_argument("--known-failing", type=Path, default=KNOWN_FAILING)
    parser.add_argument("--build-dir", type=Path, default=Path("build"),
                        help="folder of the logs, models and coverage data (default build)")
    parser.add_argument("--coverage", action="store_true",
                        help="Verilator only: runs write to <build-dir>/vcov, and each passing run "
                             "must leave its <test>.<seed>.dat there")
    parser.add_argument("--opt-fragment", type=Path,
                        help="write the optimization fragment of a translated model folder and stop")
    parser.add_argument("--add-files", type=Path, action="append", default=[],
                        help="Verilator only: a file list added to every build (may be repeated)")
    parser.add_argument("--seed", type=int, action="append",
                        help="run this seed in place of the seeds file (may be repeated)")
    parser.add_argument("--first-seed", action="append", default=[], metavar="TEST",
                        help="run only the first seed of this test's seeds file (may be repeated)")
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


def limit_processor_time(seconds):
    limit = max(1, int(seconds))
    resource.setrlimit(resource.RLIMIT_CPU, (limit, limit + 5))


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
            preexec_fn=lambda: limit_processor_time(timeout),
        )
        try:
            code = proc.wait(timeout=WALL_FACTOR * timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            out.write(f"\nrunner: killed after {WALL_FACTOR * timeout:.0f} s of wall time\n")
            return None, True
        if code in CPU_KILLED:
            out.write(f"\nrunner: stopped at its limit of {timeout:.0f} processor seconds\n")
            return code, True
        return code, False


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


# Every Verilator model is built with line and user coverage, so the coverage runs and the
# plain runs share one model. Gate optimization took 966 of the 1,039 s that the small
# build's top-level model needed to translate, so it is off. Functions that touch no module
# variable stay out of line and only loops of up to 200 statements are unrolled, which took
# that model from 101 MB to 64 MB of C++.
VERILATOR_OPTIONS = ["--main", "--exe", "--timing", "--cc", "--assert", "-Wno-fatal",
                     "-fno-gate", "-fno-inline-funcs-eager", "--unroll-stmts", "200",
                     "--coverage-line", "--coverage-user"]

# Each testbench process with a wait becomes one coroutine, and a top-level scenario with
# every task it calls copied in runs to 50,000 lines of C++. GCC took about 15 minutes on one
# such file at -O1 and 23 s at -O0, so a file that holds a coroutine of over COROUTINE_LINES
# lines is compiled at -O0. Those run once per test, while the design's evaluation stays at
# -O1.
OPT_DEFAULT = "-O1"
OPT_COROUTINE = "-O0"
COROUTINE_LINES = 1000


def longest_coroutine(text):
    longest = 0
    start = None
    for number, line in enumerate(text.splitlines()):
        if line.startswith("VlCoroutine "):
            start = number
        elif start is not None and line.startswith("}"):
            longest = max(longest, number - start)
            start = None
    return longest


def model_key(test_dir, top, add_files):
    """Tests with the same file lists and top share one compiled model."""
    digest = hashlib.sha1(top.encode())
    for path in [test_dir / "files.f", *add_files]:
        digest.update(path.read_bytes() + b"\0")
    return f"{top}-{digest.hexdigest()[:10]}"


def write_opt_fragment(obj):
    """Make fragment of the optimization level of every object of a translated model."""
    prefix = next(obj.glob("V*__ver.d")).name[:-len("__ver.d")]
    lines = [f"OPT_FAST := {OPT_DEFAULT}", f"OPT_GLOBAL := {OPT_DEFAULT}",
             f"OPT_SLOW := {OPT_COROUTINE}"]
    slow = []
    for source in sorted(obj.glob(f"{prefix}*.cpp")):
        if longest_coroutine(source.read_text(errors="replace")) > COROUTINE_LINES:
            slow.append(source.with_suffix(".o").name)
    # The fast precompiled header is built at OPT_FAST, and GCC refuses one built at another
    # level, so these objects take the slow header, which is built at the same level. Private
    # keeps the settings from reaching the headers they depend on.
    if slow:
        objects = " ".join(slow)
        lines += [f"{objects}: private OPT_FAST := {OPT_COROUTINE}",
                  f"{objects}: private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)",
                  f"{objects}: $(VK_PCH_H).slow.gch"]
    (obj / "wg_opt.mk").write_text("\n".join(lines) + "\n")
    return len(slow)


def verilator_run_command(test, seed, log_dir, model_dir, state, top, model, plusargs):
    # Every model counts coverage, and a run without a file named would write logs/ in the
    # tree. A passing coverage run must leave its own file, so an old one is removed first.
    data = log_dir / f"{test}.{seed}.dat"
    data.unlink(missing_ok=True)
    command = [str(model_dir / model / f"V{top}"), f"+verilator+seed+{seed}", *plusargs,
               f"+verilator+coverage+file+{data}"]

    # Verilator draws every variable without an initializer from its own seed, the
    # testbench's included; the module name and seed form do not apply.
    if state is not None:
        command.append("+verilator+rand+reset+2")
    return command, data


def verilator_make(unit_dir, users, tops, runs, jobs, build_timeout, run_timeout, model_dir,
                   log_dir, add_files):
    """Builds every model and runs every test under one make, so all share jobs slots.

    Each model is translated, then compiled by its own make under the top make's job
    server, and then its runs are made by another make under the same server, so no more
    than jobs compilers and runs go at once, and every run starts as soon as a slot is free
    after its model is built. The models with the most tests go first.
    runs maps a model to its (test, seed, command) list. Returns the build results
    {model: (error, log, translate seconds, compile seconds)} and the run results
    {(test, seed): (exit code or None, timed out, seconds)}.
    """
    model_dir.mkdir(parents=True, exist_ok=True)
    order = sorted(users, key=lambda m: (-len(users[m]), m))
    rules = []
    goals = []
    for model in order:
        test = users[model][0]
        top = tops[test]
        obj = model_dir / model
        log = model_dir / f"{model}.build.log"
        result = model_dir / f"{model}.result"
        result.unlink(missing_ok=True)
        command = ["verilator", *VERILATOR_OPTIONS, "-f", str(unit_dir / test / "files.f")]
        for path in add_files:
            command += ["-f", str(path)]
        command += ["--top-module", top, "-Mdir", str(obj)]
        # Runs of the model, made by the model's own script once it is built
        run_rules = []
        run_goals = []
        for test, seed, run in runs.get(model, []):
            name = f"run.{test}.{seed}"
            run_log = log_dir / f"{test}.{seed}.log"
            run_result = log_dir / f"{test}.{seed}.result"
            run_result.unlink(missing_ok=True)
            run_script = log_dir / f"{test}.{seed}.sh"
            run_script.write_text("\n".join([
                "start=$(date +%s%N)",
                f"echo '$ {shlex.join(run)}' > {run_log}",
                f"(ulimit -t {int(run_timeout)}; exec timeout -s KILL {int(WALL_FACTOR * run_timeout)} "
                f"{shlex.join(run)}) >> {run_log} 2>&1 < /dev/null",
                "rc=$?",
                f"case $rc in {'|'.join(map(str, SHELL_KILLED))}) echo 'runner: stopped at its processor or wall-time limit' >> {run_log};; esac",
                f"echo $rc $(( ($(date +%s%N) - start) / 1000000 )) > {run_result}",
                ""]))
            run_rules.append(f"{name}:\n\t@sh {run_script}\n")
            run_goals.append(name)
        run_makefile = model_dir / f"{model}.runs.mk"
        run_makefile.write_text(".PHONY: all " + " ".join(run_goals) + "\nall: "
                                + " ".join(run_goals) + "\n\n" + "\n".join(run_rules))

        script = model_dir / f"{model}.sh"
        script.write_text("\n".join([
            "start=$(date +%s)",
            f"echo '$ {shlex.join(command)}' > {shlex.quote(str(log))}",
            f"timeout -s KILL {int(build_timeout)} {shlex.join(command)} >> {log} 2>&1",
            "rc=$?",
            "middle=$(date +%s)",
            f"if [ $rc -eq 0 ]; then python3 {shlex.quote(__file__)} --opt-fragment {obj} >> {log} 2>&1; rc=$?; fi",
            f"if [ $rc -eq 0 ]; then timeout -s KILL {int(build_timeout)} make -C {obj} -f V{top}.mk -f wg_opt.mk V{top} >> {log} 2>&1; rc=$?; fi",
            f"echo $rc $((middle - start)) $(( $(date +%s) - middle )) > {result}",
            f"echo \"built {model}: exit code $rc\"",
            f"if [ $rc -eq 0 ]; then make --no-print-directory -k -f {run_makefile}; fi",
            ""]))
        rules.append(f"{model}:\n\t+@sh {script}\n")
        goals.append(model)

    makefile = model_dir / "models.mk"
    makefile.write_text(".PHONY: all " + " ".join(goals) + "\nall: " + " ".join(goals) + "\n\n"
                        + "\n".join(rules))
    subprocess.run(["make", "--no-print-directory", "-k", f"-j{max(1, jobs)}", "-f", str(makefile)],
                   stdin=subprocess.DEVNULL, check=False)

    builds = {}
    for model in order:
        log = model_dir / f"{model}.build.log"
        result = model_dir / f"{model}.result"
        if not result.is_file():
            builds[model] = ("build left no result", log, 0.0, 0.0)
            continue
        words = result.read_text().split()
        code, translate, compile_time = int(words[0]), float(words[1]), float(words[2])
        error = None
        if code == 137:
            error = "build time-out"
        elif code != 0:
            error = f"build failed, exit code {code}"
        builds[model] = (error, log, translate, compile_time)
    results = {}
    for model in order:
        for test, seed, _ in runs.get(model, []):
            run_result = log_dir / f"{test}.{seed}.result"
            if not run_result.is_file():
                results[(test, seed)] = (None, False, 0.0)
                continue
            code, milliseconds = (int(w) for w in run_result.read_text().split())
            results[(test, seed)] = (code, code in SHELL_KILLED, milliseconds / 1000)
    return builds, results


def main():
    args = parse_args()
    if args.opt_fragment:
        count = write_opt_fragment(args.opt_fragment)
        print(f"{count} files with coroutines over {COROUTINE_LINES} lines at {OPT_COROUTINE}, "
              f"the rest at {OPT_DEFAULT}")
        return 0
    os.chdir(Path(__file__).resolve().parent.parent)

    if args.simulator != "verilator" and (args.coverage or args.add_files):
        print("--coverage and --add-files need --simulator verilator")
        return 1
    for path in args.add_files:
        if not path.is_file():
            print(f"{path}: no such file list")
            return 1
    if args.simulator == "poppy":
        log_dir = args.build_dir / "test"
    elif args.coverage:
        log_dir = args.build_dir / "vcov"
    else:
        log_dir = args.build_dir / "vtest"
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
        if name in args.first_seed:
            seeds = seeds[:1]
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

    # BUILD AND RUNS (Verilator)
    # One model per file lists and top, so tests that differ only in plusargs share it.
    results = {}
    runnable = dict(tests)
    started = time.monotonic()
    if args.simulator == "verilator" and tests:
        model_dir = args.build_dir / "vmodel"
        models = {}
        users = {}
        runs = {}
        data = {}
        for test in tests:
            models[test] = model_key(args.unit_dir / test, tops[test], args.add_files)
            users.setdefault(models[test], []).append(test)
            for seed in tests[test]:
                command, data[(test, seed)] = verilator_run_command(
                    test, seed, log_dir, model_dir, states[test], tops[test], models[test],
                    plusargs[test])
                runs.setdefault(models[test], []).append((test, seed, command))
        builds, ran = verilator_make(args.unit_dir, users, tops, runs, args.jobs,
                                     args.build_timeout, args.timeout, model_dir, log_dir,
                                     args.add_files)
        for model, (error, log, translate, compile_time) in builds.items():
            print(f"{'BUILT' if error is None else 'FAIL':5} {model} for {len(users[model])} tests, "
                  f"translate {translate:.0f} s, compile {compile_time:.0f} s"
                  + ("" if error is None else f": {error} ({log})"), flush=True)
            if error:
                for test in users[model]:
                    del runnable[test]
                    problems.append((test, "-", f"{error} ({log})"))
        for (test, seed), (code, timed_out, seconds) in sorted(ran.items()):
            if test not in runnable:
                continue
            log = log_dir / f"{test}.{seed}.log"
            if code is None and not timed_out:
                error = "run left no result"
            else:
                error = judge(log, code, timed_out)
            if error is None and args.coverage and not data[(test, seed)].is_file():
                error = f"no coverage file {data[(test, seed)]}"
            results[(test, seed)] = (error, log)
            state = "PASS" if error is None else "FAIL"
            if error is not None and test in known:
                state = "KNOWN"
            print(f"{state:5} {test} seed {seed} {seconds:.1f} s"
                  + ("" if error is None else f": {error} ({log})"), flush=True)

    # RUNS (simulator)
    if args.simulator == "poppy":
        with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
            futures = {}
            for test, seeds in runnable.items():
                for seed in seeds:
                    future = pool.submit(run_poppy, args.unit_dir, test, seed, args.timeout,
                                         log_dir, states[test], tops[test], plusargs[test])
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
