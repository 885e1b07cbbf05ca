import random

import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 40_000
RANDOM_INIT = True
SEED = 7


def build(t):
    rng = random.Random(51)
    lists = {seg: [t.entry(seg, patterns=3, div=rng.choice((1, 2)), gap=rng.randint(1, 7),
                           loc=seg == 1, seed=rng.randrange(1, 1 << 32), last=True)]
             for seg in range(t.nseg)}
    t.rom(lists)
    t.monitor_clear()
    t.post()
    t.check_ready()
    t.read(st.DEFER_CNT, 0)
    t.read(st.RUN_STATUS, 0)
    t.read(st.EVENT, st.EV_POST_DONE)
    t.boot()
    t.check_ready(after_test=False)
    t.read(st.POST_RESULT, 0)
    t.read(st.EVENT, 0)
    t.sw_run(0, t.entry(0, patterns=2, seed=0x77))
