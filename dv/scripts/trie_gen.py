#!/usr/bin/env python3
"""Write the route trie test scripts into dv/tests/cases/trie_*.txt.

Every script line is one host command or lookup with its expected outcome.
Statuses come from a plain model of the two membership bits, and lookup
results from the linear search in trie_lpm, never from the compiler.
A write line gives both membership bits of the image. The shadow bit is
placed at the shadow view's position and the active position holds a random
bit, which the hardware must ignore.
"""

import ipaddress
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from trie_compile import KEY_BITS, Pools, compile_view, build_tree  # noqa: E402
from trie_lpm import longest_match  # noqa: E402

CASES = Path(__file__).resolve().parents[2] / "dv" / "tests" / "cases"
POOLS = {"small": (2048, 8192, 512), "large": (8192, 32768, 2048)}
ST_OK, ST_PROTECT, ST_UE, ST_BAD_INDEX = 0, 1, 4, 5
ZERO = {"node": (0, 0), "entry": (0, 0, 0, 0), "result": (0, 0, 0)}
TARGET = {"node": 0, "entry": 1, "result": 2}


class Script:
    """Emits script lines and keeps the expected state of every word."""

    def __init__(self, build, seed):
        self.build = build
        self.image_rng = random.Random(seed)  # active bits of write images
        self.depth = dict(zip(("node", "entry", "result"), POOLS[build]))
        self.words = {kind: {} for kind in self.depth}
        self.roots = {(family, view): (0, 0) for family in (4, 6) for view in (0, 1)}
        self.epoch = 0
        self.lines = []
        self.views = {0: [], 1: []}  # prefix list seen by each view

    @property
    def shadow(self):
        return 1 - self.epoch

    def image_bits(self, shadow_bit):
        bits = [0, 0]
        bits[self.shadow] = shadow_bit
        bits[self.epoch] = self.image_rng.getrandbits(1)
        return bits

    def word(self, kind, index):
        return self.words[kind].get(index, [ZERO[kind], 0, 0])

    def emit(self, *fields):
        self.lines.append(" ".join(str(f) for f in fields))

    def content_line(self, kind, index, content):
        if kind == "node":
            bitmap, base = content
            return ("node", index, "%064x" % bitmap, base)
        if kind == "entry":
            return ("entry", index) + tuple(content)
        return ("result", index) + ("%08x" % content[0], content[1], content[2])

    def pointers_ok(self, kind, content):
        if kind == "node":
            return content[1] < self.depth["entry"]
        if kind == "entry":
            return content[1] < self.depth["node"] and content[3] < self.depth["result"]
        return True

    def write(self, kind, index, content, shadow_bit=1):
        image = self.image_bits(shadow_bit)
        if index >= self.depth[kind] or not self.pointers_ok(kind, content):
            status = ST_BAD_INDEX
        else:
            stored, *member = self.word(kind, index)
            if member[self.epoch] and stored != content:
                status = ST_PROTECT
            else:
                status = ST_OK
                member[self.shadow] = image[self.shadow]
                self.words[kind][index] = [content] + member
        self.emit(*self.content_line(kind, index, content), *image, status)
        return status

    def fill(self, index, count, content, shadow_bit=1):
        image = self.image_bits(shadow_bit)
        status = ST_OK
        if count and (index + count > self.depth["entry"] or not self.pointers_ok("entry", content)):
            status = ST_BAD_INDEX
        else:
            for i in range(index, index + count):
                stored, *member = self.word("entry", i)
                if member[self.epoch] and stored != content:
                    status = ST_PROTECT
            if status == ST_OK:
                for i in range(index, index + count):
                    member = self.word("entry", i)[1:]
                    member[self.shadow] = image[self.shadow]
                    self.words["entry"][i] = [content] + member
        self.emit("fill", index, count, *content, *image, status)

    def root(self, family, node, valid, index=None):
        index = (0 if family == 4 else 1) if index is None else index
        status = ST_OK if index < 2 and node < self.depth["node"] else ST_BAD_INDEX
        if status == ST_OK:
            self.roots[(4 if index == 0 else 6, self.shadow)] = (node, valid)
        self.emit("root", index, node, valid, status)

    def read(self, kind, index):
        if index >= self.depth[kind]:
            self.emit("read", TARGET[kind], index, ST_BAD_INDEX, 0)
            return
        content, m0, m1 = self.word(kind, index)
        if kind == "node":
            data = content[0] | content[1] << 256 | m0 << 272 | m1 << 273
        elif kind == "entry":
            data = (content[0] | content[1] << 1 | content[2] << 17 | content[3] << 18
                    | m0 << 34 | m1 << 35)
        else:
            data = content[0] << 11 | content[1] << 3 | content[2] | m0 << 63 | m1 << 64
        self.emit("read", TARGET[kind], index, ST_OK, "%x" % data)

    def read_root(self, family, view):
        node, valid = self.roots[(family, view)]
        self.emit("readroot", 0 if family == 4 else 1, view, node, valid)

    def sync(self):
        for kind in self.words:
            for word in self.words[kind].values():
                word[1 + self.shadow] = word[1 + self.epoch]
        for family in (4, 6):
            self.roots[(family, self.shadow)] = self.roots[(family, self.epoch)]
        self.views[self.shadow] = list(self.views[self.epoch])
        self.emit("sync")

    def flip(self):
        self.epoch = self.shadow
        self.emit("flip")

    def lookup(self, which, family, address, fault=False):
        view = self.epoch if which == "a" else self.shadow
        route = longest_match(self.views[view], family, address)
        if fault:
            self.emit("lookup", which, family, "%032x" % address, 0, 1, 0, 0, 0)
        elif route is None:
            self.emit("lookup", which, family, "%032x" % address, 0, 0, 0, 0, 0)
        else:
            self.emit("lookup", which, family, "%032x" % address, 1, 0,
                      "%08x" % route[0], route[1], route[2])

    def write_text(self, name, note):
        path = CASES / f"trie_{name}.txt"
        header = [f"# generated by dv/scripts/trie_gen.py: {note}", f"build {self.build}"]
        path.write_text("\n".join(header + self.lines + ["end"]) + "\n")


# PREFIX SETS

def route_maker(rng):
    used = set()

    def make():
        while True:
            egress = rng.getrandbits(32)
            if egress and egress not in used:
                used.add(egress)
                return (egress, rng.getrandbits(8), rng.getrandbits(3))
    return make


def normalize(family, value, length):
    bits = KEY_BITS[family]
    mask = ((1 << length) - 1) << (bits - length) if length else 0
    return value & mask


def random_set(rng, routes, count4, count6):
    prefixes = {}
    for family, count, max_length in ((4, count4, 32), (6, count6, 64)):
        made = []
        while len(made) < count:
            if made and rng.random() < 0.5:
                parent = rng.choice(made)
                length = rng.randint(parent[1], max_length)
                value = parent[0] | rng.getrandbits(KEY_BITS[family]) & ((1 << (KEY_BITS[family] - parent[1])) - 1)
            else:
                length = rng.choice([0] + list(range(1, max_length + 1))) if rng.random() < 0.1 \
                    else rng.randint(max(1, max_length // 4), max_length)
                value = rng.getrandbits(KEY_BITS[family])
            value = normalize(family, value, length)
            if (family, value, length) not in prefixes:
                prefixes[(family, value, length)] = routes()
                made.append((value, length))
    return [(f, v, l, r) for (f, v, l), r in prefixes.items()]


def spread_set(rng, routes, count4, count6):
    """Every prefix on its own path, so the node count is the largest possible."""
    prefixes = []
    seconds = {}
    for index in range(count4):
        first = index % 256
        second = seconds.setdefault(first, rng.sample(range(256), 2))[index // 256]
        value = first << 24 | second << 16 | rng.getrandbits(16)
        length = rng.randint(25, 32)
        prefixes.append((4, normalize(4, value, length), length, routes()))
    for index in range(count6):
        value = index << 56 | rng.getrandbits(56)
        length = rng.randint(57, 64)
        prefixes.append((6, normalize(6, value, length), length, routes()))
    return prefixes


def vehicle_set(routes):
    v4 = ["0.0.0.0/0", "10.0.0.0/8", "10.1.0.0/16", "10.1.2.0/24", "10.1.3.0/24",
          "10.1.3.64/26", "10.2.0.0/16", "10.2.5.0/24", "10.2.5.17/32", "10.3.0.0/16",
          "172.16.0.0/12", "172.16.10.0/24", "192.168.0.0/16", "192.168.1.0/24",
          "192.168.1.128/25", "192.168.2.0/24", "169.254.0.0/16", "224.0.0.0/4",
          "239.255.255.250/32", "100.64.0.0/10"]
    v6 = ["::/0", "fd00::/8", "fd00:0:0:1::/64", "fd00:1::/32", "fd00:1:2::/48",
          "fd00:1:2:300::/56", "fd00:1:2:3::/64", "fd00:1:2:4::/64",
          "2001:db8::/32", "2001:db8:100::/48", "2001:db8:100:ff00::/56",
          "2001:db8:100:ff10::/64", "fe80::/10", "ff00::/8", "ff02::/16"]
    prefixes = []
    for text in v4:
        net = ipaddress.ip_network(text)
        prefixes.append((4, int(net.network_address), net.prefixlen, routes()))
    for text in v6:
        net = ipaddress.ip_network(text)
        prefixes.append((6, int(net.network_address) >> 64, net.prefixlen, routes()))
    return prefixes


# ADDRESSES

def probe_addresses(rng, prefixes, extra):
    probes = []
    for family, value, length, _route in prefixes:
        bits = KEY_BITS[family]
        host = rng.getrandbits(bits - length) if length < bits else 0
        key = value | host
        probes.append((family, key if family == 4 else key << 64 | rng.getrandbits(64)))
    for _ in range(extra):
        family = rng.choice((4, 6))
        probes.append((family, rng.getrandbits(32) if family == 4 else rng.getrandbits(128)))
    rng.shuffle(probes)
    return probes


# SCRIPT STEPS

def used_words(script, view):
    return {kind: {i for i, w in script.words[kind].items() if w[1 + view]} for kind in script.words}


def load_view(script, image, probes=(), every=24):
    """Write a compiled image into the shadow view, roots last."""
    count = 0
    items = ([("result", i, (r[0], r[1], r[2])) for i, r in sorted(image.results.items())]
             + [("entry", i, e) for i, e in sorted(image.entries.items())]
             + [("node", i, n) for i, n in sorted(image.nodes.items())])
    probes = list(probes)
    for kind, index, content in items:
        stored = script.word(kind, index)
        if stored[0] == content and stored[1 + script.shadow]:
            continue
        assert script.write(kind, index, content) == ST_OK, (kind, index)
        count += 1
        if probes and count % every == 0:
            family, address = probes.pop()
            script.lookup("a", family, address)
    for family in (4, 6):
        if family in image.roots:
            script.root(family, image.roots[family], 1)
        else:
            script.root(family, 0, 0)


def clear_unused(script, image):
    """Take every word that the new image does not use out of the shadow view."""
    keep = {"node": set(image.nodes), "entry": set(image.entries), "result": set(image.results)}
    for kind in ("node", "entry", "result"):
        for index, (content, *member) in sorted(script.words[kind].items()):
            if member[script.shadow] and index not in keep[kind]:
                assert script.write(kind, index, content, 0) == ST_OK


def check_view(script, rng, which, prefixes, extra):
    for family, address in probe_addresses(rng, prefixes, extra):
        script.lookup(which, family, address)


def result_tuple(image):
    return {i: (r[0], r[1], r[2]) for i, r in image.results.items()}


def fresh_pools(script, view_in_use):
    used = used_words(script, view_in_use)
    return Pools(*POOLS[script.build], used=used)


# CASES

def case_random(build, seed):
    rng = random.Random(seed)
    routes = route_maker(rng)
    script = Script(build, seed)

    # Empty roots miss without a fault
    for family in (4, 6):
        script.lookup("a", family, rng.getrandbits(128))

    prefixes = random_set(rng, routes, 40, 24)
    image = compile_view(prefixes, fresh_pools(script, script.epoch))
    script.views[script.shadow] = prefixes
    load_view(script, image)
    check_view(script, rng, "s", prefixes, 16)
    script.flip()
    check_view(script, rng, "a", prefixes, 32)

    # Copy-on-write rounds
    for _round in range(3):
        script.sync()
        changed = list(prefixes)
        for _ in range(rng.randint(1, 6)):
            changed.remove(rng.choice(changed))
        changed += random_set(rng, routes, rng.randint(1, 5), rng.randint(1, 4))
        changed = list({(p[0], p[1], p[2]): p for p in changed}.values())
        new_image = compile_view(changed, fresh_pools(script, script.epoch), old=image)
        script.views[script.shadow] = changed
        load_view(script, new_image, probe_addresses(rng, prefixes, 4))
        clear_unused(script, new_image)
        check_view(script, rng, "a", prefixes, 4)
        check_view(script, rng, "s", changed, 8)
        script.flip()
        check_view(script, rng, "a", changed, 16)
        prefixes, image = changed, new_image

    protection_steps(script, rng, image)
    fault_steps(script, rng, prefixes, image)
    script.write_text("random", f"random sets and copy-on-write updates, {build} build, seed {seed}")


def protection_steps(script, rng, image):
    node = rng.choice(sorted(image.nodes))
    bitmap, base = image.nodes[node]
    script.write("node", node, (bitmap ^ (1 << rng.randint(1, 255)), base))
    script.read("node", node)
    script.write("node", node, (bitmap, base), 0)
    script.read("node", node)
    script.write("node", node, (bitmap, base), 1)
    entry = rng.choice(sorted(image.entries))
    child_valid, child, result_valid, result = image.entries[entry]
    script.write("entry", entry, (child_valid, child ^ 1, result_valid, result))
    script.read("entry", entry)
    index = rng.choice(sorted(image.results))
    route = image.results[index]
    script.write("result", index, ((route[0] ^ 0x10) & 0xFFFFFFFF, route[1], route[2]))
    script.read("result", index)

    # Fills, one across the active view and one over free words
    script.fill(entry - 1 if entry else entry, 3, (0, 0, 0, 0))
    script.read("entry", entry)
    free = [i for i in range(script.depth["entry"] - 64, script.depth["entry"])
            if not any(script.word("entry", i)[1:])]
    script.fill(free[0], 4, (1, 5, 1, 3))
    script.read("entry", free[0] + 3)
    script.fill(free[0], 4, (0, 0, 0, 0), 0)
    script.fill(free[0], 0, (0, 0, 0, 0))

    # Indexes beyond the pools
    script.write("node", script.depth["node"], (1, 0))
    script.write("node", 3, (1, script.depth["entry"]))
    script.write("entry", 3, (1, script.depth["node"], 0, 0))
    script.write("result", script.depth["result"] + 7, (1, 2, 3))
    script.read("entry", script.depth["entry"])
    script.root(4, 0, 1, index=2)
    script.root(4, script.depth["node"], 1)
    for family in (4, 6):
        for view in (0, 1):
            script.read_root(family, view)


def fault_steps(script, rng, prefixes, image):
    """A shadow root whose child is outside the shadow view gives faults, never a route."""
    script.sync()
    tree = build_tree(prefixes, 4)
    first = rng.choice(sorted(tree.children))
    root = image.roots[4]
    bitmap, base = image.nodes[root]
    slot_entry = base + bin(bitmap & ((2 << first) - 1)).count("1") - 1
    child = image.entries[slot_entry][1]
    child_content = image.nodes[child]
    script.write("node", child, child_content, 0)
    addresses = [first << 24 | rng.getrandbits(24) for _ in range(6)]
    for address in addresses:
        script.lookup("s", 4, address, fault=True)
        script.lookup("a", 4, address)
    script.write("node", child, child_content, 1)
    for address in addresses:
        script.lookup("s", 4, address)

    # Invalid shadow root is a plain miss
    script.root(6, image.roots.get(6, 0), 0)
    script.views[script.shadow] = [p for p in prefixes if p[0] == 4]
    script.lookup("s", 6, rng.getrandbits(128))
    script.lookup("a", 6, prefixes[-1][1] << 64 if prefixes[-1][0] == 6 else rng.getrandbits(128))


def case_capacity(build, seed, count4, count6):
    rng = random.Random(seed)
    routes = route_maker(rng)
    script = Script(build, seed)
    first = spread_set(rng, routes, count4, count6)
    image = compile_view(first, fresh_pools(script, script.epoch))
    script.views[script.shadow] = first
    load_view(script, image)
    script.flip()
    check_view(script, rng, "a", first, 16)

    # Second worst case beside the first, then swap views
    second = spread_set(rng, routes, count4, count6)
    other = compile_view(second, fresh_pools(script, script.epoch))
    script.views[script.shadow] = second
    load_view(script, other, probe_addresses(rng, first, 0), every=64)
    check_view(script, rng, "s", second[::4], 8)
    script.flip()
    check_view(script, rng, "a", second, 16)
    check_view(script, rng, "s", first, 16)
    nodes = len(image.nodes) + len(other.nodes)
    entries = len(image.entries) + len(other.entries)
    script.write_text(f"{build}_capacity",
                      f"two worst-case spreads of {count4} IPv4 and {count6} IPv6 prefixes, "
                      f"{nodes} nodes and {entries} entries in all, seed {seed}")


def case_vehicle(build, seed):
    rng = random.Random(seed)
    routes = route_maker(rng)
    script = Script(build, seed)
    prefixes = vehicle_set(routes)
    image = compile_view(prefixes, fresh_pools(script, script.epoch))
    script.views[script.shadow] = prefixes
    load_view(script, image)
    script.flip()
    probes = probe_addresses(rng, prefixes, 40)
    for text in ("10.1.3.65", "10.1.3.1", "10.1.9.9", "10.9.9.9", "11.0.0.1", "192.168.1.200",
                 "192.168.1.100", "239.255.255.250", "239.255.255.251"):
        probes.append((4, int(ipaddress.ip_address(text))))
    for text in ("fd00:1:2:3::1", "fd00:1:2:3ff::1", "fd00:1:2:4:ffff::", "fd00:1:3::1",
                 "2001:db8:100:ff10::5", "2001:db8:100:ff11::5", "2001:db8:101::1", "fe80::1",
                 "ff02::1", "2002::1"):
        probes.append((6, int(ipaddress.ip_address(text))))
    for family, address in probes:
        script.lookup("a", family, address)
    script.write_text("vehicle", f"vehicle routing set, {build} build, seed {seed}")


def main():
    CASES.mkdir(parents=True, exist_ok=True)
    case_random("small", 11)
    case_vehicle("small", 12)
    case_capacity("small", 13, 128, 64)
    case_capacity("large", 14, 512, 256)


if __name__ == "__main__":
    main()
