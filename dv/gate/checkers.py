#!/usr/bin/env python3
"""Name the bound checkers of an RTL build that the same build with unit netlists lacks."""
import argparse
import json
import re
import subprocess
import sys
from collections import Counter
from pathlib import Path

parser = argparse.ArgumentParser()
parser.add_argument("label", help="prefix of every line printed")
parser.add_argument("outdir")
parser.add_argument("top")
parser.add_argument("rtl", help="verilator argument file of the RTL build")
parser.add_argument("gate", help="the same with the unit netlists")
args = parser.parse_args()


def ports_only(arguments):
    """The gate argument file with each flattened netlist cut down to its ports."""
    out = Path(args.outdir)
    lines = []
    for line in Path(arguments).read_text().split():
        if line.endswith("/flat.v"):
            text = Path(line).read_text()
            start = text.index("\nmodule ") + 1
            header = text[start:text.index(");", start) + 2]
            ports = re.findall(r"^ *(?:input|output) .*;$", text[start:], re.M)
            line = str(out / (Path(line).parent.name + "_ports.v"))
            Path(line).write_text("\n".join([header, *ports, "endmodule", ""]))
        lines.append(line)
    cut = out / "ports.args"
    cut.write_text("\n".join(lines) + "\n")
    return str(cut)


def elaborate(arguments, name):
    """Elaborate a build without compiling it and return its tree."""
    out = Path(args.outdir)
    tree = out / f"{name}.tree.json"
    with open(out / f"{name}.json.log", "w") as log:
        run = subprocess.run(["verilator", "--json-only", "--timing", "--assert", "-Wno-fatal",
                              "-Werror-USERERROR", "-Mdir", str(out / name),
                              "--json-only-output", str(tree),
                              "--json-only-meta-output", str(out / f"{name}.meta.json"),
                              "-f", arguments, "--top-module", args.top],
                             stdout=log, stderr=subprocess.STDOUT)
    if run.returncode != 0:
        sys.exit(f"{args.label}: elaboration of the {name} build failed, see {log.name}")
    return tree


def instances(path):
    """Module name of every instance below the top, by instance path."""
    tree = json.load(open(path))
    modules = {module["addr"]: module for module in tree["modulesp"]}
    top = next(module for module in tree["modulesp"] if module.get("level") == 1)
    cache = {}

    def cells(node, scope, found):
        # Cells sit in the statements of a module, also inside generate blocks
        if isinstance(node, list):
            for item in node:
                cells(item, scope, found)
        elif isinstance(node, dict):
            if node.get("type") == "CELL":
                found.append((scope + [node["name"]], node.get("modp")))
                return
            if node.get("type") in ("GENBLOCK", "BEGIN") and node.get("name"):
                scope = scope + [node["name"]]
            for value in node.values():
                if isinstance(value, (list, dict)):
                    cells(value, scope, found)

    def below(addr):
        # Each module is read once, and its instances are listed by relative path
        if addr not in cache:
            found = []
            cells(modules[addr].get("stmtsp", []), [], found)
            listed = []
            for scope, child in found:
                if child not in modules:
                    continue
                name = ".".join(scope)
                listed.append((name, modules[child].get("origName", modules[child]["name"])))
                listed.extend((f"{name}.{inner}", module) for inner, module in below(child))
            cache[addr] = listed
        return cache[addr]

    return dict(below(top["addr"]))


def is_checker(module):
    return module.startswith("ashl_") and module.endswith("_chk")


rtl = instances(elaborate(args.rtl, "rtl"))
# The netlists are elaborated as their ports alone, because only the hierarchy
# around them counts
gate = instances(elaborate(ports_only(args.gate), "gate"))
checkers = sorted(path for path, module in rtl.items() if is_checker(module))
if not checkers:
    sys.exit(f"{args.label}: no bound checker found in the RTL build")

# A checker is left out where its instance is gone. It is named with the deepest
# instance above it that the gate build still has, which is the netlist wrapper,
# and the instances of one generate loop are counted together.
left = Counter()
netlists = {}
for path in checkers:
    if path in gate:
        continue
    parent = path
    while "." in parent and parent not in gate:
        parent = parent.rsplit(".", 1)[0]
    loop = re.sub(r"\[\d+\]", "[*]", parent)
    netlists[loop] = gate.get(f"{parent}.u_netlist", "no netlist")
    left[(rtl[path], loop)] += 1
for (module, loop), count in sorted(left.items()):
    print(f"{args.label}: {module} left out below {loop} ({netlists[loop]}), {count} of "
          f"{sum(rtl[path] == module for path in checkers)} instances")
print(f"{args.label}: {len(checkers) - sum(left.values())} of {len(checkers)} checker instances bound")
