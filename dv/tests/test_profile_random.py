import copy
import random

import pyuvm

from dv.builder import Builder
from dv.gen.keys import key_other_profile, random_key
from dv.gen.mixes import generate
from dv.gen.profiles import generate_profile
from dv.model import (DIM_PROFILE, OVF_CODE, PROFILE_ETH, PROFILE_IP, PROFILE_MAX, PROFILE_TUNNEL, RULE_CODE,
                      Key, NodeKind, OverflowEntry, Rule, fence, ovf_write, slot_write)
from dv.model.commands import Opcode
from dv.model.config import REDUCED
from dv.tb import EryTest
from dv.tb.coverage_points import result_kind
from dv.tb.stream import ReadyPattern
from dv.tb.traffic import NEAR_MAKERS, frame_length

PROFILES = range(PROFILE_MAX + 1)
PROFILE_COPY = 3
LANES = (0, 1)
KINDS = ("hit", "miss", "error", "conflict")
# each profile takes its own quarter of the flow indices
FLOW_SPAN = REDUCED.flows // len(PROFILES)
SPLIT_KINDS = (NodeKind.SPLIT_NODE, NodeKind.SPLIT_LEAF)
SET_TRIES = 20


def flow_range(profile):
    return range(profile * FLOW_SPAN + 1, (profile + 1) * FLOW_SPAN)


def with_profile(rules, profile, offset=0):
    return [Rule(rule.flow + offset, rule.value, rule.lengths, profile) for rule in rules]


def chain(commands):
    heads = [index for index, command in enumerate(commands) if command.opcode != Opcode.OVF_MASK]
    for index in heads[:-1]:
        commands[index].chain = 1
    return commands


def tokens_of(commands):
    return sum(1 for command in commands if command.opcode not in (Opcode.OVF_MASK, Opcode.NOP))


# Profile 3 holds copies of some IP rules with other flow indices, so that only the profile tells a copy
# from its original and the trees must split on it.
def mixed_rules(mix, seed, ip_rules, copies, rng):
    span = FLOW_SPAN - 2
    ip = generate(mix, seed, ip_rules, max_flows=span, first_flow=1).rules
    ethernet = generate_profile("eth", seed, ip_rules // 2, max_flows=span, first_flow=FLOW_SPAN + 1).rules
    tunnel = generate_profile("tunnel", seed, ip_rules // 2, max_flows=span, first_flow=2 * FLOW_SPAN + 1).rules
    copied = with_profile(rng.sample(ip, min(copies, len(ip))), PROFILE_COPY, PROFILE_COPY * FLOW_SPAN)
    return {PROFILE_IP: ip, PROFILE_ETH: ethernet, PROFILE_TUNNEL: tunnel, PROFILE_COPY: copied}


def entry_of(rule, flow=None):
    masks = rule.field_masks()[:len(Key._fields) - 1]
    value = Key(*(field & mask for field, mask in zip(rule.value, masks)))
    return OverflowEntry.of_fields(rule.flow if flow is None else flow, value, Key(*masks), profile=rule.profile)


# Overflow entries as prefix rules. An entry either holds a megaflow that no tree holds, or repeats a
# tree rule with its own flow index (a double hit) or with another one (a conflict).
class OverflowRules:
    def __init__(self, cfg):
        self.cfg = cfg
        self.held = {}

    def write(self, index, rule, flow=None, inject=None):
        self.held[index] = (rule, rule.flow if flow is None else flow)
        return ovf_write(index, entry_of(rule, flow), inject=inject)

    def clear(self, index):
        self.held.pop(index, None)
        return ovf_write(index, OverflowEntry())

    def rewrite(self, index, inject=None):
        rule, flow = self.held[index]
        return ovf_write(index, entry_of(rule, flow), inject=inject)

    @property
    def rules(self):
        return [rule for rule, _ in self.held.values()]


# Keys near the tree rules and the overflow entries, each in its rule's own profile or, for a share of
# them, with the same containers under another profile, and random keys of every profile.
class ProfileKeys:
    def __init__(self, rules, overflow, other_profile=0.2, random_share=0.08):
        self.rules = list(rules)
        self.overflow = overflow
        self.other_profile = other_profile
        self.random_share = random_share

    def __call__(self, rng):
        draw = rng.random()
        entries = self.overflow.rules
        if draw < self.random_share or not self.rules:
            return random_key(rng)._replace(profile=rng.choice(PROFILES)), frame_length(rng)
        rule = rng.choice(entries if entries and draw < 0.25 else self.rules)
        if rng.random() < self.other_profile:
            return key_other_profile(rule, rng), frame_length(rng)
        key = rng.choice(NEAR_MAKERS)(rule, rng)
        return key._replace(profile=rule.profile), frame_length(rng)


class ProfileRandomTest(EryTest):
    mix = "acl"
    ip_rules = 220
    copies = 40
    steps = 110
    weights = {"insert": 5, "delete": 2, "rewrite": 4, "batch": 3, "rebuild": 1, "overflow": 4, "plant": 1,
               "stall": 2, "fence": 1}
    budget = 200_000

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        rng = random.Random(env.seed * 31 + len(self.mix))
        env.ring.inject_en = True
        env.host.set_inject(True)
        await env.ring.configure()

        builder, result, spare_rules = self.build_forest(env, rng)
        await env.load(result.commands)
        installed = [entry[0] for entry in result.placed]
        placed = {profile: sum(rule.profile == profile for rule in installed) for profile in PROFILES}
        bench.check(all(placed[profile] > 10 for profile in PROFILES), f"rules placed by profile {placed}")

        overflow = OverflowRules(cfg)
        commands = []
        for index in range(cfg.ovf_entries // 2):
            held_back = [rule for rule in spare_rules if rule.profile == index % len(PROFILES)] or spare_rules
            rule = rng.choice(held_back)
            spare_rules.remove(rule)
            commands += overflow.write(index, rule)
        await env.load(commands)

        keys = ProfileKeys(installed, overflow)
        for lane, source in enumerate(env.sources):
            source.make_key = keys
            source.saturate = lane == 0
            source.rate = 0.7
            env.monitors[lane].pattern = ReadyPattern(env.seed * 2 + lane, probability=rng.choice((0.85, 0.95)))
        for board in env.scoreboards:
            board.kept = []

        tally = {kind: 0 for kind in self.weights}

        def fresh_flow(profile):
            return rng.choice(flow_range(profile))

        def refresh():
            keys.rules = [rule for rule in installed if rule in builder.rule_id]

        def insert():
            nonlocal builder
            if not spare_rules:
                return []
            rule = spare_rules.pop(rng.randrange(len(spare_rules)))
            saved = copy.deepcopy(builder)
            update = builder.insert(rule)
            if not update.ok:
                builder = saved
                return []
            installed.append(rule)
            return update.commands

        def rewrite():
            live = [rule for rule in installed if rule in builder.rule_id]
            old = rng.choice(live)
            moved = Rule(fresh_flow(old.profile), old.value, old.lengths, old.profile)
            if moved in builder.rule_id:
                return []
            installed[installed.index(old)] = moved
            return builder.rewrite(old, moved).commands

        # profiles in turn, so that each of them meets conflicts and double hits
        def overflow_write():
            index = rng.randrange(cfg.ovf_entries)
            draw = rng.random()
            profile = rng.choice(PROFILES)
            live = [rule for rule in installed if rule in builder.rule_id and rule.profile == profile]
            if draw < 0.15:
                return overflow.clear(index)
            if draw < 0.45 and live:
                rule = rng.choice(live)
                flow = rule.flow if rng.random() < 0.4 else fresh_flow(rule.profile)
                return overflow.write(index, rule, flow)
            held_back = [rule for rule in spare_rules if rule.profile == profile] or spare_rules
            if held_back:
                return overflow.write(index, rng.choice(held_back))
            return []

        def stall(lanes, length):
            for lane in lanes:
                env.monitors[lane].pattern.stall(bench.cycle + rng.randrange(8), length)

        for _ in range(self.steps):
            kind = rng.choices(list(self.weights), weights=list(self.weights.values()))[0]
            tally[kind] += 1
            if kind == "insert":
                commands = insert()
                if commands and tokens_of(commands) <= cfg.max_batch and rng.random() < 0.5:
                    chain(commands)
                env.submit(commands)
            elif kind == "delete":
                live = [rule for rule in installed if rule in builder.rule_id]
                if len(live) > 40:
                    rule = rng.choice(live)
                    env.submit(builder.delete(rule).commands)
                    installed.remove(rule)
                    spare_rules.append(rule)
            elif kind == "rewrite":
                env.submit(rewrite())
            elif kind == "batch":
                batch = []
                size = rng.randint(2, cfg.max_batch - 2)
                for _ in range(4 * size):
                    if tokens_of(batch) >= size:
                        break
                    batch += rewrite() if rng.random() < 0.6 else overflow_write()
                closing = [fence()] if rng.random() < 0.3 else []
                env.submit(chain(batch + closing))
            elif kind == "rebuild":
                saved = copy.deepcopy(builder)
                update = builder.rebuild(rng.choice(builder.live_trees()))
                if not update.ok:
                    builder = saved
                    continue
                commands = update.commands
                if rng.random() < 0.5:
                    chain(commands[-rng.randint(1, cfg.max_batch):])
                env.submit(commands)
            elif kind == "overflow":
                env.submit(overflow_write())
            elif kind == "plant":
                await self.plant(env, builder, overflow, rng)
            elif kind == "stall":
                stall(rng.choice(((0,), (1,), LANES)), rng.randint(10, 300))
            elif kind == "fence":
                if rng.random() < 0.5:
                    stall(LANES, rng.randint(20, 200))
                env.submit([fence()])
            refresh()
            if rng.random() < 0.1:
                for lane, source in enumerate(env.sources):
                    source.saturate = rng.random() < 0.5
                    source.rate = rng.choice((0.3, 0.7, 0.95))
            await bench.wait(rng.randrange(10, 80))
            await bench.wait_until(lambda: env.ring.outstanding <= 32, 20_000, "room in the command ring")

        await env.wait_commands(limit=40_000)
        await bench.wait(200)
        await env.drain()
        splits = self.profile_splits(builder)
        self.logger.info("mix %s, steps %s, %d tokens, %d profile splits in the forest", self.mix, tally,
                         env.host.tokens, splits)
        self.check_tally(env)
        await env.check_final_stamp()

    # One forest of every profile, a quarter of each held back for inserts. Rule sets are drawn until the
    # built forest splits on the profile, because the builder may place every copy apart from its original.
    def build_forest(self, env, rng):
        first_seed = env.seed % 1000 + 3
        for seed in range(first_seed, first_seed + SET_TRIES):
            sets = mixed_rules(self.mix, seed, self.ip_rules, self.copies, rng)
            rules = [rule for profile in PROFILES for rule in sets[profile]]
            rng.shuffle(rules)
            chosen = [rng.random() < 0.75 for _ in rules]
            builder = Builder(env.cfg)
            result = builder.build([rule for rule, take in zip(rules, chosen) if take])
            if self.profile_splits(builder):
                spare_rules = [rule for rule, take in zip(rules, chosen) if not take] + list(result.unplaced)
                self.logger.info("rule sets of seed %d, %d profile splits", seed, self.profile_splits(builder))
                return builder, result, spare_rules
        env.bench.fail(f"no forest of {SET_TRIES} rule sets split on the profile")

    @staticmethod
    def profile_splits(builder):
        return sum(1 for tree in builder.live_trees() for node in builder.images[tree].nodes.values()
                   if node.kind in SPLIT_KINDS and node.dim == DIM_PROFILE)

    # A double-bit error in an overflow entry gives every key of the lane an error, and one in a tree
    # rule's slot gives it to the keys that reach the row. Each is written clean again before the step
    # ends, so that no later update of the builder meets it.
    async def plant(self, env, builder, overflow, rng):
        if overflow.held and rng.random() < 0.5:
            index = rng.choice(sorted(overflow.held))
            env.submit(overflow.rewrite(index, inject=rng.sample(range(OVF_CODE.width), 2)))
            await env.bench.wait(rng.randrange(60, 200))
            env.submit(overflow.rewrite(index))
            return
        live = builder.live_trees()
        rule_id = rng.choice(sorted(rule for rule, place in builder.location.items() if place[0] in live))
        tree, row, slot = builder.location[rule_id]
        rule = builder.rules[rule_id]
        env.submit([slot_write(tree, row, slot, rule, inject=rng.sample(range(RULE_CODE.width), 2))])
        await env.bench.wait(rng.randrange(60, 200))
        env.submit([slot_write(tree, row, slot, rule)])

    # every profile must have met hits and misses in both lanes
    def check_tally(self, env):
        tally = {(lane, profile, kind): 0 for lane in LANES for profile in PROFILES for kind in KINDS}
        for lane, board in zip(LANES, env.scoreboards):
            for record, res in board.kept:
                tally[(lane, record.profile, result_kind(res.status, res.cause))] += 1
            board.kept = None
        for lane in LANES:
            counts = {profile: {kind: tally[(lane, profile, kind)] for kind in KINDS} for profile in PROFILES}
            self.logger.info("lane %d results by profile %s", lane, counts)
            for profile in PROFILES:
                env.bench.check(counts[profile]["hit"] > 20 and counts[profile]["miss"] > 20,
                                f"lane {lane} profile {profile}: results {counts[profile]}")


@pyuvm.test()
class ProfileMixAclTest(ProfileRandomTest):
    """An ACL mix with Ethernet-only and tunnel-outer megaflows and profile copies of IP megaflows in one
    forest, under inserts, deletes, rewrites, batches, rebuilds into the spare with a map swap, overflow
    writes and planted errors, with keys of every profile in both lanes and output stalls."""

    mix = "acl"


@pyuvm.test()
class ProfileMixRebuildTest(ProfileRandomTest):
    """The same with an IP-chain mix, fewer inserts and more rebuilds and batches."""

    mix = "ipc"
    steps = 80
    weights = {"insert": 3, "delete": 2, "rewrite": 3, "batch": 4, "rebuild": 2, "overflow": 3, "plant": 1,
               "stall": 2, "fence": 1}
