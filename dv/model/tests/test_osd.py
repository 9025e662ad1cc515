import galois
import numpy as np
import pytest

from rwb_model.channel import named_rng, noise_only, quantize, transmit
from rwb_model.construct import build_code
from rwb_model.crc import crc_word, rnti_mask_word
from rwb_model.decoder import decode
from rwb_model.encode import encode_dci, polar_input, polar_transform
from rwb_model.job import SURE_OSD_BUDGET, decode_job, select_member
from rwb_model.layout import FAIL, PASS, CandidateEntry, Descriptor
from rwb_model.osd import (ACCEPT_CLASSES, DEFAULT_FLOOR, UNIFORM_THRESHOLD, FIXED_CRC_BITS,
                           FREE_BITS, RESET_ACCEPT, THRESHOLD_ONE, attempt, build_osd_code,
                           osd_class, uniform_accept)
from rwb_model.rate_recovery import recover_fixed
from rwb_model.scenario import Scenario
from rwb_model.scenarios import SCENARIOS
from rwb_model.vectors import read_folder, write_folder

GF2 = galois.GF(2)
PAIRS = [(1, 0), (12, 0), (40, 0), (56, 0), (24, 1), (56, 1), (8, 2), (40, 2), (56, 3), (33, 4),
         (56, 4)]
RNTIS = [0x4A5B, 0x0001, 0xFFFF, 0x1234, 0xC0DE, 0x7777, 0x0F0F, 0xA5A5]
ACCEPT = uniform_accept(UNIFORM_THRESHOLD, DEFAULT_FLOOR)


def received_llr(code, payload, rnti, es_n0_db, rng):
    bits = encode_dci(payload, rnti, code.al_log2)
    return recover_fixed(code, quantize(transmit(bits, es_n0_db, rng), es_n0_db))


def bits_of(value, count):
    return np.array([(int(value) >> k) & 1 for k in range(count)], dtype=np.uint8)


def message_codeword(code, message, rnti):
    """Mother codeword of an OSD message through the encoder: payload, the CRC bits that follow
    from it, and the free bits in place of p_16 to p_23."""
    a_size = code.dci_size
    crc = code.crc_offset ^ rnti_mask_word(rnti)
    for k in range(a_size):
        if (message >> k) & 1:
            crc ^= int(code.payload_rows[k])
    fixed = crc & ((1 << FIXED_CRC_BITS) - 1)
    crc = fixed | (((message >> a_size) & ((1 << FREE_BITS) - 1)) << FIXED_CRC_BITS)
    sequence = np.zeros(code.k_size, dtype=np.uint8)
    sequence[:a_size] = bits_of(message, a_size)
    sequence[code.a_padded:] = bits_of(crc, 24)
    return polar_transform(polar_input(code, sequence))


def column_matrix(osd_code, positions):
    """GF(2) matrix whose column i is the generator column of positions[i]."""
    bits = [bits_of(osd_code.columns[j], osd_code.message_bits) for j in positions]
    return GF2(np.array(bits, dtype=np.uint8).T)


# ROW REDUCTION
@pytest.mark.parametrize("size,al_log2", PAIRS)
def test_basis_against_galois(size, al_log2):
    rng = named_rng("osd_basis", size, al_log2)
    osd_code = build_osd_code(size, al_log2)
    code = osd_code.code
    rows = osd_code.message_bits
    full = column_matrix(osd_code, range(code.n_size))
    assert np.linalg.matrix_rank(full) == rows
    for trial in range(3):
        llr = received_llr(code, rng.integers(0, 2, size).astype(np.uint8), RNTIS[0], 0.0, rng)
        result = attempt(osd_code, llr, RNTIS, 0x01, 0, 0)

        # greedy basis: the pivot columns of the sorted columns' reduced row echelon form
        echelon = column_matrix(osd_code, result.order).row_reduce()
        chosen = [int(result.order[np.flatnonzero(row)[0]]) for row in echelon[:rows]]
        found = [int(result.pivot_column[p]) for p in result.pivot_rows]
        assert found == chosen

        # R * G_B = I with G_B in row order, and the same R from galois
        transform = GF2(np.array([bits_of(result.transform[p], rows) for p in range(rows)]))
        basis = column_matrix(osd_code, [int(result.pivot_column[p]) for p in range(rows)])
        assert np.array_equal(transform @ basis, GF2.Identity(rows))
        assert np.array_equal(transform, np.linalg.inv(basis))


# RECOVERY
@pytest.mark.parametrize("size,al_log2", PAIRS)
def test_high_snr_frame_recovered(size, al_log2):
    rng = named_rng("osd_high_snr", size, al_log2)
    osd_code = build_osd_code(size, al_log2)
    for trial in range(2):
        payload = rng.integers(0, 2, size).astype(np.uint8)
        sender = trial + 2
        llr = received_llr(osd_code.code, payload, RNTIS[sender], 8.0, rng)
        result = attempt(osd_code, llr, RNTIS, 1 << sender, 6000, 1)
        (outcome,) = result.outcomes
        assert outcome.passed and outcome.crc_ok
        assert np.array_equal(outcome.payload, payload)


@pytest.mark.parametrize("size,al_log2", [(40, 0), (56, 2), (24, 4)])
def test_order_one_repairs_most_reliable_flip(size, al_log2):
    rng = named_rng("osd_order_one", size, al_log2)
    osd_code = build_osd_code(size, al_log2)
    code = osd_code.code
    payload = rng.integers(0, 2, size).astype(np.uint8)
    bits = encode_dci(payload, RNTIS[1], al_log2)
    llr = recover_fixed(code, 20 * (1 - 2 * bits.astype(np.int64)))
    clean = attempt(osd_code, llr, RNTIS, 0x02, 0, 0)
    row = int(clean.pivot_rows[0])
    column = int(clean.pivot_column[row])
    llr[column] = -llr[column]
    result = attempt(osd_code, llr, RNTIS, 0x02, THRESHOLD_ONE - 1, 0)
    (outcome,) = result.outcomes
    assert int(result.pivot_rows[0]) == row and int(result.pivot_column[row]) == column
    assert outcome.flip == row
    assert outcome.score == abs(int(llr[column]))
    assert outcome.passed and np.array_equal(outcome.payload, payload)


# PARITY CHECKS AND SCORES
@pytest.mark.parametrize("size,al_log2", PAIRS)
def test_outputs_are_codewords(size, al_log2):
    """Every winner re-encodes to a codeword whose frozen bits are 0 and whose CRC is consistent,
    and its score is the weighted discrepancy over the transmitted positions."""
    rng = named_rng("osd_codewords", size, al_log2)
    osd_code = build_osd_code(size, al_log2)
    code = osd_code.code
    transmitted = osd_code.transmitted
    for trial in range(4):
        payload = rng.integers(0, 2, size).astype(np.uint8)
        es_n0_db = float(rng.uniform(-6.0, 2.0)) - 2.0 * al_log2
        llr = received_llr(code, payload, RNTIS[trial], es_n0_db, rng)
        hard = (llr < 0).astype(np.uint8)
        weight = np.abs(llr)
        result = attempt(osd_code, llr, RNTIS, 0xFF, THRESHOLD_ONE - 1, 0)
        assert result.total == int(weight[transmitted].sum())
        for outcome in result.outcomes:
            rnti = RNTIS[outcome.rnti_index]
            x = message_codeword(code, outcome.message, rnti)
            u = polar_transform(x.copy())
            frozen = np.ones(code.n_size, dtype=bool)
            frozen[code.info_positions] = False
            assert not u[frozen].any()
            assert outcome.score == int((weight * (x != hard))[transmitted].sum())
            if outcome.crc_ok:
                sent = np.zeros(code.k_size, dtype=np.uint8)
                sent[:size] = outcome.payload
                padded = sent[: code.a_padded]
                sent[code.a_padded:] = bits_of(crc_word(padded, preset_ones=True)
                                               ^ rnti_mask_word(rnti), 24)
                assert np.array_equal(x, polar_transform(polar_input(code, sent)))


@pytest.mark.parametrize("size,al_log2", [(12, 0), (40, 2), (56, 4)])
def test_scores_against_every_candidate(size, al_log2):
    """Order 0 and every single flip, re-encoded one by one, give the model's scores and winner."""
    rng = named_rng("osd_scores", size, al_log2)
    osd_code = build_osd_code(size, al_log2)
    code = osd_code.code
    rows = osd_code.message_bits
    payload = rng.integers(0, 2, size).astype(np.uint8)
    llr = received_llr(code, payload, RNTIS[5], -2.0 - 3.0 * al_log2, rng)
    hard = (llr < 0).astype(np.uint8)
    weight = np.abs(llr)
    result = attempt(osd_code, llr, RNTIS, 0x20, 0, 0)
    (outcome,) = result.outcomes

    # order 0 agrees with the hard decisions on every basis position
    basis = [int(result.pivot_column[p]) for p in range(rows)]
    message0 = outcome.message ^ (int(result.transform[outcome.flip]) if outcome.flip >= 0 else 0)
    x0 = message_codeword(code, message0, RNTIS[5])
    assert np.array_equal(x0[basis], hard[basis])

    scores = []
    for flip in range(-1, rows):
        message = message0 ^ (int(result.transform[flip]) if flip >= 0 else 0)
        x = message_codeword(code, message, RNTIS[5])
        scores.append(int((weight * (x != hard))[osd_code.transmitted].sum()))
    assert outcome.score == min(scores)
    assert outcome.flip == scores.index(min(scores)) - 1


# REJECTION
@pytest.mark.parametrize("size,al_log2", [(1, 0), (40, 0), (40, 2), (56, 4)])
def test_all_zero_rejected_by_floor(size, al_log2):
    osd_code = build_osd_code(size, al_log2)
    code = osd_code.code
    llr = recover_fixed(code, np.zeros(code.e_size, dtype=np.int64))
    result = attempt(osd_code, llr, RNTIS, 0xFF, THRESHOLD_ONE - 1, 1)
    assert result.total == 0
    assert not any(o.passed for o in result.outcomes)
    assert all(o.score == 0 for o in result.outcomes)


def test_threshold_rejects_noise():
    rng = named_rng("osd_noise")
    osd_code = build_osd_code(40, 2)
    code = osd_code.code
    for trial in range(20):
        llr = recover_fixed(code, quantize(noise_only(code.e_size, -3.0, rng), -3.0))
        result = attempt(osd_code, llr, RNTIS, 0xFF, 0, 0)
        for outcome in result.outcomes:
            assert outcome.passed == (outcome.crc_ok and outcome.score == 0)


# SORT
def test_sort_is_stable_on_ties():
    rng = named_rng("osd_ties")
    osd_code = build_osd_code(32, 1)
    code = osd_code.code
    soft = rng.choice([-6, -2, 2, 6], code.e_size).astype(np.int64)
    llr = recover_fixed(code, soft)
    result = attempt(osd_code, llr, RNTIS, 0x01, 0, 0)
    weight = np.abs(llr)
    expected = sorted(range(code.n_size), key=lambda j: (-int(weight[j]), j))
    assert [int(j) for j in result.order] == expected
    assert len(set(weight.tolist())) <= 4


# JOB RULES
def osd_job(entries, rntis, budget, osd_rnti_mask=0xFF, osd_enable=1):
    desc = Descriptor(num_cce=8, num_cand=len(entries), num_rnti=len(rntis), osd_enable=osd_enable,
                      osd_rnti_mask=osd_rnti_mask, cycle_budget=budget,
                      rnti=list(rntis) + [0] * (8 - len(rntis)),
                      candidates=[CandidateEntry(*e) for e in entries])
    return desc


def lost_frame_values(rng, rnti, dci_size=56):
    """Soft values of 8 CCEs whose AL1 candidate at CCE 0 list decoding loses and OSD recovers."""
    code = build_code(dci_size, 0)
    osd_code = build_osd_code(dci_size, 0)
    for _ in range(2000):
        payload = rng.integers(0, 2, dci_size).astype(np.uint8)
        values = quantize(noise_only(8 * 108, 3.9, rng), 3.9)
        values[: code.e_size] = quantize(transmit(encode_dci(payload, rnti, 0), 3.9, rng), 3.9)
        llr = recover_fixed(code, values[: code.e_size])
        listed = select_member(decode(code, llr, [rnti], 1), 1, [rnti], dci_size)
        (outcome,) = attempt(osd_code, llr, [rnti], 1, UNIFORM_THRESHOLD, DEFAULT_FLOOR).outcomes
        if listed.outcome == FAIL and outcome.passed and np.array_equal(outcome.payload, payload):
            return values, payload
    raise RuntimeError("no lost frame found")


def test_job_budget_forms():
    rng = named_rng("osd_job_budget")
    rntis = [0x1111, 0x2222]
    values, payload = lost_frame_values(rng, rntis[1])
    entries = [(0, 0, 56, 0x3), (0, 0, 56, 0x2), (0, 0, 56, 0x1), (2, 1, 56, 0x3), (4, 0, 60, 0x3)]

    # budget 0: skipped and exact
    result = decode_job(osd_job(entries, rntis, 0), values, 8, 0, 0, ACCEPT)
    assert not result.alternatives and not result.loose
    skipped = [r.osd_skipped for r in result.records]
    assert skipped == [1, 1, 1, int(result.records[3].outcome == FAIL), 0]
    assert result.status.osd_attempts == 0 and result.status.osd_passes == 0

    # a budget that fits every attempt: attempted and exact
    result = decode_job(osd_job(entries, rntis, SURE_OSD_BUDGET), values, 8, 0, 0, ACCEPT)
    assert not result.alternatives
    first, second, third = result.records[:3]
    assert first.outcome == PASS and first.osd and first.rnti_index == 1 and first.confidence == 0
    assert np.array_equal(first.payload, payload) and second.osd and second.rnti_index == 1
    assert third.outcome == FAIL and not third.osd and not third.osd_skipped
    assert result.records[4].outcome == FAIL and not result.records[4].osd_skipped
    assert result.status.osd_passes >= 2 and result.status.osd_attempts >= 1

    # anything between: both forms, one group per decode
    result = decode_job(osd_job(entries, rntis, 5000), values, 8, 0, 0, ACCEPT)
    assert result.loose and result.alternatives[0][0].osd_skipped
    assert result.alternatives[0][1] == result.alternatives[1][1] == result.alternatives[2][1]
    assert 4 not in result.alternatives


def test_budget_under_the_attempt_cost_refuses_for_sure():
    rng = named_rng("osd_job_cost")
    rntis = [0x1111, 0x2222]
    values, _ = lost_frame_values(rng, rntis[1])
    entries = [(0, 0, 56, 0x3), (2, 1, 56, 0x3)]
    cheap = 256 + 2 * build_code(56, 0).n_size + 2 * (build_code(56, 0).n_size + 64) + 512
    costly = 256 + 2 * build_code(56, 1).n_size + 2 * (build_code(56, 1).n_size + 64) + 512
    assert cheap < costly

    # the AL1 attempt may fit, the AL2 one never does
    result = decode_job(osd_job(entries, rntis, cheap), values, 8, 0, 0, ACCEPT)
    assert 0 in result.alternatives and 1 not in result.alternatives
    assert result.records[1].osd_skipped and result.status.osd_attempts == 1
    assert result.attempt_cycles == [cheap - 512]

    result = decode_job(osd_job(entries, rntis, cheap - 1), values, 8, 0, 0, ACCEPT)
    assert not result.alternatives and not result.loose
    assert all(r.osd_skipped for r in result.records) and result.status.osd_attempts == 0


def test_class_entry_decides():
    """The attempt takes the entry of its own class, whatever the other entries hold."""
    assert [osd_class(al, size) for al, size in [(0, 1), (0, 40), (0, 41), (0, 48), (0, 56),
                                                  (1, 40), (2, 56), (3, 12), (4, 40), (4, 41)]] == \
        [0, 0, 1, 1, 1, 2, 5, 6, 8, 9]
    assert len(RESET_ACCEPT) == ACCEPT_CLASSES
    rng = named_rng("osd_job_class")
    rntis = [0x1111, 0x2222]
    values, payload = lost_frame_values(rng, rntis[1])
    desc = osd_job([(0, 0, 56, 0x2)], rntis, SURE_OSD_BUDGET)
    own = osd_class(0, 56)
    for entry, passed in (((THRESHOLD_ONE - 1, 0), True), ((0, 0xFFFFF), False)):
        others = (0, 0xFFFFF) if passed else (THRESHOLD_ONE - 1, 0)
        accept = [others] * ACCEPT_CLASSES
        accept[own] = entry
        record = decode_job(desc, values, 8, 0, 0, accept).records[0]
        assert (record.outcome == PASS) == passed and bool(record.osd) == passed


def test_job_eligibility():
    rng = named_rng("osd_job_eligibility")
    rntis = [0x1111, 0x2222]
    values, _ = lost_frame_values(rng, rntis[1])
    entries = [(0, 0, 56, 0x2)]
    for desc in (osd_job(entries, rntis, SURE_OSD_BUDGET, osd_enable=0),
                 osd_job(entries, rntis, SURE_OSD_BUDGET, osd_rnti_mask=0x1)):
        result = decode_job(desc, values, 8, 0, 0, ACCEPT)
        assert result.records[0].outcome == FAIL and not result.records[0].osd_skipped
        assert result.status.osd_attempts == 0


def test_member_takes_lowest_passing_score():
    """Two RNTIs of equal value both pass with one score, so the lower index wins and the record
    is a multiple match."""
    rng = named_rng("osd_job_twins")
    values, payload = lost_frame_values(rng, 0x2222)
    desc = osd_job([(0, 0, 56, 0x6)], [0x1111, 0x2222, 0x2222], SURE_OSD_BUDGET)
    result = decode_job(desc, values, 8, 0, 0, ACCEPT)
    record = result.records[0]
    assert record.outcome == PASS and record.osd and record.rnti_index == 1
    assert record.multiple_match and record.rnti_value == 0x2222
    assert np.array_equal(record.payload, payload)
    code = build_code(56, 0)
    llr = recover_fixed(code, values[: code.e_size])
    (outcome,) = attempt(build_osd_code(56, 0), llr, [0x2222], 1, UNIFORM_THRESHOLD,
                         DEFAULT_FLOOR).outcomes
    assert record.metric == outcome.score


def test_noise_rarely_accepted_at_defaults():
    """2,000 noise-only AL1 candidates of the densest eligible code with eight RNTIs each, where the
    target run saw 8 false alarms in 100,000."""
    rng = named_rng("osd_noise_defaults")
    osd_code = build_osd_code(56, 0)
    code = osd_code.code
    accepted = 0
    for _ in range(2000):
        rntis = [int(r) for r in rng.integers(1, 1 << 16, 8)]
        llr = recover_fixed(code, quantize(noise_only(code.e_size, 2.0, rng), 2.0))
        result = attempt(osd_code, llr, rntis, 0xFF, UNIFORM_THRESHOLD, DEFAULT_FLOOR)
        accepted += int(any(o.passed for o in result.outcomes))
    assert accepted <= 2


def test_two_form_lines_survive_the_vector_files(tmp_path):
    s = Scenario("osd_budget_partial", 1)
    SCENARIOS["osd_budget_partial"](s)
    setup, memory, beats, events, lines, regs = s.build()
    write_folder(tmp_path, setup, memory, beats, events, lines, regs)
    assert read_folder(tmp_path)[4] == lines
    two_form = [line for line in lines if len(line) == 5]
    assert any(line[1] != line[3] for line in two_form)
    groups = {line[4] for line in two_form}
    assert len(groups) >= 2
