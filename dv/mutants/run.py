#!/usr/bin/env python3
"""Run the faults of the mutation table against their tests."""

import argparse
import configparser
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import draw  # noqa: E402
import prove  # noqa: E402

ROOT = draw.ROOT
IGNORED = {".git", "build", "__pycache__"}
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$", re.MULTILINE)
FAIL_LINE = re.compile(r"^FAIL\s+(.*)$", re.MULTILINE)
BUILD_FAIL = re.compile(r"build exited|build refused")
# A kill is a failing check, assertion or watchdog: the check script exits 1,
# or the log holds a failure line or lacks the pass line. A simulator that
# exits without a failure line, crashes or times out kills nothing.
KILL_DETAIL = re.compile(r": (check exited 1|(simulator exited 1, )?(log holds TEST FAILED|log matches /)|no TEST PASSED line)")
TIMED_OUT = "runner: timed out"
NO_KNOWN_FAILURES = "build/no_known_failures"
MAX_WAIVED = 2


def mutant_simulator():
    """Return the simulator that tools/sim.cfg marks for mutants, or Verilator."""
    parser = configparser.ConfigParser(interpolation=None)
    parser.read(ROOT / "tools" / "sim.cfg")
    marked = [name for name in parser.sections() if parser[name].getboolean("mutants", fallback=False)]
    return marked[0] if marked else "verilator"


def copy_tree(source, destination):
    """Copy the repository without its build output and git state."""
    if destination.exists():
        shutil.rmtree(destination)

    def ignore(folder, names):
        return [name for name in names if name in IGNORED and
                (name != "build" or Path(folder) == source)]

    shutil.copytree(source, destination, symlinks=True, ignore=ignore)


def locate(lines, row):
    """Return the 0-based index of the row's line, and a note if it moved."""
    number = int(row["line"]) - 1
    if 0 <= number < len(lines) and lines[number].strip() == row["old"]:
        return number, ""
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0], f"moved to line {matches[0] + 1}"
    return None, "line gone" if not matches else f"line gone ({len(matches)} lines hold its text)"


def apply_fault(copy, row):
    """Write the fault into the copy, return (applied, note)."""
    path = copy / row["file"]
    if not path.is_file():
        return False, "line gone (no file)"
    lines = path.read_text().split("\n")
    index, note = locate(lines, row)
    if index is None:
        return False, note
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return True, note


def run_test(copy, test, args, log_path, fail_fast=False):
    """Run one test in a copy, return (exit code or None on time-out, output)."""
    command = [sys.executable, "dv/run.py", "--test", test, "--sim", args.sim,
               "-j", str(args.seed_jobs), "--build-jobs", str(args.build_jobs),
               "--build-dir", "build/tests", "--known-failures", NO_KNOWN_FAILURES]
    if fail_fast:
        command.append("--fail-fast")
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(timeout=30)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            code = None
    return code, Path(log_path).read_text(errors="replace")


def inner_timeout(copy, test):
    """True when the test runner stopped a simulation on its own time limit."""
    for log in (copy / "build" / "tests" / test).rglob("*.log"):
        if TIMED_OUT in log.read_text(errors="replace"):
            return True
    return False


def judge(code, output, copy, test, sim):
    """Return (result, detail) for one run of a test."""
    failures = FAIL_LINE.findall(output)
    if code is None:
        return "timeout", "wall-clock limit reached"
    if any(BUILD_FAIL.search(line) for line in failures):
        return "no-build", next(line for line in failures if BUILD_FAIL.search(line))
    if sim == "verilator" and not any((copy / "build" / "tests" / "_builds").glob("verilator-*/obj/sim")):
        return "no-build", "no simulator executable was built"
    if inner_timeout(copy, test):
        return "timeout", "a simulation hit the runner's time limit"
    summary = SUMMARY.search(output)
    if not summary:
        return "error", f"test runner exited {code} without a summary"
    if code == 0 and int(summary.group(2)) == 0 and int(summary.group(1)) > 0:
        return "survived", f"{summary.group(1)} runs passed"
    if failures and KILL_DETAIL.search(failures[0]):
        return "killed", failures[0]
    if failures:
        return "error", f"the first failing run is no kill: {failures[0]}"
    return "error", f"test runner exited {code} with no failing run"


def keep_failing_log(copy, row, work):
    """Copy the log named by the first failing run out of the copy."""
    log = work / f"mutant_{row['id']}.log"
    match = re.search(r"\(log (\S+)\)", log.read_text(errors="replace"))
    if match and (copy / match.group(1)).is_file():
        shutil.copy(copy / match.group(1), work / f"mutant_{row['id']}_failing.log")


def run_baseline(test, snapshot, args):
    """Run a test on the unchanged snapshot, return (passed, detail)."""
    copy = args.work / "baseline" / test
    copy_tree(snapshot, copy)
    code, output = run_test(copy, test, args, args.work / f"baseline_{test}.log")
    result, detail = judge(code, output, copy, test, args.sim)
    if not args.keep:
        shutil.rmtree(copy, ignore_errors=True)
    return result == "survived", detail


def proof_name(row):
    """Return the proof that a row's status names, or None."""
    match = re.match(r"^proved: (\S+)$", row["status"])
    return match.group(1) if match else None


def prove_row(row, snapshot, args, start):
    """Apply one fault to a copy and prove the copy equal to the original."""
    copy = args.work / row["id"]
    copy_tree(snapshot, copy)
    applied, note = apply_fault(copy, row)
    if not applied:
        return "line-gone", note, time.monotonic() - start
    result, detail = prove.prove(proof_name(row), snapshot, copy, args.work / f"proof_{row['id']}",
                                 args.timeout)
    if note:
        detail = f"{detail}; {note}"
    if result == "proved" and not args.keep:
        shutil.rmtree(copy, ignore_errors=True)
    return result, detail, time.monotonic() - start


def run_row(row, snapshot, args, baseline):
    """Apply one fault to a copy and run its test, return (result, detail, seconds)."""
    start = time.monotonic()
    if row["status"].startswith("waived"):
        if row["old"] not in (snapshot / row["file"]).read_text():
            return "line-gone", "the waived line is gone", 0.0
        return "waived", row["status"], 0.0
    if proof_name(row):
        return prove_row(row, snapshot, args, start)
    passed, detail = baseline[row["test"]]
    if not passed:
        return "error", f"test {row['test']} fails without the fault: {detail}", 0.0
    copy = args.work / row["id"]
    copy_tree(snapshot, copy)
    applied, note = apply_fault(copy, row)
    if not applied:
        return "line-gone", note, time.monotonic() - start
    code, output = run_test(copy, row["test"], args, args.work / f"mutant_{row['id']}.log", fail_fast=True)
    result, detail = judge(code, output, copy, row["test"], args.sim)
    if note:
        detail = f"{detail}; {note}"
    if result == "killed":
        keep_failing_log(copy, row, args.work)
    if result in ("killed", "survived", "waived") and not args.keep:
        shutil.rmtree(copy, ignore_errors=True)
    return result, detail, time.monotonic() - start


def prune(table, rows, results):
    """Remove rows that do not build or whose line is gone from the table."""
    table_rows, comments = draw.read_table(table)
    notes = draw.note_lines(comments)
    gone = {}
    for row in rows:
        result = results[row["id"]][0]
        if result in ("no-build", "line-gone"):
            reason = "does not build" if result == "no-build" else "line gone"
            gone[row["id"]] = f"# removed {row['id']} {row['unit']} {row['file']}:{row['line']} ({reason})"
    if gone:
        kept = [row for row in table_rows if row["id"] not in gone]
        draw.write_table(kept, notes + list(gone.values()), table)
        for line in gone.values():
            print(line.lstrip("# "))
        print("draw these units again to make up their share")


def check_waivers(rows):
    """Return the table's faults in status: unknown words, bare waivers, too many."""
    errors = []
    waived = 0
    proofs = prove.names()
    for row in rows:
        status = row["status"]
        if status.startswith("waived"):
            waived += 1
            if not re.match(r"^waived: \S", status):
                errors.append(f"row {row['id']} is waived without a reason")
        elif status.startswith("proved"):
            if proof_name(row) not in proofs:
                errors.append(f"row {row['id']} names no proof of dv/mutants/equiv/proofs.cfg")
        elif status != "active":
            errors.append(f"row {row['id']} has unknown status '{status}'")
    if waived > MAX_WAIVED:
        errors.append(f"{waived} rows waived, at most {MAX_WAIVED} allowed")
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(draw.TABLE.relative_to(ROOT)), help="mutation table, relative to the repository root")
    parser.add_argument("--unit", action="append", help="run only this unit's rows (repeatable)")
    parser.add_argument("--id", action="append", help="run only this row (repeatable)")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="faults run in parallel")
    parser.add_argument("--seed-jobs", type=int, default=1, help="seeds run in parallel per fault")
    parser.add_argument("--sim", default=mutant_simulator(),
                        help="simulator that runs the tests (default: the one tools/sim.cfg marks with mutants = yes)")
    parser.add_argument("--build-jobs", type=int, default=1, help="threads per simulator build")
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock seconds per fault")
    parser.add_argument("--build-dir", default="build/mutants", help="work folder, relative to the repository root")
    parser.add_argument("--prune", action="store_true", help="remove rows that do not build or whose line is gone")
    parser.add_argument("--keep", action="store_true", help="keep the copies of killed and surviving faults")
    args = parser.parse_args()
    args.work = (ROOT / args.build_dir).resolve()
    args.table = ROOT / args.table

    # Select rows
    rows, _ = draw.read_table(args.table)
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    if not rows:
        print("error: no row selected")
        print("0 passed, 1 failed")
        return 1
    table_errors = check_waivers(draw.read_table(args.table)[0])
    for error in table_errors:
        print(f"error: {error}")
    print(f"running {len(rows)} faults with {args.jobs} jobs on {args.sim}", flush=True)
    start = time.monotonic()

    # Snapshot the tree, so that every copy starts from the same sources
    args.work.mkdir(parents=True, exist_ok=True)
    snapshot = args.work / "snapshot"
    copy_tree(ROOT, snapshot)

    # Run each test once without a fault
    tests = sorted({row["test"] for row in rows if row["status"] == "active"})
    baseline = {}
    with ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = {test: pool.submit(run_baseline, test, snapshot, args) for test in tests}
        for test, future in futures.items():
            baseline[test] = future.result()
            state = "passes" if baseline[test][0] else f"FAILS ({baseline[test][1]})"
            print(f"baseline {test}: {state}", flush=True)

    # Run the faults
    results = {}
    with ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = {row["id"]: pool.submit(run_row, row, snapshot, args, baseline) for row in rows}
        for done, row in enumerate(rows, start=1):
            results[row["id"]] = futures[row["id"]].result()
            result, detail, seconds = results[row["id"]]
            place = f"{row['unit']} {row['file']}:{row['line']} {row['operator']}"
            print(f"[{done}/{len(rows)}] mutant {row['id']} ({place}): {result} "
                  f"after {seconds:.0f} s: {detail}", flush=True)

    # Record and summarize
    with open(args.work / "results.tsv", "w") as handle:
        handle.write("id\tunit\ttest\tresult\tseconds\tdetail\n")
        for row in rows:
            result, detail, seconds = results[row["id"]]
            handle.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{result}\t{seconds:.0f}\t{detail}\n")
    if args.prune:
        prune(args.table, rows, results)
    counts = {}
    for result, _, _ in results.values():
        counts[result] = counts.get(result, 0) + 1
    print("results: " + ", ".join(f"{count} {name}" for name, count in sorted(counts.items())))
    print(f"finished in {time.monotonic() - start:.0f} s")
    passed = counts.get("killed", 0) + counts.get("waived", 0) + counts.get("proved", 0)
    failed = len(rows) - passed + len(table_errors)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
