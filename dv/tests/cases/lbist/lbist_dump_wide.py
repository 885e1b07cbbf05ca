import random

import cmb_lbist_model as lm
import cmb_lbist_stim as st

CONFIG = "mixed"
MAX_CYCLES = 400_000


def build(t):
    t.boot()
    t.qsc_delay(2)
    rng = random.Random(40)
    t.monitor_clear()

    # 40 chains: chains 39 to 32 in DUMP1, a mask over both words
    number = 0
    for seg in range(t.nseg):
        mask = t.x_chain(seg) | 1 << 35 | 1 << 7
        entry = t.entry(seg, patterns=2, div=rng.choice((1, 2)), gap=rng.randint(1, 3),
                        loc=seg % 2 == 1, dump=True, mask=mask,
                        seed=rng.randrange(1, 1 << 32))
        dump = lm.run_test(t.cfg, seg, entry).dump
        t.sw_start(seg, entry)
        for position, (index, bits) in enumerate(dump):
            t.poll(st.DUMP_INFO, 1 << 31, 1 << 31, 500)
            if position % 5 == 0:
                t.idle(rng.randint(0, 60))
            t.read(st.DUMP_INFO, 1 << 31 | index, 1 << 31 | 0x7FF)
            t.read(st.DUMP0, bits & 0xFFFF_FFFF)
            t.read(st.DUMP1, bits >> 32)
            t.write(st.DUMP_POP, 1)
        t.sw_finish(seg, entry)
        t.read(st.DUMP_INFO, 0, 1 << 31 | 0x7 << 16)
        t.check_test(number, seg, entry, dump=True)
        number += 1
    t.tests(number)
