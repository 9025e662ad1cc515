from dataclasses import dataclass, field

import numpy as np

DESCRIPTOR_BYTES = 256
RECORD_BYTES = 32
MAX_CANDIDATES = 48
MAX_RNTIS = 8
MAX_CCES = 128

# outcome codes
FAIL = 0
PASS = 1
INVALID = 2
UNDERRUN = 3
ABORTED = 4
OUTCOME_NAMES = {FAIL: "FAIL", PASS: "PASS", INVALID: "INVALID", UNDERRUN: "UNDERRUN", ABORTED: "ABORTED"}

# completion codes
COMPLETION_OK = 0
COMPLETION_MALFORMED = 1
COMPLETION_ABORTED = 2

# status flags, word 0
FLAG_UNDERRUN = 1 << 24
FLAG_TIMEOUT = 1 << 25
FLAG_OVERRUN = 1 << 26
FLAG_SYNC = 1 << 27
FLAG_WRITE_ERROR = 1 << 28
STREAM_FLAGS = FLAG_UNDERRUN | FLAG_TIMEOUT | FLAG_OVERRUN | FLAG_SYNC


@dataclass
class CandidateEntry:
    first_cce: int = 0
    al_log2: int = 0
    dci_size: int = 0
    rnti_mask: int = 0

    def word(self):
        return ((self.first_cce & 0xFF) | ((self.al_log2 & 0x7) << 8)
                | ((self.dci_size & 0xFF) << 16) | ((self.rnti_mask & 0xFF) << 24))

    @classmethod
    def from_word(cls, word):
        return cls(word & 0xFF, (word >> 8) & 0x7, (word >> 16) & 0xFF, (word >> 24) & 0xFF)


@dataclass
class PbchEntry:
    """A PBCH block, which decodes as a 32-bit candidate at AL8 on its slots tested for RNTI 0."""
    first_slot: int = 0
    cell_id: int = 0
    lmax64: int = 0

    first_cce = property(lambda self: self.first_slot)
    al_log2 = property(lambda self: 3)
    dci_size = property(lambda self: 32)
    rnti_mask = property(lambda self: 1)

    def word(self):
        return (self.first_slot & 0xFF) | ((self.cell_id & 0x3FF) << 16) | ((self.lmax64 & 1) << 31)

    @classmethod
    def from_word(cls, word):
        return cls(word & 0xFF, (word >> 16) & 0x3FF, word >> 31)


@dataclass
class Descriptor:
    job_tag: int = 0
    num_cce: int = 0
    num_cand: int = 0
    num_rnti: int = 0
    osd_enable: int = 0
    dup_enable: int = 0
    adaptive: int = 0
    early_reject: int = 0
    pbch: int = 0
    osd_rnti_mask: int = 0
    cycle_budget: int = 0
    occasion: int = 0
    result_addr: int = 0
    status_addr: int = 0
    rnti: list = field(default_factory=lambda: [0] * MAX_RNTIS)
    candidates: list = field(default_factory=list)
    reserved_words: dict = field(default_factory=dict)

    def to_bytes(self):
        words = [0] * (DESCRIPTOR_BYTES // 4)
        words[0] = (self.job_tag & 0xFFFF) | ((self.num_cce & 0xFF) << 16) | ((self.num_cand & 0xFF) << 24)
        words[1] = ((self.num_rnti & 0xF) | ((self.osd_enable & 1) << 8) | ((self.dup_enable & 1) << 9)
                    | ((self.adaptive & 1) << 10) | ((self.early_reject & 1) << 11)
                    | ((self.pbch & 1) << 12) | ((self.osd_rnti_mask & 0xFF) << 16))
        words[2] = self.cycle_budget & 0xFFFFFFFF
        words[3] = self.occasion & 0xFF
        words[4] = self.result_addr & 0xFFFFFFFF
        words[5] = (self.result_addr >> 32) & 0xFFFFFFFF
        words[6] = self.status_addr & 0xFFFFFFFF
        words[7] = (self.status_addr >> 32) & 0xFFFFFFFF
        for r in range(MAX_RNTIS):
            words[8 + r // 2] |= (self.rnti[r] & 0xFFFF) << (16 * (r % 2))
        for index, word in self.reserved_words.items():
            words[index] = word
        for i, entry in enumerate(self.candidates[:MAX_CANDIDATES]):
            words[16 + i] = entry.word() if hasattr(entry, "word") else entry
        return b"".join(w.to_bytes(4, "little") for w in words)

    @classmethod
    def from_bytes(cls, image):
        words = [int.from_bytes(image[4 * i: 4 * i + 4], "little") for i in range(DESCRIPTOR_BYTES // 4)]
        desc = cls()
        desc.job_tag = words[0] & 0xFFFF
        desc.num_cce = (words[0] >> 16) & 0xFF
        desc.num_cand = (words[0] >> 24) & 0xFF
        desc.num_rnti = words[1] & 0xF
        desc.osd_enable = (words[1] >> 8) & 1
        desc.dup_enable = (words[1] >> 9) & 1
        desc.adaptive = (words[1] >> 10) & 1
        desc.early_reject = (words[1] >> 11) & 1
        desc.pbch = (words[1] >> 12) & 1
        desc.osd_rnti_mask = (words[1] >> 16) & 0xFF
        desc.cycle_budget = words[2]
        desc.occasion = words[3] & 0xFF
        desc.result_addr = words[4] | (words[5] << 32)
        desc.status_addr = words[6] | (words[7] << 32)
        desc.rnti = [(words[8 + r // 2] >> (16 * (r % 2))) & 0xFFFF for r in range(MAX_RNTIS)]
        entry = PbchEntry if desc.pbch else CandidateEntry
        desc.candidates = [entry.from_word(words[16 + i]) for i in range(MAX_CANDIDATES)]
        return desc


@dataclass
class Record:
    outcome: int = FAIL
    payload: np.ndarray = None
    osd: int = 0
    duplicate: int = 0
    multiple_match: int = 0
    osd_skipped: int = 0
    rnti_index: int = 0
    rnti_value: int = 0
    metric: int = 0
    confidence: int = 0
    kept_index: int = 0
    check_code: int = 0
    dci_size: int = 0
    al_log2: int = 0
    two_path: int = 0
    escalated: int = 0
    rejected: int = 0

    def to_bytes(self):
        words = [0] * 8
        if self.payload is not None:
            for j, bit in enumerate(self.payload):
                if bit:
                    words[j // 32] |= 1 << (j % 32)
        words[5] = ((self.outcome & 0xF) | ((self.osd & 1) << 4) | ((self.duplicate & 1) << 5)
                    | ((self.multiple_match & 1) << 6) | ((self.osd_skipped & 1) << 7)
                    | ((self.rnti_index & 0x7) << 8) | ((self.two_path & 1) << 11)
                    | ((self.escalated & 1) << 12) | ((self.rejected & 1) << 13)
                    | ((self.rnti_value & 0xFFFF) << 16))
        words[6] = (self.metric & 0xFFFF) | ((self.confidence & 0xFFF) << 16)
        words[7] = ((self.kept_index & 0x3F) | ((self.check_code & 0xFF) << 8)
                    | ((self.dci_size & 0xFF) << 16) | ((self.al_log2 & 0x7) << 24))
        return b"".join(w.to_bytes(4, "little") for w in words)

    @classmethod
    def from_bytes(cls, image):
        words = [int.from_bytes(image[4 * i: 4 * i + 4], "little") for i in range(8)]
        record = cls()
        record.outcome = words[5] & 0xF
        record.osd = (words[5] >> 4) & 1
        record.duplicate = (words[5] >> 5) & 1
        record.multiple_match = (words[5] >> 6) & 1
        record.osd_skipped = (words[5] >> 7) & 1
        record.rnti_index = (words[5] >> 8) & 0x7
        record.two_path = (words[5] >> 11) & 1
        record.escalated = (words[5] >> 12) & 1
        record.rejected = (words[5] >> 13) & 1
        record.rnti_value = words[5] >> 16
        record.metric = words[6] & 0xFFFF
        record.confidence = (words[6] >> 16) & 0xFFF
        record.kept_index = words[7] & 0x3F
        record.check_code = (words[7] >> 8) & 0xFF
        record.dci_size = (words[7] >> 16) & 0xFF
        record.al_log2 = (words[7] >> 24) & 0x7
        bits = [(words[j // 32] >> (j % 32)) & 1 for j in range(160)]
        record.payload = np.array(bits[: max(record.dci_size, 0)], dtype=np.uint8)
        return record


@dataclass
class Status:
    job_tag: int = 0
    completion: int = COMPLETION_OK
    flags: int = 0
    check_code: int = 0
    check_index: int = 0xFF
    num_cand: int = 0
    cces_arrived: int = 0
    passes: int = 0
    osd_attempts: int = 0
    osd_passes: int = 0
    duplicates: int = 0
    cycles: int = 0
    ring_index: int = 0
    escalations: int = 0
    rejections: int = 0

    def to_bytes(self):
        words = [0] * 8
        words[0] = (self.job_tag & 0xFFFF) | ((self.completion & 0x7) << 16) | self.flags
        words[1] = ((self.check_code & 0xFF) | ((self.check_index & 0xFF) << 8)
                    | ((self.num_cand & 0xFF) << 16) | ((self.cces_arrived & 0xFF) << 24))
        words[2] = ((self.passes & 0xFF) | ((self.osd_attempts & 0xFF) << 8)
                    | ((self.osd_passes & 0xFF) << 16) | ((self.duplicates & 0xFF) << 24))
        words[3] = self.cycles & 0xFFFFFFFF
        words[4] = ((self.ring_index & 0xFFFF) | ((self.escalations & 0xFF) << 16)
                    | ((self.rejections & 0xFF) << 24))
        return b"".join(w.to_bytes(4, "little") for w in words)

    @classmethod
    def from_bytes(cls, image):
        words = [int.from_bytes(image[4 * i: 4 * i + 4], "little") for i in range(8)]
        return cls(words[0] & 0xFFFF, (words[0] >> 16) & 0x7, words[0] & 0x1F000000,
                   words[1] & 0xFF, (words[1] >> 8) & 0xFF, (words[1] >> 16) & 0xFF, words[1] >> 24,
                   words[2] & 0xFF, (words[2] >> 8) & 0xFF, (words[2] >> 16) & 0xFF, words[2] >> 24,
                   words[3], words[4] & 0xFFFF, (words[4] >> 16) & 0xFF, words[4] >> 24)
