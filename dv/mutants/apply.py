"""Replace one line of a copied source file with its mutant text."""
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.readlines()
if line > len(lines) or lines[line - 1].strip() != old:
    sys.exit(1)
indent = lines[line - 1][: len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new + "\n"
with open(path, "w") as handle:
    handle.writelines(lines)
