from dataclasses import dataclass

import numpy as np

from dv.model.formats import DIM_PROFILE, NUM_DIMS


@dataclass(frozen=True)
class Split:
    dim: int
    threshold: int
    left: np.ndarray
    right: np.ndarray
    kicked: np.ndarray

    def score(self):
        return (len(self.kicked), abs(len(self.left) - len(self.right)), self.dim)


def weighted_median(lo, hi):
    """HyperSplit cutpoint on one dimension: the end of the elementary interval at which the
    accumulated rule weight first reaches half; None when the rules give a single interval."""
    bounds = np.unique(np.concatenate([lo, hi + 1]))
    if len(bounds) < 3:
        return None
    edges = bounds[:-1]
    weight = np.searchsorted(np.sort(lo), edges, "right") - np.searchsorted(np.sort(hi + 1), edges, "right")
    cumulative = np.cumsum(weight)
    index = int(np.argmax(2 * cumulative >= cumulative[-1]))
    index = min(index, len(edges) - 2)
    return int(bounds[index + 1] - 1)


def choose_split(ids, lo, hi):
    """Best non-overlap split of rules `ids` (MegaTurbo, section 3.3, Algorithm 1, line 18).

    Every dimension gets its weighted-median cutpoint; rules that straddle it are kicked. The
    dimension with the fewest kicks wins, then the better balance, then the lower code.
    """
    # Rules of different profiles give their containers different meanings, so they are parted on the
    # profile first. The profile is matched exactly and never kicks.
    if lo[ids, DIM_PROFILE].min() != lo[ids, DIM_PROFILE].max():
        dims = (DIM_PROFILE,)
    else:
        dims = range(NUM_DIMS)
    best = None
    for dim in dims:
        rule_lo = lo[ids, dim]
        rule_hi = hi[ids, dim]
        threshold = weighted_median(rule_lo, rule_hi)
        if threshold is None:
            continue
        go_left = rule_hi <= threshold
        go_right = rule_lo > threshold
        if not go_left.any() or not go_right.any():
            continue
        split = Split(dim, threshold, ids[go_left], ids[go_right], ids[~(go_left | go_right)])
        if best is None or split.score() < best.score():
            best = split
    return best
