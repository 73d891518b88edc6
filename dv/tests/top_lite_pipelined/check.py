#!/usr/bin/env python3
"""Control port at full rate: handshakes, response timing and read values from the port trace."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
import gen  # noqa: E402

FIELDS = ("clock", "awvalid", "awready", "awaddr", "wvalid", "wready", "wdata", "bvalid",
          "bready", "bresp", "arvalid", "arready", "araddr", "rvalid", "rready", "rdata",
          "rresp", "full")
DECIMAL = ("clock", "full")
LIMIT = 12


def read_trace(path):
    rows = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if len(words) != len(FIELDS):
                raise ValueError(f"{path}:{number}: expected {len(FIELDS)} fields")
            rows.append({name: int(word, 10 if name in DECIMAL else 16)
                         for name, word in zip(FIELDS, words)})
    return rows


def first_presented(rows, valid, ready):
    """Clocks in which each response is first presented, in order."""
    clocks = []
    taken = True
    for index, row in enumerate(rows):
        if row[valid] and taken:
            clocks.append(index)
        taken = bool(row[valid] and row[ready]) or not row[valid]
    return clocks


class Failures:
    """Failures of one kind, the first few printed and the rest counted."""

    def __init__(self, verdict, label):
        self.verdict = verdict
        self.label = label
        self.count = 0

    def add(self, text):
        self.count += 1
        if self.count <= LIMIT:
            self.verdict.check(False, text)

    def close(self, passed_text):
        if self.count > LIMIT:
            self.verdict.check(False, f"{self.label}: {self.count - LIMIT} more failures")
        elif self.count == 0:
            self.verdict.check(True, passed_text)


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_lite_pipelined")
    sched = gen.schedule(seed)
    rw, fixed = gen.register_map()
    rows = read_trace(os.path.join(outdir, "lite_trace.txt"))
    verdict.info(f"{len(rows)} clocks traced, {len(sched.writes)} writes and {len(sched.reads)} "
                 f"reads scheduled")

    # Handshakes, in order
    aw = [i for i, row in enumerate(rows) if row["awvalid"] and row["awready"]]
    w = [i for i, row in enumerate(rows) if row["wvalid"] and row["wready"]]
    ar = [i for i, row in enumerate(rows) if row["arvalid"] and row["arready"]]
    b_first = first_presented(rows, "bvalid", "bready")
    r_first = first_presented(rows, "rvalid", "rready")
    verdict.check([rows[i]["awaddr"] for i in aw] == [addr for addr, _ in sched.writes]
                  and [rows[i]["wdata"] for i in w] == [data for _, data in sched.writes],
                  f"{len(aw)} write addresses and {len(w)} data words taken in schedule order")
    verdict.check([rows[i]["araddr"] for i in ar] == sched.reads,
                  f"{len(ar)} read addresses taken in schedule order")
    verdict.check(len(b_first) == len(sched.writes),
                  f"{len(b_first)} write responses for {len(sched.writes)} writes")
    verdict.check(len(r_first) == len(sched.reads),
                  f"{len(r_first)} read responses for {len(sched.reads)} reads")
    okay = all(row["bresp"] == 0 for row in rows if row["bvalid"]) and \
        all(row["rresp"] == 0 for row in rows if row["rvalid"])
    verdict.check(okay, "every response OKAY")
    writes = min(len(aw), len(w), len(b_first))
    reads = min(len(ar), len(r_first))

    # A write is applied in the clock before its response shows, at the earliest in the clock
    # after both halves were taken, in order, and only while the response channel is free
    failures = Failures(verdict, "write timing")
    applied = [clock - 1 for clock in b_first[:writes]]
    for k in range(writes):
        taken = max(aw[k], w[k])
        row = rows[applied[k]]
        if applied[k] < taken + 1:
            failures.add(f"write {k} taken in clock {taken} answered in clock {b_first[k]}, "
                         f"before clock {taken + 2}")
        if k and applied[k] <= applied[k - 1]:
            failures.add(f"write {k} applied in clock {applied[k]}, not after write {k - 1}")
        if row["bvalid"] and not row["bready"]:
            failures.add(f"write {k} applied in clock {applied[k]} while a response waits")
    failures.close(f"{writes} writes answered no earlier than two clocks after both halves, "
                   "in order, one a clock, each applied while the response channel was free")

    # Two address and two data slots, and a full pair of slots drops the ready
    failures = Failures(verdict, "write slots")
    for name, taken in (("address", aw), ("data", w)):
        for index in range(len(rows)):
            held = sum(1 for clock in taken[:writes] if clock <= index) - \
                sum(1 for clock in applied if clock <= index)
            ready = "awready" if name == "address" else "wready"
            if held > 2:
                failures.add(f"{held} write {name}es held after clock {index}")
            if held == 2 and index + 1 < len(rows) and rows[index + 1][ready]:
                failures.add(f"{ready} high in clock {index + 1} with both {name} slots full")
    failures.close("at most two write addresses and two data words held, and the ready low "
                   "in the clock after both slots fill")

    # A read is answered in the clock of its handshake when the response channel is free,
    # otherwise from the one-entry slot, in order, and only while the channel is free
    failures = Failures(verdict, "read timing")
    answered = [clock - 1 for clock in r_first[:reads]]
    for r in range(reads):
        row = rows[ar[r]]
        free = not row["rvalid"] or row["rready"]
        if free and answered[r] != ar[r]:
            failures.add(f"read {r} taken in clock {ar[r]} with the response channel free, "
                         f"answered in clock {answered[r]}")
        if answered[r] < ar[r]:
            failures.add(f"read {r} answered in clock {answered[r]} before its handshake")
        if r and answered[r] <= answered[r - 1]:
            failures.add(f"read {r} answered in clock {answered[r]}, not after read {r - 1}")
        answer_row = rows[answered[r]]
        if answer_row["rvalid"] and not answer_row["rready"]:
            failures.add(f"read {r} answered in clock {answered[r]} while a response waits")
    for index in range(len(rows)):
        held = sum(1 for clock in ar[:reads] if clock <= index) - \
            sum(1 for clock in answered if clock <= index)
        if held > 1:
            failures.add(f"{held} reads wait after clock {index}")
        if held == 1 and index + 1 < len(rows) and rows[index + 1]["arready"]:
            failures.add(f"arready high in clock {index + 1} with the read slot full")
    slotted = sum(1 for r in range(reads) if answered[r] != ar[r])
    failures.close(f"{reads} reads answered in order, in their handshake clock when the channel "
                   f"was free, {slotted} of them from the slot")
    verdict.check(slotted > 0, f"{slotted} reads waited in the slot behind a held response")

    # Full rate: with both response readies high, every request is taken in its first clock
    failures = Failures(verdict, "full rate")
    full_clocks = 0
    for index, row in enumerate(rows):
        if not row["full"]:
            continue
        full_clocks += 1
        if not (row["bready"] and row["rready"]):
            failures.add(f"clock {index} of a full-rate phase without both readies")
        for valid, ready in (("awvalid", "awready"), ("wvalid", "wready"),
                             ("arvalid", "arready")):
            if row[valid] and not row[ready]:
                failures.add(f"{ready} low in clock {index} of a full-rate phase")
        if index and rows[index - 1]["full"] == 0:
            older_w = sum(1 for clock in b_first if clock < index)
            older_r = sum(1 for clock in r_first if clock < index)
            done_w = sum(1 for clock in aw if clock < index)
            done_r = sum(1 for clock in ar if clock < index)
            if older_w != done_w or older_r != done_r or row["bvalid"] or row["rvalid"]:
                failures.add(f"full-rate phase at clock {index} starts with requests in flight, "
                             "so the drain before it is too short")
    failures.close(f"{full_clocks} full-rate clocks took one read and one write a clock with no "
                   "ready low")
    verdict.check(full_clocks > 0, f"{full_clocks} full-rate clocks traced")

    # Read values: the register as of the answering clock, which holds every write applied
    # in an earlier clock, masked to its fields. A read sorts ahead of a write applied in its
    # own clock, because it returns the value before that write.
    failures = Failures(verdict, "read values")
    events = sorted([(applied[k], 1, k) for k in range(writes)] +
                    [(answered[r], 0, r) for r in range(reads)])
    value = {addr: 0 for addr in rw}
    checked = 0
    for _, kind, number in events:
        if kind == 1:
            addr = rows[aw[number]]["awaddr"]
            if addr in rw:
                value[addr] = rows[w[number]]["wdata"] & rw[addr]
            continue
        addr = rows[ar[number]]["araddr"]
        expected = value[addr] if addr in rw else fixed.get(addr)
        got = rows[r_first[number]]["rdata"]
        checked += 1
        if expected is None:
            failures.add(f"read {number} of {addr:#06x} has no expected value")
        elif got != expected:
            failures.add(f"read {number} of {addr:#06x} answered in clock {answered[number]}: "
                         f"{got:#010x}, expected {expected:#010x}")
    failures.close(f"{checked} read values match the register map and the writes applied "
                   "before them")
    verdict.finish()


if __name__ == "__main__":
    main()
