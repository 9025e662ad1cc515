import numpy as np
import py3gpp
import pytest

from rwb_model.channel import named_rng, noise_only, quantize, transmit
from rwb_model.construct import CRC, PAYLOAD, build_code
from rwb_model.crc import rnti_mask_word
from rwb_model.decoder import decode
from rwb_model.encode import crc_attached, encode_dci, polar_transform
from rwb_model.fast_decoder import fast_list_decode, program_arrays
from rwb_model.job import select_member
from rwb_model.layout import PASS
from rwb_model.nodes import RATE0, RATE1, REP, SPC
from rwb_model.rate_recovery import recover_fixed
from rwb_model.tables import reliability_sequence

from reference_fast_decoder import reference_fast_decode

KIND_OF = {"RATE0": RATE0, "RATE1": RATE1, "REP": REP, "SPC": SPC}


def random_code(rng, n_log2):
    """Position kinds of a code of length 2**n_log2, with payload bits ahead of the CRC bits."""
    n_size = 1 << n_log2
    info_count = int(rng.integers(2, n_size + 1))
    crc_bits = int(rng.integers(1, min(24, info_count - 1) + 1))
    dci_size = info_count - crc_bits
    if rng.random() < 0.5:
        positions = np.sort(reliability_sequence(n_size)[-info_count:])
    else:
        positions = np.sort(rng.choice(n_size, info_count, replace=False))
    carriers = [(PAYLOAD, int(k)) for k in rng.permutation(dci_size)]
    carriers += [(CRC, int(t)) for t in rng.choice(24, crc_bits, replace=False)]
    if rng.random() < 0.2:
        rng.shuffle(carriers)
    kind = np.zeros(n_size, dtype=np.int8)
    index = np.zeros(n_size, dtype=np.int16)
    for position, (carrier_kind, carrier_index) in zip(positions, carriers):
        kind[position] = carrier_kind
        index[position] = carrier_index
    return kind, index, dci_size


def random_channel(rng, kind, index, rows, offset, mask, dci_size):
    n_size = kind.size
    style = rng.integers(4)
    if style == 0:
        return np.zeros(n_size, dtype=np.int64)
    if style == 1:
        return rng.integers(-3, 4, n_size)
    payload = rng.integers(0, 2, dci_size)
    syndrome = offset ^ mask
    for k in range(dci_size):
        if payload[k]:
            syndrome ^= int(rows[k])
    u = np.zeros(n_size, dtype=np.uint8)
    for position in range(n_size):
        if kind[position] == PAYLOAD:
            u[position] = payload[index[position]]
        elif kind[position] == CRC:
            u[position] = (syndrome >> int(index[position])) & 1
    amplitude = rng.uniform(1.0, 120.0)
    sigma = rng.uniform(0.0, 2.0) * amplitude
    values = amplitude * (1.0 - 2.0 * polar_transform(u)) + sigma * rng.standard_normal(n_size)
    return np.clip(np.rint(values), -127, 127).astype(np.int64)


def compare(kind, index, rows, offset, masks, union_mask, dci_size, channel, list_size=8):
    node_kind, node_size_log2, node_first = program_arrays(kind)
    metrics, alive, payloads, fast_offset, early, _, _ = fast_list_decode(
        np.asarray(channel, dtype=np.int64), int(kind.size).bit_length() - 1, kind, index,
        np.asarray(rows, dtype=np.int64), offset, np.asarray(masks, dtype=np.int64), union_mask,
        dci_size, node_kind, node_size_log2, node_first, list_size)
    paths, reference_offset, reference_early, nodes = reference_fast_decode(
        kind, index, rows, offset, masks, union_mask, dci_size, channel, list_size)
    assert [(KIND_OF[t], m.bit_length() - 1, first) for t, first, m in nodes] == \
        list(zip(node_kind.tolist(), node_size_log2.tolist(), node_first.tolist()))
    assert early == reference_early
    assert fast_offset == reference_offset
    assert metrics.tolist() == [p.metric for p in paths]
    assert alive.tolist() == [p.alive for p in paths]
    assert payloads.tolist() == [p.payload for p in paths]
    return nodes, early


@pytest.mark.parametrize("n_log2", [2, 3, 4, 5, 6, 7])
def test_against_slow_reference(n_log2):
    rng = named_rng("fast_reference", n_log2)
    seen_kinds = set()
    early_ends = 0
    for _ in range(60):
        kind, index, dci_size = random_code(rng, n_log2)
        rows = rng.integers(0, 1 << 24, dci_size)
        offset = int(rng.integers(0, 1 << 24))
        rntis = [int(r) for r in rng.integers(0, 1 << 16, 8)]
        masks = [rnti_mask_word(r) for r in rntis]
        union_mask = int(rng.integers(1, 256))
        sender = [r for r in range(8) if (union_mask >> r) & 1][0]
        channel = random_channel(rng, kind, index, rows, offset, masks[sender], dci_size)
        nodes, early = compare(kind, index, rows, offset, masks, union_mask, dci_size, channel)
        seen_kinds.update(t for t, _, _ in nodes)
        early_ends += early
    if n_log2 >= 4:
        assert seen_kinds == set(KIND_OF)
        assert early_ends > 0


@pytest.mark.parametrize("size,al_log2", [(1, 0), (24, 0), (40, 1), (70, 1), (71, 1), (12, 2)])
def test_pdcch_codes_against_slow_reference(size, al_log2):
    rng = named_rng("fast_pdcch", size, al_log2)
    code = build_code(size, al_log2)
    rntis = [int(r) for r in rng.integers(0, 1 << 16, 4)]
    masks = [rnti_mask_word(r) for r in rntis]
    for es_n0_db in (-3.0, 0.0, 2.0, 6.0):
        bits = encode_dci(rng.integers(0, 2, size), rntis[1], al_log2)
        channel = recover_fixed(code, quantize(transmit(bits, es_n0_db, rng), es_n0_db))
        compare(code.kind, code.index, code.payload_rows, code.crc_offset, masks, 0xF, size,
                channel)


def test_metric_saturates():
    """A 506-position frozen run under full-scale LLRs of a random word overflows the metric long
    before the six payload bits at the end, so every path carries 4,095 into the first split."""
    rng = named_rng("fast_saturation")
    kind = np.zeros(512, dtype=np.int8)
    index = np.zeros(512, dtype=np.int16)
    kind[-6:] = PAYLOAD
    index[-6:] = np.arange(6)
    rows = rng.integers(0, 1 << 24, 6)
    masks = [rnti_mask_word(0x1234)]
    for _ in range(4):
        channel = 127 * (1 - 2 * rng.integers(0, 2, 512).astype(np.int64))
        compare(kind, index, rows, 0, masks, 1, 6, channel)
        node_kind, node_size_log2, node_first = program_arrays(kind)
        metrics, _, _, offset, early, _, _ = fast_list_decode(
            channel, 9, kind, index, rows, 0, np.array(masks, dtype=np.int64), 1, 6, node_kind,
            node_size_log2, node_first)
        assert not early and offset == 4095 and metrics[0] == 0


@pytest.mark.parametrize("size,al_log2", [(12, 3), (40, 3), (140, 3), (20, 4), (60, 4), (140, 4)])
def test_round_trip_through_py3gpp(size, al_log2):
    """py3gpp encodes the repetition levels with our frozen set, so its codewords are used there."""
    rng = named_rng("fast_py3gpp", size, al_log2)
    code = build_code(size, al_log2)
    rntis = [0x4601, 0x0001, 0xFFFF]
    for trial in range(4):
        payload = rng.integers(0, 2, size).astype(np.uint8)
        c = crc_attached(payload, rntis[trial % 3])
        codeword = py3gpp.nrPolarEncode(c, code.e_size, nmax=code.n_log2, iil=True)
        bits = py3gpp.nrRateMatchPolar(codeword, code.k_size, code.e_size)
        channel = recover_fixed(code, quantize(transmit(bits, 10.0, rng), 10.0))
        record = select_member(decode(code, channel, rntis, 0x7), 0x7, rntis, size)
        assert record.outcome == PASS and record.rnti_index == trial % 3
        assert np.array_equal(record.payload, payload)


@pytest.mark.parametrize("size,al_log2", [(1, 0), (23, 0), (24, 0), (40, 1), (70, 1), (71, 1),
                                          (140, 2), (60, 2)])
def test_round_trip_high_snr(size, al_log2):
    rng = named_rng("fast_round_trip", size, al_log2)
    code = build_code(size, al_log2)
    rntis = [0x4601, 0x0001, 0xFFFF]
    for trial in range(4):
        payload = rng.integers(0, 2, size).astype(np.uint8)
        bits = encode_dci(payload, rntis[trial % 3], al_log2)
        channel = recover_fixed(code, quantize(transmit(bits, 10.0, rng), 10.0))
        record = select_member(decode(code, channel, rntis, 0x7), 0x7, rntis, size)
        assert record.outcome == PASS and record.rnti_index == trial % 3
        assert np.array_equal(record.payload, payload)


def noise_passes(rntis, trials, name):
    rng = named_rng("fast_noise", name)
    mask = (1 << len(rntis)) - 1
    passes = 0
    count = 0
    for al_log2, size in ((0, 40), (1, 60), (2, 40), (2, 140), (3, 20), (4, 60)):
        code = build_code(size, al_log2)
        for _ in range(trials):
            soft = quantize(noise_only(code.e_size, 0.0, rng), 0.0)
            result = decode(code, recover_fixed(code, soft), rntis, mask)
            passes += select_member(result, mask, rntis, size).outcome == PASS
            count += 1
    return passes, count


def test_noise_false_alarms_one_rnti():
    """With eight survivors and 24 CRC bits, one RNTI passes noise about 8 * 2**-24 of the time."""
    passes, count = noise_passes([0xC0DE], 500, "one")
    print(f"noise-only false alarms, one RNTI: {passes} of {count}")
    assert count == 3000 and passes == 0


def test_noise_false_alarms_eight_rntis():
    """Eight RNTIs differ only in the 16 masked bits, so a pass is about 64 * 2**-24 likely."""
    rntis = [0xC0DE, 0x0001, 0xFFFE, 0x4601, 0x1234, 0x8000, 0x7FFF, 0xAAAA]
    passes, count = noise_passes(rntis, 500, "eight")
    print(f"noise-only false alarms, eight RNTIs: {passes} of {count}")
    assert count == 3000 and passes == 0
