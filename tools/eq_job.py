#!/usr/bin/env python3
"""Prove one netlist equal to its RTL reference with eqcheck."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time

RESULTS = {
    0: "equivalent",
    1: "not_equivalent",
    2: "no_answer",
    3: "netlist_refused",
    4: "job_refused",
    5: "did_not_run",
}

# Cells of the layout with no logic, left out of the count
NO_LOGIC = re.compile(r"^(TAPCELL|FILLER|DECAP)\w*_ASAP7")

INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$\[\]\.]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule", "supply0", "supply1"}


def count_cells(netlist):
    cells = 0
    with open(netlist, errors="replace") as text:
        for line in text:
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS and not NO_LOGIC.match(match.group(1)):
                cells += 1
    return cells


def reference_x_kinds(findings):
    kinds = set()
    if os.path.isfile(findings):
        with open(findings) as text:
            for line in text:
                kind = line.split(maxsplit=1)[0] if line.strip() else ""
                if kind in ("x", "undriven", "full_case", "parallel_case"):
                    kinds.add(kind)
    return kinds


def copy_input(source, target):
    # eqcheck refuses links, so every input is a real copy
    if os.path.isdir(source):
        shutil.copytree(source, target, symlinks=False)
    else:
        shutil.copyfile(source, target)


def yaml_list(items):
    return "[" + ", ".join("'%s'" % item for item in items) + "]"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, help="working folder, emptied first")
    parser.add_argument("--name", required=True, help="name in the summary row")
    parser.add_argument("--top", required=True)
    parser.add_argument("--reference", required=True, help="reference of gatesyn ref, with .boxes beside it")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stages", help="stages folder of the synthesis that led to the netlist")
    parser.add_argument("--wrapper", help="a module around the top, read on both sides; --top names it")
    parser.add_argument("--clock", action="append", default=[])
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--ignore-cell", action="append", default=[])
    parser.add_argument("--budget", type=int, default=1800, help="wall budget in seconds")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--rss-gb", type=int, default=0, help="memory budget in GB, 0 for none")
    args = parser.parse_args()

    # An x that the reference holds may be any value in the netlist
    dont_care = sorted(reference_x_kinds(args.reference + ".findings"))

    work = os.path.realpath(args.work)
    inputs = os.path.join(work, "in")
    if os.path.isdir(work):
        shutil.rmtree(work)
    os.makedirs(inputs)

    copy_input(args.reference, os.path.join(inputs, "ref.v"))
    copy_input(args.reference + ".boxes", os.path.join(inputs, "ref.v.boxes"))
    netlist_name = "net_" + os.path.basename(args.netlist)
    copy_input(args.netlist, os.path.join(inputs, netlist_name))
    wrapper = []
    if args.wrapper:
        copy_input(args.wrapper, os.path.join(inputs, "wrap.v"))
        wrapper = ["'in/wrap.v'"]
    hints = []
    if args.stages:
        copy_input(args.stages, os.path.join(inputs, "stages"))
        hints = ["in/stages"]

    libs = [os.path.realpath(lib) for lib in args.lib]
    for lib in libs:
        if not os.path.isfile(lib):
            sys.exit("eq_job: library %s not found" % lib)

    lines = [
        "input_paths:",
        "  - [%s]" % ", ".join(["'in/ref.v'"] + wrapper + ["'in/ref.v.boxes'"]),
        "  - [%s]" % ", ".join(["'in/%s'" % netlist_name] + wrapper + ["'in/ref.v.boxes'"]),
        "verilog_design1_top: '%s'" % args.top,
        "verilog_design2_top: '%s'" % args.top,
        "liberty_files: %s" % yaml_list(libs),
        "mode: replace",
        "golden_x: %s" % ("dont_care" if dont_care else "free"),
        "coarse_cells: true",
    ]
    if args.clock:
        lines.append("clock: %s" % yaml_list(args.clock))
    if hints:
        lines.append("hints: %s" % yaml_list(hints))
    if args.ignore_cell:
        lines.append("ignored_cells: %s" % yaml_list(args.ignore_cell))
    lines += [
        "threads: %d" % args.threads,
        "budget_wall_s: %d" % args.budget,
    ]
    if args.rss_gb:
        lines.append("budget_rss_gb: %d" % args.rss_gb)
    lines += [
        "report_json: report.json",
        "log_file: eqcheck.log",
    ]
    with open(os.path.join(work, "job.yaml"), "w") as job:
        job.write("\n".join(lines) + "\n")

    cells = count_cells(args.netlist)
    start = time.time()
    with open(os.path.join(work, "eqcheck.out"), "w") as out:
        code = subprocess.call(["eqcheck", "--config", "job.yaml"], cwd=work, stdout=out,
                               stderr=subprocess.STDOUT)
    seconds = time.time() - start
    result = RESULTS.get(code, "exit_%d" % code)
    row = "%s\t%d\t%s\t%.0f\n" % (args.name, cells, result, seconds)
    with open(os.path.join(work, "result.tsv"), "w") as summary:
        summary.write(row)
    print("eqcheck %s: %s (exit %d, %d cells, %.0f s, golden_x %s)"
          % (args.name, result, code, cells, seconds, "dont_care for " + ",".join(dont_care) if dont_care else "free"))


if __name__ == "__main__":
    main()
