import cmb_lbist_stim as st

CONFIG = "mixed"
MAX_CYCLES = 100_000


def build(t):
    # the tightest bound: one pattern, D of 1 and G of 1, on chains of 1 to 64 cells
    lists = {seg: [t.entry(seg, patterns=1, div=1, gap=1, seed=0x3000 + seg),
                   t.entry(seg, patterns=1, div=1, gap=1, loc=True, seed=0x4000 + seg,
                           last=True)]
             for seg in range(t.nseg)}
    t.rom(lists)
    t.rom_latency(4)
    t.monitor_clear()
    runs, failed = t.post()
    assert failed == 0
    for number, (seg, index, _, _) in enumerate(runs):
        t.measure_cost(number, f"short_post_cost_seg{seg}_entry{index}", seg, lists[seg][index])

    t.set_qsc_timeout(64)
    t.qsc_delay(1)
    t.monitor_clear()
    t.write(st.SLICE_PERIOD, 40)
    count = 2 * t.nseg
    t.wait_tests(count, 20_000)
    t.write(st.SLICE_PERIOD, 0)
    for number in range(count):
        seg = number % t.nseg
        index = number // t.nseg
        t.check_test(number, seg, lists[seg][index])
        t.measure_cost(number, f"short_slice_cost_seg{seg}_entry{index}", seg,
                       lists[seg][index])

    t.monitor_clear()
    for seg in range(t.nseg):
        t.sw_run(seg, index=0)
        t.measure_cost(seg, f"short_run_cost_seg{seg}", seg, lists[seg][0])
