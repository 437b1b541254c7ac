#!/usr/bin/env python3
"""Line, branch and cover point report of the RTL from merged Verilator coverage data."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

RTL_GLOB = "rtl/*.sv"
MODULE_LINE = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)


class ParseError(Exception):
    pass


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--line-info", type=Path, required=True,
                        help="lcov data of the line points")
    parser.add_argument("--branch-info", type=Path, required=True,
                        help="lcov data of the branch points")
    parser.add_argument("--data", type=Path, required=True, help="merged coverage data")
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--cover-points", type=Path, required=True)
    parser.add_argument("--target", type=float, required=True,
                        help="required line and branch figure, in percent")
    parser.add_argument("--minimum", type=float, default=0.0,
                        help="fail when the line or branch figure is below this, in percent")
    parser.add_argument("--runs", type=int, required=True, help="test runs merged")
    parser.add_argument("--scope", default="", help="one line saying which tests were merged")
    return parser.parse_args()


# INPUTS

def read_info(path):
    """Hit counts per file: lines {line: count} and branches {(line, block, name): count}."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    records = 0
    for number, text in enumerate(path.read_text().splitlines(), 1):
        where = f"{path}:{number}"
        if not text.strip():
            continue
        tag, _, value = text.partition(":")
        if tag == "TN":
            continue
        if tag == "SF":
            current = value
            continue
        if tag == "end_of_record":
            current = None
            records += 1
            continue
        if current is None:
            raise ParseError(f"{where}: {text!r} outside a file record")
        if tag == "DA":
            fields = value.split(",")
            if len(fields) < 2 or not fields[0].isdigit() or not fields[1].isdigit():
                raise ParseError(f"{where}: unparsed line record {text!r}")
            line = int(fields[0])
            lines[current][line] = lines[current].get(line, 0) + int(fields[1])
        elif tag == "BRDA":
            fields = value.split(",")
            if len(fields) != 4 or not fields[0].isdigit() or not (fields[3].isdigit() or fields[3] == "-"):
                raise ParseError(f"{where}: unparsed branch record {text!r}")
            key = (int(fields[0]), fields[1], fields[2])
            count = 0 if fields[3] == "-" else int(fields[3])
            branches[current][key] = branches[current].get(key, 0) + count
        elif tag in ("BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH"):
            continue
        else:
            raise ParseError(f"{where}: unknown record {text!r}")
    if current is not None:
        raise ParseError(f"{path}: last file record not ended")
    if records == 0:
        raise ParseError(f"{path}: no file record")
    return lines, branches


def read_points(path):
    """User points of the merged data: {(module, label): count}, counted over every instance."""
    points = defaultdict(int)
    total = 0
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            raise ParseError(f"{path}:{number}: unparsed point {text[:120]!r}")
        total += 1
        fields = {}
        for field in match.group(1).split("\x01"):
            if not field:
                continue
            key, sep, value = field.partition("\x02")
            if not sep:
                raise ParseError(f"{path}:{number}: unparsed field {field!r}")
            fields[key] = value
        if fields.get("t") != "user":
            continue
        page = fields.get("page", "")
        if not page.startswith("v_user/") or "o" not in fields:
            raise ParseError(f"{path}:{number}: user point without module or name")
        # A module specialized by its parameters carries a suffix such as __N8
        module = re.sub(r"__.*$", "", page[len("v_user/"):])
        points[(module, fields["o"])] += int(match.group(2))
    if total == 0:
        raise ParseError(f"{path}: no coverage point")
    if not points:
        raise ParseError(f"{path}: no cover point, so the models were built without user coverage")
    return points


def read_exclusions(path):
    """Entries of file | first line text | last line text or - | reason."""
    entries = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = [f.strip() for f in text.split("|")]
        if len(fields) != 4 or not all(fields):
            raise ParseError(f"{path}:{number}: expected file | first | last or - | reason")
        if len(fields[3].split()) < 4:
            raise ParseError(f"{path}:{number}: the reason must be a sentence")
        entries.append((number, *fields))
    return entries


def resolve_exclusions(entries, path):
    """Excluded lines per file, each with its entry; every anchor must match."""
    excluded = defaultdict(dict)
    resolved = []
    for number, file, first, last, reason in entries:
        source = Path(file)
        if not source.is_file():
            raise ParseError(f"{path}:{number}: no file {file}")
        text = source.read_text().splitlines()
        starts = [i for i, line in enumerate(text, 1) if first in line]
        if not starts:
            raise ParseError(f"{path}:{number}: {first!r} not found in {file}")
        spans = []
        for start in starts:
            end = start
            if last != "-":
                end = next((i for i in range(start, len(text) + 1) if last in text[i - 1]), None)
                if end is None:
                    raise ParseError(f"{path}:{number}: {last!r} not found after line {start} of {file}")
            spans.append((start, end))
            for line in range(start, end + 1):
                excluded[file][line] = number
        resolved.append((number, file, spans, reason))
    return excluded, resolved


def read_plan(path):
    """Cover points of the test plan: (item, module, label) in file order."""
    plan = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = [f.strip() for f in text.split("|")]
        if len(fields) != 3 or not all(fields):
            raise ParseError(f"{path}:{number}: expected plan item | module | cover name")
        plan.append(tuple(fields))
    if not plan:
        raise ParseError(f"{path}: no cover point")
    return plan


# REPORT

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    args = parse_args()
    out = []
    status = 0
    try:
        line_data, _ = read_info(args.line_info)
        _, branch_data = read_info(args.branch_info)
        points = read_points(args.data)
        excluded, resolved = resolve_exclusions(read_exclusions(args.exclusions), args.exclusions)
        plan = read_plan(args.cover_points)
    except (ParseError, OSError) as error:
        print(f"coverage: {error}")
        return 1

    sources = sorted(str(p) for p in Path().glob(RTL_GLOB))
    if not sources:
        print(f"coverage: no file matches {RTL_GLOB}")
        return 1

    # Per file
    out.append(f"Coverage of {RTL_GLOB}: {args.runs} test runs merged. {args.scope}".rstrip())
    out.append("")
    out.append(f"{'file':32} {'lines':>15} {'%':>6} {'branches':>13} {'%':>6} {'excluded':>9}")
    totals = [0, 0, 0, 0, 0]
    used = defaultdict(int)
    used_hit = defaultdict(int)
    for source in sources:
        lines = line_data.get(source, {})
        branches = branch_data.get(source, {})
        gone = excluded.get(source, {})
        kept_lines = {l: c for l, c in lines.items() if l not in gone}
        kept_branches = {k: c for k, c in branches.items() if k[0] not in gone}
        for line, count in lines.items():
            if line in gone:
                used[gone[line]] += 1
                used_hit[gone[line]] += count > 0
        for key, count in branches.items():
            if key[0] in gone:
                used[gone[key[0]]] += 1
                used_hit[gone[key[0]]] += count > 0
        dropped = len(lines) - len(kept_lines) + len(branches) - len(kept_branches)
        if not lines and not branches:
            # Continuous assignments carry no point, and a package has no process
            kind = "module" if MODULE_LINE.search(Path(source).read_text()) else "package"
            out.append(f"{source:32} {'no point, ' + kind:>15}")
            continue
        line_hit = sum(1 for c in kept_lines.values() if c > 0)
        branch_hit = sum(1 for c in kept_branches.values() if c > 0)
        totals[0] += line_hit
        totals[1] += len(kept_lines)
        totals[2] += branch_hit
        totals[3] += len(kept_branches)
        totals[4] += dropped
        out.append(f"{source:32} {line_hit:>7}/{len(kept_lines):<7} {percent(line_hit, len(kept_lines)):6.1f} "
                   f"{branch_hit:>6}/{len(kept_branches):<6} {percent(branch_hit, len(kept_branches)):6.1f} "
                   f"{dropped:>9}")
    line_figure = percent(totals[0], totals[1])
    branch_figure = percent(totals[2], totals[3])
    out.append(f"{'total':32} {totals[0]:>7}/{totals[1]:<7} {line_figure:6.1f} "
               f"{totals[2]:>6}/{totals[3]:<6} {branch_figure:6.1f} {totals[4]:>9}")
    if totals[1] == 0 or totals[3] == 0:
        out.append("no line or no branch point of the RTL in the data")
        status = 1

    # Exclusions
    out.append("")
    out.append("Exclusions (lines, points removed and how many of them were hit, reason):")
    for number, file, spans, reason in resolved:
        where = ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)
        out.append(f"  {file}:{where}: {used[number]} points, {used_hit[number]} hit. {reason}")
        if used[number] == 0:
            out.append(f"  {args.exclusions}:{number} removes no point")
            status = 1

    # Cover points
    out.append("")
    out.append("Cover points of the test plan:")
    hit_count = 0
    for item, module, label in plan:
        key = (module, label)
        if key not in points:
            # The census holds every bound cover point, so a name not in the data is a fault
            state = "NOT FOUND"
            count = 0
            status = 1
        else:
            count = points[key]
            state = "hit" if count > 0 else "MISSED"
        hit_count += count > 0
        out.append(f"  {state:9} {count:>9}  {module}.{label}  ({item})")
    out.append(f"  {hit_count} of {len(plan)} cover points hit")
    missed = len(plan) - hit_count
    planned = {(m, l) for _, m, l in plan}
    others = sorted(k for k in points if k not in planned and k[0].startswith("wg_"))
    if others:
        out.append("Other cover points of the RTL:")
        for module, label in others:
            count = points[(module, label)]
            out.append(f"  {'hit' if count else 'MISSED':9} {count:>9}  {module}.{label}")

    # Verdict
    out.append("")
    for name, figure in (("line", line_figure), ("branch", branch_figure)):
        verdict = "meets" if figure >= args.target else "is below"
        out.append(f"{name} coverage {figure:.1f}% {verdict} the required {args.target:g}%")
        if figure < args.minimum:
            out.append(f"{name} coverage {figure:.1f}% is under the floor of {args.minimum:g}%")
            status = 1
    if missed:
        out.append(f"{missed} cover points of the test plan missed")
        status = 1
    print("\n".join(out))
    return status


if __name__ == "__main__":
    sys.exit(main())
