import random

import pyuvm

from dv.gen.keys import key_beside_rule, key_in_rule, random_key
from dv.model import CmdStatus, Key, Lengths, Node, NodeKind, OverflowEntry, Rule, SlotData
from dv.model import DIM_PROFILE, PROFILE_ETH, PROFILE_IP, PROFILE_TUNNEL
from dv.model import Opcode, map_write, node_write, nop, ovf_write, slot_write
from dv.model import regs as regmap
from dv.model.elog import LEVEL_LEAF, SOURCE_LOOKUP, SOURCE_SCRUB
from dv.model.formats import OVF_PROFILE_LSB, RULE_PROFILE_LSB, pack_key, unpack_key
from dv.model.readback import split_image
from dv.model.secded import OVF_CODE, RULE_CODE
from dv.model.validate import READ_LEVEL_LEAF, READ_LEVEL_OVERFLOW, check_command
from dv.tb.readback import ReadBuffers
from dv.tests.test_overflow import OverflowEccTest, chained, place_of
from dv.tests.test_protect import check_log, location, until_corrected
from dv.tests.test_top import verdict_name
from dv.tests.test_update import LANES, UpdateTest

PROFILES = (0, 1, 2, 3)
LEAF_ROOT = Node(NodeKind.LEAF, 0, 0, 0)
MISS = (0, 0, 0)
CONFLICT = (2, 2, 0)
FULL_MASK = (1 << 336) - 1
TAG_PRESENT = 1 << 15
VXLAN_PORT = 4789


def hit(flow):
    return (1, 0, flow)


def with_profile(key, profile):
    return key._replace(profile=profile)


def mac_container(mac):
    return mac << 80


def vlan_tag(vid, pcp=0):
    return TAG_PRESENT | vid << 3 | pcp


def ipv4_mapped(address):
    return 0xFFFF << 32 | address


# Keys in named groups, each a rule or overflow entry whose bits the key carries, under a profile drawn
# from `profiles`. The group of every key is kept, so that a test can give the answer of each group by
# stamp beside the model's.
class GroupKeys:
    def __init__(self, groups, profiles=PROFILES, random_ratio=0.1):
        self.groups = dict(groups)
        self.profiles = tuple(profiles)
        self.random_ratio = random_ratio
        self.group_of = {}

    def __call__(self, rng):
        profile = rng.choice(self.profiles)
        if rng.random() < self.random_ratio:
            return with_profile(random_key(rng), profile), 64
        name = rng.choice(sorted(self.groups))
        key = with_profile(self.groups[name](rng), profile)
        self.group_of[key] = name
        return key, 64


def inside(rule):
    return lambda rng: key_in_rule(rule, rng)


def inside_entry(value, mask):
    def make(rng):
        return unpack_key(pack_key(value) & mask | rng.getrandbits(336) & ~mask & FULL_MASK)
    return make


# Expected answers by stamp for a list of steps, each a list of commands and the answers once all of them
# are in. An overflow write is one token for its two entries.
def answers_by_stamp(start, first, steps):
    table = {start: first}
    stamp, answer = start, first
    for commands, after in steps:
        for command in commands:
            if command.opcode != Opcode.OVF_MASK:
                stamp += 1
                table[stamp] = answer
        table[stamp] = answer = after
    return table


def keep(env):
    for board in env.scoreboards:
        board.check_answers()
        board.kept = []


def release(env):
    out = []
    for board in env.scoreboards:
        board.check_answers()
        out.extend((board.lane, record, res) for record, res in board.kept)
        board.kept = None
    return out


def saturate(env, make_key, lanes=LANES):
    for lane in lanes:
        env.sources[lane].make_key = make_key
        env.sources[lane].saturate = True


class ProfileTest(UpdateTest):
    budget = 30_000

    # Each step is a list of commands and the answers once they are in, by group and profile. A step of
    # several commands is sent as one batch, so no key sees part of it.
    async def run_steps(self, env, keys, first, steps, gap=150):
        bench = env.bench
        start = env.host.tokens
        table = answers_by_stamp(start, first, steps)
        keep(env)
        saturate(env, keys)
        await bench.wait(gap)
        for commands, _ in steps:
            await env.load(chained(commands))
            await bench.wait(gap)
        await env.drain()
        kept = release(env)
        self.check_groups(env, keys, kept, table)
        return kept, table

    def check_groups(self, env, keys, kept, table):
        bench = env.bench
        seen = {}
        for lane, record, res in kept:
            group = keys.group_of.get(record.key)
            if group is None:
                continue
            answers = table.get(res.stamp)
            bench.check(answers is not None, f"lane {lane} key tag {record.tag:#06x} at stamp {res.stamp}, "
                                             f"outside the steps")
            want = answers[(group, record.profile)]
            bench.check(res.verdict() == want,
                        f"lane {lane} key tag {record.tag:#06x} of {group} under profile {record.profile} at "
                        f"stamp {res.stamp} gave {verdict_name(res.verdict())}, expected {verdict_name(want)}")
            seen.setdefault(res.stamp, set()).add((lane, group, record.profile))
        for stamp in self.boundaries(table):
            lanes = {lane for lane, _, _ in seen.get(stamp, ())}
            bench.check(lanes == set(LANES), f"no key answered at stamp {stamp} in lanes {sorted(set(LANES) - lanes)}")
        self.logger.info("keys checked by stamp: %s",
                         sorted((stamp, len(groups)) for stamp, groups in seen.items()))

    # the first stamp and every stamp at which an answer changes
    @staticmethod
    def boundaries(table):
        stamps = sorted(table)
        out = {stamps[0]}
        for stamp in stamps[1:]:
            if table[stamp] != table[stamp - 1]:
                out.add(stamp)
        return out


def answers(groups, rule):
    return {(group, profile): rule(group, profile) for group in groups for profile in PROFILES}


@pyuvm.test()
class ProfileCompareTest(ProfileTest):
    """A rule of profile 1 and one of profile 2 with the same value and lengths in one leaf row, and two
    overflow entries of profiles 1 and 2 with the same value and mask: keys of every profile with those
    bits hit only the rule or entry of their own profile, also after the slots and entries are rewritten
    with other profiles, and two slots of one profile on the same bits conflict."""

    async def scenario(self, env):
        await env.ring.configure()
        value = Key(ctx=0x0007_0001, dst_addr=mac_container(0x02AA_BBCC_DDEE), dst_port=vlan_tag(20))
        lengths = Lengths(ctx=32, dst_addr=48, dst_port=13)
        tree_rule = {profile: Rule(0x40 + profile, value, lengths, profile) for profile in PROFILES}
        entry_value = Key(ctx=0x0009_0002, src_port=0x5000)
        entry_mask = pack_key(Key(ctx=0xFFFF_FFFF, src_port=0xFFFF))

        def entry(profile, flow):
            return OverflowEntry(1, flow, pack_key(entry_value), entry_mask, profile)

        await env.load([node_write(0, 0, 0, LEAF_ROOT), slot_write(0, 0, 0, tree_rule[1]),
                        slot_write(0, 0, 1, tree_rule[2])]
                       + ovf_write(0, entry(1, 0x51)) + ovf_write(1, entry(2, 0x52)))
        keys = GroupKeys({"tree": inside(tree_rule[1]), "beside": lambda rng: key_beside_rule(tree_rule[1], rng),
                          "overflow": inside_entry(entry_value, entry_mask)})
        groups = sorted(keys.groups)

        def state(tree, overflow):
            def rule(group, profile):
                if group == "beside":
                    return MISS
                held = tree if group == "tree" else overflow
                flows = held.get(profile, [])
                return CONFLICT if len(flows) > 1 else hit(flows[0]) if flows else MISS
            return answers(groups, rule)

        steps = [
            ([slot_write(0, 0, 0, tree_rule[3])] + ovf_write(0, entry(0, 0x50)),
             state({2: [0x42], 3: [0x43]}, {0: [0x50], 2: [0x52]})),
            ([slot_write(0, 0, 1, Rule(0x44, value, lengths, 3))],
             state({3: [0x43, 0x44]}, {0: [0x50], 2: [0x52]})),
            ([slot_write(0, 0, 1, tree_rule[2])] + ovf_write(1, entry(3, 0x53)),
             state({2: [0x42], 3: [0x43]}, {0: [0x50], 3: [0x53]})),
        ]
        await self.run_steps(env, keys, state({1: [0x41], 2: [0x42]}, {1: [0x51], 2: [0x52]}), steps)
        await self.finish(env)


@pyuvm.test()
class VlanPresenceTest(ProfileTest):
    """An untagged and a VID-0 tagged Ethernet megaflow on one port and destination MAC, with a trunk
    megaflow of VID 100 beside them: untagged keys hit the untagged flow, VID-0 keys with PCP 0 and
    priority-tagged keys (VID 0, PCP 1 to 7) hit the VID-0 flow, and no key gets a conflict."""

    async def scenario(self, env):
        bench = env.bench
        await env.ring.configure()
        port = 0x0000_0003
        mac = mac_container(0x0200_0000_0007)
        base = dict(ctx=port, dst_addr=mac)
        lengths = dict(ctx=32, dst_addr=48)
        untagged = Rule(0x61, Key(**base), Lengths(**lengths, dst_port=1), PROFILE_ETH)
        vid0 = Rule(0x62, Key(**base, dst_port=vlan_tag(0)), Lengths(**lengths, dst_port=13), PROFILE_ETH)
        vid100 = Rule(0x64, Key(**base, dst_port=vlan_tag(100)), Lengths(**lengths, dst_port=13), PROFILE_ETH)
        await env.load([node_write(0, 0, 0, LEAF_ROOT), slot_write(0, 0, 0, untagged), slot_write(0, 0, 1, vid0),
                        node_write(1, 0, 0, LEAF_ROOT), slot_write(1, 0, 0, vid100)])

        def frame(tag):
            def make(rng):
                return Key(port, rng.getrandbits(48) << 80, mac, rng.choice((0x0800, 0x86DD, 0x0806)), tag(rng),
                           rng.getrandbits(8), rng.getrandbits(8))
            return make

        cases = {
            "untagged": (frame(lambda rng: 0), untagged.flow),
            "vid0": (frame(lambda rng: vlan_tag(0)), vid0.flow),
            "priority": (frame(lambda rng: vlan_tag(0, rng.randrange(1, 8))), vid0.flow),
            "vid100": (frame(lambda rng: vlan_tag(100, rng.randrange(8))), vid100.flow),
            "vid1": (frame(lambda rng: vlan_tag(1, rng.randrange(8))), None),
        }
        rng = random.Random(env.seed)
        sent = []
        for lane in LANES:
            for _ in range(60):
                name = rng.choice(sorted(cases))
                profile = PROFILE_ETH if rng.random() < 0.8 else rng.choice((PROFILE_IP, PROFILE_TUNNEL, 3))
                key = with_profile(cases[name][0](rng), profile)
                record = env.sources[lane].push(key)
                sent.append((lane, record.tag, name, profile))
        keep(env)
        await env.drain()
        kept = {(lane, record.tag): res for lane, record, res in release(env)}
        bench.check(len(kept) == len(sent), f"{len(kept)} results for {len(sent)} keys")
        counts = {}
        for lane, tag, name, profile in sent:
            res = kept[(lane, tag)]
            flow = cases[name][1]
            want = hit(flow) if flow is not None and profile == PROFILE_ETH else MISS
            bench.check(res.verdict() == want, f"lane {lane} {name} key under profile {profile} gave "
                                               f"{verdict_name(res.verdict())}, expected {verdict_name(want)}")
            counts[name] = counts.get(name, 0) + 1
        self.logger.info("keys checked by kind: %s", sorted(counts.items()))
        bench.check(all(counts.get(name) for name in ("untagged", "vid0", "priority")),
                    f"keys by kind {counts}")
        await self.finish(env)


@pyuvm.test()
class ProfileSplitTest(ProfileTest):
    """A tree whose root splits on the profile, then a leaf split written as one batch that puts a node
    on the profile in level 1 and adds a rule of every profile, while keys of every profile enter both
    lanes in every cycle. Rules of all four profiles share their container bits."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        await env.ring.configure()

        def rule(profile, index):
            return Rule(0x100 + 16 * profile + index, Key(src_port=0x1000 + index), Lengths(src_port=16), profile)

        old_rows = {0: 0, 1: 0, 2: 1, 3: 1}
        commands = [node_write(0, 0, 0, Node(NodeKind.SPLIT_LEAF, DIM_PROFILE, 1, 0))]
        for profile in PROFILES:
            for index in range(3):
                commands.append(slot_write(0, old_rows[profile], 3 * (profile % 2) + index, rule(profile, index)))
        await env.load(commands)

        # the new leaf rows get copies first, which no key reaches yet
        await env.load([slot_write(0, 2 + profile, index, rule(profile, index))
                        for profile in PROFILES for index in range(3)])

        keys = GroupKeys({f"rule{index}": inside(rule(0, index)) for index in range(4)}, random_ratio=0.05)
        keep(env)
        saturate(env, keys)
        await bench.wait(3 * env.latency)
        split = [node_write(0, 0, 0, Node(NodeKind.SPLIT_NODE, DIM_PROFILE, 1, 0)),
                 node_write(0, 1, 0, Node(NodeKind.SPLIT_LEAF, DIM_PROFILE, 0, 2)),
                 node_write(0, 1, 1, Node(NodeKind.SPLIT_LEAF, DIM_PROFILE, 2, 4))]
        split += [slot_write(0, 2 + profile, 3, rule(profile, 3)) for profile in PROFILES]
        start = env.host.tokens
        await env.load(chained(split))
        end = env.host.tokens
        for board in env.scoreboards:
            await bench.wait_until(lambda: board.last_stamp >= end, 2000, f"lane {board.lane} keys behind the split")
        await bench.wait(2 * env.latency)

        # the old rows go once no key can reach them
        await env.load([slot_write(0, old_rows[profile], 3 * (profile % 2) + index)
                        for profile in PROFILES for index in range(3)])
        await bench.wait(2 * env.latency)
        await env.drain()
        kept = release(env)

        seen = {}
        for lane, record, res in kept:
            group = keys.group_of.get(record.key)
            bench.check(not start < res.stamp < end,
                        f"lane {lane} key tag {record.tag:#06x} at stamp {res.stamp}, inside the split's batch "
                        f"from {start} to {end}")
            if group is None:
                continue
            index = int(group[4:])
            want = hit(rule(record.profile, index).flow) if index < 3 or res.stamp >= end else MISS
            bench.check(res.verdict() == want,
                        f"lane {lane} key of rule {index} under profile {record.profile} at stamp {res.stamp} "
                        f"gave {verdict_name(res.verdict())}, expected {verdict_name(want)}")
            seen.setdefault((lane, res.stamp == start, res.stamp == end), set()).add(record.profile)
        for lane in LANES:
            for name, at_start, at_end in (("start", True, False), ("end", False, True)):
                profiles = seen.get((lane, at_start, at_end), set())
                bench.check(profiles == set(PROFILES),
                            f"lane {lane}: keys of profiles {sorted(profiles)} answered at the batch {name}")
        await self.finish(env)


@pyuvm.test()
class OverflowProfileTest(ProfileTest):
    """Overflow entries of profiles 0 to 2 with one value and mask, a catch-all entry of profile 3 and
    an invalid catch-all of profile 0: keys of each profile hit only their own entry, and an entry
    rewritten to another profile conflicts with the entry of that profile."""

    async def scenario(self, env):
        await env.ring.configure()
        value = Key(ctx=0x00AB_0000, src_port=0x6000)
        mask = pack_key(Key(ctx=0xFFFF_0000, src_port=0xFFFF))

        def entry(profile, flow, entry_mask=mask, valid=1):
            return OverflowEntry(valid, flow, pack_key(value) & entry_mask, entry_mask, profile)

        commands = []
        for profile in (0, 1, 2):
            commands += ovf_write(profile, entry(profile, 0x70 + profile))
        commands += ovf_write(3, entry(3, 0x73, entry_mask=0))
        commands += ovf_write(4, entry(0, 0x74, entry_mask=0, valid=0))
        await env.load(commands)
        keys = GroupKeys({"inside": inside_entry(value, mask), "outside": lambda rng: Key(src_port=0x6001,
                                                                                           ctx=rng.getrandbits(32))},
                         random_ratio=0.0)

        def state(flows):
            def rule(group, profile):
                held = [flow for flow_profile, flow, catch_all in flows
                        if flow_profile == profile and (catch_all or group == "inside")]
                return CONFLICT if len(held) > 1 else hit(held[0]) if held else MISS
            return answers(sorted(keys.groups), rule)

        first = [(0, 0x70, False), (1, 0x71, False), (2, 0x72, False), (3, 0x73, True)]
        steps = [
            (ovf_write(1, entry(2, 0x75)), state([(0, 0x70, False), (2, 0x75, False), (2, 0x72, False),
                                                   (3, 0x73, True)])),
            (ovf_write(4, entry(1, 0x76, entry_mask=0)), state([(0, 0x70, False), (2, 0x75, False), (2, 0x72, False),
                                                                 (3, 0x73, True), (1, 0x76, True)])),
            (ovf_write(1, entry(1, 0x71)) + ovf_write(4, entry(0, 0x74, entry_mask=0, valid=0)), state(first)),
        ]
        await self.run_steps(env, keys, state(first), steps)
        await self.finish(env)


@pyuvm.test()
class ProfileTreeMoveTest(ProfileTest):
    """A tunnel-outer megaflow moved from tree 0 to tree 1 by an insert and a delete, with an IP rule of
    the same container bits and another flow index in tree 2: keys under profile 2 hit the moved flow at
    every step, the double hit included, and conflict only while a copy with another index is in place,
    while keys under profile 0 hit the IP flow throughout."""

    async def scenario(self, env):
        await env.ring.configure()
        value = Key(ctx=0x0000_0005, dst_addr=ipv4_mapped(0x0A01_0200), src_port=0x1234, dst_port=VXLAN_PORT,
                    proto=0x56)
        lengths = Lengths(ctx=32, dst_addr=120, src_port=16, dst_port=16, proto=8)
        tunnel = Rule(0x90, value, lengths, PROFILE_TUNNEL)
        other = Rule(0x92, value, lengths, PROFILE_TUNNEL)
        ip_rule = Rule(0x91, value, lengths, PROFILE_IP)
        await env.load([node_write(0, 0, 0, LEAF_ROOT), slot_write(0, 0, 0, tunnel),
                        node_write(2, 0, 0, LEAF_ROOT), slot_write(2, 0, 3, ip_rule)])
        keys = GroupKeys({"tunnel": inside(tunnel)}, profiles=(PROFILE_IP, PROFILE_TUNNEL, PROFILE_TUNNEL, 1, 3))

        def state(tunnel_answer):
            return {("tunnel", profile): {PROFILE_TUNNEL: tunnel_answer, PROFILE_IP: hit(ip_rule.flow)}.get(profile,
                                                                                                          MISS)
                    for profile in PROFILES}

        moved = state(hit(tunnel.flow))
        steps = [
            ([slot_write(1, 0, 0, tunnel), node_write(1, 0, 0, LEAF_ROOT)], moved),
            ([slot_write(0, 0, 0)], moved),
            ([slot_write(0, 0, 0, other)], state(CONFLICT)),
            ([slot_write(0, 0, 0)], moved),
        ]
        start = env.host.tokens
        kept, _ = await self.run_steps(env, keys, moved, steps, gap=200)
        both = start + 2
        stamps = {res.stamp for _, record, res in kept if record.profile == PROFILE_TUNNEL}
        env.bench.check(both in stamps, f"no profile-2 key answered at stamp {both}, where both copies are in place")
        await self.finish(env)


@pyuvm.test()
class ProfileReadBackTest(ProfileTest):
    """Reads of rule slots and overflow entries of several profiles in both lanes, before and after
    their writes and after a rewrite with another profile: the data is the model's codeword at the read's
    token, and its profile bits are the ones written."""

    async def scenario(self, env):
        bench = env.bench
        await env.ring.configure()
        buffers = ReadBuffers(env)
        await env.load([node_write(0, 0, 0, Node(NodeKind.LEAF, 0, 0, 3)),
                        node_write(1, 0, 0, Node(NodeKind.LEAF, 0, 0, 4))])
        rule = Rule(0x21, Key(ctx=0x11, src_port=0x2222), Lengths(ctx=32, src_port=16), PROFILE_ETH)
        entry = OverflowEntry(1, 0x23, pack_key(Key(src_port=0x3333)), pack_key(Key(src_port=0xFFFF)),
                              PROFILE_TUNNEL)
        places = [(0, READ_LEVEL_LEAF, 3, 5), (1, READ_LEVEL_LEAF, 4, 0), (0, READ_LEVEL_OVERFLOW, 6, 0),
                  (0, READ_LEVEL_OVERFLOW, 7, 0)]
        rounds = [
            ([slot_write(0, 3, 5, rule), slot_write(1, 4, 0, SlotData(1, 0x22, rule.value, rule.lengths, 3))]
             + ovf_write(6, entry) + ovf_write(7, OverflowEntry(0, 0, 0, 0, 3)),
             {places[0]: 1, places[1]: 3, places[2]: 2, places[3]: 3}),
            ([slot_write(0, 3, 5, Rule(0x21, rule.value, rule.lengths, PROFILE_TUNNEL))]
             + ovf_write(6, OverflowEntry(1, 0x23, entry.value, entry.mask, PROFILE_IP)),
             {places[0]: 2, places[1]: 3, places[2]: 0, places[3]: 3}),
        ]
        env.sources[0].make_key = GroupKeys({"rule": inside(rule)})
        env.sources[0].rate = 0.5
        expected = []
        for lane in LANES:
            for place in places:
                expected.append((buffers.command(*place, lane), 0))
        for commands, profiles in rounds:
            env.submit(commands)
            for lane in LANES:
                for place in places:
                    expected.append((buffers.command(*place, lane), profiles[place]))
        await env.wait_commands()
        await env.drain()
        bench.check(not buffers.outstanding(), f"{len(buffers.outstanding())} reads never completed")
        bench.check(sum(buffers.checked.values()) == len(expected), f"reads checked: {buffers.summary()}")
        for record, profile in expected:
            codeword, _ = split_image(record.data)
            lsb = OVF_PROFILE_LSB if record.level == READ_LEVEL_OVERFLOW else RULE_PROFILE_LSB
            found = codeword >> lsb & 3
            bench.check(found == profile, f"{record.name()}: profile bits {found}, written {profile}")
        self.logger.info("reads checked by kind: %s", buffers.summary())
        await self.finish(env)


def reserved(command, bit):
    command.extra |= 1 << bit
    return command


DW3 = 96


@pyuvm.test()
class ProfileNodeValidationTest(ProfileTest):
    """Node writes on dimension 13 with thresholds 3 (accepted) and 4 (BAD_NODE), on dimensions 14 and 15
    (BAD_NODE), and profile bits on opcodes that have none (RESERVED), among keys of every profile in
    both lanes: no rejected command issues a token or changes an answer."""

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        await env.ring.configure()
        env.ring.strict_status = False
        rules = [Rule(0x30 + profile, Key(src_port=0x4000), Lengths(src_port=16), profile) for profile in PROFILES]
        await env.load([node_write(0, 0, 0, LEAF_ROOT)] + [slot_write(0, 0, profile, rule)
                                                           for profile, rule in enumerate(rules)])

        # threshold 3 sends every profile to the left child, so the accepted node changes no answer
        bad = CmdStatus.BAD_NODE
        cases = [
            (node_write(0, 0, 0, Node(NodeKind.SPLIT_LEAF, DIM_PROFILE, 3, 0)), CmdStatus.OK),
            (node_write(0, 0, 0, Node(NodeKind.SPLIT_LEAF, DIM_PROFILE, 4, 0)), bad),
            (node_write(0, 0, 0, Node(NodeKind.SPLIT_NODE, DIM_PROFILE, 4, 0)), bad),
            (node_write(0, 1, 0, Node(NodeKind.SPLIT_LEAF, DIM_PROFILE, 0xFFFF_FFFF, 0)), bad),
            (node_write(0, 0, 0, Node(NodeKind.SPLIT_LEAF, 14, 0, 0)), bad),
            (node_write(0, 0, 0, Node(NodeKind.SPLIT_NODE, 14, 1, 0)), bad),
            (node_write(0, 0, 0, Node(NodeKind.SPLIT_LEAF, 15, 0, 0)), bad),
            (node_write(0, 1, 1, Node(NodeKind.SPLIT_NODE, 15, 3, 0)), bad),
            (node_write(cfg.spare, 0, 0, Node(NodeKind.SPLIT_LEAF, DIM_PROFILE, 3, 0)), CmdStatus.OK),
            (reserved(node_write(0, 0, 0, LEAF_ROOT), DW3 + 17), CmdStatus.RESERVED),
            (reserved(node_write(0, 0, 0, LEAF_ROOT), DW3 + 18), CmdStatus.RESERVED),
            (reserved(map_write(cfg.reset_live_mask), DW3 + 17), CmdStatus.RESERVED),
            (reserved(nop(), DW3 + 18), CmdStatus.RESERVED),
            (reserved(slot_write(0, 0, 5, rules[1]), DW3 + 19), CmdStatus.RESERVED),
        ]
        for command, status in cases:
            model = check_command(command, cfg, env.host.inject_en)
            bench.check(model == status, f"{command} gives {model.name} in the model, the plan has {status.name}")

        rng = random.Random(env.seed)
        probes = [with_profile(key_in_rule(rule, rng), profile) for rule in rules for profile in PROFILES]
        before = await self.probe_all(env, probes)
        saturate(env, GroupKeys({"rule": inside(rules[0])}))
        tokens = [await env.read_counter(lane, "tokens") for lane in LANES]
        errors = await env.regs.read(regmap.CMD_ERRORS)
        start = env.host.tokens
        for command, _ in cases:
            env.submit([command])
            await bench.wait(3)
        await env.wait_commands()
        statuses = [c.status for c in env.ring.history[-len(cases):]]
        planned = [int(status) for _, status in cases]
        bench.check(statuses == planned, f"model statuses {statuses}, the plan has {planned}")
        bench.check(not env.ring.status_mismatches, f"{len(env.ring.status_mismatches)} completions with a wrong "
                                                    "status: " + "; ".join(env.ring.status_mismatches))
        accepted = planned.count(0)
        bench.check(env.host.tokens == start + accepted, f"the model took {env.host.tokens - start} tokens, "
                                                         f"{accepted} commands were accepted")
        await env.drain()
        await bench.wait(2 * env.latency)
        after_tokens = [await env.read_counter(lane, "tokens") for lane in LANES]
        bench.check([after - was for after, was in zip(after_tokens, tokens)] == [accepted] * 2,
                    f"LANE_TOKENS rose by {[after - was for after, was in zip(after_tokens, tokens)]}, "
                    f"{accepted} commands were accepted")
        rejected = await env.regs.read(regmap.CMD_ERRORS) - errors
        bench.check(rejected == len(cases) - accepted,
                    f"CMD_ERRORS rose by {rejected}, {len(cases) - accepted} commands were rejected")
        after = await self.probe_all(env, probes)
        bench.check(after == before, f"answers before the node writes {before}, after them {after}")
        bench.check(before == [hit(rules[profile].flow) for _ in rules for profile in PROFILES],
                    f"answers {before}, each key should hit the rule of its own profile")
        await self.finish(env)

    async def probe_all(self, env, probes):
        out = []
        for lane in LANES:
            for key in probes:
                _, res, _ = await env.probe(key, lane)
                out.append(res.verdict())
        half = len(out) // 2
        env.bench.check(out[:half] == out[half:], f"lanes answer {out[:half]} and {out[half:]}")
        return out[:half]


@pyuvm.test()
class ProfileEccTest(OverflowEccTest):
    """Single and double errors planted in the profile bits of a rule slot and of an overflow entry. A
    single error gives error results until the scrubber corrects it and never a wrong flow, so no key of
    the flipped profile hits. A double error gives error results until the row is rewritten. The error
    log holds the entries that the model gives."""

    async def scenario(self, env):
        bench = env.bench
        await env.setup(inject=True)
        rule = Rule(0x35, Key(src_port=0x7100), Lengths(src_port=16), PROFILE_ETH)
        entry_value = Key(src_port=0x7200)
        entry = OverflowEntry(1, 0x36, pack_key(entry_value), pack_key(Key(src_port=0xFFFF)), PROFILE_TUNNEL)
        row, slot, index = 5, 2, 9
        await env.load([node_write(0, 0, 0, Node(NodeKind.LEAF, 0, 0, row)), slot_write(0, row, slot, rule)]
                       + ovf_write(index, entry))
        keys = GroupKeys({"rule": inside(rule), "entry": inside_entry(entry_value, entry.mask)})
        owners = {"rule": (rule.profile, rule.flow), "entry": (entry.profile, entry.flow)}
        keep(env)
        env.offer(keys, 0.5)
        await bench.wait(200)

        # profile 1 is 0b01, so a flip of the low bit reads as profile 0 and one of the high bit as 3
        slot_place = (0, LEVEL_LEAF, slot, row)
        entry_place = place_of(index)
        for positions in ([RULE_PROFILE_LSB], [RULE_PROFILE_LSB + 1]):
            codeword = RULE_CODE.inject(RULE_CODE.encode(SlotData.of_rule(rule).pack()), positions)
            await self.single(env, [slot_write(0, row, slot, rule, inject=positions)], [slot_write(0, row, slot, rule)],
                              slot_place, codeword, 1, keys)
        for positions in ([OVF_PROFILE_LSB], [OVF_PROFILE_LSB + 1]):
            codeword = OVF_CODE.inject(OVF_CODE.encode(entry.pack()), positions)
            await self.single(env, ovf_write(index, entry, inject=positions), ovf_write(index, entry), entry_place,
                              codeword, 3, keys)

        pair = [RULE_PROFILE_LSB, RULE_PROFILE_LSB + 1]
        await self.double(env, [slot_write(0, row, slot, rule, inject=pair)], [slot_write(0, row, slot, rule)],
                          slot_place, 1, keys)
        pair = [OVF_PROFILE_LSB, OVF_PROFILE_LSB + 1]
        await self.double(env, ovf_write(index, entry, inject=pair), ovf_write(index, entry), entry_place, 3, keys)
        env.stop_keys()
        await env.drain()

        hits = {}
        for lane, record, res in release(env):
            if res.status != 1:
                continue
            group = keys.group_of.get(record.key)
            if group is None:
                continue
            bench.check(owners[group] == (record.profile, res.flow),
                        f"lane {lane} key tag {record.tag:#06x} of {group} under profile {record.profile} at stamp "
                        f"{res.stamp} hit flow {res.flow:#x}")
            hits[group] = hits.get(group, 0) + 1
        self.logger.info("hits by group: %s", sorted(hits.items()))
        bench.check(hits.get("rule") and hits.get("entry"), f"hits by group {hits}")
        await env.check_final_stamp()

    # The row is written clean once both lanes have corrected it, because the model's tables keep the
    # planted codeword and would otherwise give cause 1 ahead of the next planted overflow entry.
    async def single(self, env, planted, clean, place, codeword, cause, keys):
        bench = env.bench
        corrected, uncorrected = await env.ecc_counts()
        errors = [board.causes.get(cause, 0) for board in env.scoreboards]
        start = bench.cycle
        await env.load(planted)
        took = await until_corrected(env, (place, codeword), 6000)
        await bench.wait(2 * env.latency)
        env.check_answers()
        seen = [board.causes.get(cause, 0) - before for board, before in zip(env.scoreboards, errors)]
        self.logger.info("measured: %s bit %d, cause-%d results by lane %s, corrected in both lanes %d cycles "
                         "after the write", place, planted[0].inject_pos0, cause, seen, took)
        bench.check(all(seen), f"{place}: cause-{cause} results by lane {seen} before the correction")
        counts = await env.ecc_counts()
        bench.check(counts == (corrected + 2, uncorrected),
                    f"{place}: ECC_CORRECTED and ECC_UNCORRECTED read {counts}, expected "
                    f"{(corrected + 2, uncorrected)}")
        env.stop_keys()
        await env.drain()
        env.check_answers()
        entries, dropped = await env.read_log()
        check_log(env, entries, dropped, expect_scrub=[location(SOURCE_SCRUB, 0, lane, place) for lane in LANES],
                  since=start)
        env.elog.reset()
        await env.load(clean)
        env.offer(keys, 0.5)

    async def double(self, env, planted, clean, place, cause, keys):
        bench = env.bench
        corrected, uncorrected = await env.ecc_counts()
        errors = [board.causes.get(cause, 0) for board in env.scoreboards]
        start = bench.cycle
        await env.load(planted)
        await env.set_scrub(2)
        await bench.wait(self.walk_cycles(env))
        await env.set_scrub(0)
        env.stop_keys()
        await env.drain()
        await bench.wait(200)
        env.check_answers()
        seen = [board.causes.get(cause, 0) - before for board, before in zip(env.scoreboards, errors)]
        bench.check(all(seen), f"{place}: cause-{cause} results by lane {seen} with a double error planted")
        counts = await env.ecc_counts()
        entries, dropped = await env.read_log()
        check_log(env, entries, dropped, expect_scrub=[location(SOURCE_SCRUB, 1, lane, place) for lane in LANES],
                  since=start)
        bench.check(counts[0] == corrected,
                    f"{place}: ECC_CORRECTED rose from {corrected} to {counts[0]} with only a double error planted")
        events = sum(entry.count + 1 for entry in entries if entry.location.uncorrectable)
        bench.check(counts[1] - uncorrected == events + dropped,
                    f"{place}: ECC_UNCORRECTED rose by {counts[1] - uncorrected}, the log held {events} "
                    f"uncorrectable events and dropped {dropped}")
        lookups = [entry.location for entry in entries if entry.location.source == SOURCE_LOOKUP]
        bench.check(lookups and all(loc.uncorrectable and loc.place() == place for loc in lookups),
                    f"{place}: lookup entries {[str(loc) for loc in lookups]}")
        env.elog.reset()

        # a clean rewrite ends the errors
        env.offer(keys, 0.5)
        await env.load(clean)
        await bench.wait(300)
        env.stop_keys()
        await env.drain()
        env.check_answers()
        entries, dropped = await env.read_log()
        check_log(env, entries, dropped)
        bench.check(not any(entry.location.source == SOURCE_SCRUB for entry in entries) and not dropped,
                    f"{place}: log entries {[str(entry.location) for entry in entries]} after the rewrite")
        env.elog.reset()
        env.offer(keys, 0.5)
