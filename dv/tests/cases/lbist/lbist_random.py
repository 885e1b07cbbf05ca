import random

import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 600_000
CASES = 120


def build(t):
    outcomes = {st.PASS: 0, st.FAIL: 0}
    rng = random.Random(31)
    t.boot()
    t.qsc_delay(1, 6)
    t.rom_latency(1, 5)
    for number in range(CASES):
        seg = rng.randrange(t.nseg)
        entry = t.random_entry(seg, rng, max_patterns=12)
        faulty = rng.random() < 0.5
        label = (f"{number} seg {seg} seed {entry.seed:08x} P {entry.patterns} D {entry.div} "
                 f"G {entry.gap} loc {int(entry.loc)} mask {entry.mask:x}")
        if faulty:
            kind, chain, cell = t.random_fault(seg, rng)
            t.fault(seg, kind, chain, cell)
            label += f" fault {kind} {chain} {cell}"
        t.case_begin(label)
        t.monitor_clear()
        outcome, _ = t.sw_run(seg, entry)
        t.check_test(0, seg, entry)
        outcomes[outcome] += 1
        t.case_end()
        if faulty:
            t.clear_faults(seg)
    t.note(f"{outcomes[st.PASS]} PASS and {outcomes[st.FAIL]} FAIL expected")
    t.agreements()
