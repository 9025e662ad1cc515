#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# The chip's rst_n clears only the synchronizer and is never timed, so this layout has no recovery
# or removal check.
UNTIMED_RESET = {"rwb_reset_sync"}


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def parse_signoff(text, path):
    result = {"corners": {}, "async": {}, "ports": [], "clock_ports": set()}
    patterns = [
        (r"corner (\S+) setup_ps (-?[0-9.]+) hold_ps (-?[0-9.]+)", "corner"),
        (r"corner (\S+) recovery_ps (-?[0-9.]+|none) removal_ps (-?[0-9.]+|none)", "async"),
        (r"unrouted_nets (\d+)", "unrouted_nets"),
        (r"wiring_faults (\d+)", "wiring_faults"),
        (r"port (input|output|inout|power|ground) (\S+)", "port"),
        (r"clock_port (\S+)", "clock_port"),
    ]
    for number, line in enumerate(text.splitlines(), 1):
        for pattern, kind in patterns:
            match = re.fullmatch(pattern, line.strip())
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        if kind == "corner":
            result["corners"][match[1]] = (float(match[2]), float(match[3]))
        elif kind == "async":
            result["async"][match[1]] = tuple(
                None if value == "none" else float(value) for value in (match[2], match[3]))
        elif kind == "port":
            result["ports"].append((match[1], match[2]))
        elif kind == "clock_port":
            result["clock_ports"].add(match[1])
        else:
            result[kind] = int(match[1])
    for key in ("unrouted_nets", "wiring_faults"):
        if key not in result:
            raise ReportError(f"{path}: no {key} line")
    for corner in CORNERS:
        if corner not in result["corners"]:
            raise ReportError(f"{path}: no slack for corner {corner}")
        if corner not in result["async"]:
            raise ReportError(f"{path}: no recovery and removal slack for corner {corner}")
    if not result["ports"]:
        raise ReportError(f"{path}: no ports listed")
    return result


def sdc_port_names(text):
    names = []
    for braced, plain in re.findall(r"\[get_ports (?:\{([^}]*)\}|([^\s\]]+))\]", text):
        names.extend((braced or plain).split())
    return names


def parse_port_delays(text, path):
    """Returns {(command, kind): set of ports} for set_input_delay and set_output_delay."""
    delays = {}
    commands = "\n".join(text.replace("\\\n", " ").splitlines())
    for number, line in enumerate(commands.splitlines(), 1):
        words = line.split()
        if not words or words[0] not in ("set_input_delay", "set_output_delay"):
            continue
        ports = sdc_port_names(line)
        if not ports or "-clock" not in words:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        kinds = [kind for kind in ("min", "max") if f"-{kind}" in words] or ["min", "max"]
        for kind in kinds:
            delays.setdefault((words[0], kind), set()).update(ports)
    return delays


def count_drc(report, log, path):
    listed = sum(1 for line in report.splitlines() if line.startswith("violation type:"))
    counts = re.findall(r"Number of violations = (\d+)\.", log)
    if not counts:
        raise ReportError(f"{path}: no count of violations")
    return max(listed, int(counts[-1]))


def parse_log(text, path):
    """Returns the design area and the count of cells other than fill and tap cells."""
    area = re.findall(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization", text, re.M)
    if not area:
        raise ReportError(f"{path}: no design area")
    start = text.rfind("Cell type report:")
    if start < 0:
        raise ReportError(f"{path}: no cell type report")
    counts = {}
    for line in text[start:].splitlines()[1:]:
        match = re.fullmatch(r"\s+(\S.*?)\s+(\d+)\s+([0-9.]+)", line)
        if not match:
            raise ReportError(f"{path}: cannot read '{line}' in the cell type report")
        counts[match[1]] = int(match[2])
        if match[1] == "Total":
            break
    if "Total" not in counts:
        raise ReportError(f"{path}: no total in the cell type report")
    cells = counts["Total"] - counts.get("Fill cell", 0) - counts.get("Tap cell", 0)
    return float(area[-1][0]), cells


def check(work, name):
    reports = work / "reports" / "asap7" / "rowanberry" / name
    logs = work / "logs" / "asap7" / "rowanberry" / name
    signoff = parse_signoff(read(reports / "6_signoff.rpt"), reports / "6_signoff.rpt")
    delays = parse_port_delays(read(reports / "6_signoff.sdc"), reports / "6_signoff.sdc")
    drc = count_drc(read(reports / "5_route_drc.rpt"), read(logs / "5_2_route.log"),
                    logs / "5_2_route.log")
    area, cells = parse_log(read(logs / "6_report.log"), logs / "6_report.log")

    faults = []
    for corner in CORNERS:
        setup, hold = signoff["corners"][corner]
        if max(setup, hold) >= 1e29:
            faults.append(f"no timed path at {corner}")
        if setup < 0:
            faults.append(f"setup slack {setup} ps at {corner}")
        if hold < 0:
            faults.append(f"hold slack {hold} ps at {corner}")
        for check, slack in zip(("recovery", "removal"), signoff["async"][corner]):
            if slack is None:
                if name not in UNTIMED_RESET:
                    faults.append(f"no {check} check at {corner}")
            elif slack < 0:
                faults.append(f"{check} slack {slack} ps at {corner}")
    if signoff["unrouted_nets"]:
        faults.append(f"{signoff['unrouted_nets']} nets without wires")
    if signoff["wiring_faults"]:
        faults.append(f"{signoff['wiring_faults']} wiring faults")
    if drc:
        faults.append(f"{drc} router DRC violations")
    for direction, port in signoff["ports"]:
        if port in signoff["clock_ports"] or direction in ("power", "ground"):
            continue
        command = "set_input_delay" if direction == "input" else "set_output_delay"
        for kind in ("min", "max"):
            if port not in delays.get((command, kind), set()):
                faults.append(f"no {kind} delay on port {port}")

    def signed(value):
        return "none" if value is None else f"{value:+.1f}"

    corners = "  ".join(
        f"{corner} setup {signed(signoff['corners'][corner][0])} "
        f"hold {signed(signoff['corners'][corner][1])} "
        f"recovery {signed(signoff['async'][corner][0])} "
        f"removal {signed(signoff['async'][corner][1])}"
        for corner in CORNERS
    )
    print(f"{name}: {cells} cells, {area:.1f} um2, {corners} ps, {drc} DRC, "
          f"{signoff['unrouted_nets']} unrouted")
    for fault in faults[:20]:
        print(f"  FAIL {fault}")
    if len(faults) > 20:
        print(f"  ... and {len(faults) - 20} more")
    return not faults


def top_units(path):
    """Returns the modules that the top instantiates."""
    text = re.sub(r"//.*", "", read(path))
    units = set(re.findall(r"^\s*(rwb_\w+)\s*(?:#\s*\(|\w+\s*\()", text, re.M))
    if not units:
        raise ReportError(f"{path}: no unit instances found")
    return units


def main():
    parser = argparse.ArgumentParser(
        description="Fails unless each layout is routed, clean and timed at both corners, "
                    "its reset release included.")
    parser.add_argument("work", type=Path, help="the flow's WORK_HOME")
    parser.add_argument("names", nargs="+", help="flow variants, one a layout")
    parser.add_argument("--top", type=Path,
                        help="the top's RTL, whose every unit must be among the layouts")
    args = parser.parse_args()
    passed = True
    if args.top:
        try:
            missing = sorted(top_units(args.top) - set(args.names))
        except ReportError as error:
            missing = [str(error)]
        for name in missing:
            print(f"{name}: FAIL not laid out")
        passed = not missing
    for name in args.names:
        try:
            passed &= check(args.work, name)
        except ReportError as error:
            print(f"{name}: FAIL {error}")
            passed = False
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
