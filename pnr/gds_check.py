#!/usr/bin/env python3

import argparse
import collections
import os
import re
import resource
import sys
import time

import klayout.db as kdb

SHOWN = 5

KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign",
            "supply0", "supply1", "tri", "parameter", "localparam", "defparam"}
IDENTIFIER = r"(?:\\\S+|[A-Za-z_][A-Za-z0-9_$]*)"
INSTANCE = re.compile(r"^(%s)\s+(?:#\s*\(.*?\)\s*)?(%s)\s*(?:\[[^\]]*\]\s*)?\(" % (IDENTIFIER, IDENTIFIER), re.S)
MODULE = re.compile(r"\bmodule\s+(%s)(.*?)\bendmodule\b" % IDENTIFIER, re.S)


class CheckError(Exception):
    pass


def plain_name(name):
    return name[1:] if name.startswith("\\") else name


# ROUTED NETLIST
# Leaf instances of every master under the top, through any modules that the
# netlist keeps.

def read_netlist(path, top):
    with open(path, errors="replace") as text:
        source = text.read()
    source = re.sub(r"/\*.*?\*/", " ", source, flags=re.S)
    source = re.sub(r"//[^\n]*", " ", source)

    modules = {}
    for match in MODULE.finditer(source):
        children = collections.Counter()
        statements = match.group(2).split(";")
        for statement in statements[1:]:
            statement = statement.strip()
            if not statement or statement.split(None, 1)[0] in KEYWORDS:
                continue
            instance = INSTANCE.match(statement)
            if not instance:
                raise CheckError("unread statement in module %s: %s" % (match.group(1), statement[:80]))
            children[plain_name(instance.group(1))] += 1
        modules[plain_name(match.group(1))] = children
    if top not in modules:
        raise CheckError("%s has no module %s" % (path, top))

    leaves = {}

    def expand(module, trail):
        if module in leaves:
            return leaves[module]
        if module in trail:
            raise CheckError("module %s instantiates itself" % module)
        counts = collections.Counter()
        for child, number in modules[module].items():
            if child in modules:
                for leaf, inner in expand(child, trail + [module]).items():
                    counts[leaf] += number * inner
            else:
                counts[child] += number
        leaves[module] = counts
        return counts

    counts = expand(top, [])
    if not counts:
        raise CheckError("module %s of %s has no instances" % (top, path))
    return counts


# MERGED LAYOUT
# Instances of every cell under the top, arrays counted by their members.

def count_layout(layout, top_cell):
    below = {}

    def expand(cell):
        index = cell.cell_index()
        if index in below:
            return below[index]
        counts = collections.Counter()
        for instance in cell.each_inst():
            child = instance.cell
            counts[child.name] += instance.size()
            for name, number in expand(child).items():
                counts[name] += instance.size() * number
        below[index] = counts
        return counts

    return expand(top_cell)


def shown(names):
    return " ".join(sorted(names)[:SHOWN]) if names else "-"


def main():
    parser = argparse.ArgumentParser(description="Check a merged GDS against its routed netlist.")
    parser.add_argument("--top", required=True)
    parser.add_argument("--gds", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--allow-empty", default="", help="pattern of the cells that may be empty")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    start = time.time()
    try:
        allowed = re.compile(args.allow_empty) if args.allow_empty else None
        netlist = read_netlist(args.netlist, args.top)
        layout = kdb.Layout()
        layout.read(args.gds)
    except (CheckError, OSError, RuntimeError, re.error) as error:
        print("gds check %s: %s" % (args.top, error), file=sys.stderr)
        return 1

    # TOP CELL
    tops = [cell.name for cell in layout.top_cells()]
    stray_tops = [name for name in tops if name != args.top]
    top_faults = len(stray_tops) + (0 if args.top in tops else 1)

    # CELL DEFINITIONS
    # A cell that is referenced but never defined in the file is a ghost cell
    # to the reader. The merge writes the macros without a layout that way,
    # so those that the allowed pattern names may be undefined or empty, and
    # no other cell may be either.
    undefined = []
    empty = []
    allowed_empty = []
    for cell in layout.each_cell():
        if not cell.is_ghost_cell() and not cell.is_empty():
            continue
        if allowed is not None and allowed.match(cell.name):
            allowed_empty.append(cell.name)
        elif cell.is_ghost_cell():
            undefined.append(cell.name)
        else:
            empty.append(cell.name)

    # INSTANCE COUNTS
    # Every master of the routed netlist, cells and macros alike, must be
    # placed in the layout exactly as often. The layout also holds the vias
    # and the physical cells (taps, fillers, decaps), which the netlist
    # leaves out.
    if args.top in tops:
        placed = count_layout(layout, layout.cell(args.top))
    else:
        placed = collections.Counter()
    miscounted = ["%s:%d/%d" % (master, placed.get(master, 0), number)
                  for master, number in netlist.items() if placed.get(master, 0) != number]
    macros = sum(number for master, number in netlist.items() if master in allowed_empty)

    seconds = time.time() - start
    peak_mb = resource.getrusage(resource.RUSAGE_SELF).ru_maxrss // 1024

    part = args.out + ".part"
    with open(part, "w") as text:
        text.write("gds_top_faults %d\n" % top_faults)
        text.write("gds_undefined %d\n" % len(undefined))
        text.write("gds_empty %d\n" % len(empty))
        text.write("gds_miscounted %d\n" % len(miscounted))
        text.write("gds_cells %d\n" % layout.cells())
        text.write("gds_empty_macros %d\n" % macros)
        text.write("gds_check_s %d\n" % round(seconds))
        text.write("gds_check_mb %d\n" % peak_mb)
        text.write("gds_tops %s\n" % shown(tops))
        text.write("gds_undefined_first %s\n" % shown(undefined))
        text.write("gds_empty_first %s\n" % shown(empty))
        text.write("gds_miscounted_first %s\n" % shown(miscounted))
        text.write("gds_allowed_empty %s\n" % shown(allowed_empty))
    os.replace(part, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
