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
COPIED = ("rtl", "dv", "tools", "sw", "Makefile")

ROW = re.compile(
    r"^   \* - (?P<id>M\d+)\n"
    r"     - ``(?P<file>[^`]+)``\n"
    r"     - (?P<line>\d+)\n"
    r"     - (?P<kind>control|data)\n"
    r"     - ``(?P<old>.+)``\n"
    r"     - ``(?P<new>.+)``\n"
    r"     - ``(?P<test>[^`]+)``\n"
    r"     - (?P<result>.*)\n",
    re.MULTILINE,
)


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rows", nargs="*", help="row ids such as M07; all rows when none")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=240.0, help="wall-clock seconds per run")
    parser.add_argument("--prove", action="store_true",
                        help="prove the named survivors equal to the original with eqy")
    parser.add_argument("--record", action="store_true",
                        help="write the results into the table and drop rows that do not build")
    return parser.parse_args()


def read_rows(text):
    rows = [m.groupdict() for m in ROW.finditer(text)]
    for row in rows:
        row["line"] = int(row["line"])
    return rows


def first_seed(test):
    seeds, error = run_tests.read_seeds(UNIT_DIR / test)
    return (seeds[0] if seeds else None), error


def known_failing():
    names = {p.name for p in UNIT_DIR.glob("*") if (p / "files.f").is_file()}
    known, _ = run_tests.read_known_failing(run_tests.KNOWN_FAILING, names)
    return known


def make_copy(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in COPIED:
        source = Path(name)
        if source.is_dir():
            shutil.copytree(source, target / name, ignore=shutil.ignore_patterns("__pycache__"))
        elif source.is_file():
            shutil.copy2(source, target / name)


def simulate(copy, test, seed, timeout):
    """Build, then run one seed of a test inside a copy; returns (state, detail)."""
    files = ["-f", str(UNIT_DIR / test / "files.f"), "--top", f"tb_{test}"]
    build_log = copy / "build.log"
    code, timed_out = run_logged(["poppy", "elab", *files], build_log, timeout, copy)
    if timed_out:
        return "timeout", "build stopped by the wall-clock limit"
    if code != 0:
        return "no-build", first_error(build_log)

    log = copy / "run.log"
    code, timed_out = run_logged(["poppy", "sim", *files, "--seed", str(seed)], log, timeout, copy)
    error = run_tests.judge(log, code, timed_out)
    if timed_out:
        return "timeout", "stopped by the wall-clock limit"
    if error is None:
        return "passed", ""
    return "failed", error


def run_logged(command, log, timeout, cwd):
    # The runner's helper starts the command in the current folder, so change
    # folder in a child shell rather than in this threaded process.
    wrapped = ["sh", "-c", 'cd "$0" && exec "$@"', str(cwd), *command]
    return run_tests.run_logged(wrapped, log, timeout)


def first_error(log):
    text = Path(log).read_text(errors="replace")
    for line in text.splitlines():
        if "error" in line.lower():
            return line.strip()[:200]
    return "build failed"


def run_baseline(test, seed, timeout):
    copy = WORK_DIR / "base" / test
    make_copy(copy)
    return simulate(copy, test, seed, timeout)


def run_row(row, seed, timeout, prove_rows=False, prove_jobs=1):
    copy = WORK_DIR / row["id"]
    make_copy(copy)
    path = copy / "rtl" / row["file"]
    if not path.is_file():
        return "line gone", f"{row['file']} missing"
    lines = path.read_text().splitlines(keepends=True)
    index = find_line(lines, row)
    if index is None:
        return "line gone", f"line {row['line']} no longer reads as the table says"
    shutil.copy2(path, copy / f"{row['file']}.original")
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    state, detail = simulate(copy, row["test"], seed, timeout)
    if index + 1 != row["line"]:
        row["moved"] = index + 1
    if state == "failed":
        return "killed", detail
    if state != "passed":
        return state, detail

    # SURVIVORS
    # A row the table already gives as equivalent or waived keeps that result;
    # --prove runs its eqy proof again.
    if row["result"].startswith("waived"):
        return "waived", "test passed, waived in the table"
    if prove_rows or row["result"].startswith("equivalent"):
        if not prove_rows:
            return "equivalent", "test passed, proof recorded in the table"
        return prove(row, timeout, prove_jobs)
    return "survived", "test passed"


def prove(row, timeout, jobs):
    """Show a surviving mutant equal to the original unit with eqy; returns (state, detail)."""
    copy = WORK_DIR / row["id"]
    top = Path(row["file"]).stem
    mutated = (copy / "rtl" / row["file"]).read_text()
    proof = copy / "proof"
    if proof.exists():
        shutil.rmtree(proof)
    (proof / "gold").mkdir(parents=True)
    (proof / "gate").mkdir()
    shutil.copy2(copy / f"{row['file']}.original", proof / "gold" / row["file"])
    (proof / "gate" / row["file"]).write_text(mutated)

    # Sources and defines of the unit, from its test's file list
    options = []
    sources = []
    for word in (UNIT_DIR / row["test"] / "files.f").read_text().split():
        if word.startswith("+incdir+"):
            options += ["-I", "../" + word[len("+incdir+"):]]
        elif word.startswith("+define+"):
            options += ["-D", word[len("+define+"):]]
        elif not word.startswith(str(UNIT_DIR)):
            sources.append(word)
    if f"rtl/{row['file']}" not in sources:
        return "error", f"rtl/{row['file']} not in the file list of {row['test']}"

    def script(side):
        files = [f"{side}/{row['file']}" if f == f"rtl/{row['file']}" else f"../{f}" for f in sources]
        return (f"read_slang --top {top} {' '.join(options + files)}\n"
                f"prep -top {top}\n")

    (proof / "proof.eqy").write_text(
        f"[gold]\n{script('gold')}\n[gate]\n{script('gate')}\n"
        "[strategy sat]\nuse sat\ndepth 10\n")
    log = proof / "eqy.log"
    code, timed_out = run_logged(["eqy", "-f", "-j", str(jobs), "proof.eqy"], log, timeout, proof)
    if timed_out:
        return "timeout", "proof stopped by the wall-clock limit"
    text = log.read_text(errors="replace")
    if code == 0 and "Successfully proved designs equivalent" in text:
        return "equivalent", "proved by eqy"
    return "not proved", f"eqy exit code {code}, see {log}"


def find_line(lines, row):
    """Index of the row's line: at its number, or the nearest copy after edits above it."""
    index = row["line"] - 1
    matches = [n for n, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda n: abs(n - index))


def record(text, results, moved):
    removed = []
    for row_id, (state, detail) in results.items():
        match = next(m for m in ROW.finditer(text) if m.group("id") == row_id)
        if state in ("no-build", "line gone"):
            reason = "does not build" if state == "no-build" else "its line is gone"
            removed.append(f"* {row_id} (``{match.group('file')}`` line {match.group('line')}): "
                           f"{reason}.\n")
            text = text[:match.start()] + text[match.end():]
            continue
        block = match.group(0)
        if moved.get(row_id):
            block = block.replace(f"\n     - {match.group('line')}\n", f"\n     - {moved[row_id]}\n", 1)
        block = block[:block.rindex("     - ")] + f"     - {state}\n"
        text = text[:match.start()] + block + text[match.end():]
    if removed:
        heading = "Removed rows\n------------\n\n"
        start = text.index(heading) + len(heading)
        end = text.index("\n\n", start)
        listed = text[start:end + 1]
        listed = "" if listed == "None.\n" else listed
        text = text[:start] + listed + "".join(removed) + text[end + 1:]
    return text


def main():
    args = parse_args()
    os.chdir(Path(__file__).resolve().parent.parent)
    if not TABLE.is_file():
        print(f"{TABLE} missing")
        return 1
    text = TABLE.read_text()
    rows = read_rows(text)
    if not rows:
        print(f"no rows parsed from {TABLE}")
        return 1
    unknown = [r for r in args.rows if r not in {row["id"] for row in rows}]
    if unknown:
        print("no such row: " + ", ".join(unknown))
        return 1
    if args.rows:
        rows = [row for row in rows if row["id"] in args.rows]

    # PENDING ROWS
    # A unit joins once its own test exists and is off the known-failing list.
    known = known_failing()
    active = []
    pending = []
    seeds = {}
    problems = []
    for row in rows:
        test = row["test"]
        if not (UNIT_DIR / test / "files.f").is_file() or test in known:
            pending.append(row)
            continue
        seed, error = first_seed(test)
        if error:
            problems.append(f"{row['id']} {test}: {error}")
            continue
        seeds[test] = seed
        active.append(row)

    started = time.monotonic()
    WORK_DIR.mkdir(parents=True, exist_ok=True)
    failed = []
    passed = 0
    results = {}
    moved = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        # BASELINE
        # Every test must pass on the unmodified copy, or no kill can be trusted.
        base = {test: pool.submit(run_baseline, test, seed, args.timeout)
                for test, seed in seeds.items()}
        # A test that fails unmodified leaves its rows pending, as before it first passed.
        broken = set()
        for test, future in base.items():
            state, detail = future.result()
            if state != "passed":
                broken.add(test)
                print(f"BASE      {test} seed {seeds[test]} fails unmodified, rows pending: {detail}",
                      flush=True)

        # MUTANTS
        futures = {}
        for row in active:
            if row["test"] in broken:
                pending.append(row)
                continue
            futures[pool.submit(run_row, row, seeds[row["test"]], args.timeout, args.prove,
                                args.jobs)] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            state, detail = future.result()
            results[row["id"]] = (state, detail)
            moved[row["id"]] = row.get("moved")
            where = f"{row['file']}:{row.get('moved') or row['line']} {row['kind']}"
            print(f"{state.upper():9} {row['id']} {where} {row['test']} seed {seeds[row['test']]}: "
                  f"{detail}", flush=True)
            if state in ("killed", "equivalent", "waived"):
                passed += 1
            else:
                failed.append(f"{row['id']}: {state} ({detail})")

    # SUMMARY
    print(f"time {time.monotonic() - started:.1f} s, copies and logs in {WORK_DIR}")
    if pending:
        pending.sort(key=lambda r: r["id"])
        print("pending, not run: " + ", ".join(f"{r['id']} ({r['test']})" for r in pending))
    for line in sorted(failed) + problems:
        print(f"FAILED {line}")
    if args.record and results:
        TABLE.write_text(record(text, results, moved))
        print(f"results written to {TABLE}")
    print(f"{passed} passed, {len(failed) + len(problems)} failed")
    return 1 if failed or problems or not results else 0


if __name__ == "__main__":
    sys.exit(main())
