#!/usr/bin/env python3
"""Reads the layout flow's reports and prints each figure with its configuration and corner.

usage: report.py synth|pnr WORK_DIR TREE CONFIG...   (WORK_DIR/<config> is one flow's WORK_HOME)
       report.py source|recheck WORK_DIR TREE CONFIG   (at a step's start and end)
Each configuration's top and nickname come from WORK_DIR/<config>/values.txt, the flow's own
values written at the step's start. TREE is the tree whose rtl/ the flow reads; the constraints and
settings are flow/ of the working folder. At a step's start, source writes source.txt (both
commits, hashes of every file read, the configuration's variables as the flow saw them);
recheck at its end fails if a hashed file changed. A missing report, an unparsed line, a
failed step or a figure out of bounds is a failure; a build whose sources are not TREE's and
this folder's, or whose variables were set from outside, is reported, not failed.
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
    """The flow's DESIGN_NAME and DESIGN_NICKNAME of a configuration as its step saw them, or None."""
    values = flow_values(config, work)
    if values is None:
        return None
    for key in ("DESIGN_NAME", "DESIGN_NICKNAME"):
        if key not in values:
            fail(config, f"no {key} in {work}/values.txt")
            return None
    return values["DESIGN_NAME"][1], values["DESIGN_NICKNAME"][1]


def rtl_files(config, tree):
    """The block's RTL as the flow reads it: rtl/<top>.f's lines that flow/common.mk's grep
    takes, then every header they include, nested includes too. (top, [path]) or None."""
    text = read(config, f"flow/{config}/config.mk")
    top = re.search(r"^export DESIGN_NAME = (\w+)$", text or "", re.M)
    if top is None:
        fail(config, f"no DESIGN_NAME in flow/{config}/config.mk")
        return None
    top = top.group(1)
    file_list = read(config, f"{tree}/rtl/{top}.f")
    if file_list is None:
        return None
    rtl = [line for line in file_list.split("\n") if re.fullmatch(r"rtl/.*\.v", line)]
    for path in rtl:
        for header in re.findall(r'^\s*`include "(\S+)"', read(config, f"{tree}/{path}") or "", re.M):
            if f"rtl/{header}" not in rtl:
                rtl.append(f"rtl/{header}")
    return top, rtl


def sources(config, tree):
    """{group: [(name, sha256)]} of what a configuration's flow reads: RTL from TREE, the
    constraint file and the settings from flow/ of the working folder."""
    found = rtl_files(config, tree)
    if found is None:
        return None
    top, rtl = found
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
                return None
    return hashed


def group_hash(files):
    return hashlib.sha256("".join(f"{digest}  {name}\n" for name, digest in files).encode()).hexdigest()


def commit(tree, folder):
    """The commit of the git work tree whose top is TREE, '+modified' when TREE/folder differs
    from it; or why there is none. Takes no index lock."""
    def git(*args):
        return subprocess.run(["git", "--no-optional-locks", "-C", tree, *args], capture_output=True,
                              text=True, check=True).stdout.strip()
    try:
        top = git("rev-parse", "--show-toplevel")
    except (OSError, subprocess.CalledProcessError):
        return "none (not a git work tree)"
    if os.path.realpath(top) != os.path.realpath(tree):
        return "none (inside the git work tree of another folder)"
    try:
        head = git("rev-parse", "HEAD")
        dirty = git("status", "--porcelain", "--", folder)
    except (OSError, subprocess.CalledProcessError) as error:
        return f"none (git failed: {error})".replace("\n", " ")
    return head + ("+modified" if dirty else "")


def flow_values(config, work):
    """{name: (origin, value)} of the configuration's own variables as the flow saw them
    (values.txt: the flow's print-APRON_ORIGINS and print-<name> lines)."""
    text = read(config, f"{work}/values.txt")
    if text is None:
        return None
    printed = {}
    for line in text.splitlines():
        match = re.fullmatch(r"(\w+): ?(.*)", line)
        if not match:
            fail(config, f"unparsed line in {work}/values.txt: {line!r}")
            return None
        printed[match.group(1)] = match.group(2).strip()
    values = {}
    for item in printed.get("APRON_ORIGINS", "").split():
        name, _, origin = item.partition(":")
        if name not in printed or not origin:
            fail(config, f"no value of {name} in {work}/values.txt")
            return None
        values[name] = (origin, printed[name])
    if not values:
        fail(config, f"no APRON_ORIGINS in {work}/values.txt")
        return None
    return values


def write_source(config, work, tree):
    """source.txt: the commits, hashes and variables that this step reads; the flow's own
    file lists must be the ones hashed."""
    hashed = sources(config, tree)
    values = flow_values(config, work)
    if hashed is None or values is None:
        return
    rtl = {f"{tree}/{name}" for name, _ in hashed["rtl"] if name.endswith(".v")}
    if set(values.get("VERILOG_FILES", ("", ""))[1].split()) != rtl:
        fail(config, "the flow's VERILOG_FILES are not the files hashed")
    sdc = os.path.abspath(hashed["sdc"][0][0])
    if values.get("SDC_FILE", ("", ""))[1] != sdc:
        fail(config, f"the flow's SDC_FILE is not {sdc}")
    if failures:
        return
    with open(f"{work}/source.txt", "w") as handle:
        handle.write(f"rtl_commit {commit(tree, 'rtl')}\n")
        handle.write(f"settings_commit {commit(os.getcwd(), 'flow')}\n")
        for group, files in hashed.items():
            handle.write(f"{group}_sha256 {group_hash(files)}\n")
        for name, (origin, value) in sorted(values.items()):
            handle.write(f"value {name} {origin} {value}\n")
        for group, files in hashed.items():
            for name, digest in files:
                handle.write(f"file {group} {digest} {name}\n")


def recorded_source(config, work):
    """{key: value} of source.txt's commit and hash lines, and its overridden variables."""
    path = f"{work}/source.txt"
    text = read(config, path)
    if text is None:
        return None, []
    recorded, overrides = {}, []
    for line in text.splitlines():
        match = re.fullmatch(r"(rtl_commit|settings_commit) (.+)|(rtl|sdc|settings)_sha256 ([0-9a-f]{64})"
                             r"|value (\w+) (\w+) ?(.*)|file \w+ [0-9a-f]{64} \S+", line)
        if not match:
            fail(config, f"unparsed line in {path}: {line!r}")
        elif match.group(1):
            recorded[match.group(1)] = match.group(2)
        elif match.group(3):
            recorded[match.group(3)] = match.group(4)
        elif match.group(5) and match.group(6) not in ("file", "override"):
            overrides.append(f"{match.group(5)}={match.group(7)} ({match.group(6).replace('_', ' ')})")
    for key in ("rtl_commit", "settings_commit", "rtl", "sdc", "settings"):
        if key not in recorded:
            fail(config, f"no {key} in {path}")
            return None, []
    return recorded, overrides


def recheck_source(config, work, tree):
    """At the end of a step: the files hashed at its start are unchanged."""
    recorded, _ = recorded_source(config, work)
    hashed = sources(config, tree)
    if recorded is None or hashed is None:
        return
    for group in ("rtl", "sdc", "settings"):
        if recorded[group] != group_hash(hashed[group]):
            fail(config, f"the {group} files changed while the step ran")


def check_source(stage, config, work, tree):
    """Prints the commits and hashes that the build recorded, whether TREE's RTL and this
    folder's flow/ match them, and any variable not set by the configuration's files.
    Returns True when everything matches."""
    recorded, overrides = recorded_source(config, work)
    if recorded is None:
        return True
    hashed = sources(config, tree)
    print(f"{stage} {config}: read RTL of commit {recorded['rtl_commit']}, "
          f"settings of commit {recorded['settings_commit']}")
    same_all = not overrides
    for group, where in (("rtl", tree), ("sdc", "./flow"), ("settings", "./flow")):
        same = hashed is not None and recorded[group] == group_hash(hashed[group])
        same_all = same_all and same
        print(f"{stage} {config}: {group}_sha256 {recorded[group]} ({'same as' if same else 'differs from'} {where})")
    for override in overrides:
        print(f"{stage} {config}: variable set outside the configuration's files: {override}")
    return same_all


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
    if len(sys.argv) < 5 or sys.argv[1] not in ("synth", "pnr", "source", "recheck"):
        sys.exit(__doc__)
    stage, work_dir, tree = sys.argv[1], sys.argv[2], sys.argv[3]
    if stage in ("source", "recheck"):
        config = sys.argv[4]
        (write_source if stage == "source" else recheck_source)(config, f"{work_dir}/{config}", tree)
        sys.exit(1 if failures else 0)
    others = []
    for config in sys.argv[4:]:
        work = f"{work_dir}/{config}"
        if not check_source(stage, config, work, tree):
            others.append(config)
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
    if others:
        print(f"{stage}: read files or variables other than these for {' '.join(others)} (above)")
    print(f"{stage}: {'FAILED, ' + str(len(failures)) + ' problem(s)' if failures else 'all figures read, all checks met'}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
