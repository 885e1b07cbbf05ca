import random

import cmb_lbist_model as lm
import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 200_000


def start(t, seg, entry):
    for word, value in enumerate(entry.words()[:6]):
        t.write(st.ENTRY0 + 4 * word, value)
    t.write(st.RUN_CFG, seg | 1 << 8)
    t.write(st.CTRL, st.START)


def build(t):
    t.boot()
    t.qsc_delay(2)
    rng = random.Random(61)
    t.monitor_clear()
    number = 0
    for seg in range(t.nseg):
        for div in (1, 2, 4, 8):
            loc = div in (2, 8)
            entry = t.entry(seg, patterns=rng.randint(1, 4), div=div, gap=rng.randint(1, 7),
                            loc=loc, dump=True, seed=rng.randrange(1, 1 << 32))
            dump = lm.run_test(t.cfg, seg, entry).dump
            start(t, seg, entry)

            # reads that come at any pace, some faster than a strobe and some
            # much slower, never lose or repeat a slice
            t.poll(st.DUMP_INFO, 1 << 31, 1 << 31, 5_000)
            for index, bits in dump:
                t.idle(rng.choice((0, 1, div, 3 * div, 40, 150)))
                t.read(st.DUMP_INFO, 1 << 31 | index, 1 << 31 | 0x7FF)
                t.read(st.DUMP0, bits & 0xFFFF_FFFF)
                t.read(st.DUMP1, bits >> 32)
                t.write(st.DUMP_POP, 1)
                if index != dump[-1][0]:
                    t.poll(st.DUMP_INFO, 1 << 31, 1 << 31, 200)
            t.poll(st.RUN_STATUS, st.RS_DONE, st.RS_DONE, 2_000)
            t.read(st.RUN_STATUS, st.PASS | st.RS_DONE | seg << 8 | 1 << 16)
            t.read(st.RUN_SIG0, entry.signature)
            t.read(st.DUMP_INFO, 0, 1 << 31)
            t.record(seg, st.PASS, entry.signature, 0)
            t.check_record(seg)
            t.check_test(number, seg, entry, dump=True)
            number += 1
    t.tests(number)
    t.outputs(err=0, fence=0, ready=1)
