#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

DESIGN = Path("ihp-sg13g2") / "hampstead" / "base"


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
            elif fields[0] == "utilization":
                values["utilization"] = float(fields[1])
            elif fields[0] == "slack":
                values[("slack", fields[1], fields[2])] = (float(fields[3]), float(fields[4]))
            else:
                raise ValueError
        except (IndexError, ValueError):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    needed = ["die", "core", "cell_area", "macro_area", "utilization"]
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
        values = summary(reports / "pnr_summary.txt")
        powers = {corner: power(reports / f"pnr_power_{corner}.txt") for corner in ("slow", "fast")}
        route_log = read(logs / "5_2_route.log")
        drc = last_count(route_log, r"Number of violations = (\d+)", "DRC violation")
        antenna = last_count(route_log, r"Found (\d+) net violations", "antenna violation")
    except ReportError as error:
        print(f"pnr report: {error}")
        return 1

    print(f"die                      {values['die'][0]:.1f} x {values['die'][1]:.1f} um")
    print(f"core                     {values['core'][0]:.1f} x {values['core'][1]:.1f} um")
    print(f"utilization              {values['utilization']:.1f} %")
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
    print(f"DRC violations           {drc}")
    print(f"antenna violations       {antenna}")
    failed |= drc > 0 or antenna > 0
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
