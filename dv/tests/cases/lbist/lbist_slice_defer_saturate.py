import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 2_000_000


def build(t):
    t.boot()
    t.set_qsc_timeout(1)
    t.qsc_delay(3)
    t.monitor_clear()

    # Every slice times out and is deferred, one every few cycles, until both
    # counters of DEFER_CNT have saturated.
    t.write(st.SLICE_PERIOD, 1)
    t.poll(st.DEFER_CNT, 0xFFFF_FFFF, 0xFFFF_FFFF, 1_500_000)
    t.write(st.EVENT, 0xFF)
    t.idle(200)
    t.read(st.DEFER_CNT, 0xFFFF_FFFF)
    t.read(st.EVENT, st.EV_DEFER | st.EV_QSC_TIMEOUT, 0xFF)
    t.write(st.SLICE_PERIOD, 0)
    t.idle(100)
    t.tests(0)
