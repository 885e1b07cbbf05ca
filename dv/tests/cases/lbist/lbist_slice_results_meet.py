import cmb_lbist_model as lm
import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 100_000


def build(t):
    t.boot()
    timeout = 20
    t.set_qsc_timeout(timeout)
    t.qsc_delay(2)
    slice_entry = t.entry(0, patterns=2, seed=0x3EE7_5EED, last=True)
    run = t.entry(1, patterns=1, seed=0x3EE7_0001)
    t.rom({0: [slice_entry]})
    t.write(st.SEG_EN, 0b01)
    for word, value in enumerate(run.words()[:6]):
        t.write(st.ENTRY0 + 4 * word, value)
    t.write(st.RUN_CFG, 1 | 1 << 8)
    iso_fall = lm.test_cycles(t.cfg, 0, slice_entry)["iso_fall"]
    t.monitor_clear()
    tests = 0

    # A software run started while a slice holds the window times out in
    # cycle n+1+QSC_TIMEOUT. Around the cycle in which the slice's result is
    # decided (the fall of its seg_iso_o) neither result may be lost.
    for shift in range(-2, 3):
        t.note(f"time_out_{shift}_cycles_from_the_slice_result")
        t.write(st.SLICE_PERIOD, 400)
        t.wait_port("iso", 0, 1, offset=iso_fall - 3 - timeout + shift, limit=2_000)
        t.write(st.CTRL, st.START)
        t.write(st.SLICE_PERIOD, 0)
        t.poll(st.RUN_STATUS, st.RS_DONE, st.RS_DONE, 500)
        t.read(st.RUN_STATUS, st.DEFERRED | st.RS_DONE | 1 << 8 | 1 << 16)
        t.cover_outcome("run", st.DEFERRED)
        t.wait_port("req", 0, 0, limit=500)
        t.idle(10)
        t.check_test(tests, 0, slice_entry)
        tests += 1
        t.record(0, st.PASS, slice_entry.signature, 0)
        t.check_record(0)
        t.check_record(1)
        t.read(st.EVENT, st.EV_RUN_DONE | st.EV_SLICE_DONE, 0xFF)
        t.write(st.EVENT, 0xFF)
        t.read(st.DEFER_CNT, 0)

    # the same for an abort of the waiting run
    t.set_qsc_timeout(200)
    for shift in range(-2, 3):
        t.note(f"abort_{shift}_cycles_from_the_slice_result")
        t.write(st.SLICE_PERIOD, 400)
        t.wait_port("req", limit=2_000)
        t.write(st.CTRL, st.START)
        t.write(st.SLICE_PERIOD, 0)
        t.wait_port("iso", 0, 1, offset=iso_fall - 3 + shift, limit=2_000)
        t.write(st.CTRL, st.ABORT)
        t.poll(st.RUN_STATUS, st.RS_DONE, st.RS_DONE, 500)
        t.read(st.RUN_STATUS, st.ABORTED | st.RS_DONE | 1 << 8 | 1 << 16)
        t.wait_port("req", 0, 0, limit=500)
        t.idle(10)
        t.check_test(tests, 0, slice_entry)
        tests += 1
        t.check_record(0)
        t.check_record(1)
        t.read(st.EVENT, st.EV_RUN_DONE | st.EV_ABORTED | st.EV_SLICE_DONE, 0xFF)
        t.write(st.EVENT, 0xFF)
    t.tests(tests)
