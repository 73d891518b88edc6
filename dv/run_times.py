#!/usr/bin/env python3
"""Sum the build and run times that dv/run.py logged, per test and simulator.

The runner logs wall and processor seconds of each build and run. The sums use
the processor seconds where the log holds them, since on a loaded machine the
wall time of a run says more about the load than about the run.
"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

RUN_LINE = re.compile(r"^(PASS|FAIL|KNOWN FAIL)\S*(?: \(listed as known failure\))? +(\S+) \[(\S+) seed (\d+)\] "
                      r"(\d+) s(?:, (\d+) s cpu)?")
BUILD_LINE = re.compile(r"^built (\S+) \[(\S+)\] in (\d+) s(?:, (\d+) s cpu)?")
FINISH_LINE = re.compile(r"^finished in (\d+) s, (\d+) s of builds and runs")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", help="output of dv/run.py or make test")
    parser.add_argument("--jobs", type=int, action="append", help="estimate the wall time at this many jobs")
    args = parser.parse_args()

    # Collect the logged times
    runs = defaultdict(lambda: defaultdict(list))
    builds = {}
    finish = None
    wall_only = 0
    for line in Path(args.log).read_text(errors="replace").splitlines():
        match = RUN_LINE.match(line)
        if match:
            runs[match.group(2)][match.group(3)].append(int(match.group(6) or match.group(5)))
            wall_only += match.group(6) is None
            continue
        match = BUILD_LINE.match(line)
        if match:
            # Two builds of one top with different file lists are both counted
            name = f"{match.group(1)} [{match.group(2)}]"
            count = sum(1 for key in builds if key.split(" #")[0] == name)
            builds[name + (f" #{count + 1}" if count else "")] = int(match.group(4) or match.group(3))
            wall_only += match.group(4) is None
            continue
        match = FINISH_LINE.match(line)
        if match:
            finish = (int(match.group(1)), int(match.group(2)))
    if not runs:
        print(f"run_times: no run in {args.log}")
        return 1

    # Report runs per test and builds
    if wall_only:
        print(f"{wall_only} builds and runs logged no processor time, their wall time is used")
    simulators = sorted({sim for test in runs.values() for sim in test})
    print(f"{'test':<24}" + "".join(f" {sim + ' s':>12} {'longest':>8}" for sim in simulators))
    totals = defaultdict(int)
    longest = 0
    for name in sorted(runs, key=lambda name: -sum(sum(times) for times in runs[name].values())):
        row = f"{name:<24}"
        for sim in simulators:
            times = runs[name].get(sim, [])
            totals[sim] += sum(times)
            longest = max(longest, max(times, default=0))
            row += f" {sum(times):>12} {max(times, default=0):>8}"
        print(row)
    print(f"{'runs':<24}" + "".join(f" {totals[sim]:>12} {'':>8}" for sim in simulators))
    for name, seconds in sorted(builds.items(), key=lambda item: -item[1]):
        print(f"build {name:<30} {seconds:>6} s")
    build_total = sum(builds.values())
    total = build_total + sum(totals.values())
    print(f"builds {build_total} s, runs {sum(totals.values())} s, together {total} s")
    if finish:
        print(f"the runner logged {finish[0]} s of wall time and {finish[1]} s of builds and runs")

    # Estimate the wall time at other job counts, never below the longest build and its longest run
    floor = max(builds.values(), default=0) + longest
    for jobs in args.jobs or []:
        print(f"at {jobs} jobs: about {max(total / jobs, floor):.0f} s "
              f"(the work divided by the jobs, at least {floor} s for the longest build and run)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
