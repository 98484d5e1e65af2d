#!/usr/bin/env python3
"""Draw the mutant table once, and run its rows against their tests."""
import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
CI_UNITS = ROOT / "dv/mutants/ci_units.list"
SEED = "hakea-rsp-mutants"
MAX_WAIVED = 2

# Fixed operator list, in the order they are tried on a line.
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" < ", " <= "),
    (" > ", " >= "),
    (" >= ", " > "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]
CONTROL_WORDS = re.compile(
    r"state|valid|ready|count|credit|pop|push|start|done|last|busy|pending|"
    r"enable|_en|full|empty|ptr|phase|step|slot|issue|shift|release|owner|"
    r"cycle|timer|left|take|window|frame|seq|swap|irq|wait|grant|sel|rst_ni|"
    r"live|read_only|seen|accept|flag|first|bypass|beat")
SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|input|output|module|"
                  r"typedef|function|endfunction|end|begin|else\s*$)|HK_ASSERT|HK_PROVE|"
                  r"HK_COVER|\$error|\$display")
ASSERTION = re.compile(r"`HK_(ASSERT|PROVE|COVER)")
UNIT_TEST = {
    "hk_cfma": "cfma",
    "hk_sfu": "sfu",
    "hk_iqc": "iqc",
    "hk_ctl": "ctl",
    "hk_snap": "snap",
    "hk_cov": "cov",
    "hk_chol": "chol",
    "hk_spec": "spec",
}


def unit_of(path):
    stem = Path(path).stem
    for unit in sorted(UNIT_TEST, key=len, reverse=True):
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return None


def candidates():
    rows = []
    files = [line.strip() for line in (ROOT / "rtl/hk_rsp.f").read_text().splitlines()]
    for rel in files:
        if not rel.endswith(".sv") or unit_of(rel) is None:
            continue
        depth = 0
        for number, text in enumerate((ROOT / rel).read_text().splitlines(), 1):
            code = text.split("//")[0]
            # Assertion macros may span lines; skip until their parentheses close.
            if depth > 0 or ASSERTION.search(code):
                depth = max(depth, 0) + code.count("(") - code.count(")")
                continue
            if not code.strip() or SKIP.search(code):
                continue
            ops = [op for op in OPERATORS if op[0] in code]
            if not ops:
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            rows.append((rel, number, kind, code.rstrip(), ops))
    return rows


def draw(count):
    if TABLE.exists():
        print(f"mutants: {TABLE} exists; later draws only add rows, use --add")
        return 1
    return add(count, first_id=1)


def deterministic_shuffle(rows):
    return sorted(rows, key=lambda r: hashlib.sha256(f"{SEED}:{r[0]}:{r[1]}".encode()).hexdigest())


def add(count, first_id=None, kind_only=None):
    existing = read_table()
    taken = {(row["file"], row["line"]) for row in existing}
    removed = ROOT / "dv/mutants/removed.tsv"
    if removed.exists():
        for line in removed.read_text().splitlines()[1:]:
            fields = line.split("\t")
            if len(fields) > 2:
                taken.add((fields[1], fields[2]))
    pool = [row for row in candidates() if (row[0], str(row[1])) not in taken]
    if first_id is None:
        ids = [int(row["id"]) for row in existing]
        if removed.exists():
            ids += [int(line.split("\t")[0]) for line in removed.read_text().splitlines()[1:] if line.strip()]
        first_id = max(ids + [0]) + 1
    chosen = []
    kinds = ("control", "data") if kind_only is None else (kind_only,)
    for kind in kinds:
        quota = count // len(kinds)
        chosen += [row for row in deterministic_shuffle(pool) if row[2] == kind][:quota]
    lines = []
    for offset, (rel, number, kind, code, ops) in enumerate(chosen):
        digest = int(hashlib.sha256(f"{SEED}:{rel}:{number}:op".encode()).hexdigest(), 16)
        old, new = ops[digest % len(ops)]
        old_text = code.strip()
        new_text = old_text.replace(old, new, 1)
        test = UNIT_TEST[unit_of(rel)]
        lines.append(f"{first_id + offset}\t{rel}\t{number}\t{kind}\t{old_text}\t{new_text}\t{test}")
    header = "id\tfile\tline\tkind\told\tnew\ttest\n"
    body = TABLE.read_text() if TABLE.exists() else header
    TABLE.write_text(body + "\n".join(lines) + "\n")
    print(f"mutants: {len(lines)} rows written to {TABLE.relative_to(ROOT)}")
    return 0


def read_table():
    if not TABLE.exists():
        return []
    text = TABLE.read_text().splitlines()
    keys = text[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in text[1:] if line.strip()]


def run_one(row, work):
    target = work / f"m{row['id']}"
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT, target / "src", ignore=shutil.ignore_patterns(".git", "build"))
    path = target / "src" / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        # The line may have moved with edits above it. It is gone only when
        # its text is no longer found exactly once in the file.
        matches = [number for number, text in enumerate(lines) if row["old"] in text]
        if len(matches) != 1:
            return row, "line gone"
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    vectors = ROOT / "build/vectors"
    if vectors.exists():
        (target / "src/build").mkdir(exist_ok=True)
        os.symlink(vectors, target / "src/build/vectors")
    result = subprocess.run(
        ["bash", "scripts/run_test.sh", row["test"], str(target / "build")],
        cwd=target / "src", capture_output=True, text=True, timeout=1800)
    log = result.stdout + result.stderr
    # Only the log is kept: thirty builds of the top-level bench would take
    # several gigabytes of disk.
    (target / "run.log").write_text(log)
    shutil.rmtree(target / "src", ignore_errors=True)
    shutil.rmtree(target / "build", ignore_errors=True)
    if "FAIL (build)" in log:
        tail = "\n".join(log.splitlines()[-12:])
        print(f"mutant {row['id']} build failed:\n{tail}", flush=True)
        return row, "does not build"
    return row, "killed" if result.returncode != 0 else "survived"


EQUIVALENT = ROOT / "dv/mutants/equivalent.tsv"


def mutate_copy(row, target):
    """Copy the sources to target/src with the row applied; return an error or None."""
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT, target / "src", ignore=shutil.ignore_patterns(".git", "build"))
    path = target / "src" / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        matches = [number for number, text in enumerate(lines) if row["old"] in text]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return None


def file_list(src):
    entries = []
    for line in (src / "rtl/hk_rsp.f").read_text().split():
        if line.startswith("+incdir+"):
            entries.append(f"+incdir+{src / line[len('+incdir+'):]}")
        else:
            entries.append(str(src / line))
    return " ".join(entries)


def prove(work):
    """Run eqy on every row listed as equivalent; each must be proved."""
    rows = {row["id"]: row for row in read_table()}
    listed = [line.split("\t") for line in EQUIVALENT.read_text().splitlines()[1:] if line.strip()]
    failed = 0
    for key, top, reason in listed:
        row = rows[key]
        target = work / f"eqy{key}"
        error = mutate_copy(row, target)
        if error:
            print(f"EQUIV {key} {error}")
            failed += 1
            continue
        script = (
            "[gold]\n"
            f"read_slang -D SYNTHESIS {file_list(ROOT)} --top {top}\n"
            f"prep -top {top}\n\n"
            "[gate]\n"
            f"read_slang -D SYNTHESIS {file_list(target / 'src')} --top {top}\n"
            f"prep -top {top}\n\n"
            "[strategy sat]\nuse sat\ndepth 5\n")
        (target / "check.eqy").write_text(script)
        result = subprocess.run(["eqy", "-f", "-d", str(target / "eqy"), str(target / "check.eqy")],
                                cwd=target, capture_output=True, text=True, timeout=1800)
        proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
        print(f"EQUIV {key} {top} {'proved' if proved else 'NOT PROVED'} ({reason})")
        if not proved:
            print("\n".join((result.stdout + result.stderr).splitlines()[-10:]))
        failed += 0 if proved else 1
    print(f"equivalence: {len(listed) - failed} passed, {failed} failed")
    return 1 if failed else 0


def run(work, jobs, all_rows, ids=None):
    rows = read_table()
    if not rows:
        print("mutants: no table")
        print("0 passed, 1 failed")
        return 1
    units = set()
    if CI_UNITS.exists():
        units = {u.strip() for u in CI_UNITS.read_text().splitlines() if u.strip() and not u.startswith("#")}
    selected = [row for row in rows if all_rows or row["test"] in units]
    if ids:
        selected = [row for row in selected if row["id"] in ids]
    waived = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines()[1:]:
            if line.strip():
                key, reason = line.split("\t", 1)
                waived[key] = reason
    equivalent = set()
    if EQUIVALENT.exists():
        equivalent = {line.split("\t")[0] for line in EQUIVALENT.read_text().splitlines()[1:] if line.strip()}
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} waivers, at most {MAX_WAIVED} allowed")
        return 1
    work.mkdir(parents=True, exist_ok=True)
    bad = 0
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, outcome in pool.map(lambda r: run_one(r, work), selected):
            note = ""
            if outcome != "killed":
                if row["id"] in waived:
                    note = f" (waived: {waived[row['id']]})"
                elif row["id"] in equivalent and outcome == "survived":
                    note = " (listed as equivalent, proved by the prove step)"
                else:
                    bad += 1
            print(f"MUTANT {row['id']:>3} {row['test']:<6} {row['file']}:{row['line']} {outcome}{note}")
    print(f"mutants: {len(selected)} run of {len(rows)} rows, {bad} not killed and not waived")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "add", "run", "list", "prove"])
    parser.add_argument("--kind", choices=["control", "data"])
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--work", default=str(ROOT / "build/mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--all", action="store_true", help="run every row, not only CI units")
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args.count)
    if args.command == "add":
        return add(args.count, kind_only=args.kind)
    if args.command == "prove":
        return prove(Path(args.work).resolve())
    if args.command == "list":
        for rel, number, kind, code, _ in candidates():
            print(f"{kind}\t{rel}:{number}\t{code.strip()}")
        return 0
    return run(Path(args.work).resolve(), args.jobs, args.all, args.ids)


if __name__ == "__main__":
    sys.exit(main())
