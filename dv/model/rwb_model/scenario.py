import numpy as np

from .block import COUNTERS, Beat, Block
from .channel import Occasion, named_rng
from .construct import CCE_VALUES, build_code, info_size, rate_matched_size
from .layout import (DESCRIPTOR_BYTES, OUTCOME_NAMES, RECORD_BYTES, CandidateEntry, Descriptor, Record,
                     PbchEntry, Status)
from .vectors import CUT, STATUS_CYCLES_MASK, STATUS_OSD_DUPLICATES_MASK, STATUS_OSD_MASK

RING_BASE = 0x0010_0000
RESULT_BASE = 0x0200_0000
STATUS_BASE = 0x0300_0000
POISON = bytes([0xA5] * 16)
FULL_MASK = bytes([0xFF] * 16)
# a job whose OSD attempts depend on the budget leaves these counters open
OSD_COUNTERS = [COUNTERS["passes"], COUNTERS["osd_attempts"], COUNTERS["osd_passes"]]

DEFAULT_SETUP = {
    "ring_base": RING_BASE, "ring_size": 4, "stream_timeout": 0,
    "irq_enable": 0xF, "tail": 0, "mem_latency_min": 2, "mem_latency_max": 24, "ar_stall": 20,
    "aw_stall": 20, "w_stall": 20, "b_stall": 20, "r_stall": 20, "stream_stall": 20, "watchdog": 0,
}


class Scenario:
    def __init__(self, name, seed):
        self.name = name
        self.seed = seed
        self.setup = dict(DEFAULT_SETUP)
        self.memory = {}
        self.beats = []
        self.events = []
        self.areas = []
        self.status_areas = set()
        self.next_slot = 0
        self.result_cursor = RESULT_BASE
        self.status_cursor = STATUS_BASE
        self.pending_gap = 0
        self.junk_bits = True
        self.sent = {}
        self.notes = []
        self.model = None
        self.descriptor_count = 0
        self.register_masks = {}
        # Abort and disable runs are modelled as the plain run they must agree with
        self.model_setup = {}
        self.model_beats = None
        self.model_events = None

    def rng(self, *names):
        return named_rng(self.name, self.seed, *names)

    # DESCRIPTORS
    def descriptor(self, num_cce, entries, rntis, tag=None, result_addr=None, status_addr=None, **fields):
        desc = Descriptor()
        self.descriptor_count += 1
        desc.job_tag = (0x1100 * self.descriptor_count) & 0xFFFF if tag is None else tag
        desc.num_cce = num_cce
        desc.candidates = [e if isinstance(e, (CandidateEntry, PbchEntry)) else CandidateEntry(*e)
                           for e in entries]
        desc.num_cand = len(desc.candidates)
        desc.num_rnti = len(rntis)
        desc.rnti = list(rntis) + [0] * (8 - len(rntis))
        for key, value in fields.items():
            setattr(desc, key, value)
        lines = max(1, min(desc.num_cand, 48)) * RECORD_BYTES // 16
        if result_addr is None:
            result_addr = self.result_cursor
            self.result_cursor += 16 * lines + 64
        if status_addr is None:
            status_addr = self.status_cursor
            self.status_cursor += 64
        desc.result_addr = result_addr
        desc.status_addr = status_addr
        self._poison(result_addr & ~0xF, lines)
        self._poison(status_addr & ~0xF, 2)
        self.status_areas.add(status_addr & ~0xF)
        return desc

    def _poison(self, addr, lines):
        addr &= (1 << 40) - 1
        for i in range(lines):
            line = addr + 16 * i
            self.memory.setdefault(line, POISON)
            if line not in self.areas:
                self.areas.append(line)

    def place(self, desc, slot=None):
        slot = self.next_slot if slot is None else slot
        image = desc.to_bytes()
        base = self.setup["ring_base"] + DESCRIPTOR_BYTES * slot
        for offset in range(0, DESCRIPTOR_BYTES, 16):
            self.memory[base + offset] = image[offset: offset + 16]
        self.next_slot = slot + 1
        return slot

    def descriptor_lines(self, desc, slot):
        image = desc.to_bytes()
        base = self.setup["ring_base"] + DESCRIPTOR_BYTES * slot
        return [(base + offset, image[offset: offset + 16]) for offset in range(0, DESCRIPTOR_BYTES, 16)]

    # STREAM
    def occasion(self, num_cce, es_n0_db, *names):
        return Occasion(num_cce, es_n0_db, self.rng("occasion", *names))

    def send_dci(self, occasion, tag, first_cce, al_log2, dci_size, rnti, es_n0_db=None):
        """Encode a random payload onto the occasion and remember it for the summary."""
        payload = self.rng("payload", tag, first_cce, al_log2).integers(0, 2, dci_size).astype(np.uint8)
        occasion.place_dci(first_cce, al_log2, payload, rnti, es_n0_db)
        self.sent.setdefault(tag, []).append((first_cce, al_log2, dci_size, rnti, payload))
        return payload

    def beats_for(self, values, *names, number=0):
        """Beats of an occasion; unused bits and lanes, and tuser[8:1] after the first beat, carry junk."""
        rng = self.rng("lanes", *names)
        count = len(values)
        total = -(-count // 16)
        raw = rng.integers(0, 256, 16 * total).astype(np.int64)
        if not self.junk_bits:
            raw[:] = 0
        raw[:count] = (np.asarray(values) & 0x3F) | (raw[:count] & 0xC0)
        data = raw.astype(np.uint8).tobytes()
        junk = self.rng("tuser", *names).integers(0, 256, total) if self.junk_bits else np.zeros(total)
        beats = [Beat(0, 0, data[16 * i: 16 * i + 16], number=int(junk[i])) for i in range(total)]
        beats[0].tuser = 1
        beats[0].number = number
        beats[-1].tlast = 1
        return beats

    def add_beats(self, beats):
        for beat in beats:
            if self.pending_gap:
                beat.gap_before += self.pending_gap
                self.pending_gap = 0
            self.beats.append(beat)

    def gap(self, cycles):
        self.pending_gap += cycles

    def add_occasion(self, occasion, *names, number=0):
        beats = self.beats_for(occasion.values, *names, number=number)
        self.add_beats(beats)
        return beats

    # BUILD
    def run_model(self):
        setup = dict(self.setup, **self.model_setup)
        beats = self.beats if self.model_beats is None else self.model_beats
        events = self.events if self.model_events is None else self.model_events
        self.model = Block(setup, self.memory, beats, events).run()
        if self.model_events is None:
            self.events = [event for event in self.model.events if event[0] != "hold"]
        return self.model

    def expectations(self):
        model = self.model
        lines = []
        for addr in sorted(self.areas):
            if addr in model.written and model.written[addr] is None:
                continue
            data = model.memory.get(addr, POISON)
            mask = STATUS_CYCLES_MASK if addr in self.status_areas else FULL_MASK
            if addr in model.loose_status:
                mask = STATUS_OSD_MASK
            if addr in model.loose_duplicates:
                mask = STATUS_OSD_DUPLICATES_MASK
            if addr in model.cut_lines:
                lines.append((addr, data, mask, CUT))
            elif addr in model.alternatives:
                lines.append((addr, data, mask) + model.alternatives[addr])
            else:
                lines.append((addr, data, mask))
        masks = dict(self.register_masks)
        if model.loose_status:
            masks.update(dict.fromkeys(OSD_COUNTERS, 0))

        # An abort can come before a rejected decode ends, so the testbench checks the count of
        # an abort run against the status records instead.
        if self.setup.get("abortable_jobs") and model.rejection_used:
            masks[COUNTERS["rejections"]] = 0
        regs = [(offset, model.read_reg(offset), masks.get(offset, 0xFFFFFFFF))
                for offset in model.register_offsets()]
        return lines, regs

    def watchdog(self):
        cycles = 20000 + sum(4 + b.gap_before for b in self.beats)
        for entry in self.model.log:
            cycles += 2000
            for record in entry.records:
                if record.outcome in (0, 1) and info_size(record.dci_size) <= rate_matched_size(record.al_log2):
                    cycles += 8 * build_code(record.dci_size, record.al_log2).n_size
        return 4 * cycles

    def decodes(self):
        """(ring index, candidate, decode number, kind) of every decoded candidate of the jobs
        that an abort may cut, from their last run. The decode number is the decode's place in the
        order of final outcomes, which is decode order in a job without adaptive."""
        abortable = self.setup.get("abortable_jobs", 0)
        last = {}
        for entry in self.model.log:
            if (abortable >> entry.ring_index) & 1 and entry.status is not None:
                last[entry.ring_index] = entry
        return [(index, cand, number, kind) for index, entry in sorted(last.items())
                for cand, (number, kind) in sorted(entry.decodes.items())]

    def rejections(self):
        """(ring index, candidate, node, nodes) of every candidate whose eight-path decode was
        tested for early rejection, from the last run of each ring index. node is the node of the
        program at whose end the decode was rejected, or -1, and nodes the program's length."""
        last = {}
        for entry in self.model.log:
            if entry.status is not None and entry.descriptor is not None:
                last[entry.ring_index] = entry
        return [(index, cand, node, nodes) for index, entry in sorted(last.items())
                for cand, (node, nodes) in sorted(entry.rejections.items())]

    def check_budget_end(self, *ring_indices):
        """Asks the testbench to check that the status write request of each job at these ring
        indices comes within its cycle budget of the budget's origin."""
        for index in ring_indices:
            self.setup["budget_check"] = self.setup.get("budget_check", 0) | (1 << index)

    def summary(self):
        out = [f"# {self.name} seed {self.seed}"]
        out.extend(f"# {note}" for note in self.notes)
        for entry in self.model.log:
            if entry.status is None:
                out.append(f"index {entry.ring_index}: {entry.outcome}")
                continue
            status = entry.status
            out.append(f"index {entry.ring_index} tag {status.job_tag:04x} "
                       f"occasion {entry.descriptor.occasion}: {entry.outcome} "
                       f"flags {status.flags >> 24:02x} check {status.check_code:02x}@{status.check_index} "
                       f"cces {status.cces_arrived} passes {status.passes} duplicates {status.duplicates}"
                       + (f" escalations {status.escalations}" if entry.descriptor.adaptive else "")
                       + (f" rejections {status.rejections}" if entry.descriptor.early_reject else ""))
            sent = {(f, a, s): (r, p) for f, a, s, r, p in self.sent.get(status.job_tag, [])}
            for i, record in enumerate(entry.records):
                entry_fields = entry.descriptor.candidates[i]
                key = (entry_fields.first_cce, entry_fields.al_log2, entry_fields.dci_size)
                level = f"{1 << key[1]:2d}" if key[1] <= 4 else f"2^{key[1]}"
                text = (f"  cand {i:2d} cce {key[0]:3d} al {level} "
                        f"size {key[2]:3d} mask {entry_fields.rnti_mask:02x}: "
                        f"{OUTCOME_NAMES[record.outcome]:8s}")
                if record.outcome == 1:
                    text += f" rnti {record.rnti_index}:{record.rnti_value:04x}"
                if record.outcome in (0, 1):
                    text += f" metric {record.metric} conf {record.confidence}"
                if record.multiple_match:
                    text += " multiple"
                if record.osd:
                    text += " osd"
                if record.osd_skipped:
                    text += " osd_skipped"
                if record.two_path:
                    text += " two_path"
                if record.escalated:
                    text += " escalated"
                if record.rejected:
                    node, nodes = entry.rejections.get(i, (-1, 0))
                    text += f" rejected at node {node} of {nodes}"
                if record.duplicate:
                    text += f" duplicate of {record.kept_index}"
                if record.check_code:
                    text += f" code {record.check_code:02x}"
                if key in sent:
                    rnti, payload = sent[key]
                    good = record.outcome == 1 and record.rnti_value == rnti and np.array_equal(
                        record.payload[: len(payload)], payload)
                    listed = [r for r in range(8) if (entry_fields.rnti_mask >> r) & 1]
                    if rnti not in [entry.descriptor.rnti[r] for r in listed]:
                        text += f"  [sent to {rnti:04x}, not in the mask]"
                    else:
                        text += f"  [sent to {rnti:04x}: {'decoded' if good else 'LOST'}]"
                out.append(text)
        return "\n".join(out) + "\n"

    def build(self):
        self.run_model()
        if not self.setup["watchdog"]:
            self.setup["watchdog"] = self.watchdog()
        lines, regs = self.expectations()
        return self.setup, self.memory, self.beats, self.events, lines, regs
