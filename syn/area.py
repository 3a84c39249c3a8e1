#!/usr/bin/env python3
"""Standard-cell area per unit, SRAM macros and setup slack after synthesis."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
DESIGN = "hampstead"
TOP = "hmp_top"
MACRO_PREFIX = "RM_IHPSG13_"
AREA_TARGET_MM2 = 4.5
MM2 = 1e-6

# budgets per unit in mm2, without synthesis buffers (design document, Area and timing)
BUDGET_MM2 = {
    "hmp_regs": 0.08,
    "hmp_carrier": 0.57,
    "hmp_interp": 0.23,
    "cfr stage 1": 0.525,
    "cfr stage 2": 0.525,
    "hmp_dpd_act": 1.47,
    "hmp_guard": 0.20,
    "hmp_obs": 0.08,
    "hmp_gram": 0.80,
    "hmp_solve": 0.18,
    "hmp_align": 0.12,
    "hmp_lutgen": 0.08,
}

# the adaptation units that share one budget line
SHARED_BUDGET = ("adaptation", ("hmp_gram", "hmp_align", "hmp_solve", "hmp_lutgen"), 1.18)

UNIT_INSTANCES = {
    "u_regs": "hmp_regs",
    "u_carrier": "hmp_carrier",
    "u_interp": "hmp_interp",
    "u_cfr1": "cfr stage 1",
    "u_cfr2": "cfr stage 2",
    "u_dpd_act": "hmp_dpd_act",
    "u_guard": "hmp_guard",
    "u_obs": "hmp_obs",
    "u_align": "hmp_align",
    "u_gram": "hmp_gram",
    "u_solve": "hmp_solve",
    "u_lutgen": "hmp_lutgen",
}
REQUIRED_UNITS = list(UNIT_INSTANCES.values())
REST = "rest"

# multiplier cost in 16 by 16 product equivalents
MULT_UNIT_BITS = 16 * 16

# the flow's own limit on an inferred memory, kept for anything that can be written
MEMORY_MAX_BITS = 4096

# modules whose adders make up the constant-coefficient filters
CONSTANT_FILTER_MODULES = ("hmp_csd_mult", "hmp_carrier_sum_tree", "hmp_chan_fir")

# cell classes of the area split, by library cell name
CELL_CLASSES = (
    ("flop", r"sg13g2_s?df"),
    ("latch", r"sg13g2_dl[hl]"),
    ("gate", r"sg13g2_s?lgcp"),
    ("mux", r"sg13g2_mux"),
    # floorplanning removes the delay cells along with the buffers
    ("buffer", r"sg13g2_(buf_|dlygate)"),
)
OTHER_CLASS = "logic"

WORST_PATHS = 10


class ReportError(Exception):
    pass


def instance_path(module):
    """Return the instance path that the slang front end puts in a module name."""
    if module == TOP:
        return [TOP]
    if "$" not in module:
        raise ReportError(f"module {module} carries no instance path")
    path = module.split("$", 1)[1]
    parts = path.split(".")
    if parts[0] != TOP:
        raise ReportError(f"module {module} is not under {TOP}")
    return parts


def unit_of(parts):
    if len(parts) < 2:
        return REST
    return UNIT_INSTANCES.get(parts[1], parts[1])


def stage_part(parts):
    """Name the peak or pulse-generator half of a CFR stage, if the path is in one."""
    if len(parts) >= 3 and parts[1] in ("u_cfr1", "u_cfr2"):
        return {"u_peak": "hmp_cfr_peak", "u_cpg": "hmp_cfr_cpg"}.get(parts[2])
    return None


def parse_stat(path):
    """Read the flow's stat report into per-module cells and submodule counts."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    text = path.read_text()
    modules = {}
    chip_area = {}
    sections = re.split(r"^=== (.+) ===$", text, flags=re.M)
    for index in range(1, len(sections) - 1, 2):
        name = sections[index].strip()
        body = sections[index + 1]
        if name == "design hierarchy":
            match = re.search(r"Chip area for top module '\\?(.+)': ([0-9.]+)", body)
            if not match:
                raise ReportError("no top-module chip area in the design hierarchy section")
            top_area = float(match.group(2))
            continue
        cells = {}
        submodules = {}
        block = None
        for line in body.splitlines():
            fields = line.split()
            if not fields or fields[0].startswith("+") or fields[0] == "|":
                continue
            if fields[0] in ("Chip", "of"):
                block = None
                continue
            if len(fields) == 3 and fields[2] == "cells":
                block = "cells"
            elif len(fields) == 3 and fields[1:] == ["-", "submodules"]:
                block = "submodules"
            elif block == "submodules" and len(fields) == 3 and fields[1] == "-":
                submodules[fields[2]] = int(fields[0])
            elif len(fields) >= 3 and fields[1] == "-":
                block = None
            elif block == "cells" and len(fields) == 3:
                cells[fields[2]] = (int(fields[0]), float(fields[1]))
            else:
                raise ReportError(f"unparsed line in {name}: {line.strip()}")
        match = re.search(r"Chip area for module '\\?.+': ([0-9.]+)", body)
        if not match:
            raise ReportError(f"no chip area for module {name}")
        chip_area[name.lstrip("\\")] = float(match.group(1))
        modules[name.lstrip("\\")] = (cells, submodules)
    if TOP not in modules:
        raise ReportError(f"no section for {TOP} in {path}")
    if "top_area" not in locals():
        raise ReportError(f"no design hierarchy section in {path}")
    return modules, chip_area, top_area


def cell_areas(text):
    """Unit area of every library cell and SRAM macro, from the Liberty attributes in the elaborated design."""
    areas = {}
    pattern = r'attribute \\area "([0-9.]+)"\n(?:attribute .*\n)*module \\((?:' + MACRO_PREFIX + r"|sg13g2_)\S+)"
    for match in re.finditer(pattern, text):
        areas[match.group(2)] = float(match.group(1))
    if not any(name.startswith(MACRO_PREFIX) for name in areas):
        raise ReportError("no SRAM macro area in the elaborated design")
    return areas


def instance_counts(modules):
    counts = {TOP: 1}
    order = [TOP]
    for name in order:
        for child, count in modules[name][1].items():
            if child not in modules:
                raise ReportError(f"submodule {child} of {name} has no section")
            if child not in counts:
                order.append(child)
                counts[child] = 0
            counts[child] += counts[name] * count
    return counts


def parse_wires(body):
    widths = {}
    for match in re.finditer(r"^\s*wire (?:width (\d+) )?(?:(?:input|output|inout|offset|signed|upto) (?:\d+ )?)*(\S+)$", body, flags=re.M):
        widths[match.group(2)] = int(match.group(1) or 1)
    return widths


def signal_bits(spec, widths):
    """Expand an RTLIL signal spec into a list of bits, most significant first."""
    tokens = re.findall(r"-?\d+'[01xzm-]+|-?\d+|\\\S+(?: \[\d+(?::\d+)?\])?|\$\S+(?: \[\d+(?::\d+)?\])?", spec)
    bits = []
    for token in tokens:
        if "'" in token:
            bits.extend(("const", value) for value in token.split("'", 1)[1])
            continue
        if re.fullmatch(r"-?\d+", token):
            value = int(token) & 0xFFFFFFFF
            bits.extend(("const", str((value >> bit) & 1)) for bit in range(31, -1, -1))
            continue
        match = re.match(r"(\S+)(?: \[(\d+)(?::(\d+))?\])?$", token)
        name, high, low = match.group(1), match.group(2), match.group(3)
        if high is None:
            if name not in widths:
                raise ReportError(f"unknown wire {name} in a multiplier operand")
            high, low = widths[name] - 1, 0
        elif low is None:
            low = high
        bits.extend((name, bit) for bit in range(int(high), int(low) - 1, -1))
    return bits


def significant_width(bits, signed):
    """Width left once sign copies or leading zeros are removed."""
    width = len(bits)
    while width > 1 and (
        (signed and bits[len(bits) - width + 1] == bits[len(bits) - width])
        or (not signed and bits[len(bits) - width] == ("const", "0"))
    ):
        width -= 1
    return width


def count_multipliers(text):
    """Count $mul cells with two signal operands, per unit, from the elaborated design."""
    result = {}
    for match in re.finditer(r"^module \\?(\S+)$(.*?)^end$", text, flags=re.M | re.S):
        module, body = match.group(1), match.group(2)
        if "$mul" not in body:
            continue
        widths = parse_wires(body)
        for cell in re.finditer(r"^\s*cell \$mul \S+$(.*?)^\s*end$", body, flags=re.M | re.S):
            params = dict(re.findall(r"parameter \\(\w+) (\S+)", cell.group(1)))
            ports = dict(re.findall(r"connect \\([AB]) (.+)$", cell.group(1), flags=re.M))
            operand_widths = []
            constant = False
            for port in ("A", "B"):
                bits = signal_bits(ports[port], widths)
                if len(bits) != int(params[f"{port}_WIDTH"]):
                    raise ReportError(f"unparsed {port} operand of a multiplier in {module}")
                if all(bit[0] == "const" for bit in bits):
                    constant = True
                operand_widths.append(significant_width(bits, params[f"{port}_SIGNED"] == "1"))
            if constant:
                continue
            unit = unit_of(instance_path(module))
            count, cost = result.get(unit, (0, 0.0))
            result[unit] = (count + 1, cost + operand_widths[0] * operand_widths[1] / MULT_UNIT_BITS)
    return result


def count_adders(text):
    """Sum the result widths of adders and subtractors per unit, and those of the constant filters."""
    result = {}
    for match in re.finditer(r"^module \\?(\S+)$(.*?)^end$", text, flags=re.M | re.S):
        module, body = match.group(1), match.group(2)
        if module.startswith("sg13g2_") or module.startswith(MACRO_PREFIX):
            continue
        constant = module.split("$", 1)[0] in CONSTANT_FILTER_MODULES
        for cell in re.finditer(r"^\s*cell \$(add|sub|neg) \S+$(.*?)^\s*end$", body, flags=re.M | re.S):
            width = re.search(r"parameter \\Y_WIDTH (\d+)", cell.group(2))
            if not width:
                raise ReportError(f"adder without a result width in {module}")
            unit = unit_of(instance_path(module))
            bits, constant_bits = result.get(unit, (0, 0))
            bits += int(width.group(1))
            if constant:
                constant_bits += int(width.group(1))
            result[unit] = (bits, constant_bits)
    if not result:
        raise ReportError("no adder in the elaborated design")
    return result


def parameter(value):
    return int(value, 2) if isinstance(value, str) else int(value)


def check_memories(path):
    """Return the inferred ROMs, and fail on a writable memory over the flow's limit."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    roms = []
    for module, body in json.loads(path.read_text())["modules"].items():
        for cell in body.get("cells", {}).values():
            if not cell["type"].startswith("$mem"):
                continue
            size = parameter(cell["parameters"]["SIZE"])
            width = parameter(cell["parameters"]["WIDTH"])
            if parameter(cell["parameters"]["WR_PORTS"]) != 0:
                if size * width > MEMORY_MAX_BITS:
                    raise ReportError(f"writable memory of {size} x {width} in {module} missed the RAM wrapper")
                continue
            roms.append((unit_of(instance_path(module)), size, width))
    return roms


def parse_timing(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    corner = period = None
    paths = []
    units = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "corner" and len(fields) == 2:
            corner = fields[1]
        elif fields[0] == "period" and len(fields) == 2:
            period = float(fields[1])
        elif fields[0] == "path" and len(fields) == 4:
            paths.append((float(fields[1]), fields[2], fields[3]))
        elif fields[0] == "unit" and len(fields) == 7:
            units.append((fields[1], float(fields[2]), int(fields[3]), float(fields[4]), fields[5], fields[6]))
        else:
            raise ReportError(f"unparsed line in {path}: {line}")
    if corner is None or period is None or not paths or not units:
        raise ReportError(f"incomplete timing summary in {path}")
    return corner, period, paths, units


def pin_unit(pin):
    parts = pin.split("/")
    if len(parts) < 2:
        return "port"
    return UNIT_INSTANCES.get(parts[0], parts[0])


def cell_class(cell):
    for name, pattern in CELL_CLASSES:
        if re.match(pattern, cell):
            return name
    return OTHER_CLASS


def print_timing(title, summary):
    corner, period, paths, unit_paths = summary
    paths.sort(key=lambda path: path[0])
    print(f"Setup at the {corner} corner, period {period:.2f} ns, {title}")
    print()
    print("ten worst endpoints")
    for slack, start, end in paths[:WORST_PATHS]:
        print(f"{slack:>8.3f}  {pin_unit(end):<14}{start} -> {end}")
    print()
    print("worst endpoint per unit, with failing endpoints and their total negative slack (ns)")
    for instance, slack, failing, negative, start, end in sorted(unit_paths, key=lambda entry: entry[1]):
        unit = UNIT_INSTANCES.get(instance, instance)
        print(f"{slack:>8.3f}  {unit:<14}{failing:>7}{negative:>11.1f}  {start} -> {end}")
    print()
    print(f"worst setup slack {paths[0][0]:.3f} ns")


def parse_placed_area(path):
    """Read the standard-cell area per unit instance that timing.tcl writes after resize."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    placed = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 4 or fields[0] != "unit":
            raise ReportError(f"unexpected line in {path}: {line}")
        instance = fields[1]
        unit = UNIT_INSTANCES.get(instance, REST)
        area, buffer_area = placed.get(unit, (0.0, 0.0))
        placed[unit] = (area + float(fields[2]), buffer_area + float(fields[3]))
    missing = [unit for unit in REQUIRED_UNITS if unit not in placed]
    if missing:
        raise ReportError(f"no placed cells for {', '.join(missing)}")
    return placed


def print_placed_area(placed, std_area, buffers):
    print("Standard-cell area per unit after placement and resize, beside make synth (mm2)")
    print()
    print(f"{'unit':<22}{'synth':>9}{'no buf':>9}{'placed':>9}{'buffers':>9}")
    units = list(REQUIRED_UNITS) + [REST]
    for unit in units:
        synth = std_area.get(unit, 0.0)
        area, buffer_area = placed.get(unit, (0.0, 0.0))
        print(f"{unit:<22}{synth * MM2:>9.3f}{(synth - buffers(unit)) * MM2:>9.3f}"
              f"{area * MM2:>9.3f}{buffer_area * MM2:>9.3f}")
    synth_total = sum(std_area.values())
    bare_total = synth_total - sum(buffers(unit) for unit in std_area)
    placed_total = sum(area for area, _ in placed.values())
    placed_buffers = sum(buffer_area for _, buffer_area in placed.values())
    print(f"{'total':<22}{synth_total * MM2:>9.3f}{bare_total * MM2:>9.3f}"
          f"{placed_total * MM2:>9.3f}{placed_buffers * MM2:>9.3f}")
    print()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work_home", type=Path, help="the flow's WORK_HOME")
    parser.add_argument("--placed", action="store_true",
                        help="report area and timing after placement and resize beside the synthesis area")
    args = parser.parse_args()

    reports = args.work_home / "reports" / PLATFORM / DESIGN / "base"
    results = args.work_home / "results" / PLATFORM / DESIGN / "base"

    modules, chip_area, top_area = parse_stat(reports / "synth_stat.txt")
    counts = instance_counts(modules)
    elaborated = results / "1_1_yosys_canonicalize.rtlil"
    if not elaborated.is_file():
        raise ReportError(f"missing {elaborated}")
    text = elaborated.read_text()
    unit_area = cell_areas(text)
    multipliers = count_multipliers(text)
    adders = count_adders(text)
    roms = check_memories(results / "mem.json")

    std_area = {}
    class_area = {}
    part_area = {}
    macros = {}
    for module, (cells, _) in modules.items():
        if module not in counts:
            raise ReportError(f"module {module} is not instantiated under {TOP}")
        parts = instance_path(module)
        unit = unit_of(parts)
        part = stage_part(parts)
        local_macro_area = 0.0
        for cell, (count, area) in cells.items():
            number = count * counts[module]
            if cell not in unit_area:
                raise ReportError(f"no area for cell {cell}")
            if cell.startswith(MACRO_PREFIX):
                total, total_area = macros.get(cell, (0, 0.0))
                macros[cell] = (total + number, total_area + number * unit_area[cell])
                local_macro_area += count * unit_area[cell]
            else:
                key = (unit, cell_class(cell))
                class_area[key] = class_area.get(key, 0.0) + number * unit_area[cell]
        local = (chip_area[module] - local_macro_area) * counts[module]
        std_area[unit] = std_area.get(unit, 0.0) + local
        if part:
            part_area[(unit, part)] = part_area.get((unit, part), 0.0) + local

    missing = [unit for unit in REQUIRED_UNITS if unit not in std_area]
    if missing:
        raise ReportError(f"no cells for {', '.join(missing)}: a unit was flattened or renamed")

    std_total = sum(std_area.values())
    macro_total = sum(area for _, area in macros.values())
    if abs(std_total + macro_total - top_area) > 1e-4 * top_area + 1.0:
        raise ReportError(
            f"unit areas add to {std_total + macro_total:.1f} um2, the report says {top_area:.1f} um2"
        )
    for unit, area in std_area.items():
        classes = sum(value for (owner, _), value in class_area.items() if owner == unit)
        if abs(classes - area) > 1e-4 * area + 1.0:
            raise ReportError(f"cell classes of {unit} add to {classes:.1f} um2, its area is {area:.1f} um2")

    def buffers(unit):
        return class_area.get((unit, "buffer"), 0.0)

    if args.placed:
        print_placed_area(parse_placed_area(reports / "placed_area.txt"), std_area, buffers)
        summary = parse_timing(reports / "placed_timing_paths.txt")
        print_timing("after global placement and resize, ideal clock", summary)
        return 0

    summary = parse_timing(reports / "synth_timing_paths.txt")
    units = list(REQUIRED_UNITS) + sorted(unit for unit in std_area if unit not in REQUIRED_UNITS and unit != REST)
    units.append(REST)
    shared_name, shared_units, shared_budget = SHARED_BUDGET

    print("Standard-cell area per unit (mm2)")
    print()
    print("The budget and the target apply to the area without the synthesis buffers, which the")
    print("flow's floorplan step removes before repair adds the buffers that placement needs.")
    print()
    print(f"{'unit':<22}{'with buf':>9}{'without':>9}{'budget':>8}")
    for unit in units:
        area = std_area.get(unit, 0.0) * MM2
        bare = area - buffers(unit) * MM2
        budget = BUDGET_MM2.get(unit)
        budget_text = f"{budget:.3f}" if budget is not None else "-"
        print(f"{unit:<22}{area:>9.3f}{bare:>9.3f}{budget_text:>8}")
        for (stage, part), value in sorted(part_area.items()):
            if stage == unit:
                print(f"  {part:<20}{value * MM2:>9.3f}")
    shared_area = sum(std_area.get(unit, 0.0) - buffers(unit) for unit in shared_units) * MM2
    print(f"{shared_name + ' (' + ', '.join(u[4:] for u in shared_units) + ')':<40}{shared_area:>8.3f}{shared_budget:>8.3f}")
    buffer_total = sum(buffers(unit) for unit in std_area)
    bare_total = (std_total - buffer_total) * MM2
    print(f"{'total':<22}{std_total * MM2:>9.3f}{bare_total:>9.3f}{AREA_TARGET_MM2:>8.3f}")
    verdict = "within" if bare_total <= AREA_TARGET_MM2 else "over"
    print(f"without synthesis buffers {bare_total:.3f} mm2 is {verdict} the target of {AREA_TARGET_MM2} mm2")
    print(f"with synthesis buffers {std_total * MM2:.3f} mm2")
    print()

    classes = [name for name, _ in CELL_CLASSES] + [OTHER_CLASS]
    print("Area split per unit (mm2 by cell class, then operator counts from elaboration)")
    print()
    print("Multipliers, adders and ROMs are mapped into logic and multiplexer cells, so they are")
    print("counted here: multipliers with two signal operands and their 16 by 16 equivalents,")
    print("adder result bits with the constant-filter share, and ROM bits.")
    print()
    header = "".join(f"{name:>8}" for name in classes)
    print(f"{'unit':<16}{header}{'mult':>6}{'16x16':>7}{'add bits':>9}{'filter':>8}{'rom bits':>10}")
    rom_bits = {}
    for unit, size, width in roms:
        rom_bits[unit] = rom_bits.get(unit, 0) + size * width
    for unit in units + ["total"]:
        owners = std_area if unit == "total" else [unit]
        values = "".join(
            f"{sum(class_area.get((owner, name), 0.0) for owner in owners) * MM2:>8.3f}" for name in classes
        )
        if unit == "total":
            count = sum(entry[0] for entry in multipliers.values())
            cost = sum(entry[1] for entry in multipliers.values())
            bits = sum(entry[0] for entry in adders.values())
            filter_bits = sum(entry[1] for entry in adders.values())
            rom = sum(rom_bits.values())
        else:
            count, cost = multipliers.get(unit, (0, 0.0))
            bits, filter_bits = adders.get(unit, (0, 0))
            rom = rom_bits.get(unit, 0)
        print(f"{unit:<16}{values}{count:>6}{cost:>7.1f}{bits:>9}{filter_bits:>8}{rom:>10}")
    print()

    print("SRAM macros")
    print()
    if not macros:
        raise ReportError("no SRAM macro in the netlist")
    for cell, (number, area) in sorted(macros.items()):
        print(f"{cell:<40}{number:>4}{area * MM2:>8.3f}")
    macro_count = sum(number for number, _ in macros.values())
    print(f"{'total':<40}{macro_count:>4}{macro_total * MM2:>8.3f}")
    print()

    large = [rom for rom in roms if rom[1] * rom[2] > MEMORY_MAX_BITS]
    if large:
        print(f"ROMs over {MEMORY_MAX_BITS} bits mapped to logic")
        print()
        for unit, size, width in sorted(large):
            print(f"{unit:<22}{size:>6} x {width}")
        print()

    print_timing("data pins only, before placement", summary)
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, ValueError) as error:
        print(f"area.py: {error}", file=sys.stderr)
        sys.exit(1)
