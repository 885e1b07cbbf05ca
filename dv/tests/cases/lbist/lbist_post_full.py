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

    # a fault in the longest segment fails that segment only
    entry = lists[2][0]
    fault = next(fault for fault in (st.lm.Fault("cap_sa1", chain, 1000 - 3 * chain)
                                     for chain in range(0, t.nc, 4))
                 if st.lm.detects(t.cfg, 2, entry, fault))
    t.fault(2, fault.kind, fault.chain, fault.cell)
    t.monitor_clear()
    runs, failed = t.post()
    assert failed == 1 << 2
    t.check_ready()
    t.check_error_rise(2)
    t.read(st.POST_RESULT, 1 << 2 | ((1 << t.nseg) - 1) << 8 | 1 << 16)
