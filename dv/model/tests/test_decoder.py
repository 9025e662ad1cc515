import time

import numpy as np
import py3gpp
import pytest

from rwb_model.channel import channel_llr, named_rng, noise_only, quantize, transmit
from rwb_model.construct import build_code, info_size, rate_matched_size
from rwb_model.decoder import BIT_FIXED, decode
from rwb_model.encode import crc_attached, encode_dci
from rwb_model.job import select_member
from rwb_model.layout import FAIL, PASS
from rwb_model.rate_recovery import recover_fixed, recover_float

from reference_decoder import reference_decode

PAIRS = [(1, 0), (11, 0), (23, 0), (24, 0), (40, 0), (60, 0), (84, 0),
         (12, 1), (40, 1), (70, 1), (71, 1), (140, 1),
         (20, 2), (60, 2), (140, 2), (40, 3), (140, 3), (1, 4), (60, 4), (140, 4)]


def received_candidate(size, al_log2, rnti, es_n0_db, rng):
    payload = rng.integers(0, 2, size).astype(np.uint8)
    bits = encode_dci(payload, rnti, al_log2)
    return payload, transmit(bits, es_n0_db, rng)


@pytest.mark.parametrize("size,al_log2", PAIRS)
def test_round_trip_at_high_snr(size, al_log2):
    rng = named_rng("round_trip", size, al_log2)
    rntis = [0x4601, 0x0001, 0xFFFF]
    code = build_code(size, al_log2)
    for trial in range(3):
        rnti_index = trial % 3
        payload, received = received_candidate(size, al_log2, rntis[rnti_index], 12.0, rng)
        fixed = decode(code, recover_fixed(code, quantize(received, 12.0)), rntis, 0x7)
        record = select_member(fixed, 0x7, rntis, size)
        assert record.outcome == PASS and record.rnti_index == rnti_index
        assert np.array_equal(record.payload, payload)
        exact = decode(code, recover_float(code, channel_llr(received, 12.0)), rntis, 0x7, exact=True)
        record = select_member(exact, 0x7, rntis, size)
        assert record.outcome == PASS and record.rnti_index == rnti_index
        assert np.array_equal(record.payload, payload)


@pytest.mark.parametrize("size,al_log2", [(40, 3), (60, 4), (140, 3), (12, 4)])
def test_against_py3gpp_decoder(size, al_log2):
    """py3gpp's SC decoder builds its own frozen set, which matches ours for repetition only."""
    rng = named_rng("py3gpp", size, al_log2)
    code = build_code(size, al_log2)
    for _ in range(3):
        payload, received = received_candidate(size, al_log2, 0x1234, 6.0, rng)
        llr = recover_float(code, channel_llr(received, 6.0))
        reference = py3gpp.nrPolarDecode(llr, code.k_size, code.e_size, 8, nmax=9, iil=True)
        assert np.array_equal(reference, crc_attached(payload, 0x1234))
        exact = decode(code, llr, [0x1234], 1, exact=True)
        fixed = decode(code, recover_fixed(code, quantize(received, 6.0)), [0x1234], 1)
        assert np.array_equal(exact.payloads[0], reference[:size])
        assert np.array_equal(fixed.payloads[0], reference[:size])


@pytest.mark.parametrize("size,al_log2", [(40, 0), (24, 0), (12, 0), (60, 1), (20, 1)])
def test_matches_plain_transcription(size, al_log2):
    """The bit-level decoder at low SNR with several RNTIs: every path's metric, mask and payload
    agree."""
    rng = named_rng("transcription", size, al_log2)
    code = build_code(size, al_log2)
    rntis = [int(x) for x in rng.integers(0, 1 << 16, 4)]
    for trial in range(4):
        snr = [-1.0, 1.0, 3.0, 8.0][trial]
        _, received = received_candidate(size, al_log2, rntis[trial], snr, rng)
        llr = recover_fixed(code, quantize(received, snr))
        fast = decode(code, llr, rntis, 0xF, mode=BIT_FIXED)
        paths, offset, early = reference_decode(code, llr, rntis, 0xF)
        assert fast.early_end == early and fast.offset == offset
        assert fast.metrics.tolist() == [p["metric"] for p in paths]
        assert fast.alive.tolist() == [p["alive"] for p in paths]
        assert fast.payloads.tolist() == [p["payload"] for p in paths]


def test_all_zero_candidate_fails():
    rng = named_rng("all_zero")
    for al_log2 in range(5):
        for size in (1, 12, 20, 40, 60, 84, 100, 140):
            if info_size(size) > rate_matched_size(al_log2):
                continue
            code = build_code(size, al_log2)
            llr = recover_fixed(code, np.zeros(code.e_size, dtype=np.int64))
            for _ in range(8):
                rnti = int(rng.integers(0, 1 << 16))
                result = decode(code, llr, [rnti], 1)
                assert select_member(result, 1, [rnti], size).outcome == FAIL


def test_noise_false_alarms():
    rng = named_rng("noise")
    passes = 0
    trials = 0
    for al_log2, size in ((0, 40), (1, 60), (2, 40), (3, 20)):
        code = build_code(size, al_log2)
        for _ in range(500):
            soft = quantize(noise_only(code.e_size, 0.0, rng), 0.0)
            result = decode(code, recover_fixed(code, soft), [0xC0DE], 1)
            passes += select_member(result, 1, [0xC0DE], size).outcome == PASS
            trials += 1
    assert trials == 2000 and passes <= 2


def test_decode_time():
    code = build_code(140, 2)
    rng = named_rng("timing")
    _, received = received_candidate(140, 2, 0x1234, 2.0, rng)
    llr = recover_fixed(code, quantize(received, 2.0))
    decode(code, llr, [0x1234], 1)
    start = time.perf_counter()
    for _ in range(10):
        decode(code, llr, [0x1234], 1)
    assert (time.perf_counter() - start) / 10 < 0.1
