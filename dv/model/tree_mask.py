import numpy as np

from gen_case import CaseBuilder
from hh_params import P

RECORD_BYTES = 1 << P["MASK_REC_LOG2"]
TREE_NODES = P["TREE_MAX"]


class TreeCase(CaseBuilder):
    """Case with a tree-mask table, and partial states placed in memory before the run."""

    def __init__(self, seed, mask_base, **options):
        super().__init__(seed, **options)
        self.regs.mask_base = mask_base
        self.records = set()  # TREE_INDEX of every record written
        self.preset = []  # (address, bytes) that no job writes

    def place(self, addr, data):
        self.mem.write(addr, data)
        self.preset.append((addr, data))

    def expected(self):
        expect = super().expected()
        for addr, data in self.preset:
            expect.set(addr, data)
        return expect


# TREES


def tree_from_parents(parents):
    """Bitmaps in node order, each node naming itself and its parent's nodes. A node whose
    parent is -1 follows the prefix alone."""
    bitmaps = []
    for node, parent in enumerate(parents):
        bitmaps.append((bitmaps[parent] if parent >= 0 else 0) | 1 << node)
    return bitmaps


def chain_tree(size):
    return tree_from_parents(range(-1, size - 1))


def random_tree(rng, size, chain_share=0.5):
    """A tree rooted at node 0 in which each node follows the one before it with
    probability chain_share, or else a random earlier node."""
    parents = []
    for node in range(size):
        if node == 0:
            parents.append(-1)
        elif rng.random() < chain_share:
            parents.append(node - 1)
        else:
            parents.append(int(rng.integers(0, node)))
    return tree_from_parents(parents)


# RECORDS


def write_record(case, index, bitmaps, filler=None):
    """Writes record index of the table. The words past the tree come from filler, and
    without it only the tree's own words are written."""
    words = np.array(bitmaps if filler is None else filler, dtype="<u8")
    words[:len(bitmaps)] = bitmaps
    case.mem.write(case.regs.mask_base + RECORD_BYTES * index, words)
