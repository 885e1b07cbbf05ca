import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 40_000


def build(t):
    t.boot()
    t.set_qsc_timeout(50)
    lists = {0: [t.entry(0, patterns=1, seed=0x0123_4567, last=True)],
             1: [t.entry(1, patterns=2, div=2, seed=0x89AB_CDEF, last=True)]}
    t.rom(lists)
    t.monitor_clear()

    # no acknowledge: the slice is deferred and the request stays up
    t.qsc_never()
    t.write(st.SLICE_PERIOD, 100)
    t.poll(st.DEFER_CNT, 0xFFFF_FFFF, 1 | 1 << 16, 1_000)
    t.read(st.EVENT, st.EV_QSC_TIMEOUT, st.EV_QSC_TIMEOUT | st.EV_DEFER | st.EV_SLICE_DONE)
    t.read(st.STATUS, st.ST_WINDOW, st.ST_WINDOW)
    t.idle(300)
    t.read(st.STATUS, st.ST_WINDOW, st.ST_WINDOW)
    t.read(st.DEFER_CNT, 1 | 1 << 16)
    t.tests(0)

    # the late grant is given back unused, then slices run again
    t.qsc_delay(2)
    t.wait_port("req", value=0, limit=100)
    t.qsc_window(ack_to_fall=1)
    t.tests(0)
    t.wait_tests(1, 2_000)
    t.write(st.EVENT, 0xFF)

    # an acknowledge later than the time-out
    t.qsc_delay(80)
    t.poll(st.DEFER_CNT, 0xFFFF_FFFF, 2 | 2 << 16, 2_000)
    t.qsc_delay(2)
    t.wait_port("req", value=0, limit=100)
    t.qsc_window(req_to_ack=80, ack_to_fall=1)
    t.tests(1)
    t.wait_tests(2, 2_000)
    t.write(st.SLICE_PERIOD, 0)
    t.idle(300)

    t.tests(2)
    t.check_test(0, 0, lists[0][0])
    t.check_test(1, 1, lists[1][0])
    for seg in range(t.nseg):
        t.record(seg, st.PASS, lists[seg][0].signature, 0)
        t.check_record(seg)
    t.read(st.DEFER_CNT, 2 | 2 << 16)
    t.read(st.EVENT, st.EV_QSC_TIMEOUT | st.EV_SLICE_DONE, 0xFF)
    t.read(st.STATUS, 0, st.ST_WINDOW | st.ST_SLICE_BUSY)
