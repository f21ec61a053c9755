from dv.model.commands import Opcode
from dv.model.formats import KEY_WIDTH, pack_key

ROW_W = 11
LEVEL_W = 4
FLOW_W = 16
PROFILE_W = 2
RULE_CW_W = 405
BATCH_LEN_W = 7
SLOT_KIND_W = 3

SLOT_BUBBLE, SLOT_KEY, SLOT_TOKEN, SLOT_SCRUB_RD, SLOT_SCRUB_WR, SLOT_INIT = range(6)
TOKEN_OPS = {Opcode.NODE_WR: 0, Opcode.SLOT_WR: 1, Opcode.OVF_WR: 2, Opcode.MAP_WR: 3,
             Opcode.FENCE: 4, Opcode.READ: 5, Opcode.FLUSH: 6}


def pack_fields(fields):
    """Pack (value, width) pairs, first pair in the most significant bits."""
    word = 0
    for value, width in fields:
        if not 0 <= value < (1 << width):
            raise ValueError(f"{value:#x} does not fit {width} bits")
        word = (word << width) | value
    return word


def unpack_fields(word, names_widths):
    out = {}
    shift = sum(width for _, width in names_widths)
    for name, width in names_widths:
        shift -= width
        out[name] = (word >> shift) & ((1 << width) - 1)
    return out


WALK = (("walking", 1), ("at_leaf", 1), ("row", ROW_W), ("ecc_err", 1), ("err_level", LEVEL_W), ("err_row", ROW_W),
        ("err_uncorrectable", 1))
TREE_RES = (("hit", 1), ("flow", FLOW_W), ("conflict", 1), ("ecc_err", 1), ("err_level", LEVEL_W),
            ("err_row", ROW_W), ("err_slot", 3), ("err_uncorrectable", 1))
SCRUB_CHECK = (("valid", 1), ("single", 8), ("uncorrectable", 8), ("fix", 1), ("fix_slot", 3),
               ("fix_codeword", RULE_CW_W))
KEY_SLOT = (("profile", PROFILE_W), ("key", KEY_WIDTH), ("length", 14), ("tag", 16), ("stamp", 32))
CPL = (("cmd_id", 16), ("status", 8), ("opcode", 7), ("packets", 32), ("bytes", 64), ("batch_held", 1),
       ("batch_abort", 1))
KEY_SLOT_W = sum(width for _, width in KEY_SLOT)


def _token_fields(cpl_tag_w):
    return (("op", 3), ("tree", 4), ("level", LEVEL_W), ("row", ROW_W), ("slot", 3), ("data", RULE_CW_W),
            ("cpl_tag", cpl_tag_w), ("last", 1), ("batch_len", BATCH_LEN_W))


def set_cpl_tag_width(width):
    """The completion tag is sized by the completion buffer, so benches take it from the port width."""
    global CPL_TAG_W, TOKEN, TOKEN_W, PAYLOAD_W
    CPL_TAG_W = width
    TOKEN = _token_fields(width)
    TOKEN_W = sum(field_width for _, field_width in TOKEN)
    PAYLOAD_W = max(TOKEN_W, KEY_SLOT_W)


def fit_token_width(token_w):
    set_cpl_tag_width(token_w - sum(width for name, width in _token_fields(0)))
    if CPL_TAG_W < 1:
        raise ValueError(f"a {token_w}-bit token_t leaves no room for the completion tag")


def fit_slot_width(slot_w):
    payload_w = slot_w - SLOT_KIND_W
    if payload_w < KEY_SLOT_W:
        raise ValueError(f"a {slot_w}-bit slot_t cannot carry a key slot")
    fit_token_width(payload_w)


set_cpl_tag_width(7)


def walk(at_leaf=False, row=0, ecc_err=False, err_level=0, err_row=0, walking=False, err_uncorrectable=False):
    return pack_fields([(int(walking), 1), (int(at_leaf), 1), (row, ROW_W), (int(ecc_err), 1),
                        (err_level, LEVEL_W), (err_row, ROW_W), (int(err_uncorrectable), 1)])


def tree_res(word):
    return unpack_fields(word, TREE_RES)


def token_word(op, tree=0, level=0, row=0, slot=0, data=0, cpl_tag=0, last=1, batch_len=1):
    return pack_fields([(op, 3), (tree, 4), (level, LEVEL_W), (row, ROW_W), (slot, 3), (data, RULE_CW_W),
                        (cpl_tag, CPL_TAG_W), (last, 1), (batch_len, BATCH_LEN_W)])


def token_fields(word):
    return unpack_fields(word, TOKEN)


def slot(kind, payload=0):
    """slot_t: kind over a payload that holds a key slot, a token or an init row in its low bits."""
    return (kind << PAYLOAD_W) | payload


def key_slot(key, length=64, tag=0, stamp=0, profile=0):
    return slot(SLOT_KEY, pack_fields([(profile, PROFILE_W), (pack_key(key), KEY_WIDTH), (length, 14), (tag, 16),
                                       (stamp, 32)]))


def token_slot(word):
    return slot(SLOT_TOKEN, word)


def init_slot(row):
    return slot(SLOT_INIT, row)


def scrub_read_slot(row):
    return slot(SLOT_SCRUB_RD, row)


def scrub_write_slot(word):
    return slot(SLOT_SCRUB_WR, word)


def scrub_check(word):
    return unpack_fields(word, SCRUB_CHECK)


def cpl_fields(word):
    return unpack_fields(word, CPL)
