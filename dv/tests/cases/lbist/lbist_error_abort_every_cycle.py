import cmb_lbist_model as lm
import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 600_000


def build(t):
    t.boot()
    t.qsc_delay(2)
    seg = 1
    t.monitor_clear()
    tests = 0

    # an abort in each cycle from I+3 to the fall of seg_iso_o, for the
    # shortest and the longest divider and both capture modes
    for div, gap, loc in ((1, 1, False), (8, 2, True)):
        entry = t.entry(seg, patterns=2, div=div, gap=gap, loc=loc,
                        seed=0xE7E7_0000 | div << 4 | gap)
        cycles = lm.test_cycles(t.cfg, seg, entry)
        strobes = lm.strobe_cycles(t.cfg, seg, entry)
        t.sw_run(seg, entry)
        t.check_test(tests, seg, entry)
        tests += 1
        for cycle in range(3, cycles["iso_fall"] + 1):
            t.sw_start(seg, entry)
            t.wait_port("iso", seg, 1, offset=cycle - 3, limit=2_000)
            t.write(st.CTRL, st.ABORT)
            if cycle > strobes[-1]:
                t.sw_finish(seg, entry)
                t.check_test(tests, seg, entry)
            else:
                t.sw_finish(seg, entry, outcome=st.ABORTED, limit=2_000)
                if cycle < 5:
                    stop, made = cycle, 0
                else:
                    made = len([s for s in strobes if s < cycle]) + 1
                    stop = strobes[made - 1] + 1
                t.check_release(tests, seg, stop, strobes=made)
                t.record(seg, st.ABORTED, 0, 0)
                t.check_record(seg)
                t.read(st.SEG_SIG0(seg), entry.signature)
            tests += 1
    t.tests(tests)
    t.outputs(err=0, fence=0, ready=1)
