#!/usr/bin/env python3
"""Port budgets of the tile units from the timing of the synthesized tile."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

PERIOD = 2500.0
UNCERTAINTY = 50.0
WIRE = 100.0
TILE_DELAY = 750.0
SPREAD = 100.0

# Vertical and Local input ports of the router (bn_pkg PORT_UP, PORT_DOWN, PORT_LOCAL)
PORT_LOCAL = 0
VERTICAL_PORTS = (5, 6)

# Layout tops with flat ports, and how an interface member is renamed on them
FLAT_NAMES = {
    "bn_ni_init": (("axi.", "s_"),),
    "bn_ni_tgt": (("axi.", "m_"),),
    "bn_csr": (("apb.", ""),),
}

# Tops timed whole, which keep their own budgets at every port
TOPS = ("bn_tile", "bn_tier", "bn_noc")


def unit_of(path, module):
    """Map a kept instance to its entry in units.txt."""
    if module == "bn_inport":
        port = int(re.search(r"g_in\\?\[(\d+)\\?\]", path).group(1))
        if port == PORT_LOCAL:
            return "bn_inport_local"
        return "bn_inport_vert" if port in VERTICAL_PORTS else "bn_inport"
    return module


def layout_name(module, name):
    """Name of the port group on the unit's layout top for a tile instance pin."""
    name = re.sub(r"\[\d+\]$", "", name.replace("\\", ""))
    for old, new in FLAT_NAMES.get(module, ()):
        if name.startswith(old):
            name = new + name[len(old):]
    return name.replace(".", "_")


def layout_ports(root, top):
    """Port names of a layout top, read from its source."""
    sources = list((root / "syn" / "flat").glob(f"{top}.sv")) or list((root / "rtl").rglob(f"{top}.sv"))
    if not sources:
        sys.exit(f"ERROR: no source for layout top {top}")
    text = sources[0].read_text()
    header = text[text.index(f"module {top}"):]
    header = header[:header.index(");")]
    return set(re.findall(r"^\s*(?:input|output)\b[^,\n]*?\b([A-Za-z_][A-Za-z0-9_]*)\s*,?\s*$", header, re.M))


def owner(pin, instances, top):
    """Unit instance that holds a leaf pin, or the port, tile model or other logic around it."""
    if pin == "tile":
        return "tile"
    best = ""
    for path in instances:
        if pin.startswith(path + "/") and len(path) > len(best):
            best = path
    if best:
        return best
    name = top.removeprefix("bn_")
    return f"{name} port" if "/" not in pin else f"{name} logic"


def read_pins(path):
    """Read the top name, pin lines and hold lines that budgets.tcl writes."""
    top, pins, holds = "", [], []
    for line in Path(path).read_text().splitlines():
        field = line.split()
        if field[:1] == ["top"] and len(field) == 2:
            top = field[1]
        elif field[:1] == ["pin"] and len(field) == 10:
            pins.append(field[1:])
        elif field[:1] == ["hold"] and len(field) == 6:
            holds.append(field[1:])
        else:
            sys.exit(f"ERROR: unparsed line in {path}: {line}")
    if not top:
        sys.exit(f"ERROR: no top named in {path}")
    return top, pins, holds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output", help="budget table to write")
    parser.add_argument("timing", nargs="+", help="setup and hold files of budgets.tcl, in pairs per top")
    parser.add_argument("--report", help="per-group detail to write")
    args = parser.parse_args()
    root = Path(__file__).resolve().parent.parent
    if len(args.timing) % 2:
        sys.exit("ERROR: give a setup and a hold file for each top")

    # Layout tops from units.txt
    tops = {}
    for line in (root / "syn" / "units.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            unit, top = line.split()[:2]
            tops[unit] = top

    bits = defaultdict(list)
    clock_to_output = defaultdict(list)
    for setup_file, hold_file in zip(args.timing[0::2], args.timing[1::2]):
        top, pins, _ = read_pins(setup_file)
        hold_top, _, holds = read_pins(hold_file)
        if not pins or not holds or hold_top != top:
            sys.exit(f"ERROR: no pin timing of {top} in {setup_file} and {hold_file}")
        modules = {pin[0]: pin[1] for pin in pins}
        instances = sorted(modules)
        port = f"{top.removeprefix('bn_')} port"

        # Split each crossing at the middle of its spare time
        # A unit output must settle by (arrival + required + uncertainty - wire) / 2 and the
        # input on the far side may count on (arrival + required + uncertainty + wire) / 2, which
        # leaves the wire allowance and one clock uncertainty between them on every path.
        for path, module, name, direction, arrival, required, source, near, far in pins:
            unit = unit_of(path, module)
            if unit not in tops:
                sys.exit(f"ERROR: {path} ({module}) is not a unit in units.txt")
            index = re.search(r"\[(\d+)\\?\]$", name)
            key = (unit, layout_name(module, name), direction, int(index.group(1)) if index else None)
            if arrival == "-" or required == "-":
                bits[key].append(None)
                continue
            arrival, required = float(arrival), float(required)
            other = owner(near if direction == "input" else far, instances, top)
            if other == port:
                budget = TILE_DELAY if direction == "input" else PERIOD - TILE_DELAY
            elif other == "tile":
                # A boxed tile keeps its own budgets, so the wire allowance comes off this side
                budget = PERIOD - TILE_DELAY + WIRE if direction == "input" else TILE_DELAY - WIRE
            elif direction == "input":
                budget = (arrival + required + UNCERTAINTY + WIRE) / 2
            else:
                budget = (arrival + required + UNCERTAINTY - WIRE) / 2
            other = unit_of(other, modules[other]) if other in modules else other
            bits[key].append((other, budget, arrival, required))

        # Register clock-to-output at the fast corner, per port over every instance
        for path, module, name, value, source in holds:
            if source == "register" and value != "-":
                clock_to_output[(unit_of(path, module), layout_name(module, name))].append(float(value))

    registers = [value for values in clock_to_output.values() for value in values]
    if not registers:
        sys.exit("ERROR: no register starts a hold path through any unit port")
    fastest = min(registers)

    # Group the bits of each port by what drives or takes them on the far side
    # Bits with no timed path join the port's largest group.
    ports = defaultdict(lambda: defaultdict(list))
    for (unit, port, direction, index), records in bits.items():
        timed = [record for record in records if record]
        ports[(unit, port, direction)][tuple(sorted({record[0] for record in timed}))].append((index, timed))
    groups = []
    for (unit, port, direction), by_source in sorted(ports.items()):
        untimed = by_source.pop((), [])
        if by_source:
            largest = max(by_source, key=lambda sources: len(by_source[sources]))
            by_source[largest].extend(untimed)
        else:
            by_source[()] = untimed
        for sources, members in sorted(by_source.items()):
            # Split a port into runs of adjacent bits whose budgets lie within SPREAD of each other,
            # so that a slow field does not set the budget of a fast one in the same port
            runs, low, high, last = [], None, None, None
            for index, timed in sorted(members, key=lambda member: -1 if member[0] is None else member[0]):
                values = [record[1] for record in timed]
                value = (max(values) if direction == "input" else min(values)) if values else None
                gap = index is not None and last is not None and index != last + 1
                if runs and (gap or (value is not None and low is not None
                                     and max(high, value) - min(low, value) > SPREAD)):
                    runs.append([])
                    low = high = None
                last = index if index is not None else last
                if not runs:
                    runs.append([])
                runs[-1].append((index, timed))
                if value is not None:
                    low = value if low is None else min(low, value)
                    high = value if high is None else max(high, value)
            single = len(by_source) == 1 and len(runs) == 1
            for run in runs:
                indices = [index for index, _ in run if index is not None]
                if single or not indices:
                    name = port
                elif indices[0] == indices[-1]:
                    name = f"{port}[{indices[0]}]"
                elif indices == list(range(indices[0], indices[-1] + 1)):
                    name = f"{port}[{indices[-1]}:{indices[0]}]"
                else:
                    sys.exit(f"ERROR: {unit} {port} splits into bits that are not adjacent")
                records = [record for _, timed in run for record in timed]
                groups.append((unit, port, name, direction, sources, records, len(run)))

    rows, detail, over = [], [], 0
    for unit, port, name, direction, sources, records, width in groups:
        if port not in layout_ports(root, tops[unit]):
            sys.exit(f"ERROR: {unit} pin {port} is not a port of {tops[unit]}")
        cq = min(clock_to_output.get((unit, port), [fastest]))
        margin = None
        side = "from" if direction == "input" else "to"
        if records:
            # Take the earlier settle time for an output and the later arrival for an input, so
            # the sum over every crossing stays within the period
            if direction == "input":
                delay_max = max(record[1] for record in records)
                margin = min(record[3] - delay_max for record in records)
            else:
                time = min(record[1] for record in records)
                margin = min(time - UNCERTAINTY - record[2] for record in records)
                delay_max = PERIOD - time
            names = ", ".join("the tiles" if source == "tile" else source for source in sources)
            if all(source.endswith(" port") or source == "tile" for source in sources):
                reason = f"{side} {names}, which keep their own budget"
            else:
                reason = f"split of the paths {side} {names}"
            if margin < 0:
                over += 1
                reason += f", {-margin:.0f} ps under the synthesized delay"
        else:
            delay_max = TILE_DELAY
            reason = "no timed path in the tile or tier, so the top's port budget"
        delay_min = cq if direction == "input" else UNCERTAINTY - cq
        if round(delay_min) == 0:
            sys.exit(f"ERROR: {unit} {name} would get a zero minimum delay")
        reason += f", minimum from a {cq:.0f} ps clock-to-output"
        rows.append((unit, name, direction, f"{delay_max:.0f}", f"{delay_min:.0f}", reason))
        detail.append(f"{unit:16} {name:30} {direction:6} {width:5} max {delay_max:7.1f} "
                      f"min {delay_min:6.1f} margin {'-' if margin is None else f'{margin:.1f}':>8} "
                      f"{' '.join(sources) or '-'}")

    # Whole tops keep their own budgets at every port
    for top in TOPS:
        rows.append((top, "*", "input", f"{TILE_DELAY:.0f}", f"{fastest:.0f}",
                     f"{top}'s own port budget, minimum from the fastest register clock-to-output"))
        rows.append((top, "*", "output", f"{TILE_DELAY:.0f}", f"{UNCERTAINTY - fastest:.0f}",
                     f"{top}'s own port budget, minimum from the fastest register clock-to-output"))

    with open(args.output, "w") as table:
        table.write("# Port budgets of the tile units in ps, written by syn/budgets.py during make synth\n")
        table.write("# unit\tport\tdirection\tmax\tmin\treason\n")
        for row in rows:
            table.write("\t".join(row) + "\n")
    if args.report:
        Path(args.report).write_text("\n".join(detail) + "\n")
    print(f"budgets {len(rows)} port groups, {over} under the synthesized delay, table in {args.output}")


if __name__ == "__main__":
    main()
