"""Compile prefix sets into node, entry and result images of the stride-8 route trie."""

STRIDE = 8
SLOTS = 1 << STRIDE
LEVELS = {4: 4, 6: 8}
KEY_BITS = {4: 32, 6: 64}


class Pools:
    """Free indexes of the node, entry and result RAMs."""

    def __init__(self, nodes, entries, results, used=None):
        used = used or {"node": set(), "entry": set(), "result": set()}
        self.free = {
            "node": [i for i in range(nodes) if i not in used["node"]],
            "entry": [i for i in range(entries) if i not in used["entry"]],
            "result": [i for i in range(results) if i not in used["result"]],
        }

    def take(self, kind):
        if not self.free[kind]:
            raise RuntimeError(f"trie pool out of {kind} words")
        return self.free[kind].pop(0)

    def take_run(self, count):
        """Take count consecutive entry indexes."""
        free = self.free["entry"]
        for start in range(len(free) - count + 1):
            if free[start + count - 1] - free[start] == count - 1:
                run = free[start:start + count]
                del free[start:start + count]
                return run[0]
        raise RuntimeError("trie pool has no entry run of %d" % count)


class TreeNode:
    def __init__(self):
        self.children = {}
        self.results = [None] * SLOTS  # (length, prefix key) of the longest prefix at this level


def build_tree(prefixes, family):
    root = TreeNode()
    bits = KEY_BITS[family]
    for prefix in prefixes:
        prefix_family, value, length, _route = prefix
        if prefix_family != family:
            continue
        level = 0 if length == 0 else (length - 1) // STRIDE
        node = root
        for depth in range(level):
            byte = (value >> (bits - STRIDE * (depth + 1))) & (SLOTS - 1)
            node = node.children.setdefault(byte, TreeNode())
        byte = (value >> (bits - STRIDE * (level + 1))) & (SLOTS - 1)
        free_bits = STRIDE * (level + 1) - length
        first = (byte >> free_bits) << free_bits
        for slot in range(first, first + (1 << free_bits)):
            current = node.results[slot]
            if current is None or current[0] < length:
                node.results[slot] = (length, prefix)
    return root


class Image:
    """Words of one view: index -> content, plus the roots."""

    def __init__(self):
        self.nodes = {}      # index -> (bitmap, base)
        self.entries = {}    # index -> (child_valid, child, result_valid, result)
        self.results = {}    # index -> route
        self.roots = {}      # family -> node index
        self.result_of = {}  # prefix -> result index
        self.signature = {}  # node signature -> node index
        self.node_entries = {}  # node index -> (base, count)


def compile_view(prefixes, pools, old=None):
    """Compile a prefix set; identical subtrees and results of old are shared."""
    image = Image()
    old = old or Image()

    for prefix in prefixes:
        if prefix in old.result_of:
            index = old.result_of[prefix]
        else:
            index = pools.take("result")
        image.result_of[prefix] = index
        image.results[index] = prefix[3]

    def emit(tree):
        slots = []
        for slot in range(SLOTS):
            child = tree.children.get(slot)
            child_index = emit(child) if child is not None else None
            result = tree.results[slot]
            result_index = image.result_of[result[1]] if result is not None else None
            slots.append((child_index, result_index))
        signature = tuple(slots)
        if signature in image.signature:
            return image.signature[signature]
        runs = []
        bitmap = 0
        for slot in range(SLOTS):
            if slot == 0 or slots[slot] != slots[slot - 1]:
                bitmap |= 1 << slot
                runs.append(slots[slot])
        if signature in old.signature:
            index = old.signature[signature]
            base, _count = old.node_entries[index]
        else:
            index = pools.take("node")
            base = pools.take_run(len(runs))
        image.signature[signature] = index
        image.node_entries[index] = (base, len(runs))
        image.nodes[index] = (bitmap, base)
        for offset, (child_index, result_index) in enumerate(runs):
            image.entries[base + offset] = (
                int(child_index is not None), child_index or 0,
                int(result_index is not None), result_index or 0)
        return index

    for family in (4, 6):
        if any(p[0] == family for p in prefixes):
            image.roots[family] = emit(build_tree(prefixes, family))
    return image
