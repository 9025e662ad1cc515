import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

RECORD = re.compile(r"^C '(.*)' (\d+)$")
COVER_LABEL = re.compile(r"^cp_\w+$")
KINDS = ("line", "branch")


def read_list(path):
    files = []
    for text in Path(path).read_text().splitlines():
        text = re.sub(r"\s*(#|//).*", "", text).strip()
        if text and not text.startswith(("-", "+")):
            files.append(text)
    return files


def is_design(path):
    return path.startswith("rtl/") and not path.startswith(("rtl/assert/", "rtl/macros/"))


def read_points(path):
    # Points are summed over instances and runs, so a point counts as hit when any
    # instance of its module reached it.
    counts = defaultdict(int)
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        match = RECORD.match(text)
        if not match:
            raise ValueError(f"{path}:{number}: unreadable record")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        try:
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
        except (KeyError, ValueError):
            raise ValueError(f"{path}:{number}: record without file, line or type") from None
        counts[key] += int(match.group(2))
    return counts


def read_known(path):
    known = {}
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        label, _, reason = text.partition(" ")
        if not COVER_LABEL.match(label) or not reason.strip():
            raise ValueError(f"{path}:{number}: expected a cp_ label and a reason")
        if label in known:
            raise ValueError(f"{path}:{number}: {label} is listed twice")
        known[label] = reason.strip()
    return known


def cover_points(counts):
    # A label is summed over the instances that hold it and over runs.
    labels = defaultdict(int)
    for (_name, _line, _column, kind, comment), count in counts.items():
        if kind == "user" and COVER_LABEL.match(comment):
            labels[comment] += count
    return labels


def cover_report(counts, known, output):
    labels = cover_points(counts)
    if not labels:
        raise SystemExit("summary: no cp_ cover points in the data")
    failures = []
    for label in sorted(set(known) - set(labels)):
        failures.append(f"{label} is listed as a known miss but no such cover point was built")
    width = max(len(label) for label in labels)
    print(f"{'cover point'.ljust(width)}  {'hits':>8}  status", file=output)
    for label in sorted(labels):
        hits = labels[label]
        if hits and label in known:
            status = "hit, but listed as a known miss"
        elif hits:
            status = "hit"
        elif label in known:
            status = f"known miss: {known[label]}"
        else:
            status = "MISSED"
            failures.append(f"{label} is never hit and not listed as a known miss")
        print(f"{label.ljust(width)}  {hits:>8}  {status}", file=output)
    hit = sum(1 for count in labels.values() if count)
    excused = sum(1 for label, count in labels.items() if not count and label in known)
    print(f"{hit} of {len(labels)} cover points hit, {excused} known misses", file=output)
    return failures


def percent(hit, total):
    return f"{100.0 * hit / total:.1f}" if total else "-"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage file")
    parser.add_argument("design_list", help="file list of the design")
    parser.add_argument("--misses", help="file to list every point never hit")
    parser.add_argument("--min-line", type=float, default=0.0, help="lowest line percentage")
    parser.add_argument("--min-branch", type=float, default=0.0, help="lowest branch percentage")
    parser.add_argument("--covers", help="file for the cover point table")
    parser.add_argument("--known-misses", help="cover points allowed to stay unhit, with reasons")
    arguments = parser.parse_args()

    counts = read_points(arguments.data)
    files = [name for name in read_list(arguments.design_list) if is_design(name)]
    files += sorted({key[0] for key in counts if is_design(key[0])} - set(files))
    for name in files:
        if not Path(name).is_file():
            raise SystemExit(f"summary: {name} is missing")

    # TALLY
    table = {name: {kind: [0, 0] for kind in KINDS} for name in files}
    for (name, _line, _column, kind, _comment), count in counts.items():
        if name not in table:
            continue
        if kind not in KINDS:
            raise SystemExit(f"summary: point of unknown type {kind} in {name}")
        table[name][kind][1] += 1
        table[name][kind][0] += count > 0
    if not any(table[name][kind][1] for name in files for kind in KINDS):
        raise SystemExit("summary: no design points in the data")

    if arguments.misses:
        with open(arguments.misses, "w") as output:
            for name, line, _column, kind, comment in sorted(key for key, count in counts.items()
                                                             if key[0] in table and count == 0):
                print(f"{name}:{line} {kind} {comment}", file=output)

    # TABLE
    header = ("file", "line hit", "total", "%", "branch hit", "total", "%", "all hit", "total", "%")
    rows = []
    totals = {kind: [0, 0] for kind in KINDS}
    for name in files:
        line_hit, line_total = table[name]["line"]
        branch_hit, branch_total = table[name]["branch"]
        for kind in KINDS:
            totals[kind][0] += table[name][kind][0]
            totals[kind][1] += table[name][kind][1]
        rows.append((name, line_hit, line_total, branch_hit, branch_total))
    rows.append(("total", *totals["line"], *totals["branch"]))

    lines = []
    for name, line_hit, line_total, branch_hit, branch_total in rows:
        hit = line_hit + branch_hit
        total = line_total + branch_total
        lines.append((name, line_hit, line_total, percent(line_hit, line_total), branch_hit,
                      branch_total, percent(branch_hit, branch_total), hit, total,
                      percent(hit, total)))
    widths = [max(len(str(row[index])) for row in [header, *lines]) for index in range(len(header))]

    def render(row):
        cells = [str(row[0]).ljust(widths[0])]
        cells += [str(value).rjust(widths[index + 1]) for index, value in enumerate(row[1:])]
        return "  ".join(cells)

    print(render(header))
    for row in lines[:-1]:
        print(render(row))
    print(render(lines[-1]))
    print()
    print("Points are Verilator's: a line point is a statement block or case item, a branch point "
          "one arm of an if or ?:. A file with no points holds only declarations, instances and plain assignments.")

    # LIMITS
    failures = []
    for kind, limit in (("line", arguments.min_line), ("branch", arguments.min_branch)):
        hit, total = totals[kind]
        if total == 0 or 100.0 * hit / total < limit:
            failures.append(f"{kind} coverage {percent(hit, total)}% is under {limit:g}%")

    # COVER POINTS
    if arguments.covers:
        known = read_known(arguments.known_misses) if arguments.known_misses else {}
        with open(arguments.covers, "w") as output:
            failures += cover_report(counts, known, output)

    print()
    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        sys.exit(2)


if __name__ == "__main__":
    try:
        main()
    except (OSError, ValueError) as error:
        sys.exit(f"summary: {error}")
