import random
from pathlib import Path

from dv.builder import Builder
from dv.model.config import REDUCED
from dv.model.formats import Key, Lengths, Rule

CASE_FILE = Path(__file__).resolve().parents[1] / "tests" / "cases" / "megaturbo_table1.txt"

# field X is src_port[15:12], field Y is dst_port[15:12]
FIELD_BITS = 4
PORT_SHIFT = 12
BIN_SIZE = 2
DEPTH = 2


def parse_pattern(pattern):
    """A 4-bit ternary pattern such as '01**' as (value of the top bits of a port, prefix length)."""
    fixed = pattern.rstrip("*")
    if pattern == "*":
        fixed = ""
    elif len(pattern) != FIELD_BITS or "*" in fixed:
        raise ValueError(f"not a {FIELD_BITS}-bit prefix: {pattern}")
    length = len(fixed)
    value = int(fixed, 2) << (FIELD_BITS - length) if length else 0
    return value << PORT_SHIFT, length


def table1_rules(path=CASE_FILE):
    rules = []
    for line in Path(path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, field_x, field_y = line.split()
        src_port, src_len = parse_pattern(field_x)
        dst_port, dst_len = parse_pattern(field_y)
        rules.append(Rule(int(name[1:]), Key(src_port=src_port, dst_port=dst_port),
                          Lengths(src_port=src_len, dst_port=dst_len)))
    return rules


def table1_build(cfg=REDUCED, first_id=0):
    """The ten rules built with bin size 2 and depth 2; returns (builder, build result)."""
    builder = Builder(cfg, binth=BIN_SIZE, max_depth=DEPTH, first_id=first_id)
    return builder, builder.build(table1_rules())


def table1_keys(seed=1, repeat=1):
    """Every combination of fields X and Y, `repeat` times, with random values in all other bits.

    The second and third passes set the port bits below X and Y to all ones and all zeros, so
    that keys land exactly on the thresholds and just past them.
    """
    rng = random.Random(seed)
    low_mask = (1 << PORT_SHIFT) - 1
    keys = []
    for index in range(repeat):
        for x in range(1 << FIELD_BITS):
            for y in range(1 << FIELD_BITS):
                low = [None, low_mask, 0][index % 3]
                keys.append(Key(
                    ctx=rng.getrandbits(32),
                    src_addr=rng.getrandbits(128),
                    dst_addr=rng.getrandbits(128),
                    src_port=(x << PORT_SHIFT) | (rng.getrandbits(PORT_SHIFT) if low is None else low),
                    dst_port=(y << PORT_SHIFT) | (rng.getrandbits(PORT_SHIFT) if low is None else low),
                    proto=rng.getrandbits(8),
                    tclass=rng.getrandbits(8),
                ))
    return keys


def table1_vectors(model, stamp, seed=1, repeat=1, lane=0):
    """(key, Expect) pairs for the 256 combinations, answered by `model` at token stamp `stamp`."""
    keys = table1_keys(seed, repeat)
    return list(zip(keys, model.expect_many(keys, [stamp] * len(keys), lane)))
