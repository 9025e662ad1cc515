import os

from .block import Beat
from .escalation import ESC_CLASSES
from .osd import ACCEPT_CLASSES
from .rejection import REJECT_CLASSES

SETUP_KEYS = [
    "ring_base", "ring_size", "stream_timeout", "irq_enable", "tail",
    "mem_latency_min", "mem_latency_max", "ar_stall", "aw_stall", "w_stall", "b_stall", "r_stall",
    "stream_stall", "watchdog",
]
# osd_threshold and osd_floor write every class, osd_threshold_C and osd_floor_C then class C
# esc_threshold writes every class of ESC_THRESHOLD, esc_threshold_C then class C, and
# reject_threshold and reject_threshold_C do the same for REJECT_THRESHOLD
OPTIONAL_SETUP_KEYS = (["register_setup", "abortable_jobs", "aborted_jobs", "cce_check", "budget_check",
                        "osd_threshold", "osd_floor"]
                       + [f"osd_{name}_{c}" for c in range(ACCEPT_CLASSES)
                          for name in ("threshold", "floor")]
                       + ["esc_threshold"] + [f"esc_threshold_{c}" for c in range(ESC_CLASSES)]
                       + ["reject_threshold"] + [f"reject_threshold_{c}" for c in range(REJECT_CLASSES)]
                       + ["pbch_floor"])
HEX_SETUP_KEYS = {"ring_base", "irq_enable", "abortable_jobs", "aborted_jobs", "cce_check", "budget_check"}
STATUS_CYCLES_MASK = bytes([0xFF] * 12 + [0] * 4)
# passes, OSD attempts and OSD passes open as well
STATUS_OSD_MASK = bytes([0xFF] * 8 + [0] * 3 + [0xFF] + [0] * 4)
# and the duplicate count, where a decode's form decides whether its record is removed
STATUS_OSD_DUPLICATES_MASK = bytes([0xFF] * 8 + [0] * 8)
# marks an expected line that a reset in write-back may leave at its earlier contents
CUT = "cut"
COUNT_EVENTS = ("wait_beats", "wait_head", "wait_cycles", "wait_stream", "wait_writes", "wait_answers",
                "wait_reads", "wait_responses", "tail", "release_after_abort")


def beat_tuser(beat):
    """The 9-bit tuser: the first-beat flag in bit 0 and the occasion number above it."""
    return ((beat.number & 0xFF) << 1) | (beat.tuser & 1)


def line_hex(data):
    return bytes(data)[::-1].hex()


def hex_line(text):
    return bytes.fromhex(text.rjust(32, "0"))[::-1]


def format_event(event):
    name, args = event[0], event[1:]
    if name in COUNT_EVENTS:
        return f"{name} {args[0]}"
    if name == "read_reg" and args[1] is None:
        raise ValueError(f"read_reg {args[0]:x} has no expected value")
    if name in ("write_reg", "read_reg"):
        return f"{name} {args[0]:x} {args[1]:x}"
    if name == "write_strb":
        return f"write_strb {args[0]:x} {args[1]:x} {args[2]:x}"
    if name in ("read_at_status", "read_held") and None in args:
        raise ValueError(f"{name} has no ring index or expected value")
    if name == "read_at_status":
        return f"read_at_status {args[0]} {args[1]} {args[2]:x} {args[3]:x}"
    if name == "read_held":
        return f"read_held {args[0]} {args[1]:x} {args[2]:x}"
    if name in ("read_error", "write_error"):
        return f"{name} {args[0]:x}"
    if name == "slow_read":
        return f"slow_read {args[0]:x} {args[1]}"
    if name == "abort_before_beat":
        return f"abort_before_beat {args[0]} {args[1]}"
    if name == "write_mem":
        return f"write_mem {args[0]:x} {line_hex(args[1])}"
    if name in ("reset", "forbid_fetch", "allow_fetch"):
        return name
    raise ValueError(f"unknown event {name}")


def parse_event(fields):
    name = fields[0]
    if name in COUNT_EVENTS:
        return (name, int(fields[1]))
    if name in ("write_reg", "read_reg"):
        return (name, int(fields[1], 16), int(fields[2], 16))
    if name == "write_strb":
        return (name, int(fields[1], 16), int(fields[2], 16), int(fields[3], 16))
    if name == "read_at_status":
        return (name, int(fields[1]), int(fields[2]), int(fields[3], 16), int(fields[4], 16))
    if name == "read_held":
        return (name, int(fields[1]), int(fields[2], 16), int(fields[3], 16))
    if name in ("read_error", "write_error"):
        return (name, int(fields[1], 16))
    if name == "slow_read":
        return (name, int(fields[1], 16), int(fields[2]))
    if name == "abort_before_beat":
        return (name, int(fields[1]), int(fields[2]))
    if name == "write_mem":
        return (name, int(fields[1], 16), hex_line(fields[2]))
    if name in ("reset", "forbid_fetch", "allow_fetch"):
        return (name,)
    raise ValueError(f"unknown event {name}")


def _lines(path):
    with open(path) as handle:
        for raw in handle:
            text = raw.split("#", 1)[0].strip()
            if text:
                yield text.split()


def write_folder(out_dir, setup, memory, beats, events, expect_lines, expect_regs, summary=None,
                 decodes=(), rejections=()):
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "setup.txt"), "w") as handle:
        for key in SETUP_KEYS + [key for key in OPTIONAL_SETUP_KEYS if key in setup]:
            value = setup[key]
            handle.write(f"{key} {value:x}\n" if key in HEX_SETUP_KEYS else f"{key} {value}\n")
    with open(os.path.join(out_dir, "memory.hex"), "w") as handle:
        for addr in sorted(memory):
            handle.write(f"{addr:x} {line_hex(memory[addr])}\n")
    with open(os.path.join(out_dir, "stream.hex"), "w") as handle:
        for beat in beats:
            if beat.gap_before:
                handle.write(f"gap {beat.gap_before}\n")
            if beat.hold:
                handle.write("hold\n")
            handle.write(f"{beat_tuser(beat):x} {beat.tlast:x} {line_hex(beat.data)}\n")
    with open(os.path.join(out_dir, "events.txt"), "w") as handle:
        for event in events:
            handle.write(format_event(event) + "\n")
    with open(os.path.join(out_dir, "expect.hex"), "w") as handle:
        for addr, data, mask, *other in expect_lines:
            text = f"{addr:x} {line_hex(data)} {line_hex(mask)}"
            if other == [CUT]:
                text += f" {CUT}"
            elif other:
                text += f" {line_hex(other[0])} {other[1]}"
            handle.write(text + "\n")
    with open(os.path.join(out_dir, "expect_regs.txt"), "w") as handle:
        for offset, value, mask in expect_regs:
            handle.write(f"{offset:x} {value:x} {mask:x}\n")
    if decodes:
        with open(os.path.join(out_dir, "decodes.txt"), "w") as handle:
            for index, cand, number, kind in decodes:
                handle.write(f"{index} {cand} {number} {kind}\n")
    if rejections:
        with open(os.path.join(out_dir, "rejections.txt"), "w") as handle:
            for index, cand, node, nodes in rejections:
                handle.write(f"{index} {cand} {node} {nodes}\n")
    if summary is not None:
        with open(os.path.join(out_dir, "summary.txt"), "w") as handle:
            handle.write(summary)


def read_folder(in_dir):
    setup = {}
    for key, value in _lines(os.path.join(in_dir, "setup.txt")):
        if key not in SETUP_KEYS + OPTIONAL_SETUP_KEYS:
            raise ValueError(f"unknown setup key {key}")
        setup[key] = int(value, 16) if key in HEX_SETUP_KEYS else int(value)
    memory = {int(a, 16): hex_line(d) for a, d in _lines(os.path.join(in_dir, "memory.hex"))}
    beats = []
    gap = 0
    hold = False
    for fields in _lines(os.path.join(in_dir, "stream.hex")):
        if fields[0] == "gap":
            gap += int(fields[1])
            continue
        if fields[0] == "hold":
            hold = True
            continue
        tuser = int(fields[0], 16)
        beats.append(Beat(tuser & 1, int(fields[1], 16), hex_line(fields[2]), gap, tuser >> 1, hold))
        gap = 0
        hold = False
    events = []
    events_path = os.path.join(in_dir, "events.txt")
    if os.path.exists(events_path):
        events = [parse_event(fields) for fields in _lines(events_path)]
    expect = []
    for fields in _lines(os.path.join(in_dir, "expect.hex")):
        line = (int(fields[0], 16), hex_line(fields[1]), hex_line(fields[2]))
        if len(fields) == 5:
            line += (hex_line(fields[3]), int(fields[4]))
        elif len(fields) == 4 and fields[3] == CUT:
            line += (CUT,)
        elif len(fields) != 3:
            raise ValueError(f"bad expect line {' '.join(fields)}")
        expect.append(line)
    regs = [tuple(int(x, 16) for x in fields) for fields in _lines(os.path.join(in_dir, "expect_regs.txt"))]
    return setup, memory, beats, events, expect, regs
