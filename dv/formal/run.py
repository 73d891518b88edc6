#!/usr/bin/env python3
"""Formal proof runner for dv/formal/*/*.sby."""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
FORMAL_DIR = os.path.join(ROOT, "dv", "formal")

# Proof name, SymbiYosys file and task. A cover task passes only when it
# reaches every cover statement of its wrapper, which shows that the checks
# of the proof can be reached.
PROOFS = [
    ("formal_frames", "frames/frames.sby", "ingest"),
    ("formal_frames.cover", "frames/frames.sby", "ingest_cover"),
    ("formal_frames.hist", "frames/frames.sby", "hist"),
    ("formal_wait", "wait/wait.sby", "prove"),
    ("formal_wait.limit", "wait/wait.sby", "limit"),
    ("formal_wait.limit_cover", "wait/wait.sby", "limit_cover"),
    ("formal_halve", "halve/halve.sby", "prove"),
    ("formal_halve.cover", "halve/halve.sby", "cover"),
    ("formal_window.write", "window/window.sby", "write"),
    ("formal_window.read", "window/window.sby", "read"),
    ("formal_window.cover", "window/window.sby", "write_cover"),
    ("formal_window.read_cover", "window/window.sby", "read_cover"),
    ("formal_pins.seq", "pins/pins.sby", "seq"),
    ("formal_pins.walk", "pins/pins.sby", "walk"),
    ("formal_pins.seq_cover", "pins/pins.sby", "seq_cover"),
    ("formal_pins.walk_cover", "pins/pins.sby", "walk_cover"),
    ("formal_queue", "queue/queue.sby", "prove"),
    ("formal_queue.cover", "queue/queue.sby", "cover"),
    ("formal_tree", "tree/tree.sby", "prove"),
    ("formal_tree.cover", "tree/tree.sby", "cover"),
    ("formal_stokes", "stokes/stokes.sby", "bmc"),
    ("formal_stokes.cover", "stokes/stokes.sby", "cover"),
]

# Proofs too long for make formal, run only when named with --proof
LONG_PROOFS = [
    ("formal_tree.shipped", "tree/tree.sby", "prove_shipped"),
]


def sby_options(path, task):
    """Return the [options] and the first [engines] line that apply to a task."""
    options = {}
    engine = None
    section = None
    tags = {task} if task else set()
    with open(path, encoding="utf-8") as handle:
        lines = [raw.strip() for raw in handle]
    for line in lines:
        if line.startswith("["):
            section = line.strip("[]")
        elif section == "tasks" and line and task and line.split()[0] == task:
            tags.update(line.split()[1:])
    section = None
    for line in lines:
        if not line or line.startswith("#"):
            continue
        if line.startswith("["):
            section = line.strip("[]")
            continue
        match = re.match(r"^([\w ]+):\s*(.*)$", line)
        if match and section in ("options", "engines"):
            if not tags.intersection(match.group(1).split()):
                continue
            line = match.group(2)
        if section == "options":
            key, _, value = line.partition(" ")
            options[key] = value.strip()
        elif section == "engines" and engine is None:
            engine = line
    return options, engine


def run_proof(name, sby_file, task, build_dir, timeout):
    """Run one proof and return its result line fields."""
    path = os.path.join(FORMAL_DIR, sby_file)
    options, engine = sby_options(path, task)
    work = os.path.join(build_dir, name)
    log_path = os.path.join(build_dir, name + ".log")
    command = ["sby", "-f", "-d", work, path]
    if task:
        command.append(task)
    start = time.monotonic()
    result = "ERROR"
    with open(log_path, "w", encoding="utf-8") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   cwd=os.path.dirname(path), start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
            result = "TIMEOUT"
    seconds = time.monotonic() - start
    text = open(log_path, encoding="utf-8", errors="replace").read()
    if code is not None:
        match = re.search(r"DONE \((\w+), rc=(\d+)\)", text)
        if match:
            result = match.group(1)
        # Only a clean exit with PASS counts
        if code != 0 and result == "PASS":
            result = "ERROR"
    mode = options.get("mode", "prove")
    if result == "PASS" and mode == "cover":
        depth = "every cover reached, depth " + options.get("depth", "20")
    elif result == "PASS" and mode == "bmc":
        depth = "bounded, depth " + options.get("depth", "20")
    elif result == "PASS" and "successful proof by k-induction" in text:
        depth = "unbounded (k-induction, depth %s)" % options.get("depth", "20")
    elif result == "PASS":
        depth = "unbounded"
    else:
        depth = "-"
    return name, engine or "?", result, depth, seconds, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--proof", action="append",
                        help="run only this proof (repeatable), or a long proof by name")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="proofs run in parallel")
    parser.add_argument("--build-dir", default="build/formal",
                        help="output folder, relative to the repository root")
    parser.add_argument("--timeout", type=int, default=300, help="seconds per proof")
    parser.add_argument("--list", action="store_true", help="list proofs, run nothing")
    args = parser.parse_args()

    proofs = [p for p in PROOFS if not args.proof or p[0] in args.proof]
    if args.proof:
        proofs += [p for p in LONG_PROOFS if p[0] in args.proof]
        unknown = set(args.proof) - {p[0] for p in PROOFS + LONG_PROOFS}
        if unknown:
            print("unknown proof: " + ", ".join(sorted(unknown)))
            return 1
    if args.list:
        for name, sby_file, task in proofs:
            print("%s %s %s" % (name, sby_file, task or ""))
        if not args.proof:
            for name, sby_file, task in LONG_PROOFS:
                print("%s %s %s (only with --proof)" % (name, sby_file, task))
        return 0

    build_dir = os.path.join(ROOT, args.build_dir)
    os.makedirs(build_dir, exist_ok=True)
    passed = 0
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for name, sby_file, task in proofs:
            print("start %s" % name, flush=True)
            futures.append(pool.submit(run_proof, name, sby_file, task, build_dir, args.timeout))
        for future in concurrent.futures.as_completed(futures):
            name, engine, result, depth, seconds, log_path = future.result()
            print("%-25s %-18s %-8s %-36s %6.0f s" % (name, engine, result, depth, seconds),
                  flush=True)
            if result == "PASS":
                passed += 1
            else:
                failed += 1
                print("  log: %s" % os.path.relpath(log_path, ROOT), flush=True)
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
