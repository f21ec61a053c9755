from dataclasses import dataclass

from .commands import CmdStatus, Command, Completion, Opcode
from .config import REDUCED
from .formats import Cause, Result, Status, keys_to_dims, pack_key
from .tables import TableState, token_of
from .validate import BUILD_NOW, TOKEN_OPCODES, check_command
from .walk import walk_tree


class ModelError(Exception):
    pass


@dataclass(frozen=True)
class Expect:
    """Expected answer for one key, with the evidence behind it."""

    status: int
    cause: int
    flow: int
    stamp: int
    linear: tuple
    walk: tuple
    overflow: tuple
    ecc_trees: tuple
    agree: bool
    # overflow entries that fail the lookup check and those that a scrub must mark first (BadEntry), and
    # the overflow hits once every correctable entry is corrected
    overflow_rows: tuple = ()
    overflow_fixed: tuple = ()
    overflow_hidden: tuple = ()
    # rules in force and overflow entries that match the key, so two when a flow sits in two trees
    matches: int = 0

    def verdict(self):
        return (self.status, self.cause, self.flow)

    def result(self, tag=0):
        return Result(self.status, self.cause, self.flow, tag, self.stamp)

    def tdata(self, tag=0):
        return self.result(tag).pack()

    def __str__(self):
        name = {0: "miss", 1: "hit", 2: "error"}[self.status]
        text = f"{name} cause={self.cause} flow={self.flow} at stamp {self.stamp}"
        if not self.agree:
            text += f" (linear {self.linear} but walk {self.walk})"
        return text


def classify(flows, ecc, overflow_ecc):
    if ecc:
        return Status.ERROR, Cause.ECC, 0
    if overflow_ecc:
        return Status.ERROR, Cause.OVF_ECC, 0
    if not flows:
        return Status.MISS, Cause.NONE, 0
    if len(flows) == 1:
        return Status.HIT, Cause.NONE, next(iter(flows))
    return Status.ERROR, Cause.CONFLICT, 0


class _LaneCursor:
    def __init__(self, cfg):
        self.state = TableState(cfg)
        self.position = 0
        self.undo = []


class Model:
    """Transaction-level model: command stream in, expected completions and key answers out.

    oracle="linear" answers from a linear search over the valid slots of live trees (the reference);
    oracle="walk" answers from the tree walk alone, for tables that are not kept consistent.
    """

    def __init__(self, cfg=REDUCED, build=BUILD_NOW, inject_en=False, cpl_size_log2=8,
                 root_checked=True, oracle="linear", strict=False, ovf_check="secded"):
        if oracle not in ("linear", "walk"):
            raise ValueError("oracle is 'linear' or 'walk'")
        if ovf_check not in ("secded", "parity"):
            raise ValueError("ovf_check is 'secded' or 'parity'")
        self.ovf_check = ovf_check
        self.cfg = cfg
        self.build = build
        self.inject_en = inject_en
        self.cpl_size_log2 = cpl_size_log2
        self.root_checked = root_checked
        self.oracle = oracle
        self.strict = strict
        self.tokens = []
        self.completions = []
        # token index of each completion whose command issued a token, else None
        self.positions = []
        self.rejected = 0
        self._ovf_first = None
        self._previous_ovf_wr = False
        self._batch = []
        self._batch_tokens = 0
        self._batch_failed = False
        self._cursors = {}

    # command stream

    def submit(self, entry, bus_error=False):
        """Feed one 64-byte ring entry (bytes or Command) in ring order; returns the completions it resolves.

        bus_error marks an entry whose fetch returned an error response on either beat.
        """
        command = entry if isinstance(entry, Command) else Command.from_bytes(bytes(entry))
        follows_ovf_wr = self._previous_ovf_wr
        self._previous_ovf_wr = command.opcode == Opcode.OVF_WR and not bus_error
        if self._ovf_first is not None:
            (first, first_error), self._ovf_first = self._ovf_first, None
            return self._resolve(first, command, bus_error=first_error or bus_error)
        if bus_error:
            return self._resolve(command, None, bus_error=True)
        if command.opcode == Opcode.OVF_WR and self.build.pair_overflow:
            self._ovf_first = (command, False)
            return []
        return self._resolve(command, None, follows_ovf_wr=follows_ovf_wr)

    def submit_all(self, entries):
        out = []
        for entry in entries:
            out.extend(self.submit(entry))
        return out

    def _complete(self, command, status):
        index = len(self.completions)
        phase = 1 ^ ((index >> self.cpl_size_log2) & 1)
        if status == CmdStatus.BUS_ERROR:
            cmd_id, opcode = 0, 0
        else:
            cmd_id, opcode = command.cmd_id, command.opcode & 0x7F
        completion = Completion(cmd_id, int(status), opcode, phase)
        self.completions.append(completion)
        self.positions.append(None)
        if status != CmdStatus.OK:
            self.rejected += 1
        return completion

    def _resolve(self, command, second, follows_ovf_wr=False, bus_error=False):
        batch_tokens = self._batch_tokens if self.build.batches else None
        status = check_command(command, self.cfg, self.inject_en, self.build, second,
                               follows_ovf_wr=follows_ovf_wr, bus_error=bus_error, batch_tokens=batch_tokens)
        issues = command.opcode in TOKEN_OPCODES and status == CmdStatus.OK
        out = []

        if not self.build.batches:
            out.append(self._complete(command, status))
            if issues:
                self._issue(command, second)
            return out

        # a failed fetch is taken as if its chain flag were set, so that no part of its batch commits
        chain = bool(command.chain) or bus_error

        if self._batch_failed:
            out.append(self._complete(command, CmdStatus.BUS_ERROR if bus_error else CmdStatus.BATCH_ABORTED))
            self._batch_failed = chain
            return out

        if status != CmdStatus.OK:
            for held, _ in self._batch:
                out.append(self._complete(held, CmdStatus.BATCH_ABORTED))
            out.append(self._complete(command, status))
            self._batch, self._batch_tokens = [], 0
            self._batch_failed = chain
            return out

        self._batch.append((command, second))
        self._batch_tokens += issues
        if chain:
            return out
        for held, held_second in self._batch:
            out.append(self._complete(held, CmdStatus.OK))
            if held.opcode in TOKEN_OPCODES:
                self._issue(held, held_second)
        self._batch, self._batch_tokens = [], 0
        return out

    def _issue(self, command, second):
        self.positions[-1] = len(self.tokens)
        self.tokens.append(token_of(command, second))

    @property
    def token_count(self):
        return len(self.tokens)

    # table history

    def state_at(self, stamp, lane=0):
        if not 0 <= stamp <= len(self.tokens):
            raise ModelError(f"stamp {stamp} outside the {len(self.tokens)} tokens the model has seen")
        cursor = self._cursors.get(lane)
        if cursor is None:
            cursor = self._cursors[lane] = _LaneCursor(self.cfg)
        while cursor.position < stamp:
            cursor.undo.append(cursor.state.apply(self.tokens[cursor.position]))
            cursor.position += 1
        while cursor.position > stamp:
            cursor.state.revert(cursor.undo.pop())
            cursor.position -= 1
        return cursor.state

    def rules_in_force(self, stamp, lane=0):
        state = self.state_at(stamp, lane)
        index = state.in_force()[0]
        return [(*state.slot_location(int(i)), state.slot_data[int(i)].rule()) for i in index]

    # key answers

    def expect(self, key, stamp, lane=0):
        return self.expect_many([key], [stamp], lane)[0]

    def expect_many(self, keys, stamps, lane=0):
        if len(keys) != len(stamps):
            raise ValueError("one stamp per key")
        order = sorted(range(len(keys)), key=lambda i: stamps[i])
        out = [None] * len(keys)
        position = 0
        while position < len(order):
            stamp = stamps[order[position]]
            group = []
            while position < len(order) and stamps[order[position]] == stamp:
                group.append(order[position])
                position += 1
            answers = self._answer([keys[i] for i in group], stamp, lane)
            for i, answer in zip(group, answers):
                out[i] = answer
        return out

    def _answer(self, keys, stamp, lane):
        state = self.state_at(stamp, lane)
        _, values, masks, flows = state.in_force()
        dims = keys_to_dims(keys)
        linear = []
        counts = []
        chunk = max(1, 4_000_000 // max(1, values.size))
        for first in range(0, len(keys), chunk):
            block = dims[first:first + chunk, None, :]
            hit = ((block & masks[None]) == values[None]).all(axis=2)
            linear.extend(set(int(f) for f in flows[row]) for row in hit)
            counts.extend(int(count) for count in hit.sum(axis=1))

        live = [tree for tree in range(self.cfg.trees) if state.is_live(tree)]
        view = state.overflow_view(self.ovf_check)
        stored = [entry for entry in view.stored if entry.valid]
        corrected = [entry for entry in view.corrected if entry.valid] if view.failing else stored
        overflow_ecc = bool(view.failing)
        answers = []
        for key, key_linear, key_count, key_dim in zip(keys, linear, counts, dims):
            packed = pack_key(key) if stored or corrected else 0
            profile = getattr(key, "profile", 0)
            overflow_hits = [entry.flow for entry in stored if entry.hits(packed, profile)]
            overflow = set(overflow_hits)
            fixed = overflow if corrected is stored else set(
                entry.flow for entry in corrected if entry.hits(packed, profile))
            walks = [walk_tree(state, tree, key_dim, self.root_checked) for tree in live]
            tree_walked = set(flow for walk in walks for flow in walk.flows)
            walked = tree_walked | overflow
            ecc_trees = tuple(walk.tree for walk in walks if walk.ecc)
            agree = walked == key_linear | overflow and not any(walk.illegal for walk in walks)
            flows = key_linear | overflow if self.oracle == "linear" else walked
            status, cause, flow = classify(flows, bool(ecc_trees), overflow_ecc)
            answer = Expect(int(status), int(cause), flow, stamp, tuple(sorted(key_linear)),
                            tuple(sorted(tree_walked)), tuple(sorted(overflow)), ecc_trees, agree,
                            view.failing, tuple(sorted(fixed)), view.hidden, key_count + len(overflow_hits))
            if self.strict and not agree:
                raise ModelError(f"tree walk disagrees with linear search for {key}: {answer}")
            answers.append(answer)
        return answers

    def check(self, key, tdata, tag=None, lane=0):
        """Compare one result word with the model at the result's own stamp; returns a message or None."""
        got = Result.unpack(tdata)
        if got.stamp > len(self.tokens):
            return f"result stamp {got.stamp} is beyond the {len(self.tokens)} tokens issued"
        want = self.expect(key, got.stamp, lane)
        problems = []
        if got.verdict() != want.verdict():
            problems.append(f"expected {want}")
        if got.pad:
            problems.append("bits [7:6] not zero")
        if tag is not None and got.tag != tag:
            problems.append(f"tag {got.tag} but key carried {tag}")
        if problems:
            return f"lane {lane} key {key}: got {got}; " + "; ".join(problems)
        return None

