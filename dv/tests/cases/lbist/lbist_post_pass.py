import random

import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 40_000


def build(t):
    rng = random.Random(11)
    lists = {}
    for seg in range(t.nseg):
        count = t.cfg.entries
        lists[seg] = [t.entry(seg, patterns=rng.randint(2, 6), div=rng.choice((1, 2, 4, 8)),
                              gap=rng.randint(1, 7), loc=index % 2 == 1,
                              seed=rng.randrange(1, 1 << 32), last=index == count - 1)
                      for index in range(count)]
    t.rom(lists)
    t.rom_latency(1, 4)
    t.monitor_clear()
    runs, failed = t.post()
    assert failed == 0
    t.check_ready()
    t.tests(len(runs))
    for number, (seg, index, _, _) in enumerate(runs):
        t.check_test(number, seg, lists[seg][index])
    t.read(st.STATUS, st.ST_LOGIC_READY, st.ST_POST_BUSY | st.ST_LOGIC_READY | st.ST_ERR
           | st.ST_FENCE | st.ST_TEST_BUSY)
    t.read(st.EVENT, st.EV_POST_DONE, st.EV_POST_DONE | st.EV_FAIL)
    t.outputs(err=0, fence=0, ready=1, irq=0)
