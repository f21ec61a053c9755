from dataclasses import dataclass, field
from typing import Optional

import numpy as np

from .formats import NUM_DIMS, NodeKind


@dataclass
class TreeWalk:
    tree: int
    path: list = field(default_factory=list)
    leaf_row: Optional[int] = None
    ecc: bool = False
    error_at: Optional[tuple] = None
    flows: list = field(default_factory=list)
    slots: list = field(default_factory=list)
    illegal: bool = False


def walk_tree(state, tree, dims, root_checked=True):
    """Walk one tree for a key given as its dimension values, reading rows as the pipeline does."""
    cfg = state.cfg
    walk = TreeWalk(tree)
    level, row = 0, 0

    while True:
        walk.path.append((level, row))
        if (level or root_checked) and state.node_bad(tree, level, row) and not walk.ecc:
            walk.ecc = True
            walk.error_at = ("node", tree, level, row)
        node = state.nodes[tree][level][row]
        if node.kind == NodeKind.EMPTY:
            return walk
        if node.kind == NodeKind.LEAF:
            walk.leaf_row = node.child
            break
        if node.dim >= NUM_DIMS:
            walk.illegal = True
            return walk
        right = int(dims[node.dim]) > node.threshold
        if node.kind == NodeKind.SPLIT_LEAF:
            walk.leaf_row = node.child + right
            break
        if level == cfg.levels:
            walk.illegal = True
            return walk
        level, row = level + 1, node.child + right
        if row >= cfg.rows(level):
            walk.illegal = True
            return walk

    if walk.leaf_row >= cfg.leaf_rows:
        walk.illegal = True
        return walk

    first = state.slot_index(tree, walk.leaf_row, 0)
    span = slice(first, first + cfg.leaf_slots)
    bad = np.nonzero(state.slot_bad[span])[0]
    if len(bad) and not walk.ecc:
        walk.ecc = True
        walk.error_at = ("slot", tree, walk.leaf_row, int(bad[0]))
    key = np.asarray(dims, dtype=np.uint32)
    hit = state.valid[span] & ((key & state.masks[span]) == state.values[span]).all(axis=1)
    walk.slots = [int(s) for s in np.nonzero(hit)[0]]
    walk.flows = [int(state.flows[first + s]) for s in walk.slots]
    return walk
