from dataclasses import dataclass, field

from .construct import CCE_VALUES
from .job import ScenarioError, decode_job, header_fault, malformed_status, soft_values_from_beats
from .escalation import ESC_CLASSES, ESC_THRESHOLD_BITS, ESC_THRESHOLD_RESET
from .osd import ACCEPT_CLASSES, RESET_ACCEPT
from .pbch import PBCH_FLOOR_BITS, PBCH_FLOOR_RESET, REG_PBCH_FLOOR
from .rejection import (REG_REJECT_THRESHOLD, REJECT_CLASSES, REJECT_THRESHOLD_BITS, REJECT_THRESHOLD_REGS,
                        REJECT_THRESHOLD_RESET_VALUES, reg_reject_threshold)
from .layout import (ABORTED, COMPLETION_ABORTED, COMPLETION_MALFORMED, DESCRIPTOR_BYTES, FLAG_OVERRUN, FLAG_SYNC, FLAG_TIMEOUT,
                     FLAG_UNDERRUN, FLAG_WRITE_ERROR, RECORD_BYTES, STREAM_FLAGS, Descriptor)

BLOCK_ID = 0x52574231

# register offsets
REG_ID = 0x000
REG_CTRL = 0x004
REG_STATUS = 0x008
REG_RING_BASE_LO = 0x010
REG_RING_BASE_HI = 0x014
REG_RING_SIZE = 0x018
REG_RING_HEAD = 0x01C
REG_RING_TAIL = 0x020
REG_IRQ_STATUS = 0x024
REG_IRQ_ENABLE = 0x028
REG_STREAM_TIMEOUT = 0x02C
REG_ERROR = 0x030
COUNTERS = {
    "jobs": 0x040, "records": 0x044, "passes": 0x048, "malformed": 0x04C,
    "stream_errors": 0x050, "osd_attempts": 0x054, "osd_passes": 0x058, "escalations": 0x05C,
    "rejections": 0x060,
}

# OSD_THRESHOLD of class c at 0x080 + 8c, OSD_FLOOR at 0x084 + 8c
REG_OSD_ACCEPT = 0x080
THRESHOLD_BITS = 0xFFFF
FLOOR_BITS = 0xFFFFF


def reg_osd_threshold(osd_class):
    return REG_OSD_ACCEPT + 8 * osd_class


def reg_osd_floor(osd_class):
    return REG_OSD_ACCEPT + 8 * osd_class + 4


OSD_ACCEPT_REGS = [offset for c in range(ACCEPT_CLASSES)
                   for offset in (reg_osd_threshold(c), reg_osd_floor(c))]

# ESC_THRESHOLD of class c at 0x100 + 4c
REG_ESC_THRESHOLD = 0x100


def reg_esc_threshold(esc_class):
    return REG_ESC_THRESHOLD + 4 * esc_class


ESC_THRESHOLD_REGS = [reg_esc_threshold(c) for c in range(ESC_CLASSES)]

IRQ_JOB_DONE = 1
IRQ_ERROR = 2
IRQ_STREAM = 4
IRQ_MALFORMED = 8

ERROR_DESC_READ = 1
ERROR_STATUS_ADDR = 2
ERROR_WRITE = 3

# a gap this close to the timeout could go either way once stalls are added
TIMEOUT_MARGIN = 2

# An abort of a job waiting for its occasion needs the occasion this many cycles away
WAITING_GAP = 20000

# Registers that a job's end moves, with the cycle from which each holds its new value, counted
# from the status write response as cycle 0. A read returns the cycle after its AR handshake.
END_REGISTERS = {REG_RING_HEAD: 2, REG_IRQ_STATUS: 3, **dict.fromkeys(COUNTERS.values(), 3)}


OCCASION_NUMBERS = 256


@dataclass
class Beat:
    tuser: int  # first beat of an occasion
    tlast: int
    data: bytes
    gap_before: int = 0
    number: int = 0  # occasion number, read only on a first beat
    hold: bool = False  # the testbench offers the beat only once a release step lets it go


@dataclass
class JobLog:
    ring_index: int
    descriptor: Descriptor
    outcome: str
    records: list = field(default_factory=list)
    status: object = None
    decodes: dict = field(default_factory=dict)  # candidate index: (final place, kind)
    rejections: dict = field(default_factory=dict)  # candidate index: (reject node or -1, nodes)


class _Blocked(Exception):
    pass


class _ResetPoint(Exception):
    pass


def job_counts(status, header_ok):
    """What a job adds to each counter at its end, from its status record. A job whose header
    failed its checks adds no records, passes or attempts, also when it ends ABORTED."""
    accepted = int(bool(header_ok))
    return {
        "jobs": 1,
        "records": status.num_cand * accepted,
        "passes": status.passes * accepted,
        "malformed": int(status.completion == COMPLETION_MALFORMED),
        "stream_errors": int(bool(status.flags & STREAM_FLAGS)) * accepted,
        "osd_attempts": status.osd_attempts * accepted,
        "osd_passes": status.osd_passes * accepted,
        "escalations": status.escalations * accepted,
        "rejections": status.rejections * accepted,
    }


def record_bursts(result_addr, records):
    """(address, beats) of each record burst, cut at the last record and at 4 KiB lines."""
    bursts = []
    address = result_addr
    end = result_addr + RECORD_BYTES * records
    while address < end:
        beats = min(16, (end - address) // 16, (0x1000 - (address & 0xFFF)) // 16)
        bursts.append((address, beats))
        address += 16 * beats
    return bursts


class Block:
    def __init__(self, setup, memory, beats, events, addr_width=40):
        self.setup = dict(setup)
        self.memory = {addr: bytes(data) for addr, data in memory.items()}
        self.beats = list(beats)
        self.events = list(events)
        self.addr_width = addr_width
        self.addr_mask = (1 << addr_width) - 1
        self.read_errors = set()
        self.write_errors = set()
        self.written = {}
        self.log = []
        self.position = 0
        self.beats_taken = 0
        self.beat_limit = None
        self.writes_point = None  # writes open at the next reset, which cuts a job in write-back
        self.reads_point = 0
        self.stream_point = None  # beats taken before an abort or reset of a held job
        self.alternatives = {}  # line address: (skipped form, decode group)
        self.cut_lines = set()  # lines that a reset in write-back may leave unwritten
        self.loose_status = set()
        self.loose_duplicates = set()
        self.osd_groups = 0
        self.hold = None  # where the next abort or reset meets the head job
        self.abort_attempt = None
        self.abort_after_final = None
        self.cut_before_writeback = False
        self.rejection_used = False  # a job with early_reject or a REJECT_THRESHOLD write
        self.pbch_used = False  # a PBCH job or a PBCH_FLOOR write
        self._reset_state()

    # STATE
    def _reset_state(self):
        self.enable = 0
        self.halted = 0
        self.ring_base = 0
        self.ring_size = 0
        self.head = 0
        self.tail = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.stream_timeout = 0
        self.error = 0
        self.osd_accept = [list(entry) for entry in RESET_ACCEPT]
        self.esc_threshold = list(ESC_THRESHOLD_RESET)
        self.reject_threshold = list(REJECT_THRESHOLD_RESET_VALUES)
        self.pbch_floor = PBCH_FLOOR_RESET
        self.counters = {name: 0 for name in COUNTERS}
        self.drop_mode = "to_tuser"
        self.fetch_opened = False
        self.confirmed_jobs = 0
        self.completed_jobs = 0
        self.ends = []  # (ring index, registers before, registers after) of each job's end

    def _apply_setup(self):
        s = self.setup
        if not s.get("register_setup", 1):
            return
        self.write_reg(REG_RING_BASE_LO, s.get("ring_base", 0) & 0xFFFFFFFF)
        self.write_reg(REG_RING_BASE_HI, s.get("ring_base", 0) >> 32)
        self.write_reg(REG_RING_SIZE, s.get("ring_size", 0))
        self.write_reg(REG_STREAM_TIMEOUT, s.get("stream_timeout", 0))
        for c in range(ACCEPT_CLASSES):
            if "osd_threshold" in s:
                self.write_reg(reg_osd_threshold(c), s["osd_threshold"])
            if "osd_floor" in s:
                self.write_reg(reg_osd_floor(c), s["osd_floor"])
        for c in range(ACCEPT_CLASSES):
            if f"osd_threshold_{c}" in s:
                self.write_reg(reg_osd_threshold(c), s[f"osd_threshold_{c}"])
            if f"osd_floor_{c}" in s:
                self.write_reg(reg_osd_floor(c), s[f"osd_floor_{c}"])
        for c in range(ESC_CLASSES):
            if f"esc_threshold_{c}" in s or "esc_threshold" in s:
                self.write_reg(reg_esc_threshold(c), s.get(f"esc_threshold_{c}", s.get("esc_threshold")))
        for c in range(REJECT_CLASSES):
            if f"reject_threshold_{c}" in s or "reject_threshold" in s:
                self.write_reg(reg_reject_threshold(c),
                               s.get(f"reject_threshold_{c}", s.get("reject_threshold")))
        if "pbch_floor" in s:
            self.write_reg(REG_PBCH_FLOOR, s["pbch_floor"])
        self.write_reg(REG_IRQ_ENABLE, s.get("irq_enable", 0))
        self.write_reg(REG_CTRL, 1)
        self.write_reg(REG_RING_TAIL, s.get("tail", 0))

    # REGISTERS
    def write_reg(self, offset, value, strobe=0xF):
        offset &= 0xFFC
        value &= 0xFFFFFFFF
        if strobe & 0xF != 0xF:
            lanes = sum(0xFF << (8 * lane) for lane in range(4) if (strobe >> lane) & 1)
            if offset == REG_IRQ_STATUS:
                value &= lanes
            elif offset == REG_CTRL and not strobe & 1:
                return
            elif offset != REG_CTRL:
                value = (self.read_reg(offset) & ~lanes) | (value & lanes)
        if offset == REG_CTRL:
            if value & 2 and self.hold:
                self._abort_held()
            elif value & 2:
                self._abort(value & 1)
            if value & 1:
                self.enable = 1
                self.halted = 0
            else:
                self.enable = 0
        elif offset == REG_RING_BASE_LO:
            self.ring_base = (self.ring_base & ~0xFFFFFFFF) | (value & 0xFFFFFF00)
        elif offset == REG_RING_BASE_HI:
            high_bits = self.addr_width - 32
            self.ring_base = (self.ring_base & 0xFFFFFFFF) | ((value & ((1 << high_bits) - 1)) << 32)
        elif offset == REG_RING_SIZE:
            self.ring_size = value & 0xF
        elif offset == REG_RING_TAIL:
            self.tail = value & 0xFFFF
        elif offset == REG_IRQ_STATUS:
            self.irq_status &= ~value & 0xF
        elif offset == REG_IRQ_ENABLE:
            self.irq_enable = value & 0xF
        elif offset == REG_STREAM_TIMEOUT:
            self.stream_timeout = value & 0xFFFFFF
        elif offset in OSD_ACCEPT_REGS:
            index = (offset - REG_OSD_ACCEPT) // 4
            self.osd_accept[index // 2][index % 2] = value & (FLOOR_BITS if index % 2 else THRESHOLD_BITS)
        elif offset in ESC_THRESHOLD_REGS:
            self.esc_threshold[(offset - REG_ESC_THRESHOLD) // 4] = value & ESC_THRESHOLD_BITS
        elif offset in REJECT_THRESHOLD_REGS:
            # Decodes take the threshold as they start, so a write with a job posted would land
            # in a job whose decodes may or may not have started.
            if self.enable and self._has_posted_job():
                raise ScenarioError("a REJECT_THRESHOLD write while a job is posted depends on timing")
            self.reject_threshold[(offset - REG_REJECT_THRESHOLD) // 4] = value & REJECT_THRESHOLD_BITS
            self.rejection_used = True
        elif offset == REG_PBCH_FLOOR:
            # read by each decode as it starts, so the same hazard as a rejection threshold
            if self.enable and self._has_posted_job():
                raise ScenarioError("a PBCH_FLOOR write while a job is posted depends on timing")
            self.pbch_floor = value & PBCH_FLOOR_BITS
            self.pbch_used = True
        if self.enable and self._has_posted_job():
            self.fetch_opened = True

    def read_reg(self, offset):
        offset &= 0xFFC
        values = {
            REG_ID: BLOCK_ID,
            REG_CTRL: self.enable,
            REG_STATUS: 1 | (self.halted << 1),
            REG_RING_BASE_LO: self.ring_base & 0xFFFFFF00,
            REG_RING_BASE_HI: self.ring_base >> 32,
            REG_RING_SIZE: self.ring_size,
            REG_RING_HEAD: self.head,
            REG_RING_TAIL: self.tail,
            REG_IRQ_STATUS: self.irq_status,
            REG_IRQ_ENABLE: self.irq_enable,
            REG_STREAM_TIMEOUT: self.stream_timeout,
            REG_ERROR: self.error,
            REG_PBCH_FLOOR: self.pbch_floor,
        }
        for c, (threshold, floor) in enumerate(self.osd_accept):
            values[reg_osd_threshold(c)] = threshold
            values[reg_osd_floor(c)] = floor
        for c, threshold in enumerate(self.esc_threshold):
            values[reg_esc_threshold(c)] = threshold
        for c, threshold in enumerate(self.reject_threshold):
            values[reg_reject_threshold(c)] = threshold
        for name, counter_offset in COUNTERS.items():
            values[counter_offset] = self.counters[name] & 0xFFFFFFFF
        return values.get(offset, 0)

    def _end_registers(self):
        return {offset: self.read_reg(offset) for offset in END_REGISTERS}

    def register_offsets(self):
        """Registers compared at the end of a run. REJECT_THRESHOLD is compared only in a run that
        uses early rejection and PBCH_FLOOR only in a run with PBCH, and the register test reads their
        reset values."""
        rejection = list(REJECT_THRESHOLD_REGS) if self.rejection_used else []
        rejection += [REG_PBCH_FLOOR] if self.pbch_used else []
        return ([REG_ID, REG_CTRL, REG_STATUS, REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE,
                 REG_RING_HEAD, REG_RING_TAIL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_STREAM_TIMEOUT,
                 REG_ERROR] + list(COUNTERS.values()) + OSD_ACCEPT_REGS + ESC_THRESHOLD_REGS
                + rejection + [0x0FC])

    def _abort(self, enable_too):
        # Posted descriptors that ENABLE never let the engine see are not held.
        if self._has_posted_job():
            if self.fetch_opened:
                raise ScenarioError("abort with jobs held depends on timing")
            if enable_too:
                raise ScenarioError("a write of 0x3 may fetch a posted descriptor before the abort")
        self.drop_mode = "to_tuser"

    def _halt(self, code, ring_index):
        if not self.irq_status & IRQ_ERROR:
            self.error = code | (ring_index << 16)
        self.irq_status |= IRQ_ERROR
        self.enable = 0
        self.halted = 1

    # MEMORY
    def _read_line(self, addr):
        return self.memory.get(addr & self.addr_mask, bytes(16))

    def _write_bytes(self, addr, data):
        errors = False
        for offset in range(0, len(data), 16):
            line = (addr + offset) & self.addr_mask
            if line in self.write_errors:
                errors = True
                self.written[line] = None
                continue
            self.memory[line] = bytes(data[offset: offset + 16])
            self.written[line] = self.memory[line]
            self.cut_lines.discard(line)
        return errors

    # STREAM
    def _ring_entries(self):
        return 1 << self.ring_size

    def _has_posted_job(self):
        return self._posted_jobs() != 0

    def _posted_jobs(self):
        return (self.tail - self.head) % self._ring_entries()

    def _next_beat(self):
        if self.beat_limit is not None and self.beats_taken >= self.beat_limit:
            raise _ResetPoint()
        if self.position >= len(self.beats):
            return None
        return self.beats[self.position]

    def _take(self):
        self.position += 1
        self.beats_taken += 1

    def _timed_out(self, beat):
        if self.stream_timeout == 0:
            return False
        gap = beat.gap_before if beat is not None else None
        if gap is None:
            return True
        if gap >= TIMEOUT_MARGIN * self.stream_timeout:
            return True
        if gap * TIMEOUT_MARGIN > self.stream_timeout:
            raise ScenarioError(f"gap {gap} too close to the timeout {self.stream_timeout}")
        return False

    def _drop(self):
        while self.drop_mode:
            beat = self._next_beat()
            if beat is None:
                raise _Blocked()
            if beat.tuser:
                self.drop_mode = None
                return
            self._take()
            if self.drop_mode == "to_tlast_or_tuser" and beat.tlast:
                self.drop_mode = None

    def _wait_first_beat(self, flag_sync, occasion):
        """Flags of the wait, and whether the job's own occasion starts; an ahead beat stays."""
        flags = 0
        while True:
            self._drop()
            beat = self._next_beat()
            if beat is None:
                raise _Blocked()
            if not beat.tuser:
                self._take()
                if flag_sync:
                    flags |= FLAG_SYNC
                continue
            distance = (beat.number - occasion) % OCCASION_NUMBERS
            if distance == 0:
                return flags, True
            if distance < OCCASION_NUMBERS // 2:
                return flags, False

            # behind: its occasion is dropped to its tlast or the next first beat
            self._take()
            if not beat.tlast:
                self.drop_mode = "to_tlast_or_tuser"

    def _receive(self, num_cce, occasion):
        """Take one occasion; returns (flags, beat data, values taken)."""
        flags, started = self._wait_first_beat(True, occasion)
        if not started:
            return flags | FLAG_UNDERRUN, [], 0
        expected_values = CCE_VALUES * num_cce
        expected_beats = -(-expected_values // 16)
        data = []
        count = 0
        while True:
            beat = self._next_beat()
            if count > 0:
                if self._timed_out(beat):
                    self.drop_mode = "to_tuser"
                    return flags | FLAG_UNDERRUN | FLAG_TIMEOUT, data, len(data) * 16
                if beat is None:
                    raise _Blocked()
                if beat.tuser:
                    return flags | FLAG_UNDERRUN | FLAG_SYNC, data, len(data) * 16
            self._take()
            data.append(beat.data)
            count += 1
            if count == expected_beats:
                if not beat.tlast:
                    self.drop_mode = "to_tlast_or_tuser"
                    flags |= FLAG_OVERRUN
                return flags, data, expected_values
            if beat.tlast:
                return flags | FLAG_UNDERRUN, data, len(data) * 16

    def _receive_malformed(self, occasion):
        if not self._wait_first_beat(False, occasion)[1]:
            return
        count = 0
        while True:
            beat = self._next_beat()
            if count > 0:
                if self._timed_out(beat):
                    self.drop_mode = "to_tuser"
                    return
                if beat is None:
                    raise _Blocked()
                if beat.tuser:
                    return
            self._take()
            count += 1
            if beat.tlast:
                return

    # JOBS
    def _run_job(self):
        index = self.head
        address = (self.ring_base + DESCRIPTOR_BYTES * index) & self.addr_mask
        for line in range(0, DESCRIPTOR_BYTES, 16):
            if (address + line) & self.addr_mask in self.read_errors:
                self._halt(ERROR_DESC_READ, index)
                self.log.append(JobLog(index, None, "DESC_READ"))
                return
        image = b"".join(self._read_line(address + line) for line in range(0, DESCRIPTOR_BYTES, 16))
        desc = Descriptor.from_bytes(image)
        status_addr = desc.status_addr & self.addr_mask
        result_addr = desc.result_addr & self.addr_mask
        if status_addr & 0x1F:
            self._halt(ERROR_STATUS_ADDR, index)
            self.log.append(JobLog(index, desc, "STATUS_ADDR"))
            return

        decodes = {}
        rejections = {}
        self.rejection_used |= bool(desc.early_reject)
        self.pbch_used |= bool(desc.pbch)
        fault = header_fault(desc)
        if fault:
            self._receive_malformed(desc.occasion)
            result_records = []
            status = malformed_status(desc, fault, index)
        else:
            flags, data, count = self._receive(desc.num_cce, desc.occasion)
            values = soft_values_from_beats(data, count)
            cces_arrived = min(count // CCE_VALUES, desc.num_cce)
            result = decode_job(desc, values, cces_arrived, flags, index,
                                [tuple(entry) for entry in self.osd_accept],
                                self.setup.get("osd_sure_budget"), self.abort_attempt,
                                self.setup.get("osd_elapsed_floor", 0), list(self.esc_threshold),
                                self.abort_after_final, list(self.reject_threshold),
                                self.pbch_floor)
            result_records = result.records
            status = result.status
            decodes = result.decode_of
            rejections = {i: (info.reject_node, info.nodes) for info in result.decode_info
                          if info.tested for i in info.members if result_records[i].outcome != ABORTED}
            self._note_alternatives(result, result_addr, status_addr)

        if self.writes_point is not None:
            self._cut_in_writeback(index, desc, result_records, status)
        if self.cut_before_writeback:
            self.log.append(JobLog(index, desc, "CUT_BEFORE_WRITEBACK", result_records, status))
            raise _ResetPoint()

        aborting = self.abort_attempt is not None or self.abort_after_final is not None
        outcome = "MALFORMED" if fault else "ABORTED" if aborting else "OK"
        self._write_back(JobLog(index, desc, outcome, result_records, status, decodes, rejections),
                         not fault)

    def _write_back(self, entry, header_ok):
        index, desc, result_records, status = entry.ring_index, entry.descriptor, entry.records, entry.status
        result_addr = desc.result_addr & self.addr_mask
        status_addr = desc.status_addr & self.addr_mask
        write_error = False
        for i, record in enumerate(result_records):
            write_error |= self._write_bytes(result_addr + RECORD_BYTES * i, record.to_bytes())
        if write_error:
            status.flags |= FLAG_WRITE_ERROR
        status_error = self._write_bytes(status_addr, status.to_bytes())

        before = self._end_registers()
        self.head = (self.head + 1) % self._ring_entries()
        self.completed_jobs += 1
        counts = job_counts(status, header_ok)
        for name, count in counts.items():
            self.counters[name] = (self.counters[name] + count) & 0xFFFFFFFF
        self.irq_status |= IRQ_JOB_DONE
        if counts["malformed"]:
            self.irq_status |= IRQ_MALFORMED
        if counts["stream_errors"]:
            self.irq_status |= IRQ_STREAM
        if write_error or status_error:
            self._halt(ERROR_WRITE, index)
        self.ends.append((index, before, self._end_registers()))
        self.log.append(entry)

    def _note_alternatives(self, result, result_addr, status_addr):
        """Record lines that may take the OSD-skipped form instead, one group per decode."""
        for offset in range(0, RECORD_BYTES * len(result.records), 16):
            self.alternatives.pop((result_addr + offset) & self.addr_mask, None)
        self.loose_status.discard(status_addr & self.addr_mask)
        self.loose_duplicates.discard(status_addr & self.addr_mask)
        groups = {}
        for i, (record, decode_number) in result.alternatives.items():
            group = groups.setdefault(decode_number, self.osd_groups + len(groups))
            image = record.to_bytes()
            for offset in range(0, RECORD_BYTES, 16):
                line = (result_addr + RECORD_BYTES * i + offset) & self.addr_mask
                self.alternatives[line] = (image[offset: offset + 16], group)
        self.osd_groups += len(groups)
        if result.loose:
            self.loose_status.add(status_addr & self.addr_mask)
        if result.loose_duplicates:
            self.loose_duplicates.add(status_addr & self.addr_mask)

    def _run_until(self, head=None):
        """Run jobs until head is reached, or as far as possible when head is None."""
        while self.enable and self._has_posted_job():
            if head is not None and self.head == head:
                return
            saved = (self.position, self.beats_taken, self.drop_mode)
            try:
                self._run_job()
            except _Blocked:
                self.position, self.beats_taken, self.drop_mode = saved
                break
        if not self._has_posted_job():
            self.fetch_opened = False
        if head is not None and self.head != head:
            raise ScenarioError(f"head never reaches {head}, stops at {self.head}")

    def _cut_in_writeback(self, index, desc, records, status):
        """Reset point with the job's writes in flight. Each of its lines holds either the job's
        line or its earlier contents, as the testbench saw the writes."""
        result_addr = desc.result_addr & self.addr_mask
        status_addr = desc.status_addr & self.addr_mask
        bursts = len(record_bursts(result_addr, len(records)))
        if self.writes_point > max(bursts, 1):
            raise ScenarioError(f"job {index} writes {bursts} record bursts, so {self.writes_point} "
                                "writes are never open together")
        others = self._posted_jobs() - 1
        if others and not self.reads_point:
            raise ScenarioError("a job posted during write-back may take its occasion before the "
                                "reset, so a wait_reads must hold the reset inside its read")
        if self.reads_point and not others:
            raise ScenarioError("wait_reads with no further job posted to fetch")
        self._write_bytes(result_addr, b"".join(record.to_bytes() for record in records))
        self._write_bytes(status_addr, status.to_bytes())
        self._mark_cut(desc, len(records))
        self.log.append(JobLog(index, desc, "CUT_IN_WRITEBACK", records, status))
        raise _ResetPoint()

    def _mark_cut(self, desc, records):
        result_addr = desc.result_addr & self.addr_mask
        status_addr = desc.status_addr & self.addr_mask
        lines = [(result_addr + offset) & self.addr_mask for offset in range(0, RECORD_BYTES * records, 16)]
        lines += [(status_addr + offset) & self.addr_mask for offset in range(0, RECORD_BYTES, 16)]
        for line in lines:
            if line in self.alternatives or status_addr in self.loose_status:
                raise ScenarioError("a job cut by a reset needs exact records, so a budget of 0 or "
                                    "one that fits every attempt")
            if line in self.write_errors:
                raise ScenarioError("a job cut by a reset with a write error")
        self.cut_lines.update(lines)

    def _held_job(self):
        if not (self.enable and self._posted_jobs() == 1):
            raise ScenarioError("a held job needs exactly one job posted, the one to hold")
        if self.beat_limit is not None or self.writes_point is not None:
            raise ScenarioError("a held job and a reset point together")
        if self.completed_jobs != self.confirmed_jobs:
            raise ScenarioError("a job may or may not complete before the abort or reset")
        if self.stream_point is None:
            raise ScenarioError("a held job needs a wait_stream at the end of its occasion")

    def _check_held_point(self):
        # No later occasion can start early, because tready is low with no bound job waiting.
        if self.position != self.stream_point:
            raise ScenarioError(f"the held job's occasion ends at beat {self.position}, "
                                f"not at the wait_stream point {self.stream_point}")
        self.stream_point = None

    def _abort_held(self):
        """Abort with the head job held in an OSD attempt, with every outcome of it final, or with
        a number of its decodes final in the order of final outcomes (a list hold, whose second
        argument may name an OSD attempt then in flight)."""
        self._held_job()
        kind, attempt, in_flight = self.hold
        if kind == "cut":
            raise ScenarioError("a cut hold places a reset, not an abort")
        if kind == "waiting":
            self._abort_waiting()
            return
        self.hold = None
        if kind == "list":
            self.abort_after_final = attempt
            self.abort_attempt = in_flight
        else:
            self.abort_attempt = attempt if kind == "osd" else 0
        try:
            self._run_job()
        except _Blocked:
            raise ScenarioError("the held job's occasion never ends")
        finally:
            self.abort_attempt = None
            self.abort_after_final = None
        if self.log[-1].outcome != "ABORTED":
            raise ScenarioError("a held job must be an accepted job")
        self._check_held_point()
        self.drop_mode = "to_tuser"

    def _abort_waiting(self):
        """Abort with the head job, whose header failed its checks, bound and waiting for the first
        beat of its occasion. It writes its status with completion ABORTED and its header code."""
        self.hold = None
        index = self.head
        address = (self.ring_base + DESCRIPTOR_BYTES * index) & self.addr_mask
        desc = Descriptor.from_bytes(b"".join(self._read_line(address + line)
                                              for line in range(0, DESCRIPTOR_BYTES, 16)))
        fault = header_fault(desc)
        if not fault or desc.status_addr & 0x1F:
            raise ScenarioError("a waiting hold needs a job whose header fails its checks")
        self._drop()
        beat = self._next_beat()
        if self.position != self.stream_point or beat is None or not beat.tuser:
            raise ScenarioError("a waiting job must have taken no beat, with a first beat next")
        if beat.gap_before < WAITING_GAP:
            raise ScenarioError(f"the occasion after a waiting hold needs a gap of {WAITING_GAP} "
                                "cycles, so that it comes after the abort")
        status = malformed_status(desc, fault, index)
        status.completion = COMPLETION_ABORTED
        self._write_back(JobLog(index, desc, "ABORTED", [], status), False)
        self.stream_point = None
        self.drop_mode = "to_tuser"

    def _reset_held(self):
        """Reset with the head job decoding after its occasion, before its write-back. The job
        writes nothing, whether it is in list decoding, OSD or duplicate removal. A cut hold puts
        the reset anywhere after the occasion, write-back and completion included, so each line of
        the job may hold the job's line or its earlier contents."""
        self._held_job()
        kind = self.hold[0]
        self.hold = None
        if kind == "cut":
            try:
                self._run_job()
            except _Blocked:
                raise ScenarioError("the held job's occasion never ends")
            entry = self.log[-1]
            if entry.status is None or entry.outcome == "MALFORMED":
                raise ScenarioError("a cut hold needs an accepted job")
            self._mark_cut(entry.descriptor, len(entry.records))
        else:
            self.cut_before_writeback = True
            try:
                self._run_job()
                raise ScenarioError("the held job never reaches its decode")
            except _ResetPoint:
                pass
            except _Blocked:
                raise ScenarioError("the held job's occasion never ends")
            finally:
                self.cut_before_writeback = False
        self._check_held_point()
        self.log.append(JobLog(self.head, None, "RESET"))
        self._reset_state()
        self._apply_setup()

    def _reset(self):
        if self.hold:
            self._reset_held()
            return
        if self.beat_limit is None and self.writes_point is None:
            raise ScenarioError("reset needs a wait_beats, wait_writes or hold before it")
        try:
            while True:
                if not (self.enable and self._has_posted_job()):
                    raise ScenarioError("reset point beyond the posted jobs")
                self._run_job()
                if self.completed_jobs != self.confirmed_jobs:
                    raise ScenarioError("a job may or may not complete before the reset")
        except _ResetPoint:
            pass
        except _Blocked:
            raise ScenarioError("stream ends before the reset point")
        self.beat_limit = None
        self.writes_point = None
        self.reads_point = 0
        self.log.append(JobLog(self.head, None, "RESET"))
        self._reset_state()
        self._apply_setup()

    # READS PLACED AGAINST A JOB'S END
    def _read_at_status(self, cycle, offset):
        """Ring index of the next job to end, and what a read returns whose AR handshake falls the
        given number of cycles after that job's status write response."""
        if offset not in END_REGISTERS:
            raise ScenarioError(f"register {offset:03x} does not move at a fixed cycle of a job's end")
        if cycle < 1:
            raise ScenarioError("a read placed at a job's end is driven after the response is seen, "
                                "so from cycle 1 on")
        if self.completed_jobs == self.confirmed_jobs:
            if not (self.enable and self._has_posted_job()):
                raise ScenarioError("a read placed at a job's end with no job posted")
            self._run_until(head=(self.head + 1) % self._ring_entries())
        if self.completed_jobs != self.confirmed_jobs + 1:
            raise ScenarioError("a read placed at a job's end needs exactly one job to end first")
        index, before, after = self.ends[-1]
        if (before[REG_IRQ_STATUS] ^ after[REG_IRQ_STATUS]) & IRQ_ERROR:
            raise ScenarioError(f"job {index} halts the engine, whose error has no fixed cycle")
        self.confirmed_jobs = self.completed_jobs
        return index, after[offset] if cycle + 1 >= END_REGISTERS[offset] else before[offset]

    def _read_held(self, offset):
        """Ring index of the job at the head and what a read returns before its status write
        response. Nothing is counted while a job runs."""
        if self.completed_jobs != self.confirmed_jobs:
            raise ScenarioError("a read during a job that may come after the job's end")
        if not (self.enable and self._has_posted_job()):
            raise ScenarioError("a read during a job with no job posted")
        return self.head, self.read_reg(offset)

    # EVENTS
    def run(self):
        self._apply_setup()
        beats_base = 0
        for number, event in enumerate(self.events):
            name, args = event[0], event[1:]
            if name == "wait_head":
                if self.writes_point is not None:
                    raise ScenarioError("wait_head between wait_writes and its reset")
                self._run_until(head=args[0])
                self.confirmed_jobs = self.completed_jobs
            elif name == "wait_beats":
                if self.writes_point is not None:
                    raise ScenarioError("wait_beats between wait_writes and its reset")
                self.beat_limit = beats_base + args[0]
            elif name in ("wait_writes", "wait_answers") and self.hold and self.hold[0] == "cut":
                pass
            elif name == "wait_writes":
                if self.beat_limit is not None or self.writes_point is not None:
                    raise ScenarioError("a second reset point before the reset")
                if args[0] < 1:
                    raise ScenarioError("wait_writes needs at least one write")
                if not (self.enable and self._posted_jobs() == 1):
                    raise ScenarioError("wait_writes needs exactly one job posted, the one to cut")
                self.writes_point = args[0]
            elif name == "wait_answers":
                if self.writes_point is None:
                    raise ScenarioError("wait_answers holds only a reset in write-back")
                self.writes_point = max(self.writes_point, args[0])
            elif name == "wait_reads":
                if self.writes_point is None:
                    raise ScenarioError("wait_reads holds only a reset in write-back")
                if args[0] != 1:
                    raise ScenarioError("one descriptor read at most is open during write-back")
                self.reads_point = args[0]
            elif name == "hold":
                if args[0] not in ("osd", "final", "cut", "waiting", "list"):
                    raise ValueError(f"unknown hold {args[0]}")
                self.hold = (args[0], args[1] if len(args) > 1 else 0, args[2] if len(args) > 2 else None)
            elif name == "reset":
                self._reset()
            elif name == "wait_stream":
                self.stream_point = args[0]
            elif name in ("wait_cycles", "wait_responses", "forbid_fetch", "allow_fetch"):
                pass
            elif name == "read_reg":
                if args[1] is None:
                    self.events[number] = (name, args[0], self.read_reg(args[0]))
            elif name == "read_at_status":
                index, value = self._read_at_status(args[1], args[2])
                self.events[number] = (name, index, args[1], args[2], value)
            elif name == "read_held":
                index, value = self._read_held(args[1])
                self.events[number] = (name, index, args[1], value)
            elif name == "write_reg":
                self.write_reg(args[0], args[1])
            elif name == "write_strb":
                self.write_reg(args[0], args[1], args[2])
            elif name == "tail":
                self.write_reg(REG_RING_TAIL, args[0])
            elif name == "read_error":
                self.read_errors.add(args[0] & self.addr_mask & ~0xF)
            elif name == "write_error":
                self.write_errors.add(args[0] & self.addr_mask & ~0xF)
            elif name == "write_mem":
                self.memory[args[0] & self.addr_mask] = bytes(args[1])
            else:
                raise ValueError(f"unknown event {name}")
            beats_base = self.beats_taken
        if self.writes_point is not None:
            raise ScenarioError("wait_writes with no reset after it")
        if self.hold:
            raise ScenarioError("a held job with no abort or reset after it")
        self._run_until()
        if self._has_posted_job() and self.enable:
            raise ScenarioError(f"job at ring index {self.head} never completes")
        return self
