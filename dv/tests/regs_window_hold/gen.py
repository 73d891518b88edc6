#!/usr/bin/env python3
"""Commands for the register test of checks against a held window, N_f or M change.

An accepted commit of a running instance that changes its window or N_f takes
effect at the stream's next block boundary. A commit, ring enable or mode
commit decided in between must see the accepted values, because they are the
ones the stream restarts with. Likewise an instance commit decided while a
mode change is pending must suit both the M in force and the new M. Uses the
command format and helpers of the register test (dv/tests/regs/gen.py).
"""

import importlib.util
from pathlib import Path

SPEC = importlib.util.spec_from_file_location("regs_gen", Path(__file__).resolve().parents[1] / "regs" / "gen.py")
regs = importlib.util.module_from_spec(SPEC)
SPEC.loader.exec_module(regs)

BIG = 1 << 30
MODE_768, MODE_1024 = 2, 3
# Clocks from an accepted mode commit to its done, enough for several instance commits
PENDING_CLOCKS = 1000
# Clocks from a mode change done to its epoch change, well inside a poll
EPOCH_LAG = 400


def held_commit(s, i, expect_state):
    """Commit instance i while its restart waits, and check the accepted result."""
    m = s.model
    result, load = m.check_instance(i)
    assert result == regs.OK
    s.write(s.inst(i, regs.CMD), 1)
    s.poll(s.inst(i, regs.STATE), 0, 1 << 12)
    m.result[i], m.load[i] = regs.OK, load
    m.held[i] = dict(m.shadow[i])
    s.read(s.inst(i, regs.STATE), expect_state | (regs.OK << 8), 0x1FFF)


def expect_commit(s, i, result, state):
    """Commit instance i and check the result the specification gives."""
    assert s.model.check_instance(i)[0] == result, f"model disagrees with case result {result}"
    s.write(s.inst(i, regs.CMD), 1)
    s.poll(s.inst(i, regs.STATE), 0, 1 << 12)
    s.read(s.inst(i, regs.STATE), state | (result << 8), 0x1FFF)
    s.model.result[i] = result
    s.model.inst_irq[i] |= 1 << (3 if result == regs.OK else 4)


def settle(s):
    """Stop every instance and clear its interrupts, back to a clean state."""
    for i in range(4):
        s.write(s.inst(i, regs.CMD), 2)
        s.write(s.inst(i, regs.INST_IRQ_STATUS), 0x3F)
        s.emit("S", 11, i)
    restarts, mode, active_mode = s.model.restarts, s.model.mode, s.model.active_mode
    s.model.reset()
    s.model.restarts, s.model.mode, s.model.active_mode = restarts, mode, active_mode


def pending_mode_commit(s, mode):
    """Commit a mode that stays pending while instance commits are checked."""
    s.emit("S", 3, PENDING_CLOCKS)
    s.write(regs.CHAN_MODE, mode)
    s.write(regs.CHAN_COMMIT, 1)
    s.poll(regs.CHAN_STATUS, 1, 0xF3)
    s.model.mode = mode


def mode_done(s):
    """Wait for the pending mode change, then check that CHAN_ACTIVE shows it."""
    s.read(regs.CHAN_STATUS, 1, 0x1)
    s.poll(regs.CHAN_STATUS, 0, 1)
    s.read(regs.CHAN_ACTIVE, s.model.mode, 0x7)
    s.model.active_mode = s.model.mode
    s.model.commits += 1
    s.restart_running()
    s.emit("S", 3, 20)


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
    s.model.ring.update(base=new_base + (1 << 20), log2=16, nseg=16)
    assert not s.model.check_ring()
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
    s.model.mode = s.model.active_mode = MODE_768
    s.model.commits += 1
    s.program(0, base=old_base, **good)
    s.commit(0, regs.OK)
    s.emit("S", 11, 0 | (300 << 32))
    s.program(0, base=old_base, **dict(good, nf=3))
    held_commit(s, 0, regs.RUNNING)
    assert s.model.check_mode(MODE_1024) == regs.NF
    s.write(regs.CHAN_MODE, MODE_1024)
    s.write(regs.CHAN_COMMIT, 1)
    s.poll(regs.CHAN_STATUS, 0, 1)
    s.read(regs.CHAN_STATUS, (regs.NF << 4) | (1 << 1), 0xF3)
    settle(s)

    s.marker("an instance commit while a mode change from 768 to 1,024 channels is pending")
    pending_mode_commit(s, MODE_1024)
    s.program(1, base=new_base, **dict(good, nf=3))
    expect_commit(s, 1, regs.NF, regs.IDLE)
    s.program(1, base=new_base, **dict(good, nf=4, size=768 // 4 * 16384 + 64 * 320))
    expect_commit(s, 1, regs.WSIZE, regs.IDLE)
    s.program(1, base=new_base, **dict(good, nf=4, size=1024 // 4 * 16384 + 64 * 320))
    s.commit(1, regs.OK)
    mode_done(s)
    settle(s)

    s.marker("an instance commit while a mode change from 1,024 to 768 channels is pending")
    pending_mode_commit(s, MODE_768)
    s.program(1, base=new_base, **dict(good, nf=3))
    expect_commit(s, 1, regs.NF, regs.IDLE)
    s.program(1, base=new_base, **dict(good, nf=4, size=768 // 4 * 16384 + 64 * 320))
    expect_commit(s, 1, regs.WSIZE, regs.IDLE)
    mode_done(s)
    s.commit(1, regs.OK)
    s.program(1, base=new_base, **dict(good, nf=3))
    s.commit(1, regs.OK)
    settle(s)

    s.marker("a mode commit before the last one reaches the epoch")
    s.emit("S", 12, EPOCH_LAG)
    s.write(regs.CHAN_MODE, MODE_1024)
    s.write(regs.CHAN_COMMIT, 1)
    s.poll(regs.CHAN_STATUS, 0, 0xF3)
    s.read(regs.CHAN_ACTIVE, MODE_768, 0x7)
    s.write(regs.CHAN_MODE, MODE_768)
    s.write(regs.CHAN_COMMIT, 1)
    s.read(regs.CHAN_STATUS, (regs.BUSY << 4) | (1 << 1), 0xF3)
    s.poll(regs.CHAN_ACTIVE, MODE_1024, 0x7)
    s.write(regs.CHAN_COMMIT, 1)
    s.poll(regs.CHAN_STATUS, 0, 0xF3)
    s.poll(regs.CHAN_ACTIVE, MODE_768, 0x7)
    s.emit("S", 12, 0)
    s.model.commits += 2

    s.marker("registers still answer")
    for _ in range(40):
        value = rng.getrandbits(32)
        s.write(regs.SCRATCH, value)
        s.read(regs.SCRATCH, value)
    return s


def main():
    regs.write_script(build)


if __name__ == "__main__":
    main()
