import sys

import numpy as np
import py3gpp
import pytest
from py3gpp.helper import generate_5g_ranking

from rwb_model import tables
from rwb_model.construct import (PAYLOAD, CRC, PUNCTURING, REPETITION, SHORTENING, build_code,
                                 info_size, rate_matched_size)
from rwb_model.crc import dci_crc_bits
from rwb_model.encode import crc_attached, encode_dci, polar_input, polar_transform, rate_match
from rwb_model.rate_recovery import recover_float

SC_DECODER = sys.modules["py3gpp.nrPolarDecode"].Polar_SC_decoder
SUBBLOCK_P = [0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
              12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31]
SIZES = [1, 5, 11, 12, 13, 20, 23, 24, 31, 40, 57, 60, 70, 71, 84, 99, 120, 140]


def valid_pairs():
    for al_log2 in range(5):
        for size in SIZES:
            if info_size(size) <= rate_matched_size(al_log2):
                yield size, al_log2


def test_subblock_pattern_matches_formula():
    for n_size in (32, 64, 128, 256, 512):
        block = n_size // 32
        expected = [SUBBLOCK_P[k // block] * block + k % block for k in range(n_size)]
        assert tables.subblock_pattern(n_size).tolist() == expected


def test_reliability_sequence_is_nested():
    full = tables.reliability_sequence(1024)
    assert sorted(full.tolist()) == list(range(1024))
    for n_size in (128, 256, 512):
        assert tables.reliability_sequence(n_size).tolist() == [q for q in full.tolist() if q < n_size]


@pytest.mark.parametrize("size", SIZES)
def test_crc_matches_py3gpp(size):
    rng = np.random.default_rng(size)
    payload = rng.integers(0, 2, size)
    padded = np.zeros(max(size, 12), dtype=int)
    padded[:size] = payload
    rnti = int(rng.integers(0, 1 << 16))
    reference = py3gpp.nrCRCEncode(np.concatenate([np.ones(24, dtype=int), padded]), "24C", mask=rnti)
    assert np.array_equal(dci_crc_bits(padded, rnti), reference[-24:, 0])


def test_crc_bits_follow_their_payload_bits():
    """Every CRC bit is placed after all payload bits that feed it."""
    for size in range(1, 141):
        code = build_code(size, 4 if size > 84 else 3)
        position_of_crc = {}
        position_of_payload = {}
        for position in code.info_positions:
            if code.kind[position] == CRC:
                position_of_crc[int(code.index[position])] = position
            elif code.kind[position] == PAYLOAD:
                position_of_payload[int(code.index[position])] = position
        for k, row in enumerate(code.payload_rows):
            for t in range(24):
                if (int(row) >> t) & 1:
                    assert position_of_payload[k] < position_of_crc[t]


@pytest.mark.parametrize("size,al_log2", list(valid_pairs()))
def test_code_parameters(size, al_log2):
    code = build_code(size, al_log2)
    assert code.n_size == {0: 128, 1: 256}.get(al_log2, 512)
    assert len(code.info_positions) == code.k_size
    assert not set(code.info_positions.tolist()) & code.prefrozen
    if code.e_size >= code.n_size:
        assert code.mode == REPETITION and not code.prefrozen
    elif 16 * code.k_size <= 7 * code.e_size:
        assert code.mode == PUNCTURING
    else:
        assert code.mode == SHORTENING
    # the information set is the K most reliable positions left free
    order = [q for q in tables.reliability_sequence(code.n_size).tolist() if q not in code.prefrozen]
    assert sorted(order[-code.k_size:]) == code.info_positions.tolist()


def test_puncturing_shortening_switch():
    assert build_code(23, 0).mode == PUNCTURING and build_code(24, 0).mode == SHORTENING
    assert build_code(70, 1).mode == PUNCTURING and build_code(71, 1).mode == SHORTENING


@pytest.mark.parametrize("size", SIZES)
@pytest.mark.parametrize("al_log2", [3, 4])
def test_repetition_encoding_matches_py3gpp(size, al_log2):
    rng = np.random.default_rng(7 * size + al_log2)
    payload = rng.integers(0, 2, size).astype(np.uint8)
    rnti = int(rng.integers(0, 1 << 16))
    code = build_code(size, al_log2)
    c = crc_attached(payload, rnti)
    _, info = generate_5g_ranking(code.k_size, code.n_size)
    assert info.tolist() == code.info_positions.tolist()
    codeword = py3gpp.nrPolarEncode(c, code.e_size, nmax=code.n_log2, iil=True)
    matched = py3gpp.nrRateMatchPolar(codeword, code.k_size, code.e_size)
    assert np.array_equal(matched, encode_dci(payload, rnti, al_log2))

    llr = 1.0 - 2.0 * matched
    reference = py3gpp.nrRateRecoverPolar(llr, code.k_size, code.n_size, discardRepetition=False)
    assert np.allclose(reference, recover_float(code, llr))


@pytest.mark.parametrize("size,al_log2", list(valid_pairs()))
def test_transform_and_rate_matching_round_trip(size, al_log2):
    """Our codeword through py3gpp's transform and SC decoder, with our frozen set."""
    rng = np.random.default_rng(11 * size + al_log2)
    payload = rng.integers(0, 2, size).astype(np.uint8)
    code = build_code(size, al_log2)
    c = crc_attached(payload, 0x1234)
    u = polar_input(code, c)
    reference = py3gpp.nrPolarEncode(u, code.n_size, nmax=code.n_log2, iil=False) if code.n_size >= 32 else None
    # with K = N every position is an information position, so this is the bare transform
    assert np.array_equal(reference, polar_transform(u))

    e = rate_match(code, polar_transform(u))
    assert e.size == code.e_size
    llr = recover_float(code, 1.0 - 2.0 * e)
    frozen = [q for q in range(code.n_size) if q not in set(code.info_positions.tolist())]
    decided = SC_DECODER(code.n_size, frozen, llr)
    assert np.array_equal(decided, u)
