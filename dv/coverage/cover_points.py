#!/usr/bin/env python3
"""Covergroup bins of a Verilator coverage file with their counts."""

import pathlib
import re
import sys

MISSES = pathlib.Path(__file__).resolve().parent / "cover_misses.txt"
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def fields(key):
    # Keys are \x01 name \x02 value pairs
    pairs = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        pairs[name] = value
    return pairs


def read_bins(path):
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ValueError(f"{path}: not a Verilator coverage file")
    bins = {}
    for number, line in enumerate(lines[1:], 2):
        match = RECORD.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        pairs = fields(match.group(1))
        if pairs.get("t") != "covergroup":
            continue
        name = pairs.get("h", "")
        if not name:
            raise ValueError(f"{path}:{number}: covergroup bin without a name")
        name = name.replace("__vlAnonCG_", "")
        bins[name] = bins.get(name, 0) + int(match.group(2))
    return bins


def read_misses(path):
    misses = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if not reason.strip():
            raise ValueError(f"{path}:{number}: a listed miss needs a reason")
        misses[name] = reason.strip()
    return misses


def main():
    if len(sys.argv) not in (2, 3):
        print("usage: cover_points.py COVERAGE_DAT [MISSES]")
        return 2
    try:
        bins = read_bins(pathlib.Path(sys.argv[1]))
        misses = read_misses(pathlib.Path(sys.argv[2]) if len(sys.argv) == 3 else MISSES)
    except (OSError, ValueError, UnicodeDecodeError) as error:
        print(f"cover: {error}")
        return 1
    if not bins:
        print(f"cover: no covergroup bins in {sys.argv[1]}")
        return 1

    # An unhit bin fails unless the misses file gives its reason
    unlisted = []
    for name in sorted(bins):
        count = bins[name]
        if count:
            print(f"{count:10d}  {name}")
        elif name in misses:
            print(f"{'missed':>10}  {name}  ({misses[name]})")
        else:
            print(f"{'MISSED':>10}  {name}")
            unlisted.append(name)
    for name in sorted(set(misses) - set(bins)):
        print(f"cover: {name} is listed as a miss but is not a bin")
    hit = sum(1 for count in bins.values() if count)
    print(f"cover: {hit} of {len(bins)} bins hit, {len(bins) - hit - len(unlisted)} listed misses, "
          f"{len(unlisted)} unlisted misses")
    return 1 if unlisted or set(misses) - set(bins) else 0


if __name__ == "__main__":
    sys.exit(main())
