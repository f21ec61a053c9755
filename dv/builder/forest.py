from collections import deque
from dataclasses import dataclass, field

import numpy as np

from dv.model.formats import EMPTY_NODE, Node, NodeKind

from .hypersplit import Split, choose_split


class TreeImage:
    """The builder's own record of one tree as written: nodes, leaf rows and which rows are taken."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.nodes = {}
        self.leaves = {}
        self.level_used = [np.zeros(cfg.rows(level), dtype=bool) for level in range(cfg.levels + 1)]
        self.level_used[0][0] = True
        self.leaf_used = np.zeros(cfg.leaf_rows, dtype=bool)

    def node(self, level, row):
        return self.nodes.get((level, row), EMPTY_NODE)

    def rule_ids(self):
        return [rule for slots in self.leaves.values() for rule in slots if rule is not None]

    def valid_slots(self):
        return [(row, slot) for row, slots in self.leaves.items() for slot, rule in enumerate(slots) if rule is not None]

    def alloc_pair(self, level):
        free = ~self.level_used[level]
        found = np.nonzero(free[:-1] & free[1:])[0]
        if not len(found):
            return None
        base = int(found[0])
        self.level_used[level][base:base + 2] = True
        return base

    def alloc_leaf(self, count):
        free = ~self.leaf_used
        run = free[: len(free) - count + 1].copy()
        for offset in range(1, count):
            run &= free[offset: len(free) - count + 1 + offset]
        found = np.nonzero(run)[0]
        if not len(found):
            return None
        base = int(found[0])
        self.leaf_used[base:base + count] = True
        return base

    def release_subtree(self, subtree):
        for level, row in subtree.new_level_rows:
            self.level_used[level][row] = False
        for row in subtree.new_leaf_rows:
            self.leaf_used[row] = False


@dataclass
class Leaf:
    keep: np.ndarray
    kicked: np.ndarray


@dataclass
class Subtree:
    nodes: dict = field(default_factory=dict)
    leaves: dict = field(default_factory=dict)
    kicked: list = field(default_factory=list)
    new_level_rows: list = field(default_factory=list)
    new_leaf_rows: list = field(default_factory=list)


def construct(image, ids, root_level, root_row, lo, hi, binth, max_depth):
    """ConstructMegaTree of MegaTurbo, section 3.3, Algorithm 1, placed into the free rows of `image`.

    The root goes to node row (root_level, root_row), which the caller owns. A node whose
    children would both be leaves becomes SPLIT_LEAF; otherwise SPLIT_NODE takes a row pair one
    level down. A node that finds no room for its children becomes a leaf and kicks its excess.
    Nothing is written to `image` except the row allocations, which release_subtree() undoes.
    """
    cfg = image.cfg
    subtree = Subtree()

    def analyze(rule_ids, depth):
        if len(rule_ids) <= binth:
            return Leaf(rule_ids, rule_ids[:0])
        if depth >= max_depth:
            return Leaf(rule_ids[:binth], rule_ids[binth:])
        split = choose_split(rule_ids, lo, hi)
        if split is None:
            return Leaf(rule_ids[:binth], rule_ids[binth:])
        return split

    def leaf_rows(count):
        base = image.alloc_leaf(count)
        if base is not None:
            subtree.new_leaf_rows.extend(range(base, base + count))
        return base

    queue = deque([(("node", root_level, root_row), np.asarray(ids, dtype=np.int64), None)])
    while queue:
        place, rule_ids, decision = queue.popleft()
        depth = place[1] + 1 if place[0] == "leafrow" else place[1]
        if decision is None:
            decision = analyze(rule_ids, depth)

        if place[0] == "leafrow":
            subtree.leaves[place[2]] = decision.keep
            subtree.kicked.extend(decision.kicked)
            continue

        level, row = place[1], place[2]
        if isinstance(decision, Split):
            left = analyze(decision.left, level + 1)
            right = analyze(decision.right, level + 1)
            if isinstance(left, Leaf) and isinstance(right, Leaf):
                base = leaf_rows(2)
                if base is not None:
                    subtree.nodes[(level, row)] = Node(NodeKind.SPLIT_LEAF, decision.dim, decision.threshold, base)
                    subtree.kicked.extend(decision.kicked)
                    queue.append((("leafrow", level, base), decision.left, left))
                    queue.append((("leafrow", level, base + 1), decision.right, right))
                    continue
            elif level < cfg.levels:
                base = image.alloc_pair(level + 1)
                if base is not None:
                    subtree.new_level_rows.extend([(level + 1, base), (level + 1, base + 1)])
                    subtree.nodes[(level, row)] = Node(NodeKind.SPLIT_NODE, decision.dim, decision.threshold, base)
                    subtree.kicked.extend(decision.kicked)
                    queue.append((("node", level + 1, base), decision.left, left))
                    queue.append((("node", level + 1, base + 1), decision.right, right))
                    continue
            decision = Leaf(rule_ids[:binth], rule_ids[binth:])

        subtree.kicked.extend(decision.kicked)
        if not len(decision.keep):
            subtree.nodes[(level, row)] = EMPTY_NODE
            continue
        base = leaf_rows(1)
        if base is None:
            subtree.nodes[(level, row)] = EMPTY_NODE
            subtree.kicked.extend(decision.keep)
            continue
        subtree.nodes[(level, row)] = Node(NodeKind.LEAF, 0, 0, base)
        subtree.leaves[base] = decision.keep

    subtree.kicked = sorted(int(rule) for rule in subtree.kicked)
    return subtree
