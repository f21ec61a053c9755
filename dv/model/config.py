from dataclasses import dataclass


@dataclass(frozen=True)
class Config:
    name: str
    lanes: int
    trees: int
    levels: int
    level_rows_max: int
    leaf_rows: int
    leaf_slots: int
    flows: int
    ovf_entries: int
    token_fifo_depth: int
    max_batch: int
    cpl_entries: int
    cmd_buf_entries: int

    def rows(self, level):
        if level == 0:
            return 1
        return min(1 << level, self.level_rows_max)

    @property
    def latency(self):
        return 2 + 2 + 3 * self.levels + 4 + 3 + 1

    @property
    def spare(self):
        return self.trees - 1

    @property
    def reset_live_mask(self):
        return ((1 << self.trees) - 1) & ~(1 << self.spare)

    @property
    def init_rows(self):
        return max(self.leaf_rows, self.level_rows_max, self.flows)


FULL = Config(
    name="full",
    lanes=2,
    trees=9,
    levels=11,
    level_rows_max=1024,
    leaf_rows=1280,
    leaf_slots=8,
    flows=65536,
    ovf_entries=128,
    token_fifo_depth=128,
    max_batch=64,
    cpl_entries=128,
    cmd_buf_entries=128,
)

REDUCED = Config(
    name="reduced",
    lanes=2,
    trees=4,
    levels=4,
    level_rows_max=1024,
    leaf_rows=32,
    leaf_slots=8,
    flows=1024,
    ovf_entries=16,
    token_fifo_depth=32,
    max_batch=16,
    cpl_entries=128,
    cmd_buf_entries=128,
)


def config_of(size):
    """SIZE parameter of the top level: 0 full, 1 reduced."""
    return {0: FULL, 1: REDUCED}[size]
