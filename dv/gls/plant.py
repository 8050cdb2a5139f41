#!/usr/bin/env python3
"""Copy the part netlists of a synthesis work folder with one deliberate test fault planted.

plant.py SOURCE DEST FAULT PART...
  x        tak_top drives m_track_tvalid as X for one clock period, 700 cycles after reset
  noflops  every flop instance is removed from every part
  unknown  the first combinational cell of tak_bank_group becomes NAND2x9_ASAP7_75t_R, which has
           no model

dv/gls/run.sh DEST OUT PART... must then fail. The source folder is never changed.
"""
import re
import sys
from pathlib import Path

FLOP = re.compile(r"^[ \t]+(DFF[A-Za-z0-9]*_ASAP7_75t_R)\s+(\\\S+\s|\S+)\s*\(.*?\);[ \t]*\n",
                  re.M | re.S)
COMBINATIONAL = re.compile(r"^([ \t]+)(?!DFF)[A-Za-z0-9]+_ASAP7_75t_R(\s)", re.M)
PORT = re.compile(r"^\s*(input|output)\s+(\[[^\]]+\])?\s*(\w+);", re.M)

# The wrapper takes the old name of the top and passes every port through
WRAPPER = """
module tak_top ({ports});
{declarations}
  wire core_tvalid;
  reg planted_x = 1'b0;
  integer edges = 0;
  always @(posedge clk) if (rst_n) edges <= edges + 1;
  always @(negedge clk) planted_x <= edges == 700;
  assign m_track_tvalid = planted_x ? 1'bx : core_tvalid;
  tak_top_core core (
{connections}
  );
endmodule
"""


def plant_x(text):
    header = re.search(r"^module tak_top\s*\((.*?)\);", text, re.M | re.S)
    ports = [name.strip() for name in header.group(1).split(",")]
    text = re.sub(r"^module tak_top(\s*\()", r"module tak_top_core\1", text, count=1, flags=re.M)
    declared = {name: f"{direction} {width}".strip() for direction, width, name in PORT.findall(text)}
    wire = {name: name for name in ports}
    wire["m_track_tvalid"] = "core_tvalid"
    return text + WRAPPER.format(
        ports=", ".join(ports),
        declarations="\n".join(f"  {declared[name]} {name};" for name in ports),
        connections=",\n".join(f"    .{name}({wire[name]})" for name in ports))


def main():
    source, dest, fault, parts = Path(sys.argv[1]), Path(sys.argv[2]), sys.argv[3], sys.argv[4:]
    if fault not in ("x", "noflops", "unknown"):
        sys.exit(f"plant: unknown fault {fault}")
    planted = False
    for part in parts:
        relative = Path("results/asap7") / part / "base/1_2_yosys.v"
        target = dest / relative
        target.parent.mkdir(parents=True, exist_ok=True)
        text = (source / relative).read_text()

        if fault == "noflops":
            text, removed = FLOP.subn("", text)
            print(f"plant: {part}: {removed} flops removed")
            planted = True
        elif fault == "unknown" and part == "tak_bank_group":
            text, changed = COMBINATIONAL.subn(r"\1NAND2x9_ASAP7_75t_R\2", text, count=1)
            print(f"plant: {part}: {changed} cell renamed to NAND2x9_ASAP7_75t_R")
            planted = changed == 1
        elif fault == "x" and part == "tak_top":
            text = plant_x(text)
            print("plant: tak_top: m_track_tvalid is X for one period at the 701st rising edge "
                  "after reset")
            planted = True

        target.write_text(text)
    if not planted:
        sys.exit(f"plant: {fault} not planted")


if __name__ == "__main__":
    main()
