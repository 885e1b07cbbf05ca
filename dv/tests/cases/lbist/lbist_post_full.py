import cmb_lbist_stim as st

CONFIG = "default"
MAX_CYCLES = 200_000


def build(t):
    lists = {}
    for seg in range(t.nseg):
        lists[seg] = [t.entry(seg, patterns=2, div=1, gap=1, loc=seg % 2 == 1,
                              seed=0x9E37_79B9 * (seg + 1) & 0xFFFF_FFFF, mask=t.x_chain(seg),
                              last=True)]
    t.rom(lists)
    t.rom_latency(4)
    t.monitor_clear()
    runs, failed = t.post()
    assert failed == 0
    t.check_ready()
    t.tests(t.nseg)
    for seg in range(t.nseg):
        t.check_test(seg, seg, lists[seg][0])
        t.measure_cost(seg, f"post_full_cost_seg{seg}", seg, lists[seg][0])
        t.read(st.SEG_SIG1(seg), 0)
    t.read(st.POST_RESULT, ((1 << t.nseg) - 1) << 8 | 1 << 16)
