from .commands import CmdStatus, Command, Opcode, fence, flush, map_write, node_write, nop, ovf_write, read, slot_write
from .formats import Key, Lengths, Node, NodeKind, OverflowEntry, Rule, SlotData

S = CmdStatus


def _with(command, dword, bit):
    command.extra |= 1 << (32 * dword + bit)
    return command


def _inject(command, count, position0, position1):
    command.inject_count, command.inject_pos0, command.inject_pos1 = count, position0, position1
    return command


def validator_cases():
    """(name, command, inject_en, status) for the reduced configuration and the current build."""
    split = Node(NodeKind.SPLIT_NODE, 9, 0x7FFF, 0)
    leaf = Node(NodeKind.LEAF, 0, 0, 3)
    rule = Rule(5, Key(src_port=0x5000), Lengths(src_port=4))
    cases = [
        ("nop", nop(), False, S.OK),
        ("nop chained", Command(Opcode.NOP, chain=1), False, S.BAD_BATCH),
        ("reserved before chain", _with(Command(Opcode.NOP, chain=1), 0, 9), False, S.RESERVED),
        ("nop reserved dw0", _with(nop(), 0, 9), False, S.RESERVED),
        ("nop tree field", Command(Opcode.NOP, tree=1), False, S.RESERVED),
        ("undefined opcode", Command(0x09), False, S.BAD_OPCODE),
        ("opcode 0xff", Command(0xFF, tree=15), False, S.BAD_OPCODE),
        ("lone overflow mask", Command(Opcode.OVF_MASK), False, S.BAD_OPCODE),
        ("undefined opcode chained", Command(0x09, chain=1), False, S.BAD_OPCODE),
        ("overflow write", ovf_write(3, OverflowEntry(1, 7, 1, 1))[0], False, S.NOT_SUPPORTED),
        ("overflow write reserved", _with(ovf_write(3, OverflowEntry(1, 7, 1, 1))[0], 1, 0), False,
         S.NOT_SUPPORTED),
        ("overflow write chained", ovf_write(3, OverflowEntry(1, 7, 1, 1), chain=1)[0], False, S.NOT_SUPPORTED),
        ("root split", node_write(0, 0, 0, split), False, S.OK),
        ("node slot field", Command(Opcode.NODE_WR, slot=1), False, S.RESERVED),
        ("node flow field", Command(Opcode.NODE_WR, flow=1), False, S.RESERVED),
        ("node dw5 bit 2", _with(node_write(0, 1, 0, leaf), 5, 2), False, S.RESERVED),
        ("node dw6", _with(node_write(0, 1, 0, leaf), 6, 0), False, S.RESERVED),
        ("reserved before tree", _with(node_write(4, 1, 0, leaf), 1, 28), False, S.RESERVED),
        ("node tree 4", node_write(4, 1, 0, leaf), False, S.BAD_TREE),
        ("node level 5", node_write(0, 5, 0, leaf), False, S.BAD_LEVEL),
        ("tree before level", node_write(7, 9, 0, leaf), False, S.BAD_TREE),
        ("root row 1", node_write(0, 0, 1, leaf), False, S.BAD_ROW),
        ("level 1 row 2", node_write(0, 1, 2, leaf), False, S.BAD_ROW),
        ("level 4 row 15", node_write(0, 4, 15, leaf), False, S.OK),
        ("level 4 row 16", node_write(0, 4, 16, leaf), False, S.BAD_ROW),
        ("empty with dim", node_write(0, 1, 0, Node(NodeKind.EMPTY, 1, 0, 0)), False, S.BAD_NODE),
        ("empty with child", node_write(0, 1, 0, Node(NodeKind.EMPTY, 0, 0, 1)), False, S.BAD_NODE),
        ("empty with threshold", node_write(0, 1, 0, Node(NodeKind.EMPTY, 0, 1, 0)), False, S.BAD_NODE),
        ("empty", node_write(0, 1, 0, Node()), False, S.OK),
        ("leaf with dim", node_write(0, 1, 0, Node(NodeKind.LEAF, 1, 0, 0)), False, S.BAD_NODE),
        ("leaf with threshold", node_write(0, 1, 0, Node(NodeKind.LEAF, 0, 0x80, 0)), False, S.BAD_NODE),
        ("leaf at last level", node_write(0, 4, 3, Node(NodeKind.LEAF, 0, 0, 7)), False, S.OK),
        ("split node dim 13", node_write(0, 1, 0, Node(NodeKind.SPLIT_NODE, 13, 0, 0)), False, S.BAD_NODE),
        ("ctx threshold max", node_write(0, 1, 0, Node(NodeKind.SPLIT_LEAF, 0, 0xFFFFFFFF, 0)), False, S.OK),
        ("leaf dim 13", node_write(0, 1, 0, Node(NodeKind.LEAF, 13, 0, 0)), False, S.BAD_NODE),
        ("split dim 15", node_write(0, 1, 0, Node(NodeKind.SPLIT_LEAF, 15, 0, 0)), False, S.BAD_NODE),
        ("proto threshold 0x100", node_write(0, 1, 0, Node(NodeKind.SPLIT_LEAF, 11, 0x100, 0)), False, S.BAD_NODE),
        ("proto threshold 0xff", node_write(0, 1, 0, Node(NodeKind.SPLIT_LEAF, 11, 0xFF, 0)), False, S.OK),
        ("port threshold 0x10000", node_write(0, 1, 0, Node(NodeKind.SPLIT_LEAF, 10, 0x10000, 0)), False, S.BAD_NODE),
        ("split node last level", node_write(0, 4, 0, Node(NodeKind.SPLIT_NODE, 0, 0, 0)), False, S.BAD_NODE),
        ("split leaf last level", node_write(0, 4, 0, Node(NodeKind.SPLIT_LEAF, 0, 0, 30)), False, S.OK),
        ("leaf child 31", node_write(0, 2, 0, Node(NodeKind.LEAF, 0, 0, 31)), False, S.OK),
        ("leaf child 32", node_write(0, 2, 0, Node(NodeKind.LEAF, 0, 0, 32)), False, S.BAD_CHILD),
        ("split leaf child 31", node_write(0, 2, 0, Node(NodeKind.SPLIT_LEAF, 0, 0, 31)), False, S.BAD_CHILD),
        ("split node child 14", node_write(0, 3, 0, Node(NodeKind.SPLIT_NODE, 0, 0, 14)), False, S.OK),
        ("split node child 15", node_write(0, 3, 0, Node(NodeKind.SPLIT_NODE, 0, 0, 15)), False, S.BAD_CHILD),
        ("root split child 1", node_write(0, 0, 0, Node(NodeKind.SPLIT_NODE, 0, 0, 1)), False, S.BAD_CHILD),
        ("node before child", node_write(0, 3, 0, Node(NodeKind.SPLIT_NODE, 14, 0, 15)), False, S.BAD_NODE),
        ("inject disabled", node_write(0, 0, 0, split, inject=[3]), False, S.BAD_INJECT),
        ("inject enabled", node_write(0, 0, 0, split, inject=[55]), True, S.OK),
        ("inject two", node_write(0, 0, 0, split, inject=[0, 55]), True, S.OK),
        ("inject past node codeword", node_write(0, 0, 0, split, inject=[56]), True, S.BAD_INJECT),
        ("inject twice one bit", node_write(0, 0, 0, split, inject=[7, 7]), True, S.OK),
        ("unselected position 1", _inject(node_write(0, 0, 0, split), 1, 3, 1023), True, S.OK),
        ("unselected positions", _inject(node_write(0, 0, 0, split), 0, 1023, 1023), False, S.OK),
        ("selected position 1", _inject(node_write(0, 0, 0, split), 2, 3, 56), True, S.BAD_INJECT),
        ("inject count 3", Command(Opcode.NODE_WR, inject_count=3), True, S.BAD_INJECT),
        ("child before inject", node_write(0, 2, 0, Node(NodeKind.LEAF, 0, 0, 40), inject=[1]), False, S.BAD_CHILD),
        ("node chained", node_write(0, 0, 0, split, chain=1), False, S.OK),
        ("inject before chain", node_write(0, 0, 0, split, chain=1, inject=[1]), False, S.BAD_INJECT),
        ("tree before chain", node_write(4, 0, 0, split, chain=1), False, S.BAD_TREE),
        ("slot write", slot_write(1, 31, 7, rule), False, S.OK),
        ("slot inject twice one bit", slot_write(1, 31, 7, rule, inject=[400, 400]), True, S.OK),
        ("slot clear", slot_write(1, 31, 7), False, S.OK),
        ("slot tree 4", slot_write(4, 0, 0, rule), False, S.BAD_TREE),
        ("slot level 1", Command(**{**slot_write(0, 0, 0, rule).__dict__, "level": 1}), False, S.BAD_LEVEL),
        ("slot row 32", slot_write(0, 32, 0, rule), False, S.BAD_ROW),
        ("slot lane bit", Command(**{**slot_write(0, 0, 0, rule).__dict__, "lane": 1}), False, S.RESERVED),
        ("slot byte 63", _with(slot_write(0, 0, 0, rule), 15, 24), False, S.RESERVED),
        ("slot dw3 bit 17", _with(slot_write(0, 0, 0, rule), 3, 17), False, S.RESERVED),
        ("ctx length 33", slot_write(0, 0, 0, Rule(1, Key(), Lengths(ctx=33))), False, S.BAD_PREFIX),
        ("src length 129", slot_write(0, 0, 0, Rule(1, Key(), Lengths(src_addr=129))), False, S.BAD_PREFIX),
        ("tclass length 9", slot_write(0, 0, 0, Rule(1, Key(), Lengths(tclass=9))), False, S.BAD_PREFIX),
        ("full lengths", slot_write(0, 0, 0, Rule(1, Key(), Lengths(32, 128, 128, 16, 16, 8, 8))), False, S.OK),
        ("prefix on cleared slot", slot_write(0, 0, 0, SlotData(0, 0, Key(), Lengths(dst_port=17))), False,
         S.BAD_PREFIX),
        ("flow 1023", slot_write(0, 0, 0, Rule(1023, Key(), Lengths())), False, S.OK),
        ("flow 1024", slot_write(0, 0, 0, Rule(1024, Key(), Lengths())), False, S.BAD_FLOW),
        ("flow 1024 not valid", slot_write(0, 0, 0, SlotData(0, 1024)), False, S.OK),
        ("slot inject 402", slot_write(0, 0, 0, rule, inject=[402]), True, S.OK),
        ("slot inject 403", slot_write(0, 0, 0, rule, inject=[1, 403]), True, S.BAD_INJECT),
        ("slot chained", slot_write(0, 0, 0, rule, chain=1), False, S.OK),
        ("fence", fence(), False, S.OK),
        ("fence chained", Command(Opcode.FENCE, chain=1), False, S.BAD_BATCH),
        ("fence tree field", Command(Opcode.FENCE, tree=1), False, S.RESERVED),
        ("fence reserved before chain", _with(Command(Opcode.FENCE, chain=1), 4, 0), False, S.RESERVED),
        ("map write", map_write(0b0111), False, S.OK),
        ("map write chained", map_write(0b1011, chain=1), False, S.OK),
        ("map write all trees", map_write(0b1111), False, S.OK),
        ("map write none", map_write(0), False, S.OK),
        ("map write tree 4", map_write(0b10111), False, S.BAD_TREE),
        ("map write tree 8", map_write(0x100), False, S.BAD_TREE),
        ("map write dw4 bit 9", _with(map_write(0b0111), 4, 9), False, S.RESERVED),
        ("map write slot field", Command(**{**map_write(0b0111).__dict__, "slot": 2}), False, S.RESERVED),
        ("reserved before map tree", _with(map_write(0x1F0), 5, 0), False, S.RESERVED),
        ("flush", flush(3), False, S.OK),
        ("flush flow 1024", flush(1024), False, S.BAD_FLOW),
        ("flush chained", Command(Opcode.FLUSH, chain=1, flow=3), False, S.BAD_BATCH),
        ("read", read(0, 1, 1, 0, 1, 0x1000), False, S.NOT_SUPPORTED),
        ("read unaligned", read(0, 1, 1, 0, 1, 0x1010), False, S.NOT_SUPPORTED),
        ("read chained", Command(**{**read(0, 1, 1, 0, 1, 0x1000).__dict__, "chain": 1}), False, S.NOT_SUPPORTED),
    ]
    return cases


def complete_build_cases():
    """(name, command, inject_en, status) for the complete block."""
    leaf = Node(NodeKind.LEAF, 0, 0, 3)
    return [
        ("nop chained", Command(Opcode.NOP, chain=1), False, S.BAD_BATCH),
        ("fence chained", Command(Opcode.FENCE, chain=1), False, S.BAD_BATCH),
        ("reserved before chain", _with(Command(Opcode.NOP, chain=1), 0, 9), False, S.RESERVED),
        ("node chained", node_write(0, 1, 0, leaf, chain=1), False, S.OK),
        ("inject before chain", node_write(0, 1, 0, leaf, chain=1, inject=[1]), False, S.BAD_INJECT),
        ("fence", fence(), False, S.OK),
        ("flush flow 1024", flush(1024), False, S.BAD_FLOW),
        ("flush", flush(1023), False, S.OK),
        ("map write", map_write(0b0111), False, S.OK),
        ("map write tree 4", map_write(0b10111), False, S.BAD_TREE),
        ("read node", read(0, 4, 15, 0, 1, 0x1000), False, S.OK),
        ("read leaf", read(0, 12, 31, 7, 0, 0x1000), False, S.OK),
        ("read level 5", read(0, 5, 0, 0, 0, 0x1000), False, S.BAD_LEVEL),
        ("read leaf row 32", read(0, 12, 32, 0, 0, 0x1000), False, S.BAD_ROW),
        ("read overflow 15", read(0, 15, 15, 0, 0, 0x1000), False, S.OK),
        ("read overflow 16", read(0, 15, 16, 0, 0, 0x1000), False, S.BAD_ROW),
        ("read unaligned", read(0, 1, 1, 0, 1, 0x1010), False, S.RESERVED),
        ("read chained", Command(**{**read(0, 1, 1, 0, 1, 0x1000).__dict__, "chain": 1}), False, S.BAD_BATCH),
    ]


def sequence_cases():
    """(name, [(entry, bus_error)], [(cmd_id, status, opcode)]) whose outcome depends on ring order.

    For the current build, in which every ring entry is a command of its own and batches are built.
    """
    first, second = ovf_write(3, OverflowEntry(1, 7, 1, 1), cmd_id=11)
    mask = Command(Opcode.OVF_MASK, 12)
    leaf = node_write(0, 1, 0, Node(NodeKind.LEAF, 0, 0, 3), cmd_id=13)
    garbage = Command(0xFF, 0x77, 1, tree=15, extra=1 << 300)
    chained_first = ovf_write(3, OverflowEntry(1, 7, 1, 1), cmd_id=11, chain=1)[0]

    def chained(cmd_id):
        return slot_write(0, 2, cmd_id % 8, cmd_id=cmd_id, chain=1)

    return [
        ("overflow pair", [(first, False), (second, False)],
         [(11, S.NOT_SUPPORTED, Opcode.OVF_WR), (0, S.NOT_SUPPORTED, Opcode.OVF_MASK)]),
        ("overflow mask after nop", [(nop(14), False), (mask, False)],
         [(14, S.OK, Opcode.NOP), (12, S.BAD_OPCODE, Opcode.OVF_MASK)]),
        ("second overflow mask", [(first, False), (mask, False), (mask, False)],
         [(11, S.NOT_SUPPORTED, Opcode.OVF_WR), (12, S.NOT_SUPPORTED, Opcode.OVF_MASK),
          (12, S.BAD_OPCODE, Opcode.OVF_MASK)]),
        ("overflow write then node", [(first, False), (leaf, False)],
         [(11, S.NOT_SUPPORTED, Opcode.OVF_WR), (13, S.OK, Opcode.NODE_WR)]),
        ("bus error on a good write", [(leaf, True), (nop(15), False), (nop(16), False)],
         [(0, S.BUS_ERROR, 0), (15, S.BATCH_ABORTED, Opcode.NOP), (16, S.OK, Opcode.NOP)]),
        ("bus error on garbage", [(garbage, True)], [(0, S.BUS_ERROR, 0)]),
        ("bus error before overflow mask", [(first, True), (mask, False), (mask, False)],
         [(0, S.BUS_ERROR, 0), (12, S.BATCH_ABORTED, Opcode.OVF_MASK), (12, S.BAD_OPCODE, Opcode.OVF_MASK)]),
        ("bus error on overflow mask", [(first, False), (mask, True), (leaf, False), (leaf, False)],
         [(11, S.NOT_SUPPORTED, Opcode.OVF_WR), (0, S.BUS_ERROR, 0), (13, S.BATCH_ABORTED, Opcode.NODE_WR),
          (13, S.OK, Opcode.NODE_WR)]),
        ("batch of three", [(chained(20), False), (chained(21), False), (slot_write(0, 2, 0, cmd_id=22), False)],
         [(20, S.OK, Opcode.SLOT_WR), (21, S.OK, Opcode.SLOT_WR), (22, S.OK, Opcode.SLOT_WR)]),
        ("batch ended by a fence", [(chained(23), False), (map_write(0b0111, 24, 1), False), (fence(25), False)],
         [(23, S.OK, Opcode.SLOT_WR), (24, S.OK, Opcode.MAP_WR), (25, S.OK, Opcode.FENCE)]),
        ("batch ended by a nop", [(chained(26), False), (nop(27), False)],
         [(26, S.OK, Opcode.SLOT_WR), (27, S.OK, Opcode.NOP)]),
        ("batch failed in the middle",
         [(chained(28), False), (slot_write(0, 32, 0, cmd_id=29, chain=1), False), (chained(30), False),
          (leaf, False), (nop(31), False)],
         [(28, S.BATCH_ABORTED, Opcode.SLOT_WR), (29, S.BAD_ROW, Opcode.SLOT_WR),
          (30, S.BATCH_ABORTED, Opcode.SLOT_WR), (13, S.BATCH_ABORTED, Opcode.NODE_WR), (31, S.OK, Opcode.NOP)]),
        ("batch failed by its last command", [(chained(32), False), (slot_write(4, 0, 0, cmd_id=33), False)],
         [(32, S.BATCH_ABORTED, Opcode.SLOT_WR), (33, S.BAD_TREE, Opcode.SLOT_WR)]),
        ("chained nop", [(Command(Opcode.NOP, 34, 1), False), (leaf, False)],
         [(34, S.BAD_BATCH, Opcode.NOP), (13, S.BATCH_ABORTED, Opcode.NODE_WR)]),
        ("chained fence", [(chained(35), False), (Command(Opcode.FENCE, 36, 1), False), (leaf, False)],
         [(35, S.BATCH_ABORTED, Opcode.SLOT_WR), (36, S.BAD_BATCH, Opcode.FENCE),
          (13, S.BATCH_ABORTED, Opcode.NODE_WR)]),
        ("chained overflow write", [(chained_first, False), (second, False), (leaf, False)],
         [(11, S.NOT_SUPPORTED, Opcode.OVF_WR), (0, S.BATCH_ABORTED, Opcode.OVF_MASK), (13, S.OK, Opcode.NODE_WR)]),
        ("bus error in a batch", [(chained(37), False), (chained(38), True), (chained(39), False), (leaf, False),
                                  (nop(17), False)],
         [(37, S.BATCH_ABORTED, Opcode.SLOT_WR), (0, S.BUS_ERROR, 0), (39, S.BATCH_ABORTED, Opcode.SLOT_WR),
          (13, S.BATCH_ABORTED, Opcode.NODE_WR), (17, S.OK, Opcode.NOP)]),
        ("bus errors back to back", [(leaf, True), (nop(18), True), (nop(19), False), (leaf, False)],
         [(0, S.BUS_ERROR, 0), (0, S.BUS_ERROR, 0), (19, S.BATCH_ABORTED, Opcode.NOP), (13, S.OK, Opcode.NODE_WR)]),
        ("largest batch", [(chained(40 + i), False) for i in range(15)] + [(slot_write(0, 2, 1, cmd_id=55), False)],
         [(40 + i, S.OK, Opcode.SLOT_WR) for i in range(15)] + [(55, S.OK, Opcode.SLOT_WR)]),
        ("batch one token too long",
         [(chained(60 + i), False) for i in range(16)] + [(slot_write(0, 2, 1, cmd_id=76), False), (nop(77), False)],
         [(60 + i, S.BATCH_ABORTED, Opcode.SLOT_WR) for i in range(16)]
         + [(76, S.BATCH_TOO_LONG, Opcode.SLOT_WR), (77, S.OK, Opcode.NOP)]),
        ("fence one token too long", [(chained(80 + i), False) for i in range(16)] + [(fence(96), False)],
         [(80 + i, S.BATCH_ABORTED, Opcode.SLOT_WR) for i in range(16)] + [(96, S.BATCH_TOO_LONG, Opcode.FENCE)]),
        ("nop after the largest batch", [(chained(100 + i), False) for i in range(16)] + [(nop(116), False)],
         [(100 + i, S.OK, Opcode.SLOT_WR) for i in range(16)] + [(116, S.OK, Opcode.NOP)]),
    ]
