#!/usr/bin/env python3
"""Commands for the register test of checks against a held window or N_f change.

An accepted commit of a running instance that changes its window or N_f takes
effect at the stream's next block boundary. A commit, ring enable or mode
commit decided in between must see the accepted values, because they are the
ones the stream restarts with. Uses the command format and helpers of the
register test (dv/tests/regs/gen.py).
"""

import importlib.util
import random
import sys
from pathlib import Path

SPEC = importlib.util.spec_from_file_location("regs_gen", Path(__file__).resolve().parents[1] / "regs" / "gen.py")
regs = importlib.util.module_from_spec(SPEC)
SPEC.loader.exec_module(regs)

BIG = 1 << 30
MODE_768, MODE_1024 = 2, 3


def held_commit(s, i, expect_state):
    """Commit instance i while its restart waits, and check the accepted result."""
    m = s.model
    result, load = m.check_instance(i)
    assert result == regs.OK
    s.write(s.inst(i, regs.CMD), 1)
    s.poll(s.inst(i, regs.STATE), 0, 1 << 12)
    m.result[i], m.load[i] = regs.OK, load
    s.read(s.inst(i, regs.STATE), expect_state | (regs.OK << 8), 0x1FFF)


def expect_commit(s, i, result, state):
    """Commit instance i and check the result the specification gives."""
    s.write(s.inst(i, regs.CMD), 1)
    s.poll(s.inst(i, regs.STATE), 0, 1 << 12)
    s.read(s.inst(i, regs.STATE), state | (result << 8), 0x1FFF)


def settle(s):
    """Stop every instance and clear its interrupts, back to a clean state."""
    for i in range(4):
        s.write(s.inst(i, regs.CMD), 2)
        s.write(s.inst(i, regs.INST_IRQ_STATUS), 0x3F)
        s.emit("S", 11, i)
    restarts, mode = s.model.restarts, s.model.mode
    s.model.reset()
    s.model.restarts, s.model.mode = restarts, mode


def build(rng):
    s = regs.Script(rng)
    good = dict(ndm=64, dm0=0, step=256, nt=16, nf=1, size=BIG)
    old_base, new_base = 1 << 32, 2 << 32

    s.marker("reset values")
    for addr, value in [(regs.ID, regs.ID_VALUE), (regs.VERSION, regs.VERSION_VALUE), (regs.CAPS, regs.CAPS_VALUE)]:
        s.read(addr, value)
    for i in range(4):
        s.read(s.inst(i, regs.STATE), 0)

    s.marker("an instance commit against another instance's held window")
    s.program(0, base=old_base, **good)
    s.commit(0, regs.OK)
    s.emit("S", 11, 0 | (300 << 32))
    s.program(0, base=new_base, **good)
    held_commit(s, 0, regs.RUNNING)
    s.program(1, base=new_base + (1 << 20), **good)
    expect_commit(s, 1, regs.OVERLAP, regs.IDLE)
    settle(s)

    s.marker("a ring enable against an instance's held window")
    s.program(0, base=old_base, **good)
    s.commit(0, regs.OK)
    s.emit("S", 11, 0 | (300 << 32))
    s.program(0, base=new_base, **good)
    held_commit(s, 0, regs.RUNNING)
    s.write(regs.RING_BASE_LO, (new_base + (1 << 20)) & regs.ALL)
    s.write(regs.RING_BASE_HI, (new_base + (1 << 20)) >> 32)
    s.write(regs.RING_SEG, 16 | (16 << 16))
    s.write(regs.RING_CTRL, 1)
    s.poll(regs.RING_STATUS, 1 << 1, 1 << 1)
    s.read(regs.RING_CTRL, 0, 1)
    s.write(regs.RING_CTRL, 0)
    settle(s)

    s.marker("a mode commit against an instance's held N_f")
    s.write(regs.CHAN_MODE, MODE_768)
    s.write(regs.CHAN_COMMIT, 1)
    s.poll(regs.CHAN_STATUS, 0, 1)
    s.read(regs.CHAN_STATUS, 0, 0xF3)
    s.read(regs.CHAN_ACTIVE, MODE_768, 0x7)
    s.model.mode = MODE_768
    s.program(0, base=old_base, **good)
    s.commit(0, regs.OK)
    s.emit("S", 11, 0 | (300 << 32))
    s.program(0, base=old_base, **dict(good, nf=3))
    held_commit(s, 0, regs.RUNNING)
    s.write(regs.CHAN_MODE, MODE_1024)
    s.write(regs.CHAN_COMMIT, 1)
    s.poll(regs.CHAN_STATUS, 0, 1)
    s.read(regs.CHAN_STATUS, (regs.NF << 4) | (1 << 1), 0xF3)
    settle(s)

    s.marker("registers still answer")
    for _ in range(40):
        value = rng.getrandbits(32)
        s.write(regs.SCRATCH, value)
        s.read(regs.SCRATCH, value)
    return s


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    outdir.mkdir(parents=True, exist_ok=True)
    script = build(random.Random(seed))
    (outdir / "commands.txt").write_text("\n".join(script.lines) + "\n")
    print(f"wrote {len(script.lines)} commands to {outdir / 'commands.txt'}")


if __name__ == "__main__":
    main()
