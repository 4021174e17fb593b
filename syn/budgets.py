#!/usr/bin/env python3
"""Port budgets of the tile units from the timing of the synthesized tile."""

import argparse
import math
import re
import sys
from collections import defaultdict
from pathlib import Path

PERIOD = 2500.0
UNCERTAINTY = 50.0
WIRE = 100.0
TILE_DELAY = 750.0
SPREAD = 25.0

# Longest sum of the budgets across a crossing between units
# Each unit's own check subtracts the clock uncertainty, so the sender's settle time holds it, and
# the receiver's check takes it again at the capturing flop. A path pays it once, so the two
# budgets overlap by it.
CROSSING = PERIOD + UNCERTAINTY

# Output loads in fF: the wire allowance for every load pin that an output drives in the tile
# (about 6 um of signal wire at the platform's 0.17 fF/um), and the least load of any output, which
# is the default row of loads.tsv
WIRE_LOAD = 1.0
LOAD_FLOOR = 6.0
LOAD_DEFAULT_REASON = "least load of any output, about four gate inputs with their wire"

# Earliest settle time of an output that only the unit's own registers drive
# It holds the 50 ps uncertainty, a slow-corner clock-to-output of about 100 ps and 50 ps to drive
# the pin. Where a path is too long for the period, sharing its slack would leave such an output
# less than its flop can give, so the receiving side takes the rest. budgets.tcl sorts the outputs
# that settle before 500 ps by their launch.
REGISTER_SETTLE = 200.0

# Vertical and Local input ports of the router (bn_pkg PORT_UP, PORT_DOWN, PORT_LOCAL)
PORT_LOCAL = 0
VERTICAL_PORTS = (5, 6)

# Layout tops with flat ports, and how an interface member is renamed on them
FLAT_NAMES = {
    "bn_ni_init": (("axi.", "s_"),),
    "bn_ni_tgt": (("axi.", "m_"),),
    "bn_csr": (("apb.", ""),),
}

# Tops timed whole, which keep their own budgets at every port, and their static straps
TOPS = ("bn_tile", "bn_tier", "bn_noc")
STRAPS = {
    "bn_tile": ("node_i", "up_absent_i", "down_absent_i"),
    "bn_tier": ("tier_id",),
}
STATIC_REASON = "static strap, set only while por_n is asserted, so a false path"

# Unit pins with no timed path in the tile, and the reason each is a false path
UNTIMED = {
    "static": "fed only by static straps, set only while por_n is asserted, so a false path",
    "constant": "tied to a constant in the tile, so a false path",
}

# Ports that face another tile or tier, as the settle time after the clock of an output and the
# input delay of an input
# An output here is driven from a flop in a unit, and LINK_SETTLE holds that flop's REGISTER_SETTLE,
# the wire allowance to the tile edge and 100 ps for an isolation clamp and the gate before it. The
# forward half of the bond is slower, because the far read pointer selects its crossing FIFO entry
# in the same cycle.
LINK_SETTLE = REGISTER_SETTLE + WIRE + 100.0
LINK_INPUT = LINK_SETTLE + WIRE
BOND_SETTLE = 950.0
BOND_INPUT = BOND_SETTLE + WIRE
HORIZONTAL = [(f"{near}_{half}_o", f"{far}_{half}_i") for near, far in
              (("east", "west"), ("west", "east"), ("north", "south"), ("south", "north"))
              for half in ("fwd", "bwd")]
LINKS = {
    "bn_tile": HORIZONTAL + [("up_fwd_o", "down_fwd_i"), ("down_fwd_o", "up_fwd_i"),
                             ("up_bwd_o", "down_bwd_i"), ("down_bwd_o", "up_bwd_i")],
    "bn_tier": [("bond_up_fwd_o", "bond_down_fwd_i"), ("bond_down_fwd_o", "bond_up_fwd_i"),
                ("bond_up_bwd_o", "bond_down_bwd_i"), ("bond_down_bwd_o", "bond_up_bwd_i"),
                ("bond_up_tier_o", "bond_down_tier_i"), ("bond_down_tier_o", "bond_up_tier_i")],
}
# The far read pointer input and the entry output that it selects, per top
READS = {
    "bn_tile": (("up_bwd_i", "up_fwd_o"), ("down_bwd_i", "down_fwd_o")),
    "bn_tier": (("bond_up_bwd_i", "bond_up_fwd_o"), ("bond_down_bwd_i", "bond_down_fwd_o")),
}


def link_budget(port):
    """Maximum delay of a port that faces another tile or tier."""
    bond_forward = "_fwd_" in port and ("up_" in port or "down_" in port)
    if port.endswith("_o"):
        return PERIOD - (BOND_SETTLE if bond_forward else LINK_SETTLE)
    return BOND_INPUT if bond_forward else LINK_INPUT


def check_links(rows):
    """Check that the budgets of every link between tiles or tiers fit in the period."""
    delay, failures, checked = {}, [], 0
    for row in rows:
        if row[1] != "*":
            delay[(row[0], row[1])] = row[3]

    # Read a port's maximum delay, failing the link where it has no usable one
    def budget(top, port):
        value = delay.get((top, port))
        try:
            number = float(value)
        except (TypeError, ValueError):
            failures.append(f"{top} {port} has no maximum delay in the table ({value})")
            return None
        if not 0 <= number <= PERIOD:
            failures.append(f"{top} {port} has a maximum delay of {number:.0f} ps, outside the period")
            return None
        return number

    for top, pairs in LINKS.items():
        for sender, receiver in pairs:
            checked += 1
            out_delay, in_delay = budget(top, sender), budget(top, receiver)
            if out_delay is None or in_delay is None:
                continue
            total = (PERIOD - out_delay) + WIRE + PERIOD - in_delay
            if total > PERIOD:
                failures.append(f"{top} {sender} to {receiver}, {total:.0f} ps")
        for pointer, entry in READS[top]:
            checked += 1
            far_pointer = next(sender for sender, receiver in pairs if receiver == pointer)
            far_entry = next(receiver for sender, receiver in pairs if sender == entry)
            values = [budget(top, port) for port in (pointer, entry, far_pointer, far_entry)]
            if None in values:
                continue
            pointer_delay, entry_delay, far_pointer_delay, far_entry_delay = values
            select = PERIOD - pointer_delay - entry_delay
            total = (PERIOD - far_pointer_delay) + WIRE + select + WIRE + PERIOD - far_entry_delay
            if select <= 0 or total > PERIOD:
                failures.append(f"{top} read of {entry} by {far_pointer}, {select:.0f} ps to select, "
                                f"{total:.0f} ps round trip")
    return checked, failures


def top_rows(fastest):
    """Rows of the tops timed whole, with the minimum delays from the fastest register."""
    rows = []

    # Whole tops keep their own budgets at every port, and their straps are false paths
    # Ports that face another tile or tier get the link split, and their inputs keep the fastest
    # register's clock-to-output as the minimum, since flops of the same cells drive them
    for top in TOPS:
        for strap in STRAPS.get(top, ()):
            rows.append((top, strap, "input", "static", "static", STATIC_REASON))
        for sender, receiver in LINKS.get(top, ()):
            rows.append((top, sender, "output", f"{link_budget(sender):.0f}", f"{UNCERTAINTY - fastest:.0f}",
                         f"settles {PERIOD - link_budget(sender):.0f} ps after the clock for {receiver} "
                         f"of the next {top.removeprefix('bn_')}, minimum from the fastest register "
                         f"clock-to-output"))
            rows.append((top, receiver, "input", f"{link_budget(receiver):.0f}", f"{fastest:.0f}",
                         f"from {sender} of the next {top.removeprefix('bn_')} after the wire allowance, "
                         f"minimum from the fastest register clock-to-output"))
        rows.append((top, "*", "input", f"{TILE_DELAY:.0f}", f"{fastest:.0f}",
                     f"{top}'s own port budget, minimum from the fastest register clock-to-output"))
        rows.append((top, "*", "output", f"{TILE_DELAY:.0f}", f"{UNCERTAINTY - fastest:.0f}",
                     f"{top}'s own port budget, minimum from the fastest register clock-to-output"))
    return rows


def write_loads(path, rows, title):
    """Write a load table that bn_tile.sdc reads."""
    with open(path, "w") as table:
        table.write(f"# {title}\n")
        table.write("# unit\tport\tload\treason\n")
        table.write(f"*\t*\t{LOAD_FLOOR:.0f}\t{LOAD_DEFAULT_REASON}\n")
        for row in rows:
            table.write("\t".join(row) + "\n")


def write_table(path, rows):
    """Write a budget table that bn_tile.sdc reads."""
    with open(path, "w") as table:
        table.write("# Port budgets of the tile units in ps, written by syn/budgets.py during make synth\n")
        table.write("# unit\tport\tdirection\tmax\tmin\treason\n")
        for row in rows:
            table.write("\t".join(row) + "\n")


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


def read_pins(path, kept_module):
    """Read the top name, unit, pin, load and hold lines that budgets.tcl writes."""
    top, pins, holds, vias, exits, loads = "", [], [], [], [], []
    for line in Path(path).read_text().splitlines():
        field = line.split()
        if field[:1] == ["top"] and len(field) == 2:
            top = field[1]
        elif field[:1] == ["unit"] and len(field) == 3:
            kept_module[field[1]] = field[2]
        elif field[:1] == ["pin"] and len(field) == 12:
            pins.append(field[1:])
        elif field[:1] == ["hold"] and len(field) == 6:
            holds.append(field[1:])
        elif field[:1] == ["via"] and len(field) == 4:
            vias.append(field[1:])
        elif field[:1] == ["exit"] and len(field) == 5:
            exits.append(field[1:])
        elif field[:1] == ["load"] and len(field) == 6:
            loads.append(field[1:])
        else:
            sys.exit(f"ERROR: unparsed line in {path}: {line}")
    if not top:
        sys.exit(f"ERROR: no top named in {path}")
    return top, pins, holds, vias, exits, loads


def instance_of(pin):
    """Unit instance of a unit pin name."""
    return pin.rsplit("/", 1)[0]


def check_ports(rtlil, tops, root):
    """Check that every port of the unit modules in a front-end RTLIL file is a port of its layout top."""
    module, path, missing, found = None, None, [], 0
    for line in Path(rtlil).read_text().splitlines():
        if line.startswith("module ") or line == "end":
            match = re.match(r"^module \\(bn_[a-z_]+)\$(\S+)$", line)
            module, path = (match.group(1), match.group(2)) if match else (None, None)
            module = module if module and unit_of(path, module) in tops else None
            continue
        match = re.match(r"^  wire .*\b(?:input|output) \d+ \\(\S+)$", line)
        if module and match and match.group(1) != "clk":
            unit = unit_of(path, module)
            port = layout_name(module, match.group(1))
            found += 1
            if port not in layout_ports(root, tops[unit]):
                missing.append(f"{unit} pin {port} ({path}) is not a port of {tops[unit]}")
    if not found:
        sys.exit(f"ERROR: no unit module ports in {rtlil}")
    for line in missing:
        print(f"budgets {line}")
    if missing:
        sys.exit(f"ERROR: {len(missing)} unit pins have no port on their layout top")
    print(f"budgets {found} unit module ports in {rtlil} found on their layout tops")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output", nargs="?", help="budget table to write")
    parser.add_argument("timing", nargs="*", help="setup and hold files of budgets.tcl, in pairs per top")
    parser.add_argument("--report", help="per-group detail to write")
    parser.add_argument("--kept", help="folder for the tables with the port names of the kept unit modules")
    parser.add_argument("--loads", help="output load table to write")
    parser.add_argument("--tops", help="write only the rows of the tops timed whole, and check their links")
    parser.add_argument("--ports", help="check the unit module ports of a front-end RTLIL file against the layout tops")
    args = parser.parse_args()
    root = Path(__file__).resolve().parent.parent

    # Layout tops from units.txt
    tops = {}
    for line in (root / "syn" / "units.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            unit, top = line.split()[:2]
            tops[unit] = top

    # Check the unit ports ahead of synthesis
    if args.ports:
        check_ports(args.ports, tops, root)
        return

    # Write the rows of the tops alone for the timing before the budgets
    # Only their maximum delays are read there, so the minimum delays are left at 0.
    if args.tops:
        rows = top_rows(0.0)
        links_checked, link_failures = check_links(rows)
        write_table(args.tops, rows)
        print(f"budgets {links_checked} links between tiles and tiers checked, {len(link_failures)} over the period")
        for failure in link_failures:
            print(f"budgets over the period: {failure}")
        if link_failures or not links_checked:
            sys.exit(f"ERROR: {len(link_failures)} links between tiles and tiers sum past the period")
        return

    if not args.output or not args.loads or not args.timing or len(args.timing) % 2:
        sys.exit("ERROR: give the budget and load tables to write and a setup and a hold file for each top")

    bits = defaultdict(list)
    clock_to_output = defaultdict(list)
    kept_names = {}
    kept_modules = set()
    kept_module = {}
    nets = []
    pin_key = {}
    floored = set()
    bit_loads = {}
    for setup_file, hold_file in zip(args.timing[0::2], args.timing[1::2]):
        top, pins, _, vias, exits, loads = read_pins(setup_file, kept_module)
        hold_top, _, holds, _, _, _ = read_pins(hold_file, kept_module)
        if not pins or not holds or hold_top != top:
            sys.exit(f"ERROR: no pin timing of {top} in {setup_file} and {hold_file}")
        modules = {pin[0]: pin[1] for pin in pins}
        instances = sorted(modules)
        nets.append((top, pins, vias, exits))

        # Collect the time of every pin bit with its charged arrival and required time
        for path, module, name, direction, arrival, required, source, near, far, time, launch in pins:
            unit = unit_of(path, module)
            if unit not in tops:
                sys.exit(f"ERROR: {path} ({module}) is not a unit in units.txt")
            index = re.search(r"\[(\d+)\\?\]$", name)
            key = (unit, layout_name(module, name), direction, int(index.group(1)) if index else None)
            pin_key[f"{path}/{name}"] = key
            kept_names[(unit, key[1])] = re.sub(r"\[\d+\]$", "", name.replace("\\", ""))
            if top == "bn_tile":
                kept_modules.add((kept_module[path], unit))
            if source in ("static", "constant"):
                bits[key].append(source)
                continue
            if time == "-":
                bits[key].append(None)
                continue
            other = owner(near if direction == "input" else far, instances, top)
            other = unit_of(other, modules[other]) if other in modules else other
            value = float(time)
            if direction == "output" and value < REGISTER_SETTLE:
                if launch not in ("register", "logic"):
                    sys.exit(f"ERROR: {path}/{name} settles at {value} ps with no launch in {setup_file}")
                if launch == "register":
                    floored.add(f"{path}/{name}")
                    value = REGISTER_SETTLE
            bits[key].append((other, value, f"{path}/{name}", float(arrival), float(required)))

        # Keep the largest load of every output bit over the instances of its unit
        for path, module, name, count, capacitance in loads:
            index = re.search(r"\[(\d+)\\?\]$", name)
            key = (unit_of(path, module), layout_name(module, name), "output", int(index.group(1)) if index else None)
            load = float(capacitance) + WIRE_LOAD * int(count)
            if key not in bit_loads or load > bit_loads[key][0]:
                bit_loads[key] = (load, int(count), float(capacitance), f"{path}/{name}")

        # Register clock-to-output at the fast corner, per port over every instance
        for path, module, name, value, source in holds:
            if source == "register" and value != "-":
                clock_to_output[(unit_of(path, module), layout_name(module, name))].append(float(value))

    registers = [value for values in clock_to_output.values() for value in values]
    if not registers:
        sys.exit("ERROR: no register starts a hold path through any unit port")
    fastest = min(registers)

    # Group the bits of each port by what drives or takes them on the far side
    # Bits with no timed path join the port's largest group, and static bits and bits tied to a
    # constant in every instance form their own.
    ports = defaultdict(lambda: defaultdict(list))
    for (unit, port, direction, index), records in bits.items():
        for marker in UNTIMED:
            if records and all(record == marker for record in records):
                ports[(unit, port, direction)][(marker,)].append((index, []))
                break
        else:
            timed = [record for record in records if record and record not in UNTIMED]
            ports[(unit, port, direction)][tuple(sorted({record[0] for record in timed}))].append((index, timed))
    groups = []
    for (unit, port, direction), by_source in sorted(ports.items()):
        untimed = by_source.pop((), [])
        timed_sources = [sources for sources in by_source if sources[0] not in UNTIMED]
        if timed_sources:
            largest = max(timed_sources, key=lambda sources: len(by_source[sources]))
            by_source[largest].extend(untimed)
        elif ("static",) in by_source:
            by_source[("static",)].extend(untimed)
        elif untimed:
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
                groups.append((unit, port, name, direction, sources, records, [index for index, _ in run]))

    # Give every pin the value of its group, rounded toward the tighter side so the rounded table
    # still fits every crossing, and find what each group leaves its unit
    # An input leaves the rest of its worst path the charged required time less its input delay,
    # and an output leaves the path before it its settle time less the charged arrival. Where
    # that is negative, the unit gets less than its synthesized delay on that path.
    group_value = {}
    margins = {}
    too_long = {}
    for number, (unit, port, name, direction, sources, records, indices) in enumerate(groups):
        if not records:
            continue
        if direction == "input":
            value = math.ceil(max(record[1] for record in records))
            margins[number] = min(record[4] - value for record in records)
        else:
            value = math.floor(min(record[1] for record in records))
            margins[number] = min(value - record[3] for record in records)
        too_long[number] = max(record[3] - record[4] for record in records)
        for record in records:
            group_value[record[2]] = value

    # Find the maximum delay of every group and the group of every pin bit
    delays, group_of = {}, {}
    for number, (unit, port, name, direction, sources, records, indices) in enumerate(groups):
        for index in indices:
            group_of[(unit, port, direction, index)] = number
        if sources and sources[0] in UNTIMED:
            continue
        if records:
            value = group_value[records[0][2]]
            delays[number] = value if direction == "input" else PERIOD - value
        else:
            delays[number] = TILE_DELAY

    # Collect the crossings between units, straight over a net or through the logic between them
    # (isolation clamps and strap masks), as the exit pin, the entry pin and the logic delay
    # Collect the unit outputs that reach an output port of the top, as the exit pin, the port, its
    # settle time and the logic delay (none when wired straight)
    crossings, port_exits = [], []
    for top, pins, vias, exits in nets:
        drivers = defaultdict(list)
        instances = {pin[0] for pin in pins}
        outer = {instance for instance in instances
                 if not any(instance.startswith(other + "/") for other in instances)}
        for path, module, name, direction, *_, near, far, time, launch in pins:
            if direction == "output" and path in outer:
                drivers[near].append(f"{path}/{name}")
        for path, module, name, direction, *_, near, far, time, launch in pins:
            if direction == "input" and path in outer:
                crossings += [(exit_pin, f"{path}/{name}", None) for exit_pin in drivers[near]
                              if instance_of(exit_pin) != path]
        for start, entry, delay in vias:
            if instance_of(entry) in outer:
                crossings += [(exit_pin, entry, float(delay)) for exit_pin in drivers[start]]
        for start, port, kind, delay in exits:
            base = re.sub(r"\[\d+\]$", "", port)
            senders = dict(LINKS.get(top, ()))
            settle = PERIOD - (link_budget(base) if base in senders else TILE_DELAY)
            logic = None if kind == "straight" else float(delay)
            port_exits += [(exit_pin, f"{top} {port}", settle, logic) for exit_pin in drivers[start]]
        if not exits:
            sys.exit(f"ERROR: no unit output of {top} reaches a port of the top")

    # Let the receiver take the rest where an output held at REGISTER_SETTLE no longer fits a
    # straight crossing, since sharing the slack would have made room for the sender alone
    held = {group_of[pin_key[pin]] for pin in floored}
    yielded = defaultdict(int)
    for exit_pin, entry, logic in crossings:
        sender, receiver = group_of[pin_key[exit_pin]], group_of[pin_key[entry]]
        if logic is not None or sender not in held or exit_pin not in group_value or entry not in group_value:
            continue
        excess = (PERIOD - delays[sender]) + WIRE + (PERIOD - delays[receiver]) - CROSSING
        if excess > 0:
            yielded[receiver] = max(yielded[receiver], math.ceil(excess))
    for number, value in yielded.items():
        delays[number] += value

    # Fit every crossing through logic: where the sender's settle time, the logic, two wire
    # allowances and the receiver's time sum past CROSSING, both units give up the excess in
    # proportion to their time, as the slack is shared along a path
    # Sharing along the path shrinks the logic and the allowances with the units on a path that is
    # too long for the period, and these cannot shrink. An output held at REGISTER_SETTLE gives up
    # nothing, and its receiver takes the whole excess.
    tightened, fitted = defaultdict(int), []
    for exit_pin, entry, logic in crossings:
        sender, receiver = group_of[pin_key[exit_pin]], group_of[pin_key[entry]]
        if logic is None or exit_pin not in group_value or entry not in group_value:
            continue
        settle, receive = PERIOD - delays[sender], PERIOD - delays[receiver]
        excess = settle + 2 * WIRE + logic + receive - CROSSING
        if excess > 0 and settle > 0 and receive > 0:
            fitted.append((exit_pin, entry, excess))
            share = 0.0 if sender in held else settle / (settle + receive)
            if share > 0:
                tightened[sender] = max(tightened[sender], math.ceil(excess * share))
            tightened[receiver] = max(tightened[receiver], math.ceil(excess * (1 - share)))
    for number, value in tightened.items():
        delays[number] += value

    # Check every crossing: the sender's out budget (its settle time after the clock), the wire
    # allowance, any logic with its second allowance and the receiver's in budget (the period less
    # its input delay) must fit in CROSSING
    # A pin with no timed path in the tile (driven by a constant, or left unread) is not a crossing.
    checked, untimed, over_period = defaultdict(int), 0, []
    for exit_pin, entry, logic in crossings:
        sender, receiver = group_of[pin_key[exit_pin]], group_of[pin_key[entry]]
        if exit_pin not in group_value or entry not in group_value:
            untimed += 1
            continue
        kind = "straight" if logic is None else "through logic"
        checked[kind] += 1
        settle, receive = PERIOD - delays[sender], PERIOD - delays[receiver]
        total = settle + WIRE + (0.0 if logic is None else logic + WIRE) + receive
        if total > CROSSING or settle < 0 or receive < 0:
            over_period.append(f"{exit_pin} to {entry} {kind}, {total:.1f} ps")

    # Check every unit output that reaches an output port of the top: its settle time, and through
    # logic the wire allowance and the logic, must fit in the port's settle time
    # The port's budget is fixed, so an output that does not fit lies on a path too long for the
    # period. It is listed like the groups under their synthesized delay, and it does not stop the
    # run.
    past_port = []
    for exit_pin, port, port_settle, logic in port_exits:
        if exit_pin not in group_value:
            untimed += 1
            continue
        kind = "straight to a port" if logic is None else "through logic to a port"
        checked[kind] += 1
        settle = PERIOD - delays[group_of[pin_key[exit_pin]]]
        total = settle + (0.0 if logic is None else WIRE + logic)
        if total > port_settle:
            past_port.append((total - port_settle, f"{exit_pin} to {port} {kind}, settles at {total:.1f} ps "
                              f"against the port's {port_settle:.0f} ps"))
    past_port.sort(reverse=True)

    rows, detail, over = [], [], 0
    for number, (unit, port, name, direction, sources, records, indices) in enumerate(groups):
        width = len(indices)
        if port not in layout_ports(root, tops[unit]):
            sys.exit(f"ERROR: {unit} pin {port} is not a port of {tops[unit]}")
        if sources and sources[0] in UNTIMED:
            rows.append((unit, name, direction, "static", "static", UNTIMED[sources[0]]))
            detail.append(f"{unit:16} {name:30} {direction:6} {width:5} static")
            continue
        cq = min(clock_to_output.get((unit, port), [fastest]))
        margin = margins.get(number)
        if margin is not None:
            margin -= tightened.get(number, 0) + yielded.get(number, 0)
        side = "from" if direction == "input" else "to"
        delay_max = delays[number]
        if records:
            names = ", ".join("the tiles" if source == "tile" else source for source in sources)
            if all(source.endswith(" port") or source == "tile" for source in sources):
                reason = f"{side} {names} at the top's own budget"
            else:
                reason = f"worst paths {side} {names}, slack shared by delay"
            if number in held:
                reason += f", held at {REGISTER_SETTLE:.0f} ps after the clock because only registers drive it"
            if yielded.get(number):
                reason += f", {yielded[number]} ps less to fit an output held at {REGISTER_SETTLE:.0f} ps"
            if tightened.get(number):
                reason += f", {tightened[number]} ps less to fit a crossing through logic"
            if margin is not None and margin < 0:
                over += 1
                reason += f", {-margin:.0f} ps under the synthesized delay"
                if too_long[number] > 0:
                    reason += f" on a path {too_long[number]:.0f} ps too long for the period"
        else:
            reason = "no timed path in the tile or tier, so the top's port budget"
        # Check the clock-to-output, since an output's minimum of 0 ps is a fair result
        if round(cq) <= 0:
            sys.exit(f"ERROR: {unit} {name} has no clock-to-output for its minimum delay ({cq})")
        delay_min = cq if direction == "input" else UNCERTAINTY - cq
        reason += f", minimum from a {cq:.0f} ps clock-to-output"
        rows.append((unit, name, direction, f"{delay_max:.0f}", f"{delay_min:.0f}", reason))
        detail.append(f"{unit:16} {name:30} {direction:6} {width:5} max {delay_max:7.1f} "
                      f"min {delay_min:6.1f} margin {'-' if margin is None else f'{margin:.1f}':>8} "
                      f"{' '.join(sources) or '-'}")

    # Load every output group with the largest tile load of its bits, and at least LOAD_FLOOR
    load_rows = []
    for unit, port, name, direction, sources, records, indices in groups:
        if direction != "output":
            continue
        found = [bit_loads[(unit, port, direction, index)] for index in indices
                 if (unit, port, direction, index) in bit_loads]
        if not found:
            sys.exit(f"ERROR: no tile load measured for {unit} {name}")
        load, count, capacitance, pin = max(found)
        value = max(LOAD_FLOOR, math.ceil(load * 10) / 10)
        reason = (f"{count} load{'' if count == 1 else 's'} in the tile, {capacitance:.1f} fF of pins and "
                  f"{WIRE_LOAD * count:.0f} fF of wire ({pin})")
        if load < LOAD_FLOOR:
            reason += ", raised to the least load"
        load_rows.append((unit, name, f"{value:.1f}", reason))

    rows += top_rows(fastest)
    write_table(args.output, rows)
    write_loads(args.loads, load_rows, "Output loads of the tile units in fF, written by syn/budgets.py during "
                "make synth from the tile and tier netlists")
    # Write the table again with the port names of the kept modules, and the unit of each module
    if args.kept:
        kept = Path(args.kept)
        kept.mkdir(parents=True, exist_ok=True)
        with open(kept / "budgets.tsv", "w") as table:
            table.write("# Port budgets of the tile units with the port names of their kept modules\n")
            for row in rows:
                port = re.sub(r"\[[0-9:]+\]$", "", row[1])
                name = kept_names.get((row[0], port), port)
                table.write("\t".join((row[0], name + row[1][len(port):]) + row[2:]) + "\n")
        kept_loads = []
        for row in load_rows:
            port = re.sub(r"\[[0-9:]+\]$", "", row[1])
            name = kept_names.get((row[0], port), port)
            kept_loads.append((row[0], name + row[1][len(port):]) + row[2:])
        write_loads(kept / "loads.tsv", kept_loads,
                    "Output loads of the tile units with the port names of their kept modules")
        (kept / "units.txt").write_text("".join(f"{module} {unit}\n" for module, unit in sorted(kept_modules)))
    links_checked, link_failures = check_links(rows)
    for exit_pin, entry, excess in fitted:
        detail.append(f"fitted through logic: {exit_pin} to {entry}, {excess:.1f} ps over before")
    for failure in over_period:
        detail.append(f"over the period: {failure}")
    for _, line in past_port:
        detail.append(f"past the port: {line}")
    for failure in link_failures:
        detail.append(f"over the period: {failure}")
    if args.report:
        Path(args.report).write_text("\n".join(detail) + "\n")
    static = sum(1 for row in rows if row[3] == "static")
    print(f"budgets {len(rows)} port groups ({static} static), {over} under the synthesized delay, "
          f"table in {args.output}")
    heavy = sorted(load_rows, key=lambda row: -float(row[2]))
    print(f"budgets {len(load_rows)} output groups loaded, {sum(float(row[2]) > LOAD_FLOOR for row in load_rows)} "
          f"above {LOAD_FLOOR:.0f} fF, table in {args.loads}")
    for row in heavy[:5]:
        print(f"budgets load {row[0]} {row[1]} {row[2]} fF: {row[3]}")
    print(f"budgets {checked['straight']} crossings between units straight and {checked['through logic']} "
          f"through logic checked ({untimed} with an untimed pin), {len(fitted)} through logic fitted "
          f"by tightening {len(tightened)} groups, "
          f"{len(over_period)} over the period")
    print(f"budgets {len(held)} output groups held at {REGISTER_SETTLE:.0f} ps, {len(yielded)} receiving groups "
          f"gave up time for them")
    print(f"budgets {checked['straight to a port']} unit outputs straight and "
          f"{checked['through logic to a port']} through logic to an output port of the tile or tier checked, "
          f"{len(past_port)} past the port's settle time")
    for _, line in past_port[:10]:
        print(f"budgets past the port: {line}")
    print(f"budgets {links_checked} links between tiles and tiers checked, {len(link_failures)} over the period")
    for failure in over_period[:20]:
        print(f"budgets over the period: {failure}")
    for failure in link_failures:
        print(f"budgets over the period: {failure}")
    if not all(checked[kind] for kind in ("straight", "through logic", "straight to a port",
                                          "through logic to a port")) or not links_checked:
        sys.exit("ERROR: a kind of crossing was not found, so it was not checked")
    if over_period or link_failures:
        sys.exit(f"ERROR: {len(over_period) + len(link_failures)} crossings sum past the period")


if __name__ == "__main__":
    main()
