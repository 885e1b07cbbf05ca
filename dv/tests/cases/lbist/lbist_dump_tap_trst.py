import cmb_lbist_model as lm
import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 400_000

TCK_PERIOD_PS = 20_000
PHASES_PER_SLICE = 4
STEP_PS = 43_300


def read_hit_by_trst(t, addr, delay_ps):
    """A read of addr over the TAP whose scan is cut by a TRST pulse."""
    t.tap_setup(True, True)
    places, length = t.tap.layout()
    din = 1 << places["sib_status"] | 1 << places["sib_access"]
    din |= (1 | (addr >> 2) << 2) << places["access"]
    t.trst_pulse(delay_ps, 5_000)
    t.dr_raw(length, din)
    t.tap_tms_reset()


def build(t):
    t.boot()
    t.qsc_delay(2)
    seg = 0
    depth = t.cfg.fifo_depth
    entry = t.entry(seg, patterns=2, div=2, gap=1, loc=True, dump=True, seed=0x3C5A_96E1)
    dump = lm.run_test(t.cfg, seg, entry).dump
    t.monitor_clear()
    t.sw_start(seg, entry)
    t.poll(st.DUMP_INFO, 1 << 31 | 0x7 << 16, 1 << 31 | depth << 16, 2_000)

    # The pulses walk through the scan and the polls after it in steps that
    # are not a multiple of the TCK period, so they meet every phase.
    delay = 1_000
    for position, (index, bits) in enumerate(dump):
        count = min(depth, len(dump) - position)
        for _ in range(PHASES_PER_SLICE):
            read_hit_by_trst(t, st.DUMP_INFO, delay)
            delay += STEP_PS
        t.tap_read(st.DUMP_INFO, 1 << 31 | count << 16 | index)
        t.tap_read(st.DUMP0, bits & 0xFFFF_FFFF)
        t.tap_read(st.DUMP1, bits >> 32)
        t.tap_write(st.DUMP_POP, 1)
        t.tck_idle(4)

    t.sw_finish(seg, entry)
    t.mark("trst_dump_read")
    t.read(st.DUMP_INFO, 0, 1 << 31 | 0x7 << 16)
    t.check_test(0, seg, entry, dump=True)
    t.tests(1)
    t.read(st.EVENT, st.EV_RUN_DONE, 0xFF)
