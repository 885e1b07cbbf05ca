import cmb_lbist_model as lm
import cmb_lbist_stim as st

CONFIG = "default"
MAX_CYCLES = 400_000


def build(t):
    t.boot()
    t.qsc_delay(2)
    seg = 2
    entry = t.entry(seg, patterns=1, div=1, gap=1, dump=True, seed=0x1024_2048)
    dump = lm.run_test(t.cfg, seg, entry).dump
    t.monitor_clear()

    # every index of a 1024-cell chain, read as fast as APB allows
    t.sw_start(seg, entry)
    t.poll(st.DUMP_INFO, 1 << 31, 1 << 31, 10_000)
    for index, bits in dump:
        t.poll(st.DUMP_INFO, 1 << 31, 1 << 31, 100)
        t.read(st.DUMP_INFO, 1 << 31 | index, 1 << 31 | 0x7FF)
        t.read(st.DUMP0, bits & 0xFFFF_FFFF)
        t.write(st.DUMP_POP, 1)
    t.sw_finish(seg, entry)
    t.read(st.DUMP_INFO, 0, 1 << 31 | 0x7 << 16)
    t.check_test(0, seg, entry, dump=True)
    t.tests(1)
