import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

RECORD = re.compile(r"^C '(.*)' (\d+)$")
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


def percent(hit, total):
    return f"{100.0 * hit / total:.1f}" if total else "-"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage file")
    parser.add_argument("design_list", help="file list of the design")
    parser.add_argument("--misses", help="file to list every point never hit")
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


if __name__ == "__main__":
    try:
        main()
    except (OSError, ValueError) as error:
        sys.exit(f"summary: {error}")
