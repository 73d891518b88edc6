#!/usr/bin/env python3
"""Summary of a full-design synthesis run: area, flops, macros and timing by unit."""

import re
import sys
from collections import defaultdict
from pathlib import Path

TOP = "cor_top"
FLOP = re.compile(r"(DFF|SDF|DHL|DLL)")
MACRO = re.compile(r"fake(ram|regfile)")
OTHER_LINE = re.compile(r"\s+\d+\s+-\s+\S+( bits)?$|\s*Chip area for (top )?module '.*': [\d.]+$|"
                        r"\s*of which used for sequential elements: ")


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{name} is missing or empty")
    return path.read_text()


def number(text, pattern, name):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"{name}: no line matches {pattern!r}")
    return float(match.group(1))


def parse_results(text):
    """Totals of report_results."""
    return {
        "cells": int(number(text, r"^cells (\d+)$", "results.txt")),
        "registers": int(number(text, r"^registers (\d+)$", "results.txt")),
        "area": number(text, r"^area ([\d.]+)$", "results.txt"),
        "worst": number(text, r"^worst slack (-?[\d.]+)$", "results.txt"),
        "tns": number(text, r"^total negative slack (-?[\d.]+)$", "results.txt"),
    }


def parse_cells(text):
    """Area, flops and macros of each module of the cell usage report."""
    modules = {}
    for block in re.split(r"^=== ", text, flags=re.MULTILINE)[1:]:
        head, _, body = block.partition("\n")
        name = head.strip().rstrip("=").strip()
        if name == "design hierarchy":
            continue
        entry = {"area": None, "flops": 0, "macros": 0}
        for line in body.splitlines():
            fields = line.split()
            if not fields or OTHER_LINE.match(line):
                continue
            if len(fields) != 3 or not re.fullmatch(r"\d+", fields[0]) or not re.fullmatch(r"[\d.]+", fields[1]):
                raise ReportError(f"cells.txt: cannot parse: {line.strip()[:120]}")
            if fields[2] == "cells":
                entry["area"] = float(fields[1])
            elif MACRO.match(fields[2]):
                entry["macros"] += int(fields[0])
            elif FLOP.match(fields[2]):
                entry["flops"] += int(fields[0])
        if entry["area"] is None:
            raise ReportError(f"cells.txt: module {name} has no cell total")
        modules[name] = entry
    if TOP not in modules:
        raise ReportError(f"cells.txt: no section for {TOP}")
    return modules


def parse_instances(path):
    """Unit instances of the top module of the netlist, and the module of each."""
    instances = {}
    inside = False
    with path.open() as netlist:
        for line in netlist:
            if line.startswith(f"module {TOP}("):
                inside = True
            elif inside and line.startswith("endmodule"):
                break
            elif inside:
                match = re.match(r"\s+(cor_\w+)\s+\\?(\S+)\s*\($", line)
                if match:
                    instances[match.group(2)] = match.group(1)
    if not instances:
        raise ReportError(f"{path.name}: no unit instance found in module {TOP}")
    return instances


def parse_paths(text):
    """Paths of report_checks, worst first: endpoint, slack and the path's lines."""
    paths = []
    for line in text.splitlines():
        if line.startswith("Endpoint "):
            match = re.match(r"Endpoint (\S+), slack (-?[\d.]+)$", line)
            if not match:
                raise ReportError(f"paths.txt: cannot parse: {line[:120]}")
            paths.append((match.group(1), float(match.group(2)), [line]))
        elif line.strip() and not line.startswith("#"):
            if not paths:
                raise ReportError(f"paths.txt: a line before the first endpoint: {line[:120]}")
            paths[-1][2].append(line)
    if not paths:
        raise ReportError("paths.txt: no path")
    for endpoint, _, lines in paths:
        if not any(re.match(r"\s*-?[\d.]+\s+slack", line) for line in lines):
            raise ReportError(f"paths.txt: the path to {endpoint} has no slack line")
    return paths


def parse_estimate(log):
    """Cells, area and slack of the layout estimate at the end of the run."""
    match = re.search(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); the clock of (\d+) ps "
                      r"is (met with|missed by) (-?\d+) ps", log)
    if not match:
        raise ReportError("synth.log: no FLOW-040 line with cells, area and slack")
    slack = float(match.group(6))
    return {"period": int(match.group(4)), "slack": slack if match.group(5) == "met with" else -slack}


def parse_estimate_paths(text):
    """Latest paths of the layout estimate: start, end and slack."""
    paths = []
    for line in text.splitlines():
        if line.startswith("Path from "):
            match = re.match(r"Path from (\S+) to (\S+): .*slack (-?[\d.]+)$", line)
            if not match:
                raise ReportError(f"estimate.txt: cannot parse: {line[:120]}")
            paths.append((match.group(1), match.group(2), float(match.group(3))))
    if not paths:
        raise ReportError("estimate.txt: no path")
    return paths


def unit_of(pin, instances):
    """Unit instance that holds a pin, or the top itself."""
    head = pin.split("/", 1)[0]
    return head if head in instances and "/" in pin else TOP


def main():
    folder = Path(sys.argv[1])
    print(f"synth: reading the reports in {folder}")
    try:
        log = read(folder, "synth.log")
        results = parse_results(read(folder, "results.txt"))
        wns = number(read(folder, "wns.txt"), r"^wns (-?[\d.]+)$", "wns.txt")
        tns = number(read(folder, "tns.txt"), r"^tns (-?[\d.]+)$", "tns.txt")
        estimate = parse_estimate(log)
        modules = parse_cells(read(folder, "cells.txt"))
        memories = read(folder, "memories.txt")
        paths = parse_paths(read(folder, "paths.txt"))
        estimate_paths = parse_estimate_paths(read(folder, "estimate.txt"))
        if not (folder / f"{TOP}.v").is_file():
            raise ReportError(f"{TOP}.v is missing")
        instances = parse_instances(folder / f"{TOP}.v")
    except (OSError, ReportError) as error:
        print(f"synth: FAILED, {error}")
        return 1

    missing = sorted({module for module in instances.values() if module not in modules})
    if missing:
        print(f"synth: FAILED, cells.txt has no section for {' '.join(missing)}")
        return 1

    # Group the listed endpoints by unit instance
    worst = {}
    failing = defaultdict(int)
    for pin, slack, lines in paths:
        unit = unit_of(pin, instances)
        if unit not in worst or slack < worst[unit][1]:
            worst[unit] = (pin, slack, lines)
        if slack < 0:
            failing[unit] += 1
    listed_all = paths[-1][1] >= 0

    # Memories that no wrapper maps to a macro and that exceed the macro threshold
    large = []
    for line in memories.splitlines():
        match = re.match(r"(\S+) (\S+): (\d+) x (\d+) = (\d+) bits", line)
        if match and int(match.group(5)) > 4096:
            large.append(f"{match.group(1)} {match.group(2)} ({match.group(5)} bits)")

    lines = [
        f"Synthesis of {TOP} at the slow corner, clock {estimate['period']} ps",
        f"cells {results['cells']}, registers {results['registers']}, area {results['area']:.1f} um2",
        f"worst slack by the layout estimate (buffers, wires, clock tree): {estimate['slack']:.0f} ps",
        f"worst negative slack by ideal clock and fan-out wires, before buffering: WNS {wns:.1f} ps, "
        f"TNS {tns:.1f} ps",
        "",
        "Slack and failing endpoints by unit are timed by ideal clock and fan-out wires, before buffering.",
        f"{'unit':34} {'module':24} {'area um2':>10} {'flops':>7} {'macros':>6} {'slack ps':>9} {'failing':>8}",
    ]
    rows = sorted(instances.items(), key=lambda item: worst.get(item[0], ("", float("inf"), None))[1])
    for instance, module in rows:
        entry = modules[module]
        slack = worst.get(instance, (None, None, None))[1]
        count = failing.get(instance, 0)
        shown = f"{slack:9.1f}" if slack is not None else f"{'>' + format(paths[-1][1], '.1f'):>9}"
        more = "" if listed_all or count == 0 else "+"
        lines.append(f"{instance:34} {module:24} {entry['area']:10.1f} {entry['flops']:7d} {entry['macros']:6d} "
                     f"{shown} {str(count) + more:>8}")
    top = modules[TOP]
    lines.append(f"{TOP + ' glue':34} {TOP:24} {top['area']:10.1f} {top['flops']:7d} {top['macros']:6d}")
    lines.append("")
    lines.append(f"{len(paths)} worst endpoints listed" +
                 ("" if listed_all else ", a count with + has more failing endpoints past the list"))
    lines.append("Worst path of each unit, before buffering:")
    for instance, _ in rows:
        if instance in worst and worst[instance][1] < 0:
            lines.append("")
            lines.extend(f"  {line}" for line in worst[instance][2])
    if large:
        lines.append("Memories built from registers over 4,096 bits:")
        lines.extend(f"  {entry}" for entry in large)
    lines.append("")
    lines.append("Latest paths of each kind by the layout estimate (start, end):")
    for start, end, slack in estimate_paths:
        lines.append(f"  {slack:9.1f}  {unit_of(start, instances)} -> {unit_of(end, instances)}: {start} -> {end}")

    summary = "\n".join(lines) + "\n"
    (folder / "summary.txt").write_text(summary)
    print(summary, end="")
    print(f"synth: done, summary in {folder / 'summary.txt'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
