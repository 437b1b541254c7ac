#!/usr/bin/env python3

import argparse
import os
import re
import resource
import subprocess
import sys
import time

SHOWN = 5

UNDRIVEN = re.compile(r"^Warning: Wire (\S+?)\.(.+) is used but has no driver\.$")
MULTIDRIVEN = re.compile(r"^Warning: multiple conflicting drivers for (\S+?)\.(.+):$")
CONSTANT = re.compile(r"^Warning: Drivers conflicting with a constant (\S+) driver:$")
TOTAL = re.compile(r"^Found and reported (\d+) problems\.$")


class CheckError(Exception):
    pass


def plain_name(text):
    name = text.strip()
    if name.startswith("\\"):
        name = name[1:]
    return name.replace(" [", "[")


# YOSYS RUN
# Check runs before any clean, which could drop a driver whose net has no
# load. The clean afterwards only resolves aliases for the pin count, so
# every cell is kept first.

def run_yosys(args, work):
    script = os.path.join(work, "netlist_check.ys")
    check_log = os.path.join(work, "check.log")
    rtlil = os.path.join(work, "flat.il")
    with open(script, "w") as text:
        for lib in args.libs:
            text.write("read_liberty -lib %s\n" % lib)
        text.write("read_verilog %s\n" % args.netlist)
        text.write("hierarchy -check -top %s\n" % args.top)
        text.write("flatten -noscopeinfo\n")
        text.write("tee -o %s check\n" % check_log)
        text.write("setattr -set keep 1 c:*\n")
        text.write("opt_clean\n")
        text.write("write_rtlil %s\n" % rtlil)
    for stale in (check_log, rtlil):
        if os.path.exists(stale):
            os.remove(stale)
    log = os.path.join(work, "yosys.log")
    env = dict(os.environ, TMPDIR="/tmp")
    result = subprocess.run([args.yosys, "-q", "-l", log, "-s", script],
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT, env=env)
    if result.returncode != 0:
        errors = []
        if os.path.exists(log):
            with open(log, errors="replace") as text:
                errors = [line.strip() for line in text if line.startswith("ERROR")]
        raise CheckError("netlist reader exited with %d: %s" % (result.returncode, errors[-1] if errors else "see " + log))
    return check_log, rtlil


# DRIVER CHECK

def read_check(path):
    undriven = []
    multidriven = []
    total = None
    with open(path, errors="replace") as text:
        for line in text:
            line = line.rstrip("\n")
            if not line.startswith("Warning:") and not line.startswith("Found and reported"):
                continue
            match = UNDRIVEN.match(line)
            if match:
                undriven.append(plain_name(match.group(2)))
                continue
            match = MULTIDRIVEN.match(line)
            if match:
                multidriven.append(plain_name(match.group(2)))
                continue
            match = CONSTANT.match(line)
            if match:
                multidriven.append("constant " + match.group(1))
                continue
            match = TOTAL.match(line)
            if match:
                total = int(match.group(1))
                continue
            raise CheckError("unexpected line in %s: %s" % (path, line))
    if total is None:
        raise CheckError("%s has no problem count" % path)
    if total != len(undriven) + len(multidriven):
        raise CheckError("%s reports %d problems, %d were read" % (path, total, len(undriven) + len(multidriven)))
    return undriven, multidriven


# PIN CHECK
# An input pin of a cell with no wire on a bit (left out, empty, or a
# constant) has no net in silicon, which the driver check does not see.

def wire_bits(value, widths):
    bits = 0
    tokens = [token for token in value.split() if token not in ("{", "}")]
    index = 0
    while index < len(tokens):
        token = tokens[index]
        index += 1
        if token[0] in "\\$":
            if index < len(tokens) and tokens[index].startswith("["):
                bounds = tokens[index][1:-1].split(":")
                index += 1
                bits += abs(int(bounds[0]) - int(bounds[-1])) + 1
            elif token in widths:
                bits += widths[token]
            else:
                raise CheckError("unknown wire %s" % token)
        elif not re.match(r"^\d+'[01xzm-]*$", token):
            raise CheckError("unread signal %s" % value)
    return bits


def read_pins(path, top):
    modules = {}
    widths = {}
    cells = []
    box = False
    module = None
    cell = None
    with open(path, errors="replace") as text:
        for line in text:
            words = line.split()
            if not words:
                continue
            keyword = words[0]
            if module is None:
                if keyword == "attribute" and words[1] == "\\blackbox":
                    box = True
                elif keyword == "module":
                    module = words[1]
                    if box:
                        modules[module] = {}
                    elif module != "\\" + top:
                        raise CheckError("module %s is left after flattening" % module)
                continue
            if keyword == "end" and line.startswith("end"):
                box = False
                module = None
                continue
            if box:
                if keyword == "wire" and "input" in words:
                    modules[module][words[-1]] = int(words[words.index("width") + 1]) if "width" in words else 1
                continue
            if keyword == "wire":
                widths[words[-1]] = int(words[words.index("width") + 1]) if "width" in words else 1
            elif keyword == "cell":
                cell = (words[2], words[1], {})
                cells.append(cell)
            elif keyword == "connect" and cell is not None:
                cell[2][words[1]] = line.split(None, 2)[2].strip()
            elif keyword == "end":
                cell = None
    if not cells:
        raise CheckError("%s holds no cells of %s" % (path, top))

    unconnected = []
    for name, kind, connections in cells:
        if kind not in modules:
            raise CheckError("cell %s has type %s, which no library defines" % (name, kind))
        for port, width in modules[kind].items():
            connected = wire_bits(connections[port], widths) if port in connections else 0
            unconnected.extend(["%s/%s" % (plain_name(name), port[1:])] * max(width - connected, 0))
    return len(cells), unconnected


# RESULT

def shown(names):
    return " ".join(names[:SHOWN]) if names else "-"


def main():
    parser = argparse.ArgumentParser(description="Count undriven loads, multiple drivers and unconnected input pins of a routed netlist.")
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--work", required=True, help="folder for the reader's script, log and flat netlist")
    parser.add_argument("--out", required=True)
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--keep", action="store_true", help="keep the flat netlist")
    parser.add_argument("libs", nargs="+", help="Liberty files of every cell and macro in the netlist")
    args = parser.parse_args()

    os.makedirs(args.work, exist_ok=True)
    start = time.time()
    try:
        check_log, rtlil = run_yosys(args, args.work)
        undriven, multidriven = read_check(check_log)
        cells, unconnected = read_pins(rtlil, args.top)
    except (CheckError, OSError, ValueError) as error:
        print("netlist check %s: %s" % (args.top, error), file=sys.stderr)
        return 1
    if not args.keep:
        os.remove(rtlil)
    seconds = time.time() - start
    peak_mb = max(resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss,
                  resource.getrusage(resource.RUSAGE_SELF).ru_maxrss) // 1024

    part = args.out + ".part"
    with open(part, "w") as text:
        text.write("undriven %d\n" % len(undriven))
        text.write("multidriven %d\n" % len(multidriven))
        text.write("unconnected %d\n" % len(unconnected))
        text.write("netlist_cells %d\n" % cells)
        text.write("check_s %d\n" % round(seconds))
        text.write("check_mb %d\n" % peak_mb)
        text.write("undriven_first %s\n" % shown(undriven))
        text.write("multidriven_first %s\n" % shown(multidriven))
        text.write("unconnected_first %s\n" % shown(unconnected))
    os.replace(part, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
