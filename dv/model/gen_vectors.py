#!/usr/bin/env python3
import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from rwb_model.block import ScenarioError  # noqa: E402
from rwb_model.scenario import Scenario  # noqa: E402
from rwb_model.scenarios import SCENARIOS  # noqa: E402
from rwb_model.vectors import write_folder  # noqa: E402


def generate(name, seed, out_dir):
    s = Scenario(name, seed)
    SCENARIOS[name](s)
    setup, memory, beats, events, lines, regs = s.build()
    write_folder(out_dir, setup, memory, beats, events, lines, regs, s.summary(), s.decodes(),
                 s.rejections())
    return s


def main():
    parser = argparse.ArgumentParser(description="Write a test's vector folder from the reference model.")
    parser.add_argument("--scenario", help="scenario name")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", help="output folder")
    parser.add_argument("--list", action="store_true", help="print the scenario names")
    parser.add_argument("--summary", action="store_true", help="print the expected outcomes")
    args = parser.parse_args()

    if args.list:
        print("\n".join(SCENARIOS))
        return 0
    if not args.scenario or not args.out:
        parser.error("--scenario and --out are needed")
    if args.scenario not in SCENARIOS:
        parser.error(f"unknown scenario {args.scenario}, see --list")
    try:
        s = generate(args.scenario, args.seed, args.out)
    except ScenarioError as error:
        print(f"{args.scenario}: {error}", file=sys.stderr)
        return 2
    if args.summary:
        print(s.summary(), end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
