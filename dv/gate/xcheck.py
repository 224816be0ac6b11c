#!/usr/bin/env python3
"""Drive a unit netlist through reset from X in Icarus and flag the control outputs left unknown."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

parser = argparse.ArgumentParser()
parser.add_argument("netlist")
parser.add_argument("module")
parser.add_argument("outdir")
parser.add_argument("--reset", nargs="+", required=True, help="active-low resets")
parser.add_argument("--soft", nargs="*", default=[], help="active-high resets, asserted with the others")
parser.add_argument("--control", nargs="+", required=True)
parser.add_argument("--extra", nargs="*", default=[], help="macro models")
parser.add_argument("--cycles", type=int, default=40)
args = parser.parse_args()

# Ports as yosys writes them, one declaration a line
text = Path(args.netlist).read_text()
body = text[text.index(f"module {args.module}("):]
body = body[: body.index("endmodule")]
ports = []
for match in re.finditer(r"^\s*(input|output)\s+(\[(\d+):0\]\s+)?(\\\S+|\w+)\s*;", body, re.M):
    width = int(match.group(3)) + 1 if match.group(3) else 1
    ports.append((match.group(1), match.group(4).lstrip("\\"), width))
names = {name for _, name, _ in ports}
for name in args.reset + args.soft + args.control + ["clk_i"]:
    if name not in names:
        sys.exit(f"xcheck: {args.module} has no port {name}")


def local(name):
    return "p_" + re.sub(r"\W", "_", name)


lines = ["`timescale 1ns/10ps", "module xcheck_tb;"]
for direction, name, width in ports:
    kind = "reg" if direction == "input" else "wire"
    lines.append(f"  {kind} [{width - 1}:0] {local(name)};")
lines.append("  integer cycle, unknown = 0;")
lines.append("  always #1.1365 p_clk_i = ~p_clk_i;")
connections = ",\n".join(f"    .\\{name} ({local(name)})" for _, name, _ in ports)
lines.append(f"  {args.module} u_dut (\n{connections}\n  );")

# Idle inputs are zero, resets held for five cycles
lines.append("  initial begin")
for direction, name, width in ports:
    if direction == "input":
        lines.append(f"    {local(name)} = '0;")
for name in args.soft:
    lines.append(f"    {local(name)} = '1;")
lines.append("    #0.5;")
# Registers start X, so a sound model shows unknown outputs before the first edge
for name in args.control:
    lines.append(f'    if ($isunknown({local(name)})) $display("start X %s", "{name}");')
lines.append("    repeat (5) @(posedge p_clk_i);")
lines.append("    @(negedge p_clk_i);")
for name in args.reset:
    lines.append(f"    {local(name)} = '1;")
for name in args.soft:
    lines.append(f"    {local(name)} = '0;")
lines.append(f"    for (cycle = 0; cycle < {args.cycles}; cycle++) begin")
lines.append("      @(negedge p_clk_i);")
for name in args.control:
    lines.append(f"      if ($isunknown({local(name)})) begin")
    lines.append(f'        $display("X %s cycle %0d value %b", "{name}", cycle, {local(name)});')
    lines.append("        unknown++;")
    lines.append("      end")
lines.append("    end")
lines.append(f'    $display("xcheck {args.module}: %0d unknown samples in {args.cycles} cycles", unknown);')
lines.append("    $finish;")
lines.append("  end")
lines.append("endmodule")

out = Path(args.outdir)
out.mkdir(parents=True, exist_ok=True)
(out / "xcheck_tb.v").write_text("\n".join(lines) + "\n")
cells = sorted(Path(subprocess.os.environ["FLOW_HOME"], "platforms/asap7/verilog/stdcell").glob("*RVT*.v"))
cells.append(Path(cells[0].parent, "empty.v"))
with open(out / "iverilog.log", "w") as log:
    subprocess.run(["iverilog", "-g2012", "-o", str(out / "xcheck.vvp"), "-s", "xcheck_tb",
                    str(out / "xcheck_tb.v"), args.netlist, *map(str, cells), *args.extra],
                   stdout=log, stderr=subprocess.STDOUT, check=True)
run = subprocess.run(["vvp", "-n", str(out / "xcheck.vvp")], capture_output=True, text=True, check=True)
(out / "xcheck.log").write_text(run.stdout)
summary = [line for line in run.stdout.splitlines() if line.startswith("xcheck ")]
if len(summary) != 1:
    sys.exit(f"xcheck: {args.module} simulation ended without a summary")
start = sum(line.startswith("start X ") for line in run.stdout.splitlines())
print("\n".join(line for line in run.stdout.splitlines() if line.startswith("X "))[:3000])
print(f"xcheck {args.module}: {start} of {len(args.control)} control outputs unknown before reset")
print(summary[0])
sys.exit(0 if summary[0].split(": ")[1].startswith("0 ") else 1)
