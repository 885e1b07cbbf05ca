import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 60_000


def build(t):
    t.boot()
    t.monitor_clear()
    number = 0
    for seg in range(t.nseg):
        for div in (1, 2, 4, 8):
            for loc in (False, True):
                gap = 7 if (div + int(loc)) % 2 else 1
                entry = t.entry(seg, patterns=4, div=div, gap=gap, loc=loc,
                                seed=0x5EED_0000 + 16 * div + int(loc))
                t.sw_run(seg, entry)
                t.check_test(number, seg, entry)
                caps = "loc" if loc else "loc0"
                t.measure_period(number, f"period_seg{seg}_d{div}_g{gap}_{caps}",
                                 t.period(seg, entry))
                number += 1
    t.tests(number)
    t.read(st.EVENT, st.EV_RUN_DONE, st.EV_RUN_DONE | st.EV_FAIL)
