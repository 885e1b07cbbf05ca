import cmb_model as cm

# TCK at exactly ten clk_i periods, so that an idle cycle before the START moves
# the status captures by one clk_i cycle against the end of the run
TCK_HALF_PS = 10420


def build(t):
    t.stuck(0, 0, 0, 1)
    t.straps(post_en=0)
    t.reset()
    t.boot()
    t.tck(TCK_HALF_PS, 0)
    t.tap_setup(True, False, False)
    t.configure([0], lo=0, hi=15, phys=True)

    for wait in range(12, 20):
        for shift in range(10):
            t.idle(shift)
            t.launch()
            t.emit("tckidle", wait)
            t.tap_status_watch(iterations=40)
            t.wait_run()
            t.read(cm.STATUS)
    t.check_results()
    t.tck(10000, 0)
    t.tap_status()
