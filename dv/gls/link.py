#!/usr/bin/env python3
"""Join the part netlists of one synthesis work folder into one file for simulation."""
import argparse
import re
import sys
import time
from collections import Counter
from pathlib import Path

CELL = re.compile(r"^\s+([A-Za-z0-9]+_ASAP7_75t_R)\s", re.M)
MACRO = re.compile(r"^\s+(fake[A-Za-z0-9_]+)\s", re.M)
MODULE = re.compile(r"^module\s+(\S+)\s*\(", re.M)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work")
    parser.add_argument("out")
    parser.add_argument("parts", nargs="+", help="inner parts first, the design last")
    parser.add_argument("--rtl", nargs="*", default=[], help="parts left to their RTL")
    args = parser.parse_args()

    # A linked part keeps the parameters of its instances, which the part's own netlist no longer
    # has. They are its defaults, because the part was synthesized with them, so they are dropped.
    linked = "|".join(re.escape(part) for part in args.parts)
    parameters = re.compile(rf"\n(\s*)({linked}) #\([^;]*?\) ")

    defined = {}
    total = Counter()
    instances = {}
    with open(args.out, "w") as out:
        for part in args.parts:
            if part in args.rtl:
                instances[part] = (0, 0, 0, Counter())
                print(f"gls: {part}: RTL")
                continue
            path = Path(args.work) / "results/asap7" / part / "base/1_2_yosys.v"
            if not path.is_file():
                print(f"gls: no netlist of {part} ({path})")
                return 1
            text = parameters.sub(r"\n\1\2 ", path.read_text())
            for module in MODULE.findall(text):
                if module in defined:
                    print(f"gls: module {module} is in the netlists of {defined[module]} and {part}")
                    return 1
                defined[module] = part
            cells = Counter(CELL.findall(text))
            flops = sum(count for name, count in cells.items() if name.startswith("DFF"))
            macros = len(MACRO.findall(text))
            stamp = time.strftime("%Y-%m-%d %H:%M", time.localtime(path.stat().st_mtime))
            print(f"gls: {part}: {sum(cells.values())} cells, {flops} flops, {macros} macros, "
                  f"netlist of {stamp}")
            total.update(cells)
            instances[part] = (sum(cells.values()), flops, macros,
                               Counter(re.findall(rf"^\s+({linked})\s", text, re.M)))
            out.write(f"// {path}\n")
            out.write(text)

    # Cells and flops of the design with every part instance counted
    def flat(part):
        cells, flops, macros, below = instances[part]
        for inner, count in below.items():
            inner_cells, inner_flops, inner_macros = flat(inner)
            cells += count * inner_cells
            flops += count * inner_flops
            macros += count * inner_macros
        return cells, flops, macros

    cells, flops, macros = flat(args.parts[-1])
    rtl = f", {len(args.rtl)} of them as RTL" if args.rtl else ""
    print(f"gls: {args.parts[-1]} with {len(args.parts) - 1} linked parts{rtl}, {cells} cells, "
          f"{flops} flops, {macros} macros")
    print("gls: cell types " + " ".join(sorted(total)))
    if flops == 0:
        print("gls: the netlist has no flops")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
