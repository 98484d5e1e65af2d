#!/usr/bin/env python3
"""Draw rows of the mutant table, run them against their tests, prove the equivalent ones."""
import argparse
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
MUTANTS = ROOT / "dv/mutants"
SEED = "hakea-rsp-mutants"
MAX_WAIVED = 2
UNITS = ["hk_cfma", "hk_sfu", "hk_iqc", "hk_ctl", "hk_snap", "hk_cov", "hk_chol", "hk_spec"]

# Fixed operator list, in the order they are tried on a line.
OPERATORS = [(" == ", " != "), (" != ", " == "), (" && ", " || "), (" || ", " && "),
             (" < ", " <= "), (" > ", " >= "), (" >= ", " > "), (" + ", " - "), (" - ", " + "),
             ("1'b1", "1'b0"), ("1'b0", "1'b1"), (" & ", " | "), (" | ", " & "), ("!", ""),
             ("~", "")]
CONTROL_WORDS = re.compile(
    r"state|valid|ready|count|credit|pop|push|start|done|last|busy|pending|"
    r"enable|_en|full|empty|ptr|phase|step|slot|issue|shift|release|owner|"
    r"cycle|timer|left|take|window|frame|seq|swap|irq|wait|grant|sel|rst_ni|"
    r"live|read_only|seen|accept|flag|first|bypass|beat")
SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|input|output|module|"
                  r"typedef|function|endfunction|end|begin|else\s*$)|HK_ASSERT|HK_PROVE|"
                  r"HK_COVER|\$error|\$display")
ASSERTION = re.compile(r"`HK_(ASSERT|PROVE|COVER)")
# A kill is a failing check, an assertion or the bench's cycle watchdog in
# the simulation log. A build error or a wall-clock time-out is none.
KILL = re.compile(r"^TEST FAILED|[Aa]ssertion (\S+ )?failed|watchdog", re.MULTILINE)


def rows(name):
    """Rows of a table of dv/mutants as dictionaries keyed by its header."""
    path = MUTANTS / name
    if not path.exists():
        return []
    lines = path.read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t", len(keys) - 1))) for line in lines[1:] if line.strip()]


def unit_of(path):
    stem = Path(path).stem
    return next((unit for unit in UNITS if stem == unit or stem.startswith(unit + "_")), None)


def candidates():
    """Lines of the units that hold an operator of the list, outside assertions."""
    found = []
    for rel in (ROOT / "rtl/hk_rsp.f").read_text().split():
        if not rel.endswith(".sv") or unit_of(rel) is None:
            continue
        depth = 0
        for number, text in enumerate((ROOT / rel).read_text().splitlines(), 1):
            code = text.split("//")[0]
            # Assertion macros may span lines; skip until their parentheses close.
            if depth > 0 or ASSERTION.search(code):
                depth = max(depth, 0) + code.count("(") - code.count(")")
                continue
            ops = [op for op in OPERATORS if op[0] in code]
            if code.strip() and not SKIP.search(code) and ops:
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                found.append((rel, number, kind, code.strip(), ops))
    return found


def draw(count, kinds):
    """Add count rows, half of each kind, on lines not drawn before, picked by a seeded shuf."""
    table = MUTANTS / "mutants.tsv"
    drawn = rows("mutants.tsv") + rows("removed.tsv")
    taken = {(row["file"], row["line"]) for row in drawn}
    pool = [row for row in candidates() if (row[0], str(row[1])) not in taken]
    with tempfile.NamedTemporaryFile() as source:
        source.write(hashlib.shake_256(SEED.encode()).digest(1 << 20))
        source.flush()
        order = subprocess.run(["shuf", "--random-source", source.name], check=True, text=True,
                               input="".join(f"{index}\n" for index in range(len(pool))),
                               capture_output=True).stdout.split()
    pool = [pool[int(index)] for index in order]
    next_id = max([int(row["id"]) for row in drawn] + [0]) + 1
    text = table.read_text() if table.exists() else "id\tfile\tline\tkind\told\tnew\ttest\n"
    for kind in kinds:
        for rel, number, _, code, ops in [row for row in pool if row[2] == kind][:count // len(kinds)]:
            digest = int(hashlib.sha256(f"{SEED}:{rel}:{number}:op".encode()).hexdigest(), 16)
            old, new = ops[digest % len(ops)]
            test = unit_of(rel).removeprefix("hk_")
            text += f"{next_id}\t{rel}\t{number}\t{kind}\t{code}\t{code.replace(old, new, 1)}\t{test}\n"
            next_id += 1
    table.write_text(text)
    return 0


def mutate_copy(row, target):
    """Copy the tree to target/src with the row applied, if any; return an error or None."""
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(ROOT, target / "src", ignore=shutil.ignore_patterns(".git", "build"))
    if row is None:
        return None
    path = target / "src" / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        # Edits above a line move it. It is gone only when its text is not
        # found exactly once in the file.
        matches = [number for number, text in enumerate(lines) if row["old"] in text]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return None


def run_test(test, target, vectors, limit=None):
    """Run one test on the tree in target/src; return its verdict and run seconds."""
    (target / "build").mkdir()
    os.symlink(vectors, target / "build/vectors")
    # run_test.sh stops the simulation at TEST_TIMEOUT, and this time-out a
    # build that hangs, with every process that the test started.
    env = dict(os.environ, **({"TEST_TIMEOUT": str(limit)} if limit else {}))
    process = subprocess.Popen(["bash", "scripts/run_test.sh", test, str(target / "build")],
                               cwd=target / "src", env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        log = process.communicate(timeout=(limit or 3600) + 3600)[0]
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        log = process.communicate()[0] + f"RESULT {test} FAIL (time-out)\n"
    simulation = target / f"build/tb_{test}/run.log"
    simulation = simulation.read_text(errors="replace") if simulation.exists() else ""
    seconds = target / f"build/tb_{test}/run.seconds"
    seconds = int(seconds.read_text()) if seconds.exists() else 0
    # Only the logs are kept: thirty builds of the top-level bench would take
    # several gigabytes of disk.
    (target / "run.log").write_text(f"{log}\nSIMULATION LOG\n{simulation}")
    shutil.rmtree(target / "src")
    shutil.rmtree(target / "build", ignore_errors=True)
    if f"RESULT {test} FAIL (build)" in log:
        return "build error", seconds
    if f"RESULT {test} FAIL (time-out)" in log:
        return "time-out", seconds
    if process.returncode == 0 and f"RESULT {test} PASS" in log:
        return "passed", seconds
    return "failed" if KILL.search(simulation) else "no failing check", seconds


def run_one(row, work, vectors, limit):
    target = work / f"m{row['id']}"
    error = mutate_copy(row, target)
    if error:
        return error
    verdict, _ = run_test(row["test"], target, vectors, limit)
    return {"failed": "killed", "passed": "survived"}.get(verdict, f"not killed ({verdict})")


def unmodified(test, work, vectors):
    target = work / f"unmodified_{test}"
    mutate_copy(None, target)
    return run_test(test, target, vectors)


def run(work, jobs, vectors, every, ids):
    table = rows("mutants.tsv")
    units = {line.strip() for line in (MUTANTS / "ci_units.list").read_text().splitlines()
             if line.strip() and not line.startswith("#")}
    selected = [row for row in table if (every or row["test"] in units) and (not ids or row["id"] in ids)]
    waived = {row["id"]: row["reason"] for row in rows("waivers.tsv")}
    equivalent = {row["id"] for row in rows("equivalent.tsv")}
    if not selected or len(waived) > MAX_WAIVED or not vectors.is_dir():
        print(f"mutants: {len(selected)} rows selected, {len(waived)} waivers (at most "
              f"{MAX_WAIVED}), vector folder {vectors} {'found' if vectors.is_dir() else 'missing'}")
        return 1
    work.mkdir(parents=True, exist_ok=True)

    # Each test must pass on the unmodified tree before its mutants count.
    # A mutant's run may take ten times as long as the test's, or ten minutes.
    # The mutants are queued behind every unmodified run, and each waits for
    # the run of its own test only, so a waiting mutant never holds back a
    # run that it needs.
    tests = sorted({row["test"] for row in selected})
    bad = 0
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        checks = {test: pool.submit(unmodified, test, work, vectors) for test in tests}

        def after_check(row):
            verdict, seconds = checks[row["test"]].result()
            if verdict != "passed":
                return "not run, its test fails unmodified"
            return run_one(row, work, vectors, max(600, 10 * seconds))

        outcomes = pool.map(after_check, selected)
        broken = []
        for test in tests:
            verdict, seconds = checks[test].result()
            print(f"UNMODIFIED {test:<6} {verdict} ({seconds} s, log {work}/unmodified_{test}/run.log)",
                  flush=True)
            if verdict != "passed":
                broken.append(test)
        if broken:
            print(f"mutants: {' '.join(broken)} do not pass on the unmodified tree, their mutants are not run")
        for row, outcome in zip(selected, outcomes):
            note = ""
            if outcome == "survived" and row["id"] in waived:
                note = f" (waived: {waived[row['id']]})"
            elif outcome == "survived" and row["id"] in equivalent:
                note = " (listed as equivalent, proved by the prove step)"
            elif outcome != "killed":
                bad += 1
                note = "" if row["test"] in broken else f" (log {work / ('m' + row['id'])}/run.log)"
            print(f"MUTANT {row['id']:>3} {row['test']:<6} {row['file']}:{row['line']} {outcome}{note}",
                  flush=True)
    print(f"mutants: {len(selected)} run of {len(table)} rows, {bad} not killed and not waived")
    return 1 if bad else 0


def file_list(src):
    return " ".join(f"+incdir+{src / word[8:]}" if word.startswith("+incdir+") else str(src / word)
                    for word in (src / "rtl/hk_rsp.f").read_text().split())


def prove(work):
    """Run eqy on every row listed as equivalent; each must be proved."""
    table = {row["id"]: row for row in rows("mutants.tsv")}
    listed = rows("equivalent.tsv")
    failed = 0
    for entry in listed:
        key, top = entry["id"], entry["top"]
        target = work / f"eqy{key}"
        error = mutate_copy(table[key], target) if key in table else "not in the table"
        if error:
            print(f"EQUIV {key} {error}")
            failed += 1
            continue
        (target / "check.eqy").write_text(
            f"[gold]\nread_slang -D SYNTHESIS {file_list(ROOT)} --top {top}\nprep -top {top}\n\n"
            f"[gate]\nread_slang -D SYNTHESIS {file_list(target / 'src')} --top {top}\n"
            f"prep -top {top}\n\n[strategy sat]\nuse sat\ndepth 5\n")
        result = subprocess.run(["eqy", "-f", "-d", str(target / "eqy"), str(target / "check.eqy")],
                                cwd=target, capture_output=True, text=True, timeout=1800)
        proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
        print(f"EQUIV {key} {top} {'proved' if proved else 'NOT PROVED'} ({entry['reason']})")
        if not proved:
            print("\n".join((result.stdout + result.stderr).splitlines()[-10:]))
            failed += 1
    print(f"equivalence: {len(listed) - failed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "run", "prove"])
    parser.add_argument("--count", type=int, default=30, help="rows to draw")
    parser.add_argument("--kind", choices=["control", "data"], help="draw only this kind")
    parser.add_argument("--work", type=Path, default=ROOT / "build/mutants")
    parser.add_argument("--vectors", type=Path, default=ROOT / "build/vectors")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--all", action="store_true", help="run every row, not only CI units")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args.count, [args.kind] if args.kind else ["control", "data"])
    if args.command == "prove":
        return prove(args.work.resolve())
    return run(args.work.resolve(), args.jobs, args.vectors.resolve(), args.all, args.ids)


if __name__ == "__main__":
    sys.exit(main())
