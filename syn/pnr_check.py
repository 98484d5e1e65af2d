#!/usr/bin/env python3
"""Read the flow's reports of each laid out design and fail on any miss."""
import json
import re
import subprocess
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "pnr"
CORNERS = ["WC", "BC"]
CHECKS = ["setup", "hold", "recovery", "removal"]
ROOT = Path(__file__).resolve().parent.parent
LAYOUT_FILES = ["syn/config.mk", "syn/constraint.sdc", "syn/pnr_corners.tcl",
                "syn/pnr_port_clocks.tcl", "syn/pnr_grt_hold.tcl", "rtl/hk_pkg.sv",
                "rtl/hk_assert.svh"]


class Miss(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise Miss(f"{path} is missing")
    return path.read_text(encoding="utf-8").splitlines()


def read_json(path, keys):
    if not path.is_file():
        raise Miss(f"{path} is missing")
    metrics = json.loads(path.read_text(encoding="utf-8"))
    for key in keys:
        if key not in metrics:
            raise Miss(f"{path} has no {key}")
    return metrics


def read_source(path):
    source = {}
    for line in read_lines(path):
        key, _, value = line.partition(" ")
        if key not in ("commit", "modified", "defines") or not value:
            raise Miss(f"{path}: cannot parse '{line}'")
        source[key] = value
    if len(source) != 3:
        raise Miss(f"{path}: commit, modified or defines missing")
    return source


def design_modules(design):
    """Follow the instances of rtl/ from the design down, one module per file."""
    instance = re.compile(r"^\s*(hk_\w+)\s*(?:#\s*\(|\w+\s*\()", re.MULTILINE)
    modules = set()
    pending = [design]
    while pending:
        module = pending.pop()
        if module in modules:
            continue
        modules.add(module)
        path = ROOT / "rtl" / f"{module}.sv"
        if not path.is_file():
            raise Miss(f"{design}: rtl/{module}.sv is missing")
        pending.extend(instance.findall(path.read_text(encoding="utf-8")))
    return modules


def expected_defines(design):
    """Take the layout defines of a design from the Makefile."""
    for line in read_lines(ROOT / "Makefile"):
        key, _, value = line.partition(":=")
        if key.strip() == f"PNR_DEFINES_{design}":
            return value.strip()
    return "none"


def check_source(source, design, modules):
    """Fail a layout of other defines, of local changes or of files changed since."""
    if source["defines"] != expected_defines(design):
        raise Miss(f"{design}: laid out with defines '{source['defines']}', "
                   f"the Makefile gives '{expected_defines(design)}'")
    if source["modified"] != "0":
        raise Miss(f"{design}: laid out with local changes")
    files = LAYOUT_FILES + [f"rtl/{module}.sv" for module in sorted(modules)]
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "--quiet", source["commit"], "HEAD",
                           "--", *files], capture_output=True, text=True, check=False)
    if diff.returncode == 1:
        raise Miss(f"{design}: its files changed since the layout's commit {source['commit'][:10]}")
    if diff.returncode != 0:
        raise Miss(f"{design}: git cannot compare commit {source['commit'][:10]}: "
                   f"{diff.stderr.strip()}")


def read_cells(path, design):
    lines = read_lines(path)
    sections = [line for line in lines if line.startswith("=== ")]
    if "=== design hierarchy ===" in sections:
        start = lines.index("=== design hierarchy ===")
        for line in lines[start + 1 :]:
            fields = line.split()
            if len(fields) == 3 and fields[2] == design and fields[0].isdigit():
                return int(fields[0])
        raise Miss(f"{path}: no cell count for {design}")
    # A design without submodules has its own section only.
    if sections != [f"=== {design} ==="]:
        raise Miss(f"{path} has no design hierarchy section")
    start = lines.index(sections[0])
    for line in lines[start + 1 :]:
        fields = line.split()
        if len(fields) == 3 and fields[2] == "cells" and fields[0].isdigit():
            return int(fields[0])
    raise Miss(f"{path}: no cell count for {design}")


def read_corners(path):
    pattern = re.compile(
        r"corner (\S+) (setup|hold|recovery|removal) worst_slack (-?[\d.]+) failing_endpoints (\d+)$"
    )
    slacks = {}
    for line in read_lines(path):
        if not line.startswith("corner "):
            continue
        match = pattern.match(line)
        if not match:
            raise Miss(f"{path}: cannot parse '{line}'")
        key = (match[1], match[2])
        if key in slacks:
            raise Miss(f"{path}: {match[2]} at corner {match[1]} given twice")
        slacks[key] = (match[3], int(match[4]))
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise Miss(f"{path}: no {check} slack at corner {corner}")
    return slacks


def read_drc(path):
    """Count the violations that the detailed router wrote."""
    count = 0
    for line in read_lines(path):
        if line.startswith("violation type"):
            count += 1
        elif line and not line.startswith((" ", "\t")):
            raise Miss(f"{path}: cannot parse '{line}'")
    return count


def read_elapsed(path):
    """Add up the step times of the flow's elapsed table."""
    total = 0
    steps = 0
    for line in read_lines(path):
        fields = line.split()
        if not fields or fields[0] == "Log" or (len(fields) == 1 and "/" in fields[0]):
            continue
        if fields[0] == "Total":
            if not fields[1].isdigit():
                raise Miss(f"{path}: cannot parse '{line}'")
            return int(fields[1]), steps
        if len(fields) < 3 or not fields[1].isdigit():
            raise Miss(f"{path}: cannot parse '{line}'")
        total += int(fields[1])
        steps += 1
    raise Miss(f"{path} has no total")


def check_design(work, design):
    base = work / design
    logs = base / "logs" / PLATFORM / design / VARIANT
    reports = base / "reports" / PLATFORM / design / VARIANT
    source = read_source(base / "source.txt")
    check_source(source, design, design_modules(design))
    cells = read_cells(reports / "synth_stat.txt", design)
    floorplan = read_json(logs / "2_1_floorplan.json", ["floorplan__design__core__area"])
    route = read_json(
        logs / "5_2_route.json",
        ["detailedroute__route__net", "detailedroute__route__drc_errors"],
    )
    final = read_json(logs / "6_report.json", ["finish__design__instance__count__stdcell"])
    drc = read_drc(reports / "5_route_drc.rpt")
    if drc != route["detailedroute__route__drc_errors"]:
        raise Miss(f"{design}: DRC report has {drc} violations, route metrics "
                   f"{route['detailedroute__route__drc_errors']}")
    # The flow stops on an unrouted design, so the finish report shows every
    # net routed. The log is read as well.
    for line in read_lines(logs / "5_2_route.log"):
        if "unrouted" in line.lower():
            raise Miss(f"{design}: {line.strip()}")
    slacks = read_corners(reports / "6_corners.rpt")
    seconds, steps = read_elapsed(base / "elapsed.txt")

    misses = []
    if drc:
        misses.append(f"{drc} router DRC violations")
    for (corner, check), (slack, failing) in sorted(slacks.items()):
        if slack.startswith("-") or failing:
            misses.append(f"{check} slack {slack} ps at {corner}, "
                          f"{failing} endpoints failing")
    return {
        "design": design,
        "defines": source["defines"],
        "commit": source["commit"][:10],
        "cells": cells,
        "stdcells": int(final["finish__design__instance__count__stdcell"]),
        "area": float(floorplan["floorplan__design__core__area"]),
        "slacks": slacks,
        "nets": int(route["detailedroute__route__net"]),
        "drc": drc,
        "seconds": seconds,
        "misses": misses,
    }


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_check.py WORK_DIR DESIGN...", file=sys.stderr)
        sys.exit(1)
    work = Path(sys.argv[1])
    failed = False
    print("| Design | Defines | Cells | Core area (um^2) | "
          + " | ".join(f"{corner} {check}" for corner in CORNERS for check in CHECKS)
          + " | Routed nets | DRC | Wall time | Commit |")
    print("|---" * (8 + len(CORNERS) * len(CHECKS)) + "|")
    for design in sys.argv[2:]:
        try:
            row = check_design(work, design)
        except (Miss, ValueError, json.JSONDecodeError) as error:
            print(f"| {design} | not finished: {error} |")
            failed = True
            continue
        slack = row["slacks"]
        minutes, seconds = divmod(row["seconds"], 60)
        print(f"| {row['design']} | {row['defines']} | {row['cells']:,} "
              f"({row['stdcells']:,} placed) | {row['area']:,.0f} "
              + " ".join(f"| {float(slack[(corner, check)][0]):.1f} ps"
                         for corner in CORNERS for check in CHECKS)
              + f" | {row['nets']:,} | {row['drc']} | {minutes} min {seconds} s "
              f"| {row['commit']} |")
        for miss in row["misses"]:
            print(f"MISS {design}: {miss}")
            failed = True
    if failed:
        print("LAYOUT FAILED")
        sys.exit(1)
    print("LAYOUT MET for every design")


if __name__ == "__main__":
    main()
