#!/usr/bin/env python3
"""Fault isolation test: error responses on one instance's traffic in mid-stream."""

import os
import sys
from dataclasses import dataclass

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import iso_stim as iso  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

FRAMES = 2800
FAULT_FRAME = 900
SNR = 16.0
FAULT_CLOCKS = 60000
FINISH_CLOCKS = 40000
PRE_READS = 24
IN_FLIGHT_CLOCKS = 400
STOPPED_CLOCKS = 10000


@dataclass
class Fault:
    """One injected fault: the instance, the traffic it hits and the response."""

    index: int
    traffic: str
    resp: int


# Faults of each seed, the last seed faulting two instances at once with different traffic
PLAN = {
    1: [Fault(0, "filterbank write", iso.RESP_SLVERR)],
    2: [Fault(1, "record read", iso.RESP_DECERR)],
    3: [Fault(2, "record write", iso.RESP_SLVERR)],
    4: [Fault(3, "window fetch", iso.RESP_DECERR)],
    5: [Fault(0, "window fetch", iso.RESP_SLVERR), Fault(3, "filterbank write", iso.RESP_DECERR)],
}


def instances():
    """Four instances whose loads sum to about 85% of the limit."""
    common = dict(nsk=256, norm_log2=5, dump_thresh=0xFFFF, box_shift=0, time_tol=8, warmup=1)
    configs = [
        search.SearchConfig(ndm=8, dm0=0, dm_step=768, nt=1, nf=2, snr_thresh=7 << 8,
                            dm_tol=3, width_tol=2, block_quota=16, **common),
        search.SearchConfig(ndm=8, dm0=256, dm_step=512, nt=2, nf=1, snr_thresh=(13 << 8) // 2,
                            dm_tol=2, width_tol=1, block_quota=8, **common),
        search.SearchConfig(ndm=12, dm0=1024, dm_step=512, nt=1, nf=4, snr_thresh=(15 << 8) // 2,
                            dm_tol=4, width_tol=2, block_quota=12, **common),
        search.SearchConfig(ndm=20, dm0=0, dm_step=256, nt=2, nf=8, snr_thresh=6 << 8,
                            dm_tol=3, width_tol=3, block_quota=16, **common),
    ]
    return [ss.Instance(cfg, ss.window_of(index)) for index, cfg in enumerate(configs)]


def pulses(seed):
    shift = 2 * ((seed * 11) % 16)
    return [ss.Pulse(frame=frame + shift, delay=delay, width=8, snr=SNR)
            for frame, delay in ((420, 12.0), (760, 22.0), (1600, 16.0), (1850, 12.0),
                                 (2200, 20.0))]


def stimulus(seed):
    return instances(), ss.channel_config(), ss.delay_table(), pulses(seed), FRAMES


def rule_of(fault, inst):
    """Harness error rule (direction, ID, first byte, last byte) of a fault."""
    ring_low, ring_high = iso.ring_region(inst.window_base, inst.cfg)
    record_low, record_high = iso.record_region(inst.window_base, inst.cfg)
    if fault.traffic == "filterbank write":
        return iso.RULE_WRITE, 1 + fault.index, ring_low, ring_high
    if fault.traffic == "record read":
        return iso.RULE_READ, iso.ID_RECORD_READ, record_low, record_high
    if fault.traffic == "record write":
        return iso.RULE_WRITE, iso.ID_RECORD_WRITE, record_low, record_high
    return iso.RULE_READ, iso.ID_FETCH, ring_low, ring_high


def quiet_rules(index, inst):
    """Rules that count every burst of an instance, one per client."""
    base = inst.window_base
    last = base + inst.window_size - 1
    return [(iso.RULE_WRITE, 1 + index, base, last),
            (iso.RULE_WRITE, iso.ID_RECORD_WRITE, base, last),
            (iso.RULE_READ, iso.ID_FETCH, base, last),
            (iso.RULE_READ, iso.ID_RECORD_READ, base, last)]


def control(seed):
    """First instance that the seed does not fault."""
    faulted = {fault.index for fault in PLAN[seed]}
    return min(index for index in range(4) if index not in faulted)


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    insts, config, table, chosen, frames = stimulus(seed)
    model, beats = ss.model_frames(seed, config, table, chosen, frames)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    faults = PLAN[seed]
    faulted = {fault.index for fault in faults}
    print(f"gen: {len(beats)} beats, {len(model)} frames, faults "
          f"{[(fault.index, fault.traffic) for fault in faults]}", flush=True)

    script = io.Script()
    script.add("mem_latency", 100, 100, 8)
    iso.configure(script, insts, config, table, irq_enable=iso.IRQ_FAULT)
    script.add("adc", "beats.txt")

    # Inject in mid-stream, letting a few matching bursts through first
    script.add("wait_beats", iso.beat_of_frame_end(FAULT_FRAME))
    script.add("mark", "inject")
    for fault in faults:
        direction, ident, low, high = rule_of(fault, insts[fault.index])
        script.log(f"error {fault.resp} on {fault.traffic} of instance {fault.index}, "
                   f"{low:#x} to {high:#x}")
        script.add("mem_rule", direction, ident, f"{low:x}", f"{high:x}", f"{fault.resp:x}",
                   1 + seed % 3, 1)

    # Faulted instances stop with their cause and their own interrupt
    fault_mask = 0
    for fault in faults:
        fault_mask |= 1 << fault.index
        script.poll(ss.inst_reg(fault.index, ss.STATE), ss.STATE_FAULTED, ss.STATE_MASK,
                    FAULT_CLOCKS)
        script.add("mark", f"fault{fault.index}")
    for fault in faults:
        script.expect(ss.inst_reg(fault.index, ss.STATE),
                      ss.STATE_FAULTED | (iso.FAULT_AXI_RESP << iso.FAULT_SHIFT), 0x73)
        script.expect(ss.inst_reg(fault.index, ss.INST_IRQ_STATUS), iso.IRQ_FAULT, iso.IRQ_FAULT)
        script.read(ss.inst_reg(fault.index, ss.BLOCK_COUNT), f"fault{fault.index}_BLOCK_COUNT")
    for index in range(len(insts)):
        if index not in faulted:
            script.expect(ss.inst_reg(index, ss.STATE), ss.STATE_RUNNING, 0x73)
            script.expect(ss.inst_reg(index, ss.INST_IRQ_STATUS), 0, iso.IRQ_FAULT)
    script.add("expect_irq_inst", "f", f"{fault_mask:x}")
    script.add("mem_error_clear")

    # Once its issued transactions have completed, a faulted instance makes no burst at all
    script.add("wait_clocks", IN_FLIGHT_CLOCKS)
    for fault in faults:
        for direction, ident, low, high in quiet_rules(fault.index, insts[fault.index]):
            script.add("mem_rule", direction, ident, f"{low:x}", f"{high:x}", 0, 0, 0)

    # The same count on a running instance shows that the wait is long enough to see bursts
    direction, ident, low, high = quiet_rules(control(seed), insts[control(seed)])[0]
    script.add("mem_rule", direction, ident, f"{low:x}", f"{high:x}", 0, 0, 0)
    script.add("wait_clocks", STOPPED_CLOCKS)
    script.add("mem_error_clear")

    # Software restart: take the queue, clear the fault and commit again
    for fault in faults:
        index = fault.index
        iso.read_tagged(script, index, f"pre{index}", PRE_READS)
        script.write(ss.inst_reg(index, ss.CMD), ss.CMD_CLEAR)
        script.expect(ss.inst_reg(index, ss.STATE), ss.STATE_IDLE, 0x73)
        script.write(ss.inst_reg(index, ss.INST_IRQ_STATUS), iso.IRQ_FAULT)
        ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)
        script.add("mark", f"restart{index}")
    script.add("expect_irq_inst", "f", "0")

    script.add("wait_adc")
    script.add("wait_clocks", FINISH_CLOCKS)
    for index in range(len(insts)):
        ss.read_counters(script, index)
        ss.read_candidates(script, index, 24)
    iso.read_globals(script)
    iso.dump_ring(script)
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
