# =============================================================================
# nt_ref_mlse.py : block-parallel four-state sequence detector
# =============================================================================

from dataclasses import dataclass

import numpy as np

BM_SHIFT = 3
BM_WIDTH = 8
BM_ROUND = 1 << (BM_SHIFT - 1)
BM_MAX = (1 << BM_WIDTH) - 1


def mlse_feedback(coef):
    """F_MLSE(p) = rnd(a L(p) / 2^8), half away from zero."""
    out = []
    for level in coef.level:
        product = coef.a * level
        if product < 0:
            out.append((product + 127) >> 8)
        else:
            out.append((product + 128) >> 8)
    return np.array(out, dtype=np.int64)


def expected_values(coef):
    """E(p, q) = L(q) + F_MLSE(p), indexed [p, q]."""
    level = np.array(coef.level, dtype=np.int64)
    return mlse_feedback(coef)[:, None] + level[None, :]


def branch_metrics(y, coef):
    """BM(n, p, q) for every symbol of a word, shape (n, 4, 4)."""
    y = np.asarray(y, dtype=np.int64)
    distance = np.abs(y[:, None, None] - expected_values(coef)[None, :, :])
    return np.minimum(((distance + BM_ROUND) >> BM_SHIFT) ** 2, BM_MAX)


def min_plus(left, right):
    """(A x C)(p, q) = min_r A(p, r) + C(r, q) with the lowest argmin r."""
    total = left[..., :, :, None] + right[..., None, :, :]
    return total.min(axis=-2), total.argmin(axis=-2)


@dataclass
class BlockWord:
    matrices: np.ndarray
    argmins: list


def block_tree(metrics, block):
    """Block matrices and per-level argmins of one word."""
    count = metrics.shape[0] // block
    current = metrics.reshape(count, block, 4, 4)
    argmins = []
    while current.shape[1] > 1:
        current, argmin = min_plus(current[:, 0::2], current[:, 1::2])
        argmins.append(argmin)
    return BlockWord(current[:, 0], argmins)


def decide_word(word, previous_last, next_first, block):
    """Decisions of every block of a word from its 48-symbol windows."""
    matrices = word.matrices
    count = matrices.shape[0]
    blocks = np.arange(count)
    before = np.concatenate((previous_last[None], matrices[:-1]))
    after = np.concatenate((matrices[1:], next_first[None]))

    # Warm-up, block and tail steps
    start = before.min(axis=1)
    total = start[:, :, None] + matrices
    block_end = total.min(axis=1)
    block_arg = total.argmin(axis=1)
    total = block_end[:, :, None] + after
    window_end = total.min(axis=1)
    tail_arg = total.argmin(axis=1)

    # Trace-back
    end_state = window_end.argmin(axis=1)
    last = tail_arg[blocks, end_state]
    first = block_arg[blocks, last]

    # Expansion through the stored argmins, top level first
    decisions = np.zeros((count, block), dtype=np.int64)
    decisions[:, block - 1] = last
    for level in range(len(word.argmins), 0, -1):
        span = 1 << level
        argmin = word.argmins[level - 1]
        for node in range(block // span):
            left = first if node == 0 else decisions[:, node * span - 1]
            right = decisions[:, (node + 1) * span - 1]
            decisions[:, node * span + span // 2 - 1] = argmin[blocks, node,
                                                               left, right]
    return decisions.reshape(-1)


class WordTree:
    """Branch metrics of one word, reduced to block matrices on demand."""

    def __init__(self, y, coef, block):
        self.y = y
        self.coef = coef
        self.block = block
        self._tree = None

    def tree(self):
        if self._tree is None:
            self._tree = block_tree(branch_metrics(self.y, self.coef), self.block)
        return self._tree

    def edge(self, index):
        """Matrix of the first (0) or last (-1) block alone."""
        if self._tree is not None:
            return self._tree.matrices[index]
        part = self.y[:self.block] if index == 0 else self.y[-self.block:]
        return block_tree(branch_metrics(part, self.coef), self.block).matrices[0]


class MlseDetector:
    """Word-level detector. push() returns the previous word's decisions.

    With decide false the previous word is not decided and push() returns
    None, which saves the trace-back of words that no output uses.
    """

    def __init__(self, block=16):
        self.block = block
        self.previous = None
        self.before = None

    def push(self, y, coef, decide=True):
        current = WordTree(np.asarray(y, dtype=np.int64), coef, self.block)
        out = None
        if self.previous is not None:
            if decide:
                previous_last = (np.zeros((4, 4), dtype=np.int64) if self.before is None
                                 else self.before.edge(-1))
                out = decide_word(self.previous.tree(), previous_last,
                                  current.edge(0), self.block)
            self.before = self.previous
        self.previous = current
        return out
