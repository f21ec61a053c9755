import argparse
import random
import sys
import time

import numpy as np

from dv.builder import Builder
from dv.gen import (generate, generate_mixed, generate_profile, key_in_rule, key_other_profile, profile_keys, random_key,
                    table1_build, table1_keys, table1_rules, traffic)
from dv.gen.split import key_in_megaflow, megaflows_overlap, overflow_entry
from dv.model import (
    BUILD_COMPLETE,
    BUILD_NOW,
    FULL,
    NODE_CODE,
    OVF_CODE,
    REDUCED,
    RULE_CODE,
    CmdStatus,
    Command,
    Completion,
    EccState,
    Key,
    Lengths,
    Model,
    Node,
    NodeKind,
    Opcode,
    PROFILE_ETH,
    PROFILE_TUNNEL,
    Result,
    Rule,
    SlotData,
    check_command,
    node_write,
    nop,
    ovf_write,
    pack_key,
    read,
    slot_write,
    unpack_key,
)
from dv.model.cases import complete_build_cases, sequence_cases, validator_cases
from dv.model.units import expect_parse
from dv.model.formats import DIM_PROFILE, OverflowEntry, pack_tuser
from dv.model.readback import expect_read, split_image
from dv.model.host_writes import COMPLETION, READ_DATA, RECORD, HostWriteModel

S = CmdStatus


class Failure(Exception):
    pass


def expect_equal(got, want, what):
    if got != want:
        raise Failure(f"{what}: got {got}, expected {want}")


def check_secded():
    rng = random.Random(1)
    for code in (NODE_CODE, RULE_CODE, OVF_CODE):
        expect_equal(code.encode(0), 0, "all-zero codeword")
        for _ in range(20):
            data = rng.getrandbits(code.k)
            word = code.encode(data)
            expect_equal(code.decode(word).state, EccState.CLEAN, "clean decode")
            positions = range(code.width) if code is NODE_CODE else rng.sample(range(code.width), 40)
            for position in positions:
                decoded = code.decode(word ^ (1 << position))
                expect_equal((decoded.state, decoded.data, decoded.position),
                             (EccState.SINGLE, data, position), f"single error at {position}")
            for _ in range(40):
                first, second = rng.sample(range(code.width), 2)
                expect_equal(code.decode(word ^ (1 << first) ^ (1 << second)).state, EccState.DOUBLE, "double error")
    # check bit 0 covers data bits whose column has bit 0 set: columns 3, 5, 7, 9, ...
    expect_equal(NODE_CODE.encode(1) >> 49, 0b1000011, "node codeword of data bit 0")


def check_formats():
    rng = random.Random(2)
    for _ in range(200):
        key = random_key(rng)
        expect_equal(unpack_key(pack_key(key)), key, "key round trip")
    expect_equal(pack_key(Key(ctx=1)), 1 << 304, "ctx lsb at key bit 304")
    expect_equal(pack_key(Key(tclass=0x80)), 0x80, "tclass in key bits 7:0")
    result = Result(1, 0, 0x1234, 0xBEEF, 0xDEADBEEF)
    expect_equal(Result.unpack(result.pack()), result, "result round trip")
    expect_equal(result.pack(), 0x1 | 0x1234 << 8 | 0xBEEF << 24 | 0xDEADBEEF << 40, "result layout")
    completion = Completion(0x55AA, 0x0B, 0x02, 0, 7, 1 << 40)
    expect_equal(Completion.from_bytes(completion.to_bytes()), completion, "completion round trip")
    for _ in range(100):
        command = Command(rng.randrange(9), rng.getrandbits(16), rng.getrandbits(1), rng.getrandbits(4),
                          rng.getrandbits(4), rng.getrandbits(16), rng.getrandbits(3), rng.getrandbits(1),
                          rng.getrandbits(2), rng.getrandbits(10), rng.getrandbits(10), rng.getrandbits(16),
                          rng.getrandbits(1), bytes(rng.getrandbits(8) for _ in range(48)),
                          rng.getrandbits(512) & (0x7F << 9 | 0xF << 60))
        expect_equal(Command.from_bytes(command.to_bytes()), command, "command round trip")
    node = Node(NodeKind.SPLIT_NODE, 10, 0x1234, 77)
    expect_equal(node_write(1, 2, 3, node).node(), node, "node payload")
    expect_equal(Node.unpack(node.pack()), node, "node data")
    slot = SlotData(1, 99, random_key(rng), Lengths(32, 128, 0, 16, 3, 8, 0))
    expect_equal(slot_write(0, 5, 6, slot).slot_data(), slot, "slot payload")
    expect_equal(SlotData.unpack(slot.pack()), slot, "slot data")
    raw = slot_write(0, 5, 6, slot).to_bytes()
    expect_equal(raw[16] & 1, pack_key(slot.value) & 1, "value byte 16 bit 0 is key bit 0")
    expect_equal(raw[62] >> 2, 32, "ctx_len at the top of byte 62")


def check_validator():
    for name, command, inject_en, want in validator_cases():
        got = check_command(command.to_bytes(), REDUCED, inject_en, BUILD_NOW)
        expect_equal(S(got).name, S(want).name, f"validator case '{name}'")
    for name, command, inject_en, want in complete_build_cases():
        got = check_command(command.to_bytes(), REDUCED, inject_en, BUILD_COMPLETE)
        expect_equal(S(got).name, S(want).name, f"complete build case '{name}'")
    for name, entries, want in sequence_cases():
        model = Model(REDUCED)
        got = [completion for entry, error in entries for completion in model.submit(entry, bus_error=error)]
        expect_equal([(c.cmd_id, S(c.status).name, c.opcode) for c in got],
                     [(cmd_id, S(status).name, opcode) for cmd_id, status, opcode in want], f"sequence '{name}'")
        expect_equal(model.token_count, sum(1 for c in want if c[1] == S.OK and c[2] != Opcode.NOP),
                     f"tokens of sequence '{name}'")

    first, second = ovf_write(3, OverflowEntry(1, 7, 1, 1))
    mask = Command(Opcode.OVF_MASK)
    expect_equal(check_command(mask, REDUCED, follows_ovf_wr=True), S.BAD_OPCODE, "mask checked alone")
    expect_equal(check_command(first, REDUCED, False, BUILD_COMPLETE, second), S.OK, "overflow write, later build")
    expect_equal(check_command(first, REDUCED, False, BUILD_COMPLETE, nop()), S.BAD_OPCODE, "overflow without mask")
    expect_equal(check_command(mask, REDUCED, False, BUILD_COMPLETE, follows_ovf_wr=True), S.BAD_OPCODE,
                 "unpaired mask, later build")
    expect_equal(check_command(node_write(0, 11, 1023, Node()), FULL), S.OK, "full size level 11")
    expect_equal(check_command(nop(), REDUCED, bus_error=True), S.BUS_ERROR, "bus error first")

    # injection: equal positions cancel, unselected positions leave the codeword alone
    split = Node(NodeKind.SPLIT_NODE, 9, 0x7FFF, 0)
    clean = NODE_CODE.encode(split.pack())
    for positions, count, want in (([7, 7], 2, clean), ([7, 1000], 1, clean ^ 1 << 7), ([1000, 1000], 0, clean)):
        command = node_write(0, 0, 0, split)
        command.inject_count, command.inject_pos0, command.inject_pos1 = count, *positions
        parsed = expect_parse(command, REDUCED, inject_en=True)
        expect_equal((parsed.status, parsed.token.codeword), (S.OK, want), f"injection {positions} count {count}")


def check_stream():
    model = Model(REDUCED)
    leaf = Node(NodeKind.LEAF, 0, 0, 1)
    entries = [nop(1), node_write(0, 0, 0, leaf, cmd_id=2), node_write(9, 0, 0, leaf, cmd_id=3), Command(0x20, 4)]
    completions = model.submit_all(e.to_bytes() for e in entries)
    expect_equal([(c.cmd_id, c.status, c.opcode) for c in completions],
                 [(1, 0, 0), (2, 0, 1), (3, S.BAD_TREE, 1), (4, S.BAD_OPCODE, 0x20)], "completions")
    expect_equal(model.token_count, 1, "tokens from accepted writes only")
    first, second = ovf_write(0, OverflowEntry(1, 7, 0, 0), cmd_id=5)
    expect_equal([(c.cmd_id, c.status, c.opcode) for c in model.submit_all([first, second])], [(5, S.OK, 3)],
                 "one completion for an overflow pair")
    for index in range(300):
        model.submit(nop(index))
    phases = [c.phase for c in model.completions]
    expect_equal((phases[255], phases[256], len(phases)), (1, 0, 305), "phase toggles after 256 completions")

    later = Model(REDUCED, build=BUILD_COMPLETE)
    batch = [slot_write(0, 0, slot, SlotData(0), cmd_id=slot, chain=1) for slot in range(3)]
    batch.append(slot_write(0, 40, 0, SlotData(0), cmd_id=3, chain=1))
    batch += [nop(4).__class__(Opcode.SLOT_WR, 5, 1), slot_write(0, 1, 0, cmd_id=6), nop(7)]
    statuses = [c.status for c in later.submit_all(e.to_bytes() for e in batch)]
    expect_equal(statuses, [S.BATCH_ABORTED] * 3 + [S.BAD_ROW] + [S.BATCH_ABORTED] * 2 + [S.OK], "batch abort")
    expect_equal(later.token_count, 0, "aborted batch issues no token")
    long_batch = [slot_write(0, 0, 0, cmd_id=i, chain=1) for i in range(16)] + [slot_write(0, 0, 0, cmd_id=16)]
    statuses = [c.status for c in later.submit_all(e.to_bytes() for e in long_batch)]
    expect_equal(statuses, [S.BATCH_ABORTED] * 16 + [S.BATCH_TOO_LONG], "batch too long")
    exact = [slot_write(0, 0, 0, cmd_id=i, chain=1) for i in range(15)] + [slot_write(0, 0, 0, cmd_id=15)]
    statuses = [c.status for c in later.submit_all(e.to_bytes() for e in exact)]
    expect_equal(statuses, [S.OK] * 16, "batch of exactly the largest size")
    expect_equal(later.token_count, 16, "committed batch issues every token")
    expect_equal([c.status for c in later.submit_all([first.with_id(20), second])], [S.OK], "overflow pair completes once")
    expect_equal(later.token_count, 17, "overflow pair issues one token")
    statuses = [c.status for c in later.submit_all([slot_write(0, 0, 0, cmd_id=21, chain=1)])]
    statuses += [c.status for c in later.submit(slot_write(0, 0, 1, cmd_id=22, chain=1), bus_error=True)]
    statuses += [c.status for c in later.submit_all([slot_write(0, 0, 2, cmd_id=23), slot_write(0, 0, 3, cmd_id=24)])]
    expect_equal(statuses, [S.BATCH_ABORTED, S.BUS_ERROR, S.BATCH_ABORTED, S.OK], "bus error drops its whole batch")
    expect_equal(later.token_count, 18, "only the command after the failed batch issues a token")


def figure8_shape(builder):
    tree0 = builder.images[0]
    root = tree0.node(0, 0)
    expect_equal((root.kind, root.dim, root.threshold), (NodeKind.SPLIT_NODE, 9, 0x7FFF), "root X <= 7")
    thresholds = sorted(tree0.node(1, row).threshold for row in (0, 1))
    expect_equal(thresholds, [0x3FFF, 0xBFFF], "level 1 thresholds X <= 3 and X <= 11")
    flows = {tree: sorted(builder.rules[r].flow for r in builder.images[tree].rule_ids()) for tree in (0, 1)}
    expect_equal(flows, {0: [1, 2, 3, 6, 7, 9, 10], 1: [4, 5, 8]}, "R4, R5 and R8 kicked to the second tree")


def table1_direct(key):
    hits = [rule.flow for rule in table1_rules() if rule.matches(key)]
    if not hits:
        return (0, 0, 0)
    return (1, 0, hits[0]) if len(hits) == 1 else (2, 2, 0)


def check_table1():
    builder, result = table1_build()
    figure8_shape(builder)
    model = Model(REDUCED, strict=True)
    statuses = [c.status for c in model.submit_all(c.to_bytes() for c in result.commands)]
    expect_equal(set(statuses), {0}, "table 1 commands accepted")
    keys = table1_keys(seed=3, repeat=3)
    for stamp in range(model.token_count + 1):
        answers = model.expect_many(keys, [stamp] * len(keys))
        if stamp == model.token_count:
            for key, answer in zip(keys, answers):
                expect_equal(answer.verdict(), table1_direct(key), f"table 1 key {key.src_port:#x},{key.dst_port:#x}")
    hits = sum(1 for key in keys[:256] if table1_direct(key)[0] == 1)
    expect_equal(hits, 160, "table 1 hit count over the 256 combinations")


def _strict_model(cfg=REDUCED, build=BUILD_NOW):
    return Model(cfg, build=build, strict=True)


def _feed(model, commands):
    statuses = {c.status for c in model.submit_all(c.to_bytes() for c in commands)}
    if statuses - {0}:
        raise Failure(f"builder command rejected: {statuses}")


def check_generated(key_count):
    for mix in ("acl", "fw", "ipc"):
        for seed in (1, 2):
            rules = generate(mix, seed, 300).rules
            ranges = np.array([rule.ranges() for rule in rules], dtype=np.int64)
            lo, hi = ranges[:, :, 0], ranges[:, :, 1]
            overlap = ((lo[:, None] <= hi[None]) & (lo[None] <= hi[:, None])).all(axis=2)
            np.fill_diagonal(overlap, False)
            for a, b in np.argwhere(overlap):
                if rules[a].flow != rules[b].flow:
                    raise Failure(f"{mix}/{seed}: megaflows overlap: {rules[a]} and {rules[b]}")
            builder = Builder(REDUCED)
            result = builder.build(rules)
            model = _strict_model()
            _feed(model, result.commands)
            placed = [entry[0] for entry in result.placed]
            keys = traffic(placed, key_count, seed=seed)
            answers = model.expect_many(keys, [model.token_count] * len(keys))
            if any(answer.status == 2 for answer in answers):
                raise Failure(f"{mix}/{seed}: error answer from a clean table")
            rng = random.Random(seed)
            probes = [key_in_rule(rule, rng) for rule in placed]
            for rule, answer in zip(placed, model.expect_many(probes, [model.token_count] * len(probes))):
                expect_equal(answer.verdict(), (1, 0, rule.flow), f"{mix}/{seed}: key inside {rule}")
            left_out = result.unplaced + result.dropped
            probes = [key_in_rule(rule, rng) for rule in left_out]
            for rule, answer in zip(left_out, model.expect_many(probes, [model.token_count] * len(probes))):
                expect_equal(answer.status, 0, f"{mix}/{seed}: key inside a rule left out")


def check_updates(steps):
    for mix, seed in (("acl", 3), ("fw", 2), ("ipc", 1)):
        rules = generate(mix, seed, 300).rules
        rng = random.Random(seed)
        builder = Builder(REDUCED)
        result = builder.build(rules[:120])
        model = _strict_model()
        _feed(model, result.commands)
        installed = [entry[0] for entry in result.placed]
        pending = rules[120:]
        for _ in range(steps):
            if pending and (rng.random() < 0.7 or not installed):
                rule = pending.pop(0)
                update = builder.insert(rule)
                if update.ok:
                    installed.append(rule)
                touched = [rule]
            else:
                rule = installed.pop(rng.randrange(len(installed)))
                update = builder.delete(rule)
                touched = [rule]
            touched += [c.slot_data().rule() for c in update.commands if c.opcode == Opcode.SLOT_WR and c.valid]
            first = model.token_count
            _feed(model, update.commands)
            for stamp in range(first, model.token_count + 1):
                keys = [key_in_rule(r, rng) for r in touched] + traffic(installed, 4, seed=stamp)
                model.expect_many(keys, [stamp] * len(keys))
        keys = [key_in_rule(rule, rng) for rule in installed]
        for rule, answer in zip(installed, model.expect_many(keys, [model.token_count] * len(keys))):
            expect_equal(answer.verdict(), (1, 0, rule.flow), f"{mix}: installed rule after updates")


def check_rebuild():
    rules = generate("ipc", 2, 300).rules
    builder = Builder(REDUCED)
    result = builder.build(rules[:200])
    model = _strict_model(build=BUILD_COMPLETE)
    _feed(model, result.commands)
    installed = [entry[0] for entry in result.placed]
    rng = random.Random(4)
    for tree in (0, 1, 0, 2):
        update = builder.rebuild(tree)
        if not update.ok:
            raise Failure(f"rebuild of tree {tree}: {update.how}")
        first = model.token_count
        _feed(model, update.commands)
        probe = traffic(installed, 12, seed=tree)
        for stamp in range(first, model.token_count + 1):
            model.expect_many(probe, [stamp] * len(probe))
    expect_equal(builder.live_mask, model.state_at(model.token_count).live_mask, "live mask after swaps")
    keys = [key_in_rule(rule, rng) for rule in installed]
    for rule, answer in zip(installed, model.expect_many(keys, [model.token_count] * len(keys))):
        expect_equal(answer.verdict(), (1, 0, rule.flow), "rule after rebuilds")


def check_ecc():
    builder, result = table1_build()
    model = Model(REDUCED, inject_en=True, strict=True)
    _feed(model, result.commands)
    keys = table1_keys(seed=5)
    clean = model.expect_many(keys, [model.token_count] * len(keys))
    level1_row1 = builder.images[0].node(1, 1)

    # tree 1 leaf row 0 is read by every key with y <= 0xd, tree 0 level 1 row 1 by every x > 7
    _feed(model, [slot_write(1, 0, 3, SlotData(), inject=[10, 400])])
    bad_leaf = model.token_count
    _feed(model, [node_write(0, 1, 1, level1_row1, inject=[48])])
    bad_node = model.token_count
    _feed(model, [node_write(0, 1, 1, level1_row1)])
    healed_node = model.token_count
    _feed(model, [slot_write(1, 0, 3, SlotData())])
    healed_leaf = model.token_count

    for stamp in (bad_leaf, bad_node, healed_node, healed_leaf):
        answers = model.expect_many(keys, [stamp] * len(keys))
        for key, before, after in zip(keys, clean, answers):
            x, y = key.src_port >> 12, key.dst_port >> 12
            errored = (stamp < healed_leaf and y <= 0xD) or (stamp == bad_node and x > 7)
            want = (2, 1, 0) if errored else before.verdict()
            expect_equal(after.verdict(), want, f"ecc at stamp {stamp} for x={x} y={y}")


def check_write_responses():
    # bit 4 set at cycle 11 by an error whose response was at 10, then a clear accepted in every cycle
    # from 9 to 13, and a second error answered at 20
    for clear_cycle in range(9, 14):
        model = HostWriteModel(cpl_entries=256, exp_entries=128)
        model.response(10, COMPLETION, True, index=5)
        model.clear(clear_cycle, 0x10)
        model.response(20, COMPLETION, True, status_error=True, index=6)
        model.response(21, RECORD, True, index=900)
        model.response(22, READ_DATA, True)
        state = model.state(30)
        kept = clear_cycle <= 11
        expect_equal(state.cpl_wr_err_index, 5 if kept else 6, f"capture with a clear in cycle {clear_cycle}")
        expect_equal(state.irq_status, 0x7B, f"IRQ_STATUS with a clear in cycle {clear_cycle}")
        counts = (state.cmd_count, state.cmd_errors, state.cpl_wr_errors, state.exp_wr_errors, state.read_wr_errors,
                  state.cpl_tail, state.exp_tail, state.exp_wr_err_flow)
        expect_equal(counts, (2, 1, 2, 1, 1, 2, 1, 900), "counters and tails")

    # shown the cycle after they act, and irq follows the enable
    model = HostWriteModel(cpl_entries=256, exp_entries=128)
    model.enable(5, 0x40)
    model.response(10, READ_DATA, False)
    model.response(12, READ_DATA, True)
    model.clear(20, 0x7F, strb=0x2)
    model.clear(25, 0x40)
    expect_equal(model.state(13).irq_status, 0, "bit 6 before the cycle after it is taken")
    expect_equal(model.state(14).irq_status, 0x40, "bit 6 the cycle after it is taken")
    expect_equal(model.irq_changes(), [(-1, 0), (14, 1), (26, 0)], "irq level")


def check_profile_formats():
    rng = random.Random(5)
    slot = SlotData(1, 77, random_key(rng), Lengths(32, 48, 48, 16, 13, 0, 0), PROFILE_ETH)
    expect_equal(SlotData.unpack(slot.pack()), slot, "slot data with a profile")
    expect_equal(slot.pack() >> 393, PROFILE_ETH, "rule profile in data bits 394:393")
    expect_equal(RULE_CODE.width, 405, "rule codeword width")
    raw = slot_write(1, 2, 3, slot).to_bytes()
    expect_equal(int.from_bytes(raw[12:16], "little") >> 17 & 3, PROFILE_ETH, "slot profile in dw3 18:17")
    expect_equal(slot_write(1, 2, 3, slot).slot_data(), slot, "slot payload with a profile")
    expect_equal(Command.from_bytes(raw).profile, PROFILE_ETH, "profile read back from dw3")
    entry = OverflowEntry(1, 9, pack_key(random_key(rng)), pack_key(random_key(rng)), 3)
    expect_equal(OverflowEntry.unpack(entry.pack()), entry, "overflow data with a profile")
    expect_equal(entry.pack() >> 689, 3, "overflow profile in data bits 690:689")
    expect_equal(OVF_CODE.width, 702, "overflow codeword width")
    first, second = ovf_write(4, entry)
    expect_equal(first.to_bytes()[14] >> 1 & 3, 3, "overflow profile in dw3 18:17")
    expect_equal(pack_tuser(64, 0x1234, PROFILE_TUNNEL), 2 << 30 | 64 << 16 | 0x1234, "profile in tuser 31:30")
    expect_equal(unpack_key(pack_key(Key(ctx=5, profile=2)), 2), Key(ctx=5, profile=2), "key with a profile")
    for position, want in ((404, S.OK), (405, S.BAD_INJECT)):
        command = slot_write(0, 0, 0, slot, inject=[position])
        expect_equal(check_command(command, REDUCED, True), want, f"slot injection at {position}")
    for position, want in ((701, S.OK), (702, S.BAD_INJECT)):
        first, second = ovf_write(0, entry, inject=[3, position])
        expect_equal(check_command(first, REDUCED, True, BUILD_COMPLETE, second), want,
                     f"overflow injection at {position}")

    # read-back images hold the profile and the top check bits
    model = Model(REDUCED, inject_en=True)
    _feed(model, [slot_write(1, 2, 3, slot, inject=[404]), *ovf_write(4, entry, inject=[701]),
                  read(1, 12, 2, 3, 0, 0x1000), read(0, 15, 4, 0, 1, 0x2000)])
    state = model.state_at(2)
    slot_image = expect_read(state, model.tokens[2])
    slot_data, slot_status = split_image(slot_image.data)
    expect_equal((slot_data, slot_status), (RULE_CODE.encode(slot.pack()) ^ 1 << 404, 1), "slot read-back image")
    expect_equal(slot_data >> 393 & 3, PROFILE_ETH, "slot read-back profile")
    overflow_image = expect_read(model.state_at(3), model.tokens[3])
    overflow_data, overflow_status = split_image(overflow_image.data)
    expect_equal((len(overflow_image.data), overflow_data, overflow_status),
                 (128, OVF_CODE.encode(entry.pack()) ^ 1 << 701, 1), "overflow read-back image")


def check_profile_compare():
    value = Key(dst_port=80, proto=6)
    lengths = Lengths(dst_port=16, proto=8)
    model = _strict_model()
    leaf = Node(NodeKind.LEAF, 0, 0, 0)
    commands = [node_write(0, 0, 0, leaf), slot_write(0, 0, 0, Rule(10, value, lengths, 0)),
                slot_write(0, 0, 1, Rule(11, value, lengths, 1)),
                slot_write(0, 0, 2, Rule(13, Key(), Lengths(), 3))]
    _feed(model, commands)
    stamp = model.token_count
    for profile, want in ((0, (1, 0, 10)), (1, (1, 0, 11)), (2, (0, 0, 0)), (3, (1, 0, 13))):
        answer = model.expect(value._replace(profile=profile), stamp)
        expect_equal(answer.verdict(), want, f"slot compare of profile {profile}")
    expect_equal(model.expect(Key(profile=2), stamp).verdict(), (0, 0, 0), "profile 2 misses every slot")
    expect_equal(model.expect(Key(profile=3), stamp).verdict(), (1, 0, 13), "match-all slot of profile 3")

    # one value in two profiles is no conflict
    entry = OverflowEntry.of_fields(12, value, Key(dst_port=0xFFFF, proto=0xFF), profile=2)
    _feed(model, ovf_write(0, entry))
    stamp = model.token_count
    for profile, want in ((0, (1, 0, 10)), (1, (1, 0, 11)), (2, (1, 0, 12)), (3, (1, 0, 13))):
        answer = model.expect(value._replace(profile=profile, tclass=3), stamp)
        expect_equal(answer.verdict(), want, f"overflow compare of profile {profile}")

    # a profile split in the root sends each profile to its own leaf row
    split = Node(NodeKind.SPLIT_LEAF, DIM_PROFILE, 1, 2)
    _feed(model, [slot_write(0, 2, 0, Rule(14, value, lengths, 1)), slot_write(0, 3, 0, Rule(15, value, lengths, 3)),
                  slot_write(0, 0, 1), slot_write(0, 0, 0), slot_write(0, 0, 2), node_write(0, 0, 0, split)])
    stamp = model.token_count
    for profile, want in ((0, (0, 0, 0)), (1, (1, 0, 14)), (2, (1, 0, 12)), (3, (1, 0, 15))):
        answer = model.expect(value._replace(profile=profile), stamp)
        expect_equal(answer.verdict(), want, f"profile split, profile {profile}")
        expect_equal(answer.agree, True, f"profile split walk, profile {profile}")


def _profile_splits(builder):
    return [(tree, level, row, node) for tree, image in enumerate(builder.images)
            for (level, row), node in image.nodes.items()
            if node.kind in (NodeKind.SPLIT_NODE, NodeKind.SPLIT_LEAF) and node.dim == DIM_PROFILE]


def check_profile_sets(key_count):
    for kind in ("eth", "tunnel"):
        megaflows = generate_profile(kind, 1, 300).megaflows
        for index, first in enumerate(megaflows):
            for second in megaflows[index + 1:]:
                if megaflows_overlap(first, second):
                    raise Failure(f"{kind}: megaflows {first.flow} and {second.flow} overlap")
        expect_equal({len(megaflow.entries) for megaflow in megaflows}, {1}, f"{kind}: one entry per megaflow")
    eth = generate_profile("eth", 1, 300).megaflows
    tags = {}
    for megaflow in eth:
        tags.setdefault((megaflow.value.ctx, megaflow.value.src_addr, megaflow.value.dst_addr), {})[
            megaflow.value.dst_port] = megaflow.flow
    twins = [flows for flows in tags.values() if 0 in flows and 0x8000 in flows]
    expect_equal(bool(twins) and all(flows[0] != flows[0x8000] for flows in twins), True,
                 "untagged and VID 0 megaflows of one port and MAC pair are distinct flows")

    for seed in (1, 2):
        sets = generate_mixed(seed, 700)
        megaflows = [megaflow for rule_set in sets for megaflow in rule_set.megaflows]
        expect_equal(len({megaflow.flow for megaflow in megaflows}), len(megaflows), "mixed set flow indices")
        # every few megaflows goes to the overflow table, so that its entries hold all three profiles
        overflow = megaflows[len(megaflows) // (2 * REDUCED.ovf_entries)::len(megaflows) // REDUCED.ovf_entries]
        overflow = overflow[:REDUCED.ovf_entries]
        expect_equal({megaflow.profile for megaflow in overflow}, {0, 1, 2}, "profiles in the overflow table")
        in_overflow = {megaflow.flow for megaflow in overflow}
        rules = [rule for megaflow in megaflows if megaflow.flow not in in_overflow for rule in megaflow.entries]
        builder = Builder(REDUCED)
        result = builder.build(rules)
        splits = _profile_splits(builder)
        if not splits:
            raise Failure(f"mixed set {seed}: no node splits on the profile")
        for tree, level, row, node in splits:
            if node.threshold > 3:
                raise Failure(f"mixed set {seed}: profile split at tree {tree} level {level} row {row}: {node}")
        model = _strict_model()
        _feed(model, result.commands)
        for index, megaflow in enumerate(overflow):
            _feed(model, ovf_write(index, overflow_entry(megaflow)))
        placed = [entry[0] for entry in result.placed]
        rng = random.Random(seed)
        keys = traffic(placed, key_count, seed=seed, profiles=(0, 1, 2, 3))
        keys += [key_other_profile(rule, rng) for rule in rng.sample(placed, 200)]
        keys += profile_keys(megaflows, key_count // 2, seed)
        answers = model.expect_many(keys, [model.token_count] * len(keys))
        if any(answer.status == 2 for answer in answers):
            raise Failure(f"mixed set {seed}: error answer from a clean table")
        placed_flows = {rule.flow for rule in placed} | in_overflow
        for megaflow in megaflows:
            probe = key_in_megaflow(megaflow, rng)
            want = (1, 0, megaflow.flow) if megaflow.flow in placed_flows else (0, 0, 0)
            expect_equal(model.expect(probe, model.token_count).verdict(), want, f"mixed set {seed}: {megaflow}")
        hits = {profile: sum(1 for key, answer in zip(keys, answers) if key.profile == profile and answer.status)
                for profile in range(3)}
        expect_equal(all(hits.values()), True, f"mixed set {seed}: hits of every profile {hits}")


def check_full_size(rule_count):
    rules = generate("acl", 7, rule_count, max_flows=FULL.flows).rules
    builder = Builder(FULL)
    result = builder.build(rules)
    model = Model(FULL, strict=True)
    _feed(model, result.commands)
    expect_equal(len(result.unplaced), 0, "full size places every rule")
    placed = [entry[0] for entry in result.placed]
    keys = traffic(placed, 500, seed=7)
    model.expect_many(keys, [model.token_count] * len(keys))
    rng = random.Random(7)
    sample = rng.sample(placed, 200)
    probes = [key_in_rule(rule, rng) for rule in sample]
    for rule, answer in zip(sample, model.expect_many(probes, [model.token_count] * len(probes))):
        expect_equal(answer.verdict(), (1, 0, rule.flow), "full size rule")
    expect_equal(FULL.latency, 45, "full latency")
    expect_equal(REDUCED.latency, 24, "reduced latency")


CHECKS = [
    ("secded", check_secded, {}),
    ("formats", check_formats, {}),
    ("validator", check_validator, {}),
    ("command stream", check_stream, {}),
    ("table 1", check_table1, {}),
    ("generated sets", check_generated, {"key_count": 2000}),
    ("updates", check_updates, {"steps": 200}),
    ("rebuild into spare", check_rebuild, {}),
    ("ecc injection", check_ecc, {}),
    ("write responses", check_write_responses, {}),
    ("full size", check_full_size, {"rule_count": 3000}),
    ("profile formats", check_profile_formats, {}),
    ("profile compare", check_profile_compare, {}),
    ("profile sets", check_profile_sets, {"key_count": 2000}),
]


def main(argv=None):
    parser = argparse.ArgumentParser(description="self-check of the reference model, builder and generators")
    parser.add_argument("names", nargs="*", help="run only checks whose name contains one of these")
    args = parser.parse_args(argv)
    passed = failed = 0
    for name, check, options in CHECKS:
        if args.names and not any(word in name for word in args.names):
            continue
        start = time.time()
        try:
            check(**options)
        except Failure as error:
            failed += 1
            print(f"FAIL {name}: {error}")
            continue
        passed += 1
        print(f"ok   {name} ({time.time() - start:.1f} s)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
