from .abort_scenarios import CTRL_ABORT_ENABLE, OSD_HOLD_CYCLES
from .block import COUNTERS, REG_CTRL, REG_IRQ_STATUS, REG_RING_HEAD, WAITING_GAP
from .layout import FAIL, PASS
from .osd_scenarios import OPEN_BUDGET, RECOVERY_DB, osd_defaults, place_recovered
from .scenarios import decode_members, read_regs, rnti_list, scenario

IRQ_ALL = 0xF

# Each register that a job's end moves is read once in cycle 1 and once in cycle 2 after the
# status write response, one read per job end, because the slave serves one read at a time.
END_READS = [(cycle, offset) for offset in list(COUNTERS.values()) + [REG_RING_HEAD, REG_IRQ_STATUS]
             for cycle in (1, 2)]


def read_at_status(cycle, offset):
    """A read of offset whose AR handshake falls the given number of cycles after the next
    status write response. The model fills in the job's ring index and the value."""
    return ("read_at_status", None, cycle, offset, None)


def read_held(*offsets):
    """Reads with the job at the head still running, answered before its end."""
    return [("read_held", None, offset, None) for offset in offsets]


class CopiedJob:
    """One descriptor shape and one occasion, placed as often as needed. Every copy decodes the
    same way and has its own tag, record area and status area."""

    def __init__(self, s, name, num_cce, entries, rntis, occasion, **fields):
        self.s = s
        self.name = name
        self.num_cce = num_cce
        self.entries = entries
        self.rntis = rntis
        self.occasion = occasion
        self.fields = fields
        self.sent = []

    def descriptor(self):
        desc = self.s.descriptor(self.num_cce, self.entries, self.rntis, **self.fields)
        self.s.sent[desc.job_tag] = self.sent
        return desc

    def place(self, slot=None):
        desc = self.descriptor()
        self.s.place(desc, slot)
        return desc

    def beats(self, overrun=False, length=None):
        """Beats of one copy's occasion, or its first length beats ending in tlast. Without tlast
        on the expected last beat the job gets OVERRUN and decodes as the clean copy."""
        beats = self.s.beats_for(self.occasion.values, self.name)[:length]
        beats[-1].tlast = int(not overrun)
        self.s.add_beats(beats)
        return len(beats)


def counted_job(s, rntis):
    """A list pass at AL4 and a 56-bit AL1 frame that only OSD recovers: two records, two
    passes, one OSD attempt and one OSD pass per copy."""
    entries = [(0, 0, 56, 0x01), (4, 2, 24, 0x02)]
    job = CopiedJob(s, "counted", 8, entries, rntis, s.occasion(8, 2.0, "counted"), osd_enable=1,
                    osd_rnti_mask=0x03, cycle_budget=OPEN_BUDGET)
    desc = job.descriptor()
    s.send_dci(job.occasion, desc.job_tag, 4, 2, 24, rntis[1], 1.0)
    place_recovered(s, job.occasion, desc, 0, rntis[0], RECOVERY_DB, "counted")
    job.sent = s.sent[desc.job_tag]
    return job


def malformed_job(s, rntis):
    """num_rnti of 9 and an occasion cut short by tlast, which sets no flag for a MALFORMED job."""
    return CopiedJob(s, "malformed", 8, [(0, 2, 40, 0x01)], rntis, s.occasion(8, 3.0, "malformed"),
                     num_rnti=9)


def held_job(s, rntis):
    """The job that abort_in_osd holds in its first OSD attempt: a list pass at AL2, an AL4 decode
    with a list pass for RNTI 0 and an attempt over RNTIs 1 to 7 at N = 512, and a noise decode
    queued behind that attempt."""
    entries = [(4, 1, 40, 0x01), (0, 2, 56, 0xFE), (0, 2, 56, 0x01), (6, 1, 24, 0x06)]
    job = CopiedJob(s, "held", 8, entries, rntis, s.occasion(8, 3.0, "held"), osd_enable=1,
                    dup_enable=1, osd_rnti_mask=0xFF, cycle_budget=OPEN_BUDGET)
    desc = job.descriptor()
    s.send_dci(job.occasion, desc.job_tag, 4, 1, 40, rntis[0])
    s.send_dci(job.occasion, desc.job_tag, 0, 2, 56, rntis[0])
    _, records = decode_members(job.occasion.values, desc, [1, 2])
    if [r.outcome for r in records] != [FAIL, PASS]:
        raise RuntimeError("held: the AL4 decode must pass for RNTI 0 alone")
    job.sent = s.sent[desc.job_tag]
    return job


def long_writeback_job(s, rntis):
    """48 AL1 candidates of 12 bits, so six record bursts, with a DCI on every eighth CCE."""
    entries = [(cce, 0, 12, 0x01) for cce in range(48)]
    job = CopiedJob(s, "long", 48, entries, rntis, s.occasion(48, 3.0, "long"))
    desc = job.descriptor()
    for cce in range(0, 48, 8):
        s.send_dci(job.occasion, desc.job_tag, cce, 0, 12, rntis[0], 6.0)
    job.sent = s.sent[desc.job_tag]
    return job


def posted_job_events(index, reads, cycle, offset):
    """Clear IRQ_STATUS, post the job at ring index index and place one read against its end."""
    return ([("write_reg", REG_IRQ_STATUS, IRQ_ALL), ("tail", index + 1)] + reads
            + [read_at_status(cycle, offset), ("wait_head", index + 1)])


@scenario
def counter_timing(s):
    rntis = rnti_list(s, 2)
    s.setup.update(ring_size=7, tail=0)

    # nothing counted in write-back
    long = long_writeback_job(s, rntis)
    long.place()
    long.beats()
    s.events += [("tail", 1), ("wait_responses", 1)]
    s.events += read_held(COUNTERS["records"], COUNTERS["passes"], COUNTERS["jobs"])
    s.events.append(("wait_head", 1))
    read_regs(s, *COUNTERS.values())

    # each end read in cycle 1 and cycle 2, for a clean job, an OVERRUN job and a MALFORMED job
    counted = counted_job(s, rntis)
    malformed = malformed_job(s, rntis)
    index = 1
    stream_position = len(s.beats)
    for cycle, offset in END_READS:
        for kind in ("clean", "overrun", "malformed"):
            if kind == "malformed":
                malformed.place()
                stream_position += malformed.beats(length=20)
                reads = []
            else:
                counted.place()
                stream_position += counted.beats(overrun=kind == "overrun")
                reads = [("wait_stream", stream_position)] + read_held(COUNTERS["records"])
            s.events += posted_job_events(index, reads, cycle, offset)
            index += 1
    osd_defaults(s)
    s.notes.append("job 0 writes 48 records, read during its write-back; then every counter, "
                   "RING_HEAD and IRQ_STATUS are read 1 and 2 cycles after the status response of "
                   "a clean job, an OVERRUN job and a MALFORMED job")


@scenario
def counter_abort(s):
    rntis = rnti_list(s, 8)
    s.setup.update(ring_size=5, tail=0, mem_latency_min=16, mem_latency_max=24)

    counted = counted_job(s, rntis)
    counted.place()
    stream_position = counted.beats()
    s.events += [("tail", 1), ("wait_head", 1)]

    # two MALFORMED jobs aborted while they wait for their occasions, which are never sent
    malformed = malformed_job(s, rntis)
    for index, offset in ((1, COUNTERS["malformed"]), (2, REG_IRQ_STATUS)):
        malformed.place()
        s.events += [("write_reg", REG_IRQ_STATUS, IRQ_ALL), ("tail", index + 1),
                     ("wait_stream", stream_position), ("wait_cycles", 1000), ("hold", "waiting"),
                     ("write_reg", REG_CTRL, CTRL_ABORT_ENABLE), read_at_status(2, offset),
                     ("wait_head", index + 1)]
    s.gap(WAITING_GAP)

    # one abort per end read, each in the job's first OSD attempt
    held = held_job(s, rntis)
    for index, (cycle, offset) in enumerate(END_READS, start=3):
        held.place()
        stream_position += held.beats()
        s.events += [("write_reg", REG_IRQ_STATUS, IRQ_ALL), ("tail", index + 1),
                     ("wait_stream", stream_position), ("wait_cycles", OSD_HOLD_CYCLES),
                     ("hold", "osd", 1)]
        s.events += read_held(COUNTERS["osd_attempts"], COUNTERS["records"])
        s.events += [("write_reg", REG_CTRL, CTRL_ABORT_ENABLE), read_at_status(cycle, offset),
                     ("wait_head", index + 1)]
    read_regs(s, *COUNTERS.values())
    osd_defaults(s)
    s.notes.append(f"a counted job, two MALFORMED jobs aborted while waiting, then jobs aborted {OSD_HOLD_CYCLES} cycles after their last "
                   "beat in their first OSD attempt, each with one register read 1 or 2 cycles "
                   "after its status response; the abandoned attempt counts once")


@scenario
def counter_reset(s):
    rntis = rnti_list(s, 8)
    s.setup.update(tail=0)
    counted = counted_job(s, rntis)
    held = held_job(s, rntis)
    long = long_writeback_job(s, rntis)

    def rewrite(slot):
        desc = counted.descriptor()
        s.events.extend(("write_mem", addr, data) for addr, data in s.descriptor_lines(desc, slot))

    # two counted jobs, then a reset in the first OSD attempt of the third
    counted.place()
    counted.place()
    stream_position = counted.beats() + counted.beats()
    s.events += [("tail", 2), ("wait_head", 2)]
    read_regs(s, *COUNTERS.values())
    held.place()
    stream_position += held.beats()
    s.events += [("tail", 3), ("wait_stream", stream_position), ("wait_cycles", OSD_HOLD_CYCLES),
                 ("hold", "osd", 1)]
    s.events += read_held(COUNTERS["osd_attempts"], COUNTERS["jobs"])
    s.events.append(("reset",))
    read_regs(s, *COUNTERS.values(), REG_RING_HEAD)

    # counts restart from 0
    rewrite(0)
    counted.beats()
    s.events += [("tail", 1), read_at_status(1, COUNTERS["osd_attempts"]), ("wait_head", 1)]
    read_regs(s, *COUNTERS.values())
    rewrite(1)
    counted.beats()
    s.events += [("tail", 2), read_at_status(2, COUNTERS["records"]), ("wait_head", 2)]

    # a reset in the write-back of a job of six record bursts
    desc = long.descriptor()
    s.events.extend(("write_mem", addr, data) for addr, data in s.descriptor_lines(desc, 2))
    long.beats()
    s.events += [("tail", 3), ("wait_writes", 1), ("reset",)]
    read_regs(s, *COUNTERS.values(), REG_RING_HEAD)
    rewrite(0)
    counted.beats()
    s.events += [("tail", 1), read_at_status(2, COUNTERS["jobs"]), ("wait_head", 1)]
    read_regs(s, *COUNTERS.values())
    osd_defaults(s)
    s.notes.append("two counted jobs, a reset in the OSD attempt of a third, two jobs counted from "
                   "0, a reset in the write-back of a job of 48 records and one more job from 0")
