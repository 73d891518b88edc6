#!/usr/bin/env python3
"""Commands for the register test of the shipped build, which refuses tree mode.

The register block is built with tree mode refused, as in cor_top until the
engine executes plans. A commit with TREE_MODE[0] set is refused with
COMMIT_RANGE, whatever its other fields, while the tree registers, the plan
fault input and the saturation count work as in a build that accepts tree
mode. Uses the command format and helpers of the register test
(dv/tests/regs/gen.py).
"""

import importlib.util
from pathlib import Path

SPEC = importlib.util.spec_from_file_location("regs_gen", Path(__file__).resolve().parents[1] / "regs" / "gen.py")
regs = importlib.util.module_from_spec(SPEC)
SPEC.loader.exec_module(regs)

BIG = 1 << 30


def build(rng):
    s = regs.Script(rng)
    s.model = regs.Model(tree_enable=False)
    m = s.model
    tree_regs = {offset: mask for offset, mask in regs.INST_RW.items()
                 if offset in (regs.TREE_MODE, regs.TREE_ENTRIES, regs.TREE_PLAN, regs.TREE_STATE)}

    s.marker("tree registers after reset and their fields")
    for i in range(4):
        for offset in list(tree_regs) + [regs.TREE_SAT_COUNT, regs.TREE_FAULT]:
            s.read(s.inst(i, offset), 0)
        for offset, mask in tree_regs.items():
            for value in (regs.ALL, rng.getrandbits(32), 0):
                s.write(s.inst(i, offset), value)
                s.read(s.inst(i, offset), value & mask)

    s.marker("tree commits refused with COMMIT_RANGE")
    s.chan_commit(3, regs.OK)
    good = dict(ndm=256, nt=16, nf=4, chans=256, entries=3000, base=0, size=BIG)
    for change in [dict(), dict(entries=255), dict(chans=255), dict(nf=3), dict(size=4096), dict(nt=1, entries=0x1FFFF),
                   dict(plan=0x40, state=0x1000)]:
        s.program(0, tree=1, **dict(good, **change))
        assert m.check_instance(0)[0] == regs.RANGE
        s.commit(0, regs.RANGE)
    s.program(0, tree=0, **good)
    s.commit(0, regs.OK)
    s.observe_tree(0)
    s.program(0, tree=1, **good)
    s.commit(0, regs.RANGE)
    s.observe_tree(0)
    s.read(s.inst(0, regs.STATE), s.state_word(0), 0x1FFF)

    s.marker("plan fault input and saturation count")
    s.plan_fault(0, 5, 0x1ABCD)
    s.clear_fault(0)
    s.program(0, tree=0, **good)
    s.commit(0, regs.OK)
    s.plan_fault(0, 3, 0x00100, regs.FAULT_WINDOW)
    s.clear_fault(0)
    for i in range(4):
        s.tree_saturations(i, rng.randint(1, 64), rng.randint(1, 10))

    s.marker("direct commits and a mode commit still answer")
    for _ in range(10):
        s.program(1, ndm=rng.randint(1, 64), nt=rng.randint(16, 256), nf=4, base=1 << 32, size=BIG,
                  step=rng.randint(0, 256))
        s.commit(1)
    s.chan_commit(7, regs.OK)
    s.stop(1)
    return s


def main():
    regs.write_script(build)


if __name__ == "__main__":
    main()
