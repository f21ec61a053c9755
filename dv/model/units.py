from dataclasses import dataclass

import numpy as np

from .commands import Command
from .config import REDUCED
from .formats import EMPTY_SLOT, NUM_DIMS, key_dims, rule_arrays
from .secded import RULE_CODE
from .tables import token_of
from .validate import BUILD_NOW, TOKEN_OPCODES, check_command


@dataclass(frozen=True)
class LeafExpect:
    hits: int
    flows: tuple
    ecc: bool
    first_bad_slot: int


def expect_leaf(key, slots, codewords=None):
    """Leaf stage on one row: per-slot hit bits (slot 0 in bit 0), hit flows in slot order, and ECC.

    `slots` holds up to leaf_slots SlotData; `codewords` the stored codewords when they differ from
    a clean encoding (an injected error).
    """
    slots = list(slots)
    rules = [slot.rule() for slot in slots]
    values, masks = rule_arrays(rules) if rules else (np.zeros((0, NUM_DIMS), np.uint32),) * 2
    dims = np.array(key_dims(key), dtype=np.uint32)
    match = ((dims & masks) == values).all(axis=1) if rules else np.zeros(0, bool)
    hits = 0
    flows = []
    for index, (slot, matched) in enumerate(zip(slots, match)):
        if slot.valid and matched:
            hits |= 1 << index
            flows.append(slot.flow)
    bad = -1
    if codewords is not None:
        for index, codeword in enumerate(codewords):
            if not RULE_CODE.is_clean(codeword):
                bad = index
                break
    return LeafExpect(hits, tuple(flows), bad >= 0, bad)


def clean_codewords(slots):
    return [RULE_CODE.encode(slot.pack()) for slot in slots]


def empty_row(cfg=REDUCED):
    return [EMPTY_SLOT] * cfg.leaf_slots


@dataclass(frozen=True)
class ParseExpect:
    status: int
    token: object


def expect_parse(command, cfg=REDUCED, inject_en=False, build=BUILD_NOW, second=None, *, follows_ovf_wr=False,
                 bus_error=False):
    """Command parser on one command: completion status and the token it must push (or None)."""
    if not isinstance(command, Command):
        command = Command.from_bytes(bytes(command))
    if second is not None and not isinstance(second, Command):
        second = Command.from_bytes(bytes(second))
    status = check_command(command, cfg, inject_en, build, second, follows_ovf_wr=follows_ovf_wr,
                           bus_error=bus_error)
    token = None
    if status == 0 and command.opcode in TOKEN_OPCODES:
        token = token_of(command, second)
    return ParseExpect(int(status), token)

