#!/usr/bin/env python3
"""Lists the largest standard-cell area contributors below unit level.

Each unit is read as generic gates that still carry the source line they came from, and every
gate is priced at the area of the library cell that usually implements it. The lines are grouped
by the statement they belong to (file and line), and the estimate of each unit is scaled to its
mapped area from the flat run of the same unit, so the figures add up to make unit-area.
"""

import argparse
import json
import re
import sys
from pathlib import Path

# generic gate to library cell (typical corner area in um2); flops carry their reset or enable logic
GATE_AREA = {
    "$_NOT_": 5.44, "$_BUF_": 0.0,
    "$_AND_": 9.07, "$_OR_": 9.07, "$_NAND_": 7.26, "$_NOR_": 7.26,
    "$_ANDNOT_": 9.07, "$_ORNOT_": 9.07, "$_XOR_": 14.52, "$_XNOR_": 14.52,
    "$_MUX_": 18.14, "$_NMUX_": 18.14, "$_AOI3_": 9.07, "$_OAI3_": 9.07,
    "$_AOI4_": 10.85, "$_OAI4_": 10.85,
}
FLOP_AREA = 48.99
ENABLE_AREA = 18.14
SYNC_RESET_AREA = 9.07
LATCH_AREA = 30.84


def gate_area(kind):
    if kind in GATE_AREA:
        return GATE_AREA[kind], "logic"
    if re.match(r"\$_(DLATCH|DLATCHSR)", kind):
        return LATCH_AREA, "latch"
    if re.match(r"\$_(S?DFFC?E?|DFF|ALDFFE?|DFFSRE?)_", kind):
        area = FLOP_AREA
        if "E_" in kind or kind.startswith("$_SDFFCE") or kind.startswith("$_DFFE"):
            area += ENABLE_AREA
        if kind.startswith("$_SDFF"):
            area += SYNC_RESET_AREA
        return area, "flop"
    return None, None


def statement(src):
    """First design source location of a cell, as file:line, or None for a cell of a library map."""
    for part in src.split("|"):
        match = re.match(r"(.*?):(\d+)\.\d+", part)
        if match and "/share/yosys/" not in match.group(1):
            return f"{Path(match.group(1)).name}:{match.group(2)}"
    return None


def attribute(cells):
    """Gives a cell without a design source line (a Booth encoder, a map's inner gate) the line of
    a cell it drives, or failing that of one that drives it."""
    drivers = {}
    loads = {}
    for name, cell in cells.items():
        for port, bits in cell["connections"].items():
            output = cell.get("port_directions", {}).get(port) == "output"
            for bit in bits:
                if isinstance(bit, int):
                    (drivers if output else loads).setdefault(bit, []).append(name)
    keys = {name: cell["key"] for name, cell in cells.items() if cell["key"]}
    # the loads first, to a fixed point, so a product's inner gates go to the statement that takes
    # the product; only what drives nothing with a line takes the line of its drivers
    for prefer_output in (True, False):
        for _ in range(256):
            changed = False
            for name, cell in cells.items():
                if name in keys:
                    continue
                found = None
                for port, bits in cell["connections"].items():
                    output = cell.get("port_directions", {}).get(port) == "output"
                    if output != prefer_output:
                        continue
                    for bit in bits:
                        if not isinstance(bit, int):
                            continue
                        for other in (loads if output else drivers).get(bit, []):
                            if other in keys:
                                found = keys[other]
                                break
                        if found:
                            break
                    if found:
                        break
                if found:
                    keys[name] = found
                    changed = True
            if not changed:
                break
    return keys


def liberty_areas(path):
    areas = {}
    name = None
    for line in path.read_text().splitlines():
        match = re.match(r'\s*cell\s*\(\s*"?([A-Za-z0-9_]+)"?\s*\)', line)
        if match:
            name = match.group(1)
            continue
        match = re.match(r"\s*area\s*:\s*([0-9.]+)", line)
        if match and name:
            areas.setdefault(name, float(match.group(1)))
    return areas


def read_unit(path, library):
    if not path.is_file():
        raise SystemExit(f"contributors: missing {path}")
    design = json.loads(path.read_text())
    groups = {}
    unknown = set()
    for module in design["modules"].values():
        cells = {}
        for name, cell in module["cells"].items():
            area, kind = gate_area(cell["type"])
            if area is None and cell["type"] in library:
                # a library cell instantiated by a wrapper (latch, clock gate) keeps its own area
                area = library[cell["type"]]
                kind = "latch" if cell["type"].startswith("sg13g2_dl") else "logic"
                cell = dict(cell, kept=True)
            if area is None:
                if cell["type"].startswith("$"):
                    unknown.add(cell["type"])
                continue  # a macro
            cells[name] = dict(cell, area=area, kind=kind,
                               key=statement(cell.get("attributes", {}).get("src", "")))
        keys = attribute(cells)
        for name, cell in cells.items():
            area, kind = cell["area"], cell["kind"]
            key = keys.get(name, "unattributed")
            entry = groups.setdefault(key, {"area": 0.0, "flop": 0.0, "latch": 0.0, "logic": 0.0, "kept": 0.0})
            entry["area"] += area
            entry[kind] += area
            if cell.get("kept"):
                entry["kept"] += area
    if unknown:
        raise SystemExit(f"contributors: no price for {', '.join(sorted(unknown))} in {path}")
    return groups


def mapped_area(path):
    match = re.search(r"Chip area for (?:top )?module '\\?.+': ([0-9.]+)", path.read_text()) if path.is_file() else None
    if not match:
        raise SystemExit(f"contributors: no chip area in {path}")
    return float(match.group(1))


def source_text(root, key):
    name, _, line = key.partition(":")
    path = root / "rtl" / name
    if not line or not path.is_file():
        return ""
    lines = path.read_text().splitlines()
    number = int(line)
    if not 0 < number <= len(lines):
        return ""
    text = lines[number - 1].strip()
    # a process is named by its first assignment
    if text.startswith(("always", "if", "end", "else", "case")):
        for following in lines[number: number + 40]:
            if "<=" in following or "= " in following:
                return "... " + following.strip()[:56]
    return text[:60]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit-dir", type=Path, required=True, help="folder of <unit>_gates.json and <unit>.txt")
    parser.add_argument("--root", type=Path, default=Path(__file__).resolve().parents[1])
    parser.add_argument("--liberty", type=Path, required=True, help="the library the units are mapped to")
    parser.add_argument("--most", type=int, default=20)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    library = liberty_areas(args.liberty)
    rows = []
    for unit in args.units:
        groups = read_unit(args.unit_dir / f"{unit}_gates.json", library)
        kept = sum(entry["kept"] for entry in groups.values())
        estimate = sum(entry["area"] for entry in groups.values()) - kept
        mapped = mapped_area(args.unit_dir / f"{unit}.txt")
        # only the generic gates are an estimate, so only they are scaled to the mapped area
        scale = (mapped - kept) / estimate if estimate else 0.0
        print(f"{unit:<12} mapped {mapped * 1e-6:.3f} mm2, library cells {kept * 1e-6:.3f} mm2, "
              f"gate estimate of the rest {estimate * 1e-6:.3f} mm2")
        for key, entry in groups.items():
            generic = scale if entry["kept"] == 0.0 else 1.0
            if entry["kept"] and entry["kept"] != entry["area"]:
                generic = (entry["kept"] + (entry["area"] - entry["kept"]) * scale) / entry["area"]
            rows.append((entry["area"] * generic, unit, key, entry["flop"] * scale, entry["latch"],
                         entry["logic"] * generic))
    rows.sort(key=lambda row: -row[0])
    print()
    print(f"{'unit':<12}{'statement':<28}{'mm2':>8}{'flop':>8}{'latch':>8}{'logic':>8}  source")
    for area, unit, key, flop, latch, logic in rows[: args.most]:
        print(f"{unit:<12}{key:<28}{area * 1e-6:>8.4f}{flop * 1e-6:>8.4f}{latch * 1e-6:>8.4f}{logic * 1e-6:>8.4f}"
              f"  {source_text(args.root, key)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
