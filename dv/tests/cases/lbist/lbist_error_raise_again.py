import cmb_lbist_model as lm
import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 60_000


def build(t):
    t.boot()
    t.qsc_delay(2)
    seg = 1
    good = t.entry(seg, patterns=2, div=2, seed=0xBEEF_0001)
    bad = t.entry(seg, patterns=3, gap=2, seed=0xBEEF_0002)
    bad.signature ^= 0x10
    t.monitor_clear()

    # a FAIL raises the outputs, software clears them, the next FAIL raises them again
    t.sw_run(seg, good)
    t.outputs(err=0, fence=0)
    t.sw_run(seg, bad)
    t.outputs(err=1, fence=1)
    t.read(st.ERR, 0x3)
    t.write(st.ERR, 0x1)
    t.outputs(err=0, fence=1)
    t.write(st.ERR, 0x2)
    t.outputs(err=0, fence=0)
    t.read(st.ERR, 0)
    t.sw_run(seg, bad)
    t.outputs(err=1, fence=1)
    t.sw_run(seg, good)
    t.outputs(err=1, fence=1)
    t.write(st.ERR, 0x3)
    t.sw_run(seg, bad)
    t.outputs(err=1, fence=1)
    for number, entry in enumerate((good, bad, bad, good, bad)):
        t.check_test(number, seg, entry)
    tests = 5

    # A clear that acts in the deciding cycle of a FAIL (the fall of seg_iso_o)
    # or before it loses, one that acts after it wins.
    iso_fall = lm.test_cycles(t.cfg, seg, bad)["iso_fall"]
    for shift in (-2, -1, 0, 1, 2):
        t.write(st.ERR, 0x3)
        t.sw_run(seg, bad)
        t.sw_start(seg, bad)
        t.wait_port("iso", seg, 1, offset=iso_fall - 2 + shift, limit=2_000)
        t.write(st.ERR, 0x3)
        t.sw_finish(seg, bad)
        raised = shift <= 0
        t.outputs(err=raised, fence=raised)
        t.read(st.ERR, 0x3 if raised else 0)
        t.check_error_rise(tests + 1 if shift < 0 else tests)
        tests += 2
    t.tests(tests)
