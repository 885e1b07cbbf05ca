import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 60_000


def build(t):
    t.boot()
    t.qsc_delay(2)
    entry = t.entry(1, patterns=1, seed=0x0BAD_0001, last=True)
    t.rom({1: [entry]})
    t.write(st.SEG_EN, 0b10)
    t.monitor_clear()

    # five deferrals, then a slice that meets a ROM error
    t.live(0b10)
    t.write(st.SLICE_PERIOD, 60)
    t.poll(st.DEFER_CNT, 0xFFFF, 5, 5_000)
    t.rom_error(1, 0, 2, True)
    t.live(0b00)
    t.poll(st.EVENT, st.EV_FAIL, st.EV_FAIL, 2_000)
    t.live(0b10)
    t.rom_error(1, 0, 2, False)
    t.record(1, st.NOT_RUN, 0, 0)
    t.check_record(1)
    t.cover_outcome("slice", st.NOT_RUN)

    # the NOT_RUN ended the run of deferrals, so eight more are needed
    t.poll(st.DEFER_CNT, 0xFFFF, 12, 5_000)
    t.read(st.EVENT, 0, st.EV_DEFER | st.EV_SLICE_DONE)
    t.poll(st.DEFER_CNT, 0xFFFF, 13, 1_000)
    t.read(st.EVENT, st.EV_DEFER, st.EV_DEFER | st.EV_SLICE_DONE)
    t.write(st.SLICE_PERIOD, 0)
    t.idle(200)
    t.tests(0)
    t.outputs(err=1, fence=1)
