#!/usr/bin/env python3
"""Merge the Verilator coverage of the test runs and check it against its targets."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
UNREACHED = ROOT / "dv" / "coverage_unreached.txt"
TEST_PLAN = ROOT / "doc" / "test_plan.rst"
DATA_NAME = "coverage.dat"
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
PASS_LINE = re.compile(r"^TEST PASSED\b", re.MULTILINE)
COVER_NAME = re.compile(r"``((?:cover_\w+)|(?:cg_\w+\.\w+\.\w+(?:\[\d+\])?))``")
BRANCH_ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
RTL_DIR = "rtl/"
MODEL_DIR = "rtl/asap7/"
TARGET = 90.0
MODULE = re.compile(r"^\s*module\s+\w+", re.MULTILINE)


class DataError(Exception):
    pass


def parse_fields(text):
    """Split a point's key into its fields, which Verilator separates by 0x01 and 0x02."""
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            raise DataError(f"field without a value: {item!r}")
        key, value = item.split("\x02", 1)
        fields[key] = value
    return fields


def source_lines(text):
    """Expand a point's line list, such as 105,117,126-131."""
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_data(path):
    """Return the points of one data file as (fields, count)."""
    text = path.read_text(errors="replace")
    rows = text.splitlines()
    if not rows or rows[0].strip() != HEADER:
        raise DataError(f"{path}: no coverage header")
    points = []
    for number, row in enumerate(rows[1:], 2):
        if not row.strip():
            continue
        match = POINT.match(row)
        if not match:
            raise DataError(f"{path}:{number}: cannot parse {row[:80]!r}")
        try:
            fields = parse_fields(match.group(1))
        except DataError as error:
            raise DataError(f"{path}:{number}: {error}") from None
        for key in ("t", "f"):
            if key not in fields:
                raise DataError(f"{path}:{number}: point without {key}=")
        points.append((fields, int(match.group(2))))
    if not points:
        raise DataError(f"{path}: no coverage points")
    return points


def load_exclusions(path):
    """Each line names a file, or a file and a line range, and then its reason."""
    if not path.is_file():
        raise DataError(f"exclusion file {path.relative_to(ROOT)} is missing")
    exclusions = []
    for number, row in enumerate(path.read_text().splitlines(), 1):
        row = row.strip()
        if not row or row.startswith("#"):
            continue
        target, _, reason = row.partition(" ")
        if not reason.strip():
            raise DataError(f"{path.name}:{number}: exclusion without a reason")
        name, _, span = target.partition(":")
        if span:
            first, _, last = span.partition("-")
            if not first.isdigit() or (last and not last.isdigit()):
                raise DataError(f"{path.name}:{number}: bad line range {span!r}")
            lines = range(int(first), int(last or first) + 1)
        else:
            lines = None
        if not (ROOT / name).is_file():
            raise DataError(f"{path.name}:{number}: no file {name}")
        exclusions.append({"file": name, "lines": lines, "reason": reason.strip(), "row": number, "used": 0})
    return exclusions


def excluded(exclusions, name, lines):
    for exclusion in exclusions:
        if exclusion["file"] != name:
            continue
        if exclusion["lines"] is None or lines & set(exclusion["lines"]):
            exclusion["used"] += 1
            return True
    return False


def load_unreached(path, covers):
    """Each line names a planned cover point that no test reaches yet, then the reason."""
    if not path.is_file():
        raise DataError(f"list of unreached points {path.relative_to(ROOT)} is missing")
    unreached = {}
    for number, row in enumerate(path.read_text().splitlines(), 1):
        row = row.strip()
        if not row or row.startswith("#"):
            continue
        name, _, reason = row.partition(" ")
        if not reason.strip():
            raise DataError(f"{path.name}:{number}: unreached point without a reason")
        if name not in covers:
            raise DataError(f"{path.name}:{number}: {name} is not a cover point of the test plan")
        unreached[name] = reason.strip()
    return unreached


def planned_covers(path):
    """Read the cover names of the test plan's section on cover points."""
    if not path.is_file():
        raise DataError(f"test plan {path.relative_to(ROOT)} is missing")
    text = path.read_text()
    start = text.find("\nCover points\n")
    if start < 0:
        raise DataError("the test plan has no section Cover points")
    section = text[start + 1:]
    following = re.search(r"\n\S[^\n]*\n[-=~^]{4,}\n", section[len("Cover points\n------------\n"):])
    if following:
        section = section[:len("Cover points\n------------\n") + following.start()]
    table = section.find(".. list-table::")
    if table < 0:
        raise DataError("the test plan's cover points have no table")
    names = []
    for name in COVER_NAME.findall(section[table:]):
        if name not in names:
            names.append(name)
    if not names:
        raise DataError("the test plan's cover points name no cover property or bin")
    return names


def ci_runs(runs):
    """Split run folders into those that make test runs in CI and the labels of the others."""
    import run as runner

    simulators = runner.load_simulators()
    tests = {}
    kept = []
    moved = []
    for folder in runs:
        name, sim, seed_dir = folder.parts[-3:]
        if name not in tests:
            cfg = ROOT / "dv" / "tests" / name / "test.cfg"
            if not cfg.is_file():
                raise ValueError(f"no dv/tests/{name}/test.cfg for the run folder {name}/{sim}/{seed_dir}")
            test = runner.Test(name, cfg)
            test.release, unknown = runner.resolve_sims(test.release, simulators)
            if unknown:
                raise ValueError(f"{name}: release= names unknown simulator {' '.join(unknown)}")
            tests[name] = test
        test = tests[name]
        seed = int(seed_dir.removeprefix("seed"))
        if seed not in test.seeds or test.in_release(sim, seed):
            moved.append(f"{name}/{seed_dir}")
        else:
            kept.append(folder)
    return kept, moved


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default="build/tests", help="test output folder of make test")
    parser.add_argument("--exclusions", default=str(EXCLUSIONS.relative_to(ROOT)), help="exclusion file")
    parser.add_argument("--unreached", default=str(UNREACHED.relative_to(ROOT)),
                        help="list of the cover points that no test reaches yet, with reasons")
    parser.add_argument("--uncovered", default="build/coverage/uncovered.txt",
                        help="list of the points not hit, written for review")
    parser.add_argument("--ci-only", action="store_true",
                        help="merge only the runs that make test keeps in CI, leaving out those that the "
                             "release keys of each test.cfg move to the release target, so that a run of "
                             "every run shows whether CI alone keeps the coverage")
    args = parser.parse_args()
    build = ROOT / args.build_dir
    failures = []

    # Find every Verilator run and its data
    try:
        exclusions = load_exclusions(ROOT / args.exclusions)
        covers = planned_covers(TEST_PLAN)
        unreached = load_unreached(ROOT / args.unreached, covers)
    except DataError as error:
        print(f"coverage: {error}")
        print("coverage: FAILED")
        return 1
    runs = sorted(path.parent for path in build.glob("*/verilator/seed*/sim.log"))
    if args.ci_only:
        try:
            runs, moved = ci_runs(runs)
        except (OSError, ValueError, KeyError) as error:
            print(f"coverage: cannot read the release keys: {error}")
            print("coverage: FAILED")
            return 1
        print(f"coverage: leaving out {len(moved)} runs that CI does not run: {' '.join(moved) or 'none'}")
    if not runs:
        print(f"coverage: no Verilator run under {args.build_dir}, run make test first")
        print("coverage: FAILED")
        return 1
    print(f"coverage: reading {len(runs)} Verilator runs under {args.build_dir}", flush=True)

    # Merge the points of every run by source position, over all instances
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(int)
    user = defaultdict(int)
    groups = defaultdict(int)
    reached = defaultdict(set)
    owners = defaultdict(set)
    for run in runs:
        label = "/".join(run.relative_to(build).parts)
        data = run / DATA_NAME
        if not data.is_file():
            failures.append(f"{label}: no {DATA_NAME}")
            continue
        if not PASS_LINE.search((run / "sim.log").read_text(errors="replace")):
            print(f"note  {label} did not pass, its coverage is still merged")
        try:
            points = read_data(data)
        except DataError as error:
            failures.append(str(error))
            continue
        for fields, count in points:
            kind = fields["t"]
            name = fields["f"]
            if kind == "user":
                key = fields.get("o", fields.get("h", "?"))
                owners[key].add(fields.get("page", "?"))
                user[key] += count
                if count:
                    reached[key].add(run.relative_to(build).parts[0])
                continue
            if kind == "covergroup":
                key = fields.get("h", "?")
                groups[key] += count
                if count:
                    reached[key].add(run.relative_to(build).parts[0])
                continue
            if not name.startswith(RTL_DIR) or name.startswith(MODEL_DIR):
                continue
            if kind not in ("line", "branch"):
                failures.append(f"{label}: unknown point type {kind} in {name}")
                continue
            if "l" not in fields or "n" not in fields:
                failures.append(f"{label}: point without its line or column in {name}")
                continue
            position = (name, int(fields["l"]), int(fields["n"]), fields.get("o", ""))
            if kind == "line":
                span = frozenset(source_lines(fields.get("S", fields["l"])))
                lines[position][span] += count
            if kind == "branch" or fields.get("o") in BRANCH_ARMS:
                branches[position] += count

    # Count lines, where a line is hit only if every point on it was hit
    per_file = defaultdict(lambda: {"lines": {}, "arms": [0, 0]})
    for position, spans in lines.items():
        name = position[0]
        for span, count in spans.items():
            if excluded(exclusions, name, set(span)):
                continue
            for number in span:
                hit = per_file[name]["lines"].get(number, True)
                per_file[name]["lines"][number] = hit and count > 0
    for position, count in branches.items():
        name, number = position[0], position[1]
        if excluded(exclusions, name, {number}):
            continue
        per_file[name]["arms"][0] += 1
        per_file[name]["arms"][1] += count > 0

    # Report per file and in total
    uncovered = []
    total_lines = [0, 0]
    total_arms = [0, 0]
    print(f"{'file':<36} {'lines':>15} {'branches':>15}")
    for name in sorted(per_file):
        line_hits = per_file[name]["lines"]
        hit = sum(line_hits.values())
        arms, arms_hit = per_file[name]["arms"]
        total_lines[0] += len(line_hits)
        total_lines[1] += hit
        total_arms[0] += arms
        total_arms[1] += arms_hit
        line_pct = 100.0 * hit / len(line_hits) if line_hits else 100.0
        arm_pct = 100.0 * arms_hit / arms if arms else 100.0
        mark = "  below target" if min(line_pct, arm_pct) < TARGET else ""
        print(f"{name:<36} {hit:>5}/{len(line_hits):<5} {line_pct:5.1f}% "
              f"{arms_hit:>4}/{arms:<4} {arm_pct:5.1f}%{mark}")
        uncovered.extend(f"{name}:{number} line" for number in sorted(line_hits) if not line_hits[number])
    for position, count in sorted(branches.items()):
        if count == 0 and not excluded(exclusions, position[0], {position[1]}):
            uncovered.append(f"{position[0]}:{position[1]} branch {position[3]} (column {position[2]})")
    # Name the module files without points, which hold only wiring or assertions or were not built
    for path in sorted((ROOT / RTL_DIR).rglob("*.sv")):
        name = str(path.relative_to(ROOT))
        if name.startswith(MODEL_DIR) or name in per_file or not MODULE.search(path.read_text()):
            continue
        print(f"{name:<36} no line or branch point")
    if total_lines[0] == 0 or total_arms[0] == 0:
        failures.append("no RTL line or branch point in the data")
    line_total = 100.0 * total_lines[1] / max(total_lines[0], 1)
    arm_total = 100.0 * total_arms[1] / max(total_arms[0], 1)
    print(f"{'total':<36} {total_lines[1]:>5}/{total_lines[0]:<5} {line_total:5.1f}% "
          f"{total_arms[1]:>4}/{total_arms[0]:<4} {arm_total:5.1f}%")
    if line_total < TARGET:
        failures.append(f"line coverage {line_total:.1f}% is below {TARGET:.0f}%")
    if arm_total < TARGET:
        failures.append(f"branch coverage {arm_total:.1f}% is below {TARGET:.0f}%")
    uncovered_path = ROOT / args.uncovered
    uncovered_path.parent.mkdir(parents=True, exist_ok=True)
    uncovered_path.write_text("".join(f"{entry}\n" for entry in uncovered))
    print(f"coverage: {len(uncovered)} points not hit, listed in {args.uncovered}")

    # Report exclusions, of which each must still match a point
    for exclusion in exclusions:
        where = exclusion["file"]
        if exclusion["lines"] is not None:
            where += f":{exclusion['lines'].start}-{exclusion['lines'].stop - 1}"
        print(f"excluded {where}: {exclusion['reason']}")
        if not exclusion["used"]:
            failures.append(f"exclusion on row {exclusion['row']} ({where}) matches no point")

    # Cover properties are counted by name, which must be unique
    for name, pages in sorted(owners.items()):
        if len(pages) > 1:
            failures.append(f"cover property {name} is declared in {' and '.join(sorted(pages))}")

    # Report every cover point of the plan with its count
    print("cover point counts:")
    counts = dict(user)
    counts.update(groups)
    for name in covers:
        if name in user:
            count = user[name]
            tests = reached[name]
        else:
            matches = [key for key in groups if key == name or key.endswith("." + name)]
            count = sum(groups[key] for key in matches) if matches else None
            tests = set().union(*(reached[key] for key in matches)) if matches else set()
        if count is None:
            failures.append(f"cover point {name} is in no data file")
            print(f"  {name:<44} missing")
            continue
        if count == 0 and name in unreached:
            print(f"  {name:<44} {count:>9}  not reached (listed): {unreached[name]}")
            continue
        print(f"  {name:<44} {count:>9}  {' '.join(sorted(tests))}")
        if count == 0:
            failures.append(f"cover point {name} was never hit")
        elif name in unreached:
            failures.append(f"cover point {name} is listed as not reached but was hit, remove its line")
    unplanned = sorted(name for name in counts if name not in covers and
                       not any(name.endswith("." + cover) for cover in covers))
    for name in unplanned:
        print(f"  {name:<44} {counts[name]} (not in the test plan)")

    for failure in failures:
        print(f"coverage: {failure}")
    print("coverage: FAILED" if failures else "coverage: passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
