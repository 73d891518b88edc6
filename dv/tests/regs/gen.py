#!/usr/bin/env python3
"""Command script and expected values for the control register test.

Writes OUTDIR/commands.txt, one command per line as four hex fields:
  W addr data -        write and wait for the response
  R addr expect mask   read and compare the masked value
  P addr expect mask   poll until the masked value matches
  S id value -         drive a testbench input (1 fault, 2 pinned, 3 mode-change delay, 4 ring running,
                       5 start frame, 6 epoch step, 7 trigger refusal, 8 span held, 9 token level,
                       10 dump done, 11 ring samples, 12 clocks from mode change done to epoch change,
                       13 clocks of the engine's delay hold after an epoch change, 14 plan fault with
                       a memory fault cause in the same clock, 15 tree saturations per clock for a
                       number of clocks)
  X id index expect    compare a port of the unit
  H addr data -        write that must be held until the mode change takes effect
  G addr data -        gain or delay write that must be held from the mode change done until the epoch changes
  D addr data gain -   once the engine holds delay writes after an epoch change, a gain write that is not
                       held, then a delay write that is held until the engine lets it through
  E cycles - -         random events, then counters, logs and sticky flags checked by the testbench
  F cycles - -         random search events, then instance counters and interrupt bits checked
  Q inst hi lo         queue a candidate (record bits 127:64 and 63:0) and pulse its event
  U inst head0 level   pop, read CAND_HEAD0 in the clock after the response, then CAND_LEVEL
  V inst count -       pop writes with the valids held high
  B count - -          back-to-back reads and writes
  Z - - -              reset in mid-traffic, then an access in the first clock after it
  C cycles - -         wait
  M step - -           progress marker
"""

import random
import sys
from pathlib import Path

# Register map, typed from the interface specification
ID_VALUE = 0x43465242
VERSION_VALUE = 0x00010001
CAPS_VALUE = 0x0400404C
ID, VERSION, CAPS, SCRATCH = 0x000, 0x004, 0x008, 0x00C
CHAN_MODE, CHAN_SCALE, CHAN_SHIFT, CHAN_COMMIT = 0x010, 0x014, 0x018, 0x01C
CHAN_STATUS, CHAN_ACTIVE = 0x020, 0x024
COEF_ADDR, COEF_DATA, GAIN_ADDR, GAIN_DATA, DELAY_ADDR, DELAY_DATA = 0x030, 0x034, 0x038, 0x03C, 0x040, 0x044
RING_BASE_LO, RING_BASE_HI, RING_SEG, RING_CTRL, RING_STATUS, RING_SLOT = 0x050, 0x054, 0x058, 0x05C, 0x060, 0x064
COUNTERS = [0x080, 0x084, 0x088, 0x08C, 0x090, 0x094, 0x098, 0x09C, 0x0A0, 0x0A4, 0x0A8, 0x0AC]
IRQ_STATUS, IRQ_ENABLE = 0x0C0, 0x0C4

INST_BASE, INST_STRIDE = 0x1000, 0x100
CMD, STATE, NDM, DM0, DMSTEP, INTEG, NORM = 0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18
SK_LOW, SK_HIGH, THRESH, BOXCAR, SIFT = 0x1C, 0x20, 0x24, 0x28, 0x2C
WIN_BASE_LO, WIN_BASE_HI, WIN_SIZE_LO, WIN_SIZE_HI = 0x30, 0x34, 0x38, 0x3C
PIN_QUOTA, TOKEN, DUMP_SPAN, LOAD = 0x40, 0x44, 0x48, 0x4C
START_FRAME, CAND_LEVEL, CAND_HEAD, CAND_POP = 0x50, 0x60, [0x64, 0x68, 0x6C, 0x70], 0x74
EXCISED_COUNT, QUOTA_DROP_COUNT, QUEUE_DROP_COUNT = 0x80, 0x84, 0x88
TRIG_REFUSED_COUNT, BLOCK_COUNT, DUMP_COUNT = 0x8C, 0x90, 0x94
TRIG_STATUS, TOKEN_LEVEL = 0x98, 0x9C
INST_IRQ_STATUS, INST_IRQ_ENABLE, SK_FLAG_COUNT = 0xA0, 0xA4, 0xA8
TREE_SAT_COUNT, TREE_MODE, TREE_ENTRIES, TREE_PLAN, TREE_STATE, TREE_FAULT = 0xAC, 0xB0, 0xB4, 0xB8, 0xBC, 0xC0
IRQ_DUMP_DONE = 5

# Writable bits of each RW register
GLOBAL_RW = {
    SCRATCH: 0xFFFFFFFF, CHAN_MODE: 0x707, CHAN_SCALE: 0x3FFF, CHAN_SHIFT: 0xF0F,
    COEF_ADDR: 0x7FFF, GAIN_ADDR: 0xFFF, DELAY_ADDR: 0xFFF,
    RING_BASE_LO: 0xFFFF0000, RING_BASE_HI: 0xFF, RING_SEG: 0x07FF001F, IRQ_ENABLE: 0xFF,
}
INST_RW = {
    NDM: 0xFFF, DM0: 0xFFFFF, DMSTEP: 0xFFF, INTEG: 0x1F01FF, NORM: 0x33F, SK_LOW: 0xFFFF,
    SK_HIGH: 0xFFFF, THRESH: 0xFFFFFFFF, BOXCAR: 0xF1F, SIFT: 0xFF03FFFF,
    WIN_BASE_LO: 0xFFFFFFFF, WIN_BASE_HI: 0xFF, WIN_SIZE_LO: 0xFFFFFFFF, WIN_SIZE_HI: 0xFF,
    PIN_QUOTA: 0x7FF, TOKEN: 0x07FFFFFF, DUMP_SPAN: 0xFFFFFFFF, INST_IRQ_ENABLE: 0x3F,
    TREE_MODE: 0x1FFF0001, TREE_ENTRIES: 0x1FFFF, TREE_PLAN: 0xFFFFFFC0, TREE_STATE: 0xFFFFF000,
}

# Commit results
OK, RANGE, LOADR, DELAY, STEP, NF, WSIZE, OVERLAP, QUOTA, BUSY = 0, 1, 2, 3, 4, 5, 6, 7, 8, 9
PLAN = 11
FAULT_WINDOW, FAULT_AXI_RESP, FAULT_OVERRUN, FAULT_PLAN = 1, 2, 3, 4
IDLE, RUNNING, FAULTED = 0, 1, 2
CHANNELS = [256, 512, 768, 1024, 1536, 2048, 3072, 4096]
LOAD_LIMIT = 15099494  # floor(14.4 x 2^20)
ALL = 0xFFFFFFFF
BACK_TO_BACK = 64

# Observed ports
OBS_COMMITS, OBS_RESTARTS, OBS_RING_ENABLE, OBS_IRQ_GLOBAL, OBS_IRQ_INST = 0, 1, 2, 3, 4
OBS_COEF_COUNT, OBS_COEF_ADDR, OBS_COEF_DATA, OBS_COEF_MODE = 6, 7, 8, 9
OBS_GAIN_COUNT, OBS_GAIN_ADDR, OBS_GAIN_DATA = 10, 11, 12
OBS_DELAY_COUNT, OBS_DELAY_ADDR, OBS_DELAY_DATA = 13, 14, 15
OBS_STATE, OBS_NDM, OBS_NT, OBS_NF, OBS_WIN_BASE, OBS_QUOTA = 16, 17, 18, 19, 20, 21
OBS_RING_BASE, OBS_RING_SIZE, OBS_NSEG, OBS_SEG_LOG2, OBS_CHAN_MODE, OBS_LOAD = 22, 23, 24, 25, 26, 27
OBS_POPS, OBS_EPOCH_RESTARTS = 28, 29
OBS_TREE, OBS_TREE_CHANS, OBS_TREE_ENTRIES, OBS_TREE_PLAN, OBS_TREE_STATE, OBS_NARROW_TREE_FULL = 30, 31, 32, 33, 34, 35

# Nominal tree charges of the specification, in engine clocks
K_ROW, K_ROOT, K_BLOCK = 32, 56, 4096
TREE_KEYS = ("tree", "chans", "entries", "plan", "state")


def random_candidate(rng):
    """Candidate fields, with the extremes of each field now and then."""
    def pick(bits):
        return rng.choice([0, 2**bits - 1, rng.getrandbits(bits), rng.getrandbits(bits)])
    return dict(sample=pick(48), dm=pick(11), width=rng.randrange(8), snr=pick(16), peaks=pick(16),
                extent=pick(16))


def candidate_bits(cand, junk):
    """Record as the sifter hands it over, with junk in the reserved bits."""
    value = cand["sample"]
    value |= (junk & 0xFFFF) << 48
    value |= cand["dm"] << 64
    value |= cand["width"] << 75
    value |= ((junk >> 16) & 3) << 78
    value |= cand["snr"] << 80
    value |= cand["peaks"] << 96
    value |= cand["extent"] << 112
    return value >> 64, value & (2**64 - 1)


def candidate_words(cand):
    """CAND_HEAD0 to CAND_HEAD3, laid out as the candidate queue table gives them."""
    if cand is None:
        return [0, 0, 0, 0]
    return [
        cand["sample"] & ALL,
        cand["sample"] >> 32,
        cand["dm"] | (cand["width"] << 11) | (cand["snr"] << 16),
        cand["peaks"] | (cand["extent"] << 16),
    ]


def ceil_div(a, b):
    return -(-a // b)


def admitted_load(ndm, dm0, step, nt, nf):
    """Load of a block, written from the admission rule."""
    jobs = ceil_div(ndm, 64)
    sizes = [ndm // jobs + (1 if j < ndm % jobs else 0) for j in range(jobs)]
    assert sum(sizes) == ndm and max(sizes) - min(sizes) <= 1
    d_max = ceil_div(dm0 + (ndm - 1) * step, 256)
    tiles = ceil_div(d_max + 256, 16) + 1
    work = sum(max(128 * g, 9 * tiles) for g in sizes)
    # Each job also pays for its first window's load behind a short job before it
    overlap = sum(max(0, min(128 * g, 9 * tiles) - 64) for g in sizes)
    return ceil_div(2**10 * (8 * work + nf * overlap), nf * nt)


def tree_load(entries, ndm, nt, channels):
    """Load of a tree instance, written from the formula of Sharing the engine."""
    clocks = (entries - ndm) * K_ROW + ndm * K_ROOT + K_BLOCK
    return ceil_div(2**20 * clocks, 4 * nt * channels)


def overlap(base_a, size_a, base_b, size_b):
    return size_a > 0 and size_b > 0 and base_a < base_b + size_b and base_b < base_a + size_a


class Model:
    """Register state the test predicts."""

    def __init__(self, tree_enable=True):
        self.tree_enable = tree_enable
        self.reset()

    def reset(self):
        self.shadow = [self.empty_cfg() for _ in range(4)]
        self.active = [self.empty_cfg() for _ in range(4)]
        self.held = [None] * 4
        self.state = [IDLE] * 4
        self.load = [0] * 4
        self.result = [OK] * 4
        self.cause = [0] * 4
        self.tree_fault = [0] * 4
        self.tree_sat = [0] * 4
        self.pinned = [0] * 4
        self.inst_irq = [0] * 4
        self.restarts = [0] * 4
        self.queues = [[] for _ in range(4)]
        self.pops = [0] * 4
        self.epoch_restarts = 0
        self.mode = 0
        self.active_mode = 0
        self.chan_shadow_mode = 0
        self.commits = 0
        self.ring = dict(base=0, log2=0, nseg=0, enabled=False, refused=False)

    @staticmethod
    def empty_cfg():
        return dict(ndm=0, dm0=0, step=0, nt=0, nf=0, sk=0, base=0, size=0, quota=0, tree=0, chans=0, entries=0,
                    plan=0, state=0)

    def configs(self, k):
        """Configurations of instance k that can be in force, the held one while its restart waits."""
        return [self.active[k]] + ([self.held[k]] if self.held[k] is not None else [])

    def ring_window(self):
        return self.ring["base"], self.ring["nseg"] << self.ring["log2"]

    def quota_sum(self, committing=None, quota=0):
        total = 0
        for k in range(4):
            if k == committing:
                q = quota
            elif self.state[k] != IDLE:
                q = self.active[k]["quota"]
            else:
                q = 0
            total += max(q, self.pinned[k])
        return total

    def check_instance(self, i):
        """Result of a commit of instance i, in the documented order."""
        cfg = self.shadow[i]
        if self.state[i] == FAULTED:
            return BUSY, None
        tree = cfg["tree"]
        if not (1 <= cfg["ndm"] <= 2048 and 1 <= cfg["nt"] <= 256 and 1 <= cfg["nf"] <= 16 and cfg["sk"] <= 2):
            return RANGE, None
        if tree and (not self.tree_enable or cfg["entries"] < cfg["ndm"]):
            return RANGE, None
        if not tree and cfg["dm0"] + (cfg["ndm"] - 1) * cfg["step"] >= 4096 * 256:
            return DELAY, None
        if not tree and cfg["step"] > 8 * 256:
            return STEP, None
        # Both the M in force and the M of a pending mode change
        counts = {CHANNELS[self.mode], CHANNELS[self.active_mode]}
        if any(channels % cfg["nf"] for channels in counts):
            return NF, None
        if tree and any(channels // cfg["nf"] != cfg["chans"] for channels in counts):
            return PLAN, None
        need = max(channels // cfg["nf"] * 16384 + cfg["ndm"] * 320 for channels in counts)
        if cfg["base"] % 4096 or cfg["base"] + cfg["size"] > 2**40 or cfg["size"] < need:
            return WSIZE, None
        for k in range(4):
            if k != i and self.state[k] != IDLE and any(
                    overlap(cfg["base"], cfg["size"], other["base"], other["size"]) for other in self.configs(k)):
                return OVERLAP, None
        if self.ring["enabled"] and overlap(cfg["base"], cfg["size"], *self.ring_window()):
            return OVERLAP, None
        if self.quota_sum(i, cfg["quota"]) > max(self.ring["nseg"] - 2, 0):
            return QUOTA, None
        if tree:
            # The plan check leaves one M
            load = tree_load(cfg["entries"], cfg["ndm"], cfg["nt"], CHANNELS[self.mode])
        else:
            load = admitted_load(cfg["ndm"], cfg["dm0"], cfg["step"], cfg["nt"], cfg["nf"])
        others = sum(self.load[k] for k in range(4) if k != i and self.state[k] == RUNNING)
        if others + load > LOAD_LIMIT:
            return LOADR, load
        return OK, load

    def check_mode(self, new_mode):
        channels = CHANNELS[new_mode]
        running = [cfg for k in range(4) if self.state[k] == RUNNING for cfg in self.configs(k)]
        if any(channels % cfg["nf"] for cfg in running):
            return NF
        if any(cfg["tree"] and channels // cfg["nf"] != cfg["chans"] for cfg in running):
            return PLAN
        if any(cfg["size"] < channels // cfg["nf"] * 16384 + cfg["ndm"] * 320 for cfg in running):
            return WSIZE
        return OK

    def check_ring(self):
        ring = self.ring
        if not (2 <= ring["nseg"] <= 1024 and 16 <= ring["log2"] <= 26):
            return False
        base, size = self.ring_window()
        if base + size > 2**40:
            return False
        for k in range(4):
            if self.state[k] != IDLE and any(overlap(base, size, cfg["base"], cfg["size"]) for cfg in self.configs(k)):
                return False
        return self.quota_sum() <= max(ring["nseg"] - 2, 0)


class Script:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.model = Model()
        self.step = 0
        self.epoch_lag = 0

    def emit(self, op, a=0, b=0, c=0):
        if op == "S" and a == 12:
            self.epoch_lag = b
        self.lines.append(f"{op} {a:x} {b:x} {c:x}")

    def marker(self, text):
        self.step += 1
        self.lines.append(f"M {self.step:x} 0 0")
        print(f"step {self.step}: {text}")

    def write(self, addr, data):
        self.emit("W", addr, data & ALL)

    def read(self, addr, expect, mask=ALL):
        self.emit("R", addr, expect & mask, mask)

    def poll(self, addr, expect, mask):
        self.emit("P", addr, expect & mask, mask)

    def observe(self, what, index, expect):
        self.emit("X", what, index, expect)

    # Instance helpers
    def inst(self, i, offset):
        return INST_BASE + INST_STRIDE * i + offset

    def program(self, i, ndm=1, dm0=0, step=0, nt=1, nf=1, sk=0, base=0, size=0, quota=0, tree=0, chans=0,
                entries=0, plan=0, state=0):
        cfg = dict(ndm=ndm, dm0=dm0, step=step, nt=nt, nf=nf, sk=sk, base=base, size=size, quota=quota, tree=tree,
                   chans=chans, entries=entries, plan=plan, state=state)
        self.write(self.inst(i, NDM), ndm)
        self.write(self.inst(i, DM0), dm0)
        self.write(self.inst(i, DMSTEP), step)
        self.write(self.inst(i, INTEG), nt | (nf << 16))
        self.write(self.inst(i, NORM), sk << 4)
        self.write(self.inst(i, WIN_BASE_LO), base & ALL)
        self.write(self.inst(i, WIN_BASE_HI), base >> 32)
        self.write(self.inst(i, WIN_SIZE_LO), size & ALL)
        self.write(self.inst(i, WIN_SIZE_HI), size >> 32)
        self.write(self.inst(i, PIN_QUOTA), quota)
        self.write(self.inst(i, TREE_MODE), tree | (chans << 16))
        self.write(self.inst(i, TREE_ENTRIES), entries)
        self.write(self.inst(i, TREE_PLAN), plan)
        self.write(self.inst(i, TREE_STATE), state)
        masks = dict(ndm=0xFFF, dm0=0xFFFFF, step=0xFFF, nt=0x1FF, nf=0x1F, sk=3, base=2**40 - 1, size=2**40 - 1, quota=0x7FF,
                     tree=1, chans=0x1FFF, entries=0x1FFFF, plan=0xFFFFFFC0, state=0xFFFFF000)
        self.model.shadow[i] = {key: value & masks[key] for key, value in cfg.items()}

    def state_word(self, i):
        m = self.model
        return m.state[i] | (m.cause[i] << 4) | (m.result[i] << 8)

    def commit(self, i, expect=None):
        """Commit instance i and check the outcome against the model."""
        m = self.model
        result, load = m.check_instance(i)
        if expect is not None:
            assert result == expect, f"case meant to give {expect} gives {result}"
        self.write(self.inst(i, CMD), 1)
        self.apply(i, result, load)
        return result, load

    def apply(self, i, result, load):
        """Expected state once the commit of instance i is decided."""
        m = self.model
        m.result[i] = result
        if result == OK:
            # A running stream restarts only for new integration, SK window or window fields
            previous = m.active[i]
            restart_keys = ("nt", "nf", "sk", "base", "size") + TREE_KEYS
            if m.state[i] != RUNNING or any(previous.get(key) != m.shadow[i][key] for key in restart_keys):
                m.restarts[i] += 1
            m.active[i] = dict(m.shadow[i])
            m.held[i] = None
            m.state[i] = RUNNING
            m.load[i] = load
            m.inst_irq[i] |= 1 << 3
        else:
            m.inst_irq[i] |= 1 << 4
        self.poll(self.inst(i, STATE), 0, 1 << 12)
        self.read(self.inst(i, STATE), self.state_word(i), 0x1FFF)
        self.read(self.inst(i, LOAD), m.load[i])
        self.observe(OBS_LOAD, i, m.load[i])
        self.read(self.inst(i, INST_IRQ_STATUS), m.inst_irq[i], 0x3F)
        self.observe(OBS_RESTARTS, i, m.restarts[i])
        self.observe(OBS_STATE, i, m.state[i])
        if result == OK:
            self.observe(OBS_NDM, i, m.active[i]["ndm"])
            self.observe(OBS_NT, i, m.active[i]["nt"])
            self.observe(OBS_NF, i, m.active[i]["nf"])
            self.observe(OBS_WIN_BASE, i, m.active[i]["base"] & ALL)
            self.observe(OBS_QUOTA, i, m.active[i]["quota"])
            self.observe_tree(i)

    def observe_tree(self, i):
        """Tree fields of the configuration in force."""
        cfg = self.model.active[i]
        self.observe(OBS_TREE, i, cfg["tree"])
        self.observe(OBS_TREE_CHANS, i, cfg["chans"])
        self.observe(OBS_TREE_ENTRIES, i, cfg["entries"])
        self.observe(OBS_TREE_PLAN, i, cfg["plan"] >> 6)
        self.observe(OBS_TREE_STATE, i, cfg["state"] >> 12)

    def plan_fault(self, i, rule, entry, cause=0):
        """Raise a plan fault of instance i, with a memory fault of the given cause in the same clock."""
        m = self.model
        self.emit("S", 14, i | (rule << 4) | (cause << 8) | (entry << 32))
        if m.state[i] == RUNNING:
            m.state[i] = FAULTED
            m.inst_irq[i] |= 1 << 1
            if cause:
                m.cause[i] = cause
            else:
                m.cause[i] = FAULT_PLAN
                m.tree_fault[i] = entry | (rule << 24)
        self.read(self.inst(i, STATE), self.state_word(i), 0x1FFF)
        self.read(self.inst(i, TREE_FAULT), m.tree_fault[i])
        self.read(self.inst(i, INST_IRQ_STATUS), m.inst_irq[i], 0x3F)

    def clear_fault(self, i):
        m = self.model
        self.write(self.inst(i, CMD), 4)
        if m.state[i] == FAULTED:
            m.state[i], m.cause[i] = IDLE, 0
        self.read(self.inst(i, STATE), self.state_word(i), 0x1FFF)
        self.read(self.inst(i, TREE_FAULT), m.tree_fault[i])

    def tree_saturations(self, i, per_clock, clocks):
        self.emit("S", 15, i | (per_clock << 8) | (clocks << 32))
        self.model.tree_sat[i] = min(self.model.tree_sat[i] + per_clock * clocks, ALL)
        self.emit("C", 2)
        self.read(self.inst(i, TREE_SAT_COUNT), self.model.tree_sat[i])

    def stop(self, i):
        m = self.model
        self.write(self.inst(i, CMD), 2)
        if m.state[i] == RUNNING:
            m.state[i] = IDLE
        self.read(self.inst(i, STATE), self.state_word(i), 0x1FFF)

    def clear_irq(self, i):
        self.write(self.inst(i, INST_IRQ_STATUS), 0x3F)
        self.model.inst_irq[i] = 0

    def ring_config(self, base, log2, nseg):
        self.write(RING_BASE_LO, base & ALL)
        self.write(RING_BASE_HI, base >> 32)
        self.write(RING_SEG, log2 | (nseg << 16))
        ring = self.model.ring
        if not ring["enabled"]:
            ring.update(base=base & 0xFF_FFFF_0000, log2=log2 & 0x1F, nseg=nseg & 0x7FF)

    def ring_enable(self):
        m = self.model
        if not m.ring["enabled"]:
            ok = m.check_ring()
            m.ring["enabled"] = ok
            m.ring["refused"] = not ok
        self.write(RING_CTRL, 1)
        self.poll(RING_CTRL, int(m.ring["enabled"]), 1)
        self.read(RING_STATUS, int(m.ring["refused"]) << 1, 0x2)
        self.observe(OBS_RING_ENABLE, 0, int(m.ring["enabled"]))
        return m.ring["enabled"]

    def ring_disable(self):
        self.write(RING_CTRL, 0)
        self.model.ring["enabled"] = False
        self.read(RING_CTRL, 0, 1)

    def chan_commit(self, mode, expect=None):
        m = self.model
        self.write(CHAN_MODE, mode)
        m.chan_shadow_mode = mode
        result = m.check_mode(mode)
        if expect is not None:
            assert result == expect, f"mode case meant to give {expect} gives {result}"
        self.write(CHAN_COMMIT, 1)
        self.poll(CHAN_STATUS, 0, 1)
        self.read(CHAN_STATUS, (result << 4) | (int(result != OK) << 1), 0xF3)
        if result == OK:
            # The testbench changes CHAN_ACTIVE with the done unless a lag is set, and the
            # script sets a lag only around commits that keep the mode
            assert self.epoch_lag == 0 or mode == m.active_mode
            m.mode = mode
            m.active_mode = mode
            m.commits += 1
            self.restart_running()
        self.observe(OBS_COMMITS, 0, m.commits)
        self.observe(OBS_CHAN_MODE, 0, m.mode)
        for i in range(4):
            self.observe(OBS_RESTARTS, i, m.restarts[i])
        return result

    def restart_running(self):
        """An epoch change restarts every running instance."""
        m = self.model
        for i in range(4):
            if m.state[i] == RUNNING:
                m.restarts[i] += 1
                m.epoch_restarts += 1

    def epoch_step(self):
        self.emit("S", 6, 0)
        self.restart_running()
        self.emit("C", 2)
        for i in range(4):
            self.observe(OBS_RESTARTS, i, self.model.restarts[i])
        self.observe(OBS_EPOCH_RESTARTS, 0, self.model.epoch_restarts)

    # Candidate queues
    def push(self, i, cand):
        hi, lo = candidate_bits(cand, self.rng.getrandbits(18))
        self.emit("Q", i, hi, lo)
        self.model.queues[i].append(cand)
        self.model.inst_irq[i] |= 1 << 0

    def head(self, i):
        queue = self.model.queues[i]
        return queue[0] if queue else None

    def check_queue(self, i):
        words = candidate_words(self.head(i))
        self.read(self.inst(i, CAND_LEVEL), len(self.model.queues[i]))
        for offset, word in zip(CAND_HEAD, words):
            self.read(self.inst(i, offset), word)

    def pop_read(self, i):
        m = self.model
        if m.queues[i]:
            m.queues[i].pop(0)
            m.pops[i] += 1
        self.emit("U", i, candidate_words(self.head(i))[0], len(m.queues[i]))
        for offset, word in zip(CAND_HEAD[1:], candidate_words(self.head(i))[1:]):
            self.read(self.inst(i, offset), word)
        self.observe(OBS_POPS, i, m.pops[i])

    def pop_burst(self, i, count):
        m = self.model
        taken = min(count, len(m.queues[i]))
        del m.queues[i][:taken]
        m.pops[i] += taken
        self.emit("V", i, count)
        self.observe(OBS_POPS, i, m.pops[i])
        self.check_queue(i)


def window(slot, size):
    """Disjoint 4 GB slots keep windows apart unless a case wants otherwise."""
    return slot << 32, size


def build(rng):
    s = Script(rng)
    m = s.model

    s.marker("reset values")
    for addr, value in [(ID, ID_VALUE), (VERSION, VERSION_VALUE), (CAPS, CAPS_VALUE)]:
        s.read(addr, value)
    s.read(RING_STATUS, 0x2A5 << 16)
    for addr in list(GLOBAL_RW) + [CHAN_STATUS, CHAN_ACTIVE, RING_CTRL, RING_SLOT, IRQ_STATUS] + COUNTERS:
        s.read(addr, 0)
    for i in range(4):
        for offset in list(INST_RW) + [STATE, LOAD, INST_IRQ_STATUS, START_FRAME, CAND_LEVEL] + CAND_HEAD + \
                [EXCISED_COUNT, QUOTA_DROP_COUNT, QUEUE_DROP_COUNT, TRIG_REFUSED_COUNT, BLOCK_COUNT, DUMP_COUNT,
                 TRIG_STATUS, TOKEN_LEVEL, SK_FLAG_COUNT, TREE_SAT_COUNT, TREE_FAULT]:
            s.read(s.inst(i, offset), 0)
    for i in range(4):
        s.observe(OBS_STATE, i, IDLE)
    s.observe(OBS_RING_ENABLE, 0, 0)
    s.observe(OBS_IRQ_GLOBAL, 0, 0)
    s.observe(OBS_IRQ_INST, 0, 0)

    s.marker("read and write of every RW register")
    for addr, mask in GLOBAL_RW.items():
        for value in (ALL, 0, rng.getrandbits(32)):
            s.write(addr, value)
            s.read(addr, value & mask)
    for i in range(4):
        for offset, mask in INST_RW.items():
            value = rng.getrandbits(32)
            s.write(s.inst(i, offset), value)
            s.read(s.inst(i, offset), value & mask)
    for addr in GLOBAL_RW:
        s.write(addr, 0)
    for i in range(4):
        for offset in INST_RW:
            s.write(s.inst(i, offset), 0)
    m.ring.update(base=0, log2=0, nseg=0)

    s.marker("unmapped addresses and read-only registers")
    for addr in (0x028, 0x048, 0x0B0, 0x0FC, 0x0FFC, 0x1400, 0x14A0, 0x1F00, 0x10FC, 0x8000, 0xFFFC):
        s.write(addr, ALL)
        s.read(addr, 0)
    for addr, value in [(ID, ID_VALUE), (VERSION, VERSION_VALUE), (CAPS, CAPS_VALUE)]:
        s.write(addr, 0x12345678)
        s.read(addr, value)
    for offset in (LOAD, TRIG_STATUS, TOKEN_LEVEL, DUMP_COUNT, SK_FLAG_COUNT, TREE_SAT_COUNT, TREE_FAULT):
        s.write(s.inst(0, offset), ALL)
        s.read(s.inst(0, offset), 0)

    s.marker("back-to-back accesses")
    s.emit("B", BACK_TO_BACK)

    s.marker("table load ports with auto-increment")
    s.write(CHAN_MODE, 5)
    for port, (addr_reg, data_reg, count_obs, addr_obs, data_obs, mask, addr_mask) in enumerate([
        (COEF_ADDR, COEF_DATA, OBS_COEF_COUNT, OBS_COEF_ADDR, OBS_COEF_DATA, 0x3FFFF, 0x7FFF),
        (GAIN_ADDR, GAIN_DATA, OBS_GAIN_COUNT, OBS_GAIN_ADDR, OBS_GAIN_DATA, 0xFFFF, 0xFFF),
        (DELAY_ADDR, DELAY_DATA, OBS_DELAY_COUNT, OBS_DELAY_ADDR, OBS_DELAY_DATA, 0xFFFF, 0xFFF),
    ]):
        start = rng.randrange(addr_mask + 1)
        s.write(addr_reg, start)
        for n in range(5):
            value = rng.getrandbits(32)
            s.write(data_reg, value)
            s.observe(count_obs, 0, n + 1 + (2 * BACK_TO_BACK if port == 0 else 0))
            s.observe(addr_obs, 0, (start + n) & addr_mask)
            s.observe(data_obs, 0, value & mask)
        s.read(addr_reg, (start + 5) & addr_mask)
        s.read(data_reg, 0)
    s.observe(OBS_COEF_MODE, 0, 5)
    s.write(COEF_ADDR, 0x7FFF)
    s.write(COEF_DATA, 1)
    s.read(COEF_ADDR, 0)
    s.write(CHAN_MODE, 0)

    s.marker("channelizer mode commit and its pending state")
    s.emit("S", 3, 40)
    s.chan_commit(7, OK)
    s.read(CHAN_ACTIVE, 7, 7)
    s.read(CHAN_STATUS, 1 << 8, 0xFF00)
    s.chan_commit(0, OK)
    s.read(IRQ_STATUS, (1 << 5), 0xFF)

    s.marker("mode commit while one is pending is refused")
    s.emit("S", 3, 300)
    s.write(CHAN_MODE, 2)
    s.write(CHAN_COMMIT, 1)
    s.read(CHAN_STATUS, 1, 0x3)
    s.write(CHAN_MODE, 3)
    s.write(CHAN_COMMIT, 1)
    s.read(CHAN_STATUS, 1 | 2 | (BUSY << 4), 0xF3)
    s.read(CHAN_MODE, 3, 7)
    m.mode = 2
    m.active_mode = 2
    m.commits += 1
    s.marker("table data write held while the mode change is pending")
    s.write(COEF_ADDR, 0x100)
    s.emit("H", COEF_DATA, 0x2ABCD)
    s.observe(OBS_COEF_ADDR, 0, 0x100)
    s.observe(OBS_COEF_DATA, 0, 0x2ABCD)
    s.observe(OBS_COEF_MODE, 0, 3)
    s.read(COEF_ADDR, 0x101)
    s.read(CHAN_STATUS, 2 | (BUSY << 4), 0xF3)
    s.observe(OBS_CHAN_MODE, 0, 2)
    s.read(IRQ_STATUS, (1 << 5) | (1 << 6), 0xFF)
    s.write(IRQ_STATUS, 1 << 6)
    s.read(IRQ_STATUS, 1 << 5, 0xFF)
    s.emit("S", 3, 20)
    s.chan_commit(0, OK)
    s.write(IRQ_STATUS, 0xFF)
    s.read(IRQ_STATUS, 0, 0xFF)

    s.marker("gain and delay data writes held from the mode change done until the epoch changes")
    s.emit("S", 12, 500)
    for addr_reg, data_reg, addr_obs, data_obs in [
        (GAIN_ADDR, GAIN_DATA, OBS_GAIN_ADDR, OBS_GAIN_DATA),
        (DELAY_ADDR, DELAY_DATA, OBS_DELAY_ADDR, OBS_DELAY_DATA),
    ]:
        start = rng.randrange(256)
        value = rng.getrandbits(16)
        s.chan_commit(0, OK)
        s.write(addr_reg, start)
        s.emit("G", data_reg, value)
        s.observe(addr_obs, 0, start)
        s.observe(data_obs, 0, value)
        s.read(addr_reg, start + 1)
    s.emit("S", 12, 0)
    s.write(IRQ_STATUS, 0xFF)
    s.read(IRQ_STATUS, 0, 0xFF)

    s.marker("delay data write held until the engine has taken the new delay bank")
    s.emit("S", 12, 200)
    s.emit("S", 13, 400)
    start = rng.randrange(256)
    gain_start = rng.randrange(256)
    value = rng.getrandbits(16)
    gain = rng.getrandbits(16)
    s.write(GAIN_ADDR, gain_start)
    s.chan_commit(0, OK)
    s.write(DELAY_ADDR, start)
    s.emit("D", DELAY_DATA, value, gain)
    s.observe(OBS_GAIN_ADDR, 0, gain_start)
    s.observe(OBS_GAIN_DATA, 0, gain)
    s.observe(OBS_DELAY_ADDR, 0, start)
    s.observe(OBS_DELAY_DATA, 0, value)
    s.read(GAIN_ADDR, gain_start + 1)
    s.read(DELAY_ADDR, start + 1)
    s.emit("S", 13, 0)
    s.emit("S", 12, 0)
    s.write(IRQ_STATUS, 0xFF)
    s.read(IRQ_STATUS, 0, 0xFF)

    s.marker("admission examples of the specification")
    s.ring_config(0xF0_0000_0000, 16, 64)
    big = 1 << 30
    cases = [
        dict(ndm=65, dm0=0, step=256, nf=1, nt=16, load=4275840),
        dict(ndm=14, dm0=0, step=2048, nf=1, nt=1, load=14835712),
        dict(ndm=1, dm0=1048320, step=0, nf=1, nt=2, load=10096640),
    ]
    for case in cases:
        s.program(0, ndm=case["ndm"], dm0=case["dm0"], step=case["step"], nt=case["nt"], nf=case["nf"],
                  base=0, size=big)
        assert admitted_load(case["ndm"], case["dm0"], case["step"], case["nt"], case["nf"]) == case["load"]
        s.commit(0, OK)
    s.program(0, ndm=1, dm0=1048320, step=0, nt=1, nf=1, base=0, size=big)
    s.commit(0, LOADR)
    s.stop(0)
    s.clear_irq(0)

    s.marker("loads of large DM grids")
    for ndm, nt, nf in [(2047, 256, 16), (1000, 64, 4), (575, 128, 2), (1999, 256, 8), (130, 16, 1)]:
        s.program(0, ndm=ndm, dm0=rng.randint(0, 4096), step=rng.randint(0, 256), nt=nt, nf=nf, base=0, size=big)
        jobs = ceil_div(ndm, 64)
        print(f"N_DM {ndm}: {jobs} jobs, {ndm % jobs} of them larger")
        s.commit(0, OK)
    s.stop(0)
    s.clear_irq(0)

    s.marker("every instance refusal reason")
    good = dict(ndm=64, dm0=0, step=256, nt=16, nf=1, base=0, size=big)
    refusals = [
        (dict(ndm=0), RANGE), (dict(ndm=2049), RANGE), (dict(nt=0), RANGE), (dict(nt=257), RANGE),
        (dict(nf=0), RANGE), (dict(nf=17), RANGE), (dict(sk=3), RANGE),
        (dict(ndm=2048, dm0=0, step=513), DELAY), (dict(ndm=1, dm0=0xFFFFF, step=0), OK),
        (dict(ndm=2, dm0=0xFFFFF, step=1), DELAY), (dict(step=2049, ndm=2), STEP), (dict(step=2048, ndm=2), OK),
        (dict(nf=3), NF), (dict(nf=5), NF), (dict(nf=16, nt=1), OK),
        (dict(size=256 * 16384 + 64 * 320 - 1), WSIZE), (dict(size=256 * 16384 + 64 * 320), OK),
        (dict(base=0x800), WSIZE), (dict(base=2**40 - 2**30, size=2**30 + 4096), WSIZE),
        (dict(base=2**40 - 2**30, size=2**30), OK),
    ]
    for change, expect in refusals:
        cfg = dict(good)
        cfg.update(change)
        s.program(0, **cfg)
        s.commit(0, expect)
    s.stop(0)

    s.marker("window overlap with an instance and with the ring")
    s.program(1, **dict(good, base=0x10_0000_0000, size=big))
    s.commit(1, OK)
    s.program(0, **dict(good, base=0x10_0000_0000 + big - 4096, size=big))
    s.commit(0, OVERLAP)
    s.program(0, **dict(good, base=0x10_0000_0000 + big, size=big))
    s.commit(0, OK)
    s.stop(0)
    s.ring_config(0x20_0000_0000, 20, 16)
    s.ring_enable()
    s.program(0, **dict(good, base=0x20_0000_0000 + (15 << 20), size=big))
    s.commit(0, OVERLAP)
    s.program(0, **dict(good, base=0x20_0000_0000 + (16 << 20), size=big))
    s.commit(0, OK)
    s.stop(0)
    s.stop(1)

    s.marker("pin quota sum")
    s.program(0, **dict(good, base=0, size=big, quota=10))
    s.commit(0, OK)
    s.program(1, **dict(good, base=0x10_0000_0000, size=big, quota=5))
    s.commit(1, QUOTA)
    s.program(1, **dict(good, base=0x10_0000_0000, size=big, quota=4))
    s.commit(1, OK)
    s.emit("S", 2, 2 | (9 << 8))
    m.pinned[2] = 9
    s.program(2, **dict(good, base=0x30_0000_0000, size=big, quota=0))
    s.commit(2, QUOTA)
    s.emit("S", 2, 2 | (0 << 8))
    m.pinned[2] = 0
    s.program(0, **dict(good, base=0, size=big, quota=0))
    s.emit("S", 2, 0 | (7 << 8))
    m.pinned[0] = 7
    s.program(2, **dict(good, base=0x30_0000_0000, size=big, quota=4))
    s.commit(0, OK)
    s.commit(2, QUOTA)
    s.emit("S", 2, 0)
    m.pinned[0] = 0
    s.commit(2, OK)
    for i in range(3):
        s.stop(i)

    s.marker("load sum over running instances")
    s.program(0, ndm=2048, dm0=0, step=256, nt=256, nf=1, base=0, size=big)
    s.commit(0, OK)
    s.program(1, ndm=512, dm0=0, step=256, nt=128, nf=1, base=0x10_0000_0000, size=big)
    s.commit(1, OK)
    s.program(2, ndm=128, dm0=0, step=256, nt=64, nf=1, base=0x30_0000_0000, size=big)
    s.commit(2, OK)
    s.program(3, ndm=64, dm0=0, step=256, nt=64, nf=1, base=0x40_0000_0000, size=big)
    s.commit(3, LOADR)
    s.stop(2)
    s.commit(3, OK)
    s.program(1, ndm=1024, dm0=0, step=256, nt=128, nf=1, base=0x10_0000_0000, size=big)
    s.commit(1, LOADR)

    s.marker("busy while pending, faults, stop and clear")
    result, load = m.check_instance(0)
    s.write(s.inst(0, CMD), 1)
    s.write(s.inst(0, CMD), 1)
    s.read(s.inst(0, STATE), (1 << 12) | (BUSY << 8), 0x1F00)
    m.inst_irq[0] |= 1 << 4
    s.apply(0, result, load)
    s.write(s.inst(1, INST_IRQ_ENABLE), 1 << 1)
    s.emit("S", 1, 1 | (2 << 4))
    m.state[1], m.cause[1] = FAULTED, 2
    m.inst_irq[1] |= 1 << 1
    s.read(s.inst(1, STATE), s.state_word(1), 0x1FFF)
    s.observe(OBS_IRQ_INST, 0, 1 << 1)
    s.commit(1, BUSY)
    s.write(s.inst(1, CMD), 2)
    s.write(s.inst(1, CMD), 6)
    s.read(s.inst(1, STATE), s.state_word(1), 0x1FFF)
    s.write(s.inst(1, CMD), 4)
    m.state[1], m.cause[1] = IDLE, 0
    s.read(s.inst(1, STATE), s.state_word(1), 0x1FFF)
    s.observe(OBS_IRQ_INST, 0, 1 << 1)
    s.write(s.inst(1, INST_IRQ_STATUS), 1 << 1)
    m.inst_irq[1] &= ~(1 << 1)
    s.observe(OBS_IRQ_INST, 0, 0)
    s.emit("S", 1, 2 | (3 << 4))
    s.read(s.inst(2, STATE), s.state_word(2), 0x1FFF)
    s.write(s.inst(3, CMD), 1)
    s.emit("S", 1, 3 | (1 << 4))
    m.state[3], m.cause[3] = FAULTED, 1
    m.result[3] = BUSY
    m.inst_irq[3] |= (1 << 1) | (1 << 4)
    s.poll(s.inst(3, STATE), 0, 1 << 12)
    s.read(s.inst(3, STATE), s.state_word(3), 0x1FFF)
    s.read(s.inst(3, INST_IRQ_STATUS), m.inst_irq[3], 0x3F)
    s.write(s.inst(3, CMD), 4)
    m.state[3], m.cause[3] = IDLE, 0
    for i in range(4):
        s.stop(i)
        s.clear_irq(i)

    s.marker("mode commit refused by running instances")
    s.program(0, **dict(good, nf=3, base=0, size=big))
    s.chan_commit(2, OK)
    s.commit(0, OK)
    s.chan_commit(3, NF)
    s.program(1, **dict(good, nf=1, base=0x10_0000_0000, size=256 * 16384 + 64 * 320))
    s.stop(0)
    s.chan_commit(0, OK)
    s.commit(1, OK)
    s.chan_commit(7, WSIZE)
    s.stop(1)
    s.chan_commit(7, OK)
    s.chan_commit(0, OK)

    s.marker("ring enable checks")
    s.ring_disable()
    for base, log2, nseg in [(0x50_0000_0000, 16, 1), (0x50_0000_0000, 16, 1025), (0x50_0000_0000, 15, 8),
                             (0x50_0000_0000, 27, 8), (2**40 - (8 << 20), 20, 9), (2**40 - (8 << 20), 20, 8)]:
        s.ring_config(base, log2, nseg)
        s.ring_enable()
        s.ring_disable()
    s.program(0, **dict(good, base=0x50_0000_0000, size=big, quota=3))
    s.commit(0, OK)
    s.ring_config(0x50_0000_0000 + big - 65536, 16, 8)
    s.ring_enable()
    s.ring_config(0x50_0000_0000 + big, 16, 4)
    s.ring_enable()
    s.ring_config(0x50_0000_0000 + big, 16, 5)
    s.ring_enable()
    s.observe(OBS_RING_BASE, 0, (0x50_0000_0000 + big) >> 16)
    s.observe(OBS_RING_SIZE, 0, 5 << 16)
    s.observe(OBS_NSEG, 0, 5)
    s.observe(OBS_SEG_LOG2, 0, 16)
    s.write(RING_SEG, 20 | (9 << 16))
    s.read(RING_SEG, 16 | (5 << 16))
    s.emit("S", 4, 1)
    s.ring_disable()
    s.write(RING_SEG, 20 | (9 << 16))
    s.read(RING_SEG, 16 | (5 << 16))
    s.emit("S", 4, 0)
    s.ring_config(0x50_0000_0000 + big, 17, 5)
    s.read(RING_SEG, 17 | (5 << 16))
    s.stop(0)

    s.marker("random admission cases")
    s.ring_config(0x60_0000_0000, 20, 1024)
    s.ring_enable()
    results = {}
    for _ in range(40):
        i = rng.randrange(4)
        ndm = rng.choice([rng.randint(1, 2048), rng.randint(1, 130), rng.choice([0, 1, 64, 65, 2048, 2049])])
        step = rng.choice([rng.randint(0, 2048), rng.randint(0, 64), rng.randint(2040, 2100)])
        dm0 = rng.choice([0, rng.randint(0, 0xFFFFF), rng.randint(0, 4096)])
        nt = rng.choice([rng.randint(1, 256), rng.randint(1, 8), 256])
        nf = rng.choice([1, 2, 4, 8, 16, 3, 6, 12, rng.randint(0, 17)])
        size = rng.choice([big, rng.randint(1, 2**27) & ~0xFFF, 2**28])
        s.program(i, ndm=ndm, dm0=dm0, step=step, nt=nt, nf=nf, base=i << 32, size=size, quota=rng.randint(0, 300))
        result, _ = s.commit(i)
        results[result] = results.get(result, 0) + 1
        if m.state[i] == RUNNING and rng.random() < 0.5:
            s.stop(i)
    print(f"random commit results: {dict(sorted(results.items()))}")

    s.marker("interrupt enables and levels")
    for i in range(4):
        s.stop(i)
        s.clear_irq(i)
    s.write(s.inst(2, INST_IRQ_ENABLE), 1 << 4)
    s.program(2, ndm=0)
    s.commit(2, RANGE)
    s.observe(OBS_IRQ_INST, 0, 1 << 2)
    s.write(s.inst(2, INST_IRQ_ENABLE), 0)
    s.observe(OBS_IRQ_INST, 0, 0)
    s.write(s.inst(2, INST_IRQ_ENABLE), 1 << 4)
    s.observe(OBS_IRQ_INST, 0, 1 << 2)
    s.clear_irq(2)
    s.observe(OBS_IRQ_INST, 0, 0)
    s.write(IRQ_STATUS, 0xFF)
    s.write(IRQ_ENABLE, 1 << 6)
    s.chan_commit(1, OK)
    s.observe(OBS_IRQ_GLOBAL, 0, 0)
    s.program(0, **dict(good, nf=1, base=0, size=512 * 16384 + 64 * 320))
    s.commit(0, OK)
    s.chan_commit(7, WSIZE)
    s.observe(OBS_IRQ_GLOBAL, 0, 1)
    s.write(IRQ_ENABLE, 1 << 5)
    s.observe(OBS_IRQ_GLOBAL, 0, 1)
    s.write(IRQ_STATUS, 1 << 5)
    s.observe(OBS_IRQ_GLOBAL, 0, 0)
    s.stop(0)
    s.write(IRQ_STATUS, 0xFF)
    s.write(IRQ_ENABLE, 0)

    s.marker("counters, logs and sticky flags under random events")
    s.emit("E", 3000)

    s.marker("stream start frame")
    for i in range(4):
        frame = rng.getrandbits(32)
        s.emit("S", 5, i | (frame << 32))
        s.emit("C", 2)
        s.read(s.inst(i, START_FRAME), frame)
        s.write(s.inst(i, START_FRAME), ALL)
        s.read(s.inst(i, START_FRAME), frame)

    s.marker("a commit restart waits for the block boundary")
    s.program(0, **good)
    s.commit(0, OK)
    s.emit("S", 11, 0 | (300 << 32))
    s.program(0, **dict(good, nt=32))
    result, load = m.check_instance(0)
    assert result == OK
    s.write(s.inst(0, CMD), 1)
    s.poll(s.inst(0, STATE), 0, 1 << 12)
    m.result[0], m.load[0] = OK, load
    m.held[0] = dict(m.shadow[0])
    m.inst_irq[0] |= 1 << 3
    s.read(s.inst(0, STATE), s.state_word(0), 0x1FFF)
    s.observe(OBS_RESTARTS, 0, m.restarts[0])
    s.observe(OBS_NT, 0, good["nt"])
    s.emit("S", 11, 0 | (511 << 32))
    s.emit("C", 4)
    s.observe(OBS_RESTARTS, 0, m.restarts[0])
    s.observe(OBS_NT, 0, good["nt"])
    s.emit("S", 11, 0 | (512 << 32))
    s.emit("C", 4)
    m.restarts[0] += 1
    m.active[0] = dict(m.shadow[0])
    m.held[0] = None
    s.observe(OBS_RESTARTS, 0, m.restarts[0])
    s.observe(OBS_NT, 0, 32)
    s.program(0, **dict(good, nt=32, ndm=96))
    s.commit(0, OK)
    s.observe(OBS_NDM, 0, 96)
    s.emit("S", 11, 0 | (700 << 32))
    s.program(0, **dict(good, nt=64))
    result, load = m.check_instance(0)
    assert result == OK
    s.write(s.inst(0, CMD), 1)
    s.poll(s.inst(0, STATE), 0, 1 << 12)
    m.result[0], m.load[0] = OK, load
    m.held[0] = dict(m.shadow[0])
    m.inst_irq[0] |= 1 << 3
    s.observe(OBS_NT, 0, 32)
    s.stop(0)
    m.active[0] = dict(m.shadow[0])
    m.held[0] = None
    s.observe(OBS_NT, 0, 64)
    s.observe(OBS_RESTARTS, 0, m.restarts[0])
    s.emit("S", 11, 0)
    s.clear_irq(0)

    s.marker("trigger status, token level and dump done")
    for i in range(4):
        pins = rng.randrange(2048)
        tokens = rng.randrange(2048)
        reason = rng.randrange(1, 8)
        s.emit("S", 2, i | (pins << 8))
        s.emit("S", 8, i | (1 << 4))
        s.emit("S", 9, i | (tokens << 8))
        s.emit("C", 2)
        s.read(s.inst(i, TRIG_STATUS), (pins << 16) | (1 << 4))
        s.read(s.inst(i, TOKEN_LEVEL), tokens)
        s.emit("S", 7, i | (reason << 4))
        s.emit("C", 2)
        s.read(s.inst(i, TRIG_STATUS), (pins << 16) | (1 << 4) | reason)
        s.write(s.inst(i, TRIG_STATUS), ALL)
        s.emit("S", 2, i)
        s.emit("S", 8, i)
        s.emit("S", 9, i)
        s.emit("C", 2)
        s.read(s.inst(i, TRIG_STATUS), reason)
        s.read(s.inst(i, TOKEN_LEVEL), 0)
        s.read(s.inst(i, INST_IRQ_STATUS), 0, 1 << IRQ_DUMP_DONE)
        s.emit("S", 10, i)
        s.emit("C", 2)
        m.inst_irq[i] |= 1 << IRQ_DUMP_DONE
        s.read(s.inst(i, INST_IRQ_STATUS), m.inst_irq[i], 0x3F)
        s.write(s.inst(i, INST_IRQ_ENABLE), 1 << IRQ_DUMP_DONE)
        s.observe(OBS_IRQ_INST, 0, 1 << i)
        s.write(s.inst(i, INST_IRQ_STATUS), 1 << IRQ_DUMP_DONE)
        m.inst_irq[i] &= ~(1 << IRQ_DUMP_DONE)
        s.observe(OBS_IRQ_INST, 0, 0)
        s.write(s.inst(i, INST_IRQ_ENABLE), 0)

    s.marker("search counters and candidate interrupts under random events")
    s.emit("F", 2000)
    for i in range(4):
        s.read(s.inst(i, INST_IRQ_STATUS), m.inst_irq[i], 0x3F)

    s.marker("candidate queues, heads and pops")
    for i in range(4):
        s.check_queue(i)
        s.write(s.inst(i, CAND_POP), 1)
        s.observe(OBS_POPS, i, 0)
        s.check_queue(i)
    for _ in range(12):
        s.push(rng.randrange(4), random_candidate(rng))
    s.emit("C", 6)
    for i in range(4):
        s.read(s.inst(i, INST_IRQ_STATUS), m.inst_irq[i], 0x3F)
        s.check_queue(i)
        s.write(s.inst(i, CAND_POP), 0xFFFFFFFE)
        s.observe(OBS_POPS, i, m.pops[i])
        s.check_queue(i)
        s.write(s.inst(i, CAND_HEAD[0]), ALL)
        s.write(s.inst(i, CAND_LEVEL), ALL)
        s.check_queue(i)
    for _ in range(20):
        i = rng.randrange(4)
        if rng.random() < 0.4:
            s.push(i, random_candidate(rng))
            s.emit("C", 6)
        s.pop_read(i)
    for i in range(4):
        while m.queues[i]:
            s.pop_read(i)
        s.pop_read(i)
        s.check_queue(i)

    s.marker("back-to-back pops and a full queue")
    for _ in range(256):
        s.push(3, random_candidate(rng))
    for _ in range(5):
        s.push(1, random_candidate(rng))
    s.emit("C", 6)
    s.check_queue(3)
    s.check_queue(1)
    s.pop_burst(1, 3)
    s.pop_burst(3, 100)
    s.pop_burst(1, 4)
    s.pop_burst(3, 200)
    s.check_queue(1)
    for i in range(4):
        s.clear_irq(i)

    s.marker("restart of running instances at an epoch change")
    s.ring_disable()
    s.program(0, **dict(good, base=0, size=big))
    s.commit(0, OK)
    s.program(2, **dict(good, base=0x20_0000_0000, size=big))
    s.commit(2, OK)
    s.program(3, **dict(good, base=0x30_0000_0000, size=big))
    s.commit(3, OK)
    s.emit("S", 1, 3 | (3 << 4))
    m.state[3], m.cause[3] = FAULTED, 3
    m.inst_irq[3] |= 1 << 1
    s.read(s.inst(3, STATE), s.state_word(3), 0x1FFF)
    s.epoch_step()
    s.epoch_step()
    s.chan_commit(1, OK)
    s.stop(2)
    s.epoch_step()
    s.chan_commit(0, OK)
    s.stop(0)
    s.epoch_step()
    s.write(s.inst(3, CMD), 4)
    m.state[3], m.cause[3] = IDLE, 0
    for i in range(4):
        s.clear_irq(i)

    tree_rules(s, rng)

    s.marker("reset in mid-traffic")
    s.emit("Z")
    m.reset()
    s.read(SCRATCH, 0)
    s.read(CHAN_MODE, 0)
    for i in range(4):
        s.read(s.inst(i, STATE), 0)
        s.observe(OBS_STATE, i, IDLE)
    s.observe(OBS_RING_ENABLE, 0, 0)
    s.emit("S", 3, 10)
    s.chan_commit(6, OK)

    s.marker("done")
    return s


def settle(s, ring_samples=True):
    """Stop every instance and clear its interrupts."""
    for i in range(4):
        s.stop(i)
        s.clear_irq(i)
        if ring_samples:
            s.emit("S", 11, i)


def deferred_commit(s, i):
    """Commit running instance i mid-block, so that its restart waits for the block boundary."""
    m = s.model
    result, load = m.check_instance(i)
    assert result == OK and m.state[i] == RUNNING
    s.write(s.inst(i, CMD), 1)
    s.poll(s.inst(i, STATE), 0, 1 << 12)
    m.result[i], m.load[i] = OK, load
    m.held[i] = dict(m.shadow[i])
    m.inst_irq[i] |= 1 << 3
    s.read(s.inst(i, STATE), s.state_word(i), 0x1FFF)
    s.read(s.inst(i, LOAD), load)
    s.observe(OBS_RESTARTS, i, m.restarts[i])
    s.observe_tree(i)


def boundary(s, i, samples):
    """Let the ring of instance i reach a block boundary, which ends a waiting restart."""
    m = s.model
    s.emit("S", 11, i | (samples << 32))
    s.emit("C", 4)
    if m.held[i] is not None:
        m.restarts[i] += 1
        m.active[i] = m.held[i]
        m.held[i] = None
    s.observe(OBS_RESTARTS, i, m.restarts[i])
    s.observe_tree(i)


def pending_mode(s, mode, clocks=1000):
    """Commit a mode that stays pending for a while."""
    s.emit("S", 3, clocks)
    s.write(CHAN_MODE, mode)
    s.write(CHAN_COMMIT, 1)
    s.poll(CHAN_STATUS, 1, 0xF3)
    s.model.chan_shadow_mode = mode
    s.model.mode = mode


def pending_done(s):
    """Wait for the pending mode change to take effect."""
    m = s.model
    s.poll(CHAN_STATUS, 0, 1)
    s.read(CHAN_ACTIVE, m.mode, 0x7)
    m.active_mode = m.mode
    m.commits += 1
    s.restart_running()
    s.emit("S", 3, 20)
    for i in range(4):
        s.observe(OBS_RESTARTS, i, m.restarts[i])


def tree_rules(s, rng):
    """Tree configuration, load, plan checks, restarts, plan faults and saturation counts."""
    m = s.model
    big = 1 << 30
    settle(s)

    s.marker("tree load of the specification's example")
    s.chan_commit(7, OK)
    example = dict(ndm=2048, nt=4, nf=4, tree=1, chans=1024, entries=21493, base=0, size=big)
    assert tree_load(21493, 2048, 4, 4096) == 11856384
    s.program(0, **example)
    s.commit(0, OK)
    s.read(s.inst(0, LOAD), 11856384)
    s.observe(OBS_LOAD, 0, 11856384)
    s.stop(0)

    s.marker("tree loads at every channel count")
    results = {}
    for mode in range(8):
        s.chan_commit(mode, OK)
        channels = CHANNELS[mode]
        divisors = [nf for nf in (1, 2, 3, 4, 6, 8, 12, 16) if channels % nf == 0]
        configs = [dict(ndm=1, entries=1, nt=256, nf=rng.choice(divisors))]
        for _ in range(4):
            ndm = rng.choice([1, 64, 65, rng.randint(1, 2048), 2048])
            configs.append(dict(ndm=ndm, entries=rng.choice([ndm, ndm + rng.randint(0, 3000),
                                                             rng.randint(ndm, 131071)]),
                                nt=rng.choice([1, 2, rng.randint(1, 256), 256]), nf=rng.choice(divisors)))
        for cfg in configs:
            s.program(0, tree=1, chans=channels // cfg["nf"], base=0, size=big, dm0=rng.getrandbits(20),
                      step=rng.getrandbits(12), **cfg)
            result, load = s.commit(0)
            results[result] = results.get(result, 0) + 1
            print(f"M {channels}: {cfg}, tree load {load}, result {result}")
        s.stop(0)
    print(f"tree load results: {dict(sorted(results.items()))}")
    assert results.get(OK, 0) >= 8 and results.get(LOADR, 0) >= 1

    s.marker("tree rules of the instance commit")
    s.chan_commit(3, OK)
    good_tree = dict(ndm=256, nt=16, nf=4, tree=1, chans=256, entries=3000, base=0, size=big)
    need = 256 * 16384 + 256 * 320
    cases = [
        (dict(entries=255), RANGE), (dict(entries=256), OK), (dict(entries=0), RANGE), (dict(ndm=0), RANGE),
        (dict(nt=0), RANGE), (dict(entries=255, chans=255), RANGE),
        (dict(dm0=0xFFFFF, step=0xFFF), OK),
        (dict(chans=255), PLAN), (dict(chans=512), PLAN), (dict(chans=0), PLAN), (dict(chans=0x1FFF), PLAN),
        (dict(nf=3), NF), (dict(nf=3, chans=341), NF), (dict(nf=2), PLAN), (dict(nf=2, chans=512), OK),
        (dict(chans=255, size=4096), PLAN), (dict(size=need - 1), WSIZE), (dict(size=need), OK),
        (dict(nt=1, entries=131071), LOADR), (dict(nt=1, entries=0x1FFFF, ndm=2048), LOADR),
        (dict(tree=0, chans=255, entries=0, dm0=0, step=256), OK),
        (dict(tree=0, chans=255, entries=0, dm0=0xFFFFF, step=256), DELAY),
        (dict(tree=0, entries=0, dm0=0, step=2049, ndm=2), STEP),
    ]
    for change, expect in cases:
        cfg = dict(good_tree)
        cfg.update(change)
        s.program(0, **cfg)
        s.commit(0, expect)
    s.stop(0)

    s.marker("tree commits while a mode change is pending")
    pending_mode(s, 7)
    s.program(1, **dict(good_tree, base=1 << 32))
    s.commit(1, PLAN)
    s.program(1, **dict(good_tree, base=1 << 32, chans=1024))
    s.commit(1, PLAN)
    s.program(1, **dict(good_tree, base=1 << 32, tree=0))
    s.commit(1, OK)
    s.stop(1)
    pending_done(s)
    s.program(1, **dict(good_tree, base=1 << 32, chans=1024))
    s.commit(1, OK)
    pending_mode(s, 7)
    s.program(2, **dict(good_tree, base=2 << 32, chans=1024))
    s.commit(2, OK)
    s.program(2, **dict(good_tree, base=2 << 32, chans=256))
    s.commit(2, PLAN)
    pending_done(s)
    s.stop(2)

    s.marker("mode commits against running tree instances")
    s.chan_commit(3, PLAN)
    s.chan_commit(2, PLAN)
    s.chan_commit(7, OK)
    s.stop(1)
    s.chan_commit(6, OK)
    s.program(1, **dict(good_tree, base=1 << 32, nf=3, chans=1024))
    s.commit(1, OK)
    s.program(2, **dict(good_tree, base=2 << 32, nf=1, nt=256, tree=0))
    s.commit(2, OK)
    s.chan_commit(7, NF)
    s.chan_commit(2, PLAN)
    s.chan_commit(6, OK)
    s.stop(2)

    s.marker("mode commits against a tree configuration in force or accepted for the restart")
    s.emit("S", 11, 1 | (300 << 32))
    s.program(1, **dict(good_tree, base=1 << 32, nf=3, tree=0))
    deferred_commit(s, 1)
    s.chan_commit(2, PLAN)
    boundary(s, 1, 512)
    s.chan_commit(2, OK)
    s.chan_commit(6, OK)
    s.emit("S", 11, 1 | (700 << 32))
    s.program(1, **dict(good_tree, base=1 << 32, nf=3, chans=1024))
    deferred_commit(s, 1)
    s.chan_commit(2, PLAN)
    boundary(s, 1, 768)
    s.chan_commit(2, PLAN)
    settle(s)

    s.marker("a change of a tree field restarts a running stream")
    s.chan_commit(7, OK)
    base_tree = dict(good_tree, chans=1024, plan=0x1000, state=0x100000)
    s.program(0, **base_tree)
    s.commit(0, OK)
    for change in [dict(entries=3001), dict(plan=0x1040), dict(state=0x101000), dict(tree=0), dict(tree=1),
                   dict(nf=8, chans=512), dict(ndm=300, nf=8, chans=512), dict(ndm=300, nf=8, chans=512)]:
        base_tree.update(change)
        s.program(0, **base_tree)
        s.commit(0, OK)
    s.emit("S", 11, 0 | (300 << 32))
    base_tree.update(plan=0xFFFFFFC0, state=0xFFFFF000, entries=0x1FFFF, nt=32)
    s.program(0, **base_tree)
    deferred_commit(s, 0)
    s.emit("S", 11, 0 | (511 << 32))
    s.emit("C", 4)
    s.observe(OBS_RESTARTS, 0, m.restarts[0])
    s.observe_tree(0)
    boundary(s, 0, 512)
    settle(s)

    s.marker("plan faults and their rank against memory faults")
    s.program(0, **dict(good_tree, chans=1024))
    s.commit(0, OK)
    s.program(1, **dict(good_tree, chans=1024, base=1 << 32))
    s.commit(1, OK)
    s.write(s.inst(0, INST_IRQ_ENABLE), 1 << 1)
    s.plan_fault(0, 5, 0x1ABCD)
    s.observe(OBS_IRQ_INST, 0, 1 << 0)
    s.observe(OBS_STATE, 1, RUNNING)
    s.read(s.inst(1, TREE_FAULT), 0)
    s.plan_fault(0, 1, 0x00042)
    s.commit(0, BUSY)
    s.clear_fault(0)
    s.write(s.inst(0, INST_IRQ_ENABLE), 0)
    s.clear_irq(0)
    for cause in (FAULT_WINDOW, FAULT_AXI_RESP, FAULT_OVERRUN):
        s.commit(0, OK)
        s.plan_fault(0, rng.randrange(1, 7), rng.getrandbits(17), cause)
        s.clear_fault(0)
    s.commit(0, OK)
    s.plan_fault(0, 6, 0x1FFFF)
    s.clear_fault(0)
    s.plan_fault(2, 3, 0x12345)
    s.plan_fault(0, 4, 0x00001)
    s.commit(0, OK)
    s.plan_fault(0, 2, 0x00000)
    s.clear_fault(0)
    s.commit(0, OK)
    s.write(s.inst(0, CMD), 1)
    s.emit("S", 14, 0 | (4 << 4) | (0x0777 << 32))
    m.state[0], m.cause[0], m.result[0] = FAULTED, FAULT_PLAN, BUSY
    m.tree_fault[0] = 0x0777 | (4 << 24)
    m.inst_irq[0] |= (1 << 1) | (1 << 4)
    s.poll(s.inst(0, STATE), 0, 1 << 12)
    s.read(s.inst(0, STATE), s.state_word(0), 0x1FFF)
    s.read(s.inst(0, TREE_FAULT), m.tree_fault[0])
    s.read(s.inst(0, INST_IRQ_STATUS), m.inst_irq[0], 0x3F)
    s.clear_fault(0)
    s.plan_fault(1, 5, 0x0FFFF)
    s.clear_fault(1)
    settle(s)

    s.marker("tree saturation counts")
    for i in range(4):
        s.tree_saturations(i, rng.randint(1, 64), rng.randint(1, 20))
    s.tree_saturations(0, 64, 5)
    s.observe(OBS_NARROW_TREE_FULL, 0, 1)
    for i in range(4):
        s.tree_saturations(i, 1, 1)


def write_script(build_script):
    """Write the command script that build_script makes for the seed on the command line."""
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    outdir.mkdir(parents=True, exist_ok=True)
    script = build_script(random.Random(seed))
    (outdir / "commands.txt").write_text("\n".join(script.lines) + "\n")
    print(f"wrote {len(script.lines)} commands to {outdir / 'commands.txt'}")


def main():
    write_script(build)


if __name__ == "__main__":
    main()
