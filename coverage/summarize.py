#!/usr/bin/env python3
"""Per-file and total line and branch coverage of the RTL from verilator_coverage's merged data.

Reads the lcov file written by `verilator_coverage -write-info` (lines) and the merged coverage
data (branch arms and cover properties), applies the exclusions, prints the report and exits
non-zero when a figure is below the minimum, a run failed, a cover property is never reached, a
test-plan cover point is absent or unreached, or an exclusion does not hold (its point is
missing or was reached).
"""
import argparse
import collections
import functools
import os
import sys


def read_lines(path):
    """lines[file][line] = hits, from the lcov file; a line counts if any instance reached it."""
    lines = collections.defaultdict(dict)
    source = None
    with open(path, encoding="utf-8", errors="replace") as info:
        for text in info:
            text = text.strip()
            if text.startswith("SF:"):
                source = os.path.normpath(text[3:])
            elif text.startswith("DA:") and source:
                line, hits = text[3:].split(",")[:2]
                line = int(line)
                lines[source][line] = max(lines[source].get(line, 0), int(hits))
            elif text == "end_of_record":
                source = None
    return lines


# Verilator's names for the arms of an if, a case or a ?: ("block" is straight-line code).
BRANCH_ARMS = ("if", "else", "elsif", "case", "cond_then", "cond_else")


def read_points(path):
    """Branch arms and cover properties of the merged data.

    branches[file][(line, column, arm)] = hits, reached if any instance or parameter set
    reached it; covers[(file, line, name)] = hits summed over instances; named[(file, name)] =
    hits by the point's hierarchical name.
    """
    branches = collections.defaultdict(dict)
    covers = collections.OrderedDict()
    named = collections.OrderedDict()
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            body, hits = text[3:].rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
            source = os.path.normpath(fields.get("f", "?"))
            line = int(fields.get("l", 0))
            arm = fields.get("o", "")
            if fields.get("t") == "user" or fields.get("page", "").startswith("v_user"):
                key = (source, line, arm)
                covers[key] = covers.get(key, 0) + int(hits)
                # The point's hierarchical name, generate blocks and instances alike joined by
                # dots. Without per-instance coverage a build writes one point per cover property,
                # summed over every instance, under the hierarchies' common start and end with a
                # "*" where they differ, e.g. tb.g_mon[*].u_mon.u_trace_cover.c_arm_armed_off.
                name = fields.get("h", "").replace("__DOT__", ".") or arm
                named[(source, name)] = named.get((source, name), 0) + int(hits)
            elif arm in BRANCH_ARMS:
                key = (line, int(fields.get("n", 0)), arm)
                branches[source][key] = max(branches[source].get(key, 0), int(hits))
    return branches, covers, named


def read_cover_points(path, errors):
    """The test plan's cover points, one a line as FILE NAME (NAME the end of the point's name)."""
    points = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split()
            if len(parts) != 2:
                errors.append(f"{path}:{number}: not FILE NAME")
                continue
            points.append((os.path.normpath(parts[0]), parts[1]))
    if not points:
        errors.append(f"{path}: no cover point listed")
    return points


def read_exclusions(path, errors):
    """FILE:LINE reason (the line and its branches) or FILE:LINE:ARM reason (one branch arm)."""
    exclusions = []
    if not os.path.exists(path):
        return exclusions
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where, _, reason = text.partition(" ")
            parts = where.split(":")
            if len(parts) not in (2, 3) or not parts[1].isdigit() or not reason.strip():
                errors.append(f"{path}:{number}: not FILE:LINE[:ARM] followed by a reason")
                continue
            arm = parts[2] if len(parts) == 3 else None
            exclusions.append((os.path.normpath(parts[0]), int(parts[1]), arm, reason.strip(),
                               f"{path}:{number}"))
    return exclusions


def names_point(plan_name, name):
    """A listed NAME stands for the points whose hierarchical name is NAME or ends in .NAME."""
    return name == plan_name or name.endswith("." + plan_name)


@functools.lru_cache(maxsize=None)
def source_text(path):
    try:
        with open(path, encoding="utf-8", errors="replace") as source:
            return source.read().splitlines()
    except OSError:
        return []


def source_line(path, line):
    text = source_text(path)
    return text[line - 1].strip()[:70] if 0 < line <= len(text) else ""


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--info", required=True)
    parser.add_argument("--dat", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--runs")
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("rtl", nargs="+")
    args = parser.parse_args()

    errors = []
    lines = read_lines(args.info)
    branches, cover_points, named_points = read_points(args.dat)
    plan_points = read_cover_points(args.cover_points, errors)
    exclusions = read_exclusions(args.exclusions, errors)
    rtl = [os.path.normpath(path) for path in args.rtl if path.endswith(".v")]

    excluded_lines = set()
    excluded_branches = set()
    for source, line, arm, reason, where in exclusions:
        if source not in rtl:
            errors.append(f"{where}: {source} is not an RTL file")
            continue
        matched = False
        if arm is None and line in lines[source]:
            matched = True
            excluded_lines.add((source, line))
            if lines[source][line]:
                errors.append(f"{where}: excluded line {source}:{line} was reached")
        for key, hits in branches[source].items():
            if key[0] == line and (arm is None or key[2] == arm):
                matched = True
                excluded_branches.add((source, key))
                if hits:
                    errors.append(f"{where}: excluded branch {source}:{line} {key[2]} was reached")
        if not matched:
            errors.append(f"{where}: no coverage point at {source}:{line}{':' + arm if arm else ''}")

    rows = []
    missed_lines = []
    missed_branches = []
    totals = [0, 0, 0, 0]
    structural = []
    for source in rtl:
        if source not in lines and source not in branches:
            structural.append(source)
            rows.append((source, 0, 0, 0, 0))
            continue
        line_points = {line: hits for line, hits in lines[source].items()
                       if (source, line) not in excluded_lines}
        branch_points = {key: hits for key, hits in branches[source].items()
                         if (source, key) not in excluded_branches}
        line_hit = sum(1 for hits in line_points.values() if hits)
        branch_hit = sum(1 for hits in branch_points.values() if hits)
        rows.append((source, line_hit, len(line_points), branch_hit, len(branch_points)))
        for index, value in enumerate((line_hit, len(line_points), branch_hit, len(branch_points))):
            totals[index] += value
        missed_lines += [(source, line) for line, hits in sorted(line_points.items()) if not hits]
        missed_branches += [(source, key) for key, hits in sorted(branch_points.items()) if not hits]

    width = max(len(row[0]) for row in rows + [("total",)])
    out = []
    out.append("Coverage of rtl/*.v from Verilator --coverage-line, merged over every run below: lines")
    out.append("as verilator_coverage maps them, branches as the arms of every if, case and ?:. A point")
    out.append("counts as reached if any instance in any parameter set reached it.")
    if args.runs and os.path.exists(args.runs):
        with open(args.runs, encoding="utf-8") as runs:
            for text in runs:
                out.append(text.rstrip())
                if text.startswith("FAILED:"):
                    errors.append(text[len("FAILED: "):].rstrip())
    out.append("")
    out.append(f"{'file':<{width}}  {'lines':>15}  {'branches':>15}")
    for source, line_hit, line_total, branch_hit, branch_total in rows + [
            ("total",) + tuple(totals)]:
        if source == "total":
            out.append("-" * (width + 34))
        out.append(f"{source:<{width}}  {line_hit:>5}/{line_total:<5}{percent(line_hit, line_total):5.1f}%"
                   f"  {branch_hit:>5}/{branch_total:<5}{percent(branch_hit, branch_total):5.1f}%")
    # A file without a single point is structural when it has no always block (instances and
    # continuous assignments only); otherwise no coverage run built it and it was not measured.
    for source in structural:
        if any("always" in text.split("//")[0].split() for text in source_text(source)):
            out.append(f"{source}: NOT MEASURED: no coverage run builds it (no line or branch point)")
            errors.append(f"{source} has always blocks but no coverage point: no coverage run builds it")
        else:
            out.append(f"{source}: no line or branch point (instances and continuous assignments only)")
    out.append("")
    out.append(f"excluded ({args.exclusions}): {len(excluded_lines)} lines, "
               f"{len(excluded_branches)} branches")
    for source, line, arm, reason, _ in exclusions:
        out.append(f"  {source}:{line}{':' + arm if arm else ''}  {reason}")

    # Each cover property of a listed file must fall to exactly one listed point; a point's hits
    # are summed over the builds and testbenches it was reached in.
    plan_sources = {source for source, _ in plan_points}
    plan_hits = dict.fromkeys(plan_points)
    unlisted = []
    for (source, name), hits in named_points.items():
        if source not in plan_sources:
            continue
        matched = [point for point in plan_points
                   if point[0] == source and names_point(point[1], name)]
        if len(matched) == 1:
            plan_hits[matched[0]] = (plan_hits[matched[0]] or 0) + hits
            continue
        if matched:
            unlisted.append(f"  {source} {name}: stands for more than one listed point")
            errors.append(f"cover property {name} ({source}) matches "
                          f"{', '.join(point[1] for point in matched)} in {args.cover_points}")
            continue
        combined = ""
        if "*" in name:
            combined = (" (a build held it at places its name no longer tells apart: "
                        "their hits are summed)")
        unlisted.append(f"  {source} {name}: a cover property not in the list{combined}")
        errors.append(f"cover property {name} ({source}) is not in {args.cover_points}{combined}")

    plan_reached = 0
    plan_missing = []
    for source, name in plan_points:
        hits = plan_hits[(source, name)]
        if hits is None:
            plan_missing.append(f"  {source} {name}: absent (no such cover property was built)")
            errors.append(f"test-plan cover point {name} ({source}) is absent")
        elif not hits:
            plan_missing.append(f"  {source} {name}: not reached")
            errors.append(f"test-plan cover point {name} ({source}) was never reached")
        else:
            plan_reached += 1
    out.append("")
    out.append(f"test-plan cover points ({args.cover_points}) reached: {plan_reached} of "
               f"{len(plan_points)}")
    out += plan_missing
    out += unlisted

    reached = sum(1 for hits in cover_points.values() if hits)
    out.append("")
    out.append(f"cover properties reached: {reached} of {len(cover_points)}")
    for (source, line, comment), hits in cover_points.items():
        out.append(f"  {source}:{line}  {hits:>9}  {comment}")
        if not hits:
            errors.append(f"cover property {source}:{line} was never reached")

    out.append("")
    out.append(f"lines not reached ({len(missed_lines)}):")
    for source, line in missed_lines:
        out.append(f"  {source}:{line}  {source_line(source, line)}")
    out.append(f"branches not taken ({len(missed_branches)}):")
    for source, (line, column, arm) in missed_branches:
        out.append(f"  {source}:{line} {arm} (column {column})  {source_line(source, line)}")

    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    if line_percent < args.min:
        errors.append(f"line coverage {line_percent:.1f}% is below {args.min:g}%")
    if branch_percent < args.min:
        errors.append(f"branch coverage {branch_percent:.1f}% is below {args.min:g}%")
    out.append("")
    out += [f"error: {text}" for text in errors]
    out.append(f"coverage: {'FAILED' if errors else 'PASSED'}: lines {line_percent:.1f}%, "
               f"branches {branch_percent:.1f}% (minimum {args.min:g}%), "
               f"test-plan points {plan_reached} of {len(plan_points)}, "
               f"cover properties {reached} of {len(cover_points)}")
    print("\n".join(out))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
