import random
from dataclasses import dataclass

from dv.model.formats import FIELD_WIDTHS, Key, OverflowEntry

from .megaflow import Megaflow, expansion_size
from .mixes import generate


def overflow_entry(megaflow, valid=1):
    """One ternary entry for a whole megaflow, whatever its mask."""
    return OverflowEntry.of_fields(megaflow.flow, megaflow.value, megaflow.mask, valid, megaflow.profile)


def rule_megaflow(rule):
    """A prefix rule seen as a megaflow of one entry."""
    mask = Key(*rule.field_masks()[:7])
    value = Key(*(v & m for v, m in zip(rule.value, mask)))
    return Megaflow(rule.flow, value, mask, (rule,), rule.profile)


def megaflows_overlap(first, second):
    if first.profile != second.profile:
        return False
    return all((a ^ b) & m & n == 0 for a, b, m, n in zip(first.value[:7], second.value[:7], first.mask[:7],
                                                           second.mask[:7]))


def key_in_megaflow(megaflow, rng):
    fields = ((v & m) | (rng.getrandbits(w) & ~m) for v, m, w in zip(megaflow.value, megaflow.mask, FIELD_WIDTHS))
    return Key(*fields, profile=megaflow.profile)


def key_beside_megaflow(megaflow, rng):
    """A key that misses the megaflow in exactly one masked bit, when the mask has one."""
    key = list(key_in_megaflow(megaflow, rng))
    fields = [index for index, mask in enumerate(megaflow.mask) if mask]
    if fields:
        field = rng.choice(fields)
        bits = [bit for bit in range(FIELD_WIDTHS[field]) if megaflow.mask[field] >> bit & 1]
        key[field] ^= 1 << rng.choice(bits)
    return Key(*key)


@dataclass
class SplitSet:
    mix: str
    seed: int
    overflow: list
    trees: list
    left: list

    @property
    def tree_rules(self):
        return [rule for megaflow in self.trees for rule in megaflow.entries]

    @property
    def megaflows(self):
        return self.overflow + self.trees


def split_megaflows(megaflows, entries, rng, prefix_share=0.25, tree_expansion=8):
    """Overflow entries for the megaflows that expand most, and a share of small ones, trees for the rest.

    A megaflow whose expansion exceeds `tree_expansion` and finds no free entry is left out.
    """
    ranked = sorted(megaflows, key=lambda megaflow: -expansion_size(megaflow.mask))
    overflow, trees, left = [], [], []
    for megaflow in ranked:
        size = expansion_size(megaflow.mask)
        if len(overflow) < entries and (size > 1 or rng.random() < prefix_share):
            overflow.append(megaflow)
        elif size <= tree_expansion:
            trees.append(megaflow)
        else:
            left.append(megaflow)
    return overflow, trees, left


def generate_split(mix="fw", seed=1, target_rules=300, entries=16, max_flows=1024, max_expansion=32):
    """A vSwitch-like megaflow set with fixed seeds, split between the trees and the overflow table."""
    rule_set = generate(mix, seed, target_rules, max_flows=max_flows, max_expansion=max_expansion)
    rng = random.Random(f"split:{mix}:{seed}")
    overflow, trees, left = split_megaflows(rule_set.megaflows, entries, rng)
    return SplitSet(mix, seed, overflow, trees, left)
