"""Pick each drawn line's fault from the fixed operator list and print table rows."""
import os
import re
import sys

# Operators in the order they are tried
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![-<>=])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<!\+)\+(?![+:])", "-"),
    (r"(?<![-:])-(?![-:>1])", "+"),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r"~", ""),
    (r"!(?!=)", ""),
]


def mutate(text):
    code, sep, comment = text.partition("//")
    lhs, assign, rhs = code.partition("<=") if re.search(r"\w\s*<=", code) and "if" not in code else ("", "", code)
    for pattern, replacement in OPERATORS:
        new_rhs, hits = re.subn(pattern, replacement, rhs, count=1)
        if hits:
            return lhs + assign + new_rhs + sep + comment
    return None


# Units without a testbench of their own are caught by a neighbour's or the top
TEST_OF_UNIT = {"bcast": "unit-tree", "dec": "unit-lat", "model": "unit-regs", "score": "top-tests"}
TEST_OF_UNIT.update({f"trk/{unit}": f"trk-unit-{unit}" for unit in ("match", "comb", "fit")})
TEST_OF_UNIT.update({f"trk/{unit}": "trk-mutant-cases" for unit in ("stub", "sel", "out", "model", "regs")})


def main():
    next_id = int(sys.argv[1])
    left = {"control": int(sys.argv[2]), "data": int(sys.argv[3])}
    for raw in sys.stdin:
        kind, unit, path, rest = raw.rstrip("\n").split("\t", 3)
        line, text = rest.split(":", 1)
        new = mutate(text)
        if left[kind] == 0 or new is None or new == text:
            continue
        test = os.environ.get("TEST") or TEST_OF_UNIT.get(unit, f"unit-{unit}")
        print(f"M{next_id:02d}\t{unit}\t{path}\t{line}\t{kind}\t{text.strip()}\t{new.strip()}\t{test}\t-")
        next_id += 1
        left[kind] -= 1


main()
