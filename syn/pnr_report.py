#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

DESIGN = Path("ihp-sg13g2") / "hampstead" / "base"

# cell classes of the flow's final report that are not standard cells of the unit
PHYSICAL_CLASSES = ("fill_cell", "tap_cell", "endcap_cell", "antenna_cell", "macro", "cover", "pad", "bump")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def summary(path):
    values = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        try:
            if fields[0] in ("die", "core"):
                values[fields[0]] = (float(fields[1]), float(fields[2]))
            elif fields[0] == "cell_area":
                values["cell_area"] = float(fields[1])
            elif fields[0] == "macro_area":
                values["macro_area"] = (float(fields[1]), int(fields[2]))
            elif fields[0] == "unrouted":
                values["unrouted"] = int(fields[1])
            elif fields[0] == "utilization":
                values["utilization"] = float(fields[1])
            elif fields[0] == "slack":
                values[("slack", fields[1], fields[2])] = (float(fields[3]), float(fields[4]))
            else:
                raise ValueError
        except (IndexError, ValueError):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    needed = ["die", "core", "cell_area", "macro_area", "utilization", "unrouted"]
    needed += [("slack", corner, check) for corner in ("slow", "fast") for check in ("setup", "hold")]
    missing = [str(key) for key in needed if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


def power(path):
    for line in read(path).splitlines():
        fields = line.split()
        if fields and fields[0] == "Total" and len(fields) >= 5:
            try:
                return float(fields[4])
            except ValueError:
                break
    raise ReportError(f"{path}: no total power line")


def run_name(work):
    # make pnr names the folder u_<unit>, or u_<unit>-<size> for a build other than the default
    match = re.fullmatch(r"(u_[a-z0-9_]+?)(?:-([a-z]+))?", work.resolve().name)
    if not match:
        raise ReportError(f"{work}: not a make pnr folder (u_<unit> or u_<unit>-<size>)")
    return match.group(1), match.group(2) or "default"


def standard_cells(path, cell_area):
    try:
        metrics = json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}")
    count = 0
    area = 0.0
    classes = 0
    for key, value in metrics.items():
        match = re.fullmatch(r"finish__design__instance__(count|area)__class:(\w+)", key)
        if not match:
            continue
        if not isinstance(value, (int, float)):
            raise ReportError(f"{path}: cannot parse {key} = {value!r}")
        classes += 1
        if match.group(2).startswith(PHYSICAL_CLASSES):
            continue
        if match.group(1) == "count":
            count += int(value)
        else:
            area += float(value)
    if classes == 0:
        raise ReportError(f"{path}: no cell classes")
    # The classes must add up to the summary's standard-cell area, so a class that is
    # missing from the list above shows here rather than in the count.
    if abs(area - cell_area) > 1.0 + 1e-4 * cell_area:
        raise ReportError(
            f"{path}: standard-cell classes add up to {area:.1f} um2, the summary has {cell_area:.1f} um2"
        )
    return count


def last_count(text, pattern, name):
    counts = re.findall(pattern, text)
    if not counts:
        raise ReportError(f"no {name} count in the detailed routing log")
    return int(counts[-1])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=Path, help="the flow's WORK_HOME")
    args = parser.parse_args()
    reports = args.work / "reports" / DESIGN
    logs = args.work / "logs" / DESIGN
    try:
        unit, size = run_name(args.work)
        values = summary(reports / "pnr_summary.txt")
        cell_count = standard_cells(logs / "6_report.json", values["cell_area"])
        powers = {corner: power(reports / f"pnr_power_{corner}.txt") for corner in ("slow", "fast")}
        route_log = read(logs / "5_2_route.log")
        drc = last_count(route_log, r"Number of violations = (\d+)", "DRC violation")
        antenna = last_count(route_log, r"Found (\d+) net violations", "antenna violation")
    except ReportError as error:
        print(f"pnr report: {error}")
        return 1

    die_area = values["die"][0] * values["die"][1]
    print(f"unit                     {unit}")
    print(f"build size               {size}")
    die = f"{values['die'][0]:.1f} x {values['die'][1]:.1f} um"
    print(f"die                      {die}, {die_area / 1e6:.3f} mm2")
    print(f"core                     {values['core'][0]:.1f} x {values['core'][1]:.1f} um")
    print(f"utilization              {values['utilization']:.1f} %")
    print(f"standard cells           {cell_count}")
    print(f"standard-cell area       {values['cell_area'] / 1e6:.3f} mm2")
    print(f"macro area               {values['macro_area'][0] / 1e6:.3f} mm2 ({values['macro_area'][1]} macros)")
    failed = False
    for corner in ("slow", "fast"):
        for check in ("setup", "hold"):
            worst, total = values[("slack", corner, check)]
            print(f"{check:5s} slack, {corner:4s}       worst {worst:.3f} ns, total {total:.3f} ns")
            failed |= worst < 0
    for corner in ("slow", "fast"):
        print(f"power, {corner:4s}              {powers[corner] * 1e3:.2f} mW")
    print(f"unrouted nets            {values['unrouted']}")
    print(f"DRC violations           {drc}")
    print(f"antenna violations       {antenna}")
    failed |= values["unrouted"] > 0 or drc > 0 or antenna > 0
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
