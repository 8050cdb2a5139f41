#!/usr/bin/env python3
"""Gather the part netlists of one synthesis work folder for simulation, one file per part."""
import argparse
import re
import sys
import time
from collections import Counter
from pathlib import Path

CELL = re.compile(r"^\s+([A-Za-z0-9]+_ASAP7_75t_R)\s", re.M)
MACRO = re.compile(r"^\s+(fake[A-Za-z0-9_]+)\s", re.M)
MODULE = re.compile(r"^module\s+(\S+)\s*\(", re.M)
INSTANCE = re.compile(r"^([ \t]+)([A-Za-z0-9]+_ASAP7_75t_R)\s+(\\\S+\s|\S+)\s*\((.*?)\);[ \t]*\n",
                      re.M | re.S)

# Parameters of a part, in its RTL header, its synthesis log and its instances
PARAMETER = re.compile(r"^\s*parameter\s+(?:integer\s+)?(\w+)\s*=\s*(.+?)\s*,?\s*$", re.M)
DEFINE = re.compile(r"^`define\s+(\w+)\s+(.*?)\s*$", re.M)
CONNECTION = re.compile(r"\.(\w+)\(([^()]*)\)")
LITERAL = re.compile(r"(\d+)'s?([bdh])([0-9a-fA-F_]+)")
RTL = Path(__file__).resolve().parents[2] / "rtl"

# Library models
LIBRARY_MODULE = re.compile(r"^module\s+(\w+)\s*\(.*?\);(.*?)^endmodule", re.M | re.S)
DECLARATION = re.compile(r"^\s*(input|output|wire)\s+([\w\s,]+)$")
PRIMITIVE = re.compile(r"^\s*(and|or|not|buf|nand|nor|xor|xnor)\s*\(([^()]*)\)$")
OPERATOR = {"and": " & ", "or": " | ", "xor": " ^ ", "nand": " & ", "nor": " | ", "xnor": " ^ "}


def cell_functions(paths):
    """Output expressions of the combinational cells, with their inputs as format fields.

    A model with anything but wires and gate primitives ahead of its specify block, such as a flop,
    is left out, so that cell keeps its module.
    """
    functions = {}
    for path in paths:
        for name, body in LIBRARY_MODULE.findall(Path(path).read_text()):
            logic = re.sub(r"//[^\n]*", "", body.split("specify")[0])
            kinds = {}
            drivers = {}
            plain = True
            for statement in filter(str.strip, logic.split(";")):
                declaration = DECLARATION.match(statement)
                primitive = PRIMITIVE.match(statement)
                if declaration:
                    for net in declaration.group(2).split(","):
                        kinds[net.strip()] = declaration.group(1)
                elif primitive:
                    output, *inputs = [term.strip() for term in primitive.group(2).split(",")]
                    drivers[output] = (primitive.group(1), inputs)
                else:
                    plain = False
            inputs = [net for net, kind in kinds.items() if kind == "input"]
            outputs = [net for net, kind in kinds.items() if kind == "output"]
            if not plain or not outputs or any(net not in drivers for net in outputs):
                continue

            def expand(net):
                if net in inputs:
                    return "{%s}" % net
                if re.fullmatch(r"1'b[01]", net):
                    return net
                kind, terms = drivers[net]
                if kind == "buf":
                    return expand(terms[0])
                if kind == "not":
                    return "~" + expand(terms[0])
                joined = "(" + OPERATOR[kind].join(expand(term) for term in terms) + ")"
                return "~" + joined if kind in ("nand", "nor", "xnor") else joined

            functions[name] = (inputs, {net: expand(net) for net in outputs})
    return functions


def pins(text):
    """Pin connections of one instance. Escaped names are read whole, up to their space."""
    connections = {}
    position = 0
    while (start := text.find(".", position)) >= 0:
        open_at = text.index("(", start)
        depth = 0
        index = open_at
        while True:
            char = text[index]
            if char == "\\":
                while not text[index].isspace():
                    index += 1
            elif char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
                if depth == 0:
                    break
            index += 1
        connections[text[start + 1:open_at].strip()] = text[open_at + 1:index].strip()
        position = index + 1
    return connections


def rewrite_cells(text, functions, used):
    """Each combinational cell becomes one assign per output, with the function of its model."""

    def assign(match):
        indent, cell, name, body = match.groups()
        if cell not in functions:
            return match.group(0)
        inputs, outputs = functions[cell]
        connections = pins(body)
        missing = [pin for pin in inputs if not connections.get(pin)]
        if missing:
            raise ValueError(f"{cell} {name.strip()} leaves {' '.join(missing)} open")

        # A space ends an escaped name before the closing parenthesis
        operands = {pin: f"({connections[pin]} )" for pin in inputs}
        used[cell] += 1
        return "".join(f"{indent}assign {connections[net]} = {expression.format(**operands)};\n"
                       for net, expression in outputs.items() if connections.get(net))

    return INSTANCE.sub(assign, text)


def split_module(text, path):
    """Move the module at an instance path (part.instance) and the modules below it out of the
    text of its part, under the plain name of its RTL module."""
    starts = [match.start() for match in re.finditer(r"^module\s", text, re.M)]
    bounds = []
    for start in starts:
        while start > 0:
            previous = text.rfind("\n", 0, start - 1) + 1
            if not text[previous:start].lstrip().startswith("(*"):
                break
            start = previous
        bounds.append(start)
    bounds = [0] + bounds[1:] + [len(text)]
    kept, moved, name = [], [], None
    for start, end in zip(bounds, bounds[1:]):
        chunk = text[start:end]
        module = MODULE.search(chunk).group(1)
        rtl_name, _, instance = module.lstrip("\\").partition("$")
        if instance == path:
            name = (module, rtl_name)
        (moved if instance == path or instance.startswith(path + ".") else kept).append(chunk)
    if name is None:
        return None
    module, rtl_name = name
    rename = re.compile(re.escape(module) + r"(?=\s)")
    return rtl_name, rename.sub(rtl_name, "".join(kept)), rename.sub(rtl_name, "".join(moved))


def literal(text):
    """Value of a parameter as the netlist writes it"""
    match = LITERAL.fullmatch(text.strip())
    if not match:
        return int(text)
    return int(match.group(3).replace("_", ""), {"b": 2, "d": 10, "h": 16}[match.group(2)])


def defines():
    """Text macros of tak_defs.vh, expanded"""
    macros = dict(DEFINE.findall(re.sub(r"//[^\n]*", "", (RTL / "tak_defs.vh").read_text())))
    def expand(use):
        return f"({macros.get(use.group(1), use.group(0))})"

    for _ in range(8):
        for name, value in macros.items():
            macros[name] = re.sub(r"`(\w+)", expand, value)
    return macros


def declared(part):
    """Parameters in the header of a part's RTL module, in order, with their defaults"""
    text = re.sub(r"//[^\n]*", "", (RTL / f"{part}.v").read_text())
    header = re.search(rf"^module\s+{re.escape(part)}\s*#\((.*?)^\)\s*\(", text, re.M | re.S)
    return PARAMETER.findall(header.group(1)) if header else []


def synthesized(work, part, macros):
    """Parameters a part was synthesized with. Those given to the read are in its log and the rest
    are defaults. A log without the line comes from a flow that gave a linked part no parameters."""
    log = Path(work) / "logs/asap7" / part / "base/1_1_yosys_canonicalize.log"
    if not log.is_file():
        raise ValueError(f"no synthesis log of {part} ({log})")
    lines = re.findall(rf"^Top parameters of {re.escape(part)}: (.*)$", log.read_text(), re.M)
    given = lines[-1].split() if lines and lines[-1] != "none" else []
    values = {name: int(value) for name, value in zip(given[::2], given[1::2])}

    for name, default in declared(part):
        if name in values:
            continue
        expression = re.sub(r"`(\w+)", lambda use: f"({macros[use.group(1)]})", default)
        expression = expression.replace("$clog2", "clog2").replace("/", "//")
        try:
            values[name] = int(eval(expression, {"__builtins__": {}},
                                    {"clog2": lambda value: (value - 1).bit_length(), **values}))
        except Exception as error:
            raise ValueError(f"{part}: default {name} = {default} not evaluated ({error})")
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work")
    parser.add_argument("out", help="folder for the part files, which a simulator searches by name")
    parser.add_argument("parts", nargs="+", help="inner parts first, the design last")
    parser.add_argument("--rtl", nargs="*", default=[], help="parts left to their RTL")
    parser.add_argument("--split", nargs="*", default=[],
                        help="instances (part.instance) given a file and module name of their own")
    parser.add_argument("--assign", nargs="*", default=[],
                        help="library models whose combinational cells become assigns")
    args = parser.parse_args()

    # An instance of a linked part lists its parameters and localparams, which the part's own
    # netlist no longer has. They are dropped, so every declared parameter must have the value the
    # part was synthesized with. A part left to its RTL keeps its declared parameters.
    linked = "|".join(re.escape(part) for part in args.parts)
    parameters = re.compile(rf"\n(\s*)({linked}) #\(([^;]*?)\) (\\\S+\s|\S+)")
    text_macros = defines()
    built = {}

    def link(part, match):
        indent, inner, block, name = match.groups()
        passed = dict(CONNECTION.findall(block))
        if inner in args.rtl:
            kept = ", ".join(f".{key}({passed[key]})" for key, _ in declared(inner)
                             if key in passed)
            return f"\n{indent}{inner} {f'#({kept}) ' if kept else ''}{name}"
        if inner not in built:
            built[inner] = synthesized(args.work, inner, text_macros)
        for key, value in built[inner].items():
            if key not in passed or literal(passed[key]) != value:
                raise ValueError(f"{name.strip()} in {part} passes {key} "
                                 f"{literal(passed[key]) if key in passed else 'nothing'} to "
                                 f"{inner}, whose netlist was synthesized with {value}")
        return f"\n{indent}{inner} {name}"

    functions = cell_functions(args.assign)
    if args.assign and not functions:
        print(f"gls: no combinational cell in {' '.join(args.assign)}")
        return 1
    assigned = Counter()

    defined = {}
    total = Counter()
    instances = {}
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for stale in out.glob("*.v"):
        if stale.stem in args.rtl:
            stale.unlink()
    for part in args.parts:
        if part in args.rtl:
            instances[part] = (0, 0, 0, Counter())
            print(f"gls: {part}: RTL")
            continue
        path = Path(args.work) / "results/asap7" / part / "base/1_2_yosys.v"
        if not path.is_file():
            print(f"gls: no netlist of {part} ({path})")
            return 1
        try:
            text = parameters.sub(lambda match: link(part, match), path.read_text())
        except ValueError as error:
            print(f"gls: {error}")
            return 1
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
        if functions:
            try:
                text = rewrite_cells(text, functions, assigned)
            except ValueError as error:
                print(f"gls: {part}: {error}")
                return 1

        files = {part: text}
        for instance in args.split:
            if instance.split(".")[0] != part:
                continue
            split = split_module(files[part], instance)
            if split is None or split[0] in defined or split[0] in files:
                print(f"gls: {part}: no module at {instance} that can be split off")
                return 1
            name, files[part], files[name] = split
            print(f"gls: {name}: split from {part}")

        # An unchanged file keeps its time, so the separate build of its part is not run again
        for name, text in files.items():
            text = f"// {path}\n{text}"
            target = out / f"{name}.v"
            if not target.is_file() or target.read_text() != text:
                target.write_text(text)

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
    if functions:
        kept = sorted(set(total) - set(assigned))
        print(f"gls: {sum(assigned.values())} cells as assigns, cells kept as modules "
              f"{' '.join(kept) or 'none'}")
    if flops == 0:
        print("gls: the netlist has no flops")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
