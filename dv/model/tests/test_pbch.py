import os
import re

import numpy as np
import pytest
from py3gpp.nrBCH import nrBCH
from py3gpp.nrBCHDecode import nrBCHDecode
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPBCHPRBS import nrPBCHPRBS

from rwb_model import pbch
from rwb_model.block import Block
from rwb_model.channel import Occasion, named_rng
from rwb_model.construct import build_code
from rwb_model.decoder import EXACT, decode
from rwb_model.escalation import escalation_class
from rwb_model.job import decode_alone, decode_job, header_fault
from rwb_model.layout import (FAIL, INVALID, PASS, UNDERRUN, Descriptor, PbchEntry, Record)
from rwb_model.osd import osd_class, uniform_accept
from rwb_model.rate_recovery import recover_float, soft_sum
from rwb_model.rejection import reject_class

ACCEPT = uniform_accept(1664, 128)
OPEN = 0xFFFF_FFFF
CELLS = (0, 1, 17, 321, 511, 512, 1007)


def pbch_job(entries, num_cce=32, **fields):
    desc = Descriptor(job_tag=0x3B, num_cce=num_cce, num_rnti=0, pbch=1, cycle_budget=OPEN,
                      candidates=[PbchEntry(*e) for e in entries])
    desc.num_cand = len(desc.candidates)
    for key, value in fields.items():
        setattr(desc, key, value)
    return desc


def occasion_with(blocks, num_cce=32, es_n0_db=-20.0, seed=0, block_db=6.0):
    """Noise, with blocks (first slot, cell ID, L_max flag) placed at block_db. Returns the values
    and the payload of each block."""
    occasion = Occasion(num_cce, es_n0_db, named_rng("pbch", "occasion", seed))
    payloads = []
    for slot, cell, lmax64 in blocks:
        payload = pbch.random_payload(named_rng("pbch", "payload", seed, slot), lmax64)
        pbch.place_pbch(occasion, slot, payload, cell, lmax64, block_db)
        payloads.append(payload)
    return occasion.values, payloads


def sfn_of(payload):
    return int("".join(str(b) for b in payload[24:28]), 2)


# STANDARD
def test_gold_sequence_matches_py3gpp():
    for cell in CELLS:
        assert np.array_equal(pbch.gold_sequence(cell, 200), nrPBCHPRBS(cell, 0, 200))


def test_gold_sequence_first_bits():
    # c_init = 0 leaves x2 at zero, so c(n) is x1(n + 1600) alone
    x1 = [1] + [0] * 30
    while len(x1) < 1600 + 31:
        n = len(x1) - 31
        x1.append(x1[n + 3] ^ x1[n])
    assert list(pbch.gold_sequence(0, 31)) == x1[1600:1631]


def test_interleaver_matches_py3gpp():
    assert list(pbch.INTERLEAVER) == [16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
                                      9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31]
    assert sorted(pbch.INTERLEAVER) == list(range(32))
    assert sorted(pbch.PLACES) == list(range(32))
    # SFN bits take places 0 to 9, the half-frame bit 10, the last bits 11 to 13
    assert [pbch.PLACES[i] for i in list(range(1, 7)) + list(range(24, 28))] == list(range(10))
    assert pbch.PLACES[28] == 10
    assert pbch.PLACES[29:] == (11, 12, 13)
    assert [pbch.PLACES[i] for i in [0] + list(range(7, 24))] == list(range(14, 32))


def test_unscrambled_positions():
    assert pbch.unscrambled_positions(False) == {0, 6, 24}
    assert pbch.unscrambled_positions(True) == {0, 2, 3, 5, 6, 24}
    payload = np.zeros(32, dtype=np.uint8)
    payload[25] = 1  # SFN's third LSB
    payload[26] = 1  # SFN's second LSB
    a = pbch.interleave(payload)
    assert a[6] == 1 and a[24] == 1


@pytest.mark.parametrize("lmax", [4, 8, 64])
def test_encoder_matches_py3gpp(lmax):
    # py3gpp leaves the three last bits at zero
    rng = named_rng("pbch", "py3gpp", lmax)
    for trial in range(40):
        payload = pbch.random_payload(rng, lmax == 64)
        payload[29:] = 0
        cell = int(rng.integers(0, 1008))
        ref = nrBCH(payload[:24].astype(int), sfn_of(payload), int(payload[28]), lmax, 0, cell)
        assert np.array_equal(pbch.encode_pbch(payload, cell, lmax == 64), ref)


def test_crc_matches_py3gpp():
    rng = named_rng("pbch", "crc")
    for trial in range(20):
        bits = rng.integers(0, 2, 32).astype(np.uint8)
        ref = nrCRCEncode(bits.astype(int), "24C")[:, 0]
        assert np.array_equal(pbch.pbch_crc_attached(bits), ref)


def test_zero_preset_code():
    code = pbch.pbch_code()
    plain = build_code(32, 3)
    assert code.crc_offset == 0 and plain.crc_offset != 0
    assert (code.k_size, code.e_size, code.n_size, code.mode) == (56, 864, 512, "repetition")
    assert np.array_equal(code.info_positions, plain.info_positions)


@pytest.mark.parametrize("lmax64", [0, 1])
def test_payload_stage_inverts_encoder(lmax64):
    rng = named_rng("pbch", "roundtrip", lmax64)
    for trial in range(200):
        payload = pbch.random_payload(rng, lmax64)
        payload[29:] = rng.integers(0, 2, 3)
        cell = int(rng.integers(0, 1008))
        scrambled = pbch.scramble(pbch.interleave(payload), cell, lmax64)
        for position in pbch.unscrambled_positions(lmax64):
            assert scrambled[position] == pbch.interleave(payload)[position]
        assert np.array_equal(pbch.pbch_payload(scrambled, cell, lmax64), payload)


def test_scrambling_offsets():
    # s_i = c(v * M + j) over the scrambled positions in ascending order
    for lmax64, m_size in ((0, 29), (1, 26)):
        c = pbch.gold_sequence(321, 4 * m_size)
        for v in range(4):
            s = pbch.scrambling_sequence(321, lmax64, v)
            scrambled = [i for i in range(32) if i not in pbch.unscrambled_positions(lmax64)]
            assert len(scrambled) == m_size
            assert list(s[scrambled]) == list(c[v * m_size: (v + 1) * m_size])


def test_last_bits():
    assert pbch.last_bits(1, ssb_index=0b101000) == [1, 0, 1]
    assert pbch.last_bits(0, k_ssb=0b10000) == [1, 0, 0]
    payload = pbch.bch_payload([1] * 24, 0b0110, 1, [1, 0, 1])
    assert list(payload[24:]) == [0, 1, 1, 0, 1, 1, 0, 1]


def test_payload_stage_matches_py3gpp_decoding():
    # py3gpp's decoder descrambles for L_max 8 only, and its polar decoder is plain successive
    # cancellation, so this compares the payload stage on noiseless blocks
    rng = named_rng("pbch", "bchdecode")
    for trial in range(10):
        payload = pbch.random_payload(rng, 0)
        payload[29:] = 0
        cell = int(rng.integers(0, 1008))
        bits = pbch.encode_pbch(payload, cell, 0)
        scrambled, crc, mib, sfn_lsbs, half_frame, _ = nrBCHDecode(1.0 - 2.0 * bits, 8, 8, cell)
        assert not np.any(crc)
        ours = pbch.pbch_payload(scrambled, cell, 0)
        assert np.array_equal(ours[:24], mib)
        assert np.array_equal(ours[24:28], sfn_lsbs)
        assert ours[28] == half_frame


def test_float_list_decoder_zero_preset():
    code = pbch.pbch_code()
    rng = named_rng("pbch", "float")
    for trial in range(5):
        scrambled = rng.integers(0, 2, 32).astype(np.uint8)
        llr = 8.0 * (1.0 - 2.0 * pbch.encode_scrambled(scrambled)) + rng.standard_normal(864)
        result = decode(code, recover_float(code, llr), [0], 1, exact=True)
        assert not result.early_end and result.alive[0] & 1
        assert np.array_equal(result.payloads[0], scrambled)


# CLASSES
def test_classes():
    assert escalation_class(3, 32) == 6
    assert osd_class(3, 32) == 6
    assert reject_class(3, 32) == reject_class(3, 25)


# DESCRIPTOR
def test_entry_words():
    entry = PbchEntry(120, 1007, 1)
    word = entry.word()
    assert word == 120 | (1007 << 16) | (1 << 31)
    assert PbchEntry.from_word(word) == entry
    desc = pbch_job([(0, 17, 0), (8, 1007, 1)], osd_enable=1)
    again = Descriptor.from_bytes(desc.to_bytes())
    assert again.pbch == 1
    assert again.candidates[:2] == desc.candidates
    assert (int.from_bytes(desc.to_bytes()[4:8], "little") >> 12) & 1


def test_entry_ignored_bits():
    assert PbchEntry.from_word(0x7C00FF00 | 5 | (33 << 16)) == PbchEntry(5, 33, 0)


def test_header_ignores_rnti_count():
    assert header_fault(pbch_job([(0, 1, 0)], num_rnti=0)) == 0
    assert header_fault(pbch_job([(0, 1, 0)], num_rnti=15)) == 0
    assert header_fault(pbch_job([(0, 1, 0)], num_cce=0)) == 0x03


def test_checks():
    desc = pbch_job([(0, 17, 0), (25, 3, 0), (24, 3, 0), (8, 1008, 0), (0, 18, 0), (0, 17, 1),
                     (0, 17, 0), (8, 5, 0), (8, 5, 1), (16, 1007, 1)])
    result = decode_job(desc, occasion_with([])[0], 32, 0, 0, ACCEPT)
    codes = [r.check_code for r in result.records]
    assert codes == [0, 0x12, 0, 0x16, 0x17, 0x17, 0, 0, 0x17, 0]
    assert all(r.outcome == INVALID for r, c in zip(result.records, codes) if c)
    assert (result.status.check_code, result.status.check_index) == (0x12, 1)
    assert all((r.dci_size, r.al_log2) == (32, 3) for r in result.records)


def test_repeat_against_valid_entries_only():
    # an entry invalid by 0x16 does not claim its slot
    desc = pbch_job([(0, 1008, 0), (0, 17, 0), (0, 17, 0)])
    result = decode_job(desc, occasion_with([])[0], 32, 0, 0, ACCEPT)
    assert [r.check_code for r in result.records] == [0x16, 0, 0]


# JOBS
def test_blocks_pass_with_their_payloads():
    blocks = [(0, 17, 0), (8, 500, 1), (16, 1007, 0), (24, 0, 1)]
    values, payloads = occasion_with(blocks)
    desc = pbch_job(blocks + [(8, 500, 1)], dup_enable=1, osd_rnti_mask=0, rnti=[0x1234] * 8,
                    num_rnti=3)
    result = decode_job(desc, values, 32, 0, 0, ACCEPT)
    for record, payload in zip(result.records, payloads + [payloads[1]]):
        assert record.outcome == PASS
        assert np.array_equal(record.payload, payload)
        assert (record.rnti_index, record.rnti_value, record.dci_size, record.al_log2) == (0, 0, 32, 3)
        assert record.duplicate == 0
    assert result.records[1].to_bytes() == result.records[4].to_bytes()
    assert result.decodes == 4
    assert result.status.passes == 5 and result.status.duplicates == 0


def test_record_bytes():
    blocks = [(0, 321, 1)]
    values, payloads = occasion_with(blocks)
    record = decode_job(pbch_job(blocks), values, 32, 0, 0, ACCEPT).records[0]
    image = record.to_bytes()
    word0 = int.from_bytes(image[:4], "little")
    assert word0 == sum(int(b) << j for j, b in enumerate(payloads[0]))
    assert int.from_bytes(image[4:20], "little") == 0
    assert Record.from_bytes(image).payload.tolist() == list(payloads[0])


def test_wrong_cell_id_still_passes_with_other_payload():
    values, payloads = occasion_with([(0, 17, 0)])
    record = decode_job(pbch_job([(0, 18, 0)]), values, 32, 0, 0, ACCEPT).records[0]
    assert record.outcome == PASS
    assert not np.array_equal(record.payload, payloads[0])


def test_zero_block_and_floor():
    values = np.zeros(32 * 108, dtype=np.int64)
    desc = pbch_job([(0, 17, 0)])
    record = decode_job(desc, values, 32, 0, 0, ACCEPT, pbch_floor=0).records[0]
    assert record.outcome == PASS and record.metric == 0
    record = decode_job(desc, values, 32, 0, 0, ACCEPT).records[0]
    assert record.outcome == FAIL and record.metric == 0 and record.confidence == 0
    assert record.payload is None or not np.any(record.payload)


def test_floor_boundary():
    values, payloads = occasion_with([(0, 17, 0)])
    block = soft_sum(values[:864])
    desc = pbch_job([(0, 17, 0)])
    at = decode_job(desc, values, 32, 0, 0, ACCEPT, pbch_floor=block).records[0]
    over = decode_job(desc, values, 32, 0, 0, ACCEPT, pbch_floor=block + 1).records[0]
    assert at.outcome == PASS
    assert over.outcome == FAIL and over.metric == at.metric and over.confidence == 0
    assert over.multiple_match == 0


def test_floor_keeps_underrun_and_list_metric():
    values, _ = occasion_with([(0, 17, 0), (16, 2, 0)])
    desc = pbch_job([(0, 17, 0), (16, 2, 0)])
    result = decode_job(desc, values, 20, 0, 0, ACCEPT)
    assert [r.outcome for r in result.records] == [PASS, UNDERRUN]


def test_osd_takes_every_failed_block():
    values, payloads = occasion_with([(0, 17, 0)], block_db=-30.0, seed=3)
    for mask in (0, 0xFF):
        desc = pbch_job([(0, 17, 0), (8, 17, 0)], osd_enable=1, osd_rnti_mask=mask)
        result = decode_job(desc, values, 32, 0, 0, ACCEPT)
        assert result.status.osd_attempts == 2
        assert all(r.outcome == FAIL and not r.osd_skipped for r in result.records)
        desc.cycle_budget = 100000
        skipped = decode_job(desc, values, 32, 0, 0, ACCEPT)
        assert all(skipped.alternatives[i][0].osd_skipped for i in (0, 1))


def test_osd_floor():
    values = np.zeros(32 * 108, dtype=np.int64)
    values[:864] = 1
    desc = pbch_job([(0, 17, 0)], osd_enable=1)
    low = decode_job(desc, values, 32, 0, 0, uniform_accept(65535, 0), pbch_floor=865).records[0]
    assert low.outcome == FAIL and not low.osd
    high = decode_job(desc, values, 32, 0, 0, uniform_accept(65535, 0), pbch_floor=0).records[0]
    assert high.outcome == PASS


def test_osd_recovers_weak_block():
    found = 0
    for seed in range(60):
        values, payloads = occasion_with([(0, 77, 1)], block_db=-9.0, seed=100 + seed)
        desc = pbch_job([(0, 77, 1)], osd_enable=1)
        list_only = decode_job(pbch_job([(0, 77, 1)]), values, 32, 0, 0, ACCEPT).records[0]
        record = decode_job(desc, values, 32, 0, 0, uniform_accept(65535, 0)).records[0]
        if list_only.outcome == FAIL and record.outcome == PASS:
            assert record.osd and np.array_equal(record.payload, payloads[0])
            found += 1
    assert found


def test_adaptive_and_early_reject_run():
    blocks = [(0, 17, 0), (8, 18, 1)]
    values, payloads = occasion_with(blocks)
    for fields in ({"adaptive": 1}, {"early_reject": 1}, {"adaptive": 1, "early_reject": 1}):
        result = decode_job(pbch_job(blocks, **fields), values, 32, 0, 0, ACCEPT)
        for record, payload in zip(result.records, payloads):
            assert record.outcome == PASS and np.array_equal(record.payload, payload)


def test_decode_alone():
    values, payloads = occasion_with([(0, 17, 0)])
    info = decode_alone(pbch_job([(0, 17, 0)]), values, [0])
    assert info.block_sum == soft_sum(values[:864])
    assert np.array_equal(info.list_records[0].payload, payloads[0])


def test_register():
    block = Block({"ring_base": 0, "ring_size": 2, "stream_timeout": 0, "irq_enable": 0, "tail": 0},
                  {}, [], [])
    assert block.read_reg(pbch.REG_PBCH_FLOOR) == pbch.PBCH_FLOOR_RESET
    block.write_reg(pbch.REG_PBCH_FLOOR, 0x12345)
    assert block.read_reg(pbch.REG_PBCH_FLOOR) == 0x2345


def test_floor_reset_matches_the_package():
    root = os.path.join(os.path.dirname(__file__), "..", "..", "..")
    text = open(os.path.join(root, "rtl", "rwb_pkg.sv")).read()
    value = re.search(r"PbchFloorReset\s*=\s*16'd(\d+)", text).group(1)
    assert int(value) == pbch.PBCH_FLOOR_RESET


def test_scenario():
    from rwb_model.scenario import Scenario
    from rwb_model.vectors import read_folder, write_folder
    import tempfile

    s = Scenario("pbch_model_check", 1)
    s.setup["pbch_floor"] = 3000
    occasion = s.occasion(24, -20.0, "occasion")
    payloads = [pbch.send_pbch(s, occasion, 0x77, slot, cell, lmax64, 4.0)
                for slot, cell, lmax64 in ((0, 17, 0), (8, 900, 1))]
    desc = pbch.pbch_descriptor(s, 24, [(0, 17, 0), (8, 900, 1), (16, 5, 0), (0, 17, 1)],
                                tag=0x77, osd_enable=1, cycle_budget=0)
    s.place(desc)
    s.add_occasion(occasion, "occasion")
    s.setup["tail"] = 1
    setup, memory, beats, events, lines, regs = s.build()
    records = s.model.log[-1].records
    assert [r.outcome for r in records] == [PASS, PASS, FAIL, INVALID]
    assert np.array_equal(records[0].payload, payloads[0])
    assert records[2].osd_skipped
    assert (pbch.REG_PBCH_FLOOR, 3000, 0xFFFF_FFFF) in regs
    assert s.summary().count("decoded") == 2
    with tempfile.TemporaryDirectory() as folder:
        write_folder(folder, setup, memory, beats, events, lines, regs)
        assert read_folder(folder)[0]["pbch_floor"] == 3000


def test_gold_sequence_linear_in_cell_id():
    # the payload stage holds a constant part and one part per cell ID bit
    length = 4 * 29
    constant = pbch.gold_sequence(0, length)
    parts = [pbch.gold_sequence(1 << k, length) ^ constant for k in range(10)]
    for cell in range(0, 1008, 37):
        expected = constant.copy()
        for k in range(10):
            if (cell >> k) & 1:
                expected ^= parts[k]
        assert np.array_equal(pbch.gold_sequence(cell, length), expected)
