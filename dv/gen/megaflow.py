import itertools
from dataclasses import dataclass

from dv.model.formats import FIELD_WIDTHS, Key, Lengths, Rule

# lookup stages of the policy classifier: metadata, then network fields, then transport ports
STAGES = ((0,), (1, 2, 5, 6), (3, 4))


def full_mask(width):
    return (1 << width) - 1


def is_prefix_mask(mask, width):
    inverted = ~mask & full_mask(width)
    return inverted & (inverted + 1) == 0


@dataclass(frozen=True)
class PolicyRule:
    priority: int
    values: tuple
    masks: tuple

    def matches(self, packet):
        return all((p ^ v) & m == 0 for p, v, m in zip(packet, self.values, self.masks))


class Policy:
    """A prioritized wildcard classifier, looked up the way a vSwitch slow path fills its megaflow cache.

    `stages` groups the containers in the order the lookup visits them.
    """

    def __init__(self, rules, stages=STAGES):
        default = PolicyRule(-1, (0,) * 7, (0,) * 7)
        self.rules = sorted(rules, key=lambda rule: -rule.priority) + [default]
        self.stages = stages

    def lookup(self, packet):
        """Matching rule and the per-field mask of every bit the lookup depended on.

        A rule that matches contributes its whole mask. A rule that fails contributes the
        fields of its stages up to the first mismatching field, and in that field only its
        mask bits down to the highest differing bit, as prefix tracking would. Any packet that
        agrees with this one on the returned bits takes the same path and gets the same mask,
        so the megaflows derived this way never overlap.
        """
        seen = [0] * 7
        for rule in self.rules:
            if rule.matches(packet):
                for field in range(7):
                    seen[field] |= rule.masks[field]
                return rule, tuple(seen)
            for stage in self.stages:
                mismatch = None
                for field in stage:
                    differ = (packet[field] ^ rule.values[field]) & rule.masks[field]
                    if differ:
                        mismatch = (field, differ)
                        break
                    seen[field] |= rule.masks[field]
                if mismatch:
                    field, differ = mismatch
                    top = differ.bit_length() - 1
                    seen[field] |= rule.masks[field] & (full_mask(FIELD_WIDTHS[field]) ^ full_mask(top))
                    break
        raise AssertionError("the default rule matches every packet")


@dataclass(frozen=True)
class Megaflow:
    flow: int
    value: Key
    mask: Key
    entries: tuple
    profile: int = 0

    def matches(self, key):
        if getattr(key, "profile", 0) != self.profile:
            return False
        return all((k ^ v) & m == 0 for k, v, m in zip(key[:7], self.value[:7], self.mask[:7]))


def expand_field(value, mask, width):
    """(value, prefix length) entries whose union is exactly {x : x & mask == value & mask}."""
    if mask == 0:
        return [(0, 0)]
    lowest = (mask & -mask).bit_length() - 1
    length = width - lowest
    holes = [bit for bit in range(lowest, width) if not mask >> bit & 1]
    base = value & mask
    entries = []
    for choice in itertools.product((0, 1), repeat=len(holes)):
        entry = base
        for bit, set_bit in zip(holes, choice):
            entry |= set_bit << bit
        entries.append((entry, length))
    return entries


def expansion_size(mask):
    size = 1
    for field_mask, width in zip(mask[:7], FIELD_WIDTHS):
        if field_mask:
            lowest = (field_mask & -field_mask).bit_length() - 1
            size <<= sum(1 for bit in range(lowest, width) if not field_mask >> bit & 1)
    return size


def expand(flow, value, mask, profile=0):
    """Prefix entries of one megaflow; all of them carry the megaflow's flow index and profile."""
    per_field = [expand_field(v, m, w) for v, m, w in zip(value, mask, FIELD_WIDTHS)]
    rules = []
    for combination in itertools.product(*per_field):
        rules.append(Rule(flow, Key(*(v for v, _ in combination)), Lengths(*(l for _, l in combination)), profile))
    return tuple(rules)
