import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 40_000


def build(t):
    t.boot()
    t.qsc_delay(2)
    lists = {0: [t.entry(0, patterns=2, seed=0x5EED_0001, last=True)],
             1: [t.entry(1, patterns=2, seed=0x5EED_0002, last=True)]}
    t.rom(lists)
    t.monitor_clear()

    # every enabled segment live: each window is given back and counted
    t.live(0b11)
    t.write(st.SLICE_PERIOD, 60)
    t.poll(st.DEFER_CNT, 0xFFFF, 7, 5_000)
    t.qsc_window(ack_to_fall=1)
    t.cover_outcome("slice", st.DEFERRED)
    t.read(st.EVENT, 0, st.EV_DEFER)
    t.write(st.IRQ_EN, st.EV_DEFER)
    t.outputs(irq=0)
    t.poll(st.DEFER_CNT, 0xFFFF, 8, 1_000)
    t.read(st.EVENT, st.EV_DEFER, st.EV_DEFER | st.EV_SLICE_DONE)
    t.outputs(irq=1)
    t.write(st.EVENT, st.EV_DEFER)
    t.outputs(irq=0)
    t.write(st.IRQ_EN, 0)

    # the run of eight starts again after the event
    t.poll(st.DEFER_CNT, 0xFFFF, 15, 5_000)
    t.read(st.EVENT, 0, st.EV_DEFER)
    t.poll(st.DEFER_CNT, 0xFFFF, 16, 1_000)
    t.read(st.EVENT, st.EV_DEFER, st.EV_DEFER)
    t.write(st.EVENT, st.EV_DEFER)

    # a disabled segment that is not live does not take the window
    t.write(st.SEG_EN, 0b01)
    t.live(0b01)
    t.poll(st.DEFER_CNT, 0xFFFF, 19, 5_000)
    t.tests(0)

    # a slice that runs a test ends the run of deferrals
    t.live(0b00)
    t.wait_tests(1, 5_000)
    t.live(0b01)
    t.poll(st.DEFER_CNT, 0xFFFF, 26, 5_000)
    t.read(st.EVENT, st.EV_SLICE_DONE, st.EV_DEFER | st.EV_SLICE_DONE)
    t.poll(st.DEFER_CNT, 0xFFFF, 27, 1_000)
    t.read(st.EVENT, st.EV_DEFER | st.EV_SLICE_DONE, st.EV_DEFER | st.EV_SLICE_DONE)
    t.write(st.SLICE_PERIOD, 0)
    t.idle(200)

    t.tests(1)
    t.check_test(0, 0, lists[0][0])
    t.record(0, st.PASS, lists[0][0].signature, 0)
    t.check_record(0)
    t.check_record(1)
    t.read(st.DEFER_CNT, 27)
    t.read(st.EVENT, 0, st.EV_QSC_TIMEOUT | st.EV_RUN_DONE | st.EV_FAIL)
