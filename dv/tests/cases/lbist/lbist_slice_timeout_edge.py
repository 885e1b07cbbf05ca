import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 60_000


def build(t):
    t.boot()
    timeout = 30
    t.set_qsc_timeout(timeout)
    entry = t.entry(1, patterns=1, seed=0x7E0E_0001, last=True)
    t.rom({1: [entry]})
    t.write(st.SEG_EN, 0b10)
    t.monitor_clear()
    tests = deferred = 0

    # The request rises in cycle r and the time-out expires in cycle
    # r + QSC_TIMEOUT. An acknowledge first seen in that cycle is a grant.
    for delay in (timeout - 1, timeout, timeout + 1, timeout + 2):
        t.qsc_delay(delay)
        t.write(st.SLICE_PERIOD, 100)
        t.wait_port("req", 1, 1, limit=1_000)
        t.write(st.SLICE_PERIOD, 0)
        t.wait_port("req", 0, 0, limit=2_000)
        t.qsc_window(req_to_ack=delay)
        if delay <= timeout:
            tests += 1
            t.wait_tests(tests, 2_000)
        else:
            deferred += 1
            t.qsc_window(req_to_ack=delay, ack_to_fall=1)
        t.read(st.DEFER_CNT, deferred | deferred << 16)
        t.idle(20)
    t.tests(tests)

    # QSC_TIMEOUT of zero waits for the acknowledge as long as it takes
    t.set_qsc_timeout(0)
    t.qsc_never()
    t.write(st.SLICE_PERIOD, 100)
    t.idle(3_000)
    t.read(st.DEFER_CNT, deferred | deferred << 16)
    t.read(st.STATUS, st.ST_WINDOW | st.ST_SLICE_BUSY, st.ST_WINDOW | st.ST_SLICE_BUSY)
    t.qsc_delay(2)
    t.wait_tests(tests + 1, 2_000)
    t.write(st.SLICE_PERIOD, 0)
    t.idle(200)
    t.tests(tests + 1)
    t.read(st.DEFER_CNT, deferred | deferred << 16)
