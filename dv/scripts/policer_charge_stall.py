#!/usr/bin/env python3
"""Enumerate the policer's issue rule and report how long a waiting charge can be refused."""

import argparse
import re
import sys
from collections import deque

CHECK_GAP = 16  # one check a slot
SWEEP_GAP = 64  # one sweep step every 64 cycles
WRITE_STAGE = 9  # an issue also blocks the cycle nine later


def successors(state, host_gap):
    """Every next state of the issue rule, with the charge FIFO never empty."""
    history, check_since, check_pend, check_fresh, host_since, host_pend, sweep_since, sweep_pend = state
    for check_new in (0, 1) if check_since >= CHECK_GAP else (0,):
        for host_new in (0, 1) if host_since >= host_gap and not host_pend else (0,):
            for sweep_new in (0, 1) if sweep_since >= SWEEP_GAP and not sweep_pend else (0,):
                host = host_pend or host_new
                sweep = sweep_pend or sweep_new
                block = (history & 1) or (history >> (WRITE_STAGE - 1)) & 1
                grant_check = not block and check_pend and not check_fresh
                grant_host = not block and not check_pend and host
                grant_sweep = not block and not check_pend and not host and sweep
                take = not block and not check_pend and not host and not sweep
                issue = grant_check or grant_host or grant_sweep or take
                yield take, (
                    ((history << 1) | int(issue)) & ((1 << WRITE_STAGE) - 1),
                    0 if check_new else min(check_since + 1, CHECK_GAP),
                    1 if check_new else int(check_pend and not grant_check),
                    check_new,
                    0 if grant_host else min(host_since + 1, host_gap),
                    int(host and not grant_host),
                    0 if sweep_new else min(sweep_since + 1, SWEEP_GAP),
                    int(sweep and not grant_sweep),
                )


def reachable(host_gap):
    start = (0, CHECK_GAP, 0, 0, host_gap, 0, SWEEP_GAP, 0)
    seen = {start}
    queue = deque([start])
    while queue:
        state = queue.popleft()
        for _, after in successors(state, host_gap):
            if after not in seen:
                seen.add(after)
                queue.append(after)
    return seen


def longest_refusal(states, host_gap):
    """Most cycles in a row without a take, from any reachable state."""
    runs = {state: 0 for state in states}
    changed = True
    while changed:
        changed = False
        for state in list(runs):
            for take, after in successors(state, host_gap):
                value = 0 if take else runs[state] + 1
                if runs[after] < value:
                    runs[after] = value
                    changed = True
    return max(runs.values())


def fewest_takes(states, host_gap, span):
    """Fewest takes in any span cycles, from any reachable state."""
    takes = {state: 0 for state in states}
    for _ in range(span):
        after_takes = {}
        for state, count in takes.items():
            for take, after in successors(state, host_gap):
                value = count + int(take)
                if after_takes.get(after, span + 1) > value:
                    after_takes[after] = value
        takes = after_takes
    return min(takes.values())


def package_value(name):
    with open("rtl/wg_pkg.sv", encoding="utf-8") as package:
        match = re.search(rf"localparam int unsigned {name} = (\d+);", package.read())
    if not match:
        sys.exit(f"{name} not found in rtl/wg_pkg.sv")
    return int(match.group(1))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--host-gap", type=int, default=11,
                        help="fewest cycles between two host state accesses")
    args = parser.parse_args()

    stall = package_value("ChargeStall")
    span = package_value("ChargeSpan")
    needed = package_value("ChargeTakes")
    states = reachable(args.host_gap)
    refusal = longest_refusal(states, args.host_gap)
    takes = fewest_takes(states, args.host_gap, span)
    print(f"longest refusal of a waiting charge: {refusal} cycles")
    print(f"fewest charges taken in {span} cycles: {takes}")
    if refusal > stall or takes < needed:
        sys.exit(f"bound broken: ChargeStall is {stall}, {needed} takes needed in {span} cycles")


if __name__ == "__main__":
    main()
