from dataclasses import dataclass
from typing import Optional

import numpy as np

from .commands import Opcode
from .formats import (
    EMPTY_NODE,
    EMPTY_SLOT,
    NUM_DIMS,
    Node,
    OverflowEntry,
    SlotData,
)
from .secded import NODE_CODE, OVF_CODE, RULE_CODE, EccState

OVF_DATA_MASK = (1 << OVF_CODE.k) - 1


@dataclass(frozen=True)
class Token:
    """One admitted update token, as both lanes apply it."""

    op: Opcode
    cmd_id: int = 0
    tree: int = 0
    level: int = 0
    row: int = 0
    slot: int = 0
    lane: int = 0
    codeword: int = 0
    node: Optional[Node] = None
    slot_data: Optional[SlotData] = None
    overflow: Optional[OverflowEntry] = None
    live_mask: Optional[int] = None
    flow: Optional[int] = None
    address: Optional[int] = None


@dataclass(frozen=True)
class BadEntry:
    """An overflow entry that fails the lookup check."""

    entry: int
    codeword: int
    correctable: bool


@dataclass(frozen=True)
class OverflowView:
    stored: tuple
    corrected: tuple
    failing: tuple
    # entries in error that the lookup check does not see until a scrub marks them
    hidden: tuple = ()


def token_of(command, second=None):
    """Token of a command that passed validation."""
    positions = command.injection()
    base = dict(op=Opcode(command.opcode), cmd_id=command.cmd_id, tree=command.tree, level=command.level,
                row=command.row, slot=command.slot)
    if command.opcode == Opcode.NODE_WR:
        node = command.node()
        return Token(**base, node=node, codeword=NODE_CODE.inject(NODE_CODE.encode(node.pack()), positions))
    if command.opcode == Opcode.SLOT_WR:
        data = command.slot_data()
        return Token(**base, slot_data=data, codeword=RULE_CODE.inject(RULE_CODE.encode(data.pack()), positions))
    if command.opcode == Opcode.OVF_WR:
        entry = OverflowEntry(command.valid, command.flow, command.value(), second.value(), command.profile)
        return Token(op=Opcode.OVF_WR, cmd_id=command.cmd_id, row=command.row, overflow=entry,
                     codeword=OVF_CODE.inject(OVF_CODE.encode(entry.pack()), positions))
    if command.opcode == Opcode.MAP_WR:
        return Token(op=Opcode.MAP_WR, cmd_id=command.cmd_id, live_mask=command.live_mask())
    if command.opcode == Opcode.FLUSH:
        return Token(op=Opcode.FLUSH, cmd_id=command.cmd_id, flow=command.flow)
    if command.opcode == Opcode.READ:
        address = int.from_bytes(command.payload[0:8], "little")
        return Token(**base, lane=command.lane, address=address)
    if command.opcode == Opcode.FENCE:
        return Token(op=Opcode.FENCE, cmd_id=command.cmd_id)
    raise ValueError(f"opcode {command.opcode:#x} issues no token")


class TableState:
    """One lane's table images after some number of tokens."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.nodes = [[[EMPTY_NODE] * cfg.rows(level) for level in range(cfg.levels + 1)] for _ in range(cfg.trees)]
        self.node_codewords = [[[0] * cfg.rows(level) for level in range(cfg.levels + 1)] for _ in range(cfg.trees)]
        count = cfg.trees * cfg.leaf_rows * cfg.leaf_slots
        self.slot_data = [EMPTY_SLOT] * count
        self.slot_codewords = [0] * count
        self.slot_bad = np.zeros(count, dtype=bool)
        self.valid = np.zeros(count, dtype=bool)
        self.flows = np.zeros(count, dtype=np.int64)
        self.values = np.zeros((count, NUM_DIMS), dtype=np.uint32)
        self.masks = np.zeros((count, NUM_DIMS), dtype=np.uint32)
        self.slot_tree = np.arange(count) // (cfg.leaf_rows * cfg.leaf_slots)
        self.live_mask = cfg.reset_live_mask
        self.overflow = [OverflowEntry()] * cfg.ovf_entries
        self.overflow_codewords = [0] * cfg.ovf_entries
        self.bad_nodes = set()
        self.version = 0
        self._force_cache = None
        self._overflow_cache = None

    def slot_index(self, tree, row, slot):
        return (tree * self.cfg.leaf_rows + row) * self.cfg.leaf_slots + slot

    def slot_location(self, index):
        per_tree = self.cfg.leaf_rows * self.cfg.leaf_slots
        return index // per_tree, (index % per_tree) // self.cfg.leaf_slots, index % self.cfg.leaf_slots

    def node_bad(self, tree, level, row):
        return (tree, level, row) in self.bad_nodes

    def _set_node(self, tree, level, row, node, codeword):
        old = (self.nodes[tree][level][row], self.node_codewords[tree][level][row])
        self.nodes[tree][level][row] = node
        self.node_codewords[tree][level][row] = codeword
        if NODE_CODE.is_clean(codeword):
            self.bad_nodes.discard((tree, level, row))
        else:
            self.bad_nodes.add((tree, level, row))
        return old

    def overflow_bad(self):
        return [bad.entry for bad in self.overflow_view().failing]

    # The lookup compares the entries as stored and checks only their overall parity, so an error of
    # even weight is hidden from keys until a scrub marks the entry. check="secded" is the full check.
    def overflow_view(self, check="secded"):
        key = (self.version, check)
        if self._overflow_cache is not None and self._overflow_cache[0] == key:
            return self._overflow_cache[1]
        stored, corrected, failing, hidden = [], [], [], []
        for index, codeword in enumerate(self.overflow_codewords):
            decoded = OVF_CODE.decode(codeword)
            entry = OverflowEntry.unpack(codeword & OVF_DATA_MASK)
            single = decoded.state == EccState.SINGLE
            stored.append(entry)
            corrected.append(OverflowEntry.unpack(decoded.data) if single else entry)
            if check == "parity":
                seen = codeword.bit_count() & 1
            else:
                seen = decoded.state != EccState.CLEAN
            if seen:
                failing.append(BadEntry(index, codeword, single))
            elif decoded.state != EccState.CLEAN:
                hidden.append(BadEntry(index, codeword, False))
        view = OverflowView(tuple(stored), tuple(corrected), tuple(failing), tuple(hidden))
        self._overflow_cache = (key, view)
        return view

    def is_live(self, tree):
        return bool(self.live_mask >> tree & 1)

    # token application

    def _set_slot(self, index, data, codeword):
        old = (self.slot_data[index], self.slot_codewords[index])
        self.slot_data[index] = data
        self.slot_codewords[index] = codeword
        self.slot_bad[index] = not RULE_CODE.is_clean(codeword)
        self.valid[index] = bool(data.valid)
        self.flows[index] = data.flow
        rule = data.rule()
        masks = rule.dim_masks()
        self.masks[index] = masks
        self.values[index] = [v & m for v, m in zip(rule.dim_values(), masks)]
        return old

    def apply(self, token):
        """Apply a token; returns the record that reverts it."""
        self.version += 1
        if token.op == Opcode.NODE_WR:
            old = self._set_node(token.tree, token.level, token.row, token.node, token.codeword)
            return ("node", token.tree, token.level, token.row, old)
        if token.op == Opcode.SLOT_WR:
            index = self.slot_index(token.tree, token.row, token.slot)
            return ("slot", index, self._set_slot(index, token.slot_data, token.codeword))
        if token.op == Opcode.OVF_WR:
            old = (self.overflow[token.row], self.overflow_codewords[token.row])
            self.overflow[token.row] = token.overflow
            self.overflow_codewords[token.row] = token.codeword
            return ("overflow", token.row, old)
        if token.op == Opcode.MAP_WR:
            old = self.live_mask
            self.live_mask = token.live_mask
            return ("map", old)
        return ("none",)

    def revert(self, record):
        self.version += 1
        kind = record[0]
        if kind == "node":
            _, tree, level, row, (node, codeword) = record
            self._set_node(tree, level, row, node, codeword)
        elif kind == "slot":
            _, index, (data, codeword) = record
            self._set_slot(index, data, codeword)
        elif kind == "overflow":
            _, row, (entry, codeword) = record
            self.overflow[row] = entry
            self.overflow_codewords[row] = codeword
        elif kind == "map":
            self.live_mask = record[1]

    # rules in force: valid slots of live trees

    def in_force(self):
        if self._force_cache is None or self._force_cache[0] != self.version:
            live = np.array([self.is_live(tree) for tree in range(self.cfg.trees)])
            index = np.nonzero(self.valid & live[self.slot_tree])[0]
            self._force_cache = (self.version, index, self.values[index], self.masks[index], self.flows[index])
        return self._force_cache[1:]
