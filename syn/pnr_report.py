#!/usr/bin/env python3
"""Sign-off summary of one layout run, read from the flow's reports."""

import json
import re
import sys
import time
from pathlib import Path

CHECKS = ("setup", "hold")
ENDPOINT = re.compile(r"(\S+) \((\S+)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
PATH_STEP = re.compile(r"\s*-?[\d.]+\s+-?[\d.]+ [v^] (\S+) \((\S+)\)$")
MACRO = re.compile(r"fake(ram|regfile)")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{path.name} is missing or empty")
    return path.read_text()


def sections(text):
    """Sections of the sign-off report by title."""
    parts = {}
    title = None
    for line in text.splitlines():
        if line.startswith("=== "):
            title = line[4:].strip()
            parts[title] = []
        elif title is not None:
            parts[title].append(line)
    return parts


def section(parts, title):
    if title not in parts:
        raise ReportError(f"6_signoff.rpt has no section '{title}'")
    return [line for line in parts[title] if line.strip()]


def parse_endpoints(lines, title):
    """Failing endpoints of one corner and check: count, worst and total slack."""
    slacks = []
    for line in lines:
        if line == "No paths found.":
            continue
        if re.match(r"(min|max)_delay/(hold|setup) group \S+$", line) or line.startswith("-----"):
            continue
        if re.match(r"\s*Required\s+Actual$", line) or re.match(r"Endpoint\s+Delay\s+Delay\s+Slack$", line):
            continue
        match = ENDPOINT.match(line.strip())
        if not match:
            raise ReportError(f"{title}: cannot parse: {line.strip()[:120]}")
        slacks.append(float(match.group(5)))
    return slacks


def parse_path(lines, title):
    """Start, end, slack and logic depth of a worst path."""
    if lines == ["No paths found."]:
        return None
    start = end = slack = None
    depth = 0
    for line in lines:
        if line.startswith("Startpoint: "):
            start = line.split()[1]
        elif line.startswith("Endpoint: "):
            end = line.split()[1]
        elif re.match(r"\s*-?[\d.]+\s+slack \((MET|VIOLATED)\)$", line):
            slack = float(line.split()[0])
        elif slack is None and "data arrival time" not in line:
            step = PATH_STEP.match(line)
            if step and not step.group(1).endswith(("/CLK", "/D")) and "/" in step.group(1):
                depth += 1
    if start is None or end is None or slack is None:
        raise ReportError(f"{title}: no start, end or slack line")
    # The launching register's clock-to-output arc is no logic level
    return {"start": start, "end": end, "slack": slack, "depth": max(depth - 1, 0)}


def parse_drc(path):
    """Violation count of the router's DRC report (empty when clean)."""
    if not path.is_file():
        raise ReportError(f"{path.name} is missing")
    count = 0
    for line in path.read_text().splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not re.match(r"\s*(srcs|bbox|layer|comment|type|cell|net|inst|obs|pin)\b", line.strip()):
            raise ReportError(f"{path.name}: cannot parse: {line.strip()[:120]}")
    return count


def count_cells(path):
    """Cells and macros of the routed netlist, physical-only cells left out."""
    text = read(path)
    cells = macros = 0
    for match in re.finditer(r"^\s*([A-Za-z_]\w*)\s+(\\\S+\s|[A-Za-z_]\w*)\s*\(\.", text, re.MULTILINE):
        cells += 1
        if MACRO.match(match.group(1)):
            macros += 1
    if cells == 0:
        raise ReportError(f"{path.name}: no cell instance found")
    return cells, macros


def main():
    folder, unit, size_name = Path(sys.argv[1]), sys.argv[2], sys.argv[3]
    variant = f"{unit}_{size_name}"
    reports = folder / "reports" / "asap7" / "coriander" / variant
    results = folder / "results" / "asap7" / "coriander" / variant
    print(f"pnr report: reading {reports}")
    summary = {"unit": unit, "sizes": size_name}
    paths = {}
    try:
        parts = sections(read(reports / "6_signoff.rpt"))
        head = read(reports / "6_signoff.rpt").splitlines()[0].split()
        corners = head[head.index("corners") + 1:]
        if sorted(corners) != ["BC", "WC"]:
            raise ReportError(f"6_signoff.rpt: corners {corners}, expected WC and BC")
        for corner in corners:
            for check in CHECKS:
                title = f"{corner} {check}"
                slacks = parse_endpoints(section(parts, f"{title} endpoints"), title)
                worst = parse_path(section(parts, f"{title} worst path"), title)
                summary[f"{title} failing"] = len(slacks)
                summary[f"{title} tns"] = round(sum(slack for slack in slacks if slack < 0), 1)
                summary[f"{title} wns"] = worst["slack"] if worst else None
                paths[title] = worst
        gaps = section(parts, "port delays")
        summary["port delay gaps"] = len(gaps)
        reset = section(parts, "reset paths")
        summary["reset timed"] = all(any(f"{kind}_delay/{check} group" in line for line in reset)
                                     for kind, check in (("min", "hold"), ("max", "setup")))
        wiring = section(parts, "wiring")
        match = re.fullmatch(r"wiring faults (\d+)", wiring[-1].strip()) if wiring else None
        if not match:
            raise ReportError("6_signoff.rpt: no wiring fault count")
        summary["wiring faults"] = int(match.group(1))
        summary["drc"] = parse_drc(reports / "5_route_drc.rpt")
        summary["cells"], summary["macros"] = count_cells(results / "6_final.v")
        start = folder / "start_time"
        summary["minutes"] = round((time.time() - float(read(start))) / 60, 1)
    except (OSError, ValueError, ReportError) as error:
        print(f"pnr report: FAILED, {error}")
        return 1

    # Judge the run against the sign-off rules
    misses = []
    for corner in corners:
        for check in CHECKS:
            title = f"{corner} {check}"
            wns = summary[f"{title} wns"]
            if wns is not None and wns < 0:
                misses.append(f"{title} WNS {wns} ps, TNS {summary[title + ' tns']} ps, "
                              f"{summary[title + ' failing']} endpoints")
    if summary["drc"]:
        misses.append(f"{summary['drc']} router DRC violations")
    if summary["wiring faults"]:
        misses.append(f"{summary['wiring faults']} wiring faults (nets not fully routed)")
    if summary["port delay gaps"]:
        misses.append("ports without a minimum and a maximum delay: " + "; ".join(gaps[:5]))
    if not summary["reset timed"]:
        misses.append("the reset port has no timed setup and hold paths")

    lines = [f"Layout of {unit} at sizes '{size_name}': {summary['cells']} cells, {summary['macros']} macros, "
             f"{summary['minutes']} min"]
    for corner in corners:
        for check in CHECKS:
            title = f"{corner} {check}"
            worst = paths[title]
            shown = f"{worst['slack']:.1f}" if worst else "no path"
            lines.append(f"  {title:9} WNS {shown:>8} ps  TNS {summary[title + ' tns']:>10.1f} ps  "
                         f"failing {summary[title + ' failing']}")
            if worst and worst["slack"] < 0:
                lines.append(f"            worst path {worst['start']} -> {worst['end']}, "
                             f"logic depth {worst['depth']}")
    lines.append(f"  router DRC violations {summary['drc']}, wiring faults {summary['wiring faults']}, "
                 f"port delay gaps {summary['port delay gaps']}, reset timed {summary['reset timed']}")
    summary["paths"] = paths
    summary["passed"] = not misses
    (folder / "summary.json").write_text(json.dumps(summary, indent=1) + "\n")
    (folder / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    if misses:
        for miss in misses:
            print(f"pnr report: MISSED, {miss}")
        return 1
    print(f"pnr report: passed, {unit} routed and timed at both corners")
    return 0


if __name__ == "__main__":
    sys.exit(main())
