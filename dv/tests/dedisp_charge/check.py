#!/usr/bin/env python3
"""Check the engine clocks of every job of the dedispersion engine test against its charge."""

import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "dedisp"))

import check as dedisp  # noqa: E402


def main():
    outdir = Path(sys.argv[1])
    scenario = json.loads((outdir / "scenario.json").read_text())
    instances = {int(key): value for key, value in scenario["instances"].items()}
    for index, inst in instances.items():
        print(f"check: instance {index}: C {inst['channels']}, N_DM {inst['ndm']}, DM0 {inst['dm0']}, "
              f"step {inst['step']}")
    lines = (outdir / "grants.txt").read_text().splitlines()
    grids, failures = dedisp.block_grids(lines, instances, scenario.get("switch"))
    failures += dedisp.check_job_charges(lines, instances, grids, scenario["mode"])
    if failures:
        print(f"check: FAILED, {failures} failures")
        return 1
    print("check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
