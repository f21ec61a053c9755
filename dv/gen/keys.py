import random

from dv.model.formats import DIMS, FIELD_WIDTHS, Key, prefix_mask


def random_key(rng, profile=0):
    return Key(*(rng.getrandbits(width) for width in FIELD_WIDTHS), profile=profile)


def key_in_rule(rule, rng):
    """A key that the rule matches, random below every prefix."""
    fields = []
    for value, length, width in zip(rule.value, rule.lengths, FIELD_WIDTHS):
        mask = prefix_mask(length, width)
        fields.append((value & mask) | (rng.getrandbits(width) & ~mask))
    return Key(*fields, profile=rule.profile)


def key_beside_rule(rule, rng):
    """A key that misses the rule in exactly one prefix bit, when the rule has one."""
    key = list(key_in_rule(rule, rng))
    fields = [index for index, length in enumerate(rule.lengths) if length]
    if fields:
        field = rng.choice(fields)
        bit = FIELD_WIDTHS[field] - 1 - rng.randrange(rule.lengths[field])
        key[field] ^= 1 << bit
    return Key(*key)


def key_at_corner(rule, rng):
    """A key inside the rule with every dimension at the low or high end of the rule's range."""
    fields = list(key_in_rule(rule, rng))
    for dim, (lo, hi) in enumerate(rule.ranges()):
        field, shift, width = DIMS[dim]
        value = rng.choice((lo, hi))
        fields[field] = (fields[field] & ~(((1 << width) - 1) << shift)) | (value << shift)
    return Key(*fields)


def key_outside_corner(rule, rng):
    """A key one past the low or high end of the rule in one dimension (a threshold neighbour)."""
    fields = list(key_at_corner(rule, rng))
    ranges = rule.ranges()
    dims = [dim for dim, (lo, hi) in enumerate(ranges) if lo > 0 or hi < (1 << DIMS[dim][2]) - 1]
    if dims:
        dim = rng.choice(dims)
        lo, hi = ranges[dim]
        field, shift, width = DIMS[dim]
        choices = ([lo - 1] if lo > 0 else []) + ([hi + 1] if hi < (1 << width) - 1 else [])
        value = rng.choice(choices)
        fields[field] = (fields[field] & ~(((1 << width) - 1) << shift)) | (value << shift)
    return Key(*fields)


def key_other_profile(rule, rng):
    """A key inside the rule's prefixes but of another profile, which the rule must miss."""
    return key_in_rule(rule, rng)._replace(profile=rng.choice([p for p in range(4) if p != rule.profile]))


def traffic(rules, count, seed=1, weights=(0.5, 0.15, 0.15, 0.1, 0.1), profiles=(0,)):
    """Keys aimed at `rules`: inside, at corners, one bit beside, one past a corner, and random.

    Random keys take a profile from `profiles`.
    """
    rng = random.Random(seed)
    makers = (key_in_rule, key_at_corner, key_beside_rule, key_outside_corner)
    keys = []
    for _ in range(count):
        choice = rng.choices(range(5), weights)[0]
        if choice == 4 or not rules:
            keys.append(random_key(rng, rng.choice(profiles)))
        else:
            keys.append(makers[choice](rng.choice(rules), rng))
    return keys
