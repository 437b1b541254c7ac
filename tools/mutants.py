#!/usr/bin/env python3
"""Apply each mutant of doc/mutants.rst to a copy of the tree and run its test under Poppy."""

import argparse
import concurrent.futures
import os
import re
import shutil
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

TABLE = Path("doc/mutants.rst")
UNIT_DIR = Path("dv/unit")
WORK_DIR = Path("build/mutants")
MAX_WAIVED = 2
# A failed run is a kill only when a check of the bench, an assertion or the bench's watchdog
# ended it. A crash or a simulator error without one of these is not.
ASSERTION_FAILED = re.compile(r"assertion \S+ failed")
COPIED = ("rtl", "dv", "tools", "sw", "Makefile")
ROW = re.compile(r"^   \* - (?P<id>M\d+)\n     - ``(?P<file>[^`]+)``\n     - (?P<line>\d+)\n"
                 r"     - (?P<kind>control|data)\n     - ``(?P<old>.+)``\n     - ``(?P<new>.+)``\n"
                 r"     - ``(?P<test>[^`]+)``\n     - (?P<result>.*)\n", re.MULTILINE)


def run(command, log, timeout, cwd):
    # The runner's helper starts commands in the current folder, so a child shell changes folder.
    return run_tests.run_logged(["sh", "-c", 'cd "$0" && exec "$@"', str(cwd), *command], log, timeout)


def make_copy(target):
    shutil.rmtree(target, ignore_errors=True)
    target.mkdir(parents=True)
    for name in COPIED:
        if Path(name).is_dir():
            shutil.copytree(name, target / name, ignore=shutil.ignore_patterns("__pycache__"))
        elif Path(name).is_file():
            shutil.copy2(name, target / name)


def simulate(copy, test, seed, timeout):
    """Build, then run one seed of a test inside a copy; returns (state, detail)."""
    top, error = run_tests.read_top(UNIT_DIR / test)
    plusargs, plus_error = run_tests.read_plusargs(UNIT_DIR / test)
    state, state_error = run_tests.read_random_state(UNIT_DIR / test)
    if error or plus_error or state_error:
        return "error", error or plus_error or state_error
    files = ["-f", str(UNIT_DIR / test / "files.f"), "--top", top]
    code, timed_out = run(["poppy", "elab", *files], copy / "build.log", timeout, copy)
    if timed_out or code != 0:
        return ("timeout", "build stopped at its time limit") if timed_out else ("no-build", "")
    code, timed_out = run(["poppy", "sim", *run_tests.random_state_options(state, seed), *files,
                           "--seed", str(seed), *plusargs], copy / "run.log", timeout, copy)
    error = run_tests.judge(copy / "run.log", code, timed_out)
    if timed_out:
        return "timeout", "stopped at its time limit"
    if error is None:
        return "passed", ""
    text = (copy / "run.log").read_text(errors="replace")
    if run_tests.FAIL_MARK in text:
        return "failed", error
    assertion = ASSERTION_FAILED.search(text)
    if assertion:
        return "failed", assertion.group(0)
    return "error", f"{error} without a failed check or assertion"


def run_baseline(work, test, seed, timeout):
    copy = work / "base" / test
    make_copy(copy)
    return simulate(copy, test, seed, timeout)


def find_line(lines, row):
    """Index of the row's line: at its number, or the nearest copy after edits above it."""
    matches = [n for n, line in enumerate(lines) if line.strip() == row["old"]]
    return min(matches, key=lambda n: abs(n - row["line"] + 1)) if matches else None


def run_row(work, row, seed, timeout, prove_rows, jobs):
    copy = work / row["id"]
    make_copy(copy)
    path = copy / "rtl" / row["file"]
    lines = path.read_text().splitlines(keepends=True) if path.is_file() else []
    index = find_line(lines, row)
    if index is None:
        return "line gone", f"line {row['line']} of {row['file']} no longer reads as the table says"
    shutil.copy2(path, copy / f"{row['file']}.original")
    lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"] + "\n"
    path.write_text("".join(lines))
    if index + 1 != row["line"]:
        row["moved"] = index + 1

    state, detail = simulate(copy, row["test"], seed, timeout)
    if state == "failed":
        return "killed", detail
    if state != "passed":
        return state, detail
    # A row the table gives as equivalent or waived keeps that result; --prove proves it again.
    if row["result"].startswith("waived"):
        return "waived", "test passed, waived in the table"
    if prove_rows:
        return prove(row, copy, timeout, jobs)
    if row["result"].startswith("equivalent"):
        return "equivalent", "test passed, proof recorded in the table"
    return "survived", "test passed"


def prove(row, copy, timeout, jobs):
    """Show a surviving mutant equal to the original unit with eqy."""
    top = Path(row["file"]).stem
    proof = copy / "proof"
    shutil.rmtree(proof, ignore_errors=True)
    for side, source in (("gold", copy / f"{row['file']}.original"), ("gate", copy / "rtl" / row["file"])):
        (proof / side).mkdir(parents=True)
        shutil.copy2(source, proof / side / row["file"])
    options, sources = [], []
    for word in (UNIT_DIR / row["test"] / "files.f").read_text().split():
        if word.startswith("+incdir+"):
            options += ["-I", "../" + word[len("+incdir+"):]]
        elif word.startswith("+define+"):
            options += ["-D", word[len("+define+"):]]
        elif not word.startswith(str(UNIT_DIR)):
            sources.append(word)
    if f"rtl/{row['file']}" not in sources:
        return "error", f"rtl/{row['file']} not in the file list of {row['test']}"
    sections = ""
    for side in ("gold", "gate"):
        files = [f"{side}/{row['file']}" if f == f"rtl/{row['file']}" else f"../{f}" for f in sources]
        sections += f"[{side}]\nread_slang --top {top} {' '.join(options + files)}\nprep -top {top}\n\n"
    (proof / "proof.eqy").write_text(sections + "[strategy sat]\nuse sat\ndepth 10\n")
    code, timed_out = run(["eqy", "-f", "-j", str(jobs), "proof.eqy"], proof / "eqy.log", timeout, proof)
    if timed_out:
        return "timeout", "proof stopped at its time limit"
    if code == 0 and "Successfully proved designs equivalent" in (proof / "eqy.log").read_text(errors="replace"):
        return "equivalent", "proved by eqy"
    return "not proved", f"eqy exit code {code}, see {proof / 'eqy.log'}"


def record(text, results):
    """Write results and moved lines into the table; drop rows that do not build or lost their line."""
    removed = []
    for row_id, (state, _, moved) in results.items():
        match = next(m for m in ROW.finditer(text) if m.group("id") == row_id)
        if state in ("no-build", "line gone"):
            reason = "does not build" if state == "no-build" else "its line is gone"
            removed.append(f"* {row_id} (``{match.group('file')}`` line {match.group('line')}): {reason}.\n")
            text = text[:match.start()] + text[match.end():]
            continue
        block = match.group(0)
        if moved:
            block = block.replace(f"\n     - {match.group('line')}\n", f"\n     - {moved}\n", 1)
        block = block[:block.rindex("     - ")] + f"     - {state}\n"
        text = text[:match.start()] + block + text[match.end():]
    if removed:
        heading = "Removed rows\n------------\n\n"
        start = text.index(heading) + len(heading)
        end = text.index("\n\n", start)
        listed = "" if text[start:end + 1] == "None.\n" else text[start:end + 1]
        text = text[:start] + listed + "".join(removed) + text[end + 1:]
    return text


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rows", nargs="*", help="row ids such as M07; all rows when none")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=240.0, help="processor seconds per run (the wall clock allows four times as much)")
    parser.add_argument("--prove", action="store_true", help="prove the named survivors with eqy")
    parser.add_argument("--record", action="store_true", help="write the results into the table")
    parser.add_argument("--work-dir", type=Path, default=WORK_DIR, help="folder of the copies and logs")
    args = parser.parse_args()
    os.chdir(Path(__file__).resolve().parent.parent)
    work = args.work_dir

    text = TABLE.read_text() if TABLE.is_file() else ""
    rows = [dict(m.groupdict(), line=int(m.group("line"))) for m in ROW.finditer(text)]
    if not rows:
        print(f"no rows parsed from {TABLE}")
        return 1
    unknown = set(args.rows) - {row["id"] for row in rows}
    if unknown:
        print("no such row: " + ", ".join(sorted(unknown)))
        return 1
    waived = sorted(row["id"] for row in rows if row["result"].startswith("waived"))
    rows = [row for row in rows if not args.rows or row["id"] in args.rows]

    # A row whose test is missing or known failing cannot run, and fails the target.
    names = {p.name for p in UNIT_DIR.glob("*") if (p / "files.f").is_file()}
    known, _ = run_tests.read_known_failing(run_tests.KNOWN_FAILING, names)
    pending = [row for row in rows if row["test"] not in names or row["test"] in known]
    active = [row for row in rows if row not in pending]
    seeds, problems = {}, []
    for test in {row["test"] for row in active}:
        found, error = run_tests.read_seeds(UNIT_DIR / test)
        if error:
            problems.append(f"{test}: {error}")
        else:
            seeds[test] = found[0]
    active = [row for row in active if row["test"] in seeds]

    started = time.monotonic()
    results, failed = {}, []
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        # Every test must pass on the unmodified copy, or no kill can be trusted.
        base = {test: pool.submit(run_baseline, work, test, seed, args.timeout) for test, seed in seeds.items()}
        broken = set()
        for test, future in base.items():
            state, detail = future.result()
            if state != "passed":
                broken.add(test)
                print(f"BASE      {test} seed {seeds[test]} fails unmodified, its rows cannot run: {detail}", flush=True)
        pending += [row for row in active if row["test"] in broken]
        futures = {pool.submit(run_row, work, row, seeds[row["test"]], args.timeout, args.prove, args.jobs): row
                   for row in active if row["test"] not in broken}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            state, detail = future.result()
            results[row["id"]] = (state, detail, row.get("moved"))
            print(f"{state.upper():9} {row['id']} {row['file']}:{row.get('moved') or row['line']} {row['kind']} "
                  f"{row['test']} seed {seeds[row['test']]}: {detail}", flush=True)
            if state not in ("killed", "equivalent", "waived"):
                failed.append(f"{row['id']}: {state} ({detail})")
            elif state != row["result"]:
                failed.append(f"{row['id']}: {state}, but the table gives {row['result']}")

    elapsed = time.monotonic() - started
    passed = len(results) - len(failed)
    failed += [f"{r['id']}: pending, {r['test']} missing, known failing or failing unmodified" for r in pending]
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} rows waived ({', '.join(waived)}), at most {MAX_WAIVED} allowed")

    print(f"time {elapsed:.1f} s, copies and logs in {work}")
    for line in sorted(failed) + problems:
        print(f"FAILED {line}")
    if args.record and results:
        TABLE.write_text(record(text, results))
        print(f"results written to {TABLE}")
    print(f"{passed} passed, {len(failed) + len(problems)} failed")
    return 1 if failed or problems or not results else 0


if __name__ == "__main__":
    sys.exit(main())
