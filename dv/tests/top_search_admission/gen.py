#!/usr/bin/env python3
"""Admission test: every refusal reason, commits in mid-traffic and the review's quota cut."""

import dataclasses
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

NSEG = 16
SEG_LOG2 = 16
BLOCKS = 6
TRIGGER = 2
SNR = 20.0
PULSE_BLOCK = 2
IRQ_COMMIT_DONE = 1 << 3
IRQ_COMMIT_REFUSED = 1 << 4
IRQ_DUMP_DONE = 1 << 5
IRQ_CHAN_DONE = 1 << 5
IRQ_CHAN_REFUSED = 1 << 6
FAULT_AXI_RESP = 2
RESP_SLVERR = 2
TREE_MODE = 0xB0
TREE_ENTRIES = 0xB4
COMMIT_PLAN = 11


# The pin, dump and quota-cut part runs in top_search_pins, because pins are not built yet
PINS = False

def base_configs():
    """Instances A to D. C triggers dumps; D's window is the smallest that M = 256 allows."""
    quiet = dict(nsk=256, norm_log2=5, snr_thresh=0xFFFF, dump_thresh=0xFFFF, warmup=2)
    a = ss.Instance(search.SearchConfig(ndm=4, dm0=0, dm_step=256, nt=1, nf=1, **quiet),
                    ss.window_of(0), pin_quota=7)
    b = ss.Instance(search.SearchConfig(ndm=2, dm0=0, dm_step=256, nt=1, nf=4, **quiet),
                    ss.window_of(1), pin_quota=0)
    c = ss.Instance(search.SearchConfig(ndm=12, dm0=0, dm_step=512, nt=1, nf=2, nsk=256,
                                        norm_log2=5, snr_thresh=7 << 8, dump_thresh=10 << 8,
                                        warmup=2, dm_tol=3, time_tol=8, width_tol=2,
                                        block_quota=16),
                    ss.window_of(2), pin_quota=7, token_rate=0xFFFF, token_depth=7,
                    dump_pre=128, dump_post=64)
    d_cfg = search.SearchConfig(ndm=3, dm0=0, dm_step=256, nt=1, nf=1, **quiet)
    d_size = -(-search.window_bytes(ss.M // d_cfg.nf, d_cfg.ndm) // 4096) * 4096
    d = ss.Instance(d_cfg, ss.window_of(3), window_size=d_size)
    return [a, b, c, d]


def pulse(seed):
    return ss.Pulse(frame=PULSE_BLOCK * search.BLOCK + 90 + (seed * 7) % 40, delay=20.0, width=8,
                    snr=SNR)


def stimulus(seed):
    config = ss.channel_config()
    table = ss.delay_table()
    frames = ss.stream_frames(BLOCKS, 1)
    return base_configs(), config, table, [pulse(seed)], frames


def change(inst, **fields):
    """Copy of an instance with configuration or register fields changed."""
    cfg_fields = {key: value for key, value in fields.items()
                  if key in {f.name for f in dataclasses.fields(search.SearchConfig)}}
    inst_fields = {key: value for key, value in fields.items() if key not in cfg_fields}
    return dataclasses.replace(inst, cfg=dataclasses.replace(inst.cfg, **cfg_fields),
                               **inst_fields)


class Admission:
    """Expected commit decisions, from the Admission rules of search_stim."""

    def __init__(self):
        self.active = {}
        self.pinned = {}
        self.ring = None

    def decide(self, index, inst, range_override=None):
        if range_override is not None:
            return range_override
        return ss.admission_reason(index, inst, self.active, ring=self.ring, nseg=NSEG,
                                   pinned=self.pinned)

    def commit(self, script, index, inst, note, range_override=None, write=True):
        code = self.decide(index, inst, range_override)
        script.log(f"{note}: expecting {code}")
        if write:
            ss.write_instance(script, index, inst)
        running = index in self.active or code == ss.COMMIT_OK
        ss.commit(script, index, code, ss.STATE_RUNNING if running else ss.STATE_IDLE)
        if code == ss.COMMIT_OK:
            self.active[index] = inst
        if index in self.active:
            script.expect(ss.inst_reg(index, ss.LOAD), search.load(self.active[index].cfg))
        else:
            script.expect(ss.inst_reg(index, ss.LOAD), 0)
        return code


def refusals(script, admit, insts):
    """Every instance refusal reason, on idle instance D, before the traffic starts."""
    a, b, c, d = insts
    wide = change(d, window_size=d.window_size * 4)

    # Range, including a reserved SK code written directly
    admit.commit(script, 3, change(d, ndm=0), "N_DM 0")
    admit.commit(script, 3, change(d, nt=0), "N_t 0")
    admit.commit(script, 3, change(d, nf=17), "N_f 17")
    script.log("N_sk code 3: expecting 1")
    ss.write_instance(script, 3, d)
    script.write(ss.inst_reg(3, ss.NORM), d.cfg.norm_log2 | (3 << 4))
    ss.commit(script, 3, ss.COMMIT_RANGE, ss.STATE_IDLE)

    # Tree mode with fewer entries than trials, then with a plan for another channel count
    script.log("tree mode with R below N_DM: expecting 1")
    ss.write_instance(script, 3, d)
    script.write(ss.inst_reg(3, TREE_ENTRIES), d.cfg.ndm - 1)
    script.write(ss.inst_reg(3, TREE_MODE), 1 | ((ss.M // d.cfg.nf) << 16))
    ss.commit(script, 3, ss.COMMIT_RANGE, ss.STATE_IDLE)
    script.log(f"tree mode with a plan for {ss.M // d.cfg.nf + 16} channels: expecting {COMMIT_PLAN}")
    script.write(ss.inst_reg(3, TREE_ENTRIES), d.cfg.ndm)
    script.write(ss.inst_reg(3, TREE_MODE), 1 | ((ss.M // d.cfg.nf + 16) << 16))
    ss.commit(script, 3, COMMIT_PLAN, ss.STATE_IDLE)
    script.write(ss.inst_reg(3, TREE_MODE), 0)

    # Delay, step and N_f, each also masking a later reason
    admit.commit(script, 3, change(d, ndm=2, dm0=(4096 << 8) - 1, dm_step=256), "last delay 4,096")
    admit.commit(script, 3, change(d, ndm=2, dm0=(4096 << 8) - 300, dm_step=256),
                 "last delay 4,095, refused for its fetch load")
    admit.commit(script, 3, change(d, ndm=2, dm_step=2049), "step above 8 samples")
    admit.commit(script, 3, change(d, ndm=2, dm_step=2049, nf=3), "step and N_f both wrong")
    admit.commit(script, 3, change(d, nf=3), "N_f 3")
    admit.commit(script, 3, change(d, nf=3, window_size=4096), "N_f and window size both wrong")

    # Window size and placement
    admit.commit(script, 3, change(d, window_size=d.window_size - 4096), "window one page short")
    admit.commit(script, 3, change(wide, window_base=d.window_base + 0x800),
                 "window base unaligned")
    admit.commit(script, 3, change(wide, window_base=(1 << 40) - wide.window_size + 4096),
                 "window one page past the end of the address space")
    admit.commit(script, 3, change(d, window_base=a.window_base + 0x1000),
                 "window inside instance A's")
    admit.commit(script, 3, change(d, window_base=a.window_base - d.window_size + 4096),
                 "window overlapping the first page of A's")
    admit.commit(script, 3, change(d, window_base=ss.RING_BASE + 0x10000),
                 "window inside the running ring")
    admit.commit(script, 3, change(d, window_base=ss.RING_BASE - d.window_size + 4096),
                 "window overlapping the first page of the ring")

    # Pin quota and load, each also masking the load reason
    admit.commit(script, 3, change(d, pin_quota=1), "quota sum 15 of 14")
    admit.commit(script, 3, change(d, pin_quota=1, ndm=6), "quota and load both over")
    admit.commit(script, 3, change(d, ndm=4), "load sum over the limit")
    admit.commit(script, 3, change(wide, ndm=14, dm_step=2048, pin_quota=0),
                 "load of the review's fetch case on top of the others")


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    insts, config, table, pulses, frames = stimulus(seed)
    a, b, c, d = insts
    model, beats = ss.model_frames(seed, config, table, pulses, frames)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    _, _, result, _ = ss.model_search(model, 0, c.cfg, table, integer=True, blocks=PULSE_BLOCK + 1)
    print(f"gen: {len(beats)} beats, instance C model candidates: "
          f"{[ss.describe(item) for item in result.queued]}", flush=True)
    triggers = [item for item in result.queued if item.snr >= c.cfg.dump_thresh]
    if not triggers:
        raise SystemExit("gen: the pulse does not reach the dump threshold of instance C")
    span = search.trigger_span(triggers[0], c.cfg, 0, c.dump_pre, c.dump_post, ss.M, SEG_LOG2)
    print(f"gen: C's trigger asks for frames {span[0]} to {span[1]}, at most {span[2]} segments, "
          f"quota {c.pin_quota}, bucket depth {c.token_depth}", flush=True)

    script = ss.channel_setup(config, table)
    script.add("mem_latency", 100, 100, 8)
    script.add("dump_ready", 0, 0)
    ss.ring_setup(script, NSEG, SEG_LOG2)
    admit = Admission()
    admit.ring = (ss.RING_BASE, ss.RING_BASE + (NSEG << SEG_LOG2))

    # Instances A, B and C accepted, B over the load limit first
    admit.commit(script, 0, a, "instance A")
    admit.commit(script, 1, change(b, ndm=48), "instance B over the load limit")
    admit.commit(script, 1, b, "instance B")
    admit.commit(script, 2, c, "instance C")
    refusals(script, admit, insts)

    # Two commits of one instance back to back, the second refused as busy
    script.log("commit while a commit of D is pending")
    ss.write_instance(script, 3, d)
    script.write(ss.inst_reg(3, ss.INST_IRQ_STATUS), 0x3F)
    script.write(ss.inst_reg(3, ss.CMD), ss.CMD_COMMIT)
    script.write(ss.inst_reg(3, ss.CMD), ss.CMD_COMMIT)
    script.poll(ss.inst_reg(3, ss.STATE), 0, ss.PENDING, ss.DECIDE_CLOCKS)
    script.expect(ss.inst_reg(3, ss.INST_IRQ_STATUS), IRQ_COMMIT_DONE | IRQ_COMMIT_REFUSED,
                  IRQ_COMMIT_DONE | IRQ_COMMIT_REFUSED)
    script.expect(ss.inst_reg(3, ss.STATE), ss.STATE_RUNNING, ss.STATE_MASK)
    script.expect(ss.inst_reg(3, ss.LOAD), search.load(d.cfg))
    script.read(ss.inst_reg(3, ss.STATE), "D_STATE_AFTER_BUSY")
    admit.active[3] = d

    # Traffic
    script.add("adc", "beats.txt")
    script.log("commits in mid-traffic")
    script.poll(ss.inst_reg(0, ss.BLOCK_COUNT), 1, 0xFFFFFFFF, 200000)
    # The first mode change shows in CHAN_ACTIVE once its first frame has started
    script.read(io.CHAN_STATUS, "CHAN_STATUS_AFTER_SETUP")
    script.read(io.CHAN_ACTIVE, "CHAN_ACTIVE_AFTER_SETUP")
    admit.commit(script, 0, change(a, ndm=5), "A's grid widened past the load limit")
    script.read(ss.inst_reg(0, ss.BLOCK_COUNT), "A_BLOCKS_AT_COMMIT")
    admit.commit(script, 0, change(a, ndm=2, dm_step=512), "A's grid narrowed")
    a = admit.active[0]

    # Review finding 6: C pins its span while the dump sink is stalled, then the quota cut
    if PINS:
        script.log("waiting for C's trigger")
        script.poll(ss.inst_reg(2, ss.BLOCK_COUNT), PULSE_BLOCK + 1, 0xFFFFFFFF, 200000)
        script.add("wait_clocks", 3000)
        script.read(ss.inst_reg(2, ss.TRIG_REFUSED_COUNT), "C_TRIG_REFUSED")
        script.read(ss.inst_reg(2, ss.CAND_LEVEL), "C_CAND_LEVEL")
        admit.pinned[2] = 1
        admit.commit(script, 2, change(c, pin_quota=0), "C's quota cut to 0 with its span pinned")
        admit.commit(script, 1, change(b, pin_quota=7), "B's quota raised to 7")
        script.log("releasing the dump sink")
        script.add("dump_ready", 100, 0)
        script.poll(ss.inst_reg(2, ss.INST_IRQ_STATUS), IRQ_DUMP_DONE, IRQ_DUMP_DONE, 30000)
        admit.pinned[2] = 0
        admit.commit(script, 1, change(b, pin_quota=7), "B's quota raised to 7 after the dump")
        script.read(ss.inst_reg(2, ss.DUMP_COUNT), "C_DUMP_COUNT")

    # Mode commits: D's window is too small at M = 512, then two commits back to back
    script.log("mode commit to M = 512 with D's window sized for 256")
    script.write(io.CHAN_MODE, 1)
    script.write(io.CHAN_COMMIT, 1)
    refused = io.STATUS_PENDING | io.STATUS_REFUSED | io.STATUS_REASON_MASK | ss.EPOCH_MASK
    script.poll(io.CHAN_STATUS,
                (1 << ss.EPOCH_SHIFT) | io.STATUS_REFUSED
                | (ss.COMMIT_WINDOW_SIZE << io.STATUS_REASON_SHIFT), refused, ss.DECIDE_CLOCKS)
    script.expect(io.CHAN_ACTIVE, 0, 0x7)
    script.log("two mode commits back to back, the second refused and the first taking effect")
    script.write(io.IRQ_STATUS, IRQ_CHAN_DONE | IRQ_CHAN_REFUSED)
    script.write(io.CHAN_MODE, 0)
    script.write(io.CHAN_COMMIT, 1)
    script.write(io.CHAN_COMMIT, 1)
    script.poll(io.CHAN_STATUS, 2 << ss.EPOCH_SHIFT, ss.EPOCH_MASK | io.STATUS_PENDING,
                io.COMMIT_CLOCKS)
    script.expect(io.IRQ_STATUS, IRQ_CHAN_DONE | IRQ_CHAN_REFUSED, IRQ_CHAN_DONE | IRQ_CHAN_REFUSED)
    script.read(io.CHAN_STATUS, "CHAN_STATUS_AFTER_BUSY")

    # A faulted instance refuses commits until its fault is cleared
    script.log("instance D faulted by an error response in its window")
    script.add("mem_error", f"{d.window_base:x}", f"{d.window_base + d.window_size - 1:x}",
               RESP_SLVERR)
    script.poll(ss.inst_reg(3, ss.STATE), ss.STATE_FAULTED | (FAULT_AXI_RESP << 4),
                ss.STATE_MASK | ss.FAULT_MASK, 20000)
    ss.commit(script, 3, ss.COMMIT_BUSY, ss.STATE_FAULTED)
    script.write(ss.inst_reg(3, ss.CMD), ss.CMD_CLEAR)
    script.expect(ss.inst_reg(3, ss.STATE), ss.STATE_IDLE, ss.STATE_MASK | ss.FAULT_MASK)
    for index in range(3):
        script.expect(ss.inst_reg(index, ss.STATE), ss.STATE_RUNNING, ss.STATE_MASK | ss.FAULT_MASK)

    script.add("wait_adc")
    script.add("wait_clocks", 2000)
    for index in range(4):
        ss.read_counters(script, index)
    script.add("stats")
    script.save(outdir)
    print(f"gen: {len(script.lines)} script lines", flush=True)


if __name__ == "__main__":
    main()
