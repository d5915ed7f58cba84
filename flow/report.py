#!/usr/bin/env python3
"""Reads the layout flow's reports and prints each figure with its configuration and corner.

usage: report.py synth|pnr WORK_DIR TREE CONFIG...   (WORK_DIR/<config> is one flow's WORK_HOME)
       report.py source WORK_DIR TREE CONFIG           (before a step: what it reads, source.txt)
Each configuration's top and nickname come from WORK_DIR/<config>/design.txt, the flow's own
values written by the step. TREE is the tree whose rtl/ the flow reads; the settings are
flow/ of the working folder. A missing report, an unparsed line, a failed step or a figure
out of bounds is a failure; a build whose sources differ from TREE's is reported, not failed.
"""
import hashlib
import json
import os
import re
import subprocess
import sys

CORNERS = ("slow", "fast")
failures = []


def fail(config, what):
    failures.append(f"{config}: {what}")
    print(f"FAIL {config}: {what}")


def read(config, path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        fail(config, f"missing report {path}")
        return None


def figures(config, path, pattern):
    """Every line of a key-value report must match pattern; returns {key or (key, corner): value}."""
    text = read(config, path)
    values = {}
    if text is None:
        return values
    for line in text.splitlines():
        match = re.fullmatch(pattern, line.strip())
        if not match:
            fail(config, f"unparsed line in {path}: {line!r}")
            continue
        key, corner, value = match.group("key"), match.group("corner"), match.group("value")
        values[(key, corner) if corner else key] = float(value)
    return values


def need(config, values, key, path):
    if key not in values:
        fail(config, f"no {key} in {path}")
        return None
    return values[key]


def step_passed(config, work, step):
    status = read(config, f"{work}/{step}.status")
    if status is not None and status.strip() != "PASS":
        fail(config, f"flow step {step} failed (log {work}/{step}.log)")


def check_setup_clean(config, path):
    text = read(config, path)
    if text is not None and text.strip():
        fail(config, f"unconstrained ports or end points, see {path}")


def design(config, work):
    """The flow's DESIGN_NAME and DESIGN_NICKNAME of a configuration, or None."""
    path = f"{work}/design.txt"
    text = read(config, path)
    values = {}
    if text is None:
        return None
    for line in text.splitlines():
        match = re.fullmatch(r"(DESIGN_NAME|DESIGN_NICKNAME): (\w+)", line.strip())
        if not match:
            fail(config, f"unparsed line in {path}: {line!r}")
            continue
        values[match.group(1)] = match.group(2)
    for key in ("DESIGN_NAME", "DESIGN_NICKNAME"):
        if key not in values:
            fail(config, f"no {key} in {path}")
            return None
    return values["DESIGN_NAME"], values["DESIGN_NICKNAME"]


def sources(config, tree):
    """{group: [(path, sha256)]} of what a configuration's flow reads: its top's RTL files from
    TREE/rtl/<top>.f with the headers they include, its constraint file, and its settings."""
    text = read(config, f"flow/{config}/config.mk")
    top = re.search(r"^export DESIGN_NAME = (\w+)$", text or "", re.M)
    if top is None:
        fail(config, f"no DESIGN_NAME in flow/{config}/config.mk")
        return None
    top = top.group(1)
    file_list = read(config, f"{tree}/rtl/{top}.f") or ""
    rtl = [line.strip() for line in file_list.splitlines() if re.fullmatch(r"rtl/\S+\.v", line.strip())]
    for path in list(rtl):
        for header in re.findall(r'^\s*`include "(\S+)"', read(config, f"{tree}/{path}") or "", re.M):
            if f"rtl/{header}" not in rtl:
                rtl.append(f"rtl/{header}")
    groups = {"rtl": [(path, f"{tree}/{path}") for path in sorted(rtl)],
              "sdc": [(f"flow/{top}.sdc", f"flow/{top}.sdc")],
              "settings": [(path, path) for path in (f"flow/{config}/config.mk", "flow/common.mk",
                                                    "flow/signoff_report.tcl", "flow/prelayout_sta.tcl")]}
    hashed = {}
    for group, files in groups.items():
        hashed[group] = []
        for name, path in files:
            try:
                with open(path, "rb") as handle:
                    hashed[group].append((name, hashlib.sha256(handle.read()).hexdigest()))
            except OSError:
                fail(config, f"missing source {path}")
    return hashed


def group_hash(files):
    return hashlib.sha256("".join(f"{digest}  {name}\n" for name, digest in files).encode()).hexdigest()


def commit(tree):
    """TREE's commit, with '+modified' when its rtl/ or flow/ differ from it."""
    try:
        head = subprocess.run(["git", "-C", tree, "rev-parse", "HEAD"], capture_output=True,
                              text=True, check=True).stdout.strip()
        dirty = subprocess.run(["git", "-C", tree, "status", "--porcelain", "--", "rtl", "flow"],
                               capture_output=True, text=True, check=True).stdout.strip()
    except (OSError, subprocess.CalledProcessError):
        return "none (not a git work tree)"
    return head + ("+modified" if dirty else "")


def write_source(config, work, tree):
    hashed = sources(config, tree)
    if hashed is None or failures:
        return
    os.makedirs(work, exist_ok=True)
    with open(f"{work}/source.txt", "w") as handle:
        handle.write(f"commit {commit(tree)}\n")
        for group, files in hashed.items():
            handle.write(f"{group}_sha256 {group_hash(files)}\n")
        for group, files in hashed.items():
            for name, digest in files:
                handle.write(f"file {group} {digest} {name}\n")


def check_source(stage, config, work, tree):
    """Prints the commit and hashes that the build recorded, and whether TREE's match them."""
    path = f"{work}/source.txt"
    text = read(config, path)
    if text is None:
        return
    recorded = {}
    for line in text.splitlines():
        match = re.fullmatch(r"(commit) (\S+(?: \(not a git work tree\))?)|(\w+_sha256) ([0-9a-f]{64})"
                             r"|file \w+ [0-9a-f]{64} \S+", line.strip())
        if not match:
            fail(config, f"unparsed line in {path}: {line!r}")
        elif match.group(1):
            recorded["commit"] = match.group(2)
        elif match.group(3):
            recorded[match.group(3)] = match.group(4)
    hashed = sources(config, tree)
    if "commit" not in recorded:
        fail(config, f"no commit in {path}")
    else:
        print(f"{stage} {config}: read commit {recorded['commit']}")
    for group in ("rtl", "sdc", "settings"):
        key = f"{group}_sha256"
        if key not in recorded:
            fail(config, f"no {key} in {path}")
            continue
        same = hashed is not None and recorded[key] == group_hash(hashed[group])
        print(f"{stage} {config}: {key} {recorded[key]} ({'same as' if same else 'differs from'} {tree})")


def synth(config, work, reports, top):
    step_passed(config, work, "synth")
    stat_path = f"{reports}/synth_stat.txt"
    stat = read(config, stat_path)
    if stat is not None:
        cells = re.findall(r"^\s*(\d+)\s+\S+\s+cells\s*$", stat, re.M)
        area = re.findall(r"Chip area for module '\\" + re.escape(top) + r"':\s*([\d.]+)", stat)
        if cells and area:
            print(f"synth {config}: top {top}")
            print(f"synth {config}: cells {int(cells[-1])}")
            print(f"synth {config}: area_um2 {float(area[-1]):.1f}")
        else:
            fail(config, f"no cell count or area in {stat_path}")
    sta_path = f"{reports}/prelayout_sta.rpt"
    values = figures(config, sta_path,
                     r"(?P<key>setup_slack|setup_slack_buffered) (?P<corner>\w+) (?P<value>-?[\d.]+)")
    for corner in CORNERS:
        raw = need(config, values, ("setup_slack", corner), sta_path)
        buffered = need(config, values, ("setup_slack_buffered", corner), sta_path)
        if raw is not None:
            print(f"synth {config} {corner}: worst_setup_slack_ns {raw:.3f} (data pins, unbuffered)")
        if buffered is not None:
            print(f"synth {config} {corner}: worst_setup_slack_ns {buffered:.3f} (data pins, fanout buffered)")
    check_setup_clean(config, f"{reports}/prelayout_check_setup.rpt")


def pnr(config, work, reports, logs, top):
    step_passed(config, work, "pnr")
    print(f"pnr {config}: top {top}")
    signoff_path = f"{reports}/6_signoff.rpt"
    values = figures(config, signoff_path,
                     r"(?P<key>\w+?)(?: (?P<corner>slow|fast))? (?P<value>-?[\d.]+)")
    routed = need(config, values, "design_routed", signoff_path)
    if routed is not None:
        print(f"pnr {config}: every_net_routed {'yes' if routed == 1 else 'no'}")
        if routed != 1:
            fail(config, "unrouted nets")
    route_log_path = f"{logs}/5_2_route.log"
    route_log = read(config, route_log_path)
    if route_log is not None:
        counts = re.findall(r"Number of violations = (\d+)", route_log)
        if not counts:
            fail(config, f"no violation count in {route_log_path}")
        else:
            print(f"pnr {config}: router_drc_violations {int(counts[-1])}")
            if int(counts[-1]) != 0:
                fail(config, f"{counts[-1]} router DRC violations")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = need(config, values, (f"{kind}_slack", corner), signoff_path)
            if slack is not None:
                print(f"pnr {config} {corner}: worst_{kind}_slack_ns {slack:.3f}")
                if slack < 0:
                    fail(config, f"negative {kind} slack {slack:.3f} ns at {corner}")
    for key in ("max_slew_violations", "max_capacitance_violations", "max_fanout_violations"):
        count = need(config, values, key, signoff_path)
        if count is not None:
            print(f"pnr {config}: {key} {int(count)}")
    metrics_path = f"{logs}/6_report.json"
    text = read(config, metrics_path)
    if text is not None:
        try:
            metrics = json.loads(text)
        except ValueError:
            fail(config, f"unparsed metrics file {metrics_path}")
            metrics = {}
        for key, name in (("finish__design__instance__count__stdcell", "cells"),
                          ("finish__design__instance__area__stdcell", "cell_area_um2"),
                          ("finish__design__core__area", "core_area_um2"),
                          ("finish__design__instance__utilization", "utilization")):
            if key not in metrics:
                fail(config, f"no {key} in {metrics_path}")
            else:
                print(f"pnr {config}: {name} {metrics[key]}")
    check_setup_clean(config, f"{reports}/6_signoff_check_setup.rpt")


def main():
    if len(sys.argv) < 5 or sys.argv[1] not in ("synth", "pnr", "source"):
        sys.exit(__doc__)
    stage, work_dir, tree = sys.argv[1], sys.argv[2], sys.argv[3]
    if stage == "source":
        write_source(sys.argv[4], f"{work_dir}/{sys.argv[4]}", tree)
        sys.exit(1 if failures else 0)
    for config in sys.argv[4:]:
        work = f"{work_dir}/{config}"
        check_source(stage, config, work, tree)
        names = design(config, work)
        if names is None:
            step_passed(config, work, stage)
            continue
        top, nickname = names
        flow_dir = f"sky130hd/{nickname}/base"
        if stage == "synth":
            synth(config, work, f"{work}/reports/{flow_dir}", top)
        else:
            pnr(config, work, f"{work}/reports/{flow_dir}", f"{work}/logs/{flow_dir}", top)
    print(f"{stage}: {'FAILED, ' + str(len(failures)) + ' problem(s)' if failures else 'all figures read, all checks met'}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
