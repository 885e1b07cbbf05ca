import random

import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 60_000


def build(t):
    rng = random.Random(21)
    lists = {}
    for seg in range(t.nseg):
        lists[seg] = [t.entry(seg, patterns=4, div=1, gap=2, loc=index == 1,
                              seed=rng.randrange(1, 1 << 32), last=index == 1)
                      for index in range(2)]
    t.rom(lists)

    # a fault on each segment in turn fails that segment only
    for faulty in range(t.nseg):
        t.clear_faults()
        entry = lists[faulty][0]
        while True:
            kind, chain, cell = t.random_fault(faulty, rng)
            t.faults[faulty] = []
            fault = st.lm.Fault(kind, chain, cell)
            if st.lm.detects(t.cfg, faulty, entry, fault):
                break
        t.fault(faulty, kind, chain, cell)
        t.note(f"fault {kind} chain {chain} cell {cell} of segment {faulty}")
        t.monitor_clear()
        runs, failed = t.post()
        assert failed == 1 << faulty, (failed, faulty)
        t.check_ready()
        t.tests(len(runs))
        first_fail = [run[2] for run in runs].index(st.FAIL)
        t.check_error_rise(first_fail)
        t.read(st.POST_RESULT, 1 << faulty | ((1 << t.nseg) - 1) << 8 | 1 << 16)
        t.read(st.STATUS, st.ST_LOGIC_READY | st.ST_ERR | st.ST_FENCE,
               st.ST_POST_BUSY | st.ST_LOGIC_READY | st.ST_ERR | st.ST_FENCE)
        t.read(st.EVENT, st.EV_POST_DONE | st.EV_FAIL, st.EV_POST_DONE | st.EV_FAIL)
        t.read(st.ERR, 3)
        t.outputs(err=1, fence=1, ready=1)

        # both outputs clear through ERR and stay low
        t.write(st.ERR, 3)
        t.outputs(err=0, fence=0, ready=1)
        t.idle(20)
        t.outputs(err=0, fence=0)
