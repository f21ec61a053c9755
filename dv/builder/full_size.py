import argparse
import random
import sys
import time
from collections import Counter
from dataclasses import dataclass

from dv.gen import generate, generate_profile, key_other_profile, random_key
from dv.gen.split import key_beside_megaflow, key_in_megaflow, overflow_entry
from dv.model import FULL, CmdStatus, Model, NodeKind, Opcode, ovf_write
from dv.model.formats import DIM_PROFILE, NUM_DIMS, PROFILE_ETH, PROFILE_TUNNEL, dim_value, pack_key

from .builder import Builder

MEGAFLOWS = 65_536
LIVE_TREES = 8
SAMPLE = 400


class Failure(Exception):
    pass


def l2_set(seed):
    return generate_profile("eth", seed, MEGAFLOWS, MEGAFLOWS, 1, ports=16, vlans=8, hosts=96, single_tagged=True,
                            ethertype_rules=True)


def tunnel_set(seed):
    return generate_profile("tunnel", seed, MEGAFLOWS, MEGAFLOWS, 1, local=4, remote_nets=8, vnis=16,
                            exact_source=True, exact_destination=True)


# The IP mixes give what their small policies hold, and the two profiles fill the set up.
def mixed_set(seed):
    sets = []
    first = 0
    for tag, (mix, target) in enumerate((("acl", 16_384), ("fw", 2_048), ("ipc", 8_192))):
        sets.append(generate(mix, seed, target, target, 8, first, context_tag=tag, patience=2_000))
        first += len(sets[-1].megaflows)
    left = MEGAFLOWS - first
    sets.append(generate_profile("eth", seed, left // 2, left // 2, 1, first, ports=16, vlans=8, hosts=96))
    first += len(sets[-1].megaflows)
    sets.append(generate_profile("tunnel", seed, MEGAFLOWS - first, MEGAFLOWS - first, 1, first, local=4,
                                 remote_nets=8, vnis=16, exact_source=True, exact_destination=True))
    return sets


class CommandWalk:
    """The forest as its node and slot writes leave it, walked without the model's tables."""

    def __init__(self, commands):
        self.nodes = {}
        self.slots = {}
        for command in commands:
            if command.opcode == Opcode.NODE_WR:
                self.nodes[(command.tree, command.level, command.row)] = command.node()
            elif command.opcode == Opcode.SLOT_WR:
                self.slots[(command.tree, command.row, command.slot)] = command.slot_data()

    def flows(self, key, trees):
        found = set()
        for tree in trees:
            level, row = 0, 0
            leaf = None
            while leaf is None:
                node = self.nodes.get((tree, level, row))
                if node is None or node.kind == NodeKind.EMPTY:
                    break
                if node.kind == NodeKind.LEAF:
                    leaf = node.child
                    break
                right = dim_value(key, node.dim) > node.threshold
                if node.kind == NodeKind.SPLIT_LEAF:
                    leaf = node.child + right
                else:
                    level, row = level + 1, node.child + right
            if leaf is None:
                continue
            for slot in range(FULL.leaf_slots):
                data = self.slots.get((tree, leaf, slot))
                if data is not None and data.valid and data.rule().matches(key):
                    found.add(data.flow)
        return found


@dataclass
class Figures:
    name: str
    megaflows: int
    entries: int
    tree_entries: int
    overflow: int
    trees: dict
    nodes: int
    profile_splits: int
    depth: int
    keys: int
    seconds: dict


def check_fit(builder, result):
    """Every placed entry in a live tree, every node inside the levels and every profile split legal."""
    cfg = builder.cfg
    deepest = 0
    profile_splits = 0
    for tree, image in enumerate(builder.images):
        for (level, row), node in image.nodes.items():
            if node.kind == NodeKind.EMPTY:
                continue
            if tree >= LIVE_TREES or level > cfg.levels or row >= cfg.rows(level):
                raise Failure(f"node at tree {tree} level {level} row {row} outside the live forest")
            deepest = max(deepest, level)
            if node.kind in (NodeKind.SPLIT_NODE, NodeKind.SPLIT_LEAF):
                if node.dim >= NUM_DIMS:
                    raise Failure(f"node at tree {tree} level {level} row {row} splits on dim {node.dim}")
                if node.dim == DIM_PROFILE:
                    profile_splits += 1
                    if node.threshold > 3:
                        raise Failure(f"profile split with threshold {node.threshold}")
    for rule, tree, row, slot in result.placed:
        if tree >= LIVE_TREES or row >= cfg.leaf_rows or slot >= cfg.leaf_slots:
            raise Failure(f"flow {rule.flow} placed at tree {tree} row {row} slot {slot}")
    return deepest, profile_splits


def run_set(name, sets, seed, log, generated=0.0):
    seconds = {"generate": generated}
    sets = sets if isinstance(sets, list) else [sets]
    megaflows = [megaflow for rule_set in sets for megaflow in rule_set.megaflows]
    entries = [rule for megaflow in megaflows for rule in megaflow.entries]
    log(f"{name}: {len(megaflows)} megaflows, {len(entries)} entries "
        f"({', '.join(f'{s.mix} {len(s.megaflows)}' for s in sets)})")
    if len({megaflow.flow for megaflow in megaflows}) != len(megaflows):
        raise Failure(f"{name}: flow indices repeat")

    start = time.time()
    builder = Builder(FULL)
    result = builder.build(entries, drop_partial_flows=False)
    seconds["build"] = time.time() - start
    deepest, profile_splits = check_fit(builder, result)
    if len({megaflow.profile for megaflow in megaflows}) > 1 and not profile_splits:
        raise Failure(f"{name}: the trees hold several profiles but no node splits on the profile")

    # whole megaflows left over go to the overflow table
    unplaced_flows = {rule.flow for rule in result.unplaced}
    overflow = [megaflow for megaflow in megaflows if megaflow.flow in unplaced_flows]
    if len(overflow) > FULL.ovf_entries:
        raise Failure(f"{name}: {len(overflow)} megaflows left for {FULL.ovf_entries} overflow entries")
    commands = list(result.commands)
    # a megaflow with some entries in the trees gives one flow index twice, which is a hit
    for index, megaflow in enumerate(overflow):
        commands += ovf_write(index, overflow_entry(megaflow), cmd_id=index)

    start = time.time()
    model = Model(FULL)
    statuses = Counter(completion.status for completion in model.submit_all(commands))
    if set(statuses) != {CmdStatus.OK}:
        raise Failure(f"{name}: commands rejected: {dict(statuses)}")
    stamp = model.token_count
    model.state_at(stamp)
    seconds["feed"] = time.time() - start

    start = time.time()
    rng = random.Random(f"full:{name}:{seed}")
    walk = CommandWalk(commands)
    live = list(range(LIVE_TREES))
    ovf = [overflow_entry(megaflow) for megaflow in overflow]
    profiles = sorted({megaflow.profile for megaflow in megaflows})
    keys, wants = [], []
    for profile in profiles:
        own = [megaflow for megaflow in megaflows if megaflow.profile == profile]
        for megaflow in rng.sample(own, min(SAMPLE, len(own))):
            keys.append(key_in_megaflow(megaflow, rng))
            wants.append(megaflow.flow)
        for megaflow in rng.sample(own, min(SAMPLE // 4, len(own))):
            keys.append(key_beside_megaflow(megaflow, rng))
            wants.append(None)
            keys.append(key_other_profile(megaflow.entries[0], rng))
            wants.append(None)
        for _ in range(SAMPLE // 4):
            keys.append(random_key(rng, profile))
            wants.append(None)
    for megaflow in overflow:
        keys.append(key_in_megaflow(megaflow, rng))
        wants.append(megaflow.flow)

    answers = model.expect_many(keys, [stamp] * len(keys))
    hits = Counter()
    for key, want, answer in zip(keys, wants, answers):
        packed = pack_key(key)
        walked = walk.flows(key, live) | {entry.flow for entry in ovf if entry.hits(packed, key.profile)}
        verdict = (1, 0, next(iter(walked))) if len(walked) == 1 else ((0, 0, 0) if not walked else (2, 2, 0))
        if answer.verdict() != verdict:
            raise Failure(f"{name}: model answers {answer} but the tables walk to {sorted(walked)} for {key}")
        if not answer.agree:
            raise Failure(f"{name}: model walk disagrees with its linear search for {key}: {answer}")
        if want is not None and verdict != (1, 0, want):
            raise Failure(f"{name}: key inside flow {want} answered {answer}")
        if key.profile in profiles:
            hits[key.profile] += answer.status == 1
    seconds["keys"] = time.time() - start

    trees = dict(sorted(Counter(tree for _, tree, _, _ in result.placed).items()))
    nodes = sum(1 for command in result.commands if command.opcode == Opcode.NODE_WR)
    figures = Figures(name, len(megaflows), len(entries), len(result.placed), len(overflow), trees, nodes,
                      profile_splits, deepest, len(keys), seconds)
    log(f"{name}: {figures.tree_entries} entries in the trees {trees}, {figures.overflow} in the overflow table, "
        f"{nodes} nodes, deepest level {deepest}, {profile_splits} profile splits")
    log(f"{name}: {len(keys)} keys agree, hits per profile {dict(sorted(hits.items()))}; "
        + ", ".join(f"{step} {value:.1f} s" for step, value in seconds.items()))
    return figures


def check_l2(rule_set):
    """Single-tagged, VID and both MACs exact, priority open, one entry each."""
    for megaflow in rule_set.megaflows:
        entry, = megaflow.entries
        lengths = entry.lengths
        if megaflow.profile != PROFILE_ETH or not megaflow.value.dst_port >> 15 or megaflow.mask.proto:
            raise Failure(f"L2 megaflow {megaflow.flow} is not single-tagged Ethernet")
        if (lengths.src_addr, lengths.dst_addr, lengths.dst_port) != (48, 48, 13):
            raise Failure(f"L2 megaflow {megaflow.flow} has lengths {lengths}")


def check_tunnel(rule_set):
    for megaflow in rule_set.megaflows:
        entry, = megaflow.entries
        lengths = entry.lengths
        if megaflow.profile != PROFILE_TUNNEL or (lengths.src_port, lengths.proto, lengths.dst_addr) != (16, 8, 128):
            raise Failure(f"tunnel megaflow {megaflow.flow} has lengths {lengths}")


SETS = {
    "l2": (l2_set, check_l2),
    "tunnel": (tunnel_set, check_tunnel),
    "mixed": (mixed_set, None),
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="full-size forest builds of Ethernet, tunnel and mixed sets")
    parser.add_argument("sets", nargs="*", help=f"some of {', '.join(SETS)}; all when none is given")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    unknown = set(args.sets) - set(SETS)
    if unknown:
        parser.error(f"unknown sets {', '.join(sorted(unknown))}")
    args.sets = args.sets or list(SETS)
    failed = 0
    begin = time.time()
    for name in args.sets:
        make, check = SETS[name]
        start = time.time()
        try:
            sets = make(args.seed)
            generated = time.time() - start
            if check is not None:
                check(sets)
            count = sum(len(rule_set.megaflows) for rule_set in (sets if isinstance(sets, list) else [sets]))
            if count != MEGAFLOWS:
                raise Failure(f"{name}: {count} megaflows generated, {MEGAFLOWS} wanted")
            run_set(name, sets, args.seed, print, generated)
        except Failure as error:
            failed += 1
            print(f"FAIL {error}")
            continue
        print(f"ok   {name} ({time.time() - start:.1f} s)")
    print(f"{len(args.sets) - failed} passed, {failed} failed, {time.time() - begin:.1f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
