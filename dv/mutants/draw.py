#!/usr/bin/env python3
"""Draws one-line RTL mutants into the mutant table, adding rows for units that have fewer than their share."""

import argparse
import fnmatch
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SEED = 20261220

HEADER = (
    "# Deliberate test bugs. Each row is applied by run.py to a copy of the source in build/mutants/<id>/ "
    "and never to rtl/."
)
COLUMNS = ["id", "file", "line", "old", "new", "class", "test", "operator", "waiver"]

# six rows a unit, eight where lines move most under timing work, so that a row whose line is rewritten can
# leave without the unit dropping below six; hmp_dpd_act keeps the eleven it was drawn with when the table
# was shared by planned area, and hmp_lutgen has a seventh because M87 landed on the moved line of M31
UNITS = [
    ("hmp_dpd_act", 11),
    ("hmp_carrier", 6),
    ("hmp_gram", 8),
    ("hmp_cfr_peak", 6),
    ("hmp_cfr_cpg", 6),
    ("hmp_interp", 6),
    ("hmp_regs", 8),
    ("hmp_guard", 8),
    ("hmp_solve", 8),
    ("hmp_align", 6),
    ("hmp_lutgen", 7),
    ("hmp_obs", 8),
    ("hmp_adapt_seq", 8),
    ("hmp_regs_adapt", 6),
]

# files of each unit, its own module and the modules it instantiates; hmp_csd_mult, which the channel
# filter uses too, stays with the interpolator
UNIT_FILES = {
    "hmp_dpd_act": ["hmp_dpd_act*.sv", "hmp_dpd_csa.sv", "hmp_dpd_index.sv", "hmp_lut_array.sv", "hmp_latch.sv"],
    "hmp_carrier": ["hmp_carrier*.sv", "hmp_chan_fir*.sv", "hmp_nco*.sv"],
    "hmp_gram": ["hmp_gram*.sv", "hmp_adapt_mac.sv", "hmp_magnitude.sv"],
    "hmp_cfr_peak": ["hmp_cfr_peak*.sv", "hmp_cfr_scale*.sv"],
    "hmp_cfr_cpg": ["hmp_cfr_cpg*.sv", "hmp_cfr_gen*.sv", "hmp_cfr_stage*.sv"],
    "hmp_interp": ["hmp_interp*.sv", "hmp_csd_mult*.sv"],
    "hmp_regs_adapt": ["hmp_regs_adapt*.sv"],
    "hmp_regs": [
        "hmp_regs.sv",
        "hmp_regs_apb.sv",
        "hmp_regs_commit.sv",
        "hmp_regs_field.sv",
        "hmp_regs_guard.sv",
        "hmp_regs_status.sv",
    ],
    "hmp_guard": ["hmp_guard*.sv"],
    "hmp_solve": ["hmp_solve*.sv", "hmp_recip.sv"],
    "hmp_align": ["hmp_align*.sv"],
    "hmp_lutgen": ["hmp_lutgen*.sv"],
    "hmp_adapt_seq": ["hmp_adapt_seq*.sv"],
    "hmp_obs": ["hmp_obs*.sv"],
}

# words of control logic, matched as whole parts of snake-case names
CONTROL = re.compile(
    r"(?<![a-z0-9])(valid|ready|state|count|counter|cnt|commit|swap|enable|addr|address|mark|busy|free|ack|req|"
    r"stale|written|retire|alloc|ptr|pointer|armed|flip|slot|cadence|strobe|start|done|rst_n|reset)(?![a-z0-9])",
    re.IGNORECASE,
)

# the test that is meant to catch a mutant, by unit and then by the first matching word of the line
TESTS = {
    "hmp_dpd_act": [
        (r"hmp_lut_array\.sv|hmp_latch\.sv", "unit:act_m4_l32:swap_mid_stream"),
        (r"swap|active|stale|written", "unit:act_m4_l32:swap_mid_stream"),
        (r"enable|bypass", "unit:act_m4_l32:enable_switching"),
        (r"gain|commit|mark", "unit:act_m4_l32:gain_out_commit"),
        (r"sat", "unit:act_m4_l32:random_lut"),
        (r"rst_n|reset", "unit:act_m4_l32:reset_mid_traffic"),
        (r"", "unit:act_m4_l32:random_traffic"),
    ],
    "hmp_cfr_peak": [
        (r"rdata|read", "unit:cfr_cpg4:shadow_read"),
        (r"win|ack|wdata|req|write|access", "unit:cfr_cpg4:apb_race"),
        (r"table|written|error|flip", "unit:cfr_cpg4:partial_table"),
        (r"clip|alloc|free|busy|retire", "unit:cfr_cpg4:clip_overflow"),
        (r"thresh|commit|mark|enable", "unit:cfr_cpg4:commit_in_flight"),
        (r"rst_n|reset", "unit:cfr_cpg4:reset_mid_traffic"),
        (r"", "unit:cfr_cpg4:random_traffic"),
    ],
    "hmp_carrier": [
        (r"commit|mark", "top:commit_all"),
        (r"freq|phase|nco|sin|cos", "top:two_carrier_retune"),
        (r"valid|ready|underflow|slot|cadence", "top:gaps"),
        (r"enable", "top:carrier_switch"),
        (r"", "top:two_carrier"),
    ],
    "hmp_interp": [(r"", "top:one_carrier")],
    "hmp_regs": [
        (r"commit|armed|frame|strobe|shadow", "unit:regs:commit_frame_edge"),
        (r"refuse|refused|lut|swap|stale", "unit:regs:commit_refusals"),
        (r"irq|clear|event", "unit:regs:irq_clear_same_cycle"),
        (r"mute|release", "unit:regs:mute_release"),
        (r"sample|stamp|timestamp", "unit:regs:sample_count"),
        (r"rst_n|reset", "unit:regs:reset_values"),
        (r"", "unit:regs:read_write"),
    ],
    "hmp_regs_adapt": [(r"", "unit:regs_adapt:all")],
    "hmp_guard": [
        (r"hist|bin|histogram", "unit:guard:hist_restart"),
        (r"release|ramp", "unit:guard:release_in_ramp"),
        (r"clear|irq|event", "unit:guard:clear_same_cycle"),
        (r"rst_n|reset", "unit:guard:reset_state"),
        (r"", "unit:guard:random_traffic"),
    ],
    "hmp_gram": [
        (r"hmp_adapt_mac\.sv", "unit:gram_m4_c4096:array"),
        (r"abort", "unit:gram_m4_c4096:abort"),
        (r"init|zero_addr|rst_n|reset", "unit:gram_m4_c4096:reset_vectors"),
        (r"window|win|coef", "unit:gram_m4_c4096:windows"),
        (r"peak|scale|prescale|shift|norm", "unit:gram_m4_c4096:accum_full_scale"),
        (r"", "unit:gram_m4_c4096:accum_random"),
    ],
    "hmp_align": [
        (r"hmp_align_divider\.sv", "unit:align_4096_array:gains"),
        (r"abort", "unit:align_4096_array:abort"),
        (r"rst_n|reset", "unit:align_4096_array:reset_mid_run"),
        (r"sat|saturated", "unit:align_4096_array:gain_saturated"),
        (r"gain|norm|quotient|divisor", "unit:align_4096_array:gains"),
        (r"reject|range|limit", "unit:align_4096_array:reject_plus_64"),
        (r"tap|farrow|frac|fraction|mu", "unit:align_4096_array:fraction_plus"),
        (r"", "unit:align_4096_array:random"),
    ],
    "hmp_solve": [
        (r"hmp_recip\.sv", "unit:solve_m4_l32:healthy"),
        (r"abort", "unit:solve_m4_l32:solve_abort"),
        (r"reject|pivot|load|lambda", "unit:solve_m4_l32:ill_conditioned"),
        (r"", "unit:solve_m4_l32:healthy"),
    ],
    "hmp_lutgen": [
        (r"abort", "unit:solve_m4_l32:build_abort"),
        (r"bound|gain", "unit:solve_m4_l32:build_gain_bound"),
        (r"overflow|sat|clip", "unit:solve_m4_l32:build_overflow"),
        (r"", "unit:solve_m4_l32:build_random"),
    ],
    "hmp_obs": [(r"", "unit:obs_4096:all")],
    "hmp_adapt_seq": [(r"", "unit:obs_4096:all")],
}
TESTS["hmp_cfr_cpg"] = TESTS["hmp_cfr_peak"]


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def logic_lines(lines):
    """Yields (number, text) of lines inside always blocks and continuous assignments."""
    depth = 0
    opened = False
    in_always = False
    in_assign = False
    for number, raw in enumerate(lines, 1):
        code = strip_comment(raw)
        stripped = code.strip()
        if not stripped:
            continue
        words = re.findall(r"\b\w+\b", stripped)
        if not in_always and not in_assign:
            if re.match(r"always(_ff|_comb|_latch)?\b", stripped):
                in_always = True
                depth = 0
                opened = False
            elif re.match(r"assign\b", stripped):
                in_assign = True
        if in_always:
            begins = words.count("begin") + words.count("case") + words.count("casez") + words.count("casex")
            ends = words.count("end") + words.count("endcase")
            depth += begins - ends
            if begins:
                opened = True
            if not re.match(r"always", stripped) and stripped not in ("begin", "end", "else", "endcase"):
                yield number, raw
            if (opened and depth <= 0) or (not opened and stripped.endswith(";")):
                in_always = False
            continue
        if in_assign:
            yield number, raw
            if stripped.endswith(";"):
                in_assign = False


def outside_brackets(text, start):
    return text[:start].count("[") == text[:start].count("]")


def op_swap_add_sub(code):
    for match in re.finditer(r" ([+-]) ", code):
        if outside_brackets(code, match.start()):
            other = "-" if match.group(1) == "+" else "+"
            return code[: match.start()] + f" {other} " + code[match.end():]
    return None


def op_invert_condition(code):
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$", code)
    if match:
        return f"{match.group(1)}(!({match.group(2)})){match.group(3) or ''}"
    return None


def op_change_comparison(code):
    condition = re.match(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(", code) is not None
    for pattern, replacement in ((" == ", " != "), (" != ", " == "), (" >= ", " > "), (" > ", " >= "),
                                 (" < ", " <= ")):
        index = code.find(pattern)
        if index >= 0 and outside_brackets(code, index):
            return code[:index] + replacement + code[index + len(pattern):]
    if condition:
        index = code.find(" <= ")
        if index >= 0:
            return code[:index] + " < " + code[index + 4:]
    return None


def op_off_by_one(code):
    for match in re.finditer(r"(?<![\w'.$])(\d+)(?![\w'.])|(\d+'[sS]?[dD])(\d+)\b", code):
        if not outside_brackets(code, match.start()):
            continue
        if match.group(1) is not None:
            value = int(match.group(1))
            return code[: match.start()] + str(value + 1) + code[match.end():]
        value = int(match.group(3))
        return code[: match.start()] + match.group(2) + str(value + 1) + code[match.end():]
    return None


def balanced(text):
    return text.count("(") == text.count(")") and text.count("{") == text.count("}") and "," not in text


def op_swap_operands(code):
    match = re.search(r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*;", code)
    if match and match.group(1) != match.group(2) and balanced(match.group(1)) and balanced(match.group(2)):
        return code[: match.start()] + f"? {match.group(2)} : {match.group(1)};" + code[match.end():]
    operand = r"[A-Za-z_][\w.]*(?:\[[^\]]*\])?"
    match = re.search(rf"({operand}) - ({operand})", code)
    if match and match.group(1) != match.group(2):
        return code[: match.start()] + f"{match.group(2)} - {match.group(1)}" + code[match.end():]
    return None


def op_stick_bit(code, enums=frozenset()):
    match = re.match(r"^(\s*(?:assign\s+)?[\w.\[\]:]+\s*(?:<=|=)\s*)(.+);\s*$", code)
    # an enum member or parameter alone, and a variable of an enum type, are left alone, because a value
    # ORed with a bit is no longer of the enum type and does not build
    if match and re.fullmatch(r"[A-Z][A-Z0-9_]*", match.group(2).strip()):
        return None
    target = re.findall(r"\w+", re.sub(r"\[[^\]]*\]", "", match.group(1)))[-1] if match else ""
    if target in enums:
        return None
    if match and "?" not in match.group(2) and match.group(2).strip() not in ("1'b1", "'1", "1"):
        return f"{match.group(1)}({match.group(2)}) | 1'b1;"
    return None


def operand_end(text, start):
    """End of the operand starting at `start`: a name or literal, an optional cast or call, and indices."""
    match = re.match(r"\s*[\w.']*", text[start:])
    index = start + match.end()
    while index < len(text) and text[index] in "([":
        closing = ")" if text[index] == "(" else "]"
        depth = 0
        for position in range(index, len(text)):
            if text[position] in "([":
                depth += 1
            elif text[position] in ")]":
                depth -= 1
                if depth == 0:
                    break
        else:
            return None
        if text[position] != closing:
            return None
        index = position + 1
    return index if index > start else None


def op_drop_term(code):
    for match in reversed(list(re.finditer(r" (\+|-|\||&|\^) ", code))):
        if not outside_brackets(code, match.start()):
            continue
        end = operand_end(code, match.end())
        if end is None:
            continue
        rest = code[end:].lstrip()
        if rest.startswith(";") or rest.startswith(")"):
            return code[: match.start()] + code[end:]
    return None


def op_swap_logic(code):
    for pattern, replacement in (("&&", "||"), ("||", "&&")):
        index = code.find(pattern)
        if index >= 0:
            return code[:index] + replacement + code[index + 2:]
    return None


OPERATORS = [
    ("swap_add_sub", op_swap_add_sub),
    ("invert_condition", op_invert_condition),
    ("change_comparison", op_change_comparison),
    ("off_by_one", op_off_by_one),
    ("swap_operands", op_swap_operands),
    ("stick_bit", op_stick_bit),
    ("drop_term", op_drop_term),
    ("swap_logic", op_swap_logic),
]


def enum_names(root):
    """Names of the variables and fields that are declared with an enum type (<name>_e) anywhere in rtl/."""
    names = set()
    for path in (root / "rtl").glob("*.sv"):
        declarator = r"\w+(?:\s*\[[^\]]*\])*"
        pattern = rf"\b\w+_e\s+({declarator}(?:\s*,\s*{declarator})*)\s*[;,)=]"
        for match in re.finditer(pattern, strip_comments(path.read_text())):
            names.update(re.findall(r"(?:^|,)\s*(\w+)", re.sub(r"\[[^\]]*\]", "", match.group(1))))
    return frozenset(names)


def strip_comments(text):
    return "\n".join(strip_comment(line) for line in text.splitlines())


def mutate(text, choice, enums=frozenset()):
    """Applies one of the operators that change the line, the one numbered `choice` modulo their count."""
    code = strip_comment(text)
    stripped = code.strip()
    # loop headers, unused tie-offs and declarations are left alone
    if re.match(r"(for|while)\b", stripped) or re.match(r"(assign\s+)?unused", stripped):
        return None, None
    applicable = []
    for name, operator in OPERATORS:
        new = operator(code, enums) if operator is op_stick_bit else operator(code)
        if new is not None and new != code:
            applicable.append((name, new))
    # a stuck bit is the fallback, so that the faults are not mostly of one kind
    if len(applicable) > 1:
        applicable = [item for item in applicable if item[0] != "stick_bit"]
    if not applicable:
        return None, None
    return applicable[choice % len(applicable)]


def unit_files(root, unit):
    files = []
    for path in sorted((root / "rtl").glob("*.sv")):
        if path.name.endswith("_if.sv") or path.name.endswith("_pkg.sv"):
            continue
        if any(fnmatch.fnmatch(path.name, pattern) for pattern in UNIT_FILES[unit]):
            files.append(path)
    return files


def quotas():
    return dict(UNITS)


def shuffled(items, seed):
    result = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {seed})"],
        input="".join(item + "\n" for item in items),
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def test_for(unit, path, text):
    for pattern, test in TESTS.get(unit, [(r"", "")]):
        if not pattern or re.search(rf"(?<![a-z0-9])({pattern})(?![a-z0-9])", path.name + " " + text, re.IGNORECASE):
            return test
    return ""


def read_table(path):
    """Rows of the table, and the notes of removed and redrawn rows (# removed <id> <file>:<line> <reason>)."""
    rows = []
    removed = []
    if not path.exists():
        return rows, removed
    for line in path.read_text().splitlines():
        if line.startswith("# removed ") or line.startswith("# redrawn "):
            removed.append(line)
            continue
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows, removed


def write_table(path, rows, removed=()):
    lines = [HEADER, *removed, "\t".join(COLUMNS)]
    for row in rows:
        lines.append("\t".join(str(row.get(column, "")) for column in COLUMNS))
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=ROOT, help="source tree to draw from")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()
    root = args.root.resolve()

    rows, removed = read_table(args.table)
    # a row's line is where its old code stands now, as run.py finds it, as well as where it was drawn
    used = {(row["file"], row["line"]) for row in rows}
    for row in rows:
        current = current_line(root / row["file"], int(row["line"]), row["old"])
        if current is not None:
            used.add((row["file"], str(current)))
    # a removed row's line is never drawn again, and its id is not reused
    for note in removed:
        location = note.split()[3]
        used.add(tuple(location.rsplit(":", 1)))
    next_number = len(rows) + len(removed) + 1
    share = quotas()
    enums = enum_names(root)
    extra_to_control = True
    added = 0
    for unit, _ in UNITS:
        files = unit_files(root, unit)
        have = [row for row in rows if unit_of(row["file"]) == unit]
        if not files:
            if share[unit]:
                print(f"{unit}: not present, {share[unit]} rows left for later")
            continue
        drawn = len(have) >= share[unit]

        # halves of the share, the odd row alternating between the classes across units
        control = share[unit] // 2
        if share[unit] % 2:
            control += 1 if extra_to_control else 0
            extra_to_control = not extra_to_control
        # a unit that has its share keeps its rows, whatever class its odd row took when it was drawn
        if drawn:
            print(f"{unit}: share {share[unit]}, {len(have)} rows before, 0 drawn")
            continue
        wanted = {"control": control, "datapath": share[unit] - control}
        for row in have:
            wanted[row["class"]] = wanted.get(row["class"], 0) - 1

        candidates = {"control": [], "datapath": []}
        for path in files:
            relative = path.relative_to(root).as_posix()
            text = path.read_text().splitlines()
            for number, line in logic_lines(text):
                if (relative, str(number)) in used:
                    continue
                name, _ = mutate(line, 0, enums)
                if name is None:
                    continue
                kind = "control" if CONTROL.search(strip_comment(line)) else "datapath"
                candidates[kind].append(f"{relative}:{number}")

        picks = []
        for kind in ("control", "datapath"):
            order = shuffled(candidates[kind], args.seed)
            picks += [(kind, item) for item in order[: max(wanted[kind], 0)]]
            shortfall = max(wanted[kind], 0) - len(order)
            if shortfall > 0:
                other = "datapath" if kind == "control" else "control"
                wanted[other] += shortfall
        for kind, item in picks:
            relative, number = item.rsplit(":", 1)
            line = (root / relative).read_text().splitlines()[int(number) - 1]
            identifier = f"M{next_number:02d}"
            name, new = mutate(line, next_number - 1, enums)
            next_number += 1
            indent = len(line) - len(line.lstrip())
            rows.append({
                "id": identifier,
                "file": relative,
                "line": number,
                "old": strip_comment(line).strip(),
                "new": new[indent:].strip(),
                "class": kind,
                "test": test_for(unit, Path(relative), line),
                "operator": name,
                "waiver": "",
            })
            used.add((relative, number))
            added += 1
        print(f"{unit}: share {share[unit]}, {len(have)} rows before, {len(picks)} drawn")

    write_table(args.table, rows, removed)
    print(f"{added} rows added, {len(rows)} in {args.table}")
    return 0


def current_line(path, number, old):
    """Line that holds a row's old code now: its own line, or the nearest that holds it, unless two are as near."""
    if not path.exists():
        return None
    lines = [strip_comment(line).strip() for line in path.read_text().splitlines()]
    if 0 < number <= len(lines) and lines[number - 1] == old:
        return number
    matches = sorted((abs(index + 1 - number), index + 1) for index, line in enumerate(lines) if line == old)
    if not matches or (len(matches) > 1 and matches[0][0] == matches[1][0]):
        return None
    return matches[0][1]


def unit_of(relative):
    name = Path(relative).name
    for unit, patterns in UNIT_FILES.items():
        if any(fnmatch.fnmatch(name, pattern) for pattern in patterns):
            return unit
    return ""


if __name__ == "__main__":
    sys.exit(main())
