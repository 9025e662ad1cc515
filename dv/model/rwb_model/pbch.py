from dataclasses import replace
from functools import lru_cache

import numpy as np

from .channel import quantize, transmit
from .construct import CCE_VALUES, build_code
from .crc import crc_word, word_to_bits
from .encode import polar_input, polar_transform, rate_match
from .layout import PASS, PbchEntry
from .osd import METRIC_LIMIT, attempt, build_osd_code, osd_class

PBCH_DCI_SIZE = 32
PBCH_AL_LOG2 = 3
PBCH_SLOTS = 8
PBCH_VALUES = 864
BCCH_BCH_BITS = 24
MAX_CELL_ID = 1007

# Reset value of PBCH_FLOOR, the same as the package's PbchFloorReset
PBCH_FLOOR_RESET = 3123
PBCH_FLOOR_BITS = 0xFFFF
REG_PBCH_FLOOR = 0x190

# PBCH entry check codes
CHECK_SLOT_RANGE = 0x12
CHECK_CELL_ID = 0x16
CHECK_PBCH_REPEAT = 0x17

# Interleaver pattern of TS 38.212 Table 7.1.1-1
INTERLEAVER = (16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
               9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31)

GOLD_START = 1600


# GOLD SEQUENCE
def gold_sequence(c_init, length):
    """c(0) .. c(length-1) of TS 38.211 section 5.2.1."""
    return _gold_sequence(int(c_init), int(length)).copy()


@lru_cache(maxsize=4096)
def _gold_sequence(c_init, length):
    total = GOLD_START + length + 31
    x1 = np.zeros(total, dtype=np.uint8)
    x2 = np.zeros(total, dtype=np.uint8)
    x1[0] = 1
    for i in range(31):
        x2[i] = (c_init >> i) & 1
    for n in range(total - 31):
        x1[n + 31] = x1[n + 3] ^ x1[n]
        x2[n + 31] = x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n]
    return x1[GOLD_START: GOLD_START + length] ^ x2[GOLD_START: GOLD_START + length]


# PAYLOAD FORMAT
def interleaver_places():
    """p_i, the place in the pattern that payload bit i takes (TS 38.212 section 7.1.1)."""
    places = [0] * PBCH_DCI_SIZE
    sfn = 0
    other = 14
    for i in range(PBCH_DCI_SIZE):
        if 1 <= i <= 6 or 24 <= i <= 27:
            places[i] = sfn
            sfn += 1
        elif i == 28:
            places[i] = 10
        elif i >= 29:
            places[i] = 11 + (i - 29)
        else:
            places[i] = other
            other += 1
    return places


PLACES = tuple(interleaver_places())

# positions of a that carry the half-frame bit and the SFN's second and third LSBs, and the
# three last bits
HALF_FRAME_POSITION = INTERLEAVER[10]
SFN_THIRD_POSITION = INTERLEAVER[7]
SFN_SECOND_POSITION = INTERLEAVER[8]
LAST_BIT_POSITIONS = INTERLEAVER[11:14]


def last_bits(lmax64, ssb_index=0, k_ssb=0):
    """The payload's three last bits: SSB index bits 5, 4 and 3 for L_max 64, else the top bit of
    k_SSB and two reserved zeros."""
    if lmax64:
        return [(ssb_index >> 5) & 1, (ssb_index >> 4) & 1, (ssb_index >> 3) & 1]
    return [(k_ssb >> 4) & 1, 0, 0]


def bch_payload(bcch_bch, sfn, half_frame, tail):
    """ā_0 .. ā_31: the 24 BCCH-BCH bits as given, the SFN's four LSBs (fourth LSB first), the
    half-frame bit and the three last bits in tail."""
    bits = [int(b) & 1 for b in bcch_bch]
    if len(bits) != BCCH_BCH_BITS:
        raise ValueError("BCCH-BCH payload needs 24 bits")
    bits += [(sfn >> 3) & 1, (sfn >> 2) & 1, (sfn >> 1) & 1, sfn & 1, half_frame & 1]
    bits += [int(b) & 1 for b in tail]
    return np.array(bits, dtype=np.uint8)


def interleave(payload):
    a = np.zeros(PBCH_DCI_SIZE, dtype=np.uint8)
    for i, bit in enumerate(payload):
        a[INTERLEAVER[PLACES[i]]] = bit
    return a


def deinterleave(a):
    return np.array([a[INTERLEAVER[PLACES[i]]] for i in range(PBCH_DCI_SIZE)], dtype=np.uint8)


def unscrambled_positions(lmax64):
    positions = {HALF_FRAME_POSITION, SFN_THIRD_POSITION, SFN_SECOND_POSITION}
    if lmax64:
        positions.update(LAST_BIT_POSITIONS)
    return positions


def scrambling_sequence(cell_id, lmax64, v):
    """s_0 .. s_31 of TS 38.212 section 7.1.2 for the SFN bits v."""
    m_size = PBCH_DCI_SIZE - (6 if lmax64 else 3)
    c = gold_sequence(cell_id, 4 * m_size)
    fixed = unscrambled_positions(lmax64)
    s = np.zeros(PBCH_DCI_SIZE, dtype=np.uint8)
    j = 0
    for i in range(PBCH_DCI_SIZE):
        if i not in fixed:
            s[i] = c[v * m_size + j]
            j += 1
    return s


def scramble(a, cell_id, lmax64):
    a = np.asarray(a, dtype=np.uint8)
    v = 2 * int(a[SFN_THIRD_POSITION]) + int(a[SFN_SECOND_POSITION])
    return a ^ scrambling_sequence(cell_id, lmax64, v)


def pbch_payload(decoded_bits, cell_id, lmax64):
    """ā_0 .. ā_31 from the 32 decoded bits a'_0 .. a'_31 of a passing PBCH block."""
    decoded = np.asarray(decoded_bits, dtype=np.uint8)[:PBCH_DCI_SIZE]
    return deinterleave(scramble(decoded, cell_id, lmax64))


# CODE
@lru_cache(maxsize=None)
def pbch_code():
    """The code of a 32-bit DCI at AL8 with the CRC started from zeros."""
    return replace(build_code(PBCH_DCI_SIZE, PBCH_AL_LOG2), crc_offset=0)


@lru_cache(maxsize=None)
def pbch_osd_code():
    return replace(build_osd_code(PBCH_DCI_SIZE, PBCH_AL_LOG2), code=pbch_code())


def pbch_crc_attached(scrambled):
    """a'_0 .. a'_31 followed by CRC-24C over them with the register starting at zero."""
    scrambled = np.asarray(scrambled, dtype=np.uint8)
    return np.concatenate([scrambled, word_to_bits(crc_word(scrambled))])


def encode_scrambled(scrambled):
    """e_0 .. e_863 of the scrambled payload a'."""
    code = pbch_code()
    c = pbch_crc_attached(scrambled)
    return rate_match(code, polar_transform(polar_input(code, c)))


def encode_pbch(payload, cell_id, lmax64):
    """e_0 .. e_863 of the payload ā_0 .. ā_31 (TS 38.212 section 7.1)."""
    return encode_scrambled(scramble(interleave(payload), cell_id, lmax64))


# DESCRIPTOR CHECKS
def pbch_checks(desc):
    codes = []
    valid = {}
    for entry in desc.candidates[: desc.num_cand]:
        code = 0
        if entry.first_slot + PBCH_SLOTS > desc.num_cce:
            code = CHECK_SLOT_RANGE
        elif entry.cell_id > MAX_CELL_ID:
            code = CHECK_CELL_ID
        elif valid.get(entry.first_slot, (entry.cell_id, entry.lmax64)) != (entry.cell_id, entry.lmax64):
            code = CHECK_PBCH_REPEAT
        else:
            valid.setdefault(entry.first_slot, (entry.cell_id, entry.lmax64))
        codes.append(code)
    return codes


# RECORDS
def pbch_member_record(record, entry):
    """A member's list record with the payload stage applied to a PASS."""
    if record.outcome == PASS:
        record.payload = pbch_payload(record.payload, entry.cell_id, entry.lmax64)
        record.rnti_index = 0
        record.rnti_value = 0
    return record


def pbch_osd_records(desc, channel, members, records, accept, floor_passed):
    """osd_records for a PBCH decode. Every failed member is eligible, the attempt tests RNTI 0
    with the zero preset, and its winner passes only when the block is at or over the floor."""
    if not desc.osd_enable or all(record.outcome == PASS for record in records):
        return None, None
    threshold, osd_floor = accept[osd_class(PBCH_AL_LOG2, PBCH_DCI_SIZE)]
    outcome = attempt(pbch_osd_code(), channel, [0], 1, threshold, osd_floor).outcomes[0]
    passed = outcome.passed and floor_passed
    attempted = []
    skipped = []
    for i, record in zip(members, records):
        if record.outcome == PASS:
            attempted.append(None)
            skipped.append(None)
            continue
        skipped.append(replace(record, osd_skipped=1))
        if not passed:
            attempted.append(None)
            continue
        entry = desc.candidates[i]
        attempted.append(replace(record, outcome=PASS, osd=1,
                                 payload=pbch_payload(outcome.payload, entry.cell_id, entry.lmax64),
                                 rnti_index=0, rnti_value=0,
                                 metric=min(outcome.score, METRIC_LIMIT), confidence=0,
                                 multiple_match=0))
    return attempted, skipped


# SCENARIO HELPERS
def pbch_entry(first_slot, cell_id, lmax64=0):
    return PbchEntry(first_slot, cell_id, int(lmax64))


def place_pbch(occasion, first_slot, payload, cell_id, lmax64, es_n0_db=None):
    """Puts one block of payload ā on the occasion's slots from first_slot, quantized with the
    gain of its own Es/N0, and returns its coded bits."""
    es_n0_db = occasion.es_n0_db if es_n0_db is None else es_n0_db
    bits = encode_pbch(payload, cell_id, lmax64)
    start = CCE_VALUES * first_slot
    occasion.values[start: start + bits.size] = quantize(transmit(bits, es_n0_db, occasion.rng),
                                                         es_n0_db)
    return bits


def random_payload(rng, lmax64):
    """A payload with random BCCH-BCH, SFN, half-frame and last bits, the reserved bits 0 for
    L_max 4 or 8."""
    payload = rng.integers(0, 2, PBCH_DCI_SIZE).astype(np.uint8)
    if not lmax64:
        payload[30:] = 0
    return payload


def pbch_descriptor(s, num_cce, blocks, **fields):
    """A scenario's descriptor of a PBCH job, blocks given as (first slot, cell ID, L_max flag)."""
    entries = [block if isinstance(block, PbchEntry) else pbch_entry(*block) for block in blocks]
    return s.descriptor(num_cce, entries, [], pbch=1, **fields)


def send_pbch(s, occasion, tag, first_slot, cell_id, lmax64, es_n0_db=None, payload=None):
    """Puts a block with a random payload, or the one given, on the scenario's occasion and
    remembers it for the summary. Returns the payload ā."""
    if payload is None:
        payload = random_payload(s.rng("pbch", tag, first_slot), lmax64)
    place_pbch(occasion, first_slot, payload, cell_id, lmax64, es_n0_db)
    s.sent.setdefault(tag, []).append((first_slot, PBCH_AL_LOG2, PBCH_DCI_SIZE, 0, payload))
    return payload


def write_pbch_floor(s, floor):
    """A PBCH_FLOOR write appended to the events, which applies to the jobs posted after it."""
    s.events.append(("write_reg", REG_PBCH_FLOOR, floor))


def read_pbch_floor(s, floor):
    s.events.append(("read_reg", REG_PBCH_FLOOR, floor & PBCH_FLOOR_BITS))

