"""Line and branch coverage of rtl/ from a merged Verilator coverage file."""
import fnmatch
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            if len(fields) < 2:
                sys.exit(f"coverage: {path}:{number} has no reason")
            pattern, first, last = fields[0], 0, 0
            match = re.fullmatch(r"(.+):(\d+)(?:-(\d+))?", pattern)
            if match:
                pattern, first = match.group(1), int(match.group(2))
                last = int(match.group(3) or first)
            rules.append([pattern, first, last, f"{path}:{number}", 0])
    return rules


def excluded(rules, path, line):
    for rule in rules:
        pattern, first, last = rule[:3]
        if fnmatch.fnmatch(path, pattern) and (not first or first <= line <= last):
            rule[4] += 1
            return True
    return False


def read_points(path):
    points = defaultdict(int)
    with open(path, errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            sys.exit(f"coverage: {path} is not a Verilator coverage file")
        for number, text in enumerate(handle, 2):
            match = POINT.match(text.rstrip("\n"))
            if not match:
                sys.exit(f"coverage: {path}:{number} cannot be parsed")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if fields.get("t") not in ("line", "branch"):
                continue

            # One point per source location, summed over instances and runs
            key = (fields["f"], int(fields["l"]), fields["n"], fields["t"], fields.get("o", ""),
                   fields["l"] + "," + fields.get("S", fields["l"]))
            points[key] += int(match.group(2))
    return points


def span(text):
    for part in text.split(","):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


def unit_of(path):
    return path.split("/")[1]


def main():
    merged, exclusion_file, out = sys.argv[1:4]
    if not os.path.isfile(merged) or os.path.getsize(merged) == 0:
        sys.exit(f"coverage: {merged} is missing or empty")
    rules = read_exclusions(exclusion_file)
    points = read_points(merged)

    # A point covers its own line and its span
    lines = defaultdict(int)
    branches = defaultdict(lambda: [0, 0])
    for (path, line, _, kind, _, spans), count in points.items():
        if not path.startswith("rtl/"):
            continue
        if kind == "branch" and not excluded(rules, path, line):
            branches[unit_of(path)][0] += 1
            branches[unit_of(path)][1] += count > 0
        for covered in span(spans):
            if not excluded(rules, path, covered):
                lines[(path, covered)] = max(lines[(path, covered)], count)
    if not lines or not branches:
        sys.exit(f"coverage: no RTL points in {merged}")
    unused = [rule[3] for rule in rules if rule[4] == 0]
    if unused:
        sys.exit("coverage: exclusions that match nothing: " + " ".join(unused))

    line_units = defaultdict(lambda: [0, 0])
    for (path, _), count in lines.items():
        line_units[unit_of(path)][0] += 1
        line_units[unit_of(path)][1] += count > 0

    # Per-unit table
    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    rows = [f"{'unit':<8} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}"]
    totals = [0, 0, 0, 0]
    for unit in sorted(set(line_units) | set(branches)):
        line_total, line_hit = line_units[unit]
        branch_total, branch_hit = branches[unit]
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        rows.append(f"{unit:<8} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):6.1f} "
                    f"{branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}")
    line_figure = percent(totals[0], totals[1])
    branch_figure = percent(totals[2], totals[3])
    rows.append(f"{'rtl':<8} {totals[0]:>6}/{totals[1]:<6} {line_figure:6.1f} "
                f"{totals[2]:>6}/{totals[3]:<6} {branch_figure:6.1f}")

    # Largest uncovered regions, as runs of unhit lines in one file
    regions = []
    for path, line in sorted(key for key, count in lines.items() if count == 0):
        if regions and regions[-1][0] == path and regions[-1][2] == line - 1:
            regions[-1][2] = line
        else:
            regions.append([path, line, line])
    regions.sort(key=lambda region: region[1] - region[2])
    uncovered = [f"{path}:{first}-{last}" if last > first else f"{path}:{first}"
                 for path, first, last in regions]
    missed = sorted((path, line, name) for (path, line, _, kind, name, _), count in points.items()
                    if kind == "branch" and count == 0 and path.startswith("rtl/")
                    and not excluded(rules, path, line))

    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "summary.txt"), "w") as handle:
        handle.write("\n".join(rows) + "\n")
    with open(os.path.join(out, "uncovered.txt"), "w") as handle:
        handle.write("\n".join(uncovered) + "\n")
        handle.writelines(f"branch {path}:{line} {name}\n" for path, line, name in missed)
    print("\n".join(rows))
    print("largest uncovered regions: " + " ".join(uncovered[:10]))
    print(f"coverage: lines {line_figure:.1f}%, branches {branch_figure:.1f}%, target {TARGET:.0f}%")
    if line_figure < TARGET or branch_figure < TARGET:
        sys.exit("coverage: below target")


main()
