import cmb_lbist_stim as st

CONFIG = "mixed"
MAX_CYCLES = 100_000


def build(t):
    t.boot()
    t.qsc_delay(2)
    lists = {seg: [t.entry(seg, patterns=2, div=2, seed=t.rng.randrange(1, 1 << 32), last=True)]
             for seg in range(t.nseg)}
    t.rom(lists)
    run = t.entry(2, patterns=1, div=4, gap=2, seed=0x5017_0001)
    t.monitor_clear()

    # A slice is due again as soon as one ends. A software run started while a
    # slice holds the window is served before the next slice.
    t.write(st.SEG_EN, 0b0011)
    t.write(st.SLICE_PERIOD, 1)
    t.wait_port("iso", 0, 1, offset=4, limit=3_000)
    t.sw_start(2, run)
    t.poll(st.RUN_STATUS, st.RS_DONE, st.RS_DONE, 3_000)
    t.write(st.SLICE_PERIOD, 0)
    t.sw_finish(2, run)
    t.idle(600)
    t.check_test(0, 0, lists[0][0])
    t.check_test(1, 2, run)
    t.check_test(2, 1, lists[1][0])

    # SEG_EN is taken at the acknowledge: a write before it moves the slice
    t.write(st.SEG_EN, 0b1000)
    t.write(st.SLICE_PERIOD, 300)
    t.idle(100)
    t.write(st.SEG_EN, 0b0100)
    t.wait_port("iso", 2, 1, limit=3_000)
    t.write(st.SLICE_PERIOD, 0)
    t.wait_port("req", 0, 0, limit=3_000)
    t.idle(400)
    t.read(st.SEG_EN, 0b0100)
    t.write(st.SEG_EN, 0xFF)
    t.read(st.SEG_EN, 0x0F)
    t.write(st.SEG_EN, 0x0F)
    t.tests(4)
    t.check_test(3, 2, lists[2][0])
    for seg in (0, 1, 2):
        t.record(seg, st.PASS, lists[seg][0].signature, 0)
        t.check_record(seg)
    t.read(st.SEG_STATUS(2), 0, 0xF00)
    t.read(st.EVENT, st.EV_RUN_DONE | st.EV_SLICE_DONE, 0xFF)
