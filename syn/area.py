#!/usr/bin/env python3
"""Standard-cell area by unit and class, SRAM macros and setup slack from the flow's reports."""

import argparse
import json
import re
import sys
from pathlib import Path

TOP = "hmp_top"
MM2 = 1e-6

UNITS = {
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
REST = "rest"
ORDER = list(UNITS.values()) + [REST]

# the floorplan step removes the delay cells along with the buffers
CLASSES = (
    ("flops", r"sg13g2_s?df"),
    ("latches", r"sg13g2_dl[hl]"),
    ("gates", r"sg13g2_s?lgcp"),
    ("muxes", r"sg13g2_mux"),
    ("buffers", r"sg13g2_(buf_|dlygate)"),
    ("logic", r"sg13g2_"),
)
MACRO = "RM_IHPSG13_"

# the flow's own limit on an inferred memory, raised for the ROMs in config.mk
MEMORY_MAX_BITS = 4096


class ReportError(Exception):
    pass


def unit_of(module):
    if module == TOP:
        return REST
    parts = module.split("$", 1)[-1].split(".")
    if parts[0] != TOP:
        raise ReportError(f"module {module} carries no instance path under {TOP}")
    return UNITS.get(parts[1], REST) if len(parts) > 1 else REST


def class_of(cell):
    for name, pattern in CLASSES:
        if re.match(pattern, cell):
            return name
    raise ReportError(f"cell {cell} is neither a library cell nor a macro")


def read_areas(path):
    """Liberty area of every library cell and macro from the attributes of the elaborated design, because the
    stat report rounds the area of each cell type to three digits."""
    pattern = r'attribute \\area "([0-9.]+)"\n(?:attribute .*\n)*module \\(\S+)'
    areas = {name: float(area) for area, name in re.findall(pattern, path.read_text())}
    if not any(name.startswith(MACRO) for name in areas):
        raise ReportError(f"no macro area in {path}")
    return areas


def read_stat(path):
    """Cell and submodule counts of every module, and the chip area of the top module."""
    modules = {}
    top_area = None
    sections = re.split(r"^=== (.+) ===$", path.read_text(), flags=re.M)
    for name, body in zip(sections[1::2], sections[2::2]):
        name = name.strip().lstrip("\\")
        if name == "design hierarchy":
            match = re.search(r"Chip area for top module '\\?.+': ([0-9.]+)", body)
            if not match:
                raise ReportError("no top-level chip area in the design hierarchy")
            top_area = float(match.group(1))
            continue
        cells, children, block = {}, {}, None
        for line in body.splitlines():
            fields = line.split()
            if not fields or fields[0] == "|" or fields[0].startswith("+"):
                continue
            if fields[0] in ("Chip", "of"):
                block = None
            elif len(fields) == 3 and fields[2] == "cells":
                block = "cells"
            elif len(fields) == 3 and fields[1:] == ["-", "submodules"]:
                block = "submodules"
            elif block == "submodules" and len(fields) == 3 and fields[0].isdigit() and fields[1] == "-":
                children[fields[2].lstrip("\\")] = int(fields[0])
            elif len(fields) >= 3 and fields[1] == "-":
                block = None
            elif block == "cells" and len(fields) == 3 and fields[0].isdigit():
                cells[fields[2]] = int(fields[0])
            else:
                raise ReportError(f"unparsed line in {name}: {line.strip()}")
        modules[name] = (cells, children)
    if TOP not in modules or top_area is None:
        raise ReportError(f"no {TOP} section or no design hierarchy in {path}")
    return modules, top_area


def instances(modules):
    counts, order = {TOP: 1}, [TOP]
    for name in order:
        for child, count in modules[name][1].items():
            if child not in modules:
                raise ReportError(f"submodule {child} of {name} has no section")
            if child not in counts:
                order.append(child)
                counts[child] = 0
            counts[child] += counts[name] * count
    return counts


def parameter(value):
    return int(value, 2) if isinstance(value, str) else int(value)


def check_memories(path):
    """Fail on a writable memory over the flow's limit, which has missed the RAM wrapper."""
    for module, body in json.loads(path.read_text())["modules"].items():
        for cell in body.get("cells", {}).values():
            if cell["type"].startswith("$mem"):
                size, width, writes = (parameter(cell["parameters"][key]) for key in ("SIZE", "WIDTH", "WR_PORTS"))
                if writes and size * width > MEMORY_MAX_BITS:
                    raise ReportError(f"writable memory of {size} x {width} in {module} missed the RAM wrapper")


def read_timing(path, log):
    """Period, worst endpoint of every unit and the total negative slack of the timing run."""
    period, worst, units = None, [], {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields[:1] == ["corner"] and len(fields) == 2:
            continue
        if fields[:1] == ["period"] and len(fields) == 2:
            period = float(fields[1])
        elif fields[:1] == ["path"] and len(fields) == 4:
            worst.append(float(fields[1]))
        elif fields[:1] == ["unit"] and len(fields) == 7:
            units[UNITS.get(fields[1], fields[1])] = (float(fields[2]), int(fields[3]), float(fields[4]),
                                                      f"{fields[5]} -> {fields[6]}")
        else:
            raise ReportError(f"unparsed line in {path}: {line}")
    tns = re.findall(r"^tns(?: max)? (-?[0-9.]+)", log.read_text(), flags=re.M)
    if period is None or not worst or not units or not tns:
        raise ReportError(f"no period, path, unit summary or total negative slack in {path} and {log}")
    return period, min(worst), units, float(tns[-1])


def print_timing(title, timing):
    period, worst, units, tns = timing
    print(f"setup at the slow corner, {period:.2f} ns, {title}")
    print(f"{'unit':<16}{'worst ns':>9}{'failing':>8}{'tns ns':>9}  path")
    for unit, (slack, failing, negative, path) in sorted(units.items(), key=lambda entry: entry[1][0]):
        print(f"{unit:<16}{slack:>9.3f}{failing:>8}{negative:>9.1f}  {path}")
    print(f"worst setup slack {worst:.3f} ns, total negative slack {tns:.1f} ns")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work_home", type=Path, help="the flow's WORK_HOME")
    parser.add_argument("--placed", action="store_true", help="add the area and timing after placement and resize")
    args = parser.parse_args()
    folder = {kind: args.work_home / kind / "ihp-sg13g2" / "hampstead" / "base"
              for kind in ("reports", "logs", "results")}
    stage = "placed" if args.placed else "synth"
    stat = folder["reports"] / "synth_stat.txt"
    paths = folder["reports"] / f"{stage}_timing_paths.txt"
    log = folder["logs"] / f"{stage}_timing.log"
    memories = folder["results"] / "mem.json"
    elaborated = folder["results"] / "1_1_yosys_canonicalize.rtlil"
    placed_area = folder["reports"] / "placed_area.txt"
    for path in [stat, paths, log, memories, elaborated] + ([placed_area] if args.placed else []):
        if not path.is_file():
            raise ReportError(f"missing {path}")
    check_memories(memories)

    # area by unit, class and macro
    modules, top_area = read_stat(stat)
    cell_area = read_areas(elaborated)
    counts = instances(modules)
    area, macros = {}, {}
    for module, (cells, _) in modules.items():
        if module not in counts:
            raise ReportError(f"module {module} is not instantiated under {TOP}")
        unit = unit_of(module)
        for cell, number in cells.items():
            if cell not in cell_area:
                raise ReportError(f"no Liberty area for {cell}")
            number *= counts[module]
            value = number * cell_area[cell]
            if cell.startswith(MACRO):
                total = macros.get(cell, (0, 0.0))
                macros[cell] = (total[0] + number, total[1] + value)
            else:
                key = (unit, class_of(cell))
                area[key] = area.get(key, 0.0) + value
    missing = [unit for unit in UNITS.values() if not any(owner == unit for owner, _ in area)]
    if missing or not macros:
        raise ReportError(f"no cells for {', '.join(missing) or 'the SRAM macros'}")
    cell_total = sum(area.values())
    macro_total = sum(value for _, value in macros.values())
    if abs(cell_total + macro_total - top_area) > 1e-4 * top_area:
        raise ReportError(f"cells add to {cell_total + macro_total:.1f} um2, the report gives {top_area:.1f} um2")

    def unit_area(unit, kinds=None):
        return sum(value for (owner, kind), value in area.items() if owner == unit and kind in (kinds or (kind,)))

    def bare(unit):
        return unit_area(unit) - unit_area(unit, ("buffers",))

    names = [name for name, _ in CLASSES]
    print("standard-cell area by unit and class after synthesis (mm2), buffers those of synthesis")
    print(f"{'unit':<16}{'with buf':>9}{'without':>9}" + "".join(f"{name:>9}" for name in names))
    for unit in ORDER + ["total"]:
        units = ORDER if unit == "total" else [unit]
        row = [sum(unit_area(owner) for owner in units), sum(bare(owner) for owner in units)]
        row += [sum(unit_area(owner, (name,)) for owner in units) for name in names]
        print(f"{unit:<16}" + "".join(f"{value * MM2:>9.3f}" for value in row))
    print(f"standard-cell area {cell_total * MM2:.3f} mm2 with synthesis buffers, "
          f"{sum(bare(unit) for unit in ORDER) * MM2:.3f} mm2 without")
    print()
    print("SRAM macros")
    for cell, (number, value) in sorted(macros.items()):
        print(f"{cell:<40}{number:>4}{value * MM2:>9.3f}")
    print(f"{'total':<40}{sum(number for number, _ in macros.values()):>4}{macro_total * MM2:>9.3f}")
    print()

    if args.placed:
        placed = {}
        for line in placed_area.read_text().splitlines():
            fields = line.split()
            if len(fields) != 4 or fields[0] != "unit":
                raise ReportError(f"unparsed line in {placed_area}: {line}")
            unit = UNITS.get(fields[1], REST)
            total = placed.get(unit, (0.0, 0.0))
            placed[unit] = (total[0] + float(fields[2]), total[1] + float(fields[3]))
        missing = [unit for unit in UNITS.values() if unit not in placed]
        if missing:
            raise ReportError(f"no placed cells for {', '.join(missing)}")
        print("standard-cell area by unit after placement and resize (mm2), buffers those of resize")
        print(f"{'unit':<16}{'without':>9}{'placed':>9}{'buffers':>9}")
        for unit in ORDER + ["total"]:
            units = ORDER if unit == "total" else [unit]
            row = [sum(bare(owner) for owner in units)]
            row += [sum(placed.get(owner, (0.0, 0.0))[index] for owner in units) for index in (0, 1)]
            print(f"{unit:<16}" + "".join(f"{value * MM2:>9.3f}" for value in row))
        print()

    title = "after global placement and resize" if args.placed else "before placement, data pins only"
    print_timing(title, read_timing(paths, log))
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, ValueError) as error:
        print(f"area.py: {error}", file=sys.stderr)
        sys.exit(1)
