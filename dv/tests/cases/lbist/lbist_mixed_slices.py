import random

import cmb_lbist_stim as st

CONFIG = "mixed"
MAX_CYCLES = 400_000
ROUNDS = 3


def build(t):
    rng = random.Random(41)
    lists = {}
    for seg in range(t.nseg):
        count = rng.randint(2, t.cfg.entries)
        entries = []
        for index in range(count):
            # chains above 31 and chains that fold onto the same MISR input
            mask = 1 << rng.randrange(32, t.nc) | 1 << rng.randrange(t.nc) if index % 2 else 0
            entries.append(t.entry(seg, patterns=rng.randint(2, 5), div=rng.choice((1, 2, 4, 8)),
                                   gap=rng.randint(1, 7), loc=rng.random() < 0.5,
                                   seed=rng.randrange(1, 1 << 32),
                                   mask=mask | t.x_chain(seg), last=index == count - 1))
        lists[seg] = entries
    t.rom(lists)
    t.rom_latency(1, 4)
    t.boot()
    t.qsc_delay(2, 9)

    # slices rotate over the segments, each through its own list
    t.monitor_clear()
    t.write(st.SLICE_PERIOD, 150)
    next_index = [0] * t.nseg
    number = 0
    for round_number in range(ROUNDS):
        if round_number == ROUNDS - 1:
            seg = 3
            entry = lists[seg][next_index[seg]]
            while True:
                fault = st.lm.random_fault(t.cfg, seg, rng)
                if st.lm.detects(t.cfg, seg, entry, fault):
                    break
            t.fault(seg, fault.kind, fault.chain, fault.cell)
        for seg in range(t.nseg):
            index = next_index[seg]
            entry = lists[seg][index]
            t.wait_tests(number + 1, 20_000)
            outcome, signature = t.expect(seg, entry)
            t.record(seg, outcome, signature, index)
            t.cover_outcome("slice", outcome)
            t.cover_entry(seg, entry, outcome)
            next_index[seg] = st.lm.next_entry(t.cfg, lists[seg], index, outcome)
            rec = t.records[seg]
            value = outcome | next_index[seg] << 8 | rec.fail_cnt << 16
            care = 0x7 | 0xF << 8 | 0xFFFF << 16
            if outcome == st.FAIL:
                value |= index << 4
                care |= 0xF << 4
            t.read(st.SEG_STATUS(seg), value, care)
            t.read(st.SEG_SIG0(seg), signature)
            t.check_test(number, seg, entry)
            t.measure_cost(number, f"mixed_slice_cost_seg{seg}_entry{index}_r{round_number}", seg,
                           entry)
            number += 1
    t.write(st.SLICE_PERIOD, 0)
    t.check_error_rise(number - 1)
    t.read(st.EVENT, st.EV_SLICE_DONE | st.EV_FAIL, st.EV_SLICE_DONE | st.EV_FAIL | st.EV_DEFER)
    t.outputs(err=1, fence=1, ready=1)
    t.read(st.DEFER_CNT, 0)
