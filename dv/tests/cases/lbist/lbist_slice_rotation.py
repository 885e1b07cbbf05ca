import cmb_lbist_stim as st

CONFIG = "mixed"
MAX_CYCLES = 60_000


def build(t):
    t.boot()
    t.qsc_delay(2)
    lists = {}
    for seg in range(t.nseg):
        first = t.entry(seg, patterns=2, div=1, gap=1, seed=t.rng.randrange(1, 1 << 32))
        second = t.entry(seg, patterns=1, div=2, gap=3, loc=True, last=True,
                         seed=t.rng.randrange(1, 1 << 32))
        lists[seg] = [first, second]
    t.rom(lists)

    # segment 2 is left out of the rotation
    t.write(st.SEG_EN, 0b1011)
    t.read(st.SEG_EN, 0b1011)
    t.monitor_clear()
    t.write(st.SLICE_PERIOD, 120)
    order = [(0, 0), (1, 0), (3, 0), (0, 1), (1, 1), (3, 1)]

    # halfway the next entries have moved on, and back to 0 after LAST
    t.wait_tests(4, 20_000)
    t.read(st.SEG_STATUS(0), st.PASS, 0xF07)
    t.read(st.SEG_STATUS(1), st.PASS | 1 << 8, 0xF07)
    t.read(st.SEG_STATUS(3), st.PASS | 1 << 8, 0xF07)

    t.wait_tests(len(order), 20_000)
    t.write(st.SLICE_PERIOD, 0)
    t.idle(400)
    t.tests(len(order))
    for number, (seg, index) in enumerate(order):
        t.check_test(number, seg, lists[seg][index])
        t.record(seg, st.PASS, lists[seg][index].signature, index)

    for seg in range(t.nseg):
        t.check_record(seg)
        t.read(st.SEG_STATUS(seg), 0, 0xF00)
    t.cover_outcome("slice", st.PASS)
    t.read(st.EVENT, st.EV_SLICE_DONE, 0xFF)
    t.read(st.DEFER_CNT, 0)
    t.read(st.STATUS, st.ST_LOGIC_READY, 0x8FF)
    t.outputs(err=0, fence=0, ready=1)
