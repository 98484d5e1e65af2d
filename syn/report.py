#!/usr/bin/env python3
"""Print cell counts per unit and the slow-corner timing of one synthesis run."""
import re
import sys

SECTIONS = ["unbuffered", "setup", "units", "worst_paths", "hold", "unbuffered_details",
            "details", "end"]


def fail(message):
    print(f"report: {message}", file=sys.stderr)
    sys.exit(1)


def read_hierarchy(path):
    """Cell rows of the design hierarchy and the macro counts below it."""
    with open(path, encoding="utf-8") as stat:
        lines = stat.read().splitlines()
    try:
        start = lines.index("=== design hierarchy ===")
    except ValueError:
        fail(f"{path} has no design hierarchy section")
    rows = []
    macros = {}
    in_counts = False
    in_types = False
    for line in lines[start + 1 :]:
        if "Count including submodules" in line:
            if rows:
                in_types = True
            in_counts = True
            continue
        if not in_counts or re.fullmatch(r"\s*\|.*", line):
            continue
        fields = line.split()
        if not fields:
            if rows and not in_types:
                in_counts = False
            continue
        if in_types:
            if len(fields) == 3 and fields[2].startswith("fake"):
                macros[fields[2]] = int(fields[0])
            continue
        if len(fields) != 3 or not fields[0].isdigit():
            fail(f"{path}: cannot parse hierarchy line '{line.strip()}'")
        rows.append((fields[2], int(fields[0])))
    if not rows:
        fail(f"{path}: empty design hierarchy")
    return rows, macros


def read_timing(path):
    with open(path, encoding="utf-8") as report:
        lines = report.read().splitlines()
    sections = {}
    current = None
    for line in lines:
        if line.startswith("SECTION "):
            current = line.split()[1]
            sections[current] = []
        elif current is not None:
            sections[current].append(line)
    for name in SECTIONS:
        if name not in sections:
            fail(f"{path}: section {name} is missing")

    def figures(name, keys, lines=None):
        values = {}
        for line in sections[name] if lines is None else lines:
            fields = line.split()
            if len(fields) != 2 or fields[0] not in keys:
                fail(f"{path}: cannot parse '{line}' in section {name}")
            try:
                values[fields[0]] = float(fields[1])
            except ValueError:
                if fields[1] != "none":
                    fail(f"{path}: cannot parse '{line}' in section {name}")
                values[fields[0]] = None
        if set(values) != set(keys):
            fail(f"{path}: section {name} lacks {sorted(set(keys) - set(values))}")
        return values

    setup = figures(
        "setup",
        [
            "worst_slack",
            "internal_worst_slack",
            "port_worst_slack",
            "tns",
            "failing_endpoints",
            "endpoints",
        ],
    )
    hold = figures("hold", ["worst_slack", "failing_endpoints"])

    # before fanout buffering: two figures, then the worst paths
    unbuffered_pattern = re.compile(r"path (-?[\d.]+) depth (\d+) from (\S+) to (\S+)$")
    unbuffered_paths = []
    for line in sections["unbuffered"][2:]:
        match = unbuffered_pattern.match(line)
        if not match:
            fail(f"{path}: cannot parse unbuffered path line '{line}'")
        unbuffered_paths.append((float(match[1]), int(match[2]), match[3], match[4]))
    unbuffered = figures("unbuffered", ["worst_slack", "failing_endpoints"],
                         sections["unbuffered"][:2])
    if not unbuffered_paths:
        fail(f"{path}: no path before fanout buffering")
    if not any("slack" in line for line in sections["unbuffered_details"]):
        fail(f"{path}: unbuffered path details carry no slack")

    unit_pattern = re.compile(
        r"unit (\S+) worst_slack (-?[\d.]+) endpoints (\d+) failing (\d+) "
        r"depth (\d+) from (\S+) to (\S+)$"
    )
    slacks = []
    for line in sections["units"]:
        match = unit_pattern.match(line)
        if not match:
            fail(f"{path}: cannot parse unit line '{line}'")
        slacks.append(
            (match[1], float(match[2]), int(match[3]), int(match[4]), int(match[5]),
             match[6], match[7])
        )
    path_pattern = re.compile(
        r"path (-?[\d.]+) depth (\d+) (internal|port) from (\S+) to (\S+)$"
    )
    paths = []
    for line in sections["worst_paths"]:
        match = path_pattern.match(line)
        if not match:
            fail(f"{path}: cannot parse path line '{line}'")
        paths.append((float(match[1]), int(match[2]), match[3], match[4], match[5]))
    if not slacks or not paths:
        fail(f"{path}: no unit or path figures")
    if not any("slack" in line for line in sections["details"]):
        fail(f"{path}: path details carry no slack")
    return setup, hold, unbuffered, unbuffered_paths, slacks, paths


def figure(slack):
    return "no path" if slack is None else f"{slack:.1f} ps"


def main():
    if len(sys.argv) != 3:
        fail("usage: report.py SYNTH_STAT STA_REPORT")
    hierarchy, macros = read_hierarchy(sys.argv[1])
    setup, hold, unbuffered, unbuffered_paths, slacks, paths = read_timing(sys.argv[2])

    # The hierarchy lists the total of the top and the own cells of every
    # kept module below it, so a unit adds up its own path and those below.
    top, total = hierarchy[0]
    kept = {}
    for name, count in hierarchy[1:]:
        module, _, instance = name.partition("$")
        kept[instance.removeprefix(top + ".")] = (module, count)
    units = [
        path for path in kept if not any(path.startswith(other + ".") for other in kept)
    ]
    print(f"CELLS {top} {total}")
    unit_sum = 0
    for path in sorted(units):
        module, count = kept[path]
        count += sum(own for other, (_, own) in kept.items() if other.startswith(path + "."))
        unit_sum += count
        print(f"CELLS {path} {count} ({module})")
    print(f"CELLS {top} outside kept modules {total - unit_sum}")
    for name, count in sorted(macros.items()):
        print(f"MACROS {name} {count}")

    print(f"UNBUFFERED worst slack {unbuffered['worst_slack']:.1f} ps before "
          f"repair_design -pre_placement, "
          f"{int(unbuffered['failing_endpoints'])} endpoints failing")
    if unbuffered["worst_slack"] < 0:
        for slack, depth, start, end in unbuffered_paths:
            if slack < 0:
                print(f"UNBUFFERED PATH {slack:.1f} ps depth {depth} {start} -> {end}")
    print(f"SETUP worst slack {setup['worst_slack']:.1f} ps after "
          f"repair_design -pre_placement, "
          f"TNS {setup['tns']:.1f} ps, "
          f"{int(setup['failing_endpoints'])} of {int(setup['endpoints'])} endpoints failing")
    print(f"SETUP between registers {figure(setup['internal_worst_slack'])}, "
          f"from or to ports {figure(setup['port_worst_slack'])}")
    for unit, slack, ends, failing, depth, start, end in sorted(slacks, key=lambda row: row[1]):
        print(f"UNIT {unit} worst slack {slack:.1f} ps, {failing} of {ends} endpoints failing, "
              f"depth {depth} {start} -> {end}")
    for slack, depth, kind, start, end in paths:
        print(f"PATH {slack:.1f} ps depth {depth} {kind} {start} -> {end}")
    print(f"HOLD worst slack {hold['worst_slack']:.1f} ps (ideal clocks), "
          f"{int(hold['failing_endpoints'])} endpoints failing")

    if setup["worst_slack"] < 0:
        print(f"TIMING FAILED: worst setup slack {setup['worst_slack']:.1f} ps")
        sys.exit(2)
    print("TIMING MET at the slow corner")


if __name__ == "__main__":
    main()
