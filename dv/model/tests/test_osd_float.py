import itertools

import galois
import numpy as np
import pytest

from rwb_model.channel import named_rng, quantize, transmit
from rwb_model.construct import build_code
from rwb_model.encode import crc_attached, encode_dci, polar_input, polar_transform
from rwb_model.crc import rnti_mask_word
from rwb_model.osd import attempt, build_osd_code, free_bits_match, free_syndromes
from rwb_model.osd_float import (build_float_code, constant_word, free_syndrome, message_of,
                                 order1, recover_llr, systematic_form, order1_words)
from rwb_model.rate_recovery import recover_fixed

GF2 = galois.GF(2)
PAIRS = [(40, 0), (56, 0), (40, 1), (56, 2), (40, 3), (56, 4)]


def mother_codeword(payload, rnti, al_log2):
    code = build_code(payload.size, al_log2)
    return polar_transform(polar_input(code, crc_attached(payload, rnti)))


# GENERATOR
@pytest.mark.parametrize("size,al_log2", PAIRS)
def test_generator_against_encoder(size, al_log2):
    rng = named_rng("osd_float", "generator", size, al_log2)
    float_code = build_float_code(size, al_log2)
    assert np.linalg.matrix_rank(GF2(float_code.generator)) == float_code.message_bits
    for _ in range(20):
        payload = rng.integers(0, 2, size).astype(np.uint8)
        rnti = int(rng.integers(1, 1 << 16))
        message = message_of(float_code, payload, rnti)
        word = (message.astype(np.int64) @ float_code.generator) & 1
        assert np.array_equal(word ^ constant_word(float_code, rnti),
                              mother_codeword(payload, rnti, al_log2))
        assert free_syndrome(float_code, message[None, :], rnti)[0] == 0
        message[size + int(rng.integers(0, 8))] ^= 1
        assert free_syndrome(float_code, message[None, :], rnti)[0] != 0


@pytest.mark.parametrize("size,al_log2", PAIRS)
def test_rate_recovery_positions(size, al_log2):
    float_code = build_float_code(size, al_log2)
    code = float_code.code
    received = np.arange(1, code.e_size + 1, dtype=np.float64)
    llr = recover_llr(float_code, received, 100.0)
    assert np.array_equal(llr != 0, build_osd_code(size, al_log2).transmitted)
    assert np.array_equal(np.sign(recover_fixed(code, received)[llr != 0]), np.sign(llr[llr != 0]))


# ROW REDUCTION
@pytest.mark.parametrize("size,al_log2", PAIRS)
def test_systematic_form_against_galois(size, al_log2):
    rng = named_rng("osd_float", "reduction", size, al_log2)
    generator = build_float_code(size, al_log2).generator
    rows = generator.shape[0]
    for _ in range(3):
        order = rng.permutation(generator.shape[1])
        pivots, systematic, transform = systematic_form(generator, order)
        sorted_generator = GF2(generator[:, order])
        assert np.array_equal(GF2(transform) @ sorted_generator, GF2(systematic))
        assert np.array_equal(systematic[:, pivots], np.eye(rows, dtype=np.uint8))

        # greedy basis: the pivots of galois' own reduction, and pivot i raises the rank to i + 1
        echelon = sorted_generator.row_reduce()
        assert list(pivots) == [int(np.flatnonzero(row)[0]) for row in echelon]
        for i in (0, rows // 2, rows - 1):
            assert np.linalg.matrix_rank(sorted_generator[:, : pivots[i]]) == i
            assert np.linalg.matrix_rank(sorted_generator[:, : pivots[i] + 1]) == i + 1


# BRUTE FORCE ON A TINY CODE
def brute_force(generator, constant, llr):
    """Every codeword's weighted discrepancy from the hard decisions, by message."""
    rows = generator.shape[0]
    hard = (np.asarray(llr) < 0).astype(np.int64)
    scores = {}
    for bits in itertools.product([0, 1], repeat=rows):
        word = ((np.array(bits) @ generator) & 1) ^ constant
        scores[bits] = float(np.abs(llr)[word != hard].sum())
    return scores


def test_order1_against_brute_force():
    rng = named_rng("osd_float", "tiny")
    rows, columns = 5, 12
    for trial in range(200):
        generator = rng.integers(0, 2, (rows, columns)).astype(np.uint8)
        if np.linalg.matrix_rank(GF2(generator)) < rows:
            continue
        constant = rng.integers(0, 2, columns)
        sent = rng.integers(0, 2, rows)
        word = ((sent @ generator) & 1) ^ constant
        llr = (1.0 - 2.0 * word) + rng.normal(0.0, 0.8, columns)
        llr[rng.integers(0, columns)] = 0.0
        scores, messages, order, pivots, total = order1_words(generator, constant, llr)
        exact = brute_force(generator, constant, llr)

        # each test word's score is its codeword's discrepancy
        for score, message in zip(scores, messages):
            assert score == pytest.approx(exact[tuple(message)])

        # the 6 test words are the messages whose codeword disagrees with the hard decisions in
        # at most one basis position
        basis = order[pivots]
        hard = (llr < 0).astype(np.int64)
        near = {bits for bits in exact
                if np.sum((((np.array(bits) @ generator) & 1) ^ constant)[basis] != hard[basis])
                <= 1}
        assert {tuple(m) for m in messages} == near

        # ML decision whenever the ML codeword is a test word
        best = min(exact, key=exact.get)
        if best in near:
            assert exact[tuple(messages[np.argmin(scores)])] == pytest.approx(exact[best])
        assert total == pytest.approx(np.abs(llr).sum())


# AGAINST THE BIT-EXACT OSD
@pytest.mark.parametrize("size,al_log2", PAIRS)
def test_same_test_words_as_bit_exact(size, al_log2):
    """Integer LLRs give both OSDs the same sort, basis and scores."""
    rng = named_rng("osd_float", "bit-exact", size, al_log2)
    osd_code = build_osd_code(size, al_log2)
    float_code = build_float_code(size, al_log2)
    code = osd_code.code
    for trial in range(4):
        payload = rng.integers(0, 2, size).astype(np.uint8)
        rnti = int(rng.integers(1, 1 << 16))
        es_n0_db = [2.0, 0.0, -3.0, -6.0, -9.0][al_log2]
        llr = recover_fixed(code, quantize(transmit(encode_dci(payload, rnti, al_log2),
                                                    es_n0_db, rng), es_n0_db))
        llr[~osd_code.transmitted] = 0
        fixed = attempt(osd_code, llr, [rnti], 1, 0, 0).outcomes[0]
        outcome = order1(float_code, llr, rnti)
        winner = outcome.messages[outcome.winner]
        assert fixed.score == outcome.scores[outcome.winner]
        if np.sum(outcome.scores == outcome.scores.min()) == 1:
            assert np.array_equal(fixed.payload, winner[:size])
            assert fixed.crc_ok == (outcome.syndromes[outcome.winner] == 0)


# CRC-CONSISTENT WINNER
@pytest.mark.parametrize("size,al_log2", [(40, 0), (56, 0), (56, 2)])
def test_crc_winner_option(size, al_log2):
    rng = named_rng("osd_float", "crc winner", size, al_log2)
    osd_code = build_osd_code(size, al_log2)
    float_code = build_float_code(size, al_log2)
    code = osd_code.code
    rntis = [int(r) for r in rng.integers(1, 1 << 16, 8)]
    for trial in range(6):
        llr = recover_fixed(code, rng.integers(-32, 32, code.e_size))
        llr[~osd_code.transmitted] = 0
        plain = attempt(osd_code, llr, rntis, 0xFF, 0, 0)
        chosen = attempt(osd_code, llr, rntis, 0xFF, 0, 0, crc_winner=True)
        for first, second, rnti in zip(plain.outcomes, chosen.outcomes, rntis):
            constant = code.crc_offset ^ rnti_mask_word(rnti)
            message0 = first.message
            if first.flip >= 0:
                message0 ^= int(plain.transform[first.flip])
            syndromes = free_syndromes(osd_code, plain.transform, message0, constant)
            for index in range(osd_code.message_bits + 1):
                message = message0 ^ (int(plain.transform[index - 1]) if index else 0)
                assert (syndromes[index] == 0) == free_bits_match(osd_code, message, constant)

            # the floating-point OSD finds the same lowest consistent score
            outcome = order1(float_code, llr, rnti)
            consistent = outcome.syndromes == 0
            assert second.crc_ok == bool(consistent.any())
            if second.crc_ok:
                assert second.score == outcome.scores[consistent].min()
                assert free_bits_match(osd_code, second.message, constant)
            else:
                assert (second.score, second.flip) == (first.score, first.flip)
            if first.crc_ok:
                assert (second.score, second.flip) == (first.score, first.flip)
