#!/usr/bin/env python3
"""Draw mutant lines from the RTL units with shuf and write or extend doc/mutants.rst."""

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

# Each unit's own test folder in dv/unit. Units without one are checked at the
# top level later, and their rows stay pending until that test passes.
TEST_OF = {
    "wg_acl_best.sv": "acl_scan",
    "wg_acl_checksum.sv": "walk_tables",
    "wg_acl_maint.sv": "acl_scan",
    "wg_acl_scan.sv": "acl_scan",
    "wg_calendar.sv": "calendar",
    "wg_can_keygen.sv": "can_keygen",
    "wg_crc32.sv": "crc32",
    "wg_ecc_ram.sv": "ecc_ram",
    "wg_epoch_ctrl.sv": "epoch_ctrl",
    "wg_eth_parser.sv": "eth_parser",
    "wg_eth_parser_finish.sv": "eth_parser",
    "wg_fakeram_tile.sv": "ram_1p",
    "wg_fifo.sv": "fifo",
    "wg_hash_func.sv": "hash_table",
    "wg_hash_lookup.sv": "hash_table",
    "wg_hash_maint.sv": "hash_table",
    "wg_hash_pkg.sv": "hash_table",
    "wg_hash_table.sv": "hash_table",
    "wg_host_cmd.sv": "top_regs",
    "wg_host_counters.sv": "top_regs",
    "wg_host_globals.sv": "top_regs",
    "wg_host_regs.sv": "top_regs",
    "wg_host_test.sv": "top_test_lookup",
    "wg_irq.sv": "irq",
    "wg_lookup_ctl.sv": "top_smoke",
    "wg_ram_1p.sv": "ram_1p",
    "wg_release.sv": "release",
    "wg_release_queue.sv": "release",
    "wg_resolve.sv": "top_smoke",
    "wg_rst_sync.sv": "rst_sync",
    "wg_secded_dec.sv": "secded",
    "wg_secded_enc.sv": "secded",
    "wg_secded_pkg.sv": "secded",
    "wg_timebase.sv": "timebase",
    "wg_trie.sv": "trie",
    "wg_trie_checksum.sv": "walk_tables",
    "wg_trie_image.sv": "trie",
    "wg_trie_maint.sv": "trie",
    "wg_trie_walk.sv": "trie",
}

# OPERATORS
# Replacements in the order of the fixed list. Relational <= is told apart from
# the non-blocking assignment by position, see assignment_index().

SWAPS = {
    "==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">",
    "&&": "||", "||": "&&", "!": "",
    "&": "|", "|": "&", "^": "|", "~": "",
    "+": "-", "-": "+",
    "++": "--", "--": "++",
    "1'b0": "1'b1", "1'b1": "1'b0",
}

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"(?:\\.|[^"\\])*")
  | (?P<number>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d[\d_]*(?:\.\d+)?|'[01xXzZ])
  | (?P<name>[$`]?[A-Za-z_][A-Za-z0-9_$]*)
  | (?P<op><<<|>>>|===|!==|\|->|\|=>|<<=|>>=|==|!=|<=|>=|&&|\|\||<<|>>|->|\+\+|--|\+=|-=|\*=|/=|
           \|=|&=|\^=|~\^|\^~|~&|~\||\+:|-:|::|'\{|'\(|[-+*/%<>=!&|^~?:;,.()\[\]{}#@'])
""", re.VERBOSE)

DECLARATION_WORDS = {
    "logic", "wire", "reg", "bit", "int", "integer", "byte", "shortint", "longint", "genvar",
    "localparam", "parameter", "typedef", "input", "output", "inout", "import", "export",
    "package", "endpackage", "module", "endmodule", "function", "endfunction", "task",
    "endtask", "string", "real", "enum", "struct", "union", "automatic", "var",
}
OPEN_TAIL = {"&&", "||", "&", "|", "^", "+", "-", "?", "=", "<=", "==", "!=", "<", ">", ">=",
             "~", "!", "(", "[", "{"}
LOOP_WORDS = {"for", "while", "repeat", "forever", "do"}
CHECK_WORDS = {"assert", "assume", "cover", "$error", "$fatal", "$warning", "$display", "$info"}

# A line is control when it holds an if or case condition, sits in a case on a
# state register, or drives a signal with one of these words in its name.
CONTROL_WORDS = {
    "valid", "ready", "req", "ack", "en", "enable", "we", "ce", "state", "count", "cnt",
    "level", "ptr", "pointer", "read", "write", "busy", "done", "start", "full", "empty",
    "push", "pop", "take", "serve", "grant", "stall", "flag", "phase", "slot", "boundary",
    "hold", "lock", "flip", "go", "arm", "pending", "idle", "last", "first",
}


def tokenize(code):
    tokens = []
    position = 0
    while position < len(code):
        match = TOKEN.match(code, position)
        if not match:
            tokens.append(("other", code[position], position, position + 1))
            position += 1
            continue
        if match.lastgroup != "space":
            tokens.append((match.lastgroup, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


def strip_comments(lines):
    """Return each line's code with comments and the text of block comments blanked."""
    result = []
    in_block = False
    for line in lines:
        out = []
        index = 0
        in_string = False
        while index < len(line):
            pair = line[index:index + 2]
            if in_block:
                if pair == "*/":
                    in_block = False
                    out.append("  ")
                    index += 2
                else:
                    out.append(" ")
                    index += 1
                continue
            if in_string:
                out.append(line[index])
                if line[index] == "\\" and index + 1 < len(line):
                    out.append(line[index + 1])
                    index += 2
                    continue
                if line[index] == '"':
                    in_string = False
                index += 1
                continue
            if pair == "//":
                break
            if pair == "/*":
                in_block = True
                out.append("  ")
                index += 2
                continue
            if line[index] == '"':
                in_string = True
            out.append(line[index])
            index += 1
        result.append("".join(out).rstrip())
    return result


def assignment_index(tokens):
    """Index of the statement's assignment operator at depth zero, or None."""
    depth = 0
    for index, (_, text, _, _) in enumerate(tokens):
        if text in "([{" or text in ("'{", "'("):
            depth += 1
        elif text in ")]}":
            depth -= 1
        elif depth == 0 and text in ("=", "<=", "|=", "&=", "^=", "+=", "-="):
            return index
        elif text == "?":
            return None
    return None


def ternary_swap(code, tokens, start):
    """New code with the two branches of the ternary at tokens[start] swapped, or None."""
    depth = 0
    nested = 0
    colon = None
    for index in range(start + 1, len(tokens)):
        text = tokens[index][1]
        if text in "([{" or text in ("'{", "'("):
            depth += 1
        elif text in ")]}":
            if depth == 0:
                if colon is None:
                    return None
                end = index
                break
            depth -= 1
        elif depth == 0 and text == "?":
            nested += 1
        elif depth == 0 and text == ":":
            if nested:
                nested -= 1
            elif colon is None:
                colon = index
        elif depth == 0 and text in (",", ";") and colon is not None:
            end = index
            break
    else:
        return None
    if colon is None or colon + 1 >= end:
        return None
    true_text = code[tokens[start + 1][2]:tokens[colon - 1][3]]
    false_text = code[tokens[colon + 1][2]:tokens[end - 1][3]]
    head = code[:tokens[start + 1][2]]
    middle = code[tokens[colon - 1][3]:tokens[colon + 1][2]]
    tail = code[tokens[end - 1][3]:]
    return head + false_text + middle + true_text + tail


def operator_sites(code, continued):
    """Every (operator, new code) pair the fixed list allows on one line of code."""
    tokens = tokenize(code)
    assign_at = None if continued else assignment_index(tokens)
    sites = []
    stack = []
    for index, (kind, text, start, end) in enumerate(tokens):
        if text in ("(", "[", "{", "'{", "'("):
            stack.append((text, index))
            continue
        if text in (")", "]", "}"):
            if stack:
                stack.pop()
            continue
        # Part-select bounds set a width, so a fault there does not build.
        if any(opener == "[" and part_select(tokens, at) for opener, at in stack):
            continue
        if index == assign_at:
            continue
        before = tokens[index - 1][1] if index else ""
        if text == "?":
            new = ternary_swap(code, tokens, index)
            if new is not None:
                sites.append(("?:", new))
            continue
        if kind == "number" and text in SWAPS:
            sites.append((text, code[:start] + SWAPS[text] + code[end:]))
            continue
        if kind != "op" or text not in SWAPS:
            continue
        if text in ("+", "-") and (index == 0 or before in ("(", "[", "{", ",", "=", "<=", "?", ":")):
            continue
        sites.append((text, code[:start] + SWAPS[text] + code[end:]))
    return sites


def part_select(tokens, open_index):
    depth = 0
    for kind, text, _, _ in tokens[open_index:]:
        if text in ("(", "[", "{", "'{", "'("):
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
            if depth == 0:
                return False
        elif depth == 1 and text in (":", "+:", "-:"):
            return True
    return False


def name_words(text):
    words = set()
    for name in re.findall(r"[A-Za-z_][A-Za-z0-9_]*", text):
        words.update(part.lower() for part in name.split("_") if part)
    return words


def target_of(tokens, assign_at):
    """Text of the signal a statement drives, without its indices."""
    if assign_at is None:
        if tokens and tokens[0][1] == ".":
            return tokens[1][1] if len(tokens) > 1 else ""
        return ""
    depth = 0
    parts = []
    for _, text, _, _ in tokens[:assign_at]:
        if text in ("[", "(", "{"):
            depth += 1
        elif text in ("]", ")", "}"):
            depth -= 1
        elif depth == 0 and text not in ("assign", "begin", "end", "else"):
            parts.append(text)
    return " ".join(parts)


# CANDIDATES

def scan_file(path):
    raw = path.read_text().splitlines()
    code_lines = strip_comments(raw)
    candidates = []

    skip_depth = 0            # open parentheses of a skipped statement
    skip_until_semicolon = False
    in_header = False
    check_region = 0          # nesting inside `ifndef SYNTHESIS
    ifdef_stack = []
    statement_open = False    # previous code line left a statement unfinished
    open_depth = 0
    statement_target = ""
    statement_condition = False
    case_stack = []

    for number, code in enumerate(code_lines, 1):
        stripped = code.strip()
        if not stripped:
            continue
        tokens = tokenize(stripped)
        first = tokens[0][1]
        balance = sum(1 for t in tokens if t[1] in ("(", "[", "{", "'{", "'(")) - \
            sum(1 for t in tokens if t[1] in (")", "]", "}"))

        # Preprocessor and verification-only regions
        if first in ("`ifdef", "`ifndef"):
            checks = first == "`ifndef" and len(tokens) > 1 and tokens[1][1] == "SYNTHESIS"
            ifdef_stack.append(checks)
            check_region += checks
            continue
        if first == "`else":
            if ifdef_stack and ifdef_stack[-1]:
                check_region -= 1
                ifdef_stack[-1] = False
            continue
        if first == "`endif":
            if ifdef_stack and ifdef_stack.pop():
                check_region -= 1
            continue
        if first.startswith("`"):
            skip_depth = max(balance, 0)
            continue

        # Skipped statements that run over several lines
        if skip_depth > 0:
            skip_depth += balance
            continue
        if skip_until_semicolon:
            skip_until_semicolon = not stripped.endswith(";")
            continue
        if in_header:
            if re.search(r"\)\s*;$", stripped):
                in_header = False
            continue

        if first in ("module", "package", "interface", "function", "task"):
            in_header = first in ("module", "interface") and not re.search(r"\)\s*;$", stripped)
            if first in ("function", "task") and balance > 0:
                skip_depth = balance
            statement_open = False
            open_depth = 0
            continue
        declaration = (
            first in DECLARATION_WORDS
            or re.match(r"^(?:\w+::)?\w+_[te]\b(?:\s*\[[^\]]*\])*\s+\w", stripped) is not None
        )
        if declaration:
            skip_until_semicolon = not stripped.endswith(";") and "{" not in stripped
            skip_depth = max(balance, 0)
            statement_open = False
            open_depth = 0
            continue
        if first in LOOP_WORDS or first.startswith("$") or any(t[1] in CHECK_WORDS for t in tokens):
            skip_depth = max(balance, 0) if first not in LOOP_WORDS else 0
            continue
        if re.match(r"^\w+\s*(#\s*\(|\w+\s*\()", stripped) and first not in ("if", "case", "assign"):
            # instance header; its parameter list is constant
            skip_depth = max(balance, 0) if "#" in stripped else 0
            continue
        if first == "if" and next_code_is_check(code_lines, number):
            continue

        # Case nesting, for state machines
        case_start = first in ("case", "unique", "priority", "casez", "casex") and \
            re.search(r"\bcase[zx]?\s*\(", stripped)
        if case_start:
            selector = stripped[stripped.index("(") + 1:]
            case_stack.append("state" in name_words(selector))
        if first == "endcase" and case_stack:
            case_stack.pop()

        if first == ".":
            statement_open = False
            open_depth = 0
        continued = statement_open
        if not continued:
            assign_at = assignment_index(tokens)
            statement_target = target_of(tokens, assign_at)
            statement_condition = (
                first in ("if", "case", "unique", "priority", "casez", "casex")
                or (first in ("end", "else") and "if" in [t[1] for t in tokens[:3]])
            )
        depth = max(open_depth + balance, 0)
        open_depth = 0 if stripped.endswith(";") else depth
        statement_open = open_depth > 0 or tokens[-1][1] in OPEN_TAIL

        if check_region:
            continue
        if statement_condition and re.search(r"\(\s*!\s*rst_ni\s*\)", stripped):
            continue
        sites = operator_sites(stripped, continued)
        if not sites:
            continue

        in_state_machine = any(case_stack)
        drives_control = bool(name_words(statement_target) & CONTROL_WORDS)
        kind = "control" if (statement_condition or in_state_machine or drives_control) else "data"
        candidates.append((number, raw[number - 1], kind, sites))
    return candidates


def next_code_is_check(code_lines, number):
    for code in code_lines[number:]:
        if code.strip():
            return any(word in code for word in ("$error", "$fatal", "$warning"))
    return False


# TABLE

ROW = re.compile(r"^   \* - (M\d+)\n     - ``(\S+)``\n     - (\d+)\n", re.MULTILINE)

NOTE = """\
Mutants
=======

The mutants below are deliberate test bugs. Each one changes a single line of
the RTL, and it is only ever applied to a copy of the tree under
``build/mutants/<id>/``. The product RTL never carries a mutant, nor a switch
that turns one on.

Drawing
-------

The lines were drawn once by ``dv/scripts/draw_mutants.py`` with seed {seed}.
The script reads every ``rtl/wg_*.sv`` except the shared package and the
top-level wiring, and keeps the statement lines that hold an operator from its
fixed list. Comments, declarations, port and parameter lists, loop headers,
assertions, elaboration checks and code under ``ifndef SYNTHESIS`` are left
out. The reset condition ``if (!rst_ni)`` is left out too, because inverting
it holds a unit in reset and every test catches that.

We class a line as control when it holds an ``if`` or ``case`` condition, lies
in a case on a state register, or drives a signal whose name contains a
control word (valid, ready, req, enable, state, count, level, pointer, done,
push, pop, phase, slot and the others listed in the script). Every other line
is data. Fifteen lines of each class were drawn by ``shuf`` from coreutils,
whose random source is a byte file written by Python's ``random`` seeded with
the same seed.

The fault on each line is a seeded choice among the line's operators, with
these replacements:

* relational: ``==`` and ``!=`` swap, ``<`` becomes ``<=``, ``<=`` becomes
  ``<``, ``>`` becomes ``>=`` and ``>=`` becomes ``>``;
* logical: ``&&`` and ``||`` swap, a ``!`` is removed;
* bitwise: ``&`` and ``|`` swap, ``^`` becomes ``|``, a ``~`` is removed;
* arithmetic: binary ``+`` and ``-`` swap, ``++`` and ``--`` swap;
* ternary: the two branches swap;
* constants: ``1'b0`` and ``1'b1`` swap.

The table was written before any run. A row leaves it only when its mutant
does not build or its line is gone, and a later draw only adds rows.

Judging a run
-------------

``make mutants`` applies each active row to its own copy and runs the row's
test once, on the first seed of the test. A mutant is killed when the test
fails by one of its checks, an assertion or its cycle watchdog. A mutant that
does not build, or a run stopped by the wall-clock limit, is not a kill. A
row is pending while its test does not exist or does not pass on the
unmodified tree, and it joins the run in the landing where that test first
passes.

Each row names the unit's own test in ``dv/unit``. Units that are only
checked at the top level name the planned top-level test. A survivor gets a
new test or is shown equivalent with eqy. At most two rows may be waived, each
with its reason below.

Removed rows
------------

None.

Waivers
-------

None.

Table
-----

.. list-table::
   :header-rows: 1

   * - id
     - file
     - line
     - class
     - old text
     - new text
     - test
     - result
"""


def literal(text):
    text = text.strip()
    if "``" in text:
        raise ValueError(f"cannot quote {text!r}")
    return f"``{text}``"


def row_text(row_id, file_name, number, kind, old, new, test):
    result = "pending" if not (Path("dv/unit") / test).is_dir() else "not run"
    return (f"   * - {row_id}\n     - ``{file_name}``\n     - {number}\n     - {kind}\n"
            f"     - {literal(old)}\n     - {literal(new)}\n     - ``{test}``\n     - {result}\n")


def shuffle(lines, count, seed, name):
    WORK_DIR.mkdir(parents=True, exist_ok=True)
    source = WORK_DIR / f"random_{seed}.bin"
    source.write_bytes(random.Random(seed).randbytes(1 << 20))
    listing = WORK_DIR / f"{name}.txt"
    listing.write_text("".join(line + "\n" for line in lines))
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
                         check=True, capture_output=True, text=True).stdout
    return out.splitlines()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--add", action="store_true", help="add rows to an existing table")
    parser.add_argument("--list", action="store_true", help="print the candidates and stop")
    args = parser.parse_args()

    existing = TABLE.read_text() if TABLE.exists() else ""
    if existing and not args.add:
        sys.exit(f"{TABLE} exists; the draw runs once, use --add to add rows")
    if args.add and not existing:
        sys.exit(f"{TABLE} missing, nothing to add to")
    taken = {(m.group(2), int(m.group(3))) for m in ROW.finditer(existing)}
    next_id = 1 + max((int(m.group(1)[1:]) for m in ROW.finditer(existing)), default=0)

    # CANDIDATES
    pool = {"control": [], "data": []}
    sites_of = {}
    for path in sorted(RTL_DIR.glob("wg_*.sv")):
        if path.name in SKIPPED_FILES:
            continue
        if path.name not in TEST_OF:
            sys.exit(f"{path.name} has no test in TEST_OF")
        for number, old, kind, sites in scan_file(path):
            if (path.name, number) in taken:
                continue
            key = f"{path.name}:{number}"
            pool[kind].append(key)
            sites_of[key] = (old, sites)
    if args.list:
        for kind in ("control", "data"):
            for key in pool[kind]:
                old, sites = sites_of[key]
                print(f"{kind:7} {key:28} {' '.join(s[0] for s in sites):20} {old.strip()}")
        print(f"{len(pool['control'])} control, {len(pool['data'])} data")
        return 0

    # DRAW
    drawn = []
    for kind, count in (("control", args.control), ("data", args.data)):
        for key in shuffle(pool[kind], count, args.seed, kind):
            file_name, number = key.split(":")
            old, sites = sites_of[key]
            operator, new_code = random.Random(f"{args.seed}:{key}").choice(sites)
            drawn.append((file_name, int(number), kind, old, rebuild(old, new_code)))

    rows = []
    for offset, (file_name, number, kind, old, new) in enumerate(sorted(drawn)):
        rows.append(row_text(f"M{next_id + offset:02d}", file_name, number, kind, old, new,
                             TEST_OF[file_name]))
    text = existing if existing else NOTE.format(seed=args.seed)
    if not text.endswith("\n"):
        text += "\n"
    TABLE.write_text(text + "".join(rows))
    print(f"{len(rows)} rows written to {TABLE}")
    return 0


def rebuild(old, new_code):
    """The old line with its code replaced and any end-of-line comment kept."""
    code = strip_comments([old])[0].strip()
    text = old.strip()
    if not text.startswith(code):
        raise ValueError(f"comment inside the code of {old!r}")
    return new_code + text[len(code):]


if __name__ == "__main__":
    sys.exit(main())
