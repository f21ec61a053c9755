from .commands import (
    CmdStatus,
    Command,
    Completion,
    Opcode,
    encode_stream,
    fence,
    flush,
    map_write,
    node_write,
    nop,
    ovf_write,
    read,
    slot_write,
)
from .config import FULL, REDUCED, Config, config_of
from .formats import (
    Cause,
    DIM_MAX,
    DIM_NAMES,
    DIM_PROFILE,
    DIMS,
    EMPTY_NODE,
    EMPTY_SLOT,
    FIELD_NAMES,
    FIELD_WIDTHS,
    Key,
    Lengths,
    NUM_DIMS,
    PROFILE_ETH,
    PROFILE_IP,
    PROFILE_MAX,
    PROFILE_NAMES,
    PROFILE_TUNNEL,
    Node,
    NodeKind,
    OverflowEntry,
    Result,
    Rule,
    SlotData,
    Status,
    key_dims,
    pack_key,
    pack_lengths,
    pack_tuser,
    unpack_key,
    unpack_lengths,
)
from .model import Expect, Model, ModelError, classify
from .secded import NODE_CODE, OVF_CODE, RULE_CODE, EccState, Secded
from .tables import TableState, Token, token_of
from .validate import BUILD_COMPLETE, BUILD_NOW, Build, check_command
from .walk import walk_tree
