import cmb_lbist_stim as st

CONFIG = "mixed"
MAX_CYCLES = 60_000


def build(t):
    t.boot()
    t.qsc_delay(3)
    lists = {}
    for seg in range(t.nseg):
        lists[seg] = [t.entry(seg, patterns=1, gap=2, seed=t.rng.randrange(1, 1 << 32)),
                      t.entry(seg, patterns=2, div=4, last=True,
                              seed=t.rng.randrange(1, 1 << 32))]
    t.rom(lists)
    t.monitor_clear()

    # segment 2 holds a job, so the rotation passes over it
    t.live(0b0100)
    t.write(st.SLICE_PERIOD, 150)
    t.wait_tests(3, 20_000)

    # then segments 0 and 3 are live and the rotation goes on after segment 3
    t.live(0b1001)
    t.wait_tests(6, 20_000)
    t.write(st.SLICE_PERIOD, 0)
    t.idle(400)
    order = [(0, 0), (1, 0), (3, 0), (1, 1), (2, 0), (1, 0)]
    t.tests(len(order))
    for number, (seg, index) in enumerate(order):
        t.check_test(number, seg, lists[seg][index])
        t.record(seg, st.PASS, lists[seg][index].signature, index)
    for seg in range(t.nseg):
        t.check_record(seg)
    next_entries = {0: 1, 1: 1, 2: 1, 3: 1}
    for seg, index in next_entries.items():
        t.read(st.SEG_STATUS(seg), index << 8, 0xF00)
    t.read(st.DEFER_CNT, 0)
    t.read(st.EVENT, st.EV_SLICE_DONE, 0xFF)
