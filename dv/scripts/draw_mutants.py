#!/usr/bin/env python3
"""Draw mutant lines with shuf and add them as rows to doc/mutants.rst."""

import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

RTL_DIR = Path("rtl")
TABLE = Path("doc/mutants.rst")
WORK_DIR = Path("build/mutants/draw")
SKIPPED_FILES = {"wg_pkg.sv", "wg_top.sv"}  # shared package, top-level wiring

# Each unit's own test folder in dv/unit. A unit matched by none of these is refused.
TEST_OF = [
    (r"wg_acl_checksum|wg_trie_checksum", "walk_tables"), (r"wg_acl_", "acl_scan"), (r"wg_calendar", "calendar"), (r"wg_can_keygen", "can_keygen"),
    (r"wg_crc32", "crc32"), (r"wg_ecc_ram", "ecc_ram"), (r"wg_epoch_ctrl", "epoch_ctrl"),
    (r"wg_eth_parser", "eth_parser"), (r"wg_fakeram_tile|wg_ram_1p", "ram_1p"),
    (r"wg_fifo", "fifo"), (r"wg_hash_", "hash_table"), (r"wg_host_test", "top_test_lookup"),
    (r"wg_host_log", "log_master"),
    (r"wg_host_", "top_regs"), (r"wg_irq", "irq"), (r"wg_lookup_ctl|wg_resolve", "top_smoke"),
    (r"wg_release", "release"), (r"wg_rst_sync", "rst_sync"), (r"wg_secded", "secded"),
    (r"wg_timebase", "timebase"), (r"wg_trie", "trie"), (r"wg_policer", "policer"),
    (r"wg_frame_end", "frame_end"), (r"wg_rule_counters", "rule_counters"),
    (r"wg_log_rec", "log_rec"), (r"wg_log_master|wg_host_log", "log_master"),
    (r"wg_rr_arbiter", "rr_arbiter"),
    (r"wg_gate_|wg_stream_gate", "stream_gate"), (r"wg_meter_|wg_flow_meter", "flow_meter"),
    (r"wg_filter_|wg_stream_filter", "stream_filter"), (r"wg_stream_stage", "stream_stage"),
]

# OPERATORS
# The fixed list of replacements. A ternary swaps its branches.

SWAPS = {
    "==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">",
    "&&": "||", "||": "&&", "!": "", "&": "|", "|": "&", "^": "|", "~": "",
    "+": "-", "-": "+", "++": "--", "--": "++", "1'b0": "1'b1", "1'b1": "1'b0",
}
TOKEN = re.compile(r"""\s*(?:(?P<number>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d[\d_]*)
  |(?P<name>[$`]?[A-Za-z_]\w*)
  |(?P<op><<<|>>>|===|!==|<<=|>>=|\|=|&=|\^=|\+=|-=|==|!=|<=|>=|&&|\|\||<<|>>|\+\+|--|\+:|-:|::|'\{|[-+*/%<>=!&|^~?:;,.()\[\]{}#@'"]))""",
                   re.VERBOSE)
OPENERS = {"(", "[", "{", "'{"}
CLOSERS = {")", "]", "}"}

# LINE CLASSES
# Declarations, loop headers, checks and instance headers are never drawn. A line is control
# when it holds an if or case condition, lies in a case on a state register, or drives a
# signal whose name holds one of the control words.

DECLARATIONS = {"logic", "wire", "reg", "bit", "int", "integer", "genvar", "localparam",
                "parameter", "typedef", "input", "output", "import", "module", "function",
                "task", "string", "enum", "struct", "union", "automatic"}
SKIP_FIRST = {"for", "while", "repeat", "forever", "do", "assert", "assume", "cover"}
CONTROL_WORDS = {
    "valid", "ready", "req", "ack", "en", "enable", "we", "ce", "state", "count", "cnt",
    "level", "ptr", "pointer", "read", "write", "busy", "done", "start", "full", "empty",
    "push", "pop", "take", "serve", "grant", "stall", "flag", "phase", "slot", "boundary",
    "hold", "lock", "flip", "go", "arm", "pending", "idle", "last", "first",
}
ASSIGN = {"=", "<=", "|=", "&=", "^=", "+=", "-="}


def tokens_of(code):
    return [(m.lastgroup, m.group(m.lastgroup), m.start(m.lastgroup), m.end(m.lastgroup))
            for m in TOKEN.finditer(code) if m.lastgroup]


def words(text):
    return {part.lower() for name in re.findall(r"[A-Za-z_]\w*", text) for part in name.split("_")}


def sites(code, tokens, continued):
    """Every operator of the fixed list on a code line, as (operator, new code)."""
    depth, assign_at, found, stack = 0, None, [], []
    for index, (_, text, _, _) in enumerate(tokens):
        depth += (text in OPENERS) - (text in CLOSERS)
        if depth == 0 and text in ASSIGN and assign_at is None and not continued:
            assign_at = index
        if text == "?":
            break
    for index, (kind, text, start, end) in enumerate(tokens):
        if text in OPENERS:
            stack.append(index)
        elif text in CLOSERS and stack:
            stack.pop()
        elif index != assign_at and not in_part_select(tokens, stack):
            before = tokens[index - 1][1] if index else "("
            unary = text in ("+", "-") and (before in OPENERS or before in {",", "?", ":"} | ASSIGN)
            if text == "?":
                swapped = ternary_swap(code, tokens, index)
                if swapped:
                    found.append(("?:", swapped))
            elif text in SWAPS and kind in ("op", "number") and not unary:
                found.append((text, code[:start] + SWAPS[text] + code[end:]))
    return found


def in_part_select(tokens, stack):
    # Part-select bounds set a width, so a fault there does not build.
    for opener in stack:
        if tokens[opener][1] == "[":
            depth = 0
            for _, text, _, _ in tokens[opener:]:
                depth += (text in OPENERS) - (text in CLOSERS)
                if depth == 0:
                    break
                if depth == 1 and text in (":", "+:", "-:"):
                    return True
    return False


def ternary_swap(code, tokens, at):
    depth, colon = 0, None
    for index in range(at + 1, len(tokens)):
        text = tokens[index][1]
        if text in OPENERS:
            depth += 1
        elif text in CLOSERS and depth:
            depth -= 1
        elif depth == 0 and text == ":" and colon is None:
            colon = index
        elif depth == 0 and (text in CLOSERS or text in (",", ";", "?")):
            break
    else:
        index = len(tokens)
    if colon is None or colon + 1 >= index or text == "?":
        return None
    first = code[tokens[at + 1][2]:tokens[colon - 1][3]]
    second = code[tokens[colon + 1][2]:tokens[index - 1][3]]
    return (code[:tokens[at + 1][2]] + second + code[tokens[colon - 1][3]:tokens[colon + 1][2]]
            + first + code[tokens[index - 1][3]:])


def strip_comment(line, in_block):
    code = ""
    while line:
        if in_block:
            end = line.find("*/")
            in_block, line = end < 0, ("" if end < 0 else line[end + 2:])
            continue
        match = re.search(r'//|/\*|"(?:\\.|[^"\\])*"', line)
        if not match or match.group().startswith('"'):
            cut = match.end() if match else len(line)
            code, line = code + line[:cut], line[cut:]
            continue
        code += line[:match.start()]
        in_block, line = match.group() == "/*", ("" if match.group() == "//" else line[match.end():])
    return code.rstrip(), in_block


def scan_file(path):
    """Candidate lines of one file as (number, text, class, sites)."""
    raw = path.read_text().splitlines()
    found, in_block, skip_region, skip_open, header = [], False, [], 0, False
    states, open_depth, target, condition = [], 0, "", False
    for number, line in enumerate(raw, 1):
        code, in_block = strip_comment(line, in_block)
        code = code.strip()
        if not code:
            continue
        tokens = tokens_of(code)
        first = tokens[0][1]
        balance = sum(t[1] in OPENERS for t in tokens) - sum(t[1] in CLOSERS for t in tokens)
        if first in ("`ifdef", "`ifndef"):
            skip_region.append(first == "`ifndef" and "SYNTHESIS" in code)
            continue
        if first in ("`else", "`endif"):
            if skip_region:
                skip_region[-1:] = [False] if first == "`else" else []
            continue
        if skip_open > 0 or header:
            skip_open += balance
            header = header and not re.search(r"\)\s*;$", code)
            continue
        if first.startswith(("`", "$")) or first in SKIP_FIRST or first in DECLARATIONS \
                or re.match(r"^(\w+::)?\w+_[te]\b(\s*\[[^\]]*\])*\s+\w", code) \
                or (re.match(r"^\w+\s*(#\s*\(|\w+\s*\()", code) and first not in ("if", "case", "assign")):
            header = first == "module" and not code.endswith(";")
            skip_open = max(balance, 0) if first not in ("for", "while") else 0
            open_depth = 0
            continue
        if re.search(r"\bcase[zx]?\s*\(", code):
            states.append("state" in words(code))
        elif first == "endcase" and states:
            states.pop()
        continued = open_depth > 0
        if not continued:
            assign = re.split(r"\s(?:<=|=)\s", code, maxsplit=1)
            target = re.sub(r"\[[^\]]*\]", "", assign[0]) if len(assign) > 1 else ""
            condition = bool(re.match(r"^(end\s+)?(else\s+)?(if|case|unique|priority)\b", code))
        open_depth = 0 if code.endswith(";") else max(open_depth + balance, 0) + (balance == 0 and
                                                                                   code[-1] in "&|^+-?=!~(")
        if any(skip_region) or (condition and re.search(r"\(\s*!\s*rst_ni\s*\)", code)):
            continue
        if first == "if" and re.search(r"\$(error|fatal|warning)", next_code(raw, number)):
            continue
        options = sites(code, tokens, continued)
        if options:
            control = condition or any(states) or bool(words(target) & CONTROL_WORDS)
            found.append((number, line, "control" if control else "data", options))
    return found


def next_code(raw, number):
    return next((line for line in raw[number:] if line.strip()), "")


# TABLE

ROW = re.compile(r"^   \* - (M\d+)\n     - ``(\S+)``\n     - (\d+)\n", re.MULTILINE)


def test_of(file_name):
    return next((test for pattern, test in TEST_OF if re.match(pattern, file_name)), None)


def shuffle(lines, count, seed, name):
    WORK_DIR.mkdir(parents=True, exist_ok=True)
    source = WORK_DIR / f"random_{seed}.bin"
    source.write_bytes(random.Random(seed).randbytes(1 << 20))
    listing = WORK_DIR / f"{name}.txt"
    listing.write_text("".join(line + "\n" for line in lines))
    return subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
                          check=True, capture_output=True, text=True).stdout.splitlines()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("files", nargs="*", help="draw only from these rtl files")
    args = parser.parse_args()

    text = TABLE.read_text()
    rows = list(ROW.finditer(text))
    taken = {(m.group(2), int(m.group(3))) for m in rows}
    next_id = 1 + max((int(m.group(1)[1:]) for m in rows), default=0)

    pool, lines_of = {"control": [], "data": []}, {}
    for path in sorted(RTL_DIR.glob("wg_*.sv")):
        if path.name in SKIPPED_FILES or (args.files and path.name not in args.files):
            continue
        if test_of(path.name) is None:
            sys.exit(f"{path.name} has no test in TEST_OF")
        for number, old, kind, options in scan_file(path):
            if (path.name, number) not in taken:
                key = f"{path.name}:{number}"
                pool[kind].append(key)
                lines_of[key] = (old, options)

    drawn = []
    for kind, count in (("control", args.control), ("data", args.data)):
        for key in shuffle(pool[kind], count, args.seed, kind):
            file_name, number = key.split(":")
            old, options = lines_of[key]
            _, new_code = random.Random(f"{args.seed}:{key}").choice(options)
            code = strip_comment(old, False)[0].strip()
            drawn.append((file_name, int(number), kind, old.strip(), new_code + old.strip()[len(code):]))

    added = ""
    for offset, (file_name, number, kind, old, new) in enumerate(sorted(drawn)):
        test = test_of(file_name)
        result = "not run" if (Path("dv/unit") / test).is_dir() else "pending"
        added += (f"   * - M{next_id + offset:02d}\n     - ``{file_name}``\n     - {number}\n"
                  f"     - {kind}\n     - ``{old}``\n     - ``{new}``\n     - ``{test}``\n"
                  f"     - {result}\n")
    TABLE.write_text(text.rstrip("\n") + "\n" + added)
    print(f"{len(drawn)} rows added to {TABLE}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
