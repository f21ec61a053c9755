import copy
from dataclasses import dataclass, field

import numpy as np

from dv.model.commands import map_write, node_write, slot_write
from dv.model.config import REDUCED
from dv.model.formats import EMPTY_NODE, EMPTY_SLOT, NUM_DIMS, NodeKind

from .forest import TreeImage, construct


class BuildError(Exception):
    pass


@dataclass
class BuildResult:
    commands: list
    placed: list
    unplaced: list
    dropped: list

    def report(self):
        return (f"{len(self.placed)} rules placed, {len(self.unplaced)} not placed, "
                f"{len(self.dropped)} left out with them (same flow), {len(self.commands)} commands")


@dataclass
class Update:
    commands: list = field(default_factory=list)
    location: tuple = None
    how: str = ""

    @property
    def ok(self):
        return self.location is not None or self.how == "delete"


class Builder:
    """Forest builder and update planner over one table configuration.

    Rules are Rule objects (dv.model.formats). Every command list it returns keeps the
    linear-search answer and the tree walk equal after each token.
    """

    def __init__(self, cfg=REDUCED, binth=None, max_depth=None, first_id=0):
        self.cfg = cfg
        self.binth = cfg.leaf_slots if binth is None else binth
        self.max_depth = cfg.levels + 1 if max_depth is None else max_depth
        if not 1 <= self.binth <= cfg.leaf_slots:
            raise BuildError(f"bin size {self.binth} outside 1..{cfg.leaf_slots}")
        if not 1 <= self.max_depth <= cfg.levels + 1:
            raise BuildError(f"depth {self.max_depth} outside 1..{cfg.levels + 1}")
        self.images = [TreeImage(cfg) for _ in range(cfg.trees)]
        self.live_mask = cfg.reset_live_mask
        self.spare = cfg.spare
        self.rules = []
        self.rule_id = {}
        self.location = {}
        self.lo = np.zeros((0, NUM_DIMS), dtype=np.int64)
        self.hi = np.zeros((0, NUM_DIMS), dtype=np.int64)
        self.next_id = first_id
        self.built = False

    # bookkeeping

    def _add(self, rules):
        ids = []
        fresh = []
        for rule in rules:
            if rule in self.rule_id:
                raise BuildError(f"rule already held: {rule}")
            self.rule_id[rule] = len(self.rules)
            ids.append(len(self.rules))
            self.rules.append(rule)
            fresh.append(rule.ranges())
        if fresh:
            ranges = np.array(fresh, dtype=np.int64)
            self.lo = np.vstack([self.lo, ranges[:, :, 0]])
            self.hi = np.vstack([self.hi, ranges[:, :, 1]])
        return ids

    def _stamp(self, command):
        command.cmd_id = self.next_id & 0xFFFF
        self.next_id += 1
        return command

    def _node(self, tree, level, row, node):
        return self._stamp(node_write(tree, level, row, node))

    def _slot(self, tree, row, slot, rule_id):
        data = EMPTY_SLOT if rule_id is None else self.rules[rule_id]
        return self._stamp(slot_write(tree, row, slot, data))

    def live_trees(self):
        return [tree for tree in range(self.cfg.trees) if self.live_mask >> tree & 1]

    def _commit(self, tree, subtree, skip=()):
        image = self.images[tree]
        image.nodes.update(subtree.nodes)
        for row, rule_ids in subtree.leaves.items():
            slots = [None] * self.cfg.leaf_slots
            for slot, rule in enumerate(int(r) for r in rule_ids):
                if rule in skip:
                    continue
                slots[slot] = rule
                self.location[rule] = (tree, row, slot)
            image.leaves[row] = slots

    # initial build

    def build(self, rules, drop_partial_flows=True):
        """Algorithm 1 over the live trees from reset, and the commands that write it.

        Rules the forest cannot hold are reported as unplaced; with drop_partial_flows every
        other entry of their flow is left out too, so that no flow is installed in part.
        """
        if self.built or self.rules:
            raise BuildError("build() starts from reset tables")
        self.built = True
        ids = np.array(self._add(rules), dtype=np.int64)
        remaining = ids
        subtrees = {}
        for tree in self.live_trees():
            if not len(remaining):
                break
            subtree = construct(self.images[tree], remaining, 0, 0, self.lo, self.hi, self.binth, self.max_depth)
            subtrees[tree] = subtree
            remaining = np.array(subtree.kicked, dtype=np.int64)

        unplaced = [int(rule) for rule in remaining]
        dropped = []
        if drop_partial_flows and unplaced:
            bad_flows = {self.rules[rule].flow for rule in unplaced}
            dropped = [rule for tree_sub in subtrees.values() for ids_ in tree_sub.leaves.values()
                       for rule in (int(r) for r in ids_) if self.rules[rule].flow in bad_flows]
        skip = set(dropped) | set(unplaced)

        commands = []
        for tree, subtree in subtrees.items():
            self._commit(tree, subtree, skip)
            for (level, row), node in subtree.nodes.items():
                if node != EMPTY_NODE:
                    commands.append(self._node(tree, level, row, node))
        for tree, subtree in subtrees.items():
            for row in subtree.leaves:
                for slot, rule in enumerate(self.images[tree].leaves[row]):
                    if rule is not None:
                        commands.append(self._slot(tree, row, slot, rule))

        for rule in unplaced + dropped:
            del self.rule_id[self.rules[rule]]
        placed = [(self.rules[rule], *self.location[rule]) for rule in sorted(self.location)]
        return BuildResult(commands, placed, [self.rules[r] for r in unplaced], [self.rules[r] for r in dropped])

    # updates without batches

    def insert(self, rule):
        """Commands that add one rule, each token leaving every answer correct."""
        rule_id = self._add([rule])[0]
        for tree in self.live_trees():
            update = self._insert_into(tree, rule_id)
            if update is not None:
                return update
        for tree in self.live_trees():
            update = self.rebuild(tree, extra=[rule_id])
            if update.ok:
                return update
        del self.rule_id[rule]
        return Update(how="unplaced")

    def _free_slot(self, tree, row):
        slots = self.images[tree].leaves.get(row, [None] * self.cfg.leaf_slots)
        used = [slot for slot, rule in enumerate(slots) if rule is not None]
        if len(used) >= self.binth:
            return None
        return slots.index(None)

    def _put(self, tree, row, slot, rule_id):
        image = self.images[tree]
        image.leaves.setdefault(row, [None] * self.cfg.leaf_slots)[slot] = rule_id
        self.location[rule_id] = (tree, row, slot)
        return self._slot(tree, row, slot, rule_id)

    def _insert_into(self, tree, rule_id):
        image = self.images[tree]
        lo, hi = self.lo[rule_id], self.hi[rule_id]
        level, row = 0, 0
        while True:
            node = image.node(level, row)
            if node.kind == NodeKind.EMPTY:
                leaf = image.alloc_leaf(1)
                if leaf is None:
                    return None
                image.nodes[(level, row)] = node = type(node)(NodeKind.LEAF, 0, 0, leaf)
                image.leaves[leaf] = [None] * self.cfg.leaf_slots
                commands = [self._node(tree, level, row, node), self._put(tree, leaf, 0, rule_id)]
                return Update(commands, (tree, leaf, 0), "new leaf row")
            if node.kind == NodeKind.LEAF:
                slot = self._free_slot(tree, node.child)
                if slot is not None:
                    return Update([self._put(tree, node.child, slot, rule_id)], self.location[rule_id], "free slot")
                return self._split_leaf(tree, level, row, node.child, rule_id)
            if hi[node.dim] <= node.threshold:
                side = 0
            elif lo[node.dim] > node.threshold:
                side = 1
            else:
                return None
            if node.kind == NodeKind.SPLIT_LEAF:
                leaf = node.child + side
                slot = self._free_slot(tree, leaf)
                if slot is not None:
                    return Update([self._put(tree, leaf, slot, rule_id)], self.location[rule_id], "free slot")
                return self._deepen_leaf(tree, level, row, node, side, rule_id)
            level, row = level + 1, node.child + side

    def _leaf_rules(self, tree, row):
        return [rule for rule in self.images[tree].leaves.get(row, []) if rule is not None]

    def _emit_subtree(self, tree, subtree, root, new_rule, old_rows):
        """Copies into new rows, lower nodes, one switching token, clean-up, then the new rule."""
        commands = []
        for row, rule_ids in subtree.leaves.items():
            for slot, rule in enumerate(int(r) for r in rule_ids):
                if rule != new_rule:
                    commands.append(self._slot(tree, row, slot, rule))
        lower = [(place, node) for place, node in subtree.nodes.items() if place != root[0]]
        for (level, row), node in sorted(lower, key=lambda item: -item[0][0]):
            commands.append(self._node(tree, level, row, node))
        commands.append(self._node(tree, root[0][0], root[0][1], root[1]))

        image = self.images[tree]
        for row in old_rows:
            for slot, rule in enumerate(image.leaves.get(row, [])):
                if rule is not None:
                    commands.append(self._slot(tree, row, slot, None))
            image.leaves.pop(row, None)
            image.leaf_used[row] = False
        self._commit(tree, subtree, skip={new_rule})
        image.nodes[root[0]] = root[1]
        for row, rule_ids in subtree.leaves.items():
            for slot, rule in enumerate(int(r) for r in rule_ids):
                if rule == new_rule:
                    commands.append(self._put(tree, row, slot, rule))
        return Update(commands, self.location[new_rule], "leaf split")

    def _split_leaf(self, tree, level, row, leaf, rule_id):
        image = self.images[tree]
        ids = np.array(sorted(self._leaf_rules(tree, leaf) + [rule_id]), dtype=np.int64)
        subtree = construct(image, ids, level, row, self.lo, self.hi, self.binth, self.max_depth)
        if subtree.kicked:
            image.release_subtree(subtree)
            return None
        root = ((level, row), subtree.nodes[(level, row)])
        return self._emit_subtree(tree, subtree, root, rule_id, [leaf])

    def _deepen_leaf(self, tree, level, row, node, side, rule_id):
        image = self.images[tree]
        if level >= self.cfg.levels:
            return None
        base = image.alloc_pair(level + 1)
        if base is None:
            return None
        leaf = node.child + side
        sibling = node.child + 1 - side
        ids = np.array(sorted(self._leaf_rules(tree, leaf) + [rule_id]), dtype=np.int64)
        subtree = construct(image, ids, level + 1, base + side, self.lo, self.hi, self.binth, self.max_depth)
        if subtree.kicked:
            image.release_subtree(subtree)
            image.level_used[level + 1][base:base + 2] = False
            return None
        subtree.new_level_rows.extend([(level + 1, base), (level + 1, base + 1)])
        subtree.nodes[(level + 1, base + 1 - side)] = type(node)(NodeKind.LEAF, 0, 0, sibling)
        root = ((level, row), type(node)(NodeKind.SPLIT_NODE, node.dim, node.threshold, base))
        return self._emit_subtree(tree, subtree, root, rule_id, [leaf])

    def delete(self, rule):
        """A delete is one rule-slot write with valid clear."""
        rule_id = self.rule_id.pop(rule, None)
        if rule_id is None or rule_id not in self.location:
            raise BuildError(f"rule not installed: {rule}")
        tree, row, slot = self.location.pop(rule_id)
        self.images[tree].leaves[row][slot] = None
        return Update([self._slot(tree, row, slot, None)], None, "delete")

    def rewrite(self, rule, moved):
        """One rule-slot write that gives a placed rule another flow index in its own slot.

        The builder keeps `moved` in place of `rule`, so that a later leaf split copies the new index.
        """
        rule_id = self.rule_id.get(rule)
        if rule_id is None or rule_id not in self.location:
            raise BuildError(f"rule not installed: {rule}")
        if moved.value != rule.value or moved.lengths != rule.lengths:
            raise BuildError(f"a rewrite changes only the flow index: {rule} to {moved}")
        if moved != rule and moved in self.rule_id:
            raise BuildError(f"rule already held: {moved}")
        del self.rule_id[rule]
        self.rules[rule_id] = moved
        self.rule_id[moved] = rule_id
        tree, row, slot = self.location[rule_id]
        return Update([self._slot(tree, row, slot, rule_id)], (tree, row, slot), "rewrite")

    def _snapshot(self):
        return copy.deepcopy((self.images, self.location, self.next_id))

    def _restore(self, snapshot):
        self.images, self.location, self.next_id = snapshot

    def rebuild(self, tree, extra=()):
        """Rebuild `tree` (plus `extra` rule ids) into the spare, then swap the live mask with one token.

        Rules the new tree kicks are inserted into the other live trees before the swap, where
        they briefly sit twice with one flow index.
        """
        snapshot = self._snapshot()
        spare = self.spare
        old = self.images[spare]
        ids = np.array(sorted(self.images[tree].rule_ids() + list(extra)), dtype=np.int64)
        fresh = TreeImage(self.cfg)
        subtree = construct(fresh, ids, 0, 0, self.lo, self.hi, self.binth, self.max_depth)

        commands = [self._slot(spare, row, slot, None) for row, slot in old.valid_slots()]
        stale_nodes = set(old.nodes) - set(subtree.nodes)
        commands += [self._node(spare, level, row, EMPTY_NODE) for level, row in sorted(stale_nodes)
                     if old.nodes[(level, row)] != EMPTY_NODE]
        for (level, row), node in sorted(subtree.nodes.items(), key=lambda item: -item[0][0]):
            commands.append(self._node(spare, level, row, node))
        self.images[spare] = fresh
        self._commit(spare, subtree)
        for row, slots in fresh.leaves.items():
            for slot, rule in enumerate(slots):
                if rule is not None:
                    commands.append(self._slot(spare, row, slot, rule))

        others = [other for other in self.live_trees() if other != tree]
        for rule in subtree.kicked:
            update = next((u for u in (self._insert_into(other, rule) for other in others) if u), None)
            if update is None:
                self._restore(snapshot)
                return Update(how="rebuild does not fit")
            commands += update.commands

        self.live_mask = (self.live_mask & ~(1 << tree)) | (1 << spare)
        commands.append(self._stamp(map_write(self.live_mask)))
        self.spare = tree
        location = self.location[extra[0]] if extra else (spare, None, None)
        return Update(commands, location, "rebuild")

    # inspection

    def describe(self, tree):
        image = self.images[tree]
        lines = []
        for (level, row), node in sorted(image.nodes.items()):
            if node.kind != NodeKind.EMPTY:
                lines.append(f"  L{level}[{row}] {node.kind.name} dim={node.dim} thr={node.threshold:#x} child={node.child}")
        for row in sorted(image.leaves):
            flows = [self.rules[rule].flow if rule is not None else "-" for rule in image.leaves[row]]
            lines.append(f"  leaf[{row}] {flows}")
        return "\n".join(lines)
