import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 40_000


def start(t, seg, entry):
    for word, value in enumerate(entry.words()[:6]):
        t.write(st.ENTRY0 + 4 * word, value)
    t.write(st.RUN_CFG, seg | 1 << 8)
    t.write(st.CTRL, st.START)


def deferred(t, seg, limit):
    t.poll(st.RUN_STATUS, st.RS_DONE, st.RS_DONE, limit)
    t.read(st.RUN_STATUS, st.DEFERRED | st.RS_DONE | seg << 8 | 1 << 16)
    t.read(st.RUN_SIG0, 0)
    t.cover_outcome("run", st.DEFERRED)


def build(t):
    t.boot()
    t.set_qsc_timeout(40)
    t.qsc_delay(2)
    seg = 1
    first = t.entry(seg, patterns=2, div=2, seed=0x2468_ACE1)
    second = t.entry(seg, patterns=3, seed=0x1357_9BDF, loc=True)
    t.monitor_clear()
    t.sw_run(seg, first)
    t.write(st.EVENT, 0xFF)

    # a scheduler that never acknowledges
    t.qsc_never()
    start(t, seg, second)
    deferred(t, seg, 500)
    t.read(st.EVENT, st.EV_RUN_DONE | st.EV_QSC_TIMEOUT, 0xFF)
    t.read(st.DEFER_CNT, 1 << 16)
    t.read(st.STATUS, st.ST_WINDOW, st.ST_WINDOW | st.ST_RUN_BUSY)
    t.check_record(seg)
    t.outputs(err=0, fence=0)

    # the late grant is given back, and a run after it passes
    t.qsc_delay(2)
    t.idle(100)
    t.qsc_window(ack_to_fall=1)
    t.read(st.STATUS, 0, st.ST_WINDOW | st.ST_TEST_BUSY)
    t.tests(1)
    t.write(st.EVENT, 0xFF)
    t.sw_run(seg, second)
    t.write(st.EVENT, 0xFF)

    # the run's own segment is live at the acknowledge
    t.live(1 << seg)
    start(t, seg, first)
    deferred(t, seg, 500)
    t.qsc_window(ack_to_fall=1)
    t.read(st.EVENT, st.EV_RUN_DONE, 0xFF)
    t.read(st.DEFER_CNT, 1 << 16)
    t.check_record(seg)
    t.check_record(0)

    # another segment live does not matter
    t.live(1 << (1 - seg))
    t.sw_run(seg, first)

    # the flag is taken in the cycle of the acknowledge
    t.qsc_delay(4)
    t.live(0)
    t.live_at_ack(1 << seg, 0)
    start(t, seg, second)
    deferred(t, seg, 500)
    t.live_at_ack(0, 1)
    start(t, seg, second)
    deferred(t, seg, 500)
    t.live_at_ack(0, -1)
    t.sw_run(seg, second)
    t.live(1 << seg)
    t.live_at_ack(0, 0)
    t.sw_run(seg, first)
    t.live_at_ack(1 << seg, 1)
    t.sw_run(seg, second)
    t.live(0)
    t.read(st.DEFER_CNT, 1 << 16)

    t.tests(6)
    for number, entry in enumerate((first, second, first, second, first, second)):
        t.check_test(number, seg, entry)
