#!/usr/bin/env python3
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

DEFAULT_TABLE = Path(__file__).resolve().parent / "table.tsv"
COLUMNS = ["id", "file", "line", "old", "new", "operator", "kind", "test", "status"]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|pointer|enable|_en\b|full|empty|rst_n|start|done|busy|last|"
    r"\bif\b|\bcase\b"
)
SKIPPED_LINE = re.compile(
    r"^\s*(//|module\b|endmodule|input\b|output\b|inout\b|logic\b|localparam\b|parameter\b|"
    r"import\b|package\b|endpackage|function\b|endfunction|typedef\b|\$error|\$fatal|`)"
)


# OPERATORS
# Each takes the line and returns the mutated line, or None where it does not apply.
def invert_condition(text):
    match = re.search(r"\bif \(", text)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            inner = text[match.end():index]
            return text[: match.end()] + "!(" + inner + ")" + text[index:]
    return None


def swap_equality(text):
    match = re.search(r"==|!=", text)
    if not match:
        return None
    new = "!=" if match.group(0) == "==" else "=="
    return text[: match.start()] + new + text[match.end():]


def off_by_one(text):
    match = re.search(r"(?<![\w'.$])(\d+)(?![\w'.])", text)
    if not match:
        return None
    return text[: match.start()] + str(int(match.group(1)) + 1) + text[match.end():]


def drop_enable_term(text):
    match = re.search(r"\s*&&\s*!?\(?[\w.\[\]]+\)?", text)
    if not match:
        return None
    return text[: match.start()] + text[match.end():]


def swap_and_or(text):
    match = re.search(r"&&|\|\||(?<![&|])&(?![&|=])|(?<![&|])\|(?![&|=])", text)
    if not match:
        return None
    swapped = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group(0)]
    return text[: match.start()] + swapped + text[match.end():]


def stuck_reset_value(text):
    match = re.search(r"<=\s*(1'b0|1'b1|'0|'1)\s*;", text)
    if not match:
        return None
    swapped = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}[match.group(1)]
    return text[: match.start(1)] + swapped + text[match.end(1):]


OPERATORS = [
    ("invert-condition", invert_condition),
    ("swap-equality", swap_equality),
    ("off-by-one", off_by_one),
    ("drop-enable-term", drop_enable_term),
    ("swap-and-or", swap_and_or),
    ("stuck-reset-value", stuck_reset_value),
]


def applicable(text):
    if SKIPPED_LINE.match(text) or not text.strip():
        return []
    code = text.split("//", 1)[0]
    result = []
    for name, operator in OPERATORS:
        new = operator(code)
        if new is not None and new != code:
            result.append((name, new.rstrip()))
    return result


def read_table(table):
    rows = []
    if table.exists():
        for line in table.read_text().splitlines():
            if line.startswith("#") or not line.strip() or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def changed_lines(revision, names):
    # Lines added or changed in the work tree since the revision, from a diff without context
    result = set()
    diff = subprocess.run(
        ["git", "diff", "--unified=0", "--no-color", revision, "--", *names],
        capture_output=True,
        text=True,
        check=True,
    ).stdout
    name = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            name = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and name is not None:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            start, length = int(match.group(1)), int(match.group(2) or "1")
            result.update((name, str(number)) for number in range(start, start + length))
    return result


def random_source(seed, path):
    # shuf reads its randomness from this file, so the same seed gives the same draw.
    with open(path, "wb") as handle:
        for counter in range(1 << 14):
            handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())


def main():
    parser = argparse.ArgumentParser(
        description="Draw one-line RTL faults with shuf and append them to the mutant table."
    )
    parser.add_argument("files", nargs="+", help="RTL files to draw lines from")
    parser.add_argument("--count", type=int, required=True, help="rows to add")
    parser.add_argument("--seed", required=True, help="seed of the draw")
    parser.add_argument("--test", default="-", help="make target expected to kill the rows")
    parser.add_argument("--kind", choices=["control", "data", "any"], default="any")
    parser.add_argument("--table", type=Path, default=DEFAULT_TABLE)
    parser.add_argument(
        "--since", metavar="REVISION", help="draw only lines added or changed since this revision"
    )
    args = parser.parse_args()

    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}

    allowed = changed_lines(args.since, args.files) if args.since else None

    candidates = []
    for name in args.files:
        for number, text in enumerate(Path(name).read_text().splitlines(), start=1):
            if (name, str(number)) in taken or not applicable(text):
                continue
            if allowed is not None and (name, str(number)) not in allowed:
                continue
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            if args.kind in ("any", kind):
                candidates.append(f"{name}:{number}")
    if len(candidates) < args.count:
        sys.exit(f"draw.py: only {len(candidates)} candidate lines for {args.count} rows")

    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "random"
        random_source(args.seed, source)
        picked = subprocess.run(
            ["shuf", "-n", str(args.count), f"--random-source={source}"],
            input="\n".join(candidates) + "\n",
            capture_output=True,
            text=True,
            check=True,
        ).stdout.split()

    # Removed rows keep their numbers, and the notes beside the table still name them.
    notes = args.table.parent / "README.rst"
    used = [int(row["id"][1:]) for row in rows]
    if notes.exists():
        used += [int(number) for number in re.findall(r"^M(\d{3})\s", notes.read_text(), re.M)]
    next_id = 1 + max(used, default=0)
    new_rows = []
    for entry in picked:
        name, number = entry.rsplit(":", 1)
        text = Path(name).read_text().splitlines()[int(number) - 1]
        choices = applicable(text)
        digest = hashlib.sha256(f"{args.seed}:{entry}".encode()).digest()
        operator, new = choices[digest[0] % len(choices)]
        kind = "control" if CONTROL_WORDS.search(text) else "data"
        new_rows.append(
            [f"M{next_id:03d}", name, number, text, new, operator, kind, args.test, "new"]
        )
        next_id += 1

    with args.table.open("a") as handle:
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"draw.py: added {len(new_rows)} rows to {args.table}")


if __name__ == "__main__":
    main()
