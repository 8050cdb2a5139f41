#!/usr/bin/env python3
"""Stage figure of a fitter partition over every path, the stages cut by its ports included."""
import os
import re
import sys
from pathlib import Path

# The fitter as it is laid out. A rest has a port "<instance>.<pin>" for each pin of an instance
# cut out of it, and names the partition of each instance by a pattern. The two halves of a slot
# share the slot's port names and the names of the nets between them. The product front end is
# either its rest with the hit places that its reduced store keeps or, in its own report, fitprod.
def fitter_tree(part):
    hits = [(r"g_hit\[\d+\]\.u_hit", ("part", "fitprodhit"))]
    product = ("part", "fitprod") if part == "fitprod" else ("rest", "fitprodrest", hits)
    return ("rest", "fitrest", [
        (r"u_prod", product),
        (r"g_slot\[\d+\]\.u_slot", ("split", "fitfront", "fitback")),
        (r"u_fifo", ("part", "trkfifo")),
    ])


PARTS = {"fitrest", "fitprod", "fitprodrest", "fitprodhit", "fitfront", "fitback", "trkfifo"}

# The cut leaves out of a rest the wires from an input straight to an output, and we read them back
# from the unit's wires file as ports joined by a thru of no delay.
CUTS = {"fitrest": "tak_fit", "fitprodrest": "tak_fit_prod"}

STEPS = {"floorplan": "make pnr-floorplan", "final": "make pnr"}


class Fail(Exception):
    pass


class Figures:
    """Port figures of one partition at one step, as syn/pnr_ports.tcl wrote them"""

    def __init__(self, work, step, part):
        path = work / "reports/asap7" / part / "base" / f"pnr_ports_{step}.txt"
        if not path.is_file():
            raise Fail(f"no port figures of {part} at {step} ({path}),"
                       f" run {STEPS[step]} PART={part}")
        self.part, self.ins, self.outs, self.thrus, self.internal = part, {}, {}, {}, None
        for line in path.read_text().splitlines():
            fields = line.replace("\\", "").split()
            try:
                kind = fields[0]
                if kind == "internal" and len(fields) == 4:
                    self.internal = (float(fields[1]), fields[2], fields[3])
                elif kind in ("in", "out") and fields[2:] == ["none"]:
                    getattr(self, kind + "s")[fields[1]] = None
                elif kind in ("in", "out") and len(fields) == 4:
                    getattr(self, kind + "s")[fields[1]] = (float(fields[2]), fields[3])
                elif kind == "thru" and len(fields) >= 4:
                    self.thrus[fields[1]] = (float(fields[2]), fields[3:])
                else:
                    raise ValueError
            except (ValueError, IndexError):
                raise Fail(f"unparsed line in {path}: {line}")
        if self.internal is None:
            raise Fail(f"no register-to-register path in {path}")
        if part in CUTS:
            self.wires(work / "cut" / f"{CUTS[part]}_wires.txt", path)
        self.fanout = {}
        for out, (_, sources) in self.thrus.items():
            for source in sources:
                self.fanout.setdefault(source, []).append(out)

    def wires(self, path, report):
        """Straight wires that the cut took out of a rest, put back as ports with a zero thru"""
        if not path.is_file():
            raise Fail(f"no wires file of {self.part} ({path}), run make pnr-floorplan"
                       f" PART={self.part}")
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) != 3 or fields[0] != "wire":
                raise Fail(f"unparsed line in {path}: {line}")
            out, source = fields[1:]
            if out in self.outs:
                raise Fail(f"wire {out} of {path} is still a port in {report},"
                           " which is older than the cut")
            self.ins.setdefault(source, None)
            self.outs[out] = None
            self.thrus[out] = (0.0, [source])


def contains(node, part):
    if node[0] == "rest":
        return node[1] == part or any(contains(child, part) for _, child in node[2])
    return part in node[1:]


def worst(*options):
    """The largest of (figure, steps) pairs, None for no path"""
    found = [option for option in options if option is not None]
    return max(found, key=lambda option: option[0]) if found else None


def add(*parts):
    if None in parts:
        return None
    return (sum(part[0] for part in parts), sum((part[1] for part in parts), ()))


class Fitter:
    def __init__(self, work, step, part):
        self.work, self.step, self.loaded, self.memo = work, step, {}, {}
        self.tree = fitter_tree(part)
        self.outside = set()

    def figures(self, part):
        if part not in self.loaded:
            self.loaded[part] = Figures(self.work, self.step, part)
        return self.loaded[part]

    def children(self, node):
        """Instances cut out of a rest, with their nodes"""
        if ("children", node[1]) in self.memo:
            return self.memo["children", node[1]]
        found = {}
        for port in list(self.figures(node[1]).ins) + list(self.figures(node[1]).outs):
            if "." in port:
                name = port.rsplit(".", 1)[0]
                found[name] = self.child(node, name)
        self.memo["children", node[1]] = found
        return found

    def child(self, node, name):
        matches = [child for pattern, child in node[2] if re.fullmatch(pattern, name)]
        if len(matches) != 1:
            raise Fail(f"instance {name} of {node[1]} is not in the fitter's tree")
        return matches[0]

    def box(self, path):
        node = self.tree
        for name in path:
            node = self.child(node, name)
        return node

    def sides(self, path):
        """Partitions with a port at the box of this path: (partition, path, port prefix)"""
        node = self.box(path)
        halves = node[1:] if node[0] == "split" else node[1:2]
        sides = [(half, path, "") for half in halves]
        if path:
            sides.append((self.box(path[:-1])[1], path[:-1], path[-1] + "."))
        return sides

    def net(self, part, path, port):
        """Box path and pin of the net at a port of the partition placed at path"""
        node = self.box(path)
        if node[0] == "rest" and node[1] == part and "." in port:
            name, pin = port.rsplit(".", 1)
            return path + (name,), pin
        return path, port

    def members(self, key):
        """Driver and loads of a net, each (figures, path), with the port name"""
        path, pin = key
        drivers, loads = [], []
        for part, place, prefix in self.sides(path):
            figures = self.figures(part)
            name = prefix + pin
            if name in figures.outs:
                drivers.append((figures, place, name))
            elif name in figures.ins:
                loads.append((figures, place, name))
        # clk and rst_n come from outside the fitter and have no figures
        if path and pin not in ("clk", "rst_n") and (len(drivers) != 1 or not loads):
            raise Fail(f"net {'/'.join(path)}/{pin} has {len(drivers)} drivers"
                       f" and {len(loads)} loads")
        return drivers, loads

    def arrive(self, key):
        """Worst own part of the stage ahead of a net, from its launching register"""
        if ("arrive", key) not in self.memo:
            self.memo["arrive", key] = None
            drivers, _ = self.members(key)
            if not drivers and not key[0]:
                self.outside.add(key[1])
            self.memo["arrive", key] = worst(*(self.driven(*driver) for driver in drivers))
        return self.memo["arrive", key]

    def driven(self, figures, path, port):
        own = figures.outs[port]
        options = [None if own is None else (own[0], (f"from {own[1]} ({figures.part})",))]
        if port in figures.thrus:
            delay, sources = figures.thrus[port]
            for source in sources:
                ahead = self.arrive(self.net(figures.part, path, source))
                options.append(add(ahead, (delay, (f"{figures.part} {source} to {port}",))))
        return worst(*options)

    def require(self, key):
        """Worst own part of the stage after a net, to its capturing register"""
        if ("require", key) not in self.memo:
            self.memo["require", key] = None
            _, loads = self.members(key)
            if not loads and not key[0]:
                self.outside.add(key[1])
            self.memo["require", key] = worst(*(self.taken(*load) for load in loads))
        return self.memo["require", key]

    def taken(self, figures, path, port):
        own = figures.ins[port]
        options = [None if own is None else (own[0], (f"to {own[1]} ({figures.part})",))]
        for out in figures.fanout.get(port, []):
            after = self.require(self.net(figures.part, path, out))
            delay = figures.thrus[out][0]
            options.append(add((delay, (f"{figures.part} {port} to {out}",)), after))
        return worst(*options)

    def places(self, part, node=None, path=()):
        """Box paths at which the partition is placed. A rest's ports are read only where its
        instances are named by a pattern."""
        node = node or self.tree
        if node[1] == part or node[0] == "split" and part in node[1:]:
            yield path
        if node[0] != "rest":
            return
        for pattern, child in node[2]:
            if not contains(child, part):
                continue
            if re.escape(pattern) == pattern:
                names = [pattern]
            else:
                names = [name for name, found in self.children(node).items() if found is child]
            for name in names:
                yield from self.places(part, child, path + (name,))

    def stage(self, part):
        """Worst internal path and worst path through a port of the partition"""
        figures = self.figures(part)
        internal = figures.internal
        crossing = []
        for path in self.places(part):
            place = f" of {'/'.join(path)}" if path else ""
            for port in figures.ins:
                ahead = self.arrive(self.net(part, path, port))
                crossing.append(add(ahead, (0, (f"port {port}{place}",)),
                                    self.taken(figures, path, port)))
            for port in figures.outs:
                after = self.require(self.net(part, path, port))
                crossing.append(add(self.driven(figures, path, port),
                                    (0, (f"port {port}{place}",)), after))
        return (internal[0], (f"from {internal[1]} to {internal[2]}",)), worst(*crossing)


def limit():
    """The fitter's stage rule, the clock period it is synthesized at"""
    try:
        return float(os.environ["FIT_PERIOD"])
    except (KeyError, ValueError):
        raise Fail("FIT_PERIOD is not given as a number")


def report(work, step, part):
    """Lines of the stage report and whether the stage rule is met, or Fail"""
    if part not in PARTS:
        raise Fail(f"{part} is not a fitter partition")
    fitter = Fitter(work, step, part)
    rule = limit()
    internal, crossing = fitter.stage(part)
    figure = worst(internal, crossing)[0]
    lines = [f"{part} stage at {step}, WC: {figure:.0f} ps over every path,"
             f" {'under' if figure < rule else 'not under'} {rule:.0f} ps",
             f"{part} register to register: {internal[0]:.0f} ps, {', '.join(internal[1])}"]
    if crossing:
        steps = ", ".join(crossing[1])
        lines.append(f"{part} across its ports: {crossing[0]:.0f} ps, {steps}")
    if fitter.outside:
        lines.append(f"{part} stages that leave the fitter at {len(fitter.outside)} port bits of"
                     " tak_fit are timed against the port budgets only")
    return lines, figure < rule


if __name__ == "__main__":
    if len(sys.argv) != 4 or sys.argv[2] not in STEPS:
        sys.exit("usage: pnr_stage.py <work> floorplan|final <partition>")
    try:
        lines, met = report(Path(sys.argv[1]), sys.argv[2], sys.argv[3])
    except Fail as error:
        sys.exit(f"pnr stage: {error}")
    print("\n".join(lines))
    if not met:
        sys.exit(f"pnr stage: {sys.argv[3]} breaks the stage rule")
