#!/usr/bin/env python3

import argparse
import re
import sys

MODULE_RE = re.compile(r"^\s*module\s+(\\\S+|\w+)", re.M)
# A black-box instance keeps the unit's default parameters, which the timer's
# netlist reader does not take. Mapped cells carry none.
PARAMS_RE = re.compile(r"^(\s*\w+)\s*#\((?:\s*\.\w+\([^()]*\)\s*,?)*\s*\)", re.M)


def fail(message):
    print(f"join_netlists: {message}", file=sys.stderr)
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser(
        description="Join the top's netlist and its units' netlists into one file.")
    parser.add_argument("--out", required=True)
    parser.add_argument("netlists", nargs="+", help="the top's netlist first, then the units'")
    args = parser.parse_args()

    owner = {}
    texts = []
    for path in args.netlists:
        try:
            with open(path, encoding="utf-8") as handle:
                text = handle.read()
        except OSError as error:
            fail(str(error))
        names = MODULE_RE.findall(text)
        if not names:
            fail(f"no module in {path}")
        for name in names:
            if name in owner:
                fail(f"module {name} is defined in {owner[name]} and in {path}")
            owner[name] = path
        if not texts:
            text, count = PARAMS_RE.subn(r"\1", text)
            print(f"dropped the parameters of {count} black-box instances in {path}")
        texts.append(text)

    with open(args.out, "w", encoding="utf-8") as handle:
        for path, text in zip(args.netlists, texts):
            handle.write(f"// from {path}\n")
            handle.write(text)
            if not text.endswith("\n"):
                handle.write("\n")
    print(f"joined {len(args.netlists)} netlists, {len(owner)} modules, into {args.out}")


if __name__ == "__main__":
    main()
