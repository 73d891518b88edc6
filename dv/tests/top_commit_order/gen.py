#!/usr/bin/env python3
"""Commit order test: commits of the four instances, a mode commit and a ring enable close together.

Each round writes the shadow configuration of every requester, then the six
commit writes in a random order, in consecutive clocks or apart, with and
without write response backpressure. The interface decides such commits one
at a time in the order in which the bus accepted their writes, each against
the state left by the commits before it. The rounds are built so that the
outcome depends on that order: two instances share window pages, the ring
window lies in an instance window, two loads fit the limit only alone, two
pin quotas fit only alone, and a mode change leaves an instance window too
small. One round resets the block while its commits are queued.
"""

import os
import sys
from dataclasses import dataclass, field, replace

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import search_stim as ss  # noqa: E402
from search_stim import io  # noqa: E402
from cor_model import channelizer, search  # noqa: E402

NUM_INST = 4
ROUNDS = 24
RESET_ROUND = 9
ACTIVE_M = 256
NEW_MODES = (512, 1024)
RING_NSEG = 16
RING_SEG_LOG2 = 16
# The ring base is 64 KB aligned
RING_ALIGN_MASK = 0xFFFF
RING_NSEG_MIN = 2
RING_NSEG_MAX = 1024
RING_SEG_LOG2_MIN = 16
RING_SEG_LOG2_MAX = 26
RING_RUNNING = 1 << 0
RING_REFUSED = 1 << 1
CHAN_FIELDS = io.STATUS_PENDING | io.STATUS_REFUSED | io.STATUS_REASON_MASK | ss.EPOCH_MASK
STATE_FIELDS = ss.STATE_MASK | ss.FAULT_MASK | ss.RESULT_MASK | ss.PENDING
RESET_CLOCKS = 16
RESET_GAP = 4
DRAIN_CLOCKS = 8

CHAN = "chan"
RING = "ring"
REQUESTERS = (0, 1, 2, 3, CHAN, RING)

QUIET = dict(nsk=256, norm_log2=5, snr_thresh=0xFFFF, dump_thresh=0xFFFF, warmup=2)


def config(ndm, dm_step, nt, nf):
    return search.SearchConfig(ndm=ndm, dm0=0, dm_step=dm_step, nt=nt, nf=nf, **QUIET)


# Loads below 1.1 x 2^20 each, so the four together stay far below LOAD_LIMIT
LIGHT = (config(2, 256, 4, 2), config(4, 256, 8, 4), config(8, 256, 16, 2),
         config(4, 256, 4, 1), config(8, 512, 8, 4))
# Loads from 8.4 to 10.6 x 2^20: one fits beside the light ones, two exceed LOAD_LIMIT
HEAVY = (config(20, 512, 2, 1), config(16, 256, 1, 2), config(8, 2048, 1, 1))
# Pin quotas whose sum exceeds NSEG - 2 = 14 only when both are in force
QUOTA_PAIR = (8, 7)
# Largest pin quota of the other instances, four of which stay within NSEG - 2
LIGHT_QUOTA_MAX = 3


@dataclass
class Round:
    """The configurations of one round and its commit writes in bus order."""

    number: int
    insts: list
    ring_base: int
    ring_nseg: int
    ring_seg_log2: int
    new_mode: int
    order: list
    gaps: list
    repeats: set
    bready: list
    reset: bool = False
    notes: list = field(default_factory=list)


def round_up(value, step):
    return -(-value // step) * step


def window_need(cfg, M):
    return search.window_bytes(M // cfg.nf, cfg.ndm)


class Admission:
    """Commit decisions in bus order, from the interface's Admission rules."""

    def __init__(self, case):
        self.case = case
        self.running = {}
        self.ring_on = False
        self.modes = [ACTIVE_M]

    def instance(self, index):
        ring = None
        if self.ring_on:
            ring = (self.case.ring_base, self.case.ring_base + self.ring_size())
        return ss.admission_reason(index, self.case.insts[index], self.running, ring=ring,
                                   nseg=self.case.ring_nseg, modes=self.modes)

    def mode(self):
        M = self.case.new_mode
        running = list(self.running.values())
        if any(M % inst.cfg.nf for inst in running):
            return ss.COMMIT_NF
        if any(inst.window_size < window_need(inst.cfg, M) for inst in running):
            return ss.COMMIT_WINDOW_SIZE
        return ss.COMMIT_OK

    def ring_size(self):
        return self.case.ring_nseg << self.case.ring_seg_log2

    def ring(self):
        case = self.case
        if not (RING_NSEG_MIN <= case.ring_nseg <= RING_NSEG_MAX
                and RING_SEG_LOG2_MIN <= case.ring_seg_log2 <= RING_SEG_LOG2_MAX):
            return ss.COMMIT_RANGE
        if case.ring_base + self.ring_size() > ss.ADDR_SPACE:
            return ss.COMMIT_WINDOW_SIZE
        for inst in self.running.values():
            if ss.windows_meet(case.ring_base, self.ring_size(), inst.window_base, inst.window_size):
                return ss.COMMIT_WINDOW_OVERLAP
        if sum(inst.pin_quota for inst in self.running.values()) > case.ring_nseg - 2:
            return ss.COMMIT_QUOTA
        return ss.COMMIT_OK

    def decide(self, order):
        """Reason of each requester, deciding them in ``order``."""
        reasons = {}
        for req in order:
            if req == CHAN:
                reasons[req] = self.mode()
                if reasons[req] == ss.COMMIT_OK:
                    self.modes = [ACTIVE_M, self.case.new_mode]
            elif req == RING:
                reasons[req] = self.ring()
                self.ring_on = reasons[req] == ss.COMMIT_OK
            else:
                reasons[req] = self.instance(req)
                if reasons[req] == ss.COMMIT_OK:
                    self.running[req] = self.case.insts[req]
        return reasons


def outcome(case, order=None):
    return Admission(case).decide(case.order if order is None else order)


def expected_regs(case):
    """Register values after the round, by tag, with the masks compared."""
    values = {}
    reasons = {req: ss.COMMIT_OK for req in REQUESTERS} if case.reset else outcome(case)
    for index in range(NUM_INST):
        accepted = not case.reset and reasons[index] == ss.COMMIT_OK
        state = ss.STATE_RUNNING if accepted else ss.STATE_IDLE
        values[f"STATE{index}"] = ((reasons[index] << ss.RESULT_SHIFT) | state, STATE_FIELDS)
        load = search.load(case.insts[index].cfg) if accepted else 0
        values[f"LOAD{index}"] = (load, 0xFFFFFFFF)
    if case.reset:
        values["CHAN_STATUS"] = (0, CHAN_FIELDS)
        values["RING_STATUS"] = (0, RING_RUNNING | RING_REFUSED)
        values["RING_CTRL"] = (0, 1)
        return values
    # No sample arrives, so no frame of the new mode starts and the epoch stays 0 after an
    # accepted mode commit, while the pending bit has fallen
    chan_ok = reasons[CHAN] == ss.COMMIT_OK
    chan = 0 if chan_ok else io.STATUS_REFUSED | (reasons[CHAN] << io.STATUS_REASON_SHIFT)
    values["CHAN_STATUS"] = (chan, CHAN_FIELDS)
    ring_ok = reasons[RING] == ss.COMMIT_OK
    values["RING_STATUS"] = (RING_RUNNING if ring_ok else RING_REFUSED, RING_RUNNING | RING_REFUSED)
    values["RING_CTRL"] = (int(ring_ok), 1)
    return values


def make_round(rng, number):
    """A round with a random set of order-dependent conflicts."""
    def pick(items):
        return items[int(rng.integers(0, len(items)))]

    notes = []
    insts = []
    for index in range(NUM_INST):
        cfg = pick(LIGHT)
        size = ss.WINDOW_SIZE
        if rng.random() < 0.25:
            size = round_up(window_need(cfg, ACTIVE_M), ss.WINDOW_ALIGN)
        insts.append(ss.Instance(cfg, ss.window_of(index), window_size=size,
                                 pin_quota=int(rng.integers(0, LIGHT_QUOTA_MAX + 1))))
    four = [int(k) for k in rng.permutation(NUM_INST)]
    if rng.random() < 0.6:
        a, b = four[0], four[1]
        half = round_up(insts[a].window_size // 2, ss.WINDOW_ALIGN)
        insts[b] = replace(insts[b], window_base=insts[a].window_base + half)
        notes.append(f"windows of {a} and {b} meet")
    if rng.random() < 0.6:
        a, b = four[2], four[3]
        for index in (a, b):
            insts[index] = replace(insts[index], cfg=pick(HEAVY))
        notes.append(f"loads of {a} and {b} exceed the limit together")
    if rng.random() < 0.5:
        a, b = (int(k) for k in rng.permutation(NUM_INST)[:2])
        insts[a] = replace(insts[a], pin_quota=QUOTA_PAIR[0])
        insts[b] = replace(insts[b], pin_quota=QUOTA_PAIR[1])
        notes.append(f"quotas of {a} and {b} exceed NSEG - 2 together")
    if rng.random() < 0.15:
        bad = int(rng.integers(0, NUM_INST))
        insts[bad] = replace(insts[bad], cfg=replace(insts[bad].cfg, ndm=0))
        notes.append(f"{bad} out of range")
    ring_base = ss.RING_BASE
    if rng.random() < 0.5:
        clash = int(rng.integers(0, NUM_INST))
        ring_base = insts[clash].window_base + (insts[clash].window_size // 2 & ~RING_ALIGN_MASK)
        notes.append(f"ring in the window of {clash}")
    ring_nseg = RING_NSEG if rng.random() >= 0.1 else 1
    if ring_nseg != RING_NSEG:
        notes.append("ring NSEG out of range")

    order = [REQUESTERS[int(k)] for k in rng.permutation(len(REQUESTERS))]
    style = pick(("back to back", "close", "apart"))
    if style == "back to back":
        gaps = [0] * len(order)
    elif style == "close":
        gaps = [int(rng.integers(0, 8)) for _ in order]
    else:
        gaps = [int(rng.integers(0, 160)) for _ in order]
    repeats = {req for req in order if req not in (CHAN, RING) and rng.random() < 0.2}
    bready = [int(rng.random() < 0.5) if number % 3 == 1 else 1 for _ in range(512)]
    notes.append(f"writes {style}")
    return Round(number, insts, ring_base, ring_nseg, RING_SEG_LOG2, pick(NEW_MODES), order,
                 gaps, repeats, bready, number == RESET_ROUND, notes)


def rounds(seed):
    rng = np.random.default_rng(8700 + seed)
    return [make_round(rng, number) for number in range(ROUNDS)]


def commit_write(req):
    if req == CHAN:
        return (io.CHAN_COMMIT, 1)
    if req == RING:
        return (io.RING_CTRL, ss.RING_ENABLE)
    return (ss.inst_reg(req, ss.CMD), ss.CMD_COMMIT)


def schedule_lines(case):
    """The round's commit writes, one line a clock (see the master's play_schedule).

    A repeated instance commit follows its first write in the next clock, while the
    first is pending.
    """
    writes = []
    for req, gap in zip(case.order, case.gaps):
        writes.extend([None] * gap)
        writes.append(commit_write(req))
        if req in case.repeats:
            writes.append(commit_write(req))
    writes.extend([None] * DRAIN_CLOCKS)
    lines = []
    for clock, write in enumerate(writes):
        bready = case.bready[clock % len(case.bready)]
        if write is None:
            lines.append(f"0 0 0 0 0 {bready:x} 1 0")
        else:
            lines.append(f"1 {write[0]:x} {write[1]:x} 0 0 {bready:x} 1 0")
    return lines


def describe(case):
    order = " ".join(str(req) for req in case.order)
    return f"round {case.number}, bus order {order}, {', '.join(case.notes)}"


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    cases = rounds(seed)
    depends = sum(outcome(case) != outcome(case, case.order[::-1]) for case in cases
                  if not case.reset)
    # The test tells orders apart only if many rounds decide differently in another order
    if depends < ROUNDS // 3:
        raise SystemExit(f"gen: only {depends} rounds depend on the order")
    print(f"gen: {len(cases)} rounds, {depends} decide differently in the reverse order",
          flush=True)

    script = io.Script()
    script.add("axil_timing", 2, 80)
    for case in cases:
        script.log(describe(case))
        script.log(f"expecting {outcome(case) if not case.reset else 'reset values'}")
        for index, inst in enumerate(case.insts):
            ss.write_instance(script, index, inst)
        script.write(io.RING_BASE_LO, case.ring_base & 0xFFFFFFFF)
        script.write(io.RING_BASE_HI, case.ring_base >> 32)
        script.write(io.RING_SEG, case.ring_seg_log2 | (case.ring_nseg << 16))
        script.write(io.CHAN_MODE, channelizer.size_code(case.new_mode))
        name = f"commits{case.number}"
        with open(os.path.join(outdir, name + ".txt"), "w", encoding="ascii") as handle:
            handle.write("\n".join(schedule_lines(case)) + "\n")
        script.add("axil_schedule", name + ".txt", name + "_trace.txt")
        if case.reset:
            # Reset while the commits wait in the queue, then read the reset values
            script.add("reset", RESET_CLOCKS)
            script.add("wait_clocks", RESET_GAP)
        else:
            # Every request is decided in the end; a ring configuration write is held
            # until the enable's check ends, and is ignored once the ring runs
            for index in range(NUM_INST):
                script.poll(ss.inst_reg(index, ss.STATE), 0, ss.PENDING, ss.DECIDE_CLOCKS)
            script.poll(io.CHAN_STATUS, 0, io.STATUS_PENDING, io.COMMIT_CLOCKS)
            script.write(io.RING_SEG, case.ring_seg_log2 | (case.ring_nseg << 16))
        for index in range(NUM_INST):
            script.read(ss.inst_reg(index, ss.STATE), f"r{case.number}_STATE{index}")
            script.read(ss.inst_reg(index, ss.LOAD), f"r{case.number}_LOAD{index}")
        script.read(io.CHAN_STATUS, f"r{case.number}_CHAN_STATUS")
        script.read(io.RING_STATUS, f"r{case.number}_RING_STATUS")
        script.read(io.RING_CTRL, f"r{case.number}_RING_CTRL")
        script.add("reset", RESET_CLOCKS)
        script.add("wait_clocks", RESET_GAP)
    script.add("stats")
    script.save(outdir)
    print(f"gen: {len(script.lines)} script lines", flush=True)


if __name__ == "__main__":
    main()
