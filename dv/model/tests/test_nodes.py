import numpy as np
import pytest

from rwb_model.construct import FROZEN, build_code, info_size, rate_matched_size
from rwb_model.channel import named_rng
from rwb_model.nodes import (MAX_NODES, RATE0, RATE1, REP, SPC, classify, node_program,
                             node_program_of_mask)

SIZE_LIMITS = {RATE0: (0, 9), RATE1: (0, 5), REP: (1, 5), SPC: (2, 5)}


def allowed_pairs():
    for al_log2 in range(5):
        for size in range(1, 141):
            if info_size(size) <= rate_matched_size(al_log2):
                yield size, al_log2


def check_program(information, program):
    n_size = information.size
    position = 0
    for kind, size_log2, first in program:
        size = 1 << size_log2
        low, high = SIZE_LIMITS[kind]

        # tiling and alignment
        assert first == position and first % size == 0
        assert low <= size_log2 <= high
        position += size

        # the node holds its rule
        window = information[first:first + size]
        if kind == RATE0:
            assert not window.any()
        elif kind == RATE1:
            assert window.all()
        elif kind == REP:
            assert window[-1] and window.sum() == 1
        else:
            assert not window[0] and window.sum() == size - 1

        # a node of size 1 is a leaf of its own kind
        if size == 1:
            assert kind == (RATE1 if window[0] else RATE0)

        # the parent matched no rule, or it would not have been split
        if size < n_size:
            parent_first = first & ~(2 * size - 1)
            assert classify(information, parent_first, size_log2 + 1) is None
    assert position == n_size


def test_every_allowed_pair():
    longest = 0
    for size, al_log2 in allowed_pairs():
        code = build_code(size, al_log2)
        program = node_program(code)
        check_program(code.kind != FROZEN, program)
        longest = max(longest, len(program))
    assert longest == 50 and longest <= MAX_NODES
    assert len(node_program(build_code(140, 3))) == 50


def test_padding_counts_as_frozen():
    code = build_code(1, 0)
    information = np.zeros(code.n_size, dtype=bool)
    information[code.info_positions] = True
    assert information.sum() == code.k_size
    assert (code.kind != FROZEN).sum() == 1 + 24
    program = node_program(code)
    check_program(code.kind != FROZEN, program)
    assert program != node_program_of_mask(information)


@pytest.mark.parametrize("n_log2", [0, 1, 2, 3, 5, 6, 7])
def test_random_masks(n_log2):
    rng = named_rng("nodes", n_log2)
    for _ in range(300):
        density = rng.uniform(0.0, 1.0)
        information = rng.random(1 << n_log2) < density
        check_program(information, node_program_of_mask(information))


def test_every_kind_at_its_limits():
    assert node_program_of_mask(np.zeros(512, dtype=bool)) == [(RATE0, 9, 0)]
    assert node_program_of_mask(np.ones(32, dtype=bool)) == [(RATE1, 5, 0)]
    assert node_program_of_mask(np.ones(64, dtype=bool)) == [(RATE1, 5, 0), (RATE1, 5, 32)]
    rep = np.zeros(32, dtype=bool)
    rep[-1] = True
    assert node_program_of_mask(rep) == [(REP, 5, 0)]
    assert node_program_of_mask(np.array([False, True])) == [(REP, 1, 0)]
    spc = np.ones(32, dtype=bool)
    spc[0] = False
    assert node_program_of_mask(spc) == [(SPC, 5, 0)]
    assert node_program_of_mask(np.array([False, True, True, True])) == [(SPC, 2, 0)]
    assert node_program_of_mask(np.array([True, False])) == [(RATE1, 0, 0), (RATE0, 0, 1)]
    assert node_program_of_mask(np.array([False, True, True])[[0, 0, 1, 2]]) == \
        [(RATE0, 1, 0), (RATE1, 1, 2)]
