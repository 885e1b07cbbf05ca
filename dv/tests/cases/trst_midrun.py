import cmb_model as cm


def build(t):
    t.stuck(3, 100, 9, 0)
    t.stuck(17, 700, 64, 1)
    t.start(post_en=0)
    t.tap_setup(True, True, False)
    t.write(cm.SKIP, 0)

    # trst_ni in the middle of a run, then an access right away
    t.configure([3, 17], lo=0, hi=1023, phys=True)
    t.launch()
    t.idle(500)
    t.tap_trst()
    t.tap_access(cm.SKIP)
    t.tap_status()
    t.wait_run()
    t.check_results()
    t.tap_diag()
