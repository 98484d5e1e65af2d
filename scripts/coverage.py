#!/usr/bin/env python3
"""Merge the tests' Verilator coverage and check lines, branches and cover points."""
import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
EXCLUSIONS = ROOT / "dv/coverage/exclusions.tsv"
PLAN = ROOT / "doc/verification.rst"
README = ROOT / "README.md"
UNITS = ["hk_ctl", "hk_snap", "hk_cov", "hk_cfma", "hk_chol", "hk_spec", "hk_sfu", "hk_iqc"]
BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
# checker code and guards that a unit test reaches only by forcing a register
# may be hit, a counter of the other kinds must read zero
KINDS = ("checker", "forced", "unreachable", "elaboration", "uncounted")
MAY_HIT = ("checker", "forced")
TARGET = 90.0


def file_list(name):
    """The file list that builds a test, as scripts/run_test.sh finds it."""
    result = subprocess.run(["bash", "scripts/run_test.sh", name], cwd=ROOT,
                            env=dict(os.environ, STEP="list"), capture_output=True, text=True)
    return ROOT / result.stdout.strip() if result.returncode == 0 else None


def tests():
    """Tests of tests.list built from a file list, with the list and their known mark."""
    names = {}
    for line in (ROOT / "dv/tb/tests.list").read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        files = file_list(words[0])
        if files is None or files.suffix == ".f":
            names[words[0]] = (files, len(words) > 1 and words[1] == "known")
    return names


def sources(list_file):
    """Files a Verilator file list names, through -f and +incdir+."""
    files, words = [], list_file.read_text().split()
    for index, word in enumerate(words):
        if word.startswith("+incdir+"):
            files += [path for path in (ROOT / word[len("+incdir+"):]).iterdir() if path.is_file()]
        elif word == "-f":
            files += sources(ROOT / words[index + 1])
        elif not word.startswith(("+", "-")) and words[index - 1] != "-f":
            files.append(ROOT / word)
    return files


def stale(build, names):
    """Tests whose data is missing or older than their sources, options or vectors."""
    common = [ROOT / "scripts/run_test.sh", ROOT / build / "vectors/done.stamp"]
    out = []
    for name, (files, _) in names.items():
        data = ROOT / build / f"tb_{name}/coverage.dat"
        result = ROOT / build / f"results/{name}.rc"
        if files is None:
            out.append(name)
            continue
        inputs = common + sources(files) + [ROOT / f"dv/tb/tb_{name}.args"]
        newest = max(path.stat().st_mtime for path in inputs if path.exists())
        if not result.exists() or result.stat().st_mtime < newest:
            out.append(name)
        elif result.read_text().strip() == "0" and (not data.exists() or
                                                    data.stat().st_mtime < newest):
            out.append(name)
    return out


def read_points(path):
    """Points of a coverage file as dictionaries, with the count under 'count'."""
    points = []
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def span(point):
    lines = set()
    for part in filter(None, point.get("S", "").split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def load_exclusions():
    """Resolve each exclusion's anchor to one line range of its file."""
    rules, errors = [], []
    rows = [line.split("\t") for line in EXCLUSIONS.read_text().splitlines()[1:] if line.strip()]
    for number, row in enumerate(rows, 2):
        if len(row) != 6 or not row[5].strip():
            errors.append(f"exclusions line {number}: needs file, anchor, end, arms, kind and reason")
            continue
        file, anchor, end, arms, kind, reason = row
        source = ROOT / file
        text = source.read_text().splitlines() if source.exists() else []
        hits = [index + 1 for index, code in enumerate(text) if anchor in code]
        if len(hits) != 1 or kind not in KINDS:
            errors.append(f"exclusions line {number}: anchor found {len(hits)} times "
                          f"in {file}, kind {kind}")
            continue
        first = hits[0]
        # the range is a line count or runs to the next line holding the end text
        if end.isdigit():
            last = first + int(end) - 1
        else:
            ends = [index + 1 for index, code in enumerate(text) if index >= first and end in code]
            last = ends[0] if ends else 0
        if last < first or last > len(text):
            errors.append(f"exclusions line {number}: end {end} not found in {file}")
            continue
        rules.append(dict(file=file, lines=set(range(first, last + 1)), kind=kind,
                          arms=None if arms == "all" else set(arms.split(",")),
                          reason=reason, where=f"{file}:{first}-{last}", points=0, hits=0))
    return rules, errors


def excluded(rules, file, point):
    lines = span(point) or {int(point["l"])}
    for rule in rules:
        if rule["file"] == file and lines <= rule["lines"] and \
                (rule["arms"] is None or point["o"] in rule["arms"]):
            return rule
    return None


def plan_points():
    """Cover point names of the test plan table in the verification document."""
    text = PLAN.read_text().splitlines()
    names, inside = [], False
    for index, line in enumerate(text):
        if index + 1 < len(text) and re.fullmatch(r"[-~=^]{3,}", text[index + 1]):
            inside = line.strip() == "Cover points"
        elif inside:
            match = re.match(r"\s+\* - ``([\w.\[\]]+)``", line)
            if match:
                names.append(match.group(1))
    return names


def readme_waivers():
    """Cover points that the README known issues name, with the reason."""
    text = README.read_text().split("## Known issues", 1)
    waivers = {}
    if len(text) < 2:
        return waivers
    section = text[1].split("\n## ", 1)[0]
    for bullet in re.split(r"\n- ", "\n" + section)[1:]:
        bullet = " ".join(bullet.split())
        match = re.match(r"Cover points? ((?:`\w+`(?:, | and |, and )?)+) (.+)", bullet)
        if match:
            for name in re.findall(r"`(\w+)`", match.group(1)):
                waivers[name] = match.group(2)
    return waivers


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    return f"{hit:>6}/{total:<6} {percent(hit, total):5.1f}%" if total else f"{'no points':>20}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    args = parser.parse_args()
    build = args.build
    out = ROOT / build / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    failures = []

    # DATA OF THE TEST RUN
    names = tests()
    rerun = stale(build, names)
    if rerun:
        print(f"coverage: no current data for {' '.join(rerun)}, running them")
        subprocess.run(["bash", "scripts/run_tests.sh", *rerun], cwd=ROOT,
                       env=dict(os.environ, BUILD=build))
    inputs = []
    for name, (files, known) in names.items():
        data = ROOT / build / f"tb_{name}/coverage.dat"
        result = ROOT / build / f"results/{name}.rc"
        passed = result.exists() and result.read_text().strip() == "0"
        if not passed:
            # a failing test may end before it writes its data
            print(f"coverage: test {name} failed, its data is left out")
            if not known:
                failures.append(f"test {name} failed")
        elif not data.exists() or stale(build, {name: (files, known)}):
            failures.append(f"test {name} left no current coverage data")
        else:
            inputs.append(str(data))
    merged = out / "merged.dat"
    if not inputs:
        failures.append("no coverage data")
        merged.write_text("")
    else:
        subprocess.run(["verilator_coverage", "--write", str(merged), *inputs], check=True)
        subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"),
                        str(merged)], check=True, capture_output=True)

    # LINES AND BRANCHES OF rtl/
    code = defaultdict(lambda: {"count": 0})
    covers = defaultdict(lambda: {"count": 0, "where": set()})
    for point in read_points(merged):
        file = point.get("f", "")
        if point.get("t") in ("user", "covergroup"):
            module = point.get("page", "").split("/", 1)[-1].split("__")[0]
            if point["t"] == "covergroup":
                name = point.get("h", "")
            elif point.get("h", "").endswith("." + point.get("o", "")):
                name = point["o"]
            else:
                name = f"unnamed cover at {file}:{point.get('l')}"
                failures.append(f"{name} has no label")
            covers[name]["count"] += point["count"]
            covers[name]["where"].add(module)
        elif file.startswith("rtl/") and point.get("t") in ("line", "branch"):
            key = (file, point["l"], point["n"], point["o"])
            code[key].update({k: v for k, v in point.items() if k != "count"})
            code[key]["count"] += point["count"]

    rules, errors = load_exclusions()
    failures += errors
    lines = defaultdict(lambda: [set(), set()])  # file: spanned lines, lines with a miss
    branches = defaultdict(lambda: [0, 0])
    missed = []
    for (file, line, _, kind), point in sorted(code.items(), key=lambda item: (item[0][0], int(item[0][1]))):
        rule = excluded(rules, file, point)
        if rule:
            rule["points"] += 1
            rule["hits"] += point["count"]
            continue
        lines[file][0].update(span(point))
        if point["count"] == 0:
            lines[file][1].update(span(point))
            missed.append(f"{file}:{line} {kind}")
        if kind in BRANCH_KINDS:
            branches[file][0] += 1
            branches[file][1] += point["count"] > 0
    for rule in rules:
        if rule["points"] == 0:
            failures.append(f"exclusion at {rule['where']} matches no coverage point")
        if rule["kind"] not in MAY_HIT and rule["hits"]:
            failures.append(f"exclusion at {rule['where']} is marked {rule['kind']} but was hit "
                            f"{rule['hits']} times")
        if rule["file"] not in lines:
            failures.append(f"exclusion at {rule['where']} takes the whole file")

    def unit(file):
        stem = Path(file).stem
        for name in UNITS:
            if stem == name or stem.startswith(name + "_"):
                return name
        return "hk_rsp" if stem == "hk_rsp" else "shared"

    table = defaultdict(lambda: [0, 0, 0, 0])
    for file in set(lines) | set(branches):
        for row in (unit(file), "rtl/ total"):
            table[row][0] += len(lines[file][0] - lines[file][1])
            table[row][1] += len(lines[file][0])
            table[row][2] += branches[file][1]
            table[row][3] += branches[file][0]
    print(f"{'unit':<12} {'lines':>20} {'branches':>20}")
    for row in UNITS + ["hk_rsp", "shared", "rtl/ total"]:
        hit, total, bhit, btotal = table[row]
        print(f"{row:<12} {figure(hit, total)} {figure(bhit, btotal)}")
    hit, total, bhit, btotal = table["rtl/ total"]
    if percent(hit, total) < TARGET or total == 0:
        failures.append(f"line coverage {percent(hit, total):.1f}% is below {TARGET:.0f}%")
    if percent(bhit, btotal) < TARGET or btotal == 0:
        failures.append(f"branch coverage {percent(bhit, btotal):.1f}% is below {TARGET:.0f}%")
    (out / "missed.txt").write_text("".join(f"{entry}\n" for entry in missed))
    print(f"missed points: {len(missed)}, listed in {out / 'missed.txt'}")
    for rule in rules:
        print(f"excluded {rule['where']} {rule['kind']}: {rule['points']} points, "
              f"{rule['hits']} hits ({rule['reason']})")

    # COVER POINTS
    plan = plan_points()
    waivers = readme_waivers()
    print(f"{'cover point':<28} {'hits':>10}  module")
    for name in sorted(set(plan) | set(covers)):
        count = covers[name]["count"] if name in covers else None
        where = ",".join(sorted(covers[name]["where"])) if name in covers else "-"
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
        print(f"{name:<28} {'-' if count is None else count:>10}  {where} {note}")

    for failure in failures:
        print(f"FAIL {failure}")
    print(f"coverage: {'PASS' if not failures else 'FAIL'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
