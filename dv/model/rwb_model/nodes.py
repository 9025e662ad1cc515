from collections import namedtuple

import numpy as np

from .construct import FROZEN, build_code

RATE0 = 0
RATE1 = 1
REP = 2
SPC = 3

KIND_NAMES = {RATE0: "RATE0", RATE1: "RATE1", REP: "REP", SPC: "SPC"}

MAX_FAST_LOG2 = 5
MAX_NODES = 64

Node = namedtuple("Node", "kind size_log2 first")


def classify(information, first, size_log2):
    """Node type of positions first to first + 2**size_log2 - 1, or None when it must split."""
    size = 1 << size_log2
    window = information[first:first + size]
    count = int(np.count_nonzero(window))
    if count == 0:
        return RATE0
    if size_log2 > MAX_FAST_LOG2:
        return None
    if count == size:
        return RATE1
    if size >= 2 and count == 1 and window[-1]:
        return REP
    if size >= 4 and count == size - 1 and not window[0]:
        return SPC
    return None


def node_program_of_mask(information):
    """Node program of a code given its information positions as a boolean array of length N."""
    information = np.asarray(information, dtype=bool)
    n_log2 = int(information.size).bit_length() - 1
    if information.size != 1 << n_log2:
        raise ValueError(f"code length {information.size} is not a power of two")
    program = []
    pending = [(0, n_log2)]
    while pending:
        first, size_log2 = pending.pop()
        kind = classify(information, first, size_log2)
        if kind is not None:
            program.append(Node(kind, size_log2, first))
            continue

        # right child below the left, so the left is decoded first
        half = 1 << (size_log2 - 1)
        pending.append((first + half, size_log2 - 1))
        pending.append((first, size_log2 - 1))
    return program


def node_program(code):
    """Node program of a Code as a list of (kind, size_log2, first) in ascending first.

    Padding and pre-frozen positions are FROZEN in code.kind, so they count as frozen here.
    """
    return node_program_of_mask(np.asarray(code.kind) != FROZEN)


def node_program_for(dci_size, al_log2):
    return node_program(build_code(dci_size, al_log2))
