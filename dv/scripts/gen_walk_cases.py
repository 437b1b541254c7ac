#!/usr/bin/env python3
"""Write a shadow image of every table and its arm-walk checksums, taken with zlib.crc32."""

import argparse
import random
import zlib
from pathlib import Path

# Small build sizes
ACL_RULES = 4 * 16
LABEL_BUCKETS = 128
CANRT_BUCKETS = 128
TRIE_NODES = 2048
TRIE_ENTRIES = 8192
TRIE_RESULTS = 512
NUM_POLICERS = 64
NUM_ETH = 4
NUM_FILTERS = 64
NUM_GATES = 8
GATE_LIST = 16
NUM_METERS = 32
NUM_CRC = 13

CMD_WRITE = 2
CMD_INSERT = 4

# Hashed tables: id, key bits, result bits
HASHED = {1: (60, 8), 2: (32, 8), 3: (128, 8), 4: (60, 43), 5: (35, 43)}
SWAP_TABLE = 2
KEY_A = 0xC0A80001
KEY_B = 0xC0A80002

GLOBAL_ADDR = {
    "default_action": 0x0300,
    "default_egress": 0x0304,
    "default_info": 0x0308,
    "safe_action": 0x030C,
    "safe_egress": 0x0310,
    "safe_info": 0x0314,
    "mac_low": 0x0318,
    "mac_high": 0x031C,
    "stream_method": 0x0320,
}


def nbytes(bits):
    return (bits + 7) // 8


def le(value, count):
    return value.to_bytes(count, "little")


def route(egress, tunnel, queue):
    return (egress << 11) | (tunnel << 3) | queue


# IMAGE


def make_image(rng):
    image = {"acl_rows": {}, "acl_actions": {}, "hashed": {}, "nodes": {}, "entries": {},
             "results": {}, "roots": {}, "globals": {}}

    for index in rng.sample(range(ACL_RULES), 12):
        value = rng.getrandbits(128)
        mask = rng.getrandbits(128)
        image["acl_rows"][index] = (value, mask, rng.getrandbits(1))
    for index in rng.sample(range(ACL_RULES), 10):
        image["acl_actions"][index] = rng.getrandbits(30) << 2

    for table, (key_bits, result_bits) in HASHED.items():
        entries = {}
        count = 0 if table == 3 else rng.randint(6, 20)
        while len(entries) < count:
            result = rng.getrandbits(result_bits)
            if result_bits == 8:
                result = result or 1
            entries[rng.getrandbits(key_bits)] = result
        image["hashed"][table] = entries
    image["hashed"][SWAP_TABLE][KEY_A] = 7
    image["hashed"][SWAP_TABLE][KEY_B] = 3

    # Trie pools: pointers stay inside them, some items written outside the view
    for index in rng.sample(range(TRIE_NODES), 8):
        image["nodes"][index] = (rng.getrandbits(256), rng.randrange(TRIE_ENTRIES),
                                 rng.getrandbits(1) or index % 3 != 0)
    for index in rng.sample(range(TRIE_ENTRIES), 20):
        image["entries"][index] = (rng.getrandbits(1), rng.randrange(TRIE_NODES),
                                   rng.getrandbits(1), rng.randrange(TRIE_RESULTS),
                                   index % 4 != 0)
    for index in rng.sample(range(TRIE_RESULTS), 6):
        image["results"][index] = (route(rng.getrandbits(32), rng.getrandbits(8),
                                         rng.getrandbits(3)), index % 5 != 0)
    image["roots"][0] = (rng.randrange(TRIE_NODES), 1)
    image["roots"][1] = (rng.randrange(TRIE_NODES), 0)

    image["globals"] = {
        "router_mac": rng.getrandbits(48),
        "default_action": rng.getrandbits(30) << 2,
        "default_route": route(rng.getrandbits(32), rng.getrandbits(8), rng.getrandbits(3)),
        "safe_action": rng.getrandbits(30) << 2,
        "safe_route": route(rng.getrandbits(32), rng.getrandbits(8), rng.getrandbits(3)),
        "stream_method": rng.getrandbits(2 * NUM_ETH),
    }
    return image


# SERIALIZATION AND CHECKSUMS


def acl_crc(image):
    data = bytearray()
    for index in range(ACL_RULES):
        value, mask, valid = image["acl_rows"].get(index, (0, 0, 0))
        data += le(value | (mask << 128) | (valid << 256), 33)
    for index in range(ACL_RULES):
        data += le(image["acl_actions"].get(index, 0), 4)
    return zlib.crc32(bytes(data))


def hashed_crc(table, entries):
    key_bits, result_bits = HASHED[table]
    total = 0
    for key, result in entries.items():
        total += zlib.crc32(le(key, nbytes(key_bits)) + le(result, nbytes(result_bits)))
    return total % (1 << 32)


def item(member, content, count):
    # An item outside the view keeps its length, with a zero membership byte and zero content
    return bytes([1]) + le(content, count) if member else bytes(1 + count)


def trie_crc(image):
    data = bytearray()
    for index in range(TRIE_NODES):
        bitmap, base, member = image["nodes"].get(index, (0, 0, 0))
        data += item(member, bitmap | (base << 256), 34)
    for index in range(TRIE_ENTRIES):
        child_valid, child, result_valid, result, member = image["entries"].get(
            index, (0, 0, 0, 0, 0))
        data += item(member, child_valid | (child << 1) | (result_valid << 17) | (result << 18), 5)
    for index in range(TRIE_RESULTS):
        value, member = image["results"].get(index, (0, 0))
        data += item(member, value, 6)
    for family in range(2):
        node, valid = image["roots"].get(family, (0, 0))
        data += le(node | (valid << 16), 3)
    return zlib.crc32(bytes(data))


def policer_crc():
    return zlib.crc32(bytes(8 * NUM_POLICERS))


def globals_crc(image):
    glob = image["globals"]
    data = (le(glob["router_mac"], 6) + le(glob["default_action"], 4) +
            le(glob["default_route"], 6) + le(glob["safe_action"], 4) + le(glob["safe_route"], 6) +
            le(glob.get("stream_method", 0), 4))
    return zlib.crc32(data)


# The stream tables keep their boot image here: no stream identity entry, and filter, gate,
# list and meter configuration all zero.
def stream_crcs():
    return [0, zlib.crc32(bytes(5 * NUM_FILTERS)),
            zlib.crc32(bytes(10 * NUM_GATES + 5 * NUM_GATES * GATE_LIST)),
            zlib.crc32(bytes(17 * NUM_METERS))]


def checksums(image):
    crcs = [acl_crc(image)]
    crcs += [hashed_crc(table, image["hashed"][table]) for table in sorted(HASHED)]
    crcs += [trie_crc(image), policer_crc(), globals_crc(image)]
    crcs += stream_crcs()
    return crcs


# COMMANDS


def info(value):
    # INFO registers hold the tunnel in [7:0] and the queue in [10:8]
    return ((value >> 3) & 0xFF) | ((value & 0x7) << 8)


def commands(image):
    lines = []

    def cmd(table, op, target, index, data):
        lines.append(f"cmd {table} {op} {target} {index} {data:080x}")

    for index, (value, mask, valid) in sorted(image["acl_rows"].items()):
        cmd(0, CMD_WRITE, 0, index, value | (mask << 128) | (valid << 256))
    for index, action in sorted(image["acl_actions"].items()):
        cmd(0, CMD_WRITE, 1, index, action)
    for table in sorted(HASHED):
        for key, result in image["hashed"][table].items():
            cmd(table, CMD_INSERT, 0, 0, key | (result << 128))
    # Both membership bits are given, so the image fits either shadow view
    both = 0b11
    for index, (bitmap, base, member) in sorted(image["nodes"].items()):
        cmd(6, CMD_WRITE, 0, index, bitmap | (base << 256) | ((both if member else 0) << 272))
    for index, (child_valid, child, result_valid, result, member) in sorted(
            image["entries"].items()):
        content = child_valid | (child << 1) | (result_valid << 17) | (result << 18)
        cmd(6, CMD_WRITE, 1, index, content | ((both if member else 0) << 34))
    for index, (value, member) in sorted(image["results"].items()):
        membership = (1 << 63) | (1 << 64) if member else 0
        cmd(6, CMD_WRITE, 2, index, value | membership)
    for family, (node, valid) in sorted(image["roots"].items()):
        cmd(6, CMD_WRITE, 3, family, node | (valid << 16))

    glob = image["globals"]
    writes = [
        ("default_action", glob["default_action"]),
        ("default_egress", glob["default_route"] >> 11),
        ("default_info", info(glob["default_route"])),
        ("safe_action", glob["safe_action"]),
        ("safe_egress", glob["safe_route"] >> 11),
        ("safe_info", info(glob["safe_route"])),
        ("mac_low", glob["router_mac"] & 0xFFFFFFFF),
        ("mac_high", glob["router_mac"] >> 32),
        ("stream_method", glob["stream_method"]),
    ]
    for name, value in writes:
        lines.append(f"glob {GLOBAL_ADDR[name]:04x} {value:08x}")
    return lines


def expect_lines(name, expected, loaded):
    mask = sum(1 << k for k in range(NUM_CRC) if expected[k] != loaded[k])
    lines = [f"exp {name} {k} {crc:08x}" for k, crc in enumerate(expected)]
    lines.append(f"mask {name} {mask:04x}")
    return lines


# SMOKE POLICY
# The image that the top-level smoke test loads into view 1 before its arm.

SMOKE_CAN_PORT = 4


def action(permit=0, log=0, mirror=0, queue=0, remark_en=0, remark_dscp=0, tunnel=0):
    return ((permit << 31) | (log << 30) | (mirror << 29) | (queue << 17) | (remark_en << 16) |
            (remark_dscp << 10) | (tunnel << 2))


def smoke_image():
    image = {"acl_rows": {}, "acl_actions": {}, "hashed": {t: {} for t in HASHED}, "nodes": {},
             "entries": {}, "results": {}, "roots": {}}
    mac_a, mac_b, mac_c = 0x02000000000A, 0x02000000000B, 0x02000000000C
    image["hashed"][1] = {mac_a: 5, mac_b: 6, mac_c: 7}
    image["hashed"][4] = {mac_b: route(4, 0, 1)}
    can_id = 0x123
    image["hashed"][5] = {(SMOKE_CAN_PORT << 30) | can_id:
                          route(1 << (SMOKE_CAN_PORT + 1), 3, 5)}

    # Rule 0: l2_src_label [119:112], kind [90:88], l4_dst [22:7], l4_valid [0]
    value = (5 << 112) | (1 << 88) | (53 << 7) | 1
    mask = (0xFF << 112) | (0x7 << 88) | (0xFFFF << 7) | 1
    image["acl_rows"][0] = (value, mask, 1)
    image["acl_actions"][0] = action(permit=1, queue=2, remark_en=1, remark_dscp=46)
    # Rule 1: CAN id [127:99], kind [90:88]
    value = (can_id << 99) | (4 << 88)
    mask = (((1 << 29) - 1) << 99) | (0x7 << 88)
    image["acl_rows"][1] = (value, mask, 1)
    image["acl_actions"][1] = action(permit=1, log=1, tunnel=7)

    image["nodes"][0] = ((1 << 0) | (1 << 10), 0, 1)
    image["entries"][0] = (0, 0, 0, 0, 1)
    image["entries"][1] = (0, 0, 1, 0, 1)
    image["results"][0] = (route(2, 9, 0), 1)
    image["roots"][0] = (0, 1)
    image["globals"] = {
        "router_mac": 0x020000000001,
        "default_action": action(permit=1, mirror=1),
        "default_route": route(8, 0, 4),
        "safe_action": 0,
        "safe_route": 0,
    }
    return image


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--out", type=Path, default=Path("dv/tests/cases/walk_small.txt"))
    parser.add_argument("--smoke-out", type=Path, default=Path("dv/tests/cases/walk_smoke.txt"))
    args = parser.parse_args()

    smoke = [f"exp smoke {k} {crc:08x}" for k, crc in enumerate(checksums(smoke_image()))]
    args.smoke_out.write_text("\n".join(["# top-level smoke policy, view 1"] + smoke + ["end"]) +
                              "\n")

    rng = random.Random(args.seed)
    loaded = make_image(rng)
    loaded_crcs = checksums(loaded)

    # The host expected A->3 and B->7, the shadow holds them swapped. An XOR of the entry
    # CRCs could not tell these images apart.
    swapped = dict(loaded, hashed=dict(loaded["hashed"]))
    swapped["hashed"][SWAP_TABLE] = dict(loaded["hashed"][SWAP_TABLE])
    swapped["hashed"][SWAP_TABLE][KEY_A] = 3
    swapped["hashed"][SWAP_TABLE][KEY_B] = 7
    swapped_crcs = checksums(swapped)
    key_bytes = nbytes(HASHED[SWAP_TABLE][0])

    def pair_xor(a_result, b_result):
        return (zlib.crc32(le(KEY_A, key_bytes) + bytes([a_result])) ^
                zlib.crc32(le(KEY_B, key_bytes) + bytes([b_result])))

    if pair_xor(7, 3) != pair_xor(3, 7):
        raise SystemExit("the swapped pair no longer shows the linear XOR")
    if swapped_crcs[SWAP_TABLE] == loaded_crcs[SWAP_TABLE]:
        raise SystemExit("the swapped image has the loaded checksum")

    # One ACL bit wrong in the expected image
    flipped = dict(loaded, acl_rows=dict(loaded["acl_rows"]))
    index = min(flipped["acl_rows"])
    value, mask, valid = flipped["acl_rows"][index]
    flipped["acl_rows"][index] = (value ^ (1 << 77), mask, valid)
    flipped_crcs = checksums(flipped)

    # One trie entry with a wrong result index: the lowest-index entry in the view, result
    # index bit 0 inverted, which the unit bench writes over the loaded one
    wrong = dict(loaded, entries=dict(loaded["entries"]))
    index = min(i for i, entry in wrong["entries"].items() if entry[4])
    child_valid, child, result_valid, result, member = wrong["entries"][index]
    wrong["entries"][index] = (child_valid, child, result_valid, result ^ 1, member)
    wrong_crcs = checksums(wrong)
    if [k for k in range(NUM_CRC) if wrong_crcs[k] != loaded_crcs[k]] != [6]:
        raise SystemExit("the wrong entry does not change the trie checksum alone")

    lines = [f"# seed {args.seed}, small build"]
    lines += commands(loaded)
    lines += expect_lines("match", loaded_crcs, loaded_crcs)
    lines += expect_lines("swapped", swapped_crcs, loaded_crcs)
    lines += expect_lines("aclbit", flipped_crcs, loaded_crcs)
    lines += expect_lines("entrybad", wrong_crcs, loaded_crcs)
    lines.append("end")
    args.out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
