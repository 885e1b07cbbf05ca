import cmb_model as cm


def build(t):
    t.start(post_en=0)
    m = 3
    t.tt_range(0, 63)
    t.engine_fill(m, 0, 63, seed=1)

    # stops at every phase of the first words, then under traffic
    for delay in range(30):
        t.tt_start(target=m)
        t.idle(delay)
        t.tt_stop()
        t.engine_scan(m, 0, 63)
    for delay in range(0, 90, 3):
        t.traffic(m, seed=40 + delay, read_pct=50, write_pct=50, lo=0, hi=63)
        t.tt_start(target=m)
        t.idle(delay)
        t.tt_stop()
        t.traffic(m, on=False)
        t.engine_scan(m, 0, 63)
    t.tt_counts([m])

    # a March on the macro right after SWEEP is cleared
    t.configure([m], lo=0, hi=63)
    t.write(cm.IRQ_EN, cm.EV_RUN_DONE)
    for delay in range(10):
        t.engine_fill(m, 0, 63, seed=100 + delay)
        t.write(cm.EVENT, cm.EVENT_BITS)
        t.tt_start(target=m)
        t.idle(delay)
        t.tt_clear()
        t.tt_watch(m)
        t.write(cm.CTRL, cm.START, err=0)
        t.wait_run()
        t.tt_watch(m, False)
        t.check_results()
        t.tt_wait_stopped()
        t.tt_counts([m])
        t.read(cm.EVENT)

    # and with the sweep still running on it
    for delay in range(10):
        t.engine_fill(m, 0, 63, seed=200 + delay)
        t.write(cm.EVENT, cm.EVENT_BITS)
        t.tt_start(target=m)
        t.idle(delay)
        t.tt_watch(m)
        t.write(cm.CTRL, cm.START, err=0)
        t.wait_run()
        t.tt_watch(m, False)
        t.check_results()
        t.tt_stop()
        t.tt_counts([m])
        t.read(cm.EVENT)
    t.engine_fill(m, 0, 63, seed=300)
    t.engine_scan(m, 0, 63)
    t.traffic_check()
