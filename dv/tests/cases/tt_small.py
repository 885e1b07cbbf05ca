import cmb_model as cm

SMALL = True


def build(t):
    t.start(post_en=0)

    # TT_HI must stay below the history depth
    t.write(cm.TT_LO, 0)
    t.write(cm.TT_HI, 63)
    t.write(cm.TT_HI, 64)
    t.write(cm.TT_HI, 2047)
    t.write(cm.TT_LO, 64)
    t.check_regs([cm.TT_LO, cm.TT_HI, cm.EVENT])

    # full passes over both history macros under traffic
    t.write(cm.EVENT, cm.EVENT_BITS)
    for m in range(t.cfg.num_hist):
        t.traffic(m, seed=30 + m, read_pct=50, write_pct=50)
    t.port_check(range(t.cfg.num_hist))
    t.tt_start()
    t.idle(3000)
    t.tt_stop()
    t.tt_rotation(1)
    t.tt_counts()
    t.read(cm.EVENT)
    t.idle(100)
    t.traffic_check()
