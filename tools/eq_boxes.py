#!/usr/bin/env python3
"""Units of wg_top as black boxes: their jobs, the table of their proofs, the
netlist of the whole top put together from the unit netlists, and a netlist
that kept the units (a routed one) taken apart into glue and units again."""

import argparse
import os
import re
import shutil
import sys

BOX_NOTE = re.compile(r"^//\s*(\S+):\s*(\w+)\s*#\((.*)\)\s*$")
PARAM = re.compile(r"\.(\w+)\(([^()]*)\)")
MODULE = re.compile(r"^\s*module\s+(\\\S+|[\w$]+)\s*\(")
DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\])?\s*([^;]+);")
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$\[\]\.]*)\s*\(")


# BOXES FILE
# Modules with ports only, and a comment line naming the module and the
# parameters of each box that stands for a parameter set.

def read_boxes(path):
    notes = {}
    ports = {}
    current = None
    with open(path) as text:
        for line in text:
            note = BOX_NOTE.match(line)
            if note:
                notes[note.group(1)] = (note.group(2), PARAM.findall(note.group(3)))
                continue
            module = MODULE.match(line)
            if module:
                current = module.group(1)
                ports[current] = {}
                continue
            if current is None:
                continue
            if line.strip().startswith("endmodule"):
                current = None
                continue
            for direction, width, names in port_lines(line):
                for name in names:
                    ports[current][name] = (direction, width)
    boxes = {}
    for name in ports:
        module, params = notes.get(name, (name, []))
        boxes[name] = {"module": module, "params": params, "ports": ports[name]}
    return boxes


def port_lines(line):
    match = DECLARATION.match(line)
    if not match:
        return []
    width = 1
    if match.group(2):
        width = abs(int(match.group(3)) - int(match.group(4))) + 1
    names = [name.strip() for name in match.group(5).split(",") if name.strip()]
    return [(match.group(1), width, names)]


# NETLISTS

def module_ports(netlist, module):
    lines = []
    inside = False
    with open(netlist, errors="replace") as text:
        for line in text:
            found = MODULE.match(line)
            if found:
                inside = found.group(1) == module
                if inside:
                    lines = [line]
                continue
            if inside:
                lines.append(line)
                if line.strip().startswith("endmodule"):
                    break
    return ports_of(lines)


def ports_of(lines):
    # Ports declared in the body of one module, its header line first
    ports = {}
    for line in lines[1:]:
        if line.strip().startswith("endmodule"):
            break
        for direction, width, names in port_lines(line):
            for name in names:
                ports[name] = (direction, width)
    return ports


def modules_of(netlist):
    names = []
    with open(netlist, errors="replace") as text:
        for line in text:
            found = MODULE.match(line)
            if found:
                names.append(found.group(1))
    return names


def instances_of(netlist, boxes):
    places = {name: [] for name in boxes}
    with open(netlist, errors="replace") as text:
        for line in text:
            found = INSTANCE.match(line)
            if found and found.group(1) in places:
                places[found.group(1)].append(found.group(2).lstrip("\\").rstrip())
    return places


# COMMANDS

def write_if_changed(path, text):
    # An unchanged job keeps its date, so make leaves its runs alone
    if os.path.isfile(path):
        with open(path) as old:
            if old.read() == text:
                return
    with open(path, "w") as new:
        new.write(text)


def command_specs(args):
    boxes = read_boxes(args.boxes)
    places = instances_of(args.glue, boxes)
    os.makedirs(args.out, exist_ok=True)
    rows = []
    for name in sorted(boxes):
        if not places[name]:
            sys.exit("eq_boxes: box %s has no instance in %s" % (name, args.glue))
        box = boxes[name]
        lines = [box["module"]] + ["%s=%s" % (param, value) for param, value in box["params"]]
        write_if_changed(os.path.join(args.out, name + ".spec"), "\n".join(lines) + "\n")
        rows.append("%s\t%s\t%s\n" % (name, box["module"], ",".join(sorted(places[name]))))
    for name in modules_of(args.glue):
        if name != args.top and name not in boxes:
            sys.exit("eq_boxes: module %s of %s is no box" % (name, args.glue))
    with open(args.list, "w") as listing:
        listing.writelines(rows)


def command_compose(args):
    boxes = read_boxes(args.boxes)
    with open(args.list) as listing:
        names = [line.split("\t")[0] for line in listing if line.strip()]
    failures = []
    parts = []
    for name in names:
        module = boxes[name]["module"]
        netlist = os.path.join(args.units, name, module + ".v")
        if not os.path.isfile(netlist):
            failures.append("%s: no netlist %s" % (name, netlist))
            continue
        found = modules_of(netlist)
        if found != [module]:
            failures.append("%s: %s holds modules %s, not %s alone" % (name, netlist, found, module))
            continue
        ports = module_ports(netlist, module)
        if ports != boxes[name]["ports"]:
            missing = sorted(set(boxes[name]["ports"]) ^ set(ports))
            unlike = sorted(port for port in set(ports) & set(boxes[name]["ports"])
                            if ports[port] != boxes[name]["ports"][port])
            failures.append("%s: ports differ from the box (only on one side %s, unlike %s)"
                            % (name, missing, unlike))
            continue
        parts.append((name, module, netlist))
    if failures:
        for failure in failures:
            print("compose: " + failure)
        sys.exit(1)

    # The glue keeps its box names, and each unit netlist is renamed to its box
    with open(args.output + ".tmp", "w") as out:
        with open(args.glue, errors="replace") as glue:
            out.write(glue.read())
        for name, module, netlist in parts:
            with open(netlist, errors="replace") as text:
                for line in text:
                    found = MODULE.match(line)
                    if found and found.group(1) == module:
                        line = line.replace(module, name, 1)
                    out.write(line)
    os.replace(args.output + ".tmp", args.output)
    print("compose: %s from the glue and %d unit netlists" % (args.output, len(parts)))


def module_text(netlist):
    texts = {}
    current = None
    with open(netlist, errors="replace") as text:
        for line in text:
            found = MODULE.match(line)
            if found:
                current = found.group(1)
                texts[current] = [line]
                continue
            if current is not None:
                texts[current].append(line)
                if line.strip().startswith("endmodule"):
                    current = None
    return texts


def command_split(args):
    boxes = read_boxes(args.boxes)
    with open(args.list) as listing:
        names = [line.split("\t")[0] for line in listing if line.strip()]
    texts = module_text(args.netlist)
    failures = []
    if args.top not in texts:
        failures.append("no module %s in %s" % (args.top, args.netlist))
    for name in texts:
        if name != args.top and name not in names:
            failures.append("module %s is neither %s nor a box" % (name, args.top))
    for name in names:
        if name not in texts:
            failures.append("%s: no module of that name" % name)
            continue
        ports = ports_of(texts[name])
        if ports != boxes[name]["ports"]:
            missing = sorted(set(boxes[name]["ports"]) ^ set(ports))
            unlike = sorted(port for port in set(ports) & set(boxes[name]["ports"])
                            if ports[port] != boxes[name]["ports"][port])
            failures.append("%s: ports differ from the box (only on one side %s, unlike %s)"
                            % (name, missing, unlike))
    if failures:
        for failure in failures:
            print("split: " + failure)
        sys.exit(1)

    # Unit output bits that the top module leaves unconnected
    unread = unread_outputs(texts[args.top], boxes, names)

    # Unit input bits on nets that nothing drives
    undriven = undriven_inputs(texts[args.top], boxes, names)
    held = {}
    for name, ports in sorted(undriven.items()):
        for port, bits in sorted(ports.items()):
            for bit in bits:
                readers = readers_of(texts[name], port, boxes[name]["ports"][port][1], bit)
                if readers:
                    print("split: %s[%d] of %s has no driver in %s but is read by %s, so it stays in the glue proof"
                          % (port, bit, name, args.top, ", ".join(readers)))
                else:
                    held.setdefault(name, {}).setdefault(port, []).append(bit)
    for name, ports in sorted(held.items()):
        print("split: %s ties %s low at the box in the glue proof, with no driver in %s and no reader in the unit"
              % (name, ", ".join("%s[%s]" % (port, spans(sorted(bits))) for port, bits in sorted(ports.items())), args.top))

    # The glue alone, its boxes coming from the boxes file of the reference
    os.makedirs(os.path.join(args.out, "glue"), exist_ok=True)
    with open(os.path.join(args.out, "glue", args.top + ".v"), "w") as out:
        out.writelines(texts[args.top])
    write_glue_reference(args.reference, boxes, held, os.path.join(args.out, "glue"))

    # Each unit under the name of its module, as its own synthesis wrote it
    for name in names:
        module = boxes[name]["module"]
        os.makedirs(os.path.join(args.out, name), exist_ok=True)
        lines = texts[name]
        lines[0] = lines[0].replace(name, module, 1)
        with open(os.path.join(args.out, name, module + ".v"), "w") as out:
            out.writelines(lines)
        if unread.get(name):
            write_wrapper(os.path.join(args.out, name, "wrap.v"), module, boxes[name]["ports"], unread[name])
            print("split: %s leaves %d output bits of %s unread: %s" % (args.top, sum(len(bits) for bits in unread[name].values()),
                  name, ", ".join("%s[%s]" % (port, spans(bits)) for port, bits in sorted(unread[name].items()))))
    print("split: %s into the glue and %d units under %s" % (args.netlist, len(names), args.out))


CONNECTION = re.compile(r"\.(\w+)\((\{[^{}]*\}|[^()]*)\)")


def unread_outputs(lines, boxes, names):
    # An output bit is unread where the instance connects it to a no-connect
    # net (_NC...) that appears nowhere else in the top module
    text = "".join(lines)
    uses = {}
    for word in re.findall(r"\b_NC\d+\b", text):
        uses[word] = uses.get(word, 0) + 1
    unread = {}
    current = None
    body = []
    for line in lines:
        found = INSTANCE.match(line)
        if found and found.group(1) in names:
            current = found.group(1)
            body = [line]
        elif current is not None:
            body.append(line)
        if current is not None and line.rstrip().endswith(");"):
            ports = boxes[current]["ports"]
            for port, expression in CONNECTION.findall(" ".join(body)):
                if port not in ports or ports[port][0] != "output":
                    continue
                width = ports[port][1]
                items = [item.strip() for item in expression.strip("{}").split(",")]
                if len(items) != width:
                    items = [expression.strip()] if width == 1 else []
                bits = [width - 1 - k for k, item in enumerate(items)
                        if re.fullmatch(r"_NC\d+", item) and uses.get(item) == 2]
                if bits:
                    unread.setdefault(current, {})[port] = sorted(bits)
            current = None
    return unread


NET = re.compile(r"\\\S+|[A-Za-z_][\w$]*(?:\[\d+\])?")
CONSTANT = re.compile(r"\d*'[bdhoBDHO][0-9a-fA-FxXzZ_]+")


def net_words(expression):
    return NET.findall(CONSTANT.sub(" ", expression))


def statements_of(lines):
    # The module's statements after its header, declarations apart
    declared = []
    others = []
    for statement in "".join(lines).split(";")[1:]:
        text = statement.strip()
        if text.startswith("endmodule"):
            text = text[len("endmodule"):].strip()
        if not text:
            continue
        if re.match(r"(input|output|inout|wire)\b", text):
            declared.append(text)
        else:
            others.append(text)
    return declared, others


def undriven_inputs(lines, boxes, names):
    # An input bit of a box is undriven where its net shows up at box input
    # pins and nowhere else in the top module: no cell, port, assign or box
    # output drives it, and no cell of the glue reads it
    declared, others = statements_of(lines)
    elsewhere = set()
    for text in declared:
        if not text.startswith("wire"):
            for word in net_words(re.sub(r"^\w+\s*(\[\d+:\d+\])?", "", text)):
                elsewhere.add(word)
    places = {}
    counts = {}
    for text in others:
        found = INSTANCE.match(text)
        if not found or found.group(1) not in names:
            for word in net_words(re.sub(r"^\S+\s+\S+\s*\(|\.\w+\(", " ", text)):
                elsewhere.add(word)
            continue
        box = found.group(1)
        counts[box] = counts.get(box, 0) + 1
        ports = boxes[box]["ports"]
        for port, expression in CONNECTION.findall(text):
            direction, width = ports.get(port, ("inout", 0))
            items = [item.strip() for item in expression.strip().strip("{}").split(",")]
            if direction != "input" or len(items) != width:
                elsewhere.update(net_words(expression))
                continue
            for k, item in enumerate(items):
                places.setdefault(item, []).append((box, found.group(2), port, width - 1 - k))
    bases = {word.split("[")[0] for word in elsewhere}
    undriven = {}
    for item, pins in places.items():
        if not NET.fullmatch(item) or item in elsewhere or item.split("[")[0] in bases:
            continue
        for box, instance, port, bit in pins:
            undriven.setdefault(box, {}).setdefault(port, {}).setdefault(bit, set()).add(instance)

    # A bit counts only where every instance of its box has it undriven
    result = {}
    for box, ports in undriven.items():
        for port, bits in ports.items():
            kept = [bit for bit, instances in bits.items() if len(instances) == counts[box]]
            if kept:
                result.setdefault(box, {})[port] = sorted(kept)
    return result


def readers_of(lines, port, width, bit):
    # Statements of a unit module that name one of its port bits
    wanted = {port} | ({"%s[%d]" % (port, bit)} if width > 1 else set())
    readers = []
    for text in statements_of(lines)[1]:
        if wanted & set(net_words(re.sub(r"\.\w+\(", " ", text))):
            found = INSTANCE.match(text)
            readers.append("%s (%s)" % (found.group(2), found.group(1)) if found else text.split()[0])
    return readers


def held_connection(port, width, bits):
    parts = []
    bit = width - 1
    while bit >= 0:
        if bit in bits:
            parts.append("1'b0")
            bit -= 1
            continue
        low = bit
        while low - 1 >= 0 and low - 1 not in bits:
            low -= 1
        parts.append("%s[%d]" % (port, bit) if low == bit else "%s[%d:%d]" % (port, bit, low))
        bit = low - 1
    return "{%s}" % ", ".join(parts)


def write_glue_reference(reference, boxes, held, folder):
    # The glue's reference with its boxes, where a box with held input bits
    # becomes a module around the black box that ties those bits low. Both
    # sides of the glue proof read it, so those pins are equal constants.
    shutil.copyfile(reference, os.path.join(folder, "ref.v"))
    if os.path.isfile(reference + ".findings"):
        shutil.copyfile(reference + ".findings", os.path.join(folder, "ref.v.findings"))
    lines = []
    with open(reference + ".boxes") as text:
        for line in text:
            found = MODULE.match(line)
            if found and found.group(1) in held:
                line = line.replace(found.group(1), found.group(1) + "__box", 1)
            lines.append(line)
    for name in sorted(held):
        ports = boxes[name]["ports"]
        lines.append("module %s(%s);\n" % (name, ", ".join(ports)))
        for port, (direction, width) in ports.items():
            lines.append("  %s %s%s;\n" % (direction, "[%d:0] " % (width - 1) if width > 1 else "", port))
        connections = [".%s(%s)" % (port, held_connection(port, ports[port][1], held[name][port])
                                     if port in held[name] else port) for port in ports]
        lines.append("  %s__box unit (\n    %s);\nendmodule\n" % (name, ",\n    ".join(connections)))
    with open(os.path.join(folder, "ref.v.boxes"), "w") as out:
        out.writelines(lines)


def spans(bits):
    parts = []
    start = previous = bits[0]
    for bit in bits[1:] + [None]:
        if bit is not None and bit == previous + 1:
            previous = bit
            continue
        parts.append("%d" % start if start == previous else "%d:%d" % (previous, start))
        if bit is not None:
            start = previous = bit
    return ",".join(reversed(parts))


def write_wrapper(path, module, ports, unread):
    # The unit with its unread output bits left off, for both sides of a proof
    names = []
    lines = []
    for port, (direction, width) in ports.items():
        bus = "[%d:0] " % (width - 1) if width > 1 else ""
        if direction == "output" and port in unread:
            lines.append("  wire %s%s;\n" % (bus, port))
            for bit in range(width):
                if bit not in unread[port]:
                    name = "%s__%d" % (port, bit)
                    names.append(name)
                    lines.append("  output %s;\n  assign %s = %s[%d];\n" % (name, name, port, bit))
        else:
            names.append(port)
            lines.append("  %s %s%s;\n" % (direction, bus, port))
    connections = ",\n    ".join(".%s(%s)" % (port, port) for port in ports)
    with open(path, "w") as out:
        out.write("module %s__read(%s);\n" % (module, ", ".join(names)))
        out.writelines(lines)
        out.write("  %s unit (\n    %s);\nendmodule\n" % (module, connections))


def read_row(path):
    if not os.path.isfile(path):
        return None
    with open(path) as text:
        fields = text.readline().rstrip("\n").split("\t")
    return fields if len(fields) == 4 else None


def command_table(args):
    rows = []
    with open(args.list) as listing:
        for line in listing:
            if line.strip():
                name, module, places = line.rstrip("\n").split("\t")
                rows.append((places, name, os.path.join(args.units, name, "eq", "result.tsv")))
    rows.append(("glue", args.glue_name, args.glue_result))
    failed = 0
    lines = ["%-40s %-34s %9s %-16s %8s" % ("instances", "job", "cells", "result", "seconds")]
    for places, name, result in rows:
        fields = read_row(result)
        if fields is None:
            lines.append("%-40s %-34s %9s %-16s %8s" % (places, name, "-", "missing", "-"))
            failed = 1
            continue
        lines.append("%-40s %-34s %9s %-16s %8s" % (places, name, fields[1], fields[2], fields[3]))
        if fields[2] != "equivalent":
            failed = 1
    with open(args.output, "w") as out:
        out.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    sys.exit(failed)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    specs = commands.add_parser("specs", help="one job file a box, and the list of boxes")
    specs.add_argument("--boxes", required=True, help="boxes file of the reference")
    specs.add_argument("--glue", required=True, help="netlist of the top with its boxes")
    specs.add_argument("--top", default="wg_top")
    specs.add_argument("--out", required=True, help="folder of the job files")
    specs.add_argument("--list", required=True, help="box, module and instances, a line each")

    compose = commands.add_parser("compose", help="the whole netlist from the glue and the units")
    compose.add_argument("--boxes", required=True)
    compose.add_argument("--glue", required=True)
    compose.add_argument("--list", required=True)
    compose.add_argument("--units", required=True, help="folder of the units' synthesis folders")
    compose.add_argument("--output", required=True)

    split = commands.add_parser("split", help="a netlist that kept the boxes, into glue and units")
    split.add_argument("--boxes", required=True)
    split.add_argument("--reference", required=True, help="the glue's reference, with its boxes and findings")
    split.add_argument("--list", required=True)
    split.add_argument("--netlist", required=True)
    split.add_argument("--top", default="wg_top")
    split.add_argument("--out", required=True, help="one folder a box, and glue/")

    table = commands.add_parser("table", help="one row a proof; fails unless every row is equivalent")
    table.add_argument("--list", required=True)
    table.add_argument("--units", required=True)
    table.add_argument("--glue-name", required=True)
    table.add_argument("--glue-result", required=True)
    table.add_argument("--output", required=True)

    args = parser.parse_args()
    {"specs": command_specs, "compose": command_compose, "split": command_split,
     "table": command_table}[args.command](args)


if __name__ == "__main__":
    main()
