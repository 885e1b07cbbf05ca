import cmb_model as cm


def build(t):
    t.stuck(0, 0, 0, 1)
    t.start(post_en=0)
    t.tap_setup(True, False, False)
    halves = (10000, 10417, 9583, 12500, 10101, 9901, 11111, 8333, 10650, 9350)
    for i in range(20):
        t.tck(halves[i % len(halves)], 0)
        t.configure([0], lo=0, hi=99 + 13 * i, phys=True)
        t.launch()
        t.emit("tckidle", 12)
        t.tap_status_watch()
        t.wait_run()
        t.read(cm.STATUS)
    t.tck(10000, 0)
