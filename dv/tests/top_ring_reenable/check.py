#!/usr/bin/env python3
"""Top-level ring test: the stop, the clear and slot 0 of an enable written while stopping."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
import gen  # noqa: E402

ring_check = io.load_script("top_ring", "check")

RUNNING = 1 << 0
REFUSED = 1 << 1
FAULT = 1 << 2

# Clocks allowed between the end of the clear and slot 0's first burst on top of one frame
# period and one burst of data, for the writer's own latency, which the interface leaves open
START_SLACK = 128


class Burst:
    def __init__(self, clock, addr, length):
        self.clock = clock
        self.addr = addr
        self.length = length
        self.response = None


def read_traffic(outdir):
    """Ring write bursts in address order of grant, each with the clock of its response."""
    bursts = []
    responses = []
    with open(os.path.join(outdir, "traffic.txt"), encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 6 or int(fields[3]) != gen.RING_ID:
                continue
            clock, kind, addr, length = int(fields[0]), fields[1], int(fields[4], 16), int(fields[5])
            if kind == "aw":
                bursts.append(Burst(clock, addr, length))
            elif kind == "b":
                responses.append((clock, addr))
    # Responses of one ID return in order, so the k-th response answers the k-th burst
    for burst, (clock, addr) in zip(bursts, responses):
        if addr == burst.addr:
            burst.response = clock
    return bursts


def read_reg_log(outdir):
    """Register reads as (start clock, end clock, address, value)."""
    reads = []
    with open(os.path.join(outdir, "reg_log.txt"), encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 4:
                reads.append((int(fields[0]), int(fields[1]), int(fields[2], 16),
                              int(fields[3], 16)))
    return reads


def segment_of(status):
    return (status >> 16) & 0x3FF


def check_registers(verdict, regs, nseg):
    verdict.section("stop_enable_registers")
    verdict.info("checking registers at the stop and the enable")
    status = regs.get("RING_STATUS_RUNNING", 0)
    verdict.check(status & RUNNING and segment_of(status) == 1 and regs.get("RING_SLOT_RUNNING") == 1,
                  f"before the stop RING_STATUS {status:#x}, RING_SLOT {regs.get('RING_SLOT_RUNNING')},"
                  f" running in slot 1, segment 1")
    status = regs.get("RING_STATUS_STOPPING", 0)
    verdict.check(status & RUNNING, f"RING_STATUS {status:#x} after the write of 0, still running")
    verdict.check(regs.get("RING_CTRL_ENABLED") == 1,
                  f"RING_CTRL {regs.get('RING_CTRL_ENABLED')} after the write of 1")
    status = regs.get("RING_STATUS_ENABLED", 0)
    verdict.check(status & (RUNNING | REFUSED | FAULT) == RUNNING,
                  f"RING_STATUS {status:#x} after the write of 1, running and not refused")

    verdict.section("writes_after_stop_ignored")
    verdict.info("checking configuration writes after the stop completes")
    base_lo = gen.RING_BASE & 0xFFFFFFFF
    seg = gen.SEG_LOG2 | (nseg << 16)
    verdict.check(regs.get("RING_BASE_LO_AFTER") == base_lo,
                  f"RING_BASE_LO {regs.get('RING_BASE_LO_AFTER', 0):#x}, write ignored ({base_lo:#x})")
    verdict.check(regs.get("RING_SEG_AFTER") == seg,
                  f"RING_SEG {regs.get('RING_SEG_AFTER', 0):#x}, write ignored ({seg:#x})")


def split_bursts(verdict, bursts, stop_clock, M, nseg):
    """Old ring bursts and new ring bursts, or None where the new ring has no start."""
    seg_bytes = 1 << gen.SEG_LOG2
    before = [burst for burst in bursts if burst.clock < stop_clock]
    after = [burst for burst in bursts if burst.clock >= stop_clock]
    verdict.section("ring_bursts")
    verdict.info(f"{len(before)} ring bursts before the stop, {len(after)} after it")
    verdict.check(all(burst.length == 15 for burst in bursts), "every ring burst has 16 beats")
    verdict.check(all(burst.response is not None for burst in bursts),
                  f"{sum(burst.response is None for burst in bursts)} ring bursts unanswered")

    verdict.section("slot0_at_segment0")
    verdict.info("checking slot 0 in segment 0 at offset 0")
    starts = [index for index, burst in enumerate(after) if burst.addr == gen.RING_BASE]
    verdict.check(bool(starts), "a burst at segment 0, offset 0 after the stop")
    if not before:
        return None, None
    if not starts and after:
        verdict.info(f"bursts after the stop from {after[0].addr:#x} at clock {after[0].clock} "
                     f"to {after[-1].addr:#x} at clock {after[-1].clock}, all taken as the old ring's")
    old = after[:starts[0]] if starts else after
    new = after[starts[0]:] if starts else []

    verdict.section("frame_in_progress")
    verdict.info("checking frame in progress at the stop")
    segment_1 = gen.RING_BASE + seg_bytes
    expected = before[-1].addr + gen.BURST_BYTES
    steps = [burst.addr for burst in old] == [expected + k * gen.BURST_BYTES for k in range(len(old))]
    verdict.check(steps, "old ring bursts after the stop continue the slot at "
                         f"{[hex(burst.addr) for burst in old[:8]]}, expected from {expected:#x}")
    verdict.check(all(segment_1 <= burst.addr < segment_1 + seg_bytes for burst in old),
                  "old ring bursts after the stop stay in segment 1")
    last_end = (old[-1] if old else before[-1]).addr + gen.BURST_BYTES - segment_1
    verdict.check(last_end % gen.frame_bytes(M) == 0,
                  f"old ring ends at offset {last_end:#x} of segment 1, a frame boundary")
    # The frame in progress and at most one burst that was whole but not yet granted
    limit = gen.frame_bytes(M) + 2 * gen.BURST_BYTES
    verdict.check(len(old) * gen.BURST_BYTES <= limit,
                  f"{len(old) * gen.BURST_BYTES} bytes of the old ring after the stop, at most {limit}")
    return before + old, new or None


def check_restart(verdict, old, new, M, nseg):
    """Clock of the stop's completion and of slot 0's first burst."""
    verdict.section("clear_after_stop")
    verdict.info("checking clear after the stop completes")
    done = max(burst.response or 0 for burst in old)
    first = new[0].clock
    verdict.info(f"last old ring response at clock {done}, slot 0's first burst at {first}, "
                 f"{first - done} clocks later")
    verdict.check(all(burst.response is not None and burst.response < first for burst in old),
                  "every old ring write answered before the new ring's first write")
    verdict.check(first - done >= gen.CLEAR_CLOCKS,
                  f"{first - done} clocks from the stop's completion to slot 0's first burst, "
                  f"at least the clear's {gen.CLEAR_CLOCKS}")
    latest = gen.CLEAR_CLOCKS + M // 4 + gen.BURST_BYTES // 16 + START_SLACK
    verdict.check(first - done <= latest,
                  f"slot 0 starts at the first frame after the clear ({first - done} clocks, at most "
                  f"{latest})")

    verdict.section("new_ring_order")
    verdict.info("checking new ring bursts in order")
    ring_bytes = nseg << gen.SEG_LOG2
    addrs = [burst.addr for burst in new]
    wanted = [gen.RING_BASE + (k * gen.BURST_BYTES) % ring_bytes for k in range(len(new))]
    verdict.check(addrs == wanted, f"{len(new)} new ring bursts from segment 0, offset 0 in order")
    return done, first


def check_running(verdict, reads):
    verdict.section("running_through_wait")
    verdict.info("checking RING_STATUS through the wait")
    status = [(start, value) for start, _, addr, value in reads if addr == io.RING_STATUS]
    verdict.info(f"{len(reads)} reads of RING_STATUS and RING_SLOT from clock "
                 f"{reads[0][0] if reads else 0} to {reads[-1][1] if reads else 0}")
    bad = [(start, hex(value)) for start, value in status
           if value & (RUNNING | REFUSED | FAULT) != RUNNING]
    verdict.check(status and not bad, f"RING_STATUS running, not refused and no fault in every read "
                                      f"({len(bad)} not, first {bad[:1]})")


def check_reg_log(verdict, reads, done, first, new):
    verdict.section("slot_registers")
    verdict.info("checking RING_STATUS and RING_SLOT around the clear")
    status = [(start, end, value) for start, end, addr, value in reads if addr == io.RING_STATUS]
    slots = [(start, end, value) for start, end, addr, value in reads if addr == io.RING_SLOT]

    # Until slot 0 starts, both registers keep the old ring's slot 1 in segment 1
    clear_end = done + gen.CLEAR_CLOCKS
    old_status = [value for _, end, value in status if end < clear_end]
    old_slots = [value for _, end, value in slots if end < clear_end]
    verdict.check(old_status and all(segment_of(value) == 1 for value in old_status),
                  f"segment 1 in the {len(old_status)} reads before the clear ends "
                  f"({sorted(set(segment_of(value) for value in old_status))})")
    verdict.check(old_slots and all(value == 1 for value in old_slots),
                  f"RING_SLOT 1 in the {len(old_slots)} reads before the clear ends "
                  f"({sorted(set(old_slots))})")

    # From slot 0's first burst until the new ring moves to segment 1, slot 0 in segment 0
    segment_1 = gen.RING_BASE + (1 << gen.SEG_LOG2)
    moves = [burst.clock for burst in new if burst.addr == segment_1]
    end_clock = moves[0] if moves else float("inf")
    new_status = [value for start, end, value in status if start > first and end < end_clock]
    new_slots = [value for start, end, value in slots if start > first and end < end_clock]
    verdict.check(new_status and all(segment_of(value) == 0 for value in new_status),
                  f"segment 0 in the {len(new_status)} reads in slot 0 "
                  f"({sorted(set(segment_of(value) for value in new_status))})")
    verdict.check(new_slots and all(value == 0 for value in new_slots),
                  f"RING_SLOT 0 in the {len(new_slots)} reads in slot 0 ({sorted(set(new_slots))})")


def check_contents(verdict, outdir, regs, new, M, nseg, config, beats):
    verdict.section("new_ring_contents")
    verdict.info("checking new ring contents")
    frames = io.model_stream(beats, config).frames
    new_bytes = len(new) * gen.BURST_BYTES
    verdict.check(new_bytes % gen.frame_bytes(M) == 0,
                  f"{new_bytes} bytes of the new ring, whole frames")
    first_frame = len(frames) - new_bytes // gen.frame_bytes(M)
    verdict.info(f"model: {len(frames)} frames, the new ring holds frames {first_frame} on")
    image, other = ring_check.ring_images(frames[first_frame:], gen.RING_BASE, gen.SEG_LOG2, nseg)
    memory = ring_check.read_dump(os.path.join(outdir, "ring.txt"))
    mismatches = ring_check.compare(verdict, image, other, memory)
    verdict.check(mismatches == 0, f"{mismatches} new ring beats differ from the model")

    verdict.section("final_registers")
    verdict.info("checking registers at the end")
    verdict.check(regs.get("RING_DROP_COUNT") == 0, f"RING_DROP_COUNT {regs.get('RING_DROP_COUNT')}")
    verdict.check(regs.get("RING_CTRL") == 1, f"RING_CTRL {regs.get('RING_CTRL')}")
    status = regs.get("RING_STATUS", 0)
    verdict.check(status & (RUNNING | REFUSED | FAULT) == RUNNING, f"RING_STATUS {status:#x} running")
    verdict.check(segment_of(status) == image.current_segment,
                  f"current segment {segment_of(status)}, model {image.current_segment}")
    verdict.check(regs.get("RING_SLOT") == image.current_slot,
                  f"RING_SLOT {regs.get('RING_SLOT')}, model {image.current_slot}")


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    settings = gen.case(seed)
    M, nseg = settings["M"], settings["nseg"]
    verdict = io.Verdict("top_ring_reenable")
    verdict.info(f"M = {M}, NSEG = {nseg}, responses held {settings['hold']} clocks")
    config, beats = gen.stimulus(seed)
    regs = io.read_regs(outdir)
    check_registers(verdict, regs, nseg)

    stop_clock = regs.get("stop_clock", 0)
    verdict.info(f"stop at clock {stop_clock}, enable at {regs.get('enable_clock', 0)}, "
                 f"no ring write outstanding at {regs.get('idle_clock', 0)}")
    old, new = split_bursts(verdict, read_traffic(outdir), stop_clock, M, nseg)
    reads = read_reg_log(outdir)
    check_running(verdict, reads)
    if new:
        done, first = check_restart(verdict, old, new, M, nseg)
        check_reg_log(verdict, reads, done, first, new)
        check_contents(verdict, outdir, regs, new, M, nseg, config, beats)
    verdict.finish()


if __name__ == "__main__":
    main()
