#!/usr/bin/env python3
"""Random simulation of a routed partition against its RTL, outputs compared every cycle."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

parser = argparse.ArgumentParser()
parser.add_argument("--top", required=True)
parser.add_argument("--netlist", required=True)
parser.add_argument("--files", required=True, help="RTL file list")
parser.add_argument("--wrappers", default="")
parser.add_argument("--params", default="", help="name value pairs of the top")
parser.add_argument("--cells", required=True, help="standard-cell models")
parser.add_argument("--out", required=True)
parser.add_argument("--cycles", type=int, default=20000)
parser.add_argument("--seed", type=int, default=1)
args = parser.parse_args()
out = Path(args.out)
out.mkdir(parents=True, exist_ok=True)


def fail(message):
    sys.exit(f"netlist-sim: {message}")


# The netlist with its top renamed, so that both sides can be instantiated
text = Path(args.netlist).read_text()
header = re.search(rf"^module {re.escape(args.top)}\s*\(", text, re.M)
if not header:
    fail(f"no module {args.top} in {args.netlist}")
text = text[:header.start()] + f"module {args.top}_gate(" + text[header.end():]
(out / "gate.v").write_text(text)

# Ports from the declarations of the netlist top
body = text[header.start():text.index("endmodule", header.start())]
ports = []
for direction, msb, lsb, name in re.findall(
        r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?\\?(\S+?)\s*;", body, re.M):
    width = int(msb) - int(lsb) + 1 if msb else 1
    ports.append((direction, name, width))
inputs = [(name, width) for direction, name, width in ports if direction == "input"]
outputs = [(name, width) for direction, name, width in ports if direction == "output"]
if not outputs or ("clk", 1) not in inputs:
    fail(f"no clock or no outputs found in the netlist of {args.top}")
has_reset = ("rst_n", 1) in inputs

# Testbench. Flush-like inputs are asserted rarely, and the reset only at the start. An output
# bit is compared wherever the RTL gives 0 or 1.
pairs = args.params.split()
params = ", ".join(f".{name}({value})" for name, value in zip(pairs[::2], pairs[1::2]))
lines = ["`timescale 1ns / 1ps", "module tb;", "  reg clk = 1'b0;", "  always #1 clk = ~clk;",
         "  integer seed, cycle, errors, compared, i;", "  reg [31:0] draw;"]
for name, width in inputs:
    if name != "clk":
        lines.append(f"  reg [{width - 1}:0] in_{name};")
for name, width in outputs:
    lines.append(f"  wire [{width - 1}:0] gold_{name};")
    lines.append(f"  wire [{width - 1}:0] gate_{name};")
for side, module in (("gold", args.top + (f" #({params})" if params else "")),
                     ("gate", f"{args.top}_gate")):
    connections = [f".clk(clk)"] + [f".{name}(in_{name})" for name, _ in inputs if name != "clk"]
    connections += [f".{name}({side}_{name})" for name, _ in outputs]
    lines.append(f"  {module} u_{side} (")
    lines.append(",\n".join(f"      {c}" for c in connections))
    lines.append("  );")

lines.append("  task drive;")
lines.append("    begin")
for name, width in inputs:
    if name == "clk":
        continue
    if name == "rst_n":
        lines.append("      in_rst_n = cycle >= 16;")
    elif "flush" in name:
        lines.append(f"      draw = $random(seed);")
        lines.append(f"      in_{name} = {{{width}{{draw[5:0] == 0}}}};")
    else:
        lines.append(f"      for (i = 0; i < {width}; i = i + 32) begin")
        lines.append(f"        draw = $random(seed);")
        lines.append(f"        in_{name} = (in_{name} << 32) | draw;")
        lines.append("      end")
lines.append("    end")
lines.append("  endtask")

lines.append("  task compare;")
lines.append("    begin")
for name, width in outputs:
    lines.append(f"      for (i = 0; i < {width}; i = i + 1) begin")
    lines.append(f"        if (gold_{name}[i] === 1'b0 || gold_{name}[i] === 1'b1) begin")
    lines.append("          compared = compared + 1;")
    lines.append(f"          if (gate_{name}[i] !== gold_{name}[i]) begin")
    lines.append("            errors = errors + 1;")
    lines.append(f"            if (errors <= 20) $display(\"cycle %0d: {name}[%0d] gold %b gate %b\","
                 f" cycle, i, gold_{name}[i], gate_{name}[i]);")
    lines.append("          end")
    lines.append("        end")
    lines.append("      end")
lines.append("    end")
lines.append("  endtask")

start = 16 if has_reset else 0
lines += [
    "  initial begin",
    f"    seed = {args.seed};",
    "    errors = 0;",
    "    compared = 0;",
    "    cycle = 0;",
    "    drive;",
    f"    for (cycle = 1; cycle <= {args.cycles}; cycle = cycle + 1) begin",
    "      @(negedge clk);",
    f"      if (cycle > {start}) compare;",
    "      drive;",
    "    end",
    f"    $display(\"netlist-sim {args.top}: %0d cycles, %0d output bits compared, %0d mismatches\","
    f" {args.cycles}, compared, errors);",
    "    $finish;",
    "  end",
    "endmodule",
]
(out / "tb.v").write_text("\n".join(lines) + "\n")

# Icarus, with the RTL list, the wrappers, the netlist and the cell models
command = ["iverilog", "-g2012", "-DSYNTHESIS", "-o", str(out / "sim.vvp"), "-s", "tb",
           "-c", args.files, *args.wrappers.split(), str(out / "gate.v"), *args.cells.split(),
           str(out / "tb.v")]
build = subprocess.run(command, capture_output=True, text=True)
(out / "build.log").write_text(build.stdout + build.stderr)
if build.returncode:
    fail(f"iverilog failed, see {out / 'build.log'}")
run = subprocess.run(["vvp", "-n", str(out / "sim.vvp")], capture_output=True, text=True)
(out / "sim.log").write_text(run.stdout + run.stderr)
print(run.stdout[-3000:])
result = re.search(r"(\d+) output bits compared, (\d+) mismatches", run.stdout)
if run.returncode or not result:
    fail(f"simulation did not finish, see {out / 'sim.log'}")
if int(result.group(1)) == 0 or int(result.group(2)):
    fail(f"{result.group(2)} mismatches over {result.group(1)} compared output bits")
