import cmb_lbist_model as lm
import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 300_000


def read_hit_by_trst(t, addr, delay_ps):
    """A read of addr over the TAP whose scans are cut by a TRST pulse."""
    t.tap_setup(True, True)
    places, length = t.tap.layout()
    din = 1 << places["sib_status"] | 1 << places["sib_access"]
    din |= (1 | (addr >> 2) << 2) << places["access"]
    t.trst_pulse(delay_ps, 3_000)
    t.dr_raw(length, din)
    t.dr_raw(length, din & ~(1 << places["access"]))
    t.tap_tms_reset()


def build(t):
    t.boot()
    t.qsc_delay(2)
    t.tap_trst()
    seg = 0
    entry = t.entry(seg, patterns=40, div=8, gap=3, loc=True, seed=0x7257_0001)
    cycles = lm.test_cycles(t.cfg, seg, entry)
    t.monitor_clear()
    tests = 0

    # TRST alone while isolating, in the load, in the patterns and in the
    # segment's reset: every run carries on and passes
    for point in (2, cycles["A"] + 4, cycles["B"][10], cycles["reset_fall"] + 1):
        t.sw_start(seg, entry)
        t.wait_port("iso", seg, 1, offset=point, limit=3_000)
        t.tap_trst()
        t.sw_finish(seg, entry)
        t.check_test(tests, seg, entry)
        tests += 1

    # TRST while the TAP reads the status of the run and APB writes go on
    long = t.entry(seg, patterns=250, div=8, gap=3, loc=True, seed=0x7257_0002)
    t.sw_start(seg, long)
    t.wait_port("se", seg, 1, limit=3_000)
    for number, delay_ps in enumerate((15_000, 400_000, 1_250_000, 1_330_000)):
        enabled = number % 3 + 1
        t.write_bg(40, st.SEG_EN, enabled)
        read_hit_by_trst(t, st.RUN_STATUS, delay_ps)
        t.bg_wait()
        t.bg_err(0)
        t.read(st.SEG_EN, enabled)
    t.write(st.SEG_EN, 0b11)
    t.tap_read(st.RUN_STATUS, st.RS_BUSY | seg << 8 | 1 << 16)
    t.sw_finish(seg, long)
    t.check_test(tests, seg, long)
    tests += 1

    # no access is made by a TRST: SIBs closed, registers unchanged
    t.tap_trst()
    t.tap_read(st.RUN_SIG0, long.signature)
    t.read(st.EVENT, st.EV_RUN_DONE, 0xFF)
    t.tests(tests)
    t.outputs(err=0, fence=0, ready=1)
