import cmb_lbist_stim as st

CONFIG = "default"
MAX_CYCLES = 400_000


def build(t):
    # two entries a segment, so that POST has back-to-back tests with the next
    # entry fetched during the current one
    lists = {}
    for seg in range(t.nseg):
        lists[seg] = [t.entry(seg, patterns=1, div=1, gap=7, seed=0x1000 + seg),
                      t.entry(seg, patterns=1, div=2, gap=3, loc=True, seed=0x2000 + seg,
                              last=True)]
    t.rom(lists)
    t.rom_latency(4)
    t.monitor_clear()
    runs, failed = t.post()
    assert failed == 0
    t.tests(len(runs))
    for number, (seg, index, _, _) in enumerate(runs):
        entry = lists[seg][index]
        t.check_test(number, seg, entry)
        t.measure_cost(number, f"post_cost_seg{seg}_entry{index}", seg, entry)

    # slices: every segment twice, each test counted from its acknowledge
    t.set_qsc_timeout(256)
    t.qsc_delay(3)
    t.monitor_clear()
    t.write(st.SLICE_PERIOD, 100)
    count = 2 * t.nseg
    t.wait_tests(count, 80_000)
    t.write(st.SLICE_PERIOD, 0)
    for number in range(count):
        seg = number % t.nseg
        index = number // t.nseg
        entry = lists[seg][index]
        t.check_test(number, seg, entry)
        t.measure_cost(number, f"slice_cost_seg{seg}_entry{index}", seg, entry)

    # a software run from the ROM
    t.monitor_clear()
    t.sw_run(2, index=1)
    t.check_test(0, 2, lists[2][1])
    t.measure_cost(0, "run_cost_seg2_entry1", 2, lists[2][1])
