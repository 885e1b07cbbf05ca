import cmb_model as cm


def build(t):
    t.start(post_en=0)
    hist = range(t.cfg.num_hist)

    # words of macros 0 to 3 are hit often by engine writes, so they are aborted and skipped
    for m in hist:
        if m < 4:
            t.traffic(m, seed=200 + m, read_pct=50, write_pct=50, lo=100, hi=101)
        else:
            t.traffic(m, seed=200 + m, read_pct=50, write_pct=50)
    t.port_check(hist)

    t.tt_start(100, 131)
    for _ in range(8):
        t.idle(1200)
        t.read_field(cm.TT_STATUS, 0, 1, 1, 1)
        t.read_field(cm.TT_STATUS, 4, 5, 0, 15)
        t.read_field(cm.TT_STATUS, 16, 11, 100, 131)
    t.tt_stop()

    t.tt_rotation(1)
    t.tt_counts()
    t.read_field(cm.TT_COUNT0, 16, 8, 1, 255)
    t.check_regs([cm.EVENT, cm.TT_STATUS])
    t.idle(200)
    t.traffic_check()
