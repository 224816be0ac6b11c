"""Replace one line of a copied source file with its mutant text."""
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.readlines()
if line <= len(lines) and lines[line - 1].strip() == old:
    index = line - 1
else:
    # Edits above the line have moved it, so we look for its text, which must be unique
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    if len(matches) != 1:
        sys.exit(1)
    index = matches[0]
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new + "\n"
with open(path, "w") as handle:
    handle.writelines(lines)
