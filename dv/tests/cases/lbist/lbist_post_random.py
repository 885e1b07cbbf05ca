import random

import cmb_lbist_stim as st

CONFIG = "mixed"
MAX_CYCLES = 1_500_000
POSTS = 16


def build(t):
    rng = random.Random(61)
    t.rom_latency(1, 6)
    for number in range(POSTS):
        lists = {}
        for seg in range(t.nseg):
            count = rng.randint(1, t.cfg.entries)
            lists[seg] = [t.random_entry(seg, rng, max_patterns=4 if t.seg_len(seg) > 20 else 8)
                          for _ in range(count)]
            lists[seg][-1].last = True
        t.rom(lists)
        t.clear_faults()
        faulty = rng.randrange(-1, t.nseg)
        if faulty >= 0:
            kind, chain, cell = t.random_fault(faulty, rng)
            t.fault(faulty, kind, chain, cell)
        t.case_begin(f"POST {number} fault in segment {faulty}")
        t.monitor_clear()
        runs, failed = t.post()
        t.tests(len(runs))
        for test, (seg, index, _, _) in enumerate(runs):
            t.check_test(test, seg, lists[seg][index])
        t.check_ready()
        t.case_end()
    t.agreements()
