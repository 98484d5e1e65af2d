#!/usr/bin/env python3
"""Merge the tests' Verilator coverage and check lines, branches and cover points."""
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
UNITS = ["hk_ctl", "hk_snap", "hk_cov", "hk_cfma", "hk_chol", "hk_spec", "hk_sfu", "hk_iqc"]
BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
# checker code and guards that a unit test reaches only by forcing a register
# may be hit, a counter of the other kinds must read zero
KINDS = ("checker", "forced", "unreachable", "elaboration", "uncounted")
MAY_HIT = ("checker", "forced")
TARGET = 90.0
# Verilator counts lines and branches of procedural code only
PROCEDURAL = re.compile(r"^\s*(always(_ff|_comb|_latch)?|initial|final|function|task)\b", re.MULTILINE)


def tests(build):
    """Simulated tests of tests.list: known mark, and whether the data is current.

    The data is current when the run is newer than every file that Verilator
    read for the build (its dependency file), the bench's run options, the
    vectors and scripts/run_test.sh. A test BENCH_seedN runs the bench BENCH."""
    found = {}
    for line in (ROOT / "dv/tb/tests.list").read_text().splitlines():
        words = line.split("#", 1)[0].split()
        name = words[0] if words else ""
        bench = re.sub(r"_seed\d+$", "", name)
        if not words or (ROOT / f"dv/tb/tb_{bench}.cmd").exists():
            continue
        listed = subprocess.run(["bash", "scripts/run_test.sh", name], cwd=ROOT, text=True,
                                env=dict(os.environ, STEP="list"), capture_output=True)
        top = Path(listed.stdout.strip()).stem
        depends = ROOT / build / top / f"obj/V{top}__ver.d"
        result = ROOT / build / f"results/{name}.rc"
        data = ROOT / build / f"tb_{name}/coverage.dat"
        current = listed.returncode == 0 and depends.exists() and result.exists()
        if current:
            inputs = depends.read_text().split(":", 1)[1].replace("\\\n", " ").split()
            inputs += ["scripts/run_test.sh", f"{build}/vectors/done.stamp", f"dv/tb/tb_{bench}.args"]
            newest = max((ROOT / path).stat().st_mtime for path in inputs if (ROOT / path).exists())
            passed = result.read_text().strip() == "0"
            current = result.stat().st_mtime >= newest and (
                not passed or data.exists() and data.stat().st_mtime >= newest)
        found[name] = dict(known=words[1:2] == ["known"], current=current, result=result, data=data)
    return found


def read_points(path, failures):
    """Points of a coverage file as dictionaries, with the count under 'count'.

    Verilator writes a comment line, then one line C '<\\1key\\2value...>' COUNT
    per point, with every unprintable character of a value quoted as %XX. Any
    other line fails the run, because verilator_coverage would skip or misread
    it."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").split("\n"), 1):
        match = re.fullmatch(r"C '((?:\x01[^\x01\x02]+\x02[^\x01\x02]*)+)' (\d+)", line)
        if match:
            points.append(dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:]))
            points[-1]["count"] = int(match.group(2))
        elif line and not line.startswith("#"):
            failures.append(f"{path}:{number} is no coverage point: {line[:80]!r}")
    return points


def span(point):
    lines = set()
    for part in filter(None, point.get("S", "").split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def load_exclusions(failures):
    """Resolve each exclusion's anchor to one line range of its file."""
    rules = []
    table = (ROOT / "dv/coverage/exclusions.tsv").read_text().splitlines()
    for number, row in enumerate((line.split("\t") for line in table[1:] if line.strip()), 2):
        if len(row) != 6 or not row[5].strip():
            failures.append(f"exclusions line {number}: needs file, anchor, end, arms, kind and reason")
            continue
        file, anchor, end, arms, kind, reason = row
        text = (ROOT / file).read_text().splitlines() if (ROOT / file).exists() else []
        hits = [index for index, code in enumerate(text, 1) if anchor in code]
        if len(hits) != 1 or kind not in KINDS:
            failures.append(f"exclusions line {number}: anchor found {len(hits)} times in {file}, kind {kind}")
            continue
        # the range is a line count or runs to the next line holding the end text
        first = hits[0]
        ends = [index for index, code in enumerate(text, 1) if index > first and end in code]
        last = first + int(end) - 1 if end.isdigit() else (ends + [0])[0]
        if last < first or last > len(text):
            failures.append(f"exclusions line {number}: end {end} not found in {file}")
            continue
        rules.append(dict(file=file, lines=set(range(first, last + 1)), kind=kind,
                          arms=None if arms == "all" else set(arms.split(",")),
                          where=f"{file}:{first}-{last}", points=0, hits=0))
    return rules


def plan_points():
    """Cover point names of the test plan table in the verification document."""
    text = (ROOT / "doc/verification.rst").read_text().splitlines()
    names, inside = [], False
    for index, line in enumerate(text):
        if index + 1 < len(text) and re.fullmatch(r"[-~=^]{3,}", text[index + 1]):
            inside = line.strip() == "Cover points"
        elif inside and re.match(r"\s+\* - ``([\w.\[\]]+)``", line):
            names.append(re.match(r"\s+\* - ``([\w.\[\]]+)``", line).group(1))
    return names


def readme_waivers():
    """Cover points that a known issue of the README names, in a line beginning Cover point."""
    section = (ROOT / "README.md").read_text().partition("## Known issues")[2].split("\n## ", 1)[0]
    waivers = set()
    for bullet in re.split(r"\n- ", "\n" + section)[1:]:
        match = re.match(r"Cover points? ((?:`\w+`(?:, | and |, and )?)+) (.+)", " ".join(bullet.split()))
        if match:
            waivers.update(re.findall(r"`(\w+)`", match.group(1)))
    return waivers


def main():
    build = sys.argv[sys.argv.index("--build") + 1] if "--build" in sys.argv else "build"
    out = ROOT / build / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    failures = []

    # DATA OF THE TEST RUN
    names = tests(build)
    rerun = [name for name, test in names.items() if not test["current"]]
    if rerun:
        print(f"coverage: no current data for {' '.join(rerun)}, running them")
        subprocess.run(["bash", "scripts/run_tests.sh", *rerun], cwd=ROOT, env=dict(os.environ, BUILD=build))
        names.update(tests(build))
    inputs = []
    for name, test in names.items():
        if not test["result"].exists() or test["result"].read_text().strip() != "0":
            # a failing test may end before it writes its data
            print(f"coverage: test {name} failed, its data is left out")
            if not test["known"]:
                failures.append(f"test {name} failed")
        elif not test["current"] or not test["data"].exists():
            failures.append(f"test {name} left no current coverage data")
        else:
            inputs.append(str(test["data"]))
            read_points(test["data"], failures)
    merged = out / "merged.dat"
    merged.write_text("")
    if inputs:
        subprocess.run(["verilator_coverage", "--write", str(merged), *inputs], check=True)
        subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)],
                       check=True, capture_output=True)
    else:
        failures.append("no coverage data")

    # LINES AND BRANCHES OF rtl/
    code = {}
    covers = defaultdict(lambda: {"count": 0, "where": set()})
    for point in read_points(merged, failures):
        file = point.get("f", "")
        if point.get("t") in ("user", "covergroup"):
            if point["t"] == "covergroup":
                name = point.get("h", "")
            elif point.get("h", "").endswith("." + point.get("o", "")):
                name = point["o"]
            else:
                name = f"unnamed cover at {file}:{point.get('l')}"
                failures.append(f"{name} has no label")
            covers[name]["count"] += point["count"]
            covers[name]["where"].add(point.get("page", "").split("/", 1)[-1].split("__")[0])
        elif file.startswith("rtl/") and point.get("t") in ("line", "branch"):
            key = (file, int(point["l"]), point["n"], point["o"])
            code.setdefault(key, dict(point, count=0))["count"] += point["count"]

    rules = load_exclusions(failures)
    lines = defaultdict(lambda: [set(), set()])  # file: spanned lines, lines with a miss
    branches = defaultdict(lambda: [0, 0])
    missed = []
    for (file, line, _, kind), point in sorted(code.items()):
        lines_of = span(point)
        rule = next((rule for rule in rules if rule["file"] == file and (lines_of or {line}) <= rule["lines"]
                     and (rule["arms"] is None or kind in rule["arms"])), None)
        if rule:
            rule["points"] += 1
            rule["hits"] += point["count"]
            continue
        lines[file][0].update(lines_of)
        if point["count"] == 0:
            lines[file][1].update(lines_of)
            missed.append(f"{file}:{line} {kind}")
        if kind in BRANCH_KINDS:
            branches[file][0] += 1
            branches[file][1] += point["count"] > 0
    # A file of the design without points is reached by no passing test,
    # unless it holds no procedural code (hk_ctl.sv holds only instances and
    # assignments).
    counted = {file for file, *_ in code}
    for file in (word for word in (ROOT / "rtl/hk_rsp.f").read_text().split() if word.endswith(".sv")):
        if file in counted:
            continue
        text = (ROOT / file).read_text() if (ROOT / file).exists() else None
        if text is None:
            failures.append(f"{file} of rtl/hk_rsp.f does not exist")
        elif PROCEDURAL.search(re.sub(r"//.*", "", re.sub(r"/\*.*?\*/", "", text, flags=re.DOTALL))):
            failures.append(f"{file} has no coverage points, so no passing test reaches it")
        else:
            print(f"{file}: no procedural code, so no coverage points")
    for rule in rules:
        if rule["points"] == 0:
            failures.append(f"exclusion at {rule['where']} matches no coverage point")
        if rule["kind"] not in MAY_HIT and rule["hits"]:
            failures.append(f"exclusion at {rule['where']} is marked {rule['kind']} but was hit "
                            f"{rule['hits']} times")
        if rule["file"] not in lines:
            failures.append(f"exclusion at {rule['where']} takes the whole file")

    table = defaultdict(lambda: [0, 0, 0, 0])
    for file in lines:
        stem = Path(file).stem
        unit = next((name for name in UNITS if stem == name or stem.startswith(name + "_")),
                    "hk_rsp" if stem == "hk_rsp" else "shared")
        for row in (unit, "rtl/ total"):
            table[row][0] += len(lines[file][0] - lines[file][1])
            table[row][1] += len(lines[file][0])
            table[row][2] += branches[file][1]
            table[row][3] += branches[file][0]
    print(f"{'unit':<12} {'lines':>20} {'branches':>20}")
    for row in UNITS + ["hk_rsp", "shared", "rtl/ total"]:
        figures = [f"{hit:>6}/{total:<6} {100 * hit / total:5.1f}%" if total else f"{'no points':>20}"
                   for hit, total in (table[row][:2], table[row][2:])]
        print(f"{row:<12} {figures[0]} {figures[1]}")
    for measure, hit, total in (("line", *table["rtl/ total"][:2]), ("branch", *table["rtl/ total"][2:])):
        if total == 0 or 100 * hit / total < TARGET:
            failures.append(f"{measure} coverage {100 * hit / max(total, 1):.1f}% is below {TARGET:.0f}%")
    (out / "missed.txt").write_text("".join(f"{entry}\n" for entry in missed))
    print(f"missed points: {len(missed)}, listed in {out / 'missed.txt'}")

    # COVER POINTS
    plan = plan_points()
    waivers = readme_waivers()
    print(f"{'cover point':<28} {'hits':>10}  module")
    for name in sorted(set(plan) | set(covers)):
        count = covers[name]["count"] if name in covers else None
        note = ""
        if name not in plan:
            note = "NOT IN THE TEST PLAN"
            failures.append(f"cover point {name} is not in the test plan")
        elif count is None:
            note = "NOT IN THE DESIGN OR TESTBENCH"
            failures.append(f"cover point {name} of the test plan does not exist")
        elif count == 0 and name in waivers:
            note = "known issue (README)"
        elif count == 0:
            note = "NEVER HIT"
            failures.append(f"cover point {name} is never hit")
        elif name in waivers:
            note = "HIT BUT LISTED IN THE README KNOWN ISSUES"
            failures.append(f"cover point {name} is hit, remove it from the known issues")
        where = ",".join(sorted(covers[name]["where"])) if name in covers else "-"
        print(f"{name:<28} {'-' if count is None else count:>10}  {where} {note}")

    for failure in failures:
        print(f"FAIL {failure}")
    print(f"coverage: {'PASS' if not failures else 'FAIL'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
