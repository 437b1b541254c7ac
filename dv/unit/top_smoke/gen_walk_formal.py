#!/usr/bin/env python3
"""Write the arm-walk checksums of the smoke policy at the formal build's sizes."""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import gen_walk_cases as walk  # noqa: E402

# FORMAL BUILD SIZES
walk.ACL_RULES = 1 * 8
walk.LABEL_BUCKETS = 4
walk.CANRT_BUCKETS = 4
walk.TRIE_NODES = 64
walk.TRIE_ENTRIES = 256
walk.TRIE_RESULTS = 32
walk.NUM_POLICERS = 4
walk.NUM_ETH = 2
walk.NUM_FILTERS = 4
walk.NUM_GATES = 2
walk.GATE_LIST = 4
walk.NUM_METERS = 4
walk.SMOKE_CAN_PORT = 2


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, default=Path("dv/unit/top_smoke/walk_smoke_formal.txt"))
    args = parser.parse_args()
    lines = ["# top-level smoke policy, view 1, formal build, written by gen_walk_formal.py"]
    lines += [f"exp smoke {k} {crc:08x}" for k, crc in enumerate(walk.checksums(walk.smoke_image()))]
    args.out.write_text("\n".join(lines + ["end"]) + "\n")


if __name__ == "__main__":
    main()
