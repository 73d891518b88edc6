#!/usr/bin/env python3
"""Write the tree-mode trigger cases of the ring trigger test from the model."""

import sys
from dataclasses import dataclass
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from cor_model import search, trigger  # noqa: E402

SEG_LOG2 = 16
MODES = {256: 0, 768: 2, 4096: 7}
REFUSE, ACCEPT = 0, 1


@dataclass
class Candidate:
    sample: int
    dm: int
    width_log2: int


def case(kind, inst, M, nt, pre, post, dm0, dm_step, tree, quota, dm, width_log2, sweep):
    """One request with its span relative to F(t) and the model's verdict.

    The span's offsets from F(t) do not depend on t or F0, so the testbench
    adds them to the frame of the sample that it picks at run time. A
    refusal case runs with an empty token bucket, so a span within the quota
    is refused for its tokens and one beyond it for the quota.
    """
    cfg = search.SearchConfig(nt=nt, dm0=dm0, dm_step=dm_step)
    first, end, need = trigger.span(Candidate(0, dm, width_log2), cfg, 0, pre, post, M, SEG_LOG2,
                                    sweep if tree else None)
    reason = trigger.refusal(True, True, False, need, quota, 0) if kind == REFUSE else trigger.TRIG_OK
    return [kind, inst, MODES[M], nt, pre, post, dm0, dm_step, int(tree), quota, dm, width_log2, sweep, first, end,
            need, reason]


def quota_edge(inst, M, nt, pre, post, dm0, dm_step, quota, dm, width_log2):
    """The two tree requests on either side of the quota: the largest sweep
    whose span fits the quota and the next one."""
    sweep = 0
    if case(REFUSE, inst, M, nt, pre, post, dm0, dm_step, True, quota, dm, width_log2, 0)[15] > quota:
        raise ValueError(f"a sweep of 0 needs more than the quota of {quota} segments")
    while case(REFUSE, inst, M, nt, pre, post, dm0, dm_step, True, quota, dm, width_log2, sweep + 1)[15] <= quota:
        sweep += 1
    return [case(REFUSE, inst, M, nt, pre, post, dm0, dm_step, True, quota, dm, width_log2, value)
            for value in (sweep, sweep + 1)]


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    cases = []

    # At M = 768 the tree span ignores a DM grid that would exceed the quota
    cases += quota_edge(2, 768, 1, 0, 0, 100 << 8, 0, 3, 0, 0)
    # With the tree bit clear the same sweep is ignored and the grid decides
    cases.append(case(REFUSE, 2, 768, 1, 0, 0, 0, 0, False, 3, 0, 0, cases[-1][12]))
    # At M = 4,096 with three frames per sample, a boxcar of two and a trial grid
    cases += quota_edge(2, 4096, 3, 2, 1, 300, 37, 5, 9, 1)
    # The largest sweep of 8,191 samples at two frames per sample
    need = case(REFUSE, 2, 256, 2, 0, 0, 0, 0, True, 0, 0, 0, 8191)[15]
    cases += [case(REFUSE, 2, 256, 2, 0, 0, 0, 0, True, quota, 0, 0, 8191) for quota in (need, need - 1)]
    # An accepted tree span whose dump headers carry it
    cases.append(case(ACCEPT, 1, 256, 4, 3, 5, 300, 37, True, 2, 5, 2, 9))

    with open(outdir / "ring_trig_tree.txt", "w") as handle:
        handle.write(f"{len(cases)}\n")
        for row in cases:
            handle.write(" ".join(str(value) for value in row) + "\n")
    for row in cases:
        kind = "accept" if row[0] == ACCEPT else "refuse"
        print(f"gen: {kind} instance {row[1]} M {list(MODES)[list(MODES.values()).index(row[2])]} tree {row[8]} "
              f"sweep {row[12]} span [F(t) {row[13]:+d}, F(t) {row[14]:+d}) of {row[15]} segments, quota {row[9]}, "
              f"reason {row[16]}")


if __name__ == "__main__":
    main()
