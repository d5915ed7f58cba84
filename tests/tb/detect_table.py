#!/usr/bin/env python3
"""Detection table over the per-run detection files of the top-level injection runs: per fault
kind the faults fired, those detected with the right class within two cycles and the rate, also
split by pipeline and by parameter set; the total against the target; the hard places; the
misses by the blind window they fall in and by reason; and every miss with its run, cycle and
reason.
Exits 1 on a missing or unparsed file, a run without a fired fault, a miss the specification
does not explain, or a total below the target."""

import argparse
import os
import re
import sys

TARGET = 98.0
FAULT = re.compile(r"^fault (\d+) kind=(\S+) class=(\S+) pin=(\d+) cycle=(-?\d+) detected=(-?\d+) "
                   r"pc=(0x[0-9a-f]+) places=(\S+) blind=(\S+) reason=(.*)$")
END = re.compile(r"^end fired=(\d+) detected=(\d+)$")
HEAD = re.compile(r"^detect v3 faults=(\d+) stages=([23]) sb_size=(\d+) sb_spare=(\d+)$")
# The blind windows a miss can fall in, as the detection files name them.
BLIND = {
    "untracked_mode": "untracked: in the gap or the fallback (STATUS.UNTRACKED)",
    "raw_paused": "RAW paused after an overrun, entries in the spare slots",
    "frozen": "FROZEN, not checking",
    "inactive": "monitor off or not armed",
    "masked": "class masked by MODE.CLASS_EN",
    "unknown_instr": "instruction unknown to the monitor (register index at or above NREGS)",
    "unexplained": "other: not explained by the specification",
}


def run_name(path, results):
    name = os.path.relpath(path, results) if results else path
    return name[:-len(".detect")] if name.endswith(".detect") else name


def parse(path):
    """The faults of one file, or an error text."""
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        return None, "missing (%s)" % error.strerror
    head = HEAD.match(lines[0]) if lines else None
    if not head:
        return None, "no header line"
    stages = int(head.group(2))
    faults = []
    for number, line in enumerate(lines[1:-1], start=2):
        match = FAULT.match(line)
        if not match:
            return None, "line %d unparsed: %s" % (number, line[:80])
        detected = int(match.group(6)) >= 0
        blind = match.group(9)
        if (blind == "-") != detected or (blind != "-" and blind not in BLIND):
            return None, "line %d: blind window '%s' with detected=%s" % (number, blind, match.group(6))
        faults.append({"kind": match.group(2), "class": match.group(3), "cycle": int(match.group(5)),
                       "detected": detected, "places": match.group(8), "blind": blind,
                       "reason": match.group(10), "pin": int(match.group(4)), "stages": stages,
                       "spare": int(head.group(4))})
    end = END.match(lines[-1]) if len(lines) > 1 else None
    if not end:
        return None, "no end line (the run stopped before its report)"
    if int(end.group(1)) != len(faults) or int(head.group(1)) != len(faults) or \
            int(end.group(2)) != sum(f["detected"] for f in faults):
        return None, "counts disagree with the fault lines"
    if not faults:
        return None, "no injected fault fired"
    return faults, None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--results", default="", help="results folder, for short run names")
    parser.add_argument("files", nargs="*")
    args = parser.parse_args()
    if not args.files:
        print("detection: no detection file was named")
        return 1
    kinds, pipes, places, configs, misses, errors = {}, {}, {}, {}, [], []
    for path in args.files:
        faults, error = parse(path)
        name = run_name(path, args.results)
        if error:
            errors.append("%s: %s" % (name, error))
            continue
        for fault in faults:
            row = kinds.setdefault(fault["kind"], [0, 0, fault["class"]])
            row[0] += 1
            row[1] += fault["detected"]
            cell = pipes.setdefault((fault["kind"], fault["stages"]), [0, 0])
            cell[0] += 1
            cell[1] += fault["detected"]
            cell = configs.setdefault((name.split("/")[1] if name.count("/") >= 2 else "-", fault["spare"]),
                                      [0, 0])
            cell[0] += 1
            cell[1] += fault["detected"]
            if fault["places"] != "-":
                for place in fault["places"].split(","):
                    cell = places.setdefault(place, [0, 0])
                    cell[0] += 1
                    cell[1] += fault["detected"]
            if not fault["detected"]:
                misses.append((name, fault))
    fired = sum(row[0] for row in kinds.values())
    detected = sum(row[1] for row in kinds.values())
    print("detection: %d runs, %d detection files unreadable" % (len(args.files), len(errors)))
    print("  %-18s %-10s %7s %9s %8s   (detected: the right class on violation_pulse within two cycles)" % (
        "fault kind", "class", "fired", "detected", "rate"))
    for kind in sorted(kinds):
        row = kinds[kind]
        print("  %-18s %-10s %7d %9d %7.1f%%" % (kind, row[2], row[0], row[1], 100.0 * row[1] / row[0]))
    rate = 100.0 * detected / fired if fired else 0.0
    verdict = "met" if fired and rate >= TARGET and not errors else "NOT MET"
    print("  %-29s %7d %9d %7.1f%%   target %.0f%%: %s" % ("total", fired, detected, rate, TARGET, verdict))
    print("  by pipeline:        %-26s %s" % ("two-stage", "three-stage"))
    for kind in sorted(kinds):
        text = ""
        for stages in (2, 3):
            cell = pipes.get((kind, stages))
            text += "  %-24s" % ("fired %5d, detected %5d" % tuple(cell) if cell else "-")
        print("    %-18s%s" % (kind, text.rstrip()))
    print("  by parameter set:")
    for config, spare in sorted(configs):
        cell = configs[(config, spare)]
        print("    %-18s SB_SPARE %d  fired %6d, detected %6d  %7.1f%%" % (
            config, spare, cell[0], cell[1], 100.0 * cell[1] / cell[0]))
    print("  hard places (a fault may be in several):")
    for place in sorted(places):
        cell = places[place]
        print("    %-26s fired %6d, detected %6d" % (place, cell[0], cell[1]))
    unexplained = sum(1 for _, fault in misses if fault["blind"] == "unexplained")
    print("  misses: %d (%d unexplained by the specification), by blind window:" % (len(misses), unexplained))
    windows = {}
    for _, fault in misses:
        windows[fault["blind"]] = windows.get(fault["blind"], 0) + 1
    for window in sorted(windows, key=lambda text: -windows[text]):
        print("    %6d  %-15s %s" % (windows[window], window, BLIND[window]))
    print("  misses by reason:")
    reasons = {}
    for _, fault in misses:
        reason = re.sub(r"cycle -?\d+", "cycle N", re.sub(r" \(raised [^)]*\)", "", fault["reason"]))
        reasons[reason] = reasons.get(reason, 0) + 1
    for reason in sorted(reasons, key=lambda text: -reasons[text]):
        print("    %6d  %s" % (reasons[reason], reason))
    print("  each miss:")
    for name, fault in misses:
        print("    %s cycle %d (core pin cycle %d) %s [%s] %s: %s" % (
            name, fault["cycle"], fault["pin"], fault["kind"], fault["places"], fault["blind"], fault["reason"]))
    for error in errors:
        print("  FAILED detection file %s" % error)
    if unexplained:
        print("  FAILED: %d misses the specification does not explain" % unexplained)
    return 0 if verdict == "met" and not unexplained else 1


if __name__ == "__main__":
    sys.exit(main())
