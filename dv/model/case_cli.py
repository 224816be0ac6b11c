"""Command line shared by the fixed case generators."""

import pathlib
import sys

CASES = pathlib.Path(__file__).resolve().parent.parent / "tests" / "cases"


def main(texts, usage):
    """Write one case, or every case with --all. texts maps a case name to a function giving its text."""
    arguments = sys.argv[1:]
    if arguments == ["--all"]:
        targets = [(name, CASES / f"{name}.json") for name in texts]
    elif len(arguments) in (1, 2) and arguments[0] in texts:
        name = arguments[0]
        targets = [(name, pathlib.Path(arguments[1]) if len(arguments) == 2 else CASES / f"{name}.json")]
    else:
        print(usage.strip())
        print("cases: " + " ".join(texts))
        return 2

    for name, path in targets:
        path.write_text(texts[name]())
        print(f"{name}: {path}")
    return 0
