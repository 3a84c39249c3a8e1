#!/usr/bin/env python3
"""Merges the Verilator coverage files of a test run and prints line, branch and cover-point figures per unit."""
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LINE_TARGET = 95.0
BRANCH_TARGET = 90.0
EXCLUSION_HEADING = "Coverage exclusions"
# cover properties and covergroup bins
COVER_KINDS = ("user", "covergroup")
# exclusion rows: rtl/x.sv:12 branch, rtl/x.sv ``text`` line, rtl/x.sv function name [kind],
# rtl/x.sv module, and a cover bin by its printed name
ROW_PATTERNS = (
    ("point", r"^(rtl/\S+\.sv):(\d+)\s+(line|branch)\s+(.*)$"),
    ("text", r"^(rtl/\S+\.sv)\s+``(.+?)``\s+(line|branch)\s+(.*)$"),
    ("function", r"^(rtl/\S+\.sv)\s+function\s+(\w+)(?:\s+(line|branch)\b)?\s+(.*)$"),
    ("module", r"^(rtl/\S+\.sv)\s+module\s+(.*)$"),
    ("bin", r"^(cg_\w+\.\S+)\s+(.*)$"),
)


class CoverageError(Exception):
    pass


def read_points(path, points):
    """Adds the counts of one coverage file to points, keyed by (type, module, file, line, column, comment)."""
    text = path.read_text(errors="replace")
    if not text.startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path}: not a coverage file")
    for number, line in enumerate(text.splitlines()[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise CoverageError(f"{path}:{number}: cannot parse the line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        try:
            kind = fields["t"]
            module = fields["page"].split("/", 1)[1].split("__", 1)[0]
            # a covergroup bin is named by its covergroup, coverpoint or cross, and bin
            comment = fields["h"] if kind == "covergroup" else fields.get("o", "")
            key = (kind, module, fields["f"], int(fields["l"]), fields.get("n", ""), comment)
        except (KeyError, IndexError, ValueError):
            raise CoverageError(f"{path}:{number}: a point without type, page, file or line")
        points[key] += int(match.group(2))


def test_names(path):
    names = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            names.append(fields[0])
    return names


def rtl_modules(root):
    modules = {}
    for path in sorted((root / "rtl").glob("*.sv")):
        for name in re.findall(r"^module\s+(\w+)", path.read_text(), flags=re.MULTILINE):
            modules[name] = path.relative_to(root).as_posix()
    return modules


def read_exclusions(path):
    """Rows of the exclusion table in the verification document, each with its reason.

    A row names points by file and line, by a unique text of a file line, by a function of a file (every
    point inside its body), a module without statements, or a cover bin.
    """
    lines = path.read_text().splitlines()
    try:
        start = lines.index(EXCLUSION_HEADING)
    except ValueError:
        raise CoverageError(f"{path}: no section '{EXCLUSION_HEADING}'")
    rows = []
    for line in lines[start + 2:]:
        if re.fullmatch(r"[-~^]{3,}", line):
            break
        for kind, pattern in ROW_PATTERNS:
            match = re.match(pattern, line)
            if match:
                *fields, reason = match.groups()
                if not reason.strip():
                    raise CoverageError(f"{path}: exclusion without a reason: {line}")
                rows.append((kind, *fields))
                break
    return rows


def source_lines(file, row):
    """Line numbers of a file that a text or function row names."""
    text = (ROOT / file).read_text().splitlines()
    if row[0] == "text":
        found = [number for number, line in enumerate(text, 1) if row[2] in line]
        if len(found) != 1:
            raise CoverageError(f"exclusion text of {file} is on {len(found)} lines, not one: {row[2]}")
        return found
    found = []
    for number, line in enumerate(text, 1):
        if re.match(rf"\s*function\b.*\b{row[2]}\s*\(", line):
            end = next(index for index in range(number, len(text) + 1)
                       if re.match(r"\s*endfunction\b", text[index - 1]))
            found.extend(range(number, end + 1))
    if not found:
        raise CoverageError(f"exclusion names no function {row[2]} in {file}")
    return found


def point_rows(rows):
    """Maps (file, line, kind or None) to the row that excludes it."""
    mapped = {}
    for row in rows:
        if row[0] == "point":
            mapped[(row[1], int(row[2]), row[3])] = row
        elif row[0] in ("text", "function"):
            kind = row[3] if row[0] == "text" else row[3] or None
            for number in source_lines(row[1], row):
                mapped[(row[1], number, kind)] = row
    return mapped


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("files", nargs="*", type=Path, help="further coverage files, or folders searched for *.dat")
    parser.add_argument("--build", type=Path, help="build folder of a test run: every top-level test of the list "
                        "and the unit testbenches must have left coverage files there")
    parser.add_argument("--doc", type=Path, default=ROOT / "doc" / "verification.rst")
    parser.add_argument("--uncovered", type=Path, help="write every uncovered point to this file")
    parser.add_argument("--strict", action="store_true", help="fail when a unit or cover point misses its target")
    args = parser.parse_args()

    points = defaultdict(int)
    try:
        inputs = []
        if args.build:
            for name in test_names(ROOT / "dv" / "tests" / "cases" / "tests.txt"):
                path = args.build / "tests" / name / "coverage.dat"
                if not path.is_file():
                    raise CoverageError(f"no coverage file for test {name} ({path})")
                inputs.append(path)
            unit = sorted((args.build / "unit" / "coverage").glob("*.dat"))
            if not unit:
                raise CoverageError(f"no coverage files of the unit testbenches in {args.build / 'unit' / 'coverage'}")
            inputs.extend(unit)
        for item in args.files:
            if item.is_dir():
                inputs.extend(sorted(item.rglob("*.dat")))
            elif item.is_file():
                inputs.append(item)
            else:
                raise CoverageError(f"missing coverage input {item}")
        if not inputs:
            raise CoverageError("no coverage files")
        for path in inputs:
            read_points(path, points)
        rows = read_exclusions(args.doc)
        excluded_points = point_rows(rows)
    except CoverageError as error:
        print(f"coverage: {error}")
        return 1
    print(f"coverage: {len(inputs)} files, {len(points)} points")

    modules = rtl_modules(ROOT)
    figures = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    uncovered = []
    used_rows = set()
    bins = []
    for (kind, module, file, line, column, comment), count in sorted(points.items()):
        if kind in COVER_KINDS or file.startswith("dv/"):
            if kind in COVER_KINDS:
                name = comment if kind == "covergroup" else f"{module}.{comment}"
                bins.append((name, count))
            continue
        if module not in modules or kind not in ("line", "branch"):
            continue
        row = excluded_points.get((file, line, kind)) or excluded_points.get((file, line, None))
        if row:
            used_rows.add(row)
            continue
        figure = figures[module][kind]
        figure[1] += 1
        if count > 0:
            figure[0] += 1
        else:
            uncovered.append(f"{file}:{line} {kind} {comment} ({module})")

    failed = False
    without_statements = {modules_file for kind, modules_file, *_ in rows if kind == "module"}
    print(f"{'unit':28s} {'lines':>14s} {'branches':>14s}")
    for module in sorted(modules):
        if module not in figures:
            if modules[module] in without_statements:
                used_rows.add(("module", modules[module]))
                print(f"{module:28s} no statements")
            else:
                print(f"{module:28s} no coverage data")
                failed = True
            continue
        lines, branches = figures[module]["line"], figures[module]["branch"]
        text = []
        for (hit, total), target in ((lines, LINE_TARGET), (branches, BRANCH_TARGET)):
            percent = 100.0 * hit / total if total else 100.0
            mark = "" if percent >= target else " below"
            failed |= percent < target
            text.append(f"{percent:6.1f} % {hit:4d}/{total:<4d}{mark}")
        print(f"{module:28s} " + "  ".join(text))

    excluded_bins = {row[1] for row in rows if row[0] == "bin"}
    used_rows.update(("bin", name) for name, _ in bins if name in excluded_bins)
    for row in rows:
        if row not in used_rows:
            print(f"exclusion {' '.join(str(field) for field in row[1:] if field)} matches no coverage point")
            failed = True

    if bins:
        groups = defaultdict(lambda: [0, 0])
        print("cover points")
        for name, count in sorted(bins):
            listed = count == 0 and name in excluded_bins
            print(f"  {name} {count}{' (listed)' if listed else ''}")
            failed |= count == 0 and not listed
            group = groups[name.split(".", 1)[0]]
            group[1] += 1
            group[0] += count > 0
        for group, (hit, total) in sorted(groups.items()):
            print(f"  {group}: {hit} of {total} bins hit")
        print(f"cover points: {sum(hit for hit, _ in groups.values())} of {len(bins)} bins hit")

    if args.uncovered:
        args.uncovered.write_text("".join(item + "\n" for item in uncovered))
        print(f"{len(uncovered)} uncovered points listed in {args.uncovered}")
    print(f"coverage targets {LINE_TARGET:.0f} % of lines and {BRANCH_TARGET:.0f} % of branches per unit, "
          f"every cover point hit: {'missed' if failed else 'met'}")
    return 1 if failed and args.strict else 0


if __name__ == "__main__":
    sys.exit(main())
