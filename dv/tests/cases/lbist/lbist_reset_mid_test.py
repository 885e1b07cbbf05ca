import cmb_lbist_model as lm
import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 200_000


def build(t):
    lists = {0: [t.entry(0, patterns=2, seed=0x4E5E_7001),
                 t.entry(0, patterns=1, div=2, loc=True, seed=0x4E5E_7002, last=True)],
             1: [t.entry(1, patterns=3, gap=2, seed=0x4E5E_7003, last=True)]}
    t.rom(lists)
    t.post()
    t.qsc_delay(2)
    seg = 1
    entry = t.entry(seg, patterns=3, div=4, gap=2, seed=0x4E5E_7004)
    dump = t.entry(seg, patterns=1, div=1, dump=True, seed=0x4E5E_7005)
    cycles = lm.test_cycles(t.cfg, seg, entry)

    # rst_ni while isolating, in the load, before a capture, in the unload, in the
    # segment's reset after the test and while a dump unload is stalled; the
    # testbench checks every segment output at its reset value while it is low.
    # POST spends one cycle on the strap and drops rst_ni in the middle of the
    # next, so the wait ends two cycles ahead of the point.
    points = [2, 4, cycles["A"] + 3, cycles["B"][1] + 1, cycles["B"][2] + 12,
              cycles["reset_fall"] + 1, cycles["iso_fall"] - 1]
    for point in points:
        t.note(f"reset_in_cycle_I+{point}")
        t.sw_start(seg, entry)
        t.wait_port("iso", seg, 1, offset=point - 2, limit=3_000)
        t.post()
        t.read(st.RUN_STATUS, 0)
        t.read(st.RUN_SIG0, 0)
        t.read(st.EVENT, st.EV_POST_DONE, 0xFF)
        t.read(st.STATUS, st.ST_LOGIC_READY, 0x8FF)

    t.sw_start(seg, dump)
    t.poll(st.DUMP_INFO, 1 << 31 | 0x7 << 16, 1 << 31 | t.cfg.fifo_depth << 16, 2_000)
    t.post()
    t.read(st.DUMP_INFO, 0, 1 << 31 | 0x7 << 16)

    # rst_ni in the middle of POST itself runs POST again from the start
    t.strap(1)
    t.reset()
    t.wait_port("iso", 1, 1, offset=6, limit=3_000)
    t.post()

    # and while POST fetches its first entry
    t.strap(1)
    t.reset()
    t.idle(2)
    t.post()

    # and in a slice
    t.write(st.SLICE_PERIOD, 100)
    t.wait_port("se", 0, 1, offset=3, limit=3_000)
    t.post()
    t.read(st.SLICE_PERIOD, 0)
    t.read(st.DEFER_CNT, 0)

    # with the strap low there is no POST and no record after the reset
    t.sw_start(seg, entry)
    t.wait_port("se", seg, 1, offset=10, limit=3_000)
    t.strap(0)
    t.reset()
    t.wait_ready(16)
    t.check_ready(after_test=False)
    for s in range(t.nseg):
        t.read(st.SEG_STATUS(s), 0)
        t.read(st.SEG_SIG0(s), 0)
    t.read(st.POST_RESULT, 0)
    t.read(st.RUN_STATUS, 0)
    t.read(st.EVENT, 0)
    t.outputs(err=0, fence=0, ready=1, irq=0)

    # the block works after it
    t.set_qsc_timeout(64)
    t.monitor_clear()
    t.sw_run(seg, entry)
    t.check_test(0, seg, entry)
